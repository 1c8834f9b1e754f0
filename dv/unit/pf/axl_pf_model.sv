// -----------------------------------------------------------------------------------------------
// axl_pf_model -- transaction-level reference model of the stream prefetcher (unit testbench).
// Function : the stream table of the specification (Stream prefetcher chapter): recent-miss
//            filter of 8 lines, window match (lowest index), stream follow into the next page,
//            depth raise on HIT_INFL from the pool or from the least recently hit other stream,
//            allocation into the lowest invalid entry or over the least recently hit stream with
//            d = min(D0, pool) or one line taken from the least recently hit stream, the line
//            budget, and the issue rule (next <= last + d, same 4 KiB page). issue_all() lists
//            every request the streams issue until none wants to or each is stopped at a bank
//            that takes no more; the bank comes from the address map's XOR hash, written here
//            from its definition. Counters record which rules were exercised.
// Latency  : untimed: one call per event taken; the testbench compares after the unit settles.
// Handshake: none (called by the testbench).
// -----------------------------------------------------------------------------------------------
class axl_pf_model;
  localparam int MaxStreams = 16;  // AXL_MAX_STREAMS of the specification
  localparam int MaxDepth = 32;  // AXL_PF_MAX_DEPTH of the specification
  localparam int FilterLen = 8;  // recent-miss filter entries
  localparam int LinesPerPage = 64;  // 4 KiB of 64-byte lines

  // Event kinds and hints (encodings of the package, repeated here as plain numbers)
  localparam int EvtMiss = 0;
  localparam int EvtHitPf = 1;
  localparam int EvtHitInfl = 2;
  localparam int HintNopf = 1;
  localparam int HintStream = 2;

  typedef struct {
    longint la;
    int     part;
    int     bank;
  } req_t;

  // Configuration
  int unsigned num_streams;
  int unsigned budget;
  int unsigned d0;
  int unsigned bank_bits;
  bit [31:0]   hash_mask[2];

  // Stream table
  bit          valid[MaxStreams];
  longint      page[MaxStreams];
  longint      last[MaxStreams];
  longint      next[MaxStreams];
  int          depth[MaxStreams];
  int          part[MaxStreams];
  longint      stamp[MaxStreams];  // recency: larger is more recently hit
  longint      stamp_now;
  longint      filter[$];
  req_t        issued[$];  // requests of issue_all(), taken by the testbench
  int          life[MaxStreams];  // allocation number of the stream in each entry
  int          n_lives;

  // Rule counters (coverage of the model's branches)
  int unsigned n_events;
  int unsigned n_ignored_nopf;
  int unsigned n_window;
  int unsigned n_follow;
  int unsigned n_alloc_filter;
  int unsigned n_alloc_hint;
  int unsigned n_alloc_invalid;
  int unsigned n_alloc_replace;
  int unsigned n_alloc_steal;
  int unsigned n_raise_pool;
  int unsigned n_raise_steal;
  int unsigned n_raise_none;
  int unsigned n_raise_max;
  int unsigned n_page_stop;
  int unsigned n_issued;
  int unsigned n_model_errors;

  function new(int unsigned streams, int unsigned line_budget, int unsigned banks);
    num_streams = streams;
    budget = line_budget;
    d0 = line_budget / streams;
    bank_bits = (banks == 4) ? 2 : ((banks == 2) ? 1 : 0);
    hash_mask[0] = 32'h8421_0842;
    hash_mask[1] = 32'h1084_2108;
    reset();
  endfunction

  function void reset();
    for (int s = 0; s < MaxStreams; s++) begin
      valid[s] = 1'b0;
      depth[s] = 0;
      page[s] = 0;
      last[s] = 0;
      next[s] = 0;
      part[s] = 0;
      stamp[s] = 0;
      life[s] = -1;
    end
    n_lives = 0;
    issued.delete();
    stamp_now = 0;
    filter.delete();
  endfunction

  // Address map: bank = LA[b-1:0] ^ h, h[i] = parity(HASH_MASK[i] & LA[33:b])
  function int bank_of(longint la);
    bit [33:0] l;
    bit [31:0] above;
    int        bk;
    l = 34'(la);
    above = 32'(l >> bank_bits);
    bk = 0;
    for (int i = 0; i < int'(bank_bits); i++) begin
      bk |= int'(l[i] ^ (^(hash_mask[i] & above))) << i;
    end
    return bk;
  endfunction

  static function longint page_of(longint la);
    return la >> 6;
  endfunction

  function int sum_depth();
    int n;
    n = 0;
    for (int s = 0; s < int'(num_streams); s++) if (valid[s]) n += depth[s];
    return n;
  endfunction

  function int pool();
    return int'(budget) - sum_depth();
  endfunction

  function void touch(int s);
    stamp_now++;
    stamp[s] = stamp_now;
  endfunction

  // Least recently hit valid stream other than excl; with gt1, only streams with depth > 1
  function int lru(int excl, bit gt1);
    int     best;
    longint best_stamp;
    best = -1;
    best_stamp = 0;
    for (int s = 0; s < int'(num_streams); s++) begin
      if (!valid[s] || s == excl) continue;
      if (gt1 && depth[s] <= 1) continue;
      if (best < 0 || stamp[s] < best_stamp) begin
        best = s;
        best_stamp = stamp[s];
      end
    end
    return best;
  endfunction

  function bit in_window(int s, longint la);
    return valid[s] && (last[s] < la) && (la <= last[s] + longint'(depth[s]) + 1);
  endfunction

  function bit in_filter(longint la);
    foreach (filter[i]) if (filter[i] == la) return 1'b1;
    return 1'b0;
  endfunction

  function void raise(int s);
    int v;
    if (depth[s] >= MaxDepth) begin
      n_raise_max++;
      return;
    end
    if (pool() > 0) begin
      depth[s]++;
      n_raise_pool++;
      return;
    end
    v = lru(s, 1'b1);
    if (v < 0) begin
      n_raise_none++;
      return;
    end
    depth[v]--;
    depth[s]++;
    n_raise_steal++;
  endfunction

  function void allocate(longint la, int pt);
    int e;
    int d;
    int v;
    e = -1;
    for (int s = 0; s < int'(num_streams); s++) begin
      if (!valid[s]) begin
        e = s;
        break;
      end
    end
    if (e >= 0) begin
      n_alloc_invalid++;
    end else begin
      e = lru(-1, 1'b0);
      valid[e] = 1'b0;  // its depth returns to the pool
      depth[e] = 0;
      n_alloc_replace++;
    end
    d = (int'(d0) < pool()) ? int'(d0) : pool();
    if (d == 0) begin
      v = lru(e, 1'b1);
      if (v < 0) begin
        n_model_errors++;
        $display("MODEL ERROR: allocation with an empty pool and no stream of depth > 1");
      end else begin
        depth[v]--;
      end
      d = 1;
      n_alloc_steal++;
    end
    valid[e] = 1'b1;
    life[e] = n_lives;
    n_lives++;
    page[e] = page_of(la);
    last[e] = la;
    next[e] = la + 1;
    part[e] = pt;
    depth[e] = d;
    touch(e);
  endfunction

  // One event taken by the unit
  function void event_in(int kind, longint la, int pt, int hint);
    int s;
    n_events++;
    if (hint == HintNopf) begin
      n_ignored_nopf++;
      return;
    end
    s = -1;
    for (int i = 0; i < int'(num_streams); i++) begin
      if (in_window(i, la)) begin
        s = i;
        break;
      end
    end
    if (s >= 0) begin
      n_window++;
      last[s] = la;
      if (page_of(la) != page[s]) begin
        page[s] = page_of(la);
        n_follow++;
      end
      if (next[s] < la + 1) next[s] = la + 1;
      touch(s);
      if (kind == EvtHitInfl) raise(s);
    end else if (kind == EvtMiss && (in_filter(la - 1) || hint == HintStream)) begin
      if (in_filter(la - 1)) n_alloc_filter++;
      else n_alloc_hint++;
      allocate(la, pt);
    end
    if (kind == EvtMiss) begin
      filter.push_back(la);
      if (filter.size() > FilterLen) void'(filter.pop_front());
    end
    if (sum_depth() > int'(budget)) begin
      n_model_errors++;
      $display("MODEL ERROR: depth sum %0d above the budget %0d", sum_depth(), budget);
    end
  endfunction

  // Highest line stream s may have issued now: last + d, not past the end of its page
  function longint bound(int s);
    longint b;
    b = last[s] + longint'(depth[s]);
    if (page_of(b) != page[s]) b = (page[s] << 6) + LinesPerPage - 1;
    return b;
  endfunction

  function bit wants(int s);
    return valid[s] && (next[s] <= last[s] + longint'(depth[s])) && (page_of(next[s]) == page[s]);
  endfunction

  // Every request the streams issue from now until none wants to issue, appended to issued.
  // cap[b] is the number of requests bank b still takes (a large number for a bank that
  // drains, 0 for a paused bank, the free queue entries for a bank that is not ready). A
  // stream stops at its first line whose bank takes no more. With enable low nothing is
  // issued. ambiguous is set when two streams both reach a bank of limited, non-zero room: the
  // unit's round-robin order then decides which lines go, and the result is no prediction.
  function void issue_all(bit enable, inout int cap[4], output bit ambiguous);
    int   b;
    req_t r;
    int   first_at[4];
    bit   limited[4];
    ambiguous = 1'b0;
    for (int i = 0; i < 4; i++) begin
      first_at[i] = -1;
      limited[i] = (cap[i] > 0) && (cap[i] < 1000);
    end
    if (!enable) return;
    for (int s = 0; s < int'(num_streams); s++) begin
      while (wants(
        s
      )) begin
        b = bank_of(next[s]);
        if (limited[b]) begin
          if (first_at[b] >= 0 && first_at[b] != s) ambiguous = 1'b1;
          first_at[b] = s;
        end
        if (cap[b] <= 0) break;
        r.la = next[s];
        r.part = part[s];
        r.bank = b;
        issued.push_back(r);
        cap[b]--;
        next[s]++;
        n_issued++;
      end
      if (valid[s] && next[s] <= last[s] + longint'(depth[s]) && page_of(next[s]) != page[s]) begin
        n_page_stop++;
      end
    end
  endfunction

  function void report(string tag);
    $display("%s model: events %0d (nopf %0d) window %0d follow %0d alloc filter %0d hint %0d",
             tag, n_events, n_ignored_nopf, n_window, n_follow, n_alloc_filter, n_alloc_hint);
    $display("%s model: alloc invalid %0d replace %0d steal %0d; raise pool %0d steal %0d %s%0d",
             tag, n_alloc_invalid, n_alloc_replace, n_alloc_steal, n_raise_pool, n_raise_steal,
             "none ", n_raise_none);
    $display("%s model: raise at max %0d, page stops %0d, requests issued %0d", tag, n_raise_max,
             n_page_stop, n_issued);
  endfunction
endclass
