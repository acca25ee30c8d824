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
  input  logic [3:0]                         sess_rect_i,
  input  logic [3:0]                         sess_clear_i,
  input  logic                               grant_ready_i,
  input  logic                               quantum_end_valid_i,
  input  logic [QuantumW-1:0]                quantum_end_count_i
);

  localparam int unsigned NumSess   = 4;
`ifdef WAIT_LEMMAS
  localparam int unsigned WaitW     = 2;
`else
  localparam int unsigned WaitW     = 7;
`endif
  localparam int unsigned LiveBound = 1;
  localparam int unsigned WeightMax = 8;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  sess_cfg_t           cfg      [NumSess];
  logic [QuantumW-1:0] avail    [NumSess];
  logic                resident [NumSess];
  logic                rect     [NumSess];
  logic                clear    [NumSess];
  logic                grant_valid;
  grant_t              grant;
  grant_t              quantum_end;

  always_comb begin
    for (int s = 0; s < NumSess; s++) begin
      cfg[s]      = sess_cfg_i[s];
      avail[s]    = sess_avail_i[s];
      resident[s] = resident_i[s];
      rect[s]     = sess_rect_i[s];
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
    .sess_rect_i        (rect),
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
`ifndef WAIT_ANY_WEIGHT
      // the bound is proved for weights up to eight
      assume (sess_cfg_i[s].weight <= 8'(WeightMax));
`endif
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

  // Grants to other sessions are counted while a session waits. A live session
  // waits while it is eligible with a token and first among live sessions by
  // priority. An on-demand session waits while it is eligible and no live
  // session is eligible with a token.
  localparam int unsigned BudgetW = 12;

  typedef logic [BudgetW-1:0] budget_t;

  logic [WaitW-1:0] live_wait_q [NumSess];
  logic [WaitW-1:0] vod_wait_q  [NumSess];
  logic             live_first  [NumSess];
  logic             live_waits  [NumSess];
  logic             vod_waits   [NumSess];
  logic             token_free;
  budget_t          vod_bound   [NumSess];

  always @(*) begin
    token_free = 1'b1;
    for (int s = 0; s < NumSess; s++) begin
      if (u_dut.live_q[s] && u_dut.eligible[s] && (u_dut.cap_level_q[s] >= 12'd256)) token_free = 1'b0;
    end
    for (int x = 0; x < NumSess; x++) begin
      live_first[x] = 1'b1;
      vod_bound[x]  = budget_t'(1);
      for (int y = 0; y < NumSess; y++) begin
        if (y != x && u_dut.live_q[y]) begin
          if ((u_dut.priority_q[y] > u_dut.priority_q[x])
              || ((u_dut.priority_q[y] == u_dut.priority_q[x]) && (y < x))) live_first[x] = 1'b0;
        end
        if (y != x && !u_dut.live_q[y]) vod_bound[x] = vod_bound[x] + budget_t'(2) * budget_t'(u_dut.weight_q[y]);
      end
      live_waits[x] = u_dut.live_q[x] && live_first[x] && u_dut.eligible[x]
                      && (u_dut.cap_level_q[x] >= 12'd256);
      vod_waits[x]  = !u_dut.live_q[x] && u_dut.eligible[x] && token_free;
    end
  end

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

  // A waiting on-demand session is fresh once a grant has gone to another
  // session during its wait, because every pick starts at least four cycles
  // after a grant and so sees it as eligible.
  logic [4:0] gap_q;
  logic       fresh [NumSess];
  logic [1:0] pointer;

  assign pointer = u_dut.vod_pointer_q;

  always @(*) begin
    for (int x = 0; x < NumSess; x++) fresh[x] = (vod_wait_q[x] != '0);
  end

  // cycles since the last grant, up to 16
  always @(posedge clk_i) begin
    if (!rst_ni) gap_q <= 5'd16;
    else if (grant_fire) gap_q <= '0;
    else if (gap_q < 5'd16) gap_q <= gap_q + 5'd1;
  end

  // Budget: the grants that on-demand sessions from the pointer up to a
  // waiting session can still take before it. A visit starts with at most
  // min(deficit, weight) + weight and each of its quanta takes at least one
  // SB or ends it.
  budget_t cost   [NumSess];
  budget_t budget [NumSess];
  logic    own_quantum [NumSess];
  logic    own_offer   [NumSess];

  always @(*) begin
    for (int y = 0; y < NumSess; y++) begin
      budget_t deficit;
      budget_t weight;
      budget_t fresh_visit;
      deficit        = budget_t'(u_dut.deficit_q[y]);
      weight         = budget_t'(u_dut.weight_q[y]);
      fresh_visit    = ((deficit > weight) ? weight : deficit) + weight;
      own_quantum[y] = (u_dut.outstanding_q || u_dut.end_valid_q) && (u_dut.granted_session_q == 2'(y))
                       && (u_dut.granted_kind_q == 2'd1);
      own_offer[y]   = u_dut.offer_q && (u_dut.granted_session_q == 2'(y)) && (u_dut.granted_kind_q == 2'd1);
      if (u_dut.live_q[y]) cost[y] = '0;
      else if (own_quantum[y]) cost[y] = (deficit == '0) ? '0 : deficit - budget_t'(1);
      else if (own_offer[y]) cost[y] = u_dut.grant_continue_q ? ((deficit == '0) ? budget_t'(1) : deficit)
                                                               : fresh_visit;
      else if ((pointer == 2'(y)) && u_dut.visit_open_q) cost[y] = deficit;
      else cost[y] = fresh_visit;
    end
    for (int x = 0; x < NumSess; x++) begin
      logic reached;
      reached   = 1'b0;
      budget[x] = '0;
      for (int k = 0; k < NumSess; k++) begin
        logic [1:0] y;
        y = pointer + 2'(k);
        if (y == 2'(x)) reached = 1'b1;
        if (!reached) budget[x] = budget[x] + cost[y];
      end
    end
  end

`ifdef WAIT_BOUND
  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      assert (!(u_dut.offer_q && u_dut.outstanding_q));
      assert (gap_q <= 5'd16);
      if (u_dut.u_pick.pick_valid_q) assert (u_dut.u_pick.pick_kind_q != 2'd3);
      if (u_dut.load_valid_q) assert (u_dut.load_kind_q != 2'd3);
      if (u_dut.size_valid_q) assert (u_dut.size_kind_q != 2'd3);
      if (u_dut.count_valid_q) assert (u_dut.count_kind_q != 2'd3);
      if (u_dut.offer_q || u_dut.outstanding_q || u_dut.end_valid_q) assert (u_dut.granted_kind_q != 2'd3);
      // kinds match the class of their session
      if (u_dut.u_pick.pick_valid_q && u_dut.u_pick.pick_found_q)
        assert ((u_dut.u_pick.pick_kind_q == 2'd1) == !u_dut.live_q[u_dut.u_pick.pick_session_q]);
      if (u_dut.load_valid_q) assert ((u_dut.load_kind_q == 2'd1) == !u_dut.live_q[u_dut.load_session_q]);
      if (u_dut.size_valid_q) assert ((u_dut.size_kind_q == 2'd1) == !u_dut.live_q[u_dut.size_session_q]);
      if (u_dut.count_valid_q) assert ((u_dut.count_kind_q == 2'd1) == !u_dut.live_q[u_dut.count_session_q]);
      if (u_dut.offer_q || u_dut.outstanding_q || u_dut.end_valid_q)
        assert ((u_dut.granted_kind_q == 2'd1) == !u_dut.live_q[u_dut.granted_session_q]);
      if (!u_dut.outstanding_q && !u_dut.offer_q) assert (gap_q >= 5'd4 - 5'(u_dut.settle_q));
      // no pick is in flight while a quantum is offered, runs or has just ended
      if (u_dut.outstanding_q || u_dut.offer_q || u_dut.end_valid_q)
        assert (!u_dut.u_pick.group_probe_q && !u_dut.u_pick.pick_valid_q && !u_dut.load_valid_q
                && !u_dut.size_valid_q && !u_dut.count_valid_q);
      if (u_dut.u_pick.group_probe_q) assert (gap_q >= 5'd5);
      if (u_dut.u_pick.pick_valid_q) assert (gap_q >= 5'd6);
      if (u_dut.load_valid_q) assert (gap_q >= 5'd7);
      if (u_dut.size_valid_q) assert (gap_q >= 5'd8);
      if (u_dut.count_valid_q) assert (gap_q >= 5'd9);
      if (u_dut.offer_q) assert (gap_q >= 5'd10);
    end
  end

  // the weight carried with a quantum is its session's weight
  always @(posedge clk_i) begin
    if (rst_ni && !init_q && settled_q) begin
      if (u_dut.load_valid_q) assert (u_dut.load_weight_q == u_dut.weight_q[u_dut.load_session_q]);
      if (u_dut.size_valid_q) assert (u_dut.size_weight_q == u_dut.weight_q[u_dut.size_session_q]);
      if (u_dut.count_valid_q) assert (u_dut.count_weight_q == u_dut.weight_q[u_dut.count_session_q]);
      if (u_dut.offer_q) assert (u_dut.grant_weight_q == u_dut.weight_q[u_dut.granted_session_q]);
    end
  end
`endif

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      for (int x = 0; x < NumSess; x++) begin
`ifdef WAIT_BOUND
        // an on-demand quantum belongs to the visit at the pointer
        assert (u_dut.outstanding_q == outstanding_q);
        if ((u_dut.outstanding_q || u_dut.end_valid_q || (u_dut.offer_q && u_dut.grant_continue_q))
            && (u_dut.granted_kind_q == 2'd1)) begin
          assert ((pointer == u_dut.granted_session_q) && u_dut.visit_open_q);
        end
        // the session of a running quantum has not waited since its grant
        if ((u_dut.outstanding_q || u_dut.end_valid_q) && (u_dut.granted_session_q == 2'(x)))
          assert (vod_wait_q[x] == '0);
        // the session holding the pointer has waited at most one grant since
        // its own, the offer that was already made when it became eligible
        if ((pointer == 2'(x)) && u_dut.visit_open_q) assert (vod_wait_q[x] <= WaitW'(1));
        // deficits stay within two weights
        if (settled_q) assert (u_dut.deficit_q[x] <= 9'(2) * 9'(u_dut.weight_q[x]));
        // an offer never passes over a fresh waiting on-demand session and
        // goes to no live session
        if (grant_valid && vod_waits[x] && fresh[x] && (grant.session != SessionW'(x))) begin
          assert (u_dut.granted_kind_q == 2'd1);
          assert (2'(grant.session[1:0] - pointer) < 2'(2'(x) - pointer));
        end
        // the same holds for every pick in flight
        if (vod_waits[x] && fresh[x]) begin
          if (u_dut.u_pick.pick_valid_q) assert (u_dut.u_pick.pick_found_q);
          if (u_dut.u_pick.pick_valid_q && (u_dut.u_pick.pick_session_q != 2'(x))) begin
            assert (u_dut.u_pick.pick_kind_q == 2'd1);
            assert (2'(u_dut.u_pick.pick_session_q - pointer) < 2'(2'(x) - pointer));
          end
          if (u_dut.load_valid_q && (u_dut.load_session_q != 2'(x))) begin
            assert (u_dut.load_kind_q == 2'd1);
            assert (2'(u_dut.load_session_q - pointer) < 2'(2'(x) - pointer));
          end
          if (u_dut.size_valid_q && (u_dut.size_session_q != 2'(x))) begin
            assert (u_dut.size_kind_q == 2'd1);
            assert (2'(u_dut.size_session_q - pointer) < 2'(2'(x) - pointer));
          end
          if (u_dut.count_valid_q && (u_dut.count_session_q != 2'(x))) begin
            assert (u_dut.count_kind_q == 2'd1);
            assert (2'(u_dut.count_session_q - pointer) < 2'(2'(x) - pointer));
          end
        end
        // grants before a waiting session fit in the budget, so the wait is
        // bounded
`ifndef WAIT_LEMMAS
        if (settled_q && vod_waits[x]) assert (budget_t'(vod_wait_q[x]) + budget[x] <= vod_bound[x]);
        assert (budget_t'(vod_wait_q[x]) <= vod_bound[x]);
`endif
`else
        assert (live_wait_q[x] <= WaitW'(LiveBound));
        // once another grant has gone by, the next offer is the waiting one
        if (live_waits[x] && (live_wait_q[x] != '0) && grant_valid) assert (grant.session == SessionW'(x));
`endif
      end
    end
  end

  // ==========================================================================
  // Grant progress
  // ==========================================================================

`ifdef PROGRESS
  // The grant is always taken and the engine ends every quantum within
  // QuantumEnd cycles of its grant, the bound proved on the descriptor
  // engine with the token stream ready. A waiting session then sees the
  // next grant, its own or another's, within GrantGap cycles, so its wait in
  // cycles is at most GrantGap times one more than its bound in grants.
  localparam int unsigned QuantumEnd = 13;
  localparam int unsigned GrantGap   = 26;
  localparam int unsigned AgeW       = 6;

  logic [AgeW-1:0] quantum_age_q;
  logic [AgeW-1:0] grant_gap_q [NumSess];
  logic [13:0]     inputs;
  logic [13:0]     inputs_q;
  logic            inputs_moved;

  // The gap restarts when the inputs that eligibility reads change (a
  // session's SBs left going to or from zero, its residency or RECT, ENABLE,
  // QUIESCE) or a session is cleared, because each of these restarts the
  // pick.
  always @(*) begin
    inputs[0] = enable_i;
    inputs[1] = quiesce_i;
    for (int s = 0; s < NumSess; s++) begin
      inputs[2 + s] = (sess_avail_i[s] != '0);
      inputs[6 + s] = resident_i[s];
      inputs[10 + s] = sess_rect_i[s];
    end
  end

  assign inputs_moved = (inputs != inputs_q) || (sess_clear_i != '0);

  // stage of the oldest pick in flight
  logic [2:0] oldest;

  always @(*) begin
    oldest = 3'd0;
    if (u_dut.u_pick.group_probe_q) oldest = 3'd1;
    if (u_dut.u_pick.pick_valid_q) oldest = 3'd2;
    if (u_dut.load_valid_q) oldest = 3'd3;
    if (u_dut.size_valid_q) oldest = 3'd4;
    if (u_dut.count_valid_q) oldest = 3'd5;
  end

  always @(*) begin
    if (!init_q) begin
      assume (grant_ready_i);
      if (outstanding_q && (quantum_age_q >= AgeW'(QuantumEnd))) assume (quantum_end_valid_i);
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      quantum_age_q <= '0;
      for (int x = 0; x < NumSess; x++) grant_gap_q[x] <= '0;
    end else begin
      if (!outstanding_q || quantum_end_valid_i) quantum_age_q <= '0;
      else if (quantum_age_q != '1) quantum_age_q <= quantum_age_q + AgeW'(1);
      inputs_q <= inputs;
      for (int x = 0; x < NumSess; x++) begin
        if (grant_fire || inputs_moved || !(live_waits[x] || vod_waits[x])) grant_gap_q[x] <= '0;
        else if (grant_gap_q[x] != '1) grant_gap_q[x] <= grant_gap_q[x] + AgeW'(1);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      for (int x = 0; x < NumSess; x++) assert (grant_gap_q[x] <= AgeW'(GrantGap));
      if (outstanding_q) assert (quantum_age_q <= AgeW'(QuantumEnd));

      // Each step from a quantum end to the next offer takes one cycle: the
      // end, three settle cycles, the probe and five pick stages. A visit
      // that loses its deficit at the end adds a second settle. A pick that
      // finds no session or no SB is one made before the wait began.
      for (int x = 0; x < NumSess; x++) begin
        if (outstanding_q) assert (grant_gap_q[x] <= quantum_age_q);
        if (u_dut.end_valid_q) assert (grant_gap_q[x] <= AgeW'(QuantumEnd + 1));
        if (!outstanding_q && !u_dut.offer_q && (u_dut.settle_q != '0))
          assert (grant_gap_q[x] + AgeW'(u_dut.settle_q) <= AgeW'(QuantumEnd + 7));
        if (!outstanding_q && !u_dut.offer_q && (u_dut.settle_q == '0))
          assert (grant_gap_q[x] <= AgeW'(QuantumEnd + 7) + AgeW'(oldest));
        if (u_dut.offer_q) assert (grant_gap_q[x] <= AgeW'(GrantGap));
        if (u_dut.visit_lost) assert (grant_gap_q[x] <= AgeW'(QuantumEnd + 3));
`ifdef PICK_LEMMAS
        if (u_dut.u_pick.pick_valid_q && !u_dut.u_pick.pick_found_q && !inputs_moved)
          assert (grant_gap_q[x] <= AgeW'(3));
        if (u_dut.count_valid_q && !u_dut.offer_load && !u_dut.offer_q && !u_dut.outstanding_q && !inputs_moved)
          assert (grant_gap_q[x] <= AgeW'(6));
`endif
      end

      // configuration registers follow the stable inputs after one cycle
      if (age_q != '0) begin
        for (int s = 0; s < NumSess; s++) begin
          assert (u_dut.live_q[s] == (sess_cfg_i[s].sess_class == ClassLive));
          assert (u_dut.priority_q[s] == sess_cfg_i[s].priority_level);
          assert (u_dut.rate_q[s] == sess_cfg_i[s].bw_rate);
          assert (u_dut.weight_q[s] == ((sess_cfg_i[s].weight == '0) ? 8'd1 : sess_cfg_i[s].weight));
        end
      end
    end
  end
`endif

  // ==========================================================================
  // VoD bound at every WEIGHT, by lemmas
  // ==========================================================================

`ifdef WAIT_LEMMAS
  // The budget sum is replaced by two lemmas of narrow width, which hold at
  // every WEIGHT: the pointer moves only toward a fresh waiting session
  // unless it leaves that session's own visit, and a visit takes at most
  // 2 x WEIGHT grants. With the lemmas above (no offer
  // passes over a fresh waiting session, every on-demand quantum belongs to
  // the visit at the pointer), a waiting session sees at most one offer
  // made before its wait and then one visit of each session ahead of it.
  typedef logic [8:0] visit_t;

  visit_t     visit_grants_q [NumSess];
  logic [1:0] pointer_q;
  logic       fresh_wait_q [NumSess];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int y = 0; y < NumSess; y++) begin
        visit_grants_q[y] <= '0;
        fresh_wait_q[y]   <= 1'b0;
      end
    end else begin
      for (int y = 0; y < NumSess; y++) begin
        if (grant_fire && (u_dut.granted_kind_q == 2'd1) && (u_dut.granted_session_q == 2'(y))) begin
          visit_grants_q[y] <= u_dut.grant_continue_q ? visit_grants_q[y] + visit_t'(1) : visit_t'(1);
        end
        fresh_wait_q[y] <= vod_waits[y] && fresh[y];
      end
    end
    pointer_q <= pointer;
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      for (int y = 0; y < NumSess; y++) begin
        if ((pointer == 2'(y)) && u_dut.visit_open_q) begin
          assert (visit_grants_q[y] <= visit_t'(2) * visit_t'(u_dut.weight_q[y]));
          assert (!u_dut.live_q[y]);
          if ((u_dut.outstanding_q || u_dut.end_valid_q) && (u_dut.granted_session_q == 2'(y))
              && (u_dut.granted_kind_q == 2'd1))
            assert (10'(visit_grants_q[y]) + 10'(u_dut.deficit_q[y]) <= 10'(2) * 10'(u_dut.weight_q[y]) + 10'(1));
          else
            assert (10'(visit_grants_q[y]) + 10'(u_dut.deficit_q[y]) <= 10'(2) * 10'(u_dut.weight_q[y]));
        end
        // a visit continues only from a deficit of one or more, so a grant
        // still in the pick pipeline fits in the visit
        if (u_dut.offer_q && u_dut.grant_continue_q && (u_dut.granted_kind_q == 2'd1)
            && (u_dut.granted_session_q == 2'(y)))
          assert (visit_grants_q[y] < visit_t'(2) * visit_t'(u_dut.weight_q[y]));
        if (u_dut.count_valid_q && u_dut.count_continue_q && (u_dut.count_session_q == 2'(y)))
          assert (visit_grants_q[y] < visit_t'(2) * visit_t'(u_dut.weight_q[y]));
        if (u_dut.size_valid_q && u_dut.size_continue_q && (u_dut.size_session_q == 2'(y)))
          assert (visit_grants_q[y] < visit_t'(2) * visit_t'(u_dut.weight_q[y]));
        if (u_dut.load_valid_q && u_dut.load_continue_q && (u_dut.load_session_q == 2'(y)))
          assert (visit_grants_q[y] < visit_t'(2) * visit_t'(u_dut.weight_q[y]));
        if (fresh_wait_q[y] && vod_waits[y] && fresh[y] && (pointer_q != 2'(y)))
          assert (2'(2'(y) - pointer) <= 2'(2'(y) - pointer_q));

        // configuration registers follow the stable inputs after one cycle,
        // and no visit opens before they settle
        if (!settled_q) assert (!u_dut.visit_open_q);
        if (age_q != '0) begin
          assert (u_dut.live_q[y] == (sess_cfg_i[y].sess_class == ClassLive));
          assert (u_dut.weight_q[y] == ((sess_cfg_i[y].weight == '0) ? 8'd1 : sess_cfg_i[y].weight));
        end
      end
    end
  end
`endif

endmodule
