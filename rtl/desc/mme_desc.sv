// ============================================================================
// mme_desc.sv : session rings, job admission and kills
// ============================================================================

`include "mme_assert.svh"

module mme_desc
  import mme_pkg::*;
  import mme_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // registers
    input  sess_cfg_t   [NumSessions-1:0]               sess_cfg_i,
    input  logic                                        quiesce_i,
    input  logic        [NumSessions-1:0][RingIdxW-1:0] tail_i,
    input  logic        [NumSessions-1:0][RingIdxW-1:0] cpl_count_i,
    input  logic                                        doorbell_valid_i,
    input  logic        [   SessionW-1:0]               doorbell_session_i,
    input  logic        [   RingIdxW-1:0]               doorbell_tail_i,
    input  logic                                        cmd_valid_i,
    input  sess_cmd_t                                   cmd_i,
    output logic                                        ctx_rd_valid_o,
    output logic        [   SessionW-1:0]               ctx_rd_session_o,
    input  sess_ctx_t                                   ctx_rd_data_i,
    output logic        [NumSessions-1:0][RingIdxW-1:0] head_o,
    output sess_state_e [NumSessions-1:0]               state_o,
    output err_e        [NumSessions-1:0]               error_o,
    output logic        [NumSessions-1:0]               reset_done_o,

    // descriptor fetch
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output axi_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    input  axi_rd_rsp_t rd_rsp_i,

    // scheduler
    output logic   [NumSessions-1:0][QuantumW-1:0] sess_avail_o,
    output logic   [NumSessions-1:0]               sess_rect_o,
    input  logic                                   grant_valid_i,
    output logic                                   grant_ready_o,
    input  grant_t                                 grant_i,
    output logic                                   quantum_end_valid_o,
    output grant_t                                 quantum_end_o,
    output logic   [NumSessions-1:0]               sess_clear_o,

    // faults and kills
    input  logic                         fault_valid_i,
    output logic                         fault_ready_o,
    input  fault_t                       fault_i,
    input  logic       [NumSessions-1:0] fault_pending_i,
    output logic                         kill_valid_o,
    output kill_t                        kill_o,
    output job_slots_t [NumSessions-1:0] killed_o,

    // tokens to the reference cache
    output logic      out_tok_valid_o,
    input  logic      out_tok_ready_i,
    output sb_token_t out_tok_o,

    // result writer
    input  logic                        retire_valid_i,
    input  logic      [   SessionW-1:0] retire_session_i,
    input  logic                        job_done_valid_i,
    input  job_done_t                   job_done_i,
    output logic      [NumSessions-1:0] sess_resetting_o,

    input  logic [NumSessions-1:0] sess_busy_i,
    output logic                   pipe_empty_o
);

  localparam int unsigned JobRamDepth = NumSessions * JobWindow;
  localparam int unsigned JobRamAddrW = $clog2(JobRamDepth);
  localparam int unsigned JobParamsW = $bits(job_params_t);
  localparam int unsigned TotalTokW = TokCountW + SessionW;

  desc_sess_t sess_q[NumSessions];
  desc_sess_t sess_d[NumSessions];

  // RECT of the current and the pending job, beside sbs_left and pend_total
  logic [NumSessions-1:0] rect_q;
  logic [NumSessions-1:0] rect_d;
  logic [NumSessions-1:0] pend_rect_q;
  logic [NumSessions-1:0] pend_rect_d;

  // ==========================================================================
  // Job slots
  // ==========================================================================

  // Only the kill fields of the session are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic job_killed(desc_sess_t sess, logic [JobSeqW-1:0] seq);
    return sess.killed[seq[JobWindowW-1:0]];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A slot holds the last job admitted into it, one of the JobWindow jobs
  // before next_seq.
  function automatic logic slot_holds(logic [JobSeqW-1:0] next_seq, logic [JobSeqW-1:0] seq);
    logic [JobSeqW-1:0] distance;
    distance = next_seq - seq - JobSeqW'(1);
    return distance < JobSeqW'(JobWindow);
  endfunction

  // jobs admitted since the job in a slot
  function automatic logic [JobWindowW-1:0] slot_age(logic [JobSeqW-1:0] next_seq, int slot);
    return next_seq[JobWindowW-1:0] - JobWindowW'(slot) - JobWindowW'(1);
  endfunction

  // slots of the jobs from first to the last admitted one
  function automatic logic [JobWindow-1:0] kill_slots(logic [JobSeqW-1:0] next_seq,
                                                      logic [JobSeqW-1:0] first);
    logic [  JobSeqW-1:0] span;
    logic [JobWindow-1:0] slots;
    span = next_seq - first;
    for (int i = 0; i < JobWindow; i++) begin
      slots[i] = JobSeqW'(slot_age(next_seq, i)) < span;
    end
    return slots;
  endfunction

  // ==========================================================================
  // Command and fault registers
  // ==========================================================================

  // A command takes effect one cycle after it arrives, from a register of its
  // own, so the order against a fault of its session is settled at flops. A
  // fault of the session that is in the fault register, or is taken into it
  // in the arrival cycle, meets the command and waits for that cycle. An
  // ABORT then goes first only when its first job is older than the fault's,
  // and a RESUME never goes first. A command that does not go first is held
  // one cycle while the fault is taken. A RESET always goes first (R10).
  //
  // An ABORT or RESUME that would act while the AXI port still holds a fault
  // of its session waits in the session's queue instead, and later commands
  // of the session join it. A waiting ABORT takes effect in the cycle the
  // last fault of the session is taken without a kill, and other waiting
  // commands are put back into the command register once the port and the
  // fault register hold no fault of the session.
  //
  // The registers give at least four cycles between commands, so a held
  // command is never overrun.
  //
  // A completion write fault needs no slot lookup and is taken at once when
  // the register is empty. The write response that raises it also lets the
  // result writer issue the next job's completion three cycles later, and
  // the kill that flushes that job must reach the result writer first.
  logic                             cmd_valid_q;
  sess_cmd_t                        cmd_q;
  logic                             cmd_inj_q;
  logic      [NumSessions-1:0][1:0] park_count_q;
  logic      [NumSessions-1:0][1:0] park_count_d;
  logic      [NumSessions-1:0]      park_resume_q;
  logic      [NumSessions-1:0]      park_resume_d;
  logic      [NumSessions-1:0]      park_abort;
  logic      [NumSessions-1:0]      park_three;
  logic      [NumSessions-1:0]      park_due;
  logic                             cmd_queue;
  logic                             cmd_park;
  logic                             inject;
  logic      [   SessionW-1:0]      inject_session;
  logic                             meet_q;
  logic      [            1:0]      first_q;
  logic                             meet_reg;
  logic                             meet_port;
  logic                             meet_d;
  logic      [            1:0]      first_d;
  logic                             arrive_wait;
  logic                             direct_wait;
  logic      [            1:0]      cmd_take_choice;
  logic      [            1:0]      fault_fire_choice;
  logic                             cmd_take;
  logic                             fault_valid_q;
  fault_t                           fault_q;
  logic                             fault_fire;
  logic                             fault_fire_any;
  logic                             direct_fire;
  logic      [NumSessions-1:0]      fault_wait;

  assign arrive_wait = cmd_valid_i && cmd_i.session == fault_q.session;
  assign direct_wait = cmd_valid_q || (cmd_valid_i && cmd_i.session == fault_i.session);

  // one choice without and one with a completion in this cycle
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      cmd_take_choice[c]   = cmd_valid_q && !(meet_q && first_q[c]);
      fault_fire_choice[c] = fault_valid_q && !arrive_wait && !cmd_take_choice[c];
    end
  end

  assign fault_fire_any = fault_fire_choice[0] || fault_fire_choice[1];
  assign fault_ready_o  = !fault_valid_q || (fault_fire_choice[0] && fault_fire_choice[1]);
  assign direct_fire    = fault_valid_i && fault_i.completion && !fault_valid_q && !direct_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_q       <= '0;
    end else if (fault_ready_o) begin
      fault_valid_q <= fault_valid_i && !direct_fire;
      if (fault_valid_i) begin
        fault_q <= fault_i;
      end
    end else if (fault_fire) begin
      fault_valid_q <= 1'b0;
    end
  end

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      fault_wait[s] = fault_valid_q && fault_q.session == SessionW'(s);
    end
  end

  // ==========================================================================
  // Session status
  // ==========================================================================

  logic [NumSessions-1:0] unissued;
  logic [NumSessions-1:0] issue_blocked;
  logic [NumSessions-1:0] flush_cond;
  logic [NumSessions-1:0] runnable;
  logic [NumSessions-1:0] need_fetch;

  // A fetch waits while the AXI port or the fault register holds a fault of
  // the session. A write fault reported after its job's completion then still
  // finds the job in its slot, because the next job of that slot is not yet
  // admitted. A descriptor fetch fault halts without a kill, so a HALTED
  // session's older jobs stay runnable.
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      unissued[s] = (sess_q[s].issue_seq != sess_q[s].next_seq);
      issue_blocked[s] = job_killed(sess_q[s], sess_q[s].issue_seq) ||
          (sess_q[s].bad && sess_q[s].issue_seq == sess_q[s].next_seq - JobSeqW'(1));
      flush_cond[s] = unissued[s] && (sess_q[s].state == SessResetting || issue_blocked[s]);
      runnable[s]      = (sess_q[s].state == SessRunning || sess_q[s].state == SessHalted) &&
                         unissued[s] && !issue_blocked[s] && (sess_q[s].sbs_left != '0);
      need_fetch[s]    = (sess_q[s].state == SessRunning) && !quiesce_i && !sess_q[s].bad &&
                         (sess_q[s].head != tail_i[s]) && !fault_pending_i[s] && !fault_wait[s] &&
                         park_count_q[s] == '0 &&
                         (JobSeqW'(sess_q[s].next_seq - sess_q[s].issue_seq) < JobSeqW'(2)) &&
                         (JobSeqW'(sess_q[s].next_seq - sess_q[s].done_seq) < JobSeqW'(JobWindow));
    end
  end

  // ==========================================================================
  // Job parameter storage
  // ==========================================================================

  logic                          admit_valid;
  job_params_t                   admit_job;
  logic                          admit_bad;
  logic        [     SbIdxW-1:0] admit_total;
  logic                          ram_re;
  logic        [JobRamAddrW-1:0] ram_raddr;
  logic        [JobRamAddrW-1:0] ram_waddr;
  logic                          ram_written;
  logic        [ JobParamsW-1:0] ram_rdata;
  job_params_t                   ram_job;

  mme_ram_1r1w #(
      .Depth(JobRamDepth),
      .Width(JobParamsW)
  ) u_job_ram (
      .clk_i  (clk_i),
      .we_i   (admit_valid),
      .waddr_i(ram_waddr),
      .wdata_i(admit_job),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  assign ram_waddr   = {admit_job.session, admit_job.job_seq[JobWindowW-1:0]};
  assign ram_written = admit_valid && ram_waddr == ram_raddr;
  assign ram_job     = job_params_t'(ram_rdata);

  // ==========================================================================
  // Descriptor fetch
  // ==========================================================================

  logic [NumSessions-1:0] need_q;
  logic [   SessionW-1:0] rr_q;
  logic                   pick_valid_q;
  logic [   SessionW-1:0] pick_q;
  logic [   SessionW-1:0] rr_pick;
  logic                   fetch_start;
  logic                   fetch_ready;
  logic                   fetch_busy;
  logic [   SessionW-1:0] fetch_session;
  logic                   fetch_discard;
  logic                   fetch_uncovered;
  logic                   fail_valid;
  logic [   SessionW-1:0] fail_session;
  err_e                   fail_code;

  // round robin from the pointer
  always_comb begin
    logic [NumSessions-1:0] upper;
    logic                   found;
    upper   = need_q & ({NumSessions{1'b1}} << rr_q);
    rr_pick = '0;
    found   = 1'b0;
    for (int s = 0; s < NumSessions; s++) begin
      if (!found && upper[s]) begin
        rr_pick = SessionW'(s);
        found   = 1'b1;
      end
    end
    for (int s = 0; s < NumSessions; s++) begin
      if (!found && need_q[s]) begin
        rr_pick = SessionW'(s);
        found   = 1'b1;
      end
    end
  end

  assign fetch_start = pick_valid_q && fetch_ready && need_fetch[pick_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q       <= '0;
      rr_q         <= '0;
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
    end else begin
      need_q <= need_fetch;
      if (pick_valid_q) begin
        pick_valid_q <= 1'b0;
        if (fetch_start) begin
          rr_q <= pick_q + SessionW'(1);
        end
      end else if (fetch_ready && need_q != '0) begin
        pick_valid_q <= 1'b1;
        pick_q       <= rr_pick;
      end
    end
  end

  // The fetch's own fault (it carries next_seq) halts the session through the
  // read response, so only other faults discard the fetch.
  assign fetch_discard = fetch_busy && (sess_q[fetch_session].state != SessRunning ||
                                        (cmd_valid_q && cmd_q.session == fetch_session) ||
                                        (fault_fire_any && fault_q.session == fetch_session &&
                                         fault_q.job_seq != sess_q[fetch_session].next_seq) ||
                                        (direct_fire && fault_i.session == fetch_session));

  // TAIL at the fetched index, or a DOORBELL write landing there by the end
  // of the next cycle. The compare uses pick_q to stay off the fetch's
  // session register.
  assign fetch_uncovered = (tail_i[pick_q] == sess_q[pick_q].head) ||
                           (doorbell_valid_i && doorbell_session_i == pick_q &&
                            doorbell_tail_i == sess_q[pick_q].head);

  mme_desc_fetch u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_valid_i    (fetch_start),
      .start_ready_o    (fetch_ready),
      .start_session_i  (pick_q),
      .start_head_i     (sess_q[pick_q].head),
      .start_seq_i      (sess_q[pick_q].next_seq),
      .start_ring_log2_i(sess_cfg_i[pick_q].ring_log2),
      .discard_i        (fetch_discard),
      .uncovered_i      (fetch_uncovered),
      .busy_o           (fetch_busy),
      .session_o        (fetch_session),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_req_o         (rd_req_o),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_i         (rd_rsp_i),
      .ctx_rd_valid_o   (ctx_rd_valid_o),
      .ctx_rd_session_o (ctx_rd_session_o),
      .ctx_rd_data_i    (ctx_rd_data_i),
      .admit_valid_o    (admit_valid),
      .admit_job_o      (admit_job),
      .admit_bad_o      (admit_bad),
      .admit_total_o    (admit_total),
      .fail_valid_o     (fail_valid),
      .fail_session_o   (fail_session),
      .fail_code_o      (fail_code)
  );

  // ==========================================================================
  // Commands and faults
  // ==========================================================================

  desc_sess_t                 cmd_sess;
  desc_sess_t                 fault_sess;
  desc_sess_t                 direct_sess;
  desc_sess_t                 kill_sess;
  logic       [ SessionW-1:0] fault_session;
  logic       [ SessionW-1:0] kill_session;
  logic       [          1:0] cmd_abort_choice;
  logic                       cmd_abort;
  logic                       cmd_reset;
  logic                       cmd_resume;
  logic                       fault_ignore;
  logic                       fault_held;
  logic                       fault_killed;
  logic                       direct_ignore;
  logic       [          1:0] fault_halt_choice;
  logic       [          1:0] abort_now_choice;
  logic                       abort_now;
  logic       [          1:0] kill_valid_choice;
  kill_t      [          1:0] kill_choice;
  logic       [JobWindow-1:0] cover_choice      [2];
  err_e       [JobWindow-1:0] code_choice       [2];
  logic                       done_now;
  logic                       fault_halt;
  logic       [JobWindow-1:0] kill_cover;
  err_e       [JobWindow-1:0] kill_codes;
  logic                       kill_valid_d;
  kill_t                      kill_d;
  logic                       kill_valid_q;
  kill_t                      kill_q;

  assign cmd_sess = sess_q[cmd_q.session];
  assign fault_sess = sess_q[fault_q.session];
  assign direct_sess = sess_q[fault_i.session];
  assign fault_session = fault_valid_q ? fault_q.session : fault_i.session;
  assign kill_session = cmd_valid_q ? cmd_q.session : fault_session;
  assign kill_sess = sess_q[kill_session];

  // A command of a session with waiting commands joins them. A command that
  // would act waits while the port holds a fault of its session, or the
  // fault register holds one that did not meet it, which was taken from the
  // port while the command was held. A command put back from waiting never
  // waits again, so faults raised after that point are taken after it.
  assign cmd_queue = cmd_valid_q && !cmd_inj_q && cmd_q.cmd != CmdReset &&
                     park_count_q[cmd_q.session] != '0;
  assign cmd_park  = cmd_valid_q && !cmd_inj_q && park_count_q[cmd_q.session] == '0 &&
                     (fault_pending_i[cmd_q.session] ||
                      (!meet_q && fault_valid_q && fault_q.session == cmd_q.session)) &&
                     ((cmd_q.cmd == CmdAbort && cmd_sess.state == SessRunning) ||
                      (cmd_q.cmd == CmdResume && cmd_sess.state == SessHalted));

  // RESET is never held and a RESUME is held in both choices, so only ABORT
  // has two.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      cmd_abort_choice[c] = cmd_take_choice[c] && cmd_q.cmd == CmdAbort &&
                            cmd_sess.state == SessRunning && !cmd_park && !cmd_queue;
    end
  end

  assign cmd_reset = cmd_valid_q && cmd_q.cmd == CmdReset && cmd_sess.state != SessResetting;
  assign cmd_resume = cmd_take && cmd_q.cmd == CmdResume && cmd_sess.state == SessHalted &&
                      !cmd_park && !cmd_queue;

  // A fault of a killed job, a read fault of a job whose completion has been
  // issued, and a fault of a job no longer in its slot change nothing. The
  // fetch of the next descriptor carries next_seq, which no slot holds, and
  // its fault is taken from the read response instead.
  assign fault_ignore = fault_sess.state == SessIdle || fault_sess.state == SessResetting;
  assign fault_held = slot_holds(fault_sess.next_seq, fault_q.job_seq);
  assign fault_killed = fault_held && job_killed(fault_sess, fault_q.job_seq);
  assign direct_ignore = direct_sess.state == SessIdle || direct_sess.state == SessResetting;

  // Every kill is worked out twice, without and with a completion of the
  // session's oldest job in this cycle, because that completion counts as
  // issued. The completion notice arrives late from the result writer, so it
  // only picks one of the two at the registers.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [JobSeqW-1:0] cmd_done;
      logic [JobSeqW-1:0] fault_done;
      logic [JobSeqW-1:0] direct_done;
      logic               fault_live;
      logic               fault_late;
      logic               fault_behind;
      logic               direct_late;

      cmd_done    = cmd_sess.done_seq + JobSeqW'(c);
      fault_done  = fault_sess.done_seq + JobSeqW'(c);
      direct_done = direct_sess.done_seq + JobSeqW'(c);

      // A read or write fault of a job younger than a waiting ABORT's first
      // job goes after the ABORT, which kills its job, so it is dropped.
      // verilog_format: off
      fault_behind = park_abort[fault_q.session] && fault_sess.state == SessRunning &&
                     !fault_q.completion &&
                     fault_q.job_seq != fault_done &&
                     seq_in_range(fault_q.job_seq, fault_done, fault_sess.next_seq - JobSeqW'(1));
      fault_live = fault_fire_choice[c] && !fault_ignore && !fault_q.completion && !fault_killed &&
                   !fault_behind && fault_done != fault_sess.next_seq &&
                   seq_in_range(fault_q.job_seq, fault_done, fault_sess.next_seq - JobSeqW'(1));
      // verilog_format: on
      // A completion write fault halts the session and flushes the later
      // jobs, also for a killed job. A record or averaged write fault that
      // reaches the engine after its job's completion does the same unless
      // the job was killed, and the job's own completion already carries the
      // code.
      fault_late = fault_fire_choice[c] && !fault_ignore && !fault_live && !fault_behind &&
                   (fault_q.completion || (fault_q.write && fault_held && !fault_killed));
      direct_late = direct_fire && !direct_ignore;
      fault_halt_choice[c] = fault_live || fault_late || direct_late;

      // A waiting ABORT takes effect with the last fault of its session that
      // makes no kill, so its kill reaches the result writer before the hold
      // of the session's job-ends can end.
      abort_now_choice[c] = fault_fire_choice[c] && park_abort[fault_q.session] &&
                            fault_sess.state == SessRunning &&
                            !fault_pending_i[fault_q.session] && !fault_live && !fault_late;

      kill_valid_choice[c] = 1'b0;
      kill_choice[c]       = '0;
      if (cmd_abort_choice[c] || cmd_reset) begin
        kill_valid_choice[c]     = (cmd_done != cmd_sess.next_seq);
        kill_choice[c].session   = cmd_q.session;
        kill_choice[c].seq_first = cmd_done;
        kill_choice[c].seq_last  = cmd_sess.next_seq - JobSeqW'(1);
        kill_choice[c].code      = cmd_reset ? ErrSessionReset : ErrAborted;
      end else if (fault_live) begin
        kill_valid_choice[c]     = 1'b1;
        kill_choice[c].session   = fault_q.session;
        kill_choice[c].seq_first = fault_q.job_seq;
        kill_choice[c].seq_last  = fault_sess.next_seq - JobSeqW'(1);
        kill_choice[c].code      = fault_q.code;
      end else if (fault_late) begin
        kill_valid_choice[c]     = (fault_done != fault_sess.next_seq);
        kill_choice[c].session   = fault_q.session;
        kill_choice[c].seq_first = fault_done;
        kill_choice[c].seq_last  = fault_sess.next_seq - JobSeqW'(1);
        kill_choice[c].code      = ErrFlushed;
      end else if (abort_now_choice[c]) begin
        kill_valid_choice[c]     = (fault_done != fault_sess.next_seq);
        kill_choice[c].session   = fault_q.session;
        kill_choice[c].seq_first = fault_done;
        kill_choice[c].seq_last  = fault_sess.next_seq - JobSeqW'(1);
        kill_choice[c].code      = ErrAborted;
      end else if (direct_late) begin
        kill_valid_choice[c]     = (direct_done != direct_sess.next_seq);
        kill_choice[c].session   = fault_i.session;
        kill_choice[c].seq_first = direct_done;
        kill_choice[c].seq_last  = direct_sess.next_seq - JobSeqW'(1);
        kill_choice[c].code      = ErrFlushed;
      end

      // job slots the kill reaches and the code each takes, from the slot's
      // own code when an earlier kill reached it
      cover_choice[c] = kill_slots(kill_sess.next_seq, kill_choice[c].seq_first) &
          {JobWindow{kill_valid_choice[c]}};
      for (int i = 0; i < JobWindow; i++) begin
        code_choice[c][i] = killed_status(
          kill_sess.killed[i] ? kill_sess.kill_code[i] : ErrNone,
          kill_sess.next_seq - JobSeqW'(slot_age(
            kill_sess.next_seq, i
          )) - JobSeqW'(1),
          kill_choice[c]
        );
      end
    end
  end

  assign done_now     = job_done_valid_i && job_done_i.session == kill_session;
  assign kill_valid_d = kill_valid_choice[done_now];
  assign kill_d       = kill_choice[done_now];
  assign kill_cover   = cover_choice[done_now];
  assign kill_codes   = code_choice[done_now];
  assign fault_halt   = fault_halt_choice[done_now];
  assign cmd_take     = cmd_take_choice[done_now];
  assign abort_now    = abort_now_choice[done_now];
  assign cmd_abort    = cmd_abort_choice[done_now];
  assign fault_fire   = fault_fire_choice[done_now];

  // ==========================================================================
  // Order of a command and a fault that meet
  // ==========================================================================

  // The fault goes first unless its job is one that the ABORT, given one
  // cycle later, kills after its own first job. That first job is worked out
  // for no, one and two completions of the session by then.
  always_comb begin
    logic [JobSeqW-1:0] meet_seq;
    logic [JobSeqW-1:0] meet_done;
    logic [JobSeqW-1:0] meet_next;
    logic [JobSeqW-1:0] offset;
    logic [JobSeqW-1:0] span;
    logic [        2:0] younger;
    logic               arrive_done;

    meet_reg  = fault_valid_q && fault_q.session == cmd_i.session;
    meet_port = !meet_reg && fault_valid_i && fault_i.session == cmd_i.session && fault_ready_o;
    meet_d    = cmd_valid_i && cmd_i.cmd != CmdReset && (meet_reg || meet_port);

    meet_seq  = meet_reg ? fault_q.job_seq : fault_i.job_seq;
    meet_done = meet_reg ? fault_sess.done_seq : direct_sess.done_seq;
    meet_next = meet_reg ? fault_sess.next_seq : direct_sess.next_seq;
    offset    = meet_seq - meet_done;
    span      = meet_next - meet_done;
    for (int b = 0; b < 3; b++) begin
      younger[b] = offset > JobSeqW'(b) && offset < span;
    end

    arrive_done = job_done_valid_i && job_done_i.session == cmd_i.session;
    for (int c = 0; c < 2; c++) begin
      first_d[c] = cmd_i.cmd != CmdAbort || !younger[int'(arrive_done)+c];
    end
  end

  // waiting commands go back into the register, lowest session first
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      park_abort[s] = park_count_q[s] != '0 && !park_resume_q[s];
      park_three[s] = park_count_q[s] == 2'd3;
      park_due[s] = park_count_q[s] != '0 && !fault_pending_i[s] && !fault_wait[s] &&
                    !(cmd_valid_q && cmd_q.session == SessionW'(s));
    end
    inject_session = '0;
    for (int s = NumSessions - 1; s >= 0; s--) begin
      if (park_due[s]) begin
        inject_session = SessionW'(s);
      end
    end
  end

  assign inject = park_due != '0 && !cmd_valid_i && (!cmd_valid_q || cmd_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '{cmd: CmdNone, default: '0};
      cmd_inj_q   <= 1'b0;
      meet_q      <= 1'b0;
      first_q     <= '0;
    end else if (inject) begin
      cmd_valid_q <= 1'b1;
      cmd_q.session <= inject_session;
      cmd_q.cmd <= park_resume_q[inject_session] ? CmdResume : CmdAbort;
      cmd_inj_q <= 1'b1;
      meet_q <= 1'b0;
    end else if (!cmd_valid_q || cmd_take) begin
      cmd_valid_q <= cmd_valid_i;
      cmd_q       <= cmd_i;
      cmd_inj_q   <= 1'b0;
      meet_q      <= meet_d;
      first_q     <= first_d;
    end else begin
      meet_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_valid_q <= 1'b0;
      kill_q       <= '0;
    end else begin
      kill_valid_q <= kill_valid_d;
      kill_q       <= kill_d;
    end
  end

  assign kill_valid_o = kill_valid_q;
  assign kill_o       = kill_q;

  // ==========================================================================
  // Token issue
  // ==========================================================================

  logic                      out_valid;
  sb_token_t                 out_tok;
  logic       [SessionW-1:0] iss_session;
  desc_sess_t                iss_sess;
  logic                      iss_idle;
  logic                      tok_fire;
  logic                      sb_fire;
  logic                      jobend_fire;
  logic       [  SbColW-1:0] next_x;
  logic       [  SbRowW-1:0] next_y;

  assign iss_sess  = sess_q[iss_session];
  assign ram_raddr = {iss_session, iss_sess.issue_seq[JobWindowW-1:0]};

  mme_desc_issue u_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .grant_valid_i      (grant_valid_i),
      .grant_ready_o      (grant_ready_o),
      .grant_i            (grant_i),
      .quantum_end_valid_o(quantum_end_valid_o),
      .quantum_end_o      (quantum_end_o),
      .flush_i            (flush_cond),
      .runnable_i         (runnable),
      .session_o          (iss_session),
      .sess_i             (iss_sess),
      .job_read_o         (ram_re),
      .job_written_i      (ram_written),
      .job_i              (ram_job),
      .kill_valid_i       (kill_valid_q),
      .kill_i             (kill_q),
      .out_tok_valid_o    (out_valid),
      .out_tok_ready_i    (out_tok_ready_i),
      .out_tok_o          (out_tok),
      .next_x_o           (next_x),
      .next_y_o           (next_y),
      .idle_o             (iss_idle)
  );

  assign tok_fire        = out_valid && out_tok_ready_i;
  assign sb_fire         = tok_fire && out_tok.kind == TokSb;
  assign jobend_fire     = tok_fire && out_tok.kind == TokJobEnd;

  assign out_tok_valid_o = out_valid;
  assign out_tok_o       = out_tok;

  // ==========================================================================
  // Session state
  // ==========================================================================

  logic [NumSessions-1:0] reset_done;
  logic [NumSessions-1:0] reset_done_q;
  logic [NumSessions-1:0] reset_start;
  logic [NumSessions-1:0] running_state;
  logic [NumSessions-1:0] cmd_here;

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      logic here_cmd;
      logic here_fault;
      logic here_direct;
      logic here_admit;
      logic here_token;
      logic here_fetch;
      logic pending_next;

      here_cmd = cmd_valid_q && cmd_q.session == SessionW'(s);
      here_fault = fault_fire_any && fault_q.session == SessionW'(s);
      here_direct = direct_fire && fault_i.session == SessionW'(s);
      here_admit = admit_valid && admit_job.session == SessionW'(s);
      here_token = out_valid && out_tok.job.session == SessionW'(s);
      here_fetch = fetch_busy && fetch_session == SessionW'(s);
      pending_next = (JobSeqW'(sess_q[s].next_seq - sess_q[s].issue_seq) == JobSeqW'(2));

      sess_d[s] = sess_q[s];
      rect_d[s] = rect_q[s];
      pend_rect_d[s] = pend_rect_q[s];
      reset_done[s] = 1'b0;
      reset_start[s] = here_cmd && cmd_reset;
      park_count_d[s] = park_count_q[s];
      park_resume_d[s] = park_resume_q[s];

      // tokens in flight
      sess_d[s].tokens = sess_q[s].tokens +
                         TokCountW'(tok_fire && here_token) -
                         TokCountW'(retire_valid_i && retire_session_i == SessionW'(s));

      // completions issued
      if (job_done_valid_i && job_done_i.session == SessionW'(s)) begin
        sess_d[s].done_seq = sess_q[s].done_seq + JobSeqW'(1);
      end

      // raster position
      if (sb_fire && here_token) begin
        sess_d[s].pos_x     = next_x;
        sess_d[s].pos_y     = next_y;
        sess_d[s].pos_index = out_tok.sb_index + SbIdxW'(1);
        sess_d[s].sbs_left  = sess_q[s].sbs_left - SbIdxW'(1);
      end

      // job-end issued
      if (jobend_fire && here_token) begin
        sess_d[s].issue_seq = sess_q[s].issue_seq + JobSeqW'(1);
        sess_d[s].pos_x     = '0;
        sess_d[s].pos_y     = '0;
        sess_d[s].pos_index = '0;
        sess_d[s].sbs_left  = pending_next ? sess_q[s].pend_total : '0;
        rect_d[s]           = pending_next && pend_rect_q[s];
        if (out_tok.status == ErrBadDescriptor && sess_q[s].state == SessRunning) begin
          sess_d[s].state = SessHalted;
          sess_d[s].error = ErrBadDescriptor;
        end
      end

      // admission
      if (here_admit && sess_q[s].state == SessRunning && !here_cmd && !here_fault &&
          !here_direct) begin
        sess_d[s].head                                       = sess_q[s].head + RingIdxW'(1);
        sess_d[s].next_seq                                   = sess_q[s].next_seq + JobSeqW'(1);
        sess_d[s].bad                                        = admit_bad;
        sess_d[s].killed[sess_q[s].next_seq[JobWindowW-1:0]] = 1'b0;
        if (sess_d[s].issue_seq == sess_q[s].next_seq) begin
          sess_d[s].sbs_left = admit_total;
          rect_d[s]          = admit_job.rect;
        end else begin
          sess_d[s].pend_total = admit_total;
          pend_rect_d[s]       = admit_job.rect;
        end
      end

      // descriptor fetch fault
      if (fail_valid && fail_session == SessionW'(s) && sess_d[s].state == SessRunning) begin
        sess_d[s].state = SessHalted;
        sess_d[s].error = fail_code;
      end

      // faults
      if ((here_fault || here_direct) && fault_halt) begin
        if (sess_d[s].state == SessRunning) begin
          sess_d[s].state = SessHalted;
          sess_d[s].error = here_direct ? fault_i.code : fault_q.code;
        end
      end

      // commands
      if ((here_cmd && cmd_abort) || (here_fault && abort_now)) begin
        sess_d[s].state = SessHalted;
        sess_d[s].error = ErrAborted;
      end
      if (here_cmd && cmd_reset) begin
        sess_d[s].state = SessResetting;
      end
      if (here_cmd && cmd_resume) begin
        sess_d[s].state = SessRunning;
        sess_d[s].bad   = 1'b0;
      end

      // killed job slots, each with the code its job-end takes
      if (kill_session == SessionW'(s)) begin
        for (int i = 0; i < JobWindow; i++) begin
          if (kill_cover[i]) begin
            sess_d[s].killed[i]    = 1'b1;
            sess_d[s].kill_code[i] = kill_codes[i];
          end
        end
      end

      // ring state
      unique case (sess_q[s].state)
        SessIdle: begin
          if (!here_cmd && sess_q[s].head != tail_i[s]) begin
            sess_d[s].state = SessRunning;
          end
        end
        SessRunning: begin
          // A fault of the last job can still be on its way after its
          // completion is counted, so it must find the session RUNNING.
          if (sess_d[s].state == SessRunning && !here_admit && !here_fetch &&
              sess_q[s].head == tail_i[s] && cpl_count_i[s] == sess_q[s].head &&
              sess_q[s].done_seq == sess_q[s].next_seq && !fault_pending_i[s] &&
              !fault_wait[s] && park_count_q[s] == '0) begin
            sess_d[s].state = SessIdle;
          end
        end
        // RESETTING ends with the reset-done pulse, at the edge at which the
        // registers clear TAIL and CPL_COUNT.
        SessResetting: begin
          if (!reset_done_q[s] && !unissued[s] && sess_q[s].tokens == '0 && !here_fetch &&
              !here_token && !sess_busy_i[s] && !fault_wait[s]) begin
            reset_done[s] = 1'b1;
          end
          if (reset_done_q[s]) begin
            sess_d[s].state     = SessIdle;
            sess_d[s].error     = ErrNone;
            sess_d[s].head      = '0;
            sess_d[s].issue_seq = sess_q[s].next_seq;
            sess_d[s].done_seq  = sess_q[s].next_seq;
            sess_d[s].bad       = 1'b0;
            sess_d[s].pos_x     = '0;
            sess_d[s].pos_y     = '0;
            sess_d[s].pos_index = '0;
            sess_d[s].sbs_left  = '0;
            rect_d[s]           = 1'b0;
            pend_rect_d[s]      = 1'b0;
          end
        end
        default: begin
        end
      endcase

      // Waiting commands alternate in kind. A repeated kind acts as one, and
      // ABORT, RESUME, ABORT acts as one ABORT, so at most three wait.
      if (here_cmd && cmd_take && cmd_park) begin
        park_count_d[s]  = 2'd1;
        park_resume_d[s] = cmd_q.cmd == CmdResume;
      end
      if (here_cmd && cmd_take && cmd_queue &&
          (cmd_q.cmd == CmdResume) != (park_resume_q[s] ^ (park_count_q[s] == 2'd2))) begin
        unique case (park_count_q[s])
          2'd1:    park_count_d[s] = 2'd2;
          2'd2:    park_count_d[s] = park_resume_q[s] ? 2'd3 : 2'd1;
          default: park_count_d[s] = 2'd2;
        endcase
      end

      // The first waiting command leaves when it is put back or, for an
      // ABORT, when it takes effect or a fault that went first halted the
      // session.
      if ((inject && inject_session == SessionW'(s)) || (here_fault && abort_now) ||
          (park_count_d[s] != '0 && !park_resume_d[s] && sess_q[s].state == SessRunning &&
           sess_d[s].state != SessRunning)) begin
        park_count_d[s]  = park_count_d[s] - 2'd1;
        park_resume_d[s] = !park_resume_d[s];
      end
      if (here_cmd && cmd_reset) begin
        park_count_d[s] = '0;
      end
    end
  end

  // ==========================================================================
  // Session registers and status outputs
  // ==========================================================================

  logic [NumSessions-1:0]               clear_q;
  logic [NumSessions-1:0][QuantumW-1:0] avail_q;
  logic [NumSessions-1:0]               sess_rect_q;
  logic [NumSessions-1:0]               avail_nonzero;
  logic [  TotalTokW-1:0]               total_q;
  logic                                 empty_d;
  logic                                 empty_q;

  // A fault or a command in its register still counts as work in flight.
  assign empty_d = (total_q == '0) && !fetch_busy && !pick_valid_q && !out_valid && iss_idle &&
                   !fault_valid_q && !cmd_valid_q && park_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        sess_q[s] <= '{
            state: SessIdle,
            error: ErrNone,
            kill_code: '{default: ErrNone},
            default: '0
        };
      end
      reset_done_q  <= '0;
      clear_q       <= '0;
      avail_q       <= '0;
      rect_q        <= '0;
      pend_rect_q   <= '0;
      sess_rect_q   <= '0;
      park_count_q  <= '0;
      park_resume_q <= '0;
      total_q       <= '0;
      empty_q       <= 1'b1;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        sess_q[s] <= sess_d[s];
        if (runnable[s]) begin
          avail_q[s] <= (sess_q[s].sbs_left > SbIdxW'(QuantumMax)) ? QuantumW'(QuantumMax) :
                                                                     QuantumW'(sess_q[s].sbs_left);
        end else begin
          avail_q[s] <= '0;
        end
      end
      rect_q        <= rect_d;
      pend_rect_q   <= pend_rect_d;
      sess_rect_q   <= rect_q;
      reset_done_q  <= reset_done;
      clear_q       <= reset_start;
      park_count_q  <= park_count_d;
      park_resume_q <= park_resume_d;
      total_q       <= total_q + TotalTokW'(tok_fire) - TotalTokW'(retire_valid_i);
      empty_q       <= empty_d;
    end
  end

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      head_o[s]           = sess_q[s].head;
      state_o[s]          = sess_q[s].state;
      error_o[s]          = sess_q[s].error;
      sess_resetting_o[s] = (sess_q[s].state == SessResetting);
      running_state[s]    = (sess_q[s].state == SessRunning);
      cmd_here[s]         = cmd_valid_q && cmd_q.session == SessionW'(s);
      killed_o[s]         = sess_q[s].killed;
    end
  end

  assign reset_done_o = reset_done_q;
  assign sess_clear_o = clear_q;
  assign sess_avail_o = avail_q;
  assign sess_rect_o  = sess_rect_q;
  assign pipe_empty_o = empty_q;

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      avail_nonzero[s] = avail_q[s] != '0;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT(a_retire_counted, retire_valid_i |-> sess_q[retire_session_i].tokens != '0, clk_i,
              rst_ni)
  `MME_ASSERT(a_total_counted, retire_valid_i |-> total_q != '0, clk_i, rst_ni)
  // verilog_format: off
  `MME_ASSERT(a_done_in_order,
              job_done_valid_i && sess_q[job_done_i.session].state != SessResetting |->
              job_done_i.job_seq == sess_q[job_done_i.session].done_seq, clk_i, rst_ni)
  `MME_ASSERT(a_window, admit_valid |->
              JobSeqW'(sess_q[admit_job.session].next_seq - sess_q[admit_job.session].done_seq)
              < JobSeqW'(JobWindow), clk_i, rst_ni)
  // verilog_format: on
  `MME_ASSERT_KNOWN(a_kill_known, kill_valid_o, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_fault_known, fault_valid_q, clk_i, rst_ni)
  `MME_ASSERT(a_fault_held, fault_valid_q && !fault_fire |=> fault_valid_q && $stable(fault_q),
              clk_i, rst_ni)
  `MME_ASSERT(a_fault_waits, fault_valid_q && arrive_wait |-> !fault_fire, clk_i, rst_ni)
  `MME_ASSERT(a_cmd_not_overrun, cmd_valid_i |-> !cmd_valid_q || cmd_take, clk_i, rst_ni)
  `MME_ASSERT(a_meet_held,
              meet_q |-> cmd_valid_q && fault_valid_q && fault_q.session == cmd_q.session, clk_i,
              rst_ni)
  `MME_ASSERT(a_hold_once, cmd_valid_q && !cmd_take |=> cmd_valid_q && !meet_q && $stable(cmd_q),
              clk_i, rst_ni)
  `MME_ASSERT(a_reset_first, meet_q |-> cmd_q.cmd != CmdReset, clk_i, rst_ni)
  `MME_ASSERT(a_inject_free, inject |-> !cmd_valid_i && (!cmd_valid_q || cmd_take), clk_i, rst_ni)
  // a waiting ABORT heads the queue in RUNNING, or behind a RESUME put back
  `MME_ASSERT(a_abort_waits_running, (park_abort & ~running_state & ~cmd_here) == '0, clk_i, rst_ni)
  `MME_ASSERT(a_queue_depth, (park_three & ~park_resume_q) == '0, clk_i, rst_ni)
  // RECT of a session changes only after a cycle without SBs to grant
  // verilog_format: off
  `MME_ASSERT(a_rect_follows_avail,
              ((sess_rect_q ^ $past(sess_rect_q)) & $past(avail_nonzero)) == '0, clk_i, rst_ni)
  // verilog_format: on
  // kill of the event's own session
  `MME_ASSERT(a_kill_session, kill_valid_d |-> kill_d.session == kill_session, clk_i, rst_ni)
  `MME_ASSERT(a_fetch_session_held, fetch_busy |-> !pick_valid_q && pick_q == fetch_session, clk_i,
              rst_ni)
  `MME_ASSERT(a_reset_pulse, (reset_done_q & ~sess_resetting_o) == '0, clk_i, rst_ni)

  // HEAD never passes TAIL, so a fetch while they differ is a fetch below TAIL
  logic [NumSessions-1:0] tail_behind;

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      tail_behind[s] = sess_q[s].state != SessResetting &&
                       RingIdxW'(sess_q[s].head - cpl_count_i[s]) >
                       RingIdxW'(tail_i[s] - cpl_count_i[s]);
    end
  end

  `MME_ASSERT(a_tail_not_behind, tail_behind == '0, clk_i, rst_ni)

endmodule
