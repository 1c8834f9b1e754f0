// -----------------------------------------------------------------------------------------------
// axl_bank_pwr -- power side of a bank: idle clock gate, per-way busy and wake requests.
// Function : gates the bank's pipeline clock (axl_clk_gate) while the bank is quiet (nothing in
//            S0 to S5, queues and buffers empty, no refill or write-back response due) and
//            nothing arrives, after four quiet cycles; any arrival (a link valid, the wake
//            event, a change of the regulation state or of the configuration) opens it in the
//            same cycle. Reports per way the accesses in flight (S3 data array access, merge
//            buffer words and inserts, refills due into the way) and registers the wake
//            requests of S2.
// Latency  : the enable of cycle n acts at the edge ending cycle n; busy, wake requests and the
//            gated-cycle flag are registers (one edge after their causes).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_bank_pwr
  import axl_pkg::*;
  import axl_pwr_pkg::*;
#(
  parameter axl_cfg_t     Cfg  = AXL_CFG_GATEWAY,
  // derived
  localparam int unsigned Ways = Cfg.num_ways,
  localparam int unsigned WayW = axl_w(Ways)
) (
  input  logic clk_i,      // core clock
  input  logic rst_ni,
  input  logic test_en_i,  // opens the gate
  input  logic cg_dis_i,   // PWR_CTRL.CG_DIS: gate always open
  // gated pipeline clock of the bank
  output logic clk_g_o,
  // arrivals: inputs that start work or change registered state
  input  logic          arrive_i,      // a link valid or the wake event
  input  axl_reg_cfg_t  cfg_i,
  input  axl_reg_cfg_t  cfg_q_i,       // the bank's configuration register
  input  axl_bw_state_t bw_state_i,
  // quiet: from registers of the bank only
  input  logic          quiet_i,
  // accesses in flight per way
  input  logic [Ways-1:0] da_way_i,      // S3 data array access (FILL, hit, drain)
  input  logic [Ways-1:0] wmb_ways_i,    // merge buffer entries, S4 and S5 inserts
  input  logic            alloc_i,       // S3 allocates an MSHR that will fill a way
  input  logic [WayW-1:0] alloc_way_i,
  input  logic            fill_i,        // S3 performs the FILL of an allocating MSHR
  input  logic [WayW-1:0] fill_way_i,
  input  logic [Ways-1:0] wake_req_i,    // S2: wake requests (combinational)
  // outputs (registers)
  output logic [Ways-1:0] busy_o,
  output logic [Ways-1:0] wake_req_o,
  output logic            cg_gated_o
);

  localparam int unsigned CntW = $clog2(Cfg.num_mshr + 1);
  localparam int unsigned HoldW = $clog2(AXL_PWR_CG_HOLD + 1);

  logic [Ways-1:0][CntW-1:0] fill_cnt_q;    // refills due into each way
  logic [Ways-1:0]           fill_due;
  logic [Ways-1:0]           busy_q;
  logic [Ways-1:0]           wake_q;
  logic [HoldW-1:0]          quiet_cnt_q;
  logic                      gated_q;
  axl_bw_state_t             bw_q;
  logic                      arrive;
  logic                      en;

  // ---------------------------------------------------------------------------------------------
  // Idle clock gate
  // ---------------------------------------------------------------------------------------------
  assign arrive = arrive_i || (cfg_i != cfg_q_i) || (bw_state_i != bw_q) || bw_state_i.win_start;
  assign en     = cg_dis_i || !quiet_i || arrive || (quiet_cnt_q < HoldW'(AXL_PWR_CG_HOLD));

  axl_clk_gate u_cg (
    .clk_i    (clk_i),
    .en_i     (en),
    .test_en_i(test_en_i),
    .clk_o    (clk_g_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : cg_regs
    if (!rst_ni) begin
      quiet_cnt_q <= '0;
      gated_q     <= 1'b0;
      bw_q        <= '0;
    end else begin
      if (quiet_i && !arrive) begin
        if (quiet_cnt_q < HoldW'(AXL_PWR_CG_HOLD)) begin
          quiet_cnt_q <= quiet_cnt_q + 1'b1;
        end
      end else begin
        quiet_cnt_q <= '0;
      end
      gated_q <= !en && !test_en_i;
      bw_q    <= bw_state_i;
    end
  end

  assign cg_gated_o = gated_q;

  // ---------------------------------------------------------------------------------------------
  // Accesses in flight per way; wake requests
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : fill_counts
    if (!rst_ni) begin
      fill_cnt_q <= '0;
    end else begin
      for (int w = 0; w < int'(Ways); w++) begin
        fill_cnt_q[w] <= fill_cnt_q[w] + CntW'(alloc_i && (alloc_way_i == WayW'(w)))
                       - CntW'(fill_i && (fill_way_i == WayW'(w)));
      end
    end
  end

  always_comb begin : due
    for (int w = 0; w < int'(Ways); w++) begin
      fill_due[w] = (fill_cnt_q[w] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : out_regs
    if (!rst_ni) begin
      busy_q <= '0;
      wake_q <= '0;
    end else begin
      busy_q <= da_way_i | wmb_ways_i | fill_due | (alloc_i ? (Ways'(1) << alloc_way_i) : '0);
      wake_q <= wake_req_i;
    end
  end

  assign busy_o     = busy_q;
  assign wake_req_o = wake_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  for (genvar w = 0; w < int'(Ways); w++) begin : g_chk
    `AXL_ASSERT(a_fill_cnt_range, int'(fill_cnt_q[w]) <= int'(Cfg.num_mshr), clk_i, rst_ni)
    `AXL_ASSERT(a_fill_owed, fill_i && (fill_way_i == WayW'(w)) |-> (fill_cnt_q[w] != '0), clk_i,
                rst_ni)
  end
  // the gate is open whenever the bank has work or something arrives
  `AXL_ASSERT(a_gate_open, !quiet_i || arrive |-> en, clk_i, rst_ni)
  // a quiet bank has no refill due into any way
  `AXL_ASSERT(a_quiet_no_fill, quiet_i |-> (fill_due == '0), clk_i, rst_ni)

endmodule
