// ============================================================================
// tb_mme_cover_cache.sv : window partition grants of the reference cache
// ============================================================================

// Each SB token leaving the cache is classed by the partition it carries:
// the session's own partition, a partition not held since reset, or one
// taken from another session. A session reset frees its partition here.
/* verilator lint_off BLKSEQ */
module tb_mme_cover_cache
  import mme_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   kill_valid_i,
  input kill_t                  kill_i,
  input logic                   in_tok_valid_i,
  input logic                   in_tok_ready_i,
  input logic                   out_tok_valid_i,
  input logic                   out_tok_ready_i,
  input sb_token_t              out_tok_i,
  input logic [NumSessions-1:0] resident_i
);

  typedef enum int {
    TakeOwn,
    TakeFree,
    TakeEvict
  } take_e;

  covergroup cg_partition with function sample(take_e take, int partition, bit lru,
                                               bit resident);
    cp_take      : coverpoint take {
      bins own   = {TakeOwn};
      bins free  = {TakeFree};
      bins evict = {TakeEvict};
    }
    cp_partition : coverpoint partition {bins partition[] = {[0:NumPartitions-1]};}
    cp_lru       : coverpoint lru iff (take == TakeEvict) {bins least_recent = {1};}
    cp_resident  : coverpoint resident iff (take == TakeOwn) {bins reported = {1};}
    x_take       : cross cp_take, cp_partition;
  endgroup

  covergroup cg_cache_wait with function sample(int cycles);
    cp_wait : coverpoint cycles {
      bins short_ = {[1:15]};
      bins long_  = {[16:$]};
    }
  endgroup

  cg_partition  partition_cover = new();
  cg_cache_wait wait_cover      = new();

  int     owner     [NumPartitions];
  longint last_use  [NumPartitions];
  longint now;
  int     waited;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPartitions; p++) begin
        owner[p]    = -1;
        last_use[p] = 0;
      end
      now    = 0;
      waited = 0;
    end else begin
      now++;

      // entry stalls
      if (in_tok_valid_i && !in_tok_ready_i) waited++;
      if (in_tok_valid_i && in_tok_ready_i) begin
        if (waited != 0) wait_cover.sample(waited);
        waited = 0;
      end

      if (out_tok_valid_i && out_tok_ready_i && out_tok_i.kind == TokSb && !out_tok_i.kill) begin
        int    session;
        int    partition;
        bit    lru;
        take_e take;
        session   = int'(out_tok_i.job.session);
        partition = int'(out_tok_i.partition);
        lru       = 1'b1;
        for (int p = 0; p < NumPartitions; p++) begin
          if (p != partition && last_use[p] < last_use[partition]) lru = 1'b0;
        end
        if (owner[partition] == session) take = TakeOwn;
        else if (owner[partition] < 0) take = TakeFree;
        else take = TakeEvict;
        partition_cover.sample(take, partition, lru, resident_i[session]);
        owner[partition]    = session;
        last_use[partition] = now;
      end

      if (kill_valid_i && kill_i.code == ErrSessionReset) begin
        for (int p = 0; p < NumPartitions; p++) begin
          if (owner[p] == int'(kill_i.session)) owner[p] = -1;
        end
      end
    end
  end

endmodule
/* verilator lint_on BLKSEQ */

bind mme_refcache tb_mme_cover_cache cache_cover_bind (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .kill_valid_i   (kill_valid_i),
  .kill_i         (kill_i),
  .in_tok_valid_i (in_tok_valid_i),
  .in_tok_ready_i (in_tok_ready_o),
  .out_tok_valid_i(out_tok_valid_o),
  .out_tok_ready_i(out_tok_ready_i),
  .out_tok_i      (out_tok_o),
  .resident_i     (resident_o)
);
