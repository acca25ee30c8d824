// ============================================================================
// tb_mme_common.sv : FIFO, RAM, reset synchronizer and kill rule checks
// ============================================================================


module tb_mme_common;

  localparam int unsigned FifoDepth = 5;
  localparam int unsigned RamDepth  = 64;
  localparam int unsigned RamWidth  = 40;
  localparam int unsigned Cycles    = 20000;
  localparam int unsigned Watchdog  = 100000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // FIFO against a queue
  // ==========================================================================

  typedef logic [15:0] word_t;

  logic  fifo_flush;
  logic  fifo_in_valid;
  logic  fifo_in_ready;
  word_t fifo_in_data;
  logic  fifo_out_valid;
  logic  fifo_out_ready;
  word_t fifo_out_data;
  logic [$clog2(FifoDepth + 1)-1:0] fifo_count;

  mme_fifo #(
    .data_t(word_t),
    .Depth (FifoDepth)
  ) u_fifo (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .flush_i    (fifo_flush),
    .in_valid_i (fifo_in_valid),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (fifo_in_data),
    .out_valid_o(fifo_out_valid),
    .out_ready_i(fifo_out_ready),
    .out_data_o (fifo_out_data),
    .count_o    (fifo_count)
  );

  // ==========================================================================
  // RAMs against arrays
  // ==========================================================================

  logic                        sp_req;
  logic                        sp_we;
  logic [$clog2(RamDepth)-1:0] sp_addr;
  logic [RamWidth-1:0]         sp_wdata;
  logic [RamWidth-1:0]         sp_rdata;

  mme_ram_sp #(
    .Depth(RamDepth),
    .Width(RamWidth)
  ) u_ram_sp (
    .clk_i  (clk),
    .req_i  (sp_req),
    .we_i   (sp_we),
    .addr_i (sp_addr),
    .wdata_i(sp_wdata),
    .rdata_o(sp_rdata)
  );

  logic                        dp_we;
  logic [$clog2(RamDepth)-1:0] dp_waddr;
  logic [RamWidth-1:0]         dp_wdata;
  logic                        dp_re;
  logic [$clog2(RamDepth)-1:0] dp_raddr;
  logic [RamWidth-1:0]         dp_rdata;

  mme_ram_1r1w #(
    .Depth(RamDepth),
    .Width(RamWidth)
  ) u_ram_1r1w (
    .clk_i  (clk),
    .we_i   (dp_we),
    .waddr_i(dp_waddr),
    .wdata_i(dp_wdata),
    .re_i   (dp_re),
    .raddr_i(dp_raddr),
    .rdata_o(dp_rdata)
  );

  // ==========================================================================
  // Reset synchronizer
  // ==========================================================================

  logic sync_rst_n;

  mme_reset_sync #(
    .Stages(3)
  ) u_reset_sync (
    .clk_i (clk),
    .rst_ni(rst_n),
    .rst_no(sync_rst_n)
  );

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  word_t               expected_queue[$];
  logic [RamWidth-1:0] sp_model [RamDepth];
  logic [RamWidth-1:0] dp_model [RamDepth];
  logic [RamWidth-1:0] sp_expect;
  logic [RamWidth-1:0] dp_expect;
  logic                sp_check;
  logic                dp_check;
  int unsigned         errors;
  int unsigned         fifo_pops;
  int unsigned         full_cycles;
  logic                in_hold;

  task automatic fail(input string message);
    $display("FAIL %s at %0t", message, $time);
    errors++;
    $fatal(1, "tb_mme_common: %s", message);
  endtask

  // Expected tokens follow sections 9.2 to 9.4 of the interface
  // specification and do not call the package helpers under test.
  task automatic check_kill_rule();
    mme_pkg::sb_token_t token;
    mme_pkg::sb_token_t want;
    mme_pkg::sb_token_t got;
    mme_pkg::kill_t     kill;
    logic               kill_valid;
    logic [mme_pkg::JobSeqW-1:0] offset;
    logic [mme_pkg::JobSeqW-1:0] span;
    int unsigned        hits;
    int unsigned        status_changes;

    hits = 0;
    status_changes = 0;
    for (int n = 0; n < 4000; n++) begin
      token             = '0;
      token.kind        = mme_pkg::tok_kind_e'($urandom_range(1));
      token.kill        = ($urandom_range(3) == 0);
      case ($urandom_range(7))
        0: token.status = mme_pkg::ErrWindowFault;
        1: token.status = mme_pkg::ErrFlushed;
        2: token.status = mme_pkg::ErrSessionReset;
        3: token.status = mme_pkg::ErrAborted;
        default: token.status = mme_pkg::ErrNone;
      endcase
      token.job.session = $bits(token.job.session)'($urandom_range(1));
      token.job.job_seq = $bits(token.job.job_seq)'($urandom());
      token.sb_index    = $bits(token.sb_index)'($urandom());
      kill_valid        = ($urandom_range(3) != 0);
      kill.session      = $bits(kill.session)'($urandom_range(1));
      kill.seq_first    = token.job.job_seq - $bits(kill.seq_first)'($urandom_range(4));
      kill.seq_last     = kill.seq_first + $bits(kill.seq_last)'($urandom_range(3));
      case ($urandom_range(3))
        0: kill.code = mme_pkg::ErrSessionReset;
        1: kill.code = mme_pkg::ErrFlushed;
        2: kill.code = mme_pkg::ErrAborted;
        default: kill.code = mme_pkg::ErrReadError;
      endcase

      want   = token;
      offset = token.job.job_seq - kill.seq_first;
      span   = kill.seq_last - kill.seq_first;
      if (kill_valid && kill.session == token.job.session && offset <= span) begin
        hits++;
        want.kill = 1'b1;
        if (token.kind == mme_pkg::TokJobEnd && token.status == mme_pkg::ErrNone) begin
          want.status = (kill.code == mme_pkg::ErrSessionReset || offset == '0) ? kill.code
                                                                                 : mme_pkg::ErrFlushed;
        end else if (token.kind == mme_pkg::TokJobEnd && token.status != mme_pkg::ErrSessionReset &&
                     kill.code != mme_pkg::ErrSessionReset &&
                     (offset != '0 || kill.code == mme_pkg::ErrFlushed)) begin
          // a job-end with its own code is flushed by a kill with an older
          // first job
          want.status = mme_pkg::ErrFlushed;
        end
        if (want.status != token.status) status_changes++;
      end

      got = mme_ctrl_pkg::apply_kill(token, kill_valid, kill);
      if (got !== want) fail($sformatf("kill rule: kill %0d status %0d, expected kill %0d status %0d",
                                       got.kill, got.status, want.kill, want.status));
    end
    if (hits < 500 || status_changes < 100) fail("kill rule rarely exercised");
  endtask

  initial begin : watchdog
    repeat (Watchdog) @(posedge clk);
    fail("cycle watchdog expired");
  end

  initial begin : main
    errors        = 0;
    fifo_pops     = 0;
    full_cycles   = 0;
    in_hold       = 1'b0;
    rst_n         = 1'b0;
    fifo_flush    = 1'b0;
    fifo_in_valid = 1'b0;
    fifo_in_data  = '0;
    fifo_out_ready = 1'b0;
    sp_req        = 1'b0;
    sp_we         = 1'b0;
    sp_addr       = '0;
    sp_wdata      = '0;
    dp_we         = 1'b0;
    dp_waddr      = '0;
    dp_wdata      = '0;
    dp_re         = 1'b0;
    dp_raddr      = '0;
    sp_check      = 1'b0;
    dp_check      = 1'b0;
    sp_expect     = '0;
    dp_expect     = '0;

    // reset release takes three clocks
    repeat (4) @(posedge clk);
    #0.2 rst_n = 1'b1;
    for (int cycle = 0; cycle < 3; cycle++) begin
      if (sync_rst_n !== 1'b0) fail("reset released early");
      @(posedge clk);
      #0.2;
    end
    if (sync_rst_n !== 1'b1) fail("reset not released after three clocks");

    // fill the RAMs
    for (int address = 0; address < RamDepth; address++) begin
      @(negedge clk);
      sp_req   = 1'b1;
      sp_we    = 1'b1;
      sp_addr  = address[$clog2(RamDepth)-1:0];
      sp_wdata = RamWidth'({$urandom(), $urandom()});
      sp_model[address] = sp_wdata;
      dp_we    = 1'b1;
      dp_waddr = address[$clog2(RamDepth)-1:0];
      dp_wdata = RamWidth'({$urandom(), $urandom()});
      dp_model[address] = dp_wdata;
    end
    @(negedge clk);
    sp_req = 1'b0;
    dp_we  = 1'b0;

    // random traffic
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      if (sp_check && sp_rdata !== sp_expect) fail("single-port RAM read mismatch");
      if (dp_check && dp_rdata !== dp_expect) fail("1r1w RAM read mismatch");

      if (fifo_count != $bits(fifo_count)'(expected_queue.size())) fail("FIFO count mismatch");
      if (fifo_out_valid != (expected_queue.size() != 0)) fail("FIFO valid mismatch");
      if (!fifo_in_ready) full_cycles++;

      // a waiting producer holds its word
      if (!in_hold) begin
        fifo_flush    = ($urandom_range(999) == 0);
        fifo_in_valid = fifo_flush ? 1'b0 : ($urandom_range(3) != 0);
        fifo_in_data  = word_t'($urandom());
      end else begin
        fifo_flush = 1'b0;
      end
      fifo_out_ready = ($urandom_range(2) == 0);
      #0.1;

      // model update for the coming edge
      if (fifo_flush) begin
        expected_queue.delete();
      end else begin
        if (fifo_out_valid && fifo_out_ready) begin
          if (expected_queue.size() == 0) fail("FIFO pop from empty model");
          else if (fifo_out_data !== expected_queue[0]) fail("FIFO data mismatch");
          else void'(expected_queue.pop_front());
          fifo_pops++;
        end
        if (fifo_in_valid && fifo_in_ready) expected_queue.push_back(fifo_in_data);
      end
      in_hold = fifo_in_valid && !fifo_in_ready;

      sp_check = 1'b0;
      sp_req   = ($urandom_range(1) == 0);
      sp_we    = ($urandom_range(2) == 0);
      sp_addr  = $bits(sp_addr)'($urandom_range(RamDepth - 1));
      sp_wdata = RamWidth'({$urandom(), $urandom()});
      if (sp_req && sp_we) sp_model[sp_addr] = sp_wdata;
      if (sp_req && !sp_we) begin
        sp_check  = 1'b1;
        sp_expect = sp_model[sp_addr];
      end

      dp_re    = ($urandom_range(1) == 0);
      dp_we    = ($urandom_range(1) == 0);
      dp_raddr = $bits(dp_raddr)'($urandom_range(RamDepth - 1));
      dp_waddr = ($urandom_range(3) == 0) ? dp_raddr : $bits(dp_waddr)'($urandom_range(RamDepth - 1));
      dp_wdata = RamWidth'({$urandom(), $urandom()});
      dp_check = dp_re;
      if (dp_re) dp_expect = dp_model[dp_raddr];
      if (dp_we) dp_model[dp_waddr] = dp_wdata;
    end

    check_kill_rule();

    if (fifo_pops < Cycles / 4) fail("FIFO traffic too low");
    if (full_cycles == 0) fail("FIFO never filled");
    if (errors == 0) $display("PASS tb_mme_common fifo_pops=%0d full_cycles=%0d", fifo_pops, full_cycles);
    $finish;
  end

endmodule
