// Reorder buffer of fetched SQ entries, filled in any order and read in slot order.
module hn_fetch_rob
  import hn_pkg::*;
  import hn_fetch_pkg::*;
#(
    parameter int unsigned Slots = 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // slots for a resolved claim, taken at the tail
    input  logic              alloc_i,
    input  logic [BatchW-1:0] alloc_count_i,
    output logic [ SlotW-1:0] base_o,
    output logic [   SlotW:0] used_o,

    // half-entry writes from the read data
    input logic                 wr_i,
    input logic [    SlotW-1:0] wr_slot_i,
    input logic                 wr_upper_i,
    input logic [MAxiDataW-1:0] wr_data_i,
    input logic                 wr_done_i,   // the entry is complete
    input logic                 wr_drop_i,
    input logic [      IdW-1:0] wr_id_i,

    // head entry
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [SqeBits-1:0] out_sqe_o,
    output logic               out_drop_o,
    output logic [    IdW-1:0] out_id_o
);
  `include "hn_assert.svh"

  localparam int unsigned PtrW = $clog2(Slots);

  logic [Slots-1:0] valid_q;
  logic [Slots-1:0] drop_q;
  logic [Slots-1:0][IdW-1:0] id_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [SlotW:0] used_q;
  logic out_valid_q;
  logic out_drop_q;
  logic [IdW-1:0] out_id_q;
  logic read;
  logic [PtrW-1:0] wr_ptr;

  assign wr_ptr = wr_slot_i[PtrW-1:0];
  assign read   = valid_q[head_q] && (!out_valid_q || out_ready_i) && !clear_i;

  // SLOT STATE
  // An allocation is added to the level a cycle late, because it arrives late
  // in its cycle. The claim side returns its promise for the slots in that
  // same later cycle, so the slots are never counted free.
  logic [BatchW-1:0] alloc_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      drop_q <= '0;
      id_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
      alloc_late_q <= '0;
      out_valid_q <= 1'b0;
      out_drop_q <= 1'b0;
      out_id_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      drop_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
      alloc_late_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (wr_i && wr_done_i) begin
        valid_q[wr_ptr] <= 1'b1;
        drop_q[wr_ptr] <= wr_drop_i;
        id_q[wr_ptr] <= wr_id_i;
      end
      if (read) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
        out_drop_q <= drop_q[head_q];
        out_id_q <= id_q[head_q];
      end
      if (read) out_valid_q <= 1'b1;
      else if (out_ready_i) out_valid_q <= 1'b0;
      if (alloc_i) tail_q <= tail_q + PtrW'(alloc_count_i);
      alloc_late_q <= alloc_i ? alloc_count_i : '0;
      used_q <= used_q - (SlotW + 1)'(read) + (SlotW + 1)'(alloc_late_q);
    end
  end

  // STORAGE
  hn_ram_1r1w #(
      .Words(Slots),
      .Width(SqeBits),
      .Lanes(2)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_i),
      .waddr_i(wr_ptr),
      .wdata_i({wr_data_i, wr_data_i}),
      .wmask_i({wr_upper_i, !wr_upper_i}),
      .re_i   (read),
      .raddr_i(head_q),
      .rdata_o(out_sqe_o)
  );

  assign base_o = SlotW'(tail_q);
  assign used_o = used_q;
  assign out_valid_o = out_valid_q;
  assign out_drop_o = out_drop_q;
  assign out_id_o = out_id_q;

  logic unused_bits;
  assign unused_bits = ^wr_slot_i;

  // offers waiting for their ready
  logic out_held;

  assign out_held = out_valid_o && !out_ready_i && !clear_i;

  `HN_ASSERT(used_in_range_a, used_q <= (SlotW + 1)'(Slots))
  `HN_ASSERT(write_unready_slot_a, wr_i |-> !valid_q[wr_ptr])
  `HN_ASSERT(alloc_fits_a,
             alloc_i |-> (32'(used_q) + 32'(alloc_late_q) + 32'(alloc_count_i) <= Slots))
  `HN_ASSERT(out_stable_a, out_held |=> clear_i || (out_valid_o && $stable(out_sqe_o)))

endmodule
