// -----------------------------------------------------------------------------------------------
// tb_axl_miss -- unit test of the miss path: per bank of one manager port an axl_mshr_file and an
// axl_evict_buf, all connected to one axl_mem_mgr, against a behavioural AXI4 memory.
// The testbench plays the bank (allocations, operation handshakes, S3 reads and frees,
// write-backs and merges) and the memory (random latency, reordering and interleaving across
// IDs, backpressure, error responses on chosen lines). Expected values come from the test's own
// model of memory, MSHR entries and eviction entries, written from the specification.
// The bank's secondary accesses are played too: read targets added to live entries (forwarded
// with their own FWDs, up to the entry's five target slots), write bytes merged into entries
// without a waiting read target, FILLs retried while a target waits or while the merged bytes
// of a failed or non-allocating refill find no eviction entry (those bytes are then written back
// through the eviction buffer with strobes from the merged mask).
// Phases: random traffic; write-backs to lines whose entry is already issued (a second entry of
// the line must not be issued before the B of the first); then a read stream and a write stream
// that measure beats per cycle (the write stream also checks that the tracker holds more
// write-backs than there are data slots).
// Inputs are driven at the falling edge; handshakes are evaluated just before the rising edge.
// Gateway, or Controller (one bank, two eviction entries) with +define+AXL_CONTROLLER.
// -----------------------------------------------------------------------------------------------
module tb_axl_miss;
  import axl_pkg::*;

`ifdef AXL_CONTROLLER
  parameter string Preset = "controller";
`else
  parameter string Preset = "gateway";
`endif

  localparam axl_cfg_t Cfg = axl_preset(Preset);
  localparam int Bpm = int'(axl_banks_per_mport(Cfg));
  localparam int MW = int'(Cfg.mem_data_w);
  localparam int MB = MW / 8;
  localparam int Beats = AXL_LINE_W / MW;
  localparam int NM = int'(Cfg.num_mshr);
  localparam int NW = int'(Cfg.num_wb);  // eviction data slots
  localparam int NT = int'(axl_wb_trk(Cfg));  // eviction tracker entries
  localparam int NTG = int'(AXL_MSHR_TGTS);  // read target slots of an MSHR entry
  localparam int S3Delay = 3;  // op handshake to S3 of the operation
  localparam int Watchdog = 400000;  // cycles for the whole test
  localparam int DrainMax = 20000;  // cycles to drain after a phase
  localparam int NormLines = 40;  // ordinary lines per bank
  localparam int ErrLines = 4;  // read-error and write-error lines per bank

  // kinds of allocation
  localparam int KRead = 0;
  localparam int KWrite = 1;
  localparam int KFull = 2;
  localparam int KPref = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------------
  // bank <-> manager
  logic          [Bpm-1:0]                     rd_valid;
  axl_mem_rd_t   [Bpm-1:0]                     rd;
  logic          [Bpm-1:0]                     rd_ready;
  logic          [Bpm-1:0]                     fill_valid;
  axl_fill_hdr_t [Bpm-1:0]                     fill_hdr;
  logic          [Bpm-1:0][MW-1:0]             fill_data;
  logic          [Bpm-1:0]                     wr_valid;
  axl_mem_wr_t   [Bpm-1:0]                     wr;
  logic          [Bpm-1:0]                     wr_ready;
  logic          [Bpm-1:0][AXL_WB_TRK_IDX_W-1:0] wb_rd_idx;
  logic          [Bpm-1:0]                     wb_rd_last;
  logic          [Bpm-1:0][AXL_BEAT_IDX_W-1:0] wb_rd_beat;
  logic          [Bpm-1:0][MW-1:0]             wb_rd_data;
  logic          [Bpm-1:0][MB-1:0]             wb_rd_strb;
  logic          [Bpm-1:0]                     wb_rd_poison;
  logic          [Bpm-1:0]                     wb_resp_valid;
  axl_wb_resp_t  [Bpm-1:0]                     wb_resp;

  // testbench (bank) <-> MSHR file
  logic [AXL_MSHR_IDX_W:0]   m_free_cnt [Bpm];
  logic                      alloc_valid [Bpm];
  axl_mshr_alloc_t           alloc [Bpm];
  axl_wline_t                alloc_wline [Bpm];
  logic [AXL_MSHR_IDX_W-1:0] alloc_idx [Bpm];
  logic                      op_valid [Bpm];
  axl_mshr_op_t              op [Bpm];
  logic                      op_ready [Bpm];
  logic [AXL_MSHR_IDX_W-1:0] rdp_idx [Bpm];
  logic                      pre_op [Bpm];   // S2 of a FWD or FILL: line buffer read
  logic [AXL_MSHR_IDX_W-1:0] pre_idx [Bpm];
  logic [AXL_LA_W-1:0]       pre_la [Bpm];
  axl_mshr_alloc_t           rdp_entry [Bpm];
  logic [AXL_LINE_W-1:0]     rdp_data [Bpm];
  logic [AXL_LINE_BYTES-1:0] rdp_merged [Bpm];
  axl_resp_e                 rdp_resp [Bpm];
  logic                      free_valid [Bpm];
  logic [AXL_MSHR_IDX_W-1:0] free_idx [Bpm];
  axl_mshr_stat_t [AXL_MAX_MSHR-1:0] m_stat [Bpm];
  logic                      tgt_add [Bpm];
  axl_mshr_tgt_t             tgt_rec [Bpm];
  logic                      merge [Bpm];
  axl_wline_t                merge_wline [Bpm];
  logic                      met [Bpm];
  logic [AXL_TGT_IDX_W-1:0]  rdp_tgt_idx [Bpm];
  axl_mshr_tgt_t             rdp_tgt [Bpm];
  logic                      rdp_pend [Bpm];
  logic                      rdp_met [Bpm];
  logic                      fwd_done [Bpm];
  logic [AXL_TGT_IDX_W-1:0]  fwd_tgt [Bpm];
  logic                      fwd_half [Bpm];
  logic                      fill_retry [Bpm];
  logic                      byp_valid [Bpm];   // fill bypass of a primary read's critical half
  axl_rdata_t                byp [Bpm];
  logic [AXL_MSHR_IDX_W-1:0] byp_mshr [Bpm];
  logic                      byp_ready [Bpm];

  // testbench (bank) <-> eviction buffer
  logic [AXL_WB_IDX_W:0]               e_free_cnt [Bpm];
  logic [AXL_MAX_WB_TRK-1:0]               e_valid [Bpm];
  logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] e_la [Bpm];
  logic [AXL_MAX_WB_TRK-1:0]               e_issued [Bpm];
  logic                                e_release [Bpm];
  logic                                e_wr_valid [Bpm];
  logic                                e_wr_merge [Bpm];
  logic [AXL_WB_TRK_IDX_W-1:0]         e_wr_merge_idx [Bpm];
  logic [AXL_LA_W-1:0]                 e_wr_la [Bpm];
  logic [AXL_PART_W-1:0]               e_wr_part [Bpm];
  logic [AXL_LINE_W-1:0]               e_wr_data [Bpm];
  logic [AXL_LINE_BYTES-1:0]           e_wr_mask [Bpm];
  logic [AXL_WORDS-1:0]                e_wr_poison [Bpm];
  logic                                e_err_valid [Bpm];
  logic [AXL_LA_W-1:0]                 e_err_la [Bpm];

  // AXI4 manager port
  logic m_awvalid, m_awready, m_awlock, m_wvalid, m_wready, m_wlast;
  logic m_wuser, m_bvalid, m_bready, m_arvalid, m_arready, m_arlock;
  logic m_rvalid, m_rready, m_rlast;
  logic [AXL_MEM_ID_W-1:0] m_awid, m_bid, m_arid, m_rid;
  logic [AXL_PA_W-1:0] m_awaddr, m_araddr;
  logic [7:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize, m_awprot, m_arprot;
  logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic [3:0] m_awcache, m_arcache, m_awqos, m_arqos;
  logic [AXL_MEM_USER_W-1:0] m_awuser, m_aruser;
  logic [MW-1:0] m_wdata, m_rdata;
  logic [MB-1:0] m_wstrb;

  // ---------------------------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < Bpm; b++) begin : g_bank
    logic [AXL_MAX_WB_TRK-1:0]               wbv;
    logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] wbla;
    assign wbv  = e_valid[b];
    assign wbla = e_la[b];

    axl_mshr_file #(
      .Cfg(Cfg)
    ) u_mshr (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .free_cnt_o    (m_free_cnt[b]),
      .alloc_valid_i (alloc_valid[b]),
      .alloc_i       (alloc[b]),
      .alloc_wline_i (alloc_wline[b]),
      .alloc_idx_o   (alloc_idx[b]),
      .wb_valid_i    (wbv),
      .wb_la_i       (wbla),
      .stat_o        (m_stat[b]),
      .tgt_add_i     (tgt_add[b]),
      .tgt_i         (tgt_rec[b]),
      .merge_i       (merge[b]),
      .merge_wline_i (merge_wline[b]),
      .met_i         (met[b]),
      .mem_rd_valid_o(rd_valid[b]),
      .mem_rd_o      (rd[b]),
      .mem_rd_ready_i(rd_ready[b]),
      .fill_valid_i  (fill_valid[b]),
      .fill_hdr_i    (fill_hdr[b]),
      .fill_data_i   (fill_data[b]),
      .byp_valid_o   (byp_valid[b]),
      .byp_o         (byp[b]),
      .byp_mshr_o    (byp_mshr[b]),
      .byp_ready_i   (byp_ready[b]),
      .op_valid_o    (op_valid[b]),
      .op_o          (op[b]),
      .op_ready_i    (op_ready[b]),
      .pre_op_i      (pre_op[b]),
      .pre_idx_i     (pre_idx[b]),
      .pre_la_i      (pre_la[b]),
      .rd_idx_i      (rdp_idx[b]),
      .rd_tgt_idx_i  (rdp_tgt_idx[b]),
      .rd_entry_o    (rdp_entry[b]),
      .rd_tgt_o      (rdp_tgt[b]),
      .rd_data_o     (rdp_data[b]),
      .rd_merged_o   (rdp_merged[b]),
      .rd_resp_o     (rdp_resp[b]),
      .rd_pend_o     (rdp_pend[b]),
      .rd_met_o      (rdp_met[b]),
      .fwd_done_i    (fwd_done[b]),
      .fwd_tgt_i     (fwd_tgt[b]),
      .fwd_half_i    (fwd_half[b]),
      .free_valid_i  (free_valid[b]),
      .fill_retry_i  (fill_retry[b]),
      .free_idx_i    (free_idx[b])
    );

    axl_evict_buf #(
      .Cfg(Cfg)
    ) u_ev (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .free_cnt_o     (e_free_cnt[b]),
      .valid_o        (e_valid[b]),
      .la_o           (e_la[b]),
      .issued_o       (e_issued[b]),
      .release_o      (e_release[b]),
      .wr_valid_i     (e_wr_valid[b]),
      .wr_merge_i     (e_wr_merge[b]),
      .wr_merge_idx_i (e_wr_merge_idx[b]),
      .wr_la_i        (e_wr_la[b]),
      .wr_part_i      (e_wr_part[b]),
      .wr_data_i      (e_wr_data[b]),
      .wr_mask_i      (e_wr_mask[b]),
      .wr_poison_i    (e_wr_poison[b]),
      .mem_wr_valid_o (wr_valid[b]),
      .mem_wr_o       (wr[b]),
      .mem_wr_ready_i (wr_ready[b]),
      .wb_rd_idx_i    (wb_rd_idx[b]),
      .wb_rd_beat_i   (wb_rd_beat[b]),
      .wb_rd_last_i   (wb_rd_last[b]),
      .wb_rd_data_o   (wb_rd_data[b]),
      .wb_rd_strb_o   (wb_rd_strb[b]),
      .wb_rd_poison_o (wb_rd_poison[b]),
      .wb_resp_valid_i(wb_resp_valid[b]),
      .wb_resp_i      (wb_resp[b]),
      .wb_err_valid_o (e_err_valid[b]),
      .wb_err_la_o    (e_err_la[b])
    );
  end

  axl_mem_mgr #(
    .Cfg     (Cfg),
    .MportIdx(0)
  ) u_mgr (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .rd_valid_i     (rd_valid),
    .rd_i           (rd),
    .rd_ready_o     (rd_ready),
    .fill_valid_o   (fill_valid),
    .fill_hdr_o     (fill_hdr),
    .fill_data_o    (fill_data),
    .wr_valid_i     (wr_valid),
    .wr_i           (wr),
    .wr_ready_o     (wr_ready),
    .wb_rd_idx_o    (wb_rd_idx),
    .wb_rd_beat_o   (wb_rd_beat),
    .wb_rd_last_o   (wb_rd_last),
    .wb_rd_data_i   (wb_rd_data),
    .wb_rd_strb_i   (wb_rd_strb),
    .wb_rd_poison_i (wb_rd_poison),
    .wb_resp_valid_o(wb_resp_valid),
    .wb_resp_o      (wb_resp),
    .bw_state_i     (axl_bw_pkg::axl_bw_state_off(Cfg.num_mshr)),
    .m_awvalid_o    (m_awvalid),
    .m_awready_i    (m_awready),
    .m_awid_o       (m_awid),
    .m_awaddr_o     (m_awaddr),
    .m_awlen_o      (m_awlen),
    .m_awsize_o     (m_awsize),
    .m_awburst_o    (m_awburst),
    .m_awlock_o     (m_awlock),
    .m_awcache_o    (m_awcache),
    .m_awprot_o     (m_awprot),
    .m_awqos_o      (m_awqos),
    .m_awuser_o     (m_awuser),
    .m_wvalid_o     (m_wvalid),
    .m_wready_i     (m_wready),
    .m_wdata_o      (m_wdata),
    .m_wstrb_o      (m_wstrb),
    .m_wlast_o      (m_wlast),
    .m_wuser_o      (m_wuser),
    .m_bvalid_i     (m_bvalid),
    .m_bready_o     (m_bready),
    .m_bid_i        (m_bid),
    .m_bresp_i      (m_bresp),
    .m_arvalid_o    (m_arvalid),
    .m_arready_i    (m_arready),
    .m_arid_o       (m_arid),
    .m_araddr_o     (m_araddr),
    .m_arlen_o      (m_arlen),
    .m_arsize_o     (m_arsize),
    .m_arburst_o    (m_arburst),
    .m_arlock_o     (m_arlock),
    .m_arcache_o    (m_arcache),
    .m_arprot_o     (m_arprot),
    .m_arqos_o      (m_arqos),
    .m_aruser_o     (m_aruser),
    .m_rvalid_i     (m_rvalid),
    .m_rready_o     (m_rready),
    .m_rid_i        (m_rid),
    .m_rdata_i      (m_rdata),
    .m_rresp_i      (m_rresp),
    .m_rlast_i      (m_rlast)
  );

  // ---------------------------------------------------------------------------------------------
  // Test model
  // ---------------------------------------------------------------------------------------------
  int          errors = 0;
  longint      cyc = 0;

  // memory: ref_mem is what memory holds once every write-back issued so far has landed;
  // dram is the behavioural memory written by W beats.
  bit [511:0]  ref_mem [bit [33:0]];
  bit [511:0]  dram [bit [33:0]];

  // MSHR entries as the bank sees them
  bit          mm_live [Bpm][16];
  bit [33:0]   mm_la [Bpm][16];
  int          mm_kind [Bpm][16];
  axl_mshr_alloc_t mm_alloc [Bpm][16];
  bit [511:0]  mm_line [Bpm][16];
  bit [63:0]   mm_mask [Bpm][16];
  bit [1:0]    mm_resp [Bpm][16];
  int          mm_wait_ser [Bpm][16][16];
  bit [15:0]   mm_wait [Bpm][16];
  bit          mm_ar [Bpm][16];
  int          mm_beats [Bpm][16];
  bit          mm_fill [Bpm][16];
  // read target slots: valid, record, FWD halves granted (at the op handshake) and read (S3)
  bit            mm_tv [Bpm][16][8];
  axl_mshr_tgt_t mm_tgt [Bpm][16][8];
  bit [1:0]      mm_tg [Bpm][16][8];
  bit [1:0]      mm_td [Bpm][16][8];
  bit            mm_met [Bpm][16];
  longint        mm_tadd [Bpm][16][8];  // cycle the target was recorded
  longint        op_first [Bpm];         // first cycle the presented operation was valid
  bit            op_seen_q [Bpm];        // an operation was presented and not taken
  bit            byp_seen_q [Bpm];       // a bypass half was presented and not taken

  // eviction tracker entries (with their data while held)
  bit          em_live [Bpm][16];
  bit          em_issued [Bpm][16];
  bit          em_held [Bpm][16];
  bit [33:0]   em_la [Bpm][16];
  bit [2:0]    em_part [Bpm][16];
  bit [511:0]  em_data [Bpm][16];
  bit [63:0]   em_mask [Bpm][16];
  bit [7:0]    em_poison [Bpm][16];
  int          em_ser [Bpm][16];
  int          ord [Bpm][16];
  int          ord_h [Bpm];
  int          ord_n [Bpm];
  bit          ser_done [int];
  int          next_ser = 1;

  // operations on their way to S3
  int          s3_due [Bpm][$];
  int          s3_mshr [Bpm][$];
  int          s3_kind [Bpm][$];
  int          s3_half [Bpm][$];
  int          s3_tgt [Bpm][$];

  // B responses expected at a bank the cycle after the memory's B
  bit          exp_br [Bpm];
  int          exp_br_idx [Bpm];
  bit [1:0]    exp_br_resp [Bpm];
  bit          exp_err [Bpm];      // error pulse expected at the next drive
  bit [33:0]   exp_err_la [Bpm];
  bit          exp_err_now [Bpm];
  bit [33:0]   exp_err_la_now [Bpm];

  // memory side: outstanding reads, write bursts, B responses
  int          rq_id [$];
  bit [33:0]   rq_la [$];
  int          rq_crit [$];
  int          rq_n [$];
  longint      rq_t [$];
  int          rq_errn [$];
  int          r_sel;
  int          wq_bank [$];
  int          wq_idx [$];
  int          wq_n;
  int          bq_id [$];
  longint      bq_t [$];
  int          bq_bank [$];
  int          bq_idx [$];
  int          b_sel;
  bit          rd_out [int];
  bit          wr_out [int];

  // knobs of the current phase
  int p_alloc, p_evict, p_op_ready, p_arready, p_awready, p_wready, p_rvalid, p_bvalid;
  int p_same;  // write-backs aimed at a line with a live entry, issued or not
  int lat_min, lat_max;
  int          allocs_left [Bpm];
  int          evicts_left [Bpm];
  bit          stream_la;
  int          stream_cnt [Bpm];
  // decisions of this cycle (drive -> observe)
  int          cur_alloc_kind [Bpm];
  int          cur_ev_la_valid [Bpm];
  bit [33:0]   cur_ev_la [Bpm];
  int          cur_ev_idx [Bpm];
  int          cur_sec [Bpm];       // secondary access of this cycle: 0 none, 1 read, 2 write
  int          cur_sec_idx [Bpm];
  bit          cur_fill_wb [Bpm];   // this cycle's eviction write carries FILL merged bytes
  int          cur_fill_retry [Bpm];
  int          p_sec;               // percent of cycles with a secondary access

  // statistics
  int n_byp;  // halves sent by the fill bypass
  int n_byp_err;  // ... with the refill's error
  int n_alloc, n_fill, n_fwd, n_ar, n_rbeat, n_ev_alloc, n_ev_merge, n_aw, n_wbeat;
  int n_b, n_b_err, n_fill_err, n_wait_hit, n_poison_beats;
  int n_same_line;  // entries allocated while an issued entry of their line waited for B
  int n_tgt_add, n_tgt_full, n_merge, n_retry_tgt, n_retry_wb, n_fill_wb, n_rel, n_trk_over;
  int max_trk_live;
  longint r_first, r_last, r_cnt, w_first, w_last, w_cnt;
  bit measure;

  // previous-cycle channel state for the stability checks
  bit ar_stall_q, aw_stall_q, w_stall_q;
  bit [63:0] ar_pay_q, aw_pay_q;
  bit [MW+MB+1:0] w_pay_q;

  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit pct(int p);
    return rnd(100) < p;
  endfunction

  function automatic bit [511:0] init_line(bit [33:0] la);
    bit [511:0] l;
    for (int w = 0; w < 16; w++) begin
      bit [31:0] h;
      h = la[31:0] ^ {la[33:32], 30'h0} ^ (32'(w) * 32'h85EB_CA77);
      h = h * 32'h9E37_79B1;
      h = h ^ (h >> 15);
      h = h * 32'hC2B2_AE3D;
      h = h ^ (h >> 13);
      l[32*w +: 32] = h;
    end
    return l;
  endfunction

  function automatic bit [511:0] ref_get(bit [33:0] la);
    if (!ref_mem.exists(la)) ref_mem[la] = init_line(la);
    return ref_mem[la];
  endfunction

  function automatic bit [511:0] dram_get(bit [33:0] la);
    if (!dram.exists(la)) dram[la] = init_line(la);
    return dram[la];
  endfunction

  function automatic bit [511:0] rnd_line();
    bit [511:0] l;
    for (int w = 0; w < 16; w++) l[32*w+:32] = $urandom;
    return l;
  endfunction

  // Lines: bits [33:30] select the kind (ordinary, read error, write error, stream), the two
  // lowest bits the bank, so banks never share a line.
  function automatic bit [33:0] norm_la(int b, int i);
    return (34'h1 << 30) | (34'(i) << 2) | 34'(b);
  endfunction
  function automatic bit [33:0] rderr_la(int b, int i);
    return (34'hE << 30) | (34'(i) << 2) | 34'(b);
  endfunction
  function automatic bit [33:0] wrerr_la(int b, int i);
    return (34'hD << 30) | (34'(i) << 2) | 34'(b);
  endfunction
  function automatic bit is_rderr(bit [33:0] la);
    return la[33:30] == 4'hE;
  endfunction
  function automatic bit is_wrerr(bit [33:0] la);
    return la[33:30] == 4'hD;
  endfunction
  function automatic bit [1:0] err_code(bit [33:0] la);
    return la[2] ? AXL_RESP_DECERR : AXL_RESP_SLVERR;
  endfunction

  function automatic bit la_mshr_live(int b, bit [33:0] la);
    for (int i = 0; i < NM; i++) if (mm_live[b][i] && mm_la[b][i] == la) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int la_ev_idx(int b, bit [33:0] la);  // live entry of the line, or -1
    for (int i = 0; i < NT; i++) if (em_live[b][i] && em_la[b][i] == la) return i;
    return -1;
  endfunction

  // New write-backs that fit: a free data slot and a free tracker entry each.
  function automatic int ev_free(int b);
    int held;
    int live;
    held = 0;
    live = 0;
    for (int i = 0; i < NT; i++) begin
      held += int'(em_held[b][i]);
      live += int'(em_live[b][i]);
    end
    return (NW - held < NT - live) ? NW - held : NT - live;
  endfunction

  function automatic int ev_lowest_free(int b);  // lowest free tracker entry, or -1
    if (ev_free(b) == 0) return -1;
    for (int i = 0; i < NT; i++) if (!em_live[b][i]) return i;
    return -1;
  endfunction

  function automatic int tv_count(int b, int i);  // valid read targets of an MSHR entry
    int n;
    n = 0;
    for (int t = 0; t < NTG; t++) n += int'(mm_tv[b][i][t]);
    return n;
  endfunction

  function automatic int la_ev_unissued(int b, bit [33:0] la);  // unissued entry, or -1
    for (int i = 0; i < NT; i++) begin
      if (em_live[b][i] && !em_issued[b][i] && em_la[b][i] == la) return i;
    end
    return -1;
  endfunction

  function automatic bit la_ev_issued(int b, bit [33:0] la, int skip);  // issued entry, not skip
    for (int i = 0; i < NT; i++) begin
      if (i != skip && em_live[b][i] && em_issued[b][i] && em_la[b][i] == la) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cyc, msg);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Drive: everything the bank and the memory present in this cycle
  // ---------------------------------------------------------------------------------------------
  // Fill bypass: a half of the primary read (slot 0), the critical one or, once that was sent,
  // the other, presented the cycle after the beat that completed it; it counts as that half's
  // FWD, granted and read (the entry's state shows it from this cycle, so the model takes it
  // before the state check). Bytes merged after the bypass took the half may or may not be in
  // it (the write is newer).
  task automatic model_bypass(int b);
    if (byp_valid[b] && !byp_seen_q[b]) begin
      int i;
      int h;
      i = int'(byp_mshr[b]);
      h = int'(byp[b].half);
      if (i >= NM || !mm_live[b][i] || !mm_tv[b][i][0] || mm_tg[b][i][0][h]) begin
        fail($sformatf("bank %0d bypass for MSHR %0d without a waiting primary read", b, i));
      end else begin
        if ((h != int'(mm_tgt[b][i][0].half) && !mm_tg[b][i][0][mm_tgt[b][i][0].half]) ||
            byp[b].port != mm_tgt[b][i][0].port || byp[b].rob_slot != mm_tgt[b][i][0].rob_slot)
          fail($sformatf("bank %0d MSHR %0d bypass target record or half", b, i));
        for (int k = 0; k < 32; k++) begin
          if (!mm_mask[b][i][32*h+k] && byp[b].data[8*k+:8] != mm_line[b][i][256*h+8*k+:8])
            fail($sformatf(
                 "bank %0d MSHR %0d bypass half %0d byte %0d data %h, expected %h",
                 b,
                 i,
                 h,
                 k,
                 byp[b].data[8*k+:8],
                 mm_line[b][i][256*h+8*k+:8]
                 ));
        end
        // The response of the beats in so far, as a FWD of the half would carry: the refill's
        // error once its error beat is in, else OKAY (the error beat may come later).
        if (byp[b].resp != AXL_RESP_OKAY && byp[b].resp != mm_resp[b][i])
          fail($sformatf(
               "bank %0d MSHR %0d bypass resp %0d, expected OKAY or %0d",
               b,
               i,
               byp[b].resp,
               mm_resp[b][i]
               ));
        if (byp[b].resp != AXL_RESP_OKAY) n_byp_err++;
        mm_tg[b][i][0][h] = 1'b1;
        mm_td[b][i][0][h] = 1'b1;
        if (mm_td[b][i][0] == 2'b11) begin
          mm_tv[b][i][0] = 1'b0;
          mm_tg[b][i][0] = '0;
          mm_td[b][i][0] = '0;
        end
        n_byp++;
      end
    end
  endtask

  task automatic check_state();
    for (int b = 0; b < Bpm; b++) begin
      int nfree;
      int lowest;
      nfree = 0;
      lowest = -1;
      for (int i = NM - 1; i >= 0; i--) begin
        if (!mm_live[b][i]) begin
          nfree++;
          lowest = i;
        end
      end
      if (int'(m_free_cnt[b]) != nfree)
        fail($sformatf("bank %0d MSHR free_cnt %0d, model %0d", b, m_free_cnt[b], nfree));
      if (nfree > 0 && int'(alloc_idx[b]) != lowest)
        fail($sformatf("bank %0d alloc_idx %0d, lowest free %0d", b, alloc_idx[b], lowest));
      // read target state of every live MSHR entry
      for (int i = 0; i < NM; i++) begin
        if (mm_live[b][i]) begin
          if (int'(m_stat[b][i].slots_free) != NTG - tv_count(b, i))
            fail($sformatf(
                 "bank %0d MSHR %0d slots_free %0d, model %0d",
                 b,
                 i,
                 m_stat[b][i].slots_free,
                 NTG - tv_count(
                   b, i
                 )
                 ));
          if (m_stat[b][i].rd_pend != (tv_count(b, i) != 0))
            fail($sformatf("bank %0d MSHR %0d rd_pend %0b", b, i, m_stat[b][i].rd_pend));
          if (m_stat[b][i].prefetch != mm_alloc[b][i].prefetch)
            fail($sformatf("bank %0d MSHR %0d prefetch flag", b, i));
        end
      end
      nfree = ev_free(b);
      for (int i = 0; i < AXL_MAX_WB_TRK; i++) begin
        bit lv;
        bit is;
        lv = (i < NT) ? em_live[b][i] : 1'b0;
        is = (i < NT) ? em_issued[b][i] : 1'b0;
        if (e_valid[b][i] !== lv)
          fail($sformatf("bank %0d evict valid_o[%0d] %0b, model %0b", b, i, e_valid[b][i], lv));
        if (e_issued[b][i] !== is)
          fail($sformatf("bank %0d evict issued_o[%0d] %0b, model %0b", b, i, e_issued[b][i], is));
        if (lv && e_la[b][i] != em_la[b][i]) fail($sformatf("bank %0d evict la_o[%0d]", b, i));
      end
      if (int'(e_free_cnt[b]) != nfree)
        fail($sformatf("bank %0d evict free_cnt %0d, model %0d", b, e_free_cnt[b], nfree));
      // error pulse of a write-back answered with an error
      if (e_err_valid[b] !== exp_err_now[b])
        fail($sformatf("bank %0d wb_err_valid %0b, expected %0b", b, e_err_valid[b], exp_err_now[b]
             ));
      else if (exp_err_now[b] && e_err_la[b] != exp_err_la_now[b])
        fail($sformatf("bank %0d wb_err_la %h, expected %h", b, e_err_la[b], exp_err_la_now[b]));
    end
  endtask

  task automatic drive_mshr_alloc(int b);
    int              kind;
    int              idx;
    int              off;
    bit [33:0]       la;
    bit [63:0]       mask;
    bit [511:0]      wdata;
    axl_mshr_alloc_t a;
    int              tries;
    bit              found;
    cur_alloc_kind[b] = -1;
    // S3 performs one operation a cycle: an allocation never comes with a merge.
    if (allocs_left[b] == 0 || !pct(p_alloc) || merge[b]) return;
    idx = -1;
    for (int i = NM - 1; i >= 0; i--) if (!mm_live[b][i]) idx = i;
    if (idx < 0) return;
    found = 1'b0;
    if (stream_la) begin
      la = (34'h2 << 30) | (34'(stream_cnt[b]) << 2) | 34'(b);
      stream_cnt[b]++;
      found = 1'b1;
    end else begin
      // Often pick a line that still has an eviction entry: the refill must wait for its B.
      if (pct(40)) begin
        for (tries = 0; tries < 8 && !found; tries++) begin
          int e;
          e = rnd(NT);
          if (em_live[b][e] && !is_wrerr(
              em_la[b][e]
            ) && !la_mshr_live(
              b, em_la[b][e]
            ) && !(cur_ev_la_valid[b] != 0 && cur_ev_la[b] == em_la[b][e])) begin
            la = em_la[b][e];
            found = 1'b1;
          end
        end
      end
      for (tries = 0; tries < 8 && !found; tries++) begin
        la = pct(10) ? rderr_la(b, rnd(ErrLines)) : norm_la(b, rnd(NormLines));
        if (!la_mshr_live(b, la) && !(cur_ev_la_valid[b] != 0 && cur_ev_la[b] == la)) begin
          found = 1'b1;
        end
      end
    end
    if (!found) return;
    kind = stream_la ? KPref : rnd(100);
    if (!stream_la) kind = (kind < 45) ? KRead : (kind < 70) ? KWrite : (kind < 80) ? KFull : KPref;
    off = rnd(64);
    wdata = rnd_line();
    case (kind)
      KWrite:  mask = {$urandom, $urandom} & {$urandom, $urandom};
      KFull:   mask = '1;
      default: mask = '0;
    endcase
    if (kind == KWrite && pct(30))
      mask = pct(50) ? 64'h0000_0000_FFFF_FFFF : 64'hFFFF_FFFF_0000_0000;
    a = '0;
    a.la        = la;
    a.way       = AXL_WAY_IDX_W'($urandom);
    // The bank allocates an MSHR for a write only with a way (a write without one is written
    // back at once), so only read and prefetch entries can be non-allocating.
    a.allocate  = (kind == KWrite || kind == KFull) ? 1'b1 : 1'($urandom);
    a.part      = AXL_PART_W'($urandom);
    a.prefetch  = (kind == KPref);
    a.full_line = (kind == KFull);
    a.crit_beat = AXL_BEAT_IDX_W'(off / MB);
    a.tgt.kind  = (kind == KRead) ? AXL_TGT_READ :
                  (kind == KPref) ? AXL_TGT_NONE : AXL_TGT_WRITE;
    a.tgt.port     = AXL_PORT_IDX_W'($urandom);
    a.tgt.rob_slot = AXL_ROB_IDX_W'($urandom);
    a.tgt.wtrk     = AXL_WTRK_IDX_W'($urandom);
    a.tgt.half     = off[5];
    alloc_valid[b]       = 1'b1;
    alloc[b]             = a;
    alloc_wline[b].data  = wdata;   // also random for reads: must be ignored
    alloc_wline[b].mask  = mask;
    cur_alloc_kind[b]    = kind;
    allocs_left[b]--;
  endtask

  task automatic drive_evict(int b);
    bit [33:0]  la;
    bit [63:0]  mask;
    bit [7:0]   poison;
    int         e;
    int         idx;
    bit         found;
    if (cur_fill_wb[b]) return;  // the FILL's merged bytes use the write port
    cur_ev_la_valid[b] = 0;
    if (evicts_left[b] == 0 || !pct(p_evict)) return;
    found = 1'b0;
    // Write again to a line whose entry is issued: the bank then takes a new entry (it can no
    // longer merge), which must wait for the B of the issued one.
    if (!stream_la && p_same > 0 && pct(p_same)) begin
      e = rnd(NT);
      if (em_live[b][e] && !la_mshr_live(b, em_la[b][e])) begin
        la    = em_la[b][e];
        found = 1'b1;
      end
    end
    // Often write again to a line that has an entry, to merge into it while it is unissued.
    if (!found && !stream_la && pct(30)) begin
      e = rnd(NT);
      if (em_live[b][e] && !em_issued[b][e] && !la_mshr_live(b, em_la[b][e])) begin
        la    = em_la[b][e];
        found = 1'b1;
      end
    end
    for (int tries = 0; tries < 8 && !found; tries++) begin
      if (stream_la) la = (34'h3 << 30) | (34'(stream_cnt[b]) << 2) | 34'(b);
      else la = pct(12) ? wrerr_la(b, rnd(ErrLines)) : norm_la(b, rnd(NormLines));
      if (stream_la) stream_cnt[b]++;
      if (!la_mshr_live(b, la)) found = 1'b1;
    end
    if (!found) return;
    e = la_ev_unissued(b, la);
    // A merge in the cycle the entry is issued is legal (W beats are read later); once
    // issued_o is set the bank replays the write-back, or (phase with p_same) takes a new entry
    // as it does when the entry was issued between its check and its write.
    if (e < 0 && la_ev_idx(b, la) >= 0 && p_same == 0) return;
    if (e >= 0) begin
      idx = e;
    end else begin
      idx = ev_lowest_free(b);
      if (idx < 0) return;
    end
    mask = pct(50) ? '1 : ({$urandom, $urandom} | {$urandom, $urandom});
    if (pct(10)) mask = '0;  // an entry with nothing to write still goes out, zero strobes
    poison = pct(15) ? 8'(1 << rnd(8)) : 8'h0;
    e_wr_valid[b]     = 1'b1;
    e_wr_merge[b]     = (e >= 0);
    e_wr_merge_idx[b] = AXL_WB_TRK_IDX_W'((e >= 0) ? e : $urandom);
    e_wr_la[b]        = la;
    e_wr_part[b]      = AXL_PART_W'($urandom);
    e_wr_data[b]      = rnd_line();
    e_wr_mask[b]      = mask;
    e_wr_poison[b]    = poison;
    cur_ev_la_valid[b] = 1;
    cur_ev_la[b]       = la;
    cur_ev_idx[b]      = idx;
    evicts_left[b]--;
  endtask

  // A secondary access of a live entry, in a cycle without an S3 operation: a read target while
  // a slot is free, or merged write bytes while no read target waits (the bank's S2 rules).
  task automatic drive_secondary(int b);
    int i;
    i = rnd(NM);
    if (!mm_live[b][i]) return;
    if (pct(60)) begin
      if (tv_count(b, i) == NTG) begin
        n_tgt_full++;  // the bank replays this access until a slot is free
        return;
      end
      tgt_add[b]          = 1'b1;
      tgt_rec[b]          = '0;
      tgt_rec[b].kind     = AXL_TGT_READ;
      tgt_rec[b].port     = AXL_PORT_IDX_W'($urandom);
      tgt_rec[b].rob_slot = AXL_ROB_IDX_W'($urandom);
      tgt_rec[b].half     = 1'($urandom);
      cur_sec[b]          = 1;
    end else begin
      if (tv_count(b, i) != 0) return;  // the bank replays this write until the FILL
      merge[b]             = 1'b1;
      merge_wline[b].data  = rnd_line();
      merge_wline[b].mask  = {$urandom, $urandom} & {$urandom, $urandom};
      cur_sec[b]           = 2;
    end
    met[b]         = 1'b1;
    rdp_idx[b]     = AXL_MSHR_IDX_W'(i);
    cur_sec_idx[b] = i;
  endtask

  task automatic drive();
    for (int b = 0; b < Bpm; b++) begin
      exp_err_now[b]    = exp_err[b];
      exp_err_la_now[b] = exp_err_la[b];
      exp_err[b]        = 1'b0;
      model_bypass(b);
    end
    check_state();
    for (int b = 0; b < Bpm; b++) begin
      alloc_valid[b]    = 1'b0;
      alloc[b]          = '0;
      alloc_wline[b]    = '0;
      e_wr_valid[b]     = 1'b0;
      e_wr_merge[b]     = 1'b0;
      e_wr_merge_idx[b] = '0;
      e_wr_la[b]        = '0;
      e_wr_part[b]      = '0;
      e_wr_data[b]      = '0;
      e_wr_mask[b]      = '0;
      e_wr_poison[b]    = '0;
      free_valid[b]     = 1'b0;
      free_idx[b]       = '0;
      op_ready[b]       = pct(p_op_ready);
      byp_ready[b]      = pct(p_op_ready);
      rdp_idx[b]        = AXL_MSHR_IDX_W'($urandom);
      rdp_tgt_idx[b]    = AXL_TGT_IDX_W'($urandom);
      // The line buffer is read in S2, the cycle before the operation's S3.
      pre_op[b]         = 1'b0;
      pre_idx[b]        = AXL_MSHR_IDX_W'($urandom);
      pre_la[b]         = AXL_LA_W'({$urandom, $urandom});
      for (int k = 0; k < 2 && k < s3_due[b].size(); k++) begin
        if (s3_due[b][k] == int'(cyc) + 1) begin
          pre_op[b]  = 1'b1;
          pre_idx[b] = AXL_MSHR_IDX_W'(s3_mshr[b][k]);
        end
      end
      tgt_add[b]        = 1'b0;
      tgt_rec[b]        = '0;
      merge[b]          = 1'b0;
      merge_wline[b]    = '0;
      met[b]            = 1'b0;
      fwd_done[b]       = 1'b0;
      fwd_tgt[b]        = '0;
      fwd_half[b]       = 1'b0;
      fill_retry[b]     = 1'b0;
      cur_sec[b]        = 0;
      cur_fill_wb[b]    = 1'b0;
      cur_fill_retry[b] = 0;
      cur_ev_la_valid[b] = 0;
      if (s3_due[b].size() > 0 && s3_due[b][0] == int'(cyc)) begin
        int i;
        i = s3_mshr[b][0];
        rdp_idx[b]  = AXL_MSHR_IDX_W'(i);
        free_idx[b] = AXL_MSHR_IDX_W'(i);
        if (s3_kind[b][0] == int'(AXL_MOP_FILL)) begin
          bit wb_need;
          // merged bytes of a failed or non-allocating refill go to memory
          wb_need = (mm_mask[b][i] != '0) &&
                    ((mm_resp[b][i] != AXL_RESP_OKAY) || !mm_alloc[b][i].allocate);
          if (tv_count(b, i) != 0) begin
            fill_retry[b]     = 1'b1;
            cur_fill_retry[b] = 1;
          end else if (wb_need && ev_lowest_free(b) < 0) begin
            fill_retry[b]     = 1'b1;
            cur_fill_retry[b] = 2;
          end else begin
            free_valid[b] = 1'b1;
            if (wb_need) begin
              cur_fill_wb[b]     = 1'b1;
              e_wr_valid[b]      = 1'b1;
              e_wr_merge[b]      = 1'b0;
              e_wr_la[b]         = mm_la[b][i];
              e_wr_part[b]       = mm_alloc[b][i].part;
              e_wr_data[b]       = mm_line[b][i];
              e_wr_mask[b]       = mm_mask[b][i];
              e_wr_poison[b]     = '0;
              cur_ev_la_valid[b] = 1;
              cur_ev_la[b]       = mm_la[b][i];
              cur_ev_idx[b]      = ev_lowest_free(b);
            end
          end
        end else begin
          rdp_tgt_idx[b] = AXL_TGT_IDX_W'(s3_tgt[b][0]);
          fwd_done[b]    = 1'b1;
          fwd_tgt[b]     = AXL_TGT_IDX_W'(s3_tgt[b][0]);
          fwd_half[b]    = 1'(s3_half[b][0]);
        end
      end else if (p_sec > 0 && pct(p_sec)) begin
        drive_secondary(b);
      end
      drive_evict(b);
      drive_mshr_alloc(b);
    end
    m_arready = pct(p_arready);
    m_awready = pct(p_awready);
    m_wready  = pct(p_wready);
    // R: one beat of a random ready read (reordering and interleaving across IDs)
    m_rvalid = 1'b0;
    m_rid    = '0;
    m_rdata  = '0;
    m_rresp  = '0;
    m_rlast  = 1'b0;
    r_sel    = -1;
    if (pct(p_rvalid)) begin
      int cand[$];
      for (int i = 0; i < rq_id.size(); i++) if (rq_t[i] <= cyc) cand.push_back(i);
      if (cand.size() > 0) begin
        int         i;
        int         pos;
        bit [511:0] l;
        i     = cand[rnd(cand.size())];
        r_sel = i;
        pos   = (rq_crit[i] + rq_n[i]) % Beats;
        l     = dram_get(rq_la[i]);
        m_rvalid = 1'b1;
        m_rid    = AXL_MEM_ID_W'(rq_id[i]);
        m_rdata  = l[MW*pos +: MW];
        m_rresp  = (rq_n[i] == rq_errn[i]) ? err_code(rq_la[i]) : AXL_RESP_OKAY;
        m_rlast  = (rq_n[i] == Beats - 1);
      end
    end
    // B: a random ready response
    m_bvalid = 1'b0;
    m_bid    = '0;
    m_bresp  = '0;
    b_sel    = -1;
    if (pct(p_bvalid)) begin
      int cand[$];
      for (int i = 0; i < bq_id.size(); i++) if (bq_t[i] <= cyc) cand.push_back(i);
      if (cand.size() > 0) begin
        int i;
        i = cand[rnd(cand.size())];
        b_sel    = i;
        m_bvalid = 1'b1;
        m_bid    = AXL_MEM_ID_W'(bq_id[i]);
        m_bresp  = is_wrerr(em_la[bq_bank[i]][bq_idx[i]]) ? err_code(em_la[bq_bank[i]][bq_idx[i]])
                                                          : AXL_RESP_OKAY;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Observe: handshakes of this cycle, model updates and checks
  // ---------------------------------------------------------------------------------------------
  task automatic observe_bank(int b);
    // MSHR allocation
    if (alloc_valid[b]) begin
      int i;
      bit [511:0] l;
      i = int'(alloc_idx[b]);
      if (i >= NM || mm_live[b][i]) begin
        fail($sformatf("bank %0d allocation into entry %0d", b, i));
      end else begin
        l = ref_get(alloc[b].la);
        for (int k = 0; k < 64; k++) begin
          if (alloc_wline[b].mask[k]) l[8*k+:8] = alloc_wline[b].data[8*k+:8];
        end
        mm_live[b][i]  = 1'b1;
        mm_la[b][i]    = alloc[b].la;
        mm_kind[b][i]  = cur_alloc_kind[b];
        mm_alloc[b][i] = alloc[b];
        mm_line[b][i]  = (cur_alloc_kind[b] == KWrite || cur_alloc_kind[b] == KFull) ?
                         l : ref_get(alloc[b].la);
        mm_mask[b][i]  = (cur_alloc_kind[b] == KWrite || cur_alloc_kind[b] == KFull) ?
                         alloc_wline[b].mask : '0;
        mm_resp[b][i]  = (is_rderr(alloc[b].la) && cur_alloc_kind[b] != KFull) ?
                         err_code(alloc[b].la) : AXL_RESP_OKAY;
        mm_wait[b][i]  = '0;
        for (int e = 0; e < NT; e++) begin
          if (em_live[b][e] && em_la[b][e] == alloc[b].la) begin
            mm_wait[b][i][e]     = 1'b1;
            mm_wait_ser[b][i][e] = em_ser[b][e];
            n_wait_hit++;
          end
        end
        mm_ar[b][i]       = 1'b0;
        mm_beats[b][i]    = 0;
        mm_fill[b][i]     = 1'b0;
        mm_met[b][i]      = 1'b0;
        for (int t = 0; t < NTG; t++) begin
          mm_tv[b][i][t] = 1'b0;
          mm_tg[b][i][t] = '0;
          mm_td[b][i][t] = '0;
        end
        if (cur_alloc_kind[b] == KRead) begin
          mm_tv[b][i][0]   = 1'b1;
          mm_tgt[b][i][0]  = alloc[b].tgt;
          mm_tadd[b][i][0] = cyc;
        end
        n_alloc++;
      end
    end
    // secondary access: a read target in the lowest free slot, or merged write bytes
    if (cur_sec[b] != 0) begin
      int i;
      i = cur_sec_idx[b];
      mm_met[b][i] = 1'b1;
      if (cur_sec[b] == 1) begin
        for (int t = 0; t < NTG; t++) begin
          if (!mm_tv[b][i][t]) begin
            mm_tv[b][i][t]   = 1'b1;
            mm_tgt[b][i][t]  = tgt_rec[b];
            mm_tadd[b][i][t] = cyc;
            mm_tg[b][i][t]  = '0;
            mm_td[b][i][t]  = '0;
            break;
          end
        end
        n_tgt_add++;
      end else begin
        for (int k = 0; k < 64; k++) begin
          if (merge_wline[b].mask[k]) mm_line[b][i][8*k+:8] = merge_wline[b].data[8*k+:8];
        end
        mm_mask[b][i] = mm_mask[b][i] | merge_wline[b].mask;
        n_merge++;
      end
    end
    // eviction write: allocate or merge; the reference memory takes the bytes now, since
    // every later refill of the line waits for this write-back
    if (e_wr_valid[b]) begin
      int         i;
      bit [511:0] r;
      i = cur_ev_idx[b];
      r = ref_get(e_wr_la[b]);
      for (int k = 0; k < 64; k++) if (e_wr_mask[b][k]) r[8*k+:8] = e_wr_data[b][8*k+:8];
      ref_mem[e_wr_la[b]] = r;
      if (e_wr_merge[b]) begin
        for (int k = 0; k < 64; k++) begin
          if (e_wr_mask[b][k]) em_data[b][i][8*k+:8] = e_wr_data[b][8*k+:8];
        end
        for (int w = 0; w < 8; w++) begin
          bit full;
          bit touched;
          full    = &e_wr_mask[b][8*w +: 8];
          touched = |e_wr_mask[b][8*w +: 8];
          em_poison[b][i][w] = (em_poison[b][i][w] && !full) || (e_wr_poison[b][w] && touched);
        end
        em_mask[b][i] = em_mask[b][i] | e_wr_mask[b];
        n_ev_merge++;
      end else begin
        em_live[b][i]   = 1'b1;
        em_issued[b][i] = 1'b0;
        em_held[b][i]   = 1'b1;
        em_la[b][i]     = e_wr_la[b];
        em_part[b][i]   = e_wr_part[b];
        em_data[b][i]   = e_wr_data[b];
        em_mask[b][i]   = e_wr_mask[b];
        for (int w = 0; w < 8; w++) begin
          em_poison[b][i][w] = e_wr_poison[b][w] && (|e_wr_mask[b][8*w+:8]);
        end
        em_ser[b][i] = next_ser++;
        if (la_ev_issued(b, e_wr_la[b], i)) n_same_line++;
        ord[b][(ord_h[b]+ord_n[b])%NT] = i;
        ord_n[b]++;
        n_ev_alloc++;
        if (cur_fill_wb[b]) n_fill_wb++;
      end
    end
    // last W beat of an entry read by the manager: its data slot is free, the tracker entry
    // stays until the B
    if (wb_rd_last[b]) begin
      int i;
      i = int'(wb_rd_idx[b]);
      if (i >= NT || !em_live[b][i] || !em_issued[b][i] || !em_held[b][i]) begin
        fail($sformatf("bank %0d last W beat read of tracker entry %0d without data", b, i));
      end else begin
        em_held[b][i] = 1'b0;
        n_rel++;
      end
    end
    begin
      int live;
      live = 0;
      for (int i = 0; i < NT; i++) live += int'(em_live[b][i]);
      if (live > max_trk_live) max_trk_live = live;
      if (live > NW) n_trk_over++;
    end
    // write-back request taken by the manager: oldest unissued entry first
    if (wr_valid[b] && wr_ready[b]) begin
      int i;
      i = int'(wr[b].wb);
      if (ord_n[b] == 0 || ord[b][ord_h[b]] != i) begin
        fail($sformatf("bank %0d write-back of entry %0d out of allocation order", b, i));
      end else begin
        ord_h[b] = (ord_h[b] + 1) % NT;
        ord_n[b]--;
      end
      // two write-backs of one line are never outstanding together (the memory may reorder)
      if (em_live[b][i] && la_ev_issued(b, em_la[b][i], i))
        fail(
          $sformatf(
          "bank %0d entry %0d issued before the B of an older entry of line %h", b, i, em_la[b][i]
          ));
      if (!em_live[b][i] || em_issued[b][i] || wr[b].la != em_la[b][i] ||
          wr[b].part != em_part[b][i])
        fail($sformatf("bank %0d write-back request payload of entry %0d", b, i));
      em_issued[b][i] = 1'b1;
    end
    // B response at the bank: exactly one cycle after the memory's B
    if (wb_resp_valid[b] !== exp_br[b]) begin
      fail($sformatf("bank %0d wb_resp_valid %0b, expected %0b", b, wb_resp_valid[b], exp_br[b]));
    end else if (exp_br[b]) begin
      int i;
      i = exp_br_idx[b];
      if (int'(wb_resp[b].wb) != i || wb_resp[b].resp != exp_br_resp[b])
        fail($sformatf(
             "bank %0d wb_resp %0d/%0d, expected %0d/%0d",
             b,
             wb_resp[b].wb,
             wb_resp[b].resp,
             i,
             exp_br_resp[b]
             ));
      em_live[b][i]   = 1'b0;
      em_issued[b][i] = 1'b0;
      if (exp_br_resp[b][1]) begin
        exp_err[b]    = 1'b1;
        exp_err_la[b] = em_la[b][i];
      end
    end
    exp_br[b] = 1'b0;
    // S3 of an operation: read port checks, free after FILL
    if (s3_due[b].size() > 0 && s3_due[b][0] == int'(cyc)) begin
      int i;
      int h;
      i = s3_mshr[b][0];
      h = s3_half[b][0];
      if (s3_kind[b][0] == int'(AXL_MOP_FWD)) begin
        int t;
        t = s3_tgt[b][0];
        if (rdp_tgt[b].port != mm_tgt[b][i][t].port ||
            rdp_tgt[b].rob_slot != mm_tgt[b][i][t].rob_slot)
          fail($sformatf("bank %0d MSHR %0d FWD target %0d record", b, i, t));
        mm_td[b][i][t][h] = 1'b1;
        if (mm_td[b][i][t] == 2'b11) begin
          mm_tv[b][i][t] = 1'b0;
          mm_tg[b][i][t] = '0;
          mm_td[b][i][t] = '0;
        end
        if (rdp_data[b][256*h+:256] != mm_line[b][i][256*h+:256])
          fail($sformatf(
               "bank %0d MSHR %0d FWD half %0d data %h, expected %h",
               b,
               i,
               h,
               rdp_data[b][256*h+:256],
               mm_line[b][i][256*h+:256]
               ));
      end else if (cur_fill_retry[b] != 0) begin
        // retried: offered again once its targets are forwarded or an eviction entry is free
        if (rdp_pend[b] != (tv_count(b, i) != 0))
          fail($sformatf("bank %0d MSHR %0d rd_pend_o at FILL", b, i));
        mm_fill[b][i] = 1'b0;
        if (cur_fill_retry[b] == 1) n_retry_tgt++;
        else n_retry_wb++;
      end else begin
        if (rdp_pend[b]) fail($sformatf("bank %0d MSHR %0d FILL with a waiting target", b, i));
        if (rdp_met[b] != mm_met[b][i])
          fail($sformatf("bank %0d MSHR %0d rd_met_o %0b", b, i, rdp_met[b]));
        if (rdp_data[b] != mm_line[b][i])
          fail($sformatf(
               "bank %0d MSHR %0d FILL data (la %h kind %0d)\n  got %h\n  exp %h",
               b,
               i,
               mm_la[b][i],
               mm_kind[b][i],
               rdp_data[b],
               mm_line[b][i]
               ));
        if (rdp_merged[b] != mm_mask[b][i])
          fail($sformatf("bank %0d MSHR %0d FILL merged mask", b, i));
        if (rdp_resp[b] != mm_resp[b][i])
          fail($sformatf(
               "bank %0d MSHR %0d FILL resp %0d, expected %0d", b, i, rdp_resp[b], mm_resp[b][i]));
        if (rdp_entry[b] != mm_alloc[b][i])
          fail($sformatf("bank %0d MSHR %0d FILL entry record", b, i));
        if (mm_resp[b][i] != AXL_RESP_OKAY) n_fill_err++;
        mm_live[b][i] = 1'b0;
        n_fill++;
      end
      void'(s3_due[b].pop_front());
      void'(s3_mshr[b].pop_front());
      void'(s3_kind[b].pop_front());
      void'(s3_half[b].pop_front());
      void'(s3_tgt[b].pop_front());
    end
    byp_seen_q[b] = byp_valid[b] && !byp_ready[b];
    // operation handshake: sequencing against the entry's kind and its beats
    if (op_valid[b] && !op_seen_q[b]) op_first[b] = cyc;
    op_seen_q[b] = op_valid[b] && !op_ready[b];
    if (op_valid[b] && op_ready[b]) begin
      int i;
      i = int'(op[b].mshr);
      // A FWD may follow a FILL that has not reached S3 yet (a target recorded after the FILL
      // was offered): that FILL is retried.
      if (i >= NM || !mm_live[b][i] || (mm_fill[b][i] && op[b].kind == AXL_MOP_FILL)) begin
        fail($sformatf("bank %0d op for idle MSHR %0d", b, i));
      end else if (op[b].kind == AXL_MOP_FWD) begin
        int t;
        t = int'(op[b].tgt);
        if (t >= NTG || !mm_tv[b][i][t]) begin
          fail($sformatf("bank %0d FWD for MSHR %0d target slot %0d that is not valid", b, i, t));
        end else begin
          if (mm_tg[b][i][t] == 2'b00 && op[b].half != mm_tgt[b][i][t].half)
            fail($sformatf("bank %0d MSHR %0d target %0d: first FWD not the critical half", b, i, t
                 ));
          else if (mm_tg[b][i][t][op[b].half])
            fail($sformatf("bank %0d MSHR %0d target %0d: FWD of the same half twice", b, i, t));
          mm_tg[b][i][t][op[b].half] = 1'b1;
        end
        n_fwd++;
      end else begin
        // targets recorded once the FILL was offered are caught by its retry in S3
        for (int t = 0; t < NTG; t++) begin
          if (mm_tv[b][i][t] && mm_tg[b][i][t] != 2'b11 && mm_tadd[b][i][t] + 1 < op_first[b])
            fail($sformatf("bank %0d MSHR %0d FILL before both FWDs of target %0d", b, i, t));
        end
        if (mm_kind[b][i] != KFull && mm_beats[b][i] != Beats)
          fail($sformatf(
               "bank %0d MSHR %0d FILL after %0d of %0d beats", b, i, mm_beats[b][i], Beats));
        if (mm_kind[b][i] == KFull && mm_ar[b][i])
          fail($sformatf("bank %0d MSHR %0d full-line entry was refilled", b, i));
        mm_fill[b][i] = 1'b1;
      end
      s3_due[b].push_back(int'(cyc) + S3Delay);
      s3_mshr[b].push_back(i);
      s3_kind[b].push_back(int'(op[b].kind));
      s3_half[b].push_back(int'(op[b].half));
      s3_tgt[b].push_back(int'(op[b].tgt));
    end
  endtask

  task automatic observe_mem();
    // R beat (always accepted)
    if (m_rvalid) begin
      int i;
      int bank;
      int idx;
      i    = r_sel;
      bank = rq_id[i] >> 4;
      idx  = rq_id[i] & 15;
      if (m_rready !== 1'b1) fail("RREADY low");
      mm_beats[bank][idx]++;
      n_rbeat++;
      if (measure) begin
        if (r_cnt == 0) r_first = cyc;
        r_last = cyc;
        r_cnt++;
      end
      rq_n[i]++;
      if (rq_n[i] == Beats) begin
        rd_out.delete(rq_id[i]);
        rq_id.delete(i);
        rq_la.delete(i);
        rq_crit.delete(i);
        rq_n.delete(i);
        rq_t.delete(i);
        rq_errn.delete(i);
      end
    end
    // B (always accepted)
    if (m_bvalid) begin
      int i;
      i = b_sel;
      if (m_bready !== 1'b1) fail("BREADY low");
      ser_done[em_ser[bq_bank[i]][bq_idx[i]]] = 1'b1;
      exp_br[bq_bank[i]]      = 1'b1;
      exp_br_idx[bq_bank[i]]  = bq_idx[i];
      exp_br_resp[bq_bank[i]] = m_bresp;
      if (m_bresp[1]) n_b_err++;
      n_b++;
      wr_out.delete(bq_id[i]);
      bq_id.delete(i);
      bq_t.delete(i);
      bq_bank.delete(i);
      bq_idx.delete(i);
    end
    // AR
    if (m_arvalid && m_arready) begin
      int bank;
      int idx;
      bank = int'(m_arid[5:4]);
      idx  = int'(m_arid[3:0]);
      n_ar++;
      if (bank >= Bpm || idx >= NM || !mm_live[bank][idx]) begin
        fail($sformatf("AR with ID %h for no live MSHR", m_arid));
      end else begin
        int crit;
        crit = int'(mm_alloc[bank][idx].crit_beat) % Beats;
        if (rd_out.exists(int'(m_arid))) fail($sformatf("AR ID %h already outstanding", m_arid));
        if (mm_kind[bank][idx] == KFull) fail("AR for a full-line MSHR");
        if (mm_ar[bank][idx]) fail("second AR for one MSHR");
        if (m_araddr != {mm_la[bank][idx], 6'(crit * MB)})
          fail($sformatf("ARADDR %h, expected %h", m_araddr, {mm_la[bank][idx], 6'(crit * MB)}));
        if (!(m_arburst == AXL_BURST_WRAP || (crit == 0 && m_arburst == AXL_BURST_INCR)))
          fail($sformatf("ARBURST %0d with critical beat %0d", m_arburst, crit));
        if (m_arlen != 8'(Beats - 1) || m_arsize != 3'($clog2(
            MB
          )) || m_arcache != 4'b0011 || m_arprot != 3'b0 || m_arqos != 4'b0 || m_arlock != 1'b0)
          fail("AR fixed fields");
        if (m_aruser != mm_alloc[bank][idx].part) fail("ARUSER is not the partition");
        for (int e = 0; e < NW; e++) begin
          if (mm_wait[bank][idx][e] && !ser_done.exists(mm_wait_ser[bank][idx][e]))
            fail($sformatf("AR of line %h before the B of eviction entry %0d", mm_la[bank][idx], e
                 ));
        end
        mm_ar[bank][idx] = 1'b1;
        rd_out[int'(m_arid)] = 1'b1;
        rq_id.push_back(int'(m_arid));
        rq_la.push_back(mm_la[bank][idx]);
        rq_crit.push_back(crit);
        rq_n.push_back(0);
        rq_t.push_back(cyc + longint'(lat_min) + longint'(rnd(lat_max - lat_min + 1)));
        rq_errn.push_back(is_rderr(mm_la[bank][idx]) ? rnd(Beats) : -1);
      end
    end
    // AW
    if (m_awvalid && m_awready) begin
      int bank;
      int idx;
      bank = int'(m_awid[5:4]);
      idx  = int'(m_awid[3:0]);
      n_aw++;
      if (bank >= Bpm || idx >= NT || !em_live[bank][idx] || !em_issued[bank][idx]) begin
        fail($sformatf("AW with ID %h for no issued eviction entry", m_awid));
      end else begin
        if (wr_out.exists(int'(m_awid))) fail($sformatf("AW ID %h already outstanding", m_awid));
        if (m_awaddr != {em_la[bank][idx], 6'h0}) fail("AWADDR");
        if (m_awburst != AXL_BURST_INCR || m_awlen != 8'(Beats - 1) || m_awsize != 3'($clog2(
            MB
          )) || m_awcache != 4'b0011 || m_awprot != 3'b0 || m_awqos != 4'b0 || m_awlock != 1'b0)
          fail("AW fixed fields");
        if (m_awuser != em_part[bank][idx]) fail("AWUSER is not the partition");
        wr_out[int'(m_awid)] = 1'b1;
        wq_bank.push_back(bank);
        wq_idx.push_back(idx);
      end
    end
    // W: beats of the oldest AW without all its data
    if (m_wvalid && m_wready) begin
      n_wbeat++;
      if (measure) begin
        if (w_cnt == 0) w_first = cyc;
        w_last = cyc;
        w_cnt++;
      end
      if (wq_bank.size() == 0) begin
        fail("W beat without an AW before it");
      end else begin
        int         bank;
        int         idx;
        bit [511:0] l;
        bit [MW-1:0] ed;
        bit [MB-1:0] es;
        bit          ep;
        bank = wq_bank[0];
        idx  = wq_idx[0];
        ed   = em_data[bank][idx][MW*wq_n +: MW];
        es   = em_mask[bank][idx][MB*wq_n +: MB];
        ep   = 1'b0;
        for (int w = 0; w < MW / 64; w++) ep |= em_poison[bank][idx][(MW/64)*wq_n+w];
        if (m_wstrb != es) fail($sformatf("WSTRB %h, expected %h (beat %0d)", m_wstrb, es, wq_n));
        for (int k = 0; k < MB; k++) begin
          if (es[k] && m_wdata[8*k+:8] != ed[8*k+:8]) begin
            fail($sformatf("WDATA byte %0d of beat %0d", k, wq_n));
            break;
          end
        end
        if (m_wuser != ep) fail($sformatf("WUSER %0b, expected poison %0b", m_wuser, ep));
        if (ep) n_poison_beats++;
        if (m_wlast != (wq_n == Beats - 1)) fail("WLAST");
        l = dram_get(em_la[bank][idx]);
        for (int k = 0; k < MB; k++) if (m_wstrb[k]) l[8*(MB*wq_n+k)+:8] = m_wdata[8*k+:8];
        dram[em_la[bank][idx]] = l;
        wq_n++;
        if (wq_n == Beats) begin
          wq_n = 0;
          bq_id.push_back((bank << 4) | idx);
          bq_t.push_back(cyc + longint'(lat_min) + longint'(rnd(lat_max - lat_min + 1)));
          bq_bank.push_back(bank);
          bq_idx.push_back(idx);
          void'(wq_bank.pop_front());
          void'(wq_idx.pop_front());
        end
      end
    end
    // valid held and payload stable while not ready
    if (ar_stall_q && (!m_arvalid || ar_pay_q != {m_arid, m_araddr, m_arburst, m_aruser, 13'h0}))
      fail("AR dropped or changed while stalled");
    if (aw_stall_q && (!m_awvalid || aw_pay_q != {m_awid, m_awaddr, m_awuser, 15'h0}))
      fail("AW dropped or changed while stalled");
    if (w_stall_q && (!m_wvalid || w_pay_q != {m_wdata, m_wstrb, m_wlast, m_wuser}))
      fail("W dropped or changed while stalled");
    ar_stall_q = m_arvalid && !m_arready;
    ar_pay_q   = {m_arid, m_araddr, m_arburst, m_aruser, 13'h0};
    aw_stall_q = m_awvalid && !m_awready;
    aw_pay_q   = {m_awid, m_awaddr, m_awuser, 15'h0};
    w_stall_q  = m_wvalid && !m_wready;
    w_pay_q    = {m_wdata, m_wstrb, m_wlast, m_wuser};
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  function automatic bit idle();
    for (int b = 0; b < Bpm; b++) begin
      if (allocs_left[b] != 0 || evicts_left[b] != 0 || s3_due[b].size() != 0) return 1'b0;
      for (int i = 0; i < NM; i++) if (mm_live[b][i]) return 1'b0;
      for (int i = 0; i < NT; i++) if (em_live[b][i]) return 1'b0;
    end
    return (rq_id.size() == 0) && (bq_id.size() == 0) && (wq_bank.size() == 0);
  endfunction

  task automatic cycle();
    @(negedge clk);
    cyc++;
    drive();
    #1;
    for (int b = 0; b < Bpm; b++) observe_bank(b);
    observe_mem();
    if (cyc >= longint'(Watchdog)) begin
      $display("TEST FAILED: watchdog at cycle %0d", cyc);
      $finish;
    end
  endtask

  task automatic run_phase(string name, int n_alloc_b, int n_evict_b);
    longint t0;
    for (int b = 0; b < Bpm; b++) begin
      allocs_left[b] = n_alloc_b;
      evicts_left[b] = n_evict_b;
    end
    t0 = cyc;
    while (!idle()) begin
      cycle();
      if (cyc - t0 > longint'(DrainMax) + 40 * (longint'(n_alloc_b) + longint'(n_evict_b))) begin
        $display("TEST FAILED: phase %s does not drain (hang) at cycle %0d", name, cyc);
        $finish;
      end
    end
    $display("[%0d] phase %s done", cyc, name);
  endtask

  initial begin
    real r_util;
    real w_util;
    for (int b = 0; b < Bpm; b++) begin
      alloc_valid[b] = 1'b0;
      e_wr_valid[b]  = 1'b0;
      free_valid[b]  = 1'b0;
      op_ready[b]    = 1'b0;
      exp_br[b]      = 1'b0;
      exp_err[b]     = 1'b0;
      exp_err_now[b] = 1'b0;
      ord_h[b]       = 0;
      ord_n[b]       = 0;
      stream_cnt[b]  = 0;
      allocs_left[b] = 0;
      evicts_left[b] = 0;
      cur_ev_la_valid[b] = 0;
      for (int i = 0; i < 16; i++) mm_live[b][i] = 1'b0;
      for (int i = 0; i < 16; i++) begin
        em_live[b][i]   = 1'b0;
        em_issued[b][i] = 1'b0;
        em_held[b][i]   = 1'b0;
      end
      op_seen_q[b]      = 1'b0;
      byp_seen_q[b]     = 1'b0;
      op_first[b]       = 0;
      cur_sec[b]        = 0;
      cur_fill_wb[b]    = 1'b0;
      cur_fill_retry[b] = 0;
    end
    m_arready = 1'b0;
    m_awready = 1'b0;
    m_wready  = 1'b0;
    m_rvalid  = 1'b0;
    m_bvalid  = 1'b0;
    wq_n = 0;
    measure = 1'b0;
    ar_stall_q = 1'b0;
    aw_stall_q = 1'b0;
    w_stall_q  = 1'b0;
    r_cnt = 0;
    w_cnt = 0;
    stream_la = 1'b0;
    p_same = 0;
    n_same_line = 0;
    p_sec = 0;
    max_trk_live = 0;
    {n_tgt_add, n_tgt_full, n_merge, n_retry_tgt, n_retry_wb, n_fill_wb, n_rel, n_trk_over} = '0;
    $display("tb_axl_miss: preset %s, %0d bank(s), %0d-bit manager port, %0d MSHRs, %0d entries",
             Preset, Bpm, MW, NM, NW);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // random traffic: backpressure everywhere, long and varied latency, errors, merges
    p_alloc = 50;
    p_evict = 35;
    p_op_ready = 70;
    p_arready = 70;
    p_awready = 70;
    p_wready = 75;
    p_rvalid = 80;
    p_bvalid = 70;
    lat_min = 2;
    lat_max = 80;
    p_sec = 30;
    run_phase("random", 1500, 1200);
    p_sec = 0;

    // write-backs to lines with an issued entry: long B latency keeps entries issued, few
    // refills (they must wait for both entries of their line)
    p_alloc = 15;
    p_evict = 50;
    p_same = 60;
    p_bvalid = 50;
    lat_min = 20;
    lat_max = 60;
    run_phase("same-line write-backs", 100, 400);
    p_same = 0;

    // read stream: no backpressure, fixed latency; R must run at about one beat a cycle
    p_alloc = 100;
    p_evict = 0;
    p_op_ready = 100;
    p_arready = 100;
    p_awready = 100;
    p_wready = 100;
    p_rvalid = 100;
    p_bvalid = 100;
    lat_min = 16;
    lat_max = 16;
    stream_la = 1'b1;
    measure = 1'b1;
    r_cnt = 0;
    run_phase("read stream", 300, 0);
    r_util = real'(r_cnt) / real'(r_last - r_first + 1);

    // write stream: W must run at about one beat a cycle
    p_alloc = 0;
    p_evict = 100;
    w_cnt = 0;
    run_phase("write stream", 0, 300);
    w_util = real'(w_cnt) / real'(w_last - w_first + 1);
    measure = 1'b0;

    $display("allocations %0d, fills %0d (%0d with error), FWDs %0d, ARs %0d, R beats %0d",
             n_alloc, n_fill, n_fill_err, n_fwd, n_ar, n_rbeat);
    $display("halves sent by the fill bypass: %0d (%0d with the refill's error)", n_byp, n_byp_err);
    $display("evictions %0d, merges %0d, AWs %0d, W beats %0d (%0d poisoned), Bs %0d (%0d error)",
             n_ev_alloc, n_ev_merge, n_aw, n_wbeat, n_poison_beats, n_b, n_b_err);
    $display("refills that waited for a write-back: %0d", n_wait_hit);
    $display("entries allocated behind an issued entry of their line: %0d", n_same_line);
    $display("read stream: %0.3f R beats a cycle; write stream: %0.3f W beats a cycle", r_util,
             w_util);
    $display("secondary read targets %0d (%0d refused with five), write merges %0d", n_tgt_add,
             n_tgt_full, n_merge);
    $display(
      "FILL retries: %0d for a waiting target, %0d for an eviction entry; FILL write-backs %0d",
      n_retry_tgt, n_retry_wb, n_fill_wb);
    $display("data slots released before B %0d; tracker entries live at most %0d (%0d data slots)",
             n_rel, max_trk_live, NW);
    if (n_alloc != n_fill) fail("not every allocation was filled");
    if (n_byp == 0) fail("the fill bypass was never used");
    if (n_fill_err == 0 || n_b_err == 0 || n_wait_hit == 0 || n_poison_beats == 0 ||
        n_same_line == 0)
      fail("a required case was not exercised");
    if (n_tgt_add == 0 || n_tgt_full == 0 || n_merge == 0 || n_retry_tgt == 0 || n_fill_wb == 0 ||
        n_rel == 0)
      fail("a required secondary target case was not exercised");
    if (NT > NW && n_trk_over == 0)
      fail("the tracker never held more write-backs than there are data slots");
    // With two entries on one bank an entry is issued the cycle after it is written, so merges
    // are exercised only where AW backpressure can queue entries.
    if (NW >= 4 && n_ev_merge == 0) fail("no write-back merge was exercised");
    // With MSHRs for at least two round trips the read side and the write side must stream.
    if (NM * Bpm * Beats >= 64 && r_util < 0.9) fail("read stream below 0.9 beats a cycle");
    if (NW * Bpm * Beats >= 32 && w_util < 0.9) fail("write stream below 0.9 beats a cycle");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
