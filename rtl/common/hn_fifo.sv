// Synchronous FIFO with valid/ready on both sides.
module hn_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 2,
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned LevelW = $clog2(Depth + 1),
    localparam int unsigned ReadDepth = 1 << PtrW
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  logic [Width-1:0]  push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output logic [Width-1:0]  pop_data_o,
    output logic [LevelW-1:0] level_o
);
  `include "hn_assert.svh"
  `include "hn_ram_view.svh"

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [LevelW-1:0] level_q;
  logic push;
  logic pop;

  assign push_ready_o = (level_q != LevelW'(Depth));
  assign pop_valid_o = (level_q != '0);
  assign level_o = level_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      level_q  <= '0;
    end else if (clear_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push && !pop) level_q <= level_q + 1'b1;
      else if (pop && !push) level_q <= level_q - 1'b1;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_ptr_q] <= push_data_i;
  end

  // READ
  // Pointer values past the last entry read the entry half the range lower, so
  // every value reads a real entry and no compare sits in front of the mux.
  if (ReadDepth != Depth) begin : g_read_view
    logic [Width-1:0] read_view[ReadDepth];

    always_comb begin
      for (int entry = 0; entry < ReadDepth; entry++) begin
        read_view[entry] = mem_q[PtrW'(read_view_source(entry, Depth, ReadDepth))];
      end
    end

    assign pop_data_o = read_view[rd_ptr_q];
  end else begin : g_read
    assign pop_data_o = mem_q[rd_ptr_q];
  end

  `HN_ASSERT(level_in_range_a, level_q <= LevelW'(Depth))
  `HN_ASSERT(ptrs_in_range_a, (32'(rd_ptr_q) < Depth) && (32'(wr_ptr_q) < Depth))
  `HN_ASSERT(no_push_when_full_a, push_valid_i && !push_ready_o |-> !push)
  `HN_ASSERT_KNOWN(pop_valid_known_a, pop_valid_o)
  `HN_ASSERT(pop_data_known_a, pop_valid_o |-> !$isunknown(pop_data_o))

endmodule
