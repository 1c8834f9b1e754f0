// -----------------------------------------------------------------------------------------------
// axl_bank_map -- map of the logical banks onto the good physical banks (bank sparing).
// Function : from the sampled disabled-bank mask: G good banks, U banks in use (B when G >= B,
//            else the largest power of two not above G, 0 when G is 0); logical bank n < U on
//            the n-th good physical bank in increasing index. Registers, once, in the cycle
//            after the sample: sel (physical p serves logical n), msel (physical p is on manager
//            slot n * B / U), run (physical p serves a bank), the bank-index bits dropped, the
//            mask of logical banks in use and the status record. A physical bank p can only
//            serve a logical bank n <= p (the n-th good bank has index n or more): the selects
//            of n > p are constant 0 and are not built.
// Latency  : valid_o one cycle after sampled_i; every output static from then to the next reset.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_map
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned NB  = Cfg.num_banks,
  localparam int unsigned NPB = axl_pbanks(Cfg)
) (
  input  logic clk_i,   // core clock
  input  logic rst_ni,  // core reset, active low, synchronized
  // fuse sample
  input  logic                      sampled_i,
  input  logic                      fuse_valid_i,
  input  logic [NPB-1:0]            dis_i,
  // map, static once valid_o is high
  output logic                      valid_o,
  output logic [NPB-1:0][NB-1:0]    sel_o,        // physical p serves logical n
  output logic [NPB-1:0][NB-1:0]    msel_o,       // physical p is on manager slot m
  output logic [NPB-1:0]            run_o,        // physical p serves a logical bank
  output logic [NB-1:0]             use_o,        // logical banks in use
  output logic                      any_o,        // at least one bank in use
  output logic [AXL_BANK_DROP_W-1:0] bank_drop_o,  // bank-index bits not in use
  output axl_spare_status_t         status_o
);

  localparam int unsigned BankBits = axl_bank_bits(Cfg);
  localparam int unsigned CntW = AXL_BANK_CNT_W;

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_bank_map: illegal configuration")
  `AXL_ELAB_CHECK(g_chk_spare, Cfg.num_spare >= 1, "axl_bank_map: only with a spare bank")
  `AXL_ELAB_CHECK(g_chk_cnt, NPB < (1 << CntW), "axl_bank_map: bank count width")

  // Map of the sampled mask (combinational, loaded once)
  logic [NPB-1:0]            good;
  logic [CntW-1:0]           good_cnt;   // G
  logic [CntW-1:0]           used_cnt;   // U
  logic [CntW-1:0]           used_bits;  // log2(U) (0 when U is 0)
  logic [NPB-1:0][CntW-1:0]  rank;       // good banks below p
  logic [NPB-1:0][NB-1:0]    sel_d;
  logic [NPB-1:0][NB-1:0]    msel_d;
  logic [NB-1:0]             use_d;
  axl_spare_status_t         status_d;

  assign good = ~dis_i;

  always_comb begin : rank_count
    logic [CntW-1:0] below;  // good banks below the bank of this iteration
    below = '0;
    for (int unsigned p = 0; p < NPB; p++) begin
      rank[p] = below;
      below   = below + CntW'(good[p]);
    end
    good_cnt = below;
  end

  // Banks in use: B when G >= B, else the largest power of two not above G.
  always_comb begin : banks_in_use
    used_cnt  = '0;
    used_bits = '0;
    if (int'(good_cnt) >= int'(NB)) begin
      used_cnt  = CntW'(NB);
      used_bits = CntW'(BankBits);
    end else if (good_cnt >= CntW'(4)) begin
      used_cnt  = CntW'(4);
      used_bits = CntW'(2);
    end else if (good_cnt >= CntW'(2)) begin
      used_cnt  = CntW'(2);
      used_bits = CntW'(1);
    end else if (good_cnt == CntW'(1)) begin
      used_cnt  = CntW'(1);
      used_bits = '0;
    end
  end

  // Logical bank n on the good physical bank of rank n; manager slot n << (b - u).
  always_comb begin : selects
    sel_d  = '0;
    msel_d = '0;
    for (int unsigned p = 0; p < NPB; p++) begin
      for (int unsigned n = 0; (n < NB) && (n <= p); n++) begin
        if (good[p] && (int'(rank[p]) == int'(n)) && (int'(n) < int'(used_cnt))) begin
          sel_d[p][n] = 1'b1;
        end
      end
      for (int unsigned m = 0; m < NB; m++) begin
        for (int unsigned n = 0; (n < NB) && (n <= p); n++) begin
          if (good[p] && (int'(rank[p]) == int'(n)) && (int'(n) < int'(used_cnt))
              && ((n << (BankBits - int'(used_bits))) == m)) begin
            msel_d[p][m] = 1'b1;
          end
        end
      end
    end
    for (int unsigned n = 0; n < NB; n++) begin
      use_d[n] = (int'(n) < int'(used_cnt));
    end
  end

  always_comb begin : status
    status_d            = '0;
    status_d.sampled    = 1'b1;
    status_d.fuse_valid = fuse_valid_i;
    status_d.degraded   = int'(used_cnt) < int'(NB);
    status_d.no_bank    = (good_cnt == '0);
    status_d.spare_used = (int'(used_cnt) == int'(NB)) && (dis_i != '0);
    status_d.banks_used = used_cnt;
    status_d.good       = good_cnt;
    status_d.disabled   = AXL_MAX_PBANKS'(dis_i);
    status_d.use_mask   = AXL_MAX_BANKS'(use_d);
    for (int unsigned p = 0; p < NPB; p++) begin
      status_d.running[p] = |sel_d[p];
      for (int unsigned n = 0; n < NB; n++) begin
        if (sel_d[p][n]) begin
          status_d.pbank[n] = AXL_PBANK_IDX_W'(p);
        end
      end
    end
  end

  // Map registers: written once, in the cycle after the sample.
  logic                      valid_q;
  logic                      load;
  logic [NPB-1:0][NB-1:0]    sel_q;
  logic [NPB-1:0][NB-1:0]    msel_q;
  logic [NB-1:0]             use_q;
  logic [AXL_BANK_DROP_W-1:0] drop_q;
  axl_spare_status_t         status_q;

  assign load = sampled_i && !valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : map_regs
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      sel_q    <= '0;
      msel_q   <= '0;
      use_q    <= '0;
      drop_q   <= '0;
      status_q <= '0;
    end else if (load) begin
      valid_q  <= 1'b1;
      sel_q    <= sel_d;
      msel_q   <= msel_d;
      use_q    <= use_d;
      drop_q   <= AXL_BANK_DROP_W'(BankBits - int'(used_bits));
      status_q <= status_d;
    end
  end

  assign valid_o     = valid_q;
  assign sel_o       = sel_q;
  assign msel_o      = msel_q;
  assign use_o       = use_q;
  assign any_o       = |use_q;
  assign bank_drop_o = drop_q;
  assign status_o    = status_q;

  for (genvar p = 0; p < NPB; p++) begin : gen_run
    assign run_o[p] = |sel_q[p];
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions: one good physical bank per logical bank in use, none for the others, at most
  // one logical bank per physical bank; the map is static once registered.
  // ---------------------------------------------------------------------------------------------
  for (genvar n = 0; n < NB; n++) begin : gen_chk_logical
    logic [NPB-1:0] col;   // physical banks that serve logical bank n
    logic [NPB-1:0] mcol;  // physical banks on manager slot n
    for (genvar p = 0; p < NPB; p++) begin : gen_col
      assign col[p]  = sel_q[p][n];
      assign mcol[p] = msel_q[p][n];
    end
    `AXL_ASSERT(a_one_pbank, valid_q |-> (use_q[n] ? $onehot(col) : (col == '0)), clk_i, rst_ni)
    `AXL_ASSERT_ONEHOT0(a_slot_onehot0, mcol, clk_i, rst_ni)
  end
  for (genvar p = 0; p < NPB; p++) begin : gen_chk_physical
    `AXL_ASSERT_ONEHOT0(a_one_lbank, sel_q[p], clk_i, rst_ni)
    `AXL_ASSERT(a_good_only, valid_q && dis_i[p] |-> (sel_q[p] == '0), clk_i, rst_ni)
    `AXL_ASSERT(a_same_run, (sel_q[p] == '0) == (msel_q[p] == '0), clk_i, rst_ni)
  end
  `AXL_ASSERT(a_static, valid_q |=> valid_q && $stable(sel_q) && $stable(msel_q) && $stable(use_q)
                        && $stable(drop_q) && $stable(status_q), clk_i, rst_ni)
  `AXL_ASSERT(a_load_after_sample, valid_q |-> sampled_i, clk_i, rst_ni)

endmodule
