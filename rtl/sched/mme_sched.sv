// ============================================================================
// mme_sched.sv : quantum scheduler for live and on-demand sessions
// ============================================================================

`include "mme_assert.svh"

module mme_sched
  import mme_pkg::*;
#(
    parameter  int unsigned NumSess  = NumSessions,
    localparam int unsigned SessIdxW = (NumSess > 1) ? $clog2(NumSess) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input sess_cfg_t                sess_cfg_i  [NumSess],
    input logic                     enable_i,
    input logic                     quiesce_i,
    input logic      [QuantumW-1:0] sess_avail_i[NumSess],
    input logic                     resident_i  [NumSess],
    input logic                     sess_rect_i [NumSess],
    input logic                     sess_clear_i[NumSess],

    output logic   grant_valid_o,
    input  logic   grant_ready_i,
    output grant_t grant_o,

    input logic   quantum_end_valid_i,
    input grant_t quantum_end_i
);

  localparam int unsigned DeficitW = WeightW + 1;
  localparam int unsigned CapFracW = 8;
  localparam int unsigned CapLevelW = CapFracW + 4;
  localparam int unsigned BwFracW = 12;
  localparam int unsigned BwLevelW = BwDepthW + BwFracW;
  localparam int unsigned BeatsW = 14;
  localparam int unsigned SettleCycles = 2;

  // grant classes, in order of service
  localparam logic [1:0] KindToken = 2'd0;
  localparam logic [1:0] KindVod = 2'd1;
  localparam logic [1:0] KindLiveRr = 2'd2;

  localparam logic [CapLevelW-1:0] OneToken = CapLevelW'(1 << CapFracW);
  localparam logic [QuantumW-1:0] FullQuantum = QuantumW'(QuantumMax);
  localparam logic [CapFracW:0] OneSb = (CapFracW + 1)'(1 << CapFracW);

  typedef logic [BwLevelW-1:0] bw_level_t;
  typedef logic [CapLevelW-1:0] cap_level_t;
  typedef logic [DeficitW-1:0] deficit_t;

  // beats charged for n SBs of a session's current job
  function automatic logic [BwDepthW-1:0] charge_of(int n, logic rect, logic resident);
    return BwDepthW'(n * (rect ? BeatsPerSbRect : BeatsPerSb)) +
        (resident ? '0 : BwDepthW'(BeatsRefill));
  endfunction

  function automatic logic [QuantumW-1:0] min_count(logic [QuantumW-1:0] a, logic [QuantumW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ==========================================================================
  // Registered configuration
  // ==========================================================================

  logic                       live_q       [NumSess];
  logic       [PriorityW-1:0] priority_q   [NumSess];
  logic       [  WeightW-1:0] weight_q     [NumSess];
  logic       [     CapW-1:0] cap_q        [NumSess];
  logic       [   CapFracW:0] cap_net_q    [NumSess];
  cap_level_t                 cap_depth_q  [NumSess];
  logic       [  BwRateW-1:0] rate_q       [NumSess];
  bw_level_t                  bw_full_q    [NumSess];
  bw_level_t                  bw_headroom_q[NumSess];
  bw_level_t                  config_full  [NumSess];
  cap_level_t                 config_depth [NumSess];

  // DEPTH 0 acts as 1 and values above 8 as 8
  always_comb begin
    for (int s = 0; s < NumSess; s++) begin
      config_full[s] = {sess_cfg_i[s].bw_depth, BwFracW'(0)};
      config_depth[s] = (sess_cfg_i[s].live_depth == '0) ? OneToken
                        : (sess_cfg_i[s].live_depth > 4'd8) ? CapLevelW'(8 << CapFracW)
                        : {sess_cfg_i[s].live_depth, CapFracW'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSess; s++) begin
        live_q[s]        <= 1'b0;
        priority_q[s]    <= '0;
        weight_q[s]      <= WeightW'(1);
        cap_q[s]         <= '0;
        cap_net_q[s]     <= OneSb;
        cap_depth_q[s]   <= OneToken;
        rate_q[s]        <= '0;
        bw_full_q[s]     <= '0;
        bw_headroom_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NumSess; s++) begin
        live_q[s] <= (sess_cfg_i[s].sess_class == ClassLive);
        priority_q[s] <= sess_cfg_i[s].priority_level;
        weight_q[s] <= (sess_cfg_i[s].weight == '0) ? WeightW'(1) : sess_cfg_i[s].weight;
        cap_q[s] <= sess_cfg_i[s].live_cap;
        cap_net_q[s] <= OneSb - (CapFracW + 1)'(sess_cfg_i[s].live_cap);
        cap_depth_q[s] <= config_depth[s];
        rate_q[s] <= sess_cfg_i[s].bw_rate;
        bw_full_q[s] <= config_full[s];
        bw_headroom_q[s] <= (config_full[s] > BwLevelW'(sess_cfg_i[s].bw_rate))
                            ? config_full[s] - BwLevelW'(sess_cfg_i[s].bw_rate) : '0;
      end
    end
  end

  // ==========================================================================
  // Quantum sequencing
  // ==========================================================================

  logic                outstanding_q;
  logic [         1:0] settle_q;
  logic                offer_q;
  logic                grant_fire;
  logic                probe;
  logic                flush;
  logic [SessIdxW-1:0] granted_session_q;
  logic [         1:0] granted_kind_q;
  logic [QuantumW-1:0] granted_count_q;
  logic                end_valid_q;
  logic [QuantumW-1:0] end_count_q;
  logic                offer_load;
  logic                any_clear;
  logic                visit_lost;

  always_comb begin
    any_clear = 1'b0;
    for (int s = 0; s < NumSess; s++) begin
      if (sess_clear_i[s]) any_clear = 1'b1;
    end
  end

  assign grant_fire = offer_q && grant_ready_i;
  assign probe      = !outstanding_q && !offer_q && (settle_q == '0) && !offer_load;
  assign flush      = offer_load || offer_q || outstanding_q || any_clear || visit_lost;

  // State written at a quantum end or a session clear settles into the
  // eligibility register before a new probe starts, so no pick is made from
  // stale counters. The same wait after reset lets the registered
  // configuration arrive first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      settle_q      <= 2'(SettleCycles + 1);
      offer_q       <= 1'b0;
      end_valid_q   <= 1'b0;
      end_count_q   <= '0;
    end else begin
      end_valid_q <= quantum_end_valid_i && outstanding_q;
      end_count_q <= quantum_end_i.count;
      if (grant_fire) begin
        offer_q       <= 1'b0;
        outstanding_q <= 1'b1;
      end else if (offer_load) begin
        offer_q <= 1'b1;
      end
      if (quantum_end_valid_i && outstanding_q) begin
        outstanding_q <= 1'b0;
        settle_q      <= 2'(SettleCycles + 1);
      end else if (any_clear || visit_lost) begin
        settle_q <= 2'(SettleCycles + 1);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 2'd1;
      end
    end
  end

  // ==========================================================================
  // Eligibility
  // ==========================================================================

  logic       [NumSess-1:0] live_token_q;
  logic       [NumSess-1:0] vod_q;
  logic       [NumSess-1:0] live_any_q;
  logic       [NumSess-1:0] eligible;
  bw_level_t                bw_level_q   [NumSess];
  cap_level_t               cap_level_q  [NumSess];
  deficit_t                 deficit_q    [NumSess];
  logic                     running;

  assign running = enable_i && !quiesce_i;

  always_comb begin
    for (int s = 0; s < NumSess; s++) begin
      eligible[s] = running && (sess_avail_i[s] != '0)
                    && ((rate_q[s] == '0)
                        || (bw_level_q[s][BwLevelW-1:BwFracW]
                            >= charge_of(1, sess_rect_i[s], resident_i[s])));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_token_q <= '0;
      vod_q        <= '0;
      live_any_q   <= '0;
    end else begin
      for (int s = 0; s < NumSess; s++) begin
        live_token_q[s] <= eligible[s] && live_q[s] && (cap_level_q[s] >= OneToken);
        vod_q[s]        <= eligible[s] && !live_q[s];
        live_any_q[s]   <= eligible[s] && live_q[s];
      end
    end
  end

  // ==========================================================================
  // Pick
  // ==========================================================================

  logic [SessIdxW-1:0] vod_pointer_q;
  logic [SessIdxW-1:0] live_pointer_q;
  logic                visit_open_q;
  logic                pick_valid;
  logic                pick_found;
  logic [SessIdxW-1:0] pick_session;
  logic [         1:0] pick_kind;

  mme_sched_pick #(
      .NumSess(NumSess)
  ) u_pick (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .probe_i       (probe),
      .flush_i       (flush),
      .live_token_i  (live_token_q),
      .vod_i         (vod_q),
      .live_i        (live_any_q),
      .priority_i    (priority_q),
      .vod_pointer_i (vod_pointer_q),
      .live_pointer_i(live_pointer_q),
      .pick_valid_o  (pick_valid),
      .pick_found_o  (pick_found),
      .pick_session_o(pick_session),
      .pick_kind_o   (pick_kind)
  );

  // ==========================================================================
  // Quantum size
  // ==========================================================================

  // load: the picked session's counters
  logic                    load_valid_q;
  logic     [SessIdxW-1:0] load_session_q;
  logic     [         1:0] load_kind_q;
  logic     [BwDepthW-1:0] load_level_q;
  logic                    load_regulated_q;
  logic                    load_resident_q;
  logic                    load_rect_q;
  logic     [ BwRateW-1:0] load_rate_q;
  deficit_t                load_deficit_q;
  logic     [ WeightW-1:0] load_weight_q;
  logic                    load_continue_q;
  logic     [         3:0] load_tokens_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= pick_valid && pick_found && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    load_session_q <= pick_session;
    load_kind_q <= pick_kind;
    load_level_q <= bw_level_q[pick_session][BwLevelW-1:BwFracW];
    load_regulated_q <= (rate_q[pick_session] != '0);
    load_resident_q <= resident_i[pick_session];
    load_rect_q <= sess_rect_i[pick_session];
    load_rate_q <= rate_q[pick_session];
    load_deficit_q <= deficit_q[pick_session];
    load_weight_q <= weight_q[pick_session];
    load_continue_q  <= visit_open_q && (vod_pointer_q == pick_session)
                        && (deficit_q[pick_session] != '0);
    load_tokens_q <= cap_level_q[pick_session][CapLevelW-1:CapFracW];
  end

  // size: SBs the bucket covers, the visit deficit and the class limit
  logic                    size_valid_q;
  logic     [SessIdxW-1:0] size_session_q;
  logic     [         1:0] size_kind_q;
  logic     [QuantumW-1:0] size_cover_q;
  logic     [QuantumW-1:0] size_limit_q;
  logic                    size_continue_q;
  logic                    size_regulated_q;
  logic                    size_resident_q;
  logic                    size_rect_q;
  logic     [ BwRateW-1:0] size_rate_q;
  logic     [ WeightW-1:0] size_weight_q;
  deficit_t                visit_deficit;
  logic     [QuantumW-1:0] covered;

  always_comb begin
    covered = '0;
    for (int k = 1; k <= QuantumMax; k++) begin
      if (load_level_q >= charge_of(k, load_rect_q, load_resident_q)) covered = QuantumW'(k);
    end
    if (!load_regulated_q) covered = FullQuantum;
  end

  // A new visit carries at most one weight of unused deficit.
  assign visit_deficit = load_continue_q ? load_deficit_q
                         : ((load_deficit_q > deficit_t'(load_weight_q)) ? deficit_t'(load_weight_q)
                            : load_deficit_q) + deficit_t'(load_weight_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_valid_q <= 1'b0;
    end else begin
      size_valid_q <= load_valid_q && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    size_session_q   <= load_session_q;
    size_kind_q      <= load_kind_q;
    size_cover_q     <= covered;
    size_continue_q  <= load_continue_q;
    size_regulated_q <= load_regulated_q;
    size_resident_q  <= load_resident_q;
    size_rect_q      <= load_rect_q;
    size_rate_q      <= load_rate_q;
    size_weight_q    <= load_weight_q;
    case (load_kind_q)
      KindToken: size_limit_q <= min_count(load_tokens_q, FullQuantum);
      KindVod:
      size_limit_q <= (visit_deficit > deficit_t'(QuantumMax)) ? FullQuantum
                                 : QuantumW'(visit_deficit);
      default: size_limit_q <= FullQuantum;
    endcase
  end

  // count: the quantum against the SBs the session has now
  logic                count_valid_q;
  logic [SessIdxW-1:0] count_session_q;
  logic [         1:0] count_kind_q;
  logic [QuantumW-1:0] count_q;
  logic                count_continue_q;
  logic                count_regulated_q;
  logic                count_resident_q;
  logic                count_rect_q;
  logic [ BwRateW-1:0] count_rate_q;
  logic [ WeightW-1:0] count_weight_q;
  logic [QuantumW-1:0] avail_now;

  assign avail_now = sess_avail_i[size_session_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
    end else begin
      count_valid_q <= size_valid_q && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    count_session_q   <= size_session_q;
    count_kind_q      <= size_kind_q;
    count_q           <= min_count(min_count(avail_now, size_limit_q), size_cover_q);
    count_continue_q  <= size_continue_q;
    count_regulated_q <= size_regulated_q;
    count_resident_q  <= size_resident_q;
    count_rect_q      <= size_rect_q;
    count_rate_q      <= size_rate_q;
    count_weight_q    <= size_weight_q;
  end

  // ==========================================================================
  // Grant
  // ==========================================================================

  logic        [  BeatsW-1:0] charge_beats;
  logic signed [  BwLevelW:0] bw_delta_q;
  logic                       charge_pending_q;
  logic                       grant_regulated_q;
  logic                       grant_resident_q;
  logic                       grant_rect_q;
  logic        [  BeatsW-1:0] sb_beats;
  logic        [ BwRateW-1:0] grant_rate_q;
  logic        [ WeightW-1:0] grant_weight_q;
  logic                       grant_continue_q;
  deficit_t                   granted_deficit;
  deficit_t                   granted_weight;
  logic        [QuantumW-1:0] offer_avail;
  logic        [QuantumW-1:0] offer_count;

  // The session may have lost SBs since the count stage, so the quantum is
  // trimmed to what it has in the cycle the offer is made.
  assign offer_avail = sess_avail_i[count_session_q];
  assign offer_count = min_count(count_q, offer_avail);
  assign offer_load  = count_valid_q && running && !any_clear && !visit_lost && (offer_count != '0)
                       && !offer_q && !outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_session_q <= '0;
      granted_kind_q    <= KindToken;
      granted_count_q   <= '0;
    end else if (offer_load) begin
      granted_session_q <= count_session_q;
      granted_kind_q    <= count_kind_q;
      granted_count_q   <= offer_count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (offer_load) begin
      grant_continue_q  <= count_continue_q;
      grant_regulated_q <= count_regulated_q;
      grant_resident_q  <= count_resident_q;
      grant_rect_q      <= count_rect_q;
      grant_rate_q      <= count_rate_q;
      grant_weight_q    <= count_weight_q;
    end
  end

  // The bandwidth charge lands one cycle after the grant, from a delta that
  // is ready by the first offer cycle. Both products are by constants, so the
  // RECT select adds no multiplier.
  assign sb_beats = grant_rect_q ? BeatsW'(granted_count_q) * BeatsW'(BeatsPerSbRect)
                                 : BeatsW'(granted_count_q) * BeatsW'(BeatsPerSb);
  assign charge_beats = sb_beats + (grant_resident_q ? '0 : BeatsW'(BeatsRefill));

  always_ff @(posedge clk_i) begin
    bw_delta_q <= $signed({1'b0, BwLevelW'(grant_rate_q)}) -
        $signed({1'b0, BwDepthW'(charge_beats), BwFracW'(0)});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_pending_q <= 1'b0;
    end else begin
      charge_pending_q <= grant_fire && grant_regulated_q;
    end
  end

  assign grant_valid_o   = offer_q;
  assign grant_o.session = SessionW'(granted_session_q);
  assign grant_o.count   = granted_count_q;

  // ==========================================================================
  // Per-session counters
  // ==========================================================================

  logic       fill_q;
  bw_level_t  bw_level_d [NumSess];
  cap_level_t cap_level_d[NumSess];
  deficit_t   deficit_d  [NumSess];

  // The visit deficit is taken again from the deficit at the grant, because
  // the session may have lost its deficit since the pick read it. The weight
  // is the one that sized the quantum, so that a WEIGHT write landing between
  // the pick and the grant cannot give the visit more deficit than its size.
  assign granted_deficit = deficit_q[granted_session_q];
  assign granted_weight  = deficit_t'(grant_weight_q);

  // A session clear from the offer of a token quantum to its charge fills
  // the bucket, and the charge at the end is then dropped, so the bucket
  // stays full after the reset.
  logic cap_void_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_void_q <= 1'b0;
    end else if (offer_load) begin
      cap_void_q <= 1'b0;
    end else if (sess_clear_i[granted_session_q]) begin
      cap_void_q <= 1'b1;
    end
  end

  // Buckets and deficits change at a grant, one cycle after a quantum end,
  // or on a session clear, which wins.
  always_comb begin
    for (int s = 0; s < NumSess; s++) begin
      logic                     granted_here;
      logic                     outstanding_here;
      cap_level_t               filled;
      cap_level_t               spent;
      logic                     own_end;
      logic signed [BwLevelW:0] charged;
      granted_here     = grant_fire && (granted_session_q == SessIdxW'(s));
      outstanding_here = (outstanding_q || offer_q) && (granted_session_q == SessIdxW'(s));

      // bandwidth bucket
      charged          = $signed({1'b0, bw_level_q[s]}) + bw_delta_q;
      if (sess_clear_i[s] || fill_q) begin
        bw_level_d[s] = config_full[s];
      end else if (charge_pending_q && (granted_session_q == SessIdxW'(s))) begin
        bw_level_d[s] = charged[BwLevelW] ? '0 : charged[BwLevelW-1:0];
      end else if (bw_level_q[s] >= bw_headroom_q[s]) begin
        bw_level_d[s] = bw_full_q[s];
      end else begin
        bw_level_d[s] = bw_level_q[s] + BwLevelW'(rate_q[s]);
      end

      // cap bucket
      // A token quantum is charged at its end for the SBs it searched, each
      // taking one token and adding CAP back, so a short end is charged less.
      filled = cap_level_q[s] + CapLevelW'(end_count_q) * CapLevelW'(cap_q[s]);
      spent = CapLevelW'(end_count_q) * CapLevelW'(cap_net_q[s]);
      own_end = end_valid_q && !cap_void_q && (granted_session_q == SessIdxW'(s))
                && (granted_kind_q == KindToken);
      if (sess_clear_i[s] || fill_q) begin
        cap_level_d[s] = config_depth[s];
      end else if (own_end) begin
        cap_level_d[s] = (cap_level_q[s] > spent) ? cap_level_q[s] - spent : '0;
      end else if (end_valid_q && live_q[s]) begin
        cap_level_d[s] = (filled > cap_depth_q[s]) ? cap_depth_q[s] : filled;
      end else if (cap_level_q[s] > cap_depth_q[s]) begin
        cap_level_d[s] = cap_depth_q[s];
      end else begin
        cap_level_d[s] = cap_level_q[s];
      end

      // deficit
      if (sess_clear_i[s]) begin
        deficit_d[s] = '0;
      end else if (granted_here && (granted_kind_q == KindVod)) begin
        deficit_d[s] = grant_continue_q ? granted_deficit
                       : ((granted_deficit > granted_weight) ? granted_weight : granted_deficit) + granted_weight;
      end else if (end_valid_q && (granted_session_q == SessIdxW'(s)) && (granted_kind_q == KindVod)) begin
        deficit_d[s] = (deficit_q[s] > deficit_t'(end_count_q)) ? deficit_q[s] - deficit_t'(end_count_q)
                       : '0;
      end else if ((sess_avail_i[s] == '0) && !outstanding_here && !live_q[s]) begin
        deficit_d[s] = '0;
      end else begin
        deficit_d[s] = deficit_q[s];
      end
    end
  end

  // Buckets start full, which needs the configuration seen once after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= 1'b1;
    end else begin
      fill_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSess; s++) begin
        bw_level_q[s]  <= '0;
        cap_level_q[s] <= '0;
        deficit_q[s]   <= '0;
      end
    end else begin
      for (int s = 0; s < NumSess; s++) begin
        bw_level_q[s]  <= bw_level_d[s];
        cap_level_q[s] <= cap_level_d[s];
        deficit_q[s]   <= deficit_d[s];
      end
    end
  end

  // ==========================================================================
  // Round-robin pointers
  // ==========================================================================

  logic [SessIdxW-1:0] next_session;

  assign next_session = (granted_session_q == SessIdxW'(NumSess - 1)) ? '0
                        : granted_session_q + SessIdxW'(1);

  // The on-demand pointer stays while the visit's deficit covers another SB.
  // A quantum that ends with nothing accepted closes the visit, so a session
  // that keeps failing cannot hold the pointer. So does a deficit lost between
  // quanta (a session reset, or no SB left between two jobs), or a session
  // with short jobs would start visit after visit at the pointer. That move
  // restarts the pick, so no pick made with the old pointer is granted.
  assign visit_lost = visit_open_q && (deficit_q[vod_pointer_q] == '0)
                      && !((offer_q || outstanding_q || end_valid_q) && (granted_session_q == vod_pointer_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vod_pointer_q  <= '0;
      live_pointer_q <= '0;
      visit_open_q   <= 1'b0;
    end else begin
      if (grant_fire && (granted_kind_q == KindVod)) begin
        vod_pointer_q <= granted_session_q;
        visit_open_q  <= 1'b1;
      end else if (end_valid_q && (granted_kind_q == KindVod)) begin
        if ((end_count_q == '0) || (deficit_q[granted_session_q] <= deficit_t'(end_count_q))) begin
          vod_pointer_q <= next_session;
          visit_open_q  <= 1'b0;
        end
      end else if (visit_lost) begin
        vod_pointer_q <= (vod_pointer_q == SessIdxW'(NumSess - 1)) ? '0 : vod_pointer_q + SessIdxW'(1);
        visit_open_q <= 1'b0;
      end
      if (grant_fire && (granted_kind_q == KindLiveRr)) begin
        live_pointer_q <= next_session;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT_HANDSHAKE(a_grant, grant_valid_o, grant_ready_i, grant_o, clk_i, rst_ni)
  `MME_ASSERT(a_one_quantum, !(grant_valid_o && outstanding_q), clk_i, rst_ni)
  `MME_ASSERT(a_grant_count,
              !grant_valid_o || ((grant_o.count != '0) && (grant_o.count <= FullQuantum)), clk_i,
              rst_ni)
  `MME_ASSERT(a_end_expected, !quantum_end_valid_i || outstanding_q, clk_i, rst_ni)
  `MME_ASSERT(
      a_end_session,
      !(quantum_end_valid_i && outstanding_q) || (quantum_end_i.session == SessionW'(granted_session_q)),
      clk_i, rst_ni)
  `MME_ASSERT(a_end_count,
              !(quantum_end_valid_i && outstanding_q) || (quantum_end_i.count <= granted_count_q),
              clk_i, rst_ni)
  `MME_ASSERT(a_bw_charge, !charge_pending_q || ($signed({1'b0, bw_level_q[granted_session_q]})
              + bw_delta_q >= 0), clk_i, rst_ni)

endmodule
