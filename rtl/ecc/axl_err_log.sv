// -----------------------------------------------------------------------------------------------
// axl_err_log -- error log: first error with its location and syndrome, error counters.
// Function : takes at most one error event per bank and cycle. The first event since the last
//            clear is kept (valid, kind, bank, set, way, word, line address, syndrome); when
//            several banks report in one cycle the lowest bank is the one logged. Every event
//            counts: correctable kinds (*_CE) in a saturating CE counter, all other kinds
//            (uncorrectable, downstream write-back and fill errors) in a saturating UE counter.
//            The overflow flag sets for an event that arrives while an error is logged,
//            including the higher banks of the cycle that logs the first one.
// Latency  : one edge from event to log_o.
// Handshake: events are always accepted. clear_i (pulse) empties the log and zeroes the
//            counters; events of the same cycle are recorded after the clear.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_err_log
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic clk_i,
  input  logic rst_ni,
  // error events, one per bank
  input  logic         [Cfg.num_banks-1:0] err_valid_i,
  input  axl_err_evt_t [Cfg.num_banks-1:0] err_i,
  // clear from the register block (pulse)
  input  logic                             clear_i,
  // log contents
  output axl_err_log_t                     log_o
);

  localparam int unsigned NumBanks = Cfg.num_banks;
  localparam int unsigned CntW = AXL_ERR_CNT_W;
  localparam int unsigned EvtCntW = $clog2(AXL_MAX_BANKS + 1);
  localparam logic [CntW-1:0] CntMax = '1;

  `AXL_ELAB_CHECK(gen_chk_banks, (NumBanks >= 1) && (NumBanks <= AXL_MAX_BANKS),
                  "axl_err_log: bank count out of range")

  // Log registers
  logic              valid_q;
  logic              valid_d;
  axl_err_evt_t      first_q;
  axl_err_evt_t      first_d;
  logic              first_en;
  logic [CntW-1:0]   ce_count_q;
  logic [CntW-1:0]   ce_count_d;
  logic [CntW-1:0]   ue_count_q;
  logic [CntW-1:0]   ue_count_d;
  logic              overflow_q;
  logic              overflow_d;

  // Events of this cycle
  logic [EvtCntW-1:0] ce_events;
  logic [EvtCntW-1:0] ue_events;
  logic [EvtCntW-1:0] all_events;
  logic               any_event;
  axl_err_evt_t       lowest_evt;

  // Log state as seen by this cycle's events: empty after a clear.
  logic               base_valid;
  logic [CntW-1:0]    base_ce;
  logic [CntW-1:0]    base_ue;
  logic               base_overflow;

  function automatic logic is_ce(axl_err_kind_e kind);
    return (kind == AXL_ERR_DATA_CE) || (kind == AXL_ERR_TAG_CE);
  endfunction

  // Saturating add of a small event count
  function automatic logic [CntW-1:0] sat_add(logic [CntW-1:0] cnt, logic [EvtCntW-1:0] inc);
    logic [CntW:0] sum;
    sum = {1'b0, cnt} + (CntW + 1)'(inc);
    return sum[CntW] ? CntMax : sum[CntW-1:0];
  endfunction

  // Event counts and the lowest reporting bank
  always_comb begin
    ce_events  = '0;
    ue_events  = '0;
    lowest_evt = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (err_valid_i[b]) begin
        lowest_evt      = err_i[b];
        lowest_evt.bank = AXL_BANK_IDX_W'(b);
        if (is_ce(err_i[b].kind)) begin
          ce_events = ce_events + EvtCntW'(1);
        end else begin
          ue_events = ue_events + EvtCntW'(1);
        end
      end
    end
  end

  assign all_events = ce_events + ue_events;
  assign any_event  = (all_events != '0);

  always_comb begin
    base_valid    = clear_i ? 1'b0 : valid_q;
    base_ce       = clear_i ? '0 : ce_count_q;
    base_ue       = clear_i ? '0 : ue_count_q;
    base_overflow = clear_i ? 1'b0 : overflow_q;
  end

  // First error capture
  always_comb begin
    first_en = any_event && !base_valid;
    first_d  = lowest_evt;
    valid_d  = base_valid || any_event;
  end

  // Counters and overflow: a second event of the cycle that logs the first also overflows.
  always_comb begin
    ce_count_d = sat_add(base_ce, ce_events);
    ue_count_d = sat_add(base_ue, ue_events);
    overflow_d = base_overflow || (base_valid && any_event) || (all_events > EvtCntW'(1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      ce_count_q <= '0;
      ue_count_q <= '0;
      overflow_q <= 1'b0;
    end else begin
      valid_q    <= valid_d;
      ce_count_q <= ce_count_d;
      ue_count_q <= ue_count_d;
      overflow_q <= overflow_d;
    end
  end

  // The captured event is datapath: loaded only when the first error arrives.
  always_ff @(posedge clk_i) begin
    if (first_en) begin
      first_q <= first_d;
    end
  end

  always_comb begin
    log_o          = '0;
    log_o.valid    = valid_q;
    log_o.first    = valid_q ? first_q : '0;
    log_o.ce_count = ce_count_q;
    log_o.ue_count = ue_count_q;
    log_o.overflow = overflow_q;
  end

  `AXL_ASSERT_KNOWN(a_err_valid_known, err_valid_i, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_clear_known, clear_i, clk_i, rst_ni)
  `AXL_ASSERT(a_overflow_needs_valid, overflow_q |-> valid_q, clk_i, rst_ni)

endmodule
