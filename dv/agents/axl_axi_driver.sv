// -----------------------------------------------------------------------------------------------
// axl_axi_driver -- drives the AR, AW, W, RREADY and BREADY signals of one AXI4 requester port.
// Function : takes transactions from the agent's read and write queues in send() order. A read
//            goes to AR when fewer than max_rd_outstanding reads are open; a write to AW when
//            fewer than max_wr_outstanding writes are open. The W beats of a burst start with or
//            after its AW and bursts follow AW order, never interleaved. valid_gap_pct inserts
//            idle cycles before a new request or beat (never drops a valid before its ready);
//            rready_pct and bready_pct set the chance of ready in each cycle. A read and an
//            atomic with a return value never share an ID while either is open, so R is
//            unambiguous. During reset every valid is low and presented requests are dropped.
// Timing   : samples handshakes at the rising edge, decides and drives axl_dv_skew after it;
//            one request per channel per cycle at full rate.
// Handshakes: AXI4 valid/ready; a valid stays high with a stable payload until its ready.
// -----------------------------------------------------------------------------------------------
typedef class axl_axi_monitor;
typedef class axl_axi_agent;

class axl_axi_driver #(
  parameter int DW = 128
);
  virtual axl_axi_if #(DW, 6, 5) vif;
  axl_axi_agent #(DW)            agt;   // knobs live in the agent
  axl_axi_monitor #(DW)          mon;

  axl_axi_txn ar_q[$];                  // reads waiting for AR
  axl_axi_txn aw_q[$];                  // writes waiting for AW
  axl_axi_txn w_q[$];                   // writes whose AW was presented, waiting for W
  axl_axi_txn ar_cur;                   // shown on AR, not yet accepted
  axl_axi_txn aw_cur;                   // shown on AW, not yet accepted
  axl_axi_txn w_cur;                    // burst on W
  int         w_beat;                   // beat of w_cur shown or next to show
  bit         w_shown;                  // a beat of w_cur is on W, not yet accepted

  function new(virtual axl_axi_if #(DW, 6, 5) vif, axl_axi_agent#(DW) agt,
               axl_axi_monitor#(DW) mon);
    this.vif = vif;
    this.agt = agt;
    this.mon = mon;
  endfunction

  function bit roll(int pct);
    if (pct <= 0) return 1'b0;
    if (pct >= 100) return 1'b1;
    return ($urandom_range(99) < pct);
  endfunction

  // Drop the requests on the channels (reset): the monitor drops what it holds.
  function void drop_presented();
    ar_cur = null;
    aw_cur = null;
    w_cur = null;
    w_q.delete();
    w_beat = 0;
    w_shown = 1'b0;
  endfunction

  // Drop everything, queued requests included.
  function void reset_state();
    foreach (ar_q[i]) mon.drop(ar_q[i]);
    foreach (aw_q[i]) mon.drop(aw_q[i]);
    ar_q.delete();
    aw_q.delete();
    drop_presented();
  endfunction

  task drive_idle();
    vif.arvalid <= 1'b0;
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.rready <= 1'b0;
    vif.bready <= 1'b0;
  endtask

  task drive_ar(axl_axi_txn t);
    vif.arvalid <= 1'b1;
    vif.arid <= t.id;
    vif.araddr <= t.addr;
    vif.arlen <= t.len;
    vif.arsize <= t.size;
    vif.arburst <= t.burst;
    vif.arlock <= t.lock;
    vif.arcache <= t.cache;
    vif.arprot <= t.prot;
    vif.arqos <= t.qos;
    vif.aruser <= t.user;
  endtask

  task drive_aw(axl_axi_txn t);
    vif.awvalid <= 1'b1;
    vif.awid <= t.id;
    vif.awaddr <= t.addr;
    vif.awlen <= t.len;
    vif.awsize <= t.size;
    vif.awburst <= t.burst;
    vif.awlock <= t.lock;
    vif.awcache <= t.cache;
    vif.awprot <= t.prot;
    vif.awqos <= t.qos;
    vif.awuser <= t.user;
    vif.awatop <= t.atop;
  endtask

  task drive_w(axl_axi_txn t, int beat);
    vif.wvalid <= 1'b1;
    vif.wdata <= DW'(t.data[beat]);
    vif.wstrb <= (DW / 8)'(t.strb[beat]);
    vif.wlast <= (beat == int'(t.len));
    vif.wuser <= 1'b0;
  endtask

  function bit can_issue_read(axl_axi_txn t);
    if (mon.rd_outstanding >= agt.max_rd_outstanding) return 1'b0;
    if (mon.at_id_cnt[t.id] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function bit can_issue_write(axl_axi_txn t);
    if (mon.wr_outstanding >= agt.max_wr_outstanding) return 1'b0;
    if (mon.atomic_with_return(t) && (mon.rd_id_cnt[t.id] != 0)) return 1'b0;
    return 1'b1;
  endfunction

  task run();
    vif.arvalid <= 1'b0;
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.rready <= 1'b0;
    vif.bready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        drop_presented();
        axl_dv_skew();
        drive_idle();
        continue;
      end
      // Handshakes of this edge (the monitor records them).
      if ((ar_cur != null) && vif.arvalid && vif.arready) ar_cur = null;
      if ((aw_cur != null) && vif.awvalid && vif.awready) aw_cur = null;
      if (w_shown && vif.wvalid && vif.wready) begin
        w_shown = 1'b0;
        w_beat++;
        if (w_beat == w_cur.beats()) begin
          w_cur = null;
          w_beat = 0;
        end
      end
      axl_dv_skew();
      // AR
      if (ar_cur == null) begin
        if ((ar_q.size() != 0) && can_issue_read(ar_q[0]) && !roll(agt.valid_gap_pct)) begin
          ar_cur = ar_q.pop_front();
          mon.rd_id_cnt[ar_cur.id]++;
          mon.ar_sent_q.push_back(ar_cur);
          drive_ar(ar_cur);
        end else begin
          vif.arvalid <= 1'b0;
        end
      end
      // AW (its W burst is queued at once, so W may go with AW)
      if (aw_cur == null) begin
        if ((aw_q.size() != 0) && can_issue_write(aw_q[0]) && !roll(agt.valid_gap_pct)) begin
          aw_cur = aw_q.pop_front();
          if (mon.atomic_with_return(aw_cur)) mon.at_id_cnt[aw_cur.id]++;
          mon.aw_sent_q.push_back(aw_cur);
          mon.w_sent_q.push_back(aw_cur);
          w_q.push_back(aw_cur);
          drive_aw(aw_cur);
        end else begin
          vif.awvalid <= 1'b0;
        end
      end
      // W
      if (!w_shown) begin
        if ((w_cur == null) && (w_q.size() != 0)) begin
          w_cur = w_q.pop_front();
          w_beat = 0;
        end
        if ((w_cur != null) && !roll(agt.valid_gap_pct)) begin
          drive_w(w_cur, w_beat);
          w_shown = 1'b1;
        end else begin
          vif.wvalid <= 1'b0;
        end
      end
      // R and B backpressure
      vif.rready <= roll(agt.rready_pct);
      vif.bready <= roll(agt.bready_pct);
    end
  endtask
endclass
