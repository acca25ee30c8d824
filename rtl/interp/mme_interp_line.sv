// ============================================================================
// mme_interp_line.sv : eight filters sharing one line of samples
// ============================================================================

`include "mme_assert.svh"

module mme_interp_line
  import mme_pkg::*;
  import mme_interp_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic           [ PassStages-1:0]              load_i,
    // samples_i, select_i and bd10_i arrive together
    input  logic           [LineSamples-1:0][SampleW-1:0] samples_i,
    input  filter_select_t                                select_i,
    input  logic                                          bd10_i,
    output logic           [LineOutputs-1:0][SampleW-1:0] samples_o
);

  // ==========================================================================
  // Stage 1: shared multiples and select copy
  // ==========================================================================

  multiples_t     [LineSamples-1:0] multiples_d;
  multiples_t     [LineSamples-1:0] multiples_q;
  filter_select_t                   select_d;
  filter_select_t                   select_q;
  logic           [            1:0] bd10_q;

  for (genvar s = 0; s < LineSamples; s++) begin : g_multiple
    assign multiples_d[s].single = samples_i[s];
    assign multiples_d[s].triple = (MultipleW'(samples_i[s]) << 1) + MultipleW'(samples_i[s]);
  end

  // Select bits that no family or phase sets are left out of the copy.
  assign select_d.offset = select_i.offset;

  for (genvar n = 0; n < NumDigits; n++) begin : g_select
    assign select_d.digits[n].multiple = select_i.digits[n].multiple & DigitMultiples[n];

    if (DigitSign[n] == SignMixed) begin : g_mixed
      assign select_d.digits[n].negate = select_i.digits[n].negate;
    end else begin : g_fixed
      assign select_d.digits[n].negate = (DigitSign[n] == SignNegative);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i[0]) begin
      multiples_q <= multiples_d;
      select_q    <= select_d;
      bd10_q[0]   <= bd10_i;
    end
    if (load_i[1]) begin
      bd10_q[1] <= bd10_q[0];
    end
  end

  // ==========================================================================
  // Filters
  // ==========================================================================

  for (genvar o = 0; o < LineOutputs; o++) begin : g_filter
    mme_interp_filter u_filter (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .load_i     (load_i[PassStages-1:1]),
        .multiples_i(multiples_q[o+Taps-1:o]),
        .select_i   (select_q),
        .bd10_i     (bd10_q[1]),
        .sample_o   (samples_o[o])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar n = 0; n < NumDigits; n++) begin : g_check
    logic sign_ok;

    if (DigitSign[n] == SignMixed) begin : g_mixed
      assign sign_ok = !select_i.digits[n].negate || (select_i.digits[n].multiple != '0);
    end else begin : g_fixed
      assign sign_ok = (select_i.digits[n].negate == (DigitSign[n] == SignNegative));
    end

    `MME_ASSERT(a_digit_onehot, !load_i[0] || $onehot0(select_i.digits[n].multiple), clk_i, rst_ni)
    `MME_ASSERT(a_digit_multiple,
                !load_i[0] || ((select_i.digits[n].multiple & ~DigitMultiples[n]) == '0), clk_i,
                rst_ni)
    `MME_ASSERT(a_digit_sign, !load_i[0] || sign_ok, clk_i, rst_ni)
  end

  `MME_ASSERT(a_samples_known, !load_i[0] || !$isunknown({samples_i, bd10_i}), clk_i, rst_ni)

endmodule
