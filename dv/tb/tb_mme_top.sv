// ============================================================================
// tb_mme_top.sv : top-level testbench of the motion-estimation engine
// ============================================================================

// Testbench models update their queues, counters and reset checks in clocked
// processes with blocking assignments, which these lint rules flag.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module tb_mme_top;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  localparam int unsigned NumSessions = 32;
  localparam int unsigned SessionBase = 32'h1000;
  localparam int unsigned RegCplLo    = 32'h28;
  localparam int unsigned RegCplHi    = 32'h2C;
  localparam int unsigned RegRingLog2 = 32'h30;
  localparam int unsigned RegDoorbell = 32'h34;
  localparam int unsigned RegHead     = 32'h38;
  localparam int unsigned RegCplCount = 32'h3C;
  localparam int unsigned RegCmd      = 32'hC0;
  localparam int unsigned RegStatus   = 32'hC4;
  localparam logic [7:0]  Poison      = 8'hEE;

  // SB record size and partition count, without and with RECT
  localparam int unsigned RecordBytes     = 768;
  localparam int unsigned RecordBytesRect = 1408;
  localparam int unsigned Parts           = 85;
  localparam int unsigned PartsRect       = 169;

  // The block and the memory side have separate resets, so that the block can
  // be reset alone after a quiesce.
  logic clk_i      = 1'b0;
  logic rst_ni     = 1'b1;
  logic mem_rst_ni = 1'b1;

  always #1 clk_i = ~clk_i;

  longint cycles      = 0;
  longint max_cycles  = 64'd200_000_000;
  int     fail_count  = 0;
  string  step        = "reset";

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("FAIL watchdog: %0d cycles, in script command %s", cycles, step);
      memory.hold_report();
      $fatal(1);
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic         apb_psel_i;
  logic         apb_penable_i;
  logic         apb_pwrite_i;
  logic [15:0]  apb_paddr_i;
  logic [31:0]  apb_pwdata_i;
  logic [3:0]   apb_pstrb_i;
  logic [2:0]   apb_pprot_i;
  logic [31:0]  apb_prdata_o;
  logic         apb_pready_o;
  logic         apb_pslverr_o;

  logic [7:0]   m_axi_awid;
  logic [39:0]  m_axi_awaddr;
  logic [7:0]   m_axi_awlen;
  logic [2:0]   m_axi_awsize;
  logic [1:0]   m_axi_awburst;
  logic         m_axi_awlock;
  logic [3:0]   m_axi_awcache;
  logic [2:0]   m_axi_awprot;
  logic [3:0]   m_axi_awqos;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [31:0]  m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [7:0]   m_axi_bid;
  logic [1:0]   m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [7:0]   m_axi_arid;
  logic [39:0]  m_axi_araddr;
  logic [7:0]   m_axi_arlen;
  logic [2:0]   m_axi_arsize;
  logic [1:0]   m_axi_arburst;
  logic         m_axi_arlock;
  logic [3:0]   m_axi_arcache;
  logic [2:0]   m_axi_arprot;
  logic [3:0]   m_axi_arqos;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [7:0]   m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [1:0]   m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [31:0]  irq_o;

  mme_top dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .apb_psel_i       (apb_psel_i),
    .apb_penable_i    (apb_penable_i),
    .apb_pwrite_i     (apb_pwrite_i),
    .apb_paddr_i      (apb_paddr_i),
    .apb_pwdata_i     (apb_pwdata_i),
    .apb_pstrb_i      (apb_pstrb_i),
    .apb_pprot_i      (apb_pprot_i),
    .apb_prdata_o     (apb_prdata_o),
    .apb_pready_o     (apb_pready_o),
    .apb_pslverr_o    (apb_pslverr_o),
    .m_axi_awid_o     (m_axi_awid),
    .m_axi_awaddr_o   (m_axi_awaddr),
    .m_axi_awlen_o    (m_axi_awlen),
    .m_axi_awsize_o   (m_axi_awsize),
    .m_axi_awburst_o  (m_axi_awburst),
    .m_axi_awlock_o   (m_axi_awlock),
    .m_axi_awcache_o  (m_axi_awcache),
    .m_axi_awprot_o   (m_axi_awprot),
    .m_axi_awqos_o    (m_axi_awqos),
    .m_axi_awvalid_o  (m_axi_awvalid),
    .m_axi_awready_i  (m_axi_awready),
    .m_axi_wdata_o    (m_axi_wdata),
    .m_axi_wstrb_o    (m_axi_wstrb),
    .m_axi_wlast_o    (m_axi_wlast),
    .m_axi_wvalid_o   (m_axi_wvalid),
    .m_axi_wready_i   (m_axi_wready),
    .m_axi_bid_i      (m_axi_bid),
    .m_axi_bresp_i    (m_axi_bresp),
    .m_axi_bvalid_i   (m_axi_bvalid),
    .m_axi_bready_o   (m_axi_bready),
    .m_axi_arid_o     (m_axi_arid),
    .m_axi_araddr_o   (m_axi_araddr),
    .m_axi_arlen_o    (m_axi_arlen),
    .m_axi_arsize_o   (m_axi_arsize),
    .m_axi_arburst_o  (m_axi_arburst),
    .m_axi_arlock_o   (m_axi_arlock),
    .m_axi_arcache_o  (m_axi_arcache),
    .m_axi_arprot_o   (m_axi_arprot),
    .m_axi_arqos_o    (m_axi_arqos),
    .m_axi_arvalid_o  (m_axi_arvalid),
    .m_axi_arready_i  (m_axi_arready),
    .m_axi_rid_i      (m_axi_rid),
    .m_axi_rdata_i    (m_axi_rdata),
    .m_axi_rresp_i    (m_axi_rresp),
    .m_axi_rlast_i    (m_axi_rlast),
    .m_axi_rvalid_i   (m_axi_rvalid),
    .m_axi_rready_o   (m_axi_rready),
    .irq_o            (irq_o)
  );

  tb_axi_mem memory (
    .clk_i     (clk_i),
    .rst_ni    (mem_rst_ni),
    .awid_i    (m_axi_awid),
    .awaddr_i  (m_axi_awaddr),
    .awlen_i   (m_axi_awlen),
    .awsize_i  (m_axi_awsize),
    .awburst_i (m_axi_awburst),
    .awvalid_i (m_axi_awvalid),
    .awready_o (m_axi_awready),
    .wdata_i   (m_axi_wdata),
    .wstrb_i   (m_axi_wstrb),
    .wlast_i   (m_axi_wlast),
    .wvalid_i  (m_axi_wvalid),
    .wready_o  (m_axi_wready),
    .bid_o     (m_axi_bid),
    .bresp_o   (m_axi_bresp),
    .bvalid_o  (m_axi_bvalid),
    .bready_i  (m_axi_bready),
    .arid_i    (m_axi_arid),
    .araddr_i  (m_axi_araddr),
    .arlen_i   (m_axi_arlen),
    .arsize_i  (m_axi_arsize),
    .arburst_i (m_axi_arburst),
    .arvalid_i (m_axi_arvalid),
    .arready_o (m_axi_arready),
    .rid_o     (m_axi_rid),
    .rdata_o   (m_axi_rdata),
    .rresp_o   (m_axi_rresp),
    .rlast_o   (m_axi_rlast),
    .rvalid_o  (m_axi_rvalid),
    .rready_i  (m_axi_rready)
  );

  // window fill data of each session, packed for the copy probe
  logic [NumSessions-1:0][63:0] fill_data;

  for (genvar s = 0; s < NumSessions; s++) begin : g_fill
    assign fill_data[s] = 64'(memory.fill_data[s]);
  end

  // session whose window holds the fill read on the AR channel, -1 for any other read
  int ar_fill_session;
  /* verilator lint_off UNUSEDSIGNAL */
  int ar_fill_window;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    ar_fill_session = -1;
    ar_fill_window  = -1;
    if (m_axi_arvalid && m_axi_arid[7:5] == 3'd2) begin
      ar_fill_session = memory.owner(longint'(m_axi_araddr), 1'b0, ar_fill_window);
    end
  end

  tb_mme_copy_probe copy_probe (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .copy_req_valid_i  (dut.copy_req_valid),
    .copy_req_ready_i  (dut.copy_req_ready),
    .copy_req_i        (dut.copy_req),
    .copy_ab_done_i    (dut.copy_ab_done),
    .copy_block_done_i (dut.copy_block_done),
    .copy_abort_i      (dut.copy_abort),
    .part_done_valid_i (dut.part_done_valid),
    .part_done_i       (dut.part_done),
    .kill_valid_i      (dut.kill_valid),
    .kill_i            (dut.kill),
    .win_req_valid_i   (dut.win_req_valid),
    .win_req_i         (dut.win_req),
    .win_ready_i       (dut.win_ready),
    .resident_i        (dut.resident),
    .cache_tok_valid_i (dut.cache_tok_valid),
    .cache_tok_ready_i (dut.cache_tok_ready),
    .cache_tok_i       (dut.cache_tok),
    .intref_tok_valid_i(dut.intref_tok_valid),
    .intref_tok_ready_i(dut.intref_tok_ready),
    .intref_tok_i      (dut.intref_tok),
    .read_beats_i      (memory.read_beats),
    .read_stalls_i     (memory.read_stalls),
    .fill_data_i       (fill_data),
    .ar_valid_i        (m_axi_arvalid),
    .ar_ready_i        (m_axi_arready),
    .ar_fill_session_i (ar_fill_session),
    .latency_max_i     (memory.latency_max)
  );

  // ==========================================================================
  // Port assertions
  // ==========================================================================

  `define TB_ASSERT(name, prop) \
    name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
      else begin $display("FAIL assertion %s", `"name`"); fail_count++; end

  `TB_ASSERT(known_valid, !$isunknown({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid,
                                       m_axi_rready, m_axi_bready, apb_pready_o, irq_o}))
  `TB_ASSERT(known_ar, m_axi_arvalid |-> !$isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen}))
  `TB_ASSERT(known_aw, m_axi_awvalid |-> !$isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen}))
  `TB_ASSERT(known_w, m_axi_wvalid |-> !$isunknown({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  `TB_ASSERT(stable_ar, m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
             $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}))
  `TB_ASSERT(stable_aw, m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
             $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}))
  `TB_ASSERT(stable_w, m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
             $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  // the block leaves reset on the third rising edge after rst_ni rises
  int unsigned edges_since_reset = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) edges_since_reset <= 0;
    else if (edges_since_reset < 8) edges_since_reset <= edges_since_reset + 1;
  end

  `TB_ASSERT(ready_high, edges_since_reset < 3 || (m_axi_rready && m_axi_bready))
  `TB_ASSERT(fixed_ar_attributes, !m_axi_arvalid || (m_axi_arlock == 1'b0 &&
             m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && m_axi_arqos == 4'd0))
  `TB_ASSERT(fixed_aw_attributes, !m_axi_awvalid || (m_axi_awlock == 1'b0 &&
             m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 && m_axi_awqos == 4'd0))
  `TB_ASSERT(apb_slverr_known, apb_pready_o |-> !$isunknown({apb_pslverr_o, apb_prdata_o}))

  // nothing is accepted or raised while rst_ni is low
  always @(posedge clk_i) begin
    if (!rst_ni && cycles > 1 && (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 ||
                    apb_pready_o !== 1'b0 || irq_o !== '0)) begin
      $display("FAIL output active during reset");
      fail_count++;
    end
  end

  // no interrupt line outside the allowed set rises, none of the required falls
  logic [NumSessions-1:0] irq_allowed  = '1;
  logic [NumSessions-1:0] irq_required = '0;
  int                     irq_failures = 0;

  always @(posedge clk_i) begin
    if (rst_ni && ((irq_o & ~irq_allowed) != '0 || (~irq_o & irq_required) != '0)) begin
      if (irq_failures < 10) begin
        $display("FAIL irq_o %h at cycle %0d, allowed %h, required %h", irq_o, cycles,
                 irq_allowed, irq_required);
      end
      irq_failures++;
    end
  end

  // ==========================================================================
  // APB bus-functional model
  // ==========================================================================

  longint doorbell_cycle [NumSessions];
  bit     apb_busy = 1'b0;

  initial begin
    apb_psel_i    = 1'b0;
    apb_penable_i = 1'b0;
    apb_pwrite_i  = 1'b0;
    apb_paddr_i   = '0;
    apb_pwdata_i  = '0;
    apb_pstrb_i   = 4'hF;
    apb_pprot_i   = '0;
  end

  // Inputs change at the falling edge, so the block samples them cleanly, and
  // outputs are read just after the rising edge, before it updates them.
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    int waits;
    waits = 0;
    if (clk_i) @(negedge clk_i);
    while (apb_busy) @(negedge clk_i);
    apb_busy      = 1'b1;
    apb_psel_i    = 1'b1;
    apb_penable_i = 1'b0;
    apb_pwrite_i  = write;
    apb_paddr_i   = addr;
    apb_pwdata_i  = wdata;
    apb_pstrb_i   = 4'hF;
    @(negedge clk_i);
    apb_penable_i = 1'b1;
    do begin
      @(posedge clk_i);
      waits++;
      if (waits > 64) begin
        $display("FAIL APB access to %h never got PREADY", addr);
        $fatal(1);
      end
    end while (apb_pready_o !== 1'b1);
    rdata  = apb_prdata_o;
    slverr = apb_pslverr_o;
    @(negedge clk_i);
    apb_psel_i    = 1'b0;
    apb_penable_i = 1'b0;
    apb_busy      = 1'b0;
  endtask

  task automatic apb_write(logic [15:0] addr, logic [31:0] data, bit expect_err);
    logic [31:0] unused;
    bit          slverr;
    int          session = (int'(addr) - SessionBase) / 32'h100;
    int          offset  = int'(addr) % 32'h100;
    apb_access(1'b1, addr, data, unused, slverr);
    if (slverr != expect_err) begin
      $display("FAIL APB write %h = %h: PSLVERR %0b, expected %0b", addr, data, slverr,
               expect_err);
      fail_count++;
    end

    // follow the ring set-up for the completion order monitor
    if (!slverr && 32'(addr) >= SessionBase && session < NumSessions) begin
      case (offset)
        RegCplLo:    memory.cpl_base[session][31:0] = data & 32'hFFFF_FFE0;
        RegCplHi:    memory.cpl_base[session][39:32] = data[7:0];
        RegRingLog2: memory.cpl_entries[session] = 1 << ((data[3:0] >= 1 && data[3:0] <= 10) ?
                                                         data[3:0] : 1);
        RegDoorbell: doorbell_cycle[session] = cycles;
        RegCmd: begin
          if (data[1]) begin
            memory.cpl_stale[session] = int'(memory.cpl_next[session]);
            memory.cpl_next[session]  = 0;
          end
        end
        default: ;
      endcase
    end
  endtask

  task automatic apb_read_check(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask,
                                bit expect_err);
    logic [31:0] data;
    bit          slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    if (slverr != expect_err || (data & mask) != (expected & mask)) begin
      $display("FAIL APB read %h = %h (PSLVERR %0b), expected %h under mask %h (PSLVERR %0b)",
               addr, data, slverr, expected, mask, expect_err);
      fail_count++;
    end
  endtask

  task automatic apb_poll(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask,
                          longint timeout, bit at_least);
    logic [31:0] data;
    bit          slverr;
    longint      start = cycles;
    forever begin
      apb_access(1'b0, addr, '0, data, slverr);
      if (slverr) begin
        $display("FAIL PSLVERR on a poll of %h", addr);
        $fatal(1);
      end
      if (at_least ? (16'(data[15:0] - expected[15:0]) < 16'h8000) :
          ((data & mask) == (expected & mask))) break;
      if (cycles - start > timeout) begin
        $display("FAIL poll of %h timed out after %0d cycles: %h, waiting for %h", addr,
                 timeout, data, expected);
        $fatal(1);
      end
      repeat (16) @(posedge clk_i);
    end
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  localparam int unsigned ResetReadyCycles = 8;

  // The memory side is reset with the block, as an AXI interface reset
  // requires, unless the block is reset alone after a quiesce.
  task automatic enter_reset(bit with_memory);
    @(negedge clk_i);
    rst_ni = 1'b0;
    if (with_memory) mem_rst_ni = 1'b0;
    repeat (8) @(posedge clk_i);
    for (int s = 0; s < NumSessions; s++) memory.cpl_next[s] = 0;
    @(negedge clk_i);
  endtask

  task automatic global_reset();
    enter_reset(1'b1);
    rst_ni     = 1'b1;
    mem_rst_ni = 1'b1;
  endtask

  // An APB access that starts in reset or in the first cycle after rst_ni
  // rises must complete within ResetReadyCycles rising edges of the release.
  task automatic reset_access(bit with_memory, bit during, bit write, logic [15:0] addr,
                              logic [31:0] data, logic [31:0] mask, bit expect_err);
    int edges;
    enter_reset(with_memory);
    apb_psel_i    = 1'b1;
    apb_penable_i = 1'b0;
    apb_pwrite_i  = write;
    apb_paddr_i   = addr;
    apb_pwdata_i  = data;
    apb_pstrb_i   = 4'hF;
    if (during) begin
      @(negedge clk_i);
      apb_penable_i = 1'b1;
      repeat (2) @(negedge clk_i);
    end
    rst_ni     = 1'b1;
    mem_rst_ni = 1'b1;
    edges      = 0;
    if (!during) begin
      @(posedge clk_i);
      edges++;
      @(negedge clk_i);
      apb_penable_i = 1'b1;
    end
    do begin
      @(posedge clk_i);
      edges++;
    end while (apb_pready_o !== 1'b1 && edges <= 64);
    if (edges > ResetReadyCycles) begin
      $display("FAIL APB access to %h after reset took %0d cycles, bound %0d", addr, edges,
               ResetReadyCycles);
      fail_count++;
    end
    if (apb_pslverr_o !== expect_err || (!write && (apb_prdata_o & mask) !== (data & mask))) begin
      $display("FAIL APB %0s %h after reset: data %h PSLVERR %b, expected %h under mask %h PSLVERR %0b",
               write ? "write" : "read", addr, apb_prdata_o, apb_pslverr_o, data, mask,
               expect_err);
      fail_count++;
    end
    $display("APB %0s %h completed %0d cycles after reset", write ? "write" : "read", addr, edges);
    @(negedge clk_i);
    apb_psel_i    = 1'b0;
    apb_penable_i = 1'b0;
  endtask

  // ==========================================================================
  // Result checks
  // ==========================================================================

  string case_dir;

  function automatic bit all_poison(logic [255:0] data, logic [31:0] mask);
    for (int i = 0; i < 32; i++) begin
      if (mask[i] && data[8*i+:8] != Poison) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [255:0] byte_mask(logic [31:0] mask);
    logic [255:0] wide;
    for (int i = 0; i < 32; i++) wide[8*i+:8] = {8{mask[i]}};
    return wide;
  endfunction

  // every expected beat matches, an optional one may also be untouched
  task automatic check_expected();
    int           fd;
    int           out;
    string        kind;
    longint       addr;
    logic [31:0]  mask;
    logic [255:0] expected;
    logic [255:0] actual;
    int           mismatches = 0;
    int           checked    = 0;
    fd  = $fopen({case_dir, "/expect.hex"}, "r");
    out = $fopen({case_dir, "/actual.hex"}, "w");
    if (fd == 0 || out == 0) begin
      $display("FAIL cannot open expect.hex or actual.hex in %s", case_dir);
      $fatal(1);
    end
    while ($fscanf(fd, "%s %h %h %h\n", kind, addr, mask, expected) == 4) begin
      actual = memory.peek(addr);
      $fwrite(out, "%010h %064h\n", addr, actual);
      checked++;
      if ((actual & byte_mask(mask)) == (expected & byte_mask(mask))) continue;
      if (kind == "O" && all_poison(actual, mask)) continue;
      mismatches++;
      if (mismatches <= 20) begin
        $display("FAIL memory %010h: %064h", addr, actual & byte_mask(mask));
        $display("FAIL     expected  %064h", expected & byte_mask(mask));
      end
    end
    if (!$feof(fd)) begin
      $display("FAIL unparsed line in expect.hex");
      fail_count++;
    end
    $fclose(fd);
    $fclose(out);
    $display("checked %0d expected beats, %0d mismatches", checked, mismatches);

    // beats that took an error response, for the model's record check
    out = $fopen({case_dir, "/write_errors.txt"}, "w");
    if (out == 0) begin
      $display("FAIL cannot open write_errors.txt in %s", case_dir);
      $fatal(1);
    end
    foreach (memory.failed_writes[beat_addr]) $fwrite(out, "%010h\n", beat_addr);
    $fclose(out);
    fail_count += mismatches;
  endtask

  // every reported vector lies within its job's range
  task automatic check_ranges();
    int           fd;
    string        word;
    int           session;
    int           index;
    logic [511:0] desc;
    int           violations = 0;
    fd = $fopen({case_dir, "/jobs.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL cannot open jobs.txt");
      $fatal(1);
    end
    while ($fscanf(fd, "%s %h %h %h\n", word, session, index, desc) == 4) begin
      logic [31:0] w [16];
      int          width;
      int          height;
      int          range_x;
      int          range_y;
      longint      record;
      int          record_bytes;
      int          parts;
      int          sbs;
      for (int i = 0; i < 16; i++) begin
        for (int b = 0; b < 4; b++) w[i][8*b+:8] = desc[511-8*(4*i+b)-:8];
      end
      if (word != "job" || !w[0][0] || w[0][31:24] != 8'h4D) continue;
      width   = int'(w[1][15:0]);
      height  = int'(w[1][31:16]);
      range_x = int'(w[2][7:0]);
      range_y = int'(w[2][15:8]);
      record  = longint'({w[11][7:0], w[10]});
      sbs     = ((width + 63) / 64) * ((height + 63) / 64);
      if (w[0][6]) begin
        record_bytes = RecordBytesRect;
        parts        = PartsRect;
      end else begin
        record_bytes = RecordBytes;
        parts        = Parts;
      end
      for (int sb = 0; sb < sbs; sb++) begin
        for (int p = 0; p < parts; p++) begin
          longint       entry_addr = record + longint'(record_bytes) * sb + 32 + 8 * p;
          logic [255:0] beat       = memory.peek(entry_addr & ~longint'(31));
          logic [63:0]  entry      = beat[8*int'(entry_addr%32)+:64];
          int           mv_x       = int'($signed(entry[15:0]));
          int           mv_y       = int'($signed(entry[31:16]));
          if (entry == {8{Poison}}) continue;
          if (mv_x > 8 * range_x || -mv_x > 8 * range_x || mv_y > 8 * range_y ||
              -mv_y > 8 * range_y) begin
            violations++;
            if (violations <= 10) begin
              $display("FAIL session %0d job %0d SB %0d partition %0d vector (%0d, %0d) out of range",
                       session, index, sb, p, mv_x, mv_y);
            end
          end
        end
      end
    end
    $fclose(fd);
    fail_count += violations;
  endtask

  // ==========================================================================
  // Measurements
  // ==========================================================================

  longint timer_start [4];
  longint timer_mem   [4];
  longint timer_beats [4];
  longint timer_value [4];

  // first source read of a watched live session, in the frame window
  int     live       = -1;
  longint live_start = -1;

  always @(posedge clk_i) begin
    if (rst_ni && live >= 0 && live_start < 0 && m_axi_arvalid && m_axi_arready &&
        m_axi_arid[7:5] == 3'd1 && memory.win_set[live][1] &&
        m_axi_araddr >= memory.win_low[live][1] && m_axi_araddr <= memory.win_high[live][1]) begin
      live_start = cycles;
    end
  end

  task automatic live_check(longint limit, longint timeout);
    longint start = cycles;
    while (live_start < 0 && cycles - start <= timeout) @(posedge clk_i);
    if (live_start < 0) begin
      $display("FAIL live session %0d made no source read within %0d cycles", live, timeout);
      fail_count++;
    end else begin
      $display("live session %0d: first source read %0d cycles after its doorbell", live,
               live_start - doorbell_cycle[live]);
      if (live_start - doorbell_cycle[live] > limit) begin
        $display("FAIL live start later than %0d cycles", limit);
        fail_count++;
      end
    end
  endtask

  // Paced doorbells of one live session: a job per period, each with the
  // first SB of its source plane, its size and the SBs of the jobs before it.
  int     pace_session = -1;
  int     pace_tail    = 0;
  longint pace_period  = 0;
  bit     pace_stop    = 1'b0;
  int     pace_next    = 0;
  longint pace_low     [$];
  longint pace_high    [$];
  longint pace_sbs     [$];
  longint pace_before  [$];
  longint pace_ring    [$];
  longint pace_start   [$];
  bit     pace_clear   [$];
  bit     pace_token   [$];

  // The settings are read from module variables, because the script
  // reuses its field array before a forked task starts.
  task automatic pace();
    longint origin = cycles;
    for (int k = 0; k < pace_low.size() && !pace_stop; k++) begin
      while (cycles < origin + pace_period * longint'(k)) @(posedge clk_i);
      if (pace_stop) break;
      pace_clear.push_back(memory.sb_starts[pace_session] >= pace_before[k]);
      pace_token.push_back(memory.cap_bucket >= 256);
      pace_ring.push_back(cycles);
      apb_write(16'(SessionBase + 'h100 * pace_session + RegDoorbell), 32'(pace_tail + k + 1),
                1'b0);
    end
  endtask

  // the start of a paced job is the first source read of its first SB
  always @(posedge clk_i) begin
    if (rst_ni && pace_session >= 0 && pace_next < pace_ring.size() && m_axi_arvalid &&
        m_axi_arready && m_axi_arid[7:5] == 3'd1 && longint'(m_axi_araddr) >= pace_low[pace_next] &&
        longint'(m_axi_araddr) <= pace_high[pace_next]) begin
      pace_start.push_back(cycles);
      pace_next++;
    end
  end

  // Every paced doorbell that found the session with a token and no SB of an
  // earlier job left must see its first quantum start within the limit.
  task automatic pace_check(longint limit, bit all_bounded);
    longint worst_bound = -1;
    longint worst_any   = -1;
    int     bounded     = 0;
    int     late        = 0;
    for (int k = 0; k < pace_ring.size(); k++) begin
      bit     cond = pace_clear[k] && pace_token[k];
      longint wait_cycles = k < pace_start.size() ? pace_start[k] - pace_ring[k] :
                            cycles - pace_ring[k];
      if (k < pace_start.size() && wait_cycles > worst_any) worst_any = wait_cycles;
      if (!cond) continue;
      bounded++;
      if (wait_cycles > worst_bound) worst_bound = wait_cycles;
      if (wait_cycles > limit) begin
        late++;
        if (late <= 10) begin
          $display("FAIL live job %0d started %0d cycles after its doorbell%s, limit %0d", k,
                   wait_cycles, k < pace_start.size() ? "" : " (not yet started)", limit);
        end
      end
    end
    $display("live starts: %0d doorbells, %0d started, %0d with a token and no earlier SB left",
             pace_ring.size(), pace_start.size(), bounded);
    $display("live starts: worst %0d cycles under the bound's condition, worst %0d of all, limit %0d",
             worst_bound, worst_any, limit);
    for (int k = 0; k < pace_ring.size(); k++) begin
      if (!(pace_clear[k] && pace_token[k]) && k < pace_start.size()) begin
        $display("  live job %0d outside the bound's condition (earlier SBs left %0b, token %0b): start %0d cycles",
                 k, !pace_clear[k], pace_token[k], pace_start[k] - pace_ring[k]);
      end
    end
    if (all_bounded && bounded != pace_ring.size()) begin
      $display("FAIL %0d live doorbells found no token or earlier SBs left",
               pace_ring.size() - bounded);
      fail_count++;
    end
    if (pace_ring.size() == 0) begin
      $display("FAIL no live doorbell was rung");
      fail_count++;
    end
    fail_count += late;
  endtask

  // SBs rung per session, so the window can check that each stays backlogged
  longint rung_sbs [NumSessions];

  task automatic fair_shares(int total, int live_session, int cap, int depth,
                             ref longint counts[32]);
    longint sum;
    longint live_demand;
    real    cap_limit;
    real    fill;
    longint fills;
    longint rereads;
    longint refills;
    do begin
      @(posedge clk_i);
      sum = 0;
      for (int s = 0; s < NumSessions; s++) sum += memory.sb_starts[s];
    end while (sum < longint'(total));
    for (int s = 0; s < NumSessions; s++) counts[s] = memory.sb_starts[s];
    $display("fairness over %0d SB searches from the first grant, %0d cycles:", sum, cycles -
             timer_start[3]);
    fills   = 0;
    rereads = 0;
    refills = 0;
    for (int s = 0; s < NumSessions; s++) begin
      fills   += memory.fill_beats[s];
      rereads += memory.reread_beats[s];
      refills += memory.refills[s];
      if (counts[s] == 0 && rung_sbs[s] == 0) continue;
      $display("  session %0d: %0d SB searches, %0d window-fill beats, %0d fetched again, %0d refills",
               s, counts[s], memory.fill_beats[s], memory.reread_beats[s], memory.refills[s]);
      if (s != live_session && rung_sbs[s] != 0 && counts[s] + 8 > rung_sbs[s]) begin
        $display("FAIL session %0d ran out of work in the window: %0d of %0d SBs", s, counts[s],
                 rung_sbs[s]);
        fail_count++;
      end
    end
    fill = real'(fills) / real'(sum);
    $display("window fill: %0.1f beats per SB search, %0d beats fetched again, %0d partition refills (estimate)",
             fill, rereads, refills);

    // live share against its cap and its demand
    cap_limit   = real'(cap) / 256.0 * real'(sum) + real'(depth);
    live_demand = rung_sbs[live_session];
    if (pace_session == live_session) begin
      live_demand = 0;
      for (int k = 0; k < pace_ring.size(); k++) live_demand += pace_sbs[k];
    end
    $display("live session %0d: %0d SB searches, demand %0d, cap %0.1f (CAP/256 x %0d + DEPTH)",
             live_session, counts[live_session], live_demand, cap_limit, sum);
    if (real'(counts[live_session]) > cap_limit) begin
      $display("FAIL live session %0d got more than its cap", live_session);
      fail_count++;
    end
    if (real'(live_demand) >= cap_limit) begin
      if (real'(counts[live_session]) < cap_limit - 2.0 * real'(depth)) begin
        $display("FAIL live session %0d got %0d, less than its cap less DEPTH (%0.1f)",
                 live_session, counts[live_session], cap_limit - 2.0 * real'(depth));
        fail_count++;
      end
    end else if (pace_session == live_session) begin
      longint served = 0;
      for (int k = 0; k < pace_ring.size(); k++) begin
        if (cycles - pace_ring[k] > 100000) served = pace_before[k] + pace_sbs[k];
      end
      $display("live session %0d: demand below its cap, %0d SBs rung 100000 cycles before the end of the window",
               live_session, served);
      if (counts[live_session] < served) begin
        $display("FAIL live session %0d got %0d SB searches, less than its demand %0d",
                 live_session, counts[live_session], served);
        fail_count++;
      end
    end
  endtask

  // beats of a range saved in one run and compared after another
  logic [255:0] snapshot [longint];

  task automatic snap(longint low, longint high, bit compare);
    longint key;
    longint first = low >>> 5;
    longint last  = high >>> 5;
    int     beats = 0;
    int     diffs = 0;
    if (!compare) begin
      if (memory.mem.first(key)) begin
        do begin
          if (key >= first && key <= last) begin
            snapshot[key] = memory.mem[key];
            beats++;
          end
        end while (memory.mem.next(key));
      end
      $display("snapshot of %h..%h: %0d beats", low, high, beats);
      return;
    end
    for (longint k = first; k <= last; k++) begin
      bit saved = snapshot.exists(k);
      bit now   = memory.mem.exists(k);
      if (!saved && !now) continue;
      beats++;
      if (saved != now || (saved && snapshot[k] != memory.mem[k])) begin
        diffs++;
        if (diffs <= 5) $display("FAIL beat %010h differs from the run without the rogue", k << 5);
      end
    end
    $display("compared %h..%h with the earlier run: %0d beats, %0d differ", low, high, beats,
             diffs);
    fail_count += diffs;
  endtask

  // ==========================================================================
  // Script
  // ==========================================================================

  int     script_fd;
  longint race_origin  = 0;
  int     halt_outcome = -1;
  bit     race_refused = 1'b0;

  // read the fields of one script command, and stop on a short line
  task automatic fields(string command, int count, output longint value [6]);
    int got;
    got = 0;
    for (int n = 0; n < count; n++) got += $fscanf(script_fd, "%h", value[n]);
    if (got != count) begin
      $display("FAIL unparsed script line: %s takes %0d fields, read %0d", command, count, got);
      $fatal(1);
    end
  endtask

  function automatic int probe_count(string command, int session);
    if (command == "copywait") return copy_probe.ab_done_count[session];
    if (command == "copyreqwait") return copy_probe.accepted_count[session];
    return copy_probe.window_count[session];
  endfunction

  initial begin
    string        test;
    string        root;
    string        command;
    longint       v [6];
    int unsigned  seed;
    longint       counts [32];

    seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("cases=%s", root)) root = "cases";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    case_dir = {root, "/", test};
    $display("test %s from %s, seed %0d", test, case_dir, seed);

    memory.load({case_dir, "/mem.hex"});
    memory.clear_stats();
    for (int s = 0; s < NumSessions; s++) begin
      memory.cpl_next[s] = 0;
      rung_sbs[s]        = 0;
    end
    script_fd = $fopen({case_dir, "/script.txt"}, "r");
    if (script_fd == 0) begin
      $display("FAIL cannot open %s/script.txt", case_dir);
      $fatal(1);
    end

    // Power-up reset falls before the first clock edge, so that every
    // asynchronous reset fires before anything samples the random state.
    #0.5;
    rst_ni     = 1'b0;
    mem_rst_ni = 1'b0;
    repeat (8) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni     = 1'b1;
    mem_rst_ni = 1'b1;

    forever begin
      if ($fscanf(script_fd, "%s", command) != 1) begin
        $display("FAIL script ended without end");
        $fatal(1);
      end
      if (command == "end") break;
      step = command;
      case (command)

        // registers
        "apbw": begin
          fields(command, 3, v);
          apb_write(16'(v[0]), 32'(v[1]), v[2] != 0);
        end
        "apbr": begin
          fields(command, 4, v);
          apb_read_check(16'(v[0]), 32'(v[1]), 32'(v[2]), v[3] != 0);
        end
        "apbshow": begin
          logic [31:0] data;
          bit          slverr;
          fields(command, 1, v);
          apb_access(1'b0, 16'(v[0]), '0, data, slverr);
          $display("APB read %h = %h at cycle %0d", v[0], data, cycles);
        end
        "poll": begin
          fields(command, 4, v);
          apb_poll(16'(v[0]), 32'(v[1]), 32'(v[2]), v[3], 1'b0);
        end
        "pollge": begin
          fields(command, 3, v);
          apb_poll(16'(v[0]), 32'(v[1]), 32'hFFFF, v[2], 1'b1);
        end
        "win", "winreg": begin
          longint block;
          fields(command, 6, v);
          if (command == "win") begin
            memory.win_low[v[0]][v[1]]   = 40'(v[2]);
            memory.win_high[v[0]][v[1]]  = 40'(v[3]);
            memory.win_read[v[0]][v[1]]  = v[4] != 0;
            memory.win_write[v[0]][v[1]] = v[5] != 0;
            memory.win_set[v[0]][v[1]]   = 1'b1;
          end
          block = longint'(SessionBase) + 'h100 * v[0] + 'h10 * v[1];
          apb_write(16'(block + 'h40), 32'(v[2]) & 32'hFFFF_FFC0, 1'b0);
          apb_write(16'(block + 'h44), 32'(v[2] >> 32) & 32'hFF | 32'(v[4] != 0) << 8 |
                    32'(v[5] != 0) << 9, 1'b0);
          apb_write(16'(block + 'h48), 32'(v[3]) & 32'hFFFF_FFC0, 1'b0);
          apb_write(16'(block + 'h4C), 32'(v[3] >> 32) & 32'hFF, 1'b0);
        end
        "irq": begin
          fields(command, 2, v);
          repeat (3) @(posedge clk_i);
          if (irq_o[v[0]] !== v[1][0]) begin
            $display("FAIL irq_o[%0d] = %b, expected %0d", v[0], irq_o[v[0]], v[1]);
            fail_count++;
          end
        end

        // resets
        "reset": global_reset();
        "resetapb": begin
          fields(command, 6, v);
          reset_access(v[0][0], v[0][1], v[1] != 0, 16'(v[2]), 32'(v[3]), 32'(v[4]), v[5] != 0);
        end
        "reload": memory.load({case_dir, "/mem.hex"});

        // memory behaviour
        "wait": begin
          fields(command, 1, v);
          repeat (v[0]) @(posedge clk_i);
        end
        "latency": begin
          fields(command, 4, v);
          memory.latency_min  = 32'(v[0]);
          memory.latency_max  = 32'(v[1]);
          memory.wlatency_min = 32'(v[2]);
          memory.wlatency_max = 32'(v[3]);
        end
        "stall": begin
          fields(command, 1, v);
          memory.stall_pct = 32'(v[0]);
        end
        "inject", "injectw", "clear": begin
          fields(command, 2, v);
          if (command == "inject") memory.read_fault[v[0]] = 2'(v[1]);
          else if (command == "injectw") memory.write_fault[v[0]] = 2'(v[1]);
          else if (v[1] != 0) memory.write_fault.delete(v[0]);
          else memory.read_fault.delete(v[0]);
        end
        "exokay": begin
          fields(command, 1, v);
          memory.exokay = v[0] != 0;
        end
        "holdw": begin
          fields(command, 1, v);
          memory.hold_w = v[0] != 0;
        end
        "holdr": begin
          fields(command, 5, v);
          memory.hold_low     = v[0];
          memory.hold_high    = v[1];
          memory.trigger_low  = v[2];
          memory.trigger_high = v[3];
          memory.hold_bound   = v[4];
        end
        "hold", "holdwin": begin
          longint first;
          longint last;
          fields(command, 5, v);
          if (v[0] >= memory.NumHolds || v[1] == 0 || v[1] > 3) begin
            $display("FAIL %s: hold %0d kind %0d is not one of %0d holds of kind 1 to 3",
                     command, v[0], v[1], memory.NumHolds);
            $fatal(1);
          end
          first = v[2];
          last  = v[3];
          if (command == "holdwin") begin
            if (!memory.win_set[v[2]][v[3]]) begin
              $display("FAIL holdwin: window %0d of session %0d is not set", v[3], v[2]);
              $fatal(1);
            end
            first = longint'(memory.win_low[v[2]][v[3]]);
            last  = longint'(memory.win_high[v[2]][v[3]]);
          end
          memory.hold_set(int'(v[0]), int'(v[1]), first, last, v[4]);
        end
        "release": begin
          fields(command, 1, v);
          memory.hold_release(int'(v[0]));
          repeat (2) @(posedge clk_i);
        end
        "holdwait": begin
          longint start;
          fields(command, 3, v);
          start = cycles;
          while (memory.hold_caught[v[0]] < int'(v[1]) && cycles - start <= v[2]) begin
            @(posedge clk_i);
          end
          if (memory.hold_caught[v[0]] < int'(v[1])) begin
            $display("FAIL hold %0d caught %0d transactions in %0d cycles, waiting for %0d", v[0],
                     memory.hold_caught[v[0]], v[2], v[1]);
            memory.hold_report();
            $fatal(1);
          end
        end
        "held": begin
          fields(command, 2, v);
          if (memory.hold_held[v[0]] < int'(v[1])) begin
            $display("FAIL hold %0d holds %0d transactions, expected at least %0d", v[0],
                     memory.hold_held[v[0]], v[1]);
            fail_count++;
          end
        end

        // Race commands place events at cycles counted from an origin, in the
        // memory's cycle count, which the block's port sampling follows.
        "race": begin
          fields(command, 1, v);
          race_origin  = memory.cycle + v[0];
          race_refused = 1'b0;
        end
        "releaseat": begin
          fields(command, 2, v);
          if (race_origin + v[1] - 1 <= memory.cycle + 2) begin
            $display("FAIL releaseat: cycle %0d of the race has passed", v[1]);
            $fatal(1);
          end
          memory.hold_release_at(int'(v[0]), race_origin + v[1]);
        end
        "apbwat": begin
          longint ready;
          fields(command, 3, v);
          @(negedge clk_i);
          if (memory.cycle > race_origin + v[0] - 1) begin
            $display("FAIL apbwat: cycle %0d of the race has passed", v[0]);
            $fatal(1);
          end
          while (memory.cycle < race_origin + v[0] - 1) @(negedge clk_i);
          apb_write(16'(v[1]), 32'(v[2]), 1'b0);
          ready = memory.cycle - race_origin - 1;
          $display("race: APB write %h = %h in its access phase at cycle %0d, PREADY at %0d",
                   v[1], v[2], v[0], ready);
        end
        // An APB write at a race cycle that may be refused. Later apbrace and
        // watched commands check the value given for its outcome.
        "apbwtry": begin
          logic [31:0] unused;
          bit          slverr;
          longint      ready;
          fields(command, 3, v);
          @(negedge clk_i);
          if (memory.cycle > race_origin + v[0] - 1) begin
            $display("FAIL apbwtry: cycle %0d of the race has passed", v[0]);
            $fatal(1);
          end
          while (memory.cycle < race_origin + v[0] - 1) @(negedge clk_i);
          apb_access(1'b1, 16'(v[1]), 32'(v[2]), unused, slverr);
          race_refused = slverr;
          ready = memory.cycle - race_origin - 1;
          $display("race: APB write %h = %h in its access phase at cycle %0d, PREADY at %0d, %0s",
                   v[1], v[2], v[0], ready, slverr ? "refused" : "accepted");
        end
        "apbrace": begin
          logic [31:0] data;
          logic [31:0] expected;
          bit          slverr;
          fields(command, 4, v);
          expected = race_refused ? 32'(v[3]) : 32'(v[2]);
          apb_access(1'b0, 16'(v[0]), '0, data, slverr);
          if (slverr || (data & 32'(v[1])) != (expected & 32'(v[1]))) begin
            $display("FAIL APB read %h = %h (PSLVERR %0b), expected %h under mask %h after the %0s race write",
                     v[0], data, slverr, expected, v[1], race_refused ? "refused" : "accepted");
            fail_count++;
          end
        end

        // DOORBELL, or any write, repeated at a fixed period from a race cycle
        // until one is accepted. The first write must be refused, so that the
        // sweep starts before the event it straddles.
        "ringsweep": begin
          logic [31:0] unused;
          bit          slverr;
          longint      at;
          int          refused;
          int          session;
          fields(command, 5, v);
          at      = v[2];
          refused = 0;
          slverr  = 1'b1;
          session = (int'(v[0]) - SessionBase) / 'h100;
          while (slverr && at <= v[2] + v[4]) begin
            @(negedge clk_i);
            while (memory.cycle > race_origin + at - 1) at += v[3];
            while (memory.cycle < race_origin + at - 1) @(negedge clk_i);
            apb_access(1'b1, 16'(v[0]), 32'(v[1]), unused, slverr);
            if (slverr) begin
              refused++;
              at += v[3];
            end
          end
          if (slverr) begin
            $display("FAIL ringsweep: every write to %h refused from race cycle %0d to %0d", v[0],
                     v[2], v[2] + v[4]);
            fail_count++;
          end else begin
            $display("ringsweep: write %h = %h accepted in its access phase at race cycle %0d after %0d refused, %0d cycles after session %0d's last read beat",
                     v[0], v[1], at, refused, race_origin + at - memory.read_last[session], session);
            if (refused == 0) begin
              $display("FAIL ringsweep: the first write was accepted");
              fail_count++;
            end
          end
        end

        "racewait": begin
          longint start;
          fields(command, 3, v);
          start = cycles;
          while (memory.hold_seen[v[0]] < 0 && cycles - start <= v[2]) @(posedge clk_i);
          $display("race: hold %0d response at cycle %0d, placed at %0d", v[0],
                   memory.hold_seen[v[0]] - race_origin, v[1]);
          if (memory.hold_seen[v[0]] != race_origin + v[1]) begin
            $display("FAIL race: hold %0d response not at its cycle", v[0]);
            fail_count++;
          end
        end

        // Back-to-back reads of a register until it shows its final value, with
        // every earlier value equal to the one allowed on the way.
        "pollpath": begin
          logic [31:0] data;
          bit          slverr;
          longint      start;
          fields(command, 5, v);
          start = cycles;
          forever begin
            apb_access(1'b0, 16'(v[0]), '0, data, slverr);
            if ((data & 32'(v[1])) == 32'(v[2])) break;
            if ((data & 32'(v[1])) != 32'(v[3])) begin
              $display("FAIL poll of %h read %h at race cycle %0d, allowed %h before %h under mask %h",
                       v[0], data, memory.cycle - race_origin, v[3], v[2], v[1]);
              fail_count++;
              break;
            end
            if (cycles - start > v[4]) begin
              $display("FAIL poll of %h still %h after %0d cycles, waiting for %h", v[0], data,
                       v[4], v[2]);
              fail_count++;
              break;
            end
          end
        end

        // a register read that may take one of two values
        "apbr2": begin
          logic [31:0] data;
          bit          slverr;
          fields(command, 4, v);
          apb_access(1'b0, 16'(v[0]), '0, data, slverr);
          if (slverr || ((data & 32'(v[1])) != 32'(v[2]) && (data & 32'(v[1])) != 32'(v[3]))) begin
            $display("FAIL APB read %h = %h (PSLVERR %0b), allowed %h or %h under mask %h", v[0],
                     data, slverr, v[2], v[3], v[1]);
            fail_count++;
          end
        end

        // session ERROR and the code of one completion, one of two pairs
        "outcome": begin
          logic [31:0]  data;
          logic [255:0] beat;
          bit           slverr;
          int           error;
          int           code;
          fields(command, 6, v);
          apb_access(1'b0, 16'(SessionBase + 'h100 * v[0] + 'hC4), '0, data, slverr);
          beat  = memory.peek(v[1]);
          error = int'(data[11:8]);
          code  = int'(beat[7:0]);
          $display("session %0d outcome: ERROR %0d, completion %h code %0d", v[0], error, v[1],
                   code);
          if (!((error == v[2] && code == v[3]) || (error == v[4] && code == v[5]))) begin
            $display("FAIL session %0d: ERROR %0d with code %0d, allowed %0d with %0d or %0d with %0d",
                     v[0], error, code, v[2], v[3], v[4], v[5]);
            fail_count++;
          end
        end

        // Wait until CPL_COUNT reaches HEAD and STATE leaves RUNNING, then tie
        // HEAD, STATE, ERROR and the code of one completion to one of a list of
        // outcomes. With the tie field set, only the outcome matched by the last
        // such command is allowed.
        "haltoutcome": begin
          logic [31:0] head;
          logic [31:0] count;
          logic [31:0] status;
          bit          slverr;
          bit          refused;
          longint      start;
          longint      allowed [6];
          int          code;
          int          matched;
          int          block;
          fields(command, 5, v);
          block   = SessionBase + 'h100 * int'(v[0]);
          start   = cycles;
          matched = -1;
          forever begin
            apb_access(1'b0, 16'(block + RegHead), '0, head, slverr);
            refused = slverr;
            apb_access(1'b0, 16'(block + RegCplCount), '0, count, slverr);
            refused |= slverr;
            apb_access(1'b0, 16'(block + RegStatus), '0, status, slverr);
            if (refused || slverr) begin
              $display("FAIL PSLVERR on a read of session %0d's registers", v[0]);
              $fatal(1);
            end
            if (head[15:0] == count[15:0] && status[1:0] != 2'd1) break;
            if (cycles - start > v[2]) break;
          end
          code = int'(memory.peek(v[1]) & 'hFF);
          $display("session %0d halt outcome at cycle %0d, %0d cycles from cycle %0d: HEAD %0d, CPL_COUNT %0d, STATE %0d, ERROR %0d, completion %h code %0d",
                   v[0], cycles, cycles - start, start, head[15:0], count[15:0], status[1:0],
                   status[11:8], v[1], code);
          if (head[15:0] != count[15:0]) begin
            $display("FAIL session %0d: CPL_COUNT %0d has not reached HEAD %0d within %0d cycles",
                     v[0], count[15:0], head[15:0], v[2]);
            fail_count++;
          end else if (status[1:0] == 2'd1) begin
            $display("FAIL session %0d: still RUNNING after %0d cycles with CPL_COUNT at HEAD",
                     v[0], v[2]);
            fail_count++;
          end
          for (int n = 0; n < int'(v[4]); n++) begin
            fields(command, 4, allowed);
            if (v[3] != 0 && halt_outcome >= 0 && n != halt_outcome) continue;
            $display("  allowed: HEAD %0d, STATE %0d, ERROR %0d, code %0d", allowed[0],
                     allowed[1], allowed[2], allowed[3]);
            if (head[15:0] == 16'(allowed[0]) && status[1:0] == 2'(allowed[1]) &&
                status[11:8] == 4'(allowed[2]) && code == int'(allowed[3])) begin
              matched = n;
            end
          end
          if (matched < 0) begin
            $display("FAIL session %0d: HEAD %0d, STATE %0d, ERROR %0d with code %0d is none of the allowed outcomes",
                     v[0], head[15:0], status[1:0], status[11:8], code);
            fail_count++;
          end
          halt_outcome = matched;
        end

        "axitrace": begin
          fields(command, 1, v);
          memory.axi_trace  = v[0][0];
          memory.hold_trace = v[0][1];
        end

        // quanta seen at the descriptor engine
        "waitopen": begin
          longint start;
          fields(command, 3, v);
          start = cycles;
          while (!(tb_probe_pkg::quantum_open[v[0]] && tb_probe_pkg::quantum_taken[v[0]] == 0 &&
                   tb_probe_pkg::probe_cycle - tb_probe_pkg::quantum_since[v[0]] >= v[1]) &&
                 cycles - start <= v[2]) begin
            @(posedge clk_i);
          end
          if (!tb_probe_pkg::quantum_open[v[0]] || tb_probe_pkg::quantum_taken[v[0]] != 0) begin
            $display("FAIL no quantum of session %0d stayed open for %0d cycles with no SB taken, waited %0d cycles",
                     v[0], v[1], v[2]);
            memory.hold_report();
            $fatal(1);
          end
          $display("session %0d: quantum of %0d SBs open for %0d cycles with no SB taken, cycle %0d",
                   v[0], tb_probe_pkg::quantum_count[v[0]],
                   tb_probe_pkg::probe_cycle - tb_probe_pkg::quantum_since[v[0]], cycles);
        end
        // the next grant (0) or quantum end (1) of any session, then a delay
        "quantumwait": begin
          longint start;
          longint seen;
          fields(command, 3, v);
          start = cycles;
          seen  = (v[0] == 0) ? tb_probe_pkg::grants_seen : tb_probe_pkg::ends_seen;
          while (((v[0] == 0) ? tb_probe_pkg::grants_seen : tb_probe_pkg::ends_seen) == seen &&
                 cycles - start <= v[2]) begin
            @(posedge clk_i);
          end
          if (((v[0] == 0) ? tb_probe_pkg::grants_seen : tb_probe_pkg::ends_seen) == seen) begin
            $display("FAIL no %s within %0d cycles", (v[0] == 0) ? "grant" : "quantum end", v[2]);
            fail_count++;
          end
          repeat (v[1]) @(posedge clk_i);
          $display("%s %0d: delay %0d ends at cycle %0d", (v[0] == 0) ? "grant" : "quantum end",
                   (v[0] == 0) ? tb_probe_pkg::grants_seen : tb_probe_pkg::ends_seen, v[1], cycles);
        end
        // The second field makes an end with SBs accepted a failure; without it
        // the count is only printed.
        "emptyend": begin
          fields(command, 2, v);
          $display("session %0d: last quantum ended with %0d of %0d SBs accepted", v[0],
                   tb_probe_pkg::last_end_count[v[0]], tb_probe_pkg::last_end_grant[v[0]]);
          if (v[1] != 0 && (tb_probe_pkg::quantum_open[v[0]] ||
                            tb_probe_pkg::last_end_count[v[0]] != 0)) begin
            $display("FAIL session %0d: the last quantum is open or ended with SBs accepted",
                     v[0]);
            fail_count++;
          end
        end

        // region copies and partitions seen by the copy probe
        "copycheck": begin
          fields(command, 1, v);
          copy_probe.armed = v[0] != 0;
        end
        "copywait", "copyreqwait", "winwait": begin
          longint start;
          fields(command, 3, v);
          start = cycles;
          while (probe_count(command, int'(v[0])) < int'(v[1]) && cycles - start <= v[2]) begin
            @(posedge clk_i);
          end
          if (probe_count(command, int'(v[0])) < int'(v[1])) begin
            $display("FAIL %s: session %0d reached %0d of %0d in %0d cycles", command, v[0],
                     probe_count(command, int'(v[0])), v[1], v[2]);
            memory.hold_report();
            $fatal(1);
          end
          $display("%s: session %0d reached %0d at cycle %0d", command, v[0], v[1], cycles);
        end
        "killarm": begin
          fields(command, 1, v);
          copy_probe.arm_kill(int'(v[0]));
        end
        "killphase": begin
          fields(command, 3, v);
          copy_probe.check_kill(int'(v[0]), int'(v[1]), v[2] != 0);
        end
        "moved": begin
          fields(command, 1, v);
          copy_probe.check_moved(int'(v[0]));
        end
        "partkeep": begin
          fields(command, 1, v);
          copy_probe.check_kept(int'(v[0]));
        end
        "order": begin
          int expected [5];
          fields(command, 6, v);
          for (int k = 0; k < 5; k++) expected[k] = int'(v[k+1]);
          copy_probe.check_order(int'(v[0]), expected);
        end
        "refill", "refillwait": begin
          fields(command, 1, v);
          copy_probe.check_refill(int'(v[0]), command == "refillwait");
        end
        "copyend": copy_probe.check_end();

        "watch", "watchr": begin
          fields(command, 2, v);
          memory.watch_low   = v[0];
          memory.watch_high  = v[1];
          memory.watch_count = 0;
          memory.watch_reads = command == "watchr";
        end
        "waitwatch": begin
          longint start;
          fields(command, 2, v);
          start = cycles;
          while (memory.watch_count < int'(v[0]) && cycles - start <= v[1]) @(posedge clk_i);
          if (memory.watch_count < int'(v[0])) begin
            $display("FAIL %0d %0s bursts to %h..%h seen in %0d cycles, waiting for %0d",
                     memory.watch_count, memory.watch_reads ? "read" : "write", memory.watch_low,
                     memory.watch_high, v[1], v[0]);
            $fatal(1);
          end
        end
        // watched bursts since the watch was set, the second count after a
        // refused race write
        "watched": begin
          int expected;
          fields(command, 2, v);
          expected = race_refused ? int'(v[1]) : int'(v[0]);
          $display("%0d %0s bursts to %h..%h seen", memory.watch_count,
                   memory.watch_reads ? "read" : "write", memory.watch_low, memory.watch_high);
          if (memory.watch_count != expected) begin
            $display("FAIL %0d bursts seen, expected %0d", memory.watch_count, expected);
            fail_count++;
          end
        end

        // bytes copied within memory, as software writes a descriptor
        "copy": begin
          fields(command, 3, v);
          for (longint offset = 0; offset < v[2]; offset += 32) begin
            memory.poke(v[1] + offset, memory.peek(v[0] + offset), '1);
          end
        end

        // read bursts outstanding per session
        "outclear": begin
          for (int s = 0; s < NumSessions; s++) memory.out_peak[s] = memory.out_now[s];
        end
        "outpeak": begin
          fields(command, 2, v);
          $display("session %0d: at most %0d read bursts outstanding, limit %0d", v[0],
                   memory.out_peak[v[0]], v[1]);
          if (memory.out_peak[v[0]] > int'(v[1]) || memory.out_peak[v[0]] == 0) begin
            $display("FAIL session %0d had %0d read bursts outstanding, limit %0d", v[0],
                     memory.out_peak[v[0]], v[1]);
            fail_count++;
          end
        end

        "fence": begin
          fields(command, 2, v);
          memory.fence_low.push_back(v[0]);
          memory.fence_high.push_back(v[1]);
        end
        "memidle": begin
          if (!memory.quiet()) begin
            $display("FAIL STATUS.IDLE read while the memory holds outstanding transactions");
            fail_count++;
          end
        end

        // measurements
        "tstart": begin
          fields(command, 1, v);
          timer_start[v[0]] = cycles;
          timer_mem[v[0]]   = memory.cycle;
          timer_beats[v[0]] = memory.read_beats;
        end

        // stop at the last completion write of the sessions in a mask, so that
        // script steps of other sessions do not stretch the measure
        "tdone": begin
          longint last;
          fields(command, 3, v);
          last = timer_mem[v[0]];
          for (int s = 0; s < NumSessions; s++) begin
            if (v[2][s] && memory.cpl_last[s] > last) last = memory.cpl_last[s];
          end
          timer_value[v[0]] = last - timer_mem[v[0]];
          $display("timer %0d: %0d cycles to the last completion of sessions %h, %0d SB searches, %0.1f cycles per SB-reference",
                   v[0], timer_value[v[0]], v[2], v[1], real'(timer_value[v[0]]) / real'(v[1]));
          timer_value[v[0]] = timer_value[v[0]] * 1000 / v[1];
        end
        "tstop": begin
          fields(command, 2, v);
          timer_value[v[0]] = cycles - timer_start[v[0]];
          $display("timer %0d: %0d cycles, %0d SB searches, %0.1f cycles per SB-reference, %0.1f read beats per SB",
                   v[0], timer_value[v[0]], v[1], real'(timer_value[v[0]]) / real'(v[1]),
                   real'(memory.read_beats - timer_beats[v[0]]) / real'(v[1]));
          timer_value[v[0]] = timer_value[v[0]] * 1000 / v[1];
        end
        "limit": begin
          fields(command, 2, v);
          $display("timer %0d: %0.1f cycles per SB-reference, limit %0d", v[0],
                   real'(timer_value[v[0]]) / 1000.0, v[1]);
          if (timer_value[v[0]] > v[1] * 1000) begin
            $display("FAIL timer %0d over its limit", v[0]);
            fail_count++;
          end
        end
        "tcompare": begin
          fields(command, 3, v);
          $display("timer %0d against timer %0d: %0.2f%%", v[1], v[0],
                   100.0 * real'(timer_value[v[1]]) / real'(timer_value[v[0]]) - 100.0);
          if (timer_value[v[1]] * 100 > timer_value[v[0]] * (100 + v[2])) begin
            $display("FAIL throughput of timer %0d more than %0d%% below timer %0d", v[1], v[2],
                     v[0]);
            fail_count++;
          end
        end
        "live": begin
          fields(command, 1, v);
          live       = int'(v[0]);
          live_start = -1;
        end
        "livecheck": begin
          fields(command, 2, v);
          live_check(v[0], v[1]);
        end
        "irqallow": begin
          fields(command, 2, v);
          repeat (3) @(posedge clk_i);
          irq_allowed  = 32'(v[0]);
          irq_required = 32'(v[1]);
        end
        "mark": begin
          fields(command, 3, v);
          memory.mark_session[v[0]] = int'(v[1]);
          memory.mark_column[v[0]]  = int'(v[2]);
        end
        "cap": begin
          fields(command, 3, v);
          memory.cap_session = int'(v[0]);
          memory.cap_share   = int'(v[1]);
          memory.cap_depth   = int'(v[2]);
          memory.cap_bucket  = 256 * int'(v[2]);
        end
        "rung": begin
          fields(command, 2, v);
          rung_sbs[v[0]] += v[1];
        end
        "trace": begin
          fields(command, 1, v);
          memory.sb_trace = v[0] != 0;
        end
        "clearstats": begin
          memory.clear_stats();
          timer_start[3] = cycles;
        end
        "pacejob": begin
          fields(command, 4, v);
          pace_low.push_back(v[0]);
          pace_high.push_back(v[1]);
          pace_sbs.push_back(v[2]);
          pace_before.push_back(v[3]);
        end
        "pace": begin
          fields(command, 3, v);
          pace_session = int'(v[0]);
          pace_tail    = int'(v[1]);
          pace_period  = v[2];
          fork
            pace();
          join_none
        end
        "pacestop": begin
          fields(command, 2, v);
          pace_stop = 1'b1;
          pace_check(v[0], v[1] != 0);
        end
        "snap", "same": begin
          fields(command, 2, v);
          snap(v[0], v[1], command == "same");
        end
        "fair": begin
          fields(command, 4, v);
          fair_shares(int'(v[0]), int'(v[1]), int'(v[2]), int'(v[3]), counts);
        end
        "share": begin
          longint vod;
          real    share;
          real    target;
          fields(command, 3, v);
          vod = 0;
          for (int s = 0; s < 8; s++) vod += counts[s];
          share  = real'(counts[v[0]]) / real'(vod);
          target = real'(v[1]) / real'(v[2]);
          $display("session %0d share %0.4f (%0d of %0d), weighted share %0.4f, limit %0.4f to %0.4f",
                   v[0], share, counts[v[0]], vod, target, 0.97 * target, 1.03 * target);
          if (share - target > 0.03 * target || target - share > 0.03 * target) begin
            $display("FAIL session %0d share outside 3%% of its weighted share", v[0]);
            fail_count++;
          end
        end
        default: begin
          $display("FAIL unknown script command %s", command);
          $fatal(1);
        end
      endcase
    end
    $fclose(script_fd);

    // let write responses land before the memory is read back
    repeat (100) @(posedge clk_i);
    for (int h = 0; h < memory.NumHolds; h++) begin
      if (memory.hold_held[h] != 0) begin
        $display("FAIL hold %0d still holds %0d transactions at the end of the script", h,
                 memory.hold_held[h]);
        fail_count++;
      end
    end
    check_expected();
    check_ranges();
    fail_count += memory.errors + irq_failures + copy_probe.failures;
    $display("%0d cycles, %0d read beats, %0d write beats", cycles, memory.read_beats,
             memory.write_beats);
    if (fail_count != 0) begin
      $display("FAIL %s: %0d errors", test, fail_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
