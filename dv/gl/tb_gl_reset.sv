// ============================================================================
// tb_gl_reset.sv : control outputs of a unit netlist after reset from X
// ============================================================================

`timescale 1ns / 1ps

module tb_gl_reset;

  // session count of the full-size netlists
  localparam int unsigned Sessions = 32;
  localparam int unsigned XCycles = 4;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 32;

  // clock and reset
  // Every register and the reset start unknown, and every other input is
  // held at its idle value of zero.
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Unit under test
  // ==========================================================================

`ifdef GL_REGS
  localparam int unsigned NumControl = Sessions + 6;
  wire [NumControl-1:0] control;

  mme_regs dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .apb_psel_i           (1'b0),
      .apb_penable_i        (1'b0),
      .apb_pwrite_i         (1'b0),
      .apb_paddr_i          ('0),
      .apb_pwdata_i         ('0),
      .apb_pstrb_i          ('0),
      .apb_pprot_i          ('0),
      .apb_prdata_o         (),
      .apb_pready_o         (control[0]),
      .apb_pslverr_o        (control[1]),
      .irq_o                (control[Sessions+5:6]),
      .sess_cfg_o           (),
      .enable_o             (control[2]),
      .quiesce_o            (control[3]),
      .out_min_o            (),
      .idle_i               (1'b0),
      .tail_o               (),
      .cpl_count_o          (),
      .doorbell_valid_o     (),
      .doorbell_session_o   (),
      .doorbell_tail_o      (),
      .cmd_valid_o          (control[4]),
      .cmd_o                (),
      .ctx_rd_valid_i       (1'b0),
      .ctx_rd_session_i     ('0),
      .ctx_rd_data_o        (),
      .head_i               ('0),
      .state_i              ('0),
      .error_i              ('0),
      .reset_done_i         ('0),
      .cpl_base_rd_valid_i  (1'b0),
      .cpl_base_rd_ready_o  (control[5]),
      .cpl_base_rd_session_i('0),
      .cpl_base_rd_data_o   (),
      .cpl_valid_i          (1'b0),
      .cpl_i                ('0),
      .perf_sb_i            (1'b0)
  );
`elsif GL_DESC
  localparam int unsigned NumControl = 3 * Sessions + 8;
  wire [NumControl-1:0] control;

  mme_desc dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .sess_cfg_i         ('0),
      .quiesce_i          (1'b0),
      .tail_i             ('0),
      .cpl_count_i        ('0),
      .doorbell_valid_i   (1'b0),
      .doorbell_session_i ('0),
      .doorbell_tail_i    ('0),
      .cmd_valid_i        (1'b0),
      .cmd_i              ('0),
      .ctx_rd_valid_o     (control[0]),
      .ctx_rd_session_o   (),
      .ctx_rd_data_i      ('0),
      .head_o             (),
      .state_o            (),
      .error_o            (),
      .reset_done_o       (control[Sessions+7:8]),
      .rd_req_valid_o     (control[1]),
      .rd_req_ready_i     (1'b0),
      .rd_req_o           (),
      .rd_rsp_valid_i     (1'b0),
      .rd_rsp_i           ('0),
      .sess_avail_o       (),
      .grant_valid_i      (1'b0),
      .grant_ready_o      (control[2]),
      .grant_i            ('0),
      .quantum_end_valid_o(control[3]),
      .quantum_end_o      (),
      .sess_clear_o       (control[2*Sessions+7:Sessions+8]),
      .fault_valid_i      (1'b0),
      .fault_ready_o      (control[4]),
      .fault_i            ('0),
      .fault_pending_i    ('0),
      .kill_valid_o       (control[5]),
      .kill_o             (),
      .killed_o           (),
      .out_tok_valid_o    (control[6]),
      .out_tok_ready_i    (1'b0),
      .out_tok_o          (),
      .retire_valid_i     (1'b0),
      .retire_session_i   ('0),
      .job_done_valid_i   (1'b0),
      .job_done_i         ('0),
      .sess_resetting_o   (control[3*Sessions+7:2*Sessions+8]),
      .sess_busy_i        ('0),
      .pipe_empty_o       (control[7])
  );
`elsif GL_SCHED
  localparam int unsigned NumControl = 1;
  wire [NumControl-1:0] control;

  mme_sched dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .sess_cfg_i         ('0),
      .enable_i           (1'b0),
      .quiesce_i          (1'b0),
      .sess_avail_i       ('0),
      .resident_i         ('0),
      .sess_clear_i       ('0),
      .grant_valid_o      (control[0]),
      .grant_ready_i      (1'b0),
      .grant_o            (),
      .quantum_end_valid_i(1'b0),
      .quantum_end_i      ('0)
  );
`elsif GL_REFCACHE
  localparam int unsigned NumControl = Sessions + 7;
  wire [NumControl-1:0] control;

  mme_refcache dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .kill_valid_i     (1'b0),
      .kill_i           ('0),
      .in_tok_valid_i   (1'b0),
      .in_tok_ready_o   (control[0]),
      .in_tok_i         ('0),
      .out_tok_valid_o  (control[1]),
      .out_tok_ready_i  (1'b0),
      .out_tok_o        (),
      .rd_req_valid_o   (control[2]),
      .rd_req_ready_i   (1'b0),
      .rd_req_o         (),
      .rd_rsp_valid_i   (1'b0),
      .rd_rsp_i         ('0),
      .resident_o       (control[Sessions+6:7]),
      .win_req_valid_i  (1'b0),
      .win_req_i        ('0),
      .win_ready_o      (control[3]),
      .cand_rd_valid_i  (1'b0),
      .cand_rd_i        ('0),
      .cand_rd_data_o   (),
      .copy_req_valid_i (1'b0),
      .copy_req_ready_o (control[4]),
      .copy_req_i       ('0),
      .copy_ab_done_o   (control[5]),
      .copy_block_done_o(control[6]),
      .copy_abort_i     (1'b0),
      .part_done_valid_i(1'b0),
      .part_done_i      ('0),
      .reg_a_rd_valid_i (1'b0),
      .reg_a_rd_i       ('0),
      .reg_a_rd_data_o  (),
      .reg_b_rd_valid_i (1'b0),
      .reg_b_rd_i       ('0),
      .reg_b_rd_data_o  ()
  );
`elsif GL_SOURCE
  localparam int unsigned NumControl = 5;
  wire [NumControl-1:0] control;

  mme_source dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .in_tok_valid_i   (1'b0),
      .in_tok_ready_o   (control[0]),
      .in_tok_i         ('0),
      .out_tok_valid_o  (control[1]),
      .out_tok_ready_i  (1'b0),
      .out_tok_o        (),
      .kill_valid_i     (1'b0),
      .kill_i           ('0),
      .rd_req_valid_o   (control[2]),
      .rd_req_ready_i   (1'b0),
      .rd_req_o         (),
      .rd_rsp_valid_i   (1'b0),
      .rd_rsp_i         ('0),
      .wr_req_valid_o   (control[3]),
      .wr_req_ready_i   (1'b0),
      .wr_req_o         (),
      .wr_dat_valid_o   (control[4]),
      .wr_dat_ready_i   (1'b0),
      .wr_dat_o         (),
      .wr_rsp_valid_i   (1'b0),
      .wr_rsp_i         ('0),
      .avg_rd_valid_i   (1'b0),
      .avg_rd_i         ('0),
      .avg_rd_data_o    (),
      .src_a_rd_valid_i (1'b0),
      .src_a_rd_i       ('0),
      .src_a_rd_data_o  (),
      .src_b_rd_valid_i (1'b0),
      .src_b_rd_i       ('0),
      .src_b_rd_data_o  (),
      .slot_free_valid_i(1'b0),
      .slot_free_i      ('0)
  );
`elsif GL_COARSE
  localparam int unsigned NumControl = 4;
  wire [NumControl-1:0] control;

  mme_coarse dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_tok_valid_i (1'b0),
      .in_tok_ready_o (control[0]),
      .in_tok_i       ('0),
      .out_tok_valid_o(control[1]),
      .out_tok_ready_i(1'b0),
      .out_tok_o      (),
      .out_cands_o    (),
      .out_quads_o    (),
      .out_blocks_o   (),
      .kill_valid_i   (1'b0),
      .kill_i         ('0),
      .rd_req_valid_o (control[2]),
      .rd_req_ready_i (1'b0),
      .rd_req_o       (),
      .rd_rsp_valid_i (1'b0),
      .rd_rsp_i       ('0),
      .avg_rd_valid_o (control[3]),
      .avg_rd_o       (),
      .avg_rd_data_i  ('0),
      .pred_wr_valid_i(1'b0),
      .pred_wr_i      ('0)
  );
`elsif GL_INTREF
  localparam int unsigned NumControl = 11;
  wire [NumControl-1:0] control;

  mme_intref dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .kill_valid_i       (1'b0),
      .kill_i             ('0),
      .in_tok_valid_i     (1'b0),
      .in_tok_ready_o     (control[0]),
      .in_tok_i           ('0),
      .in_cands_i         ('0),
      .in_quads_i         ('0),
      .in_blocks_i        ('0),
      .out_tok_valid_o    (control[1]),
      .out_tok_ready_i    (1'b0),
      .out_tok_o          (),
      .out_blocks_o       (),
      .out_part_valid_o   (control[2]),
      .out_part_ready_i   (1'b0),
      .out_part_o         (),
      .win_req_valid_o    (control[3]),
      .win_req_o          (),
      .win_ready_i        (1'b0),
      .cand_rd_valid_o    (control[4]),
      .cand_rd_o          (),
      .cand_rd_data_i     ('0),
      .copy_req_valid_o   (control[5]),
      .copy_req_ready_i   (1'b0),
      .copy_req_o         (),
      .copy_ab_done_i     (1'b0),
      .copy_block_done_i  (1'b0),
      .copy_abort_o       (control[10]),
      .part_done_valid_o  (control[6]),
      .part_done_o        (),
      .reg_rd_valid_o     (control[7]),
      .reg_rd_o           (),
      .reg_rd_data_i      ('0),
      .src_rd_valid_o     (control[8]),
      .src_rd_o           (),
      .src_rd_data_i      ('0),
      .region_free_valid_i(1'b0),
      .region_free_i      (1'b0),
      .pred_wr_valid_o    (control[9]),
      .pred_wr_o          ()
  );
`elsif GL_FRAC
  localparam int unsigned NumControl = 10;
  wire [NumControl-1:0] control;

  mme_frac dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .kill_valid_i       (1'b0),
      .kill_i             ('0),
      .in_tok_valid_i     (1'b0),
      .in_tok_ready_o     (control[0]),
      .in_tok_i           ('0),
      .in_blocks_i        ('0),
      .in_part_valid_i    (1'b0),
      .in_part_ready_o    (control[1]),
      .in_part_i          ('0),
      .out_tok_valid_o    (control[2]),
      .out_tok_ready_i    (1'b0),
      .out_tok_o          (),
      .out_part_valid_o   (control[3]),
      .out_part_ready_i   (1'b0),
      .out_part_o         (),
      .reg_rd_valid_o     (control[4]),
      .reg_rd_o           (),
      .reg_rd_data_i      ('0),
      .src_rd_valid_o     (control[5]),
      .src_rd_o           (),
      .src_rd_data_i      ('0),
      .interp_valid_o     (control[7:6]),
      .interp_req_o       (),
      .interp_valid_i     ('0),
      .interp_rsp_i       ('0),
      .region_free_valid_o(control[8]),
      .region_free_o      (),
      .slot_free_valid_o  (control[9]),
      .slot_free_o        ()
  );
`elsif GL_INTERP
  localparam int unsigned NumControl = 2;
  wire [NumControl-1:0] control;

  mme_interp dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .lane_valid_i('0),
      .lane_req_i  ('0),
      .lane_valid_o(control[1:0]),
      .lane_rsp_o  ()
  );
`elsif GL_INTERP_LINE
  // The line has no reset and no control output. Every stage loads zero while
  // reset is asserted and holds it after, so every sample output must be known.
  localparam int unsigned PassStages = 3;
  localparam int unsigned LineOutputs = 8;
  localparam int unsigned SampleW = 10;
  localparam int unsigned NumControl = LineOutputs * SampleW;
  wire [NumControl-1:0] control;

  mme_interp_line dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .load_i   ({PassStages{~rst_n}}),
      .samples_i('0),
      .select_i ('0),
      .bd10_i   (1'b0),
      .samples_o(control)
  );
`elsif GL_RESULT
  localparam int unsigned NumControl = 9;
  wire [NumControl-1:0] control;

  mme_result dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .kill_valid_i         (1'b0),
      .kill_i               ('0),
      .fault_pending_i      ('0),
      .fault_ready_i        (1'b1),
      .in_tok_valid_i       (1'b0),
      .in_tok_ready_o       (control[0]),
      .in_tok_i             ('0),
      .in_part_valid_i      (1'b0),
      .in_part_ready_o      (control[1]),
      .in_part_i            ('0),
      .wr_req_valid_o       (control[2]),
      .wr_req_ready_i       (1'b0),
      .wr_req_o             (),
      .wr_dat_valid_o       (control[3]),
      .wr_dat_ready_i       (1'b0),
      .wr_dat_o             (),
      .wr_rsp_valid_i       (1'b0),
      .wr_rsp_i             ('0),
      .sess_cfg_i           ('0),
      .cpl_base_rd_valid_o  (control[4]),
      .cpl_base_rd_ready_i  (1'b0),
      .cpl_base_rd_session_o(),
      .cpl_base_rd_data_i   ('0),
      .sess_resetting_i     ('0),
      .cpl_valid_o          (control[5]),
      .cpl_o                (),
      .retire_valid_o       (control[6]),
      .retire_session_o     (),
      .job_done_valid_o     (control[7]),
      .job_done_o           (),
      .perf_sb_o            (control[8])
  );
`elsif GL_AXI_PORT
  localparam int unsigned RdClients = 4;
  localparam int unsigned WrClients = 2;
  localparam int unsigned NumControl = 2 * RdClients + 3 * WrClients + 2 * Sessions + 8;
  wire [NumControl-1:0] control;

  mme_axi_port dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rd_req_valid_i('0),
      .rd_req_ready_o(control[RdClients-1:0]),
      .rd_req_i('0),
      .rd_rsp_valid_o(control[2*RdClients-1:RdClients]),
      .rd_rsp_o(),
      .wr_req_valid_i('0),
      .wr_req_ready_o(control[2*RdClients+WrClients-1:2*RdClients]),
      .wr_req_i('0),
      .wr_dat_valid_i('0),
      .wr_dat_ready_o(control[2*RdClients+2*WrClients-1:2*RdClients+WrClients]),
      .wr_dat_i('0),
      .wr_rsp_valid_o(control[2*RdClients+3*WrClients-1:2*RdClients+2*WrClients]),
      .wr_rsp_o(),
      .sess_cfg_i('0),
      .out_min_i('0),
      .killed_i('0),
      .done_valid_i(1'b0),
      .done_i('0),
      .fault_valid_o(control[NumControl-8]),
      .fault_ready_i(1'b0),
      .fault_o(),
      .fault_pending_o(control[2*RdClients+3*WrClients+Sessions-1:2*RdClients+3*WrClients]),
      .sess_busy_o(control[2*RdClients+3*WrClients+2*Sessions-1:2*RdClients+3*WrClients+Sessions]),
      .idle_o(control[NumControl-7]),
      .m_axi_awid_o(),
      .m_axi_awaddr_o(),
      .m_axi_awlen_o(),
      .m_axi_awsize_o(),
      .m_axi_awburst_o(),
      .m_axi_awlock_o(),
      .m_axi_awcache_o(),
      .m_axi_awprot_o(),
      .m_axi_awqos_o(),
      .m_axi_awvalid_o(control[NumControl-6]),
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o(),
      .m_axi_wstrb_o(),
      .m_axi_wlast_o(control[NumControl-5]),
      .m_axi_wvalid_o(control[NumControl-4]),
      .m_axi_wready_i(1'b0),
      .m_axi_bid_i('0),
      .m_axi_bresp_i('0),
      .m_axi_bvalid_i(1'b0),
      .m_axi_bready_o(control[NumControl-3]),
      .m_axi_arid_o(),
      .m_axi_araddr_o(),
      .m_axi_arlen_o(),
      .m_axi_arsize_o(),
      .m_axi_arburst_o(),
      .m_axi_arlock_o(),
      .m_axi_arcache_o(),
      .m_axi_arprot_o(),
      .m_axi_arqos_o(),
      .m_axi_arvalid_o(control[NumControl-2]),
      .m_axi_arready_i(1'b0),
      .m_axi_rid_i('0),
      .m_axi_rdata_i('0),
      .m_axi_rresp_i('0),
      .m_axi_rlast_i(1'b0),
      .m_axi_rvalid_i(1'b0),
      .m_axi_rready_o(control[NumControl-1])
  );
`else
  wire control;

  initial $fatal(1, "no unit selected, define GL_<UNIT>");
`endif

  // ==========================================================================
  // Sequence and check
  // ==========================================================================

  int unsigned unknown;

  initial begin
    rst_n   = 1'bx;
    unknown = 0;
    repeat (XCycles) @(posedge clk);
    $display("control outputs %b before reset", control);
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (CheckCycles) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        unknown++;
        $display("control outputs %b at %0t", control, $time);
      end
    end
    if (unknown == 0) begin
      $display("PASS %0d control output bits known for %0d cycles after reset", NumControl,
               CheckCycles);
    end else begin
      $display("FAIL control outputs unknown in %0d of %0d cycles after reset", unknown,
               CheckCycles);
    end
    $finish;
  end

endmodule
