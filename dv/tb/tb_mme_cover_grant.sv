// ============================================================================
// tb_mme_cover_grant.sv : scheduler grants by rule of service
// ============================================================================

// The rule of a grant is read from the scheduler's granted_kind_q, which is
// 0 for a live session with a cap token, 1 for VoD and 2 for a live session
// in rotation without a token.
module tb_mme_cover_grant
  import mme_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         grant_valid_i,
  input logic         grant_ready_i,
  input grant_t       grant_i,
  input logic [1:0]   kind_i
);

  covergroup cg_grant with function sample(int kind, int count);
    cp_rule  : coverpoint kind {
      bins live_token    = {0};
      bins vod           = {1};
      bins live_rotation = {2};
    }
    cp_count : coverpoint count {
      bins one  = {1};
      bins some = {[2:7]};
      bins full = {8};
    }
    x_rule   : cross cp_rule, cp_count;
  endgroup

  cg_grant grant_cover = new();

  always @(posedge clk_i) begin
    if (rst_ni && grant_valid_i && grant_ready_i) begin
      grant_cover.sample(int'(kind_i), int'(grant_i.count));
    end
  end

endmodule

bind mme_sched tb_mme_cover_grant grant_cover_bind (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .grant_valid_i(grant_valid_o),
  .grant_ready_i(grant_ready_i),
  .grant_i      (grant_o),
  .kind_i       (granted_kind_q)
);
