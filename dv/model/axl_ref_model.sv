// -----------------------------------------------------------------------------------------------
// axl_ref_model -- transaction-level reference model of Axial-L2C, written from the
// specification (requirements, architecture: address map, ordering rules, errors).
// Function : byte memory of the whole 40-bit address space (never-written bytes read
//            axl_dv_init_byte(a)); AXI burst addressing (INCR, WRAP, FIXED, narrow, unaligned)
//            with write strobes; expected response codes (FIXED -> SLVERR, scratchpad aperture
//            outside the window -> DECERR, downstream fill errors, atomics while unsupported);
//            per-byte write history with handshake times, from which the set of legal values
//            of a read byte is computed when writes race. The atomic unit and the exclusive
//            monitor are not modelled yet: switching them on stops the simulation (a check that
//            cannot be made fails rather than passing).
// Latency  : none (untimed; times are cycles stamped by the agents).
// Handshake: none. The scoreboard calls apply_write() for every completed write and
//            legal_values() / read_beat_resp() for every completed read.
// -----------------------------------------------------------------------------------------------

class axl_ref_model;
  // One write's bytes on one line, with the cycles of its AW and B handshakes
  typedef struct {
    longint    aw;
    longint    b;
    int        port;
    int        id;
    bit [7:0]  data[AXL_LINE_BYTES];
    bit [63:0] mask;
  } wrec_t;

  // A downstream error range injected on the DRAM model (read side)
  typedef struct {
    bit [39:0] lo;
    bit [39:0] hi;
    bit [1:0]  resp;
  } err_range_t;

  // Response codes
  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] EXOKAY = 2'b01;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;
  localparam longint T_MIN = -(64'sd1 <<< 62);  // before any handshake

  // Behaviour switches: the atomic unit and the exclusive monitor are not built yet. While off,
  // atomics are answered SLVERR and not performed, exclusives are performed as normal accesses
  // with OKAY. Their model is not written yet either: switched on, the hooks atomic_*() and
  // excl_*() below stop the simulation.
  bit atomics_enabled = 1'b0;
  bit excl_enabled    = 1'b0;

  // Scratchpad aperture: base aligned to the capacity, spanning the capacity. The window is the
  // first sp_ways * (capacity / ways) bytes; it is empty until the scratchpad split is used.
  longint unsigned capacity;
  int unsigned     num_ways;
  bit [39:0]       sp_base;
  int unsigned     sp_ways;

  wrec_t           lines[bit [33:0]][$];  // write history per line, oldest completion first
  err_range_t      rd_err[$];
  int unsigned     n_writes_applied;

  function new(longint unsigned capacity_bytes, int unsigned ways);
    capacity = capacity_bytes;
    num_ways = ways;
    reset();
  endfunction

  // Reset of the design and of the DRAM model together: everything restarts from the
  // never-written content; register state returns to its reset values.
  function void reset();
    lines.delete();
    rd_err.delete();
    sp_base = AXL_SP_BASE_RST;
    sp_ways = 0;
    n_writes_applied = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Configuration hooks (register writes a test performs)
  // ---------------------------------------------------------------------------------------------
  function void set_sp_base(bit [39:0] base);
    sp_base = base;
  endfunction

  // Opening k scratchpad ways zeroes them; closing drops their content.
  function void set_sp_ways(int unsigned k);
    bit [39:0] a;
    bit [39:0] lo;
    bit [39:0] hi;
    lo = sp_base;
    hi = sp_base + capacity;
    // Forget history of the whole aperture: the window content is zero when opened.
    foreach (lines[la]) begin
      a = {la, 6'd0};
      if (a >= lo && a < hi) lines.delete(la);
    end
    sp_ways = k;
  endfunction

  function void add_dram_error(bit [39:0] lo, bit [39:0] hi, bit [1:0] resp);
    err_range_t r;
    r.lo = lo;
    r.hi = hi;
    r.resp = resp;
    rd_err.push_back(r);
  endfunction

  // The DRAM model's read error ranges removed (later refills of those lines succeed)
  function void clear_dram_errors();
    rd_err.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Address decoding
  // ---------------------------------------------------------------------------------------------
  function longint unsigned window_bytes();
    return longint'(sp_ways) * (capacity / num_ways);
  endfunction

  function bit in_aperture(bit [39:0] a);
    return (a >= sp_base) && (a < sp_base + capacity);
  endfunction

  function bit in_window(bit [39:0] a);
    return in_aperture(a) && ((a - sp_base) < window_bytes());
  endfunction

  // Content of a byte never written since reset
  function bit [7:0] init_byte(bit [39:0] a);
    if (in_window(a)) return 8'h00;
    return axl_dv_init_byte(a);
  endfunction

  // Worst downstream read error of the line holding a (OKAY if none)
  function bit [1:0] line_dram_resp(bit [39:0] a);
    bit [39:0] lo;
    bit [39:0] hi;
    bit [1:0]  r;
    lo = {a[39:6], 6'd0};
    hi = lo + 63;
    r = OKAY;
    if (in_aperture(a)) return OKAY;
    foreach (rd_err[i]) begin
      if (rd_err[i].lo <= hi && rd_err[i].hi >= lo) begin
        if (r == OKAY || rd_err[i].resp == SLVERR) r = rd_err[i].resp;
      end
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AXI burst addressing (AMBA AXI: INCR, WRAP, FIXED; narrow and unaligned transfers)
  // ---------------------------------------------------------------------------------------------
  static function bit [39:0] beat_addr(bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                                       bit [1:0] burst, int beat);
    bit [39:0] nbytes;
    bit [39:0] aligned;
    bit [39:0] total;
    bit [39:0] wrap_lo;
    nbytes = 40'd1 << size;
    aligned = addr & ~(nbytes - 1);
    if (burst == AXL_BURST_FIXED) return addr;
    if (beat == 0) return addr;
    if (burst == AXL_BURST_WRAP) begin
      total = nbytes * (40'(len) + 1);
      wrap_lo = addr & ~(total - 1);
      return wrap_lo + ((aligned - wrap_lo + nbytes * 40'(beat)) & (total - 1));
    end
    return aligned + nbytes * 40'(beat);
  endfunction

  // Byte lanes of a beat at address a (bus of dw_bytes lanes)
  static function bit [15:0] beat_lanes(bit [39:0] a, bit [2:0] size, int dw_bytes);
    bit [15:0] m;
    int        lo;
    int        hi;
    int        nbytes;
    nbytes = 1 << size;
    lo = int'(a % dw_bytes);
    hi = int'((a & ~(40'(nbytes) - 1)) % dw_bytes) + nbytes - 1;
    m = '0;
    for (int i = lo; i <= hi && i < dw_bytes; i++) m[i] = 1'b1;
    return m;
  endfunction

  // Address of byte lane i of a beat at address a
  static function bit [39:0] lane_addr(bit [39:0] a, int lane, int dw_bytes);
    return (a & ~(40'(dw_bytes) - 1)) + 40'(lane);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Expected responses
  // ---------------------------------------------------------------------------------------------
  function bit is_atomic(axl_axi_txn t);
    return (t.kind == axl_axi_txn::AXL_WR) && (t.atop != 6'd0);
  endfunction

  // Atomics that also return data on R (AtomicLoad, AtomicSwap, AtomicCompare)
  function bit atomic_has_rdata(axl_axi_txn t);
    return is_atomic(t) && (t.atop[5:4] == AXL_ATOP_LOAD || t.atop[5:4] == 2'b11);
  endfunction

  // Response of the whole burst decided before any data moves: FIXED, aperture, atomics
  function bit [1:0] burst_resp(axl_axi_txn t, int dw_bytes);
    bit [39:0] a;
    if (t.burst == AXL_BURST_FIXED) return SLVERR;
    if (is_atomic(t) && !atomics_enabled) return SLVERR;
    for (int b = 0; b <= int'(t.len); b++) begin
      a = beat_addr(t.addr, t.len, t.size, t.burst, b);
      if (in_aperture(a) && !in_window(a)) return DECERR;
    end
    return OKAY;
  endfunction

  // Expected RRESP of one beat of a read
  function bit [1:0] read_beat_resp(axl_axi_txn t, int beat, int dw_bytes);
    bit [1:0] r;
    r = burst_resp(t, dw_bytes);
    if (r != OKAY) return r;
    r = line_dram_resp(beat_addr(t.addr, t.len, t.size, t.burst, beat));
    if (r != OKAY) return r;
    if (t.lock && excl_enabled) return excl_read_resp(t);
    return OKAY;
  endfunction

  // Expected BRESP of a write
  function bit [1:0] write_resp(axl_axi_txn t, int dw_bytes);
    bit [1:0] r;
    r = burst_resp(t, dw_bytes);
    if (r != OKAY) return r;
    if (is_atomic(t)) return atomic_resp(t);
    if (t.lock && excl_enabled) return excl_write_resp(t);
    return OKAY;
  endfunction

  // Whether a write changes memory (its bytes enter the history)
  function bit write_performed(axl_axi_txn t, int dw_bytes);
    if (burst_resp(t, dw_bytes) != OKAY) return 1'b0;
    if (is_atomic(t)) return 1'b0;  // atomics are not performed (see atomic_resp())
    if (t.lock && excl_enabled) return excl_write_resp(t) == EXOKAY;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Atomic unit and exclusive monitor: not modelled yet (see the behaviour switches)
  // ---------------------------------------------------------------------------------------------
  function void not_modelled(string what);
    $fatal(1, "axl_ref_model: %s switched on but not modelled", what);
  endfunction

  virtual function bit [1:0] atomic_resp(axl_axi_txn t);
    // Operands over 8 bytes get SLVERR (architecture, Atomic unit)
    if (!atomics_enabled) return SLVERR;
    not_modelled("atomics");
    return SLVERR;
  endfunction

  virtual function bit [1:0] excl_read_resp(axl_axi_txn t);
    not_modelled("exclusive accesses");
    return OKAY;
  endfunction

  virtual function bit [1:0] excl_write_resp(axl_axi_txn t);
    not_modelled("exclusive accesses");
    return OKAY;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Memory update and legal read values
  // ---------------------------------------------------------------------------------------------
  // Record a completed write (t_addr = AW handshake, t_done = B handshake) in the history.
  function void apply_write(axl_axi_txn t, int dw_bytes);
    bit [39:0]    a;
    bit [39:0]    ba;
    bit [15:0]    lanes;
    bit [33:0]    la;
    wrec_t        rec;
    wrec_t        by_line[bit [33:0]];
    if (!write_performed(t, dw_bytes)) return;
    for (int b = 0; b <= int'(t.len); b++) begin
      a = beat_addr(t.addr, t.len, t.size, t.burst, b);
      lanes = beat_lanes(a, t.size, dw_bytes) & t.strb[b];
      for (int i = 0; i < dw_bytes; i++) begin
        if (!lanes[i]) continue;
        ba = lane_addr(a, i, dw_bytes);
        la = ba[39:6];
        if (!by_line.exists(la)) begin
          rec.aw = t.t_addr;
          rec.b = t.t_done;
          rec.port = t.port;
          rec.id = int'(t.id);
          rec.mask = '0;
          foreach (rec.data[k]) rec.data[k] = 8'h00;
          by_line[la] = rec;
        end
        by_line[la].data[ba[5:0]] = t.data[b][8*i+:8];
        by_line[la].mask[ba[5:0]] = 1'b1;
      end
    end
    foreach (by_line[l]) begin
      if (!lines.exists(l)) lines[l] = {};
      lines[l].push_back(by_line[l]);
    end
    n_writes_applied++;
  endfunction

  // Legal values of byte a for a read with AR handshake at ta and last R beat at td, issued by
  // port rd_port. The value of the last write completed before ta is legal, and so is that of
  // every write whose [AW, B] interval overlaps [AW of that write, td]. A write is dropped when
  // a later-accepted write of the same port to the byte completed before ta: one port's
  // accesses to a line are performed in the order the port accepted them.
  function void legal_values(bit [39:0] a, longint ta, longint td, ref bit [7:0] vals[$]);
    bit [33:0] la;
    int        off;
    int        n;
    int        last;  // index in the history of the last write completed before ta (-1: none)
    int        cand[$];
    longint    lo;
    bit        keep;
    bit [7:0]  v;
    vals.delete();
    la = a[39:6];
    off = int'(a[5:0]);
    if (!lines.exists(la)) begin
      vals.push_back(init_byte(a));
      return;
    end
    n = lines[la].size();
    last = -1;
    for (int i = 0; i < n; i++) begin
      if (lines[la][i].mask[off] && lines[la][i].b < ta) begin
        if (last < 0 || lines[la][i].b > lines[la][last].b) last = i;
      end
    end
    lo = (last < 0) ? T_MIN : lines[la][last].aw;
    for (int i = 0; i < n; i++) begin
      if (!lines[la][i].mask[off]) continue;
      if (i == last || (lines[la][i].aw <= td && lines[la][i].b >= lo)) cand.push_back(i);
    end
    if (last < 0) vals.push_back(init_byte(a));
    foreach (cand[c]) begin
      keep = 1'b1;
      for (int j = 0; j < n; j++) begin
        if (lines[la][j].mask[off] && lines[la][j].port == lines[la][cand[c]].port &&
            lines[la][j].aw > lines[la][cand[c]].aw && lines[la][j].b < ta) begin
          keep = 1'b0;
        end
      end
      if (!keep) continue;
      v = lines[la][cand[c]].data[off];
      keep = 1'b1;
      foreach (vals[k]) if (vals[k] == v) keep = 1'b0;
      if (keep) vals.push_back(v);
    end
  endfunction

  // Exact value of byte a once every write has completed (end of test, no race pending)
  function bit [7:0] final_value(bit [39:0] a, longint now);
    bit [7:0] vals[$];
    legal_values(a, now, now, vals);
    return vals[0];
  endfunction

  // Lines written since reset (the footprint read back at the end of a test)
  function void footprint(ref bit [33:0] las[$]);
    las.delete();
    foreach (lines[l]) las.push_back(l);
  endfunction
endclass
