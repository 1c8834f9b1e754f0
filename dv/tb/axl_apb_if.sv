// -----------------------------------------------------------------------------------------------
// axl_apb_if -- APB4 signal bundle for the register port of the cache.
// Function : one APB4 requester-to-completer link in its own clock domain (pclk, presetn).
// Timing   : the agent samples at the rising edge of pclk and drives a short skew after it;
//            rst_edges counts the rising edges of pclk since presetn last rose (held at 0 in
//            reset, saturating at 3), for the requester's rule on leaving reset.
// Handshakes: APB4 setup (psel) then access (penable) until pready.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps
interface axl_apb_if (
  input logic pclk,    // APB clock
  input logic presetn  // APB reset, active low
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  int unsigned rst_edges;
  always @(posedge pclk or negedge presetn) begin
    if (presetn !== 1'b1) rst_edges <= 0;
    else if (rst_edges < 3) rst_edges <= rst_edges + 1;
  end
endinterface
