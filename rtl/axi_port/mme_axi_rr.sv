// ============================================================================
// mme_axi_rr.sv : round-robin arbiter for AXI port clients
// ============================================================================

`include "mme_assert.svh"

module mme_axi_rr #(
    parameter int unsigned Width = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] request_i,
    input  logic             advance_i,
    output logic [Width-1:0] grant_o
);

  // Requests strictly above the last winner come first.
  logic [Width-1:0] above_q;
  logic [Width-1:0] held_q;
  logic [Width-1:0] masked;
  logic [Width-1:0] masked_first;
  logic [Width-1:0] request_first;

  assign masked        = request_i & above_q;
  assign masked_first  = masked & (~masked + Width'(1));
  assign request_first = request_i & (~request_i + Width'(1));

  // A winner that was not taken keeps the grant, so its payload stays put.
  always_comb begin
    if ((held_q & request_i) != '0) begin
      grant_o = held_q;
    end else if (masked != '0) begin
      grant_o = masked_first;
    end else begin
      grant_o = request_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
      held_q  <= '0;
    end else if (advance_i && (request_i != '0)) begin
      above_q <= ~(grant_o | (grant_o - Width'(1)));
      held_q  <= '0;
    end else begin
      held_q <= grant_o;
    end
  end

  `MME_ASSERT(a_grant_onehot, $onehot0(grant_o), clk_i, rst_ni)
  `MME_ASSERT(a_grant_requested, (grant_o & ~request_i) == '0, clk_i, rst_ni)

endmodule
