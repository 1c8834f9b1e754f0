// -----------------------------------------------------------------------------------------------
// axl_regs_apb -- APB4 protocol side of the register block (APB clock domain only).
// Function : captures the request of an APB transfer (write, address, write data, strobes) in
//            its setup phase and issues it to the request synchronizer (once the crossing is out
//            of reset), and completes the access phase when the result (read data, error) comes
//            back from the core domain. A core reset (link_rst_ni low) after the request was
//            issued cuts the transfer: it completes with PSLVERR and read data 0, and no
//            response is taken for it. PREADY, PRDATA and PSLVERR come from registers: the
//            response is taken into them at its arrival and shown in the next APB cycle.
// Latency  : PREADY is low for the round trip through the two handshake synchronizers and one
//            core-clock cycle of register access, plus one APB cycle into the output registers
//            (and while the crossing is in reset); then high for one cycle.
// Handshake: APB4 towards the bus. Request and response sides are valid/ready towards the
//            synchronizers; the request register is stable from the setup phase until the
//            response, so the data crossing comes from flops of this domain.
//            PPROT is not decoded: every access type reaches the same registers.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_regs_apb
  import axl_pkg::*;
(
  input  logic pclk_i,
  input  logic presetn_i,
  input  logic link_rst_ni,  // crossing's APB half: presetn_i or the core reset, on pclk_i
  // APB4 subordinate
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [AXL_APB_ADDR_W-1:0] paddr_i,
  input  logic [AXL_APB_DATA_W-1:0] pwdata_i,
  input  logic [AXL_APB_STRB_W-1:0] pstrb_i,
  input  logic [AXL_APB_PROT_W-1:0] pprot_i,
  output logic [AXL_APB_DATA_W-1:0] prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,
  // request towards the core domain (valid/ready)
  output logic                      req_valid_o,
  input  logic                      req_ready_i,
  output logic                      req_write_o,
  output logic [AXL_APB_ADDR_W-1:0] req_addr_o,
  output logic [AXL_APB_DATA_W-1:0] req_wdata_o,
  output logic [AXL_APB_STRB_W-1:0] req_strb_o,
  // response from the core domain (valid/ready)
  input  logic                      rsp_valid_i,
  output logic                      rsp_ready_o,
  input  logic [AXL_APB_DATA_W-1:0] rsp_rdata_i,
  input  logic                      rsp_slverr_i
);

  logic                      setup;         // APB setup phase: capture the request
  logic                      access;        // APB access phase
  logic                      req_valid_q;   // request not yet taken by the synchronizer
  logic                      req_valid_d;
  logic                      busy_q;        // transfer in flight, waiting for the response
  logic                      busy_d;
  logic                      wait_q;        // request captured, not yet issued
  logic                      wait_d;
  logic                      link_up_q;     // the crossing is out of reset
  logic                      sent_q;        // request issued since the crossing's last reset
  logic                      sent_d;
  logic                      start;         // setup phase of a new transfer
  logic                      pend;          // a captured request is to be issued
  logic                      issue;         // the request is issued into the crossing
  logic                      cut;           // the transfer lost its request or response
  logic                      cut_take;      // a cut transfer completes this cycle
  logic                      req_write_q;
  logic [AXL_APB_ADDR_W-1:0] req_addr_q;
  logic [AXL_APB_DATA_W-1:0] req_wdata_q;
  logic [AXL_APB_STRB_W-1:0] req_strb_q;
  logic                      done;          // the access phase completes this cycle
  logic                      rsp_take;      // the response arrives and is registered
  logic                      pready_q;
  logic [AXL_APB_DATA_W-1:0] prdata_q;
  logic                      pslverr_q;

  assign setup  = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign start  = setup && !busy_q;
  // A request is issued in its setup phase; while the crossing is in reset (the core domain is
  // in reset) it waits, and is issued once link_up_q has risen, when the synchronizers' APB
  // halves are out of reset.
  assign pend   = start || wait_q;
  assign issue  = pend && link_up_q;
  // A reset of the crossing clears sent_q together with the synchronizers' APB halves: the
  // request or its response is lost (and none of it is presented after the reset), so the
  // transfer completes without a response.
  assign cut    = busy_q && !wait_q && !sent_q;
  // The response is taken during the access phase (APB holds it until PREADY) and shown from
  // the output registers in the next cycle, which completes the transfer.
  assign rsp_take = access && busy_q && sent_q && rsp_valid_i && !pready_q;
  assign cut_take = access && cut && !pready_q;
  assign done     = pready_q;

  // Transfer state, each flag set by one event and cleared by another: the request valid from
  // the issue until the synchronizer takes it; waiting from the setup phase until the issue;
  // sent from the issue until the transfer completes; busy from the setup phase to the
  // completing access cycle.
  assign req_valid_d = issue || (req_valid_q && !req_ready_i);
  assign wait_d      = pend && !issue;
  assign sent_d      = issue || (sent_q && !done);
  assign busy_d      = start || (busy_q && !done);

  always_ff @(posedge pclk_i or negedge presetn_i) begin : apb_regs
    if (!presetn_i) begin
      busy_q <= 1'b0;
      wait_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
      wait_q <= wait_d;
    end
  end

  // State of the request in the crossing: cleared by a reset of either domain.
  always_ff @(posedge pclk_i or negedge link_rst_ni) begin : link_regs
    if (!link_rst_ni) begin
      link_up_q   <= 1'b0;
      req_valid_q <= 1'b0;
      sent_q      <= 1'b0;
    end else begin
      link_up_q   <= 1'b1;
      req_valid_q <= req_valid_d;
      sent_q      <= sent_d;
    end
  end

  // Request payload: loaded in the setup phase, stable while the transfer is in flight.
  always_ff @(posedge pclk_i) begin
    if (start) begin
      req_write_q <= pwrite_i;
      req_addr_q  <= paddr_i;
      req_wdata_q <= pwdata_i;
      req_strb_q  <= pwrite_i ? pstrb_i : '0;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_write_o = req_write_q;
  assign req_addr_o  = req_addr_q;
  assign req_wdata_o = req_wdata_q;
  assign req_strb_o  = req_strb_q;

  // Completion: the response is consumed in the cycle it is registered; PREADY is high for the
  // next cycle only, with the read data and error (zero outside that cycle). A cut transfer
  // completes in its access phase with PSLVERR and read data 0.
  assign rsp_ready_o = rsp_take;

  always_ff @(posedge pclk_i or negedge presetn_i) begin : out_regs
    if (!presetn_i) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= rsp_take || cut_take;
      prdata_q  <= rsp_take ? rsp_rdata_i : '0;
      pslverr_q <= (rsp_take && rsp_slverr_i) || cut_take;
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // A response comes only for the issued request of the transfer in flight.
  `AXL_ASSERT(a_no_rsp_when_idle, rsp_valid_i |-> busy_q && sent_q, pclk_i, presetn_i)
  `AXL_ASSERT(a_wait_or_sent, !(wait_q && sent_q), pclk_i, presetn_i)
  `AXL_ASSERT(a_ready_in_access, pready_o |-> access, pclk_i, presetn_i)
  `AXL_ASSERT(a_req_stable, req_valid_q && !req_ready_i |=> req_valid_q && $stable(req_addr_q),
              pclk_i, link_rst_ni)
  `AXL_ASSERT(a_apb_addr_stable, access && !pready_o |=> $stable(paddr_i) && $stable(pwrite_i),
              pclk_i, presetn_i)
  `AXL_ASSERT_KNOWN(a_psel_known, psel_i, pclk_i, presetn_i)

endmodule
