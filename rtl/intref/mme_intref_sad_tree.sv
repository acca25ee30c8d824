// ============================================================================
// mme_intref_sad_tree.sv : 8x8 to 64x64 SAD tree and check accumulator
// ============================================================================

`include "mme_assert.svh"

module mme_intref_sad_tree
  import mme_pkg::*;
  import mme_intref_pkg::*;
#(
    localparam int unsigned Groups = SbSize / 4,
    localparam int unsigned Sum4W  = SampleW + 2
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        valid_i,
    input meta_t                                       meta_i,
    input logic  [PortRows-1:0][Groups-1:0][Sum4W-1:0] sum4_i,

    output logic                             sad8_valid_o,
    output logic  [          2:0]            sad8_row_o,
    output meta_t                            sad8_meta_o,
    output logic  [BlockCols-1:0][Sad8W-1:0] sad8_o,

    output logic                    sad16_valid_o,
    output logic  [1:0]             sad16_row_o,
    output meta_t                   sad16_meta_o,
    output logic  [3:0][Sad16W-1:0] sad16_o,

    output logic                    sad32_valid_o,
    output logic                    sad32_row_o,
    output meta_t                   sad32_meta_o,
    output logic  [1:0][Sad32W-1:0] sad32_o,

    output logic               sad64_valid_o,
    output meta_t              sad64_meta_o,
    output logic  [Sad64W-1:0] sad64_o,

    output logic                               sad16x8_valid_o,
    output logic [          2:0]               sad16x8_row_o,
    output logic [          3:0][Sad16x8W-1:0] sad16x8_o,
    output logic [BlockCols-1:0][Sad16x8W-1:0] sad8x16_o,

    output logic                      sad32x16_valid_o,
    output logic [1:0]                sad32x16_row_o,
    output logic [1:0][Sad32x16W-1:0] sad32x16_o,
    output logic [3:0][Sad32x16W-1:0] sad16x32_o,

    output logic                                sad64x32_valid_o,
    output logic                                sad64x32_row_o,
    output logic [Sad64x32W-1:0]                sad64x32_o,
    output logic [          1:0][Sad64x32W-1:0] sad32x64_o,

    output logic                             check_valid_o,
    output meta_t                            check_meta_o,
    output logic  [  Sad64W-1:0]             check_sad_o,
    output logic  [NumQuads-1:0][Sad32W-1:0] check_quad_o,

    output logic busy_o
);

  localparam int unsigned Sum16W = Sum4W + 2;
  localparam int unsigned Sum32W = Sum16W + 1;
  localparam int unsigned RowSumW = Sum16W + 2;

  // ==========================================================================
  // Stage 5: 4 rows by 8 columns in two halves
  // ==========================================================================

  logic                                   valid_5_q;
  meta_t                                  meta_5_q;
  logic  [BlockCols-1:0][1:0][Sum16W-1:0] sum16_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_5_q <= 1'b0;
    end else begin
      valid_5_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_5_q <= meta_i;
    for (int b = 0; b < BlockCols; b++) begin
      for (int h = 0; h < 2; h++) begin
        sum16_q[b][h] <= (Sum16W'(sum4_i[2*h][2*b])   + Sum16W'(sum4_i[2*h][2*b+1])) +
                         (Sum16W'(sum4_i[2*h+1][2*b]) + Sum16W'(sum4_i[2*h+1][2*b+1]));
      end
    end
  end

  // ==========================================================================
  // Stage 6: 8x8 blocks and check row sums
  // ==========================================================================

  // A row group with even index holds the top half of a block row.
  logic                               group_odd_5;
  logic                               sad8_valid_q;
  logic  [          2:0]              sad8_row_q;
  meta_t                              meta_6_q;
  logic                               check_6_q;
  logic  [BlockCols-1:0][ Sum32W-1:0] half8_q;
  logic  [BlockCols-1:0][  Sad8W-1:0] sad8_q;
  logic  [          1:0][RowSumW-1:0] row_sum_q;

  assign group_odd_5 = meta_5_q.row[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sad8_valid_q <= 1'b0;
      check_6_q    <= 1'b0;
    end else begin
      sad8_valid_q <= valid_5_q && !meta_5_q.check && group_odd_5;
      check_6_q    <= valid_5_q && meta_5_q.check;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_6_q   <= meta_5_q;
    sad8_row_q <= meta_5_q.row[RowGroupW-1:1];
    for (int b = 0; b < BlockCols; b++) begin
      if (valid_5_q && !meta_5_q.check && !group_odd_5) begin
        half8_q[b] <= Sum32W'(sum16_q[b][0]) + Sum32W'(sum16_q[b][1]);
      end
      sad8_q[b] <= Sad8W'(half8_q[b]) + Sad8W'(sum16_q[b][0]) + Sad8W'(sum16_q[b][1]);
    end

    // only row 0 of a check read is live, and it sits in sum16_q[b][0]
    for (int h = 0; h < 2; h++) begin
      row_sum_q[h] <= (RowSumW'(sum16_q[4*h][0])   + RowSumW'(sum16_q[4*h+1][0])) +
                      (RowSumW'(sum16_q[4*h+2][0]) + RowSumW'(sum16_q[4*h+3][0]));
    end
  end

  // ==========================================================================
  // Stage 7: 16x16 blocks and check accumulator
  // ==========================================================================

  logic                             sad16_valid_q;
  logic  [         1:0]             sad16_row_q;
  meta_t                            meta_7_q;
  logic  [         3:0][Sad16W-1:0] half16_q;
  logic  [         3:0][Sad16W-1:0] sad16_q;
  logic                             check_valid_q;
  logic  [  Sad64W-1:0]             check_sum_q;
  logic  [NumQuads-1:0][Sad32W-1:0] quad_sum_q;
  logic                             lower_6;

  assign lower_6 = meta_6_q.row[CheckRowW-1];

  logic                               sad16x8_valid_q;
  logic [          2:0]               sad16x8_row_q;
  logic [          3:0][Sad16x8W-1:0] sad16x8_q;
  logic [BlockCols-1:0][   Sad8W-1:0] upper8_q;
  logic [BlockCols-1:0][Sad16x8W-1:0] sad8x16_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sad16_valid_q   <= 1'b0;
      sad16x8_valid_q <= 1'b0;
      check_valid_q   <= 1'b0;
    end else begin
      sad16_valid_q   <= sad8_valid_q && sad8_row_q[0];
      sad16x8_valid_q <= sad8_valid_q;
      check_valid_q   <= check_6_q && meta_6_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_7_q    <= meta_6_q;
    sad16_row_q <= sad8_row_q[2:1];
    for (int q = 0; q < 4; q++) begin
      if (sad8_valid_q && !sad8_row_q[0]) begin
        half16_q[q] <= Sad16W'(sad8_q[2*q]) + Sad16W'(sad8_q[2*q+1]);
      end
      sad16_q[q] <= half16_q[q] + Sad16W'(sad8_q[2*q]) + Sad16W'(sad8_q[2*q+1]);
    end

    // rectangles of 8x8 pairs, held until the next 8x8 row
    if (sad8_valid_q) begin
      sad16x8_row_q <= sad8_row_q;
      for (int q = 0; q < 4; q++) begin
        sad16x8_q[q] <= Sad16x8W'(sad8_q[2*q]) + Sad16x8W'(sad8_q[2*q+1]);
      end
      for (int b = 0; b < BlockCols; b++) begin
        if (!sad8_row_q[0]) begin
          upper8_q[b] <= sad8_q[b];
        end else begin
          sad8x16_q[b] <= Sad16x8W'(upper8_q[b]) + Sad16x8W'(sad8_q[b]);
        end
      end
    end
    if (check_6_q) begin
      check_sum_q <= (meta_6_q.first ? '0 : check_sum_q) +
                     Sad64W'(row_sum_q[0]) + Sad64W'(row_sum_q[1]);
    end

    // quadrant sums, of which a quadrant check uses its own only
    for (int q = 0; q < NumQuads; q++) begin
      if (check_6_q) begin
        if (lower_6 == q[1]) begin
          quad_sum_q[q] <= (meta_6_q.first ? '0 : quad_sum_q[q]) + Sad32W'(row_sum_q[q%2]);
        end else if (meta_6_q.first) begin
          quad_sum_q[q] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Stage 8: 32x32 blocks
  // ==========================================================================

  logic                       sad32_valid_q;
  logic                       sad32_row_q;
  meta_t                      meta_8_q;
  logic  [1:0][   Sad32W-1:0] half32_q;
  logic  [1:0][   Sad32W-1:0] sad32_q;

  logic                       sad32x16_valid_q;
  logic  [1:0]                sad32x16_row_q;
  logic  [1:0][Sad32x16W-1:0] sad32x16_q;
  logic  [3:0][   Sad16W-1:0] upper16_q;
  logic  [3:0][Sad32x16W-1:0] sad16x32_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sad32_valid_q    <= 1'b0;
      sad32x16_valid_q <= 1'b0;
    end else begin
      sad32_valid_q    <= sad16_valid_q && sad16_row_q[0];
      sad32x16_valid_q <= sad16_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_8_q    <= meta_7_q;
    sad32_row_q <= sad16_row_q[1];
    for (int h = 0; h < 2; h++) begin
      if (sad16_valid_q && !sad16_row_q[0]) begin
        half32_q[h] <= Sad32W'(sad16_q[2*h]) + Sad32W'(sad16_q[2*h+1]);
      end
      sad32_q[h] <= half32_q[h] + Sad32W'(sad16_q[2*h]) + Sad32W'(sad16_q[2*h+1]);
    end

    // rectangles of 16x16 pairs
    if (sad16_valid_q) begin
      sad32x16_row_q <= sad16_row_q;
      for (int h = 0; h < 2; h++) begin
        sad32x16_q[h] <= Sad32x16W'(sad16_q[2*h]) + Sad32x16W'(sad16_q[2*h+1]);
      end
      for (int q = 0; q < 4; q++) begin
        if (!sad16_row_q[0]) begin
          upper16_q[q] <= sad16_q[q];
        end else begin
          sad16x32_q[q] <= Sad32x16W'(upper16_q[q]) + Sad32x16W'(sad16_q[q]);
        end
      end
    end
  end

  // ==========================================================================
  // Stage 9: 64x64 block
  // ==========================================================================

  logic                                 sad64_valid_q;
  meta_t                                meta_9_q;
  logic  [   Sad64W-1:0]                half64_q;
  logic  [   Sad64W-1:0]                sad64_q;

  logic                                 sad64x32_valid_q;
  logic                                 sad64x32_row_q;
  logic  [Sad64x32W-1:0]                sad64x32_q;
  logic  [          1:0][   Sad32W-1:0] upper32_q;
  logic  [          1:0][Sad64x32W-1:0] sad32x64_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sad64_valid_q    <= 1'b0;
      sad64x32_valid_q <= 1'b0;
    end else begin
      sad64_valid_q    <= sad32_valid_q && sad32_row_q;
      sad64x32_valid_q <= sad32_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_9_q <= meta_8_q;
    if (sad32_valid_q && !sad32_row_q) begin
      half64_q <= Sad64W'(sad32_q[0]) + Sad64W'(sad32_q[1]);
    end
    sad64_q <= half64_q + Sad64W'(sad32_q[0]) + Sad64W'(sad32_q[1]);

    // rectangles of 32x32 pairs
    if (sad32_valid_q) begin
      sad64x32_row_q <= sad32_row_q;
      sad64x32_q     <= Sad64x32W'(sad32_q[0]) + Sad64x32W'(sad32_q[1]);
      for (int h = 0; h < 2; h++) begin
        if (!sad32_row_q) begin
          upper32_q[h] <= sad32_q[h];
        end else begin
          sad32x64_q[h] <= Sad64x32W'(upper32_q[h]) + Sad64x32W'(sad32_q[h]);
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign sad8_valid_o = sad8_valid_q;
  assign sad8_row_o = sad8_row_q;
  assign sad8_meta_o = meta_6_q;
  assign sad8_o = sad8_q;

  assign sad16_valid_o = sad16_valid_q;
  assign sad16_row_o = sad16_row_q;
  assign sad16_meta_o = meta_7_q;
  assign sad16_o = sad16_q;

  assign sad32_valid_o = sad32_valid_q;
  assign sad32_row_o = sad32_row_q;
  assign sad32_meta_o = meta_8_q;
  assign sad32_o = sad32_q;

  assign sad64_valid_o = sad64_valid_q;
  assign sad64_meta_o = meta_9_q;
  assign sad64_o = sad64_q;

  assign sad16x8_valid_o = sad16x8_valid_q;
  assign sad16x8_row_o = sad16x8_row_q;
  assign sad16x8_o = sad16x8_q;
  assign sad8x16_o = sad8x16_q;

  assign sad32x16_valid_o = sad32x16_valid_q;
  assign sad32x16_row_o = sad32x16_row_q;
  assign sad32x16_o = sad32x16_q;
  assign sad16x32_o = sad16x32_q;

  assign sad64x32_valid_o = sad64x32_valid_q;
  assign sad64x32_row_o = sad64x32_row_q;
  assign sad64x32_o = sad64x32_q;
  assign sad32x64_o = sad32x64_q;

  assign check_valid_o = check_valid_q;
  assign check_meta_o = meta_7_q;
  assign check_sad_o = check_sum_q;
  assign check_quad_o = quad_sum_q;

  assign busy_o = valid_5_q || check_6_q || sad8_valid_q || sad16_valid_q || sad32_valid_q ||
                  sad64_valid_q || check_valid_q || sad16x8_valid_q || sad32x16_valid_q ||
                  sad64x32_valid_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  // the bottom half of a block row must follow its top half directly
  logic top_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_half_q <= 1'b0;
    end else begin
      top_half_q <= valid_5_q && !meta_5_q.check && !group_odd_5;
    end
  end

  `MME_ASSERT(a_group_order, !(valid_5_q && !meta_5_q.check && group_odd_5) || top_half_q, clk_i,
              rst_ni)

  // the select takes a rectangle's SAD in the cycle after its valid
  `MME_ASSERT(a_sad8_spaced, !(sad8_valid_q && sad16x8_valid_q), clk_i, rst_ni)

endmodule
