// -----------------------------------------------------------------------------------------------
// axl_apb_if -- APB4 signal bundle for the register port of the cache.
// Function : one APB4 requester-to-completer link in its own clock domain (pclk, presetn).
// Timing   : no logic; the agent samples at the rising edge of pclk and drives a short skew
//            after it.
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
endinterface
