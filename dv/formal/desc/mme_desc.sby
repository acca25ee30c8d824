[tasks]
order
cover
race
progress
killed
flush

[options]
order: mode prove
order: depth 4
cover: mode cover
cover: depth 22
race: mode bmc
race: depth 21
progress: mode prove
progress: depth 4
killed: mode prove
killed: depth 4
flush: mode prove
flush: depth 4

[engines]
smtbmc yices

[script]
order: read_slang -D FORMAL -D MME_NO_SVA mme_pkg.sv mme_ctrl_pkg.sv mme_ram_1r1w.sv mme_ram_1r1w_be.sv mme_desc_fetch.sv mme_desc_issue.sv mme_desc.sv mme_desc_formal.sv --top mme_desc_formal
progress: read_slang -D FORMAL -D MME_NO_SVA -D PROGRESS mme_pkg.sv mme_ctrl_pkg.sv mme_ram_1r1w.sv mme_ram_1r1w_be.sv mme_desc_fetch.sv mme_desc_issue.sv mme_desc.sv mme_desc_formal.sv --top mme_desc_formal
cover: read_slang -D FORMAL -D MME_NO_SVA -D DESC_COVER mme_pkg.sv mme_ctrl_pkg.sv mme_ram_1r1w.sv mme_ram_1r1w_be.sv mme_desc_fetch.sv mme_desc_issue.sv mme_desc.sv mme_desc_formal.sv --top mme_desc_formal
race: read_slang -D FORMAL -D MME_NO_SVA -D SELECT_RACE mme_pkg.sv mme_ctrl_pkg.sv mme_ram_1r1w.sv mme_ram_1r1w_be.sv mme_desc_fetch.sv mme_desc_issue.sv mme_desc.sv mme_desc_formal.sv --top mme_desc_formal
killed: read_slang -D FORMAL -D MME_NO_SVA -D KILLED_FAULT mme_pkg.sv mme_ctrl_pkg.sv mme_ram_1r1w.sv mme_ram_1r1w_be.sv mme_desc_fetch.sv mme_desc_issue.sv mme_desc.sv mme_desc_formal.sv --top mme_desc_formal
flush: read_slang -D FORMAL -D MME_NO_SVA -D PROGRESS -D FLUSH_ORDER mme_pkg.sv mme_ctrl_pkg.sv mme_ram_1r1w.sv mme_ram_1r1w_be.sv mme_desc_fetch.sv mme_desc_issue.sv mme_desc.sv mme_desc_formal.sv --top mme_desc_formal
prep -top mme_desc_formal

[files]
../../../rtl/common/mme_pkg.sv
../../../rtl/common/mme_ctrl_pkg.sv
../../../rtl/common/mme_assert.svh
../../../rtl/common/mme_ram_1r1w.sv
../../../rtl/common/mme_ram_1r1w_be.sv
../../../rtl/desc/mme_desc_fetch.sv
../../../rtl/desc/mme_desc_issue.sv
../../../rtl/desc/mme_desc.sv
mme_desc_formal.sv
