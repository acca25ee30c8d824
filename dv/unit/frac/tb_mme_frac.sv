// ============================================================================
// tb_mme_frac.sv : unit testbench of the fractional search
// ============================================================================

// Testbench waivers: helpers take whole tokens and integers and use a few
// fields, and the scoreboard updates its queues with blocking assignments.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module tb_mme_frac;

  import mme_pkg::*;

  // The model's tables and queues are large, and toggle coverage of them
  // slows every cycle and swells the build, so the testbench is left out of
  // code coverage. The coverage of the RTL below it is kept.
  /* verilator coverage_off */

  // Release 1.0 cycles per SB of the throughput runs below with RECT clear,
  // which a RECT-clear job must repeat exactly.
`ifdef TB_RTL_INTERP
  localparam int unsigned Latency        = 7;
  localparam real         FullRelease    = 3111.0;
  localparam real         QuarterRelease = 2087.0;
`else
  localparam int unsigned Latency        = 8;
  localparam real         FullRelease    = 3112.0;
  localparam real         QuarterRelease = 2088.0;
`endif

  localparam int unsigned FrameWLimit  = 232;
  localparam int unsigned FrameHLimit  = 168;
  localparam longint     Watchdog     = 3_000_000;
  localparam longint     StallLimit   = 40_000;
  localparam int unsigned FullTarget   = 3072;
  localparam int unsigned QuarterTarget = 2048;

  // integer refinement cycles per SB at full range (make test-intref)
  localparam real         IntrefPerSb   = 3626.0;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  logic                   kill_valid;
  kill_t                  kill;
  logic                   in_tok_valid;
  logic                   in_tok_ready;
  sb_token_t              in_tok;
  block_centers_t         in_blocks;
  logic                   in_part_valid;
  logic                   in_part_ready;
  part_result_t           in_part;
  logic                   out_tok_valid;
  logic                   out_tok_ready;
  sb_token_t              out_tok;
  logic                   out_part_valid;
  logic                   out_part_ready;
  part_result_t           out_part;
  logic                   reg_rd_valid;
  region_rd_req_t         reg_rd;
  region_rows_t           reg_rd_data;
  logic                   src_rd_valid;
  src_rd_req_t            src_rd;
  source_rows_t           src_rd_data;
  logic [1:0]             interp_valid_req;
  interp_req_t [1:0]      interp_req;
  logic [1:0]             interp_valid_rsp;
  interp_rsp_t [1:0]      interp_rsp;
  logic                   region_free_valid;
  logic                   region_free;
  logic                   slot_free_valid;
  logic [SourceSlotW-1:0] slot_free;

  mme_frac #(
    .InterpLatency (Latency)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .kill_valid_i        (kill_valid),
    .kill_i              (kill),
    .in_tok_valid_i      (in_tok_valid),
    .in_tok_ready_o      (in_tok_ready),
    .in_tok_i            (in_tok),
    .in_blocks_i         (in_blocks),
    .in_part_valid_i     (in_part_valid),
    .in_part_ready_o     (in_part_ready),
    .in_part_i           (in_part),
    .out_tok_valid_o     (out_tok_valid),
    .out_tok_ready_i     (out_tok_ready),
    .out_tok_o           (out_tok),
    .out_part_valid_o    (out_part_valid),
    .out_part_ready_i    (out_part_ready),
    .out_part_o          (out_part),
    .reg_rd_valid_o      (reg_rd_valid),
    .reg_rd_o            (reg_rd),
    .reg_rd_data_i       (reg_rd_data),
    .src_rd_valid_o      (src_rd_valid),
    .src_rd_o            (src_rd),
    .src_rd_data_i       (src_rd_data),
    .interp_valid_o      (interp_valid_req),
    .interp_req_o        (interp_req),
    .interp_valid_i      (interp_valid_rsp),
    .interp_rsp_i        (interp_rsp),
    .region_free_valid_o (region_free_valid),
    .region_free_o       (region_free),
    .slot_free_valid_o   (slot_free_valid),
    .slot_free_o         (slot_free)
  );

  // ==========================================================================
  // Filter taps
  // ==========================================================================

  // Table 1 of the interpolator paper, phases 1/8 to 4/8 of each family
  int taps [4][8][8];

  initial begin
    int base [4][4][8];
    base[0] = '{'{-1, 3, -10, 122, 18, -6, 2, 0}, '{-1, 4, -16, 112, 37, -11, 4, -1},
                '{-1, 5, -19, 97, 58, -16, 5, -1}, '{-1, 6, -19, 78, 78, -19, 6, -1}};
    base[1] = '{'{-2, 5, -13, 125, 17, -6, 3, -1}, '{-4, 9, -20, 115, 37, -13, 6, -2},
                '{-4, 10, -24, 100, 59, -19, 9, -3}, '{-4, 11, -23, 80, 80, -23, 11, -4}};
    base[2] = '{'{-2, -2, 29, 63, 41, 2, -3, 0}, '{-2, -3, 24, 62, 46, 5, -4, 0},
                '{-1, -4, 18, 59, 51, 9, -4, 0}, '{-1, -4, 14, 55, 55, 14, -4, -1}};
    base[3] = '{'{0, 0, 0, 112, 16, 0, 0, 0}, '{0, 0, 0, 96, 32, 0, 0, 0},
                '{0, 0, 0, 80, 48, 0, 0, 0}, '{0, 0, 0, 64, 64, 0, 0, 0}};
    for (int f = 0; f < 4; f++) begin
      for (int k = 0; k < 8; k++) taps[f][0][k] = (k == 3) ? 128 : 0;
      for (int p = 1; p <= 4; p++) begin
        for (int k = 0; k < 8; k++) taps[f][p][k] = base[f][p-1][k];
      end
      for (int p = 5; p < 8; p++) begin
        for (int k = 0; k < 8; k++) taps[f][p][k] = taps[f][8-p][7-k];
      end
      for (int p = 0; p < 8; p++) begin
        int sum;
        sum = 0;
        for (int k = 0; k < 8; k++) sum += taps[f][p][k];
        if (sum != 128) $fatal(1, "FAIL filter %0d phase %0d sums to %0d", f, p, sum);
      end
    end
  end

  function automatic int clip(int value, bit bd10);
    int top;
    top = bd10 ? 1023 : 255;
    if (value < 0) return 0;
    if (value > top) return top;
    return value;
  endfunction

  // ==========================================================================
  // Interpolator lanes
  // ==========================================================================

`ifdef TB_RTL_INTERP
  mme_interp u_interp (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .lane_valid_i (interp_valid_req),
    .lane_req_i   (interp_req),
    .lane_valid_o (interp_valid_rsp),
    .lane_rsp_o   (interp_rsp)
  );
`else
  logic [1:0]        lane_valid_q [Latency];
  interp_rsp_t [1:0] lane_rsp_q   [Latency];

  function automatic interp_rsp_t lane_model(interp_req_t req);
    interp_rsp_t rsp;
    int          horizontal [15][8];
    for (int r = 0; r < 15; r++) begin
      for (int c = 0; c < 8; c++) begin
        int sum;
        sum = 0;
        for (int k = 0; k < 8; k++) begin
          sum += taps[req.family][req.phase_x][k] * int'(req.window[r][c+k]);
        end
        horizontal[r][c] = clip((sum + 64) >>> 7, req.bd10);
      end
    end
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        int sum;
        sum = 0;
        for (int k = 0; k < 8; k++) sum += taps[req.family][req.phase_y][k] * horizontal[r+k][c];
        rsp.block[r][c] = SampleW'(clip((sum + 64) >>> 7, req.bd10));
      end
    end
    rsp.tag = req.tag;
    return rsp;
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      lane_valid_q[0][l] <= rst_n && interp_valid_req[l];
      lane_rsp_q[0][l]   <= interp_valid_req[l] ? lane_model(interp_req[l]) : 'x;
    end
    for (int s = 1; s < Latency; s++) begin
      lane_valid_q[s] <= rst_n ? lane_valid_q[s-1] : 2'b00;
      lane_rsp_q[s]   <= lane_rsp_q[s-1];
    end
  end

  assign interp_valid_rsp = rst_n ? lane_valid_q[Latency-1] : 2'b00;
  assign interp_rsp       = lane_rsp_q[Latency-1];
`endif

  // ==========================================================================
  // Job frames
  // ==========================================================================

  int          frame_w;
  int          frame_h;
  bit          frame_bd10;
  int unsigned ref_frame [];
  int unsigned src_frame [];

  function automatic int ref_at(int x, int y);
    int cx;
    int cy;
    cx = (x < 0) ? 0 : (x >= frame_w) ? frame_w - 1 : x;
    cy = (y < 0) ? 0 : (y >= frame_h) ? frame_h - 1 : y;
    return int'(ref_frame[cy*frame_w+cx]);
  endfunction

  function automatic int src_at(int x, int y);
    if (x >= frame_w || y >= frame_h) return 0;
    return int'(src_frame[y*frame_w+x]);
  endfunction

  // ==========================================================================
  // Region and source slots
  // ==========================================================================

  // region A, then B0 to B3 in their first 48 rows and columns
  localparam int unsigned NumRegions = 1 + NumQuads;
  localparam int unsigned KSize      = BlockRegionSize;

  int unsigned region_mem [2][NumRegions][80][80];
  int unsigned block_mem  [2][BlockCenters][NumBlocks][KSize][KSize];
  int unsigned source_mem [4][64][64];
  bit          region_busy [2];
  bit          source_busy [4];

  logic           reg_rd_valid_q;
  region_rd_req_t reg_rd_q;
  logic           src_rd_valid_q;
  src_rd_req_t    src_rd_q;

  always_ff @(posedge clk) begin
    reg_rd_valid_q <= reg_rd_valid;
    reg_rd_q       <= reg_rd;
    src_rd_valid_q <= src_rd_valid;
    src_rd_q       <= src_rd;
    // Samples past the 48 columns of a quadrant region or the 26 of a block
    // region carry no meaning, so they are driven with noise.
    if (reg_rd_valid_q && reg_rd_q.region == RegionK) begin
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 80; c++) begin
          int row;
          row = int'(reg_rd_q.row) + r;
          reg_rd_data[r][c] <= (row < KSize && c < KSize)
                             ? SampleW'(block_mem[reg_rd_q.slot][reg_rd_q.second][reg_rd_q.block][row][c])
                             : SampleW'($urandom);
        end
      end
    end else if (reg_rd_valid_q) begin
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 80; c++) begin
          int row;
          int size;
          size = (reg_rd_q.region == RegionA) ? 80 : 48;
          row  = int'(reg_rd_q.row) + r;
          reg_rd_data[r][c] <= (row < size && c < size)
                             ? SampleW'(region_mem[reg_rd_q.slot][int'(reg_rd_q.region)][row][c])
                             : SampleW'($urandom);
        end
      end
    end else begin
      reg_rd_data <= 'x;
    end
    if (src_rd_valid_q) begin
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 64; c++) begin
          src_rd_data[r][c] <= SampleW'(source_mem[src_rd_q.slot][(int'(src_rd_q.row)+r)%64][c]);
        end
      end
    end else begin
      src_rd_data <= 'x;
    end
  end

  // reads only of slots that are held
  always_ff @(posedge clk) begin
    if (rst_n && reg_rd_valid && !region_busy[reg_rd.slot]) begin
      $fatal(1, "FAIL region read of released slot %0d", reg_rd.slot);
    end
    if (rst_n && src_rd_valid && !source_busy[src_rd.slot]) begin
      $fatal(1, "FAIL source read of released slot %0d", src_rd.slot);
    end
    if (rst_n && reg_rd_valid
        && ((int'(reg_rd.region) >= NumRegions && reg_rd.region != RegionK) || reg_rd.pair)) begin
      $fatal(1, "FAIL region read of region %0d pair %0d", reg_rd.region, reg_rd.pair);
    end
    if (rst_n && reg_rd_valid && reg_rd.region != RegionK && (reg_rd.second || reg_rd.block != '0)) begin
      $fatal(1, "FAIL region read of region %0d names block %0d second %0d", reg_rd.region,
             reg_rd.block, reg_rd.second);
    end
    if (rst_n && reg_rd_valid
        && (int'(reg_rd.row) > ((reg_rd.region == RegionA) ? 76
                              : (reg_rd.region == RegionK) ? KSize - 4 : 44))) begin
      $fatal(1, "FAIL region read past region %0d at row %0d", reg_rd.region, reg_rd.row);
    end
  end

  // Region A starts at SB + A - 8, region Bq at SB + 32 (q & 1, q >> 1) + Bq - 8,
  // block region (k, n) at SB + 16 (k & 3, k >> 2) + K(k) - 5.
  function automatic void fill_region(int slot, int sx, int sy, int_mv_t ca, quad_list_t cb,
                                      block_centers_t kb);
    for (int n = 0; n < BlockCenters; n++) begin
      for (int k = 0; k < NumBlocks; k++) begin
        int_mv_t center;
        int      left;
        int      top;
        center = (n == 0) ? kb.first[k] : kb.second[k];
        left   = 64 * sx + 16 * (k % 4) + int'(center.x) - BlockMargin;
        top    = 64 * sy + 16 * (k / 4) + int'(center.y) - BlockMargin;
        for (int r = 0; r < KSize; r++) begin
          for (int c = 0; c < KSize; c++) block_mem[slot][n][k][r][c] = ref_at(left + c, top + r);
        end
      end
    end
    for (int k = 0; k < NumRegions; k++) begin
      int_mv_t center;
      int      left;
      int      top;
      int      size;
      center = (k == 0) ? ca : cb[k-1];
      left   = 64 * sx + int'(center.x) - 8 + ((k == 0) ? 0 : 32 * ((k - 1) % 2));
      top    = 64 * sy + int'(center.y) - 8 + ((k == 0) ? 0 : 32 * ((k - 1) / 2));
      size   = (k == 0) ? 80 : 48;
      for (int r = 0; r < size; r++) begin
        for (int c = 0; c < size; c++) region_mem[slot][k][r][c] = ref_at(left + c, top + r);
      end
    end
  endfunction

  function automatic void fill_source(int slot, int sx, int sy);
    for (int r = 0; r < 64; r++) begin
      for (int c = 0; c < 64; c++) source_mem[slot][r][c] = src_at(64 * sx + c, 64 * sy + r);
    end
  endfunction

  // ==========================================================================
  // Reference search
  // ==========================================================================

  typedef struct {
    int x;
    int y;
    int sad;
    int jcost;
    int csum;
  } cand_t;

  function automatic int class_index(int component);
    int z;
    int q;
    int mv_class;
    if (component == 0) return 0;
    z = (component < 0) ? -component - 1 : component - 1;
    mv_class = 0;
    if (z >= 16) begin
      q = z >> 3;
      while (q > 1) begin
        q = q >> 1;
        mv_class++;
      end
    end
    return 1 + mv_class;
  endfunction

  function automatic void cost_of(ref cand_t cand, input job_params_t job);
    cand.csum  = int'(job.cost[class_index(cand.x)]) + int'(job.cost[class_index(cand.y)]);
    cand.jcost = cand.sad + ((int'(job.lambda) * cand.csum) >>> 8);
  endfunction

  function automatic bit cand_better(cand_t a, cand_t b);
    if (a.jcost != b.jcost) return a.jcost < b.jcost;
    if (a.csum != b.csum) return a.csum < b.csum;
    if (a.y != b.y) return a.y < b.y;
    return a.x < b.x;
  endfunction

  function automatic int block_sad(int ox, int oy, int vx, int vy, job_params_t job);
    int ix;
    int iy;
    int fx;
    int fy;
    int horizontal [15][8];
    int sad;
    ix = vx >>> 3;
    iy = vy >>> 3;
    fx = vx & 7;
    fy = vy & 7;
    for (int r = 0; r < 15; r++) begin
      for (int c = 0; c < 8; c++) begin
        int sum;
        sum = 0;
        for (int k = 0; k < 8; k++) begin
          sum += taps[job.family][fx][k] * ref_at(ox + ix + c - 3 + k, oy + iy + r - 3);
        end
        horizontal[r][c] = clip((sum + 64) >>> 7, job.bd10);
      end
    end
    sad = 0;
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        int sum;
        int pred;
        sum = 0;
        for (int k = 0; k < 8; k++) sum += taps[job.family][fy][k] * horizontal[r+k][c];
        pred = clip((sum + 64) >>> 7, job.bd10);
        if (ox + c < frame_w && oy + r < frame_h) begin
          sad += (pred > src_at(ox + c, oy + r)) ? pred - src_at(ox + c, oy + r)
                                                 : src_at(ox + c, oy + r) - pred;
        end
      end
    end
    return sad;
  endfunction

  // first number and size of each partition group, squares then rectangles
  localparam int NumGroups = 10;
  localparam int GroupFirst  [NumGroups] = '{0, 1, 5, 21, 85, 87, 89, 97, 105, 137};
  localparam int GroupWidth  [NumGroups] = '{64, 32, 16, 8, 64, 32, 32, 16, 16, 8};
  localparam int GroupHeight [NumGroups] = '{64, 32, 16, 8, 32, 64, 16, 32, 8, 16};

  // first rectangle inside a quadrant and first inside a 16x16 block
  localparam int FirstQuadRect  = 89;
  localparam int FirstBlockRect = 105;

  function automatic void part_geometry(int p, output int px, output int py, output int width,
                                        output int height);
    int group;
    int q;
    int columns;
    group = 0;
    for (int g = 1; g < NumGroups; g++) if (p >= GroupFirst[g]) group = g;
    q       = p - GroupFirst[group];
    width   = GroupWidth[group];
    height  = GroupHeight[group];
    columns = 64 / width;
    px      = width * (q % columns);
    py      = height * (q / columns);
  endfunction

  // square partition of one size whose top-left sample is (px, py)
  function automatic int square_at(int px, int py, int size);
    case (size)
      64:      return 0;
      32:      return 1 + px / 32 + 2 * (py / 32);
      16:      return 5 + px / 16 + 4 * (py / 16);
      default: return 21 + px / 8 + 8 * (py / 8);
    endcase
  endfunction

  // the square that a rectangle halves
  function automatic int parent_of(int p);
    int px;
    int py;
    int width;
    int height;
    part_geometry(p, px, py, width, height);
    return square_at(px, py, (width > height) ? width : height);
  endfunction

  // the two squares that tile a rectangle, top or left first
  function automatic void children_of(int p, output int first, output int second);
    int px;
    int py;
    int width;
    int height;
    int size;
    part_geometry(p, px, py, width, height);
    size   = (width < height) ? width : height;
    first  = square_at(px, py, size);
    second = square_at(px + width - size, py + height - size, size);
  endfunction

  // Block SADs are kept per job, because a rectangle and its parent read the
  // same blocks at the same vectors.
  int block_memo [longint];

  function automatic int part_sad(int sx, int sy, int p, int vx, int vy, job_params_t job);
    int px;
    int py;
    int width;
    int height;
    int sad;
    part_geometry(p, px, py, width, height);
    sad = 0;
    for (int by = 0; by < height; by += 8) begin
      for (int bx = 0; bx < width; bx += 8) begin
        longint key;
        int     ox;
        int     oy;
        ox  = 64 * sx + px + bx;
        oy  = 64 * sy + py + by;
        key = {16'(ox), 16'(oy), 16'(vx), 16'(vy)};
        if (!block_memo.exists(key)) block_memo[key] = block_sad(ox, oy, vx, vy, job);
        sad += block_memo[key];
      end
    end
    return sad;
  endfunction

  // rectangles partly or wholly outside the frame in searched SBs, the
  // candidate item that won and the region code reported for each valid
  // one, and children taken or refused by their code
  int unsigned rect_edges;
  int unsigned rect_outside;
  int unsigned rect_wins [4];
  int unsigned rect_codes [4];
  int unsigned rect_child_taken;
  int unsigned rect_child_refused;

  // neighbours kept by each square's steps, in the order evaluated
  localparam int unsigned MaxKept = 24;

  int walk_x [NumParts][MaxKept];
  int walk_y [NumParts][MaxKept];
  int walk_n [NumParts];

  function automatic part_result_t reference_search(sb_token_t tok, int p, part_result_t given);
    part_result_t result;
    cand_t        best;
    int           steps;
    walk_n[p] = 0;
    if (!given.valid) return given;
    best.x   = int'(given.mv.x);
    best.y   = int'(given.mv.y);
    best.sad = int'(given.sad);
    cost_of(best, tok.job);
    steps = tok.job.quarter_stop ? 2 : 3;
    for (int step = 0; step < steps; step++) begin
      cand_t centre;
      int    s;
      centre = best;
      s      = 4 >> step;
      for (int dy = -1; dy <= 1; dy++) begin
        for (int dx = -1; dx <= 1; dx++) begin
          cand_t cand;
          if (dx == 0 && dy == 0) continue;
          cand.x = centre.x + s * dx;
          cand.y = centre.y + s * dy;
          if (cand.x > 8 * int'(tok.job.range_x) || cand.x < -8 * int'(tok.job.range_x)) continue;
          if (cand.y > 8 * int'(tok.job.range_y) || cand.y < -8 * int'(tok.job.range_y)) continue;
          walk_x[p][walk_n[p]] = cand.x;
          walk_y[p][walk_n[p]] = cand.y;
          walk_n[p]++;
          cand.sad = part_sad(int'(tok.sb_x), int'(tok.sb_y), p, cand.x, cand.y, tok.job);
          cost_of(cand, tok.job);
          if (cand_better(cand, best)) best = cand;
        end
      end
    end
    result      = given;
    result.mv.x = MvW'(best.x);
    result.mv.y = MvW'(best.y);
    result.sad  = SadW'(best.sad);
    return result;
  endfunction

  // A rectangle takes the best by its own J of its integer result, the
  // neighbours that its parent kept, and for the four larger sizes the final
  // vector of a child whose code names a region that holds the rectangle.
  // It reports the code of the partition whose search gave the winner, its
  // own, its parent's or the child's, and the item that won in winner (1 to
  // 3).
  function automatic part_result_t rect_search(sb_token_t tok, int p, part_result_t given,
                                               part_result_t parent_given,
                                               part_result_t child_given[2],
                                               part_result_t child_final[2], output int winner);
    part_result_t result;
    cand_t        best;
    part_region_e region;
    int           parent;
    winner = 0;
    if (!given.valid) return given;
    best.x   = int'(given.mv.x);
    best.y   = int'(given.mv.y);
    best.sad = int'(given.sad);
    cost_of(best, tok.job);
    winner = 1;
    region = given.region;

    // neighbours of the parent's steps
    parent = parent_of(p);
    for (int i = 0; i < walk_n[parent]; i++) begin
      cand_t cand;
      cand.x   = walk_x[parent][i];
      cand.y   = walk_y[parent][i];
      cand.sad = part_sad(int'(tok.sb_x), int'(tok.sb_y), p, cand.x, cand.y, tok.job);
      cost_of(cand, tok.job);
      if (cand_better(cand, best)) begin
        best   = cand;
        winner = 2;
        region = parent_given.region;
      end
    end

    // final vectors of the children, code A always and code B within a quadrant
    if (p < FirstBlockRect) begin
      for (int c = 0; c < 2; c++) begin
        cand_t cand;
        if (!child_given[c].valid) continue;
        if (child_given[c].region != PartRegionA
            && !(child_given[c].region == PartRegionB && p >= FirstQuadRect)) begin
          rect_child_refused++;
          continue;
        end
        rect_child_taken++;
        cand.x   = int'(child_final[c].mv.x);
        cand.y   = int'(child_final[c].mv.y);
        cand.sad = part_sad(int'(tok.sb_x), int'(tok.sb_y), p, cand.x, cand.y, tok.job);
        cost_of(cand, tok.job);
        if (cand_better(cand, best)) begin
          best   = cand;
          winner = 3;
          region = child_given[c].region;
        end
      end
    end

    result        = given;
    result.region = region;
    result.mv.x   = MvW'(best.x);
    result.mv.y   = MvW'(best.y);
    result.sad    = SadW'(best.sad);
    return result;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  localparam int unsigned MaxItems = 512;

  part_result_t expected [MaxItems][NumPartsRect];
  sb_token_t    exp_tok_q  [$];
  int           exp_id_q   [$];
  int           exp_beats_q [$];
  part_result_t exp_beat_q [$];
  int           exp_index_q [$];
  int           exp_item_q [$];
  sb_token_t    item_tok [MaxItems];
  int           in_item_id;
  int           in_item_beats;
  int unsigned  region_alloc [2];
  int unsigned  region_freed [2];
  int unsigned  source_alloc [4];
  int unsigned  source_freed [4];
  longint       cycle;
  longint       last_progress;
  int           tokens_out;
  int           beats_out;
  int           killed_out;
  longint       sb_out_time [$];
  bit           measuring;
  int unsigned  tok_accepts;
  int unsigned  part_accepts;
  int unsigned  aborts;
  int unsigned  rect_aborts;
  logic         abort_q;

  // Vector components are copied to int first, because Verilator 5.052
  // prints a signed member of this struct unextended.
  function automatic void show_beat(string label, part_result_t beat);
    int x;
    int y;
    x = int'(beat.mv.x);
    y = int'(beat.mv.y);
    $display("%s valid %0d region %0d mv (%0d,%0d) sad %0d", label, beat.valid, beat.region, x, y,
             beat.sad);
  endfunction

  function automatic void show_mismatch(part_result_t got, part_result_t want, int index,
                                        int item);
    sb_token_t tok;
    tok = item_tok[item];
    show_beat("got ", got);
    show_beat("want", want);
    $display("item %0d sb %0d,%0d rect %0d quarter stop %0d family %0d bd10 %0d range %0d,%0d",
             item, tok.sb_x, tok.sb_y, tok.job.rect, tok.job.quarter_stop, tok.job.family,
             tok.job.bd10, tok.job.range_x, tok.job.range_y);
    if (got.valid && tok.job.tag == job.tag && tok.job.job_seq == job.job_seq) begin
      $display("model SAD of the got vector %0d", part_sad(int'(tok.sb_x), int'(tok.sb_y), index,
                                                        int'(got.mv.x), int'(got.mv.y), tok.job));
    end
  endfunction

  function automatic sb_token_t kill_model(sb_token_t tok, kill_t k);
    logic [JobSeqW-1:0] offset;
    logic [JobSeqW-1:0] span;
    offset = tok.job.job_seq - k.seq_first;
    span   = k.seq_last - k.seq_first;
    if (tok.job.session == k.session && offset <= span) begin
      tok.kill = 1'b1;
      if (tok.kind == TokJobEnd && tok.status == ErrNone) begin
        tok.status = (tok.job.job_seq == k.seq_first || k.code == ErrSessionReset) ? k.code
                                                                                   : ErrFlushed;
      end else if (tok.kind == TokJobEnd && tok.status != ErrSessionReset &&
                   k.code != ErrSessionReset &&
                   (tok.job.job_seq != k.seq_first || k.code == ErrFlushed)) begin
        tok.status = ErrFlushed;
      end
    end
    return tok;
  endfunction

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
    if (cycle > Watchdog) $fatal(1, "FAIL watchdog at cycle %0d", cycle);
    if (cycle - last_progress > StallLimit) begin
      $display("banks %0d %0d in %0d run %0d out %0d flight %0d walk %0d step %0d part %0d load %0d",
               u_dut.bank_state_q[0], u_dut.bank_state_q[1], u_dut.in_ptr_q, u_dut.run_ptr_q,
               u_dut.out_ptr_q, u_dut.in_flight_q, u_dut.u_walk.walk_active_q,
               u_dut.u_walk.walk_step_q, u_dut.u_walk.walk_part_q, u_dut.load_count_q);
      $display("in_part valid %0d ready %0d in_tok valid %0d ready %0d", in_part_valid, in_part_ready,
               in_tok_valid, in_tok_ready);
      $fatal(1, "FAIL no progress for %0d cycles, %0d tokens expected", StallLimit, exp_tok_q.size());
    end
    if (!rst_n) begin
      last_progress <= 0;
      aborts        <= 0;
      rect_aborts   <= 0;
      abort_q       <= 1'b0;
      tok_accepts   <= 0;
      part_accepts  <= 0;
      tokens_out    <= 0;
      beats_out     <= 0;
      killed_out    <= 0;
      region_freed  <= '{default: 0};
      source_freed  <= '{default: 0};
    end else begin
      // searches cut short by a kill broadcast
      abort_q <= u_dut.abort;
      if (u_dut.abort && !abort_q) aborts <= aborts + 1;
      if (u_dut.abort && !abort_q && u_dut.run_tok.job.rect) rect_aborts <= rect_aborts + 1;

      if (in_part_valid && in_part_ready) part_accepts <= part_accepts + 1;
      if (in_tok_valid && in_tok_ready) begin
        tok_accepts <= tok_accepts + 1;
        exp_tok_q.push_back(in_tok);
        exp_id_q.push_back(in_item_id);
        exp_beats_q.push_back(in_item_beats);
      end

      if (out_tok_valid && out_tok_ready) begin
        sb_token_t want;
        int        id;
        int        beats;
        last_progress <= cycle;
        if (exp_tok_q.size() == 0) $fatal(1, "FAIL token out with none expected");
        want  = exp_tok_q.pop_front();
        id    = exp_id_q.pop_front();
        beats = exp_beats_q.pop_front();
        if (out_tok !== want) begin
          $display("got  kind %0d kill %0d status %0d session %0d seq %0d sb %0d,%0d slots %0d/%0d",
                   out_tok.kind, out_tok.kill, out_tok.status, out_tok.job.session,
                   out_tok.job.job_seq, out_tok.sb_x, out_tok.sb_y, out_tok.src_slot,
                   out_tok.region_slot);
          $display("want kind %0d kill %0d status %0d session %0d seq %0d sb %0d,%0d slots %0d/%0d",
                   want.kind, want.kill, want.status, want.job.session,
                   want.job.job_seq, want.sb_x, want.sb_y, want.src_slot, want.region_slot);
          $fatal(1, "FAIL token %0d mismatch", id);
        end
        tokens_out <= tokens_out + 1;
        if (out_tok.kill) killed_out <= killed_out + 1;
        if (beats != 0 && !out_tok.kill) begin
          for (int p = 0; p < beats; p++) begin
            exp_beat_q.push_back(expected[id][p]);
            exp_index_q.push_back(p);
            exp_item_q.push_back(id);
          end
          if (measuring) sb_out_time.push_back(cycle);
        end
      end

      if (out_part_valid && out_part_ready) begin
        part_result_t want;
        int           index;
        int           item;
        if (exp_beat_q.size() == 0) $fatal(1, "FAIL partition beat with none expected");
        want  = exp_beat_q.pop_front();
        index = exp_index_q.pop_front();
        item  = exp_item_q.pop_front();
        beats_out <= beats_out + 1;
        if (out_part !== want) begin
          show_mismatch(out_part, want, index, item);
          $fatal(1, "FAIL partition beat %0d mismatch", index);
        end
      end

      if (kill_valid) begin
        foreach (exp_tok_q[i]) exp_tok_q[i] = kill_model(exp_tok_q[i], kill);
      end

      if (region_free_valid) begin
        if (region_alloc[region_free] == region_freed[region_free]) begin
          $fatal(1, "FAIL release of free region slot %0d", region_free);
        end
        region_freed[region_free] <= region_freed[region_free] + 1;
      end
      if (slot_free_valid) begin
        if (source_alloc[slot_free] == source_freed[slot_free]) begin
          $fatal(1, "FAIL release of free source slot %0d", slot_free);
        end
        source_freed[slot_free] <= source_freed[slot_free] + 1;
      end
    end
  end

  assign region_busy[0] = region_alloc[0] != region_freed[0];
  assign region_busy[1] = region_alloc[1] != region_freed[1];
  for (genvar s = 0; s < 4; s++) begin : g_source_busy
    assign source_busy[s] = source_alloc[s] != source_freed[s];
  end

  // ==========================================================================
  // Block region window edges
  // ==========================================================================

  // windows of block regions at origin 0 and clamped at 10, columns then rows
  int unsigned block_edges [4];

  always @(posedge clk) begin
    if (!rst_n) begin
      block_edges <= '{default: 0};
    end else if (u_dut.u_window.load_block
                 && u_dut.u_window.work_i.region inside {PartRegionK0, PartRegionK1}) begin
      if (u_dut.u_window.origin_col == 0) block_edges[0] <= block_edges[0] + 1;
      if (u_dut.u_window.origin_col > 10) block_edges[1] <= block_edges[1] + 1;
      if (u_dut.u_window.origin_row == 0) block_edges[2] <= block_edges[2] + 1;
      if (u_dut.u_window.origin_row > 10) block_edges[3] <= block_edges[3] + 1;
    end
  end

  // ==========================================================================
  // Output backpressure
  // ==========================================================================

  int unsigned ready_percent;

  always @(posedge clk) begin
    out_tok_ready  <= ($urandom_range(99) < ready_percent);
    out_part_ready <= ($urandom_range(99) < ready_percent);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned        gap_percent;
  int                 item_count;
  logic [JobSeqW-1:0] session_seq [NumSessions];
  job_params_t        job;

  // quadrant centers of send_sb and how often partitions start near them
  bit                 fixed_centers;
  int_mv_t            fixed_a;
  quad_list_t         fixed_b;
  int unsigned        quad_percent;
  int unsigned        corner_percent;
  int unsigned        quad_parts [NumQuads];
  int unsigned        quad_corners [NumQuads];

  // block centers of send_sb and how often 16x16 and 8x8 partitions start
  // within one pel of them
  bit                 fixed_blocks;
  block_centers_t     fixed_k;
  int unsigned        block_percent;
  int unsigned        block_parts [BlockCenters];
  int unsigned        block_corners [BlockCenters];

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  task automatic new_frames(int w, int h, bit bd10, int mode);
    int top;
    frame_w    = w;
    frame_h    = h;
    frame_bd10 = bd10;
    top        = bd10 ? 1023 : 255;
    ref_frame  = new[w * h];
    block_memo.delete();
    src_frame  = new[w * h];
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        case (mode)
          0: ref_frame[y*w+x] = $urandom_range(top);
          1: ref_frame[y*w+x] = top / 3;
          default: ref_frame[y*w+x] = (($urandom_range(7) == 0) ? $urandom_range(1) * top
                                    : (x * 3 + y * 5 + $urandom_range(top / 8)) % (top + 1));
        endcase
      end
    end
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        case (mode)
          0: src_frame[y*w+x] = $urandom_range(top);
          1: src_frame[y*w+x] = top / 2;
          default: src_frame[y*w+x] = ref_at(x + 2, y - 1) ^ $urandom_range(3);
        endcase
        if (src_frame[y*w+x] > top) src_frame[y*w+x] = top;
      end
    end
  endtask

  task automatic new_job(int session, bit search_en, bit quarter_stop, int family, bit bd10,
                         int w, int h, int range_x, int range_y, int lambda, int cost_mode,
                         bit rect);
    block_memo.delete();
    job                  = '0;
    job.session          = SessionW'(session);
    job.job_seq          = session_seq[session];
    session_seq[session] = session_seq[session] + 1'b1;
    job.tag              = $urandom;
    job.search_en        = search_en;
    job.quarter_stop     = quarter_stop;
    job.rect             = rect;
    job.family           = family_e'(family);
    job.bd10             = bd10;
    job.width            = DimW'(w);
    job.height           = DimW'(h);
    job.sb_cols          = (SbColW + 1)'((w + 63) / 64);
    job.sb_rows          = (SbRowW + 1)'((h + 63) / 64);
    job.range_x          = RangeXW'(range_x);
    job.range_y          = RangeYW'(range_y);
    job.lambda           = LambdaW'(lambda);
    for (int i = 0; i < CostEntries; i++) begin
      job.cost[i] = (cost_mode == 0) ? CostEntryW'($urandom) : CostEntryW'(4 * i + 1);
    end
  endtask

  function automatic int_mv_t pick_center();
    int_mv_t center;
    int      x;
    int      y;
    case ($urandom_range(3))
      0: begin
        x = int'(job.range_x);
        y = -int'(job.range_y);
      end
      1: begin
        x = 0;
        y = 0;
      end
      default: begin
        x = pick(-int'(job.range_x), int'(job.range_x));
        y = pick(-int'(job.range_y), int'(job.range_y));
      end
    endcase
    center.x = IntMvW'(x);
    center.y = IntMvW'(y);
    return center;
  endfunction

  function automatic int clamp_range(int value, int range);
    return (value > range) ? range : (value < -range) ? -range : value;
  endfunction

  // a quadrant center other than A and the quadrants before it, sometimes
  // close enough to A that the two squares overlap
  function automatic int_mv_t pick_quad_center(int_mv_t a, quad_list_t taken, int q);
    int_mv_t center;
    for (int attempt = 0; attempt < 16; attempt++) begin
      bit fresh;
      if ($urandom_range(3) == 0) begin
        int x;
        int y;
        x = int'(a.x) + (($urandom_range(1) == 0) ? -pick(5, 8) : pick(5, 8));
        y = int'(a.y) + pick(-8, 8);
        if ($urandom_range(1) == 0) begin
          int swap;
          swap = x - int'(a.x);
          x    = int'(a.x) + (y - int'(a.y));
          y    = int'(a.y) + swap;
        end
        center.x = IntMvW'(clamp_range(x, int'(job.range_x)));
        center.y = IntMvW'(clamp_range(y, int'(job.range_y)));
      end else begin
        center = pick_center();
      end
      fresh = (center != a);
      for (int k = 0; k < q; k++) if (center == taken[k]) fresh = 1'b0;
      if (fresh) return center;
    end
    return center;
  endfunction

  // a square corner with corner_percent, else an edge or any point of it
  function automatic int pick_int(int center, int radius, int range);
    int low;
    int high;
    low  = clamp_range(center - radius, range);
    high = clamp_range(center + radius, range);
    if ($urandom_range(99) < corner_percent) return ($urandom_range(1) == 0) ? low : high;
    case ($urandom_range(3))
      0: return low;
      1: return high;
      default: return pick(low, high);
    endcase
  endfunction

  task automatic pulse_kill(int session, logic [JobSeqW-1:0] first, int extra, int delay);
    fork
      begin
        repeat (delay) @(negedge clk);
        kill.session   = SessionW'(session);
        kill.seq_first = first;
        kill.seq_last  = first + JobSeqW'(extra);
        kill.code      = ErrAborted;
        kill_valid     = 1'b1;
        @(negedge clk);
        kill_valid     = 1'b0;
      end
    join_none
  endtask

  // The driver changes inputs on the falling edge and learns of a transfer
  // from the scoreboard counters, so it never races the rising edge.
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send_token(sb_token_t tok, int beats, int id);
    int unsigned count_before;
    count_before        = tok_accepts;
    in_tok        = tok;
    in_item_id    = id;
    in_item_beats = beats;
    in_tok_valid  = 1'b1;
    do @(negedge clk); while (tok_accepts == count_before);
    in_tok_valid  = 1'b0;
  endtask

  task automatic send_beat(part_result_t beat);
    int unsigned count_before;
    if ($urandom_range(99) < gap_percent) begin
      in_part_valid = 1'b0;
      wait_cycles(pick(1, 3));
    end
    count_before        = part_accepts;
    in_part       = beat;
    in_part_valid = 1'b1;
    do @(negedge clk); while (part_accepts == count_before);
    in_part_valid = 1'b0;
  endtask

  function automatic bit in_square(int x, int y, int_mv_t center, int radius);
    return x >= int'(center.x) - radius && x <= int'(center.x) + radius
        && y >= int'(center.y) - radius && y <= int'(center.y) + radius;
  endfunction

  // token fields and refinement centers of one SB of the current job
  function automatic void new_sb(int sx, int sy, bit killed, output sb_token_t tok,
                                 output block_centers_t blocks);
    tok             = '0;
    tok.kind        = TokSb;
    tok.kill        = killed;
    tok.status      = ErrNone;
    tok.job         = job;
    tok.sb_x        = SbColW'(sx);
    tok.sb_y        = SbRowW'(sy);
    tok.sb_index    = SbIdxW'(sy * int'(job.sb_cols) + sx);
    tok.partition   = PartitionW'($urandom);
    tok.center_a    = fixed_centers ? fixed_a : pick_center();
    for (int q = 0; q < NumQuads; q++) begin
      if (fixed_centers) tok.center_b[q] = fixed_b[q];
      else if ($urandom_range(5) == 0) tok.center_b[q] = tok.center_a;
      else tok.center_b[q] = pick_quad_center(tok.center_a, tok.center_b, q);
    end
    for (int k = 0; k < NumBlocks; k++) begin
      if (fixed_blocks) begin
        blocks.first[k]  = fixed_k.first[k];
        blocks.second[k] = fixed_k.second[k];
      end else begin
        blocks.first[k]  = pick_center();
        blocks.second[k] = ($urandom_range(5) == 0) ? blocks.first[k] : pick_center();
      end
    end
    tok.region_slot = 1'($urandom);
  endfunction

  // integer results of one SB as refinement would give them
  function automatic void integer_results(sb_token_t tok, block_centers_t blocks, int beats,
                                          output part_result_t given [NumPartsRect]);
    int sx;
    int sy;
    sx = int'(tok.sb_x);
    sy = int'(tok.sb_y);

    // A rectangle draws from the evaluated set of its parent, and takes the
    // parent's vector a third of the time.
    for (int p = 0; p < ((job.rect != 0) ? NumPartsRect : NumParts); p++) begin
      int px;
      int py;
      int width;
      int height;
      int level;
      part_geometry(p, px, py, width, height);
      // centers of the evaluated set: A, then Bq, then K0 and K1
      level = (width == 64 || height == 64) ? 0 : (width == 32 || height == 32) ? 1 : 2;
      if (64 * sx + px < frame_w && 64 * sy + py < frame_h) begin
        int_mv_t center;
        int      q;
        int      k;
        int      radius;
        int      ix;
        int      iy;
        q      = px / 32 + 2 * (py / 32);
        k      = px / 16 + 4 * (py / 16);
        center = tok.center_a;
        radius = 4;
        if (level == 2 && $urandom_range(99) < block_percent) begin
          center = ($urandom_range(1) == 0) ? blocks.first[k] : blocks.second[k];
          radius = 1;
        end else if (level != 0 && $urandom_range(99) < quad_percent) begin
          center = tok.center_b[q];
        end
        ix = pick_int(int'(center.x), radius, int'(job.range_x));
        iy = pick_int(int'(center.y), radius, int'(job.range_y));
        if (p >= NumParts && $urandom_range(2) == 0) begin
          ix = int'(given[parent_of(p)].mv.x) >>> 3;
          iy = int'(given[parent_of(p)].mv.y) >>> 3;
        end
        given[p].valid = 1'b1;

        // code as refinement sets it: the first of A, Bq, K0 and K1 whose
        // square holds the vector
        if (in_square(ix, iy, tok.center_a, 4)) given[p].region = PartRegionA;
        else if (in_square(ix, iy, tok.center_b[q], 4)) given[p].region = PartRegionB;
        else if (in_square(ix, iy, blocks.first[k], 1)) given[p].region = PartRegionK0;
        else given[p].region = PartRegionK1;
        if (given[p].region == PartRegionB && beats != 0) begin
          quad_parts[q]++;
          if ((ix - int'(center.x)) * (ix - int'(center.x)) == 16
              && (iy - int'(center.y)) * (iy - int'(center.y)) == 16) begin
            quad_corners[q]++;
          end
        end
        if (given[p].region inside {PartRegionK0, PartRegionK1} && beats != 0) begin
          int      n;
          int_mv_t code_center;
          n           = (given[p].region == PartRegionK1) ? 1 : 0;
          code_center = (n == 1) ? blocks.second[k] : blocks.first[k];
          block_parts[n]++;
          if ((ix - int'(code_center.x)) * (ix - int'(code_center.x)) == 1
              && (iy - int'(code_center.y)) * (iy - int'(code_center.y)) == 1) begin
            block_corners[n]++;
          end
        end
        given[p].mv.x   = MvW'(8 * ix);
        given[p].mv.y   = MvW'(8 * iy);
        given[p].sad    = SadW'(part_sad(sx, sy, p, 8 * ix, 8 * iy, job));
        if (p >= NumParts && beats != 0
            && (64 * sx + px + width > frame_w || 64 * sy + py + height > frame_h)) begin
          rect_edges++;
        end
      end else begin
        given[p]       = part_result_t'({$urandom, $urandom});
        given[p].valid = 1'b0;
        if (p >= NumParts && beats != 0) rect_outside++;
      end
    end
  endfunction

  // expected outputs of one SB, squares before the rectangles that take
  // their walks and final vectors
  function automatic void expected_results(sb_token_t tok, int id, int beats,
                                           part_result_t given [NumPartsRect]);
    for (int p = 0; p < ((tok.job.rect != 0) ? NumPartsRect : NumParts); p++) begin
      if (beats == 0) begin
        expected[id][p] = given[p];
      end else if (p < NumParts) begin
        expected[id][p] = reference_search(tok, p, given[p]);
      end else begin
        part_result_t child_given [2];
        part_result_t child_final [2];
        int           child [2];
        int           winner;
        children_of(p, child[0], child[1]);
        for (int c = 0; c < 2; c++) begin
          child_given[c] = given[child[c]];
          child_final[c] = expected[id][child[c]];
        end
        expected[id][p] = rect_search(tok, p, given[p], given[parent_of(p)], child_given,
                                      child_final, winner);
        rect_wins[winner]++;
        if (expected[id][p].valid) rect_codes[int'(expected[id][p].region)]++;
      end
    end
  endfunction

  // one SB token of the current job, with its partitions when searched
  task automatic send_sb(int sx, int sy, bit killed);
    sb_token_t      tok;
    block_centers_t blocks;
    part_result_t   given [NumPartsRect];
    int             beats;
    int             id;
    int             src_slot;
    int             region_slot;

    id = item_count;
    item_count++;
    if (item_count > MaxItems) $fatal(1, "FAIL testbench item table full");
    new_sb(sx, sy, killed, tok, blocks);
    beats = (!job.search_en || killed) ? 0 : job.rect ? NumPartsRect : NumParts;

    // source slot
    src_slot = -1;
    while (src_slot < 0) begin
      for (int s = 0; s < 4; s++) begin
        if (src_slot < 0 && !source_busy[s]) src_slot = s;
      end
      if (src_slot < 0) @(negedge clk);
    end
    tok.src_slot = SourceSlotW'(src_slot);
    fill_source(src_slot, sx, sy);
    source_alloc[src_slot] = source_alloc[src_slot] + 1;

    // region slot, taken only for searched SBs
    if (beats != 0) begin
      region_slot = -1;
      while (region_slot < 0) begin
        for (int s = 0; s < 2; s++) begin
          if (region_slot < 0 && !region_busy[s]) region_slot = s;
        end
        if (region_slot < 0) @(negedge clk);
      end
      tok.region_slot = 1'(region_slot);
      fill_region(region_slot, sx, sy, tok.center_a, tok.center_b, blocks);
      region_alloc[region_slot] = region_alloc[region_slot] + 1;
    end

    integer_results(tok, blocks, beats, given);
    expected_results(tok, id, beats, given);
    item_tok[id] = tok;
    in_blocks    = blocks;
    send_token(tok, beats, id);
    for (int p = 0; p < beats; p++) send_beat(given[p]);
  endtask

  task automatic send_job_end();
    sb_token_t tok;
    int        id;
    id = item_count;
    item_count++;
    tok        = '0;
    tok.kind   = TokJobEnd;
    tok.status = ErrNone;
    tok.job    = job;
    send_token(tok, 0, id);
  endtask

  task automatic drain();
    while (exp_tok_q.size() != 0 || exp_beat_q.size() != 0) @(negedge clk);
    wait_cycles(20);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic throughput(bit quarter_stop, bit rect, output real per_sb);
    longint first;
    longint last;
    new_frames(FrameWLimit, FrameHLimit, 1'b0, 2);
    new_job(3, 1'b1, quarter_stop, 0, 1'b0, FrameWLimit, FrameHLimit, 64, 32, 900, 0, rect);
    ready_percent = 100;
    gap_percent   = 0;
    measuring     = 1'b1;
    sb_out_time.delete();
    for (int i = 0; i < 6; i++) send_sb(i % 3, i / 3, 1'b0);
    send_job_end();
    drain();
    measuring = 1'b0;
    first  = sb_out_time[1];
    last   = sb_out_time[sb_out_time.size()-1];
    per_sb = real'(last - first) / real'(sb_out_time.size() - 2);
  endtask

  task automatic random_job(int index);
    int                 w;
    int                 h;
    int                 sbs;
    bit                 search_en;
    int                 range_x;
    int                 range_y;
    int                 lambda;
    int                 mode;
    bit                 kill_job;
    logic [JobSeqW-1:0] seq;
    int                 session;

    w    = ($urandom_range(2) == 0) ? pick(16, 70) : pick(16, FrameWLimit);
    h    = ($urandom_range(2) == 0) ? pick(16, 70) : pick(16, FrameHLimit);
    mode = (index % 7 == 3) ? 1 : int'($urandom_range(1)) * 2;
    new_frames(w, h, 1'($urandom), mode);
    case ($urandom_range(3))
      0: begin
        range_x = pick(0, 2);
        range_y = pick(0, 2);
      end
      1: begin
        range_x = 64;
        range_y = 32;
      end
      default: begin
        range_x = pick(0, 64);
        range_y = pick(0, 32);
      end
    endcase
    case ($urandom_range(2))
      0:       lambda = 0;
      1:       lambda = pick(0, 2000);
      default: lambda = int'($urandom_range(65535));
    endcase
    search_en = ($urandom_range(9) != 0);
    session   = pick(0, NumSessions - 1);
    new_job(session, search_en, 1'($urandom), pick(0, 3), frame_bd10, w, h, range_x, range_y,
            lambda, int'($urandom_range(1)), 1'($urandom));
    seq           = job.job_seq;
    ready_percent = ($urandom_range(1) == 0) ? 100 : pick(20, 90);
    gap_percent   = ($urandom_range(1) == 0) ? 0 : pick(5, 40);
    kill_job      = ($urandom_range(4) == 0);
    if (kill_job) pulse_kill(session, seq, pick(0, 2), pick(0, 6000));

    sbs = pick(1, 3);
    for (int i = 0; i < sbs; i++) begin
      int sx;
      int sy;
      sx = ($urandom_range(1) == 0) ? int'(job.sb_cols) - 1 : pick(0, int'(job.sb_cols) - 1);
      sy = ($urandom_range(1) == 0) ? int'(job.sb_rows) - 1 : pick(0, int'(job.sb_rows) - 1);
      send_sb(sx, sy, ($urandom_range(7) == 0));
    end
    send_job_end();
  endtask

  // a kill broadcast that reaches one SB in its search and the next one loaded
  task automatic kill_in_search(bit rect);
    new_frames(FrameWLimit, FrameHLimit, 1'b1, 0);
    new_job(9, 1'b1, 1'b0, 1, 1'b1, FrameWLimit, FrameHLimit, 16, 8, 300, 0, rect);
    ready_percent = 100;
    gap_percent   = 0;
    pulse_kill(9, job.job_seq, 0, 1500);
    for (int i = 0; i < 3; i++) send_sb(i, 0, 1'b0);
    send_job_end();
    drain();
  endtask

  // Every partition but the 64x64 starts in the square of its quadrant's
  // center. The centers differ per quadrant and point past the frame edges
  // or overlap the square of A.
  task automatic quadrant_regions(bit rect);
    int_mv_t    a [4];
    quad_list_t b [4];
    int         sb_x [4];
    int         sb_y [4];
    new_frames(200, 150, 1'b1, 0);
    new_job(5, 1'b1, 1'b0, 1, 1'b1, 200, 150, 64, 32, 200, 1, rect);
    ready_percent  = 100;
    gap_percent    = 0;
    quad_percent   = 100;
    corner_percent = 60;
    fixed_centers  = 1'b1;
    sb_x = '{0, 2, 3, 0};
    sb_y = '{0, 1, 1, 2};
    a[0] = '{x: 0, y: 0};
    b[0] = '{'{x: 64, y: 32}, '{x: -64, y: 32}, '{x: 64, y: -32}, '{x: -64, y: -32}};
    a[1] = '{x: 10, y: -6};
    b[1] = '{'{x: 18, y: 2}, '{x: 2, y: -14}, '{x: 10, y: -1}, '{x: 15, y: -6}};
    a[2] = '{x: -20, y: 10};
    b[2] = '{'{x: 7, y: 25}, '{x: -9, y: 3}, '{x: -30, y: -5}, '{x: 13, y: -17}};
    a[3] = '{x: 3, y: -2};
    b[3] = '{'{x: -40, y: 20}, '{x: 40, y: 28}, '{x: 21, y: -30}, '{x: -50, y: -19}};
    for (int i = 0; i < 4; i++) begin
      fixed_a = a[i];
      fixed_b = b[i];
      send_sb(sb_x[i], sb_y[i], 1'b0);
    end
    send_job_end();
    drain();
    fixed_centers  = 1'b0;
    quad_percent   = 50;
    corner_percent = 20;
  endtask

  // Every 16x16 and 8x8 partition starts within one pel of a block center, at
  // a corner of its square more often than not. A and the Bq lie apart from
  // most block centers, which sit at the range corners, overlap each other or
  // coincide, and SBs at the frame edges clamp the block regions.
  task automatic block_regions(bit bd10, int family, int first_sb, bit rect);
    int sb_x [5];
    int sb_y [5];
    new_frames(200, 150, bd10, 0);
    new_job(6, 1'b1, 1'b0, family, bd10, 200, 150, 64, 32, 150, 1, rect);
    ready_percent  = 100;
    gap_percent    = 0;
    quad_percent   = 0;
    block_percent  = 100;
    corner_percent = 60;
    fixed_centers  = 1'b1;
    fixed_blocks   = 1'b1;
    fixed_a        = '{x: 0, y: 0};
    fixed_b        = '{'{x: -60, y: 28}, '{x: 60, y: 28}, '{x: -60, y: -28}, '{x: 60, y: -28}};
    for (int k = 0; k < NumBlocks; k++) begin
      int x;
      int y;
      x = ((k * 37) % 113) - 56;
      y = ((k * 23) % 57) - 28;
      case (k)
        0:  begin x = 64;  y = 32;  end
        5:  begin x = -64; y = -32; end
        10: begin x = 64;  y = -32; end
        15: begin x = -64; y = 32;  end
        default: ;
      endcase
      fixed_k.first[k] = '{x: IntMvW'(x), y: IntMvW'(y)};
      case (k % 4)
        0: fixed_k.second[k] = fixed_k.first[k];
        1: fixed_k.second[k] = '{x: IntMvW'(clamp_range(x + 2, 64)),
                                 y: IntMvW'(clamp_range(y - 1, 32))};
        default: fixed_k.second[k] = '{x: IntMvW'(clamp_range(-y - 9, 64)),
                                       y: IntMvW'(clamp_range(x / 2 + 3, 32))};
      endcase
    end
    sb_x = '{0, 3, 1, 3, 0};
    sb_y = '{0, 2, 1, 0, 2};
    for (int i = first_sb; i < 5; i++) send_sb(sb_x[i], sb_y[i], 1'b0);
    send_job_end();
    drain();
    fixed_centers  = 1'b0;
    fixed_blocks   = 1'b0;
    quad_percent   = 50;
    block_percent  = 30;
    corner_percent = 20;
  endtask

  // RECT SBs at the corners of a 200x150 frame, where the last SB column
  // holds 8 columns and the last row 22 rows, for each range class and
  // family, with and without quarter stop, 10-bit then 8-bit, with output
  // backpressure and input gaps
  task automatic rect_ranges();
    int ranges_x [4];
    int ranges_y [4];
    ranges_x = '{0, 1, 2, 64};
    ranges_y = '{0, 1, 2, 32};
    for (int r = 0; r < 8; r++) begin
      if (r % 4 == 0) new_frames(200, 150, 1'(r == 0), 2);
      new_job(7, 1'b1, 1'((r / 2) % 2), (r + r / 4) % 4, frame_bd10, 200, 150, ranges_x[r%4],
              ranges_y[r%4], (r % 2 == 0) ? 0 : 700, r % 2, 1'b1);
      ready_percent = 60;
      gap_percent   = 20;
      for (int n = 0; n < 2; n++) begin
        send_sb((n == 0) ? 3 : 2 - (r % 3), (n == 0) ? 2 : r % 3, 1'b0);
      end
      send_job_end();
    end
    drain();
    ready_percent = 100;
    gap_percent   = 0;
  endtask

  // kill broadcasts at three delays into a RECT job of two SBs, with output
  // backpressure
  task automatic rect_kills();
    int delays [3];
    delays = '{150, 1800, 3400};
    new_frames(FrameWLimit, FrameHLimit, 1'b0, 0);
    for (int i = 0; i < 3; i++) begin
      new_job(11, 1'b1, 1'(i == 1), 2, 1'b0, FrameWLimit, FrameHLimit, 64, 32, 500, 0, 1'b1);
      ready_percent = 30;
      gap_percent   = 0;
      pulse_kill(11, job.job_seq, 0, delays[i]);
      for (int n = 0; n < 2; n++) send_sb(n, 1, 1'b0);
      send_job_end();
      drain();
    end
    ready_percent = 100;
  endtask

  real per_sb [4];

  initial begin
    rst_n         = 1'b0;
    kill_valid    = 1'b0;
    kill          = '0;
    in_tok_valid  = 1'b0;
    in_tok        = '0;
    in_part_valid = 1'b0;
    in_part       = '0;
    in_item_id    = 0;
    in_item_beats = 0;
    ready_percent = 100;
    gap_percent   = 0;
    measuring     = 1'b0;
    item_count    = 0;
    fixed_centers  = 1'b0;
    fixed_a        = '0;
    fixed_b        = '0;
    fixed_blocks   = 1'b0;
    fixed_k        = '0;
    block_percent  = 30;
    block_parts    = '{default: 0};
    block_corners  = '{default: 0};
    in_blocks      = '0;
    quad_percent   = 50;
    corner_percent = 20;
    quad_parts     = '{default: 0};
    quad_corners   = '{default: 0};
    rect_edges         = 0;
    rect_outside       = 0;
    rect_wins          = '{default: 0};
    rect_codes         = '{default: 0};
    rect_child_taken   = 0;
    rect_child_refused = 0;
    for (int s = 0; s < 2; s++) region_alloc[s] = 0;
    for (int s = 0; s < 4; s++) source_alloc[s] = 0;
    for (int s = 0; s < NumSessions; s++) session_seq[s] = JobSeqW'($urandom);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Each task that sends SBs is called from one place, because Verilator
    // inlines a task with delays at every call and the C++ of the testbench
    // grows with each copy.

    // full search, quarter stop, then both with RECT
    for (int run = 0; run < 4; run++) throughput(1'(run % 2), 1'(run / 2), per_sb[run]);
    $display("throughput: %0.1f cycles per SB at full search (target %0d + 5%%, release %0.1f)",
             per_sb[0], FullTarget, FullRelease);
    $display("throughput: %0.1f cycles per SB with quarter stop (target %0d + 5%%, release %0.1f)",
             per_sb[1], QuarterTarget, QuarterRelease);
    $display("throughput: %0.1f cycles per SB at full search with RECT (below %0.1f)", per_sb[2],
             IntrefPerSb);
    $display("throughput: %0.1f cycles per SB with quarter stop and RECT (below %0.1f)",
             per_sb[3], IntrefPerSb);

    // directed cases with RECT clear, then set
    for (int rect = 0; rect < 2; rect++) begin
      kill_in_search(1'(rect));
      quadrant_regions(1'(rect));
    end
    for (int run = 0; run < 3; run++) begin
      block_regions(1'(run == 0), (run == 0) ? 1 : (run == 1) ? 3 : 2,
                    (run == 0) ? 0 : (run == 1) ? 2 : 1, 1'(run == 2));
    end
    rect_ranges();
    rect_kills();
    for (int j = 0; j < 40; j++) random_job(j);
    drain();
    wait_cycles(7000);

    if (exp_tok_q.size() != 0 || exp_beat_q.size() != 0) $fatal(1, "FAIL outputs missing");
    for (int s = 0; s < 2; s++) begin
      if (region_busy[s]) $fatal(1, "FAIL region slot %0d never released", s);
    end
    for (int s = 0; s < 4; s++) begin
      if (source_busy[s]) $fatal(1, "FAIL source slot %0d never released", s);
    end
    if (per_sb[0] > 1.05 * FullTarget) $fatal(1, "FAIL full search exceeds the cycle target");
    if (per_sb[1] > 1.05 * QuarterTarget) begin
      $fatal(1, "FAIL quarter stop exceeds the cycle target");
    end
    if (per_sb[0] != FullRelease || per_sb[1] != QuarterRelease) begin
      $fatal(1, "FAIL RECT-clear cycles differ from release 1.0");
    end
    if (per_sb[2] >= IntrefPerSb || per_sb[3] >= IntrefPerSb) begin
      $fatal(1, "FAIL RECT cycles not below integer refinement");
    end
    $display("%0d tokens, %0d killed, %0d searches aborted, %0d partition beats checked in %0d cycles",
             tokens_out, killed_out, aborts, beats_out, cycle);
    if (aborts == 0) $fatal(1, "FAIL no kill broadcast reached a running search");
    if (rect_aborts == 0) $fatal(1, "FAIL no kill broadcast reached a running RECT search");
    $display("rectangles: %0d partly and %0d wholly outside the frame, %0d aborted searches",
             rect_edges, rect_outside, rect_aborts);
    $display("rectangle winners: %0d integer results, %0d parent neighbours, %0d child vectors",
             rect_wins[1], rect_wins[2], rect_wins[3]);
    $display("child vectors: %0d taken, %0d refused by their code", rect_child_taken,
             rect_child_refused);
    if (rect_edges == 0 || rect_outside == 0) $fatal(1, "FAIL no rectangle at the frame edge");
    for (int i = 1; i < 4; i++) begin
      if (rect_wins[i] == 0) $fatal(1, "FAIL rectangle candidate item %0d never won", i);
    end
    if (rect_child_refused == 0) $fatal(1, "FAIL no child vector refused by its code");
    $display("rectangle codes: %0d A, %0d B, %0d K0, %0d K1", rect_codes[0], rect_codes[1],
             rect_codes[2], rect_codes[3]);
    foreach (rect_codes[c]) begin
      if (rect_codes[c] == 0) $fatal(1, "FAIL no rectangle reported with region code %0d", c);
    end
    for (int q = 0; q < NumQuads; q++) begin
      $display("quadrant %0d: %0d partitions from region B%0d, %0d of them at a square corner",
               q, quad_parts[q], q, quad_corners[q]);
      if (quad_parts[q] == 0 || quad_corners[q] == 0) begin
        $fatal(1, "FAIL quadrant %0d region never read at a square corner", q);
      end
    end
    for (int n = 0; n < BlockCenters; n++) begin
      $display("block center K%0d: %0d partitions from its regions, %0d of them at a square corner",
               n, block_parts[n], block_corners[n]);
      if (block_parts[n] == 0 || block_corners[n] == 0) begin
        $fatal(1, "FAIL block regions of K%0d never read at a square corner", n);
      end
    end
    $display("block region windows: columns %0d at origin 0, %0d clamped at 10; rows %0d at origin 0, %0d clamped at 10",
             block_edges[0], block_edges[1], block_edges[2], block_edges[3]);
    foreach (block_edges[e]) begin
      if (block_edges[e] == 0) $fatal(1, "FAIL block region window edge %0d never reached", e);
    end
    $display("PASS");
    $finish;
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
