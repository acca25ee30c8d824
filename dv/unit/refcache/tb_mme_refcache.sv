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

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni;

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
  logic                             copy_done_o;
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
      .copy_done_o      (copy_done_o),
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

  frame_t       frames[$];
  logic   [7:0] mem   [longint];

  function automatic void add_frame(longint addr, int width, int height, bit bd10, int stride);
    frame_t frame;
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
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  // R(x, y) with the edge replicated for any distance
  function automatic int ref_sample(int frame_index, int x, int y);
    frame_t frame;
    longint addr;
    frame = frames[frame_index];
    addr  = frame.addr + longint'(clamp(y, 0, frame.height - 1)) * frame.stride;
    if (frame.bd10) begin
      addr += 2 * clamp(x, 0, frame.width - 1);
      return {mem[addr+1][1:0], mem[addr]};
    end
    return int'(mem[addr+clamp(x, 0, frame.width-1)]);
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
    for (int index = lru_first; index < jobs.size(); index++) begin
      tokens.push_back(make_token(index, 0, 1'b0));
      tokens.push_back(make_token(index, 0, 1'b1));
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
      if (index >= lru_token_first) begin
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
          if (tokens_seen >= lru_token_first) check_replacement(token);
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
    for (int index = 0; index < 64; index++) job_bursts.push_back(0);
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
  // one region, and forms 5 and 6 are the pair reads of B0|B1 and B2|B3.
  localparam int NumRegionsTb = 5;
  localparam int NumForms = 7;

  typedef struct {
    int job;
    int sb_x;
    int sb_y;
    int center_x[NumRegionsTb];
    int center_y[NumRegionsTb];
  } slot_info_t;

  typedef struct {
    bit         valid;
    slot_info_t info;
    int         form;
    int         row;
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

  function automatic int form_region(int form);
    if (form < NumRegionsTb) return form;
    return (form == NumRegionsTb) ? 1 : 3;
  endfunction

  function automatic bit form_pair(int form);
    return form >= NumRegionsTb;
  endfunction

  function automatic int region_size(int region);
    return (region == 0) ? RegionSize : QuadRegionSize;
  endfunction

  function automatic string form_name(int form);
    if (form == 0) return "A";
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

  task automatic check_region(int port, region_check_t check, region_rows_t data);
    int cols;
    if (!check.valid || !job_usable(check.info.job)) return;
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
    b_pipe[1]          = b_pipe[0];
    b_pipe[0].info     = region_b_info;
    b_pipe[0].form     = region_b_form;
    b_pipe[0].valid    = rst_ni && reg_b_rd_valid_i;
    b_pipe[0].row      = int'(reg_b_rd_i.row);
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
  int         copies_requested = 0;
  int         copies_finished = 0;
  int         back_to_back_copies = 0;
  int         edge_copies = 0;
  longint     lead_last               [longint];
  longint     lead_first              [longint];
  longint     win_wait                [longint];

  longint     copy_rows_beside_a = 0;
  longint     copy_rows_beside_b = 0;

  always @(posedge clk_i) begin
    if (rst_ni && copy_done_o) copies_finished++;
    if (rst_ni && dut.region_wr_valid && reg_a_rd_valid_i) copy_rows_beside_a++;
    if (rst_ni && dut.region_wr_valid && reg_b_rd_valid_i) copy_rows_beside_b++;
  end

  function automatic int pick_center(int range);
    int choice;
    choice = $urandom_range(3);
    if (choice == 0) return -range;
    if (choice == 1) return range;
    return $urandom_range(2 * range) - range;
  endfunction

  // centers A and B0 to B3, some B equal to A as when every candidate is A
  function automatic slot_info_t new_slot_info(int job_index, sb_token_t token);
    slot_info_t info;
    info.job  = job_index;
    info.sb_x = token.sb_x;
    info.sb_y = token.sb_y;
    for (int region = 0; region < NumRegionsTb; region++) begin
      info.center_x[region] = pick_center(64);
      info.center_y[region] = pick_center(32);
      if (region != 0 && $urandom_range(7) == 0) begin
        info.center_x[region] = info.center_x[0];
        info.center_y[region] = info.center_y[0];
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

  task automatic request_copy(int slot, slot_info_t info, sb_token_t token);
    copy_req_valid_i      = 1'b1;
    copy_req_i.partition  = token.partition;
    copy_req_i.slot       = slot[0];
    copy_req_i.center_a.x = 8'(info.center_x[0]);
    copy_req_i.center_a.y = 8'(info.center_y[0]);
    for (int quad = 0; quad < NumQuads; quad++) begin
      copy_req_i.center_b[quad].x = 8'(info.center_x[quad+1]);
      copy_req_i.center_b[quad].y = 8'(info.center_y[quad+1]);
    end
    copy_req_i.sb_x   = token.sb_x;
    copy_req_i.sb_y   = token.sb_y;
    copy_req_i.width  = token.job.width;
    copy_req_i.height = token.job.height;
    while (!copy_req_ready_o) @(negedge clk_i);
    @(negedge clk_i);
    copy_req_valid_i = 1'b0;
    copies_requested++;
    if (slot_clamped(info)) edge_copies++;
  endtask

  task automatic wait_copies();
    while (copies_finished != copies_requested) @(negedge clk_i);
  endtask

  // port A: every form from every row start to a few rows past the region,
  // then one start far past it
  task automatic sweep_slot(int slot, slot_info_t info);
    for (int form = 0; form < NumForms; form++) begin
      int size;
      size = region_size(form_region(form));
      for (int read = 0; read <= size + PortRows + 2; read++) begin
        int row;
        row = (read <= size + PortRows + 1) ? read : $urandom_range((1 << RegionRowW) - 1, size);
        reg_a_rd_valid_i   = 1'b1;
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

  // window and candidate rows of one SB
  task automatic open_window(sb_token_t token, int job_index);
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
    if (killed[token.job.session][token.job.job_seq]) return;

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

  // a searched SB of another partition that can be copied straight after
  function automatic bit pair_candidate(sb_token_t next, sb_token_t token);
    return (next.kind == TokSb) && !next.kill && next.job.search_en && token_live(next) &&
           (next.partition != token.partition) && !jobs[token_job(next)].slow;
  endfunction

  task automatic release_token(sb_token_t token, bit counted);
    part_done_valid_i = 1'b1;
    part_done_i       = token.partition;
    if (counted) part_count[token.partition]--;
    in_flight--;
    tokens_done++;
  endtask

  initial begin
    int region_slot;
    win_req_valid_i   = 1'b0;
    win_req_i         = '0;
    cand_rd_valid_i   = 1'b0;
    cand_rd_i         = '0;
    copy_req_valid_i  = 1'b0;
    copy_req_i        = '0;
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
        release_token(token, counted);
        continue;
      end

      start       = cycle;
      paired      = 1'b0;
      second_live = 1'b0;
      open_window(token, job_index);

      if (token_live(token)) begin
        // Every other SB, when the next token is a searched SB of another
        // partition, both SBs are copied back to back into the two slots and
        // port A sweeps the first slot while the second copy writes.
        paired = (sbs_searched % 2 == 1) && !jobs[job_index].slow && (pipe_q.size() != 0) &&
                 pair_candidate(pipe_q[0], token);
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
        slot_info[region_slot] = new_slot_info(job_index, token);
        request_copy(region_slot, slot_info[region_slot], token);
        if (second_live) begin
          slot_busy[other] = 1'b1;
          slot_info[other] = new_slot_info(second_job, second);
          request_copy(other, slot_info[other], second);
          sweep_slot(region_slot, slot_info[region_slot]);
          wait_copies();
          sweep_slot(other, slot_info[other]);
          frac_q.push_back(slot_info[region_slot]);
          frac_slot_q.push_back(region_slot);
          frac_q.push_back(slot_info[other]);
          frac_slot_q.push_back(other);
          back_to_back_copies++;
          sbs_searched += 2;
        end else begin
          wait_copies();
          sweep_slot(region_slot, slot_info[region_slot]);
          frac_q.push_back(slot_info[region_slot]);
          frac_slot_q.push_back(region_slot);
          region_slot = other;
          sbs_searched++;
        end
      end

      if (jobs[job_index].slow) begin
        while (cycle - start < SlowPeriod) @(negedge clk_i);
      end else begin
        repeat ($urandom_range(100)) @(negedge clk_i);
      end
      release_token(token, counted);
      if (paired) begin
        @(negedge clk_i);
        release_token(second, second_counted);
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
      info   = frac_q.pop_front();
      slot   = frac_slot_q.pop_front();
      length = jobs[info.job].slow ? 2000 : $urandom_range(400, 100);
      for (int step = 0; step < length; step++) begin
        int form;
        int size;
        form              = $urandom_range(NumForms - 1);
        size              = region_size(form_region(form));
        reg_b_rd_valid_i  = ($urandom_range(1) == 0);
        reg_b_rd_i.slot   = slot[0];
        reg_b_rd_i.region = region_sel_e'(form_region(form));
        reg_b_rd_i.pair   = form_pair(form);
        reg_b_rd_i.row    = RegionRowW'(($urandom_range(7) == 0) ?
            $urandom_range((1 << RegionRowW) - 1) : $urandom_range(size - 1));
        region_b_info     = info;
        region_b_form     = form;
        @(negedge clk_i);
      end
      reg_b_rd_valid_i = 1'b0;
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
    $display("region copies %0d, back to back %0d, reaching a frame edge %0d", copies_finished,
             back_to_back_copies, edge_copies);
    $display("region rows written beside a read of the other slot: port A %0d, port B %0d",
             copy_rows_beside_a, copy_rows_beside_b);
    for (int form = 0; form < NumForms; form++) begin
      $display("region reads %-6s port A %0d, port B %0d", form_name(form), form_checked[0][form],
               form_checked[1][form]);
    end
    $display("region rows past the end checked %0d", past_end_checked);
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
    build_sequence();
    $display("jobs %0d, tokens %0d", jobs.size(), tokens.size());

    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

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
    $display("PASS");
    $finish;
  end

endmodule
