// -----------------------------------------------------------------------------------------------
// tb_axl_bank_mnt -- unit test of the bank's maintenance operations.
// Function : drives maintenance operations on the bank's mnt link as the engine does and checks,
//            against the Bank pipeline chapter (Maintenance operations) and the line model:
//            CLEAN BY_SET writes every dirty line of the set to memory and leaves it valid and
//            clean (a second CLEAN writes nothing back), INVAL BY_LINE discards the dirty data
//            (a read then returns memory's line), CLEAN_INV BY_TAGS writes back and drops only
//            the lines whose tag is in the range, CLEAN_INV BY_PART only the partition's lines,
//            BY_WAY INVAL with zero writes zero words (read through the scratchpad window);
//            then random reads and writes with CLEAN and CLEAN_INV operations beside them, and
//            a final CLEAN_INV of every set after which memory holds every line of the model.
//            Every operation must be acknowledged by one mnt_done pulse, and at each pulse the
//            write-backs it caused hold tracker entries (checked: memory matches after B).
// Preset: Gateway, or Controller / Midpoint with +define+AXL_CONTROLLER / +define+AXL_MIDPOINT.
// Prints one TEST PASSED / TEST FAILED line; a watchdog fails a hang.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps

module tb_axl_bank_mnt;
  import axl_pkg::*;

  `include "axl_bank_tb_harness.svh"

  localparam int unsigned Ways = Cfg.num_ways;
  localparam int unsigned Sets = Cfg.sets_per_bank;
  localparam int unsigned TagBits = axl_tag_bits(Cfg);
  localparam longint Watchdog = 400000;
  localparam int Settle = 30;

  int fill_latency = 20;

  function automatic int mem_fill_delay();
    return fill_latency;
  endfunction

  function automatic int mem_b_delay();
    return 5;
  endfunction

  assign mem_rd_ready = 1'b1;
  assign mem_wr_ready = (wb_beat < 0);
  assign rdata_ready = 1'b1;
  assign wack_ready = 1'b1;
  assign pf_req_valid = 1'b0;
  assign pf_req = '0;

  function automatic void check(bit ok, string msg);
    if (!ok) begin
      errors++;
      $display("ERROR %0d: %s", cyc, msg);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Responses, write-back count, done pulses
  // ---------------------------------------------------------------------------------------------
  logic [AXL_LINE_W-1:0] rd_line[32];
  axl_resp_e             rd_resp[32];
  bit [1:0]              rd_got[32];
  bit                    ack_got[16];
  int rd_slot_next = 0;
  int wtrk_next = 0;
  int n_wb = 0;
  int n_done = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rdata_valid) begin
        rd_line[rdata.rob_slot][AXL_HALF_W*rdata.half+:AXL_HALF_W] = rdata.data;
        rd_resp[rdata.rob_slot] = rdata.resp;
        rd_got[rdata.rob_slot][rdata.half] = 1'b1;
      end
      if (wack_valid) ack_got[wack.wtrk] = 1'b1;
      if (mem_wr_valid && mem_wr_ready) n_wb++;
      if (mnt_done) n_done++;
    end
  end

  function automatic axl_req_t make_req(axl_req_op_e op, logic [AXL_LA_W-1:0] la, int slot,
                                        int wtrk, int part);
    axl_req_t r;
    r = '0;
    r.op = op;
    r.la = la;
    r.rob_slot = AXL_ROB_IDX_W'(slot);
    r.wtrk = AXL_WTRK_IDX_W'(wtrk);
    r.alloc = 1'b1;
    r.part = AXL_PART_W'(part);
    return r;
  endfunction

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

  task automatic read_check(logic [AXL_LA_W-1:0] la, string what);
    int s;
    int n;
    logic [AXL_LINE_W-1:0] exp;
    exp = model_get(la);
    s = new_slot();
    push(make_req(AXL_OP_READ, la, s, 0, 0), '0);
    n = 0;
    while (rd_got[s] != 2'b11 && n < 5000) begin
      @(negedge clk);
      n++;
    end
    check(rd_got[s] == 2'b11, $sformatf("%s: read of %h not answered", what, la));
    check(rd_resp[s] == AXL_RESP_OKAY, $sformatf("%s: read response %0d", what, rd_resp[s]));
    check(rd_line[s] == exp, $sformatf(
          "%s: read data of %h\n got %h\n exp %h", what, la, rd_line[s], exp));
  endtask

  // A write, acknowledged; the model takes it at issue.
  task automatic write_line(logic [AXL_LA_W-1:0] la, logic [AXL_LINE_BYTES-1:0] mask, int part);
    int t;
    int n;
    axl_wline_t wl;
    logic [AXL_LINE_W-1:0] l;
    for (int w = 0; w < 16; w++) wl.data[32*w+:32] = $urandom;
    wl.mask = mask;
    l = model_get(la);
    for (int b = 0; b < int'(AXL_LINE_BYTES); b++) if (mask[b]) l[8*b+:8] = wl.data[8*b+:8];
    model[la] = l;
    t = new_wtrk();
    push(make_req(AXL_OP_WRITE, la, 0, t, part), wl);
    n = 0;
    while (!ack_got[t] && n < 5000) begin
      @(negedge clk);
      n++;
    end
    check(ack_got[t], $sformatf("write of %h not acknowledged", la));
  endtask

  // One maintenance operation on the link, held until taken.
  task automatic mnt_issue(axl_mnt_op_t op);
    mnt_op = op;
    mnt_valid = 1'b1;
    do @(posedge clk); while (!mnt_ready);
    @(negedge clk);
    mnt_valid = 1'b0;
  endtask

  // Wait for every issued operation's done pulse, then for every tracker entry to be freed.
  task automatic mnt_wait(int issued, string what);
    int n;
    n = 0;
    while (n_done < issued && n < 50000) begin
      @(negedge clk);
      n++;
    end
    check(n_done == issued, $sformatf("%s: %0d done pulses for %0d operations", what, n_done, issued
          ));
    n = 0;
    while (wb_trk_valid != '0 && n < 50000) begin
      @(negedge clk);
      n++;
    end
    check(wb_trk_valid == '0, $sformatf("%s: tracker entries not freed", what));
  endtask

  function automatic axl_mnt_op_t mk_op(axl_mnt_kind_e kind, axl_mnt_sel_e sel, int set);
    axl_mnt_op_t op;
    op = '0;
    op.kind = kind;
    op.sel = sel;
    op.set = AXL_SET_IDX_W'(set);
    return op;
  endfunction

  function automatic void check_mem(logic [AXL_LA_W-1:0] la, string what);
    check(mem_get(la) == model_get(la), $sformatf(
          "%s: memory of %h\n got %h\n exp %h", what, la, mem_get(la), model_get(la)));
  endfunction

  // Lines of one set: tag t of set s
  logic [AXL_LA_W-1:0] lines[$];

  // ---------------------------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------------------------
  initial begin
    int issued;
    int wb0;
    axl_mnt_op_t op;
    logic [AXL_LA_W-1:0] la;
    $display("tb_axl_bank_mnt: preset %s, bank %0d", Preset, BankIdx);
    void'($urandom(11));
    harness_init(1);
    harness_reset();
    @(negedge clk);
    issued = 0;

    // 1. CLEAN BY_SET: every dirty line of the set reaches memory, stays valid and clean
    for (int w = 0; w < int'(Ways); w++) begin
      la = make_la(3, 16 + w);
      lines.push_back(la);
      write_line(la, (w % 2) ? '1 : 64'h0000_FFFF_0000_FF0F, 0);
    end
    repeat (Settle) @(negedge clk);
    wb0 = n_wb;
    mnt_issue(mk_op(AXL_MNT_CLEAN, AXL_MNT_BY_SET, 3));
    issued++;
    mnt_wait(issued, "clean set");
    check(n_wb - wb0 == int'(Ways), $sformatf(
          "clean set: %0d write-backs, expected %0d", n_wb - wb0, Ways));
    foreach (lines[i]) check_mem(lines[i], "clean set");
    wb0 = n_wb;
    mnt_issue(mk_op(AXL_MNT_CLEAN, AXL_MNT_BY_SET, 3));
    issued++;
    mnt_wait(issued, "clean set again");
    check(n_wb == wb0, "clean set again: a clean line was written back");
    foreach (lines[i]) read_check(lines[i], "after clean");
    check(n_wb == wb0, "after clean: reads of cleaned lines missed and evicted");

    // 2. INVAL BY_LINE of a dirty line: the data is discarded, a read returns memory's line
    la = lines[1];
    write_line(la, '1, 0);
    repeat (Settle) @(negedge clk);
    op = mk_op(AXL_MNT_INVAL, AXL_MNT_BY_LINE, 0);
    op.la = la;
    mnt_issue(op);
    issued++;
    mnt_wait(issued, "inval line");
    check(n_wb == wb0, "inval line: dirty data written back");
    model[la] = mem_get(la);
    read_check(la, "after inval line");

    // 3. CLEAN_INV BY_TAGS: only lines whose tag is within the range
    lines.delete();
    for (int w = 0; w < int'(Ways); w++) begin
      la = make_la(5, 40 + w);
      lines.push_back(la);
      write_line(la, '1, 0);
    end
    repeat (Settle) @(negedge clk);
    wb0 = n_wb;
    op = mk_op(AXL_MNT_CLEAN_INV, AXL_MNT_BY_TAGS, 5);
    op.tag_lo = AXL_MAX_TAG_W'(41);
    op.tag_hi = AXL_MAX_TAG_W'(42);
    mnt_issue(op);
    issued++;
    mnt_wait(issued, "clean-inv tags");
    check(n_wb - wb0 == 2, $sformatf("clean-inv tags: %0d write-backs, expected 2", n_wb - wb0));
    check_mem(lines[1], "clean-inv tags");
    check_mem(lines[2], "clean-inv tags");
    // an empty range does nothing
    wb0 = n_wb;
    op.tag_lo = '1;
    op.tag_hi = '0;
    mnt_issue(op);
    issued++;
    mnt_wait(issued, "empty tags");
    check(n_wb == wb0, "empty tag range wrote back");
    foreach (lines[i]) read_check(lines[i], "after clean-inv tags");

    // 4. CLEAN_INV BY_PART: partition 1 lines only
    lines.delete();
    for (int w = 0; w < int'(Ways); w++) begin
      la = make_la(7, 60 + w);
      lines.push_back(la);
      write_line(la, '1, w % 2);
    end
    repeat (Settle) @(negedge clk);
    wb0 = n_wb;
    op = mk_op(AXL_MNT_CLEAN_INV, AXL_MNT_BY_PART, 7);
    op.part = AXL_PART_W'(1);
    mnt_issue(op);
    issued++;
    mnt_wait(issued, "clean-inv part");
    check(n_wb - wb0 == int'(Ways / 2), $sformatf(
          "clean-inv part: %0d write-backs, expected %0d", n_wb - wb0, Ways / 2));
    for (int w = 1; w < int'(Ways); w += 2) check_mem(lines[w], "clean-inv part");
    for (int w = 0; w < int'(Ways); w += 2) begin
      check(mem_get(lines[w]) != model_get(lines[w]), "clean-inv part: other partition cleaned");
    end
    foreach (lines[i]) read_check(lines[i], "after clean-inv part");

    // 5. zero of the top way of set 9, read through the scratchpad window
    la = make_la(9, 80);
    write_line(la, '1, 0);
    repeat (Settle) @(negedge clk);
    op = mk_op(AXL_MNT_CLEAN_INV, AXL_MNT_BY_SET, 9);
    mnt_issue(op);
    issued++;
    mnt_wait(issued, "clean-inv set 9");
    check_mem(la, "clean-inv set 9");
    op = mk_op(AXL_MNT_INVAL, AXL_MNT_BY_WAY, 9);
    op.way = AXL_WAY_IDX_W'(Ways - 1);
    op.zero = 1'b1;
    mnt_issue(op);
    issued++;
    mnt_wait(issued, "zero way");
    @(negedge clk);
    cfg.sp_ways = AXL_WAY_CNT_W'(1);
    cfg.sp_alloc_off = AXL_WAY_CNT_W'(1);
    begin
      axl_req_t r;
      int s;
      int n;
      s = new_slot();
      r = make_req(AXL_OP_READ, make_la(9, 0), s, 0, 0);
      r.scratch = 1'b1;
      r.sp_way = AXL_WAY_IDX_W'(Ways - 1);
      push(r, '0);
      n = 0;
      while (rd_got[s] != 2'b11 && n < 2000) begin
        @(negedge clk);
        n++;
      end
      check(rd_got[s] == 2'b11 && rd_resp[s] == AXL_RESP_OKAY && rd_line[s] == '0,
            "zero way: scratchpad read is not zero with OKAY");
    end
    repeat (Settle) @(negedge clk);
    cfg.sp_ways = '0;
    cfg.sp_alloc_off = '0;
    @(negedge clk);
    // the way's tag is invalid: the line is refilled from memory
    read_check(la, "after zero");

    // 6. random traffic with CLEAN and CLEAN_INV beside it, then everything written back
    begin
      logic [AXL_LA_W-1:0] pool[$];
      int n_ops;
      for (int i = 0; i < 6 * int'(Ways); i++) pool.push_back(make_la(i % 4 + 20, 100 + i));
      fork
        begin
          for (int i = 0; i < 600; i++) begin
            la = pool[$urandom_range(pool.size()-1)];
            if ($urandom_range(1))
              write_line(la, ($urandom_range(1)) ? '1 : 64'(8'hFF) << 8 * $urandom_range(7), 0);
            else read_check(la, "random");
          end
        end
        begin
          n_ops = 0;
          for (int i = 0; i < 120; i++) begin
            axl_mnt_op_t o;
            o = mk_op($urandom_range(1) ? AXL_MNT_CLEAN : AXL_MNT_CLEAN_INV,
                      $urandom_range(1) ? AXL_MNT_BY_SET : AXL_MNT_BY_LINE, 20 + $urandom_range(3));
            o.la = pool[$urandom_range(pool.size() - 1)];
            mnt_issue(o);
            n_ops++;
            repeat ($urandom_range(20)) @(negedge clk);
          end
          issued += n_ops;
        end
      join
      mnt_wait(issued, "random");
      for (int s = 20; s < 24; s++) begin
        mnt_issue(mk_op(AXL_MNT_CLEAN_INV, AXL_MNT_BY_SET, s));
        issued++;
      end
      mnt_wait(issued, "final clean-inv");
      foreach (pool[i]) check_mem(pool[i], "final clean-inv");
    end

    repeat (Settle) @(negedge clk);
    check(n_done == issued, $sformatf("%0d done pulses for %0d operations", n_done, issued));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    $display("ERROR: watchdog at cycle %0d", cyc);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
