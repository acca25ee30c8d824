[tasks]
safety
wait
progress
wait_full

[options]
mode prove
safety: depth 12
wait: depth 5
progress: depth 16
wait_full: depth 5

[engines]
safety: smtbmc yices
wait: smtbmc bitwuzla
progress: smtbmc bitwuzla
wait_full: smtbmc bitwuzla

[script]
safety: read_slang -D FORMAL -D MME_NO_SVA -I. mme_pkg.sv mme_sched_pick.sv mme_sched.sv mme_sched_formal.sv --top mme_sched_formal
wait: read_slang -D FORMAL -D MME_NO_SVA -D WAIT_BOUND -I. mme_pkg.sv mme_sched_pick.sv mme_sched.sv mme_sched_formal.sv --top mme_sched_formal
wait_full: read_slang -D FORMAL -D MME_NO_SVA -D WAIT_BOUND -D WAIT_FULL -I. mme_pkg.sv mme_sched_pick.sv mme_sched.sv mme_sched_formal.sv --top mme_sched_formal
progress: read_slang -D FORMAL -D MME_NO_SVA -D WAIT_BOUND -D PROGRESS -I. mme_pkg.sv mme_sched_pick.sv mme_sched.sv mme_sched_formal.sv --top mme_sched_formal
prep -top mme_sched_formal

[files]
../../../rtl/common/mme_pkg.sv
../../../rtl/common/mme_assert.svh
../../../rtl/sched/mme_sched_pick.sv
../../../rtl/sched/mme_sched.sv
mme_sched_formal.sv
