// ============================================================================
// mme_intref_scan.sv : search windows and read issue
// ============================================================================

`include "mme_assert.svh"

module mme_intref_scan
  import mme_pkg::*;
  import mme_intref_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // held token
    input logic           [ PartitionW-1:0] partition_i,
    input logic           [SourceSlotW-1:0] src_slot_i,
    input logic                             region_slot_i,
    input logic           [     SbColW-1:0] sb_x_i,
    input logic           [     SbRowW-1:0] sb_y_i,
    input logic           [    RangeXW-1:0] range_x_i,
    input logic           [    RangeYW-1:0] range_y_i,
    input cand_list_t                       cands_i,
    input quad_list_t                       quads_i,
    input int_mv_t                          center_a_i,
    input quad_list_t                       center_b_i,
    input block_centers_t                   blocks_i,
    input logic                             load_blocks_i,

    // scan counters
    input logic                    issue_check_i,
    input logic                    issue_search_i,
    input logic                    issue_block_i,
    input logic    [CheckIdxW-1:0] cand_i,
    input logic    [CheckRowW-1:0] check_row_i,
    input logic                    pass_i,
    input logic                    quad_row_i,
    input int_mv_t                 position_i,
    input logic    [RowGroupW-1:0] group_i,
    input logic                    first_i,
    input logic                    second_i,

    // windows: 0 around A in vectors, 1 and 2 per quadrant row in offsets
    output bound_t [2:0] low_x_o,
    output bound_t [2:0] high_x_o,
    output bound_t [2:0] low_y_o,
    output bound_t [2:0] high_y_o,
    output logic   [1:0] quad_row_live_o,

    // reads
    output logic           issue_valid_o,
    output meta_t          issue_meta_o,
    output logic           cand_rd_valid_o,
    output cand_rd_req_t   cand_rd_o,
    output logic           reg_rd_valid_o,
    output region_rd_req_t reg_rd_o,
    output logic           src_rd_valid_o,
    output src_rd_req_t    src_rd_o
);

  localparam bound_t Radius = bound_t'(SearchRadius);

  function automatic bound_t clip_low(bound_t value, bound_t limit);
    return (value < -limit) ? -limit : value;
  endfunction

  function automatic bound_t clip_high(bound_t value, bound_t limit);
    return (value > limit) ? limit : value;
  endfunction

  // ==========================================================================
  // Window around A
  // ==========================================================================

  bound_t limit_x;
  bound_t limit_y;

  assign limit_x = bound_t'(range_x_i);
  assign limit_y = bound_t'(range_y_i);

  always_ff @(posedge clk_i) begin
    low_x_o[0]  <= clip_low(bound_t'(center_a_i.x) - Radius, limit_x);
    high_x_o[0] <= clip_high(bound_t'(center_a_i.x) + Radius, limit_x);
    low_y_o[0]  <= clip_low(bound_t'(center_a_i.y) - Radius, limit_y);
    high_y_o[0] <= clip_high(bound_t'(center_a_i.y) + Radius, limit_y);
  end

  // ==========================================================================
  // Quadrant windows in offsets from their centers
  // ==========================================================================

  bound_t [NumQuads-1:0] quad_low_x_q;
  bound_t [NumQuads-1:0] quad_high_x_q;
  bound_t [NumQuads-1:0] quad_low_y_q;
  bound_t [NumQuads-1:0] quad_high_y_q;
  logic   [NumQuads-1:0] quad_active_q;

  // A quadrant whose center equals A gets no scan, because its square is
  // already searched.
  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NumQuads; q++) begin
      automatic bound_t middle_x = bound_t'(center_b_i[q].x);
      automatic bound_t middle_y = bound_t'(center_b_i[q].y);
      quad_low_x_q[q]  <= clip_low(middle_x - Radius, limit_x) - middle_x;
      quad_high_x_q[q] <= clip_high(middle_x + Radius, limit_x) - middle_x;
      quad_low_y_q[q]  <= clip_low(middle_y - Radius, limit_y) - middle_y;
      quad_high_y_q[q] <= clip_high(middle_y + Radius, limit_y) - middle_y;
      quad_active_q[q] <= (center_b_i[q] != center_a_i);
    end
  end

  // union of the two quadrants of a row
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < 2; r++) begin
      automatic int unsigned left = 2 * r;
      automatic int unsigned right = 2 * r + 1;
      if (!quad_active_q[left]) begin
        low_x_o[1+r]  <= quad_low_x_q[right];
        high_x_o[1+r] <= quad_high_x_q[right];
        low_y_o[1+r]  <= quad_low_y_q[right];
        high_y_o[1+r] <= quad_high_y_q[right];
      end else if (!quad_active_q[right]) begin
        low_x_o[1+r]  <= quad_low_x_q[left];
        high_x_o[1+r] <= quad_high_x_q[left];
        low_y_o[1+r]  <= quad_low_y_q[left];
        high_y_o[1+r] <= quad_high_y_q[left];
      end else begin
        low_x_o[1+r]  <= (quad_low_x_q[left] < quad_low_x_q[right]) ?
                         quad_low_x_q[left] : quad_low_x_q[right];
        high_x_o[1+r] <= (quad_high_x_q[left] > quad_high_x_q[right]) ?
                         quad_high_x_q[left] : quad_high_x_q[right];
        low_y_o[1+r]  <= (quad_low_y_q[left] < quad_low_y_q[right]) ?
                         quad_low_y_q[left] : quad_low_y_q[right];
        high_y_o[1+r] <= (quad_high_y_q[left] > quad_high_y_q[right]) ?
                         quad_high_y_q[left] : quad_high_y_q[right];
      end
      quad_row_live_o[r] <= quad_active_q[left] || quad_active_q[right];
    end
  end

  // ==========================================================================
  // Position decode
  // ==========================================================================

  int_mv_t                  cand_vec;
  logic                     check_first;
  logic                     check_last;
  bound_t                   offset_x;
  bound_t                   offset_y;
  int_mv_t [           1:0] half_vec;
  logic    [           1:0] half_live;
  logic    [RegionRowW-1:0] region_row;
  logic    [RegionRowW-1:0] block_region_row;

  always_comb begin
    if (cand_i < CheckIdxW'(NumCands)) begin
      cand_vec    = cands_i[cand_i[CandIdxW-1:0]];
      check_first = (check_row_i == '0);
      check_last  = (check_row_i == CheckRowW'(SbSize - 1));
    end else begin
      cand_vec    = quads_i[QuadIdxW'(cand_i - CheckIdxW'(NumCands))];
      check_first = (check_row_i[CheckRowW-2:0] == '0);
      check_last  = (check_row_i[CheckRowW-2:0] == '1);
    end
  end

  // offset from the center in the shift and row sense: x in 0..8, y in 4..12
  always_comb begin
    if (pass_i) begin
      offset_x = bound_t'(position_i.x) + Radius;
      offset_y = bound_t'(position_i.y) + bound_t'(RegionMargin);
    end else begin
      offset_x = bound_t'(position_i.x) - bound_t'(center_a_i.x) + Radius;
      offset_y = bound_t'(position_i.y) - bound_t'(center_a_i.y) + bound_t'(RegionMargin);
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic   [QuadIdxW-1:0] quad;
    bound_t                step_x;
    bound_t                step_y;

    assign quad   = {quad_row_i, 1'(h)};
    assign step_x = bound_t'(position_i.x);
    assign step_y = bound_t'(position_i.y);

    always_comb begin
      if (pass_i) begin
        half_vec[h].x = center_b_i[quad].x + position_i.x;
        half_vec[h].y = center_b_i[quad].y + position_i.y;
        half_live[h]   = quad_active_q[quad] &&
                         step_x >= quad_low_x_q[quad] && step_x <= quad_high_x_q[quad] &&
                         step_y >= quad_low_y_q[quad] && step_y <= quad_high_y_q[quad];
      end else begin
        half_vec[h]  = position_i;
        half_live[h] = 1'b1;
      end
    end
  end

  // The pass around A offers every vector of its square with the key that a
  // quadrant pass would give it, and a held entry is replaced only by a
  // strictly lower key. A quadrant-pass winner therefore lies outside the
  // square of A and takes code B.
  part_region_e search_region;

  assign search_region = pass_i ? PartRegionB : PartRegionA;

  // a quadrant region starts at the quadrant's first source row
  logic [RowGroupW-1:0] region_group;

  assign region_group = pass_i ? {1'b0, group_i[RowGroupW-2:0]} : group_i;
  assign region_row = RegionRowW'({region_group, 2'b00}) + RegionRowW'(offset_y);

  // a block region starts 5 rows above its block
  assign block_region_row = RegionRowW'({group_i[QuarterW-1:0], 2'b00}) +
                            RegionRowW'(BlockMargin) + RegionRowW'(position_i.y);

  // ==========================================================================
  // Block pass decode
  // ==========================================================================

  int_mv_t      [NumQuarters-1:0]             block_vec;
  logic         [NumQuarters-1:0]             block_live;
  part_region_e [NumQuarters-1:0]             block_region;
  logic         [NumQuarters-1:0][ShiftW-1:0] block_shift;

  mme_intref_block u_block (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (load_blocks_i),
      .blocks_i   (blocks_i),
      .range_x_i  (range_x_i),
      .range_y_i  (range_y_i),
      .second_i   (second_i),
      .block_row_i(group_i[RowGroupW-1:QuarterW]),
      .step_i     (position_i),
      .vec_o      (block_vec),
      .live_o     (block_live),
      .region_o   (block_region),
      .shift_o    (block_shift)
  );

  // ==========================================================================
  // Read issue
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_o   <= 1'b0;
      cand_rd_valid_o <= 1'b0;
      reg_rd_valid_o  <= 1'b0;
      src_rd_valid_o  <= 1'b0;
      issue_meta_o    <= '0;
    end else begin
      issue_valid_o   <= issue_check_i || issue_search_i || issue_block_i;
      cand_rd_valid_o <= issue_check_i;
      reg_rd_valid_o  <= issue_search_i || issue_block_i;
      src_rd_valid_o  <= issue_check_i || issue_search_i || issue_block_i;
      if (issue_check_i) begin
        issue_meta_o       <= '0;
        issue_meta_o.check <= 1'b1;
        issue_meta_o.first <= check_first;
        issue_meta_o.last  <= check_last;
        issue_meta_o.row   <= check_row_i;
        issue_meta_o.cand  <= cand_i;
        issue_meta_o.live  <= '1;
        issue_meta_o.vec   <= {NumQuarters{cand_vec}};
      end else if (issue_search_i) begin
        issue_meta_o        <= '0;
        issue_meta_o.first  <= first_i;
        issue_meta_o.quad   <= pass_i;
        issue_meta_o.row    <= CheckRowW'(group_i);
        issue_meta_o.live   <= {{2{half_live[1]}}, {2{half_live[0]}}};
        issue_meta_o.region <= {NumQuarters{search_region}};
        issue_meta_o.vec    <= {{2{half_vec[1]}}, {2{half_vec[0]}}};
        issue_meta_o.shift  <= {NumQuarters{ShiftW'(offset_x)}};
      end else if (issue_block_i) begin
        issue_meta_o        <= '0;
        issue_meta_o.block  <= 1'b1;
        issue_meta_o.row    <= CheckRowW'(group_i);
        issue_meta_o.live   <= block_live;
        issue_meta_o.region <= block_region;
        issue_meta_o.vec    <= block_vec;
        issue_meta_o.shift  <= block_shift;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cand_rd_o.partition <= partition_i;
    cand_rd_o.x <= FrameCoordW'({sb_x_i, 6'b0}) + FrameCoordW'(cand_vec.x);
    cand_rd_o.y         <= FrameCoordW'({sb_y_i, 6'b0}) + FrameCoordW'(cand_vec.y) +
                           FrameCoordW'(check_row_i);
    reg_rd_o.slot <= region_slot_i;
    if (issue_block_i) begin
      reg_rd_o.region <= RegionKRow;
      reg_rd_o.pair   <= 1'b0;
      reg_rd_o.second <= second_i;
      reg_rd_o.block  <= {group_i[RowGroupW-1:QuarterW], QuarterW'(0)};
      reg_rd_o.row    <= block_region_row;
    end else begin
      reg_rd_o.region <= !pass_i ? RegionA : (quad_row_i ? RegionB2 : RegionB0);
      reg_rd_o.pair   <= pass_i;
      reg_rd_o.second <= 1'b0;
      reg_rd_o.block  <= '0;
      reg_rd_o.row    <= region_row;
    end
    src_rd_o.slot <= src_slot_i;
    src_rd_o.row  <= issue_check_i ? check_row_i : {group_i, 2'b00};
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT(
      a_search_window,
      !issue_search_i || (offset_x >= 0 && offset_x <= 8 && offset_y >= 4 && offset_y <= 12),
      clk_i, rst_ni)
  `MME_ASSERT(a_quad_group, !(issue_search_i && pass_i) || group_i[RowGroupW-1] == quad_row_i,
              clk_i, rst_ni)
  `MME_ASSERT(a_quad_row_live, !(issue_search_i && pass_i) || quad_row_live_o[quad_row_i], clk_i,
              rst_ni)
  `MME_ASSERT(a_one_issue, $onehot0({issue_check_i, issue_search_i, issue_block_i}), clk_i, rst_ni)
  // verilog_format: off
  `MME_ASSERT(a_block_step, !issue_block_i ||
              (position_i.x >= -1 && position_i.x <= 1 && position_i.y >= -1 && position_i.y <= 1),
              clk_i, rst_ni)
  // verilog_format: on

endmodule
