// -----------------------------------------------------------------------------------------------
// axl_test_mshr_fill_err -- a refill that fails downstream, with writes merged into its MSHR.
// Function : the DRAM models answer every read of chosen never-touched lines with SLVERR or
//            DECERR (the reference model is told the same ranges); writes to them succeed.
//            Each round takes one such line: a primary miss (a read, or in some rounds a
//            partial write) from one port, then, once its refill AR is out, partial writes of
//            every port to the port's own words of the line and reads of it while the refill
//            is outstanding, then more reads and writes after it. Expected from the
//            specification: every read beat of the line answers the injected error, every write
//            answers OKAY, the line is not allocated and the merged bytes reach memory as a
//            partial write-back. After the rounds, with the design idle, every byte of every
//            error line in the DRAM model must equal the reference model's value (written bytes
//            present, no other byte changed); then the error ranges are removed and every port
//            reads every error line back: the written bytes with OKAY. Also read-back.
// Latency  : DRAM model latency 100 cycles.
// Handshake: checks by the scoreboards and of the DRAM image; add_error() on every DRAM model,
//            add_dram_error() and clear_dram_errors() on the reference model.
// -----------------------------------------------------------------------------------------------
class axl_test_mshr_fill_err extends axl_test_base;
  localparam int unsigned ROUND_BATCH = 4;  // rounds at once, each on its own line
  localparam int unsigned ERR_TAG = 32'h3A0;  // tag of the error lines
  localparam int unsigned REFILL_TIMEOUT = 300;  // cycles to wait for the refill AR

  int unsigned n_rounds = 16;
  bit [33:0]   err_la[$];
  int unsigned n_in_refill;  // writes accepted while their line's refill was outstanding
  int unsigned n_bad_bytes;  // DRAM image bytes that differ from the reference model

  function new(axl_env e);
    super.new("mshr_fill_err", e);
    max_cycles = 200000;
  endfunction

  // Manager port that serves line la: banks are assigned to manager ports in order
  function int unsigned mport_of(bit [33:0] la);
    return bank_of(la) / (DV_CFG.num_banks / DV_CFG.num_mports);
  endfunction

  // A partial write by port p to some bytes of the 8-byte words w with w % NP == p (never the
  // whole line: a whole-line write would allocate the line without a refill)
  function axl_axi_txn mk_own_write(int p, bit [33:0] la);
    axl_axi_txn t;
    bit [15:0]  s;
    int         w;
    int         byte_idx;
    int         beat;
    bit         any;
    if ($urandom_range(1, 0) == 0) begin
      w = p + int'(NP) * $urandom_range((8 - p - 1) / int'(NP), 0);
      t = mk(1'b1, p, rand_id(), {la, 6'd0} + 40'(8 * w), 0, 3, AXL_BURST_INCR);
      return t;
    end
    t = mk_line(1'b1, p, rand_id(), {la, 6'd0});
    any = 1'b0;
    foreach (t.strb[b]) begin
      s = '0;
      for (int i = 0; i < int'(PBYTES); i++) begin
        byte_idx = b * int'(PBYTES) + i;
        if ((byte_idx >> 3) % int'(NP) == p && $urandom_range(99, 0) < 60) s[i] = 1'b1;
      end
      t.strb[b] = s;
      if (s != '0) any = 1'b1;
    end
    if (!any) begin
      byte_idx = 8 * p;
      beat = byte_idx >> $clog2(PBYTES);
      s = t.strb[beat];
      s[byte_idx-beat*int'(PBYTES)] = 1'b1;
      t.strb[beat] = s;
    end
    return t;
  endfunction

  task wait_closed(axl_axi_txn ts[$]);
    foreach (ts[i]) begin
      while (!ts[i].closed) @(posedge env.s_vif[0].clk);
    end
  endtask

  task round(int unsigned r);
    axl_axi_txn  ts[$];
    axl_axi_txn  wrs[$];
    axl_axi_txn  t;
    bit [33:0]   x;
    int          p;
    int unsigned n0;
    int          waited;
    longint      ar_t;
    x = err_la[r];
    p = $urandom_range(NP - 1, 0);
    n0 = ars_of(x);
    // the primary miss: a read, or (every third round) a partial write
    if (r % 3 == 2) begin
      t = mk_own_write(p, x);
      wrs.push_back(t);
    end else begin
      t = mk_rand_read(p, x);
    end
    env.send(t);
    ts.push_back(t);
    waited = 0;
    while (ars_of(
      x
    ) == n0 && waited < int'(REFILL_TIMEOUT)) begin
      @(posedge env.s_vif[0].clk);
      waited++;
    end
    ar_t = env.cycle();
    // while the refill is outstanding: partial writes of every port, reads of two ports
    env.wait_cycles($urandom_range(60, 0));
    for (int q = 0; q < int'(NP); q++) begin
      t = mk_own_write(q, x);
      env.send(t);
      ts.push_back(t);
      wrs.push_back(t);
    end
    t = mk_rand_read((p + 1) % int'(NP), x);
    env.send(t);
    ts.push_back(t);
    t = mk_rand_read(p, x);
    env.send(t);
    ts.push_back(t);
    wait_closed(ts);
    foreach (wrs[i]) if (wrs[i].t_addr > ar_t && wrs[i].t_done < ar_t + 100) n_in_refill++;
    // after the failed refill: one more write and read (a new miss of the line)
    ts.delete();
    t = mk_own_write(p, x);
    env.send(t);
    ts.push_back(t);
    t = mk_rand_read((p + 1) % int'(NP), x);
    env.send(t);
    ts.push_back(t);
    wait_closed(ts);
  endtask

  // Every byte of every error line in the DRAM image against the reference model
  function void check_dram_image();
    bit [39:0] a;
    bit [7:0]  got;
    bit [7:0]  exp;
    int        m;
    int        bad;
    foreach (err_la[k]) begin
      m = int'(mport_of(err_la[k]));
      bad = 0;
      for (int i = 0; i < int'(AXL_LINE_BYTES); i++) begin
        a = {err_la[k], 6'd0} + 40'(i);
        got = env.dram[m].peek(a);
        exp = env.model.final_value(a, env.cycle());
        n_checks++;
        if (got != exp) begin
          bad++;
          n_bad_bytes++;
          if (bad <= 4) begin
            fail($sformatf(
                 "DRAM byte %010h of error line %09h = %02h, expected %02h (reference model)",
                 a,
                 err_la[k],
                 got,
                 exp
                 ));
          end
        end
      end
    end
  endfunction

  virtual task body();
    int          n_done;
    int unsigned r;
    int unsigned n;
    bit [1:0]    resp;
    axl_axi_txn  t;
    bit          idle;
    if ($value$plusargs("FILL_ERR_ROUNDS=%d", n)) n_rounds = n;
    n_rounds = (n_rounds + ROUND_BATCH - 1) / ROUND_BATCH * ROUND_BATCH;
    n_in_refill = 0;
    n_bad_bytes = 0;
    set_backpressure(95, 95, 0);
    set_dram(100, 1'b1, 95);
    for (int unsigned k = 0; k < n_rounds; k++) begin
      err_la.push_back(line_at(k % DV_CFG.num_banks, (7 * k + 2) % DV_CFG.sets_per_bank, ERR_TAG + k
                       ));
      resp = (k % 2 == 0) ? AXL_DV_SLVERR : AXL_DV_DECERR;
      foreach (env.dram[m]) begin
        env.dram[m].add_error({err_la[k], 6'd0}, {err_la[k], 6'd63}, resp, 1'b1, 1'b0);
      end
      env.model.add_dram_error({err_la[k], 6'd0}, {err_la[k], 6'd63}, resp);
    end
    r = 0;
    while (r < n_rounds) begin
      n_done = 0;
      for (int j = 0; j < int'(ROUND_BATCH); j++) begin
        automatic int unsigned rr = r + j;
        fork
          begin
            round(rr);
            n_done++;
          end
        join_none
      end
      wait (n_done == int'(ROUND_BATCH));
      r += ROUND_BATCH;
    end
    env.wait_idle();
    // the write-backs of the merged bytes reach their B
    env.wait_cycles(32);
    wait_dram_idle(2000, idle);
    check(idle, "the DRAM models still had requests in flight 2000 cycles after the rounds");
    check_dram_image();
    $display("mshr_fill_err: %0d lines, %0d writes accepted inside a refill, %0d DRAM bytes wrong",
             err_la.size(), n_in_refill, n_bad_bytes);
    check(n_in_refill >= n_rounds, $sformatf(
          "only %0d writes were accepted while their line's refill was outstanding", n_in_refill));
    // the error ranges removed: every port reads every error line back
    foreach (env.dram[m]) env.dram[m].clear_errors();
    env.model.clear_dram_errors();
    foreach (err_la[k]) begin
      for (int q = 0; q < int'(NP); q++) begin
        t = mk_line(1'b0, q, rand_id(), {err_la[k], 6'd0});
        env.send_throttled(t, 16);
      end
    end
  endtask
endclass
