// ============================================================================
// mme_intref_sad_array.sv : 256 masked absolute differences per cycle
// ============================================================================

`include "mme_assert.svh"

module mme_intref_sad_array
  import mme_pkg::*;
  import mme_intref_pkg::*;
#(
    localparam int unsigned Groups = SbSize / 4,
    localparam int unsigned Sum4W  = SampleW + 2
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      valid_i,
    input  meta_t                                                     meta_i,
    input  logic          [NumQuarters-1:0][ CostSumW-1:0]            cost_sum_i,
    input  logic          [NumQuarters-1:0][CostTermW-1:0]            cost_term_i,
    input  sample_row64_t                                             cand_row_i,
    input  region_rows_t                                              ref_rows_i,
    input  source_rows_t                                              src_rows_i,
    input  logic          [     CountW-1:0]                           cols_in_i,
    input  logic          [     CountW-1:0]                           rows_in_i,
    output logic                                                      valid_o,
    output meta_t                                                     meta_o,
    output logic          [   PortRows-1:0][   Groups-1:0][Sum4W-1:0] sum4_o,
    output logic                                                      busy_o
);

  // ==========================================================================
  // Read latency
  // ==========================================================================

  logic  valid_1_q;
  logic  valid_2_q;
  meta_t meta_1_q;
  meta_t meta_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q <= 1'b0;
      valid_2_q <= 1'b0;
    end else begin
      valid_1_q <= valid_i;
      valid_2_q <= valid_1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_1_q <= meta_i;
    meta_2_q <= meta_1_q;
  end

  // ==========================================================================
  // Port rows
  // ==========================================================================

  for (genvar j = 0; j < PortRows; j++) begin : g_row
    logic [CountW-1:0] row_index;
    logic              row_live;

    assign row_index = meta_2_q.check ? CountW'(meta_2_q.row) :
                                        CountW'({meta_2_q.row[RowGroupW-1:0], 2'(j)});
    assign row_live = (row_index < rows_in_i) && (!meta_2_q.check || j == 0);

    mme_intref_sad_row u_row (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (valid_2_q),
        .check_i   (meta_2_q.check),
        .quad_i    (meta_2_q.quad),
        .shift_i   (meta_2_q.shift),
        .live_i    (row_live),
        .cols_in_i (cols_in_i),
        .cand_row_i(cand_row_i),
        .ref_row_i (ref_rows_i[j]),
        .src_row_i (src_rows_i[j]),
        .sum4_o    (sum4_o[j])
    );
  end

  // ==========================================================================
  // Difference and sum stages
  // ==========================================================================

  logic  valid_3_q;
  logic  valid_4_q;
  meta_t meta_3_q;
  meta_t meta_4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_3_q <= 1'b0;
      valid_4_q <= 1'b0;
    end else begin
      valid_3_q <= valid_2_q;
      valid_4_q <= valid_3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_3_q           <= meta_2_q;
    meta_3_q.cost_sum  <= cost_sum_i;
    meta_3_q.cost_term <= cost_term_i;
    meta_4_q           <= meta_3_q;
  end

  assign valid_o = valid_4_q;
  assign meta_o  = meta_4_q;
  assign busy_o  = valid_1_q || valid_2_q || valid_3_q || valid_4_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT(a_block_plain, !valid_2_q || !(meta_2_q.block && meta_2_q.quad), clk_i, rst_ni)
  `MME_ASSERT(a_cols_range, !valid_2_q || (cols_in_i != '0 && cols_in_i <= CountW'(SbSize)), clk_i,
              rst_ni)

endmodule
