// -----------------------------------------------------------------------------------------------
// axl_ref_model -- transaction-level reference model of Axial-L2C, written from the
// specification and the AMBA AXI Protocol Specification (atomic transactions, exclusive access).
// Function : byte memory of the 40-bit address space (never-written bytes read
//            axl_dv_init_byte(a)); AXI burst addressing with strobes; expected response codes
//            (FIXED -> SLVERR, aperture outside the window -> DECERR, downstream fill errors,
//            illegal atomics -> SLVERR, EXOKAY); per-byte write history with handshake times,
//            from which the legal values of a read byte are computed when writes race.
//            Atomics: legality, ALU (any endianness), return value and write (an AtomicStore is
//            entered once every write that may precede it is known). Exclusives: eight
//            reservations per port, least recently used replaced, and the monitor's errors.
//            Maintenance and scratchpad: the window size over time; invalidation records of
//            lines an invalidate may have emptied, with a hold on the accesses that may observe
//            them. Way power: which WAY_PWR and SP_WAYS writes are refused. Injected
//            uncorrectable tags: SLVERR to the access that meets one, the line's dirty data lost.
// Latency  : none (untimed; times are cycles stamped by the agents).
// Handshake: the scoreboard calls open_write()/close_write() around every write, apply_write()
//            or the atomic and exclusive hooks for every completed write, legal_values() /
//            read_beat_resp() for every completed read and settle_stores() periodically.
// -----------------------------------------------------------------------------------------------
class axl_ref_model;
  // One write's bytes on one line, with the cycles of its AW and B handshakes
  // (an AtomicStore raced by other writes may have several possible results, alt, or any
  // result, wild; an exclusive success keeps the handshakes of its exclusive read). An
  // invalidation record (inval) holds the values a line may have after an invalidate; it is no
  // write for the exclusive monitor, which only a write to the line at the bank clears
  // (architecture, Exclusive accesses).
  typedef struct {
    longint     aw;
    longint     b;
    int         port;
    int         id;
    int         tag;
    bit [7:0]   data[AXL_LINE_BYTES];
    bit [63:0]  mask;
    bit [511:0] alt[$];
    bit         wild;
    bit         excl;
    bit         inval;
    longint     rd_ta;
    longint     rd_td;
  } wrec_t;

  // An atomic that wrote nothing (Compare not matched): a write for the exclusive monitor's
  // purposes only if the design treats it so; either outcome is accepted.
  typedef struct {
    longint aw;
    longint b;
  } maybe_t;

  // One exclusive reservation of a port: ID, line and its read's handshakes
  typedef struct {
    bit [5:0]  id;
    bit [33:0] la;
    longint    ta;
    longint    td;
  } resv_t;

  // Scratchpad window size from cycle t on. A shrink requested by a register write takes
  // effect at one cycle of [t, t_hi] (t_hi = t: known exactly); from is the size before.
  typedef struct {
    longint      t;
    longint      t_hi;
    int unsigned ways;
    int unsigned from;
  } sp_step_t;

  // An uncorrectable tag entry of the way holding line la: accesses of the line with their
  // address handshake in [lo, hi] meet it (the test keeps every other access out of its set)
  typedef struct {
    bit [33:0] la;
    longint    lo;
    longint    hi;
  } tag_ue_t;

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

  localparam int unsigned MARGIN = 4;  // cycles of slack between agents' time stamps
  localparam int unsigned MAX_ALT = 16;  // possible results kept for an AtomicStore
  localparam int unsigned NUM_RESV = AXL_EXCL_SLOTS;  // exclusive reservations per port

  // Behaviour switches (both on: the behaviour of the specification). Off: atomics are
  // answered SLVERR and not performed; exclusives are performed as normal accesses with OKAY.
  bit atomics_enabled = 1'b1;
  bit excl_enabled    = 1'b1;

  // Scratchpad aperture: base aligned to the capacity, spanning the capacity. The window is the
  // first sp_ways * (capacity / ways) bytes; it is empty until the scratchpad split is used.
  longint unsigned capacity;
  int unsigned     num_ways;
  bit [39:0]       sp_base;
  int unsigned     sp_ways;
  sp_step_t        sp_hist[$];            // window size changes, in time order
  longint          maint_hold;            // reads ending at or after it wait (max: none)
  int unsigned     n_inval_lines;         // invalidation records entered
  bit [511:0]      mem_q[longint][bit [33:0]];  // memory images at an invalidate's queueing

  wrec_t           lines[bit [33:0]][$];  // write history per line, oldest completion first
  err_range_t      rd_err[$];
  tag_ue_t         tag_ue[$];             // injected uncorrectable tag entries
  int unsigned     n_tag_ue_lost;         // lines whose dirty data an uncorrectable tag lost
  int unsigned     n_writes_applied;
  int              n_tags;                // serial number of the next history record
  maybe_t          maybe_wr[bit [33:0]][$];
  axl_axi_txn      open_wr[$];            // writes sent and not completed (any port)
  axl_axi_txn      pend_store[$];         // completed AtomicStores not yet entered
  resv_t           resv[int][$];          // reservations per port, least recently used first
  resv_t           resv_weak[int][$];          // reservations the design may have ended (see below)
  bit              vals_wild;             // set by legal_values(): any value is legal
  int unsigned     n_atomics;
  int unsigned     n_excl_ok;
  int unsigned     n_excl_fail;
  int unsigned     n_wild;
  bit [1:0]        way_pwr[AXL_MAX_WAYS];  // REQ of each way (axl_way_pwr_e encoding)
  bit              way_settled_on[AXL_MAX_WAYS];  // REQ and STATE ON, not BUSY, as last read

  function new(longint unsigned capacity_bytes, int unsigned ways);
    capacity = capacity_bytes;
    num_ways = ways;
    n_atomics = 0;
    n_excl_ok = 0;
    n_excl_fail = 0;
    n_wild = 0;
    n_tag_ue_lost = 0;
    reset();
  endfunction

  // Reset of the design and of the DRAM model together: everything restarts from the
  // never-written content; register state returns to its reset values.
  function void reset();
    lines.delete();
    rd_err.delete();
    tag_ue.delete();
    sp_base = AXL_SP_BASE_RST;
    sp_ways = 0;
    sp_hist.delete();
    maint_hold = 64'h7FFF_FFFF_FFFF_FFFF;
    n_inval_lines = 0;
    mem_q.delete();
    n_writes_applied = 0;
    n_tags = 0;
    maybe_wr.delete();
    open_wr.delete();
    pend_store.delete();
    resv.delete();
    resv_weak.delete();
    vals_wild = 1'b0;
    foreach (way_pwr[w]) way_pwr[w] = 2'(AXL_WAY_ON);
    foreach (way_settled_on[w]) way_settled_on[w] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Configuration hooks (register writes a test performs)
  // ---------------------------------------------------------------------------------------------
  function void set_sp_base(bit [39:0] base);
    sp_base = base;
  endfunction

  // Opening k scratchpad ways zeroes them; closing drops their content.
  function void set_sp_ways(int unsigned k);
    set_sp_ways_at(k, g_cycle);
  endfunction

  // The window holds k ways from cycle t on (accesses with their address handshake at or after
  // t decode against it). The part a growing window adds reads zero (the split cleans,
  // invalidates and zeroes those ways): a zero record at t for each of its lines with a write
  // history (never-written ones read zero from the decode at their read time); the open part
  // keeps its content. A shrinking window answers DECERR above it; what the returned ways held
  // is never read again, as a later growth enters zero records (Partition control chapter,
  // Split sequence).
  function void set_sp_ways_at(int unsigned k, longint t);
    bit [39:0] a;
    bit [39:0] lo;
    bit [39:0] hi;
    sp_step_t  st;
    wrec_t     rec;
    if (k > sp_ways) begin
      lo = sp_base + 40'(window_bytes_of(sp_ways));
      hi = sp_base + 40'(window_bytes_of(k));
      rec.aw = t;
      rec.b = t;
      rec.port = -1;
      rec.id = -1;
      rec.mask = '1;
      rec.wild = 1'b0;
      rec.excl = 1'b0;
      rec.inval = 1'b0;
      rec.rd_ta = 0;
      rec.rd_td = 0;
      rec.alt.delete();
      foreach (rec.data[i]) rec.data[i] = 8'h00;
      foreach (lines[la]) begin
        a = {la, 6'd0};
        if (a >= lo && a < hi) begin
          rec.tag = n_tags++;
          lines[la].push_back(rec);
        end
      end
    end
    st.t = t;
    st.t_hi = t;
    st.ways = k;
    st.from = sp_ways;
    sp_hist.push_back(st);
    sp_ways = k;
  endfunction

  // A shrink to k ways whose register write runs from t_lo to t_hi: the window shrinks at one
  // cycle of that interval, unknown to the test (Partition control chapter, Split sequence:
  // the window shrinks in the cycle after the request). An access of the part leaving the
  // window is decided by the window at its decode, which lies between its address handshake
  // and its first R beat (read) or last W beat (write, atomic; the front end decodes a write at
  // its first W beat): one decoded surely before the shrink is a window access, one with its
  // address handshake at or after t_hi answers DECERR, and one whose decode may fall on either
  // side may be either, the same for its whole burst (shrink_undecided()).
  // Called before the write starts (t_hi open), and sp_shrink_known() when it has ended.
  function void set_sp_shrink(int unsigned k, longint t_lo);
    set_sp_ways_at(k, t_lo);
    sp_hist[sp_hist.size()-1].t_hi = 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  function void sp_shrink_known(longint t_hi);
    sp_hist[sp_hist.size()-1].t_hi = t_hi;
  endfunction

  // Whether the window at the decode of t, for byte a, depends on when a shrink took effect
  function bit shrink_undecided(axl_axi_txn t, bit [39:0] a);
    longint off;
    if (!in_aperture(a)) return 1'b0;
    off = longint'(a - sp_base);
    foreach (sp_hist[i]) begin
      if (sp_hist[i].t_hi == sp_hist[i].t || sp_hist[i].ways >= sp_hist[i].from) continue;
      if (off < longint'(window_bytes_of(sp_hist[i].ways))) continue;
      if (off >= longint'(window_bytes_of(sp_hist[i].from))) continue;
      // decode between t_addr and the later of t_addr and t_first (W may lead AW)
      if ((t.t_first >= sp_hist[i].t || t.t_addr >= sp_hist[i].t) && t.t_addr < sp_hist[i].t_hi)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Way power states (Way power gating chapter; Registers chapter, way power group). The model
  // knows them only through the registers: the REQ each way was last asked for by an accepted
  // write, and WAY_PWR, WAY_STATE and WAY_BUSY as a test last read them. Power states never
  // change data: a line keeps its data in RET and is written back before OFF, so every read is
  // checked against the same memory as without power gating. What the states decide is which
  // register writes are refused: a way of the open scratchpad window is kept ON (a WAY_PWR
  // write asking otherwise answers PSLVERR and changes nothing), the reserved encoding is
  // refused, and the split refuses to open a way that is not settled ON.
  // ---------------------------------------------------------------------------------------------
  function bit way_in_window(int unsigned w);
    return w >= num_ways - sp_ways;
  endfunction

  // Whether a write asking state s of way w is accepted (s: an axl_way_pwr_e encoding)
  function bit way_pwr_accepts(int unsigned w, bit [1:0] s);
    if (w >= num_ways) return 1'b1;  // fields of unconfigured ways ignore writes, no error
    if (s == 2'(AXL_WAY_RSVD)) return 1'b0;
    if (s != 2'(AXL_WAY_ON) && way_in_window(w)) return 1'b0;
    return 1'b1;
  endfunction

  // An accepted write: the state asked of way w from now on (hardware may change REQ later: a
  // wake to ON, the idle timer to RET; the test enters what it reads back, note_way_regs())
  function void set_way_pwr(int unsigned w, bit [1:0] s);
    way_pwr[w] = s;
  endfunction

  // WAY_PWR, WAY_STATE and WAY_BUSY as a test read them
  function void note_way_regs(bit [31:0] req, bit [31:0] st, bit [31:0] busy);
    for (int unsigned w = 0; w < num_ways; w++) begin
      way_pwr[w] = req[2*w+:2];
      way_settled_on[w] = (req[2*w+:2] == 2'(AXL_WAY_ON)) && (st[2*w+:2] == 2'(AXL_WAY_ON)) &&
          !busy[w];
    end
  endfunction

  // Whether a split to k scratchpad ways is accepted as far as power goes: every way it would
  // open (the top k ways) settled ON in the registers as last read and asked ON since
  function bit sp_ways_power_ok(int unsigned k);
    for (int unsigned w = num_ways - k; w < num_ways; w++) begin
      if (way_pwr[w] != 2'(AXL_WAY_ON) || !way_settled_on[w]) return 1'b0;
    end
    return 1'b1;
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
    return window_bytes_of(sp_ways);
  endfunction

  function longint unsigned window_bytes_of(int unsigned k);
    return longint'(k) * (capacity / num_ways);
  endfunction

  // Window size (ways) for an access with its address handshake at cycle t: the reset window
  // (SP_WAYS 0, Registers chapter) until the first change, then each change from its cycle on.
  // Every change goes through set_sp_ways_at(), which records it; a window that is open with no
  // change recorded was set around the history, and which accesses decoded against it is not
  // known, so the check stops there instead of guessing.
  function int unsigned sp_ways_at(longint t);
    int unsigned k;
    if (sp_hist.size() == 0 && sp_ways != 0) begin
      $fatal(1, "reference model: scratchpad window of %0d ways with no change recorded %s",
             sp_ways, "(a window change must go through set_sp_ways_at)");
    end
    k = 0;
    foreach (sp_hist[i]) if (sp_hist[i].t <= t) k = sp_hist[i].ways;
    return k;
  endfunction

  function bit in_window_at(bit [39:0] a, longint t);
    return in_aperture(a) && ((a - sp_base) < window_bytes_of(sp_ways_at(t)));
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

  // The same for an access with its address handshake at cycle t (the window of that time)
  function bit [7:0] init_byte_at(bit [39:0] a, longint t);
    if (in_window_at(a, t)) return 8'h00;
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

  // Whether an access with its address handshake at t meets an uncorrectable tag entry of the
  // line holding a (SLVERR; the tag check precedes every data and downstream error)
  function bit meets_tag_ue(bit [39:0] a, longint t);
    foreach (tag_ue[i]) begin
      if (tag_ue[i].la == a[39:6] && t >= tag_ue[i].lo && t <= tag_ue[i].hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Whether any beat of t meets an uncorrectable tag entry
  function bit txn_meets_tag_ue(axl_axi_txn t);
    for (int b = 0; b <= int'(t.len); b++) begin
      if (meets_tag_ue(beat_addr(t.addr, t.len, t.size, t.burst, b), t.t_addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Uncorrectable tag entries (architecture, ECC, scrubber, error log; Registers chapter,
  // ERR_STATUS): an uncorrectable tag error gives SLVERR to the access that met it and
  // invalidates the way; the entry's line, dirty or not, is gone from the cache, and its data
  // since the last write-back with it (the memory image keeps what was written back before).
  // ---------------------------------------------------------------------------------------------
  // The way of line la holds an uncorrectable tag entry from cycle t on: the next access of the
  // line meets it (the test sends it, with every other access of the set kept out)
  function void tag_ue_open(bit [33:0] la, longint t);
    tag_ue_t e;
    e.la = la;
    e.lo = t;
    e.hi = 64'h7FFF_FFFF_FFFF_FFFF;
    tag_ue.push_back(e);
  endfunction

  // The access that met the entry has completed by cycle t: later accesses of the line find it
  // invalid and read memory, whose image of the line is mem[]. The line was last clean (its
  // memory image equal to its content) at cycle t_clean and only the writes since then were
  // lost: every byte of mem[] must be a value the line could hold at t_clean. Returns "" or why
  // mem[] is not that.
  function string tag_ue_close(bit [33:0] la, longint t, longint t_clean, bit [7:0] mem[64]);
    wrec_t    rec;
    bit       ok;
    bit [7:0] vals[$];
    string    why;
    why = "";
    foreach (tag_ue[i]) begin
      if (tag_ue[i].la == la && tag_ue[i].hi > t) tag_ue[i].hi = t;
    end
    for (int off = 0; off < AXL_LINE_BYTES && why == ""; off++) begin
      legal_values({la, 6'(off)}, t_clean, t_clean, vals);
      ok = vals_wild;
      foreach (vals[k]) if (vals[k] == mem[off]) ok = 1'b1;
      if (!ok) begin
        why = $sformatf(
          "memory byte %010h = %02h after an uncorrectable tag, legal (the clean line) %p",
          {
            la, 6'(off)
          },
          mem[off],
          vals
        );
      end
    end
    rec.aw = t;
    rec.b = t;
    rec.port = -1;
    rec.id = -1;
    rec.tag = n_tags++;
    rec.mask = '1;
    rec.wild = 1'b0;
    rec.excl = 1'b0;
    rec.inval = 1'b0;
    rec.rd_ta = 0;
    rec.rd_td = 0;
    rec.alt.delete();
    foreach (rec.data[i]) rec.data[i] = mem[i];
    if (!lines.exists(la)) lines[la] = {};
    lines[la].push_back(rec);
    n_tag_ue_lost++;
    return why;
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
      // decided either way by the design: the burst's first response says which
      if (shrink_undecided(t, a)) begin
        if (t.resp.size() > 0 && (t.resp[0] == OKAY || t.resp[0] == DECERR)) return t.resp[0];
        return DECERR;
      end
      if (in_aperture(a) && !in_window_at(a, t.t_addr)) return DECERR;
    end
    return OKAY;
  endfunction

  // Expected RRESP of one beat of a read
  function bit [1:0] read_beat_resp(axl_axi_txn t, int beat, int dw_bytes);
    bit [1:0] r;
    r = burst_resp(t, dw_bytes);
    if (r != OKAY) return r;
    if (meets_tag_ue(beat_addr(t.addr, t.len, t.size, t.burst, beat), t.t_addr)) return SLVERR;
    r = line_dram_resp(beat_addr(t.addr, t.len, t.size, t.burst, beat));
    if (r != OKAY) return r;
    if (t.lock && excl_enabled) return excl_read_resp(t);
    return OKAY;
  endfunction

  // Expected BRESP of a write (for an exclusive write: OKAY or EXOKAY, decided by
  // excl_write_check())
  function bit [1:0] write_resp(axl_axi_txn t, int dw_bytes);
    bit [1:0] r;
    r = burst_resp(t, dw_bytes);
    if (r != OKAY) return r;
    if (txn_meets_tag_ue(t)) return SLVERR;
    if (is_atomic(t)) return atomic_resp(t, dw_bytes);
    return OKAY;
  endfunction

  // Whether a normal write changes memory (its bytes enter the history)
  function bit write_performed(axl_axi_txn t, int dw_bytes);
    if (burst_resp(t, dw_bytes) != OKAY) return 1'b0;
    if (txn_meets_tag_ue(t)) return 1'b0;
    if (is_atomic(t)) return 1'b0;  // atomics enter the history through their own hooks
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Atomic transactions (AMBA AXI Protocol Specification, section on atomic transactions;
  // requirements, Atomic unit per bank)
  // ---------------------------------------------------------------------------------------------
  // Outbound data bytes: AtomicStore, AtomicLoad, AtomicSwap 1, 2, 4 or 8; AtomicCompare 2, 4,
  // 8 or 16 (a compare and a swap value of half that each). Data that fits the bus is one
  // transfer of AWSIZE = data size; wider data uses full-width transfers. Store, Load and Swap
  // are aligned to their data size and INCR; Compare is aligned to one value: INCR when AWADDR
  // is the lower half of its data, and (two or more transfers) WRAP when it is the upper half.
  function int unsigned atomic_total(axl_axi_txn t);
    return (int'(t.len) + 1) << t.size;
  endfunction

  function bit atomic_cmp(axl_axi_txn t);
    return t.atop == AXL_ATOP_CMP;
  endfunction

  function bit atomic_legal(axl_axi_txn t, int dw_bytes);
    int unsigned total;
    int unsigned value;
    total = atomic_total(t);
    if (t.atop[5:4] == 2'b11 && t.atop[3:1] != 3'b000) return 1'b0;  // reserved encodings
    if (t.lock) return 1'b0;
    if (atomic_cmp(t)) begin
      if (!(total inside {2, 4, 8, 16})) return 1'b0;
      value = total / 2;
    end else begin
      if (!(total inside {1, 2, 4, 8})) return 1'b0;
      value = total;
    end
    if ((t.addr % 40'(value)) != 0) return 1'b0;
    if (total <= dw_bytes) begin
      if (t.len != 8'd0 || t.burst != AXL_BURST_INCR) return 1'b0;
    end else begin
      if ((1 << t.size) != dw_bytes) return 1'b0;
      if ((t.addr % 40'(total)) == 0) begin
        if (t.burst != AXL_BURST_INCR) return 1'b0;
      end else begin
        if (!atomic_cmp(t) || t.burst != AXL_BURST_WRAP) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // BRESP (and RRESP of every R beat) of an atomic once the burst checks passed: SLVERR for an
  // illegal atomic; a downstream error of the line's refill is returned as for reads.
  virtual function bit [1:0] atomic_resp(axl_axi_txn t, int dw_bytes);
    bit [1:0] r;
    if (!atomics_enabled) return SLVERR;
    if (!atomic_legal(t, dw_bytes)) return SLVERR;
    r = line_dram_resp(t.addr);
    return r;
  endfunction

  // Operand bytes of a legal atomic: oaddr and n (bytes of one value), opd (Store, Load, Swap:
  // the operand; Compare: the compare value, at AWADDR) and swp (Compare: the swap value, the
  // other half of the data), byte i of a value at bits [8i+:8] (byte i at address oaddr + i).
  function void atomic_operands(axl_axi_txn t, int dw_bytes, output bit [39:0] oaddr, output int n,
                                output bit [63:0] opd, output bit [63:0] swp);
    bit [7:0]  by[bit [39:0]];
    bit [39:0] base;
    bit [39:0] ba;
    bit [39:0] half;
    int        total;
    total = int'(atomic_total(t));
    base = t.addr & ~(40'(total) - 40'd1);
    for (int b = 0; b <= int'(t.len); b++) begin
      if (total <= dw_bytes) begin
        for (int k = 0; k < total; k++) begin
          ba = base + 40'(k);
          by[ba] = t.data[b][8*int'(ba%40'(dw_bytes))+:8];
        end
      end else begin
        ba = beat_addr(t.addr, t.len, t.size, t.burst, b) & ~(40'(dw_bytes) - 40'd1);
        for (int k = 0; k < dw_bytes; k++) by[ba+40'(k)] = t.data[b][8*k+:8];
      end
    end
    oaddr = t.addr;
    n = atomic_cmp(t) ? total / 2 : total;
    half = (t.addr == base) ? base + 40'(n) : base;
    opd = '0;
    swp = '0;
    for (int i = 0; i < n; i++) begin
      opd[8*i+:8] = by.exists(oaddr + 40'(i)) ? by[oaddr+40'(i)] : 8'h00;
      if (atomic_cmp(t)) swp[8*i+:8] = by.exists(half + 40'(i)) ? by[half+40'(i)] : 8'h00;
    end
  endfunction

  // Reverse the byte order of an n-byte value
  static function bit [63:0] byte_swap(bit [63:0] v, int n);
    bit [63:0] r;
    r = '0;
    for (int i = 0; i < n; i++) r[8*i+:8] = v[8*(n-1-i)+:8];
    return r;
  endfunction

  // The atomic operation on n-byte values in address order (byte i at bits [8i+:8]). Returns
  // the new value; wr = 0 when nothing is written (Compare not matched).
  static function bit [63:0] atomic_alu(bit [5:0] atop, int n, bit [63:0] mem, bit [63:0] opd,
                                        bit [63:0] swp, output bit wr);
    bit [63:0]  m;
    bit [63:0]  o;
    bit [63:0]  r;
    bit [63:0]  vmask;
    bit [63:0]  sbit;
    bit         m_lt_o_s;
    bit         m_lt_o_u;
    vmask = (n == 8) ? '1 : ((64'd1 << (8 * n)) - 64'd1);
    sbit = 64'd1 << (8 * n - 1);
    mem &= vmask;
    opd &= vmask;
    swp &= vmask;
    wr = 1'b1;
    if (atop == AXL_ATOP_SWAP) return opd;
    if (atop == AXL_ATOP_CMP) begin
      wr = (mem == opd);
      return wr ? swp : mem;
    end
    // AtomicLoad / AtomicStore: AWATOP[3] = 1 is big-endian (lowest address most significant)
    m = atop[3] ? byte_swap(mem, n) : mem;
    o = atop[3] ? byte_swap(opd, n) : opd;
    m_lt_o_u = (m < o);
    // signed: flip the sign bits and compare unsigned
    m_lt_o_s = ((m ^ sbit) < (o ^ sbit));
    case (atop[2:0])
      3'd0: r = (m + o) & vmask;  // ADD
      3'd1: r = m & ~o;  // CLR
      3'd2: r = m ^ o;  // EOR
      3'd3: r = m | o;  // SET
      3'd4: r = m_lt_o_s ? o : m;  // SMAX
      3'd5: r = m_lt_o_s ? m : o;  // SMIN
      3'd6: r = m_lt_o_u ? o : m;  // UMAX
      default: r = m_lt_o_u ? m : o;  // UMIN
    endcase
    r &= vmask;
    return atop[3] ? byte_swap(r, n) : r;
  endfunction

  // Original value an atomic returned on R (bytes of the compare value for Compare): byte i of
  // the value at address oaddr + i, in its lane of the R beat that carries it.
  function bit [63:0] atomic_rdata_value(axl_axi_txn t, int dw_bytes);
    bit [39:0] oaddr;
    bit [39:0] a;
    int        n;
    int        beat;
    bit [63:0] opd;
    bit [63:0] swp;
    bit [63:0] v;
    atomic_operands(t, dw_bytes, oaddr, n, opd, swp);
    v = '0;
    for (int i = 0; i < n; i++) begin
      a = oaddr + 40'(i);
      beat = (n > dw_bytes) ? i / dw_bytes : 0;
      if (beat < t.atomic_rdata.size())
        v[8*i+:8] = t.atomic_rdata[beat][8*int'(a%40'(dw_bytes))+:8];
    end
    return v;
  endfunction

  // Enter an atomic's write into the history: n bytes at oaddr, possible results in alts (one:
  // exact; several: any of them; wild: any value). Returns the record's tag.
  function int enter_atomic(axl_axi_txn t, bit [39:0] oaddr, int n, bit [63:0] alts[$], bit wild);
    wrec_t     rec;
    bit [33:0] la;
    bit [39:0] a;
    bit [511:0] line_v;
    la = oaddr[39:6];
    rec.aw = t.t_addr;
    rec.b = t.t_done;
    rec.port = t.port;
    rec.id = int'(t.id);
    rec.tag = n_tags++;
    rec.mask = '0;
    rec.wild = wild;
    rec.excl = 1'b0;
    rec.inval = 1'b0;
    rec.rd_ta = 0;
    rec.rd_td = 0;
    foreach (rec.data[k]) rec.data[k] = 8'h00;
    for (int i = 0; i < n; i++) begin
      a = oaddr + 40'(i);
      rec.mask[a[5:0]] = 1'b1;
      if (alts.size() > 0) rec.data[a[5:0]] = alts[0][8*i+:8];
    end
    if (alts.size() > 1) begin
      foreach (alts[j]) begin
        line_v = '0;
        for (int i = 0; i < n; i++) begin
          a = oaddr + 40'(i);
          line_v[8*int'(a[5:0])+:8] = alts[j][8*i+:8];
        end
        rec.alt.push_back(line_v);
      end
    end
    if (wild) n_wild++;
    if (!lines.exists(la)) lines[la] = {};
    lines[la].push_back(rec);
    n_writes_applied++;
    return rec.tag;
  endfunction

  // An atomic with a return value completed with OKAY: enter its write computed from the
  // original value it returned (checked later by atomic_check_orig()). Returns the tag of its
  // record (-1 when a Compare did not match and nothing was written).
  function int apply_atomic_observed(axl_axi_txn t, int dw_bytes);
    bit [39:0] oaddr;
    int        n;
    bit [63:0] opd;
    bit [63:0] swp;
    bit [63:0] orig;
    bit [63:0] res;
    bit [63:0] alts[$];
    bit        wr;
    maybe_t    m;
    atomic_operands(t, dw_bytes, oaddr, n, opd, swp);
    orig = atomic_rdata_value(t, dw_bytes);
    res = atomic_alu(t.atop, n, orig, opd, swp, wr);
    n_atomics++;
    if (!wr) begin
      m.aw = t.t_addr;
      m.b = t.t_done;
      maybe_wr[oaddr[39:6]].push_back(m);
      return -1;
    end
    alts.push_back(res);
    return enter_atomic(t, oaddr, n, alts, 1'b0);
  endfunction

  // Check the original value an atomic returned against the legal values of its bytes (its own
  // record, tag, excluded). Call once every write that may precede it is known. Returns the
  // description of a mismatch, or "" when it is legal.
  function string atomic_check_orig(axl_axi_txn t, int dw_bytes, int tag);
    bit [39:0] oaddr;
    int        n;
    bit [63:0] opd;
    bit [63:0] swp;
    bit [63:0] orig;
    bit [7:0]  vals[$];
    bit        ok;
    atomic_operands(t, dw_bytes, oaddr, n, opd, swp);
    orig = atomic_rdata_value(t, dw_bytes);
    for (int i = 0; i < n; i++) begin
      legal_values(oaddr + 40'(i), t.t_addr, t.t_done, vals, t.port, tag);
      if (vals_wild) continue;
      ok = 1'b0;
      foreach (vals[k]) if (vals[k] == orig[8*i+:8]) ok = 1'b1;
      if (!ok) begin
        return $sformatf("atomic returned byte %010h = %02h, legal %p", oaddr + 40'(i),
                         orig[8*i+:8], vals);
      end
    end
    return "";
  endfunction

  // An AtomicStore completed with OKAY: held until every write that may precede it is known.
  function void defer_store(axl_axi_txn t);
    pend_store.push_back(t);
    n_atomics++;
  endfunction

  // Writes still open: record and release (the scoreboards call these for every write).
  function void open_write(axl_axi_txn t);
    open_wr.push_back(t);
  endfunction

  function void close_write(axl_axi_txn t);
    foreach (open_wr[i]) begin
      if (open_wr[i] == t) begin
        open_wr.delete(i);
        return;
      end
    end
  endfunction

  // Oldest send cycle among the AtomicStores not yet entered (max if none): reads wait for them
  function longint oldest_pending_store();
    longint m;
    m = maint_hold;
    foreach (pend_store[i]) if (pend_store[i].t_issue < m) m = pend_store[i].t_issue;
    return m;
  endfunction

  // Whether a transaction may write bytes of line la (the size-aligned container of each beat)
  static function bit txn_touches_line(axl_axi_txn t, bit [33:0] la);
    bit [39:0] a;
    for (int b = 0; b <= int'(t.len); b++) begin
      a = beat_addr(t.addr, t.len, t.size, t.burst, b) & ~((40'd1 << t.size) - 40'd1);
      if (a[39:6] == la) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Whether AtomicStore t may be preceded by a write still open (its original value is then not
  // known yet)
  function bit store_waits(axl_axi_txn t);
    foreach (open_wr[k]) if (open_wr[k].t_issue <= t.t_done + longint'(MARGIN)) return 1'b1;
    return 1'b0;
  endfunction

  // Whether the AtomicStore at index i of pend_store overlaps in time another one of its line
  // that is still held: their order is not known, so its result may be any value. late: the
  // stores before index i that are kept back (the other one may be later).
  function bit store_raced(int i, bit late);
    bit [33:0] la;
    la = pend_store[i].addr[39:6];
    foreach (pend_store[j]) begin
      if (j != i && pend_store[j].addr[39:6] == la && pend_store[j].t_addr <= pend_store[i].t_done
          && pend_store[j].t_done >= pend_store[i].t_addr) begin
        if (j > i || late) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Possible results of AtomicStore t (operand of n bytes at oaddr): the ALU applied to every
  // combination of the legal values of its operand bytes at its handshakes, up to MAX_ALT
  // combinations; wild (set, or already set by the caller) when there are more or a byte may
  // hold any value.
  function void store_results(axl_axi_txn t, int dw_bytes, output bit [39:0] oaddr, output int n,
                              ref bit [63:0] alts[$], ref bit wild);
    bit [63:0] opd;
    bit [63:0] swp;
    bit [63:0] combos[$];
    bit [63:0] next[$];
    bit [63:0] res;
    bit [7:0]  vals[$];
    bit        wr;
    bit        dup;
    atomic_operands(t, dw_bytes, oaddr, n, opd, swp);
    alts.delete();
    combos.push_back('0);
    for (int b = 0; b < n && !wild; b++) begin
      legal_values(oaddr + 40'(b), t.t_addr, t.t_done, vals, t.port, -1);
      if (vals_wild || combos.size() * vals.size() > MAX_ALT) begin
        wild = 1'b1;
        break;
      end
      next.delete();
      foreach (combos[c]) begin
        foreach (vals[v]) begin
          res = combos[c];
          res[8*b+:8] = vals[v];
          next.push_back(res);
        end
      end
      combos = next;
    end
    if (wild) return;
    foreach (combos[c]) begin
      res = atomic_alu(t.atop, n, combos[c], opd, swp, wr);
      dup = 1'b0;
      foreach (alts[k]) if (alts[k] == res) dup = 1'b1;
      if (!dup) alts.push_back(res);
    end
  endfunction

  // Enter the AtomicStores whose possibly preceding writes have all completed (force: all).
  // The original value is each byte's legal set at the store's handshakes; up to MAX_ALT
  // combinations are kept as possible results, more (or a raced AtomicStore) give any value.
  function void settle_stores(bit force_all, int dw_bytes);
    axl_axi_txn keep[$];
    axl_axi_txn t;
    bit         ready;
    bit         wild;
    bit [39:0]  oaddr;
    int         n;
    bit [63:0]  alts[$];
    pend_store.sort() with (item.t_done);
    foreach (pend_store[i]) begin
      t = pend_store[i];
      ready = force_all || !store_waits(t);
      // a store that may have met a running invalidate waits for its records: its original
      // value may be the memory image the invalidate leaves
      if (t.t_done + longint'(MARGIN) >= maint_hold) ready = 1'b0;
      if (!ready) begin
        keep.push_back(t);
        continue;
      end
      // another AtomicStore of the line still held and overlapping in time: order unknown
      wild = store_raced(i, keep.size() > 0);
      store_results(t, dw_bytes, oaddr, n, alts, wild);
      void'(enter_atomic(t, oaddr, n, alts, wild));
    end
    pend_store = keep;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Exclusive accesses (AMBA AXI Protocol Specification, section on exclusive accesses;
  // requirements, Port front end; architecture, Exclusive accesses). Errors of the monitor: a
  // success with a write certainly between its read and it, two racing successes, a failure with
  // no write of the line near it, a success without a reservation.
  // ---------------------------------------------------------------------------------------------
  // An exclusive access the monitor serves: AXI4 exclusive rules (checked by the protocol
  // checker) and not wider than a line. Others are performed as normal accesses with OKAY.
  function bit excl_served(axl_axi_txn t);
    int unsigned total;
    bit [39:0]   base;
    total = (int'(t.len) + 1) << t.size;
    if (!t.lock) return 1'b0;
    if (t.len > 8'd15 || total > 128 || (total & (total - 1)) != 0) return 1'b0;
    base = t.addr & ~(40'(total) - 40'd1);
    if (base != t.addr) return 1'b0;
    if (total > AXL_LINE_BYTES) return 1'b0;
    return 1'b1;
  endfunction

  virtual function bit [1:0] excl_read_resp(axl_axi_txn t);
    return excl_served(t) ? EXOKAY : OKAY;
  endfunction

  // An exclusive read completed with EXOKAY: take (or refresh) its port's reservation of
  // (ID, line); with eight taken, the least recently used one is replaced. The AMBA AXI
  // Protocol Specification lets a monitor track one address per ID, and the specification does
  // not say whether an exclusive write ends its ID's reservation: reservations of the ID for
  // other lines, replaced ones and those of an ID whose exclusive write completed are kept as
  // weak ones, for which a write may succeed or fail (unless a write certainly between decides).
  function void excl_read_done(axl_axi_txn t);
    resv_t r;
    resv_t keep[$];
    if (!excl_enabled || !excl_served(t)) return;
    if (!resv.exists(t.port)) resv[t.port] = {};
    if (!resv_weak.exists(t.port)) resv_weak[t.port] = {};
    foreach (resv[t.port][i]) begin
      if (resv[t.port][i].id == t.id && resv[t.port][i].la != t.addr[39:6]) begin
        resv_weak[t.port].push_back(resv[t.port][i]);
      end
      if (resv[t.port][i].id != t.id || resv[t.port][i].la != t.addr[39:6]) begin
        keep.push_back(resv[t.port][i]);
      end
    end
    resv[t.port] = keep;
    if (resv[t.port].size() >= NUM_RESV) begin
      resv_weak[t.port].push_back(resv[t.port][0]);
      resv[t.port].delete(0);
    end
    r.id = t.id;
    r.la = t.addr[39:6];
    r.ta = t.t_addr;
    r.td = t.t_done;
    resv[t.port].push_back(r);
  endfunction

  // An exclusive read the monitor serves answered with an error (SLVERR of a poisoned line or
  // an uncorrectable tag) takes no reservation (architecture, Exclusive accesses): the ID's
  // reservation of the line ends, so an exclusive write of it after this read must fail; the
  // ID's reservations of other lines become weak, as after any exclusive read of the ID.
  function void excl_read_err(axl_axi_txn t);
    resv_t keep[$];
    resv_t keep_weak[$];
    if (!excl_enabled || !excl_served(t)) return;
    if (!resv_weak.exists(t.port)) resv_weak[t.port] = {};
    if (resv.exists(t.port)) begin
      foreach (resv[t.port][i]) begin
        if (resv[t.port][i].id != t.id) keep.push_back(resv[t.port][i]);
        else if (resv[t.port][i].la != t.addr[39:6]) resv_weak[t.port].push_back(resv[t.port][i]);
      end
      resv[t.port] = keep;
    end
    foreach (resv_weak[t.port][i]) begin
      if (resv_weak[t.port][i].id != t.id || resv_weak[t.port][i].la != t.addr[39:6]) begin
        keep_weak.push_back(resv_weak[t.port][i]);
      end
    end
    resv_weak[t.port] = keep_weak;
  endfunction

  // Reservation of (port, ID, line) taken before cycle t (index, or -1), among the live ones
  // (is_weak = 0) or the weak ones
  function int find_resv(int port, bit [5:0] id, bit [33:0] la, longint t_before, bit is_weak);
    if (!is_weak && resv.exists(port)) begin
      foreach (resv[port][i]) begin
        if (resv[port][i].id == id && resv[port][i].la == la && resv[port][i].td < t_before) begin
          return i;
        end
      end
    end
    if (is_weak && resv_weak.exists(port)) begin
      for (int i = resv_weak[port].size() - 1; i >= 0; i--) begin
        if (resv_weak[port][i].id != id || resv_weak[port][i].la != la) continue;
        if (resv_weak[port][i].td < t_before) return i;
      end
    end
    return -1;
  endfunction

  // An exclusive write of (port, ID) completed: its ID's reservations become weak
  function void excl_write_done(int port, bit [5:0] id);
    resv_t keep[$];
    if (!resv.exists(port)) return;
    if (!resv_weak.exists(port)) resv_weak[port] = {};
    foreach (resv[port][i]) begin
      if (resv[port][i].id == id) resv_weak[port].push_back(resv[port][i]);
      else keep.push_back(resv[port][i]);
    end
    resv[port] = keep;
  endfunction

  // Check a completed exclusive write the monitor serves and enter it when it succeeded.
  // Returns "" or the description of the rule it broke. A success needs a reservation and no
  // write of the line performed between its read and it; with no write of the line near both,
  // it must succeed; of two racing exclusive writes to one line at most one succeeds.
  function string excl_write_check(axl_axi_txn t, int dw_bytes);
    bit [33:0] la;
    int        ri;
    resv_t     r;
    bit        must_fail;
    bit        is_weak;
    bit        near;
    bit        ok;
    string     why;
    la = t.addr[39:6];
    ok = (t.resp.size() > 0) && (t.resp[0] == EXOKAY);
    is_weak = 1'b0;
    ri = find_resv(t.port, t.id, la, t.t_addr, 1'b0);
    if (ri >= 0) begin
      r = resv[t.port][ri];
    end else begin
      is_weak = 1'b1;
      ri = find_resv(t.port, t.id, la, t.t_addr, 1'b1);
      if (ri >= 0) r = resv_weak[t.port][ri];
    end
    excl_write_done(t.port, t.id);
    if (ri < 0) begin
      if (ok) return "exclusive write without a reservation answered EXOKAY";
      n_excl_fail++;
      return "";
    end
    must_fail = 1'b0;
    near = 1'b0;
    why = "";
    if (lines.exists(la)) begin
      foreach (lines[la][i]) begin
        if (lines[la][i].inval) continue;  // an invalidate is no write of the line
        // performed certainly after the reservation's read and before this write
        if (lines[la][i].aw > r.td && lines[la][i].b < t.t_addr) must_fail = 1'b1;
        if (lines[la][i].b >= r.ta && lines[la][i].aw <= t.t_done) near = 1'b1;
        // two racing successes: each one's read was before the other's write
        if (ok && lines[la][i].excl && lines[la][i].rd_td < t.t_addr && r.td < lines[la][i].aw)
          why = $sformatf(
            "two exclusive writes of line %09h succeeded (the other: port %0d ID %0d)",
            la,
            lines[la][i].port,
            lines[la][i].id
          );
      end
    end
    if (maybe_wr.exists(la)) begin
      foreach (maybe_wr[la][i]) begin
        if (maybe_wr[la][i].b >= r.ta && maybe_wr[la][i].aw <= t.t_done) near = 1'b1;
      end
    end
    foreach (open_wr[i]) begin
      if (open_wr[i] != t && open_wr[i].t_issue <= t.t_done + longint'(MARGIN) && txn_touches_line(
          open_wr[i], la
        ))
        near = 1'b1;
    end
    foreach (pend_store[i]) if (pend_store[i].addr[39:6] == la) near = 1'b1;
    if (ok && must_fail) why = "exclusive write succeeded after a write of its line";
    if (!ok && !near && !must_fail && !is_weak) begin
      why = "exclusive write failed with no write of its line";
    end
    if (ok) n_excl_ok++;
    else n_excl_fail++;
    if (ok) apply_excl_success(t, dw_bytes, r);
    return why;
  endfunction

  // Enter a successful exclusive write, keeping its read's handshakes
  function void apply_excl_success(axl_axi_txn t, int dw_bytes, resv_t r);
    int n0;
    n0 = n_tags;
    apply_write(t, dw_bytes);
    if (!lines.exists(r.la)) return;
    foreach (lines[r.la][i]) begin
      if (lines[r.la][i].tag >= n0) begin
        lines[r.la][i].excl = 1'b1;
        lines[r.la][i].rd_ta = r.ta;
        lines[r.la][i].rd_td = r.td;
      end
    end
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
          rec.tag = n_tags;
          rec.wild = 1'b0;
          rec.excl = 1'b0;
          rec.inval = 1'b0;
          rec.rd_ta = 0;
          rec.rd_td = 0;
          rec.alt.delete();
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
    n_tags++;
    n_writes_applied++;
  endfunction

  // Legal values of byte a for a read with AR handshake at ta and last R beat at td, issued by
  // port rd_port. The value of the last write completed before ta is legal, and so is that of
  // every write whose [AW, B] interval overlaps [AW of that write, td]. A write is dropped when
  // a later-accepted write of the same port to the byte completed before ta: one port's
  // accesses to a line are performed in the order the port accepted them. For an atomic's
  // original value (self_port >= 0, ta its AW handshake) that ordering is used in full: writes
  // of its port accepted after it are not legal, nor those followed by a later-accepted write
  // of its port accepted before it, and its own record (skip_tag) is left out. vals_wild is set
  // when a record of any value (a raced AtomicStore) is legal.
  function void legal_values(bit [39:0] a, longint ta, longint td, ref bit [7:0] vals[$],
                             input int self_port = -1, input int skip_tag = -1);
    bit [33:0] la;
    int        off;
    int        n;
    int        last;  // index in the history of the last write completed before ta (-1: none)
    int        cand[$];
    longint    lo;
    bit        keep;
    bit        own_before;  // a write of self_port accepted before ta covers the byte
    bit [7:0]  v;
    bit [7:0]  vs[$];
    vals.delete();
    vals_wild = 1'b0;
    la = a[39:6];
    off = int'(a[5:0]);
    if (!lines.exists(la)) begin
      vals.push_back(init_byte_at(a, ta));
      return;
    end
    n = lines[la].size();
    last = -1;
    own_before = 1'b0;
    for (int i = 0; i < n; i++) begin
      if (lines[la][i].tag == skip_tag) continue;
      if (!lines[la][i].mask[off]) continue;
      if (self_port >= 0 && lines[la][i].port == self_port) begin
        if (lines[la][i].aw > ta) continue;
        if (lines[la][i].aw < ta) own_before = 1'b1;
      end
      if (lines[la][i].b < ta) begin
        if (last < 0 || lines[la][i].b > lines[la][last].b) last = i;
      end
    end
    lo = (last < 0) ? T_MIN : lines[la][last].aw;
    for (int i = 0; i < n; i++) begin
      if (lines[la][i].tag == skip_tag) continue;
      if (!lines[la][i].mask[off]) continue;
      if (self_port >= 0 && lines[la][i].port == self_port && lines[la][i].aw > ta) continue;
      if (i == last || (lines[la][i].aw <= td && lines[la][i].b >= lo)) cand.push_back(i);
    end
    if (last < 0 && !own_before) vals.push_back(init_byte_at(a, ta));
    foreach (cand[c]) begin
      keep = 1'b1;
      for (int j = 0; j < n; j++) begin
        if (j == cand[c] || lines[la][j].tag == skip_tag) continue;
        if (!lines[la][j].mask[off] || lines[la][j].port != lines[la][cand[c]].port) continue;
        if (lines[la][j].aw > lines[la][cand[c]].aw && lines[la][j].b < ta) keep = 1'b0;
        if (self_port >= 0 && lines[la][j].port == self_port &&
            lines[la][j].aw > lines[la][cand[c]].aw && lines[la][j].aw < ta) begin
          keep = 1'b0;
        end
      end
      if (!keep) continue;
      if (lines[la][cand[c]].wild) vals_wild = 1'b1;
      vs.delete();
      vs.push_back(lines[la][cand[c]].data[off]);
      foreach (lines[la][cand[c]].alt[k]) vs.push_back(lines[la][cand[c]].alt[k][8*off+:8]);
      foreach (vs[x]) begin
        v = vs[x];
        keep = 1'b1;
        foreach (vals[k]) if (vals[k] == v) keep = 1'b0;
        if (keep) vals.push_back(v);
      end
    end
  endfunction

  // Exact value of byte a once every write has completed (end of test, no race pending)
  function bit [7:0] final_value(bit [39:0] a, longint now);
    bit [7:0] vals[$];
    legal_values(a, now, now, vals);
    return vals[0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Maintenance (architecture, Decisions: Maintenance semantics)
  // ---------------------------------------------------------------------------------------------
  // Clean: every write whose B was sent before the command was queued is in memory at
  // completion: a memory byte after a clean queued at cycle tq must be one of
  // legal_values(a, tq, now) (the last write completed before tq, or one racing or later).
  // Invalidate (Maintenance engine chapter, Semantics): at completion no line of the scope is
  // valid unless an access performed after the command was queued brought it back; dirty data
  // is discarded; a read performed after the queueing may return the discarded data or memory's
  // data; a write (an AtomicStore too) performed after the queueing is kept if it reaches the
  // bank after the operation on its line and discarded with the line if before. apply_inval()
  // enters that as a record of the line from tq to trec (a cycle after the completion). Each
  // byte may hold:
  // * memory's data when the operation acted on the line: the memory image at the queueing
  //   (mem_at_queue(), taken when the command was pushed; a line without one held its
  //   never-written content), or the line's content at the queueing (its dirty data may be
  //   written back between the queueing and the operation), or the memory image at trec, mem[]
  //   (write-backs after the operation carry data written since tq);
  // * the value of any write that had not completed before tq (kept if after the operation).
  // An AtomicStore kept after the operation is entered later, from original values that include
  // this record (settle_stores() holds it until then), and is legal for later reads as a write
  // that had not completed before tq.
  // maybe: the command may not have held the line at all (a set and way command: the way of the
  // line is not known), so the values the line could hold without it stay legal too. Returns ""
  // or why mem[] is impossible: a memory byte that no write, no AtomicStore or write still in
  // flight and no never-written content explains.
  function string apply_inval(bit [33:0] la, longint tq, longint trec, bit [7:0] mem[64],
                              bit maybe = 1'b0);
    bit [7:0] vals[64][$];
    bit       known;
    bit       unk[64];
    bit [7:0] kept[$];
    bit [7:0] q_img;
    bit       any;
    string    why;
    why = "";
    any = 1'b0;
    // a line whose only write is an AtomicStore still held (completed after the invalidate was
    // queued, entered after its records) gets its record too: the invalidate may have emptied
    // the line after the store wrote it
    if (!lines.exists(la)) begin
      if (!store_held_on(la)) return "";
      lines[la] = {};
    end
    for (int off = 0; off < AXL_LINE_BYTES; off++) begin
      q_img = (mem_q.exists(tq) && mem_q[tq].exists(la)) ? mem_q[tq][la][8*off+:8] :
        init_byte_at({la, 6'(off)}, tq);
      vals[off].push_back(q_img);
      legal_values({la, 6'(off)}, tq, tq, kept);
      if (vals_wild) any = 1'b1;
      foreach (kept[k]) add_val(vals[off], kept[k]);
      if (maybe) begin
        legal_values({la, 6'(off)}, tq, trec, kept);
        if (vals_wild) any = 1'b1;
        foreach (kept[k]) add_val(vals[off], kept[k]);
      end
      known = (mem[off] == init_byte({la, 6'(off)}));
      // A line the model answers with a read error (its memory copy written back poisoned, or
      // a downstream error range): no read returns its memory bytes, so any value is legal
      // (a poisoned word is written back as the array held it, uncorrectable).
      if (line_dram_resp({la, 6'(off)}) != OKAY) known = 1'b1;
      foreach (lines[la][i]) begin
        if (!lines[la][i].mask[off]) continue;
        if (lines[la][i].wild) known = 1'b1;
        if (lines[la][i].data[off] == mem[off]) known = 1'b1;
        foreach (lines[la][i].alt[k]) if (lines[la][i].alt[k][8*off+:8] == mem[off]) known = 1'b1;
        if (lines[la][i].b < tq || lines[la][i].aw > trec) continue;
        add_val(vals[off], lines[la][i].data[off]);
        foreach (lines[la][i].alt[j]) add_val(vals[off], lines[la][i].alt[j][8*off+:8]);
      end
      unk[off] = !known;
    end
    // Memory bytes no entered write explains: written by an AtomicStore still held or by a write
    // still in flight. A held store's possible results come from the history with this record,
    // entered for the computation without mem[] (the bytes being explained: an original value
    // cannot be the store's own result).
    lines[la].push_back(inval_rec(tq, trec, any, vals));
    in_flight_bytes(la, trec, mem, unk);
    void'(lines[la].pop_back());
    n_tags--;
    // the record: the memory image at trec first, then the values above
    for (int off = 0; off < AXL_LINE_BYTES; off++) begin
      kept = vals[off];
      vals[off] = {mem[off]};
      foreach (kept[k]) add_val(vals[off], kept[k]);
    end
    lines[la].push_back(inval_rec(tq, trec, any, vals));
    n_inval_lines++;
    for (int off = 0; off < AXL_LINE_BYTES && why == ""; off++) begin
      if (unk[off]) begin
        why = $sformatf(
          "memory byte %010h = %02h after an invalidate: no write of it and not %s",
          {
            la, 6'(off)
          },
          mem[off],
          "its never-written content"
        );
      end
    end
    return why;
  endfunction

  // An invalidation record from tq to trec whose bytes may hold the values vals (any value when
  // wild): the first value of each byte in data, alternative k the (k+1)-th value of each byte,
  // or its first where it has fewer
  function wrec_t inval_rec(longint tq, longint trec, bit wild, ref bit [7:0] vals[64][$]);
    wrec_t      rec;
    int         n_alt;
    bit [511:0] line_v;
    rec.aw = tq;
    rec.b = trec;
    rec.port = -1;
    rec.id = -1;
    rec.tag = n_tags++;
    rec.mask = '1;
    rec.wild = wild;
    rec.excl = 1'b0;
    rec.inval = 1'b1;
    rec.rd_ta = 0;
    rec.rd_td = 0;
    rec.alt.delete();
    n_alt = 0;
    for (int off = 0; off < AXL_LINE_BYTES; off++) begin
      rec.data[off] = vals[off][0];
      if (vals[off].size() - 1 > n_alt) n_alt = vals[off].size() - 1;
    end
    for (int k = 1; k <= n_alt; k++) begin
      line_v = '0;
      for (int off = 0; off < AXL_LINE_BYTES; off++) begin
        line_v[8*off+:8] = (k < vals[off].size()) ? vals[off][k] : vals[off][0];
      end
      rec.alt.push_back(line_v);
    end
    return rec;
  endfunction

  // Add v to a byte's value list unless it is there
  static function void add_val(ref bit [7:0] vals[$], input bit [7:0] v);
    foreach (vals[k]) if (vals[k] == v) return;
    vals.push_back(v);
  endfunction

  // Clear unk[off] for each byte of line la whose memory value mem[off] an AtomicStore still
  // held, or a write or atomic still open, sent by cycle t, may have written: a held store by
  // one of its possible results (any value when it is raced or waits for an open write), an
  // open write by its data, an open atomic (its result not known yet) by any value.
  function void in_flight_bytes(bit [33:0] la, longint t, bit [7:0] mem[64], ref bit unk[64]);
    bit [39:0]  oaddr;
    bit [39:0]  a;
    bit [39:0]  ba;
    bit [15:0]  lanes;
    int         n;
    int         dw_bytes;
    bit         wild;
    bit [63:0]  alts[$];
    axl_axi_txn w;
    dw_bytes = int'(PDW / 8);
    foreach (pend_store[i]) begin
      if (pend_store[i].addr[39:6] != la || pend_store[i].t_issue > t) continue;
      wild = store_raced(i, 1'b0) || store_waits(pend_store[i]);
      store_results(pend_store[i], dw_bytes, oaddr, n, alts, wild);
      for (int k = 0; k < n; k++) begin
        a = oaddr + 40'(k);
        if (wild) unk[a[5:0]] = 1'b0;
        foreach (alts[j]) if (alts[j][8*k+:8] == mem[a[5:0]]) unk[a[5:0]] = 1'b0;
      end
    end
    foreach (open_wr[i]) begin
      w = open_wr[i];
      if (w.t_issue > t || !txn_touches_line(w, la)) continue;
      for (int b = 0; b <= int'(w.len) && b < w.data.size(); b++) begin
        a = beat_addr(w.addr, w.len, w.size, w.burst, b);
        lanes = beat_lanes(a, w.size, dw_bytes);
        if (!is_atomic(w) && b < w.strb.size()) lanes &= w.strb[b];
        for (int k = 0; k < dw_bytes; k++) begin
          if (!lanes[k]) continue;
          ba = lane_addr(a, k, dw_bytes);
          if (ba[39:6] != la) continue;
          if (is_atomic(w) || w.data[b][8*k+:8] == mem[ba[5:0]]) unk[ba[5:0]] = 1'b0;
        end
      end
    end
  endfunction

  // The memory image of line la when an invalidate was queued at cycle tq (taken when it was
  // pushed, for the lines of its scope with a write history; apply_inval() reads it)
  function void mem_at_queue(longint tq, bit [33:0] la, bit [7:0] img[64]);
    bit [511:0] v;
    for (int i = 0; i < AXL_LINE_BYTES; i++) v[8*i+:8] = img[i];
    mem_q[tq][la] = v;
  endfunction

  // Reads (and atomic returns) that end at or after cycle t are not checked until
  // release_hold(): an invalidate queued at t may change what they may return.
  function void hold_from(longint t);
    if (t < maint_hold) maint_hold = t;
  endfunction

  function void release_hold();
    maint_hold = 64'h7FFF_FFFF_FFFF_FFFF;
    mem_q.delete();
  endfunction

  // Lines written since reset (the footprint read back at the end of a test)
  function void footprint(ref bit [33:0] las[$]);
    las.delete();
    foreach (lines[l]) las.push_back(l);
  endfunction

  // Whether an AtomicStore not yet entered writes line la
  function bit store_held_on(bit [33:0] la);
    foreach (pend_store[i]) if (pend_store[i].addr[39:6] == la) return 1'b1;
    return 1'b0;
  endfunction

  // The footprint and the lines of the AtomicStores not yet entered (the lines an invalidate
  // may have emptied)
  function void inval_footprint(ref bit [33:0] las[$]);
    bit held[bit [33:0]];
    footprint(las);
    foreach (pend_store[i]) begin
      if (!lines.exists(pend_store[i].addr[39:6])) held[pend_store[i].addr[39:6]] = 1'b1;
    end
    foreach (held[l]) las.push_back(l);
  endfunction
endclass
