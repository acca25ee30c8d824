// ============================================================================
// tb_mme_cover_ties.sv : ties in the coarse, integer and fractional search
// ============================================================================

// For every searched SB that reaches the result writer, the coarse ranking,
// the block centers, the choice of center A and of the quadrant centers, each
// partition's integer choice, its fractional steps and each rectangle's
// fractional choice are computed again from the planes in the testbench
// memory, and every tie that the order of the specification has to break is
// sampled with the key that breaks it.
/* verilator lint_off BLKSEQ */
module tb_mme_cover_ties
  import mme_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input logic      tok_valid_i,
  input logic      tok_ready_i,
  input sb_token_t tok_i
);

  // reference margins: range, one pel of fraction, then the filter reach
  localparam int WinLeft    = 72;
  localparam int WinTop     = 40;
  localparam int WinWidth   = 208;
  localparam int WinHeight  = 144;
  localparam int AvgLeft    = 16;
  localparam int AvgTop     = 8;
  localparam int BlockReach = 1;
  localparam int MaxSet     = 5 * 81 + 2 * int'(NumBlocks) * 9;

  typedef enum int {
    StageCoarseFirst,
    StageCoarseSecond,
    StageCoarseQuadrant,
    StageCandidate,
    StageQuadrantCenter,
    StagePartition,
    StageFraction,
    StageBlockFirst,
    StageBlockSecond,
    StageBlockOutside,
    StageBlockPartition,
    StageBlockWithA,
    StageBlockWithB,
    StageBlockBoth,
    StageRectInteger,
    StageRectFraction,
    StageRectItem
  } stage_e;

  typedef enum int {
    DecideCost,
    DecideY,
    DecideX
  } decide_e;

  // candidate item of a rectangle's fractional choice, the step for a neighbour
  localparam int ItemOwn     = 0;
  localparam int ItemEighth  = 1;
  localparam int ItemQuarter = 2;
  localparam int ItemHalf    = 4;
  localparam int ItemChild   = 8;
  localparam int ItemShared  = 9;

  covergroup cg_tie with function sample(stage_e stage, decide_e decide, int size, int step);
    cp_coarse_first    : coverpoint decide iff (stage == StageCoarseFirst) {
      bins by_dy = {DecideY};
      bins by_dx = {DecideX};
    }
    cp_coarse_second   : coverpoint decide iff (stage == StageCoarseSecond) {
      bins by_dy = {DecideY};
      bins by_dx = {DecideX};
    }
    cp_coarse_quadrant : coverpoint decide iff (stage == StageCoarseQuadrant) {
      bins by_dy = {DecideY};
      bins by_dx = {DecideX};
    }
    cp_candidate       : coverpoint decide iff (stage == StageCandidate) {
      bins by_cost = {DecideCost};
      bins by_vy   = {DecideY};
      bins by_vx   = {DecideX};
    }
    cp_quadrant_center : coverpoint decide iff (stage == StageQuadrantCenter) {
      bins by_cost = {DecideCost};
      bins by_vy   = {DecideY};
      bins by_vx   = {DecideX};
    }
    cp_partition       : coverpoint decide iff (stage == StagePartition) {
      bins by_cost = {DecideCost};
      bins by_vy   = {DecideY};
      bins by_vx   = {DecideX};
    }
    cp_size            : coverpoint size iff (stage == StagePartition) {
      bins b64 = {0};
      bins b32 = {1};
      bins b16 = {2};
      bins b8  = {3};
    }
    cp_fraction        : coverpoint decide iff (stage == StageFraction) {
      bins by_cost = {DecideCost};
      bins by_vy   = {DecideY};
      bins by_vx   = {DecideX};
    }
    cp_fraction_step   : coverpoint step iff (stage == StageFraction) {
      bins half    = {4};
      bins quarter = {2};
      bins eighth  = {1};
    }
    cp_block_first     : coverpoint decide iff (stage == StageBlockFirst) {
      bins by_dy = {DecideY};
      bins by_dx = {DecideX};
    }
    cp_block_second    : coverpoint decide iff (stage == StageBlockSecond) {
      bins by_dy = {DecideY};
      bins by_dx = {DecideX};
    }
    cp_block_partition : coverpoint decide iff (stage == StageBlockPartition) {
      bins by_cost = {DecideCost};
      bins by_vy   = {DecideY};
      bins by_vx   = {DecideX};
    }
    cp_block_outside   : coverpoint stage {
      bins raster = {StageBlockOutside};
    }
    cp_block_same      : coverpoint stage {
      bins with_a    = {StageBlockWithA};
      bins with_b    = {StageBlockWithB};
      bins k0_and_k1 = {StageBlockBoth};
    }
  endgroup

  // A rectangle's winner is sampled by the item that offers its vector. A
  // child's vector that another item offers too has the same J from both, so
  // the record cannot tell which one the design took, and it is sampled as
  // shared.
  covergroup cg_rect with function sample(stage_e stage, decide_e decide, int group, int item);
    cp_item     : coverpoint 16 * group + item iff (stage == StageRectItem) {
      bins b64x32_own     = {16 * 0 + ItemOwn};
      bins b64x32_half    = {16 * 0 + ItemHalf};
      bins b64x32_quarter = {16 * 0 + ItemQuarter};
      bins b64x32_eighth  = {16 * 0 + ItemEighth};
      bins b64x32_child   = {16 * 0 + ItemChild};
      bins b32x64_own     = {16 * 1 + ItemOwn};
      bins b32x64_half    = {16 * 1 + ItemHalf};
      bins b32x64_quarter = {16 * 1 + ItemQuarter};
      bins b32x64_eighth  = {16 * 1 + ItemEighth};
      bins b32x64_child   = {16 * 1 + ItemChild};
      bins b32x16_own     = {16 * 2 + ItemOwn};
      bins b32x16_half    = {16 * 2 + ItemHalf};
      bins b32x16_quarter = {16 * 2 + ItemQuarter};
      bins b32x16_eighth  = {16 * 2 + ItemEighth};
      bins b32x16_child   = {16 * 2 + ItemChild};
      bins b16x32_own     = {16 * 3 + ItemOwn};
      bins b16x32_half    = {16 * 3 + ItemHalf};
      bins b16x32_quarter = {16 * 3 + ItemQuarter};
      bins b16x32_eighth  = {16 * 3 + ItemEighth};
      bins b16x32_child   = {16 * 3 + ItemChild};
      bins b16x8_own      = {16 * 4 + ItemOwn};
      bins b16x8_half     = {16 * 4 + ItemHalf};
      bins b16x8_quarter  = {16 * 4 + ItemQuarter};
      bins b16x8_eighth   = {16 * 4 + ItemEighth};
      bins b8x16_own      = {16 * 5 + ItemOwn};
      bins b8x16_half     = {16 * 5 + ItemHalf};
      bins b8x16_quarter  = {16 * 5 + ItemQuarter};
      bins b8x16_eighth   = {16 * 5 + ItemEighth};
    }
    cp_shared   : coverpoint item iff (stage == StageRectItem) {
      bins child_and_other = {ItemShared};
    }
    cp_integer  : coverpoint decide iff (stage == StageRectInteger) {
      bins by_cost = {DecideCost};
      bins by_vy   = {DecideY};
      bins by_vx   = {DecideX};
    }
    cp_fraction : coverpoint decide iff (stage == StageRectFraction) {
      bins by_cost = {DecideCost};
      bins by_vy   = {DecideY};
      bins by_vx   = {DecideX};
    }
  endgroup

  cg_tie  tie_cover  = new();
  cg_rect rect_cover = new();

  // Ties are held with the number of their SB and sampled at the end of the
  // run, only for SBs whose recomputed record equals the one in memory.
  typedef struct {
    int      sb;
    stage_e  stage;
    decide_e decide;
    int      size;
    int      step;
  } tie_t;

  tie_t held_ties [$];
  int   current_sb;

  function automatic void note_tie(stage_e stage, decide_e decide, int size, int step);
    held_ties.push_back('{current_sb, stage, decide, size, step});
  endfunction

  // The monitor's planes and tables are large, and toggle coverage of them
  // would compare every element in every cycle, so the rest of the module is
  // left out of code coverage.
  /* verilator coverage_off */

  // ==========================================================================
  // Planes
  // ==========================================================================

  int source   [64][64];
  bit in_frame [64][64];
  int window   [WinHeight][WinWidth];
  int average  [16][16];
  bit avg_in   [16][16];
  int ref_avg  [2*AvgTop+16][2*AvgLeft+16];

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic int sample_at(longint base, int stride, int x, int y, bit bd10);
    longint       addr;
    logic [255:0] word;
    int           offset;
    addr   = base + longint'(y) * longint'(stride) + longint'(x) * (bd10 ? 2 : 1);
    word   = $root.tb_mme_top.memory.peek(addr & ~longint'(31));
    offset = int'(addr & 31);
    if (bd10) return int'({word[8*offset+8+:2], word[8*offset+:8]});
    return int'(word[8*offset+:8]);
  endfunction

  task automatic load_planes(job_params_t job, int sb_x, int sb_y);
    int width;
    int height;
    int avg_width;
    int avg_height;
    width      = int'(job.width);
    height     = int'(job.height);
    avg_width  = (width + 3) / 4;
    avg_height = (height + 3) / 4;
    for (int r = 0; r < 64; r++) begin
      for (int c = 0; c < 64; c++) begin
        source[r][c] = sample_at(longint'(job.src_addr), int'(job.src_stride),
                                 clamp(64 * sb_x + c, 0, width - 1),
                                 clamp(64 * sb_y + r, 0, height - 1), job.bd10);
        in_frame[r][c] = 64 * sb_x + c < width && 64 * sb_y + r < height;
      end
    end
    for (int r = 0; r < WinHeight; r++) begin
      for (int c = 0; c < WinWidth; c++) begin
        window[r][c] = sample_at(longint'(job.ref_addr), int'(job.ref_stride),
                                 clamp(64 * sb_x - WinLeft + c, 0, width - 1),
                                 clamp(64 * sb_y - WinTop + r, 0, height - 1), job.bd10);
      end
    end
    for (int j = 0; j < 16; j++) begin
      for (int i = 0; i < 16; i++) begin
        int sum;
        sum = 8;
        for (int v = 0; v < 4; v++) begin
          for (int u = 0; u < 4; u++) sum += source[4*j+v][4*i+u];
        end
        average[j][i] = sum >> 4;
        avg_in[j][i]  = 16 * sb_x + i < avg_width && 16 * sb_y + j < avg_height;
      end
    end
    for (int r = 0; r < 2 * AvgTop + 16; r++) begin
      for (int c = 0; c < 2 * AvgLeft + 16; c++) begin
        ref_avg[r][c] = sample_at(longint'(job.ref_avg_addr), int'(job.avg_stride),
                                  clamp(16 * sb_x - AvgLeft + c, 0, avg_width - 1),
                                  clamp(16 * sb_y - AvgTop + r, 0, avg_height - 1), job.bd10);
      end
    end
  endtask

  // ==========================================================================
  // Cost and order, vectors in eighth pel
  // ==========================================================================

  function automatic int cost_index(int component);
    int magnitude;
    int high;
    int log2;
    if (component == 0) return 0;
    magnitude = component < 0 ? -component : component;
    if (magnitude - 1 < 16) return 1;
    high = (magnitude - 1) >> 3;
    log2 = 0;
    while ((high >> (log2 + 1)) != 0) log2++;
    return 1 + log2;
  endfunction

  function automatic int cost_of(job_params_t job, int vx, int vy);
    return int'(job.cost[cost_index(vx)]) + int'(job.cost[cost_index(vy)]);
  endfunction

  function automatic longint j_of(job_params_t job, longint sad, int vx, int vy);
    return sad + ((longint'(job.lambda) * longint'(cost_of(job, vx, vy))) >>> 8);
  endfunction

  // 1 when (ax, ay) precedes (bx, by) by J, C, vy, vx
  function automatic bit precedes(job_params_t job, longint ja, int ax, int ay, longint jb,
                                  int bx, int by);
    int ca;
    int cb;
    if (ja != jb) return ja < jb;
    ca = cost_of(job, ax, ay);
    cb = cost_of(job, bx, by);
    if (ca != cb) return ca < cb;
    if (ay != by) return ay < by;
    return ax < bx;
  endfunction

  function automatic decide_e decider(job_params_t job, int ax, int ay, int bx, int by);
    if (cost_of(job, ax, ay) != cost_of(job, bx, by)) return DecideCost;
    if (ay != by) return DecideY;
    return DecideX;
  endfunction

  // ==========================================================================
  // Coarse search
  // ==========================================================================

  int     coarse_x  [2];
  int     coarse_y  [2];
  int     quad_x    [4];
  int     quad_y    [4];
  longint csad      [2*AvgTop+1][2*AvgLeft+1];
  longint qsad      [4][2*AvgTop+1][2*AvgLeft+1];
  longint bsad      [NumBlocks][2*AvgTop+1][2*AvgLeft+1];
  bit     block_in  [NumBlocks];

  // K0 and K1 of every block, in full pel
  int     block_x   [2][NumBlocks];
  int     block_y   [2][NumBlocks];

  // ranking -1 is CSAD, 0 to 3 the QSAD of that quadrant, 4 + k the BSAD of block k
  function automatic longint coarse_sum(int ranking, int dx, int dy);
    if (ranking < 0) return csad[dy+AvgTop][dx+AvgLeft];
    if (ranking < 4) return qsad[ranking][dy+AvgTop][dx+AvgLeft];
    return bsad[ranking-4][dy+AvgTop][dx+AvgLeft];
  endfunction

  // first offset in the order of the sum, dy and dx, skipping two offsets
  task automatic coarse_pick(int ranking, int reach_x, int reach_y, int skip_x, int skip_y,
                             int other_x, int other_y, output longint best, output int best_x,
                             output int best_y);
    best   = -1;
    best_x = 0;
    best_y = 0;
    for (int dy = -reach_y; dy <= reach_y; dy++) begin
      for (int dx = -reach_x; dx <= reach_x; dx++) begin
        longint sum;
        if (dx == skip_x && dy == skip_y || dx == other_x && dy == other_y) continue;
        sum = coarse_sum(ranking, dx, dy);
        if (best < 0 || sum < best) begin
          best   = sum;
          best_x = dx;
          best_y = dy;
        end
      end
    end
  endtask

  task automatic coarse(job_params_t job);
    int     reach_x;
    int     reach_y;
    longint first;
    longint second;
    longint third;
    int     first_x;
    int     first_y;
    int     second_x;
    int     second_y;
    int     third_x;
    int     third_y;
    reach_x = int'(job.range_x) >> 2;
    reach_y = int'(job.range_y) >> 2;
    for (int k = 0; k < int'(NumBlocks); k++) begin
      block_in[k] = avg_in[4*(k/4)][4*(k%4)];
    end
    for (int dy = -reach_y; dy <= reach_y; dy++) begin
      for (int dx = -reach_x; dx <= reach_x; dx++) begin
        for (int q = 0; q < 4; q++) qsad[q][dy+AvgTop][dx+AvgLeft] = 0;
        for (int k = 0; k < int'(NumBlocks); k++) bsad[k][dy+AvgTop][dx+AvgLeft] = 0;
        for (int j = 0; j < 16; j++) begin
          for (int i = 0; i < 16; i++) begin
            int diff;
            int magnitude;
            if (!avg_in[j][i]) continue;
            diff      = average[j][i] - ref_avg[j+dy+AvgTop][i+dx+AvgLeft];
            magnitude = diff < 0 ? -diff : diff;
            qsad[2*(j/8)+i/8][dy+AvgTop][dx+AvgLeft] += longint'(magnitude);
            bsad[4*(j/4)+i/4][dy+AvgTop][dx+AvgLeft] += longint'(magnitude);
          end
        end
        csad[dy+AvgTop][dx+AvgLeft] = qsad[0][dy+AvgTop][dx+AvgLeft] +
            qsad[1][dy+AvgTop][dx+AvgLeft] + qsad[2][dy+AvgTop][dx+AvgLeft] +
            qsad[3][dy+AvgTop][dx+AvgLeft];
      end
    end

    // SB ranks one to three, ties sampled for the first two places
    coarse_pick(-1, reach_x, reach_y, 99, 99, 99, 99, first, first_x, first_y);
    coarse_pick(-1, reach_x, reach_y, first_x, first_y, 99, 99, second, second_x, second_y);
    coarse_pick(-1, reach_x, reach_y, first_x, first_y, second_x, second_y, third, third_x,
                third_y);
    if (second >= 0 && second == first) begin
      note_tie(StageCoarseFirst, second_y != first_y ? DecideY : DecideX, 0, 0);
    end
    if (third >= 0 && third == second) begin
      note_tie(StageCoarseSecond, third_y != second_y ? DecideY : DecideX, 0, 0);
    end
    coarse_x[0] = 4 * first_x;
    coarse_y[0] = 4 * first_y;
    coarse_x[1] = second < 0 ? coarse_x[0] : 4 * second_x;
    coarse_y[1] = second < 0 ? coarse_y[0] : 4 * second_y;

    // quadrant minima
    for (int q = 0; q < 4; q++) begin
      coarse_pick(q, reach_x, reach_y, 99, 99, 99, 99, first, first_x, first_y);
      coarse_pick(q, reach_x, reach_y, first_x, first_y, 99, 99, second, second_x, second_y);
      if (second >= 0 && second == first) begin
        note_tie(StageCoarseQuadrant, second_y != first_y ? DecideY : DecideX, 0, 0);
      end
      quad_x[q] = 4 * first_x;
      quad_y[q] = 4 * first_y;
    end

    // Block ranks one to three. A block outside the averaged frame has every
    // sum 0, so its whole ranking is raster order and is sampled on its own.
    for (int k = 0; k < int'(NumBlocks); k++) begin
      coarse_pick(4 + k, reach_x, reach_y, 99, 99, 99, 99, first, first_x, first_y);
      coarse_pick(4 + k, reach_x, reach_y, first_x, first_y, 99, 99, second, second_x,
                  second_y);
      coarse_pick(4 + k, reach_x, reach_y, first_x, first_y, second_x, second_y, third,
                  third_x, third_y);
      if (!block_in[k]) begin
        note_tie(StageBlockOutside, DecideX, 2, 0);
      end else begin
        if (second >= 0 && second == first) begin
          note_tie(StageBlockFirst, second_y != first_y ? DecideY : DecideX, 2, 0);
        end
        if (third >= 0 && third == second) begin
          note_tie(StageBlockSecond, third_y != second_y ? DecideY : DecideX, 2, 0);
        end
      end
      block_x[0][k] = 4 * first_x;
      block_y[0][k] = 4 * first_y;
      block_x[1][k] = second < 0 ? block_x[0][k] : 4 * second_x;
      block_y[1][k] = second < 0 ? block_y[0][k] : 4 * second_y;
    end
  endtask

  // ==========================================================================
  // Integer refinement
  // ==========================================================================

  int     set_x    [MaxSet];
  int     set_y    [MaxSet];
  bit     set_in_a [MaxSet];
  bit     set_in_b [MaxSet][4];
  bit     set_in_k [MaxSet][2][NumBlocks];
  longint set_sad  [MaxSet][NumPartsRect];
  int     sum8     [8][8];

  // center A, then B of quadrants 0 to 3, in full pel
  int     center_x [5];
  int     center_y [5];

  // integer result of every partition, then its fractional result, in eighth pel
  int     best_x   [NumPartsRect];
  int     best_y   [NumPartsRect];
  longint best_sad [NumPartsRect];
  bit     valid    [NumPartsRect];

  // integer result of every partition, and the squares of a square's result
  int         integer_x    [NumPartsRect];
  int         integer_y    [NumPartsRect];
  longint     integer_sad  [NumPartsRect];
  logic [3:0] integer_code [NumParts];

  // partitions of the SB being computed, 169 for a RECT job
  int     part_count;

  // SADs of every partition of vector (ix, iy), 8x8 blocks summed upward
  task automatic partition_sads(int index, int ix, int iy);
    for (int by = 0; by < 8; by++) begin
      for (int bx = 0; bx < 8; bx++) begin
        int sum;
        sum = 0;
        for (int r = 8 * by; r < 8 * by + 8; r++) begin
          for (int c = 8 * bx; c < 8 * bx + 8; c++) begin
            int diff;
            if (!in_frame[r][c]) continue;
            diff = source[r][c] - window[r+iy+WinTop][c+ix+WinLeft];
            sum += diff < 0 ? -diff : diff;
          end
        end
        sum8[by][bx] = sum;
      end
    end
    for (int p = 0; p < int'(NumParts); p++) set_sad[index][p] = 0;
    for (int by = 0; by < 8; by++) begin
      for (int bx = 0; bx < 8; bx++) begin
        set_sad[index][0]                         += longint'(sum8[by][bx]);
        set_sad[index][1 + 2 * (by / 4) + bx / 4] += longint'(sum8[by][bx]);
        set_sad[index][5 + 4 * (by / 2) + bx / 2] += longint'(sum8[by][bx]);
        set_sad[index][21 + 8 * by + bx]          += longint'(sum8[by][bx]);
      end
    end
    for (int p = int'(NumParts); p < int'(NumPartsRect); p++) begin
      set_sad[index][p] = set_sad[index][children[p][0]] + set_sad[index][children[p][1]];
    end
  endtask

  function automatic int part_size(int p);
    return p == 0 ? 0 : p < 5 ? 1 : p < 21 ? 2 : 3;
  endfunction

  function automatic int part_first(int p);
    int size;
    size = part_size(p);
    return size == 0 ? 0 : size == 1 ? 1 : size == 2 ? 5 : 21;
  endfunction

  // ==========================================================================
  // Rectangles
  // ==========================================================================

  // groups 64x32, 32x64, 32x16, 16x32, 16x8 and 8x16
  localparam int RectFirst  [6] = '{85, 87, 89, 97, 105, 137};
  localparam int RectWidth  [6] = '{64, 32, 32, 16, 16, 8};
  localparam int RectHeight [6] = '{32, 64, 16, 32, 8, 16};

  function automatic int rect_group(int p);
    int group;
    group = 0;
    for (int g = 1; g < 6; g++) begin
      if (p >= RectFirst[g]) group = g;
    end
    return group;
  endfunction

  function automatic int part_width(int p);
    return p < int'(NumParts) ? 64 >> part_size(p) : RectWidth[rect_group(p)];
  endfunction

  function automatic int part_height(int p);
    return p < int'(NumParts) ? 64 >> part_size(p) : RectHeight[rect_group(p)];
  endfunction

  // top-left sample of partition p within the SB
  function automatic int part_left(int p);
    int group;
    if (p < int'(NumParts)) begin
      return (64 >> part_size(p)) * ((p - part_first(p)) % (1 << part_size(p)));
    end
    group = rect_group(p);
    return RectWidth[group] * ((p - RectFirst[group]) % (64 / RectWidth[group]));
  endfunction

  function automatic int part_top(int p);
    int group;
    if (p < int'(NumParts)) begin
      return (64 >> part_size(p)) * ((p - part_first(p)) / (1 << part_size(p)));
    end
    group = rect_group(p);
    return RectHeight[group] * ((p - RectFirst[group]) / (64 / RectWidth[group]));
  endfunction

  // square of side span whose top-left sample is (x, y)
  function automatic int square_at(int span, int x, int y);
    if (span == 64) return 0;
    if (span == 32) return 1 + 2 * (y / 32) + x / 32;
    if (span == 16) return 5 + 4 * (y / 16) + x / 16;
    return 21 + 8 * (y / 8) + x / 8;
  endfunction

  // the square that rectangle p halves
  function automatic int rect_parent(int p);
    int span;
    span = part_width(p) > part_height(p) ? part_width(p) : part_height(p);
    return square_at(span, span * (part_left(p) / span), span * (part_top(p) / span));
  endfunction

  // child 0 or 1 of rectangle p, the squares that tile it
  function automatic int rect_child(int p, int child);
    int span;
    span = part_width(p) < part_height(p) ? part_width(p) : part_height(p);
    if (part_width(p) > part_height(p)) begin
      return square_at(span, part_left(p) + span * child, part_top(p));
    end
    return square_at(span, part_left(p), part_top(p) + span * child);
  endfunction

  // children of every rectangle, looked up for each vector of the set
  int children [NumPartsRect][2];

  initial begin
    for (int p = int'(NumParts); p < int'(NumPartsRect); p++) begin
      children[p][0] = rect_child(p, 0);
      children[p][1] = rect_child(p, 1);
    end
  end

  // quadrant of a partition, -1 for the 64x64 partition
  function automatic int part_quad(int p);
    if (p == 0) return -1;
    return 2 * (part_top(p) / 32) + part_left(p) / 32;
  endfunction

  // 16x16 block of a 16x16 or 8x8 partition, -1 for the larger ones
  function automatic int part_block(int p);
    if (part_size(p) < 2) return -1;
    return 4 * (part_top(p) / 16) + part_left(p) / 16;
  endfunction

  // squares of partition p that hold vector v: bit 0 A, 1 Bq, 2 K0, 3 K1
  function automatic logic [3:0] squares_of(int v, int p);
    int q;
    int k;
    q = part_quad(p);
    k = part_block(p);
    return {k >= 0 && set_in_k[v][1][k], k >= 0 && set_in_k[v][0][k], q >= 0 && set_in_b[v][q],
            set_in_a[v]};
  endfunction

  // index of vector (ix, iy) in the set, added when new
  function automatic int set_index(int ix, int iy, ref int count);
    for (int v = 0; v < count; v++) begin
      if (set_x[v] == ix && set_y[v] == iy) return v;
    end
    set_x[count]    = ix;
    set_y[count]    = iy;
    set_in_a[count] = 1'b0;
    for (int q = 0; q < 4; q++) set_in_b[count][q] = 1'b0;
    for (int k = 0; k < int'(NumBlocks); k++) begin
      set_in_k[count][0][k] = 1'b0;
      set_in_k[count][1][k] = 1'b0;
    end
    count++;
    return count - 1;
  endfunction

  // Sorts distinct candidates by J, C, vy, vx on partition p and samples the
  // ties between neighbours in the order. Candidates equal to (skip_x,
  // skip_y) are left out. Returns the first, or -1 when none is left.
  function automatic int rank(job_params_t job, int count, int cand_x[6], int cand_y[6],
                              longint cand_sad[6], bit skip, int skip_x, int skip_y,
                              stage_e stage);
    int     order [6];
    longint cand_j [6];
    int     kept;
    kept = 0;
    for (int k = 0; k < count; k++) begin
      bit seen;
      seen = skip && cand_x[k] == skip_x && cand_y[k] == skip_y;
      for (int m = 0; m < k; m++) begin
        if (cand_x[m] == cand_x[k] && cand_y[m] == cand_y[k]) seen = 1'b1;
      end
      if (seen) continue;
      cand_j[k] = j_of(job, cand_sad[k], 8 * cand_x[k], 8 * cand_y[k]);
      order[kept] = k;
      kept++;
    end
    for (int n = 1; n < kept; n++) begin
      for (int m = n; m > 0; m--) begin
        int a;
        int b;
        a = order[m-1];
        b = order[m];
        if (precedes(job, cand_j[b], 8 * cand_x[b], 8 * cand_y[b], cand_j[a], 8 * cand_x[a],
                     8 * cand_y[a])) begin
          order[m-1] = b;
          order[m]   = a;
        end
      end
    end
    for (int n = 1; n < kept; n++) begin
      int a;
      int b;
      a = order[n-1];
      b = order[n];
      if (cand_j[a] == cand_j[b]) begin
        note_tie(stage, decider(job, 8 * cand_x[a], 8 * cand_y[a], 8 * cand_x[b], 8 * cand_y[b]),
                 0, 0);
      end
    end
    return kept == 0 ? -1 : order[0];
  endfunction

  // Chooses center A and the quadrant centers, then every valid partition's
  // best vector of its evaluated set, and returns the 64x64 choice in full pel.
  task automatic integer_search(job_params_t job, int cand_x[5], int cand_y[5],
                                output int final_x, output int final_y);
    int     pool_x   [6];
    int     pool_y   [6];
    longint pool_sad [6];
    int     a_x;
    int     a_y;
    int     b_x      [4];
    int     b_y      [4];
    int     first;
    int     count;
    int     range_x;
    int     range_y;

    // center A by 64x64 J, then B of each quadrant by its 32x32 J
    for (int k = 0; k < 5; k++) begin
      partition_sads(k, cand_x[k], cand_y[k]);
      pool_x[k] = cand_x[k];
      pool_y[k] = cand_y[k];
      pool_sad[k] = set_sad[k][0];
    end
    first = rank(job, 5, pool_x, pool_y, pool_sad, 1'b0, 0, 0, StageCandidate);
    a_x = cand_x[first];
    a_y = cand_y[first];
    for (int q = 0; q < 4; q++) begin
      for (int k = 0; k < 5; k++) pool_sad[k] = set_sad[k][1+q];
      pool_x[5] = quad_x[q];
      pool_y[5] = quad_y[q];
      partition_sads(5, quad_x[q], quad_y[q]);
      pool_sad[5] = set_sad[5][1+q];
      first = rank(job, 6, pool_x, pool_y, pool_sad, 1'b1, a_x, a_y, StageQuadrantCenter);
      b_x[q] = first < 0 ? a_x : pool_x[first];
      b_y[q] = first < 0 ? a_y : pool_y[first];
    end

    center_x[0] = a_x;
    center_y[0] = a_y;
    for (int q = 0; q < 4; q++) begin
      center_x[1+q] = b_x[q];
      center_y[1+q] = b_y[q];
    end

    // squares of A and of every B, within the range
    range_x = int'(job.range_x);
    range_y = int'(job.range_y);
    count   = 0;
    for (int center = 0; center < 5; center++) begin
      int c_x;
      int c_y;
      c_x = center == 0 ? a_x : b_x[center-1];
      c_y = center == 0 ? a_y : b_y[center-1];
      for (int iy = c_y - 4; iy <= c_y + 4; iy++) begin
        for (int ix = c_x - 4; ix <= c_x + 4; ix++) begin
          int v;
          if (ix < -range_x || ix > range_x || iy < -range_y || iy > range_y) continue;
          v = set_index(ix, iy, count);
          if (center == 0) set_in_a[v] = 1'b1;
          else set_in_b[v][center-1] = 1'b1;
        end
      end
    end

    // block squares of K0 and K1 of every block, within the range
    for (int k = 0; k < int'(NumBlocks); k++) begin
      for (int place = 0; place < 2; place++) begin
        int c_x;
        int c_y;
        c_x = block_x[place][k];
        c_y = block_y[place][k];
        for (int iy = c_y - BlockReach; iy <= c_y + BlockReach; iy++) begin
          for (int ix = c_x - BlockReach; ix <= c_x + BlockReach; ix++) begin
            int v;
            if (ix < -range_x || ix > range_x || iy < -range_y || iy > range_y) continue;
            v = set_index(ix, iy, count);
            set_in_k[v][place][k] = 1'b1;
          end
        end
      end
    end
    for (int v = 0; v < count; v++) partition_sads(v, set_x[v], set_y[v]);

    // Every valid partition: best and runner-up of its evaluated set. A
    // rectangle has the set of its parent.
    for (int p = 0; p < part_count; p++) begin
      logic [3:0] best_in;
      logic [3:0] next_in;
      int     best;
      int     next;
      int     owner;
      longint best_j;
      longint next_j;
      owner       = p < int'(NumParts) ? p : rect_parent(p);
      valid[p]    = in_frame[part_top(p)][part_left(p)];
      best_x[p]   = 0;
      best_y[p]   = 0;
      best_sad[p] = 0;
      integer_x[p]   = 0;
      integer_y[p]   = 0;
      integer_sad[p] = 0;
      if (p < int'(NumParts)) integer_code[p] = 4'b0000;
      if (!valid[p]) continue;
      best   = -1;
      next   = -1;
      best_j = 0;
      next_j = 0;
      for (int v = 0; v < count; v++) begin
        longint jv;
        if (squares_of(v, owner) == 4'b0000) continue;
        jv = j_of(job, set_sad[v][p], 8 * set_x[v], 8 * set_y[v]);
        if (best < 0 || precedes(job, jv, 8 * set_x[v], 8 * set_y[v], best_j, 8 * set_x[best],
                                 8 * set_y[best])) begin
          next   = best;
          next_j = best_j;
          best   = v;
          best_j = jv;
        end else if (next < 0 || precedes(job, jv, 8 * set_x[v], 8 * set_y[v], next_j,
                                          8 * set_x[next], 8 * set_y[next])) begin
          next   = v;
          next_j = jv;
        end
      end
      best_in = squares_of(best, owner);
      next_in = next < 0 ? 4'b0000 : squares_of(next, owner);
      best_x[p]      = 8 * set_x[best];
      best_y[p]      = 8 * set_y[best];
      best_sad[p]    = set_sad[best][p];
      integer_x[p]   = best_x[p];
      integer_y[p]   = best_y[p];
      integer_sad[p] = best_sad[p];
      if (p >= int'(NumParts)) begin
        if (next >= 0 && next_j == best_j) begin
          note_tie(StageRectInteger, decider(job, 8 * set_x[best], 8 * set_y[best],
                                             8 * set_x[next], 8 * set_y[next]), rect_group(p),
                   0);
        end
        continue;
      end
      integer_code[p] = best_in;
      if (next >= 0 && next_j == best_j) begin
        note_tie(StagePartition, decider(job, 8 * set_x[best], 8 * set_y[best], 8 * set_x[next],
                                         8 * set_y[next]), part_size(p), 0);
        if (best_in[1:0] == 2'b00 || next_in[1:0] == 2'b00) begin
          note_tie(StageBlockPartition, decider(job, 8 * set_x[best], 8 * set_y[best],
                                                8 * set_x[next], 8 * set_y[next]), part_size(p),
                   0);
        end
      end

      // a chosen block vector that another square holds as well
      if (best_in[3:2] != 2'b00) begin
        if (best_in[0]) note_tie(StageBlockWithA, DecideCost, part_size(p), 0);
        else if (best_in[1]) note_tie(StageBlockWithB, DecideCost, part_size(p), 0);
        if (best_in[3:2] == 2'b11) note_tie(StageBlockBoth, DecideCost, part_size(p), 0);
      end
    end
    final_x = best_x[0] / 8;
    final_y = best_y[0] / 8;
  endtask

  // ==========================================================================
  // Fractional refinement
  // ==========================================================================

  // phases 1 to 4 of each family, section 6.9; 5 to 7 mirror 3 to 1
  localparam int Taps [4][4][8] = '{
    '{'{-1, 3, -10, 122, 18, -6, 2, 0}, '{-1, 4, -16, 112, 37, -11, 4, -1},
      '{-1, 5, -19, 97, 58, -16, 5, -1}, '{-1, 6, -19, 78, 78, -19, 6, -1}},
    '{'{-2, 5, -13, 125, 17, -6, 3, -1}, '{-4, 9, -20, 115, 37, -13, 6, -2},
      '{-4, 10, -24, 100, 59, -19, 9, -3}, '{-4, 11, -23, 80, 80, -23, 11, -4}},
    '{'{-2, -2, 29, 63, 41, 2, -3, 0}, '{-2, -3, 24, 62, 46, 5, -4, 0},
      '{-1, -4, 18, 59, 51, 9, -4, 0}, '{-1, -4, 14, 55, 55, 14, -4, -1}},
    '{'{0, 0, 0, 112, 16, 0, 0, 0}, '{0, 0, 0, 96, 32, 0, 0, 0},
      '{0, 0, 0, 80, 48, 0, 0, 0}, '{0, 0, 0, 64, 64, 0, 0, 0}}
  };

  function automatic int tap(int family, int phase, int k);
    if (phase == 0) return k == 3 ? 128 : 0;
    if (phase <= 4) return Taps[family][phase-1][k];
    return Taps[family][8-phase-1][7-k];
  endfunction

  // SAD of block-aligned samples at eighth-pel vector (vx, vy), also kept per
  // 8x8 block in block_sad
  int block_sad [8][8];

  function automatic longint region_sad(job_params_t job, int top, int left, int width,
                                        int height, int vx, int vy);
    int     ix;
    int     iy;
    int     fx;
    int     fy;
    int     limit;
    int     family;
    longint sad;
    int     hpass [15][8];
    ix     = vx >>> 3;
    iy     = vy >>> 3;
    fx     = vx & 7;
    fy     = vy & 7;
    limit  = job.bd10 ? 1023 : 255;
    family = int'(job.family);
    sad    = 0;
    for (int by = top; by < top + height; by += 8) begin
      for (int bx = left; bx < left + width; bx += 8) begin
        int block;
        block = 0;
        for (int r = 0; r < 15; r++) begin
          for (int c = 0; c < 8; c++) begin
            int acc;
            acc = 64;
            for (int k = 0; k < 8; k++) begin
              acc += tap(family, fx, k) *
                     window[by+iy+r-3+WinTop][bx+ix+c-3+k+WinLeft];
            end
            hpass[r][c] = clamp(acc >>> 7, 0, limit);
          end
        end
        for (int r = 0; r < 8; r++) begin
          for (int c = 0; c < 8; c++) begin
            int acc;
            int diff;
            if (!in_frame[by+r][bx+c]) continue;
            acc = 64;
            for (int k = 0; k < 8; k++) acc += tap(family, fy, k) * hpass[r+k][c];
            diff = source[by+r][bx+c] - clamp(acc >>> 7, 0, limit);
            block += diff < 0 ? -diff : diff;
          end
        end
        block_sad[by/8][bx/8] = block;
        sad += longint'(block);
      end
    end
    return sad;
  endfunction

  function automatic longint fraction_sad(job_params_t job, int p, int vx, int vy);
    return region_sad(job, part_top(p), part_left(p), part_width(p), part_height(p), vx, vy);
  endfunction

  // Neighbours that each parent square keeps at steps 4, 2 and 1, with the
  // SAD of each of its 8x8 blocks, for the rectangles' second item
  localparam int Parents = 21;

  int kept_count  [Parents][3];
  int kept_x      [Parents][3][8];
  int kept_y      [Parents][3][8];
  int kept_blocks [Parents][3][8][8][8];

  // steps 4, 2 and 1, or 4 and 2 with quarter stop, for every valid partition
  task automatic fractional(job_params_t job);
    int last_step;
    last_step = job.quarter_stop ? 2 : 1;
    for (int p = 0; p < Parents; p++) begin
      for (int level = 0; level < 3; level++) kept_count[p][level] = 0;
    end
    for (int p = 0; p < int'(NumParts); p++) begin
      int level;
      if (!valid[p]) continue;
      level = 0;
      for (int step = 4; step >= last_step; step /= 2) begin
        int     cand_x   [9];
        int     cand_y   [9];
        longint cand_sad [9];
        int     count;
        int     best;
        int     next;
        longint best_j;
        longint next_j;
        cand_x[0]   = best_x[p];
        cand_y[0]   = best_y[p];
        cand_sad[0] = best_sad[p];
        count       = 1;
        for (int dy = -1; dy <= 1; dy++) begin
          for (int dx = -1; dx <= 1; dx++) begin
            int nx;
            int ny;
            nx = best_x[p] + step * dx;
            ny = best_y[p] + step * dy;
            if (dx == 0 && dy == 0) continue;
            if (nx > 8 * int'(job.range_x) || -nx > 8 * int'(job.range_x) ||
                ny > 8 * int'(job.range_y) || -ny > 8 * int'(job.range_y)) continue;
            cand_x[count]   = nx;
            cand_y[count]   = ny;
            cand_sad[count] = fraction_sad(job, p, nx, ny);
            if (p < Parents) begin
              kept_x[p][level][count-1]      = nx;
              kept_y[p][level][count-1]      = ny;
              kept_blocks[p][level][count-1] = block_sad;
            end
            count++;
          end
        end
        if (p < Parents) kept_count[p][level] = count - 1;
        level++;
        best   = 0;
        next   = -1;
        best_j = j_of(job, cand_sad[0], cand_x[0], cand_y[0]);
        next_j = 0;
        for (int n = 1; n < count; n++) begin
          longint jn;
          jn = j_of(job, cand_sad[n], cand_x[n], cand_y[n]);
          if (precedes(job, jn, cand_x[n], cand_y[n], best_j, cand_x[best], cand_y[best])) begin
            next   = best;
            next_j = best_j;
            best   = n;
            best_j = jn;
          end else if (next < 0 || precedes(job, jn, cand_x[n], cand_y[n], next_j,
                                            cand_x[next], cand_y[next])) begin
            next   = n;
            next_j = jn;
          end
        end
        if (next >= 0 && next_j == best_j) begin
          note_tie(StageFraction, decider(job, cand_x[best], cand_y[best], cand_x[next],
                                          cand_y[next]), part_size(p), step);
        end
        best_x[p]   = cand_x[best];
        best_y[p]   = cand_y[best];
        best_sad[p] = cand_sad[best];
      end
    end
  endtask

  // Every valid rectangle takes the best of its own integer result, its
  // parent's kept neighbours and, for the four larger groups, the final
  // vector of each valid child whose integer result lies in region A, or in
  // region Bq for a rectangle inside quadrant q.
  localparam int MaxRectCands = 1 + 3 * 8 + 2;

  task automatic rect_fractional(job_params_t job);
    for (int p = int'(NumParts); p < part_count; p++) begin
      int     cand_x    [MaxRectCands];
      int     cand_y    [MaxRectCands];
      longint cand_sad  [MaxRectCands];
      int     cand_step [MaxRectCands];
      bit     cand_own  [MaxRectCands];
      bit     cand_child[MaxRectCands];
      int     count;
      int     parent;
      int     group;
      int     best;
      int     next;
      int     item;
      longint best_j;
      longint next_j;
      if (!valid[p]) continue;
      parent = rect_parent(p);
      group  = rect_group(p);

      // own integer result
      cand_x[0]     = integer_x[p];
      cand_y[0]     = integer_y[p];
      cand_sad[0]   = integer_sad[p];
      cand_step[0]  = 0;
      cand_own[0]   = 1'b1;
      cand_child[0] = 1'b0;
      count         = 1;

      // parent's kept neighbours, summed over the rectangle's blocks
      for (int level = 0; level < 3; level++) begin
        for (int n = 0; n < kept_count[parent][level]; n++) begin
          longint sad;
          sad = 0;
          for (int by = part_top(p) / 8; by < (part_top(p) + part_height(p)) / 8; by++) begin
            for (int bx = part_left(p) / 8; bx < (part_left(p) + part_width(p)) / 8; bx++) begin
              sad += longint'(kept_blocks[parent][level][n][by][bx]);
            end
          end
          cand_x[count]     = kept_x[parent][level][n];
          cand_y[count]     = kept_y[parent][level][n];
          cand_sad[count]   = sad;
          cand_step[count]  = 4 >> level;
          cand_own[count]   = 1'b0;
          cand_child[count] = 1'b0;
          count++;
        end
      end

      // children's final vectors
      if (group < 4) begin
        for (int child = 0; child < 2; child++) begin
          int c;
          c = rect_child(p, child);
          if (!valid[c] || !(integer_code[c][0] || group >= 2 && integer_code[c][1])) continue;
          cand_x[count]     = best_x[c];
          cand_y[count]     = best_y[c];
          cand_sad[count]   = region_sad(job, part_top(p), part_left(p), part_width(p),
                                         part_height(p), best_x[c], best_y[c]);
          cand_step[count]  = 0;
          cand_own[count]   = 1'b0;
          cand_child[count] = 1'b1;
          count++;
        end
      end

      // best and the next distinct vector
      best   = 0;
      next   = -1;
      best_j = j_of(job, cand_sad[0], cand_x[0], cand_y[0]);
      next_j = 0;
      for (int n = 1; n < count; n++) begin
        longint jn;
        if (cand_x[n] == cand_x[best] && cand_y[n] == cand_y[best]) continue;
        if (next >= 0 && cand_x[n] == cand_x[next] && cand_y[n] == cand_y[next]) continue;
        jn = j_of(job, cand_sad[n], cand_x[n], cand_y[n]);
        if (precedes(job, jn, cand_x[n], cand_y[n], best_j, cand_x[best], cand_y[best])) begin
          next   = best;
          next_j = best_j;
          best   = n;
          best_j = jn;
        end else if (next < 0 || precedes(job, jn, cand_x[n], cand_y[n], next_j, cand_x[next],
                                          cand_y[next])) begin
          next   = n;
          next_j = jn;
        end
      end
      if (next >= 0 && next_j == best_j) begin
        note_tie(StageRectFraction, decider(job, cand_x[best], cand_y[best], cand_x[next],
                                            cand_y[next]), group, 0);
      end

      // the items that offer the winner
      item = -1;
      for (int n = 0; n < count; n++) begin
        if (cand_x[n] != cand_x[best] || cand_y[n] != cand_y[best] || cand_child[n]) continue;
        item = cand_own[n] ? ItemOwn : cand_step[n];
      end
      for (int n = 0; n < count; n++) begin
        if (cand_x[n] != cand_x[best] || cand_y[n] != cand_y[best] || !cand_child[n]) continue;
        item = item < 0 || item == ItemChild ? ItemChild : ItemShared;
      end
      note_tie(StageRectItem, DecideCost, group, item);
      best_x[p]   = cand_x[best];
      best_y[p]   = cand_y[best];
      best_sad[p] = cand_sad[best];
    end
  endtask

  // ==========================================================================
  // SB tokens
  // ==========================================================================

  // final 64x64 integer vectors of earlier SBs, by job and SB index
  int final_x [longint];
  int final_y [longint];

  // One entry for every recomputed SB, checked against memory at the end.
  // The record area is read as the token is taken, before the result writer
  // can write it, so a beat that is still the same at the end was not written.
  localparam int RecordWords     = 96;
  localparam int RecordWordsRect = 176;

  typedef struct {
    longint         addr;
    longint         key;
    int             sb_x;
    int             sb_y;
    logic [31:0]    tag;
    int             words;
    int             parts;
    int             center_x      [5];
    int             center_y      [5];
    int             token_x       [5];
    int             token_y       [5];
    int             block_x       [2][NumBlocks];
    int             block_y       [2][NumBlocks];
    bit             handed;
    block_centers_t handed_blocks;
    logic [63:0]    entries       [NumPartsRect];
    logic [63:0]    earlier       [RecordWordsRect];
  } recomputed_t;

  recomputed_t recomputed [$];

  function automatic logic [63:0] memory_word(longint addr);
    logic [255:0] beat;
    beat = $root.tb_mme_top.memory.peek(addr & ~longint'(31));
    return beat[64*int'((addr%32)/8)+:64];
  endfunction

  function automatic longint sb_key(sb_token_t token, int index);
    return (longint'({token.job.session, token.job.job_seq}) << SbIdxW) + longint'(index);
  endfunction

  // K0 and K1 of every block as coarse search hands its token on, by SB.
  // They leave the unit beside the token and never reach the records.
  block_centers_t coarse_blocks  [longint];
  logic           coarse_valid;
  logic           coarse_ready;
  sb_token_t      coarse_token;
  block_centers_t coarse_centers;

  assign coarse_valid   = $root.tb_mme_top.dut.coarse_tok_valid;
  assign coarse_ready   = $root.tb_mme_top.dut.coarse_tok_ready;
  assign coarse_token   = $root.tb_mme_top.dut.coarse_tok;
  assign coarse_centers = $root.tb_mme_top.dut.coarse_blocks;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_blocks.delete();
    end else if (coarse_valid && coarse_ready && coarse_token.kind == TokSb &&
                 !coarse_token.kill && coarse_token.job.search_en) begin
      coarse_blocks[sb_key(coarse_token, int'(coarse_token.sb_index))] = coarse_centers;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_x.delete();
      final_y.delete();
    end else if (tok_valid_i && tok_ready_i && tok_i.kind == TokSb && !tok_i.kill &&
                 tok_i.job.search_en) begin
      int          sb_x;
      int          sb_y;
      int          index;
      int          cand_x [5];
      int          cand_y [5];
      longint      left;
      longint      above;
      int          chosen_x;
      int          chosen_y;
      recomputed_t entry;
      sb_x  = int'(tok_i.sb_x);
      sb_y  = int'(tok_i.sb_y);
      index = int'(tok_i.sb_index);
      left  = sb_key(tok_i, index - 1);
      above = sb_key(tok_i, index - int'(tok_i.job.sb_cols));

      // predictors of SBs that never reached this point are unknown
      if ((sb_x == 0 || final_x.exists(left)) && (sb_y == 0 || final_x.exists(above))) begin
        current_sb = recomputed.size();
        part_count = tok_i.job.rect ? int'(NumPartsRect) : int'(NumParts);
        load_planes(tok_i.job, sb_x, sb_y);
        coarse(tok_i.job);
        cand_x[0] = coarse_x[0];
        cand_y[0] = coarse_y[0];
        cand_x[1] = coarse_x[1];
        cand_y[1] = coarse_y[1];
        cand_x[2] = sb_x == 0 ? 0 : final_x[left];
        cand_y[2] = sb_x == 0 ? 0 : final_y[left];
        cand_x[3] = sb_y == 0 ? 0 : final_x[above];
        cand_y[3] = sb_y == 0 ? 0 : final_y[above];
        cand_x[4] = 0;
        cand_y[4] = 0;
        integer_search(tok_i.job, cand_x, cand_y, chosen_x, chosen_y);
        final_x[sb_key(tok_i, index)] = chosen_x;
        final_y[sb_key(tok_i, index)] = chosen_y;
        fractional(tok_i.job);
        rect_fractional(tok_i.job);
        entry.words = tok_i.job.rect ? RecordWordsRect : RecordWords;
        entry.parts = part_count;
        entry.addr  = longint'(tok_i.job.record_addr) + 8 * longint'(entry.words) *
            longint'(index);
        entry.key  = sb_key(tok_i, index);
        entry.sb_x = sb_x;
        entry.sb_y = sb_y;
        entry.tag  = tok_i.job.tag;
        entry.center_x = center_x;
        entry.center_y = center_y;
        entry.token_x[0] = int'(tok_i.center_a.x);
        entry.token_y[0] = int'(tok_i.center_a.y);
        for (int q = 0; q < 4; q++) begin
          entry.token_x[1+q] = int'(tok_i.center_b[q].x);
          entry.token_y[1+q] = int'(tok_i.center_b[q].y);
        end
        entry.block_x = block_x;
        entry.block_y = block_y;
        entry.handed  = coarse_blocks.exists(entry.key);
        if (entry.handed) entry.handed_blocks = coarse_blocks[entry.key];
        for (int p = 0; p < part_count; p++) begin
          entry.entries[p] = valid[p] ? {1'b1, 9'd0, 22'(best_sad[p]), 16'(best_y[p]),
                                         16'(best_x[p])} : 64'd0;
        end
        for (int w = 0; w < entry.words; w++) entry.earlier[w] = memory_word(entry.addr + 8 * w);
        recomputed.push_back(entry);
      end
    end
  end

  // ==========================================================================
  // Check against the records
  // ==========================================================================

  // the record of a recomputed SB, as 64-bit words
  function automatic void expected_record(recomputed_t sb,
                                          output logic [63:0] words[RecordWordsRect]);
    foreach (words[w]) words[w] = '0;
    words[0] = {sb.tag, 16'(sb.sb_y), 16'(sb.sb_x)};
    for (int p = 0; p < sb.parts; p++) words[4+p] = sb.entries[p];
  endfunction

  function automatic string entry_text(logic [63:0] entry);
    shortint mv_x;
    shortint mv_y;
    int      sad;
    mv_x = shortint'(entry[15:0]);
    mv_y = shortint'(entry[31:16]);
    sad  = int'(entry[53:32]);
    return $sformatf("valid %0d mv (%0d, %0d) sad %0d", entry[63], mv_x, mv_y, sad);
  endfunction

  // 1 when K0 and K1 of block k from coarse search equal the recomputation
  function automatic bit block_equal(recomputed_t sb, int k);
    return sb.handed && int'(sb.handed_blocks.first[k].x) == sb.block_x[0][k] &&
        int'(sb.handed_blocks.first[k].y) == sb.block_y[0][k] &&
        int'(sb.handed_blocks.second[k].x) == sb.block_x[1][k] &&
        int'(sb.handed_blocks.second[k].y) == sb.block_y[1][k];
  endfunction

  function automatic bit blocks_equal(recomputed_t sb);
    for (int k = 0; k < int'(NumBlocks); k++) begin
      if (!block_equal(sb, k)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void report_difference(recomputed_t sb, logic [63:0] seen[RecordWordsRect],
                                            logic [63:0] expected[RecordWordsRect],
                                            bit record_wrong);
    $display("FAIL cover ties: record at %010h, session %0d SB (%0d, %0d) tag %08h, %s differ from its recomputation",
             sb.addr, sb.key >> (SbIdxW + JobSeqW), sb.sb_x, sb.sb_y, sb.tag,
             record_wrong ? string'("record beats") : string'("block centers only"));
    if (!sb.handed) begin
      $display("FAIL cover ties:   no block centers were seen leaving coarse search");
    end
    for (int k = 0; k < int'(NumBlocks); k++) begin
      if (!sb.handed || block_equal(sb, k)) continue;
      $display("FAIL cover ties:   block %0d K0 recomputed (%0d, %0d), coarse (%0d, %0d), K1 recomputed (%0d, %0d), coarse (%0d, %0d)",
               k, sb.block_x[0][k], sb.block_y[0][k], int'(sb.handed_blocks.first[k].x),
               int'(sb.handed_blocks.first[k].y), sb.block_x[1][k], sb.block_y[1][k],
               int'(sb.handed_blocks.second[k].x), int'(sb.handed_blocks.second[k].y));
    end
    for (int c = 0; c < 5; c++) begin
      $display("FAIL cover ties:   center %s recomputed (%0d, %0d), token (%0d, %0d)",
               c == 0 ? "A" : $sformatf("B%0d", c - 1), sb.center_x[c], sb.center_y[c],
               sb.token_x[c], sb.token_y[c]);
    end
    if (record_wrong && seen[0] != expected[0]) begin
      $display("FAIL cover ties:   header %016h, recomputed %016h", seen[0], expected[0]);
    end
    for (int p = 0; p < sb.parts; p++) begin
      if (!record_wrong || seen[4+p] == expected[4+p]) continue;
      $display("FAIL cover ties:   partition %0d record %s, recomputed %s", p,
               entry_text(seen[4+p]), entry_text(expected[4+p]));
    end
  endfunction

  // Each 32-byte beat of a record equals the recomputation, is unchanged
  // since the token was taken, or differs, which fails the run. The ties of
  // an SB are sampled only when every beat of its record is equal, so a
  // record refused by the firewall, cut short by a write error or never
  // written leaves no bins.
  final begin
    int          same;
    int          differ;
    int          unwritten;
    bit          checked [];
    logic [63:0] seen     [RecordWordsRect];
    logic [63:0] expected [RecordWordsRect];
    same      = 0;
    differ    = 0;
    unwritten = 0;
    checked   = new[recomputed.size()];
    foreach (recomputed[i]) begin
      bit open;
      bit wrong;
      open  = 1'b0;
      wrong = 1'b0;
      expected_record(recomputed[i], expected);
      for (int w = 0; w < recomputed[i].words; w++) begin
        seen[w] = memory_word(recomputed[i].addr + 8 * w);
      end
      for (int b = 0; b < recomputed[i].words / 4; b++) begin
        bit equal;
        bit unchanged;
        equal     = 1'b1;
        unchanged = 1'b1;
        for (int w = 4 * b; w < 4 * b + 4; w++) begin
          if (seen[w] != expected[w]) equal = 1'b0;
          if (seen[w] != recomputed[i].earlier[w]) unchanged = 1'b0;
        end
        if (equal) continue;
        if (unchanged) open = 1'b1;
        else wrong = 1'b1;
      end
      if (wrong || !blocks_equal(recomputed[i])) begin
        differ++;
        report_difference(recomputed[i], seen, expected, wrong);
      end else if (open) begin
        unwritten++;
      end else begin
        same++;
        checked[i] = 1'b1;
      end
    end

    foreach (held_ties[i]) begin
      if (!checked[held_ties[i].sb]) continue;
      if (held_ties[i].stage inside {StageRectInteger, StageRectFraction, StageRectItem}) begin
        rect_cover.sample(held_ties[i].stage, held_ties[i].decide, held_ties[i].size,
                          held_ties[i].step);
      end else begin
        tie_cover.sample(held_ties[i].stage, held_ties[i].decide, held_ties[i].size,
                         held_ties[i].step);
      end
    end
    $display("cover ties: %0d of %0d recomputed SBs equal their record, %0d differ, %0d records not written in full",
             same, recomputed.size(), differ, unwritten);
  end

  /* verilator coverage_on */

endmodule
/* verilator lint_on BLKSEQ */

bind mme_result tb_mme_cover_ties ties_cover_bind (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .tok_valid_i(in_tok_valid_i),
  .tok_ready_i(in_tok_ready_o),
  .tok_i      (in_tok_i)
);
