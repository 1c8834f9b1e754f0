// -----------------------------------------------------------------------------------------------
// axl_regs_apb -- APB4 protocol side of the register block (APB clock domain only).
// Function : captures the request of an APB transfer (write, address, write data, strobes) in
//            its setup phase, hands it to the request synchronizer, and completes the access
//            phase when the result (read data, error) comes back from the core domain. PREADY,
//            PRDATA and PSLVERR come from registers: the response is taken into them at its
//            arrival and shown in the next APB cycle.
// Latency  : PREADY is low for the round trip through the two handshake synchronizers and one
//            core-clock cycle of register access, plus one APB cycle into the output registers;
//            then high for one cycle.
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
  // The response is taken during the access phase (APB holds it until PREADY) and shown from
  // the output registers in the next cycle, which completes the transfer.
  assign rsp_take = access && busy_q && rsp_valid_i && !pready_q;
  assign done     = pready_q;

  // Request valid: raised by the setup phase, dropped once the synchronizer takes it.
  always_comb begin
    req_valid_d = req_valid_q;
    if (setup && !busy_q) begin
      req_valid_d = 1'b1;
    end else if (req_ready_i) begin
      req_valid_d = 1'b0;
    end
  end

  // Busy from the setup phase to the completing access cycle.
  always_comb begin
    busy_d = busy_q;
    if (setup && !busy_q) begin
      busy_d = 1'b1;
    end else if (done) begin
      busy_d = 1'b0;
    end
  end

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      req_valid_q <= 1'b0;
      busy_q      <= 1'b0;
    end else begin
      req_valid_q <= req_valid_d;
      busy_q      <= busy_d;
    end
  end

  // Request payload: loaded in the setup phase, stable while the transfer is in flight.
  always_ff @(posedge pclk_i) begin
    if (setup && !busy_q) begin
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
  // next cycle only, with the read data and error (zero outside that cycle).
  assign rsp_ready_o = rsp_take;

  always_ff @(posedge pclk_i or negedge presetn_i) begin : out_regs
    if (!presetn_i) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= rsp_take;
      prdata_q  <= rsp_take ? rsp_rdata_i : '0;
      pslverr_q <= rsp_take && rsp_slverr_i;
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  `AXL_ASSERT(a_no_rsp_when_idle, rsp_valid_i |-> busy_q, pclk_i, presetn_i)
  `AXL_ASSERT(a_ready_in_access, pready_o |-> access, pclk_i, presetn_i)
  `AXL_ASSERT(a_req_stable, req_valid_q && !req_ready_i |=> req_valid_q && $stable(req_addr_q),
              pclk_i, presetn_i)
  `AXL_ASSERT(a_apb_addr_stable, access && !pready_o |=> $stable(paddr_i) && $stable(pwrite_i),
              pclk_i, presetn_i)
  `AXL_ASSERT_KNOWN(a_psel_known, psel_i, pclk_i, presetn_i)

endmodule
