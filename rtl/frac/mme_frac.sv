// ============================================================================
// mme_frac.sv : fractional search of one SB per period
// ============================================================================

`include "mme_assert.svh"

module mme_frac
  import mme_pkg::*;
  import mme_frac_pkg::*;
#(
    parameter int unsigned InterpLatency = InterpPipeLatency
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  kill_valid_i,
    input kill_t kill_i,

    input  logic           in_tok_valid_i,
    output logic           in_tok_ready_o,
    input  sb_token_t      in_tok_i,
    input  block_centers_t in_blocks_i,
    input  logic           in_part_valid_i,
    output logic           in_part_ready_o,
    input  part_result_t   in_part_i,

    output logic         out_tok_valid_o,
    input  logic         out_tok_ready_i,
    output sb_token_t    out_tok_o,
    output logic         out_part_valid_o,
    input  logic         out_part_ready_i,
    output part_result_t out_part_o,

    output logic           reg_rd_valid_o,
    output region_rd_req_t reg_rd_o,
    input  region_rows_t   reg_rd_data_i,
    output logic           src_rd_valid_o,
    output src_rd_req_t    src_rd_o,
    input  source_rows_t   src_rd_data_i,

    output logic        [1:0] interp_valid_o,
    output interp_req_t [1:0] interp_req_o,
    input  logic        [1:0] interp_valid_i,
    input  interp_rsp_t [1:0] interp_rsp_i,

    output logic                   region_free_valid_o,
    output logic                   region_free_o,
    output logic                   slot_free_valid_o,
    output logic [SourceSlotW-1:0] slot_free_o
);

  // A ring slot is reused eight cycles per entry later on the same lane, and
  // must outlive the lane latency plus the request and response registers.
  localparam int unsigned RingDepth = 2 ** $clog2((InterpLatency + 10) / 8 + 1);
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned NumLanes = 2;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned StateDepth = 128;
  localparam int unsigned StateW = $bits(part_state_t);
  localparam int unsigned WorkDepth = 4;
  localparam int unsigned DrainDepth = 4;
  localparam int unsigned FlightW = 5;

  typedef enum logic [2:0] {
    BankFree  = 3'd0,
    BankLoad  = 3'd1,
    BankReady = 3'd2,
    BankRun   = 3'd3,
    BankDone  = 3'd4,
    BankDrain = 3'd5
  } bank_state_e;

  // banks
  bank_state_e bank_state_q[NumBanks];
  bank_state_e bank_state_d[NumBanks];
  sb_token_t bank_tok_q[NumBanks];
  sb_token_t bank_tok_d[NumBanks];
  block_centers_t bank_blocks_q[NumBanks];
  logic bank_parts_q[NumBanks];
  logic bank_parts_d[NumBanks];
  logic in_ptr_q;
  logic run_ptr_q;
  logic out_ptr_q;
  logic load_busy;
  logic load_bank;
  // only some job fields are read from these views
  /* verilator lint_off UNUSEDSIGNAL */
  sb_token_t run_tok;
  sb_token_t load_tok;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tok_accept;
  logic out_accept;

  // load pipeline
  logic [PartIdxRectW-1:0] load_count_q;
  logic [PartIdxRectW-1:0] load_count_end;
  logic load1_valid_q;
  logic load2_valid_q;
  logic load3_valid_q;
  part_result_t load1_q;
  part_result_t load2_q;
  part_result_t load3_q;
  logic [PartIdxRectW-1:0] load1_idx_q;
  logic [PartIdxRectW-1:0] load2_idx_q;
  logic [PartIdxRectW-1:0] load3_idx_q;
  logic [CostSumW-1:0] load_csum;
  logic [WeightedW-1:0] load_weighted;
  part_state_t load_entry;
  logic load_rect;
  rect_slot_t load_slot;
  logic load_last;

  // state RAMs
  logic [NumBanks-1:0] ram_we;
  logic [NumBanks-1:0][PartIdxW-1:0] ram_waddr;
  part_state_t [NumBanks-1:0] ram_wdata;
  logic [NumBanks-1:0] ram_re;
  logic [NumBanks-1:0][PartIdxW-1:0] ram_raddr;
  part_state_t [NumBanks-1:0] ram_rdata;
  logic [NumBanks-1:0][NumHalves-1:0] rect_we;
  logic [NumBanks-1:0][ParentW-1:0] rect_waddr;
  rect_word_t [NumBanks-1:0] rect_wdata;
  logic [NumBanks-1:0][NumHalves-1:0] rect_we_q;
  logic [NumBanks-1:0][ParentW-1:0] rect_waddr_q;
  rect_word_t [NumBanks-1:0] rect_wdata_q;
  logic [NumBanks-1:0] rect_re;
  logic [NumBanks-1:0][ParentW-1:0] rect_raddr;
  rect_word_t [NumBanks-1:0] rect_rdata;

  // walker
  logic run_start;
  logic run_done;
  logic abort;
  logic walk_read;
  logic [PartIdxW-1:0] walk_part;
  logic walk_busy;
  logic work_valid;
  part_work_t work;
  logic work_pop;

  // engine
  logic block_start;
  logic block_child;
  logic [NumLanes-1:0] child_fin;
  logic [NumLanes-1:0] square_fin_valid;
  logic issue_busy;
  logic [FlightW-1:0] in_flight_q;
  logic signed [DimW+1:0] remain_x_q;
  logic signed [DimW+1:0] remain_y_q;
  logic [NumLanes-1:0] ring_we;
  logic [NumLanes-1:0][RingW-1:0] ring_slot;
  block_pair_t [NumLanes-1:0] ring_block;
  block_ctx_t [NumLanes-1:0] ring_ctx;
  logic [NumLanes-1:0][NumNeighbours-1:0][SadW-1:0] lane_acc;
  logic [NumLanes-1:0][NumNeighbours-1:0][SadW-1:0] lane_acc_top;
  logic [NumLanes-1:0][NumNeighbours-1:0][SadW-1:0] lane_acc_left;
  logic [NumLanes-1:0] fin_valid;
  part_sad_t [NumLanes-1:0] fin;
  logic [NumLanes-1:0] sad_retire;
  logic [NumLanes-1:0] sad_busy;
  logic [NumLanes-1:0] upd_valid;
  logic [NumLanes-1:0][PartIdxW-1:0] upd_part;
  part_region_e [NumLanes-1:0] upd_region;
  best_t [NumLanes-1:0] upd_best;
  logic [NumLanes-1:0] select_busy;
  logic upd_any;
  logic [PartIdxW-1:0] upd_any_part;
  best_t upd_any_best;
  part_region_e upd_any_region;

  // rectangles
  logic rect_read;
  logic [ParentW-1:0] rect_read_parent;
  logic [NumHalves-1:0] rect_write;
  logic [ParentW-1:0] rect_write_parent;
  rect_word_t rect_write_word;
  logic rect_busy;

  // drain
  logic drain_read;
  logic [PartIdxRectW-1:0] drain_part;
  logic drain_last;
  logic drain_rect;
  rect_slot_t drain_slot;
  logic drain_rect_q;
  half_e drain_half_q;
  part_state_t drain_state;

  // frees
  logic region_free_valid_q;
  logic region_free_q;
  logic slot_free_valid_q;
  logic [SourceSlotW-1:0] slot_free_q;

  // ==========================================================================
  // Kill broadcast
  // ==========================================================================

  function automatic sb_token_t apply_kill(sb_token_t tok, logic valid, kill_t broadcast);
    sb_token_t result;
    result = tok;
    if (valid && kill_hits(broadcast, tok.job.session, tok.job.job_seq)) begin
      result.kill = 1'b1;
      if (tok.kind == TokJobEnd) begin
        result.status = killed_status(tok.status, tok.job.job_seq, broadcast);
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Bank sequencing
  // ==========================================================================

  assign load_busy = (bank_state_q[0] == BankLoad) || (bank_state_q[1] == BankLoad);
  assign load_bank = (bank_state_q[1] == BankLoad);
  assign run_tok = bank_tok_q[run_ptr_q];
  assign load_tok = bank_tok_q[load_bank];

  assign in_tok_ready_o = (bank_state_q[in_ptr_q] == BankFree) && !load_busy;
  assign tok_accept = in_tok_valid_i && in_tok_ready_o;
  assign load_count_end = load_tok.job.rect ? PartIdxRectW'(NumPartsRect) : PartIdxRectW'(NumParts);
  assign in_part_ready_o = load_busy && (load_count_q != load_count_end);

  assign out_tok_valid_o = (bank_state_q[out_ptr_q] == BankDone);
  assign out_tok_o = bank_tok_q[out_ptr_q];
  assign out_accept = out_tok_valid_o && out_tok_ready_i;

  assign run_start = (bank_state_q[run_ptr_q] == BankReady) && bank_parts_q[run_ptr_q]
                  && !bank_tok_q[run_ptr_q].kill;
  assign abort = (bank_state_q[run_ptr_q] == BankRun) && run_tok.kill;
  assign run_done  = (bank_state_q[run_ptr_q] == BankRun) && !walk_busy && !issue_busy
                  && (in_flight_q == '0) && !rect_busy;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_state_d[b] = bank_state_q[b];
      bank_parts_d[b] = bank_parts_q[b];
      bank_tok_d[b]   = bank_tok_q[b];
      if (bank_state_q[b] != BankDrain) begin
        bank_tok_d[b] = apply_kill(bank_tok_q[b], kill_valid_i, kill_i);
      end
    end

    // intake: a searched, unkilled SB brings 85 or 169 partition beats
    if (tok_accept) begin
      bank_tok_d[in_ptr_q] = apply_kill(in_tok_i, kill_valid_i, kill_i);
      bank_parts_d[in_ptr_q] = (in_tok_i.kind == TokSb) && !in_tok_i.kill && in_tok_i.job.search_en;
      bank_state_d[in_ptr_q] = ((in_tok_i.kind == TokSb) && !in_tok_i.kill
                               && in_tok_i.job.search_en) ? BankLoad : BankReady;
    end
    if (load3_valid_q && load_last) begin
      bank_state_d[load_bank] = BankReady;
    end

    // search
    if (bank_state_q[run_ptr_q] == BankReady) begin
      bank_state_d[run_ptr_q] = run_start ? BankRun : BankDone;
    end
    if (run_done) begin
      bank_state_d[run_ptr_q] = BankDone;
    end

    // output
    if (out_accept) begin
      bank_state_d[out_ptr_q] = (bank_parts_q[out_ptr_q] && !bank_tok_q[out_ptr_q].kill)
                              ? BankDrain : BankFree;
    end
    if ((bank_state_q[out_ptr_q] == BankDrain) && drain_last) begin
      bank_state_d[out_ptr_q] = BankFree;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NumBanks; b++) begin
        bank_state_q[b] <= BankFree;
        bank_parts_q[b] <= 1'b0;
      end
      in_ptr_q  <= 1'b0;
      run_ptr_q <= 1'b0;
      out_ptr_q <= 1'b0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        bank_state_q[b] <= bank_state_d[b];
        bank_parts_q[b] <= bank_parts_d[b];
      end
      if (tok_accept) begin
        in_ptr_q <= !in_ptr_q;
      end
      if ((bank_state_q[run_ptr_q] == BankReady && !run_start) || run_done) begin
        run_ptr_q <= !run_ptr_q;
      end
      if (bank_state_d[out_ptr_q] == BankFree && bank_state_q[out_ptr_q] != BankFree) begin
        out_ptr_q <= !out_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_tok_q[b] <= bank_tok_d[b];
    end
    if (tok_accept) begin
      bank_blocks_q[in_ptr_q] <= in_blocks_i;
    end
  end

  // ==========================================================================
  // Slot release
  // ==========================================================================

  // The region slot was taken by intref only for SBs that carry beats, while
  // every SB token holds a source slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_free_valid_q <= 1'b0;
      slot_free_valid_q   <= 1'b0;
    end else begin
      region_free_valid_q <= 1'b0;
      slot_free_valid_q   <= 1'b0;
      if ((bank_state_q[run_ptr_q] == BankReady && !run_start) || run_done) begin
        region_free_valid_q <= bank_parts_q[run_ptr_q];
        slot_free_valid_q   <= (run_tok.kind == TokSb);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    region_free_q <= run_tok.region_slot;
    slot_free_q   <= run_tok.src_slot;
  end

  assign region_free_valid_o = region_free_valid_q;
  assign region_free_o       = region_free_q;
  assign slot_free_valid_o   = slot_free_valid_q;
  assign slot_free_o         = slot_free_q;

  // ==========================================================================
  // Partition intake
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_count_q  <= '0;
      load1_valid_q <= 1'b0;
      load2_valid_q <= 1'b0;
      load3_valid_q <= 1'b0;
    end else begin
      if (tok_accept) begin
        load_count_q <= '0;
      end else if (in_part_valid_i && in_part_ready_o) begin
        load_count_q <= load_count_q + 1'b1;
      end
      load1_valid_q <= in_part_valid_i && in_part_ready_o;
      load2_valid_q <= load1_valid_q;
      load3_valid_q <= load2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    load1_q     <= in_part_i;
    load1_idx_q <= load_count_q;
    load2_q     <= load1_q;
    load2_idx_q <= load1_idx_q;
    load3_q     <= load2_q;
    load3_idx_q <= load2_idx_q;
  end

  mme_frac_cost u_load_cost (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mv_i      (load1_q.mv),
      .lambda_i  (load_tok.job.lambda),
      .cost_i    (load_tok.job.cost),
      .csum_o    (load_csum),
      .weighted_o(load_weighted)
  );

  assign load_last = (load3_idx_q == load_count_end - 1'b1);
  assign load_rect = (load3_idx_q >= PartIdxRectW'(NumParts));
  assign load_slot = rect_slot(load3_idx_q);

  always_comb begin
    load_entry.valid      = load3_q.valid;
    load_entry.region     = load3_q.region;
    load_entry.best.mv    = load3_q.mv;
    load_entry.best.sad   = load3_q.sad;
    load_entry.best.jcost = CostW'(load3_q.sad) + CostW'(load_weighted);
    load_entry.best.csum  = load_csum;
  end

  // ==========================================================================
  // Partition state RAMs
  // ==========================================================================

  assign upd_any        = |upd_valid;
  assign upd_any_part   = upd_valid[0] ? upd_part[0] : upd_part[1];
  assign upd_any_best   = upd_valid[0] ? upd_best[0] : upd_best[1];
  assign upd_any_region = upd_valid[0] ? upd_region[0] : upd_region[1];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    always_comb begin
      ram_we[b]    = 1'b0;
      ram_waddr[b] = PartIdxW'(load3_idx_q);
      ram_wdata[b] = load_entry;
      if (load3_valid_q && !load_rect && (load_bank == 1'(b))) begin
        ram_we[b] = 1'b1;
      end else if (upd_any && (run_ptr_q == 1'(b))) begin
        ram_we[b]    = 1'b1;
        ram_waddr[b] = upd_any_part;
        ram_wdata[b] = '{valid: 1'b1, region: upd_any_region, best: upd_any_best};
      end

      ram_re[b]    = 1'b0;
      ram_raddr[b] = walk_part;
      if (walk_read && (run_ptr_q == 1'(b))) begin
        ram_re[b] = 1'b1;
      end else if (drain_read && !drain_rect && (out_ptr_q == 1'(b))) begin
        ram_re[b]    = 1'b1;
        ram_raddr[b] = PartIdxW'(drain_part);
      end
    end

    mme_ram_1r1w #(
        .Depth(StateDepth),
        .Width(StateW)
    ) u_state_ram (
        .clk_i  (clk_i),
        .we_i   (ram_we[b]),
        .waddr_i(ram_waddr[b]),
        .wdata_i(ram_wdata[b]),
        .re_i   (ram_re[b]),
        .raddr_i(ram_raddr[b]),
        .rdata_o(ram_rdata[b])
    );

    // rectangles: intake writes one half, the select a whole parent word
    always_comb begin
      rect_we[b]    = '0;
      rect_waddr[b] = load_slot.parent;
      rect_wdata[b] = {NumHalves{load_entry}};
      if (load3_valid_q && load_rect && (load_bank == 1'(b))) begin
        rect_we[b][load_slot.half] = 1'b1;
      end else if ((|rect_write) && (run_ptr_q == 1'(b))) begin
        rect_we[b]    = rect_write;
        rect_waddr[b] = rect_write_parent;
        rect_wdata[b] = rect_write_word;
      end

      rect_re[b]    = 1'b0;
      rect_raddr[b] = rect_read_parent;
      if (rect_read && (run_ptr_q == 1'(b))) begin
        rect_re[b] = 1'b1;
      end else if (drain_read && drain_rect && (out_ptr_q == 1'(b))) begin
        rect_re[b]    = 1'b1;
        rect_raddr[b] = drain_slot.parent;
      end
    end

    // The write port is registered so that every enable of the half RAMs
    // starts at a flop. A word is read again only many cycles after its
    // write.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rect_we_q[b] <= '0;
      end else begin
        rect_we_q[b] <= rect_we[b];
      end
    end

    always_ff @(posedge clk_i) begin
      rect_waddr_q[b] <= rect_waddr[b];
      rect_wdata_q[b] <= rect_wdata[b];
    end

    `MME_ASSERT(a_rect_read_after_write,
                rect_re[b] && (|rect_we_q[b]) |-> (rect_raddr[b] != rect_waddr_q[b]), clk_i, rst_ni)

    // one RAM a half, so that every write is a whole word and no enable
    // drives a write mask
    for (genvar h = 0; h < NumHalves; h++) begin : g_half
      mme_ram_1r1w #(
          .Depth(NumParents),
          .Width(StateW)
      ) u_rect_ram (
          .clk_i  (clk_i),
          .we_i   (rect_we_q[b][h]),
          .waddr_i(rect_waddr_q[b]),
          .wdata_i(rect_wdata_q[b][h]),
          .re_i   (rect_re[b]),
          .raddr_i(rect_raddr[b]),
          .rdata_o(rect_rdata[b][h])
      );
    end
  end

  // ==========================================================================
  // Partition walker
  // ==========================================================================

  mme_frac_walk #(
      .WorkDepth(WorkDepth)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (run_start),
      .abort_i       (abort),
      .quarter_stop_i(run_tok.job.quarter_stop),
      .rect_i        (run_tok.job.rect),
      .center_a_i    (run_tok.center_a),
      .center_b_i    (run_tok.center_b),
      .blocks_i      (bank_blocks_q[run_ptr_q]),
      .done_i        (run_done),
      .killed_i      (run_tok.kill),
      .read_o        (walk_read),
      .read_part_o   (walk_part),
      .state_i       (ram_rdata[run_ptr_q]),
      .update_valid_i(upd_any),
      .update_part_i (upd_any_part),
      .work_valid_o  (work_valid),
      .work_ready_i  (work_pop),
      .work_o        (work),
      .busy_o        (walk_busy)
  );

  // ==========================================================================
  // Search engine
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    remain_x_q <= (DimW + 2)'(run_tok.job.width) - (DimW + 2)'({run_tok.sb_x, 6'd0});
    remain_y_q <= (DimW + 2)'(run_tok.job.height) - (DimW + 2)'({run_tok.sb_y, 6'd0});
  end

  mme_frac_window #(
      .RingDepth(RingDepth)
  ) u_window (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort),
      .region_slot_i (run_tok.region_slot),
      .src_slot_i    (run_tok.src_slot),
      .remain_x_i    (remain_x_q),
      .remain_y_i    (remain_y_q),
      .family_i      (run_tok.job.family),
      .bd10_i        (run_tok.job.bd10),
      .work_valid_i  (work_valid),
      .work_i        (work),
      .work_pop_o    (work_pop),
      .block_start_o (block_start),
      .block_child_o (block_child),
      .issue_busy_o  (issue_busy),
      .reg_rd_valid_o(reg_rd_valid_o),
      .reg_rd_o      (reg_rd_o),
      .reg_rd_data_i (reg_rd_data_i),
      .src_rd_valid_o(src_rd_valid_o),
      .src_rd_o      (src_rd_o),
      .src_rd_data_i (src_rd_data_i),
      .interp_valid_o(interp_valid_o),
      .interp_req_o  (interp_req_o),
      .ring_we_o     (ring_we),
      .ring_slot_o   (ring_slot),
      .ring_block_o  (ring_block),
      .ring_ctx_o    (ring_ctx)
  );

  // the children's pass ends in the rectangle select alone
  for (genvar l = 0; l < NumLanes; l++) begin : g_fin
    assign child_fin[l]        = fin_valid[l] && fin[l].ctx.child;
    assign square_fin_valid[l] = fin_valid[l] && !fin[l].ctx.child;
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    mme_frac_sad #(
        .RingDepth(RingDepth)
    ) u_sad (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .ring_we_i       (ring_we[l]),
        .ring_slot_i     (ring_slot[l]),
        .ring_block_i    (ring_block[l]),
        .ring_ctx_i      (ring_ctx[l]),
        .rsp_valid_i     (interp_valid_i[l]),
        .rsp_i           (interp_rsp_i[l]),
        .acc_o           (lane_acc[l]),
        .acc_top_o       (lane_acc_top[l]),
        .acc_left_o      (lane_acc_left[l]),
        .acc_other_i     (lane_acc[1-l]),
        .acc_top_other_i (lane_acc_top[1-l]),
        .acc_left_other_i(lane_acc_left[1-l]),
        .fin_valid_o     (fin_valid[l]),
        .fin_o           (fin[l]),
        .retire_o        (sad_retire[l]),
        .busy_o          (sad_busy[l])
    );

    mme_frac_select u_select (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .lambda_i    (run_tok.job.lambda),
        .cost_i      (run_tok.job.cost),
        .range_x_i   (run_tok.job.range_x),
        .range_y_i   (run_tok.job.range_y),
        .fin_valid_i (square_fin_valid[l]),
        .fin_i       (fin[l]),
        .upd_valid_o (upd_valid[l]),
        .upd_part_o  (upd_part[l]),
        .upd_region_o(upd_region[l]),
        .upd_best_o  (upd_best[l]),
        .busy_o      (select_busy[l])
    );
  end

  // The rectangle select runs in step with the square selects, and the
  // search ends only once it is empty.
  mme_frac_rect u_rect (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (run_tok.job.rect),
      .lambda_i      (run_tok.job.lambda),
      .cost_i        (run_tok.job.cost),
      .range_x_i     (run_tok.job.range_x),
      .range_y_i     (run_tok.job.range_y),
      .fin_valid_i   (fin_valid),
      .fin_i         (fin),
      .read_o        (rect_read),
      .read_parent_o (rect_read_parent),
      .word_i        (rect_rdata[run_ptr_q]),
      .write_o       (rect_write),
      .write_parent_o(rect_write_parent),
      .write_word_o  (rect_write_word),
      .busy_o        (rect_busy)
  );

  // blocks between issue and their last result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      // a children's row feeds both lanes and retires on each
      in_flight_q <= in_flight_q + FlightW'(block_start) + FlightW'(block_start && block_child)
                   - FlightW'(sad_retire[0]) - FlightW'(sad_retire[1])
                   - FlightW'(upd_valid[0]) - FlightW'(upd_valid[1])
                   - FlightW'(child_fin[0]) - FlightW'(child_fin[1]);
    end
  end

  // ==========================================================================
  // Result drain
  // ==========================================================================

  assign drain_rect = (drain_part >= PartIdxRectW'(NumParts));
  assign drain_slot = rect_slot(drain_part);

  always_ff @(posedge clk_i) begin
    if (drain_read) begin
      drain_rect_q <= drain_rect;
      drain_half_q <= drain_slot.half;
    end
  end

  assign drain_state = drain_rect_q ? rect_rdata[out_ptr_q][drain_half_q] : ram_rdata[out_ptr_q];

  mme_frac_drain #(
      .DrainDepth(DrainDepth)
  ) u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (out_accept),
      .active_i        (bank_state_q[out_ptr_q] == BankDrain),
      .rect_i          (out_tok_o.job.rect),
      .last_o          (drain_last),
      .read_o          (drain_read),
      .read_part_o     (drain_part),
      .state_i         (drain_state),
      .out_part_valid_o(out_part_valid_o),
      .out_part_ready_i(out_part_ready_i),
      .out_part_o      (out_part_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The checks sample rst_ni on the clock for their disable condition, and the
  // linter reports that against the asynchronous reset of the flops.
  /* verilator lint_off SYNCASYNCNET */

  `MME_ASSERT(a_one_update, !(upd_valid[0] && upd_valid[1]), clk_i, rst_ni)
  // children's rows count twice and overlap the last square blocks
  `MME_ASSERT(a_flight_bound, in_flight_q < FlightW'(24), clk_i, rst_ni)
  `MME_ASSERT(a_part_beats_in_order, in_part_valid_i && in_part_ready_o |-> load_busy, clk_i,
              rst_ni)
  `MME_ASSERT(a_drain_idle, out_part_valid_o |-> (bank_state_q[out_ptr_q] == BankDrain), clk_i,
              rst_ni)
  `MME_ASSERT(a_engine_empty, run_done |-> !(|sad_busy) && !(|select_busy) && !rect_busy, clk_i,
              rst_ni)
  `MME_ASSERT(a_rect_quiet, !run_tok.job.rect |-> !rect_busy && !rect_read, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_tok_valid_known, in_tok_valid_i, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_part_valid_known, in_part_valid_i, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
