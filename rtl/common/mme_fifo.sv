// ============================================================================
// mme_fifo.sv : synchronous FIFO with valid/ready ports
// ============================================================================

`include "mme_assert.svh"

module mme_fifo #(
    // verilog_format: off
    parameter  type         data_t = logic [7:0],
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
    // verilog_format: on
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o,

    output logic [CountW-1:0] count_o
);

  // Small flop array; deep FIFOs in the design use the RAM wrappers instead.
  data_t              entries_q   [Depth];
  logic  [  PtrW-1:0] read_ptr_q;
  logic  [  PtrW-1:0] write_ptr_q;
  logic  [CountW-1:0] count_q;

  logic               push;
  logic               pop;

  assign in_ready_o  = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = entries_q[read_ptr_q];
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PtrW'(Depth - 1)) ? '0 : write_ptr_q + PtrW'(1);
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PtrW'(Depth - 1)) ? '0 : read_ptr_q + PtrW'(1);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[write_ptr_q] <= in_data_i;
    end
  end

  // invariants
  `MME_ASSERT(a_count_bound, count_q <= CountW'(Depth), clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_in, in_valid_i, in_ready_o, in_data_i, clk_i, rst_ni)
  // verilog_format: off
  `MME_ASSERT(a_out_hold, out_valid_o && !out_ready_i && !flush_i |=>
              out_valid_o && $stable(out_data_o), clk_i, rst_ni)
  // verilog_format: on

endmodule
