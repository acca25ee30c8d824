// ============================================================================
// tb_mme_regs.sv : register file unit test
// ============================================================================

module tb_mme_regs;

  import mme_pkg::*;
  import mme_ctrl_pkg::*;

  localparam int unsigned Watchdog  = 200000;
  localparam int unsigned MaxWait   = 4;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                                        psel;
  logic                                        penable;
  logic                                        pwrite;
  logic        [ApbAddrW-1:0]                  paddr;
  logic        [31:0]                          pwdata;
  logic        [3:0]                           pstrb;
  logic        [31:0]                          prdata;
  logic                                        pready;
  logic                                        pslverr;
  logic        [NumSessions-1:0]               irq;
  sess_cfg_t   [NumSessions-1:0]               cfg;
  logic                                        enable;
  logic                                        quiesce;
  logic        [OutLimitW-1:0]                 out_min;
  logic                                        idle;
  logic        [NumSessions-1:0][RingIdxW-1:0] tail;
  logic        [NumSessions-1:0][RingIdxW-1:0] cpl_count;
  logic                                        doorbell_valid;
  logic        [SessionW-1:0]                  doorbell_session;
  logic        [RingIdxW-1:0]                  doorbell_tail;
  logic                                        cmd_valid;
  sess_cmd_t                                   cmd;
  logic                                        ctx_valid;
  logic        [SessionW-1:0]                  ctx_session;
  sess_ctx_t                                   ctx_data;
  logic                                        cpl_base_valid;
  logic                                        cpl_base_ready;
  logic        [SessionW-1:0]                  cpl_base_session;
  logic        [AxiAddrW-6:0]                  cpl_base_data;
  logic        [NumSessions-1:0][RingIdxW-1:0] head;
  sess_state_e [NumSessions-1:0]               state;
  err_e        [NumSessions-1:0]               error;
  logic        [NumSessions-1:0]               reset_done;
  logic                                        cpl_valid;
  cpl_event_t                                  cpl;
  logic                                        perf_sb;

  mme_regs u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .apb_psel_i           (psel),
    .apb_penable_i        (penable),
    .apb_pwrite_i         (pwrite),
    .apb_paddr_i          (paddr),
    .apb_pwdata_i         (pwdata),
    .apb_pstrb_i          (pstrb),
    .apb_pprot_i          (3'b000),
    .apb_prdata_o         (prdata),
    .apb_pready_o         (pready),
    .apb_pslverr_o        (pslverr),
    .irq_o                (irq),
    .sess_cfg_o           (cfg),
    .enable_o             (enable),
    .quiesce_o            (quiesce),
    .out_min_o            (out_min),
    .idle_i               (idle),
    .tail_o               (tail),
    .cpl_count_o          (cpl_count),
    .doorbell_valid_o     (doorbell_valid),
    .doorbell_session_o   (doorbell_session),
    .doorbell_tail_o      (doorbell_tail),
    .cmd_valid_o          (cmd_valid),
    .cmd_o                (cmd),
    .ctx_rd_valid_i       (ctx_valid),
    .ctx_rd_session_i     (ctx_session),
    .ctx_rd_data_o        (ctx_data),
    .cpl_base_rd_valid_i  (cpl_base_valid),
    .cpl_base_rd_ready_o  (cpl_base_ready),
    .cpl_base_rd_session_i(cpl_base_session),
    .cpl_base_rd_data_o   (cpl_base_data),
    .head_i               (head),
    .state_i              (state),
    .error_i              (error),
    .reset_done_i         (reset_done),
    .cpl_valid_i          (cpl_valid),
    .cpl_i                (cpl),
    .perf_sb_i            (perf_sb)
  );

  // ==========================================================================
  // APB bus-functional model
  // ==========================================================================

  int cmds_seen;
  sess_cmd_t last_cmd;

  always @(posedge clk) begin
    if (rst_n && cmd_valid) begin
      cmds_seen++;
      last_cmd = cmd;
    end
  end

  // APB accesses held back by the engine's context reads
  int ctx_waits;

  always @(posedge clk) begin
    if (rst_n && u_dut.apb_ctx_wait) ctx_waits++;
  end

  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     input int max_wait);
    int waits;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    @(posedge clk);
    while (!pready) begin
      waits++;
      if (waits > max_wait) $fatal(1, "PREADY low for %0d cycles at %h", waits, addr);
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data, logic expect_err);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, data, 4'hF, rdata, err, MaxWait);
    if (err != expect_err) $fatal(1, "write %h: PSLVERR %0d, expected %0d", addr, err, expect_err);
  endtask

  task automatic rd(logic [15:0] addr, logic [31:0] expect_data, logic expect_err);
    logic [31:0] rdata;
    logic        err;
    apb(1'b0, addr, '0, 4'h0, rdata, err, MaxWait);
    if (err != expect_err) $fatal(1, "read %h: PSLVERR %0d, expected %0d", addr, err, expect_err);
    if (rdata != expect_data) $fatal(1, "read %h: %h, expected %h", addr, rdata, expect_data);
  endtask

  function automatic logic [15:0] sreg(int s, int offset);
    return 16'(32'h1000 + 32'h100 * s + offset);
  endfunction

  task automatic tick(int n);
    repeat (n) @(posedge clk);
  endtask

  // ==========================================================================
  // DOORBELL in flight
  // ==========================================================================

  // Every DOORBELL write with full strobes shows on the engine's outputs for
  // exactly the two cycles before TAIL can take it, and TAIL changes only at
  // the edge that ends the second, to the value shown, or at a session
  // reset's clear.
  int                                   doorbell_run;
  int                                   doorbell_shown;
  logic                                 doorbell_prev;
  logic [SessionW-1:0]                  doorbell_session_prev;
  logic [RingIdxW-1:0]                  doorbell_tail_prev;
  logic [NumSessions-1:0][RingIdxW-1:0] tail_prev;
  logic [NumSessions-1:0]               reset_done_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      doorbell_run   = 0;
      doorbell_shown = 0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (tail[s] != tail_prev[s] && !reset_done_prev[s] &&
            !(doorbell_prev && doorbell_run == 2 && int'(doorbell_session_prev) == s &&
              doorbell_tail_prev == tail[s]))
          $fatal(1, "session %0d TAIL %0d without the DOORBELL shown", s, tail[s]);
      end
      if (doorbell_valid) begin
        doorbell_run++;
        if (doorbell_run > 2) $fatal(1, "DOORBELL shown for %0d cycles", doorbell_run);
        if (doorbell_run == 2 && (doorbell_session != doorbell_session_prev ||
                                  doorbell_tail != doorbell_tail_prev))
          $fatal(1, "DOORBELL changed while shown");
      end else begin
        if (doorbell_run == 1) $fatal(1, "DOORBELL shown for one cycle");
        if (doorbell_run == 2) doorbell_shown++;
        doorbell_run = 0;
      end
    end
    doorbell_prev         = doorbell_valid;
    doorbell_session_prev = doorbell_session;
    doorbell_tail_prev    = doorbell_tail;
    tail_prev             = tail;
    reset_done_prev       = reset_done;
  end

  // ==========================================================================
  // Register table
  // ==========================================================================

  typedef struct {
    int          offset;
    logic [31:0] reset;
    logic [31:0] mask;
    logic        idle_only;
  } reg_t;

  reg_t rw_regs[$];
  logic [15:0] unmapped[] = '{16'h0020, 16'h0FFC, 16'h1014, 16'h101C, 16'h1090, 16'h10BC,
                              16'h10D0, 16'h2FFC, 16'h3000, 16'h8000, 16'hFFFC};
  int          edge_sessions[] = '{0, 31};

  initial begin
    rw_regs.push_back('{'h00, 32'h0000_0100, 32'h0000_FFF1, 1'b0});
    rw_regs.push_back('{'h04, 32'h0000_0840, 32'h0000_0FFF, 1'b0});
    rw_regs.push_back('{'h08, 32'h0000_0000, 32'h0000_FFFF, 1'b0});
    rw_regs.push_back('{'h0C, 32'h000F_FFFF, 32'h000F_FFFF, 1'b0});
    rw_regs.push_back('{'h10, 32'h0000_0040, 32'h0000_007F, 1'b0});
    rw_regs.push_back('{'h20, 32'h0000_0000, 32'hFFFF_FFC0, 1'b1});
    rw_regs.push_back('{'h24, 32'h0000_0000, 32'h0000_00FF, 1'b1});
    rw_regs.push_back('{'h28, 32'h0000_0000, 32'hFFFF_FFE0, 1'b1});
    rw_regs.push_back('{'h2C, 32'h0000_0000, 32'h0000_00FF, 1'b1});
    rw_regs.push_back('{'h30, 32'h0000_0001, 32'h0000_000F, 1'b1});
    for (int n = 0; n < 4; n++) begin
      rw_regs.push_back('{'h40 + 16 * n, 32'h0, 32'hFFFF_FFC0, 1'b1});
      rw_regs.push_back('{'h44 + 16 * n, 32'h0, 32'h0000_03FF, 1'b1});
      rw_regs.push_back('{'h48 + 16 * n, 32'h0, 32'hFFFF_FFC0, 1'b1});
      rw_regs.push_back('{'h4C + 16 * n, 32'h0, 32'h0000_00FF, 1'b1});
    end
    for (int m = 0; m < 4; m++) rw_regs.push_back('{'h80 + 4 * m, 32'h0, 32'hFFFF_FFFF, 1'b0});
    rw_regs.push_back('{'hC8, 32'h0, 32'h0000_0003, 1'b0});
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    logic [31:0] rdata;
    logic        err;
    logic [31:0] pattern;
    int          shown;

    rst_n      = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    idle       = 1'b1;
    head       = '0;
    state      = '{default: SessIdle};
    error      = '{default: ErrNone};
    reset_done = '0;
    cpl_valid  = 1'b0;
    cpl        = '0;
    perf_sb    = 1'b0;
    ctx_valid  = 1'b0;
    ctx_session = '0;
    cpl_base_valid   = 1'b0;
    cpl_base_session = '0;
    cmds_seen  = 0;
    tick(4);

    // access in the first cycle after reset is stalled, not dropped
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
      begin
        @(negedge clk);
        psel    = 1'b1;
        pwrite  = 1'b0;
        paddr   = 16'h0000;
        @(negedge clk);
        penable = 1'b1;
      end
    join
    begin
      int waits;
      waits = 0;
      @(posedge clk);
      while (!pready) begin
        waits++;
        if (waits > 8) $fatal(1, "access after reset never completed");
        @(posedge clk);
      end
      if (prdata != 32'h4D4D_4531 || pslverr) $fatal(1, "access after reset read %h", prdata);
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end

    // global reset values and access types
    rd(16'h0000, 32'h4D4D_4531, 1'b0);
    rd(16'h0004, 32'h0001_0000, 1'b0);
    rd(16'h0008, 32'h0, 1'b0);
    rd(16'h000C, 32'h1, 1'b0);
    rd(16'h0010, 32'h20, 1'b0);
    rd(16'h0014, 32'h0, 1'b0);
    rd(16'h0018, 32'h0, 1'b0);
    rd(16'h001C, 32'h0, 1'b0);
    if (out_min != 7'd32 || enable || quiesce) $fatal(1, "global outputs after reset");
    for (int a = 0; a < 8; a++) begin
      if (a != 2 && a != 4) begin
        wr(16'(4 * a), 32'hFFFF_FFFF, 1'b1);
      end
    end
    rd(16'h0000, 32'h4D4D_4531, 1'b0);
    wr(16'h0010, 32'hFFFF_FFFF, 1'b0);
    rd(16'h0010, 32'h7F, 1'b0);
    wr(16'h0010, 32'h20, 1'b0);
    idle = 1'b0;
    rd(16'h000C, 32'h0, 1'b0);
    idle = 1'b1;

    // unmapped addresses
    foreach (unmapped[i]) begin
      rd(unmapped[i], 32'h0, 1'b1);
      wr(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end

    // session reset values on every session
    for (int s = 0; s < NumSessions; s++) begin
      foreach (rw_regs[r]) rd(sreg(s, rw_regs[r].offset), rw_regs[r].reset, 1'b0);
      rd(sreg(s, 'h34), 32'h0, 1'b0);
      rd(sreg(s, 'h38), 32'h0, 1'b0);
      rd(sreg(s, 'h3C), 32'h0, 1'b0);
      rd(sreg(s, 'hC0), 32'h0, 1'b0);
      rd(sreg(s, 'hC4), 32'h0, 1'b0);
      rd(sreg(s, 'hCC), 32'h0, 1'b0);
    end

    // RW masks, read-only refusals, PSTRB refusals on two sessions
    foreach (edge_sessions[k]) begin
      int s;
      s = edge_sessions[k];
      foreach (rw_regs[r]) begin
        pattern = 32'hA5C3_F00F ^ 32'(r * 32'h0101_0101);
        wr(sreg(s, rw_regs[r].offset), pattern, 1'b0);
        rd(sreg(s, rw_regs[r].offset), pattern & rw_regs[r].mask, 1'b0);
        apb(1'b1, sreg(s, rw_regs[r].offset), ~pattern, 4'h7, rdata, err, MaxWait);
        if (!err) $fatal(1, "partial strobe write accepted");
        rd(sreg(s, rw_regs[r].offset), pattern & rw_regs[r].mask, 1'b0);
      end
      wr(sreg(s, 'h38), 32'h1, 1'b1);
      wr(sreg(s, 'h3C), 32'h1, 1'b1);
      wr(sreg(s, 'hC4), 32'h1, 1'b1);
    end

    // window enables written apart
    for (int enables = 0; enables < 4; enables++) begin
      wr(sreg(0, 'h64), 32'(enables) << 8, 1'b0);
      rd(sreg(0, 'h64), 32'(enables) << 8, 1'b0);
      if (cfg[0].windows[2].read_en != enables[0] || cfg[0].windows[2].write_en != enables[1])
        $fatal(1, "window 2 enables %0d%0d, written %0d", cfg[0].windows[2].write_en,
               cfg[0].windows[2].read_en, enables);
    end

    begin
      logic [31:0] lo;
      logic [31:0] hi;
      lo = 32'hA5C3_F00F ^ 32'(5 * 32'h0101_0101);
      hi = 32'hA5C3_F00F ^ 32'(6 * 32'h0101_0101);
      if (cfg[31].weight != 8'hF0 || cfg[31].sess_class != ClassLive)
        $fatal(1, "configuration outputs");
      @(negedge clk);
      ctx_valid   = 1'b1;
      ctx_session = 5'd31;
      @(negedge clk);
      ctx_valid   = 1'b0;
      if (ctx_data.desc_base != {hi[7:0], lo[31:6]}) $fatal(1, "descriptor base read port");
    end

    // context read port, one cycle after the session is given
    wr(sreg(7, 'h84), 32'h4433_2211, 1'b0);
    @(negedge clk);
    ctx_valid   = 1'b1;
    ctx_session = 5'd7;
    @(negedge clk);
    ctx_valid   = 1'b0;
    if (ctx_data.cost[4] != 8'h11 || ctx_data.cost[7] != 8'h44) $fatal(1, "cost read port");
    if (ctx_data.cost[3:0] != '0 || ctx_data.cost[15:8] != '0)
      $fatal(1, "unwritten cost words read %h", ctx_data.cost);

    // context reads in every cycle offset of an APB cost read; the APB
    // waits and the engine's read is returned intact
    ctx_waits = 0;
    for (int offset = 0; offset < 6; offset++) begin
      wr(sreg(9, 'h8C), 32'hCAFE_0000 + 32'(offset), 1'b0);
      fork
        rd(sreg(9, 'h8C), 32'hCAFE_0000 + 32'(offset), 1'b0);
        begin
          repeat (offset) @(negedge clk);
          ctx_valid   = 1'b1;
          ctx_session = 5'd7;
          @(negedge clk);
          ctx_valid   = 1'b0;
          if (ctx_data.cost[7] != 8'h44) $fatal(1, "engine read lost at offset %0d", offset);
        end
      join
    end
    if (ctx_waits == 0) $fatal(1, "no APB access waited for the context read port");

    // completion base port: held until ready, data in the cycle after the
    // grant, in every cycle offset of an APB read of the same RAM
    wr(sreg(12, 'h28), 32'h1234_5660, 1'b0);
    wr(sreg(12, 'h2C), 32'h0000_00AB, 1'b0);
    for (int offset = 0; offset < 6; offset++) begin
      fork
        rd(sreg(9, 'h8C), 32'hCAFE_0005, 1'b0);
        begin
          repeat (offset) @(negedge clk);
          cpl_base_valid   = 1'b1;
          cpl_base_session = 5'd12;
          @(posedge clk);
          while (!cpl_base_ready) @(posedge clk);
          @(negedge clk);
          cpl_base_valid = 1'b0;
          if (cpl_base_data != {8'hAB, 27'(32'h1234_5660 >> 5)})
            $fatal(1, "completion base read %h at offset %0d", cpl_base_data, offset);
        end
      join
    end

    // RW-idle refused outside IDLE, ordinary RW accepted
    state[3] = SessRunning;
    tick(2);
    foreach (rw_regs[r]) begin
      wr(sreg(3, rw_regs[r].offset), 32'hFFFF_FFFF, rw_regs[r].idle_only);
      rd(sreg(3, rw_regs[r].offset), rw_regs[r].idle_only ? rw_regs[r].reset : rw_regs[r].mask,
         1'b0);
    end
    state[3] = SessIdle;

    // doorbell ring check, E = 4, each write shown to the engine
    shown = doorbell_shown;
    wr(sreg(5, 'h30), 32'd2, 1'b0);
    wr(sreg(5, 'h34), 32'd4, 1'b0);
    wr(sreg(5, 'h34), 32'd5, 1'b1);
    rd(sreg(5, 'h34), 32'd4, 1'b0);
    if (tail[5] != 16'd4) $fatal(1, "TAIL output");
    head[5] = 16'd3;
    wr(sreg(5, 'h34), 32'd2, 1'b1);
    wr(sreg(5, 'h34), 32'd3, 1'b0);
    state[5] = SessResetting;
    wr(sreg(5, 'h34), 32'd4, 1'b1);
    state[5] = SessRunning;
    wr(sreg(5, 'h34), 32'd4, 1'b0);
    // completions move the window
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      cpl_valid = 1'b1;
      cpl       = '{session: 5'd5, status: ErrNone, desc_index: 16'(i)};
    end
    @(negedge clk);
    cpl_valid = 1'b0;
    rd(sreg(5, 'h3C), 32'd3, 1'b0);
    wr(sreg(5, 'h34), 32'd7, 1'b0);
    wr(sreg(5, 'h34), 32'd8, 1'b1);
    // a write without full strobes is refused and not shown, nor is a read
    apb(1'b1, sreg(5, 'h34), 32'd6, 4'h3, rdata, err, MaxWait);
    if (!err) $fatal(1, "DOORBELL write with partial strobes accepted");
    rd(sreg(5, 'h34), 32'd7, 1'b0);
    if (doorbell_shown - shown != 8) $fatal(1, "%0d DOORBELL writes shown, 8 expected",
                                            doorbell_shown - shown);

    // commands
    wr(sreg(9, 'hC0), 32'h1, 1'b0);
    tick(2);
    if (cmds_seen != 1 || last_cmd.session != 5'd9 || last_cmd.cmd != CmdAbort)
      $fatal(1, "ABORT command");
    wr(sreg(9, 'hC0), 32'h2, 1'b0);
    tick(2);
    if (cmds_seen != 2 || last_cmd.cmd != CmdReset) $fatal(1, "RESET command");
    wr(sreg(9, 'hC0), 32'h4, 1'b0);
    tick(2);
    if (cmds_seen != 3 || last_cmd.cmd != CmdResume) $fatal(1, "RESUME command");
    wr(sreg(9, 'hC0), 32'h3, 1'b1);
    wr(sreg(9, 'hC0), 32'h6, 1'b1);
    wr(sreg(9, 'hC0), 32'h0, 1'b0);
    wr(sreg(9, 'hC0), 32'hFFFF_FFF8, 1'b0);
    tick(2);
    if (cmds_seen != 3) $fatal(1, "refused or empty command was issued");

    // interrupts: completion and halt, enable, W1C
    rd(sreg(5, 'hCC), 32'h1, 1'b0);
    if (irq[5]) $fatal(1, "irq without enable");
    wr(sreg(5, 'hC8), 32'h1, 1'b0);
    tick(2);
    if (!irq[5]) $fatal(1, "completion irq");
    rd(16'h0014, 32'h20, 1'b0);
    state[5] = SessRunning;
    tick(2);
    state[5] = SessHalted;
    tick(2);
    rd(sreg(5, 'hCC), 32'h3, 1'b0);
    rd(sreg(5, 'hC4), 32'h2, 1'b0);
    wr(sreg(5, 'hCC), 32'h1, 1'b0);
    rd(sreg(5, 'hCC), 32'h2, 1'b0);
    tick(2);
    if (irq[5]) $fatal(1, "irq after W1C");
    // a completion in the clearing cycle keeps the bit set
    fork
      wr(sreg(5, 'hCC), 32'h3, 1'b0);
      begin
        @(negedge clk);
        cpl_valid = 1'b1;
        cpl       = '{session: 5'd5, status: ErrNone, desc_index: 16'd3};
        repeat (6) @(negedge clk);
        cpl_valid = 1'b0;
      end
    join
    rd(sreg(5, 'hCC), 32'h1, 1'b0);
    error[5] = ErrReadError;
    rd(sreg(5, 'hC4), 32'h0000_0302, 1'b0);

    // session reset done clears TAIL, CPL_COUNT and IRQ_PENDING only
    @(negedge clk);
    reset_done[5] = 1'b1;
    @(negedge clk);
    reset_done[5] = 1'b0;
    rd(sreg(5, 'h34), 32'h0, 1'b0);
    rd(sreg(5, 'h3C), 32'h0, 1'b0);
    rd(sreg(5, 'hCC), 32'h0, 1'b0);
    rd(sreg(5, 'h30), 32'h2, 1'b0);
    rd(sreg(5, 'hC8), 32'h1, 1'b0);

    // performance counters
    wr(16'h0008, 32'h1, 1'b0);
    tick(10);
    wr(16'h0008, 32'h2, 1'b0);
    if (!quiesce || enable) $fatal(1, "CTRL outputs");
    apb(1'b0, 16'h001C, '0, 4'h0, rdata, err, MaxWait);
    if (rdata < 32'd10 || rdata > 32'd20) $fatal(1, "PERF_CYCLES %0d", rdata);
    repeat (5) begin
      @(negedge clk);
      perf_sb = 1'b1;
      @(negedge clk);
      perf_sb = 1'b0;
    end
    rd(16'h0018, 32'd5, 1'b0);

    $display("PASS");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
