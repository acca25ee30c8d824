// ============================================================================
// mme_reset_sync.sv : reset synchronizer, async assert, sync release
// ============================================================================

module mme_reset_sync #(
    parameter int unsigned Stages = 3
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

endmodule
