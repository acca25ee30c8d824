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
    input  logic [   AddrW-1:0] waddr_i,
    input  logic [   Width-1:0] wdata_i,
    input  logic                re_i,
    input  logic [   AddrW-1:0] raddr_i,
    output logic [   Width-1:0] rdata_o
);

  // Arrays past the synthesis memory limit become ASAP7 fakeregfile macros
  // when the layout flow defines MME_FAKERAM. Simulation keeps the model.
`ifdef MME_FAKERAM
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = (Depth * Width > MaxFlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_model
    // One array per granule. A read of the address written in the same cycle
    // returns the old data.
    for (genvar granule = 0; granule < Granules; granule++) begin : g_granule
      logic [Granule-1:0] mem_q[Depth];
      logic [Granule-1:0] rdata_q;

      always_ff @(posedge clk_i) begin
        if (we_i[granule]) begin
          mem_q[waddr_i] <= wdata_i[granule*Granule+:Granule];
        end
        if (re_i) begin
          rdata_q <= mem_q[raddr_i];
        end
      end

      assign rdata_o[granule*Granule+:Granule] = rdata_q;
    end
  end else begin : g_macro
    // ========================================================================
    // Macro tiling
    // ========================================================================

    // Words narrower than half a macro row are packed several to a row, and
    // the bit write mask keeps the neighbours. The mapping assumes that the
    // macro holds its output while not read and returns the old word when
    // one address is read and written in the same cycle, as the model does.
    localparam int unsigned MacroWidth = 64;
    // verilog_format: off
    localparam int unsigned Pack = (Width > MacroWidth / 2) ? 1 :
                                   1 << ($clog2(MacroWidth / Width + 1) - 1);
    // verilog_format: on
    localparam int unsigned LaneW = $clog2(Pack);
    localparam int unsigned Rows = (Depth + Pack - 1) / Pack;
    localparam int unsigned MacroDepth = (Rows <= 64) ? 64 : 128;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Banks = (Rows + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width * Pack + MacroWidth - 1) / MacroWidth;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned LaneSelW = (Pack > 1) ? LaneW : 1;
    localparam int unsigned RowW = Columns * MacroWidth;

    logic [    RowW-1:0]           wmask_row;
    logic [    RowW-1:0]           wdata_row;
    logic [   Banks-1:0][RowW-1:0] bank_rdata;
    logic [    RowW-1:0]           rdata_row;
    logic [   AddrW-1:0]           wrow;
    logic [   AddrW-1:0]           rrow;
    logic [   BankW-1:0]           wbank;
    logic [   BankW-1:0]           rbank;
    logic [   BankW-1:0]           rbank_q;
    logic [LaneSelW-1:0]           rlane;
    logic [LaneSelW-1:0]           rlane_q;

    // addresses
    assign wrow = waddr_i >> LaneW;
    assign rrow = raddr_i >> LaneW;
    assign wbank = BankW'({{MacroAddrW{1'b0}}, wrow} >> MacroAddrW);
    assign rbank = BankW'({{MacroAddrW{1'b0}}, rrow} >> MacroAddrW);
    assign rlane = (Pack > 1) ? LaneSelW'(raddr_i) : '0;

    // write data and mask
    assign wdata_row = RowW'({Pack{wdata_i}});

    // A whole-word write ties the mask high, so the write enable does not
    // drive hundreds of mask pins.
    if (Pack == 1 && Granules == 1) begin : g_full_mask
      assign wmask_row = '1;
    end else begin : g_word_mask
      logic [Width-1:0]    wmask_word;
      logic [LaneSelW-1:0] wlane;

      assign wlane = (Pack > 1) ? LaneSelW'(waddr_i) : '0;

      for (genvar granule = 0; granule < Granules; granule++) begin : g_granule
        assign wmask_word[granule*Granule+:Granule] = {Granule{we_i[granule]}};
      end

      assign wmask_row = RowW'(wmask_word) << (wlane * Width);
    end

    // read select
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rbank_q <= rbank;
        rlane_q <= rlane;
      end
    end

    assign rdata_row = bank_rdata[rbank_q];
    assign rdata_o   = rdata_row[rlane_q*Width+:Width];

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic write;
      logic read;

      assign write = (|we_i) && (wbank == BankW'(b));
      assign read  = re_i && (rbank == BankW'(b));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write),
              .waddr_in (MacroAddrW'(wrow)),
              .wdata_in (wdata_row[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_row[c*MacroWidth+:MacroWidth]),
              .rclk     (clk_i),
              .ren_in   (read),
              .raddr_in (MacroAddrW'(rrow)),
              .rdata_out(bank_rdata[b][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write),
              .waddr_in (MacroAddrW'(wrow)),
              .wdata_in (wdata_row[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_row[c*MacroWidth+:MacroWidth]),
              .rclk     (clk_i),
              .ren_in   (read),
              .raddr_in (MacroAddrW'(rrow)),
              .rdata_out(bank_rdata[b][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end
  end

endmodule
