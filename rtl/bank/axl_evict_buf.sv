// -----------------------------------------------------------------------------------------------
// axl_evict_buf -- eviction and write-back buffer of one bank.
// Function : a write-back is a tracker entry (line address, partition, issued, B pending; one
//            of axl_wb_trk(Cfg)) with a data slot (512 data bits, byte mask, a poison bit per
//            64-bit word; one of Cfg.num_wb). A write allocates the lowest free tracker entry
//            and data slot, or merges into a valid unissued tracker entry. Entries are offered
//            to the memory-side manager in allocation order, an entry not while an older one
//            of its line is in the tracker; AW marks it issued, the last W beat read releases
//            its data slot, its B frees the tracker entry. Data and mask sit in a 1R1W RAM (a
//            column per byte), poison bits in flops; the W beat port (tracker index, beat) is
//            combinational from the RAM word of the oldest issued entry, read ahead.
// Latency  : an entry is offered the cycle after its write, or after the B of the last older
//            entry of its line; valid_o, la_o, issued_o, free_cnt_o are registers; a data slot
//            frees the cycle after its last beat is read, a tracker entry the cycle after its B;
//            wb_err_valid_o one cycle after an error B; the first beat is read no earlier than
//            two cycles after the mem_wr handshake (asserted), beats in issue order.
// Handshake: mem_wr valid/ready from the order queue head registers; wr_valid_i, wb_rd_last_i
//            and wb_resp_valid_i pulses (always accepted); the bank reserves a slot and a tracker
//            entry before a new entry, and merges only when unissued.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_evict_buf
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  // state, registered
  output logic [AXL_WB_IDX_W:0]                   free_cnt_o,   // new write-backs that fit
  output logic [AXL_MAX_WB_TRK-1:0]               valid_o,      // tracker entries in use
  output logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] la_o,         // their line addresses
  output logic [AXL_MAX_WB_TRK-1:0]               issued_o,     // AW sent, B not yet received
  output logic                                    release_o,    // a slot or entry frees (pulse)
  // write from S4: allocate a new entry, or merge into a tracker entry not yet issued
  input  logic                                    wr_valid_i,
  input  logic                                    wr_merge_i,
  input  logic [AXL_WB_TRK_IDX_W-1:0]             wr_merge_idx_i,
  input  logic [AXL_LA_W-1:0]                     wr_la_i,
  input  logic [AXL_PART_W-1:0]                   wr_part_i,
  input  logic [AXL_LINE_W-1:0]                   wr_data_i,
  input  logic [AXL_LINE_BYTES-1:0]               wr_mask_i,
  input  logic [AXL_WORDS-1:0]                    wr_poison_i,  // words with uncorrectable data
  // write-back requests to the manager, oldest first (valid/ready)
  output logic                                    mem_wr_valid_o,
  output axl_mem_wr_t                             mem_wr_o,
  input  logic                                    mem_wr_ready_i,
  // W beat read port of the manager (combinational); last beat read releases the data slot
  input  logic [AXL_WB_TRK_IDX_W-1:0]             wb_rd_idx_i,
  input  logic [AXL_BEAT_IDX_W-1:0]               wb_rd_beat_i,
  input  logic                                    wb_rd_last_i,
  output logic [Cfg.mem_data_w-1:0]               wb_rd_data_o,
  output logic [Cfg.mem_data_w/8-1:0]             wb_rd_strb_o,
  output logic                                    wb_rd_poison_o,
  // B responses of write-backs (always accepted)
  input  logic                                    wb_resp_valid_i,
  input  axl_wb_resp_t                            wb_resp_i,
  // downstream error on a write-back (pulse, with the line)
  output logic                                    wb_err_valid_o,
  output logic [AXL_LA_W-1:0]                     wb_err_la_o
);

  localparam int unsigned NumWb = Cfg.num_wb;
  localparam int unsigned NumTrk = axl_wb_trk(Cfg);
  localparam int unsigned MemDataW = Cfg.mem_data_w;
  localparam int unsigned MemStrbW = MemDataW / 8;
  localparam int unsigned Beats = axl_mem_beats(Cfg);
  localparam int unsigned WordsPerBeat = MemDataW / AXL_WORD_W;
  localparam int unsigned WordBytes = AXL_WORD_W / 8;
  localparam int unsigned SlotW = axl_w(NumWb);
  localparam int unsigned TrkW = axl_w(NumTrk);
  localparam int unsigned CntW = AXL_WB_IDX_W + 1;
  localparam int unsigned TrkCntW = AXL_WB_TRK_IDX_W + 1;
  localparam logic [CntW-1:0] NumWbCnt = CntW'(NumWb);
  localparam logic [TrkCntW-1:0] NumTrkCnt = TrkCntW'(NumTrk);

  `AXL_ELAB_CHECK(g_chk_wb, (NumWb >= 1) && (NumWb <= AXL_MAX_WB),
                  "axl_evict_buf: num_wb must be 1 to 8")
  `AXL_ELAB_CHECK(g_chk_trk, (NumTrk >= NumWb) && (NumTrk <= AXL_MAX_WB_TRK) && (NumTrk >= 2),
                  "axl_evict_buf: tracker entries must be num_wb to 16, at least two")
  `AXL_ELAB_CHECK(g_chk_mdw, (MemDataW == 64) || (MemDataW == 128),
                  "axl_evict_buf: mem_data_w must be 64 or 128")
  `AXL_ELAB_CHECK(g_chk_beats, Beats <= AXL_MAX_BEATS,
                  "axl_evict_buf: too many manager beats a line")

  typedef logic [NumWb-1:0] slot_vec_t;
  typedef logic [NumTrk-1:0] trk_vec_t;

  // Control (reset)
  trk_vec_t                             valid_q;     // tracker entry in use (to B)
  trk_vec_t                             valid_d;
  trk_vec_t                             issued_q;    // AW sent
  trk_vec_t                             issued_d;
  trk_vec_t                             held_q;      // holds its data slot (to the last W beat)
  trk_vec_t                             held_d;
  slot_vec_t                            slot_used_q;
  slot_vec_t                            slot_used_d;
  logic [CntW-1:0]                      slot_free_q;
  logic [CntW-1:0]                      slot_free_d;
  logic [TrkCntW-1:0]                   trk_free_q;
  logic [TrkCntW-1:0]                   trk_free_d;
  logic                                 err_valid_q;
  // Datapath (written with enables)
  logic [NumTrk-1:0][AXL_LA_W-1:0]      la_q;
  logic [NumTrk-1:0][AXL_PART_W-1:0]    part_q;
  logic [NumTrk-1:0][SlotW-1:0]         slot_q;      // data slot of the entry
  logic [NumWb-1:0][AXL_WORDS-1:0]      poison_q;
  logic [AXL_LA_W-1:0]                  err_la_q;

  // ---------------------------------------------------------------------------------------------
  // Write: allocate the lowest free tracker entry and data slot, or merge into wr_merge_idx_i
  // ---------------------------------------------------------------------------------------------
  logic [TrkW-1:0]      free_trk;
  logic                 any_trk;
  logic [SlotW-1:0]     free_slot;
  logic                 any_slot;
  logic                 do_alloc;
  logic                 do_merge;
  trk_vec_t             alloc_oh;
  trk_vec_t             resp_oh;
  trk_vec_t             last_oh;
  slot_vec_t            slot_alloc_oh;
  slot_vec_t            slot_merge_oh;
  slot_vec_t            slot_rel_oh;
  logic [SlotW-1:0]     merge_slot;
  logic [SlotW-1:0]     last_slot;
  logic [AXL_WORDS-1:0] word_touched;  // words with at least one byte under the mask
  logic [AXL_WORDS-1:0] word_full;     // words completely under the mask

  axl_prio_enc #(
    .N(NumTrk)
  ) u_trk_enc (
    .req_i  (~valid_q),
    .idx_o  (free_trk),
    .valid_o(any_trk)
  );

  axl_prio_enc #(
    .N(NumWb)
  ) u_slot_enc (
    .req_i  (~slot_used_q),
    .idx_o  (free_slot),
    .valid_o(any_slot)
  );

  assign do_alloc = wr_valid_i && !wr_merge_i && any_trk && any_slot;
  assign do_merge = wr_valid_i && wr_merge_i;

  // AND-OR selections by decoded indices, here and at the W beat read port: a chain of
  // overriding assignments per entry would put one multiplexer per entry in a row on the
  // combinational read path from wb_rd_idx_i to the W data, strobes and poison.
  always_comb begin : slot_of_mux
    merge_slot = '0;
    last_slot  = '0;
    for (int i = 0; i < NumTrk; i++) begin
      merge_slot = merge_slot | ({SlotW{wr_merge_idx_i == AXL_WB_TRK_IDX_W'(i)}} & slot_q[i]);
      last_slot  = last_slot | ({SlotW{wb_rd_idx_i == AXL_WB_TRK_IDX_W'(i)}} & slot_q[i]);
    end
  end

  always_comb begin : entry_decode
    for (int i = 0; i < NumTrk; i++) begin
      alloc_oh[i] = do_alloc && (free_trk == TrkW'(i));
      resp_oh[i]  = wb_resp_valid_i && (wb_resp_i.wb == AXL_WB_TRK_IDX_W'(i));
      last_oh[i]  = wb_rd_last_i && (wb_rd_idx_i == AXL_WB_TRK_IDX_W'(i));
    end
    for (int k = 0; k < NumWb; k++) begin
      slot_alloc_oh[k] = do_alloc && (free_slot == SlotW'(k));
      slot_merge_oh[k] = do_merge && (merge_slot == SlotW'(k));
      slot_rel_oh[k]   = wb_rd_last_i && (last_slot == SlotW'(k));
    end
  end

  always_comb begin : word_masks
    for (int w = 0; w < AXL_WORDS; w++) begin
      word_touched[w] = |wr_mask_i[WordBytes*w +: WordBytes];
      word_full[w]    = &wr_mask_i[WordBytes*w +: WordBytes];
    end
  end

  always_ff @(posedge clk_i) begin : trk_regs
    for (int i = 0; i < NumTrk; i++) begin
      if (alloc_oh[i]) begin
        la_q[i]   <= wr_la_i;
        part_q[i] <= wr_part_i;
        slot_q[i] <= free_slot;
      end
    end
  end

  // A merged word stays poisoned unless the new write covers it completely with good data.
  always_ff @(posedge clk_i) begin : poison_regs
    for (int k = 0; k < NumWb; k++) begin
      if (slot_alloc_oh[k]) begin
        poison_q[k] <= wr_poison_i & word_touched;
      end else if (slot_merge_oh[k]) begin
        poison_q[k] <= (poison_q[k] & ~word_full) | (wr_poison_i & word_touched);
      end
    end
  end

  // Data slots: a column per byte holds the byte and its mask bit. An allocation writes every
  // column (mask bit from the write's mask); a merge writes only the columns of its bytes, with
  // the mask bit set, so the stored mask is the OR of the masks without a read.
  localparam int unsigned ColW = 9;  // data byte and mask bit
  localparam int unsigned RamDepth = (NumWb >= 2) ? NumWb : 2;
  localparam int unsigned RamAw = $clog2(RamDepth);

  logic                                 ram_we;
  logic [AXL_LINE_BYTES-1:0]            ram_wbe;
  logic [SlotW-1:0]                     ram_widx;
  logic [AXL_LINE_BYTES-1:0][ColW-1:0]  ram_wdata;
  logic [AXL_LINE_BYTES-1:0][ColW-1:0]  ram_rdata;
  logic [SlotW-1:0]                     ram_ridx;

  assign ram_we   = do_alloc || do_merge;
  assign ram_wbe  = do_alloc ? '1 : wr_mask_i;
  assign ram_widx = do_alloc ? free_slot : merge_slot;

  always_comb begin : ram_wdata_build
    for (int b = 0; b < AXL_LINE_BYTES; b++) begin
      ram_wdata[b] = {wr_mask_i[b], wr_data_i[8*b+:8]};
    end
  end

  // Read every cycle, the word used in the cycle after: no hold register.
  axl_ram_1r1w #(
    .Width      (AXL_LINE_BYTES * ColW),
    .Depth      (RamDepth),
    .ColW       (ColW),
    .Hold       (1'b0),
    .FlopMaxBits(AXL_BANK_FLOP_MAX_BITS)
  ) u_data_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (1'b1),
    .raddr_i(RamAw'(ram_ridx)),
    .rdata_o(ram_rdata),
    .we_i   (ram_we),
    .wbe_i  (ram_wbe),
    .waddr_i(RamAw'(ram_widx)),
    .wdata_i(ram_wdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Allocation order queue: write-back requests leave in the order the entries were allocated
  // ---------------------------------------------------------------------------------------------
  logic            ord_full;
  logic            ord_empty;
  logic [TrkW-1:0] ord_head;
  logic            wr_hs;
  logic [$clog2(NumTrk+1)-1:0] unused_ord_count;

  axl_fifo #(
    .T    (logic [TrkW-1:0]),
    .Depth(NumTrk)
  ) u_order (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (do_alloc),
    .data_i (free_trk),
    .full_o (ord_full),
    .pop_i  (wr_hs),
    .data_o (ord_head),
    .empty_o(ord_empty),
    .count_o(unused_ord_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Write-back order of one line: a new entry records the older tracker entries of its line
  // that are still valid (they are ahead of it in the order queue, so by the time it reaches the
  // head they are issued and wait for B). The head is not offered until their B responses have
  // freed them, so the memory never holds two write-backs of one line that it could reorder. An
  // entry freed in the cycle of the allocation is not recorded.
  // ---------------------------------------------------------------------------------------------
  trk_vec_t              same_line;
  trk_vec_t [NumTrk-1:0] wait_q;
  trk_vec_t [NumTrk-1:0] wait_d;
  logic                  head_wait;

  always_comb begin : line_match
    for (int j = 0; j < NumTrk; j++) begin
      same_line[j] = valid_q[j] && !resp_oh[j] && (la_q[j] == wr_la_i);
    end
  end

  always_comb begin : wait_next
    for (int i = 0; i < NumTrk; i++) begin
      wait_d[i] = alloc_oh[i] ? same_line : (wait_q[i] & ~resp_oh);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : wait_regs
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_d;
    end
  end

  always_comb begin : head_wait_mux
    head_wait = |wait_q[0];
    for (int i = 1; i < NumTrk; i++) begin
      if (ord_head == TrkW'(i)) begin
        head_wait = |wait_q[i];
      end
    end
  end

  assign mem_wr_valid_o = !ord_empty && !head_wait;
  assign wr_hs          = mem_wr_valid_o && mem_wr_ready_i;

  // ---------------------------------------------------------------------------------------------
  // Issue queue: data slots of issued entries whose last W beat is not yet read, in issue order,
  // which is the order the manager reads them. The RAM reads the slot of the entry at the head
  // after this cycle's last beat, so its word is ready when the manager reads that entry: the
  // next entry's first beat is read no earlier than the cycle after the last beat of the one
  // before, and an entry that reaches an empty queue is read two cycles after its handshake.
  // A slot's data no longer changes once its entry is issued (merges go to unissued entries).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned IssW = axl_w(NumWb);
  localparam int unsigned IssCntW = $clog2(NumWb + 1);

  logic [NumWb-1:0][SlotW-1:0] iss_slot_q;
  logic [IssW-1:0]             iss_rd_q;
  logic [IssW-1:0]             iss_wr_q;
  logic [IssCntW-1:0]          iss_cnt_q;
  logic [IssW-1:0]             iss_rd_next;
  logic [SlotW-1:0]            head_slot;
  logic [SlotW-1:0]            iss_push_slot;

  function automatic logic [IssW-1:0] iss_inc(logic [IssW-1:0] ptr);
    return (ptr == IssW'(NumWb - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign iss_rd_next = iss_inc(iss_rd_q);

  always_comb begin : iss_push_slot_mux
    iss_push_slot = '0;
    for (int i = 0; i < NumTrk; i++) begin
      iss_push_slot = iss_push_slot | ({SlotW{ord_head == TrkW'(i)}} & slot_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : iss_ctrl
    if (!rst_ni) begin
      iss_rd_q  <= '0;
      iss_wr_q  <= '0;
      iss_cnt_q <= '0;
    end else begin
      if (wr_hs) begin
        iss_wr_q <= iss_inc(iss_wr_q);
      end
      if (wb_rd_last_i) begin
        iss_rd_q <= iss_rd_next;
      end
      iss_cnt_q <= iss_cnt_q + IssCntW'(wr_hs) - IssCntW'(wb_rd_last_i);
    end
  end

  always_ff @(posedge clk_i) begin : iss_regs
    if (wr_hs) begin
      iss_slot_q[iss_wr_q] <= iss_push_slot;
    end
  end

  assign head_slot = iss_slot_q[iss_rd_q];
  assign ram_ridx  = (wb_rd_last_i && (iss_cnt_q >= IssCntW'(2))) ? iss_slot_q[iss_rd_next]
                                                                  : head_slot;

  always_comb begin : wr_payload
    mem_wr_o      = '0;
    mem_wr_o.wb   = AXL_WB_TRK_IDX_W'(ord_head);
    mem_wr_o.la   = la_q[0];
    mem_wr_o.part = part_q[0];
    for (int i = 1; i < NumTrk; i++) begin
      if (ord_head == TrkW'(i)) begin
        mem_wr_o.la   = la_q[i];
        mem_wr_o.part = part_q[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry state: tracker valid from allocation to B, issued from the AW handshake to B, data held
  // from allocation to the last W beat read; data slots used from allocation to that beat
  // ---------------------------------------------------------------------------------------------
  always_comb begin : state_next
    for (int i = 0; i < NumTrk; i++) begin
      logic issue_here;
      issue_here  = wr_hs && (ord_head == TrkW'(i));
      valid_d[i]  = (valid_q[i] || alloc_oh[i]) && !resp_oh[i];
      issued_d[i] = (issued_q[i] || issue_here) && !resp_oh[i];
      held_d[i]   = (held_q[i] && !last_oh[i]) || alloc_oh[i];
    end
    slot_used_d = (slot_used_q & ~slot_rel_oh) | slot_alloc_oh;
  end

  always_comb begin : free_cnt_next
    slot_free_d = slot_free_q + CntW'(wb_rd_last_i) - CntW'(do_alloc);
    trk_free_d  = trk_free_q + TrkCntW'(wb_resp_valid_i) - TrkCntW'(do_alloc);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q     <= '0;
      issued_q    <= '0;
      held_q      <= '0;
      slot_used_q <= '0;
      slot_free_q <= NumWbCnt;
      trk_free_q  <= NumTrkCnt;
      err_valid_q <= 1'b0;
    end else begin
      valid_q     <= valid_d;
      issued_q    <= issued_d;
      held_q      <= held_d;
      slot_used_q <= slot_used_d;
      slot_free_q <= slot_free_d;
      trk_free_q  <= trk_free_d;
      err_valid_q <= wb_resp_valid_i && axl_resp_is_err(wb_resp_i.resp);
    end
  end

  // A new write-back needs both a data slot and a tracker entry.
  assign free_cnt_o = (TrkCntW'(slot_free_q) <= trk_free_q) ? slot_free_q : CntW'(trk_free_q);
  assign release_o  = wb_rd_last_i || wb_resp_valid_i;

  // ---------------------------------------------------------------------------------------------
  // Error report: the line address of a write-back answered SLVERR or DECERR
  // ---------------------------------------------------------------------------------------------
  logic [AXL_LA_W-1:0] resp_la;

  always_comb begin : resp_la_mux
    resp_la = la_q[0];
    for (int i = 1; i < NumTrk; i++) begin
      if (wb_resp_i.wb == AXL_WB_TRK_IDX_W'(i)) begin
        resp_la = la_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin : err_regs
    if (wb_resp_valid_i && axl_resp_is_err(wb_resp_i.resp)) begin
      err_la_q <= resp_la;
    end
  end

  assign wb_err_valid_o = err_valid_q;
  assign wb_err_la_o    = err_la_q;

  // ---------------------------------------------------------------------------------------------
  // Registered state outputs, zero above the tracker depth
  // ---------------------------------------------------------------------------------------------
  always_comb begin : state_out
    valid_o  = '0;
    issued_o = '0;
    la_o     = '0;
    for (int i = 0; i < NumTrk; i++) begin
      valid_o[i]  = valid_q[i];
      issued_o[i] = issued_q[i];
      la_o[i]     = la_q[i];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // W beat read port: beat k holds bytes k*MemStrbW and up; poison if any word of it is poisoned
  // ---------------------------------------------------------------------------------------------
  logic [AXL_LINE_W-1:0]     rd_line;
  logic [AXL_LINE_BYTES-1:0] rd_mask;
  logic [AXL_WORDS-1:0]      rd_poison;

  always_comb begin : wb_rd_entry_mux
    for (int b = 0; b < AXL_LINE_BYTES; b++) begin
      rd_line[8*b+:8] = ram_rdata[b][7:0];
      rd_mask[b]      = ram_rdata[b][8];
    end
    rd_poison = '0;
    for (int k = 0; k < NumWb; k++) begin
      rd_poison = rd_poison | ({AXL_WORDS{last_slot == SlotW'(k)}} & poison_q[k]);
    end
  end

  logic [Beats-1:0] rd_beat_oh;

  always_comb begin : wb_rd_beat_mux
    wb_rd_data_o   = '0;
    wb_rd_strb_o   = '0;
    wb_rd_poison_o = 1'b0;
    for (int k = 0; k < Beats; k++) begin
      rd_beat_oh[k]  = (wb_rd_beat_i == AXL_BEAT_IDX_W'(k));
      wb_rd_data_o   = wb_rd_data_o | ({MemDataW{rd_beat_oh[k]}} & rd_line[MemDataW*k+:MemDataW]);
      wb_rd_strb_o   = wb_rd_strb_o | ({MemStrbW{rd_beat_oh[k]}} & rd_mask[MemStrbW*k+:MemStrbW]);
      wb_rd_poison_o = wb_rd_poison_o ||
                       (rd_beat_oh[k] && (|rd_poison[WordsPerBeat*k+:WordsPerBeat]));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic merge_ok;
  logic resp_ok;
  logic head_ok;
  logic last_ok;
  logic head_line_free;   // no issued entry holds the line of the head
  logic issued_unique;    // no two issued entries hold one line
  logic [CntW-1:0] slot_pop;

  axl_popcount #(
    .N(NumWb)
  ) u_slot_pop (
    .vec_i  (~slot_used_q),
    .count_o(slot_pop[axl_log2(NumWb+1)-1:0])
  );
  if (CntW > axl_log2(NumWb + 1)) begin : g_pop_pad
    assign slot_pop[CntW-1:axl_log2(NumWb+1)] = '0;
  end

  always_comb begin : chk_terms
    merge_ok       = 1'b0;
    resp_ok        = 1'b0;
    head_ok        = 1'b0;
    last_ok        = 1'b0;
    head_line_free = 1'b1;
    issued_unique  = 1'b1;
    for (int i = 0; i < NumTrk; i++) begin
      if (valid_q[i] && issued_q[i] && (la_q[i] == mem_wr_o.la)) begin
        head_line_free = 1'b0;
      end
      for (int j = i + 1; j < NumTrk; j++) begin
        if (issued_q[i] && issued_q[j] && (la_q[i] == la_q[j])) begin
          issued_unique = 1'b0;
        end
      end
      if (wr_merge_idx_i == AXL_WB_TRK_IDX_W'(i)) begin
        merge_ok = valid_q[i] && !issued_q[i] && held_q[i] && (la_q[i] == wr_la_i);
      end
      if (wb_resp_i.wb == AXL_WB_TRK_IDX_W'(i)) begin
        resp_ok = valid_q[i] && issued_q[i] && !held_q[i];
      end
      if (wb_rd_idx_i == AXL_WB_TRK_IDX_W'(i)) begin
        last_ok = valid_q[i] && issued_q[i] && held_q[i];
      end
      if (ord_head == TrkW'(i)) begin
        head_ok = valid_q[i] && !issued_q[i] && held_q[i];
      end
    end
  end

  logic [SlotW-1:0] ram_ridx_q;  // slot of the RAM word at the read port

  always_ff @(posedge clk_i) begin : ram_ridx_reg
    ram_ridx_q <= ram_ridx;
  end

  `AXL_ASSERT(a_alloc_not_full, (wr_valid_i && !wr_merge_i) |-> any_trk && any_slot, clk_i, rst_ni)
  `AXL_ASSERT(a_iss_nonempty, wb_rd_last_i |-> iss_cnt_q != '0, clk_i, rst_ni)
  `AXL_ASSERT(a_iss_room, wr_hs |-> iss_cnt_q < IssCntW'(NumWb), clk_i, rst_ni)
  `AXL_ASSERT(a_rd_head, wb_rd_last_i |-> (last_slot == head_slot) && (ram_ridx_q == head_slot),
              clk_i, rst_ni)
  `AXL_ASSERT(a_merge_unissued, do_merge |-> merge_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_resp_issued, wb_resp_valid_i |-> resp_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_last_held, wb_rd_last_i |-> last_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_head_unissued, mem_wr_valid_o |-> head_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_order_room, do_alloc |-> !ord_full, clk_i, rst_ni)
  `AXL_ASSERT(a_issue_line_free, mem_wr_valid_o |-> head_line_free, clk_i, rst_ni)
  `AXL_ASSERT(a_issued_unique, issued_unique, clk_i, rst_ni)
  `AXL_ASSERT(a_free_cnt_range, slot_free_q <= NumWbCnt && trk_free_q <= NumTrkCnt, clk_i, rst_ni)
  `AXL_ASSERT(a_slot_cnt_match, slot_free_q == slot_pop, clk_i, rst_ni)
  `AXL_ASSERT(a_wr_stable, mem_wr_valid_o && !mem_wr_ready_i |=> $stable(mem_wr_o)
                           && mem_wr_valid_o, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_alloc_onehot, alloc_oh, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {wr_valid_i, wb_resp_valid_i, wb_rd_last_i, mem_wr_ready_i},
                    clk_i, rst_ni)
`endif

endmodule
