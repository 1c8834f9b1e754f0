// -----------------------------------------------------------------------------------------------
// axl_l2c_banks -- the bank array of the top level: one axl_bank per bank, each on its slice of
//            the per-bank links.
// Function : every per-bank link of the top level (request crossbar, response crossbar,
//            memory-side managers, prefetchers, maintenance engine, scrubber, error log, event
//            counters, bandwidth regulation) enters and leaves here as an array over the banks;
//            element b is bank b's link. The units around the array see only these arrays.
// Latency  : none added: the links pass straight to the banks.
// Handshake: each link keeps the handshake of the bank port it carries (Interfaces chapter).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_l2c_banks
  import axl_pkg::*;
  import axl_bw_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned NB = Cfg.num_banks,
  localparam int unsigned MW = Cfg.mem_data_w,
  localparam int unsigned NW = Cfg.num_ways
) (
  input  logic clk_i,   // core clock
  input  logic rst_ni,  // core reset, active low, synchronized
  // configuration from the register block
  input  axl_reg_cfg_t                                  cfg_i,
  output logic           [NB-1:0]                       init_done_o,
  output logic           [NB-1:0]                       valid_any_o,
  // demand requests from the request crossbar
  input  logic           [NB-1:0]                       req_valid_i,
  input  axl_req_t       [NB-1:0]                       req_i,
  output logic           [NB-1:0]                       req_credit_o,
  input  logic           [NB-1:0]                       wdata_valid_i,
  input  logic           [NB-1:0][AXL_LAND_IDX_W-1:0]   wdata_land_i,
  input  axl_wline_t     [NB-1:0]                       wdata_i,
  output logic           [NB-1:0]                       land_free_o,
  output logic           [NB-1:0][AXL_LAND_IDX_W-1:0]   land_free_idx_o,
  // responses to the response crossbar
  output logic           [NB-1:0]                       rdata_valid_o,
  output axl_rdata_t     [NB-1:0]                       rdata_o,
  input  logic           [NB-1:0]                       rdata_ready_i,
  output logic           [NB-1:0]                       wack_valid_o,
  output axl_wack_t      [NB-1:0]                       wack_o,
  input  logic           [NB-1:0]                       wack_ready_i,
  // memory-side manager
  output logic           [NB-1:0]                       mem_rd_valid_o,
  output axl_mem_rd_t    [NB-1:0]                       mem_rd_o,
  input  logic           [NB-1:0]                       mem_rd_ready_i,
  input  logic           [NB-1:0]                       fill_valid_i,
  input  axl_fill_hdr_t  [NB-1:0]                       fill_hdr_i,
  input  logic           [NB-1:0][MW-1:0]               fill_data_i,
  output logic           [NB-1:0]                       mem_wr_valid_o,
  output axl_mem_wr_t    [NB-1:0]                       mem_wr_o,
  input  logic           [NB-1:0]                       mem_wr_ready_i,
  input  logic           [NB-1:0][AXL_WB_TRK_IDX_W-1:0] wb_rd_idx_i,
  input  logic           [NB-1:0][AXL_BEAT_IDX_W-1:0]   wb_rd_beat_i,
  input  logic           [NB-1:0]                       wb_rd_last_i,
  output logic           [NB-1:0][MW-1:0]               wb_rd_data_o,
  output logic           [NB-1:0][MW/8-1:0]             wb_rd_strb_o,
  output logic           [NB-1:0]                       wb_rd_poison_o,
  input  logic           [NB-1:0]                       wb_resp_valid_i,
  input  axl_wb_resp_t   [NB-1:0]                       wb_resp_i,
  // prefetcher
  input  logic           [NB-1:0]                       pf_req_valid_i,
  input  axl_pf_req_t    [NB-1:0]                       pf_req_i,
  output logic           [NB-1:0]                       pf_req_ready_o,
  output logic           [NB-1:0]                       pf_evt_valid_o,
  output axl_pf_evt_t    [NB-1:0]                       pf_evt_o,
  output logic           [NB-1:0]                       dem_evt_valid_o,
  output axl_dem_evt_t   [NB-1:0]                       dem_evt_o,
  output logic           [NB-1:0]                       pf_pause_o,
  // maintenance engine and partition control
  input  logic           [NB-1:0]                       mnt_valid_i,
  input  axl_mnt_op_t    [NB-1:0]                       mnt_op_i,
  output logic           [NB-1:0]                       mnt_ready_o,
  output logic           [NB-1:0]                       mnt_done_o,
  output logic           [NB-1:0][AXL_MAX_WB_TRK-1:0]   wb_trk_valid_o,
  output logic           [NB-1:0][AXL_MAX_WB_TRK-1:0]   wb_trk_free_o,
  // scrubber
  input  logic           [NB-1:0]                       scrub_valid_i,
  input  axl_scrub_req_t [NB-1:0]                       scrub_i,
  output logic           [NB-1:0]                       scrub_ready_o,
  // errors and event counters
  output logic           [NB-1:0][AXL_ERR_SRCS-1:0]     err_valid_o,
  output axl_err_evt_t   [NB-1:0][AXL_ERR_SRCS-1:0]     err_o,
  output logic           [NB-1:0]                       evt_hit_o,
  output logic           [NB-1:0]                       evt_miss_o,
  output logic           [NB-1:0]                       evt_evict_o,
  output logic           [NB-1:0]                       evt_pf_issued_o,
  output logic           [NB-1:0]                       evt_pf_useful_o,
  output logic           [NB-1:0]                       evt_pf_late_o,
  output logic           [NB-1:0]                       evt_pf_err_o,
  // error injection done
  output logic           [NB-1:0]                       inj_tag_done_o,
  output logic           [NB-1:0]                       inj_data_done_o,
  output axl_bw_charge_t [NB-1:0]                       bw_charge_o,
  input  axl_bw_state_t                                 bw_state_i,
  output logic           [NB-1:0][AXL_MAX_PARTS-1:0]    bw_stop_o,
  // way power gating and idle clock gating (Way power gating chapter): the controls are the
  // same for every bank; busy, wake requests and the gated flag per bank
  input  logic                                          test_en_i,
  input  logic           [NW-1:0]                       pwr_way_on_i,
  input  logic           [NW-1:0]                       pwr_ram_ret_i,
  input  logic           [NW-1:0]                       pwr_ram_pd_i,
  input  logic                                          pwr_wake_i,
  input  logic                                          pwr_cg_dis_i,
  output logic           [NB-1:0][NW-1:0]               pwr_busy_o,
  output logic           [NB-1:0][NW-1:0]               pwr_wake_req_o,
  output logic           [NB-1:0]                       cg_gated_o
);

  `AXL_ELAB_CHECK(gen_chk_banks, NB >= 1 && NB <= AXL_MAX_BANKS, "axl_l2c_banks: bank count")

  for (genvar b = 0; b < NB; b++) begin : gen_bank
    axl_bank #(
      .Cfg    (Cfg),
      .BankIdx(b)
    ) u_bank (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .init_done_o    (init_done_o[b]),
      .valid_any_o    (valid_any_o[b]),
      // demand requests from the request crossbar
      .req_valid_i    (req_valid_i[b]),
      .req_i          (req_i[b]),
      .req_credit_o   (req_credit_o[b]),
      .wdata_valid_i  (wdata_valid_i[b]),
      .wdata_land_i   (wdata_land_i[b]),
      .wdata_i        (wdata_i[b]),
      .land_free_o    (land_free_o[b]),
      .land_free_idx_o(land_free_idx_o[b]),
      // responses to the response crossbar
      .rdata_valid_o  (rdata_valid_o[b]),
      .rdata_o        (rdata_o[b]),
      .rdata_ready_i  (rdata_ready_i[b]),
      .wack_valid_o   (wack_valid_o[b]),
      .wack_o         (wack_o[b]),
      .wack_ready_i   (wack_ready_i[b]),
      // memory-side manager
      .mem_rd_valid_o (mem_rd_valid_o[b]),
      .mem_rd_o       (mem_rd_o[b]),
      .mem_rd_ready_i (mem_rd_ready_i[b]),
      .fill_valid_i   (fill_valid_i[b]),
      .fill_hdr_i     (fill_hdr_i[b]),
      .fill_data_i    (fill_data_i[b]),
      .mem_wr_valid_o (mem_wr_valid_o[b]),
      .mem_wr_o       (mem_wr_o[b]),
      .mem_wr_ready_i (mem_wr_ready_i[b]),
      .wb_rd_idx_i    (wb_rd_idx_i[b]),
      .wb_rd_beat_i   (wb_rd_beat_i[b]),
      .wb_rd_last_i   (wb_rd_last_i[b]),
      .wb_rd_data_o   (wb_rd_data_o[b]),
      .wb_rd_strb_o   (wb_rd_strb_o[b]),
      .wb_rd_poison_o (wb_rd_poison_o[b]),
      .wb_resp_valid_i(wb_resp_valid_i[b]),
      .wb_resp_i      (wb_resp_i[b]),
      // prefetcher
      .pf_req_valid_i (pf_req_valid_i[b]),
      .pf_req_i       (pf_req_i[b]),
      .pf_req_ready_o (pf_req_ready_o[b]),
      .pf_evt_valid_o (pf_evt_valid_o[b]),
      .pf_evt_o       (pf_evt_o[b]),
      .dem_evt_valid_o(dem_evt_valid_o[b]),
      .dem_evt_o      (dem_evt_o[b]),
      .pf_pause_o     (pf_pause_o[b]),
      // maintenance engine and partition control
      .mnt_valid_i    (mnt_valid_i[b]),
      .mnt_op_i       (mnt_op_i[b]),
      .mnt_ready_o    (mnt_ready_o[b]),
      .mnt_done_o     (mnt_done_o[b]),
      .wb_trk_valid_o (wb_trk_valid_o[b]),
      .wb_trk_free_o  (wb_trk_free_o[b]),
      // scrubber
      .scrub_valid_i  (scrub_valid_i[b]),
      .scrub_i        (scrub_i[b]),
      .scrub_ready_o  (scrub_ready_o[b]),
      // errors and event counters
      .err_valid_o    (err_valid_o[b]),
      .err_o          (err_o[b]),
      .evt_hit_o      (evt_hit_o[b]),
      .evt_miss_o     (evt_miss_o[b]),
      .evt_evict_o    (evt_evict_o[b]),
      .evt_pf_issued_o(evt_pf_issued_o[b]),
      .evt_pf_useful_o(evt_pf_useful_o[b]),
      .evt_pf_late_o  (evt_pf_late_o[b]),
      .evt_pf_err_o   (evt_pf_err_o[b]),
      // error injection done
      .inj_tag_done_o (inj_tag_done_o[b]),
      .inj_data_done_o(inj_data_done_o[b]),
      .bw_charge_o    (bw_charge_o[b]),
      .bw_state_i     (bw_state_i),
      .bw_stop_o      (bw_stop_o[b]),
      // way power gating and idle clock gating
      .test_en_i      (test_en_i),
      .pwr_way_on_i   (pwr_way_on_i),
      .pwr_ram_ret_i  (pwr_ram_ret_i),
      .pwr_ram_pd_i   (pwr_ram_pd_i),
      .pwr_wake_i     (pwr_wake_i),
      .pwr_cg_dis_i   (pwr_cg_dis_i),
      .pwr_busy_o     (pwr_busy_o[b]),
      .pwr_wake_req_o (pwr_wake_req_o[b]),
      .cg_gated_o     (cg_gated_o[b])
    );
  end

  // The tag walk runs once after reset: a ready bank stays ready until the next reset.
  `AXL_ASSERT(a_init_done_stays, &init_done_o |=> &init_done_o, clk_i, rst_ni)

endmodule
