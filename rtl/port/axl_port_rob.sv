// -----------------------------------------------------------------------------------------------
// axl_port_rob -- read reorder buffer and R channel of the port front end.
// Function : 32 line slots in one 1R1W RAM of half lines ({slot, half} addressed). A slot is
//            allocated when its line request issues (or when an error item is answered) and
//            holds the beat layout of its part of the burst; the response crossbar writes a half
//            line per cycle and sets the half's valid bit and response. R order within an ID is
//            kept by a predecessor link per slot (the youngest earlier slot of the same ID); a
//            slot may start once its predecessor has handed out its last beat. A cursor walks
//            the started slot beat by beat; each beat comes from the RAM (read planned a cycle
//            ahead), from the half arriving on rdata_i (bypass, same cycle), or from a register.
//            A slot is freed when its last beat has left on R and both halves have arrived.
// Latency  : a half arriving for the beat that is next on R, with R idle, is shown on R in the
//            same cycle; later beats follow at one per cycle.
// Handshake: R valid/ready; valid and payload are held until ready (a stalled beat moves into
//            the output register). rdata_i is always accepted.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_port_rob
  import axl_pkg::*;
#(
  parameter axl_cfg_t    Cfg     = AXL_CFG_GATEWAY,
  parameter int unsigned PortIdx = 0
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // slot allocation (from the read side)
  output logic                        free_avail_o,
  output logic [AXL_ROB_IDX_W-1:0]    free_idx_o,
  input  logic                        alloc_i,
  input  logic [AXL_ID_W-1:0]         alloc_id_i,
  input  logic [AXL_OFFSET_W-1:0]     alloc_off_i,
  input  logic [AXL_SIZE_W-1:0]       alloc_size_i,
  input  logic [AXL_OFFSET_W-1:0]     alloc_wmask_i,
  input  logic [AXL_OFFSET_W:0]       alloc_nbeats_i,
  input  logic                        alloc_last_i,
  input  axl_resp_e                   alloc_err_i,
  // read data from the response crossbar (always accepted)
  input  logic                        rdata_valid_i,
  input  axl_rdata_t                  rdata_i,
  // AXI4 read data channel
  output logic                        s_rvalid_o,
  input  logic                        s_rready_i,
  output logic [AXL_ID_W-1:0]         s_rid_o,
  output logic [Cfg.port_data_w-1:0]  s_rdata_o,
  output axl_resp_e                   s_rresp_o,
  output logic                        s_rlast_o
);

  localparam int unsigned Slots = AXL_ROB_SLOTS;
  localparam int unsigned SlotW = AXL_ROB_IDX_W;
  localparam int unsigned Ids = 1 << AXL_ID_W;
  localparam int unsigned DW = Cfg.port_data_w;
  localparam int unsigned BusBits = $clog2(DW / 8);  // byte bits of a beat
  localparam int unsigned WordW = AXL_OFFSET_W - 1 - BusBits;  // beat index in a half
  localparam int unsigned RamAW = SlotW + 1;
  localparam int unsigned CntW = AXL_OFFSET_W + 1;
  localparam int unsigned HalfBit = AXL_OFFSET_W - 1;
  localparam int unsigned Halves = 2;  // half lines of a slot

  `AXL_ELAB_CHECK(g_chk_dw, (DW == 64) || (DW == 128), "axl_port_rob: data width 64 or 128")

  typedef logic [AXL_OFFSET_W-1:0] off_t;

  // Offset of the beat after off: size-aligned step, wrapped inside wmask.
  function automatic off_t next_off(off_t off, logic [AXL_SIZE_W-1:0] size, off_t wmask);
    off_t step;
    off_t inc;
    step = off_t'(1) << size;
    inc  = (off & ~(step - 1'b1)) + step;
    return (off & ~wmask) | (inc & wmask);
  endfunction

  function automatic logic [DW-1:0] beat_of(logic [AXL_HALF_W-1:0] half, logic [WordW-1:0] word);
    return half[word*DW+:DW];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------------------------
  logic [Slots-1:0]                 used_q;       // allocated
  logic [Slots-1:0]                 started_q;    // taken by the cursor
  logic [Slots-1:0]                 pred_v_q;     // an earlier slot of the ID is not finished
  logic [Slots-1:0]                 rdone_q;      // last beat has left on R
  logic [Slots-1:0][Halves-1:0]     hv_q;         // half valid
  logic [Slots-1:0][Halves-1:0][AXL_RESP_W-1:0] hresp_q;  // response per half
  logic [Slots-1:0][SlotW-1:0]      pred_q;
  logic [Slots-1:0][AXL_ID_W-1:0]   id_q;
  logic [Slots-1:0][AXL_OFFSET_W-1:0] off_q;
  logic [Slots-1:0][AXL_SIZE_W-1:0] size_q;
  logic [Slots-1:0][AXL_OFFSET_W-1:0] wmask_q;
  logic [Slots-1:0][CntW-1:0]       nb_q;
  logic [Slots-1:0]                 lastb_q;      // holds the last beat of the burst
  logic [Slots-1:0][AXL_RESP_W-1:0] err_q;        // non-OKAY: no data, beats carry this code
  logic [Ids-1:0]                   tail_v_q;     // youngest unfinished slot of each ID
  logic [Ids-1:0][SlotW-1:0]        tail_q;

  // ---------------------------------------------------------------------------------------------
  // Cursor and output register
  // ---------------------------------------------------------------------------------------------
  logic                     cur_v_q;
  logic [SlotW-1:0]         cur_slot_q;
  off_t                     cur_off_q;
  logic [CntW-1:0]          cur_left_q;
  logic                     p_v_q;          // a beat is held for R
  logic                     p_ram_q;        // its data is at the RAM output
  logic [WordW-1:0]         p_word_q;
  logic [DW-1:0]            p_data_q;
  axl_resp_e                p_resp_q;
  logic [AXL_ID_W-1:0]      p_id_q;
  logic                     p_rlast_q;
  logic                     p_slast_q;      // last beat of its slot
  logic [SlotW-1:0]         p_slot_q;

  // ---------------------------------------------------------------------------------------------
  // Slot selection: round-robin among startable slots whose first half is stored; a half that
  // arrives for a startable slot while the cursor is idle is taken directly (bypass).
  // ---------------------------------------------------------------------------------------------
  logic [Slots-1:0] startable;
  logic [Slots-1:0] arb_req;
  logic [Slots-1:0] arb_gnt;
  logic [SlotW-1:0] arb_idx;
  logic             arb_valid;
  logic             arb_take;
  logic [SlotW-1:0] rs;              // slot of the arriving half
  logic             direct_ok;
  logic             sel_valid;
  logic [SlotW-1:0] sel_idx;

  always_comb begin : start_cond
    for (int s = 0; s < Slots; s++) begin
      // With the cursor busy, a successor of the cursor's slot may be chosen to follow it.
      startable[s] = used_q[s] && !started_q[s] &&
                     (!pred_v_q[s] || (cur_v_q && (pred_q[s] == cur_slot_q)));
      arb_req[s]   = startable[s] && ((err_q[s] != AXL_RESP_OKAY) || hv_q[s][off_q[s][HalfBit]]);
    end
  end

  axl_rr_arb #(
    .N(Slots)
  ) u_sel_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (arb_req),
    .advance_i(arb_take),
    .gnt_o    (arb_gnt),
    .gnt_idx_o(arb_idx),
    .valid_o  (arb_valid)
  );

  assign rs        = rdata_i.rob_slot;
  assign direct_ok = !cur_v_q && rdata_valid_i && startable[rs] && (err_q[rs] == AXL_RESP_OKAY) &&
                     (off_q[rs][HalfBit] == rdata_i.half);
  assign sel_valid = direct_ok || arb_valid;
  assign sel_idx   = direct_ok ? rs : arb_idx;

  // ---------------------------------------------------------------------------------------------
  // Next beat (nb): the cursor's, or the first beat of the selected slot
  // ---------------------------------------------------------------------------------------------
  logic                 nb_v;
  logic [SlotW-1:0]     nb_slot;
  off_t                 nb_off;
  logic [CntW-1:0]      nb_left;
  logic [AXL_SIZE_W-1:0] nb_size;
  off_t                 nb_wmask;
  logic [AXL_ID_W-1:0]  nb_id;
  logic                 nb_lastb;
  logic [AXL_RESP_W-1:0] nb_err;
  logic                 nb_arr;         // its half is arriving now
  logic                 bypass;
  logic                 shown;
  logic                 fire;
  logic                 free_next;
  logic                 pb_v;           // beat to plan into the output register
  off_t                 pb_off;
  logic [CntW-1:0]      pb_left;
  logic                 pb_ram;
  logic                 pb_arr;
  logic                 plan;
  logic                 consumed;       // at least one beat of nb's slot consumed
  off_t                 after_off;
  logic [CntW-1:0]      after_left;
  logic                 finish;         // nb's slot hands out its last beat this cycle
  logic                 fire_slast;     // R handshake of a slot's last beat
  logic [SlotW-1:0]     fire_slot;
  logic [DW-1:0]        ram_beat;
  logic [AXL_HALF_W-1:0] ram_rdata;
  logic [DW-1:0]        byp_beat;
  logic [DW-1:0]        shown_data;

  assign nb_v     = cur_v_q || sel_valid;
  assign nb_slot  = cur_v_q ? cur_slot_q : sel_idx;
  assign nb_off   = cur_v_q ? cur_off_q : off_q[sel_idx];
  assign nb_left  = cur_v_q ? cur_left_q : nb_q[sel_idx];
  assign nb_size  = size_q[nb_slot];
  assign nb_wmask = wmask_q[nb_slot];
  assign nb_id    = id_q[nb_slot];
  assign nb_lastb = lastb_q[nb_slot];
  assign nb_err   = err_q[nb_slot];

  assign nb_arr = cur_v_q ? (rdata_valid_i && (rs == cur_slot_q) && (nb_err == AXL_RESP_OKAY) &&
                             (rdata_i.half == cur_off_q[HalfBit])) :
                            direct_ok;
  assign bypass = !p_v_q && nb_arr;
  assign shown  = p_v_q || bypass;
  assign fire   = shown && s_rready_i;
  assign free_next = !shown || fire;

  always_comb begin : plan_beat
    if (bypass) begin
      pb_v    = (nb_left > CntW'(1));
      pb_off  = next_off(nb_off, nb_size, nb_wmask);
      pb_left = nb_left - 1'b1;
    end else begin
      pb_v    = nb_v;
      pb_off  = nb_off;
      pb_left = nb_left;
    end
    pb_ram = pb_v && ((nb_err != AXL_RESP_OKAY) || hv_q[nb_slot][pb_off[HalfBit]]);
    pb_arr = pb_v && (nb_err == AXL_RESP_OKAY) && rdata_valid_i && (rs == nb_slot) &&
             (rdata_i.half == pb_off[HalfBit]);
    plan   = free_next && (pb_ram || pb_arr);
    if (plan) begin
      after_off  = next_off(pb_off, nb_size, nb_wmask);
      after_left = pb_left - 1'b1;
    end else begin
      after_off  = pb_off;
      after_left = pb_left;
    end
  end

  assign consumed = bypass || plan;
  assign finish   = nb_v && ((bypass && (nb_left == CntW'(1))) ||
                             (plan && (pb_left == CntW'(1))));
  assign arb_take = (!cur_v_q && !direct_ok && consumed) || (cur_v_q && finish && arb_valid);

  // ---------------------------------------------------------------------------------------------
  // RAM: half lines written from rdata_i, one half read a cycle for the planned beat
  // ---------------------------------------------------------------------------------------------
  logic             ram_re;
  logic [RamAW-1:0] ram_raddr;

  assign ram_re    = plan && pb_ram && (nb_err == AXL_RESP_OKAY);
  assign ram_raddr = {nb_slot, pb_off[HalfBit]};

  axl_ram_1r1w #(
    .Width(AXL_HALF_W),
    .Depth(2 * Slots),
    .ColW (AXL_HALF_W)
  ) u_ram (
    .clk_i  (clk_i),
    .re_i   (ram_re),
    .raddr_i(ram_raddr),
    .rdata_o(ram_rdata),
    .we_i   (rdata_valid_i),
    .wbe_i  (1'b1),
    .waddr_i({rs, rdata_i.half}),
    .wdata_i(rdata_i.data)
  );

  // ---------------------------------------------------------------------------------------------
  // R channel
  // ---------------------------------------------------------------------------------------------
  assign ram_beat = beat_of(ram_rdata, p_word_q);
  assign byp_beat = beat_of(rdata_i.data, nb_off[HalfBit-1:BusBits]);

  always_comb begin : r_out
    if (p_v_q) begin
      shown_data = p_ram_q ? ram_beat : p_data_q;
      s_rid_o    = p_id_q;
      s_rresp_o  = p_resp_q;
      s_rlast_o  = p_rlast_q;
    end else begin
      shown_data = byp_beat;
      s_rid_o    = nb_id;
      s_rresp_o  = rdata_i.resp;
      s_rlast_o  = nb_lastb && (nb_left == CntW'(1));
    end
    // Nothing but zeros leaves while R is idle.
    if (!shown) begin
      shown_data = '0;
      s_rid_o    = '0;
      s_rresp_o  = AXL_RESP_OKAY;
      s_rlast_o  = 1'b0;
    end
  end

  assign s_rvalid_o = shown;
  assign s_rdata_o  = shown_data;
  assign fire_slast = fire && (p_v_q ? p_slast_q : (nb_left == CntW'(1)));
  assign fire_slot  = p_v_q ? p_slot_q : nb_slot;

  // ---------------------------------------------------------------------------------------------
  // Output register and cursor registers
  // ---------------------------------------------------------------------------------------------
  logic p_load_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      p_v_q <= 1'b0;
    end else begin
      p_v_q <= plan || (shown && !fire);
    end
  end

  assign p_load_data = plan ? !(pb_ram && (nb_err == AXL_RESP_OKAY)) : (shown && !fire);

  always_ff @(posedge clk_i) begin : p_data
    if (plan) begin
      p_ram_q   <= pb_ram && (nb_err == AXL_RESP_OKAY);
      p_word_q  <= pb_off[HalfBit-1:BusBits];
      p_id_q    <= nb_id;
      p_rlast_q <= nb_lastb && (pb_left == CntW'(1));
      p_slast_q <= (pb_left == CntW'(1));
      p_slot_q  <= nb_slot;
      if (nb_err != AXL_RESP_OKAY) begin
        p_resp_q <= axl_resp_e'(nb_err);
      end else if (pb_ram) begin
        p_resp_q <= axl_resp_e'(hresp_q[nb_slot][pb_off[HalfBit]]);
      end else begin
        p_resp_q <= rdata_i.resp;
      end
    end else if (shown && !fire) begin
      // Stalled: keep the shown beat in the register.
      p_ram_q   <= 1'b0;
      p_id_q    <= s_rid_o;
      p_rlast_q <= s_rlast_o;
      p_resp_q  <= s_rresp_o;
      p_slast_q <= p_v_q ? p_slast_q : (nb_left == CntW'(1));
      p_slot_q  <= fire_slot;
    end
    if (p_load_data) begin
      if (plan) begin
        p_data_q <= (nb_err != AXL_RESP_OKAY) ? '0 :
          beat_of(rdata_i.data, pb_off[HalfBit-1:BusBits]);
      end else begin
        p_data_q <= shown_data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : cur_ctrl
    if (!rst_ni) begin
      cur_v_q <= 1'b0;
    end else if (finish) begin
      cur_v_q <= cur_v_q && arb_valid;
    end else if (consumed) begin
      cur_v_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin : cur_data
    if (finish) begin
      cur_slot_q <= arb_idx;
      cur_off_q  <= off_q[arb_idx];
      cur_left_q <= nb_q[arb_idx];
    end else if (consumed) begin
      cur_slot_q <= nb_slot;
      cur_off_q  <= after_off;
      cur_left_q <= after_left;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot allocation, start, predecessor release and free
  // ---------------------------------------------------------------------------------------------
  logic             start_ev;
  logic [SlotW-1:0] start_idx;
  logic [SlotW-1:0] alloc_idx;
  logic             alloc_pred_v;
  logic [SlotW-1:0] alloc_tail;

  axl_prio_enc #(
    .N(Slots)
  ) u_free_enc (
    .req_i  (~used_q),
    .idx_o  (alloc_idx),
    .valid_o(free_avail_o)
  );

  assign free_idx_o = alloc_idx;
  assign start_ev   = (!cur_v_q && consumed) || (cur_v_q && finish && arb_valid);
  assign start_idx  = cur_v_q ? arb_idx : sel_idx;
  assign alloc_tail = tail_q[alloc_id_i];
  // The predecessor is the ID's youngest slot unless it hands out its last beat now.
  assign alloc_pred_v = tail_v_q[alloc_id_i] && !(finish && (nb_slot == alloc_tail));

  logic [Slots-1:0]      rdone_n;
  logic [Slots-1:0][Halves-1:0] hv_n;

  always_comb begin : slot_events
    for (int s = 0; s < Slots; s++) begin
      rdone_n[s] = rdone_q[s] || (fire_slast && (fire_slot == SlotW'(s)));
      hv_n[s]    = hv_q[s];
      if (rdata_valid_i && (rs == SlotW'(s))) begin
        hv_n[s][rdata_i.half] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : slot_ctrl
    if (!rst_ni) begin
      used_q    <= '0;
      started_q <= '0;
      pred_v_q  <= '0;
      rdone_q   <= '0;
      hv_q      <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (alloc_i && (alloc_idx == SlotW'(s))) begin
          used_q[s]    <= 1'b1;
          started_q[s] <= 1'b0;
          pred_v_q[s]  <= alloc_pred_v;
          rdone_q[s]   <= 1'b0;
          hv_q[s]      <= '0;
        end else begin
          if (start_ev && (start_idx == SlotW'(s))) begin
            started_q[s] <= 1'b1;
          end
          if (finish && (pred_q[s] == nb_slot)) begin
            pred_v_q[s] <= 1'b0;
          end
          rdone_q[s] <= rdone_n[s];
          hv_q[s]    <= hv_n[s];
          // Free once the last beat has left and no half of the line is still to come.
          if (used_q[s] && rdone_n[s] && ((err_q[s] != AXL_RESP_OKAY) || (hv_n[s] == '1))) begin
            used_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : slot_info
    if (alloc_i) begin
      id_q[alloc_idx]    <= alloc_id_i;
      off_q[alloc_idx]   <= alloc_off_i;
      size_q[alloc_idx]  <= alloc_size_i;
      wmask_q[alloc_idx] <= alloc_wmask_i;
      nb_q[alloc_idx]    <= alloc_nbeats_i;
      lastb_q[alloc_idx] <= alloc_last_i;
      err_q[alloc_idx]   <= alloc_err_i;
      pred_q[alloc_idx]  <= alloc_tail;
    end
    if (rdata_valid_i) begin
      hresp_q[rs][rdata_i.half] <= rdata_i.resp;
    end
  end

  // The allocation is the ID's new youngest; a finishing youngest leaves the table.
  always_ff @(posedge clk_i or negedge rst_ni) begin : tail_ctrl
    if (!rst_ni) begin
      tail_v_q <= '0;
    end else begin
      if (finish && (tail_q[nb_id] == nb_slot)) begin
        tail_v_q[nb_id] <= 1'b0;
      end
      if (alloc_i) begin
        tail_v_q[alloc_id_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : tail_data
    if (alloc_i) begin
      tail_q[alloc_id_i] <= alloc_idx;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_alloc_free, alloc_i |-> (free_avail_o && !used_q[alloc_idx]), clk_i, rst_ni)
  `AXL_ASSERT(a_alloc_beats, alloc_i |-> (alloc_nbeats_i != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_rdata_port, rdata_valid_i |-> (rdata_i.port == AXL_PORT_IDX_W'(PortIdx)), clk_i,
              rst_ni)
  `AXL_ASSERT(a_rdata_slot, rdata_valid_i |-> (used_q[rs] && (err_q[rs] == AXL_RESP_OKAY)), clk_i,
              rst_ni)
  `AXL_ASSERT(a_rdata_once, rdata_valid_i |-> !hv_q[rs][rdata_i.half], clk_i, rst_ni)
  `AXL_ASSERT(a_plan_one_src, plan |-> !(pb_ram && pb_arr), clk_i, rst_ni)
  `AXL_ASSERT(a_cursor_slot, cur_v_q |-> (used_q[cur_slot_q] && started_q[cur_slot_q]), clk_i,
              rst_ni)
  `AXL_ASSERT_ONEHOT0(a_sel_onehot, arb_gnt, clk_i, rst_ni)
  `AXL_ASSERT(a_r_stable, (s_rvalid_o && !s_rready_i) |=> (s_rvalid_o && $stable(s_rid_o)
                          && $stable(s_rdata_o) && $stable(s_rresp_o) && $stable(s_rlast_o)),
              clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_rvalid_known, s_rvalid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_r_known, s_rvalid_o |-> !$isunknown({s_rid_o, s_rdata_o, s_rresp_o, s_rlast_o}),
              clk_i, rst_ni)

endmodule
