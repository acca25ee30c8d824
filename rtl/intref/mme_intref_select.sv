// ============================================================================
// mme_intref_select.sv : per-partition best vector
// ============================================================================

`include "mme_assert.svh"

module mme_intref_select
  import mme_pkg::*;
  import mme_intref_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                             sad8_valid_i,
    input logic  [          2:0]            sad8_row_i,
    input meta_t                            sad8_meta_i,
    input logic  [BlockCols-1:0][Sad8W-1:0] sad8_i,

    input logic                    sad16_valid_i,
    input logic  [1:0]             sad16_row_i,
    input meta_t                   sad16_meta_i,
    input logic  [3:0][Sad16W-1:0] sad16_i,

    input logic                    sad32_valid_i,
    input logic                    sad32_row_i,
    input meta_t                   sad32_meta_i,
    input logic  [1:0][Sad32W-1:0] sad32_i,

    input logic               sad64_valid_i,
    input meta_t              sad64_meta_i,
    input logic  [Sad64W-1:0] sad64_i,

    input logic                               sad16x8_valid_i,
    input logic [          2:0]               sad16x8_row_i,
    input logic [          3:0][Sad16x8W-1:0] sad16x8_i,
    input logic [BlockCols-1:0][Sad16x8W-1:0] sad8x16_i,

    input logic                      sad32x16_valid_i,
    input logic [1:0]                sad32x16_row_i,
    input logic [1:0][Sad32x16W-1:0] sad32x16_i,
    input logic [3:0][Sad32x16W-1:0] sad16x32_i,

    input logic                                sad64x32_valid_i,
    input logic                                sad64x32_row_i,
    input logic [Sad64x32W-1:0]                sad64x32_i,
    input logic [          1:0][Sad64x32W-1:0] sad32x64_i,

    input logic [CountW-1:0] cols_in_i,
    input logic [CountW-1:0] rows_in_i,

    output part_result_t [NumPartsRect-1:0] results_o,
    output int_mv_t                         best64_o,
    output logic                            busy_o
);

  // ==========================================================================
  // Cost of each new SAD
  // ==========================================================================

  // Each level reads only the tag fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              j8_valid_q;
  logic  [          2:0]             j8_row_q;
  meta_t                             j8_meta_q;
  logic  [BlockCols-1:0][ CostW-1:0] j8_q;
  logic  [BlockCols-1:0][ Sad8W-1:0] j8_sad_q;

  logic                              j16_valid_q;
  logic  [          1:0]             j16_row_q;
  meta_t                             j16_meta_q;
  logic  [          3:0][ CostW-1:0] j16_q;
  logic  [          3:0][Sad16W-1:0] j16_sad_q;

  logic                              j32_valid_q;
  logic                              j32_row_q;
  meta_t                             j32_meta_q;
  logic  [          1:0][ CostW-1:0] j32_q;
  logic  [          1:0][Sad32W-1:0] j32_sad_q;

  logic                              j64_valid_q;
  meta_t                             j64_meta_q;
  logic  [    CostW-1:0]             j64_q;
  logic  [   Sad64W-1:0]             j64_sad_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // A rectangle shares the tag of the square level it leaves the tree with,
  // and its SAD is read from the tree, which holds it for this cycle.
  logic                              j16x8_valid_q;
  logic  [          2:0]             j16x8_row_q;
  logic  [          3:0][ CostW-1:0] j16x8_q;
  logic  [BlockCols-1:0][ CostW-1:0] j8x16_q;

  logic                              j32x16_valid_q;
  logic  [          1:0]             j32x16_row_q;
  logic  [          1:0][ CostW-1:0] j32x16_q;
  logic  [          3:0][ CostW-1:0] j16x32_q;

  logic                              j64x32_valid_q;
  logic                              j64x32_row_q;
  logic  [    CostW-1:0]             j64x32_q;
  logic  [          1:0][ CostW-1:0] j32x64_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      j8_valid_q  <= 1'b0;
      j16_valid_q <= 1'b0;
      j32_valid_q <= 1'b0;
      j64_valid_q <= 1'b0;
    end else begin
      j8_valid_q <= sad8_valid_i;
      j16_valid_q <= sad16_valid_i;
      j32_valid_q <= sad32_valid_i;
      j64_valid_q <= sad64_valid_i && !sad64_meta_i.quad && !sad64_meta_i.block;
      j16x8_valid_q <= sad16x8_valid_i;
      j32x16_valid_q <= sad32x16_valid_i && !sad32_meta_i.block;
      j64x32_valid_q <= sad64x32_valid_i && !sad64_meta_i.quad && !sad64_meta_i.block;
    end
  end

  always_ff @(posedge clk_i) begin
    j8_row_q  <= sad8_row_i;
    j8_meta_q <= sad8_meta_i;
    j8_sad_q  <= sad8_i;
    for (int b = 0; b < BlockCols; b++) begin
      j8_q[b] <= CostW'(sad8_i[b]) + CostW'(sad8_meta_i.cost_term[b/2]);
    end

    j16_row_q  <= sad16_row_i;
    j16_meta_q <= sad16_meta_i;
    j16_sad_q  <= sad16_i;
    for (int q = 0; q < 4; q++) begin
      j16_q[q] <= CostW'(sad16_i[q]) + CostW'(sad16_meta_i.cost_term[q]);
    end

    j32_row_q  <= sad32_row_i;
    j32_meta_q <= sad32_meta_i;
    j32_sad_q  <= sad32_i;
    for (int h = 0; h < 2; h++) begin
      j32_q[h] <= CostW'(sad32_i[h]) + CostW'(sad32_meta_i.cost_term[2*h]);
    end

    j64_meta_q  <= sad64_meta_i;
    j64_sad_q   <= sad64_i;
    j64_q       <= CostW'(sad64_i) + CostW'(sad64_meta_i.cost_term[0]);

    // rectangles, each with the cost term of its parent's quarter
    j16x8_row_q <= sad16x8_row_i;
    for (int q = 0; q < 4; q++) begin
      j16x8_q[q] <= CostW'(sad16x8_i[q]) + CostW'(sad16_meta_i.cost_term[q]);
    end
    for (int b = 0; b < BlockCols; b++) begin
      j8x16_q[b] <= CostW'(sad8x16_i[b]) + CostW'(sad16_meta_i.cost_term[b/2]);
    end

    j32x16_row_q <= sad32x16_row_i;
    for (int h = 0; h < 2; h++) begin
      j32x16_q[h] <= CostW'(sad32x16_i[h]) + CostW'(sad32_meta_i.cost_term[2*h]);
    end
    for (int q = 0; q < 4; q++) begin
      j16x32_q[q] <= CostW'(sad16x32_i[q]) + CostW'(sad32_meta_i.cost_term[2*(q/2)]);
    end

    j64x32_row_q <= sad64x32_row_i;
    j64x32_q     <= CostW'(sad64x32_i) + CostW'(sad64_meta_i.cost_term[0]);
    for (int h = 0; h < 2; h++) begin
      j32x64_q[h] <= CostW'(sad32x64_i[h]) + CostW'(sad64_meta_i.cost_term[0]);
    end
  end

  // ==========================================================================
  // Compare-select per partition
  // ==========================================================================

  // Equal keys mean equal vectors, so a tie keeps the entry already held.
  // Each quarter of the array takes the vector, cost, range check and region
  // code of its own block or quadrant. The 64x64 partition sees the pass
  // around A only, and the 32x32 partitions ignore the block passes.

  key_t         [NumPartsRect-1:0]           best_key;
  part_region_e [NumPartsRect-1:0]           best_region;
  logic         [NumPartsRect-1:0][SadW-1:0] best_sad;

  // 8x8
  key_t         [   BlockCols-1:0]           key8;

  for (genvar b = 0; b < BlockCols; b++) begin : g_key8
    localparam int unsigned Quarter = b / 2;
    assign key8[b] = make_key(j8_q[b], j8_meta_q.cost_sum[Quarter], j8_meta_q.vec[Quarter]);
  end

  for (genvar p = 0; p < BlockCols * BlockCols; p++) begin : g_part8
    localparam int unsigned Part = Part8Base + p;
    localparam int unsigned Quarter = (p % BlockCols) / 2;
    logic                     take;
    key_t                     key_q;
    part_region_e             region_q;
    logic         [Sad8W-1:0] sad_q;

    assign take = j8_valid_q && (j8_row_q == 3'(p / BlockCols)) && j8_meta_q.live[Quarter] &&
                  (j8_meta_q.first || key8[p % BlockCols] < key_q);

    always_ff @(posedge clk_i) begin
      if (take) begin
        key_q    <= key8[p % BlockCols];
        region_q <= j8_meta_q.region[Quarter];
        sad_q    <= j8_sad_q[p % BlockCols];
      end
    end

    assign best_key[Part]    = key_q;
    assign best_region[Part] = region_q;
    assign best_sad[Part]    = SadW'(sad_q);
  end

  // 16x16
  key_t [3:0] key16;

  for (genvar q = 0; q < 4; q++) begin : g_key16
    assign key16[q] = make_key(j16_q[q], j16_meta_q.cost_sum[q], j16_meta_q.vec[q]);
  end

  for (genvar p = 0; p < 16; p++) begin : g_part16
    localparam int unsigned Part = Part16Base + p;
    localparam int unsigned Quarter = p % 4;
    logic                      take;
    key_t                      key_q;
    part_region_e              region_q;
    logic         [Sad16W-1:0] sad_q;

    assign take = j16_valid_q && (j16_row_q == 2'(p / 4)) && j16_meta_q.live[Quarter] &&
                  (j16_meta_q.first || key16[p % 4] < key_q);

    always_ff @(posedge clk_i) begin
      if (take) begin
        key_q    <= key16[p % 4];
        region_q <= j16_meta_q.region[Quarter];
        sad_q    <= j16_sad_q[p % 4];
      end
    end

    assign best_key[Part]    = key_q;
    assign best_region[Part] = region_q;
    assign best_sad[Part]    = SadW'(sad_q);
  end

  // 32x32
  key_t [1:0] key32;

  for (genvar h = 0; h < 2; h++) begin : g_key32
    assign key32[h] = make_key(j32_q[h], j32_meta_q.cost_sum[2*h], j32_meta_q.vec[2*h]);
  end

  for (genvar p = 0; p < 4; p++) begin : g_part32
    localparam int unsigned Part = Part32Base + p;
    localparam int unsigned Quarter = 2 * (p % 2);
    logic                      take;
    key_t                      key_q;
    part_region_e              region_q;
    logic         [Sad32W-1:0] sad_q;

    assign take = j32_valid_q && (j32_row_q == 1'(p / 2)) && j32_meta_q.live[Quarter] &&
                  !j32_meta_q.block && (j32_meta_q.first || key32[p % 2] < key_q);

    always_ff @(posedge clk_i) begin
      if (take) begin
        key_q    <= key32[p % 2];
        region_q <= j32_meta_q.region[Quarter];
        sad_q    <= j32_sad_q[p % 2];
      end
    end

    assign best_key[Part]    = key_q;
    assign best_region[Part] = region_q;
    assign best_sad[Part]    = SadW'(sad_q);
  end

  // 64x64
  key_t              key64;
  logic              take64;
  key_t              key64_q;
  logic [Sad64W-1:0] sad64_q;

  assign key64  = make_key(j64_q, j64_meta_q.cost_sum[0], j64_meta_q.vec[0]);
  assign take64 = j64_valid_q && (j64_meta_q.first || key64 < key64_q);

  always_ff @(posedge clk_i) begin
    if (take64) begin
      key64_q <= key64;
      sad64_q <= j64_sad_q;
    end
  end

  assign best_key[0]    = key64_q;
  assign best_region[0] = PartRegionA;
  assign best_sad[0]    = sad64_q;

  // ==========================================================================
  // Compare-select per rectangle
  // ==========================================================================

  // A rectangle takes the passes, quarter and region code of its parent
  // square. The cost stage above already drops the sums that mix vectors.

  // 16x8, in the rows of 8x8 blocks
  key_t [3:0] key16x8;

  for (genvar q = 0; q < 4; q++) begin : g_key16x8
    assign key16x8[q] = make_key(j16x8_q[q], j16_meta_q.cost_sum[q], j16_meta_q.vec[q]);
  end

  for (genvar p = 0; p < 32; p++) begin : g_part16x8
    localparam int unsigned Part = Part16x8Base + p;
    localparam int unsigned Quarter = p % 4;
    logic                        take;
    key_t                        key_q;
    part_region_e                region_q;
    logic         [Sad16x8W-1:0] sad_q;

    assign take = j16x8_valid_q && (j16x8_row_q == 3'(p / 4)) && j16_meta_q.live[Quarter] &&
                  (j16_meta_q.first || key16x8[Quarter] < key_q);

    always_ff @(posedge clk_i) begin
      if (take) begin
        key_q    <= key16x8[Quarter];
        region_q <= j16_meta_q.region[Quarter];
        sad_q    <= sad16x8_i[Quarter];
      end
    end

    assign best_key[Part]    = key_q;
    assign best_region[Part] = region_q;
    assign best_sad[Part]    = SadW'(sad_q);
  end

  // 8x16
  key_t [BlockCols-1:0] key8x16;

  for (genvar b = 0; b < BlockCols; b++) begin : g_key8x16
    localparam int unsigned Quarter = b / 2;
    assign key8x16[b] = make_key(j8x16_q[b], j16_meta_q.cost_sum[Quarter], j16_meta_q.vec[Quarter]);
  end

  for (genvar p = 0; p < 32; p++) begin : g_part8x16
    localparam int unsigned Part = Part8x16Base + p;
    localparam int unsigned Column = p % BlockCols;
    localparam int unsigned Quarter = Column / 2;
    logic                        take;
    key_t                        key_q;
    part_region_e                region_q;
    logic         [Sad16x8W-1:0] sad_q;

    assign take = j16_valid_q && (j16_row_q == 2'(p / BlockCols)) && j16_meta_q.live[Quarter] &&
                  (j16_meta_q.first || key8x16[Column] < key_q);

    always_ff @(posedge clk_i) begin
      if (take) begin
        key_q    <= key8x16[Column];
        region_q <= j16_meta_q.region[Quarter];
        sad_q    <= sad8x16_i[Column];
      end
    end

    assign best_key[Part]    = key_q;
    assign best_region[Part] = region_q;
    assign best_sad[Part]    = SadW'(sad_q);
  end

  // 32x16, in the rows of 16x16 blocks
  key_t [1:0] key32x16;

  for (genvar h = 0; h < 2; h++) begin : g_key32x16
    assign key32x16[h] = make_key(j32x16_q[h], j32_meta_q.cost_sum[2*h], j32_meta_q.vec[2*h]);
  end

  for (genvar p = 0; p < 8; p++) begin : g_part32x16
    localparam int unsigned Part = Part32x16Base + p;
    localparam int unsigned Half = p % 2;
    localparam int unsigned Quarter = 2 * Half;
    logic                         take;
    key_t                         key_q;
    part_region_e                 region_q;
    logic         [Sad32x16W-1:0] sad_q;

    assign take = j32x16_valid_q && (j32x16_row_q == 2'(p / 2)) && j32_meta_q.live[Quarter] &&
                  (j32_meta_q.first || key32x16[Half] < key_q);

    always_ff @(posedge clk_i) begin
      if (take) begin
        key_q    <= key32x16[Half];
        region_q <= j32_meta_q.region[Quarter];
        sad_q    <= sad32x16_i[Half];
      end
    end

    assign best_key[Part]    = key_q;
    assign best_region[Part] = region_q;
    assign best_sad[Part]    = SadW'(sad_q);
  end

  // 16x32
  key_t [3:0] key16x32;

  for (genvar q = 0; q < 4; q++) begin : g_key16x32
    localparam int unsigned Quarter = 2 * (q / 2);
    assign key16x32[q] = make_key(
        j16x32_q[q], j32_meta_q.cost_sum[Quarter], j32_meta_q.vec[Quarter]
    );
  end

  for (genvar p = 0; p < 8; p++) begin : g_part16x32
    localparam int unsigned Part = Part16x32Base + p;
    localparam int unsigned Column = p % 4;
    localparam int unsigned Quarter = 2 * (Column / 2);
    logic                         take;
    key_t                         key_q;
    part_region_e                 region_q;
    logic         [Sad32x16W-1:0] sad_q;

    assign take = j32_valid_q && (j32_row_q == 1'(p / 4)) && j32_meta_q.live[Quarter] &&
                  !j32_meta_q.block && (j32_meta_q.first || key16x32[Column] < key_q);

    always_ff @(posedge clk_i) begin
      if (take) begin
        key_q    <= key16x32[Column];
        region_q <= j32_meta_q.region[Quarter];
        sad_q    <= sad16x32_i[Column];
      end
    end

    assign best_key[Part]    = key_q;
    assign best_region[Part] = region_q;
    assign best_sad[Part]    = SadW'(sad_q);
  end

  // 64x32 and 32x64, in the pass around A only, always of code A
  key_t key64x32;
  key_t [1:0] key32x64;

  assign key64x32 = make_key(j64x32_q, j64_meta_q.cost_sum[0], j64_meta_q.vec[0]);

  for (genvar h = 0; h < 2; h++) begin : g_key32x64
    assign key32x64[h] = make_key(j32x64_q[h], j64_meta_q.cost_sum[0], j64_meta_q.vec[0]);
  end

  for (genvar p = 0; p < 2; p++) begin : g_part64x32
    localparam int unsigned Part = Part64x32Base + p;
    logic                 take;
    key_t                 key_q;
    logic [Sad64x32W-1:0] sad_q;

    assign take = j64x32_valid_q && (j64x32_row_q == 1'(p)) &&
                  (j64_meta_q.first || key64x32 < key_q);

    always_ff @(posedge clk_i) begin
      if (take) begin
        key_q <= key64x32;
        sad_q <= sad64x32_i;
      end
    end

    assign best_key[Part]    = key_q;
    assign best_region[Part] = PartRegionA;
    assign best_sad[Part]    = SadW'(sad_q);
  end

  for (genvar p = 0; p < 2; p++) begin : g_part32x64
    localparam int unsigned Part = Part32x64Base + p;
    logic                 take;
    key_t                 key_q;
    logic [Sad64x32W-1:0] sad_q;

    assign take = j64_valid_q && (j64_meta_q.first || key32x64[p] < key_q);

    always_ff @(posedge clk_i) begin
      if (take) begin
        key_q <= key32x64[p];
        sad_q <= sad32x64_i[p];
      end
    end

    assign best_key[Part]    = key_q;
    assign best_region[Part] = PartRegionA;
    assign best_sad[Part]    = SadW'(sad_q);
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  function automatic logic [1:0][CountW-1:0] part_origin(int unsigned part);
    int unsigned width;
    int unsigned height;
    int unsigned index;
    int unsigned per_row;
    if (part == 0) begin
      width = 64;
      index = 0;
    end else if (part < Part16Base) begin
      width = 32;
      index = part - Part32Base;
    end else if (part < Part8Base) begin
      width = 16;
      index = part - Part16Base;
    end else if (part < Part64x32Base) begin
      width = 8;
      index = part - Part8Base;
    end else if (part < Part32x64Base) begin
      width  = 64;
      height = 32;
      index  = part - Part64x32Base;
    end else if (part < Part32x16Base) begin
      width  = 32;
      height = 64;
      index  = part - Part32x64Base;
    end else if (part < Part16x32Base) begin
      width  = 32;
      height = 16;
      index  = part - Part32x16Base;
    end else if (part < Part16x8Base) begin
      width  = 16;
      height = 32;
      index  = part - Part16x32Base;
    end else if (part < Part8x16Base) begin
      width  = 16;
      height = 8;
      index  = part - Part16x8Base;
    end else begin
      width  = 8;
      height = 16;
      index  = part - Part8x16Base;
    end
    if (part < Part64x32Base) begin
      height = width;
    end
    per_row = SbSize / width;
    return {CountW'((index / per_row) * height), CountW'((index % per_row) * width)};
  endfunction

  for (genvar p = 0; p < NumPartsRect; p++) begin : g_result
    localparam logic [1:0][CountW-1:0] Origin = part_origin(p);
    logic    live;
    int_mv_t vec;

    assign live = (Origin[0] < cols_in_i) && (Origin[1] < rows_in_i);
    assign vec  = key_vec(best_key[p]);

    always_comb begin
      results_o[p] = '0;
      if (live) begin
        results_o[p].valid  = 1'b1;
        results_o[p].region = best_region[p];
        results_o[p].mv.x   = MvW'(vec.x) <<< 3;
        results_o[p].mv.y   = MvW'(vec.y) <<< 3;
        results_o[p].sad    = best_sad[p];
      end
    end
  end

  assign best64_o = key_vec(best_key[0]);
  assign busy_o   = j8_valid_q || j16_valid_q || j32_valid_q || j64_valid_q || j16x8_valid_q ||
                    j32x16_valid_q || j64x32_valid_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT(a_first_whole, !(j8_valid_q && j8_meta_q.first) || j8_meta_q.live == '1, clk_i,
              rst_ni)
  `MME_ASSERT(a_quad_no_first, !(j8_valid_q && j8_meta_q.quad) || !j8_meta_q.first, clk_i, rst_ni)
  `MME_ASSERT(a_block_no_first, !(j8_valid_q && j8_meta_q.block) || !j8_meta_q.first, clk_i, rst_ni)
  // verilog_format: off
  `MME_ASSERT(a_large_region, !(j32_valid_q && j32_meta_q.live[0] && !j32_meta_q.block) ||
              j32_meta_q.region[0] inside {PartRegionA, PartRegionB}, clk_i, rst_ni)
  // verilog_format: on
  `MME_ASSERT(a_sad16x8_held, sad16x8_valid_i |=> $stable(sad16x8_i), clk_i, rst_ni)
  `MME_ASSERT(a_sad8x16_held, sad16_valid_i |=> $stable(sad8x16_i), clk_i, rst_ni)
  `MME_ASSERT(a_sad32x16_held, sad32x16_valid_i |=> $stable(sad32x16_i), clk_i, rst_ni)
  `MME_ASSERT(a_sad16x32_held, sad32_valid_i |=> $stable(sad16x32_i), clk_i, rst_ni)
  `MME_ASSERT(a_sad64x32_held, sad64x32_valid_i |=> $stable(sad64x32_i), clk_i, rst_ni)
  `MME_ASSERT(a_sad32x64_held, sad64_valid_i |=> $stable(sad32x64_i), clk_i, rst_ni)

endmodule
