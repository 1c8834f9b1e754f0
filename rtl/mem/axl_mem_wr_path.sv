// -----------------------------------------------------------------------------------------------
// axl_mem_wr_path -- write side of a memory-side manager port: write-backs (AW, W) and B.
// Function : round-robin among the write-back requests of the banks of this port (boosted
//            first, demoted last but under aging; axl_bw_prio) into a two-entry skid buffer
//            whose output register drives AW: AWID = {bank within the
//            port, eviction tracker index}, INCR of a whole line from {la, 6'b0}, AWUSER =
//            partition. Each AW handshake queues its burst for W; W bursts leave in AW order,
//            never ahead of their AW. The W engine reads the head burst's beats from its bank's
//            eviction buffer, one a cycle, into a two-entry W skid buffer (WSTRB = byte mask,
//            zero strobes sent too; WUSER = poison of the beat; WLAST on the last), and tells
//            the bank when it reads the last one (its data slot is free). B is always accepted,
//            registered and steered by BID[5:4] to its bank with the tracker index and the
//            response code.
// Latency  : AW valid the cycle after the grant; first W beat one cycle after the AW
//            handshake; B reaches its bank one cycle after the handshake.
// Handshake: wr valid/ready (ready = grant, skid buffer ready and room in the W burst queue for
//            every AW not yet handed over); AXI4 AW and W valid and payload from the skid
//            buffers' output registers; BREADY from a register, high from the first cycle after
//            reset; wb_resp always accepted by the bank.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_mem_wr_path
  import axl_pkg::*;
  import axl_bw_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic clk_i,
  input  logic rst_ni,
  // write-back requests, W beat read ports and B of the banks of this port
  input  logic         [axl_banks_per_mport(Cfg)-1:0]                       wr_valid_i,
  input  axl_mem_wr_t  [axl_banks_per_mport(Cfg)-1:0]                       wr_i,
  output logic         [axl_banks_per_mport(Cfg)-1:0]                       wr_ready_o,
  output logic         [axl_banks_per_mport(Cfg)-1:0][AXL_WB_TRK_IDX_W-1:0] wb_rd_idx_o,
  output logic         [axl_banks_per_mport(Cfg)-1:0][AXL_BEAT_IDX_W-1:0]   wb_rd_beat_o,
  output logic         [axl_banks_per_mport(Cfg)-1:0]                       wb_rd_last_o,
  input  logic         [axl_banks_per_mport(Cfg)-1:0][Cfg.mem_data_w-1:0]   wb_rd_data_i,
  input  logic         [axl_banks_per_mport(Cfg)-1:0][Cfg.mem_data_w/8-1:0] wb_rd_strb_i,
  input  logic         [axl_banks_per_mport(Cfg)-1:0]                       wb_rd_poison_i,
  output logic         [axl_banks_per_mport(Cfg)-1:0]                       wb_resp_valid_o,
  output axl_wb_resp_t [axl_banks_per_mport(Cfg)-1:0]                       wb_resp_o,
  // regulation state: priority class of each request's partition
  input  axl_bw_state_t                                                     bw_state_i,
  // AXI4 AW channel
  output logic                      m_awvalid_o,
  input  logic                      m_awready_i,
  output logic [AXL_MEM_ID_W-1:0]   m_awid_o,
  output logic [AXL_PA_W-1:0]       m_awaddr_o,
  output logic [AXL_LEN_W-1:0]      m_awlen_o,
  output logic [AXL_SIZE_W-1:0]     m_awsize_o,
  output logic [AXL_BURST_W-1:0]    m_awburst_o,
  output logic                      m_awlock_o,
  output logic [AXL_CACHE_W-1:0]    m_awcache_o,
  output logic [AXL_PROT_W-1:0]     m_awprot_o,
  output logic [AXL_QOS_W-1:0]      m_awqos_o,
  output logic [AXL_MEM_USER_W-1:0] m_awuser_o,
  // AXI4 W channel
  output logic                        m_wvalid_o,
  input  logic                        m_wready_i,
  output logic [Cfg.mem_data_w-1:0]   m_wdata_o,
  output logic [Cfg.mem_data_w/8-1:0] m_wstrb_o,
  output logic                        m_wlast_o,
  output logic                        m_wuser_o,
  // AXI4 B channel
  input  logic                    m_bvalid_i,
  output logic                    m_bready_o,
  input  logic [AXL_MEM_ID_W-1:0] m_bid_i,
  input  logic [AXL_RESP_W-1:0]   m_bresp_i
);

  localparam int unsigned Bpm = axl_banks_per_mport(Cfg);
  localparam int unsigned BankW = axl_w(Bpm);
  localparam int unsigned MemDataW = Cfg.mem_data_w;
  localparam int unsigned MemStrbW = MemDataW / 8;
  localparam int unsigned Beats = axl_mem_beats(Cfg);
  localparam int unsigned BeatOffW = $clog2(MemStrbW);
  localparam int unsigned WbLo = 0;
  localparam int unsigned BankLo = WbLo + AXL_WB_TRK_IDX_W;  // ID = {bank, tracker index}
  localparam logic [AXL_LEN_W-1:0] LineLen = AXL_LEN_W'(Beats - 1);
  localparam logic [AXL_SIZE_W-1:0] BeatSize = AXL_SIZE_W'(BeatOffW);
  localparam logic [AXL_CACHE_W-1:0] MemCache = 4'b0011;  // normal, bufferable
  localparam logic [AXL_BEAT_IDX_W-1:0] LastBeat = AXL_BEAT_IDX_W'(Beats - 1);
  localparam int unsigned AwDepth = 2;  // AW skid buffer entries
  localparam int unsigned WqDepth = 4;  // AW handshakes ahead of the W engine

  `AXL_ELAB_CHECK(g_chk_bpm, (Bpm >= 1) && (Bpm <= AXL_MAX_BANKS),
                  "axl_mem_wr_path: 1 to 4 banks a manager port")
  `AXL_ELAB_CHECK(g_chk_id, AXL_MEM_ID_W == AXL_BANK_IDX_W + AXL_WB_TRK_IDX_W,
                  "axl_mem_wr_path: ID must be {bank, eviction tracker index}")

  typedef struct packed {
    logic [AXL_BANK_IDX_W-1:0]   bank;
    logic [AXL_WB_TRK_IDX_W-1:0] wb;
    logic [AXL_LA_W-1:0]       la;
    logic [AXL_PART_W-1:0]     part;
  } aw_entry_t;

  typedef struct packed {
    logic [AXL_BANK_IDX_W-1:0]   bank;
    logic [AXL_WB_TRK_IDX_W-1:0] wb;
  } w_burst_t;

  typedef struct packed {
    logic [MemDataW-1:0] data;
    logic [MemStrbW-1:0] strb;
    logic                last;
    logic                poison;
  } w_beat_t;

  // ---------------------------------------------------------------------------------------------
  // AW: round-robin among banks into the AW skid buffer
  // ---------------------------------------------------------------------------------------------
  logic [Bpm-1:0]   gnt;
  logic [BankW-1:0] gnt_idx;
  logic             gnt_valid;
  logic [Bpm-1:0]   arb_old;
  logic             aw_in_ready;   // the AW skid buffer takes an entry (registered)
  logic             aw_room;       // the W burst queue has room for one more AW
  logic             aw_push;
  logic             aw_hs;
  axl_mem_wr_t      gnt_wr;
  aw_entry_t        aw_in;
  aw_entry_t        aw_head;
  logic             wq_full;
  logic             wq_empty;
  logic             wq_pop;
  w_burst_t         wq_head;
  logic [$clog2(WqDepth+1)-1:0] wq_count;
  logic [$clog2(AwDepth+1)-1:0] aw_held_q;  // AWs in the skid buffer
  logic [$clog2(AwDepth+1)-1:0] aw_held_d;

  // Regulation priority: the boosted requests if any, else all; normal (not demoted) ones
  logic [Bpm-1:0]                 wr_req;
  logic [Bpm-1:0]                 wr_normal;
  logic [Bpm-1:0][AXL_PART_W-1:0] wr_part;

  always_comb begin : wr_parts
    for (int b = 0; b < Bpm; b++) begin
      wr_part[b] = wr_i[b].part;
    end
  end

  // Holds, quotas and the window start act in the banks, not here.
  logic unused_bw_state;
  assign unused_bw_state = ^{bw_state_i.hold, bw_state_i.mshr_quota, bw_state_i.win_start};

  axl_bw_prio #(
    .N(Bpm)
  ) u_aw_prio (
    .req_i   (wr_valid_i),
    .part_i  (wr_part),
    .boost_i (bw_state_i.boost),
    .demote_i(bw_state_i.demote),
    .req_o   (wr_req),
    .normal_o(wr_normal)
  );

  // Round-robin (every weight 1) with the class as the priority key: normal requests before
  // demoted ones, and a request that has waited more than AXL_BW_ISSUE_AGE cycles first, so a
  // demoted one is never starved. With regulation off every key is equal: plain round-robin.
  axl_wrr_arb #(
    .N   (Bpm),
    .QosW(1)
  ) u_aw_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (wr_req),
    .pend_i       (wr_req),
    .qos_i        (wr_normal),
    .weight_i     ({Bpm{AXL_QOS_WEIGHT_W'(1)}}),
    .aging_limit_i(AXL_AGING_W'(AXL_BW_ISSUE_AGE)),
    .advance_i    (aw_push),
    .gnt_o        (gnt),
    .gnt_idx_o    (gnt_idx),
    .valid_o      (gnt_valid),
    .old_o        (arb_old)
  );

  // Every waiting request competes; the ages themselves are the arbiter's concern only.
  logic unused_arb_old;
  assign unused_arb_old = ^arb_old;

  // Each AW handshake queues its burst for W. An AW enters the skid buffer only while the W
  // burst queue has room for it and for every AW already held, so AWVALID, once high, never
  // waits for W and the queue never overflows.
  assign aw_room    = (32'(wq_count) + 32'(aw_held_q)) < WqDepth;
  assign aw_push    = gnt_valid && aw_in_ready && aw_room;
  assign wr_ready_o = (aw_in_ready && aw_room) ? gnt : '0;

  always_comb begin : aw_held_next
    aw_held_d = aw_held_q;
    if (aw_push && !aw_hs) begin
      aw_held_d = aw_held_q + 1'b1;
    end else if (aw_hs && !aw_push) begin
      aw_held_d = aw_held_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : aw_held_reg
    if (!rst_ni) begin
      aw_held_q <= '0;
    end else begin
      aw_held_q <= aw_held_d;
    end
  end

  always_comb begin : aw_gnt_mux
    gnt_wr = wr_i[0];
    for (int b = 1; b < Bpm; b++) begin
      if (gnt[b]) begin
        gnt_wr = wr_i[b];
      end
    end
  end

  always_comb begin : aw_build
    aw_in.bank = AXL_BANK_IDX_W'(gnt_idx);
    aw_in.wb   = gnt_wr.wb;
    aw_in.la   = gnt_wr.la;
    aw_in.part = gnt_wr.part;
  end

  axl_skid #(
    .T(aw_entry_t)
  ) u_aw_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (gnt_valid && aw_room),
    .in_ready_o (aw_in_ready),
    .in_data_i  (aw_in),
    .out_valid_o(m_awvalid_o),
    .out_ready_i(m_awready_i),
    .out_data_o (aw_head)
  );

  assign aw_hs       = m_awvalid_o && m_awready_i;
  assign m_awid_o    = {aw_head.bank, aw_head.wb};
  assign m_awaddr_o  = {aw_head.la, AXL_OFFSET_W'(0)};
  assign m_awlen_o   = LineLen;
  assign m_awsize_o  = BeatSize;
  assign m_awburst_o = AXL_BURST_INCR;
  assign m_awlock_o  = 1'b0;
  assign m_awcache_o = MemCache;
  assign m_awprot_o  = '0;
  assign m_awqos_o   = '0;
  assign m_awuser_o  = aw_head.part;

  // ---------------------------------------------------------------------------------------------
  // W: bursts in AW order; beats read from the eviction buffer into the W skid buffer
  // ---------------------------------------------------------------------------------------------
  w_burst_t                  wq_in;
  logic [AXL_BEAT_IDX_W-1:0] beat_q;
  logic [AXL_BEAT_IDX_W-1:0] beat_d;
  logic                      wout_ready;  // the W skid buffer takes a beat (registered)
  logic                      wout_push;
  w_beat_t                   wout_in;
  w_beat_t                   wout_head;

  assign wq_in.bank = aw_head.bank;
  assign wq_in.wb   = aw_head.wb;

  axl_fifo #(
    .T    (w_burst_t),
    .Depth(WqDepth)
  ) u_w_burst_q (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (aw_hs),
    .data_i (wq_in),
    .full_o (wq_full),
    .pop_i  (wq_pop),
    .data_o (wq_head),
    .empty_o(wq_empty),
    .count_o(wq_count)
  );

  assign wout_push = !wq_empty && wout_ready;
  assign wq_pop    = wout_push && (beat_q == LastBeat);

  always_comb begin : beat_next
    beat_d = beat_q;
    if (wout_push) begin
      beat_d = (beat_q == LastBeat) ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : beat_reg
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= beat_d;
    end
  end

  // Every bank's read port gets the head burst's index; only the head's bank is used. Reading
  // the last beat into the W skid buffer releases the entry's data slot in that bank.
  always_comb begin : wb_rd_drive
    for (int b = 0; b < Bpm; b++) begin
      wb_rd_idx_o[b]  = wq_empty ? '0 : wq_head.wb;
      wb_rd_beat_o[b] = beat_q;
      wb_rd_last_o[b] = wout_push && (beat_q == LastBeat) && (wq_head.bank == AXL_BANK_IDX_W'(b));
    end
  end

  always_comb begin : w_beat_mux
    wout_in.data   = wb_rd_data_i[0];
    wout_in.strb   = wb_rd_strb_i[0];
    wout_in.poison = wb_rd_poison_i[0];
    for (int b = 1; b < Bpm; b++) begin
      if (wq_head.bank == AXL_BANK_IDX_W'(b)) begin
        wout_in.data   = wb_rd_data_i[b];
        wout_in.strb   = wb_rd_strb_i[b];
        wout_in.poison = wb_rd_poison_i[b];
      end
    end
    wout_in.last = (beat_q == LastBeat);
  end

  axl_skid #(
    .T(w_beat_t)
  ) u_w_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (!wq_empty),
    .in_ready_o (wout_ready),
    .in_data_i  (wout_in),
    .out_valid_o(m_wvalid_o),
    .out_ready_i(m_wready_i),
    .out_data_o (wout_head)
  );

  assign m_wdata_o  = wout_head.data;
  assign m_wstrb_o  = wout_head.strb;
  // WLAST comes straight from the skid buffer's output register (registered outputs); that
  // register is datapath and not reset, so WLAST is defined only while WVALID is high, as AXI
  // reads it.
  assign m_wlast_o  = wout_head.last;
  assign m_wuser_o  = wout_head.poison;

  // ---------------------------------------------------------------------------------------------
  // B: always accepted (the eviction entry waits for it), registered, steered by BID
  // ---------------------------------------------------------------------------------------------
  logic                      b_valid_q;
  logic [AXL_BANK_IDX_W-1:0] b_bank_q;
  axl_wb_resp_t              b_resp_q;
  logic                      bready_q;   // low in reset, then high for good
  logic                      b_hs;

  assign m_bready_o = bready_q;
  assign b_hs       = m_bvalid_i && bready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : b_ctrl_reg
    if (!rst_ni) begin
      bready_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= b_hs;
    end
  end

  always_ff @(posedge clk_i) begin : b_data_reg
    if (b_hs) begin
      b_bank_q      <= m_bid_i[BankLo +: AXL_BANK_IDX_W];
      b_resp_q.wb   <= m_bid_i[WbLo +: AXL_WB_TRK_IDX_W];
      b_resp_q.resp <= axl_resp_e'(m_bresp_i);
    end
  end

  always_comb begin : b_steer
    for (int b = 0; b < Bpm; b++) begin
      wb_resp_valid_o[b] = b_valid_q && (b_bank_q == AXL_BANK_IDX_W'(b));
      wb_resp_o[b]       = b_resp_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_ready_onehot, wr_ready_o, clk_i, rst_ni)
  `AXL_ASSERT(a_ready_valid, (wr_ready_o & ~wr_valid_i) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_bid_bank, b_hs |-> (m_bid_i[BankLo+:AXL_BANK_IDX_W] < AXL_BANK_IDX_W'(Bpm)), clk_i,
              rst_ni)
  `AXL_ASSERT(a_aw_stable, m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(m_awid_o)
                           && $stable(m_awaddr_o) && $stable(m_awuser_o), clk_i, rst_ni)
  `AXL_ASSERT(a_w_stable, m_wvalid_o && !m_wready_i |=> $stable(m_wdata_o) && $stable(m_wstrb_o)
                          && $stable(m_wlast_o) && $stable(m_wuser_o) && m_wvalid_o, clk_i, rst_ni)
  // The banks hold a write-back request and its payload until it is taken.
  for (genvar b = 0; b < Bpm; b++) begin : g_chk_wr_hold
    `AXL_ASSERT(a_wr_hold, wr_valid_i[b] && !wr_ready_o[b] |=> wr_valid_i[b] && $stable(wr_i[b]),
                clk_i, rst_ni)
  end
  `AXL_ASSERT(a_wq_room, aw_hs |-> !wq_full, clk_i, rst_ni)
  // a request that is not boosted is granted only while no boosted one requests
  `AXL_ASSERT(a_aw_class, gnt_valid |-> ((gnt & wr_req) != '0), clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_aw_gnt_onehot, gnt, clk_i, rst_ni)
  `AXL_ASSERT(a_aw_held, 32'(aw_held_q) <= AwDepth, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {wr_valid_i, m_awready_i, m_wready_i, m_bvalid_i}, clk_i, rst_ni)
`endif

endmodule
