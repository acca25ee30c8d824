// ============================================================================
// mme_ctrl_pkg.sv : types shared by registers, descriptors and results
// ============================================================================

// Each control unit uses part of the package, so unused parameters are waived.
/* verilator lint_off UNUSEDPARAM */
package mme_ctrl_pkg;

  import mme_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned JobWindow = 4;
  localparam int unsigned JobWindowW = $clog2(JobWindow);
  localparam int unsigned TokCountW = 8;
  localparam int unsigned RingMaxLog2 = 10;

  // one bit per job slot of a session
  typedef logic [JobWindow-1:0] job_slots_t;

  // ==========================================================================
  // Events between the control units
  // ==========================================================================

  typedef struct packed {
    logic [SessionW-1:0] session;
    sess_cmd_e           cmd;
  } sess_cmd_t;

  typedef struct packed {
    logic [SessionW-1:0] session;
    logic [JobSeqW-1:0]  job_seq;
  } job_done_t;

  // ==========================================================================
  // Result writer
  // ==========================================================================

  localparam int unsigned PartBeatLast = 22;
  localparam int unsigned NumRecSlots = 2;
  localparam int unsigned RecCountW = SbIdxW + 1;

  typedef struct packed {
    logic [SbColW-1:0] sb_x;
    logic [SbRowW-1:0] sb_y;
    logic [31:0]       tag;
  } record_header_t;

  typedef struct packed {
    err_e                 status;
    logic [RecCountW-1:0] records;
    logic [31:0]          tag;
    logic [RingIdxW-1:0]  desc_index;
  } cpl_payload_t;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [SessionW-1:0] session;
    logic [JobSeqW-1:0]  job_seq;
    cpl_payload_t        payload;
  } cpl_req_t;

  // ==========================================================================
  // Descriptor engine session state
  // ==========================================================================

  typedef struct packed {
    sess_state_e          state;
    err_e                 error;
    logic [RingIdxW-1:0]  head;
    logic [JobSeqW-1:0]   next_seq;
    logic [JobSeqW-1:0]   issue_seq;
    logic [JobSeqW-1:0]   done_seq;
    logic [SbColW-1:0]    pos_x;
    logic [SbRowW-1:0]    pos_y;
    logic [SbIdxW-1:0]    pos_index;
    logic [SbIdxW-1:0]    sbs_left;
    logic [SbIdxW-1:0]    pend_total;
    logic                 bad;
    // per job slot (sequence number mod JobWindow), kept until the slot is
    // admitted again
    logic [JobWindow-1:0] killed;
    err_e [JobWindow-1:0] kill_code;
    logic [TokCountW-1:0] tokens;
  } desc_sess_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // ring index mod 2^N, with N outside 1..10 taken as 1
  function automatic logic [RingIdxW-1:0] ring_slot(logic [RingIdxW-1:0] index,
                                                    logic [RingLog2W-1:0] ring_log2);
    logic [RingLog2W-1:0] log2_eff;
    logic [ RingIdxW-1:0] mask;
    log2_eff = (ring_log2 >= RingLog2W'(1) && ring_log2 <= RingLog2W'(RingMaxLog2)) ?
               ring_log2 : RingLog2W'(1);
    mask = ~(RingIdxW'('1) << log2_eff);
    return index & mask;
  endfunction

  // kill broadcast rule for a held token
  function automatic sb_token_t apply_kill(sb_token_t token, logic kill_valid, kill_t kill);
    sb_token_t result;
    result = token;
    if (kill_valid && kill_hits(kill, token.job.session, token.job.job_seq)) begin
      result.kill = 1'b1;
      if (token.kind == TokJobEnd) begin
        result.status = killed_status(token.status, token.job.job_seq, kill);
      end
    end
    return result;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
