// ============================================================================
// mme_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module mme_ram_1r1w #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // Arrays past the synthesis memory limit go to the masked wrapper, which
  // maps them to ASAP7 fakeregfile macros when MME_FAKERAM is defined.
`ifdef MME_FAKERAM
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = (Depth * Width > MaxFlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_model
    // A read of the address written in the same cycle returns the old data.
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    mme_ram_1r1w_be #(
        .Depth  (Depth),
        .Width  (Width),
        .Granule(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
  end

endmodule
