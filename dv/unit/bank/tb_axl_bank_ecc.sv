// -----------------------------------------------------------------------------------------------
// tb_axl_bank_ecc -- directed unit test of the bank's error injection and ECC paths.
// Function : arms the configuration's injection fields as the register block does (a field
//            returns to 0 some cycles after the bank's done pulse) and checks, against the
//            specification: no injection by the initialization walk or for another bank, one
//            injection per arming, into the lowest written way (valid, dirty bits) or column;
//            a correctable data error corrected in the response, reported DATA_CE with its
//            word and corrected in place (a second read reports nothing); a correctable tag
//            error corrected and the access replayed (TAG_CE); an uncorrectable data error
//            answered SLVERR (DATA_UE) until the whole line is rewritten, also after a partial
//            write of the bad word (the word stays poisoned); an uncorrectable tag
//            error answered SLVERR (TAG_UE) with the way invalidated; a read hit with a
//            correctable word followed at once by a whole-word write of that word; and an
//            uncorrectable word in a clean line met by a read or an AtomicLoad: the line is
//            fetched again, the access answers OKAY with correct data, DATA_UE is reported once;
//            tag errors logged with the way of their entry (allocation confined to one way).
// Preset: Gateway, or Controller / Midpoint with +define+AXL_CONTROLLER / +define+AXL_MIDPOINT.
// Prints one TEST PASSED / TEST FAILED line; a watchdog fails a hang.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps

module tb_axl_bank_ecc;
  import axl_pkg::*;

  `include "axl_bank_tb_harness.svh"

  // another bank index (absent on Controller)
  localparam int unsigned OtherBank = BankIdx ^ 1;
  localparam int FillLatency = 20;
  localparam int Settle = 30;  // cycles after a response before the error events are checked
  localparam longint Watchdog = 100000;

  // Memory timing of the harness: fixed refill latency and B delay; ready but while a write-back
  // is being read
  function automatic int mem_fill_delay();
    return FillLatency;
  endfunction

  function automatic int mem_b_delay();
    return 3;
  endfunction

  assign mem_rd_ready = 1'b1;
  assign mem_wr_ready = (wb_beat < 0);

  // one requester port, no response back-pressure, no prefetch requests
  assign rdata_ready = 1'b1;
  assign wack_ready = 1'b1;
  assign pf_req_valid = 1'b0;
  assign pf_req = '0;

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  function automatic void check(bit ok, string msg);
    if (!ok) begin
      errors++;
      $display("ERROR %0d: %s", cyc, msg);
    end
  endfunction

  function automatic int unsigned set_of(logic [AXL_LA_W-1:0] la);
    return int'((la >> BankBits) & ((AXL_LA_W'(1) << SetBits) - 1));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Error events, injection done pulses, and the register block's clear of an armed field
  // ---------------------------------------------------------------------------------------------
  axl_err_evt_t evq[$];
  int tag_done_n = 0;
  int data_done_n = 0;
  int clear_delay = 3;  // cycles from a done pulse to the field reading 0 (register block)
  int tag_clear_cnt = 0;
  int data_clear_cnt = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < AXL_ERR_SRCS; e++) if (err_valid[e]) evq.push_back(err[e]);
      if (inj_tag_done) begin
        tag_done_n++;
        tag_clear_cnt = clear_delay;
      end
      if (inj_data_done) begin
        data_done_n++;
        data_clear_cnt = clear_delay;
      end
    end
  end

  // The field is changed away from the clock edge, as the register block's flop would.
  always @(negedge clk) begin
    if (tag_clear_cnt > 0) begin
      tag_clear_cnt--;
      if (tag_clear_cnt == 0) cfg.inj_tag_bits = 2'd0;
    end
    if (data_clear_cnt > 0) begin
      data_clear_cnt--;
      if (data_clear_cnt == 0) cfg.inj_data_bits = 2'd0;
    end
  end

  // Pop one expected event and compare it (word < 0: any word).
  task automatic expect_event(axl_err_kind_e kind, logic [AXL_LA_W-1:0] la, int word, string what);
    axl_err_evt_t e;
    if (evq.size() == 0) begin
      check(0, $sformatf("%s: no error event, expected kind %0d", what, kind));
      return;
    end
    e = evq.pop_front();
    $display("  %s: event kind %0d bank %0d set %0d way %0d word %0d la %h syndrome %h", what,
             e.kind, e.bank, e.set, e.way, e.word, e.la, e.syndrome);
    check(e.kind == kind, $sformatf("%s: event kind %0d, expected %0d", what, e.kind, kind));
    check(e.la == la, $sformatf("%s: event line %h, expected %h", what, e.la, la));
    check(int'(e.bank) == int'(BankIdx), $sformatf("%s: event bank %0d", what, e.bank));
    check(int'(e.set) == int'(set_of(la)), $sformatf("%s: event set %0d", what, e.set));
    check(e.syndrome != '0, $sformatf("%s: zero syndrome", what));
    if (word >= 0) begin
      check(int'(e.word) == word, $sformatf("%s: event word %0d, expected %0d", what, e.word, word
            ));
    end
  endtask

  task automatic expect_no_event(string what);
    while (evq.size() > 0) begin
      axl_err_evt_t e;
      e = evq.pop_front();
      check(0, $sformatf(
            "%s: unexpected error event kind %0d la %h word %0d", what, e.kind, e.la, e.word));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Requests and responses (one requester port, no response back-pressure)
  // ---------------------------------------------------------------------------------------------
  logic [AXL_LINE_W-1:0] rd_line[32];
  axl_resp_e             rd_resp[32];
  bit [1:0]              rd_got[32];
  bit                    ack_got[16];
  axl_resp_e             ack_resp[16];
  int rd_slot_next = 0;
  int wtrk_next = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rdata_valid) begin
        rd_line[rdata.rob_slot][AXL_HALF_W*rdata.half+:AXL_HALF_W] = rdata.data;
        check(!rd_got[rdata.rob_slot][rdata.half], "half delivered twice");
        if (rd_got[rdata.rob_slot] != 2'b00) begin
          check(rd_resp[rdata.rob_slot] == rdata.resp, "halves with different responses");
        end
        rd_resp[rdata.rob_slot] = rdata.resp;
        rd_got[rdata.rob_slot][rdata.half] = 1'b1;
      end
      if (wack_valid) begin
        ack_got[wack.wtrk]  = 1'b1;
        ack_resp[wack.wtrk] = wack.resp;
      end
    end
  end

  function automatic axl_req_t make_req(axl_req_op_e op, logic [AXL_LA_W-1:0] la, int slot,
                                        int wtrk);
    axl_req_t r;
    r = '0;
    r.op = op;
    r.la = la;
    r.rob_slot = AXL_ROB_IDX_W'(slot);
    r.wtrk = AXL_WTRK_IDX_W'(wtrk);
    r.alloc = 1'b1;
    return r;
  endfunction

  // Drive one request for one cycle from the falling edge (credits permitting).
  task automatic push(axl_req_t r, axl_wline_t wl);
    while (credits == 0 || !land_ok(r.op)) @(negedge clk);
    credits--;
    req = r;
    req_wline = wl;
    req_valid = 1'b1;
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  function automatic int new_slot();
    int s;
    s = rd_slot_next;
    rd_slot_next = (rd_slot_next + 1) % 32;
    rd_got[s] = 2'b00;
    return s;
  endfunction

  function automatic int new_wtrk();
    int t;
    t = wtrk_next;
    wtrk_next = (wtrk_next + 1) % 16;
    ack_got[t] = 1'b0;
    return t;
  endfunction

  task automatic wait_read(int s, string what);
    int n;
    n = 0;
    while (rd_got[s] != 2'b11 && n < 2000) begin
      @(negedge clk);
      n++;
    end
    check(rd_got[s] == 2'b11, $sformatf("%s: read not answered", what));
  endtask

  task automatic wait_ack(int t, string what);
    int n;
    n = 0;
    while (!ack_got[t] && n < 2000) begin
      @(negedge clk);
      n++;
    end
    check(ack_got[t], $sformatf("%s: write not acknowledged", what));
  endtask

  // Read a line; check data (when the response is OKAY) and the response code.
  task automatic read_check(logic [AXL_LA_W-1:0] la, axl_resp_e exp_resp, string what);
    int s;
    logic [AXL_LINE_W-1:0] exp;
    exp = model_get(la);
    s = new_slot();
    push(make_req(AXL_OP_READ, la, s, 0), '0);
    wait_read(s, what);
    check(rd_resp[s] == exp_resp, $sformatf(
          "%s: read response %0d, expected %0d", what, rd_resp[s], exp_resp));
    if (exp_resp == AXL_RESP_OKAY) begin
      check(rd_line[s] == exp, $sformatf("%s: read data\n got %h\n exp %h", what, rd_line[s], exp));
    end
    repeat (Settle) @(negedge clk);
  endtask

  function automatic axl_wline_t make_wline(logic [AXL_LINE_BYTES-1:0] mask);
    axl_wline_t wl;
    for (int w = 0; w < 16; w++) wl.data[32*w+:32] = $urandom;
    wl.mask = mask;
    return wl;
  endfunction

  function automatic void model_write(logic [AXL_LA_W-1:0] la, axl_wline_t wl);
    logic [AXL_LINE_W-1:0] l;
    l = model_get(la);
    for (int b = 0; b < int'(AXL_LINE_BYTES); b++) if (wl.mask[b]) l[8*b+:8] = wl.data[8*b+:8];
    model[la] = l;
  endfunction

  task automatic write_check(logic [AXL_LA_W-1:0] la, logic [AXL_LINE_BYTES-1:0] mask, string what);
    int t;
    axl_wline_t wl;
    wl = make_wline(mask);
    model_write(la, wl);
    t = new_wtrk();
    push(make_req(AXL_OP_WRITE, la, 0, t), wl);
    wait_ack(t, what);
    check(ack_resp[t] == AXL_RESP_OKAY, $sformatf("%s: write response %0d", what, ack_resp[t]));
    repeat (Settle) @(negedge clk);
  endtask

  function automatic logic [AXL_LINE_BYTES-1:0] word_mask(int w);
    return AXL_LINE_BYTES'(8'hFF) << (8 * w);
  endfunction

  task automatic arm(int tag_bits, int data_bits, int bank);
    @(negedge clk);
    cfg.inj_tag_bits  = 2'(tag_bits);
    cfg.inj_data_bits = 2'(data_bits);
    cfg.inj_bank      = AXL_BANK_IDX_W'(bank);
  endtask

  task automatic expect_done(int tag_n, int data_n, string what);
    check(tag_done_n == tag_n, $sformatf(
          "%s: %0d tag injections, expected %0d", what, tag_done_n, tag_n));
    check(data_done_n == data_n, $sformatf(
          "%s: %0d data injections, expected %0d", what, data_done_n, data_n));
  endtask

  // The race of scenario 9: a read hit in S4 (correcting a word) with a write of that whole word
  // in S3 in the same cycle.
  int race_seen = 0;
  always @(posedge clk)
    if (rst_n) begin
      race_seen += int'(dut.s4_valid_q && dut.s4_q.read_hit
                        && (dut.s3_op_q.kind == axl_bank_pkg::AXL_BANK_OP_REQ)
                        && (dut.s3_op_q.req.op == AXL_OP_WRITE)
                        && (dut.s3_op_q.req.la == dut.s4_q.req.la));
    end

  // ---------------------------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------------------------
  initial begin
    logic [AXL_LA_W-1:0] la;
    logic [AXL_LA_W-1:0] lb;
    int s;
    int t;
    int tn;
    int dn;
    axl_wline_t wl;
    $display("tb_axl_bank_ecc: preset %s, bank %0d", Preset, BankIdx);
    void'($urandom(7));
    harness_init(1);
    // 1. armed across reset: the initialization walk does not inject
    cfg.inj_tag_bits = 2'd1;
    cfg.inj_bank = AXL_BANK_IDX_W'(BankIdx);
    harness_reset();
    repeat (20) @(negedge clk);
    expect_done(0, 0, "initialization walk");
    check(cfg.inj_tag_bits == 2'd1, "tag field cleared without a done pulse");
    // the next tag write (a read miss rewriting its victim fill-pending) takes it; the FILL
    // rewrites the whole entry afterwards, so no access ever sees it
    la = make_la(1, 1);
    read_check(la, AXL_RESP_OKAY, "1 read miss after arming");
    expect_done(1, 0, "1 first tag write");
    read_check(la, AXL_RESP_OKAY, "1 read hit");
    expect_no_event("1 entry rewritten by the fill");

    // 2. another bank selected: nothing is injected
    arm(1, 1, OtherBank);
    la = make_la(2, 1);
    write_check(la, '1, "2 whole-line write, other bank armed");
    read_check(la, AXL_RESP_OKAY, "2 read");
    expect_done(1, 0, "2 other bank armed");
    expect_no_event("2 other bank armed");
    arm(0, 0, BankIdx);

    // 3. one data bit in the FILL of a whole-line write: column 0; one injection per arming
    //    although the field stays armed for a while
    clear_delay = 150;
    arm(0, 1, BankIdx);
    la = make_la(3, 1);
    lb = make_la(3, 2);
    write_check(la, '1, "3 whole-line write");
    write_check(lb, '1, "3 second whole-line write while still armed");
    expect_done(1, 1, "3 one injection per arming");
    check(cfg.inj_data_bits == 2'd1, "3 field cleared too early for this check");
    while (cfg.inj_data_bits != 2'd0) @(negedge clk);
    clear_delay = 3;
    read_check(lb, AXL_RESP_OKAY, "3 read of the second line");
    expect_no_event("3 second line");
    read_check(la, AXL_RESP_OKAY, "3 read, corrected");
    expect_event(AXL_ERR_DATA_CE, la, 0, "3 first read");
    expect_no_event("3 first read, one event");
    read_check(la, AXL_RESP_OKAY, "3 second read");
    expect_no_event("3 second read after in-place correction");

    // 4. whole-word write of words 3 and 6: the lowest written column (3) takes the error
    arm(0, 1, BankIdx);
    write_check(la, word_mask(3) | word_mask(6), "4 whole-word write");
    expect_done(1, 2, "4 whole-word write");
    read_check(la, AXL_RESP_OKAY, "4 read, corrected");
    expect_event(AXL_ERR_DATA_CE, la, 3, "4 first read");
    expect_no_event("4 first read, one event");
    read_check(la, AXL_RESP_OKAY, "4 second read");
    expect_no_event("4 second read");

    // 5. partial write of word 5: its merge buffer drain is the data write that takes the error
    arm(0, 1, BankIdx);
    write_check(la, AXL_LINE_BYTES'(8'b0000_0110) << (8 * 5), "5 partial write");
    expect_done(1, 3, "5 merge buffer drain");
    read_check(la, AXL_RESP_OKAY, "5 read, corrected");
    expect_event(AXL_ERR_DATA_CE, la, 5, "5 first read");
    expect_no_event("5 first read, one event");
    read_check(la, AXL_RESP_OKAY, "5 second read");
    expect_no_event("5 second read");

    // 6. two data bits: uncorrectable; reads answer SLVERR until the whole line is rewritten
    arm(0, 2, BankIdx);
    la = make_la(4, 1);
    write_check(la, '1, "6 whole-line write");
    expect_done(1, 4, "6 two bits");
    read_check(la, AXL_RESP_SLVERR, "6 first read");
    expect_event(AXL_ERR_DATA_UE, la, 0, "6 first read");
    expect_no_event("6 first read, one event");
    read_check(la, AXL_RESP_SLVERR, "6 second read");
    expect_no_event("6 second read of the poisoned line");
    evq.delete();
    // a partial write of the uncorrectable word keeps it unreadable; a whole-word write of
    // another word leaves the bad word as it was
    write_check(la, 64'h0000_0000_0000_003C, "6 partial write of the uncorrectable word");
    write_check(la, word_mask(3), "6 whole-word write of another word");
    repeat (40) @(negedge clk);  // the merged word drains into the array
    read_check(la, AXL_RESP_SLVERR, "6 read after the partial write");
    // the line is poisoned: its words are not reported again (bank chapter, ECC handling)
    expect_no_event("6 read after the partial write");
    evq.delete();
    write_check(la, '1, "6 whole-line rewrite");
    read_check(la, AXL_RESP_OKAY, "6 read after the rewrite");
    expect_no_event("6 read after the rewrite");

    // 7. one tag bit in the tag write that marks a clean line dirty: the next access finds a
    //    correctable entry, the entry is corrected and the access replayed
    la = make_la(5, 1);
    read_check(la, AXL_RESP_OKAY, "7 read miss");
    arm(1, 0, BankIdx);
    write_check(la, word_mask(2), "7 whole-word write hit on a clean line");
    expect_done(2, 4, "7 tag write");
    read_check(la, AXL_RESP_OKAY, "7 read, tag corrected");
    expect_event(AXL_ERR_TAG_CE, la, -1, "7 first read");
    expect_no_event("7 first read, one event");
    read_check(la, AXL_RESP_OKAY, "7 second read");
    expect_no_event("7 second read");

    // 8. two tag bits: uncorrectable; the access gets SLVERR and the way is invalidated, so the
    //    dirty word is lost and the next read refills the line from memory
    la = make_la(6, 1);
    read_check(la, AXL_RESP_OKAY, "8 read miss");
    arm(2, 0, BankIdx);
    write_check(la, word_mask(1), "8 whole-word write hit on a clean line");
    expect_done(3, 4, "8 tag write");
    read_check(la, AXL_RESP_SLVERR, "8 read of the uncorrectable entry");
    expect_event(AXL_ERR_TAG_UE, la, -1, "8 first read");
    expect_no_event("8 first read, one event");
    model[la] = mem_get(la);
    read_check(la, AXL_RESP_OKAY, "8 read after invalidation (refill)");
    expect_no_event("8 refill");

    // 9. a read hit that corrects word 0 followed at once by a whole-word write of word 0: the
    //    in-place correction must not bring the old word back over the new one
    la = make_la(7, 1);
    write_check(la, '1, "9 whole-line write");
    arm(0, 1, BankIdx);
    write_check(la, word_mask(0) | word_mask(4), "9 whole-word write, error in word 0");
    expect_done(3, 5, "9 whole-word write");
    s = new_slot();
    t = new_wtrk();
    wl = make_wline(word_mask(0));
    tn = race_seen;
    push(make_req(AXL_OP_READ, la, s, 0), '0);
    push(make_req(AXL_OP_WRITE, la, 0, t), wl);
    wait_read(s, "9 read");
    wait_ack(t, "9 write");
    check(rd_resp[s] == AXL_RESP_OKAY && rd_line[s] == model_get(la), "9 read data or response");
    model_write(la, wl);
    repeat (Settle) @(negedge clk);
    check(race_seen > tn, "9 the read and the write did not meet in S4 and S3");
    expect_event(AXL_ERR_DATA_CE, la, 0, "9 read");
    expect_no_event("9 read, one event");
    read_check(la, AXL_RESP_OKAY, "9 read after the write");
    expect_no_event("9 read after the write");

    // 10. two data bits in the refill of a clean line: a read hit finds the uncorrectable word;
    //     the line is invalidated and fetched again, the read answers OKAY with the memory data,
    //     the error is reported once, and the next read finds the good copy
    la = make_la(8, 1);
    arm(0, 2, BankIdx);
    read_check(la, AXL_RESP_OKAY, "10 read miss (the refill takes the error)");
    expect_done(3, 6, "10 refill");
    expect_no_event("10 read miss, answered from the MSHR");
    read_check(la, AXL_RESP_OKAY, "10 read hit of the clean line with an uncorrectable word");
    expect_event(AXL_ERR_DATA_UE, la, 0, "10 read hit");
    expect_no_event("10 read hit, one event");
    read_check(la, AXL_RESP_OKAY, "10 read of the line fetched again");
    expect_no_event("10 read of the line fetched again");

    // 11. the same with an AtomicLoad-ADD as the first hit: performed on the line fetched again,
    //     OKAY, the original value returned; the error reported once
    la = make_la(9, 1);
    arm(0, 2, BankIdx);
    read_check(la, AXL_RESP_OKAY, "11 read miss (the refill takes the error)");
    expect_done(3, 7, "11 refill");
    expect_no_event("11 read miss, answered from the MSHR");
    begin
      axl_req_t r;
      logic [AXL_LINE_W-1:0] orig;
      s = new_slot();
      t = new_wtrk();
      orig = model_get(la);
      wl = '0;
      wl.data[63:0] = 64'd5;
      wl.mask = AXL_LINE_BYTES'(8'hFF);
      r = make_req(AXL_OP_ATOMIC, la, s, t);
      r.atop = 6'b100000;  // AtomicLoad, little endian, ADD
      r.size = AXL_SIZE_W'(3);
      r.offset = '0;
      push(r, wl);
      wait_read(s, "11 atomic data");
      wait_ack(t, "11 atomic ack");
      check(ack_resp[t] == AXL_RESP_OKAY, $sformatf("11 atomic ack %0d", ack_resp[t]));
      check(rd_resp[s] == AXL_RESP_OKAY, $sformatf("11 atomic data response %0d", rd_resp[s]));
      check(rd_line[s][63:0] == orig[63:0], $sformatf(
            "11 atomic original %h, expected %h", rd_line[s][63:0], orig[63:0]));
      orig[63:0] = orig[63:0] + 64'd5;
      model[la] = orig;
      repeat (Settle) @(negedge clk);
    end
    expect_event(AXL_ERR_DATA_UE, la, 0, "11 atomic");
    expect_no_event("11 atomic, one event");
    read_check(la, AXL_RESP_OKAY, "11 read after the atomic");
    expect_no_event("11 read after the atomic");

    // 12. the logged way of tag errors: partition 0 may allocate in one way only (its way
    //     mask), so the line's entry is in that way; a correctable entry in way ways - 2 and an
    //     uncorrectable one in the top way, with no other entry of the set in error, must be
    //     logged with that way (ERR_LOC way: the way of the tag entry in error)
    for (int k = 0; k < 2; k++) begin
      int unsigned w;
      axl_err_evt_t e;
      w = Cfg.num_ways - 1 - k;
      cfg.part_way_mask[0] = AXL_MAX_WAYS'(1) << w;
      la = make_la(10 + k, 1);
      read_check(la, AXL_RESP_OKAY, $sformatf("12 read miss into way %0d", w));
      cfg.part_way_mask[0] = '1;
      arm((k == 0) ? 2 : 1, 0, BankIdx);
      write_check(la, word_mask(1), $sformatf("12 whole-word write hit in way %0d", w));
      expect_done(4 + k, 7, "12 tag write");
      if (k == 0) read_check(la, AXL_RESP_SLVERR, "12 read of the uncorrectable entry");
      else read_check(la, AXL_RESP_OKAY, "12 read of the correctable entry");
      if (evq.size() > 0) begin
        e = evq[0];
        check(int'(e.way) == int'(w), $sformatf(
              "12 %s tag error logged in way %0d, expected %0d",
              (k == 0) ? "uncorrectable" : "correctable",
              e.way,
              w
              ));
      end
      expect_event((k == 0) ? AXL_ERR_TAG_UE : AXL_ERR_TAG_CE, la, -1, "12 tag error");
      expect_no_event("12 tag error, one event");
      if (k == 0) model[la] = mem_get(la);
      read_check(la, AXL_RESP_OKAY, "12 read after the tag error");
      expect_no_event("12 read after the tag error");
    end

    dn = poisoned_wb;
    check(dn == 0, "poisoned write-back");
    expect_done(5, 7, "end");
    $display("tag injections %0d, data injections %0d", tag_done_n, data_done_n);
    if (errors == 0) $display("TEST PASSED tb_axl_bank_ecc (%s)", Preset);
    else $display("TEST FAILED tb_axl_bank_ecc (%s): %0d errors", Preset, errors);
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    $display("TEST FAILED tb_axl_bank_ecc (%s): watchdog", Preset);
    $finish;
  end

endmodule
