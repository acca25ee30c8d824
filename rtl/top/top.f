rtl/top/mme_top.sv
