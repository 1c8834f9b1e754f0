// -----------------------------------------------------------------------------------------------
// axl_scoreboard -- end-to-end checker of one requester port of Axial-L2C.
// Function : takes every completed transaction of its port from the agent, checks its response
//            codes against the reference model, records completed writes in the model and checks
//            every read byte against the model's set of legal values. Never checks hit or miss.
//            Order within an ID: the monitor gives each R beat and each B to the oldest open
//            request of its ID, as AXI defines, so a response that overtakes an older one of its
//            ID shows here as wrong data, a wrong beat count or a wrong response code (the tests
//            mix slow and fast responses, e.g. misses and errors, on one ID for that). The match
//            against the send order below is a consistency check of that bookkeeping.
//            Atomics: BRESP and RRESP of their R beats; the original value an atomic returned
//            is checked against the legal values once every racing write is known. Exclusives:
//            EXOKAY of reads, and the success rules of exclusive writes (reference model).
// Latency  : a read is checked once every write sent (on any port) up to a few cycles after
//            its last R beat has completed, so that all writes that could race with it are
//            known with their handshake times.
// Handshake: note_sent() before each agent send(); run() consumes the agent's done mailbox;
//            check_pending() is called periodically and at drain points.
// -----------------------------------------------------------------------------------------------
class axl_scoreboard;
  localparam int unsigned MARGIN = 4;  // cycles of slack between agents' time stamps
  localparam int unsigned MAX_PRINT = 20;  // error messages printed per port

  int                    port;
  int                    dw_bytes;
  axl_ref_model          model;
  axl_coverage           cov;
  axl_scoreboard         peers[$];          // every port's scoreboard (this one included)
  mailbox #(axl_axi_txn) in_mbx;

  axl_axi_txn            rdq[64][$];        // reads sent, per ID, in send order
  longint                rd_sent[64][$];    // their send cycles
  axl_axi_txn            wrq[64][$];        // writes sent, per ID, in send order
  longint                wr_sent[64][$];    // their send cycles
  axl_axi_txn            pending[$];        // completed reads not yet checked
  axl_axi_txn            pend_at[$];        // completed atomics whose return is not checked
  int                    pend_at_tag[$];    // their history records
  int unsigned           n_out_rd;
  int unsigned           n_out_wr;

  // Results
  int unsigned errors;
  int unsigned n_rd_checked;
  int unsigned n_wr_checked;
  longint unsigned n_bytes_checked;
  int unsigned n_raced_bytes;
  int unsigned n_at_checked;
  bit          enabled;                     // 0 while the design is held in reset

  function new(int port_idx, int bus_bytes, axl_ref_model m, axl_coverage c,
               mailbox#(axl_axi_txn) mbx);
    port = port_idx;
    dw_bytes = bus_bytes;
    model = m;
    cov = c;
    in_mbx = mbx;
    errors = 0;
    n_rd_checked = 0;
    n_wr_checked = 0;
    n_bytes_checked = 0;
    n_raced_bytes = 0;
    n_at_checked = 0;
    n_out_rd = 0;
    n_out_wr = 0;
    enabled = 1'b1;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= MAX_PRINT) $display("ERROR: scoreboard port %0d: %s", port, msg);
  endfunction

  function int unsigned outstanding();
    return n_out_rd + n_out_wr;
  endfunction

  // Oldest send cycle of a write still outstanding on this port (max if none)
  function longint oldest_write_sent();
    longint m;
    m = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int i = 0; i < 64; i++) begin
      if (wr_sent[i].size() > 0 && wr_sent[i][0] < m) m = wr_sent[i][0];
    end
    return m;
  endfunction

  // Record a transaction about to be sent
  function void note_sent(axl_axi_txn t, longint cycle);
    if (t.kind == axl_axi_txn::AXL_WR) begin
      model.open_write(t);
      wrq[t.id].push_back(t);
      wr_sent[t.id].push_back(cycle);
      n_out_wr++;
    end else begin
      rdq[t.id].push_back(t);
      rd_sent[t.id].push_back(cycle);
      n_out_rd++;
    end
  endfunction

  // Same transaction? (the completion may be the sent object or a copy of it)
  static function bit same_txn(axl_axi_txn a, axl_axi_txn b);
    if (a == b) return 1'b1;
    if (a.kind != b.kind || a.addr != b.addr || a.len != b.len || a.size != b.size) return 1'b0;
    if (a.burst != b.burst || a.id != b.id) return 1'b0;
    if (a.kind == axl_axi_txn::AXL_WR && a.data.size() > 0 && b.data.size() > 0) begin
      if (a.data[0] != b.data[0]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Match a completion with the oldest sent transaction of its ID and kind
  function bit match_order(axl_axi_txn t, output longint sent);
    axl_axi_txn q[$];
    int         idx;
    int         n_older;
    sent = 0;
    idx = -1;
    if (t.kind == axl_axi_txn::AXL_WR) q = wrq[t.id];
    else q = rdq[t.id];
    foreach (q[i]) begin
      if (same_txn(q[i], t)) begin
        idx = i;
        break;
      end
    end
    if (idx < 0) begin
      error($sformatf("completion that was never sent (or completed twice): %s", t.sprint()));
      return 1'b0;
    end
    // Older writes of the ID that have their B are atomics still waiting for R beats: they
    // complete later than their B, so only older writes without a B are out of order.
    n_older = 0;
    for (int i = 0; i < idx; i++) begin
      if (t.kind != axl_axi_txn::AXL_WR || q[i].resp.size() == 0) n_older++;
    end
    if (n_older != 0) begin
      error($sformatf(
            "%s response out of order within ID %0d: %0d older transactions open: %s",
            (t.kind == axl_axi_txn::AXL_WR) ? "B" : "R",
            t.id,
            n_older,
            t.sprint()
            ));
    end
    if (t.kind == axl_axi_txn::AXL_WR) begin
      model.close_write(wrq[t.id][idx]);
      sent = wr_sent[t.id][idx];
      wrq[t.id].delete(idx);
      wr_sent[t.id].delete(idx);
      n_out_wr--;
    end else begin
      sent = rd_sent[t.id][idx];
      rdq[t.id].delete(idx);
      rd_sent[t.id].delete(idx);
      n_out_rd--;
    end
    return 1'b1;
  endfunction

  // Process one completed transaction
  function void process(axl_axi_txn t);
    longint   sent;
    bit [1:0] exp;
    bit       excl_wr;
    bit       exok;
    bit       rd_err;
    bit       at_ok;
    string    why;
    if (!match_order(t, sent)) return;
    t.port = port;
    if (cov != null) cov.sample_done(t);
    if (t.kind == axl_axi_txn::AXL_WR) begin
      exp = model.write_resp(t, dw_bytes);
      // an exclusive write the monitor serves: OKAY or EXOKAY, decided by the model's rules
      excl_wr = t.lock && model.excl_enabled && model.excl_served(t) && (exp == 2'b00) &&
                !model.is_atomic(t);
      if (t.resp.size() < 1) begin
        error($sformatf("write completed without BRESP: %s", t.sprint()));
      end else if (excl_wr) begin
        if (t.resp[0] != 2'b00 && t.resp[0] != 2'b01) begin
          error($sformatf(
                "BRESP %0d of an exclusive write, expected 0 or 1: %s", t.resp[0], t.sprint()));
        end else begin
          why = model.excl_write_check(t, dw_bytes);
          if (why != "") error($sformatf("%s: %s", why, t.sprint()));
        end
      end else if (t.resp[0] != exp) begin
        error($sformatf("BRESP %0d, expected %0d: %s", t.resp[0], exp, t.sprint()));
      end
      // Atomics with a return value: every R beat carries the BRESP code
      if (model.atomic_has_rdata(t)) begin
        if (t.atomic_rdata.size() != int'(t.r_beats())) begin
          error($sformatf(
                "atomic returned %0d R beats, expected %0d: %s",
                t.atomic_rdata.size(),
                t.r_beats(),
                t.sprint()
                ));
        end
        if (t.atomic_rdata_resp != exp) begin
          error($sformatf(
                "atomic R response %0d, expected %0d: %s", t.atomic_rdata_resp, exp, t.sprint()));
        end
      end
      if (model.is_atomic(t) && model.atomics_enabled && exp == 2'b00) begin
        // an atomic answered with an error (reported above) has no original value to enter
        at_ok = (t.resp.size() > 0) && (t.resp[0] == 2'b00);
        if (model.atomic_has_rdata(t) && t.atomic_rdata_resp != 2'b00) at_ok = 1'b0;
        if (!at_ok) begin
        end else if (model.atomic_has_rdata(t)) begin
          pend_at.push_back(t);
          pend_at_tag.push_back(model.apply_atomic_observed(t, dw_bytes));
        end else begin
          model.defer_store(t);
        end
      end else if (!excl_wr) begin
        model.apply_write(t, dw_bytes);
      end
      n_wr_checked++;
    end else begin
      // an exclusive read answered EXOKAY takes a reservation (in completion order)
      exok = t.lock && (t.resp.size() > 0);
      foreach (t.resp[i]) if (t.resp[i] != 2'b01) exok = 1'b0;
      // one answered with an error (SLVERR or DECERR on a beat) takes no reservation
      rd_err = 1'b0;
      foreach (t.resp[i]) if (t.resp[i][1]) rd_err = 1'b1;
      if (exok) model.excl_read_done(t);
      else if (t.lock && rd_err) model.excl_read_err(t);
      pending.push_back(t);
    end
  endfunction

  // Check one read against the model
  function void check_read(axl_axi_txn t);
    bit [39:0] a;
    bit [39:0] ba;
    bit [15:0] lanes;
    bit [1:0]  exp;
    bit [7:0]  vals[$];
    bit [7:0]  got;
    bit        ok;
    int        bad;
    bad = 0;
    if (t.data.size() != int'(t.len) + 1 || t.resp.size() != int'(t.len) + 1) begin
      error($sformatf(
            "read returned %0d beats / %0d responses, expected %0d: %s",
            t.data.size(),
            t.resp.size(),
            int'(t.len) + 1,
            t.sprint()
            ));
      return;
    end
    for (int b = 0; b <= int'(t.len); b++) begin
      a = axl_ref_model::beat_addr(t.addr, t.len, t.size, t.burst, b);
      exp = model.read_beat_resp(t, b, dw_bytes);
      if (t.resp[b] != exp) begin
        error(
          $sformatf(
          "RRESP %0d on beat %0d (addr %010h), expected %0d: %s", t.resp[b], b, a, exp, t.sprint()
          ));
        continue;
      end
      if (exp != 2'b00 && exp != 2'b01) continue;  // data of an error beat is not defined
      lanes = axl_ref_model::beat_lanes(a, t.size, dw_bytes);
      for (int i = 0; i < dw_bytes; i++) begin
        if (!lanes[i]) continue;
        ba = axl_ref_model::lane_addr(a, i, dw_bytes);
        model.legal_values(ba, t.t_addr, t.t_done, vals);
        got = t.data[b][8*i+:8];
        ok = 1'b0;
        foreach (vals[k]) if (vals[k] == got) ok = 1'b1;
        if (vals.size() > 1) begin
          n_raced_bytes++;
          if (cov != null) cov.sample_race(axl_coverage::RACE_CROSS_PORT_BYTES);
        end
        n_bytes_checked++;
        if (model.vals_wild) ok = 1'b1;  // a raced AtomicStore: any value
        if (!ok) begin
          bad++;
          if (bad <= 4) begin
            error($sformatf(
                  "read data byte %010h = %02h, legal %p (beat %0d lane %0d): %s",
                  ba,
                  got,
                  vals,
                  b,
                  i,
                  t.sprint()
                  ));
          end
        end
      end
    end
    n_rd_checked++;
  endfunction

  // Check the reads whose racing writes are all known. force: check all (design quiescent).
  function void check_pending(bit force_all);
    longint oldest;
    axl_axi_txn keep[$];
    axl_axi_txn keep_at[$];
    int keep_tag[$];
    string why;
    model.settle_stores(force_all, dw_bytes);
    oldest = model.oldest_pending_store();
    foreach (peers[i]) begin
      longint o;
      o = peers[i].oldest_write_sent();
      if (o < oldest) oldest = o;
    end
    foreach (pend_at[i]) begin
      if (force_all || pend_at[i].t_done + MARGIN < oldest) begin
        why = model.atomic_check_orig(pend_at[i], dw_bytes, pend_at_tag[i]);
        if (why != "") error($sformatf("%s: %s", why, pend_at[i].sprint()));
        n_at_checked++;
      end else begin
        keep_at.push_back(pend_at[i]);
        keep_tag.push_back(pend_at_tag[i]);
      end
    end
    pend_at = keep_at;
    pend_at_tag = keep_tag;
    foreach (pending[i]) begin
      if (force_all || pending[i].t_done + MARGIN < oldest) check_read(pending[i]);
      else keep.push_back(pending[i]);
    end
    pending = keep;
  endfunction

  task run();
    axl_axi_txn t;
    forever begin
      in_mbx.get(t);
      if (enabled) process(t);
    end
  endtask

  // Drop everything in flight (reset of the design under traffic)
  function void reset();
    axl_axi_txn t;
    while (in_mbx.try_get(
      t
    )) begin
    end
    for (int i = 0; i < 64; i++) begin
      rdq[i].delete();
      rd_sent[i].delete();
      wrq[i].delete();
      wr_sent[i].delete();
    end
    pending.delete();
    pend_at.delete();
    pend_at_tag.delete();
    n_out_rd = 0;
    n_out_wr = 0;
  endfunction

  // Final check: nothing left open
  function void final_check();
    if (outstanding() != 0) begin
      error($sformatf("%0d reads and %0d writes never completed", n_out_rd, n_out_wr));
    end
    if (pending.size() != 0) error($sformatf("%0d reads never checked", pending.size()));
    if (pend_at.size() != 0) error($sformatf("%0d atomic returns never checked", pend_at.size()));
  endfunction

  function void report();
    $display("scoreboard port %0d: %0d reads (%0d bytes, %0d raced), %0d writes, %0d errors", port,
             n_rd_checked, n_bytes_checked, n_raced_bytes, n_wr_checked, errors);
    if (n_at_checked != 0) $display("scoreboard port %0d: %0d atomic returns", port, n_at_checked);
  endfunction
endclass
