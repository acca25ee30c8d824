// ============================================================================
// mme_sched_adapter.sv : scheduler netlist behind its RTL ports
// ============================================================================

// Synthesis flattens every unpacked array port into one vector with element
// 0 in the top bits, the order of a left-to-right stream, so the arrays are
// streamed into the netlist's ports unchanged.
module mme_sched
  import mme_pkg::*;
#(
    parameter int unsigned NumSess = NumSessions
) (
    input logic clk_i,
    input logic rst_ni,

    input sess_cfg_t                sess_cfg_i  [NumSess],
    input logic                     enable_i,
    input logic                     quiesce_i,
    input logic      [QuantumW-1:0] sess_avail_i[NumSess],
    input logic                     resident_i  [NumSess],
    input logic                     sess_rect_i [NumSess],
    input logic                     sess_clear_i[NumSess],

    output logic   grant_valid_o,
    input  logic   grant_ready_i,
    output grant_t grant_o,

    input logic   quantum_end_valid_i,
    input grant_t quantum_end_i
);

  logic [NumSess*$bits(sess_cfg_t)-1:0] sess_cfg;
  logic [         NumSess*QuantumW-1:0] sess_avail;
  logic [                  NumSess-1:0] resident;
  logic [                  NumSess-1:0] sess_rect;
  logic [                  NumSess-1:0] sess_clear;

  assign sess_cfg   = {>>{sess_cfg_i}};
  assign sess_avail = {>>{sess_avail_i}};
  assign resident   = {>>{resident_i}};
  assign sess_rect  = {>>{sess_rect_i}};
  assign sess_clear = {>>{sess_clear_i}};

  mme_sched_netlist u_netlist (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sess_cfg_i         (sess_cfg),
      .enable_i           (enable_i),
      .quiesce_i          (quiesce_i),
      .sess_avail_i       (sess_avail),
      .resident_i         (resident),
      .sess_rect_i        (sess_rect),
      .sess_clear_i       (sess_clear),
      .grant_valid_o      (grant_valid_o),
      .grant_ready_i      (grant_ready_i),
      .grant_o            (grant_o),
      .quantum_end_valid_i(quantum_end_valid_i),
      .quantum_end_i      (quantum_end_i)
  );

endmodule
