// -----------------------------------------------------------------------------------------------
// axl_regs_cnt -- event counters of the register block (core clock domain).
// Function : 32-bit wrapping counters in register order: HIT, MISS, EVICT, PF_ISSUED,
//            PF_USEFUL, PF_LATE, PF_DROP (0x140-0x158, index 0-6), PF_ERR (0x160, index 7),
//            PART_HIT0..7 (0x180-0x19C, index 8-15), PART_MISS0..7 (0x1A0-0x1BC, index 16-23).
//            Each cycle a counter adds the configured banks pulsing its event (PF_DROP adds the
//            prefetcher's count; a partition counter the banks whose hit or miss carries its
//            partition). A write of the selected counter loads zero plus that cycle's events.
// Latency  : events and clears take effect at the next edge; rdata_o is combinational from
//            the counters and idx_i.
// Handshake: none; clr_i is a one-cycle strobe for the counter idx_i.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_regs_cnt
  import axl_pkg::*;
#(
  parameter axl_cfg_t    Cfg    = AXL_CFG_GATEWAY,
  parameter int unsigned NumCnt = 24,  // counters in register order (see header)
  parameter int unsigned IdxW   = 5
) (
  input  logic clk_i,
  input  logic rst_ni,
  // events of the units
  input  axl_unit_status_t             status_i,
  // access: counter index, clear strobe, read data
  input  logic [IdxW-1:0]              idx_i,
  input  logic                         clr_i,
  output logic [AXL_APB_DATA_W-1:0]    rdata_o
);

  localparam int unsigned CntW = AXL_APB_DATA_W;
  localparam int unsigned NumBanks = Cfg.num_banks;
  localparam int unsigned NumParts = AXL_MAX_PARTS;
  localparam int unsigned EvtCntW = $clog2(AXL_MAX_BANKS + 1);
  localparam logic [AXL_MAX_BANKS-1:0] BankMask = AXL_MAX_BANKS'((1 << NumBanks) - 1);
  // Counter indices
  localparam int unsigned CntHit = 0;
  localparam int unsigned CntMiss = 1;
  localparam int unsigned CntEvict = 2;
  localparam int unsigned CntPfIssued = 3;
  localparam int unsigned CntPfUseful = 4;
  localparam int unsigned CntPfLate = 5;
  localparam int unsigned CntPfDrop = 6;
  localparam int unsigned CntPfErr = 7;
  localparam int unsigned CntPartHit = 8;  // 8 + partition
  localparam int unsigned CntPartMiss = CntPartHit + NumParts;  // 16 + partition

  `AXL_ELAB_CHECK(gen_chk_num, NumCnt == CntPartMiss + NumParts,
                  "axl_regs_cnt: counter count does not match the register map")
  `AXL_ELAB_CHECK(gen_chk_idx, (1 << IdxW) >= NumCnt, "axl_regs_cnt: index too narrow")
  `AXL_ELAB_CHECK(gen_chk_banks, (NumBanks >= 1) && (NumBanks <= AXL_MAX_BANKS),
                  "axl_regs_cnt: bank count out of range")

  function automatic logic [EvtCntW-1:0] count_bits(logic [AXL_MAX_BANKS-1:0] v);
    logic [EvtCntW-1:0] n;
    n = '0;
    for (int i = 0; i < AXL_MAX_BANKS; i++) begin
      n = n + EvtCntW'(v[i]);
    end
    return n;
  endfunction

  logic [NumCnt-1:0][EvtCntW-1:0] inc;   // events of this cycle per counter
  logic [NumCnt-1:0][CntW-1:0]    cnt_q;
  logic [NumCnt-1:0][CntW-1:0]    cnt_d;
  logic [AXL_MAX_BANKS-1:0]       hit;
  logic [AXL_MAX_BANKS-1:0]       miss;

  assign hit  = status_i.evt_hit & BankMask;
  assign miss = status_i.evt_miss & BankMask;

  // Events per counter
  always_comb begin : events
    inc              = '0;
    inc[CntHit]      = count_bits(hit);
    inc[CntMiss]     = count_bits(miss);
    inc[CntEvict]    = count_bits(status_i.evt_evict & BankMask);
    inc[CntPfIssued] = count_bits(status_i.evt_pf_issued & BankMask);
    inc[CntPfUseful] = count_bits(status_i.evt_pf_useful & BankMask);
    inc[CntPfLate]   = count_bits(status_i.evt_pf_late & BankMask);
    inc[CntPfDrop]   = EvtCntW'(status_i.pf_evt_drop);
    inc[CntPfErr]    = count_bits(status_i.evt_pf_err & BankMask);
    for (int p = 0; p < NumParts; p++) begin
      logic [AXL_MAX_BANKS-1:0] in_part;
      for (int b = 0; b < AXL_MAX_BANKS; b++) begin
        in_part[b] = (status_i.evt_dem_part[b] == AXL_PART_W'(p));
      end
      inc[CntPartHit+p]  = count_bits(hit & in_part);
      inc[CntPartMiss+p] = count_bits(miss & in_part);
    end
  end

  // Clear by a write of the counter, then add this cycle's events
  always_comb begin : count_next
    for (int c = 0; c < NumCnt; c++) begin
      cnt_d[c] = ((clr_i && (idx_i == IdxW'(c))) ? '0 : cnt_q[c]) + CntW'(inc[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : count_regs
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_d;
    end
  end

  assign rdata_o = (int'(idx_i) < NumCnt) ? cnt_q[idx_i] : '0;

  // Status inputs that are not events of a counter
  logic unused_status;
  assign unused_status = ^{status_i.bank_init_done, status_i.bank_valid_any,
                           status_i.evt_inj_tag_done, status_i.evt_inj_data_done,
                           status_i.mnt, status_i.sp, status_i.scrub_pass, status_i.spare};

  `AXL_ASSERT(a_clr_idx, clr_i |-> (int'(idx_i) < NumCnt), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_clr_known, clr_i, clk_i, rst_ni)

endmodule
