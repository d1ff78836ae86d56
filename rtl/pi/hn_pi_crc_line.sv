// Guard CRC of one buffer line from a given register value, as one XOR network.
module hn_pi_crc_line
  import hn_pkg::*;
  import hn_pi_pkg::*;
(
    input  logic [        15:0] crc_i,
    input  logic [LineBits-1:0] line_i,
    output logic [        15:0] crc_o
);
  // Register part after 256 bits, and the part each line bit adds
  localparam logic [15:0][15:0] StateRows = crc_state_matrix(PiCrcPoly, LineBits);
  localparam logic [15:0][LineBits-1:0] DataRows = crc_data_matrix(PiCrcPoly);

  always_comb begin
    for (int unsigned out_bit = 0; out_bit < 16; out_bit++) begin
      crc_o[out_bit] = (^(StateRows[out_bit] & crc_i)) ^ (^(DataRows[out_bit] & line_i));
    end
  end

endmodule
