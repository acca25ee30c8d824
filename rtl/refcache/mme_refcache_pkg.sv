// ============================================================================
// mme_refcache_pkg.sv : reference cache local types
// ============================================================================

package mme_refcache_pkg;

  import mme_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned StripCols = 16;
  localparam int unsigned RingStrips = 16;
  localparam int unsigned RingSlotW = $clog2(RingStrips);
  localparam int unsigned WinStrips = 14;
  localparam int unsigned StripW = 8;
  localparam int unsigned PartRows = 144;
  localparam int unsigned PartRowW = 8;
  localparam int unsigned StoreW = 16;
  localparam int unsigned StripRowW = StripCols * StoreW;
  localparam int unsigned RingCols = RingStrips * StripCols;
  localparam int unsigned SbnW = 8;
  localparam int unsigned PendW = 6;
  localparam int unsigned LastColW = 12;
  localparam int unsigned LastRowW = 12;
  localparam int unsigned WinLeftCols = 80;
  localparam int unsigned WinAboveRows = 40;
  localparam int unsigned ReadLen = 80;
  localparam int unsigned FillQueueSize = 8;
  localparam int unsigned NumFillTags = 1 << AxiTagW;
  localparam int unsigned RowCountW = 8;
  localparam int unsigned UseCountW = 6;
  localparam int unsigned QuadReadLen = QuadRegionSize;

  // region slot banks: left and right halves of 48 samples
  localparam int unsigned RegionGroups = RegionSize / PortRows;
  localparam int unsigned QuadGroups = QuadRegionSize / PortRows;
  localparam int unsigned HalfCols = QuadRegionSize;
  localparam int unsigned RightCols = RegionSize - HalfCols;
  localparam int unsigned HalfDepth = RegionGroups + 2 * QuadGroups;
  localparam int unsigned HalfWordW = HalfCols * SampleW;

  // block banks: a word is one region row of the four blocks of a block row
  localparam int unsigned BlockCols = 4;
  localparam int unsigned BlockColW = $clog2(BlockCols);
  localparam int unsigned BlockRowW = BlockNumW - BlockColW;
  localparam int unsigned BlockRegionRowW = $clog2(BlockRegionSize);
  localparam int unsigned BlockGroups = (BlockRegionSize + PortRows - 1) / PortRows;
  localparam int unsigned BlockGroupW = $clog2(BlockGroups);
  localparam int unsigned BlockAddrW = 1 + BlockRowW + BlockGroupW;
  localparam int unsigned BlockDepth = 1 << BlockAddrW;
  localparam int unsigned BlockWordW = BlockCols * BlockRegionSize * SampleW;
  localparam int unsigned BlockRowMax = BlockRegionSize - PortRows;
  localparam int unsigned BlockScanFirst = BlockMargin - BlockRadius;
  localparam int unsigned BlockScanCols = SbSize / BlockCols + 2 * BlockRadius;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [StripCols-1:0][StoreW-1:0] strip_row_t;
  typedef logic [ReadLen-1:0][SampleW-1:0] read_row_t;
  typedef logic [HalfCols-1:0][SampleW-1:0] half_row_t;
  typedef logic [BlockRegionSize-1:0][SampleW-1:0] block_row_t;
  typedef block_row_t [BlockCols-1:0] block_word_t;
  typedef logic signed [FrameCoordW-1:0] coord_t;
  typedef logic signed [StripW:0] strip_t;

  typedef struct packed {
    logic [SessionW-1:0] session;
    logic [JobSeqW-1:0]  job_seq;
  } job_id_t;

  // one SB window to be filled
  typedef struct packed {
    logic [PartitionW-1:0] partition;
    job_id_t               job;
    logic [SbnW-1:0]       sbn;
    logic [SbColW-1:0]     sb_x;
    logic [SbRowW-1:0]     sb_y;
    logic                  bd10;
    logic [AxiAddrW-1:0]   ref_addr;
    logic [StrideW-1:0]    ref_stride;
    logic [LastColW-1:0]   last_col;
    logic [LastRowW-1:0]   last_row;
  } fill_item_t;

  // what a partition needs of the active fill item
  typedef struct packed {
    job_id_t             job;
    logic [SbnW-1:0]     sbn;
    logic [SbColW-1:0]   sb_x;
    logic [SbRowW-1:0]   sb_y;
    logic [LastColW-1:0] last_col;
    logic [LastRowW-1:0] last_row;
  } part_check_t;

  typedef struct packed {
    logic [StripW-1:0]   strip;
    logic [SbRowW-1:0]   band;
    job_id_t             job;
    logic [LastColW-1:0] last_col;
    logic [LastRowW-1:0] last_row;
  } strip_tag_t;

  // frame and window of the SB that is reading a partition
  typedef struct packed {
    logic [LastColW-1:0]   last_col;
    logic [LastRowW-1:0]   last_row;
    coord_t                base_row;
    logic [RingStrips-1:0] window_mask;
  } part_ctx_t;

  typedef struct packed {
    logic                 valid;
    logic [RingSlotW-1:0] slot;
    strip_row_t           data;
  } beat_lane_t;

  // Copy reads cover only the columns of their region, so that no strip past
  // the window is enabled while a spare strip fills.
  typedef enum logic [1:0] {
    SpanRegion = 2'd0,
    SpanQuad   = 2'd1,
    SpanBlock  = 2'd2
  } read_span_e;

  typedef struct packed {
    logic [PartitionW-1:0] partition;
    coord_t                x;
    coord_t                y;
    read_span_e            span;
    logic [LastColW-1:0]   last_col;
    logic [LastRowW-1:0]   last_row;
    coord_t                base_row;
  } part_rd_t;

  // per-tag record of an outstanding fill burst
  typedef struct packed {
    logic [PartitionW-1:0] partition;
    logic [PartRowW-1:0]   row;
    logic [StripW-1:0]     unit_base;
    logic [StripW-1:0]     strip_lo;
    logic [StripW-1:0]     strip_hi;
    logic                  bd10;
  } fill_tag_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // first strip of the 14-strip window of SB column sb_x
  function automatic strip_t window_first(logic [SbColW-1:0] sb_x);
    return strip_t'({sb_x, 2'b00}) - strip_t'(WinLeftCols / StripCols);
  endfunction

  // first frame row of the window of SB row sb_y
  function automatic coord_t window_base(logic [SbRowW-1:0] sb_y);
    return coord_t'({sb_y, 6'b0}) - coord_t'(WinAboveRows);
  endfunction

  // slots s_first .. s_last of the ring, wrapping, at most 16 strips
  function automatic logic [RingStrips-1:0] ring_range(logic [RingSlotW-1:0] s_first,
                                                       logic [RingSlotW-1:0] span);
    logic [RingStrips-1:0] mask;
    for (int slot = 0; slot < RingStrips; slot++) begin
      mask[slot] = (RingSlotW'(slot) - s_first) <= span;
    end
    return mask;
  endfunction

  function automatic logic job_killed(job_id_t job, logic kill_valid, kill_t kill);
    return kill_valid && kill_hits(kill, job.session, job.job_seq);
  endfunction

  function automatic sb_token_t apply_kill(sb_token_t token, logic kill_valid, kill_t kill);
    sb_token_t result;
    result = token;
    if (kill_valid && kill_hits(kill, token.job.session, token.job.job_seq)) begin
      result.kill = 1'b1;
      if (token.kind == TokJobEnd) begin
        result.status = killed_status(token.status, token.job.job_seq, kill);
      end
    end
    return result;
  endfunction

endpackage
