// -----------------------------------------------------------------------------------------------
// axl_test_spare_status -- the bank sparing registers against the specification (Registers
// chapter, group 0x500 to 0x53F; Bank sparing chapter, Fuse sampling and Bank map; Integration
// chapter, Fuse interface).
// Function : under the run's fuse setting (physical bank 1 disabled when no plus-arg gives one):
//            SPARE_CONFIG, SPARE_STATUS, SPARE_MAP and SPARE_CAPACITY against the values the
//            test computes from the setting (physical banks, spares, sampled, fuse valid,
//            spare used, degraded, no bank, banks used, good banks, disabled mask, running
//            banks, the physical bank of each logical bank, capacity in use), STATUS
//            BANK_INIT_DONE, and SP_BASE aligned to the capacity in use; writes to the group
//            and reads of its unused offsets answer PSLVERR and change nothing. Then the fuse
//            pins change (another setting): the registers and the traffic keep the sampled
//            setting. On a configuration with a spare, a core reset then samples the new
//            setting (registers, random traffic and read-back under it), and a setting with
//            every physical bank disabled keeps the cache in initialization (AR and AW held,
//            NO_BANK, capacity 0); the run ends under its first setting again.
// Latency  : APB reads; DRAM model latency 40 cycles.
// Handshake: random traffic checked by the scoreboards.
// -----------------------------------------------------------------------------------------------
class axl_test_spare_status extends axl_test_spare_base;
  localparam bit [11:0] R_STATUS = 12'h014;
  localparam bit [11:0] R_SP_BASE_LO = 12'h030;
  localparam bit [11:0] R_SP_BASE_HI = 12'h034;
  localparam bit [11:0] R_SPARE_CONFIG = 12'h500;
  localparam bit [11:0] R_SPARE_STATUS = 12'h504;
  localparam bit [11:0] R_SPARE_MAP = 12'h508;
  localparam bit [11:0] R_SPARE_CAPACITY = 12'h50C;
  localparam bit [11:0] R_SPARE_END = 12'h540;
  localparam int unsigned NO_BANK_WAIT = 3000;  // cycles AR and AW must stay low with no bank

  bit                      first_valid;
  bit [AXL_MAX_PBANKS-1:0] first_dis;

  function new(axl_env e);
    super.new("spare_status", e);
    max_cycles = 600000;
  endfunction

  // The register values of the setting in force, from the specification
  function bit [31:0] exp_config();
    return (32'(DV_CFG.num_banks) << 8) | (32'(DV_CFG.num_spare) << 4) | 32'(NPB);
  endfunction

  function bit [31:0] exp_status();
    bit [31:0] v;
    v = 32'h1;  // SAMPLED
    v[1] = axl_fuse_cfg::fuse_valid();
    v[2] = axl_fuse_cfg::spare_in_use();
    v[3] = axl_fuse_cfg::degraded();
    v[4] = (axl_fuse_cfg::lbanks() == 0);
    v[10:8] = 3'(axl_fuse_cfg::lbanks());
    v[14:12] = 3'(axl_fuse_cfg::n_good());
    v[20:16] = 5'(axl_fuse_cfg::dis_mask());
    v[28:24] = 5'(axl_fuse_cfg::running());
    return v;
  endfunction

  function bit [31:0] exp_map();
    bit [31:0] v;
    v = '0;
    for (int l = 0; l < int'(axl_fuse_cfg::lbanks()); l++) begin
      v[4*l+:4] = {1'b1, 3'(axl_fuse_cfg::pbank_of(l))};
    end
    return v;
  endfunction

  task rd_exp(bit [11:0] a, bit [31:0] exp, string what);
    bit [31:0] d;
    reg_read(a, d);
    check(d == exp, $sformatf(
          "%s: %s reads 0x%08h, expected 0x%08h (%s)", name, what, d, exp, axl_fuse_cfg::sprint()));
  endtask

  // Every register of the group against the setting in force
  task check_regs(string when);
    bit [31:0] d;
    bit [31:0] init;
    rd_exp(R_SPARE_CONFIG, exp_config(), {when, ": SPARE_CONFIG"});
    rd_exp(R_SPARE_STATUS, exp_status(), {when, ": SPARE_STATUS"});
    rd_exp(R_SPARE_MAP, exp_map(), {when, ": SPARE_MAP"});
    rd_exp(R_SPARE_CAPACITY, 32'(axl_fuse_cfg::capacity()), {when, ": SPARE_CAPACITY"});
    // BANK_INIT_DONE: every configured logical bank (a bank not in use reads 1) once ready
    if (axl_fuse_cfg::lbanks() != 0) begin
      init = 32'((1 << DV_CFG.num_banks) - 1);
      reg_read(R_STATUS, d);
      check(
        (d & 32'hF) == init && d[4], $sformatf(
        "%s: %s: STATUS 0x%08h, BANK_INIT_DONE 0x%0h and INIT_DONE expected", name, when, d, init));
    end
  endtask

  // Writes to the group and reads of its unused offsets answer PSLVERR
  task check_refused();
    bit [31:0] d;
    bit        err;
    for (bit [11:0] a = R_SPARE_CONFIG; a <= R_SPARE_CAPACITY; a += 4) begin
      env.apb.write(a, 32'hFFFF_FFFF, 4'hF, err);
      check(err, $sformatf("write of 0x%03h (read-only sparing group) not refused", a));
    end
    for (bit [11:0] a = R_SPARE_CAPACITY + 4; a < R_SPARE_END; a += 4) begin
      env.apb.read(a, d, err);
      check(err, $sformatf("read of unused offset 0x%03h of the sparing group not refused", a));
    end
  endtask

  // SP_BASE aligned to the capacity in use: bits below log2(capacity) read 0
  task check_sp_base();
    bit [31:0] d;
    bit [31:0] lo_mask;
    lo_mask = 32'(axl_fuse_cfg::capacity() - 1);
    reg_write(R_SP_BASE_LO, 32'hFFFF_FFFF);
    reg_read(R_SP_BASE_LO, d);
    check((d & lo_mask) == 0 && (d | lo_mask) == 32'hFFFF_FFFF, $sformatf(
          "SP_BASE_LO reads 0x%08h after writing all ones, capacity in use 0x%0h",
          d,
          axl_fuse_cfg::capacity()
          ));
    reg_write(R_SP_BASE_LO, AXL_SP_BASE_RST[31:0]);
  endtask

  task traffic(int n);
    bit [39:0] lo[NP];
    bit [39:0] hi[NP];
    foreach (lo[p]) begin
      lo[p] = 40'h00_0900_0000 + 40'(p) * 40'h4_0000;
      hi[p] = lo[p] + 40'h2_0000;
    end
    rand_traffic_all(lo, hi, n, 12);
    env.wait_idle();
  endtask

  // A core reset under the pins now driven; ready: the cache left initialization
  task reset_with(bit valid, bit [AXL_MAX_PBANKS-1:0] dis, output bit ready);
    env.wait_idle();
    axl_fuse_cfg::drive(valid, dis);
    env.reset_dut(8);
    env.wait_ready(ready);
    env.apply_fuse();
    $display("%s: after the reset: %s", name, axl_fuse_cfg::sprint());
  endtask

  virtual task body();
    bit                      ready;
    bit [AXL_MAX_PBANKS-1:0] other;
    set_backpressure(100, 100, 0);
    set_dram(40, 1'b0, 100);
    first_valid = axl_fuse_cfg::sam_valid;
    first_dis = axl_fuse_cfg::sam_dis;
    check_regs("after reset");
    check_refused();
    check_regs("after the refused accesses");
    check_sp_base();
    traffic(60);
    // other pins after the sample: nothing changes
    other = ~first_dis & AXL_MAX_PBANKS'((1 << NPB) - 1);
    axl_fuse_cfg::drive(!first_valid, other);
    env.wait_cycles(50);
    check_regs("with other fuse pins after the sample");
    traffic(60);
    if (DV_CFG.num_spare == 0) begin
      axl_fuse_cfg::drive(first_valid, first_dis);
      return;
    end
    // a core reset samples again: one disabled bank other than the first setting's, then two
    // (degraded operation, on Gateway), then none
    env.readback();
    reset_with(1'b1, AXL_MAX_PBANKS'(1) << (NPB - 1), ready);
    check(ready, "AWREADY/ARREADY never rose after the reset with the last physical bank disabled");
    check_regs("sampled again after a reset");
    check_sp_base();
    traffic(60);
    env.readback();
    if (DV_CFG.num_banks == 4) begin
      reset_with(1'b1, AXL_MAX_PBANKS'(5'b10010), ready);
      check(ready, "AWREADY/ARREADY never rose after the reset on two banks");
      check_regs("degraded after a reset");
      check_sp_base();
      traffic(60);
      env.readback();
    end
    // every physical bank disabled: the cache never leaves initialization
    env.wait_idle();
    axl_fuse_cfg::drive(1'b1, AXL_MAX_PBANKS'((1 << NPB) - 1));
    env.reset_dut(8);
    env.wait_ready(ready);
    check(!ready, "AWREADY and ARREADY rose with every physical bank disabled");
    env.wait_cycles(NO_BANK_WAIT);
    for (int p = 0; p < int'(NP); p++) begin
      check(env.s_vif[p].arready !== 1'b1 && env.s_vif[p].awready !== 1'b1, $sformatf(
            "port %0d accepts AR or AW with every physical bank disabled", p));
    end
    check_regs("no bank");
    // the first setting again, for the read-back and the final image
    reset_with(first_valid, first_dis, ready);
    check(ready, "AWREADY/ARREADY never rose after the reset under the first setting");
    check_regs("first setting again");
    traffic(40);
  endtask
endclass
