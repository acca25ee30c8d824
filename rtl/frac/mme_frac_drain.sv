// ============================================================================
// mme_frac_drain.sv : partition results out in index order
// ============================================================================

`include "mme_assert.svh"

module mme_frac_drain
  import mme_pkg::*;
  import mme_frac_pkg::*;
#(
    parameter int unsigned DrainDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // bank being drained
    input  logic start_i,
    input  logic active_i,
    input  logic rect_i,
    output logic last_o,

    // partition state reads, squares then rectangles
    output logic                           read_o,
    output logic        [PartIdxRectW-1:0] read_part_o,
    input  part_state_t                    state_i,

    // partition results
    output logic         out_part_valid_o,
    input  logic         out_part_ready_i,
    output part_result_t out_part_o
);

  logic         [        PartIdxRectW-1:0] drain_rd_q;
  logic         [        PartIdxRectW-1:0] drain_out_q;
  logic         [        PartIdxRectW-1:0] drain_count_end;
  logic                                    drain_read;
  logic                                    drain1_valid_q;
  part_result_t                            drain_beat;
  logic         [$clog2(DrainDepth+1)-1:0] drain_count;
  logic                                    drain_space;
  logic                                    drain_ready;

  // ==========================================================================
  // Read and output counters
  // ==========================================================================

  assign drain_count_end = rect_i ? PartIdxRectW'(NumPartsRect) : PartIdxRectW'(NumParts);
  assign drain_read = active_i && (drain_rd_q != drain_count_end)
                   && ((32'(drain_count) + 32'(drain1_valid_q)) < DrainDepth);

  assign read_o = drain_read;
  assign read_part_o = drain_rd_q;
  assign last_o = drain_ready && (drain_out_q == drain_count_end - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_rd_q     <= '0;
      drain_out_q    <= '0;
      drain1_valid_q <= 1'b0;
    end else begin
      drain1_valid_q <= drain_read;
      if (start_i) begin
        drain_rd_q  <= '0;
        drain_out_q <= '0;
      end else begin
        if (drain_read) begin
          drain_rd_q <= drain_rd_q + 1'b1;
        end
        if (drain_ready) begin
          drain_out_q <= drain_out_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Result queue
  // ==========================================================================

  always_comb begin
    drain_beat.valid  = state_i.valid;
    drain_beat.region = state_i.region;
    drain_beat.mv     = state_i.best.mv;
    drain_beat.sad    = state_i.best.sad;
  end

  mme_fifo #(
      .data_t(part_result_t),
      .Depth (DrainDepth)
  ) u_drain_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (drain1_valid_q),
      .in_ready_o (drain_space),
      .in_data_i  (drain_beat),
      .out_valid_o(out_part_valid_o),
      .out_ready_i(out_part_ready_i),
      .out_data_o (out_part_o),
      .count_o    (drain_count)
  );

  assign drain_ready = out_part_valid_o && out_part_ready_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_drain_space, drain1_valid_q |-> drain_space, clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_out_part, out_part_valid_o, out_part_ready_i, out_part_o, clk_i, rst_ni)

endmodule
