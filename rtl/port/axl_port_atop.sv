// -----------------------------------------------------------------------------------------------
// axl_port_atop -- AWATOP decode and shape check of an atomic write burst.
// Function : from the AW payload: whether it is an atomic (AWATOP[5:4] not zero), whether it
//            returns the original value on R (AtomicLoad, AtomicSwap, AtomicCompare), whether
//            its shape is legal (AMBA AXI Protocol Specification, atomic transactions: outbound
//            data of 1, 2, 4 or 8 bytes for Store, Load and Swap, 2, 4, 8 or 16 bytes here for
//            Compare; address aligned to the total size, for Compare to half of it; no more
//            beats than the size needs, so more than one beat only at the full bus width; INCR,
//            except a Compare of more than one beat addressed to its upper half: WRAP; AWLOCK
//            low), the operand size (log2 bytes; half the outbound data for Compare) and the
//            number of R beats minus one (AWLEN+1 for Load and Swap, half of them for Compare,
//            at least one, also for an illegal shape; reserved encodings return no R).
// Latency  : combinational.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_port_atop
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  // AW payload of the burst
  input  axl_ax_t                  ax_i,
  // decode
  output logic                     atomic_o,   // AWATOP names an atomic operation
  output logic                     returns_o,  // Load, Swap, Compare: R beats with the AWID
  output logic                     legal_o,    // performed; else SLVERR without access
  output logic [AXL_SIZE_W-1:0]    opsize_o,   // operand size, log2 bytes (legal shapes)
  output logic [AXL_LEN_W-1:0]     rlen_o      // R beats minus one
);

  localparam int unsigned BusSize = $clog2(Cfg.port_data_w / 8);  // AxSIZE of a full beat
  localparam int unsigned TotalW = AXL_SIZE_W + 1;  // log2 of the outbound bytes, 0 to 8
  localparam int unsigned MaxOpLog2 = 3;  // operands of 1 to 8 bytes (the bank's ALU)
  localparam int unsigned AlignW = 4;  // address bits that an alignment check reads

  `AXL_ELAB_CHECK(g_chk_bus, (BusSize == 3) || (BusSize == 4),
                  "axl_port_atop: port data width 64 or 128")
  `AXL_ELAB_CHECK(g_chk_align, (1 << AlignW) >= 2 * (1 << MaxOpLog2),
                  "axl_port_atop: alignment check narrower than a Compare's outbound data")

  logic [AXL_ATOP_TYPE_W-1:0] kind;
  logic                       is_swap;
  logic                       is_cmp;
  logic                       enc_ok;       // a defined AWATOP encoding
  logic                       one_beat;
  logic                       two_beats;    // two full-width beats (Compare only)
  logic [TotalW-1:0]          total_log2;   // log2 of the outbound data bytes
  logic [AXL_SIZE_W-1:0]      op_log2;
  logic [AlignW-1:0]          low_addr;
  logic [AlignW-1:0]          op_mask;      // address bits below the operand size
  logic [AlignW-1:0]          total_mask;   // address bits below the outbound size
  logic                       op_aligned;
  logic                       total_aligned;
  logic                       shape_ok;
  logic                       burst_ok;

  assign kind    = axl_atop_type(ax_i.atop);
  assign is_swap = (ax_i.atop == AXL_ATOP_SWAP);
  assign is_cmp  = (ax_i.atop == AXL_ATOP_CMP);
  // AWATOP[5:4] = 11 defines only Swap (AWATOP[3:0] = 0000) and Compare (0001).
  assign enc_ok  = (kind == AXL_ATOP_STORE) || (kind == AXL_ATOP_LOAD) || is_swap || is_cmp;

  assign atomic_o  = (kind != AXL_ATOP_NONE);
  assign returns_o = (kind == AXL_ATOP_LOAD) || is_swap || is_cmp;

  assign one_beat   = (ax_i.len == '0);
  assign two_beats  = (ax_i.len == AXL_LEN_W'(1)) && (ax_i.size == AXL_SIZE_W'(BusSize));
  assign total_log2 = TotalW'(ax_i.size) + TotalW'(two_beats);
  // Compare carries two values of half the outbound size each.
  assign op_log2    = is_cmp ? AXL_SIZE_W'(total_log2 - 1'b1) : ax_i.size;

  always_comb begin : shape
    if (is_cmp) begin
      shape_ok = (one_beat || two_beats) && (total_log2 >= TotalW'(1)) &&
                 (total_log2 <= TotalW'(MaxOpLog2 + 1));
    end else begin
      shape_ok = one_beat && (ax_i.size <= AXL_SIZE_W'(MaxOpLog2));
    end
  end

  assign low_addr      = ax_i.addr[AlignW-1:0];
  assign op_mask       = AlignW'((1 << op_log2) - 1);
  assign total_mask    = AlignW'((1 << total_log2) - 1);
  assign op_aligned    = ((low_addr & op_mask) == '0);
  assign total_aligned = ((low_addr & total_mask) == '0);

  // A two-beat Compare from its upper half wraps (the compare value is sent first); every
  // other legal atomic is INCR.
  assign burst_ok = (two_beats && !total_aligned) ? (ax_i.burst == AXL_BURST_WRAP) :
                                                    (ax_i.burst == AXL_BURST_INCR);

  // An atomic is never an exclusive access.
  assign legal_o  = atomic_o && enc_ok && shape_ok && op_aligned && burst_ok && !ax_i.lock;
  assign opsize_o = op_log2;
  // Compare returns half its beats: AWLEN 1 gives one beat, AWLEN 2 one, AWLEN 3 two.
  assign rlen_o   = !is_cmp ? ax_i.len : (ax_i.len == '0) ? '0 : ((ax_i.len - 1'b1) >> 1);

  // The check reads only the low address bits and the atomic fields of the payload.
  logic unused_ax;
  assign unused_ax = ^{ax_i.id, ax_i.addr[AXL_PA_W-1:AlignW], ax_i.cache, ax_i.prot, ax_i.qos,
                       ax_i.user};

endmodule
