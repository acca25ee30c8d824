// ============================================================================
// mme_refcache_read.sv : clamped 80-sample partition row read
// ============================================================================

`include "mme_assert.svh"

module mme_refcache_read
  import mme_pkg::*;
  import mme_refcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     req_valid_i,
    input part_rd_t req_i,

    output logic       [NumPartitions-1:0]                 part_valid_o,
    output logic       [     PartRowW-1:0]                 part_row_o,
    output logic       [   RingStrips-1:0]                 part_mask_o,
    input  strip_row_t [NumPartitions-1:0][RingStrips-1:0] part_data_i,

    output read_row_t data_o
);

  // ==========================================================================
  // Request: row and strips after clamping
  // ==========================================================================

  coord_t                 last_col;
  coord_t                 last_row;
  coord_t                 x_end;
  coord_t                 row_rel;
  coord_t                 col_first;
  coord_t                 col_last;
  coord_t                 left_count;
  coord_t                 right_limit;
  logic   [RingSlotW-1:0] strip_first;
  logic   [RingSlotW-1:0] strip_last;

  assign last_col = coord_t'({2'b00, req_i.last_col});
  assign last_row = coord_t'({2'b00, req_i.last_row});

  always_comb begin
    case (req_i.span)
      SpanQuad:  x_end = req_i.x + coord_t'(QuadReadLen - 1);
      SpanBlock: x_end = req_i.x + coord_t'(BlockRegionSize - 1);
      default:   x_end = req_i.x + coord_t'(ReadLen - 1);
    endcase
  end

  always_comb begin
    if (req_i.y < 0) begin
      row_rel = -req_i.base_row;
    end else if (req_i.y > last_row) begin
      row_rel = last_row - req_i.base_row;
    end else begin
      row_rel = req_i.y - req_i.base_row;
    end

    if (req_i.x < 0) begin
      col_first = '0;
    end else if (req_i.x > last_col) begin
      col_first = last_col;
    end else begin
      col_first = req_i.x;
    end

    if (x_end < 0) begin
      col_last = '0;
    end else if (x_end > last_col) begin
      col_last = last_col;
    end else begin
      col_last = x_end;
    end
  end

  assign strip_first = col_first[RingSlotW+3:4];
  assign strip_last  = col_last[RingSlotW+3:4];
  assign left_count  = -req_i.x;
  assign right_limit = last_col - req_i.x;

  always_comb begin
    for (int part = 0; part < NumPartitions; part++) begin
      part_valid_o[part] = req_valid_i && (req_i.partition == PartitionW'(part));
    end
  end

  assign part_row_o  = PartRowW'(row_rel);
  assign part_mask_o = ring_range(strip_first, strip_last - strip_first);

  // ==========================================================================
  // Lane control for the data cycle
  // ==========================================================================

  logic                  data_valid_q;
  logic [PartitionW-1:0] part_q;
  logic [           7:0] rotate_q;
  logic [           7:0] edge_q;
  logic [   ReadLen-1:0] left_q;
  logic [   ReadLen-1:0] right_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      part_q       <= '0;
      rotate_q     <= '0;
      edge_q       <= '0;
      left_q       <= '0;
      right_q      <= '0;
    end else begin
      data_valid_q <= req_valid_i;
      if (req_valid_i) begin
        part_q   <= req_i.partition;
        rotate_q <= req_i.x[7:0];
        edge_q   <= req_i.last_col[7:0];
        for (int lane = 0; lane < ReadLen; lane++) begin
          left_q[lane]  <= coord_t'(lane) < left_count;
          right_q[lane] <= coord_t'(lane) > right_limit;
        end
      end
    end
  end

  // ==========================================================================
  // Data: ring rotate and edge replication
  // ==========================================================================

  // A frame column c sits at ring position c mod 256, so one rotate by the
  // request column lines up every in-frame lane.
  logic      [RingCols-1:0][SampleW-1:0] ring;
  read_row_t                             lanes;

  always_comb begin
    for (int slot = 0; slot < RingStrips; slot++) begin
      for (int col = 0; col < StripCols; col++) begin
        ring[slot*StripCols+col] = part_data_i[part_q][slot][col][SampleW-1:0];
      end
    end
    for (int lane = 0; lane < ReadLen; lane++) begin
      if (left_q[lane]) begin
        lanes[lane] = ring[0];
      end else if (right_q[lane]) begin
        lanes[lane] = ring[edge_q];
      end else begin
        lanes[lane] = ring[8'(rotate_q+8'(lane))];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      data_o <= lanes;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_row_in_window, !req_valid_i || ((row_rel >= 0) && (row_rel < coord_t'(PartRows))),
              clk_i, rst_ni)
  `MME_ASSERT(a_span, !req_valid_i || ((col_last - col_first) < coord_t'(ReadLen)), clk_i, rst_ni)

endmodule
