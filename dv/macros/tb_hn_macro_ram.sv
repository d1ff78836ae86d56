// Simulation model of a one-port platform memory macro without a write mask.
module tb_hn_macro_ram #(
    parameter int unsigned Words = 256,
    parameter int unsigned Bits = 32,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [ Bits-1:0] wd_in,
    output logic [ Bits-1:0] rd_out
);

  logic [Bits-1:0] mem[Words];

  // An enabled cycle reads the word at addr_in as it was before the edge, so a write
  // cycle returns the old word. Read data of a cycle without ce_in is undefined. An
  // unknown control or address corrupts the whole array. The RTL asserts known
  // controls outside reset.
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      for (int word = 0; word < Words; word++) mem[word] <= 'x;
      rd_out <= 'x;
    end else if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
