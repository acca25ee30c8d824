// ============================================================================
// mme_intref.sv : integer refinement around A and the quadrant centers
// ============================================================================

`include "mme_assert.svh"

module mme_intref
  import mme_pkg::*;
  import mme_intref_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input logic  kill_valid_i,
    input kill_t kill_i,

    // tokens from coarse search
    input  logic       in_tok_valid_i,
    output logic       in_tok_ready_o,
    input  sb_token_t  in_tok_i,
    input  cand_list_t in_cands_i,
    input  quad_list_t in_quads_i,

    // tokens and results to fractional search
    output logic         out_tok_valid_o,
    input  logic         out_tok_ready_i,
    output sb_token_t    out_tok_o,
    output logic         out_part_valid_o,
    input  logic         out_part_ready_i,
    output part_result_t out_part_o,

    // reference cache
    output logic                            win_req_valid_o,
    output win_req_t                        win_req_o,
    input  logic                            win_ready_i,
    output logic                            cand_rd_valid_o,
    output cand_rd_req_t                    cand_rd_o,
    input  sample_row64_t                   cand_rd_data_i,
    output logic                            copy_req_valid_o,
    input  logic                            copy_req_ready_i,
    output copy_req_t                       copy_req_o,
    input  logic                            copy_done_i,
    output logic                            part_done_valid_o,
    output logic           [PartitionW-1:0] part_done_o,
    output logic                            reg_rd_valid_o,
    output region_rd_req_t                  reg_rd_o,
    input  region_rows_t                    reg_rd_data_i,

    // source unit
    output logic         src_rd_valid_o,
    output src_rd_req_t  src_rd_o,
    input  source_rows_t src_rd_data_i,

    // region slot release from fractional search
    input logic region_free_valid_i,
    input logic region_free_i,

    // predictor write to coarse search
    output logic     pred_wr_valid_o,
    output pred_wr_t pred_wr_o
);

  typedef enum logic [3:0] {
    StIdle,
    StWindow,
    StCheck,
    StRank,
    StSlot,
    StCopyReq,
    StCopy,
    StSearch,
    StDrain,
    StHandoff
  } state_e;

  function automatic logic [CountW-1:0] count_inside(logic [DimW-1:0] dim, logic [5:0] sb_pos);
    logic signed [DimW+1:0] left;
    left = $signed({2'b00, dim}) - $signed((DimW + 2)'({sb_pos, 6'b0}));
    if (left >= (DimW + 2)'(SbSize)) return CountW'(SbSize);
    if (left <= 0) return '0;
    return CountW'(left);
  endfunction

  function automatic logic all_in_range(int_mv_t [NumChecks-1:0] vecs, logic [RangeXW-1:0] range_x,
                                        logic [RangeYW-1:0] range_y);
    logic result;
    result = 1'b1;
    for (int k = 0; k < NumChecks; k++) begin
      automatic bound_t x = BoundW'(vecs[k].x);
      automatic bound_t y = BoundW'(vecs[k].y);
      result &= (x <= bound_t'(range_x)) && (-x <= bound_t'(range_x)) &&
                (y <= bound_t'(range_y)) && (-y <= bound_t'(range_y));
    end
    return result;
  endfunction

  // ==========================================================================
  // Held token
  // ==========================================================================

  state_e                  state_q;
  state_e                  state_d;
  sb_token_t               tok_q;
  sb_token_t               tok_now;
  cand_list_t              cands_q;
  quad_list_t              quads_q;
  logic       [CountW-1:0] cols_in_q;
  logic       [CountW-1:0] rows_in_q;
  logic                    killed;
  logic                    pass_token;
  logic                    in_fire;
  sb_token_t               in_tok_killed;

  assign tok_now = apply_kill(tok_q, kill_valid_i, kill_i);
  assign killed = tok_now.kill;
  assign in_tok_ready_o = (state_q == StIdle);
  assign in_fire = in_tok_valid_i && in_tok_ready_o;
  assign in_tok_killed = apply_kill(in_tok_i, kill_valid_i, kill_i);
  assign pass_token     = in_tok_killed.kind == TokJobEnd || in_tok_killed.kill ||
                          !in_tok_killed.job.search_en;

  // ==========================================================================
  // Datapath hookup
  // ==========================================================================

  logic                        pipe_busy;
  logic                        array_busy;
  logic                        tree_busy;
  logic                        select_busy;
  logic                        issue_valid_q;
  meta_t                       issue_meta_q;
  part_result_t [NumParts-1:0] results;
  logic                        rank_busy;
  int_mv_t                     best64;
  int_mv_t                     ranked_a;
  quad_list_t                  ranked_b;

  assign pipe_busy = issue_valid_q || array_busy || tree_busy || select_busy || rank_busy;

  // ==========================================================================
  // Check and search counters
  // ==========================================================================

  logic       [CheckIdxW-1:0] cand_q;
  logic       [CheckRowW-1:0] check_row_q;
  logic                       pass_q;
  logic                       quad_row_q;
  int_mv_t                    position_q;
  logic       [RowGroupW-1:0] group_q;
  logic                       first_q;
  int_mv_t                    center_a_q;
  quad_list_t                 center_b_q;
  bound_t     [          2:0] low_x;
  bound_t     [          2:0] high_x;
  bound_t     [          2:0] low_y;
  bound_t     [          2:0] high_y;
  logic       [          1:0] quad_row_live;
  logic       [          1:0] window;
  logic                       next_quad_row;
  logic                       cand_end;
  logic                       check_last;
  logic                       group_last;
  logic                       row_last;
  logic                       column_last;
  logic                       scan_last;

  // A check of a quadrant candidate reads the 32 rows of its quadrant only.
  assign cand_end      = (cand_q < CheckIdxW'(NumCands)) ?
                         (check_row_q == CheckRowW'(SbSize - 1)) :
                         (check_row_q[CheckRowW-2:0] == '1);
  assign check_last = cand_end && (cand_q == CheckIdxW'(NumChecks - 1));

  // window 0 is the square of A, windows 1 and 2 the quadrant rows
  assign window = pass_q ? {quad_row_q, !quad_row_q} : 2'b00;
  assign group_last    = pass_q ? (group_q[RowGroupW-2:0] == '1) :
                                  (group_q == RowGroupW'(RowGroups - 1));
  assign column_last = (bound_t'(position_q.x) == high_x[window]);
  assign row_last = (bound_t'(position_q.y) == high_y[window]);
  assign next_quad_row = pass_q || !quad_row_live[0];
  assign scan_last     = group_last && column_last && row_last &&
                         (pass_q ? (quad_row_q || !quad_row_live[1]) : (quad_row_live == 2'b00));

  // ==========================================================================
  // Region slots
  // ==========================================================================

  logic      [1:0] slot_busy_q;
  logic            next_slot_q;
  logic            slot_q;
  logic            copied_q;
  logic            part_released_q;
  logic            copy_fire;
  logic            handoff_want;
  logic            handoff_fire;
  logic            emit_ready;
  logic            emit_release_valid;
  logic            emit_release_slot;
  sb_token_t       handoff_tok;

  assign copy_fire    = copy_req_valid_o && copy_req_ready_i;
  assign handoff_want = (state_q == StHandoff) || (state_q == StDrain && !pipe_busy);
  assign handoff_fire = handoff_want && emit_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      next_slot_q <= 1'b0;
    end else begin
      for (int s = 0; s < NumRegionSlots; s++) begin
        if (copy_fire && slot_q == 1'(s)) begin
          slot_busy_q[s] <= 1'b1;
        end else if ((region_free_valid_i && region_free_i == 1'(s)) ||
                     (emit_release_valid && emit_release_slot == 1'(s)) ||
                     (handoff_fire && copied_q && killed && slot_q == 1'(s))) begin
          slot_busy_q[s] <= 1'b0;
        end
      end
      if (copy_fire) begin
        next_slot_q <= !slot_q;
      end
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (in_fire) begin
          state_d = pass_token ? StHandoff : StWindow;
        end
      end
      StWindow: begin
        if (killed) begin
          state_d = StDrain;
        end else if (win_ready_i) begin
          state_d = StCheck;
        end
      end
      StCheck: begin
        if (killed) begin
          state_d = StDrain;
        end else if (check_last) begin
          state_d = StRank;
        end
      end
      StRank: begin
        if (killed) begin
          state_d = StDrain;
        end else if (!pipe_busy) begin
          state_d = slot_busy_q[next_slot_q] ? StSlot : StCopyReq;
        end
      end
      StSlot: begin
        if (killed) begin
          state_d = StDrain;
        end else if (!slot_busy_q[next_slot_q]) begin
          state_d = StCopyReq;
        end
      end
      StCopyReq: begin
        if (copy_req_ready_i) begin
          state_d = StCopy;
        end
      end
      StCopy: begin
        if (copy_done_i) begin
          state_d = killed ? StDrain : StSearch;
        end
      end
      StSearch: begin
        if (killed) begin
          state_d = StDrain;
        end else if (scan_last) begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (!pipe_busy) begin
          state_d = emit_ready ? StIdle : StHandoff;
        end
      end
      StHandoff: begin
        if (emit_ready) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      copied_q        <= 1'b0;
      part_released_q <= 1'b0;
      cand_q          <= '0;
      check_row_q     <= '0;
      pass_q          <= 1'b0;
      quad_row_q      <= 1'b0;
      group_q         <= '0;
      first_q         <= 1'b0;
    end else begin
      state_q <= state_d;

      if (in_fire) begin
        copied_q        <= 1'b0;
        part_released_q <= 1'b0;
      end
      if (state_q == StCopy && copy_done_i) begin
        copied_q        <= 1'b1;
        part_released_q <= 1'b1;
      end

      // candidate rows: five SB candidates of 64 rows, then Q0 and Q1 on
      // rows 0 to 31 and Q2 and Q3 on rows 32 to 63
      if (state_q == StWindow) begin
        cand_q      <= '0;
        check_row_q <= '0;
      end else if (state_q == StCheck) begin
        check_row_q <= check_row_q + CheckRowW'(1);
        if (cand_end) begin
          cand_q <= cand_q + CheckIdxW'(1);
          if (cand_q == CheckIdxW'(NumCands)) begin
            check_row_q <= '0;
          end else if (cand_q == CheckIdxW'(NumCands + 2)) begin
            check_row_q <= CheckRowW'(SbSize / 2);
          end
        end
      end

      // search positions: 16 row groups around A, then 8 per quadrant row
      if (state_q == StCopy) begin
        pass_q     <= 1'b0;
        quad_row_q <= 1'b0;
        group_q    <= '0;
        first_q    <= 1'b1;
      end else if (state_q == StSearch) begin
        group_q <= group_q + RowGroupW'(1);
        if (group_last) begin
          first_q <= 1'b0;
          if (pass_q) begin
            group_q <= {quad_row_q, 3'b000};
          end
          if (column_last && row_last) begin
            pass_q     <= 1'b1;
            quad_row_q <= next_quad_row;
            group_q    <= {next_quad_row, 3'b000};
          end
        end
      end
    end
  end

  // Position within the clipped window, a vector around A and an offset
  // from both centers in a quadrant row.
  always_ff @(posedge clk_i) begin
    if (state_q == StCopy) begin
      position_q.x <= IntMvW'(low_x[0]);
      position_q.y <= IntMvW'(low_y[0]);
    end else if (state_q == StSearch && group_last) begin
      if (!column_last) begin
        position_q.x <= position_q.x + IntMvW'(1);
      end else if (!row_last) begin
        position_q.x <= IntMvW'(low_x[window]);
        position_q.y <= position_q.y + IntMvW'(1);
      end else begin
        position_q.x <= IntMvW'(low_x[{next_quad_row, !next_quad_row}]);
        position_q.y <= IntMvW'(low_y[{next_quad_row, !next_quad_row}]);
      end
    end
  end

  // held token and its geometry
  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      tok_q     <= in_tok_killed;
      cands_q   <= in_cands_i;
      quads_q   <= in_quads_i;
      cols_in_q <= count_inside(in_tok_i.job.width, in_tok_i.sb_x);
      rows_in_q <= count_inside(in_tok_i.job.height, in_tok_i.sb_y);
    end else begin
      tok_q <= tok_now;
    end
    if (state_q == StRank) begin
      center_a_q <= ranked_a;
      center_b_q <= ranked_b;
    end
    if (state_q == StRank || state_q == StSlot) begin
      slot_q <= next_slot_q;
    end
  end

  // ==========================================================================
  // Read issue
  // ==========================================================================

  logic issue_check;
  logic issue_search;

  assign issue_check  = (state_q == StCheck) && !killed;
  assign issue_search = (state_q == StSearch) && !killed;

  mme_intref_scan u_scan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .partition_i    (tok_q.partition),
      .src_slot_i     (tok_q.src_slot),
      .region_slot_i  (slot_q),
      .sb_x_i         (tok_q.sb_x),
      .sb_y_i         (tok_q.sb_y),
      .range_x_i      (tok_q.job.range_x),
      .range_y_i      (tok_q.job.range_y),
      .cands_i        (cands_q),
      .quads_i        (quads_q),
      .center_a_i     (center_a_q),
      .center_b_i     (center_b_q),
      .issue_check_i  (issue_check),
      .issue_search_i (issue_search),
      .cand_i         (cand_q),
      .check_row_i    (check_row_q),
      .pass_i         (pass_q),
      .quad_row_i     (quad_row_q),
      .position_i     (position_q),
      .group_i        (group_q),
      .first_i        (first_q),
      .low_x_o        (low_x),
      .high_x_o       (high_x),
      .low_y_o        (low_y),
      .high_y_o       (high_y),
      .quad_row_live_o(quad_row_live),
      .issue_valid_o  (issue_valid_q),
      .issue_meta_o   (issue_meta_q),
      .cand_rd_valid_o(cand_rd_valid_o),
      .cand_rd_o      (cand_rd_o),
      .reg_rd_valid_o (reg_rd_valid_o),
      .reg_rd_o       (reg_rd_o),
      .src_rd_valid_o (src_rd_valid_o),
      .src_rd_o       (src_rd_o)
  );

  // ==========================================================================
  // Datapath
  // ==========================================================================

  logic [1:0][ CostSumW-1:0] cost_sum;
  logic [1:0][CostTermW-1:0] cost_term;

  for (genvar h = 0; h < 2; h++) begin : g_cost
    mme_intref_cost u_cost (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (issue_valid_q),
        .vec_i      (issue_meta_q.vec[h]),
        .table_i    (tok_q.job.cost),
        .lambda_i   (tok_q.job.lambda),
        .cost_sum_o (cost_sum[h]),
        .cost_term_o(cost_term[h])
    );
  end

  logic                                            sum4_valid;
  meta_t                                           sum4_meta;
  logic  [PortRows-1:0][SbSize/4-1:0][SampleW+1:0] sum4;

  mme_intref_sad_array u_sad_array (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (issue_valid_q),
      .meta_i     (issue_meta_q),
      .cost_sum_i (cost_sum),
      .cost_term_i(cost_term),
      .cand_row_i (cand_rd_data_i),
      .ref_rows_i (reg_rd_data_i),
      .src_rows_i (src_rd_data_i),
      .cols_in_i  (cols_in_q),
      .rows_in_i  (rows_in_q),
      .valid_o    (sum4_valid),
      .meta_o     (sum4_meta),
      .sum4_o     (sum4),
      .busy_o     (array_busy)
  );

  logic                              sad8_valid;
  logic  [          2:0]             sad8_row;
  meta_t                             sad8_meta;
  logic  [BlockCols-1:0][ Sad8W-1:0] sad8;
  logic                              sad16_valid;
  logic  [          1:0]             sad16_row;
  meta_t                             sad16_meta;
  logic  [          3:0][Sad16W-1:0] sad16;
  logic                              sad32_valid;
  logic                              sad32_row;
  meta_t                             sad32_meta;
  logic  [          1:0][Sad32W-1:0] sad32;
  logic                              sad64_valid;
  meta_t                             sad64_meta;
  logic  [   Sad64W-1:0]             sad64;
  logic                              check_valid;
  meta_t                             check_meta;
  logic  [   Sad64W-1:0]             check_sad;
  logic  [ NumQuads-1:0][Sad32W-1:0] check_quad;

  mme_intref_sad_tree u_sad_tree (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (sum4_valid),
      .meta_i       (sum4_meta),
      .sum4_i       (sum4),
      .sad8_valid_o (sad8_valid),
      .sad8_row_o   (sad8_row),
      .sad8_meta_o  (sad8_meta),
      .sad8_o       (sad8),
      .sad16_valid_o(sad16_valid),
      .sad16_row_o  (sad16_row),
      .sad16_meta_o (sad16_meta),
      .sad16_o      (sad16),
      .sad32_valid_o(sad32_valid),
      .sad32_row_o  (sad32_row),
      .sad32_meta_o (sad32_meta),
      .sad32_o      (sad32),
      .sad64_valid_o(sad64_valid),
      .sad64_meta_o (sad64_meta),
      .sad64_o      (sad64),
      .check_valid_o(check_valid),
      .check_meta_o (check_meta),
      .check_sad_o  (check_sad),
      .check_quad_o (check_quad),
      .busy_o       (tree_busy)
  );

  mme_intref_select u_select (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sad8_valid_i (sad8_valid),
      .sad8_row_i   (sad8_row),
      .sad8_meta_i  (sad8_meta),
      .sad8_i       (sad8),
      .sad16_valid_i(sad16_valid),
      .sad16_row_i  (sad16_row),
      .sad16_meta_i (sad16_meta),
      .sad16_i      (sad16),
      .sad32_valid_i(sad32_valid),
      .sad32_row_i  (sad32_row),
      .sad32_meta_i (sad32_meta),
      .sad32_i      (sad32),
      .sad64_valid_i(sad64_valid),
      .sad64_meta_i (sad64_meta),
      .sad64_i      (sad64),
      .cols_in_i    (cols_in_q),
      .rows_in_i    (rows_in_q),
      .results_o    (results),
      .best64_o     (best64),
      .busy_o       (select_busy)
  );

  mme_intref_rank u_rank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .check_valid_i(check_valid),
      .check_meta_i (check_meta),
      .check_sad_i  (check_sad),
      .check_quad_i (check_quad),
      .center_a_o   (ranked_a),
      .center_b_o   (ranked_b),
      .busy_o       (rank_busy)
  );

  // ==========================================================================
  // Reference cache handshakes
  // ==========================================================================

  assign win_req_valid_o      = (state_q == StWindow);
  assign win_req_o.partition  = tok_q.partition;
  assign win_req_o.session    = tok_q.job.session;
  assign win_req_o.job_seq    = tok_q.job.job_seq;
  assign win_req_o.sb_x       = tok_q.sb_x;
  assign win_req_o.sb_y       = tok_q.sb_y;

  assign copy_req_valid_o     = (state_q == StCopyReq);
  assign copy_req_o.partition = tok_q.partition;
  assign copy_req_o.slot      = slot_q;
  assign copy_req_o.center_a  = center_a_q;
  assign copy_req_o.center_b  = center_b_q;
  assign copy_req_o.sb_x      = tok_q.sb_x;
  assign copy_req_o.sb_y      = tok_q.sb_y;
  assign copy_req_o.width     = tok_q.job.width;
  assign copy_req_o.height    = tok_q.job.height;

  // The partition is released once per SB token, at copy_done when a copy
  // was made and at the handoff otherwise.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_done_valid_o <= 1'b0;
      pred_wr_valid_o   <= 1'b0;
    end else begin
      part_done_valid_o <= (state_q == StCopy && copy_done_i) ||
                           (handoff_fire && tok_q.kind == TokSb && !part_released_q);
      pred_wr_valid_o <= (state_q == StDrain) && !pipe_busy && copied_q && !killed;
    end
  end

  always_ff @(posedge clk_i) begin
    part_done_o       <= tok_q.partition;
    pred_wr_o.session <= tok_q.job.session;
    pred_wr_o.job_seq <= tok_q.job.job_seq;
    pred_wr_o.sb_x    <= tok_q.sb_x;
    pred_wr_o.sb_y    <= tok_q.sb_y;
    pred_wr_o.mv      <= best64;
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  always_comb begin
    handoff_tok = tok_now;
    if (copied_q) begin
      handoff_tok.region_slot = slot_q;
      handoff_tok.center_a    = center_a_q;
      handoff_tok.center_b    = center_b_q;
    end
  end

  mme_intref_emit u_emit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .kill_valid_i    (kill_valid_i),
      .kill_i          (kill_i),
      .load_valid_i    (handoff_want),
      .load_ready_o    (emit_ready),
      .load_tok_i      (handoff_tok),
      .load_results_i  (results),
      .out_tok_valid_o (out_tok_valid_o),
      .out_tok_ready_i (out_tok_ready_i),
      .out_tok_o       (out_tok_o),
      .out_part_valid_o(out_part_valid_o),
      .out_part_ready_i(out_part_ready_i),
      .out_part_o      (out_part_o),
      .release_valid_o (emit_release_valid),
      .release_slot_o  (emit_release_slot)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT_HANDSHAKE(a_copy_req, copy_req_valid_o, copy_req_ready_i, copy_req_o, clk_i, rst_ni)
  `MME_ASSERT(a_copy_done_expected, !copy_done_i || state_q == StCopy, clk_i, rst_ni)
  `MME_ASSERT(a_copy_slot_free, !copy_req_valid_o || !slot_busy_q[slot_q], clk_i, rst_ni)
  `MME_ASSERT(a_free_busy_slot, !region_free_valid_i || slot_busy_q[region_free_i], clk_i, rst_ni)
  // verilog_format: off
  `MME_ASSERT(a_win_stable, win_req_valid_o && !win_ready_i |=>
              !win_req_valid_o || $stable(win_req_o), clk_i, rst_ni)
  `MME_ASSERT(a_checks_in_range, !(in_fire && !pass_token) ||
              all_in_range({in_quads_i, in_cands_i}, in_tok_i.job.range_x, in_tok_i.job.range_y),
              clk_i, rst_ni)
  // verilog_format: on

endmodule
