// ============================================================================
// mme_sched_formal.sv : scheduler proof harness at four sessions
// ============================================================================

module mme_sched_formal
  import mme_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  sess_cfg_t [3:0]                    sess_cfg_i,
  input  logic                               enable_i,
  input  logic                               quiesce_i,
  input  logic [3:0][QuantumW-1:0]           sess_avail_i,
  input  logic [3:0]                         resident_i,
  input  logic [3:0]                         sess_clear_i,
  input  logic                               grant_ready_i,
  input  logic                               quantum_end_valid_i,
  input  logic [QuantumW-1:0]                quantum_end_count_i
);

  localparam int unsigned NumSess   = 4;
  localparam int unsigned WaitW     = 6;
  localparam int unsigned LiveBound = 1;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  sess_cfg_t           cfg      [NumSess];
  logic [QuantumW-1:0] avail    [NumSess];
  logic                resident [NumSess];
  logic                clear    [NumSess];
  logic                grant_valid;
  grant_t              grant;
  grant_t              quantum_end;

  always_comb begin
    for (int s = 0; s < NumSess; s++) begin
      cfg[s]      = sess_cfg_i[s];
      avail[s]    = sess_avail_i[s];
      resident[s] = resident_i[s];
      clear[s]    = sess_clear_i[s];
    end
  end

  mme_sched #(
    .NumSess(NumSess)
  ) u_dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .sess_cfg_i         (cfg),
    .enable_i           (enable_i),
    .quiesce_i          (quiesce_i),
    .sess_avail_i       (avail),
    .resident_i         (resident),
    .sess_clear_i       (clear),
    .grant_valid_o      (grant_valid),
    .grant_ready_i      (grant_ready_i),
    .grant_o            (grant),
    .quantum_end_valid_i(quantum_end_valid_i),
    .quantum_end_i      (quantum_end)
  );

  // ==========================================================================
  // Abstract descriptor engine
  // ==========================================================================

  // The engine ends every quantum exactly once, with any count up to the
  // granted one, at any time after the grant. An early end with a short count
  // stands for a halt, an abort, a session reset or the end of the job.
  logic                init_q = 1'b1;
  logic                outstanding_q;
  grant_t              granted_q;
  logic                grant_fire;

  assign grant_fire          = grant_valid && grant_ready_i;
  assign quantum_end.session = granted_q.session;
  assign quantum_end.count   = quantum_end_count_i;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    assume (rst_ni == !init_q);
    assume (!quantum_end_valid_i || outstanding_q);
    assume (quantum_end_count_i <= granted_q.count);
    for (int s = 0; s < NumSess; s++) begin
      assume (sess_avail_i[s] <= QuantumW'(QuantumMax));
`ifdef WAIT_BOUND
      // small weights and no bandwidth regulation keep the wait proof small
      assume (sess_cfg_i[s].weight <= 8'd1);
      assume (sess_cfg_i[s].bw_rate == '0);
`endif
    end
  end

  sess_cfg_t [3:0] cfg_q;

  always @(posedge clk_i) begin
    cfg_q <= sess_cfg_i;
    if (!init_q) assume (sess_cfg_i == cfg_q);
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      granted_q     <= '0;
    end else begin
      if (grant_fire) begin
        outstanding_q <= 1'b1;
        granted_q     <= grant;
      end else if (quantum_end_valid_i) begin
        outstanding_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Exactly one quantum at a time
  // ==========================================================================

  logic                valid_q;
  logic                ready_q;
  grant_t              offer_q;
  logic                running_q;
  logic [QuantumW-1:0] avail_q [NumSess];
  logic [1:0]          ends_q;
  logic                granted_once_q;
  logic                cleared_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q        <= 1'b0;
      ready_q        <= 1'b0;
      ends_q         <= '0;
      granted_once_q <= 1'b0;
      cleared_q      <= 1'b0;
    end else begin
      valid_q   <= grant_valid;
      ready_q   <= grant_ready_i;
      offer_q   <= grant;
      running_q <= enable_i && !quiesce_i;
      for (int s = 0; s < NumSess; s++) avail_q[s] <= sess_avail_i[s];
      // a session clear while its offer waits may take its tokens away
      cleared_q <= grant_valid && !grant_fire && (cleared_q || clear[grant.session[1:0]]);
      if (grant_fire) begin
        ends_q         <= '0;
        granted_once_q <= 1'b1;
      end else if (quantum_end_valid_i && (ends_q != 2'd3)) begin
        ends_q <= ends_q + 2'd1;
      end
    end
  end

  // configuration registers follow the stable inputs after two cycles
  logic [1:0] age_q;
  logic       settled_q;

  always @(posedge clk_i) begin
    if (!rst_ni) age_q <= '0;
    else if (age_q != 2'd3) age_q <= age_q + 2'd1;
  end

  assign settled_q = (age_q == 2'd3);

`ifndef WAIT_BOUND
  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // (a) no grant is offered while a quantum is outstanding
      assert (!(grant_valid && outstanding_q));
      // (b) the scheduler sees every quantum end exactly once
      assert (u_dut.outstanding_q == outstanding_q);
      if (grant_fire) assert (!granted_once_q || (ends_q == 2'd1));
      if (granted_once_q) assert (ends_q == (outstanding_q ? 2'd0 : 2'd1));
      // an offer holds until it is taken
      if (valid_q && !ready_q) assert (grant_valid && (grant == offer_q));
      // (d) the granted session was eligible when the offer was made
      if (grant_valid) begin
        assert (grant.session < SessionW'(NumSess));
        assert ((grant.count != '0) && (grant.count <= QuantumW'(QuantumMax)));
      end
      if (grant_valid && !valid_q) begin
        assert (running_q);
        assert (avail_q[grant.session[1:0]] >= grant.count);
      end
      if (u_dut.charge_pending_q) begin
        assert ($signed({1'b0, u_dut.bw_level_q[u_dut.granted_session_q]}) + u_dut.bw_delta_q >= 0);
      end
      // the offer matches the class of its session and its buckets cover it
      if (grant_valid) begin
        if (u_dut.granted_kind_q == 2'd1) assert (!u_dut.live_q[u_dut.granted_session_q]);
        else assert (u_dut.live_q[u_dut.granted_session_q] && (u_dut.granted_kind_q != 2'd3));
        if (u_dut.granted_kind_q == 2'd0) begin
          assert (cleared_q || (u_dut.cap_level_q[u_dut.granted_session_q] >= {grant.count, 8'd0}));
        end
        if (u_dut.grant_regulated_q) begin
          assert (u_dut.bw_level_q[u_dut.granted_session_q][31:12] >= 20'(u_dut.charge_beats));
        end
      end
      assert (!(u_dut.end_valid_q && grant_valid));
      if (settled_q) begin
        for (int s = 0; s < NumSess; s++) begin
          assert (u_dut.bw_level_q[s] <= u_dut.bw_full_q[s]);
          assert (u_dut.cap_level_q[s] <= u_dut.cap_depth_q[s]);
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Bounded wait
  // ==========================================================================

  logic [WaitW-1:0] live_wait_q [NumSess];
  logic [WaitW-1:0] vod_wait_q  [NumSess];
  logic             live_first  [NumSess];
  logic             live_waits  [NumSess];
  logic             vod_waits   [NumSess];
  logic             token_free;
  logic [WaitW-1:0] vod_bound   [NumSess];

  // A live session waits with a token and the top priority among live
  // sessions (ties to the lower number). An on-demand session waits while no
  // live session is eligible with a token.
  always @(*) begin
    token_free = 1'b1;
    for (int s = 0; s < NumSess; s++) begin
      if (u_dut.live_q[s] && u_dut.eligible[s] && (u_dut.cap_level_q[s] >= 12'd256)) token_free = 1'b0;
    end
    for (int x = 0; x < NumSess; x++) begin
      live_first[x] = 1'b1;
      vod_bound[x]  = WaitW'(1);
      for (int y = 0; y < NumSess; y++) begin
        if (y != x && u_dut.live_q[y]) begin
          if ((u_dut.priority_q[y] > u_dut.priority_q[x])
              || ((u_dut.priority_q[y] == u_dut.priority_q[x]) && (y < x))) live_first[x] = 1'b0;
        end
        if (y != x) vod_bound[x] = vod_bound[x] + WaitW'(2) * WaitW'(u_dut.weight_q[y]);
      end
      live_waits[x] = u_dut.live_q[x] && live_first[x] && u_dut.eligible[x]
                      && (u_dut.cap_level_q[x] >= 12'd256);
      vod_waits[x]  = !u_dut.live_q[x] && u_dut.eligible[x] && token_free;
    end
  end

  // An offer counts as fresh for a waiting on-demand session when the wait
  // had begun before the probe behind the offer was launched.
  localparam int unsigned FreshAge = 8;

  logic [3:0] vod_age_q   [NumSess];
  logic       fresh_q     [NumSess];
  logic       fresh       [NumSess];
  logic       offer_rise;
  logic [1:0] pointer;

  assign offer_rise = grant_valid && !valid_q;
  assign pointer    = u_dut.vod_pointer_q;

  always @(*) begin
    for (int x = 0; x < NumSess; x++) begin
      fresh[x] = offer_rise ? (vod_age_q[x] >= 4'(FreshAge)) : fresh_q[x];
    end
  end

  always @(posedge clk_i) begin
    for (int x = 0; x < NumSess; x++) begin
      fresh_q[x] <= fresh[x];
      if (!rst_ni || !vod_waits[x]) vod_age_q[x] <= '0;
      else if (vod_age_q[x] != '1) vod_age_q[x] <= vod_age_q[x] + 4'd1;
    end
  end

`ifndef WAIT_BOUND
  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      for (int x = 0; x < NumSess; x++) begin
        if (offer_rise && fresh[x] && vod_waits[x]) begin
          // the pointer never passes over a waiting on-demand session
          if ((u_dut.granted_kind_q == 2'd1) && (grant.session != SessionW'(x))) begin
            assert (2'(grant.session[1:0] - pointer) < 2'(2'(x) - pointer));
          end
          // and live sessions without tokens wait behind it
          assert (u_dut.granted_kind_q != 2'd2);
        end
      end
    end
  end
`endif

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int x = 0; x < NumSess; x++) begin
        live_wait_q[x] <= '0;
        vod_wait_q[x]  <= '0;
      end
    end else begin
      for (int x = 0; x < NumSess; x++) begin
        if (!live_waits[x] || (grant_fire && grant.session == SessionW'(x))) live_wait_q[x] <= '0;
        else if (grant_fire && (live_wait_q[x] != '1)) live_wait_q[x] <= live_wait_q[x] + WaitW'(1);
        if (!vod_waits[x] || (grant_fire && grant.session == SessionW'(x))) vod_wait_q[x] <= '0;
        else if (grant_fire && (vod_wait_q[x] != '1)) vod_wait_q[x] <= vod_wait_q[x] + WaitW'(1);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      for (int x = 0; x < NumSess; x++) begin
        // (c) grants to other sessions while the session waits
`ifdef WAIT_BOUND
        assert (vod_wait_q[x] <= vod_bound[x]);
`else
        assert (live_wait_q[x] <= WaitW'(LiveBound));
        // once another grant has gone by, the next offer is the waiting one
        if (live_waits[x] && (live_wait_q[x] != '0) && grant_valid) assert (grant.session == SessionW'(x));
`endif
      end
    end
  end

endmodule
