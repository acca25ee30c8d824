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
  // Column shift and absolute differences
  // ==========================================================================

  logic [PortRows-1:0][SbSize-1:0][SampleW-1:0] ref_samples;
  logic [PortRows-1:0][SbSize-1:0]              in_frame;
  logic [PortRows-1:0][SbSize-1:0][SampleW-1:0] diff_d;

  for (genvar j = 0; j < PortRows; j++) begin : g_row
    logic [CountW-1:0] row_index;
    logic              row_live;

    assign row_index = meta_2_q.check ? CountW'(meta_2_q.row) :
                                        CountW'({meta_2_q.row[RowGroupW-1:0], 2'(j)});
    assign row_live = (row_index < rows_in_i) && (!meta_2_q.check || j == 0);

    for (genvar c = 0; c < SbSize; c++) begin : g_col
      // A pair read holds columns 4 to 43 of two quadrant regions, so the
      // left half starts 4 samples earlier than in region A and the right
      // half 4 samples later.
      localparam int unsigned BaseA = RegionMargin - SearchRadius;
      localparam int unsigned BasePair = (c < SbSize / 2) ? BaseA - PairColFirst :
                                                            BaseA + PairColFirst;
      localparam int unsigned Quarter = c / (SbSize / NumQuarters);
      logic [SampleW-1:0] source;
      logic [SampleW-1:0] shifted;

      // shift is 0..8
      always_comb begin
        shifted = '0;
        for (int step = 0; step < ShiftSteps; step++) begin
          if (meta_2_q.shift[Quarter] == ShiftW'(step)) begin
            shifted = meta_2_q.quad ? ref_rows_i[j][BasePair+step+c] : ref_rows_i[j][BaseA+step+c];
          end
        end
      end

      assign ref_samples[j][c] = meta_2_q.check ? cand_row_i[c] : shifted;
      assign source = src_rows_i[j][c];
      assign in_frame[j][c] = row_live && (CountW'(c) < cols_in_i);
      assign diff_d[j][c]      = !in_frame[j][c]         ? '0 :
                                 (source > ref_samples[j][c]) ? source - ref_samples[j][c] :
                                                                ref_samples[j][c] - source;
    end
  end

  logic                                          valid_3_q;
  meta_t                                         meta_3_q;
  logic  [PortRows-1:0][SbSize-1:0][SampleW-1:0] diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_3_q <= 1'b0;
    end else begin
      valid_3_q <= valid_2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_3_q           <= meta_2_q;
    meta_3_q.cost_sum  <= cost_sum_i;
    meta_3_q.cost_term <= cost_term_i;
    diff_q             <= diff_d;
  end

  // ==========================================================================
  // Sums of four columns
  // ==========================================================================

  logic                                        valid_4_q;
  meta_t                                       meta_4_q;
  logic  [PortRows-1:0][Groups-1:0][Sum4W-1:0] sum4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_4_q <= 1'b0;
    end else begin
      valid_4_q <= valid_3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_4_q <= meta_3_q;
    for (int j = 0; j < PortRows; j++) begin
      for (int g = 0; g < Groups; g++) begin
        sum4_q[j][g] <= (Sum4W'(diff_q[j][4*g])   + Sum4W'(diff_q[j][4*g+1])) +
                        (Sum4W'(diff_q[j][4*g+2]) + Sum4W'(diff_q[j][4*g+3]));
      end
    end
  end

  assign valid_o = valid_4_q;
  assign meta_o  = meta_4_q;
  assign sum4_o  = sum4_q;
  assign busy_o  = valid_1_q || valid_2_q || valid_3_q || valid_4_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  // verilog_format: off
  `MME_ASSERT(a_shift_range, !valid_2_q || meta_2_q.check ||
              (meta_2_q.shift[0] < ShiftW'(ShiftSteps) && meta_2_q.shift[1] < ShiftW'(ShiftSteps) &&
               meta_2_q.shift[2] < ShiftW'(ShiftSteps) && meta_2_q.shift[3] < ShiftW'(ShiftSteps)),
              clk_i, rst_ni)
  `MME_ASSERT(a_block_plain, !valid_2_q || !(meta_2_q.block && meta_2_q.quad), clk_i, rst_ni)
  // verilog_format: on
  `MME_ASSERT(a_cols_range, !valid_2_q || (cols_in_i != '0 && cols_in_i <= CountW'(SbSize)), clk_i,
              rst_ni)

endmodule
