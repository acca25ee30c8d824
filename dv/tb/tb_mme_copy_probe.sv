// ============================================================================
// tb_mme_copy_probe.sv : region copies, partition releases and window waits
// ============================================================================

// The probe watches nets of mme_top between the reference cache and integer
// refinement, the AR handshake at its ports and the read counters of the
// memory model. Its findings are printed in every case and count as failures
// once a case arms it.
/* verilator lint_off BLKSEQ */
module tb_mme_copy_probe
  import mme_pkg::*;
#(
  parameter int unsigned Sessions   = 32,
  parameter int unsigned Partitions = 4
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   copy_req_valid_i,
  input logic                   copy_req_ready_i,
  input copy_req_t              copy_req_i,
  input logic                   copy_ab_done_i,
  input logic                   copy_block_done_i,
  input logic                   copy_abort_i,
  input logic                   part_done_valid_i,
  input logic  [PartitionW-1:0] part_done_i,
  input logic                   kill_valid_i,
  input kill_t                  kill_i,
  input logic                   win_req_valid_i,
  input win_req_t               win_req_i,
  input logic                   win_ready_i,
  input logic  [  Sessions-1:0] resident_i,
  input logic                   cache_tok_valid_i,
  input logic                   cache_tok_ready_i,
  input sb_token_t              cache_tok_i,
  input logic                   intref_tok_valid_i,
  input logic                   intref_tok_ready_i,
  input sb_token_t              intref_tok_i,
  input longint                 read_beats_i,
  input longint                 read_stalls_i,
  input logic  [  Sessions-1:0][63:0] fill_data_i,
  input logic                   ar_valid_i,
  input logic                   ar_ready_i,
  input int                     ar_fill_session_i,
  input int unsigned            latency_max_i
);

  // ==========================================================================
  // State seen by the case script
  // ==========================================================================

  localparam int unsigned ReleaseLimit = 8;
  localparam int unsigned RefillBeats  = 2016;
  localparam int unsigned RefillSlack  = 16;
  localparam int unsigned CheckCycles  = 3;
  localparam int unsigned MaxReports   = 10;

  bit     armed    = 1'b0;
  int     failures = 0;
  int     reports  = 0;
  longint cycle;

  int     accepted_count [Sessions];
  int     ab_done_count  [Sessions];
  int     window_count   [Sessions];

  // first kill pulse of each session after reset or after the script rearms it
  bit     kill_seen      [Sessions];
  int     kill_phase     [Sessions];
  bit     kill_own       [Sessions];
  longint kill_cycle     [Sessions];
  longint kill_release   [Sessions];
  int     killed_part    [Sessions];
  int     moved_to       [Sessions];

  // partitions
  int     tokens_out     [Partitions];
  int     tokens_killed  [Partitions];
  int     parts_done     [Partitions];
  int     last_part      [Sessions];
  int     part_changes   [Sessions];
  int     token_order    [$];

  // window wait after the last partition assignment of each session
  bit     refill_seen    [Sessions];
  bit     refill_killed  [Sessions];
  longint refill_wait    [Sessions];
  longint refill_elapsed [Sessions];
  longint refill_bound   [Sessions];

  // ==========================================================================
  // Internal state
  // ==========================================================================

  typedef enum int {
    PhaseNone  = 0,
    PhaseAb    = 1,
    PhaseBlock = 2
  } phase_e;

  // the SB token in integer refinement, from its window check to its handoff
  bit                  ref_valid;
  logic [SessionW-1:0] ref_session;
  logic [JobSeqW-1:0]  ref_seq;
  logic [SbColW-1:0]   ref_sb_x;
  logic [SbRowW-1:0]   ref_sb_y;
  int                  ref_part;
  bit                  ref_copied;
  bit                  ref_killed;

  // a token killed before its copy request, until its part_done
  bit                  release_open;
  int                  release_session;
  int                  release_part;

  // the copy engine
  bit                  copy_open;
  phase_e              copy_phase;
  int                  copy_session;
  int                  copy_part;
  longint              copy_accept;
  bit                  copy_killed;
  longint              copy_kill;

  // window check in progress
  bit                  win_pending;
  longint              win_start;

  // partition assignment of each session and the counters at that cycle
  bit                  assign_open    [Sessions];
  bit                  assign_killed  [Sessions];
  longint              assign_cycle   [Sessions];
  longint              assign_beats   [Sessions];
  longint              assign_stalls  [Sessions];
  longint              assign_fill    [Sessions];
  bit                  fill_accepted  [Sessions];
  longint              address_wait   [Sessions];
  logic [Sessions-1:0] resident_q;
  int                  kills_since_check;

  function automatic bit covers(kill_t kill, logic [SessionW-1:0] session,
                                logic [JobSeqW-1:0] seq);
    return kill.session == session &&
           JobSeqW'(seq - kill.seq_first) <= JobSeqW'(kill.seq_last - kill.seq_first);
  endfunction

  task automatic report(string text);
    if (reports < MaxReports) $display("%scopy probe: %s", armed ? "FAIL " : "", text);
    reports++;
    if (armed) failures++;
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle             = 0;
      ref_valid         = 1'b0;
      ref_killed        = 1'b0;
      release_open      = 1'b0;
      copy_open         = 1'b0;
      copy_phase        = PhaseNone;
      copy_killed       = 1'b0;
      win_pending       = 1'b0;
      resident_q        = '0;
      kills_since_check = 0;
      token_order.delete();
      for (int p = 0; p < Partitions; p++) begin
        tokens_out[p]    = 0;
        tokens_killed[p] = 0;
        parts_done[p] = 0;
      end
      for (int s = 0; s < Sessions; s++) begin
        accepted_count[s] = 0;
        ab_done_count[s]  = 0;
        window_count[s]   = 0;
        kill_seen[s]      = 1'b0;
        kill_release[s]   = -1;
        killed_part[s]    = -1;
        moved_to[s]       = -1;
        last_part[s]      = -1;
        part_changes[s]   = 0;
        refill_seen[s]    = 1'b0;
        assign_open[s]    = 1'b0;
        fill_accepted[s]  = 1'b0;
        address_wait[s]   = 0;
      end
    end else begin
      cycle++;

      // copy request, taken for the token whose window check passed last
      if (copy_req_valid_i && copy_req_ready_i) begin
        if (copy_open) report($sformatf("copy request accepted at cycle %0d while a copy runs",
                                        cycle));
        if (!ref_valid || int'(copy_req_i.partition) != ref_part ||
            copy_req_i.sb_x != ref_sb_x || copy_req_i.sb_y != ref_sb_y) begin
          report($sformatf("copy request at cycle %0d for partition %0d SB (%0d, %0d) matches no token in refinement",
                           cycle, copy_req_i.partition, copy_req_i.sb_x, copy_req_i.sb_y));
        end
        if (ref_valid && ref_killed) begin
          report($sformatf("copy request at cycle %0d for session %0d after its token was killed",
                           cycle, ref_session));
        end
        copy_open    = 1'b1;
        copy_phase   = PhaseAb;
        copy_session = int'(ref_session);
        copy_part    = int'(copy_req_i.partition);
        copy_accept  = cycle;
        copy_killed  = 1'b0;
        ref_copied   = 1'b1;
        accepted_count[copy_session]++;
      end

      // kill pulses against the token in refinement and the running copy
      if (kill_valid_i) begin
        int session;
        bit own;
        session = int'(kill_i.session);
        own     = ref_valid && covers(kill_i, ref_session, ref_seq);
        kills_since_check++;
        if (!kill_seen[session]) begin
          kill_seen[session]    = 1'b1;
          kill_cycle[session]   = cycle;
          kill_phase[session]   = copy_open ? int'(copy_phase) : int'(PhaseNone);
          kill_own[session]     = own;
          kill_release[session] = -1;
          killed_part[session]  = last_part[session];
          moved_to[session]     = -1;
        end
        if (own && copy_open && copy_session == session && !copy_killed) begin
          copy_killed = 1'b1;
          copy_kill   = cycle;
        end else if (own && ref_copied && !copy_open) begin
          kill_release[session] = 0;
        end else if (own && !ref_copied && !ref_killed) begin
          if (release_open) begin
            report($sformatf("session %0d token killed before its copy request got no part_done of partition %0d",
                             release_session, release_part));
          end
          ref_killed      = 1'b1;
          release_open    = 1'b1;
          release_session = session;
          release_part    = ref_part;
        end
      end

      // copy_abort only while a copy runs, up to the cycle before its end
      if (copy_abort_i && !(copy_open && cycle > copy_accept && !copy_block_done_i)) begin
        report($sformatf("copy_abort high at cycle %0d outside a running copy", cycle));
      end
      if (copy_abort_i && copy_open && !copy_killed) begin
        report($sformatf("copy_abort high at cycle %0d for a copy whose token is not killed",
                         cycle));
      end

      // copy pulses, copy_ab_done first when both come in one cycle
      if (copy_ab_done_i) begin
        if (!copy_open || copy_phase != PhaseAb) begin
          report($sformatf("copy_ab_done at cycle %0d without a copy of A and Bq", cycle));
        end else begin
          copy_phase = PhaseBlock;
          ab_done_count[copy_session]++;
        end
      end
      if (copy_block_done_i) begin
        if (!copy_open || copy_phase != PhaseBlock) begin
          report($sformatf("copy_block_done at cycle %0d without a block copy", cycle));
        end else begin
          copy_open  = 1'b0;
          copy_phase = PhaseNone;
          if (copy_killed) begin
            kill_release[copy_session] = cycle - copy_kill;
            $display("copy probe: session %0d copy stopped %0d cycles after its kill, partition %0d released",
                     copy_session, cycle - copy_kill, copy_part);
            if (cycle - copy_kill > longint'(ReleaseLimit)) begin
              report($sformatf("partition %0d released %0d cycles after the kill, limit %0d",
                               copy_part, cycle - copy_kill, ReleaseLimit));
            end
          end
        end
      end

      // releases by part_done, the one of a token killed before its request
      if (part_done_valid_i) begin
        parts_done[part_done_i]++;
        if (release_open && int'(part_done_i) == release_part) begin
          release_open                  = 1'b0;
          kill_release[release_session] = cycle - kill_cycle[release_session];
          $display("copy probe: session %0d token killed before its copy request, partition %0d released by part_done %0d cycles after the kill",
                   release_session, release_part, kill_release[release_session]);
        end
      end

      // SB tokens leaving the reference cache with their partition
      if (cache_tok_valid_i && cache_tok_ready_i && cache_tok_i.kind == TokSb) begin
        int session;
        int part;
        session = int'(cache_tok_i.job.session);
        part    = int'(cache_tok_i.partition);
        if (token_order.size() < 16) token_order.push_back(session);
        if (cache_tok_i.kill) tokens_killed[part]++;
        else tokens_out[part]++;
        if (!cache_tok_i.kill) begin
          if (last_part[session] >= 0 && last_part[session] != part) part_changes[session]++;
          last_part[session] = part;
          for (int s = 0; s < Sessions; s++) begin
            if (s != session && kill_seen[s] && moved_to[s] < 0 && killed_part[s] == part) begin
              moved_to[s] = session;
            end
          end
        end
      end

      // the token in refinement leaves
      if (intref_tok_valid_i && intref_tok_ready_i && intref_tok_i.kind == TokSb && ref_valid &&
          intref_tok_i.job.session == ref_session && intref_tok_i.sb_x == ref_sb_x &&
          intref_tok_i.sb_y == ref_sb_y) begin
        if (ref_copied && copy_open) begin
          report($sformatf("session %0d token handed on at cycle %0d before copy_block_done",
                           ref_session, cycle));
        end
        ref_valid  = 1'b0;
        ref_killed = 1'b0;
      end

      // partition assignments, seen as residency rising
      for (int s = 0; s < Sessions; s++) begin
        if (resident_i[s] && !resident_q[s]) begin
          assign_open[s]   = 1'b1;
          assign_killed[s] = kills_since_check != 0;
          assign_cycle[s]  = cycle;
          assign_beats[s]  = read_beats_i;
          assign_stalls[s] = read_stalls_i;
          assign_fill[s]   = longint'(fill_data_i[s]);
          fill_accepted[s] = 1'b0;
          address_wait[s]  = 0;
        end
      end
      resident_q = resident_i;

      // read address waits up to the first fill read after each assignment
      for (int s = 0; s < Sessions; s++) begin
        if (assign_open[s] && !fill_accepted[s]) begin
          if (ar_valid_i && !ar_ready_i) address_wait[s]++;
          if (ar_valid_i && ar_ready_i && ar_fill_session_i == s) fill_accepted[s] = 1'b1;
        end
      end

      // window checks of integer refinement and their waits
      if (win_req_valid_i && !win_pending) begin
        win_pending = 1'b1;
        win_start   = cycle;
      end
      if (win_req_valid_i && win_ready_i) begin
        int session;
        session = int'(win_req_i.session);
        if (release_open) begin
          report($sformatf("session %0d token killed before its copy request got no part_done of partition %0d before the next window check",
                           release_session, release_part));
          release_open = 1'b0;
        end
        window_count[session]++;
        win_pending       = 1'b0;
        ref_valid         = 1'b1;
        ref_session       = win_req_i.session;
        ref_seq           = win_req_i.job_seq;
        ref_sb_x          = win_req_i.sb_x;
        ref_sb_y          = win_req_i.sb_y;
        ref_part          = int'(win_req_i.partition);
        ref_copied        = 1'b0;
        ref_killed        = 1'b0;
        kills_since_check = 0;
        if (assign_open[session]) begin
          longint beats;
          longint stalls;
          longint fill;
          longint other;
          beats  = read_beats_i - assign_beats[session];
          stalls = read_stalls_i - assign_stalls[session];
          fill   = longint'(fill_data_i[session]) - assign_fill[session];
          other  = beats - (fill < longint'(RefillBeats) ? fill : longint'(RefillBeats));
          assign_open[session]    = 1'b0;
          refill_seen[session]    = 1'b1;
          refill_killed[session]  = assign_killed[session];
          refill_wait[session]    = cycle - win_start;
          refill_elapsed[session] = cycle - assign_cycle[session];
          refill_bound[session]   = longint'(latency_max_i) + longint'(RefillBeats) + other +
                                    stalls + address_wait[session] + longint'(RefillSlack);
          $display("window wait: session %0d SB (%0d, %0d) partition %0d waited %0d cycles, %0d cycles after the assignment, bound %0d (L %0d, refill %0d, other beats %0d, stalls %0d, address waits %0d, slack %0d), fill beats %0d, %0s",
                   session, win_req_i.sb_x, win_req_i.sb_y, win_req_i.partition,
                   refill_wait[session], refill_elapsed[session], refill_bound[session],
                   latency_max_i, RefillBeats, other, stalls, address_wait[session],
                   RefillSlack, fill,
                   assign_killed[session] ? "after kills" : "no kill before the assignment");
        end
      end
    end
  end

  // ==========================================================================
  // Checks called by the case script
  // ==========================================================================

  task automatic arm_kill(int session);
    kill_seen[session] = 1'b0;
  endtask

  task automatic check_kill(int session, int phase, bit own);
    if (!kill_seen[session]) begin
      report($sformatf("no kill of session %0d was seen", session));
      return;
    end
    $display("copy probe: kill of session %0d at cycle %0d met copy phase %0d, own token %0b, released after %0d cycles",
             session, kill_cycle[session], kill_phase[session], kill_own[session],
             kill_release[session]);
    if (kill_phase[session] != phase || kill_own[session] != own) begin
      report($sformatf("kill of session %0d met copy phase %0d with own token %0b, expected phase %0d with own token %0b",
                       session, kill_phase[session], kill_own[session], phase, own));
    end
    if (own && kill_release[session] < 0) begin
      report($sformatf("partition of session %0d not released after its kill", session));
    end
    if (own && phase != int'(PhaseNone) && kill_release[session] > longint'(ReleaseLimit)) begin
      report($sformatf("partition of session %0d released %0d cycles after its kill, limit %0d",
                       session, kill_release[session], ReleaseLimit));
    end
  endtask

  task automatic check_moved(int session);
    if (moved_to[session] < 0) begin
      report($sformatf("partition %0d of session %0d was not taken by another session after its kill",
                       killed_part[session], session));
    end else begin
      $display("copy probe: partition %0d of session %0d taken by session %0d after the kill",
               killed_part[session], session, moved_to[session]);
    end
  endtask

  task automatic check_kept(int session);
    $display("copy probe: session %0d changed partition %0d times", session,
             part_changes[session]);
    if (part_changes[session] != 0) report($sformatf("session %0d did not keep its partition",
                                                     session));
  endtask

  task automatic check_order(int count, int expected[5]);
    for (int k = 0; k < count; k++) begin
      if (k >= token_order.size() || token_order[k] != expected[k]) begin
        report($sformatf("SB token %0d after reset left the reference cache for session %0d, expected session %0d",
                         k, k < token_order.size() ? token_order[k] : -1, expected[k]));
        return;
      end
    end
    $display("copy probe: the first %0d SB tokens left the reference cache in the expected session order",
             count);
  endtask

  task automatic check_refill(int session, bit need_wait);
    if (!refill_seen[session] || !refill_killed[session]) begin
      report($sformatf("session %0d had no window check after a partition assignment behind kills",
                       session));
      return;
    end
    $display("window wait of session %0d: %0d cycles, ended %0d cycles after the assignment, bound %0d",
             session, refill_wait[session], refill_elapsed[session], refill_bound[session]);

    // A check that passes within its own cycles found the window filled, so
    // the SB was late for another reason and the bound does not apply.
    if (refill_wait[session] <= longint'(CheckCycles) && need_wait) begin
      report($sformatf("session %0d found its window filled, no window wait to bound", session));
    end else if (refill_wait[session] <= longint'(CheckCycles)) begin
      $display("copy probe: session %0d found its window filled, no window wait to bound",
               session);
    end else if (refill_elapsed[session] > refill_bound[session]) begin
      report($sformatf("window wait of session %0d ended %0d cycles after the assignment, bound %0d",
                       session, refill_elapsed[session], refill_bound[session]));
    end
  endtask

  task automatic check_end();
    int accepted = 0;
    int ab_done  = 0;
    for (int s = 0; s < Sessions; s++) begin
      accepted += accepted_count[s];
      ab_done  += ab_done_count[s];
    end
    $display("copy probe: %0d copies accepted, %0d copy_ab_done, copy engine %0s", accepted,
             ab_done, copy_open ? "busy" : "idle");
    if (copy_open || copy_req_valid_i || copy_abort_i) begin
      report($sformatf("copy engine not idle at the end (open %0b, request %0b, abort %0b)",
                       copy_open, copy_req_valid_i, copy_abort_i));
    end
    // A token killed before it leaves the cache may carry no partition, so
    // its part_done is allowed and not required.
    for (int p = 0; p < Partitions; p++) begin
      $display("copy probe: partition %0d, %0d SB tokens passed on, %0d of them killed, %0d part_done",
               p, tokens_out[p] + tokens_killed[p], tokens_killed[p], parts_done[p]);
      if (parts_done[p] < tokens_out[p] || parts_done[p] > tokens_out[p] + tokens_killed[p]) begin
        report($sformatf("partition %0d in use at the end: %0d SB tokens passed on, %0d of them killed, %0d part_done",
                         p, tokens_out[p] + tokens_killed[p], tokens_killed[p], parts_done[p]));
      end
    end
  endtask

endmodule
/* verilator lint_on BLKSEQ */
