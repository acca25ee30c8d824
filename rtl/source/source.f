rtl/source/mme_source_bank.sv
rtl/source/mme_source_store.sv
rtl/source/mme_source_avg.sv
rtl/source/mme_source.sv
