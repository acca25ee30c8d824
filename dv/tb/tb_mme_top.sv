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
  localparam int unsigned RegCmd      = 32'hC0;
  localparam logic [7:0]  Poison      = 8'hEE;

  logic clk_i  = 1'b0;
  logic rst_ni = 1'b1;

  always #1 clk_i = ~clk_i;

  longint cycles      = 0;
  longint max_cycles  = 64'd200_000_000;
  int     fail_count  = 0;

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("FAIL watchdog: %0d cycles", cycles);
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
    .rst_ni    (rst_ni),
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
  `TB_ASSERT(ready_high, m_axi_rready && m_axi_bready)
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

  // ==========================================================================
  // APB bus-functional model
  // ==========================================================================

  longint doorbell_cycle [NumSessions];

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
        RegCmd:      if (data[1]) memory.cpl_next[session] = 0;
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

  // The memory side is reset with the block, as an AXI interface reset requires.
  task automatic global_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (8) @(posedge clk_i);
    for (int s = 0; s < NumSessions; s++) memory.cpl_next[s] = 0;
    @(negedge clk_i);
    rst_ni = 1'b1;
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
      for (int sb = 0; sb < sbs; sb++) begin
        for (int p = 0; p < 85; p++) begin
          longint       entry_addr = record + 768 * sb + 32 + 8 * p;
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
  longint timer_beats [4];
  longint timer_value [4];

  task automatic fair_shares(int total, int live, int cap, int depth, ref longint counts[32]);
    longint sum;
    do begin
      @(posedge clk_i);
      sum = 0;
      for (int s = 0; s < NumSessions; s++) sum += memory.record_beats[s] / 24;
    end while (sum < longint'(total));
    for (int s = 0; s < NumSessions; s++) counts[s] = memory.record_beats[s] / 24;
    $display("fairness over %0d SB searches:", sum);
    for (int s = 0; s < NumSessions; s++) begin
      if (counts[s] != 0) $display("  session %0d: %0d SBs", s, counts[s]);
    end
    if (real'(counts[live]) > real'(cap) / 256.0 * real'(sum) + real'(depth)) begin
      $display("FAIL live session %0d got %0d SBs, cap allows %0.1f", live, counts[live],
               real'(cap) / 256.0 * real'(sum) + real'(depth));
      fail_count++;
    end
  endtask

  // ==========================================================================
  // Script
  // ==========================================================================

  initial begin
    string        test;
    string        root;
    string        command;
    int           fd;
    longint       a;
    longint       b;
    longint       c;
    longint       d;
    longint       e;
    longint       f;
    int           i;
    int           j;
    int unsigned  seed;
    longint       counts [32];
    int           live;

    seed = 1;
    live = -1;

    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("cases=%s", root)) root = "cases";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("lat_min=%d", memory.latency_min));
    void'($value$plusargs("lat_max=%d", memory.latency_max));
    void'($value$plusargs("stall=%d", memory.stall_pct));
    void'($value$plusargs("rd_err=%d", memory.error_pct));
    void'($urandom(seed));
    case_dir = {root, "/", test};
    $display("test %s from %s, seed %0d", test, case_dir, seed);

    memory.load({case_dir, "/mem.hex"});
    for (int s = 0; s < NumSessions; s++) memory.cpl_next[s] = 0;
    fd = $fopen({case_dir, "/script.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s/script.txt", case_dir);
      $fatal(1);
    end

    // a falling edge on rst_ni, so that every asynchronous reset fires
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (8) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    forever begin
      if ($fscanf(fd, "%s", command) != 1) begin
        $display("FAIL script ended without end");
        $fatal(1);
      end
      if (command == "end") break;
      case (command)
        "apbw": begin
          void'($fscanf(fd, "%h %h %h", a, b, c));
          apb_write(16'(a), 32'(b), c != 0);
        end
        "apbr": begin
          void'($fscanf(fd, "%h %h %h %h", a, b, c, d));
          apb_read_check(16'(a), 32'(b), 32'(c), d != 0);
        end
        "poll": begin
          void'($fscanf(fd, "%h %h %h %h", a, b, c, d));
          apb_poll(16'(a), 32'(b), 32'(c), d, 1'b0);
        end
        "pollge": begin
          void'($fscanf(fd, "%h %h %h", a, b, c));
          apb_poll(16'(a), 32'(b), 32'hFFFF, c, 1'b1);
        end
        "win": begin
          void'($fscanf(fd, "%h %h %h %h %h %h", i, j, c, d, e, f));
          memory.win_low[i][j]   = 40'(c);
          memory.win_high[i][j]  = 40'(d);
          memory.win_read[i][j]  = e != 0;
          memory.win_write[i][j] = f != 0;
          memory.win_set[i][j]   = 1'b1;
          a = longint'(SessionBase) + 'h100 * longint'(i) + 'h10 * longint'(j);
          apb_write(16'(a + 'h40), 32'(c) & 32'hFFFF_FFC0, 1'b0);
          apb_write(16'(a + 'h44), 32'(c >> 32) & 32'hFF | 32'(e != 0) << 8 | 32'(f != 0) << 9,
                    1'b0);
          apb_write(16'(a + 'h48), 32'(d) & 32'hFFFF_FFC0, 1'b0);
          apb_write(16'(a + 'h4C), 32'(d >> 32) & 32'hFF, 1'b0);
        end
        "wait": begin
          void'($fscanf(fd, "%h", i));
          repeat (i) @(posedge clk_i);
        end
        "reset": global_reset();
        "reload": memory.load({case_dir, "/mem.hex"});
        "inject": begin
          void'($fscanf(fd, "%h %h", a, b));
          memory.read_fault[a] = 2'(b);
        end
        "injectw": begin
          void'($fscanf(fd, "%h %h", a, b));
          memory.write_fault[a] = 2'(b);
        end
        "irq": begin
          void'($fscanf(fd, "%h %h", i, b));
          @(posedge clk_i);
          if (irq_o[i] !== b[0]) begin
            $display("FAIL irq_o[%0d] = %b, expected %0d", i, irq_o[i], b);
            fail_count++;
          end
        end
        "tstart": begin
          void'($fscanf(fd, "%h", i));
          timer_start[i] = cycles;
          timer_beats[i] = memory.read_beats;
        end
        "tstop": begin
          void'($fscanf(fd, "%h %h", i, b));
          timer_value[i] = cycles - timer_start[i];
          $display("timer %0d: %0d cycles, %0d SB searches, %0.1f cycles per SB-reference, %0.1f read beats per SB",
                   i, timer_value[i], b, real'(timer_value[i]) / real'(b),
                   real'(memory.read_beats - timer_beats[i]) / real'(b));
          timer_value[i] = timer_value[i] * 1000 / b;
        end
        "limit": begin
          void'($fscanf(fd, "%h %h", i, b));
          if (timer_value[i] > b * 1000) begin
            $display("FAIL timer %0d: %0.1f cycles per SB-reference, limit %0d", i,
                     real'(timer_value[i]) / 1000.0, b);
            fail_count++;
          end
        end
        "tcompare": begin
          void'($fscanf(fd, "%h %h %h", i, j, c));
          $display("timer %0d against timer %0d: %0.2f%%", j, i,
                   100.0 * real'(timer_value[j]) / real'(timer_value[i]) - 100.0);
          if (timer_value[j] * 100 > timer_value[i] * (100 + c)) begin
            $display("FAIL throughput of timer %0d more than %0d%% below timer %0d", j, c, i);
            fail_count++;
          end
        end
        "live": begin
          void'($fscanf(fd, "%h %h", live, b));
          memory.live_session = live;
        end
        "fair": begin
          void'($fscanf(fd, "%h %h %h %h", a, b, c, d));
          fair_shares(int'(a), int'(b), int'(c), int'(d), counts);
          if (live >= 0) begin
            longint latency;
            latency = memory.live_start_cycle - doorbell_cycle[live];
            $display("live session %0d: first source read %0d cycles after its doorbell", live,
                     latency);
            if (memory.live_start_cycle < 0 || latency > 40000) begin
              $display("FAIL live start later than 40000 cycles");
              fail_count++;
            end
          end
        end
        "share": begin
          longint vod;
          real    share;
          real    target;
          vod = 0;
          void'($fscanf(fd, "%h %h %h", i, b, c));
          for (int s = 0; s < 8; s++) vod += counts[s];
          share  = real'(counts[i]) / real'(vod);
          target = real'(b) / real'(c);
          $display("session %0d share %0.4f, weighted share %0.4f", i, share, target);
          if (share - target > 0.03 * target || target - share > 0.03 * target) begin
            $display("FAIL session %0d share outside 3%% of its weighted share", i);
            fail_count++;
          end
        end
        default: begin
          $display("FAIL unknown script command %s", command);
          $fatal(1);
        end
      endcase
    end
    $fclose(fd);

    // let write responses land before the memory is read back
    repeat (100) @(posedge clk_i);
    check_expected();
    check_ranges();
    fail_count += memory.errors;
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
