dv/unit/intref/tb_mme_intref.sv
