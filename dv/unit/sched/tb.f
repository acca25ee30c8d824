dv/unit/sched/tb_mme_sched.sv
