// ============================================================================
// mme_refcache.sv : reference cache, token stage and partitions
// ============================================================================

`include "mme_assert.svh"

module mme_refcache
  import mme_pkg::*;
  import mme_refcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  kill_valid_i,
    input kill_t kill_i,

    input  logic      in_tok_valid_i,
    output logic      in_tok_ready_o,
    input  sb_token_t in_tok_i,
    output logic      out_tok_valid_o,
    input  logic      out_tok_ready_i,
    output sb_token_t out_tok_o,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output axi_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    input  axi_rd_rsp_t rd_rsp_i,

    output logic [NumSessions-1:0] resident_o,

    input  logic     win_req_valid_i,
    input  win_req_t win_req_i,
    output logic     win_ready_o,

    input  logic          cand_rd_valid_i,
    input  cand_rd_req_t  cand_rd_i,
    output sample_row64_t cand_rd_data_o,

    input  logic      copy_req_valid_i,
    output logic      copy_req_ready_o,
    input  copy_req_t copy_req_i,
    output logic      copy_ab_done_o,
    output logic      copy_block_done_o,
    input  logic      copy_abort_i,

    input logic                  part_done_valid_i,
    input logic [PartitionW-1:0] part_done_i,

    input  logic           reg_a_rd_valid_i,
    input  region_rd_req_t reg_a_rd_i,
    output region_rows_t   reg_a_rd_data_o,
    input  logic           reg_b_rd_valid_i,
    input  region_rd_req_t reg_b_rd_i,
    output region_rows_t   reg_b_rd_data_o
);

  // ==========================================================================
  // Token stage
  // ==========================================================================

  sb_token_t tok_q;
  logic      tok_valid_q;
  sb_token_t tok;
  logic      tok_advance;

  assign tok            = apply_kill(tok_q, kill_valid_i, kill_i);
  assign in_tok_ready_o = !tok_valid_q || tok_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_valid_q <= 1'b0;
      tok_q       <= '0;
    end else if (in_tok_ready_o) begin
      tok_valid_q <= in_tok_valid_i;
      if (in_tok_valid_i) begin
        tok_q <= apply_kill(in_tok_i, kill_valid_i, kill_i);
      end
    end else begin
      tok_q <= tok;
    end
  end

  // ==========================================================================
  // Partition assignment
  // ==========================================================================

  logic [NumPartitions-1:0]                 owner_valid_q;
  logic [NumPartitions-1:0][  SessionW-1:0] owner_q;
  logic [NumPartitions-1:0][PartitionW-1:0] age_q;
  logic [NumPartitions-1:0][ UseCountW-1:0] in_use_q;
  logic [NumPartitions-1:0][      SbnW-1:0] stamp_q;
  logic [   PartitionW-1:0]                 last_part_q;
  logic [NumPartitions-1:0]                 items_busy;
  logic [NumPartitions-1:0]                 part_busy;

  logic                                     sb_token;
  logic                                     needs_fill;
  logic [NumPartitions-1:0]                 hit;
  logic                                     resident;
  logic [   PartitionW-1:0]                 hit_part;
  logic [NumPartitions-1:0]                 eligible;
  logic                                     any_eligible;
  logic [   PartitionW-1:0]                 victim;
  logic [   PartitionW-1:0]                 assigned;
  logic                                     can_assign;
  logic                                     fill_ready;
  logic                                     out_free;

  // A kill in this very cycle reaches the forwarded token and the queued
  // fill item, so the decision itself uses the registered token.
  assign sb_token   = (tok_q.kind == TokSb);
  assign needs_fill = sb_token && !tok_q.kill && tok_q.job.search_en;

  always_comb begin
    hit_part     = '0;
    victim       = '0;
    any_eligible = 1'b0;
    for (int part = 0; part < NumPartitions; part++) begin
      hit[part]      = owner_valid_q[part] && (owner_q[part] == tok_q.job.session);
      eligible[part] = (in_use_q[part] == '0) && !items_busy[part] && !part_busy[part];
      if (hit[part]) hit_part = PartitionW'(part);
    end
    // least recently used free partition has the largest age
    for (int part = 0; part < NumPartitions; part++) begin
      if (eligible[part] && (!any_eligible || (age_q[part] > age_q[victim]))) begin
        victim       = PartitionW'(part);
        any_eligible = 1'b1;
      end
    end
  end

  assign resident    = |hit;
  assign assigned    = !needs_fill ? last_part_q : (resident ? hit_part : victim);
  assign can_assign  = !needs_fill || ((resident || any_eligible) && fill_ready);
  assign out_free    = !out_tok_valid_o || out_tok_ready_i;
  assign tok_advance = tok_valid_q && out_free && can_assign;

  logic fill_push;
  logic claim_new;

  assign fill_push = tok_advance && needs_fill;
  assign claim_new = fill_push && !resident;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= '0;
      owner_q       <= '0;
      last_part_q   <= '0;
      stamp_q       <= '0;
      in_use_q      <= '0;
      for (int part = 0; part < NumPartitions; part++) begin
        age_q[part] <= PartitionW'(part);
      end
    end else begin
      if (claim_new) begin
        owner_valid_q[assigned] <= 1'b1;
        owner_q[assigned]       <= tok_q.job.session;
      end
      if (fill_push) begin
        last_part_q <= assigned;
        for (int part = 0; part < NumPartitions; part++) begin
          if (PartitionW'(part) == assigned) begin
            age_q[part] <= '0;
          end else if (age_q[part] < age_q[assigned]) begin
            age_q[part] <= age_q[part] + PartitionW'(1);
          end
        end
      end
      for (int part = 0; part < NumPartitions; part++) begin
        logic stamp;
        logic done;
        stamp = tok_advance && sb_token && (assigned == PartitionW'(part));
        done  = part_done_valid_i && (part_done_i == PartitionW'(part));
        stamp_q[part]  <= stamp_q[part] + SbnW'(stamp);
        in_use_q[part] <= in_use_q[part] + UseCountW'(stamp) - UseCountW'(done);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_tok_valid_o <= 1'b0;
      out_tok_o       <= '0;
    end else if (out_free) begin
      out_tok_valid_o <= tok_advance;
      if (tok_advance) begin
        out_tok_o           <= tok;
        out_tok_o.partition <= assigned;
      end
    end else begin
      out_tok_o <= apply_kill(out_tok_o, kill_valid_i, kill_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resident_o <= '0;
    end else begin
      for (int session = 0; session < NumSessions; session++) begin
        logic owned;
        owned = 1'b0;
        for (int part = 0; part < NumPartitions; part++) begin
          owned = owned || (owner_valid_q[part] && (owner_q[part] == SessionW'(session)));
        end
        resident_o[session] <= owned;
      end
    end
  end

  // ==========================================================================
  // Fill engine
  // ==========================================================================

  fill_item_t item;

  assign item.partition  = assigned;
  assign item.job        = {tok_q.job.session, tok_q.job.job_seq};
  assign item.sbn        = stamp_q[assigned];
  assign item.sb_x       = tok_q.sb_x;
  assign item.sb_y       = tok_q.sb_y;
  assign item.bd10       = tok_q.job.bd10;
  assign item.ref_addr   = tok_q.job.ref_addr;
  assign item.ref_stride = tok_q.job.ref_stride;
  assign item.last_col   = LastColW'(tok_q.job.width - DimW'(1));
  assign item.last_row   = LastRowW'(tok_q.job.height - DimW'(1));

  logic        [NumPartitions-1:0]                 check_valid;
  part_check_t                                     check;
  logic        [NumPartitions-1:0][RingStrips-1:0] todo;
  logic        [NumPartitions-1:0][RingStrips-1:0] free;
  logic        [NumPartitions-1:0]                 claim_valid;
  logic        [   RingStrips-1:0]                 claim_mask;
  logic        [NumPartitions-1:0]                 issue_valid;
  logic        [   RingStrips-1:0]                 issue_mask;
  logic        [NumPartitions-1:0]                 filled_valid;
  logic        [   RingStrips-1:0]                 filled_mask;
  logic        [NumPartitions-1:0]                 beat_valid;
  logic                                            beat_write;
  logic        [     PartRowW-1:0]                 beat_row;
  beat_lane_t  [              1:0]                 beat_lane;

  mme_refcache_fill u_fill (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .item_valid_i  (fill_push),
      .item_ready_o  (fill_ready),
      .item_i        (item),
      .kill_valid_i  (kill_valid_i),
      .kill_i        (kill_i),
      .items_busy_o  (items_busy),
      .check_valid_o (check_valid),
      .check_o       (check),
      .todo_i        (todo),
      .free_i        (free),
      .claim_valid_o (claim_valid),
      .claim_mask_o  (claim_mask),
      .issue_valid_o (issue_valid),
      .issue_mask_o  (issue_mask),
      .filled_valid_o(filled_valid),
      .filled_mask_o (filled_mask),
      .beat_valid_o  (beat_valid),
      .beat_write_o  (beat_write),
      .beat_row_o    (beat_row),
      .beat_lane_o   (beat_lane),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i)
  );

  // ==========================================================================
  // Window requests
  // ==========================================================================

  logic                         win_valid_q;
  win_req_t                     win_q;
  logic                         win_ok_q;
  win_req_t                     win_checked_q;
  logic     [NumPartitions-1:0] win_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q   <= 1'b0;
      win_q         <= '0;
      win_ok_q      <= 1'b0;
      win_checked_q <= '0;
    end else begin
      win_valid_q   <= win_req_valid_i;
      win_q         <= win_req_i;
      win_ok_q      <= win_valid_q && win_ok[win_q.partition];
      win_checked_q <= win_q;
    end
  end

  assign win_ready_o = win_ok_q && win_req_valid_i && (win_req_i == win_checked_q);

  // ==========================================================================
  // Partitions
  // ==========================================================================

  part_ctx_t  [NumPartitions-1:0]                 ctx;
  logic       [NumPartitions-1:0]                 rd_valid;
  logic       [     PartRowW-1:0]                 rd_row;
  logic       [   RingStrips-1:0]                 rd_mask;
  strip_row_t [NumPartitions-1:0][RingStrips-1:0] rd_data;
  logic                                           copy_block_done;
  logic       [   PartitionW-1:0]                 copy_part;

  for (genvar part = 0; part < NumPartitions; part++) begin : g_part
    beat_lane_t [1:0] lanes;

    always_comb begin
      lanes          = beat_lane;
      lanes[0].valid = beat_lane[0].valid && beat_valid[part];
      lanes[1].valid = beat_lane[1].valid && beat_valid[part];
    end

    mme_refcache_part u_part (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .invalidate_i     (claim_new && (assigned == PartitionW'(part))),
        .check_valid_i    (check_valid[part]),
        .check_i          (check),
        .todo_o           (todo[part]),
        .free_o           (free[part]),
        .claim_valid_i    (claim_valid[part]),
        .claim_mask_i     (claim_mask),
        .issue_valid_i    (issue_valid[part]),
        .issue_mask_i     (issue_mask),
        .filled_valid_i   (filled_valid[part]),
        .filled_mask_i    (filled_mask),
        .beat_write_i     (beat_write && beat_valid[part]),
        .beat_row_i       (beat_row),
        .beat_lane_i      (lanes),
        .copy_block_done_i(copy_block_done && (copy_part == PartitionW'(part))),
        .part_done_i      (part_done_valid_i && (part_done_i == PartitionW'(part))),
        .win_valid_i      (win_valid_q && (win_q.partition == PartitionW'(part))),
        .win_i            (win_q),
        .win_ok_o         (win_ok[part]),
        .ctx_o            (ctx[part]),
        .rd_valid_i       (rd_valid[part]),
        .rd_row_i         (rd_row),
        .rd_mask_i        (rd_mask),
        .rd_data_o        (rd_data[part]),
        .busy_o           (part_busy[part])
    );
  end

  // ==========================================================================
  // Partition reads: candidate rows first, then the copy engine
  // ==========================================================================

  part_rd_t  cand_req;
  part_rd_t  copy_rd;
  logic      copy_rd_valid;
  part_rd_t  read_req;
  read_row_t read_data;
  part_ctx_t cand_ctx;

  assign cand_ctx           = ctx[cand_rd_i.partition];
  assign cand_req.partition = cand_rd_i.partition;
  assign cand_req.x         = cand_rd_i.x;
  assign cand_req.y         = cand_rd_i.y;
  assign cand_req.span      = SpanRegion;
  assign cand_req.last_col  = cand_ctx.last_col;
  assign cand_req.last_row  = cand_ctx.last_row;
  assign cand_req.base_row  = cand_ctx.base_row;
  assign read_req           = cand_rd_valid_i ? cand_req : copy_rd;

  mme_refcache_read u_read (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (cand_rd_valid_i || copy_rd_valid),
      .req_i       (read_req),
      .part_valid_o(rd_valid),
      .part_row_o  (rd_row),
      .part_mask_o (rd_mask),
      .part_data_i (rd_data),
      .data_o      (read_data)
  );

  assign cand_rd_data_o = read_data[SbSize-1:0];

  // ==========================================================================
  // Region copy and region slots
  // ==========================================================================

  logic                         region_wr_valid;
  logic                         region_wr_slot;
  region_sel_e                  region_wr_region;
  logic        [RegionRowW-1:0] region_wr_row;
  read_row_t                    region_wr_data;
  logic                         block_wr_valid;
  logic                         block_wr_slot;
  logic        [           1:0] block_wr_bank;
  logic        [BlockAddrW-1:0] block_wr_addr;
  block_word_t                  block_wr_data;

  mme_refcache_copy u_copy (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .copy_req_valid_i (copy_req_valid_i),
      .copy_req_ready_o (copy_req_ready_o),
      .copy_req_i       (copy_req_i),
      .copy_abort_i     (copy_abort_i),
      .copy_ab_done_o   (copy_ab_done_o),
      .copy_block_done_o(copy_block_done),
      .done_part_o      (copy_part),
      .rd_valid_o       (copy_rd_valid),
      .rd_o             (copy_rd),
      .rd_grant_i       (!cand_rd_valid_i),
      .rd_data_i        (read_data),
      .wr_valid_o       (region_wr_valid),
      .wr_slot_o        (region_wr_slot),
      .wr_region_o      (region_wr_region),
      .wr_row_o         (region_wr_row),
      .wr_data_o        (region_wr_data),
      .block_wr_valid_o (block_wr_valid),
      .block_wr_slot_o  (block_wr_slot),
      .block_wr_bank_o  (block_wr_bank),
      .block_wr_addr_o  (block_wr_addr),
      .block_wr_data_o  (block_wr_data)
  );

  assign copy_block_done_o = copy_block_done;

  mme_refcache_region u_region (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_valid_i      (region_wr_valid),
      .wr_slot_i       (region_wr_slot),
      .wr_region_i     (region_wr_region),
      .wr_row_i        (region_wr_row),
      .wr_data_i       (region_wr_data),
      .block_wr_valid_i(block_wr_valid),
      .block_wr_slot_i (block_wr_slot),
      .block_wr_bank_i (block_wr_bank),
      .block_wr_addr_i (block_wr_addr),
      .block_wr_data_i (block_wr_data),
      .a_valid_i       (reg_a_rd_valid_i),
      .a_i             (reg_a_rd_i),
      .a_data_o        (reg_a_rd_data_o),
      .b_valid_i       (reg_b_rd_valid_i),
      .b_i             (reg_b_rd_i),
      .b_data_o        (reg_b_rd_data_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [NumPartitions-1:0]                in_use_empty;
  logic [NumPartitions-1:0][UseCountW-1:0] copied_q;
  logic [NumPartitions-1:0]                release_ok;
  logic [NumPartitions-1:0]                settled_ok;

  // Each SB token is released once, by its copy_block_done or else by its
  // part_done. copied_q counts the copies whose part_done is still to come.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copied_q <= '0;
    end else begin
      for (int part = 0; part < NumPartitions; part++) begin
        logic copied;
        logic done;
        logic absorbed;
        copied   = copy_block_done && (copy_part == PartitionW'(part));
        done     = part_done_valid_i && (part_done_i == PartitionW'(part));
        absorbed = done && (copied || (copied_q[part] != '0));
        copied_q[part] <= copied_q[part] + UseCountW'(copied) - UseCountW'(absorbed);
      end
    end
  end

  always_comb begin
    for (int part = 0; part < NumPartitions; part++) begin
      in_use_empty[part] = (in_use_q[part] == '0);
      release_ok[part]   = !(copy_block_done && (copy_part == PartitionW'(part))) ||
                           (copied_q[part] < in_use_q[part]);
      settled_ok[part] = !in_use_empty[part] || (copied_q[part] == '0);
    end
  end

  logic copy_granted;

  assign copy_granted = copy_rd_valid && !cand_rd_valid_i;

  // a held token may only change by a kill
  // verilog_format: off
  `MME_ASSERT(a_out_tok_hold, out_tok_valid_o && !out_tok_ready_i && !kill_valid_i |=>
              out_tok_valid_o && $stable(out_tok_o), clk_i, rst_ni)
  // verilog_format: on
  `MME_ASSERT(a_part_done_balanced, !part_done_valid_i || !in_use_empty[part_done_i], clk_i, rst_ni)
  `MME_ASSERT(a_cand_in_window, !cand_rd_valid_i || ((rd_mask & ~cand_ctx.window_mask) == '0),
              clk_i, rst_ni)
  `MME_ASSERT(a_copy_in_window,
              !copy_granted || ((rd_mask & ~ctx[copy_rd.partition].window_mask) == '0), clk_i,
              rst_ni)
  `MME_ASSERT(a_release_once, &release_ok, clk_i, rst_ni)
  `MME_ASSERT(a_release_settled, &settled_ok, clk_i, rst_ni)
  `MME_ASSERT(a_claim_idle, !claim_new || (eligible[assigned] && !resident), clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_out_valid_known, out_tok_valid_o, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_win_ready_known, win_ready_o, clk_i, rst_ni)

endmodule
