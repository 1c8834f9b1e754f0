// -----------------------------------------------------------------------------------------------
// axl_test_spare_iso -- a physical bank left out by the fuses sees nothing (Bank sparing
// chapter: a disabled bank is held in reset with its clock gated; every per-bank link goes
// through the map).
// Function : under the run's fuse setting (+FUSE_DIS; physical bank 1 disabled when none is
//            given), with the patrol scrubber at a short interval: random traffic from every
//            port over twice the capacity (demand requests, write data, refills, write-backs and
//            their responses), ascending line streams (prefetches), then maintenance of every
//            scope (whole cache, a range, a partition, set and way in every logical bank) and
//            random traffic again. The testbench's assertions at every physical bank's links
//            fail the run at the first operation that reaches a bank carrying no logical bank;
//            the test then checks from the link counters that such banks saw nothing, that a
//            disabled one never left reset and its clock stood still, and that every bank
//            carrying a logical bank saw requests, refills, prefetches, maintenance, scrubs and
//            write-back responses. Data by the scoreboards, read-back and the final image.
// Latency  : DRAM model latency 40 to 80 cycles.
// Handshake: at most 16 transactions open per port.
// -----------------------------------------------------------------------------------------------
class axl_test_spare_iso extends axl_test_spare_base;
  localparam bit [11:0] R_SCRUB_INTERVAL = 12'h088;
  localparam bit [11:0] R_CTRL = 12'h018;
  localparam longint MAINT_WAIT = 200000;
  bit [39:0] base = 40'h00_4000_0000;

  function new(axl_env e);
    super.new("spare_iso", e);
    max_cycles = 1500000;
  endfunction

  task maint(axl_maint_ctl::cmd_t c);
    bit     err;
    bit     ok;
    longint t_busy;
    mctl.push(c, err);
    check(!err, $sformatf("%s refused (PSLVERR)", mctl.cmd_str(c)));
    if (err) return;
    mctl.wait_done(MAINT_WAIT, ok, t_busy);
    check(ok, $sformatf("%s did not complete", mctl.cmd_str(c)));
  endtask

  task traffic(int n);
    bit [39:0] lo[NP];
    bit [39:0] hi[NP];
    foreach (lo[p]) begin
      lo[p] = base;
      hi[p] = base + 40'(2 * axl_fuse_cfg::capacity());
    end
    rand_traffic_all(lo, hi, n, 16);
  endtask

  virtual task body();
    int n_done;
    clear_counts();
    set_backpressure(90, 90, 10);
    set_dram(60, 1'b1, 90);
    reg_write(R_CTRL, 32'h1);  // prefetcher on (its reset value)
    reg_write(R_SCRUB_INTERVAL, 32'd4);
    traffic(300);
    // ascending streams, one per port, in fresh lines
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          stream_reads(pp, pp, 8, 40'h00_5000_0000 + 40'(pp) * 40'h10_0000, 48, 24, 5'd0);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
    // maintenance of every scope
    maint(mctl.mk_all(axl_maint_ctl::K_CLEAN));
    maint(mctl.mk_range(axl_maint_ctl::K_CLEAN_INV, base, base + 40'h7FFF));
    maint(mctl.mk_part(axl_maint_ctl::K_CLEAN, 0, 40'd0, '1));
    for (int l = 0; l < int'(axl_fuse_cfg::lbanks()); l++) begin
      maint(mctl.mk_set_way(
            axl_maint_ctl::K_CLEAN,
            l,
            $urandom_range(
              DV_CFG.sets_per_bank - 1, 0
            ),
            $urandom_range(
              DV_CFG.num_ways - 1, 0)
            ));
    end
    traffic(150);
    env.wait_idle();
    reg_write(R_SCRUB_INTERVAL, 32'd0);
    print_counts("after traffic, streams, maintenance and scrubbing");
    check_quiet_banks();
    check_busy_banks(1'b1, 1'b1, 1'b1, 1'b1, 1'b1);
  endtask
endclass
