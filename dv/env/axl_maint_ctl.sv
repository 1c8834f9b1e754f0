// -----------------------------------------------------------------------------------------------
// axl_maint_ctl -- register-level driver of the maintenance engine and the scratchpad split,
// and the DRAM image checks that go with them (Registers chapter; architecture, Decisions:
// Maintenance semantics; Interfaces, Maintenance engine, partition control and scrubber).
// Function : push() writes a command's parameter registers and MAINT_CMD with PUSH and keeps the
//            cycles around the push; wait_done() polls MAINT_STATUS until the queue is empty and
//            the engine idle, then settle() enters an invalidation record in the reference model
//            for every written line an invalidate may have emptied (the model holds reads that
//            may observe it until then). check_dram() compares the DRAM models' image of the
//            written lines of a scope with the model's legal values for a clean queued at a
//            cycle (image taken at the call, compared once the writes open then have
//            completed); clean_all_check() is the whole-cache clean and image compare at the end
//            of a test. sp_request() / sp_wait() write SP_WAYS and follow SP_STATUS, and
//            sp_change() tells the model when the window changes.
// Latency  : APB transfers (a few APB cycles each); polls every POLL_GAP core cycles.
// Handshake: APB agent of the environment; DRAM models and reference model by handle.
// -----------------------------------------------------------------------------------------------
class axl_maint_ctl;
  // Register offsets
  localparam bit [11:0] R_STATUS = 12'h014;
  localparam bit [11:0] R_HASH_MASK0 = 12'h020;
  localparam bit [11:0] R_HASH_MASK1 = 12'h024;
  localparam bit [11:0] R_SP_WAYS = 12'h038;
  localparam bit [11:0] R_SP_STATUS = 12'h03C;
  localparam bit [11:0] R_MAINT_CMD = 12'h060;
  localparam bit [11:0] R_MAINT_START_LO = 12'h064;
  localparam bit [11:0] R_MAINT_START_HI = 12'h068;
  localparam bit [11:0] R_MAINT_END_LO = 12'h06C;
  localparam bit [11:0] R_MAINT_END_HI = 12'h070;
  localparam bit [11:0] R_MAINT_SET_WAY = 12'h074;
  localparam bit [11:0] R_MAINT_STATUS = 12'h078;
  localparam bit [11:0] R_IRQ_STATUS = 12'h120;
  localparam bit [11:0] R_IRQ_ENABLE = 12'h124;
  localparam bit [11:0] R_IRQ_CLEAR = 12'h128;

  // MAINT_CMD fields: [1:0] kind, [3:2] selection, [6:4] partition, [31] push
  localparam int unsigned CMD_KIND_LSB = 0;
  localparam int unsigned CMD_SEL_LSB = 2;
  localparam int unsigned CMD_PART_LSB = 4;
  localparam bit [31:0] CMD_PUSH = 32'h8000_0000;
  // MAINT_SET_WAY fields: [7:0] set, [19:16] way, [25:24] bank
  localparam int unsigned SW_SET_LSB = 0;
  localparam int unsigned SW_WAY_LSB = 16;
  localparam int unsigned SW_BANK_LSB = 24;
  // MAINT_STATUS fields: [2:0] queued commands (the running one included), [8] busy, [31:24]
  // register commands completed (wrapping)
  localparam bit [31:0] MST_QUEUED_MASK = 32'h0000_0007;
  localparam bit [31:0] MST_BUSY = 32'h0000_0100;
  localparam int unsigned MST_DONE_LSB = 24;
  // SP_STATUS fields: [4:0] open scratchpad ways, [8] split change in progress
  localparam bit [31:0] SPST_WAYS_MASK = 32'h0000_001F;
  localparam bit [31:0] SPST_BUSY = 32'h0000_0100;
  // STATUS.VALID_ANY; IRQ_STATUS.MAINT
  localparam bit [31:0] ST_VALID_ANY = 32'h0000_0100;
  localparam bit [31:0] IRQ_MAINT = 32'h0000_0002;

  // Command kinds and selections (MAINT_CMD encodings)
  localparam int K_CLEAN = 0;
  localparam int K_INVAL = 1;
  localparam int K_CLEAN_INV = 2;
  localparam int S_RANGE = 0;
  localparam int S_SET_WAY = 1;
  localparam int S_PART = 2;
  localparam int S_ALL = 3;

  localparam int unsigned POLL_GAP = 16;  // core cycles between two status reads
  localparam int unsigned MAX_PRINT = 8;  // image mismatches printed per check

  // One command as pushed. PART: lines of [p_lo, p_hi) are the ones the test may have given
  // the partition (a partition invalidate may empty them and no other line).
  typedef struct {
    int        kind;
    int        sel;
    bit [39:0] lo;    // RANGE: first byte
    bit [39:0] hi;    // RANGE: last byte
    int        bank;  // SET_WAY
    int        set;
    int        way;
    int        part;  // PART
    bit [39:0] p_lo;
    bit [39:0] p_hi;
    bit        any_line;  // PART: which written lines the partition holds is not known
    longint    tq0;   // cycle before the MAINT_CMD write
    longint    tq1;   // cycle after it
  } cmd_t;

  axl_env      env;
  bit [31:0]   hash_mask0;
  bit [31:0]   hash_mask1;
  cmd_t        open_cmds[$];  // pushed and accepted, model not updated yet
  int unsigned n_pushed;
  int unsigned n_refused;
  int unsigned n_inval_records;
  longint unsigned n_img_bytes;  // DRAM image bytes compared
  int unsigned n_img_bad;        // of them not legal
  int unsigned n_img_skipped;    // bytes whose image is not the cache's (poison, write errors)
  string       err_msg;          // first error found by settle() or an image check

  function new(axl_env e);
    env = e;
    hash_mask0 = AXL_HASH_MASK0_RST;
    hash_mask1 = AXL_HASH_MASK1_RST;
    n_pushed = 0;
    n_refused = 0;
    n_inval_records = 0;
    n_img_bytes = 0;
    n_img_bad = 0;
    n_img_skipped = 0;
    err_msg = "";
  endfunction

  function void note_err(string why);
    if (err_msg == "") err_msg = why;
    $display("ERROR: maintenance: %s", why);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Address map (architecture, Address map) under the hash masks the test set
  // ---------------------------------------------------------------------------------------------
  function int unsigned bank_of(bit [33:0] la);
    return axl_dv_line_bank(la, axl_bank_bits(DV_CFG), hash_mask0, hash_mask1) &
      axl_fuse_cfg::bank_mask();
  endfunction

  function int unsigned set_of(bit [33:0] la);
    return axl_dv_line_set(la, axl_bank_bits(DV_CFG), axl_set_bits(DV_CFG));
  endfunction

  function bit [33:0] line_at(int unsigned bk, int unsigned set, int unsigned tag);
    return axl_dv_line_at(bk, set, tag, axl_bank_bits(DV_CFG), axl_set_bits(DV_CFG), hash_mask0,
                          hash_mask1);
  endfunction

  // Manager port of a line: the manager port of its logical bank
  function int unsigned mport_of(bit [33:0] la);
    return axl_fuse_cfg::mport_of(bank_of(la));
  endfunction

  // Lines a command may act on (never a line of the scratchpad aperture)
  function bit in_scope(cmd_t c, bit [33:0] la);
    if (env.model.in_aperture({la, 6'd0})) return 1'b0;
    case (c.sel)
      S_RANGE: return (la >= c.lo[39:6]) && (la <= c.hi[39:6]);
      S_SET_WAY: return (bank_of(la) == c.bank) && (set_of(la) == c.set);
      S_PART: return ({la, 6'd0} >= c.p_lo) && ({la, 6'd0} < c.p_hi);
      default: return 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------------------------
  function cmd_t mk_range(int kind, bit [39:0] first, bit [39:0] last);
    cmd_t c;
    c = mk_all(kind);
    c.sel = S_RANGE;
    c.lo = first;
    c.hi = last;
    return c;
  endfunction

  function cmd_t mk_set_way(int kind, int bank, int set, int way);
    cmd_t c;
    c = mk_all(kind);
    c.sel = S_SET_WAY;
    c.bank = bank;
    c.set = set;
    c.way = way;
    return c;
  endfunction

  function cmd_t mk_part(int kind, int part, bit [39:0] p_lo, bit [39:0] p_hi);
    cmd_t c;
    c = mk_all(kind);
    c.sel = S_PART;
    c.part = part;
    c.p_lo = p_lo;
    c.p_hi = p_hi;
    return c;
  endfunction

  function cmd_t mk_all(int kind);
    cmd_t c;
    c.kind = kind;
    c.sel = S_ALL;
    c.lo = '0;
    c.hi = '0;
    c.bank = 0;
    c.set = 0;
    c.way = 0;
    c.part = 0;
    c.p_lo = '0;
    c.p_hi = '0;
    c.any_line = 1'b0;
    c.tq0 = 0;
    c.tq1 = 0;
    return c;
  endfunction

  function string cmd_str(cmd_t c);
    string k;
    string s;
    k = (c.kind == K_CLEAN) ? "clean" : (c.kind == K_INVAL) ? "invalidate" : "clean-invalidate";
    case (c.sel)
      S_RANGE: s = $sformatf("range %010h..%010h", c.lo, c.hi);
      S_SET_WAY: s = $sformatf("bank %0d set %0d way %0d", c.bank, c.set, c.way);
      S_PART: s = $sformatf("partition %0d", c.part);
      default: s = "whole cache";
    endcase
    return {k, " ", s};
  endfunction

  // Write the parameters and push the command; err: PSLVERR on the MAINT_CMD write (the
  // command was not queued). c.tq0 / c.tq1 are set. An invalidate holds the model's reads from
  // tq0 on until settle().
  task push(ref cmd_t c, output bit err);
    bit        e;
    bit [31:0] v;
    err = 1'b0;
    if (c.sel == S_RANGE) begin
      env.apb.write(R_MAINT_START_LO, c.lo[31:0], 4'hF, e);
      err |= e;
      env.apb.write(R_MAINT_START_HI, 32'(c.lo[39:32]), 4'hF, e);
      err |= e;
      env.apb.write(R_MAINT_END_LO, c.hi[31:0], 4'hF, e);
      err |= e;
      env.apb.write(R_MAINT_END_HI, 32'(c.hi[39:32]), 4'hF, e);
      err |= e;
    end
    if (c.sel == S_SET_WAY) begin
      v = (32'(c.set) << SW_SET_LSB) | (32'(c.way) << SW_WAY_LSB) | (32'(c.bank) << SW_BANK_LSB);
      env.apb.write(R_MAINT_SET_WAY, v, 4'hF, e);
      err |= e;
    end
    if (err) note_err($sformatf("PSLVERR writing the parameters of %s", cmd_str(c)));
    v = CMD_PUSH | (32'(c.kind) << CMD_KIND_LSB) | (32'(c.sel) << CMD_SEL_LSB) |
        (32'(c.part) << CMD_PART_LSB);
    c.tq0 = env.cycle();
    if (c.kind == K_INVAL) begin
      env.model.hold_from(c.tq0);
      snap_queued(c);
    end
    env.apb.write(R_MAINT_CMD, v, 4'hF, e);
    c.tq1 = env.cycle();
    if (e) begin
      n_refused++;
      if (open_cmds.size() == 0) env.model.release_hold();
    end else begin
      n_pushed++;
      open_cmds.push_back(c);
    end
    err = e;
  endtask

  task read_status(output int unsigned queued, output bit busy);
    bit [31:0] d;
    bit        e;
    env.apb.read(R_MAINT_STATUS, d, e);
    if (e) note_err("PSLVERR reading MAINT_STATUS");
    queued = int'(d & MST_QUEUED_MASK);
    busy = (d & MST_BUSY) != 0;
  endtask

  // MAINT_STATUS.DONE_COUNT
  task read_done(output int unsigned done_cnt);
    bit [31:0] d;
    bit        e;
    env.apb.read(R_MAINT_STATUS, d, e);
    if (e) note_err("PSLVERR reading MAINT_STATUS");
    done_cnt = int'(d >> MST_DONE_LSB);
  endtask

  // Poll MAINT_STATUS until no command is queued or running (ok = 0 after max_wait cycles);
  // t_busy: the start of the last poll that still saw a command. Then settle().
  task wait_done(longint max_wait, output bit ok, output longint t_busy);
    longint      t0;
    longint      tp;
    int unsigned q;
    bit          busy;
    t0 = env.cycle();
    t_busy = t0;
    ok = 1'b0;
    forever begin
      tp = env.cycle();
      read_status(q, busy);
      if (q == 0 && !busy) begin
        ok = 1'b1;
        break;
      end
      t_busy = tp;
      if (env.cycle() - t0 > max_wait) break;
      env.wait_cycles(POLL_GAP);
    end
    if (!ok)
      note_err($sformatf("maintenance still busy %0d cycles after the wait began", max_wait));
    settle();
  endtask

  // The memory image of line la (DRAM model of its manager port)
  function void dram_line(bit [33:0] la, output bit [7:0] mem[64]);
    int unsigned m;
    m = mport_of(la);
    for (int i = 0; i < AXL_LINE_BYTES; i++) mem[i] = env.dram[m].peek({la, 6'(i)});
  endfunction

  // The memory image of every written line of invalidate c's scope at its queueing, for the
  // model: an invalidated dirty line reads memory's data as it was when the operation acted on
  // it, which a write-back after the operation may have replaced by the time of settle()
  function void snap_queued(cmd_t c);
    bit [33:0] las[$];
    bit [7:0]  mem[64];
    env.model.footprint(las);
    foreach (las[k]) begin
      if (!in_scope(c, las[k])) continue;
      dram_line(las[k], mem);
      env.model.mem_at_queue(c.tq0, las[k], mem);
    end
  endfunction

  // Every command pushed has completed: enter the invalidation records of the invalidates
  // (every written line of their scope; for a set and way command every line of the set, and
  // for a partition command whose lines are not known every line, which it may or may not have
  // held) and release the model's hold on reads.
  function void settle();
    bit [33:0] las[$];
    bit [7:0]  mem[64];
    string     why;
    longint    now;
    now = env.cycle();
    env.model.inval_footprint(las);
    foreach (open_cmds[i]) begin
      if (open_cmds[i].kind != K_INVAL) continue;
      foreach (las[k]) begin
        if (!in_scope(open_cmds[i], las[k])) continue;
        dram_line(las[k], mem);
        why = env.model.apply_inval(las[k], open_cmds[i].tq0, now, mem,
                                    open_cmds[i].sel == S_SET_WAY || open_cmds[i].any_line);
        n_inval_records++;
        if (why != "") note_err({why, " (", cmd_str(open_cmds[i]), ")"});
      end
    end
    open_cmds.delete();
    env.model.release_hold();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // DRAM image
  // ---------------------------------------------------------------------------------------------
  // Every written line of scope c (outside the aperture): each byte of the DRAM model of its
  // manager port must be a legal value for a clean queued at cycle tq (the last write completed
  // before tq, or a racing or later one), and no other DRAM model may hold a byte of it. The
  // image is taken at the call (cycle ts); it is compared once every write open at ts has
  // completed, since a write may reach memory (evicted) before its B. bad: bytes not legal;
  // what names the check in messages.
  task check_dram(cmd_t c, longint tq, string what, output int unsigned bad);
    bit [33:0]   las[$];
    bit [33:0]   snap_la[$];
    bit [511:0]  snap[$];
    bit [511:0]  img;
    bit [7:0]    mem[64];
    bit [39:0]   a;
    bit [7:0]    vals[$];
    bit [7:0]    v;
    bit          ok;
    int unsigned m;
    longint      ts;
    axl_axi_txn  open_now[$];
    ts = env.cycle();
    bad = 0;
    env.model.footprint(las);
    foreach (las[k]) begin
      if (!in_scope(c, las[k])) continue;
      m = mport_of(las[k]);
      dram_line(las[k], mem);
      for (int i = 0; i < AXL_LINE_BYTES; i++) img[8*i+:8] = mem[i];
      snap_la.push_back(las[k]);
      snap.push_back(img);
      for (int i = 0; i < AXL_LINE_BYTES; i++) begin
        a = {las[k], 6'(i)};
        for (int o = 0; o < int'(NM); o++) begin
          if (o != int'(m) && env.dram[o].mem.exists(a)) begin
            if (bad < MAX_PRINT)
              $display("ERROR: %s: byte %010h written to DRAM %0d, its port %0d", what, a, o, m);
            bad++;
          end
        end
      end
    end
    open_now = env.model.open_wr;
    foreach (open_now[i]) wait (open_now[i].closed);
    foreach (snap_la[k]) begin
      for (int i = 0; i < AXL_LINE_BYTES; i++) begin
        a = {snap_la[k], 6'(i)};
        v = snap[k][8*i+:8];
        if (!image_known(mport_of(snap_la[k]), a)) begin
          n_img_skipped++;
          continue;
        end
        env.model.legal_values(a, tq, ts, vals);
        n_img_bytes++;
        ok = env.model.vals_wild;
        foreach (vals[j]) if (vals[j] == v) ok = 1'b1;
        if (!ok) begin
          if (bad < MAX_PRINT) begin
            $display("ERROR: %s: DRAM %0d byte %010h = %02h, legal %p (bank %0d set %0d)", what,
                     mport_of(snap_la[k]), a, v, vals, bank_of(snap_la[k]), set_of(snap_la[k]));
          end
          bad++;
        end
      end
    end
    n_img_bad += bad;
    if (bad != 0) begin
      note_err($sformatf("%s: %0d DRAM image bytes not legal after %s", what, bad, cmd_str(c)));
    end
  endtask

  // Whether the DRAM image of byte a (manager port m) is what the cache wrote: not a byte
  // written with poison (its data was uncorrectable) and not in a range whose writes the DRAM
  // model answers with an error (such a write is not performed)
  function bit image_known(int unsigned m, bit [39:0] a);
    if (env.dram[m].poison.exists(a)) return 1'b0;
    foreach (env.dram[m].err_ranges[i]) begin
      if (env.dram[m].err_ranges[i].on_write && a >= env.dram[m].err_ranges[i].lo &&
          a <= env.dram[m].err_ranges[i].hi) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Wait until no DRAM model has a request in flight (ok = 0 after max_wait cycles)
  task wait_dram_idle(int max_wait, output bit ok);
    int waited;
    waited = 0;
    ok = 1'b0;
    while (!ok && waited < max_wait) begin
      env.wait_cycles(16);
      waited += 16;
      ok = 1'b1;
      foreach (env.dram[m]) if (env.dram[m].n_in_flight() != 0) ok = 1'b0;
    end
  endtask

  // Whole-cache clean through the registers with the design idle, then every byte of the
  // written lines in the DRAM image against the model. Returns "" or the first failure.
  task clean_all_check(longint max_wait, output string why);
    cmd_t   c;
    bit     err;
    bit     ok;
    longint t_busy;
    string  msg;
    int unsigned bad;
    why = "";
    foreach (env.dram[m]) begin
      if (env.dram[m].rand_err_pct != 0) begin
        $display("final image: not compared (DRAM model %0d answers random errors)", m);
        return;
      end
    end
    // the hash masks the test left (they select the manager port of a line)
    env.apb.read(R_HASH_MASK0, hash_mask0, err);
    if (!err) env.apb.read(R_HASH_MASK1, hash_mask1, err);
    if (err) begin
      why = "final whole-cache clean: PSLVERR reading the hash masks";
      return;
    end
    c = mk_all(K_CLEAN);
    push(c, err);
    if (err) begin
      why = "final whole-cache clean: MAINT_CMD push answered PSLVERR";
      return;
    end
    wait_done(max_wait, ok, t_busy);
    if (!ok) begin
      why = "final whole-cache clean did not complete";
      return;
    end
    wait_dram_idle(int'(max_wait), ok);
    if (!ok) begin
      why = "DRAM models still busy after the final whole-cache clean";
      return;
    end
    check_dram(c, c.tq0, "final image", bad);
    if (bad != 0) begin
      msg = $sformatf("final DRAM image: %0d bytes differ from the model", bad);
      why = msg;
    end
    $display("final image: %0d bytes of %0d lines compared, %0d bad, %0d not the cache's",
             n_img_bytes, env.model.lines.size(), n_img_bad, n_img_skipped);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scratchpad split
  // ---------------------------------------------------------------------------------------------
  task sp_request(int unsigned k, output bit err, output longint tq0);
    tq0 = env.cycle();
    env.apb.write(R_SP_WAYS, 32'(k), 4'hF, err);
  endtask

  task sp_status(output int unsigned ways, output bit busy);
    bit [31:0] d;
    bit        e;
    env.apb.read(R_SP_STATUS, d, e);
    if (e) note_err("PSLVERR reading SP_STATUS");
    ways = int'(d & SPST_WAYS_MASK);
    busy = (d & SPST_BUSY) != 0;
  endtask

  // Poll SP_STATUS until the change is done (not busy, k ways open); ok = 0 on time-out
  task sp_wait(int unsigned k, longint max_wait, output bit ok);
    longint      t0;
    int unsigned w;
    bit          busy;
    t0 = env.cycle();
    ok = 1'b0;
    forever begin
      sp_status(w, busy);
      if (!busy && w == k) begin
        ok = 1'b1;
        break;
      end
      if (env.cycle() - t0 > max_wait) break;
      env.wait_cycles(POLL_GAP);
    end
  endtask

  // Change the split to k ways and wait for it; the model's window follows (a growing window
  // opens at the completion, a shrinking one shrinks at the request). err: PSLVERR.
  task sp_change(int unsigned k, longint max_wait, output bit err, output bit ok);
    longint tq0;
    bit     grow;
    grow = (k > env.model.sp_ways);
    sp_request(k, err, tq0);
    ok = 1'b0;
    if (err) return;
    if (!grow) env.model.set_sp_ways_at(k, tq0);
    sp_wait(k, max_wait, ok);
    if (grow) env.model.set_sp_ways_at(k, env.cycle());
  endtask
endclass
