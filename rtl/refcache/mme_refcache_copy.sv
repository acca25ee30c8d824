// ============================================================================
// mme_refcache_copy.sv : region and block region copy into a slot
// ============================================================================

`include "mme_assert.svh"

module mme_refcache_copy
  import mme_pkg::*;
  import mme_refcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                       copy_req_valid_i,
    output logic                       copy_req_ready_o,
    input  copy_req_t                  copy_req_i,
    input  logic                       copy_abort_i,
    output logic                       copy_ab_done_o,
    output logic                       copy_block_done_o,
    output logic      [PartitionW-1:0] done_part_o,

    output logic      rd_valid_o,
    output part_rd_t  rd_o,
    input  logic      rd_grant_i,
    input  read_row_t rd_data_i,

    output logic                         wr_valid_o,
    output logic                         wr_slot_o,
    output region_sel_e                  wr_region_o,
    output logic        [RegionRowW-1:0] wr_row_o,
    output read_row_t                    wr_data_o,

    output logic                         block_wr_valid_o,
    output logic                         block_wr_slot_o,
    output logic        [           1:0] block_wr_bank_o,
    output logic        [BlockAddrW-1:0] block_wr_addr_o,
    output block_word_t                  block_wr_data_o
);

  localparam int unsigned RegionMargin = 8;
  localparam int unsigned NumRegions = NumQuads + 1;
  localparam int unsigned QuadOffset = SbSize / 2;

  typedef enum logic [1:0] {
    PhaseIdle   = 2'd0,
    PhaseRegion = 2'd1,
    PhaseBlock  = 2'd2,
    PhaseDrain  = 2'd3
  } phase_e;

  // block reads in the order center, block row, region row, block column
  typedef struct packed {
    logic                       second;
    logic [BlockRowW-1:0]       block_row;
    logic [BlockRegionRowW-1:0] row;
    logic [BlockColW-1:0]       block_col;
  } block_pos_t;

  typedef struct packed {
    logic                  valid;
    logic                  block;
    region_sel_e           region;
    logic [RegionRowW-1:0] row;
    block_pos_t            pos;
  } pend_t;

  function automatic block_pos_t next_pos(block_pos_t pos);
    block_pos_t result;
    result           = pos;
    result.block_col = pos.block_col + BlockColW'(1);
    if (pos.block_col == BlockColW'(BlockCols - 1)) begin
      if (pos.row == BlockRegionRowW'(BlockRegionSize - 1)) begin
        result.row       = '0;
        result.block_row = pos.block_row + BlockRowW'(1);
        if (pos.block_row == '1) begin
          result.second = !pos.second;
        end
      end else begin
        result.row = pos.row + BlockRegionRowW'(1);
      end
    end
    return result;
  endfunction

  function automatic logic last_pos(block_pos_t pos);
    return pos.second && (pos.block_row == '1) &&
        (pos.row == BlockRegionRowW'(BlockRegionSize - 1)) &&
        (pos.block_col == BlockColW'(BlockCols - 1));
  endfunction

  // ==========================================================================
  // Request: region A, then B0 to B3, then the block regions
  // ==========================================================================

  phase_e                          phase_q;
  logic           [PartitionW-1:0] part_q;
  logic                            slot_q;
  logic           [  LastColW-1:0] last_col_q;
  logic           [  LastRowW-1:0] last_row_q;
  coord_t                          base_row_q;
  coord_t         [NumRegions-1:1] next_x_q;
  coord_t         [NumRegions-1:1] next_y_q;
  region_sel_e                     region_q;
  logic           [RegionRowW-1:0] row_q;
  coord_t                          row_x_q;
  coord_t                          row_y_q;
  block_centers_t                  blocks_q;
  coord_t                          block_x_q;
  coord_t                          block_y_q;
  block_pos_t                      pos_q;
  block_pos_t                      pos_next_q;

  coord_t                          sb_col;
  coord_t                          sb_row;
  coord_t         [NumRegions-1:0] origin_x;
  coord_t         [NumRegions-1:0] origin_y;
  logic                            reading;
  logic                            stop;
  logic                            read_go;
  logic                            region_last_row;
  logic                            last_region_read;
  logic                            last_block_read;
  int_mv_t                         next_center;
  coord_t                          next_block_x;
  coord_t                          next_block_y;

  assign sb_col = coord_t'({copy_req_i.sb_x, 6'b0}) - coord_t'(RegionMargin);
  assign sb_row = coord_t'({copy_req_i.sb_y, 6'b0}) - coord_t'(RegionMargin);

  // An abort is taken only while reads remain, so a late one changes nothing.
  assign reading = (phase_q == PhaseRegion) || (phase_q == PhaseBlock);
  assign stop = reading && copy_abort_i;
  assign read_go = reading && !copy_abort_i && rd_grant_i;
  assign last_region_read = read_go && (phase_q == PhaseRegion) && (region_q == RegionB3) &&
                            region_last_row;
  assign last_block_read = read_go && (phase_q == PhaseBlock) && last_pos(pos_q);

  assign region_last_row = (region_q == RegionA) ? (row_q == RegionRowW'(RegionSize - 1)) :
                                                   (row_q == RegionRowW'(QuadRegionSize - 1));

  // region origins
  always_comb begin
    origin_x[0] = sb_col + coord_t'(copy_req_i.center_a.x);
    origin_y[0] = sb_row + coord_t'(copy_req_i.center_a.y);
    for (int quad = 0; quad < NumQuads; quad++) begin
      origin_x[quad+1] = sb_col + coord_t'(quad[0] ? QuadOffset : 0) +
          coord_t'(copy_req_i.center_b[quad].x);
      origin_y[quad+1] = sb_row + coord_t'(quad[1] ? QuadOffset : 0) +
          coord_t'(copy_req_i.center_b[quad].y);
    end
  end

  // address of the block read after the current one
  assign next_center = pos_next_q.second ? blocks_q.second[{pos_next_q.block_row,
                                                            pos_next_q.block_col}] :
                                           blocks_q.first[{pos_next_q.block_row,
                                                           pos_next_q.block_col}];
  assign next_block_x = block_x_q + coord_t'({pos_next_q.block_col, 4'b0}) +
      coord_t'(next_center.x);
  assign next_block_y = block_y_q + coord_t'({pos_next_q.block_row, 4'b0}) +
      coord_t'(next_center.y) + coord_t'(pos_next_q.row);

  assign copy_req_ready_o = (phase_q == PhaseIdle);

  // The origins of B0 to B3 shift down one place at each region change, and
  // the next block address is formed a read ahead, so the read address always
  // comes straight from a register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q    <= PhaseIdle;
      part_q     <= '0;
      slot_q     <= 1'b0;
      last_col_q <= '0;
      last_row_q <= '0;
      base_row_q <= '0;
      next_x_q   <= '0;
      next_y_q   <= '0;
      region_q   <= RegionA;
      row_q      <= '0;
      row_x_q    <= '0;
      row_y_q    <= '0;
      blocks_q   <= '0;
      block_x_q  <= '0;
      block_y_q  <= '0;
      pos_q      <= '0;
      pos_next_q <= '0;
    end else begin
      if (copy_req_valid_i && copy_req_ready_o) begin
        phase_q    <= PhaseRegion;
        part_q     <= copy_req_i.partition;
        slot_q     <= copy_req_i.slot;
        last_col_q <= LastColW'(copy_req_i.width - DimW'(1));
        last_row_q <= LastRowW'(copy_req_i.height - DimW'(1));
        base_row_q <= window_base(copy_req_i.sb_y);
        next_x_q   <= origin_x[NumRegions-1:1];
        next_y_q   <= origin_y[NumRegions-1:1];
        region_q   <= RegionA;
        row_q      <= '0;
        row_x_q    <= origin_x[0];
        row_y_q    <= origin_y[0];
        blocks_q   <= copy_req_i.blocks;
        block_x_q  <= coord_t'({copy_req_i.sb_x, 6'b0}) - coord_t'(BlockMargin);
        block_y_q  <= coord_t'({copy_req_i.sb_y, 6'b0}) - coord_t'(BlockMargin);
        pos_q      <= '0;
        pos_next_q <= '0;
      end else if (stop) begin
        phase_q <= PhaseDrain;
      end else if (read_go && (phase_q == PhaseRegion)) begin
        if (!region_last_row) begin
          row_q   <= row_q + RegionRowW'(1);
          row_y_q <= row_y_q + coord_t'(1);
        end else if (region_q == RegionB3) begin
          phase_q    <= PhaseBlock;
          row_x_q    <= next_block_x;
          row_y_q    <= next_block_y;
          pos_q      <= pos_next_q;
          pos_next_q <= next_pos(pos_next_q);
        end else begin
          region_q <= region_sel_e'(region_q + 3'd1);
          row_q    <= '0;
          row_x_q  <= next_x_q[1];
          row_y_q  <= next_y_q[1];
          next_x_q <= {next_x_q[NumRegions-1], next_x_q[NumRegions-1:2]};
          next_y_q <= {next_y_q[NumRegions-1], next_y_q[NumRegions-1:2]};
        end
      end else if (read_go) begin
        if (last_pos(pos_q)) begin
          phase_q <= PhaseDrain;
        end else begin
          row_x_q    <= next_block_x;
          row_y_q    <= next_block_y;
          pos_q      <= pos_next_q;
          pos_next_q <= next_pos(pos_next_q);
        end
      end
      if (copy_block_done_o) begin
        phase_q <= PhaseIdle;
      end
    end
  end

  assign rd_valid_o     = reading && !copy_abort_i;
  assign rd_o.partition = part_q;
  assign rd_o.x         = row_x_q;
  assign rd_o.y         = row_y_q;
  assign rd_o.last_col  = last_col_q;
  assign rd_o.last_row  = last_row_q;
  assign rd_o.base_row  = base_row_q;

  always_comb begin
    if (phase_q == PhaseBlock) begin
      rd_o.span = SpanBlock;
    end else if (region_q == RegionA) begin
      rd_o.span = SpanRegion;
    end else begin
      rd_o.span = SpanQuad;
    end
  end

  // ==========================================================================
  // Writes two cycles after each granted read, pulses one cycle later
  // ==========================================================================

  pend_t      [1:0] pend_q;
  logic       [1:0] end_ab_q;
  logic       [1:0] end_block_q;
  block_row_t [2:0] assembly_q;
  pend_t            pend_in;
  logic             end_ab;
  logic             end_block;

  assign pend_in.valid  = read_go;
  assign pend_in.block  = (phase_q == PhaseBlock);
  assign pend_in.region = region_q;
  assign pend_in.row    = row_q;
  assign pend_in.pos    = pos_q;

  // An abort in the copy of A and Bq ends both copies at once.
  assign end_ab    = last_region_read || (stop && (phase_q == PhaseRegion));
  assign end_block = last_block_read || stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q            <= '0;
      end_ab_q          <= '0;
      end_block_q       <= '0;
      copy_ab_done_o    <= 1'b0;
      copy_block_done_o <= 1'b0;
      done_part_o       <= '0;
    end else begin
      pend_q            <= {pend_q[0], pend_in};
      end_ab_q          <= {end_ab_q[0], end_ab};
      end_block_q       <= {end_block_q[0], end_block};
      copy_ab_done_o    <= end_ab_q[1];
      copy_block_done_o <= end_block_q[1];
      done_part_o       <= part_q;
    end
  end

  // the first three block columns of a word wait here for the fourth
  always_ff @(posedge clk_i) begin
    if (pend_q[1].valid && pend_q[1].block &&
        (pend_q[1].pos.block_col != BlockColW'(BlockCols - 1))) begin
      assembly_q[pend_q[1].pos.block_col] <= block_row_t'(rd_data_i[BlockRegionSize-1:0]);
    end
  end

  assign wr_valid_o = pend_q[1].valid && !pend_q[1].block;
  assign wr_slot_o = slot_q;
  assign wr_region_o = pend_q[1].region;
  assign wr_row_o = pend_q[1].row;
  assign wr_data_o = rd_data_i;

  assign block_wr_valid_o = pend_q[1].valid && pend_q[1].block &&
                            (pend_q[1].pos.block_col == BlockColW'(BlockCols - 1));
  assign block_wr_slot_o = slot_q;
  assign block_wr_bank_o = pend_q[1].pos.row[1:0];
  assign block_wr_addr_o = {
    pend_q[1].pos.second, pend_q[1].pos.block_row, pend_q[1].pos.row[BlockRegionRowW-1:2]
  };
  assign block_wr_data_o = {block_row_t'(rd_data_i[BlockRegionSize-1:0]), assembly_q};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic ab_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ab_sent_q <= 1'b0;
    end else if (copy_req_valid_i && copy_req_ready_o) begin
      ab_sent_q <= 1'b0;
    end else if (copy_ab_done_o) begin
      ab_sent_q <= 1'b1;
    end
  end

  `MME_ASSERT(a_ab_done_once, !copy_ab_done_o || (!ab_sent_q && (phase_q != PhaseIdle)), clk_i,
              rst_ni)
  `MME_ASSERT(a_block_done_once, !copy_block_done_o || (phase_q == PhaseDrain), clk_i, rst_ni)
  `MME_ASSERT(a_block_after_ab, !copy_block_done_o || ab_sent_q || copy_ab_done_o, clk_i, rst_ni)
  `MME_ASSERT(a_no_write_after_done, !(copy_block_done_o && (pend_q[0].valid || pend_q[1].valid)),
              clk_i, rst_ni)
  `MME_ASSERT(a_no_read_in_abort, !(copy_abort_i && read_go), clk_i, rst_ni)
  `MME_ASSERT(a_region_legal, (phase_q != PhaseRegion) || (region_q <= RegionB3), clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_copy_req, copy_req_valid_i, copy_req_ready_o, copy_req_i, clk_i, rst_ni)

endmodule
