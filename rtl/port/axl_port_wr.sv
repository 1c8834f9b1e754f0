// -----------------------------------------------------------------------------------------------
// axl_port_wr -- write address and data side of the port front end.
// Function : queues AW bursts as write jobs (FIXED, illegal atomics and exclusive shape decoded
//            at the queue input), takes W beats of the head job one per cycle and gathers them
//            per line with their byte mask in flops (narrow and unaligned beats use their active
//            lanes under WSTRB; an atomic takes every byte of its outbound data). A complete
//            line takes a write line buffer slot (axl_port_wlb) and is written there the next
//            cycle; its command, with the slot, enters the line queue (axl_port_lq, in a RAM),
//            so a line request issues only with its data stored. Jobs with an error code (FIXED,
//            illegal atomic: SLVERR; outside the window: DECERR) and exclusive writes without a
//            reservation (OKAY) only consume their W beats. An atomic that returns data queues
//            its read job at its first beat and waits, at the line queue head, for the reorder
//            buffer slot the read side gives it. The write trackers (axl_port_wtrk) count lines
//            and answer B.
// Latency  : a W beat is gathered in the cycle of its handshake; a completed line is at the
//            line queue head, and written into its buffer slot, the next cycle.
// Handshake: AW and W valid/ready. AW ready is low until init_done_i. W ready needs the AW of
//            its burst, a write tracker and a free buffer slot (and for an atomic's first beat
//            room in the atomic read job queue). wlb_rd_* is the crossbar's buffer read port.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_port_wr
  import axl_pkg::*;
#(
  parameter axl_cfg_t    Cfg     = AXL_CFG_GATEWAY,
  parameter int unsigned PortIdx = 0
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // AXI4 write address and data channels
  input  logic                              s_awvalid_i,
  output logic                              s_awready_o,
  input  axl_ax_t                           s_aw_i,
  input  logic                              s_wvalid_i,
  output logic                              s_wready_o,
  input  logic [Cfg.port_data_w-1:0]        s_wdata_i,
  input  logic [Cfg.port_data_w/8-1:0]      s_wstrb_i,
  input  logic                              s_wlast_i,
  // configuration and status
  input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
  input  logic [AXL_BANK_DROP_W-1:0]                     bank_drop_i,  // bank bits not in use
  input  logic [AXL_PA_W-1:0]               sp_base_i,
  input  logic [AXL_WAY_CNT_W-1:0]          sp_ways_i,
  input  logic                              init_done_i,
  // atomic read jobs to the read side, and the reorder buffer slots it gives them
  output logic                              atom_valid_o,
  output logic [AXL_ID_W-1:0]               atom_id_o,
  output logic [AXL_LEN_W-1:0]              atom_len_o,      // R beats minus one
  output axl_resp_e                         atom_err_o,      // OKAY: data from the bank
  output logic [AXL_OFFSET_W-1:0]           atom_off_o,      // first byte of the operand
  input  logic                              atom_pop_i,
  output logic                              atom_slot_ready_o,
  input  logic                              atom_slot_valid_i,
  input  logic [AXL_ROB_IDX_W-1:0]          atom_slot_i,
  // exclusive monitor: lookup at the first beat of an exclusive write
  output logic [AXL_ID_W-1:0]               excl_id_o,
  output logic [AXL_LA_W-1:0]               excl_la_o,
  output logic [AXL_SIZE_W-1:0]             excl_size_o,
  output logic [AXL_LEN_W-1:0]              excl_len_o,
  input  logic                              excl_hit_i,
  input  logic [AXL_EXCL_IDX_W-1:0]         excl_slot_i,
  output logic                              excl_end_o,
  output logic                              excl_send_o,
  // write tracker allocation and events
  input  logic                              trk_avail_i,
  input  logic [AXL_WTRK_IDX_W-1:0]         trk_free_idx_i,
  output logic                              trk_alloc_o,
  output logic [AXL_ID_W-1:0]               trk_alloc_id_o,
  output axl_resp_e                         trk_alloc_err_o,
  output logic                              trk_line_o,      // a line of trk_idx_o queued
  output logic                              trk_last_o,      // the burst's last beat taken
  output logic [AXL_WTRK_IDX_W-1:0]         trk_idx_o,
  // complete write lines toward the issue arbiter
  output logic                              line_valid_o,
  output logic [AXL_BANK_IDX_W-1:0]         line_bank_o,
  output axl_req_t                          line_req_o,
  input  logic                              line_take_i,
  // write line buffer read port (request crossbar)
  input  logic                              wlb_rd_valid_i,
  input  logic [AXL_WLB_IDX_W-1:0]          wlb_rd_slot_i,
  output axl_wline_t                        wlb_rdata_o,
  // scratchpad lines decoded and not yet issued, by way (registered)
  output logic [AXL_MAX_WAYS-1:0]           sp_pend_ways_o
);

  localparam int unsigned DW = Cfg.port_data_w;
  localparam int unsigned DWB = DW / 8;
  localparam int unsigned BusBits = $clog2(DWB);
  localparam int unsigned WordW = AXL_OFFSET_W - BusBits;  // beat index in a line
  localparam int unsigned JobDepth = 2;
  localparam int unsigned AtomDepth = 2;
  // Slots given to performed atomics that have not issued: at most the atomics in the line
  // queue and the open line, each one line.
  localparam int unsigned SlotDepth = 4;
  // Every queued command holds a buffer slot, so with as many entries as slots the queue is
  // never full while a slot is free: W waits only for a slot.
  localparam int unsigned LineDepth = AXL_WLB_SLOTS;
  localparam int unsigned CntW = AXL_OFFSET_W + 1;

  `AXL_ELAB_CHECK(g_chk_port, PortIdx < Cfg.num_ports, "axl_port_wr: PortIdx out of range")

  typedef logic [AXL_OFFSET_W-1:0] off_t;

  typedef struct packed {
    axl_ax_t                 ax;
    axl_resp_e               err;        // OKAY: perform (unless outside the window or a
                                         // failed exclusive); SLVERR: consume only
    logic                    atomic;     // a legal atomic: one line request AXL_OP_ATOMIC
    logic                    returns;    // Load, Swap, Compare (legal or not): R beats
    logic [AXL_SIZE_W-1:0]   opsize;     // atomic operand size, log2 bytes
    logic [AXL_LEN_W-1:0]    rlen;       // atomic R beats minus one
    logic                    excl;       // exclusive within the AXI rules and one line
  } wr_job_t;

  // Line queue entry: the bank and the command fields that differ between lines. The requester
  // port is the port's own, the landing slot is set by the crossbar, and a write carries no
  // reorder buffer slot (an atomic that returns data gets it at the queue head): none of them is
  // stored.
  typedef struct packed {
    logic                      atomic;     // AXL_OP_ATOMIC, else AXL_OP_WRITE
    logic [AXL_LA_W-1:0]       la;
    logic [AXL_WTRK_IDX_W-1:0] wtrk;
    logic [AXL_OFFSET_W-1:0]   offset;
    logic [AXL_SIZE_W-1:0]     size;
    logic [AXL_ATOP_W-1:0]     atop;
    logic [AXL_QOS_W-1:0]      qos;
    logic [AXL_PART_W-1:0]     part;
    axl_hint_e                 hint;
    logic                      alloc;
    logic                      excl;
    logic [AXL_EXCL_IDX_W-1:0] excl_slot;
    logic                      scratch;
    logic [AXL_WAY_IDX_W-1:0]  sp_way;
    logic [AXL_WLB_IDX_W-1:0]  wslot;
  } wr_cmd_t;

  typedef struct packed {
    logic [AXL_BANK_IDX_W-1:0] bank;
    wr_cmd_t                   cmd;
  } wr_line_t;

  // verilator lint_off UNUSEDSIGNAL
  // Reason: the function drops the fields the line queue does not store (above); the buffer
  // slot comes from its own argument.
  function automatic wr_cmd_t cmd_of(axl_req_t req, logic [AXL_WLB_IDX_W-1:0] wslot);
    wr_cmd_t c;
    c.atomic    = (req.op == AXL_OP_ATOMIC);
    c.la        = req.la;
    c.wtrk      = req.wtrk;
    c.offset    = req.offset;
    c.size      = req.size;
    c.atop      = req.atop;
    c.qos       = req.qos;
    c.part      = req.part;
    c.hint      = req.hint;
    c.alloc     = req.alloc;
    c.excl      = req.excl;
    c.excl_slot = req.excl_slot;
    c.scratch   = req.scratch;
    c.sp_way    = req.sp_way;
    c.wslot     = wslot;
    return c;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic axl_req_t req_of_cmd(wr_cmd_t c);
    axl_req_t r;
    r           = '0;
    r.op        = c.atomic ? AXL_OP_ATOMIC : AXL_OP_WRITE;
    r.la        = c.la;
    r.port      = AXL_PORT_IDX_W'(PortIdx);
    r.wtrk      = c.wtrk;
    r.offset    = c.offset;
    r.size      = c.size;
    r.atop      = c.atop;
    r.qos       = c.qos;
    r.part      = c.part;
    r.hint      = c.hint;
    r.alloc     = c.alloc;
    r.excl      = c.excl;
    r.excl_slot = c.excl_slot;
    r.scratch   = c.scratch;
    r.sp_way    = c.sp_way;
    r.wslot     = c.wslot;
    return r;
  endfunction

  typedef struct packed {
    logic [AXL_ID_W-1:0]     id;
    logic [AXL_LEN_W-1:0]    len;
    axl_resp_e               err;
    logic [AXL_OFFSET_W-1:0] off;
  } atom_job_t;

  function automatic off_t next_off(off_t off, logic [AXL_SIZE_W-1:0] size, off_t wmask);
    off_t step;
    off_t inc;
    step = off_t'(1) << size;
    inc  = (off & ~(step - 1'b1)) + step;
    return (off & ~wmask) | (inc & wmask);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AW: job queue
  // ---------------------------------------------------------------------------------------------
  logic                  job_full;
  logic                  job_empty;
  logic                  job_pop;
  logic                  aw_fire;
  wr_job_t               job_in;
  wr_job_t               head;
  logic                  aw_atomic;
  logic                  aw_returns;
  logic                  aw_atom_legal;
  logic [AXL_SIZE_W-1:0] aw_opsize;
  logic [AXL_LEN_W-1:0]  aw_rlen;
  logic                  aw_excl;
  logic [$clog2(JobDepth+1)-1:0] job_count;

  axl_port_atop #(
    .Cfg(Cfg)
  ) u_atop (
    .ax_i     (s_aw_i),
    .atomic_o (aw_atomic),
    .returns_o(aw_returns),
    .legal_o  (aw_atom_legal),
    .opsize_o (aw_opsize),
    .rlen_o   (aw_rlen)
  );

  axl_port_excl_rule u_excl_rule (
    .ax_i   (s_aw_i),
    .excl_o (aw_excl)
  );

  always_comb begin : aw_job
    job_in = '{
      ax: s_aw_i,
      err: AXL_RESP_OKAY,
      atomic: aw_atom_legal,
      returns: aw_returns,
      opsize: aw_opsize,
      rlen: aw_rlen,
      excl: aw_excl
    };
    // An atomic is never an exclusive access.
    if (aw_atomic) begin
      job_in.excl = 1'b0;
    end
    // An answered-only burst is walked as full-width INCR beats from offset zero.
    if ((aw_atomic && !aw_atom_legal) || (s_aw_i.burst == AXL_BURST_FIXED) ||
        (s_aw_i.burst == AXL_BURST_RSVD)) begin
      job_in.err      = AXL_RESP_SLVERR;
      job_in.atomic   = 1'b0;
      job_in.excl     = 1'b0;
      job_in.ax.addr  = '0;
      job_in.ax.size  = AXL_SIZE_W'(BusBits);
      job_in.ax.burst = AXL_BURST_INCR;
    end
  end

  assign s_awready_o = init_done_i && !job_full;
  assign aw_fire     = s_awvalid_i && s_awready_o;

  axl_fifo #(
    .T    (wr_job_t),
    .Depth(JobDepth)
  ) u_job_q (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (aw_fire),
    .data_i (job_in),
    .full_o (job_full),
    .pop_i  (job_pop),
    .data_o (head),
    .empty_o(job_empty),
    .count_o(job_count)
  );

  // ---------------------------------------------------------------------------------------------
  // W walk: beat position of the head burst
  // ---------------------------------------------------------------------------------------------
  logic                      act_q;        // head burst has a tracker and has taken beats
  logic                      open_q;       // a line of the burst is partly gathered
  logic [AXL_WTRK_IDX_W-1:0] trk_q;
  logic [AXL_LEN_W:0]        bleft_q;      // beats left in the burst
  logic [CntW-1:0]           lleft_q;      // beats left in the open line
  off_t                      boff_q;       // offset of the next beat in the open line
  off_t                      wmask_q;
  logic [AXL_PA_W-1:0]       next_line_q;  // first beat of the next line item
  logic                      line_start;
  logic [AXL_PA_W-1:0]       split_addr;
  logic [AXL_LEN_W:0]        bleft;
  logic [CntW-1:0]           split_nb;
  logic                      split_last;
  off_t                      split_wmask;
  logic [AXL_PA_W-1:0]       split_next;
  off_t                      boff;
  off_t                      wmask;
  logic [CntW-1:0]           lleft;
  logic                      w_fire;
  logic                      line_end;
  logic                      burst_end;
  logic                      perform;
  logic                      perform_q;
  logic                      excl_fail;    // exclusive write without its reservation
  axl_resp_e                 burst_err;
  logic                      decerr;
  logic                      line_scratch;  // decode of the current line's address
  logic                      scratch;       // the burst's decision (its first beat's)
  logic                      scratch_q;
  logic                      lq_full;
  logic                      lq_empty;
  logic                      atom_full;
  logic [AXL_WTRK_IDX_W-1:0] trk;
  logic                      wlb_avail;     // a write line buffer slot is free
  logic [AXL_WLB_IDX_W-1:0]  wlb_slot;      // the slot a line completed now takes
  logic                      wlb_wr_q;      // write the gathered line into its slot
  logic [AXL_WLB_IDX_W-1:0]  wlb_wr_slot_q;

  assign line_start = !act_q || !open_q;
  assign split_addr = act_q ? next_line_q : head.ax.addr;
  assign bleft      = act_q ? bleft_q : ({1'b0, head.ax.len} + 1'b1);

  axl_port_split u_split (
    .addr_i     (split_addr),
    .left_i     (bleft),
    .size_i     (head.ax.size),
    .burst_i    (head.ax.burst),
    .len_i      (head.ax.len),
    .nbeats_o   (split_nb),
    .last_o     (split_last),
    .wmask_o    (split_wmask),
    .next_addr_o(split_next)
  );

  assign boff      = line_start ? split_addr[AXL_OFFSET_W-1:0] : boff_q;
  assign wmask     = line_start ? split_wmask : wmask_q;
  assign lleft     = line_start ? split_nb : lleft_q;
  assign line_end  = (lleft == CntW'(1));
  assign burst_end = (bleft == (AXL_LEN_W + 1)'(1));
  // A burst lies wholly inside or outside the window (4 KiB-aligned edges): its first beat
  // decides, the decision is held for the rest of the burst (later beats decode the address
  // of the next line, which may lie past the aperture), and the tracker gets that answer.
  assign excl_fail = head.excl && !excl_hit_i;
  assign perform   = act_q ? perform_q : ((head.err == AXL_RESP_OKAY) && !decerr && !excl_fail);
  assign burst_err = (head.err != AXL_RESP_OKAY) ? head.err :
                     decerr ? AXL_RESP_DECERR : AXL_RESP_OKAY;
  assign trk       = act_q ? trk_q : trk_free_idx_i;

  assign s_wready_o = !job_empty && (act_q || (trk_avail_i && !(head.returns && atom_full))) &&
                      !lq_full && wlb_avail;
  assign w_fire     = s_wvalid_i && s_wready_o;
  assign job_pop    = w_fire && burst_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin : walk_ctrl
    if (!rst_ni) begin
      act_q  <= 1'b0;
      open_q <= 1'b0;
    end else if (w_fire) begin
      act_q  <= !burst_end;
      open_q <= !line_end;
    end
  end

  always_ff @(posedge clk_i) begin : walk_data
    if (w_fire) begin
      trk_q     <= trk;
      perform_q <= perform;
      scratch_q <= scratch;
      bleft_q   <= bleft - 1'b1;
      lleft_q   <= lleft - 1'b1;
      boff_q    <= next_off(boff, head.ax.size, wmask);
      wmask_q   <= wmask;
      if (line_start) begin
        next_line_q <= split_next;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Gather: byte lanes of the beat into the open line
  // ---------------------------------------------------------------------------------------------
  logic [AXL_LINE_W-1:0]     g_data_q;
  logic [AXL_LINE_BYTES-1:0] g_mask_q;
  axl_req_t                  g_req_q;
  logic [AXL_BANK_IDX_W-1:0] g_bank_q;
  logic [DWB-1:0]            lanes;        // active lanes of the beat (narrow, unaligned)
  logic [AXL_LINE_BYTES-1:0] beat_mask;
  logic [AXL_LINE_W-1:0]     data_n;
  logic [AXL_LINE_BYTES-1:0] mask_n;
  axl_wline_t                wlb_line;     // the gathered line, unwritten bytes zero
  axl_req_t                  req_now;
  axl_req_t                  line_req;
  logic [AXL_BANK_IDX_W-1:0] bank_now;
  logic [AXL_BANK_IDX_W-1:0] hash_bank;
  logic [AXL_BANK_IDX_W-1:0] sp_bank;
  logic [AXL_WAY_IDX_W-1:0]  sp_way;
  logic [WordW-1:0]          bword;
  logic [AXL_SET_IDX_W-1:0]  hash_set;
  logic [AXL_MAX_TAG_W-1:0]  hash_tag;

  always_comb begin : beat_lanes
    logic [BusBits:0] lo;
    logic [BusBits:0] hi;   // one past the last active lane
    logic [BusBits:0] step;
    step = (BusBits + 1)'(1) << head.ax.size;
    // An atomic beat carries its whole size-aligned container: a one-beat Compare addressed
    // to its upper half sends the swap value below the address. Its strobes are not used.
    lo   = head.atomic ? ({1'b0, boff[BusBits-1:0]} & ~(step - 1'b1)) :
                         {1'b0, boff[BusBits-1:0]};
    hi   = ({1'b0, boff[BusBits-1:0]} & ~(step - 1'b1)) + step;
    for (int j = 0; j < DWB; j++) begin
      lanes[j] = ((BusBits + 1)'(j) >= lo) && ((BusBits + 1)'(j) < hi) &&
                 (s_wstrb_i[j] || head.atomic);
    end
  end

  assign bword = boff[AXL_OFFSET_W-1:BusBits];

  always_comb begin : gather
    mask_n = line_start ? '0 : g_mask_q;
    data_n = g_data_q;
    for (int i = 0; i < AXL_LINE_BYTES; i++) begin
      beat_mask[i] = (WordW'(i / DWB) == bword) && lanes[i%DWB];
      if (beat_mask[i]) begin
        data_n[8*i+:8] = s_wdata_i[8*(i%DWB)+:8];
      end
    end
    mask_n = mask_n | beat_mask;
  end

  always_ff @(posedge clk_i) begin : gather_regs
    if (w_fire && perform) begin
      g_data_q <= data_n;
      g_mask_q <= mask_n;
      if (line_start) begin
        g_req_q  <= req_now;
        g_bank_q <= bank_now;
      end
    end
  end

  axl_bank_hash #(
    .Cfg(Cfg)
  ) u_hash (
    .la_i       (split_addr[AXL_PA_W-1:AXL_OFFSET_W]),
    .hash_mask_i(hash_mask_i),
    .bank_drop_i(bank_drop_i),
    .bank_o     (hash_bank),
    .set_o      (hash_set),
    .tag_o      (hash_tag)
  );

  axl_port_apdec #(
    .Cfg(Cfg)
  ) u_line_apdec (
    .addr_i   (split_addr),
    .sp_base_i(sp_base_i),
    .sp_ways_i(sp_ways_i),
    .bank_drop_i(bank_drop_i),
    .decerr_o (decerr),
    .scratch_o(line_scratch),
    .sp_bank_o(sp_bank),
    .sp_way_o (sp_way)
  );

  // Like the DECERR answer, the window decision of the first beat holds for the whole burst:
  // the window may change at run time, and a burst is never split between scratchpad lines and
  // cached lines. Bank and way of each line still come from its address.
  assign scratch = act_q ? scratch_q : line_scratch;

  always_comb begin : line_command
    req_now = axl_line_req(Cfg, PortIdx, head.ax, split_addr, AXL_AWCACHE_ALLOC_BIT, scratch,
                           sp_way);
    req_now.op        = AXL_OP_WRITE;
    req_now.wtrk      = trk;
    req_now.excl      = head.excl;
    req_now.excl_slot = excl_slot_i;
    // The operand's first byte is the item's first byte (AWADDR[5:0]); rob_slot is filled in
    // at the line queue head.
    if (head.atomic) begin
      req_now.op   = AXL_OP_ATOMIC;
      req_now.atop = head.ax.atop;
      req_now.size = head.opsize;
      req_now.excl = 1'b0;
    end
    bank_now         = scratch ? sp_bank : hash_bank;
    line_req         = line_start ? req_now : g_req_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Line queue: complete lines with their command
  // ---------------------------------------------------------------------------------------------
  logic     lq_push;
  wr_line_t lq_in;
  wr_line_t lq_prev;   // the entry pushed in the previous cycle, from the gather registers
  wr_line_t lq_head;
  axl_req_t lq_head_req;
  logic [$clog2(LineDepth+1)-1:0] lq_count;

  assign lq_push = w_fire && perform && line_end;
  assign lq_in   = '{bank: line_start ? bank_now : g_bank_q, cmd: cmd_of(line_req, wlb_slot)};
  // A push loads (or keeps) the line's command in g_req_q and g_bank_q and its slot in
  // wlb_wr_slot_q, and none of them changes in the next cycle.
  assign lq_prev = '{bank: g_bank_q, cmd: cmd_of(g_req_q, wlb_wr_slot_q)};

  // ---------------------------------------------------------------------------------------------
  // Write line buffer: the line is written from the gather registers the cycle after its last
  // beat (they hold the complete line then; a first beat of the next line only overwrites them
  // at the end of that cycle). Its command issues in that cycle at the earliest, and the
  // crossbar reads the slot only after it has queued and granted the command.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : wlb_wr_ctrl
    if (!rst_ni) begin
      wlb_wr_q <= 1'b0;
    end else begin
      wlb_wr_q <= lq_push;
    end
  end

  always_ff @(posedge clk_i) begin : wlb_wr_data
    if (lq_push) begin
      wlb_wr_slot_q <= wlb_slot;
    end
  end

  always_comb begin : wlb_line_zero
    wlb_line.mask = g_mask_q;
    for (int i = 0; i < AXL_LINE_BYTES; i++) begin
      wlb_line.data[8*i+:8] = g_mask_q[i] ? g_data_q[8*i+:8] : 8'h00;
    end
  end

  axl_port_wlb u_wlb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .avail_o     (wlb_avail),
    .alloc_i     (lq_push),
    .alloc_slot_o(wlb_slot),
    .wr_i        (wlb_wr_q),
    .wr_slot_i   (wlb_wr_slot_q),
    .wr_line_i   (wlb_line),
    .rd_valid_i  (wlb_rd_valid_i),
    .rd_slot_i   (wlb_rd_slot_i),
    .rdata_o     (wlb_rdata_o)
  );

  axl_port_lq #(
    .T    (wr_line_t),
    .Depth(LineDepth)
  ) u_line_q (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (lq_push),
    .data_i     (lq_in),
    .prev_data_i(lq_prev),
    .full_o     (lq_full),
    .pop_i      (line_take_i),
    .data_o     (lq_head),
    .empty_o    (lq_empty),
    .count_o    (lq_count)
  );

  assign lq_head_req = req_of_cmd(lq_head.cmd);

  // ---------------------------------------------------------------------------------------------
  // Scratchpad lines held: the burst being walked and the line queue
  // ---------------------------------------------------------------------------------------------
  // A performed burst in the window is decided at its first beat; from then until its last
  // beat its open line and its lines still to come are held, all in the first beat's way (a
  // burst lies within 4 KiB, a way of the window spans at least that). Complete lines wait in
  // the line queue up to and including their issue cycle; a per-way count of them covers that
  // part. The last beat's line enters the queue at the edge the burst register clears.
  localparam int unsigned LqCntW = $clog2(LineDepth + 1);

  logic [AXL_MAX_WAYS-1:0]             burst_pend_q;
  logic [AXL_MAX_WAYS-1:0][LqCntW-1:0] lq_sp_cnt_q;  // scratchpad lines in the queue, per way
  logic [AXL_MAX_WAYS-1:0][LqCntW-1:0] lq_sp_cnt_d;
  logic [AXL_MAX_WAYS-1:0]             lq_pend_q;
  logic [AXL_MAX_WAYS-1:0]             lq_pend_d;
  logic                                lq_sp_push;
  logic                                lq_sp_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin : burst_pend_reg
    if (!rst_ni) begin
      burst_pend_q <= '0;
    end else if (w_fire) begin
      if (burst_end) begin
        burst_pend_q <= '0;
      end else if (!act_q && perform && scratch) begin
        burst_pend_q <= AXL_MAX_WAYS'(1) << sp_way;
      end
    end
  end

  assign lq_sp_push = lq_push && lq_in.cmd.scratch;
  assign lq_sp_pop  = line_take_i && lq_head.cmd.scratch;

  always_comb begin : lq_sp_count
    for (int w = 0; w < AXL_MAX_WAYS; w++) begin
      logic inc;
      logic dec;
      inc            = lq_sp_push && (lq_in.cmd.sp_way == AXL_WAY_IDX_W'(w));
      dec            = lq_sp_pop && (lq_head.cmd.sp_way == AXL_WAY_IDX_W'(w));
      lq_sp_cnt_d[w] = lq_sp_cnt_q[w] + LqCntW'(inc) - LqCntW'(dec);
      lq_pend_d[w]   = (lq_sp_cnt_d[w] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : lq_pend_regs
    if (!rst_ni) begin
      lq_sp_cnt_q <= '0;
      lq_pend_q   <= '0;
    end else begin
      lq_sp_cnt_q <= lq_sp_cnt_d;
      lq_pend_q   <= lq_pend_d;
    end
  end

  assign sp_pend_ways_o = burst_pend_q | lq_pend_q;

  // ---------------------------------------------------------------------------------------------
  // Reorder buffer slots of performed atomics that return data, in AW order
  // ---------------------------------------------------------------------------------------------
  logic                           sq_full;
  logic                           sq_empty;
  logic                           sq_pop;
  logic [AXL_ROB_IDX_W-1:0]       sq_head;
  logic                           lq_needs_slot;
  logic [$clog2(SlotDepth+1)-1:0] sq_count;

  axl_fifo #(
    .T    (logic [AXL_ROB_IDX_W-1:0]),
    .Depth(SlotDepth)
  ) u_slot_q (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (atom_slot_valid_i),
    .data_i (atom_slot_i),
    .full_o (sq_full),
    .pop_i  (sq_pop),
    .data_o (sq_head),
    .empty_o(sq_empty),
    .count_o(sq_count)
  );

  assign atom_slot_ready_o = !sq_full;
  assign lq_needs_slot = lq_head.cmd.atomic && (axl_atop_type(lq_head.cmd.atop) != AXL_ATOP_STORE);
  assign sq_pop        = line_take_i && lq_needs_slot;

  always_comb begin : line_out
    line_req_o = lq_head_req;
    if (lq_needs_slot) begin
      line_req_o.rob_slot = sq_head;
    end
  end

  // An atomic that returns data issues only with its slot, so its read data has a place.
  assign line_valid_o = !lq_empty && (!lq_needs_slot || !sq_empty);
  assign line_bank_o  = lq_head.bank;

  // ---------------------------------------------------------------------------------------------
  // Atomic read jobs: queued at the atomic's first W beat, when its answer is known
  // ---------------------------------------------------------------------------------------------
  logic      atom_push;
  logic      atom_empty;
  atom_job_t atom_in;
  atom_job_t atom_head;
  logic [$clog2(AtomDepth+1)-1:0] atom_count;

  assign atom_push   = w_fire && !act_q && head.returns;
  assign atom_in.id  = head.ax.id;
  assign atom_in.len = head.rlen;
  assign atom_in.err = burst_err;
  assign atom_in.off = head.ax.addr[AXL_OFFSET_W-1:0];

  axl_fifo #(
    .T    (atom_job_t),
    .Depth(AtomDepth)
  ) u_atom_q (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (atom_push),
    .data_i (atom_in),
    .full_o (atom_full),
    .pop_i  (atom_pop_i),
    .data_o (atom_head),
    .empty_o(atom_empty),
    .count_o(atom_count)
  );

  assign atom_valid_o = !atom_empty;
  assign atom_id_o    = atom_head.id;
  assign atom_len_o   = atom_head.len;
  assign atom_err_o   = atom_head.err;
  assign atom_off_o   = atom_head.off;

  // ---------------------------------------------------------------------------------------------
  // Exclusive monitor: an exclusive write is decided at its first beat; a window or aperture
  // error ends the reservation as well.
  // ---------------------------------------------------------------------------------------------
  assign excl_id_o   = head.ax.id;
  assign excl_la_o   = split_addr[AXL_PA_W-1:AXL_OFFSET_W];
  assign excl_size_o = head.ax.size;
  assign excl_len_o  = head.ax.len;
  assign excl_end_o  = w_fire && !act_q && head.excl;
  assign excl_send_o = excl_end_o && excl_hit_i && !decerr;

  // ---------------------------------------------------------------------------------------------
  // Tracker events
  // ---------------------------------------------------------------------------------------------
  assign trk_alloc_o     = w_fire && !act_q;
  assign trk_alloc_id_o  = head.ax.id;
  assign trk_alloc_err_o = burst_err;
  assign trk_line_o      = lq_push;
  assign trk_last_o      = w_fire && burst_end;
  assign trk_idx_o       = trk;

  // Fields of the AW payload the front end does not use.
  logic unused_ax;
  assign unused_ax = ^{head.ax.lock, head.ax.prot, split_last, hash_set, hash_tag, job_count,
                       atom_count, lq_count, sq_count};

  `AXL_ASSERT(a_aw_after_init, aw_fire |-> init_done_i, clk_i, rst_ni)
  `AXL_ASSERT(a_aw_stable, (s_awvalid_i && !s_awready_o) |=> s_awvalid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_w_stable, (s_wvalid_i && !s_wready_o) |=> s_wvalid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_wlast_count, w_fire |-> (s_wlast_i == burst_end), clk_i, rst_ni)
  `AXL_ASSERT(a_burst_end_line, (w_fire && burst_end) |-> line_end, clk_i, rst_ni)
  `AXL_ASSERT(a_take_valid, line_take_i |-> line_valid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_lq_room, lq_push |-> !lq_full, clk_i, rst_ni)
  `AXL_ASSERT(a_size_legal, (w_fire && perform) |-> (head.ax.size <= AXL_SIZE_W'(BusBits)), clk_i,
              rst_ni)
  `AXL_ASSERT(
    a_atom_one_line,
    (w_fire && !act_q && perform && head.atomic) |-> (bleft == (AXL_LEN_W + 1)'(split_nb)), clk_i,
    rst_ni)
  `AXL_ASSERT(a_slot_push_room, atom_slot_valid_i |-> !sq_full, clk_i, rst_ni)
  `AXL_ASSERT(a_atom_push_room, atom_push |-> !atom_full, clk_i, rst_ni)
  // A scratchpad line leaves the queue with its way's bit set; the open burst is covered.
  `AXL_ASSERT(a_sp_pend_issue, lq_sp_pop |-> lq_pend_q[lq_head.cmd.sp_way], clk_i, rst_ni)
  `AXL_ASSERT(a_sp_pend_count,
              (lq_sp_push || lq_sp_pop) |-> (lq_sp_cnt_q[lq_in.cmd.sp_way] <= LqCntW'(LineDepth)),
              clk_i, rst_ni)
  `AXL_ASSERT(a_sp_pend_line,
              (w_fire && act_q && perform_q && scratch_q && !burst_end) |-> (burst_pend_q != '0),
              clk_i, rst_ni)
  `AXL_ASSERT(a_sp_pend_onehot, $onehot0(burst_pend_q), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ready_known, {s_awready_o, s_wready_o}, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_line_known, line_valid_o, clk_i, rst_ni)

endmodule
