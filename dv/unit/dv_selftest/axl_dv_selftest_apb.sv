// -----------------------------------------------------------------------------------------------
// axl_dv_selftest_apb -- APB agent and APB checker self-test in their own clock.
// Function : the agent talks to a behavioral completer (16 registers with byte strobes, 0 to 3
//            wait states at random, PSLVERR above address 0x800) from two threads at once;
//            written values, strobes and errors are read back and compared. A second bus
//            driven by hand plants a setup without access, PENABLE without PSEL and PSTRB on a
//            read against a quiet checker.
// Timing   : pclk of 10.3 ns generated here, own reset; done_o / fails_o as the other parts.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "axl_dv_selftest_ports.svh"
module axl_dv_selftest_apb (
  output bit done_o,
  output int fails_o
);
  import axl_dv_selftest_pkg::*;

  logic pclk;
  logic presetn;
  axl_apb_if p_if (
    .pclk(pclk),
    .presetn(presetn)
  );
  axl_apb_if v_if (
    .pclk(pclk),
    .presetn(presetn)
  );
  axl_apb_checker u_chk (`AXL_APB_CHECKER_PORTS(p_if));
  axl_apb_checker u_chk_v (`AXL_APB_CHECKER_PORTS(v_if));

  bit [31:0]    regs[16];
  int           wait_cnt;
  int           fails;
  axl_apb_agent apb;

  initial pclk = 1'b0;
  always #5.15ns pclk = ~pclk;

  function automatic void fail(string msg);
    fails++;
    $display("[%0t] SELFTEST FAIL (APB): %s", $time, msg);
  endfunction

  // completer
  always @(posedge pclk) begin
    if (presetn !== 1'b1) begin
      p_if.pready <= 1'b0;
      p_if.pslverr <= 1'b0;
      p_if.prdata <= '0;
      wait_cnt <= 0;
    end else begin
      p_if.pready <= 1'b0;
      if (p_if.psel && p_if.penable && !p_if.pready) begin
        if (wait_cnt == 0) begin
          p_if.pready <= 1'b1;
          p_if.pslverr <= p_if.paddr[11];
          p_if.prdata <= regs[p_if.paddr[5:2]];
          if (p_if.pwrite && !p_if.paddr[11])
            for (int b = 0; b < 4; b++)
            if (p_if.pstrb[b]) regs[p_if.paddr[5:2]][8*b+:8] <= p_if.pwdata[8*b+:8];
          wait_cnt <= $urandom_range(3);
        end else begin
          wait_cnt <= wait_cnt - 1;
        end
      end
    end
  end

  task automatic worker(int base);
    bit [31:0] d;
    bit [31:0] exp;
    bit        err;
    for (int i = 0; i < 8; i++) begin
      exp = $urandom;
      apb.write(12'((base + i) * 4), exp, 4'hF, err);
      if (err) fail("PSLVERR on a good write");
      apb.write(12'((base + i) * 4), 32'hFFFF_FFFF, 4'b0101, err);
      exp = exp | 32'h00FF_00FF;
      apb.read(12'((base + i) * 4), d, err);
      if (err || (d != exp)) fail($sformatf("read %h, expected %h", d, exp));
    end
  endtask

  initial begin
    bit [31:0] d;
    bit        err;
    fails = 0;
    done_o = 1'b0;
    fails_o = 0;
    presetn = 1'b0;
    v_if.psel = 1'b0;
    v_if.penable = 1'b0;
    v_if.pwrite = 1'b0;
    v_if.paddr = '0;
    v_if.pwdata = '0;
    v_if.pstrb = '0;
    v_if.pprot = '0;
    v_if.pready = 1'b1;
    v_if.pslverr = 1'b0;
    v_if.prdata = '0;
    apb = new(p_if);
    repeat (3) @(posedge pclk);
    axl_dv_skew();
    presetn = 1'b1;
    u_chk_v.quiet = 1'b1;
    fork
      worker(0);
      worker(8);
    join
    apb.write(12'h800, 32'h1, 4'hF, err);
    if (!err) fail("no PSLVERR on a write above 0x800");
    apb.read(12'h804, d, err);
    if (!err) fail("no PSLVERR on a read above 0x800");
    // planted: setup phase not followed by an access phase
    @(posedge pclk);
    axl_dv_skew();
    v_if.psel = 1'b1;
    @(posedge pclk);
    axl_dv_skew();
    v_if.psel = 1'b0;
    // PENABLE without PSEL
    @(posedge pclk);
    axl_dv_skew();
    v_if.penable = 1'b1;
    @(posedge pclk);
    axl_dv_skew();
    v_if.penable = 1'b0;
    // PSTRB on a read
    @(posedge pclk);
    axl_dv_skew();
    v_if.psel = 1'b1;
    v_if.pstrb = 4'h3;
    @(posedge pclk);
    axl_dv_skew();
    v_if.penable = 1'b1;
    @(posedge pclk);
    axl_dv_skew();
    v_if.psel = 1'b0;
    v_if.penable = 1'b0;
    v_if.pstrb = 4'h0;
    repeat (3) @(posedge pclk);
    if ((u_chk_v.err_cnt[0] == 0) || (u_chk_v.err_cnt[1] == 0) || (u_chk_v.err_cnt[5] == 0))
      fail($sformatf(
           "planted APB violations not all caught: %0d %0d %0d",
           u_chk_v.err_cnt[0],
           u_chk_v.err_cnt[1],
           u_chk_v.err_cnt[5]
           ));
    if (u_chk.err_total != 0) fail($sformatf("%0d APB checker errors", u_chk.err_total));
    if (u_chk.n_transfers != 50)
      fail($sformatf("%0d APB transfers, expected 50", u_chk.n_transfers));
    $display("APB checks done: %0d transfers, %0d failures", u_chk.n_transfers, fails);
    fails_o = fails;
    done_o = 1'b1;
  end
endmodule
