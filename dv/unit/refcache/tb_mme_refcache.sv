// ============================================================================
// tb_mme_refcache.sv : reference cache unit testbench
// ============================================================================

// Testbench-only waivers: integer arithmetic mixes widths on purpose, the
// counters start from declared values, and the responder queues kills that
// the broadcast process sends.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVENPROC */

module tb_mme_refcache;

  import mme_pkg::*;

  // ==========================================================================
  // Test parameters
  // ==========================================================================

  localparam int PipeDepth = 6;
  localparam longint WatchdogTime = 1_500_000;
  localparam int LatencyMin = 20;
  localparam int LatencySpan = 81;
  localparam int SlowPeriod = 2900;
  localparam int CandReads = 12;
  localparam int WinStripsTb = 14;
  localparam int ChainSession = 24;
  localparam int ChainSessions = 4;
  localparam int BackToBackMin = 100;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni;
  logic rst_start;
  bit   mid_reset = 1'b0;

  // the block reset of the mid-copy case comes from the refinement model
  assign rst_ni = rst_start && !mid_reset;

  always #5 clk_i = ~clk_i;

  logic                             kill_valid_i;
  kill_t                            kill_i;
  logic                             in_tok_valid_i;
  logic                             in_tok_ready_o;
  sb_token_t                        in_tok_i;
  logic                             out_tok_valid_o;
  logic                             out_tok_ready_i;
  sb_token_t                        out_tok_o;
  logic                             rd_req_valid_o;
  logic                             rd_req_ready_i;
  axi_rd_req_t                      rd_req_o;
  logic                             rd_rsp_valid_i;
  axi_rd_rsp_t                      rd_rsp_i;
  logic           [NumSessions-1:0] resident_o;
  logic                             win_req_valid_i;
  win_req_t                         win_req_i;
  logic                             win_ready_o;
  logic                             cand_rd_valid_i;
  cand_rd_req_t                     cand_rd_i;
  sample_row64_t                    cand_rd_data_o;
  logic                             copy_req_valid_i;
  logic                             copy_req_ready_o;
  copy_req_t                        copy_req_i;
  logic                             copy_ab_done_o;
  logic                             copy_block_done_o;
  logic                             copy_abort_i;
  logic                             part_done_valid_i;
  logic           [ PartitionW-1:0] part_done_i;
  logic                             reg_a_rd_valid_i;
  region_rd_req_t                   reg_a_rd_i;
  region_rows_t                     reg_a_rd_data_o;
  logic                             reg_b_rd_valid_i;
  region_rd_req_t                   reg_b_rd_i;
  region_rows_t                     reg_b_rd_data_o;

  mme_refcache dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .kill_valid_i     (kill_valid_i),
      .kill_i           (kill_i),
      .in_tok_valid_i   (in_tok_valid_i),
      .in_tok_ready_o   (in_tok_ready_o),
      .in_tok_i         (in_tok_i),
      .out_tok_valid_o  (out_tok_valid_o),
      .out_tok_ready_i  (out_tok_ready_i),
      .out_tok_o        (out_tok_o),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_req_o         (rd_req_o),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_i         (rd_rsp_i),
      .resident_o       (resident_o),
      .win_req_valid_i  (win_req_valid_i),
      .win_req_i        (win_req_i),
      .win_ready_o      (win_ready_o),
      .cand_rd_valid_i  (cand_rd_valid_i),
      .cand_rd_i        (cand_rd_i),
      .cand_rd_data_o   (cand_rd_data_o),
      .copy_req_valid_i (copy_req_valid_i),
      .copy_req_ready_o (copy_req_ready_o),
      .copy_req_i       (copy_req_i),
      .copy_ab_done_o   (copy_ab_done_o),
      .copy_block_done_o(copy_block_done_o),
      .copy_abort_i     (copy_abort_i),
      .part_done_valid_i(part_done_valid_i),
      .part_done_i      (part_done_i),
      .reg_a_rd_valid_i (reg_a_rd_valid_i),
      .reg_a_rd_i       (reg_a_rd_i),
      .reg_a_rd_data_o  (reg_a_rd_data_o),
      .reg_b_rd_valid_i (reg_b_rd_valid_i),
      .reg_b_rd_i       (reg_b_rd_i),
      .reg_b_rd_data_o  (reg_b_rd_data_o)
  );

  longint cycle = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogTime) $fatal(1, "FAIL watchdog at cycle %0d", cycle);
  end

  // ==========================================================================
  // Reference frames in a sparse memory
  // ==========================================================================

  typedef struct {
    longint addr;
    int     stride;
    int     width;
    int     height;
    bit     bd10;
  } frame_t;

  frame_t       frames     [$];
  logic   [7:0] mem        [longint];

  // every sample of a frame once more, unpacked from memory, so that the
  // read checkers need no memory lookup
  int           plane      [$][];
  int           plane_width[$];
  int           plane_last [$][2];

  function automatic void add_frame(longint addr, int width, int height, bit bd10, int stride);
    frame_t frame;
    int     samples[];
    int     last   [2];
    frame.addr   = addr;
    frame.width  = width;
    frame.height = height;
    frame.bd10   = bd10;
    frame.stride = stride;
    frames.push_back(frame);
    for (int row = 0; row < height; row++) begin
      for (int col = 0; col < stride; col++) begin
        mem[addr+longint'(row)*stride+col] = 8'($urandom);
      end
    end
    samples = new[width * height];
    for (int row = 0; row < height; row++) begin
      for (int col = 0; col < width; col++) begin
        longint sample_addr;
        sample_addr = addr + longint'(row) * stride + (bd10 ? 2 * col : col);
        samples[row*width+col] = bd10 ? int'({mem[sample_addr+1][1:0], mem[sample_addr]}) :
                                        int'(mem[sample_addr]);
      end
    end
    plane.push_back(samples);
    plane_width.push_back(width);
    last[0] = width - 1;
    last[1] = height - 1;
    plane_last.push_back(last);
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  // R(x, y) with the edge replicated for any distance
  function automatic int ref_sample(int frame_index, int x, int y);
    return plane[frame_index][clamp(y, 0, plane_last[frame_index][1]) * plane_width[frame_index] +
                              clamp(x, 0, plane_last[frame_index][0])];
  endfunction

  // ==========================================================================
  // Jobs and token sequence
  // ==========================================================================

  typedef struct {
    int session;
    int seq;
    int frame;
    bit search_en;
    bit slow;
    int fault_burst;
    int sb_cols;
    int sb_rows;
  } job_t;

  job_t      jobs               [          $];
  int        job_of             [NumSessions] [256];
  bit        killed             [NumSessions] [256];
  bit        faulted            [NumSessions] [256];
  int        next_seq           [NumSessions];
  sb_token_t tokens             [          $];
  int        directed_first;
  int        back_to_back_first;
  int        lru_first;
  int        lru_token_first;
  int        abort_first;
  int        abort_token_first;
  int        reset_first;
  int        reset_token_first;
  int        chain_first;
  int        chain_token_first;
  int        chain_sbs_left = 0;
  bit        pipe_idle = 1'b0;

  function automatic void add_job(int session, int frame, bit search_en, bit slow, int fault_burst);
    job_t job;
    job.session              = session;
    job.seq                  = next_seq[session];
    job.frame                = frame;
    job.search_en            = search_en;
    job.slow                 = slow;
    job.fault_burst          = fault_burst;
    job.sb_cols              = (frames[frame].width + 63) / 64;
    job.sb_rows              = (frames[frame].height + 63) / 64;
    next_seq[session]        = (next_seq[session] + 1) % 256;
    job_of[session][job.seq] = jobs.size();
    jobs.push_back(job);
  endfunction

  function automatic sb_token_t make_token(int job_index, int sb_index, bit job_end);
    sb_token_t token;
    job_t      job;
    frame_t    frame;
    job                  = jobs[job_index];
    frame                = frames[job.frame];
    token                = '0;
    token.kind           = job_end ? TokJobEnd : TokSb;
    token.status         = ErrNone;
    token.job.session    = job.session;
    token.job.job_seq    = job.seq;
    token.job.search_en  = job.search_en;
    token.job.bd10       = frame.bd10;
    token.job.width      = frame.width;
    token.job.height     = frame.height;
    token.job.sb_cols    = job.sb_cols;
    token.job.sb_rows    = job.sb_rows;
    token.job.range_x    = 64;
    token.job.range_y    = 32;
    token.job.ref_stride = frame.stride;
    token.job.ref_addr   = frame.addr;
    token.job.tag        = 32'(job_index);
    token.sb_x           = sb_index % job.sb_cols;
    token.sb_y           = sb_index / job.sb_cols;
    token.sb_index       = sb_index;
    token.first_in_job   = (sb_index == 0);
    token.last_in_job    = (sb_index == job.sb_cols * job.sb_rows - 1);
    token.partition      = 2'($urandom);
    return token;
  endfunction

  function automatic int token_job(sb_token_t token);
    return job_of[token.job.session][token.job.job_seq];
  endfunction

  // the testbench's own view of a kill broadcast
  function automatic bit kill_matches(sb_token_t token, kill_t kill);
    int offset;
    int span;
    offset = (int'(token.job.job_seq) - int'(kill.seq_first) + 256) % 256;
    span   = (int'(kill.seq_last) - int'(kill.seq_first) + 256) % 256;
    return (token.job.session == kill.session) && (offset <= span);
  endfunction

  function automatic sb_token_t kill_token(sb_token_t token, kill_t kill);
    sb_token_t result;
    result = token;
    if (kill_matches(token, kill)) begin
      result.kill = 1'b1;
      if (token.kind == TokJobEnd && token.status == ErrNone) begin
        result.status = (token.job.job_seq == kill.seq_first) ? kill.code : ErrFlushed;
      end else if (token.kind == TokJobEnd && token.status != ErrSessionReset &&
                   kill.code != ErrSessionReset &&
                   (token.job.job_seq != kill.seq_first || kill.code == ErrFlushed)) begin
        result.status = ErrFlushed;
      end
    end
    return result;
  endfunction

  // desc-like order: a quantum is up to 8 SBs of one session and ends at a job end
  task automatic build_sequence();
    int remaining[NumSessions];
    int current  [NumSessions] [$];
    int next_sb  [NumSessions];
    int active;
    for (int session = 0; session < NumSessions; session++) begin
      remaining[session] = 0;
      next_sb[session]   = 0;
    end
    for (int sb = 0; sb < jobs[0].sb_cols * jobs[0].sb_rows; sb++) begin
      tokens.push_back(make_token(0, sb, 1'b0));
    end
    tokens.push_back(make_token(0, 0, 1'b1));
    for (int index = 1; index < back_to_back_first; index++) begin
      current[jobs[index].session].push_back(index);
      remaining[jobs[index].session]++;
    end
    active = 0;
    for (int session = 0; session < NumSessions; session++) begin
      if (remaining[session] != 0) active++;
    end
    while (active != 0) begin
      int session;
      int quantum;
      int job_index;
      do session = $urandom_range(NumSessions - 1); while (remaining[session] == 0);
      quantum   = $urandom_range(8, 1);
      job_index = current[session][0];
      while (quantum != 0 &&
             next_sb[session] < jobs[job_index].sb_cols * jobs[job_index].sb_rows) begin
        tokens.push_back(make_token(job_index, next_sb[session], 1'b0));
        next_sb[session]++;
        quantum--;
      end
      if (next_sb[session] == jobs[job_index].sb_cols * jobs[job_index].sb_rows) begin
        tokens.push_back(make_token(job_index, 0, 1'b1));
        void'(current[session].pop_front());
        next_sb[session] = 0;
        remaining[session]--;
        if (remaining[session] == 0) active--;
      end
    end

    // back-to-back jobs of one session on small frames, each a new reference
    for (int index = back_to_back_first; index < directed_first; index++) begin
      for (int sb = 0; sb < jobs[index].sb_cols * jobs[index].sb_rows; sb++) begin
        tokens.push_back(make_token(index, sb, 1'b0));
      end
      tokens.push_back(make_token(index, 0, 1'b1));
    end

    // five sessions on four partitions: the first one loses its partition
    // at SB (1,1) and comes back for SB (2,1), a full-window refill
    for (int sb = 0; sb < 7; sb++) tokens.push_back(make_token(directed_first, sb, 1'b0));
    for (int index = directed_first + 1; index < lru_first; index++) begin
      tokens.push_back(make_token(index, 0, 1'b0));
      tokens.push_back(make_token(index, 0, 1'b1));
    end
    for (int sb = 7; sb < jobs[directed_first].sb_cols * jobs[directed_first].sb_rows; sb++) begin
      tokens.push_back(make_token(directed_first, sb, 1'b0));
    end
    tokens.push_back(make_token(directed_first, 0, 1'b1));

    // one-SB jobs sent one at a time, so every partition is free at each
    // choice and the victim is the least recently used one
    lru_token_first = tokens.size();
    for (int index = lru_first; index < abort_first; index++) begin
      tokens.push_back(make_token(index, 0, 1'b0));
      tokens.push_back(make_token(index, 0, 1'b1));
    end

    // one SB for each directed copy_abort cycle, in order
    abort_token_first = tokens.size();
    for (int sb = 0; sb < jobs[abort_first].sb_cols * jobs[abort_first].sb_rows; sb++) begin
      tokens.push_back(make_token(abort_first, sb, 1'b0));
    end
    tokens.push_back(make_token(abort_first, 0, 1'b1));

    // a block reset in the copy of one SB, then the next job's SB, one at a time
    reset_token_first = tokens.size();
    for (int index = reset_first; index < chain_first; index++) begin
      tokens.push_back(make_token(index, 6, 1'b0));
      tokens.push_back(make_token(index, 0, 1'b1));
    end

    // chain sessions in turn, one SB each, every job ended after its last SB
    chain_token_first = tokens.size();
    begin
      int chain_jobs[ChainSessions][$];
      int chain_next[ChainSessions];
      int left;
      left = 0;
      for (int index = chain_first; index < jobs.size(); index++) begin
        chain_jobs[jobs[index].session-ChainSession].push_back(index);
        left += jobs[index].sb_cols * jobs[index].sb_rows;
      end
      chain_sbs_left = left;
      for (int session = 0; session < ChainSessions; session++) chain_next[session] = 0;
      while (left != 0) begin
        for (int session = 0; session < ChainSessions; session++) begin
          int job_index;
          if (chain_jobs[session].size() == 0) continue;
          job_index = chain_jobs[session][0];
          tokens.push_back(make_token(job_index, chain_next[session], 1'b0));
          chain_next[session]++;
          left--;
          if (chain_next[session] == jobs[job_index].sb_cols * jobs[job_index].sb_rows) begin
            tokens.push_back(make_token(job_index, 0, 1'b1));
            void'(chain_jobs[session].pop_front());
            chain_next[session] = 0;
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Kill broadcast
  // ==========================================================================

  typedef struct {
    longint due;
    kill_t  kill;
  } pending_kill_t;

  pending_kill_t pending_kills  [$];
  int            kills_sent = 0;

  // a job counts as killed from the cycle its broadcast is on the port
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      kill_valid_i <= 1'b0;
      kill_i       <= '0;
    end else begin
      if (kill_valid_i) begin
        for (int offset = 0; offset <= int'(8'(kill_i.seq_last - kill_i.seq_first)); offset++) begin
          killed[kill_i.session][8'(kill_i.seq_first+8'(offset))] = 1'b1;
        end
      end
      kill_valid_i <= 1'b0;
      if (pending_kills.size() != 0 && pending_kills[0].due <= cycle) begin
        kill_valid_i <= 1'b1;
        kill_i       <= pending_kills[0].kill;
        void'(pending_kills.pop_front());
        kills_sent++;
      end
    end
  end

  // ==========================================================================
  // Token source (descriptor engine side)
  // ==========================================================================

  int tokens_sent = 0;

  // Bench processes drive at the falling edge, so a request seen with its
  // ready at that edge is taken at the next rising edge.
  initial begin
    in_tok_valid_i = 1'b0;
    in_tok_i       = '0;
    @(posedge rst_ni);
    repeat (3) @(negedge clk_i);
    foreach (tokens[index]) begin
      sb_token_t token;
      token = tokens[index];
      if ((index >= lru_token_first && index < abort_token_first) ||
          (index >= reset_token_first && index <= chain_token_first)) begin
        wait (pipe_idle);
        repeat (20) @(negedge clk_i);
      end
      if (killed[token.job.session][token.job.job_seq]) begin
        token.kill = 1'b1;
        if (token.kind == TokJobEnd) token.status = ErrFlushed;
      end
      repeat ($urandom_range(2)) @(negedge clk_i);
      in_tok_valid_i = 1'b1;
      in_tok_i       = token;
      while (!in_tok_ready_o) begin
        if (kill_valid_i) begin
          token    = kill_token(token, kill_i);
          in_tok_i = token;
        end
        @(negedge clk_i);
      end
      token_in_cycle[sb_key(token.job.session, token.job.job_seq, token.sb_x, token.sb_y)] = cycle;
      @(negedge clk_i);
      in_tok_valid_i = 1'b0;
      tokens_sent++;
    end
  end

  // ==========================================================================
  // Token sink (source unit side) and ownership checks
  // ==========================================================================

  sb_token_t pipe_q                [            $];
  bit        pipe_counted_q        [            $];
  int        in_flight = 0;
  int        tokens_seen = 0;
  int        part_session          [NumPartitions];
  int        part_count            [NumPartitions];
  longint    resident_check_due    [            $];
  int        resident_check_session[            $];
  int        switches = 0;
  longint    switch_keys           [            $];
  int        switch_jobs           [            $];
  int        last_part_of          [  NumSessions];
  longint    part_used             [NumPartitions];
  int        lru_checked = 0;

  // A resident session gets its own partition back. Any other session takes
  // the partition whose last SB is the oldest.
  function automatic void check_replacement(sb_token_t token);
    int expected;
    expected = -1;
    for (int part = 0; part < NumPartitions; part++) begin
      if (part_session[part] == int'(token.job.session)) expected = part;
    end
    if (expected < 0) begin
      for (int part = 0; part < NumPartitions; part++) begin
        if (part_used[part] < 0) $fatal(1, "FAIL partition %0d unused before the replacement check", part);
        if (expected < 0 || part_used[part] < part_used[expected]) expected = part;
      end
    end
    if (int'(token.partition) != expected) begin
      $fatal(1, "FAIL replacement order: session %0d placed in partition %0d, expected %0d",
             token.job.session, token.partition, expected);
    end
    lru_checked++;
  endfunction

  initial begin
    for (int part = 0; part < NumPartitions; part++) begin
      part_session[part] = -1;
      part_count[part]   = 0;
      part_used[part]    = -1;
    end
    for (int session = 0; session < NumSessions; session++) last_part_of[session] = -1;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      out_tok_ready_i <= 1'b0;
    end else begin
      if (out_tok_valid_o && out_tok_ready_i) begin
        sb_token_t token;
        sb_token_t expected;
        token = out_tok_o;
        if (kill_valid_i) token = kill_token(token, kill_i);
        expected = tokens[tokens_seen];
        if (token.kind != expected.kind || token.job.session != expected.job.session ||
            token.job.job_seq != expected.job.job_seq || token.sb_index != expected.sb_index) begin
          $fatal(
              1,
              "FAIL token %0d out of order: got %0d/%0d/%0d kind %0d expected %0d/%0d/%0d kind %0d",
              tokens_seen, token.job.session, token.job.job_seq, token.sb_index, token.kind,
              expected.job.session, expected.job.job_seq, expected.sb_index, expected.kind);
        end
        if (killed[token.job.session][token.job.job_seq] && !token.kill) begin
          $fatal(1, "FAIL token %0d of a killed job left without kill", tokens_seen);
        end
        if (token.kind == TokJobEnd && token.kill && token.status == ErrNone) begin
          $fatal(1, "FAIL killed job-end token %0d has no status", tokens_seen);
        end
        if (token.kind == TokSb && token.job.search_en && !token.kill) begin
          int part;
          part = token.partition;
          if (tokens_seen >= lru_token_first && tokens_seen < abort_token_first) begin
            check_replacement(token);
          end
          sb_part[sb_key(token.job.session, token.job.job_seq, token.sb_x, token.sb_y)] = part;
          part_used[part] = cycle;
          if (part_count[part] != 0 && part_session[part] != token.job.session) begin
            $fatal(1, "FAIL partition %0d shared by sessions %0d and %0d", part,
                   part_session[part], token.job.session);
          end
          if (last_part_of[token.job.session] != part ||
              part_session[part] != token.job.session) begin
            switches++;
            switch_keys.push_back(sb_key(
                                  token.job.session, token.job.job_seq, token.sb_x, token.sb_y));
            switch_jobs.push_back(token_job(token));
          end
          part_session[part] = token.job.session;
          part_count[part]++;
          last_part_of[token.job.session] = part;
          resident_check_due.push_back(cycle + 3);
          resident_check_session.push_back(token.job.session);
        end
        pipe_q.push_back(token);
        pipe_counted_q.push_back(token.kind == TokSb && token.job.search_en && !token.kill);
        tokens_seen++;
      end
      if (resident_check_due.size() != 0 && resident_check_due[0] <= cycle) begin
        if (!resident_o[resident_check_session[0]]) begin
          $fatal(1, "FAIL session %0d not resident", resident_check_session[0]);
        end
        void'(resident_check_due.pop_front());
        void'(resident_check_session.pop_front());
      end
      if ($countones(resident_o) > NumPartitions) $fatal(1, "FAIL too many resident sessions");
      out_tok_ready_i <= ($urandom_range(3) != 0) && (pipe_q.size() + in_flight < PipeDepth);
    end
  end

  // ==========================================================================
  // AXI read responder
  // ==========================================================================

  typedef struct {
    longint addr;
    int     beats;
    int     beat;
    int     tag;
    longint due;
    err_e   err;
    int     job;
  } burst_t;

  burst_t bursts           [ $];
  bit     tag_out          [32];
  int     job_bursts       [ $];
  longint beats_total = 0;
  longint bursts_total = 0;
  int     error_bursts = 0;

  function automatic void check_request(axi_rd_req_t req, int job_index);
    frame_t frame;
    longint offset;
    int     row;
    int     byte_col;
    int     row_bytes;
    frame = frames[jobs[job_index].frame];
    if (req.addr[4:0] != 0) $fatal(1, "FAIL unaligned fill 0x%0h", req.addr);
    if (req.len > 15) $fatal(1, "FAIL fill burst of %0d beats", req.len + 1);
    if ((req.addr & 40'hFFF) + (req.len + 1) * 32 > 4096) begin
      $fatal(1, "FAIL fill 0x%0h crosses 4 KiB", req.addr);
    end
    offset    = longint'(req.addr) - frame.addr;
    row       = int'(offset / frame.stride);
    byte_col  = int'(offset % frame.stride);
    row_bytes = ((frame.width * (frame.bd10 ? 2 : 1)) + 31) / 32 * 32;
    if (offset < 0 || row >= frame.height || byte_col + (req.len + 1) * 32 > row_bytes) begin
      $fatal(1, "FAIL fill 0x%0h outside the frame of job %0d", req.addr, job_index);
    end
  endfunction

  initial begin
    for (int index = 0; index < 128; index++) job_bursts.push_back(0);
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_req_ready_i <= 1'b0;
      rd_rsp_valid_i <= 1'b0;
      rd_rsp_i       <= '0;
    end else begin
      if (rd_req_valid_o && rd_req_ready_i) begin
        burst_t burst;
        int     job_index;
        job_index = job_of[rd_req_o.session][rd_req_o.job_seq];
        check_request(rd_req_o, job_index);
        if (tag_out[rd_req_o.tag]) $fatal(1, "FAIL tag %0d reused", rd_req_o.tag);
        tag_out[rd_req_o.tag] = 1'b1;
        burst.addr = rd_req_o.addr;
        burst.beats = rd_req_o.len + 1;
        burst.beat = 0;
        burst.tag = rd_req_o.tag;
        burst.due = cycle + LatencyMin + $urandom_range(LatencySpan - 1);
        burst.job = job_index;
        burst.err = ErrNone;
        job_bursts[job_index]++;
        if (job_bursts[job_index] == jobs[job_index].fault_burst) begin
          burst.err = ErrReadError;
          faulted[rd_req_o.session][rd_req_o.job_seq] = 1'b1;
          error_bursts++;
        end
        bursts.push_back(burst);
        beats_total += burst.beats;
        bursts_total++;
      end
      rd_req_ready_i <= ($urandom_range(3) != 0);

      rd_rsp_valid_i <= 1'b0;
      if (bursts.size() != 0 && $urandom_range(9) != 0) begin
        int ready[$];
        ready.delete();
        foreach (bursts[index]) if (bursts[index].due <= cycle) ready.push_back(index);
        if (ready.size() != 0) begin
          int          pick;
          axi_rd_rsp_t rsp;
          pick = ready[$urandom_range(ready.size()-1)];
          for (int lane = 0; lane < 32; lane++) begin
            rsp.data[lane*8+:8] = mem.exists(bursts[pick].addr + 32 * bursts[pick].beat + lane) ?
                mem[bursts[pick].addr+32*bursts[pick].beat+lane] : 8'($urandom);
          end
          rsp.tag  = bursts[pick].tag;
          rsp.err  = bursts[pick].err;
          rsp.last = (bursts[pick].beat == bursts[pick].beats - 1);
          rd_rsp_valid_i <= 1'b1;
          rd_rsp_i       <= rsp;
          bursts[pick].beat++;
          if (rsp.last) begin
            tag_out[rsp.tag] = 1'b0;
            if (rsp.err != ErrNone) begin
              pending_kill_t kill;
              kill.due            = cycle + 4;
              kill.kill.session   = jobs[bursts[pick].job].session;
              kill.kill.seq_first = jobs[bursts[pick].job].seq;
              kill.kill.seq_last  = 8'(jobs[bursts[pick].job].seq + 2);
              kill.kill.code      = ErrReadError;
              pending_kills.push_back(kill);
            end
            bursts.delete(pick);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Fill measurement (reads DUT internals, never used for expected data)
  // ==========================================================================

  typedef struct {
    int     beats;
    longint first_issue;
    longint last_issue;
  } fill_stat_t;

  fill_stat_t fill_stats[longint];

  function automatic longint sb_key(int session, int seq, int sb_x, int sb_y);
    return ((longint'(session) * 256 + seq) * 64 + sb_x) * 64 + sb_y;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && dut.u_fill.load_burst) begin
      longint key;
      key = sb_key(
        dut.u_fill.active_q.job.session,
        dut.u_fill.active_q.job.job_seq,
        dut.u_fill.active_q.sb_x,
        dut.u_fill.active_q.sb_y
      );
      if (!fill_stats.exists(key)) begin
        fill_stats[key].beats       = 0;
        fill_stats[key].first_issue = cycle;
      end
      fill_stats[key].beats += dut.u_fill.burst_beats;
      fill_stats[key].last_issue = cycle;
    end
  end

  // ==========================================================================
  // Read checkers
  // ==========================================================================

  typedef struct {
    bit valid;
    int job;
    int x;
    int y;
  } cand_check_t;

  // Regions 0 (A) and 1 to 4 (B0 to B3) of a slot. Read forms 0 to 4 read
  // one region, forms 5 and 6 are the pair reads of B0|B1 and B2|B3, form 7
  // reads one block region and form 8 the four block regions of a block row.
  localparam int NumRegionsTb = 5;
  localparam int NumForms = 9;
  localparam int FormBlock = 7;
  localparam int FormBlockRow = 8;
  localparam int BlockRowsTb = 23;
  localparam int RegionReads = 272;
  localparam int BlockReads = 832;
  localparam int AbDoneAt = 275;
  localparam int BlockDoneAt = 1107;

  typedef struct {
    int job;
    int sb_x;
    int sb_y;
    int center_x[NumRegionsTb];
    int center_y[NumRegionsTb];
    int block_x[2][NumBlocks];
    int block_y[2][NumBlocks];
    bit ab_ok;
    bit block_ok;
  } slot_info_t;

  typedef struct {
    bit         valid;
    slot_info_t info;
    int         form;
    int         row;
    int         block;
    int         second;
  } region_check_t;

  int            cand_job;
  cand_check_t   cand_pipe               [2];
  slot_info_t    region_a_info;
  slot_info_t    region_b_info;
  int            region_a_form;
  int            region_b_form;
  region_check_t a_pipe                  [2];
  region_check_t b_pipe                  [2];
  longint        cand_checked = 0;
  longint        region_rows_checked = 0;
  longint        form_checked            [2] [NumForms];
  longint        past_end_checked = 0;

  function automatic bit job_usable(int job_index);
    return !faulted[jobs[job_index].session][jobs[job_index].seq] &&
           !killed[jobs[job_index].session][jobs[job_index].seq];
  endfunction

  function automatic bit form_is_block(int form);
    return form >= FormBlock;
  endfunction

  function automatic int form_region(int form);
    if (form_is_block(form)) return form == FormBlock ? RegionK : RegionKRow;
    if (form < NumRegionsTb) return form;
    return (form == NumRegionsTb) ? 1 : 3;
  endfunction

  function automatic bit form_pair(int form);
    return form >= NumRegionsTb && !form_is_block(form);
  endfunction

  function automatic int region_size(int region);
    return (region == 0) ? RegionSize : QuadRegionSize;
  endfunction

  function automatic string form_name(int form);
    if (form == 0) return "A";
    if (form == FormBlock) return "K";
    if (form == FormBlockRow) return "K row";
    if (form_pair(form)) return $sformatf("B%0d|B%0d", form_region(form) - 1, form_region(form));
    return $sformatf("B%0d", form - 1);
  endfunction

  // first frame sample of a region, before clamping
  function automatic int region_x(slot_info_t info, int region);
    if (region == 0) return 64 * info.sb_x + info.center_x[0] - 8;
    return 64 * info.sb_x + 32 * ((region - 1) % 2) + info.center_x[region] - 8;
  endfunction

  function automatic int region_y(slot_info_t info, int region);
    if (region == 0) return 64 * info.sb_y + info.center_y[0] - 8;
    return 64 * info.sb_y + 32 * ((region - 1) / 2) + info.center_y[region] - 8;
  endfunction

  // first frame sample of block region (block, second), before clamping
  function automatic int block_x(slot_info_t info, int block, int second);
    return 64 * info.sb_x + 16 * (block % 4) + info.block_x[second][block] - BlockMargin;
  endfunction

  function automatic int block_y(slot_info_t info, int block, int second);
    return 64 * info.sb_y + 16 * (block / 4) + info.block_y[second][block] - BlockMargin;
  endfunction

  // a row past the region reads the row of the same bank in its last group
  function automatic int region_row(int region, int row);
    int size;
    size = region_size(region);
    return (row < size) ? row : size - PortRows + row % PortRows;
  endfunction

  function automatic int region_sample(slot_info_t info, int region, int row, int col);
    return ref_sample(jobs[info.job].frame, region_x(info, region) + col,
                      region_y(info, region) + region_row(region, row));
  endfunction

  function automatic int block_sample(slot_info_t info, int block, int second, int row, int col);
    return ref_sample(jobs[info.job].frame, block_x(info, block, second) + col,
                      block_y(info, block, second) + row);
  endfunction

  task automatic check_block(int port, region_check_t check, region_rows_t data);
    for (int offset = 0; offset < PortRows; offset++) begin
      int row;
      row = check.row + offset;
      for (int lane = 0; lane < RegionSize; lane++) begin
        int block;
        int col;
        int expected;
        if (check.form == FormBlock) begin
          if (lane >= BlockRegionSize) continue;
          block = check.block;
          col   = lane;
        end else begin
          if (lane < 4 || lane >= 4 + 4 * 18) continue;
          block = 4 * (check.block / 4) + (lane - 4) / 18;
          col   = 4 + (lane - 4) % 18;
        end
        expected = block_sample(check.info, block, check.second, row, col);
        if (int'(data[offset][lane]) != expected) begin
          $fatal(1,
                 "FAIL block port %s %s block %0d second %0d row %0d lane %0d: got %0d expected %0d (job %0d sb %0d,%0d)",
                 port ? "B" : "A", form_name(check.form), check.block, check.second, row, lane,
                 data[offset][lane], expected, check.info.job, check.info.sb_x, check.info.sb_y);
        end
      end
      region_rows_checked++;
    end
    form_checked[port][check.form]++;
  endtask

  task automatic check_region(int port, region_check_t check, region_rows_t data);
    int cols;
    if (!check.valid || !job_usable(check.info.job)) return;
    if (form_is_block(check.form)) begin
      if (check.info.block_ok) check_block(port, check, data);
      return;
    end
    if (!check.info.ab_ok) return;
    cols = (check.form == 0 || form_pair(check.form)) ? RegionSize : QuadRegionSize;
    for (int offset = 0; offset < PortRows; offset++) begin
      int row;
      row = check.row + offset;
      for (int col = 0; col < cols; col++) begin
        int region;
        int region_col;
        int expected;
        region     = form_region(check.form);
        region_col = col;
        if (form_pair(check.form)) begin
          region     = region + col / PairCols;
          region_col = PairColFirst + col % PairCols;
        end
        expected = region_sample(check.info, region, row, region_col);
        if (int'(data[offset][col]) != expected) begin
          $fatal(1,
                 "FAIL region port %s %s row %0d col %0d: got %0d expected %0d (job %0d sb %0d,%0d)",
                 port ? "B" : "A", form_name(check.form), row, col, data[offset][col], expected,
                 check.info.job, check.info.sb_x, check.info.sb_y);
        end
      end
      if (row >= region_size(form_region(check.form))) past_end_checked++;
      region_rows_checked++;
    end
    form_checked[port][check.form]++;
  endtask

  always @(posedge clk_i) begin
    if (cand_pipe[1].valid && job_usable(cand_pipe[1].job)) begin
      for (int lane = 0; lane < SbSize; lane++) begin
        int expected;
        expected = ref_sample(jobs[cand_pipe[1].job].frame, cand_pipe[1].x + lane, cand_pipe[1].y);
        if (int'(cand_rd_data_o[lane]) != expected) begin
          $fatal(1, "FAIL cand_rd x %0d y %0d lane %0d: got %0d expected %0d (job %0d)",
                 cand_pipe[1].x, cand_pipe[1].y, lane, cand_rd_data_o[lane], expected,
                 cand_pipe[1].job);
        end
      end
      cand_checked++;
    end
    check_region(0, a_pipe[1], reg_a_rd_data_o);
    check_region(1, b_pipe[1], reg_b_rd_data_o);

    cand_pipe[1]       = cand_pipe[0];
    cand_pipe[0].valid = rst_ni && cand_rd_valid_i;
    cand_pipe[0].job   = cand_job;
    cand_pipe[0].x     = int'(cand_rd_i.x);
    cand_pipe[0].y     = int'(cand_rd_i.y);

    a_pipe[1]          = a_pipe[0];
    a_pipe[0].info     = region_a_info;
    a_pipe[0].form     = region_a_form;
    a_pipe[0].valid    = rst_ni && reg_a_rd_valid_i;
    a_pipe[0].row      = int'(reg_a_rd_i.row);
    a_pipe[0].block    = int'(reg_a_rd_i.block);
    a_pipe[0].second   = int'(reg_a_rd_i.second);
    b_pipe[1]          = b_pipe[0];
    b_pipe[0].info     = region_b_info;
    b_pipe[0].form     = region_b_form;
    b_pipe[0].valid    = rst_ni && reg_b_rd_valid_i;
    b_pipe[0].row      = int'(reg_b_rd_i.row);
    b_pipe[0].block    = int'(reg_b_rd_i.block);
    b_pipe[0].second   = int'(reg_b_rd_i.second);
  end

  // ==========================================================================
  // Copy monitor: reads, writes, pulses and abort outcomes
  // ==========================================================================

  // The engine's read grants and bank writes are taken from DUT internals
  // for counting only, never for expected data.
  typedef struct {
    longint accept;
    longint abort_at;
    longint ab_done;
    longint block_done;
    longint last_region_read;
    longint last_block_read;
    int     part;
    int     slot;
    int     region_reads;
    int     block_reads;
    int     region_writes;
    int     block_writes;
    int     reads_in_abort;
    int     cand_reads;
    int     writes_after_done;
  } copy_rec_t;

  copy_rec_t copy_rec;
  copy_rec_t last_copy;
  bit        copy_active = 1'b0;
  int        copies_requested = 0;
  int        copies_finished = 0;
  int        copies_reset = 0;
  int        ab_done_count = 0;
  int        copy_part_tb = 0;
  int        aborts_region = 0;
  int        aborts_block = 0;
  int        aborts_ignored = 0;
  int        complete_copies = 0;
  int        back_to_back_accepts = 0;
  bit        request_in_copy = 1'b0;
  bit        frac_active = 1'b0;
  int        frac_slot_now = 0;
  bit        b_throughout = 1'b0;
  int        b_throughout_copies = 0;
  longint    copy_rows_beside_a = 0;
  longint    copy_rows_beside_b = 0;
  longint    block_words_beside_b = 0;
  longint    copy_key = 0;
  longint    release_cycle[longint];

  // outcome of a copy by the rules of the abort handshake
  task automatic check_copy(copy_rec_t rec);
    longint exp_ab;
    longint exp_block;
    int     exp_region;
    int     exp_blocks;
    int     reads;
    if (rec.reads_in_abort != 0) $fatal(1, "FAIL %0d copy reads with copy_abort high", rec.reads_in_abort);
    if (rec.writes_after_done != 0) $fatal(1, "FAIL copy writes after copy_block_done");
    reads = (rec.abort_at < 0) ? RegionReads + BlockReads : int'(rec.abort_at - rec.accept - 1);
    if (reads >= RegionReads + BlockReads) begin
      exp_region = RegionReads;
      exp_blocks = BlockReads;
      exp_ab     = rec.accept + AbDoneAt;
      exp_block  = rec.accept + BlockDoneAt;
      if (rec.abort_at >= 0) aborts_ignored++;
      complete_copies++;
    end else if (reads >= RegionReads) begin
      exp_region = RegionReads;
      exp_blocks = reads - RegionReads;
      exp_ab     = rec.accept + AbDoneAt;
      exp_block  = rec.abort_at + 3;
      aborts_block++;
    end else begin
      exp_region = reads;
      exp_blocks = 0;
      exp_ab     = rec.abort_at + 3;
      exp_block  = rec.abort_at + 3;
      aborts_region++;
    end
    if (rec.region_reads != exp_region || rec.block_reads != exp_blocks) begin
      $fatal(1, "FAIL copy accepted at %0d, abort at %0d: %0d and %0d reads, expected %0d and %0d",
             rec.accept, rec.abort_at, rec.region_reads, rec.block_reads, exp_region, exp_blocks);
    end
    if (rec.region_writes != rec.region_reads || rec.block_writes != rec.block_reads / 4) begin
      $fatal(1, "FAIL copy accepted at %0d: %0d region rows and %0d block words written for %0d and %0d reads",
             rec.accept, rec.region_writes, rec.block_writes, rec.region_reads, rec.block_reads);
    end
    // the cycle figures hold when no candidate read took the read path
    if (rec.cand_reads == 0 && (rec.ab_done != exp_ab || rec.block_done != exp_block)) begin
      $fatal(1, "FAIL copy accepted at %0d, abort at %0d: pulses at +%0d and +%0d, expected +%0d and +%0d",
             rec.accept, rec.abort_at, rec.ab_done - rec.accept, rec.block_done - rec.accept,
             exp_ab - rec.accept, exp_block - rec.accept);
    end
    if (rec.abort_at >= 0 && reads < RegionReads + BlockReads && rec.block_done > rec.abort_at + 3) begin
      $fatal(1, "FAIL copy_block_done %0d cycles after copy_abort", rec.block_done - rec.abort_at);
    end
  endtask

  // a pulse that has not come by its last allowed cycle fails at once
  task automatic overdue_pulses();
    longint reads;
    if (copy_rec.abort_at >= 0) begin
      reads = copy_rec.abort_at - copy_rec.accept - 1;
      if (reads < RegionReads + BlockReads && cycle > copy_rec.abort_at + 3 && !copy_block_done_o) begin
        $fatal(1, "FAIL no copy_block_done within 3 cycles of copy_abort at %0d", copy_rec.abort_at);
      end
      if (reads < RegionReads && cycle > copy_rec.abort_at + 3 && copy_rec.ab_done < 0 &&
          !copy_ab_done_o) begin
        $fatal(1, "FAIL no copy_ab_done within 3 cycles of copy_abort at %0d", copy_rec.abort_at);
      end
    end
    if (copy_rec.cand_reads == 0 && cycle > copy_rec.accept + BlockDoneAt && !copy_block_done_o) begin
      $fatal(1, "FAIL no copy_block_done %0d cycles after the request", BlockDoneAt);
    end
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      copy_active     = 1'b0;
      request_in_copy = 1'b0;
    end else begin
      if (copy_req_valid_i && copy_req_ready_o) begin
        if (copy_active) $fatal(1, "FAIL copy request accepted while a copy runs");

        // raised while the copy before ran, or at most a cycle after it ended
        if (request_in_copy || (copies_finished != 0 && cycle <= last_copy.block_done + 2)) begin
          back_to_back_accepts++;
        end
        request_in_copy            = 1'b0;
        copy_rec.accept            = cycle;
        copy_rec.abort_at          = -1;
        copy_rec.ab_done           = -1;
        copy_rec.block_done        = -1;
        copy_rec.last_region_read  = -1;
        copy_rec.last_block_read   = -1;
        copy_rec.part              = int'(copy_req_i.partition);
        copy_rec.slot              = int'(copy_req_i.slot);
        copy_rec.region_reads      = 0;
        copy_rec.block_reads       = 0;
        copy_rec.region_writes     = 0;
        copy_rec.block_writes      = 0;
        copy_rec.reads_in_abort    = 0;
        copy_rec.cand_reads        = 0;
        copy_rec.writes_after_done = 0;
        copy_part_tb               = copy_rec.part;
        copy_active                = 1'b1;
        b_throughout = frac_active && (frac_slot_now != copy_rec.slot);
      end else if (copy_active) begin
        if (copy_req_valid_i) request_in_copy = 1'b1;
        if (copy_abort_i && copy_rec.abort_at < 0) copy_rec.abort_at = cycle;
        if (dut.u_copy.read_go) begin
          if (copy_abort_i) copy_rec.reads_in_abort++;
          if (dut.u_copy.phase_q == dut.u_copy.PhaseRegion) begin
            copy_rec.region_reads++;
            copy_rec.last_region_read = cycle;
          end else begin
            copy_rec.block_reads++;
            copy_rec.last_block_read = cycle;
          end
        end
        if (cand_rd_valid_i) copy_rec.cand_reads++;
        if (!frac_active || frac_slot_now == copy_rec.slot) b_throughout = 1'b0;
        overdue_pulses();
      end
      if (copy_active) begin
        if (dut.region_wr_valid) copy_rec.region_writes++;
        if (dut.block_wr_valid) copy_rec.block_writes++;
        if (dut.region_wr_valid && reg_a_rd_valid_i) copy_rows_beside_a++;
        if (dut.region_wr_valid && reg_b_rd_valid_i) copy_rows_beside_b++;
        if (dut.block_wr_valid && reg_b_rd_valid_i) block_words_beside_b++;
      end else if (dut.region_wr_valid || dut.block_wr_valid) begin
        $fatal(1, "FAIL region write with no copy");
      end
      if (copy_ab_done_o) begin
        if (!copy_active || copy_rec.ab_done >= 0) $fatal(1, "FAIL copy_ab_done without its request");
        copy_rec.ab_done = cycle;
        ab_done_count++;
      end
      if (copy_block_done_o) begin
        if (!copy_active || copy_rec.ab_done < 0) begin
          $fatal(1, "FAIL copy_block_done without its request or before copy_ab_done");
        end
        copy_rec.block_done = cycle;
        release_cycle[copy_key] = cycle;
        check_copy(copy_rec);
        if (b_throughout) b_throughout_copies++;
        last_copy = copy_rec;
        copy_active = 1'b0;
        copies_finished++;
      end
    end
  end

  // ==========================================================================
  // Release count of each partition
  // ==========================================================================

  // A copied SB advances its partition's count at copy_block_done, any other
  // SB at its part_done, and the part_done of a copied SB changes nothing.
  bit part_done_copied = 1'b0;
  int release_pending  [NumPartitions];
  int release_last     [NumPartitions];
  int releases_at_copy = 0;
  int releases_at_done = 0;
  int absorbed_dones = 0;
  int quick_dones = 0;

  function automatic int release_count(int part);
    case (part)
      0: return int'(dut.g_part[0].u_part.release_count_q);
      1: return int'(dut.g_part[1].u_part.release_count_q);
      2: return int'(dut.g_part[2].u_part.release_count_q);
      default: return int'(dut.g_part[3].u_part.release_count_q);
    endcase
  endfunction

  always @(posedge clk_i) begin
    for (int part = 0; part < NumPartitions; part++) begin
      if (!rst_ni) begin
        release_pending[part] = 0;
        release_last[part]    = 0;
        continue;
      end
      if (release_count(part) != (release_last[part] + release_pending[part]) % 256) begin
        $fatal(1, "FAIL partition %0d release count %0d, expected %0d", part, release_count(part),
               (release_last[part] + release_pending[part]) % 256);
      end
      release_last[part]    = release_count(part);
      release_pending[part] = 0;
      if (copy_block_done_o && copy_part_tb == part) begin
        release_pending[part]++;
        releases_at_copy++;
      end
      if (part_done_valid_i && int'(part_done_i) == part) begin
        if (part_done_copied) begin
          absorbed_dones++;
          if (cycle == last_copy.block_done + 1) quick_dones++;
        end else begin
          release_pending[part]++;
          releases_at_done++;
        end
      end
    end
  end

  // ==========================================================================
  // Refinement model: window, candidate rows, region copy, port A
  // ==========================================================================

  slot_info_t slot_info               [2];
  bit         slot_busy               [2];
  slot_info_t frac_q                  [$];
  int         frac_slot_q             [$];
  int         tokens_done = 0;
  int         sbs_searched = 0;
  int         back_to_back_copies = 0;
  int         edge_copies = 0;
  int         block_edges             [4];
  int         block_limits = 0;
  longint     lead_last               [longint];
  longint     lead_first              [longint];
  longint     win_wait                [longint];
  longint     token_in_cycle          [longint];
  int         sb_part                 [longint];

  // abort plans: none, random, relative to acceptance, copy_ab_done or
  // copy_block_done, while no request is held, and a block reset
  typedef enum int {
    PlanNone,
    PlanRandom,
    PlanAccept,
    PlanAb,
    PlanBlock,
    PlanIdle,
    PlanReset
  } plan_e;

  typedef struct {
    plan_e kind;
    int    offset;
  } plan_t;

  function automatic int pick_center(int range);
    int choice;
    choice = $urandom_range(3);
    if (choice == 0) return -range;
    if (choice == 1) return range;
    return $urandom_range(2 * range) - range;
  endfunction

  // centers A, B0 to B3 and the block centers, some B equal to A and some
  // K1 equal to K0 as when a coarse scan has a single offset
  function automatic slot_info_t new_slot_info(int job_index, sb_token_t token);
    slot_info_t info;
    info.job      = job_index;
    info.sb_x     = token.sb_x;
    info.sb_y     = token.sb_y;
    info.ab_ok    = 1'b1;
    info.block_ok = 1'b1;
    for (int region = 0; region < NumRegionsTb; region++) begin
      info.center_x[region] = pick_center(64);
      info.center_y[region] = pick_center(32);
      if (region != 0 && $urandom_range(7) == 0) begin
        info.center_x[region] = info.center_x[0];
        info.center_y[region] = info.center_y[0];
      end
    end
    for (int second = 0; second < 2; second++) begin
      for (int block = 0; block < NumBlocks; block++) begin
        info.block_x[second][block] = pick_center(64);
        info.block_y[second][block] = pick_center(32);
        if (second == 1 && $urandom_range(7) == 0) begin
          info.block_x[1][block] = info.block_x[0][block];
          info.block_y[1][block] = info.block_y[0][block];
        end
      end
    end
    return info;
  endfunction

  // a region that reaches past a frame edge
  function automatic bit slot_clamped(slot_info_t info);
    frame_t frame;
    frame = frames[jobs[info.job].frame];
    for (int region = 0; region < NumRegionsTb; region++) begin
      if (region_x(info, region) < 0 || region_y(info, region) < 0 ||
          region_x(info, region) + region_size(region) > frame.width ||
          region_y(info, region) + region_size(region) > frame.height) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // block regions past the left, right, top and bottom frame edges, and
  // centers at the range limits
  function automatic void count_block_edges(slot_info_t info);
    frame_t frame;
    bit     edges[4];
    frame = frames[jobs[info.job].frame];
    for (int edge_index = 0; edge_index < 4; edge_index++) edges[edge_index] = 1'b0;
    for (int second = 0; second < 2; second++) begin
      for (int block = 0; block < NumBlocks; block++) begin
        if (block_x(info, block, second) < 0) edges[0] = 1'b1;
        if (block_x(info, block, second) + BlockRegionSize > frame.width) edges[1] = 1'b1;
        if (block_y(info, block, second) < 0) edges[2] = 1'b1;
        if (block_y(info, block, second) + BlockRegionSize > frame.height) edges[3] = 1'b1;
        if (info.block_x[second][block] == 64 || info.block_x[second][block] == -64 ||
            info.block_y[second][block] == 32 || info.block_y[second][block] == -32) begin
          block_limits++;
        end
      end
    end
    for (int edge_index = 0; edge_index < 4; edge_index++) begin
      if (edges[edge_index]) block_edges[edge_index]++;
    end
  endfunction

  // Holds copy_abort from its planned cycle until copy_block_done, or for
  // three cycles when it rises after that pulse. Copies cut by a block reset
  // count as ended, because the request index counts them.
  task automatic drive_abort(longint rise, int copy_index);
    while (cycle < rise) @(negedge clk_i);
    copy_abort_i = 1'b1;
    if (copies_finished + copies_reset > copy_index) begin
      repeat (3) @(negedge clk_i);
    end else begin
      while (copies_finished + copies_reset <= copy_index && rst_ni) @(negedge clk_i);
    end
    copy_abort_i = 1'b0;
  endtask

  task automatic request_copy(int slot, slot_info_t info, sb_token_t token, plan_t plan);
    longint accept;
    int     copy_index;
    copy_req_i.partition  = token.partition;
    copy_req_i.slot       = slot[0];
    copy_req_i.center_a.x = 8'(info.center_x[0]);
    copy_req_i.center_a.y = 8'(info.center_y[0]);
    for (int quad = 0; quad < NumQuads; quad++) begin
      copy_req_i.center_b[quad].x = 8'(info.center_x[quad+1]);
      copy_req_i.center_b[quad].y = 8'(info.center_y[quad+1]);
    end
    for (int block = 0; block < NumBlocks; block++) begin
      copy_req_i.blocks.first[block].x  = 8'(info.block_x[0][block]);
      copy_req_i.blocks.first[block].y  = 8'(info.block_y[0][block]);
      copy_req_i.blocks.second[block].x = 8'(info.block_x[1][block]);
      copy_req_i.blocks.second[block].y = 8'(info.block_y[1][block]);
    end
    copy_req_i.sb_x   = token.sb_x;
    copy_req_i.sb_y   = token.sb_y;
    copy_req_i.width  = token.job.width;
    copy_req_i.height = token.job.height;

    // an abort with no request held, dropped before the request
    if (plan.kind == PlanIdle) begin
      copy_abort_i = 1'b1;
      repeat (4) @(negedge clk_i);
      copy_abort_i = 1'b0;
      repeat (2) @(negedge clk_i);
    end
    if (plan.kind == PlanAccept && plan.offset < 0) begin
      copy_abort_i = 1'b1;
      repeat (-plan.offset) @(negedge clk_i);
    end

    copy_req_valid_i = 1'b1;
    while (!copy_req_ready_o) @(negedge clk_i);
    accept     = cycle;
    copy_index = copies_requested;
    copy_key   = sb_key(token.job.session, token.job.job_seq, token.sb_x, token.sb_y);
    copies_requested++;
    case (plan.kind)
      PlanRandom: fork drive_abort(accept + 1 + $urandom_range(BlockDoneAt + 2), copy_index); join_none
      PlanAccept: fork drive_abort(accept + plan.offset, copy_index); join_none
      PlanAb:     fork drive_abort(accept + AbDoneAt + plan.offset, copy_index); join_none
      PlanBlock:  fork drive_abort(accept + BlockDoneAt + plan.offset, copy_index); join_none
      default: ;
    endcase
    @(negedge clk_i);
    copy_req_valid_i = 1'b0;
    if (slot_clamped(info)) edge_copies++;
    count_block_edges(info);
  endtask

  task automatic wait_ab_done(int copy_index);
    while (ab_done_count + copies_reset <= copy_index) @(negedge clk_i);
  endtask

  task automatic wait_copies();
    while (copies_finished + copies_reset != copies_requested) @(negedge clk_i);
  endtask

  // port A: every form from every row start to a few rows past the region,
  // then one start far past it
  task automatic sweep_regions(int slot, slot_info_t info);
    for (int form = 0; form < FormBlock; form++) begin
      int size;
      size = region_size(form_region(form));
      for (int read = 0; read <= size + PortRows + 2; read++) begin
        int row;
        row = (read <= size + PortRows + 1) ? read : $urandom_range((1 << RegionRowW) - 1, size);
        reg_a_rd_valid_i   = 1'b1;
        reg_a_rd_i         = '0;
        reg_a_rd_i.slot    = slot[0];
        reg_a_rd_i.region  = region_sel_e'(form_region(form));
        reg_a_rd_i.pair    = form_pair(form);
        reg_a_rd_i.row     = RegionRowW'(row);
        region_a_info      = info;
        region_a_form      = form;
        @(negedge clk_i);
      end
    end
    reg_a_rd_valid_i = 1'b0;
  endtask

  // port A: every block row in both forms from every row start, and every
  // block region from row starts that cover its 26 rows
  task automatic sweep_blocks(int slot, slot_info_t info);
    for (int second = 0; second < 2; second++) begin
      for (int block_row = 0; block_row < 4; block_row++) begin
        for (int row = 0; row < BlockRowsTb; row++) begin
          reg_a_rd_valid_i  = 1'b1;
          reg_a_rd_i        = '0;
          reg_a_rd_i.slot   = slot[0];
          reg_a_rd_i.region = RegionKRow;
          reg_a_rd_i.second = second[0];
          reg_a_rd_i.block  = BlockNumW'(4 * block_row);
          reg_a_rd_i.row    = RegionRowW'(row);
          region_a_info     = info;
          region_a_form     = FormBlockRow;
          @(negedge clk_i);
        end
      end
      for (int block = 0; block < NumBlocks; block++) begin
        for (int read = 0; read < 8; read++) begin
          reg_a_rd_valid_i  = 1'b1;
          reg_a_rd_i        = '0;
          reg_a_rd_i.slot   = slot[0];
          reg_a_rd_i.region = RegionK;
          reg_a_rd_i.second = second[0];
          reg_a_rd_i.block  = BlockNumW'(block);
          reg_a_rd_i.row    = RegionRowW'((read < 6) ? 4 * read : ((read == 6) ? BlockRowsTb - 1 :
                                                                   $urandom_range(BlockRowsTb - 1)));
          region_a_info     = info;
          region_a_form     = FormBlock;
          @(negedge clk_i);
        end
      end
    end
    reg_a_rd_valid_i = 1'b0;
  endtask

  // window and candidate rows of one SB
  task automatic open_window(sb_token_t token, int job_index, bit candidates = 1'b1);
    longint start;
    longint key;
    start               = cycle;
    key                 = sb_key(token.job.session, token.job.job_seq, token.sb_x, token.sb_y);
    win_req_valid_i     = 1'b1;
    win_req_i.partition = token.partition;
    win_req_i.session   = token.job.session;
    win_req_i.job_seq   = token.job.job_seq;
    win_req_i.sb_x      = token.sb_x;
    win_req_i.sb_y      = token.sb_y;
    forever begin
      @(negedge clk_i);
      if (win_ready_o) break;
      if (killed[token.job.session][token.job.job_seq]) break;
    end
    win_req_valid_i = 1'b0;
    win_wait[key]   = cycle - start;
    if (fill_stats.exists(key)) begin
      lead_last[key]  = start - fill_stats[key].last_issue;
      lead_first[key] = start - fill_stats[key].first_issue;
    end
    if (killed[token.job.session][token.job.job_seq] || !candidates) return;

    for (int read = 0; read < CandReads; read++) begin
      cand_rd_valid_i = 1'b1;
      cand_rd_i.partition = token.partition;
      cand_rd_i.x = FrameCoordW'(64 * token.sb_x - 64 + $urandom_range(128));
      cand_rd_i.y = FrameCoordW'(64 * token.sb_y + $urandom_range(64) - 32 + $urandom_range(63));
      cand_job = job_index;
      @(negedge clk_i);
    end
    cand_rd_valid_i = 1'b0;
  endtask

  function automatic bit token_live(sb_token_t token);
    return !killed[token.job.session][token.job.job_seq];
  endfunction

  function automatic bit plain_job(int job_index);
    return job_index < abort_first;
  endfunction

  // a searched SB of another partition that can be copied straight after
  function automatic bit pair_candidate(sb_token_t next, sb_token_t token);
    return (next.kind == TokSb) && !next.kill && next.job.search_en && token_live(next) &&
           (next.partition != token.partition) && !jobs[token_job(next)].slow &&
           plain_job(token_job(next));
  endfunction

  // directed aborts by SB of the abort job, random ones elsewhere
  function automatic plan_t choose_plan(int job_index, sb_token_t token);
    plan_t plan;
    plan.kind   = PlanNone;
    plan.offset = 0;
    if (job_index == abort_first) begin
      if (token.sb_index < 21) begin
        plan.kind   = (token.sb_index < 7) ? PlanAccept : ((token.sb_index < 14) ? PlanAb : PlanBlock);
        plan.offset = token.sb_index % 7 - 3;
      end else if (token.sb_index < 24) begin
        plan.kind = PlanIdle;
      end
    end else if (job_index == reset_first || job_index == reset_first + 2) begin
      plan.kind   = PlanReset;
      plan.offset = job_index - reset_first;
    end else if (plain_job(job_index) && $urandom_range(7) == 0) begin
      plan.kind = PlanRandom;
    end
    return plan;
  endfunction

  task automatic release_token(sb_token_t token, bit counted, bit copied);
    part_done_valid_i = 1'b1;
    part_done_i       = token.partition;
    part_done_copied  = copied;
    if (counted) part_count[token.partition]--;
    if (!copied) begin
      release_cycle[sb_key(token.job.session, token.job.job_seq, token.sb_x, token.sb_y)] = cycle;
    end
    in_flight--;
    tokens_done++;
  endtask

  // The block reset clears the DUT, so the bench forgets the partitions and
  // the copy in flight as well.
  task automatic block_reset(longint at);
    while (cycle < at) @(negedge clk_i);
    if (bursts.size() != 0) $fatal(1, "FAIL fill bursts outstanding at the block reset");
    mid_reset = 1'b1;
    repeat (3) @(negedge clk_i);
    for (int part = 0; part < NumPartitions; part++) begin
      part_session[part] = -1;
      part_count[part]   = 0;
    end
    for (int session = 0; session < NumSessions; session++) last_part_of[session] = -1;
    copies_reset++;
    mid_reset = 1'b0;
    repeat (2) @(negedge clk_i);
  endtask

  int     directed_seen = 0;
  int     resets_done = 0;
  longint reset_offset = 0;

  // one region copy of a single SB with its checks on port A
  task automatic copy_one(int slot, int job_index, sb_token_t token, output bit copied,
                          output bit stopped);
    plan_t      plan;
    slot_info_t info;
    int         copy_index;
    plan   = choose_plan(job_index, token);
    info   = new_slot_info(job_index, token);
    copied  = 1'b1;
    stopped = 1'b0;
    if (plan.kind == PlanReset) begin
      while (frac_active || frac_q.size() != 0) @(negedge clk_i);
    end
    copy_index = copies_requested;
    request_copy(slot, info, token, plan);
    if (plan.kind == PlanReset) begin
      // the first reset lands in the copy of A and Bq, the second in the block copy
      reset_offset = (plan.offset == 0) ? 1 + $urandom_range(RegionReads - 2) :
                                          RegionReads + 2 + $urandom_range(BlockReads - 8);
      block_reset(copy_rec.accept + reset_offset);
      $display("block reset at +%0d of a copy", reset_offset);
      resets_done++;
      copied = 1'b0;
      return;
    end
    wait_ab_done(copy_index);
    @(negedge clk_i);
    info.ab_ok = (copy_rec.region_writes == RegionReads);
    if (info.ab_ok) sweep_regions(slot, info);
    wait_copies();
    info.block_ok = (last_copy.block_writes == BlockReads / 4);
    info.ab_ok    = (last_copy.region_writes == RegionReads);
    stopped = !info.block_ok;
    if (info.block_ok) sweep_blocks(slot, info);
    if (plan.kind != PlanNone && plan.kind != PlanRandom) begin
      $display("directed %s %0d: pulses at +%0d and +%0d, %0d and %0d reads",
               plan.kind.name(), plan.offset, last_copy.ab_done - last_copy.accept,
               last_copy.block_done - last_copy.accept, last_copy.region_reads,
               last_copy.block_reads);
      directed_seen++;
    end
    slot_info[slot] = info;
    frac_q.push_back(info);
    frac_slot_q.push_back(slot);
  endtask

  // ==========================================================================
  // Chain of back-to-back copies
  // ==========================================================================

  int chain_copies = 0;
  int chain_aborts = 0;

  // next SB token of the chain, passing over job ends
  task automatic next_chain_token(output sb_token_t token, output bit counted);
    forever begin
      while (pipe_q.size() == 0) @(negedge clk_i);
      token   = pipe_q.pop_front();
      counted = pipe_counted_q.pop_front();
      in_flight++;
      if (token.kind == TokSb) break;
      in_flight--;
      tokens_done++;
    end
    if (token.kill || !token.job.search_en || !token_live(token)) begin
      $fatal(1, "FAIL chain SB %0d of session %0d arrived killed or without search",
             token.sb_index, token.job.session);
    end
  endtask

  task automatic sweep_slot(int slot, slot_info_t info);
    if (info.ab_ok) sweep_regions(slot, info);
    if (info.block_ok) sweep_blocks(slot, info);
  endtask

  // The copy of each SB is requested while the copy before it runs, and
  // port A sweeps the slot of that copy while the next one writes the other
  // slot. Port B stays off both slots, because each is written again right
  // after its sweep. About one copy in eight is stopped late in its block
  // copy, when the next request is already held.
  task automatic chain_copies_from(sb_token_t first, bit first_counted);
    sb_token_t  token;
    sb_token_t  next;
    sb_token_t  previous;
    bit         counted;
    bit         next_counted;
    bit         previous_counted;
    bit         have_previous;
    slot_info_t info[2];
    int         slot;
    while (frac_active || frac_q.size() != 0 || slot_busy[0] || slot_busy[1]) @(negedge clk_i);
    slot_busy[0]  = 1'b1;
    slot_busy[1]  = 1'b1;
    token         = first;
    counted       = first_counted;
    have_previous = 1'b0;
    slot          = 0;
    open_window(token, token_job(token), 1'b0);
    forever begin
      plan_t plan;
      plan.kind   = PlanNone;
      plan.offset = 0;
      if ($urandom_range(7) == 0) begin
        plan.kind   = PlanAccept;
        plan.offset = $urandom_range(BlockDoneAt - 8, BlockDoneAt - 100);
        chain_aborts++;
      end
      info[slot] = new_slot_info(token_job(token), token);
      request_copy(slot, info[slot], token, plan);
      chain_copies++;
      sbs_searched++;
      chain_sbs_left--;

      // outcome of the copy before, which ended as this one was accepted
      if (have_previous) begin
        info[1-slot].ab_ok    = (last_copy.region_writes == RegionReads);
        info[1-slot].block_ok = (last_copy.block_writes == BlockReads / 4);
      end

      if (chain_sbs_left != 0) begin
        next_chain_token(next, next_counted);
        open_window(next, token_job(next), 1'b0);
      end
      if (have_previous) begin
        sweep_slot(1 - slot, info[1-slot]);
        release_token(previous, previous_counted, 1'b1);
        @(negedge clk_i);
        part_done_valid_i = 1'b0;
      end
      previous         = token;
      previous_counted = counted;
      have_previous    = 1'b1;
      if (chain_sbs_left == 0) break;
      token   = next;
      counted = next_counted;
      slot    = 1 - slot;
    end
    wait_copies();
    info[slot].ab_ok    = (last_copy.region_writes == RegionReads);
    info[slot].block_ok = (last_copy.block_writes == BlockReads / 4);
    sweep_slot(slot, info[slot]);
    release_token(previous, previous_counted, 1'b1);
    slot_busy[0] = 1'b0;
    slot_busy[1] = 1'b0;
  endtask

  initial begin
    int region_slot;
    win_req_valid_i   = 1'b0;
    win_req_i         = '0;
    cand_rd_valid_i   = 1'b0;
    cand_rd_i         = '0;
    copy_req_valid_i  = 1'b0;
    copy_req_i        = '0;
    copy_abort_i      = 1'b0;
    part_done_valid_i = 1'b0;
    part_done_i       = '0;
    reg_a_rd_valid_i  = 1'b0;
    reg_a_rd_i        = '0;
    region_a_form     = 0;
    cand_job          = 0;
    region_slot       = 0;
    @(posedge rst_ni);
    forever begin
      sb_token_t token;
      sb_token_t second;
      bit        counted;
      bit        second_counted;
      bit        paired;
      bit        second_live;
      bit        copied;
      bit        stopped;
      int        job_index;
      int        second_job;
      int        other;
      longint    start;
      @(negedge clk_i);
      part_done_valid_i = 1'b0;
      if (pipe_q.size() == 0) continue;
      token   = pipe_q.pop_front();
      counted = pipe_counted_q.pop_front();
      in_flight++;
      job_index = token_job(token);
      if (token.kind == TokJobEnd) begin
        in_flight--;
        tokens_done++;
        continue;
      end
      if (token.kill || !token.job.search_en || !token_live(token)) begin
        repeat ($urandom_range(6, 1)) @(negedge clk_i);
        release_token(token, counted, 1'b0);
        continue;
      end

      if (job_index >= chain_first) begin
        chain_copies_from(token, counted);
        continue;
      end

      start       = cycle;
      paired      = 1'b0;
      second_live = 1'b0;
      copied      = 1'b0;
      stopped     = 1'b0;
      open_window(token, job_index);

      if (token_live(token)) begin
        // Every other SB, when the next token is a searched SB of another
        // partition, both SBs are copied back to back into the two slots and
        // port A sweeps the first slot while the second copy writes.
        paired = (sbs_searched % 2 == 1) && !jobs[job_index].slow && plain_job(job_index) &&
                 (pipe_q.size() != 0) && pair_candidate(pipe_q[0], token);
        if (paired) begin
          second         = pipe_q.pop_front();
          second_counted = pipe_counted_q.pop_front();
          in_flight++;
          second_job = token_job(second);
          open_window(second, second_job);
          second_live = token_live(second);
        end
        if (jobs[job_index].slow) repeat (300) @(negedge clk_i);

        other = 1 - region_slot;
        while (slot_busy[region_slot] || (second_live && slot_busy[other])) @(negedge clk_i);
        slot_busy[region_slot] = 1'b1;
        if (second_live) begin
          plan_t none;
          none.kind              = PlanNone;
          none.offset            = 0;
          slot_busy[other]       = 1'b1;
          slot_info[region_slot] = new_slot_info(job_index, token);
          slot_info[other]       = new_slot_info(second_job, second);
          request_copy(region_slot, slot_info[region_slot], token, none);
          request_copy(other, slot_info[other], second, none);
          sweep_regions(region_slot, slot_info[region_slot]);
          sweep_blocks(region_slot, slot_info[region_slot]);
          wait_copies();
          sweep_regions(other, slot_info[other]);
          sweep_blocks(other, slot_info[other]);
          frac_q.push_back(slot_info[region_slot]);
          frac_slot_q.push_back(region_slot);
          frac_q.push_back(slot_info[other]);
          frac_slot_q.push_back(other);
          back_to_back_copies++;
          sbs_searched += 2;
          copied = 1'b1;
        end else begin
          copy_one(region_slot, job_index, token, copied, stopped);
          if (!copied) begin
            // the block reset took the token, its partition and the slot
            slot_busy[region_slot] = 1'b0;
            in_flight--;
            tokens_done++;
            continue;
          end
          region_slot = other;
          sbs_searched++;
        end
      end

      // A stopped copy sends its part_done in the cycle after copy_block_done,
      // as refinement does for a killed SB.
      if (jobs[job_index].slow) begin
        while (cycle - start < SlowPeriod) @(negedge clk_i);
      end else if (!stopped) begin
        repeat ($urandom_range(100)) @(negedge clk_i);
      end
      release_token(token, counted, copied);
      if (paired) begin
        @(negedge clk_i);
        release_token(second, second_counted, second_live);
      end
    end
  end

  // ==========================================================================
  // Fractional model: port B on the other slot
  // ==========================================================================

  initial begin
    reg_b_rd_valid_i = 1'b0;
    reg_b_rd_i       = '0;
    region_b_form    = 0;
    slot_busy[0]     = 1'b0;
    slot_busy[1]     = 1'b0;
    @(posedge rst_ni);
    forever begin
      slot_info_t info;
      int         slot;
      int         length;
      @(negedge clk_i);
      if (frac_q.size() == 0) continue;
      info          = frac_q.pop_front();
      slot          = frac_slot_q.pop_front();
      frac_active   = 1'b1;
      frac_slot_now = slot;
      if (jobs[info.job].slow) begin
        length = 2000;
      end else begin
        length = ($urandom_range(2) == 0) ? 1300 : $urandom_range(400, 100);
      end
      for (int step = 0; step < length; step++) begin
        int form;
        reg_b_rd_valid_i = ($urandom_range(1) == 0);
        reg_b_rd_i       = '0;
        reg_b_rd_i.slot  = slot[0];
        form             = $urandom_range(NumForms - 1);
        if (form_is_block(form)) begin
          reg_b_rd_i.region = region_sel_e'(form_region(form));
          reg_b_rd_i.second = 1'($urandom_range(1));
          reg_b_rd_i.block  = BlockNumW'((form == FormBlock) ? $urandom_range(NumBlocks - 1) :
                                                            4 * $urandom_range(3));
          reg_b_rd_i.row    = RegionRowW'($urandom_range(BlockRowsTb - 1));
        end else begin
          int size;
          size              = region_size(form_region(form));
          reg_b_rd_i.region = region_sel_e'(form_region(form));
          reg_b_rd_i.pair   = form_pair(form);
          reg_b_rd_i.row    = RegionRowW'(($urandom_range(7) == 0) ?
              $urandom_range((1 << RegionRowW) - 1) : $urandom_range(size - 1));
        end
        region_b_info = info;
        region_b_form = form;
        @(negedge clk_i);
      end
      reg_b_rd_valid_i = 1'b0;
      frac_active      = 1'b0;
      slot_busy[slot]  = 1'b0;
    end
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  always @(posedge clk_i) begin
    pipe_idle <= (tokens_done == tokens_sent) && (bursts.size() == 0) && (in_flight == 0)
                 && (pipe_q.size() == 0) && !in_tok_valid_i && !out_tok_valid_o;
  end

  // four sessions fill the partitions, then hits and misses rotate them
  int lru_sessions[] = '{14, 15, 16, 17, 14, 18, 15, 16, 14, 17};

  // The next SB of a job in the same row and partition needs more new strips
  // than the ring holds spare, so its fill ends only after the release of the
  // SB before it. Checked where its token arrived before that release.
  int     fill_wait_checked = 0;
  longint fill_wait_total = 0;

  function automatic int strips_in_frame(int first, int last, int width);
    int count;
    count = 0;
    for (int strip = first; strip <= last; strip++) begin
      if (strip >= 0 && 16 * strip < width) count++;
    end
    return count;
  endfunction

  task automatic check_fill_waits();
    foreach (jobs[job_index]) begin
      job_t   job;
      frame_t frame;
      job   = jobs[job_index];
      frame = frames[job.frame];
      if (!job.search_en || !job_usable(job_index)) continue;
      for (int sb_y = 0; sb_y < job.sb_rows; sb_y++) begin
        for (int sb_x = 0; sb_x + 1 < job.sb_cols; sb_x++) begin
          longint key;
          longint next;
          int     held;
          int     fresh;
          key  = sb_key(job.session, job.seq, sb_x, sb_y);
          next = sb_key(job.session, job.seq, sb_x + 1, sb_y);
          if (!release_cycle.exists(key) || !fill_stats.exists(next) ||
              !token_in_cycle.exists(next) || !sb_part.exists(key) || !sb_part.exists(next)) begin
            continue;
          end
          if (sb_part[key] != sb_part[next] || token_in_cycle[next] >= release_cycle[key]) continue;
          held  = strips_in_frame(4 * sb_x - 5, 4 * sb_x + 8, frame.width);
          fresh = strips_in_frame(4 * sb_x + 9, 4 * sb_x + 12, frame.width);
          if (fresh <= 16 - held) continue;
          if (fill_stats[next].last_issue <= release_cycle[key]) begin
            $fatal(1, "FAIL job %0d sb %0d,%0d filled at %0d before the release of the SB before it at %0d",
                   job_index, sb_x + 1, sb_y, fill_stats[next].last_issue, release_cycle[key]);
          end
          fill_wait_checked++;
          fill_wait_total += fill_stats[next].last_issue - release_cycle[key];
        end
      end
    end
    $display("fills that waited for a release: %0d, last fill issue on average %0d cycles after it",
             fill_wait_checked, fill_wait_checked ? fill_wait_total / fill_wait_checked : 0);
  endtask

  task automatic report();
    int     steady_count = 0;
    longint steady_beats = 0;
    longint steady_lead = 0;
    longint steady_lead_min = 1 << 30;
    longint steady_first = 0;
    int     refills = 0;
    $display(
        "measured job 0 (%0dx%0d, 10-bit): SB, beats, lead (cycles from last fill issue to win_req), win wait",
        frames[jobs[0].frame].width, frames[jobs[0].frame].height);
    for (int sb_y = 0; sb_y < jobs[0].sb_rows; sb_y++) begin
      for (int sb_x = 0; sb_x < jobs[0].sb_cols; sb_x++) begin
        longint key;
        key = sb_key(jobs[0].session, jobs[0].seq, sb_x, sb_y);
        if (!fill_stats.exists(key)) begin
          $display("  sb %0d,%0d: no fill", sb_x, sb_y);
          continue;
        end
        $display("  sb %0d,%0d: beats %0d lead %0d wait %0d", sb_x, sb_y, fill_stats[key].beats,
                 lead_last[key], win_wait[key]);
        if (sb_y == 1 && sb_x > 0 && sb_x < jobs[0].sb_cols - 2) begin
          steady_count++;
          steady_beats += fill_stats[key].beats;
          steady_lead += lead_last[key];
          steady_first += lead_first[key];
          if (lead_last[key] < steady_lead_min) steady_lead_min = lead_last[key];
        end
      end
    end
    if (steady_count != 0) begin
      $display(
          "steady interior SBs: %0d, beats per SB %0d, first fill issued %0d cycles and last %0d cycles (min %0d) before win_req",
          steady_count, steady_beats / steady_count, steady_first / steady_count,
          steady_lead / steady_count, steady_lead_min);
    end

    // after a partition switch the whole in-frame window is fetched
    foreach (switch_keys[index]) begin
      int     job_index;
      int     sb_x;
      int     sb_y;
      int     strips;
      int     rows;
      frame_t frame;
      job_index = switch_jobs[index];
      frame     = frames[jobs[job_index].frame];
      sb_x      = int'((switch_keys[index] / 64) % 64);
      sb_y      = int'(switch_keys[index] % 64);
      if (!frame.bd10 || !job_usable(job_index)) continue;
      strips = 0;
      for (int strip = 4 * sb_x - 5; strip <= 4 * sb_x + 8; strip++) begin
        if (strip >= 0 && 16 * strip < frame.width) strips++;
      end
      rows = 0;
      for (int row = 64 * sb_y - 40; row <= 64 * sb_y + 103; row++) begin
        if (row >= 0 && row < frame.height) rows++;
      end
      if (!fill_stats.exists(
              switch_keys[index]
          ) || fill_stats[switch_keys[index]].beats != strips * rows) begin
        $fatal(1, "FAIL refill after a switch, job %0d sb %0d,%0d: %0d beats, expected %0d",
               job_index, sb_x, sb_y, fill_stats[switch_keys[index]].beats, strips * rows);
      end
      refills++;
      if (strips == WinStripsTb && rows == 144) begin
        $display("full refill after a switch: job %0d sb %0d,%0d, %0d beats", job_index, sb_x,
                 sb_y, strips * rows);
      end
    end
    $display("10-bit refills after a partition switch checked: %0d", refills);
    $display("replacement order checked on %0d SBs", lru_checked);
    $display("fill bursts %0d beats %0d, error bursts %0d, kills %0d, partition switches %0d",
             bursts_total, beats_total, error_bursts, kills_sent, switches);
    $display("candidate rows checked %0d, region rows checked %0d, SBs searched %0d", cand_checked,
             region_rows_checked, sbs_searched);
    $display("region copies %0d, pairs %0d, chained %0d (%0d stopped), reaching a frame edge %0d",
             copies_finished, back_to_back_copies, chain_copies, chain_aborts, edge_copies);
    $display("copies requested while the copy before ran or as it ended %0d, floor %0d",
             back_to_back_accepts, BackToBackMin);
    $display("region rows written beside a read of the other slot: port A %0d, port B %0d",
             copy_rows_beside_a, copy_rows_beside_b);
    for (int form = 0; form < NumForms; form++) begin
      $display("region reads %-6s port A %0d, port B %0d", form_name(form), form_checked[0][form],
               form_checked[1][form]);
    end
    $display("region rows past the end checked %0d", past_end_checked);
    $display("copies %0d complete, %0d aborted in A and Bq, %0d aborted in the block copy, %0d aborts ignored",
             complete_copies, aborts_region, aborts_block, aborts_ignored);
    $display("directed abort cases %0d, block resets in a copy %0d", directed_seen, resets_done);
    $display("copies with port B on the other slot throughout %0d, block words written beside port B %0d",
             b_throughout_copies, block_words_beside_b);
    $display("copies with block regions past the left, right, top, bottom edge: %0d %0d %0d %0d",
             block_edges[0], block_edges[1], block_edges[2], block_edges[3]);
    $display("block centers at a range limit %0d", block_limits);
    $display("releases at copy_block_done %0d, at part_done %0d, part_done absorbed %0d (%0d in the next cycle)",
             releases_at_copy, releases_at_done, absorbed_dones, quick_dones);
    check_fill_waits();
  endtask

  initial begin
    for (int session = 0; session < NumSessions; session++) begin
      next_seq[session] = (session * 37) % 256;
      for (int seq = 0; seq < 256; seq++) begin
        job_of[session][seq]  = -1;
        killed[session][seq]  = 1'b0;
        faulted[session][seq] = 1'b0;
      end
    end
    next_seq[1] = 254;

    add_frame(40'h0A_0000_0000, 200, 140, 1'b1, 416);
    add_frame(40'h0A_0010_07A0, 200, 140, 1'b0, 224);
    add_frame(40'h0A_0020_0000, 64, 64, 1'b1, 128);
    add_frame(40'h0A_0030_0FE0, 64, 64, 1'b1, 160);
    add_frame(40'h0A_0040_0000, 64, 64, 1'b0, 64);
    add_frame(40'h0A_0050_0000, 16, 16, 1'b1, 32);
    add_frame(40'h0A_0060_0000, 40, 100, 1'b0, 64);
    add_frame(40'h0B_0000_0020, 512, 200, 1'b1, 1056);
    add_frame(40'h0B_0040_0000, 320, 200, 1'b1, 672);
    add_frame(40'h0A_0070_0000, 100, 70, 1'b0, 128);
    add_frame(40'h0A_0080_0000, 256, 64, 1'b1, 512);
    add_frame(40'h0A_0090_0000, 256, 64, 1'b1, 544);

    add_job(3, 7, 1'b1, 1'b1, -1);
    add_job(0, 8, 1'b1, 1'b0, -1);
    add_job(0, 0, 1'b1, 1'b0, -1);
    add_job(1, 2, 1'b1, 1'b0, -1);
    add_job(1, 3, 1'b1, 1'b0, -1);
    add_job(1, 4, 1'b1, 1'b0, -1);
    add_job(1, 5, 1'b1, 1'b0, -1);
    add_job(1, 2, 1'b1, 1'b0, -1);
    add_job(2, 6, 1'b1, 1'b0, -1);
    add_job(2, 0, 1'b0, 1'b0, -1);
    add_job(2, 9, 1'b1, 1'b0, -1);
    add_job(4, 1, 1'b1, 1'b0, 200);
    add_job(4, 0, 1'b1, 1'b0, -1);
    add_job(5, 9, 1'b1, 1'b0, -1);
    add_job(5, 1, 1'b1, 1'b0, -1);
    add_job(6, 5, 1'b1, 1'b0, -1);
    add_job(6, 8, 1'b1, 1'b0, -1);
    add_job(7, 0, 1'b1, 1'b0, -1);
    add_job(7, 2, 1'b1, 1'b0, -1);
    add_job(3, 8, 1'b1, 1'b0, -1);
    back_to_back_first = jobs.size();
    add_job(13, 2, 1'b1, 1'b0, -1);
    add_job(13, 3, 1'b1, 1'b0, -1);
    add_job(13, 10, 1'b1, 1'b0, -1);
    add_job(13, 11, 1'b1, 1'b0, -1);
    add_job(13, 2, 1'b1, 1'b0, -1);
    add_job(13, 4, 1'b1, 1'b0, -1);
    directed_first = jobs.size();
    add_job(8, 8, 1'b1, 1'b0, -1);
    add_job(9, 2, 1'b1, 1'b0, -1);
    add_job(10, 3, 1'b1, 1'b0, -1);
    add_job(11, 5, 1'b1, 1'b0, -1);
    add_job(12, 4, 1'b1, 1'b0, -1);
    lru_first = jobs.size();
    foreach (lru_sessions[index]) add_job(lru_sessions[index], 5, 1'b1, 1'b0, -1);
    abort_first = jobs.size();
    add_job(19, 7, 1'b1, 1'b0, -1);
    reset_first = jobs.size();
    for (int index = 0; index < 4; index++) add_job(20, 8, 1'b1, 1'b0, -1);
    chain_first = jobs.size();
    for (int session = ChainSession; session < ChainSession + ChainSessions; session++) begin
      add_job(session, 1, 1'b1, 1'b0, -1);
      add_job(session, 10, 1'b1, 1'b0, -1);
      add_job(session, 9, 1'b1, 1'b0, -1);
      add_job(session, 1, 1'b1, 1'b0, -1);
    end
    build_sequence();
    $display("jobs %0d, tokens %0d", jobs.size(), tokens.size());

    rst_start = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_start <= 1'b1;

    wait (tokens_done == tokens.size());
    repeat (200) @(posedge clk_i);
    if (bursts.size() != 0) $fatal(1, "FAIL %0d fill bursts still outstanding", bursts.size());
    if (in_flight != 0 || pipe_q.size() != 0) $fatal(1, "FAIL tokens left in the pipe");
    if (kills_sent == 0) $fatal(1, "FAIL the error injection never produced a kill");
    if (lru_checked != lru_sessions.size()) $fatal(1, "FAIL %0d replacement checks, expected %0d", lru_checked,
                                                   lru_sessions.size());
    report();
    for (int port = 0; port < 2; port++) begin
      for (int form = 0; form < NumForms; form++) begin
        if (form_checked[port][form] == 0) begin
          $fatal(1, "FAIL no %s read checked on port %s", form_name(form), port ? "B" : "A");
        end
      end
    end
    if (back_to_back_copies == 0 || edge_copies == 0 || past_end_checked == 0 ||
        copy_rows_beside_a == 0 || copy_rows_beside_b == 0) begin
      $fatal(1, "FAIL region coverage: %0d back-to-back copies, %0d at an edge, %0d rows past the end",
             back_to_back_copies, edge_copies, past_end_checked);
    end
    if (aborts_region == 0 || aborts_block == 0 || aborts_ignored == 0 || directed_seen != 24 ||
        resets_done != 2 || b_throughout_copies == 0 || block_words_beside_b == 0 ||
        block_limits == 0 || releases_at_copy == 0 || releases_at_done == 0 ||
        absorbed_dones == 0 || quick_dones == 0 || fill_wait_checked == 0) begin
      $fatal(1, "FAIL block copy coverage, see the counts above");
    end
    for (int edge_index = 0; edge_index < 4; edge_index++) begin
      if (block_edges[edge_index] == 0) $fatal(1, "FAIL no block region past frame edge %0d", edge_index);
    end
    if (back_to_back_accepts < BackToBackMin) begin
      $fatal(1, "FAIL %0d back-to-back copies, below %0d", back_to_back_accepts, BackToBackMin);
    end
    $display("PASS");
    $finish;
  end

endmodule
