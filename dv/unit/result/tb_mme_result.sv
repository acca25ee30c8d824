// ============================================================================
// tb_mme_result.sv : result writer unit test
// ============================================================================

module tb_mme_result;

  import mme_pkg::*;
  import mme_ctrl_pkg::*;

  localparam int unsigned Watchdog = 400000;
  localparam int unsigned RecordBytes = RecordBeats * AxiBeatBytes;
  localparam int unsigned RecordBytesRect = RecordBeatsRect * AxiBeatBytes;
  localparam logic [AxiAddrW-1:0] CplRegion = 40'h80_0000_0000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                         kill_valid;
  kill_t                        kill;
  logic      [NumSessions-1:0]  fault_pending;
  logic                         fault_ready;
  logic                         tok_valid;
  logic                         tok_ready;
  sb_token_t                    tok;
  logic                         part_valid;
  logic                         part_ready;
  part_result_t                 part;
  logic                         wr_req_valid;
  logic                         wr_req_ready;
  axi_wr_req_t                  wr_req;
  logic                         wr_dat_valid;
  logic                         wr_dat_ready;
  axi_wr_dat_t                  wr_dat;
  logic                         wr_rsp_valid;
  axi_wr_rsp_t                  wr_rsp;
  sess_cfg_t [NumSessions-1:0]  cfg;
  logic                         cpl_base_valid;
  logic                         cpl_base_ready;
  logic      [SessionW-1:0]     cpl_base_session;
  logic      [AxiAddrW-6:0]     cpl_base_data;
  logic      [NumSessions-1:0]  resetting;
  logic                         cpl_valid;
  cpl_event_t                   cpl;
  logic                         retire_valid;
  logic      [SessionW-1:0]     retire_session;
  logic                         done_valid;
  job_done_t                    done;
  logic                         perf_sb;

  mme_result u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .kill_valid_i         (kill_valid),
    .kill_i               (kill),
    .fault_pending_i      (fault_pending),
    .fault_ready_i        (fault_ready),
    .in_tok_valid_i       (tok_valid),
    .in_tok_ready_o       (tok_ready),
    .in_tok_i             (tok),
    .in_part_valid_i      (part_valid),
    .in_part_ready_o      (part_ready),
    .in_part_i            (part),
    .wr_req_valid_o       (wr_req_valid),
    .wr_req_ready_i       (wr_req_ready),
    .wr_req_o             (wr_req),
    .wr_dat_valid_o       (wr_dat_valid),
    .wr_dat_ready_i       (wr_dat_ready),
    .wr_dat_o             (wr_dat),
    .wr_rsp_valid_i       (wr_rsp_valid),
    .wr_rsp_i             (wr_rsp),
    .sess_cfg_i           (cfg),
    .cpl_base_rd_valid_o  (cpl_base_valid),
    .cpl_base_rd_ready_i  (cpl_base_ready),
    .cpl_base_rd_session_o(cpl_base_session),
    .cpl_base_rd_data_i   (cpl_base_data),
    .sess_resetting_i     (resetting),
    .cpl_valid_o          (cpl_valid),
    .cpl_o                (cpl),
    .retire_valid_o       (retire_valid),
    .retire_session_o     (retire_session),
    .job_done_valid_o     (done_valid),
    .job_done_o           (done),
    .perf_sb_o            (perf_sb)
  );

  // ==========================================================================
  // AXI write slave with random response order
  // ==========================================================================

  typedef struct {
    axi_wr_req_t req;
    int          beats_left;
    int          beat;
  } aw_t;

  typedef struct {
    logic [AxiTagW-1:0] tag;
    int                 due;
    err_e               err;
    int                 session;
    logic               cpl;
  } b_t;

  typedef struct {
    logic [AxiAddrW-1:0] lo;
    logic [AxiAddrW-1:0] hi;
    err_e                err;
  } fault_t;

  // page boundary inside a record: record size and beat of the boundary
  typedef struct {
    logic rect;
    int   beat;
  } split_t;

  logic [7:0]          mem [logic [AxiAddrW-1:0]];
  aw_t                 aw_queue[$];
  b_t                  b_pending[$];
  int                  open_writes [NumSessions];
  logic [AxiAddrW-1:0] err_lo;
  logic [AxiAddrW-1:0] err_hi;
  err_e                err_code;
  fault_t              faults[$];
  split_t              split_at [logic [AxiAddrW-1:0]];
  logic                split_seen [2][RecordBeatsRect];
  int                  b_min;
  logic                aw_hold;
  logic                w_hold;
  logic [AxiAddrW-1:0] stall_addr;
  int                  stall_delay;
  int                  stall_left;
  int                  stall_count;
  int                  b_max;
  int                  cycle;
  int                  bursts;
  int                  splits;
  int                  cpl_errors;

  always @(posedge clk) cycle <= cycle + 1;

  // Completion base port of the register file. The port is busy on random
  // cycles, and between reads the data is overwritten as another read would.
  always @(posedge clk) begin
    cpl_base_ready <= ($urandom_range(3) != 0);
    if (cpl_base_valid && cpl_base_ready) begin
      cpl_base_data <= (AxiAddrW - 5)'((CplRegion + 40'(cpl_base_session) * 40'h1000) >> 5);
    end else begin
      cpl_base_data <= '1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_ready <= 1'b0;
      wr_dat_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      wr_rsp       <= '0;
      aw_queue.delete();
      b_pending.delete();
      cpl_errors <= 0;
    end else begin
      wr_rsp_valid <= 1'b0;

      if (wr_req_valid && wr_req_ready) begin
        aw_t entry;
        int  first_page;
        int  last_page;
        entry.req        = wr_req;
        entry.beats_left = int'(wr_req.len) + 1;
        entry.beat       = 0;
        first_page = int'(wr_req.addr >> 12);
        last_page  = int'((wr_req.addr + 40'(32 * (int'(wr_req.len) + 1)) - 40'd1) >> 12);
        if (wr_req.len > 8'd15) $fatal(1, "burst of %0d beats", wr_req.len + 1);
        if (wr_req.addr[4:0] != 0) $fatal(1, "burst not 32-byte aligned");
        if (first_page != last_page) $fatal(1, "burst crosses 4 KiB at %h", wr_req.addr);
        if (wr_req.addr[11:0] == 0 && wr_req.addr < CplRegion) splits++;
        if (split_at.exists(wr_req.addr)) begin
          split_seen[split_at[wr_req.addr].rect][split_at[wr_req.addr].beat] = 1'b1;
        end
        if (wr_req.addr >= CplRegion) begin
          if (open_writes[wr_req.session] != 0)
            $fatal(1, "completion of session %0d issued with %0d writes open", wr_req.session,
                   open_writes[wr_req.session]);
        end
        open_writes[wr_req.session]++;
        aw_queue.push_back(entry);
        bursts++;
      end
      wr_req_ready <= !aw_hold && ($urandom_range(0, 2) != 0);

      if (wr_dat_valid && wr_dat_ready) begin
        logic [AxiAddrW-1:0] base;
        logic [AxiAddrW-1:0] first;
        logic [AxiAddrW-1:0] after;
        logic                hit;
        if (aw_queue.size() == 0) $fatal(1, "write data before its address");
        first = aw_queue[0].req.addr;
        after = first + 40'(32 * (int'(aw_queue[0].req.len) + 1));
        hit   = (first < err_hi && after > err_lo);
        base  = first + 40'(32 * aw_queue[0].beat);
        if (wr_dat.strb != '1) $fatal(1, "partial strobe");
        // a window fault drops the data as the AXI port does
        if (!(hit && err_code == ErrWindowFault)) begin
          for (int b = 0; b < 32; b++) mem[base + 40'(b)] = wr_dat.data[8*b+:8];
        end
        aw_queue[0].beat++;
        aw_queue[0].beats_left--;
        if (wr_dat.last != (aw_queue[0].beats_left == 0)) $fatal(1, "WLAST misplaced");
        if (aw_queue[0].beats_left == 0) begin
          b_t resp;
          resp.tag     = aw_queue[0].req.tag;
          resp.due     = cycle + int'($urandom_range(b_min, b_max));
          resp.session = int'(aw_queue[0].req.session);
          resp.cpl     = (aw_queue[0].req.addr >= CplRegion);
          resp.err     = hit ? err_code : ErrNone;
          if (hit && !resp.cpl) faults.push_back('{lo: first, hi: after, err: err_code});
          b_pending.push_back(resp);
          void'(aw_queue.pop_front());
        end
      end
      wr_dat_ready <= !w_hold && ($urandom_range(0, 3) != 0);

      // any due response, not only the oldest
      if (b_pending.size() != 0) begin
        int pick;
        pick = int'($urandom_range(0, b_pending.size() - 1));
        if (b_pending[pick].due <= cycle) begin
          wr_rsp_valid <= 1'b1;
          wr_rsp.tag   <= b_pending[pick].tag;
          wr_rsp.err   <= b_pending[pick].err;
          if (b_pending[pick].cpl && b_pending[pick].err != ErrNone) cpl_errors <= cpl_errors + 1;
          open_writes[b_pending[pick].session]--;
          b_pending.delete(pick);
        end
      end
    end
  end

  // The W channel stops for 400 cycles, stall_delay cycles after the address
  // of a burst at stall_addr is taken.
  always @(posedge clk) begin
    if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      if (stall_left == 401) w_hold <= 1'b1;
      if (stall_left == 1) w_hold <= 1'b0;
    end else if (wr_req_valid && wr_req_ready && wr_req.addr == stall_addr) begin
      stall_left <= stall_delay + 401;
      stall_count <= stall_count + 1;
    end
  end

  // ==========================================================================
  // Token and part drivers
  // ==========================================================================

  sb_token_t    tok_queue[$];
  part_result_t part_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid  <= 1'b0;
      part_valid <= 1'b0;
      tok        <= '0;
      part       <= '0;
    end else begin
      if (tok_valid && tok_ready) tok_valid <= 1'b0;
      if ((!tok_valid || tok_ready) && tok_queue.size() != 0 && $urandom_range(0, 2) != 0) begin
        tok       <= tok_queue.pop_front();
        tok_valid <= 1'b1;
      end
      if (part_valid && part_ready) part_valid <= 1'b0;
      if ((!part_valid || part_ready) && part_queue.size() != 0 && $urandom_range(0, 3) != 0) begin
        part       <= part_queue.pop_front();
        part_valid <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Expected records and completions
  // ==========================================================================

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    logic                partial;
    logic [7:0]          bytes[];
  } record_t;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    int                  session;
    int                  index;
    err_e                status;
    int                  records;
    int                  tag;
  } exp_cpl_t;

  record_t  records[$];
  exp_cpl_t exp_cpls[$];
  int       tokens_sent;
  int       retired;
  int       perf_count;
  int       cpl_events;
  int       done_events;
  int       done_seq [NumSessions];
  int       done_cycle [NumSessions];
  int       end_fires [NumSessions];
  int       end_cycle [NumSessions];
  int       reset_waits;

  always @(posedge clk) begin
    if (rst_n) begin
      if (retire_valid) retired++;
      if (perf_sb) perf_count++;
      if (cpl_valid) cpl_events++;
      if (done_valid) begin
        if (resetting[done.session])
          $fatal(1, "job done session %0d seq %0d while the session resets", done.session,
                 done.job_seq);
        if (int'(done.job_seq) != done_seq[done.session])
          $fatal(1, "job done session %0d seq %0d, expected %0d", done.session, done.job_seq,
                 done_seq[done.session]);
        done_seq[done.session]++;
        done_cycle[done.session] = cycle;
        done_events++;
      end
      if (tok_valid && tok_ready && tok.kind == TokJobEnd) begin
        end_fires[tok.job.session]++;
        end_cycle[tok.job.session] = cycle;
      end
    end
  end

  function automatic job_params_t job_of(int s, int seq, int index, int width, int height,
                                         logic search, logic [AxiAddrW-1:0] record_addr, int tag,
                                         logic rect = 1'b0);
    job_params_t job;
    job             = '0;
    job.session     = SessionW'(s);
    job.job_seq     = JobSeqW'(seq);
    job.desc_index  = RingIdxW'(index);
    job.tag         = 32'(tag);
    job.search_en   = search;
    job.rect        = rect;
    job.width       = DimW'(width);
    job.height      = DimW'(height);
    job.sb_cols     = 7'((width + 63) / 64);
    job.sb_rows     = 7'((height + 63) / 64);
    job.record_addr = record_addr;
    return job;
  endfunction

  // One SB: token, 85 or 169 parts when searched, and its expected record.
  // A partial record may lose the bursts that take a fault.
  task automatic send_sb(job_params_t job, int index, logic keep, logic partial = 1'b0);
    sb_token_t token;
    record_t   rec;
    int        cols;
    int        size;
    int        parts;
    int        page_left;
    cols           = int'(job.sb_cols);
    size           = job.rect ? RecordBytesRect : RecordBytes;
    parts          = job.rect ? NumPartsRect : NumParts;
    token          = '0;
    token.kind     = TokSb;
    token.job      = job;
    token.sb_index = SbIdxW'(index);
    token.sb_x     = SbColW'(index % cols);
    token.sb_y     = SbRowW'(index / cols);
    tok_queue.push_back(token);
    tokens_sent++;
    if (!job.search_en) return;
    rec.addr    = job.record_addr + 40'(size * index);
    rec.partial = partial;
    rec.bytes   = new[size];
    foreach (rec.bytes[b]) rec.bytes[b] = 8'h00;
    page_left = 4096 - int'(rec.addr[11:0]);
    if (page_left < size) begin
      split_at[rec.addr + 40'(page_left)] = '{rect: job.rect, beat: page_left / 32};
    end
    rec.bytes[0] = 8'(index % cols);
    rec.bytes[2] = 8'(index / cols);
    for (int b = 0; b < 4; b++) rec.bytes[4 + b] = job.tag[8*b+:8];
    for (int p = 0; p < parts; p++) begin
      part_result_t r;
      logic [63:0]  entry;
      r.valid  = ($urandom_range(0, 7) != 0);
      r.region = part_region_e'(2'(p));
      r.mv.x   = MvW'($urandom_range(0, 2047));
      r.mv.y   = MvW'($urandom_range(0, 2047));
      r.sad    = SadW'($urandom);
      part_queue.push_back(r);
      entry = '0;
      if (r.valid) begin
        entry = {1'b1, 9'd0, r.sad, {{5{r.mv.y[MvW-1]}}, r.mv.y}, {{5{r.mv.x[MvW-1]}}, r.mv.x}};
      end
      for (int b = 0; b < 8; b++) rec.bytes[32 + 8 * p + b] = entry[8*b+:8];
    end
    if (keep) records.push_back(rec);
  endtask

  task automatic send_end(job_params_t job, err_e status, int expect_records, err_e expect_status,
                          logic expect_cpl);
    sb_token_t token;
    exp_cpl_t  entry;
    token        = '0;
    token.kind   = TokJobEnd;
    token.job    = job;
    token.status = status;
    token.kill   = (status != ErrNone);
    tok_queue.push_back(token);
    tokens_sent++;
    if (expect_cpl) begin
      entry.addr    = cpl_addr(int'(job.session), int'(job.desc_index));
      entry.session = int'(job.session);
      entry.index   = int'(job.desc_index);
      entry.status  = expect_status;
      entry.records = expect_records;
      entry.tag     = int'(job.tag);
      exp_cpls.push_back(entry);
    end
  endtask

  // next job of a session, in sequence and descriptor order
  int next_seq  [NumSessions];
  int next_index[NumSessions];

  function automatic job_params_t next_job(int s, int width, int height, logic search,
                                           logic [AxiAddrW-1:0] record_addr, int tag, logic rect);
    job_params_t job;
    job = job_of(s, next_seq[s], next_index[s], width, height, search, record_addr, tag, rect);
    next_seq[s]++;
    next_index[s]++;
    return job;
  endfunction

  task automatic tick(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_drained();
    int n;
    n = 0;
    while (tok_queue.size() != 0 || part_queue.size() != 0 || retired != tokens_sent ||
           b_pending.size() != 0 || aw_queue.size() != 0 || wr_req_valid || wr_dat_valid) begin
      @(posedge clk);
      n++;
      if (n > 20000) $fatal(1, "no progress: %0d of %0d tokens retired", retired, tokens_sent);
    end
    tick(5);
  endtask

  task automatic pulse_kill(int s, int first, int last, err_e code);
    @(negedge clk);
    kill_valid = 1'b1;
    kill       = '{session: SessionW'(s), seq_first: JobSeqW'(first), seq_last: JobSeqW'(last),
                   code: code};
    @(negedge clk);
    kill_valid = 1'b0;
  endtask

  // RESET of a session: the kill of its unissued jobs comes with RESETTING
  task automatic reset_session(int s, int first, int last);
    @(negedge clk);
    resetting[s] = 1'b1;
    kill_valid   = 1'b1;
    kill         = '{session: SessionW'(s), seq_first: JobSeqW'(first), seq_last: JobSeqW'(last),
                     code: ErrSessionReset};
    @(negedge clk);
    kill_valid = 1'b0;
  endtask

  // the completion ring of a session fills its own 4 KiB
  function automatic logic [AxiAddrW-1:0] cpl_addr(int s, int index);
    return CplRegion + 40'(s) * 40'h1000 + 40'(32 * (index % (1 << int'(cfg[s].ring_log2))));
  endfunction

  // fault on the burst that holds a byte, if any
  function automatic err_e fault_of(logic [AxiAddrW-1:0] a);
    foreach (faults[i]) begin
      if (a >= faults[i].lo && a < faults[i].hi) return faults[i].err;
    end
    return ErrNone;
  endfunction

  // Bytes of a failed burst are free after a write error and never written
  // after a window fault. Every other byte of a partial record is checked.
  task automatic check_memory();
    foreach (records[i]) begin
      foreach (records[i].bytes[b]) begin
        logic [AxiAddrW-1:0] a;
        err_e                fault;
        a     = records[i].addr + 40'(b);
        fault = records[i].partial ? fault_of(a) : ErrNone;
        if (fault == ErrWindowFault) begin
          if (mem.exists(a)) $fatal(1, "window fault at %h wrote byte %0d", records[i].addr, b);
        end else if (fault == ErrNone && (!mem.exists(a) || mem[a] != records[i].bytes[b])) begin
          $fatal(1, "record at %h byte %0d: %h, expected %h", records[i].addr, b,
                 mem.exists(a) ? mem[a] : 8'hxx, records[i].bytes[b]);
        end
      end
    end
    foreach (exp_cpls[i]) begin
      logic [AxiAddrW-1:0] a;
      logic [255:0]        beat;
      a = exp_cpls[i].addr;
      for (int b = 0; b < 32; b++) beat[8*b+:8] = mem.exists(a + 40'(b)) ? mem[a + 40'(b)] : 8'hEE;
      if (beat[7:0] != 8'(exp_cpls[i].status) || beat[31:8] != 0 ||
          beat[63:32] != 32'(exp_cpls[i].records) || beat[95:64] != 32'(exp_cpls[i].tag) ||
          beat[111:96] != 16'(exp_cpls[i].index) || beat[255:112] != 0)
        $fatal(1, "completion session %0d index %0d: status %0d records %0d, expected %0d %0d",
               exp_cpls[i].session, exp_cpls[i].index, beat[7:0], beat[63:32],
               exp_cpls[i].status, exp_cpls[i].records);
    end
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  initial begin
    job_params_t job_a;
    job_params_t job_b;
    job_params_t job_c;
    int          late_sessions[4];
    int          late_drains[4];
    int          late_stalls[4];

    rst_n      = 1'b0;
    kill_valid = 1'b0;
    kill       = '0;
    fault_pending = '0;
    fault_ready   = 1'b1;
    resetting  = '0;
    cfg        = '0;
    err_lo     = '0;
    err_hi     = '0;
    err_code   = ErrWriteError;
    foreach (split_seen[r, k]) split_seen[r][k] = 1'b0;
    b_min      = 1;
    b_max      = 40;
    aw_hold    = 1'b0;
    w_hold     = 1'b0;
    stall_addr = '1;
    stall_delay = 0;
    stall_left = 0;
    stall_count = 0;
    reset_waits = 0;
    cycle      = 0;
    for (int s = 0; s < NumSessions; s++) begin
      cfg[s].ring_log2 = RingLog2W'(2);
      open_writes[s]   = 0;
      done_seq[s]      = 0;
      end_fires[s]     = 0;
    end
    tick(3);
    rst_n = 1'b1;
    tick(2);

    // records straddling 4 KiB pages, two sessions interleaved
    job_a = job_of(1, 0, 0, 130, 70, 1'b1, 40'h00_2000_0E00, 'hA1);
    job_b = job_of(2, 0, 5, 64, 128, 1'b1, 40'h00_3000_0FC0, 'hB2);
    for (int i = 0; i < 3; i++) send_sb(job_a, i, 1'b1);
    send_sb(job_b, 0, 1'b1);
    for (int i = 3; i < 6; i++) send_sb(job_a, i, 1'b1);
    send_end(job_a, ErrNone, 6, ErrNone, 1'b1);
    send_sb(job_b, 1, 1'b1);
    send_end(job_b, ErrNone, 2, ErrNone, 1'b1);
    // a job without search writes only its completion
    job_c = job_of(1, 1, 1, 100, 100, 1'b0, 40'h00_2100_0000, 'hA2);
    for (int i = 0; i < 4; i++) send_sb(job_c, i, 1'b0);
    send_end(job_c, ErrNone, 0, ErrNone, 1'b1);
    wait_drained();
    check_memory();
    if (splits == 0) $fatal(1, "no record crossed a 4 KiB page");
    $display("records: %0d bursts, %0d page splits", bursts, splits);

    // kill while the job-end waits for slow responses, then a flushed job
    b_min = 150;
    b_max = 300;
    done_seq[3] = 7;
    job_a = job_of(3, 7, 7, 64, 128, 1'b1, 40'h00_4000_0000, 'hC7);
    job_b = job_of(3, 8, 8, 64, 64, 1'b1, 40'h00_4100_0000, 'hC8);
    send_sb(job_a, 0, 1'b1);
    send_sb(job_a, 1, 1'b1);
    send_end(job_a, ErrNone, 2, ErrAborted, 1'b1);
    wait (tok_queue.size() == 0 && retired == tokens_sent - 1);
    tick(20);
    pulse_kill(3, 7, 8, ErrAborted);
    send_end(job_b, ErrFlushed, 0, ErrFlushed, 1'b1);
    wait_drained();
    check_memory();
    b_min = 1;
    b_max = 60;

    // a kill in the middle of an SB's partition results drops its record
    done_seq[6] = 3;
    job_a = job_of(6, 3, 3, 192, 64, 1'b1, 40'h00_5000_0000, 'hD3);
    send_sb(job_a, 0, 1'b1);
    send_sb(job_a, 1, 1'b0);
    wait (part_queue.size() == 40);
    pulse_kill(6, 3, 3, ErrReadError);
    wait_drained();
    send_end(job_a, ErrReadError, 1, ErrReadError, 1'b1);
    wait_drained();
    check_memory();
    if (mem.exists(40'h00_5000_0000 + 40'd768)) $fatal(1, "killed record was written");

    // session reset: no completion either way
    job_a = job_of(4, 0, 0, 64, 64, 1'b1, 40'h00_6000_0000, 'hE0);
    resetting[4] = 1'b1;
    send_sb(job_a, 0, 1'b1);
    send_end(job_a, ErrNone, 0, ErrNone, 1'b0);
    wait_drained();
    resetting[4] = 1'b0;
    job_a = job_of(4, 1, 1, 64, 64, 1'b1, 40'h00_6100_0000, 'hE1);
    send_sb(job_a, 0, 1'b1);
    send_end(job_a, ErrSessionReset, 0, ErrNone, 1'b0);
    wait_drained();
    if (mem.exists(cpl_addr(4, 0)) || mem.exists(cpl_addr(4, 1))) $fatal(1, "reset job completed");

    // RESET while a job-end waits for the record writer, which is held on
    // another session's record, or while it is about to ask for it
    for (int delay = 0; delay < 16; delay++) begin
      int   s;
      int   seq;
      int   sent;
      err_e status;
      s      = 9 + delay % 4;
      seq    = 3 + delay;
      status = (delay % 2 == 0) ? ErrNone : ErrAborted;
      job_a  = job_of(13 + delay, 0, 1, 64, 64, 1'b1, 40'h00_8000_0000 + 40'(delay) * 40'h1000,
                      'h80 + delay);
      job_b  = job_of(s, seq, seq, 64, 64, 1'b1, 40'h00_9000_0000, 'h90 + delay);
      @(negedge clk);
      aw_hold = 1'b1;
      send_sb(job_a, 0, 1'b1);
      wait (tok_queue.size() == 0 && part_queue.size() == 0 && retired == tokens_sent);
      sent = tokens_sent;
      send_end(job_b, status, 0, ErrNone, 1'b0);
      wait (retired == sent && tok_valid && tok_ready);
      tick(delay);
      if (u_dut.cpl_req_valid && !u_dut.cpl_req_ready) reset_waits++;
      reset_session(s, seq, seq);
      for (int n = 0; n < 100 && retired != tokens_sent; n++) tick(1);
      tick(20);
      aw_hold = 1'b0;
      send_end(job_a, ErrNone, 1, ErrNone, 1'b1);
      wait_drained();
      resetting[s] = 1'b0;
      if (mem.exists(cpl_addr(s, seq)))
        $fatal(1, "completion of session %0d written after RESET, status %0d (delay %0d)", s,
               mem[cpl_addr(s, seq)], delay);
      check_memory();
    end
    if (reset_waits < 4)
      $fatal(1, "RESET met a waiting completion request only %0d times", reset_waits);
    $display("reset: %0d of 16 resets met a waiting completion request", reset_waits);

    // a record write error reaches the completion
    job_a = job_of(5, 0, 2, 128, 64, 1'b1, 40'h00_7000_0000, 'hF0);
    err_lo = 40'h00_7000_0000;
    err_hi = 40'h00_7000_0100;
    send_sb(job_a, 0, 1'b0);
    send_sb(job_a, 1, 1'b1);
    send_end(job_a, ErrNone, 2, ErrWriteError, 1'b1);
    wait_drained();
    check_memory();

    // Completion write fault passed on late. The fault waits drain cycles in
    // the AXI port and stall cycles in the descriptor engine's fault register,
    // and its kill flushes the next job of the session. That job's job-end
    // waits in the token stage meanwhile, and the job-end of session 0 ahead
    // of it completes at once. The last round has no later job at the fault,
    // so no kill comes, and the job rung afterwards completes with OK.
    b_min = 20;
    b_max = 30;
    late_sessions = '{7, 8, 29, 30};
    late_drains   = '{24, 4, 12, 10};
    late_stalls   = '{0, 20, 8, 3};
    for (int round = 0; round < 4; round++) begin
      int s;
      int seen;
      s = late_sessions[round];
      job_a = job_of(s, 0, 0, 64, 64, 1'b0, 40'h00_A000_0000, 'hA0 + round);
      job_b = job_of(s, 1, 1, 64, 64, 1'b0, 40'h00_A100_0000, 'hB0 + round);
      job_c = job_of(0, round, round, 64, 64, 1'b0, 40'h00_A200_0000, 'hC0 + round);
      err_lo = cpl_addr(s, 0);
      err_hi = cpl_addr(s, 0) + 40'd32;
      seen   = cpl_errors;
      send_end(job_a, ErrNone, 0, ErrNone, 1'b1);
      wait (cpl_errors != seen);
      if (round < 3) begin
        send_end(job_c, ErrNone, 0, ErrNone, 1'b1);
        send_end(job_b, ErrNone, 0, ErrFlushed, 1'b1);
      end
      @(negedge clk);
      @(negedge clk);
      fault_pending[s] = 1'b1;
      repeat (late_drains[round]) @(negedge clk);
      fault_pending[s] = 1'b0;
      if (late_stalls[round] != 0) begin
        fault_ready = 1'b0;
        repeat (late_stalls[round]) @(negedge clk);
        fault_ready = 1'b1;
        @(negedge clk);
      end
      if (round < 3) begin
        if (end_fires[s] != 2)
          $fatal(1, "session %0d: next job-end not in the token stage before the kill", s);
        if (done_seq[s] != 1)
          $fatal(1, "session %0d: completion of seq 1 issued before the kill of the fault", s);
        if (done_seq[0] != round + 1 || done_cycle[0] - end_cycle[0] > 16)
          $fatal(1, "session 0 completion held behind the fault of session %0d", s);
        kill_valid = 1'b1;
        kill = '{session: SessionW'(s), seq_first: JobSeqW'(1), seq_last: JobSeqW'(1),
                 code: ErrFlushed};
        @(negedge clk);
        kill_valid = 1'b0;
      end else begin
        send_end(job_b, ErrNone, 0, ErrNone, 1'b1);
      end
      wait_drained();
      err_lo = '0;
      err_hi = '0;
      check_memory();
    end
    $display("late completion fault: 4 rounds");

    // The next job-end already carries a code of its own (a record write
    // fault or ABORT), which the completion fault's kill re-codes to
    // FLUSHED, so it waits for the fault as well. A FLUSHED job-end is not
    // held.
    for (int round = 0; round < 3; round++) begin
      int   s;
      int   seen;
      int   seq;
      int   ends;
      err_e code;
      s    = round == 0 ? 31 : 28 + round;
      seq  = done_seq[s];
      ends = end_fires[s];
      code = round == 0 ? ErrWriteError : (round == 1 ? ErrAborted : ErrFlushed);
      job_a = job_of(s, seq, seq, 64, 64, 1'b0, 40'h00_A300_0000, 'hD0 + round);
      job_b = job_of(s, seq + 1, seq + 1, 64, 64, 1'b0, 40'h00_A400_0000, 'hE0 + round);
      err_lo = cpl_addr(s, seq);
      err_hi = cpl_addr(s, seq) + 40'd32;
      seen   = cpl_errors;
      send_end(job_a, ErrNone, 0, ErrNone, 1'b1);
      wait (cpl_errors != seen);
      send_end(job_b, code, 0, ErrFlushed, 1'b1);
      @(negedge clk);
      @(negedge clk);
      fault_pending[s] = 1'b1;
      repeat (12) @(negedge clk);
      fault_pending[s] = 1'b0;
      fault_ready = 1'b0;
      repeat (5) @(negedge clk);
      fault_ready = 1'b1;
      @(negedge clk);
      if (end_fires[s] != ends + 2)
        $fatal(1, "session %0d: killed job-end not in the token stage", s);
      if (code != ErrFlushed) begin
        if (done_seq[s] != seq + 1)
          $fatal(1, "session %0d: job-end with code %0d issued before the fault's kill", s, code);
        kill_valid = 1'b1;
        kill = '{session: SessionW'(s), seq_first: JobSeqW'(seq + 1), seq_last: JobSeqW'(seq + 1),
                 code: ErrFlushed};
        @(negedge clk);
        kill_valid = 1'b0;
      end else if (done_seq[s] != seq + 2) begin
        $fatal(1, "session %0d: FLUSHED job-end held for a fault", s);
      end
      wait_drained();
      err_lo = '0;
      err_hi = '0;
      check_memory();
    end
    $display("late completion fault beside a killed job-end: 3 rounds");

    // ------------------------------------------------------------------------
    // RECT records
    // ------------------------------------------------------------------------

    // Sessions 16 to 27 take rings of 128 completions from here on, so that
    // the completions of these jobs keep their own slots.
    for (int s = 16; s < 28; s++) begin
      cfg[s].ring_log2 = RingLog2W'(7);
      next_seq[s]      = done_seq[s];
      next_index[s]    = 64;
    end

    // RECT and release records interleaved, with a 4 KiB boundary after every
    // beat of a record that can hold one
    for (int k = 1; k < RecordBeatsRect; k++) begin
      logic [AxiAddrW-1:0] page;
      page  = 40'h00_B000_0000 + 40'(k) * 40'h1_0000;
      job_a = next_job(16 + k % 4, 128, 64, 1'b1, page + 40'h1000 - 40'(32 * k), 'h1000 + k, 1'b1);
      send_sb(job_a, 0, 1'b1);
      if (k < RecordBeats) begin
        job_b = next_job(20 + k % 4, 128, 64, 1'b1, page + 40'h9000 - 40'(32 * k), 'h2000 + k,
                         1'b0);
        send_sb(job_b, 0, 1'b1);
        send_sb(job_b, 1, 1'b1);
        send_end(job_b, ErrNone, 2, ErrNone, 1'b1);
      end
      send_sb(job_a, 1, 1'b1);
      send_end(job_a, ErrNone, 2, ErrNone, 1'b1);
      if (k % 8 == 0) wait_drained();
    end

    // RECT without SEARCH_EN writes no record
    job_c = next_job(24, 128, 128, 1'b0, 40'h00_B100_0000, 'h3000, 1'b1);
    for (int i = 0; i < 4; i++) send_sb(job_c, i, 1'b0);
    send_end(job_c, ErrNone, 0, ErrNone, 1'b1);
    wait_drained();
    check_memory();
    for (int k = 1; k < RecordBeatsRect; k++) begin
      if (!split_seen[1][k]) $fatal(1, "no RECT record with a page boundary after beat %0d", k);
      if (k < RecordBeats && !split_seen[0][k])
        $fatal(1, "no record with a page boundary after beat %0d", k);
    end
    $display("RECT records: %0d bursts, %0d page splits", bursts, splits);

    // A write error on the middle burst of a RECT record, then window faults
    // on the second burst of a split record, on every burst past the page
    // (a window that ends there) and on the middle burst of a whole record.
    // The other bursts of the record are written, and the job takes the code.
    for (int round = 0; round < 4; round++) begin
      logic [AxiAddrW-1:0] base;
      int                  first_fault;
      base = 40'h00_C000_0000 + 40'(round) * 40'h10_0000;
      unique case (round)
        0: begin
          job_a    = next_job(24, 192, 64, 1'b1, base, 'h4000, 1'b1);
          err_code = ErrWriteError;
          err_lo   = base + 40'(RecordBytesRect + 16 * 32);
          err_hi   = base + 40'(RecordBytesRect + 32 * 32);
        end
        1: begin
          job_a    = next_job(25, 192, 64, 1'b1, base + 40'h1000 - 40'(RecordBytesRect + 10 * 32),
                              'h4001, 1'b1);
          err_code = ErrWindowFault;
          err_lo   = base + 40'h1000;
          err_hi   = base + 40'h1020;
        end
        2: begin
          job_a    = next_job(26, 192, 64, 1'b1, base + 40'h1000 - 40'(RecordBytesRect + 27 * 32),
                              'h4002, 1'b1);
          err_code = ErrWindowFault;
          err_lo   = base + 40'h1000;
          err_hi   = base + 40'h2000;
        end
        default: begin
          job_a    = next_job(27, 192, 64, 1'b1, base, 'h4003, 1'b1);
          err_code = ErrWindowFault;
          err_lo   = base + 40'(RecordBytesRect + 20 * 32);
          err_hi   = base + 40'(RecordBytesRect + 21 * 32);
        end
      endcase
      first_fault = faults.size();
      send_sb(job_a, 0, 1'b1);
      send_sb(job_a, 1, 1'b1, 1'b1);
      send_sb(job_a, 2, 1'b1, round == 2);
      send_end(job_a, ErrNone, 3, err_code, 1'b1);
      wait_drained();
      check_memory();
      if (faults.size() - first_fault != (round == 2 ? 5 : 1))
        $fatal(1, "fault round %0d: %0d bursts failed", round, faults.size() - first_fault);
      if (!mem.exists(faults[first_fault].lo - 40'd1))
        $fatal(1, "fault round %0d: burst before the fault not written", round);
      if (round != 2 && !mem.exists(faults[first_fault].hi))
        $fatal(1, "fault round %0d: burst after the fault not written", round);
      err_lo   = '0;
      err_hi   = '0;
      err_code = ErrWriteError;
    end
    $display("RECT record faults: 4 rounds");

    // a kill in the middle of a RECT SB's results, past entry 84, drops it
    job_a = next_job(18, 192, 64, 1'b1, 40'h00_C100_0000, 'h5000, 1'b1);
    send_sb(job_a, 0, 1'b1);
    send_sb(job_a, 1, 1'b0);
    wait (part_queue.size() == 60);
    pulse_kill(18, int'(job_a.job_seq), int'(job_a.job_seq), ErrReadError);
    wait_drained();
    send_end(job_a, ErrReadError, 1, ErrReadError, 1'b1);
    wait_drained();
    check_memory();
    if (mem.exists(40'h00_C100_0000 + 40'(RecordBytesRect)))
      $fatal(1, "killed RECT record was written");

    // a kill after the results are in leaves the record whole
    job_a = next_job(19, 64, 64, 1'b1, 40'h00_C200_0F00, 'h5001, 1'b1);
    @(negedge clk);
    aw_hold = 1'b1;
    send_sb(job_a, 0, 1'b1);
    wait (part_queue.size() == 0 && retired == tokens_sent);
    pulse_kill(19, int'(job_a.job_seq), int'(job_a.job_seq), ErrAborted);
    tick(10);
    aw_hold = 1'b0;
    send_end(job_a, ErrAborted, 1, ErrAborted, 1'b1);
    wait_drained();
    check_memory();
    $display("RECT kills: 2 rounds");

    // The W channel stops for 400 cycles at 64 delays after the first burst
    // of a RECT record, while the other slot is queued and the next SB can
    // refill the first one. At odd delays the record's last beat lies alone
    // past a page.
    for (int delay = 0; delay < 64; delay++) begin
      logic [AxiAddrW-1:0] base;
      base  = 40'h00_D000_0000 + 40'(delay) * 40'h1_0000;
      if (delay % 2 == 1) base = base + 40'h1000 - 40'(RecordBytesRect - 32);
      job_a = next_job(20 + delay % 4, 192, 64, 1'b1, base, 'h6000 + delay, 1'b1);
      stall_addr  = base;
      stall_delay = delay;
      for (int i = 0; i < 3; i++) send_sb(job_a, i, 1'b1);
      send_end(job_a, ErrNone, 3, ErrNone, 1'b1);
      wait_drained();
      check_memory();
    end
    if (stall_count != 64) $fatal(1, "%0d W stalls of 64", stall_count);
    $display("RECT records under W stalls: 64 rounds");

    if (cpl_events != exp_cpls.size() || done_events != exp_cpls.size())
      $fatal(1, "%0d completion events and %0d job done events for %0d completions", cpl_events,
             done_events, exp_cpls.size());
    if (perf_count != records.size() + 1)
      $fatal(1, "%0d record responses counted, %0d records written", perf_count,
             records.size() + 1);
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // Completion progress
  // ==========================================================================

  // The bound of the progress proof: a job-end leaves within EndBound + 1
  // cycles while the base port is ready, the writer has nothing pending and
  // takes the completion, and no fault of the session is on its way to the
  // descriptor engine, with its completion issued unless its session is being
  // reset.
  localparam int EndBound = 8;

  logic end_fire;
  logic end_env;

  assign end_fire = tok_valid && tok_ready && (tok.kind == TokJobEnd);
  assign end_env  = cpl_base_ready && !u_dut.pending && u_dut.cpl_req_ready && !u_dut.fault_hold;

  a_end_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
                   not (end_fire ##1 (end_env && !retire_valid) [* EndBound + 1]));

  a_end_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
                   end_fire ##1 (!u_dut.end_silent && !retire_valid) [* 1:EndBound] ##1 retire_valid
                   |-> $past(done_valid));

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
