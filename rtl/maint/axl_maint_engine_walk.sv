// -----------------------------------------------------------------------------------------------
// axl_maint_engine_walk -- walk of a maintenance command into per-bank operations.
// Function : on start_i takes the command; in its SETUP cycle registers the range's first and
//            last line (F, L), their tags, sets, bank bits and hashes, F.tag + 1 and L.tag - 1,
//            and chooses the walk: RANGE with L - F below the sets of a bank walks lines (one
//            BY_LINE a cycle to the bank the shared hash gives), a longer RANGE walks sets
//            (BY_TAGS with the per-(bank, set) tag range), PART and ALL walk sets (BY_PART,
//            BY_SET), TOP_WAYS walks (way, set) pairs (BY_WAY), WAY the sets of one way (BY_WAY),
//            SET_WAY is one BY_WAY. Each
//            bank has its own operation register and set and way counters, so banks advance
//            independently, one operation a cycle each. done_o is high while no walk runs and
//            every operation register is empty.
// Latency  : SETUP one cycle after start_i; first operations loaded at the end of SETUP + 1.
// Handshake: per bank valid/ready (mnt_valid_o held with its payload until mnt_ready_i); a
//            register empty or taken this cycle loads the bank's next operation.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_maint_engine_walk
  import axl_pkg::*;
#(
  parameter axl_cfg_t     Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned NB  = Cfg.num_banks
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
  // command to walk
  input  logic                                           start_i,
  input  axl_mnt_cmd_t                                   cmd_i,
  output logic                                           done_o,
  // per-bank operation registers (valid/ready)
  output logic        [NB-1:0]                           mnt_valid_o,
  output axl_mnt_op_t [NB-1:0]                           mnt_op_o,
  input  logic        [NB-1:0]                           mnt_ready_i
);

  localparam int unsigned Sets = Cfg.sets_per_bank;
  localparam int unsigned Ways = Cfg.num_ways;
  localparam int unsigned SetW = axl_w(Sets);
  localparam int unsigned WayW = axl_w(Ways);
  localparam int unsigned TagW = axl_tag_bits(Cfg);
  localparam int unsigned BankBits = axl_bank_bits(Cfg);
  localparam logic [AXL_BANK_IDX_W-1:0] BankMask = AXL_BANK_IDX_W'((1 << BankBits) - 1);
  localparam logic [TagW-1:0] TagMax = '1;

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_maint_engine_walk: illegal configuration")
  `AXL_ELAB_CHECK(g_chk_sets, axl_set_bits(Cfg) == SetW, "axl_maint_engine_walk: sets below 2")

  typedef enum logic [2:0] {
    WALK_IDLE  = 3'd0,
    WALK_SETUP = 3'd1,
    WALK_LINES = 3'd2,  // BY_LINE from F to L, one line a cycle
    WALK_SETS  = 3'd3,  // per-bank set (and way) counters
    WALK_ONE   = 3'd4   // one BY_WAY operation (SET_WAY)
  } walk_state_e;

  // Control (reset)
  walk_state_e               state_q;
  walk_state_e               state_d;
  logic [NB-1:0]             valid_q;
  logic [NB-1:0]             valid_d;
  logic [NB-1:0]             active_q;   // the bank's set walk has operations left
  logic [NB-1:0]             active_d;
  logic [NB-1:0][SetW-1:0]   set_q;
  logic [NB-1:0][SetW-1:0]   set_d;
  logic [NB-1:0][WayW-1:0]   way_q;
  logic [NB-1:0][WayW-1:0]   way_d;
  logic [AXL_LA_W-1:0]       line_q;
  logic [AXL_LA_W-1:0]       line_d;
  // Datapath (written with enables)
  axl_mnt_cmd_t              cmd_q;
  axl_mnt_op_t [NB-1:0]      op_q;
  axl_mnt_op_t [NB-1:0]      op_d;
  logic [AXL_LA_W-1:0]       last_q;     // L
  logic [TagW-1:0]           f_tag_q;
  logic [TagW-1:0]           f_tag_p1_q;
  logic                      f_ovf_q;    // F.tag + 1 leaves the tag range
  logic [SetW-1:0]           f_set_q;
  logic [AXL_BANK_IDX_W-1:0] f_bb_q;     // F's bank bits
  logic [AXL_BANK_IDX_W-1:0] f_h_q;      // hash of F's upper bits
  logic [TagW-1:0]           l_tag_q;
  logic [TagW-1:0]           l_tag_m1_q;
  logic                      l_unf_q;    // L.tag - 1 leaves the tag range
  logic [SetW-1:0]           l_set_q;
  logic [AXL_BANK_IDX_W-1:0] l_bb_q;
  logic [AXL_BANK_IDX_W-1:0] l_h_q;

  // SETUP: the range's ends
  logic [AXL_LA_W-1:0]       first_la;
  logic [AXL_LA_W-1:0]       last_la;
  logic [AXL_LA_W-1:0]       span;
  logic                      empty;
  logic                      short_range;
  logic [AXL_BANK_IDX_W-1:0] f_bank;
  logic [AXL_SET_IDX_W-1:0]  f_set;
  logic [AXL_MAX_TAG_W-1:0]  f_tag;
  logic [AXL_BANK_IDX_W-1:0] l_bank;
  logic [AXL_SET_IDX_W-1:0]  l_set;
  logic [AXL_MAX_TAG_W-1:0]  l_tag;
  // line walk: bank of the current line
  logic [AXL_BANK_IDX_W-1:0] line_bank;
  logic [AXL_SET_IDX_W-1:0]  line_set;
  logic [AXL_MAX_TAG_W-1:0]  line_tag;
  logic [NB-1:0]             free;       // register empty or taken this cycle
  logic [NB-1:0]             load;

  assign first_la = cmd_q.start_pa[AXL_PA_W-1:AXL_OFFSET_W];
  assign last_la  = cmd_q.end_pa[AXL_PA_W-1:AXL_OFFSET_W];
  assign span     = last_la - first_la;
  assign empty    = last_la < first_la;
  assign short_range = span < AXL_LA_W'(Sets);

  axl_bank_hash #(
    .Cfg(Cfg)
  ) u_hash_first (
    .la_i       (first_la),
    .hash_mask_i(hash_mask_i),
    .bank_o     (f_bank),
    .set_o      (f_set),
    .tag_o      (f_tag)
  );

  axl_bank_hash #(
    .Cfg(Cfg)
  ) u_hash_last (
    .la_i       (last_la),
    .hash_mask_i(hash_mask_i),
    .bank_o     (l_bank),
    .set_o      (l_set),
    .tag_o      (l_tag)
  );

  axl_bank_hash #(
    .Cfg(Cfg)
  ) u_hash_line (
    .la_i       (line_q),
    .hash_mask_i(hash_mask_i),
    .bank_o     (line_bank),
    .set_o      (line_set),
    .tag_o      (line_tag)
  );

  // ---------------------------------------------------------------------------------------------
  // Command and SETUP registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin : cmd_reg
    if (start_i) begin
      cmd_q <= cmd_i;
    end
  end

  always_ff @(posedge clk_i) begin : setup_regs
    if (state_q == WALK_SETUP) begin
      last_q     <= last_la;
      f_tag_q    <= f_tag[TagW-1:0];
      f_tag_p1_q <= f_tag[TagW-1:0] + 1'b1;
      f_ovf_q    <= (f_tag[TagW-1:0] == TagMax);
      f_set_q    <= f_set[SetW-1:0];
      f_bb_q     <= AXL_BANK_IDX_W'(first_la) & BankMask;
      f_h_q      <= (f_bank ^ AXL_BANK_IDX_W'(first_la)) & BankMask;
      l_tag_q    <= l_tag[TagW-1:0];
      l_tag_m1_q <= l_tag[TagW-1:0] - 1'b1;
      l_unf_q    <= (l_tag[TagW-1:0] == '0);
      l_set_q    <= l_set[SetW-1:0];
      l_bb_q     <= AXL_BANK_IDX_W'(last_la) & BankMask;
      l_h_q      <= (l_bank ^ AXL_BANK_IDX_W'(last_la)) & BankMask;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Operation of bank b for set x (and way), from the running command
  // ---------------------------------------------------------------------------------------------
  // Tag range of the lines of [F, L] in bank b, set x (Maintenance engine chapter).
  function automatic axl_mnt_op_t set_op(logic [AXL_BANK_IDX_W-1:0] bb, logic [SetW-1:0] x,
                                         logic [WayW-1:0] w);
    axl_mnt_op_t               op;
    logic                      lo_p1;
    logic                      hi_m1;
    op      = '0;
    op.kind = cmd_q.kind;
    op.set  = AXL_SET_IDX_W'(x);
    // the command's partition: the AWUSER of the write-backs the operation causes
    op.part = cmd_q.part;
    unique case (cmd_q.scope)
      AXL_MNT_SCOPE_PART: begin
        op.sel = AXL_MNT_BY_PART;
      end
      AXL_MNT_SCOPE_TOP_WAYS: begin
        op.sel  = AXL_MNT_BY_WAY;
        op.way  = AXL_WAY_IDX_W'(w);
        op.zero = cmd_q.zero;
      end
      AXL_MNT_SCOPE_WAY: begin
        // a power walk: one way, never zeroed
        op.sel = AXL_MNT_BY_WAY;
        op.way = AXL_WAY_IDX_W'(w);
      end
      AXL_MNT_SCOPE_RANGE: begin
        op.sel = AXL_MNT_BY_TAGS;
        lo_p1  = (x < f_set_q) || ((x == f_set_q) && ((bb ^ f_h_q) < f_bb_q));
        hi_m1  = (x > l_set_q) || ((x == l_set_q) && ((bb ^ l_h_q) > l_bb_q));
        op.tag_lo = AXL_MAX_TAG_W'(lo_p1 ? f_tag_p1_q : f_tag_q);
        op.tag_hi = AXL_MAX_TAG_W'(hi_m1 ? l_tag_m1_q : l_tag_q);
        if ((lo_p1 && f_ovf_q) || (hi_m1 && l_unf_q)) begin
          op.tag_lo = AXL_MAX_TAG_W'(TagMax);
          op.tag_hi = '0;
        end
      end
      default: begin
        op.sel = AXL_MNT_BY_SET;
      end
    endcase
    return op;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Walk state and per-bank registers
  // ---------------------------------------------------------------------------------------------
  assign free = ~valid_q | mnt_ready_i;

  always_comb begin : walk_next
    state_d  = state_q;
    valid_d  = valid_q & ~mnt_ready_i;
    active_d = active_q;
    set_d    = set_q;
    way_d    = way_q;
    line_d   = line_q;
    op_d     = op_q;
    load     = '0;
    unique case (state_q)
      WALK_IDLE: begin
        if (start_i) begin
          state_d = WALK_SETUP;
        end
      end
      WALK_SETUP: begin
        line_d = first_la;
        for (int b = 0; b < int'(NB); b++) begin
          set_d[b] = '0;
          way_d[b] = WayW'(cmd_q.way);
        end
        unique case (cmd_q.scope)
          AXL_MNT_SCOPE_RANGE: begin
            state_d  = empty ? WALK_IDLE : (short_range ? WALK_LINES : WALK_SETS);
            active_d = (empty || short_range) ? '0 : '1;
          end
          AXL_MNT_SCOPE_SET_WAY: state_d = WALK_ONE;
          AXL_MNT_SCOPE_PART, AXL_MNT_SCOPE_ALL, AXL_MNT_SCOPE_TOP_WAYS,
              AXL_MNT_SCOPE_WAY: begin
            state_d  = WALK_SETS;
            active_d = '1;
          end
          default: state_d = WALK_IDLE;
        endcase
      end
      WALK_LINES: begin
        // one line a cycle, into its bank's register when that is free
        for (int b = 0; b < int'(NB); b++) begin
          if ((line_bank == AXL_BANK_IDX_W'(b)) && free[b]) begin
            load[b]      = 1'b1;
            op_d[b]      = '0;
            op_d[b].kind = cmd_q.kind;
            op_d[b].sel  = AXL_MNT_BY_LINE;
            op_d[b].la   = line_q;
            op_d[b].part = cmd_q.part;
          end
        end
        if (|load) begin
          line_d = line_q + 1'b1;
          if (line_q == last_q) begin
            state_d = WALK_IDLE;
          end
        end
      end
      WALK_SETS: begin
        for (int b = 0; b < int'(NB); b++) begin
          if (active_q[b] && free[b]) begin
            load[b] = 1'b1;
            op_d[b] = set_op(AXL_BANK_IDX_W'(b), set_q[b], way_q[b]);
            // TOP_WAYS walks every set for one way, then the next way: consecutive operations
            // of a bank are in different sets, so none waits for the tag write of the one before
            set_d[b] = set_q[b] + 1'b1;
            if (set_q[b] == SetW'(Sets - 1)) begin
              if ((cmd_q.scope == AXL_MNT_SCOPE_TOP_WAYS) && (way_q[b] != WayW'(Ways - 1))) begin
                way_d[b] = way_q[b] + 1'b1;
              end else begin
                active_d[b] = 1'b0;
              end
            end
          end
        end
        if (active_d == '0) begin
          state_d = WALK_IDLE;
        end
      end
      WALK_ONE: begin
        for (int b = 0; b < int'(NB); b++) begin
          if ((cmd_q.bank == AXL_BANK_IDX_W'(b)) && free[b]) begin
            load[b]      = 1'b1;
            op_d[b]      = '0;
            op_d[b].kind = cmd_q.kind;
            op_d[b].sel  = AXL_MNT_BY_WAY;
            op_d[b].set  = cmd_q.set;
            op_d[b].way  = cmd_q.way;
            op_d[b].part = cmd_q.part;
            state_d      = WALK_IDLE;
          end
        end
        if (int'(cmd_q.bank) >= int'(NB)) begin
          state_d = WALK_IDLE;  // no such bank: nothing to do
        end
      end
      default: state_d = WALK_IDLE;
    endcase
    valid_d = valid_d | load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : walk_ctrl
    if (!rst_ni) begin
      state_q  <= WALK_IDLE;
      valid_q  <= '0;
      active_q <= '0;
      set_q    <= '0;
      way_q    <= '0;
      line_q   <= '0;
    end else begin
      state_q  <= state_d;
      valid_q  <= valid_d;
      active_q <= active_d;
      set_q    <= set_d;
      way_q    <= way_d;
      line_q   <= line_d;
    end
  end

  always_ff @(posedge clk_i) begin : op_regs
    for (int b = 0; b < int'(NB); b++) begin
      if (load[b]) begin
        op_q[b] <= op_d[b];
      end
    end
  end

  assign mnt_valid_o = valid_q;
  assign mnt_op_o    = op_q;
  assign done_o      = (state_q == WALK_IDLE) && (valid_q == '0);

  // The line walk reads only the bank of a line; set and tag are the bank's business.
  logic unused_split;
  assign unused_split = ^{line_set, line_tag, span[AXL_LA_W-1], f_set, l_set, f_tag, l_tag};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_start_idle, start_i |-> (state_q == WALK_IDLE) && (valid_q == '0), clk_i, rst_ni)
  for (genvar b = 0; b < int'(NB); b++) begin : g_hold
    `AXL_ASSERT(a_op_hold,
                mnt_valid_o[b] && !mnt_ready_i[b] |=> mnt_valid_o[b] && $stable(mnt_op_o[b]), clk_i,
                rst_ni)
  end
  `AXL_ASSERT_ONEHOT0(a_line_load_one, (state_q == WALK_LINES) ? load : '0, clk_i, rst_ni)

endmodule
