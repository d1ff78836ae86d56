// Two-port RAM wrapper, one read and one write port, registered read.
module hn_ram_1r1w #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    parameter int unsigned Lanes = 1,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1,
    localparam int unsigned LaneW = Width / Lanes
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Lanes-1:0] wmask_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);
  `include "hn_assert.svh"

  // A read of the word written in the same cycle returns the old contents. Callers
  // that need the new value forward it themselves.
  logic [Width-1:0] mem_q[Words];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (wmask_i[lane]) mem_q[waddr_i][lane*LaneW+:LaneW] <= wdata_i[lane*LaneW+:LaneW];
      end
    end
    if (re_i) rdata_q <= mem_q[raddr_i];
  end

  assign rdata_o = rdata_q;

  `HN_ASSERT(waddr_in_range_a, we_i |-> (32'(waddr_i) < Words))
  `HN_ASSERT(raddr_in_range_a, re_i |-> (32'(raddr_i) < Words))

endmodule
