// ============================================================================
// mme_coarse_window.sv : window tags, writer and double buffer
// ============================================================================

`include "mme_assert.svh"

module mme_coarse_window
  import mme_pkg::*;
#(
    // verilog_format: off
    parameter  int unsigned OpenW    = 7,
    localparam int unsigned NumTags  = 1 << AxiTagW,
    localparam int unsigned WinRows  = 32,
    localparam int unsigned WinCols  = 48,
    localparam int unsigned WinRowW  = $clog2(WinRows),
    localparam int unsigned WinAddrW = WinRowW + 1,
    localparam int unsigned GranuleW = 3
    // verilog_format: on
) (
    input logic clk_i,
    input logic rst_ni,

    // requests from the fetch
    output logic        [ NumTags-1:0] tag_busy_o,
    input  logic                       issue_i,
    input  logic        [ AxiTagW-1:0] issue_tag_i,
    input  logic                       issue_buffer_i,
    input  logic        [ WinRowW-1:0] issue_row_i,
    input  logic signed [GranuleW-1:0] issue_granule_i,
    input  logic                       setup_i,
    input  logic                       setup_buffer_i,
    input  logic                       setup_bd10_i,
    output logic        [         1:0] buffer_idle_o,

    // averaged reference window data
    input logic        rd_rsp_valid_i,
    input axi_rd_rsp_t rd_rsp_i,

    // window rows to the scan
    input  logic                             rd_i,
    input  logic [WinAddrW-1:0]              rd_address_i,
    output logic [ WinCols-1:0][SampleW-1:0] rd_data_o
);

  typedef struct packed {
    logic                       buffer;
    logic [WinRowW-1:0]         row;
    logic signed [GranuleW-1:0] granule;
  } tag_entry_t;

  logic       [NumTags-1:0]            tag_busy_q;
  tag_entry_t                          tag_table_q   [NumTags];
  logic       [        1:0]            tag_beat_q    [NumTags];
  logic       [        1:0][OpenW-1:0] buffer_open_q;

  assign tag_busy_o = tag_busy_q;

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_idle
    assign buffer_idle_o[buffer] = (buffer_open_q[buffer] == '0);
  end

  // ==========================================================================
  // Response decode
  // ==========================================================================

  logic        rsp_valid_q;
  axi_rd_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= rd_rsp_valid_i;
      if (rd_rsp_valid_i) begin
        rsp_q <= rd_rsp_i;
      end
    end
  end

  tag_entry_t                             rsp_entry;
  logic        [        1:0]              rsp_beat;
  logic                                   rsp_bd10;
  logic signed [        3:0]              rsp_granule;
  logic        [        2:0]              win_write_enable;
  logic        [WinCols-1:0][SampleW-1:0] win_write_data;
  logic        [        1:0]              buffer_bd10_q;
  logic                                   burst_done;

  assign rsp_entry = tag_table_q[rsp_q.tag];
  assign rsp_beat = tag_beat_q[rsp_q.tag];
  assign rsp_bd10 = buffer_bd10_q[rsp_entry.buffer];
  assign burst_done = rsp_valid_q && rsp_q.last;
  assign rsp_granule = rsp_bd10 ? 4'(rsp_entry.granule) + 4'(rsp_beat)
                                : 4'(rsp_entry.granule) + 4'({rsp_beat, 1'b0});

  always_comb begin
    win_write_enable = '0;
    win_write_data   = '0;
    for (int granule = 0; granule < 3; granule++) begin
      if (rsp_bd10) begin
        for (int sample = 0; sample < 16; sample ++) begin
          win_write_data[16*granule+sample] = rsp_q.data[16*sample+:SampleW];
        end
        if (rsp_granule == 4'(granule)) win_write_enable[granule] = 1'b1;
      end else begin
        for (int sample = 0; sample < 16; sample ++) begin
          if (rsp_granule == 4'(granule)) begin
            win_write_data[16*granule+sample] = SampleW'(rsp_q.data[8*sample+:8]);
          end else begin
            win_write_data[16*granule+sample] = SampleW'(rsp_q.data[8*(16+sample)+:8]);
          end
        end
        if (rsp_granule == 4'(granule) || rsp_granule + 4'sd1 == 4'(granule)) begin
          win_write_enable[granule] = 1'b1;
        end
      end
    end
    if (!rsp_valid_q) win_write_enable = '0;
  end

  // ==========================================================================
  // Window buffers
  // ==========================================================================

  // Window write register. The tag lookup and granule compare leave no time
  // for the RAM's setup, so a beat is written one cycle after it is decoded.
  // The end of its burst reaches buffer_open_q one cycle later as well, so a
  // scan never starts before the last row has landed.
  logic [         2:0]              win_we_q;
  logic [WinAddrW-1:0]              win_address_q;
  logic [ WinCols-1:0][SampleW-1:0] win_data_q;
  logic                             burst_done_q;
  logic                             burst_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_we_q       <= '0;
      win_address_q  <= '0;
      win_data_q     <= '0;
      burst_done_q   <= 1'b0;
      burst_buffer_q <= 1'b0;
    end else begin
      win_we_q     <= win_write_enable;
      burst_done_q <= burst_done;
      if (rsp_valid_q) begin
        win_address_q  <= {rsp_entry.buffer, rsp_entry.row};
        win_data_q     <= win_write_data;
        burst_buffer_q <= rsp_entry.buffer;
      end
    end
  end

  // One RAM per 16-sample granule, so each write enable drives the enables
  // of three macros. A masked RAM would drive 160 mask pins from each one.
  for (genvar granule = 0; granule < 3; granule++) begin : g_window
    mme_ram_1r1w #(
        .Depth(2 * WinRows),
        .Width(16 * SampleW)
    ) u_window (
        .clk_i  (clk_i),
        .we_i   (win_we_q[granule]),
        .waddr_i(win_address_q),
        .wdata_i(win_data_q[16*granule+:16]),
        .re_i   (rd_i),
        .raddr_i(rd_address_i),
        .rdata_o(rd_data_o[16*granule+:16])
    );
  end

  // ==========================================================================
  // Tags and open bursts
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q    <= '0;
      buffer_open_q <= '0;
      buffer_bd10_q <= '0;
      for (int tag = 0; tag < NumTags; tag++) begin
        tag_table_q[tag] <= '0;
        tag_beat_q[tag]  <= '0;
      end
    end else begin
      if (issue_i) begin
        tag_busy_q[issue_tag_i] <= 1'b1;
        tag_table_q[issue_tag_i] <= '{
            buffer: issue_buffer_i,
            row: issue_row_i,
            granule: issue_granule_i
        };
        tag_beat_q[issue_tag_i] <= '0;
      end
      if (rsp_valid_q) begin
        tag_beat_q[rsp_q.tag] <= rsp_beat + 2'd1;
      end
      if (burst_done) begin
        tag_busy_q[rsp_q.tag] <= 1'b0;
      end
      for (int buffer = 0; buffer < 2; buffer++) begin
        buffer_open_q[buffer] <= buffer_open_q[buffer]
                                 + OpenW'(issue_i && issue_buffer_i == 1'(buffer))
                                 - OpenW'(burst_done_q && burst_buffer_q == 1'(buffer));
      end
      if (setup_i) begin
        buffer_bd10_q[setup_buffer_i] <= setup_bd10_i;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_rsp_tag_busy, rsp_valid_q |-> tag_busy_q[rsp_q.tag], clk_i, rst_ni)
  `MME_ASSERT(a_window_write_open, |win_we_q |-> buffer_open_q[win_address_q[WinRowW]] != '0,
              clk_i, rst_ni)
  `MME_ASSERT(a_window_read_write,
              !(rd_i && |win_we_q && rd_address_i[WinRowW] == win_address_q[WinRowW]), clk_i,
              rst_ni)

  logic unused;
  assign unused = ^rsp_q.err;

endmodule
