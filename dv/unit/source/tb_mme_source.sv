// ============================================================================
// tb_mme_source.sv : source unit testbench
// ============================================================================

// The models keep their state in blocking assignments inside clocked
// processes (BLKSEQ), integer arithmetic mixes widths on purpose (WIDTH*), and
// helpers take whole tokens of which they read a few fields (UNUSEDSIGNAL).
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
module tb_mme_source;

  import mme_pkg::*;

  // ==========================================================================
  // Test parameters
  // ==========================================================================

  localparam longint WatchdogCycles  = 150_000;
  localparam int     ReadLatencyMin  = 6;
  localparam int     ReadLatencyMax  = 150;
  localparam int     WriteLatencyMin = 2;
  localparam int     WriteLatencyMax = 80;
  localparam int     HoldMin         = 20;
  localparam int     HoldMax         = 900;
  localparam int     KillDelayMax    = 24;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  logic                   in_tok_valid_i;
  logic                   in_tok_ready_o;
  sb_token_t              in_tok_i;
  logic                   out_tok_valid_o;
  logic                   out_tok_ready_i;
  sb_token_t              out_tok_o;
  logic                   kill_valid_i;
  kill_t                  kill_i;
  logic                   rd_req_valid_o;
  logic                   rd_req_ready_i;
  axi_rd_req_t            rd_req_o;
  logic                   rd_rsp_valid_i;
  axi_rd_rsp_t            rd_rsp_i;
  logic                   wr_req_valid_o;
  logic                   wr_req_ready_i;
  axi_wr_req_t            wr_req_o;
  logic                   wr_dat_valid_o;
  logic                   wr_dat_ready_i;
  axi_wr_dat_t            wr_dat_o;
  logic                   wr_rsp_valid_i;
  axi_wr_rsp_t            wr_rsp_i;
  logic                   avg_rd_valid_i;
  avg_rd_req_t            avg_rd_i;
  avg_row_t               avg_rd_data_o;
  logic                   src_a_rd_valid_i;
  src_rd_req_t            src_a_rd_i;
  source_rows_t           src_a_rd_data_o;
  logic                   src_b_rd_valid_i;
  src_rd_req_t            src_b_rd_i;
  source_rows_t           src_b_rd_data_o;
  logic                   slot_free_valid_i;
  logic [SourceSlotW-1:0] slot_free_i;

  mme_source dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_tok_valid_i   (in_tok_valid_i),
      .in_tok_ready_o   (in_tok_ready_o),
      .in_tok_i         (in_tok_i),
      .out_tok_valid_o  (out_tok_valid_o),
      .out_tok_ready_i  (out_tok_ready_i),
      .out_tok_o        (out_tok_o),
      .kill_valid_i     (kill_valid_i),
      .kill_i           (kill_i),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_req_o         (rd_req_o),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_i         (rd_rsp_i),
      .wr_req_valid_o   (wr_req_valid_o),
      .wr_req_ready_i   (wr_req_ready_i),
      .wr_req_o         (wr_req_o),
      .wr_dat_valid_o   (wr_dat_valid_o),
      .wr_dat_ready_i   (wr_dat_ready_i),
      .wr_dat_o         (wr_dat_o),
      .wr_rsp_valid_i   (wr_rsp_valid_i),
      .wr_rsp_i         (wr_rsp_i),
      .avg_rd_valid_i   (avg_rd_valid_i),
      .avg_rd_i         (avg_rd_i),
      .avg_rd_data_o    (avg_rd_data_o),
      .src_a_rd_valid_i (src_a_rd_valid_i),
      .src_a_rd_i       (src_a_rd_i),
      .src_a_rd_data_o  (src_a_rd_data_o),
      .src_b_rd_valid_i (src_b_rd_valid_i),
      .src_b_rd_i       (src_b_rd_i),
      .src_b_rd_data_o  (src_b_rd_data_o),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i)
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
  // Jobs and memory
  // ==========================================================================

  typedef struct {
    int     session;
    int     seq;
    int     width;
    int     height;
    bit     bd10;
    bit     search_en;
    bit     avg_writeback;
    longint src_addr;
    int     src_stride;
    longint avg_addr;
    int     avg_stride;
    int     sb_cols;
    int     sb_rows;
    int     avg_width;
    int     avg_height;
    int     kill_sb;
    int     kill_span;
    err_e   kill_code;
    bit     killed;
  } job_t;

  bit           no_writeback = 1'b0;
  job_t         jobs      [$];
  int           job_of    [int];
  int           next_seq  [NumSessions];
  logic [7:0]   mem       [longint];
  logic [7:0]   avg_init  [longint];

  function automatic int bps(int job);
    return jobs[job].bd10 ? 2 : 1;
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic void add_job(int session, int width, int height, bit bd10, bit search_en,
                                  bit avg_writeback, longint src_addr, int stride_pad,
                                  longint avg_addr, int kill_sb, int kill_span, err_e kill_code);
    job_t job;
    int   row_bytes;
    job.session       = session;
    job.seq           = next_seq[session];
    job.width         = width;
    job.height        = height;
    job.bd10          = bd10;
    job.search_en     = search_en;
    job.avg_writeback = avg_writeback && !no_writeback;
    job.src_addr      = src_addr;
    row_bytes         = width * (bd10 ? 2 : 1);
    job.src_stride    = ((row_bytes + 31) / 32 + stride_pad) * 32;
    job.avg_width     = (width + 3) / 4;
    job.avg_height    = (height + 3) / 4;
    job.avg_addr      = avg_addr;
    job.avg_stride    = ((job.avg_width * (bd10 ? 2 : 1) + 31) / 32 + 1) * 32;
    job.sb_cols       = (width + 63) / 64;
    job.sb_rows       = (height + 63) / 64;
    job.kill_sb       = kill_sb;
    job.kill_span     = kill_span;
    job.kill_code     = kill_code;
    job.killed        = 1'b0;
    next_seq[session] = (next_seq[session] + 1) % 256;
    job_of[session*256+job.seq] = jobs.size();
    jobs.push_back(job);

    // source plane, stride padding and the ignored high bits included
    for (int row = 0; row < height; row++) begin
      for (int col = 0; col < job.src_stride; col++) begin
        mem[src_addr+longint'(row)*job.src_stride+col] = 8'($urandom);
      end
    end

    // averaged plane area, one row of guard below it
    for (int row = 0; row <= job.avg_height; row++) begin
      for (int col = 0; col < job.avg_stride; col++) begin
        longint addr;
        addr           = avg_addr + longint'(row) * job.avg_stride + col;
        mem[addr]      = 8'($urandom);
        avg_init[addr] = mem[addr];
      end
    end
  endfunction

  function automatic int src_sample(int job, int x, int y);
    longint addr;
    addr = jobs[job].src_addr + longint'(y) * jobs[job].src_stride + x * bps(job);
    if (jobs[job].bd10) return int'({mem[addr+1][1:0], mem[addr]});
    return int'(mem[addr]);
  endfunction

  // row port view: zero outside the frame
  function automatic int row_sample(int job, int x, int y);
    if (x >= jobs[job].width || y >= jobs[job].height) return 0;
    return src_sample(job, x, y);
  endfunction

  function automatic int avg_sample(int job, int ax, int ay);
    int sum;
    sum = 8;
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 4; i++) begin
        sum += src_sample(job, clamp(4 * ax + i, 0, jobs[job].width - 1),
                          clamp(4 * ay + j, 0, jobs[job].height - 1));
      end
    end
    return sum >> 4;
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
    job                     = jobs[ref_entry.job];
    for (int index = 0; index < $bits(sb_token_t); index++) token[index] = 1'($urandom);
    token.kind              = ref_entry.job_end ? TokJobEnd : TokSb;
    token.kill              = 1'b0;
    token.status            = ErrNone;
    token.job.session       = job.session;
    token.job.job_seq       = job.seq;
    token.job.desc_index    = ref_entry.job;
    token.job.search_en     = job.search_en;
    token.job.avg_writeback = job.avg_writeback;
    token.job.bd10          = job.bd10;
    token.job.width         = job.width;
    token.job.height        = job.height;
    token.job.sb_cols       = job.sb_cols;
    token.job.sb_rows       = job.sb_rows;
    token.job.src_stride    = job.src_stride;
    token.job.avg_stride    = job.avg_stride;
    token.job.src_addr      = job.src_addr;
    token.job.src_avg_addr  = job.avg_addr;
    token.sb_x              = ref_entry.sb % job.sb_cols;
    token.sb_y              = ref_entry.sb / job.sb_cols;
    token.sb_index          = ref_entry.sb;
    token.first_in_job      = ref_entry.sb == 0;
    token.last_in_job       = ref_entry.sb == job.sb_cols * job.sb_rows - 1;
    return token;
  endfunction

  // sessions interleave in quanta of up to 8 SBs, jobs of a session in order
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

  function automatic bit kill_covers(sb_token_t token, kill_t kill);
    int offset;
    int span;
    offset = (int'(token.job.job_seq) - int'(kill.seq_first)) & 255;
    span   = (int'(kill.seq_last) - int'(kill.seq_first)) & 255;
    return int'(token.job.session) == int'(kill.session) && offset <= span;
  endfunction

  function automatic sb_token_t apply_kill(sb_token_t token, kill_t kill);
    sb_token_t result;
    result = token;
    if (kill_covers(token, kill)) begin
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
    bit     usable;
    int     job;
    int     sb;
    longint free_at;
    int     reads;
  } slot_t;

  typedef struct {
    int     tag;
    longint addr;
    int     beats;
    int     sent;
    longint due;
    int     key;
  } burst_t;

  typedef struct {
    bit valid;
    int slot;
    int row;
    int job;
    int sb;
  } port_req_t;

  held_t       dut_q          [$];
  slot_t       slots          [NumSourceSlots];
  burst_t      rd_bursts      [$];
  bit          rd_tag_busy    [32];
  bit          wr_tag_busy    [32];
  bit          beat_requested [longint];
  int          beats_delivered[int];
  int          rows_responded [int];
  bit          row_written    [longint];
  axi_wr_req_t aw_q           [$];
  bit          aw_killed_q    [$];
  bit          unchecked      [longint];
  axi_wr_dat_t w_q            [$];
  longint      aw_cycle_q     [$];
  burst_t      b_q            [$];
  kill_t       kill_history   [$];
  longint      kill_due       [$];
  kill_t       kill_plan      [$];
  bit          kill_armed     [int];
  bit          take_kill      [int];

  int tokens_sent = 0;
  int tokens_out = 0;
  int sb_checked = 0;
  int killed_out = 0;
  int rows_checked = 0;
  int avg_rows_checked = 0;
  int avg_writes = 0;
  int late_writes = 0;
  int split_bursts = 0;
  int mid_fetch_kills = 0;
  int full_stalls = 0;
  int take_kills = 0;
  int clear_waits = 0;
  int avg_yields = 0;
  bit in_taken = 1'b0;

  function automatic int sb_key(int job, int sb);
    return job * 4096 + sb;
  endfunction

  function automatic int lookup_job(int session, int seq);
    if (!job_of.exists(session * 256 + seq)) $fatal(1, "FAIL request for unknown job s%0d q%0d",
                                                    session, seq);
    return job_of[session*256+seq];
  endfunction

  function automatic bit in_dut(int job, int sb);
    foreach (dut_q[index]) begin
      if (dut_q[index].job == job && dut_q[index].sb == sb &&
          dut_q[index].expected.kind == TokSb) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int sb_rows_in_frame(int job, int sb);
    return clamp(jobs[job].height - 64 * (sb / jobs[job].sb_cols), 0, 64);
  endfunction

  // first and last beat of an SB row, counted from the row start
  function automatic void row_beats(int job, int sb, output int first, output int last);
    int sx;
    int last_col;
    sx       = sb % jobs[job].sb_cols;
    last_col = clamp(jobs[job].width - 1, 0, 64 * sx + 63);
    first    = (64 * sx * bps(job)) / 32;
    last     = ((last_col + 1) * bps(job) - 1) / 32;
  endfunction

  function automatic int sb_beats(int job, int sb);
    int first;
    int last;
    row_beats(job, sb, first, last);
    return (last - first + 1) * sb_rows_in_frame(job, sb);
  endfunction

  function automatic int avg_rows_in_sb(int job, int sb);
    return clamp(jobs[job].avg_height - 16 * (sb / jobs[job].sb_cols), 0, 16);
  endfunction

  // ==========================================================================
  // Read requests
  // ==========================================================================

  task automatic check_read_request(axi_rd_req_t req);
    int     job;
    longint offset;
    int     row;
    int     byte_col;
    int     sb;
    int     first;
    int     last;
    int     beat;
    longint row_start;
    longint end_addr;
    burst_t burst;
    job = lookup_job(int'(req.session), int'(req.job_seq));
    if (req.addr[4:0] != 0) $fatal(1, "FAIL read address %h not 32-byte aligned", req.addr);
    if (req.len > 3) $fatal(1, "FAIL read burst of %0d beats", req.len + 1);
    if (int'(req.addr[11:0]) + 32 * (int'(req.len) + 1) > 4096) begin
      $fatal(1, "FAIL read at %h, %0d beats, crosses 4 KiB", req.addr, req.len + 1);
    end
    if (rd_tag_busy[req.tag]) $fatal(1, "FAIL read tag %0d reused while outstanding", req.tag);
    offset = longint'(req.addr) - jobs[job].src_addr;
    if (offset < 0) $fatal(1, "FAIL read %h (s%0d q%0d tag %0d) below the source plane of job %0d", req.addr, req.session, req.job_seq, req.tag, job);
    row      = int'(offset / jobs[job].src_stride);
    byte_col = int'(offset % jobs[job].src_stride);
    if (row >= jobs[job].height) $fatal(1, "FAIL read %h of row %0d outside the frame", req.addr, row);
    sb = (row / 64) * jobs[job].sb_cols + byte_col / (64 * bps(job));
    if (byte_col / (64 * bps(job)) >= jobs[job].sb_cols || !in_dut(job, sb)) begin
      $fatal(1, "FAIL read %h for job %0d SB %0d that the unit does not hold", req.addr, job, sb);
    end
    row_beats(job, sb, first, last);
    row_start = jobs[job].src_addr + longint'(row) * jobs[job].src_stride;
    beat      = byte_col / 32;
    if (beat < first || beat + int'(req.len) > last) begin
      $fatal(1, "FAIL read %h, %0d beats, outside beats %0d..%0d of job %0d SB %0d row %0d",
             req.addr, req.len + 1, first, last, job, sb, row);
    end
    end_addr = longint'(req.addr) + 32 * (longint'(req.len) + 1);
    if (beat != first && req.addr[11:0] != 0) begin
      $fatal(1, "FAIL read %h starts inside a row but not at 4 KiB", req.addr);
    end
    if (beat + int'(req.len) != last && end_addr[11:0] != 0) begin
      $fatal(1, "FAIL read %h, %0d beats, ends inside a row but not at 4 KiB", req.addr,
             req.len + 1);
    end
    if (beat + int'(req.len) != last) split_bursts++;
    for (int index = 0; index <= int'(req.len); index++) begin
      longint addr;
      addr = longint'(req.addr) + 32 * index;
      if (beat_requested.exists(addr)) $fatal(1, "FAIL beat %h read twice", addr);
      beat_requested[addr] = 1'b1;
    end
    if (jobs[job].kill_sb == sb && !kill_armed.exists(job) && !jobs[job].killed) begin
      kill_t kill;
      kill_armed[job] = 1'b1;
      kill.session    = jobs[job].session;
      kill.seq_first  = jobs[job].seq;
      kill.seq_last   = 8'(jobs[job].seq + jobs[job].kill_span);
      kill.code       = jobs[job].kill_code;
      kill_plan.push_back(kill);
      kill_due.push_back(cycle + $urandom_range(KillDelayMax));
    end
    burst.tag      = int'(req.tag);
    burst.addr     = longint'(req.addr);
    burst.beats    = int'(req.len) + 1;
    burst.sent     = 0;
    burst.due      = cycle + $urandom_range(ReadLatencyMax, ReadLatencyMin);
    burst.key      = sb_key(job, sb);
    rd_tag_busy[req.tag] = 1'b1;
    rd_bursts.push_back(burst);
  endtask

  // ==========================================================================
  // Averaged writes
  // ==========================================================================

  task automatic check_write(axi_wr_req_t req, axi_wr_dat_t dat, bit killed_at_address);
    int     job;
    longint offset;
    int     avg_row;
    int     byte_col;
    int     lowest;
    int     sample_col;
    int     sx;
    int     sb;
    int     col_first;
    int     col_last;
    bit     usable;
    burst_t response;
    job = lookup_job(int'(req.session), int'(req.job_seq));
    if (req.addr[4:0] != 0) $fatal(1, "FAIL write address %h not 32-byte aligned", req.addr);
    if (req.len != 0) $fatal(1, "FAIL averaged write of %0d beats", req.len + 1);
    if (!dat.last) $fatal(1, "FAIL averaged write beat without last");
    if (wr_tag_busy[req.tag]) $fatal(1, "FAIL write tag %0d reused while outstanding", req.tag);
    if (!jobs[job].avg_writeback) $fatal(1, "FAIL averaged write for job %0d without writeback", job);
    offset = longint'(req.addr) - jobs[job].avg_addr;
    if (offset < 0) $fatal(1, "FAIL write %h below the averaged plane of job %0d", req.addr, job);
    avg_row  = int'(offset / jobs[job].avg_stride);
    byte_col = int'(offset % jobs[job].avg_stride);
    if (avg_row >= jobs[job].avg_height) begin
      $fatal(1, "FAIL write %h to averaged row %0d past the plane (%0d rows)", req.addr, avg_row,
             jobs[job].avg_height);
    end
    if (dat.strb == '0) $fatal(1, "FAIL averaged write %h with no strobe", req.addr);
    lowest = 0;
    while (!dat.strb[lowest]) lowest++;
    sample_col = (byte_col + lowest) / bps(job);
    sx         = sample_col / 16;
    sb         = (avg_row / 16) * jobs[job].sb_cols + sx;
    if (sx >= jobs[job].sb_cols || !in_dut(job, sb)) begin
      $fatal(1, "FAIL write %h for job %0d SB %0d that the unit does not hold", req.addr, job, sb);
    end
    col_first = 16 * sx;
    col_last  = clamp(jobs[job].avg_width - 1, 0, 16 * sx + 15);
    if (row_written.exists(longint'(req.addr) * 64 + sx)) begin
      $fatal(1, "FAIL averaged row at %h written twice for SB column %0d", req.addr, sx);
    end
    row_written[longint'(req.addr)*64+sx] = 1'b1;
    usable = !killed_at_address;
    if (!usable) late_writes++;

    // strobes exactly on the SB's in-plane samples
    for (int lane = 0; lane < 32; lane++) begin
      int  col;
      bit  expect_strobe;
      col           = (byte_col + lane) / bps(job);
      expect_strobe = (col >= col_first && col <= col_last);
      if (dat.strb[lane] != expect_strobe) begin
        $fatal(1, "FAIL write %h job %0d SB %0d row %0d byte %0d strobe %0b, expected %0b",
               req.addr, job, sb, avg_row, lane, dat.strb[lane], expect_strobe);
      end
    end

    // data under the strobes
    for (int col = col_first; col <= col_last; col++) begin
      int lane;
      int value;
      int expected;
      lane = col * bps(job) - byte_col;
      value = jobs[job].bd10 ? int'(dat.data[8*lane+:16]) : int'(dat.data[8*lane+:8]);
      expected = avg_sample(job, col, avg_row);
      if (check_avg_data && usable && value != expected) begin
        for (int j = 0; j < 4; j++) begin
          for (int i = 0; i < 4; i++) begin
            int x;
            int y;
            longint addr;
            x    = clamp(4 * col + i, 0, jobs[job].width - 1);
            y    = clamp(4 * avg_row + j, 0, jobs[job].height - 1);
            addr = jobs[job].src_addr + longint'(y) * jobs[job].src_stride + x * bps(job);
            $display("  S(%0d, %0d) = %0d, stored word %h", x, y, src_sample(job, x, y),
                     jobs[job].bd10 ? {mem[addr+1], mem[addr]} : {8'h0, mem[addr]});
          end
        end
        $fatal(1, "FAIL averaged sample job %0d (%0d, %0d): written %0d, expected %0d", job, col,
               avg_row, value, expected);
      end
    end
    for (int lane = 0; lane < 32; lane++) begin
      if (dat.strb[lane]) begin
        mem[longint'(req.addr)+lane] = dat.data[8*lane+:8];
        if (!usable) unchecked[longint'(req.addr)+lane] = 1'b1;
      end
    end

    response.tag   = int'(req.tag);
    response.addr  = longint'(req.addr);
    response.beats = 1;
    response.sent  = 0;
    response.due   = cycle + $urandom_range(WriteLatencyMax, WriteLatencyMin);
    response.key   = sb_key(job, sb);
    wr_tag_busy[req.tag] = 1'b1;
    b_q.push_back(response);
    avg_writes++;
  endtask

  // ==========================================================================
  // Port reads
  // ==========================================================================

  port_req_t a_pipe[2];
  port_req_t b_pipe[2];
  port_req_t v_pipe[2];

  task automatic check_rows(string name, port_req_t req, source_rows_t data);
    int sx;
    int sy;
    if (!req.valid) return;
    sx = req.sb % jobs[req.job].sb_cols;
    sy = req.sb / jobs[req.job].sb_cols;
    for (int k = 0; k < PortRows; k++) begin
      int row;
      row = (req.row + k) % 64;
      for (int col = 0; col < SbSize; col++) begin
        int expected;
        expected = row_sample(req.job, 64 * sx + col, 64 * sy + row);
        if (int'(data[k][col]) != expected) begin
          $fatal(1, "FAIL port %s slot %0d row %0d (+%0d) col %0d job %0d SB %0d: got %0d, expected %0d",
                 name, req.slot, req.row, k, col, req.job, req.sb, data[k][col], expected);
        end
      end
    end
    rows_checked++;
  endtask

  // positions past the averaged plane are left to the consumer, which masks them
  task automatic check_avg(port_req_t req, avg_row_t data);
    int sx;
    int sy;
    int ay;
    if (!req.valid || !check_avg_data) return;
    sx = req.sb % jobs[req.job].sb_cols;
    sy = req.sb / jobs[req.job].sb_cols;
    ay = 16 * sy + req.row;
    if (ay >= jobs[req.job].avg_height) return;
    for (int i = 0; i < 16; i++) begin
      int expected;
      if (16 * sx + i >= jobs[req.job].avg_width) continue;
      expected = avg_sample(req.job, 16 * sx + i, ay);
      if (int'(data[i]) != expected) begin
        for (int k = 0; k < 16; k++) begin
          $display("  sample %2d got %4d expected %4d%s", k, data[k],
                   (16 * sx + k < jobs[req.job].avg_width) ? avg_sample(req.job, 16 * sx + k, ay) : -1,
                   (16 * sx + k < jobs[req.job].avg_width) ? "" : " (past the plane)");
        end
        $fatal(1, "FAIL averaged port slot %0d row %0d sample %0d job %0d SB %0d: got %0d, expected %0d",
               req.slot, req.row, i, req.job, req.sb, data[i], expected);
      end
    end
    avg_rows_checked++;
  endtask

  function automatic bit slot_in_pipe(int slot);
    for (int stage = 0; stage < 2; stage++) begin
      if (a_pipe[stage].valid && a_pipe[stage].slot == slot) return 1'b1;
      if (b_pipe[stage].valid && b_pipe[stage].slot == slot) return 1'b1;
      if (v_pipe[stage].valid && v_pipe[stage].slot == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic port_req_t pick_read(bit wide);
    port_req_t req;
    int        candidates[$];
    req.valid = 1'b0;
    for (int slot = 0; slot < NumSourceSlots; slot++) begin
      if (slots[slot].held && slots[slot].usable && cycle + 4 < slots[slot].free_at) begin
        candidates.push_back(slot);
      end
    end
    if (candidates.size() == 0 || $urandom_range(3) == 0) return req;
    req.valid = 1'b1;
    req.slot  = candidates[$urandom_range(candidates.size() - 1)];
    req.job   = slots[req.slot].job;
    req.sb    = slots[req.slot].sb;
    if (wide) req.row = ($urandom_range(4) == 0) ? $urandom_range(63, 60) : $urandom_range(63);
    else req.row = $urandom_range(15);
    slots[req.slot].reads++;
    return req;
  endfunction

  // ==========================================================================
  // Monitor (rising edge)
  // ==========================================================================

  typedef struct {
    bit          rd_valid;
    axi_rd_req_t rd_req;
    bit          wr_valid;
    axi_wr_req_t wr_req;
    bit          dat_valid;
    axi_wr_dat_t dat;
    bit          out_valid;
    sb_token_t   out_tok;
  } stall_t;

  stall_t stalled = '{default: '0};

  // valid and payload held until ready
  task automatic check_holds();
    if (stalled.rd_valid && (!rd_req_valid_o || rd_req_o != stalled.rd_req)) begin
      $fatal(1, "FAIL read request %h s%0d q%0d tag %0d len %0d withdrawn or changed while stalled (now valid %0b addr %h tag %0d len %0d, kill %0b)",
             stalled.rd_req.addr, stalled.rd_req.session, stalled.rd_req.job_seq,
             stalled.rd_req.tag, stalled.rd_req.len, rd_req_valid_o, rd_req_o.addr, rd_req_o.tag,
             rd_req_o.len, kill_valid_i);
    end
    if (stalled.wr_valid && (!wr_req_valid_o || wr_req_o != stalled.wr_req)) begin
      $fatal(1, "FAIL write request %h withdrawn or changed while stalled", stalled.wr_req.addr);
    end
    if (stalled.dat_valid && (!wr_dat_valid_o || wr_dat_o != stalled.dat)) begin
      $fatal(1, "FAIL write beat withdrawn or changed while stalled");
    end
    if (stalled.out_valid && (!out_tok_valid_o || (out_tok_o != stalled.out_tok &&
        out_tok_o != apply_kill(stalled.out_tok, kill_i)))) begin
      $fatal(1, "FAIL output token withdrawn or changed while stalled");
    end
    stalled.rd_valid  = rd_req_valid_o && !rd_req_ready_i;
    stalled.rd_req    = rd_req_o;
    stalled.wr_valid  = wr_req_valid_o && !wr_req_ready_i;
    stalled.wr_req    = wr_req_o;
    stalled.dat_valid = wr_dat_valid_o && !wr_dat_ready_i;
    stalled.dat       = wr_dat_o;
    stalled.out_valid = out_tok_valid_o && !out_tok_ready_i;
    stalled.out_tok   = out_tok_o;
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      check_holds();
      in_taken = in_tok_valid_i && in_tok_ready_o;

      // token in
      if (in_taken) begin
        held_t entry;
        entry.expected = in_tok_i;
        entry.job      = int'(in_tok_i.job.desc_index);
        entry.sb       = int'(in_tok_i.sb_index);
        dut_q.push_back(entry);
        tokens_sent++;
      end

      // token out
      if (out_tok_valid_o && out_tok_ready_i) begin
        held_t     entry;
        sb_token_t got;
        sb_token_t expected;
        sb_token_t expected_killed;
        int        slot;
        if (dut_q.size() == 0) $fatal(1, "FAIL token out with none held");
        entry           = dut_q.pop_front();
        got             = out_tok_o;
        expected        = entry.expected;
        expected.src_slot = got.src_slot;
        expected_killed = kill_valid_i ? apply_kill(expected, kill_i) : expected;
        if (got != expected && got != expected_killed) begin
          $fatal(1, "FAIL token %0d out of order or changed: job %0d SB %0d kind %0d kill %0b status %0d, expected job %0d SB %0d kind %0d kill %0b status %0d",
                 tokens_out, got.job.desc_index, got.sb_index, got.kind, got.kill, got.status,
                 expected.job.desc_index, expected.sb_index, expected.kind,
                 expected_killed.kill, expected_killed.status);
        end
        tokens_out++;
        if (got.kind == TokSb) begin
          slot = int'(got.src_slot);
          if (slots[slot].held) begin
            $fatal(1, "FAIL job %0d SB %0d given slot %0d, still held by job %0d SB %0d",
                   entry.job, entry.sb, slot, slots[slot].job, slots[slot].sb);
          end
          if (!got.kill) begin
            int key;
            key = sb_key(entry.job, entry.sb);
            if (beats_delivered[key] != sb_beats(entry.job, entry.sb)) begin
              $fatal(1, "FAIL job %0d SB %0d forwarded after %0d of %0d read beats", entry.job,
                     entry.sb, beats_delivered[key], sb_beats(entry.job, entry.sb));
            end
            if (jobs[entry.job].avg_writeback &&
                rows_responded[key] != avg_rows_in_sb(entry.job, entry.sb)) begin
              $fatal(1, "FAIL job %0d SB %0d forwarded after %0d of %0d averaged write responses",
                     entry.job, entry.sb, rows_responded[key], avg_rows_in_sb(entry.job, entry.sb));
            end
            sb_checked++;
          end else begin
            killed_out++;
          end
          slots[slot].held    = 1'b1;
          slots[slot].usable  = !got.kill;
          slots[slot].job     = entry.job;
          slots[slot].sb      = entry.sb;
          slots[slot].free_at = cycle + (($urandom_range(3) == 0) ? $urandom_range(4 * HoldMax, HoldMax) :
                                                                    $urandom_range(HoldMax, HoldMin));
          slots[slot].reads   = 0;
        end
      end

      // kill reaches every held token
      if (kill_valid_i) begin
        foreach (dut_q[index]) dut_q[index].expected = apply_kill(dut_q[index].expected, kill_i);
        foreach (jobs[index]) begin
          sb_token_t probe;
          probe.job.session = jobs[index].session;
          probe.job.job_seq = jobs[index].seq;
          if (kill_covers(probe, kill_i)) jobs[index].killed = 1'b1;
        end
        foreach (rd_bursts[index]) begin
          if (rd_bursts[index].key / 4096 == lookup_job(int'(kill_i.session),
                                                        int'(kill_i.seq_first))) begin
            mid_fetch_kills++;
            break;
          end
        end
      end

      // read requests
      if (rd_req_valid_o && rd_req_ready_i) check_read_request(rd_req_o);

      // averaged writes, data paired with addresses in order
      if (wr_req_valid_o && wr_req_ready_i) begin
        aw_q.push_back(wr_req_o);
        aw_cycle_q.push_back(cycle);
        aw_killed_q.push_back(jobs[lookup_job(int'(wr_req_o.session), int'(wr_req_o.job_seq))].killed);
      end
      if (wr_dat_valid_o && wr_dat_ready_i) w_q.push_back(wr_dat_o);
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        check_write(aw_q.pop_front(), w_q.pop_front(), aw_killed_q.pop_front());
        void'(aw_cycle_q.pop_front());
      end

      if (slots[0].held && slots[1].held && slots[2].held && slots[3].held &&
          in_tok_valid_i && in_tok_i.kind == TokSb) full_stalls++;

      // a slot clear held back by a beat, and averaging held back by port B
      if (dut.gen_state_q == dut.GenClear && dut.rsp_valid_q) clear_waits++;
      if (dut.u_avg.state_q == dut.u_avg.AvgRun && dut.u_avg.group_q < 16 &&
          dut.u_avg.credits_q != 0 && src_b_rd_valid_i) avg_yields++;
    end
  end

  // ==========================================================================
  // Drivers (falling edge)
  // ==========================================================================

  int next_token = 0;
  bit no_read_stall = 1'b0;
  bit check_avg_data = 1'b1;

  always @(negedge clk_i) begin
    if (rst_ni) begin

      // read port checks, two cycles after the request
      check_rows("A", a_pipe[1], src_a_rd_data_o);
      check_rows("B", b_pipe[1], src_b_rd_data_o);
      check_avg(v_pipe[1], avg_rd_data_o);
      a_pipe[1] = a_pipe[0];
      b_pipe[1] = b_pipe[0];
      v_pipe[1] = v_pipe[0];

      // The reference cache shows a kill on its output token one cycle late,
      // so the unit must apply the kill of the cycle in which it takes a token.
      if (kill_valid_i && in_tok_valid_i && !in_taken) in_tok_i = apply_kill(in_tok_i, kill_i);

      // kill broadcast
      kill_valid_i = 1'b0;
      if (kill_plan.size() != 0 && kill_due[0] <= cycle) begin
        kill_valid_i = 1'b1;
        kill_i       = kill_plan.pop_front();
        void'(kill_due.pop_front());
        kill_history.push_back(kill_i);
      end

      // token source
      if (in_tok_valid_i && in_taken) in_tok_valid_i = 1'b0;
      if (!in_tok_valid_i && next_token < tokens.size() && $urandom_range(3) != 0) begin
        sb_token_t token;
        token = make_token(tokens[next_token]);

        // job-end from the flush path with the code of its own fault
        if (token.kind == TokJobEnd && take_kill.exists(tokens[next_token].job)) begin
          token.status = ErrReadError;
          token.kill   = 1'b1;
        end
        foreach (kill_history[index]) token = apply_kill(token, kill_history[index]);
        in_tok_i       = token;
        in_tok_valid_i = 1'b1;
        next_token++;
      end

      // A kill of an older job lands in the cycle the job-end is pushed, and
      // must re-code it to FLUSHED. A job-end needs no slot, so only a full
      // queue holds it back.
      if (in_tok_valid_i && !kill_valid_i && in_tok_i.kind == TokJobEnd &&
          dut.count_q != (dut.QueuePtrW + 1)'(dut.QueueDepth)) begin
        int job;
        job = int'(in_tok_i.job.desc_index);
        if (take_kill.exists(job) && take_kill[job]) begin
          take_kill[job]   = 1'b0;
          kill_valid_i     = 1'b1;
          kill_i.session   = jobs[job].session;
          kill_i.seq_first = 8'(jobs[job].seq - 1);
          kill_i.seq_last  = 8'(jobs[job].seq);
          kill_i.code      = ErrWriteError;
          kill_history.push_back(kill_i);
          take_kills++;
        end
      end
      in_taken = 1'b0;

      // token sink with bursts of backpressure
      out_tok_ready_i = ($urandom_range(9) < 7) && !(cycle % 4000 > 3700);

      // source slot readers and release
      a_pipe[0]        = pick_read(1'b1);
      b_pipe[0]        = pick_read(1'b1);
      if (b_pipe[0].valid && a_pipe[0].valid && b_pipe[0].slot == a_pipe[0].slot) begin
        b_pipe[0].valid = 1'b0;
      end
      v_pipe[0]        = pick_read(1'b0);
      src_a_rd_valid_i = a_pipe[0].valid;
      src_a_rd_i.slot  = a_pipe[0].slot;
      src_a_rd_i.row   = a_pipe[0].row;
      src_b_rd_valid_i = b_pipe[0].valid;
      src_b_rd_i.slot  = b_pipe[0].slot;
      src_b_rd_i.row   = b_pipe[0].row;
      avg_rd_valid_i   = v_pipe[0].valid;
      avg_rd_i.slot    = v_pipe[0].slot;
      avg_rd_i.row     = v_pipe[0].row;
      slot_free_valid_i = 1'b0;
      for (int slot = 0; slot < NumSourceSlots; slot++) begin
        if (slots[slot].held && cycle >= slots[slot].free_at && !slot_in_pipe(slot)) begin
          slot_free_valid_i = 1'b1;
          slot_free_i       = SourceSlotW'(slot);
          slots[slot].held  = 1'b0;
          break;
        end
      end

      // read responses, interleaved across tags
      rd_req_ready_i = no_read_stall || $urandom_range(4) != 0;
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
          beats_delivered[rd_bursts[pick].key]++;
          if (rd_rsp_i.last) begin
            rd_tag_busy[rd_bursts[pick].tag] = 1'b0;
            rd_bursts.delete(pick);
          end
        end
      end

      // write channels and responses
      wr_req_ready_i = $urandom_range(3) != 0;
      wr_dat_ready_i = $urandom_range(3) != 0;
      wr_rsp_valid_i = 1'b0;
      foreach (b_q[index]) begin
        if (b_q[index].due <= cycle) begin
          wr_rsp_valid_i = 1'b1;
          wr_rsp_i.tag   = AxiTagW'(b_q[index].tag);
          wr_rsp_i.err   = ErrNone;
          wr_tag_busy[b_q[index].tag] = 1'b0;
          rows_responded[b_q[index].key]++;
          b_q.delete(index);
          break;
        end
      end
    end
  end

  task automatic report_state();
    $display("tokens in %0d out %0d of %0d, held by the unit %0d", tokens_sent, tokens_out,
             tokens.size(), dut_q.size());
    if (dut_q.size() != 0) begin
      int key;
      key = sb_key(dut_q[0].job, dut_q[0].sb);
      $display("oldest held: job %0d SB %0d kind %0d kill %0b", dut_q[0].job, dut_q[0].sb,
               dut_q[0].expected.kind, dut_q[0].expected.kill);
      $display("its read beats %0d of %0d, averaged write responses %0d of %0d",
               beats_delivered[key], sb_beats(dut_q[0].job, dut_q[0].sb), rows_responded[key],
               jobs[dut_q[0].job].avg_writeback ? avg_rows_in_sb(dut_q[0].job, dut_q[0].sb) : 0);
    end
    for (int slot = 0; slot < NumSourceSlots; slot++) begin
      $display("slot %0d held %0b job %0d SB %0d", slot, slots[slot].held, slots[slot].job,
               slots[slot].sb);
    end
    $display("reads outstanding %0d, write addresses %0d, beats %0d, responses %0d",
             rd_bursts.size(), aw_q.size(), w_q.size(), b_q.size());
    $display("out valid %0b, read valid %0b, write valid %0b/%0b", out_tok_valid_o,
             rd_req_valid_o, wr_req_valid_o, wr_dat_valid_o);
  endtask

  // ==========================================================================
  // Averaged planes in memory
  // ==========================================================================

  int bytes_checked = 0;

  task automatic check_planes();
    foreach (jobs[job]) begin
      for (int row = 0; row <= jobs[job].avg_height; row++) begin
        for (int lane = 0; lane < jobs[job].avg_stride; lane++) begin
          longint addr;
          int     col;
          bit     in_plane;
          logic [7:0] expected;
          addr     = jobs[job].avg_addr + longint'(row) * jobs[job].avg_stride + lane;
          col      = lane / bps(job);
          in_plane = jobs[job].avg_writeback && row < jobs[job].avg_height &&
                     col < jobs[job].avg_width;
          if (in_plane && (unchecked.exists(addr) || !check_avg_data)) begin
            bytes_checked--;
          end else if (in_plane) begin
            int value;
            value    = avg_sample(job, col, row);
            expected = (jobs[job].bd10 && lane % 2 == 1) ? 8'(value >> 8) : 8'(value);
            if (mem[addr] != expected && !(jobs[job].killed && mem[addr] == avg_init[addr])) begin
              $fatal(1, "FAIL averaged plane job %0d (%0d, %0d) byte %0d: %h, expected %h", job,
                     col, row, lane % bps(job), mem[addr], expected);
            end
          end else if (mem[addr] != avg_init[addr]) begin
            $fatal(1, "FAIL byte %h of job %0d outside the averaged plane was written", addr, job);
          end
          bytes_checked++;
        end
      end
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    in_tok_valid_i    = 1'b0;
    in_tok_i          = '0;
    out_tok_ready_i   = 1'b0;
    kill_valid_i      = 1'b0;
    kill_i            = '0;
    rd_req_ready_i    = 1'b0;
    rd_rsp_valid_i    = 1'b0;
    rd_rsp_i          = '0;
    wr_req_ready_i    = 1'b0;
    wr_dat_ready_i    = 1'b0;
    wr_rsp_valid_i    = 1'b0;
    wr_rsp_i          = '0;
    avg_rd_valid_i    = 1'b0;
    avg_rd_i          = '0;
    src_a_rd_valid_i  = 1'b0;
    src_a_rd_i        = '0;
    src_b_rd_valid_i  = 1'b0;
    src_b_rd_i        = '0;
    slot_free_valid_i = 1'b0;
    slot_free_i       = '0;
    for (int slot = 0; slot < NumSourceSlots; slot++) slots[slot].held = 1'b0;

    // A stalled read request changes its tag when another tag frees up, which
    // stops the run at the first stall. This plusarg keeps the request ready
    // high so that the remaining checks can run.
    no_read_stall = $test$plusargs("no_read_stall");

    // skips every check of averaged sample values, written or read
    check_avg_data = !$test$plusargs("no_avg_data");

    // turns the averaged writeback off in every job
    no_writeback = $test$plusargs("no_writeback");
    for (int stage = 0; stage < 2; stage++) begin
      a_pipe[stage].valid = 1'b0;
      b_pipe[stage].valid = 1'b0;
      v_pipe[stage].valid = 1'b0;
    end
    for (int session = 0; session < NumSessions; session++) next_seq[session] = (250 + session) % 256;
    next_seq[3] = 254;

    // session, W, H, bd10, search, avg, source base, stride pad, avg base, kill SB, span, code
    add_job(0, 200, 130, 1'b0, 1'b1, 1'b1, 40'h00_0010_0000, 0, 40'h00_0800_0000, -1, 0, ErrNone);
    add_job(1, 130, 100, 1'b1, 1'b1, 1'b1, 40'h00_0020_0fa0, 1, 40'h00_0810_0000, -1, 0, ErrNone);
    add_job(2, 16, 16, 1'b0, 1'b1, 1'b1, 40'h00_0030_0fe0, 0, 40'h00_0820_0fe0, -1, 0, ErrNone);
    add_job(2, 48, 40, 1'b1, 1'b0, 1'b1, 40'h12_3440_0000, 2, 40'h12_3480_0000, -1, 0, ErrNone);
    add_job(3, 36, 70, 1'b0, 1'b1, 1'b0, 40'h00_0050_0000, 0, 40'h00_0840_0000, -1, 0, ErrNone);
    add_job(3, 100, 64, 1'b0, 1'b1, 1'b1, 40'h00_0060_0f80, 3, 40'h00_0850_0000, 1, 1,
            ErrReadError);
    add_job(3, 64, 64, 1'b1, 1'b1, 1'b1, 40'h00_0070_0000, 0, 40'h00_0860_0000, -1, 0, ErrNone);
    add_job(4, 260, 90, 1'b1, 1'b1, 1'b1, 40'h00_0080_0040, 0, 40'h00_0870_0000, 3, 0,
            ErrSessionReset);
    add_job(5, 70, 20, 1'b0, 1'b0, 1'b1, 40'h00_0090_0000, 1, 40'h00_0880_0fc0, -1, 0, ErrNone);
    add_job(6, 128, 128, 1'b1, 1'b1, 1'b1, 40'h00_00a0_0f00, 0, 40'h00_0890_0000, -1, 0, ErrNone);
    add_job(7, 33, 17, 1'b1, 1'b1, 1'b1, 40'h00_00b0_0fe0, 0, 40'h00_08a0_0000, -1, 0, ErrNone);
    add_job(1, 90, 66, 1'b0, 1'b1, 1'b1, 40'h00_00c0_0fa0, 1, 40'h00_08b0_0fe0, -1, 0, ErrNone);
    add_job(8, 20, 130, 1'b0, 1'b1, 1'b1, 40'h00_00d0_0000, 0, 40'h00_08c0_0000, 2, 0,
            ErrAborted);
    add_job(9, 77, 77, 1'b0, 1'b1, 1'b1, 40'h00_00e0_0fe0, 0, 40'h00_08d0_0fe0, -1, 0, ErrNone);
    add_job(10, 64, 64, 1'b0, 1'b1, 1'b1, 40'h00_00f0_0000, 0, 40'h00_08e0_0000, -1, 0, ErrNone);
    add_job(10, 64, 64, 1'b0, 1'b1, 1'b1, 40'h00_0100_0000, 0, 40'h00_08f0_0000, -1, 0, ErrNone);
    take_kill[jobs.size()-1] = 1'b1;
    build_sequence();
    $display("jobs %0d, tokens %0d", jobs.size(), tokens.size());

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    wait (tokens_out == tokens.size());
    wait (!slots[0].held && !slots[1].held && !slots[2].held && !slots[3].held);
    repeat (300) @(posedge clk_i);
    if (dut_q.size() != 0) $fatal(1, "FAIL %0d tokens left in the unit", dut_q.size());
    if (rd_bursts.size() != 0) $fatal(1, "FAIL %0d read bursts outstanding", rd_bursts.size());
    if (aw_q.size() != 0 || w_q.size() != 0 || b_q.size() != 0) begin
      $fatal(1, "FAIL averaged writes left: %0d addresses, %0d beats, %0d responses", aw_q.size(),
             w_q.size(), b_q.size());
    end
    check_planes();

    // the directed cases must have happened
    if (split_bursts == 0) $fatal(1, "FAIL no SB row crossed a 4 KiB boundary");
    if (mid_fetch_kills == 0) $fatal(1, "FAIL no kill met an outstanding fetch");
    if (killed_out == 0) $fatal(1, "FAIL no killed SB token passed");
    if (take_kills != 1) $fatal(1, "FAIL %0d of 1 kills landed on a job-end being pushed", take_kills);
    if (full_stalls == 0) $fatal(1, "FAIL the slots were never all held");
    if (clear_waits == 0) $fatal(1, "FAIL no slot clear met a read beat");
    if (avg_yields == 0) $fatal(1, "FAIL averaging never waited for port B");

    $display("tokens %0d, SBs checked %0d, killed SBs %0d, row reads %0d, averaged reads %0d",
             tokens_out, sb_checked, killed_out, rows_checked, avg_rows_checked);
    $display("averaged writes %0d (%0d after a kill), plane bytes %0d, split bursts %0d, kills %0d",
             avg_writes, late_writes, bytes_checked, split_bursts, kill_history.size());
    $display("clear cycles held by a beat %0d, averaging cycles held by port B %0d", clear_waits,
             avg_yields);
    $display("cycles %0d", cycle);
    $display("PASS");
    $finish;
  end

endmodule
