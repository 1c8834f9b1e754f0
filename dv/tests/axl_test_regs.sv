// -----------------------------------------------------------------------------------------------
// axl_test_regs -- APB register port (Registers chapter of the specification).
// Function : identification (ID, VERSION), configuration (CONFIG0-2 against the preset),
//            STATUS after bank initialization, reset values of every implemented register;
//            PSLVERR (and no change) on unmapped offsets, writes to read-only registers, an
//            SP_WAYS request above ways minus one, a MAINT_CMD push of the reserved kind, and a
//            hash-mask write while lines are valid;
//            read-write registers with PSTRB (QoS weights, aging limit, partition way masks,
//            control); hash masks written while the cache is empty; the scratchpad aperture
//            moved (DECERR at the new base, ordinary memory at the old one, checked by the
//            scoreboards); traffic with the new QoS weights; event counters count and clear.
//            The error log and interrupts are checked by axl_test_err_log.
// Latency  : APB transfers in the APB clock domain, a few cycles each.
// Handshake: APB agent write() / read(); AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_regs extends axl_test_base;
  // Register offsets
  localparam bit [11:0] R_ID = 12'h000;
  localparam bit [11:0] R_VERSION = 12'h004;
  localparam bit [11:0] R_CONFIG0 = 12'h008;
  localparam bit [11:0] R_CONFIG1 = 12'h00C;
  localparam bit [11:0] R_CONFIG2 = 12'h010;
  localparam bit [11:0] R_STATUS = 12'h014;
  localparam bit [11:0] R_CTRL = 12'h018;
  localparam bit [11:0] R_HASH_MASK0 = 12'h020;
  localparam bit [11:0] R_HASH_MASK1 = 12'h024;
  localparam bit [11:0] R_QOS_WEIGHT = 12'h028;
  localparam bit [11:0] R_AGING_LIMIT = 12'h02C;
  localparam bit [11:0] R_SP_BASE_LO = 12'h030;
  localparam bit [11:0] R_SP_BASE_HI = 12'h034;
  localparam bit [11:0] R_SP_WAYS = 12'h038;
  localparam bit [11:0] R_SP_STATUS = 12'h03C;
  localparam bit [11:0] R_PART_MASK0 = 12'h040;
  localparam bit [11:0] R_MAINT_CMD = 12'h060;
  localparam bit [11:0] R_INJ = 12'h080;  // ERR_INJ
  localparam bit [11:0] R_PF_MSHR_RESERVE = 12'h084;
  localparam bit [11:0] R_SCRUB_INTERVAL = 12'h088;
  localparam bit [11:0] R_ERR_STATUS = 12'h100;
  localparam bit [11:0] R_ERR_LOC = 12'h104;
  localparam bit [11:0] R_ERR_LA_LO = 12'h108;
  localparam bit [11:0] R_ERR_LA_HI = 12'h10C;
  localparam bit [11:0] R_ERR_SYNDROME = 12'h110;
  localparam bit [11:0] R_ERR_COUNT = 12'h114;
  localparam bit [11:0] R_ERR_CLEAR = 12'h118;
  localparam bit [11:0] R_IRQ_STATUS = 12'h120;
  localparam bit [11:0] R_IRQ_ENABLE = 12'h124;
  localparam bit [11:0] R_IRQ_CLEAR = 12'h128;
  localparam bit [11:0] R_HIT_COUNT = 12'h140;
  localparam bit [11:0] R_MISS_COUNT = 12'h144;
  localparam bit [11:0] R_EVICT_COUNT = 12'h148;

  localparam bit [31:0] ID_MAGIC = 32'h4158_4C32;
  localparam bit [31:0] VERSION_1_0 = 32'h0001_0000;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [2:0] KIND_WB = 3'd4;
  localparam bit [2:0] KIND_FILL = 3'd5;

  bit [39:0] traffic_base = 40'h00_0800_0000;

  function new(axl_env e, string test_name = "regs");
    super.new(test_name, e);
    max_cycles = 60000;
    do_readback = 1'b1;
  endfunction

  // Read a register and compare the bits under mask
  task rd_check(bit [11:0] a, bit [31:0] exp, bit [31:0] mask, string what);
    bit [31:0] d;
    bit        err;
    env.apb.read(a, d, err);
    check(!err, $sformatf("%s: PSLVERR on read of 0x%03h", what, a));
    check((d & mask) == (exp & mask), $sformatf(
          "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, a, d & mask, exp & mask));
  endtask

  task rd(bit [11:0] a, output bit [31:0] d);
    bit err;
    env.apb.read(a, d, err);
    check(!err, $sformatf("PSLVERR on read of 0x%03h", a));
  endtask

  // Write a register and check PSLVERR against the expectation
  task wr(bit [11:0] a, bit [31:0] d, bit [3:0] strb, bit exp_err, string what);
    bit err;
    env.apb.write(a, d, strb, err);
    check(err == exp_err, $sformatf(
          "%s: write of 0x%08h to 0x%03h gave PSLVERR %0d, expected %0d", what, d, a, err, exp_err
          ));
  endtask

  task check_identity();
    bit [31:0] c0;
    bit [31:0] c1;
    bit [31:0] c2;
    c0 = {8'(DV_CFG.num_ports), 8'(axl_set_bits(DV_CFG)), 8'(DV_CFG.num_ways),
          8'(DV_CFG.num_banks)};
    c1 = {8'(DV_CFG.num_mshr), 8'(DV_CFG.mem_data_w / 8), 8'(DV_CFG.num_mports),
          8'(DV_CFG.port_data_w / 8)};
    c2 = {8'(DV_CFG.num_parts), 8'(DV_CFG.pf_budget), 8'(DV_CFG.num_streams),
          8'(DV_CFG.num_wb)};
    rd_check(R_ID, ID_MAGIC, '1, "ID");
    rd_check(R_VERSION, VERSION_1_0, '1, "VERSION");
    rd_check(R_CONFIG0, c0, '1, "CONFIG0");
    rd_check(R_CONFIG1, c1, '1, "CONFIG1");
    rd_check(R_CONFIG2, c2, '1, "CONFIG2");
    // STATUS: every configured bank initialized, INIT_DONE, no valid line yet
    rd_check(R_STATUS, 32'((1 << DV_CFG.num_banks) - 1) | 32'h10, 32'h0000_011F, "STATUS");
  endtask

  task check_reset_values();
    bit [31:0] ways_mask;
    ways_mask = 32'((1 << DV_CFG.num_ways) - 1);
    rd_check(R_CTRL, 32'h1, '1, "CTRL reset");
    rd_check(R_HASH_MASK0, 32'(AXL_HASH_MASK0_RST), '1, "HASH_MASK0 reset");
    rd_check(R_HASH_MASK1, 32'(AXL_HASH_MASK1_RST), '1, "HASH_MASK1 reset");
    rd_check(R_QOS_WEIGHT, 32'h0000_1111, '1, "QOS_WEIGHT reset");
    rd_check(R_AGING_LIMIT, 32'h0000_0040, '1, "AGING_LIMIT reset");
    rd_check(R_SP_BASE_LO, 32'h0, '1, "SP_BASE_LO reset");
    rd_check(R_SP_BASE_HI, 32'hFF, '1, "SP_BASE_HI reset");
    rd_check(R_SP_WAYS, 32'h0, '1, "SP_WAYS reset");
    rd_check(R_SP_STATUS, 32'h0, '1, "SP_STATUS reset");
    for (int i = 0; i < 8; i++) begin
      rd_check(R_PART_MASK0 + 12'(4 * i), ways_mask, '1, $sformatf("PART_WAY_MASK%0d reset", i));
    end
    rd_check(R_ERR_STATUS, 32'h0, '1, "ERR_STATUS reset");
    rd_check(R_ERR_COUNT, 32'h0, '1, "ERR_COUNT reset");
    rd_check(R_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS reset");
    rd_check(R_IRQ_ENABLE, 32'h0, '1, "IRQ_ENABLE reset");
    rd_check(R_INJ, 32'h0, '1, "ERR_INJ reset");
    rd_check(R_PF_MSHR_RESERVE, 32'd1, '1, "PF_MSHR_RESERVE reset");
    rd_check(R_SCRUB_INTERVAL, 32'h0, '1, "SCRUB_INTERVAL reset");
    rd_check(R_HIT_COUNT, 32'h0, '1, "HIT_COUNT reset");
    rd_check(R_MISS_COUNT, 32'h0, '1, "MISS_COUNT reset");
    rd_check(R_EVICT_COUNT, 32'h0, '1, "EVICT_COUNT reset");
  endtask

  task check_slverr();
    bit [31:0] d;
    bit        err;
    bit [11:0] unmapped[5] = '{12'h01C, 12'h090, 12'h12C, 12'h280, 12'hFFC};
    foreach (unmapped[i]) begin
      env.apb.read(unmapped[i], d, err);
      check(err, $sformatf("no PSLVERR reading unmapped offset 0x%03h", unmapped[i]));
      wr(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1, "unmapped");
    end
    wr(R_ID, 32'h0, 4'hF, 1'b1, "read-only ID");
    rd_check(R_ID, ID_MAGIC, '1, "ID after a refused write");
    wr(R_CONFIG0, 32'h0, 4'hF, 1'b1, "read-only CONFIG0");
    wr(R_SP_WAYS, 32'(DV_CFG.num_ways), 4'hF, 1'b1, "SP_WAYS above ways minus one");
    rd_check(R_SP_WAYS, 32'h0, '1, "SP_WAYS after a refused write");
    rd_check(R_SP_STATUS, 32'h0, '1, "SP_STATUS after a refused SP_WAYS write");
    wr(R_MAINT_CMD, 32'h8000_0003, 4'hF, 1'b1, "MAINT_CMD push of the reserved kind");
    rd_check(R_MAINT_CMD, 32'h0, '1, "MAINT_CMD after a refused push");
  endtask

  task check_rw();
    bit [31:0] ways_mask;
    ways_mask = 32'((1 << DV_CFG.num_ways) - 1);
    wr(R_QOS_WEIGHT, 32'hFFFF_4321, 4'hF, 1'b0, "QOS_WEIGHT");
    rd_check(R_QOS_WEIGHT, 32'h0000_4321, '1, "QOS_WEIGHT (reserved bits read 0)");
    wr(R_QOS_WEIGHT, 32'h0000_0055, 4'h1, 1'b0, "QOS_WEIGHT byte 0");
    rd_check(R_QOS_WEIGHT, 32'h0000_4355, '1, "QOS_WEIGHT after a PSTRB write");
    wr(R_AGING_LIMIT, 32'h0000_0010, 4'hF, 1'b0, "AGING_LIMIT");
    rd_check(R_AGING_LIMIT, 32'h0000_0010, 32'hFF, "AGING_LIMIT");
    wr(R_PART_MASK0 + 12'd4, 32'h0000_FFF0, 4'hF, 1'b0, "PART_WAY_MASK1");
    rd_check(R_PART_MASK0 + 12'd4, 32'h0000_FFF0 & ways_mask, '1, "PART_WAY_MASK1");
    wr(R_PART_MASK0 + 12'd4, ways_mask, 4'hF, 1'b0, "PART_WAY_MASK1 restore");
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL");
    rd_check(R_CTRL, 32'h0, '1, "CTRL");
    wr(R_CTRL, 32'h1, 4'hF, 1'b0, "CTRL restore");
    wr(R_IRQ_ENABLE, 32'h3, 4'hF, 1'b0, "IRQ_ENABLE");
    rd_check(R_IRQ_ENABLE, 32'h3, 32'h3, "IRQ_ENABLE");
    // the cache is empty: the hash masks may change
    wr(R_HASH_MASK0, 32'h1234_5679, 4'hF, 1'b0, "HASH_MASK0 while empty");
    wr(R_HASH_MASK1, 32'h0F0F_1E1E, 4'hF, 1'b0, "HASH_MASK1 while empty");
    rd_check(R_HASH_MASK0, 32'h1234_5679, '1, "HASH_MASK0");
    rd_check(R_HASH_MASK1, 32'h0F0F_1E1E, '1, "HASH_MASK1");
  endtask

  // Move the aperture and check the old and new places through the scoreboards
  task check_aperture_move();
    bit [31:0] lo_w;
    bit [31:0] lo_exp;
    bit [39:0] old_base;
    bit [39:0] new_base;
    old_base = env.model.sp_base;
    lo_w = 32'h1234_5678;
    lo_exp = lo_w & ~32'(axl_fuse_cfg::capacity() - 1);
    wr(R_SP_BASE_LO, lo_w, 4'hF, 1'b0, "SP_BASE_LO");
    wr(R_SP_BASE_HI, 32'h80, 4'hF, 1'b0, "SP_BASE_HI");
    rd_check(R_SP_BASE_LO, lo_exp, '1, "SP_BASE_LO (bits below the capacity read 0)");
    rd_check(R_SP_BASE_HI, 32'h80, '1, "SP_BASE_HI");
    new_base = {8'h80, lo_exp};
    env.model.set_sp_base(new_base);
    env.wait_cycles(8);
    for (int p = 0; p < int'(NP); p++) begin
      env.send(mk_line(1'b1, p, 1, new_base + 40'(p) * 64));
      env.send(mk_line(1'b0, p, 1, new_base + 40'(p) * 64));
      env.send(mk_line(1'b0, p, 2, new_base + 40'(axl_fuse_cfg::capacity()) - 64));
      env.send(mk_line(1'b0, p, 3, old_base + 40'(p) * 64));
      env.wait_port_idle(p);
      env.send(mk_line(1'b1, p, 3, old_base + 40'(p) * 64));
      env.wait_port_idle(p);
      env.send(mk_line(1'b0, p, 3, old_base + 40'(p) * 64));
    end
    env.wait_idle();
  endtask

  task traffic();
    bit [39:0] lo[NP];
    bit [39:0] hi[NP];
    foreach (lo[p]) begin
      lo[p] = traffic_base + 40'(p) * 40'h1_0000;
      hi[p] = lo[p] + 40'h1_0000;
    end
    rand_traffic_all(lo, hi, 100, 16);
    env.wait_idle();
  endtask

  task check_counters_and_hash_lock();
    bit [31:0] hits;
    bit [31:0] misses;
    rd_check(R_STATUS, 32'h100, 32'h100, "STATUS.VALID_ANY after traffic");
    rd(R_HIT_COUNT, hits);
    rd(R_MISS_COUNT, misses);
    check(hits + misses > 0, "HIT_COUNT and MISS_COUNT are both 0 after traffic");
    $display("regs: HIT_COUNT %0d, MISS_COUNT %0d after traffic", hits, misses);
    wr(R_HIT_COUNT, 32'h0, 4'hF, 1'b0, "HIT_COUNT clear");
    wr(R_MISS_COUNT, 32'h0, 4'hF, 1'b0, "MISS_COUNT clear");
    rd_check(R_HIT_COUNT, 32'h0, '1, "HIT_COUNT after clear");
    rd_check(R_MISS_COUNT, 32'h0, '1, "MISS_COUNT after clear");
    wr(R_HASH_MASK0, 32'h8421_0842, 4'hF, 1'b1, "HASH_MASK0 while lines are valid");
    rd_check(R_HASH_MASK0, 32'h1234_5679, '1, "HASH_MASK0 after a refused write");
  endtask

  virtual task body();
    set_dram(30, 1'b1, 100);
    check_identity();
    check_reset_values();
    check_slverr();
    check_rw();
    check_aperture_move();
    traffic();
    check_counters_and_hash_lock();
    $display("regs: %0d register checks made", n_checks);
  endtask
endclass
