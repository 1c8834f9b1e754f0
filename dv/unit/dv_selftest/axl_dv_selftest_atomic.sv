// -----------------------------------------------------------------------------------------------
// axl_dv_selftest_atomic -- atomics and read/atomic ID interlock of the AXI requester agent.
// Function : a hand-written subordinate accepts every request at once; reads are answered 20
//            cycles after AR; a write is answered after its last W beat, an atomic with a
//            return value first with its R beats (AWID, a known pattern), then B. Checks the
//            outbound data of make_atomic, the R beats the monitor collects for AtomicLoad,
//            Swap and Compare (none for AtomicStore), and that an atomic with a return value
//            waits for an open read of its ID. An AXI checker watches the bus.
// Timing   : own reset; done_o rises when every check has run; fails_o counts failures.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "axl_dv_selftest_ports.svh"
module axl_dv_selftest_atomic (
  input  logic clk,
  output bit   done_o,
  output int   fails_o
);
  import axl_dv_selftest_pkg::*;

  logic rst_n;
  axl_axi_if #(
    .DW(128),
    .IDW(6),
    .UW(5)
  ) a_if (
    .clk(clk),
    .rst_n(rst_n)
  );
  axl_axi_checker #(
    .DW(128),
    .IDW(6),
    .UW(5)
  ) u_chk (
    `AXL_AXI_CHECKER_PORTS(a_if)
  );

  typedef struct {
    bit [5:0] id;
    bit [7:0] len;
    int       rbeats;
    longint   due;
    int       tag;
  } rsp_t;

  axl_axi_agent #(128) agt;
  rsp_t                aw_q[$];
  rsp_t                wr_rsp_q[$];
  rsp_t                rd_rsp_q[$];
  int                  w_cnt;
  int                  n_tag;
  longint              cyc;
  int                  fails;

  function automatic void fail(string msg);
    fails++;
    $display("[%0t] SELFTEST FAIL (atomic): %s", $time, msg);
  endfunction

  function automatic bit [127:0] pattern(bit [5:0] id, int beat);
    return {4{32'hA5A5_0000 | 32'(id) << 8 | 32'(beat)}};
  endfunction

  // the subordinate: always ready, answers in order of completion
  initial begin
    rsp_t q;
    rsp_t c;
    int   beat;
    bit   r_busy;
    bit   b_busy;
    a_if.awready = 1'b0;
    a_if.wready = 1'b0;
    a_if.arready = 1'b0;
    a_if.rvalid = 1'b0;
    a_if.bvalid = 1'b0;
    cyc = 0;
    w_cnt = 0;
    n_tag = 0;
    r_busy = 1'b0;
    b_busy = 1'b0;
    beat = 0;
    forever begin
      @(posedge clk);
      cyc++;
      if (rst_n !== 1'b1) continue;
      if (a_if.arvalid && a_if.arready) begin
        q.id = a_if.arid;
        q.len = a_if.arlen;
        q.rbeats = int'(a_if.arlen) + 1;
        q.due = cyc + 20;
        q.tag = -1;
        rd_rsp_q.push_back(q);
      end
      if (a_if.awvalid && a_if.awready) begin
        q.id = a_if.awid;
        q.len = a_if.awlen;
        q.rbeats = 0;
        q.tag = n_tag++;
        if ((a_if.awatop[5:4] == 2'b10) || (a_if.awatop == 6'b110000))
          q.rbeats = int'(a_if.awlen) + 1;
        if (a_if.awatop == 6'b110001) q.rbeats = (a_if.awlen == 0) ? 1 : (int'(a_if.awlen) + 1) / 2;
        aw_q.push_back(q);
      end
      if (a_if.wvalid && a_if.wready) begin
        w_cnt++;
        if (a_if.wlast) begin
          q = aw_q.pop_front();
          q.due = cyc + 3;
          w_cnt = 0;
          if (q.rbeats != 0) rd_rsp_q.push_back(q);
          wr_rsp_q.push_back(q);
        end
      end
      if (r_busy && a_if.rvalid && a_if.rready) begin
        beat++;
        if (beat == c.rbeats) begin
          r_busy = 1'b0;
          void'(rd_rsp_q.pop_front());
        end
      end
      if (b_busy && a_if.bvalid && a_if.bready) begin
        b_busy = 1'b0;
        void'(wr_rsp_q.pop_front());
      end
      axl_dv_skew();
      a_if.awready = 1'b1;
      a_if.wready = 1'b1;
      a_if.arready = 1'b1;
      if (!r_busy && (rd_rsp_q.size() != 0) && (rd_rsp_q[0].due <= cyc)) begin
        c = rd_rsp_q[0];
        r_busy = 1'b1;
        beat = 0;
      end
      a_if.rvalid = r_busy;
      if (r_busy) begin
        a_if.rid = c.id;
        a_if.rdata = pattern(c.id, beat);
        a_if.rresp = AXL_DV_OKAY;
        a_if.rlast = (beat == c.rbeats - 1);
      end
      // B of an atomic only after its R beats
      b_busy = (wr_rsp_q.size() != 0) && (wr_rsp_q[0].due <= cyc);
      if (b_busy) foreach (rd_rsp_q[i]) if (rd_rsp_q[i].tag == wr_rsp_q[0].tag) b_busy = 1'b0;
      a_if.bvalid = b_busy;
      if (b_busy) begin
        a_if.bid = wr_rsp_q[0].id;
        a_if.bresp = AXL_DV_OKAY;
      end
    end
  end

  initial begin
    axl_axi_txn t;
    axl_axi_txn rd;
    axl_axi_txn at;
    axl_axi_txn got[$];
    automatic bit [5:0] atops[4] = '{6'b100000, 6'b110000, 6'b110001, 6'b010000};
    fails = 0;
    done_o = 1'b0;
    fails_o = 0;
    rst_n = 1'b0;
    agt = new("agent_atomic", a_if, 0);
    agt.start();
    repeat (4) @(posedge clk);
    axl_dv_skew();
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // the address and lane helpers against values worked out by hand from the AXI rules
    if ((axl_dv_beat_addr(
        40'h1034, 8'd3, 3'd2, AXL_DV_WRAP, 0
      ) != 40'h1034) || (axl_dv_beat_addr(
        40'h1034, 8'd3, 3'd2, AXL_DV_WRAP, 2
      ) != 40'h103C) || (axl_dv_beat_addr(
        40'h1034, 8'd3, 3'd2, AXL_DV_WRAP, 3
      ) != 40'h1030) || (axl_dv_beat_addr(
        40'h1060, 8'd7, 3'd4, AXL_DV_WRAP, 2
      ) != 40'h1000) || (axl_dv_beat_addr(
        40'h1003, 8'd3, 3'd2, AXL_DV_INCR, 0
      ) != 40'h1003) || (axl_dv_beat_addr(
        40'h1003, 8'd3, 3'd2, AXL_DV_INCR, 1
      ) != 40'h1004) || (axl_dv_beat_addr(
        40'h1003, 8'd3, 3'd2, AXL_DV_INCR, 3
      ) != 40'h100C) || (axl_dv_beat_addr(
        40'h1003, 8'd3, 3'd2, AXL_DV_FIXED, 3
      ) != 40'h1003))
      fail("axl_dv_beat_addr");
    if ((axl_dv_lanes(
        40'h1003, 3'd2, 128
      ) != 16'h0008) || (axl_dv_lanes(
        40'h1001, 3'd2, 128
      ) != 16'h000E) || (axl_dv_lanes(
        40'h1008, 3'd3, 128
      ) != 16'hFF00) || (axl_dv_lanes(
        40'h1008, 3'd3, 64
      ) != 16'h00FF) || (axl_dv_lanes(
        40'h100D, 3'd4, 128
      ) != 16'hE000) || (axl_dv_lanes(
        40'h1006, 3'd1, 64
      ) != 16'h00C0))
      fail("axl_dv_lanes");
    if ((axl_dv_init_byte(
        40'h0
      ) == axl_dv_init_byte(
        40'h1
      )) && (axl_dv_init_byte(
        40'h1
      ) == axl_dv_init_byte(
        40'h2
      )))
      fail("axl_dv_init_byte looks constant");
    if (axl_axi_seq_lib::payload_bytes(40'h1003, 8'd3, 3'd2, AXL_DV_INCR, 128) != 13)
      fail("payload_bytes");
    // randomize() with the legality constraints of the transaction
    t = new();
    for (int i = 0; i < 5; i++) begin
      if (t.randomize() == 0) fail("randomize() of a transaction failed");
      if ((t.burst == AXL_DV_WRAP) && !(t.len inside {8'd1, 8'd3, 8'd7, 8'd15}))
        fail($sformatf("randomize() gave %s", t.sprint()));
      if ((t.burst == AXL_DV_INCR) &&
          ((({28'd0, t.addr[11:0]} & ~((40'd1 << t.size) - 1)) +
            ((40'(t.len) + 1) << t.size)) > 40'd4096))
        fail($sformatf("randomize() crossed 4 KiB: %s", t.sprint()));
    end

    // outbound data of an AtomicCompare whose compare value is the upper half
    t = axl_axi_seq_lib::make_atomic(0, 6'd1, 40'h1008, 3'd3, 6'b110001, 64'h1111_2222_3333_4444,
                                     64'h5555_6666_7777_8888, 128);
    if ((t.len != 0) || (t.size != 3'd4) || (t.strb[0] != 16'hFFFF) ||
        (t.data[0][127:64] != 64'h5555_6666_7777_8888) ||
        (t.data[0][63:0] != 64'h1111_2222_3333_4444) || (t.r_beats() != 1))
      fail($sformatf("make_atomic compare: %s data=%h", t.sprint(), t.data[0]));
    // the same on a 64-bit bus: two beats, WRAP from the upper half
    t = axl_axi_seq_lib::make_atomic(0, 6'd1, 40'h1008, 3'd3, 6'b110001, 64'h1111_2222_3333_4444,
                                     64'h5555_6666_7777_8888, 64);
    if ((t.len != 1) || (t.size != 3'd3) || (t.burst != AXL_DV_WRAP) || (t.addr != 40'h1008) ||
        (t.data[0][63:0] != 64'h5555_6666_7777_8888) ||
        (t.data[1][63:0] != 64'h1111_2222_3333_4444) || (t.r_beats() != 1))
      fail($sformatf("make_atomic compare on 64 bits: %s", t.sprint()));

    // a read of ID 5 with a long latency, then an AtomicLoad of ID 5: the atomic must wait
    rd = axl_axi_seq_lib::make_read(0, 6'd5, 40'h2000, 8'd3, 3'd4, AXL_DV_INCR);
    agt.send(rd);
    at = axl_axi_seq_lib::make_atomic(0, 6'd5, 40'h3000, 3'd3, 6'b100000, 64'd7, 64'd0, 128);
    agt.send(at);
    // one of each kind on other IDs
    foreach (atops[i])
    agt.send(axl_axi_seq_lib::make_atomic(
             0, 6'(10 + i), 40'h4000 + 40'(16 * i), 3'd2, atops[i], 64'(i), 64'd3, 128));
    for (int i = 0; i < 6; i++) begin
      agt.done_mbx.get(t);
      got.push_back(t);
    end
    if (at.t_addr <= rd.t_done)
      fail(
        $sformatf(
        "atomic of ID 5 went out (%0d) before the read of ID 5 finished (%0d)", at.t_addr, rd.t_done
        ));
    foreach (got[i]) begin
      t = got[i];
      if (t.kind == axl_axi_txn::AXL_RD) begin
        if ((t.data.size() != 4) || (t.data[0] != pattern(5, 0)) || (t.data[3] != pattern(5, 3)))
          fail($sformatf("read data: %s", t.sprint()));
        continue;
      end
      if ((t.resp.size() != 1) || (t.resp[0] != AXL_DV_OKAY))
        fail($sformatf("atomic B: %s", t.sprint()));
      if (t.atomic_rdata.size() != t.r_beats())
        fail($sformatf(
             "atomic with %0d R beats, expected %0d: %s",
             t.atomic_rdata.size(),
             t.r_beats(),
             t.sprint()
             ));
      if ((t.r_beats() != 0) && (t.atomic_rdata[0] != pattern(t.id, 0)))
        fail($sformatf("atomic R data %h: %s", t.atomic_rdata[0], t.sprint()));
      if ((t.atop == 6'b010000) && (t.r_beats() != 0)) fail("AtomicStore expects R beats");
    end
    repeat (5) @(posedge clk);
    if (agt.mon.n_errors != 0) fail($sformatf("%0d monitor errors", agt.mon.n_errors));
    if (u_chk.err_total != 0) fail($sformatf("%0d checker errors", u_chk.err_total));
    $display("atomic checks done: %0d failures", fails);
    fails_o = fails;
    done_o = 1'b1;
  end
endmodule
