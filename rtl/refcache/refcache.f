rtl/refcache/mme_refcache_pkg.sv
rtl/refcache/mme_refcache_part.sv
rtl/refcache/mme_refcache_fill.sv
rtl/refcache/mme_refcache_read.sv
rtl/refcache/mme_refcache_copy.sv
rtl/refcache/mme_refcache_region.sv
rtl/refcache/mme_refcache.sv
