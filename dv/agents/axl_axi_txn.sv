// -----------------------------------------------------------------------------------------------
// axl_axi_txn -- one AXI4 transaction of a requester port (read, write or atomic).
// Function : header fields (randomizable), per-beat payload and responses, and the cycle
//            stamps the monitor fills in. data/strb hold the bus word of each beat in its byte
//            lanes (low DW bits used); lane_dw names the bus width they were laid out for.
// Timing   : t_issue: queued with send(); t_addr: AR/AW handshake; t_first: first R beat (read)
//            or last W beat (write); t_done: last R beat (read) or B (write; atomics with a
//            return value: the later of B and the last R beat).
// Handshakes: none (data object).
// -----------------------------------------------------------------------------------------------
class axl_axi_txn;
  typedef enum {
    AXL_RD,
    AXL_WR
  } kind_e;

  rand kind_e    kind;
  rand bit [5:0] id;
  rand bit [39:0] addr;
  rand bit [7:0] len;
  rand bit [2:0] size;
  rand bit [1:0] burst;
  rand bit       lock;
  rand bit [3:0] cache;
  rand bit [2:0] prot;
  rand bit [3:0] qos;
  rand bit [4:0] user;
  rand bit [5:0] atop;

  bit [127:0] data[$];   // one element per beat, low DW bits used (write data or read data)
  bit [15:0]  strb[$];   // write strobes per beat
  bit [1:0]   resp[$];   // read: per beat RRESP; write: resp[0] = BRESP
  bit [1:0]   atomic_rdata_resp;  // atomic with a return value: worst RRESP of its R beats
  bit [127:0] atomic_rdata[$];    // atomic with a return value: R data per beat
  int         port;      // requester port index
  int         lane_dw;   // bus width of the data/strb lane layout (0: the agent's width)
  longint     t_issue;
  longint     t_addr;
  longint     t_first;
  longint     t_done;
  bit         closed;    // set by the monitor when completed or dropped by a reset

  // Knob for randomize(): largest AxSIZE (log2 of the bus bytes). Payloads are not randomized:
  // size and fill data/strb after randomize() (axl_axi_seq_lib::fill_payload).
  int unsigned max_size = 4;

  constraint c_legal {
    burst inside {AXL_DV_INCR, AXL_DV_WRAP};
    32'(size) <= max_size;
    atop == 6'd0;
    lock == 1'b0;
    cache inside {4'b0000, 4'b0001, 4'b0010, 4'b0011, 4'b0110, 4'b0111,
                  4'b1010, 4'b1011, 4'b1110, 4'b1111};
    (burst == AXL_DV_WRAP) -> (len inside {8'd1, 8'd3, 8'd7, 8'd15});
    (burst == AXL_DV_WRAP) -> ((addr & ((40'd1 << size) - 40'd1)) == 40'd0);
    (burst == AXL_DV_INCR) -> (len <= 8'd63);
    (burst == AXL_DV_INCR) ->
    ((({28'd0, addr[11:0]} & ~((40'd1 << size) - 40'd1)) + ((40'(len) + 40'd1) << size))
       <= 40'd4096);
  }

  function new();
    kind    = AXL_RD;
    burst   = AXL_DV_INCR;
    cache   = 4'b1111;
    port    = 0;
    lane_dw = 0;
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  // AWATOP non-zero (AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare)
  function bit is_atomic();
    return (kind == AXL_WR) && (atop != 6'd0);
  endfunction

  // R beats a transaction expects: reads len+1; AtomicLoad and AtomicSwap as many as written;
  // AtomicCompare half the outbound data (one beat when the outbound data fits one beat).
  function int unsigned r_beats();
    if (kind == AXL_RD) return int'(len) + 1;
    if (atop[5:4] == 2'b10) return int'(len) + 1;
    if (atop == 6'b110000) return int'(len) + 1;
    if (atop == 6'b110001) return (len == 8'd0) ? 1 : (int'(len) + 1) / 2;
    return 0;
  endfunction

  // Move the data and strobes of every beat from the lane layout of a lane_dw-bit bus to that
  // of a dw-bit bus (a beat's bytes keep their addresses). Sizes above the narrower bus cannot
  // be moved and are left as they are.
  function void relayout(int dw);
    bit [39:0]  ba;
    bit [39:0]  a;
    bit [127:0] nd;
    bit [15:0]  ns;
    int         src_nb;
    int         dst_nb;
    if ((lane_dw == 0) || (lane_dw == dw)) begin
      lane_dw = dw;
      return;
    end
    src_nb = lane_dw / 8;
    dst_nb = dw / 8;
    if ((1 << size) > src_nb || (1 << size) > dst_nb) return;
    for (int b = 0; b < data.size(); b++) begin
      ba = axl_dv_beat_addr(addr, len, size, burst, b);
      ba = ba & ~((40'd1 << size) - 40'd1);
      nd = '0;
      ns = '0;
      for (int k = 0; k < (1 << size); k++) begin
        a = ba + 40'(k);
        nd[8 * int'(a % 40'(dst_nb)) +: 8] = data[b][8 * int'(a % 40'(src_nb)) +: 8];
        if (b < strb.size()) ns[int'(a%40'(dst_nb))] = strb[b][int'(a%40'(src_nb))];
      end
      data[b] = nd;
      if (b < strb.size()) strb[b] = ns;
    end
    lane_dw = dw;
  endfunction

  function string sprint();
    string s;
    s = $sformatf("%s p%0d id=%0d addr=%010h len=%0d size=%0d burst=%0d lock=%0d cache=%h",
                  (kind == AXL_RD) ? "RD" : "WR", port, id, addr, len, size, burst, lock, cache);
    s = {s, $sformatf(" prot=%0d qos=%0d user=%h atop=%h", prot, qos, user, atop)};
    s = {s, $sformatf(" t=%0d/%0d/%0d/%0d", t_issue, t_addr, t_first, t_done)};
    foreach (resp[i]) s = {s, $sformatf(" r%0d=%0d", i, resp[i])};
    return s;
  endfunction

  function axl_axi_txn copy();
    axl_axi_txn c;
    c = new();
    c.kind = kind;
    c.id = id;
    c.addr = addr;
    c.len = len;
    c.size = size;
    c.burst = burst;
    c.lock = lock;
    c.cache = cache;
    c.prot = prot;
    c.qos = qos;
    c.user = user;
    c.atop = atop;
    c.data = data;
    c.strb = strb;
    c.resp = resp;
    c.atomic_rdata_resp = atomic_rdata_resp;
    c.atomic_rdata = atomic_rdata;
    c.port = port;
    c.lane_dw = lane_dw;
    c.t_issue = t_issue;
    c.t_addr = t_addr;
    c.t_first = t_first;
    c.t_done = t_done;
    c.max_size = max_size;
    return c;
  endfunction
endclass
