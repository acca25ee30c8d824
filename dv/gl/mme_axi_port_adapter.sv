// ============================================================================
// mme_axi_port_adapter.sv : AXI port netlist behind its RTL ports
// ============================================================================

// Synthesis flattens every unpacked array port into one vector with element
// 0 in the top bits, the order of a left-to-right stream, so the arrays are
// streamed between the RTL's ports and the netlist's.
module mme_axi_port
  import mme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // read clients
    input  logic        rd_req_valid_i[NumRdClients],
    output logic        rd_req_ready_o[NumRdClients],
    input  axi_rd_req_t rd_req_i      [NumRdClients],
    output logic        rd_rsp_valid_o[NumRdClients],
    output axi_rd_rsp_t rd_rsp_o      [NumRdClients],

    // write clients
    input  logic        wr_req_valid_i[NumWrClients],
    output logic        wr_req_ready_o[NumWrClients],
    input  axi_wr_req_t wr_req_i      [NumWrClients],
    input  logic        wr_dat_valid_i[NumWrClients],
    output logic        wr_dat_ready_o[NumWrClients],
    input  axi_wr_dat_t wr_dat_i      [NumWrClients],
    output logic        wr_rsp_valid_o[NumWrClients],
    output axi_wr_rsp_t wr_rsp_o      [NumWrClients],

    // configuration and status
    input  sess_cfg_t                                  sess_cfg_i     [NumSessions],
    input  logic                     [  OutLimitW-1:0] out_min_i,
    input  mme_ctrl_pkg::job_slots_t [NumSessions-1:0] killed_i,
    input  logic                                       done_valid_i,
    input  mme_ctrl_pkg::job_done_t                    done_i,
    output logic                                       fault_valid_o,
    input  logic                                       fault_ready_i,
    output fault_t                                     fault_o,
    output logic                     [NumSessions-1:0] fault_pending_o,
    output logic                                       sess_busy_o    [NumSessions],
    output logic                                       idle_o,

    // AXI write address
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [ AxiLenW-1:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic                m_axi_awlock_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic [         3:0] m_axi_awqos_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,

    // AXI write data
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,

    // AXI write response
    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,

    // AXI read address
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic                m_axi_arlock_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic [         3:0] m_axi_arqos_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,

    // AXI read data
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  logic [                    NumRdClients-1:0] rd_req_valid;
  logic [                    NumRdClients-1:0] rd_req_ready;
  logic [NumRdClients*$bits(axi_rd_req_t)-1:0] rd_req;
  logic [                    NumRdClients-1:0] rd_rsp_valid;
  logic [NumRdClients*$bits(axi_rd_rsp_t)-1:0] rd_rsp;
  logic [                    NumWrClients-1:0] wr_req_valid;
  logic [                    NumWrClients-1:0] wr_req_ready;
  logic [NumWrClients*$bits(axi_wr_req_t)-1:0] wr_req;
  logic [                    NumWrClients-1:0] wr_dat_valid;
  logic [                    NumWrClients-1:0] wr_dat_ready;
  logic [NumWrClients*$bits(axi_wr_dat_t)-1:0] wr_dat;
  logic [                    NumWrClients-1:0] wr_rsp_valid;
  logic [NumWrClients*$bits(axi_wr_rsp_t)-1:0] wr_rsp;
  logic [   NumSessions*$bits(sess_cfg_t)-1:0] sess_cfg;
  logic [                     NumSessions-1:0] sess_busy;

  assign rd_req_valid         = {>>{rd_req_valid_i}};
  assign rd_req               = {>>{rd_req_i}};
  assign wr_req_valid         = {>>{wr_req_valid_i}};
  assign wr_req               = {>>{wr_req_i}};
  assign wr_dat_valid         = {>>{wr_dat_valid_i}};
  assign wr_dat               = {>>{wr_dat_i}};
  assign sess_cfg             = {>>{sess_cfg_i}};

  assign {>>{rd_req_ready_o}} = rd_req_ready;
  assign {>>{rd_rsp_valid_o}} = rd_rsp_valid;
  assign {>>{rd_rsp_o}}       = rd_rsp;
  assign {>>{wr_req_ready_o}} = wr_req_ready;
  assign {>>{wr_dat_ready_o}} = wr_dat_ready;
  assign {>>{wr_rsp_valid_o}} = wr_rsp_valid;
  assign {>>{wr_rsp_o}}       = wr_rsp;
  assign {>>{sess_busy_o}}    = sess_busy;

  mme_axi_port_netlist u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_o       (rd_rsp),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_dat_valid_i (wr_dat_valid),
      .wr_dat_ready_o (wr_dat_ready),
      .wr_dat_i       (wr_dat),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .sess_cfg_i     (sess_cfg),
      .out_min_i      (out_min_i),
      .killed_i       (killed_i),
      .done_valid_i   (done_valid_i),
      .done_i         (done_i),
      .fault_valid_o  (fault_valid_o),
      .fault_ready_i  (fault_ready_i),
      .fault_o        (fault_o),
      .fault_pending_o(fault_pending_o),
      .sess_busy_o    (sess_busy),
      .idle_o         (idle_o),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awqos_o  (m_axi_awqos_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o (m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arqos_o  (m_axi_arqos_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

endmodule
