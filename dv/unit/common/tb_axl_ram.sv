// -----------------------------------------------------------------------------------------------
// tb_axl_ram -- self-checking test of axl_ram_sp and axl_ram_1r1w at the shapes the design
//               uses (data column, tag array, reorder buffer) and a few others; run once with
//               the behavioral arrays and once with AXL_ASAP7 (tiled onto the macro models).
// Function : every word is first written in full, then random reads and column-masked writes
//            run against an array model. Each read returns the model word one cycle later and
//            the output holds it through idle and write cycles until the next read; a 1R1W read
//            of the word written in the same cycle returns the old word.
// Result   : TEST PASSED tb_axl_ram / TEST FAILED tb_axl_ram: reason; cycle watchdog.
// -----------------------------------------------------------------------------------------------
module tb_axl_ram;

  localparam int unsigned NumSp = 5;
  localparam int unsigned NumTp = 4;
  localparam int unsigned SpWidth[NumSp] = '{72, 72, 128, 256, 8};
  localparam int unsigned SpDepth[NumSp] = '{4096, 256, 64, 512, 16};
  localparam int unsigned SpColW[NumSp] = '{72, 72, 32, 64, 8};
  localparam int unsigned TpWidth[NumTp] = '{624, 512, 172, 64};
  localparam int unsigned TpDepth[NumTp] = '{256, 32, 64, 16};
  localparam int unsigned TpColW[NumTp] = '{39, 256, 43, 16};
  localparam int unsigned RandomOps = 6000;
  localparam int unsigned Watchdog = 40000;

  logic clk;
  logic rst_ni;
  int   errors;
  int   done;
  longint unsigned cycle;

  initial begin : clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin : reset
    rst_ni = 1'b0;
    #5ns rst_ni = 1'b1;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) begin
      $display("ERROR: %s", msg);
    end
  endtask

  // ----- single-port -----
  for (genvar g = 0; g < NumSp; g++) begin : g_sp
    localparam int unsigned W = SpWidth[g];
    localparam int unsigned D = SpDepth[g];
    localparam int unsigned CW = SpColW[g];
    localparam int unsigned NC = W / CW;
    localparam int unsigned AW = $clog2(D);
    logic          en;
    logic          we;
    logic [NC-1:0] be;
    logic [AW-1:0] addr;
    logic [W-1:0]  wdata;
    logic [W-1:0]  rdata;
    logic [W-1:0]  model [D];

    axl_ram_sp #(
      .Width(W),
      .Depth(D),
      .ColW (CW)
    ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .en_i   (en),
      .we_i   (we),
      .be_i   (be),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
    );

    function automatic logic [W-1:0] rand_word();
      logic [W-1:0] w;
      for (int unsigned b = 0; b < W; b++) w[b] = 1'($urandom);
      return w;
    endfunction

    initial begin : stim
      logic [W-1:0] expect_q;
      bit           have_read;
      en = 1'b0;
      we = 1'b0;
      be = '0;
      addr = '0;
      wdata = '0;
      wait (rst_ni === 1'b1);
      have_read = 1'b0;
      expect_q = '0;
      @(negedge clk);
      for (int unsigned a = 0; a < D; a++) begin
        en = 1'b1;
        we = 1'b1;
        be = '1;
        addr = AW'(a);
        wdata = rand_word();
        model[a] = wdata;
        @(negedge clk);
      end
      for (int unsigned n = 0; n < RandomOps; n++) begin
        int unsigned op;
        op = $urandom % 100;
        en = (op < 80);
        we = (op < 40);
        be = NC'($urandom);
        addr = AW'($urandom % D);
        wdata = rand_word();
        @(posedge clk);
        #0.1ns;
        // the edge performed this cycle's access: a read shows its word, else the last one
        if (en && !we) begin
          expect_q  = model[addr];
          have_read = 1'b1;
        end
        if (have_read && (rdata !== expect_q)) begin
          fail($sformatf("sp%0d %0dx%0d/%0d: read data %h expected %h", g, W, D, CW, rdata, expect_q
               ));
        end
        if (en && we) begin
          for (int unsigned c = 0; c < NC; c++) begin
            if (be[c]) model[addr][c*CW+:CW] = wdata[c*CW+:CW];
          end
        end
        @(negedge clk);
      end
      en = 1'b0;
      done++;
    end
  end

  // ----- one-read one-write -----
  for (genvar g = 0; g < NumTp; g++) begin : g_tp
    localparam int unsigned W = TpWidth[g];
    localparam int unsigned D = TpDepth[g];
    localparam int unsigned CW = TpColW[g];
    localparam int unsigned NC = W / CW;
    localparam int unsigned AW = $clog2(D);
    logic          re;
    logic [AW-1:0] raddr;
    logic [W-1:0]  rdata;
    logic          we;
    logic [NC-1:0] wbe;
    logic [AW-1:0] waddr;
    logic [W-1:0]  wdata;
    logic [W-1:0]  model [D];

    axl_ram_1r1w #(
      .Width(W),
      .Depth(D),
      .ColW (CW)
    ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .wbe_i  (wbe),
      .waddr_i(waddr),
      .wdata_i(wdata)
    );

    function automatic logic [W-1:0] rand_word();
      logic [W-1:0] w;
      for (int unsigned b = 0; b < W; b++) w[b] = 1'($urandom);
      return w;
    endfunction

    initial begin : stim
      logic [W-1:0] expect_q;
      bit           have_read;
      int unsigned  same_addr;
      re = 1'b0;
      we = 1'b0;
      wbe = '0;
      raddr = '0;
      waddr = '0;
      wdata = '0;
      wait (rst_ni === 1'b1);
      have_read = 1'b0;
      expect_q = '0;
      same_addr = 0;
      @(negedge clk);
      for (int unsigned a = 0; a < D; a++) begin
        we = 1'b1;
        wbe = '1;
        waddr = AW'(a);
        wdata = rand_word();
        model[a] = wdata;
        @(negedge clk);
      end
      for (int unsigned n = 0; n < RandomOps; n++) begin
        re = (($urandom % 100) < 50);
        we = (($urandom % 100) < 50);
        wbe = NC'($urandom);
        raddr = AW'($urandom % D);
        // one access in eight reads the word being written
        waddr = (($urandom % 8) == 0) ? raddr : AW'($urandom % D);
        wdata = rand_word();
        if (re && we && (raddr == waddr)) same_addr++;
        @(posedge clk);
        #0.1ns;
        // read before write in the same cycle: the model is updated after the compare
        if (re) begin
          expect_q  = model[raddr];
          have_read = 1'b1;
        end
        if (have_read && (rdata !== expect_q)) begin
          fail($sformatf("tp%0d %0dx%0d/%0d: read data %h expected %h", g, W, D, CW, rdata, expect_q
               ));
        end
        if (we) begin
          for (int unsigned c = 0; c < NC; c++) begin
            if (wbe[c]) model[waddr][c*CW+:CW] = wdata[c*CW+:CW];
          end
        end
        @(negedge clk);
      end
      re = 1'b0;
      we = 1'b0;
      if (same_addr < 100) fail($sformatf("tp%0d: only %0d same-address cycles", g, same_addr));
      done++;
    end
  end

  initial begin : main
    errors = 0;
    done   = 0;
    cycle  = 0;
    wait (done == NumSp + NumTp);
    if (errors == 0) begin
      $display("TEST PASSED tb_axl_ram");
    end else begin
      $display("TEST FAILED tb_axl_ram: %0d mismatches", errors);
    end
    $finish;
  end

  initial begin : watchdog
    wait (cycle == longint'(Watchdog));
    $display("TEST FAILED tb_axl_ram: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
