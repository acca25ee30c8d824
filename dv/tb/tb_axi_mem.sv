// ============================================================================
// tb_axi_mem.sv : AXI4 slave memory with windows and faults
// ============================================================================

// The memory model updates its queues and counters in clocked processes with
// blocking assignments, which these lint rules flag.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module tb_axi_mem #(
  parameter int unsigned AddrW = 40,
  parameter int unsigned DataW = 256,
  parameter int unsigned IdW   = 8
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  input  logic [IdW-1:0]     awid_i,
  input  logic [AddrW-1:0]   awaddr_i,
  input  logic [7:0]         awlen_i,
  input  logic [2:0]         awsize_i,
  input  logic [1:0]         awburst_i,
  input  logic               awvalid_i,
  output logic               awready_o,
  input  logic [DataW-1:0]   wdata_i,
  input  logic [DataW/8-1:0] wstrb_i,
  input  logic               wlast_i,
  input  logic               wvalid_i,
  output logic               wready_o,
  output logic [IdW-1:0]     bid_o,
  output logic [1:0]         bresp_o,
  output logic               bvalid_o,
  input  logic               bready_i,
  input  logic [IdW-1:0]     arid_i,
  input  logic [AddrW-1:0]   araddr_i,
  input  logic [7:0]         arlen_i,
  input  logic [2:0]         arsize_i,
  input  logic [1:0]         arburst_i,
  input  logic               arvalid_i,
  output logic               arready_o,
  output logic [IdW-1:0]     rid_o,
  output logic [DataW-1:0]   rdata_o,
  output logic [1:0]         rresp_o,
  output logic               rlast_o,
  output logic               rvalid_o,
  input  logic               rready_i
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned NumSessions = 32;
  localparam int unsigned NumWindows  = 4;
  localparam longint      GuardBytes  = 4096;
  localparam longint      BeatBytes   = 64'(DataW / 8);

  int unsigned latency_min  = 100;
  int unsigned latency_max  = 400;
  int unsigned wlatency_min = 2;
  int unsigned wlatency_max = 30;
  int unsigned stall_pct    = 20;
  bit          hold_w       = 1'b0;
  bit          hold_trace   = 1'b0;
  bit          axi_trace    = 1'b0;
  longint      cycle        = 0;
  int unsigned errors       = 0;
  bit          reset_seen   = 1'b0;

  // per-session windows, learned from the test script
  logic [AddrW-1:0] win_low   [NumSessions][NumWindows];
  logic [AddrW-1:0] win_high  [NumSessions][NumWindows];
  bit               win_read  [NumSessions][NumWindows];
  bit               win_write [NumSessions][NumWindows];
  bit               win_set   [NumSessions][NumWindows];

  // statistics
  longint read_beats  = 0;
  longint write_beats = 0;
  longint record_beats [NumSessions];

  // write or read addresses counted in a watched range
  longint watch_low   = 0;
  longint watch_high  = -1;
  int     watch_count = 0;
  bit     watch_reads = 1'b0;

  // ranges that no burst may touch any more
  longint fence_low  [$];
  longint fence_high [$];

  // SB starts, seen as the source read of an SB's first row (client 1)
  int     mark_session [longint];
  int     mark_column  [longint];
  longint sb_starts    [NumSessions];

  // cap bucket of one live session, modelled from the SB starts
  bit     sb_trace    = 1'b0;
  int     cap_session = -1;
  int     cap_share   = 0;
  int     cap_depth   = 1;
  int     cap_bucket  = 0;

  // Window-fill reads (client 2) that fetch a reference beat again within the
  // session's current SB row, taken as partition refills. A row starts at the
  // source read of its first SB, less a slack for fills issued just before it.
  localparam longint RowSlack  = 1000;
  localparam longint RefillGap = 1500;

  longint fill_seen    [longint];
  longint row_start    [NumSessions];
  longint last_reread  [NumSessions];
  longint fill_beats   [NumSessions];
  longint reread_beats [NumSessions];
  longint refills      [NumSessions];

  // Read data beats of window fills by session, and cycles in which the random
  // stall held back a read beat that was due. They never clear, so a monitor
  // takes differences between two cycles.
  longint fill_data   [NumSessions];
  longint read_stalls = 0;

  // Read bursts outstanding by session, from the address handshake to the
  // last data beat, with the peak since the script last cleared it and the
  // cycle of the last data beat.
  int     out_now   [NumSessions] = '{default: 0};
  int     out_peak  [NumSessions] = '{default: 0};
  longint read_last [NumSessions] = '{default: -1};

  // completion order
  logic [AddrW-1:0] cpl_base    [NumSessions];
  int unsigned      cpl_entries [NumSessions];
  int unsigned      cpl_next    [NumSessions];
  int               cpl_stale   [NumSessions] = '{default: -1};
  longint           cpl_last    [NumSessions];

  // injected errors by beat address
  logic [1:0] read_fault  [longint];
  logic [1:0] write_fault [longint];

  // write beats dropped with an error response
  bit         failed_writes [longint];

  // Reads that start in the hold range, and responses of writes that start
  // there, wait until a read of the trigger range is accepted, and then return
  // together with it, or after hold_bound cycles.
  longint hold_low     = 0;
  longint hold_high    = -1;
  longint trigger_low  = 0;
  longint trigger_high = -1;
  longint hold_bound   = 0;
  longint release_low  = 0;
  longint release_high = -1;
  longint release_due  = -1;

  // Responses held by chosen ranges: read data (bit 0 of the kind) and write
  // responses (bit 1) of transactions that start in the range wait for the
  // given number of cycles, or with 0 cycles until the script releases the
  // hold. Transactions caught and still held are counted, so that a script can
  // wait for them and the end of a run can flag any left behind.
  localparam int unsigned NumHolds = 8;
  localparam longint      Never    = 64'h7FFF_FFFF_FFFF_FFFF;

  bit     hold_armed    [NumHolds];
  int     hold_kind     [NumHolds];
  longint hold_first    [NumHolds];
  longint hold_last     [NumHolds];
  longint hold_cycles   [NumHolds];
  int     hold_caught   [NumHolds];
  int     hold_held     [NumHolds];
  bit     hold_free_rd  [NumHolds];
  bit     hold_free_wr  [NumHolds];

  // A hold released at a cycle sends its first read beat or write response in
  // exactly that cycle, ahead of the random stall and of every other due beat,
  // and keeps the cycle of that handshake.
  longint hold_at_rd    [NumHolds] = '{default: -1};
  longint hold_at_wr    [NumHolds] = '{default: -1};
  longint hold_seen     [NumHolds] = '{default: -1};

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic [DataW-1:0] mem [longint];

  function automatic logic [DataW-1:0] peek(longint addr);
    longint key = addr >>> $clog2(BeatBytes);
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  task automatic poke(longint addr, logic [DataW-1:0] data, logic [DataW/8-1:0] strb);
    longint           key  = addr >>> $clog2(BeatBytes);
    logic [DataW-1:0] word = mem.exists(key) ? mem[key] : '0;
    for (int i = 0; i < DataW / 8; i++) begin
      if (strb[i]) word[8*i+:8] = data[8*i+:8];
    end
    mem[key] = word;
  endtask

  task automatic load(string path);
    int               fd;
    longint           addr;
    logic [DataW-1:0] data;
    mem.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $fatal(1);
    end
    while ($fscanf(fd, "%h %h\n", addr, data) == 2) begin
      mem[addr >>> $clog2(BeatBytes)] = data;
    end
    $fclose(fd);
  endtask

  task automatic clear_stats();
    read_beats  = 0;
    write_beats = 0;
    for (int s = 0; s < NumSessions; s++) begin
      record_beats[s] = 0;
      sb_starts[s]    = 0;
      fill_beats[s]   = 0;
      reread_beats[s] = 0;
      refills[s]      = 0;
      row_start[s]    = 64'h7FFF_FFFF_FFFF_FFFF;
      last_reread[s]  = -RefillGap - 1;
    end
    fill_seen.delete();
  endtask

  // ==========================================================================
  // Holds
  // ==========================================================================

  task automatic hold_set(int number, int kind, longint first, longint last, longint length);
    hold_armed[number]   = 1'b1;
    hold_kind[number]    = kind;
    hold_first[number]   = first;
    hold_last[number]    = last;
    hold_cycles[number]  = length;
    hold_caught[number]  = 0;
    hold_free_rd[number] = 1'b0;
    hold_free_wr[number] = 1'b0;
    hold_at_rd[number]   = -1;
    hold_at_wr[number]   = -1;
    hold_seen[number]    = -1;
  endtask

  // The clocked processes move the held transactions, so that no queue is
  // changed from the script's process.
  task automatic hold_release(int number);
    hold_armed[number]   = 1'b0;
    hold_free_rd[number] = 1'b1;
    hold_free_wr[number] = 1'b1;
    hold_at_rd[number]   = -1;
    hold_at_wr[number]   = -1;
  endtask

  // the handshake falls in the cycle after the response is due
  task automatic hold_release_at(int number, longint handshake);
    hold_release(number);
    hold_at_rd[number] = handshake - 1;
    hold_at_wr[number] = handshake - 1;
    hold_seen[number]  = -1;
  endtask

  function automatic int hold_match(longint addr, int kind);
    for (int h = 0; h < NumHolds; h++) begin
      if (hold_armed[h] && (hold_kind[h] & kind) != 0 && addr >= hold_first[h] &&
          addr <= hold_last[h]) begin
        return h;
      end
    end
    return -1;
  endfunction

  function automatic longint hold_due(int number);
    return hold_cycles[number] == 0 ? Never : cycle + hold_cycles[number];
  endfunction

  task automatic hold_report();
    for (int h = 0; h < NumHolds; h++) begin
      if (hold_held[h] != 0 || hold_armed[h]) begin
        $display("hold %0d: %h..%h kind %0d, %0d cycles, %0d caught, %0d still held", h,
                 hold_first[h], hold_last[h], hold_kind[h], hold_cycles[h], hold_caught[h],
                 hold_held[h]);
      end
    end
  endtask

  // ==========================================================================
  // SB starts and window fills
  // ==========================================================================

  task automatic sb_start(longint addr);
    int session = mark_session[addr];
    sb_starts[session]++;
    if (sb_trace) $display("SB start cycle %0d session %0d column %0d", cycle, session,
                           mark_column[addr]);
    if (mark_column[addr] == 0) row_start[session] = cycle;
    if (cap_session >= 0) begin
      cap_bucket += cap_share;
      if (cap_bucket > 256 * cap_depth) cap_bucket = 256 * cap_depth;
      if (session == cap_session) cap_bucket -= 256;
    end
  endtask

  task automatic window_fill(longint addr, int len);
    int window;
    int session = owner(addr, 1'b0, window);
    bit again   = 1'b0;
    if (session < 0) return;
    for (int beat = 0; beat <= len; beat++) begin
      longint key = (addr >>> $clog2(BeatBytes)) + longint'(beat);
      fill_beats[session]++;
      if (fill_seen.exists(key) && fill_seen[key] >= row_start[session] - RowSlack) begin
        reread_beats[session]++;
        again = 1'b1;
      end
      fill_seen[key] = cycle;
    end
    if (again) begin
      if (cycle - last_reread[session] > RefillGap) refills[session]++;
      last_reread[session] = cycle;
    end
  endtask

  // ==========================================================================
  // Window monitor
  // ==========================================================================

  function automatic bit fenced(longint first, longint last);
    foreach (fence_low[i]) begin
      if (first <= fence_high[i] && last >= fence_low[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int owner(longint addr, bit write, output int window);
    for (int s = 0; s < NumSessions; s++) begin
      for (int n = 0; n < NumWindows; n++) begin
        if (win_set[s][n] && (write ? win_write[s][n] : win_read[s][n]) &&
            addr >= longint'(win_low[s][n]) && addr <= longint'(win_high[s][n]) -
            GuardBytes) begin
          window = n;
          return s;
        end
      end
    end
    window = -1;
    return -1;
  endfunction

  task automatic check_burst(string kind, logic [IdW-1:0] id, longint addr, int len,
                             logic [2:0] size, logic [1:0] burst, bit write);
    int window;
    int session;
    if (addr % BeatBytes != 0 || len > 15 || size != 3'd5 || burst != 2'b01 ||
        (addr / 4096) != ((addr + BeatBytes * (longint'(len) + 1) - 1) / 4096)) begin
      $display("FAIL %s burst id %h addr %h len %0d size %0d burst %0d breaks the burst rules",
               kind, id, addr, len, size, burst);
      errors++;
    end
    if (fenced(addr, addr + BeatBytes * (longint'(len) + 1) - 1)) begin
      $display("FAIL %s burst id %h addr %h len %0d touches a fenced range", kind, id, addr, len);
      errors++;
    end
    for (int beat = 0; beat <= len; beat++) begin
      session = owner(addr + BeatBytes * beat, write, window);
      if (session < 0 || window < 0) begin
        $display("FAIL %s beat id %h addr %h outside every window or in a guard area", kind,
                 id, addr + BeatBytes * beat);
        errors++;
        break;
      end
    end
  endtask

  // completions of a session land slot by slot in index order
  task automatic check_completion(longint addr);
    for (int s = 0; s < NumSessions; s++) begin
      if (cpl_entries[s] != 0 && addr >= longint'(cpl_base[s]) &&
          addr < longint'(cpl_base[s]) + 32 * longint'(cpl_entries[s])) begin
        // A completion issued before a session reset is still written to
        // the slot that follows the old ring position.
        if (cpl_stale[s] >= 0 && (addr - longint'(cpl_base[s])) / 32 ==
            longint'(cpl_stale[s]) % longint'(cpl_entries[s])) begin
          cpl_stale[s]++;
          cpl_last[s] = cycle;
          continue;
        end
        cpl_stale[s] = -1;
        if ((addr - longint'(cpl_base[s])) / 32 != longint'(cpl_next[s]) % longint'(cpl_entries[s])) begin
          $display("FAIL session %0d completion written to slot %0d, expected slot %0d", s,
                   (addr - longint'(cpl_base[s])) / 32, cpl_next[s] % cpl_entries[s]);
          errors++;
        end
        cpl_next[s]++;
        cpl_last[s] = cycle;
      end
    end
  endtask

  // ==========================================================================
  // Response codes
  // ==========================================================================

  // DECERR is injected like SLVERR, by its code in read_fault or write_fault.
  // With exokay set, every response without an injected fault is EXOKAY,
  // which the block must take as OKAY.
  bit exokay = 1'b0;

  function automatic logic [1:0] okay_response();
    return exokay ? 2'b01 : 2'b00;
  endfunction

  // ==========================================================================
  // Read channels
  // ==========================================================================

  typedef struct {
    logic [IdW-1:0]   id;
    longint           addr;
    int               len;
    int               beat;
    longint           due;
    logic [1:0]       resp;
    int               hold;
    int               exact;
    int               session;
  } read_txn_t;

  read_txn_t reads [$];

  function automatic logic [1:0] read_response(longint addr, int len);
    for (int beat = 0; beat <= len; beat++) begin
      if (read_fault.exists(addr + BeatBytes * beat)) return read_fault[addr + BeatBytes * beat];
    end
    return okay_response();
  endfunction

  // one beat of one due transaction per cycle, picked at random so that IDs
  // are reordered and interleaved; beats of one ID stay in order
  function automatic int pick_read();
    int               candidates[$];
    bit               seen[logic [IdW-1:0]];
    for (int i = 0; i < reads.size(); i++) begin
      if (!seen.exists(reads[i].id)) begin
        seen[reads[i].id] = 1'b1;
        if (reads[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  // a due transaction of a hold released at a cycle, first of its ID
  function automatic int pick_exact_read();
    bit seen[logic [IdW-1:0]];
    for (int i = 0; i < reads.size(); i++) begin
      if (!seen.exists(reads[i].id)) begin
        seen[reads[i].id] = 1'b1;
        if (reads[i].exact >= 0 && reads[i].due <= cycle) return i;
      end
    end
    return -1;
  endfunction

  // the same choice as pick_read, without a random draw
  function automatic bit read_due();
    bit seen[logic [IdW-1:0]];
    for (int i = 0; i < reads.size(); i++) begin
      if (!seen.exists(reads[i].id)) begin
        seen[reads[i].id] = 1'b1;
        if (reads[i].due <= cycle) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  int read_slot;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      for (int h = 0; h < NumHolds; h++) hold_held[h] = 0;
      for (int s = 0; s < NumSessions; s++) out_now[s] = 0;
      reset_seen = 1'b1;
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      rlast_o   <= 1'b0;
      read_slot <= -1;
    end else if (reset_seen) begin
      int ar_session;
      cycle <= cycle + 1;
      ar_session = -1;

      // held reads released by the script
      for (int h = 0; h < NumHolds; h++) begin
        if (hold_free_rd[h]) begin
          foreach (reads[i]) begin
            if (reads[i].hold == h) begin
              reads[i].due   = hold_at_rd[h] >= 0 ? hold_at_rd[h] :
                               cycle + longint'($urandom_range(8, 1));
              reads[i].exact = hold_at_rd[h] >= 0 ? h : -1;
              reads[i].hold  = -1;
              hold_held[h]--;
            end
          end
          hold_free_rd[h] = 1'b0;
          hold_at_rd[h]   = -1;
        end
      end

      // timed holds run out
      foreach (reads[i]) begin
        if (reads[i].hold >= 0 && reads[i].due <= cycle) begin
          hold_held[reads[i].hold]--;
          reads[i].hold = -1;
        end
      end

      // address
      if (arvalid_i && arready_o) begin
        read_txn_t txn;
        check_burst("AR", arid_i, longint'(araddr_i), int'(arlen_i), arsize_i, arburst_i, 1'b0);
        if (arid_i[IdW-1-:3] == 3'd1 && mark_session.exists(longint'(araddr_i))) begin
          sb_start(longint'(araddr_i));
        end
        if (arid_i[IdW-1-:3] == 3'd2) window_fill(longint'(araddr_i), int'(arlen_i));
        if (watch_reads && longint'(araddr_i) >= watch_low &&
            longint'(araddr_i) <= watch_high) begin
          watch_count++;
        end
        if (axi_trace) begin
          $display("AR cycle %0d client %0d tag %0d addr %h len %0d", cycle, arid_i[IdW-1-:3],
                   arid_i[IdW-4:0], araddr_i, arlen_i);
        end
        txn.id   = arid_i;
        txn.addr = longint'(araddr_i);
        txn.len  = int'(arlen_i);
        txn.beat = 0;
        txn.due  = cycle + longint'($urandom_range(latency_max, latency_min));
        txn.resp  = read_response(txn.addr, txn.len);
        txn.hold  = hold_match(txn.addr, 1);
        txn.exact = -1;
        begin
          int window;
          txn.session = owner(txn.addr, 1'b0, window);
        end
        if (txn.session >= 0) begin
          out_now[txn.session]++;
          ar_session = txn.session;
        end
        if (txn.hold >= 0) begin
          txn.due = hold_due(txn.hold);
          hold_caught[txn.hold]++;
          hold_held[txn.hold]++;
          if (hold_trace) begin
            $display("hold %0d: read id %h addr %h len %0d caught at cycle %0d", txn.hold,
                     txn.id, txn.addr, txn.len, cycle);
          end
        end
        if (txn.addr >= hold_low && txn.addr <= hold_high) txn.due = cycle + hold_bound;
        if (txn.addr >= trigger_low && txn.addr <= trigger_high) begin
          foreach (reads[i]) begin
            if (reads[i].addr >= hold_low && reads[i].addr <= hold_high) reads[i].due = txn.due;
          end
          release_low  = hold_low;
          release_high = hold_high;
          release_due  = txn.due;
          hold_high    = -1;
          trigger_high = -1;
        end
        reads.push_back(txn);
      end
      arready_o <= $urandom_range(99, 0) >= stall_pct;

      // data
      if (rvalid_o && rready_i) begin
        read_beats++;
        if (rid_o[IdW-1-:3] == 3'd2) begin
          int window;
          int session;
          session = owner(reads[read_slot].addr, 1'b0, window);
          if (session >= 0) fill_data[session]++;
        end
        if (axi_trace && rlast_o) begin
          $display("R  cycle %0d client %0d tag %0d addr %h resp %0d", cycle, rid_o[IdW-1-:3],
                   rid_o[IdW-4:0], reads[read_slot].addr, rresp_o);
        end
        if (reads[read_slot].exact >= 0 && reads[read_slot].beat == 0) begin
          hold_seen[reads[read_slot].exact] = cycle;
        end
        if (reads[read_slot].beat == reads[read_slot].len) begin
          if (reads[read_slot].session >= 0) begin
            out_now[reads[read_slot].session]--;
            read_last[reads[read_slot].session] = cycle;
          end
          reads.delete(read_slot);
        end else begin
          reads[read_slot].beat++;
        end
      end

      // A burst that ends in the cycle another starts does not overlap it.
      if (ar_session >= 0 && out_now[ar_session] > out_peak[ar_session]) begin
        out_peak[ar_session] = out_now[ar_session];
      end
      if (!rvalid_o || rready_i) begin
        int slot;
        slot = pick_exact_read();
        if (slot < 0) begin
          if ($urandom_range(99, 0) >= stall_pct) slot = pick_read();
          else if (read_due()) read_stalls++;
        end
        rvalid_o <= slot >= 0;
        if (slot >= 0) begin
          rid_o     <= reads[slot].id;
          rdata_o   <= peek(reads[slot].addr + BeatBytes * reads[slot].beat);
          rresp_o   <= reads[slot].resp;
          rlast_o   <= reads[slot].beat == reads[slot].len;
          read_slot <= slot;
        end
      end
    end
  end

  // ==========================================================================
  // Write channels
  // ==========================================================================

  typedef struct {
    logic [IdW-1:0] id;
    longint         addr;
    int             len;
    int             beat;
    logic [1:0]     resp;
  } write_txn_t;

  typedef struct {
    logic [DataW-1:0]   data;
    logic [DataW/8-1:0] strb;
    logic               last;
  } write_beat_t;

  typedef struct {
    logic [IdW-1:0] id;
    logic [1:0]     resp;
    longint         due;
    longint         addr;
    int             hold;
    int             exact;
  } write_rsp_t;

  write_txn_t  writes [$];
  write_beat_t beats  [$];
  write_rsp_t  rsps   [$];
  int          rsp_slot;

  function automatic logic [1:0] write_response(longint addr, int len);
    for (int beat = 0; beat <= len; beat++) begin
      if (write_fault.exists(addr + BeatBytes * beat)) return write_fault[addr + BeatBytes * beat];
    end
    return okay_response();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes.delete();
      beats.delete();
      rsps.delete();
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= '0;
      rsp_slot  <= -1;
    end else if (reset_seen) begin

      // held write responses released by the trigger read
      if (release_due >= 0) begin
        foreach (rsps[i]) begin
          if (rsps[i].addr >= release_low && rsps[i].addr <= release_high) begin
            rsps[i].due = release_due;
          end
        end
        release_due = -1;
      end

      // held write responses released by the script, and timed holds run out
      for (int h = 0; h < NumHolds; h++) begin
        if (hold_free_wr[h]) begin
          foreach (rsps[i]) begin
            if (rsps[i].hold == h) begin
              rsps[i].due   = hold_at_wr[h] >= 0 ? hold_at_wr[h] :
                              cycle + longint'($urandom_range(8, 1));
              rsps[i].exact = hold_at_wr[h] >= 0 ? h : -1;
              rsps[i].hold  = -1;
              hold_held[h]--;
            end
          end
          hold_free_wr[h] = 1'b0;
          hold_at_wr[h]   = -1;
        end
      end
      foreach (rsps[i]) begin
        if (rsps[i].hold >= 0 && rsps[i].due <= cycle) begin
          hold_held[rsps[i].hold]--;
          rsps[i].hold = -1;
        end
      end

      // address and data
      if (awvalid_i && awready_o) begin
        write_txn_t txn;
        int         window;
        int         session;
        check_burst("AW", awid_i, longint'(awaddr_i), int'(awlen_i), awsize_i, awburst_i, 1'b1);
        if (axi_trace) begin
          $display("AW cycle %0d client %0d tag %0d addr %h len %0d", cycle, awid_i[IdW-1-:3],
                   awid_i[IdW-4:0], awaddr_i, awlen_i);
        end
        txn.id   = awid_i;
        txn.addr = longint'(awaddr_i);
        txn.len  = int'(awlen_i);
        txn.beat = 0;
        txn.resp = write_response(txn.addr, txn.len);
        writes.push_back(txn);
        session = owner(txn.addr, 1'b1, window);
        if (session >= 0 && window == 2) record_beats[session] += longint'(txn.len) + 1;
        if (!watch_reads && txn.addr >= watch_low && txn.addr <= watch_high) watch_count++;
        check_completion(txn.addr);
      end
      if (wvalid_i && wready_o) begin
        write_beat_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        beats.push_back(beat);
      end
      awready_o <= $urandom_range(99, 0) >= stall_pct;
      wready_o  <= !hold_w && $urandom_range(99, 0) >= stall_pct;

      // match data beats to addresses in order
      while (writes.size() != 0 && beats.size() != 0) begin
        write_beat_t beat;
        beat = beats.pop_front();
        write_beats++;
        if (beat.last != (writes[0].beat == writes[0].len)) begin
          $display("FAIL WLAST %0b on beat %0d of a %0d-beat burst at %h", beat.last,
                   writes[0].beat, writes[0].len + 1, writes[0].addr);
          errors++;
        end
        if (fenced(writes[0].addr + BeatBytes * writes[0].beat,
                   writes[0].addr + BeatBytes * longint'(writes[0].beat + 1) - 1)) begin
          $display("FAIL write beat lands at %h in a fenced range",
                   writes[0].addr + BeatBytes * writes[0].beat);
          errors++;
        end
        if (!writes[0].resp[1]) begin
          poke(writes[0].addr + BeatBytes * writes[0].beat, beat.data, beat.strb);
        end else begin
          failed_writes[writes[0].addr + BeatBytes * writes[0].beat] = 1'b1;
        end
        if (writes[0].beat == writes[0].len) begin
          write_rsp_t rsp;
          rsp.id   = writes[0].id;
          rsp.resp = writes[0].resp;
          rsp.due  = cycle + longint'($urandom_range(wlatency_max, wlatency_min));
          rsp.addr  = writes[0].addr;
          rsp.hold  = hold_match(rsp.addr, 2);
          rsp.exact = -1;
          if (rsp.hold >= 0) begin
            rsp.due = hold_due(rsp.hold);
            hold_caught[rsp.hold]++;
            hold_held[rsp.hold]++;
            if (hold_trace) begin
              $display("hold %0d: write response id %h addr %h caught at cycle %0d", rsp.hold,
                       rsp.id, rsp.addr, cycle);
            end
          end
          if (rsp.addr >= hold_low && rsp.addr <= hold_high) rsp.due = cycle + hold_bound;
          rsps.push_back(rsp);
          void'(writes.pop_front());
        end else begin
          writes[0].beat++;
        end
      end

      // responses, in any order across IDs
      if (bvalid_o && bready_i) begin
        if (axi_trace) begin
          $display("B  cycle %0d client %0d tag %0d addr %h resp %0d", cycle, bid_o[IdW-1-:3],
                   bid_o[IdW-4:0], rsps[rsp_slot].addr, bresp_o);
        end
        if (rsps[rsp_slot].exact >= 0) hold_seen[rsps[rsp_slot].exact] = cycle;
        rsps.delete(rsp_slot);
      end
      if (!bvalid_o || bready_i) begin
        int slot;
        slot = -1;
        foreach (rsps[i]) if (slot < 0 && rsps[i].exact >= 0 && rsps[i].due <= cycle) slot = i;
        if (slot < 0 && $urandom_range(99, 0) >= stall_pct) begin
          int ready[$];
          ready.delete();
          foreach (rsps[i]) if (rsps[i].due <= cycle) ready.push_back(i);
          if (ready.size() != 0) slot = ready[$urandom_range(ready.size() - 1, 0)];
        end
        bvalid_o <= slot >= 0;
        if (slot >= 0) begin
          bid_o    <= rsps[slot].id;
          bresp_o  <= rsps[slot].resp;
          rsp_slot <= slot;
        end
      end
    end
  end

  // no transaction of any kind is outstanding
  function automatic bit quiet();
    return reads.size() == 0 && writes.size() == 0 && beats.size() == 0 && rsps.size() == 0 &&
           !rvalid_o && !bvalid_o;
  endfunction

endmodule
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
