// -----------------------------------------------------------------------------------------------
// axl_test_bw_base -- base class of the per-partition bandwidth regulation tests.
// Function : memory lines per partition seen on the manager ports (a refill is an AR, a
//            write-back an AW, each one line charged to its AxUSER partition: Bandwidth
//            regulation chapter, Charging), in total and per regulation window (windows located
//            by the win_start pulse of the regulation state link, which the testbench top
//            copies: a window's first cycle is three cycles before the pulse); refills in
//            flight per bank and partition from ARID (bank within the manager port, MSHR index)
//            and ARUSER; MSHRs held per bank and partition (testbench top probe and assertion);
//            the regulation registers; line traffic of never-touched lines of one partition at
//            full rate on one port; the miss line rates of the configuration the tests size
//            their limits from.
// Latency  : none.
// Handshake: start_monitor() once; the counters run until the test ends.
// -----------------------------------------------------------------------------------------------
class axl_test_bw_base extends axl_test_base;
  localparam int unsigned NPART = AXL_MAX_PARTS;
  localparam int unsigned BPM = DV_CFG.num_banks / DV_CFG.num_mports;
  localparam int unsigned MEM_LAT = 100;  // DRAM model latency of the regulation tests
  // Cycles an MSHR is held by a miss at MEM_LAT, S0 to the free after its fill (the fill bypass
  // figure is memory latency plus 20 to the first R beat; the line lands and retires after)
  localparam int unsigned HOLD_CYCLES = MEM_LAT + 40;
  localparam int unsigned UNLIMITED = 16'hFFFF;

  // Registers (Registers chapter, bandwidth regulation group)
  localparam bit [11:0] R_BW_WINDOW = 12'h300;
  localparam bit [11:0] R_BW_STATUS = 12'h304;
  localparam bit [11:0] R_BW_WIN_COUNT = 12'h308;
  localparam bit [11:0] R_BW_LIMIT = 12'h340;  // + 4i: [31:16] MIN, [15:0] MAX
  localparam bit [11:0] R_BW_PART_CFG = 12'h360;  // + 4i: [12:8] QUOTA, [0] HARD
  localparam bit [11:0] R_BW_THROTTLED = 12'h380;
  localparam bit [11:0] R_BW_CHARGED = 12'h3A0;
  localparam bit [11:0] R_BW_WIN_LINES = 12'h3C0;

  // First cycles of the regulation windows (from the win_start pulses, copied by the top)
  static longint win_starts[$];

  // Memory lines per partition since the monitor started: refills (AR) and write-backs (AW)
  longint unsigned rd_lines[NPART];
  longint unsigned wb_lines[NPART];
  int unsigned     win_len;  // cycles a window of the test
  // Refills in flight per bank and partition (AR handshake to last R beat) and their maximum
  int unsigned     rd_open[AXL_MAX_BANKS][NPART];
  int unsigned     rd_open_max[AXL_MAX_BANKS][NPART];
  bit [2:0]        rd_open_part[NM][64];
  bit              rd_open_valid[NM][64];
  int unsigned     n_id_reuse;  // an ARID reused while open (manager port rule broken)

  // MSHRs each bank holds per partition, copied by the testbench top every cycle, and their
  // maximum since reset; the quota the top's assertion checks while quota_on is set
  static int unsigned mshr_held[AXL_MAX_BANKS][NPART];
  static int unsigned mshr_held_max[AXL_MAX_BANKS][NPART];
  static int unsigned quota_set[NPART];
  static bit          quota_on;

  function new(string test_name, axl_env e);
    super.new(test_name, e);
    win_len = 4096;
    n_id_reuse = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Miss line rates of the configuration, lines per cycle at MEM_LAT
  // ---------------------------------------------------------------------------------------------
  // One manager port's share: 0.9 beats a cycle (the miss bandwidth figure) or what its banks'
  // MSHRs sustain, whichever is smaller
  function real mport_share();
    real beats;
    real mshr;
    beats = 0.9 * real'(MDW) / real'(AXL_LINE_BYTES * 8);
    mshr = real'(DV_CFG.num_mshr * BPM) / real'(HOLD_CYCLES);
    return (beats < mshr) ? beats : mshr;
  endfunction

  // All manager ports
  function real total_share();
    return real'(NM) * mport_share();
  endfunction

  // One requester port with 32 reads open (or the MSHRs of the whole cache, if fewer)
  function real port_share();
    int unsigned n;
    real         r;
    n = DV_CFG.num_mshr * DV_CFG.num_banks;
    if (n > 32) n = 32;
    r = real'(n) / real'(HOLD_CYCLES);
    return (r < total_share()) ? r : total_share();
  endfunction

  // Window length of the tests: enough lines per window for a 5% resolution
  function int unsigned test_window();
    int unsigned mshrs;
    mshrs = DV_CFG.num_mshr * DV_CFG.num_banks;
    if (mshrs >= 32) return 4096;
    if (mshrs >= 16) return 8192;
    return 16384;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Regulation registers
  // ---------------------------------------------------------------------------------------------
  task set_window(int unsigned len);
    reg_write(R_BW_WINDOW, 32'(len));
  endtask

  task set_limit(int part, int unsigned max_l, int unsigned min_l);
    reg_write(R_BW_LIMIT + 12'(4 * part), {16'(min_l), 16'(max_l)});
  endtask

  task set_part(int part, bit hard, int unsigned quota);
    reg_write(R_BW_PART_CFG + 12'(4 * part), {19'd0, 5'(quota), 7'd0, hard});
  endtask

  task read_charged(int part, output bit [31:0] v);
    reg_read(R_BW_CHARGED + 12'(4 * part), v);
  endtask

  task read_throttled(int part, output bit [31:0] v);
    reg_read(R_BW_THROTTLED + 12'(4 * part), v);
  endtask

  // Clear BW_CHARGED and BW_THROTTLED of every partition and the monitor's line counts (with the
  // design idle: the lines of the clearing cycle are then none)
  task clear_counts();
    for (int p = 0; p < int'(NPART); p++) begin
      reg_write(R_BW_CHARGED + 12'(4 * p), 32'd0);
      reg_write(R_BW_THROTTLED + 12'(4 * p), 32'd0);
      rd_lines[p] = 0;
      wb_lines[p] = 0;
    end
  endtask

  // BW_CHARGED of every partition against the lines seen on the manager ports (design idle)
  task check_charged();
    bit [31:0] v;
    bit        ok;
    // write-backs still leaving the eviction buffers are charged before their AW
    env.wait_cycles(1000);
    wait_dram_idle(20000, ok);
    check(ok, "DRAM models still busy 20,000 cycles after the traffic");
    for (int p = 0; p < int'(NPART); p++) begin
      read_charged(p, v);
      check(v == 32'(lines_of(p)), $sformatf(
            "BW_CHARGED%0d reads %0d, the manager ports carried %0d lines of partition %0d",
            p,
            v,
            lines_of(
              p
            ),
            p
            ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Windows: lines of partition part in each window that started in [c0, c1)
  // ---------------------------------------------------------------------------------------------
  longint ev_cycle[$];  // charge events at the manager ports: cycle and partition
  int     ev_part[$];

  function void windows_in(longint c0, longint c1, output longint starts[$]);
    starts.delete();
    foreach (win_starts[i]) begin
      if (win_starts[i] >= c0 && win_starts[i] < c1 && i + 1 < win_starts.size()) begin
        starts.push_back(win_starts[i]);
      end
    end
  endfunction

  function void lines_per_window(int part, longint starts[$], output int unsigned n[$]);
    int unsigned k;
    longint      w_end;
    n.delete();
    foreach (starts[i]) n.push_back(0);
    foreach (ev_cycle[e]) begin
      if (ev_part[e] != part) continue;
      foreach (starts[i]) begin
        w_end = starts[i] + longint'(win_len);
        if (ev_cycle[e] >= starts[i] && ev_cycle[e] < w_end) n[i]++;
      end
    end
  endfunction

  function int unsigned bank_of_id(int m, bit [5:0] id);
    return m * BPM + int'(id[5:4]);
  endfunction

  task monitor_mport(int m);
    int unsigned bk;
    int unsigned pt;
    forever begin
      @(posedge env.m_vif[m].clk);
      if (env.m_vif[m].rst_n !== 1'b1) continue;
      if (env.m_vif[m].arvalid === 1'b1 && env.m_vif[m].arready === 1'b1) begin
        pt = int'(env.m_vif[m].aruser);
        bk = bank_of_id(m, env.m_vif[m].arid);
        rd_lines[pt]++;
        ev_cycle.push_back(g_cycle);
        ev_part.push_back(int'(pt));
        if (rd_open_valid[m][env.m_vif[m].arid]) n_id_reuse++;
        rd_open_valid[m][env.m_vif[m].arid] = 1'b1;
        rd_open_part[m][env.m_vif[m].arid] = 3'(pt);
        rd_open[bk][pt]++;
        if (rd_open[bk][pt] > rd_open_max[bk][pt]) rd_open_max[bk][pt] = rd_open[bk][pt];
      end
      if (env.m_vif[m].awvalid === 1'b1 && env.m_vif[m].awready === 1'b1) begin
        pt = int'(env.m_vif[m].awuser);
        wb_lines[pt]++;
        ev_cycle.push_back(g_cycle);
        ev_part.push_back(int'(pt));
      end
      if (env.m_vif[m].rvalid === 1'b1 && env.m_vif[m].rready === 1'b1
          && env.m_vif[m].rlast === 1'b1 && rd_open_valid[m][env.m_vif[m].rid]) begin
        bk = bank_of_id(m, env.m_vif[m].rid);
        pt = int'(rd_open_part[m][env.m_vif[m].rid]);
        rd_open_valid[m][env.m_vif[m].rid] = 1'b0;
        if (rd_open[bk][pt] > 0) rd_open[bk][pt]--;
      end
    end
  endtask

  function void start_monitor();
    for (int m = 0; m < int'(NM); m++) begin
      automatic int mm = m;
      fork
        monitor_mport(mm);
      join_none
    end
  endfunction

  function longint unsigned lines_of(int part);
    return rd_lines[part] + wb_lines[part];
  endfunction

  // Whole-line read of line la by partition part on port p (hint 0)
  function axl_axi_txn mk_part_read(int p, int id, bit [33:0] la, int part);
    axl_axi_txn t;
    t = mk_line(1'b0, p, id, {la, 6'd0});
    t.user = 5'(part);
    return t;
  endfunction

  // Random never-touched line reads of partition part on port p, 32 open, until stop is set
  // or n reads are sent; each port its own 64 MiB slice from base
  bit        stop_traffic;
  bit [39:0] miss_base = 40'h03_0000_0000;

  task miss_reads(int p, int part, int n);
    bit [33:0] la;
    for (int i = 0; i < n && !stop_traffic; i++) begin
      la = 34'((miss_base + 40'(p) * 40'h400_0000) >> 6) + 34'($urandom & 32'hF_FFFF);
      env.send_throttled(mk_part_read(p, i % 32, la, part), 32);
    end
  endtask
endclass
