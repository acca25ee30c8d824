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
    input  logic           in_tok_valid_i,
    output logic           in_tok_ready_o,
    input  sb_token_t      in_tok_i,
    output logic           out_tok_valid_o,
    input  logic           out_tok_ready_i,
    output sb_token_t      out_tok_o,
    output cand_list_t     out_cands_o,
    output quad_list_t     out_quads_o,
    output block_centers_t out_blocks_o,
    input  logic           kill_valid_i,
    input  kill_t          kill_i,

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

  localparam int unsigned NumTags = 1 << AxiTagW;
  localparam int unsigned OpenW = 7;
  localparam int unsigned WinRowW = 5;
  localparam int unsigned GranuleW = 3;

  typedef enum logic [2:0] {
    OutIdle,
    OutScan,
    OutWaitPred,
    OutReadLine,
    OutLineData,
    OutSend
  } out_state_e;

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

  sb_token_t                  fetch_token;
  logic        [ NumTags-1:0] tag_busy;
  logic                       issue;
  logic        [ AxiTagW-1:0] issue_tag;
  logic        [ WinRowW-1:0] issue_row;
  logic signed [GranuleW-1:0] issue_granule;
  logic                       fetch_setup;
  logic                       fetch_done;
  logic        [         1:0] buffer_idle;

  assign fetch_token = token_q[fetch_ptr_q];

  mme_coarse_fetch u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_valid_i   (kill_valid_i),
      .kill_i         (kill_i),
      .token_i        (fetch_token),
      .pending_i      (token_valid_q[fetch_ptr_q] && !fetched_q[fetch_ptr_q]),
      .search_i       (needs_search(fetch_token)),
      .buffer_idle_i  (buffer_idle[fetch_ptr_q]),
      .done_o         (fetch_done),
      .tag_busy_i     (tag_busy),
      .issue_o        (issue),
      .issue_tag_o    (issue_tag),
      .issue_row_o    (issue_row),
      .issue_granule_o(issue_granule),
      .setup_o        (fetch_setup),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o)
  );

  // ==========================================================================
  // Window data
  // ==========================================================================

  logic                     scan_win_rd;
  logic [ 5:0]              scan_win_address;
  logic [47:0][SampleW-1:0] scan_win_data;

  mme_coarse_window #(
      .OpenW(OpenW)
  ) u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tag_busy_o     (tag_busy),
      .issue_i        (issue),
      .issue_tag_i    (issue_tag),
      .issue_buffer_i (fetch_ptr_q),
      .issue_row_i    (issue_row),
      .issue_granule_i(issue_granule),
      .setup_i        (fetch_setup),
      .setup_buffer_i (fetch_ptr_q),
      .setup_bd10_i   (fetch_token.job.bd10),
      .buffer_idle_o  (buffer_idle),
      .rd_rsp_valid_i (rd_rsp_valid_i),
      .rd_rsp_i       (rd_rsp_i),
      .rd_i           (scan_win_rd),
      .rd_address_i   (scan_win_address),
      .rd_data_o      (scan_win_data)
  );

  // ==========================================================================
  // Scan
  // ==========================================================================

  out_state_e           out_state_q;
  sb_token_t            out_token;
  logic                 out_killed;
  logic                 scan_start;
  logic                 scan_busy;
  logic                 scan_done;
  int_mv_t              scan_best0;
  int_mv_t              scan_best1;
  quad_list_t           scan_quads;
  block_centers_t       scan_blocks;
  logic           [4:0] reach_x;
  logic           [3:0] reach_y;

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
                      buffer_idle[out_ptr_q];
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
      .blocks_o          (scan_blocks),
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

  logic                                 line_read_q;
  logic           [SessionW+SbColW-1:0] line_address_q;
  int_mv_t                              line_data;
  int_mv_t                              left_q;
  int_mv_t                              above_q;
  int_mv_t                              best0_q;
  int_mv_t                              best1_q;
  quad_list_t                           quads_q;
  block_centers_t                       blocks_q;
  logic           [                1:0] line_step_q;
  logic                                 send;
  logic                                 pred_matches_last;
  logic                                 waits_for_pred;

  mme_coarse_line u_line (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pred_wr_valid_i(pred_wr_valid_i),
      .pred_wr_i      (pred_wr_i),
      .token_i        (out_token),
      .sent_i         (send && needs_search(out_token) && !out_token.kill),
      .wait_o         (waits_for_pred),
      .pred_done_o    (pred_matches_last),
      .read_i         (line_read_q),
      .read_address_i (line_address_q),
      .read_data_o    (line_data)
  );

  // ==========================================================================
  // Output
  // ==========================================================================

  logic pass;

  // verilog_format: off
  assign pass = (out_state_q == OutIdle) && token_valid_q[out_ptr_q] && fetched_q[out_ptr_q] &&
                (!needs_search(out_token) || out_killed) && buffer_idle[out_ptr_q];
  // verilog_format: on

  assign out_tok_valid_o = pass || (out_state_q == OutSend);
  assign out_tok_o       = out_token;
  assign out_cands_o     = '{default: '0, 0: best0_q, 1: best1_q, 2: left_q, 3: above_q};
  assign out_quads_o     = quads_q;
  assign out_blocks_o    = blocks_q;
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
      blocks_q       <= '0;
    end else begin
      line_read_q <= 1'b0;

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
            blocks_q    <= scan_blocks;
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
            left_q <= (out_token.sb_x == '0) ? '0 : line_data;
          end else begin
            above_q     <= (out_token.sb_y == '0) ? '0 : line_data;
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
    end
  end

  // ==========================================================================
  // Token bookkeeping
  // ==========================================================================

  logic      accept;
  sb_token_t in_token;

  assign accept = in_tok_valid_i && in_tok_ready_o;

  // The source unit re-codes only the tokens it still holds, so a token
  // taken in the cycle of a kill takes that kill here.
  always_comb begin
    in_token = in_tok_i;
    if (kill_valid_i && kill_hits(kill_i, in_tok_i.job.session, in_tok_i.job.job_seq)) begin
      in_token.kill = 1'b1;
      if (in_tok_i.kind == TokJobEnd) begin
        in_token.status = killed_status(in_tok_i.status, in_tok_i.job.job_seq, kill_i);
      end
    end
  end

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
            if (token_q[entry].kind == TokJobEnd) begin
              token_q[entry].status <=
                  killed_status(token_q[entry].status, token_q[entry].job.job_seq, kill_i);
            end
          end
        end
      end
      if (accept) begin
        token_q[in_ptr_q]       <= in_token;
        token_valid_q[in_ptr_q] <= 1'b1;
        fetched_q[in_ptr_q]     <= 1'b0;
        in_ptr_q                <= !in_ptr_q;
      end
      if (fetch_done) begin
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
  `MME_ASSERT_HANDSHAKE(a_out_blocks, out_tok_valid_o, out_tok_ready_i, out_blocks_o, clk_i, rst_ni)
  `MME_ASSERT(a_scan_single, scan_start |-> !scan_busy, clk_i, rst_ni)

endmodule
