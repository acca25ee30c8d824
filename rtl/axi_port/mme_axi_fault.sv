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

    input logic  kill_valid_i,
    input kill_t kill_i,
    input logic  sess_quiet_i[NumSessions],

    output logic   fault_valid_o,
    input  logic   fault_ready_i,
    output fault_t fault_o,

    output logic pending_o[NumSessions]
);

  typedef struct packed {
    logic [JobSeqW-1:0] job_seq;
    err_e               code;
    logic               write;
  } slot_t;

  // seq a is older than seq b within half the sequence space
  function automatic logic seq_older(logic [JobSeqW-1:0] a, logic [JobSeqW-1:0] b);
    logic [JobSeqW-1:0] difference;
    difference = a - b;
    return difference[JobSeqW-1];
  endfunction

  // ==========================================================================
  // Killed jobs
  // ==========================================================================

  // Each session keeps the range of its last kill, joined with the range
  // before it when the two touch. A read fault inside it belongs to a killed
  // job and changes nothing (a write fault there can still be a completion
  // write). The range is dropped once the session has no transfer in the port,
  // so that it does not outlive a pause in the session's traffic and meet
  // the sequence numbers of much later jobs.
  logic  [NumSessions-1:0] slot_valid_q;
  slot_t                   slot_q         [NumSessions];
  logic  [NumSessions-1:0] killed_valid_q;
  logic  [    JobSeqW-1:0] killed_first_q [NumSessions];
  logic  [    JobSeqW-1:0] killed_last_q  [NumSessions];
  logic  [NumSessions-1:0] killed_join;
  logic  [NumSessions-1:0] slot_dead;
  logic  [NumSessions-1:0] out_here;

  function automatic logic read_dead(fault_t fault, logic valid, logic [JobSeqW-1:0] first,
                                     logic [JobSeqW-1:0] last);
    return valid && !fault.write && seq_in_range(fault.job_seq, first, last);
  endfunction

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      killed_join[s] = killed_valid_q[s] &&
          seq_in_range(kill_i.seq_first, killed_first_q[s], killed_last_q[s] + JobSeqW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_valid_q <= '0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (kill_valid_i && (kill_i.session == SessionW'(s))) begin
          killed_valid_q[s] <= 1'b1;
        end else if (sess_quiet_i[s] && !slot_valid_q[s] && !out_here[s]) begin
          killed_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSessions; s++) begin
      if (kill_valid_i && (kill_i.session == SessionW'(s))) begin
        killed_first_q[s] <= killed_join[s] ? killed_first_q[s] : kill_i.seq_first;
        killed_last_q[s]  <= kill_i.seq_last;
      end
    end
  end

  // ==========================================================================
  // Merge of new faults
  // ==========================================================================

  // A session keeps one pending fault. A fault of a job that has not been
  // killed wins over a read fault of a killed job. Among faults of the same
  // kind the oldest job's is kept, and a tie keeps the earlier one. The
  // descriptor engine would kill the younger jobs with the older fault anyway
  // and then drop their faults, so nothing it acts on is lost.
  logic [NumSources-1:0] source_win;
  logic [NumSources-1:0] source_dead;

  // fault a is kept ahead of fault b
  function automatic logic ahead(logic [JobSeqW-1:0] a_seq, logic a_dead, logic [JobSeqW-1:0] b_seq,
                                 logic b_dead);
    return (b_dead && !a_dead) || ((a_dead == b_dead) && seq_older(a_seq, b_seq));
  endfunction

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      slot_dead[s] = killed_valid_q[s] && !slot_q[s].write &&
          seq_in_range(slot_q[s].job_seq, killed_first_q[s], killed_last_q[s]);
    end
    for (int k = 0; k < NumSources; k++) begin
      source_dead[k] = read_dead(
        source_fault_i[k],
        killed_valid_q[source_fault_i[k].session],
        killed_first_q[source_fault_i[k].session],
        killed_last_q[source_fault_i[k].session]
      );
    end
  end

  always_comb begin
    for (int k = 0; k < NumSources; k++) begin
      source_win[k] = source_valid_i[k];
      if (slot_valid_q[source_fault_i[k].session] && !ahead(
              source_fault_i[k].job_seq,
              source_dead[k],
              slot_q[source_fault_i[k].session].job_seq,
              slot_dead[source_fault_i[k].session]
          )) begin
        source_win[k] = 1'b0;
      end
      for (int j = 0; j < NumSources; j++) begin
        if (j != k && source_valid_i[j]
            && (source_fault_i[j].session == source_fault_i[k].session)
            && (ahead(
                source_fault_i[j].job_seq, source_dead[j], source_fault_i[k].job_seq, source_dead[k]
            ) || ((source_fault_i[j].job_seq == source_fault_i[k].job_seq) &&
                  (source_dead[j] == source_dead[k]) && (j < k)))) begin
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

  assign out_load = (slot_valid_q != '0) && (!out_valid_q || fault_ready_i);

  mme_axi_rr #(
      .Width(NumSessions)
  ) u_drain_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(slot_valid_q),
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
      out_q.session <= drain_session;
      out_q.job_seq <= drain_slot.job_seq;
      out_q.code    <= drain_slot.code;
      out_q.write   <= drain_slot.write;
    end
  end

  assign fault_valid_o = out_valid_q;
  assign fault_o       = out_q;

  // ==========================================================================
  // Slots
  // ==========================================================================

  // A winning fault is written in the cycle its slot drains, so it stays.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (out_load && drain_grant[s]) begin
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
        slot_q[source_fault_i[k].session].job_seq <= source_fault_i[k].job_seq;
        slot_q[source_fault_i[k].session].code    <= source_fault_i[k].code;
        slot_q[source_fault_i[k].session].write   <= source_fault_i[k].write;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      out_here[s]  = out_valid_q && (out_q.session == SessionW'(s));
      pending_o[s] = slot_valid_q[s] || out_here[s];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [NumSessions-1:0] win_sessions;
  logic [NumSessions-1:0] live_arrival;

  always_comb begin
    win_sessions = '0;
    live_arrival = '0;
    for (int k = 0; k < NumSources; k++) begin
      if (source_win[k]) begin
        win_sessions[source_fault_i[k].session] = 1'b1;
      end
      if (source_valid_i[k] && !source_dead[k]) begin
        live_arrival[source_fault_i[k].session] = 1'b1;
      end
    end
  end

  `MME_ASSERT_HANDSHAKE(a_out, fault_valid_o, fault_ready_i, fault_o, clk_i, rst_ni)
  `MME_ASSERT(a_one_win_per_session, $countones(source_win) == $countones(win_sessions), clk_i,
              rst_ni)
  `MME_ASSERT(a_drain_onehot, $onehot0(drain_grant), clk_i, rst_ni)
  `MME_ASSERT(a_live_over_killed, (live_arrival & slot_valid_q & slot_dead & ~win_sessions) == '0,
              clk_i, rst_ni)

endmodule
