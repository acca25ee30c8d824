// ============================================================================
// mme_source_store.sv : source slot storage with four-row read ports
// ============================================================================

`include "mme_assert.svh"

module mme_source_store
  import mme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // beat writes
    input logic                            wr_valid_i,
    input logic          [SourceSlotW-1:0] wr_slot_i,
    input logic          [            5:0] wr_row_i,
    input logic          [            3:0] wr_segment_en_i,
    input sample_row64_t                   wr_data_i,

    // clear writes, never in a cycle with a beat write
    input logic                   clear_valid_i,
    input logic [SourceSlotW-1:0] clear_slot_i,
    input logic [            3:0] clear_address_i,

    // read ports, data two cycles after the request
    input  logic         [2:0] rd_valid_i,
    input  src_rd_req_t  [2:0] rd_req_i,
    output source_rows_t [2:0] rd_data_o
);

  localparam int unsigned NumPorts = 3;
  localparam int unsigned NumCopies = 2;
  localparam int unsigned Banks = PortRows;
  localparam int unsigned GroupW = $clog2(SbSize / Banks);
  localparam int unsigned BankAddrW = SourceSlotW + GroupW;
  localparam int unsigned BankDepth = NumSourceSlots * SbSize / Banks;
  localparam int unsigned RowBits = SbSize * SampleW;
  localparam int unsigned Segments = 4;
  localparam int unsigned SegmentBits = RowBits / Segments;

  // Every slot sits in both copies, so a bank is as deep as four slots.
  // Copy 0 serves port 0 (integer refinement), which reads every cycle of its
  // search. Copy 1 serves ports 1 (fractional search) and 2 (averaging),
  // which the source unit never requests in the same cycle.
  localparam logic [NumPorts-1:0] PortCopy = 3'b110;

  // ==========================================================================
  // Request stage
  // ==========================================================================

  logic        [NumPorts-1:0] req_valid_q;
  src_rd_req_t [NumPorts-1:0] req_q;
  src_rd_req_t [NumPorts-1:0] data_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= '0;
      req_q       <= '0;
      data_req_q  <= '0;
    end else begin
      req_valid_q <= rd_valid_i;
      for (int port = 0; port < NumPorts; port++) begin
        if (rd_valid_i[port]) begin
          req_q[port] <= rd_req_i[port];
        end
      end
      data_req_q <= req_q;
    end
  end

  // ==========================================================================
  // Bank writes
  // ==========================================================================

  // Rows are spread over the banks by their two low bits, so any four
  // consecutive rows come from four different banks.
  logic [Banks-1:0][ Segments-1:0] write_enable;
  logic [Banks-1:0][BankAddrW-1:0] write_address;
  logic [Banks-1:0][  RowBits-1:0] write_data;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      write_enable[bank]  = '0;
      write_address[bank] = {clear_slot_i, clear_address_i};
      write_data[bank]    = '0;
      if (wr_valid_i && wr_row_i[1:0] == 2'(bank)) begin
        write_enable[bank]  = wr_segment_en_i;
        write_address[bank] = {wr_slot_i, wr_row_i[5:2]};
        write_data[bank]    = wr_data_i;
      end else if (clear_valid_i) begin
        write_enable[bank] = '1;
      end
    end
  end

  // ==========================================================================
  // Copies
  // ==========================================================================

  logic [NumCopies-1:0][Banks-1:0][RowBits-1:0] bank_data;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy
    // Reader of this copy, taken from the request itself. Each bank registers
    // its own read address, which the RAM uses in the next cycle.
    logic                   read_enable;
    logic [            5:0] read_row;
    logic [SourceSlotW-1:0] read_slot;

    always_comb begin
      read_enable = 1'b0;
      read_row    = '0;
      read_slot   = '0;
      for (int port = 0; port < NumPorts; port++) begin
        if (rd_valid_i[port] && PortCopy[port] == 1'(copy)) begin
          read_enable = 1'b1;
          read_row    = rd_req_i[port].row;
          read_slot   = rd_req_i[port].slot;
        end
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic [5:0] bank_row;

      // row of the four that this bank supplies
      assign bank_row = read_row + {4'd0, 2'(bank) - read_row[1:0]};

      mme_source_bank #(
          .Depth   (BankDepth),
          .Segments(Segments),
          .SegmentW(SegmentBits)
      ) u_bank (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .write_enable_i (write_enable[bank]),
          .write_address_i(write_address[bank]),
          .write_data_i   (write_data[bank]),
          .read_enable_i  (read_enable),
          .read_address_i ({read_slot, bank_row[5:2]}),
          .read_data_o    (bank_data[copy][bank])
      );
    end
  end

  // ==========================================================================
  // Output rotation
  // ==========================================================================

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int row = 0; row < PortRows; row++) begin
        logic [1:0] bank;
        bank = data_req_q[port].row[1:0] + 2'(row);
        rd_data_o[port][row] = bank_data[PortCopy[port]][bank];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_one_reader_a_b,
              !(req_valid_q[0] && req_valid_q[1] && req_q[0].slot == req_q[1].slot), clk_i, rst_ni)
  `MME_ASSERT(a_one_reader_a_c,
              !(req_valid_q[0] && req_valid_q[2] && req_q[0].slot == req_q[2].slot), clk_i, rst_ni)
  `MME_ASSERT(a_shared_copy, !(rd_valid_i[1] && rd_valid_i[2]), clk_i, rst_ni)
  `MME_ASSERT(a_clear_apart, !(wr_valid_i && clear_valid_i), clk_i, rst_ni)

endmodule
