// ============================================================================
// mme_intref_emit.sv : token and partition result output buffer
// ============================================================================

`include "mme_assert.svh"

module mme_intref_emit
  import mme_pkg::*;
  import mme_intref_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input logic  kill_valid_i,
    input kill_t kill_i,

    input  logic                              load_valid_i,
    output logic                              load_ready_o,
    input  sb_token_t                         load_tok_i,
    input  block_centers_t                    load_blocks_i,
    input  part_result_t   [NumPartsRect-1:0] load_results_i,

    output logic           out_tok_valid_o,
    input  logic           out_tok_ready_i,
    output sb_token_t      out_tok_o,
    output block_centers_t out_blocks_o,
    output logic           out_part_valid_o,
    input  logic           out_part_ready_i,
    output part_result_t   out_part_o,

    output logic release_valid_o,
    output logic release_slot_o
);

  typedef enum logic [1:0] {
    EmitIdle,
    EmitToken,
    EmitBeats
  } emit_state_e;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic has_beats(sb_token_t tok);
    return tok.kind == TokSb && tok.job.search_en && !tok.kill;
  endfunction

  function automatic logic [PartIdxRectW-1:0] beat_count(sb_token_t tok);
    return tok.job.rect ? PartIdxRectW'(NumPartsRect) : PartIdxRectW'(NumParts);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // State
  // ==========================================================================

  emit_state_e                       state_q;
  sb_token_t                         tok_q;
  sb_token_t                         tok_killed;
  block_centers_t                    blocks_q;
  part_result_t   [NumPartsRect-1:0] bank_q;
  logic           [PartIdxRectW-1:0] beats_left_q;
  logic                              release_valid_q;
  logic                              release_slot_q;
  logic                              tok_fire;
  logic                              part_fire;
  logic                              load_fire;
  logic                              lost_beats;

  assign load_ready_o = (state_q == EmitIdle);
  assign load_fire    = load_valid_i && load_ready_o;
  assign tok_fire     = out_tok_valid_o && out_tok_ready_i;
  assign part_fire    = out_part_valid_o && out_part_ready_i;
  assign tok_killed   = apply_kill(tok_q, kill_valid_i, kill_i);

  // a kill that lands before the token leaves takes its beats and region slot
  // verilog_format: off
  assign lost_beats   = (state_q == EmitToken) && !tok_fire && has_beats(tok_q) &&
                        !has_beats(tok_killed);
  // verilog_format: on

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= EmitIdle;
      beats_left_q    <= '0;
      release_valid_q <= 1'b0;
      release_slot_q  <= 1'b0;
    end else begin
      release_valid_q <= lost_beats;
      release_slot_q  <= tok_q.region_slot;
      unique case (state_q)
        EmitIdle: begin
          if (load_fire) begin
            state_q <= EmitToken;
          end
        end
        EmitToken: begin
          if (tok_fire) begin
            if (has_beats(tok_q)) begin
              state_q      <= EmitBeats;
              beats_left_q <= beat_count(tok_q);
            end else begin
              state_q <= EmitIdle;
            end
          end
        end
        EmitBeats: begin
          if (part_fire) begin
            beats_left_q <= beats_left_q - PartIdxRectW'(1);
            if (beats_left_q == PartIdxRectW'(1)) begin
              state_q <= EmitIdle;
            end
          end
        end
        default: state_q <= EmitIdle;
      endcase
    end
  end

  // ==========================================================================
  // Token and results
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (load_fire) begin
      tok_q <= apply_kill(load_tok_i, kill_valid_i, kill_i);
    end else if (state_q == EmitToken && !tok_fire) begin
      tok_q <= tok_killed;
    end

    if (load_fire && has_beats(load_tok_i)) begin
      blocks_q <= load_blocks_i;
      bank_q   <= load_results_i;
    end else if (part_fire) begin
      for (int p = 0; p < NumPartsRect - 1; p++) begin
        bank_q[p] <= bank_q[p+1];
      end
    end
  end

  assign out_tok_valid_o  = (state_q == EmitToken);
  assign out_tok_o        = tok_q;
  assign out_blocks_o     = blocks_q;
  assign out_part_valid_o = (state_q == EmitBeats);
  assign out_part_o       = bank_q[0];
  assign release_valid_o  = release_valid_q;
  assign release_slot_o   = release_slot_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  sb_token_t tok_fixed;

  always_comb begin
    tok_fixed        = tok_q;
    tok_fixed.kill   = 1'b0;
    tok_fixed.status = ErrNone;
  end

  `MME_ASSERT_HANDSHAKE(a_out_tok, out_tok_valid_o, out_tok_ready_i, tok_fixed, clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_out_blocks, out_tok_valid_o, out_tok_ready_i, out_blocks_o, clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_out_part, out_part_valid_o, out_part_ready_i, out_part_o, clk_i, rst_ni)
  `MME_ASSERT(a_beats_bound, beats_left_q <= beat_count(tok_q), clk_i, rst_ni)
  `MME_ASSERT(a_one_channel, !(out_tok_valid_o && out_part_valid_o), clk_i, rst_ni)

endmodule
