// -----------------------------------------------------------------------------------------------
// axl_test_spare_degraded -- degraded operation: more disabled banks than spares (Bank sparing
// chapter, Bank map and Degraded operation; Registers chapter, SPARE_CAPACITY, SP_BASE, SP_WAYS).
// Function : under the run's fuse setting (when no plus-arg gives one: Gateway physical banks 1
//            and 3 disabled, two banks in use, 512 KiB; Midpoint banks 0 and 2, one bank, 64 KiB):
//            SPARE_STATUS.DEGRADED and SPARE_CAPACITY against the capacity the setting gives.
//            Capacity: with the prefetcher off, every way of a group of sets of every bank in
//            use is filled with one line, half of them lines whose configured bank index differs
//            from the one in use only in the dropped bank bits (the tag keeps them); reading all
//            of them again makes no memory read (they are all resident); one line more in each
//            set makes each set miss again. Aliases: pairs of lines that differ only in the
//            dropped bits hold their own data. Aperture: its last line answers DECERR, the line
//            after it (the configured capacity's aperture) is an ordinary cached access; with
//            ways minus one scratchpad ways open, the window's last line holds exact data and the
//            next line answers DECERR. Random traffic over twice the capacity and read-back.
// Latency  : DRAM model latency 40 cycles.
// Handshake: data by the scoreboards; memory reads counted on the manager ports.
// -----------------------------------------------------------------------------------------------
class axl_test_spare_degraded extends axl_test_spare_base;
  localparam bit [11:0] R_CTRL = 12'h018;
  localparam bit [11:0] R_SPARE_STATUS = 12'h504;
  localparam bit [11:0] R_SPARE_CAPACITY = 12'h50C;
  localparam int unsigned N_SETS = 24;  // sets per bank in use of the capacity check
  localparam int unsigned TAG0 = 32'h2C00;  // tags of the capacity check (no other use)
  localparam int unsigned TAG_ALIAS = 32'h2E00;  // tags of the alias pairs
  localparam longint WAIT = 400000;

  function new(axl_env e);
    super.new("spare_degraded", e, 1'b1,
              (DV_CFG.num_banks == 4) ? AXL_MAX_PBANKS'(5'b01010) : AXL_MAX_PBANKS'(5'b00101));
    max_cycles = 1500000;
  endfunction

  // Line of logical bank l, set s, tag t, with configured bank index l + U * hi (hi: the dropped
  // bits); all of them are lines of logical bank l
  function bit [33:0] line_of(int unsigned l, int unsigned hi, int unsigned s, int unsigned t);
    return line_at(l + axl_fuse_cfg::lbanks() * hi, s, t);
  endfunction

  // Number of dropped-bit values: configured banks over banks in use
  function int unsigned n_hi();
    return DV_CFG.num_banks / axl_fuse_cfg::lbanks();
  endfunction

  task read_lines(bit [33:0] las[$]);
    foreach (las[i]) env.send_throttled(mk_line(1'b0, i % int'(NP), i % 16, {las[i], 6'd0}), 16);
    env.wait_idle();
  endtask

  // Ways lines in each of N_SETS sets of every bank in use: all resident; one more: misses
  task capacity_case();
    bit [33:0]   las[$];
    bit [33:0]   extra[$];
    int unsigned set;
    int unsigned n_ar;
    int unsigned n_miss_sets;
    for (int l = 0; l < int'(axl_fuse_cfg::lbanks()); l++) begin
      for (int k = 0; k < int'(N_SETS); k++) begin
        set = (k * 11 + 5) % DV_CFG.sets_per_bank;
        for (int w = 0; w < int'(DV_CFG.num_ways); w++) begin
          las.push_back(line_of(l, w % n_hi(), set, TAG0 + w));
        end
        extra.push_back(line_of(l, n_hi() - 1, set, TAG0 + DV_CFG.num_ways));
      end
    end
    foreach (las[i]) check(bank_of(las[i]) < axl_fuse_cfg::lbanks(), "line of a bank not in use");
    // first touch: writes of half the lines, reads of the others
    foreach (las[i]) begin
      env.send_throttled(mk_line(i % 2 == 0, i % int'(NP), i % 16, {las[i], 6'd0}), 16);
    end
    env.wait_idle();
    foreach (env.dram[m]) env.dram[m].ar_per_line.delete();
    read_lines(las);
    n_ar = 0;
    foreach (las[i]) n_ar += ars_of(las[i]);
    $display(
      "%s: %0d lines, %0d ways in each of %0d sets of %0d banks in use: %0d memory reads %s", name,
      las.size(), DV_CFG.num_ways, N_SETS, axl_fuse_cfg::lbanks(), n_ar, "when read again");
    check(
      n_ar == 0, $sformatf(
      "%0d of %0d lines filling whole sets of the banks in use were not resident", n_ar, las.size()
      ));
    // one more line in every set: each set misses again somewhere
    read_lines(extra);
    foreach (env.dram[m]) env.dram[m].ar_per_line.delete();
    read_lines(las);
    n_miss_sets = 0;
    for (int g = 0; g < int'(las.size()); g += int'(DV_CFG.num_ways)) begin
      n_ar = 0;
      for (int w = 0; w < int'(DV_CFG.num_ways); w++) n_ar += ars_of(las[g+w]);
      if (n_ar > 0) n_miss_sets++;
    end
    check(n_miss_sets == extra.size(), $sformatf(
          "%0d of %0d sets holding ways plus one lines missed when read again",
          n_miss_sets,
          extra.size()
          ));
  endtask

  // Pairs of lines that differ only in the dropped bank bits: each keeps its own data
  task alias_case();
    bit [33:0] a;
    bit [33:0] b;
    if (n_hi() < 2) return;
    for (int k = 0; k < 32; k++) begin
      a = line_of(k % axl_fuse_cfg::lbanks(), 0, (k * 7 + 3) % DV_CFG.sets_per_bank, TAG_ALIAS + k);
      b = line_of(k % axl_fuse_cfg::lbanks(), 1, (k * 7 + 3) % DV_CFG.sets_per_bank, TAG_ALIAS + k);
      check(a != b && bank_of(a) == bank_of(b) && set_of(a) == set_of(b), "alias pair");
      env.send(mk_line(1'b1, 0, 1, {a, 6'd0}));
      env.send(mk_line(1'b1, NP - 1, 2, {b, 6'd0}));
    end
    env.wait_idle();
    for (int k = 0; k < 32; k++) begin
      a = line_of(k % axl_fuse_cfg::lbanks(), 0, (k * 7 + 3) % DV_CFG.sets_per_bank, TAG_ALIAS + k);
      b = line_of(k % axl_fuse_cfg::lbanks(), 1, (k * 7 + 3) % DV_CFG.sets_per_bank, TAG_ALIAS + k);
      env.send(mk_rand_read(k % int'(NP), a));
      env.send(mk_rand_read((k + 1) % int'(NP), b));
    end
    env.wait_idle();
  endtask

  // Aperture and window of the capacity in use
  task aperture_case();
    bit [39:0]  c;
    bit [39:0]  base;
    axl_axi_txn t;
    axl_axi_txn u;
    bit         err;
    bit         ok;
    c = 40'(axl_fuse_cfg::capacity());
    base = env.model.sp_base;
    t = mk_line(1'b0, 0, 4, base + c - 64);
    u = mk_line(1'b1, 0, 5, base + c);
    env.send(t);
    env.send(u);
    env.wait_idle();
    check(t.resp.size() > 0 && t.resp[0] == AXL_DV_DECERR, "last line of the aperture not DECERR");
    check(u.resp.size() > 0 && u.resp[0] == AXL_DV_OKAY,
          "line after the aperture of the capacity in use not an ordinary access");
    env.send(mk_line(1'b0, NP - 1, 5, base + c));
    mctl.sp_change(DV_CFG.num_ways - 1, WAIT, err, ok);
    check(!err && ok, "scratchpad split to ways minus one");
    check(env.model.window_bytes() == longint'(DV_CFG.num_ways - 1) * (c / DV_CFG.num_ways),
          "window size");
    t = mk_line(1'b1, 0, 6, base + 40'(env.model.window_bytes()) - 64);
    env.send(t);
    env.wait_idle();
    env.send(mk_line(1'b0, NP - 1, 6, base + 40'(env.model.window_bytes()) - 64));
    u = mk_line(1'b0, 0, 7, base + 40'(env.model.window_bytes()));
    env.send(u);
    env.wait_idle();
    check(u.resp.size() > 0 && u.resp[0] == AXL_DV_DECERR, "line after the window not DECERR");
    mctl.sp_change(0, WAIT, err, ok);
    check(!err && ok, "scratchpad split back to 0 ways");
  endtask

  virtual task body();
    bit [31:0] d;
    bit [39:0] lo[NP];
    bit [39:0] hi[NP];
    set_backpressure(100, 100, 0);
    set_dram(40, 1'b0, 100);
    reg_read(R_SPARE_STATUS, d);
    check(d[3] == axl_fuse_cfg::degraded(), $sformatf(
          "SPARE_STATUS 0x%08h: DEGRADED %0d expected", d, axl_fuse_cfg::degraded()));
    reg_read(R_SPARE_CAPACITY, d);
    check(d == 32'(axl_fuse_cfg::capacity()), $sformatf(
          "SPARE_CAPACITY 0x%08h, expected 0x%08h", d, axl_fuse_cfg::capacity()));
    $display("%s: %s", name, axl_fuse_cfg::sprint());
    reg_write(R_CTRL, 32'h0);  // prefetcher off: memory reads are demand misses only
    capacity_case();
    alias_case();
    reg_write(R_CTRL, 32'h1);
    aperture_case();
    foreach (lo[p]) begin
      lo[p] = 40'h00_1200_0000;
      hi[p] = lo[p] + 40'(2 * axl_fuse_cfg::capacity());
    end
    set_backpressure(80, 80, 10);
    set_dram(60, 1'b1, 90);
    rand_traffic_all(lo, hi, 300, 16);
    env.wait_idle();
    check_quiet_banks();
  endtask
endclass
