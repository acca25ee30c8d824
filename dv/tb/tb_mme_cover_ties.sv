// ============================================================================
// tb_mme_cover_ties.sv : ties in the coarse and integer search
// ============================================================================

// For every searched SB that reaches the result writer, the coarse ranking,
// the candidate ranking and each partition's integer choice are computed
// again from the planes in the testbench memory, and every tie that the order
// of the specification has to break is sampled with the key that breaks it.
// The fractional steps are not recomputed.
/* verilator lint_off BLKSEQ */
module tb_mme_cover_ties
  import mme_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input logic      tok_valid_i,
  input logic      tok_ready_i,
  input sb_token_t tok_i
);

  localparam int WinLeft   = 64;
  localparam int WinTop    = 32;
  localparam int WinWidth  = 192;
  localparam int WinHeight = 128;
  localparam int AvgLeft   = 16;
  localparam int AvgTop    = 8;
  localparam int MaxSet    = 2 * 81;

  typedef enum int {
    StageCoarseFirst,
    StageCoarseSecond,
    StageCandidate,
    StagePartition
  } stage_e;

  typedef enum int {
    DecideCost,
    DecideY,
    DecideX
  } decide_e;

  covergroup cg_tie with function sample(stage_e stage, decide_e decide, int size);
    cp_coarse_first  : coverpoint decide iff (stage == StageCoarseFirst) {
      bins by_dy = {DecideY};
      bins by_dx = {DecideX};
    }
    cp_coarse_second : coverpoint decide iff (stage == StageCoarseSecond) {
      bins by_dy = {DecideY};
      bins by_dx = {DecideX};
    }
    cp_candidate     : coverpoint decide iff (stage == StageCandidate) {
      bins by_cost = {DecideCost};
      bins by_vy   = {DecideY};
      bins by_vx   = {DecideX};
    }
    cp_partition     : coverpoint decide iff (stage == StagePartition) {
      bins by_cost = {DecideCost};
      bins by_vy   = {DecideY};
      bins by_vx   = {DecideX};
    }
    cp_size          : coverpoint size iff (stage == StagePartition) {
      bins b64 = {0};
      bins b32 = {1};
      bins b16 = {2};
      bins b8  = {3};
    }
  endgroup

  cg_tie tie_cover = new();

  // ==========================================================================
  // Planes
  // ==========================================================================

  int  source  [64][64];
  bit  in_frame  [64][64];
  int  window  [WinHeight][WinWidth];
  int  average [16][16];
  bit  avg_in  [16][16];
  int  ref_avg [2*AvgTop+16][2*AvgLeft+16];

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic int sample_at(longint base, int stride, int x, int y, bit bd10);
    longint       addr;
    logic [255:0] word;
    int           offset;
    addr   = base + longint'(y) * longint'(stride) + longint'(x) * (bd10 ? 2 : 1);
    word   = $root.tb_mme_top.memory.peek(addr & ~longint'(31));
    offset = int'(addr & 31);
    if (bd10) return int'({word[8*offset+8+:2], word[8*offset+:8]});
    return int'(word[8*offset+:8]);
  endfunction

  task automatic load_planes(job_params_t job, int sb_x, int sb_y);
    int width;
    int height;
    int avg_width;
    int avg_height;
    width      = int'(job.width);
    height     = int'(job.height);
    avg_width  = (width + 3) / 4;
    avg_height = (height + 3) / 4;
    for (int r = 0; r < 64; r++) begin
      for (int c = 0; c < 64; c++) begin
        source[r][c] = sample_at(longint'(job.src_addr), int'(job.src_stride),
                                 clamp(64 * sb_x + c, 0, width - 1),
                                 clamp(64 * sb_y + r, 0, height - 1), job.bd10);
        in_frame[r][c] = 64 * sb_x + c < width && 64 * sb_y + r < height;
      end
    end
    for (int r = 0; r < WinHeight; r++) begin
      for (int c = 0; c < WinWidth; c++) begin
        window[r][c] = sample_at(longint'(job.ref_addr), int'(job.ref_stride),
                                 clamp(64 * sb_x - WinLeft + c, 0, width - 1),
                                 clamp(64 * sb_y - WinTop + r, 0, height - 1), job.bd10);
      end
    end
    for (int j = 0; j < 16; j++) begin
      for (int i = 0; i < 16; i++) begin
        int sum;
        sum = 8;
        for (int v = 0; v < 4; v++) begin
          for (int u = 0; u < 4; u++) sum += source[4*j+v][4*i+u];
        end
        average[j][i] = sum >> 4;
        avg_in[j][i]  = 16 * sb_x + i < avg_width && 16 * sb_y + j < avg_height;
      end
    end
    for (int r = 0; r < 2 * AvgTop + 16; r++) begin
      for (int c = 0; c < 2 * AvgLeft + 16; c++) begin
        ref_avg[r][c] = sample_at(longint'(job.ref_avg_addr), int'(job.avg_stride),
                                  clamp(16 * sb_x - AvgLeft + c, 0, avg_width - 1),
                                  clamp(16 * sb_y - AvgTop + r, 0, avg_height - 1), job.bd10);
      end
    end
  endtask

  // ==========================================================================
  // Cost and order
  // ==========================================================================

  function automatic int cost_index(int component);
    int magnitude;
    int high;
    int log2;
    if (component == 0) return 0;
    magnitude = component < 0 ? -component : component;
    if (magnitude - 1 < 16) return 1;
    high = (magnitude - 1) >> 3;
    log2 = 0;
    while ((high >> (log2 + 1)) != 0) log2++;
    return 1 + log2;
  endfunction

  function automatic int cost_of(job_params_t job, int ix, int iy);
    return int'(job.cost[cost_index(8 * ix)]) + int'(job.cost[cost_index(8 * iy)]);
  endfunction

  function automatic longint j_of(job_params_t job, int sad, int ix, int iy);
    return longint'(sad) + ((longint'(job.lambda) * longint'(cost_of(job, ix, iy))) >>> 8);
  endfunction

  // 1 when (ax, ay) comes precedes (bx, by) by J, C, vy, vx
  function automatic bit precedes(job_params_t job, longint ja, int ax, int ay, longint jb, int bx,
                                int by);
    int ca;
    int cb;
    if (ja != jb) return ja < jb;
    ca = cost_of(job, ax, ay);
    cb = cost_of(job, bx, by);
    if (ca != cb) return ca < cb;
    if (ay != by) return ay < by;
    return ax < bx;
  endfunction

  function automatic decide_e decider(job_params_t job, int ax, int ay, int bx, int by);
    if (cost_of(job, ax, ay) != cost_of(job, bx, by)) return DecideCost;
    if (ay != by) return DecideY;
    return DecideX;
  endfunction

  // ==========================================================================
  // Coarse search
  // ==========================================================================

  int     coarse_x [2];
  int     coarse_y [2];
  longint csad     [2*AvgTop+1][2*AvgLeft+1];

  // first offset after (skip_x, skip_y) and (other_x, other_y) in the order
  // of CSAD, dy and dx, with its CSAD in best
  task automatic coarse_pick(int reach_x, int reach_y, int skip_x, int skip_y, int other_x,
                             int other_y, output longint best, output int best_x,
                             output int best_y);
    best = -1;
    for (int dy = -reach_y; dy <= reach_y; dy++) begin
      for (int dx = -reach_x; dx <= reach_x; dx++) begin
        if (dx == skip_x && dy == skip_y || dx == other_x && dy == other_y) continue;
        if (best < 0 || csad[dy+AvgTop][dx+AvgLeft] < best) begin
          best   = csad[dy+AvgTop][dx+AvgLeft];
          best_x = dx;
          best_y = dy;
        end
      end
    end
  endtask

  task automatic coarse(job_params_t job);
    int     reach_x;
    int     reach_y;
    longint first;
    longint second;
    longint third;
    int     first_x;
    int     first_y;
    int     second_x;
    int     second_y;
    int     third_x;
    int     third_y;
    reach_x = int'(job.range_x) >> 2;
    reach_y = int'(job.range_y) >> 2;
    for (int dy = -reach_y; dy <= reach_y; dy++) begin
      for (int dx = -reach_x; dx <= reach_x; dx++) begin
        longint sad;
        sad = 0;
        for (int j = 0; j < 16; j++) begin
          for (int i = 0; i < 16; i++) begin
            int diff;
            if (!avg_in[j][i]) continue;
            diff = average[j][i] - ref_avg[j+dy+AvgTop][i+dx+AvgLeft];
            if (diff < 0) diff = -diff;
            sad += longint'(diff);
          end
        end
        csad[dy+AvgTop][dx+AvgLeft] = sad;
      end
    end

    // ranks one to three; ties are sampled for the first two places
    coarse_pick(reach_x, reach_y, 99, 99, 99, 99, first, first_x, first_y);
    coarse_pick(reach_x, reach_y, first_x, first_y, 99, 99, second, second_x, second_y);
    coarse_pick(reach_x, reach_y, first_x, first_y, second_x, second_y, third, third_x, third_y);
    if (second >= 0 && second == first) begin
      tie_cover.sample(StageCoarseFirst, second_y != first_y ? DecideY : DecideX, 0);
    end
    if (third >= 0 && third == second) begin
      tie_cover.sample(StageCoarseSecond, third_y != second_y ? DecideY : DecideX, 0);
    end
    coarse_x[0] = 4 * first_x;
    coarse_y[0] = 4 * first_y;
    coarse_x[1] = second < 0 ? coarse_x[0] : 4 * second_x;
    coarse_y[1] = second < 0 ? coarse_y[0] : 4 * second_y;
  endtask

  // ==========================================================================
  // Integer refinement
  // ==========================================================================

  int     set_x   [MaxSet];
  int     set_y   [MaxSet];
  longint set_sad [MaxSet][NumParts];
  int     block   [8][8];

  // SADs of every partition of vector (ix, iy), 8×8 blocks summed upward
  task automatic partition_sads(int index, int ix, int iy);
    for (int by = 0; by < 8; by++) begin
      for (int bx = 0; bx < 8; bx++) begin
        int sum;
        sum = 0;
        for (int r = 8 * by; r < 8 * by + 8; r++) begin
          for (int c = 8 * bx; c < 8 * bx + 8; c++) begin
            int diff;
            if (!in_frame[r][c]) continue;
            diff = source[r][c] - window[r+iy+WinTop][c+ix+WinLeft];
            sum += diff < 0 ? -diff : diff;
          end
        end
        block[by][bx] = sum;
      end
    end
    for (int p = 0; p < int'(NumParts); p++) set_sad[index][p] = 0;
    for (int by = 0; by < 8; by++) begin
      for (int bx = 0; bx < 8; bx++) begin
        set_sad[index][0]                          += longint'(block[by][bx]);
        set_sad[index][1 + 2 * (by / 4) + bx / 4]  += longint'(block[by][bx]);
        set_sad[index][5 + 4 * (by / 2) + bx / 2]  += longint'(block[by][bx]);
        set_sad[index][21 + 8 * by + bx]           += longint'(block[by][bx]);
      end
    end
  endtask

  function automatic int part_size(int p);
    return p == 0 ? 0 : p < 5 ? 1 : p < 21 ? 2 : 3;
  endfunction

  // top-left sample of partition p within the SB
  function automatic int part_left(int p);
    int size;
    int first;
    size  = part_size(p);
    first = size == 0 ? 0 : size == 1 ? 1 : size == 2 ? 5 : 21;
    return (64 >> size) * ((p - first) % (1 << size));
  endfunction

  function automatic int part_top(int p);
    int size;
    int first;
    size  = part_size(p);
    first = size == 0 ? 0 : size == 1 ? 1 : size == 2 ? 5 : 21;
    return (64 >> size) * ((p - first) / (1 << size));
  endfunction

  // ranks the five candidates, then chooses for every valid partition, and
  // returns the choice of the 64×64 partition
  task automatic integer_search(job_params_t job, int cand_x[5], int cand_y[5],
                                output int final_x, output int final_y);
    longint cand_j [5];
    int     order  [5];
    int     count;
    int     a_x;
    int     a_y;
    int     b_x;
    int     b_y;
    int     range_x;
    int     range_y;

    // candidate order, distinct vectors only
    count = 0;
    for (int k = 0; k < 5; k++) begin
      bit seen;
      seen = 1'b0;
      for (int m = 0; m < k; m++) begin
        if (cand_x[m] == cand_x[k] && cand_y[m] == cand_y[k]) seen = 1'b1;
      end
      if (seen) continue;
      partition_sads(0, cand_x[k], cand_y[k]);
      cand_j[k] = j_of(job, int'(set_sad[0][0]), cand_x[k], cand_y[k]);
      order[count] = k;
      count++;
    end
    for (int n = 1; n < count; n++) begin
      for (int m = n; m > 0; m--) begin
        int a;
        int b;
        a = order[m-1];
        b = order[m];
        if (precedes(job, cand_j[b], cand_x[b], cand_y[b], cand_j[a], cand_x[a], cand_y[a])) begin
          order[m-1] = b;
          order[m]   = a;
        end
      end
    end
    for (int n = 1; n < count; n++) begin
      int a;
      int b;
      a = order[n-1];
      b = order[n];
      if (cand_j[a] == cand_j[b]) begin
        tie_cover.sample(StageCandidate, decider(job, cand_x[a], cand_y[a], cand_x[b],
                                                 cand_y[b]), 0);
      end
    end
    a_x = cand_x[order[0]];
    a_y = cand_y[order[0]];
    b_x = count > 1 ? cand_x[order[1]] : a_x;
    b_y = count > 1 ? cand_y[order[1]] : a_y;

    // evaluated set
    range_x = int'(job.range_x);
    range_y = int'(job.range_y);
    count   = 0;
    for (int iy = -range_y; iy <= range_y; iy++) begin
      for (int ix = -range_x; ix <= range_x; ix++) begin
        bit near_a;
        bit near_b;
        near_a = (ix - a_x) <= 4 && (a_x - ix) <= 4 && (iy - a_y) <= 4 && (a_y - iy) <= 4;
        near_b = (ix - b_x) <= 4 && (b_x - ix) <= 4 && (iy - b_y) <= 4 && (b_y - iy) <= 4;
        if (!near_a && !near_b) continue;
        set_x[count] = ix;
        set_y[count] = iy;
        partition_sads(count, ix, iy);
        count++;
      end
    end

    // every valid partition: best and runner-up in the order
    for (int p = 0; p < int'(NumParts); p++) begin
      int     best;
      int     next;
      longint best_j;
      longint next_j;
      if (!in_frame[part_top(p)][part_left(p)]) continue;
      best = 0;
      best_j = j_of(job, int'(set_sad[0][p]), set_x[0], set_y[0]);
      for (int v = 1; v < count; v++) begin
        longint jv;
        jv = j_of(job, int'(set_sad[v][p]), set_x[v], set_y[v]);
        if (precedes(job, jv, set_x[v], set_y[v], best_j, set_x[best], set_y[best])) begin
          best   = v;
          best_j = jv;
        end
      end
      next   = -1;
      next_j = 0;
      for (int v = 0; v < count; v++) begin
        longint jv;
        if (v == best) continue;
        jv = j_of(job, int'(set_sad[v][p]), set_x[v], set_y[v]);
        if (next < 0 || precedes(job, jv, set_x[v], set_y[v], next_j, set_x[next], set_y[next])) begin
          next   = v;
          next_j = jv;
        end
      end
      if (next >= 0 && next_j == best_j) begin
        tie_cover.sample(StagePartition, decider(job, set_x[best], set_y[best], set_x[next],
                                                 set_y[next]), part_size(p));
      end
      if (p == 0) begin
        final_x = set_x[best];
        final_y = set_y[best];
      end
    end
  endtask

  // ==========================================================================
  // SB tokens
  // ==========================================================================

  // final 64×64 integer vectors of earlier SBs, by job and SB index
  int final_x [longint];
  int final_y [longint];

  // The 64×64 entry of each record must lie within 7/8 pel of the integer
  // choice computed here. The count is printed as a check of this monitor.
  longint record_entry [$];
  int     record_x     [$];
  int     record_y     [$];

  function automatic longint sb_key(sb_token_t token, int index);
    return (longint'({token.job.session, token.job.job_seq}) << SbIdxW) + longint'(index);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_x.delete();
      final_y.delete();
    end else if (tok_valid_i && tok_ready_i && tok_i.kind == TokSb && !tok_i.kill &&
                 tok_i.job.search_en) begin
      int     sb_x;
      int     sb_y;
      int     index;
      int     cand_x [5];
      int     cand_y [5];
      longint left;
      longint above;
      int     chosen_x;
      int     chosen_y;
      sb_x  = int'(tok_i.sb_x);
      sb_y  = int'(tok_i.sb_y);
      index = int'(tok_i.sb_index);
      left  = sb_key(tok_i, index - 1);
      above = sb_key(tok_i, index - int'(tok_i.job.sb_cols));

      // predictors of SBs that never reached this point are unknown
      if ((sb_x == 0 || final_x.exists(left)) && (sb_y == 0 || final_x.exists(above))) begin
        load_planes(tok_i.job, sb_x, sb_y);
        coarse(tok_i.job);
        cand_x[0] = coarse_x[0];
        cand_y[0] = coarse_y[0];
        cand_x[1] = coarse_x[1];
        cand_y[1] = coarse_y[1];
        cand_x[2] = sb_x == 0 ? 0 : final_x[left];
        cand_y[2] = sb_x == 0 ? 0 : final_y[left];
        cand_x[3] = sb_y == 0 ? 0 : final_x[above];
        cand_y[3] = sb_y == 0 ? 0 : final_y[above];
        cand_x[4] = 0;
        cand_y[4] = 0;
        integer_search(tok_i.job, cand_x, cand_y, chosen_x, chosen_y);
        final_x[sb_key(tok_i, index)] = chosen_x;
        final_y[sb_key(tok_i, index)] = chosen_y;
        record_entry.push_back(longint'(tok_i.job.record_addr) + 768 * longint'(index) + 32);
        record_x.push_back(chosen_x);
        record_y.push_back(chosen_y);
      end
    end
  end

  final begin
    int near;
    near = 0;
    foreach (record_entry[i]) begin
      logic [255:0] word;
      int           mv_x;
      int           mv_y;
      word = $root.tb_mme_top.memory.peek(record_entry[i]);
      mv_x = int'($signed(word[15:0])) - 8 * record_x[i];
      mv_y = int'($signed(word[31:16])) - 8 * record_y[i];
      if (mv_x >= -7 && mv_x <= 7 && mv_y >= -7 && mv_y <= 7) near++;
    end
    $display("cover ties: %0d of %0d recomputed SBs within 7/8 pel of their 64x64 record entry",
             near, record_entry.size());
  end

endmodule
/* verilator lint_on BLKSEQ */

bind mme_result tb_mme_cover_ties ties_cover_bind (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .tok_valid_i(in_tok_valid_i),
  .tok_ready_i(in_tok_ready_o),
  .tok_i      (in_tok_i)
);
