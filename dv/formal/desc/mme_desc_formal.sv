// ============================================================================
// mme_desc_formal.sv : descriptor engine proof harness
// ============================================================================

module mme_desc_formal
  import mme_pkg::*;
  import mme_ctrl_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  sess_cfg_t [3:0]              sess_cfg_i,
  input  logic                         quiesce_i,
  input  logic [3:0][RingIdxW-1:0]     tail_i,
  input  logic [3:0][RingIdxW-1:0]     cpl_count_i,
  input  logic                         doorbell_valid_i,
  input  logic [1:0]                   doorbell_session_i,
  input  logic [RingIdxW-1:0]          doorbell_tail_i,
  input  logic                         cmd_valid_i,
  input  logic [1:0]                   cmd_session_i,
  input  sess_cmd_e                    cmd_i,
  input  sess_ctx_t                    ctx_rd_data_i,
  input  logic                         rd_req_ready_i,
  input  logic                         rd_rsp_valid_i,
  input  axi_rd_rsp_t                  rd_rsp_i,
  input  logic                         grant_valid_i,
  input  logic [1:0]                   grant_session_i,
  input  logic [QuantumW-1:0]          grant_count_i,
  input  logic                         fault_valid_i,
  input  logic [1:0]                   fault_session_i,
  input  logic [JobSeqW-1:0]           fault_seq_i,
  input  err_e                         fault_code_i,
  input  logic                         fault_write_i,
  input  logic                         fault_completion_i,
  input  logic [3:0]                   fault_pending_i,
  input  logic                         out_tok_ready_i,
  input  logic                         retire_valid_i,
  input  logic [1:0]                   retire_session_i,
  input  logic                         retire_end_i,
  input  logic [3:0]                   sess_busy_i,
  input  logic [1:0]                   watch_session_i,
  input  logic [JobSeqW-1:0]           watch_seq_i,
  input  logic                         done_in_reset_i
);

  localparam int unsigned NumActive = 4;

  typedef logic [JobSeqW-1:0] seq_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  // Only sessions 0 to 3 see doorbells, commands, faults and grants. The
  // engine has no session-count parameter, so the other 28 stay idle.
  sess_cfg_t   [NumSessions-1:0]                cfg;
  logic        [NumSessions-1:0][RingIdxW-1:0]  tail;
  logic        [NumSessions-1:0][RingIdxW-1:0]  cpl_count;
  logic        [NumSessions-1:0]                busy;
  logic        [NumSessions-1:0]                fault_pending;
  job_slots_t  [NumSessions-1:0]                killed;
  sess_cmd_t                                    cmd;
  grant_t                                       grant;
  fault_t                                       fault;
  logic                                         ctx_rd_valid;
  logic        [SessionW-1:0]                   ctx_rd_session;
  logic        [NumSessions-1:0][RingIdxW-1:0]  head;
  sess_state_e [NumSessions-1:0]                state;
  err_e        [NumSessions-1:0]                error;
  logic        [NumSessions-1:0]                reset_done;
  logic                                         rd_req_valid;
  axi_rd_req_t                                  rd_req;
  logic        [NumSessions-1:0][QuantumW-1:0]  avail;
  logic        [NumSessions-1:0]                sess_rect;
  logic                                         grant_ready;
  logic                                         qend_valid;
  grant_t                                       qend;
  logic        [NumSessions-1:0]                sess_clear;
  logic                                         fault_ready;
  logic                                         kill_valid;
  kill_t                                        kill;
  logic                                         tok_valid;
  sb_token_t                                    tok;
  logic                                         job_done_valid;
  job_done_t                                    job_done;
  logic        [NumSessions-1:0]                resetting;
  logic                                         pipe_empty;

  always_comb begin
    cfg       = '0;
    tail      = '0;
    cpl_count = '0;
    busy      = '0;
    fault_pending = '0;
    for (int s = 0; s < NumActive; s++) begin
      cfg[s]       = sess_cfg_i[s];
      tail[s]      = tail_i[s];
      cpl_count[s] = cpl_count_i[s];
      busy[s]      = sess_busy_i[s];
      fault_pending[s] = fault_pending_i[s];
    end
    cmd           = '{session: SessionW'(cmd_session_i), cmd: cmd_i};
    grant         = '{session: SessionW'(grant_session_i), count: grant_count_i};
    fault         = '{session: SessionW'(fault_session_i), job_seq: fault_seq_i, code: fault_code_i,
                      write: fault_write_i, completion: fault_completion_i};
  end

  mme_desc u_dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .sess_cfg_i         (cfg),
    .quiesce_i          (quiesce_i),
    .tail_i             (tail),
    .cpl_count_i        (cpl_count),
    .doorbell_valid_i   (doorbell_valid_i),
    .doorbell_session_i (SessionW'(doorbell_session_i)),
    .doorbell_tail_i    (doorbell_tail_i),
    .cmd_valid_i        (cmd_valid_i),
    .cmd_i              (cmd),
    .ctx_rd_valid_o     (ctx_rd_valid),
    .ctx_rd_session_o   (ctx_rd_session),
    .ctx_rd_data_i      (ctx_rd_data_i),
    .head_o             (head),
    .state_o            (state),
    .error_o            (error),
    .reset_done_o       (reset_done),
    .rd_req_valid_o     (rd_req_valid),
    .rd_req_ready_i     (rd_req_ready_i),
    .rd_req_o           (rd_req),
    .rd_rsp_valid_i     (rd_rsp_valid_i),
    .rd_rsp_i           (rd_rsp_i),
    .sess_avail_o       (avail),
    .sess_rect_o        (sess_rect),
    .grant_valid_i      (grant_valid_i),
    .grant_ready_o      (grant_ready),
    .grant_i            (grant),
    .quantum_end_valid_o(qend_valid),
    .quantum_end_o      (qend),
    .sess_clear_o       (sess_clear),
    .fault_valid_i      (fault_valid_i),
    .fault_ready_o      (fault_ready),
    .fault_i            (fault),
    .fault_pending_i    (fault_pending),
    .kill_valid_o       (kill_valid),
    .kill_o             (kill),
    .killed_o           (killed),
    .out_tok_valid_o    (tok_valid),
    .out_tok_ready_i    (out_tok_ready_i),
    .out_tok_o          (tok),
    .retire_valid_i     (retire_valid_i),
    .retire_session_i   (SessionW'(retire_session_i)),
    .job_done_valid_i   (job_done_valid),
    .job_done_i         (job_done),
    .sess_resetting_o   (resetting),
    .sess_busy_i        (busy),
    .pipe_empty_o       (pipe_empty)
  );

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================

  logic            init_q = 1'b1;
  sess_cfg_t [3:0] cfg_q;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    cfg_q  <= sess_cfg_i;
    if (!init_q) assume (sess_cfg_i == cfg_q);
  end

  always @(*) begin
    assume (rst_ni == !init_q);
  end

  // The registers give commands at least four cycles apart. The engine needs
  // only one free cycle after a command.
  logic cmd_prev_q = 1'b0;

  always @(posedge clk_i) begin
    cmd_prev_q <= cmd_valid_i;
  end

  always @(*) begin
    if (cmd_prev_q) assume (!cmd_valid_i);
  end

  // ==========================================================================
  // Abstract scheduler
  // ==========================================================================

  // One quantum at a time, offers held until taken, 1 to 8 SBs.
  logic                grant_fire;
  logic                outstanding_q;
  logic                offer_q;
  grant_t              offer_held_q;
  grant_t              granted_q;
  logic [3:0][QuantumW-1:0] avail_q;

  assign grant_fire = grant_valid_i && grant_ready;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      offer_q       <= 1'b0;
      granted_q     <= '0;
    end else begin
      offer_q      <= grant_valid_i && !grant_ready;
      offer_held_q <= grant;
      for (int s = 0; s < 4; s++) avail_q[s] <= avail[s];
      if (grant_fire) begin
        outstanding_q <= 1'b1;
        granted_q     <= grant;
      end else if (qend_valid) begin
        outstanding_q <= 1'b0;
      end
    end
  end

  always @(*) begin
    assume (!grant_valid_i || ((grant_count_i != '0) && (grant_count_i <= QuantumW'(QuantumMax))));
    assume (!grant_valid_i || !outstanding_q);
    if (offer_q) assume (grant_valid_i && (grant == offer_held_q));
    // a new offer fits the SBs the session had in the cycle before
    if (grant_valid_i && !offer_q) assume (grant_count_i <= avail_q[grant_session_i]);
  end

  // ==========================================================================
  // Abstract pipeline and result writer
  // ==========================================================================

  // Tokens of a session retire in order. A job-end retires with its
  // completion issued, or, while its session is resetting, with or without
  // one.
  seq_t [NumActive-1:0]                tok_sbs_q;
  seq_t [NumActive-1:0]                tok_ends_q;
  seq_t [NumActive-1:0]                admits_q;
  seq_t [NumActive-1:0]                ends_q;
  seq_t [NumActive-1:0]                retired_q;
  logic [NumActive-1:0][RingIdxW-1:0]  head_q;
  seq_t [NumActive-1:0]                admitted;
  logic tok_fire;
  logic sb_fire;
  logic end_fire;

  assign tok_fire = tok_valid && out_tok_ready_i;
  assign sb_fire  = tok_fire && (tok.kind == TokSb);
  assign end_fire = tok_fire && (tok.kind == TokJobEnd);

  // An admission moves HEAD by one. The end of a reset clears HEAD at the
  // edge after the reset-done pulse.
  logic [NumActive-1:0] reset_done_prev_q;

  always @(*) begin
    for (int s = 0; s < NumActive; s++) begin
      admitted[s] = admits_q[s] +
                    seq_t'((head[s] == head_q[s] + RingIdxW'(1)) && !reset_done_prev_q[s]);
    end
  end

  // The pipeline holds at most 64 tokens of a session, well inside the
  // engine's token counters.
  localparam int unsigned PipeTokens = 64;

  always @(*) begin
    if (tok_valid && out_tok_ready_i && (tok.job.session < SessionW'(NumActive)))
      assume (tok_sbs_q[tok.job.session[1:0]] + tok_ends_q[tok.job.session[1:0]] < seq_t'(PipeTokens));
    if (retire_valid_i && retire_end_i) assume (tok_ends_q[retire_session_i] != '0);
    if (retire_valid_i && !retire_end_i) assume (tok_sbs_q[retire_session_i] != '0);
  end

  // A completion may also be issued while its session is resetting, which
  // the result writer does when RESET meets a completion it has not yet
  // handed to the record writer.
  assign job_done_valid   = retire_valid_i && retire_end_i && (!resetting[retire_session_i] || done_in_reset_i);
  assign job_done.session = SessionW'(retire_session_i);
  assign job_done.job_seq = retired_q[retire_session_i];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumActive; s++) begin
        tok_sbs_q[s]  <= '0;
        tok_ends_q[s] <= '0;
        admits_q[s]   <= '0;
        ends_q[s]     <= '0;
        retired_q[s]  <= '0;
        head_q[s]     <= '0;
        reset_done_prev_q[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < NumActive; s++) begin
        logic here_sb;
        logic here_end;
        logic here_retire;
        here_sb     = sb_fire && (tok.job.session == SessionW'(s));
        here_end    = end_fire && (tok.job.session == SessionW'(s));
        here_retire = retire_valid_i && (retire_session_i == 2'(s));
        tok_sbs_q[s]  <= tok_sbs_q[s] + seq_t'(here_sb) - seq_t'(here_retire && !retire_end_i);
        tok_ends_q[s] <= tok_ends_q[s] + seq_t'(here_end) - seq_t'(here_retire && retire_end_i);
        if (here_end) ends_q[s] <= ends_q[s] + seq_t'(1);
        if (here_retire && retire_end_i) retired_q[s] <= retired_q[s] + seq_t'(1);
        head_q[s]   <= head[s];
        admits_q[s] <= admitted[s];
        reset_done_prev_q[s] <= reset_done[s];
      end
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================

`ifdef PROGRESS
  // With the token stream always ready, a taken grant ends within
  // QuantumBound cycles and a quantum issues all its granted SBs unless it
  // sends the job-end or its session stops issuing on the way. FLUSH_BOUND
  // checks directly that a job that cannot issue (killed, invalid or of a
  // resetting session) sends its job-end within FlushBound cycles, which
  // k-induction at depth 8 does not close, and FLUSH_ORDER proves the
  // lemmas that the bound is counted from.
  localparam int unsigned QuantumBound = 13;
  localparam int unsigned FlushBound   = 33;
  localparam int unsigned AgeW         = 6;

  logic [AgeW-1:0]      quantum_age_q;
  logic [AgeW-1:0]      flush_age_q [NumActive];
  logic                 end_seen_q;
  logic                 stop_seen_q;
  logic                 granted_stop;

  assign granted_stop = !u_dut.runnable[granted_q.session];

  always @(*) begin
    if (!init_q) assume (out_tok_ready_i);
  end

`ifdef FLUSH_ORDER
  // Flush picks of other sessions while a session's flush waits, and the
  // cycles of the flush being served.
  localparam int unsigned FlushService = 4;

  logic [1:0] flush_served_q [NumActive];
  logic [2:0] flush_service_q;
  logic       flush_pick_fire;

  assign flush_pick_fire = (u_dut.u_issue.iss_q == 3'd0) && (u_dut.u_issue.flush_q != '0);

  // active sessions other than s that the round robin reaches before s
  function automatic int flush_ahead(int s, logic [SessionW-1:0] pointer);
    int count;
    count = 0;
    for (int p = 0; p < NumActive; p++) begin
      if (p != s) begin
        if (pointer <= SessionW'(s)) begin
          if ((SessionW'(p) >= pointer) && (p < s)) count++;
        end else begin
          if ((SessionW'(p) >= pointer) || (p < s)) count++;
        end
      end
    end
    return count;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_service_q <= '0;
      for (int s = 0; s < NumActive; s++) flush_served_q[s] <= '0;
    end else begin
      if (flush_pick_fire) flush_service_q <= 3'd1;
      else if (u_dut.u_issue.iss_q != 3'd0 && flush_service_q != '1)
        flush_service_q <= flush_service_q + 3'd1;
      for (int s = 0; s < NumActive; s++) begin
        if (!u_dut.u_issue.flush_q[s] ||
            (flush_pick_fire && (u_dut.u_issue.flush_pick == SessionW'(s))))
          flush_served_q[s] <= '0;
        else if (flush_pick_fire && (flush_served_q[s] != '1))
          flush_served_q[s] <= flush_served_q[s] + 2'd1;
      end
    end
  end
`endif

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      quantum_age_q <= '0;
      end_seen_q    <= 1'b0;
      stop_seen_q   <= 1'b0;
      for (int s = 0; s < NumActive; s++) flush_age_q[s] <= '0;
    end else begin
      if (!outstanding_q || qend_valid) quantum_age_q <= '0;
      else if (quantum_age_q != '1) quantum_age_q <= quantum_age_q + AgeW'(1);
      if (grant_fire) begin
        end_seen_q  <= 1'b0;
        stop_seen_q <= 1'b0;
      end else if (outstanding_q) begin
        if (end_fire) end_seen_q <= 1'b1;
        if (granted_stop) stop_seen_q <= 1'b1;
      end
      for (int s = 0; s < NumActive; s++) begin
        if (!u_dut.flush_cond[s] || (end_fire && (tok.job.session == SessionW'(s))))
          flush_age_q[s] <= '0;
        else if (flush_age_q[s] != '1) flush_age_q[s] <= flush_age_q[s] + AgeW'(1);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      assert (quantum_age_q <= AgeW'(QuantumBound));
      // with the token stream ready a killed SB never waits
      assert (!u_dut.u_issue.qend_early_q);
      if (qend_valid) assert ((qend.count == granted_q.count) || end_seen_q || stop_seen_q);
`ifdef FLUSH_BOUND
      for (int s = 0; s < NumActive; s++) assert (flush_age_q[s] <= AgeW'(FlushBound));
`endif
`ifdef FLUSH_ORDER
      // a waiting flush sees at most NumActive - 1 flushes of other sessions
      // picked before its own, and each flush leaves the issue stage within
      // FlushService cycles of its pick
      for (int s = 0; s < NumActive; s++) begin
        if (u_dut.u_issue.flush_q[s])
          assert (int'(flush_served_q[s]) + flush_ahead(s, u_dut.u_issue.flush_rr_q)
                  <= NumActive - 1);
      end
      if (u_dut.u_issue.iss_flush_q && (u_dut.u_issue.iss_q != 3'd0))
        assert (flush_service_q <= 3'(FlushService));
      // the slot read is repeated at most once, because admissions are at
      // least two cycles apart
      if (u_dut.u_issue.iss_flush_q) begin
        if (u_dut.u_issue.iss_q == 3'd1) assert ((flush_service_q == 3'd1) || (flush_service_q == 3'd2));
        if ((u_dut.u_issue.iss_q == 3'd1) && (flush_service_q == 3'd2))
          assert (u_dut.u_fetch.state_q != 3'd5);
        if (u_dut.u_issue.iss_q == 3'd2) assert ((flush_service_q == 3'd2) || (flush_service_q == 3'd3));
        if (u_dut.u_issue.iss_q == 3'd4) assert ((flush_service_q == 3'd3) || (flush_service_q == 3'd4));
        assert (u_dut.u_issue.iss_q != 3'd3);
      end
      for (int s = NumActive; s < NumSessions; s++) assert (!u_dut.u_issue.flush_q[s]);
      if (u_dut.u_issue.iss_flush_q && (u_dut.u_issue.iss_q != 3'd0))
        assert (u_dut.u_issue.iss_session_q < SessionW'(NumActive));
      if ((u_dut.u_issue.iss_q == 3'd0) && (u_dut.u_issue.flush_q != '0)) assert (!grant_fire);
`endif

      // every issue step of a quantum takes one cycle, the slot read two
      if (outstanding_q) assert (granted_q.count <= QuantumW'(QuantumMax));
      if (!u_dut.u_issue.iss_flush_q) begin
        if ((u_dut.u_issue.iss_q == 3'd1) || (u_dut.u_issue.iss_q == 3'd2))
          assert (u_dut.u_issue.iss_accepted_q == '0);
        if (u_dut.u_issue.iss_q == 3'd1) assert (quantum_age_q <= AgeW'(2));
        if (u_dut.u_issue.iss_q == 3'd2) assert (quantum_age_q <= AgeW'(3));
        if ((u_dut.u_issue.iss_q == 3'd3) || (u_dut.u_issue.iss_q == 3'd4))
          assert (quantum_age_q <= AgeW'(4) + AgeW'(u_dut.u_issue.iss_accepted_q));
      end
      if (u_dut.u_issue.qend_valid_q)
        assert (quantum_age_q <= AgeW'(5) + AgeW'(u_dut.u_issue.qend_q.count));
    end
  end
`endif

  // ==========================================================================
  // Faults of killed jobs
  // ==========================================================================

`ifdef KILLED_FAULT
  // One job, any session and sequence number held from the first cycle, is
  // watched from a kill that covers it until its sequence number is
  // admitted again. No read or record write fault of it may make a kill,
  // whenever it arrives. The engine takes a fault from its fault register,
  // so the fault is watched there. A waiting ABORT may take effect in the
  // cycle of such a fault, and the kill is then the ABORT's own.
  logic [1:0]   watch_session_q;
  seq_t         watch_seq_q;
  logic         watch_killed_q;
  logic         watch_admit;
  logic         watch_cover;
  logic         watch_live;
  logic         watch_fault_q;
  logic         abort_now_q;

  assign watch_admit = (admitted[watch_session_i] != admits_q[watch_session_i]) &&
                       (admits_q[watch_session_i] == watch_seq_i);
  assign watch_cover = kill_valid && (kill.session == SessionW'(watch_session_i)) &&
                       seq_in_range(watch_seq_i, kill.seq_first, kill.seq_last);
  assign watch_live  = (watch_killed_q && !watch_admit) || watch_cover;

  always @(posedge clk_i) begin
    watch_session_q <= watch_session_i;
    watch_seq_q     <= watch_seq_i;
    if (!init_q) assume ((watch_session_i == watch_session_q) && (watch_seq_i == watch_seq_q));
    if (!rst_ni) begin
      watch_killed_q <= 1'b0;
      watch_fault_q  <= 1'b0;
      abort_now_q    <= 1'b0;
    end else begin
      watch_killed_q <= watch_live;
      watch_fault_q  <= u_dut.fault_fire && watch_live && !u_dut.fault_q.completion &&
                        !u_dut.abort_now &&
                        (u_dut.fault_q.session == SessionW'(watch_session_i)) &&
                        (u_dut.fault_q.job_seq == watch_seq_i);
      abort_now_q    <= u_dut.fault_fire && u_dut.abort_now;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      assert (!watch_fault_q || !kill_valid);
      assert (!abort_now_q || !kill_valid || (kill.code == ErrAborted));

      // the engine's slot of the watched job stays killed while it holds it
      if (watch_live && (seq_t'(admitted[watch_session_i] - watch_seq_i - seq_t'(1)) < seq_t'(JobWindow)))
        assert (u_dut.sess_q[watch_session_i].killed[watch_seq_i[JobWindowW-1:0]]);
      // a kill covers admitted jobs without a completion, and every one of
      // them is killed in the cycle the kill leaves
      if (kill_valid) begin
        assert (kill.seq_last == u_dut.sess_q[kill.session].next_seq - seq_t'(1));
        assert (seq_t'(u_dut.sess_q[kill.session].next_seq - kill.seq_first) <= seq_t'(JobWindow));
        assert (seq_t'(u_dut.sess_q[kill.session].next_seq - kill.seq_first) != '0);
      end
    end
  end
`endif

  // ==========================================================================
  // Fetch no longer covered by TAIL
  // ==========================================================================

  // A fetch that has seen, from its start, TAIL of its session at its index
  // or a DOORBELL write of its session with that value in flight is
  // discarded. The monitor takes the session and index from the fetch's own
  // registers, not from the engine's pick.
  logic uncovered_seen_q;

  always @(posedge clk_i) begin
    if (!rst_ni || !u_dut.fetch_busy) begin
      uncovered_seen_q <= 1'b0;
    end else if ((tail[u_dut.fetch_session] == u_dut.u_fetch.head_q) ||
                 (doorbell_valid_i && (SessionW'(doorbell_session_i) == u_dut.fetch_session) &&
                  (doorbell_tail_i == u_dut.u_fetch.head_q))) begin
      uncovered_seen_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // quantum ends: one for every grant taken, of that grant, with at most
      // its SBs
      if (qend_valid) begin
        assert (outstanding_q);
        assert (qend.session == granted_q.session);
        assert (qend.count <= granted_q.count);
      end

      // tokens: SBs and then one job-end for each admitted job, in admission
      // order, of active sessions only
      if (tok_fire) begin
        assert (tok.job.session < SessionW'(NumActive));
        assert (admitted[tok.job.session[1:0]] != ends_q[tok.job.session[1:0]]);
        assert (tok.job.job_seq == ends_q[tok.job.session[1:0]]);
      end

      // a fetch that TAIL stopped covering is neither admitted nor faulted
      if (u_dut.admit_valid || u_dut.fail_valid) assert (!uncovered_seen_q);

      for (int s = 0; s < NumActive; s++) begin
        // HEAD moves only by an admission or to 0 at the end of a reset
        assert ((head[s] == head_q[s]) || (head[s] == head_q[s] + RingIdxW'(1)) || (head[s] == '0));
        // a reset ends only once every admitted job has had its job-end
        if (u_dut.reset_done[s]) assert ((ends_q[s] == admitted[s]) && (tok_ends_q[s] == '0));
        // a session goes idle only with every job completed
        if ((u_dut.sess_q[s].state == SessRunning) && (u_dut.sess_d[s].state == SessIdle))
          assert ((ends_q[s] == admitted[s]) && (retired_q[s] == admitted[s]));
      end

`ifdef DESC_COVER
      // reachability of the proved events
      cover (end_fire && (tok.status == ErrNone));
      cover (end_fire && (tok.status == ErrFlushed));
      cover (qend_valid && (qend.count != '0));
      cover (job_done_valid);
      cover (u_dut.reset_done[0] && (admits_q[0] != '0));
      // a fetch that TAIL stopped covering reaches its admission cycle
      cover ((u_dut.u_fetch.state_q == 3'd5) && uncovered_seen_q && (u_dut.u_fetch.err_q == ErrNone));
      // job slot read held by an admission, on a flush and on a grant
      cover (u_dut.ram_written && (u_dut.u_issue.iss_q == 3'd1) && u_dut.u_issue.iss_flush_q);
      cover (u_dut.ram_written && (u_dut.u_issue.iss_q == 3'd1) && !u_dut.u_issue.iss_flush_q);
`endif

      // ------------------------------------------------------------------------
      // Invariants
      // ------------------------------------------------------------------------
`ifndef SELECT_RACE
      for (int s = NumActive; s < NumSessions; s++) begin
        assert (u_dut.sess_q[s] == '0);
        assert (u_dut.park_count_q[s] == '0);
        assert (!u_dut.rect_q[s] && !u_dut.pend_rect_q[s]);
      end
      for (int s = 0; s < NumActive; s++) begin
        if (reset_done[s]) assert (state[s] == SessResetting);
        if (reset_done_prev_q[s]) assert ((head[s] == '0) && (state[s] == SessIdle));
        assert (u_dut.sess_q[s].next_seq == admitted[s]);
        assert (u_dut.sess_q[s].issue_seq == ends_q[s]);
        assert (tok_sbs_q[s] <= seq_t'(PipeTokens));
        assert (tok_ends_q[s] <= seq_t'(PipeTokens) - tok_sbs_q[s]);
        assert (u_dut.sess_q[s].tokens == TokCountW'(tok_sbs_q[s]) + TokCountW'(tok_ends_q[s]));
        assert (retired_q[s] + tok_ends_q[s] == ends_q[s]);
        assert (seq_t'(admitted[s] - ends_q[s]) <= seq_t'(2));
        assert (seq_t'(admitted[s] - retired_q[s]) <= seq_t'(JobWindow));
        assert (seq_t'(ends_q[s] - retired_q[s]) <= seq_t'(admitted[s] - retired_q[s]));
        if (u_dut.sess_q[s].state != SessResetting) assert (u_dut.sess_q[s].done_seq == retired_q[s]);
        // RECT of the current and the pending job, which changes only while
        // the session has no SB to grant
        if (admitted[s] != ends_q[s])
          assert (u_dut.rect_q[s] == job_params_t'(u_dut.u_job_ram.g_model.mem_q[{SessionW'(s), 2'(ends_q[s])}]).rect);
        if (seq_t'(admitted[s] - ends_q[s]) == seq_t'(2))
          assert (u_dut.pend_rect_q[s]
                  == job_params_t'(u_dut.u_job_ram.g_model.mem_q[{SessionW'(s), 2'(ends_q[s] + seq_t'(1))}]).rect);
        if (u_dut.rect_d[s] != u_dut.rect_q[s]) assert (!u_dut.runnable[s]);
        // an invalid job has no SBs, current or pending
        if (u_dut.sess_q[s].bad && (u_dut.sess_q[s].issue_seq == u_dut.sess_q[s].next_seq - seq_t'(1)))
          assert (u_dut.sess_q[s].sbs_left == '0);
        if (u_dut.sess_q[s].bad && (u_dut.sess_q[s].issue_seq == u_dut.sess_q[s].next_seq - seq_t'(2)))
          assert (u_dut.sess_q[s].pend_total == '0);
        for (int d = 0; d < 2; d++) begin
          if (seq_t'(d) < seq_t'(admitted[s] - ends_q[s])) begin
            assert (job_params_t'(u_dut.u_job_ram.g_model.mem_q[{SessionW'(s), 2'(ends_q[s] + seq_t'(d))}]).session
                    == SessionW'(s));
            assert (job_params_t'(u_dut.u_job_ram.g_model.mem_q[{SessionW'(s), 2'(ends_q[s] + seq_t'(d))}]).job_seq
                    == ends_q[s] + seq_t'(d));
          end
        end
      end
      if (u_dut.fetch_busy) begin
        assert (u_dut.fetch_session < SessionW'(NumActive));
        assert (u_dut.u_fetch.seq_q == u_dut.sess_q[u_dut.fetch_session].next_seq);
        assert (u_dut.u_fetch.head_q == u_dut.sess_q[u_dut.fetch_session].head);
        assert (!u_dut.pick_valid_q && (u_dut.pick_q == u_dut.fetch_session));
        if (uncovered_seen_q) assert (u_dut.u_fetch.discard_q);
        if (!u_dut.u_fetch.discard_q)
          assert (seq_t'(u_dut.sess_q[u_dut.fetch_session].next_seq - u_dut.sess_q[u_dut.fetch_session].issue_seq)
                  <= seq_t'(1));
        if (!u_dut.u_fetch.discard_q)
          assert (seq_t'(u_dut.sess_q[u_dut.fetch_session].next_seq - u_dut.sess_q[u_dut.fetch_session].done_seq)
                  < seq_t'(JobWindow));
      end
      if (u_dut.u_issue.iss_q != 3'd0) assert (u_dut.u_issue.iss_session_q < SessionW'(NumActive));
      if (u_dut.u_issue.out_valid_q) begin
        assert (u_dut.u_issue.out_q.job.session == u_dut.u_issue.iss_session_q);
        assert (u_dut.u_issue.out_q.job.job_seq == u_dut.sess_q[u_dut.u_issue.iss_session_q].issue_seq);
        assert (u_dut.unissued[u_dut.u_issue.iss_session_q]);
        assert ((u_dut.u_issue.iss_q == 3'd3) || (u_dut.u_issue.iss_q == 3'd4));
        assert ((u_dut.u_issue.iss_q == 3'd3) == (u_dut.u_issue.out_q.kind == TokSb));
        if (u_dut.u_issue.iss_q == 3'd3) begin
          assert (!u_dut.u_issue.iss_flush_q && (u_dut.u_issue.iss_count_q != '0) && (u_dut.u_issue.iss_left_q != '0));
          assert (u_dut.u_issue.iss_left_q == u_dut.sess_q[u_dut.u_issue.iss_session_q].sbs_left);
        end
        // a job-end leaves only from a job that cannot issue: one with no SB
        // left, a killed one or one of a resetting session
        if (u_dut.u_issue.iss_q == 3'd4) begin
          if (!u_dut.u_issue.iss_flush_q) assert (u_dut.sess_q[u_dut.u_issue.iss_session_q].sbs_left == '0);
          else
            assert ((u_dut.sess_q[u_dut.u_issue.iss_session_q].sbs_left == '0)
                    || u_dut.sess_q[u_dut.u_issue.iss_session_q].killed[
                         u_dut.sess_q[u_dut.u_issue.iss_session_q].issue_seq[JobWindowW-1:0]]
                    || (u_dut.sess_q[u_dut.u_issue.iss_session_q].state == SessResetting));
          assert (!u_dut.runnable[u_dut.u_issue.iss_session_q]);
        end
      end else begin
        assert ((u_dut.u_issue.iss_q != 3'd3) && (u_dut.u_issue.iss_q != 3'd4));
      end
      if ((u_dut.u_issue.iss_q == 3'd2) && u_dut.unissued[u_dut.u_issue.iss_session_q]) begin
        assert (u_dut.ram_job.session == u_dut.u_issue.iss_session_q);
        assert (u_dut.ram_job.job_seq == u_dut.sess_q[u_dut.u_issue.iss_session_q].issue_seq);
      end
      assert (outstanding_q == (((u_dut.u_issue.iss_q != 3'd0) && !u_dut.u_issue.iss_flush_q && !u_dut.u_issue.qend_early_q)
                                || u_dut.u_issue.qend_valid_q));
      if (u_dut.u_issue.qend_early_q)
        assert ((u_dut.u_issue.iss_q == 3'd3) && u_dut.u_issue.out_valid_q && u_dut.u_issue.out_q.kill && !u_dut.u_issue.iss_flush_q);
      if ((u_dut.u_issue.iss_q != 3'd0) && !u_dut.u_issue.iss_flush_q) begin
        assert (u_dut.u_issue.iss_session_q == granted_q.session);
        assert (u_dut.u_issue.iss_accepted_q <= granted_q.count);
        assert (u_dut.u_issue.iss_count_q <= granted_q.count);
        assert (u_dut.u_issue.iss_accepted_q + u_dut.u_issue.iss_count_q == granted_q.count);
      end
      if (u_dut.u_issue.qend_valid_q) begin
        assert (u_dut.u_issue.qend_q.session == granted_q.session);
        assert (u_dut.u_issue.qend_q.count <= granted_q.count);
      end
      if (u_dut.kill_valid_q) assert (u_dut.kill_q.session < SessionW'(NumActive));
      assert (u_dut.cmd_q.session < SessionW'(NumActive));
      if (!cmd_prev_q) assert (!u_dut.meet_q);
      if (u_dut.meet_q) begin
        assert (u_dut.cmd_valid_q && u_dut.fault_valid_q);
        assert (u_dut.fault_q.session == u_dut.cmd_q.session);
        assert (u_dut.cmd_q.cmd != CmdReset);
      end
      if (u_dut.fault_valid_q) assert (u_dut.fault_q.session < SessionW'(NumActive));
`endif
    end
  end

endmodule
