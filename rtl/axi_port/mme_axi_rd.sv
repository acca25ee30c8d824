// ============================================================================
// mme_axi_rd.sv : read clients, window check, AR issue and R routing
// ============================================================================

`include "mme_assert.svh"


module mme_axi_rd
  import mme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        rd_req_valid_i[NumRdClients],
    output logic        rd_req_ready_o[NumRdClients],
    input  axi_rd_req_t rd_req_i      [NumRdClients],
    output logic        rd_rsp_valid_o[NumRdClients],
    output axi_rd_rsp_t rd_rsp_o      [NumRdClients],

    input sess_cfg_t                 sess_cfg_i[NumSessions],
    input logic      [OutLimitW-1:0] out_min_i,

    output logic   win_fault_valid_o,
    output fault_t win_fault_o,
    output logic   rsp_fault_valid_o,
    output fault_t rsp_fault_o,

    output logic busy_o[NumSessions],

    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  localparam int unsigned RdClientW = $clog2(NumRdClients);
  localparam int unsigned RdIdW = RdClientW + AxiTagW;
  localparam int unsigned NumRdIds = 1 << RdIdW;
  localparam int unsigned CountW = OutLimitW + 1;
  localparam int unsigned BeatW = $clog2(AxiMaxBeats);
  localparam int unsigned WindowDepth = 3;  // stages of mme_axi_window
  localparam int unsigned ErrorDepth = WindowDepth + 1;
  localparam int unsigned ClaimW = $clog2(ErrorDepth + 1);
  localparam int unsigned OwedW = $clog2(NumRdClients * ErrorDepth + 1);

  typedef struct packed {
    logic [SessionW-1:0] session;
    logic [JobSeqW-1:0]  job_seq;
  } owner_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
  } ar_beat_t;

  typedef struct packed {
    logic [AxiTagW-1:0]  tag;
    logic [BeatW-1:0]    last_beat;
    logic [SessionW-1:0] session;
  } error_burst_t;

  // ==========================================================================
  // Reset release
  // ==========================================================================

  // Readies come from this flop so nothing is accepted in reset or in the
  // first cycle after it.
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Outstanding limits
  // ==========================================================================

  logic [   CountW-1:0] count_q        [ NumSessions];
  logic [OutLimitW-1:0] limit_d        [ NumSessions];
  logic [OutLimitW-1:0] limit_q        [ NumSessions];
  logic                 at_limit       [ NumSessions];
  logic                 issue_inc;
  logic [ SessionW-1:0] issue_session;
  logic                 rsp_dec;
  logic [ SessionW-1:0] rsp_session;
  logic                 refuse;
  logic [ SessionW-1:0] refuse_session;
  logic                 error_done     [NumRdClients];
  logic [ SessionW-1:0] error_session  [NumRdClients];
  logic [    OwedW-1:0] error_dec      [ NumSessions];
  logic [    OwedW-1:0] owed_q         [ NumSessions];
  logic                 parked_d       [ NumSessions];
  logic                 parked_q       [ NumSessions];

  // limit, with a floor of 1
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      logic both_zero;
      both_zero = (sess_cfg_i[s].out_limit == '0) && (out_min_i == '0);
      limit_d[s] = ((sess_cfg_i[s].out_limit > out_min_i) ? sess_cfg_i[s].out_limit : out_min_i)
                   | OutLimitW'(both_zero);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        limit_q[s] <= OutLimitW'(1);
      end
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        limit_q[s] <= limit_d[s];
      end
    end
  end

  // A burst counts from its grant, before its window check, and a refused
  // burst leaves the count at dispatch. Its error beats are then owed.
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
                      - CountW'(refuse && (refuse_session == SessionW'(s)));
      end
    end
  end

  // Each client ends at most one window-failed burst a cycle.
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      error_dec[s] = '0;
      for (int c = 0; c < NumRdClients; c++) begin
        error_dec[s] += OwedW'(error_done[c] && (error_session[c] == SessionW'(s)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        owed_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        owed_q[s] <= owed_q[s] + OwedW'(refuse && (refuse_session == SessionW'(s))) - error_dec[s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      at_limit[s] = (count_q[s] >= CountW'(limit_q[s]));
      busy_o[s]   = (count_q[s] != '0) || (owed_q[s] != '0) || parked_q[s];
    end
  end

  // ==========================================================================
  // Client arbitration
  // ==========================================================================

  logic        [NumRdClients-1:0] eligible;
  logic        [NumRdClients-1:0] grant;
  logic                           window_ready;
  axi_rd_req_t                    picked_req;
  logic        [  AxiClientW-1:0] picked_client;
  logic                           park_valid_q  [NumRdClients];
  axi_rd_req_t                    park_q        [NumRdClients];
  logic                           park_go       [NumRdClients];
  logic                           park_take     [NumRdClients];
  logic                           head_go       [NumRdClients];
  axi_rd_req_t                    candidate     [NumRdClients];
  logic        [      ClaimW-1:0] claim_q       [NumRdClients];
  logic                           claim_room    [NumRdClients];

  // A request whose session is at its limit moves to its client's park slot,
  // so the client's next request, for another session, can pass it. The
  // parked request goes first once its session is below the limit.
  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      park_go[c] = run_q && park_valid_q[c] && !at_limit[park_q[c].session];
      head_go[c] = run_q && rd_req_valid_i[c] && !at_limit[rd_req_i[c].session];
      park_take[c] = run_q && rd_req_valid_i[c] && at_limit[rd_req_i[c].session]
                     && !park_valid_q[c];
      eligible[c] = (park_go[c] || head_go[c]) && claim_room[c];
      candidate[c] = park_go[c] ? park_q[c] : rd_req_i[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumRdClients; c++) begin
        park_valid_q[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NumRdClients; c++) begin
        if (park_take[c]) begin
          park_valid_q[c] <= 1'b1;
        end else if (grant[c] && window_ready && park_go[c]) begin
          park_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumRdClients; c++) begin
      if (park_take[c]) begin
        park_q[c] <= rd_req_i[c];
      end
    end
  end

  // A parked request keeps its session busy, because the session's count can
  // fall to 0 while the request waits.
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      logic arriving;
      logic held;
      arriving = 1'b0;
      held     = 1'b0;
      for (int c = 0; c < NumRdClients; c++) begin
        arriving |= run_q && rd_req_valid_i[c] && !park_valid_q[c]
                    && (rd_req_i[c].session == SessionW'(s));
        held |= park_valid_q[c] && (park_q[c].session == SessionW'(s));
      end
      parked_d[s] = held || (arriving && at_limit[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        parked_q[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        parked_q[s] <= parked_d[s];
      end
    end
  end

  mme_axi_rr #(
      .Width(NumRdClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(eligible),
      .advance_i(window_ready),
      .grant_o  (grant)
  );

  always_comb begin
    picked_req    = '0;
    picked_client = '0;
    for (int c = 0; c < NumRdClients; c++) begin
      rd_req_ready_o[c] = park_take[c] || (grant[c] && window_ready && !park_go[c]);
      if (grant[c]) begin
        picked_req    = candidate[c];
        picked_client = AxiClientW'(c);
      end
    end
  end

  assign issue_inc     = (grant != '0) && window_ready;
  assign issue_session = picked_req.session;

  // ==========================================================================
  // Error queue claims
  // ==========================================================================

  // A client is granted only while its own error queue can take every request
  // it has in the window check, so a failed burst is always accepted at
  // dispatch and never holds the pipeline for other clients. A passing burst
  // returns its claim at dispatch, a failed one after its last error beat.
  // With one entry more than the window stages, a client with only passing
  // bursts is never held back by its claims.
  logic ar_done[NumRdClients];

  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      claim_room[c] = (claim_q[c] < ClaimW'(ErrorDepth));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumRdClients; c++) begin
        claim_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumRdClients; c++) begin
        claim_q[c] <= claim_q[c]
                      + ClaimW'(grant[c] && window_ready)
                      - ClaimW'(ar_done[c])
                      - ClaimW'(error_done[c]);
      end
    end
  end

  // ==========================================================================
  // Window check
  // ==========================================================================

  logic                         checked_valid;
  logic                         checked_ready;
  axi_rd_req_t                  checked_req;
  logic        [AxiClientW-1:0] checked_client;
  logic                         checked_pass;

  mme_axi_window #(
      .CheckWrite(1'b0)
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

  logic                     ar_push_ready;
  logic                     ar_push;
  logic                     error_push;
  ar_beat_t                 ar_push_data;
  error_burst_t             error_push_data;
  logic         [RdIdW-1:0] issue_id;

  assign checked_ready             = !checked_pass || ar_push_ready;
  assign ar_push                   = checked_valid && checked_pass && ar_push_ready;
  assign error_push                = checked_valid && !checked_pass;
  assign issue_id                  = {checked_client[RdClientW-1:0], checked_req.tag};

  assign ar_push_data.id           = {checked_client, checked_req.tag};
  assign ar_push_data.addr         = checked_req.addr;
  assign ar_push_data.len          = checked_req.len;

  assign error_push_data.tag       = checked_req.tag;
  assign error_push_data.last_beat = checked_req.len[BeatW-1:0];
  assign error_push_data.session   = checked_req.session;

  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      ar_done[c] = ar_push && (checked_client == AxiClientW'(c));
    end
  end

  assign refuse                 = error_push;
  assign refuse_session         = checked_req.session;

  assign win_fault_valid_o      = error_push;
  assign win_fault_o.session    = checked_req.session;
  assign win_fault_o.job_seq    = checked_req.job_seq;
  assign win_fault_o.code       = ErrWindowFault;
  assign win_fault_o.write      = 1'b0;
  assign win_fault_o.completion = 1'b0;

  mme_fifo #(
      .data_t(ar_beat_t),
      .Depth (2)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (checked_valid && checked_pass),
      .in_ready_o (ar_push_ready),
      .in_data_i  (ar_push_data),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}),
      .count_o    ()
  );

  // ==========================================================================
  // Owner table
  // ==========================================================================

  logic   r_accept;
  owner_t issue_owner;
  owner_t beat_owner;

  assign issue_owner.session = checked_req.session;
  assign issue_owner.job_seq = checked_req.job_seq;
  assign r_accept            = m_axi_rvalid_i && m_axi_rready_o;

  mme_ram_1r1w #(
      .Depth(NumRdIds),
      .Width($bits(owner_t))
  ) u_owner (
      .clk_i  (clk_i),
      .we_i   (ar_push),
      .waddr_i(issue_id),
      .wdata_i(issue_owner),
      .re_i   (r_accept),
      .raddr_i(m_axi_rid_i[RdIdW-1:0]),
      .rdata_o(beat_owner)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic                beat_valid_q;
  logic [   RdIdW-1:0] beat_id_q;
  logic [AxiDataW-1:0] beat_data_q;
  logic                beat_error_q;
  logic                beat_last_q;
  logic [NumRdIds-1:0] burst_error_q;
  logic [NumRdIds-1:0] outstanding_q;
  logic [   RdIdW-1:0] beat_index;
  logic                burst_failed;

  // Every beat and fault is taken without backpressure.
  assign m_axi_rready_o = run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= r_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_accept) begin
      beat_id_q    <= m_axi_rid_i[RdIdW-1:0];
      beat_data_q  <= m_axi_rdata_i;
      beat_error_q <= m_axi_rresp_i[1];
      beat_last_q  <= m_axi_rlast_i;
    end
  end

  assign beat_index   = beat_id_q;
  assign burst_failed = burst_error_q[beat_index] || beat_error_q;
  assign rsp_dec      = beat_valid_q && beat_last_q;
  assign rsp_session  = beat_owner.session;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_error_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (beat_valid_q) begin
        burst_error_q[beat_index] <= burst_failed && !beat_last_q;
      end
      if (beat_valid_q && beat_last_q) begin
        outstanding_q[beat_index] <= 1'b0;
      end
      if (ar_push) begin
        outstanding_q[issue_id] <= 1'b1;
      end
    end
  end

  assign rsp_fault_valid_o   = beat_valid_q && beat_last_q && burst_failed;
  assign rsp_fault_o.session = beat_owner.session;
  assign rsp_fault_o.job_seq = beat_owner.job_seq;
  assign rsp_fault_o.code    = ErrReadError;
  assign rsp_fault_o.write   = 1'b0;
  assign rsp_fault_o.completion = 1'b0;

  // ==========================================================================
  // Window fault beats
  // ==========================================================================

  logic                         error_valid [NumRdClients];
  logic                         error_ready [NumRdClients];
  error_burst_t                 error_head  [NumRdClients];
  logic         [    BeatW-1:0] error_beat_q[NumRdClients];
  logic                         error_send  [NumRdClients];
  logic                         error_last  [NumRdClients];
  logic         [RdClientW-1:0] beat_client;

  assign beat_client = beat_id_q[RdIdW-1:AxiTagW];

  for (genvar c = 0; c < NumRdClients; c++) begin : g_error
    mme_fifo #(
        .data_t(error_burst_t),
        .Depth (ErrorDepth)
    ) u_error_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (error_push && (checked_client == AxiClientW'(c))),
        .in_ready_o (error_ready[c]),
        .in_data_i  (error_push_data),
        .out_valid_o(error_valid[c]),
        .out_ready_i(error_done[c]),
        .out_data_o (error_head[c]),
        .count_o    ()
    );

    // R data has the client output first; fault beats fill its other cycles.
    assign error_send[c]    = error_valid[c] && !(beat_valid_q && (beat_client == RdClientW'(c)));
    assign error_last[c]    = (error_beat_q[c] == error_head[c].last_beat);
    assign error_done[c]    = error_send[c] && error_last[c];
    assign error_session[c] = error_head[c].session;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        error_beat_q[c] <= '0;
      end else if (error_send[c]) begin
        error_beat_q[c] <= error_last[c] ? '0 : error_beat_q[c] + BeatW'(1);
      end
    end

    `MME_ASSERT(a_error_room, !(error_push && (checked_client == AxiClientW'(c))) || error_ready[c],
                clk_i, rst_ni)
    `MME_ASSERT(a_claim_bound, claim_q[c] <= ClaimW'(ErrorDepth), clk_i, rst_ni)
    `MME_ASSERT(a_owed_error, !error_done[c] || (owed_q[error_session[c]] != '0), clk_i, rst_ni)
  end

  // ==========================================================================
  // Client responses
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      if (beat_valid_q && (beat_client == RdClientW'(c))) begin
        rd_rsp_valid_o[c] = 1'b1;
        rd_rsp_o[c].tag   = beat_id_q[AxiTagW-1:0];
        rd_rsp_o[c].data  = beat_data_q;
        rd_rsp_o[c].last  = beat_last_q;
        rd_rsp_o[c].err   = beat_error_q ? ErrReadError : ErrNone;
      end else begin
        rd_rsp_valid_o[c] = error_send[c];
        rd_rsp_o[c].tag   = error_head[c].tag;
        rd_rsp_o[c].data  = '0;
        rd_rsp_o[c].last  = error_last[c];
        rd_rsp_o[c].err   = ErrWindowFault;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_rid_client, !m_axi_rvalid_i || (m_axi_rid_i[AxiIdW-1:RdIdW] == '0), clk_i, rst_ni)
  `MME_ASSERT(a_rid_outstanding, !beat_valid_q || outstanding_q[beat_index], clk_i, rst_ni)
  `MME_ASSERT(a_tag_unique, !ar_push || !outstanding_q[issue_id], clk_i, rst_ni)
  `MME_ASSERT(a_rready_high, !run_q || m_axi_rready_o, clk_i, rst_ni)
  `MME_ASSERT(a_issue_below_limit, !issue_inc || !at_limit[issue_session], clk_i, rst_ni)
  `MME_ASSERT(a_count_issue, !issue_inc || (count_q[issue_session] != '1), clk_i, rst_ni)
  `MME_ASSERT(a_count_rsp, !rsp_dec || (count_q[rsp_session] != '0), clk_i, rst_ni)
  `MME_ASSERT(a_count_refuse, !refuse || (count_q[refuse_session] != '0), clk_i, rst_ni)

  for (genvar s = 0; s < NumSessions; s++) begin : g_limit
    `MME_ASSERT(a_limit_nonzero, limit_q[s] != '0, clk_i, rst_ni)
  end

  for (genvar c = 0; c < NumRdClients; c++) begin : g_park
    `MME_ASSERT(a_parked_busy, !park_valid_q[c] || busy_o[park_q[c].session], clk_i, rst_ni)
  end

endmodule
