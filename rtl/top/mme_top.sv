// ============================================================================
// mme_top.sv : Moab-ME motion-estimation engine top level
// ============================================================================

`include "mme_assert.svh"

module mme_top
  import mme_pkg::*;
  import mme_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [         3:0] apb_pstrb_i,
    input  logic [         2:0] apb_pprot_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    // AXI4 master, write address
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [ AxiLenW-1:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic                m_axi_awlock_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic [         3:0] m_axi_awqos_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,

    // write data
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,

    // write response
    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,

    // read address
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic                m_axi_arlock_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic [         3:0] m_axi_arqos_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,

    // read data
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    // interrupts
    output logic [NumSessions-1:0] irq_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Two synchronizer stages, then the port's own run flag, so the AXI READY
  // outputs rise on the third clock edge after rst_ni, as specified.
  logic rst_n;

  mme_reset_sync #(
      .Stages(2)
  ) u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ==========================================================================
  // Shared nets
  // ==========================================================================

  sess_cfg_t      [ NumSessions-1:0]               sess_cfg;
  logic                                            enable;
  logic                                            quiesce;
  logic           [   OutLimitW-1:0]               out_min;
  logic                                            port_idle;
  logic                                            pipe_empty;

  logic                                            kill_valid;
  kill_t                                           kill;
  job_slots_t     [ NumSessions-1:0]               job_killed;
  logic           [ NumSessions-1:0]               fault_pending;

  // registers and descriptor engine
  logic           [ NumSessions-1:0][RingIdxW-1:0] tail;
  logic           [ NumSessions-1:0][RingIdxW-1:0] cpl_count;
  logic                                            doorbell_valid;
  logic           [    SessionW-1:0]               doorbell_session;
  logic           [    RingIdxW-1:0]               doorbell_tail;
  logic           [ NumSessions-1:0][RingIdxW-1:0] head;
  logic                                            cmd_valid;
  sess_cmd_t                                       cmd;
  logic                                            ctx_rd_valid;
  logic           [    SessionW-1:0]               ctx_rd_session;
  sess_ctx_t                                       ctx_rd_data;
  logic                                            cpl_base_rd_valid;
  logic                                            cpl_base_rd_ready;
  logic           [    SessionW-1:0]               cpl_base_rd_session;
  logic           [    AxiAddrW-6:0]               cpl_base_rd_data;
  sess_state_e    [ NumSessions-1:0]               sess_state;
  err_e           [ NumSessions-1:0]               sess_error;
  logic           [ NumSessions-1:0]               reset_done;
  logic           [ NumSessions-1:0]               sess_resetting;
  logic           [ NumSessions-1:0]               sess_busy;
  logic           [ NumSessions-1:0]               sess_clear;
  logic           [ NumSessions-1:0][QuantumW-1:0] sess_avail;
  logic           [ NumSessions-1:0]               sess_rect;
  logic           [ NumSessions-1:0]               resident;

  // scheduler
  logic                                            grant_valid;
  logic                                            grant_ready;
  grant_t                                          grant;
  logic                                            quantum_end_valid;
  grant_t                                          quantum_end;

  // faults
  logic                                            fault_valid;
  logic                                            fault_ready;
  fault_t                                          fault;

  // completions
  logic                                            cpl_valid;
  cpl_event_t                                      cpl;
  logic                                            retire_valid;
  logic           [    SessionW-1:0]               retire_session;
  logic                                            job_done_valid;
  job_done_t                                       job_done;
  logic                                            perf_sb;

  // AXI clients
  logic           [NumRdClients-1:0]               rd_req_valid;
  logic           [NumRdClients-1:0]               rd_req_ready;
  axi_rd_req_t    [NumRdClients-1:0]               rd_req;
  logic           [NumRdClients-1:0]               rd_rsp_valid;
  axi_rd_rsp_t    [NumRdClients-1:0]               rd_rsp;
  logic           [NumWrClients-1:0]               wr_req_valid;
  logic           [NumWrClients-1:0]               wr_req_ready;
  axi_wr_req_t    [NumWrClients-1:0]               wr_req;
  logic           [NumWrClients-1:0]               wr_dat_valid;
  logic           [NumWrClients-1:0]               wr_dat_ready;
  axi_wr_dat_t    [NumWrClients-1:0]               wr_dat;
  logic           [NumWrClients-1:0]               wr_rsp_valid;
  axi_wr_rsp_t    [NumWrClients-1:0]               wr_rsp;

  // token chain
  logic                                            desc_tok_valid;
  logic                                            desc_tok_ready;
  sb_token_t                                       desc_tok;
  logic                                            cache_tok_valid;
  logic                                            cache_tok_ready;
  sb_token_t                                       cache_tok;
  logic                                            source_tok_valid;
  logic                                            source_tok_ready;
  sb_token_t                                       source_tok;
  logic                                            coarse_tok_valid;
  logic                                            coarse_tok_ready;
  sb_token_t                                       coarse_tok;
  cand_list_t                                      coarse_cands;
  quad_list_t                                      coarse_quads;
  block_centers_t                                  coarse_blocks;
  logic                                            intref_tok_valid;
  logic                                            intref_tok_ready;
  sb_token_t                                       intref_tok;
  block_centers_t                                  intref_blocks;
  logic                                            intref_part_valid;
  logic                                            intref_part_ready;
  part_result_t                                    intref_part;
  logic                                            frac_tok_valid;
  logic                                            frac_tok_ready;
  sb_token_t                                       frac_tok;
  logic                                            frac_part_valid;
  logic                                            frac_part_ready;
  part_result_t                                    frac_part;

  // storage ports
  logic                                            avg_rd_valid;
  avg_rd_req_t                                     avg_rd;
  avg_row_t                                        avg_rd_data;
  logic                                            src_a_rd_valid;
  src_rd_req_t                                     src_a_rd;
  source_rows_t                                    src_a_rd_data;
  logic                                            src_b_rd_valid;
  src_rd_req_t                                     src_b_rd;
  source_rows_t                                    src_b_rd_data;
  logic                                            reg_a_rd_valid;
  region_rd_req_t                                  reg_a_rd;
  region_rows_t                                    reg_a_rd_data;
  logic                                            reg_b_rd_valid;
  region_rd_req_t                                  reg_b_rd;
  region_rows_t                                    reg_b_rd_data;
  logic                                            win_req_valid;
  win_req_t                                        win_req;
  logic                                            win_ready;
  logic                                            cand_rd_valid;
  cand_rd_req_t                                    cand_rd;
  sample_row64_t                                   cand_rd_data;
  logic                                            copy_req_valid;
  logic                                            copy_req_ready;
  copy_req_t                                       copy_req;
  logic                                            copy_ab_done;
  logic                                            copy_block_done;
  logic                                            copy_abort;
  logic                                            part_done_valid;
  logic           [  PartitionW-1:0]               part_done;
  logic                                            region_free_valid;
  logic                                            region_free;
  logic                                            slot_free_valid;
  logic           [ SourceSlotW-1:0]               slot_free;
  logic                                            pred_wr_valid;
  pred_wr_t                                        pred_wr;

  // interpolator lanes
  logic           [             1:0]               interp_req_valid;
  interp_req_t    [             1:0]               interp_req;
  logic           [             1:0]               interp_rsp_valid;
  interp_rsp_t    [             1:0]               interp_rsp;

  // ==========================================================================
  // Registers
  // ==========================================================================

  // The block is idle when the port has nothing outstanding and no token or
  // descriptor fetch is in flight.
  mme_regs u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .apb_psel_i           (apb_psel_i),
      .apb_penable_i        (apb_penable_i),
      .apb_pwrite_i         (apb_pwrite_i),
      .apb_paddr_i          (apb_paddr_i),
      .apb_pwdata_i         (apb_pwdata_i),
      .apb_pstrb_i          (apb_pstrb_i),
      .apb_pprot_i          (apb_pprot_i),
      .apb_prdata_o         (apb_prdata_o),
      .apb_pready_o         (apb_pready_o),
      .apb_pslverr_o        (apb_pslverr_o),
      .irq_o                (irq_o),
      .sess_cfg_o           (sess_cfg),
      .enable_o             (enable),
      .quiesce_o            (quiesce),
      .out_min_o            (out_min),
      .idle_i               (port_idle && pipe_empty),
      .tail_o               (tail),
      .cpl_count_o          (cpl_count),
      .doorbell_valid_o     (doorbell_valid),
      .doorbell_session_o   (doorbell_session),
      .doorbell_tail_o      (doorbell_tail),
      .cmd_valid_o          (cmd_valid),
      .cmd_o                (cmd),
      .ctx_rd_valid_i       (ctx_rd_valid),
      .ctx_rd_session_i     (ctx_rd_session),
      .ctx_rd_data_o        (ctx_rd_data),
      .cpl_base_rd_valid_i  (cpl_base_rd_valid),
      .cpl_base_rd_ready_o  (cpl_base_rd_ready),
      .cpl_base_rd_session_i(cpl_base_rd_session),
      .cpl_base_rd_data_o   (cpl_base_rd_data),
      .head_i               (head),
      .state_i              (sess_state),
      .error_i              (sess_error),
      .reset_done_i         (reset_done),
      .cpl_valid_i          (cpl_valid),
      .cpl_i                (cpl),
      .perf_sb_i            (perf_sb)
  );

  // ==========================================================================
  // Descriptor engine
  // ==========================================================================

  mme_desc u_desc (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .sess_cfg_i         (sess_cfg),
      .quiesce_i          (quiesce),
      .tail_i             (tail),
      .cpl_count_i        (cpl_count),
      .doorbell_valid_i   (doorbell_valid),
      .doorbell_session_i (doorbell_session),
      .doorbell_tail_i    (doorbell_tail),
      .cmd_valid_i        (cmd_valid),
      .cmd_i              (cmd),
      .ctx_rd_valid_o     (ctx_rd_valid),
      .ctx_rd_session_o   (ctx_rd_session),
      .ctx_rd_data_i      (ctx_rd_data),
      .head_o             (head),
      .state_o            (sess_state),
      .error_o            (sess_error),
      .reset_done_o       (reset_done),
      .rd_req_valid_o     (rd_req_valid[RdClientDesc]),
      .rd_req_ready_i     (rd_req_ready[RdClientDesc]),
      .rd_req_o           (rd_req[RdClientDesc]),
      .rd_rsp_valid_i     (rd_rsp_valid[RdClientDesc]),
      .rd_rsp_i           (rd_rsp[RdClientDesc]),
      .sess_avail_o       (sess_avail),
      .sess_rect_o        (sess_rect),
      .grant_valid_i      (grant_valid),
      .grant_ready_o      (grant_ready),
      .grant_i            (grant),
      .quantum_end_valid_o(quantum_end_valid),
      .quantum_end_o      (quantum_end),
      .sess_clear_o       (sess_clear),
      .fault_valid_i      (fault_valid),
      .fault_ready_o      (fault_ready),
      .fault_i            (fault),
      .fault_pending_i    (fault_pending),
      .kill_valid_o       (kill_valid),
      .kill_o             (kill),
      .killed_o           (job_killed),
      .out_tok_valid_o    (desc_tok_valid),
      .out_tok_ready_i    (desc_tok_ready),
      .out_tok_o          (desc_tok),
      .retire_valid_i     (retire_valid),
      .retire_session_i   (retire_session),
      .job_done_valid_i   (job_done_valid),
      .job_done_i         (job_done),
      .sess_resetting_o   (sess_resetting),
      .sess_busy_i        (sess_busy),
      .pipe_empty_o       (pipe_empty)
  );

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  sess_cfg_t                sched_cfg     [NumSessions];
  logic      [QuantumW-1:0] sched_avail   [NumSessions];
  logic                     sched_resident[NumSessions];
  logic                     sched_rect    [NumSessions];
  logic                     sched_clear   [NumSessions];

  for (genvar session = 0; session < NumSessions; session++) begin : g_sched_view
    assign sched_cfg[session]      = sess_cfg[session];
    assign sched_avail[session]    = sess_avail[session];
    assign sched_resident[session] = resident[session];
    assign sched_rect[session]     = sess_rect[session];
    assign sched_clear[session]    = sess_clear[session];
  end

  mme_sched #(
      .NumSess(NumSessions)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .sess_cfg_i         (sched_cfg),
      .enable_i           (enable),
      .quiesce_i          (quiesce),
      .sess_avail_i       (sched_avail),
      .resident_i         (sched_resident),
      .sess_rect_i        (sched_rect),
      .sess_clear_i       (sched_clear),
      .grant_valid_o      (grant_valid),
      .grant_ready_i      (grant_ready),
      .grant_o            (grant),
      .quantum_end_valid_i(quantum_end_valid),
      .quantum_end_i      (quantum_end)
  );

  // ==========================================================================
  // Reference cache
  // ==========================================================================

  mme_refcache u_refcache (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .kill_valid_i     (kill_valid),
      .kill_i           (kill),
      .in_tok_valid_i   (desc_tok_valid),
      .in_tok_ready_o   (desc_tok_ready),
      .in_tok_i         (desc_tok),
      .out_tok_valid_o  (cache_tok_valid),
      .out_tok_ready_i  (cache_tok_ready),
      .out_tok_o        (cache_tok),
      .rd_req_valid_o   (rd_req_valid[RdClientRefFill]),
      .rd_req_ready_i   (rd_req_ready[RdClientRefFill]),
      .rd_req_o         (rd_req[RdClientRefFill]),
      .rd_rsp_valid_i   (rd_rsp_valid[RdClientRefFill]),
      .rd_rsp_i         (rd_rsp[RdClientRefFill]),
      .resident_o       (resident),
      .win_req_valid_i  (win_req_valid),
      .win_req_i        (win_req),
      .win_ready_o      (win_ready),
      .cand_rd_valid_i  (cand_rd_valid),
      .cand_rd_i        (cand_rd),
      .cand_rd_data_o   (cand_rd_data),
      .copy_req_valid_i (copy_req_valid),
      .copy_req_ready_o (copy_req_ready),
      .copy_req_i       (copy_req),
      .copy_ab_done_o   (copy_ab_done),
      .copy_block_done_o(copy_block_done),
      .copy_abort_i     (copy_abort),
      .part_done_valid_i(part_done_valid),
      .part_done_i      (part_done),
      .reg_a_rd_valid_i (reg_a_rd_valid),
      .reg_a_rd_i       (reg_a_rd),
      .reg_a_rd_data_o  (reg_a_rd_data),
      .reg_b_rd_valid_i (reg_b_rd_valid),
      .reg_b_rd_i       (reg_b_rd),
      .reg_b_rd_data_o  (reg_b_rd_data)
  );

  // ==========================================================================
  // Source unit
  // ==========================================================================

  mme_source u_source (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .in_tok_valid_i   (cache_tok_valid),
      .in_tok_ready_o   (cache_tok_ready),
      .in_tok_i         (cache_tok),
      .out_tok_valid_o  (source_tok_valid),
      .out_tok_ready_i  (source_tok_ready),
      .out_tok_o        (source_tok),
      .kill_valid_i     (kill_valid),
      .kill_i           (kill),
      .rd_req_valid_o   (rd_req_valid[RdClientSource]),
      .rd_req_ready_i   (rd_req_ready[RdClientSource]),
      .rd_req_o         (rd_req[RdClientSource]),
      .rd_rsp_valid_i   (rd_rsp_valid[RdClientSource]),
      .rd_rsp_i         (rd_rsp[RdClientSource]),
      .wr_req_valid_o   (wr_req_valid[WrClientAvg]),
      .wr_req_ready_i   (wr_req_ready[WrClientAvg]),
      .wr_req_o         (wr_req[WrClientAvg]),
      .wr_dat_valid_o   (wr_dat_valid[WrClientAvg]),
      .wr_dat_ready_i   (wr_dat_ready[WrClientAvg]),
      .wr_dat_o         (wr_dat[WrClientAvg]),
      .wr_rsp_valid_i   (wr_rsp_valid[WrClientAvg]),
      .wr_rsp_i         (wr_rsp[WrClientAvg]),
      .avg_rd_valid_i   (avg_rd_valid),
      .avg_rd_i         (avg_rd),
      .avg_rd_data_o    (avg_rd_data),
      .src_a_rd_valid_i (src_a_rd_valid),
      .src_a_rd_i       (src_a_rd),
      .src_a_rd_data_o  (src_a_rd_data),
      .src_b_rd_valid_i (src_b_rd_valid),
      .src_b_rd_i       (src_b_rd),
      .src_b_rd_data_o  (src_b_rd_data),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free)
  );

  // ==========================================================================
  // Coarse search
  // ==========================================================================

  mme_coarse u_coarse (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .in_tok_valid_i (source_tok_valid),
      .in_tok_ready_o (source_tok_ready),
      .in_tok_i       (source_tok),
      .out_tok_valid_o(coarse_tok_valid),
      .out_tok_ready_i(coarse_tok_ready),
      .out_tok_o      (coarse_tok),
      .out_cands_o    (coarse_cands),
      .out_quads_o    (coarse_quads),
      .out_blocks_o   (coarse_blocks),
      .kill_valid_i   (kill_valid),
      .kill_i         (kill),
      .rd_req_valid_o (rd_req_valid[RdClientCoarse]),
      .rd_req_ready_i (rd_req_ready[RdClientCoarse]),
      .rd_req_o       (rd_req[RdClientCoarse]),
      .rd_rsp_valid_i (rd_rsp_valid[RdClientCoarse]),
      .rd_rsp_i       (rd_rsp[RdClientCoarse]),
      .avg_rd_valid_o (avg_rd_valid),
      .avg_rd_o       (avg_rd),
      .avg_rd_data_i  (avg_rd_data),
      .pred_wr_valid_i(pred_wr_valid),
      .pred_wr_i      (pred_wr)
  );

  // ==========================================================================
  // Integer refinement
  // ==========================================================================

  mme_intref u_intref (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .kill_valid_i       (kill_valid),
      .kill_i             (kill),
      .in_tok_valid_i     (coarse_tok_valid),
      .in_tok_ready_o     (coarse_tok_ready),
      .in_tok_i           (coarse_tok),
      .in_cands_i         (coarse_cands),
      .in_quads_i         (coarse_quads),
      .in_blocks_i        (coarse_blocks),
      .out_tok_valid_o    (intref_tok_valid),
      .out_tok_ready_i    (intref_tok_ready),
      .out_tok_o          (intref_tok),
      .out_blocks_o       (intref_blocks),
      .out_part_valid_o   (intref_part_valid),
      .out_part_ready_i   (intref_part_ready),
      .out_part_o         (intref_part),
      .win_req_valid_o    (win_req_valid),
      .win_req_o          (win_req),
      .win_ready_i        (win_ready),
      .cand_rd_valid_o    (cand_rd_valid),
      .cand_rd_o          (cand_rd),
      .cand_rd_data_i     (cand_rd_data),
      .copy_req_valid_o   (copy_req_valid),
      .copy_req_ready_i   (copy_req_ready),
      .copy_req_o         (copy_req),
      .copy_ab_done_i     (copy_ab_done),
      .copy_block_done_i  (copy_block_done),
      .copy_abort_o       (copy_abort),
      .part_done_valid_o  (part_done_valid),
      .part_done_o        (part_done),
      .reg_rd_valid_o     (reg_a_rd_valid),
      .reg_rd_o           (reg_a_rd),
      .reg_rd_data_i      (reg_a_rd_data),
      .src_rd_valid_o     (src_a_rd_valid),
      .src_rd_o           (src_a_rd),
      .src_rd_data_i      (src_a_rd_data),
      .region_free_valid_i(region_free_valid),
      .region_free_i      (region_free),
      .pred_wr_valid_o    (pred_wr_valid),
      .pred_wr_o          (pred_wr)
  );

  // ==========================================================================
  // Fractional search and interpolator
  // ==========================================================================

  mme_frac #(
      .InterpLatency(InterpPipeLatency)
  ) u_frac (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .kill_valid_i       (kill_valid),
      .kill_i             (kill),
      .in_tok_valid_i     (intref_tok_valid),
      .in_tok_ready_o     (intref_tok_ready),
      .in_tok_i           (intref_tok),
      .in_blocks_i        (intref_blocks),
      .in_part_valid_i    (intref_part_valid),
      .in_part_ready_o    (intref_part_ready),
      .in_part_i          (intref_part),
      .out_tok_valid_o    (frac_tok_valid),
      .out_tok_ready_i    (frac_tok_ready),
      .out_tok_o          (frac_tok),
      .out_part_valid_o   (frac_part_valid),
      .out_part_ready_i   (frac_part_ready),
      .out_part_o         (frac_part),
      .reg_rd_valid_o     (reg_b_rd_valid),
      .reg_rd_o           (reg_b_rd),
      .reg_rd_data_i      (reg_b_rd_data),
      .src_rd_valid_o     (src_b_rd_valid),
      .src_rd_o           (src_b_rd),
      .src_rd_data_i      (src_b_rd_data),
      .interp_valid_o     (interp_req_valid),
      .interp_req_o       (interp_req),
      .interp_valid_i     (interp_rsp_valid),
      .interp_rsp_i       (interp_rsp),
      .region_free_valid_o(region_free_valid),
      .region_free_o      (region_free),
      .slot_free_valid_o  (slot_free_valid),
      .slot_free_o        (slot_free)
  );

  mme_interp u_interp (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .lane_valid_i(interp_req_valid),
      .lane_req_i  (interp_req),
      .lane_valid_o(interp_rsp_valid),
      .lane_rsp_o  (interp_rsp)
  );

  // ==========================================================================
  // Result writer
  // ==========================================================================

  mme_result u_result (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .kill_valid_i         (kill_valid),
      .kill_i               (kill),
      .fault_pending_i      (fault_pending),
      .fault_ready_i        (fault_ready),
      .in_tok_valid_i       (frac_tok_valid),
      .in_tok_ready_o       (frac_tok_ready),
      .in_tok_i             (frac_tok),
      .in_part_valid_i      (frac_part_valid),
      .in_part_ready_o      (frac_part_ready),
      .in_part_i            (frac_part),
      .wr_req_valid_o       (wr_req_valid[WrClientResult]),
      .wr_req_ready_i       (wr_req_ready[WrClientResult]),
      .wr_req_o             (wr_req[WrClientResult]),
      .wr_dat_valid_o       (wr_dat_valid[WrClientResult]),
      .wr_dat_ready_i       (wr_dat_ready[WrClientResult]),
      .wr_dat_o             (wr_dat[WrClientResult]),
      .wr_rsp_valid_i       (wr_rsp_valid[WrClientResult]),
      .wr_rsp_i             (wr_rsp[WrClientResult]),
      .sess_cfg_i           (sess_cfg),
      .cpl_base_rd_valid_o  (cpl_base_rd_valid),
      .cpl_base_rd_ready_i  (cpl_base_rd_ready),
      .cpl_base_rd_session_o(cpl_base_rd_session),
      .cpl_base_rd_data_i   (cpl_base_rd_data),
      .sess_resetting_i     (sess_resetting),
      .cpl_valid_o          (cpl_valid),
      .cpl_o                (cpl),
      .retire_valid_o       (retire_valid),
      .retire_session_o     (retire_session),
      .job_done_valid_o     (job_done_valid),
      .job_done_o           (job_done),
      .perf_sb_o            (perf_sb)
  );

  // ==========================================================================
  // Firewall and AXI port
  // ==========================================================================

  logic        port_rd_req_valid[NumRdClients];
  logic        port_rd_req_ready[NumRdClients];
  axi_rd_req_t port_rd_req      [NumRdClients];
  logic        port_rd_rsp_valid[NumRdClients];
  axi_rd_rsp_t port_rd_rsp      [NumRdClients];
  logic        port_wr_req_valid[NumWrClients];
  logic        port_wr_req_ready[NumWrClients];
  axi_wr_req_t port_wr_req      [NumWrClients];
  logic        port_wr_dat_valid[NumWrClients];
  logic        port_wr_dat_ready[NumWrClients];
  axi_wr_dat_t port_wr_dat      [NumWrClients];
  logic        port_wr_rsp_valid[NumWrClients];
  axi_wr_rsp_t port_wr_rsp      [NumWrClients];
  sess_cfg_t   port_cfg         [ NumSessions];
  logic        port_busy        [ NumSessions];

  for (genvar client = 0; client < NumRdClients; client++) begin : g_rd_client
    assign port_rd_req_valid[client] = rd_req_valid[client];
    assign port_rd_req[client]       = rd_req[client];
    assign rd_req_ready[client]      = port_rd_req_ready[client];
    assign rd_rsp_valid[client]      = port_rd_rsp_valid[client];
    assign rd_rsp[client]            = port_rd_rsp[client];
  end

  for (genvar client = 0; client < NumWrClients; client++) begin : g_wr_client
    assign port_wr_req_valid[client] = wr_req_valid[client];
    assign port_wr_req[client]       = wr_req[client];
    assign wr_req_ready[client]      = port_wr_req_ready[client];
    assign port_wr_dat_valid[client] = wr_dat_valid[client];
    assign port_wr_dat[client]       = wr_dat[client];
    assign wr_dat_ready[client]      = port_wr_dat_ready[client];
    assign wr_rsp_valid[client]      = port_wr_rsp_valid[client];
    assign wr_rsp[client]            = port_wr_rsp[client];
  end

  for (genvar session = 0; session < NumSessions; session++) begin : g_port_view
    assign port_cfg[session]  = sess_cfg[session];
    assign sess_busy[session] = port_busy[session];
  end

  mme_axi_port u_axi_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .rd_req_valid_i (port_rd_req_valid),
      .rd_req_ready_o (port_rd_req_ready),
      .rd_req_i       (port_rd_req),
      .rd_rsp_valid_o (port_rd_rsp_valid),
      .rd_rsp_o       (port_rd_rsp),
      .wr_req_valid_i (port_wr_req_valid),
      .wr_req_ready_o (port_wr_req_ready),
      .wr_req_i       (port_wr_req),
      .wr_dat_valid_i (port_wr_dat_valid),
      .wr_dat_ready_o (port_wr_dat_ready),
      .wr_dat_i       (port_wr_dat),
      .wr_rsp_valid_o (port_wr_rsp_valid),
      .wr_rsp_o       (port_wr_rsp),
      .sess_cfg_i     (port_cfg),
      .out_min_i      (out_min),
      .killed_i       (job_killed),
      .done_valid_i   (job_done_valid),
      .done_i         (job_done),
      .fault_valid_o  (fault_valid),
      .fault_ready_i  (fault_ready),
      .fault_o        (fault),
      .fault_pending_o(fault_pending),
      .sess_busy_o    (port_busy),
      .idle_o         (port_idle),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awqos_o  (m_axi_awqos_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o (m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arqos_o  (m_axi_arqos_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // No VALID or READY toward the interconnect while reset is asserted. The
  // check starts one clock into reset, because flops start from random values.
  `MME_ASSERT(a_reset_quiet_ar, !rst_ni && !rst_n ##1 !rst_ni |-> !m_axi_arvalid_o, clk_i, 1'b1)
  `MME_ASSERT(a_reset_quiet_aw,
              !rst_ni && !rst_n ##1 !rst_ni |-> !m_axi_awvalid_o && !m_axi_wvalid_o, clk_i, 1'b1)
  `MME_ASSERT(a_reset_quiet_ready,
              !rst_ni && !rst_n ##1 !rst_ni |-> !m_axi_rready_o && !m_axi_bready_o && !apb_pready_o,
              clk_i, 1'b1)
  `MME_ASSERT_KNOWN(a_known_arvalid, m_axi_arvalid_o, clk_i, rst_n)
  `MME_ASSERT_KNOWN(a_known_awvalid, m_axi_awvalid_o, clk_i, rst_n)
  `MME_ASSERT_KNOWN(a_known_wvalid, m_axi_wvalid_o, clk_i, rst_n)
  `MME_ASSERT_KNOWN(a_known_irq, irq_o, clk_i, rst_n)

endmodule
