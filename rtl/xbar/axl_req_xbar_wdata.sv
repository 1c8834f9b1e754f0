// -----------------------------------------------------------------------------------------------
// axl_req_xbar_wdata -- write-data path of the request crossbar.
// Function : for every write or atomic a bank's arbiter grants (issue_wr_i with the port, the
//            port's write line buffer slot and the landing slot), reads the port's buffer and
//            moves the line to the bank: the read request is registered per port (at most one
//            bank takes a line of a port in a cycle, see axl_req_xbar), the line comes out of
//            the port's RAM a cycle later and is selected for the bank by a registered one-hot
//            port vector.
// Latency  : grant in cycle G; buffer read (port_wlb_rd_valid_o) in G+1; line on the bank's
//            write-data link (bank_wdata_valid_o) in G+2, AXL_WDATA_LAG cycles after the
//            command.
// Handshake: none: the bank has reserved the landing slot (crossbar credit) and the port's
//            buffer holds the line until it is read.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_req_xbar_wdata
  import axl_pkg::*;
#(
  parameter int unsigned NumPorts = 4,
  parameter int unsigned NumBanks = 4,
  localparam int unsigned PortIdxW = axl_w(NumPorts)
) (
  input  logic clk_i,
  input  logic rst_ni,
  // grants of the bank arbiters that carry a line (cycle G)
  input  logic       [NumBanks-1:0]                     issue_wr_i,
  input  logic       [NumBanks-1:0][PortIdxW-1:0]       issue_port_i,
  input  logic       [NumBanks-1:0][AXL_WLB_IDX_W-1:0]  issue_wslot_i,
  input  logic       [NumBanks-1:0][AXL_LAND_IDX_W-1:0] issue_land_i,
  // write line buffer read ports of the front ends (G+1) and their lines (G+2)
  output logic       [NumPorts-1:0]                     port_wlb_rd_valid_o,
  output logic       [NumPorts-1:0][AXL_WLB_IDX_W-1:0]  port_wlb_rd_slot_o,
  input  axl_wline_t [NumPorts-1:0]                     port_wlb_rdata_i,
  // write-data links to the banks (G+2)
  output logic       [NumBanks-1:0]                     bank_wdata_valid_o,
  output logic       [NumBanks-1:0][AXL_LAND_IDX_W-1:0] bank_wdata_land_o,
  output axl_wline_t [NumBanks-1:0]                     bank_wdata_o
);

  localparam int unsigned LineW = $bits(axl_wline_t);

  `AXL_ELAB_CHECK(g_chk_lag, AXL_WDATA_LAG == 2,
                  "axl_req_xbar_wdata: the pipeline below gives a lag of two cycles")

  logic [NumPorts-1:0][NumBanks-1:0]      take;        // bank b takes a line of port p (G)
  logic [NumPorts-1:0]                    rd_valid_d;
  logic [NumPorts-1:0][AXL_WLB_IDX_W-1:0] rd_slot_d;
  logic [NumPorts-1:0]                    rd_valid_q;
  logic [NumPorts-1:0][AXL_WLB_IDX_W-1:0] rd_slot_q;
  // per bank: line in flight, in G+1 (stage 1) and G+2 (stage 2)
  // The port of a line in flight is held one-hot: the line selection at G+2 is then an AND-OR
  // of the ports' RAM outputs, a few gates a bit instead of a multiplexer tree over the port
  // index on each of the line's 576 bits.
  logic [NumBanks-1:0]                     v1_q;
  logic [NumBanks-1:0][NumPorts-1:0]       port1_q;
  logic [NumBanks-1:0][AXL_LAND_IDX_W-1:0] land1_q;
  logic [NumBanks-1:0]                     v2_q;
  logic [NumBanks-1:0][NumPorts-1:0]       port2_q;
  logic [NumBanks-1:0][AXL_LAND_IDX_W-1:0] land2_q;

  // ---------------------------------------------------------------------------------------------
  // Buffer read requests, one per port (the grant rule keeps them one-hot per port)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : read_request
    for (int p = 0; p < int'(NumPorts); p++) begin
      rd_valid_d[p] = 1'b0;
      rd_slot_d[p]  = '0;
      for (int b = 0; b < int'(NumBanks); b++) begin
        take[p][b]    = issue_wr_i[b] && (issue_port_i[b] == PortIdxW'(p));
        rd_valid_d[p] = rd_valid_d[p] || take[p][b];
        rd_slot_d[p]  = rd_slot_d[p] | ({AXL_WLB_IDX_W{take[p][b]}} & issue_wslot_i[b]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      rd_valid_q <= '0;
      v1_q       <= '0;
      v2_q       <= '0;
    end else begin
      rd_valid_q <= rd_valid_d;
      v1_q       <= issue_wr_i;
      v2_q       <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    for (int p = 0; p < int'(NumPorts); p++) begin
      if (rd_valid_d[p]) begin
        rd_slot_q[p] <= rd_slot_d[p];
      end
    end
    for (int b = 0; b < int'(NumBanks); b++) begin
      if (issue_wr_i[b]) begin
        for (int p = 0; p < int'(NumPorts); p++) begin
          port1_q[b][p] <= take[p][b];
        end
        land1_q[b] <= issue_land_i[b];
      end
      if (v1_q[b]) begin
        port2_q[b] <= port1_q[b];
        land2_q[b] <= land1_q[b];
      end
    end
  end

  assign port_wlb_rd_valid_o = rd_valid_q;
  assign port_wlb_rd_slot_o  = rd_slot_q;

  // ---------------------------------------------------------------------------------------------
  // Line to each bank: the RAM output of the registered port
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    always_comb begin : line_select
      logic [LineW-1:0] line;
      line = '0;
      for (int p = 0; p < int'(NumPorts); p++) begin
        line = line | ({LineW{port2_q[b][p]}} & port_wlb_rdata_i[p]);
      end
      bank_wdata_o[b] = axl_wline_t'(line);
    end
  end

  assign bank_wdata_valid_o = v2_q;
  assign bank_wdata_land_o  = land2_q;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_chk_port
    `AXL_ASSERT_ONEHOT0(a_one_bank_per_port, take[p], clk_i, rst_ni)
  end
  for (genvar b = 0; b < NumBanks; b++) begin : gen_chk_bank
    `AXL_ASSERT(a_port_legal, issue_wr_i[b] |-> (int'(issue_port_i[b]) < int'(NumPorts)), clk_i,
                rst_ni)
    `AXL_ASSERT(a_line_port_onehot, v2_q[b] |-> $onehot(port2_q[b]), clk_i, rst_ni)
  end
  `AXL_ASSERT_KNOWN(a_valid_known, {rd_valid_q, v2_q}, clk_i, rst_ni)

endmodule
