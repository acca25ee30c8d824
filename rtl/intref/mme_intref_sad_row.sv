// ============================================================================
// mme_intref_sad_row.sv : one port row of the integer SAD array
// ============================================================================

`include "mme_assert.svh"

module mme_intref_sad_row
  import mme_pkg::*;
  import mme_intref_pkg::*;
#(
    localparam int unsigned Groups = SbSize / 4,
    localparam int unsigned Sum4W  = SampleW + 2
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         valid_i,
    input  logic                                         check_i,
    input  logic                                         quad_i,
    input  logic          [NumQuarters-1:0][ ShiftW-1:0] shift_i,
    input  logic                                         live_i,
    input  logic          [     CountW-1:0]              cols_in_i,
    input  sample_row64_t                                cand_row_i,
    input  logic          [ RegionSize-1:0][SampleW-1:0] ref_row_i,
    input  sample_row64_t                                src_row_i,
    output logic          [     Groups-1:0][  Sum4W-1:0] sum4_o
);

  // ==========================================================================
  // Column shift and absolute differences
  // ==========================================================================

  logic [SbSize-1:0][SampleW-1:0] diff_d;
  logic [SbSize-1:0][SampleW-1:0] diff_q;

  for (genvar c = 0; c < SbSize; c++) begin : g_col
    // A pair read holds columns 4 to 43 of two quadrant regions, so the
    // left half starts 4 samples earlier than in region A and the right
    // half 4 samples later.
    localparam int unsigned BaseA = RegionMargin - SearchRadius;
    localparam int unsigned BasePair = (c < SbSize / 2) ? BaseA - PairColFirst :
                                                          BaseA + PairColFirst;
    localparam int unsigned Quarter = c / (SbSize / NumQuarters);
    logic [SampleW-1:0] shifted;
    logic [SampleW-1:0] ref_sample;
    logic [SampleW-1:0] source;
    logic               in_frame;

    // shift is 0..8
    always_comb begin
      shifted = '0;
      for (int step = 0; step < ShiftSteps; step++) begin
        if (shift_i[Quarter] == ShiftW'(step)) begin
          shifted = quad_i ? ref_row_i[BasePair+step+c] : ref_row_i[BaseA+step+c];
        end
      end
    end

    assign ref_sample = check_i ? cand_row_i[c] : shifted;
    assign source = src_row_i[c];
    assign in_frame = live_i && (CountW'(c) < cols_in_i);
    assign diff_d[c]  = !in_frame ? '0 :
                        (source > ref_sample) ? source - ref_sample : ref_sample - source;
  end

  always_ff @(posedge clk_i) begin
    diff_q <= diff_d;
  end

  // ==========================================================================
  // Sums of four columns
  // ==========================================================================

  logic [Groups-1:0][Sum4W-1:0] sum4_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < Groups; g++) begin
      sum4_q[g] <= (Sum4W'(diff_q[4*g])   + Sum4W'(diff_q[4*g+1])) +
                   (Sum4W'(diff_q[4*g+2]) + Sum4W'(diff_q[4*g+3]));
    end
  end

  assign sum4_o = sum4_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  for (genvar q = 0; q < NumQuarters; q++) begin : g_check
    `MME_ASSERT(a_shift_range, !valid_i || check_i || shift_i[q] < ShiftW'(ShiftSteps), clk_i,
                rst_ni)
  end

endmodule
