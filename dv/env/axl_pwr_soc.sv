// -----------------------------------------------------------------------------------------------
// axl_pwr_soc -- shared state of the testbench's SoC power controller model (axl_pwr_model).
// Function : the acknowledge timing the model applies (a fixed delay plus a random jitter, in
//            core cycles, from the plus-arguments +PWR_ACK_DELAY=<n> and +PWR_ACK_JITTER=<n>;
//            a test may change them at run time), a per-way hold that keeps an acknowledge from
//            changing while set (a test checks that the sequence waits for it), and what the
//            model saw: per way the domain's state on the SoC side, the completed handshakes of
//            each kind, the cycles of the last request edge, retention exit and data array
//            access, the retention exits while software asked RET (wake-ups; the register
//            driver keeps what software asked of each way here), and the accesses of a way
//            whose domain was not ON (each also an assertion failure). Static members only:
//            the model module writes them, the tests and the cover points read them.
// Latency  : none (state only).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
class axl_pwr_soc;
  // Domain state of a way as the SoC power controller sees it: ON (both requests and both
  // acknowledges low), entering (a request high, its acknowledge low), RET or OFF (request and
  // acknowledge high), leaving (the request low, its acknowledge still high)
  typedef enum int {
    SOC_ON = 0,
    SOC_TO_RET = 1,
    SOC_RET = 2,
    SOC_FROM_RET = 3,
    SOC_TO_OFF = 4,
    SOC_OFF = 5,
    SOC_FROM_OFF = 6
  } soc_state_e;

  // Handshake kinds counted per way
  typedef enum int {
    HS_RET_ENTER = 0,  // retention acknowledge rose
    HS_RET_EXIT = 1,  // retention acknowledge fell
    HS_OFF_ENTER = 2,  // power-off acknowledge rose
    HS_OFF_EXIT = 3,  // power-off acknowledge fell
    HS_NUM = 4
  } hs_e;

  localparam int unsigned DEF_ACK_DELAY = 12;  // cycles from a request edge to its acknowledge

  static int unsigned ack_delay = DEF_ACK_DELAY;
  static int unsigned ack_jitter = 0;
  static bit          hold_ack[AXL_MAX_WAYS];  // 1: the way's acknowledges do not change
  static bit          configured;

  static soc_state_e  state[AXL_MAX_WAYS];
  static int unsigned n_hs[AXL_MAX_WAYS][HS_NUM];
  static longint      t_req_edge[AXL_MAX_WAYS];  // cycle of the last request edge of the way
  static longint      t_ret_exit[AXL_MAX_WAYS];  // cycle the last retention acknowledge fell
  static longint      t_last_acc[AXL_MAX_WAYS];  // cycle of the last data array access
  static int unsigned n_wake[AXL_MAX_WAYS];  // retention exits while software asked RET
  static bit [1:0]    sw_req[AXL_MAX_WAYS];  // state software last asked (axl_pwr_ctl)
  static int unsigned n_bad_access;  // data array accesses of a way whose domain was not ON
  static string       first_bad;  // the first of them

  // Plus-arguments, read once (the model module calls this at time zero)
  static function void configure();
    if (configured) return;
    void'($value$plusargs("PWR_ACK_DELAY=%d", ack_delay));
    void'($value$plusargs("PWR_ACK_JITTER=%d", ack_jitter));
    if (ack_delay < 1) ack_delay = 1;
    configured = 1'b1;
  endfunction

  // The delay for the next acknowledge edge
  static function int unsigned next_delay();
    return ack_delay + ((ack_jitter != 0) ? $urandom_range(ack_jitter, 0) : 0);
  endfunction

  // Everything counted since the last clear (kept across a reset of the design)
  static function void clear_counts();
    foreach (n_hs[w, k]) n_hs[w][k] = 0;
    foreach (n_wake[w]) n_wake[w] = 0;
    n_bad_access = 0;
    first_bad = "";
  endfunction

  static function int unsigned count(int w, hs_e k);
    return n_hs[w][k];
  endfunction

  // Whether every way's domain is ON on the SoC side
  static function bit all_on(int unsigned ways);
    for (int w = 0; w < int'(ways); w++) if (state[w] != SOC_ON) return 1'b0;
    return 1'b1;
  endfunction

  static function string state_name(soc_state_e s);
    case (s)
      SOC_ON: return "ON";
      SOC_TO_RET: return "ON->RET";
      SOC_RET: return "RET";
      SOC_FROM_RET: return "RET->ON";
      SOC_TO_OFF: return "ON->OFF";
      SOC_OFF: return "OFF";
      SOC_FROM_OFF: return "OFF->ON";
      default: return "?";
    endcase
  endfunction
endclass
