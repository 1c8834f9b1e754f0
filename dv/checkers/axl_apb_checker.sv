// -----------------------------------------------------------------------------------------------
// axl_apb_checker -- APB4 protocol checker for the register port.
// Function : concurrent assertions on pclk: a setup phase (psel, !penable) is followed by an
//            access phase; penable only with psel; address, direction, write data, strobes and
//            protection stable from setup to the end of the access phase; the access phase
//            holds until pready; after a completed transfer penable falls; PSTRB low on reads;
//            no X on psel, penable, pready, and on the control payload while selected (these
//            cannot fire in Verilator's two-state simulation; the four-state check of the
//            design is the netlist test of the layout flow, make pnr).
// Reporting: every failure increments err_cnt[check] and err_total and calls $error (or only
//            prints, with 'quiet' set, for tests that plant violations on purpose).
// Ports    : named like the signals of axl_apb_if, so a bind into the interface may use .*.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps
module axl_apb_checker (
  input logic        pclk,
  input logic        presetn,
  input logic        psel,
  input logic        penable,
  input logic        pwrite,
  input logic [11:0] paddr,
  input logic [31:0] pwdata,
  input logic [3:0]  pstrb,
  input logic [2:0]  pprot,
  input logic [31:0] prdata,
  input logic        pready,
  input logic        pslverr
);
  localparam int C_SETUP_ACCESS = 0;
  localparam int C_ENABLE_SEL = 1;
  localparam int C_STABLE = 2;
  localparam int C_HOLD = 3;
  localparam int C_END = 4;
  localparam int C_RD_STRB = 5;
  localparam int C_X = 6;
  localparam int NUM_CHECKS = 7;

  int unsigned err_cnt[NUM_CHECKS];
  int unsigned err_total;
  int unsigned n_transfers;
  bit          quiet;

  initial begin
    for (int i = 0; i < NUM_CHECKS; i++) err_cnt[i] = 0;
    err_total = 0;
    quiet = 1'b0;
  end

  function automatic string check_name(int c);
    case (c)
      C_SETUP_ACCESS: return "setup phase not followed by an access phase";
      C_ENABLE_SEL: return "PENABLE without PSEL";
      C_STABLE: return "address, control or write data changed during a transfer";
      C_HOLD: return "access phase ended before PREADY";
      C_END: return "PENABLE still high after a completed transfer";
      C_RD_STRB: return "PSTRB not low on a read";
      C_X: return "X or Z on APB control";
      default: return "unknown check";
    endcase
  endfunction

  function automatic void fail(int c);
    err_cnt[c]++;
    err_total++;
    if (quiet) $display("[%0t] %m: APB check: %s", $time, check_name(c));
    else $error("%m: APB check: %s", check_name(c));
  endfunction

  a_setup_access :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !penable |=> psel && penable)
  else fail(C_SETUP_ACCESS);
  a_enable_sel :
  assert property (@(posedge pclk) disable iff (!presetn) penable |-> psel)
  else fail(C_ENABLE_SEL);
  a_stable :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !(penable && pready) |=> $stable(
    {pwrite, paddr, pwdata, pstrb, pprot}
  ))
  else fail(C_STABLE);
  a_hold :
  assert property (@(posedge pclk) disable iff (!presetn)
    psel && penable && !pready |=> psel && penable)
  else fail(C_HOLD);
  a_end :
  assert property (@(posedge pclk) disable iff (!presetn) psel && penable && pready |=> !penable)
  else fail(C_END);
  a_rd_strb :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !pwrite |-> pstrb == 4'd0)
  else fail(C_RD_STRB);
  a_x_ctrl :
  assert property (@(posedge pclk) disable iff (!presetn) !$isunknown({psel, penable}))
  else fail(C_X);
  a_x_sel :
  assert property (@(posedge pclk) disable iff (!presetn) psel |-> !$isunknown(
    {pwrite, paddr, pstrb, pprot}
  ))
  else fail(C_X);
  a_x_ready :
  assert property (@(posedge pclk) disable iff (!presetn) psel && penable |-> !$isunknown({pready}))
  else fail(C_X);
  a_x_resp :
  assert property (@(posedge pclk) disable iff (!presetn) psel && penable && pready |-> !$isunknown(
    {pslverr}
  ))
  else fail(C_X);

  always @(posedge pclk) begin
    if (presetn !== 1'b1) n_transfers = 0;
    else if (psel && penable && pready) n_transfers++;
  end
endmodule

