// -----------------------------------------------------------------------------------------------
// axl_evict_buf -- eviction and write-back buffer of one bank.
// Function : Cfg.num_wb entries, each a line to be written to memory: line address, partition,
//            512 data bits, byte mask and a poison bit per 64-bit word. A write allocates the
//            lowest free entry, or merges its bytes into a valid entry that is not yet issued.
//            Entries are offered to the memory-side manager in allocation order; the AW
//            handshake marks an entry issued (no more merges), its B response frees it. An entry
//            is not offered while an older entry of its line is still valid (issued, B pending),
//            so two write-backs of one line are never outstanding together. The manager reads W
//            beats through a combinational (index, beat) port.
// Latency  : an allocated entry is offered the cycle after the write, or the cycle after the
//            B response of the last older entry of its line; valid_o, la_o, issued_o and
//            free_cnt_o are registers; an entry frees the cycle after its B response;
//            wb_err_valid_o follows an error B response by one cycle.
// Handshake: mem_wr valid/ready, valid and payload from the order queue head registers;
//            wr_valid_i, wb_resp_valid_i one-cycle pulses (always accepted). The bank reserves
//            an entry before it writes a new one, and merges only into an unissued entry.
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
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // state, registered
  output logic [AXL_WB_IDX_W:0]               free_cnt_o,     // free entries
  output logic [AXL_MAX_WB-1:0]               valid_o,        // entries in use
  output logic [AXL_MAX_WB-1:0][AXL_LA_W-1:0] la_o,           // their line addresses
  output logic [AXL_MAX_WB-1:0]               issued_o,       // AW sent, B not yet received
  // write from S4: allocate a new entry, or merge into an entry not yet issued
  input  logic                                wr_valid_i,
  input  logic                                wr_merge_i,
  input  logic [AXL_WB_IDX_W-1:0]             wr_merge_idx_i,
  input  logic [AXL_LA_W-1:0]                 wr_la_i,
  input  logic [AXL_PART_W-1:0]               wr_part_i,
  input  logic [AXL_LINE_W-1:0]               wr_data_i,
  input  logic [AXL_LINE_BYTES-1:0]           wr_mask_i,
  input  logic [AXL_WORDS-1:0]                wr_poison_i,    // words with uncorrectable data
  // write-back requests to the manager, oldest first (valid/ready)
  output logic                                mem_wr_valid_o,
  output axl_mem_wr_t                         mem_wr_o,
  input  logic                                mem_wr_ready_i,
  // W beat read port of the manager (combinational)
  input  logic [AXL_WB_IDX_W-1:0]             wb_rd_idx_i,
  input  logic [AXL_BEAT_IDX_W-1:0]           wb_rd_beat_i,
  output logic [Cfg.mem_data_w-1:0]           wb_rd_data_o,
  output logic [Cfg.mem_data_w/8-1:0]         wb_rd_strb_o,
  output logic                                wb_rd_poison_o,
  // B responses of write-backs (always accepted)
  input  logic                                wb_resp_valid_i,
  input  axl_wb_resp_t                        wb_resp_i,
  // downstream error on a write-back (pulse, with the line)
  output logic                                wb_err_valid_o,
  output logic [AXL_LA_W-1:0]                 wb_err_la_o
);

  localparam int unsigned NumWb = Cfg.num_wb;
  localparam int unsigned MemDataW = Cfg.mem_data_w;
  localparam int unsigned MemStrbW = MemDataW / 8;
  localparam int unsigned Beats = axl_mem_beats(Cfg);
  localparam int unsigned WordsPerBeat = MemDataW / AXL_WORD_W;
  localparam int unsigned WordBytes = AXL_WORD_W / 8;
  localparam int unsigned IdxW = axl_w(NumWb);
  localparam int unsigned CntW = AXL_WB_IDX_W + 1;
  localparam logic [CntW-1:0] NumWbCnt = CntW'(NumWb);

  `AXL_ELAB_CHECK(g_chk_wb, (NumWb >= 1) && (NumWb <= AXL_MAX_WB),
                  "axl_evict_buf: num_wb must be 1 to 8")
  `AXL_ELAB_CHECK(g_chk_mdw, (MemDataW == 64) || (MemDataW == 128),
                  "axl_evict_buf: mem_data_w must be 64 or 128")
  `AXL_ELAB_CHECK(g_chk_beats, Beats <= AXL_MAX_BEATS,
                  "axl_evict_buf: too many manager beats a line")

  typedef logic [NumWb-1:0] wb_vec_t;

  // Control (reset)
  wb_vec_t                              valid_q;
  wb_vec_t                              valid_d;
  wb_vec_t                              issued_q;
  wb_vec_t                              issued_d;
  logic [CntW-1:0]                      free_cnt_q;
  logic [CntW-1:0]                      free_cnt_d;
  logic                                 err_valid_q;
  // Datapath (written with enables)
  logic [NumWb-1:0][AXL_LA_W-1:0]       la_q;
  logic [NumWb-1:0][AXL_PART_W-1:0]     part_q;
  logic [NumWb-1:0][AXL_LINE_W-1:0]     data_q;
  logic [NumWb-1:0][AXL_LINE_BYTES-1:0] mask_q;
  logic [NumWb-1:0][AXL_WORDS-1:0]      poison_q;
  logic [AXL_LA_W-1:0]                  err_la_q;

  // ---------------------------------------------------------------------------------------------
  // Write: allocate the lowest free entry, or merge into wr_merge_idx_i
  // ---------------------------------------------------------------------------------------------
  logic [IdxW-1:0]      free_idx;
  logic                 any_free;
  logic                 do_alloc;
  logic                 do_merge;
  wb_vec_t              alloc_oh;
  wb_vec_t              merge_oh;
  wb_vec_t              resp_oh;
  logic [AXL_WORDS-1:0] word_touched;  // words with at least one byte under the mask
  logic [AXL_WORDS-1:0] word_full;     // words completely under the mask

  axl_prio_enc #(
    .N(NumWb)
  ) u_free_enc (
    .req_i  (~valid_q),
    .idx_o  (free_idx),
    .valid_o(any_free)
  );

  assign do_alloc = wr_valid_i && !wr_merge_i && any_free;
  assign do_merge = wr_valid_i && wr_merge_i;

  always_comb begin : entry_decode
    for (int i = 0; i < NumWb; i++) begin
      alloc_oh[i] = do_alloc && (free_idx == IdxW'(i));
      merge_oh[i] = do_merge && (wr_merge_idx_i == AXL_WB_IDX_W'(i));
      resp_oh[i]  = wb_resp_valid_i && (wb_resp_i.wb == AXL_WB_IDX_W'(i));
    end
  end

  always_comb begin : word_masks
    for (int w = 0; w < AXL_WORDS; w++) begin
      word_touched[w] = |wr_mask_i[WordBytes*w +: WordBytes];
      word_full[w]    = &wr_mask_i[WordBytes*w +: WordBytes];
    end
  end

  // A merged word stays poisoned unless the new write covers it completely with good data.
  always_ff @(posedge clk_i) begin : data_regs
    for (int i = 0; i < NumWb; i++) begin
      if (alloc_oh[i]) begin
        la_q[i]     <= wr_la_i;
        part_q[i]   <= wr_part_i;
        data_q[i]   <= wr_data_i;
        mask_q[i]   <= wr_mask_i;
        poison_q[i] <= wr_poison_i & word_touched;
      end else if (merge_oh[i]) begin
        for (int b = 0; b < AXL_LINE_BYTES; b++) begin
          if (wr_mask_i[b]) begin
            data_q[i][8*b+:8] <= wr_data_i[8*b+:8];
          end
        end
        mask_q[i]   <= mask_q[i] | wr_mask_i;
        poison_q[i] <= (poison_q[i] & ~word_full) | (wr_poison_i & word_touched);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Allocation order queue: write-back requests leave in the order the entries were allocated
  // ---------------------------------------------------------------------------------------------
  logic            ord_full;
  logic            ord_empty;
  logic [IdxW-1:0] ord_head;
  logic            wr_hs;
  logic [$clog2(NumWb+1)-1:0] unused_ord_count;

  axl_fifo #(
    .T    (logic [IdxW-1:0]),
    .Depth(NumWb)
  ) u_order (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (do_alloc),
    .data_i (free_idx),
    .full_o (ord_full),
    .pop_i  (wr_hs),
    .data_o (ord_head),
    .empty_o(ord_empty),
    .count_o(unused_ord_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Write-back order of one line: a new entry records the older entries of its line that are
  // still valid (they are ahead of it in the order queue, so by the time it reaches the head
  // they are issued and wait for B). The head is not offered until their B responses have freed
  // them, so the memory never holds two write-backs of one line that it could reorder. An entry
  // freed in the cycle of the allocation is not recorded.
  // ---------------------------------------------------------------------------------------------
  wb_vec_t              same_line;
  wb_vec_t [NumWb-1:0]  wait_q;
  wb_vec_t [NumWb-1:0]  wait_d;
  logic                 head_wait;

  always_comb begin : line_match
    for (int j = 0; j < NumWb; j++) begin
      same_line[j] = valid_q[j] && !resp_oh[j] && (la_q[j] == wr_la_i);
    end
  end

  always_comb begin : wait_next
    for (int i = 0; i < NumWb; i++) begin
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
    for (int i = 1; i < NumWb; i++) begin
      if (ord_head == IdxW'(i)) begin
        head_wait = |wait_q[i];
      end
    end
  end

  assign mem_wr_valid_o = !ord_empty && !head_wait;
  assign wr_hs          = mem_wr_valid_o && mem_wr_ready_i;

  always_comb begin : wr_payload
    mem_wr_o      = '0;
    mem_wr_o.wb   = AXL_WB_IDX_W'(ord_head);
    mem_wr_o.la   = la_q[0];
    mem_wr_o.part = part_q[0];
    for (int i = 1; i < NumWb; i++) begin
      if (ord_head == IdxW'(i)) begin
        mem_wr_o.la   = la_q[i];
        mem_wr_o.part = part_q[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry state: valid from allocation to B, issued from the AW handshake to B
  // ---------------------------------------------------------------------------------------------
  always_comb begin : state_next
    for (int i = 0; i < NumWb; i++) begin
      logic issue_here;
      issue_here  = wr_hs && (ord_head == IdxW'(i));
      valid_d[i]  = (valid_q[i] || alloc_oh[i]) && !resp_oh[i];
      issued_d[i] = (issued_q[i] || issue_here) && !resp_oh[i];
    end
  end

  always_comb begin : free_cnt_next
    free_cnt_d = free_cnt_q;
    if (do_alloc && !wb_resp_valid_i) begin
      free_cnt_d = free_cnt_q - 1'b1;
    end else if (wb_resp_valid_i && !do_alloc) begin
      free_cnt_d = free_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q     <= '0;
      issued_q    <= '0;
      free_cnt_q  <= NumWbCnt;
      err_valid_q <= 1'b0;
    end else begin
      valid_q     <= valid_d;
      issued_q    <= issued_d;
      free_cnt_q  <= free_cnt_d;
      err_valid_q <= wb_resp_valid_i && axl_resp_is_err(wb_resp_i.resp);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error report: the line address of a write-back answered SLVERR or DECERR
  // ---------------------------------------------------------------------------------------------
  logic [AXL_LA_W-1:0] resp_la;

  always_comb begin : resp_la_mux
    resp_la = la_q[0];
    for (int i = 1; i < NumWb; i++) begin
      if (wb_resp_i.wb == AXL_WB_IDX_W'(i)) begin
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
  // Registered state outputs, zero above num_wb
  // ---------------------------------------------------------------------------------------------
  always_comb begin : state_out
    free_cnt_o = free_cnt_q;
    valid_o    = '0;
    issued_o   = '0;
    la_o       = '0;
    for (int i = 0; i < NumWb; i++) begin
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
    rd_line   = data_q[0];
    rd_mask   = mask_q[0];
    rd_poison = poison_q[0];
    for (int i = 1; i < NumWb; i++) begin
      if (wb_rd_idx_i == AXL_WB_IDX_W'(i)) begin
        rd_line   = data_q[i];
        rd_mask   = mask_q[i];
        rd_poison = poison_q[i];
      end
    end
  end

  always_comb begin : wb_rd_beat_mux
    wb_rd_data_o   = rd_line[MemDataW-1:0];
    wb_rd_strb_o   = rd_mask[MemStrbW-1:0];
    wb_rd_poison_o = |rd_poison[WordsPerBeat-1:0];
    for (int k = 1; k < Beats; k++) begin
      if (wb_rd_beat_i == AXL_BEAT_IDX_W'(k)) begin
        wb_rd_data_o   = rd_line[MemDataW*k +: MemDataW];
        wb_rd_strb_o   = rd_mask[MemStrbW*k +: MemStrbW];
        wb_rd_poison_o = |rd_poison[WordsPerBeat*k +: WordsPerBeat];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic merge_ok;
  logic resp_ok;
  logic head_ok;
  logic head_line_free;   // no issued entry holds the line of the head
  logic issued_unique;    // no two issued entries hold one line

  always_comb begin : chk_terms
    merge_ok       = 1'b0;
    resp_ok        = 1'b0;
    head_ok        = 1'b0;
    head_line_free = 1'b1;
    issued_unique  = 1'b1;
    for (int i = 0; i < NumWb; i++) begin
      if (valid_q[i] && issued_q[i] && (la_q[i] == mem_wr_o.la)) begin
        head_line_free = 1'b0;
      end
      for (int j = i + 1; j < NumWb; j++) begin
        if (issued_q[i] && issued_q[j] && (la_q[i] == la_q[j])) begin
          issued_unique = 1'b0;
        end
      end
      if (wr_merge_idx_i == AXL_WB_IDX_W'(i)) begin
        merge_ok = valid_q[i] && !issued_q[i] && (la_q[i] == wr_la_i);
      end
      if (wb_resp_i.wb == AXL_WB_IDX_W'(i)) begin
        resp_ok = valid_q[i] && issued_q[i];
      end
      if (ord_head == IdxW'(i)) begin
        head_ok = valid_q[i] && !issued_q[i];
      end
    end
  end

  `AXL_ASSERT(a_alloc_not_full, (wr_valid_i && !wr_merge_i) |-> any_free, clk_i, rst_ni)
  `AXL_ASSERT(a_merge_unissued, do_merge |-> merge_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_resp_issued, wb_resp_valid_i |-> resp_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_head_unissued, mem_wr_valid_o |-> head_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_order_room, do_alloc |-> !ord_full, clk_i, rst_ni)
  `AXL_ASSERT(a_issue_line_free, mem_wr_valid_o |-> head_line_free, clk_i, rst_ni)
  `AXL_ASSERT(a_issued_unique, issued_unique, clk_i, rst_ni)
  `AXL_ASSERT(a_free_cnt_range, free_cnt_q <= NumWbCnt, clk_i, rst_ni)
  `AXL_ASSERT(a_wr_stable, mem_wr_valid_o && !mem_wr_ready_i |=> $stable(mem_wr_o)
                           && mem_wr_valid_o, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_alloc_onehot, alloc_oh, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {wr_valid_i, wb_resp_valid_i, mem_wr_ready_i}, clk_i, rst_ni)
`endif

endmodule
