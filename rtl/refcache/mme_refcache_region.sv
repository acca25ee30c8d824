// ============================================================================
// mme_refcache_region.sv : two region slots with two 4-row read ports
// ============================================================================

`include "mme_assert.svh"

module mme_refcache_region
  import mme_pkg::*;
  import mme_refcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                         wr_valid_i,
    input logic                         wr_slot_i,
    input region_sel_e                  wr_region_i,
    input logic        [RegionRowW-1:0] wr_row_i,
    input read_row_t                    wr_data_i,

    input logic                         block_wr_valid_i,
    input logic                         block_wr_slot_i,
    input logic        [           1:0] block_wr_bank_i,
    input logic        [BlockAddrW-1:0] block_wr_addr_i,
    input block_word_t                  block_wr_data_i,

    input  logic           a_valid_i,
    input  region_rd_req_t a_i,
    output region_rows_t   a_data_o,

    input  logic           b_valid_i,
    input  region_rd_req_t b_i,
    output region_rows_t   b_data_o
);

  localparam int unsigned HalfAddrW = $clog2(HalfDepth);
  localparam int unsigned GroupW = RegionRowW - 1;

  typedef enum logic [2:0] {
    FormA     = 3'd0,
    FormLeft  = 3'd1,
    FormRight = 3'd2,
    FormPair  = 3'd3,
    FormK     = 3'd4,
    FormKRow  = 3'd5
  } form_e;

  function automatic logic block_region(region_sel_e region);
    return (region == RegionK) || (region == RegionKRow);
  endfunction

  function automatic logic block_form(form_e form);
    return (form == FormK) || (form == FormKRow);
  endfunction

  // Region A takes words 0 to 19 of both halves. B0 and B2 sit in the left
  // half and B1 and B3 in the right half at the same words, so a pair read
  // uses one address for both.
  function automatic logic [HalfAddrW-1:0] half_addr(region_sel_e region, logic [GroupW-1:0] group);
    logic [GroupW-1:0] last;
    logic [GroupW-1:0] clamped;
    logic [HalfAddrW-1:0] base;
    if (region == RegionA) begin
      last = GroupW'(RegionGroups - 1);
      base = '0;
    end else if ((region == RegionB0) || (region == RegionB1)) begin
      last = GroupW'(QuadGroups - 1);
      base = HalfAddrW'(RegionGroups);
    end else begin
      last = GroupW'(QuadGroups - 1);
      base = HalfAddrW'(RegionGroups + QuadGroups);
    end
    // rows past the region read its last group instead of the next region
    clamped = (group > last) ? last : group;
    return base + HalfAddrW'(clamped);
  endfunction

  function automatic form_e read_form(region_rd_req_t request);
    if (request.region == RegionK) begin
      return FormK;
    end else if (request.region == RegionKRow) begin
      return FormKRow;
    end else if (request.region == RegionA) begin
      return FormA;
    end else if (request.pair) begin
      return FormPair;
    end else if ((request.region == RegionB1) || (request.region == RegionB3)) begin
      return FormRight;
    end
    return FormLeft;
  endfunction

  // ==========================================================================
  // Write halves
  // ==========================================================================

  logic      write_left;
  logic      write_right;
  half_row_t wdata_left;
  half_row_t wdata_right;

  assign write_left  = (wr_region_i == RegionA) || (wr_region_i == RegionB0) ||
                       (wr_region_i == RegionB2);
  assign write_right = (wr_region_i == RegionA) || (wr_region_i == RegionB1) ||
                       (wr_region_i == RegionB3);

  always_comb begin
    for (int col = 0; col < HalfCols; col++) begin
      wdata_left[col] = wr_data_i[col];
      if (wr_region_i != RegionA) begin
        wdata_right[col] = wr_data_i[col];
      end else if (col < RightCols) begin
        wdata_right[col] = wr_data_i[HalfCols+col];
      end else begin
        wdata_right[col] = '0;
      end
    end
  end

  // ==========================================================================
  // Banks: slot by row mod 4, each a left and a right half
  // ==========================================================================

  half_row_t left_data [NumRegionSlots][PortRows];
  half_row_t right_data[NumRegionSlots][PortRows];

  for (genvar slot = 0; slot < NumRegionSlots; slot++) begin : g_slot
    for (genvar bank = 0; bank < PortRows; bank++) begin : g_bank
      logic                         write;
      logic                         read_a;
      logic                         read_b;
      region_sel_e                  reader_region;
      logic        [RegionRowW-1:0] reader_row;
      logic        [    GroupW-1:0] read_group;
      logic        [ HalfAddrW-1:0] addr;

      assign write = wr_valid_i && (wr_slot_i == slot[0]) && (wr_row_i[1:0] == bank[1:0]);
      assign read_a = a_valid_i && (a_i.slot == slot[0]) && !block_region(a_i.region);
      assign read_b = b_valid_i && (b_i.slot == slot[0]) && !block_region(b_i.region);
      assign reader_region = read_a ? a_i.region : b_i.region;
      assign reader_row = read_a ? a_i.row : b_i.row;
      // bank k holds row r + ((k - r) mod 4) of the rows r .. r+3
      assign read_group =
          GroupW'(({1'b0, reader_row} + (RegionRowW + 1)'(PortRows - 1 - bank)) >> 2);
      // verilog_format: off
      assign addr = write ? half_addr(wr_region_i, {1'b0, wr_row_i[RegionRowW-1:2]}) :
                            half_addr(reader_region, read_group);
      // verilog_format: on

      mme_ram_sp #(
          .Depth(HalfDepth),
          .Width(HalfWordW)
      ) u_left (
          .clk_i  (clk_i),
          .req_i  ((write && write_left) || read_a || read_b),
          .we_i   (write),
          .addr_i (addr),
          .wdata_i(wdata_left),
          .rdata_o(left_data[slot][bank])
      );

      mme_ram_sp #(
          .Depth(HalfDepth),
          .Width(HalfWordW)
      ) u_right (
          .clk_i  (clk_i),
          .req_i  ((write && write_right) || read_a || read_b),
          .we_i   (write),
          .addr_i (addr),
          .wdata_i(wdata_right),
          .rdata_o(right_data[slot][bank])
      );

      `MME_ASSERT(a_no_read_while_write, !(write && (read_a || read_b)), clk_i, rst_ni)
    end
  end

  // ==========================================================================
  // Block banks: slot by region row mod 4
  // ==========================================================================

  block_word_t block_data[NumRegionSlots][PortRows];

  for (genvar slot = 0; slot < NumRegionSlots; slot++) begin : g_block_slot
    for (genvar bank = 0; bank < PortRows; bank++) begin : g_block_bank
      logic                            write;
      logic                            read_a;
      logic                            read_b;
      region_rd_req_t                  reader;
      logic           [ BlockGroupW:0] read_group;
      logic           [BlockAddrW-1:0] addr;

      assign write = block_wr_valid_i && (block_wr_slot_i == slot[0]) &&
                     (block_wr_bank_i == bank[1:0]);
      assign read_a = a_valid_i && (a_i.slot == slot[0]) && block_region(a_i.region);
      assign read_b = b_valid_i && (b_i.slot == slot[0]) && block_region(b_i.region);
      assign reader = read_a ? a_i : b_i;
      assign read_group = (BlockGroupW + 1)'((reader.row + RegionRowW'(PortRows - 1 - bank)) >> 2);
      // verilog_format: off
      assign addr = write ? block_wr_addr_i :
                            {reader.second, reader.block[BlockNumW-1:BlockColW],
                             read_group[BlockGroupW-1:0]};
      // verilog_format: on

      mme_ram_sp #(
          .Depth(BlockDepth),
          .Width(BlockWordW)
      ) u_block (
          .clk_i  (clk_i),
          .req_i  (write || read_a || read_b),
          .we_i   (write),
          .addr_i (addr),
          .wdata_i(block_wr_data_i),
          .rdata_o(block_data[slot][bank])
      );

      `MME_ASSERT(a_block_no_read_while_write, !(write && (read_a || read_b)), clk_i, rst_ni)
    end
  end

  // ==========================================================================
  // Row order and sample layout for each port
  // ==========================================================================

  logic                  a_slot_q;
  logic  [          1:0] a_phase_q;
  form_e                 a_form_q;
  logic  [BlockColW-1:0] a_column_q;
  logic                  a_valid_q;
  logic                  b_slot_q;
  logic  [          1:0] b_phase_q;
  form_e                 b_form_q;
  logic  [BlockColW-1:0] b_column_q;
  logic                  b_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_slot_q   <= 1'b0;
      a_phase_q  <= '0;
      a_form_q   <= FormA;
      a_column_q <= '0;
      a_valid_q  <= 1'b0;
      b_slot_q   <= 1'b0;
      b_phase_q  <= '0;
      b_form_q   <= FormA;
      b_column_q <= '0;
      b_valid_q  <= 1'b0;
    end else begin
      a_valid_q <= a_valid_i;
      b_valid_q <= b_valid_i;
      if (a_valid_i) begin
        a_slot_q   <= a_i.slot;
        a_phase_q  <= a_i.row[1:0];
        a_form_q   <= read_form(a_i);
        a_column_q <= a_i.block[BlockColW-1:0];
      end
      if (b_valid_i) begin
        b_slot_q   <= b_i.slot;
        b_phase_q  <= b_i.row[1:0];
        b_form_q   <= read_form(b_i);
        b_column_q <= b_i.block[BlockColW-1:0];
      end
    end
  end

  // Lanes 48 to 79 of a single B read carry the right half, which has no
  // meaning there and saves a select input.
  function automatic region_rows_t arrange(half_row_t [PortRows-1:0] left,
                                           half_row_t [PortRows-1:0] right, form_e form);
    region_rows_t rows;
    for (int offset = 0; offset < PortRows; offset++) begin
      for (int col = 0; col < RegionSize; col++) begin
        if (form == FormPair) begin
          if (col < PairCols) begin
            rows[offset][col] = left[offset][PairColFirst+col];
          end else begin
            rows[offset][col] = right[offset][PairColFirst+col-PairCols];
          end
        end else if (col >= HalfCols) begin
          rows[offset][col] = right[offset][col-HalfCols];
        end else if (form == FormRight) begin
          rows[offset][col] = right[offset][col];
        end else begin
          rows[offset][col] = left[offset][col];
        end
      end
    end
    return rows;
  endfunction

  // RegionK puts the 26 columns of one block in lanes 0 to 25. RegionKRow
  // puts columns 4 to 21 of block column bx in lanes 4 + 18 bx on, and the
  // lanes left over take the nearest outer columns, which costs no select.
  function automatic region_rows_t arrange_block(block_word_t [PortRows-1:0] words, form_e form,
                                                 logic [BlockColW-1:0] column);
    region_rows_t rows;
    for (int offset = 0; offset < PortRows; offset++) begin
      for (int lane = 0; lane < RegionSize; lane++) begin
        if ((form == FormK) && (lane < BlockRegionSize)) begin
          rows[offset][lane] = words[offset][column][lane];
        end else if (lane < BlockScanFirst) begin
          rows[offset][lane] = words[offset][0][lane];
        end else if (lane >= BlockScanFirst + BlockCols * BlockScanCols) begin
          rows[offset][lane] = words[offset][BlockCols-1][lane-(BlockCols-1)*BlockScanCols];
        end else begin
          rows[offset][lane] = words[offset][(lane-BlockScanFirst)/BlockScanCols]
              [BlockScanFirst+(lane-BlockScanFirst)%BlockScanCols];
        end
      end
    end
    return rows;
  endfunction

  half_row_t   [PortRows-1:0] a_left;
  half_row_t   [PortRows-1:0] a_right;
  block_word_t [PortRows-1:0] a_block;
  half_row_t   [PortRows-1:0] b_left;
  half_row_t   [PortRows-1:0] b_right;
  block_word_t [PortRows-1:0] b_block;

  always_comb begin
    for (int offset = 0; offset < PortRows; offset++) begin
      a_left[offset]  = left_data[a_slot_q][2'(a_phase_q+2'(offset))];
      a_right[offset] = right_data[a_slot_q][2'(a_phase_q+2'(offset))];
      a_block[offset] = block_data[a_slot_q][2'(a_phase_q+2'(offset))];
      b_left[offset]  = left_data[b_slot_q][2'(b_phase_q+2'(offset))];
      b_right[offset] = right_data[b_slot_q][2'(b_phase_q+2'(offset))];
      b_block[offset] = block_data[b_slot_q][2'(b_phase_q+2'(offset))];
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      a_data_o <= block_form(a_form_q) ? arrange_block(a_block, a_form_q, a_column_q) :
          arrange(a_left, a_right, a_form_q);
    end
    if (b_valid_q) begin
      b_data_o <= block_form(b_form_q) ? arrange_block(b_block, b_form_q, b_column_q) :
          arrange(b_left, b_right, b_form_q);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_ports_apart, !(a_valid_i && b_valid_i && (a_i.slot == b_i.slot)), clk_i, rst_ni)
  `MME_ASSERT(a_pair_region,
              !(a_valid_i && a_i.pair) || (a_i.region == RegionB0) || (a_i.region == RegionB2),
              clk_i, rst_ni)
  `MME_ASSERT(a_pair_region_b,
              !(b_valid_i && b_i.pair) || (b_i.region == RegionB0) || (b_i.region == RegionB2),
              clk_i, rst_ni)
  `MME_ASSERT(a_write_region, !wr_valid_i || (wr_region_i <= RegionB3), clk_i, rst_ni)
  `MME_ASSERT(a_block_row_a, !(a_valid_i && block_region(a_i.region
              )) || (a_i.row <= RegionRowW'(BlockRowMax)), clk_i, rst_ni)
  `MME_ASSERT(a_block_row_b, !(b_valid_i && block_region(b_i.region
              )) || (b_i.row <= RegionRowW'(BlockRowMax)), clk_i, rst_ni)
  `MME_ASSERT(a_block_row_start_a,
              !(a_valid_i && (a_i.region == RegionKRow)) || (a_i.block[BlockColW-1:0] == '0),
              clk_i, rst_ni)
  `MME_ASSERT(a_block_row_start_b,
              !(b_valid_i && (b_i.region == RegionKRow)) || (b_i.block[BlockColW-1:0] == '0),
              clk_i, rst_ni)
  `MME_ASSERT(a_block_write_row,
              !block_wr_valid_i || (block_wr_addr_i[BlockGroupW-1:0] < BlockGroupW'(BlockGroups)),
              clk_i, rst_ni)

endmodule
