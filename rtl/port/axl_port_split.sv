// -----------------------------------------------------------------------------------------------
// axl_port_split -- splits an AXI INCR or WRAP burst into line items.
// Function : given the address of the first beat of a line item and the beats left in the
//            burst, gives the beats of this item (those in the same 64-byte line), whether it
//            ends the burst, the wrap mask that steps beat offsets inside the line, and the
//            address of the first beat of the next item. A WRAP burst whose container (beats
//            times bytes) fits in a line is one item; a larger container is walked line by line
//            and wraps to the container base, so its first line may be visited twice. FIXED
//            bursts are not split (the front end answers them without access).
// Latency  : combinational.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_port_split
  import axl_pkg::*;
(
  // line item to split
  input  logic [AXL_PA_W-1:0]     addr_i,       // address of the first beat of this item
  input  logic [AXL_LEN_W:0]      left_i,       // beats left in the burst, 1 to 256
  input  logic [AXL_SIZE_W-1:0]   size_i,       // log2 bytes a beat
  input  axl_burst_e              burst_i,
  input  logic [AXL_LEN_W-1:0]    len_i,        // AxLEN of the burst
  // result
  output logic [AXL_OFFSET_W:0]   nbeats_o,     // beats of this item, 1 to 64
  output logic                    last_o,       // this item ends the burst
  output logic [AXL_OFFSET_W-1:0] wmask_o,      // wrap mask of beat offsets inside the line
  output logic [AXL_PA_W-1:0]     next_addr_o   // first beat of the next item
);

  localparam int unsigned CntW = AXL_OFFSET_W + 1;  // 0 to 64 beats a line
  localparam int unsigned MaxSizeLog2 = (1 << AXL_SIZE_W) - 1;  // AxSIZE 7: 128 bytes a beat
  localparam int unsigned ContW = AXL_LEN_W + 1 + MaxSizeLog2;  // container bytes to 256 x 128
  localparam int unsigned WrapLoW = 8;  // WRAP containers are 256 bytes max
  localparam logic [CntW-1:0] LineBytes = CntW'(AXL_LINE_BYTES);
  localparam logic [ContW-1:0] LineBytesC = ContW'(AXL_LINE_BYTES);

  `AXL_ELAB_CHECK(g_chk_line, (1 << AXL_OFFSET_W) == AXL_LINE_BYTES,
                  "axl_port_split: line offset width does not match the line size")
  `AXL_ELAB_CHECK(g_chk_wrap, (1 << WrapLoW) >= AXL_LINE_BYTES,
                  "axl_port_split: WRAP container field narrower than a line")

  logic [AXL_OFFSET_W-1:0] off;
  logic [CntW-1:0]         to_line_end;   // beats from this beat to the end of the line
  logic [ContW-1:0]        cont_bytes;    // WRAP container size in bytes
  logic                    wrap_small;    // WRAP container inside one line: one item
  logic                    wrap_big;
  logic [AXL_PA_W-1:0]     line_base;
  logic [WrapLoW-1:0]      cmask;
  logic [WrapLoW-1:0]      next_lo;

  assign off        = addr_i[AXL_OFFSET_W-1:0];
  assign to_line_end = (LineBytes >> size_i) - CntW'(off >> size_i);
  assign cont_bytes = ContW'({1'b0, len_i} + 1'b1) << size_i;
  assign wrap_small = (burst_i == AXL_BURST_WRAP) && (cont_bytes <= LineBytesC);
  assign wrap_big   = (burst_i == AXL_BURST_WRAP) && !wrap_small;

  always_comb begin : beats_of_item
    if (wrap_small) begin
      nbeats_o = CntW'(left_i);
    end else if ({2'b00, to_line_end} < left_i) begin
      nbeats_o = to_line_end;
    end else begin
      nbeats_o = CntW'(left_i);
    end
  end

  assign last_o  = ({2'b00, nbeats_o} == left_i);
  assign wmask_o = wrap_small ? AXL_OFFSET_W'(cont_bytes - 1'b1) : '1;

  // Next line: INCR steps one line; a large WRAP container wraps to its base.
  assign line_base = {addr_i[AXL_PA_W-1:AXL_OFFSET_W], {AXL_OFFSET_W{1'b0}}};
  assign cmask     = WrapLoW'(cont_bytes - 1'b1);
  assign next_lo   = (line_base[WrapLoW-1:0] & ~cmask) |
                     ((line_base[WrapLoW-1:0] + WrapLoW'(AXL_LINE_BYTES)) & cmask);

  always_comb begin : next_item
    if (wrap_big) begin
      next_addr_o = {line_base[AXL_PA_W-1:WrapLoW], next_lo};
    end else begin
      next_addr_o = line_base + AXL_PA_W'(AXL_LINE_BYTES);
    end
  end

endmodule
