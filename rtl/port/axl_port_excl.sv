// -----------------------------------------------------------------------------------------------
// axl_port_excl -- exclusive access monitor of the port front end.
// Function : eight reservation slots (AXI ID, line, size: AxSIZE and AxLEN). An exclusive read
//            takes the slot of its ID if it has one (a new exclusive read replaces the ID's
//            reservation), else a free slot, else the least recently used one; the slot number
//            travels with its line request so the bank records the line in its slot table. An
//            exclusive write finds the slot of its ID, line and size (wr_hit_o); its decision
//            ends the ID's reservation, whether it hit or not. A slot whose exclusive write went
//            to the bank is held (not given to another ID) until that write's completion
//            returns, so a younger reservation cannot overwrite the bank's entry before the
//            write is decided there.
// Latency  : slot choice and lookup are combinational on registered state; updates take effect
//            at the next edge. When an exclusive read of an ID and that ID's exclusive write
//            are decided in one cycle, the read's new reservation stands.
// Handshake: rd_alloc_i only with rd_avail_o; wack_i is always accepted.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_port_excl
  import axl_pkg::*;
#(
  parameter int unsigned PortIdx = 0
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // exclusive read: slot to reserve
  output logic                      rd_avail_o,   // a slot can be given to rd_id_i
  output logic [AXL_EXCL_IDX_W-1:0] rd_slot_o,
  input  logic                      rd_alloc_i,   // the exclusive read issues with rd_slot_o
  input  logic [AXL_ID_W-1:0]       rd_id_i,
  input  logic [AXL_LA_W-1:0]       rd_la_i,
  input  logic [AXL_SIZE_W-1:0]     rd_size_i,
  input  logic [AXL_LEN_W-1:0]      rd_len_i,
  // exclusive write: lookup and end of the reservation
  input  logic [AXL_ID_W-1:0]       wr_id_i,
  input  logic [AXL_LA_W-1:0]       wr_la_i,
  input  logic [AXL_SIZE_W-1:0]     wr_size_i,
  input  logic [AXL_LEN_W-1:0]      wr_len_i,
  output logic                      wr_hit_o,     // a reservation of this ID, line and size
  output logic [AXL_EXCL_IDX_W-1:0] wr_slot_o,
  input  logic                      wr_end_i,     // the write is decided: end the ID's slot
  input  logic                      wr_send_i,    // it hit and its line goes to the bank
  input  logic [AXL_WTRK_IDX_W-1:0] wr_trk_i,     // its write tracker
  // write completions from the response crossbar (always accepted)
  input  logic                      wack_valid_i,
  input  axl_wack_t                 wack_i
);

  localparam int unsigned Slots = AXL_EXCL_SLOTS;
  localparam int unsigned SlotW = AXL_EXCL_IDX_W;
  // AxLEN of an exclusive access within the rules: at most 16 beats
  localparam int unsigned ExclLenW = 4;

  typedef struct packed {
    logic [AXL_SIZE_W-1:0] size;
    logic [ExclLenW-1:0]   len;
  } excl_shape_t;

  `AXL_ELAB_CHECK(g_chk_slots, (1 << SlotW) == Slots,
                  "axl_port_excl: slot index width does not match the slot count")
  `AXL_ELAB_CHECK(g_chk_port, PortIdx < AXL_MAX_PORTS, "axl_port_excl: PortIdx out of range")

  logic [Slots-1:0]                 valid_q;   // reservation held
  logic [Slots-1:0]                 held_q;    // its exclusive write waits for completion
  logic [Slots-1:0][AXL_ID_W-1:0]   id_q;
  logic [Slots-1:0][AXL_LA_W-1:0]   la_q;
  excl_shape_t [Slots-1:0]          shape_q;   // AxSIZE and AxLEN of the exclusive read
  logic [Slots-1:0][AXL_WTRK_IDX_W-1:0] trk_q;
  logic [Slots-1:0][Slots-1:0]      older_q;   // [i][j]: slot i was allocated before slot j

  // ---------------------------------------------------------------------------------------------
  // Slot choice of an exclusive read
  // ---------------------------------------------------------------------------------------------
  logic [Slots-1:0] own;        // the slot of the read's ID
  logic [Slots-1:0] free;       // neither reserved nor held
  logic [Slots-1:0] replace;    // reserved by another ID, not held
  logic [Slots-1:0] cand;       // the candidate set used
  logic [Slots-1:0] oldest;     // least recently used candidate
  logic [Slots-1:0] rd_pick;

  always_comb begin : read_sets
    for (int i = 0; i < Slots; i++) begin
      own[i]     = valid_q[i] && (id_q[i] == rd_id_i);
      free[i]    = !valid_q[i] && !held_q[i];
      replace[i] = valid_q[i] && !held_q[i];
    end
    cand = (|free) ? free : replace;
  end

  always_comb begin : least_recent
    for (int i = 0; i < Slots; i++) begin
      oldest[i] = cand[i];
      for (int j = 0; j < Slots; j++) begin
        if ((j != i) && cand[j] && !older_q[i][j]) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  assign rd_pick    = (|own) ? own : oldest;
  assign rd_avail_o = |rd_pick;

  axl_onehot_enc #(
    .N(Slots)
  ) u_rd_enc (
    .onehot_i(rd_pick),
    .idx_o   (rd_slot_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Lookup of an exclusive write
  // ---------------------------------------------------------------------------------------------
  logic [Slots-1:0] wr_match;   // reservation of the write's ID, line and size
  logic [Slots-1:0] wr_own;     // reservation of the write's ID
  excl_shape_t      rd_shape;
  excl_shape_t      wr_shape;

  // An access with a longer AxLEN is never exclusive (the rule check), so the low bits suffice.
  assign rd_shape = '{size: rd_size_i, len: rd_len_i[ExclLenW-1:0]};
  assign wr_shape = '{size: wr_size_i, len: wr_len_i[ExclLenW-1:0]};

  always_comb begin : write_lookup
    for (int i = 0; i < Slots; i++) begin
      wr_own[i]   = valid_q[i] && (id_q[i] == wr_id_i);
      wr_match[i] = wr_own[i] && (la_q[i] == wr_la_i) && (shape_q[i] == wr_shape);
    end
  end

  assign wr_hit_o = |wr_match;

  axl_onehot_enc #(
    .N(Slots)
  ) u_wr_enc (
    .onehot_i(wr_match),
    .idx_o   (wr_slot_o)
  );

  // ---------------------------------------------------------------------------------------------
  // State updates
  // ---------------------------------------------------------------------------------------------
  logic [Slots-1:0] alloc_vec;
  logic [Slots-1:0] send_vec;
  logic [Slots-1:0] done_vec;   // completion of a held slot's write
  logic [Slots-1:0] valid_d;
  logic [Slots-1:0] held_d;

  always_comb begin : events
    for (int i = 0; i < Slots; i++) begin
      alloc_vec[i] = rd_alloc_i && rd_pick[i];
      send_vec[i]  = wr_send_i && wr_match[i];
      done_vec[i]  = wack_valid_i && held_q[i] && (trk_q[i] == wack_i.wtrk);
    end
  end

  always_comb begin : valid_next
    valid_d = valid_q;
    if (wr_end_i) begin
      valid_d = valid_d & ~wr_own;
    end
    valid_d = valid_d | alloc_vec;
  end

  assign held_d = (held_q & ~done_vec) | send_vec;

  always_ff @(posedge clk_i or negedge rst_ni) begin : slot_ctrl
    if (!rst_ni) begin
      valid_q <= '0;
      held_q  <= '0;
    end else begin
      valid_q <= valid_d;
      held_q  <= held_d;
    end
  end

  // Age order: reset gives a total order (lower slot older); an allocation makes its slot the
  // youngest.
  always_ff @(posedge clk_i or negedge rst_ni) begin : age_ctrl
    if (!rst_ni) begin
      for (int i = 0; i < Slots; i++) begin
        for (int j = 0; j < Slots; j++) begin
          older_q[i][j] <= (i < j);
        end
      end
    end else if (rd_alloc_i) begin
      for (int i = 0; i < Slots; i++) begin
        for (int j = 0; j < Slots; j++) begin
          if (j == i) begin
            older_q[i][j] <= 1'b0;  // a slot is not older than itself
          end else if (rd_pick[i]) begin
            older_q[i][j] <= 1'b0;
          end else if (rd_pick[j]) begin
            older_q[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : slot_data
    for (int i = 0; i < Slots; i++) begin
      if (alloc_vec[i]) begin
        id_q[i]    <= rd_id_i;
        la_q[i]    <= rd_la_i;
        shape_q[i] <= rd_shape;
      end
      if (send_vec[i]) begin
        trk_q[i] <= wr_trk_i;
      end
    end
  end

  `AXL_ASSERT(a_alloc_avail, rd_alloc_i |-> rd_avail_o, clk_i, rst_ni)
  `AXL_ASSERT(a_rd_len_excl, rd_alloc_i |-> (rd_len_i < AXL_LEN_W'(1 << ExclLenW)), clk_i, rst_ni)
  `AXL_ASSERT(a_send_hit, wr_send_i |-> (wr_end_i && wr_hit_o), clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_own_onehot, own, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_wr_onehot, wr_match, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_oldest_onehot, oldest, clk_i, rst_ni)
  `AXL_ASSERT(a_wack_port, wack_valid_i |-> (wack_i.port == AXL_PORT_IDX_W'(PortIdx)), clk_i,
              rst_ni)
  // The completion's response is the write tracker's business; AxLEN above the exclusive
  // limit never reaches a lookup.
  logic unused_bits;
  assign unused_bits = ^{wack_i.resp, rd_len_i[AXL_LEN_W-1:ExclLenW],
                         wr_len_i[AXL_LEN_W-1:ExclLenW]};

  `AXL_ASSERT_KNOWN(a_state_known, {valid_q, held_q}, clk_i, rst_ni)

endmodule
