// ============================================================================
// mme_interp_filter.sv : one 8-tap filter on shared sample multiples
// ============================================================================

`include "mme_assert.svh"

module mme_interp_filter
  import mme_pkg::*;
  import mme_interp_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic           [        1:0] load_i,
    input  multiples_t     [   Taps-1:0] multiples_i,
    input  filter_select_t               select_i,
    // Used by the last stage, so it must arrive one cycle after multiples_i.
    input  logic                         bd10_i,
    output logic           [SampleW-1:0] sample_o
);

  localparam int unsigned NumTerms = NumDigits + 1;
  localparam int unsigned ClampW = SumW - RoundShift;

  localparam logic [SampleW-1:0] Max8 = SampleW'(255);
  localparam logic [SampleW-1:0] Max10 = SampleW'(1023);

  typedef logic [SumW-1:0] sum_t;

  // Three words in, two out per compressor. The table holds the word count
  // entering each level of the carry-save tree.
  localparam int unsigned Levels = 6;
  localparam int unsigned LevelWords[Levels+1] = '{17, 12, 8, 6, 4, 3, 2};

  // ==========================================================================
  // Stage 2: digit products
  // ==========================================================================

  sum_t term[NumTerms];

  for (genvar n = 0; n < NumDigits; n++) begin : g_digit
    localparam int unsigned Tap = DigitTap[n];
    localparam int unsigned Shift = DigitShift * DigitWeight[n];

    logic [MultipleW-1:0] single;
    logic [MultipleW-1:0] double;
    logic [MultipleW-1:0] quad;
    logic [MultipleW-1:0] chosen;
    logic [MultipleW-1:0] signed_chosen;
    logic [          3:0] multiple;
    logic                 negate;

    assign multiple = select_i.digits[n].multiple & DigitMultiples[n];

    if (DigitSign[n] == SignMixed) begin : g_mixed
      assign negate = select_i.digits[n].negate;
    end else begin : g_fixed
      assign negate = (DigitSign[n] == SignNegative);
    end

    assign single = MultipleW'(multiples_i[Tap].single);
    assign double = single << 1;
    assign quad = single << 2;

    assign chosen = ({MultipleW{multiple[0]}} & single)
                  | ({MultipleW{multiple[1]}} & double)
                  | ({MultipleW{multiple[2]}} & multiples_i[Tap].triple)
                  | ({MultipleW{multiple[3]}} & quad);

    assign signed_chosen = chosen ^ {MultipleW{negate}};
    assign term[n] = sum_t'(signed_chosen) << Shift;
  end

  assign term[NumDigits] = select_i.offset;

  // ==========================================================================
  // Stage 2: carry-save tree and sum
  // ==========================================================================

  sum_t words[Levels+1][NumTerms]  /* verilator split_var */;

  for (genvar w = 0; w < NumTerms; w++) begin : g_leaf
    assign words[0][w] = term[w];
  end

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int unsigned Groups = LevelWords[l] / 3;
    localparam int unsigned Passed = LevelWords[l] % 3;

    for (genvar g = 0; g < Groups; g++) begin : g_csa
      sum_t a;
      sum_t b;
      sum_t c;

      assign a = words[l][3*g];
      assign b = words[l][3*g+1];
      assign c = words[l][3*g+2];

      assign words[l+1][2*g] = a ^ b ^ c;
      assign words[l+1][2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
    end

    for (genvar p = 0; p < Passed; p++) begin : g_pass
      assign words[l+1][2*Groups+p] = words[l][3*Groups+p];
    end

    for (genvar u = LevelWords[l+1]; u < NumTerms; u++) begin : g_unused
      assign words[l+1][u] = '0;
    end
  end

  sum_t total_d;
  sum_t total_q;

  assign total_d = words[Levels][0] + words[Levels][1];

  always_ff @(posedge clk_i) begin
    if (load_i[0]) begin
      total_q <= total_d;
    end
  end

  // ==========================================================================
  // Stage 3: shift and clamp
  // ==========================================================================

  logic signed [ ClampW-1:0] scaled;
  logic                      above_max;
  logic        [SampleW-1:0] sample_d;
  logic        [SampleW-1:0] sample_q;

  assign scaled = ClampW'(total_q >> RoundShift);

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
    if (load_i[1]) begin
      sample_q <= sample_d;
    end
  end

  assign sample_o = sample_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef MME_NO_SVA
  logic signed [SumW-1:0] signed_total;

  assign signed_total = total_q;

  `MME_ASSERT(
      a_sum_range,
      !load_i[1] || (signed_total <= SumW'(SumMax + Rounding) && signed_total >= SumW'(SumMin + Rounding)),
      clk_i, rst_ni)
`endif

  `MME_ASSERT(a_select_known, !load_i[0] || !$isunknown(select_i), clk_i, rst_ni)
  `MME_ASSERT(a_bd10_known, !load_i[1] || !$isunknown(bd10_i), clk_i, rst_ni)

endmodule
