// Two-entry register slice, registered on both valid and ready.
module hn_mport_slice #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);
  `include "hn_assert.svh"

  logic main_valid_q;
  logic skid_valid_q;
  logic [Width-1:0] main_q;
  logic [Width-1:0] skid_q;
  logic in_go;
  logic out_go;

  assign in_ready_o = !skid_valid_q && rst_ni;
  assign out_valid_o = main_valid_q;
  assign out_data_o = main_q;
  assign in_go = in_valid_i && in_ready_o;
  assign out_go = main_valid_q && out_ready_i;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_go || !main_valid_q) begin
        main_valid_q <= skid_valid_q || in_go;
        skid_valid_q <= 1'b0;
      end else if (in_go) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (out_go || !main_valid_q) begin
      main_q <= skid_valid_q ? skid_q : in_data_i;
    end
    if (in_go && main_valid_q && !out_go) skid_q <= in_data_i;
  end

  `HN_ASSERT(skid_only_when_full_a, skid_valid_q |-> main_valid_q)
  `HN_ASSERT_STABLE(out_stable_a, out_valid_o, out_ready_i, out_data_o)

endmodule
