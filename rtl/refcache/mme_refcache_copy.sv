// ============================================================================
// mme_refcache_copy.sv : region copy from a partition to a slot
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
    output logic                       copy_done_o,
    output logic      [PartitionW-1:0] done_part_o,

    output logic      rd_valid_o,
    output part_rd_t  rd_o,
    input  logic      rd_grant_i,
    input  read_row_t rd_data_i,

    output logic                         wr_valid_o,
    output logic                         wr_slot_o,
    output region_sel_e                  wr_region_o,
    output logic        [RegionRowW-1:0] wr_row_o,
    output read_row_t                    wr_data_o
);

  localparam int unsigned RegionMargin = 8;
  localparam int unsigned NumRegions = NumQuads + 1;
  localparam int unsigned QuadOffset = SbSize / 2;

  // ==========================================================================
  // Request: region A, then B0 to B3
  // ==========================================================================

  logic                         busy_q;
  logic                         reading_q;
  logic        [PartitionW-1:0] part_q;
  logic                         slot_q;
  logic        [  LastColW-1:0] last_col_q;
  logic        [  LastRowW-1:0] last_row_q;
  coord_t                       base_row_q;
  coord_t      [NumRegions-1:1] next_x_q;
  coord_t      [NumRegions-1:1] next_y_q;
  region_sel_e                  region_q;
  logic        [RegionRowW-1:0] row_q;
  coord_t                       row_x_q;
  coord_t                       row_y_q;

  coord_t                       sb_col;
  coord_t                       sb_row;
  coord_t      [NumRegions-1:0] origin_x;
  coord_t      [NumRegions-1:0] origin_y;
  logic                         read_go;
  logic                         region_last_row;
  logic                         last_read;

  assign sb_col = coord_t'({copy_req_i.sb_x, 6'b0}) - coord_t'(RegionMargin);
  assign sb_row = coord_t'({copy_req_i.sb_y, 6'b0}) - coord_t'(RegionMargin);
  assign read_go = reading_q && rd_grant_i;
  assign last_read = read_go && (region_q == RegionB3) && region_last_row;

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

  assign copy_req_ready_o = !busy_q;

  // The origins of B0 to B3 shift down one place at each region change, so
  // the read address always comes straight from a register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      reading_q  <= 1'b0;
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
    end else begin
      if (copy_req_valid_i && copy_req_ready_o) begin
        busy_q     <= 1'b1;
        reading_q  <= 1'b1;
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
      end else if (read_go) begin
        if (region_last_row) begin
          region_q  <= region_sel_e'(region_q + 3'd1);
          row_q     <= '0;
          row_x_q   <= next_x_q[1];
          row_y_q   <= next_y_q[1];
          next_x_q  <= {next_x_q[NumRegions-1], next_x_q[NumRegions-1:2]};
          next_y_q  <= {next_y_q[NumRegions-1], next_y_q[NumRegions-1:2]};
          reading_q <= (region_q != RegionB3);
        end else begin
          row_q   <= row_q + RegionRowW'(1);
          row_y_q <= row_y_q + coord_t'(1);
        end
      end
      if (copy_done_o) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign rd_valid_o     = reading_q;
  assign rd_o.partition = part_q;
  assign rd_o.x         = row_x_q;
  assign rd_o.y         = row_y_q;
  assign rd_o.narrow    = (region_q != RegionA);
  assign rd_o.last_col  = last_col_q;
  assign rd_o.last_row  = last_row_q;
  assign rd_o.base_row  = base_row_q;

  // ==========================================================================
  // Write two cycles after each granted read
  // ==========================================================================

  logic        [1:0]                 pend_valid_q;
  region_sel_e [1:0]                 pend_region_q;
  logic        [1:0][RegionRowW-1:0] pend_row_q;
  logic        [1:0]                 pend_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q  <= '0;
      pend_region_q <= {RegionA, RegionA};
      pend_row_q    <= '0;
      pend_last_q   <= '0;
      copy_done_o   <= 1'b0;
      done_part_o   <= '0;
    end else begin
      pend_valid_q  <= {pend_valid_q[0], read_go};
      pend_region_q <= {pend_region_q[0], region_q};
      pend_row_q    <= {pend_row_q[0], row_q};
      pend_last_q   <= {pend_last_q[0], last_read};
      copy_done_o   <= pend_valid_q[1] && pend_last_q[1];
      done_part_o   <= part_q;
    end
  end

  assign wr_valid_o  = pend_valid_q[1];
  assign wr_slot_o   = slot_q;
  assign wr_region_o = pend_region_q[1];
  assign wr_row_o    = pend_row_q[1];
  assign wr_data_o   = rd_data_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_done_once, !(copy_done_o && (pend_valid_q != '0)), clk_i, rst_ni)
  `MME_ASSERT(a_region_legal, !reading_q || (region_q <= RegionB3), clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_copy_req, copy_req_valid_i, copy_req_ready_o, copy_req_i, clk_i, rst_ni)

endmodule
