// -----------------------------------------------------------------------------------------------
// axl_wmb -- write merge buffer of a bank.
// Function : Entries line entries keyed by data array location {set, way}, each the merged
//            64-bit words of partial writes (and of in-place ECC corrections) with a word mask.
//            S4 inserts merged words (coalescing into the entry of the same location) and looks
//            up the entry of its location to forward newer words over the data array's; a
//            second insert port takes the result word of an atomic one stage after S4; a
//            victim taken from a location drops that entry. S3 clears the words that a
//            whole-word write puts straight into the array. The lowest valid entry drains into
//            the data array in a cycle when S3 does not use the array. A word merged over an
//            uncorrectable one carries a poison bit: forwarded as uncorrectable, drained as an
//            uncorrectable codeword.
// Latency  : insert, clear, invalidate and drain take effect at the clock edge; lookup and the
//            drain head are combinational; free_cnt_o is registered.
// Handshake: insert only with a free entry or a match (the bank reserves at S2); an insert that
//            matches the entry draining in the same cycle takes a new entry instead. The two
//            insert ports never carry the same location in one cycle (the atomic line lock).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_wmb
  import axl_pkg::*;
#(
  parameter int unsigned Entries = 4,
  parameter int unsigned KeyW    = 12   // {set, way}
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // lookup (S4)
  input  logic [KeyW-1:0]                      lk_key_i,
  output logic                                 lk_hit_o,
  output logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] lk_data_o,
  output logic [AXL_WORDS-1:0]                 lk_wmask_o,
  output logic [AXL_WORDS-1:0]                 lk_poison_o,
  // insert merged words (S4)
  input  logic                                 ins_i,
  input  logic [KeyW-1:0]                      ins_key_i,
  input  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] ins_data_i,
  input  logic [AXL_WORDS-1:0]                 ins_wmask_i,
  input  logic [AXL_WORDS-1:0]                 ins_poison_i,  // words merged over bad data
  // insert the result word of an atomic (one stage after S4)
  input  logic                                 at_ins_i,
  input  logic [KeyW-1:0]                      at_ins_key_i,
  input  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] at_ins_data_i,
  input  logic [AXL_WORDS-1:0]                 at_ins_wmask_i,
  // drop the entry of a victim location (S4)
  input  logic                                 inv_i,
  input  logic [KeyW-1:0]                      inv_key_i,
  // clear words written straight into the array (S3)
  input  logic                                 clr_i,
  input  logic [KeyW-1:0]                      clr_key_i,
  input  logic [AXL_WORDS-1:0]                 clr_wmask_i,
  // drain head (S3 data array write when S3 leaves the array idle)
  output logic                                 drain_valid_o,
  output logic [KeyW-1:0]                      drain_key_o,
  output logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] drain_data_o,
  output logic [AXL_WORDS-1:0]                 drain_wmask_o,
  output logic [AXL_WORDS-1:0]                 drain_poison_o,
  input  logic                                 drain_i,
  // occupancy, and the locations held (way power gating: the ways with words to drain)
  output logic [$clog2(Entries+1)-1:0]         free_cnt_o,
  output logic                                 full_o,
  output logic [Entries-1:0]                   ent_valid_o,
  output logic [Entries-1:0][KeyW-1:0]         ent_key_o
);

  localparam int unsigned IdxW = axl_w(Entries);
  localparam int unsigned CntW = $clog2(Entries + 1);

  logic [Entries-1:0]                              valid_q;
  logic [Entries-1:0]                              valid_d;
  logic [Entries-1:0][KeyW-1:0]                    key_q;
  logic [Entries-1:0][AXL_WORDS-1:0]               wmask_q;
  logic [Entries-1:0][AXL_WORDS-1:0]               wmask_d;
  logic [Entries-1:0][AXL_WORDS-1:0]               poison_q;
  logic [Entries-1:0][AXL_WORDS-1:0]               poison_d;
  logic [Entries-1:0][AXL_WORDS-1:0][AXL_WORD_W-1:0] data_q;
  logic [Entries-1:0]                              lk_match;
  logic [Entries-1:0]                              ins_match;
  logic [Entries-1:0]                              inv_match;
  logic [Entries-1:0]                              clr_match;
  logic [Entries-1:0]                              drain_sel;
  logic [Entries-1:0]                              ins_new;
  logic [Entries-1:0]                              ins_sel;
  logic [Entries-1:0]                              at_match;
  logic [Entries-1:0]                              at_new;
  logic [Entries-1:0]                              at_sel;
  logic [Entries-1:0]                              free_vec2;  // free after port A's new entry
  logic [IdxW-1:0]                                 free2_idx;
  logic                                            free2_any;
  logic [CntW-1:0]                                 free_q;
  logic [IdxW-1:0]                                 lk_idx;
  logic [IdxW-1:0]                                 drain_idx;
  logic [IdxW-1:0]                                 free_idx;
  logic                                            free_any;

  always_comb begin : key_match
    for (int e = 0; e < int'(Entries); e++) begin
      lk_match[e]  = valid_q[e] && (key_q[e] == lk_key_i);
      ins_match[e] = valid_q[e] && (key_q[e] == ins_key_i) && !drain_sel[e];
      inv_match[e] = valid_q[e] && (key_q[e] == inv_key_i);
      clr_match[e] = valid_q[e] && (key_q[e] == clr_key_i);
      at_match[e]  = valid_q[e] && (key_q[e] == at_ins_key_i) && !drain_sel[e];
    end
  end

  axl_prio_enc #(
    .N(Entries)
  ) u_lk_enc (
    .req_i  (lk_match),
    .idx_o  (lk_idx),
    .valid_o(lk_hit_o)
  );
  assign lk_data_o  = data_q[lk_idx];
  assign lk_wmask_o = wmask_q[lk_idx];
  assign lk_poison_o = poison_q[lk_idx] & wmask_q[lk_idx];

  axl_prio_enc #(
    .N(Entries)
  ) u_drain_enc (
    .req_i  (valid_q),
    .idx_o  (drain_idx),
    .valid_o(drain_valid_o)
  );
  assign drain_key_o   = key_q[drain_idx];
  assign drain_data_o  = data_q[drain_idx];
  assign drain_wmask_o = wmask_q[drain_idx];
  assign drain_poison_o = poison_q[drain_idx] & wmask_q[drain_idx];

  always_comb begin : drain_onehot
    drain_sel = '0;
    if (drain_i) begin
      drain_sel[drain_idx] = 1'b1;
    end
  end

  axl_prio_enc #(
    .N(Entries)
  ) u_free_enc (
    .req_i  (~valid_q),
    .idx_o  (free_idx),
    .valid_o(free_any)
  );

  // A coalescing insert goes to the matching entry, otherwise to the lowest free entry.
  always_comb begin : insert_target
    ins_new = '0;
    if (ins_i && !(|ins_match) && free_any) begin
      ins_new[free_idx] = 1'b1;
    end
    ins_sel = ins_i ? (ins_match | ins_new) : '0;
  end

  // The atomic port takes the lowest free entry that port A leaves.
  assign free_vec2 = ~valid_q & ~ins_new;

  axl_prio_enc #(
    .N(Entries)
  ) u_free2_enc (
    .req_i  (free_vec2),
    .idx_o  (free2_idx),
    .valid_o(free2_any)
  );

  always_comb begin : at_insert_target
    at_new = '0;
    if (at_ins_i && !(|at_match) && free2_any) begin
      at_new[free2_idx] = 1'b1;
    end
    at_sel = at_ins_i ? (at_match | at_new) : '0;
  end

  always_comb begin : state_next
    valid_d  = valid_q;
    wmask_d  = wmask_q;
    poison_d = poison_q;
    for (int e = 0; e < int'(Entries); e++) begin
      if (drain_sel[e] || (inv_i && inv_match[e])) begin
        valid_d[e] = 1'b0;
      end
      if (clr_i && clr_match[e]) begin
        wmask_d[e] = wmask_q[e] & ~clr_wmask_i;
        if ((wmask_q[e] & ~clr_wmask_i) == '0) begin
          valid_d[e] = 1'b0;
        end
      end
      if (ins_new[e]) begin
        valid_d[e]  = 1'b1;
        wmask_d[e]  = ins_wmask_i;
        poison_d[e] = ins_poison_i & ins_wmask_i;
      end else if (ins_sel[e]) begin
        wmask_d[e]  = wmask_q[e] | ins_wmask_i;
        poison_d[e] = (poison_q[e] & ~ins_wmask_i) | (ins_poison_i & ins_wmask_i);
      end
      if (at_new[e]) begin
        valid_d[e]  = 1'b1;
        wmask_d[e]  = at_ins_wmask_i;
        poison_d[e] = '0;
      end else if (at_sel[e]) begin
        wmask_d[e]  = wmask_q[e] | at_ins_wmask_i;
        poison_d[e] = poison_q[e] & ~at_ins_wmask_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q  <= '0;
      wmask_q  <= '0;
      poison_q <= '0;
      free_q   <= CntW'(Entries);
    end else begin
      valid_q  <= valid_d;
      wmask_q  <= wmask_d;
      poison_q <= poison_d;
      free_q  <= CntW'(Entries - $countones(valid_d));
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    for (int e = 0; e < int'(Entries); e++) begin
      if (ins_new[e]) begin
        key_q[e] <= ins_key_i;
      end else if (at_new[e]) begin
        key_q[e] <= at_ins_key_i;
      end
      for (int w = 0; w < int'(AXL_WORDS); w++) begin
        if (ins_sel[e] && ins_wmask_i[w]) begin
          data_q[e][w] <= ins_data_i[w];
        end else if (at_sel[e] && at_ins_wmask_i[w]) begin
          data_q[e][w] <= at_ins_data_i[w];
        end
      end
    end
  end

  assign free_cnt_o = free_q;
  assign full_o     = (free_q == '0);
  assign ent_valid_o = valid_q;
  assign ent_key_o   = key_q;

  `AXL_ASSERT(a_ins_room, ins_i |-> (|ins_match) || free_any, clk_i, rst_ni)
  `AXL_ASSERT(a_drain_valid, drain_i |-> drain_valid_o, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_one_entry_per_key, lk_match, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_ins_onehot, ins_sel, clk_i, rst_ni)
  `AXL_ASSERT(a_at_ins_room, at_ins_i |-> (|at_match) || free2_any, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_at_ins_onehot, at_sel, clk_i, rst_ni)
  `AXL_ASSERT(a_ports_apart, !(|(ins_sel & at_sel)), clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_drain_onehot, drain_sel, clk_i, rst_ni)
  `AXL_ASSERT(a_free_count, int'(free_q) == int'(Entries) - $countones(valid_q), clk_i, rst_ni)

endmodule
