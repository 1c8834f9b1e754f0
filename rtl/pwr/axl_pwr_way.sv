// -----------------------------------------------------------------------------------------------
// axl_pwr_way -- power sequencer of one way: ON, RET and OFF with their entry and exit sequences.
// Function : holds the way's requested state (REQ: software, wake, idle timer) and runs the
//            sequence that reaches it: to RET allocation off, gate closed, drain, retention
//            request and acknowledge; to OFF allocation off, clean-and-invalidate walk, gate
//            closed, drain, power-off request and acknowledge; back to ON the request falls,
//            its acknowledge falls (after OFF the way's tags are invalidated by a walk) and the
//            gate and allocation open. A wake request ends a drain to RET or a retention. The
//            idle timer requests RET after IDLE_LIMIT idle cycles.
// Latency  : alloc_off rises the edge after a sequence starts, way_on falls one edge later;
//            acknowledges are taken synchronized (ack_*_i from axl_sync).
// Handshake: ret_req/ack and off_req/ack four-phase; walk_req is a level held until walk_done.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_pwr_way
  import axl_pkg::*;
  import axl_pwr_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  // REQ and IDLE_LIMIT writes of the register block
  input  logic                      req_we_i,
  input  axl_way_pwr_e              req_i,
  input  logic                      idle_we_i,
  input  logic [AXL_PWR_IDLE_W-1:0] idle_limit_i,
  // protection of the scratchpad window: no low-power request of the idle timer
  input  logic                      idle_hold_i,
  // banks: the way has an access in flight (any bank); a wake request (any bank)
  input  logic                      busy_i,
  input  logic                      wake_req_i,
  // SoC power interface: requests (registers), acknowledges synchronized
  output logic                      ret_req_o,
  input  logic                      ret_ack_i,
  output logic                      off_req_o,
  input  logic                      off_ack_i,
  // power walk through the maintenance engine
  output logic                      walk_req_o,   // level until walk_done_i
  output logic                      walk_off_o,   // CLEAN_INV before power-off, else INVAL
  input  logic                      walk_done_i,
  // to the banks: access gate and allocation off (registers)
  output logic                      way_on_o,
  output logic                      alloc_off_o,
  // wake event (pulse), status
  output logic                      wake_evt_o,
  output axl_way_pwr_e              req_o,
  output axl_way_pwr_e              req_next_o,   // REQ at the end of this cycle
  output axl_way_pwr_e              state_o,
  output logic                      busy_o,       // not settled
  output logic                      wake_pend_o,
  output logic                      wake_up_o     // pulse: a wake set REQ to ON
);

  localparam int unsigned SettleW = $clog2(AXL_PWR_SETTLE + 2);

  logic [AXL_PS_N-1:0]       seq_q;
  logic [AXL_PS_N-1:0]       seq_d;
  axl_way_pwr_e              req_q;
  axl_way_pwr_e              req_d;
  axl_way_pwr_e              state_q;
  axl_way_pwr_e              state_d;
  logic                      ret_req_q;
  logic                      ret_req_d;
  logic                      off_req_q;
  logic                      off_req_d;
  logic                      way_on_q;
  logic                      way_on_d;
  logic                      alloc_off_q;
  logic                      alloc_off_d;
  logic                      wake_pend_q;
  logic                      wake_pend_d;
  logic                      wake_evt_q;
  logic                      wake_evt_d;
  logic                      wake_up_q;
  logic                      wake_up_d;
  logic [SettleW-1:0]        settle_q;
  logic [SettleW-1:0]        settle_d;
  logic [AXL_PWR_IDLE_W-1:0] idle_cnt_q;
  logic [AXL_PWR_IDLE_W-1:0] idle_cnt_d;
  logic                      wake;        // a wake request, pending or of this cycle
  logic                      wake_take;   // the wake sets REQ to ON in this cycle
  logic                      drained;     // settle count over and no access in flight
  logic                      idle;        // an idle cycle for the idle timer
  logic                      idle_fire;
  logic                      at_rest;     // gate and allocation open, REQ ON

  assign wake    = wake_pend_q || wake_req_i;
  assign drained = (settle_q == '0) && !busy_i;
  assign at_rest = seq_q[AXL_PS_ON] && way_on_q && !alloc_off_q;

  // ---------------------------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------------------------
  always_comb begin : seq_next
    seq_d       = seq_q;
    state_d     = state_q;
    ret_req_d   = ret_req_q;
    off_req_d   = off_req_q;
    way_on_d    = way_on_q;
    alloc_off_d = alloc_off_q;
    settle_d    = (settle_q != '0) ? settle_q - 1'b1 : settle_q;
    wake_evt_d  = 1'b0;
    wake_take   = 1'b0;
    case (1'b1)  // one-hot state (asserted)
      seq_q[AXL_PS_ON]: begin
        // a wake request that raced the way's return to ON: wake the parked accesses again
        wake_evt_d = way_on_q && wake;
        if (!way_on_q) begin
          // back from OFF: the gate opens first, allocation the cycle after
          way_on_d = 1'b1;
        end else if (req_q == AXL_WAY_RET) begin
          alloc_off_d = 1'b1;
          settle_d    = SettleW'(AXL_PWR_SETTLE + 1);
          seq_d       = '0;
          seq_d[AXL_PS_RDRAIN] = 1'b1;
        end else if (req_q == AXL_WAY_OFF) begin
          alloc_off_d = 1'b1;
          seq_d       = '0;
          seq_d[AXL_PS_OWALK] = 1'b1;
        end else begin
          alloc_off_d = 1'b0;
        end
      end
      seq_q[AXL_PS_RDRAIN]: begin
        way_on_d = 1'b0;
        if (wake) begin
          // abandoned before the request went out: back to ON at once
          wake_take  = 1'b1;
          way_on_d   = 1'b1;
          wake_evt_d = 1'b1;
          seq_d      = '0;
          seq_d[AXL_PS_ON] = 1'b1;
        end else if (drained && !way_on_q) begin
          ret_req_d = 1'b1;
          seq_d     = '0;
          seq_d[AXL_PS_RREQ] = 1'b1;
        end
      end
      seq_q[AXL_PS_RREQ]: begin
        if (ret_ack_i) begin
          state_d = AXL_WAY_RET;
          seq_d   = '0;
          seq_d[AXL_PS_RET] = 1'b1;
        end
      end
      seq_q[AXL_PS_RET]: begin
        if (wake || (req_q != AXL_WAY_RET)) begin
          wake_take = wake;
          ret_req_d = 1'b0;
          seq_d     = '0;
          seq_d[AXL_PS_REXIT] = 1'b1;
        end
      end
      seq_q[AXL_PS_REXIT]: begin
        if (!ret_ack_i) begin
          state_d    = AXL_WAY_ON;
          way_on_d   = 1'b1;
          wake_evt_d = 1'b1;
          seq_d      = '0;
          seq_d[AXL_PS_ON] = 1'b1;
        end
      end
      seq_q[AXL_PS_OWALK]: begin
        if (walk_done_i) begin
          way_on_d = 1'b0;
          settle_d = SettleW'(AXL_PWR_SETTLE);
          seq_d    = '0;
          seq_d[AXL_PS_ODRAIN] = 1'b1;
        end
      end
      seq_q[AXL_PS_ODRAIN]: begin
        if (drained) begin
          off_req_d = 1'b1;
          seq_d     = '0;
          seq_d[AXL_PS_OREQ] = 1'b1;
        end
      end
      seq_q[AXL_PS_OREQ]: begin
        if (off_ack_i) begin
          state_d = AXL_WAY_OFF;
          seq_d   = '0;
          seq_d[AXL_PS_OFF] = 1'b1;
        end
      end
      seq_q[AXL_PS_OFF]: begin
        if (req_q != AXL_WAY_OFF) begin
          off_req_d = 1'b0;
          seq_d     = '0;
          seq_d[AXL_PS_OEXIT] = 1'b1;
        end
      end
      seq_q[AXL_PS_OEXIT]: begin
        if (!off_ack_i) begin
          seq_d = '0;
          seq_d[AXL_PS_OINIT] = 1'b1;
        end
      end
      seq_q[AXL_PS_OINIT]: begin
        if (walk_done_i) begin
          state_d = AXL_WAY_ON;
          seq_d   = '0;
          seq_d[AXL_PS_ON] = 1'b1;
        end
      end
      default: begin
        seq_d = seq_q;
      end
    endcase
  end

  assign walk_req_o = seq_q[AXL_PS_OWALK] || seq_q[AXL_PS_OINIT];
  assign walk_off_o = seq_q[AXL_PS_OWALK];

  // ---------------------------------------------------------------------------------------------
  // Requested state, wake request, idle timer
  // ---------------------------------------------------------------------------------------------
  assign idle = (idle_limit_i != '0) && at_rest && (req_q == AXL_WAY_ON) && !idle_hold_i &&
                !busy_i && !wake;
  assign idle_fire = idle && (idle_cnt_q == idle_limit_i - 1'b1);

  always_comb begin : req_next
    req_d = req_q;
    if (req_we_i) begin
      req_d = req_i;
    end else if (wake_take) begin
      req_d = AXL_WAY_ON;
    end else if (idle_fire) begin
      req_d = AXL_WAY_RET;
    end
  end

  assign wake_up_d   = wake_take;
  // a wake is used by a drain or retention exit, or answered with an event once the way is on
  assign wake_pend_d = wake && !wake_take && !(seq_q[AXL_PS_ON] && way_on_q);
  assign idle_cnt_d  = (idle && !idle_fire && !idle_we_i) ? idle_cnt_q + 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin : regs
    if (!rst_ni) begin
      seq_q       <= AXL_PS_N'(1) << AXL_PS_ON;
      req_q       <= AXL_WAY_ON;
      state_q     <= AXL_WAY_ON;
      ret_req_q   <= 1'b0;
      off_req_q   <= 1'b0;
      way_on_q    <= 1'b1;
      alloc_off_q <= 1'b0;
      wake_pend_q <= 1'b0;
      wake_evt_q  <= 1'b0;
      wake_up_q   <= 1'b0;
      settle_q    <= '0;
      idle_cnt_q  <= '0;
    end else begin
      seq_q       <= seq_d;
      req_q       <= req_d;
      state_q     <= state_d;
      ret_req_q   <= ret_req_d;
      off_req_q   <= off_req_d;
      way_on_q    <= way_on_d;
      alloc_off_q <= alloc_off_d;
      wake_pend_q <= wake_pend_d;
      wake_evt_q  <= wake_evt_d;
      wake_up_q   <= wake_up_d;
      settle_q    <= settle_d;
      idle_cnt_q  <= idle_cnt_d;
    end
  end

  assign ret_req_o   = ret_req_q;
  assign off_req_o   = off_req_q;
  assign way_on_o    = way_on_q;
  assign alloc_off_o = alloc_off_q;
  assign wake_evt_o  = wake_evt_q;
  assign wake_up_o   = wake_up_q;
  assign req_o       = req_q;
  assign req_next_o  = req_d;
  assign state_o     = state_q;
  assign wake_pend_o = wake_pend_q;
  // settled: at rest in the requested state, nothing pending
  assign busy_o = !((seq_q[AXL_PS_ON] && way_on_q && !alloc_off_q && (req_q == AXL_WAY_ON)) ||
                    (seq_q[AXL_PS_RET] && (req_q == AXL_WAY_RET) && !wake_pend_q) ||
                    (seq_q[AXL_PS_OFF] && (req_q == AXL_WAY_OFF)));

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_seq_onehot, $onehot(seq_q), clk_i, rst_ni)
  `AXL_ASSERT(a_req_legal, req_q != AXL_WAY_RSVD, clk_i, rst_ni)
  // four-phase protocol of each pair, and one pair away from idle at a time
  `AXL_ASSERT(a_ret_rise, $rose(ret_req_q) |-> !ret_ack_i && !off_req_q && !off_ack_i, clk_i,
              rst_ni)
  `AXL_ASSERT(a_ret_hold, ret_req_q && !ret_ack_i |=> ret_req_q, clk_i, rst_ni)
  `AXL_ASSERT(a_ret_fall, $fell(ret_req_q) |-> ret_ack_i, clk_i, rst_ni)
  `AXL_ASSERT(a_ret_low, !ret_req_q && ret_ack_i |=> !ret_req_q, clk_i, rst_ni)
  `AXL_ASSERT(a_off_rise, $rose(off_req_q) |-> !off_ack_i && !ret_req_q && !ret_ack_i, clk_i,
              rst_ni)
  `AXL_ASSERT(a_off_hold, off_req_q && !off_ack_i |=> off_req_q, clk_i, rst_ni)
  `AXL_ASSERT(a_off_fall, $fell(off_req_q) |-> off_ack_i, clk_i, rst_ni)
  `AXL_ASSERT(a_off_low, !off_req_q && off_ack_i |=> !off_req_q, clk_i, rst_ni)
  `AXL_ASSERT(a_one_pair, !((ret_req_q || ret_ack_i) && (off_req_q || off_ack_i)), clk_i, rst_ni)
  // the SoC side of the protocol (acknowledges as seen after the synchronizer)
  `AXL_ASSERT(a_ret_ack_rise, $rose(ret_ack_i) |-> ret_req_q, clk_i, rst_ni)
  `AXL_ASSERT(a_ret_ack_fall, $fell(ret_ack_i) |-> !ret_req_q, clk_i, rst_ni)
  `AXL_ASSERT(a_off_ack_rise, $rose(off_ack_i) |-> off_req_q, clk_i, rst_ni)
  `AXL_ASSERT(a_off_ack_fall, $fell(off_ack_i) |-> !off_req_q, clk_i, rst_ni)
  // the gate is closed whenever the RAMs may be in a low-power state, and allocation with it
  `AXL_ASSERT(a_gate_low_power, ret_req_q || ret_ack_i || off_req_q || off_ack_i |-> !way_on_q,
              clk_i, rst_ni)
  `AXL_ASSERT(a_gate_alloc, !way_on_q |-> alloc_off_q, clk_i, rst_ni)
  // no demand hit can find a line of a way in an OFF sequence after its walk
  logic off_seq;  // in an OFF sequence after the walk: the way holds no valid line
  assign off_seq = seq_q[AXL_PS_ODRAIN] || seq_q[AXL_PS_OREQ] || seq_q[AXL_PS_OFF] ||
                   seq_q[AXL_PS_OEXIT] || seq_q[AXL_PS_OINIT];
  `AXL_ASSERT(a_no_wake_off, wake_req_i |-> !off_seq, clk_i, rst_ni)
  `AXL_ASSERT(a_walk_done_in_walk, walk_done_i |-> walk_req_o, clk_i, rst_ni)

endmodule
