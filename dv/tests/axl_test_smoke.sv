// -----------------------------------------------------------------------------------------------
// axl_test_smoke -- directed read, write, read of every burst type, size and alignment on every
// requester port, and the port's outstanding limits.
// Function : per port, in its own address range, for every transfer size up to the port width:
//            INCR of 1, 2, 4 and 16 beats, aligned and unaligned, and WRAP of 2, 4, 8 and 16
//            beats starting inside the wrap block; each case reads the never-written content,
//            writes random data (full or partial strobes), and reads it back, one transaction
//            at a time. Plus one 256-beat INCR per port. Then, with RREADY and BREADY held low,
//            32 line reads and 16 line writes: the port must accept all of them (AR and AW
//            handshakes: 32 reads and 16 writes outstanding, the specification's limits) within
//            a time-out; then the responses are released. The ports run in parallel.
// Latency  : DRAM model latency 30 cycles.
// Handshake: checks by the scoreboards (data, responses, ordering), the outstanding counts of
//            the agent's monitor and the final read-back.
// -----------------------------------------------------------------------------------------------
class axl_test_smoke extends axl_test_base;
  localparam int unsigned MAX_RD = 32;  // reads a port takes outstanding (specification)
  localparam int unsigned MAX_WR = 16;  // writes a port takes outstanding
  localparam int unsigned LIMIT_TIMEOUT = 5000;  // cycles for every request to be accepted

  function new(axl_env e);
    super.new("smoke", e);
    max_cycles = 80000;
  endfunction

  task one_case(int p, bit [39:0] addr, int len, int size, bit [1:0] burst, bit full);
    axl_axi_txn t;
    env.send(mk(1'b0, p, 1, addr, len, size, burst));
    env.wait_port_idle(p);
    t = mk(1'b1, p, 2, addr, len, size, burst);
    fill_write(t, full);
    env.send(t);
    env.wait_port_idle(p);
    env.send(mk(1'b0, p, 3, addr, len, size, burst));
    env.wait_port_idle(p);
  endtask

  // With R and B held back, the port must take the specification's 32 reads and 16 writes.
  task outstanding_limits(int p, bit [39:0] base);
    int unsigned n_rd;
    int unsigned n_wr;
    int unsigned waited;
    env.agt[p].rready_pct = 0;
    env.agt[p].bready_pct = 0;
    for (int i = 0; i < int'(MAX_RD); i++) env.send(mk_line(1'b0, p, i % 8, base + 40'(i) * 64));
    for (int i = 0; i < int'(MAX_WR); i++) begin
      env.send(mk_line(1'b1, p, 8 + i % 8, base + 40'h1000 + 40'(i) * 64));
    end
    waited = 0;
    do begin
      env.wait_cycles(1);
      waited++;
      n_rd = env.agt[p].mon.rd_outstanding;
      n_wr = env.agt[p].mon.wr_outstanding;
    end while (!(n_rd == MAX_RD && n_wr == MAX_WR) && waited < LIMIT_TIMEOUT);
    check(n_rd == MAX_RD && n_wr == MAX_WR, $sformatf(
          "port %0d accepted %0d reads and %0d writes with R and B held (expected %0d and %0d)",
          p,
          n_rd,
          n_wr,
          MAX_RD,
          MAX_WR
          ));
    $display("smoke: port %0d took %0d reads and %0d writes outstanding after %0d cycles", p, n_rd,
             n_wr, waited);
    env.agt[p].rready_pct = 100;
    env.agt[p].bready_pct = 100;
    env.wait_port_idle(p);
  endtask

  task port_seq(int p);
    bit [39:0] base;
    bit [39:0] chunk;
    int        k;
    int        nb;
    int        incr_lens[4] = '{0, 1, 3, 15};
    int        wrap_lens[4] = '{1, 3, 7, 15};
    base = 40'h00_0100_0000 + 40'(p) * 40'h0010_0000;
    k = 0;
    for (int size = 0; size <= int'(max_size); size++) begin
      nb = 1 << size;
      foreach (incr_lens[i]) begin
        for (int unal = 0; unal < 2; unal++) begin
          chunk = base + 40'(k) * 40'd512;
          // unaligned start: an odd byte offset inside the first transfer (or a line offset)
          one_case(p, chunk + ((unal != 0) ? 40'((nb > 1) ? nb - 1 : 0) + 40'd16 : 40'd0),
                   incr_lens[i], size, AXL_BURST_INCR, (k % 2) == 0);
          k++;
        end
      end
      foreach (wrap_lens[i]) begin
        chunk = base + 40'(k) * 40'd512;
        // start in the second half of the wrap block so the burst wraps
        one_case(p, chunk + 40'(nb * ((wrap_lens[i] + 1) / 2)), wrap_lens[i], size, AXL_BURST_WRAP,
                 (k % 2) == 1);
        k++;
      end
    end
    // One 256-beat INCR at a 4 KiB boundary, full port width
    chunk = base + 40'h8000;
    one_case(p, chunk, 255, int'(max_size), AXL_BURST_INCR, 1'b1);
    outstanding_limits(p, base + 40'hC000);
  endtask

  virtual task body();
    int n_done;
    set_dram(30, 1'b0, 100);
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_seq(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
  endtask
endclass
