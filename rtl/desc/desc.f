rtl/desc/mme_desc_fetch.sv
rtl/desc/mme_desc_issue.sv
rtl/desc/mme_desc.sv
