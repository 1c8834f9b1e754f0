// -----------------------------------------------------------------------------------------------
// axl_regs_lpf -- list prefetcher registers of the register block (core clock domain).
// Function : the group 0x200 to 0x2FF: sixteen words per list context at 0x200 + 0x40 x c
//            (CTRL, FILTER, record and play list bases and lengths, STATUS, REC_POS, PLAY_POS
//            and the five counters), as the specification's List prefetcher chapter. Derives the
//            start, stop and position-write pulses of the contexts from accepted writes, counts
//            the contexts' counter pulses, and raises the LPF_DONE and LPF_ERR interrupt pulses.
//            Offsets of contexts that are not configured, and 0x280 to 0x2FF, are unmapped.
// Latency  : a write takes effect at the next edge (its pulses in the cycle after); rdata_o,
//            unmapped_o and refuse_o are combinational from the word, the write data and the
//            registers.
// Handshake: none; wr_en_i is a one-cycle strobe of an accepted write to the group.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_regs_lpf
  import axl_pkg::*;
  import axl_list_pf_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // access: word within the group, write data and strobes, write strobe, result
  input  logic [5:0]                           word_i,
  input  logic                                 write_i,
  input  logic [AXL_APB_DATA_W-1:0]            wdata_i,
  input  logic [AXL_APB_STRB_W-1:0]            strb_i,
  input  logic                                 wr_en_i,
  output logic                                 unmapped_o,  // PSLVERR for a read or write
  output logic                                 refuse_o,    // PSLVERR for a write
  output logic [AXL_APB_DATA_W-1:0]            rdata_o,
  // contexts
  output axl_lpf_ctl_t  [AXL_MAX_LPF_CTX-1:0]  ctl_o,
  input  axl_lpf_stat_t [AXL_MAX_LPF_CTX-1:0]  stat_i,
  // interrupt pulses
  output logic                                 done_o,
  output logic                                 err_o
);

  localparam int unsigned DataW = AXL_APB_DATA_W;
  localparam int unsigned StrbW = AXL_APB_STRB_W;
  localparam int unsigned NumCtx = Cfg.num_lpf_ctx;
  localparam int unsigned MaxCtx = AXL_MAX_LPF_CTX;
  localparam int unsigned NumCnt = 5;
  localparam int unsigned CntW = AXL_LPF_CNT_W;
  localparam int unsigned PosW = AXL_LPF_POS_W;
  localparam int unsigned LenW = AXL_LPF_LEN_W;

  // Words of a context
  localparam logic [3:0] WCtrl = 4'h0;
  localparam logic [3:0] WFilter = 4'h1;
  localparam logic [3:0] WRecLo = 4'h2;
  localparam logic [3:0] WRecHi = 4'h3;
  localparam logic [3:0] WRecLen = 4'h4;
  localparam logic [3:0] WPlayLo = 4'h5;
  localparam logic [3:0] WPlayHi = 4'h6;
  localparam logic [3:0] WPlayLen = 4'h7;
  localparam logic [3:0] WStatus = 4'h8;
  localparam logic [3:0] WRecPos = 4'h9;
  localparam logic [3:0] WPlayPos = 4'hA;
  localparam logic [3:0] WCnt0 = 4'hB;  // MATCH, NOMATCH, SKIP, ISSUE, DROP

  // CTRL fields
  localparam int unsigned ModeLsb = 0;
  localparam int unsigned PauseBit = 2;
  localparam int unsigned ResumeBit = 3;
  localparam int unsigned DepthLsb = 8;
  localparam int unsigned PartLsb = 12;
  // FILTER fields
  localparam int unsigned PortMaskLsb = 0;
  localparam int unsigned PartMaskLsb = 8;
  // Base address split: LO holds PA[31:6] in bits [31:6], HI PA[39:32] in bits [7:0]
  localparam int unsigned LoLaW = DataW - AXL_OFFSET_W;  // 26 line address bits in LO
  localparam int unsigned HiLaW = AXL_LA_W - LoLaW;  // 8 in HI

  localparam logic [AXL_LPF_DEPTH_W-1:0] DepthRst = AXL_LPF_DEPTH_W'(4);
  localparam logic [AXL_MAX_PORTS-1:0] PortMaskRst = AXL_MAX_PORTS'((1 << Cfg.num_ports) - 1);

  `AXL_ELAB_CHECK(gen_chk_ctx, NumCtx <= MaxCtx, "axl_regs_lpf: context count out of range")
  `AXL_ELAB_CHECK(gen_chk_w, (PosW <= DataW) && (LenW <= DataW) && (HiLaW <= 8),
                  "axl_regs_lpf: fields beyond a word")

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  axl_lpf_mode_e [MaxCtx-1:0]                    mode_q;
  logic          [MaxCtx-1:0]                    pause_q;
  logic          [MaxCtx-1:0][AXL_LPF_DEPTH_W-1:0] depth_q;
  logic          [MaxCtx-1:0][AXL_PART_W-1:0]    part_q;
  logic          [MaxCtx-1:0][AXL_MAX_PORTS-1:0] port_mask_q;
  logic          [MaxCtx-1:0][AXL_MAX_PARTS-1:0] part_mask_q;
  logic          [MaxCtx-1:0][AXL_LA_W-1:0]      rec_base_q;
  logic          [MaxCtx-1:0][LenW-1:0]          rec_len_q;
  logic          [MaxCtx-1:0][AXL_LA_W-1:0]      play_base_q;
  logic          [MaxCtx-1:0][LenW-1:0]          play_len_q;
  logic          [MaxCtx-1:0]                    start_q;
  logic          [MaxCtx-1:0]                    resume_q;
  logic          [MaxCtx-1:0]                    stop_q;
  logic          [MaxCtx-1:0]                    rec_pos_wr_q;
  logic          [MaxCtx-1:0]                    play_pos_wr_q;
  logic          [PosW-1:0]                      pos_wdata_q;
  logic          [MaxCtx-1:0][NumCnt-1:0][CntW-1:0] cnt_q;
  logic                                          done_q;
  logic                                          err_q;

  // -------------------------------------------------------------------------------------------
  // Decode and read data
  // -------------------------------------------------------------------------------------------
  logic             ctx;       // context of the word
  logic [3:0]       reg_w;     // word within the context
  logic [DataW-1:0] wmask;
  logic [DataW-1:0] old;
  logic [DataW-1:0] merged;
  logic [2:0]       cnt_idx;
  logic             is_cnt;

  assign ctx        = word_i[4];
  assign reg_w      = word_i[3:0];
  assign unmapped_o = word_i[5] || (int'(ctx) >= int'(NumCtx));  // all 16 words of a context
  assign is_cnt     = (reg_w >= WCnt0);
  assign cnt_idx    = is_cnt ? 3'(reg_w - WCnt0) : '0;

  always_comb begin : strobe_mask
    for (int i = 0; i < StrbW; i++) begin
      wmask[8*i+:8] = {8{strb_i[i]}};
    end
  end

  always_comb begin : read_data
    old = '0;
    if (!unmapped_o) begin
      unique case (reg_w)
        WCtrl: begin
          old[ModeLsb+:2]                 = mode_q[ctx];
          old[PauseBit]                   = pause_q[ctx];
          old[DepthLsb+:AXL_LPF_DEPTH_W]  = depth_q[ctx];
          old[PartLsb+:AXL_PART_W]        = part_q[ctx];
        end
        WFilter: begin
          old[PortMaskLsb+:AXL_MAX_PORTS] = port_mask_q[ctx];
          old[PartMaskLsb+:AXL_MAX_PARTS] = part_mask_q[ctx];
        end
        WRecLo:   old = {rec_base_q[ctx][LoLaW-1:0], AXL_OFFSET_W'(0)};
        WRecHi:   old = DataW'(rec_base_q[ctx][AXL_LA_W-1:LoLaW]);
        WRecLen:  old = DataW'(rec_len_q[ctx]);
        WPlayLo:  old = {play_base_q[ctx][LoLaW-1:0], AXL_OFFSET_W'(0)};
        WPlayHi:  old = DataW'(play_base_q[ctx][AXL_LA_W-1:LoLaW]);
        WPlayLen: old = DataW'(play_len_q[ctx]);
        WStatus: begin
          old[0] = stat_i[ctx].rec_busy;
          old[1] = stat_i[ctx].play_busy;
          old[2] = stat_i[ctx].rec_end;
          old[3] = stat_i[ctx].play_end;
          old[4] = stat_i[ctx].rd_err;
          old[5] = stat_i[ctx].wr_err;
          old[6] = stat_i[ctx].paused;
        end
        WRecPos:  old = DataW'(stat_i[ctx].rec_pos);
        WPlayPos: old = DataW'(stat_i[ctx].play_pos);
        default:  old = cnt_q[ctx][cnt_idx];
      endcase
    end
  end

  assign merged  = (old & ~wmask) | (wdata_i & wmask);
  assign rdata_o = old;

  // -------------------------------------------------------------------------------------------
  // Write checks: read-only STATUS, a change between two running modes, a start while a record
  // flush runs, a depth above 8, a position write while the context runs
  // -------------------------------------------------------------------------------------------
  axl_lpf_mode_e new_mode;
  logic          ctx_idle;   // mode OFF and no record flush

  assign new_mode = axl_lpf_mode_e'(merged[ModeLsb+:2]);
  assign ctx_idle = (mode_q[ctx] == AXL_LPF_OFF) && !stat_i[ctx].rec_busy;

  always_comb begin : refusal
    refuse_o = 1'b0;
    if (!unmapped_o) begin
      unique case (reg_w)
        WCtrl: begin
          if ((mode_q[ctx] != AXL_LPF_OFF) && (new_mode != AXL_LPF_OFF) &&
              (new_mode != mode_q[ctx])) begin
            refuse_o = 1'b1;
          end
          if ((mode_q[ctx] == AXL_LPF_OFF) && (new_mode != AXL_LPF_OFF) &&
              stat_i[ctx].rec_busy) begin
            refuse_o = 1'b1;
          end
          if (merged[DepthLsb+:AXL_LPF_DEPTH_W] > AXL_LPF_DEPTH_W'(AXL_LPF_MAX_DEPTH)) begin
            refuse_o = 1'b1;
          end
        end
        WStatus:            refuse_o = 1'b1;
        WRecPos, WPlayPos:  refuse_o = !ctx_idle;
        default:            refuse_o = 1'b0;
      endcase
    end
  end

  // -------------------------------------------------------------------------------------------
  // Register writes and pulses
  // -------------------------------------------------------------------------------------------
  logic wr;
  assign wr = wr_en_i && write_i && !unmapped_o && !refuse_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctx_regs
    if (!rst_ni) begin
      mode_q        <= {MaxCtx{AXL_LPF_OFF}};
      pause_q       <= '0;
      depth_q       <= {MaxCtx{DepthRst}};
      part_q        <= '0;
      port_mask_q   <= {MaxCtx{PortMaskRst}};
      part_mask_q   <= '1;
      rec_base_q    <= '0;
      rec_len_q     <= '0;
      play_base_q   <= '0;
      play_len_q    <= '0;
      start_q       <= '0;
      resume_q      <= '0;
      stop_q        <= '0;
      rec_pos_wr_q  <= '0;
      play_pos_wr_q <= '0;
      pos_wdata_q   <= '0;
    end else begin
      start_q       <= '0;
      resume_q      <= '0;
      stop_q        <= '0;
      rec_pos_wr_q  <= '0;
      play_pos_wr_q <= '0;
      if (wr) begin
        unique case (reg_w)
          WCtrl: begin
            mode_q[ctx]  <= new_mode;
            pause_q[ctx] <= merged[PauseBit];
            depth_q[ctx] <= merged[DepthLsb+:AXL_LPF_DEPTH_W];
            part_q[ctx]  <= merged[PartLsb+:AXL_PART_W];
            start_q[ctx] <= (mode_q[ctx] == AXL_LPF_OFF) && (new_mode != AXL_LPF_OFF);
            resume_q[ctx] <= merged[ResumeBit];
            stop_q[ctx]  <= (mode_q[ctx] != AXL_LPF_OFF) && (new_mode == AXL_LPF_OFF);
          end
          WFilter: begin
            port_mask_q[ctx] <= merged[PortMaskLsb+:AXL_MAX_PORTS];
            part_mask_q[ctx] <= merged[PartMaskLsb+:AXL_MAX_PARTS];
          end
          WRecLo:   rec_base_q[ctx][LoLaW-1:0]         <= merged[DataW-1:AXL_OFFSET_W];
          WRecHi:   rec_base_q[ctx][AXL_LA_W-1:LoLaW]  <= merged[HiLaW-1:0];
          WRecLen:  rec_len_q[ctx]                     <= merged[LenW-1:0];
          WPlayLo:  play_base_q[ctx][LoLaW-1:0]        <= merged[DataW-1:AXL_OFFSET_W];
          WPlayHi:  play_base_q[ctx][AXL_LA_W-1:LoLaW] <= merged[HiLaW-1:0];
          WPlayLen: play_len_q[ctx]                    <= merged[LenW-1:0];
          WRecPos: begin
            rec_pos_wr_q[ctx] <= 1'b1;
            pos_wdata_q       <= merged[PosW-1:0];
          end
          WPlayPos: begin
            play_pos_wr_q[ctx] <= 1'b1;
            pos_wdata_q        <= merged[PosW-1:0];
          end
          default: ;
        endcase
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Counters: a write of a counter clears it; the events of that cycle still count
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_regs
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      for (int c = 0; c < int'(MaxCtx); c++) begin
        logic [NumCnt-1:0][CntW-1:0] inc;
        inc[0] = CntW'(stat_i[c].match_cnt);
        inc[1] = CntW'(stat_i[c].nomatch_cnt);
        inc[2] = CntW'(stat_i[c].skip_cnt);
        inc[3] = CntW'(stat_i[c].issue_cnt);
        inc[4] = CntW'(stat_i[c].drop_cnt);
        for (int k = 0; k < int'(NumCnt); k++) begin
          if (c >= int'(NumCtx)) begin
            cnt_q[c][k] <= '0;
          end else if (wr_en_i && write_i && !unmapped_o && (int'(ctx) == c) && is_cnt &&
                       (int'(cnt_idx) == k)) begin
            cnt_q[c][k] <= inc[k];
          end else begin
            cnt_q[c][k] <= cnt_q[c][k] + inc[k];
          end
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Interrupt pulses
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : irq_regs
    if (!rst_ni) begin
      done_q <= 1'b0;
      err_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      err_q  <= 1'b0;
      for (int c = 0; c < int'(NumCtx); c++) begin
        if (stat_i[c].done) begin
          done_q <= 1'b1;
        end
        if (stat_i[c].err) begin
          err_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;
  assign err_o  = err_q;

  always_comb begin : ctl_out
    for (int c = 0; c < int'(MaxCtx); c++) begin
      ctl_o[c]             = '0;
      ctl_o[c].mode        = mode_q[c];
      ctl_o[c].pause       = pause_q[c];
      ctl_o[c].start       = start_q[c];
      ctl_o[c].resume      = resume_q[c];
      ctl_o[c].stop        = stop_q[c];
      ctl_o[c].depth       = depth_q[c];
      ctl_o[c].part        = (int'(part_q[c]) < int'(Cfg.num_parts)) ? part_q[c] : '0;
      ctl_o[c].port_mask   = port_mask_q[c];
      ctl_o[c].part_mask   = part_mask_q[c];
      ctl_o[c].rec_base    = rec_base_q[c];
      ctl_o[c].rec_len     = rec_len_q[c];
      ctl_o[c].play_base   = play_base_q[c];
      ctl_o[c].play_len    = play_len_q[c];
      ctl_o[c].rec_pos_wr  = rec_pos_wr_q[c];
      ctl_o[c].play_pos_wr = play_pos_wr_q[c];
      ctl_o[c].pos_wdata   = pos_wdata_q;
    end
  end

  for (genvar c = 0; c < MaxCtx; c++) begin : gen_chk
    `AXL_ASSERT(a_start_stop_excl, !(start_q[c] && stop_q[c]), clk_i, rst_ni)
    `AXL_ASSERT(a_depth_range, depth_q[c] <= AXL_LPF_DEPTH_W'(AXL_LPF_MAX_DEPTH), clk_i, rst_ni)
  end
  `AXL_ASSERT_KNOWN(a_wr_known, wr_en_i, clk_i, rst_ni)

endmodule
