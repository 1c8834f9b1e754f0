// -----------------------------------------------------------------------------------------------
// axl_plru -- tree pseudo-LRU state of every set of a bank, with victim choice under a way mask.
// Function : Ways-1 tree bits per set (heap order: node n has children 2n+1 and 2n+2; a bit of
//            0 points the victim search left, 1 right) in a 1R1W RAM with a column per bit. The
//            read port reads the bits of one set (S1 of the bank pipeline). The update port
//            marks one way most recently used by writing only the nodes on its path, each
//            pointing away from it, under the column enables (S3), so no read is needed. The
//            initialization walk clears one set a cycle. The victim logic walks the tree from
//            the bits read, turning away from any subtree with no allowed way, so the victim is
//            always an allowed way when one exists.
// Latency  : read one cycle (the bits valid only in the cycle after the read, S2, which takes
//            them); update written at the clock edge (a read of its set in the same cycle
//            returns the old bits); victim_o is combinational from the bits and allowed_i.
// Handshake: none; one read and one update or initialization write per cycle.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_plru
  import axl_pkg::*;
#(
  parameter int unsigned Ways = 16,
  parameter int unsigned Sets = 256
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // read port (S1): bits of rd_set_i registered for the victim choice
  input  logic                    rd_en_i,
  input  logic [axl_w(Sets)-1:0]  rd_set_i,
  // victim choice on the registered bits (S2)
  input  logic [Ways-1:0]         allowed_i,
  output logic [axl_w(Ways)-1:0]  victim_o,
  // update port (S3): way upd_way_i of set upd_set_i becomes most recently used
  input  logic                    upd_en_i,
  input  logic [axl_w(Sets)-1:0]  upd_set_i,
  input  logic [axl_w(Ways)-1:0]  upd_way_i,
  // initialization walk: set init_set_i cleared
  input  logic                    init_we_i,
  input  logic [axl_w(Sets)-1:0]  init_set_i
);

  localparam int unsigned Levels = axl_log2(Ways);
  localparam int unsigned Nodes = 2 * Ways - 1;
  localparam int unsigned WayW = axl_w(Ways);

  `AXL_ELAB_CHECK(g_chk_ways, (Ways >= 2) && ((Ways & (Ways - 1)) == 0),
                  "axl_plru: Ways must be a power of two of at least 2")

  logic [Ways-2:0] upd_bits;
  logic [Ways-2:0] upd_mask;
  logic [Ways-2:0] bits;
  logic [Nodes-1:0] any_allowed;

  // New bits of the updated set: every node on the way's path points away from it; the other
  // nodes keep their bits (not written).
  always_comb begin : update_bits
    int unsigned node;
    logic        dir;
    upd_bits = '0;
    upd_mask = '0;
    node = 0;
    for (int unsigned l = 0; l < Levels; l++) begin
      dir = upd_way_i[Levels-1-l];
      upd_bits[node] = ~dir;
      upd_mask[node] = 1'b1;
      node = 2 * node + 1 + int'(dir);
    end
  end

  // The state RAM: a column per tree bit. The initialization walk writes every bit of its set
  // zero; nothing else is in S3 meanwhile.
  axl_ram_1r1w #(
    .Width      (Ways - 1),
    .Depth      (Sets),
    .ColW       (1),
    .Hold       (1'b0),
    .FlopMaxBits(AXL_BANK_FLOP_MAX_BITS)
  ) u_state (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (rd_en_i),
    .raddr_i(rd_set_i),
    .rdata_o(bits),
    .we_i   (init_we_i || upd_en_i),
    .wbe_i  (init_we_i ? '1 : upd_mask),
    .waddr_i(init_we_i ? init_set_i : upd_set_i),
    .wdata_i(init_we_i ? '0 : upd_bits)
  );

  // Subtree has an allowed way, leaves at heap index Ways-1+w.
  always_comb begin : subtree_allowed
    any_allowed = '0;
    for (int w = 0; w < int'(Ways); w++) begin
      any_allowed[int'(Ways)-1+w] = allowed_i[w];
    end
    for (int n = int'(Ways) - 2; n >= 0; n--) begin
      any_allowed[n] = any_allowed[2*n+1] | any_allowed[2*n+2];
    end
  end

  always_comb begin : victim_walk
    int unsigned node;
    int unsigned left;
    int unsigned right;
    node = 0;
    for (int unsigned l = 0; l < Levels; l++) begin
      left  = 2 * node + 1;
      right = 2 * node + 2;
      if (bits[node]) begin
        node = any_allowed[right] ? right : left;
      end else begin
        node = any_allowed[left] ? left : right;
      end
    end
    victim_o = WayW'(node - (Ways - 1));
  end

  // The walk never enters a subtree without an allowed way once the root has one.
  `AXL_ASSERT(a_init_alone, init_we_i |-> !upd_en_i, clk_i, rst_ni)
  `AXL_ASSERT(a_victim_allowed, (allowed_i != '0) |-> allowed_i[victim_o], clk_i, rst_ni)

endmodule
