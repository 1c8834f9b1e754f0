// -----------------------------------------------------------------------------------------------
// axl_fuse_cfg -- the bank fuse setting of a run and the bank map it implies (Bank sparing
// chapter; architecture, Fuse-selected bank sparing).
// Function : the setting the testbench drives on fuse_valid_i and fuse_bank_dis_i from reset on:
//            +FUSE_DIS=<hex mask of physical banks> (with +FUSE_VALID=<0|1>, 1 by default), or a
//            test's own choice made before reset release (choose(); a plus-arg wins). From the
//            setting, as the specification states it and never from the design: the good
//            physical banks, the logical banks in use (all of them while the good banks suffice,
//            else the largest power of two of good banks: degraded operation), logical bank n on
//            the n-th good physical bank, the bank-index bits of the address map and the
//            capacity. A configuration without spares ignores the fuses.
// Latency  : none (static functions of the setting).
// Handshake: the testbench top calls from_plusargs() at time zero and drives the pins from
//            g_fuse_valid and g_fuse_dis; the setting must not change after reset release.
// -----------------------------------------------------------------------------------------------
class axl_fuse_cfg;
  localparam int unsigned NPB = axl_pbanks(DV_CFG);  // physical banks
  localparam int unsigned NLB = DV_CFG.num_banks;  // logical banks of the configuration

  static bit from_arg;  // the setting came from a plus-arg (a test's choice is then ignored)
  // The setting in force: the pins as the testbench drove them at the last sample (take_sample(),
  // called by the testbench top in the third cycle after each reset release, inside the
  // Integration chapter's window in which the pins must be stable)
  static bit                      sam_valid;
  static bit [AXL_MAX_PBANKS-1:0] sam_dis;

  // Reads +FUSE_DIS and +FUSE_VALID (time zero, before reset release)
  static function void from_plusargs();
    bit [31:0] m;
    int        v;
    g_fuse_valid = 1'b0;
    g_fuse_dis = '0;
    from_arg = 1'b0;
    if ($value$plusargs("FUSE_DIS=%h", m)) begin
      v = 1;
      void'($value$plusargs("FUSE_VALID=%d", v));
      g_fuse_valid = (v != 0);
      g_fuse_dis = AXL_MAX_PBANKS'(m);
      from_arg = 1'b1;
    end else if ($value$plusargs("FUSE_VALID=%d", v)) begin
      g_fuse_valid = (v != 0);
      from_arg = 1'b1;
    end
    take_sample();
  endfunction

  static function void take_sample();
    sam_valid = g_fuse_valid;
    sam_dis = g_fuse_dis;
  endfunction

  // New pin values (a test that changes the fuses after the sample, or before a reset)
  static function void drive(bit valid, bit [AXL_MAX_PBANKS-1:0] dis);
    g_fuse_valid = valid;
    g_fuse_dis = dis;
  endfunction

  // A test's own setting, taken only while no plus-arg gave one and before reset release
  static function void choose(bit valid, bit [AXL_MAX_PBANKS-1:0] dis);
    if (from_arg) return;
    g_fuse_valid = valid;
    g_fuse_dis = dis;
    take_sample();
  endfunction

  // Disabled-bank mask in force: the sampled mask when the flag was set, over the physical
  // banks; nothing on a configuration without spares (the fuse ports are ignored there)
  static function bit [AXL_MAX_PBANKS-1:0] dis_mask();
    bit [AXL_MAX_PBANKS-1:0] m;
    if (DV_CFG.num_spare == 0 || !sam_valid) return '0;
    m = '0;
    for (int p = 0; p < int'(NPB); p++) m[p] = sam_dis[p];
    return m;
  endfunction

  static function bit fuse_valid();
    return (DV_CFG.num_spare != 0) && sam_valid;
  endfunction

  static function bit disabled(int p);
    bit [AXL_MAX_PBANKS-1:0] m;
    m = dis_mask();
    return m[p];
  endfunction

  static function int unsigned n_good();
    return NPB - $countones(dis_mask());
  endfunction

  // Logical banks in use: all of them while the good banks suffice, else the largest power of
  // two of good banks
  static function int unsigned lbanks();
    int unsigned g;
    int unsigned n;
    g = n_good();
    if (g >= NLB) return NLB;
    if (g == 0) return 0;
    n = 1;
    while (2 * n <= g) n = 2 * n;
    return n;
  endfunction

  static function bit degraded();
    return lbanks() < NLB;
  endfunction

  // Physical bank of logical bank l: the l-th good physical bank (-1 when l is not in use)
  static function int pbank_of(int l);
    int k;
    if (l < 0 || l >= int'(lbanks())) return -1;
    k = 0;
    for (int p = 0; p < int'(NPB); p++) begin
      if (disabled(p)) continue;
      if (k == l) return p;
      k++;
    end
    return -1;
  endfunction

  // Logical bank of physical bank p (-1: disabled, or a good bank with no logical bank on it)
  static function int lbank_of(int p);
    for (int l = 0; l < int'(lbanks()); l++) if (pbank_of(l) == p) return l;
    return -1;
  endfunction

  static function bit mapped(int p);
    return lbank_of(p) >= 0;
  endfunction

  // A spare stands in for a disabled bank: the configured capacity with at least one physical
  // bank disabled (Registers chapter, SPARE_STATUS.SPARE_USED)
  static function bit spare_in_use();
    return !degraded() && (dis_mask() != '0);
  endfunction

  // Some logical bank is not on the physical bank of its own index
  static function bit remapped();
    for (int l = 0; l < int'(lbanks()); l++) if (pbank_of(l) != l) return 1'b1;
    return 1'b0;
  endfunction

  // Physical banks that serve a logical bank, bit p for physical bank p
  static function bit [AXL_MAX_PBANKS-1:0] running();
    bit [AXL_MAX_PBANKS-1:0] r;
    r = '0;
    for (int l = 0; l < int'(lbanks()); l++) r[pbank_of(l)] = 1'b1;
    return r;
  endfunction

  // Bank-index bits in use u (the scratchpad window's decode) and the mask of the logical bank
  // of a line: the address map's bank with the configured bank bits, low u bits kept (the set
  // field does not move)
  static function int unsigned bank_bits();
    return (lbanks() > 1) ? $clog2(lbanks()) : 0;
  endfunction

  static function int unsigned bank_mask();
    return (lbanks() > 1) ? lbanks() - 1 : 0;
  endfunction

  // Capacity in bytes with the logical banks in use

  static function longint unsigned capacity();
    return longint'(lbanks()) * longint'(DV_CFG.sets_per_bank) * longint'(DV_CFG.num_ways) *
        longint'(AXL_LINE_BYTES);
  endfunction

  // Manager port of logical bank l: logical bank l in use is on manager slot l * (B / U), and
  // slot m on manager port m / (B / manager ports)
  static function int unsigned mport_of(int unsigned l);
    int unsigned slot;
    if (lbanks() == 0) return 0;
    slot = l * (NLB / lbanks());
    return slot / (NLB / DV_CFG.num_mports);
  endfunction

  // Name of the setting for the log and the cover points: none, single_p<k> (one disabled
  // physical bank), degraded (more disabled banks than spares)
  static function string kind_name();
    bit [AXL_MAX_PBANKS-1:0] m;
    m = dis_mask();
    if (m == '0) return "none";
    if (lbanks() == 0) return "no_bank";
    if (degraded()) return "degraded";
    for (int p = 0; p < int'(NPB); p++) if (m[p]) return $sformatf("single_p%0d", p);
    return "none";
  endfunction

  // Index of the setting's kind for the cover points: 0 none, 1 + k single_p<k>, 6 degraded
  localparam int unsigned N_KINDS = 2 + AXL_MAX_PBANKS;

  static function int unsigned kind_idx();
    bit [AXL_MAX_PBANKS-1:0] m;
    m = dis_mask();
    if (m == '0) return 0;
    if (degraded()) return N_KINDS - 1;
    for (int p = 0; p < int'(NPB); p++) if (m[p]) return 1 + p;
    return 0;
  endfunction

  static function string sprint();
    string s;
    s = $sformatf(
      "fuse: valid %0d mask 0x%02h (%s): %0d of %0d logical banks, map",
      sam_valid,
      sam_dis,
      kind_name(),
      lbanks(),
      NLB
    );
    for (int l = 0; l < int'(lbanks()); l++) s = {s, $sformatf(" %0d->%0d", l, pbank_of(l))};
    return {s, $sformatf(", capacity %0d KiB", capacity() / 1024)};
  endfunction
endclass
