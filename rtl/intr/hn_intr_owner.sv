// Owning function of the vector of an aggregation op, found by comparing the partition ranges.
module hn_intr_owner
  import hn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input hn_part_t   [NumFunctions-1:0] part_i,
    input hn_fn_cfg_t [NumFunctions-1:0] fn_cfg_i,

    // Stage 0
    input  logic [VecW-1:0] vec_i,
    output logic            first_o,     // vector 0 of its function
    output logic            time_zero_o, // its function's TIME is 0

    // Stage 1, the vector of the cycle before
    output hn_fn_t       fn_o,
    output logic         owned_o,
    output logic   [7:0] coal_thr_o,
    output logic   [7:0] coal_time_o
);
  `include "hn_assert.svh"

  localparam int unsigned OffsetW = VecW + 1;

  // RANGE COMPARE
  // The offset from a function's first vector wraps past the vector count when
  // the vector lies below it, so one compare covers both ends of the range.
  logic [NumFunctions-1:0] hit;
  logic [NumFunctions-1:0] at_first;
  logic [NumFunctions-1:0] time_zero;
  hn_fn_t fn;
  logic [7:0] coal_thr;
  logic [7:0] coal_time;

  // An unowned vector takes the settings of function 0
  always_comb begin
    fn = '0;
    coal_thr = '0;
    coal_time = '0;
    for (int f = 0; f < int'(NumFunctions); f++) begin
      logic [OffsetW-1:0] offset;
      offset = {1'b0, vec_i} - {1'b0, part_i[f].first_vec};
      hit[f] = (offset < OffsetW'(part_i[f].num_vec));
      at_first[f] = hit[f] && (offset == '0);
      time_zero[f] = hit[f] && (fn_cfg_i[f].coal_time == '0);
      fn |= hit[f] ? FnW'(f) : '0;
      coal_thr |= hit[f] ? fn_cfg_i[f].coal_thr : '0;
      coal_time |= hit[f] ? fn_cfg_i[f].coal_time : '0;
    end
    if (!(|hit)) begin
      coal_thr  = fn_cfg_i[0].coal_thr;
      coal_time = fn_cfg_i[0].coal_time;
    end
  end

  assign first_o = |at_first;
  assign time_zero_o = |time_zero;

  // STAGE 1
  // The settings are taken with the owner, so THR and TIME stay off the count
  // compare path, and a settings write reaches the ops a cycle later.
  hn_fn_t fn_q;
  logic owned_q;
  logic [7:0] coal_thr_q;
  logic [7:0] coal_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fn_q <= '0;
      owned_q <= 1'b0;
      coal_thr_q <= '0;
      coal_time_q <= '0;
    end else begin
      fn_q <= fn;
      owned_q <= |hit;
      coal_thr_q <= coal_thr;
      coal_time_q <= coal_time;
    end
  end

  assign fn_o = fn_q;
  assign owned_o = owned_q;
  assign coal_thr_o = coal_thr_q;
  assign coal_time_o = coal_time_q;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^{part_i, fn_cfg_i};

  `HN_ASSERT(ranges_apart_a, $onehot0(hit))

endmodule
