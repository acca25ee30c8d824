// ============================================================================
// tb_mme_coarse.sv : coarse search unit testbench
// ============================================================================

// The models keep their state in blocking assignments inside clocked
// processes (BLKSEQ), integer arithmetic mixes widths on purpose (WIDTH*), and
// helpers take whole tokens of which they read a few fields (UNUSEDSIGNAL).
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
module tb_mme_coarse;

  import mme_pkg::*;

  // ==========================================================================
  // Test parameters
  // ==========================================================================

  localparam longint WatchdogCycles = 1_500_000;
  localparam int     ReadLatencyMin = 6;
  localparam int     ReadLatencyMax = 200;
  localparam int     KillDelayMax   = 40;
  localparam int     LineJobs       = 10;
  localparam int     ColumnTiesMin  = 200;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  logic        in_tok_valid_i;
  logic        in_tok_ready_o;
  sb_token_t   in_tok_i;
  logic        out_tok_valid_o;
  logic        out_tok_ready_i;
  sb_token_t   out_tok_o;
  cand_list_t  out_cands_o;
  quad_list_t  out_quads_o;
  block_centers_t out_blocks_o;
  logic        kill_valid_i;
  kill_t       kill_i;
  logic        rd_req_valid_o;
  logic        rd_req_ready_i;
  axi_rd_req_t rd_req_o;
  logic        rd_rsp_valid_i;
  axi_rd_rsp_t rd_rsp_i;
  logic        avg_rd_valid_o;
  avg_rd_req_t avg_rd_o;
  avg_row_t    avg_rd_data_i;
  logic        pred_wr_valid_i;
  pred_wr_t    pred_wr_i;

  mme_coarse dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_tok_valid_i (in_tok_valid_i),
      .in_tok_ready_o (in_tok_ready_o),
      .in_tok_i       (in_tok_i),
      .out_tok_valid_o(out_tok_valid_o),
      .out_tok_ready_i(out_tok_ready_i),
      .out_tok_o      (out_tok_o),
      .out_cands_o    (out_cands_o),
      .out_quads_o    (out_quads_o),
      .out_blocks_o   (out_blocks_o),
      .kill_valid_i   (kill_valid_i),
      .kill_i         (kill_i),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_rsp_valid_i (rd_rsp_valid_i),
      .rd_rsp_i       (rd_rsp_i),
      .avg_rd_valid_o (avg_rd_valid_o),
      .avg_rd_o       (avg_rd_o),
      .avg_rd_data_i  (avg_rd_data_i),
      .pred_wr_valid_i(pred_wr_valid_i),
      .pred_wr_i      (pred_wr_i)
  );

  longint cycle = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      report_state();
      $fatal(1, "FAIL watchdog at cycle %0d", cycle);
    end
  end

  // ==========================================================================
  // Jobs and planes
  // ==========================================================================

  typedef enum int {
    PlaneRandom,
    PlaneFlat,
    PlaneTwoLevel,
    PlaneDiagonal,
    PlaneRows,
    PlaneLine
  } plane_e;

  typedef enum int {
    KillNone,
    KillAtRead,
    KillAtOutput,
    KillAtTake
  } kill_mode_e;

  typedef struct {
    int         session;
    int         seq;
    int         width;
    int         height;
    bit         bd10;
    bit         search_en;
    int         range_x;
    int         range_y;
    plane_e     plane;
    longint     ref_addr;
    int         stride;
    int         avg_width;
    int         avg_height;
    int         sb_cols;
    int         sb_rows;
    kill_mode_e kill_mode;
    int         kill_sb;
    int         kill_span;
    err_e       kill_code;
    bit         killed;
    int         expect_sb;
    int_mv_t    expect_first;
    int_mv_t    expect_second;
  } job_t;

  job_t       jobs    [$];
  int         line_x_step;
  int         line_y_step;
  int         line_shift;
  int         job_of  [int];
  int         next_seq[NumSessions];
  logic [7:0] mem     [longint];
  int         src_avg [longint];

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic int bps(int job);
    return jobs[job].bd10 ? 2 : 1;
  endfunction

  // The directed planes repeat along a line, so that the source matches the
  // reference exactly at chosen offsets and nowhere else within 33 samples:
  // the diagonal plane at every dx + 2 dy = -1, the row plane at dy = -2.
  // The line plane matches at every offset on one line chosen for each job.
  // Source samples carry a bias below half a level step, so the tied minimum
  // is not zero and every other offset scores higher on every sample.
  function automatic int plane_value(plane_e plane, bit bd10, int base, int x, int y,
                                     bit source);
    int step;
    int phase;
    case (plane)
      PlaneLine: begin
        step  = bd10 ? 12 : 3;
        phase = line_x_step * x + line_y_step * y + (source ? line_shift : 0);
        phase = ((phase % 61 + 61) % 61 * 23) % 61;
        return (bd10 ? 100 : 20) + step * phase + (source ? (bd10 ? 5 : 1) : 0);
      end
      PlaneFlat:     return base;
      PlaneTwoLevel: return base + $urandom_range(1);
      PlaneDiagonal: return 120 + ((x + 2 * y - (source ? 1 : 0) + 97) * 37) % 97;
      PlaneRows:     return 120 + ((y - (source ? 2 : 0) + 97) * 37) % 97;
      default:       return bd10 ? $urandom_range(1023) : $urandom_range(255);
    endcase
  endfunction

  function automatic longint src_key(int job, int ax, int ay);
    return (longint'(job) << 32) | (longint'(ay) << 16) | longint'(ax);
  endfunction

  function automatic void add_job(int session, int width, int height, bit bd10, bit search_en,
                                  int range_x, int range_y, plane_e plane, longint ref_addr,
                                  int stride_pad, kill_mode_e kill_mode, int kill_sb,
                                  int kill_span, err_e kill_code);
    job_t job;
    int   ref_base;
    int   src_base;
    job.session       = session;
    job.seq           = next_seq[session];
    job.width         = width;
    job.height        = height;
    job.bd10          = bd10;
    job.search_en     = search_en;
    job.range_x       = range_x;
    job.range_y       = range_y;
    job.plane         = plane;
    job.ref_addr      = ref_addr;
    job.avg_width     = (width + 3) / 4;
    job.avg_height    = (height + 3) / 4;
    job.stride        = ((job.avg_width * (bd10 ? 2 : 1) + 31) / 32 + stride_pad) * 32;
    job.sb_cols       = (width + 63) / 64;
    job.sb_rows       = (height + 63) / 64;
    job.kill_mode     = kill_mode;
    job.kill_sb       = kill_sb;
    job.kill_span     = kill_span;
    job.kill_code     = kill_code;
    job.killed        = 1'b0;
    job.expect_sb     = -1;
    job.expect_first  = '0;
    job.expect_second = '0;
    next_seq[session] = (next_seq[session] + 1) % 256;
    job_of[session*256+job.seq] = jobs.size();
    jobs.push_back(job);

    // averaged reference plane with random padding and high bits
    ref_base = bd10 ? 500 : 120;
    src_base = bd10 ? 300 : 90;
    for (int row = 0; row < job.avg_height; row++) begin
      for (int col = 0; col < job.stride; col++) begin
        mem[ref_addr+longint'(row)*job.stride+col] = 8'($urandom);
      end
      for (int col = 0; col < job.avg_width; col++) begin
        longint addr;
        int     value;
        addr  = ref_addr + longint'(row) * job.stride + col * (bd10 ? 2 : 1);
        value = plane_value(plane, bd10, ref_base, col, row, 1'b0);
        if (bd10) begin
          mem[addr]   = 8'(value);
          mem[addr+1] = {6'($urandom), 2'(value >> 8)};
        end else begin
          mem[addr] = 8'(value);
        end
      end
    end

    // averaged source plane
    for (int row = 0; row < job.avg_height; row++) begin
      for (int col = 0; col < job.avg_width; col++) begin
        src_avg[src_key(jobs.size() - 1, col, row)] = plane_value(plane, bd10, src_base, col, row,
                                                                  1'b1);
      end
    end
  endfunction

  // block centers that the last job added must give on one of its SBs
  function automatic void expect_centers(int sb, int first_x, int first_y, int second_x,
                                         int second_y);
    jobs[jobs.size()-1].expect_sb       = sb;
    jobs[jobs.size()-1].expect_first.x  = IntMvW'(first_x);
    jobs[jobs.size()-1].expect_first.y  = IntMvW'(first_y);
    jobs[jobs.size()-1].expect_second.x = IntMvW'(second_x);
    jobs[jobs.size()-1].expect_second.y = IntMvW'(second_y);
  endfunction

  // A line job matches at every offset with dx + b dy = c. For b > 0 the
  // first of these in raster order has the highest dx, where a column-first
  // order would take the lowest, and every quadrant whose window stays inside
  // the frame shares its minimum that way. A job with b < 0 ties as well, but
  // there the two orders agree.
  function automatic void add_line_job(int session, longint ref_addr);
    int reach_x;
    int reach_y;
    int width;
    int height;

    // Lines near the zero offset keep two or more points in range, so that
    // a clamp at the frame edge seldom leaves a quadrant with one.
    reach_x     = $urandom_range(4, 3);
    reach_y     = $urandom_range(3, 1);
    line_x_step = 1;
    line_y_step = ($urandom_range(7) == 0) ? -$urandom_range(2, 1) : $urandom_range(3, 1);
    line_shift  = $urandom_range(4) - 2;
    width       = $urandom_range(200, 128);
    height      = $urandom_range(192, 128);
    add_job(session, width, height, 1'($urandom), 1'b1, 4 * reach_x, 4 * reach_y, PlaneLine,
            ref_addr, $urandom_range(1), KillNone, 0, 0, ErrNone);
  endfunction

  function automatic int ref_avg(int job, int ax, int ay);
    longint addr;
    addr = jobs[job].ref_addr + longint'(clamp(ay, 0, jobs[job].avg_height - 1)) * jobs[job].stride +
           clamp(ax, 0, jobs[job].avg_width - 1) * bps(job);
    if (jobs[job].bd10) return int'({mem[addr+1][1:0], mem[addr]});
    return int'(mem[addr]);
  endfunction

  // ==========================================================================
  // Coarse model
  // ==========================================================================

  // Quadrant q covers columns 8 (q & 1) to 8 (q & 1) + 7 and rows 8 (q >> 1)
  // to 8 (q >> 1) + 7 of the averaged SB. Besides the answer, the model counts
  // quadrants whose minimum is shared (ties), shared by an offset further
  // left on a lower row (where a column-first rule would differ), and
  // quadrants with no sample inside the frame.
  function automatic void coarse_model(int job, int sx, int sy, output int_mv_t c0,
                                       output int_mv_t c1, output quad_list_t quads,
                                       output int ties, output int column_ties,
                                       output int outside);
    int window[48][32];
    int source[16][16];
    int quad_sad[17*33][4];
    int quad_best_sad[4];
    int quad_best_dx[4];
    int quad_best_dy[4];
    int offsets;
    int valid_cols;
    int valid_rows;
    int range_x;
    int range_y;
    int best_sad;
    int best_dx;
    int best_dy;
    int second_sad;
    int second_dx;
    int second_dy;
    range_x    = jobs[job].range_x >> 2;
    range_y    = jobs[job].range_y >> 2;
    valid_cols = clamp(jobs[job].avg_width - 16 * sx, 0, 16);
    valid_rows = clamp(jobs[job].avg_height - 16 * sy, 0, 16);
    for (int u = 0; u < 48; u++) begin
      for (int v = 0; v < 32; v++) window[u][v] = ref_avg(job, 16 * sx - 16 + u, 16 * sy - 8 + v);
    end
    for (int i = 0; i < valid_cols; i++) begin
      for (int j = 0; j < valid_rows; j++) source[i][j] = src_avg[src_key(job, 16*sx+i, 16*sy+j)];
    end
    best_sad   = -1;
    second_sad = -1;
    best_dx    = 0;
    best_dy    = 0;
    second_dx  = 0;
    second_dy  = 0;
    for (int quad = 0; quad < 4; quad++) begin
      quad_best_sad[quad] = -1;
      quad_best_dx[quad]  = 0;
      quad_best_dy[quad]  = 0;
    end
    offsets = 0;
    for (int dy = -range_y; dy <= range_y; dy++) begin
      for (int dx = -range_x; dx <= range_x; dx++) begin
        int sad;
        int qsad[4];
        sad = 0;
        for (int quad = 0; quad < 4; quad++) qsad[quad] = 0;
        for (int j = 0; j < valid_rows; j++) begin
          for (int i = 0; i < valid_cols; i++) begin
            int diff;
            diff = source[i][j] - window[16+i+dx][8+j+dy];
            qsad[2*(j/8)+i/8] += (diff < 0) ? -diff : diff;
          end
        end
        for (int quad = 0; quad < 4; quad++) begin
          sad += qsad[quad];
          quad_sad[offsets][quad] = qsad[quad];
          if (quad_best_sad[quad] < 0 || qsad[quad] < quad_best_sad[quad]) begin
            quad_best_sad[quad] = qsad[quad];
            quad_best_dx[quad]  = dx;
            quad_best_dy[quad]  = dy;
          end
        end
        offsets++;
        if (best_sad < 0 || sad < best_sad) begin
          second_sad = best_sad;
          second_dx  = best_dx;
          second_dy  = best_dy;
          best_sad   = sad;
          best_dx    = dx;
          best_dy    = dy;
        end else if (second_sad < 0 || sad < second_sad) begin
          second_sad = sad;
          second_dx  = dx;
          second_dy  = dy;
        end
      end
    end
    if (second_sad < 0) begin
      second_dx = best_dx;
      second_dy = best_dy;
    end
    c0.x = IntMvW'(4 * best_dx);
    c0.y = IntMvW'(4 * best_dy);
    c1.x = IntMvW'(4 * second_dx);
    c1.y = IntMvW'(4 * second_dy);

    ties        = 0;
    column_ties = 0;
    outside     = 0;
    for (int quad = 0; quad < 4; quad++) begin
      int shared;
      bit column_first;
      quads[quad].x = IntMvW'(4 * quad_best_dx[quad]);
      quads[quad].y = IntMvW'(4 * quad_best_dy[quad]);
      shared        = 0;
      column_first  = 1'b0;
      for (int offset = 0; offset < offsets; offset++) begin
        if (quad_sad[offset][quad] == quad_best_sad[quad]) begin
          shared++;
          if (offset % (2 * range_x + 1) - range_x < quad_best_dx[quad]) column_first = 1'b1;
        end
      end
      if (shared > 1) ties++;
      if (column_first) column_ties++;
      if (valid_cols <= 8 * (quad & 1) || valid_rows <= 8 * (quad >> 1)) outside++;
    end
  endfunction

  // ==========================================================================
  // Block model
  // ==========================================================================

  // Block k covers columns 4 (k & 3) to 4 (k & 3) + 3 and rows 4 (k >> 2) to
  // 4 (k >> 2) + 3 of the averaged SB. The offsets of each block are sorted
  // by sum, stably in raster order (dy outer, dx inner): K0 is the first
  // offset with the lowest sum and K1 the first other offset with the lowest
  // sum of the rest, or K0 when the scan has one offset. Besides the answer,
  // the model counts blocks whose lowest sum is shared by two offsets and by
  // three or more, and blocks with no sample inside the frame.
  function automatic void block_model(int job, int sx, int sy, output block_centers_t blocks,
                                      output int ties, output int triples, output int outside);
    int window[48][32];
    int source[16][16];
    int block_sad[17*33][16];
    int offset_dx[17*33];
    int offset_dy[17*33];
    int offsets;
    int valid_cols;
    int valid_rows;
    int range_x;
    int range_y;
    range_x    = jobs[job].range_x >> 2;
    range_y    = jobs[job].range_y >> 2;
    valid_cols = clamp(jobs[job].avg_width - 16 * sx, 0, 16);
    valid_rows = clamp(jobs[job].avg_height - 16 * sy, 0, 16);
    for (int u = 0; u < 48; u++) begin
      for (int v = 0; v < 32; v++) window[u][v] = ref_avg(job, 16 * sx - 16 + u, 16 * sy - 8 + v);
    end
    for (int i = 0; i < valid_cols; i++) begin
      for (int j = 0; j < valid_rows; j++) source[i][j] = src_avg[src_key(job, 16*sx+i, 16*sy+j)];
    end

    // sums of every block at every offset
    offsets = 0;
    for (int dy = -range_y; dy <= range_y; dy++) begin
      for (int dx = -range_x; dx <= range_x; dx++) begin
        for (int block = 0; block < 16; block++) block_sad[offsets][block] = 0;
        for (int j = 0; j < valid_rows; j++) begin
          for (int i = 0; i < valid_cols; i++) begin
            int diff;
            diff = source[i][j] - window[16+i+dx][8+j+dy];
            block_sad[offsets][4*(j/4)+i/4] += (diff < 0) ? -diff : diff;
          end
        end
        offset_dx[offsets] = dx;
        offset_dy[offsets] = dy;
        offsets++;
      end
    end

    // first two of the stable order
    ties    = 0;
    triples = 0;
    outside = 0;
    for (int block = 0; block < 16; block++) begin
      int first;
      int second;
      int shared;
      first = 0;
      for (int offset = 1; offset < offsets; offset++) begin
        if (block_sad[offset][block] < block_sad[first][block]) first = offset;
      end
      second = -1;
      for (int offset = 0; offset < offsets; offset++) begin
        if (offset != first &&
            (second < 0 || block_sad[offset][block] < block_sad[second][block])) begin
          second = offset;
        end
      end
      if (second < 0) second = first;
      blocks.first[block].x  = IntMvW'(4 * offset_dx[first]);
      blocks.first[block].y  = IntMvW'(4 * offset_dy[first]);
      blocks.second[block].x = IntMvW'(4 * offset_dx[second]);
      blocks.second[block].y = IntMvW'(4 * offset_dy[second]);
      shared = 0;
      for (int offset = 0; offset < offsets; offset++) begin
        if (block_sad[offset][block] == block_sad[first][block]) shared++;
      end
      if (valid_cols <= 4 * (block & 3) || valid_rows <= 4 * (block >> 2)) outside++;
      else if (shared > 2) triples++;
      else if (shared > 1) ties++;
    end
  endfunction

  // ==========================================================================
  // Tokens
  // ==========================================================================

  typedef struct {
    int job;
    int sb;
    bit job_end;
  } tok_ref_t;

  tok_ref_t tokens[$];

  function automatic sb_token_t make_token(tok_ref_t ref_entry);
    sb_token_t token;
    job_t      job;
    job = jobs[ref_entry.job];
    for (int index = 0; index < $bits(sb_token_t); index++) token[index] = 1'($urandom);
    token.kind             = ref_entry.job_end ? TokJobEnd : TokSb;
    token.kill             = 1'b0;
    token.status           = ErrNone;
    token.job.session      = job.session;
    token.job.job_seq      = job.seq;
    token.job.desc_index   = ref_entry.job;
    token.job.search_en    = job.search_en;
    token.job.bd10         = job.bd10;
    token.job.width        = job.width;
    token.job.height       = job.height;
    token.job.sb_cols      = job.sb_cols;
    token.job.sb_rows      = job.sb_rows;
    token.job.range_x      = job.range_x;
    token.job.range_y      = job.range_y;
    token.job.avg_stride   = job.stride;
    token.job.ref_avg_addr = job.ref_addr;
    token.sb_x             = ref_entry.sb % job.sb_cols;
    token.sb_y             = ref_entry.sb / job.sb_cols;
    token.sb_index         = ref_entry.sb;
    token.first_in_job     = ref_entry.sb == 0;
    token.last_in_job      = ref_entry.sb == job.sb_cols * job.sb_rows - 1;
    return token;
  endfunction

  task automatic build_sequence();
    int pending[NumSessions][$];
    int next_sb[NumSessions];
    int active;
    active = 0;
    for (int session = 0; session < NumSessions; session++) next_sb[session] = 0;
    foreach (jobs[index]) pending[jobs[index].session].push_back(index);
    for (int session = 0; session < NumSessions; session++) begin
      if (pending[session].size() != 0) active++;
    end
    while (active != 0) begin
      int session;
      int quantum;
      int job;
      do session = $urandom_range(NumSessions - 1); while (pending[session].size() == 0);
      job     = pending[session][0];
      quantum = $urandom_range(8, 1);
      while (quantum != 0 && next_sb[session] < jobs[job].sb_cols * jobs[job].sb_rows) begin
        tokens.push_back('{job, next_sb[session], 1'b0});
        next_sb[session]++;
        quantum--;
      end
      if (next_sb[session] == jobs[job].sb_cols * jobs[job].sb_rows) begin
        tokens.push_back('{job, 0, 1'b1});
        void'(pending[session].pop_front());
        next_sb[session] = 0;
        if (pending[session].size() == 0) active--;
      end
    end
  endtask

  function automatic bit kill_covers(int session, int seq, kill_t kill);
    int offset;
    int span;
    offset = (seq - int'(kill.seq_first)) & 255;
    span   = (int'(kill.seq_last) - int'(kill.seq_first)) & 255;
    return session == int'(kill.session) && offset <= span;
  endfunction

  function automatic sb_token_t apply_kill(sb_token_t token, kill_t kill);
    sb_token_t result;
    result = token;
    if (kill_covers(int'(token.job.session), int'(token.job.job_seq), kill)) begin
      result.kill = 1'b1;
      if (token.kind == TokJobEnd && token.status == ErrNone) begin
        result.status = (kill.code == ErrSessionReset || token.job.job_seq == kill.seq_first) ?
            kill.code : ErrFlushed;
      end else if (token.kind == TokJobEnd && token.status != ErrSessionReset &&
                   kill.code != ErrSessionReset &&
                   (token.job.job_seq != kill.seq_first || kill.code == ErrFlushed)) begin
        result.status = ErrFlushed;
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  typedef struct {
    sb_token_t expected;
    int        job;
    int        sb;
  } held_t;

  typedef struct {
    bit     held;
    int     job;
    int     sb;
    longint free_at;
  } slot_t;

  typedef struct {
    int     tag;
    longint addr;
    int     beats;
    int     sent;
    longint due;
  } burst_t;

  typedef struct {
    bit      valid;
    longint  due;
    int      job;
    int      sb;
    int_mv_t mv;
  } pred_t;

  held_t   dut_q       [$];
  slot_t   slots       [NumSourceSlots];
  avg_row_t slot_rows  [NumSourceSlots][16];
  burst_t  rd_bursts   [$];
  bit      rd_tag_busy [32];
  kill_t   kill_history[$];
  kill_t   kill_plan   [$];
  longint  kill_due    [$];
  bit      kill_armed  [int];
  bit      take_armed  [int];
  int_mv_t pred_line   [longint];
  bit      pred_known  [longint];
  pred_t   pred_pending;

  int tokens_sent = 0;
  int tokens_out = 0;
  int searched = 0;
  int passed = 0;
  int pred_waits = 0;
  int quad_checks = 0;
  int quad_ties = 0;
  int quad_column_ties = 0;
  int line_column_ties = 0;
  int quad_outside = 0;
  int zero_reach = 0;
  int block_checks = 0;
  int block_ties = 0;
  int block_triples = 0;
  int block_outside = 0;
  int block_single = 0;
  int block_full_range = 0;
  int block_directed = 0;
  int pred_early = 0;
  int take_kills = 0;
  int kill_cycle_passes = 0;
  int read_bursts = 0;
  int avg_reads = 0;
  int last_job = -1;
  int last_sb = -1;
  bit last_pred_done = 1'b1;
  bit in_taken = 1'b0;
  bit sink_busy = 1'b0;
  longint sink_hold = 0;

  function automatic longint pred_key(int job, int sx, int sy);
    return (longint'(job) << 32) | (longint'(sy) << 16) | longint'(sx);
  endfunction

  function automatic int lookup_job(int session, int seq);
    if (!job_of.exists(session * 256 + seq)) begin
      $fatal(1, "FAIL request for unknown job s%0d q%0d", session, seq);
    end
    return job_of[session*256+seq];
  endfunction

  task automatic report_state();
    $display("tokens in %0d out %0d of %0d, held by the unit %0d", tokens_sent, tokens_out,
             tokens.size(), dut_q.size());
    if (dut_q.size() != 0) begin
      $display("oldest held: job %0d SB %0d kind %0d kill %0b", dut_q[0].job, dut_q[0].sb,
               dut_q[0].expected.kind, dut_q[0].expected.kill);
    end
    $display("last searched out: job %0d SB %0d, its pred_wr sent %0b", last_job, last_sb,
             last_pred_done);
    $display("reads outstanding %0d, out valid %0b, read valid %0b", rd_bursts.size(),
             out_tok_valid_o, rd_req_valid_o);
  endtask

  // ==========================================================================
  // Averaged reference reads
  // ==========================================================================

  task automatic check_read_request(axi_rd_req_t req);
    int     job;
    longint offset;
    int     row;
    int     beat;
    bit     legal;
    burst_t burst;
    job = lookup_job(int'(req.session), int'(req.job_seq));
    if (req.addr[4:0] != 0) $fatal(1, "FAIL read address %h not 32-byte aligned", req.addr);
    if (int'(req.addr[11:0]) + 32 * (int'(req.len) + 1) > 4096) begin
      $fatal(1, "FAIL read at %h, %0d beats, crosses 4 KiB", req.addr, req.len + 1);
    end
    if (rd_tag_busy[req.tag]) $fatal(1, "FAIL read tag %0d reused while outstanding", req.tag);
    if (!jobs[job].search_en) $fatal(1, "FAIL read %h for job %0d without search", req.addr, job);
    offset = longint'(req.addr) - jobs[job].ref_addr;
    if (offset < 0) $fatal(1, "FAIL read %h below the averaged reference of job %0d", req.addr, job);
    row  = int'(offset / jobs[job].stride);
    beat = int'(offset % jobs[job].stride) / 32;

    // rows and columns of an SB that the unit holds, inside the averaged plane
    legal = 1'b0;
    foreach (dut_q[index]) begin
      int sx;
      int sy;
      int first;
      int last;
      if (dut_q[index].job != job || dut_q[index].expected.kind != TokSb) continue;
      sx    = dut_q[index].sb % jobs[job].sb_cols;
      sy    = dut_q[index].sb / jobs[job].sb_cols;
      first = (clamp(16 * sx - 16, 0, 1 << 20) * bps(job)) / 32;
      last  = ((clamp(16 * sx + 31, 0, jobs[job].avg_width - 1) + 1) * bps(job) - 1) / 32;
      if (row >= 16 * sy - 8 && row <= 16 * sy + 23 && row < jobs[job].avg_height &&
          beat >= first && beat + int'(req.len) <= last) legal = 1'b1;
    end
    if (!legal) begin
      $fatal(1, "FAIL read %h (%0d beats) of job %0d, averaged row %0d beat %0d, is outside the window of every held SB",
             req.addr, req.len + 1, job, row, beat);
    end
    foreach (dut_q[index]) begin
      if (dut_q[index].job == job && jobs[job].kill_mode == KillAtRead &&
          dut_q[index].sb == jobs[job].kill_sb && !kill_armed.exists(job)) begin
        kill_t kill;
        kill_armed[job] = 1'b1;
        kill.session    = jobs[job].session;
        kill.seq_first  = jobs[job].seq;
        kill.seq_last   = 8'(jobs[job].seq + jobs[job].kill_span);
        kill.code       = jobs[job].kill_code;
        kill_plan.push_back(kill);
        kill_due.push_back(cycle + $urandom_range(KillDelayMax));
      end
    end
    burst.tag   = int'(req.tag);
    burst.addr  = longint'(req.addr);
    burst.beats = int'(req.len) + 1;
    burst.sent  = 0;
    burst.due   = cycle + $urandom_range(ReadLatencyMax, ReadLatencyMin);
    rd_tag_busy[req.tag] = 1'b1;
    rd_bursts.push_back(burst);
    read_bursts++;
  endtask

  // ==========================================================================
  // Averaged source port, two-cycle latency
  // ==========================================================================

  logic        avg_valid_q;
  avg_rd_req_t avg_req_q;

  always @(posedge clk_i) begin
    avg_valid_q <= rst_ni && avg_rd_valid_o;
    avg_req_q   <= avg_rd_o;
    if (avg_valid_q) begin
      avg_rd_data_i <= slot_rows[avg_req_q.slot][avg_req_q.row];
      avg_reads++;
    end else begin
      for (int i = 0; i < 16; i++) avg_rd_data_i[i] <= SampleW'($urandom);
    end
  end

  // ==========================================================================
  // Monitor (rising edge)
  // ==========================================================================

  bit          read_stalled = 1'b0;
  axi_rd_req_t read_held;
  bit          out_stalled = 1'b0;
  sb_token_t   out_held;
  cand_list_t  cands_held;
  quad_list_t  quads_held;
  block_centers_t blocks_held;

  // valid and payload held until ready
  task automatic check_holds();
    if (read_stalled && (!rd_req_valid_o || rd_req_o != read_held)) begin
      $fatal(1, "FAIL read request %h tag %0d withdrawn or changed while stalled", read_held.addr,
             read_held.tag);
    end
    if (out_stalled && (!out_tok_valid_o || out_cands_o != cands_held || out_quads_o != quads_held ||
        out_blocks_o != blocks_held ||
        (out_tok_o != out_held && out_tok_o != apply_kill(out_held, kill_i)))) begin
      if (!(out_tok_o.kill && out_tok_valid_o && out_tok_o == apply_kill(out_held, kill_i))) begin
        $fatal(1, "FAIL output token or candidates withdrawn or changed while stalled");
      end
    end
    read_stalled = rd_req_valid_o && !rd_req_ready_i;
    read_held    = rd_req_o;
    out_stalled  = out_tok_valid_o && !out_tok_ready_i;
    out_held     = out_tok_o;
    cands_held   = out_cands_o;
    quads_held   = out_quads_o;
    blocks_held  = out_blocks_o;
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      check_holds();
      in_taken = in_tok_valid_i && in_tok_ready_o;

      if (in_taken) begin
        held_t entry;
        entry.expected = in_tok_i;
        entry.job      = int'(in_tok_i.job.desc_index);
        entry.sb       = int'(in_tok_i.sb_index);
        dut_q.push_back(entry);
        tokens_sent++;
      end

      // predictor write seen before the output check of the same cycle
      if (pred_wr_valid_i) last_pred_done = 1'b1;

      // output held for the predictor of the previous SB of the same job
      if (out_tok_valid_o && dut_q.size() != 0) begin
        sb_token_t front;
        // a kill of this cycle lets the SB go without its predictor
        front = kill_valid_i ? apply_kill(dut_q[0].expected, kill_i) : dut_q[0].expected;
        if (front.kind == TokSb && front.job.search_en && !front.kill && !out_tok_o.kill &&
            dut_q[0].job == last_job && !last_pred_done && !jobs[last_job].killed) begin
          $fatal(1, "FAIL job %0d SB %0d presented before pred_wr of SB %0d", dut_q[0].job,
                 dut_q[0].sb, last_sb);
        end
      end

      if (out_tok_valid_o && out_tok_ready_i) begin
        held_t     entry;
        sb_token_t got;
        sb_token_t expected_killed;
        if (dut_q.size() == 0) $fatal(1, "FAIL token out with none held");
        entry           = dut_q.pop_front();
        got             = out_tok_o;
        expected_killed = kill_valid_i ? apply_kill(entry.expected, kill_i) : entry.expected;
        if (got != entry.expected && got != expected_killed) begin
          $fatal(1, "FAIL token %0d out of order or changed: job %0d SB %0d kind %0d kill %0b status %0d, expected job %0d SB %0d kind %0d kill %0b status %0d",
                 tokens_out, got.job.desc_index, got.sb_index, got.kind, got.kill, got.status,
                 entry.job, entry.sb, entry.expected.kind, expected_killed.kill,
                 expected_killed.status);
        end
        tokens_out++;

        // A token handed on in the cycle of its kill leaves without it, and
        // the next stage applies that kill, so its candidates mean nothing.
        if (got.kind == TokSb && got.job.search_en && !got.kill &&
            !(kill_valid_i && apply_kill(got, kill_i).kill)) begin
          int_mv_t    c0;
          int_mv_t    c1;
          quad_list_t quads;
          int         ties;
          int         column_ties;
          int         outside;
          int         sx;
          int         sy;
          cand_list_t expected;
          sx = entry.sb % jobs[entry.job].sb_cols;
          sy = entry.sb / jobs[entry.job].sb_cols;
          coarse_model(entry.job, sx, sy, c0, c1, quads, ties, column_ties, outside);
          expected[0] = c0;
          expected[1] = c1;
          expected[2] = '0;
          expected[3] = '0;
          expected[4] = '0;
          if (sx != 0) begin
            if (!pred_known.exists(pred_key(entry.job, sx - 1, sy))) begin
              $fatal(1, "FAIL job %0d SB %0d out before the left predictor was written",
                     entry.job, entry.sb);
            end
            expected[2] = pred_line[pred_key(entry.job, sx-1, sy)];
          end
          if (sy != 0) begin
            if (!pred_known.exists(pred_key(entry.job, sx, sy - 1))) begin
              $fatal(1, "FAIL job %0d SB %0d out before the above predictor was written",
                     entry.job, entry.sb);
            end
            expected[3] = pred_line[pred_key(entry.job, sx, sy-1)];
          end
          for (int k = 0; k < NumCands; k++) begin
            if (out_cands_o[k] != expected[k]) begin
              int got_x;
              int got_y;
              int expected_x;
              int expected_y;
              got_x      = int'(out_cands_o[k].x);
              got_y      = int'(out_cands_o[k].y);
              expected_x = int'(expected[k].x);
              expected_y = int'(expected[k].y);
              $fatal(1, "FAIL job %0d SB %0d (%0d, %0d) candidate %0d: got (%0d, %0d), expected (%0d, %0d)",
                     entry.job, entry.sb, sx, sy, k, got_x, got_y, expected_x, expected_y);
            end
          end
          for (int quad = 0; quad < NumQuads; quad++) begin
            if (out_quads_o[quad] != quads[quad]) begin
              $fatal(1, "FAIL job %0d SB %0d (%0d, %0d) quadrant %0d: got (%0d, %0d), expected (%0d, %0d)",
                     entry.job, entry.sb, sx, sy, quad, int'(out_quads_o[quad].x),
                     int'(out_quads_o[quad].y), int'(quads[quad].x), int'(quads[quad].y));
            end
          end
          quad_checks += NumQuads;
          check_blocks(entry.job, entry.sb, sx, sy);
          quad_ties += ties;
          quad_column_ties += column_ties;
          if (jobs[entry.job].plane == PlaneLine) line_column_ties += column_ties;
          quad_outside += outside;
          if (jobs[entry.job].range_x < 4 && jobs[entry.job].range_y < 4) zero_reach++;
          searched++;

          // integer refinement answers after a random time, late or early
          last_job       = entry.job;
          last_sb        = entry.sb;
          last_pred_done = 1'b0;
          pred_pending.valid = 1'b1;
          pred_pending.job   = entry.job;
          pred_pending.sb    = entry.sb;
          pred_pending.mv.x  = IntMvW'($urandom_range(2 * jobs[entry.job].range_x) -
                                       jobs[entry.job].range_x);
          pred_pending.mv.y  = IntMvW'($urandom_range(2 * jobs[entry.job].range_y) -
                                       jobs[entry.job].range_y);
          // line jobs answer within 400 cycles, to keep the run short
          case ($urandom_range(jobs[entry.job].plane == PlaneLine ? 1 : 3))
            0:       pred_pending.due = cycle + $urandom_range(3, 1);
            1:       pred_pending.due = cycle + $urandom_range(400, 20);
            default: pred_pending.due = cycle + $urandom_range(4000, 1000);
          endcase
          if (jobs[entry.job].kill_mode == KillAtOutput && entry.sb == jobs[entry.job].kill_sb) begin
            kill_t kill;
            pred_pending.due = cycle + 3000;
            kill.session     = jobs[entry.job].session;
            kill.seq_first   = jobs[entry.job].seq;
            kill.seq_last    = 8'(jobs[entry.job].seq + jobs[entry.job].kill_span);
            kill.code        = jobs[entry.job].kill_code;
            kill_plan.push_back(kill);
            kill_due.push_back(cycle + $urandom_range(600, 200));
          end
          sink_busy = 1'b1;
        end else begin
          passed++;
          if (!got.kill && kill_valid_i && apply_kill(got, kill_i).kill) kill_cycle_passes++;
        end
        if (got.kind == TokSb) begin
          slots[got.src_slot].free_at = cycle + $urandom_range(300);
        end
      end

      if (kill_valid_i) begin
        foreach (dut_q[index]) dut_q[index].expected = apply_kill(dut_q[index].expected, kill_i);
        foreach (jobs[index]) begin
          if (kill_covers(jobs[index].session, jobs[index].seq, kill_i)) jobs[index].killed = 1'b1;
        end
      end

      if (rd_req_valid_o && rd_req_ready_i) check_read_request(rd_req_o);
    end
  end

  // ==========================================================================
  // Block centers
  // ==========================================================================

  // Besides the model, directed SBs give their expected centers, a block with
  // no sample inside the frame ties at every offset and so takes the first two
  // of the raster, and a scan of one offset gives K0 = K1 = (0, 0).
  task automatic check_blocks(int job, int sb, int sx, int sy);
    block_centers_t expected;
    int             ties;
    int             triples;
    int             outside;
    int             reach_x;
    int             reach_y;
    int             valid_cols;
    int             valid_rows;
    block_model(job, sx, sy, expected, ties, triples, outside);
    reach_x    = jobs[job].range_x >> 2;
    reach_y    = jobs[job].range_y >> 2;
    valid_cols = clamp(jobs[job].avg_width - 16 * sx, 0, 16);
    valid_rows = clamp(jobs[job].avg_height - 16 * sy, 0, 16);
    for (int block = 0; block < NumBlocks; block++) begin
      int_mv_t first;
      int_mv_t second;
      first  = out_blocks_o.first[block];
      second = out_blocks_o.second[block];
      if (first != expected.first[block] || second != expected.second[block]) begin
        $fatal(1, "FAIL job %0d SB %0d (%0d, %0d) block %0d: got K0 (%0d, %0d) K1 (%0d, %0d), expected K0 (%0d, %0d) K1 (%0d, %0d)",
               job, sb, sx, sy, block, int'(first.x), int'(first.y), int'(second.x),
               int'(second.y), int'(expected.first[block].x), int'(expected.first[block].y),
               int'(expected.second[block].x), int'(expected.second[block].y));
      end
      if (sb == jobs[job].expect_sb &&
          (first != jobs[job].expect_first || second != jobs[job].expect_second)) begin
        $fatal(1, "FAIL job %0d directed SB %0d block %0d: got K0 (%0d, %0d) K1 (%0d, %0d), expected K0 (%0d, %0d) K1 (%0d, %0d)",
               job, sb, block, int'(first.x), int'(first.y), int'(second.x), int'(second.y),
               int'(jobs[job].expect_first.x), int'(jobs[job].expect_first.y),
               int'(jobs[job].expect_second.x), int'(jobs[job].expect_second.y));
      end
      if (valid_cols <= 4 * (block & 3) || valid_rows <= 4 * (block >> 2)) begin
        int second_x;
        int second_y;
        second_x = (reach_x != 0) ? 1 - reach_x : -reach_x;
        second_y = (reach_x != 0 || reach_y == 0) ? -reach_y : 1 - reach_y;
        if (int'(first.x) != -4 * reach_x || int'(first.y) != -4 * reach_y ||
            int'(second.x) != 4 * second_x || int'(second.y) != 4 * second_y) begin
          $fatal(1, "FAIL job %0d SB %0d block %0d outside the frame: got K0 (%0d, %0d) K1 (%0d, %0d)",
                 job, sb, block, int'(first.x), int'(first.y), int'(second.x), int'(second.y));
        end
      end
      if (reach_x == 0 && reach_y == 0 && (first != '0 || second != '0)) begin
        $fatal(1, "FAIL job %0d SB %0d block %0d with one offset: got K0 (%0d, %0d) K1 (%0d, %0d)",
               job, sb, block, int'(first.x), int'(first.y), int'(second.x), int'(second.y));
      end
    end
    block_checks += NumBlocks;
    block_ties += ties;
    block_triples += triples;
    block_outside += outside;
    if (sb == jobs[job].expect_sb) block_directed++;
    if (reach_x == 0 && reach_y == 0) block_single += NumBlocks;
    if (reach_x == 16 && reach_y == 8) block_full_range += NumBlocks;
  endtask

  // ==========================================================================
  // Scan length
  // ==========================================================================

  // Every scan must take 46 + 2 CX + 2 CY max(20, 2 CX + 2) cycles from start
  // to done, 622 at full range for 561 offsets. That is the count measured on
  // 14 reaches before the block ranking was added, plus the input stage of
  // the SAD rows.
  longint scan_started;
  int     scan_reach_x;
  int     scan_reach_y;
  int     scans_started = 0;
  int     scans_timed = 0;
  int     scans_full_range = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (dut.u_scan.start_i) begin
        scans_started++;
        scan_started = cycle;
        scan_reach_x = int'(dut.u_scan.start_reach_x_i);
        scan_reach_y = int'(dut.u_scan.start_reach_y_i);
      end
      if (dut.u_scan.done_o) begin
        int band;
        int expected;
        band     = (2 * scan_reach_x + 2 > 20) ? 2 * scan_reach_x + 2 : 20;
        expected = 46 + 2 * scan_reach_x + 2 * scan_reach_y * band;
        if (cycle - scan_started != longint'(expected)) begin
          $fatal(1, "FAIL scan at CX = %0d, CY = %0d took %0d cycles, expected %0d", scan_reach_x,
                 scan_reach_y, cycle - scan_started, expected);
        end
        scans_timed++;
        if (scan_reach_x == 16 && scan_reach_y == 8) scans_full_range++;
      end
    end
  end

  // ==========================================================================
  // Drivers (falling edge)
  // ==========================================================================

  int next_token = 0;

  always @(negedge clk_i) begin
    if (rst_ni) begin

      // The source unit shows a kill on its output token one cycle late, so
      // the unit must apply the kill of the cycle in which it takes a token.
      if (kill_valid_i && in_tok_valid_i && !in_taken) in_tok_i = apply_kill(in_tok_i, kill_i);

      // kill broadcast
      kill_valid_i = 1'b0;
      if (kill_plan.size() != 0 && kill_due[0] <= cycle) begin
        kill_valid_i = 1'b1;
        kill_i       = kill_plan.pop_front();
        void'(kill_due.pop_front());
        kill_history.push_back(kill_i);
      end

      // token source, each SB in a free source slot
      if (in_tok_valid_i && in_taken) in_tok_valid_i = 1'b0;
      if (!in_tok_valid_i && next_token < tokens.size() && $urandom_range(3) != 0) begin
        sb_token_t token;
        int        free_slot;
        free_slot = -1;
        if (!tokens[next_token].job_end) begin
          for (int slot = 0; slot < NumSourceSlots; slot++) begin
            if (!slots[slot].held && free_slot < 0) free_slot = slot;
          end
        end
        if (tokens[next_token].job_end || free_slot >= 0) begin
          token = make_token(tokens[next_token]);

          // job-end from the flush path with the code of its own fault
          if (tokens[next_token].job_end && jobs[tokens[next_token].job].kill_mode == KillAtTake) begin
            token.status = jobs[tokens[next_token].job].kill_code;
            token.kill   = 1'b1;
          end
          foreach (kill_history[index]) token = apply_kill(token, kill_history[index]);
          if (!tokens[next_token].job_end) begin
            int job;
            int sx;
            int sy;
            job                     = tokens[next_token].job;
            sx                      = tokens[next_token].sb % jobs[job].sb_cols;
            sy                      = tokens[next_token].sb / jobs[job].sb_cols;
            token.src_slot          = SourceSlotW'(free_slot);
            slots[free_slot].held    = 1'b1;
            slots[free_slot].job     = job;
            slots[free_slot].sb      = tokens[next_token].sb;
            slots[free_slot].free_at = 64'h7fff_ffff_ffff_ffff;

            // samples past the averaged plane are junk, so they must be masked
            for (int row = 0; row < 16; row++) begin
              for (int i = 0; i < 16; i++) begin
                if (16 * sx + i < jobs[job].avg_width && 16 * sy + row < jobs[job].avg_height) begin
                  slot_rows[free_slot][row][i] = SampleW'(src_avg[src_key(job, 16*sx+i, 16*sy+row)]);
                end else begin
                  slot_rows[free_slot][row][i] = SampleW'($urandom_range(jobs[job].bd10 ? 1023 : 255));
                end
              end
            end
          end
          in_tok_i       = token;
          in_tok_valid_i = 1'b1;
          next_token++;
        end
      end

      // A kill of an older job lands in the cycle the job-end is taken, and
      // must re-code it to FLUSHED.
      if (in_tok_valid_i && !kill_valid_i && in_tok_ready_o && in_tok_i.kind == TokJobEnd) begin
        int job;
        job = int'(in_tok_i.job.desc_index);
        if (jobs[job].kill_mode == KillAtTake && !take_armed.exists(job)) begin
          take_armed[job] = 1'b1;
          kill_valid_i    = 1'b1;
          kill_i.session   = jobs[job].session;
          kill_i.seq_first = 8'(jobs[job].seq - 1);
          kill_i.seq_last  = 8'(jobs[job].seq);
          kill_i.code      = ErrWriteError;
          kill_history.push_back(kill_i);
          take_kills++;
        end
      end
      in_taken = 1'b0;

      // slots come back after the later stages are done with them
      for (int slot = 0; slot < NumSourceSlots; slot++) begin
        if (slots[slot].held && cycle >= slots[slot].free_at) slots[slot].held = 1'b0;
      end

      // predictor write, dropped when the job has been killed
      pred_wr_valid_i = 1'b0;
      if (pred_pending.valid && cycle >= pred_pending.due) begin
        int sx;
        int sy;
        sx                 = pred_pending.sb % jobs[pred_pending.job].sb_cols;
        sy                 = pred_pending.sb / jobs[pred_pending.job].sb_cols;
        pred_pending.valid = 1'b0;
        sink_busy          = 1'b0;
        if (!jobs[pred_pending.job].killed) begin
          pred_wr_valid_i   = 1'b1;
          pred_wr_i.session = SessionW'(jobs[pred_pending.job].session);
          pred_wr_i.job_seq = JobSeqW'(jobs[pred_pending.job].seq);
          pred_wr_i.sb_x    = SbColW'(sx);
          pred_wr_i.sb_y    = SbRowW'(sy);
          pred_wr_i.mv      = pred_pending.mv;
          pred_line[pred_key(pred_pending.job, sx, sy)]  = pred_pending.mv;
          pred_known[pred_key(pred_pending.job, sx, sy)] = 1'b1;
          if (dut_q.size() != 0 && dut_q[0].job == pred_pending.job && !out_tok_valid_o) begin
            pred_early++;
          end
          if (out_tok_valid_o && dut_q.size() != 0 && dut_q[0].job == pred_pending.job) begin
            pred_waits++;
          end
        end
      end
      if (pred_pending.valid && jobs[pred_pending.job].killed) begin
        pred_pending.valid = 1'b0;
        sink_busy          = 1'b0;
      end

      // integer refinement takes one SB at a time
      out_tok_ready_i = !sink_busy && ($urandom_range(9) < 7);

      // read responses, interleaved across tags
      rd_req_ready_i = $urandom_range(4) != 0;
      rd_rsp_valid_i = 1'b0;
      begin
        int ready[$];
        ready.delete();
        foreach (rd_bursts[index]) if (rd_bursts[index].due <= cycle) ready.push_back(index);
        if (ready.size() != 0 && $urandom_range(5) != 0) begin
          int     pick;
          longint addr;
          pick = ready[$urandom_range(ready.size() - 1)];
          addr = rd_bursts[pick].addr + 32 * rd_bursts[pick].sent;
          for (int lane = 0; lane < 32; lane++) rd_rsp_i.data[8*lane+:8] = mem[addr+lane];
          rd_rsp_i.tag   = AxiTagW'(rd_bursts[pick].tag);
          rd_rsp_i.err   = ErrNone;
          rd_rsp_valid_i = 1'b1;
          rd_bursts[pick].sent++;
          rd_rsp_i.last = rd_bursts[pick].sent == rd_bursts[pick].beats;
          if (rd_rsp_i.last) begin
            rd_tag_busy[rd_bursts[pick].tag] = 1'b0;
            rd_bursts.delete(pick);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Block reset in mid-scan
  // ==========================================================================

  // A full-range job is reset 300 cycles into the scan of its second SB, when
  // the rankings hold entries, and then sent again from its first SB. Reads,
  // tokens and the predictor write in flight are dropped with the reset.
  int reset_entries = 0;

  task automatic reset_in_scan();
    int job;
    int first_token;
    int scans_before;
    add_job(20, 128, 128, 1'b1, 1'b1, 64, 32, PlaneRandom, 40'h00_0190_0000, 0, KillNone, 0, 0,
            ErrNone);
    job         = jobs.size() - 1;
    first_token = tokens.size();
    for (int sb = 0; sb < 4; sb++) tokens.push_back('{job, sb, 1'b0});
    tokens.push_back('{job, 0, 1'b1});
    scans_before = scans_started;
    wait (scans_started == scans_before + 2);
    repeat (300) @(posedge clk_i);
    @(negedge clk_i);
    if (!dut.u_scan.busy_o || dut.u_scan.block_first_valid_q == '0 || dut.u_scan.quad_valid_q == '0) begin
      $fatal(1, "FAIL the reset did not land in a scan with ranked offsets");
    end
    reset_entries = $countones(dut.u_scan.block_first_valid_q) +
                    $countones(dut.u_scan.block_second_valid_q);
    rst_ni = 1'b0;
    repeat (5) @(negedge clk_i);
    dut_q.delete();
    rd_bursts.delete();
    for (int tag = 0; tag < 32; tag++) rd_tag_busy[tag] = 1'b0;
    for (int slot = 0; slot < NumSourceSlots; slot++) slots[slot].held = 1'b0;
    pred_pending.valid = 1'b0;
    sink_busy          = 1'b0;
    last_pred_done     = 1'b1;
    in_tok_valid_i     = 1'b0;
    in_taken           = 1'b0;
    read_stalled       = 1'b0;
    out_stalled        = 1'b0;
    next_token         = first_token;
    tokens_out         = first_token;
    rst_ni             = 1'b1;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    in_tok_valid_i  = 1'b0;
    in_tok_i        = '0;
    out_tok_ready_i = 1'b0;
    kill_valid_i    = 1'b0;
    kill_i          = '0;
    rd_req_ready_i  = 1'b0;
    rd_rsp_valid_i  = 1'b0;
    rd_rsp_i        = '0;
    pred_wr_valid_i = 1'b0;
    pred_wr_i       = '0;
    pred_pending.valid = 1'b0;
    for (int slot = 0; slot < NumSourceSlots; slot++) slots[slot].held = 1'b0;
    for (int session = 0; session < NumSessions; session++) next_seq[session] = (250 + session) % 256;
    next_seq[7] = 255;

    // session, W, H, bd10, search, range, plane, base, stride pad, kill mode, SB, span, code
    add_job(0, 200, 130, 1'b0, 1'b1, 64, 32, PlaneRandom, 40'h00_0010_0000, 0, KillNone, 0, 0,
            ErrNone);
    add_job(1, 130, 100, 1'b1, 1'b1, 64, 32, PlaneRandom, 40'h00_0020_0fc0, 1, KillNone, 0, 0,
            ErrNone);
    add_job(2, 16, 16, 1'b0, 1'b1, 64, 32, PlaneRandom, 40'h00_0030_0000, 0, KillNone, 0, 0,
            ErrNone);
    add_job(2, 48, 40, 1'b1, 1'b1, 3, 2, PlaneRandom, 40'h12_3440_0000, 0, KillNone, 0, 0,
            ErrNone);
    add_job(3, 300, 70, 1'b0, 1'b1, 7, 13, PlaneRandom, 40'h00_0050_0fe0, 0, KillNone, 0, 0,
            ErrNone);
    add_job(4, 100, 64, 1'b0, 1'b1, 64, 32, PlaneFlat, 40'h00_0060_0000, 0, KillNone, 0, 0,
            ErrNone);
    add_job(4, 70, 140, 1'b1, 1'b1, 20, 9, PlaneTwoLevel, 40'h00_0070_0f80, 0, KillNone, 0, 0,
            ErrNone);
    add_job(5, 64, 200, 1'b0, 1'b1, 64, 32, PlaneRandom, 40'h00_0080_0000, 0, KillNone, 0, 0,
            ErrNone);
    add_job(6, 150, 90, 1'b0, 1'b0, 64, 32, PlaneRandom, 40'h00_0090_0000, 0, KillNone, 0, 0,
            ErrNone);
    add_job(7, 260, 130, 1'b1, 1'b1, 64, 32, PlaneRandom, 40'h00_00a0_0000, 0, KillAtRead, 2, 1,
            ErrReadError);
    add_job(7, 64, 64, 1'b0, 1'b1, 64, 32, PlaneRandom, 40'h00_00b0_0000, 0, KillNone, 0, 0,
            ErrNone);
    add_job(8, 200, 128, 1'b0, 1'b1, 64, 32, PlaneRandom, 40'h00_00c0_0000, 0, KillAtOutput, 1,
            0, ErrAborted);
    add_job(9, 33, 17, 1'b1, 1'b1, 64, 0, PlaneRandom, 40'h00_00d0_0fe0, 0, KillNone, 0, 0,
            ErrNone);
    add_job(1, 90, 66, 1'b0, 1'b1, 0, 32, PlaneTwoLevel, 40'h00_00e0_0000, 0, KillNone, 0, 0,
            ErrNone);
    add_job(10, 128, 128, 1'b1, 1'b1, 64, 32, PlaneFlat, 40'h00_00f0_0000, 0, KillNone, 0, 0,
            ErrNone);
    add_job(19, 150, 70, 1'b0, 1'b1, 3, 3, PlaneTwoLevel, 40'h00_0100_0000, 0, KillNone, 0, 0,
            ErrNone);
    add_job(29, 128, 100, 1'b1, 1'b1, 24, 12, PlaneTwoLevel, 40'h00_0110_0fc0, 0, KillNone, 0, 0,
            ErrNone);
    add_job(16, 64, 64, 1'b0, 1'b1, 8, 8, PlaneRandom, 40'h00_0160_0000, 0, KillNone, 0, 0,
            ErrNone);
    add_job(16, 128, 64, 1'b0, 1'b1, 8, 8, PlaneRandom, 40'h00_0170_0000, 0, KillAtTake, 0, 0,
            ErrReadError);

    // killed while its job-end waits in the unit behind the last SB
    add_job(17, 128, 64, 1'b0, 1'b1, 16, 8, PlaneRandom, 40'h00_0180_0000, 0, KillAtOutput, 1, 0,
            ErrAborted);

    // directed block centers on the middle SB, whose window is not clamped
    add_job(11, 192, 192, 1'b0, 1'b1, 4, 4, PlaneDiagonal, 40'h00_0120_0000, 0, KillNone, 0, 0,
            ErrNone);
    expect_centers(4, 4, -4, -4, 0);
    add_job(12, 192, 192, 1'b1, 1'b1, 12, 4, PlaneDiagonal, 40'h00_0130_0000, 0, KillNone, 0, 0,
            ErrNone);
    expect_centers(4, 4, -4, -4, 0);
    add_job(13, 192, 192, 1'b0, 1'b1, 4, 12, PlaneRows, 40'h00_0140_0000, 0, KillNone, 0, 0,
            ErrNone);
    expect_centers(4, -4, -8, 0, -8);
    add_job(14, 256, 192, 1'b0, 1'b1, 64, 32, PlaneDiagonal, 40'h00_0150_0000, 0, KillNone, 0, 0,
            ErrNone);
    expect_centers(5, 60, -32, 52, -28);

    // line planes, quadrant minima tied across rows
    for (int index = 0; index < LineJobs; index++) begin
      add_line_job(21 + index, 40'h00_0200_0000 + 40'(index) * 40'h00_0010_0000);
    end
    build_sequence();
    $display("jobs %0d, tokens %0d", jobs.size(), tokens.size());

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    wait (tokens_out == tokens.size());
    reset_in_scan();
    wait (tokens_out == tokens.size());
    repeat (300) @(posedge clk_i);
    if (dut_q.size() != 0) $fatal(1, "FAIL %0d tokens left in the unit", dut_q.size());
    if (rd_bursts.size() != 0) $fatal(1, "FAIL %0d read bursts outstanding", rd_bursts.size());
    if (kill_history.size() < 2) $fatal(1, "FAIL the kills were not all sent");
    if (pred_waits == 0) $fatal(1, "FAIL no output waited for a predictor");
    if (pred_early == 0) $fatal(1, "FAIL no predictor arrived before the next SB was ready");
    if (quad_ties == 0) $fatal(1, "FAIL no quadrant minimum was tied");
    if (quad_column_ties < ColumnTiesMin) begin
      $fatal(1, "FAIL %0d quadrant minima tied where a column-first order differs, below %0d",
             quad_column_ties, ColumnTiesMin);
    end
    if (quad_outside == 0) $fatal(1, "FAIL no quadrant lay outside the frame");
    if (zero_reach == 0) $fatal(1, "FAIL no SB was searched with CX = CY = 0");
    if (block_ties == 0 || block_triples == 0) $fatal(1, "FAIL no block minimum was tied");
    if (block_outside == 0) $fatal(1, "FAIL no block lay outside the frame");
    if (block_single == 0 || block_full_range == 0) begin
      $fatal(1, "FAIL no block was checked with one offset or at full range");
    end
    if (take_kills != 1) $fatal(1, "FAIL %0d of 1 kills landed on a job-end being taken", take_kills);
    if (block_directed != 4) $fatal(1, "FAIL %0d of 4 directed SBs checked", block_directed);
    if (scans_timed < searched) $fatal(1, "FAIL %0d scans timed for %0d SBs", scans_timed, searched);

    $display("tokens %0d, searched SBs checked %0d, passed through %0d", tokens_out, searched,
             passed);
    $display("read bursts %0d, averaged rows served %0d, kills %0d", read_bursts, avg_reads,
             kill_history.size());
    $display("tokens handed on in the cycle of their kill %0d", kill_cycle_passes);
    $display("predictor waits %0d, early predictors %0d", pred_waits, pred_early);
    $display("quadrants checked %0d, tied %0d, outside the frame %0d", quad_checks, quad_ties,
             quad_outside);
    $display("quadrant minima tied where a column-first order differs %0d (line planes %0d, floor %0d)",
             quad_column_ties, line_column_ties, ColumnTiesMin);
    $display("SBs searched with CX = CY = 0: %0d", zero_reach);
    $display("blocks checked %0d, lowest sum shared by two %0d, by three or more %0d, outside the frame %0d",
             block_checks, block_ties, block_triples, block_outside);
    $display("blocks with one offset %0d, at full range %0d, directed SBs %0d", block_single,
             block_full_range, block_directed);
    $display("scans timed %0d, full range %0d at 622 cycles", scans_timed, scans_full_range);
    $display("reset in mid-scan with %0d block entries held, job sent again", reset_entries);
    $display("cycles %0d", cycle);
    $display("PASS");
    $finish;
  end

endmodule
