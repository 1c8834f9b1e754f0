// -----------------------------------------------------------------------------------------------
// axl_regs_dec -- register decode and read-only register view (core clock domain).
// Function : decodes the word offset of an access into the register select and access kind
//            (the register map is the specification's, Registers chapter), the event counter
//            index and the word selects of the register groups in their own modules
//            (axl_regs_mnt, axl_regs_pf); gives the read data of the read-only registers (ID,
//            VERSION, CONFIG0 to CONFIG2, STATUS, the error log, SP_STATUS, MAINT_STATUS,
//            SCRUB_PASS_COUNT) from constants and the status inputs.
// Latency  : combinational.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
// A register group in its own module plugs in here: its word range gets a branch in the select
// decode below (select value from axl_regs_pkg, access kind) and, if the group has more than
// one register, a word select output; axl_regs_core adds the group's instance, its refusal in
// the error check and its read data in the read multiplexer. The list prefetcher group
// (0x200 to 0x2FF) is decoded as one select; a free range is planned for bandwidth regulation
// (0x300 to 0x3FF).
`include "axl_assert.svh"

module axl_regs_dec
  import axl_pkg::*;
  import axl_regs_pkg::*;
#(
  parameter  axl_cfg_t    Cfg   = AXL_CFG_GATEWAY,
  localparam int unsigned WordW = AXL_APB_ADDR_W - $clog2(AXL_APB_STRB_W),
  localparam int unsigned NumCnt = 8 + 2 * AXL_MAX_PARTS,  // event counters (axl_regs_cnt)
  localparam int unsigned CntIdxW = $clog2(NumCnt)
) (
  // word offset of the access
  input  logic [WordW-1:0]          word_i,
  // status of the units and the error log (read-only registers)
  input  axl_unit_status_t          status_i,
  input  axl_err_log_t              err_log_i,
  // decoded register, access kind, counter index, read-only read data
  output axl_regs_sel_e             sel_o,
  output axl_regs_acc_e             acc_o,
  output logic [CntIdxW-1:0]        cnt_idx_o,
  output logic [AXL_APB_DATA_W-1:0] ro_data_o,
  output logic                      valid_any_o,  // a configured bank holds a valid line
  // word selects of axl_regs_mnt and axl_regs_pf
  output logic                      mnt_cmd_o,
  output logic                      mnt_start_lo_o,
  output logic                      mnt_start_hi_o,
  output logic                      mnt_end_lo_o,
  output logic                      mnt_end_hi_o,
  output logic                      mnt_set_way_o,
  output logic                      mnt_sp_ways_o,
  output logic                      pf_reserve_o,
  output logic                      pf_boundary_o,
  // word within the bandwidth regulation group (axl_regs_bw)
  output logic [5:0]                bw_word_o,
  // word within the way power group (axl_regs_pwr)
  output logic [5:0]                pwr_word_o
);

  localparam int unsigned DataW = AXL_APB_DATA_W;
  localparam int unsigned ByteOffW = $clog2(AXL_APB_STRB_W);  // byte offset in a word
  localparam int unsigned NumBanks = Cfg.num_banks;
  localparam int unsigned CntPfErr = 7;  // index of PF_ERR_COUNT
  // List prefetcher group: words 0x80 to 0xBF (bytes 0x200 to 0x2FF)
  localparam int unsigned LpfWordW = 6;
  localparam logic [WordW-LpfWordW-1:0] LpfGroup = (WordW - LpfWordW)'(2);
  // Way power group, 0x400 to 0x4FF (axl_regs_pwr), 64 words
  localparam int unsigned PwrWordW = 6;
  localparam logic [WordW-PwrWordW-1:0] PwrGroup = (WordW - PwrWordW)'(4);
  localparam int unsigned CntPartFirst = 8;  // index of PART_HIT_COUNT0
  localparam logic [AXL_MAX_BANKS-1:0] BankMask = AXL_MAX_BANKS'((1 << NumBanks) - 1);

  // Identification
  localparam logic [DataW-1:0] IdMagic = 32'h4158_4C32;  // "AXL2"
  localparam int unsigned VerW = DataW / 2;  // major and minor version fields
  localparam logic [VerW-1:0] VerMajor = VerW'(1);
  localparam logic [VerW-1:0] VerMinor = VerW'(0);

  // Register word offsets (byte offset / 4)
  localparam logic [WordW-1:0] OffId = WordW'(12'h000 >> ByteOffW);
  localparam logic [WordW-1:0] OffVersion = WordW'(12'h004 >> ByteOffW);
  localparam logic [WordW-1:0] OffConfig0 = WordW'(12'h008 >> ByteOffW);
  localparam logic [WordW-1:0] OffConfig1 = WordW'(12'h00C >> ByteOffW);
  localparam logic [WordW-1:0] OffConfig2 = WordW'(12'h010 >> ByteOffW);
  localparam logic [WordW-1:0] OffStatus = WordW'(12'h014 >> ByteOffW);
  localparam logic [WordW-1:0] OffCtrl = WordW'(12'h018 >> ByteOffW);
  localparam logic [WordW-1:0] OffHashMask0 = WordW'(12'h020 >> ByteOffW);
  localparam logic [WordW-1:0] OffHashMask1 = WordW'(12'h024 >> ByteOffW);
  localparam logic [WordW-1:0] OffQosWeight = WordW'(12'h028 >> ByteOffW);
  localparam logic [WordW-1:0] OffAgingLimit = WordW'(12'h02C >> ByteOffW);
  localparam logic [WordW-1:0] OffSpBaseLo = WordW'(12'h030 >> ByteOffW);
  localparam logic [WordW-1:0] OffSpBaseHi = WordW'(12'h034 >> ByteOffW);
  localparam logic [WordW-1:0] OffSpWays = WordW'(12'h038 >> ByteOffW);
  localparam logic [WordW-1:0] OffSpStatus = WordW'(12'h03C >> ByteOffW);
  localparam logic [WordW-1:0] OffPartMask = WordW'(12'h040 >> ByteOffW);  // 8 registers
  localparam logic [WordW-1:0] OffMaintCmd = WordW'(12'h060 >> ByteOffW);
  localparam logic [WordW-1:0] OffMaintStartLo = WordW'(12'h064 >> ByteOffW);
  localparam logic [WordW-1:0] OffMaintStartHi = WordW'(12'h068 >> ByteOffW);
  localparam logic [WordW-1:0] OffMaintEndLo = WordW'(12'h06C >> ByteOffW);
  localparam logic [WordW-1:0] OffMaintEndHi = WordW'(12'h070 >> ByteOffW);
  localparam logic [WordW-1:0] OffMaintSetWay = WordW'(12'h074 >> ByteOffW);
  localparam logic [WordW-1:0] OffMaintStatus = WordW'(12'h078 >> ByteOffW);
  localparam logic [WordW-1:0] OffErrInj = WordW'(12'h080 >> ByteOffW);
  localparam logic [WordW-1:0] OffPfReserve = WordW'(12'h084 >> ByteOffW);
  localparam logic [WordW-1:0] OffScrubIntvl = WordW'(12'h088 >> ByteOffW);
  localparam logic [WordW-1:0] OffScrubPass = WordW'(12'h08C >> ByteOffW);
  localparam logic [WordW-1:0] OffPfBoundary = WordW'(12'h094 >> ByteOffW);
  localparam logic [WordW-1:0] OffErrStatus = WordW'(12'h100 >> ByteOffW);
  localparam logic [WordW-1:0] OffErrLoc = WordW'(12'h104 >> ByteOffW);
  localparam logic [WordW-1:0] OffErrLaLo = WordW'(12'h108 >> ByteOffW);
  localparam logic [WordW-1:0] OffErrLaHi = WordW'(12'h10C >> ByteOffW);
  localparam logic [WordW-1:0] OffErrSynd = WordW'(12'h110 >> ByteOffW);
  localparam logic [WordW-1:0] OffErrCount = WordW'(12'h114 >> ByteOffW);
  localparam logic [WordW-1:0] OffErrClear = WordW'(12'h118 >> ByteOffW);
  localparam logic [WordW-1:0] OffIrqStatus = WordW'(12'h120 >> ByteOffW);
  localparam logic [WordW-1:0] OffIrqEnable = WordW'(12'h124 >> ByteOffW);
  localparam logic [WordW-1:0] OffIrqClear = WordW'(12'h128 >> ByteOffW);
  // HIT_COUNT to PF_DROP_COUNT, in axl_regs_cnt's index order (0x140 to 0x158), and
  // PF_ERR_COUNT (0x160) after them
  localparam logic [WordW-1:0] OffHitCount = WordW'(12'h140 >> ByteOffW);
  localparam logic [WordW-1:0] OffPfDrop = WordW'(12'h158 >> ByteOffW);
  localparam logic [WordW-1:0] OffPfErr = WordW'(12'h160 >> ByteOffW);
  localparam logic [WordW-1:0] OffPartCntFirst = WordW'(12'h180 >> ByteOffW);  // 0x180 to 0x1BC
  localparam logic [WordW-1:0] OffPartCntLast = WordW'(12'h1BC >> ByteOffW);
  // Bandwidth regulation group, 0x300 to 0x3FF (axl_regs_bw): read-write words, read-only words
  localparam logic [WordW-1:0] OffBwWindow = WordW'(12'h300 >> ByteOffW);
  localparam logic [WordW-1:0] OffBwStatus = WordW'(12'h304 >> ByteOffW);
  localparam logic [WordW-1:0] OffBwWinCount = WordW'(12'h308 >> ByteOffW);
  localparam logic [WordW-1:0] OffBwRwFirst = WordW'(12'h340 >> ByteOffW);  // limits, partition
  localparam logic [WordW-1:0] OffBwRwLast = WordW'(12'h3BC >> ByteOffW);  // settings, counters
  localparam logic [WordW-1:0] OffBwLinesFirst = WordW'(12'h3C0 >> ByteOffW);
  localparam logic [WordW-1:0] OffBwLinesLast = WordW'(12'h3DC >> ByteOffW);
  localparam int unsigned PartCntIdxW = $clog2(2 * AXL_MAX_PARTS);  // word bits of that range

  // Field positions of the read-only registers
  localparam int unsigned CfgFieldW = 8;  // fields of CONFIG0 to CONFIG2
  localparam int unsigned StatInitDone = 4;
  localparam int unsigned StatValidAny = 8;
  localparam int unsigned ErrStValid = 0;
  localparam int unsigned ErrStOverflow = 1;
  localparam int unsigned ErrStKind = 4;
  localparam int unsigned ErrKindW = $bits(axl_err_kind_e);
  localparam int unsigned ErrLocSet = 8;
  localparam int unsigned ErrLocWay = 16;
  localparam int unsigned ErrLocWord = 24;
  localparam int unsigned ErrCntCe = 0;
  localparam int unsigned ErrCntUe = 16;
  localparam int unsigned SpStCurLsb = 0;  // SP_STATUS OPEN_WAYS [4:0]
  localparam int unsigned SpStBusy = 8;
  localparam int unsigned SpStReqLsb = 16;  // SP_STATUS REQ_WAYS [20:16]
  localparam int unsigned MntStQueuedLsb = 0;  // MAINT_STATUS QUEUED [2:0]
  localparam int unsigned MntStBusy = 8;
  localparam int unsigned MntStWbErr = 9;
  localparam int unsigned MntStKindLsb = 12;  // RUN_KIND [13:12]
  localparam int unsigned MntStScopeLsb = 16;  // RUN_SCOPE [18:16]
  localparam int unsigned MntStDoneLsb = 24;  // DONE_COUNT [31:24]

  `AXL_ELAB_CHECK(gen_chk_banks, (NumBanks >= 1) && (NumBanks <= AXL_MAX_BANKS),
                  "axl_regs_dec: bank count out of range")

  logic [WordW-1:0]         word;
  axl_regs_sel_e            sel;
  axl_regs_acc_e            acc;
  logic [DataW-1:0]         ro_data;
  logic                     valid_any;
  logic [AXL_MAX_BANKS-1:0] init_done;
  logic                     in_cnt_main;  // HIT_COUNT .. PF_DROP_COUNT
  logic                     in_cnt_err;   // PF_ERR_COUNT
  logic                     in_cnt_part;  // PART_HIT_COUNT0 .. PART_MISS_COUNT7
  logic                     in_bw_rw;     // BW_WINDOW, BW_LIMITi .. BW_CHARGEDi
  logic                     in_bw_ro;     // BW_STATUS, BW_WIN_COUNT, BW_WIN_LINESi

  assign word      = word_i;
  assign valid_any = |(status_i.bank_valid_any & BankMask);
  assign init_done = status_i.bank_init_done & BankMask;

  // Counter index in register order: the two counter ranges are contiguous word ranges.
  assign in_cnt_main = (word >= OffHitCount) && (word <= OffPfDrop);
  assign in_cnt_err  = (word == OffPfErr);
  assign in_cnt_part = (word >= OffPartCntFirst) && (word <= OffPartCntLast);
  assign in_bw_rw    = (word == OffBwWindow) || ((word >= OffBwRwFirst) && (word <= OffBwRwLast));
  assign in_bw_ro    = (word == OffBwStatus) || (word == OffBwWinCount)
                    || ((word >= OffBwLinesFirst) && (word <= OffBwLinesLast));
  assign cnt_idx_o   = in_cnt_main ? CntIdxW'(word - OffHitCount) :
                       in_cnt_err  ? CntIdxW'(CntPfErr) :
                                     CntIdxW'(CntPartFirst) + CntIdxW'(word[PartCntIdxW-1:0]);

  // Register select and access kind
  always_comb begin
    sel = AXL_REG_NONE;
    acc = AXL_ACC_NONE;
    if (word inside {OffId, OffVersion, OffConfig0, OffConfig1, OffConfig2, OffStatus,
                     OffErrStatus, OffErrLoc, OffErrLaLo, OffErrLaHi, OffErrSynd,
                     OffErrCount, OffIrqStatus, OffSpStatus, OffMaintStatus,
                     OffScrubPass}) begin
      sel = (word == OffIrqStatus) ? AXL_REG_IRQ_STATUS : AXL_REG_RO_CONST;
      acc = AXL_ACC_RO;
    end else if ((word >= OffPartMask) && (word < OffPartMask + WordW'(AXL_MAX_PARTS))) begin
      sel = AXL_REG_PART_MASK;
      acc = AXL_ACC_RW;
    end else if (in_cnt_main || in_cnt_err || in_cnt_part) begin
      sel = AXL_REG_COUNTER;
      acc = AXL_ACC_RW;
    end else if (word inside {OffMaintCmd, OffMaintStartLo, OffMaintStartHi, OffMaintEndLo,
                              OffMaintEndHi, OffMaintSetWay, OffSpWays}) begin
      sel = AXL_REG_MNT;
      acc = AXL_ACC_RW;
    end else if (word[WordW-1:LpfWordW] == LpfGroup) begin
      // The list prefetcher group decides its own unmapped words and refusals (axl_regs_lpf).
      sel = AXL_REG_LPF;
      acc = AXL_ACC_RW;
    end else if (in_bw_rw || in_bw_ro) begin
      sel = AXL_REG_BW;
      acc = in_bw_rw ? AXL_ACC_RW : AXL_ACC_RO;
    end else if (word[WordW-1:PwrWordW] == PwrGroup) begin
      // The way power group decides its own unmapped words and refusals (axl_regs_pwr).
      sel = AXL_REG_PWR;
      acc = AXL_ACC_RW;
      // A further register group in its own module takes its branch here, on its word range.
    end else begin
      unique case (word)
        OffCtrl: begin
          sel = AXL_REG_CTRL;
          acc = AXL_ACC_RW;
        end
        OffHashMask0: begin
          sel = AXL_REG_HASH0;
          acc = AXL_ACC_RW;
        end
        OffHashMask1: begin
          sel = AXL_REG_HASH1;
          acc = AXL_ACC_RW;
        end
        OffQosWeight: begin
          sel = AXL_REG_QOS;
          acc = AXL_ACC_RW;
        end
        OffAgingLimit: begin
          sel = AXL_REG_AGING;
          acc = AXL_ACC_RW;
        end
        OffSpBaseLo: begin
          sel = AXL_REG_SP_LO;
          acc = AXL_ACC_RW;
        end
        OffSpBaseHi: begin
          sel = AXL_REG_SP_HI;
          acc = AXL_ACC_RW;
        end
        OffErrInj: begin
          sel = AXL_REG_ERR_INJ;
          acc = AXL_ACC_RW;
        end
        OffErrClear: begin
          sel = AXL_REG_ERR_CLEAR;
          acc = AXL_ACC_WO;
        end
        OffIrqEnable: begin
          sel = AXL_REG_IRQ_ENABLE;
          acc = AXL_ACC_RW;
        end
        OffIrqClear: begin
          sel = AXL_REG_IRQ_CLEAR;
          acc = AXL_ACC_WO;
        end
        OffPfReserve, OffPfBoundary: begin
          sel = AXL_REG_PF;
          acc = AXL_ACC_RW;
        end
        OffScrubIntvl: begin
          sel = AXL_REG_SCRUB;
          acc = AXL_ACC_RW;
        end
        default: begin
          sel = AXL_REG_NONE;
          acc = AXL_ACC_NONE;
        end
      endcase
    end
  end

  // Word selects of the register groups in their own modules (each word decodes to its group)
  assign mnt_cmd_o      = (word == OffMaintCmd);
  assign mnt_start_lo_o = (word == OffMaintStartLo);
  assign mnt_start_hi_o = (word == OffMaintStartHi);
  assign mnt_end_lo_o   = (word == OffMaintEndLo);
  assign mnt_end_hi_o   = (word == OffMaintEndHi);
  assign mnt_set_way_o  = (word == OffMaintSetWay);
  assign mnt_sp_ways_o  = (word == OffSpWays);
  assign pf_reserve_o   = (word == OffPfReserve);
  assign pf_boundary_o  = (word == OffPfBoundary);
  assign bw_word_o      = word[5:0];
  assign pwr_word_o     = word[PwrWordW-1:0];

  // -------------------------------------------------------------------------------------------
  // Read data of the read-only registers
  // -------------------------------------------------------------------------------------------
  always_comb begin
    ro_data = '0;
    unique case (word)
      OffId:        ro_data = IdMagic;
      OffVersion:   ro_data = {VerMajor, VerMinor};
      OffConfig0: begin
        ro_data = {CfgFieldW'(Cfg.num_ports), CfgFieldW'(axl_set_bits(Cfg)),
                   CfgFieldW'(Cfg.num_ways), CfgFieldW'(Cfg.num_banks)};
      end
      OffConfig1: begin
        ro_data = {CfgFieldW'(Cfg.num_mshr), CfgFieldW'(Cfg.mem_data_w / 8),
                   CfgFieldW'(Cfg.num_mports), CfgFieldW'(Cfg.port_data_w / 8)};
      end
      OffConfig2: begin
        ro_data = {CfgFieldW'(Cfg.num_parts), CfgFieldW'(Cfg.pf_budget),
                   CfgFieldW'(Cfg.num_streams), CfgFieldW'(Cfg.num_wb)};
      end
      OffStatus: begin
        ro_data[AXL_MAX_BANKS-1:0] = init_done;
        ro_data[StatInitDone]      = (init_done == BankMask);
        ro_data[StatValidAny]      = valid_any;
      end
      OffErrStatus: begin
        ro_data[ErrStValid]             = err_log_i.valid;
        ro_data[ErrStOverflow]          = err_log_i.overflow;
        ro_data[ErrStKind +: ErrKindW]  = err_log_i.first.kind;
      end
      OffErrLoc: begin
        ro_data[AXL_BANK_IDX_W-1:0]          = err_log_i.first.bank;
        ro_data[ErrLocSet +: AXL_SET_IDX_W]  = err_log_i.first.set;
        ro_data[ErrLocWay +: AXL_WAY_IDX_W]  = err_log_i.first.way;
        ro_data[ErrLocWord +: AXL_WORD_IDX_W] = err_log_i.first.word;
      end
      OffErrLaLo:   ro_data = err_log_i.first.la[DataW-1:0];
      OffErrLaHi:   ro_data = DataW'(err_log_i.first.la[AXL_LA_W-1:DataW]);
      OffErrSynd:   ro_data = DataW'(err_log_i.first.syndrome);
      OffErrCount: begin
        ro_data[ErrCntCe +: AXL_ERR_CNT_W] = err_log_i.ce_count;
        ro_data[ErrCntUe +: AXL_ERR_CNT_W] = err_log_i.ue_count;
      end
      OffSpStatus: begin
        ro_data[SpStCurLsb +: AXL_WAY_CNT_W] = status_i.sp.cur_ways;
        ro_data[SpStBusy]                    = status_i.sp.busy;
        ro_data[SpStReqLsb +: AXL_WAY_CNT_W] = status_i.sp.req_ways;
      end
      OffMaintStatus: begin
        ro_data[MntStQueuedLsb +: AXL_MNT_QCNT_W]          = status_i.mnt.queued;
        ro_data[MntStBusy]                                 = status_i.mnt.busy;
        ro_data[MntStWbErr]                                = status_i.mnt.wb_err;
        ro_data[MntStKindLsb +: $bits(axl_mnt_kind_e)]     = status_i.mnt.run_kind;
        ro_data[MntStScopeLsb +: $bits(axl_mnt_scope_e)]   = status_i.mnt.run_scope;
        ro_data[MntStDoneLsb +: AXL_MNT_DONE_W]            = status_i.mnt.done_cnt;
      end
      OffScrubPass: ro_data = DataW'(status_i.scrub_pass);
      default:      ro_data = '0;
    endcase
  end

  assign sel_o       = sel;
  assign acc_o       = acc;
  assign ro_data_o   = ro_data;
  assign valid_any_o = valid_any;

  // Status fields other than those the read-only registers show (events, done pulses) and
  // those of banks a configuration does not have are read elsewhere or unused.
  logic unused_status;
  assign unused_status = ^{status_i};

endmodule
