// -----------------------------------------------------------------------------------------------
// axl_bank_land -- landing buffer of the bank: the lines of its demand writes and atomics.
// Function : Slots slots, each the line (512 data bits, in an axl_ram_1r1w) and its
//            byte mask (flops) of one write or atomic, from the request crossbar's write-data
//            link until the operation is done with it. S2 reads the byte mask of its slot and
//            starts the data read; S3 gets the line (zero for an operation without a line). A
//            slot is freed by free_i and returned to the crossbar as a registered pulse.
// Latency  : the mask is combinational from the slot; data one cycle after s2_valid_i; a line
//            written in cycle t can be read from cycle t+1 on (the crossbar sends it two
//            cycles after its command, before the command can reach S2).
// Handshake: the crossbar writes only a slot it holds as free and the bank frees only a slot
//            that holds a line (checked); land_free_o is a credit return.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_bank_land
  import axl_pkg::*;
#(
  parameter int unsigned Slots = AXL_LAND_SLOTS  // axl_land_slots() of the configuration
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // write-data link from the request crossbar
  input  logic                        wr_valid_i,
  input  logic [AXL_LAND_IDX_W-1:0]   wr_slot_i,
  input  axl_wline_t                  wr_line_i,
  // S2: byte mask of the S2 operation's slot, and the data read for S3
  input  logic                        s2_valid_i,     // S2 holds a write or atomic
  input  logic [AXL_LAND_IDX_W-1:0]   s2_slot_i,
  output logic [AXL_LINE_BYTES-1:0]   s2_mask_o,
  // S3: the line of the S3 operation
  input  logic                        s3_valid_i,     // S3 holds a write or atomic
  input  logic [AXL_LAND_IDX_W-1:0]   s3_slot_i,
  output axl_wline_t                  s3_line_o,
  // free: the operation is done with its line
  input  logic                        free_i,
  input  logic [AXL_LAND_IDX_W-1:0]   free_slot_i,
  output logic                        land_free_o,
  output logic [AXL_LAND_IDX_W-1:0]   land_free_idx_o
);

  localparam int unsigned SlotW = $clog2(Slots);

  `AXL_ELAB_CHECK(g_chk_slots, (Slots >= 2) && (Slots <= (1 << AXL_LAND_IDX_W)),
                  "axl_bank_land: slot count out of range of its index")

  logic [Slots-1:0]                           valid_q;
  logic [Slots-1:0]                           valid_d;
  logic [Slots-1:0][AXL_LINE_BYTES-1:0]       mask_q;
  logic [AXL_LINE_W-1:0]                      rdata;
  logic                                       free_q;
  logic [AXL_LAND_IDX_W-1:0]                  free_idx_q;
  logic [AXL_LINE_BYTES-1:0]                  s3_mask_q;    // byte mask of the S3 operation
  logic [SlotW-1:0]                           wr_idx;
  logic [SlotW-1:0]                           s2_idx;
  logic [SlotW-1:0]                           free_idx;

  // Slot indices within the configuration's slots (the link fields are AXL_LAND_IDX_W wide).
  assign wr_idx   = SlotW'(wr_slot_i);
  assign s2_idx   = SlotW'(s2_slot_i);
  assign free_idx = SlotW'(free_slot_i);

  // ---------------------------------------------------------------------------------------------
  // Slot state and byte masks
  // ---------------------------------------------------------------------------------------------
  always_comb begin : slot_next
    valid_d = valid_q;
    if (free_i) begin
      valid_d[free_idx] = 1'b0;
    end
    if (wr_valid_i) begin
      valid_d[wr_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q <= '0;
      free_q  <= 1'b0;
    end else begin
      valid_q <= valid_d;
      free_q  <= free_i;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    for (int s = 0; s < int'(Slots); s++) begin
      if (wr_valid_i && (wr_idx == SlotW'(s))) begin
        mask_q[s] <= wr_line_i.mask;
      end
    end
    if (free_i) begin
      free_idx_q <= free_slot_i;
    end
    // The S3 operation is the S2 operation of the previous cycle: its mask moves with it.
    if (s2_valid_i) begin
      s3_mask_q <= mask_q[s2_idx];
    end
  end

  assign s2_mask_o       = mask_q[s2_idx];
  assign land_free_o     = free_q;
  assign land_free_idx_o = free_idx_q;

  // ---------------------------------------------------------------------------------------------
  // Line data
  // ---------------------------------------------------------------------------------------------
  // S3 takes the word in the cycle after the S2 read, so the RAM needs no hold register.
  axl_ram_1r1w #(
    .Width      (AXL_LINE_W),
    .Depth      (Slots),
    .Hold       (1'b0),
    .FlopMaxBits(AXL_BANK_FLOP_MAX_BITS)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (s2_valid_i),
    .raddr_i(s2_idx),
    .rdata_o(rdata),
    .we_i   (wr_valid_i),
    .wbe_i  (1'b1),
    .waddr_i(wr_idx),
    .wdata_i(wr_line_i.data)
  );

  // An operation without a line sees zeros, as a read's write line was before.
  assign s3_line_o = s3_valid_i ? '{data: rdata, mask: s3_mask_q} : '0;

  `AXL_ASSERT(a_wr_slot_range, wr_valid_i |-> (32'(wr_slot_i) < Slots), clk_i, rst_ni)
  `AXL_ASSERT(a_s2_slot_range, s2_valid_i |-> (32'(s2_slot_i) < Slots), clk_i, rst_ni)
  `AXL_ASSERT(a_s3_slot_range, s3_valid_i |-> (32'(s3_slot_i) < Slots), clk_i, rst_ni)
  `AXL_ASSERT(a_free_slot_range, free_i |-> (32'(free_slot_i) < Slots), clk_i, rst_ni)
  `AXL_ASSERT(a_wr_free_slot, wr_valid_i |-> !valid_q[wr_idx], clk_i, rst_ni)
  `AXL_ASSERT(a_s2_landed, s2_valid_i |-> valid_q[s2_idx], clk_i, rst_ni)
  `AXL_ASSERT(a_s3_landed, s3_valid_i |-> valid_q[SlotW'(s3_slot_i)], clk_i, rst_ni)
  `AXL_ASSERT(a_free_held, free_i |-> valid_q[free_idx], clk_i, rst_ni)
  `AXL_ASSERT(a_no_wr_free_same, (wr_valid_i && free_i) |-> (wr_slot_i != free_slot_i), clk_i,
              rst_ni)
  `AXL_ASSERT_KNOWN(a_free_known, land_free_o, clk_i, rst_ni)

endmodule
