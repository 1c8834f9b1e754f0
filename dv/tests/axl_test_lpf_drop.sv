// -----------------------------------------------------------------------------------------------
// axl_test_lpf_drop -- recording under a burst of misses from every port: entries that find
// their record half busy are dropped and counted, the rest form the list (List prefetcher
// chapter: Record, drops; List format).
// Function : context 0 records (filter every port and partition, list of 128 lines) while every
//            port sends 150 single-beat reads of never-touched lines (one line per 4 KiB page,
//            so each is a demand miss by construction) with up to 32 open, no think time, so
//            that several banks report a miss in the same cycle. After the stop and flush:
//            REC_POS + DROP_COUNT equals the number of misses sent (every filtered event is
//            recorded or dropped); the list lines are cleaned to memory (MAINT_CMD range clean)
//            and read from the DRAM models: entries 0 to REC_POS - 1 have V set, zero bits
//            [62:34], a line address that was sent and no address twice; the rest of the last
//            line is zero, and when the list ends at a line end the next line is all zero. The
//            number of drops is reported (the chapter does not say how many a given load
//            causes). Data by the scoreboards.
// Latency  : DRAM model latency 40 cycles.
// Handshake: APB register accesses; AXI reads with up to 32 open per port.
// -----------------------------------------------------------------------------------------------
class axl_test_lpf_drop extends axl_test_lpf_base;
  localparam int unsigned N_PER_PORT = 150;
  localparam int unsigned LIST_LEN = 128;
  bit sent[bit [33:0]];  // lines sent

  function new(axl_env e);
    super.new("lpf_drop", e);
    max_cycles = 400000;
    do_readback = 1'b0;
  endfunction

  task burst(int p);
    axl_axi_txn t;
    bit [33:0]  la;
    for (int i = 0; i < int'(N_PER_PORT); i++) begin
      la = fresh_line();
      sent[la] = 1'b1;
      t = mk(1'b0, p, i % 16, {la, 6'd0}, 0, 3, AXL_BURST_INCR);
      env.send_throttled(t, 32);
    end
  endtask

  virtual task body();
    bit                  seen[bit [33:0]];
    bit [31:0]           pos;
    bit [31:0]           c[5];
    bit [63:0]           v;
    bit [33:0]           la;
    bit [7:0]            mem[64];
    axl_maint_ctl::cmd_t cmd;
    bit                  err;
    bit                  ok;
    longint              t_busy;
    int                  n_done;
    int unsigned         n_bad;
    int unsigned         n_lines;
    set_dram(40, 1'b0, 100);
    set_backpressure(100, 100, 0);
    lpf_set_filter(0, 4'hF, 8'hFF);
    lpf_set_rec(0, list_base, LIST_LEN);
    lpf_clear_counters(0);
    lpf_write(0, O_CTRL, ctrl_val(MODE_RECORD, DEPTH_RESET, 0));
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          burst(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
    env.wait_cycles(20);
    lpf_stop(0, ctrl_val(MODE_OFF, DEPTH_RESET, 0));
    lpf_read(0, O_REC_POS, pos);
    lpf_counters(0, c);
    $display("PERF %s: %0d misses from %0d ports: %0d recorded, %0d dropped", name, sent.size(),
             NP, pos, c[4]);
    check(pos + c[4] == sent.size(), $sformatf(
          "REC_POS %0d + DROP_COUNT %0d for %0d filtered misses", pos, c[4], sent.size()));
    // the list in memory
    n_lines = rec_lines(pos, LIST_LEN);
    cmd = mctl.mk_range(axl_maint_ctl::K_CLEAN, list_base, list_base + 40'(64 * LIST_LEN) - 1);
    mctl.push(cmd, err);
    check(!err, "range clean of the list refused");
    mctl.wait_done(200000, ok, t_busy);
    wait_dram_idle(100000, ok);
    reg_write(R_IRQ_CLEAR, 32'h2);
    n_bad = 0;
    for (int unsigned l = 0; l < n_lines; l++) begin
      mctl.dram_line(list_base[39:6] + 34'(l), mem);
      for (int unsigned k = 0; k < 8; k++) begin
        for (int b = 0; b < 8; b++) v[8*b+:8] = mem[8*k+b];
        la = v[33:0];
        if (8 * l + k < pos) begin
          if (!v[63] || v[62:34] != 0 || !sent.exists(la) || seen.exists(la)) begin
            n_bad++;
            if (n_bad < 8) $display("ERROR: %s: list entry %0d is 0x%016h", name, 8 * l + k, v);
          end
          seen[la] = 1'b1;
        end else if (v != 64'd0) begin
          n_bad++;
          if (n_bad < 8)
            $display("ERROR: %s: entry %0d after the list is 0x%016h", name, 8 * l + k, v);
        end
      end
    end
    check(n_bad == 0, $sformatf("%0d list entries wrong in memory", n_bad));
  endtask
endclass
