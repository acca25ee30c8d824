// ============================================================================
// mme_axi_fault.sv : per-session pending fault slots
// ============================================================================

`include "mme_assert.svh"

module mme_axi_fault
  import mme_pkg::*;
#(
    parameter int unsigned NumSources = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   source_valid_i[NumSources],
    input fault_t source_fault_i[NumSources],

    input mme_ctrl_pkg::job_slots_t [NumSessions-1:0] killed_i,
    input logic                                       done_valid_i,
    input mme_ctrl_pkg::job_done_t                    done_i,

    output logic   fault_valid_o,
    input  logic   fault_ready_i,
    output fault_t fault_o,

    output logic pending_o[NumSessions]
);

  localparam int unsigned JobWindow = mme_ctrl_pkg::JobWindow;
  localparam int unsigned JobWindowW = mme_ctrl_pkg::JobWindowW;

  typedef struct packed {
    logic [JobSeqW-1:0] job_seq;
    err_e               code;
    logic               write;
    logic               completion;
  } slot_t;

  // seq a is older than seq b within half the sequence space
  function automatic logic seq_older(logic [JobSeqW-1:0] a, logic [JobSeqW-1:0] b);
    logic [JobSeqW-1:0] difference;
    difference = a - b;
    return difference[JobSeqW-1];
  endfunction

  // ==========================================================================
  // Faults the descriptor engine drops
  // ==========================================================================

  // The port holds one fault per session, so it must never hold one that the
  // descriptor engine will drop while a live job's fault is lost behind it.
  // The engine's killed bits, one per job slot, and the completions issued
  // tell such faults apart. A write of a job whose completion has been
  // issued can only be the completion write, because every record and
  // averaged write of a job has its response before that, so it is marked
  // as a completion fault when it arrives.
  logic  [NumSessions-1:0] slot_valid_q;
  slot_t                   slot_q            [NumSessions];
  logic  [    JobSeqW-1:0] done_last_q       [NumSessions];
  logic  [NumSessions-1:0] slot_dead;
  logic  [NumSessions-1:0] slot_live;
  logic  [ NumSources-1:0] source_completion;
  logic  [ NumSources-1:0] source_live;

  // completions issued, in job order per session
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        done_last_q[s] <= '1;
      end
    end else if (done_valid_i) begin
      done_last_q[done_i.session] <= done_i.job_seq;
    end
  end

  // A read is live only for the JobWindow jobs after the last completion.
  function automatic logic fault_dead(logic [JobWindow-1:0] killed, logic [JobSeqW-1:0] done_last,
                                      logic [JobSeqW-1:0] job_seq, logic write, logic completion);
    logic [JobSeqW-1:0] distance;
    distance = job_seq - done_last - JobSeqW'(1);
    if (completion) return 1'b0;
    if (killed[job_seq[JobWindowW-1:0]]) return 1'b1;
    return !write && distance >= JobSeqW'(JobWindow);
  endfunction

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      slot_dead[s] = fault_dead(killed_i[s], done_last_q[s], slot_q[s].job_seq, slot_q[s].write,
                                slot_q[s].completion);
      slot_live[s] = slot_valid_q[s] && !slot_dead[s];
    end
    for (int k = 0; k < NumSources; k++) begin
      logic [SessionW-1:0] session;
      session = source_fault_i[k].session;
      source_completion[k] = source_fault_i[k].write &&
                             (source_fault_i[k].job_seq == done_last_q[session]);
      source_live[k] = source_valid_i[k] && !fault_dead(
        killed_i[session],
        done_last_q[session],
        source_fault_i[k].job_seq,
        source_fault_i[k].write,
        source_completion[k]
      );
    end
  end

  // ==========================================================================
  // Merge of new faults
  // ==========================================================================

  // A session keeps one pending fault. Of several, the oldest job's fault is
  // kept, and a tie keeps the earlier one. The descriptor engine would kill
  // the younger jobs with the older fault anyway and then drop their faults,
  // so nothing it acts on is lost.
  logic [NumSources-1:0] source_win;

  always_comb begin
    for (int k = 0; k < NumSources; k++) begin
      logic [SessionW-1:0] session;
      session = source_fault_i[k].session;
      source_win[k] = source_live[k];
      if (slot_live[session] && !seq_older(
              source_fault_i[k].job_seq, slot_q[session].job_seq
          )) begin
        source_win[k] = 1'b0;
      end
      for (int j = 0; j < NumSources; j++) begin
        if (j != k && source_live[j] && (source_fault_i[j].session == session) && (seq_older(
                source_fault_i[j].job_seq, source_fault_i[k].job_seq
            ) || ((source_fault_i[j].job_seq == source_fault_i[k].job_seq) && (j < k)))) begin
          source_win[k] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Drain to the descriptor engine
  // ==========================================================================

  logic                     out_valid_q;
  fault_t                   out_q;
  logic                     out_load;
  logic   [NumSessions-1:0] drain_grant;
  slot_t                    drain_slot;
  logic   [   SessionW-1:0] drain_session;

  assign out_load = (slot_live != '0) && (!out_valid_q || fault_ready_i);

  mme_axi_rr #(
      .Width(NumSessions)
  ) u_drain_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(slot_live),
      .advance_i(out_load),
      .grant_o  (drain_grant)
  );

  always_comb begin
    drain_slot    = '0;
    drain_session = '0;
    for (int s = 0; s < NumSessions; s++) begin
      if (drain_grant[s]) begin
        drain_slot    = slot_q[s];
        drain_session = SessionW'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (fault_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q.session    <= drain_session;
      out_q.job_seq    <= drain_slot.job_seq;
      out_q.code       <= drain_slot.code;
      out_q.write      <= drain_slot.write;
      out_q.completion <= drain_slot.completion;
    end
  end

  assign fault_valid_o = out_valid_q;
  assign fault_o       = out_q;

  // ==========================================================================
  // Slots
  // ==========================================================================

  // A winning fault is written in the cycle its slot drains, so it stays. A
  // slot whose job has been killed since it was written is emptied.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if ((out_load && drain_grant[s]) || slot_dead[s]) begin
          slot_valid_q[s] <= 1'b0;
        end
      end
      for (int k = 0; k < NumSources; k++) begin
        if (source_win[k]) begin
          slot_valid_q[source_fault_i[k].session] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumSources; k++) begin
      if (source_win[k]) begin
        slot_q[source_fault_i[k].session].job_seq    <= source_fault_i[k].job_seq;
        slot_q[source_fault_i[k].session].code       <= source_fault_i[k].code;
        slot_q[source_fault_i[k].session].write      <= source_fault_i[k].write;
        slot_q[source_fault_i[k].session].completion <= source_completion[k];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      pending_o[s] = slot_valid_q[s] || (out_valid_q && (out_q.session == SessionW'(s)));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [NumSessions-1:0] win_sessions;
  logic [NumSessions-1:0] live_sessions;

  always_comb begin
    win_sessions  = '0;
    live_sessions = '0;
    for (int k = 0; k < NumSources; k++) begin
      if (source_win[k]) begin
        win_sessions[source_fault_i[k].session] = 1'b1;
      end
      if (source_live[k]) begin
        live_sessions[source_fault_i[k].session] = 1'b1;
      end
    end
  end

  `MME_ASSERT_HANDSHAKE(a_out, fault_valid_o, fault_ready_i, fault_o, clk_i, rst_ni)
  `MME_ASSERT(a_one_win_per_session, $countones(source_win) == $countones(win_sessions), clk_i,
              rst_ni)
  `MME_ASSERT(a_drain_onehot, $onehot0(drain_grant), clk_i, rst_ni)
  `MME_ASSERT(a_drain_live, (drain_grant & ~slot_live) == '0, clk_i, rst_ni)
  `MME_ASSERT(a_empty_slot_taken, (live_sessions & ~slot_live & ~win_sessions) == '0, clk_i, rst_ni)

endmodule
