// ============================================================================
// mme_intref_count.sv : check, search and block pass counters
// ============================================================================

`include "mme_assert.svh"

module mme_intref_count
  import mme_pkg::*;
  import mme_intref_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // control state
    input logic window_i,
    input logic check_i,
    input logic copy_i,
    input logic search_i,
    input logic issue_block_i,

    // windows: 0 around A in vectors, 1 and 2 per quadrant row in offsets
    input bound_t [2:0] low_x_i,
    input bound_t [2:0] high_x_i,
    input bound_t [2:0] low_y_i,
    input bound_t [2:0] high_y_i,
    input logic   [1:0] quad_row_live_i,

    output logic    [CheckIdxW-1:0] cand_o,
    output logic    [CheckRowW-1:0] check_row_o,
    output logic                    pass_o,
    output logic                    quad_row_o,
    output int_mv_t                 position_o,
    output logic    [RowGroupW-1:0] group_o,
    output logic                    first_o,
    output logic                    second_o,
    output logic                    check_last_o,
    output logic                    scan_last_o,
    output logic                    block_last_o
);

  localparam logic signed [IntMvW-1:0] Reach = IntMvW'(BlockRadius);

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic    [CheckIdxW-1:0] cand_q;
  logic    [CheckRowW-1:0] check_row_q;
  logic                    pass_q;
  logic                    quad_row_q;
  int_mv_t                 position_q;
  logic    [RowGroupW-1:0] group_q;
  logic                    first_q;
  logic                    second_q;
  logic    [          1:0] window;
  logic                    next_quad_row;
  logic                    cand_end;
  logic                    group_last;
  logic                    row_last;
  logic                    column_last;
  logic                    scan_last;
  logic                    step_last;

  // A check of a quadrant candidate reads the 32 rows of its quadrant only.
  assign cand_end      = (cand_q < CheckIdxW'(NumCands)) ?
                         (check_row_q == CheckRowW'(SbSize - 1)) :
                         (check_row_q[CheckRowW-2:0] == '1);
  assign check_last_o = cand_end && (cand_q == CheckIdxW'(NumChecks - 1));

  // window 0 is the square of A, windows 1 and 2 the quadrant rows
  assign window = pass_q ? {quad_row_q, !quad_row_q} : 2'b00;
  assign group_last    = pass_q ? (group_q[RowGroupW-2:0] == '1) :
                                  (group_q == RowGroupW'(RowGroups - 1));
  assign column_last = (bound_t'(position_q.x) == high_x_i[window]);
  assign row_last = (bound_t'(position_q.y) == high_y_i[window]);
  assign next_quad_row = pass_q || !quad_row_live_i[0];
  assign scan_last     = group_last && column_last && row_last &&
                         (pass_q ? (quad_row_q || !quad_row_live_i[1]) : (quad_row_live_i == 2'b00));

  // block pass: center, block row, position from (-1, -1) to (1, 1), row group
  assign step_last = (position_q.x == Reach) && (position_q.y == Reach);
  assign block_last_o = second_q && (group_q == '1) && step_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q      <= '0;
      check_row_q <= '0;
      pass_q      <= 1'b0;
      quad_row_q  <= 1'b0;
      group_q     <= '0;
      first_q     <= 1'b0;
      second_q    <= 1'b0;
    end else begin
      // candidate rows: five SB candidates of 64 rows, then Q0 and Q1 on
      // rows 0 to 31 and Q2 and Q3 on rows 32 to 63
      if (window_i) begin
        cand_q      <= '0;
        check_row_q <= '0;
      end else if (check_i) begin
        check_row_q <= check_row_q + CheckRowW'(1);
        if (cand_end) begin
          cand_q <= cand_q + CheckIdxW'(1);
          if (cand_q == CheckIdxW'(NumCands)) begin
            check_row_q <= '0;
          end else if (cand_q == CheckIdxW'(NumCands + 2)) begin
            check_row_q <= CheckRowW'(SbSize / 2);
          end
        end
      end

      // search positions: 16 row groups around A, then 8 per quadrant row,
      // then 4 per block row and position
      if (copy_i) begin
        pass_q     <= 1'b0;
        quad_row_q <= 1'b0;
        group_q    <= '0;
        first_q    <= 1'b1;
      end else if (search_i) begin
        group_q <= group_q + RowGroupW'(1);
        if (group_last) begin
          first_q <= 1'b0;
          if (pass_q) begin
            group_q <= {quad_row_q, 3'b000};
          end
          if (column_last && row_last) begin
            pass_q     <= 1'b1;
            quad_row_q <= next_quad_row;
            group_q    <= {next_quad_row, 3'b000};
          end
        end
        if (scan_last) begin
          group_q  <= '0;
          second_q <= 1'b0;
        end
      end else if (issue_block_i) begin
        group_q <= group_q + RowGroupW'(1);
        if (group_q[QuarterW-1:0] == '1 && !step_last) begin
          group_q[RowGroupW-1:QuarterW] <= group_q[RowGroupW-1:QuarterW];
        end
        if (group_q == '1 && step_last) begin
          second_q <= 1'b1;
        end
      end
    end
  end

  // Position within the clipped window, a vector around A, an offset from
  // both centers in a quadrant row and an offset from the block centers.
  always_ff @(posedge clk_i) begin
    if (copy_i) begin
      position_q.x <= IntMvW'(low_x_i[0]);
      position_q.y <= IntMvW'(low_y_i[0]);
    end else if (search_i && group_last) begin
      if (!column_last) begin
        position_q.x <= position_q.x + IntMvW'(1);
      end else if (!row_last) begin
        position_q.x <= IntMvW'(low_x_i[window]);
        position_q.y <= position_q.y + IntMvW'(1);
      end else begin
        position_q.x <= IntMvW'(low_x_i[{next_quad_row, !next_quad_row}]);
        position_q.y <= IntMvW'(low_y_i[{next_quad_row, !next_quad_row}]);
      end
      if (scan_last) begin
        position_q.x <= -Reach;
        position_q.y <= -Reach;
      end
    end else if (issue_block_i && group_q[QuarterW-1:0] == '1) begin
      if (position_q.x != Reach) begin
        position_q.x <= position_q.x + IntMvW'(1);
      end else begin
        position_q.x <= -Reach;
        position_q.y <= step_last ? -Reach : position_q.y + IntMvW'(1);
      end
    end
  end

  assign cand_o      = cand_q;
  assign check_row_o = check_row_q;
  assign pass_o      = pass_q;
  assign quad_row_o  = quad_row_q;
  assign position_o  = position_q;
  assign group_o     = group_q;
  assign first_o     = first_q;
  assign second_o    = second_q;
  assign scan_last_o = scan_last;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT(a_one_phase, $onehot0({window_i, check_i, copy_i, search_i, issue_block_i}), clk_i,
              rst_ni)
  `MME_ASSERT(a_block_step_x, !issue_block_i || (position_q.x >= -Reach && position_q.x <= Reach),
              clk_i, rst_ni)
endmodule
