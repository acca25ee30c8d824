dv/unit/common/tb_mme_common.sv
