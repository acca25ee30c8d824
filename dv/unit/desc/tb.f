dv/unit/desc/tb_mme_desc.sv
