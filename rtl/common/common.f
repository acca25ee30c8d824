rtl/common/mme_pkg.sv
rtl/common/mme_ctrl_pkg.sv
rtl/common/mme_ram_sp.sv
rtl/common/mme_ram_1r1w.sv
rtl/common/mme_ram_1r1w_be.sv
rtl/common/mme_reset_sync.sv
rtl/common/mme_fifo.sv
