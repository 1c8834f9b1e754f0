// -----------------------------------------------------------------------------------------------
// axl_dv_util -- pure helper functions shared by the agents, the DRAM model and the reference
// model (included into the DV package; no state).
// Function : axl_dv_init_byte: content of never-written DRAM, a fixed hash of the byte address.
//            axl_dv_beat_addr: AXI address of a beat of a FIXED, INCR or WRAP burst.
//            axl_dv_lanes    : byte lanes of a beat on a data bus of a given width.
//            axl_dv_skew     : the drive skew after a sampling clock edge.
//            axl_dv_line_bank, axl_dv_line_set, axl_dv_line_at: the address map of the
//            specification (Address map; Registers chapter, HASH_MASK0 and HASH_MASK1): bank and
//            set of a line address under given hash masks, line address of (bank, set, tag).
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

// Bank of a line address: its low bank_bits bits XOR the parities of the masked bits above them.
function automatic int unsigned axl_dv_line_bank(bit [33:0] la, int unsigned bank_bits,
                                                 bit [31:0] mask0, bit [31:0] mask1);
  bit [31:0] upper;
  bit [ 1:0] h;
  if (bank_bits == 0) return 0;
  upper = 32'(la >> bank_bits);  // LA[bank_bits+31:bank_bits], bits above 33 are zero
  h[0]  = ^(mask0 & upper);
  h[1]  = ^(mask1 & upper);
  return int'((la ^ 34'(h)) & ((34'd1 << bank_bits) - 34'd1));
endfunction

// Set of a line address within its bank
function automatic int unsigned axl_dv_line_set(bit [33:0] la, int unsigned bank_bits,
                                                int unsigned set_bits);
  return int'((la >> bank_bits) & ((34'd1 << set_bits) - 34'd1));
endfunction

// Line address of tag `tag` in set `set` of bank `bk`: LA[33:bank_bits] = {tag, set}
function automatic bit [33:0] axl_dv_line_at(int unsigned bk, int unsigned set, int unsigned tag,
                                             int unsigned bank_bits, int unsigned set_bits,
                                             bit [31:0] mask0, bit [31:0] mask1);
  bit [33:0] upper;
  bit [31:0] u;
  bit [ 1:0] h;
  upper = (34'(tag) << set_bits) | 34'(set);
  if (bank_bits == 0) return upper;
  u    = upper[31:0];
  h[0] = ^(mask0 & u);
  h[1] = ^(mask1 & u);
  return (upper << bank_bits) | ((34'(bk) ^ 34'(h)) & ((34'd1 << bank_bits) - 34'd1));
endfunction
