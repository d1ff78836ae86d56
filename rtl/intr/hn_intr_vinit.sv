// Ranged vector initializer started by an accepted partition commit.
module hn_intr_vinit
  import hn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_ok_i, // table port and message reads are quiet

    input  logic      vinit_valid_i,
    output logic      vinit_ready_o,
    input  hn_vinit_t vinit_i,
    output logic      vinit_busy_o,

    // Vector cleared in this cycle
    output logic            active_o,
    output logic [VecW-1:0] vec_o
);
  `include "hn_assert.svh"

  logic busy_q;
  logic [VecW-1:0] vec_q;
  logic [PartCountW-1:0] left_q;  // vectors still to clear, the current one included
  logic take;

  assign vinit_ready_o = !busy_q && start_ok_i;
  assign take = vinit_valid_i && vinit_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      vec_q  <= '0;
      left_q <= '0;
    end else if (take) begin
      busy_q <= (vinit_i.count != '0);
      vec_q  <= vinit_i.first;
      left_q <= vinit_i.count;
    end else if (busy_q) begin
      vec_q  <= vec_q + 1'b1;
      left_q <= left_q - 1'b1;
      if (left_q == PartCountW'(1)) busy_q <= 1'b0;
    end
  end

  assign active_o = busy_q;
  assign vec_o = vec_q;
  assign vinit_busy_o = busy_q;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^vinit_i.fn;

  `HN_ASSERT_STABLE(vinit_stable_a, vinit_valid_i, vinit_ready_o, vinit_i)
  `HN_ASSERT(vinit_in_range_a,
             vinit_valid_i |-> (32'(vinit_i.first) + 32'(vinit_i.count) <= NumVectors))
  `HN_ASSERT(vinit_vec_in_range_a, busy_q |-> (32'(vec_q) < NumVectors))
  `HN_COVER(vinit_empty_c, take && (vinit_i.count == '0))

endmodule
