+define+TB_RTL_INTERP
-f rtl/interp/interp.f
dv/unit/frac/tb_mme_frac.sv
