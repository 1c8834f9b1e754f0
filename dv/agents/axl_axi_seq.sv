// -----------------------------------------------------------------------------------------------
// axl_axi_seq_lib -- builders of directed and constrained-random AXI4 transactions.
// Function : make_read / make_write / make_atomic build directed transactions; rand_txn builds
//            a legal random one inside an address range: INCR (up to max_len+1 beats, never
//            across 4 KiB) or WRAP (2, 4, 8 or 16 beats, size-aligned start), every size up to
//            the bus width, narrow and unaligned starts, random IDs, QoS, AxCACHE (legal
//            encodings), AxPROT and AxUSER, strobe holes, optional exclusives. Payloads are
//            filled with $urandom, never by randomize(). get_bytes lists the bytes a
//            transaction carried with their addresses.
// Timing   : none (functions).
// Handshakes: none.
// Write data layout: data[b] is the bus word of beat b with its bytes in their byte lanes for a
//            dw-bit bus (lane_dw records dw; the agent moves them to its own width if needed).
//            The payload bytes of make_write are taken in beat order, lanes ascending.
// -----------------------------------------------------------------------------------------------
class axl_axi_seq_lib;
  static function bit roll(int pct);
    if (pct <= 0) return 1'b0;
    if (pct >= 100) return 1'b1;
    return ($urandom_range(99) < pct);
  endfunction

  static function bit [2:0] log2_bytes(int dw);
    case (dw)
      8: return 3'd0;
      16: return 3'd1;
      32: return 3'd2;
      64: return 3'd3;
      default: return 3'd4;
    endcase
  endfunction

  static function bit [127:0] rand_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  static function axl_axi_txn make_header(int port, bit [5:0] id, bit [39:0] addr, bit [7:0] len,
                                          bit [2:0] size, bit [1:0] burst);
    axl_axi_txn t;
    t = new();
    t.port = port;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.lock = 1'b0;
    t.cache = 4'b1111;
    t.prot = 3'd0;
    t.qos = 4'd0;
    t.user = 5'd0;
    t.atop = 6'd0;
    return t;
  endfunction

  static function axl_axi_txn make_read(int port, bit [5:0] id, bit [39:0] addr, bit [7:0] len,
                                        bit [2:0] size, bit [1:0] burst);
    axl_axi_txn t;
    t = make_header(port, id, addr, len, size, burst);
    t.kind = axl_axi_txn::AXL_RD;
    return t;
  endfunction

  // Bytes a burst carries on a dw-bit bus (sum of the lanes of its beats).
  static function int unsigned payload_bytes(bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                                             bit [1:0] burst, int dw = 128);
    int unsigned n;
    n = 0;
    for (int b = 0; b <= int'(len); b++)
    n += $countones(axl_dv_lanes(axl_dv_beat_addr(addr, len, size, burst, b), size, dw));
    return n;
  endfunction

  // Write of the given bytes (beat order, lanes ascending); missing bytes are random. Every
  // lane of every beat is enabled; bytes outside the lanes are random and not enabled.
  static function axl_axi_txn make_write(int port, bit [5:0] id, bit [39:0] addr, bit [7:0] len,
                                         bit [2:0] size, bit [1:0] burst, bit [7:0] bytes[$],
                                         int dw = 128);
    axl_axi_txn t;
    bit [15:0]  lanes;
    bit [127:0] d;
    int         k;
    t = make_header(port, id, addr, len, size, burst);
    t.kind = axl_axi_txn::AXL_WR;
    t.lane_dw = dw;
    k = 0;
    for (int b = 0; b <= int'(len); b++) begin
      lanes = axl_dv_lanes(axl_dv_beat_addr(addr, len, size, burst, b), size, dw);
      d = rand_word();
      for (int l = 0; l < dw / 8; l++) begin
        if (lanes[l] && (k < bytes.size())) begin
          d[8*l+:8] = bytes[k];
          k++;
        end
      end
      t.data.push_back(d);
      t.strb.push_back(lanes);
    end
    return t;
  endfunction

  // Random data in every beat; strobes are the beat's lanes, with random holes in
  // strb_hole_pct of the beats.
  static function void fill_payload(axl_axi_txn t, int dw = 128, int strb_hole_pct = 0);
    bit [15:0] lanes;
    t.data.delete();
    t.strb.delete();
    t.lane_dw = dw;
    for (int b = 0; b <= int'(t.len); b++) begin
      lanes = axl_dv_lanes(axl_dv_beat_addr(t.addr, t.len, t.size, t.burst, b), t.size, dw);
      if (roll(strb_hole_pct)) lanes &= 16'($urandom);
      t.data.push_back(rand_word());
      t.strb.push_back(lanes);
    end
  endfunction

  // Atomic of an operand of 2**size bytes at addr (aligned to it). AtomicStore, AtomicLoad and
  // AtomicSwap send 'op'; AtomicCompare sends the compare value 'cmp' at addr and the swap
  // value 'op' in the other half of the 2N-byte container (WRAP when it takes two beats and
  // addr is the upper half). Operands wider than the bus take several beats.
  static function axl_axi_txn make_atomic(int port, bit [5:0] id, bit [39:0] addr, bit [2:0] size,
                                          bit [5:0] atop, bit [63:0] op, bit [63:0] cmp = 0,
                                          int dw = 128);
    axl_axi_txn t;
    int         n;
    int         total;
    int         bus;
    bit [39:0]  base;
    bit [39:0]  a;
    bit [127:0] d;
    bit [15:0]  s;
    bit [7:0]   v;
    bit [2:0]   bsz;
    bit [7:0]   blen;
    bit [1:0]   bbur;
    bus = dw / 8;
    n = 1 << size;
    total = (atop == 6'b110001) ? 2 * n : n;
    base = addr & ~(40'(total) - 40'd1);
    if (total <= bus) begin
      bsz = log2_bytes(total * 8);
      blen = 8'd0;
      bbur = AXL_DV_INCR;
    end else begin
      bsz = log2_bytes(dw);
      blen = 8'(total / bus - 1);
      bbur = ((atop == 6'b110001) && (addr != base)) ? AXL_DV_WRAP : AXL_DV_INCR;
    end
    t = make_header(port, id, (total <= bus) ? addr : ((bbur == AXL_DV_WRAP) ? addr : base),
                    blen, bsz, bbur);
    t.kind = axl_axi_txn::AXL_WR;
    t.atop = atop;
    t.lane_dw = dw;
    for (int b = 0; b <= int'(blen); b++) begin
      d = rand_word();
      s = '0;
      for (int k = 0; k < ((total <= bus) ? total : bus); k++) begin
        if (total <= bus) a = base + 40'(k);
        else a = (axl_dv_beat_addr(t.addr, blen, bsz, bbur, b) & ~(40'(bus) - 40'd1)) + 40'(k);
        if (atop == 6'b110001) begin
          // compare value at addr, swap value in the other half
          if ((a >= addr) && (a < addr + 40'(n))) v = cmp[8*int'(a-addr)+:8];
          else v = op[8*int'((a-base)%40'(n))+:8];
        end else begin
          v = (a - addr < 40'd8) ? op[8*int'(a-addr)+:8] : 8'($urandom);
        end
        d[8 * int'(a % 40'(bus)) +: 8] = v;
        s[int'(a % 40'(bus))] = 1'b1;
      end
      t.data.push_back(d);
      t.strb.push_back(s);
    end
    return t;
  endfunction

  // Legal random transaction whose bytes all lie in [lo, hi] (both inclusive).
  static function axl_axi_txn rand_txn(int port, bit [39:0] lo, bit [39:0] hi, int dw = 128,
                                       int wr_pct = 50, int max_len = 15, int wrap_pct = 20,
                                       int narrow_pct = 25, int unaligned_pct = 15,
                                       int strb_hole_pct = 10, int excl_pct = 0, int max_id = 63);
    axl_axi_txn t;
    bit [2:0]   bus_sz;
    bit [2:0]   size;
    bit [39:0]  nb;
    bit [39:0]  span;
    bit [39:0]  addr;
    bit [39:0]  total;
    bit [39:0]  base;
    bit [39:0]  aligned;
    bit [39:0]  room;
    bit [39:0]  page_room;
    int         len;
    int         r;
    bit [3:0]   caches[10] = '{4'b0000, 4'b0001, 4'b0010, 4'b0011, 4'b0110, 4'b0111,
                                4'b1010, 4'b1011, 4'b1110, 4'b1111};
    bit [7:0]   wlens[4] = '{8'd1, 8'd3, 8'd7, 8'd15};
    t = new();
    t.port = port;
    t.kind = roll(wr_pct) ? axl_axi_txn::AXL_WR : axl_axi_txn::AXL_RD;
    t.id = 6'($urandom_range(max_id));
    t.qos = 4'($urandom);
    t.cache = caches[$urandom_range(9)];
    t.prot = 3'($urandom);
    t.user = 5'($urandom);
    t.atop = 6'd0;
    span = hi - lo + 40'd1;
    bus_sz = log2_bytes(dw);
    size = roll(narrow_pct) ? 3'($urandom_range(int'(bus_sz))) : bus_sz;
    while ((size != 0) && ((40'd1 << size) * 40'd2 > span)) size--;
    nb = 40'd1 << size;
    t.size = size;
    if (roll(excl_pct)) begin
      // exclusive: INCR, 1/2/4/8 beats, at most 128 bytes, aligned to its total size
      t.lock = 1'b1;
      t.burst = AXL_DV_INCR;
      len = (1 << $urandom_range(3)) - 1;
      while ((len > 0) && ((nb * 40'(len + 1) > 40'd128) || (nb * 40'(len + 1) > span)))
      len = (len + 1) / 2 - 1;
      total = nb * 40'(len + 1);
      base = ((lo + total - 40'd1) / total) * total;
      if (base + total - 40'd1 > hi) begin
        len = 0;
        total = nb;
        base = ((lo + nb - 40'd1) / nb) * nb;
      end
      room = (hi + 40'd1 - base - total) / total;
      t.addr = base + total * 40'({$urandom, $urandom} % 64'(room + 40'd1));
      t.len = 8'(len);
    end else if (roll(wrap_pct)) begin
      t.lock = 1'b0;
      t.burst = AXL_DV_WRAP;
      t.len = wlens[$urandom_range(3)];
      while ((t.len != 8'd1) && (nb * (40'(t.len) + 40'd1) > span)) t.len = t.len >> 1;
      total = nb * (40'(t.len) + 40'd1);
      base = ((lo + total - 40'd1) / total) * total;
      if (base + total - 40'd1 > hi) begin
        // no container fits: a single aligned beat
        t.burst = AXL_DV_INCR;
        t.len = 8'd0;
        t.addr = ((lo + nb - 40'd1) / nb) * nb;
      end else begin
        room = (hi + 40'd1 - base - total) / total;
        t.addr = base + total * 40'({$urandom, $urandom} % 64'(room + 40'd1));
        t.addr = t.addr + nb * 40'($urandom_range(int'(t.len)));
      end
    end else begin
      t.lock = 1'b0;
      t.burst = AXL_DV_INCR;
      r = $urandom_range(99);
      if (r < 60) len = $urandom_range(3);
      else if (r < 90) len = $urandom_range(15, 4);
      else len = $urandom_range((max_len > 16) ? max_len : 16, 16);
      if (len > max_len) len = max_len;
      addr = lo + 40'({$urandom, $urandom} % 64'(span));
      if (!roll(unaligned_pct)) addr = addr & ~(nb - 40'd1);
      if (addr < lo) addr = addr + nb;
      aligned = addr & ~(nb - 40'd1);
      if (aligned + nb - 40'd1 > hi) begin
        // the first container sticks out of the range: single bytes
        size = 3'd0;
        nb = 40'd1;
        t.size = 3'd0;
        aligned = addr;
      end
      room = (hi + 40'd1 - aligned) / nb;
      page_room = ((aligned | 40'hFFF) + 40'd1 - aligned) / nb;
      if (room > page_room) room = page_room;
      if (40'(len + 1) > room) len = int'(room) - 1;
      t.addr = addr;
      t.len = 8'(len);
    end
    if (t.kind == axl_axi_txn::AXL_WR) fill_payload(t, dw, strb_hole_pct);
    return t;
  endfunction

  // Bytes a completed transaction carried and their addresses: read data in the lanes of each
  // beat, or write data under its strobes.
  static function void get_bytes(axl_axi_txn t, int dw, output bit [39:0] addrs[$],
                                 output bit [7:0] bytes[$]);
    bit [39:0] ba;
    bit [15:0] lanes;
    int        nb;
    addrs.delete();
    bytes.delete();
    if ((t.lane_dw != 0) && (t.kind == axl_axi_txn::AXL_WR)) dw = t.lane_dw;
    nb = dw / 8;
    for (int b = 0; b < t.data.size(); b++) begin
      ba = axl_dv_beat_addr(t.addr, t.len, t.size, t.burst, b);
      lanes = axl_dv_lanes(ba, t.size, dw);
      if ((t.kind == axl_axi_txn::AXL_WR) && (b < t.strb.size())) lanes &= t.strb[b];
      for (int l = 0; l < nb; l++) begin
        if (lanes[l]) begin
          addrs.push_back((ba & ~(40'(nb) - 40'd1)) + 40'(l));
          bytes.push_back(t.data[b][8*l+:8]);
        end
      end
    end
  endfunction
endclass
