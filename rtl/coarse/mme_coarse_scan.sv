// ============================================================================
// mme_coarse_scan.sv : averaged-plane scan with SB, quadrant and block ranking
// ============================================================================

`include "mme_assert.svh"

module mme_coarse_scan
  import mme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // one SB at a time
    input  logic                             start_i,
    input  logic                             start_buffer_i,
    input  logic           [SourceSlotW-1:0] start_slot_i,
    input  logic           [     SbColW-1:0] start_sb_x_i,
    input  logic           [     SbRowW-1:0] start_sb_y_i,
    input  logic           [       DimW-1:0] start_avg_width_i,
    input  logic           [       DimW-1:0] start_avg_height_i,
    input  logic           [            4:0] start_reach_x_i,
    input  logic           [            3:0] start_reach_y_i,
    output logic                             busy_o,
    output logic                             done_o,
    output int_mv_t                          best0_o,
    output int_mv_t                          best1_o,
    output quad_list_t                       quads_o,
    output block_centers_t                   blocks_o,

    // averaged source SB
    output logic        avg_rd_valid_o,
    output avg_rd_req_t avg_rd_o,
    input  avg_row_t    avg_rd_data_i,

    // window rows
    output logic                     win_rd_o,
    output logic [ 5:0]              win_rd_address_o,
    input  logic [47:0][SampleW-1:0] win_rd_data_i
);

  localparam int unsigned WinCols = 48;
  localparam int unsigned WinRows = 32;
  localparam int unsigned Block = 16;
  localparam int unsigned LaneSumW = SampleW + 2;
  localparam int unsigned PairSumW = SampleW + 4;
  localparam int unsigned QuadSumW = SampleW + 6;
  localparam int unsigned BlockSumW = SampleW + 4;
  localparam int unsigned CsadW = SampleW + 8;
  localparam int unsigned Pairs = Block / 2;
  localparam int unsigned LaneGroups = Block / 4;
  localparam int unsigned TreeDepth = 5;

  typedef enum logic [2:0] {
    ScanIdle,
    ScanSource,
    ScanRun,
    ScanFlush,
    ScanDone
  } scan_state_e;

  typedef logic [WinCols-1:0][SampleW-1:0] win_row_t;

  // ==========================================================================
  // Job geometry
  // ==========================================================================

  scan_state_e                   state_q;
  logic                          buffer_q;
  logic        [SourceSlotW-1:0] slot_q;
  logic        [     SbColW-1:0] sb_x_q;
  logic        [     SbRowW-1:0] sb_y_q;
  logic        [       DimW-1:0] avg_width_q;
  logic        [       DimW-1:0] avg_height_q;
  logic        [            4:0] reach_x_q;
  logic        [            3:0] reach_y_q;

  // in-plane window span, window column c is plane column 16 sx - 16 + c
  logic        [            5:0] col_low;
  logic        [            5:0] col_high;
  logic        [            4:0] row_low;
  logic        [            4:0] row_high;
  logic        [       DimW-1:0] col_high_plane;
  logic        [       DimW-1:0] row_high_plane;

  assign col_low = (sb_x_q == '0) ? 6'd16 : 6'd0;
  assign col_high_plane = avg_width_q + DimW'(15) - DimW'({sb_x_q, 4'd0});
  assign col_high = (col_high_plane > DimW'(WinCols - 1)) ? 6'(WinCols - 1) : 6'(col_high_plane);
  assign row_low = (sb_y_q == '0) ? 5'd8 : 5'd0;
  assign row_high_plane = avg_height_q + DimW'(7) - DimW'({sb_y_q, 4'd0});
  assign row_high = (row_high_plane > DimW'(WinRows - 1)) ? 5'(WinRows - 1) : 5'(row_high_plane);

  // ==========================================================================
  // Averaged source SB
  // ==========================================================================

  logic [4:0] source_row_q;
  logic source_read_q;
  logic [3:0] source_read_row_q;
  logic [Block-1:0] source_load_q;
  logic [Block-1:0] source_col_valid;
  logic [Block-1:0] source_row_valid;

  always_comb begin
    for (int index = 0; index < Block; index++) begin
      source_col_valid[index] = (DimW'({sb_x_q, 4'd0}) + DimW'(index)) < avg_width_q;
      source_row_valid[index] = (DimW'({sb_y_q, 4'd0}) + DimW'(index)) < avg_height_q;
    end
  end

  assign avg_rd_valid_o = (state_q == ScanSource) && (source_row_q < 5'(Block));
  assign avg_rd_o       = '{slot: slot_q, row: source_row_q[3:0]};

  // The row loads are decoded a cycle ahead, so each SAD row takes its load
  // from a flop of its own when the read data arrives.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_read_q     <= 1'b0;
      source_read_row_q <= '0;
      source_load_q     <= '0;
    end else begin
      source_read_q     <= avg_rd_valid_o;
      source_read_row_q <= source_row_q[3:0];
      for (int row = 0; row < Block; row++) begin
        source_load_q[row] <= source_read_q && (source_read_row_q == 4'(row));
      end
    end
  end

  // ==========================================================================
  // Band schedule
  // ==========================================================================

  // A band is 16 window rows. One band computes by shifting left one column
  // a cycle while the other loads, so a new offset is scored every cycle.
  logic [4:0] load_dy_q;
  logic [4:0] load_row_q;
  logic       load_active_q;
  logic       load_band_q;
  logic [1:0] band_ready_q;
  logic [4:0] band_dy_q        [2];
  logic       compute_band_q;
  logic       compute_active_q;
  logic [5:0] compute_dx_q;
  logic [5:0] span_x;
  logic [4:0] span_y;
  logic       loads_left;

  assign span_x     = {reach_x_q, 1'b0};
  assign span_y     = 5'({reach_y_q, 1'b0});
  assign loads_left = (load_dy_q <= span_y);

  logic load_issue;
  logic load_last;
  logic compute_start;
  logic compute_last;

  assign load_issue    = (state_q == ScanRun) && load_active_q;
  assign load_last     = load_issue && (load_row_q == 5'(Block - 1));
  assign compute_start = (state_q == ScanRun) && !compute_active_q && band_ready_q[compute_band_q];
  assign compute_last  = compute_active_q && (compute_dx_q == span_x);

  // window row read with row clamping
  logic [5:0] window_row;

  always_comb begin
    logic [5:0] unclamped;
    unclamped  = 6'(8 - 32'(reach_y_q)) + 6'(load_dy_q) + 6'(load_row_q);
    window_row = unclamped;
    if (unclamped < {1'b0, row_low}) window_row = {1'b0, row_low};
    if (unclamped > {1'b0, row_high}) window_row = {1'b0, row_high};
  end

  assign win_rd_o         = load_issue;
  assign win_rd_address_o = {buffer_q, window_row[4:0]};

  // ==========================================================================
  // Row clamp and alignment
  // ==========================================================================

  logic     [2:0] load_pipe_q;
  logic     [3:0] load_row_pipe_q [3];
  logic           load_band_pipe_q[3];
  win_row_t       clamped_q;
  win_row_t       aligned;
  logic     [4:0] align_shift;

  assign align_shift = 5'(16 - 32'(reach_x_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pipe_q <= '0;
      clamped_q   <= '0;
      for (int stage = 0; stage < 3; stage++) begin
        load_row_pipe_q[stage]  <= '0;
        load_band_pipe_q[stage] <= 1'b0;
      end
    end else begin
      load_pipe_q         <= {load_pipe_q[1:0], load_issue};
      load_row_pipe_q[0]  <= load_row_q[3:0];
      load_band_pipe_q[0] <= load_band_q;
      for (int stage = 1; stage < 3; stage++) begin
        load_row_pipe_q[stage]  <= load_row_pipe_q[stage-1];
        load_band_pipe_q[stage] <= load_band_pipe_q[stage-1];
      end
      if (load_pipe_q[0]) begin
        for (int column = 0; column < WinCols; column++) begin
          if (6'(column) < col_low) begin
            clamped_q[column] <= win_rd_data_i[col_low];
          end else if (6'(column) > col_high) begin
            clamped_q[column] <= win_rd_data_i[col_high];
          end else begin
            clamped_q[column] <= win_rd_data_i[column];
          end
        end
      end
    end
  end

  always_comb begin
    aligned = '0;
    for (int column = 0; column < WinCols; column++) begin
      if (column + 32'(align_shift) < WinCols) begin
        aligned[column] = clamped_q[column+32'(align_shift)];
      end
    end
  end

  // ==========================================================================
  // Bands
  // ==========================================================================

  win_row_t band_q[2][Block];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int band = 0; band < 2; band++) begin
        for (int row = 0; row < Block; row++) begin
          band_q[band][row] <= '0;
        end
      end
    end else begin
      for (int band = 0; band < 2; band++) begin
        for (int row = 0; row < Block; row++) begin
          if (load_pipe_q[1] && load_band_pipe_q[1] == 1'(band) &&
              load_row_pipe_q[1] == 4'(row)) begin
            band_q[band][row] <= aligned;
          end else if (compute_active_q && compute_band_q == 1'(band)) begin
            band_q[band][row] <= {SampleW'(0), band_q[band][row][WinCols-1:1]};
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_dy_q        <= '0;
      load_row_q       <= '0;
      load_active_q    <= 1'b0;
      load_band_q      <= 1'b0;
      band_ready_q     <= '0;
      band_dy_q[0]     <= '0;
      band_dy_q[1]     <= '0;
      compute_band_q   <= 1'b0;
      compute_active_q <= 1'b0;
      compute_dx_q     <= '0;
    end else if (state_q == ScanSource) begin
      load_dy_q        <= '0;
      load_row_q       <= '0;
      load_active_q    <= 1'b1;
      load_band_q      <= 1'b0;
      band_ready_q     <= '0;
      compute_band_q   <= 1'b0;
      compute_active_q <= 1'b0;
      compute_dx_q     <= '0;
    end else if (state_q == ScanRun) begin
      // loads
      if (load_issue) begin
        load_row_q <= load_row_q + 5'd1;
        if (load_last) begin
          load_row_q    <= '0;
          load_dy_q     <= load_dy_q + 5'd1;
          load_active_q <= 1'b0;
        end
      end
      if (load_pipe_q[1] && load_row_pipe_q[1] == 4'(Block - 1)) begin
        band_ready_q[load_band_pipe_q[1]] <= 1'b1;
        band_dy_q[load_band_pipe_q[1]]    <= load_dy_q - 5'd1;
      end
      if (!load_active_q && loads_left && !band_ready_q[!load_band_q] && load_pipe_q == '0
          && !(compute_active_q && compute_band_q == !load_band_q)) begin
        load_active_q <= 1'b1;
        load_band_q   <= !load_band_q;
      end

      // compute
      if (compute_start) begin
        compute_active_q <= 1'b1;
        compute_dx_q     <= '0;
      end else if (compute_active_q) begin
        compute_dx_q <= compute_dx_q + 6'd1;
        if (compute_last) begin
          compute_active_q             <= 1'b0;
          band_ready_q[compute_band_q] <= 1'b0;
          compute_band_q               <= !compute_band_q;
        end
      end
    end
  end

  // ==========================================================================
  // SAD tree
  // ==========================================================================

  // Stage 1 registers the band rows in the SAD rows, stage 2 sums four lanes
  // of a row, stage 3 a 2 x 8 half of a row pair and a 4 x 4 block, stage 4
  // the 8 x 8 quadrant and stage 5 the whole SB.
  logic        [  PairSumW-1:0]               pair_q       [    Pairs] [2];
  logic        [ BlockSumW-1:0]               block_sum_q  [NumBlocks];
  logic        [  QuadSumW-1:0]               qsad_q       [ NumQuads];
  logic        [     CsadW-1:0]               csad_q;
  logic        [ TreeDepth-1:0]               tree_valid_q;
  logic signed [           5:0]               tree_dx_q    [TreeDepth];
  logic signed [           4:0]               tree_dy_q    [TreeDepth];

  // SAD rows
  win_row_t                                   compute_rows [    Block];
  logic        [LaneGroups-1:0][LaneSumW-1:0] lane_sums    [    Block];
  logic        [     Block-1:0]               source_valid [    Block];

  // Select the band once, so that synthesis builds one band-wide multiplexer
  // rather than one per sample read.
  assign compute_rows = band_q[compute_band_q];

  always_comb begin
    for (int row = 0; row < Block; row++) begin
      source_valid[row] = source_row_valid[row] ? source_col_valid : '0;
    end
  end

  for (genvar row = 0; row < Block; row++) begin : g_row
    mme_coarse_row u_row (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .source_load_i (source_load_q[row]),
        .source_i      (avg_rd_data_i),
        .source_valid_i(source_valid[row]),
        .window_i      (compute_rows[row][Block-1:0]),
        .sum_o         (lane_sums[row])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
      csad_q       <= '0;
      for (int stage = 0; stage < TreeDepth; stage++) begin
        tree_dx_q[stage] <= '0;
        tree_dy_q[stage] <= '0;
      end
      for (int pair = 0; pair < Pairs; pair++) begin
        pair_q[pair][0] <= '0;
        pair_q[pair][1] <= '0;
      end
      for (int block = 0; block < NumBlocks; block++) begin
        block_sum_q[block] <= '0;
      end
      for (int quad = 0; quad < NumQuads; quad++) begin
        qsad_q[quad] <= '0;
      end
    end else begin
      tree_valid_q <= {tree_valid_q[TreeDepth-2:0], compute_active_q};
      tree_dx_q[0] <= 6'(compute_dx_q) - 6'(reach_x_q);
      tree_dy_q[0] <= 5'(band_dy_q[compute_band_q]) - 5'(reach_y_q);
      for (int stage = 1; stage < TreeDepth; stage++) begin
        tree_dx_q[stage] <= tree_dx_q[stage-1];
        tree_dy_q[stage] <= tree_dy_q[stage-1];
      end

      for (int pair = 0; pair < Pairs; pair++) begin
        for (int half = 0; half < 2; half++) begin
          pair_q[pair][half] <= PairSumW'(lane_sums[2*pair][2*half]) +
                                PairSumW'(lane_sums[2*pair][2*half+1]) +
                                PairSumW'(lane_sums[2*pair+1][2*half]) +
                                PairSumW'(lane_sums[2*pair+1][2*half+1]);
        end
      end
      for (int block = 0; block < NumBlocks; block++) begin
        block_sum_q[block] <= BlockSumW'(lane_sums[4*(block>>2)][block&3]) +
                              BlockSumW'(lane_sums[4*(block>>2)+1][block&3]) +
                              BlockSumW'(lane_sums[4*(block>>2)+2][block&3]) +
                              BlockSumW'(lane_sums[4*(block>>2)+3][block&3]);
      end
      for (int quad = 0; quad < NumQuads; quad++) begin
        qsad_q[quad] <= QuadSumW'(pair_q[4*(quad>>1)][quad&1]) +
                        QuadSumW'(pair_q[4*(quad>>1)+1][quad&1]) +
                        QuadSumW'(pair_q[4*(quad>>1)+2][quad&1]) +
                        QuadSumW'(pair_q[4*(quad>>1)+3][quad&1]);
      end
      csad_q <= CsadW'(qsad_q[0]) + CsadW'(qsad_q[1]) + CsadW'(qsad_q[2]) + CsadW'(qsad_q[3]);
    end
  end

  // ==========================================================================
  // Two best offsets in raster order
  // ==========================================================================

  logic    [CsadW-1:0] best0_sad_q;
  logic    [CsadW-1:0] best1_sad_q;
  int_mv_t             best0_q;
  int_mv_t             best1_q;
  logic                best0_valid_q;
  logic                best1_valid_q;
  logic                score_valid;
  int_mv_t             score_vector;

  assign score_valid    = tree_valid_q[TreeDepth-1];
  assign score_vector.x = IntMvW'(tree_dx_q[TreeDepth-1]) <<< 2;
  assign score_vector.y = IntMvW'(tree_dy_q[TreeDepth-1]) <<< 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best0_sad_q   <= '0;
      best1_sad_q   <= '0;
      best0_q       <= '0;
      best1_q       <= '0;
      best0_valid_q <= 1'b0;
      best1_valid_q <= 1'b0;
    end else if (state_q == ScanSource) begin
      best0_valid_q <= 1'b0;
      best1_valid_q <= 1'b0;
    end else if (score_valid) begin
      if (!best0_valid_q || csad_q < best0_sad_q) begin
        best0_sad_q   <= csad_q;
        best0_q       <= score_vector;
        best0_valid_q <= 1'b1;
        best1_sad_q   <= best0_sad_q;
        best1_q       <= best0_q;
        best1_valid_q <= best0_valid_q;
      end else if (!best1_valid_q || csad_q < best1_sad_q) begin
        best1_sad_q   <= csad_q;
        best1_q       <= score_vector;
        best1_valid_q <= 1'b1;
      end
    end
  end

  assign best0_o = best0_q;
  assign best1_o = best1_valid_q ? best1_q : best0_q;

  // ==========================================================================
  // Best offset of each quadrant
  // ==========================================================================

  // Quadrant sums leave the tree one stage before the SB sum, with the offset
  // of that stage. The scan runs in raster order, so a strict compare keeps
  // the lower dy, then the lower dx, on a tie.
  logic       [QuadSumW-1:0] quad_sad_q       [NumQuads];
  quad_list_t                quad_best_q;
  logic                      quad_valid_q;
  logic                      quad_score_valid;
  int_mv_t                   quad_vector;

  assign quad_score_valid = tree_valid_q[TreeDepth-2];
  assign quad_vector.x    = IntMvW'(tree_dx_q[TreeDepth-2]) <<< 2;
  assign quad_vector.y    = IntMvW'(tree_dy_q[TreeDepth-2]) <<< 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_valid_q <= 1'b0;
      quad_best_q  <= '0;
      for (int quad = 0; quad < NumQuads; quad++) begin
        quad_sad_q[quad] <= '0;
      end
    end else if (state_q == ScanSource) begin
      quad_valid_q <= 1'b0;
    end else if (quad_score_valid) begin
      quad_valid_q <= 1'b1;
      for (int quad = 0; quad < NumQuads; quad++) begin
        if (!quad_valid_q || qsad_q[quad] < quad_sad_q[quad]) begin
          quad_sad_q[quad]  <= qsad_q[quad];
          quad_best_q[quad] <= quad_vector;
        end
      end
    end
  end

  assign quads_o = quad_best_q;

  // ==========================================================================
  // Two best offsets of each 16x16 block
  // ==========================================================================

  // Block sums leave the tree with the pair sums, two stages before the SB
  // sum. As for the SB, strict compares keep the earlier offset of the
  // raster ahead on a tie.
  logic        [BlockSumW-1:0] block_first_sad_q    [NumBlocks];
  logic        [BlockSumW-1:0] block_second_sad_q   [NumBlocks];
  block_list_t                 block_first_q;
  block_list_t                 block_second_q;
  logic        [NumBlocks-1:0] block_first_valid_q;
  logic        [NumBlocks-1:0] block_second_valid_q;
  logic                        block_score_valid;
  int_mv_t                     block_vector;

  assign block_score_valid = tree_valid_q[TreeDepth-3];
  assign block_vector.x    = IntMvW'(tree_dx_q[TreeDepth-3]) <<< 2;
  assign block_vector.y    = IntMvW'(tree_dy_q[TreeDepth-3]) <<< 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_first_q        <= '0;
      block_second_q       <= '0;
      block_first_valid_q  <= '0;
      block_second_valid_q <= '0;
      for (int block = 0; block < NumBlocks; block++) begin
        block_first_sad_q[block]  <= '0;
        block_second_sad_q[block] <= '0;
      end
    end else if (state_q == ScanSource) begin
      block_first_valid_q  <= '0;
      block_second_valid_q <= '0;
    end else if (block_score_valid) begin
      for (int block = 0; block < NumBlocks; block++) begin
        if (!block_first_valid_q[block] || block_sum_q[block] < block_first_sad_q[block]) begin
          block_first_sad_q[block]    <= block_sum_q[block];
          block_first_q[block]        <= block_vector;
          block_first_valid_q[block]  <= 1'b1;
          block_second_sad_q[block]   <= block_first_sad_q[block];
          block_second_q[block]       <= block_first_q[block];
          block_second_valid_q[block] <= block_first_valid_q[block];
        end else if (!block_second_valid_q[block] ||
                     block_sum_q[block] < block_second_sad_q[block]) begin
          block_second_sad_q[block]   <= block_sum_q[block];
          block_second_q[block]       <= block_vector;
          block_second_valid_q[block] <= 1'b1;
        end
      end
    end
  end

  // a single offset leaves the second entries empty
  always_comb begin
    blocks_o.first = block_first_q;
    for (int block = 0; block < NumBlocks; block++) begin
      blocks_o.second[block] = block_second_valid_q[block] ? block_second_q[block]
                                                           : block_first_q[block];
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  logic scan_finished;

  assign scan_finished = !loads_left && !load_active_q && load_pipe_q == '0 && !compute_active_q
                         && band_ready_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ScanIdle;
      buffer_q     <= 1'b0;
      slot_q       <= '0;
      sb_x_q       <= '0;
      sb_y_q       <= '0;
      avg_width_q  <= '0;
      avg_height_q <= '0;
      reach_x_q    <= '0;
      reach_y_q    <= '0;
      source_row_q <= '0;
    end else begin
      unique case (state_q)
        ScanIdle: begin
          if (start_i) begin
            state_q      <= ScanSource;
            buffer_q     <= start_buffer_i;
            slot_q       <= start_slot_i;
            sb_x_q       <= start_sb_x_i;
            sb_y_q       <= start_sb_y_i;
            avg_width_q  <= start_avg_width_i;
            avg_height_q <= start_avg_height_i;
            reach_x_q    <= start_reach_x_i;
            reach_y_q    <= start_reach_y_i;
            source_row_q <= '0;
          end
        end
        ScanSource: begin
          source_row_q <= source_row_q + 5'd1;
          if (source_row_q == 5'(Block + 2)) begin
            state_q <= ScanRun;
          end
        end
        ScanRun: begin
          if (scan_finished) begin
            state_q <= ScanFlush;
          end
        end
        ScanFlush: begin
          if (tree_valid_q == '0) begin
            state_q <= ScanDone;
          end
        end
        ScanDone: begin
          state_q <= ScanIdle;
        end
        default: state_q <= ScanIdle;
      endcase
    end
  end

  assign busy_o = (state_q != ScanIdle);
  assign done_o = (state_q == ScanDone);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_start_idle, start_i |-> state_q == ScanIdle, clk_i, rst_ni)
  `MME_ASSERT(a_reach_x, start_i |-> start_reach_x_i <= 5'd16, clk_i, rst_ni)
  `MME_ASSERT(a_reach_y, start_i |-> start_reach_y_i <= 4'd8, clk_i, rst_ni)
  `MME_ASSERT(a_band_single_use,
              !(load_pipe_q[1] && compute_active_q && load_band_pipe_q[1] == compute_band_q),
              clk_i, rst_ni)

  // block ranking
`ifndef MME_NO_SVA
  logic        [ NumQuads-1:0] block_sums_match;
  logic        [NumBlocks-1:0] block_order_held;
  logic        [NumBlocks-1:0] block_in_range;
  logic signed [   IntMvW-1:0] limit_x;
  logic signed [   IntMvW-1:0] limit_y;
  logic                        single_offset;

  assign limit_x       = IntMvW'({reach_x_q, 2'b0});
  assign limit_y       = IntMvW'({reach_y_q, 2'b0});
  assign single_offset = (reach_x_q == '0) && (reach_y_q == '0);

  function automatic logic in_reach(int_mv_t vector, logic signed [IntMvW-1:0] x,
                                    logic signed [IntMvW-1:0] y);
    return vector.x <= x && -vector.x <= x && vector.y <= y && -vector.y <= y;
  endfunction

  always_comb begin
    for (int quad = 0; quad < NumQuads; quad++) begin
      block_sums_match[quad] =
          (QuadSumW'(block_sum_q[8*(quad>>1)+2*(quad&1)]) +
           QuadSumW'(block_sum_q[8*(quad>>1)+2*(quad&1)+1]) +
           QuadSumW'(block_sum_q[8*(quad>>1)+2*(quad&1)+4]) +
           QuadSumW'(block_sum_q[8*(quad>>1)+2*(quad&1)+5])) ==
          (QuadSumW'(pair_q[4*(quad>>1)][quad&1]) + QuadSumW'(pair_q[4*(quad>>1)+1][quad&1]) +
           QuadSumW'(pair_q[4*(quad>>1)+2][quad&1]) + QuadSumW'(pair_q[4*(quad>>1)+3][quad&1]));
    end
    for (int block = 0; block < NumBlocks; block++) begin
      block_order_held[block] = !block_second_valid_q[block] ||
          (block_first_valid_q[block] &&
           block_first_sad_q[block] <= block_second_sad_q[block] &&
           block_first_q[block] != block_second_q[block]);
      block_in_range[block] = (!block_first_valid_q[block] ||
                               in_reach(block_first_q[block], limit_x, limit_y)) &&
          (!block_second_valid_q[block] || in_reach(block_second_q[block], limit_x, limit_y));
    end
  end

  `MME_ASSERT(a_block_sums_quads, &block_sums_match, clk_i, rst_ni)
  `MME_ASSERT(a_block_order, &block_order_held, clk_i, rst_ni)
  `MME_ASSERT(a_block_range, state_q != ScanSource |-> &block_in_range, clk_i, rst_ni)
  `MME_ASSERT(a_block_cleared,
              state_q == ScanSource |=> block_first_valid_q == '0 && block_second_valid_q == '0,
              clk_i, rst_ni)
  `MME_ASSERT(
      a_block_done,
      done_o |-> &block_first_valid_q && (block_second_valid_q == (single_offset ? '0 : '1)),
      clk_i, rst_ni)
`endif

  logic unused;
  assign unused = ^{load_row_pipe_q[2], load_band_pipe_q[2], load_pipe_q[2], col_high_plane,
                    row_high_plane, best0_sad_q, best1_sad_q};

endmodule
