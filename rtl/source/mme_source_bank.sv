// ============================================================================
// mme_source_bank.sv : one source row bank with registered ports
// ============================================================================

`include "mme_assert.svh"

// Synthesis keeps every bank as its own module, so the bank registers are
// not merged across banks and copies and each still loads only its own
// macros.
(* keep_hierarchy *)
module mme_source_bank #(
    parameter int unsigned Depth    = 64,
    parameter int unsigned Segments = 4,
    parameter int unsigned SegmentW = 160,
    localparam int unsigned AddrW   = $clog2(Depth),
    localparam int unsigned RowW    = Segments * SegmentW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Segments-1:0] write_enable_i,
    input logic [   AddrW-1:0] write_address_i,
    input logic [    RowW-1:0] write_data_i,

    input  logic             read_enable_i,
    input  logic [AddrW-1:0] read_address_i,
    output logic [ RowW-1:0] read_data_o
);

  // ==========================================================================
  // Write stage
  // ==========================================================================

  // Every bank registers its own copy of the write, so each enable flop
  // drives the enables of one segment's macros only. A write lands one cycle
  // after it is presented.
  logic [Segments-1:0] write_enable_q;
  logic [   AddrW-1:0] write_address_q;
  logic [    RowW-1:0] write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_enable_q <= '0;
    end else begin
      write_enable_q <= write_enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    write_address_q <= write_address_i;
    write_data_q    <= write_data_i;
  end

  // ==========================================================================
  // Read stage
  // ==========================================================================

  // The read is registered here as well, so each address flop drives the
  // address pins of one bank only. The RAM reads in the next cycle.
  logic             read_enable_q;
  logic [AddrW-1:0] read_address_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_enable_q <= 1'b0;
    end else begin
      read_enable_q <= read_enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_address_q <= read_address_i;
  end

  // ==========================================================================
  // Segment RAMs
  // ==========================================================================

  // One RAM per segment writes whole words, so no write mask is needed and
  // the enable reaches only the write enable pins.
  for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
    mme_ram_1r1w #(
        .Depth(Depth),
        .Width(SegmentW)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (write_enable_q[segment]),
        .waddr_i(write_address_q),
        .wdata_i(write_data_q[segment*SegmentW+:SegmentW]),
        .re_i   (read_enable_q),
        .raddr_i(read_address_q),
        .rdata_o(read_data_o[segment*SegmentW+:SegmentW])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // a read never meets the write still in the write stage
  `MME_ASSERT(a_read_after_write,
              !(read_enable_q && write_enable_q != '0 && read_address_q == write_address_q), clk_i,
              rst_ni)

endmodule
