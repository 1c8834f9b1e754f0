// -----------------------------------------------------------------------------------------------
// tb_axl_atomic_alu -- self-checking test of axl_atomic_alu against an independent model.
// Function : exhaustive over operation (AtomicStore and AtomicLoad: ADD, CLR, EOR, SET, SMAX,
//            SMIN, UMAX, UMIN, little- and big-endian; AtomicSwap; AtomicCompare), operand size
//            (1, 2, 4, 8 bytes) and every lane aligned to the size, each with corner operand
//            pairs (zero, one, all ones, both sign boundaries, their neighbours) and random
//            pairs; Compare with equal and unequal values (one bit apart, other lanes differing).
//            Bytes of opd_i and swap_i outside the operand and of mem_i outside it are random,
//            so that a lane or size error shows. The model works on the operand as a number of
//            its size (sign extension for the signed operations), not on byte lanes of the word.
// Result   : TEST PASSED tb_axl_atomic_alu / TEST FAILED tb_axl_atomic_alu: reason; a step
//            watchdog fails a hang. Prints the number of checked evaluations per operation.
// -----------------------------------------------------------------------------------------------
module tb_axl_atomic_alu
  import axl_pkg::*;
;

  localparam int unsigned RandomPairs = 24;
  localparam int unsigned NumCorner = 9;
  localparam longint unsigned Watchdog = 10000000;  // 1 ns steps

  logic [AXL_ATOP_W-1:0] atop;
  logic [AXL_SIZE_W-1:0] size;
  logic [2:0]            lane;
  logic [AXL_WORD_W-1:0] mem;
  logic [AXL_WORD_W-1:0] opd;
  logic [AXL_WORD_W-1:0] swp;
  logic [AXL_WORD_W-1:0] result;
  logic                  write;

  int              errors;
  int              n_checks;
  int              n_per_atop[64];
  longint unsigned steps;

  axl_atomic_alu u_dut (
    .atop_i  (atop),
    .size_i  (size),
    .lane_i  (lane),
    .mem_i   (mem),
    .opd_i   (opd),
    .swap_i  (swp),
    .result_o(result),
    .write_o (write)
  );

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR: %s", msg);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Independent model: the operand as a number of 8*n bits
  // ---------------------------------------------------------------------------------------------
  // Number held by the n bytes at lane l of word w (big: lowest address most significant)
  function automatic longint unsigned get_num(logic [63:0] w, int n, int l, bit big);
    longint unsigned v;
    v = 0;
    for (int i = 0; i < n; i++) begin
      if (big) v = (v << 8) | longint'(w[8*(l+i)+:8]);
      else v = v | (longint'(w[8*(l+i)+:8]) << (8 * i));
    end
    return v;
  endfunction

  // Word w with the n bytes at lane l replaced by number v
  function automatic logic [63:0] put_num(logic [63:0] w, int n, int l, bit big,
                                          longint unsigned v);
    logic [63:0] r;
    r = w;
    for (int i = 0; i < n; i++) begin
      if (big) r[8*(l+i)+:8] = 8'(v >> (8 * (n - 1 - i)));
      else r[8*(l+i)+:8] = 8'(v >> (8 * i));
    end
    return r;
  endfunction

  function automatic longint signed sext(longint unsigned v, int n);
    int sh;
    sh = 64 - 8 * n;
    return longint'(v << sh) >>> sh;
  endfunction

  function automatic longint unsigned trunc(longint unsigned v, int n);
    if (n == 8) return v;
    return v & ((64'd1 << (8 * n)) - 1);
  endfunction

  // Expected result word and write flag
  function automatic void model(logic [5:0] a, int n, int l, logic [63:0] m, logic [63:0] o,
                                logic [63:0] s, output logic [63:0] r, output bit w);
    bit              big;
    longint unsigned mv;
    longint unsigned ov;
    longint unsigned rv;
    w = 1'b1;
    if (a == 6'b110000) begin
      r = m;
      for (int i = 0; i < n; i++) r[8*(l+i)+:8] = o[8*(l+i)+:8];
      return;
    end
    if (a == 6'b110001) begin
      w = (get_num(m, n, l, 1'b0) == get_num(o, n, l, 1'b0));
      r = m;
      if (w) for (int i = 0; i < n; i++) r[8*(l+i)+:8] = s[8*(l+i)+:8];
      return;
    end
    big = a[3];
    mv = get_num(m, n, l, big);
    ov = get_num(o, n, l, big);
    case (a[2:0])
      3'd0: rv = trunc(mv + ov, n);
      3'd1: rv = mv & ~ov;
      3'd2: rv = mv ^ ov;
      3'd3: rv = mv | ov;
      3'd4: rv = (sext(mv, n) > sext(ov, n)) ? mv : ov;
      3'd5: rv = (sext(mv, n) < sext(ov, n)) ? mv : ov;
      3'd6: rv = (mv > ov) ? mv : ov;
      default: rv = (mv < ov) ? mv : ov;
    endcase
    r = put_num(m, n, l, big, trunc(rv, n));
  endfunction

  // Corner numbers of an n-byte operand
  function automatic longint unsigned corner(int k, int n);
    longint unsigned top;
    top = longint'(64'd1) << (8 * n - 1);
    case (k)
      0: return 0;
      1: return 1;
      2: return trunc('1, n);  // all ones (-1)
      3: return top;  // most negative
      4: return top - 1;  // most positive
      5: return top + 1;
      6: return trunc('1, n) - 1;  // -2
      7: return 2;
      default: return trunc({$urandom, $urandom}, n);
    endcase
  endfunction

  function automatic logic [63:0] rnd64();
    return {$urandom, $urandom};
  endfunction

  // Apply one input set, compare with the model
  task automatic check_one(logic [5:0] a, int n, int l, logic [63:0] m, logic [63:0] o,
                           logic [63:0] s);
    logic [63:0] exp_r;
    bit          exp_w;
    atop = a;
    size = AXL_SIZE_W'($clog2(n));
    lane = 3'(l);
    mem = m;
    opd = o;
    swp = s;
    #1ns;
    model(a, n, l, m, o, s, exp_r, exp_w);
    n_checks++;
    n_per_atop[a]++;
    if (result !== exp_r || write !== exp_w) begin
      fail($sformatf("atop %06b size %0d lane %0d mem %016h opd %016h swap %016h", a, n, l, m, o, s
           ));
      if (errors <= 20) begin
        $display("  result %016h write %0b, expected %016h %0b", result, write, exp_r, exp_w);
      end
    end
  endtask

  // Every (size, lane) of one operation with corner and random operand pairs
  task automatic sweep(logic [5:0] a);
    logic [63:0] m;
    logic [63:0] o;
    logic [63:0] s;
    bit          big;
    big = (a[5:4] != 2'b11) && a[3];
    for (int sz = 0; sz < 4; sz++) begin
      for (int l = 0; l < 8; l += (1 << sz)) begin
        for (int i = 0; i < NumCorner + RandomPairs; i++) begin
          for (int j = 0; j < NumCorner; j++) begin
            if (i >= NumCorner && j > 0) break;
            m = put_num(rnd64(), 1 << sz, l, big, corner((i < NumCorner) ? i : 8, 1 << sz));
            o = put_num(rnd64(), 1 << sz, l, big, corner((i < NumCorner) ? j : 8, 1 << sz));
            s = rnd64();
            if (a == 6'b110001) begin
              // equal, and unequal by one bit of the operand
              o = put_num(o, 1 << sz, l, 1'b0, get_num(m, 1 << sz, l, 1'b0));
              check_one(a, 1 << sz, l, m, o, s);
              o[8*l+$urandom_range(8*(1<<sz)-1)] ^= 1'b1;
              check_one(a, 1 << sz, l, m, o, s);
            end else begin
              check_one(a, 1 << sz, l, m, o, s);
            end
          end
        end
      end
    end
  endtask

  initial begin : watchdog
    steps = 0;
    while (steps < Watchdog) begin
      #1ns;
      steps++;
    end
    $display("TEST FAILED tb_axl_atomic_alu: watchdog");
    $finish;
  end

  initial begin : main
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    n_checks = 0;
    foreach (n_per_atop[i]) n_per_atop[i] = 0;
    for (int t = 1; t <= 2; t++) begin  // AtomicStore, AtomicLoad
      for (int e = 0; e < 2; e++) begin
        for (int op = 0; op < 8; op++) sweep({2'(t), 1'(e), 3'(op)});
      end
    end
    sweep(6'b110000);
    sweep(6'b110001);
    $display(
      "tb_axl_atomic_alu: %0d evaluations (%0d per Load/Store operation, %0d Swap, %0d Compare)",
      n_checks, n_per_atop[6'b100000], n_per_atop[6'b110000], n_per_atop[6'b110001]);
    if (n_checks == 0) $display("TEST FAILED tb_axl_atomic_alu: nothing checked");
    else if (errors != 0) $display("TEST FAILED tb_axl_atomic_alu: %0d mismatches", errors);
    else $display("TEST PASSED tb_axl_atomic_alu");
    $finish;
  end
endmodule
