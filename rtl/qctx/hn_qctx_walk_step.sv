// Walk state update of a PRP-list queue, for stage C of a pipe.
module hn_qctx_walk_step
  import hn_pkg::*;
  import hn_qctx_pkg::*;
(
    input hn_walk_t walk_i,
    input hn_walk_flags_t flags_i,
    input hn_walk_view_t view_i,
    input logic [HostAddrW-1:0] base_i,
    input logic create_i,  // a list queue is created
    input logic move_i,  // the position moved into or inside a known page
    input logic page_i,  // a pointer for this queue arrived
    input logic [HostAddrW-1:0] ptr_i,
    input logic err_i,
    output hn_walk_t walk_o,
    output hn_walk_flags_t flags_o,
    output logic walk_we_o,
    output logic read_o,  // read the list entry walk_o.entry
    output logic start_o,  // one more walk in flight
    output logic end_o,  // one walk less in flight
    output logic fill_o  // the pointer went into cur or next
);
  `include "hn_assert.svh"

  logic fill_cur;
  logic unused_view;

  assign unused_view = ^{view_i.walk_is_pos, view_i.next_is_pos, view_i.slot_addr};

  assign fill_cur = !flags_i.cur_ok;

  always_comb begin
    walk_o = walk_i;
    flags_o = flags_i;
    walk_we_o = 1'b0;
    read_o = 1'b0;
    start_o = 1'b0;
    end_o = 1'b0;
    fill_o = 1'b0;

    if (create_i) begin
      walk_o = '0;
      walk_o.entry = base_i;
      flags_o.cur_ok = 1'b0;
      flags_o.next_ok = 1'b0;
      flags_o.busy = 1'b1;
      flags_o.gen = flags_i.gen + 1'b1;
      walk_we_o = 1'b1;
      read_o = 1'b1;
      start_o = 1'b1;
    end else if (move_i) begin
      // The position entered the next page, which becomes cur
      if (!view_i.in_cur && view_i.in_next) begin
        walk_o.cur = walk_i.next;
        walk_o.cur_page = view_i.pos_page;
        flags_o.next_ok = 1'b0;
        walk_we_o = 1'b1;
        if (!flags_i.busy) begin
          flags_o.busy = 1'b1;
          read_o = 1'b1;
          start_o = 1'b1;
        end
      end
    end else if (page_i) begin
      walk_we_o = 1'b1;
      if (err_i) begin
        flags_o.busy = 1'b0;
        end_o = 1'b1;
      end else if (view_i.chain) begin
        walk_o.entry = ptr_i;
        read_o = 1'b1;
      end else begin
        fill_o = 1'b1;
        if (fill_cur) begin
          walk_o.cur = ptr_i;
          walk_o.cur_page = walk_i.walk;
          flags_o.cur_ok = 1'b1;
        end else begin
          walk_o.next = ptr_i;
          flags_o.next_ok = 1'b1;
        end
        if (view_i.walk_last) begin
          walk_o.walk  = '0;
          walk_o.entry = base_i;
        end else begin
          walk_o.walk  = walk_i.walk + 1'b1;
          walk_o.entry = view_i.entry_inc;
        end
        // After cur, read ahead one page unless the queue has only one
        if (fill_cur && !view_i.single) begin
          read_o = 1'b1;
        end else begin
          flags_o.busy = 1'b0;
          end_o = 1'b1;
        end
      end
    end
  end

endmodule
