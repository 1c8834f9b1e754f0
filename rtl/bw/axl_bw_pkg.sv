// -----------------------------------------------------------------------------------------------
// axl_bw_pkg -- definitions of per-partition bandwidth regulation.
// Function : field widths and limits of the regulation window and the line counts, the
//            configuration record from the register block (axl_regs_bw) to the regulation unit
//            (axl_bw_reg) and the status record back (Bandwidth regulation chapter). The links
//            to the banks and the memory-side managers (axl_bw_charge_t, axl_bw_state_t) are in
//            axl_pkg.
// Latency  : none (definitions only).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
package axl_bw_pkg;
  import axl_pkg::*;

  localparam int unsigned AXL_BW_WIN_W = 16;  // window length field, cycles
  localparam int unsigned AXL_BW_WIN_MIN = 64;  // the specification's shortest window
  localparam int unsigned AXL_BW_WIN_RST = 4096;  // window length after reset
  localparam int unsigned AXL_BW_LINES_W = 16;  // MAX, MIN and the per-window line count
  localparam logic [AXL_BW_LINES_W-1:0] AXL_BW_UNLIMITED = '1;  // MAX value: no limit
  // Lines charged to one partition in one cycle: two a bank (a refill and a write-back)
  localparam int unsigned AXL_BW_CHG_W = $clog2(2 * AXL_MAX_BANKS + 1);
  localparam int unsigned AXL_BW_QUOTA_W = AXL_MSHR_IDX_W + 1;  // MSHRs a partition may hold
  // A demoted miss in a bank's replay queue is offered as a normal one once this many younger
  // demand requests of the bank have left its input queue (the age stamps' distance).
  localparam int unsigned AXL_BW_DEMOTE_AGE = 16;
  // Aging limit of the memory-side managers' AR and AW arbiters, cycles: a demoted refill or
  // write-back request that has waited longer is granted ahead of the others.
  localparam int unsigned AXL_BW_ISSUE_AGE = 64;

  // Configuration of the regulation unit, from core-domain registers.
  typedef struct packed {
    logic [AXL_BW_WIN_W-1:0]                      win_len;    // 64 to 65,535 cycles
    logic                                         restart;    // pulse: new window next cycle
    logic [AXL_MAX_PARTS-1:0][AXL_BW_LINES_W-1:0] max_lines;  // AXL_BW_UNLIMITED: no limit
    logic [AXL_MAX_PARTS-1:0][AXL_BW_LINES_W-1:0] min_lines;
    logic [AXL_MAX_PARTS-1:0]                     hard;
    logic [AXL_MAX_PARTS-1:0][AXL_BW_QUOTA_W-1:0] quota;
  } axl_bw_cfg_t;

  // Status of the regulation unit toward the register block (registered).
  typedef struct packed {
    logic [AXL_MAX_PARTS-1:0][AXL_BW_CHG_W-1:0]   charged;    // lines charged a cycle ago
    logic [AXL_MAX_PARTS-1:0][AXL_BW_LINES_W-1:0] win_lines;  // lines of the current window
    logic [AXL_MAX_PARTS-1:0]                     throttled;  // hold or demote of the state
  } axl_bw_stat_t;

  // Priority class of a partition at S0 and at the manager ports.
  typedef enum logic [1:0] {
    AXL_BW_CLASS_DEMOTED = 2'd0,  // over its maximum with the soft limit
    AXL_BW_CLASS_NORMAL  = 2'd1,
    AXL_BW_CLASS_BOOSTED = 2'd2   // under its minimum
  } axl_bw_class_e;

  function automatic axl_bw_class_e axl_bw_class(
    logic [AXL_MAX_PARTS-1:0] boost, logic [AXL_MAX_PARTS-1:0] demote, logic [AXL_PART_W-1:0] part);
    if (boost[part]) begin
      return AXL_BW_CLASS_BOOSTED;
    end
    if (demote[part]) begin
      return AXL_BW_CLASS_DEMOTED;
    end
    return AXL_BW_CLASS_NORMAL;
  endfunction

  // The regulation state with regulation off (as after reset): nothing held, demoted or
  // boosted, every quota at the MSHR count of a bank.
  // verilator lint_off UNUSEDSIGNAL
  // Reason: MSHR counts fit the quota field (checked where the configuration is checked).
  function automatic axl_bw_state_t axl_bw_state_off(int unsigned num_mshr);
    axl_bw_state_t s;
    s = '0;
    for (int p = 0; p < AXL_MAX_PARTS; p++) begin
      s.mshr_quota[p] = AXL_BW_QUOTA_W'(num_mshr);
    end
    return s;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
