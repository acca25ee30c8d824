// ============================================================================
// mme_source_avg.sv : 4x4 averaging and averaged-plane writeback
// ============================================================================

`include "mme_assert.svh"

module mme_source_avg
  import mme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // one SB at a time
    input  logic                          start_i,
    input  logic        [SourceSlotW-1:0] start_slot_i,
    input  job_params_t                   start_job_i,
    input  logic        [     SbColW-1:0] start_sb_x_i,
    input  logic        [     SbRowW-1:0] start_sb_y_i,
    output logic                          busy_o,
    output logic                          done_o,

    // slot read port, shared with fractional search
    input  logic         rd_grant_i,
    output logic         rd_valid_o,
    output src_rd_req_t  rd_req_o,
    input  source_rows_t rd_data_i,

    // averaged SB rows
    output logic                       avg_write_o,
    output logic     [SourceSlotW+3:0] avg_address_o,
    output avg_row_t                   avg_data_o,

    // writeback client
    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output axi_wr_req_t wr_req_o,
    output logic        wr_dat_valid_o,
    input  logic        wr_dat_ready_i,
    output axi_wr_dat_t wr_dat_o,
    input  logic        wr_rsp_valid_i,
    input  axi_wr_rsp_t wr_rsp_i
);

  localparam int unsigned AvgRows = 16;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned PipeDepth = 6;
  localparam int unsigned SumW = SampleW + 4;

  typedef enum logic [1:0] {
    AvgIdle,
    AvgSetup,
    AvgRun,
    AvgDrain
  } avg_state_e;

  // ==========================================================================
  // SB geometry
  // ==========================================================================

  avg_state_e                       state_q;
  logic        [   SourceSlotW-1:0] slot_q;
  job_params_t                      job_q;
  logic        [        SbColW-1:0] sb_x_q;
  logic        [        SbRowW-1:0] sb_y_q;
  logic        [               6:0] valid_cols_q;
  logic        [               6:0] valid_rows_q;
  logic        [               4:0] avg_cols_q;
  logic        [               4:0] avg_rows_q;
  logic        [      AxiAddrW-1:0] row_address_q;
  logic        [               4:0] group_q;
  logic        [               4:0] groups_done_q;
  logic        [               4:0] credits_q;
  logic        [               4:0] writes_open_q;
  logic        [               4:0] writes_issued_q;

  logic        [          DimW-1:0] cols_left;
  logic        [          DimW-1:0] rows_left;
  logic        [          DimW-1:0] avg_width;
  logic        [          DimW-1:0] avg_height;
  logic        [          DimW-1:0] avg_cols_left;
  logic        [          DimW-1:0] avg_rows_left;

  // first averaged row offset, sy * stride (6 x 16 bits)
  logic        [SbRowW+StrideW-1:0] row_offset;

  assign row_offset    = (SbRowW + StrideW)'(sb_y_q) * (SbRowW + StrideW)'(job_q.avg_stride);
  assign cols_left     = job_q.width - DimW'({sb_x_q, 6'd0});
  assign rows_left     = job_q.height - DimW'({sb_y_q, 6'd0});
  assign avg_width     = (job_q.width + DimW'(3)) >> 2;
  assign avg_height    = (job_q.height + DimW'(3)) >> 2;
  assign avg_cols_left = avg_width - DimW'({sb_x_q, 4'd0});
  assign avg_rows_left = avg_height - DimW'({sb_y_q, 4'd0});

  logic issue_group;
  logic group_out_valid;
  logic rsp_seen;
  logic beat_popped;
  logic beat_skipped;

  assign issue_group = (state_q == AvgRun) && (group_q < 5'(AvgRows)) && (credits_q != '0)
                       && rd_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= AvgIdle;
      slot_q          <= '0;
      job_q           <= '0;
      sb_x_q          <= '0;
      sb_y_q          <= '0;
      valid_cols_q    <= '0;
      valid_rows_q    <= '0;
      avg_cols_q      <= '0;
      avg_rows_q      <= '0;
      row_address_q   <= '0;
      group_q         <= '0;
      groups_done_q   <= '0;
      credits_q       <= 5'(QueueDepth);
      writes_open_q   <= '0;
      writes_issued_q <= '0;
    end else begin
      unique case (state_q)
        AvgIdle: begin
          if (start_i) begin
            state_q <= AvgSetup;
            slot_q  <= start_slot_i;
            job_q   <= start_job_i;
            sb_x_q  <= start_sb_x_i;
            sb_y_q  <= start_sb_y_i;
          end
        end
        AvgSetup: begin
          state_q <= AvgRun;
          valid_cols_q <= (cols_left > DimW'(64)) ? 7'd64 : 7'(cols_left);
          valid_rows_q <= (rows_left > DimW'(64)) ? 7'd64 : 7'(rows_left);
          avg_cols_q <= (avg_cols_left > DimW'(16)) ? 5'd16 : 5'(avg_cols_left);
          avg_rows_q <= (avg_rows_left > DimW'(16)) ? 5'd16 : 5'(avg_rows_left);
          row_address_q   <= job_q.src_avg_addr + (AxiAddrW'(row_offset) << 4)
                             + (job_q.bd10 ? AxiAddrW'({sb_x_q, 5'd0}) : AxiAddrW'({sb_x_q, 4'd0}));
          group_q <= '0;
          groups_done_q <= '0;
          writes_issued_q <= '0;
        end
        AvgRun: begin
          if (issue_group) begin
            group_q <= group_q + 5'd1;
          end
          if (group_out_valid) begin
            groups_done_q <= groups_done_q + 5'd1;
            row_address_q <= row_address_q + AxiAddrW'(job_q.avg_stride);
          end
          if (group_out_valid && groups_done_q == 5'(AvgRows - 1)) begin
            state_q <= AvgDrain;
          end
        end
        AvgDrain: begin
          if (writes_open_q == '0 && credits_q == 5'(QueueDepth)) begin
            state_q <= AvgIdle;
          end
        end
        default: state_q <= AvgIdle;
      endcase

      // credits bound what the writeback queue must hold
      credits_q <= credits_q - 5'(issue_group) + 5'(beat_popped) + 5'(beat_skipped);
      if (wr_req_valid_o && wr_req_ready_i) begin
        writes_issued_q <= writes_issued_q + 5'd1;
      end
      writes_open_q <= writes_open_q + 5'(wr_req_valid_o && wr_req_ready_i) - 5'(rsp_seen);
    end
  end

  assign busy_o = (state_q != AvgIdle);
  assign done_o = (state_q == AvgDrain) && (writes_open_q == '0) && (credits_q == 5'(QueueDepth));

  assign rd_valid_o = issue_group;
  assign rd_req_o = '{slot: slot_q, row: {group_q[3:0], 2'd0}};

  // ==========================================================================
  // Row replication and column clamp
  // ==========================================================================

  logic [PipeDepth-1:0] pipe_valid_q;
  logic [          3:0] pipe_group_q [PipeDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      for (int stage = 0; stage < PipeDepth; stage++) begin
        pipe_group_q[stage] <= '0;
      end
    end else begin
      pipe_valid_q    <= {pipe_valid_q[PipeDepth-2:0], issue_group};
      pipe_group_q[0] <= group_q[3:0];
      for (int stage = 1; stage < PipeDepth; stage++) begin
        pipe_group_q[stage] <= pipe_group_q[stage-1];
      end
    end
  end

  // data of the group read two cycles ago
  logic                data_valid;
  logic          [3:0] data_group;
  sample_row64_t       last_row_q;
  sample_row64_t       rows_fixed     [PortRows];
  sample_row64_t       rows_clamped_q [PortRows];
  logic          [5:0] last_valid_row;

  assign data_valid     = pipe_valid_q[1];
  assign data_group     = pipe_group_q[1];
  assign last_valid_row = 6'(valid_rows_q - 7'd1);

  always_comb begin
    for (int row = 0; row < PortRows; row++) begin
      logic [6:0] frame_row;
      frame_row = {1'b0, data_group, 2'(row)};
      if (frame_row < valid_rows_q) begin
        rows_fixed[row] = rd_data_i[row];
      end else if (last_valid_row[5:2] == data_group) begin
        rows_fixed[row] = rd_data_i[last_valid_row[1:0]];
      end else begin
        rows_fixed[row] = last_row_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_row_q <= '0;
      for (int row = 0; row < PortRows; row++) begin
        rows_clamped_q[row] <= '0;
      end
    end else if (data_valid) begin
      if (last_valid_row[5:2] == data_group) begin
        last_row_q <= rd_data_i[last_valid_row[1:0]];
      end
      for (int row = 0; row < PortRows; row++) begin
        logic [SampleW-1:0] edge_sample;
        edge_sample = rows_fixed[row][valid_cols_q-7'd1];
        for (int column = 0; column < SbSize; column++) begin
          rows_clamped_q[row][column] <= (7'(column) < valid_cols_q) ? rows_fixed[row][column] : edge_sample;
        end
      end
    end
  end

  // ==========================================================================
  // Sum of each 4x4 group
  // ==========================================================================

  logic     [SumW-3:0] row_sums_q[16] [PortRows];
  logic     [SumW-1:0] group_sums[16];
  avg_row_t            avg_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int column = 0; column < 16; column++) begin
        for (int row = 0; row < PortRows; row++) begin
          row_sums_q[column][row] <= '0;
        end
      end
      avg_row_q <= '0;
    end else begin
      if (pipe_valid_q[2]) begin
        for (int column = 0; column < 16; column++) begin
          for (int row = 0; row < PortRows; row++) begin
            row_sums_q[column][row] <= (SumW-2)'(rows_clamped_q[row][4*column])
                                       + (SumW-2)'(rows_clamped_q[row][4*column+1])
                                       + (SumW-2)'(rows_clamped_q[row][4*column+2])
                                       + (SumW-2)'(rows_clamped_q[row][4*column+3]);
          end
        end
      end
      if (pipe_valid_q[3]) begin
        for (int column = 0; column < 16; column++) begin
          avg_row_q[column] <= SampleW'((group_sums[column] + SumW'(8)) >> 4);
        end
      end
    end
  end

  always_comb begin
    for (int column = 0; column < 16; column++) begin
      group_sums[column] = SumW'(row_sums_q[column][0]) + SumW'(row_sums_q[column][1])
                           + SumW'(row_sums_q[column][2]) + SumW'(row_sums_q[column][3]);
    end
  end

  assign group_out_valid = pipe_valid_q[4];
  assign avg_write_o     = group_out_valid;
  assign avg_address_o   = {slot_q, pipe_group_q[4]};
  assign avg_data_o      = avg_row_q;

  // ==========================================================================
  // Writeback beats
  // ==========================================================================

  typedef struct packed {
    axi_wr_req_t request;
    axi_wr_dat_t data;
  } wb_beat_t;

  wb_beat_t beat;
  logic     beat_push;
  logic     beat_valid;
  wb_beat_t beat_head;
  logic     beat_ready;

  always_comb begin
    logic [AxiAddrW-1:0] address;
    logic [         4:0] offset;
    address              = row_address_q;
    offset               = address[4:0];
    beat                 = '0;
    beat.request.addr    = {address[AxiAddrW-1:5], 5'd0};
    beat.request.len     = '0;
    beat.request.session = job_q.session;
    beat.request.job_seq = job_q.job_seq;
    beat.request.tag     = {1'b0, pipe_group_q[4]};
    beat.data.last       = 1'b1;
    for (int column = 0; column < 16; column++) begin
      if (5'(column) < avg_cols_q) begin
        if (job_q.bd10) begin
          beat.data.data[16*column+:16] = 16'(avg_row_q[column]);
          beat.data.strb[2*column+:2]   = 2'b11;
        end else begin
          beat.data.data[8*(32'(offset)+column)+:8] = avg_row_q[column][7:0];
          beat.data.strb[32'(offset)+column]        = 1'b1;
        end
      end
    end
  end

  // rows below the averaged plane are not written
  assign beat_push = group_out_valid && job_q.avg_writeback && (5'(pipe_group_q[4]) < avg_rows_q);

  // The credit count covers the beats that never enter the queue, so the
  // issue side only has to know the queue depth.
  assign beat_popped = beat_valid && beat_ready;
  assign beat_skipped = group_out_valid && !beat_push;

  mme_fifo #(
      .data_t(wb_beat_t),
      .Depth (QueueDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_push),
      .in_ready_o (),
      .in_data_i  (beat),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_data_o (beat_head),
      .count_o    ()
  );

  // request and data leave together
  logic request_sent_q;
  logic data_sent_q;

  assign wr_req_valid_o = beat_valid && !request_sent_q;
  assign wr_req_o       = beat_head.request;
  assign wr_dat_valid_o = beat_valid && !data_sent_q;
  assign wr_dat_o       = beat_head.data;
  assign beat_ready     = (request_sent_q || wr_req_ready_i) && (data_sent_q || wr_dat_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_sent_q <= 1'b0;
      data_sent_q    <= 1'b0;
    end else if (beat_valid && beat_ready) begin
      request_sent_q <= 1'b0;
      data_sent_q    <= 1'b0;
    end else begin
      if (wr_req_valid_o && wr_req_ready_i) request_sent_q <= 1'b1;
      if (wr_dat_valid_o && wr_dat_ready_i) data_sent_q <= 1'b1;
    end
  end

  assign rsp_seen = wr_rsp_valid_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `MME_ASSERT(a_start_idle, start_i |-> state_q == AvgIdle, clk_i, rst_ni)
  `MME_ASSERT(a_credit_bound, credits_q <= 5'(QueueDepth), clk_i, rst_ni)
  `MME_ASSERT(a_no_stray_response, wr_rsp_valid_i |-> writes_open_q != '0, clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_wr_req, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_wr_dat, wr_dat_valid_o, wr_dat_ready_i, wr_dat_o, clk_i, rst_ni)

  logic unused;
  assign unused = ^{wr_rsp_i, writes_issued_q, pipe_valid_q[5], rows_left[DimW-1:7], cols_left[DimW-1:7]};

endmodule
