// ============================================================================
// mme_frac_window.sv : block issue, window loading and lane feed
// ============================================================================

`include "mme_assert.svh"

module mme_frac_window
  import mme_pkg::*;
  import mme_frac_pkg::*;
#(
    parameter  int unsigned RingDepth = 4,
    localparam int unsigned RingW     = $clog2(RingDepth),
    localparam int unsigned NumLanes  = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // SB being searched
    input logic                          abort_i,
    input logic                          region_slot_i,
    input logic        [SourceSlotW-1:0] src_slot_i,
    input logic signed [       DimW+1:0] remain_x_i,
    input logic signed [       DimW+1:0] remain_y_i,
    input family_e                       family_i,
    input logic                          bd10_i,

    // partition work
    input  logic       work_valid_i,
    input  part_work_t work_i,
    output logic       work_pop_o,
    output logic       block_start_o,
    output logic       block_child_o,
    output logic       issue_busy_o,

    // storage reads
    output logic           reg_rd_valid_o,
    output region_rd_req_t reg_rd_o,
    input  region_rows_t   reg_rd_data_i,
    output logic           src_rd_valid_o,
    output src_rd_req_t    src_rd_o,
    input  source_rows_t   src_rd_data_i,

    // lanes
    output logic        [NumLanes-1:0]            interp_valid_o,
    output interp_req_t [NumLanes-1:0]            interp_req_o,
    output logic        [NumLanes-1:0]            ring_we_o,
    output logic        [NumLanes-1:0][RingW-1:0] ring_slot_o,
    output block_pair_t [NumLanes-1:0]            ring_block_o,
    output block_ctx_t  [NumLanes-1:0]            ring_ctx_o
);

  localparam int unsigned ReadLatency = 2;
  localparam int unsigned LoadStages = ReadLatency + 2;
  localparam int unsigned CoarseW = AsmWinW + BlockSize;
  localparam int unsigned LastGroup = RegionGroups - 1;
  localparam int unsigned WinLimit = RegionSize - WinSize;
  localparam int unsigned QuadWinLimit = QuadRegionSize - WinSize;
  localparam int unsigned BlockWinLimit = BlockRegionSize - WinSize;
  localparam int unsigned BlockRowLimit = BlockRegionSize - PortRows;

  typedef struct packed {
    part_region_e          region;
    logic [RegionRowW-1:0] col;
    logic [RegionRowW-1:0] row;
    logic [2:0]            block_x;
    logic [2:0]            block_y;
    logic                  lane;
    lane_geom_t            geom;
    block_ctx_t            ctx;
  } block_t;

  typedef struct packed {
    logic [1:0]            group;
    logic [RegionRowW-1:0] col;
    logic [2:0]            block_x;
    logic                  lane;
    lane_geom_t            geom;
    block_ctx_t            ctx;
  } load_stage_t;

  // block issue
  logic                                                      block_valid_q;
  block_t                                                    block_q;
  block_t                                                    block_d;
  logic           [           1:0]                           group_q;
  logic           [ BlockIdxW-1:0]                           block_idx_q;
  logic           [ BlockIdxW-1:0]                           block_last;
  logic                                                      load_block;
  logic signed    [WinOriginW+1:0]                           origin_col;
  logic signed    [WinOriginW+1:0]                           origin_row;
  logic signed    [WinOriginW+1:0]                           origin_limit;
  logic                                                      lane_toggle_q;
  logic                                                      block_read;
  logic                                                      block_second;
  logic                                                      block_request;
  logic           [ BlockNumW-1:0]                           block_own;
  logic           [           1:0]                           block_level;
  logic                                                      work_child;
  logic           [           3:0]                           gap_q;
  logic signed    [WinOriginW+1:0]                           child_limit;

  // read requests and load pipeline
  logic                                                      reg_rd_valid_q;
  region_rd_req_t                                            reg_rd_q;
  logic                                                      src_rd_valid_q;
  src_rd_req_t                                               src_rd_q;
  logic           [  LoadStages:1]                           load_valid_q;
  load_stage_t                                               load_q         [1:LoadStages];
  logic           [  PortRows-1:0][CoarseW-1:0][SampleW-1:0] coarse_d;
  logic           [  PortRows-1:0][CoarseW-1:0][SampleW-1:0] coarse_q;
  logic           [  PortRows-1:0][AsmSrcW-1:0][SampleW-1:0] src_sel_d;
  logic           [  PortRows-1:0][AsmSrcW-1:0][SampleW-1:0] src_sel_q;
  wide_window_t                                              asm_win_q;
  logic           [ BlockSize-1:0][AsmSrcW-1:0][SampleW-1:0] asm_src_q;

  // transfer and lane feed
  logic                                                      xfer_q;
  logic                                                      xfer_lane_q;
  lane_geom_t                                                xfer_geom_q;
  block_ctx_t                                                xfer_ctx_q;
  lane_window_t   [  NumLanes-1:0]                           lane_win_q;
  logic           [NeighbourW-1:0]                           lane_last_q    [    NumLanes];
  logic                                                      lane_child_q   [    NumLanes];
  lane_geom_t                                                lane_geom_q    [    NumLanes];
  logic           [     RingW-1:0]                           lane_slot_q    [    NumLanes];
  logic           [     RingW-1:0]                           ring_ptr_q     [    NumLanes];
  logic                                                      lane_active_q  [    NumLanes];
  logic           [NeighbourW-1:0]                           lane_nb_q      [    NumLanes];
  logic           [  NumLanes-1:0]                           interp_valid_q;
  interp_req_t    [  NumLanes-1:0]                           interp_req_q;

  // ==========================================================================
  // Block geometry
  // ==========================================================================

  always_comb begin
    logic        [     1:0] level;
    logic        [     5:0] index;
    logic        [     2:0] block_x;
    logic        [     2:0] block_y;
    logic signed [DimW+1:0] remain_x;
    logic signed [DimW+1:0] remain_y;
    logic                   delta_x;
    logic                   delta_y;
    logic        [     2:0] local_x;
    logic        [     2:0] local_y;

    level = part_level(work_i.part);
    work_child = (work_i.step == ChildStep);
    index = '0;
    block_x = '0;
    block_y = '0;
    block_last = '0;
    case (level)
      2'd0: begin
        block_x    = block_idx_q[2:0];
        block_y    = block_idx_q[5:3];
        block_last = BlockIdxW'(63);
      end
      2'd1: begin
        index      = 6'(work_i.part - PartIdxW'(1));
        block_x    = {index[0], block_idx_q[1:0]};
        block_y    = {index[1], block_idx_q[3:2]};
        block_last = BlockIdxW'(15);
      end
      2'd2: begin
        index      = 6'(work_i.part - PartIdxW'(5));
        block_x    = {index[1:0], block_idx_q[0]};
        block_y    = {index[3:2], block_idx_q[1]};
        block_last = BlockIdxW'(3);
      end
      default: begin
        index      = 6'(work_i.part - PartIdxW'(21));
        block_x    = index[2:0];
        block_y    = index[5:3];
        block_last = '0;
      end
    endcase

    // children's pass: one row of blocks of the other child at a time
    if (work_child) begin
      if (level == 2'd1) begin
        index      = 6'(work_i.part - PartIdxW'(1));
        block_x    = {index[0], 2'b00};
        block_y    = {index[1], block_idx_q[1:0]};
        block_last = BlockIdxW'(3);
      end else begin
        index      = 6'(work_i.part - PartIdxW'(5));
        block_x    = {index[1:0], 1'b0};
        block_y    = {index[3:2], block_idx_q[0]};
        block_last = BlockIdxW'(1);
      end
    end

    // A quadrant or block region starts at its own quadrant or 16x16 block,
    // so a block is placed by its position inside that area there.
    case (work_i.region)
      PartRegionA: begin
        local_x      = block_x;
        local_y      = block_y;
        origin_limit = (WinOriginW + 2)'(WinLimit);
      end
      PartRegionB: begin
        local_x      = {1'b0, block_x[1:0]};
        local_y      = {1'b0, block_y[1:0]};
        origin_limit = (WinOriginW + 2)'(QuadWinLimit);
      end
      default: begin
        local_x      = {2'b00, block_x[0]};
        local_y      = {2'b00, block_y[0]};
        origin_limit = (WinOriginW + 2)'(BlockWinLimit);
      end
    endcase

    // window origin in region coordinates, clamped to the last 16 columns
    origin_col = (WinOriginW + 2)'({local_x, 3'b000}) + (WinOriginW + 2)'(work_i.geom_x.base);
    origin_row = (WinOriginW + 2)'({local_y, 3'b000}) + (WinOriginW + 2)'(work_i.geom_y.base);
    delta_x = (origin_col > origin_limit) && !work_child;
    delta_y = (origin_row > origin_limit);

    block_d.region = work_i.region;
    block_d.col = delta_x ? RegionRowW'(origin_limit) : RegionRowW'(origin_col);
    block_d.row = delta_y ? RegionRowW'(origin_limit) : RegionRowW'(origin_row);
    block_d.block_x = block_x;
    block_d.block_y = block_y;
    block_d.lane = lane_toggle_q;

    // a clamped window starts one sample later, so every neighbour sits at 1
    block_d.geom.offset_x = work_i.geom_x.offset | {3{delta_x}};
    block_d.geom.offset_y = work_i.geom_y.offset | {3{delta_y}};
    block_d.geom.phase_x = work_i.geom_x.phase;
    block_d.geom.phase_y = work_i.geom_y.phase;

    // in-frame extent of the source block, or of the row in the children's
    // pass, which the transfer splits between the lanes
    remain_x = remain_x_i - (DimW + 2)'({block_x, 3'b000});
    remain_y = remain_y_i - (DimW + 2)'({block_y, 3'b000});
    block_d.ctx.cols = (remain_x <= 0) ? '0 : (remain_x >= 8) ? ExtentW'(8) : ExtentW'(remain_x);
    block_d.ctx.rows = (remain_y <= 0) ? '0 : (remain_y >= 8) ? ExtentW'(8) : ExtentW'(remain_y);
    if (work_child) begin
      block_d.ctx.cols = (remain_x <= 0) ? '0
                       : (remain_x >= 32) ? ExtentW'(32) : ExtentW'(remain_x);
    end

    block_d.ctx.part = work_i.part;
    block_d.ctx.step = work_i.step;
    block_d.ctx.region = work_i.region;
    block_d.ctx.best = work_i.best;
    block_d.ctx.first_share = (block_idx_q < BlockIdxW'(2));
    block_d.ctx.last_block = (block_idx_q == block_last);
    block_d.ctx.shared = (level != 2'd3);
    block_d.ctx.child = work_child;
    block_d.ctx.wide = (level == 2'd1);
    block_d.ctx.rect = work_i.rect;
    if (work_child) begin
      block_d.ctx.first_share = (block_idx_q == '0);
      block_d.ctx.shared      = 1'b1;
    end

    // half of the partition that holds the block
    case (level)
      2'd0: begin
        block_d.ctx.bottom = block_idx_q[5];
        block_d.ctx.right  = block_idx_q[2];
      end
      2'd1: begin
        block_d.ctx.bottom = block_idx_q[3];
        block_d.ctx.right  = block_idx_q[1];
      end
      default: begin
        block_d.ctx.bottom = block_idx_q[1];
        block_d.ctx.right  = block_idx_q[0];
      end
    endcase
  end

  // ==========================================================================
  // Block issue
  // ==========================================================================

  // A children's row goes to both lanes, so it waits until the lane of the
  // last square block has sent its eight neighbours.
  assign load_block    = work_valid_i && !abort_i
                      && (!block_valid_q || (group_q == 2'(LastGroup)))
                      && (!work_child || (gap_q == '0));
  assign work_pop_o = load_block && (block_idx_q == block_last);
  assign block_start_o = load_block;
  assign block_child_o = work_child;
  assign issue_busy_o = block_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (load_block && !work_child) begin
      gap_q <= 4'd7;
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q <= 1'b0;
      group_q       <= '0;
      block_idx_q   <= '0;
      lane_toggle_q <= 1'b0;
    end else begin
      if (load_block) begin
        block_valid_q <= 1'b1;
        group_q       <= '0;
        block_idx_q   <= work_pop_o ? '0 : block_idx_q + 1'b1;
        lane_toggle_q <= !lane_toggle_q;
      end else if (block_valid_q) begin
        group_q       <= group_q + 1'b1;
        block_valid_q <= (group_q != 2'(LastGroup));
      end
      if (abort_i) begin
        block_idx_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_block) begin
      block_q <= block_d;
    end
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================

  // region B of the quadrant that holds a block
  function automatic region_sel_e quad_region(logic [2:0] block_x, logic [2:0] block_y);
    logic [1:0] quad;
    quad = {block_y[2], block_x[2]};
    case (quad)
      2'd0:    return RegionB0;
      2'd1:    return RegionB1;
      2'd2:    return RegionB2;
      default: return RegionB3;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rd_valid_q <= 1'b0;
      src_rd_valid_q <= 1'b0;
    end else begin
      reg_rd_valid_q <= block_valid_q;
      src_rd_valid_q <= block_valid_q && (group_q < 2'(SourceGroups));
    end
  end

  always_ff @(posedge clk_i) begin
    reg_rd_q.slot   <= region_slot_i;
    reg_rd_q.pair   <= 1'b0;
    reg_rd_q.second <= (block_q.region == PartRegionK1);
    reg_rd_q.block  <= '0;
    case (block_q.region)
      PartRegionA: reg_rd_q.region <= RegionA;
      PartRegionB: reg_rd_q.region <= quad_region(block_q.block_x, block_q.block_y);
      default: begin
        reg_rd_q.region <= RegionK;
        reg_rd_q.block  <= {block_q.block_y[2:1], block_q.block_x[2:1]};
      end
    endcase
    reg_rd_q.row  <= block_q.row + RegionRowW'({group_q, 2'b00});
    src_rd_q.slot <= src_slot_i;
    src_rd_q.row  <= {block_q.block_y, 3'b000} + 6'({group_q, 2'b00});
  end

  assign reg_rd_valid_o = reg_rd_valid_q;
  assign reg_rd_o       = reg_rd_q;
  assign src_rd_valid_o = src_rd_valid_q;
  assign src_rd_o       = src_rd_q;

  // ==========================================================================
  // Load pipeline
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= '0;
    end else begin
      load_valid_q <= {load_valid_q[LoadStages-1:1], block_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    load_q[1].group   <= group_q;
    load_q[1].col     <= block_q.col;
    load_q[1].block_x <= block_q.block_x;
    load_q[1].lane    <= block_q.lane;
    load_q[1].geom    <= block_q.geom;
    load_q[1].ctx     <= block_q.ctx;
    for (int s = 2; s <= LoadStages; s++) begin
      load_q[s].group   <= load_q[s-1].group;
      load_q[s].col     <= load_q[s-1].col;
      load_q[s].block_x <= load_q[s-1].block_x;
      load_q[s].lane    <= load_q[s-1].lane;
      load_q[s].geom    <= load_q[s-1].geom;
      load_q[s].ctx     <= load_q[s-1].ctx;
    end
  end

  // coarse column select by groups of eight, then the fine shift
  always_comb begin
    logic [3:0] coarse;
    coarse = load_q[ReadLatency+1].col[RegionRowW-1:3];
    for (int r = 0; r < PortRows; r++) begin
      for (int c = 0; c < CoarseW; c++) begin
        int unsigned source_col;
        source_col = 8 * int'(coarse) + c;
        coarse_d[r][c] = (source_col < RegionSize) ? reg_rd_data_i[r][source_col] : '0;
      end
      for (int c = 0; c < AsmSrcW; c++) begin
        int unsigned source_col;
        source_col = 8 * int'(load_q[ReadLatency+1].block_x) + c;
        src_sel_d[r][c] = (source_col < SbSize) ? src_rd_data_i[r][source_col] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    coarse_q  <= coarse_d;
    src_sel_q <= src_sel_d;
  end

  always_ff @(posedge clk_i) begin
    if (load_valid_q[LoadStages]) begin
      for (int r = 0; r < PortRows; r++) begin
        asm_win_q[4*int'(load_q[LoadStages].group)+r] <=
            coarse_q[r][int'(load_q[LoadStages].col[2:0])+:AsmWinW];
      end
      if (load_q[LoadStages].group < 2'(SourceGroups)) begin
        for (int r = 0; r < PortRows; r++) begin
          asm_src_q[4*int'(load_q[LoadStages].group[0])+r] <= src_sel_q[r];
        end
      end
    end
  end

  // ==========================================================================
  // Transfer to a lane
  // ==========================================================================

  // The next block overwrites the assembly registers on the same edge as the
  // transfer, so the transfer must follow the last group by exactly one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_q <= 1'b0;
    end else begin
      xfer_q <= load_valid_q[LoadStages] && (load_q[LoadStages].group == 2'(LastGroup));
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_valid_q[LoadStages] && (load_q[LoadStages].group == 2'(LastGroup))) begin
      xfer_lane_q <= load_q[LoadStages].lane;
      xfer_geom_q <= load_q[LoadStages].geom;
      xfer_ctx_q  <= load_q[LoadStages].ctx;
    end
  end

  // A children's row goes to both lanes, each with its own two blocks, or
  // one block when the other child is a 16x16.
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    logic                    xfer_here;
    logic signed [      1:0] dx;
    logic signed [      1:0] dy;
    logic        [      3:0] offset_x;
    logic                    offset_y;
    logic        [      4:0] first_col;
    logic        [ExtentW:0] lane_cols;
    block_ctx_t              lane_ctx;
    interp_req_t             req_d;

    assign xfer_here = xfer_q && (xfer_ctx_q.child || (xfer_lane_q == 1'(l)));
    assign first_col = !xfer_ctx_q.child ? 5'd0 : xfer_ctx_q.wide ? 5'(16 * l) : 5'(8 * l);
    assign lane_cols = (ExtentW + 1)'(xfer_ctx_q.cols) - (ExtentW + 1)'(first_col);

    always_comb begin
      lane_ctx = xfer_ctx_q;
      if (xfer_ctx_q.child) begin
        lane_ctx.cols       = lane_cols[ExtentW] ? '0
                            : (lane_cols >= 16) ? ExtentW'(16) : ExtentW'(lane_cols);
        lane_ctx.last_block = xfer_ctx_q.last_block && (l == NumLanes - 1);
      end
    end

    // lane sources and windows start at column 0, 8 or 16
    always_comb begin
      for (int r = 0; r < BlockSize; r++) begin
        case (first_col)
          5'd8:    ring_block_o[l][r] = asm_src_q[r][8+:PairSrcW];
          5'd16:   ring_block_o[l][r] = asm_src_q[r][16+:PairSrcW];
          default: ring_block_o[l][r] = asm_src_q[r][0+:PairSrcW];
        endcase
      end
    end

    assign ring_we_o[l]   = xfer_here;
    assign ring_ctx_o[l]  = lane_ctx;
    assign ring_slot_o[l] = ring_ptr_q[l];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_active_q[l] <= 1'b0;
        lane_nb_q[l]     <= '0;
        ring_ptr_q[l]    <= '0;
      end else begin
        if (xfer_here) begin
          lane_active_q[l] <= 1'b1;
          lane_nb_q[l]     <= '0;
          ring_ptr_q[l]    <= ring_ptr_q[l] + 1'b1;
        end else if (lane_active_q[l]) begin
          lane_nb_q[l]     <= lane_nb_q[l] + 1'b1;
          lane_active_q[l] <= (lane_nb_q[l] != lane_last_q[l]);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (xfer_here) begin
        for (int r = 0; r < WinSize; r++) begin
          case (first_col)
            5'd8:    lane_win_q[l][r] <= asm_win_q[r][8+:LaneWinW];
            5'd16:   lane_win_q[l][r] <= asm_win_q[r][16+:LaneWinW];
            default: lane_win_q[l][r] <= asm_win_q[r][0+:LaneWinW];
          endcase
        end
        lane_geom_q[l] <= xfer_geom_q;
        lane_slot_q[l] <= ring_ptr_q[l];
        lane_child_q[l] <= xfer_ctx_q.child;
        lane_last_q[l]  <= !xfer_ctx_q.child ? NeighbourW'(NumNeighbours - 1)
                         : xfer_ctx_q.wide ? NeighbourW'(1) : NeighbourW'(0);
      end
    end

    // neighbour window and phases
    always_comb begin
      dx       = neighbour_dx(lane_nb_q[l]);
      dy       = neighbour_dy(lane_nb_q[l]);
      offset_x = 4'(lane_geom_q[l].offset_x[int'(dx)+1]);
      offset_y = lane_geom_q[l].offset_y[int'(dy)+1];
      if (lane_child_q[l]) begin
        offset_x = {lane_nb_q[l][0], 3'b000};
      end
      for (int r = 0; r < InterpWin; r++) begin
        case (offset_x)
          4'd1:    req_d.window[r] = lane_win_q[l][r+int'(offset_y)][1+:InterpWin];
          4'd8:    req_d.window[r] = lane_win_q[l][r+int'(offset_y)][8+:InterpWin];
          default: req_d.window[r] = lane_win_q[l][r+int'(offset_y)][0+:InterpWin];
        endcase
      end
      req_d.phase_x = lane_geom_q[l].phase_x[int'(dx)+1];
      req_d.phase_y = lane_geom_q[l].phase_y[int'(dy)+1];
      req_d.family  = family_i;
      req_d.bd10    = bd10_i;
      req_d.tag     = InterpTagW'({lane_slot_q[l], lane_nb_q[l]});
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        interp_valid_q[l] <= 1'b0;
      end else begin
        interp_valid_q[l] <= lane_active_q[l];
      end
    end

    always_ff @(posedge clk_i) begin
      interp_req_q[l] <= req_d;
    end

    // a lane takes a new block only as its last neighbour goes out
    `MME_ASSERT(a_lane_free, xfer_here |-> !lane_active_q[l] || (lane_nb_q[l] == lane_last_q[l]),
                clk_i, rst_ni)
  end

  assign interp_valid_o = interp_valid_q;
  assign interp_req_o = interp_req_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // a partition vector within four pels of its centre keeps the window inside
  assign child_limit = (WinOriginW + 2)'((work_i.region == PartRegionA) ? RegionSize
                                                                         : QuadRegionSize)
                     - (WinOriginW + 2)'((part_level(
      work_i.part
  ) == 2'd1) ? 39 : 23);

  `MME_ASSERT(a_origin_x,
              load_block && !work_child |-> (origin_col >= 0) && (origin_col <= origin_limit + 1),
              clk_i, rst_ni)
  `MME_ASSERT(a_origin_child_x,
              load_block && work_child |-> (origin_col >= 0) && (origin_col <= child_limit), clk_i,
              rst_ni)
  `MME_ASSERT(
      a_child_region,
      load_block && work_child |-> (work_i.region == PartRegionA) || (work_i.region == PartRegionB),
      clk_i, rst_ni)
  `MME_ASSERT(a_origin_y, load_block |-> (origin_row >= 0) && (origin_row <= origin_limit + 1),
              clk_i, rst_ni)
  `MME_ASSERT(a_work_known, work_valid_i |-> !$isunknown(work_i.part), clk_i, rst_ni)

  // The block of a block region read is checked against the partition index,
  // because the request takes it from the 8x8 block position instead.
  assign block_read = block_valid_q
                   && ((block_q.region == PartRegionK0) || (block_q.region == PartRegionK1));
  assign block_second = (block_q.region == PartRegionK1);
  assign block_own = part_block(block_q.ctx.part);
  assign block_level = part_level(block_q.ctx.part);
  assign block_request = reg_rd_valid_q && (reg_rd_q.region == RegionK);

  `MME_ASSERT(a_block_read_own,
              block_read |=> (reg_rd_q.region == RegionK) && (reg_rd_q.block == $past(block_own)),
              clk_i, rst_ni)
  `MME_ASSERT(a_block_read_second, block_read |=> (reg_rd_q.second == $past(block_second)), clk_i,
              rst_ni)
  `MME_ASSERT(a_block_read_row, block_request |-> (reg_rd_q.row <= RegionRowW'(BlockRowLimit)),
              clk_i, rst_ni)
  `MME_ASSERT(a_block_read_level, block_read |-> (block_level >= 2'd2), clk_i, rst_ni)

endmodule
