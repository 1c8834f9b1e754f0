// -----------------------------------------------------------------------------------------------
// axl_regs_mnt -- maintenance command and scratchpad split registers (core clock domain).
// Function : holds MAINT_CMD (kind, scope, partition), MAINT_START_LO/HI, MAINT_END_LO/HI,
//            MAINT_SET_WAY (set, way, bank, masked to the configuration) and SP_WAYS. A
//            MAINT_CMD write with PUSH queues the command made of the fields as written and the
//            range and set/way registers; an SP_WAYS write with PSTRB[0] requests a split
//            change. refuse_o tells the register core to answer PSLVERR and perform nothing: a
//            push while the engine's queue is full or with the reserved kind, an SP_WAYS write
//            while a split change runs or for more than ways minus one ways.
// Latency  : the command and the split request leave from registers one edge after the
//            performed write (mnt_cmd_valid_o and sp_req_valid_o high for that one cycle).
// Handshake: mnt_cmd is valid/ready: a push is performed only while mnt_cmd_ready_i is high,
//            and only the register block fills the queue, so ready is still high the cycle
//            after (asserted). sp_req is a pulse; partition control is busy from the cycle
//            after it, well before the next register access is performed.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_regs_mnt
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic clk_i,
  input  logic rst_ni,
  // access of the register core: one-hot register select, write data, performed write
  input  logic                      sel_cmd_i,
  input  logic                      sel_start_lo_i,
  input  logic                      sel_start_hi_i,
  input  logic                      sel_end_lo_i,
  input  logic                      sel_end_hi_i,
  input  logic                      sel_set_way_i,
  input  logic                      sel_sp_ways_i,
  input  logic [AXL_APB_DATA_W-1:0] wdata_i,
  input  logic [AXL_APB_STRB_W-1:0] strb_i,
  input  logic                      wr_en_i,    // the write of the selected register is done
  output logic                      refuse_o,   // a write of the selected register is refused
  output logic [AXL_APB_DATA_W-1:0] rdata_o,    // read value of the selected register
  // maintenance engine command queue (valid/ready)
  output logic                      mnt_cmd_valid_o,
  output axl_mnt_cmd_t              mnt_cmd_o,
  input  logic                      mnt_cmd_ready_i,
  // partition control
  output logic                      sp_req_valid_o,
  output logic [AXL_WAY_CNT_W-1:0]  sp_req_ways_o,
  input  logic                      sp_busy_i
);

  localparam int unsigned DataW = AXL_APB_DATA_W;
  localparam int unsigned StrbW = AXL_APB_STRB_W;
  localparam int unsigned HiW = AXL_PA_W - DataW;  // address bits in a HI register
  localparam int unsigned SetBits = axl_set_bits(Cfg);
  localparam int unsigned WayBits = axl_log2(Cfg.num_ways);
  localparam int unsigned BankBits = axl_bank_bits(Cfg);
  localparam logic [AXL_WAY_CNT_W-1:0] MaxSpWays = AXL_WAY_CNT_W'(Cfg.num_ways - 1);
  // MAINT_CMD fields
  localparam int unsigned CmdKindLsb = 0;
  localparam int unsigned CmdKindW = $bits(axl_mnt_kind_e);
  localparam int unsigned CmdScopeLsb = 2;
  localparam int unsigned CmdScopeW = 2;  // software scopes RANGE .. ALL
  localparam int unsigned CmdPartLsb = 4;
  localparam int unsigned CmdPush = 31;
  localparam int unsigned CmdPushByte = CmdPush / 8;
  // MAINT_SET_WAY fields
  localparam int unsigned SwSetLsb = 0;
  localparam int unsigned SwWayLsb = 16;
  localparam int unsigned SwBankLsb = 24;
  // SP_WAYS field
  localparam int unsigned SpWaysByte = 0;
  localparam logic [AXL_SET_IDX_W-1:0] SetMask = AXL_SET_IDX_W'((1 << SetBits) - 1);
  localparam logic [AXL_WAY_IDX_W-1:0] WayMask = AXL_WAY_IDX_W'((1 << WayBits) - 1);
  localparam logic [AXL_BANK_IDX_W-1:0] BankMask = AXL_BANK_IDX_W'((1 << BankBits) - 1);

  `AXL_ELAB_CHECK(gen_chk_ways, (Cfg.num_ways >= 2) && (Cfg.num_ways <= AXL_MAX_WAYS),
                  "axl_regs_mnt: way count out of range")
  `AXL_ELAB_CHECK(gen_chk_sets, SetBits <= AXL_SET_IDX_W, "axl_regs_mnt: set field too narrow")

  // Stored fields
  axl_mnt_kind_e             kind_q;
  logic [CmdScopeW-1:0]      scope_q;
  logic [AXL_PART_W-1:0]     part_q;
  logic [AXL_PA_W-1:0]       start_q;
  logic [AXL_PA_W-1:0]       end_q;
  logic [AXL_SET_IDX_W-1:0]  set_q;
  logic [AXL_WAY_IDX_W-1:0]  way_q;
  logic [AXL_BANK_IDX_W-1:0] bank_q;
  logic [AXL_WAY_CNT_W-1:0]  sp_ways_q;
  logic                      cmd_valid_q;
  axl_mnt_cmd_t              cmd_q;
  logic                      sp_req_q;

  // -------------------------------------------------------------------------------------------
  // Read values and the byte-strobed merge of a write
  // -------------------------------------------------------------------------------------------
  logic [DataW-1:0] rd_cmd;
  logic [DataW-1:0] rd_set_way;
  logic [DataW-1:0] wmask;
  logic [DataW-1:0] merged;

  always_comb begin : read_fields
    rd_cmd                             = '0;
    rd_cmd[CmdKindLsb +: CmdKindW]     = kind_q;
    rd_cmd[CmdScopeLsb +: CmdScopeW]   = scope_q;
    rd_cmd[CmdPartLsb +: AXL_PART_W]   = part_q;
    rd_set_way                         = '0;
    rd_set_way[SwSetLsb +: AXL_SET_IDX_W]  = set_q;
    rd_set_way[SwWayLsb +: AXL_WAY_IDX_W]  = way_q;
    rd_set_way[SwBankLsb +: AXL_BANK_IDX_W] = bank_q;
  end

  always_comb begin : read_mux
    rdata_o = '0;
    if (sel_cmd_i) begin
      rdata_o = rd_cmd;
    end else if (sel_start_lo_i) begin
      rdata_o = start_q[DataW-1:0];
    end else if (sel_start_hi_i) begin
      rdata_o = DataW'(start_q[AXL_PA_W-1:DataW]);
    end else if (sel_end_lo_i) begin
      rdata_o = end_q[DataW-1:0];
    end else if (sel_end_hi_i) begin
      rdata_o = DataW'(end_q[AXL_PA_W-1:DataW]);
    end else if (sel_set_way_i) begin
      rdata_o = rd_set_way;
    end else if (sel_sp_ways_i) begin
      rdata_o = DataW'(sp_ways_q);
    end
  end

  always_comb begin : byte_mask
    for (int i = 0; i < StrbW; i++) begin
      wmask[8*i+:8] = {8{strb_i[i]}};
    end
  end

  assign merged = (rdata_o & ~wmask) | (wdata_i & wmask);

  // -------------------------------------------------------------------------------------------
  // Refusal rules
  // -------------------------------------------------------------------------------------------
  logic                     push;        // this MAINT_CMD write pushes a command
  axl_mnt_kind_e            push_kind;
  logic                     sp_write;    // this SP_WAYS write requests a change
  logic [AXL_WAY_CNT_W-1:0] sp_count;

  assign push      = sel_cmd_i && strb_i[CmdPushByte] && wdata_i[CmdPush];
  assign push_kind = axl_mnt_kind_e'(merged[CmdKindLsb +: CmdKindW]);
  assign sp_write  = sel_sp_ways_i && strb_i[SpWaysByte];
  assign sp_count  = merged[AXL_WAY_CNT_W-1:0];

  // A request pulse still in its register counts as busy: partition control raises busy
  // only in the cycle after it.
  assign refuse_o = (push && (!mnt_cmd_ready_i || cmd_valid_q ||
                              (push_kind == AXL_MNT_RSVD))) ||
                    (sel_sp_ways_i && (sp_busy_i || sp_req_q)) ||
                    (sp_write && (sp_count > MaxSpWays));

  // -------------------------------------------------------------------------------------------
  // Field registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : field_regs
    if (!rst_ni) begin
      kind_q    <= AXL_MNT_CLEAN;
      scope_q   <= '0;
      part_q    <= '0;
      start_q   <= '0;
      end_q     <= '0;
      set_q     <= '0;
      way_q     <= '0;
      bank_q    <= '0;
      sp_ways_q <= '0;
    end else if (wr_en_i) begin
      if (sel_cmd_i) begin
        kind_q  <= push_kind;
        scope_q <= merged[CmdScopeLsb +: CmdScopeW];
        part_q  <= merged[CmdPartLsb +: AXL_PART_W];
      end
      if (sel_start_lo_i) begin
        start_q[DataW-1:0] <= merged;
      end
      if (sel_start_hi_i) begin
        start_q[AXL_PA_W-1:DataW] <= merged[HiW-1:0];
      end
      if (sel_end_lo_i) begin
        end_q[DataW-1:0] <= merged;
      end
      if (sel_end_hi_i) begin
        end_q[AXL_PA_W-1:DataW] <= merged[HiW-1:0];
      end
      if (sel_set_way_i) begin
        set_q  <= merged[SwSetLsb +: AXL_SET_IDX_W] & SetMask;
        way_q  <= merged[SwWayLsb +: AXL_WAY_IDX_W] & WayMask;
        bank_q <= merged[SwBankLsb +: AXL_BANK_IDX_W] & BankMask;
      end
      if (sp_write) begin
        sp_ways_q <= sp_count;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Command push and split request: registered, one cycle each
  // -------------------------------------------------------------------------------------------
  logic         cmd_load;
  axl_mnt_cmd_t cmd_new;

  assign cmd_load = wr_en_i && push;

  always_comb begin : cmd_build
    cmd_new          = '0;
    cmd_new.kind     = push_kind;
    cmd_new.scope    = axl_mnt_scope_e'(merged[CmdScopeLsb +: CmdScopeW]);
    cmd_new.part     = merged[CmdPartLsb +: AXL_PART_W];
    cmd_new.start_pa = start_q;
    cmd_new.end_pa   = end_q;
    cmd_new.bank     = bank_q;
    cmd_new.set      = set_q;
    cmd_new.way      = way_q;
    cmd_new.zero     = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : push_regs
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      sp_req_q    <= 1'b0;
    end else begin
      cmd_valid_q <= cmd_load;
      sp_req_q    <= wr_en_i && sp_write;
    end
  end

  always_ff @(posedge clk_i) begin : cmd_data
    if (cmd_load) begin
      cmd_q <= cmd_new;
    end
  end

  assign mnt_cmd_valid_o = cmd_valid_q;
  assign mnt_cmd_o       = cmd_q;
  assign sp_req_valid_o  = sp_req_q;
  assign sp_req_ways_o   = sp_ways_q;

  `AXL_ASSERT(a_push_ready, mnt_cmd_valid_o |-> mnt_cmd_ready_i, clk_i, rst_ni)
  `AXL_ASSERT(a_push_pulse, mnt_cmd_valid_o |=> !mnt_cmd_valid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_sp_pulse, sp_req_valid_o |=> !sp_req_valid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_sp_range, sp_req_valid_o |-> (sp_req_ways_o <= MaxSpWays), clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_sel_onehot, {sel_cmd_i, sel_start_lo_i, sel_start_hi_i, sel_end_lo_i,
                                     sel_end_hi_i, sel_set_way_i, sel_sp_ways_i}, clk_i, rst_ni)
  `AXL_ASSERT(a_wr_not_refused, wr_en_i |-> !refuse_o, clk_i, rst_ni)

endmodule
