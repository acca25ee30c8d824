dv/tb/tb_axi_mem.sv
dv/unit/sched/tb_mme_sched_ref.sv
dv/tb/tb_mme_sched_check.sv
dv/tb/tb_mme_quantum_probe.sv
dv/tb/tb_mme_copy_probe.sv
dv/tb/tb_mme_cross_check.sv
dv/tb/tb_mme_top.sv
