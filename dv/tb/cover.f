dv/tb/tb_mme_cover.sv
dv/tb/tb_mme_cover_quantum.sv
dv/tb/tb_mme_cover_grant.sv
dv/tb/tb_mme_cover_cache.sv
dv/tb/tb_mme_cover_abort.sv
dv/tb/tb_mme_cover_ties.sv
dv/tb/tb_mme_cover_rect.sv
