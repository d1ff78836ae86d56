// Sequential table initializer of a pipe, one entry a cycle after reset or clear.
module hn_qctx_init
  import hn_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            clear_i,    // controller reset pulse
    input  logic            drained_i,  // no op left in stages B and C
    output logic            waiting_o,  // an initialization is due, ops are held
    output logic            start_o,
    output logic            busy_o,
    output logic [QidW-1:0] idx_o
);
  `include "hn_assert.svh"

  logic req_q;
  logic busy_q;
  logic [QidW-1:0] idx_q;

  // Ops already in the pipe finish first, so none writes after the clear
  assign start_o = req_q && drained_i && !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q  <= 1'b1;
      busy_q <= 1'b0;
      idx_q  <= '0;
    end else begin
      if (clear_i) req_q <= 1'b1;
      else if (start_o) req_q <= 1'b0;

      if (start_o) begin
        busy_q <= 1'b1;
        idx_q  <= '0;
      end else if (busy_q) begin
        idx_q <= idx_q + 1'b1;
        if (idx_q == QidW'(NumQueues - 1)) busy_q <= 1'b0;
      end
    end
  end

  assign waiting_o = req_q;
  assign busy_o = busy_q;
  assign idx_o = idx_q;

  `HN_ASSERT(idx_in_range_a, busy_q |-> 32'(idx_q) < NumQueues)
  `HN_ASSERT(busy_only_drained_a, busy_q |-> drained_i)

endmodule
