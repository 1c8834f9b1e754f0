// -----------------------------------------------------------------------------------------------
// axl_bank_tb_harness -- common part of the bank unit testbenches, included in their module.
// Function : preset selection, clock and reset, the bank instance with its signals, the memory
//            contents and line model (a line never written reads as its initial pattern), the
//            bank index hash of the specification, and a behavioural memory: refills answered
//            one beat a cycle in WRAP order from the critical beat, write-back data read beat by
//            beat through the bank's combinational port, then B.
// Latency  : refill after mem_fill_delay() cycles, B mem_b_delay() cycles after the last
//            write-back beat; both functions are defined by the including testbench.
// Handshake: the testbench drives rdata_ready, wack_ready, mem_rd_ready, mem_wr_ready (low while
//            a write-back is being read), pf_req_valid and pf_req, mnt_valid and mnt_op
//            (harness_init sets them idle). Credits count req_credit. The harness plays the
//            crossbar's landing slot role: a write or atomic goes to the bank with a free slot
//            (land_ok) and its line on the write-data link in the command's cycle.
// Checks   : a poisoned write-back beat is an error (errors, poisoned_wb).
// No include guard: each testbench module includes it once.
// -----------------------------------------------------------------------------------------------

`ifdef AXL_CONTROLLER
parameter string Preset = "controller";
`elsif AXL_MIDPOINT
parameter string Preset = "midpoint";
`else
parameter string Preset = "gateway";
`endif
localparam axl_cfg_t Cfg = axl_preset(Preset);
localparam int unsigned BankIdx = (Cfg.num_banks > 1) ? 1 : 0;
localparam int unsigned BankBits = axl_bank_bits(Cfg);
localparam int unsigned SetBits = axl_set_bits(Cfg);
localparam int unsigned MW = Cfg.mem_data_w;
localparam int unsigned Beats = AXL_LINE_W / MW;

logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = ~clk;

axl_reg_cfg_t cfg;
logic init_done;
logic valid_any;
logic req_valid;
axl_req_t req;
axl_wline_t req_wline;
logic req_credit;
// Landing slots: the harness's copy of the crossbar's free mask
logic [AXL_LAND_SLOTS-1:0] land_free_mask;
logic [AXL_LAND_IDX_W-1:0] land_pick;
logic land_free;
logic [AXL_LAND_IDX_W-1:0] land_free_idx;
axl_req_t req_to_bank;

always_comb begin
  land_pick = '0;
  for (int s = AXL_LAND_SLOTS - 1; s >= 0; s--)
  if (land_free_mask[s]) land_pick = s[AXL_LAND_IDX_W-1:0];
  req_to_bank = req;
  if (axl_op_has_line(req.op)) req_to_bank.land = land_pick;
end

// A request may be sent when it needs no line or a landing slot is free.
function automatic bit land_ok(axl_req_op_e op);
  return !axl_op_has_line(op) || (land_free_mask != '0);
endfunction

logic rdata_valid;
logic rdata_ready;
axl_rdata_t rdata;
logic wack_valid;
logic wack_ready;
axl_wack_t wack;
logic mem_rd_valid;
logic mem_rd_ready;
axl_mem_rd_t mem_rd;
logic fill_valid;
axl_fill_hdr_t fill_hdr;
logic [MW-1:0] fill_data;
logic mem_wr_valid;
logic mem_wr_ready;
axl_mem_wr_t mem_wr;
logic [AXL_WB_TRK_IDX_W-1:0] wb_rd_idx;
logic wb_rd_last;
logic [AXL_BEAT_IDX_W-1:0] wb_rd_beat;
logic [MW-1:0] wb_rd_data;
logic [MW/8-1:0] wb_rd_strb;
logic wb_rd_poison;
logic wb_resp_valid;
axl_wb_resp_t wb_resp;
logic pf_req_valid;
logic pf_req_ready;
axl_pf_req_t pf_req;
logic pf_evt_valid;
logic pf_pause;
axl_pf_evt_t pf_evt;
logic mnt_valid;
axl_mnt_op_t mnt_op;
logic mnt_ready;
logic mnt_done;
logic [AXL_MAX_WB_TRK-1:0] wb_trk_valid;
logic [AXL_MAX_WB_TRK-1:0] wb_trk_free;
logic scrub_ready;
logic [AXL_ERR_SRCS-1:0] err_valid;  // one event link per source
axl_err_evt_t [AXL_ERR_SRCS-1:0] err;
logic evt_hit;
logic evt_miss;
logic evt_evict;
logic inj_tag_done;
logic inj_data_done;

// Bandwidth regulation state: regulation off (the state after reset), or with +bw_rand a
// random state that changes every few dozen cycles (holds, demotions, boosts, MSHR quotas of
// 1 to the MSHR count, window starts), so that held and quota-limited misses park and wake
// beside the traffic; the checks of the test stand unchanged (nothing lost, nothing hangs).
// The random state starts 300 cycles after reset, after the tests' unloaded latency probes.
axl_bw_state_t bw_state;
bit bw_rand;
int unsigned bw_cycles;
initial bw_rand = $test$plusargs("bw_rand");

always @(posedge clk) begin
  bw_cycles <= rst_n ? bw_cycles + 1 : 0;
  if (!rst_n || !bw_rand || (bw_cycles < 300)) begin
    bw_state <= axl_bw_pkg::axl_bw_state_off(Cfg.num_mshr);
  end else begin
    bw_state.win_start <= ($urandom_range(199) == 0);
    if ($urandom_range(47) == 0) begin
      automatic logic [AXL_MAX_PARTS-1:0] over = AXL_MAX_PARTS'($urandom);
      automatic logic [AXL_MAX_PARTS-1:0] hard = AXL_MAX_PARTS'($urandom);
      bw_state.hold   <= over & hard;
      bw_state.demote <= over & ~hard;
      bw_state.boost  <= ~over & AXL_MAX_PARTS'($urandom);
      for (int p = 0; p < AXL_MAX_PARTS; p++) begin
        bw_state.mshr_quota[p] <= (AXL_MSHR_IDX_W + 1)'($urandom_range(Cfg.num_mshr, 1));
      end
    end
  end
end

axl_bank #(
  .Cfg(Cfg),
  .BankIdx(BankIdx)
) dut (
  .clk_i(clk),
  .rst_ni(rst_n),
  .cfg_i(cfg),
  .init_done_o(init_done),
  .valid_any_o(valid_any),
  .req_valid_i(req_valid),
  .req_i(req_to_bank),
  .req_credit_o(req_credit),
  .wdata_valid_i(req_valid && axl_op_has_line(req.op)),
  .wdata_land_i(land_pick),
  .wdata_i(req_wline),
  .land_free_o(land_free),
  .land_free_idx_o(land_free_idx),
  .rdata_valid_o(rdata_valid),
  .rdata_o(rdata),
  .rdata_ready_i(rdata_ready),
  .wack_valid_o(wack_valid),
  .wack_o(wack),
  .wack_ready_i(wack_ready),
  .mem_rd_valid_o(mem_rd_valid),
  .mem_rd_o(mem_rd),
  .mem_rd_ready_i(mem_rd_ready),
  .fill_valid_i(fill_valid),
  .fill_hdr_i(fill_hdr),
  .fill_data_i(fill_data),
  .mem_wr_valid_o(mem_wr_valid),
  .mem_wr_o(mem_wr),
  .mem_wr_ready_i(mem_wr_ready),
  .wb_rd_idx_i(wb_rd_idx),
  .wb_rd_beat_i(wb_rd_beat),
  .wb_rd_last_i(wb_rd_last),
  .wb_rd_data_o(wb_rd_data),
  .wb_rd_strb_o(wb_rd_strb),
  .wb_rd_poison_o(wb_rd_poison),
  .wb_resp_valid_i(wb_resp_valid),
  .wb_resp_i(wb_resp),
  .pf_req_valid_i(pf_req_valid),
  .pf_req_i(pf_req),
  .pf_req_ready_o(pf_req_ready),
  .pf_evt_valid_o(pf_evt_valid),
  .pf_evt_o(pf_evt),
  .pf_pause_o(pf_pause),
  .mnt_valid_i(mnt_valid),
  .mnt_op_i(mnt_op),
  .mnt_ready_o(mnt_ready),
  .mnt_done_o(mnt_done),
  .wb_trk_valid_o(wb_trk_valid),
  .wb_trk_free_o(wb_trk_free),
  .scrub_valid_i(1'b0),
  .scrub_i('0),
  .scrub_ready_o(scrub_ready),
  .err_valid_o(err_valid),
  .err_o(err),
  .evt_hit_o(evt_hit),
  .evt_miss_o(evt_miss),
  .evt_evict_o(evt_evict),
  .inj_tag_done_o(inj_tag_done),
  .inj_data_done_o(inj_data_done),
  // bandwidth regulation: off, or random with +bw_rand (charges and stops unused here)
  .bw_charge_o(),
  .bw_state_i(bw_state),
  .bw_stop_o()
);

// ---------------------------------------------------------------------------------------------
// Reference: memory contents and the line model (state after every issued write)
// ---------------------------------------------------------------------------------------------
logic [AXL_LINE_W-1:0] mem   [logic [AXL_LA_W-1:0]];
logic [AXL_LINE_W-1:0] model [logic [AXL_LA_W-1:0]];
int errors = 0;

// Landing slot mask: taken by a sent line, given back by the bank
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    land_free_mask <= '1;
  end else begin
    logic [AXL_LAND_SLOTS-1:0] m;
    m = land_free_mask;
    if (req_valid && axl_op_has_line(req.op)) begin
      if (!m[land_pick]) begin
        $display("ERROR: harness sent a line without a landing slot");
        errors++;
      end
      m[land_pick] = 1'b0;
    end
    if (land_free) begin
      if (m[land_free_idx]) begin
        $display("ERROR: bank freed a landing slot it did not hold");
        errors++;
      end
      m[land_free_idx] = 1'b1;
    end
    land_free_mask <= m;
  end
end
longint cyc = 0;
int credits;

function automatic logic [AXL_LINE_W-1:0] init_line(logic [AXL_LA_W-1:0] la);
  logic [AXL_LINE_W-1:0] l;
  for (int w = 0; w < 16; w++) l[32*w+:32] = 32'h9E37_79B9 * (la[31:0] + 32'(w)) ^ 32'(w);
  return l;
endfunction

function automatic logic [AXL_LINE_W-1:0] mem_get(logic [AXL_LA_W-1:0] la);
  if (!mem.exists(la)) mem[la] = init_line(la);
  return mem[la];
endfunction

// A line enters the model when first read or written, with the memory's contents: the model
// is updated at issue, so memory only differs from init_line for lines the model holds.
function automatic logic [AXL_LINE_W-1:0] model_get(logic [AXL_LA_W-1:0] la);
  if (!model.exists(la)) model[la] = mem_get(la);
  return model[la];
endfunction

// bank hash of the specification: h[i] = parity(mask[i] & LA[b+31:b]), bank = LA[b-1:0] ^ h
function automatic logic [AXL_LA_W-1:0] make_la(int unsigned set, int unsigned tag);
  logic [AXL_LA_W-1:0] la;
  logic [31:0] above;
  la = (AXL_LA_W'(tag) << (BankBits + SetBits)) | (AXL_LA_W'(set) << BankBits);
  above = 32'(la >> BankBits);
  for (int i = 0; i < int'(BankBits); i++) begin
    la[i] = BankIdx[i] ^ (^(cfg.hash_mask[i] & above));
  end
  return la;
endfunction

// Reset values of the configuration with every way in every partition, idle request inputs.
function automatic void harness_init(int unsigned pf_mshr_reserve);
  cfg = '0;
  cfg.hash_mask[0] = AXL_HASH_MASK0_RST;
  cfg.hash_mask[1] = AXL_HASH_MASK1_RST;
  for (int i = 0; i < 8; i++) cfg.part_way_mask[i] = '1;
  cfg.pf_mshr_reserve = (AXL_MSHR_IDX_W + 1)'(pf_mshr_reserve);
  req_valid = 1'b0;
  req = '0;
  req_wline = '0;
  mnt_valid = 1'b0;
  mnt_op = '0;
  credits = AXL_BANK_IQ_DEPTH;
endfunction

// Reset for five edges, then wait for the bank's initialization walk.
task automatic harness_reset();
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  wait (init_done);
endtask

always @(posedge clk) if (rst_n && req_credit) credits++;

// ---------------------------------------------------------------------------------------------
// Memory: refills one beat a cycle from the oldest due job; write-backs read and answered
// ---------------------------------------------------------------------------------------------
typedef struct {
  longint t;
  axl_mem_rd_t r;
  logic [AXL_LINE_W-1:0] line;
} fill_job_t;
fill_job_t fills[$];
int fill_beat = 0;
typedef struct {
  longint t;
  logic [AXL_WB_TRK_IDX_W-1:0] wb;
} b_job_t;
b_job_t bq[$];
int wb_beat = -1;
bit wb_gap = 1'b0;  // the cycle after the handshake: the manager reads the first beat after it
axl_mem_wr_t wb_cur;
int poisoned_wb = 0;

assign wb_rd_idx  = wb_cur.wb;
assign wb_rd_beat = AXL_BEAT_IDX_W'((wb_beat < 0) ? 0 : wb_beat);
// the last beat is read at the next edge: its data slot is released
assign wb_rd_last = (wb_beat == Beats - 1);

always @(posedge clk) begin
  fill_valid    <= 1'b0;
  wb_resp_valid <= 1'b0;
  if (rst_n) begin
    cyc++;
    // refill request accepted
    if (mem_rd_valid && mem_rd_ready) begin
      fill_job_t j;
      j.t = cyc + longint'(mem_fill_delay());
      j.r = mem_rd;
      j.line = mem_get(mem_rd.la);
      fills.push_back(j);
    end
    // one fill beat a cycle from the oldest ready job
    if (fills.size() > 0 && fills[0].t <= cyc) begin
      int b;
      b = (int'(fills[0].r.crit_beat) + fill_beat) % Beats;
      fill_valid         <= 1'b1;
      fill_hdr.mshr      <= fills[0].r.mshr;
      fill_hdr.resp      <= AXL_RESP_OKAY;
      fill_hdr.last      <= (fill_beat == Beats - 1);
      fill_data          <= fills[0].line[MW*b +: MW];
      fill_beat++;
      if (fill_beat == Beats) begin
        fill_beat = 0;
        void'(fills.pop_front());
      end
    end
    // write-back data beats, read through the combinational port; as the memory-side manager,
    // the first beat no earlier than two cycles after the handshake
    if (wb_gap) begin
      wb_gap = 1'b0;
    end else if (wb_beat >= 0) begin
      logic [AXL_LINE_W-1:0] l;
      l = mem_get(wb_cur.la);
      for (int i = 0; i < int'(MW / 8); i++) begin
        if (wb_rd_strb[i]) l[MW*wb_beat+8*i+:8] = wb_rd_data[8*i+:8];
      end
      if (wb_rd_poison) begin
        $display("ERROR %0d: poisoned write-back", cyc);
        errors++;
        poisoned_wb++;
      end
      mem[wb_cur.la] = l;
      wb_beat++;
      if (wb_beat == Beats) begin
        b_job_t bj;
        bj.t = cyc + longint'(mem_b_delay());
        bj.wb = wb_cur.wb;
        bq.push_back(bj);
        wb_beat = -1;
      end
    end else if (mem_wr_valid && mem_wr_ready) begin
      wb_cur  = mem_wr;
      wb_beat = 0;
      wb_gap  = 1'b1;
    end
    if (bq.size() > 0 && bq[0].t <= cyc) begin
      wb_resp_valid <= 1'b1;
      wb_resp.wb    <= bq[0].wb;
      wb_resp.resp  <= AXL_RESP_OKAY;
      void'(bq.pop_front());
    end
  end
end
