// ============================================================================
// mme_intref_rank.sv : center A and quadrant centers from the checks
// ============================================================================

`include "mme_assert.svh"

module mme_intref_rank
  import mme_pkg::*;
  import mme_intref_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                             check_valid_i,
    input meta_t                            check_meta_i,
    input logic  [  Sad64W-1:0]             check_sad_i,
    input logic  [NumQuads-1:0][Sad32W-1:0] check_quad_i,

    output int_mv_t    center_a_o,
    output quad_list_t center_b_o,
    output logic       busy_o
);

  // ==========================================================================
  // Cost of each check
  // ==========================================================================

  // Only the check fields and the left-half cost are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            jc_valid_q;
  meta_t                           jc_meta_q;
  logic  [   CostW-1:0]            jc_q;
  logic  [NumQuads-1:0][CostW-1:0] jq_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jc_valid_q <= 1'b0;
    end else begin
      jc_valid_q <= check_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    jc_meta_q <= check_meta_i;
    jc_q      <= CostW'(check_sad_i) + CostW'(check_meta_i.cost_term[0]);
    for (int q = 0; q < NumQuads; q++) begin
      jq_q[q] <= CostW'(check_quad_i[q]) + CostW'(check_meta_i.cost_term[0]);
    end
  end

  // ==========================================================================
  // Center A on the 64x64 partition
  // ==========================================================================

  key_t keyc;
  key_t best_a_q;
  logic restart;
  logic whole;

  assign keyc    = make_key(jc_q, jc_meta_q.cost_sum[0], jc_meta_q.vec[0]);
  assign restart = (jc_meta_q.cand == '0);
  assign whole   = (jc_meta_q.cand < CheckIdxW'(NumCands));

  always_ff @(posedge clk_i) begin
    if (jc_valid_q && whole && (restart || keyc < best_a_q)) begin
      best_a_q <= keyc;
    end
  end

  assign center_a_o = key_vec(best_a_q);

  // ==========================================================================
  // Two best distinct vectors per quadrant
  // ==========================================================================

  // Equal keys mean equal vectors, so a repeated candidate never displaces
  // anything, and at most one of the two kept equals A.
  for (genvar q = 0; q < NumQuads; q++) begin : g_quad
    key_t    keyq;
    logic    joins;
    key_t    first_q;
    key_t    second_q;
    logic    second_valid_q;
    int_mv_t first_vec;

    assign keyq  = make_key(jq_q[q], jc_meta_q.cost_sum[0], jc_meta_q.vec[0]);
    assign joins = jc_valid_q && (whole || jc_meta_q.cand == CheckIdxW'(NumCands + q));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        second_valid_q <= 1'b0;
      end else if (joins) begin
        if (restart) begin
          second_valid_q <= 1'b0;
        end else if (keyq != first_q) begin
          second_valid_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (joins) begin
        if (restart) begin
          first_q <= keyq;
        end else if (keyq < first_q) begin
          first_q  <= keyq;
          second_q <= first_q;
        end else if (keyq != first_q && (!second_valid_q || keyq < second_q)) begin
          second_q <= keyq;
        end
      end
    end

    assign first_vec = key_vec(first_q);

    always_comb begin
      if (first_vec != center_a_o) begin
        center_b_o[q] = first_vec;
      end else if (second_valid_q) begin
        center_b_o[q] = key_vec(second_q);
      end else begin
        center_b_o[q] = center_a_o;
      end
    end

    `MME_ASSERT(a_rank_order, !second_valid_q || first_q < second_q, clk_i, rst_ni)
  end

  assign busy_o = jc_valid_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT(a_check_index, !jc_valid_q || jc_meta_q.cand < CheckIdxW'(NumChecks), clk_i, rst_ni)

endmodule
