// Clocked checks of one expression, the form the proof flow accepts.
`ifndef HN_FV_ASSERT_SVH
`define HN_FV_ASSERT_SVH

`define HN_FV_ASSERT(name, expr) \
  name: assert property (@(posedge clk_i) (expr));

`define HN_FV_ASSUME(name, expr) \
  name: assume property (@(posedge clk_i) (expr));

`define HN_FV_COVER(name, expr) \
  name: cover property (@(posedge clk_i) (expr));

// A proof split into groups proves the checks of one group and takes every
// other check as held in all earlier cycles, so each group's induction still
// rests only on earlier cycles. Group 0 proves everything at once. The proof
// flow checks a clocked assertion one step late, so a check of the cycle
// before would meet the assertion it serves in the same step. The other
// groups are therefore taken two cycles back.
`ifndef HN_FV_GROUP
`define HN_FV_GROUP 0
`endif

`define HN_FV_PROVE(group, name, expr) \
  if ((`HN_FV_GROUP == 0) || (`HN_FV_GROUP == (group))) begin : name``_g \
    name: assert property (@(posedge clk_i) (expr)); \
  end else begin : name``_h \
    name: assume property (@(posedge clk_i) (first_q || $past(first_q) || $past(expr, 2))); \
  end

`endif
