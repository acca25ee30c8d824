dv/unit/regs/tb_mme_regs.sv
