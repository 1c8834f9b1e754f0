// -----------------------------------------------------------------------------------------------
// axl_port_fe -- port front end: one AXI4 subordinate port of the cache.
// Function : splits INCR and WRAP bursts (narrow, unaligned, 1 to 256 beats) into line requests
//            to the banks through the request crossbar; reads get a reorder buffer slot each
//            (32 slots, R in order within an ID), writes are gathered per line with their byte
//            mask and tracked per burst (16 trackers, B in order within an ID). AMBA 5 atomics
//            (AWATOP) take the write path, one line request each; Load, Swap and Compare also
//            take a slot for their R beats. Exclusives get a reservation of the exclusive monitor
//            (8 per port); an exclusive write without one is answered OKAY without access. FIXED
//            bursts and illegal atomics get SLVERR, accesses in the scratchpad aperture outside
//            its window DECERR, without access.
// Latency  : AR handshake (edge 0) to the first line request on req_valid_o: one cycle. Read
//            data on rdata_i for the beat next on R, with R idle, is on R in the next cycle.
// Handshake: AXI4 valid/ready, every output from a flop: AR, AW, W ready from axl_port_inbuf
//            (low until init_done_i), R from the reorder buffer's output register, B from the
//            trackers'. Line requests credited per bank (AXL_VOQ_DEPTH each); rdata_i, wack_i
//            always accepted (slots and trackers are reserved before a request issues).
// Sub-units: axl_port_inbuf, axl_port_rd (split), axl_port_rob (R), axl_port_wr (W gather,
//            atomics), axl_port_wtrk (B), axl_port_excl, axl_port_issue (credits, arbitration).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_port_fe
  import axl_pkg::*;
#(
  parameter axl_cfg_t    Cfg     = AXL_CFG_GATEWAY,
  parameter int unsigned PortIdx = 0
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // AXI4 subordinate port (AR and AW payloads as axl_ax_t; atop is zero on AR)
  input  logic                              s_awvalid_i,
  output logic                              s_awready_o,
  input  axl_ax_t                           s_aw_i,
  input  logic                              s_wvalid_i,
  output logic                              s_wready_o,
  input  logic [Cfg.port_data_w-1:0]        s_wdata_i,
  input  logic [Cfg.port_data_w/8-1:0]      s_wstrb_i,
  input  logic                              s_wlast_i,
  output logic                              s_bvalid_o,
  input  logic                              s_bready_i,
  output logic [AXL_ID_W-1:0]               s_bid_o,
  output axl_resp_e                         s_bresp_o,
  input  logic                              s_arvalid_i,
  output logic                              s_arready_o,
  input  axl_ax_t                           s_ar_i,
  output logic                              s_rvalid_o,
  input  logic                              s_rready_i,
  output logic [AXL_ID_W-1:0]               s_rid_o,
  output logic [Cfg.port_data_w-1:0]        s_rdata_o,
  output axl_resp_e                         s_rresp_o,
  output logic                              s_rlast_o,
  // configuration and status
  input  axl_reg_cfg_t                      cfg_i,
  input  logic                              init_done_i,  // all banks ready; hold AR/AW
  // line requests to the request crossbar (credited per bank)
  output logic                              req_valid_o,
  output logic [AXL_BANK_IDX_W-1:0]         req_bank_o,
  output axl_req_t                          req_o,
  input  logic [Cfg.num_banks-1:0]          req_credit_i,
  // write line buffer read port (request crossbar's write-data path)
  input  logic                              wlb_rd_valid_i,
  input  logic [AXL_WLB_IDX_W-1:0]          wlb_rd_slot_i,
  output axl_wline_t                        wlb_rdata_o,     // the cycle after the read
  // read data and completions from the response crossbar (always accepted)
  input  logic                              rdata_valid_i,
  input  axl_rdata_t                        rdata_i,
  input  logic                              wack_valid_i,
  input  axl_wack_t                         wack_i,
  // scratchpad line items decoded and not yet issued, by way (partition control)
  output logic [AXL_MAX_WAYS-1:0]           sp_pend_ways_o
);

  // A burst (at most 4 KiB, never across a 4 KiB boundary) lies in one way of the window: the
  // window decision is held per burst and sp_pend_ways_o holds one way per burst. The legality
  // function holds the rule (every way spans at least AXL_WAY_MIN_BYTES).
  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_port_fe: illegal configuration")
  `AXL_ELAB_CHECK(g_chk_port, PortIdx < Cfg.num_ports, "axl_port_fe: PortIdx out of range")

  // ---------------------------------------------------------------------------------------------
  // AXI input buffers: AR, AW and W ready from a flop; a transfer passes straight through while
  // its buffer is empty, so the buffers add no cycle
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [Cfg.port_data_w-1:0]   data;
    logic [Cfg.port_data_w/8-1:0] strb;
    logic                         last;
  } w_beat_t;

  logic    ar_valid;   // AR, AW and W as the read and write sides see them
  logic    ar_ready;
  axl_ax_t ar;
  logic    aw_valid;
  logic    aw_ready;
  axl_ax_t aw;
  logic    w_valid;
  logic    w_ready;
  w_beat_t w_in;
  w_beat_t w;

  axl_port_inbuf #(
    .T(axl_ax_t)
  ) u_ar_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_done_i(init_done_i),
    .in_valid_i (s_arvalid_i),
    .in_ready_o (s_arready_o),
    .in_data_i  (s_ar_i),
    .out_valid_o(ar_valid),
    .out_ready_i(ar_ready),
    .out_data_o (ar)
  );

  axl_port_inbuf #(
    .T(axl_ax_t)
  ) u_aw_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_done_i(init_done_i),
    .in_valid_i (s_awvalid_i),
    .in_ready_o (s_awready_o),
    .in_data_i  (s_aw_i),
    .out_valid_o(aw_valid),
    .out_ready_i(aw_ready),
    .out_data_o (aw)
  );

  assign w_in = '{data: s_wdata_i, strb: s_wstrb_i, last: s_wlast_i};

  axl_port_inbuf #(
    .T(w_beat_t)
  ) u_w_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_done_i(init_done_i),
    .in_valid_i (s_wvalid_i),
    .in_ready_o (s_wready_o),
    .in_data_i  (w_in),
    .out_valid_o(w_valid),
    .out_ready_i(w_ready),
    .out_data_o (w)
  );

  // ---------------------------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------------------------
  logic                      atom_valid;
  logic [AXL_ID_W-1:0]       atom_id;
  logic [AXL_LEN_W-1:0]      atom_len;
  axl_resp_e                 atom_err;
  logic [AXL_OFFSET_W-1:0]   atom_off;
  logic                      atom_pop;
  logic                      atom_slot_ready;
  logic                      atom_slot_push;
  logic                      item_valid;
  axl_resp_e                 item_err;
  logic [AXL_BANK_IDX_W-1:0] item_bank;
  axl_req_t                  item_req;
  logic [AXL_ID_W-1:0]       item_id;
  logic [AXL_OFFSET_W-1:0]   item_off;
  logic [AXL_SIZE_W-1:0]     item_size;
  logic [AXL_OFFSET_W-1:0]   item_wmask;
  logic [AXL_OFFSET_W:0]     item_nbeats;
  logic                      item_last;
  logic                      item_atom;
  logic                      item_excl;
  logic [AXL_LEN_W-1:0]      item_len;
  logic                      item_take;
  logic                      excl_rd_avail;
  logic [AXL_EXCL_IDX_W-1:0] excl_rd_slot;
  logic                      slot_avail;
  logic [AXL_ROB_IDX_W-1:0]  slot_idx;
  logic                      rd_want;
  logic                      rd_grant;
  logic [AXL_MAX_WAYS-1:0]   rd_sp_pend;   // later lines of the read burst being walked

  axl_port_rd #(
    .Cfg    (Cfg),
    .PortIdx(PortIdx)
  ) u_rd (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .s_arvalid_i  (ar_valid),
    .s_arready_o  (ar_ready),
    .s_ar_i       (ar),
    .atom_valid_i (atom_valid),
    .atom_id_i    (atom_id),
    .atom_len_i   (atom_len),
    .atom_err_i   (atom_err),
    .atom_off_i   (atom_off),
    .atom_pop_o   (atom_pop),
    .hash_mask_i  (cfg_i.hash_mask),
    .bank_drop_i  (cfg_i.bank_drop),
    .sp_base_i    (cfg_i.sp_base),
    .sp_ways_i    (cfg_i.sp_ways),
    .init_done_i  (init_done_i),
    .item_valid_o (item_valid),
    .item_err_o   (item_err),
    .item_bank_o  (item_bank),
    .item_req_o   (item_req),
    .item_id_o    (item_id),
    .item_off_o   (item_off),
    .item_size_o  (item_size),
    .item_wmask_o (item_wmask),
    .item_nbeats_o(item_nbeats),
    .item_last_o  (item_last),
    .item_atom_o  (item_atom),
    .item_excl_o  (item_excl),
    .item_len_o   (item_len),
    .item_slot_i  (slot_idx),
    .item_excl_slot_i(excl_rd_slot),
    .item_take_i  (item_take),
    .sp_pend_ways_o(rd_sp_pend)
  );

  // An item with an error code takes a slot without a request; so does a performed atomic's
  // item, whose slot goes to the write side (its line request carries it). An exclusive read
  // issues only with a reservation slot.
  assign rd_want        = item_valid && slot_avail && (item_err == AXL_RESP_OKAY) && !item_atom &&
                          (!item_excl || excl_rd_avail);
  assign atom_slot_push = item_valid && slot_avail && item_atom && (item_err == AXL_RESP_OKAY) &&
                          atom_slot_ready;
  assign item_take      = item_valid && slot_avail &&
                          ((item_err != AXL_RESP_OKAY) || rd_grant || atom_slot_push);

  axl_port_rob #(
    .Cfg    (Cfg),
    .PortIdx(PortIdx)
  ) u_rob (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .free_avail_o  (slot_avail),
    .free_idx_o    (slot_idx),
    .alloc_i       (item_take),
    .alloc_id_i    (item_id),
    .alloc_off_i   (item_off),
    .alloc_size_i  (item_size),
    .alloc_wmask_i (item_wmask),
    .alloc_nbeats_i(item_nbeats),
    .alloc_last_i  (item_last),
    .alloc_err_i   (item_err),
    .alloc_excl_i  (item_excl),
    .rdata_valid_i (rdata_valid_i),
    .rdata_i       (rdata_i),
    .s_rvalid_o    (s_rvalid_o),
    .s_rready_i    (s_rready_i),
    .s_rid_o       (s_rid_o),
    .s_rdata_o     (s_rdata_o),
    .s_rresp_o     (s_rresp_o),
    .s_rlast_o     (s_rlast_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------------------------
  logic                      trk_avail;
  logic [AXL_WTRK_IDX_W-1:0] trk_free_idx;
  logic                      trk_alloc;
  logic [AXL_ID_W-1:0]       trk_alloc_id;
  axl_resp_e                 trk_alloc_err;
  logic                      trk_line;
  logic                      trk_last;
  logic [AXL_WTRK_IDX_W-1:0] trk_idx;
  logic                      line_valid;
  logic [AXL_BANK_IDX_W-1:0] line_bank;
  axl_req_t                  line_req;
  logic                      wr_grant;
  logic [AXL_ID_W-1:0]       excl_wr_id;
  logic [AXL_LA_W-1:0]       excl_wr_la;
  logic [AXL_SIZE_W-1:0]     excl_wr_size;
  logic [AXL_LEN_W-1:0]      excl_wr_len;
  logic                      excl_wr_hit;
  logic [AXL_EXCL_IDX_W-1:0] excl_wr_slot;
  logic                      excl_wr_end;
  logic                      excl_wr_send;
  logic [AXL_MAX_WAYS-1:0]   wr_sp_pend;   // write burst being walked and line queue

  axl_port_wr #(
    .Cfg    (Cfg),
    .PortIdx(PortIdx)
  ) u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_awvalid_i    (aw_valid),
    .s_awready_o    (aw_ready),
    .s_aw_i         (aw),
    .s_wvalid_i     (w_valid),
    .s_wready_o     (w_ready),
    .s_wdata_i      (w.data),
    .s_wstrb_i      (w.strb),
    .s_wlast_i      (w.last),
    .hash_mask_i    (cfg_i.hash_mask),
    .bank_drop_i    (cfg_i.bank_drop),
    .sp_base_i      (cfg_i.sp_base),
    .sp_ways_i      (cfg_i.sp_ways),
    .init_done_i    (init_done_i),
    .atom_valid_o   (atom_valid),
    .atom_id_o      (atom_id),
    .atom_len_o     (atom_len),
    .atom_err_o     (atom_err),
    .atom_off_o     (atom_off),
    .atom_pop_i     (atom_pop),
    .atom_slot_ready_o(atom_slot_ready),
    .atom_slot_valid_i(atom_slot_push),
    .atom_slot_i    (slot_idx),
    .excl_id_o      (excl_wr_id),
    .excl_la_o      (excl_wr_la),
    .excl_size_o    (excl_wr_size),
    .excl_len_o     (excl_wr_len),
    .excl_hit_i     (excl_wr_hit),
    .excl_slot_i    (excl_wr_slot),
    .excl_end_o     (excl_wr_end),
    .excl_send_o    (excl_wr_send),
    .trk_avail_i    (trk_avail),
    .trk_free_idx_i (trk_free_idx),
    .trk_alloc_o    (trk_alloc),
    .trk_alloc_id_o (trk_alloc_id),
    .trk_alloc_err_o(trk_alloc_err),
    .trk_line_o     (trk_line),
    .trk_last_o     (trk_last),
    .trk_idx_o      (trk_idx),
    .line_valid_o   (line_valid),
    .line_bank_o    (line_bank),
    .line_req_o     (line_req),
    .wlb_rd_valid_i (wlb_rd_valid_i),
    .wlb_rd_slot_i  (wlb_rd_slot_i),
    .wlb_rdata_o    (wlb_rdata_o),
    .line_take_i    (wr_grant),
    .sp_pend_ways_o (wr_sp_pend)
  );

  axl_port_wtrk #(
    .PortIdx(PortIdx)
  ) u_wtrk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_avail_o(trk_avail),
    .free_idx_o  (trk_free_idx),
    .alloc_i     (trk_alloc),
    .alloc_id_i  (trk_alloc_id),
    .alloc_err_i (trk_alloc_err),
    .line_i      (trk_line),
    .last_i      (trk_last),
    .trk_i       (trk_idx),
    .wack_valid_i(wack_valid_i),
    .wack_i      (wack_i),
    .s_bvalid_o  (s_bvalid_o),
    .s_bready_i  (s_bready_i),
    .s_bid_o     (s_bid_o),
    .s_bresp_o   (s_bresp_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Exclusive monitor
  // ---------------------------------------------------------------------------------------------
  axl_port_excl #(
    .PortIdx(PortIdx)
  ) u_excl (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_avail_o  (excl_rd_avail),
    .rd_slot_o   (excl_rd_slot),
    .rd_alloc_i  (rd_grant && item_excl),
    .rd_id_i     (item_id),
    .rd_la_i     (item_req.la),
    .rd_size_i   (item_size),
    .rd_len_i    (item_len),
    .wr_id_i     (excl_wr_id),
    .wr_la_i     (excl_wr_la),
    .wr_size_i   (excl_wr_size),
    .wr_len_i    (excl_wr_len),
    .wr_hit_o    (excl_wr_hit),
    .wr_slot_o   (excl_wr_slot),
    .wr_end_i    (excl_wr_end),
    .wr_send_i   (excl_wr_send),
    .wr_trk_i    (trk_idx),
    .wack_valid_i(wack_valid_i),
    .wack_i      (wack_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Line request output
  // ---------------------------------------------------------------------------------------------
  axl_port_issue #(
    .Cfg(Cfg)
  ) u_issue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_want_i   (rd_want),
    .rd_bank_i   (item_bank),
    .rd_req_i    (item_req),
    .rd_grant_o  (rd_grant),
    .wr_want_i   (line_valid),
    .wr_bank_i   (line_bank),
    .wr_req_i    (line_req),
    .wr_grant_o  (wr_grant),
    .req_valid_o (req_valid_o),
    .req_bank_o  (req_bank_o),
    .req_o       (req_o),
    .req_credit_i(req_credit_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Scratchpad line items held, for partition control: an OR of registered per-way vectors
  // ---------------------------------------------------------------------------------------------
  assign sp_pend_ways_o = rd_sp_pend | wr_sp_pend;

  `AXL_ASSERT(a_take_slot, item_take |-> slot_avail, clk_i, rst_ni)
  `AXL_ASSERT(a_atom_no_request, atom_slot_push |-> !rd_grant, clk_i, rst_ni)
  `AXL_ASSERT(a_excl_read_slot, (rd_grant && item_excl) |-> excl_rd_avail, clk_i, rst_ni)

  // Configuration fields of other units.
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.qos_weight, cfg_i.aging_limit, cfg_i.part_way_mask,
                        cfg_i.pf_mshr_reserve, cfg_i.pf_enable, cfg_i.scrub_interval,
                        cfg_i.inj_tag_bits, cfg_i.inj_data_bits, cfg_i.inj_bank,
                        cfg_i.sp_alloc_off, cfg_i.pf_boundary,
                        cfg_i.inj_sf_bits, cfg_i.sf_en};

endmodule
