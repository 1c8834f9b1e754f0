// -----------------------------------------------------------------------------------------------
// axl_port_excl_rule -- exclusive access check of an AR or AW payload.
// Function : an access with AxLOCK set is treated as exclusive only within the AMBA AXI4 rules
//            for exclusive accesses (AMBA AXI Protocol Specification, exclusive accesses: the
//            total bytes, (AxLEN+1) x 2^AxSIZE, a power of two up to 128; the address aligned to
//            the total; at most 16 beats) and only when it lies in one 64-byte line. Any other
//            access with AxLOCK set (one that breaks the rules, or a 128-byte one) is performed
//            as a normal access and answered OKAY. FIXED bursts are answered SLVERR elsewhere
//            and are never exclusive.
// Latency  : combinational.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_port_excl_rule
  import axl_pkg::*;
(
  // address channel payload
  input  axl_ax_t               ax_i,
  // decode
  output logic                  excl_o    // exclusive within the rules and one line
);

  localparam int unsigned MaxBeats = 16;  // exclusive burst length limit
  localparam int unsigned TotalW = AXL_SIZE_W + 2;  // log2 of (AxLEN+1) x 2^AxSIZE, 0 to 11
  localparam int unsigned BeatsLog2W = 3;  // log2 of 1 to 16 beats

  `AXL_ELAB_CHECK(g_chk_line, AXL_OFFSET_W < (1 << TotalW),
                  "axl_port_excl_rule: total size field narrower than a line offset")

  logic                  len_pow2;    // AxLEN+1 is 1, 2, 4, 8 or 16
  logic [BeatsLog2W-1:0] beats_log2;
  logic [TotalW-1:0]     total_log2;
  logic                  aligned;
  logic                  burst_ok;

  assign len_pow2 = ((ax_i.len & (ax_i.len + 1'b1)) == '0) && (ax_i.len < AXL_LEN_W'(MaxBeats));

  always_comb begin : beats_of_len
    case (ax_i.len)
      AXL_LEN_W'(1):  beats_log2 = BeatsLog2W'(1);
      AXL_LEN_W'(3):  beats_log2 = BeatsLog2W'(2);
      AXL_LEN_W'(7):  beats_log2 = BeatsLog2W'(3);
      AXL_LEN_W'(15): beats_log2 = BeatsLog2W'(4);
      default:        beats_log2 = '0;
    endcase
  end

  assign total_log2 = TotalW'(ax_i.size) + TotalW'(beats_log2);
  assign aligned    = ((ax_i.addr[AXL_OFFSET_W-1:0] &
                        AXL_OFFSET_W'((1 << total_log2) - 1)) == '0);
  assign burst_ok   = (ax_i.burst == AXL_BURST_INCR) || (ax_i.burst == AXL_BURST_WRAP);
  assign excl_o     = ax_i.lock && len_pow2 && burst_ok && aligned &&
                      (total_log2 <= TotalW'(AXL_OFFSET_W));

  // The check reads only the shape fields of the payload.
  logic unused_ax;
  assign unused_ax = ^{ax_i.id, ax_i.addr[AXL_PA_W-1:AXL_OFFSET_W], ax_i.cache, ax_i.prot,
                       ax_i.qos, ax_i.user, ax_i.atop};

endmodule
