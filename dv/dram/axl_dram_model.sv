// -----------------------------------------------------------------------------------------------
// axl_dram_model -- AXI4 subordinate model of the DRAM behind one manager port of the cache.
// Function : sparse byte memory (a never-written byte reads axl_dv_init_byte(address)); INCR,
//            WRAP and FIXED bursts by axl_dv_beat_addr. A read takes its data (and poison marks)
//            at its AR handshake; a write changes memory at its B handshake, so a read whose AR
//            comes before the B of a write to its bytes returns the old data. A read is served
//            'latency' cycles after its AR; a write's B 'latency' plus a random 0..b_delay_max
//            cycles after its AW and last W beat. With 'reorder' any request whose time has come
//            may go next (random pick), in order within an ID; else in arrival order. One R beat
//            and one B per cycle, bursts not interleaved; W one beat per cycle in AW order (W may
//            come before its AW). ready_pct backpressures AR, AW and W (wr_ready_pct, when set,
//            AW and W alone: a slowed write channel); resp_gap_pct idles R and B. Errors: add_error() ranges (SLVERR or DECERR on R beats and/or B), rand_err_pct
//            per burst; a write answered with an error is not performed. Poison: bytes written
//            with WUSER=1 are marked (a clean write clears them); a read beat covering a marked
//            byte returns SLVERR. Counters of beats, ARs and AWs (with AWUSER) per line,
//            overlaps of requests to one line, and the busy window; read bandwidth = rd_beats /
//            (rd_last_cycle - rd_first_cycle + 1).
// Timing   : samples at the rising edge of clk, drives axl_dv_skew after it.
// Handshakes: AXI4 subordinate.
// -----------------------------------------------------------------------------------------------
class axl_dram_model #(
  parameter int DW = 128
);
  localparam int NB = DW / 8;

  typedef struct packed {
    bit [DW-1:0]   data;
    bit [NB-1:0]   strb;
    bit            last;
    bit            user;
  } wbeat_t;

  // One request. A read carries the data and poison of its beats, taken at its AR handshake; a
  // write carries its W beats until its B handshake applies them.
  typedef struct {
    bit [5:0]    id;
    bit [39:0]   addr;
    bit [7:0]    len;
    bit [2:0]    size;
    bit [1:0]    burst;
    bit [1:0]    err;       // injected response of the whole burst (OKAY: none)
    longint      ready_at;  // first edge its response may handshake
    bit [DW-1:0] rdata[$];  // read: data of each beat at the AR handshake
    bit          rpois[$];  // read: a beat covers a poisoned byte
    wbeat_t      wbeats[$]; // write: its W beats
  } req_t;

  typedef struct packed {
    bit [39:0] lo;
    bit [39:0] hi;
    bit [1:0]  resp;
    bit        on_read;
    bit        on_write;
  } err_range_t;

  string                         name;
  virtual axl_axi_if #(DW, 6, 3) vif;

  // knobs
  int latency = 100;
  int b_delay_max = 24;  // largest random extra delay of a B beyond latency (0: none)
  bit reorder = 1'b0;
  int ready_pct = 100;
  int wr_ready_pct = -1;  // AW and W backpressure alone (-1: ready_pct, as AR)
  int resp_gap_pct = 0;
  int rand_err_pct = 0;

  // contents
  bit [7:0] mem[bit [39:0]];
  bit       poison[bit [39:0]];
  err_range_t err_ranges[$];

  // counters
  int unsigned rd_beats;
  int unsigned wr_beats;
  int unsigned rd_bursts;
  int unsigned wr_bursts;
  int unsigned n_ar;           // AR handshakes
  int unsigned n_aw;           // AW handshakes
  int unsigned rd_err_beats;   // R beats answered with an error
  int unsigned wr_err_bursts;  // B answered with an error
  int unsigned n_errors;       // protocol errors seen from the manager
  longint      first_cycle;    // first R or W beat since the counters were cleared (-1: none)
  longint      last_cycle;     // last R or W beat
  longint      rd_first_cycle; // first R beat since the counters were cleared (-1: none)
  longint      rd_last_cycle;  // last R beat
  longint      cyc;
  // per line address (address bits 39:6) of the first byte of a burst
  int unsigned ar_per_line[bit [33:0]];  // AR handshakes
  int unsigned aw_per_line[bit [33:0]];  // AW handshakes
  bit [2:0]    aw_user[bit [33:0]][$];    // AWUSER (partition) of each AW handshake
  // Requests to a line that overlap others to it (AR handshake to last R beat for a read, AW
  // handshake to B handshake for a write). AXI orders none of these across IDs.
  int unsigned n_rd_over_wr;   // AR of a line while a write of it has no B
  int unsigned n_wr_over_wr;   // AW of a line while another write of it has no B
  int unsigned n_wr_over_rd;   // AW of a line while a read of it has not ended
  int          wr_open[bit [33:0]];
  int          rd_open[bit [33:0]];

  // state
  req_t   rd_pend[$];          // accepted reads, arrival order
  req_t   aw_pend[$];          // accepted AWs waiting for their W beats
  wbeat_t w_pend[$];           // W beats not yet matched to an AW
  int     w_idx;               // beats matched of aw_pend[0]
  req_t   b_pend[$];           // completed writes waiting for B
  bit     r_busy;              // a burst is on R
  req_t   r_cur;
  int     r_beat;
  bit     r_shown;
  bit     b_shown;
  req_t   b_cur;

  function new(string name, virtual axl_axi_if #(DW, 6, 3) vif);
    this.name = name;
    this.vif = vif;
    cyc = 0;
    n_errors = 0;
    clear_counters();
    reset_state();
  endfunction

  function void clear_counters();
    rd_beats = 0;
    wr_beats = 0;
    rd_bursts = 0;
    wr_bursts = 0;
    n_ar = 0;
    n_aw = 0;
    rd_err_beats = 0;
    wr_err_bursts = 0;
    first_cycle = -1;
    last_cycle = -1;
    rd_first_cycle = -1;
    rd_last_cycle = -1;
    ar_per_line.delete();
    aw_per_line.delete();
    aw_user.delete();
    n_rd_over_wr = 0;
    n_wr_over_wr = 0;
    n_wr_over_rd = 0;
  endfunction

  // Requests in flight are dropped (with their unapplied write data); memory is kept.
  function void reset_state();
    rd_pend.delete();
    aw_pend.delete();
    w_pend.delete();
    b_pend.delete();
    wr_open.delete();
    rd_open.delete();
    w_idx = 0;
    r_busy = 1'b0;
    r_beat = 0;
    r_shown = 1'b0;
    b_shown = 1'b0;
  endfunction

  function void add_error(bit [39:0] lo, bit [39:0] hi, bit [1:0] resp, bit on_read, bit on_write);
    err_range_t e;
    e.lo = lo;
    e.hi = hi;
    e.resp = resp;
    e.on_read = on_read;
    e.on_write = on_write;
    err_ranges.push_back(e);
  endfunction

  function void clear_errors();
    err_ranges.delete();
  endfunction

  function bit [7:0] peek(bit [39:0] a);
    if (mem.exists(a)) return mem[a];
    return axl_dv_init_byte(a);
  endfunction

  function void poke(bit [39:0] a, bit [7:0] v);
    mem[a] = v;
  endfunction

  // Requests of line l in flight: reads from AR to last R beat, writes from AW to B
  function int writes_open(bit [33:0] l);
    if (!wr_open.exists(l)) return 0;
    return wr_open[l];
  endfunction

  function int reads_open(bit [33:0] l);
    if (!rd_open.exists(l)) return 0;
    return rd_open[l];
  endfunction

  // Requests accepted and not yet answered (reads up to the last R beat, writes up to the B)
  function int unsigned n_in_flight();
    return rd_pend.size() + int'(r_busy) + aw_pend.size() + b_pend.size() + int'(b_shown);
  endfunction

  function bit roll(int pct);
    if (pct <= 0) return 1'b0;
    if (pct >= 100) return 1'b1;
    return ($urandom_range(99) < pct);
  endfunction

  function void err(string msg);
    n_errors++;
    $error("%s DRAM model: %s", name, msg);
  endfunction

  // Error response of a range of bytes from the error ranges (OKAY if none matches).
  function bit [1:0] range_err(bit [39:0] lo, bit [39:0] hi, bit rd);
    foreach (err_ranges[i]) begin
      if ((rd ? err_ranges[i].on_read : err_ranges[i].on_write) &&
          (lo <= err_ranges[i].hi) && (hi >= err_ranges[i].lo))
        return err_ranges[i].resp;
    end
    return AXL_DV_OKAY;
  endfunction

  function bit [1:0] rand_err();
    if (!roll(rand_err_pct)) return AXL_DV_OKAY;
    return ($urandom_range(1) != 0) ? AXL_DV_SLVERR : AXL_DV_DECERR;
  endfunction

  // Lowest and highest byte address a burst touches.
  function void burst_span(req_t q, output bit [39:0] lo, output bit [39:0] hi);
    bit [39:0] ba;
    bit [39:0] top;
    lo = '1;
    hi = '0;
    for (int b = 0; b <= int'(q.len); b++) begin
      ba = axl_dv_beat_addr(q.addr, q.len, q.size, q.burst, b);
      top = (ba & ~((40'd1 << q.size) - 40'd1)) + (40'd1 << q.size) - 40'd1;
      if (ba < lo) lo = ba;
      if (top > hi) hi = top;
    end
  endfunction

  function void note_beat();
    if (first_cycle < 0) first_cycle = cyc;
    last_cycle = cyc;
  endfunction

  // Take a read and the memory content of its beats at its AR handshake
  function req_t take_ar();
    req_t        q;
    bit [39:0]   ba;
    bit [39:0]   a;
    bit [NB-1:0] lanes;
    bit [DW-1:0] d;
    bit          pois;
    bit [33:0]   l;
    q.id = vif.arid;
    q.addr = vif.araddr;
    q.len = vif.arlen;
    q.size = vif.arsize;
    q.burst = vif.arburst;
    q.err = rand_err();
    q.ready_at = cyc + longint'(latency);
    if ((1 << q.size) > NB) err($sformatf("AR size %0d above the bus width", q.size));
    for (int b = 0; b <= int'(q.len); b++) begin
      ba = axl_dv_beat_addr(q.addr, q.len, q.size, q.burst, b);
      lanes = NB'(axl_dv_lanes(ba, q.size, DW));
      d = '0;
      pois = 1'b0;
      for (int i = 0; i < NB; i++) begin
        if (lanes[i]) begin
          a = (ba & ~(40'(NB) - 40'd1)) + 40'(i);
          d[8 * i +: 8] = peek(a);
          if (poison.exists(a)) pois = 1'b1;
        end
      end
      q.rdata.push_back(d);
      q.rpois.push_back(pois);
    end
    l = q.addr[39:6];
    n_ar++;
    if (!ar_per_line.exists(l)) ar_per_line[l] = 0;
    ar_per_line[l]++;
    if (writes_open(l) > 0) n_rd_over_wr++;
    rd_open[l] = reads_open(l) + 1;
    return q;
  endfunction

  function req_t take_aw();
    req_t       q;
    bit [39:0]  lo;
    bit [39:0]  hi;
    bit [33:0]  l;
    q.id = vif.awid;
    q.addr = vif.awaddr;
    q.len = vif.awlen;
    q.size = vif.awsize;
    q.burst = vif.awburst;
    burst_span(q, lo, hi);
    q.err = range_err(lo, hi, 1'b0);
    if (q.err == AXL_DV_OKAY) q.err = rand_err();
    q.ready_at = 0;
    if ((1 << q.size) > NB) err($sformatf("AW size %0d above the bus width", q.size));
    l = q.addr[39:6];
    n_aw++;
    if (!aw_per_line.exists(l)) aw_per_line[l] = 0;
    aw_per_line[l]++;
    aw_user[l].push_back(vif.awuser);
    if (writes_open(l) > 0) n_wr_over_wr++;
    if (reads_open(l) > 0) n_wr_over_rd++;
    wr_open[l] = writes_open(l) + 1;
    return q;
  endfunction

  // Match W beats to the AWs they belong to (AW order) and check them; a write with all its
  // beats waits for its B, which applies them.
  function void match_writes();
    wbeat_t      w;
    bit [39:0]   ba;
    bit [NB-1:0] lanes;
    while ((aw_pend.size() != 0) && (w_pend.size() != 0)) begin
      w = w_pend.pop_front();
      ba = axl_dv_beat_addr(aw_pend[0].addr, aw_pend[0].len, aw_pend[0].size, aw_pend[0].burst,
                            w_idx);
      lanes = NB'(axl_dv_lanes(ba, aw_pend[0].size, DW));
      if ((w.strb & ~lanes) != '0)
        err($sformatf("WSTRB %h outside the lanes %h of beat %0d at %h", w.strb, lanes, w_idx, ba));
      if (w.last != (w_idx == int'(aw_pend[0].len)))
        err($sformatf(
            "WLAST=%0d on beat %0d of a %0d-beat burst at %h",
            w.last,
            w_idx,
            int'(aw_pend[0].len) + 1,
            aw_pend[0].addr
            ));
      aw_pend[0].wbeats.push_back(w);
      if (w_idx == int'(aw_pend[0].len)) begin
        aw_pend[0].ready_at = cyc + longint'(latency);
        if (b_delay_max > 0) aw_pend[0].ready_at += longint'($urandom_range(b_delay_max, 0));
        b_pend.push_back(aw_pend[0]);
        void'(aw_pend.pop_front());
        w_idx = 0;
        wr_bursts++;
      end else begin
        w_idx++;
      end
    end
  endfunction

  // Perform a write at its B handshake (nothing if it is answered with an error)
  function void apply_write(req_t q);
    bit [39:0]   ba;
    bit [39:0]   a;
    bit [NB-1:0] lanes;
    bit [33:0]   l;
    l = q.addr[39:6];
    if (writes_open(l) > 0) wr_open[l]--;
    if (q.err != AXL_DV_OKAY) return;
    foreach (q.wbeats[b]) begin
      ba = axl_dv_beat_addr(q.addr, q.len, q.size, q.burst, b);
      lanes = NB'(axl_dv_lanes(ba, q.size, DW));
      for (int i = 0; i < NB; i++) begin
        if (q.wbeats[b].strb[i] && lanes[i]) begin
          a = (ba & ~(40'(NB) - 40'd1)) + 40'(i);
          mem[a] = q.wbeats[b].data[8 * i +: 8];
          if (q.wbeats[b].user) poison[a] = 1'b1;
          else if (poison.exists(a)) poison.delete(a);
        end
      end
    end
  endfunction

  // Index of the next request to serve in a queue, or -1: its time has come and no older one
  // of its ID waits. Without reorder only the oldest may go.
  function int pick(ref req_t qs[$]);
    int  cand[$];
    bit  seen[64];
    if (qs.size() == 0) return -1;
    if (!reorder) return (qs[0].ready_at <= cyc + 1) ? 0 : -1;
    for (int i = 0; i < 64; i++) seen[i] = 1'b0;
    foreach (qs[i]) begin
      if (!seen[qs[i].id]) begin
        seen[qs[i].id] = 1'b1;
        if (qs[i].ready_at <= cyc + 1) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  task drive_r_beat();
    bit [39:0]   ba;
    bit [1:0]    resp;
    bit [39:0]   top;
    ba = axl_dv_beat_addr(r_cur.addr, r_cur.len, r_cur.size, r_cur.burst, r_beat);
    top = (ba & ~((40'd1 << r_cur.size) - 40'd1)) + (40'd1 << r_cur.size) - 40'd1;
    resp = r_cur.err;
    if (resp == AXL_DV_OKAY) resp = range_err(ba, top, 1'b1);
    if ((resp == AXL_DV_OKAY) && r_cur.rpois[r_beat]) resp = AXL_DV_SLVERR;
    vif.rvalid <= 1'b1;
    vif.rid <= r_cur.id;
    vif.rdata <= r_cur.rdata[r_beat];
    vif.rresp <= resp;
    vif.rlast <= (r_beat == int'(r_cur.len));
    if (resp != AXL_DV_OKAY) rd_err_beats++;
  endtask

  task drive_idle();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
  endtask

  task start();
    fork
      run();
    join_none
  endtask

  task run();
    int     i;
    wbeat_t w;
    bit [33:0] l;
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (vif.rst_n !== 1'b1) begin
        reset_state();
        axl_dv_skew();
        drive_idle();
        continue;
      end
      // sample the handshakes of this edge; a read accepted at the edge of a B takes the data
      // from before that write
      if (vif.arvalid && vif.arready) rd_pend.push_back(take_ar());
      if (vif.awvalid && vif.awready) aw_pend.push_back(take_aw());
      if (vif.wvalid && vif.wready) begin
        w.data = vif.wdata;
        w.strb = vif.wstrb;
        w.last = vif.wlast;
        w.user = vif.wuser[0];
        w_pend.push_back(w);
        wr_beats++;
        note_beat();
      end
      match_writes();
      if (r_shown && vif.rvalid && vif.rready) begin
        r_shown = 1'b0;
        rd_beats++;
        note_beat();
        if (rd_first_cycle < 0) rd_first_cycle = cyc;
        rd_last_cycle = cyc;
        if (r_beat == int'(r_cur.len)) begin
          r_busy = 1'b0;
          rd_bursts++;
          l = r_cur.addr[39:6];
          if (reads_open(l) > 0) rd_open[l]--;
        end else begin
          r_beat++;
        end
      end
      if (b_shown && vif.bvalid && vif.bready) begin
        b_shown = 1'b0;
        apply_write(b_cur);
      end
      axl_dv_skew();
      // R: continue the burst on R, or start the next one that may go
      if (!r_shown) begin
        if (!r_busy) begin
          i = pick(rd_pend);
          if (i >= 0) begin
            r_cur = rd_pend[i];
            rd_pend.delete(i);
            r_busy = 1'b1;
            r_beat = 0;
          end
        end
        if (r_busy && !roll(resp_gap_pct)) begin
          drive_r_beat();
          r_shown = 1'b1;
        end else begin
          vif.rvalid <= 1'b0;
        end
      end
      // B
      if (!b_shown) begin
        i = roll(resp_gap_pct) ? -1 : pick(b_pend);
        if (i >= 0) begin
          b_cur = b_pend[i];
          b_pend.delete(i);
          vif.bvalid <= 1'b1;
          vif.bid <= b_cur.id;
          vif.bresp <= b_cur.err;
          if (b_cur.err != AXL_DV_OKAY) wr_err_bursts++;
          b_shown = 1'b1;
        end else begin
          vif.bvalid <= 1'b0;
        end
      end
      // backpressure
      vif.arready <= roll(ready_pct);
      vif.awready <= roll((wr_ready_pct < 0) ? ready_pct : wr_ready_pct);
      vif.wready <= roll((wr_ready_pct < 0) ? ready_pct : wr_ready_pct);
    end
  endtask
endclass
