// ============================================================================
// mme_result_writer.sv : record buffer, write bursts and responses
// ============================================================================

`include "mme_assert.svh"

module mme_result_writer
  import mme_pkg::*;
  import mme_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // record fill from the token stage
    output logic                          fill_free_o,
    input  logic                          claim_i,
    input  logic           [SessionW-1:0] claim_session_i,
    input  logic           [ JobSeqW-1:0] claim_job_seq_i,
    input  logic           [AxiAddrW-1:0] claim_addr_i,
    input  record_header_t                claim_header_i,
    input  logic                          claim_rect_i,
    input  logic                          part_we_i,
    input  logic           [         5:0] part_beat_i,
    input  logic           [AxiDataW-1:0] part_data_i,
    input  logic                          fill_done_i,
    input  logic                          fill_keep_i,

    // completions
    input  logic     cpl_req_valid_i,
    output logic     cpl_req_ready_o,
    input  cpl_req_t cpl_req_i,

    // writes still open for one session
    input  logic [SessionW-1:0] pending_session_i,
    output logic                pending_o,

    // AXI port write client
    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output axi_wr_req_t wr_req_o,
    output logic        wr_dat_valid_o,
    input  logic        wr_dat_ready_i,
    output axi_wr_dat_t wr_dat_o,
    input  logic        wr_rsp_valid_i,
    input  axi_wr_rsp_t wr_rsp_i,

    // response events
    output logic                cpl_done_o,
    output logic [SessionW-1:0] cpl_session_o,
    output err_e                cpl_status_o,
    output logic [RingIdxW-1:0] cpl_desc_index_o,
    output logic                rec_err_o,
    output logic [SessionW-1:0] rec_err_session_o,
    output err_e                rec_err_code_o,
    output logic                rec_done_o
);

  localparam int unsigned NumTags = 16;
  localparam int unsigned TagIdxW = $clog2(NumTags);
  localparam int unsigned NumTrackers = 8;
  localparam int unsigned TrackerW = $clog2(NumTrackers);
  localparam int unsigned BeatW = 6;
  localparam int unsigned SlotBeats = 2 ** BeatW;
  localparam int unsigned BufDepth = NumRecSlots * SlotBeats;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned PageBeats = 4096 / AxiBeatBytes;
  localparam int unsigned PageBeatW = $clog2(PageBeats) + 1;

  typedef enum logic [1:0] {
    SlotFree,
    SlotFill,
    SlotQueued,
    SlotSend
  } slot_state_e;

  typedef enum logic [1:0] {
    GenIdle,
    GenCalc,
    GenReq
  } gen_state_e;

  typedef enum logic [1:0] {
    BeatBuffer,
    BeatHeader,
    BeatZero,
    BeatCpl
  } beat_kind_e;

  typedef struct packed {
    logic             is_cpl;
    logic             slot;
    logic             rect;
    logic [BeatW-1:0] first_beat;
    logic [4:0]       count;
    cpl_payload_t     payload;
  } burst_t;

  typedef struct packed {
    logic                valid;
    logic                is_cpl;
    logic [SessionW-1:0] session;
    logic [TrackerW-1:0] tracker;
    err_e                status;
    logic [RingIdxW-1:0] desc_index;
  } tag_entry_t;

  // A 44-beat record crossing a page has four bursts open at most.
  typedef struct packed {
    logic       busy;
    logic       issued;
    logic [2:0] open;
  } tracker_t;

  // ==========================================================================
  // Record slots
  // ==========================================================================

  slot_state_e                   slot_state_q     [NumRecSlots];
  logic           [SessionW-1:0] slot_session_q   [NumRecSlots];
  logic           [ JobSeqW-1:0] slot_job_seq_q   [NumRecSlots];
  logic           [AxiAddrW-1:0] slot_addr_q      [NumRecSlots];
  record_header_t                slot_header_q    [NumRecSlots];
  logic                          slot_rect_q      [NumRecSlots];
  logic                          fill_ptr_q;
  logic                          gen_ptr_q;
  logic                          slot_release;
  logic                          slot_release_idx;
  logic                          gen_take_record;

  assign fill_free_o = (slot_state_q[fill_ptr_q] == SlotFree);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumRecSlots; k++) begin
        slot_state_q[k]   <= SlotFree;
        slot_session_q[k] <= '0;
        slot_job_seq_q[k] <= '0;
        slot_addr_q[k]    <= '0;
        slot_header_q[k]  <= '0;
        slot_rect_q[k]    <= 1'b0;
      end
      fill_ptr_q <= 1'b0;
    end else begin
      if (claim_i) begin
        slot_state_q[fill_ptr_q]   <= SlotFill;
        slot_session_q[fill_ptr_q] <= claim_session_i;
        slot_job_seq_q[fill_ptr_q] <= claim_job_seq_i;
        slot_addr_q[fill_ptr_q]    <= claim_addr_i;
        slot_header_q[fill_ptr_q]  <= claim_header_i;
        slot_rect_q[fill_ptr_q]    <= claim_rect_i;
      end
      if (fill_done_i) begin
        slot_state_q[fill_ptr_q] <= fill_keep_i ? SlotQueued : SlotFree;
        if (fill_keep_i) begin
          fill_ptr_q <= ~fill_ptr_q;
        end
      end
      if (gen_take_record) begin
        slot_state_q[gen_ptr_q] <= SlotSend;
      end
      if (slot_release) begin
        slot_state_q[slot_release_idx] <= SlotFree;
      end
    end
  end

  // ==========================================================================
  // Record buffer
  // ==========================================================================

  logic                ram_re;
  logic [BufAddrW-1:0] ram_raddr;
  logic [AxiDataW-1:0] ram_rdata;

  mme_ram_1r1w #(
      .Depth(BufDepth),
      .Width(AxiDataW)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (part_we_i),
      .waddr_i({fill_ptr_q, part_beat_i}),
      .wdata_i(part_data_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Write tags and record trackers
  // ==========================================================================

  tag_entry_t                tags_q           [    NumTags];
  tracker_t                  trackers_q       [NumTrackers];
  logic                      tag_free_any;
  logic       [ TagIdxW-1:0] tag_free_idx;
  logic                      tracker_free_any;
  logic       [TrackerW-1:0] tracker_free_idx;

  always_comb begin
    tag_free_any = 1'b0;
    tag_free_idx = '0;
    for (int i = NumTags - 1; i >= 0; i--) begin
      if (!tags_q[i].valid) begin
        tag_free_any = 1'b1;
        tag_free_idx = TagIdxW'(i);
      end
    end
    tracker_free_any = 1'b0;
    tracker_free_idx = '0;
    for (int i = NumTrackers - 1; i >= 0; i--) begin
      if (!trackers_q[i].busy) begin
        tracker_free_any = 1'b1;
        tracker_free_idx = TrackerW'(i);
      end
    end
  end

  // ==========================================================================
  // Burst generator
  // ==========================================================================

  gen_state_e                   gen_q;
  logic                         gen_is_cpl_q;
  logic                         gen_slot_q;
  logic         [ AxiAddrW-1:0] gen_addr_q;
  logic                         gen_rect_q;
  logic         [    BeatW-1:0] gen_left_q;
  logic         [    BeatW-1:0] gen_base_q;
  logic         [          4:0] gen_len_q;
  logic         [ SessionW-1:0] gen_session_q;
  logic         [  JobSeqW-1:0] gen_job_seq_q;
  cpl_payload_t                 gen_payload_q;
  logic         [  TagIdxW-1:0] gen_tag_q;
  logic         [ TrackerW-1:0] gen_tracker_q;
  logic         [PageBeatW-1:0] page_left;
  logic         [          4:0] calc_len;
  logic                         burst_push;
  logic                         burst_room;
  burst_t                       burst_in;
  logic                         req_fire;

  assign gen_take_record = (gen_q == GenIdle) && slot_state_q[gen_ptr_q] == SlotQueued &&
                           tracker_free_any;
  assign cpl_req_ready_o = (gen_q == GenIdle) && !gen_take_record;

  // bursts stop at 16 beats and at every 4 KiB page
  assign page_left = PageBeatW'(PageBeats) - PageBeatW'(gen_addr_q[11:5]);
  always_comb begin
    calc_len = (gen_left_q > BeatW'(AxiMaxBeats)) ? 5'(AxiMaxBeats) : 5'(gen_left_q);
    if (PageBeatW'(calc_len) > page_left) begin
      calc_len = 5'(page_left);
    end
  end

  assign req_fire   = wr_req_valid_o && wr_req_ready_i;
  assign burst_push = req_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q         <= GenIdle;
      gen_ptr_q     <= 1'b0;
      gen_is_cpl_q  <= 1'b0;
      gen_slot_q    <= 1'b0;
      gen_addr_q    <= '0;
      gen_rect_q    <= 1'b0;
      gen_left_q    <= '0;
      gen_base_q    <= '0;
      gen_len_q     <= '0;
      gen_session_q <= '0;
      gen_job_seq_q <= '0;
      gen_payload_q <= '0;
      gen_tag_q     <= '0;
      gen_tracker_q <= '0;
    end else begin
      unique case (gen_q)
        GenIdle: begin
          if (gen_take_record) begin
            gen_is_cpl_q  <= 1'b0;
            gen_slot_q    <= gen_ptr_q;
            gen_addr_q    <= slot_addr_q[gen_ptr_q];
            gen_rect_q    <= slot_rect_q[gen_ptr_q];
            gen_left_q    <= slot_rect_q[gen_ptr_q] ? BeatW'(RecordBeatsRect) : BeatW'(RecordBeats);
            gen_base_q    <= '0;
            gen_session_q <= slot_session_q[gen_ptr_q];
            gen_job_seq_q <= slot_job_seq_q[gen_ptr_q];
            gen_payload_q <= '0;
            gen_tracker_q <= tracker_free_idx;
            gen_ptr_q     <= ~gen_ptr_q;
            gen_q         <= GenCalc;
          end else if (cpl_req_valid_i) begin
            gen_is_cpl_q  <= 1'b1;
            gen_slot_q    <= 1'b0;
            gen_addr_q    <= cpl_req_i.addr;
            gen_rect_q    <= 1'b0;
            gen_left_q    <= BeatW'(1);
            gen_base_q    <= '0;
            gen_session_q <= cpl_req_i.session;
            gen_job_seq_q <= cpl_req_i.job_seq;
            gen_payload_q <= cpl_req_i.payload;
            gen_q         <= GenCalc;
          end
        end
        GenCalc: begin
          if (tag_free_any && burst_room) begin
            gen_len_q <= calc_len;
            gen_tag_q <= tag_free_idx;
            gen_q     <= GenReq;
          end
        end
        GenReq: begin
          if (req_fire) begin
            gen_addr_q <= gen_addr_q + (AxiAddrW'(gen_len_q) << 5);
            gen_left_q <= gen_left_q - BeatW'(gen_len_q);
            gen_base_q <= gen_base_q + BeatW'(gen_len_q);
            gen_q      <= (gen_left_q == BeatW'(gen_len_q)) ? GenIdle : GenCalc;
          end
        end
        default: begin
          gen_q <= GenIdle;
        end
      endcase
    end
  end

  assign wr_req_valid_o = (gen_q == GenReq);
  always_comb begin
    wr_req_o         = '0;
    wr_req_o.addr    = gen_addr_q;
    wr_req_o.len     = AxiLenW'(gen_len_q - 5'd1);
    wr_req_o.session = gen_session_q;
    wr_req_o.job_seq = gen_job_seq_q;
    wr_req_o.tag     = AxiTagW'(gen_tag_q);
  end

  always_comb begin
    burst_in            = '0;
    burst_in.is_cpl     = gen_is_cpl_q;
    burst_in.slot       = gen_slot_q;
    burst_in.rect       = gen_rect_q;
    burst_in.first_beat = gen_base_q;
    burst_in.count      = gen_len_q;
    burst_in.payload    = gen_payload_q;
  end

  // ==========================================================================
  // Tag and tracker updates
  // ==========================================================================

  tag_entry_t rsp_entry;
  logic       rsp_record;
  logic       last_burst;

  assign rsp_entry  = tags_q[wr_rsp_i.tag[TagIdxW-1:0]];
  assign rsp_record = wr_rsp_valid_i && !rsp_entry.is_cpl;
  assign last_burst = req_fire && (gen_left_q == BeatW'(gen_len_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumTags; i++) begin
        tags_q[i] <= '{status: ErrNone, default: '0};
      end
      for (int i = 0; i < NumTrackers; i++) begin
        trackers_q[i] <= '0;
      end
    end else begin
      if (wr_rsp_valid_i) begin
        tags_q[wr_rsp_i.tag[TagIdxW-1:0]].valid <= 1'b0;
      end
      if (req_fire) begin
        tags_q[gen_tag_q] <= '{
            valid: 1'b1,
            is_cpl: gen_is_cpl_q,
            session: gen_session_q,
            tracker: gen_tracker_q,
            status: gen_payload_q.status,
            desc_index: gen_payload_q.desc_index
        };
      end

      for (int i = 0; i < NumTrackers; i++) begin
        logic up;
        logic down;
        up   = req_fire && !gen_is_cpl_q && gen_tracker_q == TrackerW'(i);
        down = rsp_record && rsp_entry.tracker == TrackerW'(i);
        if (gen_take_record && tracker_free_idx == TrackerW'(i)) begin
          trackers_q[i] <= '{busy: 1'b1, issued: 1'b0, open: 3'd0};
        end else begin
          trackers_q[i].open <= trackers_q[i].open + 3'(up) - 3'(down);
          if (up && last_burst) begin
            trackers_q[i].issued <= 1'b1;
          end
          if (down && !up && trackers_q[i].open == 3'd1 && trackers_q[i].issued) begin
            trackers_q[i].busy <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Response events
  // ==========================================================================

  logic                cpl_done_q;
  logic [SessionW-1:0] cpl_session_q;
  err_e                cpl_status_q;
  logic [RingIdxW-1:0] cpl_index_q;
  logic                rec_err_q;
  logic [SessionW-1:0] rec_err_session_q;
  err_e                rec_err_code_q;
  logic                rec_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_done_q        <= 1'b0;
      cpl_session_q     <= '0;
      cpl_status_q      <= ErrNone;
      cpl_index_q       <= '0;
      rec_err_q         <= 1'b0;
      rec_err_session_q <= '0;
      rec_err_code_q    <= ErrNone;
      rec_done_q        <= 1'b0;
    end else begin
      cpl_done_q <= wr_rsp_valid_i && rsp_entry.is_cpl;
      cpl_session_q <= rsp_entry.session;
      cpl_status_q <= rsp_entry.status;
      cpl_index_q <= rsp_entry.desc_index;
      rec_err_q <= rsp_record && wr_rsp_i.err != ErrNone;
      rec_err_session_q <= rsp_entry.session;
      rec_err_code_q <= wr_rsp_i.err;
      rec_done_q        <= rsp_record && trackers_q[rsp_entry.tracker].issued &&
                           trackers_q[rsp_entry.tracker].open == 3'd1;
    end
  end

  assign cpl_done_o        = cpl_done_q;
  assign cpl_session_o     = cpl_session_q;
  assign cpl_status_o      = cpl_status_q;
  assign cpl_desc_index_o  = cpl_index_q;
  assign rec_err_o         = rec_err_q;
  assign rec_err_session_o = rec_err_session_q;
  assign rec_err_code_o    = rec_err_code_q;
  assign rec_done_o        = rec_done_q;

  // ==========================================================================
  // Open writes of one session
  // ==========================================================================

  logic pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      logic open;
      open = (gen_q != GenIdle) && gen_session_q == pending_session_i;
      for (int i = 0; i < NumTags; i++) begin
        open = open || (tags_q[i].valid && tags_q[i].session == pending_session_i);
      end
      for (int k = 0; k < NumRecSlots; k++) begin
        open = open || (slot_state_q[k] != SlotFree && slot_session_q[k] == pending_session_i);
      end
      pending_q <= open;
    end
  end

  assign pending_o = pending_q;

  // ==========================================================================
  // Data beats
  // ==========================================================================

  logic                                      burst_valid;
  logic                                      burst_pop;
  burst_t                                    burst_head;
  logic           [$clog2(BurstDepth+1)-1:0] burst_count;
  logic           [                     4:0] beat_off_q;
  logic           [               BeatW-1:0] beat;
  logic           [               BeatW-1:0] stored_last;
  logic           [               BeatW-1:0] record_last;
  logic                                      beat_issue;
  logic                                      st_valid_q;
  beat_kind_e                                st_kind_q;
  logic                                      st_last_q;
  record_header_t                            st_header_q;
  cpl_payload_t                              st_payload_q;
  axi_wr_dat_t                               out_in;
  logic                                      out_ready;
  logic           [  $clog2(OutDepth+1)-1:0] out_count;

  mme_fifo #(
      .data_t(burst_t),
      .Depth (BurstDepth)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (burst_push),
      .in_ready_o (burst_room),
      .in_data_i  (burst_in),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_head),
      .count_o    (burst_count)
  );

  // last buffered beat and last beat of the record at the burst head
  assign stored_last = burst_head.rect ? BeatW'(RecordBeatsRect - 1) : BeatW'(PartBeatLast);
  assign record_last = burst_head.rect ? BeatW'(RecordBeatsRect - 1) : BeatW'(RecordBeats - 1);

  assign beat = burst_head.first_beat + BeatW'(beat_off_q);
  assign beat_issue = burst_valid && (32'(out_count) + 32'(st_valid_q) < OutDepth);
  assign burst_pop = beat_issue && (beat_off_q + 5'd1 == burst_head.count);
  assign ram_re = beat_issue && !burst_head.is_cpl && beat >= BeatW'(1) && beat <= stored_last;
  assign ram_raddr = {burst_head.slot, beat};

  assign slot_release = beat_issue && !burst_head.is_cpl && beat == record_last;
  assign slot_release_idx = burst_head.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_off_q   <= '0;
      st_valid_q   <= 1'b0;
      st_kind_q    <= BeatZero;
      st_last_q    <= 1'b0;
      st_header_q  <= '0;
      st_payload_q <= '0;
    end else begin
      st_valid_q <= beat_issue;
      if (beat_issue) begin
        beat_off_q   <= burst_pop ? '0 : beat_off_q + 5'd1;
        st_last_q    <= burst_pop;
        st_header_q  <= slot_header_q[burst_head.slot];
        st_payload_q <= burst_head.payload;
        if (burst_head.is_cpl) begin
          st_kind_q <= BeatCpl;
        end else if (beat == '0) begin
          st_kind_q <= BeatHeader;
        end else if (ram_re) begin
          st_kind_q <= BeatBuffer;
        end else begin
          st_kind_q <= BeatZero;
        end
      end
    end
  end

  always_comb begin
    out_in      = '0;
    out_in.strb = '1;
    out_in.last = st_last_q;
    unique case (st_kind_q)
      BeatBuffer: out_in.data = ram_rdata;
      BeatHeader:
      out_in.data = AxiDataW'({st_header_q.tag, 10'd0, st_header_q.sb_y, 10'd0, st_header_q.sb_x});
      BeatCpl:
      out_in.data = AxiDataW'({
        st_payload_q.desc_index,
        st_payload_q.tag,
        (32 - RecCountW)'(0),
        st_payload_q.records,
        24'd0,
        4'd0,
        st_payload_q.status
      });
      default: out_in.data = '0;
    endcase
  end

  mme_fifo #(
      .data_t(axi_wr_dat_t),
      .Depth (OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (st_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_in),
      .out_valid_o(wr_dat_valid_o),
      .out_ready_i(wr_dat_ready_i),
      .out_data_o (wr_dat_o),
      .count_o    (out_count)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT_HANDSHAKE(a_wr_req, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i, rst_ni)
  `MME_ASSERT(a_rsp_tag_open, wr_rsp_valid_i |-> rsp_entry.valid, clk_i, rst_ni)
  `MME_ASSERT(a_out_room, st_valid_q |-> out_ready, clk_i, rst_ni)
  `MME_ASSERT(a_tag_free, req_fire |-> !tags_q[gen_tag_q].valid, clk_i, rst_ni)
  `MME_ASSERT(a_claim_free, claim_i |-> slot_state_q[fill_ptr_q] == SlotFree, clk_i, rst_ni)
  // verilog_format: off
  `MME_ASSERT(a_burst_bounds, req_fire |-> gen_len_q != '0 && gen_len_q <= 5'(AxiMaxBeats) &&
              (AxiAddrW'(gen_addr_q[11:0]) + (AxiAddrW'(gen_len_q) << 5)) <= AxiAddrW'(4096),
              clk_i, rst_ni)
  // verilog_format: on
  `MME_ASSERT(a_burst_count, burst_count <= ($bits(burst_count))'(BurstDepth), clk_i, rst_ni)
  for (genvar i = 0; i < NumTrackers; i++) begin : g_tracker_checks
    `MME_ASSERT(a_tracker_open, trackers_q[i].open <= 3'd4, clk_i, rst_ni)
  end
  `MME_ASSERT_KNOWN(a_req_known, wr_req_valid_o, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_dat_known, wr_dat_valid_o, clk_i, rst_ni)

endmodule
