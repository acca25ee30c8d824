rtl/interp/mme_interp_pkg.sv
rtl/interp/mme_interp_filter.sv
rtl/interp/mme_interp_line.sv
rtl/interp/mme_interp_lane.sv
rtl/interp/mme_interp.sv
