// ============================================================================
// mme_ram_1r1w_be.sv : one-read one-write RAM with granule write enables
// ============================================================================

module mme_ram_1r1w_be #(
  parameter int unsigned Depth    = 16,
  parameter int unsigned Width    = 640,
  parameter int unsigned Granule  = 160,
  localparam int unsigned AddrW   = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned Granules = Width / Granule
) (
  input  logic                clk_i,
  input  logic [Granules-1:0] we_i,
  input  logic [AddrW-1:0]    waddr_i,
  input  logic [Width-1:0]    wdata_i,
  input  logic                re_i,
  input  logic [AddrW-1:0]    raddr_i,
  output logic [Width-1:0]    rdata_o
);

  // One array per granule, so synthesis can map each to a maskless macro.
  for (genvar granule = 0; granule < Granules; granule++) begin : g_granule
    mme_ram_1r1w #(
      .Depth(Depth),
      .Width(Granule)
    ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we_i[granule]),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i[granule*Granule+:Granule]),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o[granule*Granule+:Granule])
    );
  end

endmodule
