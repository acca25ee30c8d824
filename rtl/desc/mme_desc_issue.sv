// ============================================================================
// mme_desc_issue.sv : token issue for one granted quantum
// ============================================================================

`include "mme_assert.svh"

module mme_desc_issue
  import mme_pkg::*;
  import mme_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // scheduler
    input  logic   grant_valid_i,
    output logic   grant_ready_o,
    input  grant_t grant_i,
    output logic   quantum_end_valid_o,
    output grant_t quantum_end_o,

    // session status
    input  logic       [NumSessions-1:0] flush_i,
    input  logic       [NumSessions-1:0] runnable_i,
    output logic       [   SessionW-1:0] session_o,
    input  desc_sess_t                   sess_i,

    // job parameter read
    output logic        job_read_o,
    input  logic        job_written_i,
    input  job_params_t job_i,

    // kills
    input logic  kill_valid_i,
    input kill_t kill_i,

    // tokens to the reference cache
    output logic                   out_tok_valid_o,
    input  logic                   out_tok_ready_i,
    output sb_token_t              out_tok_o,
    output logic      [SbColW-1:0] next_x_o,
    output logic      [SbRowW-1:0] next_y_o,
    output logic                   idle_o
);

  typedef enum logic [2:0] {
    IssIdle,
    IssSelect,
    IssLoad,
    IssSb,
    IssJobEnd
  } issue_state_e;

  // ==========================================================================
  // Token status
  // ==========================================================================

  // Only the kill fields of the session are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic job_killed(desc_sess_t sess, logic [JobSeqW-1:0] seq);
    return sess.killed[seq[JobWindowW-1:0]];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic err_e jobend_status(desc_sess_t sess, logic [JobSeqW-1:0] seq);
    if (sess.state == SessResetting) begin
      return ErrSessionReset;
    end
    if (job_killed(sess, seq)) begin
      return sess.kill_code[seq[JobWindowW-1:0]];
    end
    if (sess.bad && seq == sess.next_seq - JobSeqW'(1)) begin
      return ErrBadDescriptor;
    end
    return ErrNone;
  endfunction

  function automatic sb_token_t sb_token(job_params_t job, logic [SbColW-1:0] x,
                                         logic [SbRowW-1:0] y, logic [SbIdxW-1:0] index,
                                         logic [SbIdxW-1:0] left);
    sb_token_t token;
    token              = '0;
    token.kind         = TokSb;
    token.status       = ErrNone;
    token.job          = job;
    token.sb_x         = x;
    token.sb_y         = y;
    token.sb_index     = index;
    token.first_in_job = (index == '0);
    token.last_in_job  = (left == SbIdxW'(1));
    return token;
  endfunction

  function automatic sb_token_t jobend_token(job_params_t job, err_e status);
    sb_token_t token;
    token        = '0;
    token.kind   = TokJobEnd;
    token.status = status;
    token.kill   = (status != ErrNone && status != ErrBadDescriptor);
    token.job    = job;
    return token;
  endfunction

  // ==========================================================================
  // Issue state machine
  // ==========================================================================

  issue_state_e                   iss_q;
  logic                           iss_flush_q;
  logic         [   SessionW-1:0] iss_session_q;
  logic         [   QuantumW-1:0] iss_count_q;
  logic         [   QuantumW-1:0] iss_accepted_q;
  logic         [     SbIdxW-1:0] iss_left_q;
  logic         [NumSessions-1:0] flush_q;
  logic         [   SessionW-1:0] flush_pick;
  logic         [   SessionW-1:0] flush_rr_q;
  logic                           out_valid_q;
  sb_token_t                      out_q;
  logic                           qend_valid_q;
  logic                           qend_early_q;
  grant_t                         qend_q;
  desc_sess_t                     iss_sess;
  logic                           tok_fire;
  logic         [     SbColW-1:0] next_x;
  logic         [     SbRowW-1:0] next_y;
  logic                           iss_open;
  logic                           iss_stop;

  assign session_o = iss_session_q;
  assign iss_sess  = sess_i;

  // flushes in round robin from the session after the last one served
  always_comb begin
    logic [NumSessions-1:0] upper;
    logic                   found;
    upper      = flush_q & ({NumSessions{1'b1}} << flush_rr_q);
    flush_pick = '0;
    found      = 1'b0;
    for (int s = 0; s < NumSessions; s++) begin
      if (!found && upper[s]) begin
        flush_pick = SessionW'(s);
        found      = 1'b1;
      end
    end
    for (int s = 0; s < NumSessions; s++) begin
      if (!found && flush_q[s]) begin
        flush_pick = SessionW'(s);
        found      = 1'b1;
      end
    end
  end

  assign grant_ready_o = (iss_q == IssIdle) && (flush_q == '0);
  assign job_read_o = (iss_q == IssSelect);

  assign tok_fire = out_valid_q && out_tok_ready_i;

  assign next_x   = (SbColW + 1)'(out_q.sb_x) + 1'b1 == out_q.job.sb_cols ? '0 :
                    out_q.sb_x + SbColW'(1);
  assign next_y   = (SbColW + 1)'(out_q.sb_x) + 1'b1 == out_q.job.sb_cols ?
                    out_q.sb_y + SbRowW'(1) : out_q.sb_y;
  // A descriptor fetch fault halts the session without a kill, and the
  // quantum then runs on.
  assign iss_open = iss_sess.state == SessRunning || iss_sess.state == SessHalted;
  assign iss_stop = !iss_open || job_killed(iss_sess, out_q.job.job_seq);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_q          <= IssIdle;
      iss_flush_q    <= 1'b0;
      iss_session_q  <= '0;
      iss_count_q    <= '0;
      iss_accepted_q <= '0;
      iss_left_q     <= '0;
      flush_q        <= '0;
      flush_rr_q     <= '0;
      out_valid_q    <= 1'b0;
      out_q          <= '0;
      qend_valid_q   <= 1'b0;
      qend_early_q   <= 1'b0;
      qend_q         <= '0;
    end else begin
      flush_q      <= flush_i;
      qend_valid_q <= 1'b0;

      // held token takes every kill
      if (out_valid_q) begin
        out_q <= apply_kill(out_q, kill_valid_i, kill_i);
      end

      unique case (iss_q)
        IssIdle: begin
          if (flush_q != '0) begin
            iss_flush_q   <= 1'b1;
            iss_session_q <= flush_pick;
            flush_rr_q    <= flush_pick + SessionW'(1);
            iss_q         <= IssSelect;
          end else if (grant_valid_i) begin
            iss_flush_q    <= 1'b0;
            iss_session_q  <= grant_i.session;
            iss_count_q    <= grant_i.count;
            iss_accepted_q <= '0;
            iss_q          <= IssSelect;
          end
        end

        IssSelect: begin
          // An admission into the slot being read returns the old contents,
          // so the read is repeated in the next cycle.
          if (!job_written_i) begin
            iss_q <= IssLoad;
          end
        end

        IssLoad: begin
          if (iss_flush_q) begin
            if (flush_i[iss_session_q]) begin
              out_valid_q <= 1'b1;
              out_q <= apply_kill(
                  jobend_token(
                      job_i, jobend_status(iss_sess, iss_sess.issue_seq)
                  ),
                  kill_valid_i,
                  kill_i
              );
              iss_q <= IssJobEnd;
            end else begin
              iss_q <= IssIdle;
            end
          end else if (runnable_i[iss_session_q] && iss_count_q != '0) begin
            out_valid_q <= 1'b1;
            out_q <= apply_kill(
                sb_token(
                    job_i, iss_sess.pos_x, iss_sess.pos_y, iss_sess.pos_index, iss_sess.sbs_left
                ),
                kill_valid_i,
                kill_i
            );
            iss_left_q <= iss_sess.sbs_left;
            iss_q <= IssSb;
          end else begin
            qend_valid_q <= 1'b1;
            qend_q       <= '{session: iss_session_q, count: '0};
            iss_q        <= IssIdle;
          end
        end

        IssSb: begin
          if (tok_fire && qend_early_q) begin
            out_valid_q  <= 1'b0;
            qend_early_q <= 1'b0;
            iss_q        <= IssIdle;
          end else if (tok_fire) begin
            iss_accepted_q <= iss_accepted_q + QuantumW'(1);
            iss_count_q    <= iss_count_q - QuantumW'(1);
            iss_left_q     <= iss_left_q - SbIdxW'(1);
            if (iss_left_q == SbIdxW'(1)) begin
              out_q <= apply_kill(
                  jobend_token(
                      out_q.job, jobend_status(iss_sess, out_q.job.job_seq)
                  ),
                  kill_valid_i,
                  kill_i
              );
              iss_q <= IssJobEnd;
            end else if (iss_count_q == QuantumW'(1) || iss_stop) begin
              out_valid_q  <= 1'b0;
              qend_valid_q <= 1'b1;
              qend_q       <= '{session: iss_session_q, count: iss_accepted_q + QuantumW'(1)};
              iss_q        <= IssIdle;
            end else begin
              out_q <= apply_kill(
                  sb_token(
                      out_q.job,
                      next_x,
                      next_y,
                      out_q.sb_index + SbIdxW'(1),
                      iss_left_q - SbIdxW'(1)
                  ),
                  kill_valid_i,
                  kill_i
              );
            end
          end else if (out_q.kill && !qend_early_q) begin
            // A killed SB that the pipeline has not taken ends the quantum
            // now, uncounted, and is handed on later. Its job-end leaves
            // through the flush path.
            qend_valid_q <= 1'b1;
            qend_q       <= '{session: iss_session_q, count: iss_accepted_q};
            qend_early_q <= 1'b1;
          end
        end

        IssJobEnd: begin
          if (tok_fire) begin
            out_valid_q <= 1'b0;
            if (!iss_flush_q) begin
              qend_valid_q <= 1'b1;
              qend_q       <= '{session: iss_session_q, count: iss_accepted_q};
            end
            iss_q <= IssIdle;
          end
        end

        default: begin
          iss_q <= IssIdle;
        end
      endcase
    end
  end

  assign out_tok_valid_o     = out_valid_q;
  assign out_tok_o           = out_q;
  assign quantum_end_valid_o = qend_valid_q;
  assign quantum_end_o       = qend_q;
  assign next_x_o            = next_x;
  assign next_y_o            = next_y;
  assign idle_o              = (iss_q == IssIdle);

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT_HANDSHAKE(a_out_tok, out_tok_valid_o, out_tok_ready_i, out_tok_o.job, clk_i, rst_ni)
  `MME_ASSERT(a_grant_size, grant_valid_i |-> grant_i.count <= QuantumW'(QuantumMax), clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_out_valid_known, out_tok_valid_o, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_qend_known, quantum_end_valid_o, clk_i, rst_ni)
  `MME_ASSERT(a_early_end_held, qend_early_q |-> iss_q == IssSb && out_valid_q && out_q.kill,
              clk_i, rst_ni)

endmodule
