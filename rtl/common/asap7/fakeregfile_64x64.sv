// -----------------------------------------------------------------------------------------------
// fakeregfile_64x64 -- behavioral model of the ASAP7 platform macro of that name
//         (one-read one-write register file, 64 words of 64 bits), for simulation of
//         the technology-mapped RAM wrappers and of the netlist.
// Function : at a rising wclk with wen_in high, the bits of wdata_in whose wmask_in bit is set
//            are written at waddr_in. At a rising rclk with ren_in high, raddr_in is read into
//            rdata_out; a read of the word written at the same edge returns the old word.
//            Outside a read rdata_out is undefined (driven to X). Initial contents are random
//            outside Verilator (Verilator randomizes them with --x-initial unique).
// Latency  : read data one cycle after the read.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
module fakeregfile_64x64 (
  input  logic         rclk,
  input  logic         wclk,
  input  logic         ren_in,
  input  logic [5:0]   raddr_in,
  output logic [63:0]  rdata_out,
  input  logic         wen_in,
  input  logic [5:0]   waddr_in,
  input  logic [63:0]  wdata_in,
  input  logic [63:0]  wmask_in
);

  localparam int unsigned Words = 64;

  logic [63:0] mem[Words];

`ifndef VERILATOR
  initial begin : random_init
    for (int unsigned i = 0; i < Words; i++) begin
      for (int unsigned b = 0; b < 64; b++) begin
        mem[i][b] = 1'($urandom);
      end
    end
  end
`endif

  always @(posedge wclk) begin : write_port
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin : read_port
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
