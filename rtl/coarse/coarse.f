rtl/coarse/mme_coarse_fetch.sv
rtl/coarse/mme_coarse_window.sv
rtl/coarse/mme_coarse_line.sv
rtl/coarse/mme_coarse_row.sv
rtl/coarse/mme_coarse_scan.sv
rtl/coarse/mme_coarse.sv
