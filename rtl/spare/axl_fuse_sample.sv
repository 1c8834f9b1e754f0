// -----------------------------------------------------------------------------------------------
// axl_fuse_sample -- one-time sample of the bank fuses after the core reset release.
// Function : fuse_valid_i and fuse_bank_dis_i may be asynchronous: each bit passes a two-flop
//            synchronizer. A counter runs from the core reset release; in the cycle in which it
//            reaches AXL_FUSE_SAMPLE_CYC - 1 the synchronized values are written into the
//            sampled registers (the mask as all zero when the valid flag is 0: an unprogrammed
//            fuse block disables no bank) and sampled_o rises. The registers change again only
//            at the next core reset. The fuse controller keeps the ports stable over the
//            sampling window (Integration chapter, Fuse interface), so the parallel
//            synchronizers cannot capture a mix of old and new bits.
// Latency  : sampled_o rises AXL_FUSE_SAMPLE_CYC cycles after rst_ni rises.
// Handshake: none (quasi-static levels).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_fuse_sample
  import axl_pkg::*;
#(
  parameter int unsigned NPB = 5  // physical banks
) (
  input  logic clk_i,   // core clock
  input  logic rst_ni,  // core reset, active low, synchronized
  // fuse ports (asynchronous, quasi-static)
  input  logic           fuse_valid_i,
  input  logic [NPB-1:0] fuse_bank_dis_i,
  // sampled values, static after sampled_o rises
  output logic           sampled_o,
  output logic           fuse_valid_o,
  output logic [NPB-1:0] dis_o
);

  localparam int unsigned CntW = 3;

  `AXL_ELAB_CHECK(g_chk_npb, (NPB >= 1) && (NPB <= AXL_MAX_PBANKS), "axl_fuse_sample: banks")
  `AXL_ELAB_CHECK(g_chk_cyc, (AXL_FUSE_SAMPLE_CYC >= 3) && (AXL_FUSE_SAMPLE_CYC < (1 << CntW)),
                  "axl_fuse_sample: the sample must follow the synchronizers")

  logic           valid_sync;  // synchronized fuse_valid_i
  logic [NPB-1:0] dis_sync;    // synchronized fuse_bank_dis_i

  axl_sync #(
    .Stages  (2),
    .ResetVal(1'b0)
  ) u_sync_valid (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (fuse_valid_i),
    .q_o   (valid_sync)
  );

  for (genvar p = 0; p < NPB; p++) begin : gen_sync_dis
    axl_sync #(
      .Stages  (2),
      .ResetVal(1'b0)
    ) u_sync_dis (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (fuse_bank_dis_i[p]),
      .q_o   (dis_sync[p])
    );
  end

  // Control and sampled state (reset)
  logic [CntW-1:0] cnt_q;
  logic [CntW-1:0] cnt_d;
  logic            sampled_q;
  logic            fuse_valid_q;
  logic [NPB-1:0]  dis_q;
  logic            sample;     // the sampling cycle

  assign sample = !sampled_q && (cnt_q == CntW'(AXL_FUSE_SAMPLE_CYC - 1));

  always_comb begin : cnt_next
    cnt_d = cnt_q;
    if (!sampled_q) begin
      cnt_d = cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : sample_regs
    if (!rst_ni) begin
      cnt_q        <= '0;
      sampled_q    <= 1'b0;
      fuse_valid_q <= 1'b0;
      dis_q        <= '0;
    end else begin
      cnt_q <= cnt_d;
      if (sample) begin
        sampled_q    <= 1'b1;
        fuse_valid_q <= valid_sync;
        dis_q        <= valid_sync ? dis_sync : '0;
      end
    end
  end

  assign sampled_o    = sampled_q;
  assign fuse_valid_o = fuse_valid_q;
  assign dis_o        = dis_q;

  // Static after the sample.
  `AXL_ASSERT(a_static, sampled_q |=> sampled_q && $stable(fuse_valid_q) && $stable(dis_q), clk_i,
              rst_ni)
  `AXL_ASSERT(a_one_sample, sample |-> !sampled_q, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_known, {sampled_q, fuse_valid_q, dis_q}, clk_i, rst_ni)

endmodule
