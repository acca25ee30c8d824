dv/tb/tb_axi_mem.sv
dv/tb/tb_mme_top.sv
