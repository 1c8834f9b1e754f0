// -----------------------------------------------------------------------------------------------
// axl_coverage -- functional coverage of the Axial-L2C top-level tests.
// Function : covergroups on the request mix (kind, burst type, length bucket, size, alignment,
//            port, QoS, AxCACHE allocate bits, AxUSER hint, exclusive), on response codes, and
//            on the races named by the requirements, sampled from events the environment sees
//            on the requester ports and, through passive watchers, on the manager ports.
//            Races that need units not built yet (maintenance, scratchpad split, poisoned
//            victims) have bins that stay empty until their tests call sample_race(). The
//            write_into_fill bin counts a requester write in flight while a refill of its line
//            is in flight; while MSHRs take no secondary targets such a write replays in the
//            bank instead of merging into the fill.
// Latency  : none; manager-port watchers sample at each core clock edge.
// Handshake: passive; never drives a signal. get_coverage() is not used (Verilator returns 0):
//            coverage is read from the coverage data file; race_count[] is printed by tests.
// -----------------------------------------------------------------------------------------------
class axl_coverage;
  typedef enum int {
    RACE_VICTIM_WB_THEN_MISS = 0,  // dirty victim in the write-back buffer, new miss to it
    RACE_WRITE_INTO_FILL     = 1,  // write to a line whose refill is arriving
    RACE_CLEAN_OVER_WRITES   = 2,  // range clean overlapping live writes
    RACE_SP_MOVE_DIRTY       = 3,  // ways moved to scratchpad while they hold dirty lines
    RACE_UE_DIRTY_VICTIM     = 4,  // uncorrectable error found on a dirty victim at eviction
    RACE_READ_AFTER_WB       = 5,  // demand read of a line written back recently
    RACE_CROSS_PORT_BYTES    = 6,  // read whose bytes had more than one legal value
    RACE_NUM                 = 7
  } race_e;

  localparam int unsigned RECENT_CYCLES = 256;  // "recently" for the write-back races

  virtual axl_axi_if #(MDW, 6, 3) m_vif[NM];
  int     race_count[RACE_NUM];
  longint wb_aw[bit [33:0]];   // last write-back AW handshake per line (manager side)
  longint wb_b[bit [33:0]];    // its B handshake
  longint fill_ar[bit [33:0]]; // last refill AR handshake per line
  longint fill_end[bit [33:0]];// its last R beat
  bit [33:0] aw_la[NM][64];    // line of an outstanding write-back per manager ID
  bit [33:0] ar_la[NM][64];    // line of an outstanding refill per manager ID

  covergroup cg_req with function sample (
    bit wr,
    bit [1:0] burst,
    bit [7:0] len,
    bit [2:0] size,
    bit [1:0] align,
    int port,
    bit [3:0] qos,
    bit [3:0] cache,
    bit [1:0] hint,
    bit lock
  );
    cp_kind: coverpoint wr {bins read = {1'b0}; bins write = {1'b1};}
    cp_burst: coverpoint burst {bins fixed = {2'd0}; bins incr = {2'd1}; bins wrap = {2'd2};}
    cp_len: coverpoint len {
      bins one = {8'd0};
      bins two = {8'd1};
      bins b3_4 = {[8'd2 : 8'd3]};
      bins b5_8 = {[8'd4 : 8'd7]};
      bins b9_16 = {[8'd8 : 8'd15]};
      bins b17_64 = {[8'd16 : 8'd63]};
      bins b65_256 = {[8'd64 : 8'd255]};
    }
    cp_size: coverpoint size {
      bins s1 = {3'd0}; bins s2 = {3'd1}; bins s4 = {3'd2}; bins s8 = {3'd3}; bins s16 = {3'd4};
    }
    cp_align: coverpoint align {
      bins line_aligned = {2'd0}; bins size_aligned = {2'd1}; bins unaligned = {2'd2};
    }
    cp_port: coverpoint port {bins p0 = {0}; bins p1 = {1}; bins p2 = {2}; bins p3 = {3};}
    cp_qos: coverpoint qos {
      bins zero = {4'd0}; bins low = {[4'd1 : 4'd7]}; bins high = {[4'd8 : 4'd15]};
    }
    cp_alloc: coverpoint cache[3:2] {bins no_alloc = {2'd0}; bins alloc = {[2'd1 : 2'd3]};}
    cp_hint: coverpoint hint {
      bins dflt = {2'd0}; bins nopf = {2'd1}; bins strm = {2'd2}; bins rsvd = {2'd3};
    }
    cp_lock: coverpoint lock {bins normal = {1'b0}; bins exclusive = {1'b1};}
    x_kind_burst: cross cp_kind, cp_burst;
    x_burst_size: cross cp_burst, cp_size;
    x_kind_len: cross cp_kind, cp_len;
    x_kind_align: cross cp_kind, cp_align;
    x_kind_port: cross cp_kind, cp_port;
  endgroup

  covergroup cg_resp with function sample (bit wr, bit [1:0] resp);
    cp_kind: coverpoint wr {bins read = {1'b0}; bins write = {1'b1};}
    cp_resp: coverpoint resp {
      bins okay = {2'd0}; bins exokay = {2'd1}; bins slverr = {2'd2}; bins decerr = {2'd3};
    }
    x_kind_resp: cross cp_kind, cp_resp;
  endgroup

  covergroup cg_race with function sample (int kind);
    cp_race: coverpoint kind {
      bins victim_wb_then_miss = {RACE_VICTIM_WB_THEN_MISS};
      bins write_into_fill = {RACE_WRITE_INTO_FILL};
      bins clean_over_writes = {RACE_CLEAN_OVER_WRITES};
      bins sp_move_dirty = {RACE_SP_MOVE_DIRTY};
      bins ue_dirty_victim = {RACE_UE_DIRTY_VICTIM};
      bins read_after_wb = {RACE_READ_AFTER_WB};
      bins cross_port_bytes = {RACE_CROSS_PORT_BYTES};
    }
  endgroup

  function new(virtual axl_axi_if #(MDW, 6, 3) mv[NM]);
    m_vif = mv;
    cg_req = new();
    cg_resp = new();
    cg_race = new();
    foreach (race_count[i]) race_count[i] = 0;
  endfunction

  function void reset();
    wb_aw.delete();
    wb_b.delete();
    fill_ar.delete();
    fill_end.delete();
  endfunction

  function void sample_race(int kind);
    cg_race.sample(kind);
    race_count[kind]++;
  endfunction

  // Request mix, sampled when a transaction is sent
  function void sample_req(axl_axi_txn t);
    bit [1:0] align;
    if (t.addr[5:0] == 6'd0) align = 2'd0;
    else if ((t.addr & ((40'd1 << t.size) - 1)) == 40'd0) align = 2'd1;
    else align = 2'd2;
    cg_req.sample(t.kind == axl_axi_txn::AXL_WR, t.burst, t.len, t.size, align, t.port, t.qos,
                  t.cache, t.user[4:3], t.lock);
  endfunction

  // Response codes and requester-side race events, sampled when a transaction completes
  function void sample_done(axl_axi_txn t);
    bit [33:0] la;
    bit [33:0] la_last;
    if (t.kind == axl_axi_txn::AXL_WR) begin
      if (t.resp.size() > 0) cg_resp.sample(1'b1, t.resp[0]);
    end else begin
      foreach (t.resp[i]) cg_resp.sample(1'b0, t.resp[i]);
    end
    la = t.addr[39:6];
    la_last = la + 34'(((int'(t.len) + 1) << t.size) / AXL_LINE_BYTES);
    for (bit [33:0] l = la; l <= la_last; l++) begin
      if (t.kind == axl_axi_txn::AXL_WR) begin
        // The write was in flight while a refill of its line was arriving
        if (fill_ar.exists(
            l
          ) && fill_ar[l] <= t.t_done && (!fill_end.exists(
            l
          ) || fill_end[l] >= t.t_addr || fill_end[l] < fill_ar[l])) begin
          sample_race(RACE_WRITE_INTO_FILL);
        end
      end else begin
        if (wb_aw.exists(l) && t.t_addr >= wb_aw[l] && t.t_addr - wb_aw[l] < RECENT_CYCLES) begin
          sample_race(RACE_READ_AFTER_WB);
        end
      end
    end
  endfunction

  // Passive watcher of manager port m: refills and write-backs per line
  task watch_mport(int m);
    bit [33:0] l;
    forever begin
      @(posedge m_vif[m].clk);
      if (m_vif[m].rst_n !== 1'b1) continue;
      if (m_vif[m].awvalid === 1'b1 && m_vif[m].awready === 1'b1) begin
        l = m_vif[m].awaddr[39:6];
        aw_la[m][m_vif[m].awid] = l;
        wb_aw[l] = g_cycle;
      end
      if (m_vif[m].bvalid === 1'b1 && m_vif[m].bready === 1'b1) begin
        wb_b[aw_la[m][m_vif[m].bid]] = g_cycle;
      end
      if (m_vif[m].arvalid === 1'b1 && m_vif[m].arready === 1'b1) begin
        l = m_vif[m].araddr[39:6];
        ar_la[m][m_vif[m].arid] = l;
        // A miss to a line whose dirty victim is still being written back, or just was
        if (wb_aw.exists(
            l
          ) && (!wb_b.exists(
            l
          ) || wb_b[l] < wb_aw[l] || g_cycle - wb_b[l] < 32)) begin
          sample_race(RACE_VICTIM_WB_THEN_MISS);
        end
        fill_ar[l] = g_cycle;
      end
      if (m_vif[m].rvalid === 1'b1 && m_vif[m].rready === 1'b1 && m_vif[m].rlast === 1'b1) begin
        fill_end[ar_la[m][m_vif[m].rid]] = g_cycle;
      end
    end
  endtask

  task start();
    for (int m = 0; m < int'(NM); m++) begin
      automatic int mm = m;
      fork
        watch_mport(mm);
      join_none
    end
  endtask

  function void report();
    $display("coverage: races seen: victim_wb_then_miss=%0d write_into_fill=%0d",
             race_count[RACE_VICTIM_WB_THEN_MISS], race_count[RACE_WRITE_INTO_FILL]);
    $display("coverage: races seen: read_after_wb=%0d cross_port_bytes=%0d clean=%0d sp=%0d ue=%0d",
             race_count[RACE_READ_AFTER_WB], race_count[RACE_CROSS_PORT_BYTES],
             race_count[RACE_CLEAN_OVER_WRITES], race_count[RACE_SP_MOVE_DIRTY],
             race_count[RACE_UE_DIRTY_VICTIM]);
  endfunction
endclass
