// ============================================================================
// tb_mme_desc.sv : descriptor engine unit test
// ============================================================================

module tb_mme_desc;

  import mme_pkg::*;
  import mme_ctrl_pkg::*;

  localparam int unsigned Watchdog  = 200000;
  localparam int unsigned RingLog2  = 2;
  localparam int unsigned RingSize  = 1 << RingLog2;
  localparam int unsigned MaxJobs   = 64;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // DUT
  // ==========================================================================

  sess_cfg_t   [NumSessions-1:0]                cfg;
  logic                                         quiesce;
  logic        [NumSessions-1:0][RingIdxW-1:0]  tail;
  logic        [NumSessions-1:0][RingIdxW-1:0]  cpl_count;
  logic                                         doorbell_valid;
  logic        [SessionW-1:0]                   doorbell_session;
  logic        [RingIdxW-1:0]                   doorbell_tail;
  logic                                         cmd_valid;
  sess_cmd_t                                    cmd;
  logic                                         ctx_valid;
  logic        [SessionW-1:0]                   ctx_session;
  sess_ctx_t                                    ctx_data;
  logic        [NumSessions-1:0][RingIdxW-1:0]  head;
  sess_state_e [NumSessions-1:0]                state;
  err_e        [NumSessions-1:0]                error;
  logic        [NumSessions-1:0]                reset_done;
  logic                                         rd_req_valid;
  logic                                         rd_req_ready;
  axi_rd_req_t                                  rd_req;
  logic                                         rd_rsp_valid;
  axi_rd_rsp_t                                  rd_rsp;
  logic        [NumSessions-1:0][QuantumW-1:0]  avail;
  logic        [NumSessions-1:0]                sess_rect;
  logic                                         grant_valid;
  logic                                         grant_ready;
  grant_t                                       grant;
  logic                                         qend_valid;
  grant_t                                       qend;
  logic        [NumSessions-1:0]                sess_clear;
  logic                                         fault_valid;
  logic                                         fault_ready;
  fault_t                                       fault;
  logic                                         kill_valid;
  kill_t                                        kill;
  logic                                         tok_valid;
  logic                                         tok_ready;
  sb_token_t                                    tok;
  logic                                         retire_valid;
  logic        [SessionW-1:0]                   retire_session;
  logic                                         done_valid;
  job_done_t                                    done;
  logic        [NumSessions-1:0]                resetting;
  logic        [NumSessions-1:0]                busy;
  logic                                         pipe_empty;
  logic        [NumSessions-1:0]                fault_pending;
  job_slots_t  [NumSessions-1:0]                killed_slots;

  mme_desc u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .sess_cfg_i         (cfg),
    .quiesce_i          (quiesce),
    .tail_i             (tail),
    .cpl_count_i        (cpl_count),
    .doorbell_valid_i   (doorbell_valid),
    .doorbell_session_i (doorbell_session),
    .doorbell_tail_i    (doorbell_tail),
    .cmd_valid_i        (cmd_valid),
    .cmd_i              (cmd),
    .ctx_rd_valid_o     (ctx_valid),
    .ctx_rd_session_o   (ctx_session),
    .ctx_rd_data_i      (ctx_data),
    .head_o             (head),
    .state_o            (state),
    .error_o            (error),
    .reset_done_o       (reset_done),
    .rd_req_valid_o     (rd_req_valid),
    .rd_req_ready_i     (rd_req_ready),
    .rd_req_o           (rd_req),
    .rd_rsp_valid_i     (rd_rsp_valid),
    .rd_rsp_i           (rd_rsp),
    .sess_avail_o       (avail),
    .sess_rect_o        (sess_rect),
    .grant_valid_i      (grant_valid),
    .grant_ready_o      (grant_ready),
    .grant_i            (grant),
    .quantum_end_valid_o(qend_valid),
    .quantum_end_o      (qend),
    .sess_clear_o       (sess_clear),
    .fault_valid_i      (fault_valid),
    .fault_ready_o      (fault_ready),
    .fault_i            (fault),
    .fault_pending_i    (fault_pending),
    .kill_valid_o       (kill_valid),
    .kill_o             (kill),
    .killed_o           (killed_slots),
    .out_tok_valid_o    (tok_valid),
    .out_tok_ready_i    (tok_ready),
    .out_tok_o          (tok),
    .retire_valid_i     (retire_valid),
    .retire_session_i   (retire_session),
    .job_done_valid_i   (done_valid),
    .job_done_i         (done),
    .sess_resetting_o   (resetting),
    .sess_busy_i        (busy),
    .pipe_empty_o       (pipe_empty)
  );

  // ==========================================================================
  // Memory and descriptors
  // ==========================================================================

  typedef logic [15:0][31:0] desc_words_t;

  logic [AxiDataW-1:0] mem [logic [AxiAddrW-6:0]];
  err_e                mem_err [logic [AxiAddrW-6:0]];

  // per session: descriptor contents by index
  desc_words_t descs  [NumSessions][MaxJobs];
  cost_table_t costs  [NumSessions];

  function automatic logic [AxiAddrW-1:0] ring_base(int s);
    return 40'h01_0000_0000 + AxiAddrW'(s) * 40'h1_0000;
  endfunction

  function automatic desc_words_t make_desc(int width, int height, int bd10, int tag);
    desc_words_t words;
    int          bps;
    bps       = bd10 ? 2 : 1;
    words     = '0;
    words[0]  = {8'h4D, 18'd0, 1'(bd10), 2'd1, 1'b0, 1'b1, 1'b1};
    words[1]  = {16'(height), 16'(width)};
    words[2]  = {16'd300, 8'd32, 8'd64};
    words[3]  = {16'((width * bps + 31) / 32 * 32), 16'((width * bps + 31) / 32 * 32)};
    words[4]  = {16'd0, 16'(((width + 3) / 4 * bps + 31) / 32 * 32)};
    words[5]  = 32'h04030201;
    words[6]  = 32'h1000_0000;
    words[7]  = 32'h2000_0000;
    words[8]  = 32'h3000_0000;
    words[9]  = 32'h4000_0000;
    words[10] = 32'h5000_0000;
    words[11] = 32'h0000_0005;
    words[15] = 32'(tag);
    // RECT on every job with an odd tag
    words[0][6] = 1'(tag);
    return words;
  endfunction

  task automatic put_desc(int s, int index, desc_words_t words);
    logic [AxiAddrW-1:0] addr;
    descs[s][index] = words;
    addr = ring_base(s) + AxiAddrW'(64 * (index % RingSize));
    mem[addr[AxiAddrW-1:5]]        = words[7:0];
    mem[addr[AxiAddrW-1:5] + 35'd1] = words[15:8];
  endtask

  // ==========================================================================
  // AXI read responder
  // ==========================================================================

  typedef struct {
    axi_rd_req_t req;
    int          due;
  } rd_pending_t;

  rd_pending_t rd_queue[$];
  int          cycle;
  int          rd_beat;
  int          fetches [NumSessions];
  logic        rd_hold_last;
  logic        rd_push;
  logic [AxiAddrW-1:0] last_fetch_addr [NumSessions];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp       <= '0;
      rd_beat      = 0;
      rd_queue.delete();
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        rd_pending_t entry;
        entry.req = rd_req;
        entry.due = cycle + 5 + int'($urandom_range(0, 30));
        rd_queue.push_back(entry);
        fetches[rd_req.session]++;
        last_fetch_addr[rd_req.session] = rd_req.addr;
        if (rd_req.len != 8'd1) $fatal(1, "descriptor burst length %0d", rd_req.len);
        if (rd_req.addr[5:0] != 0) $fatal(1, "descriptor address not 64-byte aligned");
        // every fetch reads the slot of HEAD, also one made again after a discard
        if (rd_req.addr != ring_base(int'(rd_req.session)) +
                           AxiAddrW'(64 * (int'(head[rd_req.session]) % RingSize)))
          $fatal(1, "session %0d descriptor read at %h, HEAD %0d", rd_req.session, rd_req.addr,
                 head[rd_req.session]);
      end
      rd_req_ready <= ($urandom_range(0, 3) != 0);

      rd_rsp_valid <= 1'b0;
      if (rd_queue.size() != 0 && rd_queue[0].due <= cycle && !(rd_hold_last && rd_beat == 1) &&
          (rd_push || $urandom_range(0, 3) != 0)) begin
        logic [AxiAddrW-6:0] line;
        line = rd_queue[0].req.addr[AxiAddrW-1:5] + (AxiAddrW-5)'(rd_beat);
        rd_rsp_valid <= 1'b1;
        rd_rsp.tag   <= rd_queue[0].req.tag;
        rd_rsp.data  <= mem.exists(line) ? mem[line] : '0;
        rd_rsp.err   <= mem_err.exists(line) ? mem_err[line] : ErrNone;
        rd_rsp.last  <= (rd_beat == 1);
        if (rd_beat == 1) begin
          rd_beat = 0;
          void'(rd_queue.pop_front());
        end else begin
          rd_beat = 1;
        end
      end
    end
  end

  // ==========================================================================
  // Scheduler stand-in
  // ==========================================================================

  logic [NumSessions-1:0] sched_mask;
  logic                   quantum_open;
  int                     quantum_session;
  int                     quantum_count;
  int                     quantum_seen;
  int                     quanta;
  logic                   quantum_rect;
  int                     rect_quanta [2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid  <= 1'b0;
      grant        <= '0;
      quantum_open = 1'b0;
      quanta       = 0;
      rect_quanta  = '{0, 0};
    end else begin
      if (grant_valid && grant_ready) begin
        grant_valid <= 1'b0;
      end
      if (qend_valid) begin
        if (!quantum_open) $fatal(1, "quantum end without a grant");
        if (int'(qend.session) != quantum_session) $fatal(1, "quantum end session %0d", qend.session);
        if (int'(qend.count) != quantum_seen)
          $fatal(1, "quantum end count %0d, %0d SB tokens accepted", qend.count, quantum_seen);
        if (quantum_seen > quantum_count) $fatal(1, "quantum overran its grant");
        quantum_open = 1'b0;
        quanta++;
      end else if (!quantum_open && !grant_valid) begin
        for (int k = 0; k < NumSessions; k++) begin
          int s;
          s = (k + cycle) % NumSessions;
          if (!quantum_open && avail[s] != 0 && !sched_mask[s]) begin
            quantum_open    = 1'b1;
            quantum_session = s;
            quantum_count   = int'($urandom_range(1, int'(avail[s])));
            quantum_seen    = 0;
            quantum_rect    = sess_rect[s];
            rect_quanta[sess_rect[s]]++;
            grant_valid    <= 1'b1;
            grant          <= '{session: SessionW'(s), count: QuantumW'(quantum_count)};
          end
        end
      end
    end
  end

  // ==========================================================================
  // Pipeline and result stand-in
  // ==========================================================================

  typedef struct {
    sb_token_t token;
    int        due;
  } flight_t;

  typedef struct {
    int   index;
    err_e status;
  } cpl_log_t;

  flight_t  flight[$];
  kill_t    last_kill       [NumSessions];
  logic     last_kill_valid [NumSessions];
  cpl_log_t cpls [NumSessions][$];
  kill_t    kills[$];
  logic [NumSessions-1:0] hold;
  logic [NumSessions-1:0] hold_end;
  int       hold_from [NumSessions];
  int       exp_job   [NumSessions];
  int       exp_sb    [NumSessions];
  int       sb_tokens [NumSessions];
  int       cpl_delay [$];
  logic     tok_ready_random;
  logic     tok_stop;
  logic     tok_push;

  function automatic sb_token_t model_kill(sb_token_t token, kill_t k);
    logic [JobSeqW-1:0] offset;
    logic [JobSeqW-1:0] span;
    offset = token.job.job_seq - k.seq_first;
    span   = k.seq_last - k.seq_first;
    if (token.job.session == k.session && offset <= span) begin
      token.kill = 1'b1;
      // codes follow job order: a kill with an older first job, or a
      // completion fault's kill, flushes a job-end that has its own code
      if (token.kind == TokJobEnd && token.status == ErrNone) begin
        token.status = (token.job.job_seq == k.seq_first || k.code == ErrSessionReset) ?
                       k.code : ErrFlushed;
      end else if (token.kind == TokJobEnd && token.status != ErrSessionReset &&
                   k.code != ErrSessionReset &&
                   (token.job.job_seq != k.seq_first || k.code == ErrFlushed)) begin
        token.status = ErrFlushed;
      end
    end
    return token;
  endfunction

  // tokens of a session from job hold_from on wait in the stand-in pipeline
  function automatic logic held_job(sb_token_t t);
    logic [JobSeqW-1:0] offset;
    int from;
    from   = hold_from[t.job.session];
    offset = t.job.job_seq - JobSeqW'(from);
    return from >= 0 && !offset[JobSeqW-1];
  endfunction

  task automatic check_token(sb_token_t t);
    int s;
    int cols;
    int rows;
    desc_words_t w;
    s = int'(t.job.session);
    w = descs[s][exp_job[s]];
    if (int'(t.job.desc_index) != exp_job[s])
      $fatal(1, "session %0d token of index %0d, expected %0d", s, t.job.desc_index, exp_job[s]);
    if (t.job.tag != w[15]) $fatal(1, "session %0d tag %h", s, t.job.tag);
    if (t.job.rect != (w[0][6] && w[0][0]))
      $fatal(1, "session %0d RECT %0b, descriptor RECT %0b SEARCH_EN %0b", s, t.job.rect, w[0][6],
             w[0][0]);
    cols = (int'(w[1][15:0]) + 63) / 64;
    rows = (int'(w[1][31:16]) + 63) / 64;
    if (t.kind == TokSb) begin
      if (int'(t.job.width) != int'(w[1][15:0]) || int'(t.job.height) != int'(w[1][31:16]))
        $fatal(1, "frame size decode");
      if (int'(t.job.sb_cols) != cols || int'(t.job.sb_rows) != rows) $fatal(1, "SB grid");
      if (t.job.record_addr != 40'h05_5000_0000 || t.job.src_addr != 40'h01_1000_0000 ||
          t.job.ref_avg_addr != 40'h04_4000_0000 || t.job.lambda != 16'd300 ||
          t.job.range_x != 7'd64 || t.job.range_y != 6'd32 || t.job.avg_writeback != 1'b1)
        $fatal(1, "job field decode");
      if (t.job.cost != costs[s]) $fatal(1, "cost table copy");
      if (int'(t.sb_index) != exp_sb[s] || int'(t.sb_x) != exp_sb[s] % cols ||
          int'(t.sb_y) != exp_sb[s] / cols)
        $fatal(1, "session %0d SB %0d,%0d index %0d, expected index %0d", s, t.sb_x, t.sb_y,
               t.sb_index, exp_sb[s]);
      if (t.first_in_job != (exp_sb[s] == 0) || t.last_in_job != (exp_sb[s] == cols * rows - 1))
        $fatal(1, "first or last flag");
      // a held token may take a kill, but only one that covers its job
      if (t.kill && !(last_kill_valid[s] && model_kill(t, last_kill[s]).kill))
        $fatal(1, "SB token killed without a kill of its job");
      exp_sb[s]++;
      sb_tokens[s]++;
    end else begin
      if (t.status == ErrNone && exp_sb[s] != cols * rows)
        $fatal(1, "session %0d job %0d ended OK after %0d of %0d SBs", s, exp_job[s], exp_sb[s],
               cols * rows);
      exp_job[s]++;
      exp_sb[s] = 0;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_ready      <= 1'b0;
      retire_valid   <= 1'b0;
      retire_session <= '0;
      done_valid     <= 1'b0;
      done           <= '0;
      cpl_count      <= '0;
      flight.delete();
    end else begin
      retire_valid <= 1'b0;
      done_valid   <= 1'b0;

      // kill broadcast reaches every token in the stand-in pipeline
      if (kill_valid) begin
        kills.push_back(kill);
        last_kill[kill.session]       = kill;
        last_kill_valid[kill.session] = 1'b1;
        foreach (flight[i]) flight[i].token = model_kill(flight[i].token, kill);
      end

      if (tok_valid && tok_ready) begin
        flight_t entry;
        check_token(tok);
        entry.token = kill_valid ? model_kill(tok, kill) : tok;
        entry.due   = cycle + 4 + int'($urandom_range(0, 30));
        flight.push_back(entry);
        if (tok.kind == TokSb && quantum_open && int'(tok.job.session) == quantum_session) begin
          quantum_seen++;
          // the RECT the scheduler saw at the grant is that of the SBs granted
          if (tok.job.rect != quantum_rect)
            $fatal(1, "session %0d SB of RECT %0b in a quantum granted with RECT %0b", quantum_session,
                   tok.job.rect, quantum_rect);
        end
      end
      if (tok_stop) tok_ready <= 1'b0;
      else if (tok_push) tok_ready <= 1'b1;
      else tok_ready <= tok_ready_random ? ($urandom_range(0, 3) != 0) : 1'b1;

      if (flight.size() != 0 && flight[0].due <= cycle && !hold[flight[0].token.job.session] &&
          !held_job(flight[0].token) &&
          !(hold_end[flight[0].token.job.session] && flight[0].token.kind == TokJobEnd)) begin
        sb_token_t t;
        t = flight[0].token;
        void'(flight.pop_front());
        retire_valid   <= 1'b1;
        retire_session <= t.job.session;
        if (t.kind == TokJobEnd && t.status != ErrSessionReset && !resetting[t.job.session]) begin
          cpl_log_t entry;
          entry.index  = int'(t.job.desc_index);
          entry.status = t.status;
          cpls[t.job.session].push_back(entry);
          done_valid   <= 1'b1;
          done         <= '{session: t.job.session, job_seq: t.job.job_seq};
          cpl_count[t.job.session] <= cpl_count[t.job.session] + 16'd1;
        end
      end

      for (int s = 0; s < NumSessions; s++) begin
        if (reset_done[s]) cpl_count[s] <= '0;
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  task automatic tick(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic send_cmd(int s, sess_cmd_e c);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd       = '{session: SessionW'(s), cmd: c};
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  task automatic send_fault(int s, int seq, err_e code, logic write = 1'b0,
                            logic completion = 1'b0);
    @(negedge clk);
    fault_valid = 1'b1;
    fault       = '{session: SessionW'(s), job_seq: JobSeqW'(seq), code: code, write: write,
                    completion: completion};
    do @(posedge clk); while (!fault_ready);
    @(negedge clk);
    fault_valid = 1'b0;
  endtask

  task automatic ring(int s, int new_tail);
    @(negedge clk);
    tail[s] = RingIdxW'(new_tail);
  endtask

  task automatic wait_state(int s, sess_state_e st, int limit);
    int n;
    n = 0;
    while (state[s] != st) begin
      @(posedge clk);
      n++;
      if (n > limit) $fatal(1, "session %0d stuck in state %0d, waiting for %0d", s, state[s], st);
    end
  endtask

  task automatic expect_cpl(int s, int index, err_e status);
    cpl_log_t entry;
    if (cpls[s].size() == 0) $fatal(1, "session %0d: no completion for index %0d", s, index);
    entry = cpls[s].pop_front();
    if (entry.index != index || entry.status != status)
      $fatal(1, "session %0d completion index %0d status %0d, expected index %0d status %0d", s,
             entry.index, entry.status, index, status);
  endtask

  task automatic expect_kill(int s, int first, int last, err_e code);
    kill_t k;
    if (kills.size() == 0) $fatal(1, "no kill broadcast for session %0d", s);
    k = kills.pop_front();
    if (int'(k.session) != s || int'(k.seq_first) != first || int'(k.seq_last) != last ||
        k.code != code)
      $fatal(1, "kill %0d [%0d,%0d] code %0d, expected %0d [%0d,%0d] code %0d", k.session,
             k.seq_first, k.seq_last, k.code, s, first, last, code);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  int clears      [NumSessions];
  int resets_done [NumSessions];

  always @(posedge clk) begin
    // Context RAM model. Between reads the data is overwritten, as an APB
    // read of another session would do.
    if (ctx_valid) begin
      ctx_data.desc_base <= ring_base(ctx_session)[AxiAddrW-1:6];
      ctx_data.cost      <= costs[ctx_session];
    end else begin
      ctx_data <= '1;
    end
    for (int s = 0; s < NumSessions; s++) begin
      if (rst_n && sess_clear[s]) clears[s]++;
      if (rst_n && reset_done[s]) resets_done[s]++;
    end
  end

  initial begin
    rst_n       = 1'b0;
    quiesce     = 1'b0;
    tail        = '0;
    doorbell_valid   = 1'b0;
    doorbell_session = '0;
    doorbell_tail    = '0;
    cmd_valid   = 1'b0;
    cmd         = '0;
    fault_valid = 1'b0;
    fault       = '0;
    busy        = '0;
    fault_pending = '0;
    sched_mask  = '0;
    hold        = '0;
    hold_end    = '0;
    cycle       = 0;
    tok_ready_random = 1'b1;
    tok_stop    = 1'b0;
    tok_push    = 1'b0;
    rd_hold_last = 1'b0;
    rd_push     = 1'b0;
    cfg         = '0;
    for (int s = 0; s < NumSessions; s++) begin
      cfg[s].ring_log2 = RingLog2W'(RingLog2);
      for (int e = 0; e < CostEntries; e++) costs[s][e] = CostEntryW'(s * 16 + e);
      exp_job[s]   = 0;
      exp_sb[s]    = 0;
      fetches[s]   = 0;
      sb_tokens[s] = 0;
      clears[s]      = 0;
      last_kill_valid[s] = 1'b0;
      resets_done[s] = 0;
      hold_from[s]   = -1;
    end
    tick(3);
    rst_n = 1'b1;
    tick(2);

    // ------------------------------------------------------------------------
    // normal jobs on two sessions, ring wraps past 4 entries
    // ------------------------------------------------------------------------
    put_desc(0, 0, make_desc(130, 70, 0, 'h100));
    put_desc(0, 1, make_desc(64, 64, 1, 'h101));
    put_desc(0, 2, make_desc(200, 100, 0, 'h102));
    put_desc(0, 3, make_desc(16, 16, 1, 'h103));
    put_desc(3, 0, make_desc(300, 130, 1, 'h300));
    put_desc(3, 1, make_desc(65, 65, 0, 'h301));
    ring(0, 4);
    ring(3, 2);
    wait_state(0, SessRunning, 10);
    wait_state(0, SessIdle, 20000);
    wait_state(3, SessIdle, 20000);
    for (int i = 0; i < 4; i++) expect_cpl(0, i, ErrNone);
    for (int i = 0; i < 2; i++) expect_cpl(3, i, ErrNone);
    if (head[0] != 16'd4 || head[3] != 16'd2) $fatal(1, "HEAD after normal jobs");
    put_desc(0, 4, make_desc(100, 20, 0, 'h104));
    put_desc(0, 5, make_desc(20, 100, 0, 'h105));
    ring(0, 6);
    wait_state(0, SessRunning, 10);
    wait_state(0, SessIdle, 20000);
    expect_cpl(0, 4, ErrNone);
    expect_cpl(0, 5, ErrNone);
    if (last_fetch_addr[0] != ring_base(0) + 40'd64) $fatal(1, "ring slot of index 5");
    if (sb_tokens[0] != 6 + 1 + 8 + 1 + 2 + 2 || sb_tokens[3] != 15 + 4)
      $fatal(1, "SB token totals %0d %0d", sb_tokens[0], sb_tokens[3]);
    $display("normal jobs: %0d quanta", quanta);

    // ------------------------------------------------------------------------
    // every validation rule, each followed by RESUME
    // ------------------------------------------------------------------------
    begin
      desc_words_t w;
      int index;
      for (int i = 0; i < 4; i++) put_desc(1, i, make_desc(64, 64, 0, 'h1F0 + i));
      ring(1, 4);
      wait_state(1, SessRunning, 10);
      wait_state(1, SessIdle, 20000);
      for (int i = 0; i < 4; i++) expect_cpl(1, i, ErrNone);
      index = 4;
      for (int rule = 0; rule < 21; rule++) begin
        w = make_desc(128, 64, rule % 2, 'h200 + rule);
        case (rule)
          0:  w[0][31:24] = 8'h4C;
          1:  w[0][7]     = 1'b1;
          2:  w[4][20]    = 1'b1;
          3:  w[11][8]    = 1'b1;
          4:  w[13][0]    = 1'b1;
          5:  w[1][15:0]  = 16'd15;
          6: begin
            w[1][15:0]  = 16'd4097;
            w[3]        = {16'h2040, 16'h2040};
            w[4][15:0]  = 16'h0820;
          end
          7:  w[1][31:16] = 16'd15;
          8:  w[1][31:16] = 16'd2305;
          9:  w[2][7:0]   = 8'd65;
          10: w[2][15:8]  = 8'd33;
          11: w[0][1:0]   = 2'b00;
          12: w[6][3]     = 1'b1;
          13: w[10][4]    = 1'b1;
          14: w[3][15:0]  = 16'd32;
          15: w[3][31:16] = 16'd96;
          16: w[4][15:0]  = 16'd32;
          17: w[9][0]     = 1'b1;
          18: w[3][16]    = 1'b1;
          19: w[12][31]   = 1'b1;
          20: w[0][23]    = 1'b1;
          default: ;
        endcase
        if (rule == 15) w[0][0] = 1'b1;
        if (rule == 16) begin
          w[1][15:0] = 16'd160;
          w[3]       = {16'd320, 16'd320};
        end
        put_desc(1, index, w);
        w = make_desc(64, 128, 0, 'h280 + rule);
        // REF_STRIDE is not checked without SEARCH_EN
        if (rule == 18) begin
          w[0][0]     = 1'b0;
          w[3][31:16] = 16'd32;
        end
        put_desc(1, index + 1, w);
        ring(1, index + 2);
        wait_state(1, SessHalted, 20000);
        tick(40);
        if (error[1] != ErrBadDescriptor) $fatal(1, "rule %0d: ERROR %0d", rule, error[1]);
        if (head[1] != RingIdxW'(index + 1)) $fatal(1, "rule %0d: HEAD %0d", rule, head[1]);
        expect_cpl(1, index, ErrBadDescriptor);
        send_cmd(1, CmdResume);
        wait_state(1, SessIdle, 20000);
        expect_cpl(1, index + 1, ErrNone);
        index += 2;
      end
      $display("validation: 21 rules");
    end

    // ------------------------------------------------------------------------
    // fault on job k+1 while job k drains
    // ------------------------------------------------------------------------
    for (int i = 0; i < 3; i++) put_desc(2, i, make_desc(128, 128, 0, 'h400 + i));
    hold[2] = 1'b1;
    ring(2, 3);
    wait (exp_job[2] == 2 && head[2] == 16'd3);
    send_fault(2, 1, ErrReadError);
    tick(4);
    expect_kill(2, 1, 2, ErrReadError);
    wait_state(2, SessHalted, 10);
    tick(50);
    hold[2] = 1'b0;
    tick(200);
    expect_cpl(2, 0, ErrNone);
    expect_cpl(2, 1, ErrReadError);
    expect_cpl(2, 2, ErrFlushed);
    if (error[2] != ErrReadError) $fatal(1, "error after read fault");
    if (head[2] != 16'd3) $fatal(1, "HEAD after fault");
    // a fault of a killed job changes nothing
    send_fault(2, 2, ErrWindowFault);
    tick(4);
    if (kills.size() != 0 || error[2] != ErrReadError) $fatal(1, "fault on a killed job acted");
    send_cmd(2, CmdResume);
    wait_state(2, SessIdle, 100);

    // a late read fault of a killed job after RESUME, once its completion is issued
    put_desc(2, 3, make_desc(128, 128, 0, 'h403));
    hold[2] = 1'b1;
    ring(2, 4);
    wait (head[2] == 16'd4);
    send_fault(2, 1, ErrReadError);
    tick(4);
    if (kills.size() != 0 || state[2] != SessRunning) $fatal(1, "stale read fault after RESUME acted");
    hold[2] = 1'b0;
    tick(200);
    expect_cpl(2, 3, ErrNone);
    wait_state(2, SessIdle, 100);
    $display("fault on job k+1: done");

    // ------------------------------------------------------------------------
    // abort with no SB in flight, and abort with no job admitted
    // ------------------------------------------------------------------------
    sched_mask[4] = 1'b1;
    put_desc(4, 0, make_desc(64, 64, 0, 'h500));
    ring(4, 1);
    wait (head[4] == 16'd1);
    tick(10);
    send_cmd(4, CmdAbort);
    tick(4);
    expect_kill(4, 0, 0, ErrAborted);
    wait_state(4, SessHalted, 10);
    tick(100);
    expect_cpl(4, 0, ErrAborted);
    if (error[4] != ErrAborted) $fatal(1, "error after abort");
    put_desc(4, 1, make_desc(64, 64, 0, 'h501));
    mem_err[(ring_base(4) + 40'd64) >> 5] = ErrReadError;
    sched_mask[4] = 1'b0;
    send_cmd(4, CmdResume);
    ring(4, 2);
    wait (fetches[4] == 2);
    wait_state(4, SessHalted, 200);
    if (error[4] != ErrReadError || head[4] != 16'd1) $fatal(1, "descriptor read fault");
    tick(50);
    if (cpls[4].size() != 0 || kills.size() != 0) $fatal(1, "descriptor fault made a job");
    mem_err.delete();
    send_cmd(4, CmdResume);
    wait_state(4, SessIdle, 5000);
    expect_cpl(4, 1, ErrNone);
    if (last_fetch_addr[4] != ring_base(4) + 40'd64) $fatal(1, "refetch address");
    // abort while the fetch is still in flight: no job, no completion
    put_desc(4, 2, make_desc(64, 64, 0, 'h502));
    ring(4, 3);
    wait (rd_req_valid && rd_req.session == 5'd4);
    send_cmd(4, CmdAbort);
    tick(60);
    if (state[4] != SessHalted || error[4] != ErrAborted || head[4] != 16'd2 ||
        cpls[4].size() != 0 || kills.size() != 0)
      $fatal(1, "abort with no job admitted");
    send_cmd(4, CmdResume);
    wait_state(4, SessIdle, 5000);
    expect_cpl(4, 2, ErrNone);
    $display("abort: done");

    // ------------------------------------------------------------------------
    // session reset waits for tokens and the AXI port
    // ------------------------------------------------------------------------
    for (int i = 0; i < 3; i++) put_desc(5, i, make_desc(256, 192, 1, 'h600 + i));
    hold[5]       = 1'b1;
    busy[5]       = 1'b1;
    sched_mask[5] = 1'b1;
    ring(5, 3);
    wait (head[5] == 16'd2);
    sched_mask[5] = 1'b0;
    wait (exp_sb[5] >= 5);
    send_cmd(5, CmdReset);
    tick(4);
    if (clears[5] != 1) $fatal(1, "session clear pulses %0d", clears[5]);
    expect_kill(5, 0, 1, ErrSessionReset);
    wait_state(5, SessResetting, 10);
    tick(100);
    hold[5] = 1'b0;
    tick(200);
    if (state[5] != SessResetting) $fatal(1, "reset finished while the port was busy");
    if (cpls[5].size() != 0) $fatal(1, "reset job completed");
    busy[5] = 1'b0;
    wait_state(5, SessIdle, 10);
    if (head[5] != 0 || error[5] != ErrNone) $fatal(1, "session state after reset");
    tick(2);
    if (resets_done[5] != 1) $fatal(1, "reset done pulses %0d", resets_done[5]);
    // the next job starts from ring slot 0 with a new sequence number
    put_desc(5, 0, make_desc(64, 64, 0, 'h700));
    exp_job[5] = 0;
    exp_sb[5]  = 0;
    ring(5, 1);
    wait_state(5, SessRunning, 10);
    wait_state(5, SessIdle, 5000);
    expect_cpl(5, 0, ErrNone);
    if (last_fetch_addr[5] != ring_base(5)) $fatal(1, "fetch after reset");
    $display("reset: done");

    // ------------------------------------------------------------------------
    // a bad job admitted into the slot read for a late flush round
    // ------------------------------------------------------------------------
    // Jobs 0 to 3 fill every slot of session 6 first, so a stale read shows up
    // as the tag and index of job 1. Job 4 is aborted with its job-end held,
    // and RESUME starts the fetch of job 5, which fails validation. Its last
    // beat and the job-end of job 4 are released in the same cycle, so job 5
    // is admitted two cycles later, as the extra flush round reads its slot.
    for (int i = 0; i < 4; i++) put_desc(6, i, make_desc(64, 64, 0, 'h800 + i));
    ring(6, 4);
    wait_state(6, SessRunning, 10);
    wait_state(6, SessIdle, 5000);
    for (int i = 0; i < 4; i++) expect_cpl(6, i, ErrNone);
    begin
      desc_words_t w;
      w = make_desc(64, 64, 0, 'h805);
      w[0][31:24] = 8'h4C;
      put_desc(6, 4, make_desc(64, 64, 0, 'h804));
      put_desc(6, 5, w);
    end
    sched_mask[6] = 1'b1;
    ring(6, 5);
    wait (head[6] == 16'd5);
    tick(10);
    tok_stop = 1'b1;
    send_cmd(6, CmdAbort);
    tick(4);
    expect_kill(6, 4, 4, ErrAborted);
    wait (tok_valid && tok.kind == TokJobEnd && tok.job.session == 5'd6);
    rd_hold_last = 1'b1;
    ring(6, 6);
    send_cmd(6, CmdResume);
    wait (fetches[6] == 6 && rd_beat == 1);
    @(negedge clk);
    rd_hold_last = 1'b0;
    rd_push      = 1'b1;
    tok_stop     = 1'b0;
    tok_push     = 1'b1;
    @(posedge clk);
    @(negedge clk);
    rd_push  = 1'b0;
    tok_push = 1'b0;
    if (!(tok_valid && tok_ready && rd_rsp_valid && rd_rsp.last))
      $fatal(1, "job-end and last descriptor beat not in the same cycle");
    begin
      sb_token_t t;
      do @(negedge clk); while (!(tok_valid && tok_ready && tok.job.session == 5'd6));
      t = tok;
      if (t.kind != TokJobEnd || t.status != ErrBadDescriptor || t.job.job_seq != JobSeqW'(5) ||
          int'(t.job.desc_index) != 5 || t.job.tag != 32'h805)
        $fatal(1, "job-end after the late flush round: kind %0d status %0d seq %0d index %0d tag %h",
               t.kind, t.status, t.job.job_seq, t.job.desc_index, t.job.tag);
    end
    sched_mask[6] = 1'b0;
    wait_state(6, SessHalted, 200);
    tick(100);
    if (error[6] != ErrBadDescriptor || head[6] != 16'd6) $fatal(1, "state after the bad job");
    expect_cpl(6, 4, ErrAborted);
    expect_cpl(6, 5, ErrBadDescriptor);
    send_cmd(6, CmdResume);
    wait_state(6, SessIdle, 1000);
    $display("admission during a slot read: done");

    late_fault_rounds();
    late_fault_reset();
    flush_rotation();
    early_quantum_end();
    completion_beside_kill();
    abort_meets_fault();
    late_completion_fault();
    faults_out_of_order();
    abort_waits_for_port();
    resume_beside_fault();
    fetch_at_halt();
    fetch_after_invalid();
    jobs_before_fetch_fault();
    doorbell_at_reset_end();
    tail_moved_back();

    tick(50);
    if (!pipe_empty) $fatal(1, "pipe not empty at the end");
    $display("RECT: %0d quanta granted with RECT clear, %0d with RECT set", rect_quanta[0], rect_quanta[1]);
    if (rect_quanta[0] == 0 || rect_quanta[1] == 0) $fatal(1, "quanta of one RECT value only");
    for (int s = 0; s < NumSessions; s++) begin
      if (cpls[s].size() != 0) $fatal(1, "session %0d: unexpected completions", s);
    end
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // Late faults of killed jobs
  // ==========================================================================

  // A fault of a killed job must change nothing however late it arrives.
  task automatic expect_no_kill(int s, sess_state_e st, string what);
    tick(4);
    if (kills.size() != 0) $fatal(1, "%s: fault of a killed job made a kill", what);
    if (state[s] != st) $fatal(1, "%s: state %0d, expected %0d", what, state[s], st);
  endtask

  task automatic late_faults(int s, int base, sess_state_e st, string what);
    send_fault(s, base + 2, ErrReadError);
    expect_no_kill(s, st, {what, ", read"});
    send_fault(s, base + 3, ErrWriteError, 1'b1);
    expect_no_kill(s, st, {what, ", record write"});
  endtask

  // Session 7 runs jobs base to base + 3, and job base + 2 faults while jobs
  // base + 2 and base + 3 wait for their completions. After RESUME jobs
  // base + 4 and base + 5 run, and job base + 5 faults. The killed jobs'
  // read and record write faults arrive before RESUME, after it, after the
  // new jobs are issued, or after the later kill.
  task automatic late_fault_rounds();
    int s;
    s = 7;
    for (int when = 0; when < 4; when++) begin
      int base;
      base = 6 * when;
      for (int i = 0; i < 4; i++) put_desc(s, base + i, make_desc(64, 64, 0, 'h900 + base + i));
      hold_from[s] = base + 2;
      ring(s, base + 4);
      wait (exp_job[s] == base + 4 && cpls[s].size() == 2);
      expect_cpl(s, base, ErrNone);
      expect_cpl(s, base + 1, ErrNone);
      send_fault(s, base + 2, ErrReadError);
      tick(4);
      expect_kill(s, base + 2, base + 3, ErrReadError);
      wait_state(s, SessHalted, 10);
      if (when == 0) late_faults(s, base, SessHalted, "before RESUME");
      send_cmd(s, CmdResume);
      wait_state(s, SessRunning, 10);
      if (when == 1) late_faults(s, base, SessRunning, "after RESUME");
      put_desc(s, base + 4, make_desc(64, 64, 0, 'h900 + base + 4));
      put_desc(s, base + 5, make_desc(64, 64, 0, 'h900 + base + 5));
      ring(s, base + 6);
      wait (exp_job[s] == base + 6);
      if (when == 2) late_faults(s, base, SessRunning, "after the next jobs");
      send_fault(s, base + 5, ErrWindowFault);
      tick(4);
      expect_kill(s, base + 5, base + 5, ErrWindowFault);
      wait_state(s, SessHalted, 10);
      if (when == 3) late_faults(s, base, SessHalted, "after a later kill");
      hold_from[s] = -1;
      wait (cpls[s].size() == 4);
      expect_cpl(s, base + 2, ErrReadError);
      expect_cpl(s, base + 3, ErrFlushed);
      expect_cpl(s, base + 4, ErrNone);
      expect_cpl(s, base + 5, ErrWindowFault);
      // completions issued, slots not yet admitted again
      late_faults(s, base, SessHalted, "after the completions");
      send_cmd(s, CmdResume);
      wait_state(s, SessIdle, 100);
    end

    // A completion write fault of a killed job halts the session and
    // flushes the job after it.
    put_desc(s, 24, make_desc(64, 64, 0, 'h918));
    hold_from[s] = 24;
    ring(s, 25);
    wait (exp_job[s] == 25);
    send_fault(s, 21, ErrWriteError, 1'b1, 1'b1);
    tick(4);
    expect_kill(s, 24, 24, ErrFlushed);
    wait_state(s, SessHalted, 10);
    if (error[s] != ErrWriteError) $fatal(1, "completion write fault of a killed job: ERROR %0d",
                                          error[s]);
    hold_from[s] = -1;
    wait (cpls[s].size() == 1);
    expect_cpl(s, 24, ErrFlushed);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);
    $display("late faults of killed jobs: done");
  endtask

  // Session 8 is reset with killed jobs waiting for their completions. Their
  // faults during RESETTING and after it change nothing, and the next job
  // runs with the next sequence number.
  task automatic late_fault_reset();
    int s;
    s = 8;
    for (int i = 0; i < 4; i++) put_desc(s, i, make_desc(64, 64, 0, 'hA00 + i));
    hold_from[s] = 2;
    ring(s, 4);
    wait (exp_job[s] == 4 && cpls[s].size() == 2);
    expect_cpl(s, 0, ErrNone);
    expect_cpl(s, 1, ErrNone);
    send_fault(s, 2, ErrReadError);
    tick(4);
    expect_kill(s, 2, 3, ErrReadError);
    busy[s] = 1'b1;
    send_cmd(s, CmdReset);
    tick(4);
    expect_kill(s, 2, 3, ErrSessionReset);
    wait_state(s, SessResetting, 10);
    // TAIL reads 0 after the reset, as the registers clear it
    ring(s, 0);
    late_faults(s, 0, SessResetting, "during RESETTING");
    send_fault(s, 3, ErrWriteError, 1'b1, 1'b1);
    expect_no_kill(s, SessResetting, "completion write during RESETTING");
    hold_from[s] = -1;
    tick(200);
    busy[s] = 1'b0;
    wait_state(s, SessIdle, 10);
    if (cpls[s].size() != 0) $fatal(1, "reset job completed");
    late_faults(s, 0, SessIdle, "after the reset");
    put_desc(s, 0, make_desc(64, 64, 0, 'hA10));
    exp_job[s] = 0;
    exp_sb[s]  = 0;
    hold_from[s] = 4;
    ring(s, 1);
    wait (exp_job[s] == 1);
    late_faults(s, 0, SessRunning, "beside the job after the reset");
    hold_from[s] = -1;
    wait_state(s, SessIdle, 200);
    expect_cpl(s, 0, ErrNone);
    $display("late faults around a session reset: done");
  endtask

  // ==========================================================================
  // Flush order
  // ==========================================================================

  // Sessions 9 to 12 each have two admitted jobs that are aborted before they
  // issue. The job-ends leave through the flush path, and no session sends
  // its second job-end before every other waiting session has sent one.
  task automatic flush_rotation();
    int order[$];
    for (int s = 9; s <= 12; s++) begin
      sched_mask[s] = 1'b1;
      put_desc(s, 0, make_desc(64, 64, 0, 'hB00 + s));
      put_desc(s, 1, make_desc(64, 64, 0, 'hB10 + s));
      ring(s, 2);
    end
    for (int s = 9; s <= 12; s++) wait (head[s] == 16'd2);
    tick(10);
    tok_stop = 1'b1;
    tick(2);
    for (int s = 12; s >= 9; s--) begin
      send_cmd(s, CmdAbort);
      tick(4);
      expect_kill(s, 0, 1, ErrAborted);
    end
    tick(10);
    tok_stop = 1'b0;
    tok_push = 1'b1;
    while (order.size() < 8) begin
      @(negedge clk);
      if (tok_valid && tok_ready && tok.kind == TokJobEnd) order.push_back(int'(tok.job.session));
    end
    tok_push = 1'b0;
    for (int k = 0; k < 4; k++) begin
      for (int j = 0; j < k; j++) begin
        if (order[j] == order[k])
          $fatal(1, "flush order %0d %0d %0d %0d: session %0d served twice in one round",
                 order[0], order[1], order[2], order[3], order[k]);
      end
    end
    tick(200);
    for (int s = 9; s <= 12; s++) begin
      expect_cpl(s, 0, ErrAborted);
      expect_cpl(s, 1, ErrFlushed);
      sched_mask[s] = 1'b0;
      send_cmd(s, CmdResume);
      wait_state(s, SessIdle, 100);
    end
    $display("flush order %0d %0d %0d %0d %0d %0d %0d %0d: done", order[0], order[1], order[2],
             order[3], order[4], order[5], order[6], order[7]);
  endtask

  // ==========================================================================
  // Quantum end at a kill
  // ==========================================================================

  // Session 13's first SB waits at the engine's output while the pipeline
  // takes no token. ABORT ends the quantum with no SB counted while the SB
  // still waits, and the SB is handed on killed afterwards.
  task automatic early_quantum_end();
    int s;
    int waited;
    s = 13;
    put_desc(s, 0, make_desc(256, 64, 0, 'hC00));
    tok_stop = 1'b1;
    ring(s, 1);
    wait (tok_valid && tok.kind == TokSb && int'(tok.job.session) == s);
    tick(5);
    if (!quantum_open || quantum_session != s) $fatal(1, "no open quantum of session %0d", s);
    send_cmd(s, CmdAbort);
    waited = 0;
    while (!(qend_valid && int'(qend.session) == s)) begin
      @(posedge clk);
      waited++;
      if (waited > 10) $fatal(1, "quantum of the aborted session still open");
    end
    if (qend.count != '0) $fatal(1, "quantum end counted %0d SBs of a killed quantum", qend.count);
    if (!(tok_valid && tok.kill)) $fatal(1, "killed SB left before the quantum end");
    tick(4);
    expect_kill(s, 0, 0, ErrAborted);
    tok_stop = 1'b0;
    wait_state(s, SessHalted, 10);
    tick(200);
    expect_cpl(s, 0, ErrAborted);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);
    $display("quantum end at a kill: done after %0d cycles", waited);
  endtask

  // ==========================================================================
  // Completion in the cycle of a kill
  // ==========================================================================

  // The job-end of session s waits at the head of the stand-in pipeline until
  // it is due, then leaves, so its completion is issued in the cycle after
  // this task returns, at a negedge.
  task automatic release_end(int s, int seq);
    hold_end[s] = 1'b1;
    do @(negedge clk);
    while (!(flight.size() != 0 && flight[0].token.kind == TokJobEnd &&
             int'(flight[0].token.job.session) == s && int'(flight[0].token.job.job_seq) == seq &&
             flight[0].due <= cycle));
    hold_end[s] = 1'b0;
  endtask

  // A completion issued in the cycle of an ABORT or of a fault of the same
  // job counts as issued. ABORT then applies to the next job, a record write
  // fault halts the session and flushes the next job, and a read fault
  // changes nothing. A fault also waits in the engine's register while a
  // command is given.
  task automatic completion_beside_kill();
    int s;
    s = 14;
    hold_end[s] = 1'b1;

    // ABORT
    for (int i = 0; i < 2; i++) put_desc(s, i, make_desc(64, 64, 0, 'hA00 + i));
    ring(s, 2);
    wait (head[s] == 16'd2);
    release_end(s, 0);
    // job 1's job-end waits until the ABORT's kill has reached it
    @(negedge clk);
    hold_end[s] = 1'b1;
    cmd_valid   = 1'b1;
    cmd         = '{session: SessionW'(s), cmd: CmdAbort};
    if (!done_valid) $fatal(1, "completion not beside the ABORT");
    @(negedge clk);
    cmd_valid = 1'b0;
    tick(4);
    expect_kill(s, 1, 1, ErrAborted);
    if (u_dut.sess_q[s].killed[0]) $fatal(1, "completed job killed by the ABORT");
    hold_end[s] = 1'b0;
    tick(200);
    expect_cpl(s, 0, ErrNone);
    expect_cpl(s, 1, ErrAborted);
    if (state[s] != SessHalted || error[s] != ErrAborted) $fatal(1, "state after the ABORT");
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);

    // record write fault
    hold_end[s] = 1'b1;
    for (int i = 2; i < 4; i++) put_desc(s, i, make_desc(64, 64, 0, 'hA00 + i));
    ring(s, 4);
    wait (head[s] == 16'd4);
    tick(2);
    release_end(s, 2);
    fault_valid = 1'b1;
    fault       = '{session: SessionW'(s), job_seq: JobSeqW'(2), code: ErrWriteError, write: 1'b1,
                    completion: 1'b0};
    @(negedge clk);
    fault_valid = 1'b0;
    if (!done_valid || !u_dut.fault_fire) $fatal(1, "completion not beside the write fault");
    tick(4);
    expect_kill(s, 3, 3, ErrFlushed);
    if (u_dut.sess_q[s].killed[2]) $fatal(1, "completed job killed by its write fault");
    tick(200);
    expect_cpl(s, 2, ErrNone);
    expect_cpl(s, 3, ErrFlushed);
    if (state[s] != SessHalted || error[s] != ErrWriteError) $fatal(1, "state after the write fault");
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);

    // read fault
    hold_end[s] = 1'b1;
    for (int i = 4; i < 6; i++) put_desc(s, i, make_desc(64, 64, 0, 'hA00 + i));
    ring(s, 6);
    wait (head[s] == 16'd6);
    tick(2);
    release_end(s, 4);
    fault_valid = 1'b1;
    fault       = '{session: SessionW'(s), job_seq: JobSeqW'(4), code: ErrReadError, write: 1'b0,
                    completion: 1'b0};
    @(negedge clk);
    fault_valid = 1'b0;
    if (!done_valid || !u_dut.fault_fire) $fatal(1, "completion not beside the read fault");
    tick(4);
    if (kills.size() != 0 || state[s] != SessRunning) $fatal(1, "read fault of a completed job acted");
    hold_end[s] = 1'b0;
    wait_state(s, SessIdle, 500);
    expect_cpl(s, 4, ErrNone);
    expect_cpl(s, 5, ErrNone);

    // fault held by a command of another session
    hold_end[s] = 1'b1;
    for (int i = 6; i < 8; i++) put_desc(s, i, make_desc(64, 64, 0, 'hA00 + i));
    ring(s, 8);
    wait (head[s] == 16'd8);
    @(negedge clk);
    fault_valid = 1'b1;
    fault       = '{session: SessionW'(s), job_seq: JobSeqW'(6), code: ErrReadError, write: 1'b0,
                    completion: 1'b0};
    cmd_valid   = 1'b1;
    cmd         = '{session: SessionW'(s + 1), cmd: CmdResume};
    @(negedge clk);
    fault_valid = 1'b0;
    if (fault_ready || u_dut.fault_fire) $fatal(1, "fault taken beside a command");
    @(negedge clk);
    cmd_valid = 1'b0;
    if (kills.size() != 0) $fatal(1, "fault acted before the command cycle ended");
    tick(4);
    expect_kill(s, 6, 7, ErrReadError);
    hold_end[s] = 1'b0;
    tick(200);
    expect_cpl(s, 6, ErrReadError);
    expect_cpl(s, 7, ErrFlushed);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);

    // A completion write fault with the fault register empty makes its kill
    // in the next cycle, as the write response that raised it lets the next
    // completion be issued.
    hold_end[s] = 1'b1;
    for (int i = 8; i < 10; i++) put_desc(s, i, make_desc(64, 64, 0, 'hA00 + i));
    ring(s, 10);
    wait (head[s] == 16'd10);
    release_end(s, 8);
    @(negedge clk);
    hold_end[s] = 1'b1;
    tick(2);
    @(negedge clk);
    fault_valid = 1'b1;
    fault       = '{session: SessionW'(s), job_seq: JobSeqW'(8), code: ErrWriteError, write: 1'b1,
                    completion: 1'b1};
    @(negedge clk);
    fault_valid = 1'b0;
    if (!kill_valid) $fatal(1, "completion write fault took more than a cycle");
    tick(2);
    expect_kill(s, 9, 9, ErrFlushed);
    hold_end[s] = 1'b0;
    tick(200);
    expect_cpl(s, 8, ErrNone);
    expect_cpl(s, 9, ErrFlushed);
    if (state[s] != SessHalted || error[s] != ErrWriteError)
      $fatal(1, "state after the completion write fault");
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);
    $display("completion beside a kill: done");
  endtask

  // ==========================================================================
  // ABORT and a fault of the same session
  // ==========================================================================

  // A fault and a command of session s reach the engine with the fault lead
  // cycles ahead (negative: behind). The fault must be taken when given.
  task automatic fault_beside_cmd(int s, sess_cmd_e c, int seq, err_e code, logic write,
                                  logic completion, int lead);
    fault_t f;
    f = '{session: SessionW'(s), job_seq: JobSeqW'(seq), code: code, write: write,
          completion: completion};
    @(negedge clk);
    if (lead >= 0) begin
      if (!fault_ready) $fatal(1, "fault register busy");
      fault_valid = 1'b1;
      fault       = f;
    end
    if (lead <= 0) begin
      cmd_valid = 1'b1;
      cmd       = '{session: SessionW'(s), cmd: c};
    end
    @(negedge clk);
    fault_valid = 1'b0;
    cmd_valid   = 1'b0;
    if (lead != 0) begin
      if (lead > 0) begin
        cmd_valid = 1'b1;
        cmd       = '{session: SessionW'(s), cmd: c};
      end else begin
        if (!fault_ready) $fatal(1, "fault register busy");
        fault_valid = 1'b1;
        fault       = f;
      end
      @(negedge clk);
      fault_valid = 1'b0;
      cmd_valid   = 1'b0;
    end
  endtask

  task automatic expect_halt(int s, int first, int last, err_e code, err_e halt_code,
                             string what);
    tick(10);
    expect_kill(s, first, last, code);
    if (kills.size() != 0) $fatal(1, "%s: second kill", what);
    if (state[s] != SessHalted || error[s] != halt_code)
      $fatal(1, "%s: state %0d ERROR %0d, expected ERROR %0d", what, state[s], error[s], halt_code);
  endtask

  task automatic admit_held(int s, int base, int jobs, int held_from);
    for (int i = 0; i < jobs; i++) put_desc(s, base + i, make_desc(64, 64, 0, 'hD00 + base + i));
    hold_from[s] = held_from;
    ring(s, base + jobs);
    wait (head[s] == RingIdxW'(base + jobs) && exp_job[s] == base + jobs);
    tick(4);
  endtask

  task automatic release_jobs(int s, int jobs);
    hold_from[s] = -1;
    hold_end[s]  = 1'b0;
    wait (cpls[s].size() == jobs);
  endtask

  // Session 15 takes an ABORT and a fault together. On the same job the fault
  // goes first, also from the fault register and when the oldest job's
  // completion is issued in the ABORT's cycle. A fault of a later job goes
  // after the ABORT and changes nothing. A fault of a job whose completion has
  // been issued goes first, also when the oldest job completes in the cycle
  // the ABORT takes effect. A fault one cycle after the ABORT does not meet
  // it, and a RESET still wins over a fault.
  task automatic abort_meets_fault();
    int s;
    s = 15;

    // same job, same cycle, then a RESUME beside a fault of a killed job
    admit_held(s, 0, 2, 0);
    fault_beside_cmd(s, CmdAbort, 0, ErrReadError, 1'b0, 1'b0, 0);
    expect_halt(s, 0, 1, ErrReadError, ErrReadError, "same job, same cycle");
    fault_beside_cmd(s, CmdResume, 1, ErrWindowFault, 1'b0, 1'b0, 0);
    wait_state(s, SessRunning, 10);
    tick(10);
    if (kills.size() != 0 || error[s] != ErrReadError) $fatal(1, "fault of a killed job at RESUME");
    release_jobs(s, 2);
    expect_cpl(s, 0, ErrReadError);
    expect_cpl(s, 1, ErrFlushed);
    wait_state(s, SessIdle, 100);

    // same job, fault in the register
    admit_held(s, 2, 2, 2);
    fault_beside_cmd(s, CmdAbort, 2, ErrWindowFault, 1'b0, 1'b0, 1);
    expect_halt(s, 2, 3, ErrWindowFault, ErrWindowFault, "same job, fault in the register");
    release_jobs(s, 2);
    expect_cpl(s, 2, ErrWindowFault);
    expect_cpl(s, 3, ErrFlushed);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);

    // later job, same cycle and from the register
    for (int lead = 0; lead < 2; lead++) begin
      int base;
      base = 4 + 3 * lead;
      admit_held(s, base, 3, base);
      fault_beside_cmd(s, CmdAbort, base + 1, ErrReadError, 1'b0, 1'b0, lead);
      expect_halt(s, base, base + 2, ErrAborted, ErrAborted, "later job");
      release_jobs(s, 3);
      expect_cpl(s, base, ErrAborted);
      expect_cpl(s, base + 1, ErrFlushed);
      expect_cpl(s, base + 2, ErrFlushed);
      send_cmd(s, CmdResume);
      wait_state(s, SessIdle, 100);
    end

    // completed job: a completion write fault in the same cycle, and a record
    // write fault that reaches the engine after the completion, from the
    // register and in the same cycle
    for (int round = 0; round < 3; round++) begin
      int base;
      base = 10 + 3 * round;
      admit_held(s, base, 3, base + 1);
      wait (cpls[s].size() == 1);
      expect_cpl(s, base, ErrNone);
      fault_beside_cmd(s, CmdAbort, base, ErrWriteError, 1'b1, round == 0, round == 1 ? 1 : 0);
      expect_halt(s, base + 1, base + 2, ErrFlushed, ErrWriteError, "completed job");
      release_jobs(s, 2);
      expect_cpl(s, base + 1, ErrFlushed);
      expect_cpl(s, base + 2, ErrFlushed);
      send_cmd(s, CmdResume);
      wait_state(s, SessIdle, 100);
    end

    // The oldest job completes in the ABORT's cycle, so the ABORT's first job
    // is the faulting one.
    hold_end[s] = 1'b1;
    admit_held(s, 19, 3, 20);
    release_end(s, 19);
    @(negedge clk);
    fault_valid = 1'b1;
    fault       = '{session: SessionW'(s), job_seq: JobSeqW'(20), code: ErrReadError, write: 1'b0,
                    completion: 1'b0};
    cmd_valid   = 1'b1;
    cmd         = '{session: SessionW'(s), cmd: CmdAbort};
    if (!done_valid || int'(done.job_seq) != 19) $fatal(1, "completion not beside the ABORT");
    @(negedge clk);
    fault_valid = 1'b0;
    cmd_valid   = 1'b0;
    expect_halt(s, 20, 21, ErrReadError, ErrReadError, "completion in the ABORT's cycle");
    release_jobs(s, 3);
    expect_cpl(s, 19, ErrNone);
    expect_cpl(s, 20, ErrReadError);
    expect_cpl(s, 21, ErrFlushed);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);

    // The oldest job completes in the cycle after the ABORT's, in which the
    // engine orders the two.
    hold_end[s] = 1'b1;
    admit_held(s, 22, 3, 23);
    release_end(s, 22);
    fault_valid = 1'b1;
    fault       = '{session: SessionW'(s), job_seq: JobSeqW'(23), code: ErrWindowFault, write: 1'b0,
                    completion: 1'b0};
    cmd_valid   = 1'b1;
    cmd         = '{session: SessionW'(s), cmd: CmdAbort};
    @(negedge clk);
    fault_valid = 1'b0;
    cmd_valid   = 1'b0;
    if (!done_valid || int'(done.job_seq) != 22) $fatal(1, "completion not after the ABORT");
    expect_halt(s, 23, 24, ErrWindowFault, ErrWindowFault, "completion after the ABORT's cycle");
    release_jobs(s, 3);
    expect_cpl(s, 22, ErrNone);
    expect_cpl(s, 23, ErrWindowFault);
    expect_cpl(s, 24, ErrFlushed);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);

    // fault one cycle after the ABORT
    admit_held(s, 25, 2, 25);
    fault_beside_cmd(s, CmdAbort, 25, ErrReadError, 1'b0, 1'b0, -1);
    expect_halt(s, 25, 26, ErrAborted, ErrAborted, "fault after the ABORT");
    release_jobs(s, 2);
    expect_cpl(s, 25, ErrAborted);
    expect_cpl(s, 26, ErrFlushed);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);

    // RESET and a fault of the same job
    admit_held(s, 27, 2, 27);
    fault_beside_cmd(s, CmdReset, 27, ErrReadError, 1'b0, 1'b0, 0);
    // TAIL reads 0 after the reset, as the registers clear it
    ring(s, 0);
    tick(10);
    expect_kill(s, 27, 28, ErrSessionReset);
    if (kills.size() != 0) $fatal(1, "fault beside RESET made a kill");
    hold_from[s] = -1;
    wait_state(s, SessIdle, 500);
    if (cpls[s].size() != 0 || error[s] != ErrNone) $fatal(1, "state after RESET beside a fault");
    $display("ABORT and a fault of the same session: done");
  endtask

  // ==========================================================================
  // Fault order
  // ==========================================================================

  // The AXI port holds a fault of session s: fault_pending is raised until the
  // engine takes the fault from the port's output.
  task automatic port_fault(int s, int seq, err_e code, logic write = 1'b0,
                            logic completion = 1'b0);
    @(negedge clk);
    fault_pending[s] = 1'b1;
    fault_valid      = 1'b1;
    fault = '{session: SessionW'(s), job_seq: JobSeqW'(seq), code: code, write: write,
              completion: completion};
    do @(posedge clk); while (!fault_ready);
    @(negedge clk);
    fault_valid      = 1'b0;
    fault_pending[s] = 1'b0;
  endtask

  task automatic expect_waiting(int s, sess_state_e st, string what);
    tick(8);
    if (kills.size() != 0) $fatal(1, "%s: kill while the port holds a fault", what);
    if (state[s] != st) $fatal(1, "%s: state %0d, expected %0d", what, state[s], st);
  endtask

  // Session 16 runs one job at a time. A completion write fault of the last
  // job is still pending at the AXI port when its completion is counted, so
  // the session stays RUNNING until the fault is taken and then halts with
  // WRITE_ERROR. The same holds for one cycle in the fault register, and a
  // pending read fault of the completed job only delays IDLE.
  task automatic late_completion_fault();
    int s;
    s = 16;
    for (int round = 0; round < 3; round++) begin
      put_desc(s, round, make_desc(64, 64, 0, 'hC00 + round));
      hold_end[s] = 1'b1;
      ring(s, round + 1);
      wait (head[s] == RingIdxW'(round + 1));
      release_end(s, round);
      fault_pending[s] = 1'b1;
      @(negedge clk);
      if (!done_valid) $fatal(1, "last completion not issued");
      expect_waiting(s, SessRunning, "last job's completion counted");
      if (cpl_count[s] != head[s]) $fatal(1, "CPL_COUNT short of HEAD");
      expect_cpl(s, round, ErrNone);
      case (round)
        0: port_fault(s, round, ErrWriteError, 1'b1, 1'b1);
        1: begin
          // a command of another session holds the fault in the register
          @(negedge clk);
          cmd_valid = 1'b1;
          cmd       = '{session: SessionW'(s + 1), cmd: CmdResume};
          @(negedge clk);
          cmd_valid   = 1'b0;
          fault_valid = 1'b1;
          fault = '{session: SessionW'(s), job_seq: JobSeqW'(round), code: ErrWindowFault,
                    write: 1'b1, completion: 1'b1};
          @(negedge clk);
          fault_valid      = 1'b0;
          fault_pending[s] = 1'b0;
          if (!u_dut.fault_valid_q || state[s] != SessRunning)
            $fatal(1, "fault not held in the register beside RUNNING");
        end
        default: port_fault(s, round, ErrReadError);
      endcase
      tick(4);
      if (kills.size() != 0) $fatal(1, "kill without a job to flush");
      if (round < 2) begin
        if (state[s] != SessHalted || error[s] != (round == 0 ? ErrWriteError : ErrWindowFault))
          $fatal(1, "late completion fault: state %0d ERROR %0d", state[s], error[s]);
        send_cmd(s, CmdResume);
      end
      wait_state(s, SessIdle, 100);
    end
    $display("late completion fault of the last job: done");
  endtask

  // Session 17 takes faults of two jobs out of job order. The older job's
  // fault re-codes the later job to FLUSHED, in its slot on the flush path
  // and in its job-end in flight, after a record write fault, after a
  // completion write fault and after an invalid descriptor. ERROR keeps the
  // first code.
  task automatic faults_out_of_order();
    int s;
    s = 17;

    // in the slots, with no SB issued, so two jobs are admitted
    sched_mask[s] = 1'b1;
    for (int i = 0; i < 3; i++) put_desc(s, i, make_desc(64, 64, 0, 'hC10 + i));
    ring(s, 2);
    wait (head[s] == 16'd2);
    tick(10);
    send_fault(s, 1, ErrWriteError, 1'b1);
    expect_halt(s, 1, 1, ErrWriteError, ErrWriteError, "later job first");
    if (u_dut.sess_q[s].kill_code[1] != ErrWriteError) $fatal(1, "slot code of the later job");
    send_fault(s, 0, ErrReadError);
    expect_halt(s, 0, 1, ErrReadError, ErrWriteError, "older job second");
    wait (cpls[s].size() == 2);
    expect_cpl(s, 0, ErrReadError);
    expect_cpl(s, 1, ErrFlushed);
    sched_mask[s] = 1'b0;
    ring(s, 3);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 1000);
    expect_cpl(s, 2, ErrNone);

    // job-ends in flight, completion write fault of the older job
    for (int i = 3; i < 6; i++) put_desc(s, i, make_desc(64, 64, 0, 'hC10 + i));
    hold_from[s] = 4;
    ring(s, 6);
    wait (exp_job[s] == 6 && cpls[s].size() == 1);
    expect_cpl(s, 3, ErrNone);
    send_fault(s, 4, ErrWriteError, 1'b1);
    expect_halt(s, 4, 5, ErrWriteError, ErrWriteError, "record write fault first");
    send_fault(s, 3, ErrWriteError, 1'b1, 1'b1);
    expect_halt(s, 4, 5, ErrFlushed, ErrWriteError, "completion write fault second");
    hold_from[s] = -1;
    wait (cpls[s].size() == 2);
    expect_cpl(s, 4, ErrFlushed);
    expect_cpl(s, 5, ErrFlushed);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);

    // invalid descriptor halts first, then a read fault of the job before it
    begin
      desc_words_t w;
      w = make_desc(64, 64, 0, 'hC17);
      w[0][31:24] = 8'h4C;
      put_desc(s, 6, make_desc(64, 64, 0, 'hC16));
      put_desc(s, 7, w);
    end
    hold_from[s] = 6;
    ring(s, 8);
    wait (exp_job[s] == 8);
    wait_state(s, SessHalted, 100);
    if (error[s] != ErrBadDescriptor) $fatal(1, "invalid descriptor did not halt");
    send_fault(s, 6, ErrReadError);
    expect_halt(s, 6, 7, ErrReadError, ErrBadDescriptor, "fault after an invalid descriptor");
    hold_from[s] = -1;
    wait (cpls[s].size() == 2);
    expect_cpl(s, 6, ErrReadError);
    expect_cpl(s, 7, ErrFlushed);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);
    $display("faults of two jobs out of job order: done");
  endtask

  // Session 18 takes an ABORT while the AXI port still holds a fault of the
  // session. The ABORT waits, and each fault taken meanwhile is ordered
  // against it by rule R8: an older fault halts the session with its own
  // code, a fault of a later job is dropped, and the ABORT takes effect with
  // the last fault. A RESUME of the same session given while the ABORT waits
  // joins it, and a RESET ends the wait.
  task automatic abort_waits_for_port();
    int s;
    s = 18;

    // same job at the port, later job in the register
    admit_held(s, 0, 3, 0);
    @(negedge clk);
    fault_pending[s] = 1'b1;
    fault_beside_cmd(s, CmdAbort, 1, ErrReadError, 1'b0, 1'b0, 1);
    expect_waiting(s, SessRunning, "oldest job's fault at the port");
    port_fault(s, 0, ErrWindowFault);
    expect_halt(s, 0, 2, ErrWindowFault, ErrWindowFault, "oldest job's fault at the port");
    release_jobs(s, 3);
    expect_cpl(s, 0, ErrWindowFault);
    expect_cpl(s, 1, ErrFlushed);
    expect_cpl(s, 2, ErrFlushed);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);

    // completion write fault at the port, later job in the register
    admit_held(s, 3, 3, 4);
    wait (cpls[s].size() == 1);
    expect_cpl(s, 3, ErrNone);
    @(negedge clk);
    fault_pending[s] = 1'b1;
    fault_beside_cmd(s, CmdAbort, 5, ErrReadError, 1'b0, 1'b0, 1);
    expect_waiting(s, SessRunning, "completion fault at the port");
    port_fault(s, 3, ErrWriteError, 1'b1, 1'b1);
    expect_halt(s, 4, 5, ErrFlushed, ErrWriteError, "completion fault at the port");
    release_jobs(s, 2);
    expect_cpl(s, 4, ErrFlushed);
    expect_cpl(s, 5, ErrFlushed);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);

    // later job at the port
    admit_held(s, 6, 3, 6);
    @(negedge clk);
    fault_pending[s] = 1'b1;
    send_cmd(s, CmdAbort);
    expect_waiting(s, SessRunning, "later job's fault at the port");
    port_fault(s, 7, ErrReadError);
    tick(3);
    if (kills.size() != 1) $fatal(1, "ABORT not taken with the last fault of its session");
    expect_halt(s, 6, 8, ErrAborted, ErrAborted, "later job's fault at the port");
    release_jobs(s, 3);
    expect_cpl(s, 6, ErrAborted);
    expect_cpl(s, 7, ErrFlushed);
    expect_cpl(s, 8, ErrFlushed);
    send_cmd(s, CmdResume);
    wait_state(s, SessIdle, 100);

    // RESUME behind a waiting ABORT: the oldest job's fault goes first, the
    // ABORT then finds the session HALTED, and the RESUME takes effect
    admit_held(s, 9, 2, 9);
    @(negedge clk);
    fault_pending[s] = 1'b1;
    send_cmd(s, CmdAbort);
    tick(3);
    send_cmd(s, CmdResume);
    expect_waiting(s, SessRunning, "RESUME behind a waiting ABORT");
    port_fault(s, 9, ErrReadError);
    tick(10);
    expect_kill(s, 9, 10, ErrReadError);
    if (kills.size() != 0 || state[s] != SessRunning || error[s] != ErrReadError)
      $fatal(1, "RESUME behind a waiting ABORT: state %0d ERROR %0d", state[s], error[s]);
    release_jobs(s, 2);
    expect_cpl(s, 9, ErrReadError);
    expect_cpl(s, 10, ErrFlushed);
    wait_state(s, SessIdle, 100);

    // RESET ends the wait
    admit_held(s, 11, 2, 11);
    @(negedge clk);
    fault_pending[s] = 1'b1;
    send_cmd(s, CmdAbort);
    tick(3);
    send_cmd(s, CmdReset);
    tick(8);
    expect_kill(s, 11, 12, ErrSessionReset);
    if (kills.size() != 0) $fatal(1, "waiting ABORT acted after RESET");
    ring(s, 0);
    hold_from[s]     = -1;
    fault_pending[s] = 1'b0;
    wait_state(s, SessIdle, 500);
    if (cpls[s].size() != 0 || error[s] != ErrNone) $fatal(1, "state after RESET beside an ABORT");
    $display("ABORT waiting for the port's faults: done");
  endtask

  // Session 19 is halted by a fault of job base + 1 while job base, admitted
  // before it, is still running. No SB is issued, so two jobs are admitted.
  // A fault of job base before the RESUME, in its cycle, from the register
  // or held at the AXI port goes first: job base takes its code, the halting
  // job is flushed, and STATE and ERROR stay. A fault after the RESUME halts
  // the session again with its own code. An ABORT written behind a waiting
  // RESUME takes effect after it, and an ABORT of the HALTED session neither
  // waits nor drops the fault.
  task automatic resume_beside_fault();
    int s;
    s = 19;
    sched_mask[s] = 1'b1;
    for (int when = 0; when < 7; when++) begin
      int base;
      base = 2 * when;
      for (int i = 0; i < 2; i++) put_desc(s, base + i, make_desc(64, 64, 0, 'hC30 + base + i));
      ring(s, base + 2);
      wait (head[s] == RingIdxW'(base + 2));
      tick(10);
      send_fault(s, base + 1, ErrReadError);
      expect_halt(s, base + 1, base + 1, ErrReadError, ErrReadError, "halting fault");
      case (when)
        0: begin
          send_fault(s, base, ErrWriteError, 1'b1);
          tick(2);
          send_cmd(s, CmdResume);
        end
        1: fault_beside_cmd(s, CmdResume, base, ErrWriteError, 1'b1, 1'b0, 0);
        2: fault_beside_cmd(s, CmdResume, base, ErrWriteError, 1'b1, 1'b0, 1);
        3: fault_beside_cmd(s, CmdResume, base, ErrWriteError, 1'b1, 1'b0, -1);
        4: begin
          @(negedge clk);
          fault_pending[s] = 1'b1;
          send_cmd(s, CmdResume);
          expect_waiting(s, SessHalted, "RESUME beside a fault at the port");
          port_fault(s, base, ErrWriteError, 1'b1);
        end
        5: begin
          @(negedge clk);
          fault_pending[s] = 1'b1;
          send_cmd(s, CmdResume);
          tick(3);
          send_cmd(s, CmdAbort);
          expect_waiting(s, SessHalted, "ABORT behind a waiting RESUME");
          port_fault(s, base, ErrWriteError, 1'b1);
        end
        default: begin
          @(negedge clk);
          fault_pending[s] = 1'b1;
          send_cmd(s, CmdAbort);
          tick(4);
          port_fault(s, base, ErrWriteError, 1'b1);
        end
      endcase
      tick(10);
      expect_kill(s, base, base + 1, ErrWriteError);
      // the ABORT behind the RESUME kills no job that is not already killed
      if (when == 5 && kills.size() != 0) begin
        kill_t k;
        k = kills.pop_front();
        if (k.code != ErrAborted) $fatal(1, "second kill code %0d", k.code);
      end
      if (kills.size() != 0) $fatal(1, "fault %0d beside RESUME: extra kill", when);
      case (when)
        3: if (state[s] != SessHalted || error[s] != ErrWriteError)
          $fatal(1, "fault after RESUME: state %0d ERROR %0d", state[s], error[s]);
        5: if (state[s] != SessHalted || error[s] != ErrAborted)
          $fatal(1, "ABORT behind RESUME: state %0d ERROR %0d", state[s], error[s]);
        6: if (state[s] != SessHalted || error[s] != ErrReadError)
          $fatal(1, "ABORT in HALTED: state %0d ERROR %0d", state[s], error[s]);
        default: if (state[s] != SessRunning || error[s] != ErrReadError)
          $fatal(1, "fault %0d beside RESUME: state %0d ERROR %0d", when, state[s], error[s]);
      endcase
      wait (cpls[s].size() == 2);
      expect_cpl(s, base, ErrWriteError);
      expect_cpl(s, base + 1, ErrFlushed);
      if (when == 3 || when >= 5) send_cmd(s, CmdResume);
      wait_state(s, SessIdle, 100);
    end
    sched_mask[s] = 1'b0;
    $display("RESUME beside a fault of a running job: done");
  endtask

  // ==========================================================================
  // Descriptor fetch at a halt
  // ==========================================================================

  // Cycles of the watched session, each numbered as the cycle that the clock
  // edge ends: the last descriptor beat taken, the first admission, the first
  // halt and the first cycle of a command in the engine's command register.
  int race_session;
  int race_last;
  int race_admit;
  int race_halt;
  int race_cmd;

  initial race_session = -1;

  always @(posedge clk) begin
    if (race_session >= 0) begin
      if (rd_rsp_valid && rd_rsp.last && u_dut.fetch_busy &&
          int'(u_dut.fetch_session) == race_session)
        race_last = cycle;
      if (race_admit < 0 && u_dut.sess_d[race_session].head != u_dut.sess_q[race_session].head)
        race_admit = cycle;
      if (race_halt < 0 && u_dut.sess_q[race_session].state == SessRunning &&
          u_dut.sess_d[race_session].state == SessHalted)
        race_halt = cycle;
      if (race_cmd < 0 && u_dut.cmd_valid_q && int'(u_dut.cmd_q.session) == race_session)
        race_cmd = cycle;
    end
  end

  // HEAD advances only while the session is RUNNING and never in the cycle
  // in which it halts, so it stands still from the halt to RESUME.
  for (genvar s = 0; s < NumSessions; s++) begin : g_head_running
    a_head_running :
    assert property (@(posedge clk) disable iff (!rst_n)
                     head[s] != $past(head[s]) && $past(state[s]) != SessResetting
                     |-> $past(state[s]) == SessRunning && state[s] == SessRunning);
  end

  // no fetch past an admitted invalid descriptor before RESUME or RESET
  a_no_fetch_past_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_req_valid |-> !u_dut.sess_q[rd_req.session].bad);

  localparam int RaceLead = 8;

  typedef enum int {
    RaceReadFault,
    RaceCompletionFault,
    RaceWaitingAbort
  } race_kind_e;

  // Job base of session s is admitted, and the fetch of base + 1 has its
  // first beat in and its last beat held. The last beat is then released
  // offset cycles after the halt cycle (negative: before it), in which the
  // engine takes a read fault of job base from its fault register or a
  // completion write fault of job base straight from the port. For a waiting
  // ABORT the offset counts from the ABORT's cycle in the command register,
  // and a read fault of job base at the port halts the session later. With
  // late_resume the last beat comes only after RESUME. The fetch must either
  // have been admitted before the halt, with its job flushed, or be
  // discarded with HEAD not counting it and fetched again after RESUME.
  task automatic fetch_race(int s, race_kind_e kind, int base, int offset, logic invalid,
                            logic late_resume, output logic admitted_o);
    desc_words_t w;
    job_slots_t  slots_before;
    int          fetched;
    int          release_at;
    int          reference;
    logic        admitted;
    logic        slot;
    string       what;

    what = $sformatf("session %0d race %0d offset %0d", s, kind, offset);
    if (invalid) what = {what, ", invalid"};
    if (late_resume) what = {what, ", late RESUME"};
    w = make_desc(64, 64, 0, 'hE00 + base + 1);
    if (invalid) w[0][31:24] = 8'h4C;
    put_desc(s, base, make_desc(64, 64, 0, 'hE00 + base));
    put_desc(s, base + 1, w);

    // job base admitted, and held before its SBs or at its completion
    if (kind == RaceCompletionFault) hold_end[s] = 1'b1;
    else sched_mask[s] = 1'b1;
    ring(s, base + 1);
    wait (head[s] == RingIdxW'(base + 1) &&
          (kind != RaceCompletionFault || exp_job[s] == base + 1));
    tick(4);

    // fetch of base + 1 with its last beat held
    fetched      = fetches[s];
    rd_hold_last = 1'b1;
    ring(s, base + 2);
    wait (fetches[s] == fetched + 1 && rd_beat == 1);
    if (kind == RaceCompletionFault) begin
      release_end(s, base);
      @(negedge clk);
      if (!done_valid) $fatal(1, "%s: completion of job %0d not issued", what, base);
    end
    if (kind == RaceWaitingAbort) begin
      @(negedge clk);
      fault_pending[s] = 1'b1;
    end
    tick(3);
    slots_before = killed_slots[s];

    // the race
    race_admit   = -1;
    race_halt    = -1;
    race_cmd     = -1;
    race_last    = -1;
    race_session = s;
    release_at   = RaceLead + offset - (kind == RaceCompletionFault ? 1 : 0);
    fork
      if (!late_resume) begin
        repeat (release_at) @(negedge clk);
        rd_hold_last = 1'b0;
        rd_push      = 1'b1;
        @(negedge clk);
        rd_push = 1'b0;
      end
      begin
        repeat (RaceLead) @(negedge clk);
        if (kind == RaceWaitingAbort) begin
          cmd_valid = 1'b1;
          cmd       = '{session: SessionW'(s), cmd: CmdAbort};
        end else begin
          if (!fault_ready) $fatal(1, "%s: fault register busy", what);
          fault_pending[s] = 1'b1;
          fault_valid      = 1'b1;
          fault = '{session: SessionW'(s), job_seq: JobSeqW'(base),
                    code: kind == RaceReadFault ? ErrReadError : ErrWriteError,
                    write: kind == RaceCompletionFault, completion: kind == RaceCompletionFault};
        end
        @(negedge clk);
        cmd_valid   = 1'b0;
        fault_valid = 1'b0;
        if (kind != RaceWaitingAbort) fault_pending[s] = 1'b0;
      end
    join
    if (kind == RaceWaitingAbort) begin
      expect_waiting(s, SessRunning, what);
      port_fault(s, base, ErrReadError);
    end
    wait_state(s, SessHalted, 20);
    tick(10);

    // admitted exactly when the admission cycle, two after the last beat,
    // comes before the halt or the ABORT's cycle
    reference = kind == RaceWaitingAbort ? race_cmd : race_halt;
    admitted  = race_admit >= 0;
    if (!late_resume) begin
      if (race_last - reference != offset)
        $fatal(1, "%s: last beat %0d cycles from the halt", what, race_last - reference);
      if (admitted != (race_last + 2 < reference))
        $fatal(1, "%s: admitted %0d with the last beat %0d cycles from the halt", what, admitted,
               offset);
      if (admitted && race_admit != race_last + 2)
        $fatal(1, "%s: admitted %0d cycles after the last beat", what, race_admit - race_last);
    end else if (admitted || race_last >= 0) begin
      $fatal(1, "%s: held fetch admitted or answered", what);
    end

    // HEAD, ERROR, kills and the job slot of base + 1
    slot = killed_slots[s][(base + 1) % JobWindow];
    if (head[s] != RingIdxW'(admitted ? base + 2 : base + 1))
      $fatal(1, "%s: HEAD %0d", what, head[s]);
    if (error[s] != (kind == RaceCompletionFault ? ErrWriteError : ErrReadError))
      $fatal(1, "%s: ERROR %0d", what, error[s]);
    if (fetches[s] != fetched + 1) $fatal(1, "%s: fetched again before RESUME", what);
    if (kind == RaceCompletionFault) begin
      if (admitted) expect_kill(s, base + 1, base + 1, ErrFlushed);
    end else begin
      expect_kill(s, base, admitted ? base + 1 : base, ErrReadError);
    end
    if (kills.size() != 0) $fatal(1, "%s: extra kill", what);
    if (admitted ? !slot : slot != slots_before[(base + 1) % JobWindow])
      $fatal(1, "%s: killed bit of the slot of job %0d is %0d", what, base + 1, slot);

    // completions of the admitted jobs
    sched_mask[s] = 1'b0;
    hold_end[s]   = 1'b0;
    wait (cpls[s].size() == (admitted ? 2 : 1));
    tick(4);
    expect_cpl(s, base, kind == RaceCompletionFault ? ErrNone : ErrReadError);
    if (admitted) expect_cpl(s, base + 1, ErrFlushed);
    if (cpl_count[s] != head[s]) $fatal(1, "%s: CPL_COUNT %0d", what, cpl_count[s]);

    // RESUME fetches base + 1 again unless it was admitted
    send_cmd(s, CmdResume);
    if (late_resume) begin
      tick(10);
      if (head[s] != RingIdxW'(base + 1) || fetches[s] != fetched + 1)
        $fatal(1, "%s: fetch before the discarded data came", what);
      @(negedge clk);
      rd_hold_last = 1'b0;
      rd_push      = 1'b1;
      @(negedge clk);
      rd_push = 1'b0;
    end
    rd_hold_last = 1'b0;
    race_session = -1;
    if (!admitted && invalid) begin
      wait (cpls[s].size() == 1);
      wait_state(s, SessHalted, 20);
      expect_cpl(s, base + 1, ErrBadDescriptor);
      if (error[s] != ErrBadDescriptor) $fatal(1, "%s: ERROR %0d after RESUME", what, error[s]);
      send_cmd(s, CmdResume);
    end
    wait_state(s, SessIdle, 2000);
    if (!admitted && !invalid) expect_cpl(s, base + 1, ErrNone);
    if (fetches[s] != fetched + (admitted ? 1 : 2))
      $fatal(1, "%s: %0d fetches", what, fetches[s] - fetched);
    if (head[s] != RingIdxW'(base + 2) || cpl_count[s] != head[s])
      $fatal(1, "%s: HEAD %0d CPL_COUNT %0d at the end", what, head[s], cpl_count[s]);
    admitted_o = admitted;
  endtask

  // Sessions 20 to 22 race the fetch of the next descriptor against a read
  // fault, a completion write fault and a waiting ABORT, with the last beat
  // from five cycles before the halt to three after it.
  task automatic fetch_at_halt();
    int   base[3];
    int   outcomes[2];
    logic admitted;
    base     = '{0, 0, 0};
    outcomes = '{0, 0};
    for (int offset = -5; offset <= 3; offset++) begin
      for (int invalid = 0; invalid < 2; invalid++) begin
        fetch_race(20, RaceReadFault, base[0], offset, 1'(invalid), 1'b0, admitted);
        outcomes[admitted]++;
        base[0] += 2;
      end
      fetch_race(21, RaceCompletionFault, base[1], offset, 1'b0, 1'b0, admitted);
      outcomes[admitted]++;
      base[1] += 2;
      fetch_race(22, RaceWaitingAbort, base[2], offset, 1'b0, 1'b0, admitted);
      outcomes[admitted]++;
      base[2] += 2;
    end
    fetch_race(20, RaceReadFault, base[0], 0, 1'b0, 1'b1, admitted);
    if (outcomes[0] == 0 || outcomes[1] == 0)
      $fatal(1, "fetch races: %0d discarded, %0d admitted", outcomes[0], outcomes[1]);
    $display("descriptor fetch at a halt: %0d discarded, %0d admitted: done", outcomes[0],
             outcomes[1]);
  endtask

  // Session 23 admits a valid job and an invalid descriptor with a third
  // descriptor rung behind them. The invalid job's job-end, which halts the
  // session, is held at the engine's output for up to 40 cycles. No fetch
  // may start from its admission to RESUME, so none is in flight at the
  // halt, and RESUME fetches the third descriptor from HEAD.
  task automatic fetch_after_invalid();
    int s;
    int base;
    int fetched;
    int holds[6] = '{0, 1, 2, 3, 5, 40};
    s    = 23;
    base = 0;
    foreach (holds[h]) begin
      desc_words_t w;
      w = make_desc(64, 64, 0, 'hF00 + base + 1);
      w[0][31:24] = 8'h4C;
      put_desc(s, base, make_desc(64, 64, 0, 'hF00 + base));
      put_desc(s, base + 1, w);
      put_desc(s, base + 2, make_desc(64, 64, 0, 'hF00 + base + 2));
      sched_mask[s] = 1'b1;
      ring(s, base + 3);
      wait (head[s] == RingIdxW'(base + 2));
      fetched = fetches[s];
      tick(5);
      sched_mask[s] = 1'b0;
      if (holds[h] != 0) begin
        do @(negedge clk);
        while (!(tok_valid && tok_ready && tok.kind == TokJobEnd && int'(tok.job.session) == s));
        tok_stop = 1'b1;
        repeat (holds[h]) @(negedge clk);
        if (state[s] != SessRunning || fetches[s] != fetched)
          $fatal(1, "invalid descriptor held %0d: state %0d, %0d fetches", holds[h], state[s],
                 fetches[s] - fetched);
        tok_stop = 1'b0;
      end
      wait_state(s, SessHalted, 200);
      wait (cpls[s].size() == 2);
      tick(10);
      if (error[s] != ErrBadDescriptor || head[s] != RingIdxW'(base + 2) || fetches[s] != fetched)
        $fatal(1, "invalid descriptor held %0d: ERROR %0d HEAD %0d, %0d fetches", holds[h],
               error[s], head[s], fetches[s] - fetched);
      expect_cpl(s, base, ErrNone);
      expect_cpl(s, base + 1, ErrBadDescriptor);
      send_cmd(s, CmdResume);
      wait_state(s, SessIdle, 2000);
      expect_cpl(s, base + 2, ErrNone);
      if (fetches[s] != fetched + 1) $fatal(1, "invalid descriptor held %0d: no fetch", holds[h]);
      base += 3;
    end
    $display("no fetch past an invalid descriptor: done");
  endtask

  // ==========================================================================
  // Jobs admitted before a descriptor fetch fault
  // ==========================================================================

  typedef enum int {
    OlderAlone,
    OlderResume,
    OlderAbort,
    OlderFault,
    OlderReset
  } older_end_e;

  task automatic wait_cpls(int s, int count, int limit, string what);
    int n;
    n = 0;
    while (cpls[s].size() < count) begin
      @(posedge clk);
      n++;
      if (n > limit) $fatal(1, "%s: %0d of %0d completions after %0d cycles", what,
                            cpls[s].size(), count, limit);
    end
  endtask

  // Job base of session s, ten SBs in one row, is admitted, and the fetch of
  // base + 1 takes SLVERR while job base still has every SB or, with
  // in_quantum, while its first SB of a granted quantum waits at the output.
  // The session halts with READ_ERROR and HEAD at base + 1. Job base keeps
  // being granted while the session is HALTED, the quantum open at the halt
  // issues every SB it was granted, and nothing is fetched before RESUME.
  // The round then ends with nothing given, a RESUME, an ABORT (ignored in
  // HALTED), a window fault of job base or a RESET. seq is job base's
  // sequence number and counts the jobs the round admits.
  task automatic older_round(int s, int base, logic in_quantum, older_end_e ending,
                             inout int seq);
    logic [AxiAddrW-6:0] line;
    int                  fetched;
    int                  granted;
    string               what;

    what = $sformatf("session %0d job %0d ending %0d, in quantum %0d", s, base, ending, in_quantum);
    put_desc(s, base, make_desc(640, 64, 0, 'hB00 + base));
    put_desc(s, base + 1, make_desc(64, 64, 0, 'hB00 + base + 1));
    line = (ring_base(s) + AxiAddrW'(64 * ((base + 1) % RingSize))) >> 5;
    mem_err[line] = ErrReadError;

    // job base admitted and held, or granted with its first SB waiting
    sched_mask[s] = 1'b1;
    ring(s, base + 1);
    wait (head[s] == RingIdxW'(base + 1));
    granted = 0;
    if (in_quantum) begin
      tok_stop      = 1'b1;
      sched_mask[s] = 1'b0;
      wait (tok_valid && int'(tok.job.session) == s);
      granted = quantum_count;
    end

    // the fetch of base + 1 fails
    fetched = fetches[s];
    ring(s, base + 2);
    wait_state(s, SessHalted, 500);
    mem_err.delete(line);
    if (error[s] != ErrReadError || head[s] != RingIdxW'(base + 1) || exp_sb[s] != 0)
      $fatal(1, "%s: ERROR %0d HEAD %0d, %0d SBs at the halt", what, error[s], head[s], exp_sb[s]);
    if (in_quantum) begin
      tok_stop = 1'b0;
      wait (!quantum_open);
      if (quantum_seen != granted)
        $fatal(1, "%s: quantum open at the halt ended after %0d of %0d SBs", what, quantum_seen,
               granted);
    end
    sched_mask[s] = 1'b0;

    unique case (ending)
      OlderAlone, OlderAbort: begin
        if (ending == OlderAbort) begin
          send_cmd(s, CmdAbort);
          tick(4);
          if (kills.size() != 0 || error[s] != ErrReadError)
            $fatal(1, "%s: ABORT in HALTED acted", what);
        end
        wait_cpls(s, 1, 2000, what);
        expect_cpl(s, base, ErrNone);
        tick(20);
        if (state[s] != SessHalted || head[s] != RingIdxW'(base + 1) || cpl_count[s] != head[s] ||
            fetches[s] != fetched + 1)
          $fatal(1, "%s: STATE %0d HEAD %0d CPL_COUNT %0d, %0d fetches before RESUME", what,
                 state[s], head[s], cpl_count[s], fetches[s] - fetched);
        send_cmd(s, CmdResume);
        wait_state(s, SessIdle, 2000);
        expect_cpl(s, base + 1, ErrNone);
        seq += 2;
      end
      OlderResume: begin
        send_cmd(s, CmdResume);
        wait_state(s, SessIdle, 2000);
        expect_cpl(s, base, ErrNone);
        expect_cpl(s, base + 1, ErrNone);
        seq += 2;
      end
      OlderFault: begin
        send_fault(s, seq, ErrWindowFault);
        tick(4);
        expect_kill(s, seq, seq, ErrWindowFault);
        wait_cpls(s, 1, 2000, what);
        expect_cpl(s, base, ErrWindowFault);
        if (state[s] != SessHalted || error[s] != ErrReadError || cpl_count[s] != head[s])
          $fatal(1, "%s: STATE %0d ERROR %0d after the job's fault", what, state[s], error[s]);
        send_cmd(s, CmdResume);
        wait_state(s, SessIdle, 2000);
        expect_cpl(s, base + 1, ErrNone);
        seq += 2;
      end
      default: begin
        busy[s] = 1'b1;
        send_cmd(s, CmdReset);
        tick(4);
        expect_kill(s, seq, seq, ErrSessionReset);
        ring(s, 0);
        tick(100);
        busy[s] = 1'b0;
        wait_state(s, SessIdle, 100);
        if (cpls[s].size() != 0 || head[s] != 0) $fatal(1, "%s: state after RESET", what);
        exp_job[s] = 0;
        exp_sb[s]  = 0;
        seq += 1;
      end
    endcase
    if (fetches[s] != fetched + (ending == OlderReset ? 1 : 2))
      $fatal(1, "%s: %0d fetches", what, fetches[s] - fetched);
  endtask

  // Session 24 runs the rounds, each ending in IDLE, the RESET round last.
  task automatic jobs_before_fetch_fault();
    int s;
    int seq;
    s   = 24;
    seq = 0;
    older_round(s, 0, 1'b0, OlderAlone, seq);
    older_round(s, 2, 1'b1, OlderAlone, seq);
    older_round(s, 4, 1'b1, OlderResume, seq);
    older_round(s, 6, 1'b0, OlderAbort, seq);
    older_round(s, 8, 1'b1, OlderFault, seq);
    older_round(s, 10, 1'b1, OlderReset, seq);
    $display("jobs admitted before a descriptor fetch fault: done");
  endtask

  // ==========================================================================
  // End of a session reset
  // ==========================================================================

  // STATE leaves RESETTING at the edge that ends the reset-done pulse, the
  // edge at which the registers clear TAIL and CPL_COUNT, and HEAD is 0 from
  // then on.
  for (genvar s = 0; s < NumSessions; s++) begin : g_reset_end
    a_reset_end_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) reset_done[s] |-> state[s] == SessResetting);
    a_reset_end_state :
    assert property (@(posedge clk) disable iff (!rst_n)
                     reset_done[s] |=> state[s] == SessIdle && head[s] == '0);
  end

  // Session 26 is reset with a job's reads outstanding, and DOORBELL = 1 is
  // written in every cycle from the end of the reads, under the registers'
  // rules: the ring check reads STATE, HEAD and CPL_COUNT of its cycle, the
  // write lands at the end of that cycle, and the reset's clear wins over
  // it. The first write accepted must land, with HEAD and CPL_COUNT at 0, and
  // the job in slot 0 must then run.
  task automatic doorbell_at_reset_end();
    int   s;
    int   refused;
    logic landed;
    s = 26;
    put_desc(s, 0, make_desc(64, 64, 0, 'hC00));
    busy[s] = 1'b1;
    ring(s, 1);
    wait (head[s] == 16'd1);
    send_cmd(s, CmdReset);
    wait_state(s, SessResetting, 10);
    tick(4);
    expect_kill(s, 0, 0, ErrSessionReset);
    tick(50);
    put_desc(s, 0, make_desc(64, 64, 0, 'hC01));
    exp_job[s] = 0;
    exp_sb[s]  = 0;
    @(negedge clk);
    busy[s] = 1'b0;
    refused = 0;
    landed  = 1'b0;
    while (!landed) begin
      logic accepted;
      logic cleared;
      accepted = state[s] != SessResetting &&
                 RingIdxW'(head[s] - cpl_count[s]) <= RingIdxW'(16'd1 - cpl_count[s]) &&
                 RingIdxW'(16'd1 - cpl_count[s]) <= RingIdxW'(RingSize);
      cleared  = reset_done[s];
      if (accepted && cleared) $fatal(1, "DOORBELL accepted in the cycle of the reset's clear");
      if (accepted && (head[s] != 0 || cpl_count[s] != 0))
        $fatal(1, "DOORBELL accepted with HEAD %0d CPL_COUNT %0d", head[s], cpl_count[s]);
      @(negedge clk);
      if (cleared) tail[s] = '0;
      if (accepted) begin
        tail[s] = 16'd1;
        landed  = 1'b1;
      end else begin
        refused++;
      end
      if (refused > 400) $fatal(1, "DOORBELL refused after the reset");
    end
    wait_state(s, SessRunning, 10);
    wait_state(s, SessIdle, 2000);
    expect_cpl(s, 0, ErrNone);
    if (head[s] != 16'd1 || last_fetch_addr[s] != ring_base(s) || resets_done[s] != 1)
      $fatal(1, "after the reset: HEAD %0d, fetch at %h, %0d reset pulses", head[s],
             last_fetch_addr[s], resets_done[s]);
    $display("DOORBELL at the end of a reset: done after %0d refused writes", refused);
  endtask

  // ==========================================================================
  // TAIL moved back during a fetch
  // ==========================================================================

  // The fetch of job base of session s has its first beat in and its last
  // held. A DOORBELL of value base, which equals HEAD, has its ApbSelect and
  // ApbEval cycles announced on the registers' outputs, and lands at the end
  // of ApbEval unless the ring check refuses it. ApbEval comes offset cycles
  // after the admission cycle, two after the last beat. The fetch must be
  // discarded, HEAD not counting it, exactly when ApbEval is no later than
  // the admission cycle. A later write fails the ring check against the
  // advanced HEAD, and the fetch is admitted. A discarded fetch is rung
  // again and then fetched and admitted once. With read_error the held read
  // fails too, and the discard must take no fault.
  localparam int BellLead = 4;

  task automatic tail_back_round(int s, int base, int offset, logic read_error);
    logic [AxiAddrW-6:0] line;
    int                  fetched;
    int                  bell_eval;
    logic                discarded;
    string               what;

    what = $sformatf("session %0d job %0d TAIL back at offset %0d", s, base, offset);
    put_desc(s, base, make_desc(64, 64, 0, 'hD00 + base));
    line = (ring_base(s) + AxiAddrW'(64 * (base % RingSize))) >> 5;
    if (read_error) mem_err[line] = ErrReadError;
    fetched      = fetches[s];
    rd_hold_last = 1'b1;
    ring(s, base + 1);
    wait (fetches[s] == fetched + 1 && rd_beat == 1);
    tick(3);

    race_admit   = -1;
    race_halt    = -1;
    race_cmd     = -1;
    race_last    = -1;
    race_session = s;
    fork
      begin
        repeat (BellLead) @(negedge clk);
        rd_hold_last = 1'b0;
        rd_push      = 1'b1;
        @(negedge clk);
        rd_push = 1'b0;
      end
      begin
        repeat (BellLead + 2 + offset) @(negedge clk);
        doorbell_valid   = 1'b1;
        doorbell_session = SessionW'(s);
        doorbell_tail    = RingIdxW'(base);
        @(negedge clk);
        bell_eval = cycle;
        @(negedge clk);
        doorbell_valid = 1'b0;
        if (offset <= 0) tail[s] = RingIdxW'(base);
      end
    join
    tick(10);
    race_session = -1;
    mem_err.delete(line);

    discarded = race_admit < 0;
    if (race_last < 0 || bell_eval - (race_last + 2) != offset)
      $fatal(1, "%s: ApbEval %0d cycles from the admission cycle", what, bell_eval - race_last - 2);
    if (discarded != (offset <= 0)) $fatal(1, "%s: discarded %0d", what, discarded);
    if (race_halt >= 0 || kills.size() != 0 || error[s] != ErrNone)
      $fatal(1, "%s: the fetch made a fault", what);
    if (head[s] != RingIdxW'(discarded ? base : base + 1)) $fatal(1, "%s: HEAD %0d", what, head[s]);

    // a discarded descriptor is fetched again when it is rung again
    if (discarded) begin
      wait_state(s, SessIdle, 200);
      if (cpls[s].size() != 0 || fetches[s] != fetched + 1)
        $fatal(1, "%s: %0d fetches and %0d completions before it is rung again", what,
               fetches[s] - fetched, cpls[s].size());
      ring(s, base + 1);
    end
    wait_state(s, SessRunning, 10);
    wait_state(s, SessIdle, 2000);
    expect_cpl(s, base, ErrNone);
    if (head[s] != RingIdxW'(base + 1) || fetches[s] != fetched + (discarded ? 2 : 1))
      $fatal(1, "%s: HEAD %0d, %0d fetches", what, head[s], fetches[s] - fetched);
  endtask

  // Session 27 sweeps the write from four cycles before the admission cycle
  // to one after it, and once more with a failing read.
  task automatic tail_moved_back();
    int s;
    int base;
    s    = 27;
    base = 0;
    for (int offset = -4; offset <= 1; offset++) begin
      tail_back_round(s, base, offset, 1'b0);
      base++;
    end
    tail_back_round(s, base, -2, 1'b1);
    $display("TAIL moved back during a fetch: done");
  endtask

  // ==========================================================================
  // Killed job faults and flush wait
  // ==========================================================================

  // Killed jobs as the kills left them, until the sequence number is
  // admitted again.
  logic [(1 << JobSeqW)-1:0] killed_jobs [NumSessions];
  logic                      fault_of_killed;

  function automatic logic kill_covers(kill_t k, int s, logic [JobSeqW-1:0] seq);
    logic [JobSeqW-1:0] offset;
    logic [JobSeqW-1:0] span;
    offset = seq - k.seq_first;
    span   = k.seq_last - k.seq_first;
    return int'(k.session) == s && offset <= span;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumSessions; s++) killed_jobs[s] = '0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (u_dut.sess_d[s].next_seq != u_dut.sess_q[s].next_seq)
          killed_jobs[s][u_dut.sess_q[s].next_seq] = 1'b0;
        for (int q = 0; q < (1 << JobSeqW); q++) begin
          if (kill_valid && kill_covers(kill, s, JobSeqW'(q))) killed_jobs[s][q] = 1'b1;
        end
      end
    end
  end

  // The engine takes a fault one cycle after the port hands it over, from its
  // own fault register, so the check follows the fault there.
  fault_t fault_taken;

  assign fault_taken = u_dut.fault_q;

  always_comb begin
    fault_of_killed = u_dut.fault_fire && !fault_taken.completion && !u_dut.abort_now &&
                      (killed_jobs[fault_taken.session][fault_taken.job_seq] ||
                       (kill_valid && kill_covers(kill, int'(fault_taken.session),
                                                  fault_taken.job_seq)));
  end

  a_killed_fault_no_kill :
  assert property (@(posedge clk) disable iff (!rst_n) fault_of_killed |=> !kill_valid);

  // The flush bound of the descriptor engine's proof lemmas: with the token
  // stream ready and at most four sessions flushing, a job-end waits at most
  // one quantum (13 cycles), three flushes of other sessions (5 cycles each)
  // and its own flush (5 cycles).
  localparam int FlushBound = 33;

  int flush_wait [NumSessions];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumSessions; s++) flush_wait[s] <= 0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (!u_dut.flush_cond[s] || !tok_ready ||
            (tok_valid && tok.kind == TokJobEnd && int'(tok.job.session) == s))
          flush_wait[s] <= 0;
        else
          flush_wait[s] <= flush_wait[s] + 1;
      end
    end
  end

  for (genvar s = 0; s < NumSessions; s++) begin : g_flush_wait
    a_flush_wait :
    assert property (@(posedge clk) disable iff (!rst_n) flush_wait[s] <= FlushBound);
  end

  // The lemmas of the flush proof: a waiting flush is passed at most once by
  // each other session, and a flush leaves the issue stage within four
  // cycles of its pick, not counting cycles in which its job-end is held.
  logic                   flush_pick;
  logic [SessionW-1:0]    flush_pick_session;
  logic [NumSessions-1:0] passed_by [NumSessions];
  int                     flush_service;

  assign flush_pick         = (u_dut.u_issue.iss_q == 3'd0) && (u_dut.u_issue.flush_q != '0);
  assign flush_pick_session = u_dut.u_issue.flush_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumSessions; s++) passed_by[s] <= '0;
      flush_service <= 0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (!u_dut.u_issue.flush_q[s] || (flush_pick && int'(flush_pick_session) == s))
          passed_by[s] <= '0;
        else if (flush_pick) passed_by[s][flush_pick_session] <= 1'b1;
      end
      if (flush_pick) flush_service <= 1;
      else if (u_dut.u_issue.iss_q != 3'd0 && !(tok_valid && !tok_ready)) flush_service <= flush_service + 1;
    end
  end

  for (genvar s = 0; s < NumSessions; s++) begin : g_flush_order
    a_flush_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n)
                     flush_pick && u_dut.u_issue.flush_q[s] && int'(flush_pick_session) != s
                     |-> !passed_by[s][flush_pick_session]);
  end

  a_flush_service :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_dut.u_issue.iss_flush_q && u_dut.u_issue.iss_q != 3'd0 |-> flush_service <= 4);

  a_flush_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_dut.u_issue.flush_q != '0 && u_dut.u_issue.iss_q == 3'd0 |-> !grant_ready);

  // ==========================================================================
  // Quantum progress
  // ==========================================================================

  // The bounds of the progress proof: with the token stream ready a quantum
  // ends within QuantumBound + 1 cycles of its grant, and it issues every
  // granted SB unless it sends the job-end or its session stops issuing.
  localparam int QuantumBound = 13;

  logic grant_fire;
  logic end_fire;

  assign grant_fire = grant_valid && grant_ready;
  assign end_fire   = tok_valid && tok_ready && (tok.kind == TokJobEnd);

  a_quantum_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
                   not (grant_fire ##1 (tok_ready && !qend_valid) [* QuantumBound + 1]));

  a_quantum_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_fire ##1 (!qend_valid && !end_fire && u_dut.runnable[quantum_session])
                   [* 1:QuantumBound] ##1 qend_valid
                   |-> int'(qend.count) == quantum_count);

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
