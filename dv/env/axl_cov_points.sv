// -----------------------------------------------------------------------------------------------
// axl_cov_points -- feature cover points of the Axial-L2C top-level testbench.
// Function : one counter per cover bin, for every feature of the test plan, with a covergroup of
//            the same bins beside the counters (read with verilator_coverage when built with
//            --coverage-user; get_coverage() is not used). Port-side points are sampled by the
//            class's own passive watchers of the requester ports (atomic operation x size x
//            endianness x response, exclusive outcomes, responses); design-side points are
//            counted by the cover blocks of the testbench top from probes of the design that
//            only count (replay causes, MSHR target counts, prefetch streams, ECC events and
//            where they were found, maintenance operations entering the banks, scratchpad split
//            changes, the five races of the requirements, bandwidth regulation state changes,
//            window starts, multi-bank charges and stop outputs, demand requests per bank fuse
//            setting and those on a remapped physical bank, way power handshakes and wake-ups
//            from the power controller model); tests add what only they know
//            (the line state of an injected error, maintenance commands and split directions
//            they issued, MSHR quotas reached). Every counter is printed as "COVER <point>
//            <count>" at the end; the test runner sums them over the runs into the summary.
// Latency  : watchers sample at each core clock edge.
// Handshake: passive; never drives a signal. start() once after the interfaces are bound.
// -----------------------------------------------------------------------------------------------
class axl_cov_points;
  // Races named by the requirements (Acceptance): real occurrences in the design
  typedef enum int {
    CR_VICTIM_WB_MISS = 0,  // demand access at S2 to a line whose dirty victim is in the buffer
    CR_WRITE_INTO_FILL = 1,  // write line request while its line's refill beats are landing
    CR_CLEAN_OVER_WRITES = 2,  // write line request near a clean operation of its line or set
    CR_SP_MOVE_DIRTY = 3,  // dirty line written back by a clean of a way during a split change
    CR_UE_DIRTY_VICTIM = 4,  // uncorrectable data word found on a dirty victim at eviction
    CR_NUM = 5
  } race_e;

  // Bandwidth regulation events: a partition's hold, demote and boost rising (regulation state
  // link), a window start, a cycle with two or more lines charged to one partition over the
  // banks, a bank's stop output rising (index: the bank), a bank holding exactly the MSHR quota
  // of a partition (counted by the quota test from its probe)
  typedef enum int {
    BW_HOLD = 0,
    BW_DEMOTE = 1,
    BW_BOOST = 2,
    BW_WIN_START = 3,
    BW_MULTI_CHARGE = 4,
    BW_STOP = 5,
    BW_QUOTA_FULL = 6,
    BW_NUM = 7
  } bw_e;

  // Where an ECC event was found
  typedef enum int {
    FOUND_ACCESS = 0,
    FOUND_EVICTION = 1,
    FOUND_SCRUB = 2,
    FOUND_NUM = 3
  } found_e;

  // List prefetcher: what the tests did and saw (List prefetcher chapter)
  typedef enum int {
    LPF_START_RECORD = 0,  // a context started in RECORD
    LPF_START_REPLAY = 1,  // in REPLAY
    LPF_START_REC_REPLAY = 2,  // in RECORD_REPLAY
    LPF_PAUSE = 3,  // PAUSE set while a mode runs
    LPF_RESUME = 4,  // a replay started with RESUME
    LPF_SWAP = 5,  // record and play lists swapped after a record-and-replay pass
    LPF_REC_END = 6,  // LPF_STATUS.REC_END seen
    LPF_PLAY_END = 7,  // LPF_STATUS.PLAY_END seen
    LPF_RD_ERR = 8,  // LPF_STATUS.RD_ERR seen
    LPF_MATCH = 9,  // LPF_MATCH_COUNT read (events)
    LPF_NOMATCH = 10,  // LPF_NOMATCH_COUNT read
    LPF_SKIP = 11,  // LPF_SKIP_COUNT read
    LPF_ISSUE = 12,  // LPF_ISSUE_COUNT read
    LPF_DROP = 13,  // LPF_DROP_COUNT read
    LPF_NUM = 14
  } lpf_e;

  // Way power gating (Way power gating chapter): domain handshakes seen by the SoC power
  // controller model (a retention or power-off acknowledge rising or falling), a retention exit
  // while software still asks RET (a wake-up by a demand access), and what the tests did and saw
  // (a RET entered by the idle timer, a request refused for a scratchpad way, a split refused
  // for a way not ON, an acknowledge held back while the sequence waited, a transition asked
  // while another was in progress, an access completed through the wake path, a bank's clock
  // gate closed)
  typedef enum int {
    PW_RET_ENTER = 0,
    PW_RET_EXIT = 1,
    PW_OFF_ENTER = 2,
    PW_OFF_EXIT = 3,
    PW_WAKE = 4,
    PW_IDLE_RET = 5,
    PW_REFUSE_SP = 6,
    PW_REFUSE_SPLIT = 7,
    PW_ACK_HELD = 8,
    PW_RET_TO_OFF = 9,
    PW_OFF_TO_RET = 10,
    PW_WAKE_ACCESS = 11,
    PW_CG_CLOSED = 12,
    PW_NUM = 13
  } pwr_e;

  localparam int unsigned N_ATOP_TYPES = 4;  // Store, Load, Swap, Compare
  localparam int unsigned N_ATOP_SIZES = 5;  // operand data 1, 2, 4, 8, 16 bytes
  localparam int unsigned N_WAITS = 11;  // axl_bank_wait_e
  localparam int unsigned WAIT_PWR = 10;  // AXL_WAIT_PWR: a demand access parked for a wake
  localparam int unsigned N_TGT_BINS = AXL_MSHR_TGTS;  // 0 to 4 secondary targets
  localparam int unsigned N_ERR_KINDS = 8;  // axl_err_kind_e
  localparam int unsigned N_MNT_KINDS = 4;
  localparam int unsigned N_MNT_SELS = 5;  // axl_mnt_sel_e: line, way, partition, set, tags
  localparam int unsigned N_MNT_SCOPES = 8;
  localparam int unsigned CLEAN_NEAR = 16;  // cycles: "near" for the clean-over-writes race

  static axl_cov_points inst;

  // ---------------------------------------------------------------------------------------------
  // Counters (one per bin)
  // ---------------------------------------------------------------------------------------------
  // atomics: [type][op][size][big endian][response]
  static int unsigned c_atomic[N_ATOP_TYPES][8][N_ATOP_SIZES][2][4];
  // exclusives: read EXOKAY / OKAY; write EXOKAY, OKAY (failed), OKAY (not exclusive by rule)
  static int unsigned c_excl_rd_exokay;
  static int unsigned c_excl_rd_okay;
  static int unsigned c_excl_wr_exokay;
  static int unsigned c_excl_wr_fail;
  static int unsigned c_excl_rule;
  // responses per kind: [write][resp]
  static int unsigned c_resp[2][4];
  // bank replay causes: [wait event]
  static int unsigned c_replay[N_WAITS];
  // secondary targets of an MSHR at its free: [count]; prefetch MSHRs met by demand
  static int unsigned c_mshr_tgts[N_TGT_BINS];
  // prefetcher streams: allocations, depth raised, depth lowered, prefetch issued
  static int unsigned c_pf_alloc;
  static int unsigned c_pf_depth_up;
  static int unsigned c_pf_depth_down;
  static int unsigned c_pf_issued;
  static int unsigned c_pf_useful;
  static int unsigned c_pf_late;
  // ECC and downstream error events: [kind][found]
  static int unsigned c_err[N_ERR_KINDS][FOUND_NUM];
  // injected errors by the line state the test gave them: [uncorrectable][tag][dirty]
  static int unsigned c_inj[2][2][2];
  // maintenance operations entering a bank: [kind][sel]; commands written: [kind][scope]
  static int unsigned c_mnt_op[N_MNT_KINDS][N_MNT_SELS];
  static int unsigned c_mnt_cmd[N_MNT_KINDS][N_MNT_SCOPES];
  // scratchpad split changes: [0 grow toward scratchpad, 1 shrink back to cache]; design and test
  static int unsigned c_split_done[2];
  static int unsigned c_split_req[2];
  // races
  static int unsigned c_race[CR_NUM];
  // partitions of demand accesses at the requester ports (AxUSER) and way-mask phases
  static int unsigned c_part[AXL_MAX_PARTS];
  static int unsigned c_hint[4];
  static int unsigned c_mask_change;
  // resets under traffic
  static int unsigned c_reset_traffic;
  // list prefetcher: [lpf_e]
  static int unsigned c_lpf[LPF_NUM];
  // bandwidth regulation events: [event][partition, or bank for the stop output]
  static int unsigned c_bw[BW_NUM][AXL_MAX_PARTS];
  // bank sparing, per fuse setting kind (axl_fuse_cfg::kind_idx: none, one disabled physical
  // bank k, degraded): demand requests entering the banks that carry logical banks, and of them
  // those on a physical bank other than their logical bank's index (the map in use)
  static int unsigned c_spare_req[axl_fuse_cfg::N_KINDS];
  static int unsigned c_spare_remap[axl_fuse_cfg::N_KINDS];
  // way power gating events: [pwr_e]
  static int unsigned c_pwr[PW_NUM];

  // ---------------------------------------------------------------------------------------------
  // Covergroups: the same bins, for the coverage data file
  // ---------------------------------------------------------------------------------------------
  covergroup cg_atomic with function sample (int typ, int op, int sz, bit big, bit [1:0] resp);
    cp_type: coverpoint typ {bins store = {0}; bins load = {1}; bins swap = {2}; bins cmp = {3};}
    cp_op: coverpoint op {
      bins add = {0};
      bins clr = {1};
      bins eor = {2};
      bins set = {3};
      bins smax = {4};
      bins smin = {5};
      bins umax = {6};
      bins umin = {7};
    }
    cp_size: coverpoint sz {
      bins b1 = {0}; bins b2 = {1}; bins b4 = {2}; bins b8 = {3}; bins b16 = {4};
    }
    cp_endian: coverpoint big {bins little = {1'b0}; bins big = {1'b1};}
    cp_resp: coverpoint resp {bins okay = {2'd0}; bins slverr = {2'd2}; bins decerr = {2'd3};}
    x_type_size: cross cp_type, cp_size;
    x_op_size_endian: cross cp_op, cp_size, cp_endian;
  endgroup

  covergroup cg_excl with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins rd_exokay = {0};
      bins rd_okay = {1};
      bins wr_exokay = {2};
      bins wr_fail = {3};
      bins not_excl_by_rule = {4};
    }
  endgroup

  covergroup cg_bank with function sample (int what, int bin);
    cp_replay: coverpoint bin iff (what == 0) {
      bins none = {0};
      bins order = {1};
      bins mshr = {2};
      bins slot = {3};
      bins fill = {4};
      bins wb = {5};
      bins wmb = {6};
      bins lock = {7};
      bins win = {8};
      bins quota = {9};
      bins wake = {10};
    }
    cp_tgts: coverpoint bin iff (what == 1) {
      bins t0 = {0}; bins t1 = {1}; bins t2 = {2}; bins t3 = {3}; bins t4 = {4};
    }
    cp_race: coverpoint bin iff (what == 2) {
      bins victim_wb_miss = {CR_VICTIM_WB_MISS};
      bins write_into_fill = {CR_WRITE_INTO_FILL};
      bins clean_over_writes = {CR_CLEAN_OVER_WRITES};
      bins sp_move_dirty = {CR_SP_MOVE_DIRTY};
      bins ue_dirty_victim = {CR_UE_DIRTY_VICTIM};
    }
    cp_pf: coverpoint bin iff (what == 3) {
      bins alloc = {0}; bins depth_up = {1}; bins depth_down = {2};
    }
  endgroup

  covergroup cg_err with function sample (int kind, int found);
    cp_kind: coverpoint kind {
      bins data_ce = {0};
      bins data_ue = {1};
      bins tag_ce = {2};
      bins tag_ue = {3};
      bins wb_err = {4};
      bins fill_err = {5};
      bins lost_dirty = {6};
    }
    cp_found: coverpoint found {bins access = {0}; bins eviction = {1}; bins scrub = {2};}
    x_kind_found: cross cp_kind, cp_found;
  endgroup

  covergroup cg_mnt with function sample (int kind, int sel_or_scope, bit is_cmd);
    cp_kind: coverpoint kind {bins clean = {0}; bins inval = {1}; bins clean_inv = {2};}
    cp_sel: coverpoint sel_or_scope iff (!is_cmd) {
      bins by_line = {0};
      bins by_way = {1};
      bins by_part = {2};
      bins by_set = {3};
      bins by_tags = {4};
    }
    cp_scope: coverpoint sel_or_scope iff (is_cmd) {
      bins range = {0}; bins set_way = {1}; bins part = {2}; bins all = {3};
    }
  endgroup

  covergroup cg_split with function sample (bit shrink);
    cp_dir: coverpoint shrink {bins to_scratchpad = {1'b0}; bins to_cache = {1'b1};}
  endgroup

  virtual axl_axi_if #(PDW, 6, 5) s_vif[NP];

  function new();
    cg_atomic = new();
    cg_excl = new();
    cg_bank = new();
    cg_err = new();
    cg_mnt = new();
    cg_split = new();
  endfunction

  // The one collector (the testbench top calls this before anything samples)
  static function axl_cov_points get();
    if (inst == null) inst = new();
    return inst;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sampling entry points
  // ---------------------------------------------------------------------------------------------
  static function void race(race_e r);
    c_race[r]++;
    get().cg_bank.sample(2, int'(r));
  endfunction

  static function void replay(int wait_ev);
    if (wait_ev < 0 || wait_ev >= int'(N_WAITS)) return;
    c_replay[wait_ev]++;
    get().cg_bank.sample(0, wait_ev);
  endfunction

  static function void bw_event(bw_e e, int idx);
    if (idx < 0 || idx >= int'(AXL_MAX_PARTS)) return;
    c_bw[e][idx]++;
  endfunction

  static function void mshr_targets(int n);
    if (n >= int'(N_TGT_BINS)) n = int'(N_TGT_BINS) - 1;
    c_mshr_tgts[n]++;
    get().cg_bank.sample(1, n);
  endfunction

  static function void pf_stream(int what);
    case (what)
      0: c_pf_alloc++;
      1: c_pf_depth_up++;
      default: c_pf_depth_down++;
    endcase
    get().cg_bank.sample(3, what);
  endfunction

  static function void err_event(int kind, found_e found);
    if (kind < 0 || kind >= int'(N_ERR_KINDS)) return;
    c_err[kind][found]++;
    get().cg_err.sample(kind, int'(found));
  endfunction

  // An error a test injected, by the state it gave the line
  static function void injected(bit ue, bit tag, bit dirty);
    c_inj[ue][tag][dirty]++;
  endfunction

  static function void mnt_op(int kind, int sel);
    c_mnt_op[kind%N_MNT_KINDS][sel%N_MNT_SELS]++;
    get().cg_mnt.sample(kind, sel, 1'b0);
  endfunction

  static function void mnt_cmd(int kind, int scope);
    c_mnt_cmd[kind%N_MNT_KINDS][scope%N_MNT_SCOPES]++;
    get().cg_mnt.sample(kind, scope, 1'b1);
  endfunction

  static function void split_done(bit shrink);
    c_split_done[shrink]++;
    get().cg_split.sample(shrink);
  endfunction

  static function void split_req(bit shrink);
    c_split_req[shrink]++;
  endfunction

  // A demand request entering a physical bank that carries a logical bank; remapped: not the
  // physical bank of its logical bank's own index
  static function void spare_req(bit remapped);
    c_spare_req[axl_fuse_cfg::kind_idx()]++;
    if (remapped) c_spare_remap[axl_fuse_cfg::kind_idx()]++;
  endfunction

  static function void pwr(pwr_e what, int unsigned n = 1);
    c_pwr[what] += n;
  endfunction

  static function void lpf(lpf_e what, int unsigned n = 1);
    c_lpf[what] += n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Requester-port watchers: atomics, exclusives, response codes, partitions and hints
  // ---------------------------------------------------------------------------------------------
  // Exclusive access served by the monitor (AMBA AXI exclusive rules, not wider than a line)
  static function bit excl_served(bit [39:0] addr, bit [7:0] len, bit [2:0] size);
    int unsigned total;
    total = (int'(len) + 1) << size;
    if (len > 8'd15 || total > 128 || (total & (total - 1)) != 0) return 1'b0;
    if ((addr & 40'(total - 1)) != 40'd0) return 1'b0;
    return total <= AXL_LINE_BYTES;
  endfunction

  static function int size_bin(int unsigned bytes);
    case (bytes)
      1: return 0;
      2: return 1;
      4: return 2;
      8: return 3;
      default: return 4;
    endcase
  endfunction

  task watch_port(int p);
    // per ID, in AW order: {is atomic, type, op, size bin, big, is exclusive, served}
    int aw_info[64][$];
    int ar_excl[64][$];
    int typ;
    int op;
    int sz;
    int info;
    int total;
    bit big;
    bit served;
    forever begin
      @(posedge s_vif[p].clk);
      if (s_vif[p].rst_n !== 1'b1) begin
        foreach (aw_info[i]) aw_info[i].delete();
        foreach (ar_excl[i]) ar_excl[i].delete();
        continue;
      end
      if (s_vif[p].awvalid === 1'b1 && s_vif[p].awready === 1'b1) begin
        total = (int'(s_vif[p].awlen) + 1) << s_vif[p].awsize;
        if (s_vif[p].awatop != 6'd0) begin
          case (s_vif[p].awatop[5:4])
            2'b01: typ = 0;
            2'b10: typ = 1;
            default: typ = (s_vif[p].awatop[0]) ? 3 : 2;
          endcase
          op = (typ < 2) ? int'(s_vif[p].awatop[2:0]) : 0;
          big = (typ < 2) ? s_vif[p].awatop[3] : 1'b0;
          // the data size: Compare counts both values (2 to 16 bytes)
          sz = size_bin(total);
          info = 1 | (typ << 1) | (op << 3) | (sz << 6) | (int'(big) << 9);
        end else begin
          served = excl_served(s_vif[p].awaddr, s_vif[p].awlen, s_vif[p].awsize);
          info = (int'(s_vif[p].awlock) << 10) | (int'(served) << 11);
          c_part[s_vif[p].awuser[2:0]]++;
          c_hint[s_vif[p].awuser[4:3]]++;
        end
        aw_info[s_vif[p].awid].push_back(info);
      end
      if (s_vif[p].arvalid === 1'b1 && s_vif[p].arready === 1'b1) begin
        served = excl_served(s_vif[p].araddr, s_vif[p].arlen, s_vif[p].arsize);
        ar_excl[s_vif[p].arid].push_back(int'(s_vif[p].arlock) | (int'(served) << 1));
        c_part[s_vif[p].aruser[2:0]]++;
        c_hint[s_vif[p].aruser[4:3]]++;
      end
      if (s_vif[p].bvalid === 1'b1 && s_vif[p].bready === 1'b1) begin
        c_resp[1][s_vif[p].bresp]++;
        if (aw_info[s_vif[p].bid].size() > 0) begin
          info = aw_info[s_vif[p].bid].pop_front();
          if (info[0]) begin
            c_atomic[info[2:1]][info[5:3]][info[8:6]][info[9]][s_vif[p].bresp]++;
            cg_atomic.sample(info[2:1], info[5:3], info[8:6], info[9], s_vif[p].bresp);
          end else if (info[10]) begin
            if (!info[11]) begin
              c_excl_rule++;
              cg_excl.sample(4);
            end else if (s_vif[p].bresp == 2'b01) begin
              c_excl_wr_exokay++;
              cg_excl.sample(2);
            end else if (s_vif[p].bresp == 2'b00) begin
              c_excl_wr_fail++;
              cg_excl.sample(3);
            end
          end
        end
      end
      if (s_vif[p].rvalid === 1'b1 && s_vif[p].rready === 1'b1) begin
        c_resp[0][s_vif[p].rresp]++;
        // R of an atomic shares the AWID queue of the port's writes, never an open read's ID
        if (s_vif[p].rlast === 1'b1 && ar_excl[s_vif[p].rid].size() > 0) begin
          info = ar_excl[s_vif[p].rid].pop_front();
          if (info[0] && info[1]) begin
            if (s_vif[p].rresp == 2'b01) begin
              c_excl_rd_exokay++;
              cg_excl.sample(0);
            end else begin
              c_excl_rd_okay++;
              cg_excl.sample(1);
            end
          end else if (info[0]) begin
            c_excl_rule++;
            cg_excl.sample(4);
          end
        end
      end
    end
  endtask

  function void start(virtual axl_axi_if #(PDW, 6, 5) sv[NP]);
    s_vif = sv;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        watch_port(pp);
      join_none
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Report: one line per counter, "COVER <point> <count>"
  // ---------------------------------------------------------------------------------------------
  static function void line(string point, int unsigned n);
    $display("COVER %s %0d", point, n);
  endfunction

  static function void report(int unsigned fill_race);
    string tn[N_ATOP_TYPES] = '{"store", "load", "swap", "cmp"};
    string on[8] = '{"add", "clr", "eor", "set", "smax", "smin", "umax", "umin"};
    string sn[N_ATOP_SIZES] = '{"1", "2", "4", "8", "16"};
    string rn[4] = '{"okay", "exokay", "slverr", "decerr"};
    string wn[N_WAITS] = '{"none", "order", "mshr", "slot", "fill", "wb", "wmb", "lock", "win",
                           "quota", "wake"};
    string bw[BW_NUM] = '{"hold", "demote", "boost", "win_start", "multi_charge", "stop",
                          "quota_full"};
    string kn[N_ERR_KINDS] = '{"data_ce", "data_ue", "tag_ce", "tag_ue", "wb_err", "fill_err",
                               "lost_dirty", "rsvd"};
    string fn[FOUND_NUM] = '{"access", "eviction", "scrub"};
    string mk[N_MNT_KINDS] = '{"clean", "inval", "clean_inv", "rsvd"};
    string ms[N_MNT_SELS] = '{"by_line", "by_way", "by_part", "by_set", "by_tags"};
    string mc[N_MNT_SCOPES] = '{"range", "set_way", "part", "all", "top_ways", "r5", "r6", "r7"};
    string cr[CR_NUM] = '{"victim_wb_then_miss", "write_into_fill", "clean_over_writes",
                          "sp_move_dirty", "ue_dirty_victim"};
    string en[2] = '{"little", "big"};
    string un[2] = '{"ce", "ue"};
    string gn[2] = '{"data", "tag"};
    string dn[2] = '{"clean", "dirty"};
    string bn[2] = '{"r", "b"};
    string lpfn[LPF_NUM] = '{"start_record", "start_replay", "start_rec_replay", "pause",
                             "resume", "swap", "rec_end", "play_end", "rd_err", "match",
                             "nomatch", "skip", "issue", "drop"};
    string spare_kind[axl_fuse_cfg::N_KINDS] = '{"none", "single_p0", "single_p1", "single_p2",
                                                 "single_p3", "single_p4", "degraded"};
    string pwn[PW_NUM] = '{"ret_enter", "ret_exit", "off_enter", "off_exit", "wake", "idle_ret",
                           "refuse_sp", "refuse_split", "ack_held", "ret_to_off", "off_to_ret",
                           "wake_access", "cg_closed"};
    int unsigned n;
    // atomics: operation x size x endianness (Load and Store), type x size (all), responses
    for (int t = 0; t < int'(N_ATOP_TYPES); t++) begin
      for (int s = 0; s < int'(N_ATOP_SIZES); s++) begin
        n = 0;
        for (int o = 0; o < 8; o++) begin
          for (int e = 0; e < 2; e++) begin
            for (int r = 0; r < 4; r++) n += c_atomic[t][o][s][e][r];
          end
        end
        line($sformatf("atomic.%s.size%s", tn[t], sn[s]), n);
      end
    end
    for (int o = 0; o < 8; o++) begin
      for (int s = 0; s < 4; s++) begin
        for (int e = 0; e < 2; e++) begin
          n = 0;
          for (int t = 0; t < 2; t++) begin
            for (int r = 0; r < 4; r++) n += c_atomic[t][o][s][e][r];
          end
          line($sformatf("atomic.op.%s.size%s.%s", on[o], sn[s], en[e]), n);
        end
      end
    end
    for (int r = 0; r < 4; r++) begin
      n = 0;
      for (int t = 0; t < int'(N_ATOP_TYPES); t++) begin
        for (int o = 0; o < 8; o++) begin
          for (int s = 0; s < int'(N_ATOP_SIZES); s++) begin
            for (int e = 0; e < 2; e++) n += c_atomic[t][o][s][e][r];
          end
        end
      end
      line($sformatf("atomic.resp.%s", rn[r]), n);
    end
    line("excl.read_exokay", c_excl_rd_exokay);
    line("excl.read_okay", c_excl_rd_okay);
    line("excl.write_exokay", c_excl_wr_exokay);
    line("excl.write_okay_fail", c_excl_wr_fail);
    line("excl.not_exclusive_by_rule", c_excl_rule);
    for (int w = 0; w < 2; w++) begin
      for (int r = 0; r < 4; r++) line($sformatf("resp.%s.%s", bn[w], rn[r]), c_resp[w][r]);
    end
    for (int i = 0; i < int'(AXL_MAX_PARTS); i++) line($sformatf("user.part%0d", i), c_part[i]);
    for (int i = 0; i < 4; i++) line($sformatf("user.hint%0d", i), c_hint[i]);
    line("part.way_mask_change", c_mask_change);
    for (int w = 0; w < int'(N_WAITS); w++) line($sformatf("replay.%s", wn[w]), c_replay[w]);
    for (int i = 0; i < int'(N_TGT_BINS); i++) begin
      line($sformatf("mshr.secondary%0d", i), c_mshr_tgts[i]);
    end
    line("pf.stream_alloc", c_pf_alloc);
    line("pf.depth_up", c_pf_depth_up);
    line("pf.depth_down", c_pf_depth_down);
    for (int k = 0; k < 7; k++) begin
      for (int f = 0; f < int'(FOUND_NUM); f++) begin
        line($sformatf("ecc.%s.%s", kn[k], fn[f]), c_err[k][f]);
      end
    end
    for (int u = 0; u < 2; u++) begin
      for (int t = 0; t < 2; t++) begin
        for (int d = 0; d < 2; d++) begin
          line($sformatf("ecc.injected.%s.%s.%s", un[u], gn[t], dn[d]), c_inj[u][t][d]);
        end
      end
    end
    for (int k = 0; k < 3; k++) begin
      for (int s = 0; s < int'(N_MNT_SELS); s++) begin
        line($sformatf("maint.op.%s.%s", mk[k], ms[s]), c_mnt_op[k][s]);
      end
      for (int s = 0; s < 4; s++) line($sformatf("maint.cmd.%s.%s", mk[k], mc[s]), c_mnt_cmd[k][s]);
    end
    line("split.done.to_scratchpad", c_split_done[0]);
    line("split.done.to_cache", c_split_done[1]);
    line("split.req.to_scratchpad", c_split_req[0]);
    line("split.req.to_cache", c_split_req[1]);
    for (int r = 0; r < int'(CR_NUM); r++) begin
      n = c_race[r];
      if (r == CR_WRITE_INTO_FILL) n += fill_race;
      line($sformatf("race.%s", cr[r]), n);
    end
    line("reset.under_traffic", c_reset_traffic);
    for (int i = 0; i < int'(LPF_NUM); i++) line($sformatf("lpf.%s", lpfn[i]), c_lpf[i]);
    for (int e = 0; e < int'(PW_NUM); e++) line($sformatf("pwr.%s", pwn[e]), c_pwr[e]);
    for (int e = 0; e < int'(BW_NUM); e++) begin
      n = 0;
      for (int i = 0; i < int'(AXL_MAX_PARTS); i++) n += c_bw[e][i];
      line($sformatf("bw.%s", bw[e]), n);
    end
    // bank sparing: the run's setting (one run), its requests and remapped requests
    for (int k = 0; k < int'(axl_fuse_cfg::N_KINDS); k++) begin
      line($sformatf("spare.%s.run", spare_kind[k]), (k == int'(axl_fuse_cfg::kind_idx())) ? 1 : 0);
      line($sformatf("spare.%s.req", spare_kind[k]), c_spare_req[k]);
      line($sformatf("spare.%s.remap", spare_kind[k]), c_spare_remap[k]);
    end
  endfunction
endclass
