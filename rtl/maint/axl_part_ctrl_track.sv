// -----------------------------------------------------------------------------------------------
// axl_part_ctrl_track -- in-flight tracker of scratchpad accesses for partition control.
// Function : per requester port, a pending bit per reorder buffer slot and read half, with the
//            way of the scratchpad read that set it: a scratchpad read (scratch = 1) sets both
//            halves of its slot, each read data half of that slot clears its bit. Per write
//            tracker (one per write burst or atomic, shared by the burst's line requests) a
//            count of issued line requests without their completion, and a scratchpad flag
//            with the way, set by a scratchpad line request of the tracker and cleared when the
//            count returns to zero (a burst lies in one way of the window). sp_busy_ways_o is
//            the OR over pending entries of their one-hot way, with the front ends' view of
//            decoded but not yet issued scratchpad line items.
// Latency  : an issued request shows in sp_busy_ways_o from the cycle after its issue; an
//            answer removes it from the cycle after it arrives. sp_busy_ways_o is
//            combinational from the pending registers and fe_sp_pend_ways_i.
// Handshake: observes the credited request links and the always-accepted answer links; no
//            back-pressure. A read slot is reused only after its answer, so a set and a clear
//            of one slot in one cycle belong to two requests and the set wins.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_part_ctrl_track
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic clk_i,
  input  logic rst_ni,
  // line requests leaving the front ends (the crossbar's inputs)
  input  logic       [Cfg.num_ports-1:0]                   port_req_valid_i,
  input  axl_req_t   [Cfg.num_ports-1:0]                   port_req_i,
  // answers reaching the front ends (the response crossbar's outputs)
  input  logic       [Cfg.num_ports-1:0]                   port_rdata_valid_i,
  input  axl_rdata_t [Cfg.num_ports-1:0]                   port_rdata_i,
  input  logic       [Cfg.num_ports-1:0]                   port_wack_valid_i,
  input  axl_wack_t  [Cfg.num_ports-1:0]                   port_wack_i,
  // scratchpad items decoded and not yet issued, per front end
  input  logic       [Cfg.num_ports-1:0][AXL_MAX_WAYS-1:0] fe_sp_pend_ways_i,
  // ways with a scratchpad access in flight
  output logic       [AXL_MAX_WAYS-1:0]                    sp_busy_ways_o
);

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned RobSlots = AXL_ROB_SLOTS;
  localparam int unsigned WrTrk = AXL_WR_TRK;
  localparam int unsigned Halves = 2;
  // Line requests of one write burst: a burst stays within 4 KiB, 64 lines
  localparam int unsigned MaxBurstLines = 4096 / AXL_LINE_BYTES;
  localparam int unsigned WrCntW = $clog2(MaxBurstLines + 1);

  `AXL_ELAB_CHECK(gen_chk_ports, (NumPorts >= 1) && (NumPorts <= AXL_MAX_PORTS),
                  "axl_part_ctrl_track: port count out of range")
  `AXL_ELAB_CHECK(gen_chk_rob, RobSlots == (1 << AXL_ROB_IDX_W),
                  "axl_part_ctrl_track: reorder buffer index width")
  `AXL_ELAB_CHECK(gen_chk_wtrk, WrTrk == (1 << AXL_WTRK_IDX_W),
                  "axl_part_ctrl_track: write tracker index width")

  logic [NumPorts-1:0][AXL_MAX_WAYS-1:0] port_busy;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    logic [RobSlots-1:0][Halves-1:0]        rd_pend_q;
    logic [RobSlots-1:0][Halves-1:0]        rd_pend_d;
    logic [RobSlots-1:0][AXL_WAY_IDX_W-1:0] rd_way_q;
    logic [WrTrk-1:0][WrCntW-1:0]           wr_cnt_q;   // line requests without completion
    logic [WrTrk-1:0][WrCntW-1:0]           wr_cnt_d;
    logic [WrTrk-1:0]                       wr_pend_q;  // the tracker has a scratchpad line
    logic [WrTrk-1:0]                       wr_pend_d;
    logic [WrTrk-1:0][AXL_WAY_IDX_W-1:0]    wr_way_q;
    logic                                   issue_rd;   // a scratchpad read
    logic                                   issue_wr;   // any write or atomic line request
    logic                                   issue_sp_wr;
    logic [AXL_MAX_WAYS-1:0]                busy;

    assign issue_rd    = port_req_valid_i[p] && port_req_i[p].scratch &&
                         (port_req_i[p].op == AXL_OP_READ);
    assign issue_wr    = port_req_valid_i[p] &&
                         (port_req_i[p].op inside {AXL_OP_WRITE, AXL_OP_ATOMIC});
    assign issue_sp_wr = issue_wr && port_req_i[p].scratch;

    // Reads: clear by the answer first, then set by a new request of the same slot.
    always_comb begin : rd_pend_next
      rd_pend_d = rd_pend_q;
      if (port_rdata_valid_i[p]) begin
        rd_pend_d[port_rdata_i[p].rob_slot][port_rdata_i[p].half] = 1'b0;
      end
      if (issue_rd) begin
        rd_pend_d[port_req_i[p].rob_slot] = '1;
      end
    end

    // Writes: every line request of a tracker counts; the scratchpad flag lasts until the
    // tracker's last line request has its completion.
    always_comb begin : wr_pend_next
      for (int t = 0; t < WrTrk; t++) begin
        logic inc;
        logic dec;
        inc          = issue_wr && (port_req_i[p].wtrk == AXL_WTRK_IDX_W'(t));
        dec          = port_wack_valid_i[p] && (port_wack_i[p].wtrk == AXL_WTRK_IDX_W'(t));
        wr_cnt_d[t]  = wr_cnt_q[t] + WrCntW'(inc) - WrCntW'(dec);
        wr_pend_d[t] = (wr_cnt_d[t] != '0) && (wr_pend_q[t] || (issue_sp_wr && inc));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : pend_regs
      if (!rst_ni) begin
        rd_pend_q <= '0;
        wr_cnt_q  <= '0;
        wr_pend_q <= '0;
      end else begin
        rd_pend_q <= rd_pend_d;
        wr_cnt_q  <= wr_cnt_d;
        wr_pend_q <= wr_pend_d;
      end
    end

    // Way of each entry, loaded with its scratchpad request; read only while it is pending.
    always_ff @(posedge clk_i) begin : way_regs
      if (issue_rd) begin
        rd_way_q[port_req_i[p].rob_slot] <= port_req_i[p].sp_way;
      end
      if (issue_sp_wr) begin
        wr_way_q[port_req_i[p].wtrk] <= port_req_i[p].sp_way;
      end
    end

    always_comb begin : busy_ways
      busy = fe_sp_pend_ways_i[p];
      for (int s = 0; s < RobSlots; s++) begin
        if (|rd_pend_q[s]) begin
          busy[rd_way_q[s]] = 1'b1;
        end
      end
      for (int t = 0; t < WrTrk; t++) begin
        if (wr_pend_q[t]) begin
          busy[wr_way_q[t]] = 1'b1;
        end
      end
    end

    assign port_busy[p] = busy;

    // A scratchpad read takes a slot whose earlier scratchpad read has been answered. A
    // completion has an issued line request; a burst's scratchpad lines share one way.
    `AXL_ASSERT(a_rd_slot_free,
                issue_rd |-> (rd_pend_q[port_req_i[p].rob_slot] == '0) ||
                             (port_rdata_valid_i[p] &&
                              (port_rdata_i[p].rob_slot == port_req_i[p].rob_slot)),
                clk_i, rst_ni)
    `AXL_ASSERT(a_wack_counted, port_wack_valid_i[p] |-> (wr_cnt_q[port_wack_i[p].wtrk] != '0),
                clk_i, rst_ni)
    `AXL_ASSERT(a_wr_cnt_room, issue_wr |-> (wr_cnt_q[port_req_i[p].wtrk] != '1), clk_i, rst_ni)
    `AXL_ASSERT(a_wr_one_way,
                issue_sp_wr && wr_pend_q[port_req_i[p].wtrk] |->
                    (wr_way_q[port_req_i[p].wtrk] == port_req_i[p].sp_way),
                clk_i, rst_ni)
    `AXL_ASSERT_KNOWN(a_valid_known, {
                      port_req_valid_i[p], port_rdata_valid_i[p], port_wack_valid_i[p]}, clk_i,
                      rst_ni)
  end

  always_comb begin : busy_or
    sp_busy_ways_o = '0;
    for (int p = 0; p < NumPorts; p++) begin
      sp_busy_ways_o |= port_busy[p];
    end
  end

endmodule
