// ============================================================================
// mme_refcache_part.sv : one window partition, strip ring and tags
// ============================================================================

`include "mme_assert.svh"

module mme_refcache_part
  import mme_pkg::*;
  import mme_refcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic invalidate_i,

    input  logic                         check_valid_i,
    input  part_check_t                  check_i,
    output logic        [RingStrips-1:0] todo_o,
    output logic        [RingStrips-1:0] free_o,
    input  logic                         claim_valid_i,
    input  logic        [RingStrips-1:0] claim_mask_i,
    input  logic                         issue_valid_i,
    input  logic        [RingStrips-1:0] issue_mask_i,
    input  logic                         filled_valid_i,
    input  logic        [RingStrips-1:0] filled_mask_i,

    input logic                      beat_write_i,
    input logic       [PartRowW-1:0] beat_row_i,
    input beat_lane_t [         1:0] beat_lane_i,

    input logic copy_block_done_i,
    input logic part_done_i,

    input  logic      win_valid_i,
    // the partition field was decoded by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input  win_req_t  win_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      win_ok_o,
    output part_ctx_t ctx_o,

    input  logic                        rd_valid_i,
    input  logic       [  PartRowW-1:0] rd_row_i,
    input  logic       [RingStrips-1:0] rd_mask_i,
    output strip_row_t [RingStrips-1:0] rd_data_o,

    output logic busy_o
);

  // ==========================================================================
  // Slot state
  // ==========================================================================

  strip_tag_t [RingStrips-1:0] tag_q;
  logic       [RingStrips-1:0] claimed_q;
  logic       [RingStrips-1:0] filled_q;
  logic       [RingStrips-1:0] pinned_q;
  logic       [      SbnW-1:0] user_q           [RingStrips];
  logic       [     PendW-1:0] pending_q        [RingStrips];
  logic       [RingStrips-1:0] free_q;

  logic       [      SbnW-1:0] release_count_q;
  logic       [           3:0] ahead_q;
  logic                        last_job_valid_q;
  job_id_t                     last_job_q;

  // ==========================================================================
  // Releases
  // ==========================================================================

  // A copy_block_done releases its SB before the SB leaves refinement. The
  // part_done of an SB that already copied is then absorbed, so each SB is
  // released once and in order.
  logic       [           4:0] ahead_sum;
  logic                        absorb;
  logic                        release_now;

  assign ahead_sum   = 5'(ahead_q) + 5'(copy_block_done_i);
  assign absorb      = part_done_i && (ahead_sum != '0);
  assign release_now = copy_block_done_i || (part_done_i && (ahead_sum == '0));

  logic [RingStrips-1:0] released;
  logic [RingStrips-1:0] free_now;
  logic [RingStrips-1:0] complete;

  always_comb begin
    for (int slot = 0; slot < RingStrips; slot++) begin
      logic [SbnW-1:0] distance;
      distance       = release_count_q - user_q[slot] - SbnW'(1);
      released[slot] = !distance[SbnW-1];
      free_now[slot] = (!pinned_q[slot] || released[slot]) && (pending_q[slot] == '0);
      complete[slot] = claimed_q[slot] && filled_q[slot] && (pending_q[slot] == '0);
    end
  end

  // ==========================================================================
  // Tag check of the active fill item
  // ==========================================================================

  strip_t                  check_first;
  logic   [RingStrips-1:0] check_need;
  logic   [RingStrips-1:0] check_match;
  logic   [    StripW-1:0] check_strip [RingStrips];
  logic                    new_job;

  assign check_first = window_first(check_i.sb_x);
  assign new_job     = !last_job_valid_q || (last_job_q != check_i.job);

  always_comb begin
    for (int slot = 0; slot < RingStrips; slot++) begin
      logic   [RingSlotW-1:0] offset;
      strip_t                 strip;
      offset = RingSlotW'(slot) - check_first[RingSlotW-1:0];
      strip = check_first + strip_t'(offset);
      check_strip[slot] = strip[StripW-1:0];
      check_need[slot]  = (offset < RingSlotW'(WinStrips)) && !strip[StripW] &&
                          (strip[StripW-1:0] <= check_i.last_col[LastColW-1:4]);
      check_match[slot] = claimed_q[slot] && !(new_job && free_now[slot]) &&
                          (tag_q[slot].strip == strip[StripW-1:0]) &&
                          (tag_q[slot].band == check_i.sb_y) &&
                          (tag_q[slot].job == check_i.job);
    end
  end

  assign todo_o = check_need & ~check_match;
  assign free_o = free_q;

  // ==========================================================================
  // Window check
  // ==========================================================================

  strip_t                  win_first;
  logic   [ RingSlotW-1:0] win_center;
  logic   [    StripW-1:0] center_strip;
  logic   [  LastColW-1:0] center_last_col;
  logic   [  LastRowW-1:0] center_last_row;
  logic                    center_ok;
  logic   [RingStrips-1:0] win_need;
  logic   [RingStrips-1:0] win_slot_ok;

  assign win_first       = window_first(win_i.sb_x);
  assign win_center      = {win_i.sb_x[1:0], 2'b00};
  assign center_strip    = tag_q[win_center].strip;
  assign center_last_col = tag_q[win_center].last_col;
  assign center_last_row = tag_q[win_center].last_row;
  assign center_ok       = claimed_q[win_center] && (center_strip == {win_i.sb_x, 2'b00});

  always_comb begin
    for (int slot = 0; slot < RingStrips; slot++) begin
      logic   [RingSlotW-1:0] offset;
      strip_t                 strip;
      offset = RingSlotW'(slot) - win_first[RingSlotW-1:0];
      strip = win_first + strip_t'(offset);
      win_need[slot]    = (offset < RingSlotW'(WinStrips)) && !strip[StripW] &&
                          (strip[StripW-1:0] <= center_last_col[LastColW-1:4]);
      win_slot_ok[slot] = !win_need[slot] ||
                          (complete[slot] &&
                           (tag_q[slot].strip == strip[StripW-1:0]) &&
                           (tag_q[slot].band == win_i.sb_y) &&
                           (tag_q[slot].job.session == win_i.session) &&
                           (tag_q[slot].job.job_seq == win_i.job_seq));
    end
  end

  assign win_ok_o = center_ok && (&win_slot_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_o <= '0;
    end else if (win_valid_i && win_ok_o) begin
      ctx_o.last_col    <= center_last_col;
      ctx_o.last_row    <= center_last_row;
      ctx_o.base_row    <= window_base(win_i.sb_y);
      ctx_o.window_mask <= win_need;
    end
  end

  // ==========================================================================
  // Slot state update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q        <= '0;
      filled_q         <= '0;
      pinned_q         <= '0;
      free_q           <= '0;
      release_count_q  <= '0;
      ahead_q          <= '0;
      last_job_valid_q <= 1'b0;
      last_job_q       <= '0;
      for (int slot = 0; slot < RingStrips; slot++) begin
        user_q[slot]    <= '0;
        pending_q[slot] <= '0;
      end
    end else begin
      release_count_q <= release_count_q + SbnW'(release_now);
      ahead_q         <= 4'(ahead_sum - 5'(absorb));
      free_q          <= free_now;

      for (int slot = 0; slot < RingStrips; slot++) begin
        logic beat_hit;
        beat_hit = (beat_lane_i[0].valid && (beat_lane_i[0].slot == RingSlotW'(slot))) ||
                   (beat_lane_i[1].valid && (beat_lane_i[1].slot == RingSlotW'(slot)));
        pending_q[slot] <= pending_q[slot] + PendW'(issue_valid_i && issue_mask_i[slot]) -
                           PendW'(beat_hit);

        if (pinned_q[slot] && released[slot]) begin
          pinned_q[slot] <= 1'b0;
        end

        if (filled_valid_i && filled_mask_i[slot]) begin
          filled_q[slot] <= 1'b1;
        end
      end

      // matched strips stay for this SB, stale ones of an older job go
      if (check_valid_i) begin
        last_job_valid_q <= 1'b1;
        last_job_q       <= check_i.job;
        for (int slot = 0; slot < RingStrips; slot++) begin
          if (check_match[slot]) begin
            pinned_q[slot] <= 1'b1;
            user_q[slot]   <= check_i.sbn;
          end else if (new_job && free_now[slot]) begin
            claimed_q[slot] <= 1'b0;
          end
        end
      end

      if (claim_valid_i) begin
        for (int slot = 0; slot < RingStrips; slot++) begin
          if (claim_mask_i[slot]) begin
            claimed_q[slot] <= 1'b1;
            filled_q[slot]  <= 1'b0;
            pinned_q[slot]  <= 1'b1;
            user_q[slot]    <= check_i.sbn;
          end
        end
      end

      if (invalidate_i) begin
        claimed_q        <= '0;
        last_job_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim_valid_i) begin
      for (int slot = 0; slot < RingStrips; slot++) begin
        if (claim_mask_i[slot]) begin
          tag_q[slot].strip    <= check_strip[slot];
          tag_q[slot].band     <= check_i.sb_y;
          tag_q[slot].job      <= check_i.job;
          tag_q[slot].last_col <= check_i.last_col;
          tag_q[slot].last_row <= check_i.last_row;
        end
      end
    end
  end

  always_comb begin
    busy_o = 1'b0;
    for (int slot = 0; slot < RingStrips; slot++) begin
      busy_o = busy_o || (pending_q[slot] != '0);
    end
  end

  // ==========================================================================
  // Strip RAMs
  // ==========================================================================

  logic [RingStrips-1:0] ram_write;
  logic [RingStrips-1:0] ram_read;

  for (genvar slot = 0; slot < RingStrips; slot++) begin : g_strip
    logic       lane0_hit;
    logic       lane1_hit;
    strip_row_t write_data;

    assign lane0_hit       = beat_lane_i[0].valid && (beat_lane_i[0].slot == RingSlotW'(slot));
    assign lane1_hit       = beat_lane_i[1].valid && (beat_lane_i[1].slot == RingSlotW'(slot));
    assign ram_write[slot] = beat_write_i && (lane0_hit || lane1_hit);
    assign ram_read[slot]  = rd_valid_i && rd_mask_i[slot];
    assign write_data      = lane0_hit ? beat_lane_i[0].data : beat_lane_i[1].data;

    mme_ram_sp #(
        .Depth(PartRows),
        .Width(StripRowW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_write[slot] || ram_read[slot]),
        .we_i   (ram_write[slot]),
        .addr_i (ram_write[slot] ? beat_row_i : rd_row_i),
        .wdata_i(write_data),
        .rdata_o(rd_data_o[slot])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_no_read_of_filling_strip, (ram_write & ram_read) == '0, clk_i, rst_ni)
  `MME_ASSERT(a_beat_row,
              !(beat_lane_i[0].valid || beat_lane_i[1].valid) || (beat_row_i < PartRowW'(PartRows)),
              clk_i, rst_ni)
  `MME_ASSERT(a_read_row, !rd_valid_i || (rd_row_i < PartRowW'(PartRows)), clk_i, rst_ni)
  `MME_ASSERT(a_claim_free, !claim_valid_i || ((claim_mask_i & ~free_now) == '0), clk_i, rst_ni)
  `MME_ASSERT(a_no_invalidate_busy, !invalidate_i || !busy_o, clk_i, rst_ni)
  `MME_ASSERT(a_ahead_bound, ahead_q < 4'd8, clk_i, rst_ni)

endmodule
