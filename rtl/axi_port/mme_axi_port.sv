// ============================================================================
// mme_axi_port.sv : firewall and AXI4 master port
// ============================================================================

`include "mme_assert.svh"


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

  localparam logic [2:0] BurstSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModif = 4'b0011;
  localparam int unsigned NumFaultSources = 4;

  // ==========================================================================
  // Fixed burst attributes
  // ==========================================================================

  assign m_axi_awsize_o  = BurstSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = CacheModif;
  assign m_axi_awprot_o  = 3'b000;
  assign m_axi_awqos_o   = 4'h0;
  assign m_axi_arsize_o  = BurstSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = CacheModif;
  assign m_axi_arprot_o  = 3'b000;
  assign m_axi_arqos_o   = 4'h0;

  // ==========================================================================
  // Read side
  // ==========================================================================

  logic   source_valid[NumFaultSources];
  fault_t source_fault[NumFaultSources];
  logic   read_busy   [    NumSessions];
  logic   write_busy  [    NumSessions];
  logic   fault_busy  [    NumSessions];

  mme_axi_rd u_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_req_valid_i   (rd_req_valid_i),
      .rd_req_ready_o   (rd_req_ready_o),
      .rd_req_i         (rd_req_i),
      .rd_rsp_valid_o   (rd_rsp_valid_o),
      .rd_rsp_o         (rd_rsp_o),
      .sess_cfg_i       (sess_cfg_i),
      .out_min_i        (out_min_i),
      .win_fault_valid_o(source_valid[0]),
      .win_fault_o      (source_fault[0]),
      .rsp_fault_valid_o(source_valid[1]),
      .rsp_fault_o      (source_fault[1]),
      .busy_o           (read_busy),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o)
  );

  // ==========================================================================
  // Write side
  // ==========================================================================

  mme_axi_wr u_wr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_req_valid_i   (wr_req_valid_i),
      .wr_req_ready_o   (wr_req_ready_o),
      .wr_req_i         (wr_req_i),
      .wr_dat_valid_i   (wr_dat_valid_i),
      .wr_dat_ready_o   (wr_dat_ready_o),
      .wr_dat_i         (wr_dat_i),
      .wr_rsp_valid_o   (wr_rsp_valid_o),
      .wr_rsp_o         (wr_rsp_o),
      .sess_cfg_i       (sess_cfg_i),
      .win_fault_valid_o(source_valid[2]),
      .win_fault_o      (source_fault[2]),
      .rsp_fault_valid_o(source_valid[3]),
      .rsp_fault_o      (source_fault[3]),
      .busy_o           (write_busy),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o)
  );

  // ==========================================================================
  // Pending faults
  // ==========================================================================

  mme_axi_fault #(
      .NumSources(NumFaultSources)
  ) u_fault (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .source_valid_i(source_valid),
      .source_fault_i(source_fault),
      .killed_i      (killed_i),
      .done_valid_i  (done_valid_i),
      .done_i        (done_i),
      .fault_valid_o (fault_valid_o),
      .fault_ready_i (fault_ready_i),
      .fault_o       (fault_o),
      .pending_o     (fault_busy)
  );

  // ==========================================================================
  // Busy and idle
  // ==========================================================================

  always_comb begin
    idle_o = 1'b1;
    for (int s = 0; s < NumSessions; s++) begin
      sess_busy_o[s]     = read_busy[s] || write_busy[s] || fault_busy[s];
      fault_pending_o[s] = fault_busy[s];
      if (sess_busy_o[s]) idle_o = 1'b0;
    end
  end

  // ==========================================================================
  // Master protocol assertions
  // ==========================================================================

  `MME_ASSERT_HANDSHAKE(a_ar, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                 m_axi_arlen_o}, clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_aw, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o,
                                                                 m_axi_awlen_o}, clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_w, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                              m_axi_wlast_o}, clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_fault, fault_valid_o, fault_ready_i, fault_o, clk_i, rst_ni)
  `MME_ASSERT(a_ar_align, !m_axi_arvalid_o || (m_axi_araddr_o[4:0] == '0), clk_i, rst_ni)
  `MME_ASSERT(a_aw_align, !m_axi_awvalid_o || (m_axi_awaddr_o[4:0] == '0), clk_i, rst_ni)
  `MME_ASSERT(a_ar_len, !m_axi_arvalid_o || (m_axi_arlen_o < AxiLenW'(AxiMaxBeats)), clk_i, rst_ni)
  `MME_ASSERT(a_aw_len, !m_axi_awvalid_o || (m_axi_awlen_o < AxiLenW'(AxiMaxBeats)), clk_i, rst_ni)
  `MME_ASSERT(
      a_ar_4k,
      !m_axi_arvalid_o || ({1'b0, m_axi_araddr_o[11:5]} + {4'b0, m_axi_arlen_o[3:0]} < 8'd128),
      clk_i, rst_ni)
  `MME_ASSERT(
      a_aw_4k,
      !m_axi_awvalid_o || ({1'b0, m_axi_awaddr_o[11:5]} + {4'b0, m_axi_awlen_o[3:0]} < 8'd128),
      clk_i, rst_ni)

`ifndef MME_NO_SVA
  // RREADY and BREADY are high from the first cycle a transfer may start.
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  a_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  settled_q |-> m_axi_rready_o && m_axi_bready_o)
  else $error("assertion a_ready_high failed");

  // Burst lengths from AW and beat counts from W, matched in order. Data may
  // lead its address, so neither side waits for the other.
  int unsigned write_lens  [$];
  int unsigned write_counts[$];
  int unsigned write_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_lens.delete();
      write_counts.delete();
      write_beat <= 0;
    end else begin
      if (m_axi_awvalid_o && m_axi_awready_i) begin
        write_lens.push_back(int'(m_axi_awlen_o) + 1);
      end
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        if (m_axi_wlast_o) begin
          write_counts.push_back(write_beat + 1);
          write_beat <= 0;
        end else begin
          write_beat <= write_beat + 1;
        end
      end
      if (write_lens.size() != 0 && write_counts.size() != 0) begin
        a_wlast_position :
        assert (write_lens[0] == write_counts[0])
        else $error("assertion a_wlast_position failed");
        void'(write_lens.pop_front());
        void'(write_counts.pop_front());
      end
    end
  end
`endif

endmodule
