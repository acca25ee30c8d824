// ============================================================================
// tb_mme_sched_check.sv : scheduling rule reference bound on the top
// ============================================================================

// The reference runs only with +sched_check, and +sched_trace prints every
// grant and quantum end with the rule state behind it. It takes the session
// configuration from the APB writes at the top's ports, in the cycle PREADY
// completes each write, and not from the register file. Like the SB counts
// and residency, the RECT bit of each session's current job is taken from
// the scheduler's inputs, so an SB of a RECT job is charged 988 beats.
/* verilator lint_off BLKSEQ */
module tb_mme_sched_check
  import mme_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic                sched_rst_ni,

  input logic                apb_psel_i,
  input logic                apb_penable_i,
  input logic                apb_pwrite_i,
  input logic [ApbAddrW-1:0] apb_paddr_i,
  input logic [ApbDataW-1:0] apb_pwdata_i,
  input logic [         3:0] apb_pstrb_i,
  input logic                apb_pready_i,
  input logic                apb_pslverr_i,

  input logic                enable_i,
  input logic                quiesce_i,
  input logic [QuantumW-1:0] sess_avail_i        [NumSessions],
  input logic                resident_i          [NumSessions],
  input logic                sess_rect_i         [NumSessions],
  input logic                sess_clear_i        [NumSessions],
  input logic                grant_valid_i,
  input logic                grant_ready_i,
  input grant_t              grant_i,
  input logic                quantum_end_valid_i,
  input grant_t              quantum_end_i
);

  localparam int unsigned SessionFirst = 'h1000;
  localparam int unsigned SessionLast  = 'h2FFF;

  // register offsets and reset values of the specification
  localparam int unsigned OffsetSched   = 'h00;
  localparam int unsigned OffsetLiveCap = 'h04;
  localparam int unsigned OffsetBwRate  = 'h08;
  localparam int unsigned OffsetBwDepth = 'h0C;
  localparam logic [31:0] SchedReset    = 32'h0000_0100;
  localparam logic [31:0] LiveCapReset  = 32'h0000_0840;
  localparam logic [31:0] BwRateReset   = 32'h0000_0000;
  localparam logic [31:0] BwDepthReset  = 32'h000F_FFFF;

  // ==========================================================================
  // Configuration as written
  // ==========================================================================

  sess_cfg_t shadow  [NumSessions];
  sess_cfg_t written [NumSessions];

  function automatic void write_field(int unsigned session, int unsigned offset, logic [31:0] data);
    case (offset)
      OffsetSched: begin
        shadow[session].sess_class     = sess_class_e'(data[0]);
        shadow[session].priority_level = data[7:4];
        shadow[session].weight         = data[15:8];
      end
      OffsetLiveCap: begin
        shadow[session].live_cap   = data[7:0];
        shadow[session].live_depth = data[11:8];
      end
      OffsetBwRate:  shadow[session].bw_rate = data[BwRateW-1:0];
      OffsetBwDepth: shadow[session].bw_depth = data[BwDepthW-1:0];
      default: ;
    endcase
  endfunction

  // A refused write changes nothing, so only writes completed without
  // PSLVERR and with every byte strobe are taken. The reference reads the
  // result from the cycle after the write.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        shadow[s] = '0;
        write_field(s, OffsetSched, SchedReset);
        write_field(s, OffsetLiveCap, LiveCapReset);
        write_field(s, OffsetBwRate, BwRateReset);
        write_field(s, OffsetBwDepth, BwDepthReset);
      end
    end else if (apb_psel_i && apb_penable_i && apb_pready_i && apb_pwrite_i && !apb_pslverr_i
                 && apb_pstrb_i == 4'hF && int'(apb_paddr_i) >= SessionFirst
                 && int'(apb_paddr_i) <= SessionLast) begin
      write_field((int'(apb_paddr_i) - SessionFirst) / 'h100, int'(apb_paddr_i) % 'h100, apb_pwdata_i);
    end
    for (int s = 0; s < NumSessions; s++) written[s] <= shadow[s];
  end

  // ==========================================================================
  // Reference
  // ==========================================================================

  tb_mme_sched_ref #(
    .NumSess(NumSessions)
  ) u_ref (
    .clk_i              (clk_i),
    .rst_ni             (sched_rst_ni),
    .sess_cfg_i         (written),
    .enable_i           (enable_i),
    .quiesce_i          (quiesce_i),
    .sess_avail_i       (sess_avail_i),
    .resident_i         (resident_i),
    .sess_rect_i        (sess_rect_i),
    .sess_clear_i       (sess_clear_i),
    .grant_valid_i      (grant_valid_i),
    .grant_ready_i      (grant_ready_i),
    .grant_i            (grant_i),
    .quantum_end_valid_i(quantum_end_valid_i),
    .quantum_end_i      (quantum_end_i)
  );

endmodule

bind mme_top tb_mme_sched_check sched_check_bind (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .sched_rst_ni       (rst_n),
  .apb_psel_i         (apb_psel_i),
  .apb_penable_i      (apb_penable_i),
  .apb_pwrite_i       (apb_pwrite_i),
  .apb_paddr_i        (apb_paddr_i),
  .apb_pwdata_i       (apb_pwdata_i),
  .apb_pstrb_i        (apb_pstrb_i),
  .apb_pready_i       (apb_pready_o),
  .apb_pslverr_i      (apb_pslverr_o),
  .enable_i           (enable),
  .quiesce_i          (quiesce),
  .sess_avail_i       (sched_avail),
  .resident_i         (sched_resident),
  .sess_rect_i        (sched_rect),
  .sess_clear_i       (sched_clear),
  .grant_valid_i      (grant_valid),
  .grant_ready_i      (grant_ready),
  .grant_i            (grant),
  .quantum_end_valid_i(quantum_end_valid),
  .quantum_end_i      (quantum_end)
);
