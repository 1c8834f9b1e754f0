// -----------------------------------------------------------------------------------------------
// axl_regs -- register block: APB4 port in its own clock domain, register storage in the core
//             domain, joined by two request/acknowledge handshake synchronizers.
// Function : axl_regs_apb runs the APB4 protocol on pclk_i; each access crosses to the core
//            domain as {write, address, write data, strobes} and is performed there by
//            axl_regs_core, whose result {error, read data} crosses back. All storage, cfg_o,
//            the counters and the interrupt outputs are core-domain flops, so the units read
//            their configuration without synchronizers.
//            Either reset clears both halves of both crossings, the APB side's request state and
//            the core side's response register: a transfer whose request was issued and not yet
//            answered when a core reset came completes with PSLVERR and read data 0, one that
//            starts while the core domain is in reset waits for it, no response outlives a reset.
// Latency  : one APB access takes a few cycles of each clock (two handshake crossings and one
//            core cycle); PREADY stays low meanwhile.
// Handshake: APB4 with PSTRB and PSLVERR; PPROT is not decoded. One access in flight.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_regs
  import axl_pkg::*;
  import axl_list_pf_pkg::*;
  import axl_bw_pkg::*;
  import axl_pwr_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic clk_i,      // core domain (register storage)
  input  logic rst_ni,
  input  logic pclk_i,     // APB domain (protocol only)
  input  logic presetn_i,  // synchronized APB reset
  input  logic test_en_i = 1'b0,  // test mode: the crossings' reset synchronizers bypassed
  // APB4 subordinate
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [AXL_APB_ADDR_W-1:0] paddr_i,
  input  logic [AXL_APB_DATA_W-1:0] pwdata_i,
  input  logic [AXL_APB_STRB_W-1:0] pstrb_i,
  input  logic [AXL_APB_PROT_W-1:0] pprot_i,
  output logic [AXL_APB_DATA_W-1:0] prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,
  // configuration and status of the units (core domain)
  output axl_reg_cfg_t     cfg_o,
  input  axl_unit_status_t status_i,
  input  axl_err_log_t     err_log_i,     // error log contents
  output logic             err_log_clear_o,
  // maintenance command queue (valid/ready) and scratchpad split request (pulse)
  output logic                     mnt_cmd_valid_o,
  output axl_mnt_cmd_t             mnt_cmd_o,
  input  logic                     mnt_cmd_ready_i,
  output logic                     sp_req_valid_o,
  output logic [AXL_WAY_CNT_W-1:0] sp_req_ways_o,
  // list prefetcher contexts (core domain)
  output axl_lpf_ctl_t  [AXL_MAX_LPF_CTX-1:0] lpf_ctl_o,
  input  axl_lpf_stat_t [AXL_MAX_LPF_CTX-1:0] lpf_stat_i,
  // bandwidth regulation unit: configuration out, state and status in (core domain)
  output axl_bw_cfg_t              bw_cfg_o,
  input  axl_bw_state_t            bw_state_i,
  input  axl_bw_stat_t             bw_stat_i,
  // way power controller: configuration out, status in; ways settled ON; gated bank cycles
  output axl_pwr_cfg_t             pwr_cfg_o,
  input  axl_pwr_status_t          pwr_status_i = '0,
  input  logic [AXL_MAX_WAYS-1:0]  sp_ok_ways_i = '1,
  input  logic [AXL_MAX_BANKS-1:0] cg_gated_i = '0,
  // interrupts, levels from core-domain flops
  output logic irq_err_o,
  output logic irq_maint_o
);

  localparam int unsigned DataW = AXL_APB_DATA_W;
  localparam int unsigned StrbW = AXL_APB_STRB_W;
  localparam int unsigned ReqW = 1 + AXL_APB_ADDR_W + DataW + StrbW;  // write, addr, data, strb
  localparam int unsigned RspW = 1 + DataW;  // error, read data

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_regs: illegal configuration")

  // APB side request and response
  logic                      apb_req_valid;
  logic                      apb_req_ready;
  logic                      apb_req_write;
  logic [AXL_APB_ADDR_W-1:0] apb_req_addr;
  logic [DataW-1:0]          apb_req_wdata;
  logic [StrbW-1:0]          apb_req_strb;
  logic                      apb_rsp_valid;
  logic                      apb_rsp_ready;
  logic [RspW-1:0]           apb_rsp_data;

  // Resets of the crossings' halves (either reset), from the request synchronizer
  logic                      apb_link_rst_n;
  logic                      core_link_rst_n;
  logic                      rsp_src_rst_n;  // the response synchronizer's own, unused
  logic                      rsp_dst_rst_n;

  // Core side request and response
  logic                      core_req_valid;
  logic                      core_req_ready;
  logic [ReqW-1:0]           core_req_data;
  logic                      core_rsp_valid;
  logic                      core_rsp_ready;
  logic [DataW-1:0]          core_rsp_rdata;
  logic                      core_rsp_slverr;

  axl_regs_apb u_apb (
    .pclk_i      (pclk_i),
    .presetn_i   (presetn_i),
    .link_rst_ni (apb_link_rst_n),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .paddr_i     (paddr_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pprot_i     (pprot_i),
    .prdata_o    (prdata_o),
    .pready_o    (pready_o),
    .pslverr_o   (pslverr_o),
    .req_valid_o (apb_req_valid),
    .req_ready_i (apb_req_ready),
    .req_write_o (apb_req_write),
    .req_addr_o  (apb_req_addr),
    .req_wdata_o (apb_req_wdata),
    .req_strb_o  (apb_req_strb),
    .rsp_valid_i (apb_rsp_valid),
    .rsp_ready_o (apb_rsp_ready),
    .rsp_rdata_i (apb_rsp_data[DataW-1:0]),
    .rsp_slverr_i(apb_rsp_data[DataW])
  );

  // Request: APB domain to core domain. Each crossing brings each reset into the other domain,
  // so a reset of one domain alone clears both halves; the request synchronizer's halves'
  // resets also clear the request state of the APB side and the core side's response register.
  axl_cdc_hs #(
    .Width(ReqW)
  ) u_cdc_req (
    .test_en_i  (test_en_i),
    .src_clk_i  (pclk_i),
    .src_rst_ni (presetn_i),
    .src_rst_no (apb_link_rst_n),
    .src_valid_i(apb_req_valid),
    .src_ready_o(apb_req_ready),
    .src_data_i ({apb_req_write, apb_req_addr, apb_req_wdata, apb_req_strb}),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (rst_ni),
    .dst_rst_no (core_link_rst_n),
    .dst_valid_o(core_req_valid),
    .dst_ready_i(core_req_ready),
    .dst_data_o (core_req_data)
  );

  // Response: core domain to APB domain
  axl_cdc_hs #(
    .Width(RspW)
  ) u_cdc_rsp (
    .test_en_i  (test_en_i),
    .src_clk_i  (clk_i),
    .src_rst_ni (rst_ni),
    .src_rst_no (rsp_src_rst_n),
    .src_valid_i(core_rsp_valid),
    .src_ready_o(core_rsp_ready),
    .src_data_i ({core_rsp_slverr, core_rsp_rdata}),
    .dst_clk_i  (pclk_i),
    .dst_rst_ni (presetn_i),
    .dst_rst_no (rsp_dst_rst_n),
    .dst_valid_o(apb_rsp_valid),
    .dst_ready_i(apb_rsp_ready),
    .dst_data_o (apb_rsp_data)
  );

  // Bank sparing group (0x500 to 0x53F): read data from the bank map's status
  logic                 spare_mapped;
  logic [DataW-1:0]     spare_rdata;
  logic [1:0]           spare_sp_shift;

  axl_regs_spare #(
    .Cfg(Cfg)
  ) u_spare (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .word_i    (core_req_data[DataW+StrbW+$clog2(StrbW) +: AXL_APB_ADDR_W-$clog2(StrbW)]),
    .status_i  (status_i.spare),
    .mapped_o  (spare_mapped),
    .rdata_o   (spare_rdata),
    .sp_shift_o(spare_sp_shift)
  );

  // The response synchronizer's halves are reset with the request synchronizer's (same
  // resets, each released on its own clock): its reset outputs are not needed.
  logic unused_rsp_rst;
  assign unused_rsp_rst = rsp_src_rst_n ^ rsp_dst_rst_n;

  axl_regs_core #(
    .Cfg(Cfg)
  ) u_core (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .link_rst_ni    (core_link_rst_n),
    .req_valid_i    (core_req_valid),
    .req_ready_o    (core_req_ready),
    .req_write_i    (core_req_data[ReqW-1]),
    .req_addr_i     (core_req_data[DataW+StrbW +: AXL_APB_ADDR_W]),
    .req_wdata_i    (core_req_data[StrbW +: DataW]),
    .req_strb_i     (core_req_data[StrbW-1:0]),
    .rsp_valid_o    (core_rsp_valid),
    .rsp_ready_i    (core_rsp_ready),
    .rsp_rdata_o    (core_rsp_rdata),
    .rsp_slverr_o   (core_rsp_slverr),
    .cfg_o          (cfg_o),
    .status_i       (status_i),
    .spare_mapped_i (spare_mapped),
    .spare_rdata_i  (spare_rdata),
    .spare_sp_shift_i(spare_sp_shift),
    .err_log_i      (err_log_i),
    .err_log_clear_o(err_log_clear_o),
    .mnt_cmd_valid_o(mnt_cmd_valid_o),
    .mnt_cmd_o      (mnt_cmd_o),
    .mnt_cmd_ready_i(mnt_cmd_ready_i),
    .sp_req_valid_o (sp_req_valid_o),
    .sp_req_ways_o  (sp_req_ways_o),
    .lpf_ctl_o      (lpf_ctl_o),
    .lpf_stat_i     (lpf_stat_i),
    .bw_cfg_o       (bw_cfg_o),
    .bw_state_i     (bw_state_i),
    .bw_stat_i      (bw_stat_i),
    .pwr_cfg_o      (pwr_cfg_o),
    .pwr_status_i   (pwr_status_i),
    .sp_ok_ways_i   (sp_ok_ways_i),
    .cg_gated_i     (cg_gated_i),
    .irq_err_o      (irq_err_o),
    .irq_maint_o    (irq_maint_o)
  );

endmodule
