// ============================================================================
// mme_coarse_line.sv : predictor line of the integer results
// ============================================================================

`include "mme_assert.svh"

module mme_coarse_line
  import mme_pkg::*;
#(
    localparam int unsigned LineAddrW = SessionW + SbColW
) (
    input logic clk_i,
    input logic rst_ni,

    // predictor writes from integer refinement
    input logic     pred_wr_valid_i,
    input pred_wr_t pred_wr_i,

    // token at the output
    input  sb_token_t token_i,
    input  logic      sent_i,
    output logic      wait_o,
    output logic      pred_done_o,

    // neighbour reads
    input  logic                    read_i,
    input  logic    [LineAddrW-1:0] read_address_i,
    output int_mv_t                 read_data_o
);

  localparam int unsigned LineCols = 1 << SbColW;
  localparam int unsigned LineLanes = 4;
  localparam int unsigned LineBanks = 4;
  localparam int unsigned LineRows = NumSessions * LineCols / (LineLanes * LineBanks);
  localparam int unsigned LaneW = $clog2(LineLanes);
  localparam int unsigned BankW = $clog2(LineBanks);
  localparam int unsigned LineRowW = $clog2(LineRows);

  // ==========================================================================
  // Line RAMs
  // ==========================================================================

  // The line is four RAMs of eight sessions, each row holding four SB
  // columns with a write enable per column. The RAM wrapper would otherwise
  // pack the narrow words itself, and one lane decode would drive the mask
  // pins of every bank.
  logic    [    BankW-1:0]                pred_bank;
  logic    [    LaneW-1:0]                pred_lane;
  logic    [ LineRowW-1:0]                pred_row;
  logic    [    BankW-1:0]                line_bank;
  logic    [ LineRowW-1:0]                line_row;
  logic    [    BankW-1:0]                line_bank_q;
  logic    [    LaneW-1:0]                line_lane_q;
  int_mv_t [LineBanks-1:0][LineLanes-1:0] line_rdata;

  assign pred_bank = pred_wr_i.session[SessionW-1-:BankW];
  assign pred_lane = pred_wr_i.sb_x[LaneW-1:0];
  assign pred_row = {pred_wr_i.session[SessionW-BankW-1:0], pred_wr_i.sb_x[SbColW-1:LaneW]};
  assign line_bank = read_address_i[SessionW+SbColW-1-:BankW];
  assign line_row = {
    read_address_i[SessionW+SbColW-BankW-1:SbColW], read_address_i[SbColW-1:LaneW]
  };
  assign read_data_o = line_rdata[line_bank_q][line_lane_q];

  for (genvar bank = 0; bank < LineBanks; bank++) begin : g_line
    logic [LineLanes-1:0] write;

    for (genvar lane = 0; lane < LineLanes; lane++) begin : g_lane
      assign write[lane] = pred_wr_valid_i && pred_bank == BankW'(bank) &&
                           pred_lane == LaneW'(lane);
    end

    mme_ram_1r1w_be #(
        .Depth  (LineRows),
        .Width  (LineLanes * $bits(int_mv_t)),
        .Granule($bits(int_mv_t))
    ) u_line (
        .clk_i  (clk_i),
        .we_i   (write),
        .waddr_i(pred_row),
        .wdata_i({LineLanes{pred_wr_i.mv}}),
        .re_i   (read_i && line_bank == BankW'(bank)),
        .raddr_i(line_row),
        .rdata_o(line_rdata[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_bank_q <= '0;
      line_lane_q <= '0;
    end else if (read_i) begin
      line_bank_q <= line_bank;
      line_lane_q <= read_address_i[LaneW-1:0];
    end
  end

  // ==========================================================================
  // Last SB sent
  // ==========================================================================

  // Last SB sent to integer refinement; the next SB of the same job waits
  // for its predictor write, because it is the left or above neighbour.
  logic                last_valid_q;
  logic [SessionW-1:0] last_session_q;
  logic [ JobSeqW-1:0] last_job_seq_q;
  logic [  SbColW-1:0] last_sb_x_q;
  logic [  SbRowW-1:0] last_sb_y_q;
  logic                last_pending_q;

  assign pred_done_o = pred_wr_valid_i && pred_wr_i.session == last_session_q
                       && pred_wr_i.job_seq == last_job_seq_q && pred_wr_i.sb_x == last_sb_x_q
                       && pred_wr_i.sb_y == last_sb_y_q;

  assign wait_o = last_valid_q && last_pending_q && last_session_q == token_i.job.session
                  && last_job_seq_q == token_i.job.job_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q   <= 1'b0;
      last_session_q <= '0;
      last_job_seq_q <= '0;
      last_sb_x_q    <= '0;
      last_sb_y_q    <= '0;
      last_pending_q <= 1'b0;
    end else begin
      if (pred_done_o) begin
        last_pending_q <= 1'b0;
      end
      if (sent_i) begin
        last_valid_q   <= 1'b1;
        last_session_q <= token_i.job.session;
        last_job_seq_q <= token_i.job.job_seq;
        last_sb_x_q    <= token_i.sb_x;
        last_sb_y_q    <= token_i.sb_y;
        last_pending_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_read_known, read_i |-> !$isunknown(read_address_i), clk_i, rst_ni)

endmodule
