// -----------------------------------------------------------------------------------------------
// axl_bw_sum -- per-partition sum of the banks' line charges of one cycle.
// Function : every bank may charge a refill and a write-back line in the same cycle, each to
//            its own partition; for every partition the set charge bits naming it are counted
//            by a population count (at most 2 x banks), so charges of several banks to one
//            partition in one cycle are all kept.
// Latency  : combinational.
// Handshake: none (charges are never back-pressured).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bw_sum
  import axl_pkg::*;
  import axl_bw_pkg::*;
#(
  parameter int unsigned NumBanks = 4
) (
  // charges of the banks in one cycle
  input  axl_bw_charge_t [NumBanks-1:0]                    charge_i,
  // lines charged to each partition
  output logic           [AXL_MAX_PARTS-1:0][AXL_BW_CHG_W-1:0] sum_o
);

  localparam int unsigned NumChg = 2 * NumBanks;
  localparam int unsigned CntW = $clog2(NumChg + 1);

  `AXL_ELAB_CHECK(g_chk_banks, (NumBanks >= 1) && (NumBanks <= AXL_MAX_BANKS),
                  "axl_bw_sum: bank count out of range")
  `AXL_ELAB_CHECK(g_chk_w, CntW <= AXL_BW_CHG_W, "axl_bw_sum: sum field too narrow")

  for (genvar p = 0; p < AXL_MAX_PARTS; p++) begin : gen_part
    logic [NumChg-1:0] hit;  // charge bits of this partition: refills, then write-backs
    logic [CntW-1:0]   cnt;

    always_comb begin : select
      for (int b = 0; b < int'(NumBanks); b++) begin
        hit[b]            = charge_i[b].rd && (charge_i[b].rd_part == AXL_PART_W'(p));
        hit[NumBanks + b] = charge_i[b].wb && (charge_i[b].wb_part == AXL_PART_W'(p));
      end
    end

    axl_popcount #(
      .N(NumChg)
    ) u_cnt (
      .vec_i  (hit),
      .count_o(cnt)
    );

    assign sum_o[p] = AXL_BW_CHG_W'(cnt);
  end

endmodule
