// -----------------------------------------------------------------------------------------------
// axl_pwr_ctl -- register-level driver of way power gating (Registers chapter, way power group;
// Way power gating chapter).
// Function : ask() changes the REQ field of one way of WAY_PWR: a read of WAY_PWR, then a write
//            of the merged value with the strobe of that way's byte only (the other ways keep
//            their REQ, hardware's wake and idle-timer changes included, unless one lands
//            between the read and the write), and returns PSLVERR; ask_check() also requires
//            PSLVERR exactly when the reference model refuses the request (a protected way of
//            the scratchpad window asked for anything but ON, the reserved encoding) and, when
//            accepted, enters it in the model and in axl_pwr_soc (what software asks, for the
//            wake-up count). state() reads a way's REQ, STATE, BUSY and WAKE; wait_settled()
//            polls PWR_STATUS.SETTLED; cycles() reads the state-cycle counters of a way through
//            PWR_CNT_SEL; idle_set(), cg_set(), wake_count(), gated_cycles() are the other
//            registers of the group.
// Latency  : APB transfers (a few APB cycles each); polls every POLL_GAP core cycles.
// Handshake: APB agent of the environment; reference model by handle.
// -----------------------------------------------------------------------------------------------
class axl_pwr_ctl;
  // Register offsets (Registers chapter, way power group)
  localparam bit [11:0] R_PWR_CTRL = 12'h400;  // [0] CG_DIS
  localparam bit [11:0] R_WAY_PWR = 12'h404;  // [2w+1:2w] REQ of way w, byte-strobed
  localparam bit [11:0] R_WAY_STATE = 12'h408;  // [2w+1:2w] STATE of way w
  localparam bit [11:0] R_WAY_BUSY = 12'h40C;  // [w] BUSY, [16+w] WAKE
  localparam bit [11:0] R_PWR_STATUS = 12'h410;  // [0] SETTLED, [1] WALK, [11:8] WALK_WAY
  localparam bit [11:0] R_PWR_CNT_SEL = 12'h414;  // [3:0] way of the state-cycle counters
  localparam bit [11:0] R_WAY_ON_CYCLES = 12'h418;
  localparam bit [11:0] R_WAY_RET_CYCLES = 12'h41C;
  localparam bit [11:0] R_WAY_OFF_CYCLES = 12'h420;
  localparam bit [11:0] R_WAKE_COUNT = 12'h424;
  localparam bit [11:0] R_CG_GATED0 = 12'h430;  // + 4b
  localparam bit [11:0] R_IDLE_LIMIT0 = 12'h480;  // + 4w, [23:0]
  localparam bit [31:0] CG_DIS = 32'h0000_0001;
  localparam bit [31:0] ST_SETTLED = 32'h0000_0001;
  localparam bit [31:0] ST_WALK = 32'h0000_0002;
  localparam bit [31:0] IRQ_PWR_DONE = 32'h0000_0010;  // IRQ_STATUS bit 4

  localparam int unsigned POLL_GAP = 16;  // core cycles between two status reads

  axl_env      env;
  bit [1:0]    asked[AXL_MAX_WAYS];  // REQ software last wrote and had accepted, per way
  string       err_msg;  // first failure
  int unsigned n_asks;
  int unsigned n_refused;

  function new(axl_env e);
    env = e;
    foreach (asked[w]) asked[w] = 2'(AXL_WAY_ON);
    err_msg = "";
  endfunction

  function void note_err(string why);
    if (err_msg == "") err_msg = why;
    $display("ERROR: power control: %s", why);
  endfunction

  static function string st_name(bit [1:0] s);
    case (s)
      2'(AXL_WAY_ON): return "ON";
      2'(AXL_WAY_RET): return "RET";
      2'(AXL_WAY_OFF): return "OFF";
      default: return "RSVD";
    endcase
  endfunction

  task rd(bit [11:0] a, output bit [31:0] d);
    bit err;
    env.apb.read(a, d, err);
    if (err) note_err($sformatf("PSLVERR reading 0x%03h", a));
  endtask

  task wr(bit [11:0] a, bit [31:0] d);
    bit err;
    env.apb.write(a, d, 4'hF, err);
    if (err) note_err($sformatf("PSLVERR writing 0x%03h", a));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------------------------
  // REQ of way w set to s (the other fields of its byte as read just before); err: PSLVERR
  task ask(int unsigned w, bit [1:0] s, output bit err);
    bit [31:0] d;
    rd(R_WAY_PWR, d);
    d[2*w+:2] = s;
    env.apb.write(R_WAY_PWR, d, 4'(1 << (w / 4)), err);
    n_asks++;
    if (err) n_refused++;
    else asked[w] = s;
  endtask

  // The same, PSLVERR required exactly when the model refuses; accepted requests are entered
  // in the model and in axl_pwr_soc. accepted: no PSLVERR.
  task ask_check(int unsigned w, bit [1:0] s, output bit accepted);
    bit err;
    bit exp_ok;
    exp_ok = env.model.way_pwr_accepts(w, s);
    ask(w, s, err);
    accepted = !err;
    if (err == exp_ok) begin
      note_err($sformatf(
               "way %0d asked %s: PSLVERR %0b, expected %0b (%0d scratchpad ways)",
               w,
               st_name(
                 s
               ),
               err,
               !exp_ok,
               env.model.sp_ways
               ));
    end
    if (!err) begin
      env.model.set_way_pwr(w, s);
      axl_pwr_soc::sw_req[w] = s;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------
  // REQ, STATE, BUSY and WAKE of way w
  task state(int unsigned w, output bit [1:0] req, output bit [1:0] cur, output bit busy,
             output bit wake);
    bit [31:0] d;
    rd(R_WAY_PWR, d);
    req = d[2*w+:2];
    rd(R_WAY_STATE, d);
    cur = d[2*w+:2];
    rd(R_WAY_BUSY, d);
    busy = d[w];
    wake = d[16+w];
  endtask

  // PWR_STATUS.SETTLED; ok = 0 after max_wait cycles
  task wait_settled(longint max_wait, output bit ok);
    longint    t0;
    bit [31:0] d;
    t0 = env.cycle();
    ok = 1'b0;
    forever begin
      rd(R_PWR_STATUS, d);
      if ((d & ST_SETTLED) != 0) begin
        ok = 1'b1;
        break;
      end
      if (env.cycle() - t0 > max_wait) break;
      env.wait_cycles(POLL_GAP);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Idle timer, clock gating, counters
  // ---------------------------------------------------------------------------------------------
  task idle_set(int unsigned w, int unsigned limit);
    wr(R_IDLE_LIMIT0 + 12'(4 * w), 32'(limit));
  endtask

  task cg_set(bit disable_gating);
    wr(R_PWR_CTRL, disable_gating ? CG_DIS : 32'h0);
  endtask

  task wake_count(output bit [31:0] n);
    rd(R_WAKE_COUNT, n);
  endtask

  task gated_cycles(int unsigned b, output bit [31:0] n);
    rd(R_CG_GATED0 + 12'(4 * b), n);
  endtask

  // Cycles way w spent with STATE ON, RET and OFF
  task cycles(int unsigned w, output bit [31:0] on_c, output bit [31:0] ret_c,
              output bit [31:0] off_c);
    wr(R_PWR_CNT_SEL, 32'(w));
    rd(R_WAY_ON_CYCLES, on_c);
    rd(R_WAY_RET_CYCLES, ret_c);
    rd(R_WAY_OFF_CYCLES, off_c);
  endtask

  // The three state-cycle counters of way w set to 0
  task cycles_clear(int unsigned w);
    wr(R_PWR_CNT_SEL, 32'(w));
    wr(R_WAY_ON_CYCLES, 32'h0);
    wr(R_WAY_RET_CYCLES, 32'h0);
    wr(R_WAY_OFF_CYCLES, 32'h0);
  endtask
endclass
