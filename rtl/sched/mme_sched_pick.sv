// ============================================================================
// mme_sched_pick.sv : two-level priority and round-robin session pick
// ============================================================================

`include "mme_assert.svh"

module mme_sched_pick
  import mme_pkg::*;
#(
    parameter  int unsigned NumSess   = NumSessions,
    localparam int unsigned SessIdxW  = (NumSess > 1) ? $clog2(NumSess) : 1,
    localparam int unsigned GroupSize = (NumSess < 8) ? NumSess : 8,
    localparam int unsigned NumGroups = (NumSess + GroupSize - 1) / GroupSize
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 probe_i,
    input logic                 flush_i,
    input logic [  NumSess-1:0] live_token_i,
    input logic [  NumSess-1:0] vod_i,
    input logic [  NumSess-1:0] live_i,
    input logic [PriorityW-1:0] priority_i    [NumSess],
    input logic [ SessIdxW-1:0] vod_pointer_i,
    input logic [ SessIdxW-1:0] live_pointer_i,

    output logic                pick_valid_o,
    output logic                pick_found_o,
    output logic [SessIdxW-1:0] pick_session_o,
    output logic [         1:0] pick_kind_o
);

  localparam int unsigned LocalW = (GroupSize > 1) ? $clog2(GroupSize) : 1;
  localparam int unsigned KeyW = 1 + PriorityW + SessIdxW;

  localparam logic [1:0] KindToken = 2'd0;
  localparam logic [1:0] KindVod = 2'd1;
  localparam logic [1:0] KindLiveRr = 2'd2;

  typedef logic [KeyW-1:0] key_t;

  typedef struct packed {
    logic              masked_found;
    logic [LocalW-1:0] masked_index;
    logic              any_found;
    logic [LocalW-1:0] any_index;
  } rotate_t;

  // lowest set bit of a group, with and without the pointer mask
  function automatic rotate_t first_in_group(logic [GroupSize-1:0] request,
                                             logic [GroupSize-1:0] at_or_after);
    rotate_t result;
    result = '0;
    for (int i = GroupSize - 1; i >= 0; i--) begin
      if (request[i]) begin
        result.any_found = 1'b1;
        result.any_index = LocalW'(i);
      end
      if (request[i] && at_or_after[i]) begin
        result.masked_found = 1'b1;
        result.masked_index = LocalW'(i);
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Group level
  // ==========================================================================

  key_t    group_key_q   [NumGroups];
  rotate_t group_vod_q   [NumGroups];
  rotate_t group_live_q  [NumGroups];
  logic    group_probe_q;

  // Keys carry the inverted session number, so a larger key is the higher
  // priority and, between equal priorities, the lower session.
  always_ff @(posedge clk_i) begin
    for (int g = 0; g < NumGroups; g++) begin
      key_t                 keys         [GroupSize];
      logic [GroupSize-1:0] vod_request;
      logic [GroupSize-1:0] live_request;
      logic [GroupSize-1:0] vod_after;
      logic [GroupSize-1:0] live_after;
      for (int i = 0; i < GroupSize; i++) begin
        int unsigned s;
        s               = g * GroupSize + i;
        keys[i]         = '0;
        vod_request[i]  = 1'b0;
        live_request[i] = 1'b0;
        vod_after[i]    = 1'b0;
        live_after[i]   = 1'b0;
        if (s < NumSess) begin
          keys[i]         = live_token_i[s] ? {1'b1, priority_i[s], ~SessIdxW'(s)} : '0;
          vod_request[i]  = vod_i[s];
          live_request[i] = live_i[s];
          vod_after[i]    = (SessIdxW'(s) >= vod_pointer_i);
          live_after[i]   = (SessIdxW'(s) >= live_pointer_i);
        end
      end
      for (int level = 0; level < LocalW; level++) begin
        for (int i = 0; i < (GroupSize >> (level + 1)); i++) begin
          keys[i] = (keys[2*i] >= keys[2*i+1]) ? keys[2*i] : keys[2*i+1];
        end
      end
      group_key_q[g]  <= keys[0];
      group_vod_q[g]  <= first_in_group(vod_request, vod_after);
      group_live_q[g] <= first_in_group(live_request, live_after);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_probe_q <= 1'b0;
    end else begin
      group_probe_q <= probe_i && !flush_i;
    end
  end

  // ==========================================================================
  // Top level and class order
  // ==========================================================================

  key_t                top_key;
  logic                vod_found;
  logic [SessIdxW-1:0] vod_session;
  logic                live_found;
  logic [SessIdxW-1:0] live_session;

  always_comb begin
    top_key = '0;
    for (int g = 0; g < NumGroups; g++) begin
      if (group_key_q[g] > top_key) top_key = group_key_q[g];
    end
  end

  // Masked hits (at or after the pointer) win, then the lowest unmasked hit.
  always_comb begin
    vod_found    = 1'b0;
    vod_session  = '0;
    live_found   = 1'b0;
    live_session = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (group_vod_q[g].any_found) begin
        vod_found   = 1'b1;
        vod_session = SessIdxW'(g * GroupSize) + SessIdxW'(group_vod_q[g].any_index);
      end
      if (group_live_q[g].any_found) begin
        live_found   = 1'b1;
        live_session = SessIdxW'(g * GroupSize) + SessIdxW'(group_live_q[g].any_index);
      end
    end
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (group_vod_q[g].masked_found) begin
        vod_session = SessIdxW'(g * GroupSize) + SessIdxW'(group_vod_q[g].masked_index);
      end
      if (group_live_q[g].masked_found) begin
        live_session = SessIdxW'(g * GroupSize) + SessIdxW'(group_live_q[g].masked_index);
      end
    end
  end

  logic                pick_valid_q;
  logic                pick_found_q;
  logic [SessIdxW-1:0] pick_session_q;
  logic [         1:0] pick_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= group_probe_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    pick_found_q <= top_key[KeyW-1] || vod_found || live_found;
    if (top_key[KeyW-1]) begin
      pick_session_q <= ~top_key[SessIdxW-1:0];
      pick_kind_q    <= KindToken;
    end else if (vod_found) begin
      pick_session_q <= vod_session;
      pick_kind_q    <= KindVod;
    end else begin
      pick_session_q <= live_session;
      pick_kind_q    <= KindLiveRr;
    end
  end

  assign pick_valid_o   = pick_valid_q;
  assign pick_found_o   = pick_found_q;
  assign pick_session_o = pick_session_q;
  assign pick_kind_o    = pick_kind_q;

  `MME_ASSERT(a_pick_known, !pick_valid_q || !$isunknown({pick_found_q, pick_session_q}), clk_i,
              rst_ni)

endmodule
