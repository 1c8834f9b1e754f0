// -----------------------------------------------------------------------------------------------
// axl_test_rand_mixed -- random mixed reads and writes from every requester port with R and B
// backpressure.
// Function : each port sends random legal transactions (INCR and WRAP, narrow, unaligned,
//            partial strobes, random QoS, AxCACHE and AxUSER, small ID range so that same-ID
//            ordering is exercised), 30% into a 16 KiB range shared by all ports (cross-port
//            races on the same bytes, checked against the legal-value sets of the model) and
//            70% into a private 64 KiB range. RREADY and BREADY are low 40% of the cycles, the
//            DRAM model reorders across IDs and back-pressures. Ends with the read-back.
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

  function new(axl_env e, string test_name = "rand_mixed");
    super.new(test_name, e);
    max_cycles = 150000;
  endfunction

  task port_traffic(int p);
    axl_axi_txn t;
    for (int i = 0; i < int'(n_per_port); i++) begin
      if ($urandom_range(99, 0) < shared_pct) begin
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
    set_backpressure(60, 60, 20);
    set_dram(40, 1'b1, 70);
    all_ports();
  endtask
endclass
