// Clocked checks of one expression, the form the proof flow accepts.
`ifndef HN_FV_ASSERT_SVH
`define HN_FV_ASSERT_SVH

`define HN_FV_ASSERT(name, expr) \
  name: assert property (@(posedge clk_i) (expr));

`define HN_FV_ASSUME(name, expr) \
  name: assume property (@(posedge clk_i) (expr));

`define HN_FV_COVER(name, expr) \
  name: cover property (@(posedge clk_i) (expr));

`endif
