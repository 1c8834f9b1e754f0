// -----------------------------------------------------------------------------------------------
// axl_bank_wb_share -- share of the eviction entries between demand and maintenance (S2).
// Function : demand and prefetch operations (the demand class) and maintenance operations each
//            take an eviction entry at S2 when one is left after the operations in S3 and S4.
//            The last entry left is contended when the other class wants one: a demand request
//            parked in the replay queue for an eviction entry, or a maintenance operation
//            parked in the maintenance replay queue for one, either for HoldCycles after it
//            leaves its queue (its way through S1 and S2). A contended last entry goes to the
//            class whose turn it is; a class that takes an entry gives the turn to the other.
//            So each class takes the last entry at most once while the other wants it, and
//            neither waits for more than the other's one grant per entry released. When a
//            class stops wanting with an entry left, wake_o wakes the operations parked for one
//            (one it refused may then have it, though no entry is released).
// Latency  : grants combinational from the counts and the registered turn and holds; the turn
//            changes at the edge after a take; wake_o in the first cycle without the want.
// Handshake: none; a take (dem_take_i, mnt_take_i) only with its grant (asserted).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_wb_share
  import axl_bank_pkg::*;
#(
  parameter int unsigned HoldCycles = 3  // S0 to S2 after the parked operation leaves its queue
) (
  input  logic clk_i,
  input  logic rst_ni,
  // eviction entries left for the S2 operation: at least one, at least two
  input  logic wb_one_i,
  input  logic wb_two_i,
  // parked operations that wait for an eviction entry (registered in their queues)
  input  logic dem_wait_i,
  input  logic mnt_wait_i,
  // the S2 operation takes an eviction entry (demand class or maintenance)
  input  logic dem_take_i,
  input  logic mnt_take_i,
  // an eviction entry may be taken by the S2 operation of each class
  output logic dem_ok_o,
  output logic mnt_ok_o,
  // wake-up of the operations parked for an eviction entry (with the entry releases)
  output logic wake_o
);

  `AXL_ELAB_CHECK(g_chk_hold, HoldCycles >= 2, "axl_bank_wb_share: hold shorter than S0 to S2")

  axl_wb_turn_e          turn_q;
  axl_wb_turn_e          turn_d;
  logic [HoldCycles-1:0] dem_hold_q;
  logic [HoldCycles-1:0] mnt_hold_q;
  logic                  dem_want;
  logic                  mnt_want;
  logic                  dem_want_q;
  logic                  mnt_want_q;

  // ---------------------------------------------------------------------------------------------
  // Wants: parked, or on the way from the queue to S2
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : want_hold
    if (!rst_ni) begin
      dem_hold_q <= '0;
      mnt_hold_q <= '0;
      dem_want_q <= 1'b0;
      mnt_want_q <= 1'b0;
    end else begin
      dem_hold_q <= {dem_hold_q[HoldCycles-2:0], dem_wait_i};
      mnt_hold_q <= {mnt_hold_q[HoldCycles-2:0], mnt_wait_i};
      dem_want_q <= dem_want;
      mnt_want_q <= mnt_want;
    end
  end

  assign dem_want = dem_wait_i || (|dem_hold_q);
  assign mnt_want = mnt_wait_i || (|mnt_hold_q);

  // A class refused the last entry waits for a release; if the class that had the entry's turn
  // no longer wants it (its operation found other work, or none), no release may come for it
  // (one eviction entry, all free), so its end wakes the parked operations instead.
  assign wake_o = wb_one_i && ((dem_want_q && !dem_want) || (mnt_want_q && !mnt_want));

  // ---------------------------------------------------------------------------------------------
  // Grants and the turn
  // ---------------------------------------------------------------------------------------------
  assign dem_ok_o = wb_one_i && (wb_two_i || !mnt_want || (turn_q == AXL_WB_TURN_DEM));
  assign mnt_ok_o = wb_one_i && (wb_two_i || !dem_want || (turn_q == AXL_WB_TURN_MNT));

  always_comb begin : turn_next
    turn_d = turn_q;
    if (dem_take_i) begin
      turn_d = AXL_WB_TURN_MNT;
    end else if (mnt_take_i) begin
      turn_d = AXL_WB_TURN_DEM;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : turn_reg
    if (!rst_ni) begin
      turn_q <= AXL_WB_TURN_DEM;
    end else begin
      turn_q <= turn_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_take_one, !(dem_take_i && mnt_take_i), clk_i, rst_ni)
  `AXL_ASSERT(a_dem_take_ok, dem_take_i |-> dem_ok_o, clk_i, rst_ni)
  `AXL_ASSERT(a_mnt_take_ok, mnt_take_i |-> mnt_ok_o, clk_i, rst_ni)
  `AXL_ASSERT(a_two_has_one, wb_two_i |-> wb_one_i, clk_i, rst_ni)

  // The share: the last entry taken while the other class wants one (a contended grant), by
  // one class, at most once between two takes of the other class.
  logic [1:0] dem_run_q;  // contended grants to demand since maintenance last took an entry
  logic [1:0] mnt_run_q;  // ... to maintenance since demand last took one
  logic       dem_last;
  logic       mnt_last;
  assign dem_last = dem_take_i && !wb_two_i && mnt_want;
  assign mnt_last = mnt_take_i && !wb_two_i && dem_want;

  always_ff @(posedge clk_i or negedge rst_ni) begin : run_regs
    if (!rst_ni) begin
      dem_run_q <= '0;
      mnt_run_q <= '0;
    end else begin
      if (mnt_take_i) begin
        dem_run_q <= '0;
      end else if (dem_last && (dem_run_q != '1)) begin
        dem_run_q <= dem_run_q + 2'd1;
      end
      if (dem_take_i) begin
        mnt_run_q <= '0;
      end else if (mnt_last && (mnt_run_q != '1)) begin
        mnt_run_q <= mnt_run_q + 2'd1;
      end
    end
  end

  `AXL_ASSERT(a_dem_run_bound, dem_run_q <= 2'd1, clk_i, rst_ni)
  `AXL_ASSERT(a_mnt_run_bound, mnt_run_q <= 2'd1, clk_i, rst_ni)
  // a refused class sees the other one's turn
  `AXL_COVER(c_dem_refused, wb_one_i && !dem_ok_o, clk_i, rst_ni)
  `AXL_COVER(c_mnt_refused, wb_one_i && !mnt_ok_o, clk_i, rst_ni)
  `AXL_COVER(c_dem_last, dem_last, clk_i, rst_ni)
  `AXL_COVER(c_mnt_last, mnt_last, clk_i, rst_ni)

endmodule
