// -----------------------------------------------------------------------------------------------
// tb_axl_bank_atomic -- unit test of the bank's atomic unit with a behavioural memory.
// Function : random atomics (every AtomicStore and AtomicLoad operation in both endiannesses,
//            Swap and Compare, operands of 1 to 8 bytes at every aligned offset) mixed with
//            reads, whole-line and partial writes, exclusive pairs and prefetches over a few
//            sets with more lines than ways, so that atomics hit, miss, meet dirty victims,
//            replays and the line lock, under response back-pressure. Expected values come
//            from a line model updated in issue order with the operations as the AMBA AXI
//            specification defines them (section on atomic transactions): original data on the
//            read link for AtomicLoad, Swap and Compare, OKAY on the ack link; a performed
//            atomic clears the exclusive reservations of its line; a plain read may also return
//            bytes of writes of its line issued while it is outstanding (merged into the MSHR it
//            waits on). Then 64 AtomicLoad-adds to
//            one resident address from one port: every response checked, and the cycles from
//            the first to the last ack must not exceed 63 x 4.
// Preset: Gateway, or Controller / Midpoint with +define+AXL_CONTROLLER / +define+AXL_MIDPOINT.
// Plusargs: +ops=N (default 3000), +seed=N or +SEED=N (default 1), +trace.
// Prints one TEST PASSED / TEST FAILED line; a watchdog fails a hang.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps

module tb_axl_bank_atomic;
  import axl_pkg::*;

  `include "axl_bank_tb_harness.svh"

  int NumOps = 3000;  // +ops=N
  int Seed   = 1;     // +seed=N
  localparam int unsigned NumLines = 2 * (Cfg.num_ways + Cfg.num_ways / 2);
  localparam int BurstOps = 64;  // same-address AtomicLoad-adds
  localparam int BurstGap = 4;  // cycles per atomic after the first (specification)
  localparam longint Watchdog = 400000;

  int mem_lat_min = 20;
  int mem_lat_max = 60;

  function automatic int mem_fill_delay();
    return $urandom_range(mem_lat_max, mem_lat_min);
  endfunction

  function automatic int mem_b_delay();
    return $urandom_range(10, 2);
  endfunction

  assign mem_rd_ready = ($urandom_range(99) < 80);
  assign mem_wr_ready = (wb_beat < 0) && ($urandom_range(99) < 80);

  logic [AXL_LA_W-1:0]   lines [NumLines];
  bit                    rd_busy [4][32];
  logic [AXL_LINE_W-1:0] rd_exp  [4][32];
  logic [1:0]            rd_got  [4][32];
  // A read recorded as an MSHR target may also return the bytes of a write merged into the
  // MSHR while it waits (MSHR file chapter, order within an entry): the writes performed on its
  // line while it is outstanding are its other legal values, byte by byte.
  logic [AXL_LA_W-1:0]   rd_la    [4][32];
  bit                    rd_plain [4][32];
  axl_wline_t            rd_alt   [4][32][$];
  bit                    wr_busy [4][16];
  axl_resp_e             wr_exp_resp [4][16];
  bit                    resv_valid [4][8];
  logic [AXL_LA_W-1:0]   resv_la    [4][8];
  int issued = 0, rd_done = 0, wr_done = 0, n_rd = 0, n_wr = 0, n_at = 0, n_cmp_match = 0;
  // ack times of the same-address burst
  bit burst_on = 0;
  longint burst_first = -1, burst_last = -1;
  int burst_acks = 0;

  // ---------------------------------------------------------------------------------------------
  // Atomic operations as the specification defines them, on the line model
  // ---------------------------------------------------------------------------------------------
  // Value of n bytes at byte offset off of a line; big-endian: the lowest address is the most
  // significant byte.
  function automatic logic [63:0] get_val(logic [AXL_LINE_W-1:0] l, int off, int n, bit be);
    logic [63:0] v;
    v = '0;
    for (int i = 0; i < n; i++) v[8*i+:8] = be ? l[8*(off+n-1-i)+:8] : l[8*(off+i)+:8];
    return v;
  endfunction

  function automatic logic [AXL_LINE_W-1:0] put_val(logic [AXL_LINE_W-1:0] l, int off, int n,
                                                    bit be, logic [63:0] v);
    for (int i = 0; i < n; i++) begin
      if (be) l[8*(off+n-1-i)+:8] = v[8*i+:8];
      else l[8*(off+i)+:8] = v[8*i+:8];
    end
    return l;
  endfunction

  function automatic longint signed sext(logic [63:0] v, int n);
    logic [63:0] r;
    r = v;
    for (int b = 8 * n; b < 64; b++) r[b] = v[8*n-1];
    return longint'(r);
  endfunction

  // New line after the atomic; match reports whether a Compare matched.
  function automatic logic [AXL_LINE_W-1:0] atomic_ref(logic [AXL_LINE_W-1:0] l,
                                                       logic [AXL_LINE_W-1:0] d, logic [5:0] atop,
                                                       int off, int n, output bit match);
    logic [63:0] a, b, r, m;
    bit be;
    match = 1'b0;
    if (atop == AXL_ATOP_SWAP) return put_val(l, off, n, 0, get_val(d, off, n, 0));
    if (atop == AXL_ATOP_CMP) begin
      match = (get_val(l, off, n, 0) == get_val(d, off, n, 0));
      return match ? put_val(l, off, n, 0, get_val(d, off ^ n, n, 0)) : l;
    end
    be = atop[3];
    a  = get_val(l, off, n, be);
    b  = get_val(d, off, n, be);
    m  = (n == 8) ? '1 : ((64'd1 << (8 * n)) - 1);
    case (atop[2:0])
      3'd0: r = a + b;
      3'd1: r = a & ~b;
      3'd2: r = a ^ b;
      3'd3: r = a | b;
      3'd4: r = (sext(a, n) > sext(b, n)) ? a : b;
      3'd5: r = (sext(a, n) < sext(b, n)) ? a : b;
      3'd6: r = (a > b) ? a : b;
      default: r = (a < b) ? a : b;
    endcase
    return put_val(l, off, n, be, r & m);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // A half matches when each byte is the expected one or that of a write of the line performed
  // while the read was outstanding.
  function automatic bit half_ok(int p, int s, int h, logic [AXL_HALF_W-1:0] d);
    int b;
    bit ok;
    for (int i = 0; i < AXL_HALF_W / 8; i++) begin
      b = h * (AXL_HALF_W / 8) + i;
      ok = (d[8*i+:8] == rd_exp[p][s][8*b+:8]);
      foreach (rd_alt[p][s][k]) begin
        if (rd_alt[p][s][k].mask[b] && (rd_alt[p][s][k].data[8*b+:8] == d[8*i+:8])) ok = 1'b1;
      end
      if (!ok) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void note_write(logic [AXL_LA_W-1:0] la, axl_wline_t wl);
    for (int q = 0; q < 4; q++) begin
      for (int e = 0; e < 32; e++) begin
        if (rd_busy[q][e] && rd_plain[q][e] && (rd_la[q][e] == la)) rd_alt[q][e].push_back(wl);
      end
    end
  endfunction

  // Response checks
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk)
    if (rst_n) begin
      if (rdata_valid && rdata_ready) begin
        int p, s;
        p = rdata.port;
        s = rdata.rob_slot;
        if (!rd_busy[p][s]) begin
          $display("ERROR %0d: read data for idle tag %0d/%0d", cyc, p, s);
          errors++;
        end else begin
          if (rd_got[p][s][rdata.half]) begin
            $display("ERROR %0d: half %0d twice for %0d/%0d", cyc, rdata.half, p, s);
            errors++;
          end
          rd_got[p][s][rdata.half] = 1'b1;
          if (rdata.resp != AXL_RESP_OKAY) begin
            $display("ERROR %0d: read resp %0d", cyc, rdata.resp);
            errors++;
          end
          if (!half_ok(p, s, rdata.half, rdata.data)) begin
            $display("ERROR %0d: read data mismatch tag %0d/%0d half %0d\n got %h\n exp %h", cyc, p,
                     s, rdata.half, rdata.data, rd_exp[p][s][AXL_HALF_W*rdata.half+:AXL_HALF_W]);
            errors++;
          end
          if (&rd_got[p][s]) begin
            rd_busy[p][s] = 1'b0;
            rd_done++;
          end
        end
      end
      if (wack_valid && wack_ready) begin
        if (!wr_busy[wack.port][wack.wtrk]) begin
          $display("ERROR %0d: ack for idle tag", cyc);
          errors++;
        end
        if (wack.resp != wr_exp_resp[wack.port][wack.wtrk]) begin
          $display("ERROR %0d: write resp %0d expected %0d", cyc, wack.resp,
                   wr_exp_resp[wack.port][wack.wtrk]);
          errors++;
        end
        wr_busy[wack.port][wack.wtrk] = 1'b0;
        wr_done++;
        if (burst_on) begin
          if (burst_first < 0) burst_first = cyc;
          if ($test$plusargs("trace_burst")) $display("burst ack %0d at %0d", burst_acks, cyc);
          burst_last = cyc;
          burst_acks++;
        end
      end
      for (int e = 0; e < AXL_ERR_SRCS; e++) begin
        if (err_valid[e]) begin
          $display("ERROR %0d: unexpected error event kind %0d", cyc, err[e].kind);
          errors++;
        end
      end
    end

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------
  task automatic send(axl_req_t r, axl_wline_t wl);
    @(negedge clk);
    while (credits == 0 || !land_ok(r.op)) @(negedge clk);
    credits--;
    req = r;
    req_wline = wl;
    req_valid = 1'b1;
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic get_rd_tag(int fixed_port, output int p, output int s);
    forever begin
      p = (fixed_port >= 0) ? fixed_port : $urandom_range(Cfg.num_ports - 1);
      s = $urandom_range(31);
      if (!rd_busy[p][s]) return;
      @(negedge clk);
    end
  endtask

  task automatic get_wr_tag(int fixed_port, output int p, output int t);
    forever begin
      p = (fixed_port >= 0) ? fixed_port : $urandom_range(Cfg.num_ports - 1);
      t = $urandom_range(15);
      if (!wr_busy[p][t]) return;
      @(negedge clk);
    end
  endtask

  function automatic void clear_resv(logic [AXL_LA_W-1:0] la);
    for (int q = 0; q < 4; q++)
    for (int e = 0; e < 8; e++) if (resv_valid[q][e] && resv_la[q][e] == la) resv_valid[q][e] = 0;
  endfunction

  task automatic issue_read(logic [AXL_LA_W-1:0] la, input bit excl = 0, input int slot = 0,
                            input int xp = -1);
    axl_req_t r;
    int p, s;
    get_rd_tag(excl ? xp : -1, p, s);
    rd_busy[p][s] = 1'b1;
    rd_got[p][s] = '0;
    rd_exp[p][s] = model_get(la);
    rd_la[p][s] = la;
    rd_plain[p][s] = 1'b1;
    rd_alt[p][s].delete();
    r = '0;
    r.op = AXL_OP_READ;
    r.la = la;
    r.port = AXL_PORT_IDX_W'(p);
    r.rob_slot = 5'(s);
    r.offset = 6'($urandom_range(63));
    r.alloc = $urandom_range(9) != 0;
    r.part = 3'($urandom_range(7));
    r.excl = excl;
    r.excl_slot = 3'(slot);
    if (excl) begin
      resv_valid[p][slot] = 1'b1;
      resv_la[p][slot] = la;
    end
    n_rd++;
    send(r, '0);
  endtask

  task automatic issue_write(logic [AXL_LA_W-1:0] la, int shape, input bit excl = 0,
                             input int xp = -1, input int slot = 0);
    axl_req_t r;
    axl_wline_t wl;
    logic [AXL_LINE_W-1:0] l;
    int p, t;
    get_wr_tag(excl ? xp : -1, p, t);
    wr_busy[p][t] = 1'b1;
    wr_exp_resp[p][t] = AXL_RESP_OKAY;
    for (int w = 0; w < 16; w++) wl.data[32*w+:32] = $urandom;
    case (shape)
      0: wl.mask = '1;
      default: for (int w = 0; w < 2; w++) wl.mask[32*w+:32] = $urandom & $urandom;
    endcase
    if (!excl || (resv_valid[p][slot] && resv_la[p][slot] == la)) begin
      if (excl) wr_exp_resp[p][t] = AXL_RESP_EXOKAY;
      l = model_get(la);
      for (int b = 0; b < 64; b++) if (wl.mask[b]) l[8*b+:8] = wl.data[8*b+:8];
      model[la] = l;
      note_write(la, wl);
      clear_resv(la);
    end
    r = '0;
    r.op = AXL_OP_WRITE;
    r.la = la;
    r.port = AXL_PORT_IDX_W'(p);
    r.wtrk = 4'(t);
    r.alloc = $urandom_range(9) != 0;
    r.excl = excl;
    r.excl_slot = 3'(slot);
    r.part = 3'($urandom_range(7));
    n_wr++;
    send(r, wl);
  endtask

  // An atomic of operand size 2^sz at offset off (aligned). Compare: half of its compare values
  // equal the current memory value, so that both outcomes occur.
  task automatic issue_atomic(logic [AXL_LA_W-1:0] la, logic [5:0] atop, int sz, int off,
                              input int fixed_port = -1, input logic [63:0] fixed_opd = 'x);
    axl_req_t r;
    axl_wline_t wl;
    logic [AXL_LINE_W-1:0] l;
    int p, s, t, n;
    bit ret, match;
    n = 1 << sz;
    ret = (atop[5:4] != AXL_ATOP_STORE);
    get_wr_tag(fixed_port, p, t);
    s = 0;
    if (ret) begin
      forever begin
        s = $urandom_range(31);
        if (!rd_busy[p][s]) break;
        @(negedge clk);
      end
    end
    l = model_get(la);
    for (int w = 0; w < 16; w++) wl.data[32*w+:32] = $urandom;
    if (!$isunknown(fixed_opd)) wl.data = put_val(wl.data, off, n, atop[3], fixed_opd);
    if (atop == AXL_ATOP_CMP && $urandom_range(1)) begin
      wl.data = put_val(wl.data, off, n, 0, get_val(l, off, n, 0));
    end
    wl.mask = '0;
    for (int b = 0; b < n; b++) begin
      wl.mask[off+b] = 1'b1;
      if (atop == AXL_ATOP_CMP) wl.mask[(off^n)+b] = 1'b1;
    end
    wr_busy[p][t] = 1'b1;
    wr_exp_resp[p][t] = AXL_RESP_OKAY;
    if (ret) begin
      rd_busy[p][s] = 1'b1;
      rd_got[p][s] = '0;
      rd_exp[p][s] = l;
      rd_plain[p][s] = 1'b0;
      rd_alt[p][s].delete();
    end
    model[la] = atomic_ref(l, wl.data, atop, off, n, match);
    n_cmp_match += int'(match);
    clear_resv(la);
    r = '0;
    r.op = AXL_OP_ATOMIC;
    r.la = la;
    r.port = AXL_PORT_IDX_W'(p);
    r.rob_slot = 5'(s);
    r.wtrk = 4'(t);
    r.offset = 6'(off);
    r.size = 3'(sz);
    r.atop = atop;
    r.alloc = $urandom_range(1);
    r.part = 3'($urandom_range(7));
    n_at++;
    if ($test$plusargs("trace"))
      $display("%0d issue atomic %b size %0d off %0d la %h", cyc, atop, sz, off, la);
    send(r, wl);
  endtask

  task automatic random_atomic(logic [AXL_LA_W-1:0] la);
    logic [5:0] atop;
    int k, sz, off;
    k = $urandom_range(9);
    if (k < 4) atop = {AXL_ATOP_STORE, 1'($urandom_range(1)), 3'($urandom_range(7))};
    else if (k < 8) atop = {AXL_ATOP_LOAD, 1'($urandom_range(1)), 3'($urandom_range(7))};
    else if (k == 8) atop = AXL_ATOP_SWAP;
    else atop = AXL_ATOP_CMP;
    sz  = $urandom_range(3);
    // a Compare's outbound data is 2 x operand, aligned; its operand is at most 8 bytes
    off = $urandom_range(63) & ~((1 << sz) - 1);
    issue_atomic(la, atop, sz, off);
  endtask

  initial begin
    void'($value$plusargs("ops=%d", NumOps));
    void'($value$plusargs("seed=%d", Seed));
    void'($value$plusargs("SEED=%d", Seed));
    $display("tb_axl_bank_atomic: preset %s, %0d operations, seed %0d", Preset, NumOps, Seed);
    void'($urandom(Seed));
    harness_init(2);
    pf_req_valid = 1'b0;
    pf_req = '0;
    rdata_ready = 1'b1;
    wack_ready = 1'b1;
    for (int i = 0; i < NumLines; i++) lines[i] = make_la(i % 2, 9 + i / 2);
    harness_reset();
    @(posedge clk);
    // random traffic with back-pressure
    fork
      begin
        for (int i = 0; i < NumOps; i++) begin
          logic [AXL_LA_W-1:0] la;
          int k;
          la = lines[$urandom_range(NumLines - 1)];
          k  = $urandom_range(99);
          if (k < 45) random_atomic(la);
          else if (k < 65) issue_read(la);
          else if (k < 75) begin
            // exclusive pairs: line j always uses port j / 8 and slot j % 8
            int j;
            j = $urandom_range(8 * Cfg.num_ports - 1) % NumLines;
            if (k < 70) issue_read(lines[j], 1, j % 8, (j / 8) % Cfg.num_ports);
            else issue_write(lines[j], $urandom_range(1), 1, (j / 8) % Cfg.num_ports, j % 8);
          end else issue_write(la, $urandom_range(1));
          if ($urandom_range(9) == 0) repeat ($urandom_range(5)) @(posedge clk);
        end
      end
      begin
        while (n_rd + n_wr + n_at < NumOps) begin
          @(posedge clk);
          rdata_ready <= ($urandom_range(99) < 70);
          wack_ready  <= ($urandom_range(99) < 70);
          if (!pf_req_valid || pf_req_ready) begin
            pf_req_valid <= ($urandom_range(99) < 5);
            pf_req.la    <= lines[$urandom_range(NumLines - 1)];
            pf_req.part  <= 3'($urandom_range(7));
          end
        end
        rdata_ready <= 1'b1;
        wack_ready  <= 1'b1;
        @(posedge clk);
        while (pf_req_valid && !pf_req_ready) @(posedge clk);
        pf_req_valid <= 1'b0;
      end
    join
    // every read, write and atomic answered (returning atomics on both links)
    forever begin
      int pending;
      pending = 0;
      for (int p = 0; p < 4; p++) for (int q = 0; q < 32; q++) pending += int'(rd_busy[p][q]);
      for (int p = 0; p < 4; p++) for (int q = 0; q < 16; q++) pending += int'(wr_busy[p][q]);
      if (pending == 0) break;
      @(posedge clk);
    end
    repeat (100) @(posedge clk);
    // same-address AtomicLoad-adds from one port to a resident line
    issue_read(lines[0]);
    repeat (200) @(posedge clk);
    burst_on = 1;
    for (int i = 0; i < BurstOps; i++) begin
      issue_atomic(lines[0], {AXL_ATOP_LOAD, 1'b0, 3'd0}, 3, 8, 0, 64'(i + 1));
    end
    while (burst_acks < BurstOps) @(posedge clk);
    burst_on = 0;
    $display("same-address AtomicLoad-add: %0d acks, %0d cycles from the first to the last",
             burst_acks, burst_last - burst_first);
    if (burst_last - burst_first > longint'((BurstOps - 1) * BurstGap)) begin
      $display("ERROR: %0d cycles exceed %0d x %0d", burst_last - burst_first, BurstOps - 1,
               BurstGap);
      errors++;
    end
    repeat (100) @(posedge clk);
    for (int p = 0; p < 4; p++)
    for (int q = 0; q < 32; q++)
    if (rd_busy[p][q]) begin
      $display("ERROR: read %0d/%0d never answered", p, q);
      errors++;
    end
    for (int p = 0; p < 4; p++)
    for (int q = 0; q < 16; q++)
    if (wr_busy[p][q]) begin
      $display("ERROR: write %0d/%0d never answered", p, q);
      errors++;
    end
    $display("reads %0d writes %0d atomics %0d (compares that matched %0d)", n_rd, n_wr, n_at,
             n_cmp_match);
    if (n_at < NumOps / 4) begin
      $display("ERROR: too few atomics issued");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    $display("TEST FAILED (watchdog: reads %0d/%0d writes %0d/%0d atomics %0d)", rd_done, n_rd,
             wr_done, n_wr, n_at);
    $finish;
  end

  always @(posedge clk)
    if ($test$plusargs("trace") && dut.s2_op_q.kind != 0)
      $display(
        "%0d S2 kind %0d op %0d la %h rep %0d sh %0d setlock %0d hit %0d alloc %0d",
        cyc,
        dut.s2_op_q.kind,
        dut.s2_op_q.req.op,
        dut.s2_op_q.req.la,
        dut.u_front.u_s2.s2_dec.replay,
        dut.u_front.u_s2.set_hazard,
        dut.at_set_lock,
        dut.u_front.u_s2.s2_dec.evt_hit,
        dut.u_front.u_s2.s2_dec.alloc
      );

endmodule
