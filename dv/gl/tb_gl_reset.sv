// ============================================================================
// tb_gl_reset.sv : control outputs of a unit netlist after reset from X
// ============================================================================

`timescale 1ns / 1ps

module tb_gl_reset;

  localparam int unsigned XCycles     = 4;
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

`ifdef GL_RESULT
  localparam int unsigned NumControl = 9;
  wire [NumControl-1:0] control;

  mme_result dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .kill_valid_i        (1'b0),
    .kill_i              ('0),
    .in_tok_valid_i      (1'b0),
    .in_tok_ready_o      (control[0]),
    .in_tok_i            ('0),
    .in_part_valid_i     (1'b0),
    .in_part_ready_o     (control[1]),
    .in_part_i           ('0),
    .wr_req_valid_o      (control[2]),
    .wr_req_ready_i      (1'b0),
    .wr_req_o            (),
    .wr_dat_valid_o      (control[3]),
    .wr_dat_ready_i      (1'b0),
    .wr_dat_o            (),
    .wr_rsp_valid_i      (1'b0),
    .wr_rsp_i            ('0),
    .sess_cfg_i          ('0),
    .cpl_base_rd_valid_o (control[4]),
    .cpl_base_rd_ready_i (1'b0),
    .cpl_base_rd_session_o(),
    .cpl_base_rd_data_i  ('0),
    .sess_resetting_i    ('0),
    .cpl_valid_o         (control[5]),
    .cpl_o               (),
    .retire_valid_o      (control[6]),
    .retire_session_o    (),
    .job_done_valid_o    (control[7]),
    .job_done_o          (),
    .perf_sb_o           (control[8])
  );
`elsif GL_SCHED
  localparam int unsigned NumControl = 1;
  wire [NumControl-1:0] control;

  mme_sched dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .sess_cfg_i          ('0),
    .enable_i            (1'b0),
    .quiesce_i           (1'b0),
    .sess_avail_i        ('0),
    .resident_i          ('0),
    .sess_clear_i        ('0),
    .grant_valid_o       (control[0]),
    .grant_ready_i       (1'b0),
    .grant_o             (),
    .quantum_end_valid_i (1'b0),
    .quantum_end_i       ('0)
  );
`elsif GL_DESC
  localparam int unsigned NumControl = 9;
  wire [NumControl-1:0] control;

  mme_desc dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .sess_cfg_i          ('0),
    .quiesce_i           (1'b0),
    .tail_i              ('0),
    .cpl_count_i         ('0),
    .cmd_valid_i         (1'b0),
    .cmd_i               ('0),
    .ctx_rd_valid_o      (control[0]),
    .ctx_rd_session_o    (),
    .ctx_rd_data_i       ('0),
    .head_o              (),
    .state_o             (),
    .error_o             (),
    .reset_done_o        (),
    .rd_req_valid_o      (control[1]),
    .rd_req_ready_i      (1'b0),
    .rd_req_o            (),
    .rd_rsp_valid_i      (1'b0),
    .rd_rsp_i            ('0),
    .sess_avail_o        (),
    .grant_valid_i       (1'b0),
    .grant_ready_o       (control[2]),
    .grant_i             ('0),
    .quantum_end_valid_o (control[3]),
    .quantum_end_o       (),
    .sess_clear_o        (),
    .fault_valid_i       (1'b0),
    .fault_ready_o       (control[4]),
    .fault_i             ('0),
    .fault_pending_i     ('0),
    .kill_valid_o        (control[5]),
    .kill_o              (),
    .killed_o            (),
    .out_tok_valid_o     (control[6]),
    .out_tok_ready_i     (1'b0),
    .out_tok_o           (),
    .retire_valid_i      (1'b0),
    .retire_session_i    ('0),
    .job_done_valid_i    (1'b0),
    .job_done_i          ('0),
    .sess_resetting_o    (),
    .sess_busy_i         ('0),
    .pipe_empty_o        (control[7])
  );
  assign control[8] = 1'b0;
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
      $display("PASS %0d control outputs known for %0d cycles after reset", NumControl, CheckCycles);
    end else begin
      $display("FAIL control outputs unknown in %0d of %0d cycles after reset", unknown, CheckCycles);
    end
    $finish;
  end

endmodule
