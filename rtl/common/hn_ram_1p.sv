// One-port RAM wrapper with dword write enables and a registered read.
module hn_ram_1p #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    parameter int unsigned Lanes = 1,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1,
    localparam int unsigned LaneW = Width / Lanes
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Lanes-1:0] wmask_i,
    output logic [Width-1:0] rdata_o
);
  `include "hn_assert.svh"

  // Behavioral array. Arrays over 4,096 bits map to the platform macros in the layout
  // flow, one macro column per write lane, because the macros have no write mask.
  logic [Width-1:0] mem_q[Words];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (wmask_i[lane]) mem_q[addr_i][lane*LaneW+:LaneW] <= wdata_i[lane*LaneW+:LaneW];
      end
    end
    if (req_i && !we_i) rdata_q <= mem_q[addr_i];
  end

  assign rdata_o = rdata_q;

  `HN_ASSERT(addr_in_range_a, req_i |-> (32'(addr_i) < Words))
  `HN_ASSERT_KNOWN(req_known_a, req_i)

endmodule
