// ============================================================================
// tb_mme_cover_abort.sv : kills that meet a busy interpolator
// ============================================================================

// The interpolator is busy while fractional search has requests without
// responses. It is busy with the session of the oldest SB token that
// fractional search holds, which is the SB whose candidates it filters.
/* verilator lint_off BLKSEQ */
module tb_mme_cover_abort
  import mme_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       kill_valid_i,
  input kill_t      kill_i,
  input logic       in_tok_valid_i,
  input logic       in_tok_ready_i,
  input sb_token_t  in_tok_i,
  input logic       out_tok_valid_i,
  input logic       out_tok_ready_i,
  input logic [1:0] interp_req_i,
  input logic [1:0] interp_rsp_i
);

  typedef enum int {
    BusyIdle,
    BusySame,
    BusyOther
  } busy_e;

  covergroup cg_abort with function sample(int code, busy_e busy);
    cp_code : coverpoint code {
      bins aborted = {ErrAborted};
      bins reset   = {ErrSessionReset};
      bins fault   = {[ErrBadDescriptor:ErrWriteError]};
    }
    cp_busy : coverpoint busy {
      bins idle  = {BusyIdle};
      bins same  = {BusySame};
      bins other = {BusyOther};
    }
    x_kill  : cross cp_code, cp_busy;
  endgroup

  cg_abort abort_cover = new();

  int outstanding;
  int held_session [$];
  bit held_sb      [$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding = 0;
      held_session.delete();
      held_sb.delete();
    end else begin
      if (kill_valid_i) begin
        busy_e busy;
        int    oldest;
        oldest = -1;
        foreach (held_sb[i]) begin
          if (oldest < 0 && held_sb[i]) oldest = held_session[i];
        end
        if (outstanding == 0 && interp_req_i == '0) busy = BusyIdle;
        else if (oldest == int'(kill_i.session)) busy = BusySame;
        else busy = BusyOther;
        abort_cover.sample(int'(kill_i.code), busy);
      end

      outstanding += $countones(interp_req_i) - $countones(interp_rsp_i);
      if (in_tok_valid_i && in_tok_ready_i) begin
        held_session.push_back(int'(in_tok_i.job.session));
        held_sb.push_back(in_tok_i.kind == TokSb && !in_tok_i.kill);
      end
      if (out_tok_valid_i && out_tok_ready_i && held_sb.size() != 0) begin
        void'(held_session.pop_front());
        void'(held_sb.pop_front());
      end
    end
  end

endmodule
/* verilator lint_on BLKSEQ */

bind mme_frac tb_mme_cover_abort abort_cover_bind (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .kill_valid_i   (kill_valid_i),
  .kill_i         (kill_i),
  .in_tok_valid_i (in_tok_valid_i),
  .in_tok_ready_i (in_tok_ready_o),
  .in_tok_i       (in_tok_i),
  .out_tok_valid_i(out_tok_valid_o),
  .out_tok_ready_i(out_tok_ready_i),
  .interp_req_i   (interp_valid_o),
  .interp_rsp_i   (interp_valid_i)
);
