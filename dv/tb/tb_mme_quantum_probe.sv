// ============================================================================
// tb_mme_quantum_probe.sv : open quanta seen at the descriptor engine
// ============================================================================

// The probe lets a case script find a granted quantum whose first SB has not
// been taken, and check afterwards that its kill ended it with none taken.
// The SB tokens that the descriptor engine hands on while a quantum is open
// are the ones it accepts, because only one quantum is open at a time.
package tb_probe_pkg;

  localparam int unsigned ProbeSessions = 32;

  bit     quantum_open   [ProbeSessions];
  int     quantum_taken  [ProbeSessions];
  int     quantum_count  [ProbeSessions];
  longint quantum_since  [ProbeSessions];
  int     last_end_count [ProbeSessions];
  int     last_end_grant [ProbeSessions];
  int     empty_ends     [ProbeSessions];
  longint probe_cycle;
  longint grants_seen;
  longint ends_seen;

endpackage

/* verilator lint_off BLKSEQ */
module tb_mme_quantum_probe
  import mme_pkg::*;
  import tb_probe_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input logic      grant_valid_i,
  input logic      grant_ready_i,
  input grant_t    grant_i,
  input logic      quantum_end_valid_i,
  input grant_t    quantum_end_i,
  input logic      tok_valid_i,
  input logic      tok_ready_i,
  input sb_token_t tok_i
);

  int open_session = -1;
  bit trace        = 1'b0;

  initial trace = $test$plusargs("quantum_trace");

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_session = -1;
      for (int s = 0; s < ProbeSessions; s++) begin
        quantum_open[s]   = 1'b0;
        quantum_taken[s]  = 0;
        last_end_count[s] = -1;
        last_end_grant[s] = -1;
      end
    end else begin
      probe_cycle++;

      // SB tokens of the open quantum
      if (open_session >= 0 && tok_valid_i && tok_ready_i && tok_i.kind == TokSb &&
          int'(tok_i.job.session) == open_session) begin
        quantum_taken[open_session]++;
        if (trace) begin
          $display("quantum probe: cycle %0d session %0d SB token %0d of job %0d, kill %0b",
                   probe_cycle, open_session, quantum_taken[open_session], tok_i.job.job_seq,
                   tok_i.kill);
        end
      end

      // quantum end, reported with the SBs accepted
      if (quantum_end_valid_i && open_session >= 0) begin
        ends_seen++;
        last_end_count[open_session] = int'(quantum_end_i.count);
        last_end_grant[open_session] = quantum_count[open_session];
        if (quantum_end_i.count == '0) empty_ends[open_session]++;
        if (trace) begin
          $display("quantum probe: cycle %0d session %0d quantum ends, %0d of %0d SBs accepted",
                   probe_cycle, open_session, quantum_end_i.count, quantum_count[open_session]);
        end
        quantum_open[open_session] = 1'b0;
        open_session               = -1;
      end

      // grant taken
      if (grant_valid_i && grant_ready_i) begin
        grants_seen++;
        open_session                = int'(grant_i.session);
        quantum_open[open_session]  = 1'b1;
        quantum_taken[open_session] = 0;
        quantum_count[open_session] = int'(grant_i.count);
        quantum_since[open_session] = probe_cycle;
        if (trace) begin
          $display("quantum probe: cycle %0d session %0d granted %0d SBs", probe_cycle,
                   open_session, grant_i.count);
        end
      end
    end
  end

endmodule
/* verilator lint_on BLKSEQ */

bind mme_desc tb_mme_quantum_probe quantum_probe_bind (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .grant_valid_i      (grant_valid_i),
  .grant_ready_i      (grant_ready_o),
  .grant_i            (grant_i),
  .quantum_end_valid_i(quantum_end_valid_o),
  .quantum_end_i      (quantum_end_o),
  .tok_valid_i        (out_tok_valid_o),
  .tok_ready_i        (out_tok_ready_i),
  .tok_i              (out_tok_o)
);
