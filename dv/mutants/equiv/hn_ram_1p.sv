// Port shell of the one-port RAM wrapper, a black box in the mutant equivalence proofs.
(* blackbox *)
module hn_ram_1p #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 32,
    parameter  int unsigned Lanes = 1,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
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
endmodule
