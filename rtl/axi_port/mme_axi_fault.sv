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

    input logic                    kill_valid_i,
    input kill_t                   kill_i,
    input logic                    done_valid_i,
    input mme_ctrl_pkg::job_done_t done_i,

    input logic                check_valid_i,
    input logic [SessionW-1:0] check_session_i,
    input logic [ JobSeqW-1:0] check_seq_i,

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
  // before it when the two touch. A fault inside it belongs to a killed job
  // and changes nothing, so it is dropped here. The descriptor engine forgets
  // its own kill range at RESUME, while transfers of the killed jobs can
  // still be answered. Only a write fault of a job whose completion has been
  // issued is kept, because it is the fault of the completion write.
  logic  [NumSessions-1:0] slot_valid_q;
  slot_t                   slot_q         [NumSessions];
  logic  [NumSessions-1:0] killed_valid_q;
  logic  [    JobSeqW-1:0] killed_first_q [NumSessions];
  logic  [    JobSeqW-1:0] killed_last_q  [NumSessions];
  logic  [NumSessions-1:0] killed_join;
  logic  [NumSessions-1:0] killed_stale;
  logic  [    JobSeqW-1:0] done_last_q    [NumSessions];
  logic  [NumSessions-1:0] slot_dead;
  logic  [NumSessions-1:0] slot_live;
  logic  [ NumSources-1:0] source_live;

  // A read of a job 64 to 191 jobs after the range ends the range, long
  // before sequence numbers wrap around into it.
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      logic [JobSeqW-1:0] distance;
      distance = check_seq_i - killed_last_q[s];
      killed_join[s] = killed_valid_q[s] &&
          seq_in_range(kill_i.seq_first, killed_first_q[s], killed_last_q[s] + JobSeqW'(1));
      killed_stale[s] = check_valid_i && (check_session_i == SessionW'(s))
                        && (distance[JobSeqW-1] != distance[JobSeqW-2]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_valid_q <= '0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (kill_valid_i && (kill_i.session == SessionW'(s))) begin
          killed_valid_q[s] <= 1'b1;
        end else if (killed_stale[s]) begin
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

  function automatic logic fault_dead(logic valid, logic [JobSeqW-1:0] first,
                                      logic [JobSeqW-1:0] last, logic [JobSeqW-1:0] done_last,
                                      logic [JobSeqW-1:0] job_seq, logic write);
    return valid && seq_in_range(job_seq, first, last) &&
        !(write && !seq_older(done_last, job_seq));
  endfunction

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      slot_dead[s] = fault_dead(
        killed_valid_q[s],
        killed_first_q[s],
        killed_last_q[s],
        done_last_q[s],
        slot_q[s].job_seq,
        slot_q[s].write
      );
      slot_live[s] = slot_valid_q[s] && !slot_dead[s];
    end
    for (int k = 0; k < NumSources; k++) begin
      logic [SessionW-1:0] session;
      session = source_fault_i[k].session;
      source_live[k] = source_valid_i[k] && !fault_dead(
        killed_valid_q[session],
        killed_first_q[session],
        killed_last_q[session],
        done_last_q[session],
        source_fault_i[k].job_seq,
        source_fault_i[k].write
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
        slot_q[source_fault_i[k].session].job_seq <= source_fault_i[k].job_seq;
        slot_q[source_fault_i[k].session].code    <= source_fault_i[k].code;
        slot_q[source_fault_i[k].session].write   <= source_fault_i[k].write;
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
