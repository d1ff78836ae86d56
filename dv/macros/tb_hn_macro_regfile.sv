// Simulation model of a platform register file, one read and one write port with a bit mask.
module tb_hn_macro_regfile #(
    parameter int unsigned Words = 128,
    parameter int unsigned Bits = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [ Bits-1:0] rdata_out,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [ Bits-1:0] wdata_in,
    input  logic [ Bits-1:0] wmask_in
);

  logic [Bits-1:0] mem[Words];

  // WRITE
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < Words; word++) mem[word] <= 'x;
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // READ
  // The macro's two clocks are independent, so the bits of a word that are written at
  // the edge that reads it read as unknown, and other bits read as stored. Both clocks
  // are taken as one here. Read data of a cycle without ren_in is undefined.
  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      if ((wclk === 1'b1) && (wen_in === 1'b1) && (waddr_in == raddr_in)) begin
        rdata_out <= (mem[raddr_in] & ~wmask_in) | ({Bits{1'bx}} & wmask_in);
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
