// ============================================================================
// mme_coarse_row.sv : one averaged row of the coarse SAD array
// ============================================================================

`include "mme_assert.svh"

module mme_coarse_row
  import mme_pkg::*;
#(
    localparam int unsigned Lanes    = 16,
    localparam int unsigned Groups   = Lanes / 4,
    localparam int unsigned LaneSumW = SampleW + 2
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                source_load_i,
    input  avg_row_t                            source_i,
    input  logic     [ Lanes-1:0]               source_valid_i,
    input  avg_row_t                            window_i,
    output logic     [Groups-1:0][LaneSumW-1:0] sum_o
);

  // ==========================================================================
  // Input registers
  // ==========================================================================

  // Every input ends in a flop of this row, so the row can be built and laid
  // out alone and the scan's band multiplexer never drives logic inside it.
  avg_row_t             source_q;
  logic     [Lanes-1:0] source_valid_q;
  avg_row_t             window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q       <= '0;
      source_valid_q <= '0;
      window_q       <= '0;
    end else begin
      window_q <= window_i;
      if (source_load_i) begin
        source_q       <= source_i;
        source_valid_q <= source_valid_i;
      end
    end
  end

  // ==========================================================================
  // Absolute differences, four to a sum
  // ==========================================================================

  logic [ Lanes-1:0][ SampleW-1:0] difference;
  logic [Groups-1:0][LaneSumW-1:0] sum_d;
  logic [Groups-1:0][LaneSumW-1:0] sum_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      difference[lane] = !source_valid_q[lane] ? '0 :
                         (window_q[lane] > source_q[lane]) ? window_q[lane] - source_q[lane] :
                                                             source_q[lane] - window_q[lane];
    end
    for (int group = 0; group < Groups; group++) begin
      sum_d[group] = (LaneSumW'(difference[4*group])   + LaneSumW'(difference[4*group+1])) +
                     (LaneSumW'(difference[4*group+2]) + LaneSumW'(difference[4*group+3]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_d;
    end
  end

  assign sum_o = sum_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT_KNOWN(a_load_known, source_load_i, clk_i, rst_ni)
  `MME_ASSERT(a_masked_row, source_valid_q == '0 |=> sum_q == '0, clk_i, rst_ni)

endmodule
