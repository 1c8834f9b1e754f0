// -----------------------------------------------------------------------------------------------
// axl_axi_monitor -- completes the transactions of one AXI4 requester port.
// Function : samples every channel at the rising edge. AR and AW handshakes take the next
//            transaction the driver presented (in presentation order) into a per-ID queue of
//            outstanding requests; W beats are counted against the bursts in AW order; an R
//            beat goes to the oldest outstanding request of its RID (an atomic with a return
//            value if one is open for that ID, else a read); B to the oldest write of its BID.
//            Completed transactions go to done_mbx in completion order, with data, responses
//            and cycle stamps. A reset drops every open transaction.
// Timing   : R beats may interleave across IDs and arrive in any order across IDs; within an
//            ID they must follow AR order (a violation is reported as a wrong burst length).
// Handshakes: passive; never drives.
// -----------------------------------------------------------------------------------------------
class axl_axi_monitor #(
  parameter int DW = 128
);
  localparam int NID = 64;

  virtual axl_axi_if #(DW, 6, 5) vif;
  string  name;
  longint cyc;                      // rising edges of clk since start()
  mailbox #(axl_axi_txn) done_mbx;

  // Presentation order, pushed by the driver when a request first shows on its channel.
  axl_axi_txn ar_sent_q[$];
  axl_axi_txn aw_sent_q[$];
  axl_axi_txn w_sent_q[$];
  // Outstanding requests per ID, after their address handshake.
  axl_axi_txn rd_q[NID][$];         // reads waiting for R
  axl_axi_txn at_q[NID][$];         // atomics with a return value waiting for R
  axl_axi_txn wr_q[NID][$];         // writes and atomics waiting for B
  int         w_beat;               // beats seen of the oldest W burst
  int         rd_outstanding;       // AR handshake to last R beat
  int         wr_outstanding;       // AW handshake to completion (B, and R for atomics)
  int         rd_id_cnt[NID];       // reads presented or outstanding, per ID (driver +1)
  int         at_id_cnt[NID];       // atomics with return presented or outstanding, per ID
  int         n_open;               // queued with send() and not yet completed or dropped
  int unsigned n_errors;
  int unsigned n_rd_done;
  int unsigned n_wr_done;
  int unsigned n_dropped;

  function new(string name, virtual axl_axi_if #(DW, 6, 5) vif);
    this.name = name;
    this.vif = vif;
    done_mbx = new();
    cyc = 0;
    clear();
    n_open = 0;
    n_errors = 0;
    n_rd_done = 0;
    n_wr_done = 0;
    n_dropped = 0;
  endfunction

  function void err(string msg);
    n_errors++;
    $error("%s monitor: %s", name, msg);
  endfunction

  // Close a transaction that will never complete (reset).
  function void drop(axl_axi_txn t);
    if (!t.closed) begin
      t.closed = 1'b1;
      n_open--;
      n_dropped++;
    end
  endfunction

  function void clear();
    ar_sent_q.delete();
    aw_sent_q.delete();
    w_sent_q.delete();
    for (int i = 0; i < NID; i++) begin
      rd_q[i].delete();
      at_q[i].delete();
      wr_q[i].delete();
      rd_id_cnt[i] = 0;
      at_id_cnt[i] = 0;
    end
    w_beat = 0;
    rd_outstanding = 0;
    wr_outstanding = 0;
  endfunction

  // Drop everything open: the port was reset.
  function void reset_state();
    foreach (ar_sent_q[i]) drop(ar_sent_q[i]);
    foreach (aw_sent_q[i]) drop(aw_sent_q[i]);
    foreach (w_sent_q[i]) drop(w_sent_q[i]);
    for (int i = 0; i < NID; i++) begin
      foreach (rd_q[i][j]) drop(rd_q[i][j]);
      foreach (at_q[i][j]) drop(at_q[i][j]);
      foreach (wr_q[i][j]) drop(wr_q[i][j]);
    end
    clear();
  endfunction

  function bit atomic_with_return(axl_axi_txn t);
    return t.is_atomic() && (t.r_beats() != 0);
  endfunction

  task complete(axl_axi_txn t);
    t.t_done = cyc;
    t.closed = 1'b1;
    n_open--;
    if (t.kind == axl_axi_txn::AXL_RD) n_rd_done++;
    else n_wr_done++;
    done_mbx.put(t);
  endtask

  // A write completes when its B has arrived and, for an atomic with a return value, all of
  // its R beats.
  task try_complete_write(axl_axi_txn t);
    if (t.resp.size() == 0) return;
    if (atomic_with_return(t) && (t.atomic_rdata.size() < t.r_beats())) return;
    wr_outstanding--;
    complete(t);
  endtask

  task on_ar();
    axl_axi_txn t;
    if (ar_sent_q.size() == 0) begin
      err($sformatf("AR handshake id=%0d with no request presented", vif.arid));
      return;
    end
    t = ar_sent_q.pop_front();
    if ((vif.arid != t.id) || (vif.araddr != t.addr) || (vif.arlen != t.len))
      err($sformatf(
          "AR on the bus (id=%0d addr=%h len=%0d) differs from %s",
          vif.arid,
          vif.araddr,
          vif.arlen,
          t.sprint()
          ));
    t.t_addr = cyc;
    t.data.delete();
    t.resp.delete();
    rd_q[t.id].push_back(t);
    rd_outstanding++;
  endtask

  task on_aw();
    axl_axi_txn t;
    if (aw_sent_q.size() == 0) begin
      err($sformatf("AW handshake id=%0d with no request presented", vif.awid));
      return;
    end
    t = aw_sent_q.pop_front();
    if ((vif.awid != t.id) || (vif.awaddr != t.addr) || (vif.awlen != t.len))
      err($sformatf(
          "AW on the bus (id=%0d addr=%h len=%0d) differs from %s",
          vif.awid,
          vif.awaddr,
          vif.awlen,
          t.sprint()
          ));
    t.t_addr = cyc;
    t.resp.delete();
    t.atomic_rdata.delete();
    t.atomic_rdata_resp = AXL_DV_OKAY;
    wr_q[t.id].push_back(t);
    if (atomic_with_return(t)) at_q[t.id].push_back(t);
    wr_outstanding++;
  endtask

  task on_w();
    axl_axi_txn t;
    if (w_sent_q.size() == 0) begin
      err("W beat with no write presented");
      return;
    end
    t = w_sent_q[0];
    w_beat++;
    if (vif.wlast != (w_beat == t.beats()))
      err($sformatf("WLAST=%0d on beat %0d of %s", vif.wlast, w_beat, t.sprint()));
    if (w_beat == t.beats()) begin
      t.t_first = cyc;
      void'(w_sent_q.pop_front());
      w_beat = 0;
    end
  endtask

  task on_r();
    axl_axi_txn t;
    int id;
    id = int'(vif.rid);
    if (at_q[id].size() != 0) begin
      t = at_q[id][0];
      t.atomic_rdata.push_back(128'(vif.rdata));
      if (vif.rresp > t.atomic_rdata_resp) t.atomic_rdata_resp = vif.rresp;
      if (vif.rlast != (t.atomic_rdata.size() == t.r_beats()))
        err($sformatf(
            "RLAST=%0d on atomic R beat %0d of %s", vif.rlast, t.atomic_rdata.size(), t.sprint()));
      if (t.atomic_rdata.size() == t.r_beats()) begin
        void'(at_q[id].pop_front());
        at_id_cnt[id]--;
        try_complete_write(t);
      end
      return;
    end
    if (rd_q[id].size() == 0) begin
      err($sformatf("R beat id=%0d with no read outstanding for that ID", id));
      return;
    end
    t = rd_q[id][0];
    if (t.data.size() == 0) t.t_first = cyc;
    t.data.push_back(128'(vif.rdata));
    t.resp.push_back(vif.rresp);
    if (vif.rlast != (t.data.size() == t.beats()))
      err($sformatf("RLAST=%0d on R beat %0d of %s", vif.rlast, t.data.size(), t.sprint()));
    if (t.data.size() == t.beats()) begin
      void'(rd_q[id].pop_front());
      rd_id_cnt[id]--;
      rd_outstanding--;
      complete(t);
    end
  endtask

  task on_b();
    axl_axi_txn t;
    int id;
    id = int'(vif.bid);
    if (wr_q[id].size() == 0) begin
      err($sformatf("B id=%0d with no write outstanding for that ID", id));
      return;
    end
    t = wr_q[id].pop_front();
    foreach (w_sent_q[i])
      if (w_sent_q[i] == t) err($sformatf("B before the last W beat of %s", t.sprint()));
    t.resp.push_back(vif.bresp);
    try_complete_write(t);
  endtask

  task run();
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (vif.rst_n !== 1'b1) begin
        reset_state();
        continue;
      end
      // Address before data before responses: a W beat may share the edge of its AW.
      if (vif.arvalid && vif.arready) on_ar();
      if (vif.awvalid && vif.awready) on_aw();
      if (vif.wvalid && vif.wready) on_w();
      if (vif.rvalid && vif.rready) on_r();
      if (vif.bvalid && vif.bready) on_b();
    end
  endtask
endclass
