// ============================================================================
// tb_mme_sched.sv : scheduler testbench with a behavioural descriptor engine
// ============================================================================

// The descriptor model keeps its counters in variables updated by blocking
// assignment inside clocked blocks, and mixes int with field widths, so
// helpers take int arguments wider than the fields they fill.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_mme_sched;
  import mme_pkg::*;

  localparam int unsigned NumSess   = NumSessions;
  localparam int unsigned SbPeriod  = 6;
  localparam int unsigned Watchdog  = 400000;
  localparam int unsigned FairSbs   = 2000;
  localparam int unsigned LiveBound = 1;
  localparam int unsigned JobGap    = 3;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(string message);
    $display("FAIL tb_mme_sched: %s", message);
    $fatal(1, "tb_mme_sched: %s", message);
  endfunction

  initial begin : watchdog
    repeat (Watchdog) @(posedge clk);
    fail("cycle watchdog expired");
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  sess_cfg_t           sess_cfg   [NumSess];
  logic                enable;
  logic                quiesce;
  logic [QuantumW-1:0] sess_avail [NumSess];
  logic                resident   [NumSess];
  logic                sess_rect  [NumSess];
  logic                sess_clear [NumSess];
  logic                grant_valid;
  logic                grant_ready;
  grant_t              grant;
  logic                end_valid;
  grant_t              quantum_end;

  mme_sched u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .sess_cfg_i         (sess_cfg),
    .enable_i           (enable),
    .quiesce_i          (quiesce),
    .sess_avail_i       (sess_avail),
    .resident_i         (resident),
    .sess_rect_i        (sess_rect),
    .sess_clear_i       (sess_clear),
    .grant_valid_o      (grant_valid),
    .grant_ready_i      (grant_ready),
    .grant_o            (grant),
    .quantum_end_valid_i(end_valid),
    .quantum_end_i      (quantum_end)
  );

  tb_mme_sched_ref #(
    .NumSess    (NumSess),
    .ReportLimit(400),
    .AlwaysOn   (1'b1)
  ) u_ref (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .sess_cfg_i         (sess_cfg),
    .enable_i           (enable),
    .quiesce_i          (quiesce),
    .sess_avail_i       (sess_avail),
    .resident_i         (resident),
    .sess_rect_i        (sess_rect),
    .sess_clear_i       (sess_clear),
    .grant_valid_i      (grant_valid),
    .grant_ready_i      (grant_ready),
    .grant_i            (grant),
    .quantum_end_valid_i(end_valid),
    .quantum_end_i      (quantum_end)
  );

  // ==========================================================================
  // Behavioural descriptor engine
  // ==========================================================================

  // Each SB takes SbPeriod cycles to be accepted. A session halts when the
  // model is told to, which ends its quantum early and drops its SBs to zero.
  // With rect_percent set, each new job draws its RECT bit, which changes
  // only while the session has no SB to grant, as in the descriptor engine.
  int unsigned remaining   [NumSess];
  int unsigned accepted_sb [NumSess];
  int unsigned granted_sb  [NumSess];
  int unsigned grants_to   [NumSess];
  int unsigned total_sb;
  int unsigned total_grants;
  int unsigned early_ends;
  int unsigned halt_percent;
  int unsigned rect_percent;
  int unsigned live_demand_period;
  int          live_demand_session;
  logic        halted      [NumSess];
  int          zero_end_session;
  int unsigned job_sbs     [NumSess];
  int unsigned job_left    [NumSess];
  int unsigned job_gap     [NumSess];
  int unsigned grant_log_session [$];
  int unsigned grant_log_count   [$];

  logic        busy_q;
  int unsigned quantum_session;
  int unsigned quantum_count;
  int unsigned quantum_accepted;
  int unsigned sb_timer;
  int unsigned sb_period;

  always_comb begin
    for (int s = 0; s < NumSess; s++) begin
      int unsigned avail;
      avail = (remaining[s] > 8) ? 8 : remaining[s];
      if (job_sbs[s] != 0 && job_left[s] < avail) avail = job_left[s];
      sess_avail[s] = (halted[s] || job_gap[s] != 0) ? '0 : QuantumW'(avail);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      end_valid   <= 1'b0;
      quantum_end <= '0;
      grant_ready <= 1'b0;
    end else begin
      end_valid   <= 1'b0;
      grant_ready <= ($urandom % 4 != 0);
      for (int s = 0; s < NumSess; s++) begin
        if (job_gap[s] != 0 && !(busy_q && quantum_session == s)) job_gap[s] -= 1;
      end

      if (grant_valid && grant_ready) begin
        if (busy_q) fail("grant taken while a quantum is outstanding");
        quantum_session  = int'(grant.session);
        quantum_count    = int'(grant.count);
        quantum_accepted = 0;
        sb_timer         = sb_period;
        granted_sb[quantum_session] += quantum_count;
        grants_to[quantum_session]  += 1;
        total_grants += 1;
        grant_log_session.push_back(quantum_session);
        grant_log_count.push_back(quantum_count);
        busy_q <= 1'b1;
      end else if (busy_q) begin
        logic finish;
        finish = 1'b0;
        sb_timer = sb_timer - 1;
        if (sb_timer == 0) begin
          sb_timer = sb_period;
          if (halted[quantum_session] || ($urandom % 100 < halt_percent)
              || (int'(quantum_session) == zero_end_session)) begin
            finish = 1'b1;
            early_ends += 1;
            if (int'(quantum_session) == zero_end_session) zero_end_session = -1;
          end else begin
            quantum_accepted += 1;
            accepted_sb[quantum_session] += 1;
            remaining[quantum_session] -= 1;
            if (job_sbs[quantum_session] != 0) begin
              job_left[quantum_session] -= 1;
              if (job_left[quantum_session] == 0) begin
                finish = 1'b1;
                job_left[quantum_session] = job_sbs[quantum_session];
                job_gap[quantum_session]  = JobGap;
                if (rect_percent != 0) sess_rect[quantum_session] = ($urandom % 100 < rect_percent);
              end
            end
            total_sb += 1;
            if (live_demand_session >= 0 && (total_sb % live_demand_period) == 0)
              remaining[live_demand_session] += 1;
            if (quantum_accepted == quantum_count || remaining[quantum_session] == 0) finish = 1'b1;
          end
        end
        if (finish) begin
          end_valid           <= 1'b1;
          // the next job is admitted some cycles after the last SB
          quantum_end.session <= SessionW'(quantum_session);
          quantum_end.count   <= QuantumW'(quantum_accepted);
          busy_q              <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic outstanding_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= 1'b0;
    else if (grant_valid && grant_ready) outstanding_q <= 1'b1;
    else if (end_valid) outstanding_q <= 1'b0;
  end

  logic [QuantumW-1:0] avail_of_grant_q;
  logic                running_q;

  always @(posedge clk) begin
    avail_of_grant_q <= sess_avail[u_dut.count_session_q];
    running_q        <= enable && !quiesce;
  end

  // (a) one quantum at a time
  a_one_quantum : assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> !outstanding_q)
    else fail("grant offered while a quantum is outstanding");
  // (b) every grant gets exactly one end before the next grant
  a_end_once : assert property (@(posedge clk) disable iff (!rst_n)
                                (grant_valid && grant_ready) |=> (!grant_valid until_with end_valid))
    else fail("quantum did not end exactly once before the next grant");
  a_end_after_grant : assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> outstanding_q)
    else fail("quantum end without a grant");
  a_grant_hold : assert property (@(posedge clk) disable iff (!rst_n)
                                  grant_valid && !grant_ready |=> grant_valid && $stable(grant))
    else fail("grant dropped or changed before it was taken");
  // (d) the granted session was eligible when the offer was made
  a_grant_eligible : assert property (@(posedge clk) disable iff (!rst_n)
                                      $rose(grant_valid) |-> running_q && (avail_of_grant_q >= grant.count)
                                                             && (grant.count != '0))
    else fail("grant to a session that was not eligible");
  a_bw_covered : assert property (@(posedge clk) disable iff (!rst_n)
                                  u_dut.charge_pending_q |->
                                  ($signed({1'b0, u_dut.bw_level_q[u_dut.granted_session_q]}) + u_dut.bw_delta_q >= 0))
    else fail("bandwidth bucket charged below zero");

  // The bounds hold for a configuration that stays as set at reset, so runs
  // that write it while sessions run leave them to the reference.
  bit config_written = 1'b0;

  // (c) bounded wait, counted in grants to other sessions
  int unsigned live_wait [NumSess];
  int unsigned vod_wait  [NumSess];
  int unsigned vod_bound [NumSess];
  int unsigned live_wait_max;
  int unsigned vod_wait_max;
  logic        live_waits [NumSess];
  logic        vod_waits  [NumSess];

  always_comb begin
    logic token_free;
    token_free = 1'b1;
    for (int s = 0; s < NumSess; s++) begin
      if (u_dut.live_q[s] && u_dut.eligible[s] && (u_dut.cap_level_q[s] >= 256)) token_free = 1'b0;
    end
    for (int x = 0; x < NumSess; x++) begin
      logic first;
      first        = 1'b1;
      vod_bound[x] = 1;
      for (int y = 0; y < NumSess; y++) begin
        if (y != x && u_dut.live_q[y]
            && ((u_dut.priority_q[y] > u_dut.priority_q[x])
                || ((u_dut.priority_q[y] == u_dut.priority_q[x]) && (y < x)))) first = 1'b0;
        if (y != x && !u_dut.live_q[y]) vod_bound[x] += 2 * int'(u_dut.weight_q[y]);
      end
      live_waits[x] = u_dut.live_q[x] && first && u_dut.eligible[x] && (u_dut.cap_level_q[x] >= 256);
      vod_waits[x]  = !u_dut.live_q[x] && u_dut.eligible[x] && token_free;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int x = 0; x < NumSess; x++) begin
        live_wait[x] = 0;
        vod_wait[x]  = 0;
      end
    end else begin
      for (int x = 0; x < NumSess; x++) begin
        if (!live_waits[x] || (grant_valid && grant_ready && grant.session == SessionW'(x))) live_wait[x] = 0;
        else if (grant_valid && grant_ready) live_wait[x] += 1;
        if (!vod_waits[x] || (grant_valid && grant_ready && grant.session == SessionW'(x))) vod_wait[x] = 0;
        else if (grant_valid && grant_ready) vod_wait[x] += 1;
        if (!config_written && live_wait[x] > live_wait_max) live_wait_max = live_wait[x];
        if (!config_written && vod_wait[x] > vod_wait_max) vod_wait_max = vod_wait[x];
      end
    end
  end

  // pointer lemmas behind the on-demand bound: an offer made after a session
  // began to wait never passes over it, and never goes to a live session
  // without a token
  int unsigned vod_age [NumSess];
  logic        offer_rise;
  logic        grant_valid_q;
  logic [4:0]  pointer;

  assign offer_rise = grant_valid && !grant_valid_q;
  assign pointer    = u_dut.vod_pointer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      for (int x = 0; x < NumSess; x++) vod_age[x] <= 0;
    end else begin
      grant_valid_q <= grant_valid;
      for (int x = 0; x < NumSess; x++) vod_age[x] <= vod_waits[x] ? vod_age[x] + 1 : 0;
    end
  end

  for (genvar x = 0; x < NumSess; x++) begin : g_wait
    a_live_wait : assert property (@(posedge clk) disable iff (!rst_n || config_written) live_wait[x] <= LiveBound)
      else fail($sformatf("live session %0d waited past %0d grants", x, LiveBound));
    a_vod_wait : assert property (@(posedge clk) disable iff (!rst_n || config_written) vod_wait[x] <= vod_bound[x])
      else fail($sformatf("on-demand session %0d waited past %0d grants", x, vod_bound[x]));
    a_vod_pointer : assert property (@(posedge clk) disable iff (!rst_n || config_written)
                                     offer_rise && vod_waits[x] && (vod_age[x] >= 8)
                                     && (u_dut.granted_kind_q == 2'd1) && (grant.session != SessionW'(x))
                                     |-> 5'(grant.session - pointer) < 5'(5'(x) - pointer))
      else fail($sformatf("pointer passed over waiting session %0d", x));
    a_vod_first : assert property (@(posedge clk) disable iff (!rst_n || config_written)
                                   offer_rise && vod_waits[x] && (vod_age[x] >= 8) |-> u_dut.granted_kind_q != 2'd2)
      else fail($sformatf("live session without a token served ahead of waiting session %0d", x));
    // invariants of the formal proof of the on-demand bound
    a_deficit_bound : assert property (@(posedge clk) disable iff (!rst_n || config_written)
                                       u_dut.deficit_q[x] <= 9'(2) * 9'(u_dut.weight_q[x]))
      else fail($sformatf("deficit of session %0d above two weights", x));
    a_vod_running : assert property (@(posedge clk) disable iff (!rst_n)
                                     (u_dut.outstanding_q || u_dut.end_valid_q)
                                     && (u_dut.granted_session_q == 5'(x)) |-> vod_wait[x] == 0)
      else fail($sformatf("session %0d counted a wait during its own quantum", x));
    a_vod_holder : assert property (@(posedge clk) disable iff (!rst_n || config_written)
                                    u_dut.visit_open_q && (pointer == 5'(x)) |-> vod_wait[x] <= 1)
      else fail($sformatf("session %0d holds the pointer after more than one other grant", x));
  end

  // ==========================================================================
  // Grant progress
  // ==========================================================================

  // The bound of the progress proof: while no offer waits for the ready, every
  // quantum ends within QuantumEnd cycles of its grant and no eligibility
  // input moves, a waiting session sees a grant within GrantGap cycles.
  localparam int unsigned QuantumEnd = 13;
  localparam int unsigned GrantGap   = 26;

  int unsigned        quantum_age;
  logic               inputs_moved;
  logic [NumSess-1:0] gap_run;
  logic               enable_q;
  logic               quiesce_q;
  logic [NumSess-1:0] avail_q;
  logic [NumSess-1:0] resident_q;
  logic [NumSess-1:0] rect_q;

  always @(posedge clk) begin
    enable_q  <= enable;
    quiesce_q <= quiesce;
    for (int s = 0; s < NumSess; s++) begin
      avail_q[s]    <= (sess_avail[s] != '0);
      resident_q[s] <= resident[s];
      rect_q[s]     <= sess_rect[s];
    end
    quantum_age <= (outstanding_q && !end_valid) ? quantum_age + 1 : 0;
  end

  always_comb begin
    inputs_moved = (enable != enable_q) || (quiesce != quiesce_q);
    for (int s = 0; s < NumSess; s++) begin
      if (((sess_avail[s] != '0) != avail_q[s]) || (resident[s] != resident_q[s])
          || (sess_rect[s] != rect_q[s]) || sess_clear[s])
        inputs_moved = 1'b1;
    end
    for (int x = 0; x < NumSess; x++) begin
      gap_run[x] = (live_waits[x] || vod_waits[x]) && !grant_valid && !inputs_moved
                   && (!outstanding_q || (quantum_age < QuantumEnd) || end_valid);
    end
  end

  // a visit takes at most 2 x WEIGHT grants, the lemma of the VoD bound at
  // every WEIGHT
  int unsigned visit_grants [NumSess];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumSess; s++) visit_grants[s] <= 0;
    end else if (grant_valid && grant_ready && (u_dut.granted_kind_q == 2'd1)) begin
      visit_grants[grant.session] <= u_dut.grant_continue_q ? visit_grants[grant.session] + 1 : 1;
    end
  end

  for (genvar x = 0; x < NumSess; x++) begin : g_gap
    a_grant_gap : assert property (@(posedge clk) disable iff (!rst_n || config_written) not (gap_run[x] [* GrantGap + 1]))
      else fail($sformatf("session %0d waited %0d cycles without a grant", x, GrantGap + 1));
    a_visit_grants : assert property (@(posedge clk) disable iff (!rst_n || config_written)
                                      u_dut.visit_open_q && (pointer == 5'(x))
                                      |-> visit_grants[x] <= 2 * int'(u_dut.weight_q[x]))
      else fail($sformatf("visit of session %0d took more than two weights of grants", x));
  end

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================

  function automatic sess_cfg_t vod_cfg(int unsigned weight);
    sess_cfg_t cfg;
    cfg            = '0;
    cfg.sess_class = ClassVod;
    cfg.weight     = WeightW'(weight);
    cfg.live_cap   = 8'h40;
    cfg.live_depth = 4'd8;
    cfg.bw_depth   = '1;
    return cfg;
  endfunction

  function automatic sess_cfg_t live_cfg(int unsigned priority_level, int unsigned cap,
                                         int unsigned depth);
    sess_cfg_t cfg;
    cfg                = vod_cfg(1);
    cfg.sess_class     = ClassLive;
    cfg.priority_level = PriorityW'(priority_level);
    cfg.live_cap       = CapW'(cap);
    cfg.live_depth     = 4'(depth);
    return cfg;
  endfunction

  task automatic start_scenario();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int s = 0; s < NumSess; s++) begin
      remaining[s]   = 0;
      accepted_sb[s] = 0;
      granted_sb[s]  = 0;
      grants_to[s]   = 0;
      halted[s]      = 1'b0;
      sess_clear[s]  = 1'b0;
      job_sbs[s]     = 0;
      job_left[s]    = 0;
      job_gap[s]     = 0;
      resident[s]    = 1'b1;
      sess_rect[s]   = 1'b0;
      sess_cfg[s]    = vod_cfg(1);
    end
    total_sb            = 0;
    total_grants        = 0;
    early_ends          = 0;
    halt_percent        = 0;
    rect_percent        = 0;
    live_demand_session = -1;
    live_demand_period  = 1;
    zero_end_session    = -1;
    grant_log_session.delete();
    grant_log_count.delete();
    sb_period           = SbPeriod;
    enable              = 1'b1;
    quiesce             = 1'b0;
  endtask

  task automatic release_reset();
    #0.5 rst_n = 1'b1;
  endtask

  task automatic run_until_sbs(int unsigned sbs, string name);
    int unsigned cycles;
    cycles = 0;
    while (total_sb < sbs) begin
      @(posedge clk);
      cycles++;
      if (cycles > 200000) fail({name, ": no progress"});
    end
  endtask

  function automatic void check_share(string name, int unsigned got, int unsigned total,
                                      real expected, real tolerance);
    real share;
    share = real'(got) / real'(total);
    $display("%s: share %0.4f expected %0.4f", name, share, expected);
    if (share < expected * (1.0 - tolerance) || share > expected * (1.0 + tolerance))
      fail($sformatf("%s: share %0.4f outside %0.1f%% of %0.4f", name, share, 100.0 * tolerance, expected));
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  int unsigned fair_weights [8] = '{1, 1, 2, 2, 4, 4, 8, 8};

  task automatic fairness(logic live_backlogged);
    int unsigned weight_sum;
    int unsigned vod_sbs;
    real         live_expected;
    start_scenario();
    weight_sum = 0;
    for (int s = 0; s < 8; s++) begin
      sess_cfg[s]  = vod_cfg(fair_weights[s]);
      remaining[s] = 1000000;
      weight_sum  += fair_weights[s];
    end
    sess_cfg[8] = live_cfg(3, 64, 8);
    if (live_backlogged) begin
      remaining[8]  = 1000000;
      live_expected = 0.25;
    end else begin
      // one new live SB every ten searches, under the 25% cap
      remaining[8]        = 0;
      live_demand_session = 8;
      live_demand_period  = 10;
      live_expected       = 0.10;
    end
    release_reset();
    run_until_sbs(FairSbs, "fairness");
    check_share("live", accepted_sb[8], total_sb, live_expected, 0.03);
    vod_sbs = total_sb - accepted_sb[8];
    for (int s = 0; s < 8; s++) begin
      check_share($sformatf("vod%0d weight %0d", s, fair_weights[s]), accepted_sb[s], vod_sbs,
                  real'(fair_weights[s]) / real'(weight_sum), 0.03);
    end
  endtask

  task automatic two_live();
    start_scenario();
    sess_cfg[3]  = live_cfg(9, 64, 4);
    sess_cfg[20] = live_cfg(2, 64, 4);
    remaining[3]  = 1000000;
    remaining[20] = 1000000;
    release_reset();
    run_until_sbs(1000, "two live");
    $display("two live: session 3 %0d SBs, session 20 %0d SBs", accepted_sb[3], accepted_sb[20]);
    check_share("two live, high priority", accepted_sb[3], total_sb, 0.5, 0.1);
    check_share("two live, low priority", accepted_sb[20], total_sb, 0.5, 0.1);
  endtask

  task automatic bandwidth_limited(bit rect);
    longint unsigned allowed_beats;
    longint unsigned charged_beats;
    longint unsigned sb_beats;
    int unsigned     cycles;
    string           name;
    sb_beats = rect ? BeatsPerSbRect : BeatsPerSb;
    name     = rect ? "bandwidth, RECT job" : "bandwidth";
    start_scenario();
    sess_rect[1] = rect;
    for (int s = 0; s < 4; s++) begin
      sess_cfg[s]  = vod_cfg(2);
      remaining[s] = 1000000;
    end
    // session 1: one beat a cycle with a bucket of 12,000 beats, and not
    // resident, so every quantum carries the refill charge
    sess_cfg[1].bw_rate  = 16'd4096;
    sess_cfg[1].bw_depth = 20'd12000;
    release_reset();
    cycles = 0;
    while (total_sb < 1500) begin
      resident[1] = 1'b0;
      @(posedge clk);
      cycles++;
    end
    charged_beats = longint'(granted_sb[1]) * sb_beats + longint'(grants_to[1]) * BeatsRefill;
    allowed_beats = 12000 + longint'(cycles);
    $display("%s: session 1 granted %0d SBs in %0d grants, %0d beats charged, %0d allowed in %0d cycles",
             name, granted_sb[1], grants_to[1], charged_beats, allowed_beats, cycles);
    if (charged_beats > allowed_beats) fail({name, ": bandwidth-limited session exceeded its bucket"});
    // it must also use its budget, short of one bucket and one largest quantum
    if (charged_beats + 12000 + 8 * sb_beats + BeatsRefill < allowed_beats)
      fail({name, ": bandwidth-limited session granted less than its bucket allows"});
    for (int s = 0; s < 4; s++) begin
      if (s != 1) check_share($sformatf("%s, session %0d", name, s), accepted_sb[s], total_sb - accepted_sb[1],
                              1.0 / 3.0, 0.05);
    end
  endtask

  // The least BW_DEPTH that lets a session run. Each session is regulated at
  // the lowest RATE, which adds under one beat in the run, and its bucket
  // starts full. A RECT job charges 988 beats an SB, and 3,004 with the
  // refill of a partition, so 3,003 beats are never enough. Sessions 6 and 7
  // check the size of a first quantum at 8 x 988 beats and one beat less.
  typedef struct {
    logic        rect;
    logic        resident;
    int unsigned depth;
    int unsigned grants;
    int unsigned first;
  } bound_case_t;

  task automatic rect_charge();
    bound_case_t cases [8] = '{
      '{1'b1, 1'b0, 3003, 0, 0},
      '{1'b1, 1'b0, 3004, 1, 1},
      '{1'b0, 1'b0, 2983, 0, 0},
      '{1'b0, 1'b0, 2984, 1, 1},
      '{1'b1, 1'b1, 987, 0, 0},
      '{1'b1, 1'b1, 988, 1, 1},
      '{1'b1, 1'b1, 7904, 1, 8},
      '{1'b1, 1'b1, 7903, 1, 7}
    };
    int unsigned first_count [8];
    start_scenario();
    for (int s = 0; s < 8; s++) begin
      sess_cfg[s]          = vod_cfg(8);
      sess_cfg[s].bw_rate  = BwRateW'(1);
      sess_cfg[s].bw_depth = BwDepthW'(cases[s].depth);
      sess_rect[s]         = cases[s].rect;
      resident[s]          = cases[s].resident;
      remaining[s]         = 1000000;
      first_count[s]       = 0;
    end
    // a session without a bandwidth limit keeps the engine busy
    sess_cfg[8]  = vod_cfg(1);
    remaining[8] = 1000000;
    release_reset();
    repeat (2000) begin
      @(posedge clk);
      if (grant_valid && grant_ready && grant.session < 8 && first_count[grant.session] == 0)
        first_count[grant.session] = grant.count;
    end
    for (int s = 0; s < 8; s++) begin
      $display("rect charge: session %0d RECT %0b resident %0b BW_DEPTH %0d, %0d grants, first of %0d SBs", s,
               cases[s].rect, cases[s].resident, cases[s].depth, grants_to[s], first_count[s]);
      if (grants_to[s] != cases[s].grants || first_count[s] != cases[s].first)
        fail($sformatf("rect charge: session %0d had %0d grants, the first of %0d SBs, expected %0d and %0d", s,
                       grants_to[s], first_count[s], cases[s].grants, cases[s].first));
    end
  endtask

  task automatic halts();
    int unsigned last_total;
    start_scenario();
    for (int s = 0; s < 6; s++) begin
      sess_cfg[s]  = vod_cfg(1 + s);
      remaining[s] = 1000000;
    end
    sess_cfg[6]  = live_cfg(5, 128, 2);
    sess_cfg[7]  = live_cfg(5, 32, 1);
    remaining[6] = 1000000;
    remaining[7] = 1000000;
    halt_percent = 10;
    release_reset();
    for (int round = 0; round < 40; round++) begin
      int unsigned victim;
      logic        work;
      last_total = total_sb;
      repeat (200) @(posedge clk);
      work = 1'b0;
      for (int s = 0; s < 8; s++) work |= !halted[s] && (remaining[s] != 0);
      if (work && total_sb == last_total) begin
        for (int s = 0; s < 8; s++)
          $display("session %0d avail %0d halted %0b remaining %0d deficit %0d cap %0d", s, sess_avail[s], halted[s],
                   remaining[s], u_dut.deficit_q[s], u_dut.cap_level_q[s]);
        $display("outstanding %0b offer %0b settle %0d busy %0b", u_dut.outstanding_q, u_dut.offer_q, u_dut.settle_q, busy_q);
        fail("halts: no SB accepted for 200 cycles");
      end
      victim = $urandom % 8;
      case ($urandom % 3)
        0: halted[victim] = ~halted[victim];
        1: begin
          sess_clear[victim] = 1'b1;
          @(posedge clk);
          sess_clear[victim] = 1'b0;
          remaining[victim] = $urandom % 20;
        end
        default: begin
          halted[victim]    = 1'b0;
          remaining[victim] = 1000000;
        end
      endcase
      // quiesce and resume now and then
      if (round % 10 == 9) begin
        quiesce = 1'b1;
        repeat (60) @(posedge clk);
        quiesce = 1'b0;
      end
    end
    $display("halts: %0d SBs, %0d grants, %0d early ends", total_sb, total_grants, early_ends);
    if (early_ends == 0) fail("halts: no quantum ended early");
  endtask

  // A VoD quantum that ends with no SB closes the visit. The pointer moves on
  // and the session keeps its deficit, of which one weight carries into its
  // next visit.
  task automatic zero_quantum();
    int unsigned expected_session [5] = '{0, 1, 2, 0, 1};
    int unsigned expected_count   [5] = '{4, 4, 4, 8, 4};
    start_scenario();
    for (int s = 0; s < 3; s++) begin
      sess_cfg[s]  = vod_cfg(4);
      remaining[s] = 1000000;
    end
    zero_end_session = 0;
    release_reset();
    while (grant_log_session.size() < 5) @(posedge clk);
    for (int k = 0; k < 5; k++) begin
      $display("zero quantum: grant %0d to session %0d, %0d SBs", k, grant_log_session[k], grant_log_count[k]);
      if (grant_log_session[k] != expected_session[k] || grant_log_count[k] != expected_count[k])
        fail($sformatf("zero quantum: grant %0d went to session %0d for %0d SBs, expected session %0d for %0d",
                       k, grant_log_session[k], grant_log_count[k], expected_session[k], expected_count[k]));
    end
  endtask

  // Session 0 runs two-SB jobs with a gap between them, so it loses its
  // deficit between quanta. Its visit must end there, or it holds the pointer
  // and session 1 waits past its bound.
  task automatic short_jobs();
    start_scenario();
    sess_cfg[0]  = vod_cfg(4);
    sess_cfg[1]  = vod_cfg(1);
    sess_cfg[2]  = vod_cfg(2);
    remaining[0] = 1000000;
    remaining[1] = 1000000;
    remaining[2] = 1000000;
    job_sbs[0]   = 2;
    job_left[0]  = 2;
    release_reset();
    run_until_sbs(400, "short jobs");
    $display("short jobs: sessions 0, 1, 2 searched %0d, %0d, %0d SBs", accepted_sb[0], accepted_sb[1],
             accepted_sb[2]);
    if (accepted_sb[1] < 40 || accepted_sb[2] < 80) fail("short jobs: a backlogged session was starved");
  endtask


  // The cap bucket is full after reset and after a session clear, so the
  // first live job of 8 SBs is granted in one quantum. It arrives after the
  // first visits of VoD sessions 0 to 4. DEPTH 0 acts as 1 and 12 as 8.
  task automatic live_first_quantum();
    int unsigned expected_session [7] = '{0, 1, 2, 3, 4, 8, 8};
    int unsigned expected_count   [7] = '{1, 1, 2, 2, 4, 8, 2};
    start_scenario();
    for (int s = 0; s < 8; s++) begin
      sess_cfg[s]  = vod_cfg(fair_weights[s]);
      remaining[s] = 1000000;
    end
    sess_cfg[8]  = live_cfg(8, 64, 8);
    sess_cfg[9]  = live_cfg(1, 64, 0);
    sess_cfg[10] = live_cfg(1, 64, 12);
    job_sbs[8]   = 8;
    job_left[8]  = 8;
    release_reset();
    repeat (2) @(posedge clk);
    if (u_dut.cap_level_q[8] != 12'd2048 || u_dut.cap_level_q[9] != 12'd256
        || u_dut.cap_level_q[10] != 12'd2048)
      fail($sformatf("live first quantum: cap buckets %0d, %0d, %0d after reset, expected 2048, 256, 2048",
                     u_dut.cap_level_q[8], u_dut.cap_level_q[9], u_dut.cap_level_q[10]));
    while (total_sb < 10) @(posedge clk);
    remaining[8] = 1000000;
    while (grant_log_session.size() < 7) @(posedge clk);
    for (int k = 0; k < 7; k++) begin
      if (grant_log_session[k] != expected_session[k] || grant_log_count[k] != expected_count[k])
        fail($sformatf("live first quantum: grant %0d went to session %0d for %0d SBs, expected session %0d for %0d",
                       k, grant_log_session[k], grant_log_count[k], expected_session[k], expected_count[k]));
    end
    // a session clear refills the bucket
    while (u_dut.cap_level_q[8] >= 12'd256) @(posedge clk);
    sess_clear[8] = 1'b1;
    @(posedge clk);
    sess_clear[8] = 1'b0;
    #0.1;
    if (u_dut.cap_level_q[8] != 12'd2048)
      fail($sformatf("live first quantum: cap bucket %0d after a session clear, expected 2048",
                     u_dut.cap_level_q[8]));
    $display("live first quantum: first live grant %0d SBs, bucket full after reset and clear", grant_log_count[5]);
  endtask


  // A token quantum that ends with no SB searched takes nothing from the cap
  // bucket, so the live session is granted its two tokens again.
  task automatic live_zero_quantum();
    start_scenario();
    sess_cfg[0]  = vod_cfg(1);
    sess_cfg[8]  = live_cfg(8, 64, 2);
    remaining[0] = 1000000;
    remaining[8] = 1000000;
    zero_end_session = 8;
    release_reset();
    while (grant_log_session.size() < 2) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      if (grant_log_session[k] != 8 || grant_log_count[k] != 2)
        fail($sformatf("live zero quantum: grant %0d went to session %0d for %0d SBs, expected session 8 for 2",
                       k, grant_log_session[k], grant_log_count[k]));
    end
    $display("live zero quantum: granted 2 SBs again after an end with none searched");
  endtask


  // A session clear in the middle of a token quantum leaves the bucket full
  // after the quantum's end, which comes some cycles after the clear.
  task automatic live_clear_in_quantum();
    start_scenario();
    sess_cfg[0]  = vod_cfg(1);
    sess_cfg[8]  = live_cfg(8, 64, 8);
    remaining[0] = 1000000;
    remaining[8] = 1000000;
    release_reset();
    while (!(busy_q && quantum_session == 8 && quantum_accepted >= 3)) @(posedge clk);
    sess_clear[8] = 1'b1;
    @(posedge clk);
    sess_clear[8] = 1'b0;
    while (!end_valid) @(posedge clk);
    repeat (2) @(posedge clk);
    if (u_dut.cap_level_q[8] != 12'd2048)
      fail($sformatf("live clear in quantum: cap bucket %0d after the end, expected 2048",
                     u_dut.cap_level_q[8]));
    $display("live clear in quantum: bucket full after the end of a cleared token quantum");
  endtask

  // ==========================================================================
  // Random rule runs
  // ==========================================================================

  // Every grant of these runs is checked against the reference of the rules.
  // Each run draws its own configuration, with every DEPTH value over the
  // sessions, and toggles ENABLE, QUIESCE, halts, residency and session
  // resets in any cycle.
  localparam int unsigned RandomRuns   = 16;
  localparam int unsigned WriteRuns    = 8;
  localparam int unsigned RandomCycles = 3000;

  int unsigned weight_picks [10] = '{0, 1, 2, 3, 4, 8, 16, 64, 200, 255};
  int unsigned rate_picks   [7]  = '{1, 20, 300, 1500, 4096, 12000, 65535};
  int unsigned bucket_picks [12] = '{0, 100, 968, 988, 2983, 2984, 3003, 3004, 6000, 7904, 30000, 20'hFFFFF};
  int unsigned clear_left   [NumSess];
  logic        resetting    [NumSess];

  function automatic int unsigned new_work();
    return ($urandom % 2 == 0) ? 1000000 : $urandom % 40;
  endfunction

  // One scheduling field of a session, written while it runs. CLASS is left
  // out, because a grant that fits a live and a VoD rule of its session
  // leaves the reference with one of two visit states.
  task automatic write_config(int unsigned session);
    case ($urandom % 6)
      0: sess_cfg[session].weight = WeightW'(($urandom % 2 == 0) ? weight_picks[$urandom % 10] : $urandom % 256);
      1: sess_cfg[session].bw_rate = ($urandom % 3 == 0) ? '0 : BwRateW'(rate_picks[$urandom % 7]);
      2: sess_cfg[session].bw_depth = BwDepthW'(bucket_picks[$urandom % 12]);
      3: sess_cfg[session].live_cap = CapW'($urandom % 256);
      4: sess_cfg[session].live_depth = 4'($urandom % 16);
      default: sess_cfg[session].priority_level = PriorityW'($urandom % 16);
    endcase
  endtask

  task automatic random_rules(int unsigned run, bit writes = 1'b0);
    int unsigned busy_share;
    int unsigned errors_before;
    int unsigned grants_before;
    int unsigned live_count;
    string       kind;
    kind = writes ? " with writes" : "";
    start_scenario();
    config_written = writes;
    busy_share   = (run % 4 == 3) ? 6 : 4 + $urandom % 29;
    sb_period    = 1 + $urandom % SbPeriod;
    halt_percent = $urandom % 4;
    rect_percent = 1 + $urandom % 99;
    live_count   = 0;
    for (int s = 0; s < NumSess; s++) begin
      sess_cfg_t cfg;
      cfg = vod_cfg(($urandom % 2 == 0) ? weight_picks[$urandom % 10] : $urandom % 256);
      // every fourth run is live only, with small caps, so that rule 3
      // rotates among several sessions without a token
      if ($urandom % 3 == 0 || run % 4 == 3) begin
        cfg.sess_class     = ClassLive;
        cfg.priority_level = PriorityW'($urandom % 16);
        live_count++;
      end
      case ($urandom % 6)
        0:       cfg.live_cap = '0;
        1:       cfg.live_cap = '1;
        default: cfg.live_cap = CapW'($urandom % 256);
      endcase
      if (run % 4 == 3) cfg.live_cap = CapW'($urandom % 12);
      cfg.live_depth = 4'((s + run) % 16);
      if ($urandom % 3 == 0) begin
        cfg.bw_rate  = BwRateW'(rate_picks[$urandom % 7]);
        cfg.bw_depth = BwDepthW'(bucket_picks[$urandom % 12]);
      end
      sess_cfg[s]   = cfg;
      resident[s]   = 1'($urandom % 2);
      sess_rect[s]  = ($urandom % 100 < rect_percent);
      clear_left[s] = 0;
      resetting[s]  = 1'b0;
      if ($urandom % 32 < busy_share) begin
        remaining[s] = new_work();
        job_sbs[s]   = ($urandom % 3 == 0) ? 1 + $urandom % 12 : 0;
        job_left[s]  = job_sbs[s];
      end
    end
    errors_before = u_ref.errors;
    grants_before = u_ref.grants_checked;
    release_reset();
    for (int c = 0; c < RandomCycles; c++) begin
      int unsigned victim;
      @(posedge clk);
      victim = $urandom % NumSess;

      // global control
      if ($urandom % 150 == 0) enable = 1'b0;
      else if (!enable && $urandom % 16 == 0) enable = 1'b1;
      if ($urandom % 150 == 0) quiesce = 1'b1;
      else if (quiesce && $urandom % 16 == 0) quiesce = 1'b0;

      // Session resets. The session has no SB while it is resetting, which
      // lasts until its quantum has ended, as its jobs are killed.
      for (int s = 0; s < NumSess; s++) begin
        if (clear_left[s] != 0) begin
          clear_left[s] -= 1;
          if (clear_left[s] == 0) sess_clear[s] = 1'b0;
        end
        if (resetting[s] && clear_left[s] == 0 && !(busy_q && int'(quantum_session) == s)
            && !(grant_valid && int'(grant.session) == s)) begin
          resetting[s] = 1'b0;
          halted[s]    = 1'b0;
          remaining[s] = new_work();
          job_left[s]  = job_sbs[s];
          sess_rect[s] = ($urandom % 100 < rect_percent);
        end
      end
      if ($urandom % 200 == 0 && !resetting[victim]) begin
        sess_clear[victim] = 1'b1;
        halted[victim]     = 1'b1;
        resetting[victim]  = 1'b1;
        clear_left[victim] = 1 + $urandom % 3;
      end

      // halts, residency and new jobs
      if ($urandom % 250 == 0 && !resetting[victim]) halted[victim] = ~halted[victim];
      if ($urandom % 40 == 0) resident[victim] = ~resident[victim];
      if ($urandom % 60 == 0 && remaining[victim] == 0) begin
        remaining[victim] = 1 + $urandom % 30;
        sess_rect[victim] = ($urandom % 100 < rect_percent);
      end

      // Writes draw their own numbers only in write runs, so that the runs
      // before them keep their sequence.
      if (writes) begin
        if ($urandom % 25 == 0) write_config($urandom % NumSess);
      end
    end
    $display("random %0d%s: %0d live sessions, RECT jobs %0d%%, SB period %0d, %0d grants checked, %0d mismatches",
             run, kind, live_count, rect_percent, sb_period, u_ref.grants_checked - grants_before,
             u_ref.errors - errors_before);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    live_wait_max = 0;
    vod_wait_max  = 0;
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;

    fairness(1'b1);
    fairness(1'b0);
    two_live();
    bandwidth_limited(1'b0);
    bandwidth_limited(1'b1);
    rect_charge();
    halts();
    zero_quantum();
    short_jobs();
    live_first_quantum();
    live_zero_quantum();
    live_clear_in_quantum();
    for (int run = 0; run < RandomRuns; run++) random_rules(run);
    for (int run = RandomRuns; run < RandomRuns + WriteRuns; run++) random_rules(run, 1'b1);
    u_ref.report("reference");
    if (u_ref.errors != 0) fail($sformatf("%0d grants differ from the scheduling rules", u_ref.errors));

    $display("worst waits: live %0d grants (bound %0d), on-demand %0d grants", live_wait_max, LiveBound,
             vod_wait_max);
    $display("PASS tb_mme_sched");
    $finish;
  end

endmodule
