// -----------------------------------------------------------------------------------------------
// axl_test_rand_mixed -- random mixed reads and writes from every requester port with R and B
// backpressure.
// Function : each port sends random legal transactions (INCR and WRAP, narrow, unaligned,
//            partial strobes, random QoS, AxCACHE and AxUSER, small ID range so that same-ID
//            ordering is exercised), 30% into a 16 KiB range shared by all ports (cross-port
//            races on the same bytes, checked against the legal-value sets of the model) and
//            70% into a private 64 KiB range. RREADY and BREADY are low 40% of the cycles, the
//            DRAM model reorders across IDs and back-pressures. Ends with the read-back.
//            +PF_STREAM_PCT=n: n% of each port's transactions continue an ascending stream of
//            whole-line accesses (80% reads, random AxUSER) through its private range, and
//            PF_ISSUED_COUNT > 0 is required. +PF_ENABLE=0 or 1 writes CTRL.PF_ENABLE first (0:
//            PF_ISSUED_COUNT = 0 required). +LPF_CTX=n: n list prefetcher contexts run beside the
//            traffic (lpf_start below). +BW_RAND=1: random per-partition bandwidth regulation
//            beside the traffic, BW_CHARGED checked at the end (bw_rand_loop below).
// Latency  : DRAM model latency 40 cycles.
// Handshake: checks by the scoreboards and the final read-back.
// -----------------------------------------------------------------------------------------------
class axl_test_rand_mixed extends axl_test_base;
  int unsigned n_per_port  = 800;
  int unsigned shared_pct  = 30;
  bit [39:0]   shared_base = 40'h00_0200_0000;
  bit [39:0]   shared_size = 40'h4000;
  bit [39:0]   priv_base   = 40'h00_0300_0000;
  bit [39:0]   priv_size   = 40'h1_0000;
  int unsigned pf_stream_pct = 0;  // share of stream accesses (+PF_STREAM_PCT)
  int          pf_enable     = -1;  // CTRL.PF_ENABLE written first when 0 or 1 (+PF_ENABLE)
  localparam bit [11:0] R_CTRL = 12'h018;
  localparam bit [11:0] R_PF_ISSUED = 12'h14C;
  // List prefetcher contexts (+LPF_CTX): registers of context c at 0x200 + 0x40 * c
  int unsigned lpf_ctx = 0;
  localparam bit [39:0] LPF_LISTS = 40'h00_0700_0000;  // no port accesses this region
  localparam int unsigned LPF_PLAY_N = 256;  // entries of the list placed in memory
  localparam int unsigned LPF_REC_LEN = 64;  // record list lines
  localparam bit [11:0] R_LPF = 12'h200;
  localparam bit [11:0] O_LPF_CTRL = 12'h00;
  localparam bit [11:0] O_LPF_FILTER = 12'h04;
  localparam bit [11:0] O_LPF_REC_LO = 12'h08;
  localparam bit [11:0] O_LPF_REC_HI = 12'h0C;
  localparam bit [11:0] O_LPF_REC_LEN = 12'h10;
  localparam bit [11:0] O_LPF_PLAY_LO = 12'h14;
  localparam bit [11:0] O_LPF_PLAY_HI = 12'h18;
  localparam bit [11:0] O_LPF_PLAY_LEN = 12'h1C;
  localparam bit [11:0] O_LPF_STATUS = 12'h20;
  localparam bit [11:0] O_LPF_REC_POS = 12'h24;
  localparam bit [11:0] O_LPF_MATCH = 12'h2C;
  localparam bit [31:0] LPF_REC_BUSY = 32'h01;
  localparam bit [31:0] LPF_ERRS = 32'h30;  // RD_ERR, WR_ERR
  int unsigned lpf_depth;
  localparam bit [11:0] R_BW_WINDOW = 12'h300;
  localparam bit [11:0] R_BW_LIMIT = 12'h340;
  localparam bit [11:0] R_BW_PART_CFG = 12'h360;
  localparam bit [11:0] R_BW_CHARGED = 12'h3A0;
  int unsigned bw_rand = 0;  // random regulation (+BW_RAND)
  bit          traffic_done;
  int unsigned bw_win;
  int unsigned bw_changes;
  int unsigned bw_starved;

  function new(axl_env e, string test_name = "rand_mixed");
    super.new(test_name, e);
    max_cycles = 150000;
  endfunction

  // Next line of port p's ascending stream: whole-line read or write, random AxUSER
  function axl_axi_txn stream_txn_next(int p, ref bit [39:0] line);
    axl_axi_txn t;
    t = mk_line($urandom_range(99, 0) < 20, p, $urandom_range(id_range - 1, 0),
                priv_base + 40'(p) * priv_size + line * 40'(AXL_LINE_BYTES));
    t.user = 5'($urandom);
    line = (line + 40'd1) % (priv_size / 40'(AXL_LINE_BYTES));
    return t;
  endfunction

  task port_traffic(int p);
    axl_axi_txn t;
    bit [39:0]  line;
    line = 40'($urandom_range(int'(priv_size / 40'(AXL_LINE_BYTES)) - 1, 0));
    for (int i = 0; i < int'(n_per_port); i++) begin
      if ($urandom_range(99, 0) < pf_stream_pct) begin
        t = stream_txn_next(p, line);
      end else if ($urandom_range(99, 0) < shared_pct) begin
        t = rand_txn(p, shared_base, shared_base + shared_size);
      end else begin
        t = rand_txn(p, priv_base + 40'(p) * priv_size, priv_base + 40'(p + 1) * priv_size);
      end
      env.send_throttled(t, 24);
    end
  endtask

  task all_ports();
    int n_done;
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_traffic(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
  endtask

  // List prefetcher context registers
  function bit [11:0] lpf_reg(int c, bit [11:0] off);
    return R_LPF + 12'(64 * c) + off;
  endfunction

  task lpf_list_regs(int c, bit [11:0] lo, bit [39:0] base, int unsigned len);
    reg_write(lpf_reg(c, lo), {base[31:6], 6'd0});
    reg_write(lpf_reg(c, lo + 12'h4), 32'(base[39:32]));
    reg_write(lpf_reg(c, lo + 12'h8), 32'(len));
  endtask

  // Stop context c and wait for its record flush (REC_BUSY 0)
  task lpf_stop(int c);
    bit [31:0] st;
    longint    t0;
    reg_write(lpf_reg(c, O_LPF_CTRL), 32'(lpf_depth) << 8);
    t0 = env.cycle();
    do begin
      env.wait_cycles(16);
      reg_read(lpf_reg(c, O_LPF_STATUS), st);
    end while ((st & LPF_REC_BUSY) != 0 && env.cycle() - t0 < 100000);
    check((st & LPF_REC_BUSY) == 0, $sformatf("list context %0d: record flush not complete", c));
    check((st & LPF_ERRS) == 0, $sformatf("list context %0d: LPF_STATUS 0x%02h (error)", c, st));
  endtask

  // The play list of context 0 in memory: random lines of the ports' ranges, then a marker
  function void lpf_place_list(bit [39:0] base);
    bit [63:0]   v;
    bit [39:0]   a;
    int unsigned p;
    int unsigned m;
    for (int unsigned i = 0; i < (LPF_PLAY_N / 8 + 1) * 8; i++) begin
      p = $urandom_range(int'(NP) - 1, 0);
      if ($urandom_range(99, 0) < 70) a = shared_base + 40'($urandom_range(255, 0)) * 64;
      else a = priv_base + 40'(p) * priv_size + 40'($urandom_range(1023, 0)) * 64;
      v = (i < LPF_PLAY_N) ? {1'b1, 29'd0, a[39:6]} : 64'd0;
      m = mctl.mport_of(base[39:6] + 34'(i / 8));
      for (int k = 0; k < 8; k++) env.dram[m].poke(base + 40'(8 * i + k), v[8*k+:8]);
    end
  endfunction

  // +LPF_CTX=n: the first n list contexts (at most the configured ones) run beside the traffic
  // (List prefetcher chapter): context 0 in RECORD_REPLAY, filter every port, playing a list of
  // 256 random lines of the ports' ranges that software placed in memory before (so its
  // prefetches race with the writes of the same lines) and recording into a list of its own,
  // random DEPTH; halfway through it is stopped, its record flushed and the lists swapped (the
  // record list becomes the play list), and it starts again; context 1 records the misses of
  // port 1. The lists lie in a region no port accesses. At the end every context is stopped and
  // must end its flush, none may report a list read or write error, and context 0 must have
  // matched some events. Data by the scoreboards, as always.
  task lpf_start();
    lpf_depth = $urandom_range(8, 1);
    lpf_place_list(LPF_LISTS);
    for (int c = 0; c < int'(lpf_ctx); c++) begin
      lpf_list_regs(c, O_LPF_REC_LO, LPF_LISTS + 40'h1_0000 * 40'(c + 1), LPF_REC_LEN);
      if (c == 0) begin
        lpf_list_regs(0, O_LPF_PLAY_LO, LPF_LISTS, LPF_PLAY_N / 8 + 1);
        reg_write(lpf_reg(0, O_LPF_FILTER), 32'h0000_FF0F);
        reg_write(lpf_reg(0, O_LPF_CTRL), 32'h3 | (32'(lpf_depth) << 8));
      end else begin
        reg_write(lpf_reg(c, O_LPF_FILTER), 32'h0000_FF02);
        reg_write(lpf_reg(c, O_LPF_CTRL), 32'h1 | (32'(lpf_depth) << 8));
      end
    end
  endtask

  // Halfway: stop context 0, swap its lists (play the list it recorded), start again
  task lpf_swap();
    bit [31:0] pos;
    bit [31:0] matched;
    int unsigned lines;
    env.wait_cycles(int'(n_per_port) * 20);
    lpf_stop(0);
    reg_read(lpf_reg(0, O_LPF_MATCH), matched);
    reg_read(lpf_reg(0, O_LPF_REC_POS), pos);
    $display("%s: list context 0 before the swap: %0d matched, %0d recorded", name, matched, pos);
    check(matched > 0, "list context 0 matched no event of its play list");
    axl_cov_points::lpf(axl_cov_points::LPF_SWAP);
    // the recorded lines, and its all-zero marker line when the record ended at a line end
    // before the list length
    lines = (pos + 7) / 8;
    if (pos % 8 == 0 && lines < LPF_REC_LEN) lines++;
    lpf_list_regs(0, O_LPF_PLAY_LO, LPF_LISTS + 40'h1_0000, lines);
    lpf_list_regs(0, O_LPF_REC_LO, LPF_LISTS, LPF_REC_LEN);
    reg_write(lpf_reg(0, O_LPF_CTRL), 32'h3 | (32'(lpf_depth) << 8));
  endtask

  task lpf_finish();
    bit [31:0] pos;
    for (int c = 0; c < int'(lpf_ctx); c++) begin
      lpf_stop(c);
      reg_read(lpf_reg(c, O_LPF_REC_POS), pos);
      $display("%s: list context %0d recorded %0d entries (DEPTH %0d)", name, c, pos, lpf_depth);
    end
  endtask

  // Miss lines per window the cache can take at the test's memory latency (all MSHRs busy for
  // about the memory latency plus 40 cycles), at least 8
  function int unsigned bw_cap(int unsigned win);
    int unsigned c;
    c = (DV_CFG.num_banks * DV_CFG.num_mshr * win) / 80;
    return (c < 8) ? 8 : c;
  endfunction

  // Random configuration of partition p (register writes)
  task bw_rand_part(int p);
    int unsigned cap;
    int unsigned mx;
    int unsigned mn;
    bit          hard;
    int unsigned q;
    cap = bw_cap(bw_win);
    mx = ($urandom_range(99, 0) < 25) ? 32'hFFFF : $urandom_range(cap, (cap + 7) / 8);
    if (mx > 32'hFFFE && mx != 32'hFFFF) mx = 32'hFFFE;
    mn = ($urandom_range(99, 0) < 50) ? 0 : $urandom_range(cap / 2, 0);
    hard = $urandom_range(1, 0);
    case ($urandom_range(
      4, 0
    ))
      0: q = DV_CFG.num_mshr;
      1: q = 0;
      2: q = 31;
      default: q = $urandom_range(DV_CFG.num_mshr, 1);
    endcase
    reg_write(R_BW_LIMIT + 12'(4 * p), {16'(mn), 16'(mx)});
    reg_write(R_BW_PART_CFG + 12'(4 * p), {19'd0, 5'(q), 7'd0, hard});
    bw_changes++;
  endtask

  // +BW_RAND=1: random regulation changes until the traffic ends: a random window (BW_WINDOW 64
  // to 4,096), and for every configured partition random MAX (unlimited, or an eighth to all of
  // the cache's miss lines per window), MIN, hard or soft limit and MSHR quota (0 to 31), one of
  // them changed every 300 to 3,000 cycles; now and then a partition is nearly starved (MAX 0,
  // which acts as 1, hard) and its limit lifted within 2,000 cycles. The scoreboards check data
  // only; the watchdog (four times longer) finds a hang. At the end the BW_CHARGED sum must
  // equal the AR and AW handshakes of the DRAM models since the start.
  task bw_rand_loop();
    int p;
    while (!traffic_done) begin
      env.wait_cycles($urandom_range(3000, 300));
      if (traffic_done) break;
      p = $urandom_range(DV_CFG.num_parts - 1, 0);
      case ($urandom_range(
        19, 0
      ))
        0: begin
          bw_win = $urandom_range(4096, 64);
          reg_write(R_BW_WINDOW, 32'(bw_win));
        end
        1: begin
          // nearly starve partition p (MAX 0 acts as 1), then lift its limit
          reg_write(R_BW_PART_CFG + 12'(4 * p), {19'd0, 5'(DV_CFG.num_mshr), 7'd0, 1'b1});
          reg_write(R_BW_LIMIT + 12'(4 * p), 32'd0);
          bw_starved++;
          env.wait_cycles($urandom_range(2000, 100));
          bw_rand_part(p);
        end
        default: bw_rand_part(p);
      endcase
    end
  endtask

  // BW_CHARGED of all partitions cleared with the design idle, and the DRAM models' handshakes
  task bw_clear(output longint unsigned hs);
    hs = 0;
    for (int p = 0; p < int'(AXL_MAX_PARTS); p++) reg_write(R_BW_CHARGED + 12'(4 * p), 32'd0);
    foreach (env.dram[m]) hs += env.dram[m].n_ar + env.dram[m].n_aw;
  endtask

  task bw_check(longint unsigned hs0);
    bit [31:0]       v;
    longint unsigned sum;
    longint unsigned hs;
    sum = 0;
    hs = 0;
    for (int p = 0; p < int'(AXL_MAX_PARTS); p++) begin
      reg_read(R_BW_CHARGED + 12'(4 * p), v);
      sum += v;
    end
    foreach (env.dram[m]) hs += env.dram[m].n_ar + env.dram[m].n_aw;
    $display("%s: random regulation: %0d changes, %0d starved partitions, %0d lines charged, %s",
             name, bw_changes, bw_starved, sum, $sformatf("%0d AR and AW handshakes", hs - hs0));
    check(sum == hs - hs0, $sformatf(
          "BW_CHARGED sum %0d, the DRAM models saw %0d AR and AW handshakes", sum, hs - hs0));
  endtask

  virtual task body();
    bit [31:0]       issued;
    longint unsigned hs0;
    void'($value$plusargs("PF_STREAM_PCT=%d", pf_stream_pct));
    void'($value$plusargs("PF_ENABLE=%d", pf_enable));
    void'($value$plusargs("LPF_CTX=%d", lpf_ctx));
    if (lpf_ctx > DV_CFG.num_lpf_ctx) lpf_ctx = DV_CFG.num_lpf_ctx;
    void'($value$plusargs("BW_RAND=%d", bw_rand));
    set_backpressure(60, 60, 20);
    set_dram(40, 1'b1, 70);
    if (pf_enable == 0 || pf_enable == 1) reg_write(R_CTRL, 32'(pf_enable));
    traffic_done = 1'b0;
    if (bw_rand != 0) begin
      max_cycles = 4 * max_cycles;
      bw_changes = 0;
      bw_starved = 0;
      bw_win = $urandom_range(4096, 64);
      reg_write(R_BW_WINDOW, 32'(bw_win));
      for (int p = 0; p < int'(DV_CFG.num_parts); p++) bw_rand_part(p);
      bw_clear(hs0);
      fork
        bw_rand_loop();
      join_none
    end
    if (lpf_ctx > 0) begin
      lpf_start();
      fork
        lpf_swap();
        all_ports();
      join
      traffic_done = 1'b1;
      env.wait_idle();
      lpf_finish();
    end else begin
      all_ports();
      traffic_done = 1'b1;
    end
    if (bw_rand != 0) begin
      bit ok;
      env.wait_idle();
      // write-backs still leaving the eviction buffers are charged before their AW
      env.wait_cycles(1000);
      wait_dram_idle(20000, ok);
      check(ok, "DRAM models still busy 20,000 cycles after the traffic");
      bw_check(hs0);
    end
    if (pf_stream_pct > 0 || pf_enable == 0) begin
      env.wait_idle();
      reg_read(R_PF_ISSUED, issued);
      $display("%s: %0d%% stream accesses, CTRL.PF_ENABLE %0d, %0d prefetches issued", name,
               pf_stream_pct, (pf_enable == 0) ? 0 : 1, issued);
      if (pf_enable == 0) check(issued == 0, "prefetches issued with CTRL.PF_ENABLE = 0");
      else check(issued > 0, "no prefetch issued among the stream accesses");
    end
  endtask
endclass
