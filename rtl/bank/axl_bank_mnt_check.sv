// -----------------------------------------------------------------------------------------------
// axl_bank_mnt_check -- stage S2 of the bank pipeline: decision of a maintenance operation.
// Function : a patrol scrub (kind AXL_BANK_MNT_SCRUB) reads a valid or scratchpad way's line
//            for S4's check and in-place correction, after the tag check of the set; its
//            follow-up (BY_LINE) invalidates a clean or poisons a dirty line still there. Else,
//            from the tag entries of the set (raw fields; the tag check has found no error in
//            the non-scratchpad ways when tc_own_i is high) the ways in the operation's scope
//            (BY_LINE, BY_WAY, BY_PART, BY_SET, BY_TAGS; never a scratchpad way) and the ways
//            that need work (CLEAN: valid and dirty; INVAL, CLEAN_INV: valid; BY_WAY with
//            INVAL or CLEAN_INV: always). Waits for an outstanding refill in scope (BY_LINE: an
//            MSHR of the line; otherwise an MSHR of the set or a fill-pending way in scope), for
//            an atomic in S4 or S5 before a zero write, and for an eviction entry before a
//            write-back. Acts on the lowest way that needs work: write-back of a dirty line
//            (read in S3, eviction buffer in S4), tag entry rewritten clean or invalid, merge
//            buffer entry dropped on invalidation, zero data words; replays for the next way.
//            Where the tag check decided (set hazard, tag errors) its decision is taken and the
//            operation replays to act on the corrected set.
// Latency  : combinational (S2); the bank registers the decision into S3.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_mnt_check
  import axl_pkg::*;
  import axl_bank_pkg::*;
#(
  parameter axl_cfg_t     Cfg   = AXL_CFG_GATEWAY,
  parameter type          dec_t = logic,
  // derived
  localparam int unsigned Ways  = Cfg.num_ways,
  localparam int unsigned TagW  = axl_tag_bits(Cfg),
  localparam int unsigned EntW  = TagW + AXL_STATE_W,
  localparam int unsigned CwW   = EntW + axl_secded_check_w(EntW),
  localparam int unsigned WayW  = axl_w(Ways)
) (
  input  axl_reg_cfg_t             cfg_i,
  // operation in S2
  input  logic                     op_mnt_i,
  input  axl_mnt_op_t              mnt_i,
  input  logic [Ways-1:0][CwW-1:0] tag_cw_i,
  // the tag check's decision, and whether it left the operation to this module
  input  dec_t                     tc_dec_i,
  input  logic                     tc_own_i,
  // refills, atomics and eviction entries
  input  logic                     mshr_line_i,  // an MSHR holds the line la (or is allocated)
  input  logic                     mshr_set_i,   // an MSHR holds a line of the set
  input  logic [1:0]               at_pend_i,    // atomics in S4 and S5
  input  logic                     wb_ok_i,      // an eviction entry is left
  input  logic                     fix_ok_i,     // a scrub follow-up's line was not changed
  // way power gating: ways whose data RAMs may be accessed; wake request of a clean that waits
  input  logic [Ways-1:0]          pwr_way_on_i,
  output logic [Ways-1:0]          pwr_wake_o,
  // decision
  output dec_t                     dec_o,
  output axl_bank_wait_e           wait_o
);

  localparam int unsigned SetBits = axl_set_bits(Cfg);
  localparam int unsigned BankBits = axl_bank_bits(Cfg);

  `AXL_ELAB_CHECK(g_chk_types, $bits(dec_t) > 1, "axl_bank_mnt_check: dec_t must be given")
  `AXL_ELAB_CHECK(g_chk_tag, TagW <= AXL_MAX_TAG_W, "axl_bank_mnt_check: tag too wide")

  axl_line_state_t [Ways-1:0] st;
  logic [Ways-1:0][TagW-1:0]  tg;
  logic [Ways-1:0]            sp_mask;
  logic [Ways-1:0]            tag_in;
  logic [Ways-1:0]            scope;
  logic [Ways-1:0]            pend;
  logic [Ways-1:0]            work;
  logic [Ways-1:0]            chosen_oh;
  logic [WayW-1:0]            chosen;
  logic                       any_work;
  logic [TagW-1:0]            la_tag;
  logic                       clean_only;
  logic                       inval;      // the operation drops the lines it acts on
  logic                       way_write;  // BY_WAY invalidation: the entry is always written
  logic                       zero;
  logic                       scrub;      // a patrol scrub of way mnt_i.way
  logic                       scrub_fix;  // the follow-up of a scrub that found uncorrectable data
  logic                       fix_here;   // ... and the way still holds its line, not poisoned
  logic [WayW-1:0]            sway;
  axl_line_state_t            fix_st;
  logic                       need_wb;
  logic                       refill_wait;
  axl_line_state_t            ch_st;
  axl_line_state_t            clean_st;

  for (genvar w = 0; w < int'(Ways); w++) begin : g_way
    assign st[w]      = axl_line_state_t'(tag_cw_i[w][AXL_STATE_W-1:0]);
    assign tg[w]      = tag_cw_i[w][EntW-1:AXL_STATE_W];
    assign sp_mask[w] = (w + int'(cfg_i.sp_ways)) >= int'(Ways);
    assign tag_in[w]  = (tg[w] >= mnt_i.tag_lo[TagW-1:0]) && (tg[w] <= mnt_i.tag_hi[TagW-1:0]);
  end

  assign la_tag     = mnt_i.la[BankBits+SetBits+:TagW];
  assign clean_only = (mnt_i.kind == AXL_MNT_CLEAN);
  assign inval      = (mnt_i.kind == AXL_MNT_INVAL) || (mnt_i.kind == AXL_MNT_CLEAN_INV);
  assign way_write  = inval && (mnt_i.sel == AXL_MNT_BY_WAY);
  assign zero       = mnt_i.zero && (mnt_i.kind == AXL_MNT_INVAL) && (mnt_i.sel == AXL_MNT_BY_WAY);
  assign scrub      = (mnt_i.kind == AXL_BANK_MNT_SCRUB);
  assign scrub_fix  = scrub && (mnt_i.sel == AXL_MNT_BY_LINE);
  assign sway       = mnt_i.way[WayW-1:0];
  assign fix_here   = fix_ok_i && !sp_mask[sway] && st[sway].valid && !st[sway].poisoned
                   && (tg[sway] == la_tag);

  always_comb begin : poison_state
    fix_st          = st[sway];
    fix_st.poisoned = 1'b1;
  end

  // Scope and work of every way. A fill-pending way holds the tag of the line being refilled.
  always_comb begin : way_scope
    for (int w = 0; w < int'(Ways); w++) begin
      unique case (mnt_i.sel)
        AXL_MNT_BY_LINE: scope[w] = (tg[w] == la_tag);
        AXL_MNT_BY_WAY:  scope[w] = (mnt_i.way == AXL_WAY_IDX_W'(w));
        AXL_MNT_BY_PART: scope[w] = (st[w].part == mnt_i.part);
        AXL_MNT_BY_SET:  scope[w] = 1'b1;
        AXL_MNT_BY_TAGS: scope[w] = tag_in[w];
        default:         scope[w] = 1'b0;
      endcase
      scope[w] = scope[w] && !sp_mask[w];
      pend[w]  = scope[w] && st[w].fill_pending;
      if (clean_only) begin
        work[w] = scope[w] && st[w].valid && st[w].dirty;
      end else if (way_write) begin
        work[w] = scope[w];
      end else begin
        work[w] = scope[w] && st[w].valid && inval;
      end
    end
  end

  axl_prio_enc #(
    .N(Ways)
  ) u_work_enc (
    .req_i  (work),
    .idx_o  (chosen),
    .valid_o(any_work)
  );

  assign chosen_oh   = Ways'(1) << chosen;
  assign ch_st       = st[chosen];
  assign need_wb     = !(mnt_i.kind == AXL_MNT_INVAL) && ch_st.valid && ch_st.dirty;
  assign refill_wait = (mnt_i.sel == AXL_MNT_BY_LINE) ? mshr_line_i : (mshr_set_i || (|pend));

  always_comb begin : clean_state
    clean_st       = ch_st;
    clean_st.dirty = 1'b0;
  end

  always_comb begin : decide
    dec_o              = '0;
    dec_o.tag_wentry   = tc_dec_i.tag_wentry;
    dec_o.resp         = AXL_RESP_OKAY;
    dec_o.wword        = '1;
    wait_o             = AXL_WAIT_NONE;
    pwr_wake_o         = '0;
    if (!op_mnt_i) begin
      // not a maintenance operation
    end else if (!tc_own_i) begin
      // set hazard or tag errors: the tag check's corrections, then the set is looked at again
      // (a scrub is not: the next pass checks the way's data; its follow-up is armed again)
      dec_o         = tc_dec_i;
      dec_o.replay  = !scrub || scrub_fix;
      dec_o.wait_ev = AXL_WAIT_NONE;
    end else if (scrub_fix) begin
      // uncorrectable data found by the scrub: a clean line is invalidated (fetched again on
      // its next access), a dirty one poisoned; nothing if the line changed or left the way
      dec_o.way        = sway;
      dec_o.victim_tag = tg[sway];
      if (fix_here) begin
        dec_o.tag_we = Ways'(1) << sway;
        if (st[sway].dirty) begin
          dec_o.tag_wentry[sway] = {tg[sway], fix_st};
        end else begin
          dec_o.tag_wentry[sway] = '0;
          dec_o.wmb_inv          = 1'b1;
        end
      end
    end else if (scrub) begin
      // a valid or scratchpad way: its words are checked and corrected in S4 like a read hit;
      // an uncorrectable word of a valid cached way arms the follow-up
      dec_o.way        = sway;
      // (a way whose data RAMs are not on has its tag entries checked only)
      dec_o.data_rd    = (sp_mask[sway] || st[sway].valid) && pwr_way_on_i[sway];
      dec_o.victim_tag = tg[sway];
      dec_o.scrub_line = !sp_mask[sway] && st[sway].valid && pwr_way_on_i[sway];
      // the data of a poisoned line is not reported again (its error was counted once)
      dec_o.vic_poison = !sp_mask[sway] && st[sway].valid && st[sway].poisoned;
    end else if (refill_wait) begin
      dec_o.replay = 1'b1;
      wait_o       = AXL_WAIT_MSHR;
    end else if (zero && (at_pend_i != '0)) begin
      // an atomic result still to be written into the merge buffer could land over the zeros
      dec_o.replay = 1'b1;
    end else if (!any_work) begin
      // nothing (more) to do in this set: the operation is finished
    end else if (need_wb && !pwr_way_on_i[chosen]) begin
      // a dirty line in a way whose data RAMs are not on: wake the way, again next cycle
      dec_o.replay = 1'b1;
      pwr_wake_o   = chosen_oh;
    end else if (need_wb && !wb_ok_i) begin
      dec_o.replay = 1'b1;
      wait_o       = AXL_WAIT_WB;
    end else begin
      dec_o.way        = chosen;
      dec_o.data_rd    = need_wb;
      dec_o.evict      = need_wb;
      dec_o.victim_tag = tg[chosen];
      // a poisoned line is written back with every word poisoned, as a poisoned victim is
      dec_o.vic_poison = need_wb && ch_st.poisoned;
      dec_o.tag_we     = chosen_oh;
      if (inval) begin
        dec_o.tag_wentry[chosen] = '0;
        dec_o.wmb_inv            = 1'b1;
      end else begin
        dec_o.tag_wentry[chosen] = {tg[chosen], clean_st};
      end
      if (zero) begin
        dec_o.data_wr = 1'b1;
      end
      // the next way of the set in a later pass
      dec_o.replay = |(work & ~chosen_oh);
    end
    dec_o.wait_ev = wait_o;
  end

  // Fields of the operation and the configuration that the decision does not read.
  logic unused_fields;
  assign unused_fields = ^{mnt_i, cfg_i};

endmodule
