// -----------------------------------------------------------------------------------------------
// axl_assert.svh -- assertion macros of Axial-L2C.
// Function : concurrent assertions on the core clock with the active-low reset as disable, and
//            elaboration-time parameter checks. Compiled out under SYNTHESIS.
// Usage    : `AXL_ASSERT(name, property_expr, clk, rst_n)
//            `AXL_ASSERT_KNOWN(name, signal, clk, rst_n)   no X or Z while out of reset
//            `AXL_ASSERT_ONEHOT0(name, vector, clk, rst_n) at most one bit set
//            `AXL_ELAB_CHECK(name, condition, "message")   inside a module, outside processes
// -----------------------------------------------------------------------------------------------
`ifndef AXL_ASSERT_SVH
`define AXL_ASSERT_SVH

`ifndef SYNTHESIS
`define AXL_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");
`define AXL_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed: unknown value", `"name`");
`define AXL_ASSERT_ONEHOT0(name, vec, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(vec)) \
    else $error("assertion %s failed: more than one bit set", `"name`");
`define AXL_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define AXL_ASSERT(name, prop, clk, rst_n)
`define AXL_ASSERT_KNOWN(name, sig, clk, rst_n)
`define AXL_ASSERT_ONEHOT0(name, vec, clk, rst_n)
`define AXL_COVER(name, prop, clk, rst_n)
`endif

// Elaboration-time check: a generate-if with $error stops elaboration in every tool.
`define AXL_ELAB_CHECK(name, cond, msg) \
  if (!(cond)) begin : name \
    $error(msg); \
  end
`endif
