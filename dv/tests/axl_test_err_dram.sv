// -----------------------------------------------------------------------------------------------
// axl_test_err_dram -- downstream read errors reach the requester.
// Function : the DRAM models answer reads of chosen lines with SLVERR or DECERR (never-touched
//            lines, so no copy can be cached); the reference model is told the same ranges.
//            Every port reads those lines (whole line, narrow, WRAP, and a two-line INCR that
//            spans an error line and a good one) twice, since a failed fill does not allocate
//            the line, mixed with reads and writes of good lines. Checks: RRESP of every beat
//            from the model (the error of the line the beat belongs to), data of good beats.
// Latency  : DRAM model latency 30 cycles.
// Handshake: checks by the scoreboards; add_error() on every DRAM model, add_dram_error() on
//            the model.
// -----------------------------------------------------------------------------------------------
class axl_test_err_dram extends axl_test_base;
  localparam int unsigned N_ERR = 8;
  bit [39:0] err_line[N_ERR];
  bit [39:0] base = 40'h00_0500_0000;

  function new(axl_env e);
    super.new("err_dram", e);
    max_cycles = 60000;
  endfunction

  function void inject();
    bit [1:0] resp;
    for (int k = 0; k < int'(N_ERR); k++) begin
      err_line[k] = base + 40'(k) * 40'h1000 + 40'h80;
      resp = (k % 2 == 0) ? 2'b10 : 2'b11;
      foreach (env.dram[m]) env.dram[m].add_error(err_line[k], err_line[k] + 63, resp, 1'b1, 1'b0);
      env.model.add_dram_error(err_line[k], err_line[k] + 63, resp);
    end
  endfunction

  task port_seq(int p);
    bit [39:0] e;
    bit [39:0] good;
    for (int rep = 0; rep < 2; rep++) begin
      for (int k = 0; k < int'(N_ERR); k++) begin
        e = err_line[(k + p) % N_ERR];
        good = base + 40'(k) * 40'h1000 + 40'h400 + 40'(p) * 64;
        env.send_throttled(mk_line(1'b0, p, k % 4, e), 16);
        env.send_throttled(mk(1'b0, p, k % 4, e + 8, 3, 0, AXL_BURST_INCR), 16);
        env.send_throttled(mk(1'b0, p, (k + 1) % 4, e + 16, 3, max_size, AXL_BURST_WRAP), 16);
        // two lines: the good line before the error line, then the error line
        env.send_throttled(
          mk(1'b0, p, (k + 2) % 4, e - 64, 2 * (64 / PBYTES) - 1, max_size, AXL_BURST_INCR), 16);
        env.send_throttled(mk_line(1'b1, p, (k + 3) % 4, good), 16);
        env.send_throttled(mk_line(1'b0, p, (k + 3) % 4, good), 16);
      end
      env.wait_port_idle(p);
    end
  endtask

  virtual task body();
    int n_done;
    set_dram(30, 1'b1, 100);
    inject();
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_seq(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
  endtask
endclass
