// -----------------------------------------------------------------------------------------------
// tb_axl_bank -- unit test of the bank pipeline with a behavioural memory.
// Function : random reads, full-line, whole-word and partial writes (allocating or not) and
//            prefetches to a few sets, so that hits, misses, dirty evictions, same-set hazards,
//            replays and merge buffer traffic all occur, under response backpressure. Expected
//            read data comes from a line-level reference model updated in issue order (the bank
//            keeps the order of accesses to one line). The memory returns fills after a random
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

`ifdef AXL_CONTROLLER
  parameter string Preset = "controller";
`elsif AXL_MIDPOINT
  parameter string Preset = "midpoint";
`else
  parameter string Preset = "gateway";
`endif
  int NumOps = 4000;  // +ops=N
  int Seed   = 1;     // +seed=N
  localparam axl_cfg_t Cfg = axl_preset(Preset);
  localparam int unsigned BankIdx = (Cfg.num_banks > 1) ? 1 : 0;
  localparam int unsigned BankBits = axl_bank_bits(Cfg);
  localparam int unsigned SetBits = axl_set_bits(Cfg);
  localparam int unsigned MW = Cfg.mem_data_w;
  localparam int unsigned Beats = AXL_LINE_W / MW;
  localparam int unsigned NumLines = 3 * (Cfg.num_ways + Cfg.num_ways / 2);
  localparam int HitLatency = 5;  // input queue write edge to response queue write edge
  localparam longint Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  axl_reg_cfg_t cfg;
  logic init_done, valid_any;
  logic req_valid;
  axl_req_t req;
  axl_wline_t req_wline;
  logic req_credit;
  logic rdata_valid, rdata_ready;
  axl_rdata_t rdata;
  logic wack_valid, wack_ready;
  axl_wack_t wack;
  logic mem_rd_valid, mem_rd_ready;
  axl_mem_rd_t mem_rd;
  logic fill_valid;
  axl_fill_hdr_t fill_hdr;
  logic [MW-1:0] fill_data;
  logic mem_wr_valid, mem_wr_ready;
  axl_mem_wr_t mem_wr;
  logic [AXL_WB_IDX_W-1:0] wb_rd_idx;
  logic [AXL_BEAT_IDX_W-1:0] wb_rd_beat;
  logic [MW-1:0] wb_rd_data;
  logic [MW/8-1:0] wb_rd_strb;
  logic wb_rd_poison;
  logic wb_resp_valid;
  axl_wb_resp_t wb_resp;
  logic pf_req_valid, pf_req_ready;
  axl_pf_req_t pf_req;
  logic pf_evt_valid, pf_pause;
  axl_pf_evt_t pf_evt;
  logic mnt_ready, mnt_done, scrub_ready;
  logic err_valid;
  axl_err_evt_t err;
  logic evt_hit, evt_miss, evt_evict;

  axl_bank #(
    .Cfg(Cfg),
    .BankIdx(BankIdx)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .cfg_i(cfg),
    .init_done_o(init_done),
    .valid_any_o(valid_any),
    .req_valid_i(req_valid),
    .req_i(req),
    .req_wline_i(req_wline),
    .req_credit_o(req_credit),
    .rdata_valid_o(rdata_valid),
    .rdata_o(rdata),
    .rdata_ready_i(rdata_ready),
    .wack_valid_o(wack_valid),
    .wack_o(wack),
    .wack_ready_i(wack_ready),
    .mem_rd_valid_o(mem_rd_valid),
    .mem_rd_o(mem_rd),
    .mem_rd_ready_i(mem_rd_ready),
    .fill_valid_i(fill_valid),
    .fill_hdr_i(fill_hdr),
    .fill_data_i(fill_data),
    .mem_wr_valid_o(mem_wr_valid),
    .mem_wr_o(mem_wr),
    .mem_wr_ready_i(mem_wr_ready),
    .wb_rd_idx_i(wb_rd_idx),
    .wb_rd_beat_i(wb_rd_beat),
    .wb_rd_data_o(wb_rd_data),
    .wb_rd_strb_o(wb_rd_strb),
    .wb_rd_poison_o(wb_rd_poison),
    .wb_resp_valid_i(wb_resp_valid),
    .wb_resp_i(wb_resp),
    .pf_req_valid_i(pf_req_valid),
    .pf_req_i(pf_req),
    .pf_req_ready_o(pf_req_ready),
    .pf_evt_valid_o(pf_evt_valid),
    .pf_evt_o(pf_evt),
    .pf_pause_o(pf_pause),
    .mnt_valid_i(1'b0),
    .mnt_op_i('0),
    .mnt_ready_o(mnt_ready),
    .mnt_done_o(mnt_done),
    .scrub_valid_i(1'b0),
    .scrub_i('0),
    .scrub_ready_o(scrub_ready),
    .err_valid_o(err_valid),
    .err_o(err),
    .evt_hit_o(evt_hit),
    .evt_miss_o(evt_miss),
    .evt_evict_o(evt_evict)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference: memory contents and the line model (state after every issued write)
  // ---------------------------------------------------------------------------------------------
  logic [AXL_LINE_W-1:0] mem   [logic [AXL_LA_W-1:0]];
  logic [AXL_LINE_W-1:0] model [logic [AXL_LA_W-1:0]];
  logic [AXL_LA_W-1:0]   lines [NumLines];
  int errors = 0;
  longint cyc = 0;

  function automatic logic [AXL_LINE_W-1:0] init_line(logic [AXL_LA_W-1:0] la);
    logic [AXL_LINE_W-1:0] l;
    for (int w = 0; w < 16; w++) l[32*w+:32] = 32'h9E37_79B9 * (la[31:0] + 32'(w)) ^ 32'(w);
    return l;
  endfunction

  function automatic logic [AXL_LINE_W-1:0] mem_get(logic [AXL_LA_W-1:0] la);
    if (!mem.exists(la)) mem[la] = init_line(la);
    return mem[la];
  endfunction

  function automatic logic [AXL_LINE_W-1:0] model_get(logic [AXL_LA_W-1:0] la);
    if (!model.exists(la)) model[la] = init_line(la);
    return model[la];
  endfunction

  // bank hash of the specification: h[i] = parity(mask[i] & LA[b+31:b]), bank = LA[b-1:0] ^ h
  function automatic logic [AXL_LA_W-1:0] make_la(int unsigned set, int unsigned tag);
    logic [AXL_LA_W-1:0] la;
    logic [31:0] above;
    la = (AXL_LA_W'(tag) << (BankBits + SetBits)) | (AXL_LA_W'(set) << BankBits);
    above = 32'(la >> BankBits);
    for (int i = 0; i < int'(BankBits); i++) begin
      la[i] = BankIdx[i] ^ (^(cfg.hash_mask[i] & above));
    end
    return la;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Outstanding tags and expected read data
  // ---------------------------------------------------------------------------------------------
  bit                    rd_busy [4][32];
  logic [AXL_LINE_W-1:0] rd_exp  [4][32];
  logic [1:0]            rd_got  [4][32];
  bit                    wr_busy [4][16];
  axl_resp_e             wr_exp_resp [4][16];
  // exclusive reservations of the specification model: (port, slot) -> line
  bit                    resv_valid [4][8];
  logic [AXL_LA_W-1:0]   resv_la    [4][8];
  int credits;
  int issued = 0, rd_done = 0, wr_done = 0, n_rd = 0, n_wr = 0;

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
          if (rdata.data != rd_exp[p][s][AXL_HALF_W*rdata.half+:AXL_HALF_W]) begin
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
      if (err_valid) begin
        $display("ERROR %0d: unexpected error event kind %0d", cyc, err.kind);
        errors++;
      end
    end

  // ---------------------------------------------------------------------------------------------
  // Memory: refills with random latency, one beat a cycle; write-backs read and answered
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    longint t;
    axl_mem_rd_t r;
    logic [AXL_LINE_W-1:0] line;
  } fill_job_t;
  fill_job_t fills[$];
  int fill_beat = 0;
  typedef struct {
    longint t;
    logic [AXL_WB_IDX_W-1:0] wb;
  } b_job_t;
  b_job_t bq[$];
  int wb_beat = -1;
  axl_mem_wr_t wb_cur;
  int mem_lat_min = 20, mem_lat_max = 60;

  assign wb_rd_idx  = wb_cur.wb;
  assign wb_rd_beat = AXL_BEAT_IDX_W'((wb_beat < 0) ? 0 : wb_beat);

  always @(posedge clk) begin
    fill_valid    <= 1'b0;
    wb_resp_valid <= 1'b0;
    if (rst_n) begin
      cyc++;
      // refill request accepted
      if (mem_rd_valid && mem_rd_ready) begin
        fill_job_t j;
        j.t = cyc + $urandom_range(mem_lat_max, mem_lat_min);
        j.r = mem_rd;
        j.line = mem_get(mem_rd.la);
        fills.push_back(j);
      end
      // one fill beat a cycle from the oldest ready job
      if (fills.size() > 0 && fills[0].t <= cyc) begin
        int b;
        b = (int'(fills[0].r.crit_beat) + fill_beat) % Beats;
        fill_valid         <= 1'b1;
        fill_hdr.mshr      <= fills[0].r.mshr;
        fill_hdr.resp      <= AXL_RESP_OKAY;
        fill_hdr.last      <= (fill_beat == Beats - 1);
        fill_data          <= fills[0].line[MW*b +: MW];
        fill_beat++;
        if (fill_beat == Beats) begin
          fill_beat = 0;
          void'(fills.pop_front());
        end
      end
      // write-back data beats, read through the combinational port
      if (wb_beat >= 0) begin
        logic [AXL_LINE_W-1:0] l;
        l = mem_get(wb_cur.la);
        for (int i = 0; i < int'(MW / 8); i++) begin
          if (wb_rd_strb[i]) l[MW*wb_beat+8*i+:8] = wb_rd_data[8*i+:8];
        end
        if (wb_rd_poison) begin
          $display("ERROR %0d: poisoned write-back", cyc);
          errors++;
        end
        mem[wb_cur.la] = l;
        wb_beat++;
        if (wb_beat == Beats) begin
          b_job_t bj;
          bj.t = cyc + $urandom_range(10, 2);
          bj.wb = wb_cur.wb;
          bq.push_back(bj);
          wb_beat = -1;
        end
      end else if (mem_wr_valid && mem_wr_ready) begin
        wb_cur  = mem_wr;
        wb_beat = 0;
      end
      if (bq.size() > 0 && bq[0].t <= cyc) begin
        wb_resp_valid <= 1'b1;
        wb_resp.wb    <= bq[0].wb;
        wb_resp.resp  <= AXL_RESP_OKAY;
        void'(bq.pop_front());
      end
    end
  end
  assign mem_rd_ready = ($urandom_range(99) < 80);
  assign mem_wr_ready = (wb_beat < 0) && ($urandom_range(99) < 80);

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) if (rst_n && req_credit) credits++;

  // Inputs are driven at the falling edge, so the bank samples them cleanly at the next rise.
  task automatic send(axl_req_t r, axl_wline_t wl);
    @(negedge clk);
    while (credits == 0) @(negedge clk);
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
    r = '0;
    r.op = AXL_OP_READ;
    r.la = la;
    r.port = 2'(p);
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
      for (int q = 0; q < 4; q++)
      for (int e = 0; e < 8; e++)
      if (resv_valid[q][e] && resv_la[q][e] == la) resv_valid[q][e] = 1'b0;
    end
    r = '0;
    r.op = AXL_OP_WRITE;
    r.la = la;
    r.port = 2'(p);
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
    cfg = '0;
    cfg.hash_mask[0] = AXL_HASH_MASK0_RST;
    cfg.hash_mask[1] = AXL_HASH_MASK1_RST;
    for (int i = 0; i < 8; i++) cfg.part_way_mask[i] = '1;
    cfg.pf_mshr_reserve = 2;
    req_valid = 1'b0;
    req = '0;
    req_wline = '0;
    pf_req_valid = 1'b0;
    pf_req = '0;
    rdata_ready = 1'b1;
    wack_ready = 1'b1;
    credits = AXL_BANK_IQ_DEPTH;
    for (int i = 0; i < NumLines; i++) lines[i] = make_la(i % 3, 5 + i / 3);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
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
             dut.u_s0.rq_count, dut.u_s0.iq_empty, dut.mshr_free_cnt, dut.rd_slot, dut.ack_slot,
             dut.mop_valid, dut.wb_free_cnt);
    for (int p = 0; p < 4; p++)
    for (int q = 0; q < 32; q++)
    if (rd_busy[p][q]) $display("outstanding read %0d/%0d got %b", p, q, rd_got[p][q]);
    $display("rq head la %h op %0d; wmb free %0d; s2 %0d", dut.u_s0.rq_head_req.la,
             dut.u_s0.rq_head_req.op, dut.wmb_free, dut.s2_op_q.kind);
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
        dut.u_s2.s2_dec.replay,
        dut.u_s2.set_hazard,
        dut.u_s2.line_hazard,
        dut.u_s2.s2_dec.evt_hit,
        dut.u_s2.s2_dec.alloc,
        dut.u_s2.s2_dec.wb_write
      );
  always @(posedge clk)
    if ($test$plusargs("trace") && rst_n) begin
      if (req_valid) $display("%0d IQ push op %0d la %h", cyc, req.op, req.la);
      if (dut.u_s0.gnt_dem)
        $display("%0d IQ pop op %0d la %h", cyc, dut.u_s0.iq_head.req.op, dut.u_s0.iq_head.req.la);
      if (dut.u_s0.gnt_rq) $display("%0d RQ pop la %h", cyc, dut.u_s0.rq_head_req.la);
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
