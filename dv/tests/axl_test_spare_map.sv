// -----------------------------------------------------------------------------------------------
// axl_test_spare_map -- maintenance by set and way and the scratchpad window on the mapped banks
// (Bank sparing chapter: logical bank n on the n-th good physical bank; architecture, Address
// map; Registers chapter, MAINT_SET_WAY, SP_WAYS).
// Function : under the run's fuse setting (physical bank 1 disabled when no plus-arg gives one),
//            per logical bank l in use: every way of one set of l is filled with a dirty line
//            (the set of l by the address map with the bank bits of the logical banks in use);
//            a clean by set and way of each way of (l, set) must put every line of the set in
//            the DRAM image, and every maintenance operation of those commands must enter
//            physical bank pbank(l) (n-th good bank) only, as a by-way operation of that set
//            and way. Then the scratchpad split opens half the ways (its clean-and-invalidate
//            and zeroing walk must enter the mapped banks only, every set of each way of each
//            of them); lines of the window are written and read per logical bank (offset o, L =
//            o >> 6: bank L[b-1:0], set L[b+s-1:b], way ways-1-(L >> (b+s))), with exact data,
//            and every window request must reach physical bank pbank(L[b-1:0]) and no other;
//            the first byte past the window answers DECERR. The split is closed at the end.
// Latency  : DRAM model latency 40 cycles.
// Handshake: one command at a time; data checked by the scoreboards.
// -----------------------------------------------------------------------------------------------
class axl_test_spare_map extends axl_test_spare_base;
  localparam longint WAIT = 400000;
  localparam int unsigned TAG0 = 32'h3A00;  // tags of the set-and-way lines (no other use)
  localparam int unsigned SETS_PER_BANK = 3;  // window lines per logical bank and way

  function new(axl_env e);
    super.new("spare_map", e);
    max_cycles = 2000000;
  endfunction

  function int unsigned bank_bits();
    return axl_fuse_cfg::bank_bits();
  endfunction

  // Window offset of (logical bank, set, way) by the address map
  function bit [39:0] win_off(int unsigned l, int unsigned set, int unsigned way);
    longint unsigned la;
    int unsigned     b;
    int unsigned     s;
    b = bank_bits();
    s = axl_set_bits(DV_CFG);
    la = (longint'(DV_CFG.num_ways - 1 - way) << (b + s)) | (longint'(set) << b) | longint'(l);
    return 40'(la) << 6;
  endfunction

  // Maintenance operations recorded at every physical bank: by-way of (set, way) at pbank(l)
  // only, and the count of them there
  function void check_mnt_route(int unsigned l, int unsigned set, int unsigned way, string what);
    int p_exp;
    int n_at;
    p_exp = axl_fuse_cfg::pbank_of(l);
    n_at = 0;
    for (int p = 0; p < int'(NPB); p++) begin
      foreach (mnt_rec[p][i]) begin
        if (mnt_rec[p][i].sel != AXL_MNT_BY_WAY || int'(mnt_rec[p][i].set) != int'(set) ||
            int'(mnt_rec[p][i].way) != int'(way)) begin
          continue;
        end
        if (p == p_exp) n_at++;
        else
          fail($sformatf(
               "%s: by-way operation of set %0d way %0d at physical bank %0d, %s %0d",
               what,
               set,
               way,
               p,
               "expected only at",
               p_exp
               ));
      end
    end
    check(n_at > 0, $sformatf(
          "%s: no by-way operation of set %0d way %0d entered physical bank %0d (logical %0d)",
          what,
          set,
          way,
          p_exp,
          l
          ));
  endfunction

  // Set and way maintenance of every way of one set of logical bank l
  task set_way_case(int unsigned l);
    bit [33:0]           las[$];
    int unsigned         set;
    axl_maint_ctl::cmd_t c;
    bit                  err;
    bit                  ok;
    longint              t_busy;
    longint              tq;
    int unsigned         bad;
    set = $urandom_range(DV_CFG.sets_per_bank - 1, 0);
    for (int w = 0; w < int'(DV_CFG.num_ways); w++) begin
      las.push_back(mctl.line_at(l, set, TAG0 + 16 * l + w));
      env.send(mk_line(1'b1, w % int'(NP), w % 8, {las[w], 6'd0}));
    end
    env.wait_idle();
    foreach (las[w]) begin
      check(mctl.bank_of(las[w]) == l && mctl.set_of(las[w]) == set, "line_at() inconsistent");
    end
    clear_counts();
    rec_on = 1'b1;
    tq = env.cycle();
    for (int w = 0; w < int'(DV_CFG.num_ways); w++) begin
      c = mctl.mk_set_way(axl_maint_ctl::K_CLEAN, l, set, w);
      mctl.push(c, err);
      check(!err, $sformatf("%s refused", mctl.cmd_str(c)));
      mctl.wait_done(WAIT, ok, t_busy);
      check(ok, $sformatf("%s did not complete", mctl.cmd_str(c)));
    end
    rec_on = 1'b0;
    for (int w = 0; w < int'(DV_CFG.num_ways); w++) begin
      check_mnt_route(l, set, w, $sformatf("clean by set and way, logical bank %0d", l));
    end
    c = mctl.mk_set_way(axl_maint_ctl::K_CLEAN, l, set, 0);
    mctl.wait_dram_idle(20000, ok);
    mctl.check_dram(c, tq, $sformatf("set %0d of logical bank %0d cleaned way by way", set, l),
                    bad);
    check(bad == 0, $sformatf("logical bank %0d set %0d: %0d DRAM bytes not clean", l, set, bad));
    $display("spare_map: logical bank %0d (physical %0d), set %0d: %0d ways cleaned one by one", l,
             axl_fuse_cfg::pbank_of(l), set, DV_CFG.num_ways);
  endtask

  // Window lines of logical bank l: written whole, read back, one at a time with nothing else
  // in flight; every demand request of them enters physical bank pbank(l) and no other
  task window_case(int unsigned l, int unsigned k);
    bit [39:0]   a;
    int unsigned set;
    int          p_exp;
    int unsigned n_lines;
    clear_counts();
    n_lines = 0;
    for (int w = int'(DV_CFG.num_ways) - int'(k); w < int'(DV_CFG.num_ways); w++) begin
      for (int i = 0; i < int'(SETS_PER_BANK); i++) begin
        set = $urandom_range(DV_CFG.sets_per_bank - 1, 0);
        a = env.model.sp_base + win_off(l, set, w);
        check(env.model.in_window(a), $sformatf(
              "offset of bank %0d set %0d way %0d outside the model's window", l, set, w));
        env.send(mk_line(1'b1, i % int'(NP), 2, a));
        env.wait_idle();
        env.send(mk_rand_read((i + 1) % int'(NP), a[39:6]));
        env.wait_idle();
        n_lines++;
      end
    end
    p_exp = axl_fuse_cfg::pbank_of(l);
    for (int p = 0; p < int'(NPB); p++) begin
      if (p == p_exp) begin
        check(n_req[p] == 2 * n_lines, $sformatf(
              "window lines of logical bank %0d: %0d requests at physical bank %0d, expected %0d",
              l,
              n_req[p],
              p,
              2 * n_lines
              ));
      end else begin
        check(n_req[p] == 0, $sformatf(
              "window lines of logical bank %0d: %0d requests at physical bank %0d, %s %0d",
              l,
              n_req[p],
              p,
              "expected all at",
              p_exp
              ));
      end
    end
  endtask

  virtual task body();
    int unsigned k;
    bit          err;
    bit          ok;
    axl_axi_txn  t;
    set_backpressure(100, 100, 0);
    set_dram(40, 1'b0, 100);
    for (int l = 0; l < int'(axl_fuse_cfg::lbanks()); l++) set_way_case(l);
    // scratchpad split: half the ways; its walk enters the mapped banks only
    k = DV_CFG.num_ways / 2;
    clear_counts();
    mctl.sp_change(k, WAIT, err, ok);
    check(!err && ok, $sformatf("scratchpad split to %0d ways (PSLVERR %0d, done %0d)", k, err, ok
          ));
    for (int p = 0; p < int'(NPB); p++) begin
      if (axl_fuse_cfg::mapped(p)) begin
        check(n_mnt[p] >= k * DV_CFG.sets_per_bank, $sformatf(
              "split walk: %0d operations at physical bank %0d, expected at least %0d",
              n_mnt[p],
              p,
              k * DV_CFG.sets_per_bank
              ));
      end else begin
        check(n_mnt[p] == 0, $sformatf(
              "split walk: %0d operations at unmapped physical bank %0d", n_mnt[p], p));
      end
    end
    $display("spare_map: window of %0d ways, %0d bytes at 0x%010h (capacity %0d KiB)", k,
             env.model.window_bytes(), env.model.sp_base, axl_fuse_cfg::capacity() / 1024);
    for (int l = 0; l < int'(axl_fuse_cfg::lbanks()); l++) window_case(l, k);
    // the first line past the window: DECERR (the model expects it)
    t = mk_line(1'b0, 0, 3, env.model.sp_base + 40'(env.model.window_bytes()));
    env.send(t);
    env.wait_idle();
    check(t.resp.size() > 0 && t.resp[0] == AXL_DV_DECERR, "read past the window not DECERR");
    mctl.sp_change(0, WAIT, err, ok);
    check(!err && ok, "scratchpad split back to 0 ways");
    print_counts("end");
    check_quiet_banks();
  endtask
endclass
