// ============================================================================
// mme_interp.sv : two-lane subpel interpolator
// ============================================================================

`include "mme_assert.svh"

module mme_interp
  import mme_pkg::*;
#(
    localparam int unsigned NumLanes = 2,
    localparam int unsigned Latency  = 7
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic        [NumLanes-1:0] lane_valid_i,
    input  interp_req_t [NumLanes-1:0] lane_req_i,
    output logic        [NumLanes-1:0] lane_valid_o,
    output interp_rsp_t [NumLanes-1:0] lane_rsp_o
);

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    mme_interp_lane u_lane (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lane_valid_i[l]),
        .req_i  (lane_req_i[l]),
        .valid_o(lane_valid_o[l]),
        .rsp_o  (lane_rsp_o[l])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef MME_NO_SVA
  // A shadow of the issued requests, so the latency check has a known
  // history right after reset.
  logic [NumLanes-1:0][Latency-1:0] issued_q;
  logic [NumLanes-1:0]              issued_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        issued_q[l] <= {issued_q[l][Latency-2:0], lane_valid_i[l]};
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_due
    assign issued_due[l] = issued_q[l][Latency-1];
  end

  `MME_ASSERT(a_fixed_latency, lane_valid_o == issued_due, clk_i, rst_ni)
`endif

  `MME_ASSERT_KNOWN(a_valid_known, lane_valid_o, clk_i, rst_ni)

endmodule
