rtl/coarse/mme_coarse_scan.sv
rtl/coarse/mme_coarse.sv
