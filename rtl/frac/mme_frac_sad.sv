// ============================================================================
// mme_frac_sad.sv : 8x8 SAD and partition accumulation of one lane
// ============================================================================

`include "mme_assert.svh"

module mme_frac_sad
  import mme_pkg::*;
  import mme_frac_pkg::*;
#(
    parameter  int unsigned RingDepth = 4,
    localparam int unsigned RingW     = $clog2(RingDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    ring_we_i,
    input logic        [RingW-1:0] ring_slot_i,
    input block_pair_t             ring_block_i,
    input block_ctx_t              ring_ctx_i,

    input logic        rsp_valid_i,
    input interp_rsp_t rsp_i,

    output logic [NumNeighbours-1:0][SadW-1:0] acc_o,
    output logic [NumNeighbours-1:0][SadW-1:0] acc_top_o,
    output logic [NumNeighbours-1:0][SadW-1:0] acc_left_o,
    input  logic [NumNeighbours-1:0][SadW-1:0] acc_other_i,
    input  logic [NumNeighbours-1:0][SadW-1:0] acc_top_other_i,
    input  logic [NumNeighbours-1:0][SadW-1:0] acc_left_other_i,

    output logic      fin_valid_o,
    output part_sad_t fin_o,
    output logic      retire_o,
    output logic      busy_o
);

  localparam int unsigned Sum16W = SampleW + 2;
  localparam int unsigned Sum4W = SampleW + 4;

  typedef struct packed {
    logic [NeighbourW-1:0] neighbour;
    block_ctx_t            ctx;
  } tag_stage_t;

  // Source blocks and contexts, indexed by the ring slot in the tag. The pair
  // is held as two arrays of single blocks to keep each array below the
  // synthesis limit for inferred memories.
  block8_t                                            ring_first_q  [RingDepth];
  block8_t                                            ring_second_q [RingDepth];
  block_ctx_t                                         ring_ctx_q    [RingDepth];

  logic                                               rsp_valid_q;
  interp_rsp_t                                        rsp_q;
  logic        [              RingW-1:0]              rsp_slot;
  logic        [         NeighbourW-1:0]              rsp_neighbour;
  logic        [         NeighbourW-1:0]              acc_index;
  logic        [         NeighbourW-1:0]              final_index;
  logic                                               last_request;
  logic                                               first_request;

  logic        [                    6:1]              valid_q;
  tag_stage_t                                         tag_q         [      1:6];
  logic        [BlockSize*BlockSize-1:0][SampleW-1:0] diff_d;
  logic        [BlockSize*BlockSize-1:0][SampleW-1:0] diff_q;
  logic        [                   15:0][ Sum16W-1:0] sum16_q;
  logic        [                    3:0][  Sum4W-1:0] sum4_q;
  logic        [          BlockSadW-1:0]              block_sad_q;
  logic        [      NumNeighbours-1:0][   SadW-1:0] acc_q;
  logic        [               SadW-1:0]              share_d;
  logic        [               SadW-1:0]              share_q;
  logic        [               SadW-1:0]              final_q;
  logic        [      NumNeighbours-1:0][   SadW-1:0] acc_top_q;
  logic        [      NumNeighbours-1:0][   SadW-1:0] acc_left_q;
  logic        [               SadW-1:0]              share_top_d;
  logic        [               SadW-1:0]              share_left_d;
  logic        [               SadW-1:0]              share_top_q;
  logic        [               SadW-1:0]              share_left_q;
  logic        [               SadW-1:0]              final_top_q;
  logic        [               SadW-1:0]              final_left_q;

  // ==========================================================================
  // Ring
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (ring_we_i) begin
      for (int r = 0; r < BlockSize; r++) begin
        ring_first_q[ring_slot_i][r]  <= ring_block_i[r][BlockSize-1:0];
        ring_second_q[ring_slot_i][r] <= ring_block_i[r][PairSrcW-1:BlockSize];
      end
      ring_ctx_q[ring_slot_i] <= ring_ctx_i;
    end
  end

  // ==========================================================================
  // Response register
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_q <= rsp_i;
  end

  assign rsp_neighbour = rsp_q.tag[NeighbourW-1:0];
  assign rsp_slot      = rsp_q.tag[NeighbourW+:RingW];

  // ==========================================================================
  // Masked absolute differences
  // ==========================================================================

  // A children's pass response takes the block of its request number from the
  // pair, and the lane's row extent less the blocks before it.
  always_comb begin
    logic    [ExtentW-1:0] rows;
    logic    [ExtentW-1:0] cols;
    logic    [  ExtentW:0] lane_cols;
    logic                  second;
    block8_t               source;
    second    = ring_ctx_q[rsp_slot].child && rsp_neighbour[0];
    rows      = ring_ctx_q[rsp_slot].rows;
    lane_cols = (ExtentW + 1)'(ring_ctx_q[rsp_slot].cols) - (second ? (ExtentW + 1)'(8) : '0);
    cols      = lane_cols[ExtentW] ? '0 : ExtentW'(lane_cols);
    source    = second ? ring_second_q[rsp_slot] : ring_first_q[rsp_slot];
    for (int r = 0; r < BlockSize; r++) begin
      for (int c = 0; c < BlockSize; c++) begin
        logic [SampleW-1:0] pred;
        logic [SampleW-1:0] src;
        pred = rsp_q.block[r][c];
        src = source[r][c];
        diff_d[r*BlockSize+c] = (pred > src) ? pred - src : src - pred;
        if ((ExtentW'(r) >= rows) || (ExtentW'(c) >= cols)) begin
          diff_d[r*BlockSize+c] = '0;
        end
      end
    end
  end

  // ==========================================================================
  // Adder tree
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    diff_q <= diff_d;
    for (int i = 0; i < 16; i++) begin
      sum16_q[i] <= Sum16W'(diff_q[4*i]) + Sum16W'(diff_q[4*i+1])
                  + Sum16W'(diff_q[4*i+2]) + Sum16W'(diff_q[4*i+3]);
    end
    for (int i = 0; i < 4; i++) begin
      sum4_q[i] <= Sum4W'(sum16_q[4*i]) + Sum4W'(sum16_q[4*i+1])
                 + Sum4W'(sum16_q[4*i+2]) + Sum4W'(sum16_q[4*i+3]);
    end
    block_sad_q <= BlockSadW'(sum4_q[0]) + BlockSadW'(sum4_q[1])
                 + BlockSadW'(sum4_q[2]) + BlockSadW'(sum4_q[3]);
  end

  // ==========================================================================
  // Tag pipeline
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[5:1], rsp_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[1].neighbour <= rsp_neighbour;
    tag_q[1].ctx       <= ring_ctx_q[rsp_slot];
    for (int s = 2; s <= 6; s++) begin
      tag_q[s].neighbour <= tag_q[s-1].neighbour;
      tag_q[s].ctx       <= tag_q[s-1].ctx;
    end
  end

  // ==========================================================================
  // Partition accumulation
  // ==========================================================================

  // Each lane keeps its own share of a partition. The lane holding the
  // partition's last block adds the other lane's share, which is complete by
  // then because the two lanes start blocks at least four cycles apart.
  // The children's pass sums every block of the other child into entry 0.
  // Both lanes finish a row in the same cycle, so lane 1 adds the share of
  // lane 0 as it stands after that cycle.
  assign acc_index = tag_q[4].ctx.child ? '0 : tag_q[4].neighbour;
  assign final_index = tag_q[5].ctx.child ? '0 : tag_q[5].neighbour;
  assign first_request = tag_q[4].ctx.first_share && (!tag_q[4].ctx.child || (tag_q[4].neighbour == '0));
  assign share_d = (first_request ? '0 : acc_q[acc_index]) + SadW'(block_sad_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      acc_q[acc_index] <= share_d;
    end
    share_q <= share_d;
    final_q <= share_q + ((tag_q[5].ctx.shared) ? acc_other_i[final_index] : '0);
  end

  assign acc_o = acc_q;

  // top and left halves for the rectangles of a 64x64, 32x32 or 16x16
  always_comb begin
    logic [SadW-1:0] held_top;
    logic [SadW-1:0] held_left;
    held_top     = first_request ? '0 : acc_top_q[tag_q[4].neighbour];
    held_left    = first_request ? '0 : acc_left_q[tag_q[4].neighbour];
    share_top_d  = held_top + (tag_q[4].ctx.bottom ? '0 : SadW'(block_sad_q));
    share_left_d = held_left + (tag_q[4].ctx.right ? '0 : SadW'(block_sad_q));
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      acc_top_q[tag_q[4].neighbour]  <= share_top_d;
      acc_left_q[tag_q[4].neighbour] <= share_left_d;
    end
    share_top_q <= share_top_d;
    share_left_q <= share_left_d;
    final_top_q <= share_top_q + ((tag_q[5].ctx.shared) ? acc_top_other_i[tag_q[5].neighbour] : '0);
    final_left_q <= share_left_q
                  + ((tag_q[5].ctx.shared) ? acc_left_other_i[tag_q[5].neighbour] : '0);
  end

  assign acc_top_o = acc_top_q;
  assign acc_left_o = acc_left_q;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // a children's pass lane sends one request per block, two for a 32x32
  assign last_request = tag_q[6].ctx.child
                      ? (tag_q[6].neighbour == (tag_q[6].ctx.wide ? NeighbourW'(1) : '0))
                      : (tag_q[6].neighbour == NeighbourW'(NumNeighbours - 1));

  assign fin_valid_o = valid_q[6] && tag_q[6].ctx.last_block
                    && (!tag_q[6].ctx.child || last_request);
  assign fin_o.neighbour = tag_q[6].neighbour;
  assign fin_o.sad = final_q;
  assign fin_o.sad_top = final_top_q;
  assign fin_o.sad_left = final_left_q;
  assign fin_o.ctx = tag_q[6].ctx;
  assign retire_o = valid_q[6] && !tag_q[6].ctx.last_block && last_request;

  always_comb begin
    busy_o = rsp_valid_q || (|valid_q);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // results of one block come back as one burst of eight, in neighbour order
  logic in_sequence;

  assign in_sequence = valid_q[1] && (tag_q[1].neighbour == rsp_neighbour - 1'b1);

  `MME_ASSERT(a_order, rsp_valid_q && (rsp_neighbour != '0) |-> in_sequence, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_rsp_known, rsp_valid_i, clk_i, rst_ni)

endmodule
