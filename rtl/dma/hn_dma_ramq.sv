// First-in first-out queue held in a two-port RAM, with the head in the RAM's read register.
module hn_dma_ramq #(
    parameter  int unsigned Width = 256,
    parameter  int unsigned Depth = 8,
    localparam int unsigned PtrW  = $clog2(Depth),
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [Width-1:0] push_data_i,
    output logic             pop_valid_o,
    input  logic             pop_i,
    output logic [Width-1:0] pop_data_o,
    output logic [ CntW-1:0] level_o
);
  `include "hn_assert.svh"

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CntW-1:0] stored_q;  // written and not yet read out
  logic head_valid_q;
  logic fetch;

  // The RAM is read whenever the head register is free or leaves this cycle.
  assign fetch = (stored_q != '0) && (!head_valid_q || pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_i) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (fetch) rd_ptr_q <= rd_ptr_q + 1'b1;
      stored_q <= stored_q + CntW'(push_i) - CntW'(fetch);
      if (fetch) head_valid_q <= 1'b1;
      else if (pop_i) head_valid_q <= 1'b0;
    end
  end

  hn_ram_1r1w #(
      .Words(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .wmask_i(1'b1),
      .re_i   (fetch),
      .raddr_i(rd_ptr_q),
      .rdata_o(pop_data_o)
  );

  assign pop_valid_o = head_valid_q;
  assign level_o = stored_q + CntW'(head_valid_q);

  `HN_ASSERT(no_overflow_a, push_i |-> (stored_q < CntW'(Depth)))
  `HN_ASSERT(pop_when_valid_a, pop_i |-> head_valid_q)

endmodule
