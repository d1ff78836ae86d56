// Proof harness of the line guard step against a bit-serial CRC.
module hn_fv_crc
  import hn_pkg::*;
(
    input logic                clk_i,
    input logic [        15:0] crc_i,
    input logic [LineBits-1:0] line_i
);
  `include "hn_fv_assert.svh"

  localparam logic [15:0] GuardPoly = 16'h8BB7;

  logic [15:0] crc_line;
  logic [15:0] crc_serial;

  hn_pi_crc_line u_line (
      .crc_i (crc_i),
      .line_i(line_i),
      .crc_o (crc_line)
  );

  // BIT-SERIAL REFERENCE
  // Bytes 0 to 31 in order, the most significant bit of each byte first
  always_comb begin
    crc_serial = crc_i;
    for (int b = 0; b < LineBits / 8; b++) begin
      for (int i = 7; i >= 0; i--) begin
        crc_serial = {crc_serial[14:0], 1'b0} ^
                     ((crc_serial[15] ^ line_i[8*b+i]) ? GuardPoly : 16'h0);
      end
    end
  end

  // Both sides are wide XOR networks, which a SAT solver cannot prove equal in useful time. The
  // proof therefore collapses the miter into BDDs, where each check becomes the constant 0, and a
  // second engine finds the counterexample of a wrong step by SAT. One check per state bit keeps
  // each BDD small.
  for (genvar o = 0; o < 16; o++) begin : g_bit
    `HN_FV_ASSERT(crc_line_a, crc_line[o] == crc_serial[o])
  end

endmodule
