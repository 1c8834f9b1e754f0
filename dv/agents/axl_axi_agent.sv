// -----------------------------------------------------------------------------------------------
// axl_axi_agent -- AXI4 requester agent of one subordinate port of the cache.
// Function : owns a driver and a monitor on one axl_axi_if. send() queues a transaction
//            (reads and writes on their own queues, order kept per channel) and returns at
//            once; completed transactions appear in done_mbx in completion order. Knobs:
//            rready_pct, bready_pct (R and B backpressure), valid_gap_pct (idle cycles before
//            a request or W beat), max_rd_outstanding and max_wr_outstanding (the port limits
//            of the specification: 32 reads and 16 writes). reset_state() drops everything
//            queued or in flight (call it while the port is in reset).
// Timing   : samples at the rising edge of the interface clock, drives axl_dv_skew after it.
// Handshakes: AXI4 requester.
// -----------------------------------------------------------------------------------------------
class axl_axi_agent #(
  parameter int DW = 128
);
  string                         name;
  int                            port;
  virtual axl_axi_if #(DW, 6, 5) vif;

  int rready_pct = 100;
  int bready_pct = 100;
  int valid_gap_pct = 0;
  int max_rd_outstanding = 32;
  int max_wr_outstanding = 16;

  mailbox #(axl_axi_txn)  done_mbx;
  axl_axi_driver #(DW)    drv;
  axl_axi_monitor #(DW)   mon;

  function new(string name, virtual axl_axi_if #(DW, 6, 5) vif, int port);
    this.name = name;
    this.vif = vif;
    this.port = port;
    mon = new(name, vif);
    drv = new(vif, this, mon);
    done_mbx = mon.done_mbx;
  endfunction

  task start();
    fork
      drv.run();
      mon.run();
    join_none
  endtask

  task send(axl_axi_txn t);
    t.port = port;
    t.closed = 1'b0;
    t.t_issue = cycle();
    if ((1 << t.size) > (DW / 8))
      $warning("%s: AxSIZE %0d is wider than the %0d-bit bus: %s", name, t.size, DW, t.sprint());
    if (t.kind == axl_axi_txn::AXL_WR) begin
      if ((t.data.size() != t.beats()) || (t.strb.size() != t.beats())) begin
        $error("%s: write with %0d data and %0d strobe beats for %0d beats: %s", name,
               t.data.size(), t.strb.size(), t.beats(), t.sprint());
        while (t.data.size() < t.beats()) t.data.push_back('0);
        while (t.strb.size() < t.beats()) t.strb.push_back('0);
      end
      t.relayout(DW);
      drv.aw_q.push_back(t);
    end else begin
      drv.ar_q.push_back(t);
    end
    mon.n_open++;
  endtask

  task wait_idle();
    while (mon.n_open != 0) @(posedge vif.clk);
  endtask

  function void reset_state();
    drv.reset_state();
    mon.reset_state();
  endfunction

  function longint cycle();
    return mon.cyc;
  endfunction

  // Transactions queued with send() and not yet completed.
  function int open_count();
    return mon.n_open;
  endfunction
endclass
