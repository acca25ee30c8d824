dv/unit/coarse/tb_mme_coarse.sv
