// ============================================================================
// mme_axi_wr.sv : write clients, window check, AW/W issue and B routing
// ============================================================================

`include "mme_assert.svh"


module mme_axi_wr
  import mme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        wr_req_valid_i[NumWrClients],
    output logic        wr_req_ready_o[NumWrClients],
    input  axi_wr_req_t wr_req_i      [NumWrClients],
    input  logic        wr_dat_valid_i[NumWrClients],
    output logic        wr_dat_ready_o[NumWrClients],
    input  axi_wr_dat_t wr_dat_i      [NumWrClients],
    output logic        wr_rsp_valid_o[NumWrClients],
    output axi_wr_rsp_t wr_rsp_o      [NumWrClients],

    input sess_cfg_t sess_cfg_i[NumSessions],

    output logic   win_fault_valid_o,
    output fault_t win_fault_o,
    output logic   rsp_fault_valid_o,
    output fault_t rsp_fault_o,

    output logic busy_o[NumSessions],

    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [ AxiLenW-1:0] m_axi_awlen_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o
);

  localparam int unsigned WrClientW = $clog2(NumWrClients);
  localparam int unsigned WrIdW = WrClientW + AxiTagW;
  localparam int unsigned NumWrIds = 1 << WrIdW;
  localparam int unsigned CountW = WrIdW + 1;
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned BeatW = $clog2(AxiMaxBeats);

  // write clients sit after the read clients in the AXI ID client field
  localparam logic [AxiClientW-1:0] WrClientBase = AxiClientW'(ClientAvgWrite);

  typedef struct packed {
    logic [SessionW-1:0] session;
    logic [JobSeqW-1:0]  job_seq;
  } owner_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
  } aw_beat_t;

  typedef struct packed {
    logic [WrClientW-1:0] client;
    logic [AxiTagW-1:0]   tag;
    logic [BeatW-1:0]     last_beat;
    logic                 drop;
    logic [SessionW-1:0]  session;
  } order_t;

  // ==========================================================================
  // Reset release
  // ==========================================================================

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Outstanding writes
  // ==========================================================================

  logic [  CountW-1:0] count_q       [NumSessions];
  logic                issue_inc;
  logic [SessionW-1:0] issue_session;
  logic                rsp_dec;
  logic [SessionW-1:0] rsp_session;
  logic                drop_dec;
  logic [SessionW-1:0] drop_session;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        count_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        count_q[s] <= count_q[s]
                      + CountW'(issue_inc && (issue_session == SessionW'(s)))
                      - CountW'(rsp_dec && (rsp_session == SessionW'(s)))
                      - CountW'(drop_dec && (drop_session == SessionW'(s)));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      busy_o[s] = (count_q[s] != '0);
    end
  end

  // ==========================================================================
  // Client arbitration
  // ==========================================================================

  logic        [NumWrClients-1:0] eligible;
  logic        [NumWrClients-1:0] grant;
  logic                           window_ready;
  axi_wr_req_t                    picked_req;
  logic        [  AxiClientW-1:0] picked_client;

  always_comb begin
    picked_req    = '0;
    picked_client = '0;
    for (int w = 0; w < NumWrClients; w++) begin
      eligible[w]       = run_q && wr_req_valid_i[w];
      wr_req_ready_o[w] = grant[w] && window_ready;
      if (grant[w]) begin
        picked_req    = wr_req_i[w];
        picked_client = WrClientBase + AxiClientW'(w);
      end
    end
  end

  mme_axi_rr #(
      .Width(NumWrClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(eligible),
      .advance_i(window_ready),
      .grant_o  (grant)
  );

  assign issue_inc     = (grant != '0) && window_ready;
  assign issue_session = picked_req.session;

  // ==========================================================================
  // Window check
  // ==========================================================================

  logic                         checked_valid;
  logic                         checked_ready;
  axi_wr_req_t                  checked_req;
  logic        [AxiClientW-1:0] checked_client;
  logic                         checked_pass;

  mme_axi_window #(
      .CheckWrite(1'b1)
  ) u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (grant != '0),
      .in_ready_o  (window_ready),
      .in_req_i    (picked_req),
      .in_client_i (picked_client),
      .sess_cfg_i  (sess_cfg_i),
      .out_valid_o (checked_valid),
      .out_ready_i (checked_ready),
      .out_req_o   (checked_req),
      .out_client_o(checked_client),
      .out_pass_o  (checked_pass)
  );

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  logic                 aw_push_ready;
  logic                 order_push_ready;
  logic                 dispatch;
  logic                 aw_push;
  aw_beat_t             aw_push_data;
  order_t               order_push_data;
  logic     [WrIdW-1:0] issue_id;

  // Every burst enters the order queue, so a failed one still drains its beats.
  assign checked_ready             = order_push_ready && (!checked_pass || aw_push_ready);
  assign dispatch                  = checked_valid && checked_ready;
  assign aw_push                   = dispatch && checked_pass;
  assign issue_id                  = {checked_client[WrClientW-1:0], checked_req.tag};

  assign aw_push_data.id           = {checked_client, checked_req.tag};
  assign aw_push_data.addr         = checked_req.addr;
  assign aw_push_data.len          = checked_req.len;

  assign order_push_data.client    = checked_client[WrClientW-1:0];
  assign order_push_data.tag       = checked_req.tag;
  assign order_push_data.last_beat = checked_req.len[BeatW-1:0];
  assign order_push_data.drop      = !checked_pass;
  assign order_push_data.session   = checked_req.session;

  assign win_fault_valid_o         = dispatch && !checked_pass;
  assign win_fault_o.session       = checked_req.session;
  assign win_fault_o.job_seq       = checked_req.job_seq;
  assign win_fault_o.code          = ErrWindowFault;
  assign win_fault_o.write         = 1'b1;
  assign win_fault_o.completion    = 1'b0;

  mme_fifo #(
      .data_t(aw_beat_t),
      .Depth (2)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_push),
      .in_ready_o (aw_push_ready),
      .in_data_i  (aw_push_data),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o ({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}),
      .count_o    ()
  );

  // ==========================================================================
  // Write data in AW order
  // ==========================================================================

  logic                    order_valid;
  order_t                  order_head;
  logic                    order_pop;
  logic        [BeatW-1:0] beat_q;
  logic                    drop_pending_q;
  logic                    drop_send;
  logic                    w_push_ready;
  logic                    beat_take;
  logic                    beat_last;
  axi_wr_dat_t             beat_in;
  axi_wr_dat_t             w_push_data;
  logic                    head_data_valid;
  logic                    b_hit_head;

  mme_fifo #(
      .data_t(order_t),
      .Depth (OrderDepth)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (dispatch),
      .in_ready_o (order_push_ready),
      .in_data_i  (order_push_data),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    ()
  );

  always_comb begin
    head_data_valid = 1'b0;
    beat_in         = '0;
    for (int w = 0; w < NumWrClients; w++) begin
      wr_dat_ready_o[w] = run_q && order_valid && !drop_pending_q
                          && (order_head.client == WrClientW'(w))
                          && (order_head.drop || w_push_ready);
      if (order_head.client == WrClientW'(w)) begin
        head_data_valid = wr_dat_valid_i[w];
        beat_in         = wr_dat_i[w];
      end
    end
  end

  assign beat_take = run_q && order_valid && !drop_pending_q && head_data_valid
                     && (order_head.drop || w_push_ready);
  assign beat_last = (beat_q == order_head.last_beat);

  // A dropped burst answers its client only after its last beat is taken.
  assign drop_send = drop_pending_q && !b_hit_head;
  assign order_pop = (beat_take && beat_last && !order_head.drop) || drop_send;
  assign drop_dec = drop_send;
  assign drop_session = order_head.session;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q         <= '0;
      drop_pending_q <= 1'b0;
    end else begin
      if (beat_take) begin
        beat_q <= beat_last ? '0 : beat_q + BeatW'(1);
      end
      if (beat_take && beat_last && order_head.drop) begin
        drop_pending_q <= 1'b1;
      end else if (drop_send) begin
        drop_pending_q <= 1'b0;
      end
    end
  end

  assign w_push_data.data = beat_in.data;
  assign w_push_data.strb = beat_in.strb;
  assign w_push_data.last = beat_last;

  mme_fifo #(
      .data_t(axi_wr_dat_t),
      .Depth (2)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_take && !order_head.drop),
      .in_ready_o (w_push_ready),
      .in_data_i  (w_push_data),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}),
      .count_o    ()
  );

  // ==========================================================================
  // Owner table
  // ==========================================================================

  logic   b_accept;
  owner_t issue_owner;
  owner_t resp_owner;

  assign issue_owner.session = checked_req.session;
  assign issue_owner.job_seq = checked_req.job_seq;
  assign b_accept            = m_axi_bvalid_i && m_axi_bready_o;

  mme_ram_1r1w #(
      .Depth(NumWrIds),
      .Width($bits(owner_t))
  ) u_owner (
      .clk_i  (clk_i),
      .we_i   (aw_push),
      .waddr_i(issue_id),
      .wdata_i(issue_owner),
      .re_i   (b_accept),
      .raddr_i(m_axi_bid_i[WrIdW-1:0]),
      .rdata_o(resp_owner)
  );

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic                 resp_valid_q;
  logic [    WrIdW-1:0] resp_id_q;
  logic                 resp_error_q;
  logic [WrClientW-1:0] resp_client;
  logic [ NumWrIds-1:0] outstanding_q;

  // Every response and fault is taken without backpressure.
  assign m_axi_bready_o = run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= b_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_accept) begin
      resp_id_q    <= m_axi_bid_i[WrIdW-1:0];
      resp_error_q <= m_axi_bresp_i[1];
    end
  end

  assign resp_client = resp_id_q[WrIdW-1:AxiTagW];
  assign b_hit_head  = resp_valid_q && (resp_client == order_head.client);
  assign rsp_dec     = resp_valid_q;
  assign rsp_session = resp_owner.session;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      if (resp_valid_q) begin
        outstanding_q[resp_id_q] <= 1'b0;
      end
      if (aw_push) begin
        outstanding_q[issue_id] <= 1'b1;
      end
    end
  end

  assign rsp_fault_valid_o   = resp_valid_q && resp_error_q;
  assign rsp_fault_o.session = resp_owner.session;
  assign rsp_fault_o.job_seq = resp_owner.job_seq;
  assign rsp_fault_o.code    = ErrWriteError;
  assign rsp_fault_o.write   = 1'b1;
  assign rsp_fault_o.completion = 1'b0;

  always_comb begin
    for (int w = 0; w < NumWrClients; w++) begin
      if (resp_valid_q && (resp_client == WrClientW'(w))) begin
        wr_rsp_valid_o[w] = 1'b1;
        wr_rsp_o[w].tag   = resp_id_q[AxiTagW-1:0];
        wr_rsp_o[w].err   = resp_error_q ? ErrWriteError : ErrNone;
      end else begin
        wr_rsp_valid_o[w] = drop_send && (order_head.client == WrClientW'(w));
        wr_rsp_o[w].tag   = order_head.tag;
        wr_rsp_o[w].err   = ErrWindowFault;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(
      a_bid_client,
      !m_axi_bvalid_i || (m_axi_bid_i[AxiIdW-1:WrIdW] == WrClientBase[AxiClientW-1:WrClientW]),
      clk_i, rst_ni)
  `MME_ASSERT(a_bid_outstanding, !resp_valid_q || outstanding_q[resp_id_q], clk_i, rst_ni)
  `MME_ASSERT(a_tag_unique, !aw_push || !outstanding_q[issue_id], clk_i, rst_ni)
  `MME_ASSERT(a_client_wlast, !beat_take || (beat_in.last == beat_last), clk_i, rst_ni)
  `MME_ASSERT(a_bready_high, !run_q || m_axi_bready_o, clk_i, rst_ni)
  `MME_ASSERT(a_count_rsp, !rsp_dec || (count_q[rsp_session] != '0), clk_i, rst_ni)
  `MME_ASSERT(a_count_drop, !drop_dec || (count_q[drop_session] != '0), clk_i, rst_ni)

endmodule
