// -----------------------------------------------------------------------------------------------
// axl_regs_spare -- bank sparing status group of the register block (0x500 to 0x53F).
// Function : read data of SPARE_CONFIG (0x500), SPARE_STATUS (0x504), SPARE_MAP (0x508) and
//            SPARE_CAPACITY (0x50C) from the bank map's status record (registers of the map,
//            static after the fuse sample; on a configuration without a spare, constants).
//            mapped_o tells the decode which words of the group exist (the others answer
//            PSLVERR); every register is read-only. sp_shift_o is log2 of configured over in-use
//            banks, by which the scratchpad aperture shrinks (0 before the sample).
// Latency  : combinational (the register block registers the response).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_regs_spare
  import axl_pkg::*;
#(
  parameter  axl_cfg_t    Cfg   = AXL_CFG_GATEWAY,
  localparam int unsigned WordW = AXL_APB_ADDR_W - $clog2(AXL_APB_STRB_W)
) (
  input  logic clk_i,   // core clock (assertions)
  input  logic rst_ni,  // core reset (assertions)
  // word offset of the access and the bank map's status
  input  logic [WordW-1:0]          word_i,
  input  axl_spare_status_t         status_i,
  // read data of the group
  output logic                      mapped_o,    // word_i is a register of the group
  output logic [AXL_APB_DATA_W-1:0] rdata_o,
  // scratchpad aperture: log2(configured banks / banks in use)
  output logic [1:0]                sp_shift_o
);

  localparam int unsigned DataW = AXL_APB_DATA_W;
  localparam int unsigned ByteOffW = $clog2(AXL_APB_STRB_W);
  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned BankBits = axl_bank_bits(Cfg);
  // Bytes of one bank: sets x ways x line
  localparam int unsigned BankBytesLog2 = axl_set_bits(Cfg) + axl_log2(Cfg.num_ways) + AXL_OFFSET_W;
  localparam logic [WordW-1:0] OffConfig = WordW'(12'h500 >> ByteOffW);
  localparam logic [WordW-1:0] OffStatus = WordW'(12'h504 >> ByteOffW);
  localparam logic [WordW-1:0] OffMap = WordW'(12'h508 >> ByteOffW);
  localparam logic [WordW-1:0] OffCapacity = WordW'(12'h50C >> ByteOffW);
  // Field positions (Registers chapter)
  localparam int unsigned CfgPbanksLsb = 0;
  localparam int unsigned CfgSparesLsb = 4;
  localparam int unsigned CfgBanksLsb = 8;
  localparam int unsigned StSampled = 0;
  localparam int unsigned StFuseValid = 1;
  localparam int unsigned StSpareUsed = 2;
  localparam int unsigned StDegraded = 3;
  localparam int unsigned StNoBank = 4;
  localparam int unsigned StBanksLsb = 8;
  localparam int unsigned StGoodLsb = 12;
  localparam int unsigned StDisabledLsb = 16;
  localparam int unsigned StRunningLsb = 24;
  localparam int unsigned MapFieldW = 4;  // {VALID, physical bank[2:0]} per logical bank

  `AXL_ELAB_CHECK(g_chk_cap, BankBytesLog2 + BankBits < DataW, "axl_regs_spare: capacity width")

  logic [DataW-1:0] config_word;
  logic [DataW-1:0] status_word;
  logic [DataW-1:0] map_word;
  logic [DataW-1:0] capacity_word;

  always_comb begin : config_fields
    config_word = '0;
    config_word[CfgPbanksLsb +: AXL_BANK_CNT_W] = AXL_BANK_CNT_W'(axl_pbanks(Cfg));
    config_word[CfgSparesLsb +: AXL_BANK_CNT_W] = AXL_BANK_CNT_W'(Cfg.num_spare);
    config_word[CfgBanksLsb +: AXL_BANK_CNT_W]  = AXL_BANK_CNT_W'(NB);
  end

  always_comb begin : status_fields
    status_word                                   = '0;
    status_word[StSampled]                        = status_i.sampled;
    status_word[StFuseValid]                      = status_i.fuse_valid;
    status_word[StSpareUsed]                      = status_i.spare_used;
    status_word[StDegraded]                       = status_i.degraded;
    status_word[StNoBank]                         = status_i.no_bank;
    status_word[StBanksLsb +: AXL_BANK_CNT_W]     = status_i.banks_used;
    status_word[StGoodLsb +: AXL_BANK_CNT_W]      = status_i.good;
    status_word[StDisabledLsb +: AXL_MAX_PBANKS]  = status_i.disabled;
    status_word[StRunningLsb +: AXL_MAX_PBANKS]   = status_i.running;
  end

  always_comb begin : map_fields
    map_word = '0;
    for (int unsigned n = 0; n < NB; n++) begin
      if (status_i.use_mask[n]) begin
        map_word[MapFieldW*n+:MapFieldW] = {1'b1, status_i.pbank[n]};
      end
    end
  end

  // Capacity in use: banks in use (0, 1, 2 or 4) x bytes of one bank
  assign capacity_word = DataW'(status_i.banks_used) << BankBytesLog2;

  always_comb begin : read_mux
    mapped_o = 1'b1;
    rdata_o  = '0;
    unique case (word_i)
      OffConfig:   rdata_o = config_word;
      OffStatus:   rdata_o = status_word;
      OffMap:      rdata_o = map_word;
      OffCapacity: rdata_o = capacity_word;
      default:     mapped_o = 1'b0;
    endcase
  end

  // Banks in use below the configured count shrink the aperture (none before the sample).
  always_comb begin : aperture_shift
    sp_shift_o = '0;
    if (status_i.sampled && !status_i.no_bank) begin
      if (int'(status_i.banks_used) * 4 <= int'(NB)) begin
        sp_shift_o = 2'd2;
      end else if (int'(status_i.banks_used) * 2 <= int'(NB)) begin
        sp_shift_o = 2'd1;
      end
    end
  end

  // The status record is static once sampled (registers of the bank map).
  `AXL_ASSERT(a_status_static, status_i.sampled |=> $stable(status_i), clk_i, rst_ni)
  `AXL_ASSERT(a_shift_range, int'(sp_shift_o) <= int'(BankBits), clk_i, rst_ni)

endmodule
