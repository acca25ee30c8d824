dv/unit/interp/tb_mme_interp.sv
