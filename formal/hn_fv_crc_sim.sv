// Line guard step property as a concurrent assertion for simulation.
module hn_fv_crc_sim
  import hn_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [        15:0] crc_i,
    input logic [LineBits-1:0] line_i,
    input logic [        15:0] crc_line_i  // the step under test
);
  `include "hn_assert.svh"

  localparam logic [15:0] GuardPoly = 16'h8BB7;

  function automatic logic [15:0] serial(input logic [15:0] crc, input logic [LineBits-1:0] line);
    logic [15:0] c;
    c = crc;
    for (int b = 0; b < LineBits / 8; b++) begin
      for (int i = 7; i >= 0; i--)
      c = {c[14:0], 1'b0} ^ ((c[15] ^ line[8*b+i]) ? GuardPoly : 16'h0);
    end
    return c;
  endfunction

  `HN_ASSERT(crc_line_a, crc_line_i == serial(crc_i, line_i))

endmodule
