// -----------------------------------------------------------------------------------------------
// axl_test_rand_mixed -- random mixed reads and writes from every requester port with R and B
// backpressure.
// Function : each port sends random legal transactions (INCR and WRAP, narrow, unaligned,
//            partial strobes, random QoS, AxCACHE and AxUSER, small ID range so that same-ID
//            ordering is exercised), 30% into a 16 KiB range shared by all ports (cross-port
//            races on the same bytes, checked against the legal-value sets of the model) and
//            70% into a private 64 KiB range. RREADY and BREADY are low 40% of the cycles, the
//            DRAM model reorders across IDs and back-pressures. Ends with the read-back.
//            +PF_STREAM_PCT=n: n% of each port's transactions instead continue an ascending
//            stream of whole-line accesses (80% reads) through the port's private range, with
//            random AxUSER (hints and partitions), so that the stream prefetcher runs among
//            the random traffic; the test then requires PF_ISSUED_COUNT > 0 at the end.
//            +PF_ENABLE=0 or 1 writes CTRL.PF_ENABLE first; with 0 it requires
//            PF_ISSUED_COUNT = 0 (nothing is prefetched while disabled).
//            +BW_RAND=1: random per-partition bandwidth regulation beside the traffic: a random
//            window (BW_WINDOW 64 to 4,096), and for every configured partition random MAX
//            (unlimited, or an eighth to all of the cache's miss lines per window), MIN, hard
//            or soft limit and MSHR quota (0 to 31), one of them changed every 300 to 3,000
//            cycles until the traffic ends; now and then a partition is nearly starved (MAX 0,
//            which acts as 1, hard) and its limit lifted within 2,000 cycles. The scoreboards check data only; the
//            watchdog (four times longer) finds a hang. At the end the BW_CHARGED sum must
//            equal the AR and AW handshakes of the DRAM models since the start.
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

  // Random regulation changes until the traffic ends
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
    all_ports();
    traffic_done = 1'b1;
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
