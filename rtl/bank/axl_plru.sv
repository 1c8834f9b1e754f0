// -----------------------------------------------------------------------------------------------
// axl_plru -- tree pseudo-LRU state of every set of a bank, with victim choice under a way mask.
// Function : Ways-1 tree bits per set in flops (heap order: node n has children 2n+1 and 2n+2;
//            a bit of 0 points the victim search left, 1 right). The read port registers the
//            bits of one set (S1 of the bank pipeline). The update port marks one way most
//            recently used by pointing every node on its path away from it (S3). The victim
//            logic walks the tree from the registered bits, turning away from any subtree with
//            no allowed way, so the victim is always an allowed way when one exists.
// Latency  : read one cycle (bits_o registered); update written at the clock edge; victim_o is
//            combinational from the registered bits and allowed_i.
// Handshake: none; one read and one update per cycle.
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
  input  logic [axl_w(Ways)-1:0]  upd_way_i
);

  localparam int unsigned Levels = axl_log2(Ways);
  localparam int unsigned Nodes = 2 * Ways - 1;
  localparam int unsigned WayW = axl_w(Ways);

  `AXL_ELAB_CHECK(g_chk_ways, (Ways >= 2) && ((Ways & (Ways - 1)) == 0),
                  "axl_plru: Ways must be a power of two of at least 2")

  logic [Ways-2:0] state_q [Sets];
  logic [Ways-2:0] upd_bits;
  logic [Ways-2:0] bits_q;
  logic [Nodes-1:0] any_allowed;

  // New bits of the updated set: every node on the way's path points away from it.
  always_comb begin : update_bits
    int unsigned node;
    logic        dir;
    upd_bits = state_q[upd_set_i];
    node = 0;
    for (int unsigned l = 0; l < Levels; l++) begin
      dir = upd_way_i[Levels-1-l];
      upd_bits[node] = ~dir;
      node = 2 * node + 1 + int'(dir);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_regs
    if (!rst_ni) begin
      for (int s = 0; s < int'(Sets); s++) begin
        state_q[s] <= '0;
      end
    end else if (upd_en_i) begin
      state_q[upd_set_i] <= upd_bits;
    end
  end

  always_ff @(posedge clk_i) begin : read_reg
    if (rd_en_i) begin
      bits_q <= state_q[rd_set_i];
    end
  end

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
      if (bits_q[node]) begin
        node = any_allowed[right] ? right : left;
      end else begin
        node = any_allowed[left] ? left : right;
      end
    end
    victim_o = WayW'(node - (Ways - 1));
  end

  // The walk never enters a subtree without an allowed way once the root has one.
  `AXL_ASSERT(a_victim_allowed, (allowed_i != '0) |-> allowed_i[victim_o], clk_i, rst_ni)

endmodule
