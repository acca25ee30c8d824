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

    output logic                       wr_valid_o,
    output logic                       wr_slot_o,
    output logic                       wr_region_o,
    output logic      [RegionRowW-1:0] wr_row_o,
    output read_row_t                  wr_data_o
);

  localparam int unsigned RegionMargin = 8;

  // ==========================================================================
  // Request
  // ==========================================================================

  logic                    busy_q;
  logic                    reading_q;
  logic   [PartitionW-1:0] part_q;
  logic                    slot_q;
  logic   [  LastColW-1:0] last_col_q;
  logic   [  LastRowW-1:0] last_row_q;
  coord_t                  base_row_q;
  coord_t [           1:0] x_first_q;
  coord_t                  y_second_q;
  logic                    region_q;
  logic   [RegionRowW-1:0] row_q;
  coord_t                  row_y_q;

  coord_t                  sb_col;
  coord_t                  sb_row;
  logic                    read_go;
  logic                    last_read;

  assign sb_col    = coord_t'({copy_req_i.sb_x, 6'b0}) - coord_t'(RegionMargin);
  assign sb_row    = coord_t'({copy_req_i.sb_y, 6'b0}) - coord_t'(RegionMargin);
  assign read_go   = reading_q && rd_grant_i;
  assign last_read = read_go && region_q && (row_q == RegionRowW'(RegionSize - 1));

  assign copy_req_ready_o = !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      reading_q  <= 1'b0;
      part_q     <= '0;
      slot_q     <= 1'b0;
      last_col_q <= '0;
      last_row_q <= '0;
      base_row_q <= '0;
      x_first_q  <= '0;
      y_second_q <= '0;
      region_q   <= 1'b0;
      row_q      <= '0;
      row_y_q    <= '0;
    end else begin
      if (copy_req_valid_i && copy_req_ready_o) begin
        busy_q       <= 1'b1;
        reading_q    <= 1'b1;
        part_q       <= copy_req_i.partition;
        slot_q       <= copy_req_i.slot;
        last_col_q   <= LastColW'(copy_req_i.width - DimW'(1));
        last_row_q   <= LastRowW'(copy_req_i.height - DimW'(1));
        base_row_q   <= window_base(copy_req_i.sb_y);
        x_first_q[0] <= sb_col + coord_t'(copy_req_i.center_a.x);
        x_first_q[1] <= sb_col + coord_t'(copy_req_i.center_b.x);
        y_second_q   <= sb_row + coord_t'(copy_req_i.center_b.y);
        row_y_q      <= sb_row + coord_t'(copy_req_i.center_a.y);
        region_q     <= 1'b0;
        row_q        <= '0;
      end else if (read_go) begin
        if (row_q == RegionRowW'(RegionSize - 1)) begin
          region_q  <= 1'b1;
          row_q     <= '0;
          row_y_q   <= y_second_q;
          reading_q <= !region_q;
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
  assign rd_o.x         = x_first_q[region_q];
  assign rd_o.y         = row_y_q;
  assign rd_o.last_col  = last_col_q;
  assign rd_o.last_row  = last_row_q;
  assign rd_o.base_row  = base_row_q;

  // ==========================================================================
  // Write two cycles after each granted read
  // ==========================================================================

  logic [1:0]                 pend_valid_q;
  logic [1:0]                 pend_region_q;
  logic [1:0][RegionRowW-1:0] pend_row_q;
  logic [1:0]                 pend_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q  <= '0;
      pend_region_q <= '0;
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
  `MME_ASSERT_HANDSHAKE(a_copy_req, copy_req_valid_i, copy_req_ready_o, copy_req_i, clk_i, rst_ni)

endmodule
