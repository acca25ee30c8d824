// ============================================================================
// mme_interp_filter.sv : pipelined 8-tap shift-add subpel filter
// ============================================================================

`include "mme_assert.svh"

module mme_interp_filter
  import mme_pkg::*;
#(
  localparam int unsigned FilterStages = 3,
  localparam int unsigned FilterTaps   = 8
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic [FilterStages-1:0]            load_i,
  input  logic [FilterTaps-1:0][SampleW-1:0] samples_i,
  input  logic [2:0]                         phase_i,
  input  family_e                            family_i,
  // Used by the last stage, so it must arrive two cycles after samples_i.
  input  logic                               bd10_i,
  output logic [SampleW-1:0]                 sample_o
);

  localparam int unsigned HalfPhases   = 4;
  localparam int unsigned NumFamilies  = 4;
  localparam int unsigned ProductW     = SampleW + 8;
  localparam int unsigned SumW         = ProductW + 2;
  localparam int unsigned RoundShift   = 7;
  localparam int unsigned ClampW       = SumW - RoundShift;

  localparam logic [SampleW-1:0] Max8  = SampleW'(255);
  localparam logic [SampleW-1:0] Max10 = SampleW'(1023);

  // Bounds of the stage 2 sums over every family and phase (10-bit samples)
  localparam int SumMax = 186186;
  localparam int SumMin = -55242;

  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [SumW-1:0]     sum_t;
  typedef product_t                   family_row_t [HalfPhases];

  // ==========================================================================
  // Phase folding
  // ==========================================================================

  // Phases 5 to 7 reuse the taps of 3 to 1 on the reversed samples.
  logic                                  mirror;
  logic [1:0]                            half_phase;
  logic                                  impulse;
  logic [FilterTaps-1:0][SampleW-1:0]    ordered;

  always_comb begin
    mirror     = (phase_i > 3'd4);
    impulse    = (phase_i == 3'd0);
    half_phase = '0;
    unique case (phase_i)
      3'd1, 3'd7: half_phase = 2'd0;
      3'd2, 3'd6: half_phase = 2'd1;
      3'd3, 3'd5: half_phase = 2'd2;
      3'd4:       half_phase = 2'd3;
      default:    half_phase = 2'd0;
    endcase
  end

  for (genvar k = 0; k < FilterTaps; k++) begin : g_order
    assign ordered[k] = mirror ? samples_i[FilterTaps-1-k] : samples_i[k];
  end

  // ==========================================================================
  // Stage 1: tap products
  // ==========================================================================

  // shared multiples
  product_t times1 [FilterTaps];
  product_t times3 [FilterTaps];
  product_t times5 [FilterTaps];
  product_t times7 [FilterTaps];
  product_t times9 [FilterTaps];

  for (genvar k = 0; k < FilterTaps; k++) begin : g_multiple
    assign times1[k] = product_t'({1'b0, ordered[k]});
    assign times3[k] = (times1[k] <<< 1) + times1[k];
    assign times5[k] = (times1[k] <<< 2) + times1[k];
    assign times7[k] = (times1[k] <<< 3) - times1[k];
    assign times9[k] = (times1[k] <<< 3) + times1[k];
  end

  // Rows are 1/8, 1/4, 3/8 and 1/2 pel of each family.
  family_row_t table0 [NumFamilies];
  family_row_t table1 [NumFamilies];
  family_row_t table2 [NumFamilies];
  family_row_t table3 [NumFamilies];
  family_row_t table4 [NumFamilies];
  family_row_t table5 [NumFamilies];
  family_row_t table6 [NumFamilies];
  family_row_t table7 [NumFamilies];

  // tap 0: -1 -1 -1 -1 | -2 -4 -4 -4 | -2 -2 -1 -1 | 0
  always_comb begin
    table0[FamRegular]   = '{-times1[0],        -times1[0],        -times1[0],        -times1[0]};
    table0[FamSharp]     = '{-(times1[0] <<< 1), -(times1[0] <<< 2), -(times1[0] <<< 2), -(times1[0] <<< 2)};
    table0[FamSmooth]    = '{-(times1[0] <<< 1), -(times1[0] <<< 1), -times1[0],        -times1[0]};
    table0[FamBilinear]  = '{'0,                '0,                '0,                '0};
  end

  // tap 1: 3 4 5 6 | 5 9 10 11 | -2 -3 -4 -4 | 0
  always_comb begin
    table1[FamRegular]   = '{times3[1],          times1[1] <<< 2,    times5[1],          times3[1] <<< 1};
    table1[FamSharp]     = '{times5[1],          times9[1],          times5[1] <<< 1,    (times1[1] <<< 3) + times3[1]};
    table1[FamSmooth]    = '{-(times1[1] <<< 1), -times3[1],         -(times1[1] <<< 2), -(times1[1] <<< 2)};
    table1[FamBilinear]  = '{'0,                 '0,                 '0,                 '0};
  end

  // tap 2: -10 -16 -19 -19 | -13 -20 -24 -23 | 29 24 18 14 | 0
  always_comb begin
    table2[FamRegular]   = '{-(times5[2] <<< 1),             -(times1[2] <<< 4),
                             times5[2] - (times3[2] <<< 3),  times5[2] - (times3[2] <<< 3)};
    table2[FamSharp]     = '{times3[2] - (times1[2] <<< 4),  -(times5[2] <<< 2),
                             -(times3[2] <<< 3),             times1[2] - (times3[2] <<< 3)};
    table2[FamSmooth]    = '{(times1[2] <<< 5) - times3[2],  times3[2] <<< 3,
                             times9[2] <<< 1,                times7[2] <<< 1};
    table2[FamBilinear]  = '{'0,                             '0,
                             '0,                             '0};
  end

  // tap 3: 122 112 97 78 | 125 115 100 80 | 63 62 59 55 | 112 96 80 64
  always_comb begin
    table3[FamRegular]   = '{(times1[3] <<< 7) - (times3[3] <<< 1),  times7[3] <<< 4,
                             (times3[3] <<< 5) + times1[3],          (times5[3] <<< 4) - (times1[3] <<< 1)};
    table3[FamSharp]     = '{(times1[3] <<< 7) - times3[3],          (times7[3] <<< 4) + times3[3],
                             (times3[3] <<< 5) + (times1[3] <<< 2),  times5[3] <<< 4};
    table3[FamSmooth]    = '{(times1[3] <<< 6) - times1[3],          (times1[3] <<< 6) - (times1[3] <<< 1),
                             (times1[3] <<< 6) - times5[3],          (times1[3] <<< 6) - times9[3]};
    table3[FamBilinear]  = '{times7[3] <<< 4,                        times3[3] <<< 5,
                             times5[3] <<< 4,                        times1[3] <<< 6};
  end

  // tap 4: 18 37 58 78 | 17 37 59 80 | 41 46 51 55 | 16 32 48 64
  always_comb begin
    table4[FamRegular]   = '{times9[4] <<< 1,                        (times1[4] <<< 5) + times5[4],
                             (times1[4] <<< 6) - (times3[4] <<< 1),  (times5[4] <<< 4) - (times1[4] <<< 1)};
    table4[FamSharp]     = '{(times1[4] <<< 4) + times1[4],          (times1[4] <<< 5) + times5[4],
                             (times1[4] <<< 6) - times5[4],          times5[4] <<< 4};
    table4[FamSmooth]    = '{(times1[4] <<< 5) + times9[4],          (times3[4] <<< 4) - (times1[4] <<< 1),
                             (times3[4] <<< 4) + times3[4],          (times1[4] <<< 6) - times9[4]};
    table4[FamBilinear]  = '{times1[4] <<< 4,                        times1[4] <<< 5,
                             times3[4] <<< 4,                        times1[4] <<< 6};
  end

  // tap 5: -6 -11 -16 -19 | -6 -13 -19 -23 | 2 5 9 14 | 0
  always_comb begin
    table5[FamRegular]   = '{-(times3[5] <<< 1),             times5[5] - (times1[5] <<< 4),
                             -(times1[5] <<< 4),             times5[5] - (times3[5] <<< 3)};
    table5[FamSharp]     = '{-(times3[5] <<< 1),             times3[5] - (times1[5] <<< 4),
                             times5[5] - (times3[5] <<< 3),  times1[5] - (times3[5] <<< 3)};
    table5[FamSmooth]    = '{times1[5] <<< 1,                times5[5],
                             times9[5],                      times7[5] <<< 1};
    table5[FamBilinear]  = '{'0,                             '0,
                             '0,                             '0};
  end

  // tap 6: 2 4 5 6 | 3 6 9 11 | -3 -4 -4 -4 | 0
  always_comb begin
    table6[FamRegular]   = '{times1[6] <<< 1,    times1[6] <<< 2,    times5[6],          times3[6] <<< 1};
    table6[FamSharp]     = '{times3[6],          times3[6] <<< 1,    times9[6],          (times1[6] <<< 3) + times3[6]};
    table6[FamSmooth]    = '{-times3[6],         -(times1[6] <<< 2), -(times1[6] <<< 2), -(times1[6] <<< 2)};
    table6[FamBilinear]  = '{'0,                 '0,                 '0,                 '0};
  end

  // tap 7: 0 -1 -1 -1 | -1 -2 -3 -4 | 0 0 0 -1 | 0
  always_comb begin
    table7[FamRegular]   = '{'0,                 -times1[7],         -times1[7],         -times1[7]};
    table7[FamSharp]     = '{-times1[7],         -(times1[7] <<< 1), -times3[7],         -(times1[7] <<< 2)};
    table7[FamSmooth]    = '{'0,                 '0,                 '0,                 -times1[7]};
    table7[FamBilinear]  = '{'0,                 '0,                 '0,                 '0};
  end

  // select per tap
  product_t product_d [FilterTaps];
  product_t product_q [FilterTaps];

  always_comb begin
    product_d[0] = table0[family_i][half_phase];
    product_d[1] = table1[family_i][half_phase];
    product_d[2] = table2[family_i][half_phase];
    product_d[3] = table3[family_i][half_phase];
    product_d[4] = table4[family_i][half_phase];
    product_d[5] = table5[family_i][half_phase];
    product_d[6] = table6[family_i][half_phase];
    product_d[7] = table7[family_i][half_phase];
    if (impulse) begin
      for (int k = 0; k < FilterTaps; k++) begin
        product_d[k] = '0;
      end
      product_d[3] = times1[3] <<< 7;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i[0]) begin
      product_q <= product_d;
    end
  end

  // ==========================================================================
  // Stage 2: adder tree
  // ==========================================================================

  sum_t pair   [FilterTaps/2];
  sum_t half_d [2];
  sum_t half_q [2];

  for (genvar k = 0; k < FilterTaps / 2; k++) begin : g_pair
    assign pair[k] = sum_t'(product_q[2*k]) + sum_t'(product_q[2*k+1]);
  end

  assign half_d[0] = pair[0] + pair[1];
  assign half_d[1] = pair[2] + pair[3];

  always_ff @(posedge clk_i) begin
    if (load_i[1]) begin
      half_q <= half_d;
    end
  end

  // ==========================================================================
  // Stage 3: round, shift and clamp
  // ==========================================================================

  sum_t                       total;
  logic signed [ClampW-1:0]   scaled;
  logic                       above_max;
  logic [SampleW-1:0]         sample_d;
  logic [SampleW-1:0]         sample_q;

  assign total  = half_q[0] + half_q[1] + sum_t'(64);
  assign scaled = ClampW'(total >>> RoundShift);

  always_comb begin
    above_max = bd10_i ? (scaled[ClampW-2:10] != '0) : (scaled[ClampW-2:8] != '0);
    if (scaled[ClampW-1]) begin
      sample_d = '0;
    end else if (above_max) begin
      sample_d = bd10_i ? Max10 : Max8;
    end else begin
      sample_d = bd10_i ? scaled[SampleW-1:0] : SampleW'(scaled[7:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i[2]) begin
      sample_q <= sample_d;
    end
  end

  assign sample_o = sample_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef MME_NO_SVA
  sum_t unrounded;

  assign unrounded = half_q[0] + half_q[1];

  `MME_ASSERT(a_sum_range, !load_i[2] || (unrounded <= sum_t'(SumMax) && unrounded >= sum_t'(SumMin)),
              clk_i, rst_ni)
`endif

  `MME_ASSERT(a_control_known, !load_i[0] || !$isunknown({phase_i, family_i}), clk_i, rst_ni)

endmodule
