dv/unit/refcache/tb_mme_refcache.sv
