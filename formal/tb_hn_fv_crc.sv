// Random and walking inputs on the line guard step harness, and the check value of the guard.
module tb_hn_fv_crc;
  import hn_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam logic [15:0] GuardPoly = 16'h8BB7;
  localparam string CheckString = "123456789";
  localparam logic [15:0] CheckValue = 16'hD0DB;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [15:0] crc = '0;
  logic [LineBits-1:0] line = '0;
  int errors = 0;

  always #5 clk_i = !clk_i;

  hn_fv_crc u_fv (
      .clk_i (clk_i),
      .crc_i (crc),
      .line_i(line)
  );

  hn_fv_crc_sim u_sim (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .crc_i     (crc),
      .line_i    (line),
      .crc_line_i(u_fv.crc_line)
  );

  function automatic logic [15:0] serial_bytes(input string s);
    logic [15:0] c;
    c = '0;
    for (int k = 0; k < s.len(); k++) begin
      for (int i = 7; i >= 0; i--) c = {c[14:0], 1'b0} ^ ((c[15] ^ s[k][i]) ? GuardPoly : 16'h0);
    end
    return c;
  endfunction

  task automatic step(input logic [15:0] state, input logic [LineBits-1:0] data);
    crc  = state;
    line = data;
    @(negedge clk_i);
  endtask

  initial begin
    logic [LineBits-1:0] check_line;
    repeat (2) @(negedge clk_i);
    rst_ni = 1'b1;

    // check value, bit-serial and through the line step behind 23 zero bytes, which leave a
    // zero state unchanged
    if (serial_bytes(CheckString) != CheckValue) begin
      errors++;
      $error("tb_hn_fv_crc: bit-serial CRC of \"%s\" is %h", CheckString, serial_bytes(CheckString
             ));
    end
    check_line = '0;
    for (int k = 0; k < CheckString.len(); k++)
    check_line[8*(LineBits/8-CheckString.len()+k)+:8] = CheckString[k];
    step('0, check_line);
    crc = '0;
    #1;
    if (u_fv.crc_line != CheckValue) begin
      errors++;
      $error("tb_hn_fv_crc: line step of \"%s\" is %h", CheckString, u_fv.crc_line);
    end

    // each input bit alone, then all ones and zeros
    for (int i = 0; i < 16; i++) step(16'h1 << i, '0);
    for (int i = 0; i < LineBits; i++) step('0, LineBits'(1) << i);
    step('1, '1);
    step('1, '0);
    step('0, '1);
    step('0, '0);

    // random states and lines
    repeat (Cycles) step(16'($urandom()), {8{$urandom()}});

    if (errors != 0) $fatal(1, "tb_hn_fv_crc: %0d errors", errors);
    $display("tb_hn_fv_crc: %0d lines checked", Cycles + LineBits + 20);
    $display("PASS");
    $finish;
  end

endmodule
