dv/unit/frac/tb_mme_frac.sv
