// -----------------------------------------------------------------------------------------------
// axl_regs_core -- register storage and read multiplexer (core clock domain).
// Function : performs one register access per request from the APB side: address decode
//            (axl_regs_dec), error check, byte-strobed write or W1C / clear side effect, read
//            data. Holds every configuration register (driving cfg_o), the interrupt status and
//            enable and the error injection fields (cleared when the bank they select reports
//            the injection done); the register groups in their own modules are the event
//            counters (axl_regs_cnt), PF_MSHR_RESERVE and PF_BOUNDARY (axl_regs_pf) and the
//            maintenance and SP_WAYS registers with the command push and the split request
//            (axl_regs_mnt). The register map is the specification's (Registers chapter).
// Latency  : an access is performed in the cycle the request is taken; its result is held in
//            the response register until the response synchronizer takes it (a reset of either
//            domain clears it).
// Handshake: request and response valid/ready with the synchronizers; a new request is taken
//            only while the response register is empty. PSLVERR for an unmapped offset, a
//            write to a read-only register, a hash mask write while a bank holds a valid line,
//            and the refusals of axl_regs_mnt and axl_regs_pf (the write is then dropped).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_regs_core
  import axl_pkg::*;
  import axl_regs_pkg::*;
  import axl_list_pf_pkg::*;
  import axl_bw_pkg::*;
  import axl_pwr_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic link_rst_ni,  // response register: the core reset or the APB reset, on clk_i
  // request from the APB side (valid/ready)
  input  logic                      req_valid_i,
  output logic                      req_ready_o,
  input  logic                      req_write_i,
  input  logic [AXL_APB_ADDR_W-1:0] req_addr_i,
  input  logic [AXL_APB_DATA_W-1:0] req_wdata_i,
  input  logic [AXL_APB_STRB_W-1:0] req_strb_i,
  // response to the APB side (valid/ready)
  output logic                      rsp_valid_o,
  input  logic                      rsp_ready_i,
  output logic [AXL_APB_DATA_W-1:0] rsp_rdata_o,
  output logic                      rsp_slverr_o,
  // configuration and status of the units
  output axl_reg_cfg_t     cfg_o,
  input  axl_unit_status_t status_i,
  // bank sparing group (axl_regs_spare): word mapped, read data, aperture shrink (log2)
  input  logic                      spare_mapped_i,
  input  logic [AXL_APB_DATA_W-1:0] spare_rdata_i,
  input  logic [1:0]                spare_sp_shift_i,
  input  axl_err_log_t     err_log_i,
  output logic             err_log_clear_o,
  // maintenance command queue (valid/ready) and scratchpad split request (pulse)
  output logic                     mnt_cmd_valid_o,
  output axl_mnt_cmd_t             mnt_cmd_o,
  input  logic                     mnt_cmd_ready_i,
  output logic                     sp_req_valid_o,
  output logic [AXL_WAY_CNT_W-1:0] sp_req_ways_o,
  // list prefetcher contexts
  output axl_lpf_ctl_t  [AXL_MAX_LPF_CTX-1:0] lpf_ctl_o,
  input  axl_lpf_stat_t [AXL_MAX_LPF_CTX-1:0] lpf_stat_i,
  // bandwidth regulation unit: configuration out, state and status in
  output axl_bw_cfg_t               bw_cfg_o,
  input  axl_bw_state_t             bw_state_i,
  input  axl_bw_stat_t              bw_stat_i,
  // way power controller: configuration out, status in; the ways settled ON (SP_WAYS check);
  // gated cycles of the banks
  output axl_pwr_cfg_t              pwr_cfg_o,
  input  axl_pwr_status_t           pwr_status_i,
  input  logic [AXL_MAX_WAYS-1:0]   sp_ok_ways_i,
  input  logic [AXL_MAX_BANKS-1:0]  cg_gated_i,
  // interrupts (levels from flops)
  output logic irq_err_o,
  output logic irq_maint_o
);

  localparam int unsigned DataW = AXL_APB_DATA_W;
  localparam int unsigned StrbW = AXL_APB_STRB_W;
  localparam int unsigned ByteOffW = $clog2(StrbW);  // byte offset within a register word
  localparam int unsigned NumBanks = Cfg.num_banks;
  localparam int unsigned NumWays = Cfg.num_ways;
  localparam int unsigned WordW = AXL_APB_ADDR_W - ByteOffW;  // registers are 32-bit words
  localparam int unsigned CapBits = $clog2(axl_capacity(Cfg));
  localparam int unsigned NumCnt = 8 + 2 * AXL_MAX_PARTS;  // event counters (axl_regs_cnt)
  localparam int unsigned CntIdxW = $clog2(NumCnt);
  localparam int unsigned IrqW = 5;
  localparam int unsigned IrqErr = 0;
  localparam int unsigned IrqMaint = 1;
  localparam int unsigned IrqLpfDone = 2;  // list prefetcher: drives irq_maint_o
  localparam int unsigned IrqLpfErr = 3;  // list prefetcher: drives irq_err_o
  localparam int unsigned IrqPwrDone = 4;  // way power: drives irq_maint_o
  // Interrupt bits that exist: the list prefetcher's only with list contexts
  localparam logic [IrqW-1:0] IrqMask = (Cfg.num_lpf_ctx != 0) ? 5'b11111 : 5'b10011;
  localparam int unsigned PartIdxW = $clog2(AXL_MAX_PARTS);

  // Field positions
  localparam int unsigned CtrlPfEnable = 0;
  localparam int unsigned ErrClearBit = 0;
  localparam int unsigned ErrClearByte = 0;  // byte lane of ERR_CLEAR.CLEAR
  localparam int unsigned InjTagLsb = 0;  // ERR_INJ TAG_BITS [1:0]
  localparam int unsigned InjDataLsb = 2;  // ERR_INJ DATA_BITS [3:2]
  localparam int unsigned InjBankLsb = 4;  // ERR_INJ BANK [5:4]
  localparam int unsigned InjBitsW = AXL_INJ_BITS_W;
  localparam int unsigned InjFieldsByte = 0;  // byte lane of every ERR_INJ field

  // Reset values
  localparam logic PfEnableRst = 1'b1;
  localparam logic [NumWays-1:0] WayMaskRst = '1;
  localparam logic [AXL_PA_W-1:0] SpAlignMask = ~((AXL_PA_W'(1) << CapBits) - AXL_PA_W'(1));
  localparam logic [AXL_MAX_BANKS-1:0] BankMask = AXL_MAX_BANKS'((1 << NumBanks) - 1);

  `AXL_ELAB_CHECK(gen_chk_ways, (NumWays >= 1) && (NumWays <= AXL_MAX_WAYS),
                  "axl_regs_core: way count out of range")
  `AXL_ELAB_CHECK(gen_chk_banks, (NumBanks >= 1) && (NumBanks <= AXL_MAX_BANKS),
                  "axl_regs_core: bank count out of range")
  `AXL_ELAB_CHECK(gen_chk_cap, CapBits <= DataW, "axl_regs_core: capacity above the address map")

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  logic                                           pf_enable_q;
  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_q;
  logic [AXL_MAX_PORTS-1:0][AXL_QOS_WEIGHT_W-1:0] qos_weight_q;
  logic [AXL_AGING_W-1:0]                         aging_limit_q;
  logic [AXL_PA_W-1:0]                            sp_base_q;
  logic [AXL_MAX_PARTS-1:0][NumWays-1:0]          part_mask_q;
  logic [AXL_SCRUB_INT_W-1:0]                     scrub_int_q;
  logic [IrqW-1:0]                                irq_status_q;
  logic [IrqW-1:0]                                irq_status_d;
  logic [IrqW-1:0]                                irq_enable_q;
  logic                                           irq_err_q;
  logic                                           irq_maint_q;
  logic                                           err_clear_q;
  logic                                           err_clear_dly_q;  // log shows the clear
  logic [AXL_ERR_CNT_W-1:0]                       ue_seen_q;
  logic [InjBitsW-1:0]                            inj_tag_q;
  logic [InjBitsW-1:0]                            inj_tag_d;
  logic [InjBitsW-1:0]                            inj_data_q;
  logic [InjBitsW-1:0]                            inj_data_d;
  logic [AXL_BANK_IDX_W-1:0]                      inj_bank_q;
  logic [AXL_BANK_IDX_W-1:0]                      inj_bank_d;
  logic                                           rsp_valid_q;
  logic                                           rsp_valid_d;
  logic [DataW-1:0]                               rsp_rdata_q;
  logic                                           rsp_slverr_q;

  // -------------------------------------------------------------------------------------------
  // Decode
  // -------------------------------------------------------------------------------------------
  logic [WordW-1:0]    word;
  logic [PartIdxW-1:0] part_idx;
  axl_regs_sel_e       sel;
  axl_regs_acc_e       acc;
  logic [DataW-1:0]    ro_data;     // read data of the read-only registers
  logic [DataW-1:0]    rdata;
  logic [DataW-1:0]    wmask;       // byte strobes as a bit mask
  logic                access;
  logic                slverr;
  logic                wr_ok;
  logic                valid_any;
  logic [CntIdxW-1:0]  cnt_idx;
  logic [DataW-1:0]    cnt_rdata;
  logic [DataW-1:0]    mnt_rdata;
  logic                mnt_refuse;
  logic [DataW-1:0]    pf_rdata;
  logic                pf_refuse;
  logic [DataW-1:0]    bw_rdata;
  logic                bw_refuse;
  logic [5:0]          bw_word;            // word within the regulation group
  logic [DataW-1:0]    pwr_rdata;
  logic                pwr_unmapped;
  logic                pwr_refuse;
  logic [5:0]          pwr_word;           // word within the way power group
  logic                sp_pwr_refuse;      // SP_WAYS asks for ways that are not settled ON
  logic                sel_mnt_cmd;        // word selects of axl_regs_mnt
  logic                sel_mnt_start_lo;
  logic                sel_mnt_start_hi;
  logic                sel_mnt_end_lo;
  logic                sel_mnt_end_hi;
  logic                sel_mnt_set_way;
  logic                sel_sp_ways;
  logic [DataW-1:0]    lpf_rdata;
  logic                lpf_unmapped;
  logic                lpf_refuse;
  logic                lpf_done;
  logic                lpf_err;
  logic                sel_pf_reserve;     // word selects of axl_regs_pf
  logic                sel_pf_boundary;

  assign word      = req_addr_i[AXL_APB_ADDR_W-1:ByteOffW];
  assign part_idx  = word[PartIdxW-1:0];
  assign access    = req_valid_i && !rsp_valid_q;

  always_comb begin
    for (int i = 0; i < StrbW; i++) begin
      wmask[8*i+:8] = {8{req_strb_i[i]}};
    end
  end

  // Register select, access kind, counter index, group word selects, read-only read data
  axl_regs_dec #(
    .Cfg(Cfg)
  ) u_dec (
    .word_i        (word),
    .status_i      (status_i),
    .err_log_i     (err_log_i),
    .sel_o         (sel),
    .acc_o         (acc),
    .cnt_idx_o     (cnt_idx),
    .ro_data_o     (ro_data),
    .valid_any_o   (valid_any),
    .mnt_cmd_o     (sel_mnt_cmd),
    .mnt_start_lo_o(sel_mnt_start_lo),
    .mnt_start_hi_o(sel_mnt_start_hi),
    .mnt_end_lo_o  (sel_mnt_end_lo),
    .mnt_end_hi_o  (sel_mnt_end_hi),
    .mnt_set_way_o (sel_mnt_set_way),
    .mnt_sp_ways_o (sel_sp_ways),
    .pf_reserve_o  (sel_pf_reserve),
    .pf_boundary_o (sel_pf_boundary),
    .bw_word_o     (bw_word),
    .pwr_word_o    (pwr_word)
  );

  // SP_WAYS of k: the top k ways must be settled ON (way power gating).
  always_comb begin : sp_pwr_check
    sp_pwr_refuse = 1'b0;
    for (int w = 0; w < int'(NumWays); w++) begin
      if (sel_sp_ways && req_strb_i[0] &&
          ((w + int'(req_wdata_i[AXL_WAY_CNT_W-1:0])) >= int'(NumWays)) && !sp_ok_ways_i[w]) begin
        sp_pwr_refuse = 1'b1;
      end
    end
  end

  // Error check; a refused write changes nothing.
  always_comb begin
    slverr = 1'b0;
    if (acc == AXL_ACC_NONE) begin
      slverr = 1'b1;
    end else if (req_write_i && (acc == AXL_ACC_RO)) begin
      slverr = 1'b1;
    end else if (req_write_i && ((sel == AXL_REG_HASH0) || (sel == AXL_REG_HASH1))
                 && valid_any) begin
      slverr = 1'b1;
    end else if (req_write_i && (sel == AXL_REG_MNT) && (mnt_refuse || sp_pwr_refuse)) begin
      slverr = 1'b1;
    end else if (req_write_i && (sel == AXL_REG_PF) && pf_refuse) begin
      slverr = 1'b1;
    end else if ((sel == AXL_REG_LPF) && (lpf_unmapped || (req_write_i && lpf_refuse))) begin
      slverr = 1'b1;
    end else if (req_write_i && (sel == AXL_REG_BW) && bw_refuse) begin
      slverr = 1'b1;
    end else if ((sel == AXL_REG_PWR) && (pwr_unmapped || (req_write_i && pwr_refuse))) begin
      slverr = 1'b1;
    end else if ((sel == AXL_REG_SPARE) && !spare_mapped_i) begin
      slverr = 1'b1;
    end
    // a further register group in its own module adds its refusal here
  end

  assign wr_ok = access && req_write_i && !slverr;

  // -------------------------------------------------------------------------------------------
  // Read data
  // -------------------------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    unique case (sel)
      AXL_REG_RO_CONST:   rdata = ro_data;
      AXL_REG_CTRL:       rdata[CtrlPfEnable] = pf_enable_q;
      AXL_REG_HASH0:      rdata = hash_mask_q[0];
      AXL_REG_HASH1:      rdata = hash_mask_q[1];
      AXL_REG_QOS:        rdata = DataW'(qos_weight_q);
      AXL_REG_AGING:      rdata = DataW'(aging_limit_q);
      AXL_REG_SP_LO:      rdata = sp_base_q[DataW-1:0];
      AXL_REG_SP_HI:      rdata = DataW'(sp_base_q[AXL_PA_W-1:DataW]);
      AXL_REG_PART_MASK:  rdata = DataW'(part_mask_q[part_idx]);
      AXL_REG_IRQ_STATUS: rdata = DataW'(irq_status_q);
      AXL_REG_IRQ_ENABLE: rdata = DataW'(irq_enable_q);
      AXL_REG_PF:         rdata = pf_rdata;
      AXL_REG_SCRUB:      rdata = DataW'(scrub_int_q);
      AXL_REG_COUNTER:    rdata = cnt_rdata;
      AXL_REG_MNT:        rdata = mnt_rdata;
      AXL_REG_LPF:        rdata = lpf_rdata;
      AXL_REG_BW:         rdata = bw_rdata;
      AXL_REG_PWR:        rdata = pwr_rdata;
      AXL_REG_SPARE:      rdata = spare_rdata_i;
      // a further register group in its own module adds its read data here
      AXL_REG_ERR_INJ: begin
        rdata[InjTagLsb +: InjBitsW]        = inj_tag_q;
        rdata[InjDataLsb +: InjBitsW]       = inj_data_q;
        rdata[InjBankLsb +: AXL_BANK_IDX_W] = inj_bank_q;
      end
      default:        rdata = '0;  // write-only, unmapped
    endcase
  end

  // -------------------------------------------------------------------------------------------
  // Configuration registers (byte-strobed writes)
  // -------------------------------------------------------------------------------------------
  function automatic logic [DataW-1:0] merge(logic [DataW-1:0] old, logic [DataW-1:0] wdata,
                                             logic [DataW-1:0] mask);
    return (old & ~mask) | (wdata & mask);
  endfunction

  logic [DataW-1:0] merged;  // the selected register's read value with the write applied
  // Scratchpad aperture alignment to the capacity in use: with fewer banks in use (bank
  // sparing, degraded operation) the capacity, and so the alignment, shrinks by spare_sp_shift_i.
  logic [DataW-1:0] sp_align;  // SP_BASE_LO bits kept (the capacity is below 4 GiB)

  assign sp_align = ~((DataW'(1) << (CapBits - int'(spare_sp_shift_i))) - DataW'(1));

  assign merged = merge(rdata, req_wdata_i, wmask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_enable_q   <= PfEnableRst;
      hash_mask_q   <= {AXL_HASH_MASK1_RST, AXL_HASH_MASK0_RST};
      qos_weight_q  <= {AXL_MAX_PORTS{AXL_QOS_WEIGHT_RST}};
      aging_limit_q <= AXL_AGING_RST;
      sp_base_q     <= AXL_SP_BASE_RST & SpAlignMask;
      part_mask_q   <= {AXL_MAX_PARTS{WayMaskRst}};
      scrub_int_q   <= '0;
    end else if (wr_ok) begin
      unique case (sel)
        AXL_REG_CTRL:      pf_enable_q    <= merged[CtrlPfEnable];
        AXL_REG_HASH0:     hash_mask_q[0] <= merged;
        AXL_REG_HASH1:     hash_mask_q[1] <= merged;
        AXL_REG_QOS:       qos_weight_q   <= merged[AXL_MAX_PORTS*AXL_QOS_WEIGHT_W-1:0];
        AXL_REG_AGING:     aging_limit_q  <= merged[AXL_AGING_W-1:0];
        AXL_REG_SP_LO:     sp_base_q[DataW-1:0] <= merged & sp_align[DataW-1:0];
        AXL_REG_SP_HI:     sp_base_q[AXL_PA_W-1:DataW] <= merged[AXL_PA_W-DataW-1:0];
        AXL_REG_PART_MASK: part_mask_q[part_idx] <= merged[NumWays-1:0];
        AXL_REG_SCRUB:     scrub_int_q    <= merged[AXL_SCRUB_INT_W-1:0];
        default:       ;
      endcase
    end
  end

  // -------------------------------------------------------------------------------------------
  // Error injection: a field stays armed until the bank it names reports the injection done; a
  // write of the fields in the same cycle as that report wins (all fields are in byte 0).
  // -------------------------------------------------------------------------------------------
  logic                     inj_wr;
  logic [AXL_MAX_BANKS-1:0] inj_tag_done;
  logic [AXL_MAX_BANKS-1:0] inj_data_done;

  assign inj_wr        = wr_ok && (sel == AXL_REG_ERR_INJ) && req_strb_i[InjFieldsByte];
  assign inj_tag_done  = status_i.evt_inj_tag_done & BankMask;
  assign inj_data_done = status_i.evt_inj_data_done & BankMask;

  always_comb begin : err_inj_next
    inj_tag_d  = inj_tag_q;
    inj_data_d = inj_data_q;
    inj_bank_d = inj_bank_q;
    if (inj_wr) begin
      inj_tag_d  = merged[InjTagLsb +: InjBitsW];
      inj_data_d = merged[InjDataLsb +: InjBitsW];
      inj_bank_d = merged[InjBankLsb +: AXL_BANK_IDX_W];
    end else begin
      if (inj_tag_done[inj_bank_q]) begin
        inj_tag_d = '0;
      end
      if (inj_data_done[inj_bank_q]) begin
        inj_data_d = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : err_inj_regs
    if (!rst_ni) begin
      inj_tag_q  <= '0;
      inj_data_q <= '0;
      inj_bank_q <= '0;
    end else begin
      inj_tag_q  <= inj_tag_d;
      inj_data_q <= inj_data_d;
      inj_bank_q <= inj_bank_d;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Interrupts: status set by events, cleared by IRQ_CLEAR write-one; a set wins over a clear
  // in the same cycle so that no event is lost.
  // -------------------------------------------------------------------------------------------
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clr;
  logic [IrqW-1:0] irq_enable_d;
  logic [AXL_ERR_CNT_W-1:0] ue_ref;

  // The log's UE counter rises for every uncorrectable or downstream error. After a clear the
  // counter restarts from zero.
  assign ue_ref            = err_clear_dly_q ? '0 : ue_seen_q;
  assign irq_set[IrqErr]   = (err_log_i.ue_count > ue_ref);
  assign irq_set[IrqMaint] = status_i.mnt.done || status_i.sp.done;
  assign irq_set[IrqLpfDone] = lpf_done;
  assign irq_set[IrqLpfErr]  = lpf_err;
  assign irq_set[IrqPwrDone] = pwr_status_i.done;
  assign irq_clr           = (wr_ok && (sel == AXL_REG_IRQ_CLEAR)) ? req_wdata_i[IrqW-1:0] &
                                                                 wmask[IrqW-1:0] : '0;
  assign irq_status_d      = ((irq_status_q & ~irq_clr) | irq_set) & IrqMask;
  assign irq_enable_d      = (wr_ok && (sel == AXL_REG_IRQ_ENABLE)) ? merged[IrqW-1:0] & IrqMask :
                                                                  irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      irq_err_q       <= 1'b0;
      irq_maint_q     <= 1'b0;
      ue_seen_q       <= '0;
      err_clear_q     <= 1'b0;
      err_clear_dly_q <= 1'b0;
    end else begin
      irq_status_q    <= irq_status_d;
      irq_enable_q    <= irq_enable_d;
      irq_err_q       <= (irq_status_d[IrqErr] && irq_enable_d[IrqErr]) ||
                         (irq_status_d[IrqLpfErr] && irq_enable_d[IrqLpfErr]);
      irq_maint_q     <= (irq_status_d[IrqMaint] && irq_enable_d[IrqMaint]) ||
                         (irq_status_d[IrqLpfDone] && irq_enable_d[IrqLpfDone]) ||
                         (irq_status_d[IrqPwrDone] && irq_enable_d[IrqPwrDone]);
      ue_seen_q       <= err_log_i.ue_count;
      err_clear_q     <= wr_ok && (sel == AXL_REG_ERR_CLEAR) && req_wdata_i[ErrClearBit] &&
                         req_strb_i[ErrClearByte];
      err_clear_dly_q <= err_clear_q;
    end
  end

  assign irq_err_o       = irq_err_q;
  assign irq_maint_o     = irq_maint_q;
  assign err_log_clear_o = err_clear_q;

  // -------------------------------------------------------------------------------------------
  // Event counters; a write of a counter clears it (events of that cycle still count)
  // -------------------------------------------------------------------------------------------
  axl_regs_cnt #(
    .Cfg   (Cfg),
    .NumCnt(NumCnt),
    .IdxW  (CntIdxW)
  ) u_cnt (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .status_i(status_i),
    .idx_i   (cnt_idx),
    .clr_i   (wr_ok && (sel == AXL_REG_COUNTER)),
    .rdata_o (cnt_rdata)
  );

  // -------------------------------------------------------------------------------------------
  // Maintenance command, range, set/way and SP_WAYS registers; command push, split request
  // -------------------------------------------------------------------------------------------
  logic mnt_sel;

  assign mnt_sel = (sel == AXL_REG_MNT);

  axl_regs_mnt #(
    .Cfg(Cfg)
  ) u_mnt (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .sel_cmd_i      (sel_mnt_cmd),
    .sel_start_lo_i (sel_mnt_start_lo),
    .sel_start_hi_i (sel_mnt_start_hi),
    .sel_end_lo_i   (sel_mnt_end_lo),
    .sel_end_hi_i   (sel_mnt_end_hi),
    .sel_set_way_i  (sel_mnt_set_way),
    .sel_sp_ways_i  (sel_sp_ways),
    .wdata_i        (req_wdata_i),
    .strb_i         (req_strb_i),
    .wr_en_i        (wr_ok && mnt_sel),
    .refuse_o       (mnt_refuse),
    .rdata_o        (mnt_rdata),
    .mnt_cmd_valid_o(mnt_cmd_valid_o),
    .mnt_cmd_o      (mnt_cmd_o),
    .mnt_cmd_ready_i(mnt_cmd_ready_i),
    .sp_req_valid_o (sp_req_valid_o),
    .sp_req_ways_o  (sp_req_ways_o),
    .sp_busy_i      (status_i.sp.busy)
  );

  // -------------------------------------------------------------------------------------------
  // List prefetcher group (0x200 to 0x2FF): its own unmapped words, refusals and pulses
  // -------------------------------------------------------------------------------------------
  axl_regs_lpf #(
    .Cfg(Cfg)
  ) u_lpf (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .word_i    (word[5:0]),
    .write_i   (req_write_i),
    .wdata_i   (req_wdata_i),
    .strb_i    (req_strb_i),
    .wr_en_i   (wr_ok && (sel == AXL_REG_LPF)),
    .unmapped_o(lpf_unmapped),
    .refuse_o  (lpf_refuse),
    .rdata_o   (lpf_rdata),
    .ctl_o     (lpf_ctl_o),
    .stat_i    (lpf_stat_i),
    .done_o    (lpf_done),
    .err_o     (lpf_err)
  );

  // -------------------------------------------------------------------------------------------
  // Prefetcher registers: PF_MSHR_RESERVE, PF_BOUNDARY. A further register group in its own
  // module (list prefetcher, bandwidth regulation) is instantiated after this one, with the same
  // ports: word selects from axl_regs_dec, write data, strobes and write strobe, refusal and
  // read data.
  // -------------------------------------------------------------------------------------------
  logic                      pf_sel;
  logic [AXL_MSHR_IDX_W:0]   pf_reserve;
  logic [AXL_PF_BOUND_W-1:0] pf_boundary;

  assign pf_sel = (sel == AXL_REG_PF);

  axl_regs_pf #(
    .Cfg(Cfg)
  ) u_pf (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sel_reserve_i (sel_pf_reserve),
    .sel_boundary_i(sel_pf_boundary),
    .wdata_i       (req_wdata_i),
    .strb_i        (req_strb_i),
    .wr_en_i       (wr_ok && pf_sel),
    .refuse_o      (pf_refuse),
    .rdata_o       (pf_rdata),
    .pf_reserve_o  (pf_reserve),
    .pf_boundary_o (pf_boundary)
  );

  // -------------------------------------------------------------------------------------------
  // Bandwidth regulation registers: the group 0x300 to 0x3FF
  // -------------------------------------------------------------------------------------------
  axl_regs_bw #(
    .Cfg(Cfg)
  ) u_bw (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .word_i    (bw_word),
    .wdata_i   (req_wdata_i),
    .strb_i    (req_strb_i),
    .wr_en_i   (wr_ok && (sel == AXL_REG_BW)),
    .refuse_o  (bw_refuse),
    .rdata_o   (bw_rdata),
    .bw_cfg_o  (bw_cfg_o),
    .bw_state_i(bw_state_i),
    .bw_stat_i (bw_stat_i)
  );

  // -------------------------------------------------------------------------------------------
  // Way power group (0x400 to 0x4FF): its own unmapped words and refusals
  // -------------------------------------------------------------------------------------------
  axl_regs_pwr #(
    .Cfg(Cfg)
  ) u_pwr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .word_i    (pwr_word),
    .wdata_i   (req_wdata_i),
    .strb_i    (req_strb_i),
    .wr_en_i   (wr_ok && (sel == AXL_REG_PWR)),
    .unmapped_o(pwr_unmapped),
    .refuse_o  (pwr_refuse),
    .rdata_o   (pwr_rdata),
    .sp_i      (status_i.sp),
    .pwr_cfg_o (pwr_cfg_o),
    .pwr_i     (pwr_status_i),
    .cg_gated_i(cg_gated_i)
  );

  // -------------------------------------------------------------------------------------------
  // Response register
  // -------------------------------------------------------------------------------------------
  always_comb begin
    rsp_valid_d = rsp_valid_q;
    if (access) begin
      rsp_valid_d = 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_d = 1'b0;
    end
  end

  // Cleared by a reset of either domain with the synchronizers' core halves, so a response of
  // a transfer cut by an APB reset is never sent for the next one.
  always_ff @(posedge clk_i or negedge link_rst_ni) begin : rsp_ctrl_reg
    if (!link_rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (access) begin
      rsp_rdata_q  <= req_write_i ? '0 : rdata;
      rsp_slverr_q <= slverr;
    end
  end

  assign req_ready_o  = !rsp_valid_q;
  assign rsp_valid_o  = rsp_valid_q;
  assign rsp_rdata_o  = rsp_rdata_q;
  assign rsp_slverr_o = rsp_slverr_q;

  // -------------------------------------------------------------------------------------------
  // Configuration output. sp_ways and sp_alloc_off are driven 0: the top level replaces them
  // with partition control's registers.
  // -------------------------------------------------------------------------------------------
  always_comb begin
    cfg_o                 = '0;
    cfg_o.hash_mask       = hash_mask_q;
    cfg_o.qos_weight      = qos_weight_q;
    cfg_o.aging_limit     = aging_limit_q;
    for (int p = 0; p < AXL_MAX_PARTS; p++) begin
      cfg_o.part_way_mask[p] = AXL_MAX_WAYS'(part_mask_q[p]);
    end
    cfg_o.sp_base         = sp_base_q;
    cfg_o.sp_ways         = '0;
    cfg_o.sp_alloc_off    = '0;
    cfg_o.pf_mshr_reserve = pf_reserve;
    cfg_o.pf_enable       = pf_enable_q;
    cfg_o.pf_boundary     = pf_boundary;
    cfg_o.scrub_interval  = scrub_int_q;
    cfg_o.inj_tag_bits    = inj_tag_q;
    cfg_o.inj_data_bits   = inj_data_q;
    cfg_o.inj_bank        = inj_bank_q;
  end

  // Status inputs of banks a configuration does not have are unused; the event inputs are
  // read by axl_regs_cnt.
  logic unused_status;
  assign unused_status = ^{status_i.evt_inj_tag_done, status_i.evt_inj_data_done,
                           req_addr_i[ByteOffW-1:0]};

  `AXL_ASSERT(a_rsp_hold, rsp_valid_q && !rsp_ready_i |=> rsp_valid_q && $stable(rsp_rdata_q),
              clk_i, link_rst_ni)
  `AXL_ASSERT(a_clear_pulse, err_clear_q |=> !err_clear_q, clk_i, rst_ni)
  `AXL_ASSERT(a_req_hold, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_write_i)
                          && $stable(req_addr_i) && $stable(req_wdata_i) && $stable(req_strb_i),
              clk_i, link_rst_ni)
  `AXL_ASSERT_KNOWN(a_req_valid_known, req_valid_i, clk_i, rst_ni)

endmodule
