// -----------------------------------------------------------------------------------------------
// axl_test_stress -- integrated random stress of every feature at once, from every port.
// Function : phases of random traffic on all ports: every burst type, size and alignment,
//            partial strobes, random QoS, AxCACHE and AxUSER, atomics, exclusive pairs, line
//            streams, a conflict region, fill chases, a read-only region, the scratchpad
//            aperture, refills answered SLVERR or DECERR; under traffic way masks rewritten,
//            tag and data errors injected, backpressure and DRAM latency, reordering and gaps
//            per phase. Checked by the scoreboards, the protocol checkers and, at each phase
//            end, the error log. Plus-args: +STRESS_MAINT, +STRESS_SPLIT, +STRESS_SCRUB
//            (maintenance with aimed range cleans, scratchpad splits, patrol scrubber),
//            +STRESS_FUSE (a bank fuse setting chosen by the seed), +STRESS_PWR (random way
//            power events, among them demand reads of a line placed in a way then put in
//            retention), +STRESS_CYCLES (cycle target: 50,000 per bank, 200,000 on Gateway).
//            Fails on a stall and below the required counts of races and features. Test plan,
//            section Stress.
// Latency  : DRAM model latency 20 to 150 cycles, chosen per phase.
// Handshake: at most 16 transactions open per port; read-back at the end.
// -----------------------------------------------------------------------------------------------
class axl_test_stress extends axl_test_atomic_base;
  // Regions (byte addresses); the conflict region's lines are built from bank, set and tag
  localparam bit [39:0] SH_BASE = 40'h00_2000_0000;  // shared by all ports
  localparam bit [39:0] SH_SIZE = 40'h2000;
  localparam bit [39:0] EX_BASE = 40'h00_2100_0000;  // exclusive pairs, 8 lines
  localparam bit [39:0] EX_SIZE = 40'h200;
  localparam bit [39:0] PR_BASE = 40'h00_2200_0000;  // private, one slice per port
  localparam bit [39:0] PR_SIZE = 40'h4000;
  localparam bit [39:0] PR_STEP = 40'h10_0000;
  localparam bit [39:0] RO_BASE = 40'h00_2800_0000;  // read only (invalidate is harmless)
  localparam bit [39:0] RO_SIZE = 40'h2000;
  localparam bit [39:0] ST_BASE = 40'h00_3000_0000;  // ascending streams, per port
  localparam bit [39:0] ST_STEP = 40'h100_0000;
  localparam bit [39:0] ER_BASE = 40'h00_6000_0000;  // never-touched lines for DRAM errors
  localparam bit [39:0] FC_BASE = 40'h00_7000_0000;  // never-touched lines for fill chases
  localparam bit [39:0] CF_BASE = 40'h01_0000_0000;  // conflict region (tags from here)
  localparam int unsigned CF_SETS = 2;  // sets per bank in the conflict region
  localparam int unsigned ER_LINES = 6;  // DRAM error lines per phase
  localparam int unsigned MAX_OUT = 16;  // open transactions per port
  localparam int unsigned INJ_TIMEOUT = 3000;  // cycles for an armed injection to be taken
  localparam int unsigned STALL_CYCLES = 20000;  // no response with requests open: a hang

  // ERR_INJ, ERR_STATUS, IRQ and maintenance register fields (Registers chapter)
  localparam bit [11:0] R_ERR_INJ = 12'h080;
  localparam bit [11:0] R_ERR_STATUS = 12'h100;
  localparam bit [11:0] R_ERR_COUNT = 12'h114;
  localparam bit [11:0] R_ERR_CLEAR = 12'h118;
  localparam bit [11:0] R_IRQ_STATUS = 12'h120;
  localparam bit [11:0] R_IRQ_ENABLE = 12'h124;
  localparam bit [11:0] R_IRQ_CLEAR = 12'h128;
  localparam bit [11:0] R_CTRL = 12'h018;
  localparam bit [11:0] R_SP_BASE_LO = 12'h030;
  localparam bit [11:0] R_SP_WAYS = 12'h038;
  localparam bit [11:0] R_SP_STATUS = 12'h03C;
  localparam bit [11:0] R_PART_MASK0 = 12'h040;
  localparam bit [11:0] R_MAINT_CMD = 12'h060;
  localparam bit [11:0] R_MAINT_START_LO = 12'h064;
  localparam bit [11:0] R_MAINT_START_HI = 12'h068;
  localparam bit [11:0] R_MAINT_END_LO = 12'h06C;
  localparam bit [11:0] R_MAINT_END_HI = 12'h070;
  localparam bit [11:0] R_MAINT_SET_WAY = 12'h074;
  localparam bit [11:0] R_MAINT_STATUS = 12'h078;
  localparam bit [11:0] R_SCRUB_INTERVAL = 12'h088;
  localparam bit [31:0] IRQ_ERR = 32'h1;
  localparam bit [31:0] IRQ_MAINT = 32'h2;
  localparam bit [31:0] MAINT_PUSH = 32'h8000_0000;
  localparam int unsigned MAINT_TIMEOUT = 40000;
  localparam longint CYCLES_PER_BANK = 50000;  // cycle target of a run per bank
  localparam int unsigned AIM_WRITES = 96;  // at most, writes into a range clean's lines
  localparam int unsigned AIM_LINES = 2;  // first lines of a range clean that the writes hit
  localparam int unsigned AIM_WAIT = 2000;  // cycles for the first aimed write to complete
  localparam int unsigned HOT_OPS = 24;  // operations (or write pairs) per port of a hot line
  localparam int unsigned HT_TAG0 = 32'h5000;  // tags of the hot-line region's lines
  localparam int unsigned SPLIT_TIMEOUT = 60000;
  localparam int unsigned QUIET_TIMEOUT = 20000;
  localparam int unsigned SETTLE = 40;  // cycles for a fill, a merge buffer drain
  localparam bit [11:0] R_SCRUB_PASS = 12'h08C;
  localparam int unsigned SCRUB_STEP_MAX = 40;  // cycles a scrub step may take under traffic
  localparam int unsigned SC_TAG0 = 32'h6000;  // tags of the scrub case's lines (no other use)
  localparam bit [39:0] WK_BASE = 40'h00_5800_0000;  // lines of the wake cases (no other use)

  // A range clean under traffic: DRAM bytes at its completion, checked once the phase is idle
  typedef struct {
    longint    t_q;
    longint    t_c;
    bit [39:0] addr[$];
    bit [7:0]  val[$];
  } clean_snap_t;

  // Knobs
  int unsigned n_phases = 3;  // at least
  longint      min_cycles;  // cycle target of the run
  int unsigned txn_per_phase = 130;  // per port
  int unsigned at_pct = 12;
  int unsigned ex_pct = 5;
  int unsigned exw_pct = 6;  // plain writes and atomics into the exclusive lines
  int unsigned st_pct = 4;
  int unsigned er_pct = 5;
  int unsigned cf_pct = 18;
  int unsigned ro_pct = 5;
  int unsigned fc_pct = 8;  // fill chases
  int unsigned sp_pct = 3;  // scratchpad aperture (DECERR) and window (+STRESS_SPLIT=1)
  bit          en_maint;
  bit          en_split;
  bit          en_scrub;
  bit          en_ue;  // uncorrectable injections (stress_err)
  bit          at_on_er;  // atomics on DRAM error lines (stress_err)
  int unsigned min_victim_wb = 4;  // required race counts over the whole test
  int unsigned min_write_fill = 2;

  // State
  bit [33:0]   cf_lines[$];  // conflict-region lines random traffic uses
  bit [33:0]   cf_spare[AXL_MAX_BANKS][$];  // other tags of the conflict sets, for the tests
  bit [33:0]   er_lines[bit [33:0]];  // DRAM error lines of the current phase
  bit [33:0]   er_next;  // next never-touched error line
  bit [33:0]   quarantine[bit [33:0]];  // lines random traffic must not touch
  bit          quiet_bank[AXL_MAX_BANKS];  // random traffic keeps out of these banks
  bit          quiet_ap;  // random traffic keeps out of the scratchpad aperture
  bit          stop_traffic;
  bit          stop_events;
  bit          events_done;
  bit          phase_busy;
  int unsigned st_line[NP];  // next stream line of each port
  axl_axi_txn  open_txns[$];  // sent and not closed (for the quiet windows)
  axl_axi_txn  excl_last_wr[NP][4];  // last exclusive write of each port and exclusive ID
  bit [33:0]   ex_live[int];  // line of each port's exclusive pair between its read and write
  int unsigned n_fail_fills;  // manager-port refills of error lines this phase
  int unsigned n_ce_inj;
  int unsigned n_ue_inj;
  int unsigned n_at_sent;
  int unsigned n_ex_pairs;
  int unsigned n_ex_interfere;  // exclusive pairs with another port's write in their gap
  int unsigned n_streams;
  int unsigned n_er_sent;
  int unsigned n_mask_writes;
  int unsigned n_maint;
  int unsigned n_split;
  int unsigned n_chase;
  int unsigned n_aim_writes;  // writes sent into the range of a running range clean
  int unsigned n_aim_cleans;  // range cleans with aimed writes
  int unsigned n_aim_phase;  // range cleans with aimed writes in the current phase
  int unsigned n_hot;  // hot-line events
  int unsigned n_inval_big;  // invalidates of a partition or of the whole cache
  int unsigned n_phases_run;
  bit          ph_spread;  // this phase's DRAM idles R often: the beats of a fill spread out
  bit [33:0]   fc_next;  // next never-touched fill-chase line
  longint      mgr_beat[bit [33:0]];  // first refill beat of each fill-chase line (manager R)
  bit [33:0]   mgr_id_la[NM][64];  // line of each manager read ID
  int unsigned sp_cur;  // open scratchpad ways
  int unsigned part_mask[AXL_MAX_PARTS];
  bit          ue_allowed;  // error log kinds: an uncorrectable data error may be logged
  clean_snap_t snaps[$];
  longint      t_start;
  bit          aim_writes;  // the range clean being pushed gets writes into its lines
  bit          aim_flowing;  // the first write aimed at the range clean being pushed completed
  int unsigned scrub_iv;  // SCRUB_INTERVAL of the phase (0: off)
  int unsigned n_scrub_ce;  // single-bit errors left to the patrol scrubber and found by it
  int unsigned n_scrub_try;  // scrub cases started (a fresh line each)
  bit          trace_on;  // +STRESS_TRACE=<line address>: print every access of that line
  bit          trace_chase;  // +STRESS_TRACE_CHASE: print the timing of every fill chase
  bit [33:0]   trace_la;
  // Way power events (+STRESS_PWR=1)
  bit          en_pwr;
  axl_pwr_ctl  pwr_ctl;
  int unsigned n_pwr_req;  // WAY_PWR writes
  int unsigned n_pwr_refused;  // of them refused (scratchpad ways)
  int unsigned n_pwr_wait;  // of them waited for until every way was settled
  int unsigned n_pwr_idle;  // idle timer writes
  int unsigned n_wake_try;  // wake cases started (a fresh line each)
  int unsigned n_wake_case;  // wake cases completed
  longint      t_wake_last;  // cycle the last wake case completed
  int unsigned n_wake_off;  // wake cases that took their way through OFF first

  function new(axl_env e, string test_name = "stress");
    super.new(test_name, e);
    min_cycles = CYCLES_PER_BANK * longint'(DV_CFG.num_banks);
    void'($value$plusargs("STRESS_CYCLES=%d", min_cycles));
    pick_fuse();
    // the last phase may run past the target; then the read-back and the final clean
    max_cycles = 2 * min_cycles + 400000;
    do_readback = 1'b1;
    id_range = 8;
    max_len = 15;
    long_pct = 4;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fuse setting (+STRESS_FUSE=1; Bank sparing chapter): chosen from the seed before reset
  // release, out of: none, each single physical bank disabled, and on a configuration with a
  // spare and four logical banks every pair of physical banks (degraded operation on two
  // banks); setting index = seed modulo the number of settings. A +FUSE_DIS plus-arg wins.
  // ---------------------------------------------------------------------------------------------
  function void pick_fuse();
    int unsigned             v;
    int unsigned             sd;
    int unsigned             idx;
    bit [AXL_MAX_PBANKS-1:0] m[$];
    int unsigned             npb;
    v = 0;
    void'($value$plusargs("STRESS_FUSE=%d", v));
    if (v == 0) return;
    sd = 1;
    void'($value$plusargs("SEED=%d", sd));
    npb = axl_pbanks(DV_CFG);
    m.push_back('0);
    for (int p = 0; p < int'(npb); p++) m.push_back(AXL_MAX_PBANKS'(1) << p);
    if (DV_CFG.num_spare != 0 && DV_CFG.num_banks == 4) begin
      for (int p = 0; p < int'(npb); p++) begin
        for (int q = p + 1; q < int'(npb); q++) begin
          m.push_back((AXL_MAX_PBANKS'(1) << p) | (AXL_MAX_PBANKS'(1) << q));
        end
      end
    end
    idx = sd % m.size();
    axl_fuse_cfg::choose(idx != 0, m[idx]);
    $display("stress: fuse setting %0d of %0d chosen by seed %0d: mask 0x%02h", idx, m.size(), sd,
             m[idx]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Address helpers
  // ---------------------------------------------------------------------------------------------
  // Banks a transaction touches (size-aligned container of every beat)
  function bit [AXL_MAX_BANKS-1:0] txn_banks(axl_axi_txn t);
    bit [AXL_MAX_BANKS-1:0] m;
    bit [39:0]              a;
    m = '0;
    for (int b = 0; b <= int'(t.len); b++) begin
      a = axl_ref_model::beat_addr(t.addr, t.len, t.size, t.burst, b) & ~((40'd1 << t.size) - 1);
      m[bank_of(a[39:6])] = 1'b1;
    end
    return m;
  endfunction

  function bit txn_in_aperture(axl_axi_txn t);
    bit [39:0] a;
    for (int b = 0; b <= int'(t.len); b++) begin
      a = axl_ref_model::beat_addr(t.addr, t.len, t.size, t.burst, b);
      if (env.model.in_aperture(a)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit txn_quarantined(axl_axi_txn t);
    bit [39:0] a;
    for (int b = 0; b <= int'(t.len); b++) begin
      a = axl_ref_model::beat_addr(t.addr, t.len, t.size, t.burst, b);
      if (quarantine.exists(a[39:6])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Whether random traffic may send t now
  function bit may_send(axl_axi_txn t);
    bit [AXL_MAX_BANKS-1:0] m;
    if (txn_quarantined(t)) return 1'b0;
    m = txn_banks(t);
    for (int b = 0; b < int'(AXL_MAX_BANKS); b++) if (m[b] && quiet_bank[b]) return 1'b0;
    if (quiet_ap && txn_in_aperture(t)) return 1'b0;
    return 1'b1;
  endfunction

  // Open transactions touching bank b (closed ones are dropped)
  function int unsigned open_in_bank(int b);
    axl_axi_txn  keep[$];
    int unsigned n;
    n = 0;
    foreach (open_txns[i]) begin
      if (open_txns[i].closed) continue;
      keep.push_back(open_txns[i]);
      if (txn_banks(open_txns[i]) [b]) n++;
    end
    open_txns = keep;
    return n;
  endfunction

  function int unsigned open_in_aperture();
    int unsigned n;
    n = 0;
    foreach (open_txns[i]) if (!open_txns[i].closed && txn_in_aperture(open_txns[i])) n++;
    return n;
  endfunction

  // Refills in flight in the DRAM models for lines of bank b
  function int unsigned dram_reads_in_bank(int b);
    int unsigned n;
    n = 0;
    foreach (env.dram[m]) begin
      foreach (env.dram[m].rd_pend[i]) if (bank_of(env.dram[m].rd_pend[i].addr[39:6]) == b) n++;
      if (env.dram[m].r_busy && bank_of(env.dram[m].r_cur.addr[39:6]) == b) n++;
    end
    return n;
  endfunction

  // Send through the environment once the port has room, tracked for the quiet windows.
  // Random traffic (check = 1) is dropped when it may no longer be sent after the wait.
  task send_t(axl_axi_txn t, bit chk = 1'b0);
    while (env.sb[t.port].outstanding() >= MAX_OUT) @(posedge env.s_vif[0].clk);
    if (chk && !may_send(t)) return;
    env.send(t);
    if (open_txns.size() > 512) void'(open_in_bank(0));  // drops the closed ones
    open_txns.push_back(t);
    // (no fork here: a forked thread would change the random sequence of the run it traces)
    if (trace_on && axl_ref_model::txn_touches_line(t, trace_la)) begin
      $display("stress: trace %09h: sent %s", trace_la, t.sprint());
    end
  endtask

  // Random traffic that must be sent (the write of an exclusive pair, another port's write in
  // its gap): waits until the port has room and the transaction may be sent in that same cycle.
  // A check made before the wait for room would let it into a bank that became quiet meanwhile,
  // where it could take the uncorrectable injection armed for the test's own line: a live line
  // would then be poisoned without the reference model knowing it.
  task send_allowed(axl_axi_txn t);
    forever begin
      while (env.sb[t.port].outstanding() >= MAX_OUT) @(posedge env.s_vif[0].clk);
      if (may_send(t)) break;
      env.wait_cycles(8);
    end
    send_t(t);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Transaction generators
  // ---------------------------------------------------------------------------------------------
  function bit [4:0] rand_user();
    return 5'($urandom);
  endfunction

  // Partition of an atomic: 0 or an ID at or above the configured count (folded to 0). Partition
  // 0 always keeps way 0, which is never a scratchpad way: an atomic of a partition without a
  // cache way answers SLVERR on a miss only, which the model cannot know (Atomic unit chapter)
  function bit [2:0] at_part();
    if (DV_CFG.num_parts >= AXL_MAX_PARTS || $urandom_range(1, 0) == 0) return 3'd0;
    return 3'($urandom_range(AXL_MAX_PARTS - 1, DV_CFG.num_parts));
  endfunction

  // A random legal atomic of every type, operation, size and endianness in [lo, hi)
  function axl_axi_txn rand_atomic(int p, bit [39:0] lo, bit [39:0] hi);
    int        typ;
    int        size;
    int        n;
    int        total;
    bit        big;
    bit [5:0]  atop;
    bit [39:0] cont;
    bit [39:0] addr;
    bit [63:0] opd;
    bit [63:0] cmp;
    axl_axi_txn t;
    typ = $urandom_range(3, 0);
    size = $urandom_range(3, 0);
    n = 1 << size;
    total = (typ == 3) ? 2 * n : n;
    big = $urandom_range(1, 0);
    case (typ)
      0: atop = atop_of(1, $urandom_range(7, 0), big);
      1: atop = atop_of(2, $urandom_range(7, 0), big);
      2: atop = ATOP_SWAP;
      default: atop = ATOP_CMP;
    endcase
    if (typ >= 2) big = 1'b0;
    cont = (lo + ({$urandom, $urandom} % (hi - lo))) & ~40'(total - 1);
    addr = (typ == 3 && $urandom_range(1, 0)) ? cont + 40'(n) : cont;
    opd = corner($urandom_range(9, 0), n, big);
    if (typ == 3 && $urandom_range(1, 0)) begin
      cmp = '0;
      for (int i = 0; i < n; i++) cmp[8*i+:8] = env.model.final_value(addr + 40'(i), env.cycle());
    end else begin
      cmp = corner($urandom_range(9, 0), n, 1'b0);
    end
    t = mk_atomic(p, $urandom_range(id_range - 1, 0), addr, size, atop, opd, cmp);
    t.user = {2'($urandom), at_part()};
    return t;
  endfunction

  // A random burst inside line la of at most max_bytes bytes: INCR (aligned or not) or WRAP,
  // every size up to the port width; a write has random data and full or partial strobes
  function axl_axi_txn rand_in_line(int p, bit [33:0] la, bit wr, int unsigned max_bytes);
    int unsigned size;
    int unsigned nb;
    int unsigned len;
    int unsigned off;
    int unsigned beats;
    bit [1:0]    burst;
    axl_axi_txn  t;
    size = $urandom_range(max_size, 0);
    nb = 1 << size;
    if (nb > max_bytes) begin
      size = $clog2(max_bytes);
      nb = max_bytes;
    end
    if (nb * 2 <= max_bytes && $urandom_range(2, 0) == 0) begin
      burst = AXL_BURST_WRAP;
      len = 1;
      while (nb * (2 * (len + 1)) <= max_bytes && len < 15 && $urandom_range(
        1, 0
      ) != 0) begin
        len = 2 * len + 1;
      end
      off = $urandom_range(AXL_LINE_BYTES / nb - 1, 0) * nb;
    end else begin
      burst = AXL_BURST_INCR;
      off = $urandom_range(AXL_LINE_BYTES - 1, 0);
      if ($urandom_range(3, 0) != 0) off = off & ~(nb - 1);
      beats = (AXL_LINE_BYTES - (off & ~(nb - 1))) / nb;
      if (beats * nb > max_bytes) beats = max_bytes / nb;
      if (beats == 0) beats = 1;
      len = $urandom_range(beats - 1, 0);
    end
    t = mk(wr, p, $urandom_range(id_range - 1, 0), {la, 6'd0} + 40'(off), len, size, burst);
    if (wr && $urandom_range(1, 0) != 0) fill_write(t, 1'b0);
    t.user = rand_user();
    return t;
  endfunction

  // A conflict-region access: whole-line write or read, partial write, narrow or WRAP read
  function axl_axi_txn rand_cf(int p);
    bit [33:0]  la;
    bit [39:0]  a;
    axl_axi_txn t;
    int         k;
    la = cf_lines[$urandom_range(cf_lines.size() - 1, 0)];
    a = {la, 6'd0};
    k = $urandom_range(5, 0);
    case (k)
      0, 1: t = mk_line(1'b1, p, $urandom_range(id_range - 1, 0), a);
      2: t = mk_line(1'b0, p, $urandom_range(id_range - 1, 0), a);
      3: t = rand_in_line(p, la, 1'b1, AXL_LINE_BYTES);
      default: t = rand_in_line(p, la, 1'b0, AXL_LINE_BYTES);
    endcase
    t.user = rand_user();
    return t;
  endfunction

  // An access to a DRAM error line: a read, a write of at most half a line, or an atomic
  // (at_on_er: an atomic whose refill fails must answer the refill's error)
  function axl_axi_txn rand_er(int p);
    bit [33:0]  ls[$];
    bit [33:0]  la;
    bit [39:0]  a;
    axl_axi_txn t;
    foreach (er_lines[l]) ls.push_back(l);
    la = ls[$urandom_range(ls.size() - 1, 0)];
    a = {la, 6'd0};
    case ($urandom_range(
      3, 0
    ))
      0: t = mk_line(1'b0, p, $urandom_range(id_range - 1, 0), a);
      1: t = rand_in_line(p, la, 1'b1, AXL_LINE_BYTES / 2);  // never the whole line
      2: begin
        if (at_on_er) t = rand_atomic(p, a, a + 40'(AXL_LINE_BYTES));
        else t = rand_in_line(p, la, 1'b0, AXL_LINE_BYTES);
      end
      default: t = rand_in_line(p, la, 1'b0, AXL_LINE_BYTES);
    endcase
    return t;
  endfunction

  // Scratchpad aperture: the window (exact data, +STRESS_SPLIT=1) or the aperture above it
  // (DECERR, nothing written)
  function axl_axi_txn rand_sp(int p);
    bit [39:0]       lo;
    longint unsigned w;
    w = env.model.window_bytes();
    lo = env.model.sp_base;
    if (en_split && w >= 4096 && $urandom_range(3, 0) != 0) begin
      return rand_txn(p, lo, lo + 40'((w > 40'h4000) ? 40'h4000 : w));
    end
    return rand_txn(p, lo + 40'(w), lo + 40'(w) + 40'h1000);
  endfunction

  // Every beat of a write writes at least one byte. (A beat with no strobe still makes a write
  // of its line at the bank, which clears the line's reservations; the reference model takes a
  // write that writes no byte as no write of the line, so such writes stay out of the
  // exclusive lines.)
  function void ensure_strobes(axl_axi_txn t);
    bit [39:0] a;
    bit [15:0] lanes;
    for (int b = 0; b <= int'(t.len); b++) begin
      a = axl_ref_model::beat_addr(t.addr, t.len, t.size, t.burst, b);
      lanes = axl_ref_model::beat_lanes(a, t.size, PBYTES);
      if ((t.strb[b] & lanes) == '0) t.strb[b] = lanes;
    end
  endfunction

  // Line of a plain write into the exclusive region: most often one another port holds a
  // reservation of right now (between its exclusive read and write)
  function bit [33:0] ex_target(int p);
    bit [33:0] ls[$];
    foreach (ex_live[q]) if (q != p) ls.push_back(ex_live[q]);
    if (ls.size() > 0 && $urandom_range(3, 0) != 0) return ls[$urandom_range(ls.size()-1, 0)];
    return EX_BASE[39:6] + 34'($urandom_range(int'(EX_SIZE) / 64 - 1, 0));
  endfunction

  // Exclusive read, then exclusive write of the same ID, address and size
  task excl_pair(int p);
    axl_axi_txn r;
    axl_axi_txn w;
    axl_axi_txn x;
    int         size;
    int         id;
    bit [39:0]  a;
    size = $urandom_range(max_size, 0);
    id = 8 + $urandom_range(3, 0);
    // a requester does not start an exclusive sequence on an ID whose exclusive write is still
    // open: which reservation that write ends is not specified
    if (excl_last_wr[p][id-8] != null && !excl_last_wr[p][id-8].closed) return;
    a = (EX_BASE + ({$urandom, $urandom} % EX_SIZE)) & ~((40'd1 << size) - 1);
    r = mk_excl(1'b0, p, id, a, size);
    r.user = rand_user();
    if (!may_send(r)) return;
    send_t(r, 1'b1);
    if (r.t_issue == 0) return;  // dropped: its bank became quiet while the port was full
    wait (r.closed);
    if (trace_on && axl_ref_model::txn_touches_line(r, trace_la)) begin
      $display("stress: trace %09h: done %s", trace_la, r.sprint());
    end
    // usually at once; sometimes after a long gap, in which other ports' writes to the line
    // must make the exclusive write fail
    ex_live[p] = a[39:6];
    if ($urandom_range(2, 0) == 0) begin
      // sometimes another port writes the line (plain write or atomic) and completes in the
      // gap: the exclusive write must then fail
      if ($urandom_range(1, 0) != 0) begin
        x = ($urandom_range(2, 0) == 0) ?
          rand_atomic((p + 1) % NP, {a[39:6], 6'd0}, {a[39:6], 6'd0} + 40'(AXL_LINE_BYTES)) :
          rand_in_line((p + 1) % NP, a[39:6], 1'b1, AXL_LINE_BYTES);
        if (!x.is_atomic()) ensure_strobes(x);
        if (may_send(x)) begin
          send_allowed(x);
          wait (x.closed);
          n_ex_interfere++;
        end
      end
      env.wait_cycles($urandom_range(300, 40));
    end else begin
      env.wait_cycles($urandom_range(6, 0));
    end
    ex_live.delete(p);
    w = mk_excl(1'b1, p, id, a, size);
    w.user = rand_user();
    send_allowed(w);
    excl_last_wr[p][id-8] = w;
    n_ex_pairs++;
  endtask

  // Eight ascending whole-line reads from the port's stream region (fresh lines)
  task stream(int p);
    bit [39:0]  a;
    bit [4:0]   user;
    axl_axi_txn t;
    user = {($urandom_range(1, 0) != 0) ? 2'd2 : 2'd0, 3'($urandom)};
    for (int k = 0; k < 8; k++) begin
      a = ST_BASE + 40'(p) * ST_STEP + 40'(st_line[p]) * 40'(AXL_LINE_BYTES);
      st_line[p]++;
      t = mk_line(1'b0, p, 12 + (k % 4), a);
      t.user = user;
      if (!may_send(t)) continue;
      send_t(t, 1'b1);
    end
    n_streams++;
  endtask

  // Writes a port's driver still has to put on AW and W (a burst on W counts its beats left)
  function int chase_load(int k);
    int n;
    n = 4 * (env.agt[k].drv.aw_q.size() + env.agt[k].drv.w_q.size());
    if (env.agt[k].drv.w_cur != null)
      n += int'(env.agt[k].drv.w_cur.len) + 1 - env.agt[k].drv.w_beat;
    return n;
  endfunction

  // Fill chase: a read miss of a never-touched line, then, at the first beat of its refill on
  // the manager port, a write into the line from another port: the write reaches the bank while
  // the fill is arriving and merges into the MSHR
  task fill_chase(int p);
    axl_axi_txn r;
    axl_axi_txn w;
    bit [33:0]  la;
    int         q;
    la = fc_next;
    fc_next += 34'd5;  // never adjacent: no stream is trained on them
    r = mk_line(1'b0, p, $urandom_range(id_range - 1, 0), {la, 6'd0});
    if (!may_send(r)) return;
    send_t(r, 1'b1);
    q = (NP > 1) ? (p + 1 + $urandom_range(NP - 2, 0)) % NP : p;
    n_chase++;
    fork
      begin
        longint t0;
        t0 = env.cycle();
        while (!mgr_beat.exists(
          la
        ) && env.cycle() - t0 < 4000 && !stop_traffic) begin
          env.wait_cycles(1);
        end
        if (mgr_beat.exists(la)) begin
          // the port with the fewest writes waiting in its driver, so that the write reaches
          // the bank within the few cycles the beats take; not held back by the test's limit
          for (int k = 0; k < int'(NP); k++) begin
            if (chase_load(k) < chase_load(q)) q = k;
          end
          // one beat: its data completes in the cycle after its AW
          w = mk(
            1'b1,
            q,
            $urandom_range(
              id_range - 1, 0
            ),
            {la, 6'd0} + 40'($urandom_range(
              AXL_LINE_BYTES / 8 - 1, 0
            ) * 8),
            0,
            $urandom_range(
              3, 0
            ),
            AXL_BURST_INCR
          );
          if ($urandom_range(1, 0) != 0) fill_write(w, 1'b0);
          w.user = rand_user();
          if (!stop_traffic && may_send(w)) begin
            env.send(w);
            open_txns.push_back(w);
            if (trace_chase) begin
              wait (w.closed);
              $display("stress: chase %09h: first beat %0d, write port %0d AW %0d W %0d B %0d", la,
                       mgr_beat[la], q, w.t_addr, w.t_first, w.t_done);
            end
          end
          mgr_beat.delete(la);
        end
      end
    join_none
  endtask

  // One random transaction (or pair or stream) of port p
  task port_step(int p);
    int unsigned r;
    axl_axi_txn  t;
    int          tries;
    r = $urandom_range(99, 0);
    if (r < ex_pct) begin
      excl_pair(p);
      return;
    end
    r -= ex_pct;
    if (r < st_pct) begin
      stream(p);
      return;
    end
    r -= st_pct;
    if (r < fc_pct) begin
      fill_chase(p);
      return;
    end
    for (tries = 0; tries < 20; tries++) begin
      r = $urandom_range(99, 0);
      if (r < exw_pct) begin
        // a plain write or an atomic on a line other ports hold reservations of: it must make
        // their exclusive writes fail
        if ($urandom_range(2, 0) == 0) begin
          t = rand_atomic(p, EX_BASE, EX_BASE + EX_SIZE);
          n_at_sent++;
        end else begin
          t = rand_in_line(p, ex_target(p), 1'b1, AXL_LINE_BYTES);
          ensure_strobes(t);
        end
      end else if (r < at_pct) begin
        t = ($urandom_range(1, 0) != 0) ? rand_atomic(p, SH_BASE, SH_BASE + SH_SIZE) :
          rand_atomic(p, PR_BASE + 40'(p) * PR_STEP, PR_BASE + 40'(p) * PR_STEP + PR_SIZE);
        n_at_sent++;
      end else if (r < at_pct + er_pct && er_lines.size() > 0) begin
        t = rand_er(p);
        n_er_sent++;
      end else if (r < at_pct + er_pct + cf_pct) begin
        t = rand_cf(p);
      end else if (r < at_pct + er_pct + cf_pct + ro_pct) begin
        t = rand_txn(p, RO_BASE, RO_BASE + RO_SIZE);
        t.kind = axl_axi_txn::AXL_RD;
        t.data.delete();
        t.strb.delete();
      end else if (r < at_pct + er_pct + cf_pct + ro_pct + sp_pct) begin
        t = rand_sp(p);
      end else if (r < 60) begin
        t = rand_txn(p, SH_BASE, SH_BASE + SH_SIZE);
      end else begin
        t = rand_txn(p, PR_BASE + 40'(p) * PR_STEP, PR_BASE + 40'(p) * PR_STEP + PR_SIZE);
      end
      if (may_send(t)) break;
      if (tries > 4) env.wait_cycles(8);
    end
    if (tries < 20) send_t(t, 1'b1);
  endtask

  task port_traffic(int p, int unsigned n);
    for (int unsigned i = 0; i < n && !stop_traffic; i++) port_step(p);
  endtask

  task all_ports(int unsigned n);
    int n_done;
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_traffic(pp, n);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  // Random way masks for every partition; partition 0 always keeps way 0 (never a scratchpad
  // way), so that atomics and the test's own lines allocate
  task write_way_masks();
    bit [31:0] m;
    int unsigned ways;
    ways = DV_CFG.num_ways;
    for (int i = 0; i < int'(DV_CFG.num_parts); i++) begin
      case ($urandom_range(
        5, 0
      ))
        0: m = 32'((1 << ways) - 1);
        1: m = (i == 0) ? 32'h1 : 32'h0;
        default: m = 32'($urandom) & 32'((1 << ways) - 1);
      endcase
      if (i == 0) m = m | 32'h1;
      reg_write(R_PART_MASK0 + 12'(4 * i), m);
      part_mask[i] = m;
      n_mask_writes++;
    end
    axl_cov_points::c_mask_change++;
  endtask

  // Choose the phase's backpressure and DRAM behaviour
  function void phase_knobs();
    ph_spread = ($urandom_range(2, 0) != 0) || (n_phases_run == 1);
    n_phases_run++;
    set_backpressure($urandom_range(100, 50), $urandom_range(100, 50), $urandom_range(30, 0));
    foreach (env.dram[m]) begin
      env.dram[m].latency = $urandom_range(150, 20);
      env.dram[m].reorder = 1'b1;
      env.dram[m].ready_pct = $urandom_range(100, 60);
      env.dram[m].resp_gap_pct = (ph_spread) ? $urandom_range(70, 40) : $urandom_range(30, 0);
      env.dram[m].b_delay_max = $urandom_range(40, 0);
    end
  endfunction

  // Fresh DRAM error lines (SLVERR or DECERR on refills) for this phase
  function void add_error_lines();
    bit [1:0]  code;
    bit [39:0] a;
    // a fresh 4 KiB page, two pages beyond the last one: no prefetch of an earlier phase's
    // stream reaches it (streams stop at page boundaries)
    er_next = ((er_next + 34'd127) & ~34'd63) + 34'd64;
    for (int i = 0; i < int'(ER_LINES); i++) begin
      code = ($urandom_range(1, 0) != 0) ? 2'b10 : 2'b11;
      a = {er_next, 6'd0};
      er_lines[er_next] = er_next;
      foreach (env.dram[m]) env.dram[m].add_error(a, a + 40'd63, code, 1'b1, 1'b0);
      env.model.add_dram_error(a, a + 40'd63, code);
      er_next += 34'd3;  // never adjacent: a burst never spans two of them
    end
  endfunction

  // The design idle and every read checked: the error ranges end
  function void remove_error_lines();
    foreach (env.dram[m]) env.dram[m].clear_errors();
    env.model.clear_dram_errors();
    er_lines.delete();
  endfunction

  // Count refills of error lines on the manager ports (each is a failed refill)
  task watch_fills();
    bit [33:0] l;
    forever begin
      @(posedge env.m_vif[0].clk);
      for (int m = 0; m < int'(NM); m++) begin
        if (env.m_vif[m].rst_n === 1'b1 && env.m_vif[m].arvalid === 1'b1 &&
            env.m_vif[m].arready === 1'b1) begin
          l = env.m_vif[m].araddr[39:6];
          if (er_lines.exists(l)) n_fail_fills++;
          mgr_id_la[m][env.m_vif[m].arid] = l;
        end
        if (env.m_vif[m].rst_n === 1'b1 && env.m_vif[m].rvalid === 1'b1 &&
            env.m_vif[m].rready === 1'b1) begin
          l = mgr_id_la[m][env.m_vif[m].rid];
          if (l >= FC_BASE[39:6] && l < fc_next && !mgr_beat.exists(l)) mgr_beat[l] = env.cycle();
        end
      end
    end
  endtask

  // One single-bit injection in a random bank, tag or data (corrected: no data changes)
  task inject_ce();
    bit [31:0] v;
    bit        tag;
    int        b;
    tag = $urandom_range(1, 0);
    b = $urandom_range(axl_fuse_cfg::lbanks() - 1, 0);
    v = {26'd0, 2'(b), tag ? 2'd0 : 2'd1, tag ? 2'd1 : 2'd0};
    reg_write(R_ERR_INJ, v);
    n_ce_inj++;
  endtask

  // Wait until ERR_INJ reads 0 under mask (injection taken); ok = 0 on time-out (disarmed)
  task wait_inj(bit [31:0] mask, output bit ok);
    longint    t0;
    bit [31:0] d;
    t0 = env.cycle();
    ok = 1'b0;
    while (env.cycle() - t0 < longint'(INJ_TIMEOUT)) begin
      reg_read(R_ERR_INJ, d);
      if ((d & mask) == 0) begin
        ok = 1'b1;
        return;
      end
      env.wait_cycles(10);
    end
    reg_write(R_ERR_INJ, 32'h0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Quiet bank and patrol scrubber
  // ---------------------------------------------------------------------------------------------
  // Keep random traffic and prefetches out of bank b until nothing of it is in flight
  task quiet_start(int b, output bit ok);
    longint t0;
    quiet_bank[b] = 1'b1;
    reg_write(R_CTRL, 32'h0);  // prefetcher off: no prefetch fill in the bank
    t0 = env.cycle();
    ok = 1'b0;
    while (env.cycle() - t0 < longint'(QUIET_TIMEOUT)) begin
      if (open_in_bank(b) == 0 && dram_reads_in_bank(b) == 0) begin
        env.wait_cycles(SETTLE);
        if (open_in_bank(b) == 0 && dram_reads_in_bank(b) == 0) begin
          ok = 1'b1;
          break;
        end
      end
      env.wait_cycles(8);
    end
    check(ok, $sformatf("bank %0d never became idle for a quiet-bank case", b));
  endtask

  task quiet_end(int b);
    quiet_bank[b] = 1'b0;
    reg_write(R_CTRL, 32'h1);
  endtask

  task send_wait_t(axl_axi_txn t);
    send_t(t);
    wait (t.closed);
    env.wait_cycles(1);
  endtask

  // Correctable data errors the patrol scrubber has found (testbench's count)
  function int unsigned scrub_ce_found();
    return axl_cov_points::c_err[0][axl_cov_points::FOUND_SCRUB];
  endfunction

  // Run the patrol scrubber at interval 1 until two passes have completed (every line checked
  // at least once after the call; ok = 0 on time-out), or, with stop_ce > 0, until it has found
  // stop_ce correctable data errors (ok = 1). Then the phase's interval again.
  task scrub_two_passes(output bit ok, input int unsigned stop_ce = 0);
    bit [31:0] d;
    bit [15:0] p0;
    longint    t0;
    longint    limit;
    reg_read(R_SCRUB_PASS, d);
    p0 = d[15:0];
    reg_write(R_SCRUB_INTERVAL, 32'd1);
    limit = 2 * longint'(DV_CFG.num_ways) * longint'(DV_CFG.sets_per_bank) * SCRUB_STEP_MAX;
    t0 = env.cycle();
    ok = 1'b0;
    while (env.cycle() - t0 < limit) begin
      env.wait_cycles(64);
      if (stop_ce > 0 && scrub_ce_found() >= stop_ce) begin
        ok = 1'b1;
        break;
      end
      reg_read(R_SCRUB_PASS, d);
      if (16'(d[15:0] - p0) >= 16'd2) begin
        ok = 1'b1;
        break;
      end
    end
    reg_write(R_SCRUB_INTERVAL, 32'(scrub_iv));
    check(ok, $sformatf("the patrol scrubber did not complete two passes in %0d cycles", limit));
  endtask

  // A single-bit data error left to the patrol scrubber (+STRESS_SCRUB=1). An injection armed
  // under traffic lands in the next data word its bank writes, a word of a line the traffic is
  // using, which an access then usually reads before the scrubber reaches it. Here bank b is
  // kept free of random traffic and prefetches until idle; a fresh line of it (tags no other
  // access uses) is written whole, one data bit is armed and word 0 written whole, so the
  // injection lands in that word; the scrubber then runs at interval 1 with the bank quiet until
  // it has found the error, which it must within two passes (Partition control chapter, Patrol
  // scrubber: a pass checks every way of every set). The error is corrected in place; the
  // line's data is the write's.
  task scrub_ce_case();
    int          b;
    int          p;
    bit [33:0]   la;
    bit [39:0]   a;
    bit          ok;
    int unsigned n0;
    axl_axi_txn  t;
    b = $urandom_range(axl_fuse_cfg::lbanks() - 1, 0);
    p = $urandom_range(NP - 1, 0);
    la = line_at(b, $urandom_range(DV_CFG.sets_per_bank - 1, 0), SC_TAG0 + n_scrub_try);
    a = {la, 6'd0};
    n_scrub_try++;
    quiet_start(b, ok);
    if (!ok) begin
      quiet_end(b);
      return;
    end
    send_wait_t(mk_line(1'b1, p, 6, a));  // resident and dirty (partition 0 allocates)
    env.wait_cycles(SETTLE);  // its fill and merge buffer words written before the arming
    reg_write(R_ERR_INJ, {26'd0, 2'(b), 2'd1, 2'd0});
    t = mk(1'b1, p, 6, a, 0, 3, AXL_BURST_INCR);  // word 0, whole: a data array write
    send_wait_t(t);
    wait_inj(32'h0000_000C, ok);
    if (!ok) begin
      quiet_end(b);
      fail($sformatf("single-bit injection in bank %0d not taken by the write of line %09h", b, la
           ));
      return;
    end
    n_ce_inj++;
    axl_cov_points::injected(1'b0, 1'b0, 1'b1);
    n0 = scrub_ce_found();
    scrub_two_passes(ok, n0 + 1);
    quiet_end(b);
    check(scrub_ce_found() > n0, $sformatf(
          "the patrol scrubber did not find the single-bit error of line %09h in bank %0d %s",
          la,
          b,
          "within two passes with no access of the bank"
          ));
    if (scrub_ce_found() > n0) n_scrub_ce++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Maintenance commands (+STRESS_MAINT=1; Registers chapter, MAINT_*)
  // ---------------------------------------------------------------------------------------------
  // Push one command; waits for queue room (PSLVERR while full) and for its completion
  task maint_cmd(int kind, int scope, bit [39:0] lo, bit [39:0] hi, int part, int set, int way);
    bit [31:0] d;
    bit        err;
    longint    t_q;
    longint    t0;
    bit [39:0] a;
    clean_snap_t s;
    reg_write(R_MAINT_START_LO, lo[31:0]);
    reg_write(R_MAINT_START_HI, 32'(lo[39:32]));
    reg_write(R_MAINT_END_LO, hi[31:0]);
    reg_write(R_MAINT_END_HI, 32'(hi[39:32]));
    reg_write(R_MAINT_SET_WAY, 32'(set & 8'hFF) | (32'(way & 4'hF) << 16));
    t0 = env.cycle();
    if (scope == 0 && kind != 1 && aim_writes) begin
      aim_flowing = 1'b0;
      fork
        overlap_writes(lo, hi);
      join_none
      // the aimed writes reach the bank before the command is queued
      while (!aim_flowing && env.cycle() - t0 < longint'(AIM_WAIT)) env.wait_cycles(1);
    end
    forever begin
      t_q = env.cycle();
      env.apb.write(R_MAINT_CMD,
                    MAINT_PUSH | (32'(part & 7) << 4) | (32'(scope & 3) << 2) | 32'(kind & 3), 4'hF,
                    err);
      if (!err) break;
      if (env.cycle() - t0 > longint'(MAINT_TIMEOUT)) begin
        fail("MAINT_CMD push refused (PSLVERR) for the whole time-out");
        return;
      end
      env.wait_cycles(50);
    end
    axl_cov_points::mnt_cmd(kind, scope);
    n_maint++;
    forever begin
      reg_read(R_MAINT_STATUS, d);
      if (d[2:0] == 3'd0 && !d[8]) break;
      if (env.cycle() - t0 > longint'(MAINT_TIMEOUT)) begin
        fail($sformatf(
             "maintenance command kind %0d scope %0d not complete after %0d cycles",
             kind,
             scope,
             MAINT_TIMEOUT
             ));
        return;
      end
      env.wait_cycles(20);
    end
    reg_read(R_IRQ_STATUS, d);
    check(d[1], "IRQ_STATUS.MAINT not set after a maintenance command completed");
    reg_write(R_IRQ_CLEAR, IRQ_MAINT);
    // range clean: the DRAM content of every written byte of the range at completion
    if (scope == 0 && kind != 1) begin
      s.t_q = t_q;
      s.t_c = env.cycle();
      foreach (env.model.lines[la]) begin
        a = {la, 6'd0};
        if (a < (lo & ~40'h3F) || a > hi) continue;
        for (int i = 0; i < int'(AXL_LINE_BYTES); i++) begin
          s.addr.push_back(a + 40'(i));
          s.val.push_back(env.dram[dram_of(la)].peek(a + 40'(i)));
        end
      end
      snaps.push_back(s);
    end
  endtask

  // Manager port of a line (banks in order over the manager ports)
  function int dram_of(bit [33:0] la);
    return int'(axl_fuse_cfg::mport_of(bank_of(la)));
  endfunction

  // Writes from random ports into the first AIM_LINES lines of [lo, hi] (inside the shared
  // region), in ascending line order and again, a write every 2 to 6 cycles, from before the
  // MAINT_CMD write until the command has completed (aim_writes falls). The walk of a range
  // clean issues one operation a line a cycle from the first line (Maintenance engine chapter,
  // Walk per scope), far faster than a port writes lines, so writes spread over the whole range
  // reach most of its sets long after their operations; writes kept on the first lines reach
  // their sets every few cycles around the walk's first operations, which then meet write line
  // requests of their sets before and after them. aim_flowing rises when the first of them has
  // completed (the bank took it): maint_cmd pushes the command only then.
  task overlap_writes(bit [39:0] lo, bit [39:0] hi);
    bit [33:0]   la;
    int unsigned nl;
    axl_axi_txn  t;
    axl_axi_txn  first;
    int          q;
    longint      tw;
    nl = int'(hi[39:6] - lo[39:6]) + 1;
    if (nl > AIM_LINES) nl = AIM_LINES;
    first = null;
    for (int k = 0; aim_writes && k < int'(AIM_WRITES) && !stop_traffic; k++) begin
      // until the first one has completed, no more than two rounds are queued behind it
      if (first != null && k >= 2 * int'(nl)) begin
        tw = env.cycle();
        while (!first.closed && env.cycle() - tw < longint'(AIM_WAIT)) env.wait_cycles(1);
      end
      if (first != null && first.closed) aim_flowing = 1'b1;
      la = lo[39:6] + 34'(k % int'(nl));
      if ({la, 6'd0} >= SH_BASE + SH_SIZE) la = SH_BASE[39:6];
      // the port with the fewest writes waiting in its driver, not held back by the test's
      // limit of open transactions, so that the write reaches its bank within a few cycles
      q = $urandom_range(NP - 1, 0);
      for (int p = 0; p < int'(NP); p++) if (chase_load(p) < chase_load(q)) q = p;
      t = rand_in_line(q, la, 1'b1, AXL_LINE_BYTES);
      if (may_send(t)) begin
        env.send(t);
        open_txns.push_back(t);
        n_aim_writes++;
        if (first == null) first = t;
      end
      env.wait_cycles($urandom_range(6, 2));
    end
    aim_flowing = 1'b1;  // the push does not wait for writes that were not sent
  endtask

  // An open write of the shared region (its first line), or a random line of the region
  function bit [39:0] aim_start();
    bit [39:0] c[$];
    foreach (open_txns[i]) begin
      if (!open_txns[i].closed && open_txns[i].kind == axl_axi_txn::AXL_WR &&
          open_txns[i].addr >= SH_BASE && open_txns[i].addr < SH_BASE + SH_SIZE) begin
        c.push_back(open_txns[i].addr);
      end
    end
    if (c.size() > 0 && $urandom_range(3, 0) != 0) return c[$urandom_range(c.size()-1, 0)];
    return SH_BASE + 40'($urandom_range(int'(SH_SIZE) - 1, 0));
  endfunction

  // Invalidate of a partition or of the whole cache through the maintenance driver, which
  // enters it in the reference model: a partition invalidate may empty any written line (the
  // partition a line was allocated with is not known to the test), a whole-cache one every
  // line; dirty data is discarded
  task inval_big(bit whole);
    axl_maint_ctl::cmd_t c;
    bit                  err;
    bit                  ok;
    longint              t_busy;
    longint              t0;
    bit [31:0]           d;
    if (whole) begin
      c = mctl.mk_all(axl_maint_ctl::K_INVAL);
    end else begin
      c = mctl.mk_part(axl_maint_ctl::K_INVAL, $urandom_range(DV_CFG.num_parts - 1, 0), 40'd0,
                       '1);
      c.any_line = 1'b1;
    end
    t0 = env.cycle();
    forever begin
      mctl.push(c, err);
      if (!err) break;
      if (env.cycle() - t0 > longint'(MAINT_TIMEOUT)) begin
        fail("MAINT_CMD push refused (PSLVERR) for the whole time-out");
        return;
      end
      env.wait_cycles(50);
    end
    axl_cov_points::mnt_cmd(axl_maint_ctl::K_INVAL, c.sel);
    n_maint++;
    n_inval_big++;
    mctl.wait_done(MAINT_TIMEOUT, ok, t_busy);
    check(ok, $sformatf("%s not complete after %0d cycles", mctl.cmd_str(c), MAINT_TIMEOUT));
    reg_read(R_IRQ_STATUS, d);
    check(d[1], "IRQ_STATUS.MAINT not set after a maintenance command completed");
    reg_write(R_IRQ_CLEAR, IRQ_MAINT);
  endtask

  task maint_event();
    bit [39:0] lo;
    bit [39:0] hi;
    int        kind;
    int        pick;
    kind = ($urandom_range(1, 0) != 0) ? 0 : 2;  // clean or clean and invalidate
    pick = $urandom_range(9, 0);
    // The first maintenance event of every phase also runs a range clean with aimed writes,
    // before the drawn command: a run on one bank has few phases and few commands (a
    // whole-cache clean takes thousands of cycles), and left to the draw it may run none, so
    // the race of a range clean over live writes would depend on the seed. The drawn command
    // still runs, so every kind and scope keeps its share of the draws.
    if (n_aim_phase == 0) begin
      lo = aim_start();
      hi = lo + 40'($urandom_range(int'(SH_SIZE) / 4, 0));
      if (hi >= SH_BASE + SH_SIZE) hi = SH_BASE + SH_SIZE - 1;
      aim_writes = 1'b1;
      n_aim_phase++;
      n_aim_cleans++;
      maint_cmd(($urandom_range(1, 0) != 0) ? 0 : 2, 0, lo, hi, 0, 0, 0);
      aim_writes = 1'b0;
    end
    case (pick)
      0, 1, 7: begin
        lo = aim_start();
        hi = lo + 40'($urandom_range(int'(SH_SIZE) / 4, 0));
        if (hi >= SH_BASE + SH_SIZE) hi = SH_BASE + SH_SIZE - 1;
        aim_writes = 1'b1;
        n_aim_phase++;
        n_aim_cleans++;
        maint_cmd(kind, 0, lo, hi, 0, 0, 0);
        aim_writes = 1'b0;
      end
      6: inval_big(1'b0);
      8: inval_big(1'b1);
      2: maint_cmd(kind, 1, 0, 0, 0, $urandom_range(DV_CFG.sets_per_bank - 1, 0),
                   $urandom_range(DV_CFG.num_ways - 1, 0));
      3: maint_cmd(kind, 2, 0, 0, $urandom_range(DV_CFG.num_parts - 1, 0), 0, 0);
      4: maint_cmd(kind, 3, 0, 0, 0, 0, 0);
      default: maint_cmd(1, 0, RO_BASE, RO_BASE + RO_SIZE - 1, 0, 0, 0);  // invalidate
    endcase
  endtask

  // Every snapshot byte held a value legal for a read from queueing to completion
  function void check_snaps();
    bit [7:0] vals[$];
    bit       ok;
    int       bad;
    foreach (snaps[i]) begin
      bad = 0;
      foreach (snaps[i].addr[k]) begin
        env.model.legal_values(snaps[i].addr[k], snaps[i].t_q, snaps[i].t_c, vals);
        if (env.model.vals_wild) continue;
        ok = 1'b0;
        foreach (vals[v]) if (vals[v] == snaps[i].val[k]) ok = 1'b1;
        if (!ok && bad++ < 4) begin
          fail($sformatf(
               "range clean (queued %0d, done %0d): DRAM byte %010h = %02h, legal %p",
               snaps[i].t_q,
               snaps[i].t_c,
               snaps[i].addr[k],
               snaps[i].val[k],
               vals
               ));
        end
      end
    end
    snaps.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scratchpad split (+STRESS_SPLIT=1; Registers chapter, SP_WAYS and SP_STATUS)
  // ---------------------------------------------------------------------------------------------
  // A change to a random way count, or to k_req ways when it is not negative (and not the
  // current count)
  task split_event(int k_req = -1);
    int unsigned k;
    int unsigned old;
    bit [31:0]   d;
    bit          err;
    longint      t0;
    int unsigned pwr_ex;  // way power: 1 accepted, 0 refused, 2 either
    old = sp_cur;
    if (k_req >= 0) begin
      k = k_req;
      if (k == old) return;
    end else begin
      k = $urandom_range(DV_CFG.num_ways - 1, 0);
      if (k == old) k = (old == 0) ? 1 : 0;
    end
    // no access of the aperture in flight across the change
    quiet_ap = 1'b1;
    t0 = env.cycle();
    while (open_in_aperture() != 0 && env.cycle() - t0 < 20000) env.wait_cycles(8);
    axl_cov_points::split_req(k < old);
    pwr_ex = 1;
    if (en_pwr && k > old) begin
      // mostly the new window's ways are asked ON first (so that splits happen), else the
      // split meets them in whatever state they are
      if ($urandom_range(99, 0) < 70) pwr_window_on(k);
      pwr_split_expect(k, pwr_ex);
    end
    env.apb.write(R_SP_WAYS, 32'(k), 4'hF, err);
    if (pwr_ex == 2 || (pwr_ex == 0 && err)) begin
      // refused for a way not settled ON (way power): nothing changed
      if (err) axl_cov_points::pwr(axl_cov_points::PW_REFUSE_SPLIT);
    end else begin
      check(err == (pwr_ex == 0), $sformatf(
            "SP_WAYS write of %0d: PSLVERR %0b, expected %0b", k, err, pwr_ex == 0));
    end
    if (err) begin
      quiet_ap = 1'b0;
      return;
    end
    forever begin
      reg_read(R_SP_STATUS, d);
      if (!d[8] && d[4:0] == 5'(k)) break;
      if (env.cycle() - t0 > longint'(SPLIT_TIMEOUT)) begin
        fail($sformatf("scratchpad split %0d -> %0d ways not complete (SP_STATUS 0x%08h)", old, k, d
             ));
        quiet_ap = 1'b0;
        return;
      end
      env.wait_cycles(20);
    end
    reg_read(R_IRQ_STATUS, d);
    check(d[1], "IRQ_STATUS.MAINT not set after a scratchpad split change");
    reg_write(R_IRQ_CLEAR, IRQ_MAINT);
    // the model: the window holds k ways for accesses with their address handshake from this
    // cycle on (none of the aperture was sent during the change); a read completed earlier and
    // still waiting for its check keeps the window of its own address handshake. Ways opened
    // read zero; ways closed keep nothing.
    env.model.set_sp_ways_at(k, env.cycle());
    sp_cur = k;
    n_split++;
    quiet_ap = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Events under traffic: way masks, single-bit injections, maintenance, splits
  // ---------------------------------------------------------------------------------------------
  // Hot line: one port sends atomics of a line L, 4 to 10 cycles apart; with each, every other
  // port sends a one-beat read of another set of L's bank and a one-beat write of L (in every
  // second round the write alone, 0 to 3 cycles later). When the bank takes the atomic, then
  // the read or nothing, then the write, the write reaches S2 two cycles after the atomic,
  // meets its line lock in S4 and waits for the unlock. Sent around the test's limit of open
  // transactions (the ports' own limits hold them back).
  task hot_line_event();
    int         b;
    int         s0;
    int         pa;
    bit [33:0]  la;
    bit [33:0]  lx;
    axl_axi_txn t;
    b = $urandom_range(axl_fuse_cfg::lbanks() - 1, 0);
    s0 = $urandom_range(DV_CFG.sets_per_bank - 1, 0);
    la = line_at(b, s0, HT_TAG0 + $urandom_range(3, 0));
    pa = $urandom_range(NP - 1, 0);
    for (int k = 0; k < int'(HOT_OPS) && !stop_traffic; k++) begin
      t = rand_atomic(pa, {la, 6'd0}, {la, 6'd0} + 40'(AXL_LINE_BYTES));
      n_at_sent++;
      hot_send(t);
      if (k % 2 == 1) env.wait_cycles($urandom_range(3, 0));
      for (int p = 0; p < int'(NP); p++) begin
        if (p == pa) continue;
        if (k % 2 == 0) begin
          lx = line_at(b, (s0 + 1 + $urandom_range(6, 0)) % DV_CFG.sets_per_bank,
                       HT_TAG0 + $urandom_range(3, 0));
          t = mk(1'b0, p, $urandom_range(id_range - 1, 0), {lx, 6'd0}, 0, 3, AXL_BURST_INCR);
          t.user = rand_user();
          hot_send(t);
        end
        hot_send(hot_write(p, la));
      end
      env.wait_cycles($urandom_range(10, 4));
    end
    n_hot++;
  endtask

  task hot_send(axl_axi_txn t);
    if (!may_send(t)) return;
    env.send(t);
    open_txns.push_back(t);
  endtask

  // A one-beat write of 8 bytes into line la
  function axl_axi_txn hot_write(int p, bit [33:0] la);
    axl_axi_txn t;
    t = mk(
      1'b1,
      p,
      $urandom_range(
        id_range - 1, 0
      ),
      {la, 6'd0} + 40'($urandom_range(
        AXL_LINE_BYTES / 8 - 1, 0
      ) * 8),
      0,
      3,
      AXL_BURST_INCR
    );
    fill_write(t, 1'b0);
    t.user = rand_user();
    return t;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Way power (+STRESS_PWR=1; Registers chapter, way power group). A random way other than
  // way 0 (which partition 0 keeps for the test's own lines) is asked ON, RET or OFF; the
  // request must be refused exactly when the way is in the scratchpad window (reference model);
  // every second request is waited for (every way settled, PWR_STATUS), the others keep
  // running while traffic and the next events go on. Sometimes an idle timer of a way is set
  // or cleared instead. No access of a way that is not ON (power controller model).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PWR_WAIT = 200000;

  task pwr_event();
    int unsigned w;
    int unsigned r;
    bit [1:0]    st;
    bit          acc;
    bit          ok;
    if (DV_CFG.num_ways < 2) return;
    w = $urandom_range(DV_CFG.num_ways - 1, 1);
    r = $urandom_range(99, 0);
    if (r < 15) begin
      pwr_ctl.idle_set(w, ($urandom_range(1, 0) != 0) ? $urandom_range(3000, 200) : 0);
      n_pwr_idle++;
      return;
    end
    st = (r < 50) ? 2'(AXL_WAY_RET) : (r < 75) ? 2'(AXL_WAY_OFF) : 2'(AXL_WAY_ON);
    if (st == 2'(AXL_WAY_OFF) && pwr_ctl.asked[w] == 2'(AXL_WAY_RET)) begin
      axl_cov_points::pwr(axl_cov_points::PW_RET_TO_OFF);
    end
    if (st == 2'(AXL_WAY_RET) && pwr_ctl.asked[w] == 2'(AXL_WAY_OFF)) begin
      axl_cov_points::pwr(axl_cov_points::PW_OFF_TO_RET);
    end
    pwr_ctl.ask_check(w, st, acc);
    n_pwr_req++;
    if (!acc) begin
      n_pwr_refused++;
      axl_cov_points::pwr(axl_cov_points::PW_REFUSE_SP);
    end
    if ($urandom_range(1, 0) != 0) begin
      pwr_ctl.wait_settled(PWR_WAIT, ok);
      check(ok, $sformatf(
            "way power: not settled %0d cycles after way %0d was asked %s",
            PWR_WAIT,
            w,
            axl_pwr_ctl::st_name(
              st
            )
            ));
      n_pwr_wait++;
      if (acc && st == 2'(AXL_WAY_RET)) pwr_wake_probe();
    end
  endtask

  // Reads of every line of the conflict region (more tags than ways in each of its sets, so
  // its sets' ways, the one just put in retention included, hold its lines) and of random
  // lines of the shared region, from random ports: a demand hit on the RET way wakes it
  localparam int unsigned WAKE_PROBES = 8;
  localparam longint WAKE_PERIOD = 25000;  // cycles from one wake case to the next, at least

  task pwr_wake_probe();
    axl_axi_txn t;
    bit [39:0]  a;
    foreach (cf_lines[i]) begin
      if (stop_traffic) break;
      t = mk_line(1'b0, $urandom_range(NP - 1, 0), $urandom_range(id_range - 1, 0),
                  {cf_lines[i], 6'd0});
      t.user = rand_user();
      hot_send(t);
      env.wait_cycles($urandom_range(4, 1));
    end
    for (int i = 0; i < int'(WAKE_PROBES) && !stop_traffic; i++) begin
      a = SH_BASE + 40'($urandom_range(int'(SH_SIZE / 64) - 1, 0) * 64);
      t = mk_line(1'b0, $urandom_range(NP - 1, 0), $urandom_range(id_range - 1, 0), a);
      t.user = rand_user();
      hot_send(t);
      env.wait_cycles($urandom_range(4, 1));
    end
  endtask

  // Demand wake case: a way power event is one when no wake case has completed in the last
  // WAKE_PERIOD cycles (the run's first way power event, then about one a period), and a run
  // that has had none runs one at its end. A line of a fresh tag is placed in way w of bank b,
  // w is put in
  // retention, then the line is read: its S2 decision finds the line valid in a way whose gate
  // is closed, so the read must park on the wake wait (Way power gating chapter, Wake path).
  // The line can only be in w: it is written whole (a miss that allocates without a fill) with a
  // partition whose way mask is w alone, with w ON. It cannot leave w before the read: bank b is
  // kept free of random traffic and prefetches from before the write until the read has
  // completed, events run one at a time (no maintenance command, split or injection is started
  // across the case), w's idle timer is off and nothing else asks w for a state. In the other
  // banks random traffic goes on and may wake w first with a hit of its own in w; that access
  // parks on the wake wait too. So between the retention request and the read's completion a
  // demand access parks on the wake wait, and after the read w is ON (REQ and STATE) and
  // WAKE_COUNT has counted a wake-up.
  task pwr_wake_case();
    int unsigned w;
    int          b;
    int          p;
    int unsigned part;
    int unsigned old_mask;
    int unsigned tag0;
    bit [33:0]   la;
    bit          ok;
    bit          acc;
    int unsigned parked0;
    int unsigned parked;
    bit [31:0]   wakes0;
    bit [31:0]   wakes;
    bit [1:0]    req;
    bit [1:0]    cur;
    bit          busy;
    bit          wk;
    axl_axi_txn  t;
    string       what;
    parked = 0;
    req = 2'(AXL_WAY_RET);
    cur = 2'(AXL_WAY_RET);
    wakes = 32'd0;
    if (DV_CFG.num_ways < 2 || DV_CFG.num_parts < 2) return;
    // w outside the scratchpad window and not way 0: a window of every other way is shrunk
    if (en_split && sp_cur + 2 > DV_CFG.num_ways) begin
      split_event($urandom_range(DV_CFG.num_ways - 2, 0));
    end
    if (sp_cur + 2 > DV_CFG.num_ways) return;  // the shrink was refused: at the next event
    w = $urandom_range(DV_CFG.num_ways - 1 - sp_cur, 1);
    b = $urandom_range(axl_fuse_cfg::lbanks() - 1, 0);
    p = $urandom_range(NP - 1, 0);
    part = $urandom_range(DV_CFG.num_parts - 1, 1);
    tag0 = int'(WK_BASE >> (6 + axl_bank_bits(DV_CFG) + axl_set_bits(DV_CFG)));
    la = line_at(b, $urandom_range(DV_CFG.sets_per_bank - 1, 0), tag0 + n_wake_try);
    n_wake_try++;
    what = $sformatf("wake case: line %09h in way %0d of bank %0d", la, w, b);
    pwr_ctl.idle_set(w, 0);
    // until one has, a case first takes w to OFF (its power walk, then the power-off handshake)
    // and back: power-off entry and exit on the SoC side by construction, and the line below
    // placed in a way that came back from OFF (initialized, then reused)
    if (n_wake_off == 0) begin
      pwr_ctl.ask_check(w, 2'(AXL_WAY_OFF), acc);
      n_pwr_req++;
      pwr_ctl.wait_settled(PWR_WAIT, ok);
      check(ok, $sformatf("%s: not settled %0d cycles after the way was asked OFF", what, PWR_WAIT
            ));
      if (!ok) return;
      if (acc) n_wake_off++;
    end
    // w ON with its idle timer off, and every way settled (no sequence or power walk runs)
    pwr_ctl.ask_check(w, 2'(AXL_WAY_ON), acc);
    n_pwr_req++;
    pwr_ctl.wait_settled(PWR_WAIT, ok);
    check(ok, $sformatf("%s: not settled %0d cycles after the way was asked ON", what, PWR_WAIT));
    if (!ok) return;
    quiet_start(b, ok);
    if (!ok) begin
      quiet_end(b);
      return;
    end
    old_mask = part_mask[part];
    reg_write(R_PART_MASK0 + 12'(4 * part), 32'd1 << w);
    part_mask[part] = 32'd1 << w;
    env.wait_cycles(SETTLE);  // the mask in the bank's configuration before the write's S2
    t = mk_line(1'b1, p, 6, {la, 6'd0});
    t.user = {2'd1, 3'(part)};  // no prefetch hint
    send_wait_t(t);
    env.wait_cycles(SETTLE);  // its merge buffer words drained
    parked0 = axl_cov_points::c_replay[axl_cov_points::WAIT_PWR];
    pwr_ctl.wake_count(wakes0);
    pwr_ctl.ask_check(w, 2'(AXL_WAY_RET), acc);
    n_pwr_req++;
    ok = 1'b0;
    if (acc) pwr_ctl.wait_settled(PWR_WAIT, ok);
    check(
      ok, $sformatf(
      "%s: not settled %0d cycles after the way was asked RET (accepted %0b)", what, PWR_WAIT, acc
      ));
    if (ok) begin
      t = mk_line(1'b0, $urandom_range(NP - 1, 0), 7, {la, 6'd0});
      t.user = {2'd1, 3'(part)};
      send_wait_t(t);
      parked = axl_cov_points::c_replay[axl_cov_points::WAIT_PWR] - parked0;
      pwr_ctl.state(w, req, cur, busy, wk);
      pwr_ctl.wake_count(wakes);
    end
    reg_write(R_PART_MASK0 + 12'(4 * part), 32'(old_mask));
    part_mask[part] = old_mask;
    quiet_end(b);
    if (!ok) return;
    check(parked > 0, $sformatf(
          "%s: the read with the way in retention completed and no demand access %s",
          what,
          "parked on the wake wait"
          ));
    check(req == 2'(AXL_WAY_ON) && cur == 2'(AXL_WAY_ON), $sformatf(
          "%s: REQ %s STATE %s after the read, expected ON (woken)",
          what,
          axl_pwr_ctl::st_name(
            req
          ),
          axl_pwr_ctl::st_name(
            cur
          )
          ));
    check(wakes != wakes0, $sformatf("%s: WAKE_COUNT %0d unchanged by the wake", what, wakes));
    // hardware set REQ to ON: software's view follows the registers
    pwr_ctl.asked[w] = 2'(AXL_WAY_ON);
    env.model.set_way_pwr(w, 2'(AXL_WAY_ON));
    axl_pwr_soc::sw_req[w] = 2'(AXL_WAY_ON);
    axl_cov_points::pwr(axl_cov_points::PW_WAKE_ACCESS);
    $display("stress: %s: %0d demand accesses parked on the wake wait, at cycle %0d", what, parked,
             env.cycle());
    n_wake_case++;
    t_wake_last = env.cycle();
  endtask

  // Every idle timer off, every way asked ON, and settled (before the read-back)
  task pwr_all_on();
    bit ok;
    bit acc;
    for (int w = 1; w < int'(DV_CFG.num_ways); w++) pwr_ctl.idle_set(w, 0);
    for (int w = 1; w < int'(DV_CFG.num_ways); w++) pwr_ctl.ask_check(w, 2'(AXL_WAY_ON), acc);
    pwr_ctl.wait_settled(PWR_WAIT, ok);
    check(ok, "way power: not settled after every way was asked ON");
    check(axl_pwr_soc::all_on(DV_CFG.num_ways), "way power: a way not ON on the SoC side");
  endtask

  // The top k ways asked ON (those that are not), and every way settled
  task pwr_window_on(int unsigned k);
    bit acc;
    bit ok;
    for (int unsigned w = DV_CFG.num_ways - k; w < DV_CFG.num_ways; w++) begin
      pwr_ctl.idle_set(w, 0);
      pwr_ctl.ask_check(w, 2'(AXL_WAY_ON), acc);
    end
    pwr_ctl.wait_settled(PWR_WAIT, ok);
    check(ok, "way power: not settled after the new window's ways were asked ON");
  endtask

  // Whether a split to k ways may be accepted as far as way power goes: 1 required, 0 refused
  // required, 2 either (a RET way of the new window may finish a wake in between). The
  // registers are read first and entered in the model.
  task pwr_split_expect(int unsigned k, output int unsigned ex);
    bit [31:0] req;
    bit [31:0] st;
    bit [31:0] busy;
    pwr_ctl.rd(axl_pwr_ctl::R_WAY_PWR, req);
    pwr_ctl.rd(axl_pwr_ctl::R_WAY_STATE, st);
    pwr_ctl.rd(axl_pwr_ctl::R_WAY_BUSY, busy);
    env.model.note_way_regs(req, st, busy);
    ex = env.model.sp_ways_power_ok(k) ? 1 : 2;
    for (int unsigned w = DV_CFG.num_ways - k; w < DV_CFG.num_ways; w++) begin
      if (req[2*w+:2] == 2'(AXL_WAY_OFF) || st[2*w+:2] == 2'(AXL_WAY_OFF)) ex = 0;
    end
  endtask

  virtual task one_event();
    int unsigned r;
    if (en_scrub && n_scrub_ce == 0 && n_scrub_try < 4) begin
      scrub_ce_case();
      return;
    end
    if (en_pwr && $urandom_range(99, 0) < 40) begin
      if (n_wake_case == 0 || env.cycle() - t_wake_last >= WAKE_PERIOD) pwr_wake_case();
      else pwr_event();
      return;
    end
    r = $urandom_range(99, 0);
    if (en_maint && r < 35) maint_event();
    else if (en_split && r < 40) split_event();
    else if (r < 60) write_way_masks();
    else if (r < 70) hot_line_event();
    else inject_ce();
  endtask

  task events();
    events_done = 1'b0;
    while (!stop_events) begin
      env.wait_cycles($urandom_range(1200, 300));
      if (stop_events) break;
      one_event();
    end
    events_done = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phase start and end
  // ---------------------------------------------------------------------------------------------
  virtual task phase_start(int ph);
    n_aim_phase = 0;
    phase_knobs();
    add_error_lines();
    n_fail_fills = 0;
    write_way_masks();
    inject_ce();
    scrub_iv = 0;
    if (en_scrub) begin
      scrub_iv = $urandom_range(64, 8);
      reg_write(R_SCRUB_INTERVAL, 32'(scrub_iv));
    end
  endtask

  // Error log kinds the phase may cause: data and tag CE, fill error, data UE where injected
  virtual function bit kind_allowed(bit [2:0] kind);
    return kind == 3'd0 || kind == 3'd2 || kind == 3'd5 || (ue_allowed && kind == 3'd1);
  endfunction

  // Error log of an idle design: only kinds the phase could cause; uncorrectable count zero
  // exactly when no refill failed (and no uncorrectable error was injected)
  virtual task phase_end(int ph);
    bit [31:0] st;
    bit [31:0] cnt;
    bit [31:0] irq;
    bit [2:0]  kind;
    reg_write(R_ERR_INJ, 32'h0);
    if (en_scrub) reg_write(R_SCRUB_INTERVAL, 32'h0);
    scrub_iv = 0;
    env.wait_cycles(40);
    reg_read(R_ERR_STATUS, st);
    reg_read(R_ERR_COUNT, cnt);
    reg_read(R_IRQ_STATUS, irq);
    kind = st[6:4];
    $display(
      "stress: phase %0d end at cycle %0d: ERR_STATUS 0x%08h ERR_COUNT 0x%08h, %0d failed refills",
      ph, env.cycle(), st, cnt, n_fail_fills);
    if (st[0]) begin
      check(kind_allowed(kind), $sformatf(
            "phase %0d: error log kind %0d, which nothing in the phase causes", ph, kind));
    end
    if (!ue_allowed) begin
      check(
        (cnt[31:16] != 0) == (n_fail_fills != 0), $sformatf(
        "phase %0d: uncorrectable count %0d with %0d failed refills", ph, cnt[31:16], n_fail_fills
        ));
    end else if (n_fail_fills != 0) begin
      check(cnt[31:16] != 0, $sformatf(
            "phase %0d: %0d failed refills, uncorrectable count 0", ph, n_fail_fills));
    end
    check(irq[0] == (cnt[31:16] != 0), $sformatf(
          "phase %0d: IRQ_STATUS.ERR %0d with uncorrectable count %0d", ph, irq[0], cnt[31:16]));
    reg_write(R_IRQ_CLEAR, IRQ_ERR | IRQ_MAINT);
    reg_write(R_ERR_CLEAR, 32'h1);
    remove_error_lines();
    check_snaps();
  endtask

  // One phase: traffic on every port with events beside it
  virtual task run_phase(int ph);
    phase_start(ph);
    stop_events = 1'b0;
    fork
      events();
    join_none
    all_ports(txn_per_phase);
    stop_events = 1'b1;
    wait (events_done);
    env.wait_idle();
    phase_end(ph);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stall detector: with transactions open and no R or B handshake on any port for STALL_CYCLES,
  // the test fails at once with what is open (cheaper than the watchdog, and says where)
  // ---------------------------------------------------------------------------------------------
  task stall_watch();
    longint last;
    int     open;
    last = env.cycle();
    forever begin
      @(posedge env.s_vif[0].clk);
      open = 0;
      for (int p = 0; p < int'(NP); p++) begin
        open += env.agt[p].mon.n_open;
        if ((env.s_vif[p].rvalid === 1'b1 && env.s_vif[p].rready === 1'b1) ||
            (env.s_vif[p].bvalid === 1'b1 && env.s_vif[p].bready === 1'b1))
          last = env.cycle();
      end
      if (open == 0 || g_rst_req) last = env.cycle();
      if (env.cycle() - last > longint'(STALL_CYCLES)) begin
        $display("stress: no R or B handshake for %0d cycles with %0d transactions open",
                 STALL_CYCLES, open);
        foreach (open_txns[i]) begin
          if (!open_txns[i].closed && open_txns[i].t_issue < last) begin
            $display("stress: open since %0d: %s", open_txns[i].t_issue, open_txns[i].sprint());
          end
        end
        foreach (env.dram[m])
        $display("stress: DRAM model %0d: %0d requests in flight", m, env.dram[m].n_in_flight());
        fail($sformatf(
             "stall: no R or B handshake for %0d cycles, %0d transactions open", STALL_CYCLES, open
             ));
        finish_test();
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Setup and required counts
  // ---------------------------------------------------------------------------------------------
  function void build_regions();
    int unsigned ways;
    int unsigned tag0;
    int unsigned set;
    ways = DV_CFG.num_ways;
    tag0 = int'(CF_BASE >> (6 + axl_bank_bits(DV_CFG) + axl_set_bits(DV_CFG)));
    for (int b = 0; b < int'(axl_fuse_cfg::lbanks()); b++) begin
      for (int s = 0; s < int'(CF_SETS); s++) begin
        set = (s * 37 + b * 5 + 3) % DV_CFG.sets_per_bank;
        for (int k = 0; k < int'(ways) + 3; k++) cf_lines.push_back(line_at(b, set, tag0 + k));
        for (int k = int'(ways) + 3; k < 3 * int'(ways) + 8; k++) begin
          cf_spare[b].push_back(line_at(b, set, tag0 + k));
        end
      end
    end
    er_next = ER_BASE[39:6];
    fc_next = FC_BASE[39:6];
  endfunction

  virtual function void required_counts();
    int unsigned fill_race;
    int unsigned fill_early;
    fill_race = 0;
    fill_early = 0;
    foreach (axl_test_race::cov_wr_beat[b, k]) begin
      if (k > 0) fill_race += axl_test_race::cov_wr_beat[b][k];
      else fill_early += axl_test_race::cov_wr_beat[b][k];
    end
    $display(
      "stress: races victim_wb_then_miss=%0d write_into_fill=%0d (early %0d) ue_dirty_victim=%0d",
      axl_cov_points::c_race[axl_cov_points::CR_VICTIM_WB_MISS], fill_race, fill_early,
      axl_cov_points::c_race[axl_cov_points::CR_UE_DIRTY_VICTIM]);
    check(axl_cov_points::c_race[axl_cov_points::CR_VICTIM_WB_MISS] >= min_victim_wb, $sformatf(
          "race victim_wb_then_miss seen %0d times, required %0d",
          axl_cov_points::c_race[axl_cov_points::CR_VICTIM_WB_MISS],
          min_victim_wb
          ));
    check(fill_race >= min_write_fill, $sformatf(
          "race write_into_fill seen %0d times, required %0d", fill_race, min_write_fill));
    check(
      axl_cov_points::c_mshr_tgts[1] + axl_cov_points::c_mshr_tgts[2] +
          axl_cov_points::c_mshr_tgts[3] + axl_cov_points::c_mshr_tgts[4] > 0,
      "no MSHR took a secondary target");
    check(axl_cov_points::c_replay[4] > 0, "no operation replayed waiting for a fill");
    check(axl_cov_points::c_pf_alloc > 0, "the prefetcher allocated no stream");
    check(axl_cov_points::c_excl_wr_exokay > 0, "no exclusive write succeeded");
    check(
      axl_cov_points::c_err[0][0] + axl_cov_points::c_err[0][1] + axl_cov_points::c_err[0][2] +
          axl_cov_points::c_err[2][0] + axl_cov_points::c_err[2][2] > 0,
      "no injected correctable error was found");
    check(axl_cov_points::c_err[5][axl_cov_points::FOUND_ACCESS] > 0, "no refill failed");
    check(env.model.n_atomics > 0, "no atomic was performed");
    // the races of the units behind the plusargs, once they are switched on
    if (en_maint) begin
      check(axl_cov_points::c_race[axl_cov_points::CR_CLEAN_OVER_WRITES] >= min_victim_wb,
            $sformatf(
            "race clean_over_writes seen %0d times, required %0d",
            axl_cov_points::c_race[axl_cov_points::CR_CLEAN_OVER_WRITES],
            min_victim_wb
            ));
    end
    if (en_split) begin
      check(axl_cov_points::c_race[axl_cov_points::CR_SP_MOVE_DIRTY] > 0,
            "no dirty line was written back by a scratchpad split");
      check(axl_cov_points::c_split_done[0] > 0 && axl_cov_points::c_split_done[1] > 0,
            "scratchpad split changes not completed in both directions");
    end
    if (en_pwr) begin
      check(pwr_ctl.err_msg == "", pwr_ctl.err_msg);
      check(axl_pwr_soc::n_bad_access == 0, $sformatf(
            "%0d data array accesses of a way not ON, the first %s",
            axl_pwr_soc::n_bad_access,
            axl_pwr_soc::first_bad
            ));
      check(
        axl_cov_points::c_pwr[axl_cov_points::PW_RET_ENTER] > 0 &&
                axl_cov_points::c_pwr[axl_cov_points::PW_RET_EXIT] > 0 &&
                axl_cov_points::c_pwr[axl_cov_points::PW_OFF_ENTER] > 0 &&
                axl_cov_points::c_pwr[axl_cov_points::PW_OFF_EXIT] > 0,
        $sformatf(
        "way power handshakes: RET %0d in %0d out, OFF %0d in %0d out",
        axl_cov_points::c_pwr[axl_cov_points::PW_RET_ENTER],
        axl_cov_points::c_pwr[axl_cov_points::PW_RET_EXIT],
        axl_cov_points::c_pwr[axl_cov_points::PW_OFF_ENTER],
        axl_cov_points::c_pwr[axl_cov_points::PW_OFF_EXIT]
        ));
      check(axl_cov_points::c_replay[axl_cov_points::WAIT_PWR] > 0,
            "no demand access waited for a wake (replay wait kind of way power)");
    end
    if (en_scrub) begin
      check(
        axl_cov_points::c_err[0][axl_cov_points::FOUND_SCRUB] +
            axl_cov_points::c_err[2][axl_cov_points::FOUND_SCRUB] > 0,
        "the patrol scrubber found no injected error");
    end
  endfunction

  virtual task body();
    int unsigned v;
    v = 0;
    void'($value$plusargs("STRESS_MAINT=%d", v));
    en_maint = (v != 0);
    v = 0;
    void'($value$plusargs("STRESS_SPLIT=%d", v));
    en_split = (v != 0);
    v = 0;
    void'($value$plusargs("STRESS_SCRUB=%d", v));
    en_scrub = (v != 0);
    v = 0;
    void'($value$plusargs("STRESS_PWR=%d", v));
    en_pwr = (v != 0);
    pwr_ctl = new(env);
    void'($value$plusargs("STRESS_TXN=%d", txn_per_phase));
    trace_on = $value$plusargs("STRESS_TRACE=%h", trace_la);
    if (trace_on) $display("stress: tracing line %09h", trace_la);
    trace_chase = $test$plusargs("STRESS_TRACE_CHASE");
    t_start = env.cycle();
    build_regions();
    sp_cur = 0;
    quiet_ap = 1'b0;
    foreach (quiet_bank[b]) quiet_bank[b] = 1'b0;
    fork
      watch_fills();
      stall_watch();
    join_none
    $display(
      "stress: phases of %0d transactions per port until %0d cycles; maintenance %s, split %s, %s",
      txn_per_phase, min_cycles, en_maint ? "on" : "off", en_split ? "on" : "off",
      en_scrub ? "scrub on" : "scrub off");
    reg_write(R_CTRL, 32'h1);  // prefetcher on (its reset value)
    reg_write(R_IRQ_ENABLE, IRQ_ERR | IRQ_MAINT);
    reg_write(R_ERR_CLEAR, 32'h1);
    for (int ph = 0; ph < int'(n_phases) || env.cycle() - t_start < min_cycles; ph++) begin
      run_phase(ph);
    end
    $display(
      "stress: %0d cycles in %0d phases (target %0d); %0d atomics, %0d exclusive pairs, %0d %s",
      env.cycle() - t_start, n_phases_run, min_cycles, n_at_sent, n_ex_pairs, n_streams,
      $sformatf("streams, %0d DRAM error accesses", n_er_sent));
    $display("stress: %0d hot-line events, %0d writes aimed at %0d range cleans, %0d %s", n_hot,
             n_aim_writes, n_aim_cleans, n_inval_big, "partition or whole-cache invalidates");
    $display("stress: %0d way-mask writes, %0d single-bit and %0d double-bit injections",
             n_mask_writes, n_ce_inj, n_ue_inj);
    $display("stress: %0d maintenance commands, %0d splits, %0d fill chases", n_maint, n_split,
             n_chase);
    $display("stress: %0d exclusive pairs with another port's write between read and write",
             n_ex_interfere);
    if (en_pwr) begin
      // a run whose way power events never ran the wake case runs it now
      if (n_wake_case == 0) pwr_wake_case();
      pwr_all_on();
      $display("stress: %0d way power requests (%0d refused, %0d waited for), %0d idle timer %s",
               n_pwr_req, n_pwr_refused, n_pwr_wait, n_pwr_idle, "writes");
      $display("stress: %0d of %0d wake cases completed", n_wake_case, n_wake_try);
    end
    required_counts();
  endtask
endclass
