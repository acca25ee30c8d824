rtl/intref/mme_intref_pkg.sv
rtl/intref/mme_intref_cost.sv
rtl/intref/mme_intref_sad_row.sv
rtl/intref/mme_intref_sad_array.sv
rtl/intref/mme_intref_sad_tree.sv
rtl/intref/mme_intref_select.sv
rtl/intref/mme_intref_rank.sv
rtl/intref/mme_intref_block.sv
rtl/intref/mme_intref_count.sv
rtl/intref/mme_intref_scan.sv
rtl/intref/mme_intref_emit.sv
rtl/intref/mme_intref.sv
