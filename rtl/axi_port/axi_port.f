rtl/axi_port/mme_axi_rr.sv
rtl/axi_port/mme_axi_window.sv
rtl/axi_port/mme_axi_fault.sv
rtl/axi_port/mme_axi_rd.sv
rtl/axi_port/mme_axi_wr.sv
rtl/axi_port/mme_axi_port.sv
