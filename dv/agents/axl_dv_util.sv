// -----------------------------------------------------------------------------------------------
// axl_dv_util -- pure helper functions shared by the agents, the DRAM model and the reference
// model (included into the DV package; no state).
// Function : axl_dv_init_byte: content of never-written DRAM, a fixed hash of the byte address.
//            axl_dv_beat_addr: AXI address of a beat of a FIXED, INCR or WRAP burst.
//            axl_dv_lanes    : byte lanes of a beat on a data bus of a given width.
//            axl_dv_skew     : the drive skew after a sampling clock edge.
// Timing   : testbench components sample at the rising edge and drive axl_dv_skew after it, so
//            the design always sees stable inputs at its next edge.
// -----------------------------------------------------------------------------------------------

// Burst encodings (AXI4)
localparam bit [1:0] AXL_DV_FIXED = 2'b00;
localparam bit [1:0] AXL_DV_INCR = 2'b01;
localparam bit [1:0] AXL_DV_WRAP = 2'b10;

// Response encodings (AXI4)
localparam bit [1:0] AXL_DV_OKAY = 2'b00;
localparam bit [1:0] AXL_DV_EXOKAY = 2'b01;
localparam bit [1:0] AXL_DV_SLVERR = 2'b10;
localparam bit [1:0] AXL_DV_DECERR = 2'b11;

// Content of a DRAM byte that was never written: a 64-bit mixing hash of its address.
function automatic bit [7:0] axl_dv_init_byte(bit [39:0] a);
  bit [63:0] x;
  x = {24'h0, a} ^ 64'h9E37_79B9_7F4A_7C15;
  x = x ^ (x >> 29);
  x = x * 64'hBF58_476D_1CE4_E5B9;
  x = x ^ (x >> 32);
  x = x * 64'h94D0_49BB_1331_11EB;
  x = x ^ (x >> 29);
  return x[7:0];
endfunction

// Address of beat 'beat' (0 = first) of a burst. INCR: the first beat keeps the unaligned
// start, later beats are size-aligned. WRAP: aligned beats wrap at the container of
// (len+1) << size bytes. FIXED: every beat at the start address.
function automatic bit [39:0] axl_dv_beat_addr(bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                                               bit [1:0] burst, int beat);
  bit [39:0] nbytes;
  bit [39:0] aligned;
  bit [39:0] total;
  bit [39:0] base;
  bit [39:0] a;
  nbytes  = 40'd1 << size;
  aligned = addr & ~(nbytes - 40'd1);
  case (burst)
    AXL_DV_FIXED: return addr;
    AXL_DV_WRAP: begin
      total = nbytes * ({32'd0, len} + 40'd1);
      base  = (addr / total) * total;
      a     = aligned + nbytes * 40'(beat);
      a     = base + ((a - base) % total);
      return a;
    end
    default: begin
      if (beat == 0) return addr;
      return aligned + nbytes * 40'(beat);
    end
  endcase
endfunction

// Byte lanes used by a beat at address 'a' of a burst of the given size on a dw-bit bus:
// from the lane of 'a' to the last lane of the size-aligned container.
function automatic bit [15:0] axl_dv_lanes(bit [39:0] a, bit [2:0] size, int dw);
  int nb;
  int lo;
  int hi;
  bit [39:0] aligned;
  bit [15:0] m;
  nb      = dw / 8;
  aligned = a & ~((40'd1 << size) - 40'd1);
  lo      = int'(a % 40'(nb));
  hi      = int'(aligned % 40'(nb)) + (1 << size) - 1;
  if (hi >= nb) hi = nb - 1;
  m = '0;
  for (int i = lo; i <= hi; i++) m[i] = 1'b1;
  return m;
endfunction

// Drive skew after a sampling edge (used by every driver of the environment).
task automatic axl_dv_skew();
  #100ps;
endtask
