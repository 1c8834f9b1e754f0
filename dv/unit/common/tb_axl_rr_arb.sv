// -----------------------------------------------------------------------------------------------
// tb_axl_rr_arb -- self-checking test of axl_rr_arb, N = 5, with the cell's assertions on.
// Function : 20,000 cycles of random requests (phases of sparse, dense and held requests) and
//            random advances. Every cycle, before the edge, the grant is compared with the test's
//            own round-robin model (the first requester after the last taken grant, wrapping;
//            lowest first after reset), gnt_idx_o and valid_o are checked, and the test's wait
//            counters (taken grants of others while a request waits) must stay below N.
// Result   : TEST PASSED tb_axl_rr_arb / TEST FAILED tb_axl_rr_arb: reason; cycle watchdog.
// -----------------------------------------------------------------------------------------------
module tb_axl_rr_arb;

  localparam int unsigned N = 5;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = 100000;

  logic            clk;
  logic            rst_n;
  logic [N-1:0]    req;
  logic            advance;
  logic [N-1:0]    gnt;
  logic [2:0]      gnt_idx;
  logic            valid;
  int              errors;
  longint unsigned cycle;
  int              last;      // model: last taken grant, -1 after reset
  int              took;      // grant taken in the previous cycle, -1 if none
  int unsigned     waited [N];
  int unsigned     grants [N];

  axl_rr_arb #(
    .N(N)
  ) u_dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (req),
    .advance_i(advance),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx),
    .valid_o  (valid)
  );

  initial begin : clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Model grant: first requester after the last taken grant, wrapping.
  function automatic int model_grant();
    for (int k = 1; k <= N; k++) begin
      int i = (last + k + N) % N;
      if (last < 0) i = k - 1;
      if (req[i]) return i;
    end
    return -1;
  endfunction

  task automatic check_and_step();
    int expect_idx;
    #0.1ns;
    expect_idx = model_grant();
    if (valid !== (req != '0)) fail($sformatf("valid %b with requests %b", valid, req));
    if (expect_idx < 0) begin
      if (gnt != '0) fail($sformatf("grant %b without requests", gnt));
    end else begin
      if (gnt !== (N'(1) << expect_idx))
        fail($sformatf("grant %b, expected requester %0d", gnt, expect_idx));
      if (int'(gnt_idx) != expect_idx)
        fail($sformatf("gnt_idx %0d, expected %0d", gnt_idx, expect_idx));
    end
    for (int i = 0; i < N; i++) begin
      if (waited[i] >= N) fail($sformatf("requester %0d waited %0d grants", i, waited[i]));
    end
    @(posedge clk);
    took = -1;
    if (advance && (expect_idx >= 0)) begin
      last = expect_idx;
      took = expect_idx;
      grants[expect_idx]++;
      for (int i = 0; i < N; i++) begin
        if (i == expect_idx || !req[i]) waited[i] = 0;
        else waited[i]++;
      end
    end else begin
      for (int i = 0; i < N; i++) if (!req[i]) waited[i] = 0;
    end
    @(negedge clk);
  endtask

  initial begin : main
    errors  = 0;
    cycle   = 0;
    last    = -1;
    took    = -1;
    rst_n   = 1'b0;
    req     = '0;
    advance = 1'b0;
    for (int i = 0; i < N; i++) begin
      waited[i] = 0;
      grants[i] = 0;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < Cycles; c++) begin
      case ((c / 2000) % 3)
        0: req = N'($urandom) & N'($urandom);  // sparse
        1: req = N'($urandom) | N'($urandom);  // dense
        default: begin  // held: a request stays until its grant is taken
          for (int i = 0; i < N; i++) begin
            if (!req[i] || (took == i)) req[i] = ($urandom_range(0, 2) == 0);
          end
        end
      endcase
      advance = ($urandom_range(0, 3) != 0);
      check_and_step();
    end
    for (int i = 0; i < N; i++) begin
      if (grants[i] < 100) fail($sformatf("requester %0d granted only %0d times", i, grants[i]));
    end
    if (errors == 0) $display("TEST PASSED tb_axl_rr_arb");
    else $display("TEST FAILED tb_axl_rr_arb: %0d mismatches", errors);
    $finish;
  end

  initial begin : watchdog
    wait (cycle == longint'(Watchdog));
    $display("TEST FAILED tb_axl_rr_arb: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
