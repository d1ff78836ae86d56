// Port shell of the two-port RAM wrapper, a black box in the mutant equivalence proofs.
(* blackbox *)
module hn_ram_1r1w #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 32,
    parameter  int unsigned Lanes = 1,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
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
endmodule
