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

  // Entries stay where they were written and the pointers pick them, so the
  // output ready steers only the pointers and the output mux. The free entry at
  // the write pointer loads every cycle, which keeps the input valid off the
  // data enables.
  logic [1:0] valid_q;
  logic wr_q;
  logic rd_q;
  logic [Width-1:0] entry_q[2];
  logic in_go;
  logic out_go;

  assign in_ready_o = !(&valid_q) && rst_ni;
  assign out_valid_o = |valid_q;
  assign out_data_o = entry_q[rd_q];
  assign in_go = in_valid_i && in_ready_o;
  assign out_go = out_valid_o && out_ready_i;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      wr_q <= 1'b0;
      rd_q <= 1'b0;
    end else begin
      if (in_go) wr_q <= !wr_q;
      if (out_go) rd_q <= !rd_q;
      for (int i = 0; i < 2; i++) begin
        if (in_go && (wr_q == 1'(i))) valid_q[i] <= 1'b1;
        else if (out_go && (rd_q == 1'(i))) valid_q[i] <= 1'b0;
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 2; i++) begin
      if (!valid_q[i] && (wr_q == 1'(i))) entry_q[i] <= in_data_i;
    end
  end

  `HN_ASSERT(head_valid_a, out_valid_o |-> valid_q[rd_q])
  `HN_ASSERT(order_a, (valid_q == 2'b01) |-> !rd_q && wr_q)
  `HN_ASSERT_STABLE(out_stable_a, out_valid_o, out_ready_i, out_data_o)

endmodule
