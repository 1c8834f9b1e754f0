// -----------------------------------------------------------------------------------------------
// axl_axi_if -- AXI4 (with AWATOP and WUSER) signal bundle for testbench agents and checkers.
// Function : one AXI4 port between a testbench component and the design. Used for the
//            subordinate ports of the cache (UW = 5: AxUSER = {hint, partition}) and for its
//            manager ports (UW = 3: AxUSER = partition; WUSER = poison of the beat).
// Timing   : no logic; agents sample at the rising edge of clk and drive a short skew after it.
// Handshakes: AXI4 valid/ready on AW, W, B, AR and R.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps
interface axl_axi_if #(
  parameter int DW  = 128,  // data width
  parameter int IDW = 6,    // ID width
  parameter int UW  = 5     // AxUSER width
) (
  input logic clk,   // port clock
  input logic rst_n  // port reset, active low
);
  // write address channel
  logic              awvalid;
  logic              awready;
  logic [IDW-1:0]    awid;
  logic [39:0]       awaddr;
  logic [7:0]        awlen;
  logic [2:0]        awsize;
  logic [1:0]        awburst;
  logic              awlock;
  logic [3:0]        awcache;
  logic [2:0]        awprot;
  logic [3:0]        awqos;
  logic [UW-1:0]     awuser;
  logic [5:0]        awatop;
  // write data channel
  logic              wvalid;
  logic              wready;
  logic [DW-1:0]     wdata;
  logic [DW/8-1:0]   wstrb;
  logic              wlast;
  logic [0:0]        wuser;
  // write response channel
  logic              bvalid;
  logic              bready;
  logic [IDW-1:0]    bid;
  logic [1:0]        bresp;
  // read address channel
  logic              arvalid;
  logic              arready;
  logic [IDW-1:0]    arid;
  logic [39:0]       araddr;
  logic [7:0]        arlen;
  logic [2:0]        arsize;
  logic [1:0]        arburst;
  logic              arlock;
  logic [3:0]        arcache;
  logic [2:0]        arprot;
  logic [3:0]        arqos;
  logic [UW-1:0]     aruser;
  // read data channel
  logic              rvalid;
  logic              rready;
  logic [IDW-1:0]    rid;
  logic [DW-1:0]     rdata;
  logic [1:0]        rresp;
  logic              rlast;
endinterface
