[tasks]
safety
wait
progress
vod

[options]
mode prove
safety: depth 12
wait: depth 5
progress: depth 10
vod: depth 5

[engines]
safety: smtbmc yices
wait: smtbmc bitwuzla
progress: smtbmc bitwuzla
vod: smtbmc bitwuzla

[script]
safety: read_slang -D FORMAL -D MME_NO_SVA -I. mme_pkg.sv mme_sched_pick.sv mme_sched.sv mme_sched_formal.sv --top mme_sched_formal
wait: read_slang -D FORMAL -D MME_NO_SVA -D WAIT_BOUND -I. mme_pkg.sv mme_sched_pick.sv mme_sched.sv mme_sched_formal.sv --top mme_sched_formal
vod: read_slang -D FORMAL -D MME_NO_SVA -D WAIT_BOUND -D WAIT_LEMMAS -D WAIT_ANY_WEIGHT -I. mme_pkg.sv mme_sched_pick.sv mme_sched.sv mme_sched_formal.sv --top mme_sched_formal
progress: read_slang -D FORMAL -D MME_NO_SVA -D WAIT_BOUND -D WAIT_LEMMAS -D WAIT_ANY_WEIGHT -D PROGRESS -I. mme_pkg.sv mme_sched_pick.sv mme_sched.sv mme_sched_formal.sv --top mme_sched_formal
prep -top mme_sched_formal

[files]
../../../rtl/common/mme_pkg.sv
../../../rtl/common/mme_assert.svh
../../../rtl/sched/mme_sched_pick.sv
../../../rtl/sched/mme_sched.sv
mme_sched_formal.sv
