// ============================================================================
// tb_mme_cover_rect.sv : RECT tokens of several sessions in flight
// ============================================================================

// Searched SB tokens are followed from coarse search, where the top's nets
// are read, to the input of the result writer. Killed tokens keep their place
// in the token order, so every token taken at coarse search reaches the
// writer.
/* verilator lint_off BLKSEQ */
module tb_mme_cover_rect
  import mme_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input logic      tok_valid_i,
  input logic      tok_ready_i,
  input sb_token_t tok_i
);

  typedef enum int {
    FlightTwoSessions,
    FlightRectBehindClear,
    FlightClearBehindRect
  } flight_e;

  // Each bin is taken as a searched SB token leaves coarse search, against
  // the tokens still between coarse search and the result writer. The token
  // ahead is the youngest of those.
  covergroup cg_rect_flight with function sample(flight_e pair);
    cp_pair : coverpoint pair {
      bins two_sessions      = {FlightTwoSessions};
      bins rect_behind_clear = {FlightRectBehindClear};
      bins clear_behind_rect = {FlightClearBehindRect};
    }
  endgroup

  cg_rect_flight flight_cover = new();

  logic      coarse_valid;
  logic      coarse_ready;
  sb_token_t coarse_token;

  assign coarse_valid = $root.tb_mme_top.dut.coarse_tok_valid;
  assign coarse_ready = $root.tb_mme_top.dut.coarse_tok_ready;
  assign coarse_token = $root.tb_mme_top.dut.coarse_tok;

  // searched SB tokens in flight, oldest first
  longint flight_key     [$];
  int     flight_session [$];
  bit     flight_rect    [$];

  function automatic longint token_key(sb_token_t token);
    return (longint'({token.job.session, token.job.job_seq}) << SbIdxW) +
        longint'(token.sb_index);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_key.delete();
      flight_session.delete();
      flight_rect.delete();
    end else begin
      // leaving for the result writer
      if (tok_valid_i && tok_ready_i && tok_i.kind == TokSb) begin
        longint key;
        int     found;
        key   = token_key(tok_i);
        found = -1;
        foreach (flight_key[i]) begin
          if (found < 0 && flight_key[i] == key) found = i;
        end
        if (found >= 0) begin
          flight_key.delete(found);
          flight_session.delete(found);
          flight_rect.delete(found);
        end
      end

      // taken from coarse search
      if (coarse_valid && coarse_ready && coarse_token.kind == TokSb && !coarse_token.kill &&
          coarse_token.job.search_en) begin
        int session;
        bit rect;
        int ahead;
        session = int'(coarse_token.job.session);
        rect    = coarse_token.job.rect;
        ahead   = flight_key.size() - 1;
        if (rect) begin
          bit other;
          other = 1'b0;
          foreach (flight_rect[i]) begin
            if (flight_rect[i] && flight_session[i] != session) other = 1'b1;
          end
          if (other) flight_cover.sample(FlightTwoSessions);
        end
        if (ahead >= 0 && flight_session[ahead] != session && flight_rect[ahead] != rect) begin
          flight_cover.sample(rect ? FlightRectBehindClear : FlightClearBehindRect);
        end
        flight_key.push_back(token_key(coarse_token));
        flight_session.push_back(session);
        flight_rect.push_back(rect);
      end
    end
  end

endmodule
/* verilator lint_on BLKSEQ */

bind mme_result tb_mme_cover_rect rect_cover_bind (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .tok_valid_i(in_tok_valid_i),
  .tok_ready_i(in_tok_ready_o),
  .tok_i      (in_tok_i)
);
