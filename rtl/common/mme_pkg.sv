// ============================================================================
// mme_pkg.sv : shared widths, enums and structs
// ============================================================================

// Not every unit uses every constant, so unused parameters are waived here.
/* verilator lint_off UNUSEDPARAM */
package mme_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned NumSessions = 32;
  localparam int unsigned SessionW = $clog2(NumSessions);
  localparam int unsigned JobSeqW = 8;
  localparam int unsigned NumPartitions = 4;
  localparam int unsigned PartitionW = $clog2(NumPartitions);
  localparam int unsigned NumSourceSlots = 4;
  localparam int unsigned SourceSlotW = $clog2(NumSourceSlots);
  localparam int unsigned NumRegionSlots = 2;
  localparam int unsigned RingIdxW = 16;
  localparam int unsigned RingLog2W = 4;

  // frame and search limits
  localparam int unsigned SampleW = 10;
  localparam int unsigned DimW = 13;
  localparam int unsigned FrameWMax = 4096;
  localparam int unsigned FrameHMax = 2304;
  localparam int unsigned FrameMin = 16;
  localparam int unsigned SbSize = 64;
  localparam int unsigned SbColW = 6;
  localparam int unsigned SbRowW = 6;
  localparam int unsigned SbIdxW = 12;
  localparam int unsigned RangeXMax = 64;
  localparam int unsigned RangeYMax = 32;
  localparam int unsigned RangeXW = 7;
  localparam int unsigned RangeYW = 6;
  localparam int unsigned IntMvW = 8;
  localparam int unsigned MvW = 11;
  localparam int unsigned SadW = 22;
  localparam int unsigned CostW = 23;
  localparam int unsigned LambdaW = 16;
  localparam int unsigned CostEntries = 16;
  localparam int unsigned CostEntryW = 8;
  localparam int unsigned StrideW = 16;
  localparam int unsigned NumParts = 85;
  localparam int unsigned PartIdxW = 7;
  localparam int unsigned NumRects = 84;
  localparam int unsigned NumPartsRect = NumParts + NumRects;
  localparam int unsigned PartIdxRectW = 8;
  localparam int unsigned NumCands = 5;
  localparam int unsigned NumQuads = 4;

  // interpolator
  localparam int unsigned InterpWin = 15;
  localparam int unsigned BlockSize = 8;
  localparam int unsigned InterpTagW = 16;
  localparam int unsigned InterpPipeLatency = 7;

  // AXI
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 8;
  localparam int unsigned AxiClientW = 3;
  localparam int unsigned AxiTagW = AxiIdW - AxiClientW;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiMaxBeats = 16;
  localparam int unsigned AxiBeatBytes = AxiDataW / 8;
  localparam int unsigned NumRdClients = 4;
  localparam int unsigned NumWrClients = 2;
  localparam int unsigned OutLimitW = 7;

  // APB
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;

  // scheduler
  localparam int unsigned QuantumMax = 8;
  localparam int unsigned QuantumW = 4;
  localparam int unsigned WeightW = 8;
  localparam int unsigned PriorityW = 4;
  localparam int unsigned CapW = 8;
  localparam int unsigned BwRateW = 16;
  localparam int unsigned BwDepthW = 20;

  // SB record beats, without and with the rectangles
  localparam int unsigned RecordBeats = 24;
  localparam int unsigned RecordBeatsRect = 44;

  // worst-case beats charged per SB at grant (10-bit job)
  localparam int unsigned BeatsPerSb = 256 + 576 + 96 + 16 + RecordBeats;
  localparam int unsigned BeatsPerSbRect = BeatsPerSb - RecordBeats + RecordBeatsRect;
  localparam int unsigned BeatsRefill = 2016;

  // ==========================================================================
  // Identification
  // ==========================================================================

  localparam logic [31:0] BlockId = 32'h4D4D_4531;
  localparam logic [31:0] BlockVersion = 32'h0001_0000;
  localparam logic [7:0] DescMagic = 8'h4D;

  // ==========================================================================
  // Enums
  // ==========================================================================

  typedef enum logic [3:0] {
    ErrNone          = 4'd0,
    ErrBadDescriptor = 4'd1,
    ErrWindowFault   = 4'd2,
    ErrReadError     = 4'd3,
    ErrWriteError    = 4'd4,
    ErrAborted       = 4'd5,
    ErrFlushed       = 4'd6,
    ErrSessionReset  = 4'd7
  } err_e;

  typedef enum logic [1:0] {
    SessIdle      = 2'd0,
    SessRunning   = 2'd1,
    SessHalted    = 2'd2,
    SessResetting = 2'd3
  } sess_state_e;

  typedef enum logic [1:0] {
    FamRegular  = 2'd0,
    FamSharp    = 2'd1,
    FamSmooth   = 2'd2,
    FamBilinear = 2'd3
  } family_e;

  typedef enum logic {
    ClassVod  = 1'b0,
    ClassLive = 1'b1
  } sess_class_e;

  typedef enum logic {
    TokSb     = 1'b0,
    TokJobEnd = 1'b1
  } tok_kind_e;

  typedef enum logic [1:0] {
    CmdNone   = 2'd0,
    CmdAbort  = 2'd1,
    CmdReset  = 2'd2,
    CmdResume = 2'd3
  } sess_cmd_e;

  localparam int unsigned RdClientDesc = 0;
  localparam int unsigned RdClientSource = 1;
  localparam int unsigned RdClientRefFill = 2;
  localparam int unsigned RdClientCoarse = 3;
  localparam int unsigned WrClientAvg = 0;
  localparam int unsigned WrClientResult = 1;

  typedef enum logic [AxiClientW-1:0] {
    ClientDesc     = 3'd0,
    ClientSource   = 3'd1,
    ClientRefFill  = 3'd2,
    ClientCoarse   = 3'd3,
    ClientAvgWrite = 3'd4,
    ClientResult   = 3'd5
  } axi_client_e;

  // ==========================================================================
  // Register view
  // ==========================================================================

  typedef struct packed {
    logic [AxiAddrW-7:0] base_block;
    logic [AxiAddrW-7:0] limit_block;
    logic                read_en;
    logic                write_en;
  } window_t;

  typedef struct packed {
    sess_class_e          sess_class;
    logic [PriorityW-1:0] priority_level;
    logic [WeightW-1:0]   weight;
    logic [CapW-1:0]      live_cap;
    logic [3:0]           live_depth;
    logic [BwRateW-1:0]   bw_rate;
    logic [BwDepthW-1:0]  bw_depth;
    logic [OutLimitW-1:0] out_limit;
    window_t [3:0]        windows;
    logic [RingLog2W-1:0] ring_log2;
  } sess_cfg_t;

  typedef logic [CostEntries-1:0][CostEntryW-1:0] cost_table_t;

  // session context held in the register file RAM, read at fetch start and
  // at admission
  typedef struct packed {
    logic [AxiAddrW-7:0] desc_base;
    cost_table_t         cost;
  } sess_ctx_t;

  // ==========================================================================
  // Jobs and tokens
  // ==========================================================================

  typedef struct packed {
    logic signed [IntMvW-1:0] x;
    logic signed [IntMvW-1:0] y;
  } int_mv_t;

  // center B of quadrants 0 (top left) to 3 (bottom right)
  typedef int_mv_t [NumQuads-1:0] quad_list_t;

  // Block centers
  localparam int unsigned NumBlocks = 16;
  localparam int unsigned BlockNumW = $clog2(NumBlocks);
  localparam int unsigned BlockCenters = 2;
  localparam int unsigned BlockRadius = 1;
  localparam int unsigned BlockMargin = 5;
  localparam int unsigned BlockRegionSize = 26;

  // element k is 16x16 block k = 4 by + bx of the SB
  typedef int_mv_t [NumBlocks-1:0] block_list_t;

  // second equals first when the scan has a single offset
  typedef struct packed {
    block_list_t first;
    block_list_t second;
  } block_centers_t;

  typedef struct packed {
    logic [SessionW-1:0] session;
    logic [JobSeqW-1:0]  job_seq;
    logic [RingIdxW-1:0] desc_index;
    logic [31:0]         tag;
    logic                search_en;
    logic                avg_writeback;
    logic                quarter_stop;
    logic                rect;
    family_e             family;
    logic                bd10;
    logic [DimW-1:0]     width;
    logic [DimW-1:0]     height;
    logic [SbColW:0]     sb_cols;
    logic [SbRowW:0]     sb_rows;
    logic [RangeXW-1:0]  range_x;
    logic [RangeYW-1:0]  range_y;
    logic [LambdaW-1:0]  lambda;
    logic [StrideW-1:0]  src_stride;
    logic [StrideW-1:0]  ref_stride;
    logic [StrideW-1:0]  avg_stride;
    logic [AxiAddrW-1:0] src_addr;
    logic [AxiAddrW-1:0] ref_addr;
    logic [AxiAddrW-1:0] src_avg_addr;
    logic [AxiAddrW-1:0] ref_avg_addr;
    logic [AxiAddrW-1:0] record_addr;
    cost_table_t         cost;
  } job_params_t;

  typedef struct packed {
    tok_kind_e              kind;
    logic                   kill;
    err_e                   status;
    job_params_t            job;
    logic [SbColW-1:0]      sb_x;
    logic [SbRowW-1:0]      sb_y;
    logic [SbIdxW-1:0]      sb_index;
    logic                   first_in_job;
    logic                   last_in_job;
    logic [SourceSlotW-1:0] src_slot;
    logic [PartitionW-1:0]  partition;
    logic                   region_slot;
    int_mv_t                center_a;
    quad_list_t             center_b;
  } sb_token_t;

  typedef struct packed {
    logic [SessionW-1:0] session;
    logic [JobSeqW-1:0]  seq_first;
    logic [JobSeqW-1:0]  seq_last;
    err_e                code;
  } kill_t;

  // completion: a write of a job whose completion has been issued, which can
  // only be the completion write itself
  typedef struct packed {
    logic [SessionW-1:0] session;
    logic [JobSeqW-1:0]  job_seq;
    err_e                code;
    logic                write;
    logic                completion;
  } fault_t;

  // ==========================================================================
  // Search results
  // ==========================================================================

  typedef struct packed {
    logic signed [MvW-1:0] x;
    logic signed [MvW-1:0] y;
  } mv_t;

  // c0, c1, LEFT, ABOVE, ZERO in that order
  typedef int_mv_t [NumCands-1:0] cand_list_t;

  // first evaluated square that holds the vector: A, Bq of the partition's
  // quadrant, or the block squares of K0 and K1 (16x16 and 8x8 only)
  typedef enum logic [1:0] {
    PartRegionA  = 2'd0,
    PartRegionB  = 2'd1,
    PartRegionK0 = 2'd2,
    PartRegionK1 = 2'd3
  } part_region_e;

  typedef struct packed {
    logic            valid;
    part_region_e    region;
    mv_t             mv;
    logic [SadW-1:0] sad;
  } part_result_t;

  // ==========================================================================
  // Storage read ports
  // ==========================================================================

  // A region slot holds one 80x80 region at center A and one 48x48 region at
  // the center B of each quadrant. A pair read returns columns 4 to 43 of two
  // quadrant regions side by side, which is what a +-4 scan of two 32x32
  // quadrants reads.
  localparam int unsigned RegionSize = 80;
  localparam int unsigned QuadRegionSize = 48;
  localparam int unsigned PairColFirst = 4;
  localparam int unsigned PairCols = 40;
  localparam int unsigned RegionRowW = 7;
  localparam int unsigned PortRows = 4;
  localparam int unsigned FrameCoordW = 14;

  typedef logic [SbSize-1:0][SampleW-1:0] sample_row64_t;
  typedef logic [PortRows-1:0][SbSize-1:0][SampleW-1:0] source_rows_t;
  typedef logic [PortRows-1:0][RegionSize-1:0][SampleW-1:0] region_rows_t;
  typedef logic [15:0][SampleW-1:0] avg_row_t;

  typedef struct packed {
    logic [PartitionW-1:0] partition;
    logic [SessionW-1:0]   session;
    logic [JobSeqW-1:0]    job_seq;
    logic [SbColW-1:0]     sb_x;
    logic [SbRowW-1:0]     sb_y;
  } win_req_t;

  typedef struct packed {
    logic [PartitionW-1:0]         partition;
    logic signed [FrameCoordW-1:0] x;
    logic signed [FrameCoordW-1:0] y;
  } cand_rd_req_t;

  typedef struct packed {
    logic [PartitionW-1:0] partition;
    logic                  slot;
    int_mv_t               center_a;
    quad_list_t            center_b;
    block_centers_t        blocks;
    logic [SbColW-1:0]     sb_x;
    logic [SbRowW-1:0]     sb_y;
    logic [DimW-1:0]       width;
    logic [DimW-1:0]       height;
  } copy_req_t;

  typedef enum logic [2:0] {
    RegionA    = 3'd0,
    RegionB0   = 3'd1,
    RegionB1   = 3'd2,
    RegionB2   = 3'd3,
    RegionB3   = 3'd4,
    RegionK    = 3'd5,
    RegionKRow = 3'd6
  } region_sel_e;

  // pair = 1 only with region RegionB0 (quadrants 0 and 1) or RegionB2
  // (quadrants 2 and 3). RegionK reads block region (block, second) in
  // columns 0 to 25. RegionKRow reads the four block regions of block row
  // block[3:2], columns 4 to 21 of block column bx in lanes 4 + 18 bx on.
  typedef struct packed {
    logic                  slot;
    region_sel_e           region;
    logic                  pair;
    logic                  second;
    logic [BlockNumW-1:0]  block;
    logic [RegionRowW-1:0] row;
  } region_rd_req_t;

  typedef struct packed {
    logic [SourceSlotW-1:0] slot;
    logic [5:0]             row;
  } src_rd_req_t;

  typedef struct packed {
    logic [SourceSlotW-1:0] slot;
    logic [3:0]             row;
  } avg_rd_req_t;

  typedef struct packed {
    logic [SessionW-1:0] session;
    logic [JobSeqW-1:0]  job_seq;
    logic [SbColW-1:0]   sb_x;
    logic [SbRowW-1:0]   sb_y;
    int_mv_t             mv;
  } pred_wr_t;

  typedef struct packed {
    logic [SessionW-1:0] session;
    logic [QuantumW-1:0] count;
  } grant_t;

  typedef struct packed {
    logic [SessionW-1:0] session;
    err_e                status;
    logic [RingIdxW-1:0] desc_index;
  } cpl_event_t;

  // ==========================================================================
  // Interpolator lane
  // ==========================================================================

  typedef logic [InterpWin-1:0][InterpWin-1:0][SampleW-1:0] interp_window_t;
  typedef logic [BlockSize-1:0][BlockSize-1:0][SampleW-1:0] block8_t;

  typedef struct packed {
    interp_window_t        window;
    logic [2:0]            phase_x;
    logic [2:0]            phase_y;
    family_e               family;
    logic                  bd10;
    logic [InterpTagW-1:0] tag;
  } interp_req_t;

  typedef struct packed {
    block8_t               block;
    logic [InterpTagW-1:0] tag;
  } interp_rsp_t;

  // ==========================================================================
  // AXI client side
  // ==========================================================================

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
    logic [SessionW-1:0] session;
    logic [JobSeqW-1:0]  job_seq;
    logic [AxiTagW-1:0]  tag;
  } axi_rd_req_t;

  typedef struct packed {
    logic [AxiTagW-1:0]  tag;
    logic [AxiDataW-1:0] data;
    logic                last;
    err_e                err;
  } axi_rd_rsp_t;

  typedef axi_rd_req_t axi_wr_req_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } axi_wr_dat_t;

  typedef struct packed {
    logic [AxiTagW-1:0] tag;
    err_e               err;
  } axi_wr_rsp_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // sequence numbers wrap, so order is taken within half the number space
  function automatic logic seq_in_range(logic [JobSeqW-1:0] seq, logic [JobSeqW-1:0] first,
                                        logic [JobSeqW-1:0] last);
    logic [JobSeqW-1:0] offset;
    logic [JobSeqW-1:0] span;
    offset = seq - first;
    span   = last - first;
    return offset <= span;
  endfunction

  // job-end status after a kill: the faulting job takes the code, later jobs
  // are flushed, and a session reset suppresses every completion in range.
  // Codes follow job order, so a kill with an older first job, or the FLUSHED
  // kill of a completion fault, flushes a job-end that already has its own
  // code. A reset re-codes nothing.
  function automatic err_e killed_status(err_e current, logic [JobSeqW-1:0] seq, kill_t kill);
    if (current == ErrNone) begin
      if (kill.code == ErrSessionReset || seq == kill.seq_first) return kill.code;
      return ErrFlushed;
    end
    if (current == ErrSessionReset || kill.code == ErrSessionReset) return current;
    if (seq == kill.seq_first && kill.code != ErrFlushed) return current;
    return ErrFlushed;
  endfunction

  function automatic logic kill_hits(kill_t kill, logic [SessionW-1:0] session,
                                     logic [JobSeqW-1:0] seq);
    return kill.session == session && seq_in_range(seq, kill.seq_first, kill.seq_last);
  endfunction

  // VP9 motion vector class index into the cost table
  function automatic logic [3:0] cost_index(logic signed [MvW-1:0] component);
    logic [MvW-1:0] magnitude;
    logic [MvW-1:0] z;
    logic [MvW-1:0] z_high;
    logic [    3:0] mv_class;
    magnitude = component[MvW-1] ? MvW'(-component) : MvW'(component);
    z         = magnitude - MvW'(1);
    z_high    = z >> 3;
    mv_class  = 4'd0;
    for (int bit_index = 1; bit_index < MvW - 3; bit_index++) begin
      if (z_high[bit_index]) mv_class = 4'(bit_index);
    end
    if (component == '0) return 4'd0;
    return 4'd1 + mv_class;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
