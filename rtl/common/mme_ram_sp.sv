// ============================================================================
// mme_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module mme_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // Arrays past the synthesis memory limit become ASAP7 fakeram macros when
  // the layout flow defines MME_FAKERAM. Simulation keeps the model below.
`ifdef MME_FAKERAM
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = (Depth * Width > MaxFlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_model
    // Behavioural model. Read data appears the cycle after a read request and
    // holds until the next read. Synthesis maps this array to macros.
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    // ========================================================================
    // Macro tiling
    // ========================================================================

    // Both macros are 256 bits wide, and the shallow one is taken whenever it
    // needs no more banks. The macro output must hold while it is not read,
    // as the model's does, so the bank select only changes on a read.
    localparam int unsigned MacroWidth = 256;
    localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : 256;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Banks = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned RowW = Columns * MacroWidth;

    logic [      RowW-1:0]           wdata_row;
    logic [     Banks-1:0][RowW-1:0] bank_rdata;
    logic [     BankW-1:0]           bank;
    logic [     BankW-1:0]           bank_q;
    logic [MacroAddrW-1:0]           row;

    assign wdata_row = RowW'(wdata_i);
    assign bank      = BankW'({{MacroAddrW{1'b0}}, addr_i} >> MacroAddrW);
    assign row       = MacroAddrW'(addr_i);

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        bank_q <= bank;
      end
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic enable;

      assign enable = req_i && (bank == BankW'(b));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroDepth == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (wdata_row[c*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (wdata_row[c*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    assign rdata_o = Width'(bank_rdata[bank_q]);
  end

endmodule
