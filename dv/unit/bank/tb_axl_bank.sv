// -----------------------------------------------------------------------------------------------
// tb_axl_bank -- unit test of the bank pipeline with a behavioural memory.
// Function : random reads, full-line, whole-word and partial writes (allocating or not) and
//            prefetches to a few sets, so that hits, misses, dirty evictions, same-set hazards,
//            replays and merge buffer traffic all occur, under response backpressure. Expected
//            read data comes from a line-level reference model updated in issue order (the bank
//            keeps the order of accesses to one line; a read that waits as an MSHR target may
//            also return bytes of a write of its line issued while it is outstanding, which
//            merges into the MSHR at once). The memory returns fills after a random
//            latency in WRAP order and answers write-backs. Also measures the unloaded hit
//            latency: five edges from the edge that writes the input queue to the edge that
//            writes the response queue (rdata_valid_o high after it).
// Preset: Gateway, or Controller / Midpoint with +define+AXL_CONTROLLER / +define+AXL_MIDPOINT.
// Plusargs: +ops=N (default 4000), +seed=N or +SEED=N (default 1), +trace.
// Prints one TEST PASSED / TEST FAILED line; a watchdog fails a hang.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps

module tb_axl_bank;
  import axl_pkg::*;

  `include "axl_bank_tb_harness.svh"

  int NumOps = 4000;  // +ops=N
  int Seed   = 1;     // +seed=N
  localparam int unsigned NumLines = 3 * (Cfg.num_ways + Cfg.num_ways / 2);
  localparam int HitLatency = 5;  // input queue write edge to response queue write edge
  localparam longint Watchdog = 400000;

  // Memory timing of the harness: random refill latency and B delay, random ready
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

  // ---------------------------------------------------------------------------------------------
  // Lines of the test, outstanding tags and expected read data
  // ---------------------------------------------------------------------------------------------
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
  // exclusive reservations of the specification model: (port, slot) -> line
  bit                    resv_valid [4][8];
  logic [AXL_LA_W-1:0]   resv_la    [4][8];
  int issued = 0, rd_done = 0, wr_done = 0, n_rd = 0, n_wr = 0;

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
  // Inputs are driven at the falling edge, so the bank samples them cleanly at the next rise.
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

  task automatic issue_read(logic [AXL_LA_W-1:0] la, logic alloc, output int p, output int s,
                            input bit excl = 0, input int slot = 0, input int xp = 0);
    axl_req_t r;
    do begin
      p = excl ? xp : $urandom_range(Cfg.num_ports - 1);
      s = $urandom_range(31);
    end while (rd_busy[p][s]);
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
    r.alloc = alloc;
    r.part = 3'($urandom_range(7));
    r.excl = excl;
    r.excl_slot = 3'(slot);
    if (excl) begin
      resv_valid[p][slot] = 1'b1;
      resv_la[p][slot] = la;
    end
    n_rd++;
    if ($test$plusargs("trace")) $display("%0d issue read %0d/%0d la %h", cyc, p, s, la);
    send(r, '0);
  endtask

  task automatic issue_write(logic [AXL_LA_W-1:0] la, logic alloc, int shape, input bit excl = 0,
                             input int xp = 0, input int slot = 0);
    axl_req_t r;
    axl_wline_t wl;
    logic [AXL_LINE_W-1:0] l;
    int p, t;
    do begin
      p = excl ? xp : $urandom_range(Cfg.num_ports - 1);
      t = $urandom_range(15);
    end while (wr_busy[p][t]);
    wr_busy[p][t] = 1'b1;
    wr_exp_resp[p][t] = AXL_RESP_OKAY;
    for (int w = 0; w < 16; w++) wl.data[32*w+:32] = $urandom;
    case (shape)
      0: wl.mask = '1;                                           // whole line
      1: for (int w = 0; w < 8; w++) wl.mask[8*w +: 8] = {8{$urandom_range(1)}};  // words
      default: for (int w = 0; w < 2; w++) wl.mask[32*w +: 32] = $urandom & $urandom;
    endcase
    // an exclusive write is performed only with its reservation; a performed write clears
    // every reservation of its line
    if (!excl || (resv_valid[p][slot] && resv_la[p][slot] == la)) begin
      if (excl) wr_exp_resp[p][t] = AXL_RESP_EXOKAY;
      l = model_get(la);
      for (int b = 0; b < 64; b++) if (wl.mask[b]) l[8*b+:8] = wl.data[8*b+:8];
      model[la] = l;
      note_write(la, wl);
      for (int q = 0; q < 4; q++)
      for (int e = 0; e < 8; e++)
      if (resv_valid[q][e] && resv_la[q][e] == la) resv_valid[q][e] = 1'b0;
    end
    r = '0;
    r.op = AXL_OP_WRITE;
    r.la = la;
    r.port = AXL_PORT_IDX_W'(p);
    r.wtrk = 4'(t);
    r.alloc = alloc;
    r.excl = excl;
    r.excl_slot = 3'(slot);
    r.part = 3'($urandom_range(7));
    n_wr++;
    send(r, wl);
  endtask

  initial begin
    int p, s;
    longint t0, lat;
    void'($value$plusargs("ops=%d", NumOps));
    void'($value$plusargs("seed=%d", Seed));
    void'($value$plusargs("SEED=%d", Seed));
    $display("tb_axl_bank: preset %s, %0d operations, seed %0d", Preset, NumOps, Seed);
    void'($urandom(Seed));
    harness_init(2);
    pf_req_valid = 1'b0;
    pf_req = '0;
    rdata_ready = 1'b1;
    wack_ready = 1'b1;
    for (int i = 0; i < NumLines; i++) lines[i] = make_la(i % 3, 5 + i / 3);
    harness_reset();
    @(posedge clk);
    // unloaded hit latency: a whole-line write allocates without a refill, then a read hits
    issue_write(lines[0], 1'b1, 0);
    repeat (60) @(posedge clk);
    issue_read(lines[0], 1'b1, p, s);
    t0 = cyc;
    while (!rdata_valid) @(negedge clk);
    lat = cyc - t0;
    if (lat != HitLatency) begin
      $display("ERROR: hit latency %0d cycles, expected %0d", lat, HitLatency);
      errors++;
    end else begin
      $display("hit latency in the bank: %0d cycles", lat);
    end
    repeat (20) @(posedge clk);
    // random traffic with backpressure
    fork
      begin
        for (int i = 0; i < NumOps; i++) begin
          logic [AXL_LA_W-1:0] la;
          int k;
          la = lines[$urandom_range(NumLines - 1)];
          k = $urandom_range(99);
          if (k < 50) issue_read(la, $urandom_range(9) != 0, p, s);
          else if (k < 60) begin
            // exclusives: line j of the first 8 x ports always uses port j / 8 and slot j % 8, so a
            // reservation entry only ever holds one line and the model is order-exact per line
            int j;
            j = $urandom_range(8 * Cfg.num_ports - 1);
            if (k < 55) issue_read(lines[j], 1'b1, p, s, 1, j % 8, j / 8);
            else issue_write(lines[j], 1'b1, $urandom_range(2), 1, j / 8, j % 8);
          end else issue_write(la, $urandom_range(9) != 0, $urandom_range(2));
          if ($urandom_range(9) == 0) repeat ($urandom_range(5)) @(posedge clk);
        end
      end
      begin
        while (n_rd + n_wr < NumOps) begin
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
        wack_ready <= 1'b1;
        @(posedge clk);
        while (pf_req_valid && !pf_req_ready) @(posedge clk);
        pf_req_valid <= 1'b0;
      end
    join
    while (rd_done + wr_done < n_rd + n_wr) @(posedge clk);
    repeat (200) @(posedge clk);
    $display("reads %0d writes %0d", n_rd, n_wr);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    $display("state: rq %0d iq_empty %0d mshr_free %0d rd_slot %0d ack_slot %0d mop %0d %0d",
             dut.u_front.u_s0.rq_count, dut.u_front.u_s0.iq_empty, dut.mshr_free_cnt, dut.rd_slot,
             dut.ack_slot, dut.mop_valid, dut.wb_free_cnt);
    for (int p = 0; p < 4; p++)
    for (int q = 0; q < 32; q++)
    if (rd_busy[p][q]) $display("outstanding read %0d/%0d got %b", p, q, rd_got[p][q]);
    $display("rq head la %h op %0d; wmb free %0d; s2 %0d", dut.u_front.u_s0.rq_head_req.la,
             dut.u_front.u_s0.rq_head_req.op, dut.wmb_free, dut.s2_op_q.kind);
    $display("TEST FAILED (watchdog: reads %0d/%0d writes %0d/%0d)", rd_done, n_rd, wr_done, n_wr);
    $finish;
  end

  // counters of interest
  int n_hit = 0, n_miss = 0, n_evict = 0, n_exokay = 0, n_merge_new = 0;
  always @(posedge clk)
    if (rst_n) begin
      // a write-back that found an unissued entry at S2 but takes a new entry at S4
      n_merge_new += int'(dut.wb_wr && dut.s4_q.wb_write && dut.s4_q.wb_merge && !dut.wb_wr_merge);
      n_exokay += int'(wack_valid && wack_ready && wack.resp == AXL_RESP_EXOKAY);
      n_hit += int'(evt_hit);
      n_miss += int'(evt_miss);
      n_evict += int'(evt_evict);
    end
  always @(posedge clk)
    if ($test$plusargs("trace") && dut.s2_op_q.kind != 0)
      $display(
        "%0d S2 kind %0d op %0d la %h rep %0d sh %0d lh %0d hit %0d alloc %0d wbw %0d",
        cyc,
        dut.s2_op_q.kind,
        dut.s2_op_q.req.op,
        dut.s2_op_q.req.la,
        dut.u_front.u_s2.s2_dec.replay,
        dut.u_front.u_s2.set_hazard,
        dut.u_front.u_s2.line_hazard,
        dut.u_front.u_s2.s2_dec.evt_hit,
        dut.u_front.u_s2.s2_dec.alloc,
        dut.u_front.u_s2.s2_dec.wb_write
      );
  always @(posedge clk)
    if ($test$plusargs("trace") && rst_n) begin
      if (req_valid) $display("%0d IQ push op %0d la %h", cyc, req.op, req.la);
      if (dut.u_front.u_s0.gnt_dem)
        $display(
          "%0d IQ pop op %0d la %h",
          cyc,
          dut.u_front.u_s0.iq_head.req.op,
          dut.u_front.u_s0.iq_head.req.la
        );
      if (dut.u_front.u_s0.gnt_rq)
        $display("%0d RQ pop la %h", cyc, dut.u_front.u_s0.rq_head_req.la);
    end
  final
    $display(
      "hits %0d misses %0d dirty evictions %0d exclusive successes %0d",
      n_hit,
      n_miss,
      n_evict,
      n_exokay,
      "; merges that took a new entry %0d",
      n_merge_new
    );

endmodule
