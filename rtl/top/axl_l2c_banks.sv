// -----------------------------------------------------------------------------------------------
// axl_l2c_banks -- the bank array of the top level: the physical banks, and the bank map that
//            puts the logical banks of the per-bank links onto them.
// Function : every per-bank link of the top level (request crossbar and its write-data path,
//            response crossbar, memory-side managers, prefetchers, maintenance engine,
//            scrubber, error log, event counters, bandwidth regulation) enters and leaves here
//            as an array over the logical banks; element n is logical bank n's link (the
//            memory-side links: manager slot n). With a spare bank (Cfg.num_spare) the fuses
//            are sampled once after reset and logical bank n is routed to the n-th good
//            physical bank through static AND-OR selects (Bank sparing chapter); an idle
//            physical bank is held in reset with its clock gated. Without a spare the links
//            pass straight to the banks.
// Latency  : none added: the selects are static, from registers, in the link wires.
// Handshake: each link keeps the handshake of the bank port it carries (Interfaces chapter).
//            The banks leave reset two cycles after the fuse sample.
// -----------------------------------------------------------------------------------------------

`include "axl_assert.svh"

module axl_l2c_banks
  import axl_pkg::*;
  import axl_bw_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned NB  = Cfg.num_banks,
  localparam int unsigned NPB = axl_pbanks(Cfg),
  localparam int unsigned MW  = Cfg.mem_data_w,
  localparam int unsigned NW  = Cfg.num_ways
) (
  input  logic clk_i,      // core clock
  input  logic rst_ni,     // core reset, active low, synchronized
  input  logic test_en_i,  // test mode: bank clock gates open, bank resets from rst_ni
  // fuses (Bank sparing chapter; ignored without a spare)
  input  logic           [NPB-1:0]                      fuse_bank_dis_i,
  input  logic                                          fuse_valid_i,
  // bank map toward the configuration record and the register block
  output logic           [AXL_BANK_DROP_W-1:0]          bank_drop_o,
  output axl_spare_status_t                             spare_status_o,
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
  // memory-side manager, one element per manager slot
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
  // same for every bank; busy, wake requests and the gated flag per logical bank
  input  logic           [NW-1:0]                       pwr_way_on_i,
  input  logic           [NW-1:0]                       pwr_ram_ret_i,
  input  logic           [NW-1:0]                       pwr_ram_pd_i,
  input  logic                                          pwr_wake_i,
  input  logic                                          pwr_cg_dis_i,
  output logic           [NB-1:0][NW-1:0]               pwr_busy_o,
  output logic           [NB-1:0][NW-1:0]               pwr_wake_req_o,
  output logic           [NB-1:0]                       cg_gated_o
);

  localparam int unsigned BankBits = axl_bank_bits(Cfg);
  localparam int unsigned SetBits = axl_set_bits(Cfg);
  localparam int unsigned WayBits = axl_log2(Cfg.num_ways);

  `AXL_ELAB_CHECK(gen_chk_banks, NB >= 1 && NB <= AXL_MAX_BANKS, "axl_l2c_banks: bank count")
  `AXL_ELAB_CHECK(gen_chk_pbanks, NPB <= AXL_MAX_PBANKS, "axl_l2c_banks: physical bank count")

  // ---------------------------------------------------------------------------------------------
  // Link groups of one bank: toward the bank and from it, on the crossbar side (indexed by
  // logical bank) and on the memory side (indexed by manager slot)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                        req_valid;
    axl_req_t                    req;
    logic                        wdata_valid;
    logic [AXL_LAND_IDX_W-1:0]   wdata_land;
    axl_wline_t                  wdata;
    logic                        rdata_ready;
    logic                        wack_ready;
    logic                        pf_req_valid;
    axl_pf_req_t                 pf_req;
    logic                        mnt_valid;
    axl_mnt_op_t                 mnt_op;
    logic                        scrub_valid;
    axl_scrub_req_t              scrub;
  } bank_in_t;

  typedef struct packed {
    logic                                      init_done;
    logic                                      valid_any;
    logic                                      req_credit;
    logic                                      land_free;
    logic [AXL_LAND_IDX_W-1:0]                 land_free_idx;
    logic                                      rdata_valid;
    axl_rdata_t                                rdata;
    logic                                      wack_valid;
    axl_wack_t                                 wack;
    logic                                      pf_req_ready;
    logic                                      pf_evt_valid;
    axl_pf_evt_t                               pf_evt;
    logic                                      dem_evt_valid;
    axl_dem_evt_t                              dem_evt;
    logic                                      pf_pause;
    logic                                      mnt_ready;
    logic                                      mnt_done;
    logic [AXL_MAX_WB_TRK-1:0]                 wb_trk_valid;
    logic [AXL_MAX_WB_TRK-1:0]                 wb_trk_free;
    logic                                      scrub_ready;
    logic [AXL_ERR_SRCS-1:0]                   err_valid;
    axl_err_evt_t [AXL_ERR_SRCS-1:0]           err;
    logic                                      evt_hit;
    logic                                      evt_miss;
    logic                                      evt_evict;
    logic                                      evt_pf_issued;
    logic                                      evt_pf_useful;
    logic                                      evt_pf_late;
    logic                                      evt_pf_err;
    logic                                      inj_tag_done;
    logic                                      inj_data_done;
    axl_bw_charge_t                            bw_charge;
    logic [AXL_MAX_PARTS-1:0]                  bw_stop;
    logic [NW-1:0]                             pwr_busy;
    logic [NW-1:0]                             pwr_wake_req;
    logic                                      cg_gated;
  } bank_out_t;

  typedef struct packed {
    logic                          mem_rd_ready;
    logic                          fill_valid;
    axl_fill_hdr_t                 fill_hdr;
    logic [MW-1:0]                 fill_data;
    logic                          mem_wr_ready;
    logic [AXL_WB_TRK_IDX_W-1:0]   wb_rd_idx;
    logic [AXL_BEAT_IDX_W-1:0]     wb_rd_beat;
    logic                          wb_rd_last;
    logic                          wb_resp_valid;
    axl_wb_resp_t                  wb_resp;
  } mem_in_t;

  typedef struct packed {
    logic                          mem_rd_valid;
    axl_mem_rd_t                   mem_rd;
    logic                          mem_wr_valid;
    axl_mem_wr_t                   mem_wr;
    logic [MW-1:0]                 wb_rd_data;
    logic [MW/8-1:0]               wb_rd_strb;
    logic                          wb_rd_poison;
  } mem_out_t;

  bank_in_t  [NB-1:0]  lin;     // logical banks, toward the banks
  bank_out_t [NB-1:0]  lout;    // logical banks, from the banks
  mem_in_t   [NB-1:0]  min_s;   // manager slots, toward the banks
  mem_out_t  [NB-1:0]  mout_s;  // manager slots, from the banks
  bank_in_t  [NPB-1:0] pin;     // physical banks, toward the banks
  bank_out_t [NPB-1:0] pout;    // physical banks, from the banks
  mem_in_t   [NPB-1:0] min_p;
  mem_out_t  [NPB-1:0] mout_p;
  logic      [NPB-1:0] bank_clk;    // clock of each physical bank
  logic      [NPB-1:0] bank_rst_n;  // reset of each physical bank
  axl_reg_cfg_t [NPB-1:0] bank_cfg; // configuration of each physical bank

  always_comb begin : pack_logical
    for (int unsigned n = 0; n < NB; n++) begin
      lin[n].req_valid    = req_valid_i[n];
      lin[n].req          = req_i[n];
      lin[n].wdata_valid  = wdata_valid_i[n];
      lin[n].wdata_land   = wdata_land_i[n];
      lin[n].wdata        = wdata_i[n];
      lin[n].rdata_ready  = rdata_ready_i[n];
      lin[n].wack_ready   = wack_ready_i[n];
      lin[n].pf_req_valid = pf_req_valid_i[n];
      lin[n].pf_req       = pf_req_i[n];
      lin[n].mnt_valid    = mnt_valid_i[n];
      lin[n].mnt_op       = mnt_op_i[n];
      lin[n].scrub_valid  = scrub_valid_i[n];
      lin[n].scrub        = scrub_i[n];
      min_s[n].mem_rd_ready  = mem_rd_ready_i[n];
      min_s[n].fill_valid    = fill_valid_i[n];
      min_s[n].fill_hdr      = fill_hdr_i[n];
      min_s[n].fill_data     = fill_data_i[n];
      min_s[n].mem_wr_ready  = mem_wr_ready_i[n];
      min_s[n].wb_rd_idx     = wb_rd_idx_i[n];
      min_s[n].wb_rd_beat    = wb_rd_beat_i[n];
      min_s[n].wb_rd_last    = wb_rd_last_i[n];
      min_s[n].wb_resp_valid = wb_resp_valid_i[n];
      min_s[n].wb_resp       = wb_resp_i[n];
    end
  end

  always_comb begin : unpack_logical
    for (int unsigned n = 0; n < NB; n++) begin
      init_done_o[n]     = lout[n].init_done;
      valid_any_o[n]     = lout[n].valid_any;
      req_credit_o[n]    = lout[n].req_credit;
      land_free_o[n]     = lout[n].land_free;
      land_free_idx_o[n] = lout[n].land_free_idx;
      rdata_valid_o[n]   = lout[n].rdata_valid;
      rdata_o[n]         = lout[n].rdata;
      wack_valid_o[n]    = lout[n].wack_valid;
      wack_o[n]          = lout[n].wack;
      pf_req_ready_o[n]  = lout[n].pf_req_ready;
      pf_evt_valid_o[n]  = lout[n].pf_evt_valid;
      pf_evt_o[n]        = lout[n].pf_evt;
      dem_evt_valid_o[n] = lout[n].dem_evt_valid;
      dem_evt_o[n]       = lout[n].dem_evt;
      pf_pause_o[n]      = lout[n].pf_pause;
      mnt_ready_o[n]     = lout[n].mnt_ready;
      mnt_done_o[n]      = lout[n].mnt_done;
      wb_trk_valid_o[n]  = lout[n].wb_trk_valid;
      wb_trk_free_o[n]   = lout[n].wb_trk_free;
      scrub_ready_o[n]   = lout[n].scrub_ready;
      err_valid_o[n]     = lout[n].err_valid;
      err_o[n]           = lout[n].err;
      evt_hit_o[n]       = lout[n].evt_hit;
      evt_miss_o[n]      = lout[n].evt_miss;
      evt_evict_o[n]     = lout[n].evt_evict;
      evt_pf_issued_o[n] = lout[n].evt_pf_issued;
      evt_pf_useful_o[n] = lout[n].evt_pf_useful;
      evt_pf_late_o[n]   = lout[n].evt_pf_late;
      evt_pf_err_o[n]    = lout[n].evt_pf_err;
      inj_tag_done_o[n]  = lout[n].inj_tag_done;
      inj_data_done_o[n] = lout[n].inj_data_done;
      bw_charge_o[n]     = lout[n].bw_charge;
      bw_stop_o[n]       = lout[n].bw_stop;
      pwr_busy_o[n]      = lout[n].pwr_busy;
      pwr_wake_req_o[n]  = lout[n].pwr_wake_req;
      cg_gated_o[n]      = lout[n].cg_gated;
      mem_rd_valid_o[n]  = mout_s[n].mem_rd_valid;
      mem_rd_o[n]        = mout_s[n].mem_rd;
      mem_wr_valid_o[n]  = mout_s[n].mem_wr_valid;
      mem_wr_o[n]        = mout_s[n].mem_wr;
      wb_rd_data_o[n]    = mout_s[n].wb_rd_data;
      wb_rd_strb_o[n]    = mout_s[n].wb_rd_strb;
      wb_rd_poison_o[n]  = mout_s[n].wb_rd_poison;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bank map: fuse sample, selects, idle banks held in reset with their clocks gated
  // ---------------------------------------------------------------------------------------------
  if (Cfg.num_spare != 0) begin : gen_spare
    logic                     sampled;
    logic                     fuse_valid;
    logic [NPB-1:0]           dis;
    logic                     map_valid;
    logic [NPB-1:0][NB-1:0]   sel;      // physical p serves logical n
    logic [NPB-1:0][NB-1:0]   msel;     // physical p is on manager slot m
    logic [NB-1:0][NPB-1:0]   sel_t;    // logical n is served by physical p
    logic [NB-1:0][NPB-1:0]   msel_t;
    logic [NPB-1:0]           run;      // physical p serves a logical bank
    logic [NB-1:0]            use_mask;
    logic                     use_any;
    logic [NPB-1:0]           run_q;    // registered: bank reset release
    logic [NPB-1:0]           clk_en_q; // bank clock enable: until the map, then running banks
    bank_out_t [NB-1:0]       lout_map;
    bank_in_t  [NB-1:0]       lin_sp;   // lin with the scratchpad set field moved into place
    logic [AXL_BANK_DROP_W-1:0] bank_drop;
    axl_reg_cfg_t [NPB-1:0]    cfg_p;    // configuration of each physical bank

    `AXL_ELAB_CHECK(g_chk_sp_ways, WayBits >= BankBits,
                    "axl_l2c_banks: the degraded scratchpad mapping needs ways >= banks")

    // Degraded operation on 2^u banks (Bank sparing chapter): a scratchpad window line L maps to
    // bank L[u-1:0], set L[u+s-1:u] and way slot L >> (u+s), while the bank takes its set from
    // line address bits [b+s-1:b]. The offset bits of a scratchpad access are permuted within
    // the window so that the set sits there: {way slot high bits, set, way slot low bits,
    // bank}. The permutation is one-to-one, leaves the address in the aperture and is the
    // identity with u = b. A static select: one multiplexer level on the line address.
    function automatic logic [AXL_LA_W-1:0] sp_move(logic [AXL_LA_W-1:0] la,
                                                    logic [AXL_BANK_DROP_W-1:0] d);
      logic [AXL_LA_W-1:0] bank;
      logic [AXL_LA_W-1:0] set;
      logic [AXL_LA_W-1:0] slot;
      logic [AXL_LA_W-1:0] upper;
      int unsigned         u;
      u     = BankBits - int'(d);
      bank  = la & AXL_LA_W'((64'd1 << u) - 64'd1);
      set   = (la >> u) & AXL_LA_W'((64'd1 << SetBits) - 64'd1);
      slot  = (la >> (u + SetBits)) & AXL_LA_W'((64'd1 << WayBits) - 64'd1);
      upper = la & ~AXL_LA_W'((64'd1 << (u + SetBits + WayBits)) - 64'd1);
      return upper | bank | ((slot & AXL_LA_W'((64'd1 << int'(d)) - 64'd1)) << u)
           | (set << BankBits) | ((slot >> int'(d)) << (BankBits + SetBits));
    endfunction

    always_comb begin : scratch_set
      lin_sp = lin;
      for (int unsigned n = 0; n < NB; n++) begin
        if (lin[n].req.scratch) begin
          lin_sp[n].req.la = sp_move(lin[n].req.la, bank_drop);
        end
      end
    end

    assign bank_drop_o = bank_drop;

    // Error injection names a logical bank (ERR_INJ.BANK): only the physical bank that serves it
    // keeps the armed fields, with the bank field set to the index the bank compares with.
    always_comb begin : inj_cfg
      for (int unsigned p = 0; p < NPB; p++) begin
        logic target;  // physical bank p serves the logical bank ERR_INJ names
        target = 1'b0;
        for (int unsigned n = 0; n < NB; n++) begin
          if ((AXL_BANK_IDX_W'(n) == cfg_i.inj_bank) && sel[p][n]) begin
            target = 1'b1;
          end
        end
        cfg_p[p]          = cfg_i;
        cfg_p[p].inj_bank = AXL_BANK_IDX_W'(p);
        if (!target) begin
          cfg_p[p].inj_tag_bits  = '0;
          cfg_p[p].inj_data_bits = '0;
        end
      end
    end
    for (genvar p = 0; p < NPB; p++) begin : gen_cfg
      assign bank_cfg[p] = cfg_p[p];
    end

    axl_fuse_sample #(
      .NPB(NPB)
    ) u_fuse (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fuse_valid_i   (fuse_valid_i),
      .fuse_bank_dis_i(fuse_bank_dis_i),
      .sampled_o      (sampled),
      .fuse_valid_o   (fuse_valid),
      .dis_o          (dis)
    );

    axl_bank_map #(
      .Cfg(Cfg)
    ) u_map (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sampled_i   (sampled),
      .fuse_valid_i(fuse_valid),
      .dis_i       (dis),
      .valid_o     (map_valid),
      .sel_o       (sel),
      .msel_o      (msel),
      .run_o       (run),
      .use_o       (use_mask),
      .any_o       (use_any),
      .bank_drop_o (bank_drop),
      .status_o    (spare_status_o)
    );

    always_comb begin : transpose
      for (int unsigned n = 0; n < NB; n++) begin
        for (int unsigned p = 0; p < NPB; p++) begin
          sel_t[n][p]  = sel[p][n];
          msel_t[n][p] = msel[p][n];
        end
      end
    end

    axl_bank_xmap #(
      .W ($bits(bank_in_t)),
      .NI(NB),
      .NO(NPB)
    ) u_in_map (
      .sel_i(sel),
      .in_i (lin_sp),
      .out_o(pin)
    );

    axl_bank_xmap #(
      .W ($bits(bank_out_t)),
      .NI(NPB),
      .NO(NB)
    ) u_out_map (
      .sel_i(sel_t),
      .in_i (pout),
      .out_o(lout_map)
    );

    axl_bank_xmap #(
      .W ($bits(mem_in_t)),
      .NI(NB),
      .NO(NPB)
    ) u_mem_in_map (
      .sel_i(msel),
      .in_i (min_s),
      .out_o(min_p)
    );

    axl_bank_xmap #(
      .W ($bits(mem_out_t)),
      .NI(NPB),
      .NO(NB)
    ) u_mem_out_map (
      .sel_i(msel_t),
      .in_i (mout_p),
      .out_o(mout_s)
    );

    // A logical bank not in use reads as a bank that has finished its tag walk, once the map has
    // at least one bank in use, so that the AND of init_done_o means every bank in use is ready.
    always_comb begin : idle_logical
      lout = lout_map;
      for (int unsigned n = 0; n < NB; n++) begin
        if (!use_mask[n]) begin
          lout[n].init_done = map_valid && use_any;
        end
      end
    end

    // Every bank's clock runs through the core reset and the fuse sample, so that each bank's
    // registers take their reset values from clocked reset cycles as well as from the
    // asynchronous clear; from the cycle after the map is registered only running banks are
    // clocked. A running bank leaves reset (run_q) in that same cycle, on a clock edge.
    always_ff @(posedge clk_i or negedge rst_ni) begin : run_regs
      if (!rst_ni) begin
        run_q    <= '0;
        clk_en_q <= '1;
      end else begin
        run_q    <= run;
        clk_en_q <= map_valid ? run : '1;
      end
    end

    // The whole-bank clock gate and the bank's reset: the core reset (asserted at once, without
    // a clock) qualified by the bank's run register (released on a clock edge).
    for (genvar p = 0; p < NPB; p++) begin : gen_bank_clk
      axl_clk_gate u_clk_gate (
        .clk_i    (clk_i),
        .en_i     (clk_en_q[p]),
        .test_en_i(test_en_i),
        .clk_o    (bank_clk[p])
      );
      assign bank_rst_n[p] = test_en_i ? rst_ni : (rst_ni && run_q[p]);
    end

    // -------------------------------------------------------------------------------------------
    // Assertions: nothing reaches an idle physical bank; the units address only banks in use
    // -------------------------------------------------------------------------------------------
    for (genvar p = 0; p < NPB; p++) begin : gen_chk_idle
      `AXL_ASSERT(a_idle_no_req, !run_q[p] |-> !pin[p].req_valid && !pin[p].wdata_valid, clk_i,
                  rst_ni)
      `AXL_ASSERT(a_idle_no_pf, !run_q[p] |-> !pin[p].pf_req_valid, clk_i, rst_ni)
      `AXL_ASSERT(a_idle_no_mnt, !run_q[p] |-> !pin[p].mnt_valid, clk_i, rst_ni)
      `AXL_ASSERT(a_idle_no_scrub, !run_q[p] |-> !pin[p].scrub_valid, clk_i, rst_ni)
      `AXL_ASSERT(a_idle_no_fill, !run_q[p] |-> !min_p[p].fill_valid && !min_p[p].wb_resp_valid,
                  clk_i, rst_ni)
      `AXL_ASSERT(a_run_static, map_valid && $past(map_valid) |=> $stable(run_q[p]), clk_i, rst_ni)
      `AXL_ASSERT(a_idle_gated, $past(map_valid) && !run_q[p] |-> !clk_en_q[p], clk_i, rst_ni)
    end
    for (genvar n = 0; n < NB; n++) begin : gen_chk_unused
      `AXL_ASSERT(a_unused_no_req,
                  map_valid && !use_mask[n] |-> !req_valid_i[n]
                  && !wdata_valid_i[n] && !pf_req_valid_i[n] && !mnt_valid_i[n]
                  && !scrub_valid_i[n],
                  clk_i, rst_ni)
    end
    `AXL_ASSERT(a_no_req_before_map,
                !map_valid |-> (req_valid_i == '0) && (pf_req_valid_i == '0) && (mnt_valid_i == '0),
                clk_i, rst_ni)
  end else begin : gen_direct
    // No spare: bank n is physical bank n, always running, on the core clock and reset.
    assign pin        = lin;
    assign lout       = pout;
    assign min_p      = min_s;
    assign mout_s     = mout_p;
    assign bank_clk   = {NPB{clk_i}};
    assign bank_rst_n = {NPB{rst_ni}};
    assign bank_drop_o = '0;
    assign bank_cfg    = {NPB{cfg_i}};

    always_comb begin : direct_status
      spare_status_o            = '0;
      spare_status_o.sampled    = 1'b1;
      spare_status_o.banks_used = AXL_BANK_CNT_W'(NB);
      spare_status_o.good       = AXL_BANK_CNT_W'(NB);
      spare_status_o.running    = AXL_MAX_PBANKS'((64'd1 << NB) - 64'd1);
      spare_status_o.use_mask   = AXL_MAX_BANKS'((64'd1 << NB) - 64'd1);
      for (int unsigned n = 0; n < NB; n++) begin
        spare_status_o.pbank[n] = AXL_PBANK_IDX_W'(n);
      end
    end

    // The fuse ports exist on every configuration and are ignored without a spare.
    logic unused_fuse;
    assign unused_fuse = ^{fuse_valid_i, fuse_bank_dis_i, test_en_i};
  end

  // ---------------------------------------------------------------------------------------------
  // Physical banks
  // ---------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NPB; p++) begin : gen_bank
    axl_bank #(
      .Cfg    (Cfg),
      .BankIdx(p)
    ) u_bank (
      .clk_i          (bank_clk[p]),
      .rst_ni         (bank_rst_n[p]),
      .cfg_i          (bank_cfg[p]),
      .init_done_o    (pout[p].init_done),
      .valid_any_o    (pout[p].valid_any),
      // demand requests from the request crossbar
      .req_valid_i    (pin[p].req_valid),
      .req_i          (pin[p].req),
      .req_credit_o   (pout[p].req_credit),
      .wdata_valid_i  (pin[p].wdata_valid),
      .wdata_land_i   (pin[p].wdata_land),
      .wdata_i        (pin[p].wdata),
      .land_free_o    (pout[p].land_free),
      .land_free_idx_o(pout[p].land_free_idx),
      // responses to the response crossbar
      .rdata_valid_o  (pout[p].rdata_valid),
      .rdata_o        (pout[p].rdata),
      .rdata_ready_i  (pin[p].rdata_ready),
      .wack_valid_o   (pout[p].wack_valid),
      .wack_o         (pout[p].wack),
      .wack_ready_i   (pin[p].wack_ready),
      // memory-side manager
      .mem_rd_valid_o (mout_p[p].mem_rd_valid),
      .mem_rd_o       (mout_p[p].mem_rd),
      .mem_rd_ready_i (min_p[p].mem_rd_ready),
      .fill_valid_i   (min_p[p].fill_valid),
      .fill_hdr_i     (min_p[p].fill_hdr),
      .fill_data_i    (min_p[p].fill_data),
      .mem_wr_valid_o (mout_p[p].mem_wr_valid),
      .mem_wr_o       (mout_p[p].mem_wr),
      .mem_wr_ready_i (min_p[p].mem_wr_ready),
      .wb_rd_idx_i    (min_p[p].wb_rd_idx),
      .wb_rd_beat_i   (min_p[p].wb_rd_beat),
      .wb_rd_last_i   (min_p[p].wb_rd_last),
      .wb_rd_data_o   (mout_p[p].wb_rd_data),
      .wb_rd_strb_o   (mout_p[p].wb_rd_strb),
      .wb_rd_poison_o (mout_p[p].wb_rd_poison),
      .wb_resp_valid_i(min_p[p].wb_resp_valid),
      .wb_resp_i      (min_p[p].wb_resp),
      // prefetcher
      .pf_req_valid_i (pin[p].pf_req_valid),
      .pf_req_i       (pin[p].pf_req),
      .pf_req_ready_o (pout[p].pf_req_ready),
      .pf_evt_valid_o (pout[p].pf_evt_valid),
      .pf_evt_o       (pout[p].pf_evt),
      .dem_evt_valid_o(pout[p].dem_evt_valid),
      .dem_evt_o      (pout[p].dem_evt),
      .pf_pause_o     (pout[p].pf_pause),
      // maintenance engine and partition control
      .mnt_valid_i    (pin[p].mnt_valid),
      .mnt_op_i       (pin[p].mnt_op),
      .mnt_ready_o    (pout[p].mnt_ready),
      .mnt_done_o     (pout[p].mnt_done),
      .wb_trk_valid_o (pout[p].wb_trk_valid),
      .wb_trk_free_o  (pout[p].wb_trk_free),
      // scrubber
      .scrub_valid_i  (pin[p].scrub_valid),
      .scrub_i        (pin[p].scrub),
      .scrub_ready_o  (pout[p].scrub_ready),
      // errors and event counters
      .err_valid_o    (pout[p].err_valid),
      .err_o          (pout[p].err),
      .evt_hit_o      (pout[p].evt_hit),
      .evt_miss_o     (pout[p].evt_miss),
      .evt_evict_o    (pout[p].evt_evict),
      .evt_pf_issued_o(pout[p].evt_pf_issued),
      .evt_pf_useful_o(pout[p].evt_pf_useful),
      .evt_pf_late_o  (pout[p].evt_pf_late),
      .evt_pf_err_o   (pout[p].evt_pf_err),
      // error injection done
      .inj_tag_done_o (pout[p].inj_tag_done),
      .inj_data_done_o(pout[p].inj_data_done),
      .bw_charge_o    (pout[p].bw_charge),
      .bw_state_i     (bw_state_i),
      .bw_stop_o      (pout[p].bw_stop),
      // way power gating and idle clock gating
      .test_en_i      (test_en_i),
      .pwr_way_on_i   (pwr_way_on_i),
      .pwr_ram_ret_i  (pwr_ram_ret_i),
      .pwr_ram_pd_i   (pwr_ram_pd_i),
      .pwr_wake_i     (pwr_wake_i),
      .pwr_cg_dis_i   (pwr_cg_dis_i),
      .pwr_busy_o     (pout[p].pwr_busy),
      .pwr_wake_req_o (pout[p].pwr_wake_req),
      .cg_gated_o     (pout[p].cg_gated)
    );
  end

  // The tag walk runs once after reset: a ready bank stays ready until the next reset.
  `AXL_ASSERT(a_init_done_stays, &init_done_o |=> &init_done_o, clk_i, rst_ni)

endmodule
