// -----------------------------------------------------------------------------------------------
// axl_dv_selftest_lb -- loopback self-test of the AXI requester agent, the DRAM model and the
// AXI checker at one data width.
// Function : an agent drives one axl_axi_if that is wired straight onto the DRAM model's
//            interface (AxUSER cut to three bits, WUSER forced for the poison test), with an
//            AXI checker on each side. Phases: directed INCR and WRAP round trips, programmable
//            latency, random writes then random reads under backpressure with reordering
//            (data against a local byte model, per-ID order, some reordering seen), mixed
//            concurrent traffic, error ranges and random errors, poison, read and write
//            bandwidth with 32 reads outstanding, and reset under traffic.
// Timing   : own reset; done_o rises when every phase has run; fails_o counts failures.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "axl_dv_selftest_ports.svh"
module axl_dv_selftest_lb #(
  parameter int DW = 128
) (
  input  logic clk,
  output bit   done_o,
  output int   fails_o
);
  import axl_dv_selftest_pkg::*;

  localparam int NB = DW / 8;
  localparam bit [2:0] BSZ = (DW == 128) ? 3'd4 : 3'd3;
  localparam bit [7:0] LINE_LEN = 8'(64 / NB - 1);

  logic rst_n;
  logic poison_force;

  axl_axi_if #(
    .DW(DW),
    .IDW(6),
    .UW(5)
  ) s_if (
    .clk(clk),
    .rst_n(rst_n)
  );
  axl_axi_if #(
    .DW(DW),
    .IDW(6),
    .UW(3)
  ) m_if (
    .clk(clk),
    .rst_n(rst_n)
  );

  // requester side onto memory side
  assign m_if.awvalid = s_if.awvalid;
  assign m_if.awid = s_if.awid;
  assign m_if.awaddr = s_if.awaddr;
  assign m_if.awlen = s_if.awlen;
  assign m_if.awsize = s_if.awsize;
  assign m_if.awburst = s_if.awburst;
  assign m_if.awlock = s_if.awlock;
  assign m_if.awcache = s_if.awcache;
  assign m_if.awprot = s_if.awprot;
  assign m_if.awqos = s_if.awqos;
  assign m_if.awuser = s_if.awuser[2:0];
  assign m_if.awatop = s_if.awatop;
  assign m_if.wvalid = s_if.wvalid;
  assign m_if.wdata = s_if.wdata;
  assign m_if.wstrb = s_if.wstrb;
  assign m_if.wlast = s_if.wlast;
  assign m_if.wuser = s_if.wuser | poison_force;
  assign m_if.bready = s_if.bready;
  assign m_if.arvalid = s_if.arvalid;
  assign m_if.arid = s_if.arid;
  assign m_if.araddr = s_if.araddr;
  assign m_if.arlen = s_if.arlen;
  assign m_if.arsize = s_if.arsize;
  assign m_if.arburst = s_if.arburst;
  assign m_if.arlock = s_if.arlock;
  assign m_if.arcache = s_if.arcache;
  assign m_if.arprot = s_if.arprot;
  assign m_if.arqos = s_if.arqos;
  assign m_if.aruser = s_if.aruser[2:0];
  assign m_if.rready = s_if.rready;
  assign s_if.awready = m_if.awready;
  assign s_if.wready = m_if.wready;
  assign s_if.bvalid = m_if.bvalid;
  assign s_if.bid = m_if.bid;
  assign s_if.bresp = m_if.bresp;
  assign s_if.arready = m_if.arready;
  assign s_if.rvalid = m_if.rvalid;
  assign s_if.rid = m_if.rid;
  assign s_if.rdata = m_if.rdata;
  assign s_if.rresp = m_if.rresp;
  assign s_if.rlast = m_if.rlast;

  axl_axi_checker #(
    .DW(DW),
    .IDW(6),
    .UW(5)
  ) u_chk_s (
    `AXL_AXI_CHECKER_PORTS(s_if)
  );
  axl_axi_checker #(
    .DW(DW),
    .IDW(6),
    .UW(3),
    .MAX_RD(32),
    .MAX_WR(16)
  ) u_chk_m (
    `AXL_AXI_CHECKER_PORTS(m_if)
  );

  axl_axi_agent #(DW)  agt;
  axl_dram_model #(DW) dram;
  bit [7:0]            ref_mem[bit [39:0]];   // expected memory contents
  bit                  to_apply[axl_axi_txn]; // writes sent that update ref_mem at their B
  axl_axi_txn          issued[64][$];         // reads per ID in send order
  axl_axi_txn          all_rd[$];             // reads in send order
  int                  fails;
  int                  n_ooo;                 // reads completed before an older read
  int unsigned         max_rd_seen;
  int unsigned         max_wr_seen;

  function automatic void fail(string msg);
    fails++;
    $display("[%0t] SELFTEST FAIL (DW=%0d): %s", $time, DW, msg);
  endfunction

  function automatic bit [7:0] ref_byte(bit [39:0] a);
    if (ref_mem.exists(a)) return ref_mem[a];
    return axl_dv_init_byte(a);
  endfunction

  // Queue a transaction. The DRAM model performs a write at its B handshake, so a write marked
  // here updates the byte model when its B is taken (completion order).
  task automatic send(axl_axi_txn t, bit apply = 1'b1);
    if ((t.kind == axl_axi_txn::AXL_WR) && apply) to_apply[t] = 1'b1;
    if (t.kind == axl_axi_txn::AXL_RD) begin
      issued[t.id].push_back(t);
      all_rd.push_back(t);
    end
    agt.send(t);
  endtask

  // Check one completed transaction against the byte model and the expected response.
  function automatic void check(axl_axi_txn t, bit [1:0] exp_resp = AXL_DV_OKAY);
    bit [39:0] addrs[$];
    bit [7:0]  bytes[$];
    if (t.kind == axl_axi_txn::AXL_WR) begin
      if ((t.resp.size() != 1) || (t.resp[0] != exp_resp))
        fail($sformatf("write response: %s", t.sprint()));
      if (to_apply.exists(t)) begin
        axl_axi_seq_lib::get_bytes(t, DW, addrs, bytes);
        foreach (addrs[i]) ref_mem[addrs[i]] = bytes[i];
        to_apply.delete(t);
      end
      return;
    end
    if ((issued[t.id].size() == 0) || (issued[t.id][0] != t)) begin
      fail($sformatf("read completed out of order within its ID: %s", t.sprint()));
    end else begin
      void'(issued[t.id].pop_front());
    end
    // an older read still open: this one was reordered ahead of it
    while ((all_rd.size() != 0) && all_rd[0].closed && (all_rd[0] != t)) void'(all_rd.pop_front());
    if ((all_rd.size() != 0) && (all_rd[0] != t)) n_ooo++;
    while ((all_rd.size() != 0) && all_rd[0].closed) void'(all_rd.pop_front());
    if (t.data.size() != t.beats()) fail($sformatf("read beats: %s", t.sprint()));
    foreach (t.resp[i])
    if (t.resp[i] != exp_resp) fail($sformatf("read response beat %0d: %s", i, t.sprint()));
    if (exp_resp != AXL_DV_OKAY) return;
    axl_axi_seq_lib::get_bytes(t, DW, addrs, bytes);
    foreach (addrs[i]) begin
      if (bytes[i] != ref_byte(addrs[i])) begin
        fail(
          $sformatf(
          "read byte %h = %h, expected %h: %s", addrs[i], bytes[i], ref_byte(addrs[i]), t.sprint()
          ));
        break;
      end
    end
  endfunction

  // Take n completions from the agent and check each.
  task automatic drain(int n, bit [1:0] exp_resp = AXL_DV_OKAY);
    axl_axi_txn t;
    for (int i = 0; i < n; i++) begin
      agt.done_mbx.get(t);
      check(t, exp_resp);
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Largest outstanding counts the monitor reaches (limits of the specification).
  always @(posedge clk) begin
    if (agt != null) begin
      if (agt.mon.rd_outstanding > max_rd_seen) max_rd_seen = agt.mon.rd_outstanding;
      if (agt.mon.wr_outstanding > max_wr_seen) max_wr_seen = agt.mon.wr_outstanding;
    end
  end

  initial begin
    axl_axi_txn t;
    axl_axi_txn tw;
    bit [7:0]   bytes[$];
    real        bw;
    int         n;
    fails = 0;
    n_ooo = 0;
    max_rd_seen = 0;
    max_wr_seen = 0;
    done_o = 1'b0;
    fails_o = 0;
    rst_n = 1'b0;
    poison_force = 1'b0;
    agt = new($sformatf("agent_dw%0d", DW), s_if, 0);
    dram = new($sformatf("dram_dw%0d", DW), m_if);
    agt.start();
    dram.start();
    wait_cycles(5);
    axl_dv_skew();
    rst_n = 1'b1;
    wait_cycles(2);

    // ---- directed INCR line write and read back, latency ----------------------------------
    dram.latency = 37;
    bytes.delete();
    for (int i = 0; i < 64; i++) bytes.push_back(8'(i * 7 + 3));
    send(axl_axi_seq_lib::make_write(0, 6'd3, 40'h10_0000, LINE_LEN, BSZ, AXL_DV_INCR, bytes, DW));
    drain(1);
    t = axl_axi_seq_lib::make_read(0, 6'd4, 40'h10_0000, LINE_LEN, BSZ, AXL_DV_INCR);
    send(t);
    drain(1);
    if (t.t_first - t.t_addr != 37)
      fail($sformatf("latency: first R beat %0d cycles after AR, expected 37", t.t_first - t.t_addr
           ));
    for (int i = 0; i < 64; i++)
    if (dram.peek(40'h10_0000 + 40'(i)) != 8'(i * 7 + 3)) fail("DRAM content after write");
    // a never-written byte reads the initial content
    if (dram.peek(40'h77_1234) != axl_dv_init_byte(40'h77_1234)) fail("initial content");
    dram.latency = 12;

    // ---- WRAP, narrow and unaligned, directed --------------------------------------------
    bytes.delete();
    for (int i = 0; i < 64; i++) bytes.push_back(8'($urandom));
    // WRAP of a line starting at the third beat, then INCR read of the whole line
    send(axl_axi_seq_lib::make_write(
         0, 6'd1, 40'h10_0040 + 40'(2 * NB), LINE_LEN, BSZ, AXL_DV_WRAP, bytes, DW));
    // narrow unaligned INCR: 2-byte beats from an odd address
    send(axl_axi_seq_lib::make_write(0, 6'd1, 40'h10_0081, 8'd6, 3'd1, AXL_DV_INCR, bytes, DW));
    // narrow WRAP: 4 beats of 4 bytes starting in the middle of the container
    send(axl_axi_seq_lib::make_write(0, 6'd2, 40'h10_00C8, 8'd3, 3'd2, AXL_DV_WRAP, bytes, DW));
    drain(3);
    send(axl_axi_seq_lib::make_read(0, 6'd7, 40'h10_0040, LINE_LEN, BSZ, AXL_DV_INCR));
    send(axl_axi_seq_lib::make_read(0, 6'd7, 40'h10_0080, 8'd15, 3'd0, AXL_DV_INCR));
    send(axl_axi_seq_lib::make_read(0, 6'd8, 40'h10_00C4, 8'd7, 3'd1, AXL_DV_WRAP));
    send(axl_axi_seq_lib::make_read(0, 6'd9, 40'h10_00C0, 8'd0, BSZ, AXL_DV_INCR));
    drain(4);

    // ---- random writes then random reads, backpressure, reordering ------------------------
    agt.rready_pct = 60;
    agt.bready_pct = 50;
    agt.valid_gap_pct = 25;
    dram.ready_pct = 60;
    dram.resp_gap_pct = 10;
    dram.reorder = 1'b1;
    dram.latency = 20;
    for (int i = 0; i < 300; i++)
    send(axl_axi_seq_lib::rand_txn(0, 40'h20_0000, 40'h20_3FFF, DW, 100, 20));
    drain(300);
    for (int i = 0; i < 300; i++)
    send(axl_axi_seq_lib::rand_txn(0, 40'h20_0000, 40'h20_3FFF, DW, 0, 20, 20, 25, 15, 0, 0, 15));
    drain(300);
    if (n_ooo == 0) fail("no read completed ahead of an older one with reordering on");

    // ---- mixed: writes to one region while reading another --------------------------------
    for (int i = 0; i < 300; i++) begin
      if ($urandom_range(1) != 0)
        send(axl_axi_seq_lib::rand_txn(0, 40'h30_0000, 40'h30_1FFF, DW, 100, 8));
      else send(axl_axi_seq_lib::rand_txn(0, 40'h20_0000, 40'h20_3FFF, DW, 0, 8));
    end
    drain(300);
    for (int i = 0; i < 100; i++)
    send(axl_axi_seq_lib::rand_txn(0, 40'h30_0000, 40'h30_1FFF, DW, 0, 8));
    drain(100);
    n = 0;
    foreach (ref_mem[k]) begin
      if (dram.peek(k) != ref_mem[k]) n++;
    end
    if (n != 0) fail($sformatf("%0d DRAM bytes differ from the byte model", n));
    agt.rready_pct = 100;
    agt.bready_pct = 100;
    agt.valid_gap_pct = 0;
    dram.ready_pct = 100;
    dram.resp_gap_pct = 0;

    // ---- error injection -----------------------------------------------------------------
    dram.add_error(40'h40_0000, 40'h40_003F, AXL_DV_SLVERR, 1'b1, 1'b0);
    dram.add_error(40'h40_1000, 40'h40_103F, AXL_DV_DECERR, 1'b0, 1'b1);
    send(axl_axi_seq_lib::make_read(0, 6'd1, 40'h40_0000, LINE_LEN, BSZ, AXL_DV_INCR));
    drain(1, AXL_DV_SLVERR);
    // a write into the write-error range is answered DECERR and not performed
    bytes.delete();
    for (int i = 0; i < 64; i++) bytes.push_back(8'hEE);
    send(axl_axi_seq_lib::make_write(0, 6'd2, 40'h40_1000, LINE_LEN, BSZ, AXL_DV_INCR, bytes, DW),
         1'b0);
    drain(1, AXL_DV_DECERR);
    if (dram.peek(40'h40_1000) == 8'hEE) fail("write with an error response was performed");
    // reads of the write-error range and writes to the read-error range are fine
    send(axl_axi_seq_lib::make_read(0, 6'd3, 40'h40_1000, LINE_LEN, BSZ, AXL_DV_INCR));
    drain(1);
    send(axl_axi_seq_lib::make_write(0, 6'd3, 40'h40_0000, LINE_LEN, BSZ, AXL_DV_INCR, bytes, DW));
    drain(1);
    // a read that touches the range on one beat only
    t = axl_axi_seq_lib::make_read(0, 6'd5, 40'h40_0040 - 40'(NB), 8'd1, BSZ, AXL_DV_INCR);
    send(t);
    agt.done_mbx.get(t);
    void'(issued[t.id].pop_front());
    if ((t.resp[0] != AXL_DV_SLVERR) || (t.resp[1] != AXL_DV_OKAY))
      fail($sformatf("per-beat read error: %s", t.sprint()));
    dram.clear_errors();
    // random errors on about half the bursts
    dram.rand_err_pct = 50;
    for (int i = 0; i < 40; i++)
    send(axl_axi_seq_lib::make_read(0, 6'(i), 40'h50_0000 + 40'(64 * i), LINE_LEN, BSZ, AXL_DV_INCR
         ));
    n = 0;
    for (int i = 0; i < 40; i++) begin
      agt.done_mbx.get(t);
      void'(issued[t.id].pop_front());
      if (t.resp[0] != AXL_DV_OKAY) n++;
    end
    if ((n < 5) || (n > 35)) fail($sformatf("%0d of 40 reads got a random error", n));
    dram.rand_err_pct = 0;

    // ---- poison: bytes written with WUSER set read SLVERR until rewritten clean -----------
    bytes.delete();
    for (int i = 0; i < NB; i++) bytes.push_back(8'h5A);
    tw = axl_axi_seq_lib::make_write(0, 6'd9, 40'h60_0000 + 40'(NB), 8'd0, BSZ, AXL_DV_INCR, bytes,
                                     DW);
    @(posedge clk);
    axl_dv_skew();
    poison_force = 1'b1;
    send(tw);
    drain(1);
    poison_force = 1'b0;
    t = axl_axi_seq_lib::make_read(0, 6'd9, 40'h60_0000, 8'd3, BSZ, AXL_DV_INCR);
    send(t);
    agt.done_mbx.get(t);
    void'(issued[t.id].pop_front());
    if ((t.resp[0] != AXL_DV_OKAY) || (t.resp[1] != AXL_DV_SLVERR) ||
        (t.resp[2] != AXL_DV_OKAY) || (t.resp[3] != AXL_DV_OKAY))
      fail($sformatf("poison read: %s", t.sprint()));
    if (!dram.poison.exists(40'h60_0000 + 40'(NB))) fail("poison not recorded");
    send(axl_axi_seq_lib::make_write(
         0, 6'd9, 40'h60_0000 + 40'(NB), 8'd0, BSZ, AXL_DV_INCR, bytes, DW));
    drain(1);
    send(axl_axi_seq_lib::make_read(0, 6'd9, 40'h60_0000, 8'd3, BSZ, AXL_DV_INCR));
    drain(1);

    // ---- read bandwidth: 100-cycle latency, 32 reads outstanding, in order ----------------
    dram.reorder = 1'b0;
    dram.latency = 100;
    max_rd_seen = 0;
    dram.clear_counters();
    for (int i = 0; i < 400; i++)
    send(axl_axi_seq_lib::make_read(
         0, 6'(i % 64), 40'h70_0000 + 40'(64 * i), LINE_LEN, BSZ, AXL_DV_INCR));
    drain(400);
    bw = real'(dram.rd_beats) / real'(dram.rd_last_cycle - dram.rd_first_cycle + 1);
    $display("DW=%0d read bandwidth %0.3f beats/cycle over %0d beats, max %0d reads outstanding",
             DW, bw, dram.rd_beats, max_rd_seen);
    if (bw < 0.9) fail($sformatf("read bandwidth %0.3f below 0.9 beats per cycle", bw));
    if (max_rd_seen != 32) fail($sformatf("reached %0d reads outstanding, not 32", max_rd_seen));
    // same with reordering on
    dram.reorder = 1'b1;
    dram.clear_counters();
    for (int i = 0; i < 400; i++)
    send(axl_axi_seq_lib::make_read(
         0, 6'(i % 64), 40'h70_0000 + 40'(64 * i), LINE_LEN, BSZ, AXL_DV_INCR));
    drain(400);
    bw = real'(dram.rd_beats) / real'(dram.last_cycle - dram.first_cycle + 1);
    if (bw < 0.9) fail($sformatf("read bandwidth %0.3f with reordering", bw));
    // write bandwidth at a short latency (16 writes outstanding)
    dram.latency = 8;
    max_wr_seen = 0;
    dram.clear_counters();
    bytes.delete();
    for (int i = 0; i < 200; i++)
    send(axl_axi_seq_lib::make_write(
         0, 6'(i % 64), 40'h80_0000 + 40'(64 * i), LINE_LEN, BSZ, AXL_DV_INCR, bytes, DW));
    drain(200);
    bw = real'(dram.wr_beats) / real'(dram.last_cycle - dram.first_cycle + 1);
    $display("DW=%0d write bandwidth %0.3f beats/cycle, max %0d writes outstanding", DW, bw,
             max_wr_seen);
    if (bw < 0.9) fail($sformatf("write bandwidth %0.3f below 0.9 beats per cycle", bw));
    if (max_wr_seen != 16) fail($sformatf("reached %0d writes outstanding, not 16", max_wr_seen));

    // ---- reset under traffic -------------------------------------------------------------
    dram.latency = 30;
    agt.rready_pct = 70;
    for (int i = 0; i < 200; i++)
    send(axl_axi_seq_lib::rand_txn(0, 40'h90_0000, 40'h90_0FFF, DW, 50, 8), 1'b0);
    wait_cycles(120);
    axl_dv_skew();
    rst_n = 1'b0;
    wait_cycles(3);
    agt.reset_state();
    dram.reset_state();
    while (agt.done_mbx.try_get(
      t
    ) != 0) begin
    end
    foreach (issued[i]) issued[i].delete();
    all_rd.delete();
    if (agt.open_count() != 0) fail("transactions still open after reset_state");
    if (agt.mon.n_dropped == 0) fail("nothing was in flight at the reset");
    wait_cycles(3);
    axl_dv_skew();
    rst_n = 1'b1;
    agt.wait_idle();
    wait_cycles(2);
    for (int i = 0; i < 50; i++)
    send(axl_axi_seq_lib::rand_txn(0, 40'hA0_0000, 40'hA0_0FFF, DW, 100, 8));
    drain(50);
    for (int i = 0; i < 50; i++)
    send(axl_axi_seq_lib::rand_txn(0, 40'hA0_0000, 40'hA0_0FFF, DW, 0, 8));
    drain(50);

    // ---- end ------------------------------------------------------------------------------
    wait_cycles(10);
    if (agt.mon.n_errors != 0) fail($sformatf("%0d monitor errors", agt.mon.n_errors));
    if (dram.n_errors != 0) fail($sformatf("%0d DRAM model errors", dram.n_errors));
    if (u_chk_s.err_total != 0)
      fail($sformatf("%0d checker errors (requester side)", u_chk_s.err_total));
    if (u_chk_m.err_total != 0)
      fail($sformatf("%0d checker errors (memory side)", u_chk_m.err_total));
    $display("DW=%0d loopback done: %0d reads, %0d writes, %0d reordered, %0d failures", DW,
             agt.mon.n_rd_done, agt.mon.n_wr_done, n_ooo, fails);
    fails_o = fails;
    done_o = 1'b1;
  end
endmodule
