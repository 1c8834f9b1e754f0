// -----------------------------------------------------------------------------------------------
// axl_gls_xcheck -- four-state reset check of the synthesized axl_l2c netlist (Icarus Verilog).
// Function : instantiates the netlist (cells modelled from their Liberty functions, RAM macros
//            by their behavioral models) with every flop and latch starting at X, holds the
//            inputs idle (valids, readys, addresses and data at zero, test mode off), runs both
//            clocks, asserts both resets at time zero and releases them after RST_CYCLES core
//            cycles. From SETTLE_CYCLES cycles after the reset assertion until CHECK_CYCLES
//            cycles after the release it samples, at every falling core clock edge, each
//            control output (valid and ready of every AXI port and RLAST of the requester
//            ports, APB ready and error, both interrupts, the way power requests, whose
//            acknowledges follow them; WLAST toward memory is data of the W skid buffer, defined
//            only with WVALID, and is not checked) and reports the first X or Z bit of each.
//            Prints the outputs it checks and TEST PASSED, or TEST FAILED with the outputs that
//            were not known.
// Latency  : none.
// Handshake: none (no transaction is started).
// -----------------------------------------------------------------------------------------------
module axl_gls_xcheck #(
  parameter int NumPorts  = 2,  // requester ports of the netlist's configuration
  parameter int NumMports = 1,  // manager ports
  parameter int NumWays   = 4   // ways (one power domain each)
);
  timeunit 1ns; timeprecision 1ps;

  localparam realtime ClkHalf = 1.0ns;  // core clock 500 MHz
  localparam realtime PclkHalf = 5.15ns;  // APB clock, unrelated to the core clock
  localparam int RstCycles = 20;  // core cycles in reset (covers the APB synchronizer)
  localparam int SettleCycles = 4;  // reset assertion to the first check
  localparam int CheckCycles = 2000;  // cycles checked after the release
  localparam int NumOut = 15;  // control output groups
  // Bits of the widest group (the way power requests, a port group or the two-bit groups)
  localparam int PortBits = (NumPorts > NumMports) ? NumPorts : NumMports;
  localparam int WideBits = (NumWays > PortBits) ? NumWays : PortBits;
  localparam int OutBits = (WideBits > 2) ? WideBits : 2;

  // Clocks and resets
  logic clk;
  logic pclk;
  logic rst_n;
  logic presetn;
  logic checking;

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(3.7ns);
    forever #(PclkHalf) pclk = ~pclk;
  end

  initial begin
    rst_n   = 1'b0;
    presetn = 1'b0;
    #(2 * ClkHalf * RstCycles + 0.3ns);
    rst_n   = 1'b1;
    presetn = 1'b1;
  end

  // Control outputs of the netlist
  logic [NumPorts-1:0]  s_awready;
  logic [NumPorts-1:0]  s_wready;
  logic [NumPorts-1:0]  s_bvalid;
  logic [NumPorts-1:0]  s_arready;
  logic [NumPorts-1:0]  s_rvalid;
  logic [NumPorts-1:0]  s_rlast;
  logic [NumMports-1:0] m_awvalid;
  logic [NumMports-1:0] m_wvalid;
  logic [NumMports-1:0] m_wlast;
  logic [NumMports-1:0] m_bready;
  logic [NumMports-1:0] m_arvalid;
  logic [NumMports-1:0] m_rready;
  logic                 apb_pready;
  logic                 apb_pslverr;
  logic                 irq_err;
  logic                 irq_maint;
  logic [NumWays-1:0]   pwr_ret_req;
  logic [NumWays-1:0]   pwr_off_req;

  // Every input idle: valids, readys, addresses and data zero (constants fill each port's width)
  axl_l2c_netlist u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .test_en_i      (1'b0),
    // AXI4 subordinate ports
    .s_axi_awvalid_i('0),
    .s_axi_awready_o(s_awready),
    .s_axi_awid_i   ('0),
    .s_axi_awaddr_i ('0),
    .s_axi_awlen_i  ('0),
    .s_axi_awsize_i ('0),
    .s_axi_awburst_i('0),
    .s_axi_awlock_i ('0),
    .s_axi_awcache_i('0),
    .s_axi_awprot_i ('0),
    .s_axi_awqos_i  ('0),
    .s_axi_awuser_i ('0),
    .s_axi_awatop_i ('0),
    .s_axi_wvalid_i ('0),
    .s_axi_wready_o (s_wready),
    .s_axi_wdata_i  ('0),
    .s_axi_wstrb_i  ('0),
    .s_axi_wlast_i  ('0),
    .s_axi_bvalid_o (s_bvalid),
    .s_axi_bready_i ('0),
    .s_axi_bid_o    (),
    .s_axi_bresp_o  (),
    .s_axi_arvalid_i('0),
    .s_axi_arready_o(s_arready),
    .s_axi_arid_i   ('0),
    .s_axi_araddr_i ('0),
    .s_axi_arlen_i  ('0),
    .s_axi_arsize_i ('0),
    .s_axi_arburst_i('0),
    .s_axi_arlock_i ('0),
    .s_axi_arcache_i('0),
    .s_axi_arprot_i ('0),
    .s_axi_arqos_i  ('0),
    .s_axi_aruser_i ('0),
    .s_axi_rvalid_o (s_rvalid),
    .s_axi_rready_i ('0),
    .s_axi_rid_o    (),
    .s_axi_rdata_o  (),
    .s_axi_rresp_o  (),
    .s_axi_rlast_o  (s_rlast),
    // AXI4 manager ports
    .m_axi_awvalid_o(m_awvalid),
    .m_axi_awready_i('0),
    .m_axi_awid_o   (),
    .m_axi_awaddr_o (),
    .m_axi_awlen_o  (),
    .m_axi_awsize_o (),
    .m_axi_awburst_o(),
    .m_axi_awlock_o (),
    .m_axi_awcache_o(),
    .m_axi_awprot_o (),
    .m_axi_awqos_o  (),
    .m_axi_awuser_o (),
    .m_axi_wvalid_o (m_wvalid),
    .m_axi_wready_i ('0),
    .m_axi_wdata_o  (),
    .m_axi_wstrb_o  (),
    .m_axi_wlast_o  (m_wlast),
    .m_axi_wuser_o  (),
    .m_axi_bvalid_i ('0),
    .m_axi_bready_o (m_bready),
    .m_axi_bid_i    ('0),
    .m_axi_bresp_i  ('0),
    .m_axi_arvalid_o(m_arvalid),
    .m_axi_arready_i('0),
    .m_axi_arid_o   (),
    .m_axi_araddr_o (),
    .m_axi_arlen_o  (),
    .m_axi_arsize_o (),
    .m_axi_arburst_o(),
    .m_axi_arlock_o (),
    .m_axi_arcache_o(),
    .m_axi_arprot_o (),
    .m_axi_arqos_o  (),
    .m_axi_aruser_o (),
    .m_axi_rvalid_i ('0),
    .m_axi_rready_o (m_rready),
    .m_axi_rid_i    ('0),
    .m_axi_rdata_i  ('0),
    .m_axi_rresp_i  ('0),
    .m_axi_rlast_i  ('0),
    // APB4 register port
    .pclk_i         (pclk),
    .presetn_i      (presetn),
    .psel_i         (1'b0),
    .penable_i      (1'b0),
    .pwrite_i       (1'b0),
    .paddr_i        ('0),
    .pwdata_i       ('0),
    .pstrb_i        ('0),
    .pprot_i        ('0),
    .prdata_o       (),
    .pready_o       (apb_pready),
    .pslverr_o      (apb_pslverr),
    // interrupts
    .irq_err_o      (irq_err),
    .irq_maint_o    (irq_maint),
    // way power acknowledges follow the requests; no bank disabled by fuses
    .pwr_ret_req_o  (pwr_ret_req),
    .pwr_ret_ack_i  (pwr_ret_req),
    .pwr_off_req_o  (pwr_off_req),
    .pwr_off_ack_i  (pwr_off_req),
    .fuse_valid_i   (1'b0),
    .fuse_bank_dis_i('0)
  );

  // Checked outputs, by group: name, width and value (bit-wise, widest group first)
  string      out_name [NumOut];
  int         out_width[NumOut];
  logic [OutBits-1:0] out_value[NumOut];
  time                first_bad[NumOut];
  logic [OutBits-1:0] bad_value[NumOut];

  always_comb begin
    out_value[0]  = OutBits'(s_awready);
    out_value[1]  = OutBits'(s_wready);
    out_value[2]  = OutBits'(s_bvalid);
    out_value[3]  = OutBits'(s_arready);
    out_value[4]  = OutBits'(s_rvalid);
    out_value[5]  = OutBits'(s_rlast);
    out_value[6]  = OutBits'(m_awvalid);
    out_value[7]  = OutBits'(m_wvalid);
    out_value[8]  = OutBits'(m_bready);
    out_value[9]  = OutBits'(m_arvalid);
    out_value[10] = OutBits'(m_rready);
    out_value[11] = OutBits'({apb_pslverr, apb_pready});
    out_value[12] = OutBits'({irq_maint, irq_err});
    out_value[13] = OutBits'(pwr_ret_req);
    out_value[14] = OutBits'(pwr_off_req);
  end

  initial begin
    out_name = '{
        "s_axi_awready_o",
        "s_axi_wready_o",
        "s_axi_bvalid_o",
        "s_axi_arready_o",
        "s_axi_rvalid_o",
        "s_axi_rlast_o",
        "m_axi_awvalid_o",
        "m_axi_wvalid_o",
        "m_axi_bready_o",
        "m_axi_arvalid_o",
        "m_axi_rready_o",
        "pready_o, pslverr_o",
        "irq_err_o, irq_maint_o",
        "pwr_ret_req_o",
        "pwr_off_req_o"
    };
    out_width = '{
        NumPorts,
        NumPorts,
        NumPorts,
        NumPorts,
        NumPorts,
        NumPorts,
        NumMports,
        NumMports,
        NumMports,
        NumMports,
        NumMports,
        2,
        2,
        NumWays,
        NumWays
    };
    foreach (first_bad[i]) first_bad[i] = 0;
  end

  // Sampling at the falling core edge, away from the rising edges where the outputs change
  int unsigned cycle;
  initial begin
    cycle    = 0;
    checking = 1'b0;
    #(0.1ns);
    repeat (SettleCycles) @(negedge clk);
    checking = 1'b1;
    wait (rst_n === 1'b1);
    repeat (CheckCycles) @(negedge clk);
    checking = 1'b0;
    report();
    $finish;
  end

  always @(negedge clk) begin
    if (checking) begin
      cycle <= cycle + 1;
      for (int i = 0; i < NumOut; i++) begin
        for (int b = 0; b < out_width[i]; b++) begin
          if ((out_value[i][b] !== 1'b0) && (out_value[i][b] !== 1'b1) && (first_bad[i] == 0)) begin
            first_bad[i] = $time;
            bad_value[i] = out_value[i];
          end
        end
      end
    end
  end

  task automatic report();
    int failed;
    failed = 0;
    $display("xcheck: reset released at %0t ps, %0d core cycles checked after it",
             2 * ClkHalf * RstCycles + 0.3ns, CheckCycles);
    for (int i = 0; i < NumOut; i++) begin
      if (first_bad[i] == 0) begin
        $display("xcheck: %-24s %0d bits known throughout", out_name[i], out_width[i]);
      end else begin
        failed++;
        $display("xcheck: %-24s %0d bits NOT KNOWN from %0t ps (value %b, rst_ni %b)", out_name[i],
                 out_width[i], first_bad[i], bad_value[i],
                 (first_bad[i] < 2 * ClkHalf * RstCycles + 0.3ns) ? 1'b0 : 1'b1);
      end
    end
    if (failed == 0) begin
      $display("TEST PASSED xcheck: %0d control output groups known through and after reset",
               NumOut);
    end else begin
      $display("TEST FAILED xcheck: %0d of %0d control output groups had X or Z", failed, NumOut);
    end
  endtask

endmodule
