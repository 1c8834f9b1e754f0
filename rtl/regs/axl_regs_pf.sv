// -----------------------------------------------------------------------------------------------
// axl_regs_pf -- stream prefetcher registers of the register block (core clock domain).
// Function : PF_MSHR_RESERVE (0x084: free MSHRs a bank keeps from prefetches) and PF_BOUNDARY
//            (0x094: stop boundary of the streams, 4 KiB << field, field 0 to 9). Byte-strobed
//            writes; a write that would set PF_BOUNDARY above 9 (2 MiB) is refused (refuse_o,
//            the register block answers PSLVERR and nothing is written).
// Latency  : a write takes effect at the next edge; rdata_o and refuse_o are combinational from
//            the selects, the write data and the registers.
// Handshake: none; wr_en_i is a one-cycle strobe of an accepted write to the selected register.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_regs_pf
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // access: selects, write data and strobes, write strobe, refusal, read data
  input  logic                      sel_reserve_i,
  input  logic                      sel_boundary_i,
  input  logic [AXL_APB_DATA_W-1:0] wdata_i,
  input  logic [AXL_APB_STRB_W-1:0] strb_i,
  input  logic                      wr_en_i,
  output logic                      refuse_o,
  output logic [AXL_APB_DATA_W-1:0] rdata_o,
  // configuration of the banks and the prefetcher
  output logic [AXL_MSHR_IDX_W:0]   pf_reserve_o,
  output logic [AXL_PF_BOUND_W-1:0] pf_boundary_o
);

  localparam int unsigned DataW = AXL_APB_DATA_W;
  localparam int unsigned StrbW = AXL_APB_STRB_W;
  localparam int unsigned ResW = AXL_MSHR_IDX_W + 1;
  localparam int unsigned BoundW = AXL_PF_BOUND_W;
  // Reset values: one free MSHR a bank keeps from prefetches (the prefetch figure and the miss
  // bandwidth with prefetching both hold with it, Stream prefetcher chapter); 4 KiB boundary
  localparam logic [ResW-1:0] ReserveRst = ResW'(AXL_PF_RESERVE_RST);
  localparam logic [BoundW-1:0] BoundaryRst = '0;
  localparam logic [BoundW-1:0] BoundaryMax = BoundW'(AXL_PF_BOUND_MAX);

  `AXL_ELAB_CHECK(gen_chk_mshr, (Cfg.num_mshr >= 2) && (Cfg.num_mshr <= AXL_MAX_MSHR),
                  "axl_regs_pf: MSHR count out of range")
  `AXL_ELAB_CHECK(gen_chk_w, (ResW <= 8) && (BoundW <= 8), "axl_regs_pf: fields beyond byte 0")

  logic [ResW-1:0]   reserve_q;
  logic [BoundW-1:0] boundary_q;
  logic [DataW-1:0]  wmask;      // byte strobes as a bit mask
  logic [DataW-1:0]  old;        // the selected register's read value
  logic [DataW-1:0]  merged;     // that value with the write applied

  always_comb begin : strobe_mask
    for (int i = 0; i < StrbW; i++) begin
      wmask[8*i+:8] = {8{strb_i[i]}};
    end
  end

  always_comb begin : read_data
    old = '0;
    if (sel_reserve_i) begin
      old = DataW'(reserve_q);
    end else if (sel_boundary_i) begin
      old = DataW'(boundary_q);
    end
  end

  assign merged   = (old & ~wmask) | (wdata_i & wmask);
  assign rdata_o  = old;
  assign refuse_o = sel_boundary_i && (merged > DataW'(BoundaryMax));

  always_ff @(posedge clk_i or negedge rst_ni) begin : regs
    if (!rst_ni) begin
      reserve_q  <= ReserveRst;
      boundary_q <= BoundaryRst;
    end else if (wr_en_i) begin
      if (sel_reserve_i) begin
        reserve_q <= merged[ResW-1:0];
      end
      if (sel_boundary_i && !refuse_o) begin
        boundary_q <= merged[BoundW-1:0];
      end
    end
  end

  assign pf_reserve_o  = reserve_q;
  assign pf_boundary_o = boundary_q;

  `AXL_ASSERT(a_sel_onehot, !(sel_reserve_i && sel_boundary_i), clk_i, rst_ni)
  `AXL_ASSERT(a_boundary_range, boundary_q <= BoundaryMax, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_wr_known, wr_en_i, clk_i, rst_ni)

endmodule
