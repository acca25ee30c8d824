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

    input logic                       wr_valid_i,
    input logic                       wr_slot_i,
    input logic                       wr_region_i,
    input logic      [RegionRowW-1:0] wr_row_i,
    input read_row_t                  wr_data_i,

    input  logic           a_valid_i,
    input  region_rd_req_t a_i,
    output region_rows_t   a_data_o,

    input  logic           b_valid_i,
    input  region_rd_req_t b_i,
    output region_rows_t   b_data_o
);

  localparam int unsigned BankAddrW = $clog2(RegionDepth);

  // rows past the region read its last group instead of the next region
  function automatic logic [BankAddrW-1:0] bank_addr(logic region,
                                                     logic [RegionRowW-2:0] row_group);
    logic [RegionRowW-2:0] group;
    group = row_group;
    if (group > (RegionRowW - 1)'(RegionRowsPerBank - 1)) begin
      group = (RegionRowW - 1)'(RegionRowsPerBank - 1);
    end
    return BankAddrW'(region ? RegionRowsPerBank : 0) + BankAddrW'(group);
  endfunction

  // ==========================================================================
  // Banks: slot by row mod 4
  // ==========================================================================

  logic [RegionWordW-1:0] bank_data[NumRegionSlots][PortRows];

  for (genvar slot = 0; slot < NumRegionSlots; slot++) begin : g_slot
    for (genvar bank = 0; bank < PortRows; bank++) begin : g_bank
      logic                  write;
      logic                  read_a;
      logic                  read_b;
      logic                  reader_region;
      logic [RegionRowW-1:0] reader_row;
      logic [RegionRowW-2:0] read_group;
      logic [ BankAddrW-1:0] addr;

      assign write = wr_valid_i && (wr_slot_i == slot[0]) && (wr_row_i[1:0] == bank[1:0]);
      assign read_a = a_valid_i && (a_i.slot == slot[0]);
      assign read_b = b_valid_i && (b_i.slot == slot[0]);
      assign reader_region = read_a ? a_i.region : b_i.region;
      assign reader_row = read_a ? a_i.row : b_i.row;
      // bank k holds row r + ((k - r) mod 4) of the rows r .. r+3
      assign read_group    = (RegionRowW - 1)'(({1'b0, reader_row} +
                                                (RegionRowW + 1)'(PortRows - 1 - bank)) >> 2);
      assign addr = write ? bank_addr(
          wr_region_i, {1'b0, wr_row_i[RegionRowW-1:2]}
      ) : bank_addr(
          reader_region, read_group
      );

      mme_ram_sp #(
          .Depth(RegionDepth),
          .Width(RegionWordW)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (write || read_a || read_b),
          .we_i   (write),
          .addr_i (addr),
          .wdata_i(wr_data_i),
          .rdata_o(bank_data[slot][bank])
      );

      `MME_ASSERT(a_no_read_while_write, !(write && (read_a || read_b)), clk_i, rst_ni)
    end
  end

  // ==========================================================================
  // Row order for each port
  // ==========================================================================

  logic       a_slot_q;
  logic [1:0] a_phase_q;
  logic       a_valid_q;
  logic       b_slot_q;
  logic [1:0] b_phase_q;
  logic       b_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_slot_q  <= 1'b0;
      a_phase_q <= '0;
      a_valid_q <= 1'b0;
      b_slot_q  <= 1'b0;
      b_phase_q <= '0;
      b_valid_q <= 1'b0;
    end else begin
      a_valid_q <= a_valid_i;
      b_valid_q <= b_valid_i;
      if (a_valid_i) begin
        a_slot_q  <= a_i.slot;
        a_phase_q <= a_i.row[1:0];
      end
      if (b_valid_i) begin
        b_slot_q  <= b_i.slot;
        b_phase_q <= b_i.row[1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int offset = 0; offset < PortRows; offset++) begin
      if (a_valid_q) begin
        a_data_o[offset] <= bank_data[a_slot_q][2'(a_phase_q+2'(offset))];
      end
      if (b_valid_q) begin
        b_data_o[offset] <= bank_data[b_slot_q][2'(b_phase_q+2'(offset))];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_ports_apart, !(a_valid_i && b_valid_i && (a_i.slot == b_i.slot)), clk_i, rst_ni)

endmodule
