// ============================================================================
// mme_frac_walk.sv : partition walker and work queue
// ============================================================================

`include "mme_assert.svh"

module mme_frac_walk
  import mme_pkg::*;
  import mme_frac_pkg::*;
#(
    parameter int unsigned WorkDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // SB being searched
    input logic           start_i,
    input logic           abort_i,
    input logic           quarter_stop_i,
    input logic           rect_i,
    input int_mv_t        center_a_i,
    input quad_list_t     center_b_i,
    input block_centers_t blocks_i,
    input logic           done_i,
    input logic           killed_i,

    // partition state reads
    output logic                       read_o,
    output logic        [PartIdxW-1:0] read_part_o,
    input  part_state_t                state_i,

    // partition state updates
    input logic                update_valid_i,
    input logic [PartIdxW-1:0] update_part_i,

    // work to the block issue
    output logic       work_valid_o,
    input  logic       work_ready_i,
    output part_work_t work_o,

    output logic busy_o
);

  localparam int unsigned LastPart = NumParts - 1;

  logic                                  walk_active_q;
  logic        [              StepW-1:0] walk_step_q;
  logic        [           PartIdxW-1:0] walk_part_q;
  logic        [           PartIdxW-1:0] walk_addr;
  logic                                  walk_child;
  logic                                  walk_end;
  logic                                  walk1_other_q;
  logic        [           PartIdxW-1:0] walk2_other_q;
  logic        [              RectW-1:0] walk1_rect_q;
  logic        [              RectW-1:0] walk2_rect_q;
  logic                                  work_qualified;
  logic        [           NumParts-1:0] pending_q;
  logic                                  walk_read;
  logic                                  walk1_valid_q;
  logic        [           PartIdxW-1:0] walk1_part_q;
  logic        [              StepW-1:0] walk1_step_q;
  logic                                  walk2_valid_q;
  logic        [           PartIdxW-1:0] walk2_part_q;
  logic        [              StepW-1:0] walk2_step_q;
  part_state_t                           walk2_state_q;
  int_mv_t                               walk2_center_b_q;
  int_mv_t                               walk2_center_k0_q;
  int_mv_t                               walk2_center_k1_q;
  part_work_t                            work_d;
  logic                                  work_block;
  logic        [                    1:0] work_level;
  logic                                  work_push;
  logic        [$clog2(WorkDepth+1)-1:0] work_count;
  logic                                  work_space;
  logic        [              StepW-1:0] last_step;

  // ==========================================================================
  // Walk over steps and partitions
  // ==========================================================================

  // In the children's pass the walk counts pairs and reads the child whose
  // vector is taken.
  assign last_step = quarter_stop_i ? StepW'(1) : StepW'(2);
  assign walk_child = (walk_step_q == ChildStep);
  assign walk_addr = walk_child ? pair_child(6'(walk_part_q), 1'b0) : walk_part_q;
  assign walk_end = walk_child ? (walk_part_q == PartIdxW'(NumPairs - 1))
                               : (walk_part_q == PartIdxW'(LastPart));
  assign walk_read = walk_active_q && !abort_i && !pending_q[walk_addr]
                  && ((32'(work_count) + 32'(walk1_valid_q) + 32'(walk2_valid_q)) < WorkDepth);

  assign read_o = walk_read;
  assign read_part_o = walk_addr;
  assign busy_o = walk_active_q || walk1_valid_q || walk2_valid_q || work_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_step_q   <= '0;
      walk_part_q   <= '0;
      walk1_valid_q <= 1'b0;
      walk2_valid_q <= 1'b0;
      pending_q     <= '0;
    end else begin
      walk1_valid_q <= walk_read;
      walk2_valid_q <= walk1_valid_q && !abort_i;
      if (start_i) begin
        walk_active_q <= 1'b1;
        walk_step_q   <= '0;
        walk_part_q   <= '0;
        pending_q     <= '0;
      end else begin
        if (abort_i) begin
          walk_active_q <= 1'b0;
        end else if (walk_read) begin
          if (walk_end) begin
            walk_part_q <= '0;
            if (walk_child) begin
              walk_active_q <= 1'b0;
            end else if (walk_step_q == last_step) begin
              walk_step_q   <= ChildStep;
              walk_active_q <= rect_i;
            end else begin
              walk_step_q <= walk_step_q + 1'b1;
            end
          end else begin
            walk_part_q <= walk_part_q + 1'b1;
          end
        end
        for (int p = 0; p < NumParts; p++) begin
          if (walk_read && !walk_child && (walk_part_q == PartIdxW'(p))) begin
            pending_q[p] <= 1'b1;
          end
          if (walk2_valid_q && !walk2_state_q.valid && (walk2_step_q != ChildStep)
              && (walk2_part_q == PartIdxW'(p))) begin
            pending_q[p] <= 1'b0;
          end
          if (update_valid_i && (update_part_i == PartIdxW'(p))) begin
            pending_q[p] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    walk1_part_q <= walk_addr;
    walk1_step_q <= walk_step_q;
    walk1_other_q <= walk_part_q[0];
    walk1_rect_q <= RectW'(walk_part_q >> 1);
    walk2_part_q <= walk1_part_q;
    walk2_step_q <= walk1_step_q;
    walk2_other_q <= pair_child({walk1_rect_q, walk1_other_q}, 1'b1);
    walk2_rect_q <= walk1_rect_q;
    walk2_state_q <= state_i;
    walk2_center_b_q <= center_b_i[part_quadrant(walk1_part_q)];
    walk2_center_k0_q <= blocks_i.first[part_block(walk1_part_q)];
    walk2_center_k1_q <= blocks_i.second[part_block(walk1_part_q)];
  end

  // ==========================================================================
  // Work entries
  // ==========================================================================

  // window placement of the partition's neighbours, per axis
  function automatic axis_geom_t axis_geom(logic signed [MvW-1:0] component,
                                           logic signed [IntMvW-1:0] center, logic [StepW-1:0] step,
                                           logic block_region);
    axis_geom_t            geom;
    logic signed [MvW-1:0] low;
    logic signed [MvW-1:0] margin;
    logic        [    3:0] moved;
    low       = move(component, -2'sd1, step) >>> 3;
    margin    = block_region ? MvW'(BlockMargin - 3) : MvW'(5);
    geom.base = WinOriginW'(low - MvW'(center) + margin);
    for (int d = 0; d < 3; d++) begin
      // the integer offset is 0 or 1, so its low bit decides
      moved          = 4'(move(component, 2'(d - 1), step));
      geom.offset[d] = moved[3] ^ low[0];
      geom.phase[d]  = moved[2:0];
    end
    return geom;
  endfunction

  // the children's pass evaluates one vector, so its window starts at the
  // vector's own integer position
  function automatic axis_geom_t single_geom(logic signed [MvW-1:0] component,
                                             logic signed [IntMvW-1:0] center);
    axis_geom_t geom;
    geom.base   = WinOriginW'((component >>> 3) - MvW'(center) + MvW'(5));
    geom.offset = '0;
    geom.phase  = {3{component[2:0]}};
    return geom;
  endfunction

  assign work_block = (walk2_state_q.region == PartRegionK0)
                   || (walk2_state_q.region == PartRegionK1);
  assign work_level = part_level(walk2_part_q);

  always_comb begin
    int_mv_t center;
    case (walk2_state_q.region)
      PartRegionB:  center = walk2_center_b_q;
      PartRegionK0: center = walk2_center_k0_q;
      PartRegionK1: center = walk2_center_k1_q;
      default:      center = center_a_i;
    endcase
    work_d.part   = walk2_part_q;
    work_d.step   = walk2_step_q;
    work_d.rect   = walk2_rect_q;
    work_d.region = walk2_state_q.region;
    work_d.best   = walk2_state_q.best;
    work_d.geom_x = axis_geom(walk2_state_q.best.mv.x, center.x, walk2_step_q, work_block);
    work_d.geom_y = axis_geom(walk2_state_q.best.mv.y, center.y, walk2_step_q, work_block);
    if (walk2_step_q == ChildStep) begin
      work_d.part   = walk2_other_q;
      work_d.geom_x = single_geom(walk2_state_q.best.mv.x, center.x);
      work_d.geom_y = single_geom(walk2_state_q.best.mv.y, center.y);
    end
  end

  // A child's vector counts only from a region that holds the whole
  // rectangle: A always, and B for a rectangle inside the quadrant.
  always_comb begin
    work_qualified = 1'b1;
    if (walk2_step_q == ChildStep) begin
      work_qualified = (walk2_state_q.region == PartRegionA)
                    || ((walk2_state_q.region == PartRegionB) && (walk2_rect_q >= RectW'(4)));
    end
  end

  assign work_push = walk2_valid_q && walk2_state_q.valid && work_qualified && !abort_i;

  mme_fifo #(
      .data_t(part_work_t),
      .Depth (WorkDepth)
  ) u_work_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (abort_i),
      .in_valid_i (work_push),
      .in_ready_o (work_space),
      .in_data_i  (work_d),
      .out_valid_o(work_valid_o),
      .out_ready_i(work_ready_i),
      .out_data_o (work_o),
      .count_o    (work_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_done_clean, done_i && !killed_i |-> (pending_q == '0), clk_i, rst_ni)
  `MME_ASSERT(a_work_space, work_push |-> work_space, clk_i, rst_ni)

  // the 64x64 reads only region A, and a 32x32 never a block region
  `MME_ASSERT(a_code_64, work_push && (work_level == 2'd0) |-> (work_d.region == PartRegionA),
              clk_i, rst_ni)
  `MME_ASSERT(a_code_32, work_push && (work_level == 2'd1) |-> !work_block, clk_i, rst_ni)

endmodule
