// -----------------------------------------------------------------------------------------------
// axl_bank_bw -- bandwidth regulation in the miss path of one bank.
// Function : the line charges of the bank toward the regulation unit (a refill read and a
//            write-back handed to the memory-side manager, each charged to the partition it
//            carries); the MSHRs each partition holds in this bank (allocation in S3 to the free
//            of its FILL) against its quota, for the S2 decision and the crossbar stop; the
//            quota wake-up event (an MSHR of the partition freed) of the replay queue.
// Latency  : charge combinational from the memory-link handshakes; counts registered (an
//            allocation or free of cycle t shows in cycle t+1); quota flags combinational from
//            the counts and the registered state.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_bank_bw
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // MSHR allocation and free in S3, with the partition of the entry
  input  logic                            alloc_i,
  input  logic [AXL_PART_W-1:0]           alloc_part_i,
  input  logic                            free_i,
  input  logic [AXL_PART_W-1:0]           free_part_i,
  input  logic [AXL_MSHR_IDX_W:0]         mshr_free_cnt_i,  // for the count check
  // memory-link handshakes of the bank
  input  logic                            mem_rd_valid_i,
  input  logic                            mem_rd_ready_i,
  input  logic [AXL_PART_W-1:0]           mem_rd_part_i,
  input  logic                            mem_wr_valid_i,
  input  logic                            mem_wr_ready_i,
  input  logic [AXL_PART_W-1:0]           mem_wr_part_i,
  // regulation state (quotas)
  input  axl_bw_state_t                   bw_state_i,
  // charge toward the regulation unit
  output axl_bw_charge_t                  bw_charge_o,
  // partitions at their quota, one MSHR below it, and an MSHR of the partition freed
  output logic [AXL_MAX_PARTS-1:0]        at_quota_o,
  output logic [AXL_MAX_PARTS-1:0]        near_quota_o,
  output logic [AXL_MAX_PARTS-1:0]        evt_quota_o
);

  localparam int unsigned CntW = AXL_MSHR_IDX_W + 1;
  localparam logic [CntW-1:0] NumMshr = CntW'(Cfg.num_mshr);

  `AXL_ELAB_CHECK(g_chk_mshr, Cfg.num_mshr < (1 << CntW), "axl_bank_bw: MSHR count too wide")

  logic [AXL_MAX_PARTS-1:0][CntW-1:0] held_q;  // MSHRs in use per partition
  logic [AXL_MAX_PARTS-1:0][CntW-1:0] held_d;

  // ---------------------------------------------------------------------------------------------
  // Charges: one line per memory-link handshake, to the partition of the request (its AxUSER)
  // ---------------------------------------------------------------------------------------------
  assign bw_charge_o.rd      = mem_rd_valid_i && mem_rd_ready_i;
  assign bw_charge_o.rd_part = mem_rd_part_i;
  assign bw_charge_o.wb      = mem_wr_valid_i && mem_wr_ready_i;
  assign bw_charge_o.wb_part = mem_wr_part_i;

  // ---------------------------------------------------------------------------------------------
  // MSHRs held per partition; a quota at or above the MSHR count is no limit
  // ---------------------------------------------------------------------------------------------
  always_comb begin : held_next
    for (int p = 0; p < AXL_MAX_PARTS; p++) begin
      held_d[p] = held_q[p] + CntW'(alloc_i && (alloc_part_i == AXL_PART_W'(p)))
                - CntW'(free_i && (free_part_i == AXL_PART_W'(p)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : held_regs
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  always_comb begin : quota_flags
    for (int p = 0; p < AXL_MAX_PARTS; p++) begin
      at_quota_o[p]   = (held_q[p] >= bw_state_i.mshr_quota[p])
                     && (bw_state_i.mshr_quota[p] < NumMshr);
      near_quota_o[p] = ((held_q[p] + 1'b1) >= bw_state_i.mshr_quota[p])
                     && (bw_state_i.mshr_quota[p] < NumMshr);
      evt_quota_o[p]  = free_i && (free_part_i == AXL_PART_W'(p));
    end
  end

  // State fields other than the quotas are read by the front end.
  logic unused_state;
  assign unused_state = ^{bw_state_i.hold, bw_state_i.demote, bw_state_i.boost,
                          bw_state_i.win_start};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  logic [CntW+AXL_PART_W-1:0] held_sum;
  always_comb begin : held_total
    held_sum = '0;
    for (int p = 0; p < AXL_MAX_PARTS; p++) begin
      held_sum = held_sum + (CntW + AXL_PART_W)'(held_q[p]);
    end
  end

  // the partition counts sum to the MSHRs in use, each within the MSHR count
  `AXL_ASSERT(a_held_sum, held_sum == (CntW + AXL_PART_W)'(NumMshr - mshr_free_cnt_i), clk_i,
              rst_ni)
  for (genvar p = 0; p < AXL_MAX_PARTS; p++) begin : gen_chk
    `AXL_ASSERT(a_held_range, held_q[p] <= NumMshr, clk_i, rst_ni)
    `AXL_ASSERT(a_free_held, free_i && (free_part_i == AXL_PART_W'(p)) |-> held_q[p] != '0, clk_i,
                rst_ni)
  end
  `AXL_ASSERT_KNOWN(a_charge_known, {bw_charge_o.rd, bw_charge_o.wb}, clk_i, rst_ni)

endmodule
