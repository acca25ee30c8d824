rtl/frac/mme_frac_pkg.sv
rtl/frac/mme_frac_cost.sv
rtl/frac/mme_frac_select.sv
rtl/frac/mme_frac_rect.sv
rtl/frac/mme_frac_sad.sv
rtl/frac/mme_frac_window.sv
rtl/frac/mme_frac_walk.sv
rtl/frac/mme_frac_drain.sv
rtl/frac/mme_frac.sv
