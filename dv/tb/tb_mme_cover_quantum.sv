// ============================================================================
// tb_mme_cover_quantum.sv : quantum end causes at the descriptor engine
// ============================================================================

// A quantum's end is classed by what its session met between the grant and
// the end report: every granted SB accepted, a session reset, an abort or a
// halt on a fault. A grant never exceeds the SBs left in its job, which lose
// SBs only when accepted or killed, so an early end with none of these has
// no bin and is printed.
module tb_mme_cover_quantum
  import mme_pkg::*;
  import mme_ctrl_pkg::*;
(
  input logic                                   clk_i,
  input logic                                   rst_ni,
  input logic                                   cmd_valid_i,
  input sess_cmd_t                              cmd_i,
  input sess_state_e [NumSessions-1:0]          state_i,
  input err_e        [NumSessions-1:0]          error_i,
  input logic                                   grant_valid_i,
  input logic                                   grant_ready_i,
  input grant_t                                 grant_i,
  input logic                                   quantum_end_valid_i,
  input grant_t                                 quantum_end_i,
  input logic        [NumSessions-1:0]          sess_clear_i,
  input logic                                   fault_valid_i,
  input logic                                   fault_ready_i,
  input fault_t                                 fault_i
);

  typedef enum int {
    EndAccepted,
    EndFault,
    EndAbort,
    EndReset,
    EndJobOut
  } cause_e;

  covergroup cg_quantum with function sample(cause_e cause, int granted, int accepted);
    cp_cause   : coverpoint cause {
      bins accepted = {EndAccepted};
      bins fault    = {EndFault};
      bins abort    = {EndAbort};
      bins reset    = {EndReset};
    }
    cp_granted : coverpoint granted {
      bins one   = {1};
      bins some  = {[2:7]};
      bins full  = {8};
    }
    cp_empty   : coverpoint cause iff (accepted == 0) {
      bins fault   = {EndFault};
      bins abort   = {EndAbort};
      bins reset   = {EndReset};
    }
  endgroup

  cg_quantum quantum_cover = new();

  // ==========================================================================
  // Open quantum
  // ==========================================================================

  bit      open_q;
  int      session_q;
  int      granted_q;
  bit      reset_seen_q;
  bit      abort_seen_q;
  bit      halt_seen_q;
  bit      fault_seen_q;
  err_e    halt_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      session_q    <= 0;
      granted_q    <= 0;
      reset_seen_q <= 1'b0;
      abort_seen_q <= 1'b0;
      halt_seen_q  <= 1'b0;
      fault_seen_q <= 1'b0;
      halt_code_q  <= ErrNone;
    end else begin
      if (open_q) begin
        if (sess_clear_i[session_q] || state_i[session_q] == SessResetting ||
            (cmd_valid_i && int'(cmd_i.session) == session_q && cmd_i.cmd == CmdReset)) begin
          reset_seen_q <= 1'b1;
        end
        if (cmd_valid_i && int'(cmd_i.session) == session_q && cmd_i.cmd == CmdAbort &&
            state_i[session_q] == SessRunning) begin
          abort_seen_q <= 1'b1;
        end
        if (state_i[session_q] == SessHalted && !halt_seen_q) begin
          halt_seen_q <= 1'b1;
          halt_code_q <= error_i[session_q];
        end
        if (fault_valid_i && fault_ready_i && int'(fault_i.session) == session_q) begin
          fault_seen_q <= 1'b1;
        end
      end

      if (quantum_end_valid_i && open_q) begin
        cause_e cause;
        if (int'(quantum_end_i.count) == granted_q) cause = EndAccepted;
        else if (reset_seen_q) cause = EndReset;
        else if (abort_seen_q || (halt_seen_q && halt_code_q == ErrAborted)) cause = EndAbort;
        else if (halt_seen_q || fault_seen_q) cause = EndFault;
        else cause = EndJobOut;
        if (cause == EndJobOut) begin
          $display("cover quantum: session %0d quantum ended after %0d of %0d SBs with no kill",
                   session_q, quantum_end_i.count, granted_q);
        end
        quantum_cover.sample(cause, granted_q, int'(quantum_end_i.count));
        open_q <= 1'b0;
      end

      if (grant_valid_i && grant_ready_i) begin
        open_q       <= 1'b1;
        session_q    <= int'(grant_i.session);
        granted_q    <= int'(grant_i.count);
        reset_seen_q <= 1'b0;
        abort_seen_q <= 1'b0;
        halt_seen_q  <= 1'b0;
        fault_seen_q <= 1'b0;
      end
    end
  end

endmodule

bind mme_desc tb_mme_cover_quantum quantum_cover_bind (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .cmd_valid_i        (cmd_valid_i),
  .cmd_i              (cmd_i),
  .state_i            (state_o),
  .error_i            (error_o),
  .grant_valid_i      (grant_valid_i),
  .grant_ready_i      (grant_ready_o),
  .grant_i            (grant_i),
  .quantum_end_valid_i(quantum_end_valid_o),
  .quantum_end_i      (quantum_end_o),
  .sess_clear_i       (sess_clear_o),
  .fault_valid_i      (fault_valid_i),
  .fault_ready_i      (fault_ready_o),
  .fault_i            (fault_i)
);
