// ============================================================================
// mme_frac_cost.sv : vector cost terms for the J comparison
// ============================================================================

`include "mme_assert.svh"

module mme_frac_cost
  import mme_pkg::*;
  import mme_frac_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  mv_t                         mv_i,
    input  logic        [  LambdaW-1:0] lambda_i,
    input  cost_table_t                 cost_i,
    output logic        [ CostSumW-1:0] csum_o,
    output logic        [WeightedW-1:0] weighted_o
);

  logic [        CostSumW-1:0] csum_d;
  logic [        CostSumW-1:0] csum_q;
  logic [        CostSumW-1:0] csum_dly_q;
  logic [LambdaW+CostSumW-1:0] product;
  logic [       WeightedW-1:0] weighted_q;

  // ==========================================================================
  // Table lookup
  // ==========================================================================

  always_comb begin
    csum_d = CostSumW'(cost_i[cost_index(mv_i.x)]) + CostSumW'(cost_i[cost_index(mv_i.y)]);
  end

  // ==========================================================================
  // Lambda weighting
  // ==========================================================================

  assign product = lambda_i * csum_q;

  always_ff @(posedge clk_i) begin
    csum_q     <= csum_d;
    csum_dly_q <= csum_q;
    weighted_q <= WeightedW'(product >> 8);
  end

  assign csum_o     = csum_dly_q;
  assign weighted_o = weighted_q;

  `MME_ASSERT(a_csum_bound, csum_q <= CostSumW'(2 * ((1 << CostEntryW) - 1)), clk_i, rst_ni)

endmodule
