// Assertion macros shared by every module.
`ifndef HN_ASSERT_SVH
`define HN_ASSERT_SVH

// Concurrent checks on clk_i, disabled while rst_ni is low. Synthesis sees nothing.
`ifndef SYNTHESIS
`define HN_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

`define HN_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s unknown", `"name`");

// A valid/ready source keeps its offer and its payload until taken
`define HN_ASSERT_STABLE(name, valid, ready, data) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready) |=> (valid) && $stable(data))) \
    else $error("%m: %s dropped or changed", `"name`");

`define HN_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define HN_ASSERT(name, prop)
`define HN_ASSERT_KNOWN(name, sig)
`define HN_ASSERT_STABLE(name, valid, ready, data)
`define HN_COVER(name, prop)
`endif

`endif
