// -----------------------------------------------------------------------------------------------
// tb_axl_enc -- self-checking test of the combinational encoders axl_onehot_enc, axl_prio_enc
//               and axl_popcount, written from the Common cells chapter.
// Function : each cell at N = 1, 5 (not a power of two) and 16, axl_popcount also at 33. Every
//            input value of the 1- and 5-bit instances, then 20,000 random values (sparse and
//            dense) for the wider ones. axl_onehot_enc gets one-hot or zero inputs only (its
//            contract) and must return the index of the set bit (0 for zero); axl_prio_enc must
//            return the lowest set index and valid_o = any bit set (index 0 without a request);
//            axl_popcount the number of set bits. Expected values are computed by the test's own
//            loops over the bits.
// Result   : TEST PASSED tb_axl_enc / TEST FAILED tb_axl_enc: reason; cycle watchdog.
// -----------------------------------------------------------------------------------------------
module tb_axl_enc;
  import axl_pkg::*;

  localparam int unsigned Randoms = 20000;
  localparam int unsigned Watchdog = 1000000;

  int errors;
  int checks;

  // Stimulus of every instance, from one 64-bit random word
  logic [0:0]  oh1;
  logic [4:0]  oh5;
  logic [15:0] oh16;
  logic [0:0]  pr1;
  logic [4:0]  pr5;
  logic [15:0] pr16;
  logic [0:0]  pc1;
  logic [4:0]  pc5;
  logic [15:0] pc16;
  logic [32:0] pc33;

  logic [0:0]  oh1_idx;
  logic [2:0]  oh5_idx;
  logic [3:0]  oh16_idx;
  logic [0:0]  pr1_idx;
  logic [2:0]  pr5_idx;
  logic [3:0]  pr16_idx;
  logic        pr1_vld;
  logic        pr5_vld;
  logic        pr16_vld;
  logic [0:0]  pc1_cnt;
  logic [2:0]  pc5_cnt;
  logic [4:0]  pc16_cnt;
  logic [5:0]  pc33_cnt;

  axl_onehot_enc #(
    .N(1)
  ) u_oh1 (
    .onehot_i(oh1),
    .idx_o   (oh1_idx)
  );
  axl_onehot_enc #(
    .N(5)
  ) u_oh5 (
    .onehot_i(oh5),
    .idx_o   (oh5_idx)
  );
  axl_onehot_enc #(
    .N(16)
  ) u_oh16 (
    .onehot_i(oh16),
    .idx_o   (oh16_idx)
  );
  axl_prio_enc #(
    .N(1)
  ) u_pr1 (
    .req_i  (pr1),
    .idx_o  (pr1_idx),
    .valid_o(pr1_vld)
  );
  axl_prio_enc #(
    .N(5)
  ) u_pr5 (
    .req_i  (pr5),
    .idx_o  (pr5_idx),
    .valid_o(pr5_vld)
  );
  axl_prio_enc #(
    .N(16)
  ) u_pr16 (
    .req_i  (pr16),
    .idx_o  (pr16_idx),
    .valid_o(pr16_vld)
  );
  axl_popcount #(
    .N(1)
  ) u_pc1 (
    .vec_i  (pc1),
    .count_o(pc1_cnt)
  );
  axl_popcount #(
    .N(5)
  ) u_pc5 (
    .vec_i  (pc5),
    .count_o(pc5_cnt)
  );
  axl_popcount #(
    .N(16)
  ) u_pc16 (
    .vec_i  (pc16),
    .count_o(pc16_cnt)
  );
  axl_popcount #(
    .N(33)
  ) u_pc33 (
    .vec_i  (pc33),
    .count_o(pc33_cnt)
  );

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR: %s", msg);
  endtask

  // Reference: index of the lowest set bit (0 when none), number of set bits
  function automatic int unsigned lowest(logic [63:0] v, int unsigned n);
    for (int unsigned i = 0; i < n; i++) if (v[i]) return i;
    return 0;
  endfunction

  function automatic int unsigned ones(logic [63:0] v, int unsigned n);
    int unsigned c;
    c = 0;
    for (int unsigned i = 0; i < n; i++) c += int'(v[i]);
    return c;
  endfunction

  // One-hot or zero value of n bits: bit k, or zero when k >= n
  function automatic logic [63:0] onehot(int unsigned k, int unsigned n);
    return (k < n) ? (64'd1 << k) : 64'd0;
  endfunction

  task automatic apply(logic [63:0] v, int unsigned k);
    oh1  = onehot(k % 2, 1);
    oh5  = 5'(onehot(k % 6, 5));
    oh16 = 16'(onehot(k % 17, 16));
    pr1  = v[0:0];
    pr5  = v[4:0];
    pr16 = v[15:0];
    pc1  = v[0:0];
    pc5  = v[4:0];
    pc16 = v[15:0];
    pc33 = v[32:0];
    #1ns;
    checks++;
    if (int'(oh1_idx) != lowest(64'(oh1), 1)) fail($sformatf("onehot N=1 %b -> %0d", oh1, oh1_idx));
    if (int'(oh5_idx) != lowest(64'(oh5), 5)) fail($sformatf("onehot N=5 %b -> %0d", oh5, oh5_idx));
    if (int'(oh16_idx) != lowest(64'(oh16), 16)) begin
      fail($sformatf("onehot N=16 %h -> %0d", oh16, oh16_idx));
    end
    if (int'(pr1_idx) != lowest(64'(pr1), 1) || pr1_vld != (pr1 != '0)) begin
      fail($sformatf("prio N=1 %b -> %0d valid %0d", pr1, pr1_idx, pr1_vld));
    end
    if (int'(pr5_idx) != lowest(64'(pr5), 5) || pr5_vld != (pr5 != '0)) begin
      fail($sformatf("prio N=5 %b -> %0d valid %0d", pr5, pr5_idx, pr5_vld));
    end
    if (int'(pr16_idx) != lowest(64'(pr16), 16) || pr16_vld != (pr16 != '0)) begin
      fail($sformatf("prio N=16 %h -> %0d valid %0d", pr16, pr16_idx, pr16_vld));
    end
    if (int'(pc1_cnt) != ones(64'(pc1), 1)) fail($sformatf("popcount N=1 %b -> %0d", pc1, pc1_cnt));
    if (int'(pc5_cnt) != ones(64'(pc5), 5)) fail($sformatf("popcount N=5 %b -> %0d", pc5, pc5_cnt));
    if (int'(pc16_cnt) != ones(64'(pc16), 16)) begin
      fail($sformatf("popcount N=16 %h -> %0d", pc16, pc16_cnt));
    end
    if (int'(pc33_cnt) != ones(64'(pc33), 33)) begin
      fail($sformatf("popcount N=33 %h -> %0d", pc33, pc33_cnt));
    end
  endtask

  initial begin : main
    logic [63:0] v;
    errors = 0;
    checks = 0;
    void'($urandom(1));
    // every value of the narrow instances (and every one-hot position of the wide ones)
    for (int unsigned x = 0; x < 64; x++) apply(64'(x), x);
    // all ones, and the top bits alone (the last leaves of the adder tree)
    apply('1, 16);
    apply(64'd1 << 32, 15);
    apply(64'd1 << 15, 0);
    // random values, sparse (about one bit in eight) and dense
    for (int unsigned n = 0; n < Randoms; n++) begin
      v = {$urandom, $urandom};
      if (n % 2 == 0) v = v & {$urandom, $urandom} & {$urandom, $urandom};
      if (n % 4 == 1) v = v | {$urandom, $urandom};
      apply(v, $urandom_range(0, 16));
    end
    if (errors == 0) $display("TEST PASSED tb_axl_enc (%0d input values checked)", checks);
    else $display("TEST FAILED tb_axl_enc: %0d errors in %0d values", errors, checks);
    $finish;
  end

  initial begin : watchdog
    #(Watchdog * 1ns);
    $display("TEST FAILED tb_axl_enc: watchdog");
    $finish;
  end

endmodule
