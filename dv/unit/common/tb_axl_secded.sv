// -----------------------------------------------------------------------------------------------
// tb_axl_secded -- self-checking test of axl_secded_enc and axl_secded_dec for DataW 64, 32
//                  and 36.
// Function : for random words (and all zeros, all ones): the code carries the data unchanged in
//            its low bits; a clean code decodes with zero syndrome, no ce, no ue; every single
//            bit flip of the codeword (data and check bits) is corrected, with ce and not ue;
//            every double flip of a few words gives ue and not ce; three flips whose syndrome
//            names no position give ue. Expected data is the word the test chose, never a
//            decoder output.
// Result   : TEST PASSED tb_axl_secded / TEST FAILED tb_axl_secded: reason; cycle watchdog.
// -----------------------------------------------------------------------------------------------
module tb_axl_secded
  import axl_pkg::*;
;

  localparam int unsigned NumW = 3;
  localparam int unsigned Widths[NumW] = '{64, 32, 36};
  localparam int unsigned RandomWords = 100;
  localparam int unsigned DoubleWords = 4;
  localparam int unsigned Watchdog = 2000000;  // 1 ns steps

  int errors;
  int done;
  longint unsigned steps;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) begin
      $display("ERROR: %s", msg);
    end
  endtask

  for (genvar g = 0; g < NumW; g++) begin : g_w
    localparam int unsigned K = Widths[g];
    localparam int unsigned C = axl_secded_check_w(K);
    localparam int unsigned L = K + C;
    logic [K-1:0] data;
    logic [L-1:0] code;
    logic [L-1:0] rx;
    logic [K-1:0] fixed;
    logic [C-1:0] synd;
    logic         ce;
    logic         ue;

    axl_secded_enc #(
      .DataW(K)
    ) u_enc (
      .data_i(data),
      .code_o(code)
    );

    axl_secded_dec #(
      .DataW(K)
    ) u_dec (
      .code_i    (rx),
      .data_o    (fixed),
      .syndrome_o(synd),
      .ce_o      (ce),
      .ue_o      (ue)
    );

    function automatic logic [K-1:0] rand_word();
      logic [K-1:0] w;
      for (int unsigned b = 0; b < K; b++) w[b] = 1'($urandom);
      return w;
    endfunction

    task automatic check_word(logic [K-1:0] word, bit doubles);
      logic [L-1:0] good;
      data = word;
      #1ns;
      steps++;
      good = code;
      if (good[K-1:0] !== word)
        fail($sformatf("K=%0d code data field %h != %h", K, good[K-1:0], word));
      rx = good;
      #1ns;
      steps++;
      if (synd !== '0 || ce !== 1'b0 || ue !== 1'b0 || fixed !== word) begin
        fail($sformatf(
             "K=%0d clean word %h: synd %h ce %b ue %b data %h", K, word, synd, ce, ue, fixed));
      end
      for (int unsigned i = 0; i < L; i++) begin
        rx = good ^ (L'(1) << i);
        #1ns;
        steps++;
        if (ce !== 1'b1 || ue !== 1'b0 || fixed !== word || synd == '0) begin
          fail(
            $sformatf(
            "K=%0d word %h flip %0d: ce %b ue %b data %h synd %h", K, word, i, ce, ue, fixed, synd
            ));
        end
      end
      if (doubles) begin
        for (int unsigned i = 0; i < L; i++) begin
          for (int unsigned j = i + 1; j < L; j++) begin
            rx = good ^ (L'(1) << i) ^ (L'(1) << j);
            #1ns;
            steps++;
            if (ue !== 1'b1 || ce !== 1'b0 || synd == '0) begin
              fail($sformatf(
                   "K=%0d word %h flips %0d,%0d: ce %b ue %b synd %h", K, word, i, j, ce, ue, synd
                   ));
            end
          end
        end
      end
    endtask

    // Hamming position of codeword bit b, computed here from the code definition: data bit i
    // sits at the (i+1)-th position that is not a power of two, Hamming check bit j at 2^j,
    // and the overall parity bit at position 0.
    function automatic int unsigned code_pos(int unsigned b);
      int unsigned pos;
      int unsigned seen;
      if (b >= K + C - 1) return 0;
      if (b >= K) return 1 << (b - K);
      pos  = 0;
      seen = 0;
      while (seen <= b) begin
        pos++;
        if ((pos & (pos - 1)) != 0) seen++;
      end
      return pos;
    endfunction

    // Three flips: odd parity. When the XOR of the three positions names no position of the
    // code the decoder must report ue; otherwise it cannot tell a single error (ce).
    task automatic check_triples(logic [K-1:0] word, int unsigned tries);
      logic [L-1:0] good;
      int unsigned  i;
      int unsigned  j;
      int unsigned  k;
      int unsigned  p;
      int unsigned  invalid;
      data = word;
      #1ns;
      good = code;
      invalid = 0;
      for (int unsigned n = 0; n < tries; n++) begin
        i = $urandom % L;
        j = $urandom % L;
        k = $urandom % L;
        if (i == j || j == k || i == k) continue;
        rx = good ^ (L'(1) << i) ^ (L'(1) << j) ^ (L'(1) << k);
        #1ns;
        p = code_pos(i) ^ code_pos(j) ^ code_pos(k);
        if (p > K + C - 1) begin
          invalid++;
          if (ue !== 1'b1 || ce !== 1'b0) begin
            fail($sformatf(
                 "K=%0d flips %0d,%0d,%0d (position %0d): ce %b ue %b", K, i, j, k, p, ce, ue));
          end
        end else if (ce !== 1'b1 || ue !== 1'b0) begin
          fail($sformatf(
               "K=%0d flips %0d,%0d,%0d (position %0d): ce %b ue %b", K, i, j, k, p, ce, ue));
        end
      end
      if (invalid < 10) fail($sformatf("K=%0d: only %0d triples outside the code", K, invalid));
    endtask

    initial begin : stim
      data = '0;
      rx   = '0;
      #1ns;
      if (C != ((K == 64) ? 8 : 7)) fail($sformatf("K=%0d check width %0d", K, C));
      check_word('0, 1'b1);
      check_word('1, 1'b1);
      for (int unsigned n = 0; n < DoubleWords; n++) check_word(rand_word(), 1'b1);
      for (int unsigned n = 0; n < RandomWords; n++) check_word(rand_word(), 1'b0);
      check_triples(rand_word(), 2000);
      done++;
    end
  end

  initial begin : main
    errors = 0;
    done   = 0;
    steps  = 0;
    wait (done == NumW);
    if (errors == 0) begin
      $display("TEST PASSED tb_axl_secded");
    end else begin
      $display("TEST FAILED tb_axl_secded: %0d mismatches", errors);
    end
    $finish;
  end

  // Combinational test: the watchdog counts evaluation steps of 1 ns.
  initial begin : watchdog
    #(Watchdog * 1ns);
    $display("TEST FAILED tb_axl_secded: watchdog after %0d steps", Watchdog);
    $finish;
  end

endmodule
