// -----------------------------------------------------------------------------------------------
// axl_port_rd -- read address side of the port front end.
// Function : queues AR bursts (and the read jobs of atomics from the write side) as read jobs,
//            marks FIXED bursts and the exclusive shape at the queue input, and walks the head
//            job one line item per cycle: line address, bank (hash, or direct in the scratchpad
//            window), partition, hint, allocate, QoS, critical offset, exclusive slot, and the
//            beat layout of the item for the reorder buffer. Items of a FIXED burst or an
//            illegal atomic (SLVERR, walked as INCR beats of the bus width) and items outside the
//            scratchpad window of the aperture (DECERR; a burst never crosses the 4 KiB-aligned
//            window edge) carry an error code and are never sent to a bank. The item of a
//            performed atomic (one beat at its operand) takes a slot without a request: its
//            line request leaves from the write side with that slot.
// Latency  : the AR handshake writes the job queue; the first item is valid in the next cycle,
//            combinational from the queue head, so its line request can be sent in that cycle.
// Handshake: AR valid/ready, ready low until init_done_i and while an atomic job waits (atomic
//            jobs have priority into the queue). item_take_i consumes the current item.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_port_rd
  import axl_pkg::*;
#(
  parameter axl_cfg_t    Cfg     = AXL_CFG_GATEWAY,
  parameter int unsigned PortIdx = 0
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // AXI4 read address channel
  input  logic                        s_arvalid_i,
  output logic                        s_arready_o,
  input  axl_ax_t                     s_ar_i,
  // read jobs of atomics, from the write side
  input  logic                        atom_valid_i,
  input  logic [AXL_ID_W-1:0]         atom_id_i,
  input  logic [AXL_LEN_W-1:0]        atom_len_i,     // R beats minus one
  input  axl_resp_e                   atom_err_i,     // OKAY: data from the bank
  input  logic [AXL_OFFSET_W-1:0]     atom_off_i,     // first byte of the operand
  output logic                        atom_pop_o,
  // configuration and status
  input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
  input  logic [AXL_BANK_DROP_W-1:0]                     bank_drop_i,  // bank bits not in use
  input  logic [AXL_PA_W-1:0]         sp_base_i,
  input  logic [AXL_WAY_CNT_W-1:0]    sp_ways_i,
  input  logic                        init_done_i,
  // current line item
  output logic                        item_valid_o,
  output axl_resp_e                   item_err_o,     // OKAY: perform; else answer with it
  output logic [AXL_BANK_IDX_W-1:0]   item_bank_o,
  output axl_req_t                    item_req_o,
  output logic [AXL_ID_W-1:0]         item_id_o,
  output logic [AXL_OFFSET_W-1:0]     item_off_o,     // byte offset of the first beat
  output logic [AXL_SIZE_W-1:0]       item_size_o,
  output logic [AXL_OFFSET_W-1:0]     item_wmask_o,   // wrap mask of beat offsets
  output logic [AXL_OFFSET_W:0]       item_nbeats_o,  // beats in this line, 1 to 64
  output logic                        item_last_o,    // last item of the burst (RLAST)
  output logic                        item_atom_o,    // an atomic's R: slot, no request
  output logic                        item_excl_o,    // exclusive read (needs a reservation)
  output logic [AXL_LEN_W-1:0]        item_len_o,     // AxLEN of the burst
  input  logic [AXL_ROB_IDX_W-1:0]    item_slot_i,    // reorder buffer slot it will take
  input  logic [AXL_EXCL_IDX_W-1:0]   item_excl_slot_i, // reservation slot it will take
  input  logic                        item_take_i,
  // later lines of the burst being walked that are scratchpad lines, by way (registered)
  output logic [AXL_MAX_WAYS-1:0]     sp_pend_ways_o
);

  localparam int unsigned BusSize = $clog2(Cfg.port_data_w / 8);  // AxSIZE of a full beat
  localparam int unsigned JobDepth = 2;

  `AXL_ELAB_CHECK(g_chk_port, PortIdx < Cfg.num_ports, "axl_port_rd: PortIdx out of range")

  typedef struct packed {
    axl_ax_t               ax;
    axl_resp_e             err;        // OKAY: perform (unless outside the window); else answer
    logic                  atom;       // an atomic's R: err is final, no request
    logic                  excl;       // exclusive within the AXI rules and one line
  } rd_job_t;

  // ---------------------------------------------------------------------------------------------
  // Job queue input: atomic read responses first, then AR
  // ---------------------------------------------------------------------------------------------
  logic    job_full;
  logic    job_empty;
  logic    job_push;
  logic    job_pop;
  rd_job_t job_in;
  rd_job_t job_ar;
  rd_job_t job_atom;
  rd_job_t head;
  logic [$clog2(JobDepth+1)-1:0] job_count;

  logic                  ar_excl;

  axl_port_excl_rule u_excl_rule (
    .ax_i  (s_ar_i),
    .excl_o(ar_excl)
  );

  // An answered-only job is walked as full-width INCR beats from offset zero.
  always_comb begin : ar_job
    job_ar = '{ax: s_ar_i, err: AXL_RESP_OKAY, atom: 1'b0, excl: ar_excl};
    job_ar.ax.atop = '0;
    if (s_ar_i.burst == AXL_BURST_FIXED || s_ar_i.burst == AXL_BURST_RSVD) begin
      job_ar.err      = AXL_RESP_SLVERR;
      job_ar.excl     = 1'b0;
      job_ar.ax.addr  = '0;
      job_ar.ax.size  = AXL_SIZE_W'(BusSize);
      job_ar.ax.burst = AXL_BURST_INCR;
    end
  end

  // A performed atomic's R is one beat at its operand; an answered one is walked from zero.
  always_comb begin : atom_job
    job_atom          = '0;
    job_atom.ax.id    = atom_id_i;
    job_atom.ax.len   = atom_len_i;
    job_atom.ax.size  = AXL_SIZE_W'(BusSize);
    job_atom.ax.burst = AXL_BURST_INCR;
    job_atom.err      = atom_err_i;
    job_atom.atom     = 1'b1;
    if (atom_err_i == AXL_RESP_OKAY) begin
      job_atom.ax.addr = AXL_PA_W'(atom_off_i);
    end
  end

  assign s_arready_o = init_done_i && !job_full && !atom_valid_i;
  assign atom_pop_o  = atom_valid_i && !job_full;
  assign job_push    = atom_pop_o || (s_arvalid_i && s_arready_o);
  assign job_in      = atom_valid_i ? job_atom : job_ar;

  axl_fifo #(
    .T    (rd_job_t),
    .Depth(JobDepth)
  ) u_job_q (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (job_push),
    .data_i (job_in),
    .full_o (job_full),
    .pop_i  (job_pop),
    .data_o (head),
    .empty_o(job_empty),
    .count_o(job_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Walk of the head job: one line item per cycle
  // ---------------------------------------------------------------------------------------------
  logic                     walking_q;   // the head job has given at least one item
  logic [AXL_PA_W-1:0]      cur_addr_q;  // first beat of the next item
  logic [AXL_LEN_W:0]       left_q;      // beats left in the burst
  logic [AXL_PA_W-1:0]      cur_addr;
  logic [AXL_LEN_W:0]       left;
  logic [AXL_OFFSET_W:0]    nbeats;
  logic                     last;
  logic [AXL_OFFSET_W-1:0]  wmask;
  logic [AXL_PA_W-1:0]      next_addr;

  assign cur_addr = walking_q ? cur_addr_q : head.ax.addr;
  assign left     = walking_q ? left_q : ({1'b0, head.ax.len} + 1'b1);

  axl_port_split u_split (
    .addr_i     (cur_addr),
    .left_i     (left),
    .size_i     (head.ax.size),
    .burst_i    (head.ax.burst),
    .len_i      (head.ax.len),
    .nbeats_o   (nbeats),
    .last_o     (last),
    .wmask_o    (wmask),
    .next_addr_o(next_addr)
  );

  assign job_pop = item_take_i && last;

  always_ff @(posedge clk_i or negedge rst_ni) begin : walk_ctrl
    if (!rst_ni) begin
      walking_q <= 1'b0;
    end else if (item_take_i) begin
      walking_q <= !last;
    end
  end

  always_ff @(posedge clk_i) begin : walk_data
    if (item_take_i) begin
      cur_addr_q <= next_addr;
      left_q     <= left - (AXL_LEN_W + 1)'(nbeats);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Line request of the item
  // ---------------------------------------------------------------------------------------------
  logic [AXL_BANK_IDX_W-1:0] hash_bank;
  logic [AXL_BANK_IDX_W-1:0] sp_bank;
  logic [AXL_WAY_IDX_W-1:0]  sp_way;
  logic                      item_decerr;    // decode of the current item's address
  logic                      item_scratch;
  logic                      decerr;         // the burst's decision (its first item's)
  logic                      scratch;
  logic                      burst_decerr_q;
  logic                      burst_scratch_q;
  logic [AXL_SET_IDX_W-1:0]  hash_set;
  logic [AXL_MAX_TAG_W-1:0]  hash_tag;

  axl_bank_hash #(
    .Cfg(Cfg)
  ) u_hash (
    .la_i       (cur_addr[AXL_PA_W-1:AXL_OFFSET_W]),
    .hash_mask_i(hash_mask_i),
    .bank_drop_i(bank_drop_i),
    .bank_o     (hash_bank),
    .set_o      (hash_set),
    .tag_o      (hash_tag)
  );

  axl_port_apdec #(
    .Cfg(Cfg)
  ) u_item_apdec (
    .addr_i   (cur_addr),
    .sp_base_i(sp_base_i),
    .sp_ways_i(sp_ways_i),
    .bank_drop_i(bank_drop_i),
    .decerr_o (item_decerr),
    .scratch_o(item_scratch),
    .sp_bank_o(sp_bank),
    .sp_way_o (sp_way)
  );

  // The window decision of the first item holds for the whole burst (the window may change
  // at run time; a burst never lies on both sides of an edge).
  assign decerr  = walking_q ? burst_decerr_q : item_decerr;
  assign scratch = walking_q ? burst_scratch_q : item_scratch;

  always_ff @(posedge clk_i) begin : burst_decision
    if (item_take_i && !walking_q) begin
      burst_decerr_q  <= item_decerr;
      burst_scratch_q <= item_scratch;
    end
  end

  // Scratchpad lines held: the first item of a burst issues in the cycle it is decoded (it is
  // taken only with its request granted); from then on the burst's later lines are held, all in
  // the first line's way, until the last item is taken and issues. The register covers them up
  // to and including that issue cycle; the in-flight tracker sees each issued line from the
  // cycle after. Error answers and atomic items carry no request.
  logic                    item_request;
  logic [AXL_MAX_WAYS-1:0] sp_pend_q;

  assign item_request = (head.err == AXL_RESP_OKAY) && !head.atom && !decerr;

  always_ff @(posedge clk_i or negedge rst_ni) begin : sp_pend_reg
    if (!rst_ni) begin
      sp_pend_q <= '0;
    end else if (item_take_i) begin
      if (last) begin
        sp_pend_q <= '0;
      end else if (!walking_q && item_request && item_scratch) begin
        sp_pend_q <= AXL_MAX_WAYS'(1) << sp_way;
      end
    end
  end

  assign sp_pend_ways_o = sp_pend_q;

  always_comb begin : item_req
    item_req_o = axl_line_req(Cfg, PortIdx, head.ax, cur_addr, AXL_ARCACHE_ALLOC_BIT, scratch,
                              sp_way);
    item_req_o.op        = AXL_OP_READ;
    item_req_o.rob_slot  = item_slot_i;
    item_req_o.excl      = head.excl;
    item_req_o.excl_slot = item_excl_slot_i;
  end

  // An atomic's answer was decided on the write side (its address is not decoded here).
  assign item_valid_o  = !job_empty;
  assign item_err_o    = (head.err != AXL_RESP_OKAY || head.atom) ? head.err :
                         decerr ? AXL_RESP_DECERR : AXL_RESP_OKAY;
  assign item_atom_o   = head.atom;
  assign item_excl_o   = head.excl && !decerr;
  assign item_bank_o   = scratch ? sp_bank : hash_bank;
  assign item_id_o     = head.ax.id;
  assign item_off_o    = cur_addr[AXL_OFFSET_W-1:0];
  assign item_size_o   = head.ax.size;
  assign item_wmask_o  = wmask;
  assign item_nbeats_o = nbeats;
  assign item_last_o   = last;
  assign item_len_o    = head.ax.len;

  // Fields of the AR payload the front end does not use.
  logic unused_ax;
  assign unused_ax = ^{head.ax.lock, head.ax.prot, head.ax.atop, hash_set, hash_tag, job_count};

  `AXL_ASSERT(a_ar_after_init, (s_arvalid_i && s_arready_o) |-> init_done_i, clk_i, rst_ni)
  `AXL_ASSERT(a_ar_stable, (s_arvalid_i && !s_arready_o) |=> s_arvalid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_take_valid, item_take_i |-> item_valid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_excl_one_line, (item_valid_o && item_excl_o) |-> item_last_o, clk_i, rst_ni)
  logic atom_data_item;  // a performed atomic's item: one beat, the last
  assign atom_data_item = item_valid_o && item_atom_o && (item_err_o == AXL_RESP_OKAY);
  `AXL_ASSERT(a_atom_one_beat, atom_data_item |-> (item_last_o && (item_nbeats_o == 7'd1)), clk_i,
              rst_ni)
  `AXL_ASSERT(a_size_legal, item_valid_o |-> (item_size_o <= AXL_SIZE_W'(BusSize)), clk_i, rst_ni)
  // A later scratchpad line of a burst is covered by the pending register, in its own way.
  `AXL_ASSERT(a_sp_pend_walk,
              (item_take_i && walking_q && item_request && scratch) |-> sp_pend_q[sp_way], clk_i,
              rst_ni)
  `AXL_ASSERT(a_sp_pend_onehot, $onehot0(sp_pend_q), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_arready_known, s_arready_o, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_item_known, item_valid_o, clk_i, rst_ni)

endmodule
