// ============================================================================
// mme_intref_block.sv : block pass vectors and region codes
// ============================================================================

`include "mme_assert.svh"

module mme_intref_block
  import mme_pkg::*;
  import mme_intref_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // held token and centers
    input logic                         load_i,
    input block_centers_t               blocks_i,
    input logic           [RangeXW-1:0] range_x_i,
    input logic           [RangeYW-1:0] range_y_i,

    // scan position
    input logic                    second_i,
    input logic    [BlockRowW-1:0] block_row_i,
    input int_mv_t                 step_i,

    // one entry per quarter of the array
    output int_mv_t      [NumQuarters-1:0]             vec_o,
    output logic         [NumQuarters-1:0]             live_o,
    output part_region_e [NumQuarters-1:0]             region_o,
    output logic         [NumQuarters-1:0][ShiftW-1:0] shift_o
);

  function automatic int_mv_t center_of(block_centers_t blocks, logic second, int unsigned block);
    return second ? blocks.second[block] : blocks.first[block];
  endfunction

  function automatic logic all_in_range(block_centers_t blocks, bound_t limit_x, bound_t limit_y);
    logic result;
    result = 1'b1;
    for (int k = 0; k < NumBlocks; k++) begin
      for (int n = 0; n < BlockCenters; n++) begin
        automatic int_mv_t center = center_of(blocks, 1'(n), k);
        result &= (bound_t'(center.x) <= limit_x) && (bound_t'(center.x) >= -limit_x) &&
                  (bound_t'(center.y) <= limit_y) && (bound_t'(center.y) >= -limit_y);
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Quarter decode
  // ==========================================================================

  bound_t limit_x;
  bound_t limit_y;

  assign limit_x = bound_t'(range_x_i);
  assign limit_y = bound_t'(range_y_i);

  for (genvar b = 0; b < NumQuarters; b++) begin : g_quarter
    logic    [BlockNumW-1:0] block;
    int_mv_t                 center;
    bound_t                  x;
    bound_t                  y;

    assign block = {block_row_i, QuarterW'(b)};
    assign center = second_i ? blocks_i.second[block] : blocks_i.first[block];
    assign x = bound_t'(center.x) + bound_t'(step_i.x);
    assign y = bound_t'(center.y) + bound_t'(step_i.y);

    assign vec_o[b].x = IntMvW'(x);
    assign vec_o[b].y = IntMvW'(y);
    assign live_o[b] = (x <= limit_x) && (x >= -limit_x) && (y <= limit_y) && (y >= -limit_y);
    assign region_o[b] = second_i ? PartRegionK1 : PartRegionK0;

    // lane 4 + 18 b + dx + 1 for array column 16 b, the region A select at
    // step 2 b + dx + 1
    assign shift_o[b] = ShiftW'(2 * b + 1) + ShiftW'(step_i.x);
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT(a_centers_in_range, !load_i || all_in_range(blocks_i, limit_x, limit_y), clk_i,
              rst_ni)

endmodule
