// -----------------------------------------------------------------------------------------------
// axl_test_atomic_illegal -- atomics that break the atomic transaction rules answer SLVERR and
// change nothing; atomics in the scratchpad aperture outside the window answer DECERR.
// Function : per port, on lines made resident and dirty first (and on never-touched lines):
//            AtomicLoad/Store/Swap not aligned to their size; AtomicCompare not aligned to one
//            value; 32-byte AtomicCompare; one-byte AtomicCompare; 16-byte AtomicLoad and Swap;
//            data in more transfers than the size needs (transfers narrower than the bus); a
//            multi-transfer AtomicCompare with AWADDR in the upper half sent as INCR; a
//            multi-transfer atomic whose AWSIZE is below the bus width; FIXED atomics. Each must
//            answer BRESP SLVERR and, for the types with a return value, SLVERR on every R beat
//            (as many as the AXI rules give for its AWLEN), and the line must read back
//            unchanged; legal atomics of the same IDs in between must still work. Then atomics
//            of every type in the aperture at its reset base: DECERR, nothing written.
// Latency  : DRAM model latency 30 cycles.
// Handshake: one at a time per port, ports in parallel; read-back at the end.
// -----------------------------------------------------------------------------------------------
class axl_test_atomic_illegal extends axl_test_atomic_base;
  int unsigned n_illegal;

  function new(axl_env e);
    super.new("atomic_illegal", e);
    max_cycles = 200000;
    n_illegal = 0;
  endfunction

  // An atomic header with random data and full strobes on the lanes of each beat
  function axl_axi_txn raw_atomic(int p, int id, bit [39:0] addr, int len, int size,
                                  bit [1:0] burst, bit [5:0] atop);
    axl_axi_txn t;
    bit [39:0]  a;
    bit [39:0]  cont;
    bit [15:0]  s;
    t = mk(1'b1, p, id, addr, len, size, burst);
    t.atop = atop;
    for (int b = 0; b <= len; b++) begin
      // every byte of the size-aligned container of the beat
      a = axl_ref_model::beat_addr(addr, 8'(len), 3'(size), burst, b);
      cont = a & ~40'((1 << size) - 1);
      s = '0;
      for (int i = 0; i < (1 << size); i++) s[int'((cont+40'(i))%40'(PBYTES))] = 1'b1;
      t.strb[b] = s;
    end
    return t;
  endfunction

  task expect_err(axl_axi_txn t, bit [1:0] code, string what);
    bit [39:0] line;
    line = {t.addr[39:6], 6'd0};
    send_wait(t);
    n_illegal++;
    check(t.resp.size() == 1 && t.resp[0] == code, $sformatf(
          "%s (%s): BRESP %0d, expected %0d", what, t.sprint(), t.resp[0], code));
    if (env.model.atomic_has_rdata(t)) begin
      check(t.atomic_rdata.size() == int'(t.r_beats()) && t.atomic_rdata_resp == code, $sformatf(
            "%s: %0d R beats with worst RRESP %0d, expected %0d beats of %0d",
            what,
            t.atomic_rdata.size(),
            t.atomic_rdata_resp,
            t.r_beats(),
            code
            ));
    end
    // the line is unchanged: a line read checked by the scoreboard against the model
    send_wait(mk_line(1'b0, t.port, 40 + int'(t.id) % 8, line));
  endtask

  task port_seq(int p);
    bit [39:0] base;
    bit [39:0] line;
    int        bus_sz;
    int        k;
    axl_axi_txn t;
    base = 40'h00_0600_0000 + 40'(p) * 40'h10_0000;
    bus_sz = max_size;
    for (int round = 0; round < 2; round++) begin
      k = 0;
      // round 0: resident dirty lines; round 1: never-touched lines
      for (int c = 0; c < 12; c++) begin
        line = base + 40'(round) * 40'h1_0000 + 40'(c) * 64;
        if (round == 0) send_wait(mk_line(1'b1, p, c % 4, line));
        case (c)
          0: t = raw_atomic(p, c % 4, line + 2, 0, 2, AXL_BURST_INCR, atop_of(2, 0, 0));
          1: t = raw_atomic(p, c % 4, line + 4, 0, 3, AXL_BURST_INCR, atop_of(1, 3, 1));
          2: t = raw_atomic(p, c % 4, line + 1, 0, 1, AXL_BURST_INCR, ATOP_SWAP);
          3: t = raw_atomic(p, c % 4, line + 6, 0, 3, AXL_BURST_INCR, ATOP_CMP);  // 4-byte values
          4: begin
            // 32 bytes of Compare data: two 16-byte or four 8-byte transfers
            t = raw_atomic(p, c % 4, line + 32, (32 >> bus_sz) - 1, bus_sz, AXL_BURST_INCR,
                           ATOP_CMP);
          end
          5: t = raw_atomic(p, c % 4, line + 7, 0, 0, AXL_BURST_INCR, ATOP_CMP);  // 1 byte
          6: begin
            // 16 bytes of AtomicLoad data
            t = raw_atomic(p, c % 4, line + 16, (16 >> bus_sz) - 1, bus_sz, AXL_BURST_INCR,
                           atop_of(2, 0, 0));
          end
          7: t = raw_atomic(p, c % 4, line + 16, (16 >> bus_sz) - 1, bus_sz, AXL_BURST_INCR,
                            ATOP_SWAP);
          8: t = raw_atomic(p, c % 4, line + 8, 1, 2, AXL_BURST_INCR, atop_of(1, 0, 0));
          9: t = raw_atomic(p, c % 4, line + 8, 3, 1, AXL_BURST_INCR, atop_of(2, 6, 0));
          10: begin
            // 16-byte Compare on a 64-bit port with AWADDR the upper half, INCR (must be
            // WRAP); on a 128-bit port: 16 bytes in two 8-byte transfers
            if (bus_sz == 3) t = raw_atomic(p, c % 4, line + 24, 1, 3, AXL_BURST_INCR, ATOP_CMP);
            else t = raw_atomic(p, c % 4, line + 16, 1, 3, AXL_BURST_INCR, ATOP_CMP);
          end
          default: t = raw_atomic(p, c % 4, line, 1, 2, AXL_BURST_FIXED, atop_of(2, 0, 0));
        endcase
        expect_err(t, 2'b10, $sformatf("illegal atomic case %0d", c));
        // a legal atomic of the same ID still works
        t = mk_atomic(p, c % 4, line + 40'(8 * (c % 8)), 3, atop_of(2, 0, 0), 64'd1);
        send_wait(t);
        check(t.resp[0] == 2'b00, $sformatf(
              "legal atomic after illegal case %0d: BRESP %0d", c, t.resp[0]));
        k++;
      end
    end
    // the scratchpad aperture with no scratchpad ways: DECERR
    line = AXL_SP_BASE_RST + 40'(p) * 40'h1000;
    expect_err(mk_atomic(p, 5, line, 3, atop_of(2, 0, 0), 64'd7), 2'b11, "aperture Load");
    expect_err(mk_atomic(p, 5, line + 8, 2, atop_of(1, 2, 0), 64'd7), 2'b11, "aperture Store");
    expect_err(mk_atomic(p, 5, line + 16, 1, ATOP_SWAP, 64'd7), 2'b11, "aperture Swap");
    expect_err(mk_atomic(p, 5, line + 32, 3, ATOP_CMP, 64'd7, 64'd0), 2'b11, "aperture Compare");
  endtask

  virtual task body();
    int n_done;
    set_dram(30, 1'b0, 100);
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_seq(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    $display("atomic_illegal: %0d illegal or aperture atomics sent", n_illegal);
  endtask
endclass
