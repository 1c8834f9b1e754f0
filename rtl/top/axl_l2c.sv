// -----------------------------------------------------------------------------------------------
// axl_l2c -- Axial-L2C banked write-back L2 cache, top level.
// Function : connects the port front ends, the request and response crossbars, the banks, the
//            memory-side managers, the register block and the error log. Bank b is served by
//            manager port b / BanksPerMport. Reset synchronizers, one per clock domain.
// Latency  : unloaded read hit 9 core cycles from the AR handshake to the first R beat
//            (front end 1, request crossbar 1, bank S0-S4 5, response crossbar 1, R 1).
// Handshake: AXI4 on the subordinate and manager ports, APB4 on the register port (pclk_i).
//            Internal links are credited, valid/ready or always accepted as the Interfaces
//            chapter fixes; no valid/ready path is combinational across a unit boundary.
//            AR and AW are back-pressured until every bank has finished its tag walk.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_l2c
  import axl_pkg::*;
  import axl_list_pf_pkg::*;
  import axl_bw_pkg::*;
  import axl_pwr_pkg::*;
#(
  parameter string    Preset = "gateway",  // "gateway", "controller", "midpoint"
  parameter axl_cfg_t Cfg    = axl_preset(Preset),
  localparam int unsigned NP = Cfg.num_ports,
  localparam int unsigned DW = Cfg.port_data_w,
  localparam int unsigned NM = Cfg.num_mports,
  localparam int unsigned MW = Cfg.mem_data_w,
  localparam int unsigned NW = Cfg.num_ways,
  localparam int unsigned NPB = axl_pbanks(Cfg)
) (
  input  logic clk_i,      // core clock
  input  logic rst_ni,     // core reset, active low, asynchronous assert
  input  logic test_en_i,  // test mode: clock gates open, reset synchronizers bypassed
  // AXI4 subordinate ports, one element per requester port
  input  logic [NP-1:0]                  s_axi_awvalid_i,
  output logic [NP-1:0]                  s_axi_awready_o,
  input  logic [NP-1:0][AXL_ID_W-1:0]    s_axi_awid_i,
  input  logic [NP-1:0][AXL_PA_W-1:0]    s_axi_awaddr_i,
  input  logic [NP-1:0][AXL_LEN_W-1:0]   s_axi_awlen_i,
  input  logic [NP-1:0][AXL_SIZE_W-1:0]  s_axi_awsize_i,
  input  logic [NP-1:0][AXL_BURST_W-1:0] s_axi_awburst_i,
  input  logic [NP-1:0]                  s_axi_awlock_i,
  input  logic [NP-1:0][AXL_CACHE_W-1:0] s_axi_awcache_i,
  input  logic [NP-1:0][AXL_PROT_W-1:0]  s_axi_awprot_i,
  input  logic [NP-1:0][AXL_QOS_W-1:0]   s_axi_awqos_i,
  input  logic [NP-1:0][AXL_USER_W-1:0]  s_axi_awuser_i,  // {hint[1:0], partition[2:0]}
  input  logic [NP-1:0][AXL_ATOP_W-1:0]  s_axi_awatop_i,
  input  logic [NP-1:0]                  s_axi_wvalid_i,
  output logic [NP-1:0]                  s_axi_wready_o,
  input  logic [NP-1:0][DW-1:0]          s_axi_wdata_i,
  input  logic [NP-1:0][DW/8-1:0]        s_axi_wstrb_i,
  input  logic [NP-1:0]                  s_axi_wlast_i,
  output logic [NP-1:0]                  s_axi_bvalid_o,
  input  logic [NP-1:0]                  s_axi_bready_i,
  output logic [NP-1:0][AXL_ID_W-1:0]    s_axi_bid_o,
  output logic [NP-1:0][AXL_RESP_W-1:0]  s_axi_bresp_o,
  input  logic [NP-1:0]                  s_axi_arvalid_i,
  output logic [NP-1:0]                  s_axi_arready_o,
  input  logic [NP-1:0][AXL_ID_W-1:0]    s_axi_arid_i,
  input  logic [NP-1:0][AXL_PA_W-1:0]    s_axi_araddr_i,
  input  logic [NP-1:0][AXL_LEN_W-1:0]   s_axi_arlen_i,
  input  logic [NP-1:0][AXL_SIZE_W-1:0]  s_axi_arsize_i,
  input  logic [NP-1:0][AXL_BURST_W-1:0] s_axi_arburst_i,
  input  logic [NP-1:0]                  s_axi_arlock_i,
  input  logic [NP-1:0][AXL_CACHE_W-1:0] s_axi_arcache_i,
  input  logic [NP-1:0][AXL_PROT_W-1:0]  s_axi_arprot_i,
  input  logic [NP-1:0][AXL_QOS_W-1:0]   s_axi_arqos_i,
  input  logic [NP-1:0][AXL_USER_W-1:0]  s_axi_aruser_i,
  output logic [NP-1:0]                  s_axi_rvalid_o,
  input  logic [NP-1:0]                  s_axi_rready_i,
  output logic [NP-1:0][AXL_ID_W-1:0]    s_axi_rid_o,
  output logic [NP-1:0][DW-1:0]          s_axi_rdata_o,
  output logic [NP-1:0][AXL_RESP_W-1:0]  s_axi_rresp_o,
  output logic [NP-1:0]                  s_axi_rlast_o,
  // AXI4 manager ports, one element per manager port
  output logic [NM-1:0]                     m_axi_awvalid_o,
  input  logic [NM-1:0]                     m_axi_awready_i,
  output logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_awid_o,
  output logic [NM-1:0][AXL_PA_W-1:0]       m_axi_awaddr_o,
  output logic [NM-1:0][AXL_LEN_W-1:0]      m_axi_awlen_o,
  output logic [NM-1:0][AXL_SIZE_W-1:0]     m_axi_awsize_o,
  output logic [NM-1:0][AXL_BURST_W-1:0]    m_axi_awburst_o,
  output logic [NM-1:0]                     m_axi_awlock_o,
  output logic [NM-1:0][AXL_CACHE_W-1:0]    m_axi_awcache_o,
  output logic [NM-1:0][AXL_PROT_W-1:0]     m_axi_awprot_o,
  output logic [NM-1:0][AXL_QOS_W-1:0]      m_axi_awqos_o,
  output logic [NM-1:0][AXL_MEM_USER_W-1:0] m_axi_awuser_o,  // partition
  output logic [NM-1:0]                     m_axi_wvalid_o,
  input  logic [NM-1:0]                     m_axi_wready_i,
  output logic [NM-1:0][MW-1:0]             m_axi_wdata_o,
  output logic [NM-1:0][MW/8-1:0]           m_axi_wstrb_o,
  output logic [NM-1:0]                     m_axi_wlast_o,
  output logic [NM-1:0]                     m_axi_wuser_o,   // poison of this beat
  input  logic [NM-1:0]                     m_axi_bvalid_i,
  output logic [NM-1:0]                     m_axi_bready_o,
  input  logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_bid_i,
  input  logic [NM-1:0][AXL_RESP_W-1:0]     m_axi_bresp_i,
  output logic [NM-1:0]                     m_axi_arvalid_o,
  input  logic [NM-1:0]                     m_axi_arready_i,
  output logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_arid_o,
  output logic [NM-1:0][AXL_PA_W-1:0]       m_axi_araddr_o,
  output logic [NM-1:0][AXL_LEN_W-1:0]      m_axi_arlen_o,
  output logic [NM-1:0][AXL_SIZE_W-1:0]     m_axi_arsize_o,
  output logic [NM-1:0][AXL_BURST_W-1:0]    m_axi_arburst_o,
  output logic [NM-1:0]                     m_axi_arlock_o,
  output logic [NM-1:0][AXL_CACHE_W-1:0]    m_axi_arcache_o,
  output logic [NM-1:0][AXL_PROT_W-1:0]     m_axi_arprot_o,
  output logic [NM-1:0][AXL_QOS_W-1:0]      m_axi_arqos_o,
  output logic [NM-1:0][AXL_MEM_USER_W-1:0] m_axi_aruser_o,
  input  logic [NM-1:0]                     m_axi_rvalid_i,
  output logic [NM-1:0]                     m_axi_rready_o,
  input  logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_rid_i,
  input  logic [NM-1:0][MW-1:0]             m_axi_rdata_i,
  input  logic [NM-1:0][AXL_RESP_W-1:0]     m_axi_rresp_i,
  input  logic [NM-1:0]                     m_axi_rlast_i,
  // APB4 register port, own clock domain
  input  logic                      pclk_i,
  input  logic                      presetn_i,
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
  // interrupts, active-high levels in the core clock domain
  output logic irq_err_o,
  output logic irq_maint_o,
  // SoC power controller, one power domain per way (that way's data RAMs in every bank):
  // four-phase request and acknowledge for retention and for power-off (Integration chapter)
  output logic [NW-1:0] pwr_ret_req_o,
  input  logic [NW-1:0] pwr_ret_ack_i,
  output logic [NW-1:0] pwr_off_req_o,
  input  logic [NW-1:0] pwr_off_ack_i,
  // bank fuses, sampled once after reset release and static after (Integration chapter)
  input  logic           fuse_valid_i,     // the disabled-bank mask is programmed
  input  logic [NPB-1:0] fuse_bank_dis_i   // physical banks disabled by the fuses
);

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned NR = axl_num_reqs(Cfg);  // crossbar requesters: ports, list prefetcher

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_preset, axl_preset_known(Preset), "axl_l2c: unknown preset name")
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_cfg_legal(Cfg), "axl_l2c: illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_banks, NB <= AXL_MAX_BANKS, "axl_l2c: more banks than status bits")

  // ---------------------------------------------------------------------------------------------
  // Reset synchronizers: asynchronous assert, release synchronous to each domain's clock
  // ---------------------------------------------------------------------------------------------
  logic rst_n;      // core domain
  logic presetn_s;  // APB domain

  axl_reset_sync u_rst_sync_core (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .rst_no   (rst_n)
  );

  axl_reset_sync u_rst_sync_apb (
    .clk_i    (pclk_i),
    .rst_ni   (presetn_i),
    .test_en_i(test_en_i),
    .rst_no   (presetn_s)
  );

  // ---------------------------------------------------------------------------------------------
  // Internal links
  // ---------------------------------------------------------------------------------------------
  // register block configuration (with the scratchpad split fields of partition control, see
  // the partition control section) and unit status
  axl_reg_cfg_t     regs_cfg;  // as the register block drives it
  axl_reg_cfg_t     reg_cfg;   // as every unit reads it
  axl_unit_status_t unit_status;
  // bank map (bank array) -> configuration record and register block (Bank sparing chapter)
  logic [AXL_BANK_DROP_W-1:0] map_bank_drop;
  axl_spare_status_t          spare_status;

  // bank status
  logic [NB-1:0] bank_init_done;
  logic [NB-1:0] bank_valid_any;
  logic          init_done;  // every bank has finished its tag walk

  // requesters (port front ends, then the list prefetcher's internal requester) -> request
  // crossbar
  logic       [NR-1:0]                     port_req_valid;
  logic       [NR-1:0][AXL_BANK_IDX_W-1:0] port_req_bank;
  axl_req_t   [NR-1:0]                     port_req;
  logic       [NR-1:0][NB-1:0]             port_req_credit;
  logic       [NR-1:0]                     port_wlb_rd_valid;
  logic       [NR-1:0][AXL_WLB_IDX_W-1:0]  port_wlb_rd_slot;
  axl_wline_t [NR-1:0]                     port_wlb_rdata;

  // request crossbar -> banks
  logic       [NB-1:0] bank_req_valid;
  axl_req_t   [NB-1:0] bank_req;
  logic       [NB-1:0] bank_req_credit;
  logic       [NB-1:0]                     bank_wdata_valid;
  logic       [NB-1:0][AXL_LAND_IDX_W-1:0] bank_wdata_land;
  axl_wline_t [NB-1:0]                     bank_wdata;
  logic       [NB-1:0]                     bank_land_free;
  logic       [NB-1:0][AXL_LAND_IDX_W-1:0] bank_land_free_idx;

  // banks -> response crossbar
  logic       [NB-1:0] bank_rdata_valid;
  axl_rdata_t [NB-1:0] bank_rdata;
  logic       [NB-1:0] bank_rdata_ready;
  logic       [NB-1:0] bank_wack_valid;
  axl_wack_t  [NB-1:0] bank_wack;
  logic       [NB-1:0] bank_wack_ready;

  // response crossbar -> requesters
  logic       [NR-1:0] port_rdata_valid;
  axl_rdata_t [NR-1:0] port_rdata;
  logic       [NR-1:0] port_wack_valid;
  axl_wack_t  [NR-1:0] port_wack;
  // ways with a scratchpad access decoded or in flight (front ends -> partition control)
  logic [AXL_MAX_WAYS-1:0] sp_busy_ways;

  // banks <-> memory-side managers
  logic          [NB-1:0]                     mem_rd_valid;
  axl_mem_rd_t   [NB-1:0]                     mem_rd;
  logic          [NB-1:0]                     mem_rd_ready;
  logic          [NB-1:0]                     fill_valid;
  axl_fill_hdr_t [NB-1:0]                     fill_hdr;
  logic          [NB-1:0][MW-1:0]             fill_data;
  logic          [NB-1:0]                     mem_wr_valid;
  axl_mem_wr_t   [NB-1:0]                     mem_wr;
  logic          [NB-1:0]                     mem_wr_ready;
  logic          [NB-1:0][AXL_WB_TRK_IDX_W-1:0] wb_rd_idx;
  logic          [NB-1:0][AXL_BEAT_IDX_W-1:0] wb_rd_beat;
  logic          [NB-1:0]                     wb_rd_last;
  logic          [NB-1:0][MW-1:0]             wb_rd_data;
  logic          [NB-1:0][MW/8-1:0]           wb_rd_strb;
  logic          [NB-1:0]                     wb_rd_poison;
  logic          [NB-1:0]                     wb_resp_valid;
  axl_wb_resp_t  [NB-1:0]                     wb_resp;
  // Bandwidth regulation: bank charges, state, crossbar stops; registers to and from the unit
  axl_bw_charge_t [NB-1:0]                     bw_charge;
  axl_bw_state_t                               bw_state;
  logic [NB-1:0][AXL_MAX_PARTS-1:0]            bw_stop;
  // way power control <-> banks, register block, maintenance engine
  logic [NW-1:0]                               pwr_alloc_off;   // folded into the way masks
  logic [NW-1:0]                               pwr_way_on;      // access gates
  logic [NW-1:0]                               pwr_ram_ret;     // data RAM power inputs
  logic [NW-1:0]                               pwr_ram_pd;
  logic                                        pwr_wake;        // wake event
  logic                                        pwr_cg_dis;      // idle clock gating off
  logic [NB-1:0][NW-1:0]                       bank_pwr_busy;
  logic [NB-1:0][NW-1:0]                       bank_pwr_wake_req;
  logic [NB-1:0]                               bank_cg_gated;
  axl_bw_cfg_t                                 bw_cfg;
  axl_bw_stat_t                                bw_stat;

  // banks -> error log and event counters
  logic         [NB-1:0][AXL_ERR_SRCS-1:0] err_valid;  // one link per bank and source
  axl_err_evt_t [NB-1:0][AXL_ERR_SRCS-1:0] err_evt;
  logic         [NB-1:0] evt_hit;
  logic         [NB-1:0] evt_miss;
  logic         [NB-1:0] evt_evict;
  logic         [NB-1:0] evt_pf_issued;  // prefetch MSHR allocated, first use, met in flight
  logic         [NB-1:0] evt_pf_useful;
  logic         [NB-1:0] evt_pf_late;
  logic         [NB-1:0] evt_pf_err;     // prefetch refill failed downstream (dropped)
  logic         [NB-1:0] inj_tag_done;   // error injection applied (pulses)
  logic         [NB-1:0] inj_data_done;

  // banks <-> prefetch merges <-> stream prefetcher
  logic                    [NB-1:0] pf_req_valid;
  axl_pf_req_t             [NB-1:0] pf_req;
  logic                    [NB-1:0] pf_req_ready;
  logic                    [NB-1:0] spf_req_valid;  // stream prefetcher's requests
  axl_pf_req_t             [NB-1:0] spf_req;
  logic                    [NB-1:0] spf_req_ready;
  logic                    [NB-1:0] dem_evt_valid;  // demand events to the list prefetcher
  axl_dem_evt_t            [NB-1:0] dem_evt;
  // list prefetcher: registers, internal requester (crossbar requester NR-1 with contexts)
  axl_lpf_ctl_t  [AXL_MAX_LPF_CTX-1:0] lpf_ctl;
  axl_lpf_stat_t [AXL_MAX_LPF_CTX-1:0] lpf_stat;
  logic                               lpf_req_valid;
  logic          [AXL_BANK_IDX_W-1:0] lpf_req_bank;
  axl_req_t                           lpf_req;
  axl_wline_t                         lpf_wlb_rdata;
  logic                    [NB-1:0] pf_evt_valid;
  axl_pf_evt_t             [NB-1:0] pf_evt;
  logic                    [NB-1:0] pf_pause;
  logic [AXL_BANK_IDX_W:0]          pf_evt_drop;
  // verilator lint_off UNUSEDSIGNAL
  // Stream state for coverage and tests; no status register reads it yet.
  logic [AXL_MAX_STREAMS-1:0]                     pf_stream_valid;
  logic [AXL_MAX_STREAMS-1:0][AXL_PF_DEPTH_W-1:0] pf_stream_depth;
  // verilator lint_on UNUSEDSIGNAL

  // banks <-> patrol scrubber (partition control section)
  logic           [NB-1:0] scrub_valid;
  axl_scrub_req_t [NB-1:0] scrub_req;
  logic           [NB-1:0] scrub_ready;

  // banks <-> maintenance engine (see the maintenance engine section below)
  logic        [NB-1:0]                     mnt_valid;
  axl_mnt_op_t [NB-1:0]                     mnt_op;
  logic        [NB-1:0]                     mnt_ready;
  logic        [NB-1:0]                     mnt_done;
  logic        [NB-1:0][AXL_MAX_WB_TRK-1:0] wb_trk_valid;
  logic        [NB-1:0][AXL_MAX_WB_TRK-1:0] wb_trk_free;
  axl_mnt_status_t                          mnt_status;

  // ---------------------------------------------------------------------------------------------
  // Port front ends and the scratchpad in-flight tracker
  // ---------------------------------------------------------------------------------------------
  axl_l2c_ports #(
    .Cfg(Cfg)
  ) u_ports (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    // AXI4 subordinate ports
    .s_axi_awvalid_i (s_axi_awvalid_i),
    .s_axi_awready_o (s_axi_awready_o),
    .s_axi_awid_i    (s_axi_awid_i),
    .s_axi_awaddr_i  (s_axi_awaddr_i),
    .s_axi_awlen_i   (s_axi_awlen_i),
    .s_axi_awsize_i  (s_axi_awsize_i),
    .s_axi_awburst_i (s_axi_awburst_i),
    .s_axi_awlock_i  (s_axi_awlock_i),
    .s_axi_awcache_i (s_axi_awcache_i),
    .s_axi_awprot_i  (s_axi_awprot_i),
    .s_axi_awqos_i   (s_axi_awqos_i),
    .s_axi_awuser_i  (s_axi_awuser_i),
    .s_axi_awatop_i  (s_axi_awatop_i),
    .s_axi_wvalid_i  (s_axi_wvalid_i),
    .s_axi_wready_o  (s_axi_wready_o),
    .s_axi_wdata_i   (s_axi_wdata_i),
    .s_axi_wstrb_i   (s_axi_wstrb_i),
    .s_axi_wlast_i   (s_axi_wlast_i),
    .s_axi_bvalid_o  (s_axi_bvalid_o),
    .s_axi_bready_i  (s_axi_bready_i),
    .s_axi_bid_o     (s_axi_bid_o),
    .s_axi_bresp_o   (s_axi_bresp_o),
    .s_axi_arvalid_i (s_axi_arvalid_i),
    .s_axi_arready_o (s_axi_arready_o),
    .s_axi_arid_i    (s_axi_arid_i),
    .s_axi_araddr_i  (s_axi_araddr_i),
    .s_axi_arlen_i   (s_axi_arlen_i),
    .s_axi_arsize_i  (s_axi_arsize_i),
    .s_axi_arburst_i (s_axi_arburst_i),
    .s_axi_arlock_i  (s_axi_arlock_i),
    .s_axi_arcache_i (s_axi_arcache_i),
    .s_axi_arprot_i  (s_axi_arprot_i),
    .s_axi_arqos_i   (s_axi_arqos_i),
    .s_axi_aruser_i  (s_axi_aruser_i),
    .s_axi_rvalid_o  (s_axi_rvalid_o),
    .s_axi_rready_i  (s_axi_rready_i),
    .s_axi_rid_o     (s_axi_rid_o),
    .s_axi_rdata_o   (s_axi_rdata_o),
    .s_axi_rresp_o   (s_axi_rresp_o),
    .s_axi_rlast_o   (s_axi_rlast_o),
    // configuration and status
    .cfg_i          (reg_cfg),
    .init_done_i    (init_done),
    // line requests to the request crossbar
    .req_valid_o    (port_req_valid[NP-1:0]),
    .req_bank_o     (port_req_bank[NP-1:0]),
    .req_o          (port_req[NP-1:0]),
    .req_credit_i   (port_req_credit[NP-1:0]),
    // write line buffer read ports (request crossbar's write-data path)
    .wlb_rd_valid_i (port_wlb_rd_valid[NP-1:0]),
    .wlb_rd_slot_i  (port_wlb_rd_slot[NP-1:0]),
    .wlb_rdata_o    (port_wlb_rdata[NP-1:0]),
    // read data and completions from the response crossbar
    .rdata_valid_i  (port_rdata_valid[NP-1:0]),
    .rdata_i        (port_rdata[NP-1:0]),
    .wack_valid_i   (port_wack_valid[NP-1:0]),
    .wack_i         (port_wack[NP-1:0]),
    // partition control
    .sp_busy_ways_o (sp_busy_ways)
  );

  // ---------------------------------------------------------------------------------------------
  // Request and response crossbars
  // ---------------------------------------------------------------------------------------------
  axl_req_xbar #(
    .Cfg(Cfg)
  ) u_req_xbar (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cfg_i            (reg_cfg),
    // from the port front ends
    .port_req_valid_i (port_req_valid),
    .port_req_bank_i  (port_req_bank),
    .port_req_i       (port_req),
    .port_req_credit_o(port_req_credit),
    .port_wlb_rd_valid_o(port_wlb_rd_valid),
    .port_wlb_rd_slot_o(port_wlb_rd_slot),
    .port_wlb_rdata_i (port_wlb_rdata),
    // to the banks
    .bank_req_valid_o (bank_req_valid),
    .bank_req_o       (bank_req),
    .bank_req_credit_i(bank_req_credit),
    .bank_wdata_valid_o(bank_wdata_valid),
    .bank_wdata_land_o(bank_wdata_land),
    .bank_wdata_o     (bank_wdata),
    .bank_land_free_i (bank_land_free),
    .bank_land_free_idx_i(bank_land_free_idx),
    .bank_bw_stop_i      (bw_stop),
    .bw_state_i          (bw_state)
  );

  axl_resp_xbar #(
    .Cfg(Cfg)
  ) u_resp_xbar (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    // from the banks
    .bank_rdata_valid_i(bank_rdata_valid),
    .bank_rdata_i      (bank_rdata),
    .bank_rdata_ready_o(bank_rdata_ready),
    .bank_wack_valid_i (bank_wack_valid),
    .bank_wack_i       (bank_wack),
    .bank_wack_ready_o (bank_wack_ready),
    // to the port front ends
    .port_rdata_valid_o(port_rdata_valid),
    .port_rdata_o      (port_rdata),
    .port_wack_valid_o (port_wack_valid),
    .port_wack_o       (port_wack)
  );

  // ---------------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------------
  axl_l2c_banks #(
    .Cfg(Cfg)
  ) u_banks (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .test_en_i      (test_en_i),
    // fuses and the bank map
    .fuse_bank_dis_i(fuse_bank_dis_i),
    .fuse_valid_i   (fuse_valid_i),
    .bank_drop_o    (map_bank_drop),
    .spare_status_o (spare_status),
    .cfg_i          (reg_cfg),
    .init_done_o    (bank_init_done),
    .valid_any_o    (bank_valid_any),
    // demand requests from the request crossbar
    .req_valid_i    (bank_req_valid),
    .req_i          (bank_req),
    .req_credit_o   (bank_req_credit),
    .wdata_valid_i  (bank_wdata_valid),
    .wdata_land_i   (bank_wdata_land),
    .wdata_i        (bank_wdata),
    .land_free_o    (bank_land_free),
    .land_free_idx_o(bank_land_free_idx),
    // responses to the response crossbar
    .rdata_valid_o  (bank_rdata_valid),
    .rdata_o        (bank_rdata),
    .rdata_ready_i  (bank_rdata_ready),
    .wack_valid_o   (bank_wack_valid),
    .wack_o         (bank_wack),
    .wack_ready_i   (bank_wack_ready),
    // memory-side manager
    .mem_rd_valid_o (mem_rd_valid),
    .mem_rd_o       (mem_rd),
    .mem_rd_ready_i (mem_rd_ready),
    .fill_valid_i   (fill_valid),
    .fill_hdr_i     (fill_hdr),
    .fill_data_i    (fill_data),
    .mem_wr_valid_o (mem_wr_valid),
    .mem_wr_o       (mem_wr),
    .mem_wr_ready_i (mem_wr_ready),
    .wb_rd_idx_i    (wb_rd_idx),
    .wb_rd_beat_i   (wb_rd_beat),
    .wb_rd_last_i   (wb_rd_last),
    .wb_rd_data_o   (wb_rd_data),
    .wb_rd_strb_o   (wb_rd_strb),
    .wb_rd_poison_o (wb_rd_poison),
    .wb_resp_valid_i(wb_resp_valid),
    .wb_resp_i      (wb_resp),
    // prefetcher
    .pf_req_valid_i (pf_req_valid),
    .pf_req_i       (pf_req),
    .pf_req_ready_o (pf_req_ready),
    .pf_evt_valid_o (pf_evt_valid),
    .pf_evt_o       (pf_evt),
    .dem_evt_valid_o(dem_evt_valid),
    .dem_evt_o      (dem_evt),
    .pf_pause_o     (pf_pause),
    // maintenance engine and partition control
    .mnt_valid_i    (mnt_valid),
    .mnt_op_i       (mnt_op),
    .mnt_ready_o    (mnt_ready),
    .mnt_done_o     (mnt_done),
    .wb_trk_valid_o (wb_trk_valid),
    .wb_trk_free_o  (wb_trk_free),
    // scrubber
    .scrub_valid_i  (scrub_valid),
    .scrub_i        (scrub_req),
    .scrub_ready_o  (scrub_ready),
    // errors and event counters
    .err_valid_o    (err_valid),
    .err_o          (err_evt),
    .evt_hit_o      (evt_hit),
    .evt_miss_o     (evt_miss),
    .evt_evict_o    (evt_evict),
    .evt_pf_issued_o(evt_pf_issued),
    .evt_pf_useful_o(evt_pf_useful),
    .evt_pf_late_o  (evt_pf_late),
    .evt_pf_err_o   (evt_pf_err),
    // error injection done
    .inj_tag_done_o (inj_tag_done),
    .inj_data_done_o(inj_data_done),
    .bw_charge_o    (bw_charge),
    .bw_state_i     (bw_state),
    .bw_stop_o      (bw_stop),
    // way power gating and idle clock gating
    .pwr_way_on_i   (pwr_way_on),
    .pwr_ram_ret_i  (pwr_ram_ret),
    .pwr_ram_pd_i   (pwr_ram_pd),
    .pwr_wake_i     (pwr_wake),
    .pwr_cg_dis_i   (pwr_cg_dis),
    .pwr_busy_o     (bank_pwr_busy),
    .pwr_wake_req_o (bank_pwr_wake_req),
    .cg_gated_o     (bank_cg_gated)
  );

  assign init_done = &bank_init_done;

  // ---------------------------------------------------------------------------------------------
  // Stream prefetcher: events from every bank, one prefetch queue per bank
  // ---------------------------------------------------------------------------------------------
  axl_prefetcher #(
    .Cfg(Cfg)
  ) u_prefetcher (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .cfg_i         (reg_cfg),
    // events from the banks
    .evt_valid_i   (pf_evt_valid),
    .evt_i         (pf_evt),
    // prefetch requests to the banks, through the merges of axl_l2c_pf
    .req_valid_o   (spf_req_valid),
    .req_o         (spf_req),
    .req_ready_i   (spf_req_ready),
    .pause_i       (pf_pause),
    // status
    .evt_drop_o    (pf_evt_drop),
    .stream_valid_o(pf_stream_valid),
    .stream_depth_o(pf_stream_depth)
  );

  // ---------------------------------------------------------------------------------------------
  // List prefetcher and the per-bank prefetch merges (List prefetcher chapter)
  // ---------------------------------------------------------------------------------------------
  logic [NB-1:0]      lpf_req_credit;
  logic               lpf_wlb_rd_valid;
  logic [AXL_WLB_IDX_W-1:0] lpf_wlb_rd_slot;
  logic               lpf_rdata_valid;
  axl_rdata_t         lpf_rdata;
  logic               lpf_wack_valid;
  axl_wack_t          lpf_wack;

  if (NR > NP) begin : gen_lpf_link
    assign port_req_valid[NR-1] = lpf_req_valid;
    assign port_req_bank[NR-1]  = lpf_req_bank;
    assign port_req[NR-1]       = lpf_req;
    assign port_wlb_rdata[NR-1] = lpf_wlb_rdata;
    assign lpf_req_credit       = port_req_credit[NR-1];
    assign lpf_wlb_rd_valid     = port_wlb_rd_valid[NR-1];
    assign lpf_wlb_rd_slot      = port_wlb_rd_slot[NR-1];
    assign lpf_rdata_valid      = port_rdata_valid[NR-1];
    assign lpf_rdata            = port_rdata[NR-1];
    assign lpf_wack_valid       = port_wack_valid[NR-1];
    assign lpf_wack             = port_wack[NR-1];
  end else begin : gen_no_lpf_link
    logic unused_lpf_link;
    assign lpf_req_credit    = '0;
    assign lpf_wlb_rd_valid  = 1'b0;
    assign lpf_wlb_rd_slot   = '0;
    assign lpf_rdata_valid   = 1'b0;
    assign lpf_rdata         = '0;
    assign lpf_wack_valid    = 1'b0;
    assign lpf_wack          = '0;
    assign unused_lpf_link   = ^{lpf_req_valid, lpf_req_bank, lpf_req, lpf_wlb_rdata};
  end

  axl_l2c_pf #(
    .Cfg(Cfg)
  ) u_pf (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cfg_i          (reg_cfg),
    // registers
    .lpf_ctl_i      (lpf_ctl),
    .lpf_stat_o     (lpf_stat),
    // demand events
    .dem_evt_valid_i(dem_evt_valid),
    .dem_evt_i      (dem_evt),
    // stream prefetcher and banks
    .stream_valid_i (spf_req_valid),
    .stream_i       (spf_req),
    .stream_ready_o (spf_req_ready),
    .bank_pf_valid_o(pf_req_valid),
    .bank_pf_o      (pf_req),
    .bank_pf_ready_i(pf_req_ready),
    // internal requester
    .req_valid_o    (lpf_req_valid),
    .req_bank_o     (lpf_req_bank),
    .req_o          (lpf_req),
    .req_credit_i   (lpf_req_credit),
    .wlb_rd_valid_i (lpf_wlb_rd_valid),
    .wlb_rd_slot_i  (lpf_wlb_rd_slot),
    .wlb_rdata_o    (lpf_wlb_rdata),
    .rdata_valid_i  (lpf_rdata_valid),
    .rdata_i        (lpf_rdata),
    .wack_valid_i   (lpf_wack_valid),
    .wack_i         (lpf_wack)
  );

  // ---------------------------------------------------------------------------------------------
  // Partition control, scratchpad in-flight tracker and patrol scrubber
  // ---------------------------------------------------------------------------------------------
  logic                     sp_req_valid;    // register block -> partition control
  logic [AXL_WAY_CNT_W-1:0] sp_req_ways;
  axl_sp_status_t           sp_status;
  logic [AXL_WAY_CNT_W-1:0] sp_ways;         // partition control -> every unit (cfg)
  logic [AXL_WAY_CNT_W-1:0] sp_alloc_off;
  logic [AXL_SCRUB_PASS_W-1:0] scrub_pass;
  // register block -> maintenance engine command queue; partition control -> split commands
  logic                     split_cmd_valid;
  axl_mnt_cmd_t             split_cmd;
  logic                     split_cmd_ready;
  logic                     split_done;

  // Every unit reads the scratchpad split fields from partition control. The ways that way
  // power control takes out of allocation leave every partition's allocation mask here, ahead
  // of the banks' configuration register, so the S2 decision sees one mask as before.
  always_comb begin : cfg_override
    reg_cfg              = regs_cfg;
    reg_cfg.sp_ways      = sp_ways;
    reg_cfg.sp_alloc_off = sp_alloc_off;
    for (int p = 0; p < AXL_MAX_PARTS; p++) begin
      reg_cfg.part_way_mask[p] = regs_cfg.part_way_mask[p] & ~AXL_MAX_WAYS'(pwr_alloc_off);
    end
    // Banks in use, from the bank map (static after the fuse sample)
    reg_cfg.bank_drop = map_bank_drop;
  end

  axl_part_ctrl #(
    .Cfg(Cfg)
  ) u_part_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .sp_req_valid_i   (sp_req_valid),
    .sp_req_ways_i    (sp_req_ways),
    .sp_status_o      (sp_status),
    .split_cmd_valid_o(split_cmd_valid),
    .split_cmd_o      (split_cmd),
    .split_cmd_ready_i(split_cmd_ready),
    .split_done_i     (split_done),
    .sp_busy_ways_i   (sp_busy_ways),
    .sp_ways_o        (sp_ways),
    .sp_alloc_off_o   (sp_alloc_off)
  );

  axl_scrubber #(
    .Cfg(Cfg)
  ) u_scrubber (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .cfg_i        (reg_cfg),
    .scrub_valid_o(scrub_valid),
    .scrub_o      (scrub_req),
    .scrub_ready_i(scrub_ready),
    .pass_cnt_o   (scrub_pass)
  );

  // ---------------------------------------------------------------------------------------------
  // Memory-side managers, one per manager port
  // ---------------------------------------------------------------------------------------------
  axl_l2c_mports #(
    .Cfg(Cfg)
  ) u_mports (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    // banks: refills and fill beats
    .mem_rd_valid_i (mem_rd_valid),
    .mem_rd_i       (mem_rd),
    .mem_rd_ready_o (mem_rd_ready),
    .fill_valid_o   (fill_valid),
    .fill_hdr_o     (fill_hdr),
    .fill_data_o    (fill_data),
    // banks: write-backs, W beat reads of the eviction buffers, B responses
    .mem_wr_valid_i (mem_wr_valid),
    .mem_wr_i       (mem_wr),
    .mem_wr_ready_o (mem_wr_ready),
    .wb_rd_idx_o    (wb_rd_idx),
    .wb_rd_beat_o   (wb_rd_beat),
    .wb_rd_last_o   (wb_rd_last),
    .wb_rd_data_i   (wb_rd_data),
    .wb_rd_strb_i   (wb_rd_strb),
    .wb_rd_poison_i (wb_rd_poison),
    .wb_resp_valid_o(wb_resp_valid),
    .wb_resp_o      (wb_resp),
    .bw_charge_i    (bw_charge),
    .bw_cfg_i       (bw_cfg),
    .bw_stat_o      (bw_stat),
    .bw_state_o     (bw_state),
    // AXI4 manager ports
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awlock_o  (m_axi_awlock_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_awqos_o   (m_axi_awqos_o),
    .m_axi_awuser_o  (m_axi_awuser_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_wuser_o   (m_axi_wuser_o),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arlock_o  (m_axi_arlock_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_arqos_o   (m_axi_arqos_o),
    .m_axi_aruser_o  (m_axi_aruser_o),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Status to the register block; bits of banks a configuration does not have read zero
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    unit_status                = '0;
    unit_status.bank_init_done = AXL_MAX_BANKS'(bank_init_done);
    unit_status.bank_valid_any = AXL_MAX_BANKS'(bank_valid_any);
    unit_status.evt_hit        = AXL_MAX_BANKS'(evt_hit);
    unit_status.evt_miss       = AXL_MAX_BANKS'(evt_miss);
    unit_status.evt_evict      = AXL_MAX_BANKS'(evt_evict);
    unit_status.evt_pf_issued  = AXL_MAX_BANKS'(evt_pf_issued);
    unit_status.evt_pf_useful  = AXL_MAX_BANKS'(evt_pf_useful);
    unit_status.evt_pf_late    = AXL_MAX_BANKS'(evt_pf_late);
    unit_status.evt_pf_err     = AXL_MAX_BANKS'(evt_pf_err);
    unit_status.evt_inj_tag_done  = AXL_MAX_BANKS'(inj_tag_done);
    unit_status.evt_inj_data_done = AXL_MAX_BANKS'(inj_data_done);
    unit_status.pf_evt_drop    = pf_evt_drop;
    unit_status.mnt            = mnt_status;
    unit_status.sp             = sp_status;
    unit_status.scrub_pass     = scrub_pass;
    unit_status.spare          = spare_status;
    // The demand event payload is loaded by every demand access, the internal requester's
    // too, in the cycle of its evt_hit or evt_miss pulse: its partition is theirs.
    for (int b = 0; b < int'(NB); b++) begin
      unit_status.evt_dem_part[b] = dem_evt[b].part;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Maintenance engine, register block, error log and way power control
  // ---------------------------------------------------------------------------------------------
  axl_l2c_ctrl #(
    .Cfg(Cfg)
  ) u_ctrl (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .test_en_i          (test_en_i),
    .reg_cfg_i          (reg_cfg),
    .mnt_status_o       (mnt_status),
    .split_cmd_valid_i  (split_cmd_valid),
    .split_cmd_i        (split_cmd),
    .split_cmd_ready_o  (split_cmd_ready),
    .split_done_o       (split_done),
    .mnt_valid_o        (mnt_valid),
    .mnt_op_o           (mnt_op),
    .mnt_ready_i        (mnt_ready),
    .mnt_done_i         (mnt_done),
    .wb_trk_valid_i     (wb_trk_valid),
    .wb_trk_free_i      (wb_trk_free),
    .pclk_i             (pclk_i),
    .presetn_i          (presetn_s),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pprot_i            (pprot_i),
    .prdata_o           (prdata_o),
    .pready_o           (pready_o),
    .pslverr_o          (pslverr_o),
    .regs_cfg_o         (regs_cfg),
    .unit_status_i      (unit_status),
    .sp_req_valid_o     (sp_req_valid),
    .sp_req_ways_o      (sp_req_ways),
    .lpf_ctl_o          (lpf_ctl),
    .lpf_stat_i         (lpf_stat),
    .bw_cfg_o           (bw_cfg),
    .bw_state_i         (bw_state),
    .bw_stat_i          (bw_stat),
    .irq_err_o          (irq_err_o),
    .irq_maint_o        (irq_maint_o),
    .err_valid_i        (err_valid),
    .err_evt_i          (err_evt),
    .sp_status_i        (sp_status),
    .pwr_way_on_o       (pwr_way_on),
    .pwr_alloc_off_o    (pwr_alloc_off),
    .pwr_ram_ret_o      (pwr_ram_ret),
    .pwr_ram_pd_o       (pwr_ram_pd),
    .pwr_wake_o         (pwr_wake),
    .pwr_cg_dis_o       (pwr_cg_dis),
    .bank_pwr_busy_i    (bank_pwr_busy),
    .bank_pwr_wake_req_i(bank_pwr_wake_req),
    .bank_cg_gated_i    (bank_cg_gated),
    .pwr_ret_req_o      (pwr_ret_req_o),
    .pwr_ret_ack_i      (pwr_ret_ack_i),
    .pwr_off_req_o      (pwr_off_req_o),
    .pwr_off_ack_i      (pwr_off_ack_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The tag walk runs once after reset: ready banks stay ready until the next reset.
  `AXL_ASSERT(a_init_done_stays, init_done |=> init_done, clk_i, rst_n)
  // No unknown valid or ready leaves the block once out of reset.
  `AXL_ASSERT_KNOWN(a_s_valid_known, {s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o,
                                      s_axi_arready_o, s_axi_rvalid_o}, clk_i, rst_n)
  `AXL_ASSERT_KNOWN(a_m_valid_known, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o,
                                      m_axi_arvalid_o, m_axi_rready_o}, clk_i, rst_n)
  `AXL_ASSERT_KNOWN(a_irq_known, {irq_err_o, irq_maint_o}, clk_i, rst_n)
  // Before the tag walk ends no request may be accepted.
  logic addr_accept_any;  // some AR or AW handshake this cycle
  assign addr_accept_any = |{s_axi_arvalid_i & s_axi_arready_o, s_axi_awvalid_i & s_axi_awready_o};
  `AXL_ASSERT(a_no_accept_before_init, !init_done |-> !addr_accept_any, clk_i, rst_n)

endmodule
