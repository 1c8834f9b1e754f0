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

  virtual task body();
    bit [31:0] issued;
    void'($value$plusargs("PF_STREAM_PCT=%d", pf_stream_pct));
    void'($value$plusargs("PF_ENABLE=%d", pf_enable));
    set_backpressure(60, 60, 20);
    set_dram(40, 1'b1, 70);
    if (pf_enable == 0 || pf_enable == 1) reg_write(R_CTRL, 32'(pf_enable));
    all_ports();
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
