// ============================================================================
// tb_mme_cover.sv : functional cover points of the top-level testbench
// ============================================================================

// Monitors update their shadows in clocked processes with blocking
// assignments, which these lint rules flag.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module tb_mme_cover (
  input logic         clk_i,
  input logic         rst_ni,
  input logic         apb_psel_i,
  input logic         apb_penable_i,
  input logic         apb_pwrite_i,
  input logic [15:0]  apb_paddr_i,
  input logic [31:0]  apb_pwdata_i,
  input logic [31:0]  apb_prdata_i,
  input logic         apb_pready_i,
  input logic         apb_pslverr_i,
  input logic [7:0]   awid_i,
  input logic [39:0]  awaddr_i,
  input logic [7:0]   awlen_i,
  input logic         awvalid_i,
  input logic         awready_i,
  input logic [255:0] wdata_i,
  input logic         wvalid_i,
  input logic         wready_i,
  input logic [7:0]   bid_i,
  input logic [1:0]   bresp_i,
  input logic         bvalid_i,
  input logic         bready_i,
  input logic [7:0]   arid_i,
  input logic [39:0]  araddr_i,
  input logic [7:0]   arlen_i,
  input logic         arvalid_i,
  input logic         arready_i,
  input logic [7:0]   rid_i,
  input logic [255:0] rdata_i,
  input logic [1:0]   rresp_i,
  input logic         rlast_i,
  input logic         rvalid_i,
  input logic [31:0]  irq_i
);

  localparam int unsigned NumSessions = 32;
  localparam int unsigned SessionBase = 32'h1000;
  localparam int unsigned SessionEnd  = 32'h3000;
  localparam int unsigned NumEntries      = 85;
  localparam int unsigned NumEntriesRect  = 169;
  localparam int unsigned RecordBeats     = 24;
  localparam int unsigned RecordBeatsRect = 44;

  typedef enum logic [2:0] {
    ClientDesc   = 3'd0,
    ClientSource = 3'd1,
    ClientWindow = 3'd2,
    ClientCoarse = 3'd3,
    ClientAvg    = 3'd4,
    ClientResult = 3'd5
  } client_e;

  typedef enum logic [1:0] {
    StateIdle      = 2'd0,
    StateRunning   = 2'd1,
    StateHalted    = 2'd2,
    StateResetting = 2'd3
  } state_e;

  // ==========================================================================
  // Register shadows
  // ==========================================================================

  logic [39:0] desc_base   [NumSessions];
  logic [39:0] cpl_base    [NumSessions];
  int unsigned ring_size   [NumSessions];
  bit          desc_set    [NumSessions];
  bit          cpl_set     [NumSessions];
  bit          live        [NumSessions];
  int          last_state  [NumSessions];

  function automatic int unsigned ring_entries(logic [3:0] log2);
    return 1 << ((log2 >= 4'd1 && log2 <= 4'd10) ? int'(log2) : 1);
  endfunction

  task automatic clear_shadows();
    for (int s = 0; s < NumSessions; s++) begin
      desc_base[s]  = '0;
      cpl_base[s]   = '0;
      ring_size[s]  = 2;
      desc_set[s]   = 1'b0;
      cpl_set[s]    = 1'b0;
      live[s]       = 1'b0;
      last_state[s] = -1;
    end
  endtask

  // ==========================================================================
  // APB accesses
  // ==========================================================================

  typedef enum int {
    AccessGlobal,
    AccessSession,
    AccessUnmapped
  } access_e;

  typedef enum int {
    CmdNone,
    CmdAbort,
    CmdReset,
    CmdResume,
    CmdMany
  } cmd_e;

  // Every global offset holds a register and a read is never refused, and an
  // address without a register is always refused, so those three pairs of
  // access and response have no bin.
  covergroup cg_apb with function sample(bit write, access_e area, bit slverr, bit doorbell,
                                          bit idle_reg);
    cp_write    : coverpoint write;
    cp_area     : coverpoint area {
      bins global_   = {AccessGlobal};
      bins session   = {AccessSession};
      bins unmapped  = {AccessUnmapped};
    }
    cp_slverr   : coverpoint slverr;
    cp_doorbell : coverpoint {doorbell, slverr} {
      bins accepted = {2'b10};
      bins refused  = {2'b11};
    }
    cp_idle_reg : coverpoint {idle_reg, slverr} {
      bins accepted = {2'b10};
      bins refused  = {2'b11};
    }
    x_access    : coverpoint {write, 2'(area), slverr} {
      bins read_global_okay     = {{1'b0, 2'(AccessGlobal), 1'b0}};
      bins write_global_okay    = {{1'b1, 2'(AccessGlobal), 1'b0}};
      bins write_global_error   = {{1'b1, 2'(AccessGlobal), 1'b1}};
      bins read_session_okay    = {{1'b0, 2'(AccessSession), 1'b0}};
      bins read_session_error   = {{1'b0, 2'(AccessSession), 1'b1}};
      bins write_session_okay   = {{1'b1, 2'(AccessSession), 1'b0}};
      bins write_session_error  = {{1'b1, 2'(AccessSession), 1'b1}};
      bins read_unmapped_error  = {{1'b0, 2'(AccessUnmapped), 1'b1}};
      bins write_unmapped_error = {{1'b1, 2'(AccessUnmapped), 1'b1}};
    }
  endgroup

  // Commands are crossed with the state software last read, which is the
  // state the command met unless the session moved in between.
  covergroup cg_command with function sample(cmd_e command, int state, bit slverr);
    cp_command : coverpoint command {
      bins none   = {CmdNone};
      bins abort  = {CmdAbort};
      bins reset  = {CmdReset};
      bins resume = {CmdResume};
      bins many   = {CmdMany};
    }
    cp_state   : coverpoint state {
      bins idle      = {0};
      bins running   = {1};
      bins halted    = {2};
      bins resetting = {3};
    }
    cp_slverr  : coverpoint slverr;
    x_command  : cross cp_command, cp_state;
  endgroup

  covergroup cg_state with function sample(int state, int error);
    cp_state  : coverpoint state {
      bins idle      = {0};
      bins running   = {1};
      bins halted    = {2};
      bins resetting = {3};
    }
    cp_halted : coverpoint state == 2 ? error : -1 {
      bins bad_descriptor = {1};
      bins window_fault   = {2};
      bins read_error     = {3};
      bins write_error    = {4};
      bins aborted        = {5};
    }
  endgroup

  covergroup cg_global with function sample(bit enable, bit quiesce, bit idle_read, bit idle);
    cp_ctrl : coverpoint {enable, quiesce} iff (!idle_read) {
      bins off       = {2'b00};
      bins quiesced  = {2'b01};
      bins enabled   = {2'b10};
      bins both      = {2'b11};
    }
    cp_idle : coverpoint idle iff (idle_read);
  endgroup

  cg_apb     apb_cover     = new();
  cg_command command_cover = new();
  cg_state   state_cover   = new();
  cg_global  global_cover  = new();

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_shadows();
    end else if (apb_psel_i && apb_penable_i && apb_pready_i) begin
      int unsigned addr;
      int          session;
      int unsigned offset;
      bit          in_ses;
      access_e     area;
      bit          idle_reg;
      addr     = int'(apb_paddr_i) & 32'hFFFC;
      session  = int'((addr - SessionBase) >> 8);
      offset   = addr & 32'hFF;
      in_ses   = addr >= SessionBase && addr < SessionEnd;
      area     = addr < 32'h20 ? AccessGlobal : in_ses ? AccessSession : AccessUnmapped;
      idle_reg = in_ses && (offset >= 32'h20 && offset <= 32'h30 ||
                            offset >= 32'h40 && offset <= 32'h7C);
      apb_cover.sample(apb_pwrite_i, area, apb_pslverr_i, in_ses && offset == 32'h34 &&
                       apb_pwrite_i, idle_reg && apb_pwrite_i);

      if (area == AccessGlobal && offset == 32'h08 && apb_pwrite_i && !apb_pslverr_i) begin
        global_cover.sample(apb_pwdata_i[0], apb_pwdata_i[1], 1'b0, 1'b0);
      end
      if (area == AccessGlobal && offset == 32'h0C && !apb_pwrite_i) begin
        global_cover.sample(1'b0, 1'b0, 1'b1, apb_prdata_i[0]);
      end

      if (in_ses && apb_pwrite_i && !apb_pslverr_i) begin
        case (offset)
          32'h00: live[session] = apb_pwdata_i[0];
          32'h20: begin
            desc_base[session][31:0] = apb_pwdata_i & 32'hFFFF_FFC0;
            desc_set[session]        = 1'b1;
          end
          32'h24: desc_base[session][39:32] = apb_pwdata_i[7:0];
          32'h28: begin
            cpl_base[session][31:0] = apb_pwdata_i & 32'hFFFF_FFE0;
            cpl_set[session]        = 1'b1;
          end
          32'h2C: cpl_base[session][39:32] = apb_pwdata_i[7:0];
          32'h30: ring_size[session] = ring_entries(apb_pwdata_i[3:0]);
          default: ;
        endcase
      end
      if (in_ses && apb_pwrite_i && offset == 32'hC0) begin
        cmd_e command;
        case (apb_pwdata_i[2:0])
          3'b000:  command = CmdNone;
          3'b001:  command = CmdAbort;
          3'b010:  command = CmdReset;
          3'b100:  command = CmdResume;
          default: command = CmdMany;
        endcase
        command_cover.sample(command, last_state[session], apb_pslverr_i);
      end
      if (in_ses && !apb_pwrite_i && offset == 32'hC4 && !apb_pslverr_i) begin
        last_state[session] = int'(apb_prdata_i[1:0]);
        state_cover.sample(int'(apb_prdata_i[1:0]), int'(apb_prdata_i[11:8]));
      end
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  covergroup cg_irq with function sample(int session);
    cp_session : coverpoint session {bins raised[] = {[0:31]};}
  endgroup

  cg_irq    irq_cover = new();
  logic [31:0] irq_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (irq_i[s] && !irq_q[s]) irq_cover.sample(s);
      end
      irq_q <= irq_i;
    end
  end

  // ==========================================================================
  // AXI traffic
  // ==========================================================================

  // A descriptor is fetched as one burst of 2 beats, and a source row holds
  // at most 128 bytes from a 32-byte boundary, so descriptor bursts of 1 or 16
  // beats and source bursts of 16 beats have no bin. Window fills and averaged
  // reference reads may be split in any way, and none of the rules calls for
  // 16 beats, so a burst of 16 has no bin either and is printed when seen.
  covergroup cg_read with function sample(client_e client, logic [1:0] resp, int len,
                                          bit interleaved);
    cp_client      : coverpoint client {
      bins desc   = {ClientDesc};
      bins source = {ClientSource};
      bins window = {ClientWindow};
      bins coarse = {ClientCoarse};
    }
    cp_resp        : coverpoint resp {
      bins okay   = {2'b00};
      bins exokay = {2'b01};
      bins slverr = {2'b10};
      bins decerr = {2'b11};
    }
    cp_len         : coverpoint len {
      bins single = {1};
      bins middle = {[2:15]};
    }
    cp_interleaved : coverpoint interleaved;
    x_error        : cross cp_client, cp_resp;
    x_len          : coverpoint {client, 2'(len == 1 ? 0 : len == 16 ? 2 : 1)} {
      bins desc_middle   = {{ClientDesc, 2'd1}};
      bins source_single = {{ClientSource, 2'd0}};
      bins source_middle = {{ClientSource, 2'd1}};
      bins window_single = {{ClientWindow, 2'd0}};
      bins window_middle = {{ClientWindow, 2'd1}};
      bins coarse_single = {{ClientCoarse, 2'd0}};
      bins coarse_middle = {{ClientCoarse, 2'd1}};
    }
  endgroup

  covergroup cg_write with function sample(client_e client, logic [1:0] resp);
    cp_client : coverpoint client {
      bins avg    = {ClientAvg};
      bins result = {ClientResult};
    }
    cp_resp   : coverpoint resp {
      bins okay   = {2'b00};
      bins slverr = {2'b10};
      bins decerr = {2'b11};
    }
    x_error   : cross cp_client, cp_resp;
  endgroup

  covergroup cg_stall with function sample(bit ar_stall, bit aw_stall, bit w_stall);
    cp_ar : coverpoint ar_stall {bins stalled = {1};}
    cp_aw : coverpoint aw_stall {bins stalled = {1};}
    cp_w  : coverpoint w_stall {bins stalled = {1};}
  endgroup

  cg_read  read_cover  = new();
  cg_write write_cover = new();
  cg_stall stall_cover = new();

  // ==========================================================================
  // Descriptors
  // ==========================================================================

  typedef struct {
    int     session;
    longint desc;
    longint record;
    int     record_bytes;
    bit     rect;
    int     sbs;
    int     sb_cols;
    int     width;
    int     height;
    int     range_x;
    int     range_y;
    int     family;
    bit     bd10;
    bit     quarter_stop;
  } job_t;

  job_t jobs [$];

  covergroup cg_job with function sample(int session, bit is_live, bit valid, int family,
                                         bit bd10, bit quarter_stop, int work);
    cp_session : coverpoint session iff (valid) {bins session[] = {[0:31]};}
    cp_class   : coverpoint is_live iff (valid) {
      bins vod  = {0};
      bins live = {1};
    }
    cp_valid   : coverpoint valid;
    cp_family  : coverpoint family iff (valid) {
      bins regular  = {0};
      bins sharp    = {1};
      bins smooth   = {2};
      bins bilinear = {3};
    }
    cp_bd10    : coverpoint bd10 iff (valid);
    cp_quarter : coverpoint quarter_stop iff (valid);
    cp_work    : coverpoint work iff (valid) {
      bins search = {1};
      bins avg    = {2};
      bins both   = {3};
    }
    x_class    : cross cp_session, cp_class;
    x_mode     : cross cp_family, cp_bd10, cp_quarter;
  endgroup

  // one sample for each rule of the descriptor validation that a descriptor breaks
  covergroup cg_rule with function sample(int rule);
    cp_rule : coverpoint rule {
      bins magic      = {1};
      bins reserved   = {2};
      bins size       = {3};
      bins range      = {4};
      bins no_work    = {5};
      bins alignment  = {6};
      bins src_stride = {7};
      bins ref_stride = {8};
      bins avg_stride = {9};
    }
  endgroup

  // frame sides are sampled as one SB (0), narrower (1), whole SBs (2) or a
  // partial last SB (3)
  covergroup cg_frame with function sample(int width_kind, int height_kind, int range_x,
                                            int range_y);
    cp_width  : coverpoint width_kind {
      bins one_sb  = {0};
      bins narrow  = {1};
      bins whole   = {2};
      bins partial = {3};
    }
    cp_height : coverpoint height_kind {
      bins one_sb  = {0};
      bins short_  = {1};
      bins whole   = {2};
      bins partial = {3};
    }
    cp_range  : coverpoint {range_x == 0 && range_y == 0, range_x == 64 && range_y == 32} {
      bins zero  = {2'b10};
      bins other = {2'b00};
      bins full  = {2'b01};
    }
    cp_coarse : coverpoint (range_x >> 2) == 0 && (range_y >> 2) == 0 {
      bins single_offset = {1};
      bins offsets       = {0};
    }
  endgroup

  cg_job   job_cover   = new();
  cg_rule  rule_cover  = new();
  cg_frame frame_cover = new();

  function automatic int side_kind(int samples);
    if (samples == 64) return 0;
    if (samples < 64) return 1;
    return samples % 64 == 0 ? 2 : 3;
  endfunction

  task automatic take_descriptor(longint addr, logic [511:0] desc);
    logic [31:0] w [16];
    int          session;
    int          width;
    int          height;
    int          range_x;
    int          range_y;
    int          bps;
    bit          search;
    bit          avg;
    bit          broken [10];
    bit          valid;
    job_t        job;

    for (int i = 0; i < 16; i++) w[i] = desc[32*i+:32];
    session = -1;
    for (int s = 0; s < NumSessions; s++) begin
      if (session < 0 && desc_set[s] && addr >= longint'(desc_base[s]) &&
          addr < longint'(desc_base[s]) + 64 * longint'(ring_size[s])) session = s;
    end
    width   = int'(w[1][15:0]);
    height  = int'(w[1][31:16]);
    range_x = int'(w[2][7:0]);
    range_y = int'(w[2][15:8]);
    search  = w[0][0];
    avg     = w[0][1];
    bps     = w[0][5] ? 2 : 1;

    // validation rules of the descriptor, in the order of the specification
    broken[1] = w[0][31:24] != 8'h4D;
    broken[2] = w[0][23:7] != '0 || w[4][31:16] != '0 || w[11][31:8] != '0 || w[12] != '0 ||
                w[13] != '0 || w[14] != '0;
    broken[3] = width < 16 || width > 4096 || height < 16 || height > 2304;
    broken[4] = range_x > 64 || range_y > 32;
    broken[5] = !search && !avg;
    broken[6] = w[6][4:0] != '0 || w[7][4:0] != '0 || w[8][4:0] != '0 || w[9][4:0] != '0 ||
                w[10][4:0] != '0 || w[3][4:0] != '0 || (search && w[3][20:16] != '0) ||
                w[4][4:0] != '0;
    broken[7] = int'(w[3][15:0]) < width * bps;
    broken[8] = search && int'(w[3][31:16]) < width * bps;
    broken[9] = int'(w[4][15:0]) < (width + 3) / 4 * bps;
    valid = 1'b1;
    for (int r = 1; r <= 9; r++) begin
      if (broken[r]) begin
        valid = 1'b0;
        rule_cover.sample(r);
      end
    end

    job_cover.sample(session, session >= 0 && live[session], valid, int'(w[0][4:3]), w[0][5],
                     w[0][2], int'({avg, search}));
    if (!valid) return;
    frame_cover.sample(side_kind(width), side_kind(height), range_x, range_y);
    if (!search) return;

    job.session      = session;
    job.desc         = addr;
    job.record       = longint'({w[11][7:0], w[10]});
    job.rect         = w[0][6];
    job.record_bytes = 32 * int'(job.rect ? RecordBeatsRect : RecordBeats);
    job.sb_cols      = (width + 63) / 64;
    job.sbs          = job.sb_cols * ((height + 63) / 64);
    job.width        = width;
    job.height       = height;
    job.range_x      = range_x;
    job.range_y      = range_y;
    job.family       = int'(w[0][4:3]);
    job.bd10         = w[0][5];
    job.quarter_stop = w[0][2];
    jobs.push_back(job);
    if (jobs.size() > 64) void'(jobs.pop_front());
  endtask

  // ==========================================================================
  // Records and completions
  // ==========================================================================

  typedef enum int {
    EdgeInside,
    EdgeLeft,
    EdgeRight,
    EdgeTop,
    EdgeBottom
  } edge_e;

  typedef enum int {
    PlaceSingle,
    PlaceFirst,
    PlaceMiddle,
    PlaceLast
  } place_e;

  covergroup cg_sb with function sample(place_e column, place_e row, bit right_partial,
                                        bit bottom_partial);
    cp_column : coverpoint column {
      bins single = {PlaceSingle};
      bins first  = {PlaceFirst};
      bins middle = {PlaceMiddle};
      bins last   = {PlaceLast};
    }
    cp_row    : coverpoint row {
      bins single = {PlaceSingle};
      bins first  = {PlaceFirst};
      bins middle = {PlaceMiddle};
      bins last   = {PlaceLast};
    }
    cp_right  : coverpoint right_partial {bins partial = {1};}
    cp_bottom : coverpoint bottom_partial {bins partial = {1};}
    x_place   : cross cp_column, cp_row;
  endgroup

  // The 64x64 partition always holds the first sample of its SB, so it is
  // never invalid.
  covergroup cg_entry with function sample(int family, bit quarter_stop, int size, bit valid,
                                           int phase_x, int phase_y, bit limit_x, bit limit_y,
                                           edge_e edge_kind);
    cp_family  : coverpoint family iff (valid) {
      bins regular  = {0};
      bins sharp    = {1};
      bins smooth   = {2};
      bins bilinear = {3};
    }
    cp_size    : coverpoint size {
      bins b64 = {0};
      bins b32 = {1};
      bins b16 = {2};
      bins b8  = {3};
    }
    cp_valid   : coverpoint valid;
    cp_phase_x : coverpoint phase_x iff (valid) {bins phase[] = {[0:7]};}
    cp_phase_y : coverpoint phase_y iff (valid) {bins phase[] = {[0:7]};}
    cp_quarter : coverpoint {quarter_stop, 3'(phase_x | phase_y)} iff (valid) {
      bins eighth_odd   = {4'b0001, 4'b0011, 4'b0101, 4'b0111};
      bins quarter_even = {4'b1010, 4'b1100, 4'b1110};
    }
    cp_limit_x : coverpoint limit_x iff (valid) {bins at_limit = {1};}
    cp_limit_y : coverpoint limit_y iff (valid) {bins at_limit = {1};}
    cp_edge    : coverpoint edge_kind iff (valid) {
      bins interior = {EdgeInside};
      bins left   = {EdgeLeft};
      bins right  = {EdgeRight};
      bins top    = {EdgeTop};
      bins bottom = {EdgeBottom};
    }
    x_phase_x  : cross cp_family, cp_phase_x;
    x_phase_y  : cross cp_family, cp_phase_y;
    x_size     : coverpoint {2'(size), valid} {
      bins b64_valid   = {3'b00_1};
      bins b32_valid   = {3'b01_1};
      bins b32_invalid = {3'b01_0};
      bins b16_valid   = {3'b10_1};
      bins b16_invalid = {3'b10_0};
      bins b8_valid    = {3'b11_1};
      bins b8_invalid  = {3'b11_0};
    }
  endgroup

  // A job of an invalid descriptor has no SB, so BAD_DESCRIPTOR has no bin
  // with records.
  covergroup cg_completion with function sample(int status, bit is_live, int records);
    cp_status  : coverpoint status {
      bins ok             = {0};
      bins bad_descriptor = {1};
      bins window_fault   = {2};
      bins read_error     = {3};
      bins write_error    = {4};
      bins aborted        = {5};
      bins flushed        = {6};
    }
    cp_class   : coverpoint is_live {
      bins vod  = {0};
      bins live = {1};
    }
    cp_records : coverpoint records {
      bins none = {0};
      bins some = {[1:$]};
    }
    x_status   : coverpoint {3'(status), records != 0} {
      bins ok_none             = {4'b000_0};
      bins ok_some             = {4'b000_1};
      bins bad_descriptor_none = {4'b001_0};
      bins window_fault_none   = {4'b010_0};
      bins window_fault_some   = {4'b010_1};
      bins read_error_none     = {4'b011_0};
      bins read_error_some     = {4'b011_1};
      bins write_error_none    = {4'b100_0};
      bins write_error_some    = {4'b100_1};
      bins aborted_none        = {4'b101_0};
      bins aborted_some        = {4'b101_1};
      bins flushed_none        = {4'b110_0};
      bins flushed_some        = {4'b110_1};
    }
  endgroup

  // The first 64x32 and 32x64 rectangles hold the first sample of their SB,
  // and every other rectangle can lie outside a partial SB.
  covergroup cg_rect_entry with function sample(int group, bit valid);
    cp_entry : coverpoint 2 * group + int'(valid) {
      bins b64x32_invalid = {0};
      bins b64x32_valid   = {1};
      bins b32x64_invalid = {2};
      bins b32x64_valid   = {3};
      bins b32x16_invalid = {4};
      bins b32x16_valid   = {5};
      bins b16x32_invalid = {6};
      bins b16x32_valid   = {7};
      bins b16x8_invalid  = {8};
      bins b16x8_valid    = {9};
      bins b8x16_invalid  = {10};
      bins b8x16_valid    = {11};
    }
  endgroup

  // A record of a RECT job is taken when every beat of it has its write
  // response, or at its first error response, and by whether its 1,408 bytes
  // cross a 4 KiB boundary. A RECT job that completes with a fault after it
  // started records is taken by its STATUS.
  covergroup cg_rect_record with function sample(bit completion, bit crossing, bit error,
                                                 int status);
    cp_write   : coverpoint 2 * int'(crossing) + int'(error) iff (!completion) {
      bins inside_okay    = {0};
      bins inside_error   = {1};
      bins crossing_okay  = {2};
      bins crossing_error = {3};
    }
    cp_faulted : coverpoint status iff (completion) {
      bins window_fault = {2};
      bins read_error   = {3};
      bins write_error  = {4};
      bins aborted      = {5};
    }
  endgroup

  cg_sb          sb_cover          = new();
  cg_entry       entry_cover       = new();
  cg_completion  completion_cover  = new();
  cg_rect_entry  rect_entry_cover  = new();
  cg_rect_record rect_record_cover = new();

  // rectangle group of entry p, from the first entry of each group
  function automatic int rect_group(int p);
    if (p < 87) return 0;
    if (p < 89) return 1;
    if (p < 97) return 2;
    if (p < 105) return 3;
    if (p < 137) return 4;
    return 5;
  endfunction

  function automatic place_e place(int index, int count);
    if (count == 1) return PlaceSingle;
    if (index == 0) return PlaceFirst;
    if (index == count - 1) return PlaceLast;
    return PlaceMiddle;
  endfunction

  // where the 64x64 prediction of vector (mv_x, mv_y) reads replicated samples
  function automatic edge_e edge_of(job_t job, int sb_x, int sb_y, int size, int offset_x,
                                    int offset_y, int mv_x, int mv_y);
    int left   = 64 * sb_x + offset_x + (mv_x >>> 3) - 3;
    int top    = 64 * sb_y + offset_y + (mv_y >>> 3) - 3;
    int extent = (64 >> size) + 6;
    if (left < 0) return EdgeLeft;
    if (left + extent >= job.width) return EdgeRight;
    if (top < 0) return EdgeTop;
    if (top + extent >= job.height) return EdgeBottom;
    return EdgeInside;
  endfunction

  task automatic take_record_beat(job_t job, longint addr, logic [255:0] data);
    int offset  = int'((addr - job.record) % longint'(job.record_bytes));
    int sb      = int'((addr - job.record) / longint'(job.record_bytes));
    int beat    = offset / 32;
    int entries = int'(job.rect ? NumEntriesRect : NumEntries);
    int sb_x   = sb % job.sb_cols;
    int sb_y   = sb / job.sb_cols;
    if (beat == 0) begin
      sb_cover.sample(place(sb_x, job.sb_cols), place(sb_y, job.sbs / job.sb_cols),
                      sb_x == job.sb_cols - 1 && job.width % 64 != 0,
                      sb_y == job.sbs / job.sb_cols - 1 && job.height % 64 != 0);
    end
    for (int lane = 0; lane < 4; lane++) begin
      int          p = 4 * (beat - 1) + lane;
      logic [63:0] entry;
      int          size;
      int          q;
      int          mv_x;
      int          mv_y;
      if (beat == 0 || p >= entries) continue;
      entry = data[64*lane+:64];
      if (p >= int'(NumEntries)) begin
        rect_entry_cover.sample(rect_group(p), entry[63]);
        continue;
      end
      if (p == 0) begin
        size = 0;
        q    = 0;
      end else if (p < 5) begin
        size = 1;
        q    = p - 1;
      end else if (p < 21) begin
        size = 2;
        q    = p - 5;
      end else begin
        size = 3;
        q    = p - 21;
      end
      mv_x = int'($signed(entry[15:0]));
      mv_y = int'($signed(entry[31:16]));
      entry_cover.sample(job.family, job.quarter_stop, size, entry[63], mv_x & 7, mv_y & 7,
                         mv_x == 8 * job.range_x || -mv_x == 8 * job.range_x,
                         mv_y == 8 * job.range_y || -mv_y == 8 * job.range_y,
                         edge_of(job, sb_x, sb_y, size, (64 >> size) * (q % (1 << size)),
                                 (64 >> size) * (q / (1 << size)), mv_x, mv_y));
    end
  endtask

  // the job of a completion, found by the ring slot of its INDEX
  task automatic take_completion(int session, int status, int records, int index);
    longint desc;
    int     slot;
    slot = index % int'(ring_size[session]);
    desc = longint'(desc_base[session]) + 64 * longint'(slot);
    for (int j = jobs.size() - 1; j >= 0; j--) begin
      if (jobs[j].session != session || jobs[j].desc != desc) continue;
      if (jobs[j].rect && status != 0 && records != 0) begin
        rect_record_cover.sample(1'b1, 1'b0, 1'b0, status);
      end
      return;
    end
  endtask

  // first byte of the RECT record that holds addr, -1 for any other address
  function automatic longint rect_record_of(longint addr);
    for (int j = jobs.size() - 1; j >= 0; j--) begin
      if (addr >= jobs[j].record &&
          addr < jobs[j].record + longint'(jobs[j].record_bytes) * longint'(jobs[j].sbs)) begin
        if (!jobs[j].rect) return -1;
        return addr - (addr - jobs[j].record) % longint'(jobs[j].record_bytes);
      end
    end
    return -1;
  endfunction

  task automatic take_write_beat(longint addr, logic [255:0] data);
    for (int s = 0; s < NumSessions; s++) begin
      if (addr >= longint'(cpl_base[s]) &&
          addr < longint'(cpl_base[s]) + 32 * longint'(ring_size[s]) && cpl_set[s]) begin
        completion_cover.sample(int'(data[7:0]), live[s], int'(data[63:32]));
        take_completion(s, int'(data[7:0]), int'(data[63:32]), int'(data[111:96]));
        return;
      end
    end
    for (int j = jobs.size() - 1; j >= 0; j--) begin
      if (addr >= jobs[j].record &&
          addr < jobs[j].record + longint'(jobs[j].record_bytes) * longint'(jobs[j].sbs)) begin
        take_record_beat(jobs[j], addr, data);
        return;
      end
    end
  endtask

  // ==========================================================================
  // AXI monitors
  // ==========================================================================


  typedef struct {
    longint addr;
    int     len;
    int     beat;
  } burst_t;

  burst_t       reads [logic [7:0]];
  logic [7:0]   last_rid;
  bit           mid_burst;
  burst_t       aw_queue [$];
  logic [255:0] w_queue  [$];

  // write bursts of each ID awaiting their response, and the beats of every
  // RECT record answered so far, by its first byte (-1 once taken)
  burst_t       b_queue  [logic [7:0]][$];
  int           answered [longint];

  // A record is taken once, at its first error response or when all of its
  // beats are answered. Its entry starts with the burst at its first byte.
  task automatic take_response(burst_t burst, bit error);
    for (int beat = 0; beat < burst.len; beat++) begin
      longint addr;
      longint record;
      bit     crossing;
      addr   = burst.addr + 32 * longint'(beat);
      record = rect_record_of(addr);
      if (record < 0 || !answered.exists(record) || answered[record] < 0) continue;
      crossing = (record >> 12) != ((record + 32 * longint'(RecordBeatsRect) - 1) >> 12);
      answered[record]++;
      if (error || answered[record] == int'(RecordBeatsRect)) begin
        rect_record_cover.sample(1'b0, crossing, error, 0);
        answered[record] = -1;
      end
    end
  endtask
  logic [255:0] half_low [longint];
  bit           half_bad [longint];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      aw_queue.delete();
      w_queue.delete();
      half_low.delete();
      half_bad.delete();
      b_queue.delete();
      answered.delete();
      jobs.delete();
      mid_burst = 1'b0;
    end else begin
      stall_cover.sample(arvalid_i && !arready_i, awvalid_i && !awready_i,
                         wvalid_i && !wready_i);

      // read bursts and descriptor beats
      if (arvalid_i && arready_i) begin
        burst_t burst;
        burst.addr = longint'(araddr_i);
        burst.len  = int'(arlen_i) + 1;
        burst.beat = 0;
        reads[arid_i] = burst;
      end
      if (rvalid_i && reads.exists(rid_i)) begin
        longint addr;
        addr = reads[rid_i].addr + 32 * longint'(reads[rid_i].beat);
        if (reads[rid_i].beat == 0) begin
          read_cover.sample(client_e'(rid_i[7:5]), rresp_i, reads[rid_i].len,
                            mid_burst && rid_i != last_rid);
          if (reads[rid_i].len == 16) begin
            $display("cover: read burst of 16 beats, id %h addr %h", rid_i, reads[rid_i].addr);
          end
        end else if (rresp_i != 2'b00) begin
          read_cover.sample(client_e'(rid_i[7:5]), rresp_i, reads[rid_i].len, 1'b0);
        end
        if (rid_i[7:5] == ClientDesc) begin
          longint desc;
          desc = addr & ~longint'(63);
          if (addr[5] == 1'b0) begin
            half_low[desc] = rdata_i;
            half_bad[desc] = rresp_i[1];
          end else if (half_low.exists(desc)) begin
            if (!half_bad[desc] && !rresp_i[1]) take_descriptor(desc, {rdata_i, half_low[desc]});
            half_low.delete(desc);
            half_bad.delete(desc);
          end
        end
        reads[rid_i].beat++;
        mid_burst = !rlast_i;
        last_rid  = rid_i;
        if (rlast_i) reads.delete(rid_i);
      end

      // write beats follow the order of their addresses
      if (awvalid_i && awready_i) begin
        burst_t burst;
        burst.addr = longint'(awaddr_i);
        burst.len  = int'(awlen_i) + 1;
        burst.beat = 0;
        aw_queue.push_back(burst);
        b_queue[awid_i].push_back(burst);
        if (rect_record_of(burst.addr) == burst.addr) answered[burst.addr] = 0;
      end
      if (wvalid_i && wready_i) w_queue.push_back(wdata_i);
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        take_write_beat(aw_queue[0].addr + 32 * longint'(aw_queue[0].beat), w_queue.pop_front());
        aw_queue[0].beat++;
        if (aw_queue[0].beat == aw_queue[0].len) void'(aw_queue.pop_front());
      end
      if (bvalid_i) write_cover.sample(client_e'(bid_i[7:5]), bresp_i);
      if (bvalid_i && bready_i && b_queue.exists(bid_i) && b_queue[bid_i].size() != 0) begin
        take_response(b_queue[bid_i].pop_front(), bresp_i[1]);
      end
    end
  end

endmodule
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */

bind tb_mme_top tb_mme_cover functional_cover (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .apb_psel_i    (apb_psel_i),
  .apb_penable_i (apb_penable_i),
  .apb_pwrite_i  (apb_pwrite_i),
  .apb_paddr_i   (apb_paddr_i),
  .apb_pwdata_i  (apb_pwdata_i),
  .apb_prdata_i  (apb_prdata_o),
  .apb_pready_i  (apb_pready_o),
  .apb_pslverr_i (apb_pslverr_o),
  .awid_i        (m_axi_awid),
  .awaddr_i      (m_axi_awaddr),
  .awlen_i       (m_axi_awlen),
  .awvalid_i     (m_axi_awvalid),
  .awready_i     (m_axi_awready),
  .wdata_i       (m_axi_wdata),
  .wvalid_i      (m_axi_wvalid),
  .wready_i      (m_axi_wready),
  .bid_i         (m_axi_bid),
  .bresp_i       (m_axi_bresp),
  .bvalid_i      (m_axi_bvalid),
  .bready_i      (m_axi_bready),
  .arid_i        (m_axi_arid),
  .araddr_i      (m_axi_araddr),
  .arlen_i       (m_axi_arlen),
  .arvalid_i     (m_axi_arvalid),
  .arready_i     (m_axi_arready),
  .rid_i         (m_axi_rid),
  .rdata_i       (m_axi_rdata),
  .rresp_i       (m_axi_rresp),
  .rlast_i       (m_axi_rlast),
  .rvalid_i      (m_axi_rvalid),
  .irq_i         (irq_o)
);
