// -----------------------------------------------------------------------------------------------
// tb_axl_ram_pwr -- self-checking test of the power inputs of axl_ram_sp and axl_ram_1r1w (Common
//                   cells chapter, RAM wrappers: power inputs), four power segments each.
// Function : every word written in full; then for each segment in turn: retention (ret_i) for
//            a while with random accesses to the other segments, and the segment read back
//            unchanged; power-down (pd_i) likewise, and the segment read back with its words
//            lost (behavioural model: at least 90% of them differ from what was written; not
//            checked with AXL_ASAP7, where the macro models keep their contents), then written
//            again. The segments not switched are checked against an array model on every read.
// Result   : TEST PASSED tb_axl_ram_pwr / TEST FAILED tb_axl_ram_pwr: reason; cycle watchdog.
// -----------------------------------------------------------------------------------------------
module tb_axl_ram_pwr;

  localparam int unsigned Segs = 4;
  localparam int unsigned SpW = 72;
  localparam int unsigned SpD = 256;
  localparam int unsigned TpW = 64;
  localparam int unsigned TpD = 128;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned Busy = 200;  // cycles of accesses to the other segments
  localparam real LostMin = 0.9;  // share of a powered-down segment's words that must differ

  logic            clk;
  logic            rst_ni;
  int              errors;
  longint unsigned cycle;
  // single-port RAM
  logic                   sp_en;
  logic                   sp_we;
  logic [$clog2(SpD)-1:0] sp_addr;
  logic [SpW-1:0]         sp_wdata;
  logic [SpW-1:0]         sp_rdata;
  logic [Segs-1:0]        sp_ret;
  logic [Segs-1:0]        sp_pd;
  logic [SpW-1:0]         sp_model [SpD];
  // one-read one-write RAM
  logic                   tp_re;
  logic [$clog2(TpD)-1:0] tp_raddr;
  logic [TpW-1:0]         tp_rdata;
  logic                   tp_we;
  logic [$clog2(TpD)-1:0] tp_waddr;
  logic [TpW-1:0]         tp_wdata;
  logic [Segs-1:0]        tp_ret;
  logic [Segs-1:0]        tp_pd;
  logic [TpW-1:0]         tp_model [TpD];

  initial begin : clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) begin
      $display("ERROR: %s", msg);
    end
  endtask

  axl_ram_sp #(
    .Width  (SpW),
    .Depth  (SpD),
    .ColW   (SpW),
    .PwrSegs(Segs)
  ) u_sp (
    .clk_i  (clk),
    .rst_ni (rst_ni),
    .en_i   (sp_en),
    .we_i   (sp_we),
    .be_i   (1'b1),
    .addr_i (sp_addr),
    .wdata_i(sp_wdata),
    .rdata_o(sp_rdata),
    .ret_i  (sp_ret),
    .pd_i   (sp_pd)
  );

  axl_ram_1r1w #(
    .Width  (TpW),
    .Depth  (TpD),
    .ColW   (TpW),
    .PwrSegs(Segs)
  ) u_tp (
    .clk_i  (clk),
    .rst_ni (rst_ni),
    .re_i   (tp_re),
    .raddr_i(tp_raddr),
    .rdata_o(tp_rdata),
    .we_i   (tp_we),
    .wbe_i  (1'b1),
    .waddr_i(tp_waddr),
    .wdata_i(tp_wdata),
    .ret_i  (tp_ret),
    .pd_i   (tp_pd)
  );

  function automatic logic [SpW-1:0] rnd_sp();
    return {$urandom, $urandom, $urandom};
  endfunction

  function automatic logic [TpW-1:0] rnd_tp();
    return {$urandom, $urandom};
  endfunction

  task automatic idle();
    sp_en = 1'b0;
    sp_we = 1'b0;
    tp_re = 1'b0;
    tp_we = 1'b0;
  endtask

  // One write of each RAM (same cycle)
  task automatic write(int unsigned sa, logic [SpW-1:0] sd, int unsigned ta, logic [TpW-1:0] td);
    sp_en    = 1'b1;
    sp_we    = 1'b1;
    sp_addr  = sa[$clog2(SpD)-1:0];
    sp_wdata = sd;
    tp_we    = 1'b1;
    tp_waddr = ta[$clog2(TpD)-1:0];
    tp_wdata = td;
    @(posedge clk);
    #0.1ns;
    sp_model[sa] = sd;
    tp_model[ta] = td;
    idle();
  endtask

  // One read of each RAM; data of the cycle after
  task automatic read(int unsigned sa, int unsigned ta, output logic [SpW-1:0] sd,
                      output logic [TpW-1:0] td);
    sp_en    = 1'b1;
    sp_we    = 1'b0;
    sp_addr  = sa[$clog2(SpD)-1:0];
    tp_re    = 1'b1;
    tp_raddr = ta[$clog2(TpD)-1:0];
    @(posedge clk);
    #0.1ns;
    idle();
    sd = sp_rdata;
    td = tp_rdata;
  endtask

  // Random accesses to every segment but seg, checked against the models
  task automatic traffic(int unsigned seg);
    logic [SpW-1:0] sd;
    logic [TpW-1:0] td;
    int unsigned    sa;
    int unsigned    ta;
    for (int n = 0; n < int'(Busy); n++) begin
      sa = (((seg + 1 + ($urandom % (Segs - 1))) % Segs) * (SpD / Segs)) + $urandom % (SpD / Segs);
      ta = (((seg + 1 + ($urandom % (Segs - 1))) % Segs) * (TpD / Segs)) + $urandom % (TpD / Segs);
      if ($urandom % 2) begin
        write(sa, rnd_sp(), ta, rnd_tp());
      end else begin
        read(sa, ta, sd, td);
        if (sd !== sp_model[sa])
          fail($sformatf("sp word %0d read %h, expected %h", sa, sd, sp_model[sa]));
        if (td !== tp_model[ta])
          fail($sformatf("1r1w word %0d read %h, expected %h", ta, td, tp_model[ta]));
      end
    end
  endtask

  // Read every word of segment seg: count the words that differ from the models
  task automatic check_seg(int unsigned seg, output int unsigned sp_diff,
                           output int unsigned tp_diff);
    logic [SpW-1:0] sd;
    logic [TpW-1:0] td;
    sp_diff = 0;
    tp_diff = 0;
    for (int unsigned i = 0; i < SpD / Segs; i++) begin
      read(seg * (SpD / Segs) + i, seg * (TpD / Segs) + (i % (TpD / Segs)), sd, td);
      if (sd !== sp_model[seg*(SpD/Segs)+i]) sp_diff++;
      if ((i < TpD / Segs) && (td !== tp_model[seg*(TpD/Segs)+i])) tp_diff++;
    end
  endtask

  initial begin : run
    int unsigned sp_diff;
    int unsigned tp_diff;
    errors = 0;
    cycle  = 0;
    sp_ret = '0;
    sp_pd  = '0;
    tp_ret = '0;
    tp_pd  = '0;
    idle();
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    #0.1ns rst_ni = 1'b1;
    for (int unsigned i = 0; i < SpD; i++) begin
      write(i, rnd_sp(), i % TpD, rnd_tp());
    end
    for (int unsigned seg = 0; seg < Segs; seg++) begin
      // retention: contents kept
      sp_ret[seg] = 1'b1;
      tp_ret[seg] = 1'b1;
      traffic(seg);
      sp_ret[seg] = 1'b0;
      tp_ret[seg] = 1'b0;
      @(posedge clk);
      check_seg(seg, sp_diff, tp_diff);
      if (sp_diff != 0 || tp_diff != 0) begin
        fail($sformatf(
             "segment %0d after retention: %0d and %0d words changed", seg, sp_diff, tp_diff));
      end
      // power-down: contents lost
      sp_pd[seg] = 1'b1;
      tp_pd[seg] = 1'b1;
      traffic(seg);
      sp_pd[seg] = 1'b0;
      tp_pd[seg] = 1'b0;
      @(posedge clk);
      check_seg(seg, sp_diff, tp_diff);
`ifndef AXL_ASAP7
      if (real'(sp_diff) < LostMin * real'(SpD / Segs) ||
          real'(tp_diff) < LostMin * real'(TpD / Segs)) begin
        fail($sformatf(
             "segment %0d after power-down: only %0d and %0d words lost", seg, sp_diff, tp_diff));
      end
`endif
      // written again, then the whole array compared
      for (int unsigned i = 0; i < SpD / Segs; i++) begin
        write(seg * (SpD / Segs) + i, rnd_sp(), seg * (TpD / Segs) + (i % (TpD / Segs)), rnd_tp());
      end
      for (int unsigned s = 0; s < Segs; s++) begin
        check_seg(s, sp_diff, tp_diff);
        if (sp_diff != 0 || tp_diff != 0) begin
          fail($sformatf(
               "segment %0d after segment %0d was switched: %0d and %0d words differ",
               s,
               seg,
               sp_diff,
               tp_diff
               ));
        end
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_axl_ram_pwr");
    end else begin
      $display("TEST FAILED tb_axl_ram_pwr: %0d errors", errors);
    end
    $finish;
  end

  initial begin : watchdog
    wait (cycle >= Watchdog);
    $display("TEST FAILED tb_axl_ram_pwr: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
