// ============================================================================
// mme_result_formal.sv : result writer completion proof harness
// ============================================================================

module mme_result_formal
  import mme_pkg::*;
  import mme_ctrl_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        kill_valid_i,
  input  kill_t                       kill_i,
  input  logic [NumSessions-1:0]      fault_pending_i,
  input  logic                        fault_ready_i,
  input  logic                        in_tok_valid_i,
  input  sb_token_t                   in_tok_i,
  input  logic                        in_part_valid_i,
  input  part_result_t                in_part_i,
  input  logic                        wr_req_ready_i,
  input  logic                        wr_dat_ready_i,
  input  logic                        wr_rsp_valid_i,
  input  axi_wr_rsp_t                 wr_rsp_i,
  input  sess_cfg_t [NumSessions-1:0] sess_cfg_i,
  input  logic                        cpl_base_rd_ready_i,
  input  logic [AxiAddrW-6:0]         cpl_base_rd_data_i,
  input  logic [NumSessions-1:0]      sess_resetting_i
);

  // ==========================================================================
  // Device under test
  // ==========================================================================

  // The record writer is cut out by the script, so its outputs (ready, fill
  // slot free, pending writes, write responses) take any value in any cycle.
  logic                in_tok_ready;
  logic                in_part_ready;
  logic                wr_req_valid;
  axi_wr_req_t         wr_req;
  logic                wr_dat_valid;
  axi_wr_dat_t         wr_dat;
  logic                cpl_base_rd_valid;
  logic [SessionW-1:0] cpl_base_rd_session;
  logic                cpl_valid;
  cpl_event_t          cpl;
  logic                retire_valid;
  logic [SessionW-1:0] retire_session;
  logic                job_done_valid;
  job_done_t           job_done;
  logic                perf_sb;

  mme_result u_dut (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .kill_valid_i         (kill_valid_i),
    .kill_i               (kill_i),
    .fault_pending_i      (fault_pending_i),
    .fault_ready_i        (fault_ready_i),
    .in_tok_valid_i       (in_tok_valid_i),
    .in_tok_ready_o       (in_tok_ready),
    .in_tok_i             (in_tok_i),
    .in_part_valid_i      (in_part_valid_i),
    .in_part_ready_o      (in_part_ready),
    .in_part_i            (in_part_i),
    .wr_req_valid_o       (wr_req_valid),
    .wr_req_ready_i       (wr_req_ready_i),
    .wr_req_o             (wr_req),
    .wr_dat_valid_o       (wr_dat_valid),
    .wr_dat_ready_i       (wr_dat_ready_i),
    .wr_dat_o             (wr_dat),
    .wr_rsp_valid_i       (wr_rsp_valid_i),
    .wr_rsp_i             (wr_rsp_i),
    .sess_cfg_i           (sess_cfg_i),
    .cpl_base_rd_valid_o  (cpl_base_rd_valid),
    .cpl_base_rd_ready_i  (cpl_base_rd_ready_i),
    .cpl_base_rd_session_o(cpl_base_rd_session),
    .cpl_base_rd_data_i   (cpl_base_rd_data_i),
    .sess_resetting_i     (sess_resetting_i),
    .cpl_valid_o          (cpl_valid),
    .cpl_o                (cpl),
    .retire_valid_o       (retire_valid),
    .retire_session_o     (retire_session),
    .job_done_valid_o     (job_done_valid),
    .job_done_o           (job_done),
    .perf_sb_o            (perf_sb)
  );

  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    assume (rst_ni == !init_q);
  end

  // ==========================================================================
  // Token bookkeeping
  // ==========================================================================

  // The stage holds one token at a time. A held job-end leaves either with
  // one completion issued or silently, when its session is reset.
  logic                tok_fire;
  logic                held_q;
  logic                held_end_q;
  logic [SessionW-1:0] held_session_q;
  logic [JobSeqW-1:0]  held_seq_q;
  logic                issued_q;

  assign tok_fire = in_tok_valid_i && in_tok_ready;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q           <= 1'b0;
      held_end_q       <= 1'b0;
      held_session_q   <= '0;
      held_seq_q       <= '0;
      issued_q         <= 1'b0;
    end else begin
      if (retire_valid) held_q <= 1'b0;
      if (job_done_valid) issued_q <= 1'b1;
      if (tok_fire) begin
        held_q         <= 1'b1;
        held_end_q     <= (in_tok_i.kind == TokJobEnd);
        held_session_q <= in_tok_i.job.session;
        held_seq_q     <= in_tok_i.job.job_seq;
        issued_q       <= 1'b0;
      end
    end
  end

`ifdef RESET_SILENT
  // A session reset starts with a kill of every job without an issued
  // completion, as the descriptor engine sends it, and ends only once the
  // session has no token left here.
  logic [NumSessions-1:0] resetting_q;

  always @(posedge clk_i) begin
    resetting_q <= sess_resetting_i;
  end

  always @(*) begin
    if (!init_q) begin
      for (int s = 0; s < NumSessions; s++) begin
        if (sess_resetting_i[s] && !resetting_q[s]) begin
          assume (kill_valid_i && (kill_i.session == SessionW'(s)) && (kill_i.code == ErrSessionReset));
          if (held_q && held_end_q && !issued_q && (held_session_q == SessionW'(s)))
            assume ((kill_i.seq_first == held_seq_q) && (kill_i.seq_last == held_seq_q));
        end
        if (!sess_resetting_i[s] && resetting_q[s]) assume (!(held_q && (held_session_q == SessionW'(s))));
      end
      if (in_tok_valid_i) assume (in_tok_i.status <= ErrSessionReset);
      if (kill_valid_i) assume ((kill_i.code >= ErrWindowFault) && (kill_i.code <= ErrSessionReset));
      if (in_tok_valid_i && (in_tok_i.status == ErrSessionReset)) assume (sess_resetting_i[in_tok_i.job.session]);
      if (u_dut.rec_err) assume ((u_dut.rec_err_code == ErrWindowFault) || (u_dut.rec_err_code == ErrWriteError));
      if (kill_valid_i && (kill_i.code == ErrSessionReset))
        assume (sess_resetting_i[kill_i.session] && !resetting_q[kill_i.session]);
    end
  end
`endif

  // ==========================================================================
  // Progress
  // ==========================================================================

`ifdef PROGRESS
  // While a job-end is held, the completion base port is ready, the record
  // writer has no write of the job pending and takes a completion at once,
  // and no fault of the session waits in the AXI port or the descriptor
  // engine. The job-end then leaves within EndBound cycles, with its
  // completion issued unless its session is being reset.
  localparam int unsigned EndBound = 8;
  localparam int unsigned AgeW     = 4;

  logic [AgeW-1:0] end_age_q;
  logic            silent_seen_q;

  always @(*) begin
    if (!init_q && held_q && held_end_q) begin
      assume (cpl_base_rd_ready_i);
      assume (!u_dut.pending);
      assume (u_dut.cpl_req_ready);
      assume (!fault_pending_i[held_session_q]);
      assume (fault_ready_i);
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      end_age_q     <= '0;
      silent_seen_q <= 1'b0;
    end else begin
      if (tok_fire || !(held_q && held_end_q) || retire_valid) begin
        end_age_q     <= '0;
        silent_seen_q <= 1'b0;
      end else begin
        if (end_age_q != '1) end_age_q <= end_age_q + AgeW'(1);
        if (u_dut.end_silent) silent_seen_q <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      assert (end_age_q <= AgeW'(EndBound));
      if (retire_valid && held_end_q) assert (issued_q || silent_seen_q);

      // The wait, the base read and at most three kills keep step with the
      // age. A kill with any code marks the job-end, a second gives it a code
      // and a third can only re-code it to FLUSHED.
      if (held_q && held_end_q && (end_age_q != '0)) assert (!u_dut.fault_wait_q[held_session_q]);
      if (u_dut.tok_state_q == 3'd3) begin
        assert (end_age_q <= AgeW'(3));
        assert (end_age_q == AgeW'(u_dut.end_wait_q));
      end
      if ((u_dut.tok_state_q == 3'd3) || (u_dut.tok_state_q == 3'd4)) begin
        if (end_age_q == '0) assert (u_dut.cpl_rd_pend_q);
        if (end_age_q != '0) assert (!u_dut.cpl_rd_pend_q);
        if (end_age_q == AgeW'(1)) assert (u_dut.cpl_rd_data_q);
        if (end_age_q >= AgeW'(2)) assert (u_dut.cpl_base_ok_q);
      end
      if (u_dut.tok_state_q == 3'd4) begin
        assert ((end_age_q >= AgeW'(4)) && (end_age_q <= AgeW'(7)));
        if (end_age_q >= AgeW'(5)) assert (u_dut.tok_q.kill);
        if (end_age_q >= AgeW'(6)) assert (u_dut.tok_q.status != ErrNone);
        if (end_age_q == AgeW'(7)) assert (u_dut.tok_q.status == ErrFlushed);
      end
      if (held_q && held_end_q && (u_dut.tok_state_q == 3'd0)) assert (end_age_q <= AgeW'(8));
    end
  end
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // one token at a time, each retired once, by its own session
      if (tok_fire) assert (!held_q || retire_valid);
      if (retire_valid) assert (held_q && (retire_session == held_session_q));

      // a completion is issued only for the held job-end, at most once
      if (job_done_valid) begin
        assert (held_q && held_end_q && !issued_q);
        assert ((job_done.session == held_session_q) && (job_done.job_seq == held_seq_q));
      end

`ifdef RESULT_COVER
      // reachability of the proved events
      cover (job_done_valid);
      cover (retire_valid && held_end_q && !issued_q);
`endif

`ifdef RESET_SILENT
      // a completion is never issued for a session that is being reset, and
      // SESSION_RESET never reaches memory
      if (job_done_valid) begin
        assert (!sess_resetting_i[job_done.session]);
        assert (u_dut.end_status != ErrSessionReset);
      end
`endif

`ifdef RESULT_INVARIANTS
      assert (held_q == ((u_dut.tok_state_q != 3'd0) || retire_valid));
      if (u_dut.tok_state_q != 3'd0) begin
        assert (held_q);
        assert (u_dut.tok_q.job.session == held_session_q);
        assert (u_dut.tok_q.job.job_seq == held_seq_q);
        assert (held_end_q == ((u_dut.tok_state_q == 3'd3) || (u_dut.tok_state_q == 3'd4)));
        assert (!issued_q);
      end
      if (retire_valid) assert (u_dut.retire_session_q == held_session_q);
      if (held_q && (u_dut.tok_state_q == 3'd0)) assert (retire_valid);
`endif
    end
  end

endmodule
