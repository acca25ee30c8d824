// ============================================================================
// mme_regs.sv : APB4 register file, session contexts and interrupts
// ============================================================================

`include "mme_assert.svh"

module mme_regs
  import mme_pkg::*;
  import mme_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [         3:0] apb_pstrb_i,
    // PPROT carries no meaning for this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    output logic [NumSessions-1:0] irq_o,

    // configuration
    output sess_cfg_t [NumSessions-1:0] sess_cfg_o,
    output logic                        enable_o,
    output logic                        quiesce_o,
    output logic      [  OutLimitW-1:0] out_min_o,
    input  logic                        idle_i,

    // descriptor engine
    output logic        [NumSessions-1:0][RingIdxW-1:0] tail_o,
    output logic        [NumSessions-1:0][RingIdxW-1:0] cpl_count_o,
    output logic                                        doorbell_valid_o,
    output logic        [   SessionW-1:0]               doorbell_session_o,
    output logic        [   RingIdxW-1:0]               doorbell_tail_o,
    output logic                                        cmd_valid_o,
    output sess_cmd_t                                   cmd_o,
    input  logic                                        ctx_rd_valid_i,
    input  logic        [   SessionW-1:0]               ctx_rd_session_i,
    output sess_ctx_t                                   ctx_rd_data_o,
    input  logic        [NumSessions-1:0][RingIdxW-1:0] head_i,
    input  sess_state_e [NumSessions-1:0]               state_i,
    input  err_e        [NumSessions-1:0]               error_i,
    input  logic        [NumSessions-1:0]               reset_done_i,

    // result writer
    input  logic                      cpl_base_rd_valid_i,
    output logic                      cpl_base_rd_ready_o,
    input  logic       [SessionW-1:0] cpl_base_rd_session_i,
    output logic       [AxiAddrW-6:0] cpl_base_rd_data_o,
    input  logic                      cpl_valid_i,
    input  cpl_event_t                cpl_i,
    input  logic                      perf_sb_i
);

  localparam int unsigned WordW = ApbAddrW - 2;

  // context RAM words: COST0 to COST3, DESC_LO, DESC_HI, CPL_LO, CPL_HI
  localparam int unsigned CostWords = CostEntries * CostEntryW / 32;
  localparam int unsigned CtxDescLo = CostWords;
  localparam int unsigned CtxDescHi = CostWords + 1;
  localparam int unsigned CtxCplLo = CostWords + 2;
  localparam int unsigned CtxCplHi = CostWords + 3;
  localparam int unsigned CtxWords = CostWords + 4;
  localparam int unsigned CtxWordSelW = $clog2(CtxWords);

  typedef enum logic [1:0] {
    ApbIdle,
    ApbSelect,
    ApbEval,
    ApbResp
  } apb_state_e;

  // session word offsets
  localparam logic [5:0] OffSched = 6'd0;
  localparam logic [5:0] OffLiveCap = 6'd1;
  localparam logic [5:0] OffBwRate = 6'd2;
  localparam logic [5:0] OffBwDepth = 6'd3;
  localparam logic [5:0] OffOutLimit = 6'd4;
  localparam logic [5:0] OffDescLo = 6'd8;
  localparam logic [5:0] OffDescHi = 6'd9;
  localparam logic [5:0] OffCplLo = 6'd10;
  localparam logic [5:0] OffCplHi = 6'd11;
  localparam logic [5:0] OffRingLog2 = 6'd12;
  localparam logic [5:0] OffDoorbell = 6'd13;
  localparam logic [5:0] OffHead = 6'd14;
  localparam logic [5:0] OffCplCount = 6'd15;
  localparam logic [5:0] OffWinFirst = 6'd16;
  localparam logic [5:0] OffWinLast = 6'd31;
  localparam logic [5:0] OffCostFirst = 6'd32;
  localparam logic [5:0] OffCostLast = 6'd35;
  localparam logic [5:0] OffCmd = 6'd48;
  localparam logic [5:0] OffStatus = 6'd49;
  localparam logic [5:0] OffIrqEnable = 6'd50;
  localparam logic [5:0] OffIrqPend = 6'd51;

  // global word offsets
  localparam logic [2:0] GlbId = 3'd0;
  localparam logic [2:0] GlbVersion = 3'd1;
  localparam logic [2:0] GlbCtrl = 3'd2;
  localparam logic [2:0] GlbStatus = 3'd3;
  localparam logic [2:0] GlbOutMin = 3'd4;
  localparam logic [2:0] GlbIrqStatus = 3'd5;
  localparam logic [2:0] GlbPerfSb = 3'd6;
  localparam logic [2:0] GlbPerfCyc = 3'd7;

  // reset values
  localparam logic [WeightW-1:0] WeightReset = 8'd1;
  localparam logic [CapW-1:0] CapReset = 8'h40;
  localparam logic [3:0] DepthReset = 4'd8;
  localparam logic [BwDepthW-1:0] BwDepthReset = 20'hF_FFFF;
  localparam logic [OutLimitW-1:0] OutLimitReset = 7'd64;
  localparam logic [OutLimitW-1:0] OutMinReset = 7'd32;
  localparam logic [RingLog2W-1:0] RingReset = 4'd1;

  // ==========================================================================
  // Storage
  // ==========================================================================

  sess_cfg_t                    cfg_q         [NumSessions];
  logic       [   CtxWords-1:0] ctx_valid_q   [NumSessions];
  logic       [   RingIdxW-1:0] tail_q        [NumSessions];
  logic       [   RingIdxW-1:0] cpl_count_q   [NumSessions];
  logic       [            1:0] irq_en_q      [NumSessions];
  logic       [            1:0] irq_pend_q    [NumSessions];
  logic       [NumSessions-1:0] halted_q;
  logic       [NumSessions-1:0] irq_q;
  logic                         enable_q;
  logic                         quiesce_q;
  logic       [  OutLimitW-1:0] out_min_q;
  logic       [           31:0] perf_sb_q;
  logic       [           31:0] perf_cycles_q;

  // ==========================================================================
  // APB sequence
  // ==========================================================================

  apb_state_e                   apb_q;
  logic                         ready_q;
  logic       [      WordW-1:0] addr_q;
  logic                         write_q;
  logic       [           31:0] wdata_q;
  logic                         strb_full_q;
  logic       [           31:0] prdata_q;
  logic                         pslverr_q;

  // selected session
  logic                         is_global;
  logic                         is_session;
  logic       [   SessionW-1:0] sel;
  logic       [            5:0] offset;

  assign is_global  = (addr_q[WordW-1:3] == '0);
  assign is_session = (addr_q[WordW-1:12] == '0) && (addr_q[11] ^ addr_q[10]);
  assign sel        = {~addr_q[10], addr_q[9:6]};
  assign offset     = addr_q[5:0];

  logic                   ctx_word;
  logic [CtxWordSelW-1:0] ctx_index;

  always_comb begin
    ctx_word  = is_session;
    ctx_index = CtxWordSelW'(offset[1:0]);
    if (offset == OffDescLo) begin
      ctx_index = CtxWordSelW'(CtxDescLo);
    end else if (offset == OffDescHi) begin
      ctx_index = CtxWordSelW'(CtxDescHi);
    end else if (offset == OffCplLo) begin
      ctx_index = CtxWordSelW'(CtxCplLo);
    end else if (offset == OffCplHi) begin
      ctx_index = CtxWordSelW'(CtxCplHi);
    end else if (offset < OffCostFirst || offset > OffCostLast) begin
      ctx_word = 1'b0;
    end
  end

  // The descriptor engine owns the context RAM read port in any cycle it
  // reads, because its fetch cannot wait. An APB access to a context word
  // stays in ApbSelect for that cycle. The engine never reads in two
  // consecutive cycles, so the access gains at most one wait state. The
  // result writer reads last, as it reads well ahead of its completion.
  logic apb_ctx_wait;
  logic apb_ctx_read;

  assign apb_ctx_wait = ctx_word && ctx_rd_valid_i;
  assign apb_ctx_read = (apb_q == ApbSelect) && ctx_word && !ctx_rd_valid_i;

  sess_cfg_t                  snap_cfg_q;
  logic        [CtxWords-1:0] snap_ctx_valid_q;
  logic        [RingIdxW-1:0] snap_tail_q;
  logic        [         1:0] snap_irq_en_q;
  logic        [         1:0] snap_irq_pend_q;
  sess_state_e                snap_state_q;
  err_e                       snap_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_q       <= ApbIdle;
      ready_q     <= 1'b0;
      addr_q      <= '0;
      write_q     <= 1'b0;
      wdata_q     <= '0;
      strb_full_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      unique case (apb_q)
        ApbIdle: begin
          if (ready_q && apb_psel_i && apb_penable_i) begin
            addr_q      <= apb_paddr_i[ApbAddrW-1:2];
            write_q     <= apb_pwrite_i;
            wdata_q     <= apb_pwdata_i;
            strb_full_q <= (apb_pstrb_i == 4'hF);
            apb_q       <= ApbSelect;
          end
        end
        ApbSelect: begin
          if (!apb_ctx_wait) begin
            apb_q <= ApbEval;
          end
        end
        ApbEval: apb_q <= ApbResp;
        default: apb_q <= ApbIdle;
      endcase
    end
  end

  // session snapshot
  always_ff @(posedge clk_i) begin
    if (apb_q == ApbSelect) begin
      snap_cfg_q       <= cfg_q[sel];
      snap_ctx_valid_q <= ctx_valid_q[sel];
      snap_tail_q      <= tail_q[sel];
      snap_irq_en_q    <= irq_en_q[sel];
      snap_irq_pend_q  <= irq_pend_q[sel];
      snap_state_q     <= state_i[sel];
      snap_error_q     <= error_i[sel];
    end
  end

  // ==========================================================================
  // Decode and checks
  // ==========================================================================

  logic [        31:0] rdata;
  logic                mapped;
  logic                read_only;
  logic                idle_only;
  logic                write_error;
  logic                doorbell_ok;
  logic                cmd_ok;
  logic                do_write;
  logic [  RingIdxW:0] ring_entries;
  logic [RingIdxW-1:0] head_used;
  logic [RingIdxW-1:0] tail_used;
  logic [RingIdxW-1:0] cpl_now;
  logic [         1:0] win;
  logic [        31:0] ctx_word_rdata;

  assign win = offset[3:2];

  always_comb begin
    logic [RingLog2W-1:0] log2_eff;
    log2_eff = (snap_cfg_q.ring_log2 >= RingLog2W'(1) &&
                snap_cfg_q.ring_log2 <= RingLog2W'(RingMaxLog2)) ? snap_cfg_q.ring_log2 :
                                                                    RingLog2W'(1);
    ring_entries = (RingIdxW + 1)'(1) << log2_eff;
  end

  // the ring check uses HEAD and CPL_COUNT of the write cycle itself
  assign cpl_now = cpl_count_q[sel];
  assign head_used = head_i[sel] - cpl_now;
  assign tail_used = wdata_q[RingIdxW-1:0] - cpl_now;
  assign doorbell_ok = (head_used <= tail_used) && ((RingIdxW + 1)'(tail_used) <= ring_entries) &&
                       (state_i[sel] != SessResetting);
  assign cmd_ok      = !((wdata_q[0] && wdata_q[1]) || (wdata_q[0] && wdata_q[2]) ||
                         (wdata_q[1] && wdata_q[2]));

  always_comb begin
    rdata     = '0;
    mapped    = 1'b0;
    read_only = 1'b0;
    idle_only = 1'b0;
    if (is_global) begin
      mapped = 1'b1;
      unique case (addr_q[2:0])
        GlbId: begin
          rdata = BlockId;
          read_only = 1'b1;
        end
        GlbVersion: begin
          rdata = BlockVersion;
          read_only = 1'b1;
        end
        GlbCtrl:   rdata = {30'd0, quiesce_q, enable_q};
        GlbStatus: begin
          rdata = {31'd0, idle_i};
          read_only = 1'b1;
        end
        GlbOutMin: rdata = 32'(out_min_q);
        GlbIrqStatus: begin
          rdata = irq_q;
          read_only = 1'b1;
        end
        GlbPerfSb: begin
          rdata = perf_sb_q;
          read_only = 1'b1;
        end
        GlbPerfCyc: begin
          rdata = perf_cycles_q;
          read_only = 1'b1;
        end
        default:   rdata = '0;
      endcase
    end else if (is_session) begin
      mapped = 1'b1;
      if (offset >= OffWinFirst && offset <= OffWinLast) begin
        idle_only = 1'b1;
        unique case (offset[1:0])
          2'd0: rdata = {snap_cfg_q.windows[win].base_block[25:0], 6'd0};
          2'd1:
          rdata = {
            22'd0,
            snap_cfg_q.windows[win].write_en,
            snap_cfg_q.windows[win].read_en,
            snap_cfg_q.windows[win].base_block[33:26]
          };
          2'd2: rdata = {snap_cfg_q.windows[win].limit_block[25:0], 6'd0};
          default: rdata = {24'd0, snap_cfg_q.windows[win].limit_block[33:26]};
        endcase
      end else if (offset >= OffCostFirst && offset <= OffCostLast) begin
        rdata = ctx_word_rdata;
      end else begin
        unique case (offset)
          OffSched:
          rdata = {
            16'd0, snap_cfg_q.weight, snap_cfg_q.priority_level, 3'd0, snap_cfg_q.sess_class
          };
          OffLiveCap: rdata = {20'd0, snap_cfg_q.live_depth, snap_cfg_q.live_cap};
          OffBwRate: rdata = 32'(snap_cfg_q.bw_rate);
          OffBwDepth: rdata = 32'(snap_cfg_q.bw_depth);
          OffOutLimit: rdata = 32'(snap_cfg_q.out_limit);
          OffDescLo: begin
            rdata = ctx_word_rdata;
            idle_only = 1'b1;
          end
          OffDescHi: begin
            rdata = ctx_word_rdata;
            idle_only = 1'b1;
          end
          OffCplLo: begin
            rdata = ctx_word_rdata;
            idle_only = 1'b1;
          end
          OffCplHi: begin
            rdata = ctx_word_rdata;
            idle_only = 1'b1;
          end
          OffRingLog2: begin
            rdata = 32'(snap_cfg_q.ring_log2);
            idle_only = 1'b1;
          end
          OffDoorbell: rdata = 32'(snap_tail_q);
          OffHead: begin
            rdata = 32'(head_i[sel]);
            read_only = 1'b1;
          end
          OffCplCount: begin
            rdata = 32'(cpl_now);
            read_only = 1'b1;
          end
          OffCmd: rdata = '0;
          OffStatus: begin
            rdata     = {20'd0, snap_error_q, 6'd0, snap_state_q};
            read_only = 1'b1;
          end
          OffIrqEnable: rdata = 32'(snap_irq_en_q);
          OffIrqPend: rdata = 32'(snap_irq_pend_q);
          default: mapped = 1'b0;
        endcase
      end
    end
  end

  always_comb begin
    write_error = !strb_full_q || read_only || (idle_only && snap_state_q != SessIdle);
    if (is_session && offset == OffDoorbell && !doorbell_ok) begin
      write_error = 1'b1;
    end
    if (is_session && offset == OffCmd && !cmd_ok) begin
      write_error = 1'b1;
    end
  end

  assign do_write = (apb_q == ApbEval) && write_q && mapped && !write_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (apb_q == ApbEval) begin
      prdata_q  <= (write_q || !mapped) ? '0 : rdata;
      pslverr_q <= !mapped || (write_q && write_error);
    end
  end

  assign apb_pready_o  = (apb_q == ApbResp);
  assign apb_prdata_o  = apb_pready_o ? prdata_q : '0;
  assign apb_pslverr_o = apb_pready_o && pslverr_q;

  // ==========================================================================
  // Register updates
  // ==========================================================================

  logic glb_write;
  logic ses_write;

  assign glb_write = do_write && is_global;
  assign ses_write = do_write && is_session;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      quiesce_q     <= 1'b0;
      out_min_q     <= OutMinReset;
      perf_sb_q     <= '0;
      perf_cycles_q <= '0;
    end else begin
      if (glb_write && addr_q[2:0] == GlbCtrl) begin
        enable_q  <= wdata_q[0];
        quiesce_q <= wdata_q[1];
      end
      if (glb_write && addr_q[2:0] == GlbOutMin) begin
        out_min_q <= wdata_q[OutLimitW-1:0];
      end
      perf_sb_q     <= perf_sb_q + 32'(perf_sb_i);
      perf_cycles_q <= perf_cycles_q + 32'(enable_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        cfg_q[s]            <= '{sess_class: ClassVod, default: '0};
        cfg_q[s].weight     <= WeightReset;
        cfg_q[s].live_cap   <= CapReset;
        cfg_q[s].live_depth <= DepthReset;
        cfg_q[s].bw_depth   <= BwDepthReset;
        cfg_q[s].out_limit  <= OutLimitReset;
        cfg_q[s].ring_log2  <= RingReset;
        tail_q[s]           <= '0;
        cpl_count_q[s]      <= '0;
        irq_en_q[s]         <= '0;
        irq_pend_q[s]       <= '0;
      end
      halted_q <= '0;
      irq_q    <= '0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        logic       here;
        logic [1:0] set;
        logic [1:0] clear;
        here = ses_write && sel == SessionW'(s);
        set = {
          state_i[s] == SessHalted && !halted_q[s], cpl_valid_i && cpl_i.session == SessionW'(s)
        };
        clear = (here && offset == OffIrqPend) ? wdata_q[1:0] : 2'b00;

        if (here) begin
          unique case (offset)
            OffSched: begin
              cfg_q[s].sess_class     <= sess_class_e'(wdata_q[0]);
              cfg_q[s].priority_level <= wdata_q[7:4];
              cfg_q[s].weight         <= wdata_q[15:8];
            end
            OffLiveCap: begin
              cfg_q[s].live_cap   <= wdata_q[7:0];
              cfg_q[s].live_depth <= wdata_q[11:8];
            end
            OffBwRate:    cfg_q[s].bw_rate   <= wdata_q[BwRateW-1:0];
            OffBwDepth:   cfg_q[s].bw_depth  <= wdata_q[BwDepthW-1:0];
            OffOutLimit:  cfg_q[s].out_limit <= wdata_q[OutLimitW-1:0];
            OffRingLog2:  cfg_q[s].ring_log2 <= wdata_q[RingLog2W-1:0];
            OffDoorbell:  tail_q[s]   <= wdata_q[RingIdxW-1:0];
            OffIrqEnable: irq_en_q[s] <= wdata_q[1:0];
            default: begin
              if (offset >= OffWinFirst && offset <= OffWinLast) begin
                unique case (offset[1:0])
                  2'd0:    cfg_q[s].windows[win].base_block[25:0] <= wdata_q[31:6];
                  2'd1: begin
                    cfg_q[s].windows[win].base_block[33:26] <= wdata_q[7:0];
                    cfg_q[s].windows[win].read_en           <= wdata_q[8];
                    cfg_q[s].windows[win].write_en          <= wdata_q[9];
                  end
                  2'd2:    cfg_q[s].windows[win].limit_block[25:0] <= wdata_q[31:6];
                  default: cfg_q[s].windows[win].limit_block[33:26] <= wdata_q[7:0];
                endcase
              end
            end
          endcase
        end

        // counters and pending bits; a session reset wins over everything
        if (reset_done_i[s]) begin
          tail_q[s]      <= '0;
          cpl_count_q[s] <= '0;
          irq_pend_q[s]  <= '0;
        end else begin
          cpl_count_q[s] <= cpl_count_q[s] + RingIdxW'(set[0]);
          irq_pend_q[s]  <= (irq_pend_q[s] & ~clear) | set;
        end

        halted_q[s] <= (state_i[s] == SessHalted);
        irq_q[s]    <= |(irq_pend_q[s] & irq_en_q[s]);
      end
    end
  end

  // commands
  logic      cmd_valid_q;
  sess_cmd_t cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '{cmd: CmdNone, default: '0};
    end else begin
      cmd_valid_q   <= ses_write && offset == OffCmd && wdata_q[2:0] != '0;
      cmd_q.session <= sel;
      cmd_q.cmd     <= wdata_q[0] ? CmdAbort : (wdata_q[1] ? CmdReset : CmdResume);
    end
  end

  // ==========================================================================
  // Context RAM
  // ==========================================================================

  // The RAM is not reset. A word reads as 0 until its first write after
  // reset, which the valid bits track.
  logic [CtxWords-1:0]       ctx_rd_valid_q;
  logic [CtxWords-1:0][31:0] ram_wdata;
  logic                      ram_re;
  logic                      engine_re;
  logic [SessionW-1:0]       ram_raddr;
  logic [CtxWords-1:0][31:0] ram_rdata;
  logic [CtxWords-1:0][31:0] ctx_words;
  logic [        31:0]       ctx_wword;

  // stored as read back
  always_comb begin
    ctx_wword = wdata_q;
    if (offset == OffDescLo) begin
      ctx_wword = {wdata_q[31:6], 6'd0};
    end else if (offset == OffCplLo) begin
      ctx_wword = {wdata_q[31:5], 5'd0};
    end else if (offset == OffDescHi || offset == OffCplHi) begin
      ctx_wword = 32'(wdata_q[7:0]);
    end
  end

  // write port
  // The write is decoded in the last ApbSelect cycle and registered, so the
  // RAM pins are driven by flops and the word is still written at the end of
  // ApbEval. The idle check reads STATE in the cycle that snap_state_q samples.
  logic                   ctx_idle_only;
  logic                   ctx_write;
  logic [   CtxWords-1:0] ram_we_q;
  logic [   SessionW-1:0] ram_waddr_q;
  logic [           31:0] ram_wword_q;
  logic                   ctx_write_q;
  logic [CtxWordSelW-1:0] ctx_index_q;

  assign ctx_idle_only = (offset < OffCostFirst);
  assign ctx_write     = (apb_q == ApbSelect) && !apb_ctx_wait && write_q && ctx_word && strb_full_q
                         && (!ctx_idle_only || state_i[sel] == SessIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_we_q    <= '0;
      ctx_write_q <= 1'b0;
    end else begin
      ram_we_q    <= ctx_write ? CtxWords'(1) << ctx_index : '0;
      ctx_write_q <= ctx_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_write) begin
      ram_waddr_q <= sel;
      ram_wword_q <= ctx_wword;
      ctx_index_q <= ctx_index;
    end
  end

  assign ram_wdata = {CtxWords{ram_wword_q}};

  // read port order: descriptor engine, APB, result writer
  assign cpl_base_rd_ready_o = !ctx_rd_valid_i && !apb_ctx_read;

  assign engine_re = ctx_rd_valid_i || (cpl_base_rd_valid_i && cpl_base_rd_ready_o);
  assign ram_re = engine_re || apb_ctx_read;
  assign ram_raddr = ctx_rd_valid_i ? ctx_rd_session_i : apb_ctx_read ? sel : cpl_base_rd_session_i;

  mme_ram_1r1w_be #(
      .Depth  (NumSessions),
      .Width  (CtxWords * 32),
      .Granule(32)
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we_q),
      .waddr_i(ram_waddr_q),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        ctx_valid_q[s] <= '0;
      end
      ctx_rd_valid_q <= '0;
    end else begin
      // The valid bits take their own copy of the write, so the RAM's
      // enable flops load only the RAM's mask and enable pins.
      if (ctx_write_q) begin
        ctx_valid_q[ram_waddr_q][ctx_index_q] <= 1'b1;
      end
      if (engine_re) begin
        ctx_rd_valid_q <= ctx_valid_q[ram_raddr];
      end
    end
  end

  // APB word, read in ApbSelect and used in ApbEval
  assign ctx_word_rdata = snap_ctx_valid_q[ctx_index] ? ram_rdata[ctx_index] : '0;

  // descriptor engine and result writer view
  always_comb begin
    for (int w = 0; w < CtxWords; w++) begin
      ctx_words[w] = ctx_rd_valid_q[w] ? ram_rdata[w] : '0;
    end
    ctx_rd_data_o.cost      = ctx_words[CostWords-1:0];
    ctx_rd_data_o.desc_base = {ctx_words[CtxDescHi][7:0], ctx_words[CtxDescLo][31:6]};
    cpl_base_rd_data_o      = {ctx_words[CtxCplHi][7:0], ctx_words[CtxCplLo][31:5]};
  end

  // ==========================================================================
  // DOORBELL in flight
  // ==========================================================================

  // A DOORBELL write from ApbSelect until it lands at the end of ApbEval.
  // The descriptor engine discards a fetch whose index it moves TAIL back to.
  logic doorbell_write;

  assign doorbell_write     = write_q && strb_full_q && is_session && offset == OffDoorbell;
  assign doorbell_valid_o   = doorbell_write && (apb_q == ApbSelect || apb_q == ApbEval);
  assign doorbell_session_o = sel;
  assign doorbell_tail_o    = wdata_q[RingIdxW-1:0];

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      sess_cfg_o[s]  = cfg_q[s];
      tail_o[s]      = tail_q[s];
      cpl_count_o[s] = cpl_count_q[s];
    end
  end

  assign irq_o       = irq_q;
  assign enable_o    = enable_q;
  assign quiesce_o   = quiesce_q;
  assign out_min_o   = out_min_q;
  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o       = cmd_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `MME_ASSERT(a_apb_stable, apb_q != ApbIdle |-> apb_psel_i && apb_penable_i, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_pready_known, apb_pready_o, clk_i, rst_ni)
  `MME_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `MME_ASSERT(a_ctx_write_in_eval, (|ram_we_q) == (ses_write && ctx_word), clk_i, rst_ni)
  `MME_ASSERT(a_ctx_write_copy, ctx_write_q == (|ram_we_q), clk_i, rst_ni)
  `MME_ASSERT(a_ctx_read_spacing, ctx_rd_valid_i |=> !ctx_rd_valid_i, clk_i, rst_ni)
  // a DOORBELL lands one cycle after its ApbSelect
  `MME_ASSERT(a_doorbell_select, doorbell_valid_o && apb_q == ApbSelect |=> apb_q == ApbEval,
              clk_i, rst_ni)
  `MME_ASSERT_HANDSHAKE(a_cpl_base_rd, cpl_base_rd_valid_i, cpl_base_rd_ready_o,
                        cpl_base_rd_session_i, clk_i, rst_ni)

endmodule
