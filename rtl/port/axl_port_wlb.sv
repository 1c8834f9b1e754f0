// -----------------------------------------------------------------------------------------------
// axl_port_wlb -- write line buffer of the port front end.
// Function : AXL_WLB_SLOTS slots of one gathered line each (512 data bits and the 64-bit byte
//            mask, in one word of an axl_ram_1r1w). alloc_i takes the lowest free slot
//            (alloc_slot_o) when a line completes; the line is written from the gather
//            registers in the next cycle (wr_i). The request crossbar reads a slot through
//            rd_valid_i / rd_slot_i after it has granted the slot's command; the read frees the
//            slot at the next edge.
// Latency  : rdata_o one cycle after rd_valid_i (RAM output), valid in that cycle only (the
//            crossbar sends it to the bank then; no hold register). A freed slot can be
//            allocated the cycle after its read.
// Handshake: alloc_i only while avail_o; wr_i the cycle after alloc_i, at the slot it gave;
//            rd_valid_i only for an allocated, written slot (checked).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_port_wlb
  import axl_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // slot allocation at a line's last beat
  output logic                       avail_o,
  input  logic                       alloc_i,
  output logic [AXL_WLB_IDX_W-1:0]   alloc_slot_o,
  // line write, the cycle after the allocation
  input  logic                       wr_i,
  input  logic [AXL_WLB_IDX_W-1:0]   wr_slot_i,
  input  axl_wline_t                 wr_line_i,
  // read port of the request crossbar's write-data path
  input  logic                       rd_valid_i,
  input  logic [AXL_WLB_IDX_W-1:0]   rd_slot_i,
  output axl_wline_t                 rdata_o
);

  localparam int unsigned Slots = AXL_WLB_SLOTS;
  localparam int unsigned LineW = $bits(axl_wline_t);

  `AXL_ELAB_CHECK(g_chk_slots, (1 << AXL_WLB_IDX_W) == Slots,
                  "axl_port_wlb: slot index width does not match the slot count")

  logic [Slots-1:0] free_q;    // slot holds no line
  logic [Slots-1:0] free_d;
  logic [Slots-1:0] written_q; // slot's line is in the RAM (for the read check)
  logic [Slots-1:0] written_d;
  logic [Slots-1:0] alloc_oh;
  logic [Slots-1:0] rd_oh;
  logic [Slots-1:0] wr_oh;

  axl_prio_enc #(
    .N(Slots)
  ) u_free_enc (
    .req_i  (free_q),
    .idx_o  (alloc_slot_o),
    .valid_o(avail_o)
  );

  always_comb begin : slot_decode
    for (int s = 0; s < int'(Slots); s++) begin
      alloc_oh[s] = alloc_i && (alloc_slot_o == AXL_WLB_IDX_W'(s));
      rd_oh[s]    = rd_valid_i && (rd_slot_i == AXL_WLB_IDX_W'(s));
      wr_oh[s]    = wr_i && (wr_slot_i == AXL_WLB_IDX_W'(s));
    end
  end

  // A slot read by the crossbar is free from the next cycle: the RAM has delivered the line at
  // that edge, so a write into the slot in any later cycle cannot disturb it.
  assign free_d    = (free_q & ~alloc_oh) | rd_oh;
  assign written_d = (written_q | wr_oh) & ~rd_oh;

  always_ff @(posedge clk_i or negedge rst_ni) begin : slot_regs
    if (!rst_ni) begin
      free_q    <= '1;
      written_q <= '0;
    end else begin
      free_q    <= free_d;
      written_q <= written_d;
    end
  end

  axl_ram_1r1w #(
    .Width(LineW),
    .Depth(Slots),
    .Hold (1'b0)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (rd_valid_i),
    .raddr_i(rd_slot_i),
    .rdata_o(rdata_o),
    .we_i   (wr_i),
    .wbe_i  (1'b1),
    .waddr_i(wr_slot_i),
    .wdata_i(wr_line_i)
  );

  `AXL_ASSERT(a_alloc_avail, alloc_i |-> avail_o, clk_i, rst_ni)
  `AXL_ASSERT(a_wr_after_alloc, wr_i |-> !free_q[wr_slot_i] && !written_q[wr_slot_i], clk_i, rst_ni)
  `AXL_ASSERT(a_alloc_then_wr, alloc_i |=> wr_i, clk_i, rst_ni)
  `AXL_ASSERT(a_rd_written, rd_valid_i |-> written_q[rd_slot_i] && !free_q[rd_slot_i], clk_i,
              rst_ni)
  `AXL_ASSERT(a_no_rd_wr_same, (rd_valid_i && wr_i) |-> (rd_slot_i != wr_slot_i), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_rd_known, rd_valid_i, clk_i, rst_ni)

endmodule
