// Position of a PRP-list queue against its walk state, for stage B of a pipe.
module hn_qctx_walk_view
  import hn_pkg::*;
  import hn_qctx_pkg::*;
(
    input  hn_walk_t                    walk_i,
    input  hn_walk_flags_t              flags_i,
    input  logic           [ QIdxW-1:0] pos_i,
    input  logic           [QSizeW-1:0] qsize_i,
    input  logic           [       2:0] entry_shift_i,  // log2 of the entry size, less 4
    input  logic           [       3:0] mps_i,
    output hn_walk_view_t               view_o
);
  `include "hn_assert.svh"

  localparam int unsigned OffsetW = 16;  // byte offset inside a page of up to 64 KiB

  logic [4:0] page_shift;  // log2 of the page size, less 12
  logic [4:0] per_page_shift;  // log2 of entries per page
  logic [PageIdxW-1:0] last_page;
  logic [PageIdxW-1:0] next_num;
  logic [OffsetW-1:0] page_mask;
  logic [22:0] pos_bytes;
  logic [OffsetW-1:0] pos_offset;
  logic [HostAddrW-1:0] page_addr;

  assign page_shift = 5'(mps_i);
  assign per_page_shift = 5'd8 + page_shift - 5'(entry_shift_i);
  assign page_mask = OffsetW'((32'd4096 << mps_i) - 32'd1);

  assign view_o.pos_page = PageIdxW'(pos_i >> per_page_shift);
  assign last_page = PageIdxW'(qsize_i >> per_page_shift);
  assign next_num = (walk_i.cur_page == last_page) ? '0 : walk_i.cur_page + 1'b1;

  assign view_o.in_cur = flags_i.cur_ok && (walk_i.cur_page == view_o.pos_page);
  assign view_o.in_next = flags_i.next_ok && (next_num == view_o.pos_page);
  assign view_o.walk_is_pos = (walk_i.walk == view_o.pos_page);
  assign view_o.next_is_pos = (next_num == view_o.pos_page);
  assign view_o.walk_last = (walk_i.walk == last_page);
  assign view_o.single = (last_page == '0);

  // The last entry of a list page names the next list page while pages remain
  assign view_o.chain = (&(walk_i.entry[OffsetW-1:3] | ~page_mask[OffsetW-1:3])) &&
      !view_o.walk_last;

  // List pages are page aligned, so the entry after a non-final one never
  // carries out of the low 16 bits and the slot address needs no adder.
  assign view_o.entry_inc = {walk_i.entry[HostAddrW-1:OffsetW], walk_i.entry[OffsetW-1:0] + 16'd8};
  assign pos_bytes = 23'(pos_i) << (3'd4 + entry_shift_i);
  assign pos_offset = pos_bytes[OffsetW-1:0] & page_mask;
  assign page_addr = view_o.in_cur ? walk_i.cur : walk_i.next;
  assign view_o.slot_addr = {page_addr[HostAddrW-1:OffsetW], page_addr[OffsetW-1:0] | pos_offset};

  logic unused_bits;
  assign unused_bits = ^{pos_bytes[22:OffsetW], flags_i.busy, flags_i.gen};

endmodule
