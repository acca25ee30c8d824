// ============================================================================
// mme_intref.sv : integer refinement around A, Bq and block centers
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
    input  logic           in_tok_valid_i,
    output logic           in_tok_ready_o,
    input  sb_token_t      in_tok_i,
    input  cand_list_t     in_cands_i,
    input  quad_list_t     in_quads_i,
    input  block_centers_t in_blocks_i,

    // tokens and results to fractional search
    output logic           out_tok_valid_o,
    input  logic           out_tok_ready_i,
    output sb_token_t      out_tok_o,
    output block_centers_t out_blocks_o,
    output logic           out_part_valid_o,
    input  logic           out_part_ready_i,
    output part_result_t   out_part_o,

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
    input  logic                            copy_ab_done_i,
    input  logic                            copy_block_done_i,
    output logic                            copy_abort_o,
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
    StBlock,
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

  state_e                      state_q;
  state_e                      state_d;
  sb_token_t                   tok_q;
  sb_token_t                   tok_now;
  cand_list_t                  cands_q;
  quad_list_t                  quads_q;
  block_centers_t              blocks_q;
  logic           [CountW-1:0] cols_in_q;
  logic           [CountW-1:0] rows_in_q;
  logic                        killed;
  logic                        pass_token;
  logic                        in_fire;
  sb_token_t                   in_tok_killed;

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

  logic                            pipe_busy;
  logic                            array_busy;
  logic                            tree_busy;
  logic                            select_busy;
  logic                            issue_valid_q;
  meta_t                           issue_meta_q;
  part_result_t [NumPartsRect-1:0] results;
  logic                            rank_busy;
  int_mv_t                         best64;
  int_mv_t                         ranked_a;
  quad_list_t                      ranked_b;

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
  logic                       second_q;
  int_mv_t                    center_a_q;
  quad_list_t                 center_b_q;
  bound_t     [          2:0] low_x;
  bound_t     [          2:0] high_x;
  bound_t     [          2:0] low_y;
  bound_t     [          2:0] high_y;
  logic       [          1:0] quad_row_live;
  logic                       check_last;
  logic                       scan_last;
  logic                       block_last;
  logic                       issue_check;
  logic                       issue_search;
  logic                       issue_block;

  mme_intref_count u_count (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .window_i       (state_q == StWindow),
      .check_i        (state_q == StCheck),
      .copy_i         (state_q == StCopy),
      .search_i       (state_q == StSearch),
      .issue_block_i  (issue_block),
      .low_x_i        (low_x),
      .high_x_i       (high_x),
      .low_y_i        (low_y),
      .high_y_i       (high_y),
      .quad_row_live_i(quad_row_live),
      .cand_o         (cand_q),
      .check_row_o    (check_row_q),
      .pass_o         (pass_q),
      .quad_row_o     (quad_row_q),
      .position_o     (position_q),
      .group_o        (group_q),
      .first_o        (first_q),
      .second_o       (second_q),
      .check_last_o   (check_last),
      .scan_last_o    (scan_last),
      .block_last_o   (block_last)
  );

  // ==========================================================================
  // Region slots
  // ==========================================================================

  logic      [1:0] slot_busy_q;
  logic            next_slot_q;
  logic            slot_q;
  logic            copied_q;
  logic            copy_open_q;
  logic            part_released_q;
  logic            copy_fire;
  logic            block_ready;
  logic            drain_done;
  logic            handoff_want;
  logic            handoff_fire;
  logic            emit_ready;
  logic            emit_release_valid;
  logic            emit_release_slot;
  sb_token_t       handoff_tok;

  assign copy_fire    = copy_req_valid_o && copy_req_ready_i;
  assign block_ready  = !copy_open_q || copy_block_done_i;
  assign drain_done   = !pipe_busy && !copy_open_q;
  assign handoff_want = (state_q == StHandoff) || (state_q == StDrain && drain_done);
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
        if (killed) begin
          state_d = StDrain;
        end else if (copy_ab_done_i) begin
          state_d = StSearch;
        end
      end
      StSearch: begin
        if (killed) begin
          state_d = StDrain;
        end else if (scan_last) begin
          state_d = StBlock;
        end
      end
      StBlock: begin
        if (killed) begin
          state_d = StDrain;
        end else if (block_ready && block_last) begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (drain_done) begin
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
      copy_open_q     <= 1'b0;
      part_released_q <= 1'b0;
    end else begin
      state_q <= state_d;

      if (in_fire) begin
        copied_q        <= 1'b0;
        part_released_q <= 1'b0;
      end
      if (copy_fire) begin
        copied_q    <= 1'b1;
        copy_open_q <= 1'b1;
      end
      if (copy_open_q && copy_block_done_i) begin
        copy_open_q     <= 1'b0;
        part_released_q <= 1'b1;
      end
    end
  end

  // held token and its geometry
  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      tok_q     <= in_tok_killed;
      cands_q   <= in_cands_i;
      quads_q   <= in_quads_i;
      blocks_q  <= in_blocks_i;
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

  // The first block read leaves in the cycle after copy_block_done_i at the
  // earliest, and the regions it reads are written by then.
  assign issue_check  = (state_q == StCheck) && !killed;
  assign issue_search = (state_q == StSearch) && !killed;
  assign issue_block  = (state_q == StBlock) && !killed && block_ready;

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
      .blocks_i       (blocks_q),
      .load_blocks_i  (copy_fire),
      .issue_check_i  (issue_check),
      .issue_search_i (issue_search),
      .issue_block_i  (issue_block),
      .cand_i         (cand_q),
      .check_row_i    (check_row_q),
      .pass_i         (pass_q),
      .quad_row_i     (quad_row_q),
      .position_i     (position_q),
      .group_i        (group_q),
      .first_i        (first_q),
      .second_i       (second_q),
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

  logic [NumQuarters-1:0][ CostSumW-1:0] cost_sum;
  logic [NumQuarters-1:0][CostTermW-1:0] cost_term;

  for (genvar b = 0; b < NumQuarters; b++) begin : g_cost
    mme_intref_cost u_cost (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (issue_valid_q),
        .vec_i      (issue_meta_q.vec[b]),
        .table_i    (tok_q.job.cost),
        .lambda_i   (tok_q.job.lambda),
        .cost_sum_o (cost_sum[b]),
        .cost_term_o(cost_term[b])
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

  logic                                 sad8_valid;
  logic  [          2:0]                sad8_row;
  meta_t                                sad8_meta;
  logic  [BlockCols-1:0][    Sad8W-1:0] sad8;
  logic                                 sad16_valid;
  logic  [          1:0]                sad16_row;
  meta_t                                sad16_meta;
  logic  [          3:0][   Sad16W-1:0] sad16;
  logic                                 sad32_valid;
  logic                                 sad32_row;
  meta_t                                sad32_meta;
  logic  [          1:0][   Sad32W-1:0] sad32;
  logic                                 sad64_valid;
  meta_t                                sad64_meta;
  logic  [   Sad64W-1:0]                sad64;
  logic                                 check_valid;
  meta_t                                check_meta;
  logic  [   Sad64W-1:0]                check_sad;
  logic  [ NumQuads-1:0][   Sad32W-1:0] check_quad;
  logic                                 sad16x8_valid;
  logic  [          2:0]                sad16x8_row;
  logic  [          3:0][ Sad16x8W-1:0] sad16x8;
  logic  [BlockCols-1:0][ Sad16x8W-1:0] sad8x16;
  logic                                 sad32x16_valid;
  logic  [          1:0]                sad32x16_row;
  logic  [          1:0][Sad32x16W-1:0] sad32x16;
  logic  [          3:0][Sad32x16W-1:0] sad16x32;
  logic                                 sad64x32_valid;
  logic                                 sad64x32_row;
  logic  [Sad64x32W-1:0]                sad64x32;
  logic  [          1:0][Sad64x32W-1:0] sad32x64;

  mme_intref_sad_tree u_sad_tree (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (sum4_valid),
      .meta_i          (sum4_meta),
      .sum4_i          (sum4),
      .sad8_valid_o    (sad8_valid),
      .sad8_row_o      (sad8_row),
      .sad8_meta_o     (sad8_meta),
      .sad8_o          (sad8),
      .sad16_valid_o   (sad16_valid),
      .sad16_row_o     (sad16_row),
      .sad16_meta_o    (sad16_meta),
      .sad16_o         (sad16),
      .sad32_valid_o   (sad32_valid),
      .sad32_row_o     (sad32_row),
      .sad32_meta_o    (sad32_meta),
      .sad32_o         (sad32),
      .sad64_valid_o   (sad64_valid),
      .sad64_meta_o    (sad64_meta),
      .sad64_o         (sad64),
      .sad16x8_valid_o (sad16x8_valid),
      .sad16x8_row_o   (sad16x8_row),
      .sad16x8_o       (sad16x8),
      .sad8x16_o       (sad8x16),
      .sad32x16_valid_o(sad32x16_valid),
      .sad32x16_row_o  (sad32x16_row),
      .sad32x16_o      (sad32x16),
      .sad16x32_o      (sad16x32),
      .sad64x32_valid_o(sad64x32_valid),
      .sad64x32_row_o  (sad64x32_row),
      .sad64x32_o      (sad64x32),
      .sad32x64_o      (sad32x64),
      .check_valid_o   (check_valid),
      .check_meta_o    (check_meta),
      .check_sad_o     (check_sad),
      .check_quad_o    (check_quad),
      .busy_o          (tree_busy)
  );

  mme_intref_select u_select (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sad8_valid_i    (sad8_valid),
      .sad8_row_i      (sad8_row),
      .sad8_meta_i     (sad8_meta),
      .sad8_i          (sad8),
      .sad16_valid_i   (sad16_valid),
      .sad16_row_i     (sad16_row),
      .sad16_meta_i    (sad16_meta),
      .sad16_i         (sad16),
      .sad32_valid_i   (sad32_valid),
      .sad32_row_i     (sad32_row),
      .sad32_meta_i    (sad32_meta),
      .sad32_i         (sad32),
      .sad64_valid_i   (sad64_valid),
      .sad64_meta_i    (sad64_meta),
      .sad64_i         (sad64),
      .sad16x8_valid_i (sad16x8_valid),
      .sad16x8_row_i   (sad16x8_row),
      .sad16x8_i       (sad16x8),
      .sad8x16_i       (sad8x16),
      .sad32x16_valid_i(sad32x16_valid),
      .sad32x16_row_i  (sad32x16_row),
      .sad32x16_i      (sad32x16),
      .sad16x32_i      (sad16x32),
      .sad64x32_valid_i(sad64x32_valid),
      .sad64x32_row_i  (sad64x32_row),
      .sad64x32_i      (sad64x32),
      .sad32x64_i      (sad32x64),
      .cols_in_i       (cols_in_q),
      .rows_in_i       (rows_in_q),
      .results_o       (results),
      .best64_o        (best64),
      .busy_o          (select_busy)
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
  assign copy_req_o.blocks    = blocks_q;
  assign copy_req_o.sb_x      = tok_q.sb_x;
  assign copy_req_o.sb_y      = tok_q.sb_y;
  assign copy_req_o.width     = tok_q.job.width;
  assign copy_req_o.height    = tok_q.job.height;

  // The abort drops in the cycle of copy_block_done_i, because the engine
  // takes no abort once the pulse is out.
  assign copy_abort_o         = copy_open_q && killed && !copy_block_done_i;

  // The partition is released once per SB token, after copy_block_done_i
  // when a copy was accepted and at the handoff otherwise.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_done_valid_o <= 1'b0;
      pred_wr_valid_o   <= 1'b0;
    end else begin
      part_done_valid_o <= (copy_open_q && copy_block_done_i) ||
                           (handoff_fire && tok_q.kind == TokSb && !part_released_q);
      pred_wr_valid_o <= (state_q == StDrain) && drain_done && copied_q && !killed;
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
      .load_blocks_i   (blocks_q),
      .load_results_i  (results),
      .out_tok_valid_o (out_tok_valid_o),
      .out_tok_ready_i (out_tok_ready_i),
      .out_tok_o       (out_tok_o),
      .out_blocks_o    (out_blocks_o),
      .out_part_valid_o(out_part_valid_o),
      .out_part_ready_i(out_part_ready_i),
      .out_part_o      (out_part_o),
      .release_valid_o (emit_release_valid),
      .release_slot_o  (emit_release_slot)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic ab_done_q;
  logic block_started_q;
  logic search_issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ab_done_q       <= 1'b0;
      block_started_q <= 1'b0;
      search_issued_q <= 1'b0;
    end else begin
      if (copy_fire) begin
        ab_done_q <= 1'b0;
      end else if (copy_ab_done_i) begin
        ab_done_q <= 1'b1;
      end
      if (in_fire) begin
        block_started_q <= 1'b0;
      end else if (issue_block) begin
        block_started_q <= 1'b1;
      end
      search_issued_q <= issue_search;
    end
  end

  `MME_ASSERT_HANDSHAKE(a_copy_req, copy_req_valid_o, copy_req_ready_i, copy_req_o, clk_i, rst_ni)
  `MME_ASSERT(a_ab_done_expected, !copy_ab_done_i || (copy_open_q && !ab_done_q), clk_i, rst_ni)
  `MME_ASSERT(a_abort_in_copy, !copy_abort_o || copy_open_q, clk_i, rst_ni)
  `MME_ASSERT(a_abort_killed, !copy_abort_o || killed, clk_i, rst_ni)
  `MME_ASSERT(a_no_handoff_in_copy, !handoff_fire || !copy_open_q, clk_i, rst_ni)
  // verilog_format: off
  `MME_ASSERT(a_block_done_expected, !copy_block_done_i ||
              (copy_open_q && (ab_done_q || copy_ab_done_i)), clk_i, rst_ni)
  `MME_ASSERT(a_request_live, !(copy_req_valid_o && !$past(copy_req_valid_o)) || !tok_q.kill,
              clk_i, rst_ni)
  `MME_ASSERT(a_block_after_copy, !issue_block || !copy_open_q || copy_block_done_i,
              clk_i, rst_ni)
  `MME_ASSERT(a_first_block_read, !(issue_block && !block_started_q) ||
              copy_block_done_i || search_issued_q, clk_i, rst_ni)
  `MME_ASSERT(a_block_read_prompt, !(state_q == StBlock && !killed && block_ready) ||
              issue_block, clk_i, rst_ni)
  // verilog_format: on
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
