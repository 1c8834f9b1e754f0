// -----------------------------------------------------------------------------------------------
// tb_axl_port_fe -- self-checking unit test of the port front end.
// Function : drives the AXI4 subordinate port with directed and random bursts (INCR, WRAP,
//            FIXED, narrow, unaligned, 1 to 256 beats, exclusive, atomics, scratchpad window
//            and aperture outside the window) and answers line requests with a behavioural
//            bank model that keeps a byte memory, returns credits, and answers read halves and
//            write completions after random delays, out of order across requests. Expected R
//            data, response codes, R order within an ID, beat counts, RLAST and B come from the
//            test's own reference byte memory (AXI write semantics, atomic operations by the
//            test's own ALU, the exclusive access rules by its own monitor). The bank model
//            checks bank, scratchpad way, partition, hint, allocate, QoS, the exclusive flag and
//            the atomic operand layout of every line request and the credit limit, performs
//            atomics and keeps an exclusive slot table as the architecture describes the bank's.
//            Directed checks: AR/AW held until init_done, read latency of 9 cycles from AR to
//            the first R handshake, one R and one W beat per cycle on 256-beat bursts, exclusive
//            pass and fail paths, the LRU replacement of the eight reservations, atomics in the
//            scratchpad window, windows of one and of ways-1 ways, sp_pend_ways_o against the
//            test's count of held scratchpad items. Gateway, or Controller (AXL_CONTROLLER).
// Latency  : not applicable (testbench); a cycle watchdog ends a hang with TEST FAILED.
// -----------------------------------------------------------------------------------------------
module tb_axl_port_fe;
  import axl_pkg::*;

`ifdef AXL_CONTROLLER
  parameter int CfgSel = 1;
`else
  parameter int CfgSel = 0;
`endif

  localparam axl_cfg_t Cfg = (CfgSel == 1) ? AXL_CFG_CONTROLLER : AXL_CFG_GATEWAY;
  localparam int DW = Cfg.port_data_w;
  localparam int DWB = DW / 8;
  localparam int BusSize = $clog2(DWB);
  localparam int NB = Cfg.num_banks;
  localparam int BB = axl_bank_bits(Cfg);
  localparam int SB = axl_set_bits(Cfg);
  localparam int Ways = Cfg.num_ways;
  localparam longint Cap = longint'(axl_capacity(Cfg));
  localparam int SpWays = Ways / 2;
  localparam longint Win = longint'(SpWays) * Cap / Ways;
  localparam longint Page = 4096;
  localparam longint SpBase = 64'h40_0000_0000;
  localparam longint RBase = 64'h00_1000_0000;
  localparam longint WBase = 64'h00_2000_0000;
  localparam int WinPages = int'(Win / Page);
  localparam int Watchdog = 3000000;
  localparam int NumRd = 1500;
  localparam int NumWr = 600;
  localparam int NumAtom = 300;
  localparam longint ABase = WBase + 64'h1000_0000;  // atomics only
  localparam longint XBase = WBase + 64'h2000_0000;  // directed exclusive accesses only
  localparam int LatTarget = 9;

  // ---------------------------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  logic                 awvalid;
  logic                 awready;
  axl_ax_t              aw;
  logic                 wvalid;
  logic                 wready;
  logic [DW-1:0]        wdata;
  logic [DWB-1:0]       wstrb;
  logic                 wlast;
  logic                 bvalid;
  logic                 bready;
  logic [AXL_ID_W-1:0]  bid;
  axl_resp_e            bresp;
  logic                 arvalid;
  logic                 arready;
  axl_ax_t              ar;
  logic                 rvalid;
  logic                 rready;
  logic [AXL_ID_W-1:0]  rid;
  logic [DW-1:0]        rdata;
  axl_resp_e            rresp;
  logic                 rlast;
  axl_reg_cfg_t         cfg;
  logic                 init_done;
  logic                 req_valid;
  logic [AXL_BANK_IDX_W-1:0] req_bank;
  axl_req_t             req;
  logic [NB-1:0]        req_credit;
  // write line buffer read port, driven as the crossbar does: a read the cycle after the
  // command arrived, the line the cycle after the read
  logic                 wlb_rd_valid;
  logic [AXL_WLB_IDX_W-1:0] wlb_rd_slot;
  axl_wline_t           wlb_rdata;
  longint               wl_seq = 0;       // sequence number of the line being read
  bit                   wl_cap = 0;       // the line of wl_cap_seq is at wlb_rdata now
  longint               wl_cap_seq;
  int                   wl_cap_slot;
  bit                   wlb_busy[AXL_WLB_SLOTS];  // slot named by a command, not read yet
  logic                 rdata_valid;
  axl_rdata_t           rdat;
  logic                 wack_valid;
  axl_wack_t            wack;
  logic [AXL_MAX_WAYS-1:0] sp_pend;

  axl_port_fe #(
    .Cfg    (Cfg),
    .PortIdx(0)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .s_awvalid_i  (awvalid),
    .s_awready_o  (awready),
    .s_aw_i       (aw),
    .s_wvalid_i   (wvalid),
    .s_wready_o   (wready),
    .s_wdata_i    (wdata),
    .s_wstrb_i    (wstrb),
    .s_wlast_i    (wlast),
    .s_bvalid_o   (bvalid),
    .s_bready_i   (bready),
    .s_bid_o      (bid),
    .s_bresp_o    (bresp),
    .s_arvalid_i  (arvalid),
    .s_arready_o  (arready),
    .s_ar_i       (ar),
    .s_rvalid_o   (rvalid),
    .s_rready_i   (rready),
    .s_rid_o      (rid),
    .s_rdata_o    (rdata),
    .s_rresp_o    (rresp),
    .s_rlast_o    (rlast),
    .cfg_i        (cfg),
    .init_done_i  (init_done),
    .req_valid_o  (req_valid),
    .req_bank_o   (req_bank),
    .req_o        (req),
    .req_credit_i (req_credit),
    .wlb_rd_valid_i(wlb_rd_valid),
    .wlb_rd_slot_i(wlb_rd_slot),
    .wlb_rdata_o  (wlb_rdata),
    .rdata_valid_i(rdata_valid),
    .rdata_i      (rdat),
    .wack_valid_i (wack_valid),
    .wack_i       (wack),
    .sp_pend_ways_o(sp_pend)
  );

  // ---------------------------------------------------------------------------------------------
  // Error reporting
  // ---------------------------------------------------------------------------------------------
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cyc, msg);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Address helpers and memories (reference model and bank model)
  // ---------------------------------------------------------------------------------------------
  byte unsigned ref_mem[longint];
  byte unsigned bank_mem[longint];

  function automatic byte unsigned init_byte(longint a);
    longint h;
    h = a * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h >> 40) ^ byte'(a);
  endfunction

  function automatic byte unsigned ref_rd(longint a);
    return ref_mem.exists(a) ? ref_mem[a] : init_byte(a);
  endfunction

  function automatic byte unsigned bank_rd(longint a);
    return bank_mem.exists(a) ? bank_mem[a] : init_byte(a);
  endfunction

  function automatic bit in_aperture(longint a);
    return (a >= SpBase) && (a < SpBase + Cap);
  endfunction

  // Window size the expectations use: cfg.sp_ways, except while a burst decided under the
  // previous window is still in flight.
  int exp_sp_ways;

  function automatic bit in_window(longint a);
    return in_aperture(a) && ((a - SpBase) < longint'(exp_sp_ways) * (Cap / Ways));
  endfunction

  function automatic bit is_decerr(longint a);
    return in_aperture(a) && !in_window(a);
  endfunction

  // Lines the bank model answers with SLVERR.
  function automatic bit bad_line(longint la);
    return (la % 29) == 3;
  endfunction

  // Attributes of a burst are a function of its 4 KiB page, so the bank model can check them.
  function automatic logic [4:0] page_user(longint a);
    return 5'(a >> 12);
  endfunction
  function automatic logic [3:0] page_qos(longint a);
    return 4'(a >> 17);
  endfunction
  function automatic logic [3:0] page_cache(longint a);
    return {2'(a >> 21), 2'b11};
  endfunction

  function automatic int tb_bank(longint la);
    logic [33:0] l;
    logic [31:0] above;
    int          b;
    l     = 34'(la);
    above = 32'(l >> BB);
    b     = 0;
    for (int i = 0; i < BB; i++) begin
      b |= int'(l[i] ^ (^(cfg.hash_mask[i] & above))) << i;
    end
    return b;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit        is_rd;
    bit        atomic;
    bit [5:0]  id;
    longint    addr;
    int        len;
    int        size;
    int        burst;
    bit        lock;
    bit [5:0]  atop;
    int        rbeats;     // expected R beats
    bit [1:0]  exp_b;      // expected B response
    bit        excl_rd;    // exclusive read within the rules: EXOKAY beats
    bit [1:0]  atom_r;     // expected RRESP of an atomic's beats
    longint    atom_a;     // operand address of a performed atomic
    int        atom_s;     // operand bytes
    byte unsigned orig[8]; // original value of the operand (R data)
    longint    t_hs;       // address handshake
    longint    t_first;    // first R or W beat
    longint    t_last;     // last R or W beat
    longint    t_done;     // B handshake
    int        sp_items;   // line items sent to the scratchpad window (0: none)
    int        sp_way;     // their way
  } txn_t;

  txn_t txns[$];

  function automatic longint beat_addr(int t, int n);
    longint a;
    longint bytes;
    longint aligned;
    longint wrap;
    longint lower;
    a       = txns[t].addr;
    bytes   = longint'(1) << txns[t].size;
    aligned = a & ~(bytes - 1);
    if (txns[t].burst == 0) return a;
    if (n == 0) return a;
    if (txns[t].burst == 1) return aligned + n * bytes;
    wrap  = (txns[t].len + 1) * bytes;
    lower = a & ~(wrap - 1);
    a     = aligned + n * bytes;
    if (a >= lower + wrap) a -= wrap;
    return a;
  endfunction

  // Line items of a burst: runs of consecutive beats in one line (a large WRAP visits the line
  // of an unaligned start address twice).
  function automatic int line_items(int t);
    int     n;
    longint prev;
    n    = 0;
    prev = -1;
    for (int b = 0; b <= txns[t].len; b++) begin
      longint l;
      l = beat_addr(t, b) >> 6;
      if (b == 0 || l != prev) n++;
      prev = l;
    end
    return n;
  endfunction

  // Way of a window address: way slots are taken from the top way down.
  function automatic int window_way(longint a);
    return Ways - 1 - int'(((a - SpBase) >> 6) >> (BB + SB));
  endfunction

  // Scratchpad line items a transaction sends (a burst decided in the window).
  function automatic void set_sp_items(int t, bit sent);
    if (sent && in_window(txns[t].addr)) begin
      txns[t].sp_items = line_items(t);
      txns[t].sp_way   = window_way(txns[t].addr);
    end
  endfunction

  // Active byte lanes of a beat: from its address to the end of its size-aligned chunk.
  function automatic logic [DWB-1:0] beat_lanes(int t, longint a);
    longint bytes;
    longint lo;
    longint hi;
    logic [DWB-1:0] m;
    bytes = longint'(1) << txns[t].size;
    lo    = a % DWB;
    hi    = (a & ~(bytes - 1)) % DWB + bytes;
    for (int j = 0; j < DWB; j++) m[j] = (j >= lo) && (j < hi);
    return m;
  endfunction

  function automatic bit [1:0] rd_beat_resp(int t, int n);
    longint a;
    if (txns[t].atomic) return txns[t].atom_r;
    if (txns[t].burst == 0) return 2'b10;
    a = beat_addr(t, n);
    if (is_decerr(a)) return 2'b11;
    if (bad_line(a >> 6)) return 2'b10;
    return txns[t].excl_rd ? 2'b01 : 2'b00;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AXI rules, written from the AMBA AXI Protocol Specification (exclusive accesses, atomic
  // transactions) and the cache's specification (exclusives of one line, operands to 8 bytes)
  // ---------------------------------------------------------------------------------------------
  // Exclusive access within the AXI4 rules and one line: a power-of-two total of at most 64
  // bytes, aligned to the total, at most 16 beats, INCR or WRAP.
  function automatic bit excl_legal(longint a, int len, int size, int burst);
    int     beats;
    longint total;
    beats = len + 1;
    total = longint'(beats) << size;
    if (burst != 1 && burst != 2) return 0;
    if (beats > 16 || (beats & (beats - 1)) != 0) return 0;
    if (total > 64) return 0;
    return (a % total) == 0;
  endfunction

  // Atomic shape: Store, Load, Swap 1 to 8 bytes in one beat aligned to the size, INCR; Compare
  // 2 to 16 bytes, aligned to half, more than one beat only at the full bus width, INCR from the
  // lower half, WRAP from the upper half of more than one beat; AWLOCK low. op_log2: log2 of the
  // operand bytes.
  function automatic bit atom_legal(bit [5:0] atop, bit lock, longint a, int len, int size,
                                    int burst, output int op_log2);
    bit     is_cmp;
    int     beats;
    longint total;
    is_cmp  = (atop == 6'b110001);
    beats   = len + 1;
    total   = longint'(beats) << size;
    op_log2 = 0;
    if (lock) return 0;
    if (!(atop[5:4] == 2'b01 || atop[5:4] == 2'b10 || atop == 6'b110000 || is_cmp)) return 0;
    if (beats > 1 && size != BusSize) return 0;
    if (is_cmp) begin
      if (total < 2 || total > 16) return 0;
      op_log2 = $clog2(total) - 1;
      if (a % (total / 2) != 0) return 0;
      if (beats == 1 || (a % total) == 0) return burst == 1;
      return burst == 2;
    end
    if (beats != 1 || total > 8) return 0;
    op_log2 = size;
    if (a % total != 0) return 0;
    return burst == 1;
  endfunction

  // Atomics that return the original value on R: Load, Swap, Compare (not the reserved
  // encodings). R beats: as many as W for Load and Swap, half of them (at least one) for Compare.
  function automatic bit atom_returns(bit [5:0] atop);
    return (atop[5:4] == 2'b10) || (atop == 6'b110000) || (atop == 6'b110001);
  endfunction

  function automatic int atom_rbeats(bit [5:0] atop, int len);
    return (atop == 6'b110001) ? ((len == 0) ? 1 : (len + 1) / 2) : len + 1;
  endfunction

  // The atomic operation on an operand of nbytes: orig is the memory value, opnd the outbound
  // operand (the compare value for Compare) and swapv the swap value, each as bytes in address
  // order; the result in res. Store and Load use AWATOP[3] as the endianness (1: big).
  function automatic void atom_alu(bit [5:0] atop, int nbytes, byte unsigned orig[8],
                                   byte unsigned opnd[8], byte unsigned swapv[8],
                                   output byte unsigned res[8]);
    longint unsigned o;
    longint unsigned d;
    longint unsigned r;
    longint          so;
    longint          sd;
    bit              big;
    bit              equal;
    int              sh;
    big = atop[3] && (atop[5:4] != 2'b11);
    o   = 0;
    d   = 0;
    for (int i = 0; i < nbytes; i++) begin
      sh = big ? 8 * (nbytes - 1 - i) : 8 * i;
      o |= longint'(orig[i]) << sh;
      d |= longint'(opnd[i]) << sh;
    end
    sh = 64 - 8 * nbytes;
    so = longint'(o << sh) >>> sh;
    sd = longint'(d << sh) >>> sh;
    res = orig;
    if (atop == 6'b110000) begin
      res = opnd;
    end else if (atop == 6'b110001) begin
      equal = 1;
      for (int i = 0; i < nbytes; i++) if (orig[i] != opnd[i]) equal = 0;
      if (equal) res = swapv;
    end else begin
      case (atop[2:0])
        3'd0: r = o + d;
        3'd1: r = o & ~d;
        3'd2: r = o ^ d;
        3'd3: r = o | d;
        3'd4: r = (so > sd) ? o : d;
        3'd5: r = (so < sd) ? o : d;
        3'd6: r = (o > d) ? o : d;
        default: r = (o < d) ? o : d;
      endcase
      for (int i = 0; i < nbytes; i++) begin
        sh     = big ? 8 * (nbytes - 1 - i) : 8 * i;
        res[i] = byte'(r >> sh);
      end
    end
  endfunction

  // A performed atomic as the bank must receive it, in issue order (write path order).
  typedef struct {
    longint          la;
    int              off;
    int              size;
    bit [5:0]        atop;
    logic [63:0]     mask;
    byte unsigned    data[64];
  } exp_atom_t;

  exp_atom_t exp_atom_q[$];
  int        n_atom_legal = 0;         // atomics pushed by outcome
  int        n_atom_illegal = 0;
  int        n_atom_decerr = 0;
  int        n_atom_req = 0;           // atomic requests checked at the bank
  int        n_atom_rdata = 0;         // atomic R beats whose original value was checked
  int        n_r_exokay = 0;
  int        n_b_exokay = 0;
  int        excl_rd_lines[longint];   // lines of exclusive reads within the rules
  int        excl_wr_lines[longint];   // lines of exclusive writes expected at the bank
  int        no_wr_lines[longint];     // lines that must get no write request

  // ---------------------------------------------------------------------------------------------
  // Stimulus queues
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    logic [DW-1:0]  data;
    logic [DWB-1:0] strb;
    bit             last;
    int             t;
  } wbeat_t;

  int     ar_q[$];
  int     aw_q[$];
  wbeat_t w_q[$];
  int     exp_r[64][$];
  int     exp_b[64][$];
  int     r_beat[64];
  int     ar_gap_pct = 0;    // percent of cycles an address is held back
  int     rready_pct = 100;
  int     bready_pct = 100;
  int     wvalid_pct = 100;
  longint hs_ar_cnt = 0;
  longint hs_aw_cnt = 0;

  function automatic int add_txn(txn_t x);
    txns.push_back(x);
    return txns.size() - 1;
  endfunction

  function automatic txn_t blank();
    txn_t x;
    x = '{default: 0};
    return x;
  endfunction

  function automatic void push_rd(longint addr, int len, int size, int burst, bit [5:0] id,
                                  bit lock);
    txn_t x;
    int   t;
    x        = blank();
    x.is_rd  = 1;
    x.id     = id;
    x.addr   = addr;
    x.len    = len;
    x.size   = size;
    x.burst  = burst;
    x.lock   = lock;
    x.rbeats = len + 1;
    x.excl_rd = lock && excl_legal(addr, len, size, burst) && !is_decerr(addr);
    if (x.excl_rd) excl_rd_lines[addr>>6] = 1;
    t = add_txn(x);
    set_sp_items(t, burst != 0);
    if (txns[t].sp_items > 0) sp_rd_q.push_back(t);
    ar_q.push_back(t);
  endfunction

  // A write: data and strobes are random, the reference memory takes the strobed active lanes.
  // Exclusive writes within the rules (lock set): excl_mode 1 expects EXOKAY (performed), 2 a
  // failure in the front end (OKAY, no request), 3 a failure in the bank (OKAY, not written);
  // a random one (excl_mode 0) has no reservation and fails in the front end.
  function automatic void push_wr(longint addr, int len, int size, int burst, bit [5:0] id,
                                  bit lock, bit [5:0] atop, int strb_mode, int excl_mode = 0);
    txn_t   x;
    int     t;
    bit     any_bad;
    bit     perform;
    x        = blank();
    x.id     = id;
    x.addr   = addr;
    x.len    = len;
    x.size   = size;
    x.burst  = burst;
    x.lock   = lock;
    x.atop   = atop;
    x.atomic = (atop != 0);
    t = add_txn(x);
    perform = !x.atomic && (burst != 0) && !is_decerr(addr);
    if (lock && excl_legal(addr, len, size, burst) && perform) begin
      if (excl_mode == 0) excl_mode = 2;
      if (excl_mode != 1) perform = 0;
      if (excl_mode == 2) no_wr_lines[addr>>6] = 1;
      else excl_wr_lines[addr>>6] = 1;
    end else begin
      excl_mode = 0;
    end
    // Sent to the bank: performed, or an exclusive write with its reservation that the bank
    // decides (mode 3); a failure in the front end (mode 2) sends nothing.
    set_sp_items(t, !x.atomic && (burst != 0) && (excl_mode != 2));
    any_bad = 0;
    for (int n = 0; n <= len; n++) begin
      wbeat_t   wb;
      longint   a;
      logic [DWB-1:0] lanes;
      a     = beat_addr(t, n);
      lanes = beat_lanes(t, a);
      for (int j = 0; j < DWB; j++) wb.data[8*j+:8] = 8'($urandom);
      if (strb_mode == 0 || ($urandom_range(99) < 70)) wb.strb = lanes;
      else wb.strb = lanes & DWB'({$urandom, $urandom, $urandom, $urandom});
      wb.last = (n == len);
      wb.t    = t;
      w_q.push_back(wb);
      if (perform) begin
        if (bad_line(a >> 6)) any_bad = 1;
        for (int j = 0; j < DWB; j++) begin
          if (wb.strb[j]) ref_mem[(a&~longint'(DWB-1))+j] = wb.data[8*j+:8];
        end
      end
    end
    if (x.atomic || burst == 0) txns[t].exp_b = 2'b10;
    else if (is_decerr(addr)) txns[t].exp_b = 2'b11;
    else if (excl_mode == 1) txns[t].exp_b = 2'b01;
    else if (any_bad) txns[t].exp_b = 2'b10;
    else txns[t].exp_b = 2'b00;
    aw_q.push_back(t);
    w_all_q.push_back(t);
  endfunction

  // An atomic. The outbound data fills the size-aligned container of each beat; cmp_hit makes a
  // Compare's compare value equal to the current memory value.
  function automatic void push_atomic(longint addr, int len, int size, int burst, bit [5:0] id,
                                      bit [5:0] atop, bit cmp_hit, bit lock = 0);
    txn_t         x;
    int           t;
    int           op_log2;
    bit           legal;
    bit [1:0]     resp;
    longint       a;
    longint       cbase;
    longint       win;
    int           nb;
    byte unsigned out_b[longint];
    byte unsigned orig[8];
    byte unsigned opnd[8];
    byte unsigned swapv[8];
    byte unsigned res[8];
    exp_atom_t    e;
    x        = blank();
    x.id     = id;
    x.addr   = addr;
    x.len    = len;
    x.size   = size;
    x.burst  = burst;
    x.atop   = atop;
    x.atomic = 1;
    x.lock   = lock;
    legal    = atom_legal(atop, lock, addr, len, size, burst, op_log2);
    nb       = 1 << op_log2;
    t        = add_txn(x);
    for (int n = 0; n <= len; n++) begin
      wbeat_t wb;
      a     = beat_addr(t, n);
      cbase = a & ~((longint'(1) << size) - 1);
      wb.strb = '0;
      for (int j = 0; j < DWB; j++) wb.data[8*j+:8] = 8'($urandom);
      for (longint b = cbase; b < cbase + (longint'(1) << size); b++) begin
        if (legal && atop == 6'b110001 && cmp_hit && b >= addr && b < addr + nb) begin
          wb.data[8*(b%DWB)+:8] = ref_rd(b);
        end
        wb.strb[b%DWB] = 1'b1;
        out_b[b]       = wb.data[8*(b%DWB)+:8];
      end
      wb.last = (n == len);
      wb.t    = t;
      w_q.push_back(wb);
    end
    if (!legal) n_atom_illegal++;
    else if (is_decerr(addr)) n_atom_decerr++;
    else n_atom_legal++;
    if (!legal) resp = 2'b10;
    else if (is_decerr(addr)) resp = 2'b11;
    else if (bad_line(addr >> 6)) resp = 2'b10;
    else resp = 2'b00;
    set_sp_items(t, legal);
    if (legal && !is_decerr(addr)) begin
      // Request layout: operand at its address, a Compare's swap value at address XOR size.
      e.la   = addr >> 6;
      e.off  = int'(addr % 64);
      e.size = op_log2;
      e.atop = atop;
      e.mask = '0;
      win    = (atop == 6'b110001) ? (addr & ~longint'(2 * nb - 1)) : addr;
      for (int i = 0; i < 64; i++) e.data[i] = 0;
      for (longint b = win; b < win + ((atop == 6'b110001) ? 2 * nb : nb); b++) begin
        e.mask[b%64] = 1'b1;
        e.data[b%64] = out_b[b];
      end
      exp_atom_q.push_back(e);
    end
    if (resp == 2'b00) begin
      for (int i = 0; i < 8; i++) begin
        orig[i]  = (i < nb) ? ref_rd(addr + i) : 0;
        opnd[i]  = (i < nb) ? out_b[addr+i] : 0;
        swapv[i] = (i < nb && atop == 6'b110001) ? out_b[(addr^longint'(nb))+i] : 0;
      end
      atom_alu(atop, nb, orig, opnd, swapv, res);
      for (int i = 0; i < nb; i++) ref_mem[addr+i] = res[i];
      txns[t].atom_a = addr;
      txns[t].atom_s = nb;
      txns[t].orig   = orig;
    end
    txns[t].exp_b  = resp;
    txns[t].atom_r = resp;
    if (atom_returns(atop)) txns[t].rbeats = atom_rbeats(atop, len);
    aw_q.push_back(t);
    w_all_q.push_back(t);
  endfunction

  function automatic void drive_ax(ref axl_ax_t ax, input int t);
    ax       = '0;
    ax.id    = txns[t].id;
    ax.addr  = txns[t].addr[39:0];
    ax.len   = 8'(txns[t].len);
    ax.size  = 3'(txns[t].size);
    ax.burst = axl_burst_e'(txns[t].burst);
    ax.lock  = txns[t].lock;
    ax.cache = page_cache(txns[t].addr);
    ax.qos   = page_qos(txns[t].addr);
    ax.user  = page_user(txns[t].addr);
    ax.atop  = txns[t].atop;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AR, AW and W drivers (sample at the edge, drive with non-blocking assignments)
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin : ar_driver
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else begin
      bit busy;
      busy = arvalid;
      if (arvalid && arready) begin
        int t;
        t = ar_q.pop_front();
        txns[t].t_hs = cyc;
        exp_r[txns[t].id].push_back(t);
        hs_ar_cnt++;
        busy = 0;
        arvalid <= 1'b0;
        if (!init_done) fail("AR accepted before init_done");
      end
      if (!busy && ar_q.size() > 0 && ($urandom_range(99) >= ar_gap_pct)) begin
        axl_ax_t x;
        drive_ax(x, ar_q[0]);
        ar      <= x;
        arvalid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : aw_driver
    if (!rst_n) begin
      awvalid <= 1'b0;
    end else begin
      bit busy;
      busy = awvalid;
      if (awvalid && awready) begin
        int t;
        t = aw_q.pop_front();
        txns[t].t_hs = cyc;
        exp_b[txns[t].id].push_back(t);
        if (txns[t].atomic && atom_returns(txns[t].atop)) exp_r[txns[t].id].push_back(t);
        hs_aw_cnt++;
        busy = 0;
        awvalid <= 1'b0;
        if (!init_done) fail("AW accepted before init_done");
      end
      if (!busy && aw_q.size() > 0 && ($urandom_range(99) >= ar_gap_pct)) begin
        axl_ax_t x;
        drive_ax(x, aw_q[0]);
        aw      <= x;
        awvalid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : w_driver
    if (!rst_n) begin
      wvalid <= 1'b0;
    end else begin
      bit busy;
      busy = wvalid;
      if (wvalid && wready) begin
        wbeat_t wb;
        wb = w_q.pop_front();
        if (wb.data != wdata || wb.last != wlast) fail("W driver out of step");
        if (txns[wb.t].t_first == 0) txns[wb.t].t_first = cyc;
        txns[wb.t].t_last = cyc;
        busy = 0;
        wvalid <= 1'b0;
      end
      if (!busy && w_q.size() > 0 && ($urandom_range(99) < wvalid_pct)) begin
        wdata  <= w_q[0].data;
        wstrb  <= w_q[0].strb;
        wlast  <= w_q[0].last;
        wvalid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : ready_driver
    rready <= ($urandom_range(99) < rready_pct);
    bready <= ($urandom_range(99) < bready_pct);
  end

  // ---------------------------------------------------------------------------------------------
  // R and B checkers
  // ---------------------------------------------------------------------------------------------
  longint r_beats_seen = 0;

  always @(posedge clk) begin : r_check
    if (rst_n && rvalid && rready) begin
      r_beats_seen++;
      if (exp_r[rid].size() == 0) begin
        fail($sformatf("R beat for ID %0d with nothing outstanding", rid));
      end else begin
        int       t;
        int       n;
        bit [1:0] er;
        t  = exp_r[rid][0];
        n  = r_beat[rid];
        er = rd_beat_resp(t, n);
        if (n == 0 && txns[t].is_rd) txns[t].t_first = cyc;
        if (rresp != axl_resp_e'(er)) begin
          fail($sformatf(
               "ID %0d txn %0d beat %0d: RRESP %0d, expected %0d (addr %h)",
               rid,
               t,
               n,
               rresp,
               er,
               beat_addr(
                 t, n
               )
               ));
        end
        if (rlast != (n == txns[t].rbeats - 1)) begin
          fail($sformatf(
               "ID %0d txn %0d beat %0d of %0d: RLAST %0b", rid, t, n, txns[t].rbeats, rlast));
        end
        if (rresp == AXL_RESP_EXOKAY) n_r_exokay++;
        if (txns[t].atomic && er == 2'b00) begin
          n_atom_rdata++;
          // the original value of the operand, at the byte lanes of its address
          for (int i = 0; i < txns[t].atom_s; i++) begin
            longint a;
            a = txns[t].atom_a + i;
            if (rdata[8*(a%DWB)+:8] != txns[t].orig[i]) begin
              fail($sformatf(
                   "ID %0d txn %0d atomic R byte %0d at %h: %h, expected %h",
                   rid,
                   t,
                   i,
                   a,
                   rdata[8*(a%DWB)+:8],
                   txns[t].orig[i]
                   ));
              break;
            end
          end
        end else if (er == 2'b00 || er == 2'b01) begin
          longint         a;
          logic [DWB-1:0] lanes;
          a     = beat_addr(t, n);
          lanes = beat_lanes(t, a);
          for (int j = 0; j < DWB; j++) begin
            if (lanes[j] && rdata[8*j+:8] != ref_rd((a & ~longint'(DWB - 1)) + j)) begin
              fail($sformatf(
                   "ID %0d txn %0d beat %0d addr %h lane %0d: %h, expected %h",
                   rid,
                   t,
                   n,
                   a,
                   j,
                   rdata[8*j+:8],
                   ref_rd(
                     (a & ~longint'(DWB - 1)) + j
                   )
                   ));
              break;
            end
          end
        end
        if (n == txns[t].rbeats - 1) begin
          if (txns[t].is_rd) txns[t].t_last = cyc;
          void'(exp_r[rid].pop_front());
          r_beat[rid] = 0;
        end else begin
          r_beat[rid] = n + 1;
        end
      end
    end
  end

  always @(posedge clk) begin : b_check
    if (rst_n && bvalid && bready) begin
      if (exp_b[bid].size() == 0) begin
        fail($sformatf("B for ID %0d with nothing outstanding", bid));
      end else begin
        int t;
        t = exp_b[bid].pop_front();
        if (bresp == AXL_RESP_EXOKAY) n_b_exokay++;
        txns[t].t_done = cyc;
        if (bresp != axl_resp_e'(txns[t].exp_b)) begin
          fail($sformatf(
               "ID %0d txn %0d: BRESP %0d, expected %0d (addr %h)",
               bid,
               t,
               bresp,
               txns[t].exp_b,
               txns[t].addr
               ));
        end
        if (txns[t].t_last == 0 || txns[t].t_done <= txns[t].t_last) begin
          fail("B before the last W beat");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Behavioural bank: per-bank request queue (credited), random service order and delays
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    axl_req_t   req;
    axl_wline_t wline;
    bit         wl_ok;    // a read needs none; a write's line has been read from the buffer
    longint     seq;
    longint     t_in;
  } voq_t;

  typedef struct {
    longint     t;
    axl_rdata_t d;
  } rsp_t;

  typedef struct {
    longint    t;
    axl_wack_t d;
  } ack_t;

  voq_t voq[NB][$];
  rsp_t rsp_q[$];
  ack_t ack_q[$];
  bit   fast_mode = 0;         // fixed pipeline delays, in order
  int   pop_pct = 50;
  int   dly_max = 40;
  bit   slot_busy[AXL_ROB_SLOTS];
  int   slot_halves[AXL_ROB_SLOTS];
  longint req_cnt = 0;
  longint first_req_t = 0;

  function automatic void check_req(axl_req_t q, logic [AXL_BANK_IDX_W-1:0] b);
    longint la;
    longint a;
    int     part;
    la = longint'(q.la);
    a  = la << 6;
    if (q.port != 0) fail("request port field");
    if (is_decerr(a)) fail($sformatf("request to a DECERR address %h", a));
    if (in_window(a)) begin
      longint l;
      int     way;
      l   = (a - SpBase) >> 6;
      way = Ways - 1 - int'(l >> (BB + SB));
      if (!q.scratch) fail($sformatf("window access %h without scratch", a));
      if (int'(b) != int'(l % NB)) fail($sformatf("scratch bank %0d for %h", b, a));
      if (int'(q.sp_way) != way)
        fail($sformatf("scratch way %0d for %h, exp %0d", q.sp_way, a, way));
    end else begin
      if (q.scratch) fail($sformatf("scratch set outside the window, %h", a));
      if (int'(b) != tb_bank(la))
        fail($sformatf("bank %0d for la %h, exp %0d", b, la, tb_bank(la)));
    end
    part = int'(page_user(a) & 5'h7);
    if (part >= Cfg.num_parts) part = 0;
    if (int'(q.part) != part) fail($sformatf("partition %0d for %h, exp %0d", q.part, a, part));
    if (q.hint != axl_hint_e'(page_user(a) >> 3)) fail("hint field");
    // AXI4: ARCACHE[2] is the read Allocate bit, AWCACHE[3] the write Allocate bit
    if (q.alloc != page_cache(a) [(q.op==AXL_OP_READ)?2 : 3]) fail("alloc field");
    if (q.qos != page_qos(a)) fail("qos field");
    if (q.op == AXL_OP_READ && q.excl && !excl_rd_lines.exists(la))
      fail($sformatf("exclusive read request for line %h", la));
    if (q.op == AXL_OP_WRITE && q.excl && !excl_wr_lines.exists(la))
      fail($sformatf("exclusive write request for line %h", la));
    if (q.op == AXL_OP_WRITE && !q.excl && excl_wr_lines.exists(la))
      fail($sformatf("exclusive write for line %h sent without its slot", la));
    if (q.op == AXL_OP_ATOMIC && q.excl) fail("atomic request with the exclusive flag");
    if (q.op != AXL_OP_READ && no_wr_lines.exists(la))
      fail($sformatf("write request for line %h, whose exclusive write must fail", la));
  endfunction

  // Atomic request: layout against the next expected atomic (the write path keeps AW order).
  function automatic void check_atomic(axl_req_t q, axl_wline_t w);
    exp_atom_t e;
    if (exp_atom_q.size() == 0) begin
      fail("atomic request not expected");
      return;
    end
    e = exp_atom_q.pop_front();
    n_atom_req++;
    if (longint'(q.la) != e.la || int'(q.offset) != e.off || int'(q.size) != e.size ||
        q.atop != e.atop) begin
      fail($sformatf(
           "atomic request la %h off %0d size %0d atop %b, expected %h %0d %0d %b",
           q.la,
           q.offset,
           q.size,
           q.atop,
           e.la,
           e.off,
           e.size,
           e.atop
           ));
    end
    if (w.mask != e.mask) fail($sformatf("atomic mask %h, expected %h", w.mask, e.mask));
    for (int i = 0; i < 64; i++) begin
      if (e.mask[i] && w.data[8*i+:8] != e.data[i]) begin
        fail($sformatf("atomic data byte %0d: %h, expected %h", i, w.data[8*i+:8], e.data[i]));
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scratchpad line items held by the port (the specification's sp_pend_ways): a read burst in
  // the window holds its later lines from its first line request to each line's request; a
  // write burst (or atomic) sent to the window holds all its lines from its first W beat to
  // each line's request. Bit w of sp_pend_ways_o must be set in every cycle the model holds an
  // item of way w (the issue cycle included), and may stay set at most one cycle after.
  // ---------------------------------------------------------------------------------------------
  int     sp_rd_q[$];            // window reads in AR order whose first request has not come
  int     sp_rd_cur = -1;        // window read being walked (later lines held)
  int     sp_rd_left = 0;
  int     sp_hold[Ways];         // items held per way
  int     sp_hold_prev[Ways];
  int     w_all_q[$];            // every write in AW order (W beats follow it)
  int     w_beats_left = 0;
  longint n_sp_rd_cyc = 0;       // cycles with a held read item (the check ran)
  longint n_sp_wr_cyc = 0;
  bit     sp_rd_hold = 0;
  int     sp_wr_held = 0;

  always @(posedge clk) begin : sp_pend_model
    if (rst_n) begin
      // Checks of this cycle, against the items held during it.
      for (int w = 0; w < AXL_MAX_WAYS; w++) begin
        if (w >= Ways) begin
          if (sp_pend[w]) fail($sformatf("sp_pend_ways bit %0d set beyond the ways", w));
        end else begin
          if (sp_hold[w] > 0 && !sp_pend[w])
            fail($sformatf("sp_pend_ways bit %0d low with %0d items held", w, sp_hold[w]));
          if (sp_pend[w] && sp_hold[w] == 0 && sp_hold_prev[w] == 0)
            fail($sformatf("sp_pend_ways bit %0d set with no item held", w));
        end
      end
      if (sp_rd_hold) n_sp_rd_cyc++;
      if (sp_wr_held > 0) n_sp_wr_cyc++;
      for (int w = 0; w < Ways; w++) sp_hold_prev[w] = sp_hold[w];
      // First W beat of a write burst: its window lines are held from the cycle the write side
      // takes it (decodes it). The front end's W input buffer may hold up to two beats before
      // that; an undecoded beat holds no scratchpad decision, like an AW in the job queue.
      if (dut.w_valid && dut.w_ready) begin
        if (w_beats_left == 0) begin
          int t;
          t            = w_all_q.pop_front();
          w_beats_left = txns[t].len + 1;
          if (txns[t].sp_items > 0) begin
            sp_hold[txns[t].sp_way] += txns[t].sp_items;
            sp_wr_held += txns[t].sp_items;
          end
        end
        w_beats_left--;
      end
      // Line requests release their item.
      if (req_valid && req.scratch) begin
        if (req.op == AXL_OP_READ) begin
          if (sp_rd_left == 0) begin
            // the first line of the next window read: its later lines are held from now
            if (sp_rd_q.size() == 0 || (txns[sp_rd_q[0]].addr >> 6) != longint'(req.la)) begin
              fail($sformatf("scratchpad read of line %h is not the next window read", req.la));
            end else begin
              sp_rd_cur  = sp_rd_q.pop_front();
              sp_rd_left = txns[sp_rd_cur].sp_items - 1;
              sp_hold[txns[sp_rd_cur].sp_way] += sp_rd_left;
            end
          end else begin
            sp_rd_left--;
            sp_hold[txns[sp_rd_cur].sp_way]--;
          end
          sp_rd_hold = (sp_rd_left > 0);
        end else begin
          if (int'(req.sp_way) >= Ways || sp_hold[req.sp_way] == 0) begin
            fail($sformatf("scratchpad write of line %h with no item held", req.la));
          end else begin
            sp_hold[req.sp_way]--;
            sp_wr_held--;
          end
        end
      end
    end
  end

  // Exclusive slot table of the bank (port 0): an exclusive read records its slot's line, any
  // performed write clears the entries of its line, an exclusive write needs its slot's entry.
  bit     xt_valid[AXL_EXCL_SLOTS];
  longint xt_la[AXL_EXCL_SLOTS];

  function automatic void xt_clear(longint la);
    for (int i = 0; i < AXL_EXCL_SLOTS; i++) if (xt_valid[i] && xt_la[i] == la) xt_valid[i] = 0;
  endfunction

  always @(posedge clk) begin : bank_model
    if (!rst_n) begin
      req_credit  <= '0;
      rdata_valid <= 1'b0;
      wack_valid  <= 1'b0;
      wlb_rd_valid <= 1'b0;
      wl_cap = 0;
      foreach (wlb_busy[i]) wlb_busy[i] = 0;
    end else begin
      logic [NB-1:0] credit_n;
      credit_n = '0;
      // The line read in the previous cycle is at the buffer's output now.
      if (wl_cap) begin
        wlb_busy[wl_cap_slot] = 0;
        for (int b = 0; b < NB; b++) begin
          foreach (voq[b][i]) begin
            if (voq[b][i].seq == wl_cap_seq && !voq[b][i].wl_ok) begin
              voq[b][i].wline = wlb_rdata;
              voq[b][i].wl_ok = 1;
              if (voq[b][i].req.op == AXL_OP_ATOMIC) check_atomic(voq[b][i].req, wlb_rdata);
            end
          end
        end
      end
      wl_cap = (wlb_rd_valid === 1'b1);
      wl_cap_seq = wl_seq;
      wl_cap_slot = int'(wlb_rd_slot);
      wlb_rd_valid <= 1'b0;
      // Receive
      if (req_valid) begin
        voq_t e;
        req_cnt++;
        if (first_req_t == 0) first_req_t = cyc;
        check_req(req, req_bank);
        if (req.op == AXL_OP_READ || (req.op == AXL_OP_ATOMIC && req.atop[5])) begin
          if (slot_busy[req.rob_slot]) fail($sformatf("slot %0d reused in flight", req.rob_slot));
          slot_busy[req.rob_slot] = 1;
        end
        e.wl_ok = 1;
        e.wline = '0;
        if (req.op == AXL_OP_READ) begin
          if (req.wslot != '0) fail("read with a write line buffer slot");
        end else if (req.op == AXL_OP_ATOMIC || req.op == AXL_OP_WRITE) begin
          // Read the line through the buffer's read port in the next cycle, as the crossbar
          // does after a grant; a slot is named by one command at a time.
          if (wlb_busy[req.wslot]) fail($sformatf("buffer slot %0d named twice", req.wslot));
          wlb_busy[req.wslot] = 1;
          wlb_rd_valid <= 1'b1;
          wlb_rd_slot  <= req.wslot;
          wl_seq++;
          e.wl_ok = 0;
        end else begin
          fail("unexpected request op");
        end
        e.seq   = wl_seq;
        e.req   = req;
        e.t_in  = cyc;
        voq[req_bank].push_back(e);
        if (voq[req_bank].size() > AXL_VOQ_DEPTH) fail("request without a credit");
      end
      // Service: pop queue heads, perform, schedule responses
      for (int b = 0; b < NB; b++) begin
        if (voq[b].size() > 0 && voq[b][0].t_in < cyc && voq[b][0].wl_ok && (fast_mode || $urandom_range(
            99
          ) < pop_pct)) begin
          voq_t   e;
          longint base;
          e        = voq[b].pop_front();
          base     = longint'(e.req.la) << 6;
          credit_n[b] = 1'b1;
          if (e.req.op == AXL_OP_READ && e.req.excl) begin
            xt_valid[e.req.excl_slot] = 1;
            xt_la[e.req.excl_slot]    = longint'(e.req.la);
          end
          if (e.req.op == AXL_OP_READ || (e.req.op == AXL_OP_ATOMIC && e.req.atop[5])) begin
            for (int h = 0; h < 2; h++) begin
              rsp_t r;
              r.d          = '0;
              r.d.port     = '0;
              r.d.rob_slot = e.req.rob_slot;
              r.d.half     = 1'(h);
              r.d.resp     = bad_line(longint'(e.req.la)) ? AXL_RESP_SLVERR : AXL_RESP_OKAY;
              for (int i = 0; i < 32; i++) r.d.data[8*i+:8] = bank_rd(base + 32 * h + i);
              if (fast_mode) begin
                // Request crossbar queue, bank input queue, S0 to S4 and the bank's response
                // queue; the response crossbar passes read data in the cycle of its grant.
                r.t = e.t_in + 6 + ((h == int'(e.req.offset[5])) ? 0 : 1);
              end else begin
                r.t = cyc + $urandom_range(dly_max);
              end
              rsp_q.push_back(r);
            end
          end
          if (e.req.op != AXL_OP_READ) begin
            ack_t k;
            bit   excl_ok;
            excl_ok = !e.req.excl || (xt_valid[e.req.excl_slot] &&
                                      xt_la[e.req.excl_slot] == longint'(e.req.la));
            if (bad_line(longint'(e.req.la)) || !excl_ok) begin
              // not performed
            end else if (e.req.op == AXL_OP_ATOMIC) begin
              byte unsigned orig[8];
              byte unsigned opnd[8];
              byte unsigned swapv[8];
              byte unsigned res[8];
              longint       a;
              int           nb;
              nb = 1 << e.req.size;
              a  = base + longint'(e.req.offset);
              for (int i = 0; i < 8; i++) begin
                orig[i]  = (i < nb) ? bank_rd(a + i) : 0;
                opnd[i]  = (i < nb) ? e.wline.data[8*((e.req.offset+i)%64)+:8] : 0;
                swapv[i] = (i < nb) ? e.wline.data[8*(((e.req.offset^nb)+i)%64)+:8] : 0;
              end
              atom_alu(e.req.atop, nb, orig, opnd, swapv, res);
              for (int i = 0; i < nb; i++) bank_mem[a+i] = res[i];
              xt_clear(longint'(e.req.la));
            end else begin
              for (int i = 0; i < 64; i++) begin
                if (e.wline.mask[i]) bank_mem[base+i] = e.wline.data[8*i+:8];
              end
              xt_clear(longint'(e.req.la));
            end
            k.d      = '0;
            k.d.wtrk = e.req.wtrk;
            k.d.resp = bad_line(longint'(e.req.la)) ? AXL_RESP_SLVERR :
                       (e.req.excl && excl_ok) ? AXL_RESP_EXOKAY : AXL_RESP_OKAY;
            k.t      = fast_mode ? e.t_in + 7 : cyc + $urandom_range(dly_max);
            ack_q.push_back(k);
          end
        end
      end
      req_credit <= credit_n;
      // One read half a cycle: a random one of those due (the oldest due in fast mode).
      begin
        int pick;
        int ndue;
        pick = -1;
        ndue = 0;
        foreach (rsp_q[i]) begin
          if (rsp_q[i].t <= cyc) begin
            ndue++;
            if (fast_mode) begin
              if (pick < 0 || rsp_q[i].t < rsp_q[pick].t) pick = i;
            end else if ($urandom_range(ndue - 1) == 0) begin
              pick = i;
            end
          end
        end
        if (pick >= 0) begin
          int s;
          rdata_valid <= 1'b1;
          rdat        <= rsp_q[pick].d;
          s = int'(rsp_q[pick].d.rob_slot);
          slot_halves[s]++;
          if (slot_halves[s] == 2) begin
            slot_halves[s] = 0;
            slot_busy[s]   = 0;
          end
          rsp_q.delete(pick);
        end else begin
          rdata_valid <= 1'b0;
        end
      end
      begin
        int pick;
        int ndue;
        pick = -1;
        ndue = 0;
        foreach (ack_q[i]) begin
          if (ack_q[i].t <= cyc) begin
            ndue++;
            if (fast_mode) begin
              if (pick < 0) pick = i;
            end else if ($urandom_range(ndue - 1) == 0) begin
              pick = i;
            end
          end
        end
        if (pick >= 0) begin
          wack_valid <= 1'b1;
          wack       <= ack_q[pick].d;
          ack_q.delete(pick);
        end else begin
          wack_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Random burst generators
  // ---------------------------------------------------------------------------------------------
  function automatic int rand_len(int size, longint addr);
    int     want;
    longint bytes;
    longint maxb;
    bytes = longint'(1) << size;
    maxb  = (Page - ((addr % Page) & ~(bytes - 1))) / bytes;
    case ($urandom_range(
      9
    ))
      0, 1, 2, 3, 4: want = $urandom_range(7);
      5, 6, 7:       want = $urandom_range(63);
      default:       want = $urandom_range(255);
    endcase
    if (want > maxb - 1) want = int'(maxb - 1);
    return want;
  endfunction

  function automatic int rand_wrap_len();
    int l[4] = '{1, 3, 7, 15};
    return l[$urandom_range(3)];
  endfunction

  // A random read of the read-only areas: ordinary memory, the window, outside the window.
  function automatic void gen_rd();
    longint addr;
    int     size;
    int     len;
    int     burst;
    int     area;
    size = $urandom_range(BusSize);
    area = $urandom_range(99);
    if (area < 80) addr = RBase + longint'($urandom_range(256 * 1024 - 1)) * 4;
    else if (area < 93) addr = SpBase + Win / 2 + longint'($urandom_range(int'(Win / 2) - 1));
    else addr = SpBase + Win + longint'($urandom_range(int'((Cap - Win)) - 1));
    addr += $urandom_range(3);
    case ($urandom_range(
      19
    ))
      0:                burst = 0;
      1, 2, 3, 4, 5:    burst = 2;
      default:          burst = 1;
    endcase
    if (burst == 2) begin
      addr = addr & ~((longint'(1) << size) - 1);
      len  = rand_wrap_len();
    end else if (burst == 0) begin
      len = $urandom_range(20);
    end else begin
      len = rand_len(size, addr);
    end
    push_rd(addr, len, size, burst, 6'($urandom_range(15)), ($urandom_range(9) == 0));
  endfunction

  int wr_page = 0;
  int win_page = 0;

  function automatic void gen_wr();
    longint base;
    longint addr;
    int     size;
    int     len;
    int     burst;
    int     area;
    area = $urandom_range(99);
    if (area < 20 && win_page < WinPages / 2) begin
      base = SpBase + Page * win_page;
      win_page++;
    end else if (area < 27) begin
      base = SpBase + Win + Page * $urandom_range(int'((Cap - Win) / Page) - 1);
    end else begin
      base = WBase + Page * wr_page;
      wr_page++;
    end
    size = $urandom_range(BusSize);
    addr = base + longint'($urandom_range(4095));
    case ($urandom_range(
      19
    ))
      0:             burst = 0;
      1, 2, 3, 4:    burst = 2;
      default:       burst = 1;
    endcase
    if (burst == 2) begin
      addr = addr & ~((longint'(1) << size) - 1);
      len  = rand_wrap_len();
    end else if (burst == 0) begin
      len = $urandom_range(15);
    end else begin
      len = rand_len(size, addr);
    end
    push_wr(addr, len, size, burst, 6'($urandom_range(15)), ($urandom_range(9) == 0), 6'd0, 1);
  endfunction

  // Atomics on their own IDs: Store, Load, Swap, Compare, and reserved encodings; legal and
  // illegal sizes, alignments, beat counts and bursts; a few outside the scratchpad window.
  function automatic void gen_atomic(longint region, int slots);
    bit [5:0] atop;
    int       kind;
    int       total_log2;
    int       size;
    int       len;
    int       burst;
    int       nb;
    longint   addr;
    kind = $urandom_range(20);
    if (kind < 5) atop = 6'b010000 | 6'($urandom_range(15));
    else if (kind < 10) atop = 6'b100000 | 6'($urandom_range(15));
    else if (kind < 13) atop = 6'b110000;
    else if (kind < 20) atop = 6'b110001;
    else atop = 6'b110000 | 6'($urandom_range(2, 15));
    // outbound bytes: mostly legal, sometimes one step too large or too small
    if (atop == 6'b110001) total_log2 = $urandom_range(1, 4);
    else total_log2 = $urandom_range(3);
    case ($urandom_range(
      15
    ))
      0: total_log2 = total_log2 + 1;
      1: total_log2 = (total_log2 > 0) ? total_log2 - 1 : 0;
      default: ;
    endcase
    if (total_log2 <= BusSize) begin
      size = total_log2;
      len  = 0;
      if (total_log2 > 0 && $urandom_range(15) == 0) begin
        size = total_log2 - 1;  // two narrow beats: more beats than the size needs
        len  = 1;
      end
    end else begin
      size = BusSize;
      len  = (1 << (total_log2 - BusSize)) - 1;
    end
    nb = (atop == 6'b110001) ? (1 << total_log2) / 2 : (1 << total_log2);
    if (nb < 1) nb = 1;
    // a 16-byte slot not at the end of its page, then the operand's place in it
    begin
      int sl;
      sl = $urandom_range(slots - 1);
      if (sl % 256 == 255) sl--;
      addr = region + 64'h10 * sl;
    end
    if (atop == 6'b110001 && $urandom_range(1)) addr += nb;  // Compare: the upper half
    if ($urandom_range(15) == 0) addr += 1;  // misaligned
    burst = 1;
    if (atop == 6'b110001 && len > 0 && (addr % (2 * nb)) != 0) begin
      burst = ($urandom_range(7) == 0) ? 1 : 2;
    end else if (atop == 6'b110001) begin
      burst = ($urandom_range(3) == 0) ? 2 : 1;
    end else if ($urandom_range(19) == 0) begin
      burst = 2;
    end
    if ($urandom_range(39) == 0) burst = 0;
    push_atomic(addr, len, size, burst, 6'(60 + $urandom_range(3)), atop, $urandom_range(1),
                ($urandom_range(39) == 0));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------------------------
  task automatic wait_idle(int limit);
    int n;
    n = 0;
    while (ar_q.size() || aw_q.size() || w_q.size() || rsp_q.size() || ack_q.size() ||
           busy_exp()) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        fail("transactions did not complete");
        break;
      end
    end
    repeat (5) @(posedge clk);
  endtask

  // A line of the exclusive area, four lines apart, not one the bank model answers SLVERR.
  function automatic longint xline(int k);
    longint a;
    a = XBase + 256 * k;
    while (bad_line(a >> 6)) a += 64;
    return a;
  endfunction

  // Exclusive accesses, each step decided before the next starts, so that every answer follows
  // from the rules: pass, fail at the bank after another write, fail in the front end without
  // a reservation, least recently used replacement, replacement by the same ID, end by a failed
  // write, another size than the read's, accesses outside the rules, a whole line, then a
  // read-back.
  task automatic excl_directed();
    longint rq0;
    int     ok_writes;
    // pass
    push_rd(xline(0), 0, 3, 1, 6'd20, 1);
    wait_idle(2000);
    push_wr(xline(0), 0, 3, 1, 6'd20, 1, 6'd0, 0, 1);
    wait_idle(2000);
    // another ID writes the line: the bank drops the exclusive write
    push_rd(xline(1), 0, 3, 1, 6'd21, 1);
    wait_idle(2000);
    push_wr(xline(1), 0, 3, 1, 6'd22, 0, 6'd0, 0);
    wait_idle(2000);
    push_wr(xline(1), 0, 3, 1, 6'd21, 1, 6'd0, 0, 3);
    wait_idle(2000);
    // no reservation: the front end fails it without a request
    rq0 = req_cnt;
    push_wr(xline(2), 0, 3, 1, 6'd23, 1, 6'd0, 0, 2);
    wait_idle(2000);
    if (req_cnt != rq0) fail("a failed exclusive write sent a request");
    // eight reservations; the ninth ID replaces the least recently allocated one
    for (int k = 0; k < 8; k++) begin
      push_rd(xline(10 + k), 0, 3, 1, 6'(30 + k), 1);
      wait_idle(2000);
    end
    push_rd(xline(10), 0, 3, 1, 6'd30, 1);  // ID 30 again: its own slot, now the youngest
    wait_idle(2000);
    push_rd(xline(18), 0, 3, 1, 6'd38, 1);  // replaces ID 31
    wait_idle(2000);
    rq0 = req_cnt;
    push_wr(xline(11), 0, 3, 1, 6'd31, 1, 6'd0, 0, 2);
    push_wr(xline(10), 0, 3, 1, 6'd30, 1, 6'd0, 0, 1);
    for (int k = 2; k < 9; k++) push_wr(xline(10 + k), 0, 3, 1, 6'(30 + k), 1, 6'd0, 0, 1);
    wait_idle(4000);
    ok_writes = int'(req_cnt - rq0);
    if (ok_writes != 8) fail($sformatf("%0d exclusive write requests, expected 8", ok_writes));
    // a new exclusive read of the ID replaces its reservation; a failed write ends it
    push_rd(xline(20), 0, 3, 1, 6'd40, 1);
    wait_idle(2000);
    push_rd(xline(21), 0, 3, 1, 6'd40, 1);
    wait_idle(2000);
    push_wr(xline(20), 0, 3, 1, 6'd40, 1, 6'd0, 0, 2);
    wait_idle(2000);
    push_wr(xline(21), 0, 3, 1, 6'd40, 1, 6'd0, 0, 2);
    wait_idle(2000);
    // another size or length than the read's: no reservation matches, the write fails in the
    // front end and ends the ID's reservation
    push_rd(xline(22), 0, 3, 1, 6'd41, 1);
    wait_idle(2000);
    rq0 = req_cnt;
    push_wr(xline(22), 0, 2, 1, 6'd41, 1, 6'd0, 0, 2);
    wait_idle(2000);
    push_wr(xline(22), 0, 3, 1, 6'd41, 1, 6'd0, 0, 2);
    wait_idle(2000);
    push_rd(xline(22), 1, 2, 1, 6'd41, 1);
    wait_idle(2000);
    push_wr(xline(22), 0, 3, 1, 6'd41, 1, 6'd0, 0, 2);
    wait_idle(2000);
    if (req_cnt != rq0 + 1) fail("an exclusive write of another size than its read sent a request");
    // outside the rules (misaligned; 128 bytes): normal accesses, OKAY
    push_rd(xline(23) + 1, 0, 3, 1, 6'd42, 1);
    wait_idle(2000);
    push_wr(xline(23) + 1, 0, 3, 1, 6'd42, 1, 6'd0, 0);
    push_rd(XBase + 256 * 24, 128 / DWB - 1, BusSize, 1, 6'd43, 1);
    wait_idle(2000);
    push_wr(XBase + 256 * 24, 128 / DWB - 1, BusSize, 1, 6'd43, 1, 6'd0, 0);
    wait_idle(2000);
    // a whole line, WRAP
    push_rd(xline(26) & ~longint'(63), 64 / DWB - 1, BusSize, 2, 6'd44, 1);
    wait_idle(2000);
    push_wr(xline(26) & ~longint'(63), 64 / DWB - 1, BusSize, 2, 6'd44, 1, 6'd0, 0, 1);
    wait_idle(2000);
    // A slot whose exclusive write is on its way to the bank is not given to another ID: with
    // eight reservations, the write of ID 30 ends its own, and a new ID's read that follows
    // must replace another one (else its line could reach the bank's slot table first and
    // make the write fail). Repeated, so that the read overtakes the write at the bank model.
    for (int r = 0; r < 16; r++) begin
      int tw;
      for (int k = 0; k < 8; k++) push_rd(xline(40 + 9 * r + k), 0, 3, 1, 6'(30 + k), 1);
      wait_idle(4000);
      push_wr(xline(40 + 9 * r), 0, 3, 1, 6'd30, 1, 6'd0, 0, 1);
      tw = txns.size() - 1;
      while (txns[tw].t_last == 0) @(posedge clk);
      push_rd(xline(40 + 9 * r + 8), 0, 3, 1, 6'(45 + r), 1);
      wait_idle(4000);
    end
    for (int k = 0; k < 28; k++) push_rd(XBase + 256 * k, 256 / DWB - 1, BusSize, 1, 6'd50, 0);
    wait_idle(20000);
  endtask

  function automatic bit busy_exp();
    for (int i = 0; i < 64; i++) if (exp_r[i].size() || exp_b[i].size()) return 1;
    return 0;
  endfunction

  initial begin : watchdog
    wait (cyc >= Watchdog);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

  int n_win_ok = 0;
  int n_win_decerr = 0;
  int win_sizes[2] = '{1, Ways - 1};

  initial begin : main
    int     t;
    longint pg[$];
    cfg                  = '0;
    cfg.hash_mask[0]     = AXL_HASH_MASK0_RST;
    cfg.hash_mask[1]     = AXL_HASH_MASK1_RST;
    cfg.sp_base          = SpBase[39:0];
    cfg.sp_ways          = AXL_WAY_CNT_W'(SpWays);
    exp_sp_ways          = SpWays;
    init_done            = 1'b0;
    wvalid               = 1'b0;
    rdata_valid          = 1'b0;
    wack_valid           = 1'b0;
    req_credit           = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // AR and AW are held until init_done.
    push_rd(RBase, 0, BusSize, 1, 6'd1, 0);
    push_wr(WBase + Page * wr_page, 0, BusSize, 1, 6'd1, 0, 6'd0, 0);
    wr_page++;
    repeat (30) @(posedge clk);
    if (hs_ar_cnt != 0 || hs_aw_cnt != 0) fail("address accepted before init_done");
    init_done <= 1'b1;
    wait_idle(2000);

    // Read latency, unloaded, bank answering with the pipeline's fixed delay.
    fast_mode = 1;
    repeat (10) @(posedge clk);
    begin
      longint la_addr;
      la_addr = RBase + 64 * 5;
      while (bad_line(la_addr >> 6)) la_addr += 64;
      push_rd(la_addr, 3, BusSize, 1, 6'd2, 0);
      t = txns.size() - 1;
      wait_idle(2000);
      $display("read latency: AR handshake to first R handshake %0d cycles, first request %0d",
               txns[t].t_first - txns[t].t_hs, first_req_t);
      if (txns[t].t_first - txns[t].t_hs != LatTarget) begin
        fail($sformatf(
             "read latency %0d cycles, required %0d", txns[t].t_first - txns[t].t_hs, LatTarget));
      end
      if (txns[t].t_last - txns[t].t_first != 3) begin
        fail($sformatf("4 beats took %0d cycles", txns[t].t_last - txns[t].t_first + 1));
      end
    end

    // Throughput: 256-beat read and write at full width.
    push_rd(RBase + 8 * Page, 255, BusSize, 1, 6'd3, 0);
    t = txns.size() - 1;
    wait_idle(5000);
    $display("256-beat read: %0d cycles first to last beat", txns[t].t_last - txns[t].t_first);
    if (txns[t].t_last - txns[t].t_first > 255 + 4) fail("R below one beat per cycle");
    push_wr(WBase + Page * wr_page, 255, BusSize, 1, 6'd3, 0, 6'd0, 0);
    wr_page++;
    t = txns.size() - 1;
    wait_idle(5000);
    $display("256-beat write: %0d cycles first to last W beat", txns[t].t_last - txns[t].t_first);
    if (txns[t].t_last - txns[t].t_first > 255 + 4) fail("W below one beat per cycle");

    // Random traffic with backpressure and out-of-order bank answers.
    fast_mode  = 0;
    rready_pct = 70;
    bready_pct = 70;
    wvalid_pct = 85;
    ar_gap_pct = 20;
    for (int i = 0; i < NumRd + NumWr + NumAtom; i++) begin
      int k;
      k = $urandom_range(NumRd + NumWr + NumAtom - 1);
      if (k < NumRd) gen_rd();
      else if (k < NumRd + NumWr) gen_wr();
      else if ($urandom_range(9) == 0) gen_atomic(SpBase + Win, 256);
      else gen_atomic(ABase, 1024);
    end
    wait_idle(Watchdog);
    $display("random phase done at cycle %0d, %0d line requests, %0d R beats", cyc, req_cnt,
             r_beats_seen);

    // Window writes with W held back: the port holds their lines (sp_pend_ways_o) for as long
    // as the requester withholds the data. Three lines each, in the first page of the first
    // two way slots of the window.
    wvalid_pct = 20;
    for (int i = 0; i < 32; i++) begin
      longint a;
      a = SpBase + (i % 2) * (Cap / Ways) + 64 * $urandom_range(60) + $urandom_range(DWB - 1);
      push_wr(a, 3 * 64 / DWB - 2, BusSize, 1, 6'(i % 4), 0, 6'd0, 0);
    end
    wait_idle(Watchdog);
    wvalid_pct = 85;
    for (longint a = SpBase + Cap / Ways; a < SpBase + Cap / Ways + Page; a += 256 * DWB) begin
      push_rd(a, 255, BusSize, 1, 6'($urandom_range(15)), 0);
    end
    wait_idle(Watchdog);

    // Read back every written page (ordinary and window) through the port.
    rready_pct = 90;
    for (int p = 0; p < wr_page; p++) pg.push_back(WBase + Page * p);
    for (int p = 0; p < win_page; p++) pg.push_back(SpBase + Page * p);
    foreach (pg[i]) begin
      for (longint a = pg[i]; a < pg[i] + Page; a += 256 * DWB) begin
        push_rd(a, 255, BusSize, 1, 6'($urandom_range(15)), 0);
      end
    end
    wait_idle(Watchdog);

    // Read back the atomic area.
    for (longint a = ABase; a < ABase + 1024 * 16; a += 256 * DWB) begin
      push_rd(a, 255, BusSize, 1, 6'($urandom_range(15)), 0);
    end
    wait_idle(Watchdog);

    // Atomics in the scratchpad window (bank, set and way direct), then read back.
    for (int i = 0; i < 40; i++) gen_atomic(SpBase, 4);
    wait_idle(20000);
    push_rd(SpBase, 64 / DWB - 1, BusSize, 1, 6'd5, 0);
    wait_idle(2000);

    // A window of one way and of ways-1 ways (the partition controller changes cfg.sp_ways at
    // run time): a line of every way slot of the aperture is written, read and hit by an
    // AtomicLoad; slots at or above the window answer DECERR, the others go to their way.
    foreach (win_sizes[w]) begin
      cfg.sp_ways = AXL_WAY_CNT_W'(win_sizes[w]);
      exp_sp_ways = win_sizes[w];
      repeat (2) @(posedge clk);
      for (int j = 0; j < Ways; j++) begin
        longint a;
        a = SpBase + longint'(j) * (Cap / Ways) +
          Page * $urandom_range(int'(Cap / Ways / Page) - 1) + 64 * $urandom_range(63);
        push_wr(a, 64 / DWB - 1, BusSize, 1, 6'd6, 0, 6'd0, 0);
        wait_idle(2000);
        push_rd(a, 64 / DWB - 1, BusSize, 1, 6'd6, 0);
        wait_idle(2000);
        push_atomic(a + 8, 0, 3, 1, 6'd7, 6'b100000, 0);
        wait_idle(2000);
        push_rd(a, 64 / DWB - 1, BusSize, 1, 6'd6, 0);
        wait_idle(2000);
        if (j < win_sizes[w]) n_win_ok++;
        else n_win_decerr++;
      end
    end
    cfg.sp_ways = AXL_WAY_CNT_W'(SpWays);
    exp_sp_ways = SpWays;
    repeat (2) @(posedge clk);
    $display("window sizes 1 and %0d: %0d way slots performed, %0d answered DECERR", Ways - 1,
             n_win_ok, n_win_decerr);
    if (n_win_ok != Ways || n_win_decerr != Ways) fail("window phase did not run every slot");

    // The window shrinks under a 256-beat write and then under a 256-beat read of a page of its
    // top way slot: each burst keeps the decision of its first line (every line performed in
    // the window); the next access to the page answers DECERR.
    begin
      longint a;
      int     tw;
      a = SpBase + longint'(SpWays - 1) * (Cap / Ways);
      push_wr(a, 255, BusSize, 1, 6'd8, 0, 6'd0, 0);
      tw = txns.size() - 1;
      while (txns[tw].t_first == 0) @(posedge clk);
      repeat (4) @(posedge clk);
      cfg.sp_ways = AXL_WAY_CNT_W'(SpWays - 1);
      wait_idle(5000);
      cfg.sp_ways = AXL_WAY_CNT_W'(SpWays);
      repeat (2) @(posedge clk);
      push_rd(a, 255, BusSize, 1, 6'd8, 0);
      tw = txns.size() - 1;
      while (txns[tw].t_hs == 0) @(posedge clk);
      repeat (4) @(posedge clk);
      cfg.sp_ways = AXL_WAY_CNT_W'(SpWays - 1);
      wait_idle(5000);
      exp_sp_ways = SpWays - 1;
      push_rd(a + 64, 3, BusSize, 1, 6'd8, 0);
      push_wr(a + 128, 3, BusSize, 1, 6'd8, 0, 6'd0, 0);
      wait_idle(2000);
      cfg.sp_ways = AXL_WAY_CNT_W'(SpWays);
      exp_sp_ways = SpWays;
      repeat (2) @(posedge clk);
    end

    excl_directed();

    // With no scratchpad way open the whole aperture answers DECERR.
    cfg.sp_ways = '0;
    exp_sp_ways = 0;
    repeat (2) @(posedge clk);
    push_rd(SpBase + 64, 3, BusSize, 1, 6'd4, 0);
    push_wr(SpBase + 128, 3, BusSize, 1, 6'd4, 0, 6'd0, 0);
    wait_idle(2000);

    $display("%0d transactions, %0d line requests, %0d R beats, %0d errors", txns.size(), req_cnt,
             r_beats_seen, errors);
    $display("atomics: %0d legal, %0d illegal, %0d DECERR; %0d requests checked, %0d R values",
             n_atom_legal, n_atom_illegal, n_atom_decerr, n_atom_req, n_atom_rdata);
    $display("exclusives: %0d R beats and %0d B with EXOKAY", n_r_exokay, n_b_exokay);
    // The stimulus must have happened: every kind of atomic outcome and the exclusive passes.
    if (n_atom_req < 150 || n_atom_illegal < 10 || n_atom_decerr < 5 || n_atom_rdata < 100) begin
      fail("too few atomics of some outcome");
    end
    if (exp_atom_q.size() != 0) fail($sformatf("%0d atomic requests missing", exp_atom_q.size()));
    if (n_b_exokay != 26)
      fail($sformatf("%0d exclusive writes with EXOKAY, expected 26", n_b_exokay));
    if (n_r_exokay < 20) fail("too few exclusive read beats with EXOKAY");
    $display("scratchpad items held: %0d cycles by reads, %0d by writes", n_sp_rd_cyc, n_sp_wr_cyc);
    if (n_sp_rd_cyc < 100 || n_sp_wr_cyc < 1000) fail("too few cycles with scratchpad items held");
    if (sp_rd_q.size() != 0 || sp_rd_left != 0 || sp_wr_held != 0)
      fail("scratchpad items still held at the end");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
