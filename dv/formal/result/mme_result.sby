[tasks]
order
cover
reset
progress

[options]
order: mode prove
order: depth 4
cover: mode cover
cover: depth 12
reset: mode bmc
reset: depth 12
progress: mode prove
progress: depth 4

[engines]
smtbmc yices

[script]
order: read_slang -D FORMAL -D MME_NO_SVA -D RESULT_INVARIANTS --blackboxed-module mme_result_writer mme_pkg.sv mme_ctrl_pkg.sv mme_ram_1r1w.sv mme_ram_1r1w_be.sv mme_fifo.sv mme_result_writer.sv mme_result.sv mme_result_formal.sv --top mme_result_formal
progress: read_slang -D FORMAL -D MME_NO_SVA -D RESULT_INVARIANTS -D PROGRESS --blackboxed-module mme_result_writer mme_pkg.sv mme_ctrl_pkg.sv mme_ram_1r1w.sv mme_ram_1r1w_be.sv mme_fifo.sv mme_result_writer.sv mme_result.sv mme_result_formal.sv --top mme_result_formal
cover: read_slang -D FORMAL -D MME_NO_SVA -D RESULT_INVARIANTS -D RESULT_COVER --blackboxed-module mme_result_writer mme_pkg.sv mme_ctrl_pkg.sv mme_ram_1r1w.sv mme_ram_1r1w_be.sv mme_fifo.sv mme_result_writer.sv mme_result.sv mme_result_formal.sv --top mme_result_formal
reset: read_slang -D FORMAL -D MME_NO_SVA -D RESET_SILENT --blackboxed-module mme_result_writer mme_pkg.sv mme_ctrl_pkg.sv mme_ram_1r1w.sv mme_ram_1r1w_be.sv mme_fifo.sv mme_result_writer.sv mme_result.sv mme_result_formal.sv --top mme_result_formal
cutpoint -blackbox
prep -top mme_result_formal

[files]
../../../rtl/common/mme_pkg.sv
../../../rtl/common/mme_ctrl_pkg.sv
../../../rtl/common/mme_assert.svh
../../../rtl/common/mme_ram_1r1w.sv
../../../rtl/common/mme_ram_1r1w_be.sv
../../../rtl/common/mme_fifo.sv
../../../rtl/result/mme_result_writer.sv
../../../rtl/result/mme_result.sv
mme_result_formal.sv
