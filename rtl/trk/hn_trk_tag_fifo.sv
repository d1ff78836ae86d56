// Free-tag queue in a 1R1W RAM with a two-entry output buffer.
module hn_trk_tag_fifo #(
    parameter  int unsigned Width  = 16,
    parameter  int unsigned Depth  = 64,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              push_i,
    input  logic [ Width-1:0] push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output logic [ Width-1:0] pop_data_o,
    output logic [CountW-1:0] count_o
);
  `include "hn_assert.svh"

  localparam int unsigned BufDepth = 4;
  localparam int unsigned BufLevelW = $clog2(BufDepth + 1);

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] stored_q;  // in the RAM, read not yet issued
  logic read_pending_q;
  logic [BufLevelW-1:0] buf_level;
  logic [Width-1:0] ram_rdata;
  logic read;
  logic [BufLevelW:0] buf_after;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // READ ISSUE
  // A read is issued without looking at this cycle's pop, which keeps the pop
  // handshake out of the counters. The buffer is deep enough to still give
  // one tag a cycle.
  assign buf_after = (BufLevelW + 1)'(buf_level) + (BufLevelW + 1)'(read_pending_q);
  assign read = (stored_q != '0) && (buf_after < (BufLevelW + 1)'(BufDepth)) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (push_i) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (read) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push_i && !read) stored_q <= stored_q + 1'b1;
      else if (read && !push_i) stored_q <= stored_q - 1'b1;
      read_pending_q <= read;
    end
  end

  hn_ram_1r1w #(
      .Words(Depth),
      .Width(Width),
      .Lanes(1)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_i && !clear_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .wmask_i(1'b1),
      .re_i   (read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // OUTPUT BUFFER
  logic buf_push_ready;

  hn_fifo #(
      .Width(Width),
      .Depth(BufDepth)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(read_pending_q),
      .push_ready_o(buf_push_ready),
      .push_data_i (ram_rdata),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data_o),
      .level_o     (buf_level)
  );

  assign count_o = stored_q + CountW'(read_pending_q) + CountW'(buf_level);

  // offers waiting for their ready
  logic pop_held;

  assign pop_held = pop_valid_o && !pop_ready_i && !clear_i;

  `HN_ASSERT(push_not_full_a, push_i && !clear_i |-> (stored_q < CountW'(Depth)) || read)
  `HN_ASSERT(count_in_range_a, count_o <= CountW'(Depth))
  `HN_ASSERT(buf_has_room_a, read_pending_q |-> buf_push_ready)
  `HN_ASSERT(pop_stable_a, pop_held |=> clear_i || (pop_valid_o && $stable(pop_data_o)))

endmodule
