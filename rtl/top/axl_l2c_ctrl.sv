// -----------------------------------------------------------------------------------------------
// axl_l2c_ctrl -- the control units of the top level: maintenance engine, register block with
//            its APB port and interrupts, error log and way power control.
// Function : the maintenance engine walks the register block's commands, partition control's
//            split commands and way power control's power walks into per-bank operations; the
//            register block (APB4, own clock domain) drives the configuration and reads the
//            status, error log, list prefetcher, regulation and way power state; way power
//            control sequences each way's power state through the SoC power interface.
// Latency  : none added: the units' own (their chapters).
// Handshake: each link keeps the handshake of the unit port it carries (Interfaces chapter).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_l2c_ctrl
  import axl_pkg::*;
  import axl_list_pf_pkg::*;
  import axl_bw_pkg::*;
  import axl_pwr_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned NB = Cfg.num_banks,
  localparam int unsigned NW = Cfg.num_ways
) (
  // core clock and reset; test mode (the register block's crossings' reset synchronizers
  // bypassed)
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  logic                                          test_en_i,
  // configuration as every unit reads it; maintenance status to the register block
  input  axl_reg_cfg_t                                  reg_cfg_i,
  output axl_mnt_status_t                               mnt_status_o,
  // partition control: scratchpad split commands
  input  logic                                          split_cmd_valid_i,
  input  axl_mnt_cmd_t                                  split_cmd_i,
  output logic                                          split_cmd_ready_o,
  output logic                                          split_done_o,
  // banks: maintenance operations, completion, eviction trackers
  output logic             [NB-1:0]                     mnt_valid_o,
  output axl_mnt_op_t      [NB-1:0]                     mnt_op_o,
  input  logic             [NB-1:0]                     mnt_ready_i,
  input  logic             [NB-1:0]                     mnt_done_i,
  input  logic             [NB-1:0][AXL_MAX_WB_TRK-1:0] wb_trk_valid_i,
  input  logic             [NB-1:0][AXL_MAX_WB_TRK-1:0] wb_trk_free_i,
  // APB4 register port, own clock domain
  input  logic                                          pclk_i,
  input  logic                                          presetn_i,
  input  logic                                          psel_i,
  input  logic                                          penable_i,
  input  logic                                          pwrite_i,
  input  logic             [AXL_APB_ADDR_W-1:0]         paddr_i,
  input  logic             [AXL_APB_DATA_W-1:0]         pwdata_i,
  input  logic             [AXL_APB_STRB_W-1:0]         pstrb_i,
  input  logic             [AXL_APB_PROT_W-1:0]         pprot_i,
  output logic             [AXL_APB_DATA_W-1:0]         prdata_o,
  output logic                                          pready_o,
  output logic                                          pslverr_o,
  // register block: configuration, unit status, scratchpad split request
  output axl_reg_cfg_t                                  regs_cfg_o,
  input  axl_unit_status_t                              unit_status_i,
  output logic                                          sp_req_valid_o,
  output logic             [AXL_WAY_CNT_W-1:0]          sp_req_ways_o,
  // list prefetcher contexts and bandwidth regulation
  output axl_lpf_ctl_t     [AXL_MAX_LPF_CTX-1:0]        lpf_ctl_o,
  input  axl_lpf_stat_t    [AXL_MAX_LPF_CTX-1:0]        lpf_stat_i,
  output axl_bw_cfg_t                                   bw_cfg_o,
  input  axl_bw_state_t                                 bw_state_i,
  input  axl_bw_stat_t                                  bw_stat_i,
  // interrupts, active-high levels in the core clock domain
  output logic                                          irq_err_o,
  output logic                                          irq_maint_o,
  // error events of the banks
  input  logic             [NB-1:0][AXL_ERR_SRCS-1:0]   err_valid_i,
  input  axl_err_evt_t     [NB-1:0][AXL_ERR_SRCS-1:0]   err_evt_i,
  // scratchpad split status (way power keeps the window's ways on)
  input  axl_sp_status_t                                sp_status_i,
  // banks: way access gates, allocation, RAM power inputs, wake, clock gating
  output logic             [NW-1:0]                     pwr_way_on_o,
  output logic             [NW-1:0]                     pwr_alloc_off_o,
  output logic             [NW-1:0]                     pwr_ram_ret_o,
  output logic             [NW-1:0]                     pwr_ram_pd_o,
  output logic                                          pwr_wake_o,
  output logic                                          pwr_cg_dis_o,
  input  logic             [NB-1:0][NW-1:0]             bank_pwr_busy_i,
  input  logic             [NB-1:0][NW-1:0]             bank_pwr_wake_req_i,
  input  logic             [NB-1:0]                     bank_cg_gated_i,
  // SoC power controller, one power domain per way
  output logic             [NW-1:0]                     pwr_ret_req_o,
  input  logic             [NW-1:0]                     pwr_ret_ack_i,
  output logic             [NW-1:0]                     pwr_off_req_o,
  input  logic             [NW-1:0]                     pwr_off_ack_i
);

  // links between the control units
  logic mnt_cmd_valid;
  axl_mnt_cmd_t mnt_cmd;
  logic mnt_cmd_ready;
  logic pwr_cmd_valid;
  axl_mnt_cmd_t pwr_cmd;
  logic pwr_cmd_ready;
  logic pwr_done;
  axl_err_log_t err_log;
  logic err_log_clear;
  axl_pwr_cfg_t pwr_cfg;
  axl_pwr_status_t pwr_status;
  logic [AXL_MAX_WAYS-1:0] pwr_sp_ok_ways;

  // ---------------------------------------------------------------------------------------------
  // Maintenance engine: register commands and split commands of partition control, walked into
  // per-bank operations; completion from the banks' done pulses and eviction trackers
  // ---------------------------------------------------------------------------------------------
  logic [NB-1:0] mnt_wb_err;  // write-back error events of the banks

  for (genvar b = 0; b < NB; b++) begin : gen_mnt_wb_err
    assign mnt_wb_err[b] = err_valid_i[b][AXL_ERR_SRC_WB];
  end

  axl_maint_engine #(
    .Cfg(Cfg)
  ) u_maint (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (reg_cfg_i),
    // register block
    .mnt_cmd_valid_i  (mnt_cmd_valid),
    .mnt_cmd_i        (mnt_cmd),
    .mnt_cmd_ready_o  (mnt_cmd_ready),
    .mnt_status_o     (mnt_status_o),
    // partition control
    .split_cmd_valid_i(split_cmd_valid_i),
    .split_cmd_i      (split_cmd_i),
    .split_cmd_ready_o(split_cmd_ready_o),
    .split_done_o     (split_done_o),
    // way power control
    .pwr_cmd_valid_i  (pwr_cmd_valid),
    .pwr_cmd_i        (pwr_cmd),
    .pwr_cmd_ready_o  (pwr_cmd_ready),
    .pwr_done_o       (pwr_done),
    // banks
    .mnt_valid_o      (mnt_valid_o),
    .mnt_op_o         (mnt_op_o),
    .mnt_ready_i      (mnt_ready_i),
    .mnt_done_i       (mnt_done_i),
    .wb_trk_valid_i   (wb_trk_valid_i),
    .wb_trk_free_i    (wb_trk_free_i),
    .wb_err_i         (mnt_wb_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Register block and error log
  // ---------------------------------------------------------------------------------------------
  axl_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pclk_i         (pclk_i),
    .presetn_i      (presetn_i),
    .test_en_i      (test_en_i),
    // APB4
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    // configuration, status and error log
    .cfg_o          (regs_cfg_o),
    .status_i       (unit_status_i),
    .err_log_i      (err_log),
    .err_log_clear_o(err_log_clear),
    // maintenance command queue and scratchpad split request
    .mnt_cmd_valid_o(mnt_cmd_valid),
    .mnt_cmd_o      (mnt_cmd),
    .mnt_cmd_ready_i(mnt_cmd_ready),
    .sp_req_valid_o (sp_req_valid_o),
    .sp_req_ways_o  (sp_req_ways_o),
    // list prefetcher contexts
    .lpf_ctl_o      (lpf_ctl_o),
    .lpf_stat_i     (lpf_stat_i),
    .bw_cfg_o       (bw_cfg_o),
    .bw_state_i     (bw_state_i),
    .bw_stat_i      (bw_stat_i),
    // way power controller
    .pwr_cfg_o      (pwr_cfg),
    .pwr_status_i   (pwr_status),
    .sp_ok_ways_i   (pwr_sp_ok_ways),
    .cg_gated_i     (AXL_MAX_BANKS'(bank_cg_gated_i)),
    // interrupts
    .irq_err_o      (irq_err_o),
    .irq_maint_o    (irq_maint_o)
  );

  axl_err_log #(
    .Cfg(Cfg)
  ) u_err_log (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg_i      (reg_cfg_i),
    .err_valid_i(err_valid_i),
    .err_i      (err_evt_i),
    .clear_i    (err_log_clear),
    .log_o      (err_log)
  );

  // ---------------------------------------------------------------------------------------------
  // Way power control: per way ON, RET or OFF through the SoC power interface; power walks
  // through the maintenance engine; access gates, allocation and RAM power inputs of the banks
  // ---------------------------------------------------------------------------------------------
  axl_pwr_ctrl #(
    .Cfg(Cfg)
  ) u_pwr_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    // register block
    .pwr_cfg_i      (pwr_cfg),
    .pwr_status_o   (pwr_status),
    .sp_ok_ways_o   (pwr_sp_ok_ways),
    // partition control
    .sp_status_i    (sp_status_i),
    .sp_req_i       (sp_req_valid_o),
    // maintenance engine
    .pwr_cmd_valid_o(pwr_cmd_valid),
    .pwr_cmd_o      (pwr_cmd),
    .pwr_cmd_ready_i(pwr_cmd_ready),
    .pwr_done_i     (pwr_done),
    // banks
    .way_on_o       (pwr_way_on_o),
    .alloc_off_o    (pwr_alloc_off_o),
    .ram_ret_o      (pwr_ram_ret_o),
    .ram_pd_o       (pwr_ram_pd_o),
    .wake_o         (pwr_wake_o),
    .cg_dis_o       (pwr_cg_dis_o),
    .busy_i         (bank_pwr_busy_i),
    .wake_req_i     (bank_pwr_wake_req_i),
    // SoC power interface
    .pwr_ret_req_o  (pwr_ret_req_o),
    .pwr_ret_ack_i  (pwr_ret_ack_i),
    .pwr_off_req_o  (pwr_off_req_o),
    .pwr_off_ack_i  (pwr_off_ack_i)
  );

endmodule
