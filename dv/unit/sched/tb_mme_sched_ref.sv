// ============================================================================
// tb_mme_sched_ref.sv : grant-by-grant reference of the scheduling rules
// ============================================================================

// The reference watches the scheduler's ports only. Where the rules leave a
// choice open it keeps a range instead of a value: a cap bucket is held as a
// low and a high bound because the order of the own search's add and take is
// free, and a bandwidth bucket because the cycle of the charge is free. A
// grant passes when its session, rule and size follow the rules from the
// state of any cycle between the last quantum end and the offer, within
// DecisionWindow cycles of the offer. A visit that two WEIGHTs could size
// takes the WEIGHT of the newest fitting cycle DecisionLag cycles or more
// before the offer, where the scheduler's pick reads it.

// sess_cfg_i carries the configuration as written, and the decision of each
// cycle reads it as it stands then. Until the next grant, and for
// SettleCycles after it, CAP, DEPTH, RATE, BW_DEPTH and the class may still
// act with any value written since the grant before, so the buckets are
// filled and capped with the range of those values.

// Counters and state are kept in variables updated by blocking assignment
// inside one clocked block, and int arithmetic mixes with field widths.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDPARAM */

module tb_mme_sched_ref
  import mme_pkg::*;
#(
  parameter int unsigned NumSess        = NumSessions,
  parameter int unsigned DecisionWindow = 16,
  parameter int unsigned DecisionLag    = 4,
  parameter int unsigned IdleLimit      = 64,
  parameter int unsigned ReportLimit    = 20,
  parameter int unsigned SettleCycles   = 2,
  parameter bit          AlwaysOn       = 1'b0
) (
  input logic                clk_i,
  input logic                rst_ni,
  input sess_cfg_t           sess_cfg_i          [NumSess],
  input logic                enable_i,
  input logic                quiesce_i,
  input logic [QuantumW-1:0] sess_avail_i        [NumSess],
  input logic                resident_i          [NumSess],
  input logic                sess_rect_i         [NumSess],
  input logic                sess_clear_i        [NumSess],
  input logic                grant_valid_i,
  input logic                grant_ready_i,
  input grant_t              grant_i,
  input logic                quantum_end_valid_i,
  input grant_t              quantum_end_i
);

  localparam int Unknown = -1;
  localparam int No      = 0;
  localparam int Maybe   = 1;
  localparam int Yes     = 2;

  localparam int RuleToken    = 1;
  localparam int RuleVod      = 2;
  localparam int RuleRotation = 3;

  // ==========================================================================
  // Switches and results
  // ==========================================================================

  bit          active;
  bit          trace;
  int unsigned errors;
  int unsigned grants_checked;
  int unsigned rule_grants [4];
  int unsigned ambiguous_grants;
  int unsigned early_ends;
  int unsigned empty_ends;
  int unsigned clears_seen;
  int unsigned resyncs;
  int unsigned age_histogram [DecisionWindow + 1];
  int unsigned age_max;
  int unsigned config_changes;
  int unsigned grants_after_write;
  int unsigned old_config_grants;

  initial begin
    active = AlwaysOn || $test$plusargs("sched_check");
    trace  = $test$plusargs("sched_trace");
    errors = 0;
    grants_checked = 0;
    ambiguous_grants = 0;
    early_ends = 0;
    empty_ends = 0;
    clears_seen = 0;
    resyncs = 0;
    age_max = 0;
    config_changes = 0;
    grants_after_write = 0;
    old_config_grants = 0;
    for (int r = 0; r < 4; r++) rule_grants[r] = 0;
    for (int a = 0; a <= DecisionWindow; a++) age_histogram[a] = 0;
  end

  longint cycle;

  function automatic void mismatch(string message);
    errors++;
    if (errors <= ReportLimit) $display("FAIL sched_ref cycle %0d: %s", cycle, message);
    else if (errors == ReportLimit + 1) $display("FAIL sched_ref: further mismatches counted only");
  endfunction

  // ==========================================================================
  // Configuration as the rules read it
  // ==========================================================================

  function automatic bit is_live(int s);
    return sess_cfg_i[s].sess_class == ClassLive;
  endfunction

  function automatic int weight_of(int s);
    return (sess_cfg_i[s].weight == '0) ? 1 : int'(sess_cfg_i[s].weight);
  endfunction

  function automatic int cap_full(int s);
    int depth;
    depth = int'(sess_cfg_i[s].live_depth);
    if (depth == 0) depth = 1;
    if (depth > 8) depth = 8;
    return 256 * depth;
  endfunction

  function automatic longint bw_full(int s);
    return longint'(sess_cfg_i[s].bw_depth) << 12;
  endfunction

  function automatic longint bw_rate(int s);
    return longint'(sess_cfg_i[s].bw_rate);
  endfunction

  // An SB of a RECT job also writes the 20 record beats of the rectangles.
  function automatic longint charge(int n, bit refill, bit rect);
    longint sb_beats;
    sb_beats = rect ? longint'(BeatsPerSbRect) : longint'(BeatsPerSb);
    return (sb_beats * longint'(n) + (refill ? longint'(BeatsRefill) : 0)) << 12;
  endfunction

  function automatic int bw_count(longint level, bit refill, bit rect);
    int n;
    n = 0;
    for (int k = 1; k <= QuantumMax; k++) if (charge(k, refill, rect) <= level) n = k;
    return n;
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Rule state
  // ==========================================================================

  int     cap_low      [NumSess];
  int     cap_high     [NumSess];
  int     deficit      [NumSess];
  longint bw_low       [NumSess];
  longint bw_high      [NumSess];
  int     pointer;
  bit     visit_open;
  int     rotation;

  // the quantum offered or running
  bit     offer_open;
  bit     quantum_open;
  int     quantum_session;
  int     quantum_rule;
  bit     quantum_either;
  int     quantum_count;
  bit     quantum_reset;
  bit     offer_checked;
  bit     match_found;
  int     match_rule;
  bit     match_new_visit;
  bit     match_either;
  bit     match_refill_seen;
  bit     match_resident_seen;
  bit     match_rect_seen;
  bit     match_plain_seen;
  longint match_first_cycle;
  int     match_plain_min;
  int     match_weight;

  // candidates of the cycles since the last quantum end
  typedef struct {
    longint cycle;
    int     session;
    int     rule;
    bit     new_visit;
    int     count_low;
    int     count_high;
    int     plain_low;
    bit     resident;
    bit     rect;
    bit     certain;
    int     weight;
    int     changes;
  } cand_t;

  cand_t  window [$];
  int     idle_cycles;
  bit     idle_reported;

  int     eligible     [NumSess];
  int     token        [NumSess];
  int     bw_low_count [NumSess];
  int     bw_high_count[NumSess];

  // ==========================================================================
  // Configuration that may still act on the buckets
  // ==========================================================================

  sess_cfg_t cfg_seen         [NumSess];
  bit        cfg_moving       [NumSess];
  int        cfg_settle       [NumSess];
  bit        live_all         [NumSess];
  bit        live_any         [NumSess];
  int        cap_add_low      [NumSess];
  int        cap_add_high     [NumSess];
  int        cap_top_low      [NumSess];
  int        cap_top_high     [NumSess];
  longint    rate_low         [NumSess];
  longint    rate_high        [NumSess];
  longint    bw_top_low       [NumSess];
  longint    bw_top_high      [NumSess];
  bit        unregulated_grant[NumSess];
  longint    changed_cycle    [NumSess];

  function automatic bit sched_fields_differ(sess_cfg_t a, sess_cfg_t b);
    return a.sess_class != b.sess_class || a.priority_level != b.priority_level || a.weight != b.weight
           || a.live_cap != b.live_cap || a.live_depth != b.live_depth || a.bw_rate != b.bw_rate
           || a.bw_depth != b.bw_depth;
  endfunction

  function automatic void settle_config(int s);
    cfg_seen[s]     = sess_cfg_i[s];
    cfg_moving[s]   = 1'b0;
    cfg_settle[s]   = 0;
    live_all[s]     = is_live(s);
    live_any[s]     = is_live(s);
    cap_add_low[s]  = int'(sess_cfg_i[s].live_cap);
    cap_add_high[s] = int'(sess_cfg_i[s].live_cap);
    cap_top_low[s]  = cap_full(s);
    cap_top_high[s] = cap_full(s);
    rate_low[s]     = bw_rate(s);
    rate_high[s]    = bw_rate(s);
    bw_top_low[s]   = bw_full(s);
    bw_top_high[s]  = bw_full(s);
  endfunction

  function automatic void widen_config(int s);
    live_all[s]     = live_all[s] && is_live(s);
    live_any[s]     = live_any[s] || is_live(s);
    cap_add_low[s]  = min2(cap_add_low[s], int'(sess_cfg_i[s].live_cap));
    cap_add_high[s] = max2(cap_add_high[s], int'(sess_cfg_i[s].live_cap));
    cap_top_low[s]  = min2(cap_top_low[s], cap_full(s));
    cap_top_high[s] = max2(cap_top_high[s], cap_full(s));
    rate_low[s]     = (bw_rate(s) < rate_low[s]) ? bw_rate(s) : rate_low[s];
    rate_high[s]    = (bw_rate(s) > rate_high[s]) ? bw_rate(s) : rate_high[s];
    bw_top_low[s]   = (bw_full(s) < bw_top_low[s]) ? bw_full(s) : bw_top_low[s];
    bw_top_high[s]  = (bw_full(s) > bw_top_high[s]) ? bw_full(s) : bw_top_high[s];
  endfunction

  // A bucket that was not kept while RATE was 0 and its session had a grant
  // is unknown when RATE is set again, because the rules give it no level.
  function automatic void follow_config();
    for (int s = 0; s < NumSess; s++) begin
      if (sched_fields_differ(sess_cfg_i[s], cfg_seen[s])) begin
        config_changes++;
        if (trace) begin
          $display("sched_ref cycle %0d: s%0d written, class %0d priority %0d weight %0d cap %0d depth %0d rate %0d bw depth %0d",
                   cycle, s, sess_cfg_i[s].sess_class, sess_cfg_i[s].priority_level, sess_cfg_i[s].weight,
                   sess_cfg_i[s].live_cap, sess_cfg_i[s].live_depth, sess_cfg_i[s].bw_rate, sess_cfg_i[s].bw_depth);
        end
        if (cfg_seen[s].bw_rate == '0 && bw_rate(s) != 0 && unregulated_grant[s]) begin
          bw_low[s]            = 0;
          bw_high[s]           = (bw_full(s) > bw_top_high[s]) ? bw_full(s) : bw_top_high[s];
          unregulated_grant[s] = 1'b0;
        end
        widen_config(s);
        cfg_seen[s]      = sess_cfg_i[s];
        cfg_moving[s]    = 1'b1;
        cfg_settle[s]    = 0;
        changed_cycle[s] = cycle;
      end else if (cfg_settle[s] > 0) begin
        cfg_settle[s]--;
        if (cfg_settle[s] == 0) settle_config(s);
      end
    end
  endfunction

  // A write in the cycle of the handshake waits for the grant after it.
  function automatic bit config_passes_grant();
    bit moving;
    moving = 1'b0;
    for (int s = 0; s < NumSess; s++) begin
      if (!cfg_moving[s] || changed_cycle[s] >= cycle) continue;
      moving        = 1'b1;
      cfg_moving[s] = 1'b0;
      cfg_settle[s] = SettleCycles;
    end
    return moving;
  endfunction

  function automatic void reset_state();
    for (int s = 0; s < NumSess; s++) begin
      settle_config(s);
      unregulated_grant[s] = 1'b0;
      cap_low[s]  = cap_full(s);
      cap_high[s] = cap_full(s);
      deficit[s]  = 0;
      bw_low[s]   = bw_full(s);
      bw_high[s]  = bw_full(s);
    end
    pointer       = Unknown;
    visit_open    = 1'b0;
    rotation      = Unknown;
    offer_open    = 1'b0;
    quantum_open  = 1'b0;
    offer_checked = 1'b0;
    match_found   = 1'b0;
    window.delete();
    idle_cycles   = 0;
    idle_reported = 1'b0;
  endfunction

  function automatic void close_visit(int s);
    if (visit_open && pointer == s) begin
      visit_open = 1'b0;
      pointer    = (s + 1) % NumSess;
    end
  endfunction

  // ==========================================================================
  // Candidates of one cycle
  // ==========================================================================

  function automatic void add_candidate(int s, int rule, bit new_visit, bit certain);
    cand_t c;
    int    bound_low;
    int    bound_high;
    int    avail;
    avail = int'(sess_avail_i[s]);
    case (rule)
      RuleToken: begin
        bound_low  = max2(cap_low[s] / 256, 1);
        bound_high = cap_high[s] / 256;
      end
      RuleVod: begin
        bound_low  = new_visit ? min2(deficit[s], weight_of(s)) + weight_of(s) : deficit[s];
        bound_high = bound_low;
      end
      default: begin
        bound_low  = QuantumMax;
        bound_high = QuantumMax;
      end
    endcase
    c.cycle      = cycle;
    c.session    = s;
    c.rule       = rule;
    c.new_visit  = new_visit;
    c.plain_low  = min2(min2(QuantumMax, avail), bound_low);
    c.count_low  = max2(min2(c.plain_low, bw_low_count[s]), 1);
    c.count_high = min2(min2(min2(QuantumMax, avail), bound_high), bw_high_count[s]);
    c.resident   = resident_i[s];
    c.rect       = sess_rect_i[s];
    c.certain    = certain;
    c.weight     = weight_of(s);
    c.changes    = config_changes;
    window.push_back(c);
  endfunction

  // Returns whether a grant is certain to be due in this cycle.
  function automatic bit collect_candidates();
    bit running;
    bit settled;
    running = enable_i && !quiesce_i;
    for (int s = 0; s < NumSess; s++) begin
      bit refill;
      bit rect;
      refill = !resident_i[s];
      rect   = sess_rect_i[s];
      if (!running || sess_avail_i[s] == '0) begin
        eligible[s] = No;
      end else if (bw_rate(s) == 0) begin
        eligible[s] = Yes;
      end else if (bw_low[s] >= charge(1, refill, rect)) begin
        eligible[s] = Yes;
      end else if (bw_high[s] >= charge(1, refill, rect)) begin
        eligible[s] = Maybe;
      end else begin
        eligible[s] = No;
      end
      bw_low_count[s]  = (bw_rate(s) == 0) ? QuantumMax : bw_count(bw_low[s], refill, rect);
      bw_high_count[s] = (bw_rate(s) == 0) ? QuantumMax : bw_count(bw_high[s], refill, rect);
      token[s]         = (cap_low[s] >= 256) ? Yes : ((cap_high[s] >= 256) ? Maybe : No);
    end

    // rule 1, by priority then session number
    settled = 1'b0;
    for (int level = (1 << PriorityW) - 1; level >= 0 && !settled; level--) begin
      for (int s = 0; s < NumSess && !settled; s++) begin
        if (is_live(s) && int'(sess_cfg_i[s].priority_level) == level && eligible[s] != No && token[s] != No) begin
          settled = (eligible[s] == Yes) && (token[s] == Yes);
          add_candidate(s, RuleToken, 1'b0, settled);
        end
      end
    end

    // rule 2, the visit first, then the next visit from the pointer
    if (!settled) begin
      int start;
      if (visit_open && !is_live(pointer) && eligible[pointer] != No && deficit[pointer] >= 1) begin
        settled = eligible[pointer] == Yes;
        add_candidate(pointer, RuleVod, 1'b0, settled);
      end
      start = (pointer == Unknown) ? 0 : pointer;
      for (int k = 0; k < NumSess && !settled; k++) begin
        int s;
        s = (start + k) % NumSess;
        if (visit_open && s == pointer) continue;
        if (!is_live(s) && eligible[s] != No) begin
          // an unknown pointer, after a global reset, may start anywhere
          add_candidate(s, RuleVod, 1'b1, eligible[s] == Yes);
          settled = (eligible[s] == Yes) && (pointer != Unknown);
        end
      end
      if (pointer == Unknown) begin
        for (int s = 0; s < NumSess; s++) if (!is_live(s) && eligible[s] == Yes) settled = 1'b1;
      end
    end

    // rule 3, in rotation after the last such grant
    if (!settled) begin
      int start;
      start = (rotation == Unknown) ? 0 : (rotation + 1) % NumSess;
      for (int k = 0; k < NumSess && !settled; k++) begin
        int s;
        s = (start + k) % NumSess;
        if (is_live(s) && eligible[s] != No && token[s] != Yes) begin
          add_candidate(s, RuleRotation, 1'b0, (eligible[s] == Yes) && (token[s] == No));
          settled = (eligible[s] == Yes) && (token[s] == No) && (rotation != Unknown);
        end
      end
      if (rotation == Unknown) begin
        for (int s = 0; s < NumSess; s++) begin
          if (is_live(s) && eligible[s] == Yes && token[s] == No) settled = 1'b1;
        end
      end
    end
    return settled;
  endfunction

  function automatic string describe_window();
    string text;
    longint last;
    text = "";
    if (window.size() == 0) return "no session eligible";
    last = window[window.size()-1].cycle;
    foreach (window[i]) begin
      if (window[i].cycle == last) begin
        text = {text, $sformatf(" s%0d rule %0d n %0d..%0d%s", window[i].session, window[i].rule,
                                window[i].count_low, window[i].count_high,
                                window[i].new_visit ? " new visit" : "")};
      end
    end
    return text;
  endfunction

  function automatic string describe_state(int s);
    return $sformatf("cap %0d..%0d deficit %0d pointer %0d visit %0b rotation %0d bw %0d..%0d beats avail %0d resident %0b rect %0b",
                     cap_low[s], cap_high[s], deficit[s], pointer, visit_open, rotation,
                     bw_low[s] >>> 12, bw_high[s] >>> 12, sess_avail_i[s], resident_i[s], sess_rect_i[s]);
  endfunction

  // ==========================================================================
  // Offer check
  // ==========================================================================

  function automatic void check_offer(int s, int n);
    bit     found;
    longint oldest;
    oldest = cycle - longint'(DecisionWindow);
    found  = 1'b0;
    // Candidates are grouped by rule and visit kind. A group matches when it
    // names the session and its sizes, over the window, include n.
    for (int i = window.size() - 1; i >= 0 && !found; i--) begin
      int     low;
      int     high;
      int     plain_min;
      longint first;
      longint newest_fit;
      longint lagged_fit;
      longint oldest_fit;
      int     fit_weight;
      int     fit_changes;
      int     lagged_weight;
      int     oldest_weight;
      bit     refill_seen;
      bit     resident_seen;
      bit     rect_seen;
      bit     plain_seen;
      if (window[i].cycle < oldest || window[i].session != s) continue;
      low           = window[i].count_low;
      high          = window[i].count_high;
      plain_min     = window[i].plain_low;
      first         = window[i].cycle;
      newest_fit    = -1;
      lagged_fit    = -1;
      oldest_fit    = -1;
      fit_weight    = window[i].weight;
      fit_changes   = window[i].changes;
      lagged_weight = window[i].weight;
      oldest_weight = window[i].weight;
      refill_seen   = 1'b0;
      resident_seen = 1'b0;
      rect_seen     = 1'b0;
      plain_seen    = 1'b0;
      for (int j = 0; j < window.size(); j++) begin
        if (window[j].cycle < oldest || window[j].session != s || window[j].rule != window[i].rule
            || window[j].new_visit != window[i].new_visit) continue;
        low       = min2(low, window[j].count_low);
        high      = max2(high, window[j].count_high);
        plain_min = min2(plain_min, window[j].plain_low);
        if (window[j].cycle < first) first = window[j].cycle;
        if (window[j].resident) resident_seen = 1'b1;
        else refill_seen = 1'b1;
        if (window[j].rect) rect_seen = 1'b1;
        else plain_seen = 1'b1;
        if (n >= window[j].count_low && n <= window[j].count_high && window[j].cycle > newest_fit) begin
          newest_fit  = window[j].cycle;
          fit_weight  = window[j].weight;
          fit_changes = window[j].changes;
        end
        if (n >= window[j].count_low && n <= window[j].count_high
            && window[j].cycle + longint'(DecisionLag) <= cycle && window[j].cycle > lagged_fit) begin
          lagged_fit    = window[j].cycle;
          lagged_weight = window[j].weight;
        end
        if (n >= window[j].count_low && n <= window[j].count_high
            && (oldest_fit < 0 || window[j].cycle < oldest_fit)) begin
          oldest_fit    = window[j].cycle;
          oldest_weight = window[j].weight;
        end
      end
      if (n >= low && n <= high) begin
        int age;
        found               = 1'b1;
        match_rule          = window[i].rule;
        match_new_visit     = window[i].new_visit;
        match_first_cycle   = first;
        match_plain_min     = plain_min;
        match_refill_seen   = refill_seen;
        match_resident_seen = resident_seen;
        match_rect_seen     = rect_seen;
        match_plain_seen    = plain_seen;
        // When sizes of two WEIGHTs fit the grant, the visit takes the one the
        // scheduler read, at its pick DecisionLag cycles before the offer.
        match_weight        = (lagged_fit >= 0) ? lagged_weight
                              : (oldest_fit >= 0) ? oldest_weight : fit_weight;
        if (fit_changes != config_changes) old_config_grants++;
        age = (newest_fit < 0) ? int'(cycle - window[i].cycle) : int'(cycle - newest_fit);
        if (age > int'(DecisionWindow)) age = DecisionWindow;
        age_histogram[age]++;
        if (age > age_max) age_max = age;
        if (!window[i].certain || low != high) ambiguous_grants++;
      end
    end
    match_found = found;

    // A live grant that fits both the token rule and the rotation leaves
    // the bucket and the rotation pointer open to both.
    match_either = 1'b0;
    if (found && (match_rule == RuleToken || match_rule == RuleRotation)) begin
      int other;
      int low;
      int high;
      other = (match_rule == RuleToken) ? RuleRotation : RuleToken;
      low   = QuantumMax + 1;
      high  = 0;
      foreach (window[j]) begin
        if (window[j].cycle < oldest || window[j].session != s || window[j].rule != other) continue;
        low  = min2(low, window[j].count_low);
        high = max2(high, window[j].count_high);
      end
      match_either = n >= low && n <= high;
    end
    if (!found) begin
      mismatch($sformatf("grant to session %0d of %0d SBs, expected%s; session %0d %s", s, n,
                         describe_window(), s, describe_state(s)));
      // Resynchronize on the grant seen, so that one mismatch does not
      // repeat at every later grant: live sessions expected ahead of it are
      // taken to hold no token, and a token grant bounds its own bucket.
      resyncs++;
      foreach (window[i]) begin
        int t;
        t = window[i].session;
        if (t != s && window[i].rule == RuleToken) begin
          cap_high[t] = min2(cap_high[t], 255);
          cap_low[t]  = min2(cap_low[t], cap_high[t]);
        end
      end
      match_rule          = is_live(s) ? ((cap_high[s] >= 256 * n) ? RuleToken : RuleRotation) : RuleVod;
      if (match_rule == RuleToken) begin
        cap_low[s] = 256 * n;
        if (n < int'(sess_avail_i[s]) && n < QuantumMax) cap_high[s] = min2(cap_high[s], 256 * n + 255);
      end
      match_new_visit     = !(visit_open && pointer == s);
      match_first_cycle   = cycle;
      match_plain_min     = n;
      match_refill_seen   = !resident_i[s];
      match_resident_seen = resident_i[s];
      match_rect_seen     = sess_rect_i[s];
      match_plain_seen    = !sess_rect_i[s];
      match_weight        = weight_of(s);
    end
    if (trace) begin
      $display("sched_ref cycle %0d: grant s%0d n %0d rule %0d%s, expected%s; %s", cycle, s, n, match_rule,
               match_new_visit && match_rule == RuleVod ? " new visit" : "", describe_window(),
               describe_state(s));
    end
  endfunction

  // ==========================================================================
  // Grant and quantum end
  // ==========================================================================

  function automatic void take_grant(int s, int n);
    grants_checked++;
    rule_grants[match_rule]++;
    quantum_open    = 1'b1;
    quantum_session = s;
    quantum_rule    = match_rule;
    quantum_either  = match_either;
    quantum_count   = n;

    // Bandwidth charge, at a cycle between the decision and the handshake. A
    // RATE written since the last grant may or may not regulate this one.
    if (rate_high[s] == 0) begin
      unregulated_grant[s] = 1'b1;
    end else begin
      longint charge_low;
      longint charge_high;
      longint drift;
      bit     regulated;
      regulated   = rate_low[s] != 0 && bw_rate(s) != 0;
      charge_high = charge(n, match_refill_seen, match_rect_seen);
      charge_low  = charge(n, !match_resident_seen, !match_plain_seen);
      drift       = rate_high[s] * (cycle - match_first_cycle + 2);
      if (regulated && bw_low[s] < charge_low) bw_low[s] = charge_low;
      if (regulated && rate_low[s] == rate_high[s] && n < match_plain_min && n < QuantumMax) begin
        longint below;
        below = charge(n + 1, !match_resident_seen, !match_plain_seen) - 1 + drift;
        if (bw_high[s] > below) bw_high[s] = below;
      end
      bw_low[s] = bw_low[s] - charge_high - 2 * rate_high[s];
      if (bw_low[s] < 0) bw_low[s] = 0;
      bw_high[s] = bw_high[s] - (regulated ? charge_low : 0) + drift;
      if (bw_high[s] > bw_top_high[s]) bw_high[s] = bw_top_high[s];
      if (bw_high[s] < bw_low[s]) bw_high[s] = bw_low[s];
      if (quantum_reset) bw_high[s] = bw_top_high[s];
    end

    case (match_rule)
      RuleToken, RuleRotation: begin
        if (match_either) begin
          rotation = Unknown;
        end else if (match_rule == RuleToken) begin
          if (cap_low[s] < 256 * n) cap_low[s] = min2(256 * n, cap_high[s]);
        end else begin
          if (cap_high[s] > 255) cap_high[s] = max2(255, cap_low[s]);
          rotation = s;
        end
      end
      default: begin
        if (match_new_visit || !(visit_open && pointer == s)) begin
          deficit[s] = min2(deficit[s], match_weight) + match_weight;
          pointer    = s;
          visit_open = 1'b1;
        end
      end
    endcase
  endfunction

  function automatic void end_quantum(int s, int k);
    if (!quantum_open) begin
      mismatch($sformatf("quantum end for session %0d with no quantum running", s));
      return;
    end
    if (s != quantum_session) mismatch($sformatf("quantum end names session %0d, granted %0d", s, quantum_session));
    if (k > quantum_count) mismatch($sformatf("quantum end of %0d SBs, granted %0d", k, quantum_count));
    if (k < quantum_count) early_ends++;
    if (k == 0) empty_ends++;
    s = quantum_session;

    // Every searched SB fills every live bucket. A token quantum takes its
    // SBs from its own bucket even when a write has made the session VoD
    // since, and may still add CAP to it as a live session's own searches.
    for (int t = 0; t < NumSess; t++) begin
      int add_low;
      int add_high;
      bit own;
      own = t == s && (quantum_rule == RuleToken || quantum_either);
      if (!live_any[t] && !own) continue;
      add_low  = live_all[t] ? k * cap_add_low[t] : 0;
      add_high = k * cap_add_high[t];
      if (own) begin
        cap_low[t]  = max2(min2(cap_low[t] + add_low, cap_top_low[t]) - 256 * k, 0);
        cap_high[t] = quantum_either ? min2(cap_high[t] + add_high, cap_top_high[t])
                                     : min2(max2(cap_high[t] - 256 * k, 0) + add_high, cap_top_high[t]);
      end else begin
        cap_low[t]  = min2(cap_low[t] + add_low, cap_top_low[t]);
        cap_high[t] = min2(cap_high[t] + add_high, cap_top_high[t]);
      end
      // a session leaves a reset with its buckets full, whatever it searched
      if (t == s && quantum_reset) begin
        cap_low[t]  = cap_top_low[t];
        cap_high[t] = cap_top_high[t];
      end
    end

    if (quantum_reset) begin
      bw_low[s]  = bw_top_low[s];
      bw_high[s] = bw_top_high[s];
    end
    if (quantum_rule == RuleVod) begin
      deficit[s] = quantum_reset ? 0 : max2(deficit[s] - k, 0);
      if (k == 0 || deficit[s] == 0) close_visit(s);
    end
    if (trace) $display("sched_ref cycle %0d: end s%0d %0d of %0d SBs%s; %s", cycle, s, k, quantum_count,
                        quantum_reset ? " after a session reset" : "", describe_state(s));
    quantum_open  = 1'b0;
    quantum_reset = 1'b0;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  bit offer_seen_q;

  always @(posedge clk_i) begin
    cycle++;
    if (!active) begin
      // nothing
    end else if (!rst_ni) begin
      reset_state();
      offer_seen_q  = 1'b0;
      quantum_reset = 1'b0;
    end else begin
      bit settled;

      follow_config();

      // session resets
      for (int s = 0; s < NumSess; s++) begin
        if (!sess_clear_i[s]) continue;
        clears_seen++;
        if (trace) $display("sched_ref cycle %0d: session reset s%0d", cycle, s);
        cap_low[s]           = cap_top_low[s];
        cap_high[s]          = cap_top_high[s];
        bw_low[s]            = bw_top_low[s];
        bw_high[s]           = bw_top_high[s];
        deficit[s]           = 0;
        unregulated_grant[s] = 1'b0;
        // An offer in its first cycle is already the scheduler's, so a clear
        // then also voids the quantum.
        if ((quantum_open || offer_open) && quantum_session == s) quantum_reset = 1'b1;
        else if ((offer_seen_q || grant_valid_i) && int'(grant_i.session) == s) quantum_reset = 1'b1;
        else close_visit(s);
      end

      // quantum end
      if (quantum_end_valid_i) begin
        end_quantum(int'(quantum_end_i.session), int'(quantum_end_i.count));
        window.delete();
      end

      // deficits of sessions with nothing to grant between quanta
      for (int s = 0; s < NumSess; s++) begin
        bit busy;
        busy = (quantum_open && quantum_session == s) || (offer_seen_q && int'(grant_i.session) == s)
               || (quantum_end_valid_i && int'(quantum_end_i.session) == s);
        if (!is_live(s) && sess_avail_i[s] == '0 && !busy) begin
          deficit[s] = 0;
          close_visit(s);
        end
      end

      // bucket limits and bandwidth refill
      for (int s = 0; s < NumSess; s++) begin
        cap_low[s]  = min2(cap_low[s], cap_top_low[s]);
        cap_high[s] = min2(cap_high[s], cap_top_high[s]);
        if (rate_high[s] != 0) begin
          bw_low[s]  = bw_low[s] + rate_low[s];
          bw_high[s] = bw_high[s] + rate_high[s];
        end
        if (bw_low[s] > bw_top_low[s]) bw_low[s] = bw_top_low[s];
        if (bw_high[s] > bw_top_high[s]) bw_high[s] = bw_top_high[s];
      end

      // candidates while no quantum is offered or running
      settled = 1'b0;
      if (!quantum_open && !offer_seen_q) begin
        settled = collect_candidates();
        while (window.size() != 0 && window[0].cycle < cycle - longint'(DecisionWindow)) void'(window.pop_front());
      end

      // a new offer
      if (grant_valid_i && !offer_seen_q) begin
        if (quantum_open) mismatch("grant offered while a quantum is running");
        quantum_session = int'(grant_i.session);
        check_offer(int'(grant_i.session), int'(grant_i.count));
        offer_open = 1'b1;
      end
      offer_seen_q = grant_valid_i && !grant_ready_i;

      if (grant_valid_i && grant_ready_i) begin
        if (config_passes_grant()) grants_after_write++;
        take_grant(int'(grant_i.session), int'(grant_i.count));
        offer_open = 1'b0;
        window.delete();
      end

      // a grant that is certainly due must be offered
      if (settled && !grant_valid_i && !quantum_open) begin
        idle_cycles++;
        if (idle_cycles > int'(IdleLimit) && !idle_reported) begin
          mismatch($sformatf("no grant offered for %0d cycles while due:%s", idle_cycles, describe_window()));
          idle_reported = 1'b1;
        end
      end else begin
        idle_cycles   = 0;
        idle_reported = 1'b0;
      end
    end
  end

  initial cycle = 0;

  function automatic void report(string name);
    string ages;
    ages = "";
    for (int a = 0; a <= DecisionWindow; a++) if (age_histogram[a] != 0) ages = {ages, $sformatf(" %0d:%0d", a, age_histogram[a])};
    $display("%s: %0d grants checked (rule 1 %0d, rule 2 %0d, rule 3 %0d), %0d with an open choice, %0d early ends, %0d empty, %0d reset cycles, %0d mismatches, %0d resynchronized",
             name, grants_checked, rule_grants[1], rule_grants[2], rule_grants[3], ambiguous_grants, early_ends,
             empty_ends, clears_seen, errors, resyncs);
    $display("%s: decision age in cycles before the offer:%s", name, ages);
    $display("%s: %0d configuration changes, %0d grants the first after one, %0d decided on a configuration changed before the offer",
             name, config_changes, grants_after_write, old_config_grants);
  endfunction

  final begin
    if (active && !AlwaysOn) report("sched_ref");
  end

endmodule
