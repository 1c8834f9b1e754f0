// -----------------------------------------------------------------------------------------------
// axl_bank_init -- tag initialization walk of a bank after reset.
// Function : the tag array is not reset, so after reset the walk writes every set with invalid
//            entries carrying valid check bits, one set a cycle; done_o then rises and stays.
//            The bank issues nothing while done_o is low, so the walk owns the tag write port.
// Latency  : Sets cycles after reset release.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_init
  import axl_pkg::*;
#(
  parameter int unsigned Sets = 256
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // tag write of the walk
  output logic                   we_o,
  output logic [axl_w(Sets)-1:0] set_o,
  // walk finished
  output logic                   done_o
);

  localparam int unsigned SetW = axl_w(Sets);
  localparam logic [SetW-1:0] LastSet = SetW'(Sets - 1);

  logic [SetW-1:0] set_q;
  logic [SetW-1:0] set_d;
  logic            done_q;
  logic            done_d;

  always_comb begin : walk_next
    set_d  = set_q;
    done_d = done_q;
    if (!done_q) begin
      set_d = set_q + 1'b1;
      if (set_q == LastSet) begin
        done_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : walk_regs
    if (!rst_ni) begin
      set_q  <= '0;
      done_q <= 1'b0;
    end else begin
      set_q  <= set_d;
      done_q <= done_d;
    end
  end

  assign we_o   = !done_q;
  assign set_o  = set_q;
  assign done_o = done_q;

  `AXL_ASSERT(a_done_stays, done_q |=> done_q, clk_i, rst_ni)

endmodule
