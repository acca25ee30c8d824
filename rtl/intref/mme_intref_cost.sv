// ============================================================================
// mme_intref_cost.sv : lambda-weighted vector cost pipeline
// ============================================================================

`include "mme_assert.svh"

module mme_intref_cost
  import mme_pkg::*;
  import mme_intref_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  int_mv_t                     vec_i,
    input  cost_table_t                 table_i,
    input  logic        [  LambdaW-1:0] lambda_i,
    output logic        [ CostSumW-1:0] cost_sum_o,
    output logic        [CostTermW-1:0] cost_term_o
);

  // The multiply is split at bit LowW of C, one partial product per half.
  localparam int unsigned LowW = 5;
  localparam int unsigned HighW = CostSumW - LowW;
  localparam int unsigned ProductW = LambdaW + CostSumW;

  // ==========================================================================
  // Stage 1: table lookup
  // ==========================================================================

  logic [         3:0] index_x;
  logic [         3:0] index_y;
  logic [CostSumW-1:0] cost_sum_q;

  assign index_x = cost_index(MvW'(vec_i.x) <<< 3);
  assign index_y = cost_index(MvW'(vec_i.y) <<< 3);

  always_ff @(posedge clk_i) begin
    cost_sum_q <= CostSumW'(table_i[index_x]) + CostSumW'(table_i[index_y]);
  end

  // ==========================================================================
  // Stage 2: partial products
  // ==========================================================================

  logic [ LambdaW+LowW-1:0] product_low_q;
  logic [LambdaW+HighW-1:0] product_high_q;
  logic [     CostSumW-1:0] cost_sum_2_q;

  always_ff @(posedge clk_i) begin
    product_low_q <= (LambdaW + LowW)'(lambda_i) * (LambdaW + LowW)'(cost_sum_q[LowW-1:0]);
    product_high_q <= (LambdaW + HighW)'(lambda_i) *
                      (LambdaW + HighW)'(cost_sum_q[CostSumW-1:LowW]);
    cost_sum_2_q <= cost_sum_q;
  end

  // ==========================================================================
  // Stage 3: combine and scale
  // ==========================================================================

  // the low bits fall away in the scale by 2^-8
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductW-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign product     = ProductW'(product_low_q) + (ProductW'(product_high_q) << LowW);
  assign cost_term_o = product[ProductW-1:CostShift];
  assign cost_sum_o  = cost_sum_2_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic [1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  `MME_ASSERT(a_cost_known, !valid_q[1] || !$isunknown({cost_sum_o, cost_term_o}), clk_i, rst_ni)

endmodule
