// -----------------------------------------------------------------------------------------------
// axl_tb_top -- top-level testbench of Axial-L2C.
// Function : instantiates axl_l2c with the preset named by the AXL_PRESET define, one AXI
//            interface per requester port (port width of the preset) and per manager port
//            (memory width), the APB interface, AXI protocol checkers on every port and the APB
//            checker; generates the core clock (2.0 ns), the APB clock (10.3 ns) and both
//            active-low resets (asserted asynchronously at time zero, released after a few
//            cycles; rst_ni or presetn_i is asserted again on a test's request, each alone);
//            observes the interrupts;
//            counts write merge buffer events of every bank for the merge test (a cover block
//            that probes the bank hierarchy and drives nothing) and, for the race test, writes
//            entering a bank between the fill beats of their line; for the bandwidth regulation
//            tests, MSHRs held per bank and partition (with the quota assertion) and the
//            regulation state's window starts; builds the environment and runs the test named
//            by +TEST=<name>.
// Latency  : none.
// Handshake: the test prints the final TEST PASSED / TEST FAILED line and calls $finish.
// -----------------------------------------------------------------------------------------------
// Bank b of the design, for the probes of the cover blocks below
`define AXL_TB_BANK(b) u_dut.u_banks.gen_bank[b].u_bank

module axl_tb_top;
  timeunit 1ns; timeprecision 1ps;

  import axl_pkg::*;
  import axl_dv_pkg::*;

  localparam axl_cfg_t Cfg = axl_preset(`AXL_PRESET);
  localparam int NPT = int'(Cfg.num_ports);
  localparam int DW = int'(Cfg.port_data_w);
  localparam int NMT = int'(Cfg.num_mports);
  localparam int MW = int'(Cfg.mem_data_w);
  // Outstanding limits of a manager port: the MSHRs and write-back tracker entries of its banks
  // (a write-back's data slot is released at its last W beat, its tracker entry at its B)
  localparam int BPM = int'(Cfg.num_banks / Cfg.num_mports);
  localparam int MGR_MAX_RD = int'(Cfg.num_mshr) * BPM;
  localparam int MGR_MAX_WR = int'(axl_wb_trk(Cfg)) * BPM;

  localparam realtime CLK_HALF = 1.0ns;  // core clock 500 MHz
  localparam realtime PCLK_HALF = 5.15ns;  // APB clock about 97 MHz, unrelated to the core
  localparam int RST_CYCLES = 5;  // reset length at time zero

  // Clocks and resets
  logic clk;
  logic pclk;
  logic por_n;
  logic apb_por_n;
  logic rst_n;
  logic presetn;
  logic irq_err;
  logic irq_maint;
  // Way power interface (acknowledges from the power controller model below) and bank
  // fuses (none disabled until a fuse setting drives them)
  localparam int NWT = int'(Cfg.num_ways);
  localparam int NPBT = int'(axl_pbanks(Cfg));
  localparam int NLBT = int'(Cfg.num_banks);
  logic [NWT-1:0]  pwr_ret_req;
  logic [NWT-1:0]  pwr_off_req;
  logic [NWT-1:0]  pwr_ret_ack;
  logic [NWT-1:0]  pwr_off_ack;
  logic            fuse_valid;
  logic [NPBT-1:0] fuse_bank_dis;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(3.7ns);
    forever #(PCLK_HALF) pclk = ~pclk;
  end

  // Power-on reset: asserted just after time zero, released between clock edges a few cycles
  // later. Two-state simulation starts every variable at a random value, so the resets are
  // driven high first and low 1 ps later: every asynchronously reset flop (the reset
  // synchronizers included) then sees a falling edge before the first clock edge.
  initial begin
    por_n = 1'b1;
    apb_por_n = 1'b1;
    #(1ps);
    por_n = 1'b0;
    apb_por_n = 1'b0;
    #(2 * CLK_HALF * RST_CYCLES + 0.3ns - 1ps);
    por_n = 1'b1;
    #(2 * PCLK_HALF * 2);
    apb_por_n = 1'b1;
  end

  // presetn_i: power-on reset, or a test's reset of the APB domain alone (asserted and released
  // asynchronously to both clocks)
  assign presetn = apb_por_n && !g_preset_req;

  // rst_ni: power-on reset, or a test's reset under traffic (asserted asynchronously)
  assign rst_n = por_n && !g_rst_req;

  always @(posedge clk) g_cycle <= g_cycle + 1;

  // Interrupt levels and their rising edges, counted out of reset only (before the first reset
  // the outputs hold their random initial state)
  always @(posedge clk) begin
    if (rst_n === 1'b1 && irq_err === 1'b1 && !g_irq_err) g_irq_err_rises <= g_irq_err_rises + 1;
    if (rst_n === 1'b1 && irq_maint === 1'b1 && !g_irq_maint) begin
      g_irq_maint_rises <= g_irq_maint_rises + 1;
    end
    g_irq_err <= (rst_n === 1'b1) && (irq_err === 1'b1);
    g_irq_maint <= (rst_n === 1'b1) && (irq_maint === 1'b1);
  end

  // Interfaces
  axl_axi_if #(
    .DW(DW),
    .IDW(AXL_ID_W),
    .UW(AXL_USER_W)
  ) s_if[NPT] (
    .clk  (clk),
    .rst_n(rst_n)
  );
  axl_axi_if #(
    .DW(MW),
    .IDW(AXL_MEM_ID_W),
    .UW(AXL_MEM_USER_W)
  ) m_if[NMT] (
    .clk  (clk),
    .rst_n(rst_n)
  );
  axl_apb_if apb_if (
    .pclk   (pclk),
    .presetn(presetn)
  );

  virtual axl_axi_if #(PDW, 6, 5) s_vif[NP];
  virtual axl_axi_if #(MDW, 6, 3) m_vif[NM];

  for (genvar p = 0; p < NPT; p++) begin : g_s_vif
    initial s_vif[p] = s_if[p];
  end
  for (genvar m = 0; m < NMT; m++) begin : g_m_vif
    initial m_vif[m] = m_if[m];
  end

  // Requester ports: packed arrays of the top level, one element per interface
  logic [NPT-1:0]                 s_awvalid;
  logic [NPT-1:0][AXL_ID_W-1:0] s_awid;
  logic [NPT-1:0][AXL_PA_W-1:0] s_awaddr;
  logic [NPT-1:0][8-1:0] s_awlen;
  logic [NPT-1:0][3-1:0] s_awsize;
  logic [NPT-1:0][2-1:0] s_awburst;
  logic [NPT-1:0]                 s_awlock;
  logic [NPT-1:0][4-1:0] s_awcache;
  logic [NPT-1:0][3-1:0] s_awprot;
  logic [NPT-1:0][4-1:0] s_awqos;
  logic [NPT-1:0][AXL_USER_W-1:0] s_awuser;
  logic [NPT-1:0][6-1:0] s_awatop;
  logic [NPT-1:0]                 s_wvalid;
  logic [NPT-1:0][DW-1:0] s_wdata;
  logic [NPT-1:0][DW/8-1:0] s_wstrb;
  logic [NPT-1:0]                 s_wlast;
  logic [NPT-1:0]                 s_bready;
  logic [NPT-1:0]                 s_arvalid;
  logic [NPT-1:0][AXL_ID_W-1:0] s_arid;
  logic [NPT-1:0][AXL_PA_W-1:0] s_araddr;
  logic [NPT-1:0][8-1:0] s_arlen;
  logic [NPT-1:0][3-1:0] s_arsize;
  logic [NPT-1:0][2-1:0] s_arburst;
  logic [NPT-1:0]                 s_arlock;
  logic [NPT-1:0][4-1:0] s_arcache;
  logic [NPT-1:0][3-1:0] s_arprot;
  logic [NPT-1:0][4-1:0] s_arqos;
  logic [NPT-1:0][AXL_USER_W-1:0] s_aruser;
  logic [NPT-1:0]                 s_rready;
  logic [NPT-1:0]                 s_awready;
  logic [NPT-1:0]                 s_wready;
  logic [NPT-1:0]                 s_bvalid;
  logic [NPT-1:0][AXL_ID_W-1:0] s_bid;
  logic [NPT-1:0][2-1:0] s_bresp;
  logic [NPT-1:0]                 s_arready;
  logic [NPT-1:0]                 s_rvalid;
  logic [NPT-1:0][AXL_ID_W-1:0] s_rid;
  logic [NPT-1:0][DW-1:0] s_rdata;
  logic [NPT-1:0][2-1:0] s_rresp;
  logic [NPT-1:0]                 s_rlast;
  // Manager ports
  logic [NMT-1:0]                 m_awvalid;
  logic [NMT-1:0][AXL_MEM_ID_W-1:0] m_awid;
  logic [NMT-1:0][AXL_PA_W-1:0] m_awaddr;
  logic [NMT-1:0][8-1:0] m_awlen;
  logic [NMT-1:0][3-1:0] m_awsize;
  logic [NMT-1:0][2-1:0] m_awburst;
  logic [NMT-1:0]                 m_awlock;
  logic [NMT-1:0][4-1:0] m_awcache;
  logic [NMT-1:0][3-1:0] m_awprot;
  logic [NMT-1:0][4-1:0] m_awqos;
  logic [NMT-1:0][AXL_MEM_USER_W-1:0] m_awuser;
  logic [NMT-1:0]                 m_wvalid;
  logic [NMT-1:0][MW-1:0] m_wdata;
  logic [NMT-1:0][MW/8-1:0] m_wstrb;
  logic [NMT-1:0]                 m_wlast;
  logic [NMT-1:0]                 m_wuser;
  logic [NMT-1:0]                 m_bready;
  logic [NMT-1:0]                 m_arvalid;
  logic [NMT-1:0][AXL_MEM_ID_W-1:0] m_arid;
  logic [NMT-1:0][AXL_PA_W-1:0] m_araddr;
  logic [NMT-1:0][8-1:0] m_arlen;
  logic [NMT-1:0][3-1:0] m_arsize;
  logic [NMT-1:0][2-1:0] m_arburst;
  logic [NMT-1:0]                 m_arlock;
  logic [NMT-1:0][4-1:0] m_arcache;
  logic [NMT-1:0][3-1:0] m_arprot;
  logic [NMT-1:0][4-1:0] m_arqos;
  logic [NMT-1:0][AXL_MEM_USER_W-1:0] m_aruser;
  logic [NMT-1:0]                 m_rready;
  logic [NMT-1:0]                 m_awready;
  logic [NMT-1:0]                 m_wready;
  logic [NMT-1:0]                 m_bvalid;
  logic [NMT-1:0][AXL_MEM_ID_W-1:0] m_bid;
  logic [NMT-1:0][2-1:0] m_bresp;
  logic [NMT-1:0]                 m_arready;
  logic [NMT-1:0]                 m_rvalid;
  logic [NMT-1:0][AXL_MEM_ID_W-1:0] m_rid;
  logic [NMT-1:0][MW-1:0] m_rdata;
  logic [NMT-1:0][2-1:0] m_rresp;
  logic [NMT-1:0]                 m_rlast;

  for (genvar p = 0; p < NPT; p++) begin : g_s_conn
    assign s_awvalid[p] = s_if[p].awvalid;
    assign s_awid[p] = s_if[p].awid;
    assign s_awaddr[p] = s_if[p].awaddr;
    assign s_awlen[p] = s_if[p].awlen;
    assign s_awsize[p] = s_if[p].awsize;
    assign s_awburst[p] = s_if[p].awburst;
    assign s_awlock[p] = s_if[p].awlock;
    assign s_awcache[p] = s_if[p].awcache;
    assign s_awprot[p] = s_if[p].awprot;
    assign s_awqos[p] = s_if[p].awqos;
    assign s_awuser[p] = s_if[p].awuser;
    assign s_awatop[p] = s_if[p].awatop;
    assign s_wvalid[p] = s_if[p].wvalid;
    assign s_wdata[p] = s_if[p].wdata;
    assign s_wstrb[p] = s_if[p].wstrb;
    assign s_wlast[p] = s_if[p].wlast;
    assign s_bready[p] = s_if[p].bready;
    assign s_arvalid[p] = s_if[p].arvalid;
    assign s_arid[p] = s_if[p].arid;
    assign s_araddr[p] = s_if[p].araddr;
    assign s_arlen[p] = s_if[p].arlen;
    assign s_arsize[p] = s_if[p].arsize;
    assign s_arburst[p] = s_if[p].arburst;
    assign s_arlock[p] = s_if[p].arlock;
    assign s_arcache[p] = s_if[p].arcache;
    assign s_arprot[p] = s_if[p].arprot;
    assign s_arqos[p] = s_if[p].arqos;
    assign s_aruser[p] = s_if[p].aruser;
    assign s_rready[p] = s_if[p].rready;
    assign s_if[p].awready = s_awready[p];
    assign s_if[p].wready = s_wready[p];
    assign s_if[p].bvalid = s_bvalid[p];
    assign s_if[p].bid = s_bid[p];
    assign s_if[p].bresp = s_bresp[p];
    assign s_if[p].arready = s_arready[p];
    assign s_if[p].rvalid = s_rvalid[p];
    assign s_if[p].rid = s_rid[p];
    assign s_if[p].rdata = s_rdata[p];
    assign s_if[p].rresp = s_rresp[p];
    assign s_if[p].rlast = s_rlast[p];
  end

  for (genvar m = 0; m < NMT; m++) begin : g_m_conn
    assign m_if[m].awatop = '0;  // manager ports carry no atomics
    assign m_if[m].awvalid = m_awvalid[m];
    assign m_if[m].awid = m_awid[m];
    assign m_if[m].awaddr = m_awaddr[m];
    assign m_if[m].awlen = m_awlen[m];
    assign m_if[m].awsize = m_awsize[m];
    assign m_if[m].awburst = m_awburst[m];
    assign m_if[m].awlock = m_awlock[m];
    assign m_if[m].awcache = m_awcache[m];
    assign m_if[m].awprot = m_awprot[m];
    assign m_if[m].awqos = m_awqos[m];
    assign m_if[m].awuser = m_awuser[m];
    assign m_if[m].wvalid = m_wvalid[m];
    assign m_if[m].wdata = m_wdata[m];
    assign m_if[m].wstrb = m_wstrb[m];
    assign m_if[m].wlast = m_wlast[m];
    assign m_if[m].wuser = m_wuser[m];
    assign m_if[m].bready = m_bready[m];
    assign m_if[m].arvalid = m_arvalid[m];
    assign m_if[m].arid = m_arid[m];
    assign m_if[m].araddr = m_araddr[m];
    assign m_if[m].arlen = m_arlen[m];
    assign m_if[m].arsize = m_arsize[m];
    assign m_if[m].arburst = m_arburst[m];
    assign m_if[m].arlock = m_arlock[m];
    assign m_if[m].arcache = m_arcache[m];
    assign m_if[m].arprot = m_arprot[m];
    assign m_if[m].arqos = m_arqos[m];
    assign m_if[m].aruser = m_aruser[m];
    assign m_if[m].rready = m_rready[m];
    assign m_awready[m] = m_if[m].awready;
    assign m_wready[m] = m_if[m].wready;
    assign m_bvalid[m] = m_if[m].bvalid;
    assign m_bid[m] = m_if[m].bid;
    assign m_bresp[m] = m_if[m].bresp;
    assign m_arready[m] = m_if[m].arready;
    assign m_rvalid[m] = m_if[m].rvalid;
    assign m_rid[m] = m_if[m].rid;
    assign m_rdata[m] = m_if[m].rdata;
    assign m_rresp[m] = m_if[m].rresp;
    assign m_rlast[m] = m_if[m].rlast;
  end

  axl_l2c #(
    .Preset(`AXL_PRESET)
  ) u_dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .test_en_i(1'b0),
    .s_axi_awvalid_i(s_awvalid),
    .s_axi_awid_i(s_awid),
    .s_axi_awaddr_i(s_awaddr),
    .s_axi_awlen_i(s_awlen),
    .s_axi_awsize_i(s_awsize),
    .s_axi_awburst_i(s_awburst),
    .s_axi_awlock_i(s_awlock),
    .s_axi_awcache_i(s_awcache),
    .s_axi_awprot_i(s_awprot),
    .s_axi_awqos_i(s_awqos),
    .s_axi_awuser_i(s_awuser),
    .s_axi_awatop_i(s_awatop),
    .s_axi_wvalid_i(s_wvalid),
    .s_axi_wdata_i(s_wdata),
    .s_axi_wstrb_i(s_wstrb),
    .s_axi_wlast_i(s_wlast),
    .s_axi_bready_i(s_bready),
    .s_axi_arvalid_i(s_arvalid),
    .s_axi_arid_i(s_arid),
    .s_axi_araddr_i(s_araddr),
    .s_axi_arlen_i(s_arlen),
    .s_axi_arsize_i(s_arsize),
    .s_axi_arburst_i(s_arburst),
    .s_axi_arlock_i(s_arlock),
    .s_axi_arcache_i(s_arcache),
    .s_axi_arprot_i(s_arprot),
    .s_axi_arqos_i(s_arqos),
    .s_axi_aruser_i(s_aruser),
    .s_axi_rready_i(s_rready),
    .s_axi_awready_o(s_awready),
    .s_axi_wready_o(s_wready),
    .s_axi_bvalid_o(s_bvalid),
    .s_axi_bid_o(s_bid),
    .s_axi_bresp_o(s_bresp),
    .s_axi_arready_o(s_arready),
    .s_axi_rvalid_o(s_rvalid),
    .s_axi_rid_o(s_rid),
    .s_axi_rdata_o(s_rdata),
    .s_axi_rresp_o(s_rresp),
    .s_axi_rlast_o(s_rlast),
    .m_axi_awvalid_o(m_awvalid),
    .m_axi_awid_o(m_awid),
    .m_axi_awaddr_o(m_awaddr),
    .m_axi_awlen_o(m_awlen),
    .m_axi_awsize_o(m_awsize),
    .m_axi_awburst_o(m_awburst),
    .m_axi_awlock_o(m_awlock),
    .m_axi_awcache_o(m_awcache),
    .m_axi_awprot_o(m_awprot),
    .m_axi_awqos_o(m_awqos),
    .m_axi_awuser_o(m_awuser),
    .m_axi_wvalid_o(m_wvalid),
    .m_axi_wdata_o(m_wdata),
    .m_axi_wstrb_o(m_wstrb),
    .m_axi_wlast_o(m_wlast),
    .m_axi_wuser_o(m_wuser),
    .m_axi_bready_o(m_bready),
    .m_axi_arvalid_o(m_arvalid),
    .m_axi_arid_o(m_arid),
    .m_axi_araddr_o(m_araddr),
    .m_axi_arlen_o(m_arlen),
    .m_axi_arsize_o(m_arsize),
    .m_axi_arburst_o(m_arburst),
    .m_axi_arlock_o(m_arlock),
    .m_axi_arcache_o(m_arcache),
    .m_axi_arprot_o(m_arprot),
    .m_axi_arqos_o(m_arqos),
    .m_axi_aruser_o(m_aruser),
    .m_axi_rready_o(m_rready),
    .m_axi_awready_i(m_awready),
    .m_axi_wready_i(m_wready),
    .m_axi_bvalid_i(m_bvalid),
    .m_axi_bid_i(m_bid),
    .m_axi_bresp_i(m_bresp),
    .m_axi_arready_i(m_arready),
    .m_axi_rvalid_i(m_rvalid),
    .m_axi_rid_i(m_rid),
    .m_axi_rdata_i(m_rdata),
    .m_axi_rresp_i(m_rresp),
    .m_axi_rlast_i(m_rlast),
    .pclk_i     (pclk),
    .presetn_i  (presetn),
    .psel_i     (apb_if.psel),
    .penable_i  (apb_if.penable),
    .pwrite_i   (apb_if.pwrite),
    .paddr_i    (apb_if.paddr),
    .pwdata_i   (apb_if.pwdata),
    .pstrb_i    (apb_if.pstrb),
    .pprot_i    (apb_if.pprot),
    .prdata_o   (apb_if.prdata),
    .pready_o   (apb_if.pready),
    .pslverr_o  (apb_if.pslverr),
    .irq_err_o  (irq_err),
    .irq_maint_o(irq_maint),
    .pwr_ret_req_o(pwr_ret_req),
    .pwr_ret_ack_i(pwr_ret_ack),
    .pwr_off_req_o(pwr_off_req),
    .pwr_off_ack_i(pwr_off_ack),
    .fuse_valid_i(fuse_valid),
    .fuse_bank_dis_i(fuse_bank_dis)
  );

  // ---------------------------------------------------------------------------------------------
  // SoC power controller model (way power gating): answers the per-way retention and power-off
  // handshakes after a programmable delay, checks the four-phase rules and that no data array
  // access reaches a way whose domain is not ON. The accesses are probed per bank at the data
  // array's access port (address {set, way}). Per bank, the data RAMs' retention and
  // power-down inputs must be the request ports' values (Integration chapter, Power interface,
  // rule 2: the same request flops drive both). The netlist test has no hierarchy to probe.
  // ---------------------------------------------------------------------------------------------
  localparam int NBT = int'(Cfg.num_banks);
  logic [NBT-1:0][NWT-1:0] pwr_acc;
`ifndef AXL_NETLIST
  for (genvar b = 0; b < NBT; b++) begin : g_pwr_acc
    localparam int WayW = (NWT > 1) ? $clog2(NWT) : 1;
    always_comb begin
      pwr_acc[b] = '0;
      if (`AXL_TB_BANK(b).u_arrays.u_data.en_i === 1'b1) begin
        pwr_acc[b][`AXL_TB_BANK(b).u_arrays.u_data.addr_i[WayW-1:0]] = 1'b1;
      end
    end
    logic [NWT-1:0] ram_ret;
    logic [NWT-1:0] ram_pd;
    assign ram_ret = `AXL_TB_BANK(b).u_arrays.u_data.ret_i;
    assign ram_pd  = `AXL_TB_BANK(b).u_arrays.u_data.pd_i;
    a_pwr_ram_inputs :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
                     ram_ret == pwr_ret_req && ram_pd == pwr_off_req)
    else
      $error(
        "bank %0d: data RAM power inputs ret %b pd %b, requests ret %b off %b",
        b,
        ram_ret,
        ram_pd,
        pwr_ret_req,
        pwr_off_req
      );
  end
`else
  assign pwr_acc = '0;
`endif
  axl_pwr_model #(
    .NW(NWT),
    .NB(NBT)
  ) u_pwr_model (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .ret_req_i(pwr_ret_req),
    .ret_ack_o(pwr_ret_ack),
    .off_req_i(pwr_off_req),
    .off_ack_o(pwr_off_ack),
    .acc_i    (pwr_acc)
  );

  // Protocol checkers on every requester and manager port and on APB
  for (genvar i = 0; i < NPT; i++) begin : g_s_chk
    axl_axi_checker #(
      .DW             (DW),
      .IDW            (AXL_ID_W),
      .UW             (AXL_USER_W),
      .MAX_RD         (32),
      .MAX_WR         (16),
      .IS_MANAGER_SIDE(1'b0)
    ) u_chk (
      .clk    (s_if[i].clk),
      .rst_n  (s_if[i].rst_n),
      .awvalid(s_if[i].awvalid),
      .awready(s_if[i].awready),
      .awid   (s_if[i].awid),
      .awaddr (s_if[i].awaddr),
      .awlen  (s_if[i].awlen),
      .awsize (s_if[i].awsize),
      .awburst(s_if[i].awburst),
      .awlock (s_if[i].awlock),
      .awcache(s_if[i].awcache),
      .awprot (s_if[i].awprot),
      .awqos  (s_if[i].awqos),
      .awuser (s_if[i].awuser),
      .awatop (s_if[i].awatop),
      .wvalid (s_if[i].wvalid),
      .wready (s_if[i].wready),
      .wdata  (s_if[i].wdata),
      .wstrb  (s_if[i].wstrb),
      .wlast  (s_if[i].wlast),
      .wuser  (s_if[i].wuser),
      .bvalid (s_if[i].bvalid),
      .bready (s_if[i].bready),
      .bid    (s_if[i].bid),
      .bresp  (s_if[i].bresp),
      .arvalid(s_if[i].arvalid),
      .arready(s_if[i].arready),
      .arid   (s_if[i].arid),
      .araddr (s_if[i].araddr),
      .arlen  (s_if[i].arlen),
      .arsize (s_if[i].arsize),
      .arburst(s_if[i].arburst),
      .arlock (s_if[i].arlock),
      .arcache(s_if[i].arcache),
      .arprot (s_if[i].arprot),
      .arqos  (s_if[i].arqos),
      .aruser (s_if[i].aruser),
      .rvalid (s_if[i].rvalid),
      .rready (s_if[i].rready),
      .rid    (s_if[i].rid),
      .rdata  (s_if[i].rdata),
      .rresp  (s_if[i].rresp),
      .rlast  (s_if[i].rlast)
    );
  end
  for (genvar i = 0; i < NMT; i++) begin : g_m_chk
    axl_axi_checker #(
      .DW             (MW),
      .IDW            (AXL_MEM_ID_W),
      .UW             (AXL_MEM_USER_W),
      .MAX_RD         (MGR_MAX_RD),
      .MAX_WR         (MGR_MAX_WR),
      .IS_MANAGER_SIDE(1'b1)
    ) u_chk (
      .clk    (m_if[i].clk),
      .rst_n  (m_if[i].rst_n),
      .awvalid(m_if[i].awvalid),
      .awready(m_if[i].awready),
      .awid   (m_if[i].awid),
      .awaddr (m_if[i].awaddr),
      .awlen  (m_if[i].awlen),
      .awsize (m_if[i].awsize),
      .awburst(m_if[i].awburst),
      .awlock (m_if[i].awlock),
      .awcache(m_if[i].awcache),
      .awprot (m_if[i].awprot),
      .awqos  (m_if[i].awqos),
      .awuser (m_if[i].awuser),
      .awatop (m_if[i].awatop),
      .wvalid (m_if[i].wvalid),
      .wready (m_if[i].wready),
      .wdata  (m_if[i].wdata),
      .wstrb  (m_if[i].wstrb),
      .wlast  (m_if[i].wlast),
      .wuser  (m_if[i].wuser),
      .bvalid (m_if[i].bvalid),
      .bready (m_if[i].bready),
      .bid    (m_if[i].bid),
      .bresp  (m_if[i].bresp),
      .arvalid(m_if[i].arvalid),
      .arready(m_if[i].arready),
      .arid   (m_if[i].arid),
      .araddr (m_if[i].araddr),
      .arlen  (m_if[i].arlen),
      .arsize (m_if[i].arsize),
      .arburst(m_if[i].arburst),
      .arlock (m_if[i].arlock),
      .arcache(m_if[i].arcache),
      .arprot (m_if[i].arprot),
      .arqos  (m_if[i].arqos),
      .aruser (m_if[i].aruser),
      .rvalid (m_if[i].rvalid),
      .rready (m_if[i].rready),
      .rid    (m_if[i].rid),
      .rdata  (m_if[i].rdata),
      .rresp  (m_if[i].rresp),
      .rlast  (m_if[i].rlast)
    );
  end
  axl_apb_checker u_apb_chk (
    .pclk   (apb_if.pclk),
    .presetn(apb_if.presetn),
    .psel   (apb_if.psel),
    .penable(apb_if.penable),
    .pwrite (apb_if.pwrite),
    .paddr  (apb_if.paddr),
    .pwdata (apb_if.pwdata),
    .pstrb  (apb_if.pstrb),
    .pprot  (apb_if.pprot),
    .prdata (apb_if.prdata),
    .pready (apb_if.pready),
    .pslverr(apb_if.pslverr)
  );

  // With AXL_NETLIST (the netlist test of make gls) u_dut is the synthesized netlist, whose
  // hierarchy the probe and cover blocks below cannot reach: they are left out there.
`ifndef AXL_NETLIST
  // The probes below run over the physical banks (`AXL_TB_BANK(b), b < NPBT) and count each
  // bank's events under the logical bank it carries (pb_lb[b], from the fuse setting as the
  // Bank sparing chapter states it); a physical bank that carries no logical bank is counted
  // nowhere (the bank sparing block checks that it sees nothing).
  int pb_lb[NPBT];
  always @(posedge clk) begin
    for (int b = 0; b < NPBT; b++) pb_lb[b] <= axl_fuse_cfg::lbank_of(b);
  end

  // ---------------------------------------------------------------------------------------------
  // Cover block: counting only. It never drives or checks anything. Write merge buffer events
  // of every bank are not visible on any port, so they are counted here from the bank's S4
  // stage and merge buffer (Bank pipeline chapter, "Write merge buffer"); the merge test
  // requires minimum counts in the bank it loads.
  //   fwd_rd  : a read in S4 whose data array location has a merge buffer entry (newer words
  //             forwarded into the response)
  //   coalesce: a merge buffer insert that merges into the existing entry of its location
  //   clear   : an S3 whole-word write that clears words held by an entry of its location
  //   drain   : an entry drained into the data array
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NPBT; b++) begin : g_cov_wmb
    always @(posedge clk) begin
      if (rst_n === 1'b1 && pb_lb[b] >= 0) begin
        if (
          `AXL_TB_BANK(b).u_back.u_s4.s4_valid_i
          &&
          `AXL_TB_BANK(b).u_back.u_s4.s4_rsp_rd_i
          &&
          `AXL_TB_BANK(b).u_back.u_s4.s4_data_rd_i
          &&
          `AXL_TB_BANK(b).u_back.u_s4.u_wmb.lk_hit_o
          ) begin
          axl_test_merge::cov_fwd_rd[pb_lb[b]]++;
        end
        if (
          `AXL_TB_BANK(b).u_back.u_s4.u_wmb.ins_i
          && (|
          `AXL_TB_BANK(b).u_back.u_s4.u_wmb.ins_match
          )) begin
          axl_test_merge::cov_coalesce[pb_lb[b]]++;
        end
        if (`AXL_TB_BANK(b).u_back.u_s4.u_wmb.clr_i) begin
          for (int e = 0; e < $bits(`AXL_TB_BANK(b).u_back.u_s4.u_wmb.clr_match); e++) begin
            if (
              `AXL_TB_BANK(b).u_back.u_s4.u_wmb.clr_match[e]
              && (|(
              `AXL_TB_BANK(b).u_back.u_s4.u_wmb.wmask_q[e]
              &
              `AXL_TB_BANK(b).u_back.u_s4.u_wmb.clr_wmask_i
              ))) begin
              axl_test_merge::cov_clear[pb_lb[b]]++;
            end
          end
        end
        if (`AXL_TB_BANK(b).u_back.u_s4.u_wmb.drain_i) axl_test_merge::cov_drain[pb_lb[b]]++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Cover block: counting only, for the race test. A write line request entering a bank (the
  // request crossbar to bank link) is counted by how many fill beats of its line's refill in
  // that bank have landed (bank to memory-side manager link: the line of each MSHR index from
  // its refill requests, the beats of that index counted from the first to the last one);
  // requests to lines with no refill in flight are not counted. Between the first and the last
  // beat, the write meets the MSHR while its fill is arriving.
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NPBT; b++) begin : g_cov_fill
    bit [AXL_LA_W-1:0] rf_la  [1 << AXL_MSHR_IDX_W];  // line of the refill of each index
    bit                rf_pend[1 << AXL_MSHR_IDX_W];  // refill requested, last beat not landed
    int                rf_beat[1 << AXL_MSHR_IDX_W];  // beats landed of the refill
    always @(posedge clk) begin
      if (rst_n !== 1'b1 || pb_lb[b] < 0) begin
        foreach (rf_pend[e]) begin
          rf_pend[e] = 1'b0;
          rf_beat[e] = 0;
        end
      end else begin
        // the request of this edge sees the beats that landed at earlier edges
        if (`AXL_TB_BANK(b).req_valid_i && `AXL_TB_BANK(b).req_i.op == AXL_OP_WRITE) begin
          foreach (rf_pend[e]) begin
            if (rf_pend[e] && rf_la[e] ==
              `AXL_TB_BANK(b).req_i.la
              && rf_beat[e] < int'(axl_test_race::MAX_BEATS)) begin
              axl_test_race::cov_wr_beat[pb_lb[b]][rf_beat[e]]++;
            end
          end
        end
        if (`AXL_TB_BANK(b).mem_rd_valid_o && `AXL_TB_BANK(b).mem_rd_ready_i) begin
          rf_la[`AXL_TB_BANK(b).mem_rd_o.mshr] = `AXL_TB_BANK(b).mem_rd_o.la;
          rf_pend[`AXL_TB_BANK(b).mem_rd_o.mshr] = 1'b1;
        end
        if (`AXL_TB_BANK(b).fill_valid_i) begin
          if (`AXL_TB_BANK(b).fill_hdr_i.last) begin
            rf_pend[`AXL_TB_BANK(b).fill_hdr_i.mshr] = 1'b0;
            rf_beat[`AXL_TB_BANK(b).fill_hdr_i.mshr] = 0;
          end else begin
            rf_beat[`AXL_TB_BANK(b).fill_hdr_i.mshr]++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Cover block: the stream prefetcher's stream table (its status outputs, which no register
  // shows yet), copied every cycle for the adaptive-depth test; it drives nothing.
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    axl_test_pf_adapt::pf_valid <= 16'(u_dut.u_prefetcher.stream_valid_o);
    axl_test_pf_adapt::pf_depth <= u_dut.u_prefetcher.stream_depth_o;
  end

  // For the throttle test: each bank's free MSHR count and prefetch MSHR allocations (S3), in
  // the same cycle; it drives nothing.
  for (genvar b = 0; b < NPBT; b++) begin : g_pf_throttle
    always @(posedge clk) begin
      if (pb_lb[b] >= 0) begin
        axl_test_pf_throttle::free_cnt[pb_lb[b]] <= int'(`AXL_TB_BANK(b).mshr_free_cnt);
        axl_test_pf_throttle::pf_alloc[pb_lb[b]] <= `AXL_TB_BANK(b).pf_issued;
        axl_test_pf_throttle::pf_wait[pb_lb[b]] <= `AXL_TB_BANK(b).pf_req_valid_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Cover block: feature cover points (axl_cov_points), counting only. It never drives or checks
  // anything. Per bank, from the bank's boundary and stage signals, which no port shows:
  //   replay cause : an operation pushed into the replay queue, by the event it waits for
  //   MSHR targets : secondary targets (reads and merged writes) an MSHR held when it was freed
  //   ECC events   : data errors where S4 found them (demand access or dirty victim at
  //                  eviction; an error within a few cycles of a scrub grant counts as found by
  //                  the scrubber), the other kinds from the bank's error event links
  //   maintenance  : operations entering the bank (S0 grant of the maintenance link)
  //   races        : a demand operation at S2 to a line that the eviction buffer still holds
  //                  (its dirty victim); a write line request entering the bank within
  //                  CLEAN_NEAR cycles of a clean operation of the same set (either order); a
  //                  victim written into the eviction buffer right after a clean operation of
  //                  one way while a scratchpad split change runs; an uncorrectable data word
  //                  found on a dirty victim at eviction
  // The write-into-fill race is the race test's cover block above (beats landed 1 or more).
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NPBT; b++) begin : g_cov_feat
    localparam int BankBits = int'(axl_bank_bits(Cfg));
    localparam int SetBits = int'(axl_set_bits(Cfg));
    int unsigned tgts[AXL_MAX_MSHR];  // secondary targets of each MSHR index
    longint      clean_at[AXL_MAX_SETS];  // last clean operation of each set
    longint      wr_at[AXL_MAX_SETS];  // last write line request of each set
    longint      way_clean_at;  // last clean operation of one way during a split change
    longint      scrub_at;  // last scrub grant
    int          set_i;
    bit          wb_hit;
    always @(posedge clk) begin
      if (rst_n !== 1'b1) begin
        foreach (clean_at[s]) clean_at[s] = -1000;
        foreach (wr_at[s]) wr_at[s] = -1000;
        way_clean_at = -1000;
        scrub_at = -1000;
      end else if (pb_lb[b] >= 0) begin
        // replay causes
        if (`AXL_TB_BANK(b).u_front.rq_push) begin
          axl_cov_points::replay(int'(`AXL_TB_BANK(b).u_front.rq_wait));
        end
        // secondary targets per MSHR, binned when the MSHR is freed
        if (`AXL_TB_BANK(b).u_miss.alloc_valid) begin
          tgts[`AXL_TB_BANK(b).alloc_idx] = 0;
        end
        if (`AXL_TB_BANK(b).u_miss.tgt_add || `AXL_TB_BANK(b).u_miss.tgt_merge) begin
          tgts[`AXL_TB_BANK(b).u_miss.mrd_idx]++;
        end
        if (`AXL_TB_BANK(b).mshr_free) begin
          axl_cov_points::mshr_targets(int'(tgts[`AXL_TB_BANK(b).s3_op_q.mshr]));
        end
        // ECC data events where S4 found them; other kinds from the error event links
        if (`AXL_TB_BANK(b).scrub_valid_i && `AXL_TB_BANK(b).scrub_ready_o) begin
          scrub_at = g_cycle;
        end
        if (`AXL_TB_BANK(b).u_back.u_s4.data_ue_o || `AXL_TB_BANK(b).u_back.u_s4.data_ce_o) begin
          axl_cov_points::err_event(`AXL_TB_BANK(b).u_back.u_s4.data_ue_o ? 1 : 0,
                                    `AXL_TB_BANK(b).u_back.u_s4.s4_evict_i
                                    ? axl_cov_points::FOUND_EVICTION : (g_cycle - scrub_at <= 6) ?
                                      axl_cov_points::FOUND_SCRUB : axl_cov_points::FOUND_ACCESS);
        end
        for (int s = 0; s < int'(AXL_ERR_SRCS); s++) begin
          if (
            `AXL_TB_BANK(b).err_valid_o[s]
            &&
            `AXL_TB_BANK(b).err_o[s].kind
            != AXL_ERR_DATA_CE &&
            `AXL_TB_BANK(b).err_o[s].kind
            != AXL_ERR_DATA_UE) begin
            axl_cov_points::err_event(int'(`AXL_TB_BANK(b).err_o[s].kind),
                                      (g_cycle - scrub_at <= 6) ? axl_cov_points::FOUND_SCRUB :
                                      axl_cov_points::FOUND_ACCESS);
          end
        end
        // maintenance operations entering the bank
        if (`AXL_TB_BANK(b).mnt_valid_i && `AXL_TB_BANK(b).mnt_ready_o) begin
          axl_cov_points::mnt_op(int'(`AXL_TB_BANK(b).mnt_op_i.kind), int'(
                                 `AXL_TB_BANK(b).mnt_op_i.sel));
          if (`AXL_TB_BANK(b).mnt_op_i.kind != AXL_MNT_INVAL) begin
            set_i = (
            `AXL_TB_BANK(b).mnt_op_i.sel
            == AXL_MNT_BY_LINE) ? int'((
            `AXL_TB_BANK(b).mnt_op_i.la
            >> BankBits) & ((34'd1 << SetBits) - 34'd1)) : int'(
            `AXL_TB_BANK(b).mnt_op_i.set
            );
            if (g_cycle - wr_at[set_i] <= longint'(axl_cov_points::CLEAN_NEAR)) begin
              axl_cov_points::race(axl_cov_points::CR_CLEAN_OVER_WRITES);
            end
            clean_at[set_i] = g_cycle;
            if (`AXL_TB_BANK(b).mnt_op_i.sel == AXL_MNT_BY_WAY && u_dut.unit_status.sp.busy) begin
              way_clean_at = g_cycle;
            end
          end
        end
        if (`AXL_TB_BANK(b).req_valid_i && `AXL_TB_BANK(b).req_i.op == AXL_OP_WRITE) begin
          set_i = int'((`AXL_TB_BANK(b).req_i.la >> BankBits) & ((34'd1 << SetBits) - 34'd1));
          if (g_cycle - clean_at[set_i] <= longint'(axl_cov_points::CLEAN_NEAR)) begin
            axl_cov_points::race(axl_cov_points::CR_CLEAN_OVER_WRITES);
          end
          wr_at[set_i] = g_cycle;
        end
        if (
          `AXL_TB_BANK(b).wb_wr
          && !
          `AXL_TB_BANK(b).wb_wr_merge
          && g_cycle - way_clean_at <= 8) begin
          axl_cov_points::race(axl_cov_points::CR_SP_MOVE_DIRTY);
        end
        // a demand operation at S2 meets its line's dirty victim in the eviction buffer
        if (`AXL_TB_BANK(b).s2_op_q.kind == axl_bank_pkg::AXL_BANK_OP_REQ) begin
          wb_hit = 1'b0;
          for (int e = 0; e < int'(AXL_MAX_WB_TRK); e++) begin
            if (
              `AXL_TB_BANK(b).wb_valid[e]
              && (
              `AXL_TB_BANK(b).wb_la[e]
              ==
              `AXL_TB_BANK(b).s2_op_q.req.la
              )) begin
              wb_hit = 1'b1;
            end
          end
          if (wb_hit) axl_cov_points::race(axl_cov_points::CR_VICTIM_WB_MISS);
        end
        // an uncorrectable data word on a dirty victim, found at its eviction
        if (
          `AXL_TB_BANK(b).u_back.u_s4.s4_valid_i
          &&
          `AXL_TB_BANK(b).u_back.u_s4.s4_evict_i
          &&
          `AXL_TB_BANK(b).u_back.u_s4.data_ue_o
          ) begin
          axl_cov_points::race(axl_cov_points::CR_UE_DIRTY_VICTIM);
        end
      end
    end
  end

  // Cover block: prefetch stream allocations (a stream entry becomes valid) and depth changes
  // of the stream prefetcher's table, and completed scratchpad split changes; counting only.
  bit [AXL_MAX_STREAMS-1:0]                     cov_pf_valid_q;
  bit [AXL_MAX_STREAMS-1:0][AXL_PF_DEPTH_W-1:0] cov_pf_depth_q;
  bit [AXL_WAY_CNT_W-1:0]                       cov_sp_ways_q;
  bit [AXL_WAY_CNT_W-1:0]                       cov_sp_from_q;  // open count before a change
  bit                                           cov_sp_busy_q;
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int s = 0; s < int'(AXL_MAX_STREAMS); s++) begin
        if (u_dut.u_prefetcher.stream_valid_o[s] && !cov_pf_valid_q[s]) begin
          axl_cov_points::pf_stream(0);
        end else if (u_dut.u_prefetcher.stream_valid_o[s] && cov_pf_valid_q[s]) begin
          if (u_dut.u_prefetcher.stream_depth_o[s] > cov_pf_depth_q[s])
            axl_cov_points::pf_stream(1);
          if (u_dut.u_prefetcher.stream_depth_o[s] < cov_pf_depth_q[s])
            axl_cov_points::pf_stream(2);
        end
      end
      // direction: the open count before the change started (a shrink lowers it in the cycle
      // busy rises, a growth at its end) against the count at the done pulse
      if (u_dut.unit_status.sp.busy && !cov_sp_busy_q) cov_sp_from_q <= cov_sp_ways_q;
      if (u_dut.unit_status.sp.done && u_dut.unit_status.sp.cur_ways != cov_sp_from_q) begin
        axl_cov_points::split_done(u_dut.unit_status.sp.cur_ways < cov_sp_from_q);
      end
      cov_pf_valid_q <= u_dut.u_prefetcher.stream_valid_o;
      cov_pf_depth_q <= u_dut.u_prefetcher.stream_depth_o;
      cov_sp_ways_q  <= u_dut.unit_status.sp.cur_ways;
      cov_sp_busy_q  <= u_dut.unit_status.sp.busy;
    end else begin
      cov_pf_valid_q <= '0;
      cov_pf_depth_q <= '0;
      cov_sp_ways_q  <= '0;
      cov_sp_busy_q  <= 1'b0;
      cov_sp_from_q  <= '0;
    end
  end
  // ---------------------------------------------------------------------------------------------
  // Probe for the bandwidth regulation tests (Bandwidth regulation chapter, MSHR quota): the
  // MSHR entries each bank holds per partition (valid entries of the bank's MSHR file by the
  // partition they were allocated with), copied every cycle with their maximum, and a concurrent
  // assertion that no bank holds more for a partition than the quota the test programmed
  // (axl_test_bw_base::quota_set, enabled while quota_on). It drives nothing.
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NPBT; b++) begin : g_bw_mshr
    int unsigned held[AXL_MAX_PARTS];
    int unsigned quota_lim[AXL_MAX_PARTS];
    bit          quota_chk;
    always_comb begin
      for (int p = 0; p < int'(AXL_MAX_PARTS); p++) held[p] = 0;
      for (int i = 0; i < int'(Cfg.num_mshr); i++) begin
        if (`AXL_TB_BANK(b).u_miss.u_mshr.valid_q[i] === 1'b1) begin
          held[int'(`AXL_TB_BANK(b).u_miss.u_mshr.entry_q[i].part)]++;
        end
      end
    end
    always @(posedge clk) begin
      quota_chk <= axl_test_bw_base::quota_on && (rst_n === 1'b1);
      for (int p = 0; p < int'(AXL_MAX_PARTS); p++) begin
        quota_lim[p] <= axl_test_bw_base::quota_set[p];
        if (pb_lb[b] >= 0) begin
          axl_test_bw_base::mshr_held[pb_lb[b]][p] <= held[p];
          if (rst_n === 1'b1 && held[p] > axl_test_bw_base::mshr_held_max[pb_lb[b]][p]) begin
            axl_test_bw_base::mshr_held_max[pb_lb[b]][p] <= held[p];
          end
        end
      end
    end
    for (genvar p = 0; p < int'(AXL_MAX_PARTS); p++) begin : g_part
      a_bw_mshr_quota :
      assert property (@(posedge clk) disable iff (!quota_chk) held[p] <= quota_lim[p])
      else
        $error("bank %0d holds %0d MSHRs of partition %0d, quota %0d", b, held[p], p, quota_lim[p]);
    end
  end

  // Probe of the regulation state link (every bank gets the same state; taken at the bank
  // array's input) and of the physical banks' charge and stop outputs (Bandwidth regulation
  // chapter, Bank and manager links), for the regulation tests and the cover points; it drives
  // nothing. A window's first cycle is three cycles before its win_start pulse (chapter,
  // Timing).
  axl_bw_charge_t [AXL_MAX_PBANKS-1:0]                    cov_bw_chg;
  logic           [AXL_MAX_PBANKS-1:0][AXL_MAX_PARTS-1:0] cov_bw_stop;
  for (genvar b = 0; b < int'(AXL_MAX_PBANKS); b++) begin : g_cov_bw
    if (b < NPBT) begin : g_bank
      assign cov_bw_chg[b]  = `AXL_TB_BANK(b).bw_charge_o;
      assign cov_bw_stop[b] = `AXL_TB_BANK(b).bw_stop_o;
    end else begin : g_none
      assign cov_bw_chg[b]  = '0;
      assign cov_bw_stop[b] = '0;
    end
  end
  bit [AXL_MAX_PARTS-1:0] cov_bw_hold_q;
  bit [AXL_MAX_PARTS-1:0] cov_bw_demote_q;
  bit [AXL_MAX_PARTS-1:0] cov_bw_boost_q;
  bit [AXL_MAX_PBANKS-1:0] cov_bw_stop_q;
  always @(posedge clk) begin
    int unsigned n_chg[AXL_MAX_PARTS];
    if (rst_n === 1'b1) begin
      if (u_dut.u_banks.bw_state_i.win_start === 1'b1) begin
        axl_test_bw_base::win_starts.push_back(g_cycle - 3);
        axl_cov_points::bw_event(axl_cov_points::BW_WIN_START, 0);
      end
      for (int p = 0; p < int'(AXL_MAX_PARTS); p++) begin
        n_chg[p] = 0;
        if (u_dut.u_banks.bw_state_i.hold[p] && !cov_bw_hold_q[p]) begin
          axl_cov_points::bw_event(axl_cov_points::BW_HOLD, p);
        end
        if (u_dut.u_banks.bw_state_i.demote[p] && !cov_bw_demote_q[p]) begin
          axl_cov_points::bw_event(axl_cov_points::BW_DEMOTE, p);
        end
        if (u_dut.u_banks.bw_state_i.boost[p] && !cov_bw_boost_q[p]) begin
          axl_cov_points::bw_event(axl_cov_points::BW_BOOST, p);
        end
      end
      for (int b = 0; b < NPBT; b++) begin
        if (pb_lb[b] < 0) continue;
        if (cov_bw_chg[b].rd) n_chg[cov_bw_chg[b].rd_part]++;
        if (cov_bw_chg[b].wb) n_chg[cov_bw_chg[b].wb_part]++;
        if ((|cov_bw_stop[b]) && !cov_bw_stop_q[b]) begin
          axl_cov_points::bw_event(axl_cov_points::BW_STOP, pb_lb[b]);
        end
        cov_bw_stop_q[b] <= |cov_bw_stop[b];
      end
      for (int p = 0; p < int'(AXL_MAX_PARTS); p++) begin
        if (n_chg[p] > 1) axl_cov_points::bw_event(axl_cov_points::BW_MULTI_CHARGE, p);
      end
      cov_bw_hold_q   <= u_dut.u_banks.bw_state_i.hold;
      cov_bw_demote_q <= u_dut.u_banks.bw_state_i.demote;
      cov_bw_boost_q  <= u_dut.u_banks.bw_state_i.boost;
    end else begin
      cov_bw_hold_q   <= '0;
      cov_bw_demote_q <= '0;
      cov_bw_boost_q  <= '0;
      cov_bw_stop_q   <= '0;
    end
  end

`endif  // AXL_NETLIST

  // ---------------------------------------------------------------------------------------------
  // Bank fuses (Bank sparing chapter). The run's fuse setting (axl_fuse_cfg: +FUSE_DIS=<mask of
  // physical banks> and +FUSE_VALID, or a test's own choice made before reset release) drives
  // fuse_valid_i and fuse_bank_dis_i from time zero, through reset, and stays static after it.
  // Probes at every physical bank's links (`AXL_TB_BANK(b), b < NPBT), driving nothing:
  //   - a physical bank that carries no logical bank under the setting (disabled by the fuses,
  //     or a good bank left over in degraded operation) sees no demand request, write data,
  //     refill, prefetch, maintenance operation, scrub or write-back response (concurrent
  //     assertions, in every test);
  //   - an idle bank (disabled, or good and not needed) is held in reset with its clock gated
  //     (assertion; clock edges counted);
  //   - per physical bank, counts of every kind of operation entering it, and while a test
  //     asks for them the line addresses of its demand requests and its maintenance
  //     operations (axl_test_spare_base), so that the sparing tests can show where each went.
  // ---------------------------------------------------------------------------------------------
  initial axl_fuse_cfg::from_plusargs();
  assign fuse_valid = g_fuse_valid;
  for (genvar b = 0; b < NPBT; b++) begin : g_fuse_pin
    assign fuse_bank_dis[b] = g_fuse_dis[b];
  end

`ifndef AXL_NETLIST
  int spare_up;  // cycles since reset release
  always @(posedge clk) begin
    spare_up <= (rst_n === 1'b1) ? spare_up + 1 : 0;
    if (rst_n === 1'b1 && spare_up == 2) axl_fuse_cfg::take_sample();
  end
  for (genvar b = 0; b < NPBT; b++) begin : g_spare_pb
    bit quiet;  // the bank carries no logical bank (checked from the sixth cycle after reset)
    bit off;  // idle: the bank is held in reset with its clock gated
    always @(posedge clk) begin
      quiet <= (rst_n === 1'b1) && (spare_up >= 5) && (pb_lb[b] < 0);
      off <= (rst_n === 1'b1) && (spare_up >= 5) && (pb_lb[b] < 0);
      if (rst_n === 1'b1) begin
        if (`AXL_TB_BANK(b).req_valid_i === 1'b1) begin
          axl_test_spare_base::n_req[b]++;
          if (pb_lb[b] >= 0) axl_cov_points::spare_req(pb_lb[b] != b);
          if (axl_test_spare_base::rec_on) begin
            axl_test_spare_base::req_la[b].push_back(`AXL_TB_BANK(b).req_i.la);
          end
        end
        if (`AXL_TB_BANK(b).wdata_valid_i === 1'b1) axl_test_spare_base::n_wdata[b]++;
        if (`AXL_TB_BANK(b).fill_valid_i === 1'b1) axl_test_spare_base::n_fill[b]++;
        if (`AXL_TB_BANK(b).pf_req_valid_i === 1'b1 && `AXL_TB_BANK(b).pf_req_ready_o === 1'b1)
          axl_test_spare_base::n_pf[b]++;
        if (`AXL_TB_BANK(b).mnt_valid_i === 1'b1 && `AXL_TB_BANK(b).mnt_ready_o === 1'b1) begin
          axl_test_spare_base::n_mnt[b]++;
          if (axl_test_spare_base::rec_on) begin
            axl_test_spare_base::mnt_rec[b].push_back(`AXL_TB_BANK(b).mnt_op_i);
          end
        end
        if (`AXL_TB_BANK(b).scrub_valid_i === 1'b1 && `AXL_TB_BANK(b).scrub_ready_o === 1'b1)
          axl_test_spare_base::n_scrub[b]++;
        if (`AXL_TB_BANK(b).wb_resp_valid_i === 1'b1) axl_test_spare_base::n_wbresp[b]++;
        if (`AXL_TB_BANK(b).rst_ni === 1'b1) axl_test_spare_base::n_out_rst[b]++;
      end
    end
    // bank clock edges from the 16th cycle after reset release on (past the fuse sample and the
    // map, Integration chapter, Fuse interface)
    wire bank_clk = `AXL_TB_BANK(b).clk_i;
    always @(posedge bank_clk) begin
      if (spare_up >= 16) axl_test_spare_base::n_clk[b]++;
    end
    a_spare_no_req :
    assert property (@(posedge clk) disable iff (!quiet) `AXL_TB_BANK(b).req_valid_i !== 1'b1)
    else $error("physical bank %0d carries no logical bank and got a demand request", b);
    a_spare_no_wdata :
    assert property (@(posedge clk) disable iff (!quiet) `AXL_TB_BANK(b).wdata_valid_i !== 1'b1)
    else $error("physical bank %0d carries no logical bank and got write data", b);
    a_spare_no_fill :
    assert property (@(posedge clk) disable iff (!quiet) `AXL_TB_BANK(b).fill_valid_i !== 1'b1)
    else $error("physical bank %0d carries no logical bank and got a refill beat", b);
    a_spare_no_pf :
    assert property (@(posedge clk) disable iff (!quiet) `AXL_TB_BANK(b).pf_req_valid_i !== 1'b1)
    else $error("physical bank %0d carries no logical bank and got a prefetch", b);
    a_spare_no_mnt :
    assert property (@(posedge clk) disable iff (!quiet) `AXL_TB_BANK(b).mnt_valid_i !== 1'b1)
    else $error("physical bank %0d carries no logical bank and got a maintenance operation", b);
    a_spare_no_scrub :
    assert property (@(posedge clk) disable iff (!quiet) `AXL_TB_BANK(b).scrub_valid_i !== 1'b1)
    else $error("physical bank %0d carries no logical bank and got a scrub", b);
    a_spare_no_wbresp :
    assert property (@(posedge clk) disable iff (!quiet) `AXL_TB_BANK(b).wb_resp_valid_i !== 1'b1)
    else $error("physical bank %0d carries no logical bank and got a write-back response", b);
    a_spare_off_rst :
    assert property (@(posedge clk) disable iff (!off) `AXL_TB_BANK(b).rst_ni !== 1'b1)
    else $error("physical bank %0d is idle and not held in reset", b);
  end
`endif  // AXL_NETLIST

  // Port watchers of the feature cover points, started from their own process so that the
  // test's random sequence does not change with them
  initial begin
    #(0.05ns);
    axl_cov_points::get().start(s_vif);
  end

  // Feature cover points printed when the simulation ends, for the coverage summary
  final begin
    int unsigned fill_race;
    fill_race = 0;
    foreach (axl_test_race::cov_wr_beat[b, k]) begin
      if (k > 0) fill_race += axl_test_race::cov_wr_beat[b][k];
    end
    axl_cov_points::report(fill_race);
  end

  // Test selection
  initial begin
    string        test_name;
    axl_env       env;
    axl_test_base t;
    #(0.1ns);
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("TEST FAILED none: no +TEST=<name> given");
      $finish;
    end
    env = new(s_vif, m_vif, apb_if);
    t = null;
    case (test_name)
      "smoke": begin
        axl_test_smoke x;
        x = new(env);
        t = x;
      end
      "cov_rd_unaligned": begin
        axl_test_cov_rd_unaligned x;
        x = new(env);
        t = x;
      end
      "rand_mixed": begin
        axl_test_rand_mixed x;
        x = new(env);
        t = x;
      end
      "thrash": begin
        axl_test_thrash x;
        x = new(env);
        t = x;
      end
      "mgr_fields": begin
        axl_test_mgr_fields x;
        x = new(env);
        t = x;
      end
      "pf_counters": begin
        axl_test_pf_counters x;
        x = new(env);
        t = x;
      end
      "pf_err": begin
        axl_test_pf_err x;
        x = new(env);
        t = x;
      end
      "reset_traffic": begin
        axl_test_reset_traffic x;
        x = new(env);
        t = x;
      end
      "rand_init": begin
        axl_test_rand_init x;
        x = new(env);
        t = x;
      end
      "err_fixed": begin
        axl_test_err_fixed x;
        x = new(env);
        t = x;
      end
      "err_aperture": begin
        axl_test_err_aperture x;
        x = new(env);
        t = x;
      end
      "err_dram": begin
        axl_test_err_dram x;
        x = new(env);
        t = x;
      end
      "regs": begin
        axl_test_regs x;
        x = new(env);
        t = x;
      end
      "err_log": begin
        axl_test_err_log x;
        x = new(env);
        t = x;
      end
      "ecc": begin
        axl_test_ecc x;
        x = new(env);
        t = x;
      end
      "race": begin
        axl_test_race x;
        x = new(env);
        t = x;
      end
      "race_ue_victim": begin
        axl_test_race_ue_victim x;
        x = new(env);
        t = x;
      end
      "merge": begin
        axl_test_merge x;
        x = new(env);
        t = x;
      end
      // one port's reads of a line in order; aging in the request crossbar
      "rd_order": begin
        axl_test_rd_order x;
        x = new(env);
        t = x;
      end
      "xbar_aging": begin
        axl_test_xbar_aging x;
        x = new(env);
        t = x;
      end
      "xbar_wr_aging": begin
        axl_test_xbar_wr_aging x;
        x = new(env);
        t = x;
      end
      "perf_latency": begin
        axl_test_perf_latency x;
        x = new(env);
        t = x;
      end
      "perf_miss_latency": begin
        axl_test_perf_miss_latency x;
        x = new(env);
        t = x;
      end
      "perf_hit_bw": begin
        axl_test_perf_hit_bw x;
        x = new(env);
        t = x;
      end
      "perf_write_bw": begin
        axl_test_perf_write_bw x;
        x = new(env);
        t = x;
      end
      "perf_miss_bw": begin
        axl_test_perf_miss_bw x;
        x = new(env);
        t = x;
      end
      "atomic_directed": begin
        axl_test_atomic_directed x;
        x = new(env);
        t = x;
      end
      "atomic_fill_err": begin
        axl_test_atomic_fill_err x;
        x = new(env);
        t = x;
      end
      "atomic_illegal": begin
        axl_test_atomic_illegal x;
        x = new(env);
        t = x;
      end
      "atomic_contend": begin
        axl_test_atomic_contend x;
        x = new(env);
        t = x;
      end
      "atomic_rand": begin
        axl_test_atomic_rand x;
        x = new(env);
        t = x;
      end
      "excl": begin
        axl_test_excl x;
        x = new(env);
        t = x;
      end
      "perf_atomic": begin
        axl_test_perf_atomic x;
        x = new(env);
        t = x;
      end
      "atomic_poison": begin
        axl_test_atomic_poison x;
        x = new(env);
        t = x;
      end
      "excl_poison": begin
        axl_test_excl_poison x;
        x = new(env);
        t = x;
      end
      "poison_events": begin
        axl_test_poison_events x;
        x = new(env);
        t = x;
      end
      "valid_any": begin
        axl_test_valid_any x;
        x = new(env);
        t = x;
      end
      "valid_tag_ue": begin
        axl_test_valid_tag_ue x;
        x = new(env);
        t = x;
      end
      "excl_fill_err": begin
        axl_test_excl_fill_err x;
        x = new(env);
        t = x;
      end
      "scrub_ue": begin
        axl_test_scrub_ue x;
        x = new(env);
        t = x;
      end
      "sp_lock": begin
        axl_test_sp_lock x;
        x = new(env);
        t = x;
      end
      "wb_user": begin
        axl_test_wb_user x;
        x = new(env);
        t = x;
      end
      "hammer": begin
        axl_test_hammer x;
        x = new(env);
        t = x;
      end
      "mshr_fill_err": begin
        axl_test_mshr_fill_err x;
        x = new(env);
        t = x;
      end
      "perf_mixed_bw": begin
        axl_test_perf_mixed_bw x;
        x = new(env);
        t = x;
      end
      "perf_dirty_miss_bw": begin
        axl_test_perf_dirty_miss_bw x;
        x = new(env);
        t = x;
      end
      "perf_prefetch": begin
        axl_test_perf_prefetch x;
        x = new(env);
        t = x;
      end
      "pf_adapt": begin
        axl_test_pf_adapt x;
        x = new(env);
        t = x;
      end
      "maint_smoke": begin
        axl_test_maint_smoke x;
        x = new(env);
        t = x;
      end
      "pf_throttle": begin
        axl_test_pf_throttle x;
        x = new(env);
        t = x;
      end
      "atomic_deadlock": begin
        axl_test_atomic_deadlock x;
        x = new(env);
        t = x;
      end
      "excl_clear": begin
        axl_test_excl_clear x;
        x = new(env);
        t = x;
      end
      "maint_cmds": begin
        axl_test_maint_cmds x;
        x = new(env);
        t = x;
      end
      "maint_race": begin
        axl_test_maint_race x;
        x = new(env);
        t = x;
      end
      "excl_window": begin
        axl_test_excl_window x;
        x = new(env);
        t = x;
      end
      "sp_split": begin
        axl_test_sp_split x;
        x = new(env);
        t = x;
      end
      "sp_shrink": begin
        axl_test_sp_shrink x;
        x = new(env);
        t = x;
      end
      "scrub": begin
        axl_test_scrub x;
        x = new(env);
        t = x;
      end
      "stress": begin
        axl_test_stress x;
        x = new(env);
        t = x;
      end
      "stress_err": begin
        axl_test_stress_err x;
        x = new(env);
        t = x;
      end
      "stress_reset": begin
        axl_test_stress_reset x;
        x = new(env);
        t = x;
      end
      "lpf_record": begin
        axl_test_lpf_record x;
        x = new(env);
        t = x;
      end
      "lpf_replay": begin
        axl_test_lpf_replay x;
        x = new(env);
        t = x;
      end
      "lpf_perturb": begin
        axl_test_lpf_perturb x;
        x = new(env);
        t = x;
      end
      "lpf_rd_err": begin
        axl_test_lpf_rd_err x;
        x = new(env);
        t = x;
      end
      "lpf_counters": begin
        axl_test_lpf_counters x;
        x = new(env);
        t = x;
      end
      "lpf_drop": begin
        axl_test_lpf_drop x;
        x = new(env);
        t = x;
      end
      "lpf_swap": begin
        axl_test_lpf_swap x;
        x = new(env);
        t = x;
      end
      "bw_limit": begin
        axl_test_bw_limit x;
        x = new(env);
        t = x;
      end
      "bw_min": begin
        axl_test_bw_min x;
        x = new(env);
        t = x;
      end
      "bw_quota": begin
        axl_test_bw_quota x;
        x = new(env);
        t = x;
      end
      "bw_mixed": begin
        axl_test_bw_mixed x;
        x = new(env);
        t = x;
      end
      "spare_iso": begin
        axl_test_spare_iso x;
        x = new(env);
        t = x;
      end
      "spare_map": begin
        axl_test_spare_map x;
        x = new(env);
        t = x;
      end
      "spare_status": begin
        axl_test_spare_status x;
        x = new(env);
        t = x;
      end
      "spare_degraded": begin
        axl_test_spare_degraded x;
        x = new(env);
        t = x;
      end
      // way power gating
      "pwr_dirty": begin
        axl_test_pwr_dirty x;
        x = new(env);
        t = x;
      end
      "pwr_wake": begin
        axl_test_pwr_wake x;
        x = new(env);
        t = x;
      end
      "pwr_reuse": begin
        axl_test_pwr_reuse x;
        x = new(env);
        t = x;
      end
      "pwr_sp": begin
        axl_test_pwr_sp x;
        x = new(env);
        t = x;
      end
      "pwr_idle": begin
        axl_test_pwr_idle x;
        x = new(env);
        t = x;
      end
      "pwr_cg": begin
        axl_test_pwr_cg x;
        x = new(env);
        t = x;
      end
      // one-domain resets of the register port, prefetch boundary change, misses beside a clean
      "apb_reset": begin
        axl_test_apb_reset x;
        x = new(env);
        t = x;
      end
      "pf_boundary": begin
        axl_test_pf_boundary x;
        x = new(env);
        t = x;
      end
      "maint_miss": begin
        axl_test_maint_miss x;
        x = new(env);
        t = x;
      end
      default: begin
        $display("TEST FAILED %s: unknown test name", test_name);
        $finish;
      end
    endcase
    t.run();
  end
endmodule
`undef AXL_TB_BANK
