// ============================================================================
// mme_axi_window.sv : pipelined session window check of one burst
// ============================================================================

`include "mme_assert.svh"

module mme_axi_window
  import mme_pkg::*;
#(
    parameter bit CheckWrite = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  axi_rd_req_t                  in_req_i,
    input  logic        [AxiClientW-1:0] in_client_i,

    input sess_cfg_t sess_cfg_i[NumSessions],

    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output axi_rd_req_t                  out_req_o,
    output logic        [AxiClientW-1:0] out_client_o,
    output logic                         out_pass_o
);

  localparam int unsigned BlockW = AxiAddrW - 6;
  localparam int unsigned NumWindows = 4;

  typedef logic [BlockW-1:0] block_t;

  // ==========================================================================
  // Stage control
  // ==========================================================================

  logic request_valid_q;
  logic config_valid_q;
  logic result_valid_q;
  logic request_ready;
  logic config_ready;
  logic result_ready;

  assign result_ready  = !result_valid_q || out_ready_i;
  assign config_ready  = !config_valid_q || result_ready;
  assign request_ready = !request_valid_q || config_ready;
  assign in_ready_o    = request_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      config_valid_q  <= 1'b0;
      result_valid_q  <= 1'b0;
    end else begin
      if (request_ready) request_valid_q <= in_valid_i;
      if (config_ready) config_valid_q <= request_valid_q;
      if (result_ready) result_valid_q <= config_valid_q;
    end
  end

  // ==========================================================================
  // Request register
  // ==========================================================================

  axi_rd_req_t                  request_q;
  logic        [AxiClientW-1:0] request_client_q;

  always_ff @(posedge clk_i) begin
    if (request_ready && in_valid_i) begin
      request_q        <= in_req_i;
      request_client_q <= in_client_i;
    end
  end

  // ==========================================================================
  // Session windows and burst extent
  // ==========================================================================

  axi_rd_req_t                  config_req_q;
  logic        [AxiClientW-1:0] config_client_q;
  window_t     [NumWindows-1:0] windows_q;
  block_t                       last_block_q;
  logic        [           3:0] block_span;
  block_t                       last_block;

  // 64-byte blocks from the first block to the one holding the last beat
  assign block_span = 4'(({1'b0, request_q.len[3:0]} + 5'(request_q.addr[5])) >> 1);
  assign last_block = request_q.addr[AxiAddrW-1:6] + block_t'(block_span);

  always_ff @(posedge clk_i) begin
    if (config_ready && request_valid_q) begin
      config_req_q    <= request_q;
      config_client_q <= request_client_q;
      windows_q       <= sess_cfg_i[request_q.session].windows;
      last_block_q    <= last_block;
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================

  logic   [NumWindows-1:0] hit;
  block_t                  first_block;

  assign first_block = config_req_q.addr[AxiAddrW-1:6];

  always_comb begin
    for (int n = 0; n < NumWindows; n++) begin
      hit[n] = (CheckWrite ? windows_q[n].write_en : windows_q[n].read_en)
               && (first_block >= windows_q[n].base_block)
               && (last_block_q <= windows_q[n].limit_block);
    end
  end

  axi_rd_req_t                  result_req_q;
  logic        [AxiClientW-1:0] result_client_q;
  logic                         result_pass_q;

  always_ff @(posedge clk_i) begin
    if (result_ready && config_valid_q) begin
      result_req_q    <= config_req_q;
      result_client_q <= config_client_q;
      result_pass_q   <= |hit;
    end
  end

  assign out_valid_o  = result_valid_q;
  assign out_req_o    = result_req_q;
  assign out_client_o = result_client_q;
  assign out_pass_o   = result_pass_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT_HANDSHAKE(a_out, out_valid_o, out_ready_i, {out_req_o, out_client_o, out_pass_o},
                        clk_i, rst_ni)
  `MME_ASSERT(a_len, !in_valid_i || (in_req_i.len < AxiLenW'(AxiMaxBeats)), clk_i, rst_ni)

endmodule
