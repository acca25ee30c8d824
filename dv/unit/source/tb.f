dv/unit/source/tb_mme_source.sv
