// -----------------------------------------------------------------------------------------------
// axl_pf_model -- transaction-level reference model of the stream prefetcher (unit testbench).
// Function : the stream prefetcher of the specification (Stream prefetcher chapter): the
//            event queues (one per bank, two entries, one event taken a cycle round-robin, an
//            event dropped only when its queue is full), the recent-miss filter (twice the
//            streams, at least 8, entries folded to 16 bits), window match (lowest index),
//            stream follow into the next region, depth raise on HIT_INFL from the pool or from
//            the least recently hit other stream, allocation into the lowest invalid entry or
//            over the least recently hit stream with d = min(D0, pool) or one line taken from
//            the least recently hit stream, the line budget, and the issue rule (next <= last +
//            d, in the stop region of last: 4 KiB << boundary, or 2 MiB for a stream whose
//            latest demand carried hint 3). issue_all() lists every request the streams issue
//            until none wants to or each is stopped at a bank that takes no more; the bank comes
//            from the address map's XOR hash, written here from its definition. Counters record
//            which rules were exercised.
// Latency  : intake_step() is one clock edge of the event queues; event_in() and issue_all()
//            are untimed; the testbench compares after the unit settles.
// Handshake: none (called by the testbench).
// -----------------------------------------------------------------------------------------------
class axl_pf_model;
  localparam int MaxStreams = 16;  // AXL_MAX_STREAMS of the specification
  localparam int MaxDepth = 32;  // AXL_PF_MAX_DEPTH of the specification
  localparam int FilterMin = 8;  // recent-miss filter entries, at least
  localparam int FoldW = 16;  // bits of a filter entry
  localparam int PageW = 6;  // 4 KiB of 64-byte lines
  localparam int RegionW = 15;  // 2 MiB of 64-byte lines: the largest stop boundary
  localparam int EvqDepth = 2;  // event queue entries per bank
  localparam int MaxBanks = 4;

  // Event kinds and hints (encodings of the package, repeated here as plain numbers)
  localparam int EvtMiss = 0;
  localparam int EvtHitPf = 1;
  localparam int EvtHitInfl = 2;
  localparam int HintNopf = 1;
  localparam int HintStream = 2;
  localparam int HintCross = 3;

  typedef struct {
    int     kind;
    longint la;
    int     part;
    int     hint;
  } evt_t;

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
  int unsigned num_banks;
  int unsigned filter_len;
  int unsigned boundary;  // PF_BOUNDARY field: stop regions of 4 KiB << boundary
  bit [31:0]   hash_mask[2];

  // Event queues
  evt_t        evq[MaxBanks][$];
  int          rr_last;  // bank taken last (-1 after reset: bank 0 first)
  longint      n_drop;  // events dropped since the last reset

  // Stream table
  bit          valid[MaxStreams];
  bit          may_cross[MaxStreams];  // latest demand of the stream carried hint 3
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
  int unsigned n_cross_stop;  // a hint 3 stream stopped at a 2 MiB boundary
  int unsigned n_cross_pass;  // a hint 3 stream issued past its stop boundary
  int unsigned n_evq_full;  // events dropped because their queue was full
  int unsigned n_evq_wait;  // events that waited behind another in the queues
  int unsigned n_issued;
  int unsigned n_model_errors;

  function new(int unsigned streams, int unsigned line_budget, int unsigned banks);
    num_streams = streams;
    budget = line_budget;
    d0 = line_budget / streams;
    bank_bits = (banks == 4) ? 2 : ((banks == 2) ? 1 : 0);
    num_banks = banks;
    filter_len = (2 * streams > FilterMin) ? 2 * streams : FilterMin;
    boundary = 0;
    hash_mask[0] = 32'h8421_0842;
    hash_mask[1] = 32'h1084_2108;
    reset();
  endfunction

  function void reset();
    for (int s = 0; s < MaxStreams; s++) begin
      valid[s] = 1'b0;
      depth[s] = 0;
      last[s] = 0;
      next[s] = 0;
      part[s] = 0;
      stamp[s] = 0;
      life[s] = -1;
      may_cross[s] = 1'b0;
    end
    for (int b = 0; b < MaxBanks; b++) evq[b].delete();
    rr_last = -1;
    n_drop = 0;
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

  // Stop region of a line for a stream (cross: may cross the stop boundary, not 2 MiB)
  function longint region_of(longint la, bit cr);
    return cr ? (la >> RegionW) : (la >> (PageW + int'(boundary)));
  endfunction

  // Filter entry of a line: the XOR of its 16-bit pieces (bits 15:0, 31:16 and 33:32)
  static function bit [FoldW-1:0] fold(longint la);
    bit [33:0] l;
    l = 34'(la);
    return l[15:0] ^ l[31:16] ^ FoldW'(l[33:32]);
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

  // Line la is in the filter: an entry holds the fold of la + 1 (entries store line plus one)
  function bit in_filter(longint la);
    foreach (filter[i]) if (fold(filter[i] + 1) == fold(la + 1)) return 1'b1;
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

  function void allocate(longint la, int pt, bit cr);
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
    last[e] = la;
    may_cross[e] = cr;
    next[e] = la + 1;
    part[e] = pt;
    depth[e] = d;
    touch(e);
  endfunction

  // One event taken by the unit
  // One clock edge of the event queues: the head of one non-empty queue is taken (round-robin,
  // the bank after the one taken last first) and applied; then each event of the cycle enters
  // its bank's queue, or is dropped when the queue was full before the take.
  function int intake_step(bit valid[MaxBanks], evt_t ev[MaxBanks]);
    bit   full[MaxBanks];
    int   b;
    evt_t e;
    int   ndrop;
    ndrop = 0;
    for (int i = 0; i < MaxBanks; i++) full[i] = (evq[i].size() >= EvqDepth);
    for (int i = 1; i <= int'(num_banks); i++) begin
      b = (rr_last + i + int'(num_banks)) % int'(num_banks);
      if (evq[b].size() > 0) begin
        e = evq[b].pop_front();
        rr_last = b;
        event_in(e.kind, e.la, e.part, e.hint);
        break;
      end
    end
    for (int i = 0; i < int'(num_banks); i++) begin
      if (!valid[i]) continue;
      if (full[i]) begin
        ndrop++;
        n_evq_full++;
      end else begin
        if (evq[i].size() > 0) n_evq_wait++;
        evq[i].push_back(ev[i]);
      end
    end
    n_drop += longint'(ndrop);
    return ndrop;
  endfunction

  function bit evq_empty();
    for (int i = 0; i < MaxBanks; i++) if (evq[i].size() > 0) return 1'b0;
    return 1'b1;
  endfunction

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
      if (region_of(la, hint == HintCross) != region_of(last[s], hint == HintCross)) n_follow++;
      last[s] = la;
      may_cross[s] = (hint == HintCross);
      if (next[s] < la + 1) next[s] = la + 1;
      touch(s);
      if (kind == EvtHitInfl) raise(s);
    end else if (kind == EvtMiss && (in_filter(la - 1) || hint == HintStream)) begin
      if (in_filter(la - 1)) n_alloc_filter++;
      else n_alloc_hint++;
      allocate(la, pt, hint == HintCross);
    end
    if (kind == EvtMiss) begin
      filter.push_back(la);
      if (filter.size() > int'(filter_len)) void'(filter.pop_front());
    end
    if (sum_depth() > int'(budget)) begin
      n_model_errors++;
      $display("MODEL ERROR: depth sum %0d above the budget %0d", sum_depth(), budget);
    end
  endfunction

  // Highest line stream s may have issued now: last + d, not past the end of its stop region
  function longint bound(int s);
    longint b;
    int     w;
    b = last[s] + longint'(depth[s]);
    w = may_cross[s] ? RegionW : PageW + int'(boundary);
    if (region_of(b, may_cross[s]) != region_of(last[s], may_cross[s])) begin
      b = ((region_of(last[s], may_cross[s]) + 1) << w) - 1;
    end
    return b;
  endfunction

  function bit wants(int s);
    return valid[s] && (next[s] <= last[s] + longint'(depth[s])) &&
      (region_of(next[s], may_cross[s]) == region_of(last[s], may_cross[s]));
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
        if (may_cross[s] && region_of(next[s], 1'b0) != region_of(last[s], 1'b0)) n_cross_pass++;
        cap[b]--;
        next[s]++;
        n_issued++;
      end
      if (valid[s] && next[s] <= last[s] + longint'(depth[s]) && region_of(
          next[s], may_cross[s]
        ) != region_of(
          last[s], may_cross[s]
        )) begin
        if (may_cross[s]) n_cross_stop++;
        else n_page_stop++;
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
    $display("%s model: hint 3 past the boundary %0d, stopped at 2 MiB %0d; %s %0d, %s %0d", tag,
             n_cross_pass, n_cross_stop, "events queued behind others", n_evq_wait,
             "dropped at a full queue", n_evq_full);
  endfunction
endclass
