// -----------------------------------------------------------------------------------------------
// fakeram7_2048x39 -- behavioral model of the ASAP7 platform macro of that name
//         (single-port RAM, 2048 words of 39 bits), for simulation of the
//         technology-mapped RAM wrappers and of the netlist.
// Function : at a rising clk with ce_in high: we_in high writes wd_in at addr_in (no write
//            mask); we_in low reads addr_in into rd_out. Outside a read rd_out is undefined
//            (driven to X), so users must not rely on it holding. Initial contents are random
//            outside Verilator (Verilator randomizes them with --x-initial unique).
// Latency  : read data one cycle after the read.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
module fakeram7_2048x39 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [10:0]  addr_in,
  input  logic [38:0]  wd_in,
  output logic [38:0]  rd_out
);

  localparam int unsigned Words = 2048;

  logic [38:0] mem[Words];

`ifndef VERILATOR
  initial begin : random_init
    for (int unsigned i = 0; i < Words; i++) begin
      for (int unsigned b = 0; b < 39; b++) begin
        mem[i][b] = 1'($urandom);
      end
    end
  end
`endif

  always @(posedge clk) begin : access
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
