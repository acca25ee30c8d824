rtl/regs/mme_regs.sv
