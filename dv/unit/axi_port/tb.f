dv/unit/axi_port/tb_mme_axi_port.sv
