// ============================================================================
// mme_refcache_fill.sv : window fill engine and read client
// ============================================================================

`include "mme_assert.svh"

module mme_refcache_fill
  import mme_pkg::*;
  import mme_refcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                           item_valid_i,
    output logic                           item_ready_o,
    input  fill_item_t                     item_i,
    input  logic                           kill_valid_i,
    input  kill_t                          kill_i,
    output logic       [NumPartitions-1:0] items_busy_o,

    output logic        [NumPartitions-1:0]                 check_valid_o,
    output part_check_t                                     check_o,
    input  logic        [NumPartitions-1:0][RingStrips-1:0] todo_i,
    input  logic        [NumPartitions-1:0][RingStrips-1:0] free_i,
    output logic        [NumPartitions-1:0]                 claim_valid_o,
    output logic        [   RingStrips-1:0]                 claim_mask_o,
    output logic        [NumPartitions-1:0]                 issue_valid_o,
    output logic        [   RingStrips-1:0]                 issue_mask_o,
    output logic        [NumPartitions-1:0]                 filled_valid_o,
    output logic        [   RingStrips-1:0]                 filled_mask_o,

    output logic       [NumPartitions-1:0] beat_valid_o,
    output logic                           beat_write_o,
    output logic       [     PartRowW-1:0] beat_row_o,
    output beat_lane_t [              1:0] beat_lane_o,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output axi_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    input  axi_rd_rsp_t rd_rsp_i
);

  localparam int unsigned QueuePtrW = $clog2(FillQueueSize);
  localparam int unsigned BeatCntW = 4;
  localparam int unsigned UnitCntW = 5;
  localparam int unsigned RowOffsetW = LastRowW + StrideW;

  // ==========================================================================
  // Item queue
  // ==========================================================================

  // Entries sit in flops because every one of them takes the kill broadcast.
  fill_item_t                     queue_q      [FillQueueSize];
  logic       [FillQueueSize-1:0] queue_kill_q;
  logic       [    QueuePtrW-1:0] head_q;
  logic       [    QueuePtrW-1:0] tail_q;
  logic       [      QueuePtrW:0] count_q;
  logic                           push;
  logic                           pop;
  fill_item_t                     head_item;
  logic                           head_kill;

  assign item_ready_o = (count_q != (QueuePtrW + 1)'(FillQueueSize));
  assign push         = item_valid_i && item_ready_o;
  assign head_item    = queue_q[head_q];
  assign head_kill    = queue_kill_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      queue_kill_q <= '0;
    end else begin
      for (int entry = 0; entry < FillQueueSize; entry++) begin
        if (job_killed(queue_q[entry].job, kill_valid_i, kill_i)) begin
          queue_kill_q[entry] <= 1'b1;
        end
      end
      if (push) begin
        tail_q               <= tail_q + QueuePtrW'(1);
        queue_kill_q[tail_q] <= job_killed(item_i.job, kill_valid_i, kill_i);
      end
      if (pop) begin
        head_q <= head_q + QueuePtrW'(1);
      end
      count_q <= count_q + (QueuePtrW + 1)'(push) - (QueuePtrW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= item_i;
    end
  end

  // ==========================================================================
  // Item engine
  // ==========================================================================

  typedef enum logic [2:0] {
    FillIdle,
    FillPrep,
    FillBase,
    FillSelect,
    FillClaim,
    FillIssue
  } fill_state_e;

  fill_state_e                  state_q;
  fill_item_t                   active_q;
  logic                         active_kill_q;
  logic        [    StripW-1:0] first_strip_q;
  logic        [ WinStrips-1:0] todo_q;
  logic        [RingStrips-1:0] run_slots_q;
  logic        [ RingSlotW-1:0] run_first_q;
  logic        [ RingSlotW-1:0] run_last_q;
  logic        [  PartRowW-1:0] rel_first_q;
  logic        [ RowCountW-1:0] row_count_q;
  logic        [RowOffsetW-1:0] row_offset_q;
  logic        [  AxiAddrW-1:0] row_base_q;

  logic        [    StripW-1:0] strip_lo_q;
  logic        [    StripW-1:0] strip_hi_q;
  logic        [    StripW-1:0] unit_first_q;
  logic        [  UnitCntW-1:0] unit_total_q;
  logic        [    StripW-1:0] unit_q;
  logic        [  UnitCntW-1:0] units_left_q;
  logic        [  PartRowW-1:0] row_q;
  logic        [ RowCountW-1:0] rows_left_q;
  logic        [  AxiAddrW-1:0] addr_q;
  logic        [  AxiAddrW-1:0] next_row_addr_q;

  logic                         retire;
  logic                         active_killed;

  assign active_killed = active_kill_q || job_killed(active_q.job, kill_valid_i, kill_i);

  // item geometry
  coord_t                base_row;
  coord_t                last_wanted_row;
  logic   [LastRowW-1:0] row_first;
  logic   [LastRowW-1:0] row_last;

  assign base_row = window_base(active_q.sb_y);
  assign last_wanted_row = base_row + coord_t'(PartRows - 1);
  assign row_first = base_row[FrameCoordW-1] ? '0 : LastRowW'(base_row);
  assign row_last        = (last_wanted_row > coord_t'({2'b00, active_q.last_row})) ?
                           active_q.last_row : LastRowW'(last_wanted_row);

  // run selection in window order
  logic [RingStrips-1:0] free_slots;
  logic [ WinStrips-1:0] free_window;
  logic [ WinStrips-1:0] candidates;
  logic [ WinStrips-1:0] run_carry;
  logic [ WinStrips-1:0] run;
  logic [ RingSlotW-1:0] run_first;
  logic [ RingSlotW-1:0] run_last;
  logic [RingStrips-1:0] todo_slots;
  logic [ WinStrips-1:0] todo_window;

  assign free_slots = free_i[active_q.partition];
  assign todo_slots = todo_i[active_q.partition];

  always_comb begin
    for (int index = 0; index < WinStrips; index++) begin
      free_window[index] = free_slots[RingSlotW'(index)+first_strip_q[RingSlotW-1:0]];
      todo_window[index] = todo_slots[RingSlotW'(index)+first_strip_q[RingSlotW-1:0]];
    end
  end

  // the lowest run of set bits: adding its lowest bit clears it
  assign candidates = todo_q & free_window;
  assign run_carry  = candidates + (candidates & (~candidates + WinStrips'(1)));
  assign run        = candidates & ~run_carry;

  always_comb begin
    run_first = '0;
    run_last  = '0;
    for (int index = WinStrips - 1; index >= 0; index--) begin
      if (run[index]) run_first = RingSlotW'(index);
    end
    for (int index = 0; index < WinStrips; index++) begin
      if (run[index]) run_last = RingSlotW'(index);
    end
  end

  // run strips and beat units
  logic [StripW-1:0] run_strip_first;
  logic [StripW-1:0] run_strip_last;
  logic [StripW-1:0] unit_first;
  logic [StripW-1:0] unit_last;

  assign run_strip_first = first_strip_q[StripW-1:0] + StripW'(run_first_q);
  assign run_strip_last  = first_strip_q[StripW-1:0] + StripW'(run_last_q);
  assign unit_first      = active_q.bd10 ? run_strip_first : {1'b0, run_strip_first[StripW-1:1]};
  assign unit_last       = active_q.bd10 ? run_strip_last : {1'b0, run_strip_last[StripW-1:1]};

  // next burst: the rest of the row, cut at the 4 KiB boundary
  logic [           7:0] beats_to_page;
  logic [  UnitCntW-1:0] burst_beats;
  logic                  row_end;
  logic [      StripW:0] burst_strip_lo;
  logic [      StripW:0] burst_strip_hi;
  logic [RingStrips-1:0] burst_slots;

  assign beats_to_page = 8'd128 - {1'b0, addr_q[11:5]};
  assign burst_beats   = ({3'b0, units_left_q} > beats_to_page) ? UnitCntW'(beats_to_page) :
                                                                  units_left_q;
  assign row_end = (burst_beats == units_left_q);

  always_comb begin
    logic [StripW:0] unit_end;
    unit_end = {1'b0, unit_q} + (StripW + 1)'(burst_beats) - (StripW + 1)'(1);
    if (active_q.bd10) begin
      burst_strip_lo = {1'b0, unit_q};
      burst_strip_hi = unit_end;
    end else begin
      burst_strip_lo = {unit_q, 1'b0};
      burst_strip_hi = {unit_end[StripW-1:0], 1'b1};
      if (burst_strip_lo < {1'b0, strip_lo_q}) burst_strip_lo = {1'b0, strip_lo_q};
      if (burst_strip_hi > {1'b0, strip_hi_q}) burst_strip_hi = {1'b0, strip_hi_q};
    end
    burst_slots =
        ring_range(burst_strip_lo[RingSlotW-1:0], RingSlotW'(burst_strip_hi - burst_strip_lo));
  end

  // tag pool
  logic [NumFillTags-1:0] tag_busy_q;
  logic                   tag_free;
  logic [    AxiTagW-1:0] tag_pick;

  always_comb begin
    tag_free = 1'b0;
    tag_pick = '0;
    for (int tag = NumFillTags - 1; tag >= 0; tag--) begin
      if (!tag_busy_q[tag]) begin
        tag_free = 1'b1;
        tag_pick = AxiTagW'(tag);
      end
    end
  end

  logic load_burst;
  logic last_burst;

  assign load_burst = (state_q == FillIssue) && !active_killed && tag_free &&
                      (!rd_req_valid_o || rd_req_ready_i);
  assign last_burst = load_burst && row_end && (rows_left_q == RowCountW'(1));

  always_comb begin
    retire = 1'b0;
    pop    = 1'b0;
    unique case (state_q)
      FillIdle:   pop    = (count_q != '0);
      FillSelect: retire = active_killed || (todo_q == '0);
      FillIssue:  retire = active_killed;
      default:    retire = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= FillIdle;
      active_q        <= '0;
      active_kill_q   <= 1'b0;
      first_strip_q   <= '0;
      todo_q          <= '0;
      run_first_q     <= '0;
      run_last_q      <= '0;
      rel_first_q     <= '0;
      row_count_q     <= '0;
      row_offset_q    <= '0;
      row_base_q      <= '0;
      strip_lo_q      <= '0;
      strip_hi_q      <= '0;
      unit_first_q    <= '0;
      unit_total_q    <= '0;
      unit_q          <= '0;
      units_left_q    <= '0;
      row_q           <= '0;
      rows_left_q     <= '0;
      addr_q          <= '0;
      next_row_addr_q <= '0;
    end else begin
      active_kill_q <= active_killed;
      unique case (state_q)
        FillIdle: begin
          if (pop && !head_kill) begin
            active_q      <= head_item;
            active_kill_q <= head_kill || job_killed(head_item.job, kill_valid_i, kill_i);
            first_strip_q <= StripW'(window_first(head_item.sb_x));
            state_q       <= FillPrep;
          end
        end

        // tag check and first fetched row
        FillPrep: begin
          todo_q       <= todo_window;
          rel_first_q  <= PartRowW'(coord_t'({2'b00, row_first}) - base_row);
          row_count_q  <= RowCountW'(row_last - row_first + LastRowW'(1));
          row_offset_q <= row_first * active_q.ref_stride;
          state_q      <= FillBase;
        end

        FillBase: begin
          row_base_q <= active_q.ref_addr + AxiAddrW'(row_offset_q);
          state_q    <= FillSelect;
        end

        FillSelect: begin
          if (retire) begin
            state_q <= FillIdle;
          end else if (candidates != '0) begin
            run_first_q <= run_first;
            run_last_q  <= run_last;
            todo_q      <= todo_q & ~run;
            state_q     <= FillClaim;
          end
        end

        FillClaim: begin
          strip_lo_q <= run_strip_first;
          strip_hi_q <= run_strip_last;
          unit_first_q <= unit_first;
          unit_total_q <= UnitCntW'(unit_last - unit_first + StripW'(1));
          unit_q <= unit_first;
          units_left_q <= UnitCntW'(unit_last - unit_first + StripW'(1));
          row_q <= rel_first_q;
          rows_left_q <= row_count_q;
          addr_q <= row_base_q + AxiAddrW'({unit_first, 5'b0});
          next_row_addr_q <= row_base_q + AxiAddrW'({unit_first, 5'b0}) +
                             AxiAddrW'(active_q.ref_stride);
          state_q <= FillIssue;
        end

        FillIssue: begin
          if (retire) begin
            state_q <= FillIdle;
          end else if (load_burst) begin
            if (!row_end) begin
              addr_q       <= {addr_q[AxiAddrW-1:12] + (AxiAddrW - 12)'(1), 12'b0};
              unit_q       <= unit_q + StripW'(burst_beats);
              units_left_q <= units_left_q - burst_beats;
            end else if (rows_left_q == RowCountW'(1)) begin
              state_q <= FillSelect;
            end else begin
              addr_q          <= next_row_addr_q;
              next_row_addr_q <= next_row_addr_q + AxiAddrW'(active_q.ref_stride);
              unit_q          <= unit_first_q;
              units_left_q    <= unit_total_q;
              row_q           <= row_q + PartRowW'(1);
              rows_left_q     <= rows_left_q - RowCountW'(1);
            end
          end
        end

        default: state_q <= FillIdle;
      endcase
    end
  end

  // slots of the run in ring order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_slots_q <= '0;
    end else if (state_q == FillSelect) begin
      for (int slot = 0; slot < RingStrips; slot++) begin
        logic [RingSlotW-1:0] index;
        index = RingSlotW'(slot) - first_strip_q[RingSlotW-1:0];
        run_slots_q[slot] <= (index < RingSlotW'(WinStrips)) && run[index];
      end
    end
  end

  // items per partition, queued or active
  logic [NumPartitions-1:0][QueuePtrW+1:0] items_q;
  logic [   PartitionW-1:0]                retire_part;
  logic                                    retire_any;

  assign retire_any  = retire || (pop && head_kill);
  assign retire_part = retire ? active_q.partition : head_item.partition;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      items_q <= '0;
    end else begin
      for (int part = 0; part < NumPartitions; part++) begin
        items_q[part] <= items_q[part] +
                         (QueuePtrW + 2)'(push && (item_i.partition == PartitionW'(part))) -
                         (QueuePtrW + 2)'(retire_any && (retire_part == PartitionW'(part)));
      end
    end
  end

  always_comb begin
    for (int part = 0; part < NumPartitions; part++) begin
      items_busy_o[part] = (items_q[part] != '0);
    end
  end

  // ==========================================================================
  // Partition commands
  // ==========================================================================

  assign check_o.job      = active_q.job;
  assign check_o.sbn      = active_q.sbn;
  assign check_o.sb_x     = active_q.sb_x;
  assign check_o.sb_y     = active_q.sb_y;
  assign check_o.last_col = active_q.last_col;
  assign check_o.last_row = active_q.last_row;

  assign claim_mask_o     = run_slots_q;

  always_comb begin
    for (int part = 0; part < NumPartitions; part++) begin
      logic selected;
      selected            = (active_q.partition == PartitionW'(part));
      check_valid_o[part] = selected && (state_q == FillPrep) && !active_kill_q;
      claim_valid_o[part] = selected && (state_q == FillClaim);
    end
  end

  // Outstanding rows are counted a cycle after the burst is loaded, which is
  // still before its first beat can return. The filled mark waits with them,
  // so a strip never looks complete in between.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_o  <= '0;
      issue_mask_o   <= '0;
      filled_valid_o <= '0;
      filled_mask_o  <= '0;
    end else begin
      for (int part = 0; part < NumPartitions; part++) begin
        issue_valid_o[part]  <= load_burst && (active_q.partition == PartitionW'(part));
        filled_valid_o[part] <= last_burst && (active_q.partition == PartitionW'(part));
      end
      issue_mask_o  <= burst_slots;
      filled_mask_o <= run_slots_q;
    end
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================

  fill_tag_t tag_table_q[NumFillTags];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
      rd_req_o       <= '0;
    end else if (load_burst) begin
      rd_req_valid_o   <= 1'b1;
      rd_req_o.addr    <= addr_q;
      rd_req_o.len     <= AxiLenW'(burst_beats - UnitCntW'(1));
      rd_req_o.session <= active_q.job.session;
      rd_req_o.job_seq <= active_q.job.job_seq;
      rd_req_o.tag     <= tag_pick;
    end else if (rd_req_ready_i) begin
      rd_req_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_burst) begin
      tag_table_q[tag_pick].partition <= active_q.partition;
      tag_table_q[tag_pick].row       <= row_q;
      tag_table_q[tag_pick].unit_base <= unit_q;
      tag_table_q[tag_pick].strip_lo  <= strip_lo_q;
      tag_table_q[tag_pick].strip_hi  <= strip_hi_q;
      tag_table_q[tag_pick].bd10      <= active_q.bd10;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic       [BeatCntW-1:0] beat_count_q   [NumFillTags];
  fill_tag_t                 rsp_tag;
  logic       [  StripW-2:0] rsp_unit;
  logic       [  StripW-1:0] rsp_strip_even;
  logic       [  StripW-1:0] rsp_strip_odd;
  beat_lane_t [         1:0] rsp_lane;

  assign rsp_tag        = tag_table_q[rd_rsp_i.tag];
  assign rsp_unit       = rsp_tag.unit_base[StripW-2:0] + (StripW - 1)'(beat_count_q[rd_rsp_i.tag]);
  assign rsp_strip_even = {rsp_unit, 1'b0};
  assign rsp_strip_odd  = {rsp_unit, 1'b1};

  // 10-bit samples keep their low bits, 8-bit samples are widened
  always_comb begin
    rsp_lane = '0;
    if (rsp_tag.bd10) begin
      rsp_lane[0].valid = 1'b1;
      rsp_lane[0].slot  = rsp_unit[RingSlotW-1:0];
      for (int col = 0; col < StripCols; col++) begin
        rsp_lane[0].data[col] = StoreW'(rd_rsp_i.data[col*16+:SampleW]);
      end
    end else begin
      rsp_lane[0].valid = (rsp_strip_even >= rsp_tag.strip_lo) &&
                          (rsp_strip_even <= rsp_tag.strip_hi);
      rsp_lane[1].valid = (rsp_strip_odd >= rsp_tag.strip_lo) &&
                          (rsp_strip_odd <= rsp_tag.strip_hi);
      rsp_lane[0].slot = rsp_strip_even[RingSlotW-1:0];
      rsp_lane[1].slot = rsp_strip_odd[RingSlotW-1:0];
      for (int col = 0; col < StripCols; col++) begin
        rsp_lane[0].data[col] = StoreW'(rd_rsp_i.data[col*8+:8]);
        rsp_lane[1].data[col] = StoreW'(rd_rsp_i.data[(StripCols+col)*8+:8]);
      end
    end
  end

  logic [PartitionW-1:0] beat_part_q;
  logic                  beat_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_any_q   <= 1'b0;
      beat_part_q  <= '0;
      beat_write_o <= 1'b0;
      beat_row_o   <= '0;
      beat_lane_o  <= '0;
      tag_busy_q   <= '0;
      for (int tag = 0; tag < NumFillTags; tag++) begin
        beat_count_q[tag] <= '0;
      end
    end else begin
      beat_any_q <= rd_rsp_valid_i;
      if (rd_rsp_valid_i) begin
        beat_part_q <= rsp_tag.partition;
        beat_write_o <= (rd_rsp_i.err == ErrNone);
        beat_row_o <= rsp_tag.row;
        beat_lane_o <= rsp_lane;
        beat_count_q[rd_rsp_i.tag] <= rd_rsp_i.last ? '0 :
                                      beat_count_q[rd_rsp_i.tag] + BeatCntW'(1);
      end else begin
        beat_write_o <= 1'b0;
        beat_lane_o  <= '0;
      end
      for (int tag = 0; tag < NumFillTags; tag++) begin
        if (load_burst && (tag_pick == AxiTagW'(tag))) begin
          tag_busy_q[tag] <= 1'b1;
        end else if (rd_rsp_valid_i && rd_rsp_i.last && (rd_rsp_i.tag == AxiTagW'(tag))) begin
          tag_busy_q[tag] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int part = 0; part < NumPartitions; part++) begin
      beat_valid_o[part] = beat_any_q && (beat_part_q == PartitionW'(part));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT_HANDSHAKE(a_rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `MME_ASSERT(a_rsp_tag_busy, !rd_rsp_valid_i || tag_busy_q[rd_rsp_i.tag], clk_i, rst_ni)
  `MME_ASSERT(a_burst_len, !rd_req_valid_o || (rd_req_o.len < AxiLenW'(AxiMaxBeats)), clk_i, rst_ni)
  `MME_ASSERT(
      a_burst_page,
      !rd_req_valid_o || ({1'b0, rd_req_o.addr[11:0]} + {rd_req_o.len, 5'b0} + 13'd32 <= 13'd4096),
      clk_i, rst_ni)
  `MME_ASSERT(a_burst_aligned, !rd_req_valid_o || (rd_req_o.addr[4:0] == '0), clk_i, rst_ni)
  `MME_ASSERT(a_queue_bound, count_q <= (QueuePtrW + 1)'(FillQueueSize), clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_rd_req_valid_known, rd_req_valid_o, clk_i, rst_ni)

endmodule
