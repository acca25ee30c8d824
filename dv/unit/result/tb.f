dv/unit/result/tb_mme_result.sv
