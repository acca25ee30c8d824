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

    input logic                   ring_we_i,
    input logic       [RingW-1:0] ring_slot_i,
    input block8_t                ring_block_i,
    input block_ctx_t             ring_ctx_i,

    input logic        rsp_valid_i,
    input interp_rsp_t rsp_i,

    output logic [NumNeighbours-1:0][SadW-1:0] acc_o,
    input  logic [NumNeighbours-1:0][SadW-1:0] acc_other_i,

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

  // source blocks and contexts, indexed by the ring slot in the tag
  block8_t                                            ring_block_q  [RingDepth];
  block_ctx_t                                         ring_ctx_q    [RingDepth];

  logic                                               rsp_valid_q;
  interp_rsp_t                                        rsp_q;
  logic        [              RingW-1:0]              rsp_slot;
  logic        [         NeighbourW-1:0]              rsp_neighbour;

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

  // ==========================================================================
  // Ring
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (ring_we_i) begin
      ring_block_q[ring_slot_i] <= ring_block_i;
      ring_ctx_q[ring_slot_i]   <= ring_ctx_i;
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

  always_comb begin
    block8_t               source;
    logic    [ExtentW-1:0] rows;
    logic    [ExtentW-1:0] cols;
    source = ring_block_q[rsp_slot];
    rows   = ring_ctx_q[rsp_slot].rows;
    cols   = ring_ctx_q[rsp_slot].cols;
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
  assign share_d = (tag_q[4].ctx.first_share ? '0 : acc_q[tag_q[4].neighbour]) + SadW'(block_sad_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      acc_q[tag_q[4].neighbour] <= share_d;
    end
    share_q <= share_d;
    final_q <= share_q + ((tag_q[5].ctx.shared) ? acc_other_i[tag_q[5].neighbour] : '0);
  end

  assign acc_o = acc_q;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign fin_valid_o = valid_q[6] && tag_q[6].ctx.last_block;
  assign fin_o.neighbour = tag_q[6].neighbour;
  assign fin_o.sad = final_q;
  assign fin_o.ctx = tag_q[6].ctx;
  assign retire_o      = valid_q[6] && !tag_q[6].ctx.last_block
                      && (tag_q[6].neighbour == NeighbourW'(NumNeighbours - 1));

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
