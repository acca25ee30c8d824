// ============================================================================
// mme_interp_lane.sv : one separable 8x8 interpolation lane
// ============================================================================

`include "mme_assert.svh"

module mme_interp_lane
  import mme_pkg::*;
  import mme_interp_pkg::*;
#(
    localparam int unsigned Latency = 1 + 2 * PassStages
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  interp_req_t req_i,
    output logic        valid_o,
    output interp_rsp_t rsp_o
);

  localparam int unsigned VerticalAt = 1 + PassStages;

  typedef struct packed {
    logic [2:0]            phase_y;
    family_e               family;
    logic                  bd10;
    logic [InterpTagW-1:0] tag;
  } control_t;

  // ==========================================================================
  // Input register and control pipeline
  // ==========================================================================

  logic        [Latency-1:0] valid_q;
  interp_req_t               req_q;
  control_t                  control_q[Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      req_q <= req_i;
    end
  end

  assign control_q[0] = '{
          phase_y: req_q.phase_y,
          family: req_q.family,
          bd10: req_q.bd10,
          tag: req_q.tag
      };

  for (genvar s = 1; s < Latency; s++) begin : g_control
    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) begin
        control_q[s] <= control_q[s-1];
      end
    end
  end

  // ==========================================================================
  // Select decode
  // ==========================================================================

  // Each line keeps its own registered copy of the decoded select.
  filter_select_t across_select;
  filter_select_t down_select;

  assign across_select = SelectTable[{req_q.family, req_q.phase_x}];
  assign down_select = SelectTable[{
    control_q[VerticalAt-1].family, control_q[VerticalAt-1].phase_y
  }];

  // ==========================================================================
  // Horizontal pass
  // ==========================================================================

  // 15 rows of 8 columns, the intermediate held at 10 bits
  logic [InterpWin-1:0][BlockSize-1:0][SampleW-1:0] across;

  for (genvar r = 0; r < InterpWin; r++) begin : g_row
    mme_interp_line u_line (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .load_i   (valid_q[PassStages-1:0]),
        .samples_i(req_q.window[r]),
        .select_i (across_select),
        .bd10_i   (req_q.bd10),
        .samples_o(across[r])
    );
  end

  // ==========================================================================
  // Vertical pass
  // ==========================================================================

  block8_t block;

  for (genvar c = 0; c < BlockSize; c++) begin : g_col
    logic [InterpWin-1:0][SampleW-1:0] column;
    logic [BlockSize-1:0][SampleW-1:0] column_out;

    for (genvar r = 0; r < InterpWin; r++) begin : g_in
      assign column[r] = across[r][c];
    end

    mme_interp_line u_line (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .load_i   (valid_q[VerticalAt+PassStages-2:VerticalAt-1]),
        .samples_i(column),
        .select_i (down_select),
        .bd10_i   (control_q[VerticalAt-1].bd10),
        .samples_o(column_out)
    );

    for (genvar r = 0; r < BlockSize; r++) begin : g_out
      assign block[r][c] = column_out[r];
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================

  assign valid_o     = valid_q[Latency-1];
  assign rsp_o.block = block;
  assign rsp_o.tag   = control_q[Latency-1].tag;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic window_8bit;

  always_comb begin
    window_8bit = 1'b1;
    for (int r = 0; r < InterpWin; r++) begin
      for (int c = 0; c < InterpWin; c++) begin
        window_8bit &= (req_i.window[r][c][SampleW-1:8] == '0);
      end
    end
  end

  `MME_ASSERT_KNOWN(a_valid_in_known, valid_i, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_valid_out_known, valid_o, clk_i, rst_ni)
  `MME_ASSERT(a_req_known, !valid_i || !$isunknown(req_i), clk_i, rst_ni)
  `MME_ASSERT(a_rsp_known, !valid_o || !$isunknown(rsp_o), clk_i, rst_ni)
  `MME_ASSERT(a_8bit_range, !valid_i || req_i.bd10 || window_8bit, clk_i, rst_ni)

endmodule
