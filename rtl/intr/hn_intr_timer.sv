// Aggregation tick and the end tick of each vector's timer.
module hn_intr_timer
  import hn_pkg::*;
#(
    parameter int unsigned TickW = 16
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [15:0] prescale_i,

    // Timer start of an entry op
    input logic            arm_i,
    input logic [VecW-1:0] arm_vec_i,
    input logic [     7:0] arm_time_i,

    // Sweep read, answered in the next cycle
    input  logic            read_i,
    input  logic [VecW-1:0] read_vec_i,
    output logic            done_o
);
  `include "hn_assert.svh"

  // ---------------------------------------------------------------------------
  // TICK
  // ---------------------------------------------------------------------------
  // A prescale of 0 stops the tick.
  logic [15:0] prescale_q;
  logic [TickW-1:0] tick_q;
  logic tick;

  assign tick = (prescale_i != '0) && ((prescale_q + 1'b1) >= prescale_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      tick_q <= '0;
    end else if (tick) begin
      prescale_q <= '0;
      tick_q <= tick_q + 1'b1;
    end else if (prescale_i != '0) begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // END TICKS
  // ---------------------------------------------------------------------------
  logic [TickW-1:0] end_rdata;

  hn_ram_1r1w #(
      .Words(NumVectors),
      .Width(TickW)
  ) u_end_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (arm_i),
      .waddr_i(arm_vec_i),
      .wdata_i(tick_q + TickW'(arm_time_i)),
      .wmask_i(1'b1),
      .re_i   (read_i),
      .raddr_i(read_vec_i),
      .rdata_o(end_rdata)
  );

  // The end tick is reached when the wrapping difference of the tick and the
  // end tick is not negative. Its sign takes the borrow of the low bits from a
  // prefix network, because a plain subtract was built as a ripple chain.
  function automatic logic tick_reached(input logic [TickW-1:0] now,
                                        input logic [TickW-1:0] due_at);
    logic [TickW-2:0] borrow;
    logic [TickW-2:0] pass;
    borrow = ~now[TickW-2:0] & due_at[TickW-2:0];
    pass   = ~(now[TickW-2:0] ^ due_at[TickW-2:0]);
    for (int span = 1; span < int'(TickW) - 1; span = span * 2) begin
      for (int i = int'(TickW) - 2; i >= span; i--) begin
        borrow[i] = borrow[i] | (pass[i] & borrow[i-span]);
        pass[i]   = pass[i] & pass[i-span];
      end
    end
    return !(now[TickW-1] ^ due_at[TickW-1] ^ borrow[TickW-2]);
  endfunction

  // The tick count wraps, so the end tick counts as reached for half the range
  assign done_o = tick_reached(tick_q, end_rdata);

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= 1'b0;
    else read_q <= read_i;
  end

  `HN_ASSERT(done_a, read_q && !$isunknown(end_rdata) |-> (done_o == ($signed
                     (TickW'(tick_q - end_rdata)) >= 0)))

endmodule
