// -----------------------------------------------------------------------------------------------
// axl_test_thrash -- misses, dirty evictions and write-backs dominate.
// Function : the footprint is four times the capacity of the sets it uses: two set indices,
//            4 x ways x banks lines each (every tag maps to one of the two set indices in
//            whichever bank the hash picks), so nearly every access misses and most victims
//            are dirty. Every port sends full-line writes (45%), partial writes inside a line
//            (20%) and line or narrow reads (35%) to the lines it owns (every NP-th line), so
//            the expected data is exact; the DRAM model reorders. Ends with the read-back of
//            every line written.
// Latency  : DRAM model latency 30 cycles.
// Handshake: checks by the scoreboards and the final read-back.
// -----------------------------------------------------------------------------------------------
class axl_test_thrash extends axl_test_base;
  int unsigned n_per_port = 600;
  bit [33:0]   lines[$];

  function new(axl_env e);
    super.new("thrash", e);
    max_cycles = 200000;
  endfunction

  // Line addresses {tag, set, bank bits} with the set index fixed to one of two values
  function void build_lines();
    int unsigned b;
    int unsigned s;
    int unsigned n_tags;
    int unsigned sets[2];
    b = axl_bank_bits(DV_CFG);
    s = axl_set_bits(DV_CFG);
    n_tags = 4 * DV_CFG.num_ways;
    sets[0] = 5 % DV_CFG.sets_per_bank;
    sets[1] = 77 % DV_CFG.sets_per_bank;
    foreach (sets[k]) begin
      for (int unsigned t = 1; t <= n_tags; t++) begin
        for (int unsigned bk = 0; bk < DV_CFG.num_banks; bk++) begin
          lines.push_back((34'(t) << (b + s)) | (34'(sets[k]) << b) | 34'(bk));
        end
      end
    end
  endfunction

  task port_traffic(int p);
    axl_axi_txn t;
    bit [39:0]  la;
    int unsigned r;
    for (int i = 0; i < int'(n_per_port); i++) begin
      // each port owns every NP-th line, so that read data is exact (no cross-port race)
      la = {lines[($urandom_range(lines.size() / NP - 1, 0)) * NP + p], 6'd0};
      r = $urandom_range(99, 0);
      if (r < 45) t = mk_line(1'b1, p, $urandom_range(7, 0), la);
      else if (r < 65) begin
        wr_pct = 100;
        t = rand_txn(p, la, la + 64);
      end else if (r < 90) t = mk_line(1'b0, p, $urandom_range(7, 0), la);
      else begin
        wr_pct = 0;
        t = rand_txn(p, la, la + 64);
      end
      env.send_throttled(t, 16);
    end
  endtask

  virtual task body();
    int n_done;
    wrap_pct = 0;
    part_strb_pct = 60;
    build_lines();
    $display("thrash: %0d lines in 2 set indices (%0d ways x %0d banks per set index)",
             lines.size(), DV_CFG.num_ways, DV_CFG.num_banks);
    set_backpressure(80, 80, 10);
    set_dram(30, 1'b1, 90);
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
endclass
