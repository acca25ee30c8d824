// ============================================================================
// mme_frac_rect.sv : rectangle candidates from the parent's neighbours
// ============================================================================

`include "mme_assert.svh"

module mme_frac_rect
  import mme_pkg::*;
  import mme_frac_pkg::*;
#(
    localparam int unsigned NumLanes = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // SB being searched
    input logic                      enable_i,
    input logic        [LambdaW-1:0] lambda_i,
    input cost_table_t               cost_i,
    input logic        [RangeXW-1:0] range_x_i,
    input logic        [RangeYW-1:0] range_y_i,

    // final neighbour sums of both lanes
    input logic      [NumLanes-1:0] fin_valid_i,
    input part_sad_t [NumLanes-1:0] fin_i,

    // rectangle state of the parent
    output logic                       read_o,
    output logic       [  ParentW-1:0] read_parent_o,
    input  rect_word_t                 word_i,
    output logic       [NumHalves-1:0] write_o,
    output logic       [  ParentW-1:0] write_parent_o,
    output rect_word_t                 write_word_o,

    output logic busy_o
);

  localparam int unsigned Stages = 5;

  typedef struct packed {
    logic [NeighbourW-1:0]          neighbour;
    logic [ParentW-1:0]             parent;
    part_region_e                   region;
    mv_t                            mv;
    logic                           in_range;
    logic                           child;
    logic [NumHalves-1:0]           mask;
    logic [NumHalves-1:0][SadW-1:0] sad;
  } stage_t;

  logic        [ NumLanes-1:0] take;
  part_sad_t                   taken;
  mv_t                         cand_mv;
  logic        [   Stages-1:1] valid_q;
  stage_t                      stage_q        [1:Stages-1];
  logic signed [      MvW+1:0] limit_x;
  logic signed [      MvW+1:0] limit_y;
  logic        [ CostSumW-1:0] csum;
  logic        [WeightedW-1:0] weighted;
  best_t       [NumHalves-1:0] cand_d;
  best_t       [NumHalves-1:0] cand_q;
  rect_word_t                  word_q;
  rect_word_t                  held;
  rect_word_t                  running_d;
  rect_word_t                  running_q;
  logic                        write_q;
  logic        [  ParentW-1:0] write_parent_q;
  rect_slot_t                  taken_slot;

  // ==========================================================================
  // Parent beats
  // ==========================================================================

  // Only one lane can present a parent at a time, because the final beats of
  // two parents are at least four blocks apart. A children's pass beat is one
  // candidate for one rectangle, the child's own vector.
  for (genvar l = 0; l < NumLanes; l++) begin : g_take
    assign take[l] = fin_valid_i[l] && enable_i
                  && (fin_i[l].ctx.child || (fin_i[l].ctx.part < PartIdxW'(NumParents)));
  end

  assign taken = take[1] ? fin_i[1] : fin_i[0];
  assign taken_slot = rect_slot(PartIdxRectW'(NumParts) + PartIdxRectW'(taken.ctx.rect));

  always_comb begin
    cand_mv.x = move(taken.ctx.best.mv.x, neighbour_dx(taken.neighbour), taken.ctx.step);
    cand_mv.y = move(taken.ctx.best.mv.y, neighbour_dy(taken.neighbour), taken.ctx.step);
    if (taken.ctx.child) begin
      cand_mv = taken.ctx.best.mv;
    end
  end

  assign limit_x = (MvW + 2)'({range_x_i, 3'b000});
  assign limit_y = (MvW + 2)'({range_y_i, 3'b000});

  // ==========================================================================
  // Stage registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:1], |take};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[1].neighbour <= taken.ctx.child ? '0 : taken.neighbour;
    stage_q[1].parent <= taken.ctx.child ? taken_slot.parent : ParentW'(taken.ctx.part);
    stage_q[1].region <= taken.ctx.region;
    stage_q[1].mv <= cand_mv;
    stage_q[1].in_range <= 1'b1;
    stage_q[1].child <= taken.ctx.child;
    stage_q[1].mask <= taken.ctx.child ? NumHalves'(1 << taken_slot.half) : '1;
    stage_q[1].sad[HalfTop] <= taken.ctx.child ? taken.sad : taken.sad_top;
    stage_q[1].sad[HalfBottom] <= taken.ctx.child ? taken.ctx.best.sad : taken.sad;
    stage_q[1].sad[HalfLeft] <= taken.sad_left;
    stage_q[1].sad[HalfRight] <= taken.sad;

    // Bottom and right are what the top and left leave of the partition. A
    // child's candidate adds the child's own SAD to that of the other child.
    stage_q[2] <= stage_q[1];
    stage_q[2].sad[HalfBottom] <= stage_q[1].sad[HalfBottom] - stage_q[1].sad[HalfTop];
    stage_q[2].sad[HalfRight] <= stage_q[1].sad[HalfRight] - stage_q[1].sad[HalfLeft];
    if (stage_q[1].child) begin
      for (int h = 0; h < NumHalves; h++) begin
        stage_q[2].sad[h] <= stage_q[1].sad[HalfTop] + stage_q[1].sad[HalfBottom];
      end
    end
    stage_q[2].in_range  <= ((MvW + 2)'(stage_q[1].mv.x) <= limit_x)
                         && ((MvW + 2)'(stage_q[1].mv.x) >= -limit_x)
                         && ((MvW + 2)'(stage_q[1].mv.y) <= limit_y)
                         && ((MvW + 2)'(stage_q[1].mv.y) >= -limit_y);

    for (int s = 3; s < Stages; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
  end

  // ==========================================================================
  // Cost terms
  // ==========================================================================

  mme_frac_cost u_cost (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mv_i      (stage_q[1].mv),
      .lambda_i  (lambda_i),
      .cost_i    (cost_i),
      .csum_o    (csum),
      .weighted_o(weighted)
  );

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      cand_d[h].mv    = stage_q[3].mv;
      cand_d[h].sad   = stage_q[3].sad[h];
      cand_d[h].jcost = CostW'(stage_q[3].sad[h]) + CostW'(weighted);
      cand_d[h].csum  = csum;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_q <= cand_d;
  end

  // ==========================================================================
  // Rectangle state read
  // ==========================================================================

  // The word is read with the first neighbour in stage 2 and registered in
  // stage 3, so the compare does not start from the RAM output.
  assign read_o        = valid_q[2] && (stage_q[2].neighbour == '0);
  assign read_parent_o = stage_q[2].parent;

  always_ff @(posedge clk_i) begin
    if (valid_q[3] && (stage_q[3].neighbour == '0)) begin
      word_q <= word_i;
    end
  end

  // ==========================================================================
  // Compare and select
  // ==========================================================================

  always_comb begin
    held = (stage_q[4].neighbour == '0) ? word_q : running_q;
    running_d = held;
    for (int h = 0; h < NumHalves; h++) begin
      if (stage_q[4].mask[h] && held[h].valid && stage_q[4].in_range && better(
              cand_q[h], held[h].best
          )) begin
        running_d[h].region = stage_q[4].region;
        running_d[h].best   = cand_q[h];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      running_q <= running_d;
    end
    write_parent_q <= stage_q[4].parent;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= valid_q[4]
              && (stage_q[4].child || (stage_q[4].neighbour == NeighbourW'(NumNeighbours - 1)));
    end
  end

  // a rectangle with no sample in the frame keeps its zero entry
  for (genvar h = 0; h < NumHalves; h++) begin : g_write
    assign write_o[h] = write_q && running_q[h].valid;
  end

  assign write_parent_o = write_parent_q;
  assign write_word_o   = running_q;

  always_comb begin
    busy_o = write_q || (|valid_q);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic burst_open;
  logic burst_next;

  assign burst_open = valid_q[4] && !stage_q[4].child
                   && (stage_q[4].neighbour != NeighbourW'(NumNeighbours - 1));
  assign burst_next = valid_q[3] && (stage_q[3].neighbour == stage_q[4].neighbour + 1'b1)
                   && (stage_q[3].parent == stage_q[4].parent);

  `MME_ASSERT(a_one_parent, !(take[0] && take[1]), clk_i, rst_ni)
  `MME_ASSERT(a_burst, burst_open |-> burst_next, clk_i, rst_ni)
  `MME_ASSERT(a_read_after_write, read_o && write_q |-> (read_parent_o != write_parent_q), clk_i,
              rst_ni)

endmodule
