// ============================================================================
// mme_result.sv : SB records, completions and job retirement
// ============================================================================

`include "mme_assert.svh"

module mme_result
  import mme_pkg::*;
  import mme_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  kill_valid_i,
    input kill_t kill_i,

    // faults on their way to the descriptor engine
    input logic [NumSessions-1:0] fault_pending_i,
    input logic                   fault_ready_i,

    // tokens and partition results from fractional search
    input  logic         in_tok_valid_i,
    output logic         in_tok_ready_o,
    input  sb_token_t    in_tok_i,
    input  logic         in_part_valid_i,
    output logic         in_part_ready_o,
    input  part_result_t in_part_i,

    // AXI port write client
    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output axi_wr_req_t wr_req_o,
    output logic        wr_dat_valid_o,
    input  logic        wr_dat_ready_i,
    output axi_wr_dat_t wr_dat_o,
    input  logic        wr_rsp_valid_i,
    input  axi_wr_rsp_t wr_rsp_i,

    // session view
    input  sess_cfg_t [NumSessions-1:0] sess_cfg_i,
    output logic                        cpl_base_rd_valid_o,
    input  logic                        cpl_base_rd_ready_i,
    output logic      [   SessionW-1:0] cpl_base_rd_session_o,
    input  logic      [   AxiAddrW-6:0] cpl_base_rd_data_i,
    input  logic      [NumSessions-1:0] sess_resetting_i,

    // events
    output logic                      cpl_valid_o,
    output cpl_event_t                cpl_o,
    output logic                      retire_valid_o,
    output logic       [SessionW-1:0] retire_session_o,
    output logic                      job_done_valid_o,
    output job_done_t                 job_done_o,
    output logic                      perf_sb_o
);

  localparam int unsigned EndWaitCycles = 3;
  localparam int unsigned BeatIdxW = 6;
  localparam int unsigned OffsetW = SbIdxW + 11;
  localparam logic [PartIdxRectW-1:0] LastPart = PartIdxRectW'(NumParts - 1);
  localparam logic [PartIdxRectW-1:0] LastPartRect = PartIdxRectW'(NumPartsRect - 1);

  // record offset, 768 or 1,408 bytes per SB
  function automatic logic [OffsetW-1:0] record_offset(logic [SbIdxW-1:0] sb_index, logic rect);
    logic [OffsetW-1:0] index;
    index = OffsetW'(sb_index);
    if (rect) begin
      return ((index << 3) + (index << 1) + index) << 7;
    end
    return ((index << 1) + index) << 8;
  endfunction

  typedef enum logic [2:0] {
    TokIdle,
    TokSlot,
    TokParts,
    TokEndWait,
    TokEndIssue
  } tok_state_e;

  // ==========================================================================
  // Token stage
  // ==========================================================================

  tok_state_e                          tok_state_q;
  sb_token_t                           tok_q;
  sb_token_t                           tok_killed;
  logic                                tok_fire;
  logic                                parts_expected;
  logic       [     OffsetW-1:0]       rec_offset_q;
  logic       [PartIdxRectW-1:0]       part_idx_q;
  logic       [             2:0][63:0] lanes_q;
  logic       [             1:0]       end_wait_q;
  logic       [    AxiAddrW-6:0]       cpl_base_q;
  logic                                cpl_rd_pend_q;
  logic                                cpl_rd_data_q;
  logic                                cpl_base_ok_q;
  logic       [   RingLog2W-1:0]       ring_log2_q;
  logic       [    AxiAddrW-1:0]       cpl_addr_q;
  logic                                retire_q;
  logic       [    SessionW-1:0]       retire_session_q;
  logic                                perf_q;

  logic                                fill_free;
  logic                                claim;
  logic                                part_fire;
  logic                                part_last;
  logic                                part_we;
  logic       [    AxiDataW-1:0]       part_data;
  logic       [            63:0]       part_entry;
  logic                                fill_done;
  logic                                fill_keep;
  logic                                pending;
  logic                                cpl_req_open;
  logic                                cpl_req_valid;
  logic                                cpl_req_ready;
  cpl_req_t                            cpl_req;
  logic                                cpl_handoff;
  logic                                kill_now;

  logic                                rec_err;
  logic       [    SessionW-1:0]       rec_err_session;
  err_e                                rec_err_code;
  logic                                rec_done;
  logic                                cpl_done;
  logic       [    SessionW-1:0]       cpl_session;
  err_e                                cpl_status;
  logic       [    RingIdxW-1:0]       cpl_desc_index;

  err_e                                werr_q           [NumSessions];
  logic       [   RecCountW-1:0]       count_q          [NumSessions];
  logic       [    SessionW-1:0]       session;
  err_e                                end_status;
  logic                                end_silent;

  assign session               = tok_q.job.session;
  assign tok_killed            = apply_kill(tok_q, kill_valid_i, kill_i);
  assign kill_now              = tok_killed.kill != tok_q.kill || tok_killed.status != tok_q.status;

  // The completion base is read from the register file when a job-end
  // arrives. The read may wait for the port, so the completion is issued
  // only once the base has landed.
  assign cpl_base_rd_valid_o   = cpl_rd_pend_q;
  assign cpl_base_rd_session_o = session;

  assign in_tok_ready_o        = (tok_state_q == TokIdle);
  assign tok_fire              = in_tok_valid_i && in_tok_ready_o;

  // The part count follows the token as it was passed on. A kill in the same
  // cycle marks the token but frac still sends the 85 or 169 results.
  assign parts_expected        = in_tok_i.kind == TokSb && in_tok_i.job.search_en && !in_tok_i.kill;

  assign claim                 = (tok_state_q == TokSlot) && fill_free;
  assign in_part_ready_o       = (tok_state_q == TokParts);
  assign part_fire             = in_part_valid_i && in_part_ready_o;
  assign part_last             = part_idx_q == (tok_q.job.rect ? LastPartRect : LastPart);
  assign part_we               = part_fire && (part_idx_q[1:0] == 2'd3 || part_last);
  assign fill_done             = part_fire && part_last;
  assign fill_keep             = !tok_killed.kill;

  // partition entry
  always_comb begin
    part_entry = '0;
    if (in_part_i.valid) begin
      part_entry[15:0]  = 16'(in_part_i.mv.x);
      part_entry[31:16] = 16'(in_part_i.mv.y);
      part_entry[53:32] = in_part_i.sad;
      part_entry[63]    = 1'b1;
    end
  end

  always_comb begin
    part_data = '0;
    for (int lane = 0; lane < 3; lane++) begin
      if (2'(lane) < part_idx_q[1:0]) begin
        part_data[64*lane+:64] = lanes_q[lane];
      end
    end
    part_data[64*part_idx_q[1:0]+:64] = part_entry;
  end

  // completion of the held job-end
  always_comb begin
    if (tok_q.status != ErrNone) begin
      end_status = tok_q.status;
    end else begin
      end_status = werr_q[session];
    end
  end
  assign end_silent = end_status == ErrSessionReset || sess_resetting_i[session];

  // A job-end waits while the AXI port or the descriptor engine's fault
  // register may hold a fault of its session, so that the fault's kill reaches
  // it before its completion is issued. The engine's register keeps a fault
  // for as long as fault_ready_i is low. A killed job-end with a code of its
  // own waits too, because a fault of an older job re-codes it to FLUSHED.
  logic [NumSessions-1:0] fault_wait_q;
  logic                   fault_hold;

  assign fault_hold = (fault_pending_i[session] || fault_wait_q[session]) &&
                      tok_q.status != ErrFlushed;

  always_comb begin
    cpl_req                    = '0;
    cpl_req.addr               = cpl_addr_q;
    cpl_req.session            = session;
    cpl_req.job_seq            = tok_q.job.job_seq;
    cpl_req.payload.status     = end_status;
    cpl_req.payload.records    = count_q[session];
    cpl_req.payload.tag        = tok_q.job.tag;
    cpl_req.payload.desc_index = tok_q.job.desc_index;
  end

  // A session reset withdraws a completion that the record writer has not
  // taken yet, so the request is held off while the session resets.
  // The kill arrives late in the cycle, so it is the last term before the
  // handshake.
  assign cpl_req_open  = (tok_state_q == TokEndIssue) && !end_silent;
  assign cpl_req_valid = cpl_req_open && !kill_now;
  assign cpl_handoff   = cpl_req_valid && cpl_req_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_state_q      <= TokIdle;
      tok_q            <= '0;
      rec_offset_q     <= '0;
      part_idx_q       <= '0;
      end_wait_q       <= '0;
      cpl_base_q       <= '0;
      cpl_rd_pend_q    <= 1'b0;
      cpl_rd_data_q    <= 1'b0;
      cpl_base_ok_q    <= 1'b0;
      ring_log2_q      <= '0;
      cpl_addr_q       <= '0;
      retire_q         <= 1'b0;
      retire_session_q <= '0;
      perf_q           <= 1'b0;
      fault_wait_q     <= '0;
      for (int s = 0; s < NumSessions; s++) begin
        werr_q[s]  <= ErrNone;
        count_q[s] <= '0;
      end
    end else begin
      retire_q     <= 1'b0;
      perf_q       <= 1'b0;
      fault_wait_q <= fault_pending_i | (fault_wait_q & {NumSessions{!fault_ready_i}});

      if (tok_state_q != TokIdle) begin
        tok_q <= tok_killed;
      end

      // completion address
      cpl_rd_data_q <= cpl_base_rd_valid_o && cpl_base_rd_ready_i;
      if (cpl_base_rd_valid_o && cpl_base_rd_ready_i) begin
        cpl_rd_pend_q <= 1'b0;
      end
      if (cpl_rd_data_q) begin
        cpl_base_q    <= cpl_base_rd_data_i;
        cpl_base_ok_q <= 1'b1;
      end
      ring_log2_q  <= sess_cfg_i[session].ring_log2;
      // verilog_format: off
      cpl_addr_q <= {cpl_base_q, 5'b0} +
                    (AxiAddrW'(ring_slot(tok_q.job.desc_index, ring_log2_q)) << 5);
      // verilog_format: on

      unique case (tok_state_q)
        TokIdle: begin
          if (tok_fire) begin
            tok_q <= apply_kill(in_tok_i, kill_valid_i, kill_i);
            rec_offset_q <= record_offset(in_tok_i.sb_index, in_tok_i.job.rect);
            if (in_tok_i.kind == TokJobEnd) begin
              end_wait_q    <= '0;
              cpl_rd_pend_q <= 1'b1;
              cpl_base_ok_q <= 1'b0;
              tok_state_q <= TokEndWait;
            end else if (parts_expected) begin
              tok_state_q <= TokSlot;
            end else begin
              retire_q         <= 1'b1;
              retire_session_q <= in_tok_i.job.session;
            end
          end
        end
        TokSlot: begin
          part_idx_q <= '0;
          if (claim) begin
            tok_state_q <= TokParts;
          end
        end
        TokParts: begin
          if (part_fire) begin
            part_idx_q <= part_idx_q + PartIdxRectW'(1);
            if (part_last) begin
              if (fill_keep) begin
                count_q[session] <= count_q[session] + RecCountW'(1);
              end
              retire_q         <= 1'b1;
              retire_session_q <= session;
              tok_state_q      <= TokIdle;
            end
          end
        end
        TokEndWait: begin
          if (end_wait_q != 2'(EndWaitCycles)) begin
            end_wait_q <= end_wait_q + 2'd1;
          end else if (!pending && cpl_base_ok_q && (end_silent || !fault_hold)) begin
            if (end_silent) begin
              werr_q[session]  <= ErrNone;
              count_q[session] <= '0;
              retire_q         <= 1'b1;
              retire_session_q <= session;
              tok_state_q      <= TokIdle;
            end else begin
              tok_state_q <= TokEndIssue;
            end
          end
        end
        TokEndIssue: begin
          if (cpl_handoff || end_silent) begin
            werr_q[session]  <= ErrNone;
            count_q[session] <= '0;
            retire_q         <= 1'b1;
            retire_session_q <= session;
            tok_state_q      <= TokIdle;
          end
        end
        default: begin
          tok_state_q <= TokIdle;
        end
      endcase

      // first write error of a job's records
      if (rec_err && werr_q[rec_err_session] == ErrNone &&
          !(cpl_handoff && session == rec_err_session)) begin
        werr_q[rec_err_session] <= rec_err_code;
      end
      perf_q <= rec_done;
    end
  end

  // lanes 0 to 2 wait here, lane 3 and the last entry go with them
  always_ff @(posedge clk_i) begin
    if (part_fire && part_idx_q[1:0] != 2'd3) begin
      lanes_q[part_idx_q[1:0]] <= part_entry;
    end
  end

  // ==========================================================================
  // Writer
  // ==========================================================================

  record_header_t header;

  assign header = '{sb_x: tok_q.sb_x, sb_y: tok_q.sb_y, tag: tok_q.job.tag};

  mme_result_writer u_writer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fill_free_o      (fill_free),
      .claim_i          (claim),
      .claim_session_i  (session),
      .claim_job_seq_i  (tok_q.job.job_seq),
      .claim_addr_i     (tok_q.job.record_addr + AxiAddrW'(rec_offset_q)),
      .claim_header_i   (header),
      .claim_rect_i     (tok_q.job.rect),
      .part_we_i        (part_we),
      .part_beat_i      (BeatIdxW'(part_idx_q[PartIdxRectW-1:2]) + BeatIdxW'(1)),
      .part_data_i      (part_data),
      .fill_done_i      (fill_done),
      .fill_keep_i      (fill_keep),
      .cpl_req_valid_i  (cpl_req_valid),
      .cpl_req_ready_o  (cpl_req_ready),
      .cpl_req_i        (cpl_req),
      .pending_session_i(session),
      .pending_o        (pending),
      .wr_req_valid_o   (wr_req_valid_o),
      .wr_req_ready_i   (wr_req_ready_i),
      .wr_req_o         (wr_req_o),
      .wr_dat_valid_o   (wr_dat_valid_o),
      .wr_dat_ready_i   (wr_dat_ready_i),
      .wr_dat_o         (wr_dat_o),
      .wr_rsp_valid_i   (wr_rsp_valid_i),
      .wr_rsp_i         (wr_rsp_i),
      .cpl_done_o       (cpl_done),
      .cpl_session_o    (cpl_session),
      .cpl_status_o     (cpl_status),
      .cpl_desc_index_o (cpl_desc_index),
      .rec_err_o        (rec_err),
      .rec_err_session_o(rec_err_session),
      .rec_err_code_o   (rec_err_code),
      .rec_done_o       (rec_done)
  );

  // ==========================================================================
  // Events
  // ==========================================================================

  // A completion that lands while its session resets is dropped, because the
  // reset clears CPL_COUNT.
  assign cpl_valid_o      = cpl_done && !sess_resetting_i[cpl_session];
  assign cpl_o            = '{session: cpl_session, status: cpl_status, desc_index: cpl_desc_index};
  assign retire_valid_o   = retire_q;
  assign retire_session_o = retire_session_q;
  assign job_done_valid_o = cpl_handoff;
  assign job_done_o       = '{session: session, job_seq: tok_q.job.job_seq};
  assign perf_sb_o        = perf_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT(a_cpl_hold, cpl_req_valid && !cpl_req_ready |=> tok_state_q == TokEndIssue, clk_i,
              rst_ni)
  `MME_ASSERT_KNOWN(a_retire_known, retire_valid_o, clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_cpl_base_rd, cpl_base_rd_valid_o, cpl_base_rd_ready_i,
                        cpl_base_rd_session_o, clk_i, rst_ni)
  `MME_ASSERT(a_cpl_base_issue, tok_state_q == TokEndIssue |-> cpl_base_ok_q, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_cpl_known, cpl_valid_o, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_ready_known, in_tok_ready_o, clk_i, rst_ni)

endmodule
