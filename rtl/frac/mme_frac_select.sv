// ============================================================================
// mme_frac_select.sv : neighbour cost and best-vector selection
// ============================================================================

`include "mme_assert.svh"

module mme_frac_select
  import mme_pkg::*;
  import mme_frac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [LambdaW-1:0] lambda_i,
    input cost_table_t               cost_i,
    input logic        [RangeXW-1:0] range_x_i,
    input logic        [RangeYW-1:0] range_y_i,

    input logic      fin_valid_i,
    input part_sad_t fin_i,

    output logic                        upd_valid_o,
    output logic         [PartIdxW-1:0] upd_part_o,
    output part_region_e                upd_region_o,
    output best_t                       upd_best_o,
    output logic                        busy_o
);

  localparam int unsigned Stages = 5;

  typedef struct packed {
    logic [NeighbourW-1:0] neighbour;
    logic [SadW-1:0]       sad;
    mv_t                   mv;
    logic                  in_range;
    block_ctx_t            ctx;
  } stage_t;

  logic         [   Stages-1:1] valid_q;
  stage_t                       stage_q      [1:Stages-1];
  mv_t                          cand_mv;
  logic         [ CostSumW-1:0] csum;
  logic         [WeightedW-1:0] weighted;
  logic signed  [      MvW+1:0] limit_x;
  logic signed  [      MvW+1:0] limit_y;
  best_t                        cand_d;
  best_t                        cand_q;
  best_t                        best_q;
  best_t                        best_in;
  best_t                        best_d;
  logic                         upd_valid_q;
  logic         [ PartIdxW-1:0] upd_part_q;
  part_region_e                 upd_region_q;

  // ==========================================================================
  // Candidate vector
  // ==========================================================================

  always_comb begin
    cand_mv.x = move(fin_i.ctx.best.mv.x, neighbour_dx(fin_i.neighbour), fin_i.ctx.step);
    cand_mv.y = move(fin_i.ctx.best.mv.y, neighbour_dy(fin_i.neighbour), fin_i.ctx.step);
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
      valid_q <= {valid_q[Stages-2:1], fin_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[1].neighbour <= fin_i.neighbour;
    stage_q[1].sad <= fin_i.sad;
    stage_q[1].mv <= cand_mv;
    stage_q[1].in_range <= 1'b1;
    stage_q[1].ctx <= fin_i.ctx;

    stage_q[2].neighbour <= stage_q[1].neighbour;
    stage_q[2].sad <= stage_q[1].sad;
    stage_q[2].mv <= stage_q[1].mv;
    stage_q[2].ctx <= stage_q[1].ctx;
    stage_q[2].in_range  <= ((MvW + 2)'(stage_q[1].mv.x) <= limit_x)
                         && ((MvW + 2)'(stage_q[1].mv.x) >= -limit_x)
                         && ((MvW + 2)'(stage_q[1].mv.y) <= limit_y)
                         && ((MvW + 2)'(stage_q[1].mv.y) >= -limit_y);

    for (int s = 3; s < Stages; s++) begin
      stage_q[s].neighbour <= stage_q[s-1].neighbour;
      stage_q[s].sad       <= stage_q[s-1].sad;
      stage_q[s].mv        <= stage_q[s-1].mv;
      stage_q[s].in_range  <= stage_q[s-1].in_range;
      stage_q[s].ctx       <= stage_q[s-1].ctx;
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
    cand_d.mv    = stage_q[3].mv;
    cand_d.sad   = stage_q[3].sad;
    cand_d.jcost = CostW'(stage_q[3].sad) + CostW'(weighted);
    cand_d.csum  = csum;
  end

  always_ff @(posedge clk_i) begin
    cand_q <= cand_d;
  end

  // ==========================================================================
  // Compare and select
  // ==========================================================================

  // The partition's current vector enters with the first neighbour, so the
  // running best needs no separate initial cycle.
  always_comb begin
    best_in = (stage_q[4].neighbour == '0) ? stage_q[4].ctx.best : best_q;
    best_d  = best_in;
    if (stage_q[4].in_range && better(cand_q, best_in)) begin
      best_d = cand_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      best_q <= best_d;
    end
    upd_part_q   <= stage_q[4].ctx.part;
    upd_region_q <= stage_q[4].ctx.region;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= valid_q[4] && (stage_q[4].neighbour == NeighbourW'(NumNeighbours - 1));
    end
  end

  assign upd_valid_o  = upd_valid_q;
  assign upd_part_o   = upd_part_q;
  assign upd_region_o = upd_region_q;
  assign upd_best_o   = best_q;

  always_comb begin
    busy_o = upd_valid_q || (|valid_q);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // the eight neighbours of a partition arrive on consecutive cycles
  logic burst_open;
  logic burst_next;

  assign burst_open = valid_q[4] && (stage_q[4].neighbour != NeighbourW'(NumNeighbours - 1));
  assign burst_next = valid_q[3] && (stage_q[3].neighbour == stage_q[4].neighbour + 1'b1);

  `MME_ASSERT(a_burst, burst_open |-> burst_next, clk_i, rst_ni)

endmodule
