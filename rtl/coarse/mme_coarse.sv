// ============================================================================
// mme_coarse.sv : coarse search stage and predictor line
// ============================================================================

`include "mme_assert.svh"

module mme_coarse
  import mme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // token chain
    input  logic       in_tok_valid_i,
    output logic       in_tok_ready_o,
    input  sb_token_t  in_tok_i,
    output logic       out_tok_valid_o,
    input  logic       out_tok_ready_i,
    output sb_token_t  out_tok_o,
    output cand_list_t out_cands_o,
    output quad_list_t out_quads_o,
    input  logic       kill_valid_i,
    input  kill_t      kill_i,

    // averaged reference window client
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output axi_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    input  axi_rd_rsp_t rd_rsp_i,

    // averaged source SB
    output logic        avg_rd_valid_o,
    output avg_rd_req_t avg_rd_o,
    input  avg_row_t    avg_rd_data_i,

    // predictor line writes from integer refinement
    input logic     pred_wr_valid_i,
    input pred_wr_t pred_wr_i
);

  localparam int unsigned WinRows = 32;
  localparam int unsigned NumTags = 1 << AxiTagW;
  localparam int unsigned OpenW = 7;
  localparam int unsigned LineCols = 1 << SbColW;
  localparam int unsigned LineLanes = 4;
  localparam int unsigned LineBanks = 4;
  localparam int unsigned LineRows = NumSessions * LineCols / (LineLanes * LineBanks);
  localparam int unsigned LaneW = $clog2(LineLanes);
  localparam int unsigned BankW = $clog2(LineBanks);
  localparam int unsigned LineRowW = $clog2(LineRows);

  typedef enum logic [2:0] {
    FetchIdle,
    FetchSetup,
    FetchAddress,
    FetchIssue
  } fetch_state_e;

  typedef enum logic [2:0] {
    OutIdle,
    OutScan,
    OutWaitPred,
    OutReadLine,
    OutLineData,
    OutSend
  } out_state_e;

  typedef struct packed {
    logic              buffer;
    logic [4:0]        row;
    logic signed [2:0] granule;
  } tag_entry_t;

  // ==========================================================================
  // Token slots
  // ==========================================================================

  // Two tokens are held: one being scanned or sent, one being fetched.
  sb_token_t [1:0] token_q;
  logic      [1:0] token_valid_q;
  logic      [1:0] fetched_q;
  logic            in_ptr_q;
  logic            fetch_ptr_q;
  logic            out_ptr_q;

  function automatic logic needs_search(sb_token_t token);
    return token.kind == TokSb && !token.kill && token.job.search_en;
  endfunction

  assign in_tok_ready_o = !token_valid_q[in_ptr_q];

  // ==========================================================================
  // Window fetch
  // ==========================================================================

  fetch_state_e                                 fetch_state_q;
  sb_token_t                                    fetch_token;
  logic                                         fetch_killed;
  logic         [          DimW-1:0]            avg_width;
  logic         [          DimW-1:0]            avg_height;
  logic         [          DimW-1:0]            fetch_row_first_q;
  logic         [          DimW-1:0]            fetch_row_last_q;
  logic         [          DimW-1:0]            fetch_row_q;
  logic         [          DimW-1:0]            fetch_beat_first_q;
  logic         [          DimW-1:0]            fetch_beat_last_q;
  logic         [      AxiAddrW-1:0]            fetch_row_address_q;
  logic         [SbRowW+StrideW+4:0]            fetch_offset_q;
  logic                                         fetch_second_q;

  logic         [       NumTags-1:0]            tag_busy_q;
  tag_entry_t                                   tag_table_q         [NumTags];
  logic         [               1:0]            tag_beat_q          [NumTags];
  logic         [               1:0][OpenW-1:0] buffer_open_q;
  logic         [       AxiTagW-1:0]            free_tag;
  logic                                         tag_available;

  assign fetch_token  = token_q[fetch_ptr_q];
  // verilog_format: off
  assign fetch_killed = fetch_token.kill ||
                        (kill_valid_i && kill_i.session == fetch_token.job.session &&
                         seq_in_range(fetch_token.job.job_seq, kill_i.seq_first, kill_i.seq_last));
  // verilog_format: on
  assign avg_width    = (fetch_token.job.width + DimW'(3)) >> 2;
  assign avg_height   = (fetch_token.job.height + DimW'(3)) >> 2;

  always_comb begin
    free_tag      = '0;
    tag_available = 1'b0;
    for (int tag = NumTags - 1; tag >= 0; tag--) begin
      if (!tag_busy_q[tag]) begin
        free_tag      = AxiTagW'(tag);
        tag_available = 1'b1;
      end
    end
  end

  // plane span of the 48 x 32 window, clipped to the averaged plane
  logic signed [DimW+1:0] span_col_first;
  logic signed [DimW+1:0] span_col_last;
  logic signed [DimW+1:0] span_row_first;
  logic signed [DimW+1:0] span_row_last;

  assign span_col_first = $signed({2'b00, DimW'({fetch_token.sb_x, 4'd0})}) - 16;
  assign span_col_last  = $signed({2'b00, DimW'({fetch_token.sb_x, 4'd0})}) + 31;
  assign span_row_first = $signed({2'b00, DimW'({fetch_token.sb_y, 4'd0})}) - 8;
  assign span_row_last  = $signed({2'b00, DimW'({fetch_token.sb_y, 4'd0})}) + 23;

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
    if (fetch_token.job.bd10) begin
      burst_granule = 4'(burst_first_beat) - 4'(fetch_token.sb_x) + 4'sd1;
    end else begin
      burst_granule = 4'({burst_first_beat, 1'b0}) - 4'(fetch_token.sb_x) + 4'sd1;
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
      req_q.session <= fetch_token.job.session;
      req_q.job_seq <= fetch_token.job.job_seq;
      req_q.tag     <= free_tag;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign fetch_last_burst = (fetch_row_q == fetch_row_last_q) && (fetch_second_q || !row_split);

  logic fetch_finish;
  logic fetch_skip;

  assign fetch_finish = (fetch_state_q == FetchIssue) &&
                        (fetch_killed || (issue && fetch_last_burst));
  // verilog_format: off
  assign fetch_skip   = (fetch_state_q == FetchIdle) && token_valid_q[fetch_ptr_q] &&
                        !fetched_q[fetch_ptr_q] && !needs_search(fetch_token);
  // verilog_format: on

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
          // verilog_format: off
          if (token_valid_q[fetch_ptr_q] && !fetched_q[fetch_ptr_q] &&
              needs_search(fetch_token) && buffer_open_q[fetch_ptr_q] == '0) begin
          // verilog_format: on
            fetch_state_q <= FetchSetup;
          end
        end
        FetchSetup: begin
          fetch_row_first_q <= clip_row_first;
          fetch_row_last_q <= clip_row_last;
          fetch_row_q <= clip_row_first;
          fetch_beat_first_q <= fetch_token.job.bd10 ? clip_col_first >> 4 : clip_col_first >> 5;
          fetch_beat_last_q <= fetch_token.job.bd10 ? clip_col_last >> 4 : clip_col_last >> 5;
          fetch_offset_q     <= (SbRowW+StrideW+5)'(clip_row_first) *
                                (SbRowW+StrideW+5)'(fetch_token.job.avg_stride);
          fetch_second_q <= 1'b0;
          fetch_state_q <= FetchAddress;
        end
        FetchAddress: begin
          fetch_row_address_q <= fetch_token.job.ref_avg_addr + AxiAddrW'(fetch_offset_q)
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
              fetch_row_address_q <= fetch_row_address_q + AxiAddrW'(fetch_token.job.avg_stride);
            end
          end
        end
        default: fetch_state_q <= FetchIdle;
      endcase
    end
  end

  // ==========================================================================
  // Window data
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

  tag_entry_t                      rsp_entry;
  logic        [ 1:0]              rsp_beat;
  logic                            rsp_bd10;
  logic signed [ 3:0]              rsp_granule;
  logic        [ 2:0]              win_write_enable;
  logic        [47:0][SampleW-1:0] win_write_data;
  logic        [ 1:0]              buffer_bd10_q;
  logic                            burst_done;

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

  // Window write register. The tag lookup and granule compare leave no time
  // for the RAM's setup, so a beat is written one cycle after it is decoded.
  // The end of its burst reaches buffer_open_q one cycle later as well, so a
  // scan never starts before the last row has landed.
  logic [ 2:0]              win_we_q;
  logic [ 5:0]              win_address_q;
  logic [47:0][SampleW-1:0] win_data_q;
  logic                     burst_done_q;
  logic                     burst_buffer_q;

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

  logic                     scan_win_rd;
  logic [ 5:0]              scan_win_address;
  logic [47:0][SampleW-1:0] scan_win_data;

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
        .re_i   (scan_win_rd),
        .raddr_i(scan_win_address),
        .rdata_o(scan_win_data[16*granule+:16])
    );
  end

  logic [4:0] issue_window_row;
  assign issue_window_row = 5'(fetch_row_q - (DimW'({fetch_token.sb_y, 4'd0}) - DimW'(8)));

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
      if (issue) begin
        tag_busy_q[free_tag] <= 1'b1;
        tag_table_q[free_tag] <= '{
            buffer: fetch_ptr_q,
            row: issue_window_row,
            granule: 3'(burst_granule)
        };
        tag_beat_q[free_tag] <= '0;
      end
      if (rsp_valid_q) begin
        tag_beat_q[rsp_q.tag] <= rsp_beat + 2'd1;
      end
      if (burst_done) begin
        tag_busy_q[rsp_q.tag] <= 1'b0;
      end
      for (int buffer = 0; buffer < 2; buffer++) begin
        buffer_open_q[buffer] <= buffer_open_q[buffer]
                                 + OpenW'(issue && fetch_ptr_q == 1'(buffer))
                                 - OpenW'(burst_done_q && burst_buffer_q == 1'(buffer));
      end
      if (fetch_state_q == FetchSetup) begin
        buffer_bd10_q[fetch_ptr_q] <= fetch_token.job.bd10;
      end
    end
  end

  // ==========================================================================
  // Scan
  // ==========================================================================

  out_state_e       out_state_q;
  sb_token_t        out_token;
  logic             out_killed;
  logic             scan_start;
  logic             scan_busy;
  logic             scan_done;
  int_mv_t          scan_best0;
  int_mv_t          scan_best1;
  quad_list_t       scan_quads;
  logic       [4:0] reach_x;
  logic       [3:0] reach_y;

  assign out_token  = token_q[out_ptr_q];
  // verilog_format: off
  assign out_killed = out_token.kill ||
                      (kill_valid_i && kill_i.session == out_token.job.session &&
                       seq_in_range(out_token.job.job_seq, kill_i.seq_first, kill_i.seq_last));
  // verilog_format: on
  assign reach_x    = 5'(out_token.job.range_x >> 2);
  assign reach_y    = 4'(out_token.job.range_y >> 2);

  // the scan starts once every window read of its buffer has returned
  // verilog_format: off
  assign scan_start = (out_state_q == OutIdle) && token_valid_q[out_ptr_q] &&
                      fetched_q[out_ptr_q] && needs_search(out_token) && !out_killed &&
                      buffer_open_q[out_ptr_q] == '0;
  // verilog_format: on

  mme_coarse_scan u_scan (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (scan_start),
      .start_buffer_i    (out_ptr_q),
      .start_slot_i      (out_token.src_slot),
      .start_sb_x_i      (out_token.sb_x),
      .start_sb_y_i      (out_token.sb_y),
      .start_avg_width_i ((out_token.job.width + DimW'(3)) >> 2),
      .start_avg_height_i((out_token.job.height + DimW'(3)) >> 2),
      .start_reach_x_i   (reach_x),
      .start_reach_y_i   (reach_y),
      .busy_o            (scan_busy),
      .done_o            (scan_done),
      .best0_o           (scan_best0),
      .best1_o           (scan_best1),
      .quads_o           (scan_quads),
      .avg_rd_valid_o    (avg_rd_valid_o),
      .avg_rd_o          (avg_rd_o),
      .avg_rd_data_i     (avg_rd_data_i),
      .win_rd_o          (scan_win_rd),
      .win_rd_address_o  (scan_win_address),
      .win_rd_data_i     (scan_win_data)
  );

  // ==========================================================================
  // Predictor line
  // ==========================================================================

  // Last SB sent to integer refinement; the next SB of the same job waits
  // for its predictor write, because it is the left or above neighbour.
  logic                                            last_valid_q;
  logic       [       SessionW-1:0]                last_session_q;
  logic       [        JobSeqW-1:0]                last_job_seq_q;
  logic       [         SbColW-1:0]                last_sb_x_q;
  logic       [         SbRowW-1:0]                last_sb_y_q;
  logic                                            last_pending_q;

  logic                                            line_read_q;
  logic       [SessionW+SbColW-1:0]                line_address_q;
  logic       [$bits(int_mv_t)-1:0]                line_data;
  int_mv_t                                         left_q;
  int_mv_t                                         above_q;
  int_mv_t                                         best0_q;
  int_mv_t                                         best1_q;
  quad_list_t                                      quads_q;
  logic       [                1:0]                line_step_q;

  // The line is four RAMs of eight sessions, each row holding four SB
  // columns with a write enable per column. The RAM wrapper would otherwise
  // pack the narrow words itself, and one lane decode would drive the mask
  // pins of every bank.
  logic       [          BankW-1:0]                pred_bank;
  logic       [          LaneW-1:0]                pred_lane;
  logic       [       LineRowW-1:0]                pred_row;
  logic       [          BankW-1:0]                line_bank;
  logic       [       LineRowW-1:0]                line_row;
  logic       [          BankW-1:0]                line_bank_q;
  logic       [          LaneW-1:0]                line_lane_q;
  int_mv_t    [      LineBanks-1:0][LineLanes-1:0] line_rdata;

  assign pred_bank = pred_wr_i.session[SessionW-1-:BankW];
  assign pred_lane = pred_wr_i.sb_x[LaneW-1:0];
  assign pred_row = {pred_wr_i.session[SessionW-BankW-1:0], pred_wr_i.sb_x[SbColW-1:LaneW]};
  assign line_bank = line_address_q[SessionW+SbColW-1-:BankW];
  assign line_row = {
    line_address_q[SessionW+SbColW-BankW-1:SbColW], line_address_q[SbColW-1:LaneW]
  };
  assign line_data = line_rdata[line_bank_q][line_lane_q];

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
        .re_i   (line_read_q && line_bank == BankW'(bank)),
        .raddr_i(line_row),
        .rdata_o(line_rdata[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_bank_q <= '0;
      line_lane_q <= '0;
    end else if (line_read_q) begin
      line_bank_q <= line_bank;
      line_lane_q <= line_address_q[LaneW-1:0];
    end
  end

  logic pred_matches_last;
  assign pred_matches_last = pred_wr_valid_i && pred_wr_i.session == last_session_q
                             && pred_wr_i.job_seq == last_job_seq_q && pred_wr_i.sb_x == last_sb_x_q
                             && pred_wr_i.sb_y == last_sb_y_q;

  logic waits_for_pred;
  assign waits_for_pred = last_valid_q && last_pending_q && last_session_q == out_token.job.session
                          && last_job_seq_q == out_token.job.job_seq;

  // ==========================================================================
  // Output
  // ==========================================================================

  logic send;
  logic pass;

  // verilog_format: off
  assign pass = (out_state_q == OutIdle) && token_valid_q[out_ptr_q] && fetched_q[out_ptr_q] &&
                (!needs_search(out_token) || out_killed) && buffer_open_q[out_ptr_q] == '0;
  // verilog_format: on

  assign out_tok_valid_o = pass || (out_state_q == OutSend);
  assign out_tok_o       = out_token;
  assign out_cands_o     = '{default: '0, 0: best0_q, 1: best1_q, 2: left_q, 3: above_q};
  assign out_quads_o     = quads_q;
  assign send            = out_tok_valid_o && out_tok_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q    <= OutIdle;
      line_read_q    <= 1'b0;
      line_address_q <= '0;
      line_step_q    <= '0;
      left_q         <= '0;
      above_q        <= '0;
      best0_q        <= '0;
      best1_q        <= '0;
      quads_q        <= '0;
      last_valid_q   <= 1'b0;
      last_session_q <= '0;
      last_job_seq_q <= '0;
      last_sb_x_q    <= '0;
      last_sb_y_q    <= '0;
      last_pending_q <= 1'b0;
    end else begin
      line_read_q <= 1'b0;
      if (pred_matches_last) begin
        last_pending_q <= 1'b0;
      end

      unique case (out_state_q)
        OutIdle: begin
          if (scan_start) begin
            out_state_q <= OutScan;
          end
        end
        OutScan: begin
          if (scan_done) begin
            best0_q     <= scan_best0;
            best1_q     <= scan_best1;
            quads_q     <= scan_quads;
            out_state_q <= OutWaitPred;
          end
        end
        OutWaitPred: begin
          if (out_killed) begin
            out_state_q <= OutSend;
          end else if (!waits_for_pred || pred_matches_last) begin
            out_state_q    <= OutReadLine;
            line_read_q    <= 1'b1;
            line_address_q <= {out_token.job.session, out_token.sb_x - SbColW'(1)};
            line_step_q    <= '0;
          end
        end
        OutReadLine: begin
          // left read issued last cycle, above read now
          line_read_q    <= 1'b1;
          line_address_q <= {out_token.job.session, out_token.sb_x};
          out_state_q    <= OutLineData;
        end
        OutLineData: begin
          line_step_q <= line_step_q + 2'd1;
          if (line_step_q == 2'd0) begin
            left_q <= (out_token.sb_x == '0) ? '0 : int_mv_t'(line_data);
          end else begin
            above_q     <= (out_token.sb_y == '0) ? '0 : int_mv_t'(line_data);
            out_state_q <= OutSend;
          end
        end
        OutSend: begin
          if (send) begin
            out_state_q <= OutIdle;
          end
        end
        default: out_state_q <= OutIdle;
      endcase

      if (send && needs_search(out_token) && !out_token.kill) begin
        last_valid_q   <= 1'b1;
        last_session_q <= out_token.job.session;
        last_job_seq_q <= out_token.job.job_seq;
        last_sb_x_q    <= out_token.sb_x;
        last_sb_y_q    <= out_token.sb_y;
        last_pending_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Token bookkeeping
  // ==========================================================================

  logic accept;
  assign accept = in_tok_valid_i && in_tok_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q       <= '0;
      token_valid_q <= '0;
      fetched_q     <= '0;
      in_ptr_q      <= 1'b0;
      fetch_ptr_q   <= 1'b0;
      out_ptr_q     <= 1'b0;
    end else begin
      if (kill_valid_i) begin
        for (int entry = 0; entry < 2; entry++) begin
          // verilog_format: off
          if (token_q[entry].job.session == kill_i.session &&
              seq_in_range(token_q[entry].job.job_seq, kill_i.seq_first, kill_i.seq_last)) begin
          // verilog_format: on
            token_q[entry].kill <= 1'b1;
            if (token_q[entry].kind == TokJobEnd && token_q[entry].status == ErrNone) begin
              token_q[entry].status <=
                  killed_status(token_q[entry].status, token_q[entry].job.job_seq, kill_i);
            end
          end
        end
      end
      if (accept) begin
        token_q[in_ptr_q]       <= in_tok_i;
        token_valid_q[in_ptr_q] <= 1'b1;
        fetched_q[in_ptr_q]     <= 1'b0;
        in_ptr_q                <= !in_ptr_q;
      end
      if (fetch_finish || fetch_skip) begin
        fetched_q[fetch_ptr_q] <= 1'b1;
        fetch_ptr_q            <= !fetch_ptr_q;
      end
      if (send) begin
        token_valid_q[out_ptr_q] <= 1'b0;
        out_ptr_q                <= !out_ptr_q;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT_HANDSHAKE(a_out_tok, out_tok_valid_o, out_tok_ready_i, out_tok_o.sb_index, clk_i,
                        rst_ni)
  `MME_ASSERT_HANDSHAKE(a_rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `MME_ASSERT(a_rsp_tag_busy, rsp_valid_q |-> tag_busy_q[rsp_q.tag], clk_i, rst_ni)
  `MME_ASSERT(a_burst_len, rd_req_valid_o |-> rd_req_o.len < AxiLenW'(4), clk_i, rst_ni)
  `MME_ASSERT(a_scan_single, scan_start |-> !scan_busy, clk_i, rst_ni)
  `MME_ASSERT(a_window_write_open, |win_we_q |-> buffer_open_q[win_address_q[5]] != '0, clk_i,
              rst_ni)
  `MME_ASSERT(a_window_read_write,
              !(scan_win_rd && |win_we_q && scan_win_address[5] == win_address_q[5]), clk_i, rst_ni)

  logic unused;
  assign unused = ^{rsp_q.err, fetch_row_first_q, span_col_first, span_row_first,
                    span_col_last[1:0]};

endmodule
