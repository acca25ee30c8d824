// ============================================================================
// mme_frac_pkg.sv : fractional search local types
// ============================================================================

package mme_frac_pkg;

  import mme_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned StepW = 2;
  localparam int unsigned NumNeighbours = 8;
  localparam int unsigned NeighbourW = 3;
  localparam int unsigned CostSumW = CostEntryW + 1;
  localparam int unsigned WeightedW = LambdaW + CostSumW - 8;
  localparam int unsigned BlockSadW = 16;
  localparam int unsigned WinSize = 16;
  localparam int unsigned WinOriginW = 8;
  localparam int unsigned BlockIdxW = 6;
  localparam int unsigned ExtentW = 6;
  localparam int unsigned RegionGroups = WinSize / PortRows;
  localparam int unsigned SourceGroups = BlockSize / PortRows;

  // rectangles, kept as the four halves of their parent square
  localparam int unsigned NumParents = 21;
  localparam int unsigned ParentW = 5;
  localparam int unsigned NumHalves = 4;
  localparam int unsigned NumPairs = 40;
  localparam int unsigned RectW = 5;

  // step number of the children's pass, after the squares' last step
  localparam logic [1:0] ChildStep = 2'd3;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [WinSize-1:0][WinSize-1:0][SampleW-1:0] window16_t;
  typedef logic [PortRows-1:0][WinSize-1:0][SampleW-1:0] window_rows_t;
  typedef logic [PortRows-1:0][BlockSize-1:0][SampleW-1:0] block_rows_t;

  // The children's pass loads a row of up to four blocks at once and gives
  // each lane two of them, so these hold more columns than a square needs.
  localparam int unsigned AsmWinW = 40;
  localparam int unsigned LaneWinW = 24;
  localparam int unsigned AsmSrcW = 32;
  localparam int unsigned PairSrcW = 2 * BlockSize;

  typedef logic [WinSize-1:0][AsmWinW-1:0][SampleW-1:0] wide_window_t;
  typedef logic [WinSize-1:0][LaneWinW-1:0][SampleW-1:0] lane_window_t;
  typedef logic [BlockSize-1:0][PairSrcW-1:0][SampleW-1:0] block_pair_t;

  // best vector of a partition with its cost terms
  typedef struct packed {
    mv_t                 mv;
    logic [SadW-1:0]     sad;
    logic [CostW-1:0]    jcost;
    logic [CostSumW-1:0] csum;
  } best_t;

  // one entry of the per-SB partition state RAM
  typedef struct packed {
    logic         valid;
    part_region_e region;
    best_t        best;
  } part_state_t;

  typedef enum logic [1:0] {
    HalfTop    = 2'd0,
    HalfBottom = 2'd1,
    HalfLeft   = 2'd2,
    HalfRight  = 2'd3
  } half_e;

  // the four rectangles of one parent, indexed by half_e
  typedef part_state_t [NumHalves-1:0] rect_word_t;

  typedef struct packed {
    logic [ParentW-1:0] parent;
    half_e              half;
  } rect_slot_t;

  // window placement along one axis for one partition and step
  typedef struct packed {
    logic signed [WinOriginW-1:0] base;
    logic [2:0]                   offset;
    logic [2:0][2:0]              phase;
  } axis_geom_t;

  // partition work item from the walker to the block issuer
  // A children's pass item names the other child in part and carries the
  // child's final entry in best.
  typedef struct packed {
    logic [PartIdxW-1:0] part;
    logic [StepW-1:0]    step;
    logic [RectW-1:0]    rect;
    part_region_e        region;
    best_t               best;
    axis_geom_t          geom_x;
    axis_geom_t          geom_y;
  } part_work_t;

  // block context kept until the lane results return
  typedef struct packed {
    logic [PartIdxW-1:0] part;
    logic [StepW-1:0]    step;
    part_region_e        region;
    best_t               best;
    logic                first_share;
    logic                last_block;
    logic                shared;
    logic                bottom;
    logic                right;
    logic                child;
    logic                wide;
    logic [RectW-1:0]    rect;
    logic [ExtentW-1:0]  cols;
    logic [ExtentW-1:0]  rows;
  } block_ctx_t;

  // lane geometry of one block
  typedef struct packed {
    logic [2:0]      offset_x;
    logic [2:0]      offset_y;
    logic [2:0][2:0] phase_x;
    logic [2:0][2:0] phase_y;
  } lane_geom_t;

  // accumulated SAD of one partition and neighbour
  typedef struct packed {
    logic [NeighbourW-1:0] neighbour;
    logic [SadW-1:0]       sad;
    logic [SadW-1:0]       sad_top;
    logic [SadW-1:0]       sad_left;
    block_ctx_t            ctx;
  } part_sad_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // neighbour n as (dx, dy) in {-1, 0, 1}, raster order without the centre
  function automatic logic signed [1:0] neighbour_dx(logic [NeighbourW-1:0] n);
    case (n)
      3'd0, 3'd3, 3'd5: return -2'sd1;
      3'd1, 3'd6:       return 2'sd0;
      default:          return 2'sd1;
    endcase
  endfunction

  function automatic logic signed [1:0] neighbour_dy(logic [NeighbourW-1:0] n);
    case (n)
      3'd0, 3'd1, 3'd2: return -2'sd1;
      3'd3, 3'd4:       return 2'sd0;
      default:          return 2'sd1;
    endcase
  endfunction

  // step size in eighth pel: 4, 2, 1
  function automatic logic [2:0] step_size(logic [StepW-1:0] step);
    return 3'(3'd4 >> step);
  endfunction

  // one vector component moved by d steps, d in {-1, 0, 1}
  function automatic logic signed [MvW-1:0] move(logic signed [MvW-1:0] component,
                                                 logic signed [1:0] d, logic [StepW-1:0] step);
    logic signed [MvW-1:0] size;
    size = MvW'(step_size(step));
    if (d == 2'sd0) return component;
    if (d < 2'sd0) return component - size;
    return component + size;
  endfunction

  // a before b in the search order: J, then C, then vy, then vx. The SAD
  // enters through J alone, so its own field is not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic better(best_t a, best_t b);
    if (a.jcost != b.jcost) return a.jcost < b.jcost;
    if (a.csum != b.csum) return a.csum < b.csum;
    if (a.mv.y != b.mv.y) return a.mv.y < b.mv.y;
    return a.mv.x < b.mv.x;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // level of partition p: 0 for 64x64 up to 3 for 8x8
  function automatic logic [1:0] part_level(logic [PartIdxW-1:0] part);
    if (part == '0) return 2'd0;
    if (part < PartIdxW'(5)) return 2'd1;
    if (part < PartIdxW'(21)) return 2'd2;
    return 2'd3;
  endfunction

  // quadrant of partition p as {row, column}, 0 for the 64x64
  function automatic logic [1:0] part_quadrant(logic [PartIdxW-1:0] part);
    logic [1:0] level;
    logic [5:0] index;
    level = part_level(part);
    index = '0;
    case (level)
      2'd1: index = 6'(part - PartIdxW'(1));
      2'd2: index = 6'(part - PartIdxW'(5));
      2'd3: index = 6'(part - PartIdxW'(21));
      default: ;
    endcase
    case (level)
      2'd1:    return index[1:0];
      2'd2:    return {index[3], index[1]};
      2'd3:    return {index[5], index[2]};
      default: return 2'd0;
    endcase
  endfunction

  // 16x16 block k = 4 by + bx that holds a 16x16 or 8x8 partition, 0 above
  function automatic logic [BlockNumW-1:0] part_block(logic [PartIdxW-1:0] part);
    logic [5:0] index;
    case (part_level(
        part
    ))
      2'd2: return BlockNumW'(part - PartIdxW'(5));
      2'd3: begin
        index = 6'(part - PartIdxW'(21));
        return {index[5:4], index[2:1]};
      end
      default: return '0;
    endcase
  endfunction

  // children of pair n, rectangle 85 + (n >> 1): the child whose vector is
  // taken (n & 1) and the other child, whose blocks are evaluated
  function automatic logic [PartIdxW-1:0] pair_child(logic [5:0] pair, logic other);
    logic [4:0] rect;
    logic       c;
    logic [2:0] q;
    rect = pair[5:1];
    c    = pair[0] ^ other;
    q    = 3'(rect - 5'd4);
    if (rect == 5'd0) return PartIdxW'(1) + PartIdxW'(c);
    if (rect == 5'd1) return PartIdxW'(3) + PartIdxW'(c);
    if (rect == 5'd2) return PartIdxW'(1) + PartIdxW'({c, 1'b0});
    if (rect == 5'd3) return PartIdxW'(2) + PartIdxW'({c, 1'b0});
    // 32x16: block row q >> 1, block column 2 (q & 1) + c
    if (rect < 5'd12) return PartIdxW'(5) + PartIdxW'({q[2:1], q[0], c});
    // 16x32: block column q & 3, block row 2 (q >> 2) + c
    q = 3'(rect - 5'd12);
    return PartIdxW'(5) + PartIdxW'({q[2], c, q[1:0]});
  endfunction

  // parent and half of rectangle p, p = 85 to 168
  function automatic rect_slot_t rect_slot(logic [PartIdxRectW-1:0] part);
    rect_slot_t slot;
    logic [5:0] q;
    slot = '0;
    if (part < PartIdxRectW'(87)) begin
      q           = 6'(part - PartIdxRectW'(85));
      slot.parent = '0;
      slot.half   = q[0] ? HalfBottom : HalfTop;
    end else if (part < PartIdxRectW'(89)) begin
      q           = 6'(part - PartIdxRectW'(87));
      slot.parent = '0;
      slot.half   = q[0] ? HalfRight : HalfLeft;
    end else if (part < PartIdxRectW'(97)) begin
      q           = 6'(part - PartIdxRectW'(89));
      slot.parent = ParentW'(1) + ParentW'({q[2], q[0]});
      slot.half   = q[1] ? HalfBottom : HalfTop;
    end else if (part < PartIdxRectW'(105)) begin
      q           = 6'(part - PartIdxRectW'(97));
      slot.parent = ParentW'(1) + ParentW'({q[2], q[1]});
      slot.half   = q[0] ? HalfRight : HalfLeft;
    end else if (part < PartIdxRectW'(137)) begin
      q           = 6'(part - PartIdxRectW'(105));
      slot.parent = ParentW'(5) + ParentW'({q[4:3], q[1:0]});
      slot.half   = q[2] ? HalfBottom : HalfTop;
    end else begin
      q           = 6'(part - PartIdxRectW'(137));
      slot.parent = ParentW'(5) + ParentW'({q[4:3], q[2:1]});
      slot.half   = q[0] ? HalfRight : HalfLeft;
    end
    return slot;
  endfunction

endpackage
