// ============================================================================
// tb_mme_intref.sv : integer refinement unit testbench
// ============================================================================

// The models and scoreboard keep their own state in blocking assignments
// inside clocked processes (BLKSEQ), and helpers take whole integers and
// tokens of which they read a few bits (UNUSEDSIGNAL).
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_mme_intref;

  import mme_pkg::*;

  localparam int NumJobs       = 46;
  localparam int MaxW          = 320;
  localparam int MaxH          = 200;
  localparam int CopyCycles    = 272;
  localparam int BlockCopy     = 835;
  localparam int BlockScan     = 288;
  localparam int Watchdog      = 1500000;
  localparam int StallLimit    = 30000;
  localparam int Parts         = 85;
  localparam int RectParts     = 169;
  localparam int MeasureJob    = 7;
  localparam int MeasureRectJob = 45;
  localparam int ResetCycle    = 20000;
  localparam int MotionJob     = 19;
  localparam int CornerJob     = 20;
  localparam int WaitKillJob   = 21;
  localparam int ScanKillJob   = 22;
  localparam int ProbeJob      = 23;
  localparam int SweepFirst    = 24;
  localparam int SweepCases    = 21;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic           kill_valid;
  kill_t          kill;
  logic           in_tok_valid;
  logic           in_tok_ready;
  sb_token_t      in_tok;
  cand_list_t     in_cands;
  quad_list_t     in_quads;
  block_centers_t in_blocks;
  logic           out_tok_valid;
  logic           out_tok_ready;
  sb_token_t      out_tok;
  block_centers_t out_blocks;
  logic           out_part_valid;
  logic           out_part_ready;
  part_result_t   out_part;
  logic           win_req_valid;
  win_req_t       win_req;
  logic           win_ready;
  logic           cand_rd_valid;
  cand_rd_req_t   cand_rd;
  sample_row64_t  cand_rd_data;
  logic           copy_req_valid;
  logic           copy_req_ready;
  copy_req_t      copy_req;
  logic           copy_ab_done;
  logic           copy_block_done;
  logic           copy_abort;
  logic           part_done_valid;
  logic [PartitionW-1:0] part_done;
  logic           reg_rd_valid;
  region_rd_req_t reg_rd;
  region_rows_t   reg_rd_data;
  logic           src_rd_valid;
  src_rd_req_t    src_rd;
  source_rows_t   src_rd_data;
  logic           region_free_valid;
  logic           region_free;
  logic           pred_wr_valid;
  pred_wr_t       pred_wr;

  mme_intref u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .kill_valid_i       (kill_valid),
    .kill_i             (kill),
    .in_tok_valid_i     (in_tok_valid),
    .in_tok_ready_o     (in_tok_ready),
    .in_tok_i           (in_tok),
    .in_cands_i         (in_cands),
    .in_quads_i         (in_quads),
    .in_blocks_i        (in_blocks),
    .out_tok_valid_o    (out_tok_valid),
    .out_tok_ready_i    (out_tok_ready),
    .out_tok_o          (out_tok),
    .out_blocks_o       (out_blocks),
    .out_part_valid_o   (out_part_valid),
    .out_part_ready_i   (out_part_ready),
    .out_part_o         (out_part),
    .win_req_valid_o    (win_req_valid),
    .win_req_o          (win_req),
    .win_ready_i        (win_ready),
    .cand_rd_valid_o    (cand_rd_valid),
    .cand_rd_o          (cand_rd),
    .cand_rd_data_i     (cand_rd_data),
    .copy_req_valid_o   (copy_req_valid),
    .copy_req_ready_i   (copy_req_ready),
    .copy_req_o         (copy_req),
    .copy_ab_done_i     (copy_ab_done),
    .copy_block_done_i  (copy_block_done),
    .copy_abort_o       (copy_abort),
    .part_done_valid_o  (part_done_valid),
    .part_done_o        (part_done),
    .reg_rd_valid_o     (reg_rd_valid),
    .reg_rd_o           (reg_rd),
    .reg_rd_data_i      (reg_rd_data),
    .src_rd_valid_o     (src_rd_valid),
    .src_rd_o           (src_rd),
    .src_rd_data_i      (src_rd_data),
    .region_free_valid_i(region_free_valid),
    .region_free_i      (region_free),
    .pred_wr_valid_o    (pred_wr_valid),
    .pred_wr_o          (pred_wr)
  );

  // ==========================================================================
  // Jobs, frames and tokens
  // ==========================================================================

  typedef enum int {
    FrameNoise,
    FrameShifted,
    FrameFlat,
    FramePattern,
    FrameSmooth,
    FrameMotion
  } frame_kind_e;

  typedef struct {
    int          session;
    int          seq;
    int          width;
    int          height;
    int          range_x;
    int          range_y;
    int          lambda;
    int          cost[16];
    bit          search_en;
    bit          rect;
    int          partition;
    frame_kind_e frame;
    int          cand_limit_x;
    int          cand_limit_y;
    bit          cand_edges;
    bit          quad_edges;
    bit          corners;
    bit          fixed_copy;
    int          win_delay;
    int          stall_percent;
    int          frac_busy;
    bit          ungated;
    int          end_status;
  } job_t;

  typedef struct {
    sb_token_t      tok;
    cand_list_t     cands;
    quad_list_t     quads;
    block_centers_t blocks;
    int             job;
    int             id;
  } entry_t;


  typedef struct {
    longint total;
    int     cost;
    int     x;
    int     y;
    int     sad;
  } score_t;

  typedef struct {
    int x;
    int y;
  } offset_t;


  // Besides the results, the reference counts the cases that the test must
  // reach: a quadrant center equal to A, a chosen Bq that occurs more than
  // once in its list, a quadrant-row offset in range for one quadrant only,
  // results with either region code that come from a square of Bq, block
  // positions outside the range, blocks with K1 = K0, results with codes K0
  // and K1, and results of code A or B that a block square also holds. It
  // also keeps the pass that took each result and the differences K - A,
  // K - Bq and K1 - K0 of every block.
  typedef struct {
    part_result_t   results [RectParts];
    part_region_e   took [RectParts];
    block_centers_t blocks;
    offset_t        from_a [2][16];
    offset_t        from_b [2][16];
    offset_t        from_first [16];
    int             ax;
    int             ay;
    int             bx [4];
    int             by [4];
    int             positions;
    int             b_is_a;
    int             b_repeated;
    int             split_clip;
    int             region_b;
    int             region_a_from_b;
    int             block_clipped;
    int             block_same;
    int             region_k0;
    int             region_k1;
    int             block_tie;
    int             rect_codes [4];
    int             rect_invalid;
  } expect_t;


  // ==========================================================================
  // Frames and reference implementation
  // ==========================================================================

  // Kept in a class so that Verilator compiles each method once instead of
  // inlining the sample loops at every call.
  /* verilator lint_off DECLFILENAME */
  class tb_world;

    // filled from the module through the handle
    /* verilator lint_off UNDRIVEN */
    job_t             jobs [NumJobs];
    /* verilator lint_on UNDRIVEN */
    shortint unsigned ref_mem [NumJobs][MaxH][MaxW];
    shortint unsigned src_mem [NumJobs][MaxH][MaxW];
    shortint unsigned region_mem [2][5][RegionSize][RegionSize];
    shortint unsigned block_mem [2][2][16][BlockRegionSize][BlockRegionSize];
    int               motion_x [NumJobs][16][32];
    int               motion_y [NumJobs][16][32];
    shortint unsigned source_mem [4][64][64];

    function automatic int rand_range(int low, int high);
      return low + int'($urandom_range(high - low));
    endfunction

    function int clamp(int value, int low, int high);
      return value < low ? low : (value > high ? high : value);
    endfunction

    function int ref_sample(int j, int x, int y);
      return int'(ref_mem[j][clamp(y, 0, jobs[j].height - 1)][clamp(x, 0, jobs[j].width - 1)]);
    endfunction

    function int cost_class_index(int component);
      int magnitude;
      int z;
      int bucket;
      int mv_class;
      if (component == 0) return 0;
      magnitude = component < 0 ? -component : component;
      z = magnitude - 1;
      mv_class = 0;
      if (z >= 16) begin
        bucket = z >> 3;
        while (bucket > 1) begin
          bucket = bucket >> 1;
          mv_class++;
        end
      end
      return 1 + mv_class;
    endfunction

    function int vector_cost(int j, int ix, int iy);
      return jobs[j].cost[cost_class_index(8 * ix)] + jobs[j].cost[cost_class_index(8 * iy)];
    endfunction

    function bit better(score_t a, score_t b);
      if (a.total != b.total) return a.total < b.total;
      if (a.cost != b.cost) return a.cost < b.cost;
      if (a.y != b.y) return a.y < b.y;
      return a.x < b.x;
    endfunction

    function score_t score(int j, int ix, int iy, int sad);
      score_t result;
      result.cost  = vector_cost(j, ix, iy);
      result.total = longint'(sad) + ((longint'(jobs[j].lambda) * result.cost) >> 8);
      result.x     = ix;
      result.y     = iy;
      result.sad   = sad;
      return result;
    endfunction

    // 8x8 SADs of one full-pel vector over a square area of the SB, in-frame
    // source samples only
    function void block_sads(input int j, input int sx, input int sy, input int ix, input int iy,
                             input int row0, input int col0, input int size,
                             output int sad8 [8][8]);
      for (int by = 0; by < 8; by++) begin
        for (int bx = 0; bx < 8; bx++) begin
          sad8[by][bx] = 0;
        end
      end
      for (int r = row0; r < row0 + size; r++) begin
        int y;
        y = 64 * sy + r;
        if (y >= jobs[j].height) break;
        for (int c = col0; c < col0 + size; c++) begin
          int x;
          int diff;
          x = 64 * sx + c;
          if (x >= jobs[j].width) break;
          diff = int'(src_mem[j][y][x]) - ref_sample(j, x + ix, y + iy);
          sad8[r / 8][c / 8] += (diff < 0) ? -diff : diff;
        end
      end
    endfunction

    function bit in_job_range(int j, int ix, int iy);
      return ix <= jobs[j].range_x && -ix <= jobs[j].range_x &&
             iy <= jobs[j].range_y && -iy <= jobs[j].range_y;
    endfunction

    function bit near(int ax, int ay, int bx, int by);
      return ax - bx <= 4 && bx - ax <= 4 && ay - by <= 4 && by - ay <= 4;
    endfunction

    function bit adjacent(int ax, int ay, int_mv_t center);
      return ax - int'(center.x) <= 1 && int'(center.x) - ax <= 1 &&
             ay - int'(center.y) <= 1 && int'(center.y) - ay <= 1;
    endfunction

    // Position and size of partition p in samples, from the numbering of the
    // squares and of the six rectangle groups, each in raster order.
    function void part_geometry(input int p, output int x, output int y, output int w,
                                output int h);
      int first [10] = '{0, 1, 5, 21, 85, 87, 89, 97, 105, 137};
      int width [10] = '{64, 32, 16, 8, 64, 32, 32, 16, 16, 8};
      int height [10] = '{64, 32, 16, 8, 32, 64, 16, 32, 8, 16};
      int g;
      int q;
      g = 0;
      for (int k = 1; k < 10; k++) if (p >= first[k]) g = k;
      q = p - first[g];
      w = width[g];
      h = height[g];
      x = w * (q % (64 / w));
      y = h * (q / (64 / w));
    endfunction

    // 16x16 block of a partition within one, -1 for the larger ones
    function int part_block(int p);
      int x;
      int y;
      int w;
      int h;
      part_geometry(p, x, y, w, h);
      if (w > 16 || h > 16) return -1;
      return 4 * (y / 16) + x / 16;
    endfunction

    // quadrant of a partition within one, -1 for the larger ones
    function int part_quad(int p);
      int x;
      int y;
      int w;
      int h;
      part_geometry(p, x, y, w, h);
      if (w > 32 || h > 32) return -1;
      return 2 * (y / 32) + x / 32;
    endfunction

    function int part_sad(int p, int sad8 [8][8]);
      int sum;
      int x;
      int y;
      int w;
      int h;
      part_geometry(p, x, y, w, h);
      sum = 0;
      for (int a = y / 8; a < (y + h) / 8; a++) begin
        for (int b = x / 8; b < (x + w) / 8; b++) sum += sad8[a][b];
      end
      return sum;
    endfunction

    // every partition of one quadrant (or all 169) against one vector
    score_t       best [RectParts];
    bit           have [RectParts];
    part_region_e took [RectParts];

    function void offer(int j, int sx, int sy, int ix, int iy, int quad);
      int sad8 [8][8];
      if (quad < 0) block_sads(j, sx, sy, ix, iy, 0, 0, 64, sad8);
      else block_sads(j, sx, sy, ix, iy, 32 * (quad / 2), 32 * (quad % 2), 32, sad8);
      for (int p = 0; p < RectParts; p++) begin
        score_t candidate;
        if (quad >= 0 && part_quad(p) != quad) continue;
        candidate = score(j, ix, iy, part_sad(p, sad8));
        if (!have[p] || better(candidate, best[p])) begin
          best[p] = candidate;
          have[p] = 1'b1;
          took[p] = (quad < 0) ? PartRegionA : PartRegionB;
        end
      end
    endfunction

    // the 16x16 partition of block k and its 8x8, 16x8 and 8x16 partitions
    function void offer_block(int j, int sx, int sy, int ix, int iy, int k, int n);
      int sad8 [8][8];
      block_sads(j, sx, sy, ix, iy, 16 * (k / 4), 16 * (k % 4), 16, sad8);
      for (int p = 5; p < RectParts; p++) begin
        score_t candidate;
        if (part_block(p) != k) continue;
        candidate = score(j, ix, iy, part_sad(p, sad8));
        if (better(candidate, best[p])) begin
          best[p] = candidate;
          took[p] = (n == 0) ? PartRegionK0 : PartRegionK1;
        end
      end
    endfunction

    function expect_t compute_expected(entry_t e);
      expect_t ex;
      score_t  whole [5];
      score_t  quarter [5][4];
      score_t  own [4];
      score_t  first;
      int      sad8 [8][8];
      int      j;
      int      sx;
      int      sy;

      j  = e.job;
      sx = int'(e.tok.sb_x);
      sy = int'(e.tok.sb_y);
      ex.b_is_a          = 0;
      ex.b_repeated      = 0;
      ex.split_clip      = 0;
      ex.region_b        = 0;
      ex.region_a_from_b = 0;
      ex.block_clipped   = 0;
      ex.block_same      = 0;
      ex.region_k0       = 0;
      ex.region_k1       = 0;
      ex.block_tie       = 0;
      ex.rect_codes      = '{0, 0, 0, 0};
      ex.rect_invalid    = 0;

      // SB candidates on the 64x64 and on each quadrant, Qq on its quadrant
      for (int k = 0; k < 5; k++) begin
        int cx;
        int cy;
        cx = int'(e.cands[k].x);
        cy = int'(e.cands[k].y);
        block_sads(j, sx, sy, cx, cy, 0, 0, 64, sad8);
        whole[k] = score(j, cx, cy, part_sad(0, sad8));
        for (int q = 0; q < 4; q++) quarter[k][q] = score(j, cx, cy, part_sad(1 + q, sad8));
      end
      for (int q = 0; q < 4; q++) begin
        int cx;
        int cy;
        cx = int'(e.quads[q].x);
        cy = int'(e.quads[q].y);
        block_sads(j, sx, sy, cx, cy, 32 * (q / 2), 32 * (q % 2), 32, sad8);
        own[q] = score(j, cx, cy, part_sad(1 + q, sad8));
      end

      // A by the 64x64, Bq by the quadrant among those other than A
      first = whole[0];
      for (int k = 1; k < 5; k++) begin
        if (better(whole[k], first)) first = whole[k];
      end
      ex.ax = first.x;
      ex.ay = first.y;
      for (int q = 0; q < 4; q++) begin
        score_t pool [6];
        score_t pick;
        bit     found;
        int     copies;
        for (int k = 0; k < 5; k++) pool[k] = quarter[k][q];
        pool[5] = own[q];
        found = 1'b0;
        pick  = first;
        foreach (pool[k]) begin
          if (pool[k].x == ex.ax && pool[k].y == ex.ay) continue;
          if (!found || better(pool[k], pick)) begin
            pick  = pool[k];
            found = 1'b1;
          end
        end
        ex.bx[q] = pick.x;
        ex.by[q] = pick.y;
        copies = 0;
        foreach (pool[k]) copies += int'(pool[k].x == pick.x && pool[k].y == pick.y);
        if (!found) ex.b_is_a++;
        else if (copies > 1) ex.b_repeated++;
      end

      // square of A on every partition, square of Bq on quadrant q
      for (int p = 0; p < RectParts; p++) have[p] = 1'b0;
      ex.positions = 0;
      for (int iy = ex.ay - 4; iy <= ex.ay + 4; iy++) begin
        for (int ix = ex.ax - 4; ix <= ex.ax + 4; ix++) begin
          if (!in_job_range(j, ix, iy)) continue;
          ex.positions++;
          offer(j, sx, sy, ix, iy, -1);
        end
      end
      for (int q = 0; q < 4; q++) begin
        for (int dy = -4; dy <= 4; dy++) begin
          for (int dx = -4; dx <= 4; dx++) begin
            bit here;
            bit there;
            here  = in_job_range(j, ex.bx[q] + dx, ex.by[q] + dy);
            there = in_job_range(j, ex.bx[q ^ 1] + dx, ex.by[q ^ 1] + dy);
            if (here != there && !(ex.bx[q] == ex.ax && ex.by[q] == ex.ay) &&
                !(ex.bx[q ^ 1] == ex.ax && ex.by[q ^ 1] == ex.ay)) begin
              ex.split_clip++;
            end
            if (!here) continue;
            ex.positions++;
            offer(j, sx, sy, ex.bx[q] + dx, ex.by[q] + dy, q);
          end
        end
      end

      // block squares of K0 and K1 on the 16x16 and 8x8 partitions of a block
      for (int k = 0; k < 16; k++) begin
        if (e.blocks.first[k] == e.blocks.second[k]) ex.block_same++;
        for (int n = 0; n < 2; n++) begin
          int_mv_t center;
          center = (n == 0) ? e.blocks.first[k] : e.blocks.second[k];
          for (int dy = -1; dy <= 1; dy++) begin
            for (int dx = -1; dx <= 1; dx++) begin
              if (!in_job_range(j, int'(center.x) + dx, int'(center.y) + dy)) begin
                ex.block_clipped++;
                continue;
              end
              offer_block(j, sx, sy, int'(center.x) + dx, int'(center.y) + dy, k, n);
            end
          end
        end
      end

      // differences per block, as the block decode would take them
      ex.blocks = e.blocks;
      for (int k = 0; k < 16; k++) begin
        int quad;
        quad = 2 * (k / 8) + (k % 4) / 2;
        for (int n = 0; n < 2; n++) begin
          int_mv_t center;
          center = (n == 0) ? e.blocks.first[k] : e.blocks.second[k];
          ex.from_a[n][k] = '{int'(center.x) - ex.ax, int'(center.y) - ex.ay};
          ex.from_b[n][k] = '{int'(center.x) - ex.bx[quad], int'(center.y) - ex.by[quad]};
        end
        ex.from_first[k] = '{int'(e.blocks.second[k].x) - int'(e.blocks.first[k].x),
                             int'(e.blocks.second[k].y) - int'(e.blocks.first[k].y)};
      end

      // partition entries, of which a RECT-clear SB sends the first 85
      for (int p = 0; p < RectParts; p++) begin
        int px;
        int py;
        int pw;
        int ph;
        part_geometry(p, px, py, pw, ph);
        ex.results[p] = '0;
        ex.took[p]    = took[p];
        if (64 * sx + px < jobs[j].width && 64 * sy + py < jobs[j].height) begin
          ex.results[p].valid  = 1'b1;
          ex.results[p].mv.x   = MvW'(8 * best[p].x);
          ex.results[p].mv.y   = MvW'(8 * best[p].y);
          ex.results[p].sad    = SadW'(best[p].sad);
          if (near(best[p].x, best[p].y, ex.ax, ex.ay)) begin
            ex.results[p].region = PartRegionA;
          end else if (part_quad(p) >= 0 &&
                       near(best[p].x, best[p].y, ex.bx[part_quad(p)], ex.by[part_quad(p)])) begin
            ex.results[p].region = PartRegionB;
          end else if (part_block(p) >= 0 &&
                       adjacent(best[p].x, best[p].y, e.blocks.first[part_block(p)])) begin
            ex.results[p].region = PartRegionK0;
          end else begin
            ex.results[p].region = PartRegionK1;
          end
          if (p >= Parts) ex.rect_codes[int'(ex.results[p].region)]++;
          if (p >= Parts) continue;
          if (p != 0 && near(best[p].x, best[p].y, ex.bx[part_quad(p)], ex.by[part_quad(p)]) &&
              !(ex.bx[part_quad(p)] == ex.ax && ex.by[part_quad(p)] == ex.ay)) begin
            if (ex.results[p].region == PartRegionB) ex.region_b++;
            else ex.region_a_from_b++;
          end
          if (ex.results[p].region == PartRegionK0) ex.region_k0++;
          if (ex.results[p].region == PartRegionK1) ex.region_k1++;
          if (p >= 5 && ex.results[p].region inside {PartRegionA, PartRegionB} &&
              (adjacent(best[p].x, best[p].y, e.blocks.first[part_block(p)]) ||
               adjacent(best[p].x, best[p].y, e.blocks.second[part_block(p)]))) begin
            ex.block_tie++;
          end
        end else if (p >= Parts) begin
          ex.rect_invalid++;
        end
      end
      return ex;
    endfunction

    task fill_frames(input int j);
      int shift_x;
      int shift_y;
      int base;
      shift_x = rand_range(-20, 20);
      shift_y = rand_range(-12, 12);
      base    = rand_range(0, 900);
      for (int y = 0; y < jobs[j].height; y++) begin
        for (int x = 0; x < jobs[j].width; x++) begin
          int s;
          int r;
          unique case (jobs[j].frame)
            FrameNoise: begin
              s = rand_range(0, 1023);
              r = rand_range(0, 1023);
            end
            FrameFlat: begin
              s = base;
              r = base;
            end
            FramePattern: begin
              s = ((x % 4) * 97 + (y % 4) * 41) % 1024;
              r = (((x + 1) % 4) * 97 + (y % 4) * 41 + (x % 2)) % 1024;
            end
            FrameSmooth: begin
              s = (x * 5 + y * 3 + rand_range(0, 40)) % 1024;
              r = (x * 5 + y * 7 + rand_range(0, 40)) % 1024;
            end
            default: begin
              s = 0;
              r = 0;
            end
          endcase
          src_mem[j][y][x] = shortint'(s);
          ref_mem[j][y][x] = shortint'(r);
        end
      end

      // Moving quadrants: every 32x32 quadrant of the frame moves by its own
      // vector, and one 16x16 block in each quadrant by another.
      if (jobs[j].frame == FrameMotion) begin
        for (int qy = 0; qy < 8; qy++) begin
          for (int qx = 0; qx < 16; qx++) begin
            int quad_x;
            int quad_y;
            int odd;
            quad_x = rand_range(-jobs[j].range_x, jobs[j].range_x);
            quad_y = rand_range(-jobs[j].range_y, jobs[j].range_y);
            odd    = rand_range(1, 3);
            for (int b = 0; b < 4; b++) begin
              motion_x[j][2 * qy + b / 2][2 * qx + b % 2] = quad_x;
              motion_y[j][2 * qy + b / 2][2 * qx + b % 2] = quad_y;
              if (b == odd) begin
                motion_x[j][2 * qy + b / 2][2 * qx + b % 2] =
                    rand_range(-jobs[j].range_x, jobs[j].range_x);
                motion_y[j][2 * qy + b / 2][2 * qx + b % 2] =
                    rand_range(-jobs[j].range_y, jobs[j].range_y);
              end
            end
          end
        end
        for (int y = 0; y < jobs[j].height; y++) begin
          for (int x = 0; x < jobs[j].width; x++) begin
            ref_mem[j][y][x] = shortint'((x * 11 + y * 5 + (x * y) % 37 + rand_range(0, 300)) %
                                         1024);
          end
        end
        for (int y = 0; y < jobs[j].height; y++) begin
          for (int x = 0; x < jobs[j].width; x++) begin
            src_mem[j][y][x] = shortint'(clamp(ref_sample(j, x + motion_x[j][y / 16][x / 16],
                                                          y + motion_y[j][y / 16][x / 16]) +
                                               rand_range(-3, 3), 0, 1023));
          end
        end
      end

      // shifted frames: the source is the reference moved by a fixed vector
      if (jobs[j].frame == FrameShifted) begin
        for (int y = 0; y < jobs[j].height; y++) begin
          for (int x = 0; x < jobs[j].width; x++) begin
            ref_mem[j][y][x] = shortint'((x * 7 + y * 13 + (x * y) % 29 + rand_range(0, 200)) %
                                         1024);
          end
        end
        for (int y = 0; y < jobs[j].height; y++) begin
          for (int x = 0; x < jobs[j].width; x++) begin
            src_mem[j][y][x] = shortint'(clamp(ref_sample(j, x + shift_x, y + shift_y) +
                                               rand_range(-3, 3), 0, 1023));
          end
        end
      end
    endtask

    function sample_row64_t cand_row_at(int j, int x, int y);
      sample_row64_t row;
      for (int c = 0; c < 64; c++) row[c] = SampleW'(ref_sample(j, x + c, y));
      return row;
    endfunction

    // A region B row carries 48 samples, and the rest is filled with noise
    // so that a read past them shows. A pair read returns columns 4 to 43 of
    // two neighbouring regions.
    // A block row read carries columns 4 to 21 of each of the four block
    // regions of the row in lanes 4 + 18 bx on, and noise in the rest.
    function region_rows_t region_rows_at(int slot, int region, bit pair, bit second, int block,
                                          int row);
      region_rows_t rows;
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < RegionSize; c++) begin
          if (region == int'(RegionKRow)) begin
            rows[r][c] = (c >= 4 && c < 4 + 4 * 18) ?
                SampleW'(block_mem[slot][second][block + (c - 4) / 18][row + r][4 + (c - 4) % 18]) :
                SampleW'($urandom_range(1023));
          end else if (pair) begin
            rows[r][c] = (c < PairCols) ?
                SampleW'(region_mem[slot][region][row + r][PairColFirst + c]) :
                SampleW'(region_mem[slot][region + 1][row + r][PairColFirst + c - PairCols]);
          end else if (region == 0 || c < QuadRegionSize) begin
            rows[r][c] = SampleW'(region_mem[slot][region][row + r][c]);
          end else begin
            rows[r][c] = SampleW'($urandom_range(1023));
          end
        end
      end
      return rows;
    endfunction

    function source_rows_t source_rows_at(int slot, int row);
      source_rows_t rows;
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 64; c++) rows[r][c] = SampleW'(source_mem[slot][(row + r) % 64][c]);
      end
      return rows;
    endfunction

    task fill_source_slot(input entry_t e);
      for (int r = 0; r < 64; r++) begin
        for (int c = 0; c < 64; c++) begin
          int x;
          int y;
          x = 64 * int'(e.tok.sb_x) + c;
          y = 64 * int'(e.tok.sb_y) + r;
          source_mem[e.tok.src_slot][r][c] =
              (x < jobs[e.job].width && y < jobs[e.job].height) ? src_mem[e.job][y][x] : 16'd0;
        end
      end
    endtask

    // region A, then B0 to B3 at their quadrants
    task copy_regions(input int j, input copy_req_t req);
      for (int region = 0; region < 5; region++) begin
        int_mv_t mid;
        int      size;
        int      left;
        int      top;
        mid  = (region == 0) ? req.center_a : req.center_b[region-1];
        size = (region == 0) ? RegionSize : QuadRegionSize;
        left = (region == 0) ? 0 : 32 * ((region - 1) % 2);
        top  = (region == 0) ? 0 : 32 * ((region - 1) / 2);
        for (int r = 0; r < RegionSize; r++) begin
          for (int c = 0; c < RegionSize; c++) begin
            region_mem[req.slot][region][r][c] = (r < size && c < size) ?
                shortint'(ref_sample(j, 64 * int'(req.sb_x) + left + int'(mid.x) - 8 + c,
                                     64 * int'(req.sb_y) + top + int'(mid.y) - 8 + r)) :
                16'hffff;
          end
        end
      end
    endtask

    // block regions of K0 and K1, 26 samples square with a margin of 5
    task copy_blocks(input int j, input copy_req_t req);
      for (int n = 0; n < 2; n++) begin
        for (int k = 0; k < 16; k++) begin
          int_mv_t mid;
          mid = (n == 0) ? req.blocks.first[k] : req.blocks.second[k];
          for (int r = 0; r < BlockRegionSize; r++) begin
            for (int c = 0; c < BlockRegionSize; c++) begin
              block_mem[req.slot][n][k][r][c] = shortint'(ref_sample(j,
                  64 * int'(req.sb_x) + 16 * (k % 4) + int'(mid.x) - BlockMargin + c,
                  64 * int'(req.sb_y) + 16 * (k / 4) + int'(mid.y) - BlockMargin + r));
            end
          end
        end
      end
    endtask

    // an aborted block copy leaves the regions of the slot unusable
    task spoil_blocks(input int slot);
      for (int n = 0; n < 2; n++) begin
        for (int k = 0; k < 16; k++) begin
          for (int r = 0; r < BlockRegionSize; r++) begin
            for (int c = 0; c < BlockRegionSize; c++) block_mem[slot][n][k][r][c] = 16'hffff;
          end
        end
      end
    endtask

  endclass
  /* verilator lint_on DECLFILENAME */

  tb_world world = new();

  entry_t pending  [$];
  entry_t inflight [$];
  int     cycle;
  int     last_progress;

  task automatic fail(input string message);
    $display("FAIL tb_mme_intref cycle %0d: %s", cycle, message);
    $fatal(1, "tb_mme_intref: %s", message);
  endtask

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // the throughput jobs, one RECT-clear and one RECT, take no random stalls
  function automatic bit is_measure(int j);
    return j == MeasureJob || j == MeasureRectJob;
  endfunction

  // ==========================================================================
  // Reference implementation
  // ==========================================================================

  expect_t expected [int];

  // ==========================================================================
  // Kill model
  // ==========================================================================

  function automatic bit kill_hits(sb_token_t tok, kill_t k);
    int offset;
    int span;
    offset = (int'(tok.job.job_seq) - int'(k.seq_first)) & 32'hFF;
    span   = (int'(k.seq_last) - int'(k.seq_first)) & 32'hFF;
    return int'(tok.job.session) == int'(k.session) && offset <= span;
  endfunction

  function automatic sb_token_t killed_copy(sb_token_t tok, kill_t k);
    sb_token_t result;
    result = tok;
    if (kill_hits(tok, k)) begin
      result.kill = 1'b1;
      if (tok.kind == TokJobEnd && tok.status == ErrNone) begin
        if (k.code == ErrSessionReset || tok.job.job_seq == k.seq_first) result.status = k.code;
        else result.status = ErrFlushed;
      end else if (tok.kind == TokJobEnd && tok.status != ErrSessionReset &&
                   k.code != ErrSessionReset &&
                   (tok.job.job_seq != k.seq_first || k.code == ErrFlushed)) begin
        result.status = ErrFlushed;
      end
    end
    return result;
  endfunction

  function automatic bit searched(sb_token_t tok);
    return tok.kind == TokSb && tok.job.search_en && !tok.kill;
  endfunction

  // ==========================================================================
  // Test content
  // ==========================================================================

  function automatic int_mv_t random_vector(int limit_x, int limit_y);
    int_mv_t vec;
    vec.x = IntMvW'(rand_range(-limit_x, limit_x));
    vec.y = IntMvW'(rand_range(-limit_y, limit_y));
    return vec;
  endfunction

  task automatic make_tokens(input int j, inout int id);
    job_params_t params;
    int          cols;
    int          rows;
    sb_token_t   tok;
    entry_t      e;

    params           = '0;
    params.session   = SessionW'(world.jobs[j].session);
    params.job_seq   = JobSeqW'(world.jobs[j].seq);
    params.tag       = 32'(j);
    params.search_en = world.jobs[j].search_en;
    params.rect      = world.jobs[j].rect;
    params.width     = DimW'(world.jobs[j].width);
    params.height    = DimW'(world.jobs[j].height);
    cols             = (world.jobs[j].width + 63) / 64;
    rows             = (world.jobs[j].height + 63) / 64;
    params.sb_cols   = (SbColW + 1)'(cols);
    params.sb_rows   = (SbRowW + 1)'(rows);
    params.range_x   = RangeXW'(world.jobs[j].range_x);
    params.range_y   = RangeYW'(world.jobs[j].range_y);
    params.lambda    = LambdaW'(world.jobs[j].lambda);
    for (int k = 0; k < 16; k++) params.cost[k] = CostEntryW'(world.jobs[j].cost[k]);

    for (int sy = 0; sy < rows; sy++) begin
      for (int sx = 0; sx < cols; sx++) begin
        int coarse_x;
        int coarse_y;
        tok              = '0;
        tok.kind         = TokSb;
        tok.status       = ErrNone;
        tok.job          = params;
        tok.sb_x         = SbColW'(sx);
        tok.sb_y         = SbRowW'(sy);
        tok.sb_index     = SbIdxW'(sy * cols + sx);
        tok.first_in_job = (sx == 0 && sy == 0);
        tok.last_in_job  = (sx == cols - 1 && sy == rows - 1);
        tok.src_slot     = SourceSlotW'(id % 4);
        tok.partition    = PartitionW'(world.jobs[j].partition);
        tok.region_slot  = 1'($urandom_range(1));
        tok.center_a     = random_vector(100, 100);
        for (int q = 0; q < 4; q++) tok.center_b[q] = random_vector(100, 100);
        e.tok            = tok;
        e.job            = j;
        e.id             = id;

        // coarse candidates sit on the 4-pel grid inside the range
        coarse_x = world.jobs[j].cand_limit_x / 4;
        coarse_y = world.jobs[j].cand_limit_y / 4;
        e.cands[0].x = IntMvW'(4 * rand_range(-coarse_x, coarse_x));
        e.cands[0].y = IntMvW'(4 * rand_range(-coarse_y, coarse_y));
        e.cands[1].x = IntMvW'(4 * rand_range(-coarse_x, coarse_x));
        e.cands[1].y = IntMvW'(4 * rand_range(-coarse_y, coarse_y));
        e.cands[2]   = random_vector(world.jobs[j].cand_limit_x, world.jobs[j].cand_limit_y);
        e.cands[3]   = random_vector(world.jobs[j].cand_limit_x, world.jobs[j].cand_limit_y);
        e.cands[4]   = '0;
        if (world.jobs[j].cand_edges) begin
          e.cands[2].x = IntMvW'((sx % 2 == 1) ? -world.jobs[j].range_x : world.jobs[j].range_x);
          e.cands[2].y = IntMvW'((sy % 2 == 1) ? world.jobs[j].range_y : -world.jobs[j].range_y);
          e.cands[3].x = IntMvW'(-world.jobs[j].range_x);
          e.cands[3].y = IntMvW'(world.jobs[j].range_y);
        end
        if ($urandom_range(5) == 0) e.cands[1] = e.cands[0];

        // quadrant candidates, some repeating an SB candidate or each other
        for (int q = 0; q < 4; q++) begin
          e.quads[q].x = IntMvW'(4 * rand_range(-coarse_x, coarse_x));
          e.quads[q].y = IntMvW'(4 * rand_range(-coarse_y, coarse_y));
          unique case ($urandom_range(7))
            0: e.quads[q] = e.cands[0];
            1: e.quads[q] = e.cands[1];
            2: e.quads[q] = e.quads[(q + 3) % 4];
            default: ;
          endcase
        end
        if (world.jobs[j].quad_edges) begin
          e.quads[0].x = IntMvW'(world.jobs[j].range_x);
          e.quads[1].x = IntMvW'(-world.jobs[j].range_x + 2 * (sx % 2));
          e.quads[2].y = IntMvW'(world.jobs[j].range_y);
          e.quads[3].y = IntMvW'(-world.jobs[j].range_y);
        end

        // block centers on the coarse grid, some equal, some on the range
        // limits or off the grid, some on a candidate of A or Bq or near one
        for (int k = 0; k < 16; k++) begin
          int_mv_t first;
          int_mv_t second;
          int      quad;
          quad     = 2 * (k / 8) + (k % 4) / 2;
          first.x  = IntMvW'(4 * rand_range(-coarse_x, coarse_x));
          first.y  = IntMvW'(4 * rand_range(-coarse_y, coarse_y));
          second.x = IntMvW'(4 * rand_range(-coarse_x, coarse_x));
          second.y = IntMvW'(4 * rand_range(-coarse_y, coarse_y));
          unique case ($urandom_range(9))
            0: second = first;
            1: first = e.cands[$urandom_range(4)];
            2: second = e.quads[quad];
            3: begin
              first.x = IntMvW'(world.clamp(int'(e.cands[0].x) + rand_range(-5, 5),
                                            -world.jobs[j].range_x, world.jobs[j].range_x));
              first.y = IntMvW'(world.clamp(int'(e.cands[0].y) + rand_range(-5, 5),
                                            -world.jobs[j].range_y, world.jobs[j].range_y));
            end
            4: begin
              first.x = IntMvW'(($urandom_range(1) == 0 ? 4 : -4) * (world.jobs[j].range_x / 4));
              first.y = IntMvW'(($urandom_range(1) == 0 ? 4 : -4) * (world.jobs[j].range_y / 4));
            end
            5: second = random_vector(world.jobs[j].range_x, world.jobs[j].range_y);
            default: ;
          endcase
          if (world.jobs[j].frame == FrameMotion) begin
            int_mv_t moved;
            moved.x = IntMvW'(world.motion_x[j][4 * sy + k / 4][4 * sx + k % 4]);
            moved.y = IntMvW'(world.motion_y[j][4 * sy + k / 4][4 * sx + k % 4]);
            if ($urandom_range(1) == 0) first = moved;
            else second = moved;
          end
          if (coarse_x == 0 && coarse_y == 0) begin
            first  = '0;
            second = '0;
          end
          e.blocks.first[k]  = first;
          e.blocks.second[k] = second;
        end
        if (world.jobs[j].frame == FrameMotion) begin
          for (int q = 0; q < 4; q++) begin
            e.quads[q].x = IntMvW'(world.motion_x[j][4 * sy + 2 * (q / 2)][4 * sx + 2 * (q % 2)]);
            e.quads[q].y = IntMvW'(world.motion_y[j][4 * sy + 2 * (q / 2)][4 * sx + 2 * (q % 2)]);
          end
        end

        // A and every quadrant candidate at one corner of the range, or the
        // quadrant candidates one grid step inside it
        if (world.jobs[j].corners) begin
          int_mv_t corner;
          int      index;
          index    = sy * cols + sx;
          corner.x = IntMvW'((index % 2 == 0) ? world.jobs[j].range_x : -world.jobs[j].range_x);
          corner.y = IntMvW'((index % 4 < 2) ? world.jobs[j].range_y : -world.jobs[j].range_y);
          for (int k = 0; k < 5; k++) e.cands[k] = corner;
          for (int q = 0; q < 4; q++) begin
            e.quads[q] = corner;
            if (index >= 4) begin
              e.quads[q].x = corner.x - IntMvW'((index % 2 == 0) ? 4 : -4);
              e.quads[q].y = corner.y - IntMvW'((index % 4 < 2) ? 4 : -4);
            end
          end
        end

        // every SB candidate at zero, so a quadrant whose own candidate is
        // zero too has no center other than A (never in the throughput job,
        // which must scan both quadrant rows, or in the job killed in them)
        if (!is_measure(j) && j != 14 && !world.jobs[j].corners && !world.jobs[j].fixed_copy &&
            $urandom_range(7) == 0) begin
          e.cands = '0;
          for (int q = 0; q < 4; q++) begin
            if ($urandom_range(1) == 0) e.quads[q] = '0;
          end
        end
        pending.push_back(e);
        id++;
      end
    end

    // job end
    tok              = '0;
    tok.kind         = TokJobEnd;
    tok.status       = err_e'(world.jobs[j].end_status);
    tok.job          = params;
    tok.partition    = PartitionW'(world.jobs[j].partition);
    e.tok            = tok;
    e.cands          = '0;
    e.quads          = '0;
    e.blocks         = '0;
    e.job            = j;
    e.id             = id;
    pending.push_back(e);
    id++;
  endtask

  task automatic setup_job(input int j, input int session, input int seq, input int width,
                           input int height, input int range_x, input int range_y,
                           input frame_kind_e frame);
    world.jobs[j].session       = session;
    world.jobs[j].seq           = seq;
    world.jobs[j].width         = width;
    world.jobs[j].height        = height;
    world.jobs[j].range_x       = range_x;
    world.jobs[j].range_y       = range_y;
    world.jobs[j].lambda        = rand_range(0, 65535);
    for (int k = 0; k < 16; k++) world.jobs[j].cost[k] = rand_range(0, 255);
    world.jobs[j].search_en     = 1'b1;
    world.jobs[j].rect          = 1'b0;
    world.jobs[j].partition     = rand_range(0, 3);
    world.jobs[j].frame         = frame;
    world.jobs[j].cand_limit_x  = range_x;
    world.jobs[j].cand_limit_y  = range_y;
    world.jobs[j].cand_edges    = 1'b0;
    world.jobs[j].quad_edges    = 1'b0;
    world.jobs[j].corners       = 1'b0;
    world.jobs[j].fixed_copy    = 1'b0;
    world.jobs[j].win_delay     = 40;
    world.jobs[j].stall_percent = 30;
    world.jobs[j].frac_busy     = 0;
    world.jobs[j].ungated       = 1'b0;
    world.jobs[j].end_status    = int'(ErrNone);
  endtask

  // ==========================================================================
  // Kill schedule
  // ==========================================================================

  typedef struct {
    int    trigger_id;
    int    delay;
    kill_t k;
  } kill_plan_t;

  kill_plan_t kill_plans [$];
  int         kill_due [$];
  kill_t      kill_due_value [$];

  function automatic kill_t make_kill(int session, int first, int last, err_e code);
    kill_t k;
    k.session   = SessionW'(session);
    k.seq_first = JobSeqW'(first);
    k.seq_last  = JobSeqW'(last);
    k.code      = code;
    return k;
  endfunction

  // ==========================================================================
  // Reference cache, source and fractional search models
  // ==========================================================================

  typedef enum int {
    SlotFree,
    SlotCopied,
    SlotFrac
  } slot_state_e;

  slot_state_e      slot_state [2];

  // token the control stage holds, by id
  int  current_id;
  int  current_job;
  bit  window_granted;
  bit  part_released;
  int  copy_slot [int];
  bit  copy_finished [int];
  bit  block_finished [int];
  int  part_done_count [int];
  bit  pred_seen [int];

  // latency-2 read pipes
  sample_row64_t cand_pipe;
  region_rows_t  reg_pipe;
  source_rows_t  src_pipe;

  always @(posedge clk) begin
    cand_pipe    <= (rst_n && cand_rd_valid) ?
                    world.cand_row_at(current_job, int'(cand_rd.x), int'(cand_rd.y)) : '0;
    reg_pipe     <= (rst_n && reg_rd_valid) ?
                    world.region_rows_at(int'(reg_rd.slot), int'(reg_rd.region), reg_rd.pair,
                                         reg_rd.second, int'(reg_rd.block), int'(reg_rd.row)) :
                    '0;
    src_pipe     <= (rst_n && src_rd_valid) ?
                    world.source_rows_at(int'(src_rd.slot), int'(src_rd.row)) : '0;
    cand_rd_data <= cand_pipe;
    reg_rd_data  <= reg_pipe;
    src_rd_data  <= src_pipe;
  end

  // window grant after a per-job delay
  int win_wait;
  int win_delay;

  always @(posedge clk) begin
    if (!rst_n || !win_req_valid) begin
      win_wait  <= 0;
      win_ready <= 1'b0;
      win_delay <= (world.jobs[current_job].win_delay == 0) ? 0 :
                   rand_range(0, world.jobs[current_job].win_delay);
    end else begin
      win_wait  <= win_wait + 1;
      win_ready <= (win_wait >= win_delay);
    end
  end

  // Copy engine: copy_ab_done CopyCycles after the acceptance (a little later
  // at random outside the measured jobs) and copy_block_done BlockCopy
  // cycles after it. The last read of a phase comes 3 cycles before its
  // pulse. copy_abort while reads remain stops the copy at once and gives the
  // pulses still owed 1 to 3 cycles later, both in one cycle when it stops
  // the reads of A and Bq, and it is ignored after the last block read.
  copy_req_t copy_held;
  int        copy_id;
  int        copy_job;
  bit        copy_busy;
  bit        copy_ab_sent;
  bit        copy_stopped;
  int        copy_now;
  int        copy_ab_at;
  int        copy_block_at;
  int        copy_aborts;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_req_ready  <= 1'b0;
      copy_ab_done    <= 1'b0;
      copy_block_done <= 1'b0;
      copy_busy       = 1'b0;
      copy_now        = 0;
    end else begin
      bit fixed;
      copy_now++;
      fixed = world.jobs[current_job].fixed_copy;
      if (copy_req_valid && copy_req_ready) begin
        if (copy_busy) fail("copy request accepted while the engine is busy");
        copy_busy     = 1'b1;
        copy_ab_sent  = 1'b0;
        copy_stopped  = 1'b0;
        copy_held     = copy_req;
        copy_id       = current_id;
        copy_job      = current_job;
        copy_ab_at    = copy_now + CopyCycles + (fixed ? 0 : rand_range(0, 30));
        copy_block_at = copy_ab_at + BlockCopy;
      end else if (copy_busy && copy_abort && !copy_stopped && copy_now <= copy_block_at - 3) begin
        int stop;
        stop = copy_now + rand_range(1, 3);
        if (!copy_ab_sent && copy_now <= copy_ab_at - 3) begin
          copy_ab_at    = stop;
          copy_block_at = stop;
        end else begin
          copy_block_at = (!copy_ab_sent && stop < copy_ab_at) ? copy_ab_at : stop;
        end
        copy_stopped = 1'b1;
        copy_aborts++;
      end
      copy_ab_done    <= copy_busy && !copy_ab_sent && copy_now + 1 == copy_ab_at;
      copy_block_done <= copy_busy && copy_now + 1 == copy_block_at;
      if (copy_busy && !copy_ab_sent && copy_now + 1 == copy_ab_at) begin
        copy_ab_sent = 1'b1;
        if (!copy_stopped) world.copy_regions(copy_job, copy_held);
      end
      if (copy_busy && copy_now + 1 == copy_block_at) begin
        copy_busy = 1'b0;
        if (!copy_stopped) world.copy_blocks(copy_job, copy_held);
        else world.spoil_blocks(int'(copy_held.slot));
      end
      copy_req_ready <= !copy_busy && (fixed || $urandom_range(3) != 0);
    end
  end

  // fractional search readies; the slot release is scheduled by the scoreboard
  int frac_stall;
  int frac_hold_until;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_tok_ready  <= 1'b0;
      out_part_ready <= 1'b0;
    end else begin
      frac_stall     = is_measure(current_job) ? 0 : world.jobs[current_job].stall_percent;
      out_tok_ready  <= (rand_range(0, 99) >= frac_stall) && cycle >= frac_hold_until;
      out_part_ready <= (rand_range(0, 99) >= frac_stall);
    end
  end

  // ==========================================================================
  // Token driver
  // ==========================================================================

  // Like coarse search, the driver holds the next SB of a job until the
  // predictor of the one before it is written.
  entry_t in_entry;
  bit     await_pred;
  int     await_job;
  bit     offer_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_tok_valid <= 1'b0;
      await_pred   = 1'b0;
      offer_now    = 1'b1;
    end else begin
      // the upstream stage applies every kill to the tokens it still holds
      if (kill_valid) begin
        for (int k = 0; k < pending.size(); k++) begin
          pending[k].tok = killed_copy(pending[k].tok, kill);
        end
      end
      if (pred_wr_valid) await_pred = 1'b0;
      if (in_tok_valid && !in_tok_ready) begin
        if (kill_valid) begin
          in_entry.tok <= killed_copy(in_entry.tok, kill);
          in_tok       <= killed_copy(in_entry.tok, kill);
        end
      end else if (pending.size() != 0 &&
                   !(await_pred && pending[0].job == await_job && searched(pending[0].tok) &&
                     !world.jobs[await_job].ungated) &&
                   (is_measure(pending[0].job) || offer_now || $urandom_range(3) != 0)) begin
        entry_t e;
        e = pending.pop_front();
        offer_now = 1'b0;
        if (searched(e.tok)) begin
          await_pred = 1'b1;
          await_job  = e.job;
        end
        in_tok_valid <= 1'b1;
        in_tok       <= e.tok;
        in_cands     <= e.cands;
        in_quads     <= e.quads;
        in_blocks    <= e.blocks;
        in_entry     <= e;
        if (e.tok.kind == TokSb) world.fill_source_slot(e);
      end else begin
        in_tok_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int      beats_left;
  int      beats_id;
  int      beats_job;
  int      beat_index;
  int      tokens_out;
  int      results_checked;
  int      killed_out;
  int      measure_accepts [$];
  int      measure_positions;
  int      measure_sbs;
  int      frac_timer;
  int      frac_slot;
  int      kill_phase [string];
  int      state_cycles [string];
  int      measure_total;
  int      lost_tokens;
  int      b_is_a;
  int      b_repeated;
  int      split_clip;
  int      region_b;
  int      region_a_from_b;
  int      block_winners;
  int      quad_winners;
  int      rect_accepts [$];
  int      rect_codes [4];
  int      rect_invalid;
  int      rect_sbs;

  function automatic bit in_reach(offset_t difference, offset_t step, int reach);
    return difference.x + step.x <= reach && -(difference.x + step.x) <= reach &&
           difference.y + step.y <= reach && -(difference.y + step.y) <= reach;
  endfunction

  // A block pass replaces an entry only with a strictly lower key, and each
  // vector of a square scanned before it was offered with the same key, so
  // its winner lies outside those squares. The RTL therefore gives a
  // block-pass winner the code of its own pass, and this decode from the
  // differences of the block must agree.
  task automatic check_block_winner(input int id, input int p, input part_region_e got);
    part_region_e own;
    part_region_e decoded;
    int_mv_t      center;
    offset_t      step;
    int           k;
    int           n;
    own    = expected[id].took[p];
    k      = world.part_block(p);
    n      = (own == PartRegionK1) ? 1 : 0;
    center = (n == 0) ? expected[id].blocks.first[k] : expected[id].blocks.second[k];
    step.x = int'($signed(expected[id].results[p].mv.x)) / 8 - int'(center.x);
    step.y = int'($signed(expected[id].results[p].mv.y)) / 8 - int'(center.y);
    if (in_reach(expected[id].from_a[n][k], step, 4)) decoded = PartRegionA;
    else if (in_reach(expected[id].from_b[n][k], step, 4)) decoded = PartRegionB;
    else if (n == 0 || in_reach(expected[id].from_first[k], step, 1)) decoded = PartRegionK0;
    else decoded = PartRegionK1;
    if (decoded != own) begin
      fail($sformatf("token %0d partition %0d: winner of pass %0s decodes to %0s", id, p,
                     own.name(), decoded.name()));
    end
    if (got != own) begin
      fail($sformatf("token %0d partition %0d: winner of pass %0s has code %0s", id, p,
                     own.name(), got.name()));
    end
    block_winners++;
  endtask

  // The pass around A offers every vector of its square before the quadrant
  // passes, so a quadrant-pass winner must lie outside that square. The RTL
  // gives it code B without a decode.
  task automatic check_quad_winner(input int id, input int p, input part_region_e got);
    offset_t from_a;
    from_a.x = int'($signed(expected[id].results[p].mv.x)) / 8 - expected[id].ax;
    from_a.y = int'($signed(expected[id].results[p].mv.y)) / 8 - expected[id].ay;
    if (in_reach(from_a, '{0, 0}, 4)) begin
      fail($sformatf("token %0d partition %0d: quadrant-pass winner at (%0d,%0d) from A", id, p,
                     from_a.x, from_a.y));
    end
    if (got != PartRegionB) begin
      fail($sformatf("token %0d partition %0d: quadrant-pass winner has code %0s", id, p,
                     got.name()));
    end
    quad_winners++;
  endtask

  task automatic check_centers(input string where, input int id, input int_mv_t a,
                               input quad_list_t b);
    bit wrong;
    wrong = int'(a.x) != expected[id].ax || int'(a.y) != expected[id].ay;
    for (int q = 0; q < 4; q++) begin
      wrong |= int'(b[q].x) != expected[id].bx[q] || int'(b[q].y) != expected[id].by[q];
    end
    if (wrong) begin
      fail($sformatf({"token %0d %s centers A (%0d,%0d) B (%0d,%0d) (%0d,%0d) (%0d,%0d) ",
                      "(%0d,%0d), expected A (%0d,%0d) B (%0d,%0d) (%0d,%0d) (%0d,%0d) (%0d,%0d)"},
                     id, where, int'(a.x), int'(a.y), int'(b[0].x), int'(b[0].y), int'(b[1].x),
                     int'(b[1].y), int'(b[2].x), int'(b[2].y), int'(b[3].x), int'(b[3].y),
                     expected[id].ax, expected[id].ay, expected[id].bx[0], expected[id].by[0],
                     expected[id].bx[1], expected[id].by[1], expected[id].bx[2],
                     expected[id].by[2], expected[id].bx[3], expected[id].by[3]));
    end
  endtask
  int      accept_kill_id;
  kill_t   accept_kill;
  bit      accept_kill_now;
  int      quad_kill_id;
  kill_t   quad_kill;
  int      accept_kills;
  int      wait_kill_id;
  kill_t   wait_kill;
  int      scan_kill_id;
  kill_t   scan_kill;

  // copy handshakes and block reads, per token id
  bit      tb_copy_open;
  int      tb_copy_id;
  bit      copy_req_seen;
  int      token_in_cycle [int];
  int      copy_accept_cycle [int];
  int      ab_done_cycle [int];
  int      block_done_cycle [int];
  int      last_search_read [int];
  int      first_block_read [int];
  int      block_reads [int];
  int      abort_cycles [int];
  int      kill_cycle [int];
  int      release_due [int];
  int      wait_total;
  int      wait_max;
  int      wait_count;
  int      release_max;
  int      block_clipped;
  int      block_same;
  int      region_k0;
  int      region_k1;
  int      block_tie;
  string   wait_report [$];

  // kill sweep: the probe's event cycles from its token accept, then one
  // kill per sweep job at an offset from one event
  int      probe_offset [3];
  int      probe_id;
  int      part_done_at [int];
  int      sweep_event [int];
  int      sweep_offset [int];
  string   event_names [3] = '{"request acceptance", "copy_ab_done", "copy_block_done"};

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid        <= 1'b0;
      region_free_valid <= 1'b0;
      region_free       <= 1'b0;
      // a reset drops every token in the unit and the one offered to it
      lost_tokens += inflight.size() + int'(in_tok_valid);
      inflight.delete();
      beats_left  = 0;
      frac_timer  = 0;
      current_id  = -1;
      slot_state  = '{SlotFree, SlotFree};
      tb_copy_open = 1'b0;
      copy_req_seen = 1'b0;
      release_due.delete();
    end else begin
      bit copy_killed;
      cycle++;

      // The copy runs from its acceptance to copy_block_done_i, and the abort
      // is high exactly while its token is killed within that span.
      copy_killed = 1'b0;
      if (tb_copy_open) begin
        int at;
        at = -1;
        foreach (inflight[k]) if (inflight[k].id == tb_copy_id) at = k;
        if (at < 0) fail($sformatf("token %0d left before copy_block_done", tb_copy_id));
        copy_killed = inflight[at].tok.kill || (kill_valid && kill_hits(inflight[at].tok, kill));
      end
      if (copy_abort != (tb_copy_open && copy_killed && !copy_block_done)) begin
        fail($sformatf("copy_abort %0d with copy %0s, token %0s, copy_block_done %0d", copy_abort,
                       tb_copy_open ? "running" : "idle", copy_killed ? "killed" : "live",
                       copy_block_done));
      end
      if (copy_abort) abort_cycles[tb_copy_id]++;
      if (u_dut.handoff_fire && tb_copy_open) fail("handoff of a token whose copy runs");
      if (copy_ab_done) begin
        if (!tb_copy_open || ab_done_cycle.exists(tb_copy_id)) fail("copy_ab_done unexpected");
        ab_done_cycle[tb_copy_id] = cycle;
        copy_finished[tb_copy_id] = 1'b1;
      end
      if (copy_block_done) begin
        if (!tb_copy_open || !ab_done_cycle.exists(tb_copy_id)) fail("copy_block_done unexpected");
        block_done_cycle[tb_copy_id] = cycle;
        block_finished[tb_copy_id]   = 1'b1;
        tb_copy_open = 1'b0;
        if (tb_copy_id == probe_id) probe_offset[2] = cycle - token_in_cycle[tb_copy_id];
      end
      if (copy_req_valid && !copy_req_seen && inflight[$].tok.kill) begin
        fail("copy request raised for a killed token");
      end
      copy_req_seen = copy_req_valid && !copy_req_ready;

      // where the throughput job spends its cycles
      if (current_job == MeasureJob && measure_accepts.size() < measure_total) begin
        state_cycles[u_dut.state_q.name()]++;
      end

      // partition release
      if (part_done_valid) begin
        if (current_id < 0) fail("part_done with no token held");
        if (part_done != inflight[$].tok.partition) fail("part_done names the wrong partition");
        part_done_count[current_id]++;
        part_done_at[current_id] = cycle;
        part_released = 1'b1;
        if (part_done_count[current_id] > 1) begin
          fail($sformatf("token %0d released twice", current_id));
        end
        if (copy_slot.exists(current_id) &&
            (!block_done_cycle.exists(current_id) || block_done_cycle[current_id] != cycle - 1)) begin
          fail("part_done of a copied token other than in the cycle after copy_block_done");
        end
        if (release_due.exists(current_id)) begin
          if (cycle - kill_cycle[current_id] > release_max) begin
            release_max = cycle - kill_cycle[current_id];
          end
          release_due.delete(current_id);
        end
      end
      foreach (release_due[id]) begin
        if (cycle > release_due[id]) begin
          fail($sformatf("token %0d: no part_done within 8 cycles of a kill during its copy", id));
        end
      end

      // window and reads against the token held
      if (win_req_valid) begin
        if (inflight[$].tok.kill) fail("win_req for a killed token");
        if (win_req.partition != inflight[$].tok.partition ||
            win_req.session != inflight[$].tok.job.session ||
            win_req.job_seq != inflight[$].tok.job.job_seq ||
            win_req.sb_x != inflight[$].tok.sb_x || win_req.sb_y != inflight[$].tok.sb_y) begin
          fail("win_req fields differ from the token");
        end
        if (win_ready) window_granted = 1'b1;
      end
      if (cand_rd_valid) begin
        if (!window_granted) fail("cand_rd before win_ready");
        if (part_released) fail("cand_rd after part_done");
        if (cand_rd.partition != inflight[$].tok.partition) fail("cand_rd partition");
      end
      if (src_rd_valid && src_rd.slot != inflight[$].tok.src_slot) fail("src_rd slot");
      if (reg_rd_valid) begin
        if (!copy_slot.exists(current_id) || !copy_finished[current_id]) begin
          fail("reg_rd before the region copy finished");
        end
        if (reg_rd.slot != 1'(copy_slot[current_id])) fail("reg_rd slot");
        if (reg_rd.region == RegionKRow) begin
          if (!block_finished.exists(current_id) || block_done_cycle[current_id] >= cycle) begin
            fail("block read before copy_block_done");
          end
          if (reg_rd.pair || reg_rd.block[1:0] != 2'b00) fail("block read fields");
          if (int'(reg_rd.row) > BlockRegionSize - 4) fail("block read row past 22");
          if (!first_block_read.exists(current_id)) begin
            int later;
            first_block_read[current_id] = cycle;
            later = last_search_read[current_id] > block_done_cycle[current_id] ?
                    last_search_read[current_id] : block_done_cycle[current_id];
            if (cycle != later + 1) begin
              fail($sformatf({"token %0d: first block read in cycle %0d, last search read %0d, ",
                              "copy_block_done %0d"}, current_id, cycle,
                             last_search_read[current_id], block_done_cycle[current_id]));
            end
          end
          block_reads[current_id]++;
        end else if (reg_rd.region == RegionA) begin
          if (reg_rd.pair) fail("pair read of region A");
          if (int'(reg_rd.row) + 3 >= RegionSize) fail("reg_rd row past region A");
        end else begin
          if (!reg_rd.pair || !(reg_rd.region inside {RegionB0, RegionB2})) begin
            fail("quadrant read other than a pair read of B0 or B2");
          end
          if (int'(reg_rd.row) + 3 >= QuadRegionSize) fail("reg_rd row past a region B");
        end
        if (reg_rd.region != RegionKRow) begin
          if (first_block_read.exists(current_id)) fail("search read after a block read");
          last_search_read[current_id] = cycle;
        end
      end

      // region copy
      if (copy_req_valid && copy_req_ready) begin
        if (copy_slot.exists(current_id)) fail("second copy for one token");
        if (slot_state[copy_req.slot] != SlotFree) begin
          fail($sformatf("copy into busy slot %0d", copy_req.slot));
        end
        if (copy_req.partition != inflight[$].tok.partition) fail("copy partition");
        if (copy_req.sb_x != inflight[$].tok.sb_x || copy_req.sb_y != inflight[$].tok.sb_y ||
            copy_req.width != inflight[$].tok.job.width ||
            copy_req.height != inflight[$].tok.job.height) begin
          fail("copy_req geometry");
        end
        if (!inflight[$].tok.kill) begin
          check_centers("copy_req", current_id, copy_req.center_a, copy_req.center_b);
        end
        if (copy_req.blocks != inflight[$].blocks) fail("copy_req block centers");
        copy_slot[current_id]         = int'(copy_req.slot);
        copy_finished[current_id]     = 1'b0;
        block_finished[current_id]    = 1'b0;
        copy_accept_cycle[current_id] = cycle;
        slot_state[copy_req.slot]     = SlotCopied;
        tb_copy_open                  = 1'b1;
        tb_copy_id                    = current_id;
        if (current_id == probe_id) begin
          probe_offset[0] = cycle - token_in_cycle[current_id];
        end
      end
      if (copy_ab_done && tb_copy_id == probe_id) begin
        probe_offset[1] = cycle - token_in_cycle[tb_copy_id];
      end

      // slot release by fractional search
      if (region_free_valid) begin
        if (slot_state[region_free] != SlotFrac) fail("region_free for a slot frac does not hold");
        slot_state[region_free] = SlotFree;
      end
      region_free_valid <= 1'b0;
      if (frac_timer == 1) begin
        region_free_valid <= 1'b1;
        region_free       <= 1'(frac_slot);
      end
      if (frac_timer > 0) frac_timer--;

      // predictor write
      if (pred_wr_valid) begin
        if (current_id < 0 || !searched(inflight[$].tok)) fail("pred_wr for a token not searched");
        if (pred_wr.session != inflight[$].tok.job.session ||
            pred_wr.job_seq != inflight[$].tok.job.job_seq ||
            pred_wr.sb_x != inflight[$].tok.sb_x || pred_wr.sb_y != inflight[$].tok.sb_y) begin
          fail("pred_wr fields");
        end
        if (MvW'(pred_wr.mv.x) <<< 3 != expected[current_id].results[0].mv.x ||
            MvW'(pred_wr.mv.y) <<< 3 != expected[current_id].results[0].mv.y) begin
          fail($sformatf("pred_wr vector (%0d,%0d), expected (%0d,%0d) eighth pel",
                         int'($signed(pred_wr.mv.x)), int'($signed(pred_wr.mv.y)),
                         int'($signed(expected[current_id].results[0].mv.x)),
                         int'($signed(expected[current_id].results[0].mv.y))));
        end
        pred_seen[current_id] = 1'b1;
      end

      // partition beats
      if (out_part_valid && out_part_ready) begin
        if (beats_left == 0) fail("partition beat with no token");
        if (expected[beats_id].results[beat_index].valid &&
            expected[beats_id].took[beat_index] inside {PartRegionK0, PartRegionK1}) begin
          check_block_winner(beats_id, beat_index, out_part.region);
        end
        if (expected[beats_id].results[beat_index].valid &&
            expected[beats_id].took[beat_index] == PartRegionB) begin
          check_quad_winner(beats_id, beat_index, out_part.region);
        end
        if (out_part != expected[beats_id].results[beat_index]) begin
          fail($sformatf({"token %0d partition %0d: got v%0d r%0d (%0d,%0d) sad %0d, ",
                          "expected v%0d r%0d (%0d,%0d) sad %0d"},
                         beats_id, beat_index, out_part.valid, int'(out_part.region),
                         int'($signed(out_part.mv.x)), int'($signed(out_part.mv.y)), out_part.sad,
                         expected[beats_id].results[beat_index].valid,
                         int'(expected[beats_id].results[beat_index].region),
                         int'($signed(expected[beats_id].results[beat_index].mv.x)),
                         int'($signed(expected[beats_id].results[beat_index].mv.y)),
                         expected[beats_id].results[beat_index].sad));
        end
        beat_index++;
        beats_left--;
        results_checked++;
        if (beats_left == 0) begin
          frac_slot       = copy_slot[beats_id];
          frac_timer      = rand_range(1, 40);
          frac_hold_until = cycle + world.jobs[beats_job].frac_busy;
        end
      end

      // token out
      if (out_tok_valid && out_tok_ready) begin
        entry_t    e;
        sb_token_t got;
        sb_token_t want;
        if (inflight.size() == 0) fail("token out with none in flight");
        if (beats_left != 0) fail("token out before the last beat");
        e    = inflight.pop_front();
        got  = out_tok;
        want = e.tok;
        if (want.kind == TokSb && want.job.search_en && copy_slot.exists(e.id)) begin
          if (!want.kill) begin
            if (int'(got.region_slot) != copy_slot[e.id]) fail("token region_slot");
            check_centers("token", e.id, got.center_a, got.center_b);
            if (!pred_seen.exists(e.id)) fail("token sent before its pred_wr");
            slot_state[copy_slot[e.id]] = SlotFrac;
          end
          got.region_slot = want.region_slot;
          got.center_a    = want.center_a;
          got.center_b    = want.center_b;
        end
        if (got != want) begin
          fail($sformatf("token %0d differs: kill %0d/%0d status %0d/%0d kind %0d/%0d", e.id,
                         out_tok.kill, want.kill, out_tok.status, want.status, out_tok.kind,
                         want.kind));
        end
        if (want.kind == TokSb && part_done_count[e.id] != 1) begin
          fail($sformatf("token %0d left with %0d partition releases", e.id,
                         part_done_count[e.id]));
        end
        if (copy_slot.exists(e.id) && !block_finished[e.id]) begin
          fail($sformatf("token %0d left before copy_block_done", e.id));
        end
        if (searched(want)) begin
          int block_wait;
          if (!expected.exists(e.id)) fail("no expected results");
          if (out_blocks != e.blocks) fail($sformatf("token %0d out_blocks differ", e.id));
          if (!block_reads.exists(e.id) || block_reads[e.id] != BlockScan) begin
            fail($sformatf("token %0d made %0d block reads", e.id,
                           block_reads.exists(e.id) ? block_reads[e.id] : 0));
          end
          block_wait = first_block_read[e.id] - last_search_read[e.id] - 1;
          wait_total += block_wait;
          wait_count++;
          if (block_wait > wait_max) wait_max = block_wait;
          wait_report.push_back($sformatf(
              "intref: job %0d SB (%0d,%0d) range %0dx%0d, A (%0d,%0d), last search read %0d after copy_ab_done, block wait %0d",
              e.job, int'(want.sb_x), int'(want.sb_y), world.jobs[e.job].range_x,
              world.jobs[e.job].range_y, expected[e.id].ax, expected[e.id].ay,
              last_search_read[e.id] - ab_done_cycle[e.id], block_wait));
          beats_left = want.job.rect ? RectParts : Parts;
          if (want.job.rect) begin
            for (int c = 0; c < 4; c++) rect_codes[c] += expected[e.id].rect_codes[c];
            rect_invalid += expected[e.id].rect_invalid;
            rect_sbs++;
          end
          beat_index = 0;
          beats_id   = e.id;
          beats_job  = e.job;
        end else if (want.kill) begin
          killed_out++;
        end
        tokens_out++;
        last_progress = cycle;
      end

      // kills reach every token still held, then a copied slot is no longer owed
      if (kill_valid) begin
        for (int k = 0; k < inflight.size(); k++) begin
          if (searched(inflight[k].tok) && kill_hits(inflight[k].tok, kill)) begin
            if (inflight[k].id == current_id && u_dut.state_q != u_dut.StIdle) begin
              string phase;
              phase = u_dut.state_q.name();
              if (u_dut.state_q == u_dut.StSearch && u_dut.pass_q) phase = "quadrant rows";
              if (u_dut.state_q == u_dut.StBlock) begin
                phase = u_dut.copy_open_q ? "block wait" : "block scan";
              end
              kill_phase[phase]++;
            end else begin
              kill_phase["output"]++;
            end
          end
          if (inflight[k].tok.kind == TokSb && !inflight[k].tok.kill &&
              kill_hits(inflight[k].tok, kill) && !kill_cycle.exists(inflight[k].id)) begin
            kill_cycle[inflight[k].id] = cycle;
            if (tb_copy_open && inflight[k].id == tb_copy_id) release_due[tb_copy_id] = cycle + 8;
          end
        end
        for (int k = 0; k < inflight.size(); k++) begin
          bit was_searched;
          was_searched = searched(inflight[k].tok);
          inflight[k].tok = killed_copy(inflight[k].tok, kill);
          if (was_searched && !searched(inflight[k].tok) && copy_slot.exists(inflight[k].id)) begin
            slot_state[copy_slot[inflight[k].id]] = SlotFree;
          end
        end
      end

      // token in
      if (in_tok_valid && in_tok_ready) begin
        entry_t e;
        e = in_entry;
        if (in_tok != e.tok) fail("driver token mismatch");
        if (tb_copy_open) fail("token accepted while the copy of the one before runs");
        if (kill_valid) e.tok = killed_copy(e.tok, kill);
        token_in_cycle[e.id] = cycle;
        inflight.push_back(e);
        current_id     = e.id;
        current_job    = e.job;
        window_granted = 1'b0;
        part_released  = 1'b0;
        part_done_count[e.id] = 0;
        if (searched(e.tok)) begin
          expected[e.id] = world.compute_expected(e);
          b_is_a          += expected[e.id].b_is_a;
          b_repeated      += expected[e.id].b_repeated;
          split_clip      += expected[e.id].split_clip;
          region_b        += expected[e.id].region_b;
          region_a_from_b += expected[e.id].region_a_from_b;
          block_clipped   += expected[e.id].block_clipped;
          block_same      += expected[e.id].block_same;
          region_k0       += expected[e.id].region_k0;
          region_k1       += expected[e.id].region_k1;
          block_tie       += expected[e.id].block_tie;
        end
        if (sweep_event.exists(e.id)) begin
          if (probe_offset[sweep_event[e.id]] < 0) fail("the probe SB gave no copy timing");
          kill_due.push_back(cycle + probe_offset[sweep_event[e.id]] + sweep_offset[e.id] - 1);
          kill_due_value.push_back(make_kill(world.jobs[e.job].session, world.jobs[e.job].seq,
                                             world.jobs[e.job].seq, ErrAborted));
        end
        if (e.job == MeasureJob && e.tok.kind == TokSb) begin
          measure_accepts.push_back(cycle);
          measure_positions += expected[e.id].positions;
          measure_sbs++;
        end
        if (e.job == MeasureRectJob && e.tok.kind == TokSb) rect_accepts.push_back(cycle);
        foreach (kill_plans[p]) begin
          if (kill_plans[p].trigger_id == e.id) begin
            kill_due.push_back(cycle + kill_plans[p].delay);
            kill_due_value.push_back(kill_plans[p].k);
          end
        end
      end

      // kill broadcast, one of them timed to land with a token accept and
      // one in the quadrant rows
      kill_valid <= 1'b0;
      accept_kill_now = in_tok_valid && !in_tok_ready && u_dut.handoff_fire &&
                        in_entry.id == accept_kill_id;
      if (accept_kill_now) begin
        kill_valid     <= 1'b1;
        kill           <= accept_kill;
        accept_kill_id = -1;
        accept_kills++;
      end else if (current_id == quad_kill_id && u_dut.state_q == u_dut.StSearch &&
                   u_dut.pass_q) begin
        kill_valid   <= 1'b1;
        kill         <= quad_kill;
        quad_kill_id = -1;
        accept_kill_now = 1'b1;
      end else if (current_id == wait_kill_id && u_dut.state_q == u_dut.StBlock &&
                   u_dut.copy_open_q && cycle > last_search_read[current_id] + 100) begin
        kill_valid   <= 1'b1;
        kill         <= wait_kill;
        wait_kill_id = -1;
        accept_kill_now = 1'b1;
      end else if (current_id == scan_kill_id && block_reads.exists(current_id) &&
                   block_reads[current_id] == 150) begin
        kill_valid   <= 1'b1;
        kill         <= scan_kill;
        scan_kill_id = -1;
        accept_kill_now = 1'b1;
      end
      for (int k = 0; k < kill_due.size() && !accept_kill_now; k++) begin
        if (kill_due[k] <= cycle) begin
          kill_valid <= 1'b1;
          kill       <= kill_due_value[k];
          kill_due.delete(k);
          kill_due_value.delete(k);
          accept_kill_now = 1'b1;
          break;
        end
      end
      if (!accept_kill_now && kill_due.size() == 0 && $urandom_range(2000) == 0) begin
        kill_valid <= 1'b1;
        kill       <= make_kill(30, rand_range(0, 255), rand_range(0, 255), ErrAborted);
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin : watchdog
    #(2 * Watchdog);
    fail("watchdog expired");
  end

  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > StallLimit) fail("no token left the unit for too long");
  end

  initial begin : main
    int id;
    int total_tokens;
    // window wait, check, copy, search around A, quadrant rows (taken when
    // they start), output hold
    automatic int kill_delays [6] = '{1, 150, 620, 1100, 0, 4500};
    automatic string required_phases [8] = '{"StWindow", "StCheck", "StCopy", "StSearch",
                                             "quadrant rows", "block wait", "block scan",
                                             "output"};
    automatic int rect_jobs [16] = '{0, 2, 3, 5, 6, 8, 12, 15, 16, 17, MotionJob, CornerJob,
                                     ScanKillJob, SweepFirst + 1, SweepFirst + 8, MeasureRectJob};
    real clear_period;
    real rect_period;

    rst_n           = 1'b0;
    kill_valid      = 1'b0;
    kill            = '0;
    in_tok_valid    = 1'b0;
    in_tok          = '0;
    in_cands        = '0;
    in_quads        = '0;
    cycle           = 0;
    last_progress   = 0;
    current_id      = -1;
    current_job     = 0;
    beats_left      = 0;
    frac_timer      = 0;
    frac_hold_until = 0;
    tokens_out      = 0;
    results_checked = 0;
    killed_out      = 0;
    measure_sbs     = 0;
    measure_positions = 0;
    lost_tokens     = 0;
    b_is_a          = 0;
    b_repeated      = 0;
    split_clip      = 0;
    region_b        = 0;
    region_a_from_b = 0;
    block_winners   = 0;
    quad_winners    = 0;
    accept_kill_id  = -1;
    quad_kill_id    = -1;
    wait_kill_id    = -1;
    scan_kill_id    = -1;
    probe_id        = -1;
    in_blocks       = '0;
    tb_copy_open    = 1'b0;
    wait_total      = 0;
    wait_max        = 0;
    wait_count      = 0;
    release_max     = 0;
    block_clipped   = 0;
    block_same      = 0;
    region_k0       = 0;
    region_k1       = 0;
    block_tie       = 0;
    copy_aborts     = 0;
    probe_offset    = '{-1000, -1000, -1000};
    accept_kills    = 0;
    slot_state      = '{SlotFree, SlotFree};
    rect_codes      = '{0, 0, 0, 0};
    rect_invalid    = 0;
    rect_sbs        = 0;

    // 0: moving content, full range, partial SBs on the right and bottom
    setup_job(0, 3, 10, 200, 136, 64, 32, FrameShifted);
    // 1: flat frame, every SAD ties
    setup_job(1, 3, 11, 64, 64, 64, 32, FrameFlat);
    // 2: repeated pattern with a zero cost table, ties go to raster order
    setup_job(2, 5, 200, 128, 72, 20, 12, FramePattern);
    world.jobs[2].lambda = 0;
    for (int k = 0; k < 16; k++) world.jobs[2].cost[k] = 0;
    // 3: narrow range with predictors on its limits
    setup_job(3, 5, 201, 100, 40, 3, 2, FrameNoise);
    world.jobs[3].cand_edges = 1'b1;
    world.jobs[2].quad_edges = 1'b1;
    // 4: search disabled
    setup_job(4, 7, 255, 150, 70, 16, 8, FrameNoise);
    world.jobs[4].search_en = 1'b0;
    // 5: killed in mid-job by a range that wraps
    setup_job(5, 7, 0, 192, 128, 32, 16, FrameSmooth);
    // 6: the smallest frame
    setup_job(6, 1, 50, 16, 16, 10, 5, FrameNoise);
    world.jobs[6].end_status = int'(ErrBadDescriptor);
    // 7: throughput at full range with both windows inside it
    setup_job(7, 1, 51, 256, 128, 64, 32, FrameSmooth);
    world.jobs[7].cand_limit_x = 40;
    world.jobs[7].cand_limit_y = 20;
    world.jobs[7].win_delay    = 0;
    // 8: random size and range, killed twice
    setup_job(8, 2, 9, rand_range(65, 300), rand_range(65, 190), rand_range(4, 64),
              rand_range(4, 32), FrameNoise);
    // 9: repeated pattern with costs, mid-size
    setup_job(9, 2, 10, 90, 100, 8, 8, FramePattern);

    // 10 to 15: two SBs each, the second killed at a different point
    for (int j = 10; j < 16; j++) begin
      setup_job(j, 4, 20 + j, 128, 64, 6, 3, FrameNoise);
      world.jobs[j].stall_percent = 70;
    end
    // the second SB of job 15 waits in the output stage while frac is busy
    world.jobs[15].frac_busy = 6000;
    // 16: a single position, so both centers are the zero vector
    setup_job(16, 6, 77, 70, 20, 0, 0, FrameNoise);
    // 17: a range one pel wide
    setup_job(17, 6, 78, 80, 100, 1, 0, FrameSmooth);
    // 18: the second SB waits at the input and is killed as it is taken
    setup_job(18, 6, 79, 128, 64, 8, 4, FrameNoise);
    world.jobs[18].ungated = 1'b1;
    // 19: moving quadrants with one block of each on its own vector
    setup_job(MotionJob, 8, 40, 192, 128, 32, 16, FrameMotion);
    // 20: A and the quadrant candidates at the corners of the full range
    setup_job(CornerJob, 8, 41, 256, 128, 64, 32, FrameSmooth);
    world.jobs[CornerJob].corners = 1'b1;
    world.jobs[CornerJob].fixed_copy = 1'b1;
    // 21: range 0, the second SB killed while its block scans wait
    setup_job(WaitKillJob, 10, 60, 128, 64, 0, 0, FrameNoise);
    // 22: the second SB killed in its block scans
    setup_job(ScanKillJob, 10, 61, 128, 64, 12, 6, FrameNoise);
    // 23 to 44: the probe, then one SB per kill of the sweep, on fixed timing
    for (int j = ProbeJob; j < SweepFirst + SweepCases; j++) begin
      setup_job(j, 9, 100 + j, 64, 64, 8, 4, FrameNoise);
      world.jobs[j].fixed_copy    = 1'b1;
      world.jobs[j].win_delay     = 0;
      world.jobs[j].stall_percent = 0;
    end
    world.jobs[MeasureJob].fixed_copy = 1'b1;
    // 45: throughput of a RECT job, set up as job 7
    setup_job(MeasureRectJob, 1, 52, 256, 128, 64, 32, FrameSmooth);
    world.jobs[MeasureRectJob].cand_limit_x = 40;
    world.jobs[MeasureRectJob].cand_limit_y = 20;
    world.jobs[MeasureRectJob].win_delay    = 0;
    world.jobs[MeasureRectJob].fixed_copy   = 1'b1;

    // RECT jobs among the others: partial SBs, ties, small and zero ranges,
    // kills, a held output stage, moving blocks and corners
    foreach (rect_jobs[k]) world.jobs[rect_jobs[k]].rect = 1'b1;

    for (int j = 0; j < NumJobs; j++) world.fill_frames(j);

    id = 0;
    for (int j = 0; j < NumJobs; j++) begin
      int first_id;
      first_id = id;
      make_tokens(j, id);
      if (j == MeasureJob) measure_total = id - first_id - 1;
      if (j == 5) begin
        kill_plans.push_back('{first_id + 2, 700, make_kill(7, 255, 3, ErrReadError)});
      end
      if (j == 8) begin
        kill_plans.push_back('{first_id, 5, make_kill(2, 9, 9, ErrAborted)});
        kill_plans.push_back('{first_id + 1, 250, make_kill(2, 8, 8, ErrAborted)});
      end
      if (j == 14) begin
        quad_kill_id = first_id + 1;
        quad_kill    = make_kill(4, 20 + j, 20 + j, ErrReadError);
      end else if (j >= 10) begin
        kill_plans.push_back('{first_id + 1, kill_delays[j - 10],
                               make_kill(4, 20 + j, 20 + j, ErrReadError)});
      end
      if (j == 18) begin
        accept_kill_id = first_id + 1;
        accept_kill    = make_kill(6, 79, 79, ErrAborted);
      end
      if (j == WaitKillJob) begin
        wait_kill_id = first_id + 1;
        wait_kill    = make_kill(10, 60, 60, ErrReadError);
      end
      if (j == ScanKillJob) begin
        scan_kill_id = first_id + 1;
        scan_kill    = make_kill(10, 61, 61, ErrAborted);
      end
      if (j == ProbeJob) probe_id = first_id;
      if (j >= SweepFirst && j < SweepFirst + SweepCases) begin
        sweep_event[first_id]  = (j - SweepFirst) / 7;
        sweep_offset[first_id] = (j - SweepFirst) % 7 - 3;
      end
      if (j == 9) begin
        // a kill for an older job of the same session leaves this one alone
        kill_plans.push_back('{first_id, 100, make_kill(2, 200, 8, ErrAborted)});
        kill_plans.push_back('{first_id + 1, 2000, make_kill(2, 10, 12, ErrWindowFault)});
      end
    end
    total_tokens = id;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // reset in mid-traffic, then a token in the first cycle after it
    wait (cycle == ResetCycle);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    wait (tokens_out + lost_tokens == total_tokens && beats_left == 0);
    repeat (50) @(posedge clk);

    if (out_tok_valid || out_part_valid) fail("output still valid after the last token");
    if (measure_sbs < 2) fail("throughput job did not run");
    if (lost_tokens == 0) fail("the reset in mid-traffic dropped no token");
    $display("intref: quadrants with Bq = A %0d, Bq repeated in its list %0d, offsets clipped for one quadrant only %0d, region B results %0d, region A results from a square of Bq %0d",
             b_is_a, b_repeated, split_clip, region_b, region_a_from_b);
    if (b_is_a == 0) fail("no quadrant had Bq = A");
    if (b_repeated == 0) fail("no Bq was repeated in its list");
    if (split_clip == 0) fail("no offset was in range for one quadrant only");
    if (region_b == 0 || region_a_from_b == 0) fail("region bit not reached both ways");
    if (accept_kills == 0) fail("no kill landed with a token accept");
    $display("intref: tokens %0d, results checked %0d, killed tokens %0d, lost to reset %0d",
             tokens_out, results_checked, killed_out, lost_tokens);
    clear_period = real'(measure_accepts[$] - measure_accepts[0]) /
                   real'(measure_accepts.size() - 1);
    $display("intref: throughput job %0d SBs, %0d positions, %0.1f cycles per SB",
             measure_sbs, measure_positions, clear_period);
    if (rect_accepts.size() < 2) fail("RECT throughput job did not run");
    rect_period = real'(rect_accepts[$] - rect_accepts[0]) / real'(rect_accepts.size() - 1);
    $display("intref: RECT throughput job %0d SBs, %0.1f cycles per SB", rect_accepts.size(),
             rect_period);
    if (rect_period != clear_period) fail("a RECT SB takes other cycles than a RECT-clear SB");
    $display("intref: RECT SBs %0d, rectangle results of code A %0d, B %0d, K0 %0d, K1 %0d, outside the frame %0d",
             rect_sbs, rect_codes[0], rect_codes[1], rect_codes[2], rect_codes[3], rect_invalid);
    if (rect_codes[0] == 0 || rect_codes[1] == 0 || rect_codes[2] == 0 || rect_codes[3] == 0) begin
      fail("rectangle region codes not all reached");
    end
    if (rect_invalid == 0) fail("no rectangle lay outside the frame");
    foreach (state_cycles[name]) begin
      $display("intref: throughput job, %s %0.1f cycles per SB", name,
               real'(state_cycles[name]) / real'(measure_accepts.size() - 1));
    end
    $display("intref: blocks with K1 = K0 %0d, block positions outside the range %0d",
             block_same, block_clipped);
    $display("intref: results of code K0 %0d, K1 %0d, code A or B inside a block square %0d",
             region_k0, region_k1, block_tie);
    if (block_same == 0) fail("no block had K1 = K0");
    if (block_clipped == 0) fail("no block square was clipped by the range");
    if (region_k0 == 0 || region_k1 == 0) fail("region codes K0 and K1 not both reached");
    if (block_tie == 0) fail("no block vector tied with a vector of A or Bq");
    $display("intref: block-pass winners checked against their pass %0d", block_winners);
    if (block_winners == 0) fail("no block-pass winner was checked");
    $display("intref: quadrant-pass winners outside the square of A with code B %0d",
             quad_winners);
    if (quad_winners == 0) fail("no quadrant-pass winner was checked");
    $display("intref: block wait over %0d SBs, total %0d cycles, maximum %0d, mean %0.1f",
             wait_count, wait_total, wait_max, real'(wait_total) / real'(wait_count));
    foreach (wait_report[k]) $display("%s", wait_report[k]);
    $display("intref: copies stopped by copy_abort %0d, longest kill to part_done in a copy %0d cycles",
             copy_aborts, release_max);
    foreach (sweep_event[sweep_id]) begin
      int predicted;
      int offset;
      string outcome;
      predicted = token_in_cycle[sweep_id] + probe_offset[sweep_event[sweep_id]];
      if (!kill_cycle.exists(sweep_id)) fail($sformatf("sweep token %0d was not killed", sweep_id));
      offset = kill_cycle[sweep_id] - predicted;
      if (offset != sweep_offset[sweep_id]) begin
        fail($sformatf("sweep token %0d killed at %0d from %s, planned %0d", sweep_id, offset,
                       event_names[sweep_event[sweep_id]], sweep_offset[sweep_id]));
      end
      if (sweep_event[sweep_id] == 0 && (sweep_offset[sweep_id] < 0) == copy_accept_cycle.exists(sweep_id)) begin
        fail($sformatf("sweep token %0d: copy request %0s", sweep_id,
                       copy_accept_cycle.exists(sweep_id) ? "accepted after the kill" : "not accepted"));
      end
      if (sweep_event[sweep_id] == 1 && sweep_offset[sweep_id] >= -2 && ab_done_cycle[sweep_id] != predicted) begin
        fail($sformatf("sweep token %0d: copy_ab_done moved", sweep_id));
      end
      if (sweep_event[sweep_id] == 2 && sweep_offset[sweep_id] >= -2 && block_done_cycle[sweep_id] != predicted) begin
        fail($sformatf("sweep token %0d: copy_block_done moved", sweep_id));
      end
      if (sweep_event[sweep_id] == 2 && sweep_offset[sweep_id] >= 0 && abort_cycles.exists(sweep_id)) begin
        fail($sformatf("sweep token %0d: copy_abort after copy_block_done", sweep_id));
      end
      if (copy_accept_cycle.exists(sweep_id)) begin
        outcome = $sformatf({"accepted, copy_abort %0d cycles, copy_ab_done %0d and ",
                             "copy_block_done %0d cycles after the kill"},
                            abort_cycles.exists(sweep_id) ? abort_cycles[sweep_id] : 0,
                            ab_done_cycle[sweep_id] - kill_cycle[sweep_id], block_done_cycle[sweep_id] - kill_cycle[sweep_id]);
      end else begin
        outcome = "no copy request";
      end
      $display("intref: kill at %s %0d: %s, part_done %0d cycles after the kill",
               event_names[sweep_event[sweep_id]], sweep_offset[sweep_id], outcome,
               part_done_at[sweep_id] - kill_cycle[sweep_id]);
    end
    foreach (kill_phase[name]) $display("intref: kills landing in %s: %0d", name, kill_phase[name]);
    foreach (required_phases[k]) begin
      if (!kill_phase.exists(required_phases[k])) fail({"no kill landed in ", required_phases[k]});
    end
    $display("PASS tb_mme_intref cycles=%0d", cycle);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
