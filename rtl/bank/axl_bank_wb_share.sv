// -----------------------------------------------------------------------------------------------
// axl_bank_wb_share -- share of the eviction entries between demand and maintenance (S2).
// Function : demand and prefetch operations (the demand class) and maintenance operations take
//            eviction entries at S2. A class wants one while an operation of it is parked for
//            one, and for HoldCycles after it leaves its queue. The last entry left, while the
//            other class wants one, goes to the class whose turn it is; a take gives the turn
//            to the other class, so each takes it at most once between two takes of the other.
//            Within the demand class entries go in age order: the S2 operation takes one only
//            if one is left for each older demand operation that waits for one (parked, or on
//            its way from the replay queue); a prefetch only while no demand operation wants
//            one. wake_o wakes the parked operations when an entry is left that a refused one
//            may take without a release: the class holding the turn stops wanting, or a demand
//            operation that others left entries to takes none and does not park again.
// Latency  : grants combinational from the counts and the registered turn and holds; the turn
//            changes at the edge after a take; wake_o in the first cycle without the want, or
//            the cycle after the S2 decision of the demand operation that gave up its claim.
// Handshake: none; a take (dem_take_i, mnt_take_i) only with its grant (asserted).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_wb_share
  import axl_pkg::*;
  import axl_bank_pkg::*;
#(
  parameter int unsigned HoldCycles = 3,  // S0 to S2 after the parked operation leaves its queue
  parameter int unsigned CntW = AXL_WB_TRK_IDX_W + 1  // width of the entry counts
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  // eviction entries left for the S2 operation after the older operations in S3 and S4
  input  logic [CntW-1:0] wb_left_i,
  // parked operations that wait for an eviction entry (registered in their queues)
  input  logic            dem_wait_i,
  input  logic            mnt_wait_i,
  // demand order: demand operations older than the S2 one that wait for an entry; the S2
  // operation is a prefetch (younger than every demand operation); it left the replay queue
  // waiting for an entry (a claim the younger ones left entries to), and it parks for one again
  input  logic [CntW-1:0] dem_older_i,
  input  logic            dem_pf_i,
  input  logic            dem_claim_i,
  input  logic            dem_park_i,
  // the S2 operation takes an eviction entry (demand class or maintenance)
  input  logic            dem_take_i,
  input  logic            mnt_take_i,
  // an eviction entry may be taken by the S2 operation of each class
  output logic            dem_ok_o,
  output logic            mnt_ok_o,
  // wake-up of the operations parked for an eviction entry (with the entry releases)
  output logic            wake_o
);

  `AXL_ELAB_CHECK(g_chk_hold, HoldCycles >= 2, "axl_bank_wb_share: hold shorter than S0 to S2")
  `AXL_ELAB_CHECK(g_chk_cnt, CntW >= 2, "axl_bank_wb_share: count width below two entries")

  axl_wb_turn_e          turn_q;
  axl_wb_turn_e          turn_d;
  logic [HoldCycles-1:0] dem_hold_q;
  logic [HoldCycles-1:0] mnt_hold_q;
  logic                  dem_want;
  logic                  mnt_want;
  logic                  dem_want_q;
  logic                  mnt_want_q;
  logic                  wb_one;
  logic                  wb_two;
  logic                  mnt_res;    // maintenance holds the turn of the last entry
  logic [CntW-1:0]       dem_free;   // entries the demand class may take
  logic                  gone_q;     // a demand claim ended without a take, an entry left
  logic                  gone_d;

  assign wb_one = (wb_left_i >= CntW'(1));
  assign wb_two = (wb_left_i >= CntW'(2));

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

  // ---------------------------------------------------------------------------------------------
  // Grants and the turn
  // ---------------------------------------------------------------------------------------------
  // The demand class may take every entry left but the one maintenance holds the turn of. Of
  // those, the S2 operation leaves one to each older demand operation that waits: a younger
  // miss, new or woken first, never takes the entry an older one was refused or parked for.
  assign mnt_res  = mnt_want && (turn_q == AXL_WB_TURN_MNT);
  assign dem_free = (mnt_res && wb_one) ? (wb_left_i - CntW'(1)) : wb_left_i;
  assign dem_ok_o = (dem_free > dem_older_i) && !(dem_pf_i && dem_want);
  assign mnt_ok_o = wb_one && (wb_two || !dem_want || (turn_q == AXL_WB_TURN_MNT));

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
  // Wake-up without a release
  // ---------------------------------------------------------------------------------------------
  // A class refused the last entry waits for a release; if the class that had the entry's turn
  // no longer wants it (its operation found other work, or none), no release may come for it
  // (one eviction entry, all free), so its end wakes the parked operations instead. Likewise a
  // younger demand operation refused for an older one's claim: if the older one reaches S2 and
  // neither takes an entry nor parks for one (a hazard, another resource, a clean victim), the
  // entries left to it wake the parked operations the cycle after.
  assign gone_d = dem_claim_i && !dem_take_i && !dem_park_i && (dem_free != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : gone_reg
    if (!rst_ni) begin
      gone_q <= 1'b0;
    end else begin
      gone_q <= gone_d;
    end
  end

  assign wake_o = (wb_one && ((dem_want_q && !dem_want) || (mnt_want_q && !mnt_want))) || gone_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_take_one, !(dem_take_i && mnt_take_i), clk_i, rst_ni)
  `AXL_ASSERT(a_dem_take_ok, dem_take_i |-> dem_ok_o, clk_i, rst_ni)
  `AXL_ASSERT(a_mnt_take_ok, mnt_take_i |-> mnt_ok_o, clk_i, rst_ni)
  // a demand take leaves an entry to every older demand operation that waits for one
  `AXL_ASSERT(a_dem_take_order, dem_take_i |-> wb_left_i > dem_older_i, clk_i, rst_ni)
  `AXL_ASSERT(a_claim_not_pf, dem_claim_i |-> !dem_pf_i, clk_i, rst_ni)
  `AXL_ASSERT(a_park_claim, dem_park_i |-> !dem_take_i, clk_i, rst_ni)

  // The share: the last entry taken while the other class wants one (a contended grant), by
  // one class, at most once between two takes of the other class.
  logic [1:0] dem_run_q;  // contended grants to demand since maintenance last took an entry
  logic [1:0] mnt_run_q;  // ... to maintenance since demand last took one
  logic       dem_last;
  logic       mnt_last;
  assign dem_last = dem_take_i && !wb_two && mnt_want;
  assign mnt_last = mnt_take_i && !wb_two && dem_want;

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
  // a refused class sees the other one's turn; a demand operation refused for an older one
  `AXL_COVER(c_dem_turn_refused, wb_one && mnt_res && !dem_ok_o, clk_i, rst_ni)
  `AXL_COVER(c_mnt_refused, wb_one && !mnt_ok_o, clk_i, rst_ni)
  `AXL_COVER(c_dem_order_refused, (dem_free != '0) && !dem_ok_o && !dem_pf_i, clk_i, rst_ni)
  `AXL_COVER(c_claim_gone, gone_d, clk_i, rst_ni)
  `AXL_COVER(c_dem_last, dem_last, clk_i, rst_ni)
  `AXL_COVER(c_mnt_last, mnt_last, clk_i, rst_ni)

endmodule
