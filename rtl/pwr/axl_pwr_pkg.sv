// -----------------------------------------------------------------------------------------------
// axl_pwr_pkg -- definitions of way power gating and idle clock gating.
// Function : the sequencer states of a way (one-hot index), the register block's configuration
//            of the power controller and the controller's status toward the register block.
// Latency  : none (package).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
package axl_pwr_pkg;
  import axl_pkg::*;

  localparam int unsigned AXL_PWR_IDLE_W = 24;  // IDLE_LIMIT field
  localparam int unsigned AXL_PWR_CNT_W = 32;  // state-cycle, wake and gated-cycle counters
  // Cycles after a way's gate closes before its busy reports are trusted: the bank's
  // configuration register, an allocation in S3, the MSHR file and the busy register.
  localparam int unsigned AXL_PWR_SETTLE = 8;
  // Cycles a bank's pipeline clock stays on after the last activity (registered pulses end).
  localparam int unsigned AXL_PWR_CG_HOLD = 4;

  // Sequencer states of one way, as bit indices of its one-hot state vector.
  typedef enum int unsigned {
    AXL_PS_ON     = 0,   // on; gate and allocation open while REQ is ON
    AXL_PS_RDRAIN = 1,   // to RET: allocation off, gate closed, accesses in flight drain
    AXL_PS_RREQ   = 2,   // retention request out, waiting for its acknowledge
    AXL_PS_RET    = 3,   // in retention
    AXL_PS_REXIT  = 4,   // retention request withdrawn, waiting for the acknowledge to fall
    AXL_PS_OWALK  = 5,   // to OFF: allocation off, clean-and-invalidate walk of the way
    AXL_PS_ODRAIN = 6,   // gate closed, accesses in flight drain
    AXL_PS_OREQ   = 7,   // power-off request out, waiting for its acknowledge
    AXL_PS_OFF    = 8,   // powered off
    AXL_PS_OEXIT  = 9,   // power-off request withdrawn, waiting for the acknowledge to fall
    AXL_PS_OINIT  = 10,  // invalidate walk of the way's tags, then ON
    AXL_PS_N      = 11
  } axl_pwr_seq_e;

  // Register block -> power controller (registers of axl_regs_pwr)
  typedef struct packed {
    logic                                          req_we;      // pulse: WAY_PWR written
    axl_way_pwr_e [AXL_MAX_WAYS-1:0]               req;         // REQ per way, as written
    logic         [AXL_MAX_WAYS-1:0]               idle_we;     // pulse: IDLE_LIMIT written
    logic         [AXL_MAX_WAYS-1:0][AXL_PWR_IDLE_W-1:0] idle_limit;  // 0: timer off
    logic                                          cg_dis;      // PWR_CTRL.CG_DIS
  } axl_pwr_cfg_t;

  // Power controller -> register block (registers of axl_pwr_ctrl)
  typedef struct packed {
    axl_way_pwr_e [AXL_MAX_WAYS-1:0] req;       // REQ per way (software, wake, idle timer)
    axl_way_pwr_e [AXL_MAX_WAYS-1:0] state;     // state reached last
    logic         [AXL_MAX_WAYS-1:0] busy;      // not settled
    logic         [AXL_MAX_WAYS-1:0] wake;      // wake request pending
    logic                            settled;   // every way settled
    logic                            walk;      // a power walk runs or waits for the engine
    logic [AXL_WAY_IDX_W-1:0]        walk_way;  // its way
    logic                            walk_off;  // CLEAN_INV before power-off (else INVAL)
    logic                            done;      // pulse: every way settled again (PWR_DONE)
    logic         [AXL_MAX_WAYS-1:0] wake_up;   // pulse per way: a wake set its REQ to ON
  } axl_pwr_status_t;

endpackage
