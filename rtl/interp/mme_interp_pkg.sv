// ============================================================================
// mme_interp_pkg.sv : interpolator taps, digits and selects
// ============================================================================

package mme_interp_pkg;

  import mme_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Taps = 8;
  localparam int unsigned LineSamples = InterpWin;
  localparam int unsigned LineOutputs = BlockSize;
  localparam int unsigned NumFamilies = 4;
  localparam int unsigned NumPhases = 8;
  localparam int unsigned HalfPhases = 4;
  localparam int unsigned PassStages = 3;
  localparam int unsigned NumSelects = NumFamilies * NumPhases;

  localparam int unsigned MultipleW = SampleW + 2;
  localparam int unsigned NumDigits = 16;
  localparam int unsigned DigitShift = 3;
  localparam int unsigned DigitMax = 4;
  localparam int unsigned SumW = 19;
  localparam int unsigned RoundShift = 7;
  localparam int Rounding = 64;

  // Bounds of a filter sum over every family and phase (10-bit samples)
  localparam int SumMax = 186186;
  localparam int SumMin = -55242;

  // ==========================================================================
  // Taps
  // ==========================================================================

  // Phases 1/8 to 1/2 of each family, in the order of family_e
  localparam int HalfTaps[NumFamilies][HalfPhases][Taps] = '{
      '{
          '{-1, 3, -10, 122, 18, -6, 2, 0},
          '{-1, 4, -16, 112, 37, -11, 4, -1},
          '{-1, 5, -19, 97, 58, -16, 5, -1},
          '{-1, 6, -19, 78, 78, -19, 6, -1}
      },
      '{
          '{-2, 5, -13, 125, 17, -6, 3, -1},
          '{-4, 9, -20, 115, 37, -13, 6, -2},
          '{-4, 10, -24, 100, 59, -19, 9, -3},
          '{-4, 11, -23, 80, 80, -23, 11, -4}
      },
      '{
          '{-2, -2, 29, 63, 41, 2, -3, 0},
          '{-2, -3, 24, 62, 46, 5, -4, 0},
          '{-1, -4, 18, 59, 51, 9, -4, 0},
          '{-1, -4, 14, 55, 55, 14, -4, -1}
      },
      '{
          '{0, 0, 0, 112, 16, 0, 0, 0},
          '{0, 0, 0, 96, 32, 0, 0, 0},
          '{0, 0, 0, 80, 48, 0, 0, 0},
          '{0, 0, 0, 64, 64, 0, 0, 0}
      }
  };

  function automatic int tap_of(int family, int phase, int k);
    if (phase == 0) begin
      return (k == 3) ? 128 : 0;
    end
    if (phase <= int'(HalfPhases)) begin
      return HalfTaps[family][phase-1][k];
    end
    return HalfTaps[family][int'(NumPhases)-phase-1][int'(Taps)-1-k];
  endfunction

  // ==========================================================================
  // Radix-8 digits
  // ==========================================================================

  // Each tap is recoded into digits in -4..4 of weight 8^n, so a product is
  // a sum of one, two, three or four times a sample. Taps 3 and 4 reach 128
  // and take three digits, taps 0 and 7 take one.
  localparam int unsigned DigitTap[NumDigits] = '{0, 1, 1, 2, 2, 3, 3, 3, 4, 4, 4, 5, 5, 6, 6, 7};
  localparam int unsigned DigitWeight[NumDigits] = '{
      0,
      0,
      1,
      0,
      1,
      0,
      1,
      2,
      0,
      1,
      2,
      0,
      1,
      0,
      1,
      0
  };

  // Multiples and signs that each digit takes over every family and phase.
  // Lines and filters build only these, and the line checks every select
  // against them.
  typedef enum logic [1:0] {
    SignMixed    = 2'd0,
    SignPositive = 2'd1,
    SignNegative = 2'd2
  } digit_sign_e;

  localparam logic [3:0] DigitMultiples[NumDigits] = '{
      4'b1111,
      4'b1111,
      4'b0001,
      4'b1111,
      4'b1111,
      4'b1111,
      4'b1111,
      4'b0011,
      4'b1111,
      4'b1111,
      4'b0011,
      4'b1111,
      4'b1111,
      4'b1111,
      4'b0001,
      4'b1111
  };
  localparam digit_sign_e DigitSign[NumDigits] = '{
      SignNegative,
      SignMixed,
      SignPositive,
      SignMixed,
      SignMixed,
      SignMixed,
      SignMixed,
      SignPositive,
      SignMixed,
      SignMixed,
      SignPositive,
      SignMixed,
      SignMixed,
      SignMixed,
      SignPositive,
      SignNegative
  };

  // The multiple is one-hot in the order 1x, 2x, 3x, 4x and zero for a zero
  // digit. A negative digit inverts the multiple, and the select's offset
  // makes up the difference to the negation. A digit that is never positive
  // inverts even when zero, so its inversion needs no gate.
  typedef struct packed {
    logic       negate;
    logic [3:0] multiple;
  } digit_t;

  typedef struct packed {
    digit_t [NumDigits-1:0] digits;
    logic [SumW-1:0]        offset;
  } filter_select_t;

  typedef filter_select_t [NumSelects-1:0] select_table_t;

  // a sample and three times it
  typedef struct packed {
    logic [MultipleW-1:0] triple;
    logic [SampleW-1:0]   single;
  } multiples_t;

  function automatic filter_select_t make_select(int family, int phase);
    filter_select_t select;
    int             rest      [Taps];
    int             offset;
    int             digit;
    int             magnitude;
    int             k;
    bit             last;

    select = '0;
    offset = Rounding;
    for (int t = 0; t < int'(Taps); t++) begin
      rest[t] = tap_of(family, phase, t);
    end

    for (int n = 0; n < int'(NumDigits); n++) begin
      k    = int'(DigitTap[n]);
      last = (n == int'(NumDigits) - 1) || (int'(DigitTap[n+1]) != k);
      if (last) begin
        digit = rest[k];
      end else begin
        digit = ((rest[k] + int'(DigitMax)) & 7) - int'(DigitMax);
      end
      rest[k]   = (rest[k] - digit) / 8;
      magnitude = (digit < 0) ? -digit : digit;
      if (magnitude != 0) begin
        select.digits[n].multiple[magnitude-1] = 1'b1;
      end
      if (digit < 0 || DigitSign[n] == SignNegative) begin
        select.digits[n].negate = 1'b1;
        offset -= ((1 << MultipleW) - 1) << (DigitShift * DigitWeight[n]);
      end
    end

    select.offset = SumW'(offset);
    return select;
  endfunction

  // indexed by {family, phase}
  function automatic select_table_t make_select_table();
    select_table_t table_out;
    for (int f = 0; f < int'(NumFamilies); f++) begin
      for (int p = 0; p < int'(NumPhases); p++) begin
        table_out[f*int'(NumPhases)+p] = make_select(f, p);
      end
    end
    return table_out;
  endfunction

  localparam select_table_t SelectTable = make_select_table();

endpackage
