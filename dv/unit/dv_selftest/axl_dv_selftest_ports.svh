// -----------------------------------------------------------------------------------------------
// axl_dv_selftest_ports.svh -- port connections of the AXI and APB checkers to an interface
// instance, for the self-test modules.
// -----------------------------------------------------------------------------------------------
`ifndef AXL_DV_SELFTEST_PORTS_SVH
`define AXL_DV_SELFTEST_PORTS_SVH

// Connection of an axl_axi_checker to the signals of an axl_axi_if instance:
//   axl_axi_checker #(.DW(128), .IDW(6), .UW(5)) u_chk (`AXL_AXI_CHECKER_PORTS(s_if));
`define AXL_AXI_CHECKER_PORTS(IF) \
  .clk(IF.clk), .rst_n(IF.rst_n), \
  .awvalid(IF.awvalid), .awready(IF.awready), .awid(IF.awid), .awaddr(IF.awaddr), \
  .awlen(IF.awlen), .awsize(IF.awsize), .awburst(IF.awburst), .awlock(IF.awlock), \
  .awcache(IF.awcache), .awprot(IF.awprot), .awqos(IF.awqos), .awuser(IF.awuser), \
  .awatop(IF.awatop), \
  .wvalid(IF.wvalid), .wready(IF.wready), .wdata(IF.wdata), .wstrb(IF.wstrb), \
  .wlast(IF.wlast), .wuser(IF.wuser), \
  .bvalid(IF.bvalid), .bready(IF.bready), .bid(IF.bid), .bresp(IF.bresp), \
  .arvalid(IF.arvalid), .arready(IF.arready), .arid(IF.arid), .araddr(IF.araddr), \
  .arlen(IF.arlen), .arsize(IF.arsize), .arburst(IF.arburst), .arlock(IF.arlock), \
  .arcache(IF.arcache), .arprot(IF.arprot), .arqos(IF.arqos), .aruser(IF.aruser), \
  .rvalid(IF.rvalid), .rready(IF.rready), .rid(IF.rid), .rdata(IF.rdata), \
  .rresp(IF.rresp), .rlast(IF.rlast)

// Connection of an axl_apb_checker to the signals of an axl_apb_if instance.
`define AXL_APB_CHECKER_PORTS(IF) \
  .pclk(IF.pclk), .presetn(IF.presetn), .psel(IF.psel), .penable(IF.penable), \
  .pwrite(IF.pwrite), .paddr(IF.paddr), .pwdata(IF.pwdata), .pstrb(IF.pstrb), \
  .pprot(IF.pprot), .prdata(IF.prdata), .pready(IF.pready), .pslverr(IF.pslverr)
`endif
