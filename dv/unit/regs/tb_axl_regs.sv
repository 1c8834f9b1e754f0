// -----------------------------------------------------------------------------------------------
// tb_axl_regs -- unit test of the register block across its APB / core clock crossing.
// Function : an APB4 master in the APB clock domain and status / error-log drivers in the core
//            clock domain. Two runs with unrelated clock ratios (APB 10.3 ns and 3.1 ns against
//            a 2.0 ns core clock), each from reset: reset values of every register and of
//            cfg_o, byte strobes, PSLVERR on unmapped offsets, read-only registers and on a hash
//            mask write while a bank holds a valid line, the error log view and its clear
//            pulse, interrupt status, enable and write-one-to-clear with the irq outputs (error
//            and maintenance), the event, prefetch and per-partition counters against a count
//            kept by the test, PF_MSHR_RESERVE and its cfg_o field, the error injection
//            register, the maintenance command registers and pushes (queue ready and full,
//            reserved kind), SP_WAYS requests (busy, range, strobes), the SP_STATUS,
//            MAINT_STATUS and SCRUB_PASS_COUNT views and SCRUB_INTERVAL.
//            Expected values come from the register map of the specification, typed here.
// Latency  : every APB access must complete within a bound of APB cycles.
// Handshake: prints one TEST PASSED / TEST FAILED line; a cycle watchdog fails on a hang.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps

module tb_axl_regs;
  import axl_pkg::*;

  parameter string Preset = "gateway";
  localparam axl_cfg_t Cfg = axl_preset(Preset);
  localparam int NB = Cfg.num_banks;
  localparam int WatchdogCycles = 400000;  // core cycles
  localparam int ApbTimeout = 100;  // APB cycles for one access

  // Register map (byte offsets), from the specification
  localparam bit [11:0] ID = 12'h000, VERSION = 12'h004, CONFIG0 = 12'h008, CONFIG1 = 12'h00C;
  localparam bit [11:0] CONFIG2 = 12'h010, STATUS = 12'h014, CTRL = 12'h018;
  localparam bit [11:0] HASH_MASK0 = 12'h020, HASH_MASK1 = 12'h024, QOS_WEIGHT = 12'h028;
  localparam bit [11:0] AGING_LIMIT = 12'h02C, SP_BASE_LO = 12'h030, SP_BASE_HI = 12'h034;
  localparam bit [11:0] SP_WAYS = 12'h038, SP_STATUS = 12'h03C, PART_WAY_MASK0 = 12'h040;
  localparam bit [11:0] MAINT_CMD = 12'h060, MAINT_STATUS = 12'h078, ERR_INJ = 12'h080;
  localparam bit [11:0] MAINT_START_LO = 12'h064, MAINT_START_HI = 12'h068;
  localparam bit [11:0] MAINT_END_LO = 12'h06C, MAINT_END_HI = 12'h070;
  localparam bit [11:0] MAINT_SET_WAY = 12'h074, SCRUB_PASS_COUNT = 12'h08C;
  localparam bit [11:0] PF_MSHR_RESERVE = 12'h084, SCRUB_INTERVAL = 12'h088;
  localparam bit [11:0] ERR_STATUS = 12'h100, ERR_LOC = 12'h104, ERR_LA_LO = 12'h108;
  localparam bit [11:0] ERR_LA_HI = 12'h10C, ERR_SYNDROME = 12'h110, ERR_COUNT = 12'h114;
  localparam bit [11:0] ERR_CLEAR = 12'h118, IRQ_STATUS = 12'h120, IRQ_ENABLE = 12'h124;
  localparam bit [11:0] IRQ_CLEAR = 12'h128, HIT_COUNT = 12'h140, MISS_COUNT = 12'h144;
  localparam bit [11:0] EVICT_COUNT = 12'h148, PF_ISSUED_COUNT = 12'h14C;
  localparam bit [11:0] PF_USEFUL_COUNT = 12'h150, PF_LATE_COUNT = 12'h154;
  localparam bit [11:0] PF_DROP_COUNT = 12'h158, PART_HIT_COUNT0 = 12'h180;
  localparam bit [11:0] PART_MISS_COUNT0 = 12'h1A0, PART_MISS_COUNT7 = 12'h1BC;
  // MAINT_SET_WAY fields: bits at or above the configuration's counts read 0
  localparam bit [31:0] SetWayMask = 32'(((1 << $clog2(
    Cfg.sets_per_bank
  )) - 1)) | (32'(((1 << $clog2(
    Cfg.num_ways
  )) - 1)) << 16) | (32'(((1 << $clog2(
    Cfg.num_banks
  )) - 1)) << 24);

  localparam bit [31:0] WayMask = (64'd1 << Cfg.num_ways) - 1;
  localparam int CapLog2 = $clog2(longint'(Cfg.num_banks) * Cfg.sets_per_bank * Cfg.num_ways * 64);
  localparam bit [39:0] SpAlign = ~((40'd1 << CapLog2) - 40'd1);

  // ---------------------------------------------------------------------------------------------
  // Clocks, resets, DUT
  // ---------------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;
  realtime pclk_half = 5.15;

  always #1.0 clk = ~clk;
  always #(pclk_half) pclk = ~pclk;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  axl_reg_cfg_t     cfg;
  axl_unit_status_t status;
  axl_err_log_t     err_log;
  logic             err_log_clear;
  logic             irq_err;
  logic             irq_maint;
  logic             mnt_cmd_valid;
  axl_mnt_cmd_t     mnt_cmd;
  logic             mnt_cmd_ready;
  logic             sp_req_valid;
  logic [4:0]       sp_req_ways;
  // List prefetcher contexts: not exercised here (List prefetcher chapter, its own tests)
  axl_list_pf_pkg::axl_lpf_ctl_t [AXL_MAX_LPF_CTX-1:0] lpf_ctl;

  axl_regs #(
    .Cfg(Cfg)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .pclk_i         (pclk),
    .presetn_i      (presetn),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .cfg_o          (cfg),
    .status_i       (status),
    .err_log_i      (err_log),
    .err_log_clear_o(err_log_clear),
    .mnt_cmd_valid_o(mnt_cmd_valid),
    .mnt_cmd_o      (mnt_cmd),
    .mnt_cmd_ready_i(mnt_cmd_ready),
    .sp_req_valid_o (sp_req_valid),
    .sp_req_ways_o  (sp_req_ways),
    .lpf_ctl_o      (lpf_ctl),
    .lpf_stat_i     ('0),
    .bw_cfg_o       (),
    .bw_state_i     (axl_bw_pkg::axl_bw_state_off(Cfg.num_mshr)),
    .bw_stat_i      ('0),
    .irq_err_o      (irq_err),
    .irq_maint_o    (irq_maint)
  );

  int errors = 0;
  int run_idx = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("[run %0d, %0t] ERROR: %s", run_idx, $realtime, msg);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // APB4 master (drives after the rising APB edge, samples at it)
  // ---------------------------------------------------------------------------------------------
  task automatic apb_xfer(input bit wr, input bit [11:0] a, input bit [31:0] d, input bit [3:0] s,
                          output bit [31:0] rd, output bit err);
    int n;
    @(posedge pclk);
    #0.1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = wr;
    paddr   = a;
    pwdata  = d;
    pstrb   = wr ? s : 4'b0000;
    pprot   = 3'($urandom);
    @(posedge pclk);
    #0.1;
    penable = 1'b1;
    n = 0;
    forever begin
      @(posedge pclk);
      if (pready === 1'b1) break;
      if (pready !== 1'b0) fail("PREADY unknown");
      if (pslverr === 1'b1) fail("PSLVERR high without PREADY");
      n++;
      if (n > ApbTimeout) begin
        fail($sformatf("APB access to 0x%03h did not complete", a));
        break;
      end
    end
    rd  = prdata;
    err = pslverr;
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom);
    pwdata  = $urandom;
  endtask

  task automatic wr(input bit [11:0] a, input bit [31:0] d, input bit [3:0] s = 4'hF,
                    input bit exp_err = 1'b0);
    bit [31:0] rd;
    bit err;
    apb_xfer(1'b1, a, d, s, rd, err);
    if (err !== exp_err) fail($sformatf("write 0x%03h: PSLVERR %b, expected %b", a, err, exp_err));
  endtask

  task automatic rd_check(input bit [11:0] a, input bit [31:0] exp, input bit exp_err = 1'b0);
    bit [31:0] rd;
    bit err;
    apb_xfer(1'b0, a, $urandom, 4'h0, rd, err);
    if (err !== exp_err) fail($sformatf("read 0x%03h: PSLVERR %b, expected %b", a, err, exp_err));
    if (rd !== exp) fail($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", a, rd, exp));
  endtask

  task automatic rd_val(input bit [11:0] a, output bit [31:0] v);
    bit err;
    apb_xfer(1'b0, a, 32'h0, 4'h0, v, err);
    if (err) fail($sformatf("read 0x%03h: unexpected PSLVERR", a));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Core-domain stimulus: event pulses counted by the test, error log model
  // ---------------------------------------------------------------------------------------------
  bit      evt_on = 0;
  longint  exp_hit = 0;
  longint  exp_miss = 0;
  longint  exp_evict = 0;
  longint  exp_pf_issued = 0;
  longint  exp_pf_useful = 0;
  longint  exp_pf_late = 0;
  longint  exp_pf_drop = 0;
  longint  exp_part_hit[8];
  longint  exp_part_miss[8];
  int      clear_pulses = 0;

  function automatic int count_banks(logic [AXL_MAX_BANKS-1:0] v);
    int n = 0;
    for (int b = 0; b < NB; b++) n += v[b];
    return n;
  endfunction

  // Error log model: a clear empties the log at the next edge.
  always @(posedge clk) begin
    if (err_log_clear === 1'b1) begin
      #0.2;
      err_log.valid    = 1'b0;
      err_log.first    = '0;
      err_log.ce_count = '0;
      err_log.ue_count = '0;
      err_log.overflow = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (err_log_clear === 1'b1) clear_pulses++;
    #0.3;
    if (evt_on) begin
      status.evt_hit   = 4'($urandom);
      status.evt_miss  = 4'($urandom);
      status.evt_evict = 4'($urandom);
      exp_hit += count_banks(status.evt_hit);
      exp_miss += count_banks(status.evt_miss);
      // partition of each bank's hit or miss; partitions at or above the configured count
      // never occur (the bank folds them to 0)
      for (int b = 0; b < AXL_MAX_BANKS; b++) begin
        status.evt_dem_part[b] = 3'($urandom_range(Cfg.num_parts - 1, 0));
        if (b < NB && status.evt_hit[b]) exp_part_hit[status.evt_dem_part[b]]++;
        if (b < NB && status.evt_miss[b]) exp_part_miss[status.evt_dem_part[b]]++;
      end
      exp_evict += count_banks(status.evt_evict);
      status.evt_pf_issued = 4'($urandom);
      status.evt_pf_useful = 4'($urandom);
      status.evt_pf_late   = 4'($urandom);
      status.pf_evt_drop   = 3'($urandom_range(NB - 1, 0));  // the prefetcher drops at most NB-1
      exp_pf_issued += count_banks(status.evt_pf_issued);
      exp_pf_useful += count_banks(status.evt_pf_useful);
      exp_pf_late += count_banks(status.evt_pf_late);
      exp_pf_drop += status.pf_evt_drop;
    end else begin
      status.evt_hit       = '0;
      status.evt_miss      = '0;
      status.evt_evict     = '0;
      status.evt_pf_issued = '0;
      status.evt_pf_useful = '0;
      status.evt_pf_late   = '0;
      status.pf_evt_drop   = '0;
    end
  end

  task automatic core_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Maintenance command pushes and split requests seen at the register block's outputs
  axl_mnt_cmd_t pushed[$];
  int unsigned  sp_reqs[$];

  always @(posedge clk) begin
    if (rst_n && mnt_cmd_valid === 1'b1) begin
      if (mnt_cmd_ready !== 1'b1) fail("mnt_cmd_valid while the queue is not ready");
      pushed.push_back(mnt_cmd);
    end
    if (rst_n && sp_req_valid === 1'b1) sp_reqs.push_back(int'(sp_req_ways));
    if (rst_n && $isunknown({mnt_cmd_valid, sp_req_valid})) fail("unknown request valid");
  end

  // ---------------------------------------------------------------------------------------------
  // One run: reset, then every check
  // ---------------------------------------------------------------------------------------------
  task automatic check_cfg_reset();
    if (cfg.hash_mask[0] !== AXL_HASH_MASK0_RST) fail("cfg hash_mask[0] reset");
    if (cfg.hash_mask[1] !== AXL_HASH_MASK1_RST) fail("cfg hash_mask[1] reset");
    for (int p = 0; p < AXL_MAX_PORTS; p++)
      if (cfg.qos_weight[p] !== AXL_QOS_WEIGHT_RST) fail("cfg qos_weight reset");
    if (cfg.aging_limit !== AXL_AGING_RST) fail("cfg aging_limit reset");
    for (int i = 0; i < AXL_MAX_PARTS; i++)
      if (cfg.part_way_mask[i] !== 16'(WayMask)) fail("cfg part_way_mask reset");
    if (cfg.sp_base !== (AXL_SP_BASE_RST & SpAlign)) fail("cfg sp_base reset");
    if (cfg.sp_ways !== '0) fail("cfg sp_ways reset");
    if (cfg.pf_mshr_reserve !== 5'(1)) fail("cfg pf_mshr_reserve reset");
    if (cfg.pf_enable !== 1'b1) fail("cfg pf_enable reset");
    if (cfg.scrub_interval !== '0) fail("cfg scrub_interval reset");
    if (cfg.inj_tag_bits !== '0 || cfg.inj_data_bits !== '0 || cfg.inj_bank !== '0)
      fail("cfg injection reset");
    if (irq_err !== 1'b0 || irq_maint !== 1'b0) fail("irq outputs after reset");
    if (err_log_clear !== 1'b0) fail("err_log_clear after reset");
  endtask

  task automatic check_reset_values();
    bit [31:0] v;
    rd_check(ID, 32'h4158_4C32);
    rd_check(VERSION, 32'h0001_0000);
    rd_check(CONFIG0, {
             8'(Cfg.num_ports), 8'($clog2(Cfg.sets_per_bank)), 8'(Cfg.num_ways), 8'(Cfg.num_banks)
             });
    rd_check(CONFIG1, {
             8'(Cfg.num_mshr), 8'(Cfg.mem_data_w / 8), 8'(Cfg.num_mports), 8'(Cfg.port_data_w / 8)
             });
    rd_check(CONFIG2, {8'(Cfg.num_parts), 8'(Cfg.pf_budget), 8'(Cfg.num_streams), 8'(Cfg.num_wb)});
    rd_check(CTRL, 32'h1);
    rd_check(HASH_MASK0, AXL_HASH_MASK0_RST);
    rd_check(HASH_MASK1, AXL_HASH_MASK1_RST);
    rd_check(QOS_WEIGHT, 32'h0000_1111);
    rd_check(AGING_LIMIT, 32'd64);
    rd_check(SP_BASE_LO, AXL_SP_BASE_RST[31:0] & SpAlign[31:0]);
    rd_check(SP_BASE_HI, 32'(AXL_SP_BASE_RST[39:32]));
    for (int i = 0; i < 8; i++) rd_check(PART_WAY_MASK0 + 12'(4 * i), WayMask);
    rd_check(IRQ_STATUS, 32'h0);
    rd_check(IRQ_ENABLE, 32'h0);
    rd_check(IRQ_CLEAR, 32'h0);
    rd_check(ERR_CLEAR, 32'h0);
    rd_check(HIT_COUNT, 32'h0);
    rd_check(MISS_COUNT, 32'h0);
    rd_check(EVICT_COUNT, 32'h0);
    rd_check(ERR_INJ, 32'h0);
    rd_check(PF_MSHR_RESERVE, 32'(1));
    rd_check(PF_ISSUED_COUNT, 32'h0);
    rd_check(PF_USEFUL_COUNT, 32'h0);
    rd_check(PF_LATE_COUNT, 32'h0);
    rd_check(PF_DROP_COUNT, 32'h0);
    rd_check(SP_WAYS, 32'h0);
    rd_check(SP_STATUS, 32'h0);
    rd_check(MAINT_CMD, 32'h0);
    rd_check(MAINT_START_LO, 32'h0);
    rd_check(MAINT_START_HI, 32'h0);
    rd_check(MAINT_END_LO, 32'h0);
    rd_check(MAINT_END_HI, 32'h0);
    rd_check(MAINT_SET_WAY, 32'h0);
    rd_check(MAINT_STATUS, 32'h0);
    rd_check(SCRUB_INTERVAL, 32'h0);
    rd_check(SCRUB_PASS_COUNT, 32'h0);
    for (int i = 0; i < 8; i++) begin
      rd_check(PART_HIT_COUNT0 + 12'(4 * i), 32'h0);
      rd_check(PART_MISS_COUNT0 + 12'(4 * i), 32'h0);
    end
    if (pushed.size() != 0 || sp_reqs.size() != 0) fail("request pulse after reset");
    rd_val(STATUS, v);
  endtask

  task automatic check_status();
    bit [31:0] exp;
    @(negedge clk);  // core-domain inputs change away from the core edge
    status.bank_init_done = 4'b0000;
    status.bank_valid_any = 4'b0000;
    core_cycles(2);
    rd_check(STATUS, 32'h0);
    @(negedge clk);  // core-domain inputs change away from the core edge
    status.bank_init_done = 4'b1111;  // bits of banks that do not exist are ignored
    core_cycles(2);
    exp = 32'((1 << NB) - 1) | 32'h10;
    rd_check(STATUS, exp);
    if (NB > 1) begin
      @(negedge clk);  // core-domain inputs change away from the core edge
      status.bank_init_done = 4'b0001;
      core_cycles(2);
      rd_check(STATUS, 32'h1);
      @(negedge clk);  // core-domain inputs change away from the core edge
      status.bank_init_done = 4'b1111;
    end
    @(negedge clk);  // core-domain inputs change away from the core edge
    status.bank_valid_any = 4'(1 << (NB - 1));
    core_cycles(2);
    rd_check(STATUS, exp | 32'h100);
    @(negedge clk);  // core-domain inputs change away from the core edge
    status.bank_valid_any = 4'b0000;
    core_cycles(2);
  endtask

  task automatic check_rw();
    bit [31:0] v;
    // byte strobes
    wr(HASH_MASK0, 32'hA5A5_A5A5, 4'b0101);
    rd_check(HASH_MASK0, (AXL_HASH_MASK0_RST & 32'hFF00_FF00) | 32'h00A5_00A5);
    if (cfg.hash_mask[0] !== ((AXL_HASH_MASK0_RST & 32'hFF00_FF00) | 32'h00A5_00A5))
      fail("cfg hash_mask[0] after strobed write");
    wr(HASH_MASK1, 32'h1234_5678);
    rd_check(HASH_MASK1, 32'h1234_5678);
    if (cfg.hash_mask[1] !== 32'h1234_5678) fail("cfg hash_mask[1] after write");
    wr(HASH_MASK1, 32'hFFFF_FFFF, 4'b0000);  // no strobe: no change
    rd_check(HASH_MASK1, 32'h1234_5678);
    wr(QOS_WEIGHT, 32'hFFFF_4321);
    rd_check(QOS_WEIGHT, 32'h0000_4321);
    if (cfg.qos_weight !== 16'h4321) fail("cfg qos_weight after write");
    wr(AGING_LIMIT, 32'hFFFF_FF07, 4'b0001);
    rd_check(AGING_LIMIT, 32'h7);
    if (cfg.aging_limit !== 8'h07) fail("cfg aging_limit after write");
    wr(CTRL, 32'hFFFF_FFFE);
    rd_check(CTRL, 32'h0);
    if (cfg.pf_enable !== 1'b0) fail("cfg pf_enable after write 0");
    wr(CTRL, 32'hFFFF_FFFF);
    rd_check(CTRL, 32'h1);
    if (cfg.pf_enable !== 1'b1) fail("cfg pf_enable after write 1");
    // PF_MSHR_RESERVE [4:0]
    wr(PF_MSHR_RESERVE, 32'hFFFF_FFFF);
    rd_check(PF_MSHR_RESERVE, 32'h1F);
    if (cfg.pf_mshr_reserve !== 5'h1F) fail("cfg pf_mshr_reserve after write of all ones");
    wr(PF_MSHR_RESERVE, 32'h0000_0003, 4'b1110);  // byte 0 not strobed: no change
    rd_check(PF_MSHR_RESERVE, 32'h1F);
    wr(PF_MSHR_RESERVE, 32'hFFFF_FFE3, 4'b0001);
    rd_check(PF_MSHR_RESERVE, 32'h3);
    if (cfg.pf_mshr_reserve !== 5'h3) fail("cfg pf_mshr_reserve after write of 3");
    wr(PF_MSHR_RESERVE, 32'(1));
    if (cfg.pf_mshr_reserve !== 5'(1)) fail("cfg pf_mshr_reserve restored");
    wr(SP_BASE_LO, 32'hFFFF_FFFF);
    rd_check(SP_BASE_LO, 32'hFFFF_FFFF & SpAlign[31:0]);
    wr(SP_BASE_HI, 32'hFFFF_FF12);
    rd_check(SP_BASE_HI, 32'h12);
    if (cfg.sp_base !== ({8'h12, 32'hFFFF_FFFF} & SpAlign)) fail("cfg sp_base after write");
    for (int i = 0; i < 8; i++) begin
      wr(PART_WAY_MASK0 + 12'(4 * i), 32'hFFFF_0000 | 32'(16'h1 << i) | 32'h8);
    end
    for (int i = 0; i < 8; i++) begin
      bit [31:0] e;
      e = (32'(16'h1 << i) | 32'h8) & WayMask;
      rd_check(PART_WAY_MASK0 + 12'(4 * i), e);
      if (cfg.part_way_mask[i] !== 16'(e)) fail($sformatf("cfg part_way_mask[%0d]", i));
    end
    rd_val(ID, v);
  endtask

  task automatic check_slverr();
    // unmapped
    rd_check(12'h01C, 32'h0, 1'b1);
    wr(12'h01C, 32'h1, 4'hF, 1'b1);
    rd_check(12'h07C, 32'h0, 1'b1);
    rd_check(12'h090, 32'h0, 1'b1);
    rd_check(12'h15C, 32'h0, 1'b1);
    rd_check(12'h17C, 32'h0, 1'b1);
    rd_check(12'h1C0, 32'h0, 1'b1);
    rd_check(12'h11C, 32'h0, 1'b1);
    rd_check(12'h12C, 32'h0, 1'b1);
    wr(12'h280, 32'h1, 4'hF, 1'b1);  // list prefetcher group: beyond the contexts
    rd_check(12'hFFC, 32'h0, 1'b1);
    // read-only: refused, value unchanged
    wr(ID, 32'h0, 4'hF, 1'b1);
    rd_check(ID, 32'h4158_4C32);
    wr(CONFIG0, 32'h0, 4'hF, 1'b1);
    wr(STATUS, 32'h0, 4'hF, 1'b1);
    wr(ERR_STATUS, 32'h0, 4'hF, 1'b1);
    wr(ERR_COUNT, 32'h0, 4'hF, 1'b1);
    wr(IRQ_STATUS, 32'h3, 4'hF, 1'b1);
    wr(SP_STATUS, 32'h1F, 4'hF, 1'b1);
    wr(MAINT_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b1);
    wr(SCRUB_PASS_COUNT, 32'hFFFF, 4'hF, 1'b1);
    rd_check(SP_STATUS, 32'h0);
    rd_check(MAINT_STATUS, 32'h0);
    rd_check(SCRUB_PASS_COUNT, 32'h0);
    if (cfg.sp_ways !== '0 || cfg.inj_tag_bits !== '0) fail("cfg changed by a refused write");
    // hash mask while a configured bank holds a valid line: refused and unchanged
    wr(HASH_MASK0, 32'h0000_0F0F);
    for (int b = 0; b < NB; b++) begin
      @(negedge clk);  // core-domain inputs change away from the core edge
      status.bank_valid_any = 4'(1 << b);
      core_cycles(2);
      wr(HASH_MASK0, 32'hDEAD_BEEF, 4'hF, 1'b1);
      wr(HASH_MASK1, 32'hDEAD_BEEF, 4'hF, 1'b1);
      rd_check(HASH_MASK0, 32'h0000_0F0F);
      if (cfg.hash_mask[0] !== 32'h0000_0F0F) fail("cfg hash mask changed by a refused write");
    end
    // a bank that does not exist does not count
    @(negedge clk);  // core-domain inputs change away from the core edge
    status.bank_valid_any = 4'b1111 & ~4'((1 << NB) - 1);
    core_cycles(2);
    wr(HASH_MASK0, 32'h0000_F0F0, 4'hF, 1'b0);
    rd_check(HASH_MASK0, 32'h0000_F0F0);
    @(negedge clk);  // core-domain inputs change away from the core edge
    status.bank_valid_any = 4'b0000;
    core_cycles(2);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Error injection: ERR_INJ TAG_BITS [1:0], DATA_BITS [3:2], BANK [5:4], RW, reset 0; a field
  // returns to 0 when the bank BANK pulses its done event; a write in that cycle wins.
  // ---------------------------------------------------------------------------------------------
  bit inj_race = 0;  // pulse both done events of inj_race_bank in the cycle of the next write
  int inj_race_bank = 0;

  // The core performs an access at the edge after a negative edge where a request is offered
  // and the response register is empty; the done pulses are driven for exactly that edge.
  always @(negedge clk) begin
    if (inj_race && dut.u_core.req_valid_i && dut.u_core.req_ready_o &&
        dut.u_core.req_write_i) begin
      inj_race = 0;
      status.evt_inj_tag_done  = 4'(1 << inj_race_bank);
      status.evt_inj_data_done = 4'(1 << inj_race_bank);
      @(negedge clk);
      status.evt_inj_tag_done  = '0;
      status.evt_inj_data_done = '0;
    end
  end

  task automatic inj_pulse(input bit tag, input int b);
    @(negedge clk);  // core-domain inputs change away from the core edge
    if (tag) status.evt_inj_tag_done = 4'(1 << b);
    else status.evt_inj_data_done = 4'(1 << b);
    @(negedge clk);
    status.evt_inj_tag_done  = '0;
    status.evt_inj_data_done = '0;
    core_cycles(2);
  endtask

  task automatic inj_expect(input bit [5:0] v, input string what);
    rd_check(ERR_INJ, 32'(v));
    if (cfg.inj_tag_bits !== v[1:0] || cfg.inj_data_bits !== v[3:2] || cfg.inj_bank !== v[5:4])
      fail($sformatf(
           "cfg injection fields %0d/%0d/%0d after %s, expected %0d/%0d/%0d",
           cfg.inj_tag_bits,
           cfg.inj_data_bits,
           cfg.inj_bank,
           what,
           v[1:0],
           v[3:2],
           v[5:4]
           ));
  endtask

  task automatic check_err_inj();
    bit [5:0] v;
    // every field bit is stored; reserved bits read 0
    wr(ERR_INJ, 32'hFFFF_FFFF);
    inj_expect(6'h3F, "write of all ones");
    wr(ERR_INJ, 32'h0000_0000, 4'b1110);  // byte 0 not strobed: no change
    inj_expect(6'h3F, "write without byte 0");
    wr(ERR_INJ, 32'hFFFF_FF00, 4'b0001);
    inj_expect(6'h00, "write of byte 0");
    for (int b = 0; b < NB; b++) begin
      v = {2'(b), 2'd2, 2'd1};
      wr(ERR_INJ, 32'hFFFF_FFC0 | 32'(v));
      inj_expect(v, $sformatf("arming bank %0d", b));
      // done pulses of every other bank index (absent banks too) leave the fields armed
      for (int o = 0; o < AXL_MAX_BANKS; o++) begin
        if (o != b) begin
          inj_pulse(1'b1, o);
          inj_pulse(1'b0, o);
        end
      end
      inj_expect(v, "done pulses of other banks");
      // the selected bank's data done clears DATA_BITS only, its tag done TAG_BITS only
      inj_pulse(1'b0, b);
      inj_expect({2'(b), 2'd0, 2'd1}, "the data done pulse");
      inj_pulse(1'b1, b);
      inj_expect({2'(b), 2'd0, 2'd0}, "the tag done pulse");
      // a write while armed replaces the fields
      wr(ERR_INJ, 32'(6'(v)));
      wr(ERR_INJ, 32'({2'(b), 2'd1, 2'd2}));
      inj_expect({2'(b), 2'd1, 2'd2}, "a write while armed");
      // a write in the cycle of both done pulses wins over them
      inj_race_bank = b;
      inj_race = 1;
      wr(ERR_INJ, 32'({2'(b), 2'd2, 2'd2}));
      if (inj_race) fail("no write seen for the same-cycle done pulses");
      inj_race = 0;
      inj_expect({2'(b), 2'd2, 2'd2}, "a write in the cycle of the done pulses");
      inj_pulse(1'b1, b);
      inj_pulse(1'b0, b);
      inj_expect({2'(b), 2'd0, 2'd0}, "the done pulses after the write");
    end
    wr(ERR_INJ, 32'h0);
    inj_expect(6'h00, "the final write of 0");
  endtask

  task automatic check_err_log_and_irq();
    int pulses;
    // log view
    @(negedge clk);  // core-domain inputs change away from the core edge
    err_log.valid          = 1'b1;
    err_log.first.kind     = AXL_ERR_TAG_UE;
    err_log.first.bank     = AXL_PBANK_IDX_W'(NB - 1);  // a physical bank (3 bits)
    err_log.first.set      = 8'hA7;
    err_log.first.way      = 4'hB;
    err_log.first.word     = 3'h5;
    err_log.first.la       = 34'h2_DEAD_BEEF;
    err_log.first.syndrome = 8'h3C;
    err_log.ce_count       = 16'h1234;
    err_log.ue_count       = 16'h0000;
    err_log.overflow       = 1'b1;
    core_cycles(3);
    rd_check(ERR_STATUS, 32'h0000_0033);
    rd_check(ERR_LOC, {5'h0, 3'h5, 4'h0, 4'hB, 8'hA7, 6'h0, 2'(NB - 1)});
    rd_check(ERR_LA_LO, 32'hDEAD_BEEF);
    rd_check(ERR_LA_HI, 32'h2);
    rd_check(ERR_SYNDROME, 32'h3C);
    rd_check(ERR_COUNT, 32'h0000_1234);
    // clear pulse: exactly one per write of bit 0
    pulses = clear_pulses;
    wr(ERR_CLEAR, 32'h1);
    core_cycles(4);
    if (clear_pulses != pulses + 1)
      fail($sformatf("ERR_CLEAR gave %0d pulses", clear_pulses - pulses));
    wr(ERR_CLEAR, 32'h0);
    wr(ERR_CLEAR, 32'h1, 4'b0000);
    core_cycles(4);
    if (clear_pulses != pulses + 1) fail("ERR_CLEAR without bit 0 pulsed");
    // interrupt from an uncorrectable error, masked
    @(negedge clk);  // core-domain inputs change away from the core edge
    err_log.ue_count = 16'd1;

    core_cycles(4);
    rd_check(IRQ_STATUS, 32'h1);
    if (irq_err !== 1'b0) fail("irq_err high while disabled");
    wr(IRQ_ENABLE, 32'hFFFF_FFFF);
    // bits 2 and 3 (list prefetcher) exist with list contexts
    rd_check(IRQ_ENABLE, (Cfg.num_lpf_ctx != 0) ? 32'hF : 32'h3);
    core_cycles(2);
    if (irq_err !== 1'b1) fail("irq_err low while status and enable are set");
    if (irq_maint !== 1'b0) fail("irq_maint high without maintenance status");
    // write one to clear; a zero bit keeps its status
    wr(IRQ_CLEAR, 32'h0);
    rd_check(IRQ_STATUS, 32'h1);
    wr(IRQ_CLEAR, 32'h1);
    rd_check(IRQ_STATUS, 32'h0);
    core_cycles(2);
    if (irq_err !== 1'b0) fail("irq_err high after clear");
    // a correctable error does not interrupt
    @(negedge clk);  // core-domain inputs change away from the core edge
    err_log.ce_count = 16'h1235;
    core_cycles(4);
    rd_check(IRQ_STATUS, 32'h0);
    // next uncorrectable error sets it again, disabling drops the line
    @(negedge clk);  // core-domain inputs change away from the core edge
    err_log.ue_count = 16'd2;
    core_cycles(4);
    if (irq_err !== 1'b1) fail("irq_err low after a second uncorrectable error");
    wr(IRQ_ENABLE, 32'h0);
    core_cycles(2);
    if (irq_err !== 1'b0) fail("irq_err high after disable");
    rd_check(IRQ_STATUS, 32'h1);
    wr(IRQ_CLEAR, 32'h3);
    rd_check(IRQ_STATUS, 32'h0);
    // after a log clear the counter restarts from zero: its first error still interrupts
    wr(IRQ_ENABLE, 32'h1);
    wr(ERR_CLEAR, 32'h1);
    @(negedge clk);  // core-domain inputs change away from the core edge
    err_log.ue_count = 16'd0;
    core_cycles(4);
    rd_check(IRQ_STATUS, 32'h0);
    @(negedge clk);  // core-domain inputs change away from the core edge
    err_log.ue_count = 16'd1;
    core_cycles(4);
    rd_check(IRQ_STATUS, 32'h1);
    if (irq_err !== 1'b1) fail("irq_err low after an error following a log clear");
    wr(IRQ_CLEAR, 32'h1);
    wr(IRQ_ENABLE, 32'h0);
    @(negedge clk);  // core-domain inputs change away from the core edge
    err_log = '0;
    core_cycles(2);
  endtask

  task automatic check_counters();
    bit [31:0] h;
    bit [31:0] m;
    bit [31:0] e;
    evt_on = 1;
    core_cycles(500);
    evt_on = 0;
    core_cycles(3);
    rd_check(HIT_COUNT, 32'(exp_hit));
    rd_check(MISS_COUNT, 32'(exp_miss));
    rd_check(EVICT_COUNT, 32'(exp_evict));
    rd_check(PF_ISSUED_COUNT, 32'(exp_pf_issued));
    rd_check(PF_USEFUL_COUNT, 32'(exp_pf_useful));
    rd_check(PF_LATE_COUNT, 32'(exp_pf_late));
    rd_check(PF_DROP_COUNT, 32'(exp_pf_drop));
    if (exp_hit == 0 || exp_pf_late == 0) fail("no events generated");
    if (NB > 1 && exp_pf_drop == 0) fail("no dropped-event counts generated");
    // any write clears a prefetch counter, the others keep counting
    wr(PF_ISSUED_COUNT, 32'h0);
    wr(PF_USEFUL_COUNT, 32'hFFFF_FFFF, 4'b0000);
    wr(PF_DROP_COUNT, 32'h1234_5678, 4'b1000);
    rd_check(PF_ISSUED_COUNT, 32'h0);
    rd_check(PF_USEFUL_COUNT, 32'h0);
    rd_check(PF_LATE_COUNT, 32'(exp_pf_late));
    rd_check(PF_DROP_COUNT, 32'h0);
    wr(PF_LATE_COUNT, 32'h0);
    rd_check(PF_LATE_COUNT, 32'h0);
    wr(HIT_COUNT, 32'h0);
    wr(MISS_COUNT, 32'hFFFF_FFFF, 4'b0001);
    rd_check(HIT_COUNT, 32'h0);
    rd_check(MISS_COUNT, 32'h0);
    rd_check(EVICT_COUNT, 32'(exp_evict));
    // counting while APB accesses run
    exp_hit = 0;
    evt_on = 1;
    rd_val(HIT_COUNT, h);
    rd_val(MISS_COUNT, m);
    rd_val(EVICT_COUNT, e);
    evt_on = 0;
    core_cycles(3);
    rd_check(HIT_COUNT, 32'(exp_hit));
    if (h > 32'(exp_hit)) fail("HIT_COUNT read mid-run above the final count");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Maintenance command registers: MAINT_CMD KIND [1:0], SCOPE [3:2], PART [6:4], PUSH [31];
  // START/END LO [31:0], HI [7:0]; SET_WAY SET [7:0], WAY [19:16], BANK [25:24] masked to the
  // configuration. A push queues {fields as written, START, END, SET_WAY}; refused (PSLVERR,
  // nothing stored or queued) while the queue is not ready or with KIND 3.
  // ---------------------------------------------------------------------------------------------
  task automatic expect_push(input bit [1:0] kind, input bit [1:0] scope, input bit [2:0] part,
                             input bit [39:0] start_pa, input bit [39:0] end_pa,
                             input bit [31:0] set_way, input string what);
    axl_mnt_cmd_t c;
    core_cycles(3);
    if (pushed.size() != 1) begin
      fail($sformatf("%s: %0d pushes, expected 1", what, pushed.size()));
      pushed.delete();
      return;
    end
    c = pushed.pop_front();
    if (c.kind !== axl_mnt_kind_e'(kind)) fail($sformatf("%s: kind %0d", what, c.kind));
    if (c.scope !== axl_mnt_scope_e'({1'b0, scope}))
      fail($sformatf("%s: scope %0d", what, c.scope));
    if (c.part !== part) fail($sformatf("%s: part %0d", what, c.part));
    if (c.start_pa !== start_pa) fail($sformatf("%s: start 0x%010h", what, c.start_pa));
    if (c.end_pa !== end_pa) fail($sformatf("%s: end 0x%010h", what, c.end_pa));
    if (c.set !== set_way[7:0] || c.way !== set_way[19:16] || c.bank !== set_way[25:24])
      fail($sformatf("%s: set/way/bank %0d/%0d/%0d", what, c.set, c.way, c.bank));
    if (c.zero !== 1'b0) fail($sformatf("%s: zero set", what));
  endtask

  task automatic expect_no_push(input string what);
    core_cycles(3);
    if (pushed.size() != 0) fail($sformatf("%s: %0d unexpected pushes", what, pushed.size()));
    pushed.delete();
  endtask

  task automatic check_maint();
    bit [39:0] st;
    bit [39:0] en;
    bit [31:0] sw;
    mnt_cmd_ready = 1'b1;
    // range registers: every bit of LO, HI [7:0]; strobes
    wr(MAINT_START_LO, 32'hFFFF_FFFF);
    wr(MAINT_START_HI, 32'hFFFF_FFFF);
    rd_check(MAINT_START_LO, 32'hFFFF_FFFF);
    rd_check(MAINT_START_HI, 32'h0000_00FF);
    wr(MAINT_START_LO, 32'h1234_5640, 4'b0011);
    rd_check(MAINT_START_LO, 32'hFFFF_5640);
    wr(MAINT_START_LO, 32'h1234_5640);
    wr(MAINT_START_HI, 32'h0000_00A5);
    wr(MAINT_END_LO, 32'h8765_4321);
    wr(MAINT_END_HI, 32'hFFFF_FF5A, 4'b0001);
    rd_check(MAINT_END_LO, 32'h8765_4321);
    rd_check(MAINT_END_HI, 32'h0000_005A);
    st = {8'hA5, 32'h1234_5640};
    en = {8'h5A, 32'h8765_4321};
    // set, way and bank fields, masked to the configuration
    wr(MAINT_SET_WAY, 32'hFFFF_FFFF);
    rd_check(MAINT_SET_WAY, SetWayMask);
    sw = 32'h0103_0025 & SetWayMask;
    wr(MAINT_SET_WAY, 32'h0103_0025);
    rd_check(MAINT_SET_WAY, sw);
    // fields without PUSH: stored, nothing queued
    wr(MAINT_CMD, 32'h7FFF_FF76);
    rd_check(MAINT_CMD, 32'h0000_0076);
    expect_no_push("MAINT_CMD write without PUSH");
    // push: the fields as written with the range and set/way registers
    wr(MAINT_CMD, 32'h8000_0025);  // clean and invalidate, scope 1, partition 2
    rd_check(MAINT_CMD, 32'h0000_0025);
    expect_push(2'd1, 2'd1, 3'd2, st, en, sw, "push of a set and way command");
    wr(MAINT_CMD, 32'h8000_000E);  // clean and invalidate, whole cache
    expect_push(2'd2, 2'd3, 3'd0, st, en, sw, "push of a whole-cache command");
    wr(MAINT_CMD, 32'h8000_0000, 4'b1000);  // PUSH alone: the stored fields
    expect_push(2'd2, 2'd3, 3'd0, st, en, sw, "push with byte 3 only");
    wr(MAINT_CMD, 32'h8000_0031, 4'b0111);  // PUSH not strobed: no push, fields stored
    rd_check(MAINT_CMD, 32'h0000_0031);
    expect_no_push("PUSH without its strobe");
    // reserved kind: refused, fields unchanged
    wr(MAINT_CMD, 32'h8000_0003, 4'hF, 1'b1);
    rd_check(MAINT_CMD, 32'h0000_0031);
    expect_no_push("push of the reserved kind");
    wr(MAINT_CMD, 32'h8000_0003, 4'b1000);  // stored kind 1: accepted
    expect_push(2'd1, 2'd0, 3'd3, st, en, sw, "push of the stored fields");
    // queue full: refused, fields unchanged
    @(negedge clk);
    mnt_cmd_ready = 1'b0;
    core_cycles(2);
    wr(MAINT_CMD, 32'h8000_0046, 4'hF, 1'b1);
    rd_check(MAINT_CMD, 32'h0000_0031);
    expect_no_push("push while the queue is full");
    wr(MAINT_CMD, 32'h0000_0046);  // without PUSH it is taken
    rd_check(MAINT_CMD, 32'h0000_0046);
    @(negedge clk);
    mnt_cmd_ready = 1'b1;
    core_cycles(2);
    wr(MAINT_CMD, 32'h8000_0000, 4'b1000);
    expect_push(2'd2, 2'd1, 3'd4, st, en, sw, "push after the queue has room");
    // MAINT_STATUS view: QUEUED [2:0], BUSY [8], WB_ERR [9], RUN_KIND [13:12],
    // RUN_SCOPE [18:16], DONE_COUNT [31:24]
    @(negedge clk);
    status.mnt.queued    = 3'd4;
    status.mnt.busy      = 1'b1;
    status.mnt.wb_err    = 1'b1;
    status.mnt.run_kind  = AXL_MNT_CLEAN_INV;
    status.mnt.run_scope = AXL_MNT_SCOPE_TOP_WAYS;
    status.mnt.done_cnt  = 8'hC3;
    core_cycles(2);
    rd_check(MAINT_STATUS, 32'hC304_2304);
    @(negedge clk);
    status.mnt = '0;
    core_cycles(2);
    rd_check(MAINT_STATUS, 32'h0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // SP_WAYS [4:0]: a write with PSTRB[0] requests a change (one sp_req pulse with the count);
  // refused while SP_STATUS.BUSY or above ways minus one. SP_STATUS: OPEN_WAYS [4:0],
  // BUSY [8], REQ_WAYS [20:16] from partition control.
  // ---------------------------------------------------------------------------------------------
  task automatic expect_sp_req(input int unsigned k, input string what);
    core_cycles(3);
    if (sp_reqs.size() != 1) fail($sformatf("%s: %0d requests, expected 1", what, sp_reqs.size()));
    else if (sp_reqs[0] != k) fail($sformatf("%s: request of %0d ways", what, sp_reqs[0]));
    sp_reqs.delete();
  endtask

  task automatic expect_no_sp_req(input string what);
    core_cycles(3);
    if (sp_reqs.size() != 0) fail($sformatf("%s: %0d unexpected requests", what, sp_reqs.size()));
    sp_reqs.delete();
  endtask

  task automatic check_sp();
    int unsigned top;
    top = Cfg.num_ways - 1;
    wr(SP_WAYS, 32'hFFFF_FFE1);
    rd_check(SP_WAYS, 32'h1);
    expect_sp_req(1, "SP_WAYS write of 1");
    wr(SP_WAYS, 32'(top));
    rd_check(SP_WAYS, 32'(top));
    expect_sp_req(top, "SP_WAYS write of ways minus one");
    wr(SP_WAYS, 32'(top + 1), 4'hF, 1'b1);
    wr(SP_WAYS, 32'h1F, 4'b0001, 1'b1);
    rd_check(SP_WAYS, 32'(top));
    expect_no_sp_req("SP_WAYS writes above ways minus one");
    wr(SP_WAYS, 32'h0, 4'b1110);  // no PSTRB[0]: nothing changes
    rd_check(SP_WAYS, 32'(top));
    expect_no_sp_req("SP_WAYS write without byte 0");
    // busy: refused, nothing changes
    @(negedge clk);
    status.sp.busy     = 1'b1;
    status.sp.cur_ways = 5'(top);
    status.sp.req_ways = 5'd1;
    core_cycles(2);
    wr(SP_WAYS, 32'h0, 4'hF, 1'b1);
    wr(SP_WAYS, 32'h0, 4'b1110, 1'b1);
    rd_check(SP_WAYS, 32'(top));
    expect_no_sp_req("SP_WAYS writes while busy");
    rd_check(SP_STATUS, 32'h0001_0100 | 32'(top));
    @(negedge clk);
    status.sp.busy = 1'b0;
    core_cycles(2);
    rd_check(SP_STATUS, 32'h0001_0000 | 32'(top));
    wr(SP_WAYS, 32'h0);
    rd_check(SP_WAYS, 32'h0);
    expect_sp_req(0, "SP_WAYS write of 0");
    @(negedge clk);
    status.sp = '0;
    core_cycles(2);
    rd_check(SP_STATUS, 32'h0);
    if (cfg.sp_ways !== '0 || cfg.sp_alloc_off !== '0) fail("cfg sp fields not driven 0");
  endtask

  // SCRUB_INTERVAL [15:0] drives cfg.scrub_interval; SCRUB_PASS_COUNT [15:0] from the scrubber.
  task automatic check_scrub();
    wr(SCRUB_INTERVAL, 32'hFFFF_FFFF);
    rd_check(SCRUB_INTERVAL, 32'h0000_FFFF);
    if (cfg.scrub_interval !== 16'hFFFF) fail("cfg scrub_interval after write of all ones");
    wr(SCRUB_INTERVAL, 32'h0000_0012, 4'b0001);
    rd_check(SCRUB_INTERVAL, 32'h0000_FF12);
    wr(SCRUB_INTERVAL, 32'h0000_0000);
    rd_check(SCRUB_INTERVAL, 32'h0);
    if (cfg.scrub_interval !== 16'h0) fail("cfg scrub_interval after write of 0");
    @(negedge clk);
    status.scrub_pass = 16'hBEEF;
    core_cycles(2);
    rd_check(SCRUB_PASS_COUNT, 32'h0000_BEEF);
    @(negedge clk);
    status.scrub_pass = '0;
    core_cycles(2);
  endtask

  // IRQ_STATUS.MAINT from the engine's and partition control's done pulses.
  task automatic done_pulse(input bit split);
    @(negedge clk);
    if (split) status.sp.done = 1'b1;
    else status.mnt.done = 1'b1;
    @(negedge clk);
    status.sp.done  = 1'b0;
    status.mnt.done = 1'b0;
    core_cycles(2);
  endtask

  task automatic check_maint_irq();
    rd_check(IRQ_STATUS, 32'h0);
    done_pulse(1'b0);
    rd_check(IRQ_STATUS, 32'h2);
    if (irq_maint !== 1'b0) fail("irq_maint high while disabled");
    wr(IRQ_ENABLE, 32'h2);
    core_cycles(2);
    if (irq_maint !== 1'b1) fail("irq_maint low with status and enable set");
    if (irq_err !== 1'b0) fail("irq_err high without error status");
    wr(IRQ_CLEAR, 32'h1);
    rd_check(IRQ_STATUS, 32'h2);
    wr(IRQ_CLEAR, 32'h2);
    rd_check(IRQ_STATUS, 32'h0);
    core_cycles(2);
    if (irq_maint !== 1'b0) fail("irq_maint high after clear");
    done_pulse(1'b1);
    rd_check(IRQ_STATUS, 32'h2);
    core_cycles(2);
    if (irq_maint !== 1'b1) fail("irq_maint low after a split done pulse");
    wr(IRQ_CLEAR, 32'h2);
    wr(IRQ_ENABLE, 32'h0);
    rd_check(IRQ_STATUS, 32'h0);
  endtask

  // PART_HIT_COUNTi / PART_MISS_COUNTi against the test's own sums; any write clears.
  task automatic check_part_counters();
    foreach (exp_part_hit[i]) begin
      exp_part_hit[i]  = 0;
      exp_part_miss[i] = 0;
    end
    for (int i = 0; i < 8; i++) begin
      wr(PART_HIT_COUNT0 + 12'(4 * i), 32'h0);
      wr(PART_MISS_COUNT0 + 12'(4 * i), 32'hFFFF_FFFF, 4'b0000);
    end
    for (int i = 0; i < 8; i++) begin
      rd_check(PART_HIT_COUNT0 + 12'(4 * i), 32'h0);
      rd_check(PART_MISS_COUNT0 + 12'(4 * i), 32'h0);
    end
    evt_on = 1;
    core_cycles(400);
    evt_on = 0;
    core_cycles(3);
    for (int i = 0; i < 8; i++) begin
      rd_check(PART_HIT_COUNT0 + 12'(4 * i), 32'(exp_part_hit[i]));
      rd_check(PART_MISS_COUNT0 + 12'(4 * i), 32'(exp_part_miss[i]));
    end
    if (exp_part_hit[Cfg.num_parts-1] == 0) fail("no hits generated in the last partition");
    wr(PART_HIT_COUNT0 + 12'(4 * (Cfg.num_parts - 1)), 32'h0, 4'b0100);
    rd_check(PART_HIT_COUNT0 + 12'(4 * (Cfg.num_parts - 1)), 32'h0);
    rd_check(PART_MISS_COUNT0 + 12'(4 * (Cfg.num_parts - 1)), 32'(exp_part_miss[Cfg.num_parts-1]));
  endtask

  task automatic do_run(realtime half);
    pclk_half = half;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    status = '0;
    status.bank_init_done = 4'b1111;
    mnt_cmd_ready = 1'b1;
    pushed.delete();
    sp_reqs.delete();
    err_log = '0;
    evt_on = 0;
    exp_hit = 0;
    exp_miss = 0;
    exp_evict = 0;
    exp_pf_issued = 0;
    exp_pf_useful = 0;
    exp_pf_late = 0;
    exp_pf_drop = 0;
    rst_n = 1'b0;
    presetn = 1'b0;
    #(20.0);
    check_cfg_reset();
    @(posedge clk);
    #0.4 rst_n = 1'b1;
    @(posedge pclk);
    #0.4 presetn = 1'b1;
    repeat (3) @(posedge pclk);
    check_cfg_reset();
    check_reset_values();
    check_status();
    check_rw();
    check_err_inj();
    check_slverr();
    check_err_log_and_irq();
    check_counters();
    check_maint();
    check_sp();
    check_scrub();
    check_maint_irq();
    check_part_counters();
    $display("run %0d (APB period %0.1f ns, core 2.0 ns) done, %0d errors so far", run_idx,
             2.0 * half, errors);
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED tb_axl_regs (%s): watchdog after %0d core cycles", Preset,
             WatchdogCycles);
    $finish;
  end

  initial begin
    run_idx = 0;
    do_run(5.15);  // APB 10.3 ns
    run_idx = 1;
    do_run(1.55);  // APB 3.1 ns
    if (errors == 0) $display("TEST PASSED tb_axl_regs (%s)", Preset);
    else $display("TEST FAILED tb_axl_regs (%s): %0d errors", Preset, errors);
    $finish;
  end

endmodule
