// ============================================================================
// tb_mme_interp.sv : interpolator unit testbench
// ============================================================================

module tb_mme_interp;
  import mme_pkg::*;

  localparam int unsigned NumLanes       = 2;
  localparam int unsigned InterpLatency  = 7;
  localparam int unsigned NumCombos      = 512;
  localparam int unsigned NumPatterns    = 9;
  localparam int unsigned RandomCycles   = 3000;
  localparam int unsigned ResetCycles    = 3;
  localparam int unsigned AfterReset     = 300;
  localparam int unsigned WatchdogCycles = 20000;

  // ==========================================================================
  // Reference taps
  // ==========================================================================

  // Table 1 of the interpolator paper, rows 1/8, 1/4, 3/8 and 1/2, in the
  // family order of the descriptor (regular, sharp, smooth, bilinear).
  localparam int HalfTaps [4][4][8] = '{
    '{'{-1, 3, -10, 122, 18, -6, 2, 0},
      '{-1, 4, -16, 112, 37, -11, 4, -1},
      '{-1, 5, -19, 97, 58, -16, 5, -1},
      '{-1, 6, -19, 78, 78, -19, 6, -1}},
    '{'{-2, 5, -13, 125, 17, -6, 3, -1},
      '{-4, 9, -20, 115, 37, -13, 6, -2},
      '{-4, 10, -24, 100, 59, -19, 9, -3},
      '{-4, 11, -23, 80, 80, -23, 11, -4}},
    '{'{-2, -2, 29, 63, 41, 2, -3, 0},
      '{-2, -3, 24, 62, 46, 5, -4, 0},
      '{-1, -4, 18, 59, 51, 9, -4, 0},
      '{-1, -4, 14, 55, 55, 14, -4, -1}},
    '{'{0, 0, 0, 112, 16, 0, 0, 0},
      '{0, 0, 0, 96, 32, 0, 0, 0},
      '{0, 0, 0, 80, 48, 0, 0, 0},
      '{0, 0, 0, 64, 64, 0, 0, 0}}
  };

  function automatic int tap(input logic [1:0] family, input int phase, input int k);
    if (phase == 0) begin
      return (k == 3) ? 128 : 0;
    end
    if (phase <= 4) begin
      return HalfTaps[family][phase-1][k];
    end
    return HalfTaps[family][8-phase-1][7-k];
  endfunction

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================

  logic                              clk;
  logic                              rst_n;
  logic        [NumLanes-1:0]        valid_in;
  interp_req_t [NumLanes-1:0]        req_in;
  logic        [NumLanes-1:0]        valid_out;
  interp_rsp_t [NumLanes-1:0]        rsp_out;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mme_interp u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .lane_valid_i (valid_in),
    .lane_req_i   (req_in),
    .lane_valid_o (valid_out),
    .lane_rsp_o   (rsp_out)
  );

  int unsigned cycle;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // ==========================================================================
  // Model and cover counts
  // ==========================================================================

  int across_high [2];
  int across_low  [2];
  int output_high [2];
  int output_low  [2];
  int sharp_across_high_10;

  function automatic int clip(input int value, input int top);
    if (value < 0) begin
      return 0;
    end
    if (value > top) begin
      return top;
    end
    return value;
  endfunction

  task automatic predict(input interp_window_t window, input family_e family,
                         input logic [2:0] phase_x, input logic [2:0] phase_y,
                         input logic bd10, output block8_t block);
    int top;
    bit depth;
    int across [15][8];
    int sum;
    int value;

    depth = bd10;
    top   = bd10 ? 1023 : 255;

    for (int r = 0; r < 15; r++) begin
      for (int c = 0; c < 8; c++) begin
        sum = 0;
        for (int k = 0; k < 8; k++) begin
          sum += tap(family, int'(phase_x), k) * int'(window[r][c+k]);
        end
        value = (sum + 64) >>> 7;
        if (value > top) begin
          across_high[depth]++;
          if (family == FamSharp && bd10) begin
            sharp_across_high_10++;
          end
        end
        if (value < 0) begin
          across_low[depth]++;
        end
        across[r][c] = clip(value, top);
      end
    end

    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        sum = 0;
        for (int k = 0; k < 8; k++) begin
          sum += tap(family, int'(phase_y), k) * across[r+k][c];
        end
        value = (sum + 64) >>> 7;
        if (value > top) begin
          output_high[depth]++;
        end
        if (value < 0) begin
          output_low[depth]++;
        end
        block[r][c] = SampleW'(clip(value, top));
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Patterns 7 and 8 line the extremes up with the signs of the selected
  // taps in both directions, so the sharp filters overshoot and undershoot.
  task automatic make_window(input int pattern, input logic [1:0] family, input int phase_x,
                             input int phase_y, input logic bd10,
                             output interp_window_t window);
    int  top;
    int  offset_x;
    int  offset_y;
    logic [SampleW-1:0] value;
    logic positive_x;
    logic positive_y;

    top      = bd10 ? 1023 : 255;
    offset_x = $urandom_range(0, 7);
    offset_y = $urandom_range(0, 7);
    for (int r = 0; r < 15; r++) begin
      for (int c = 0; c < 15; c++) begin
        positive_x = tap(family, phase_x, (c + offset_x) % 8) > 0;
        positive_y = tap(family, phase_y, (r + offset_y) % 8) > 0;
        unique case (pattern)
          0:       value = SampleW'($urandom_range(0, top));
          1:       value = '0;
          2:       value = SampleW'(top);
          3:       value = ($urandom_range(0, 1) != 0) ? SampleW'(top) : '0;
          4:       value = ((r + c) % 2 != 0) ? SampleW'(top) : '0;
          5:       value = (c % 2 != 0) ? SampleW'(top) : '0;
          6:       value = (r % 2 != 0) ? SampleW'(top) : '0;
          7:       value = (positive_x == positive_y) ? SampleW'(top) : '0;
          default: value = (positive_x == positive_y) ? '0 : SampleW'(top);
        endcase
        window[r][c] = value;
      end
    end
  endtask

  typedef struct {
    interp_rsp_t rsp;
    int unsigned due;
  } expect_t;

  expect_t             queue [NumLanes][$];
  logic [15:0]         next_tag [NumLanes];
  bit                  combo_seen [NumLanes][NumCombos];
  bit                  pattern_seen [NumLanes][NumPatterns];
  logic [NumLanes-1:0] valid_last;
  int                  both_lanes;
  int                  back_to_back;
  int                  checked;
  int                  reset_gap_hits;

  task automatic issue(input int lane, input int combo, input int pattern);
    interp_req_t req;
    expect_t     entry;

    req.family  = family_e'(combo[1:0]);
    req.phase_x = 3'(combo >> 2);
    req.phase_y = 3'(combo >> 5);
    req.bd10    = combo[8];
    req.tag     = next_tag[lane];
    make_window(pattern, combo[1:0], int'(req.phase_x), int'(req.phase_y), req.bd10,
                req.window);

    entry.rsp.tag = req.tag;
    predict(req.window, req.family, req.phase_x, req.phase_y, req.bd10, entry.rsp.block);
    entry.due = cycle + InterpLatency;
    if (rst_n) begin
      queue[lane].push_back(entry);
      combo_seen[lane][combo] = 1'b1;
      pattern_seen[lane][pattern] = 1'b1;
    end

    next_tag[lane]++;
    valid_in[lane] = 1'b1;
    req_in[lane]   = req;
  endtask

  // Idle cycles carry random payload, which the lane must ignore.
  task automatic idle(input int lane);
    valid_in[lane]        = 1'b0;
    req_in[lane].phase_x  = 3'($urandom);
    req_in[lane].phase_y  = 3'($urandom);
    req_in[lane].family   = family_e'($urandom_range(0, 3));
    req_in[lane].bd10     = 1'($urandom);
    req_in[lane].tag      = 16'($urandom);
    for (int r = 0; r < 15; r++) begin
      for (int c = 0; c < 15; c++) begin
        req_in[lane].window[r][c] = SampleW'($urandom);
      end
    end
  endtask

  // ==========================================================================
  // Response check
  // ==========================================================================

  task automatic check_outputs();
    expect_t entry;

    for (int l = 0; l < NumLanes; l++) begin
      if (valid_out[l]) begin
        if (queue[l].size() == 0) begin
          $display("FAIL lane %0d responded at cycle %0d with nothing expected", l, cycle);
          $fatal(1, "unexpected response");
        end
        entry = queue[l].pop_front();
        if (entry.due != cycle) begin
          $display("FAIL lane %0d tag %0h arrived at cycle %0d, due %0d", l, entry.rsp.tag,
                   cycle, entry.due);
          $fatal(1, "latency");
        end
        if (rsp_out[l].tag !== entry.rsp.tag) begin
          $display("FAIL lane %0d tag %0h, expected %0h", l, rsp_out[l].tag, entry.rsp.tag);
          $fatal(1, "tag");
        end
        for (int r = 0; r < 8; r++) begin
          for (int c = 0; c < 8; c++) begin
            if (rsp_out[l].block[r][c] !== entry.rsp.block[r][c]) begin
              $display("FAIL lane %0d tag %0h sample (%0d,%0d) is %0d, expected %0d", l,
                       entry.rsp.tag, r, c, rsp_out[l].block[r][c], entry.rsp.block[r][c]);
              $fatal(1, "sample mismatch");
            end
          end
        end
        checked++;
      end else if (queue[l].size() != 0 && queue[l][0].due <= cycle) begin
        $display("FAIL lane %0d tag %0h missing at cycle %0d", l, queue[l][0].rsp.tag, cycle);
        $fatal(1, "missing response");
      end
    end
  endtask

  // start a cycle: check what the last edge produced, then drive
  task automatic step();
    @(negedge clk);
    cycle++;
    check_outputs();
    if (valid_in == '1) begin
      both_lanes++;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (valid_in[l] && valid_last[l]) begin
        back_to_back++;
      end
    end
    valid_last = valid_in;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int combo;
    int pattern;

    rst_n      = 1'b0;
    cycle      = 0;
    valid_last = '0;
    for (int l = 0; l < NumLanes; l++) begin
      next_tag[l] = 16'(l * 16'h4000);
      idle(l);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // every family, phase pair, depth and pattern on both lanes at once
    for (int n = 0; n < int'(NumCombos * NumPatterns); n++) begin
      step();
      issue(0, n % NumCombos, (n / NumCombos) % NumPatterns);
      issue(1, (n * 5 + 3) % NumCombos, (n / NumCombos + 4) % NumPatterns);
    end

    // random traffic with gaps
    for (int n = 0; n < int'(RandomCycles); n++) begin
      step();
      for (int l = 0; l < NumLanes; l++) begin
        if ($urandom_range(0, 3) != 0) begin
          combo   = $urandom_range(0, NumCombos - 1);
          pattern = $urandom_range(0, NumPatterns - 1);
          issue(l, combo, pattern);
        end else begin
          idle(l);
        end
      end
    end

    // reset with blocks in flight, requests held during reset
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      queue[l].delete();
    end
    for (int n = 0; n < int'(ResetCycles); n++) begin
      step();
      if (valid_out != '0) begin
        $display("FAIL response during reset at cycle %0d", cycle);
        $fatal(1, "reset");
      end
      for (int l = 0; l < NumLanes; l++) begin
        issue(l, $urandom_range(0, NumCombos - 1), 0);
      end
    end

    // request in the first cycle after reset
    step();
    rst_n = 1'b1;
    for (int l = 0; l < NumLanes; l++) begin
      issue(l, $urandom_range(0, NumCombos - 1), 3);
    end
    for (int n = 0; n < int'(AfterReset); n++) begin
      step();
      if (n == int'(InterpLatency) - 1 && valid_out == '1) begin
        reset_gap_hits++;
      end
      for (int l = 0; l < NumLanes; l++) begin
        if ($urandom_range(0, 1) != 0) begin
          issue(l, $urandom_range(0, NumCombos - 1), $urandom_range(0, NumPatterns - 1));
        end else begin
          idle(l);
        end
      end
    end

    // drain
    // The last requests are driven at this negedge, so the lanes go idle only
    // after the next edge has taken them.
    step();
    for (int l = 0; l < NumLanes; l++) begin
      idle(l);
    end
    repeat (InterpLatency + 1) step();
    for (int l = 0; l < NumLanes; l++) begin
      if (queue[l].size() != 0) begin
        $display("FAIL lane %0d has %0d responses outstanding", l, queue[l].size());
        $fatal(1, "drain");
      end
    end

    report_cover();
    $display("PASS tb_mme_interp: %0d blocks checked in %0d cycles", checked, cycle);
    $finish;
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  task automatic cover_point(input string name, input int count);
    $display("  cover %-44s %0d", name, count);
    if (count == 0) begin
      $display("FAIL cover point %s not hit", name);
      $fatal(1, "cover");
    end
  endtask

  task automatic report_cover();
    int combos [NumLanes];
    int patterns [NumLanes];

    for (int l = 0; l < NumLanes; l++) begin
      combos[l]   = 0;
      patterns[l] = 0;
      for (int i = 0; i < int'(NumCombos); i++) begin
        combos[l] += int'(combo_seen[l][i]);
      end
      for (int i = 0; i < int'(NumPatterns); i++) begin
        patterns[l] += int'(pattern_seen[l][i]);
      end
      $display("  lane %0d: %0d of %0d family/phase/depth combinations, %0d of %0d patterns",
               l, combos[l], NumCombos, patterns[l], NumPatterns);
      if (combos[l] != int'(NumCombos) || patterns[l] != int'(NumPatterns)) begin
        $display("FAIL lane %0d stimulus incomplete", l);
        $fatal(1, "cover");
      end
    end

    cover_point("intermediate clamp high, 8-bit", across_high[0]);
    cover_point("intermediate clamp high, 10-bit", across_high[1]);
    cover_point("intermediate clamp low, 8-bit", across_low[0]);
    cover_point("intermediate clamp low, 10-bit", across_low[1]);
    cover_point("sharp intermediate clamp high, 10-bit", sharp_across_high_10);
    cover_point("output clamp high, 8-bit", output_high[0]);
    cover_point("output clamp high, 10-bit", output_high[1]);
    cover_point("output clamp low, 8-bit", output_low[0]);
    cover_point("output clamp low, 10-bit", output_low[1]);
    cover_point("both lanes in one cycle", both_lanes);
    cover_point("back-to-back requests", back_to_back);
    cover_point("responses to the first cycle after reset", reset_gap_hits);
  endtask

endmodule
