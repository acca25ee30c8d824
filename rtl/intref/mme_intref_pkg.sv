// ============================================================================
// mme_intref_pkg.sv : integer refinement pipeline types
// ============================================================================

package mme_intref_pkg;

  import mme_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned RowGroups = SbSize / PortRows;
  localparam int unsigned RowGroupW = $clog2(RowGroups);
  localparam int unsigned CheckRowW = $clog2(SbSize);
  localparam int unsigned CandIdxW = $clog2(NumCands);
  localparam int unsigned QuadIdxW = $clog2(NumQuads);
  localparam int unsigned NumChecks = NumCands + NumQuads;
  localparam int unsigned CheckIdxW = $clog2(NumChecks);
  localparam int unsigned BlockCols = SbSize / BlockSize;
  localparam int unsigned SearchRadius = 4;
  localparam int unsigned RegionMargin = 8;
  localparam int unsigned ShiftSteps = 2 * SearchRadius + 1;
  localparam int unsigned ShiftW = $clog2(ShiftSteps);
  localparam int unsigned CountW = $clog2(SbSize + 1);
  localparam int unsigned CostSumW = CostEntryW + 1;
  localparam int unsigned CostShift = 8;
  localparam int unsigned CostTermW = LambdaW + CostSumW - CostShift;
  localparam int unsigned BoundW = IntMvW + 1;
  localparam int unsigned NumQuarters = 4;
  localparam int unsigned QuarterW = $clog2(NumQuarters);
  localparam int unsigned BlockRowW = BlockNumW - QuarterW;

  // signed bounds wide enough for a center plus or minus the radius
  typedef logic signed [BoundW-1:0] bound_t;

  // SAD widths per partition size (10-bit samples)
  localparam int unsigned Sad8W = 16;
  localparam int unsigned Sad16W = 18;
  localparam int unsigned Sad32W = 20;
  localparam int unsigned Sad64W = SadW;

  // SAD widths per rectangle size, tall and wide alike
  localparam int unsigned Sad16x8W = Sad8W + 1;
  localparam int unsigned Sad32x16W = Sad16W + 1;
  localparam int unsigned Sad64x32W = Sad32W + 1;

  // first partition index of each size
  localparam int unsigned Part32Base = 1;
  localparam int unsigned Part16Base = 5;
  localparam int unsigned Part8Base = 21;
  localparam int unsigned Part64x32Base = 85;
  localparam int unsigned Part32x64Base = 87;
  localparam int unsigned Part32x16Base = 89;
  localparam int unsigned Part16x32Base = 97;
  localparam int unsigned Part16x8Base = 105;
  localparam int unsigned Part8x16Base = 137;

  // ==========================================================================
  // Pipeline tag
  // ==========================================================================

  // Travels with every read through the datapath. Index b of the per-quarter
  // fields belongs to array columns 16 b to 16 b + 15. The quarters of a half
  // differ only in a block pass, and the halves in a quadrant pass. The cost
  // fields are filled from the third stage on.
  typedef struct packed {
    logic                                  check;
    logic                                  first;
    logic                                  last;
    logic                                  quad;
    logic                                  block;
    logic [CheckRowW-1:0]                  row;
    logic [CheckIdxW-1:0]                  cand;
    logic [NumQuarters-1:0]                live;
    part_region_e [NumQuarters-1:0]        region;
    int_mv_t [NumQuarters-1:0]             vec;
    logic [NumQuarters-1:0][ShiftW-1:0]    shift;
    logic [NumQuarters-1:0][CostSumW-1:0]  cost_sum;
    logic [NumQuarters-1:0][CostTermW-1:0] cost_term;
  } meta_t;

  // ==========================================================================
  // Ordering key
  // ==========================================================================

  // One unsigned compare gives lower J, then lower C, then lower vy, then
  // lower vx. The vector sign bits are flipped to make them offset binary.
  typedef struct packed {
    logic [CostW-1:0]    cost;
    logic [CostSumW-1:0] cost_sum;
    logic [IntMvW-1:0]   y;
    logic [IntMvW-1:0]   x;
  } key_t;

  function automatic key_t make_key(logic [CostW-1:0] cost, logic [CostSumW-1:0] cost_sum,
                                    int_mv_t vec);
    key_t key;
    key.cost     = cost;
    key.cost_sum = cost_sum;
    key.y        = {~vec.y[IntMvW-1], vec.y[IntMvW-2:0]};
    key.x        = {~vec.x[IntMvW-1], vec.x[IntMvW-2:0]};
    return key;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int_mv_t key_vec(key_t key);
    int_mv_t vec;
    vec.y = {~key.y[IntMvW-1], key.y[IntMvW-2:0]};
    vec.x = {~key.x[IntMvW-1], key.x[IntMvW-2:0]};
    return vec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Kill broadcast
  // ==========================================================================

  function automatic sb_token_t apply_kill(sb_token_t tok, logic kill_valid, kill_t kill);
    sb_token_t result;
    result = tok;
    if (kill_valid && kill_hits(kill, tok.job.session, tok.job.job_seq)) begin
      result.kill = 1'b1;
      if (tok.kind == TokJobEnd) begin
        result.status = killed_status(tok.status, tok.job.job_seq, kill);
      end
    end
    return result;
  endfunction

endpackage
