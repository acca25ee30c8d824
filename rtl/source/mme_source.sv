// ============================================================================
// mme_source.sv : superblock fetch into source slots
// ============================================================================

`include "mme_assert.svh"

module mme_source
  import mme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // token chain
    input  logic      in_tok_valid_i,
    output logic      in_tok_ready_o,
    input  sb_token_t in_tok_i,
    output logic      out_tok_valid_o,
    input  logic      out_tok_ready_i,
    output sb_token_t out_tok_o,
    input  logic      kill_valid_i,
    input  kill_t     kill_i,

    // SB fetch client
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output axi_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    input  axi_rd_rsp_t rd_rsp_i,

    // averaged writeback client
    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output axi_wr_req_t wr_req_o,
    output logic        wr_dat_valid_o,
    input  logic        wr_dat_ready_i,
    output axi_wr_dat_t wr_dat_o,
    input  logic        wr_rsp_valid_i,
    input  axi_wr_rsp_t wr_rsp_i,

    // averaged SB port (coarse search)
    input  logic        avg_rd_valid_i,
    input  avg_rd_req_t avg_rd_i,
    output avg_row_t    avg_rd_data_o,

    // row ports (integer refinement, fractional search)
    input  logic         src_a_rd_valid_i,
    input  src_rd_req_t  src_a_rd_i,
    output source_rows_t src_a_rd_data_o,
    input  logic         src_b_rd_valid_i,
    input  src_rd_req_t  src_b_rd_i,
    output source_rows_t src_b_rd_data_o,

    // slot release
    input logic                   slot_free_valid_i,
    input logic [SourceSlotW-1:0] slot_free_i
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned NumTags = 1 << AxiTagW;
  localparam int unsigned OpenW = 8;

  typedef enum logic [2:0] {
    GenIdle,
    GenGeometry,
    GenAddress,
    GenClear,
    GenIssue
  } gen_state_e;

  typedef struct packed {
    logic [SourceSlotW-1:0] slot;
    logic [5:0]             row;
    logic [1:0]             segment;
  } tag_entry_t;

  // ==========================================================================
  // Token queue
  // ==========================================================================

  sb_token_t [    QueueDepth-1:0] entry_q;
  logic      [    QueueDepth-1:0] gen_done_q;
  logic      [    QueueDepth-1:0] avg_done_q;
  logic      [     QueuePtrW-1:0] head_q;
  logic      [     QueuePtrW-1:0] tail_q;
  logic      [     QueuePtrW-1:0] gen_ptr_q;
  logic      [     QueuePtrW-1:0] avg_ptr_q;
  logic      [       QueuePtrW:0] count_q;
  logic      [       QueuePtrW:0] gen_pending_q;
  logic      [       QueuePtrW:0] avg_pending_q;

  logic      [NumSourceSlots-1:0] slot_busy_q;
  logic      [   SourceSlotW-1:0] free_slot;
  logic                           slot_available;
  logic                           needs_slot;
  logic                           push;
  sb_token_t                      in_token;
  logic                           pop;

  always_comb begin
    free_slot      = '0;
    slot_available = 1'b0;
    for (int slot = NumSourceSlots - 1; slot >= 0; slot--) begin
      if (!slot_busy_q[slot]) begin
        free_slot      = SourceSlotW'(slot);
        slot_available = 1'b1;
      end
    end
  end

  // every SB token takes a slot, because fractional search frees one per SB
  assign needs_slot = (in_tok_i.kind == TokSb);
  assign in_tok_ready_o = (count_q != (QueuePtrW+1)'(QueueDepth)) && (!needs_slot || slot_available);
  assign push = in_tok_valid_i && in_tok_ready_o;

  // The reference cache re-codes only the token it still holds, so a token
  // pushed in the cycle of a kill takes that kill here.
  always_comb begin
    in_token = in_tok_i;
    if (kill_valid_i && kill_hits(kill_i, in_tok_i.job.session, in_tok_i.job.job_seq)) begin
      in_token.kill = 1'b1;
      if (in_tok_i.kind == TokJobEnd) begin
        in_token.status = killed_status(in_tok_i.status, in_tok_i.job.job_seq, kill_i);
      end
    end
  end

  // ==========================================================================
  // Fetch generator
  // ==========================================================================

  gen_state_e                                 gen_state_q;
  sb_token_t                                  gen_token;
  logic                                       gen_killed;
  logic       [               6:0]            gen_cols_q;
  logic       [               6:0]            gen_rows_q;
  logic       [               2:0]            gen_row_beats_q;
  logic       [               5:0]            gen_row_q;
  logic                                       gen_second_q;
  logic       [               3:0]            gen_clear_q;
  logic       [      AxiAddrW-1:0]            gen_row_address_q;
  logic       [SbRowW+StrideW-1:0]            gen_offset_q;

  logic       [       NumTags-1:0]            tag_busy_q;
  logic       [       AxiTagW-1:0]            free_tag;
  logic                                       tag_available;
  tag_entry_t                                 tag_table_q       [NumTags];
  logic       [               1:0]            tag_beat_q        [NumTags];

  logic       [NumSourceSlots-1:0][      6:0] slot_cols_q;
  logic       [NumSourceSlots-1:0]            slot_bd10_q;
  logic       [NumSourceSlots-1:0][OpenW-1:0] slot_open_q;

  assign gen_token = entry_q[gen_ptr_q];
  // verilog_format: off
  assign gen_killed = gen_token.kill ||
                      (kill_valid_i && kill_i.session == gen_token.job.session &&
                       seq_in_range(gen_token.job.job_seq, kill_i.seq_first, kill_i.seq_last));
  // verilog_format: on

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

  // burst shape of the current row, split at a 4 KiB boundary
  logic [         7:0] beats_to_page;
  logic [         2:0] first_beats;
  logic [         2:0] burst_beats;
  logic [AxiAddrW-1:0] burst_address;
  logic [         1:0] burst_segment;
  logic                row_split;

  assign beats_to_page = 8'((13'h1000 - {1'b0, gen_row_address_q[11:0]}) >> 5);
  assign first_beats = (beats_to_page < 8'(gen_row_beats_q)) ? beats_to_page[2:0] : gen_row_beats_q;
  assign row_split = (first_beats != gen_row_beats_q);
  assign burst_beats = gen_second_q ? (gen_row_beats_q - first_beats) : first_beats;
  assign burst_address = gen_second_q ? gen_row_address_q + AxiAddrW'({first_beats, 5'd0})
                                      : gen_row_address_q;
  assign burst_segment = gen_second_q ? (gen_token.job.bd10 ? first_beats[1:0] : {first_beats[0], 1'b0})
                                      : 2'd0;

  // request register, so a waiting request never changes
  logic        req_valid_q;
  axi_rd_req_t req_q;

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o       = req_q;

  logic            issue;
  logic            row_last;
  logic [DimW-1:0] cols_left;
  logic [DimW-1:0] rows_left;
  logic [     7:0] row_bytes;

  assign issue     = (gen_state_q == GenIssue) && !gen_killed && tag_available
                     && (!req_valid_q || rd_req_ready_i);
  assign row_last = (7'(gen_row_q) == gen_rows_q - 7'd1);
  assign cols_left = gen_token.job.width - DimW'({gen_token.sb_x, 6'd0});
  assign rows_left = gen_token.job.height - DimW'({gen_token.sb_y, 6'd0});
  assign row_bytes = gen_token.job.bd10 ? {gen_cols_q, 1'b0} : {1'b0, gen_cols_q};

  logic gen_finish;
  logic clear_write;
  assign gen_finish = (gen_state_q == GenIssue)
                      && (gen_killed || (issue && row_last && (gen_second_q || !row_split)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (issue) begin
      req_valid_q   <= 1'b1;
      req_q.addr    <= burst_address;
      req_q.len     <= AxiLenW'(burst_beats - 3'd1);
      req_q.session <= gen_token.job.session;
      req_q.job_seq <= gen_token.job.job_seq;
      req_q.tag     <= free_tag;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_state_q       <= GenIdle;
      gen_cols_q        <= '0;
      gen_rows_q        <= '0;
      gen_row_beats_q   <= '0;
      gen_row_q         <= '0;
      gen_second_q      <= 1'b0;
      gen_clear_q       <= '0;
      gen_row_address_q <= '0;
      gen_offset_q      <= '0;
    end else begin
      unique case (gen_state_q)
        GenIdle: begin
          if (gen_pending_q != '0) begin
            if (gen_token.kind == TokSb && !gen_killed) begin
              gen_state_q <= GenGeometry;
            end
          end
        end
        GenGeometry: begin
          gen_state_q <= GenAddress;
          gen_cols_q <= (cols_left > DimW'(64)) ? 7'd64 : 7'(cols_left);
          gen_rows_q <= (rows_left > DimW'(64)) ? 7'd64 : 7'(rows_left);
          gen_offset_q <= (SbRowW+StrideW)'(gen_token.sb_y) * (SbRowW+StrideW)'(gen_token.job.src_stride);
        end
        GenAddress: begin
          gen_row_beats_q <= 3'((row_bytes + 8'd31) >> 5);
          gen_row_address_q <= gen_token.job.src_addr + (AxiAddrW'(gen_offset_q) << 6)
                               + (gen_token.job.bd10 ? AxiAddrW'({gen_token.sb_x, 7'd0})
                                                     : AxiAddrW'({gen_token.sb_x, 6'd0}));
          gen_row_q <= '0;
          gen_second_q <= 1'b0;
          gen_clear_q <= '0;
          gen_state_q <= (gen_cols_q != 7'd64 || gen_rows_q != 7'd64) ? GenClear : GenIssue;
        end
        GenClear: begin
          if (clear_write) begin
            gen_clear_q <= gen_clear_q + 4'd1;
            if (gen_clear_q == 4'd15) begin
              gen_state_q <= GenIssue;
            end
          end
        end
        GenIssue: begin
          if (gen_finish) begin
            gen_state_q <= GenIdle;
          end else if (issue) begin
            if (row_split && !gen_second_q) begin
              gen_second_q <= 1'b1;
            end else begin
              gen_second_q      <= 1'b0;
              gen_row_q         <= gen_row_q + 6'd1;
              gen_row_address_q <= gen_row_address_q + AxiAddrW'(gen_token.job.src_stride);
            end
          end
        end
        default: gen_state_q <= GenIdle;
      endcase
    end
  end

  // the generator leaves an entry it has finished or has no work for
  logic gen_advance;
  assign gen_advance = (gen_pending_q != '0)
                       && (((gen_state_q == GenIdle) && (gen_token.kind != TokSb || gen_killed))
                           || gen_finish);

  // ==========================================================================
  // Read data into the slots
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

  // A clear shares the bank write ports with the beats of the previous SB,
  // which still arrive, so it waits for a cycle without a beat.
  assign clear_write = (gen_state_q == GenClear) && !rsp_valid_q;

  tag_entry_t          rsp_entry;
  logic          [1:0] rsp_beat;
  logic          [1:0] rsp_segment;
  logic                rsp_bd10;
  logic          [6:0] rsp_cols;
  logic          [3:0] write_segments;
  sample_row64_t       write_row;

  assign rsp_entry = tag_table_q[rsp_q.tag];
  assign rsp_beat = tag_beat_q[rsp_q.tag];
  assign rsp_bd10 = slot_bd10_q[rsp_entry.slot];
  assign rsp_cols = slot_cols_q[rsp_entry.slot];
  assign rsp_segment = rsp_bd10 ? rsp_entry.segment + rsp_beat : rsp_entry.segment + {rsp_beat[0], 1'b0};

  // samples right of the frame are stored as zero
  always_comb begin
    write_segments = '0;
    write_row      = '0;
    if (rsp_bd10) begin
      write_segments[rsp_segment] = 1'b1;
      for (int column = 0; column < SbSize; column++) begin
        write_row[column] = ({1'b0, rsp_segment, 4'(column % 16)} < rsp_cols)
                            ? rsp_q.data[16*(column%16)+:SampleW] : '0;
      end
    end else begin
      write_segments[rsp_segment]      = 1'b1;
      write_segments[rsp_segment+2'd1] = 1'b1;
      for (int column = 0; column < SbSize; column++) begin
        write_row[column] = ({1'b0, rsp_segment[1], 5'(column % 32)} < rsp_cols)
                            ? SampleW'(rsp_q.data[8*(column%32)+:8]) : '0;
      end
    end
  end

  // ==========================================================================
  // Slot and tag bookkeeping
  // ==========================================================================

  logic burst_done;
  assign burst_done = rsp_valid_q && rsp_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q  <= '0;
      slot_busy_q <= '0;
      slot_cols_q <= '0;
      slot_bd10_q <= '0;
      slot_open_q <= '0;
      for (int tag = 0; tag < NumTags; tag++) begin
        tag_table_q[tag] <= '0;
        tag_beat_q[tag]  <= '0;
      end
    end else begin
      if (issue) begin
        tag_busy_q[free_tag] <= 1'b1;
        tag_table_q[free_tag] <= '{
            slot: gen_token.src_slot,
            row: gen_row_q,
            segment: burst_segment
        };
        tag_beat_q[free_tag] <= '0;
      end
      if (rsp_valid_q) begin
        tag_beat_q[rsp_q.tag] <= rsp_beat + 2'd1;
      end
      if (burst_done) begin
        tag_busy_q[rsp_q.tag] <= 1'b0;
      end

      for (int slot = 0; slot < NumSourceSlots; slot++) begin
        slot_open_q[slot] <= slot_open_q[slot]
                             + OpenW'(issue && gen_token.src_slot == SourceSlotW'(slot))
                             - OpenW'(burst_done && rsp_entry.slot == SourceSlotW'(slot));
      end
      if (gen_state_q == GenGeometry) begin
        slot_bd10_q[gen_token.src_slot] <= gen_token.job.bd10;
      end
      if (gen_state_q == GenAddress) begin
        slot_cols_q[gen_token.src_slot] <= gen_cols_q;
      end

      if (push && needs_slot) begin
        slot_busy_q[free_slot] <= 1'b1;
      end
      if (slot_free_valid_i) begin
        slot_busy_q[slot_free_i] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic         avg_rd_valid;
  src_rd_req_t  avg_rd_req;
  source_rows_t avg_rd_data;

  mme_source_store u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_valid_i     (rsp_valid_q),
      .wr_slot_i      (rsp_entry.slot),
      .wr_row_i       (rsp_entry.row),
      .wr_segment_en_i(write_segments),
      .wr_data_i      (write_row),
      .clear_valid_i  (clear_write),
      .clear_slot_i   (gen_token.src_slot),
      .clear_address_i(gen_clear_q),
      .rd_valid_i     ({avg_rd_valid, src_b_rd_valid_i, src_a_rd_valid_i}),
      .rd_req_i       ({avg_rd_req, src_b_rd_i, src_a_rd_i}),
      .rd_data_o      ({avg_rd_data, src_b_rd_data_o, src_a_rd_data_o})
  );

  // ==========================================================================
  // Averaging
  // ==========================================================================

  sb_token_t                   avg_token;
  logic                        avg_ready;
  logic                        avg_start;
  logic                        avg_busy;
  logic                        avg_done;
  logic                        avg_advance;
  logic                        avg_write;
  logic      [SourceSlotW+3:0] avg_write_address;
  avg_row_t                    avg_write_data;

  logic                        avg_started_q;

  assign avg_token = entry_q[avg_ptr_q];

  // an SB is averaged once its generator is done and its reads are back
  assign avg_ready = (avg_pending_q != '0) && gen_done_q[avg_ptr_q]
                     && (avg_token.kind != TokSb || slot_open_q[avg_token.src_slot] == '0);
  assign avg_start = avg_ready && !avg_busy && avg_token.kind == TokSb && !avg_token.kill;
  assign avg_advance = (avg_ready && !avg_busy && (avg_token.kind != TokSb || avg_token.kill)) || avg_done;

  // Averaging shares a storage copy with the src_b port and reads only in
  // cycles that src_b leaves free. Fractional search reads two cycles in four.
  mme_source_avg u_avg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (avg_start && !avg_started_q),
      .start_slot_i  (avg_token.src_slot),
      .start_job_i   (avg_token.job),
      .start_sb_x_i  (avg_token.sb_x),
      .start_sb_y_i  (avg_token.sb_y),
      .busy_o        (avg_busy),
      .done_o        (avg_done),
      .rd_grant_i    (!src_b_rd_valid_i),
      .rd_valid_o    (avg_rd_valid),
      .rd_req_o      (avg_rd_req),
      .rd_data_i     (avg_rd_data),
      .avg_write_o   (avg_write),
      .avg_address_o (avg_write_address),
      .avg_data_o    (avg_write_data),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o      (wr_req_o),
      .wr_dat_valid_o(wr_dat_valid_o),
      .wr_dat_ready_i(wr_dat_ready_i),
      .wr_dat_o      (wr_dat_o),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_i      (wr_rsp_i)
  );

  // the averager is started once per entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_started_q <= 1'b0;
    end else if (avg_advance) begin
      avg_started_q <= 1'b0;
    end else if (avg_start) begin
      avg_started_q <= 1'b1;
    end
  end

  // averaged SB port
  logic [SourceSlotW+3:0] avg_read_address_q;
  logic                   avg_read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_read_valid_q   <= 1'b0;
      avg_read_address_q <= '0;
    end else begin
      avg_read_valid_q <= avg_rd_valid_i;
      if (avg_rd_valid_i) begin
        avg_read_address_q <= {avg_rd_i.slot, avg_rd_i.row};
      end
    end
  end

  mme_ram_1r1w #(
      .Depth(NumSourceSlots * 16),
      .Width($bits(avg_row_t))
  ) u_avg_ram (
      .clk_i  (clk_i),
      .we_i   (avg_write),
      .waddr_i(avg_write_address),
      .wdata_i(avg_write_data),
      .re_i   (avg_read_valid_q),
      .raddr_i(avg_read_address_q),
      .rdata_o(avg_rd_data_o)
  );

  // ==========================================================================
  // Queue state
  // ==========================================================================

  sb_token_t head_token;
  logic      head_ready;

  assign head_token = entry_q[head_q];
  assign head_ready = (count_q != '0) && (avg_pending_q != count_q || avg_ptr_q != head_q)
                      && gen_done_q[head_q] && avg_done_q[head_q];

  assign out_tok_valid_o = head_ready;
  assign out_tok_o = head_token;
  assign pop = out_tok_valid_o && out_tok_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q       <= '0;
      gen_done_q    <= '0;
      avg_done_q    <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      gen_ptr_q     <= '0;
      avg_ptr_q     <= '0;
      count_q       <= '0;
      gen_pending_q <= '0;
      avg_pending_q <= '0;
    end else begin
      // kill broadcast
      if (kill_valid_i) begin
        for (int entry = 0; entry < QueueDepth; entry++) begin
          // verilog_format: off
          if (entry_q[entry].job.session == kill_i.session &&
              seq_in_range(entry_q[entry].job.job_seq, kill_i.seq_first, kill_i.seq_last)) begin
          // verilog_format: on
            entry_q[entry].kill <= 1'b1;
            if (entry_q[entry].kind == TokJobEnd) begin
              entry_q[entry].status <=
                  killed_status(entry_q[entry].status, entry_q[entry].job.job_seq, kill_i);
            end
          end
        end
      end

      if (push) begin
        entry_q[tail_q]          <= in_token;
        entry_q[tail_q].src_slot <= needs_slot ? free_slot : '0;
        gen_done_q[tail_q]       <= 1'b0;
        avg_done_q[tail_q]       <= 1'b0;
        tail_q                   <= tail_q + QueuePtrW'(1);
      end
      if (gen_advance) begin
        gen_done_q[gen_ptr_q] <= 1'b1;
        gen_ptr_q             <= gen_ptr_q + QueuePtrW'(1);
      end
      if (avg_advance) begin
        avg_done_q[avg_ptr_q] <= 1'b1;
        avg_ptr_q             <= avg_ptr_q + QueuePtrW'(1);
      end
      if (pop) begin
        head_q <= head_q + QueuePtrW'(1);
      end
      count_q <= count_q + (QueuePtrW + 1)'(push) - (QueuePtrW + 1)'(pop);
      gen_pending_q <= gen_pending_q + (QueuePtrW + 1)'(push) - (QueuePtrW + 1)'(gen_advance);
      avg_pending_q <= avg_pending_q + (QueuePtrW+1)'(gen_advance) - (QueuePtrW+1)'(avg_advance);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT_HANDSHAKE(a_out_tok, out_tok_valid_o, out_tok_ready_i, out_tok_o.job.job_seq, clk_i,
                        rst_ni)
  `MME_ASSERT_HANDSHAKE(a_rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `MME_ASSERT(a_rsp_tag_busy, rsp_valid_q |-> tag_busy_q[rsp_q.tag], clk_i, rst_ni)
  `MME_ASSERT(a_free_busy_slot, slot_free_valid_i |-> slot_busy_q[slot_free_i], clk_i, rst_ni)
  `MME_ASSERT(a_burst_len, rd_req_valid_o |-> rd_req_o.len < AxiLenW'(4), clk_i, rst_ni)
  `MME_ASSERT(
      a_no_page_cross,
      rd_req_valid_o |-> ((18'(rd_req_o.addr[11:0]) + 18'({rd_req_o.len, 5'd0})) < 18'h1000),
      clk_i, rst_ni)
  `MME_ASSERT(a_pointer_order, avg_pending_q + gen_pending_q <= count_q, clk_i, rst_ni)

  logic unused;
  assign unused = ^{rsp_q.err, cols_left[DimW-1:7], rows_left[DimW-1:7], avg_rd_data[PortRows-1:0]};

endmodule
