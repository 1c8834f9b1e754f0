// -----------------------------------------------------------------------------------------------
// axl_dv_selftest_viol -- planted protocol violations against the AXI checker.
// Function : drives one axl_axi_if by hand, step by step, each step after a reset: legal
//            sequences (W ahead of its AW, interleaved R of two IDs, an atomic with a return
//            value, FIXED bursts of 16 beats, B of two IDs in reverse order) that must raise
//            nothing, then one violation per step. Two checkers watch the bus in quiet mode: a
//            subordinate-side one with limits of 4 reads and 2 writes and a manager-side one.
//            Each step must raise exactly the expected checks.
// Timing   : own reset; done_o rises when every step has run; fails_o counts failures.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "axl_dv_selftest_ports.svh"
module axl_dv_selftest_viol (
  input  logic clk,
  output bit   done_o,
  output int   fails_o
);
  import axl_dv_selftest_pkg::*;

  localparam int NCHK = 22;
  // check indexes of axl_axi_checker
  localparam int C_AW_HOLD = 0;
  localparam int C_AW_STABLE = 1;
  localparam int C_W_HOLD = 2;
  localparam int C_W_STABLE = 3;
  localparam int C_B_HOLD = 4;
  localparam int C_B_STABLE = 5;
  localparam int C_AR_HOLD = 6;
  localparam int C_AR_STABLE = 7;
  localparam int C_R_HOLD = 8;
  localparam int C_R_STABLE = 9;
  localparam int C_AW_BURST = 12;
  localparam int C_AR_BURST = 13;
  localparam int C_WLAST = 14;
  localparam int C_RLAST = 15;
  localparam int C_RID = 16;
  localparam int C_BID = 17;
  localparam int C_RD_LIMIT = 18;
  localparam int C_WR_LIMIT = 19;
  localparam int C_ID_UNIQUE = 20;
  localparam int C_MGR_FIELDS = 21;

  logic rst_n;
  axl_axi_if #(
    .DW(128),
    .IDW(6),
    .UW(5)
  ) v_if (
    .clk(clk),
    .rst_n(rst_n)
  );

  axl_axi_checker #(
    .DW(128),
    .IDW(6),
    .UW(5),
    .MAX_RD(4),
    .MAX_WR(2)
  ) u_chk_sub (
    `AXL_AXI_CHECKER_PORTS(v_if)
  );
  axl_axi_checker #(
    .DW(128),
    .IDW(6),
    .UW(5),
    .IS_MANAGER_SIDE(1'b1)
  ) u_chk_mgr (
    `AXL_AXI_CHECKER_PORTS(v_if)
  );

  int          fails;
  int unsigned snap_sub[NCHK];
  int unsigned snap_mgr[NCHK];

  task automatic edge_skew();
    @(posedge clk);
    axl_dv_skew();
  endtask

  task automatic idle_all();
    v_if.awvalid = 1'b0;
    v_if.wvalid = 1'b0;
    v_if.bvalid = 1'b0;
    v_if.arvalid = 1'b0;
    v_if.rvalid = 1'b0;
    v_if.awready = 1'b0;
    v_if.wready = 1'b0;
    v_if.bready = 1'b0;
    v_if.arready = 1'b0;
    v_if.rready = 1'b0;
    v_if.awid = '0;
    v_if.awaddr = '0;
    v_if.awlen = '0;
    v_if.awsize = 3'd4;
    v_if.awburst = AXL_DV_INCR;
    v_if.awlock = 1'b0;
    v_if.awcache = '0;
    v_if.awprot = '0;
    v_if.awqos = '0;
    v_if.awuser = '0;
    v_if.awatop = '0;
    v_if.wdata = '0;
    v_if.wstrb = '1;
    v_if.wlast = 1'b0;
    v_if.wuser = '0;
    v_if.bid = '0;
    v_if.bresp = '0;
    v_if.arid = '0;
    v_if.araddr = '0;
    v_if.arlen = '0;
    v_if.arsize = 3'd4;
    v_if.arburst = AXL_DV_INCR;
    v_if.arlock = 1'b0;
    v_if.arcache = '0;
    v_if.arprot = '0;
    v_if.arqos = '0;
    v_if.aruser = '0;
    v_if.rid = '0;
    v_if.rdata = '0;
    v_if.rresp = '0;
    v_if.rlast = 1'b0;
  endtask

  // Reset the bus and the checkers' books, then snapshot the error counters.
  task automatic step_begin();
    edge_skew();
    rst_n = 1'b0;
    idle_all();
    edge_skew();
    edge_skew();
    rst_n = 1'b1;
    edge_skew();
    for (int i = 0; i < NCHK; i++) begin
      snap_sub[i] = u_chk_sub.err_cnt[i];
      snap_mgr[i] = u_chk_mgr.err_cnt[i];
    end
  endtask

  // After a step: exactly the checks in exp_sub / exp_mgr (bit per check) have fired.
  task automatic step_end(string name, bit [NCHK-1:0] exp_sub, bit [NCHK-1:0] exp_mgr);
    bit [NCHK-1:0] got_sub;
    bit [NCHK-1:0] got_mgr;
    edge_skew();
    idle_all();
    edge_skew();
    edge_skew();
    for (int i = 0; i < NCHK; i++) begin
      got_sub[i] = (u_chk_sub.err_cnt[i] != snap_sub[i]);
      got_mgr[i] = (u_chk_mgr.err_cnt[i] != snap_mgr[i]);
    end
    if ((got_sub != exp_sub) || (got_mgr != exp_mgr)) begin
      fails++;
      $write("SELFTEST FAIL: planted step '%s': subordinate checks %b (expected %b), ", name,
             got_sub, exp_sub);
      $display("manager checks %b (expected %b)", got_mgr, exp_mgr);
    end else begin
      $display("planted step '%s': checks fired as expected", name);
    end
  endtask

  function automatic bit [NCHK-1:0] bits(int a, int b = -1);
    bit [NCHK-1:0] m;
    m = '0;
    if (a >= 0) m[a] = 1'b1;
    if (b >= 0) m[b] = 1'b1;
    return m;
  endfunction

  initial begin
    fails = 0;
    done_o = 1'b0;
    fails_o = 0;
    rst_n = 1'b0;
    idle_all();
    edge_skew();
    u_chk_sub.quiet = 1'b1;
    u_chk_mgr.quiet = 1'b1;

    // legal: W burst ahead of its AW, two reads of different IDs answered interleaved
    step_begin();
    v_if.wvalid = 1'b1;
    v_if.wready = 1'b1;
    v_if.wlast = 1'b0;
    edge_skew();
    v_if.wlast = 1'b1;
    edge_skew();
    v_if.wvalid = 1'b0;
    v_if.wlast = 1'b0;
    v_if.awvalid = 1'b1;
    v_if.awready = 1'b1;
    v_if.awid = 6'd1;
    v_if.awlen = 8'd1;
    v_if.arvalid = 1'b1;
    v_if.arready = 1'b1;
    v_if.arid = 6'd2;
    v_if.arlen = 8'd1;
    edge_skew();
    v_if.awvalid = 1'b0;
    v_if.arid = 6'd3;
    edge_skew();
    v_if.arvalid = 1'b0;
    v_if.bvalid = 1'b1;
    v_if.bready = 1'b1;
    v_if.bid = 6'd1;
    v_if.rvalid = 1'b1;
    v_if.rready = 1'b1;
    v_if.rid = 6'd3;
    edge_skew();
    v_if.bvalid = 1'b0;
    v_if.rid = 6'd2;
    edge_skew();
    v_if.rid = 6'd3;
    v_if.rlast = 1'b1;
    edge_skew();
    v_if.rid = 6'd2;
    edge_skew();
    v_if.rvalid = 1'b0;
    v_if.rlast = 1'b0;
    step_end("legal traffic", '0, '0);

    // legal on a subordinate port: AtomicLoad with its R beat carrying the AWID
    step_begin();
    v_if.awvalid = 1'b1;
    v_if.awready = 1'b1;
    v_if.awid = 6'd4;
    v_if.awatop = 6'b100000;
    v_if.awsize = 3'd3;
    v_if.wvalid = 1'b1;
    v_if.wready = 1'b1;
    v_if.wlast = 1'b1;
    edge_skew();
    v_if.awvalid = 1'b0;
    v_if.wvalid = 1'b0;
    edge_skew();
    v_if.rvalid = 1'b1;
    v_if.rready = 1'b1;
    v_if.rid = 6'd4;
    v_if.rlast = 1'b1;
    v_if.bvalid = 1'b1;
    v_if.bready = 1'b1;
    v_if.bid = 6'd4;
    edge_skew();
    v_if.rvalid = 1'b0;
    v_if.bvalid = 1'b0;
    step_end("legal atomic", '0, bits(C_MGR_FIELDS));

    // legal: a FIXED write and a FIXED read of 16 beats each, the write's B right after its last
    // W beat; then two writes of different IDs whose B come in reverse order, the younger one's
    // B right after its own last W beat while the older one still waits for its B
    step_begin();
    v_if.awvalid = 1'b1;
    v_if.awready = 1'b1;
    v_if.awid = 6'd8;
    v_if.awaddr = 40'h40;
    v_if.awburst = AXL_DV_FIXED;
    v_if.awlen = 8'd15;
    v_if.arvalid = 1'b1;
    v_if.arready = 1'b1;
    v_if.arid = 6'd9;
    v_if.arburst = AXL_DV_FIXED;
    v_if.arlen = 8'd15;
    v_if.wvalid = 1'b1;
    v_if.wready = 1'b1;
    v_if.rready = 1'b1;
    v_if.bready = 1'b1;
    for (int i = 0; i < 16; i++) begin
      v_if.wlast = (i == 15);
      edge_skew();
      v_if.awvalid = 1'b0;
      v_if.arvalid = 1'b0;
      v_if.rvalid = 1'b1;
      v_if.rid = 6'd9;
      v_if.rlast = (i == 15);
    end
    v_if.bvalid = 1'b1;
    v_if.bid = 6'd8;
    v_if.awvalid = 1'b1;
    v_if.awid = 6'd12;
    v_if.awaddr = 40'h100;
    v_if.awburst = AXL_DV_INCR;
    v_if.awlen = 8'd1;
    v_if.wlast = 1'b0;
    edge_skew();
    v_if.rvalid = 1'b0;
    v_if.rlast = 1'b0;
    v_if.bvalid = 1'b0;
    v_if.awid = 6'd13;
    v_if.awaddr = 40'h200;
    v_if.awlen = 8'd0;
    v_if.wlast = 1'b1;
    edge_skew();
    v_if.awvalid = 1'b0;
    edge_skew();
    v_if.wvalid = 1'b0;
    v_if.wlast = 1'b0;
    v_if.bvalid = 1'b1;
    v_if.bid = 6'd13;
    edge_skew();
    v_if.bid = 6'd12;
    edge_skew();
    v_if.bvalid = 1'b0;
    step_end("legal FIXED of 16 and B after own W", '0, '0);

    // ARVALID dropped before ARREADY
    step_begin();
    v_if.arvalid = 1'b1;
    edge_skew();
    v_if.arvalid = 1'b0;
    step_end("AR valid dropped", bits(C_AR_HOLD), bits(C_AR_HOLD));

    // AR address changed while waiting
    step_begin();
    v_if.arvalid = 1'b1;
    v_if.araddr = 40'h100;
    edge_skew();
    v_if.araddr = 40'h200;
    edge_skew();
    v_if.arready = 1'b1;
    edge_skew();
    v_if.arvalid = 1'b0;
    step_end("AR payload changed", bits(C_AR_STABLE), bits(C_AR_STABLE));

    // WRAP of three beats
    step_begin();
    v_if.arvalid = 1'b1;
    v_if.arready = 1'b1;
    v_if.arburst = AXL_DV_WRAP;
    v_if.arlen = 8'd2;
    edge_skew();
    v_if.arvalid = 1'b0;
    step_end("WRAP length", bits(C_AR_BURST), bits(C_AR_BURST));

    // INCR across a 4 KiB boundary
    step_begin();
    v_if.awvalid = 1'b1;
    v_if.awready = 1'b1;
    v_if.awaddr = 40'h1FC0;
    v_if.awlen = 8'd7;
    edge_skew();
    v_if.awvalid = 1'b0;
    step_end("INCR across 4 KiB", bits(C_AW_BURST), bits(C_AW_BURST));

    // WLAST on the second of four beats
    step_begin();
    v_if.awvalid = 1'b1;
    v_if.awready = 1'b1;
    v_if.awlen = 8'd3;
    v_if.wvalid = 1'b1;
    v_if.wready = 1'b1;
    edge_skew();
    v_if.awvalid = 1'b0;
    v_if.wlast = 1'b1;
    edge_skew();
    v_if.wvalid = 1'b0;
    step_end("early WLAST", bits(C_WLAST), bits(C_WLAST));

    // R of an ID with nothing outstanding
    step_begin();
    v_if.rvalid = 1'b1;
    v_if.rready = 1'b1;
    v_if.rid = 6'd5;
    v_if.rlast = 1'b1;
    edge_skew();
    v_if.rvalid = 1'b0;
    step_end("R without AR", bits(C_RID), bits(C_RID));

    // RLAST on the first of two beats
    step_begin();
    v_if.arvalid = 1'b1;
    v_if.arready = 1'b1;
    v_if.arid = 6'd2;
    v_if.arlen = 8'd1;
    edge_skew();
    v_if.arvalid = 1'b0;
    v_if.rvalid = 1'b1;
    v_if.rready = 1'b1;
    v_if.rid = 6'd2;
    v_if.rlast = 1'b1;
    edge_skew();
    v_if.rvalid = 1'b0;
    step_end("early RLAST", bits(C_RLAST), bits(C_RLAST));

    // B with no write outstanding
    step_begin();
    v_if.bvalid = 1'b1;
    v_if.bready = 1'b1;
    v_if.bid = 6'd3;
    edge_skew();
    v_if.bvalid = 1'b0;
    step_end("B without AW", bits(C_BID), bits(C_BID));

    // B before the last W beat of its write
    step_begin();
    v_if.awvalid = 1'b1;
    v_if.awready = 1'b1;
    v_if.awid = 6'd6;
    v_if.awlen = 8'd1;
    edge_skew();
    v_if.awvalid = 1'b0;
    v_if.bvalid = 1'b1;
    v_if.bready = 1'b1;
    v_if.bid = 6'd6;
    edge_skew();
    v_if.bvalid = 1'b0;
    step_end("B before W", bits(C_BID), bits(C_BID));

    // FIXED of 17 beats
    step_begin();
    v_if.awvalid = 1'b1;
    v_if.awready = 1'b1;
    v_if.awburst = AXL_DV_FIXED;
    v_if.awlen = 8'd16;
    edge_skew();
    v_if.awvalid = 1'b0;
    step_end("FIXED length", bits(C_AW_BURST), bits(C_AW_BURST));

    // B of the younger of two writes before its last W beat, while the older write of another
    // ID has all its W beats: the B must wait for the W burst of its own write
    step_begin();
    v_if.awvalid = 1'b1;
    v_if.awready = 1'b1;
    v_if.awid = 6'd14;
    v_if.awlen = 8'd0;
    v_if.wvalid = 1'b1;
    v_if.wready = 1'b1;
    v_if.wlast = 1'b1;
    v_if.bready = 1'b1;
    edge_skew();
    v_if.awid = 6'd15;
    v_if.awaddr = 40'h100;
    v_if.awlen = 8'd1;
    v_if.wlast = 1'b0;
    edge_skew();
    v_if.awvalid = 1'b0;
    v_if.wvalid = 1'b0;
    v_if.bvalid = 1'b1;
    v_if.bid = 6'd15;
    edge_skew();
    v_if.bvalid = 1'b0;
    v_if.wvalid = 1'b1;
    v_if.wlast = 1'b1;
    edge_skew();
    v_if.wvalid = 1'b0;
    v_if.wlast = 1'b0;
    v_if.bvalid = 1'b1;
    v_if.bid = 6'd14;
    edge_skew();
    v_if.bvalid = 1'b0;
    step_end("B before its own W", bits(C_BID), bits(C_BID));

    // the same read ID twice outstanding (legal on a subordinate port)
    step_begin();
    v_if.arvalid = 1'b1;
    v_if.arready = 1'b1;
    v_if.arid = 6'd7;
    edge_skew();
    edge_skew();
    v_if.arvalid = 1'b0;
    step_end("manager ID reuse", '0, bits(C_ID_UNIQUE));

    // five reads outstanding against a limit of four
    step_begin();
    v_if.arvalid = 1'b1;
    v_if.arready = 1'b1;
    for (int i = 0; i < 5; i++) begin
      v_if.arid = 6'(10 + i);
      edge_skew();
    end
    v_if.arvalid = 1'b0;
    step_end("read limit", bits(C_RD_LIMIT), '0);

    // three writes outstanding against a limit of two
    step_begin();
    v_if.awvalid = 1'b1;
    v_if.awready = 1'b1;
    for (int i = 0; i < 3; i++) begin
      v_if.awid = 6'(20 + i);
      edge_skew();
    end
    v_if.awvalid = 1'b0;
    step_end("write limit", bits(C_WR_LIMIT), '0);

    // RVALID dropped before RREADY
    step_begin();
    v_if.rvalid = 1'b1;
    edge_skew();
    v_if.rvalid = 1'b0;
    step_end("R valid dropped", bits(C_R_HOLD), bits(C_R_HOLD));

    // W data changed while waiting
    step_begin();
    v_if.wvalid = 1'b1;
    v_if.wdata = 128'h1;
    edge_skew();
    v_if.wdata = 128'h2;
    edge_skew();
    v_if.wvalid = 1'b0;
    step_end("W payload changed", bits(C_W_STABLE, C_W_HOLD), bits(C_W_STABLE, C_W_HOLD));

    // B ID changed while waiting
    step_begin();
    v_if.bvalid = 1'b1;
    v_if.bid = 6'd1;
    edge_skew();
    v_if.bid = 6'd2;
    edge_skew();
    v_if.bvalid = 1'b0;
    step_end("B payload changed", bits(C_B_STABLE, C_B_HOLD), bits(C_B_STABLE, C_B_HOLD));

    // AW payload changed and AWVALID dropped
    step_begin();
    v_if.awvalid = 1'b1;
    v_if.awqos = 4'd1;
    edge_skew();
    v_if.awqos = 4'd2;
    edge_skew();
    v_if.awvalid = 1'b0;
    step_end("AW payload changed", bits(C_AW_STABLE, C_AW_HOLD), bits(C_AW_STABLE, C_AW_HOLD));

    $display("planted violations done: %0d failures", fails);
    fails_o = fails;
    done_o = 1'b1;
  end
endmodule
