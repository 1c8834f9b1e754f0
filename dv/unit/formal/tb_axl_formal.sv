// -----------------------------------------------------------------------------------------------
// tb_axl_formal -- the properties of the formal proofs (make formal), run in Verilator as
//                  concurrent assertions: every harness of dv/formal, built without FORMAL,
//                  under random stimulus that keeps the harness's assumptions.
// Function : instances of axl_rr_arb_fv, axl_wrr_arb_fv (Live 0 and 1), axl_fifo_fv,
//            axl_fifo_ram_fv, axl_credit_cnt_fv, axl_skid_fv and axl_cdc_hs_fv (destination
//            clock slower and faster than the source's), the same properties as the proofs,
//            checked each cycle by the harnesses' concurrent assertions. Stimulus: random
//            requests, QoS, aging limits, pushes, pops, valid and ready, in phases biased
//            towards full and towards empty; weights (and the Live limit) change only in reset;
//            every grant taken with Live; credit takes only while available and gives only for
//            a credit outstanding; pushes only while not full and pops only while not empty
//            (the FIFO cells' own assertions); a reset under traffic every ResetEvery cycles;
//            besides, each crossing's source and destination resets alone, each a short pulse
//            at a random time (asynchronous to both clocks), often during a handshake.
//            The run must reach the corners (full, empty, aged grants, stalls, transfers) a
//            minimum number of times, so that the assertions are not checked vacuously.
// Result   : prints TEST PASSED tb_axl_formal or TEST FAILED tb_axl_formal: reason; a failed
//            assertion stops the simulator (no TEST PASSED line).
// -----------------------------------------------------------------------------------------------
module tb_axl_formal
  import axl_pkg::*;
;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned ResetEvery = 5000;
  localparam int unsigned PhaseLen = 97;
  localparam int unsigned MinCorner = 20;
  localparam int unsigned NumCorner = 17;

  logic clk;
  logic clk_slow;
  logic clk_fast;
  logic rst_n;
  longint unsigned cycle;

  // Stimulus, driven at the falling edge of clk
  logic [3:0] rr_req;
  logic rr_adv;
  logic [2:0] wrr_req;
  logic [2:0] wrr_pend;  // every request and masked waiting requesters
  logic [2:0][AXL_QOS_W-1:0] wrr_qos;
  logic [2:0][AXL_QOS_WEIGHT_W-1:0] wrr_weight;
  logic [AXL_AGING_W-1:0] wrr_limit;
  logic wrr_adv;
  logic [2:0] live_req;
  logic [2:0][AXL_QOS_W-1:0] live_qos;
  logic [2:0][AXL_QOS_WEIGHT_W-1:0] live_weight;
  logic [AXL_AGING_W-1:0] live_limit;
  logic fifo_push_r;
  logic fifo_pop_r;
  logic fram_push_r;
  logic fram_pop_r;
  logic fifo_push;
  logic fifo_pop;
  logic fram_push;
  logic fram_pop;
  logic credit_take_r;
  logic credit_give_r;
  logic credit_take;
  logic credit_give;
  logic skid_valid;
  logic skid_ready;
  logic cdc_s_valid;
  logic cdc_s_ready;
  logic cdc_f_valid;
  logic cdc_f_ready;
  // Crossings' resets: the common reset and a pulse of each side alone, asserted at any time
  // and released just after a rising edge of its side's clock, as a reset synchronizer does
  logic [1:0] cdc_s_pulse_n;  // [0] source, [1] destination
  logic [1:0] cdc_f_pulse_n;
  logic [1:0] cdc_s_rst_n;
  logic [1:0] cdc_f_rst_n;
  assign cdc_s_rst_n = {2{rst_n}} & cdc_s_pulse_n;
  assign cdc_f_rst_n = {2{rst_n}} & cdc_f_pulse_n;
  logic cdc_check;  // the crossings' harness assertions, on from the end of the first reset

  axl_rr_arb_fv u_rr (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (rr_req),
    .advance_i(rr_adv)
  );

  axl_wrr_arb_fv #(
    .Live(1'b0)
  ) u_wrr (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .req_i        (wrr_req),
    .pend_i       (wrr_pend),
    .qos_i        (wrr_qos),
    .weight_i     (wrr_weight),
    .aging_limit_i(wrr_limit),
    .advance_i    (wrr_adv)
  );

  // Live: every grant taken (advance is the arbiter's valid), a fixed limit (0 included)
  axl_wrr_arb_fv #(
    .Live(1'b1)
  ) u_live (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .req_i        (live_req),
    .pend_i       (live_req),
    .qos_i        (live_qos),
    .weight_i     (live_weight),
    .aging_limit_i(live_limit),
    .advance_i    (u_live.valid)
  );

  // The FIFO cells' own handshake assertions: no push while full, no pop while empty (the
  // proofs also take the illegal ones, which the cells drop)
  assign fifo_push = fifo_push_r && !u_fifo.full;
  assign fifo_pop  = fifo_pop_r && !u_fifo.empty;
  assign fram_push = fram_push_r && !u_fram.full;
  assign fram_pop  = fram_pop_r && !u_fram.empty;

  axl_fifo_fv u_fifo (
    .clk_i (clk),
    .rst_ni(rst_n),
    .push_i(fifo_push),
    .pop_i (fifo_pop)
  );

  axl_fifo_ram_fv u_fram (
    .clk_i (clk),
    .rst_ni(rst_n),
    .push_i(fram_push),
    .pop_i (fram_pop)
  );

  // The credit handshake rules: a take only while a credit is available, a give only for a
  // credit outstanding
  assign credit_take = credit_take_r && u_credit.avail;
  assign credit_give = credit_give_r && (u_credit.outst_q != '0);

  axl_credit_cnt_fv u_credit (
    .clk_i (clk),
    .rst_ni(rst_n),
    .take_i(credit_take),
    .give_i(credit_give)
  );

  axl_skid_fv u_skid (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (skid_valid),
    .out_ready_i(skid_ready)
  );

  axl_cdc_hs_fv u_cdc_slow (
    .src_clk_i  (clk),
    .dst_clk_i  (clk_slow),
    .src_rst_ni (cdc_s_rst_n[0]),
    .dst_rst_ni (cdc_s_rst_n[1]),
    .src_valid_i(cdc_s_valid),
    .dst_ready_i(cdc_s_ready),
    .check_en_i (cdc_check)
  );

  axl_cdc_hs_fv u_cdc_fast (
    .src_clk_i  (clk),
    .dst_clk_i  (clk_fast),
    .src_rst_ni (cdc_f_rst_n[0]),
    .dst_rst_ni (cdc_f_rst_n[1]),
    .src_valid_i(cdc_f_valid),
    .dst_ready_i(cdc_f_ready),
    .check_en_i (cdc_check)
  );

  initial begin : clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Destination clocks of the crossings, unrelated to clk: 2.7 times and 0.37 times its period
  initial begin : clock_slow
    clk_slow = 1'b0;
    #0.3ns;
    forever #2.7ns clk_slow = ~clk_slow;
  end

  initial begin : clock_fast
    clk_fast = 1'b0;
    #0.1ns;
    forever #0.37ns clk_fast = ~clk_fast;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Corners reached out of reset (counted at the rising edge of clk)
  int unsigned corner[NumCorner];
  string corner_name[NumCorner] = '{
    "rr grant to a waiter",
    "wrr aged grant",
    "wrr grant kept by weight",
    "wrr live aged grant",
    "fifo full",
    "fifo empty, pop held back",
    "fifo_ram full",
    "fifo_ram empty, pop held back",
    "credit exhausted",
    "credit all returned",
    "skid full",
    "skid stall",
    "cdc slow transfer",
    "cdc fast transfer",
    "cdc source reset alone in a handshake",
    "cdc destination reset alone in a handshake",
    "wrr aged grant after a masked wait"
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (rr_adv && u_rr.valid && u_rr.waited_q[u_rr.gnt_idx] != '0) corner[0]++;
      if (wrr_adv && u_wrr.aged != '0) corner[1]++;
      if (wrr_adv && u_wrr.valid && u_wrr.aged == '0 && u_wrr.keep) corner[2]++;
      if (u_live.aged != '0) corner[3]++;
      if (u_fifo.full) corner[4]++;
      if (u_fifo.empty && fifo_pop_r) corner[5]++;
      if (u_fram.full) corner[6]++;
      if (u_fram.empty && fram_pop_r) corner[7]++;
      if (!u_credit.avail) corner[8]++;
      if (u_credit.outst_q == '0 && credit_give_r) corner[9]++;
      if (!u_skid.in_ready) corner[10]++;
      if (u_skid.stall_q) corner[11]++;
      if (wrr_adv && (u_wrr.gnt & u_wrr.aged & u_wrr.masked_q) != '0) corner[16]++;
    end
  end
  always @(posedge clk_slow) begin
    if (rst_n && u_cdc_slow.dst_valid && cdc_s_ready) corner[12]++;
  end
  always @(posedge clk_fast) begin
    if (rst_n && u_cdc_fast.dst_valid && cdc_f_ready) corner[13]++;
  end

  // One reset pulse of one side of one crossing every 150 to 1,500 ns, asserted at a time
  // unrelated to the clocks (0.01 ns steps), held 0.5 to 25 ns and released 0.01 ns after a
  // rising edge of that side's clock; counted when the handshake is busy.
  initial begin : cdc_reset_pulses
    int unsigned pick;
    cdc_s_pulse_n = 2'b11;
    cdc_f_pulse_n = 2'b11;
    forever begin
      #($urandom_range(15000, 150000) * 0.01ns);
      pick = $urandom_range(3);
      if (rst_n && (pick < 2 ? u_cdc_slow.ring != '0 : u_cdc_fast.ring != '0)) begin
        corner[14+(pick%2)]++;
      end
      if (pick < 2) cdc_s_pulse_n[pick%2] = 1'b0;
      else cdc_f_pulse_n[pick%2] = 1'b0;
      #($urandom_range(50, 2500) * 0.01ns);
      case (pick)
        1: @(posedge clk_slow);
        3: @(posedge clk_fast);
        default: @(posedge clk);
      endcase
      #0.01ns;
      cdc_s_pulse_n = 2'b11;
      cdc_f_pulse_n = 2'b11;
    end
  end

  // A random bit that is one with the given percentage
  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Percentages of push and pop (or valid and ready) in a phase: towards full, towards empty,
  // or even
  function automatic int unsigned fill_pct(int unsigned phase, bit is_push);
    case (phase)
      0: return is_push ? 80 : 30;
      1: return is_push ? 30 : 80;
      default: return 55;
    endcase
  endfunction

  task automatic drive(int unsigned phase);
    rr_req    = 4'($urandom);
    rr_adv    = chance(75);
    wrr_req   = 3'($urandom);
    wrr_pend  = wrr_req | 3'($urandom & $urandom);
    wrr_qos   = {3{AXL_QOS_W'($urandom_range(1))}} ^ 12'($urandom & 32'h111);
    wrr_limit = AXL_AGING_W'($urandom_range(12));
    wrr_adv   = chance(phase == 0 ? 30 : 85);
    live_req  = 3'($urandom);
    live_qos  = 12'($urandom);
    fifo_push_r = chance(fill_pct(phase, 1'b1));
    fifo_pop_r  = chance(fill_pct(phase, 1'b0));
    fram_push_r = chance(fill_pct(phase, 1'b1));
    fram_pop_r  = chance(fill_pct(phase, 1'b0));
    credit_take_r = chance(fill_pct(phase, 1'b1));
    credit_give_r = chance(fill_pct(phase, 1'b0));
    skid_valid = chance(fill_pct(phase, 1'b1));
    skid_ready = chance(fill_pct(phase, 1'b0));
    cdc_s_valid = chance(fill_pct(phase, 1'b1));
    cdc_f_valid = chance(fill_pct(phase, 1'b1));
  endtask

  // Destination ready of the crossings, in their own clock domains
  always @(negedge clk_slow) cdc_s_ready <= chance(60);
  always @(negedge clk_fast) cdc_f_ready <= chance(60);

  // Configuration inputs changed in reset only (the harnesses' assumptions)
  task automatic configure();
    for (int i = 0; i < 3; i++) begin
      wrr_weight[i]  = AXL_QOS_WEIGHT_W'($urandom_range(3));
      live_weight[i] = AXL_QOS_WEIGHT_W'($urandom_range(3));
    end
    live_limit = AXL_AGING_W'($urandom_range(0, 6));
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    configure();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin : main
    int unsigned missed;
    cycle = 0;
    for (int i = 0; i < NumCorner; i++) corner[i] = 0;
    // a falling edge of the reset before any clock edge, so that every asynchronous reset
    // (the crossings' reset synchronizers too) takes effect at once
    rst_n = 1'b1;
    #0.05ns;
    rst_n = 1'b0;
    cdc_s_ready = 1'b0;
    cdc_f_ready = 1'b0;
    cdc_check = 1'b0;
    drive(2);
    @(negedge clk);
    apply_reset();
    cdc_check = 1'b1;
    for (int unsigned c = 1; c <= Cycles; c++) begin
      drive((c / PhaseLen) % 3);
      if (c % ResetEvery == 0) apply_reset();
      else @(negedge clk);
    end
    missed = 0;
    for (int i = 0; i < NumCorner; i++) begin
      $display("tb_axl_formal: %s %0d times", corner_name[i], corner[i]);
      if (corner[i] < MinCorner) begin
        $display("ERROR corner '%s' reached %0d times, minimum %0d", corner_name[i], corner[i],
                 MinCorner);
        missed++;
      end
    end
    if (missed == 0) $display("TEST PASSED tb_axl_formal");
    else $display("TEST FAILED tb_axl_formal: %0d corners not reached", missed);
    $finish;
  end

endmodule
