// ============================================================================
// mme_coarse_fetch.sv : averaged reference window read requests
// ============================================================================

`include "mme_assert.svh"

module mme_coarse_fetch
  import mme_pkg::*;
#(
    // verilog_format: off
    localparam int unsigned NumTags  = 1 << AxiTagW,
    localparam int unsigned WinRowW  = 5,
    localparam int unsigned GranuleW = 3
    // verilog_format: on
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  kill_valid_i,
    input kill_t kill_i,

    // token being fetched
    input  sb_token_t token_i,
    input  logic      pending_i,
    input  logic      search_i,
    input  logic      buffer_idle_i,
    output logic      done_o,

    // window tags
    input  logic        [ NumTags-1:0] tag_busy_i,
    output logic                       issue_o,
    output logic        [ AxiTagW-1:0] issue_tag_o,
    output logic        [ WinRowW-1:0] issue_row_o,
    output logic signed [GranuleW-1:0] issue_granule_o,
    output logic                       setup_o,

    // averaged reference window client
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output axi_rd_req_t rd_req_o
);

  typedef enum logic [2:0] {
    FetchIdle,
    FetchSetup,
    FetchAddress,
    FetchIssue
  } fetch_state_e;

  fetch_state_e                      fetch_state_q;
  logic                              fetch_killed;
  logic         [          DimW-1:0] avg_width;
  logic         [          DimW-1:0] avg_height;
  logic         [          DimW-1:0] fetch_row_first_q;
  logic         [          DimW-1:0] fetch_row_last_q;
  logic         [          DimW-1:0] fetch_row_q;
  logic         [          DimW-1:0] fetch_beat_first_q;
  logic         [          DimW-1:0] fetch_beat_last_q;
  logic         [      AxiAddrW-1:0] fetch_row_address_q;
  logic         [SbRowW+StrideW+4:0] fetch_offset_q;
  logic                              fetch_second_q;

  logic         [       AxiTagW-1:0] free_tag;
  logic                              tag_available;

  // verilog_format: off
  assign fetch_killed = token_i.kill ||
                        (kill_valid_i && kill_i.session == token_i.job.session &&
                         seq_in_range(token_i.job.job_seq, kill_i.seq_first, kill_i.seq_last));
  // verilog_format: on
  assign avg_width    = (token_i.job.width + DimW'(3)) >> 2;
  assign avg_height   = (token_i.job.height + DimW'(3)) >> 2;

  always_comb begin
    free_tag      = '0;
    tag_available = 1'b0;
    for (int tag = NumTags - 1; tag >= 0; tag--) begin
      if (!tag_busy_i[tag]) begin
        free_tag      = AxiTagW'(tag);
        tag_available = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Window span
  // ==========================================================================

  // plane span of the 48 x 32 window, clipped to the averaged plane
  logic signed [DimW+1:0] span_col_first;
  logic signed [DimW+1:0] span_col_last;
  logic signed [DimW+1:0] span_row_first;
  logic signed [DimW+1:0] span_row_last;

  assign span_col_first = $signed({2'b00, DimW'({token_i.sb_x, 4'd0})}) - 16;
  assign span_col_last  = $signed({2'b00, DimW'({token_i.sb_x, 4'd0})}) + 31;
  assign span_row_first = $signed({2'b00, DimW'({token_i.sb_y, 4'd0})}) - 8;
  assign span_row_last  = $signed({2'b00, DimW'({token_i.sb_y, 4'd0})}) + 23;

  logic [DimW-1:0] clip_col_first;
  logic [DimW-1:0] clip_col_last;
  logic [DimW-1:0] clip_row_first;
  logic [DimW-1:0] clip_row_last;

  assign clip_col_first = (span_col_first < 0) ? '0 : DimW'(span_col_first);
  // verilog_format: off
  assign clip_col_last  = (span_col_last > $signed({2'b00, avg_width}) - 1) ? avg_width - DimW'(1)
                                                                            : DimW'(span_col_last);
  // verilog_format: on
  assign clip_row_first = (span_row_first < 0) ? '0 : DimW'(span_row_first);
  // verilog_format: off
  assign clip_row_last  = (span_row_last > $signed({2'b00, avg_height}) - 1) ? avg_height - DimW'(1)
                                                                             : DimW'(span_row_last);
  // verilog_format: on

  // ==========================================================================
  // Bursts
  // ==========================================================================

  // bursts of the current row, split at a 4 KiB boundary
  logic [    DimW-1:0] row_beats;
  logic [         7:0] beats_to_page;
  logic [    DimW-1:0] first_beats;
  logic                row_split;
  logic [    DimW-1:0] burst_first_beat;
  logic [    DimW-1:0] burst_beats;
  logic [AxiAddrW-1:0] burst_address;

  assign row_beats = fetch_beat_last_q - fetch_beat_first_q + DimW'(1);
  assign beats_to_page = 8'((13'h1000 - {1'b0, fetch_row_address_q[11:0]}) >> 5);
  assign first_beats = (DimW'(beats_to_page) < row_beats) ? DimW'(beats_to_page) : row_beats;
  assign row_split = (first_beats != row_beats);
  assign burst_first_beat = fetch_second_q ? fetch_beat_first_q + first_beats : fetch_beat_first_q;
  assign burst_beats = fetch_second_q ? row_beats - first_beats : first_beats;
  assign burst_address    = fetch_second_q ? fetch_row_address_q + AxiAddrW'({first_beats, 5'd0})
                                           : fetch_row_address_q;

  // window granule (16 window columns) of a beat, window column 0 is plane
  // column 16 sx - 16
  logic signed [3:0] burst_granule;

  always_comb begin
    if (token_i.job.bd10) begin
      burst_granule = 4'(burst_first_beat) - 4'(token_i.sb_x) + 4'sd1;
    end else begin
      burst_granule = 4'({burst_first_beat, 1'b0}) - 4'(token_i.sb_x) + 4'sd1;
    end
  end

  logic        issue;
  logic        fetch_last_burst;

  // request register, so a waiting request never changes
  logic        req_valid_q;
  axi_rd_req_t req_q;

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;
  assign issue          = (fetch_state_q == FetchIssue) && !fetch_killed && tag_available
                          && (!req_valid_q || rd_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (issue) begin
      req_valid_q   <= 1'b1;
      req_q.addr    <= burst_address;
      req_q.len     <= AxiLenW'(burst_beats - DimW'(1));
      req_q.session <= token_i.job.session;
      req_q.job_seq <= token_i.job.job_seq;
      req_q.tag     <= free_tag;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign issue_o          = issue;
  assign issue_tag_o      = free_tag;
  assign issue_row_o      = WinRowW'(fetch_row_q - (DimW'({token_i.sb_y, 4'd0}) - DimW'(8)));
  assign issue_granule_o  = GranuleW'(burst_granule);
  assign setup_o          = (fetch_state_q == FetchSetup);

  // ==========================================================================
  // Row sequencing
  // ==========================================================================

  assign fetch_last_burst = (fetch_row_q == fetch_row_last_q) && (fetch_second_q || !row_split);

  logic fetch_finish;
  logic fetch_skip;

  assign fetch_finish = (fetch_state_q == FetchIssue) &&
                        (fetch_killed || (issue && fetch_last_burst));
  assign fetch_skip = (fetch_state_q == FetchIdle) && pending_i && !search_i;
  assign done_o = fetch_finish || fetch_skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_state_q       <= FetchIdle;
      fetch_row_first_q   <= '0;
      fetch_row_last_q    <= '0;
      fetch_row_q         <= '0;
      fetch_beat_first_q  <= '0;
      fetch_beat_last_q   <= '0;
      fetch_row_address_q <= '0;
      fetch_offset_q      <= '0;
      fetch_second_q      <= 1'b0;
    end else begin
      unique case (fetch_state_q)
        FetchIdle: begin
          if (pending_i && search_i && buffer_idle_i) begin
            fetch_state_q <= FetchSetup;
          end
        end
        FetchSetup: begin
          fetch_row_first_q <= clip_row_first;
          fetch_row_last_q <= clip_row_last;
          fetch_row_q <= clip_row_first;
          fetch_beat_first_q <= token_i.job.bd10 ? clip_col_first >> 4 : clip_col_first >> 5;
          fetch_beat_last_q <= token_i.job.bd10 ? clip_col_last >> 4 : clip_col_last >> 5;
          fetch_offset_q     <= (SbRowW+StrideW+5)'(clip_row_first) *
                                (SbRowW+StrideW+5)'(token_i.job.avg_stride);
          fetch_second_q <= 1'b0;
          fetch_state_q <= FetchAddress;
        end
        FetchAddress: begin
          fetch_row_address_q <= token_i.job.ref_avg_addr + AxiAddrW'(fetch_offset_q)
                                 + AxiAddrW'({fetch_beat_first_q, 5'd0});
          fetch_state_q <= FetchIssue;
        end
        FetchIssue: begin
          if (fetch_finish) begin
            fetch_state_q <= FetchIdle;
          end else if (issue) begin
            if (row_split && !fetch_second_q) begin
              fetch_second_q <= 1'b1;
            end else begin
              fetch_second_q      <= 1'b0;
              fetch_row_q         <= fetch_row_q + DimW'(1);
              fetch_row_address_q <= fetch_row_address_q + AxiAddrW'(token_i.job.avg_stride);
            end
          end
        end
        default: fetch_state_q <= FetchIdle;
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT_HANDSHAKE(a_rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `MME_ASSERT(a_burst_len, rd_req_valid_o |-> rd_req_o.len < AxiLenW'(4), clk_i, rst_ni)

  logic unused;
  assign unused = ^{fetch_row_first_q, span_col_first, span_row_first, span_col_last[1:0]};

endmodule
