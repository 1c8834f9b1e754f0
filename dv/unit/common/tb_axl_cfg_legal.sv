// -----------------------------------------------------------------------------------------------
// tb_axl_cfg_legal -- self-checking test of the configuration legality function.
// Function : the three shipped presets are legal; around the smallest way (Partition control
//            chapter, Way partitioning: every way, capacity / ways, spans at least 4 KiB, so
//            that the scratchpad window's edges lie on 4 KiB boundaries): 16 KiB with 4 ways
//            (4 KiB ways) and 64 KiB with 16 ways are legal, 16 KiB with 16 or 8 ways and 32 KiB
//            with 16 ways are not; and a few other limits of the architecture (Parameters and
//            configurations): three banks, 32 ways, 8 KiB, 2 MiB. Expected verdicts are typed
//            from the specification, never taken from the function. (The tag field limit gives
//            the same way bound, so these verdicts held before the rule was written out.)
// Result   : TEST PASSED tb_axl_cfg_legal / TEST FAILED tb_axl_cfg_legal: reason.
// -----------------------------------------------------------------------------------------------
module tb_axl_cfg_legal
  import axl_pkg::*;
;

  int errors;

  // The Controller preset with a given bank, way and set count
  function automatic axl_cfg_t shape(int unsigned banks, int unsigned ways, int unsigned sets);
    axl_cfg_t c;
    c               = AXL_CFG_CONTROLLER;
    c.num_banks     = banks;
    c.num_ways      = ways;
    c.sets_per_bank = sets;
    return c;
  endfunction

  task automatic expect_legal(axl_cfg_t c, bit exp, string what);
    bit got;
    got = axl_cfg_legal(c);
    if (got != exp) begin
      errors++;
      $display("ERROR: %s (%0d banks x %0d ways x %0d sets, %0d bytes): legal %0d, expected %0d",
               what, c.num_banks, c.num_ways, c.sets_per_bank, axl_capacity(c), got, exp);
    end
  endtask

  initial begin : main
    errors = 0;
    expect_legal(AXL_CFG_GATEWAY, 1'b1, "Gateway preset");
    expect_legal(AXL_CFG_CONTROLLER, 1'b1, "Controller preset");
    expect_legal(AXL_CFG_MIDPOINT, 1'b1, "Midpoint preset");
    expect_legal(shape(1, 4, 64), 1'b1, "16 KiB, 4 ways of 4 KiB");
    expect_legal(shape(1, 16, 64), 1'b1, "64 KiB, 16 ways of 4 KiB");
    expect_legal(shape(1, 16, 16), 1'b0, "16 KiB, 16 ways of 1 KiB");
    expect_legal(shape(1, 8, 32), 1'b0, "16 KiB, 8 ways of 2 KiB");
    expect_legal(shape(2, 16, 16), 1'b0, "32 KiB, 16 ways of 2 KiB");
    expect_legal(shape(4, 16, 16), 1'b1, "64 KiB over 4 banks, 16 ways of 4 KiB");
    expect_legal(shape(3, 4, 64), 1'b0, "three banks");
    expect_legal(shape(1, 32, 64), 1'b0, "32 ways");
    expect_legal(shape(1, 2, 64), 1'b0, "8 KiB");
    expect_legal(shape(4, 16, 512), 1'b0, "2 MiB");
    if (errors == 0) begin
      $display("TEST PASSED tb_axl_cfg_legal");
    end else begin
      $display("TEST FAILED tb_axl_cfg_legal: %0d wrong verdicts", errors);
    end
    $finish;
  end

endmodule
