// ============================================================================
// tb_mme_axi_port.sv : AXI port testbench with slave and client models
// ============================================================================

// The bus models keep their scoreboards in variables updated by blocking
// assignment inside clocked blocks, and mix int with bus widths. The client
// models share one scoreboard, written from several blocks on the same edge.
// Helper functions take int arguments wider than the fields they index.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_mme_axi_port;
  import mme_pkg::*;

  localparam int unsigned PhaseCycles   = 25000;
  localparam int unsigned DrainCycles   = 20000;
  localparam int unsigned RateCycles    = 4000;
  localparam int unsigned OneCycles     = 6000;
  localparam int unsigned Watchdog      = 3 * PhaseCycles + 5 * DrainCycles + 3 * RateCycles
                                          + OneCycles + 5000;
  localparam int unsigned TagsPerClient = 8;
  localparam int unsigned OutMin        = 1;
  localparam int unsigned NumIds        = 256;
  localparam int unsigned OneSession    = 6;
  localparam int unsigned OneReads      = 4;

  logic            clk;
  logic            rst_n;
  int unsigned     out_min;
  longint unsigned cycle;
  logic traffic_on;
  logic fault_hold;
  logic clean_addresses;
  int unsigned active_sessions;
  int          held_session;
  int          stream_client;
  int          stream_session;
  int          flood_client;
  int          flood_session;
  int unsigned stream_accepts;
  int unsigned flood_accepts;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(string message);
    $display("FAIL tb_mme_axi_port: %s", message);
    $fatal(1, "tb_mme_axi_port: %s", message);
  endfunction

  initial begin : watchdog
    repeat (Watchdog) @(posedge clk);
    fail("cycle watchdog expired");
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                 rd_req_valid [NumRdClients];
  logic                 rd_req_ready [NumRdClients];
  axi_rd_req_t          rd_req       [NumRdClients];
  logic                 rd_rsp_valid [NumRdClients];
  axi_rd_rsp_t          rd_rsp       [NumRdClients];
  logic                 wr_req_valid [NumWrClients];
  logic                 wr_req_ready [NumWrClients];
  axi_wr_req_t          wr_req       [NumWrClients];
  logic                 wr_dat_valid [NumWrClients];
  logic                 wr_dat_ready [NumWrClients];
  axi_wr_dat_t          wr_dat       [NumWrClients];
  logic                 wr_rsp_valid [NumWrClients];
  axi_wr_rsp_t          wr_rsp       [NumWrClients];
  sess_cfg_t            sess_cfg     [NumSessions];
  logic                 fault_valid;
  logic                 fault_ready;
  fault_t               fault;
  logic                 sess_busy    [NumSessions];
  logic [NumSessions-1:0] fault_pending;
  logic                 idle;

  logic [AxiIdW-1:0]    awid;
  logic [AxiAddrW-1:0]  awaddr;
  logic [AxiLenW-1:0]   awlen;
  logic [2:0]           awsize;
  logic [1:0]           awburst;
  logic                 awlock;
  logic [3:0]           awcache;
  logic [2:0]           awprot;
  logic [3:0]           awqos;
  logic                 awvalid;
  logic                 awready;
  logic [AxiDataW-1:0]  wdata;
  logic [AxiStrbW-1:0]  wstrb;
  logic                 wlast;
  logic                 wvalid;
  logic                 wready;
  logic [AxiIdW-1:0]    bid;
  logic [1:0]           bresp;
  logic                 bvalid;
  logic                 bready;
  logic [AxiIdW-1:0]    arid;
  logic [AxiAddrW-1:0]  araddr;
  logic [AxiLenW-1:0]   arlen;
  logic [2:0]           arsize;
  logic [1:0]           arburst;
  logic                 arlock;
  logic [3:0]           arcache;
  logic [2:0]           arprot;
  logic [3:0]           arqos;
  logic                 arvalid;
  logic                 arready;
  logic [AxiIdW-1:0]    rid;
  logic [AxiDataW-1:0]  rdata;
  logic [1:0]           rresp;
  logic                 rlast;
  logic                 rvalid;
  logic                 rready;

  mme_axi_port u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req),
    .rd_rsp_valid_o (rd_rsp_valid),
    .rd_rsp_o       (rd_rsp),
    .wr_req_valid_i (wr_req_valid),
    .wr_req_ready_o (wr_req_ready),
    .wr_req_i       (wr_req),
    .wr_dat_valid_i (wr_dat_valid),
    .wr_dat_ready_o (wr_dat_ready),
    .wr_dat_i       (wr_dat),
    .wr_rsp_valid_o (wr_rsp_valid),
    .wr_rsp_o       (wr_rsp),
    .sess_cfg_i     (sess_cfg),
    .out_min_i      (OutLimitW'(out_min)),
    .killed_i       ('0),
    .done_valid_i   (1'b0),
    .done_i         ('0),
    .fault_valid_o  (fault_valid),
    .fault_ready_i  (fault_ready),
    .fault_o        (fault),
    .fault_pending_o(fault_pending),
    .sess_busy_o    (sess_busy),
    .idle_o         (idle),
    .m_axi_awid_o   (awid),
    .m_axi_awaddr_o (awaddr),
    .m_axi_awlen_o  (awlen),
    .m_axi_awsize_o (awsize),
    .m_axi_awburst_o(awburst),
    .m_axi_awlock_o (awlock),
    .m_axi_awcache_o(awcache),
    .m_axi_awprot_o (awprot),
    .m_axi_awqos_o  (awqos),
    .m_axi_awvalid_o(awvalid),
    .m_axi_awready_i(awready),
    .m_axi_wdata_o  (wdata),
    .m_axi_wstrb_o  (wstrb),
    .m_axi_wlast_o  (wlast),
    .m_axi_wvalid_o (wvalid),
    .m_axi_wready_i (wready),
    .m_axi_bid_i    (bid),
    .m_axi_bresp_i  (bresp),
    .m_axi_bvalid_i (bvalid),
    .m_axi_bready_o (bready),
    .m_axi_arid_o   (arid),
    .m_axi_araddr_o (araddr),
    .m_axi_arlen_o  (arlen),
    .m_axi_arsize_o (arsize),
    .m_axi_arburst_o(arburst),
    .m_axi_arlock_o (arlock),
    .m_axi_arcache_o(arcache),
    .m_axi_arprot_o (arprot),
    .m_axi_arqos_o  (arqos),
    .m_axi_arvalid_o(arvalid),
    .m_axi_arready_i(arready),
    .m_axi_rid_i    (rid),
    .m_axi_rdata_i  (rdata),
    .m_axi_rresp_i  (rresp),
    .m_axi_rlast_i  (rlast),
    .m_axi_rvalid_i (rvalid),
    .m_axi_rready_o (rready)
  );

  // ==========================================================================
  // Reference functions
  // ==========================================================================

  function automatic logic [AxiDataW-1:0] pattern(logic [AxiAddrW-1:0] addr);
    logic [AxiDataW-1:0] data;
    for (int lane = 0; lane < 8; lane++) begin
      data[32*lane+:32] = addr[31:0] ^ (32'h9E37_79B9 * (lane + 1)) ^ {24'h0, addr[39:32]};
    end
    return data;
  endfunction

  // Slave error on about one burst in 32, and on about one in 4 for sessions
  // 8 and up, which run only in the fault flood.
  function automatic logic slave_error(logic [AxiAddrW-1:0] addr, logic write);
    logic [31:0] mixed;
    logic        flood;
    mixed = (addr[36:5] ^ {31'h0, write}) * 32'h2545_F491;
    flood = (addr[AxiAddrW-1:20] >= 20'h18) && (addr[AxiAddrW-1:20] < 20'h30);
    return flood ? (mixed[31:30] == 2'd1) : (mixed[31:28] == 4'd7 && mixed[3]);
  endfunction

  // burst fully inside one enabled window, in byte addresses
  function automatic logic window_ok(int unsigned session, logic [AxiAddrW-1:0] addr,
                                     int unsigned len, logic write);
    logic [AxiAddrW:0] first_byte;
    logic [AxiAddrW:0] last_byte;
    logic [AxiAddrW:0] low;
    logic [AxiAddrW:0] high;
    logic              enabled;
    first_byte = {1'b0, addr};
    last_byte  = first_byte + (AxiAddrW + 1)'(32 * (len + 1) - 1);
    for (int n = 0; n < 4; n++) begin
      enabled = write ? sess_cfg[session].windows[n].write_en : sess_cfg[session].windows[n].read_en;
      low     = {1'b0, sess_cfg[session].windows[n].base_block, 6'd0};
      high    = {1'b0, sess_cfg[session].windows[n].limit_block, 6'h3F};
      if (enabled && first_byte >= low && last_byte <= high) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the larger of OUT_LIMIT and OUT_MIN, and 1 when both are 0
  function automatic int unsigned limit_of(int unsigned session);
    int unsigned limit;
    limit = int'(sess_cfg[session].out_limit);
    if (out_min > limit) limit = out_min;
    return (limit == 0) ? 1 : limit;
  endfunction

  // ==========================================================================
  // Session configuration
  // ==========================================================================

  // Session s owns the 1 MiB region at s MiB. Window n starts at n * 128 KiB
  // in it and spans 1 to 16 KiB. Sessions 0 and 1 get tight read limits.
  initial begin
    for (int s = 0; s < NumSessions; s++) begin
      sess_cfg[s] = '0;
      sess_cfg[s].out_limit = (s == 0) ? 7'd2 : (s == 1) ? 7'd3 : 7'd64;
      for (int n = 0; n < 4; n++) begin
        logic [AxiAddrW-1:0] base;
        int unsigned blocks;
        base   = AxiAddrW'(s) * 40'h10_0000 + AxiAddrW'(n) * 40'h2_0000 + 40'h100_0000;
        blocks = 16 + ($urandom % 240);
        sess_cfg[s].windows[n].base_block  = base[AxiAddrW-1:6];
        sess_cfg[s].windows[n].limit_block = base[AxiAddrW-1:6] + 34'(blocks - 1);
        sess_cfg[s].windows[n].read_en     = (n != 3);
        sess_cfg[s].windows[n].write_en    = (n >= 2);
      end
    end
  end

  // Address for a burst of session s: mostly inside a window, sometimes across
  // its edge, in a window of the wrong kind, or far outside.
  function automatic logic [AxiAddrW-1:0] pick_addr(int unsigned session, int unsigned len,
                                                    logic write);
    int unsigned         n;
    int unsigned         mode;
    logic [AxiAddrW-1:0] low;
    logic [AxiAddrW-1:0] high;
    logic [AxiAddrW-1:0] addr;
    int unsigned         span;
    n    = write ? 2 + ($urandom % 2) : ($urandom % 3);
    mode = clean_addresses ? 10 : $urandom % 20;
    if (mode == 0) n = write ? 0 : 3;
    low  = {sess_cfg[session].windows[n].base_block, 6'd0};
    high = {sess_cfg[session].windows[n].limit_block, 6'h3F};
    span = int'(high - low + 1) / 32;
    case (mode)
      1: addr = high + 1 - AxiAddrW'(32 * (len + 1)) + AxiAddrW'(32 * (1 + $urandom % 4));
      2: addr = low - 32 * AxiAddrW'(1 + $urandom % 4);
      3: addr = AxiAddrW'({$urandom, 5'd0}) ^ 40'hF0_0000_0000;
      default: addr = low + AxiAddrW'(32 * ($urandom % (span - len)));
    endcase
    addr[4:0] = '0;
    // keep the burst inside its 4 KiB page
    if (int'(addr[11:5]) + int'(len) > 127) addr[11:5] = 7'(127 - len);
    return addr;
  endfunction

  // ==========================================================================
  // Shared scoreboard
  // ==========================================================================

  typedef struct {
    logic                active;
    int unsigned         session;
    logic [JobSeqW-1:0]  job_seq;
    logic [AxiAddrW-1:0] addr;
    int unsigned         len;
    logic                pass;
    logic                slave_err;
    int unsigned         beats;
  } burst_t;

  // A reported fault must match an expected one exactly. An expected fault
  // may go unreported only when a fault of an older or the same job of its
  // session was reported after it was raised in the port, because the port
  // keeps one pending fault per session and the oldest job's.
  typedef struct {
    fault_t          key;
    longint unsigned raised;
    logic            covered;
  } expect_t;

  burst_t      bursts [NumIds];
  expect_t     expected_faults [$];
  int unsigned open_faults [NumSessions];
  int unsigned read_out  [NumSessions];
  int unsigned write_out [NumSessions];
  int unsigned ar_out    [NumSessions];
  int unsigned stat_reads;
  int unsigned stat_writes;
  int unsigned stat_read_faults;
  int unsigned stat_window_faults;
  int unsigned stat_write_faults;
  int unsigned stat_limit_waits;
  int unsigned stat_interleaves;
  int unsigned stat_rready_low;
  int unsigned stat_merged;
  int unsigned stat_reported;
  int unsigned stat_hold_issues;
  logic        issued [NumIds];

  function automatic logic seq_older(logic [JobSeqW-1:0] a, logic [JobSeqW-1:0] b);
    logic [JobSeqW-1:0] difference;
    difference = a - b;
    return difference[JobSeqW-1];
  endfunction

  function automatic void expect_fault(int unsigned session, logic [JobSeqW-1:0] job_seq,
                                       err_e code, logic write, longint unsigned raised);
    expect_t entry;
    entry.key.session = SessionW'(session);
    entry.key.job_seq = job_seq;
    entry.key.code    = code;
    entry.key.write   = write;
    entry.key.completion = 1'b0;
    entry.raised      = raised;
    entry.covered     = 1'b0;
    expected_faults.push_back(entry);
    open_faults[session] = open_faults[session] + 1;
  endfunction

  function automatic void report_fault(fault_t key, longint unsigned now);
    int found;
    found = -1;
    for (int k = 0; k < expected_faults.size(); k++) begin
      if (expected_faults[k].key == key) begin
        found = k;
        break;
      end
    end
    if (found < 0)
      fail($sformatf("unexpected fault session %0d seq %0d code %0d", key.session, key.job_seq, key.code));
    expected_faults.delete(found);
    open_faults[key.session] = open_faults[key.session] - 1;
    stat_reported = stat_reported + 1;
    for (int k = 0; k < expected_faults.size(); k++) begin
      if (expected_faults[k].key.session == key.session && expected_faults[k].raised <= now
          && !seq_older(expected_faults[k].key.job_seq, key.job_seq))
        expected_faults[k].covered = 1'b1;
    end
  endfunction

  // The jobs of a session in flight span less than half the sequence space,
  // so their order is well defined, as in the block.
  // No completion is issued here, so the live jobs of a session are 0 to 3.
  function automatic logic [JobSeqW-1:0] pick_seq(int unsigned session);
    return JobSeqW'($urandom % mme_ctrl_pkg::JobWindow);
  endfunction

  function automatic void clear_scoreboard();
    for (int id = 0; id < NumIds; id++) begin
      bursts[id].active = 1'b0;
      issued[id]        = 1'b0;
    end
    expected_faults.delete();
    for (int s = 0; s < NumSessions; s++) begin
      read_out[s]    = 0;
      write_out[s]   = 0;
      ar_out[s]      = 0;
      open_faults[s] = 0;
    end
  endfunction

  // ==========================================================================
  // Read clients
  // ==========================================================================

  axi_rd_req_t directed [NumRdClients][$];

  for (genvar c = 0; c < NumRdClients; c++) begin : g_rd_client
    always @(posedge clk or negedge rst_n) begin
      int unsigned id;
      if (!rst_n) begin
        rd_req_valid[c] <= 1'b0;
        rd_req[c]       <= '0;
      end else begin
        // response beats
        if (rd_rsp_valid[c]) begin
          id = c * 32 + int'(rd_rsp[c].tag);
          if (!bursts[id].active) fail($sformatf("read client %0d: beat for idle tag %0d", c, rd_rsp[c].tag));
          if (!bursts[id].pass) begin
            if (rd_rsp[c].err != ErrWindowFault) fail($sformatf("read id %0h: expected window fault", id));
          end else if (bursts[id].slave_err && bursts[id].beats == bursts[id].len / 2) begin
            if (rd_rsp[c].err != ErrReadError) fail($sformatf("read id %0h beat %0d: expected read error", id, bursts[id].beats));
          end else begin
            if (rd_rsp[c].err != ErrNone) fail($sformatf("read id %0h beat %0d: unexpected error %0d", id, bursts[id].beats, rd_rsp[c].err));
            if (rd_rsp[c].data != pattern(bursts[id].addr + AxiAddrW'(32 * bursts[id].beats)))
              fail($sformatf("read id %0h beat %0d: data mismatch", id, bursts[id].beats));
          end
          if (rd_rsp[c].last != (bursts[id].beats == bursts[id].len))
            fail($sformatf("read id %0h beat %0d: last flag wrong", id, bursts[id].beats));
          if (rd_rsp[c].last) begin
            if (bursts[id].pass && bursts[id].slave_err)
              expect_fault(bursts[id].session, bursts[id].job_seq, ErrReadError, 1'b0, cycle);
            bursts[id].active = 1'b0;
            read_out[bursts[id].session] = read_out[bursts[id].session] - 1;
          end else begin
            bursts[id].beats = bursts[id].beats + 1;
          end
        end

        // request handshake
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          id = c * 32 + int'(rd_req[c].tag);
          issued[id]           = 1'b0;
          bursts[id].active    = 1'b1;
          bursts[id].session   = int'(rd_req[c].session);
          bursts[id].job_seq   = rd_req[c].job_seq;
          bursts[id].addr      = rd_req[c].addr;
          bursts[id].len       = int'(rd_req[c].len);
          bursts[id].pass      = window_ok(bursts[id].session, rd_req[c].addr, bursts[id].len, 1'b0);
          bursts[id].slave_err = bursts[id].pass && slave_error(rd_req[c].addr, 1'b0);
          bursts[id].beats     = 0;
          read_out[bursts[id].session] = read_out[bursts[id].session] + 1;
          if (!bursts[id].pass) begin
            expect_fault(bursts[id].session, bursts[id].job_seq, ErrWindowFault, 1'b0, cycle);
            stat_window_faults = stat_window_faults + 1;
          end else if (bursts[id].slave_err) begin
            stat_read_faults = stat_read_faults + 1;
          end
          stat_reads = stat_reads + 1;
          if (c == stream_client) stream_accepts = stream_accepts + 1;
          if (c == flood_client) flood_accepts = flood_accepts + 1;
          rd_req_valid[c] <= 1'b0;
        end else if (rd_req_valid[c]) begin
          if (ar_out[rd_req[c].session] >= limit_of(int'(rd_req[c].session)))
            stat_limit_waits = stat_limit_waits + 1;
        end

        // next request, directed ones first, then a stream or a flood
        if (!(rd_req_valid[c] && !rd_req_ready[c]) && directed[c].size() != 0) begin
          rd_req_valid[c] <= 1'b1;
          rd_req[c]       <= directed[c].pop_front();
        end else if (!(rd_req_valid[c] && !rd_req_ready[c])
                     && (c == stream_client || c == flood_client)) begin
          int          tag;
          int unsigned session;
          tag = -1;
          for (int t = 0; t < 32; t++) begin
            if (tag < 0 && !bursts[c * 32 + ((t + int'(cycle)) % 32)].active) tag = (t + int'(cycle)) % 32;
          end
          rd_req_valid[c] <= (tag >= 0);
          if (c == stream_client) begin
            session = stream_session;
            rd_req[c].len  <= '0;
            rd_req[c].addr <= pick_addr(session, 0, 1'b0);
          end else begin
            session = flood_session;
            rd_req[c].len  <= AxiLenW'(AxiMaxBeats - 1);
            rd_req[c].addr <= 40'hF0_0000_0000 | AxiAddrW'({$urandom % 4096, 12'h000});
          end
          rd_req[c].tag     <= AxiTagW'(tag);
          rd_req[c].session <= SessionW'(session);
          rd_req[c].job_seq <= pick_seq(session);
        end else if (!(rd_req_valid[c] && !rd_req_ready[c]) && traffic_on && ($urandom % 4 == 0)) begin
          int unsigned tag;
          int unsigned len;
          int unsigned session;
          tag = $urandom % TagsPerClient;
          if (!bursts[c * 32 + tag].active && !(rd_req_valid[c] && rd_req[c].tag == AxiTagW'(tag)
                                                && !rd_req_ready[c])) begin
            len     = $urandom % 16;
            session = $urandom % active_sessions;
            rd_req_valid[c]    <= 1'b1;
            rd_req[c].tag      <= AxiTagW'(tag);
            rd_req[c].len      <= AxiLenW'(len);
            rd_req[c].session  <= SessionW'(session);
            rd_req[c].job_seq  <= pick_seq(session);
            rd_req[c].addr     <= pick_addr(session, len, 1'b0);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Write clients
  // ==========================================================================

  for (genvar w = 0; w < NumWrClients; w++) begin : g_wr_client
    int unsigned beat_ids [$];
    int unsigned beat_index;

    always @(posedge clk or negedge rst_n) begin
      int unsigned id;
      if (!rst_n) begin
        wr_req_valid[w] <= 1'b0;
        wr_req[w]       <= '0;
        wr_dat_valid[w] <= 1'b0;
        wr_dat[w]       <= '0;
        beat_ids.delete();
        beat_index = 0;
      end else begin
        // responses
        if (wr_rsp_valid[w]) begin
          id = (4 + w) * 32 + int'(wr_rsp[w].tag);
          if (!bursts[id].active) fail($sformatf("write client %0d: response for idle tag", w));
          if (bursts[id].beats != bursts[id].len + 1) fail($sformatf("write id %0h: response before its beats", id));
          if (wr_rsp[w].err != (!bursts[id].pass ? ErrWindowFault : bursts[id].slave_err ? ErrWriteError : ErrNone))
            fail($sformatf("write id %0h: response code %0d", id, wr_rsp[w].err));
          if (bursts[id].pass && bursts[id].slave_err)
            expect_fault(bursts[id].session, bursts[id].job_seq, ErrWriteError, 1'b1, cycle);
          bursts[id].active = 1'b0;
          write_out[bursts[id].session] = write_out[bursts[id].session] - 1;
        end

        // data beats, in request order
        if (wr_dat_valid[w] && wr_dat_ready[w]) begin
          id = beat_ids[0];
          bursts[id].beats = bursts[id].beats + 1;
          beat_index = beat_index + 1;
          if (beat_index == bursts[id].len + 1) begin
            void'(beat_ids.pop_front());
            beat_index = 0;
          end
        end
        if (!(wr_dat_valid[w] && !wr_dat_ready[w])) begin
          if (beat_ids.size() != 0 && ($urandom % 3 != 0)) begin
            id = beat_ids[0];
            wr_dat_valid[w]     <= 1'b1;
            wr_dat[w].data      <= pattern(bursts[id].addr + AxiAddrW'(32 * beat_index));
            wr_dat[w].strb      <= AxiStrbW'({$urandom, $urandom});
            wr_dat[w].last      <= (beat_index == bursts[id].len);
          end else begin
            wr_dat_valid[w] <= 1'b0;
          end
        end

        // request handshake
        if (wr_req_valid[w] && wr_req_ready[w]) begin
          id = (4 + w) * 32 + int'(wr_req[w].tag);
          bursts[id].active    = 1'b1;
          bursts[id].session   = int'(wr_req[w].session);
          bursts[id].job_seq   = wr_req[w].job_seq;
          bursts[id].addr      = wr_req[w].addr;
          bursts[id].len       = int'(wr_req[w].len);
          bursts[id].pass      = window_ok(bursts[id].session, wr_req[w].addr, bursts[id].len, 1'b1);
          bursts[id].slave_err = bursts[id].pass && slave_error(wr_req[w].addr, 1'b1);
          bursts[id].beats     = 0;
          write_out[bursts[id].session] = write_out[bursts[id].session] + 1;
          beat_ids.push_back(id);
          if (!bursts[id].pass) begin
            expect_fault(bursts[id].session, bursts[id].job_seq, ErrWindowFault, 1'b1, cycle);
            stat_window_faults = stat_window_faults + 1;
          end else if (bursts[id].slave_err) begin
            stat_write_faults = stat_write_faults + 1;
          end
          stat_writes = stat_writes + 1;
          wr_req_valid[w] <= 1'b0;
        end

        if (!(wr_req_valid[w] && !wr_req_ready[w]) && traffic_on && ($urandom % 6 == 0)) begin
          int unsigned tag;
          int unsigned len;
          int unsigned session;
          tag = $urandom % TagsPerClient;
          if (!bursts[(4 + w) * 32 + tag].active
              && !(wr_req_valid[w] && wr_req[w].tag == AxiTagW'(tag) && !wr_req_ready[w])) begin
            len     = $urandom % 16;
            session = $urandom % active_sessions;
            wr_req_valid[w]    <= 1'b1;
            wr_req[w].tag      <= AxiTagW'(tag);
            wr_req[w].len      <= AxiLenW'(len);
            wr_req[w].session  <= SessionW'(session);
            wr_req[w].job_seq  <= pick_seq(session);
            wr_req[w].addr     <= pick_addr(session, len, 1'b1);
          end
        end
      end
    end
  end

  // ==========================================================================
  // AXI slave: reads
  // ==========================================================================

  typedef struct {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    int unsigned         len;
    int unsigned         beat;
    int unsigned         session;
    longint unsigned     ready_at;
  } slave_burst_t;

  slave_burst_t    read_list [$];
  slave_burst_t    write_addr_list [$];
  slave_burst_t    write_rsp_list [$];
  logic [AxiIdW-1:0] last_rid;

  // window monitor: the issued burst must be one the model lets through
  function automatic void check_issue(logic [AxiIdW-1:0] id, logic [AxiAddrW-1:0] addr,
                                      int unsigned len, logic write);
    int unsigned slot;
    slot = int'(id);
    if (!bursts[slot].active) fail($sformatf("issued id %0h has no request", id));
    if (bursts[slot].addr != addr || bursts[slot].len != len) fail($sformatf("issued id %0h: address or length differ", id));
    if (!window_ok(bursts[slot].session, addr, len, write)) fail($sformatf("issued id %0h lies outside its windows", id));
    issued[slot] = 1'b1;
    if (fault_hold) stat_hold_issues = stat_hold_issues + 1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    slave_burst_t entry;
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
      read_list.delete();
    end else begin
      if (arvalid && arready) begin
        check_issue(arid, araddr, int'(arlen), 1'b0);
        if (arsize != 3'd5 || arburst != 2'b01 || arlock || arcache != 4'b0011 || arprot != '0 || arqos != '0)
          fail("read burst attributes wrong");
        entry.id       = arid;
        entry.addr     = araddr;
        entry.len      = int'(arlen);
        entry.beat     = 0;
        entry.session  = bursts[int'(arid)].session;
        entry.ready_at = cycle + 4 + ($urandom % 60);
        read_list.push_back(entry);
        ar_out[entry.session] = ar_out[entry.session] + 1;
        if (ar_out[entry.session] > limit_of(entry.session))
          fail($sformatf("session %0d exceeds its read limit", entry.session));
      end
      arready <= ($urandom % 4 != 0);

      if (rvalid && !rready) stat_rready_low = stat_rready_low + 1;
      if (!(rvalid && !rready)) begin
        if (rvalid && rlast) begin
          for (int k = 0; k < read_list.size(); k++) begin
            if (read_list[k].id == rid) begin
              ar_out[read_list[k].session] = ar_out[read_list[k].session] - 1;
              read_list.delete(k);
              break;
            end
          end
        end
        rvalid <= 1'b0;
        if (read_list.size() != 0 && ($urandom % 5 != 0)) begin
          int pick;
          pick = $urandom % read_list.size();
          if (read_list[pick].ready_at <= cycle && int'(read_list[pick].session) != held_session) begin
            entry = read_list[pick];
            if (rvalid && entry.id != last_rid) stat_interleaves = stat_interleaves + 1;
            last_rid <= entry.id;
            rvalid <= 1'b1;
            rid    <= entry.id;
            rdata  <= pattern(entry.addr + AxiAddrW'(32 * entry.beat));
            rresp  <= (slave_error(entry.addr, 1'b0) && entry.beat == entry.len / 2) ? {1'b1, entry.addr[5]} : 2'b00;
            rlast  <= (entry.beat == entry.len);
            read_list[pick].beat = entry.beat + 1;
            if (entry.beat == entry.len) read_list[pick].ready_at = 64'hFFFF_FFFF_FFFF_FFFF;
          end
        end
      end
    end
  end

  // ==========================================================================
  // AXI slave: writes
  // ==========================================================================

  int unsigned w_beat;

  always @(posedge clk or negedge rst_n) begin
    slave_burst_t entry;
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      write_addr_list.delete();
      write_rsp_list.delete();
      w_beat = 0;
    end else begin
      if (awvalid && awready) begin
        check_issue(awid, awaddr, int'(awlen), 1'b1);
        if (awsize != 3'd5 || awburst != 2'b01 || awlock || awcache != 4'b0011 || awprot != '0 || awqos != '0)
          fail("write burst attributes wrong");
        entry.id   = awid;
        entry.addr = awaddr;
        entry.len  = int'(awlen);
        entry.beat = 0;
        write_addr_list.push_back(entry);
      end
      awready <= ($urandom % 3 != 0);

      // W may lead AW, so a beat is accepted only once its address is known
      if (wvalid && wready) begin
        if (write_addr_list.size() == 0) fail("W beat with no write address");
        entry = write_addr_list[0];
        if (wdata != pattern(entry.addr + AxiAddrW'(32 * w_beat)))
          fail($sformatf("write id %0h beat %0d: data out of order or wrong", entry.id, w_beat));
        if (wlast != (w_beat == entry.len)) fail($sformatf("write id %0h: WLAST at beat %0d", entry.id, w_beat));
        if (wlast) begin
          entry.ready_at = cycle + 2 + ($urandom % 40);
          write_rsp_list.push_back(entry);
          void'(write_addr_list.pop_front());
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end
      wready <= (write_addr_list.size() != 0) && ($urandom % 4 != 0);

      if (!(bvalid && !bready)) begin
        bvalid <= 1'b0;
        if (write_rsp_list.size() != 0) begin
          int pick;
          pick = $urandom % write_rsp_list.size();
          if (write_rsp_list[pick].ready_at <= cycle) begin
            bvalid <= 1'b1;
            bid    <= write_rsp_list[pick].id;
            bresp  <= slave_error(write_rsp_list[pick].addr, 1'b1) ? 2'b10 : 2'b00;
            write_rsp_list.delete(pick);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Faults, busy and reset checks
  // ==========================================================================

  int unsigned fault_stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_ready <= 1'b0;
      fault_stall = 0;
    end else begin
      if (fault_valid && fault_ready) report_fault(fault, cycle);
      // long stalls now and then fill the fault queues
      if (fault_stall != 0) fault_stall = fault_stall - 1;
      else if ($urandom % 500 == 0) fault_stall = 200 + $urandom % 400;
      fault_ready <= !fault_hold && (fault_stall == 0) && ($urandom % 2 == 0);
    end
  end

  logic first_cycle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_cycle_q <= 1'b1;
    else first_cycle_q <= 1'b0;
  end

  // Both sides settle after the edge, so busy is compared on the falling edge.
  // A session without transfers is busy only while it may hold a fault. The
  // first falling edge at time 0 comes before the first reset.
  logic reset_seen;

  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen = 1'b1;

  always @(negedge clk) begin
    if (rst_n && reset_seen) begin
      for (int s = 0; s < NumSessions; s++) begin
        if (!sess_busy[s] && (read_out[s] + write_out[s] != 0))
          fail($sformatf("sess_busy[%0d] low with transfers outstanding", s));
        if (sess_busy[s] && (read_out[s] + write_out[s] == 0) && open_faults[s] == 0)
          fail($sformatf("sess_busy[%0d] high with nothing outstanding", s));
        if (fault_pending[s] && open_faults[s] == 0)
          fail($sformatf("fault pending for session %0d with no fault raised", s));
      end
    end
  end

  // RREADY and BREADY high in every cycle outside reset but the first
  always @(posedge clk) begin
    if (rst_n && !first_cycle_q && !(rready && bready)) begin
      stat_rready_low = stat_rready_low + 1;
      fail("RREADY or BREADY low outside reset");
    end
  end

  // No VALID or READY leaves the port in reset or in the cycle after it.
  always @(posedge clk) begin
    logic any_ready;
    if (!rst_n || first_cycle_q) begin
      any_ready = arvalid || awvalid || wvalid || rready || bready || fault_valid;
      for (int c = 0; c < NumRdClients; c++) any_ready |= rd_req_ready[c] || rd_rsp_valid[c];
      for (int w = 0; w < NumWrClients; w++) any_ready |= wr_req_ready[w] || wr_dat_ready[w] || wr_rsp_valid[w];
      if (any_ready) fail($sformatf("handshake signal asserted in or right after reset (%b%b%b%b%b%b)",
                                    arvalid, awvalid, wvalid, rready, bready, fault_valid));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic drain_and_check(string phase);
    int unsigned waited;
    traffic_on = 1'b0;
    waited = 0;
    while (waited < DrainCycles) begin
      logic busy;
      @(posedge clk);
      busy = !idle || fault_valid;
      for (int id = 0; id < NumIds; id++) busy |= bursts[id].active;
      for (int c = 0; c < NumRdClients; c++) busy |= rd_req_valid[c] || (directed[c].size() != 0);
      for (int w = 0; w < NumWrClients; w++) busy |= wr_req_valid[w];
      if (!busy) break;
      waited++;
    end
    if (waited == DrainCycles) fail({phase, ": traffic did not drain"});
    repeat (20) @(posedge clk);
    if (!idle) fail({phase, ": port not idle after drain"});
    foreach (expected_faults[k]) begin
      if (!expected_faults[k].covered)
        fail($sformatf("%s: fault session %0d seq %0d code %0d never reported", phase,
                       expected_faults[k].key.session, expected_faults[k].key.job_seq,
                       expected_faults[k].key.code));
    end
    stat_merged = stat_merged + expected_faults.size();
    expected_faults.delete();
    for (int s = 0; s < NumSessions; s++) open_faults[s] = 0;
  endtask

  task automatic hold_faults(int unsigned cycles, string phase);
    int unsigned issues;
    issues = stat_hold_issues;
    fault_hold = 1'b1;
    repeat (cycles) @(posedge clk);
    fault_hold = 1'b0;
    if (stat_hold_issues - issues < cycles / 8)
      fail($sformatf("%s: only %0d bursts issued while faults were held", phase,
                     stat_hold_issues - issues));
  endtask

  // Session 0 is held at its limit of two by the slave. A third request of it
  // waits in the client's park slot while two requests of other sessions from
  // the same client pass it.
  task automatic park_check();
    axi_rd_req_t request;
    int unsigned waited;
    held_session    = 0;
    clean_addresses = 1'b1;
    for (int id = 0; id < NumIds; id++) issued[id] = 1'b0;
    for (int k = 0; k < 5; k++) begin
      request         = '0;
      request.tag     = AxiTagW'(k);
      request.len     = AxiLenW'(3);
      request.session = SessionW'((k < 3) ? 0 : k + 2);
      request.job_seq = JobSeqW'(k % mme_ctrl_pkg::JobWindow);
      request.addr    = pick_addr(int'(request.session), 3, 1'b0);
      directed[RdClientSource].push_back(request);
    end
    waited = 0;
    while (!(issued[32 * RdClientSource + 3] && issued[32 * RdClientSource + 4]) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited == 200) fail("park: a session at its limit blocked another session of the client");
    if (!bursts[32 * RdClientSource + 2].active || issued[32 * RdClientSource + 2])
      fail("park: request of the session at its limit not parked");
    if (!issued[32 * RdClientSource + 0] || !issued[32 * RdClientSource + 1])
      fail("park: session not at its limit");
    repeat (50) @(posedge clk);
    if (issued[32 * RdClientSource + 2]) fail("park: parked request issued over the limit");
    held_session    = -1;
    clean_addresses = 1'b0;
    drain_and_check("park");
  endtask

  // Session 0 has a limit of two and the slave holds its data. With one read
  // of it outstanding, window-failed reads of the session from one client
  // leave the second place free once they are refused, so a read of the
  // session from another client is issued within a few cycles.
  task automatic refuse_check();
    axi_rd_req_t request;
    int unsigned waited;
    held_session    = 0;
    clean_addresses = 1'b1;
    for (int id = 0; id < NumIds; id++) issued[id] = 1'b0;
    for (int k = 0; k < 7; k++) begin
      request         = '0;
      request.tag     = AxiTagW'(k);
      request.len     = (k == 0) ? AxiLenW'(0) : AxiLenW'(AxiMaxBeats - 1);
      request.session = '0;
      request.job_seq = JobSeqW'(2);
      request.addr    = (k == 0) ? pick_addr(0, 0, 1'b0) : 40'hF0_0000_0000 | AxiAddrW'({k, 12'h000});
      directed[RdClientSource].push_back(request);
    end
    waited = 0;
    while (!bursts[32 * RdClientSource + 1].active && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited == 200) fail("refuse: window-failed read never taken");
    request         = '0;
    request.session = '0;
    request.job_seq = JobSeqW'(2);
    request.addr    = pick_addr(0, 0, 1'b0);
    directed[RdClientRefFill].push_back(request);
    waited = 0;
    while (!issued[32 * RdClientRefFill] && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    $display("refuse: second read of the session issued after %0d cycles", waited);
    if (waited > 16)
      fail($sformatf("refuse: window-failed reads held the session's read limit for %0d cycles", waited));
    held_session    = -1;
    clean_addresses = 1'b0;
    drain_and_check("refuse");
  endtask

  // One client streams single-beat reads of one session while another client
  // sends window-failed reads of 16 beats for another session. The stream
  // must keep the request rate it has with the other client idle.
  task automatic rate_check();
    int unsigned start;
    int unsigned alone;
    int unsigned beside;
    int unsigned failed;
    clean_addresses = 1'b1;
    stream_session  = 5;
    flood_session   = 4;
    stream_client   = RdClientRefFill;
    repeat (200) @(posedge clk);
    start = stream_accepts;
    repeat (RateCycles) @(posedge clk);
    alone = stream_accepts - start;
    flood_client = RdClientSource;
    repeat (200) @(posedge clk);
    start  = stream_accepts;
    failed = flood_accepts;
    repeat (RateCycles) @(posedge clk);
    beside = stream_accepts - start;
    failed = flood_accepts - failed;
    stream_client   = -1;
    flood_client    = -1;
    clean_addresses = 1'b0;
    $display("stream_alone=%0d stream_beside_flood=%0d flood_reads=%0d in %0d cycles",
             alone, beside, failed, RateCycles);
    if (alone < RateCycles / 4) fail($sformatf("rate: stream alone made only %0d requests", alone));
    if (failed < RateCycles / 32) fail($sformatf("rate: flood made only %0d requests", failed));
    if (10 * beside < 9 * alone)
      fail($sformatf("rate: window-failed reads of one client cut another client's requests from %0d to %0d",
                     alone, beside));
    drain_and_check("rate");
  endtask


  // Session 6 gets a read limit of one, from OUT_MIN and OUT_LIMIT of 1.
  // Every read client asks for four reads of it, and each must be issued and
  // complete with never two on AXI at once. A read waits in its client's park
  // slot while the session's count is 0 between two reads, so the session
  // must stay busy.
  task automatic one_read_check(int unsigned minimum, int unsigned limit);
    axi_rd_req_t request;
    int unsigned waited;
    int unsigned most;
    int unsigned finished;
    int unsigned total;
    int unsigned waits;
    string       name;
    name    = $sformatf("OUT_MIN %0d OUT_LIMIT %0d", minimum, limit);
    out_min = minimum;
    sess_cfg[OneSession].out_limit = OutLimitW'(limit);
    clean_addresses = 1'b1;
    repeat (4) @(posedge clk);
    for (int id = 0; id < NumIds; id++) issued[id] = 1'b0;
    for (int c = 0; c < NumRdClients; c++) begin
      for (int k = 0; k < OneReads; k++) begin
        request         = '0;
        request.tag     = AxiTagW'(k);
        request.len     = AxiLenW'((5 * c + 3 * k) % AxiMaxBeats);
        request.session = SessionW'(OneSession);
        request.job_seq = JobSeqW'(1);
        request.addr    = pick_addr(OneSession, int'(request.len), 1'b0);
        directed[c].push_back(request);
      end
    end
    total    = NumRdClients * OneReads;
    waits    = stat_limit_waits;
    most     = 0;
    waited   = 0;
    finished = 0;
    while (finished < total && waited < OneCycles) begin
      @(posedge clk);
      waited++;
      if (ar_out[OneSession] > most) most = ar_out[OneSession];
      finished = 0;
      for (int c = 0; c < NumRdClients; c++) begin
        for (int k = 0; k < OneReads; k++) begin
          if (issued[32 * c + k] && !bursts[32 * c + k].active) finished++;
        end
      end
    end
    $display("%s: %0d of %0d reads of session %0d done in %0d cycles, at most %0d outstanding",
             name, finished, total, OneSession, waited, most);
    if (finished < total)
      fail($sformatf("%s: only %0d of %0d reads of session %0d completed in %0d cycles", name,
                     finished, total, OneSession, OneCycles));
    if (most != 1)
      fail($sformatf("%s: %0d reads of session %0d outstanding at once", name, most, OneSession));
    if (stat_limit_waits == waits) fail({name, ": no read of the session waited at its limit"});
    clean_addresses = 1'b0;
    drain_and_check(name);
    out_min = OutMin;
    sess_cfg[OneSession].out_limit = 7'd64;
  endtask

  // ==========================================================================
  // Pending fault order
  // ==========================================================================

  // The fault slots alone, driven cycle by cycle. Session 9's fault fills the
  // output register first, so session 3's slot holds while the output is not
  // ready and a second fault of session 3 meets the pending one. Every case
  // starts after the completion of job 3, so jobs 4 to 7 are live.
  localparam int unsigned OrderSession  = 3;
  localparam int unsigned FillerSession = 9;
  localparam int unsigned OrderDone     = 3;

  logic   order_valid [4];
  fault_t order_fault [4];
  mme_ctrl_pkg::job_slots_t [NumSessions-1:0] order_killed;
  logic                order_done_valid;
  mme_ctrl_pkg::job_done_t order_done;
  logic   order_out_valid;
  logic   order_ready;
  fault_t order_out;
  logic   order_pending [NumSessions];
  fault_t order_log [$];

  mme_axi_fault #(
    .NumSources(4)
  ) u_fault_order (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .source_valid_i(order_valid),
    .source_fault_i(order_fault),
    .killed_i      (order_killed),
    .done_valid_i  (order_done_valid),
    .done_i        (order_done),
    .fault_valid_o (order_out_valid),
    .fault_ready_i (order_ready),
    .fault_o       (order_out),
    .pending_o     (order_pending)
  );

  always @(posedge clk) begin
    if (rst_n && order_out_valid && order_ready && order_out.session == SessionW'(OrderSession))
      order_log.push_back(order_out);
  end

  function automatic fault_t order_make(int unsigned session, int unsigned job_seq, logic write);
    fault_t entry;
    entry.session    = SessionW'(session);
    entry.job_seq    = JobSeqW'(job_seq);
    entry.code       = write ? ErrWriteError : ErrReadError;
    entry.write      = write;
    entry.completion = 1'b0;
    return entry;
  endfunction

  task automatic order_idle();
    for (int k = 0; k < 4; k++) begin
      order_valid[k] = 1'b0;
      order_fault[k] = '0;
    end
    order_done_valid = 1'b0;
    order_done       = '0;
  endtask

  // the descriptor engine's killed bit of a job's slot
  task automatic order_kill(int seq);
    order_killed[OrderSession][seq % mme_ctrl_pkg::JobWindow] = 1'b1;
    @(negedge clk);
  endtask

  task automatic order_complete(int seq);
    order_done_valid   = 1'b1;
    order_done.session = SessionW'(OrderSession);
    order_done.job_seq = JobSeqW'(seq);
    @(negedge clk);
    order_done_valid = 1'b0;
  endtask

  // Fault first_seq on source first_source, then second_seq on
  // second_source gap cycles later. Jobs killed_seq and later_kill are
  // killed beforehand and the completion of job done_seq is issued after
  // the kills, each unless negative. Job pending_kill is killed, or its
  // completion issued when pending_done is set, after the first fault is
  // held. The fault of expect_seq must reach the output, and no fault of a
  // killed job but its completion write.
  task automatic order_case(string name, int unsigned first_seq, int unsigned first_source,
                            logic first_write, int killed_seq, int unsigned second_seq,
                            int unsigned second_source, int unsigned gap, int later_kill,
                            int done_seq, int pending_kill, logic pending_done,
                            int unsigned expect_seq);
    logic found;
    @(negedge clk);
    order_idle();
    order_killed = '0;
    order_ready  = 1'b1;
    order_complete(OrderDone);
    repeat (3) @(negedge clk);
    order_log.delete();
    order_ready = 1'b0;

    if (killed_seq >= 0) order_kill(killed_seq);
    if (later_kill >= 0) order_kill(later_kill);
    if (done_seq >= 0) order_complete(done_seq);

    // fill the output register
    order_valid[2] = 1'b1;
    order_fault[2] = order_make(FillerSession, 1, 1'b1);
    @(negedge clk);
    order_valid[2] = 1'b0;
    repeat (2) @(negedge clk);

    order_valid[first_source] = 1'b1;
    order_fault[first_source] = order_make(OrderSession, first_seq, first_write);
    if (gap == 0) begin
      order_valid[second_source] = 1'b1;
      order_fault[second_source] = order_make(OrderSession, second_seq, 1'b0);
    end
    @(negedge clk);
    order_idle();
    if (pending_kill >= 0) order_kill(pending_kill);
    if (pending_done) order_complete(first_seq);
    if (gap != 0) begin
      repeat (gap - 1) @(negedge clk);
      order_valid[second_source] = 1'b1;
      order_fault[second_source] = order_make(OrderSession, second_seq, 1'b0);
      @(negedge clk);
      order_idle();
    end
    repeat (2) @(negedge clk);
    if (!order_pending[OrderSession]) fail($sformatf("fault order %s: no fault pending", name));
    order_ready = 1'b1;
    repeat (8) @(negedge clk);

    found = 1'b0;
    foreach (order_log[k]) begin
      logic killed;
      logic completion;
      completion = order_log[k].write && done_seq >= 0 && order_log[k].job_seq == JobSeqW'(done_seq);
      killed = (killed_seq >= 0 && order_log[k].job_seq == JobSeqW'(killed_seq)) ||
               (later_kill >= 0 && order_log[k].job_seq == JobSeqW'(later_kill)) ||
               (pending_kill >= 0 && order_log[k].job_seq == JobSeqW'(pending_kill));
      if (order_log[k].job_seq == JobSeqW'(expect_seq)) found = 1'b1;
      if (order_log[k].completion != completion)
        fail($sformatf("fault order %s: job %0d reported with completion %0d", name,
                       order_log[k].job_seq, order_log[k].completion));
      if (killed && !completion)
        fail($sformatf("fault order %s: fault of killed job %0d reported", name,
                       order_log[k].job_seq));
      if (!order_log[k].write && done_seq >= 0 && order_log[k].job_seq == JobSeqW'(done_seq))
        fail($sformatf("fault order %s: read fault of job %0d after its completion", name,
                       done_seq));
    end
    if (!found)
      fail($sformatf("fault order %s: fault of job %0d lost, %0d faults reported, first of job %0d",
                     name, expect_seq, order_log.size(),
                     (order_log.size() != 0) ? int'(order_log[0].job_seq) : -1));
    $display("fault order %s: job %0d reported", name, expect_seq);
  endtask

  task automatic fault_order_check();
    order_case("killed older pending first", 5, 1, 1'b0, 5, 6, 0, 2, -1, -1, -1, 1'b0, 6);
    order_case("newer pending first, killed older", 6, 0, 1'b0, 5, 5, 1, 2, -1, -1, -1, 1'b0, 6);
    order_case("killed older in the same cycle", 5, 1, 1'b0, 5, 6, 0, 0, -1, -1, -1, 1'b0, 6);
    order_case("killed older, newer one cycle after", 5, 1, 1'b0, 5, 6, 1, 1, -1, -1, -1, 1'b0, 6);
    order_case("live older pending first", 5, 1, 1'b0, -1, 6, 0, 2, -1, -1, -1, 1'b0, 5);
    order_case("newer pending first, live older", 6, 0, 1'b0, -1, 5, 1, 2, -1, -1, -1, 1'b0, 5);
    order_case("killed older record write pending first", 5, 3, 1'b1, 5, 6, 0, 2, -1, -1, -1, 1'b0,
               6);
    order_case("killed older record write, same cycle", 5, 3, 1'b1, 5, 6, 1, 0, -1, -1, -1, 1'b0, 6);
    order_case("killed older completion write pending first", 5, 3, 1'b1, 5, 6, 0, 2, -1, 5, -1,
               1'b0, 5);
    order_case("killed older across two kills", 4, 1, 1'b0, 4, 6, 0, 2, 5, -1, -1, 1'b0, 6);
    order_case("live older on the later source in the same cycle", 5, 1, 1'b0, -1, 6, 0, 0, -1, -1,
               -1, 1'b0, 5);
    order_case("killed older after a later kill apart from it", 4, 1, 1'b0, 4, 5, 0, 2, 6, -1, -1,
               1'b0, 5);
    order_case("read of a job after its completion", 4, 1, 1'b0, -1, 5, 0, 2, -1, 4, -1, 1'b0, 5);
    order_case("live older killed while held", 4, 1, 1'b0, -1, 5, 0, 3, -1, -1, 4, 1'b0, 5);
    order_case("live record write, completion issued while held", 4, 3, 1'b1, -1, 5, 0, 3, -1, -1,
               -1, 1'b1, 4);
    order_idle();
    order_killed = '0;
    order_ready  = 1'b1;
  endtask

  initial begin
    traffic_on         = 1'b0;
    stream_client      = -1;
    flood_client       = -1;
    stream_session     = 0;
    flood_session      = 0;
    stream_accepts     = 0;
    flood_accepts      = 0;
    fault_hold         = 1'b0;
    clean_addresses    = 1'b0;
    active_sessions    = 8;
    held_session       = -1;
    stat_reads         = 0;
    stat_writes        = 0;
    stat_read_faults   = 0;
    stat_window_faults = 0;
    stat_write_faults  = 0;
    stat_limit_waits   = 0;
    stat_interleaves   = 0;
    stat_rready_low    = 0;
    stat_merged        = 0;
    stat_reported      = 0;
    stat_hold_issues   = 0;
    out_min            = OutMin;
    clear_scoreboard();
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    order_idle();
    order_killed = '0;
    order_ready  = 1'b1;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    fault_order_check();
    traffic_on = 1'b1;

    // traffic, then a reset of port and memory in mid-traffic
    repeat (PhaseCycles) @(posedge clk);
    #0.5 rst_n = 1'b0;
    clear_scoreboard();
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // traffic again from the first cycle after reset, with the fault output
    // blocked for a while, then drain
    repeat (PhaseCycles / 2) @(posedge clk);
    hold_faults(PhaseCycles / 4, "after reset");
    repeat (PhaseCycles / 4) @(posedge clk);
    drain_and_check("after reset");

    park_check();
    refuse_check();
    rate_check();

    // fault flood from every session with the fault output blocked
    active_sessions = NumSessions;
    traffic_on      = 1'b1;
    repeat (PhaseCycles / 4) @(posedge clk);
    hold_faults(PhaseCycles / 2, "flood");
    repeat (PhaseCycles / 4) @(posedge clk);
    drain_and_check("flood");
    one_read_check(1, 1);

    if (stat_limit_waits == 0) fail("no request ever waited at its session limit");
    if (stat_interleaves == 0) fail("slave never interleaved read data");
    if (stat_merged == 0) fail("no fault was ever merged into a pending one");
    $display("reads=%0d writes=%0d window_faults=%0d read_faults=%0d write_faults=%0d",
             stat_reads, stat_writes, stat_window_faults, stat_read_faults, stat_write_faults);
    $display("faults_reported=%0d faults_merged=%0d issued_while_faults_held=%0d",
             stat_reported, stat_merged, stat_hold_issues);
    $display("limit_wait_cycles=%0d interleaved_beats=%0d ready_low_cycles=%0d",
             stat_limit_waits, stat_interleaves, stat_rready_low);
    $display("PASS tb_mme_axi_port");
    $finish;
  end

endmodule
