rtl/sched/mme_sched_pick.sv
rtl/sched/mme_sched.sv
