// -----------------------------------------------------------------------------------------------
// axl_port_apdec -- scratchpad aperture decode of a requester address.
// Function : the aperture is [sp_base, sp_base + capacity), the base aligned to the capacity.
//            Scratchpad ways are taken from the top way down; with k open ways the window is the
//            first k x (capacity / ways) bytes of the aperture. For an offset o in the window,
//            L = o >> 6 gives bank L[b-1:0], set L[b+s-1:b] (equal to the line address bits,
//            since the base is aligned) and way (ways-1) - (L >> (b+s)), without the hash.
//            decerr_o: in the aperture but outside the window (with no open way: the whole
//            aperture). scratch_o: in the window. With fewer banks in use (bank sparing,
//            degraded operation) C is the capacity of the banks in use and b is less by
//            bank_drop_i (Bank sparing chapter); the bank array moves the set field into place.
// Latency  : combinational.
// Handshake: none; sp_base and sp_ways are quasi-static configuration.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_port_apdec
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  // address and configuration
  input  logic [AXL_PA_W-1:0]       addr_i,
  input  logic [AXL_PA_W-1:0]       sp_base_i,
  input  logic [AXL_WAY_CNT_W-1:0]  sp_ways_i,
  input  logic [AXL_BANK_DROP_W-1:0] bank_drop_i,  // bank-index bits not in use
  // decode
  output logic                      decerr_o,
  output logic                      scratch_o,
  output logic [AXL_BANK_IDX_W-1:0] sp_bank_o,
  output logic [AXL_WAY_IDX_W-1:0]  sp_way_o
);

  localparam int unsigned BankBits = axl_bank_bits(Cfg);
  localparam int unsigned SetBits = axl_set_bits(Cfg);
  localparam int unsigned WayBits = axl_log2(Cfg.num_ways);
  localparam int unsigned WayLsb = AXL_OFFSET_W + BankBits + SetBits;
  localparam int unsigned CapBits = WayLsb + WayBits;  // log2 of the capacity

  `AXL_ELAB_CHECK(g_chk_ways, WayBits >= 1, "axl_port_apdec: at least two ways needed")
  `AXL_ELAB_CHECK(g_chk_cap, CapBits < AXL_PA_W, "axl_port_apdec: capacity too large")

  logic               in_aperture;
  logic [WayBits-1:0] way_from_base;   // way slot of the window counted from the base
  logic [WayBits-1:0] way_from_top;    // (ways-1) - way_from_base
  logic [AXL_PA_W-1:0] cap_mask;       // address bits above the capacity in use
  logic [AXL_BANK_DROP_W-1:0] drop;    // bank bits not in use (0 at full capacity)

  assign drop          = bank_drop_i;
  assign cap_mask      = ~((AXL_PA_W'(1) << (CapBits - int'(drop))) - AXL_PA_W'(1));
  assign in_aperture   = ((addr_i & cap_mask) == (sp_base_i & cap_mask));
  assign way_from_base = WayBits'(addr_i >> (WayLsb - int'(drop)));
  assign scratch_o     = in_aperture && (AXL_WAY_CNT_W'(way_from_base) < sp_ways_i);
  assign decerr_o      = in_aperture && !scratch_o;
  assign way_from_top  = ~way_from_base;
  assign sp_way_o      = AXL_WAY_IDX_W'(way_from_top);

  if (BankBits > 0) begin : g_bank
    assign sp_bank_o = AXL_BANK_IDX_W'(addr_i[AXL_OFFSET_W+:BankBits])
                     & AXL_BANK_IDX_W'((1 << (BankBits - int'(bank_drop_i))) - 1);
  end else begin : g_one_bank
    assign sp_bank_o = '0;
  end

  // The low base bits are zero by alignment and are not compared; the byte offset and the set
  // bits of the address do not take part in the decode.
  logic unused_bits;
  assign unused_bits = ^{sp_base_i, addr_i};

endmodule
