// -----------------------------------------------------------------------------------------------
// axl_lpf_win_model -- cycle model of the list prefetcher's match window, written from the List
// prefetcher chapter (Replay: list reader ring, match window, replay end, prefetch issue; Match
// window module), independent of the RTL.
// Function : state after each clock edge: ring of 16 entries in two halves (list line n in half
//            n mod 2, each half line of four entries loaded on its own), head h, prefetch
//            pointer q, next list line to request, end index E once a marker is loaded, and the
//            counter pulses of the cycle before. eval() gives the outputs of a cycle from the
//            state and the inputs of that cycle; step() applies the edge. A half is free when
//            the head has passed every entry of its line and both of its half lines have
//            arrived (a half with a fill outstanding is never requested again).
// Latency  : counters one edge after their events; a fill is in the window from the cycle
//            after it arrives; a head move is seen by the prefetch pointer in the next cycle.
// Handshake: line request and prefetch handshakes are given to step() as the design made them.
// -----------------------------------------------------------------------------------------------
class axl_lpf_win_model #(
  parameter int NE = 4
);
  localparam int WIN = 8;
  localparam int RING = 16;

  // state
  bit [33:0] la[RING];
  bit        v[RING];
  bit        busy[2];       // the half holds (or waits for) list line hl
  int        hl[2];
  bit        lh_loaded[2][2];
  int        head;
  int        q;
  int        next_line;
  int        e_known;       // first V = 0 among loaded entries since the start, -1 none
  int        c_match;       // counter pulses of the cycle before
  int        c_nomatch;
  int        c_skip;

  // outputs of the current cycle (eval)
  bit        o_match[NE];
  int        o_match_idx[NE];
  bit        o_pf_valid;
  bit [33:0] o_pf_la;
  int        o_pf_idx;
  bit        o_line_ok;     // a line request is allowed (line next_line)
  int        n_match;
  int        n_nomatch;
  int        n_skip;
  int        h_new;

  // statistics
  int unsigned s_match;
  int unsigned s_nomatch;
  int unsigned s_skip;
  int unsigned s_multi;     // cycles with two or more matches
  int unsigned s_pf;
  int unsigned s_end;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (busy[k]) begin
      busy[k] = 1'b0;
      hl[k] = 0;
      lh_loaded[k][0] = 1'b0;
      lh_loaded[k][1] = 1'b0;
    end
    head = 0;
    q = 0;
    next_line = 0;
    e_known = -1;
    c_match = 0;
    c_nomatch = 0;
    c_skip = 0;
  endfunction

  function bit loaded(int i);
    int n;
    int k;
    n = i / 8;
    k = n % 2;
    return busy[k] && hl[k] == n && lh_loaded[k][(i%8)/4];
  endfunction

  function int end_idx(int len);
    if (e_known >= 0 && e_known < 8 * len) return e_known;
    return 8 * len;
  endfunction

  function bit ended(int len);
    return head >= end_idx(len);
  endfunction

  function bit half_free(int k);
    if (!busy[k]) return 1'b1;
    return head >= 8 * (hl[k] + 1) && lh_loaded[k][0] && lh_loaded[k][1];
  endfunction

  function bit in_window(int i, int len);
    return i >= head && i < head + WIN && i < end_idx(len) && loaded(i);
  endfunction

  // Outputs of a cycle
  function void eval(bit run, int len, int depth, bit ev_valid[NE], bit [33:0] ev_la[NE]);
    int e;
    int hi;
    bit is_m[int];
    e = end_idx(len);
    n_match = 0;
    n_nomatch = 0;
    n_skip = 0;
    hi = -1;
    for (int x = 0; x < NE; x++) begin
      o_match[x] = 1'b0;
      o_match_idx[x] = -1;
      if (!run || !ev_valid[x]) continue;
      for (int i = head; i < head + WIN; i++) begin
        if (in_window(i, len) && la[i%RING] == ev_la[x]) begin
          o_match[x] = 1'b1;
          o_match_idx[x] = i;
          break;
        end
      end
      if (o_match[x]) begin
        n_match++;
        is_m[o_match_idx[x]] = 1'b1;
        if (o_match_idx[x] > hi) hi = o_match_idx[x];
      end else begin
        n_nomatch++;
      end
    end
    h_new = (hi >= 0) ? hi + 1 : head;
    for (int i = head; i < h_new - 1; i++) if (!is_m.exists(i)) n_skip++;
    o_pf_idx = (q < head) ? head : q;
    o_pf_valid = run && o_pf_idx < head + depth && o_pf_idx < e && loaded(o_pf_idx);
    o_pf_la = la[o_pf_idx%RING];
    o_line_ok = run && half_free(next_line % 2) && next_line < len && e_known < 0;
  endfunction

  // The clock edge: start, or the cycle's matches, handshakes and fill
  function void step(bit start, int start_pos, bit run, int len, bit line_take, bit pf_take,
                     bit fill_valid, bit fill_ring_half, bit fill_line_half, bit [255:0] fill_data);
    int k;
    int j;
    int idx;
    if (start) begin
      reset();
      head = start_pos;
      q = start_pos;
      next_line = start_pos / 8;
      return;
    end
    c_match = n_match;
    c_nomatch = n_nomatch;
    c_skip = n_skip;
    s_match += n_match;
    s_nomatch += n_nomatch;
    s_skip += n_skip;
    if (n_match > 1) s_multi++;
    if (pf_take) s_pf++;
    // prefetch pointer: the entry shown was taken
    q = o_pf_idx + (pf_take ? 1 : 0);
    // free halves (head of this cycle), then the line request taken
    for (int h = 0; h < 2; h++) if (busy[h] && half_free(h)) busy[h] = 1'b0;
    if (line_take) begin
      k = next_line % 2;
      busy[k] = 1'b1;
      hl[k] = next_line;
      lh_loaded[k][0] = 1'b0;
      lh_loaded[k][1] = 1'b0;
      next_line++;
    end
    // fill of a requested half line
    if (fill_valid) begin
      k = fill_ring_half;
      j = fill_line_half;
      if (busy[k] && !lh_loaded[k][j]) begin
        lh_loaded[k][j] = 1'b1;
        for (int x = 0; x < 4; x++) begin
          idx = 8 * hl[k] + 4 * j + x;
          la[idx%RING] = fill_data[64*x+:34];
          v[idx%RING] = fill_data[64*x+63];
          if (!fill_data[64*x+63] && (e_known < 0 || idx < e_known)) e_known = idx;
        end
      end
    end
    head = h_new;
  endfunction
endclass
