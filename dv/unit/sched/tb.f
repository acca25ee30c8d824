dv/unit/sched/tb_mme_sched_ref.sv
dv/unit/sched/tb_mme_sched.sv
