// -----------------------------------------------------------------------------------------------
// axl_mem_rd_path -- read side of a memory-side manager port: refills (AR) and fill beats (R).
// Function : round-robin among the refill requests of the banks of this port, boosted ones
//            first, demoted ones last but under aging (axl_bw_prio); each grant is written
//            into a two-entry skid buffer whose output register drives the AXI4 AR channel:
//            ARID = {bank within the port, MSHR}, a WRAP burst from the critical beat (INCR from
//            beat 0), ARLEN = beats a line - 1, ARSIZE = log2(bytes a beat), ARUSER =
//            partition. R is always accepted; each beat is registered and steered by RID[5:4] to
//            its bank with the MSHR (RID[3:0]), the response code and RLAST.
// Latency  : AR valid the cycle after the grant; a fill beat reaches its bank one cycle after
//            the R handshake. One AR a cycle, one R beat a cycle.
// Handshake: rd valid/ready (ready = grant and skid buffer ready, from registers and valids
//            only); AXI4 AR valid and payload from the skid buffer's output register; RREADY
//            from a register, high from the first cycle after reset; fill always accepted by
//            the MSHR file.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_mem_rd_path
  import axl_pkg::*;
  import axl_bw_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic clk_i,
  input  logic rst_ni,
  // refill requests and fill beats of the banks of this port
  input  logic          [axl_banks_per_mport(Cfg)-1:0]                     rd_valid_i,
  input  axl_mem_rd_t   [axl_banks_per_mport(Cfg)-1:0]                     rd_i,
  output logic          [axl_banks_per_mport(Cfg)-1:0]                     rd_ready_o,
  output logic          [axl_banks_per_mport(Cfg)-1:0]                     fill_valid_o,
  output axl_fill_hdr_t [axl_banks_per_mport(Cfg)-1:0]                     fill_hdr_o,
  output logic          [axl_banks_per_mport(Cfg)-1:0][Cfg.mem_data_w-1:0] fill_data_o,
  // regulation state: priority class of each request's partition
  input  axl_bw_state_t                                                    bw_state_i,
  // AXI4 AR channel
  output logic                      m_arvalid_o,
  input  logic                      m_arready_i,
  output logic [AXL_MEM_ID_W-1:0]   m_arid_o,
  output logic [AXL_PA_W-1:0]       m_araddr_o,
  output logic [AXL_LEN_W-1:0]      m_arlen_o,
  output logic [AXL_SIZE_W-1:0]     m_arsize_o,
  output logic [AXL_BURST_W-1:0]    m_arburst_o,
  output logic                      m_arlock_o,
  output logic [AXL_CACHE_W-1:0]    m_arcache_o,
  output logic [AXL_PROT_W-1:0]     m_arprot_o,
  output logic [AXL_QOS_W-1:0]      m_arqos_o,
  output logic [AXL_MEM_USER_W-1:0] m_aruser_o,
  // AXI4 R channel
  input  logic                      m_rvalid_i,
  output logic                      m_rready_o,
  input  logic [AXL_MEM_ID_W-1:0]   m_rid_i,
  input  logic [Cfg.mem_data_w-1:0] m_rdata_i,
  input  logic [AXL_RESP_W-1:0]     m_rresp_i,
  input  logic                      m_rlast_i
);

  localparam int unsigned Bpm = axl_banks_per_mport(Cfg);
  localparam int unsigned BankW = axl_w(Bpm);
  localparam int unsigned Beats = axl_mem_beats(Cfg);
  localparam int unsigned BeatW = axl_w(Beats);
  localparam int unsigned BeatOffW = $clog2(Cfg.mem_data_w / 8);  // byte offset in a beat
  localparam int unsigned MshrLo = 0;
  localparam int unsigned BankLo = AXL_MSHR_IDX_W;  // ID = {bank, mshr}
  localparam logic [AXL_LEN_W-1:0] LineLen = AXL_LEN_W'(Beats - 1);
  localparam logic [AXL_SIZE_W-1:0] BeatSize = AXL_SIZE_W'(BeatOffW);
  localparam logic [AXL_CACHE_W-1:0] MemCache = 4'b0011;  // normal, bufferable

  `AXL_ELAB_CHECK(g_chk_bpm, (Bpm >= 1) && (Bpm <= AXL_MAX_BANKS),
                  "axl_mem_rd_path: 1 to 4 banks a manager port")
  `AXL_ELAB_CHECK(g_chk_id, AXL_MEM_ID_W == AXL_BANK_IDX_W + AXL_MSHR_IDX_W,
                  "axl_mem_rd_path: ID must be {bank, MSHR}")
  `AXL_ELAB_CHECK(g_chk_beatw, BeatW + BeatOffW == AXL_OFFSET_W,
                  "axl_mem_rd_path: beat index and offset must fill the line offset")

  typedef struct packed {
    logic [AXL_MEM_ID_W-1:0]   id;
    logic [AXL_PA_W-1:0]       addr;
    axl_burst_e                burst;
    logic [AXL_MEM_USER_W-1:0] user;
  } ar_entry_t;

  // ---------------------------------------------------------------------------------------------
  // AR: round-robin among banks into the AR queue
  // ---------------------------------------------------------------------------------------------
  logic [Bpm-1:0]  gnt;
  logic [BankW-1:0] gnt_idx;
  logic            gnt_valid;
  logic [Bpm-1:0]  arb_old;
  logic            ar_in_ready;  // the skid buffer takes a grant (registered)
  logic            ar_take;      // a grant enters the skid buffer
  ar_entry_t       ar_out;
  axl_mem_rd_t     gnt_rd;
  ar_entry_t       ar_in;

  // Regulation priority: the boosted requests if any, else all; normal (not demoted) ones
  logic [Bpm-1:0]                 rd_req;
  logic [Bpm-1:0]                 rd_normal;
  logic [Bpm-1:0][AXL_PART_W-1:0] rd_part;

  always_comb begin : rd_parts
    for (int b = 0; b < Bpm; b++) begin
      rd_part[b] = rd_i[b].part;
    end
  end

  // Holds, quotas and the window start act in the banks, not here.
  logic unused_bw_state;
  assign unused_bw_state = ^{bw_state_i.hold, bw_state_i.mshr_quota, bw_state_i.win_start};

  axl_bw_prio #(
    .N(Bpm)
  ) u_ar_prio (
    .req_i   (rd_valid_i),
    .part_i  (rd_part),
    .boost_i (bw_state_i.boost),
    .demote_i(bw_state_i.demote),
    .req_o   (rd_req),
    .normal_o(rd_normal)
  );

  // Round-robin (every weight 1) with the class as the priority key: normal requests before
  // demoted ones, and a request that has waited more than AXL_BW_ISSUE_AGE cycles first, so a
  // demoted one is never starved. With regulation off every key is equal: plain round-robin.
  axl_wrr_arb #(
    .N   (Bpm),
    .QosW(1)
  ) u_ar_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (rd_req),
    .pend_i       (rd_req),
    .qos_i        (rd_normal),
    .weight_i     ({Bpm{AXL_QOS_WEIGHT_W'(1)}}),
    .aging_limit_i(AXL_AGING_W'(AXL_BW_ISSUE_AGE)),
    .advance_i    (ar_take),
    .gnt_o        (gnt),
    .gnt_idx_o    (gnt_idx),
    .valid_o      (gnt_valid),
    .old_o        (arb_old)
  );

  // Every waiting request competes; the ages themselves are the arbiter's concern only.
  logic unused_arb_old;
  assign unused_arb_old = ^arb_old;

  assign ar_take    = gnt_valid && ar_in_ready;
  assign rd_ready_o = ar_in_ready ? gnt : '0;

  always_comb begin : ar_gnt_mux
    gnt_rd = rd_i[0];
    for (int b = 1; b < Bpm; b++) begin
      if (gnt[b]) begin
        gnt_rd = rd_i[b];
      end
    end
  end

  // WRAP from the critical beat; a refill from beat 0 is an INCR burst of the whole line.
  always_comb begin : ar_build
    ar_in.id    = {AXL_BANK_IDX_W'(gnt_idx), gnt_rd.mshr};
    ar_in.addr  = {gnt_rd.la, gnt_rd.crit_beat[BeatW-1:0], BeatOffW'(0)};
    ar_in.burst = (gnt_rd.crit_beat[BeatW-1:0] == '0) ? AXL_BURST_INCR : AXL_BURST_WRAP;
    ar_in.user  = gnt_rd.part;
  end

  // AR valid and payload come from the skid buffer's output register and stay until taken.
  axl_skid #(
    .T(ar_entry_t)
  ) u_ar_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (gnt_valid),
    .in_ready_o (ar_in_ready),
    .in_data_i  (ar_in),
    .out_valid_o(m_arvalid_o),
    .out_ready_i(m_arready_i),
    .out_data_o (ar_out)
  );

  assign m_arid_o    = ar_out.id;
  assign m_araddr_o  = ar_out.addr;
  assign m_arlen_o   = LineLen;
  assign m_arsize_o  = BeatSize;
  assign m_arburst_o = ar_out.burst;
  assign m_arlock_o  = 1'b0;
  assign m_arcache_o = MemCache;
  assign m_arprot_o  = '0;
  assign m_arqos_o   = '0;
  assign m_aruser_o  = ar_out.user;

  // ---------------------------------------------------------------------------------------------
  // R: always accepted (every MSHR with a refill out has its line buffer), one register stage,
  // steered by the bank field of RID
  // ---------------------------------------------------------------------------------------------
  logic                      r_valid_q;
  logic [AXL_BANK_IDX_W-1:0] r_bank_q;
  axl_fill_hdr_t             r_hdr_q;
  logic [Cfg.mem_data_w-1:0] r_data_q;
  logic                      rready_q;   // low in reset, then high for good
  logic                      r_hs;

  assign m_rready_o = rready_q;
  assign r_hs       = m_rvalid_i && rready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : r_ctrl_reg
    if (!rst_ni) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= r_hs;
    end
  end

  always_ff @(posedge clk_i) begin : r_data_reg
    if (r_hs) begin
      r_bank_q      <= m_rid_i[BankLo +: AXL_BANK_IDX_W];
      r_hdr_q.mshr  <= m_rid_i[MshrLo +: AXL_MSHR_IDX_W];
      r_hdr_q.resp  <= axl_resp_e'(m_rresp_i);
      r_hdr_q.last  <= m_rlast_i;
      r_data_q      <= m_rdata_i;
    end
  end

  always_comb begin : fill_steer
    for (int b = 0; b < Bpm; b++) begin
      fill_valid_o[b] = r_valid_q && (r_bank_q == AXL_BANK_IDX_W'(b));
      fill_hdr_o[b]   = r_hdr_q;
      fill_data_o[b]  = r_data_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_ready_onehot, rd_ready_o, clk_i, rst_ni)
  // a request that is not boosted is granted only while no boosted one requests
  `AXL_ASSERT(a_ar_class, gnt_valid |-> ((gnt & rd_req) != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_ready_valid, (rd_ready_o & ~rd_valid_i) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_rid_bank, r_hs |-> (m_rid_i[BankLo+:AXL_BANK_IDX_W] < AXL_BANK_IDX_W'(Bpm)), clk_i,
              rst_ni)
  `AXL_ASSERT(a_ar_stable, m_arvalid_o && !m_arready_i |=> m_arvalid_o && $stable(m_arid_o)
                           && $stable(m_araddr_o) && $stable(m_arburst_o) && $stable(m_aruser_o),
              clk_i, rst_ni)
  // The banks hold a refill request and its payload until it is taken.
  for (genvar b = 0; b < Bpm; b++) begin : g_chk_rd_hold
    `AXL_ASSERT(a_rd_hold, rd_valid_i[b] && !rd_ready_o[b] |=> rd_valid_i[b] && $stable(rd_i[b]),
                clk_i, rst_ni)
  end
  `AXL_ASSERT_KNOWN(a_ctrl_known, {rd_valid_i, m_arready_i, m_rvalid_i}, clk_i, rst_ni)
`endif

endmodule
