// ============================================================================
// mme_desc_fetch.sv : descriptor fetch, decode and validation
// ============================================================================

`include "mme_assert.svh"

module mme_desc_fetch
  import mme_pkg::*;
  import mme_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 start_valid_i,
    output logic                 start_ready_o,
    input  logic [ SessionW-1:0] start_session_i,
    input  logic [ RingIdxW-1:0] start_head_i,
    input  logic [  JobSeqW-1:0] start_seq_i,
    input  logic [RingLog2W-1:0] start_ring_log2_i,
    input  logic                 discard_i,
    input  logic                 uncovered_i,

    output logic                busy_o,
    output logic [SessionW-1:0] session_o,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output axi_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    input  axi_rd_rsp_t rd_rsp_i,

    output logic                     ctx_rd_valid_o,
    output logic      [SessionW-1:0] ctx_rd_session_o,
    input  sess_ctx_t                ctx_rd_data_i,

    output logic                       admit_valid_o,
    output job_params_t                admit_job_o,
    output logic                       admit_bad_o,
    output logic        [  SbIdxW-1:0] admit_total_o,
    output logic                       fail_valid_o,
    output logic        [SessionW-1:0] fail_session_o,
    output err_e                       fail_code_o
);

  localparam int unsigned DescWords = 16;
  localparam int unsigned BeatWords = AxiDataW / 32;
  localparam logic [AxiTagW-1:0] FetchTag = '0;

  typedef enum logic [2:0] {
    FetchIdle,
    FetchAddr,
    FetchReq,
    FetchData,
    FetchCheck,
    FetchAdmit
  } fetch_state_e;

  fetch_state_e                       state_q;

  logic         [ SessionW-1:0]       session_q;
  logic         [ RingIdxW-1:0]       head_q;
  logic         [  JobSeqW-1:0]       seq_q;
  logic         [RingLog2W-1:0]       ring_log2_q;
  logic         [ AxiAddrW-1:0]       addr_q;
  logic                               discard_q;
  logic                               beat_q;
  err_e                               err_q;
  logic         [DescWords-1:0][31:0] words_q;
  logic                               bad_q;
  logic         [     SbColW:0]       sb_cols_q;
  logic         [     SbRowW:0]       sb_rows_q;

  assign start_ready_o    = (state_q == FetchIdle);
  assign busy_o           = (state_q != FetchIdle);
  assign session_o        = session_q;

  // The context RAM returns a read one cycle later and holds it only until
  // the next read, so the descriptor base is used in FetchAddr and the cost
  // table in FetchAdmit, each right after its own read.
  assign ctx_rd_valid_o   = (state_q == FetchIdle && start_valid_i) || (state_q == FetchCheck);
  assign ctx_rd_session_o = (state_q == FetchIdle) ? start_session_i : session_q;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FetchIdle;
      session_q   <= '0;
      head_q      <= '0;
      seq_q       <= '0;
      ring_log2_q <= '0;
      addr_q      <= '0;
      discard_q   <= 1'b0;
      beat_q      <= 1'b0;
      err_q       <= ErrNone;
    end else begin
      unique case (state_q)
        FetchIdle: begin
          if (start_valid_i) begin
            session_q   <= start_session_i;
            head_q      <= start_head_i;
            seq_q       <= start_seq_i;
            ring_log2_q <= start_ring_log2_i;
            discard_q   <= 1'b0;
            beat_q      <= 1'b0;
            err_q       <= ErrNone;
            state_q     <= FetchAddr;
          end
        end
        FetchAddr: begin
          // verilog_format: off
          addr_q <= {ctx_rd_data_i.desc_base, 6'b0} +
                    (AxiAddrW'(ring_slot(head_q, ring_log2_q)) << 6);
          // verilog_format: on
          state_q <= FetchReq;
        end
        FetchReq: begin
          if (rd_req_ready_i) begin
            state_q <= FetchData;
          end
        end
        FetchData: begin
          if (rd_rsp_valid_i) begin
            beat_q <= 1'b1;
            if (err_q == ErrNone) begin
              err_q <= rd_rsp_i.err;
            end
            if (rd_rsp_i.last) begin
              state_q <= FetchCheck;
            end
          end
        end
        FetchCheck: begin
          state_q <= FetchAdmit;
        end
        FetchAdmit: begin
          state_q <= FetchIdle;
        end
        default: begin
          state_q <= FetchIdle;
        end
      endcase

      if (busy_o && (discard_i || uncovered_i)) begin
        discard_q <= 1'b1;
      end
    end
  end

  // descriptor words
  always_ff @(posedge clk_i) begin
    if (state_q == FetchData && rd_rsp_valid_i) begin
      if (!beat_q) begin
        words_q[BeatWords-1:0] <= rd_rsp_i.data;
      end else begin
        words_q[DescWords-1:BeatWords] <= rd_rsp_i.data;
      end
    end
  end

  // ==========================================================================
  // Read request
  // ==========================================================================

  assign rd_req_valid_o = (state_q == FetchReq);
  always_comb begin
    rd_req_o         = '0;
    rd_req_o.addr    = addr_q;
    rd_req_o.len     = AxiLenW'(1);
    rd_req_o.session = session_q;
    rd_req_o.job_seq = seq_q;
    rd_req_o.tag     = FetchTag;
  end

  // ==========================================================================
  // Field decode
  // ==========================================================================

  logic [15:0] width_field;
  logic [15:0] height_field;
  logic [ 7:0] range_x_field;
  logic [ 7:0] range_y_field;
  logic [15:0] src_stride;
  logic [15:0] ref_stride;
  logic [15:0] avg_stride;
  logic        search_en;
  logic        avg_writeback;
  logic        bd10;
  logic [15:0] row_bytes;
  logic [15:0] avg_row_bytes;
  logic        reserved_clear;
  logic        low_bits_clear;
  logic        valid_fields;

  assign width_field = words_q[1][15:0];
  assign height_field = words_q[1][31:16];
  assign range_x_field = words_q[2][7:0];
  assign range_y_field = words_q[2][15:8];
  assign src_stride = words_q[3][15:0];
  assign ref_stride = words_q[3][31:16];
  assign avg_stride = words_q[4][15:0];
  assign search_en = words_q[0][0];
  assign avg_writeback = words_q[0][1];
  assign bd10 = words_q[0][5];

  // widths are at most 4096 once in range, so the doubled value fits 16 bits
  assign row_bytes = bd10 ? {width_field[14:0], 1'b0} : width_field;
  assign avg_row_bytes = bd10 ? {1'b0, (width_field[15:2] + 14'(|width_field[1:0])), 1'b0} :
                                {2'b0, (width_field[15:2] + 14'(|width_field[1:0]))};

  assign reserved_clear = (words_q[0][23:7] == '0) && (words_q[4][31:16] == '0) &&
                          (words_q[11][31:8] == '0) && (words_q[12] == '0) &&
                          (words_q[13] == '0) && (words_q[14] == '0);

  assign low_bits_clear = (words_q[6][4:0] == '0) && (words_q[7][4:0] == '0) &&
                          (words_q[8][4:0] == '0) && (words_q[9][4:0] == '0) &&
                          (words_q[10][4:0] == '0) && (src_stride[4:0] == '0) &&
                          (ref_stride[4:0] == '0) && (avg_stride[4:0] == '0);

  assign valid_fields = (words_q[0][31:24] == DescMagic) && reserved_clear &&
                        (width_field >= 16'(FrameMin)) && (width_field <= 16'(FrameWMax)) &&
                        (height_field >= 16'(FrameMin)) && (height_field <= 16'(FrameHMax)) &&
                        (range_x_field <= 8'(RangeXMax)) && (range_y_field <= 8'(RangeYMax)) &&
                        (search_en || avg_writeback) && low_bits_clear &&
                        (src_stride >= row_bytes) &&
                        (!search_en || ref_stride >= row_bytes) &&
                        (avg_stride >= avg_row_bytes);

  // validation result and SB grid
  always_ff @(posedge clk_i) begin
    if (state_q == FetchCheck) begin
      bad_q     <= !valid_fields;
      sb_cols_q <= (SbColW + 1)'((width_field + 16'd63) >> 6);
      sb_rows_q <= (SbRowW + 1)'((height_field + 16'd63) >> 6);
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================

  logic fetch_ok;

  // Admission leaves out the discard of this cycle to keep commands off the
  // head update path. The session already refuses an admission under a
  // command, a fault or a state other than running, and an index that TAIL
  // stops covering by the end of this cycle was flagged in the cycle before.
  assign fetch_ok       = (state_q == FetchAdmit) && !discard_q;
  assign admit_valid_o  = fetch_ok && (err_q == ErrNone);
  assign fail_valid_o   = fetch_ok && !discard_i && (err_q != ErrNone);
  assign fail_session_o = session_q;
  assign fail_code_o    = err_q;
  assign admit_bad_o    = bad_q;
  assign admit_total_o  = bad_q ? '0 : SbIdxW'(sb_cols_q * sb_rows_q);

  always_comb begin
    admit_job_o               = '0;
    admit_job_o.session       = session_q;
    admit_job_o.job_seq       = seq_q;
    admit_job_o.desc_index    = head_q;
    admit_job_o.tag           = words_q[15];
    admit_job_o.search_en     = search_en;
    admit_job_o.avg_writeback = avg_writeback;
    admit_job_o.quarter_stop  = words_q[0][2];
    admit_job_o.rect          = words_q[0][6] && search_en;
    admit_job_o.family        = family_e'(words_q[0][4:3]);
    admit_job_o.bd10          = bd10;
    admit_job_o.width         = DimW'(width_field);
    admit_job_o.height        = DimW'(height_field);
    admit_job_o.sb_cols       = sb_cols_q;
    admit_job_o.sb_rows       = sb_rows_q;
    admit_job_o.range_x       = RangeXW'(range_x_field);
    admit_job_o.range_y       = RangeYW'(range_y_field);
    admit_job_o.lambda        = words_q[2][31:16];
    admit_job_o.src_stride    = src_stride;
    admit_job_o.ref_stride    = ref_stride;
    admit_job_o.avg_stride    = avg_stride;
    admit_job_o.src_addr      = {words_q[5][7:0], words_q[6]};
    admit_job_o.ref_addr      = {words_q[5][15:8], words_q[7]};
    admit_job_o.src_avg_addr  = {words_q[5][23:16], words_q[8]};
    admit_job_o.ref_avg_addr  = {words_q[5][31:24], words_q[9]};
    admit_job_o.record_addr   = {words_q[11][7:0], words_q[10]};
    admit_job_o.cost          = ctx_rd_data_i.cost;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT_HANDSHAKE(a_rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `MME_ASSERT(a_rsp_expected, rd_rsp_valid_i |-> state_q == FetchData, clk_i, rst_ni)
  `MME_ASSERT(a_rsp_tag, rd_rsp_valid_i |-> rd_rsp_i.tag == FetchTag, clk_i, rst_ni)
  `MME_ASSERT(a_rsp_beats, rd_rsp_valid_i && rd_rsp_i.last |-> beat_q, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_req_known, rd_req_valid_o, clk_i, rst_ni)

endmodule
