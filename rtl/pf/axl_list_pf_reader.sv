// -----------------------------------------------------------------------------------------------
// axl_list_pf_reader -- list reader of a list context (replay).
// Function : takes the match window's next list line, issues its read to the internal
//            requester (tag: the ring half) and a prefetch of the list line after it, and
//            passes the read data halves to the window. A half has at most one read in flight;
//            the reads outstanding at a start are marked stale and their data is dropped, so a
//            new run never receives the lines of an earlier one. Reports a read answered with
//            an error.
// Latency  : a line request is taken into the read request register in its cycle; read data
//            goes to the window in the cycle it arrives (the window registers it).
// Handshake: rd_valid_o/rd_ready_i with the requester (valid and payload held until ready);
//            lpf_valid_o/lpf_ready_i toward the issue path (held until ready); read data always
//            accepted.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_list_pf_reader
  import axl_pkg::*;
  import axl_list_pf_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // control
  input  logic                       start_i,        // a new run: outstanding reads go stale
  input  logic [AXL_LA_W-1:0]        base_i,         // play list base, line address
  input  logic [AXL_LPF_LEN_W-1:0]   len_i,
  // next list line of the window
  input  logic                       line_req_i,
  input  logic [AXL_LPF_LEN_W-1:0]   line_idx_i,
  output logic                       line_take_o,
  // read request to the internal requester
  output logic                       rd_valid_o,
  output logic [AXL_LA_W-1:0]        rd_la_o,
  output logic                       rd_half_o,      // ring half: the tag
  input  logic                       rd_ready_i,
  // prefetch of the next list line
  output logic                       lpf_valid_o,
  output logic [AXL_LA_W-1:0]        lpf_la_o,
  input  logic                       lpf_ready_i,
  // read data from the requester (always accepted)
  input  logic                       rdata_valid_i,
  input  logic                       rdata_half_i,   // ring half of the tag
  input  logic                       rdata_line_half_i,
  input  axl_resp_e                  rdata_resp_i,
  input  logic [AXL_HALF_W-1:0]      rdata_i,
  // to the window
  output logic                       fill_valid_o,
  output logic                       fill_ring_half_o,
  output logic                       fill_line_half_o,
  output logic [AXL_HALF_W-1:0]      fill_data_o,
  // error (pulse) and reads in flight
  output logic                       rd_err_o,
  output logic                       busy_o
);

  localparam int unsigned LenW = AXL_LPF_LEN_W;

  logic             rd_valid_q;
  logic [AXL_LA_W-1:0] rd_la_q;
  logic             rd_half_q;
  logic             lpf_valid_q;
  logic [AXL_LA_W-1:0] lpf_la_q;
  logic [1:0]       out_q;      // a read of the half is in flight (request sent or queued)
  logic [1:0]       got_q;      // its first data half has arrived
  logic [1:0]       stale_q;    // issued before the last start: its data is dropped
  logic             line_half;  // ring half of the offered line
  logic             next_ok;    // a line after it exists

  assign line_half   = line_idx_i[0];
  assign next_ok     = (line_idx_i + LenW'(1) < len_i) && (line_idx_i != '1);
  // A line is taken when the half has no read in flight and the request register is free; the
  // list-line prefetch is skipped when its register is still occupied.
  assign line_take_o = line_req_i && !out_q[line_half] && (!rd_valid_q || rd_ready_i);

  logic data_last;  // the second data half of the tag's read arrives
  assign data_last = rdata_valid_i && got_q[rdata_half_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      lpf_valid_q <= 1'b0;
      out_q       <= '0;
      got_q       <= '0;
      stale_q     <= '0;
    end else begin
      if (line_take_o) begin
        rd_valid_q <= 1'b1;
      end else if (rd_ready_i) begin
        rd_valid_q <= 1'b0;
      end
      if (line_take_o && next_ok && (!lpf_valid_q || lpf_ready_i)) begin
        lpf_valid_q <= 1'b1;
      end else if (lpf_ready_i) begin
        lpf_valid_q <= 1'b0;
      end
      for (int k = 0; k < 2; k++) begin
        if (rdata_valid_i && (rdata_half_i == 1'(k))) begin
          got_q[k] <= !got_q[k];
          if (got_q[k]) begin
            out_q[k]   <= 1'b0;
            stale_q[k] <= 1'b0;
          end
        end
        if (line_take_o && (line_half == 1'(k))) begin
          out_q[k] <= 1'b1;
        end
        if (start_i && out_q[k] && !(data_last && (rdata_half_i == 1'(k)))) begin
          stale_q[k] <= 1'b1;
        end
      end
      // A request still in its register at a start is stale as well; it is sent all the same
      // (the half counts as in flight until its data returns).
    end
  end

  always_ff @(posedge clk_i) begin : req_regs
    if (line_take_o) begin
      rd_la_q   <= base_i + AXL_LA_W'(line_idx_i);
      rd_half_q <= line_half;
    end
    if (line_take_o && next_ok && (!lpf_valid_q || lpf_ready_i)) begin
      lpf_la_q <= base_i + AXL_LA_W'(line_idx_i) + AXL_LA_W'(1);
    end
  end

  assign rd_valid_o  = rd_valid_q;
  assign rd_la_o     = rd_la_q;
  assign rd_half_o   = rd_half_q;
  assign lpf_valid_o = lpf_valid_q;
  assign lpf_la_o    = lpf_la_q;

  assign fill_valid_o     = rdata_valid_i && !stale_q[rdata_half_i];
  assign fill_ring_half_o = rdata_half_i;
  assign fill_line_half_o = rdata_line_half_i;
  assign fill_data_o      = rdata_i;
  assign rd_err_o         = rdata_valid_i && !stale_q[rdata_half_i] &&
                            axl_resp_is_err(rdata_resp_i);
  assign busy_o           = |out_q;

  `AXL_ASSERT(a_data_expected, rdata_valid_i |-> out_q[rdata_half_i], clk_i, rst_ni)
  `AXL_ASSERT(a_req_stable, rd_valid_q && !rd_ready_i |=> rd_valid_q && $stable(rd_la_q), clk_i,
              rst_ni)
  `AXL_ASSERT(a_lpf_stable, lpf_valid_q && !lpf_ready_i |=> lpf_valid_q && $stable(lpf_la_q),
              clk_i, rst_ni)
  `AXL_ASSERT(a_take_needs_req, line_take_o |-> line_req_i, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_rdata_known, rdata_valid_i, clk_i, rst_ni)

endmodule
