// -----------------------------------------------------------------------------------------------
// tb_axl_list_pf_window -- self-checking unit test of the list prefetcher's match window against
// axl_lpf_win_model, written from the List prefetcher chapter (Replay; Match window module).
// Function : drives axl_list_pf_window as its context would: start with a position, run, list
//            length and depth; the filtered events of each cycle (one per bank); a list reader
//            that takes line requests after a random delay and returns the two half lines of
//            each line after a random latency, in either order, from a list memory; a prefetch
//            sink with random ready. Every cycle the outputs are compared with the model: the
//            matches of the events, the head, the counter pulses of the cycle before, the
//            prefetch shown (valid and line), a line request only where the model allows it and
//            for the line it names (and one within a few cycles where it does), and end_o at the
//            model's end (at most one cycle later). Directed: exact replay, insertions,
//            deletions (skips), a list end by marker and by length, events of a filter that
//            rejected them (valid low, addresses of the window), several events in one cycle,
//            pause (run low), a start at a position inside a line. Random: fixed-seed scenarios
//            mixing all of these with random depth, length and back-pressure. Gateway (four
//            events a cycle), or +define+AXL_CONTROLLER / AXL_MIDPOINT (one, two).
// Latency  : not applicable (testbench); a cycle watchdog ends a hang with TEST FAILED.
// -----------------------------------------------------------------------------------------------
`include "axl_lpf_win_model.sv"

module tb_axl_list_pf_window;
  import axl_pkg::*;

`ifdef AXL_CONTROLLER
  localparam axl_cfg_t Cfg = AXL_CFG_CONTROLLER;
  localparam string Preset = "controller";
`elsif AXL_MIDPOINT
  localparam axl_cfg_t Cfg = AXL_CFG_MIDPOINT;
  localparam string Preset = "midpoint";
`else
  localparam axl_cfg_t Cfg = AXL_CFG_GATEWAY;
  localparam string Preset = "gateway";
`endif

  localparam int NE = int'(Cfg.num_banks);  // events per cycle
  // Widths of the chapter (Match window module)
  localparam int PosW = 19;
  localparam int LenW = 16;
  localparam int DepthW = 4;
  localparam int CntW = $clog2(NE + 1);
  localparam longint Watchdog = 400000;
  localparam int LineLive = 6;  // cycles a line request may lag the model's permission
  localparam int MaxList = 1024;  // entries of the list memory

  // ---------------------------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  always #4 clk = ~clk;  // period 8: inputs at the falling edge, compare 2 later
  always @(posedge clk) cyc <= cyc + 1;

  logic                           start;
  logic [PosW-1:0]                start_pos;
  logic                           run;
  logic [LenW-1:0]                len;
  logic [DepthW-1:0]              depth;
  logic [NE-1:0]                  evt_valid;
  logic [NE-1:0][AXL_LA_W-1:0]    evt_la;
  logic [NE-1:0]                  evt_match;
  logic                           line_req;
  logic [LenW-1:0]                line_req_idx;
  logic                           line_take;
  logic                           fill_valid;
  logic                           fill_ring_half;
  logic                           fill_line_half;
  logic [AXL_HALF_W-1:0]          fill_data;
  logic                           pf_valid;
  logic [AXL_LA_W-1:0]            pf_la;
  logic                           pf_ready;
  logic [PosW-1:0]                head;
  logic                           end_w;
  logic [CntW-1:0]                match_cnt;
  logic [CntW-1:0]                nomatch_cnt;
  logic [3:0]                     skip_cnt;

  axl_list_pf_window #(
    .NumEvt(NE)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .start_i         (start),
    .start_pos_i     (start_pos),
    .run_i           (run),
    .len_i           (len),
    .depth_i         (depth),
    .evt_valid_i     (evt_valid),
    .evt_la_i        (evt_la),
    .evt_match_o     (evt_match),
    .line_req_o      (line_req),
    .line_req_idx_o  (line_req_idx),
    .line_req_take_i (line_take),
    .fill_valid_i    (fill_valid),
    .fill_ring_half_i(fill_ring_half),
    .fill_line_half_i(fill_line_half),
    .fill_data_i     (fill_data),
    .pf_valid_o      (pf_valid),
    .pf_la_o         (pf_la),
    .pf_ready_i      (pf_ready),
    .head_o          (head),
    .end_o           (end_w),
    .match_cnt_o     (match_cnt),
    .nomatch_cnt_o   (nomatch_cnt),
    .skip_cnt_o      (skip_cnt)
  );

  // ---------------------------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------------------------
  int errors = 0;
  string section = "reset";

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("[%0d] ERROR (%s): %s", cyc, section, msg);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // List memory, reader and scenario knobs
  // ---------------------------------------------------------------------------------------------
  axl_lpf_win_model #(NE) m;
  bit [63:0] lst[MaxList];
  int        list_n;          // entries with V set before the marker (or the whole list)
  // reader: taken line requests waiting for their data
  int        rd_line[$];
  int        rd_due[$];
  bit [1:0]  rd_sent[$];
  int        take_pct = 60;
  int        fill_lat_max = 12;
  int        ready_pct = 100;
  // events
  int        evt_pct = 40;
  int        ins_pct = 0;      // random address (an insertion)
  int        skip_pct = 0;     // the entry after the next one (the next one deleted)
  int        dup_pct = 0;      // an entry behind the head
  int        far_pct = 0;      // an entry past the window
  int        filt_pct = 0;     // a list address with valid low (the filter rejected it)
  int        multi_pct = 0;    // the next events go out in the same cycle
  int        run_off_pct = 0;  // cycles with run low
  int        evt_cur;          // next list index the events follow
  int        line_wait;        // cycles the model has allowed a request and none came
  bit        end_prev;
  int        n_line_req;
  int        n_fill;
  int        n_filtered;
  int        n_pf_hs;
  int        n_end;

  function automatic bit [33:0] rand_la();
    return {2'b01, 32'($urandom)};  // never a list address (list addresses have bit 33 low)
  endfunction

  // A list of n valid entries; marker: an all-zero entry after them, else the list fills len
  function automatic void make_list(int n, bit marker);
    // distinct addresses: the index in the low bits
    for (int i = 0; i < MaxList; i++) lst[i] = {1'b1, 29'd0, 2'b00, 22'($urandom), 10'(i)};
    if (marker) lst[n] = {1'b0, 29'd0, 2'b00, 32'($urandom)};
    list_n = n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One cycle: drive at the falling edge, compare before the rising edge, step the model
  // ---------------------------------------------------------------------------------------------
  bit        d_ev_valid[NE];
  bit [33:0] d_ev_la[NE];

  task automatic cycle(bit do_start, int spos, bit r, int l, int d, bit gen_events);
    bit        fv;
    bit        frh;
    bit        flh;
    bit [255:0] fd;
    int        sel;
    int        nev;
    int        k;
    @(negedge clk);
    // events
    nev = 0;
    for (int x = 0; x < NE; x++) begin
      d_ev_valid[x] = 1'b0;
      d_ev_la[x] = rand_la();
    end
    if (gen_events && $urandom_range(99, 0) < evt_pct) begin
      nev = ($urandom_range(99, 0) < multi_pct) ? $urandom_range(NE, 1) : 1;
      for (int x = 0; x < nev; x++) begin
        k = $urandom_range(NE - 1, 0);
        sel = $urandom_range(99, 0);
        d_ev_valid[k] = 1'b1;
        if (sel < ins_pct) begin
          d_ev_la[k] = rand_la();
        end else if (sel < ins_pct + dup_pct && evt_cur > 0) begin
          d_ev_la[k] = lst[$urandom_range(evt_cur-1, (evt_cur>12)?evt_cur-12 : 0)][33:0];
        end else if (sel < ins_pct + dup_pct + far_pct) begin
          d_ev_la[k] = lst[(evt_cur+$urandom_range(14, 8))%MaxList][33:0];
        end else if (sel < ins_pct + dup_pct + far_pct + filt_pct) begin
          d_ev_valid[k] = 1'b0;
          d_ev_la[k] = lst[evt_cur % MaxList][33:0];
          n_filtered++;
        end else begin
          // the next entry (or the one after it: a deletion), once the model has it loaded, so
          // that an exact replay matches every entry
          sel = evt_cur + (($urandom_range(99, 0) < skip_pct) ? 1 : 0);
          if (sel < m.end_idx(l) && !m.loaded(sel)) begin
            d_ev_valid[k] = 1'b0;
          end else begin
            d_ev_la[k] = lst[sel%MaxList][33:0];
            evt_cur = sel + 1;
          end
        end
      end
    end
    for (int x = 0; x < NE; x++) begin
      evt_valid[x] = d_ev_valid[x];
      evt_la[x] = d_ev_la[x];
    end
    // reader: fill one due half line
    fv = 1'b0;
    frh = 1'b0;
    flh = 1'b0;
    fd = '0;
    foreach (rd_line[i]) begin
      if (rd_due[i] <= cyc && rd_sent[i] != 2'b11 && $urandom_range(99, 0) < 70) begin
        flh = (rd_sent[i] == 2'b00) ? 1'($urandom_range(1, 0)) : !rd_sent[i][1];
        rd_sent[i][flh] = 1'b1;
        frh = 1'(rd_line[i] % 2);
        for (int x = 0; x < 4; x++) fd[64*x+:64] = lst[(8*rd_line[i]+4*flh+x)%MaxList];
        fv = 1'b1;
        n_fill++;
        break;
      end
    end
    for (int i = rd_line.size() - 1; i >= 0; i--) begin
      if (rd_sent[i] == 2'b11) begin
        rd_line.delete(i);
        rd_due.delete(i);
        rd_sent.delete(i);
      end
    end
    start = do_start;
    start_pos = PosW'(spos);
    run = r;
    len = LenW'(l);
    depth = DepthW'(d);
    fill_valid = fv;
    fill_ring_half = frh;
    fill_line_half = flh;
    fill_data = fd;
    line_take = ($urandom_range(99, 0) < take_pct);
    pf_ready = 1'b0;
    #1;
    // ready is offered only with valid: the window asserts that (a_pf_ready_needs_valid), as
    // its issue path in the unit gates the queue's ready with the valid
    pf_ready = pf_valid && ($urandom_range(99, 0) < ready_pct);
    #1;
    m.eval(r && !do_start, l, d, d_ev_valid, d_ev_la);
    compare(do_start, l);
    // the model's edge, with the handshakes the design made
    if (!do_start && line_req && line_take) begin
      rd_line.push_back(int'(line_req_idx));
      rd_due.push_back(int'(cyc) + $urandom_range(fill_lat_max, 1));
      rd_sent.push_back(2'b00);
      n_line_req++;
    end
    if (!do_start && pf_valid && pf_ready) n_pf_hs++;
    m.step(do_start, spos, r, l, !do_start && line_req && line_take,
           !do_start && pf_valid && pf_ready, !do_start && fv, frh, flh, fd);
    if (do_start) evt_cur = spos;
  endtask

  function automatic void compare(bit do_start, int l);
    bit m_end;
    if (int'(head) != m.head) fail($sformatf("head %0d, model %0d", head, m.head));
    if (int'(match_cnt) != m.c_match || int'(nomatch_cnt) != m.c_nomatch ||
        int'(skip_cnt) != m.c_skip) begin
      fail($sformatf(
           "counter pulses match %0d nomatch %0d skip %0d, model %0d %0d %0d",
           match_cnt,
           nomatch_cnt,
           skip_cnt,
           m.c_match,
           m.c_nomatch,
           m.c_skip
           ));
    end
    if (do_start) return;
    for (int x = 0; x < NE; x++) begin
      if (evt_match[x] != m.o_match[x]) begin
        fail($sformatf(
             "event %0d (line %h, valid %0d): match %0d, model %0d (entry %0d, head %0d)",
             x,
             evt_la[x],
             evt_valid[x],
             evt_match[x],
             m.o_match[x],
             m.o_match_idx[x],
             m.head
             ));
      end
    end
    if (pf_valid != m.o_pf_valid) begin
      fail($sformatf(
           "pf_valid_o %0d, model %0d (pointer %0d, head %0d, depth %0d)",
           pf_valid,
           m.o_pf_valid,
           m.o_pf_idx,
           m.head,
           depth
           ));
    end else if (pf_valid && pf_la != m.o_pf_la) begin
      fail($sformatf("pf_la_o %h, model %h (entry %0d)", pf_la, m.o_pf_la, m.o_pf_idx));
    end
    if (line_req && !m.o_line_ok) begin
      fail($sformatf("line request of line %0d where the model allows none", line_req_idx));
    end else if (line_req && int'(line_req_idx) != m.next_line) begin
      fail($sformatf("line request of line %0d, model %0d", line_req_idx, m.next_line));
    end
    if (m.o_line_ok && !line_req) line_wait++;
    else line_wait = 0;
    if (line_wait > LineLive) begin
      fail($sformatf(
           "no line request for %0d cycles where the model allows line %0d", line_wait, m.next_line
           ));
      line_wait = 0;
    end
    m_end = m.ended(l);
    if (end_w && !m_end && !end_prev) fail($sformatf("end_o at head %0d before the end", head));
    if (!end_w && end_prev) fail($sformatf("end_o low a cycle after the end (head %0d)", head));
    if (end_w && !end_prev) n_end++;
    end_prev = m_end;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------------------------
  // Start at spos and run n cycles (events follow the list from spos); then stop the events
  // and let the reader drain, so that no fill is outstanding at the next start
  task automatic scenario(string what, int spos, int l, int d, int n, int run_pct_off);
    bit r;
    section = what;
    end_prev = 1'b0;
    cycle(1'b1, spos, 1'b0, l, d, 1'b0);
    for (int i = 0; i < n; i++) begin
      r = ($urandom_range(99, 0) >= run_pct_off);
      cycle(1'b0, spos, r, l, d, 1'b1);
    end
    while (rd_line.size() != 0) cycle(1'b0, spos, 1'b0, l, d, 1'b0);
    cycle(1'b0, spos, 1'b0, l, d, 1'b0);
  endtask

  task automatic knobs(int evt, int ins, int skp, int dup, int far, int filt, int multi, int rdy);
    evt_pct = evt;
    ins_pct = ins;
    skip_pct = skp;
    dup_pct = dup;
    far_pct = far;
    filt_pct = filt;
    multi_pct = multi;
    ready_pct = rdy;
  endtask

  initial begin : main
    int unsigned seed;
    int n;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    m = new();
    start = 1'b0;
    start_pos = '0;
    run = 1'b0;
    len = '0;
    depth = '0;
    evt_valid = '0;
    evt_la = '0;
    line_take = 1'b0;
    fill_valid = 1'b0;
    fill_ring_half = 1'b0;
    fill_line_half = 1'b0;
    fill_data = '0;
    pf_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    // Directed
    make_list(100, 1'b1);
    knobs(30, 0, 0, 0, 0, 0, 0, 100);
    scenario("exact replay", 0, 64, 8, 1200, 0);
    if (m.head != 100) fail($sformatf("exact replay: head %0d at the end, expected 100", m.head));
    knobs(30, 20, 0, 0, 0, 0, 0, 100);
    scenario("insertions", 0, 64, 4, 1500, 0);
    knobs(30, 0, 15, 0, 0, 0, 0, 100);
    scenario("deletions", 0, 64, 8, 1200, 0);
    make_list(40, 1'b0);
    knobs(30, 0, 0, 0, 0, 0, 0, 70);
    scenario("list end by length", 0, 5, 8, 600, 0);
    if (m.head != 40) fail($sformatf("length end: head %0d, expected 40", m.head));
    make_list(37, 1'b1);
    knobs(40, 0, 0, 0, 0, 50, 0, 100);
    scenario("filtered events", 0, 64, 8, 800, 0);
    make_list(200, 1'b1);
    knobs(60, 5, 5, 5, 5, 5, 60, 80);
    scenario("several events a cycle", 0, 64, 8, 1500, 0);
    knobs(40, 5, 5, 0, 0, 0, 20, 60);
    scenario("pause", 0, 64, 6, 1500, 30);
    scenario("start inside a line", 45, 64, 3, 1000, 0);
    scenario("depth 0", 0, 64, 0, 600, 0);
    // Random
    for (int s = 0; s < 40; s++) begin
      n = $urandom_range(600, 8);
      make_list(n, $urandom_range(1, 0));
      knobs($urandom_range(80, 10), $urandom_range(20, 0), $urandom_range(20, 0), $urandom_range(
            10, 0), $urandom_range(10, 0), $urandom_range(10, 0), $urandom_range(60, 0),
            $urandom_range(100, 30));
      take_pct = $urandom_range(100, 20);
      fill_lat_max = $urandom_range(40, 1);
      scenario($sformatf("random %0d", s), $urandom_range(n / 2, 0), $urandom_range(80, 1),
               $urandom_range(8, 0), $urandom_range(2500, 300), $urandom_range(20, 0));
    end
    finish();
  end

  task automatic finish();
    section = "end";
    $display("model: %0d matches, %0d unmatched, %0d skipped, %0d multi-match cycles, %0d %s",
             m.s_match, m.s_nomatch, m.s_skip, m.s_multi, n_pf_hs, "prefetches");
    $display("reader: %0d line requests, %0d half fills; %0d filtered events, %0d ends",
             n_line_req, n_fill, n_filtered, n_end);
    if (m.s_match < 1000) fail("fewer than 1000 matches");
    if (m.s_skip < 50) fail("fewer than 50 skipped entries");
    if (m.s_nomatch < 100) fail("fewer than 100 unmatched events");
    if (NE > 1 && m.s_multi < 20) fail("fewer than 20 cycles with several matches");
    if (n_end < 5) fail("fewer than 5 list ends");
    if (n_pf_hs < 1000) fail("fewer than 1000 prefetches");
    if (errors == 0) $display("TEST PASSED tb_axl_list_pf_window (%s)", Preset);
    else $display("TEST FAILED tb_axl_list_pf_window (%s): %0d errors", Preset, errors);
    $finish;
  endtask

  initial begin : watchdog
    #(8 * Watchdog);
    $display("TEST FAILED tb_axl_list_pf_window (%s): watchdog in %s", Preset, section);
    $finish;
  end
endmodule
