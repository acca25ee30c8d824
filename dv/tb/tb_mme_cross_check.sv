// ============================================================================
// tb_mme_cross_check.sv : fault and completion checks across units
// ============================================================================

/* verilator lint_off BLKSEQ */
module tb_mme_cross_check
  import mme_pkg::*;
  import mme_ctrl_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,

  // descriptor engine fault input and fault register
  input logic                         fault_valid_i,
  input logic                         fault_ready_i,
  input fault_t                       fault_i,
  input logic                         fault_held_i,
  input fault_t                       fault_q_i,
  input logic                         fault_taken_i,

  // descriptor engine command queue and descriptor fetch
  input logic       [NumSessions-1:0] fault_pending_i,
  input logic       [NumSessions-1:0] fault_wait_i,
  input logic       [NumSessions-1:0][1:0] park_count_i,
  input logic       [NumSessions-1:0][1:0] park_count_d_i,
  input logic       [NumSessions-1:0] park_resume_i,
  input logic       [NumSessions-1:0] park_resume_d_i,
  input logic                         inject_i,
  input logic       [   SessionW-1:0] inject_session_i,
  input desc_sess_t                   desc_sess_i [NumSessions],
  input logic                         quiesce_i,
  input logic       [NumSessions-1:0][RingIdxW-1:0] tail_i,
  input logic       [NumSessions-1:0] need_fetch_i,

  // completion issue
  input logic                         done_valid_i,
  input job_done_t                    done_i,

  // record writes of the result writer
  input logic                         rec_req_valid_i,
  input logic                         rec_req_ready_i,
  input axi_wr_req_t                  rec_req_i,
  input logic                         rec_rsp_valid_i,
  input axi_wr_rsp_t                  rec_rsp_i,

  // averaged-plane writes of the source unit
  input logic                         avg_req_valid_i,
  input logic                         avg_req_ready_i,
  input axi_wr_req_t                  avg_req_i,
  input logic                         avg_rsp_valid_i,
  input axi_wr_rsp_t                  avg_rsp_i,

  // job-end token at the result writer
  input logic                         end_wait_i,
  input logic                         end_ready_i,
  input logic                         end_silent_i,
  input logic                         end_fault_hold_i,
  input logic       [   SessionW-1:0] end_session_i,
  input logic       [    JobSeqW-1:0] end_job_seq_i,

  // commands at the descriptor engine
  input logic                         cmd_valid_i,
  input sess_cmd_t                    cmd_i
);

  localparam int unsigned Jobs = NumSessions << JobSeqW;
  localparam int unsigned Tags = 1 << AxiTagW;

  typedef logic [SessionW+JobSeqW-1:0] job_t;

  function automatic job_t job_of(logic [SessionW-1:0] session, logic [JobSeqW-1:0] job_seq);
    return {session, job_seq};
  endfunction

  longint cycle;
  int     done_count;
  int     rec_count;
  int     avg_count;
  int     read_fault_count;

  // ==========================================================================
  // Write and completion ledger
  // ==========================================================================

  // Writes are counted per job from the request handshake to the response of
  // its tag. A job's first result write after its completion is the
  // completion write and is not counted. Half the sequence space after a
  // completion the job's entry is cleared for the number's next use.
  job_t   rec_tag_job  [Tags];
  bit     rec_tag_cpl  [Tags];
  job_t   avg_tag_job  [Tags];
  int     rec_open     [Jobs];
  int     avg_open     [Jobs];
  bit     issued       [Jobs];
  bit     cpl_written  [Jobs];
  longint issued_cycle [Jobs];

  job_t   rec_req_job;
  job_t   avg_req_job;
  job_t   rec_rsp_job;
  job_t   avg_rsp_job;
  job_t   done_job;
  job_t   fault_job;
  logic   rec_req_fire;
  logic   avg_req_fire;
  int     rec_open_now;
  int     avg_open_now;
  logic   late_avg;
  logic   late_write;

  assign rec_req_fire = rec_req_valid_i && rec_req_ready_i;
  assign avg_req_fire = avg_req_valid_i && avg_req_ready_i;
  assign rec_req_job  = job_of(rec_req_i.session, rec_req_i.job_seq);
  assign avg_req_job  = job_of(avg_req_i.session, avg_req_i.job_seq);
  assign rec_rsp_job  = rec_tag_job[rec_rsp_i.tag];
  assign avg_rsp_job  = avg_tag_job[avg_rsp_i.tag];
  assign done_job     = job_of(done_i.session, done_i.job_seq);
  assign fault_job    = job_of(fault_i.session, fault_i.job_seq);

  // writes after the completion other than the completion write
  assign late_avg     = avg_req_fire && issued[avg_req_job];
  assign late_write   = late_avg || (rec_req_fire && issued[rec_req_job] && cpl_written[rec_req_job]);

  // writes of the completing job still without a response after this cycle
  assign rec_open_now = rec_open[done_job] -
                        int'(rec_rsp_valid_i && !rec_tag_cpl[rec_rsp_i.tag] && rec_rsp_job == done_job) +
                        int'(rec_req_fire && rec_req_job == done_job);
  assign avg_open_now = avg_open[done_job] - int'(avg_rsp_valid_i && avg_rsp_job == done_job) +
                        int'(avg_req_fire && avg_req_job == done_job);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < Jobs; j++) begin
        rec_open[j]    = 0;
        avg_open[j]    = 0;
        issued[j]      = 1'b0;
        cpl_written[j] = 1'b0;
      end
    end else begin
      cycle++;
      done_count += int'(done_valid_i);
      rec_count += int'(rec_req_fire);
      avg_count += int'(avg_req_fire);
      read_fault_count += int'(fault_valid_i && fault_ready_i && !fault_i.write);

      // responses
      if (rec_rsp_valid_i && !rec_tag_cpl[rec_rsp_i.tag]) rec_open[rec_rsp_job]--;
      if (avg_rsp_valid_i) avg_open[avg_rsp_job]--;

      // requests
      if (rec_req_fire) begin
        rec_tag_job[rec_req_i.tag] = rec_req_job;
        rec_tag_cpl[rec_req_i.tag] = issued[rec_req_job];
        if (!issued[rec_req_job]) begin
          rec_open[rec_req_job]++;
        end else begin
          cpl_written[rec_req_job] = 1'b1;
        end
      end
      if (avg_req_fire) begin
        avg_tag_job[avg_req_i.tag] = avg_req_job;
        avg_open[avg_req_job]++;
      end

      // completions issued
      if (done_valid_i) begin
        job_t reuse;
        reuse               = job_of(done_i.session, done_i.job_seq + JobSeqW'(1 << (JobSeqW - 1)));
        issued[done_job]       = 1'b1;
        issued_cycle[done_job] = cycle;
        issued[reuse]          = 1'b0;
        cpl_written[reuse]     = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Job-end hold for a pending fault
  // ==========================================================================

  // The hold of a job-end counts the cycles in which only the fault of its
  // session keeps it at the result writer. Every other cause of its wait is
  // outside the count.
  int   hold_cycles;
  int   hold_max;
  int   hold_session;
  int   hold_job;
  logic end_free;

  assign end_free = end_ready_i && !end_silent_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cycles = 0;
    end else if (!end_wait_i) begin
      hold_cycles = 0;
    end else begin
      if (end_free && end_fault_hold_i) begin
        hold_cycles++;
        if (hold_cycles > hold_max) begin
          hold_max     = hold_cycles;
          hold_session = int'(end_session_i);
          hold_job     = int'(end_job_seq_i);
        end
      end
    end
  end

  initial begin
    hold_max     = 0;
    hold_session = -1;
    hold_job     = -1;
  end

  // ==========================================================================
  // Fault trace
  // ==========================================================================

  // With +fault_trace every fault taken into the engine's register and every
  // command is printed with the number of sessions whose fault the AXI port
  // still holds, so a case can see how deep the port's drain runs.
  bit fault_trace;
  int pending_count;

  initial fault_trace = $test$plusargs("fault_trace");

  always_comb begin
    pending_count = 0;
    for (int s = 0; s < NumSessions; s++) pending_count += int'(fault_pending_i[s]);
  end

  always @(posedge clk_i) begin
    if (rst_ni && fault_trace) begin
      if (fault_valid_i && fault_ready_i) begin
        $display("fault trace: cycle %0d fault of session %0d job %0d code %0d %0s%0s taken, %0d pending",
                 cycle, fault_i.session, fault_i.job_seq, fault_i.code,
                 fault_i.write ? "write" : "read", fault_i.completion ? " completion" : "",
                 pending_count);
      end
      if (cmd_valid_i) begin
        $display("fault trace: cycle %0d command %0d of session %0d, %0d pending", cycle,
                 cmd_i.cmd, cmd_i.session, pending_count);
      end
      if (end_wait_i && end_free && end_fault_hold_i) begin
        $display("fault trace: cycle %0d job-end of session %0d job %0d held, %0d pending",
                 cycle, end_session_i, end_job_seq_i, pending_count);
      end
    end
  end

  // ==========================================================================
  // Bound of the hold
  // ==========================================================================

  // Bound of architecture.rst section 8.4.1, taken from the first cycle of
  // the job-end's wait, which is no later than the start of its hold. The
  // commands of the two cycles before that cycle are kept, because they are
  // still in the command register in it. A hold beside an ABORT or RESUME
  // of its own session is outside the bound and only counted.
  int        bound_cycles;
  int        bound_limit;
  int        bound_commands;
  int        bound_parked;
  bit        bound_start;
  bit        bound_own_command;
  int        bound_unchecked;
  int        bound_checked;
  bit        recent_valid      [2];
  sess_cmd_t recent_cmd        [2];

  function automatic bit own_command(bit valid, sess_cmd_t command, logic [SessionW-1:0] session);
    return valid && command.session == session &&
           (command.cmd == CmdAbort || command.cmd == CmdResume);
  endfunction

  // Longest checked hold with its terms. With +hold_min=N a run whose
  // longest checked hold is shorter than N cycles fails, and +hold_report=N
  // prints every checked hold of at least N cycles as it ends.
  int        longest_cycles;
  int        longest_limit;
  int        longest_commands;
  int        longest_parked;
  int        longest_session;
  int        longest_job;
  int        hold_min;
  int        hold_report;
  int        end_session;
  int        end_job;

  initial begin
    bound_unchecked = 0;
    bound_checked   = 0;
    longest_cycles  = 0;
    longest_session = -1;
    hold_min        = 0;
    hold_report     = -1;
    void'($value$plusargs("hold_min=%d", hold_min));
    void'($value$plusargs("hold_report=%d", hold_report));
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_cycles      = 0;
      bound_commands    = 0;
      bound_parked      = 0;
      bound_start       = 1'b1;
      bound_own_command = 1'b0;
      recent_valid      = '{1'b0, 1'b0};
    end else begin
      if (!end_wait_i) begin
        if (bound_cycles != 0 && bound_own_command) bound_unchecked++;
        else if (bound_cycles != 0) bound_checked++;

        // checked hold ended
        if (bound_cycles != 0 && !bound_own_command) begin
          if (hold_report >= 0 && bound_cycles >= hold_report) begin
            $display("job-end hold checked: cycle %0d session %0d job %0d held %0d cycles, bound %0d (c %0d, p %0d)",
                     cycle, end_session, end_job, bound_cycles, bound_limit, bound_commands,
                     bound_parked);
          end
          if (bound_cycles > longest_cycles) begin
            longest_cycles   = bound_cycles;
            longest_limit    = bound_limit;
            longest_commands = bound_commands;
            longest_parked   = bound_parked;
            longest_session  = end_session;
            longest_job      = end_job;
          end
        end
        bound_cycles = 0;
        bound_start  = 1'b1;
      end else begin
        // first cycle of the wait
        if (bound_start) begin
          bound_start       = 1'b0;
          bound_commands    = int'(recent_valid[0]) + int'(recent_valid[1]);
          bound_own_command = own_command(recent_valid[0], recent_cmd[0], end_session_i) ||
                              own_command(recent_valid[1], recent_cmd[1], end_session_i);
          bound_parked      = 0;
          for (int s = 0; s < NumSessions; s++) bound_parked += int'(park_count_i[s]);
        end

        bound_commands += int'(cmd_valid_i);
        if (own_command(cmd_valid_i, cmd_i, end_session_i) ||
            park_count_i[end_session_i] != 2'd0) begin
          bound_own_command = 1'b1;
        end
        bound_limit = 5 * (NumSessions + 5) + 4 * bound_commands + bound_parked;
        end_session = int'(end_session_i);
        end_job     = int'(end_job_seq_i);
        if (end_free && end_fault_hold_i) bound_cycles++;
        a_cross_hold_bound :
        assert (bound_own_command || bound_cycles <= bound_limit)
        else $error("cross check a_cross_hold_bound: cycle %0d job-end of session %0d job %0d held %0d cycles, bound %0d",
                    cycle, end_session_i, end_job_seq_i, bound_cycles, bound_limit);
      end
      recent_valid = '{recent_valid[1], cmd_valid_i};
      recent_cmd   = '{recent_cmd[1], cmd_i};
    end
  end

  final begin
    $display("job-end hold bound: %0d holds checked, %0d beside an ABORT or RESUME of their session not checked",
             bound_checked, bound_unchecked);
    if (longest_session < 0) begin
      $display("job-end hold longest checked: none");
    end else begin
      $display("job-end hold longest checked: %0d cycles (session %0d, job %0d), bound %0d + 4 x %0d + %0d = %0d, ratio %0.3f",
               longest_cycles, longest_session, longest_job, 5 * (NumSessions + 5),
               longest_commands, longest_parked, longest_limit,
               real'(longest_cycles) / real'(longest_limit));
    end
    if (longest_cycles < hold_min) begin
      $display("FAIL job-end hold: longest checked hold %0d cycles, below the case's minimum of %0d",
               longest_cycles, hold_min);
    end
  end

  final begin
    $display("cross checks: %0d completions, %0d result writes, %0d averaged writes, %0d read faults taken",
             done_count, rec_count, avg_count, read_fault_count);
    if (hold_session < 0) $display("job-end hold max 0 cycles (no job-end held)");
    else $display("job-end hold max %0d cycles (session %0d, job %0d)", hold_max, hold_session,
                  hold_job);
  end

  // ==========================================================================
  // Wait seen by the hold measure
  // ==========================================================================

  // The measures above find the job-end's wait through the result writer's
  // state and wait count. Every wait must end exactly as that writer decides
  // and every completion must follow a release the measure saw, so a wrong
  // state or count fails the run instead of showing no hold. Both checks
  // print FAIL and let the simulation go on, so that the other checks still
  // fire on their own deliberate bugs when a bug trips these first.
  bit   wait_last;
  bit   leave_last;
  bit   released;
  job_t released_job;
  job_t wait_job;
  int   waits_seen;
  int   waits_silent;
  int   waits_completed;
  int   completions;
  logic end_leave;
  logic end_release;

  assign wait_job    = job_of(end_session_i, end_job_seq_i);
  assign end_leave   = end_wait_i && end_ready_i && (end_silent_i || !end_fault_hold_i);
  assign end_release = end_leave && !end_silent_i;

  initial begin
    waits_seen      = 0;
    waits_silent    = 0;
    waits_completed = 0;
    completions     = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_last  = 1'b0;
      leave_last = 1'b0;
      released   = 1'b0;
    end else begin
      // wait left on the writer's condition only
      if (wait_last) begin
        a_cross_hold_exit :
        assert (end_wait_i == !leave_last)
        else $display("FAIL cross check a_cross_hold_exit: cycle %0d job-end wait %0s, but the result writer's condition says %0s",
                    cycle, end_wait_i ? "kept" : "left", leave_last ? "leave" : "stay");
      end

      // completion after a seen release
      if (done_valid_i) begin
        a_cross_hold_seen :
        assert (released && released_job == done_job)
        else $display("FAIL cross check a_cross_hold_seen: cycle %0d completion of session %0d job %0d issued without the hold measure seeing its job-end's wait end",
                    cycle, done_i.session, done_i.job_seq);
        completions++;
        waits_completed += int'(released && released_job == done_job);
        released = 1'b0;
      end

      if (end_wait_i && !wait_last) waits_seen++;
      if (end_leave && end_silent_i) waits_silent++;
      if (end_release) begin
        released     = 1'b1;
        released_job = wait_job;
      end
      wait_last  = end_wait_i;
      leave_last = end_leave;
    end
  end

  final begin
    if (waits_seen == 0 && completions == 0) begin
      $display("job-end waits: none seen, no completion issued");
    end else begin
      $display("job-end waits: %0d seen, %0d ended silently, %0d of %0d completions after a seen release",
               waits_seen, waits_silent, waits_completed, completions);
    end
    if (waits_completed != completions) begin
      $display("FAIL cross check a_cross_hold_seen: %0d of %0d completions issued without the hold measure seeing their job-end's wait end",
               completions - waits_completed, completions);
    end
  end

  // ==========================================================================
  // Command and fetch waits for a pending fault
  // ==========================================================================

  // A waiting command's wait runs from the cycle in which it would have
  // taken effect to the cycle in which it takes effect, which for a
  // put-back command is the cycle after it leaves the queue. The queue is
  // followed through the engine's own count and first kind, because only the
  // head leaving flips the kind, and a command that joins behind adds an
  // entry, merges with the last one or cancels it. The head also leaves when
  // the engine removes it without effect or a reset empties the queue, and a
  // command cancelled behind the head is not counted.
  int     wait_age       [NumSessions][3];
  int     free_cycles    [NumSessions];
  int     fetch_cycles   [NumSessions];
  int     cmd_wait_max;
  int     cmd_wait_session;
  bit     cmd_wait_resume;
  int     putback_max;
  int     putback_session;
  int     putback_aborts;
  int     putback_resumes;
  int     putback_abort_max;
  int     putback_abort_session;
  int     fetch_wait_max;
  int     fetch_wait_session;
  int     fetch_wait_job;
  logic   [NumSessions-1:0] fetch_want;
  logic   [NumSessions-1:0] fetch_held;
  logic   [NumSessions-1:0] fault_here;

  // fetch terms of the engine other than the session's faults
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      fault_here[s] = fault_pending_i[s] || fault_wait_i[s];
      fetch_want[s] = desc_sess_i[s].state == SessRunning && !quiesce_i && !desc_sess_i[s].bad &&
                      desc_sess_i[s].head != tail_i[s] && park_count_i[s] == '0 &&
                      JobSeqW'(desc_sess_i[s].next_seq - desc_sess_i[s].issue_seq) < JobSeqW'(2) &&
                      JobSeqW'(desc_sess_i[s].next_seq - desc_sess_i[s].done_seq) <
                      JobSeqW'(JobWindow);
      fetch_held[s] = fetch_want[s] && fault_here[s];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        free_cycles[s]  = 0;
        fetch_cycles[s] = 0;
      end
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        int  count;
        int  count_next;
        int  kept;
        bit  leave;
        bit  put_back;

        // fetch held only by a fault of the session
        if (fetch_held[s]) begin
          fetch_cycles[s]++;
          if (fetch_cycles[s] > fetch_wait_max) begin
            fetch_wait_max     = fetch_cycles[s];
            fetch_wait_session = s;
            fetch_wait_job     = int'(desc_sess_i[s].next_seq);
          end
        end else begin
          fetch_cycles[s] = 0;
        end

        // fault-free cycles of the session
        if (fault_here[s]) free_cycles[s] = 0;
        else free_cycles[s]++;

        // queue entries
        count      = int'(park_count_i[s]);
        count_next = int'(park_count_d_i[s]);
        for (int i = 0; i < count; i++) wait_age[s][i]++;
        put_back = inject_i && inject_session_i == SessionW'(s);
        leave    = count != 0 && (count_next == 0 || park_resume_d_i[s] != park_resume_i[s]);
        kept     = count;
        if (leave) begin
          int wait_cycles;
          wait_cycles = wait_age[s][0] + int'(put_back);
          if (wait_cycles > cmd_wait_max) begin
            cmd_wait_max     = wait_cycles;
            cmd_wait_session = s;
            cmd_wait_resume  = park_resume_i[s];
          end
          if (put_back && free_cycles[s] > putback_max) begin
            putback_max     = free_cycles[s];
            putback_session = s;
          end
          if (put_back && park_resume_i[s]) putback_resumes++;
          if (put_back && !park_resume_i[s]) begin
            putback_aborts++;
            $display("ABORT of session %0d put back at cycle %0d, %0d cycles after the last fault, after a wait of %0d cycles",
                     s, cycle, free_cycles[s], wait_cycles);
            if (free_cycles[s] > putback_abort_max || putback_abort_session < 0) begin
              putback_abort_max     = free_cycles[s];
              putback_abort_session = s;
            end
          end
          for (int i = 0; i < 2; i++) wait_age[s][i] = wait_age[s][i+1];
          kept = count - 1;
        end
        if (count_next > kept) wait_age[s][count_next-1] = 0;
      end
    end
  end

  initial begin
    cmd_wait_max          = 0;
    cmd_wait_session      = -1;
    cmd_wait_resume       = 1'b0;
    putback_max           = 0;
    putback_session       = -1;
    putback_aborts        = 0;
    putback_resumes       = 0;
    putback_abort_max     = 0;
    putback_abort_session = -1;
    fetch_wait_max        = 0;
    fetch_wait_session    = -1;
    fetch_wait_job        = -1;
  end

  // a command still waiting at the end counts with its wait so far
  final begin
    for (int s = 0; s < NumSessions; s++) begin
      if (park_count_i[s] != '0 && wait_age[s][0] > cmd_wait_max) begin
        cmd_wait_max     = wait_age[s][0];
        cmd_wait_session = s;
        cmd_wait_resume  = park_resume_i[s];
      end
    end
    if (cmd_wait_session < 0) $display("command wait max 0 cycles (no command waited)");
    else $display("command wait max %0d cycles (session %0d, %0s)", cmd_wait_max,
                  cmd_wait_session, cmd_wait_resume ? "RESUME" : "ABORT");
    if (putback_session < 0) $display("command put back max 0 cycles after the last fault (none put back)");
    else $display("command put back max %0d cycles after the last fault (session %0d)",
                  putback_max, putback_session);
    $display("commands put back: %0d ABORT, %0d RESUME", putback_aborts, putback_resumes);
    if (putback_abort_session >= 0) begin
      $display("ABORT put back max %0d cycles after the last fault (session %0d)",
               putback_abort_max, putback_abort_session);
    end

    // put-back case without a put-back ABORT
    if ($test$plusargs("abort_put_back") && putback_aborts == 0) begin
      $display("FAIL no ABORT was put back after waiting for a fault (+abort_put_back)");
    end
    if (fetch_wait_session < 0) $display("fetch wait max 0 cycles (no fetch held)");
    else $display("fetch wait max %0d cycles (session %0d, job %0d)", fetch_wait_max,
                  fetch_wait_session, fetch_wait_job);
  end

  // The fetch terms above repeat the engine's own, so a change there fails
  // the run instead of skewing the measure.
  a_cross_fetch_terms :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   need_fetch_i == (fetch_want & ~fault_here))
  else $error("cross check a_cross_fetch_terms: cycle %0d fetch terms %h differ from the engine's %h",
              cycle, fetch_want & ~fault_here, need_fetch_i);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The result writer lets a job-end go once fault_ready is high, so a fault
  // in the engine's register must be acted on in every cycle that ready is.
  a_cross_fault_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_held_i && fault_ready_i |-> fault_taken_i)
  else $error("cross check a_cross_fault_register: cycle %0d fault of session %0d job %0d in the register not acted on with fault_ready high",
              cycle, fault_q_i.session, fault_q_i.job_seq);

  // The AXI port marks a write fault as the completion write's own when its
  // job's completion has been issued. A write of the job requested after
  // that, other than the completion write, breaks the rule as well.
  a_cross_writes_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(done_valid_i && (rec_open_now != 0 || avg_open_now != 0)) && !late_write)
  else begin
    if (late_write) begin
      $error("cross check a_cross_writes_answered: cycle %0d %0s write of session %0d job %0d requested after the job's completion",
             cycle, late_avg ? "averaged" : "result", late_avg ? avg_req_i.session : rec_req_i.session,
             late_avg ? avg_req_i.job_seq : rec_req_i.job_seq);
    end else begin
      $error("cross check a_cross_writes_answered: cycle %0d completion of session %0d job %0d issued with %0d record and %0d averaged writes unanswered",
             cycle, done_i.session, done_i.job_seq, rec_open_now, avg_open_now);
    end
  end

  // every response matches a counted request
  a_cross_ledger :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(rec_rsp_valid_i && !rec_tag_cpl[rec_rsp_i.tag] && rec_open[rec_rsp_job] <= 0) &&
                   !(avg_rsp_valid_i && avg_open[avg_rsp_job] <= 0))
  else $error("cross check a_cross_ledger: cycle %0d write response without a counted request", cycle);

  // The descriptor engine drops a read fault of a job whose completion has
  // been issued, and that is only right when none arrives that late.
  a_cross_read_fault_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fault_valid_i && fault_ready_i && !fault_i.write |->
                   !issued[fault_job] && !(done_valid_i && done_job == fault_job))
  else $error("cross check a_cross_read_fault_order: cycle %0d read fault of session %0d job %0d reached the descriptor engine %0d cycles after the job's completion was issued",
              cycle, fault_i.session, fault_i.job_seq,
              issued[fault_job] ? cycle - issued_cycle[fault_job] : 0);

endmodule
/* verilator lint_on BLKSEQ */

// Unit internals are named once below, so a renamed signal is a one-line
// change. Gate-level builds leave the checks and measures out, because a
// unit netlist keeps none of these names.
`ifndef MME_GATE_LEVEL
bind mme_top tb_mme_cross_check cross_check_bind (
  .clk_i           (clk_i),
  .rst_ni          (rst_n),
  .fault_valid_i   (fault_valid),
  .fault_ready_i   (fault_ready),
  .fault_i         (fault),
  .fault_held_i    (u_desc.fault_valid_q),
  .fault_q_i       (u_desc.fault_q),
  .fault_taken_i   (u_desc.fault_fire),
  .fault_pending_i (fault_pending),
  .fault_wait_i    (u_desc.fault_wait),
  .park_count_i    (u_desc.park_count_q),
  .park_count_d_i  (u_desc.park_count_d),
  .park_resume_i   (u_desc.park_resume_q),
  .park_resume_d_i (u_desc.park_resume_d),
  .inject_i        (u_desc.inject),
  .inject_session_i(u_desc.inject_session),
  .desc_sess_i     (u_desc.sess_q),
  .quiesce_i       (u_desc.quiesce_i),
  .tail_i          (u_desc.tail_i),
  .need_fetch_i    (u_desc.need_fetch),
  .done_valid_i    (job_done_valid),
  .done_i          (job_done),
  .rec_req_valid_i (wr_req_valid[WrClientResult]),
  .rec_req_ready_i (wr_req_ready[WrClientResult]),
  .rec_req_i       (wr_req[WrClientResult]),
  .rec_rsp_valid_i (wr_rsp_valid[WrClientResult]),
  .rec_rsp_i       (wr_rsp[WrClientResult]),
  .avg_req_valid_i (wr_req_valid[WrClientAvg]),
  .avg_req_ready_i (wr_req_ready[WrClientAvg]),
  .avg_req_i       (wr_req[WrClientAvg]),
  .avg_rsp_valid_i (wr_rsp_valid[WrClientAvg]),
  .avg_rsp_i       (wr_rsp[WrClientAvg]),
  .end_wait_i      (u_result.tok_state_q == u_result.TokEndWait),
  .end_ready_i     (u_result.end_wait_q == 2'(u_result.EndWaitCycles) && !u_result.pending &&
                    u_result.cpl_base_ok_q),
  .end_silent_i    (u_result.end_silent),
  .end_fault_hold_i(u_result.fault_hold),
  .end_session_i   (u_result.session),
  .end_job_seq_i   (u_result.tok_q.job.job_seq),
  .cmd_valid_i     (cmd_valid),
  .cmd_i           (cmd)
);
`endif
