// Places the descriptors of requests with metadata: block slots and the metadata run.
module hn_prp_map
  import hn_pkg::*;
  import hn_prp_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  hn_desc_t   in_desc_i,
    input  hn_prp_pi_t in_pi_i,
    output logic       desc_valid_o,
    input  logic       desc_ready_i,
    output hn_desc_t   desc_o,
    output logic       idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned RoomW = 13;  // up to one 4 KiB block or metadata page
  localparam int unsigned InBlockW = 12;  // byte offset inside a block
  localparam int unsigned MdPageW = 12;
  localparam int unsigned MdHighW = HostAddrW - MdPageW;
  localparam int unsigned MdHalfW = MdHighW / 2;

  typedef struct packed {
    hn_desc_t            desc;
    hn_prp_pi_t          pi;
    logic [BufAddrW-1:0] slot;      // PI slot bytes ahead of the piece in the buffer, gap only
    logic [InBlockW-1:0] in_block;  // piece start inside its block
  } entry_t;

  function automatic logic [RoomW-1:0] block_bytes(input logic [1:0] lbads);
    return RoomW'(13'd512 << lbads);
  endfunction

  // ---------------------------------------------------------------------------
  // INPUT
  // ---------------------------------------------------------------------------
  // A two-entry queue takes the merged descriptors, so the ready seen by the
  // expansion and the walker is a register. The block of the piece start is
  // found on the way in, ahead of the block arithmetic.
  logic [BufAddrW-1:0] push_rel;  // buffer bytes of the request ahead of the piece

  logic head_valid;
  logic head_pop;
  entry_t push_entry;
  entry_t head;
  // The queue levels are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] in_level;
  logic [1:0] out_level;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    push_entry.desc = in_desc_i;
    push_entry.pi = in_pi_i;
    push_rel = in_desc_i.buf_addr - in_pi_i.base;
    push_entry.slot = '0;
    if (in_pi_i.map == MapGap)
      push_entry.slot = BufAddrW'((push_rel >> (9 + 32'(in_pi_i.lbads))) << 3);
    push_entry.in_block = InBlockW'(push_rel) & InBlockW'(block_bytes(in_pi_i.lbads) - 1'b1);
  end

  hn_fifo #(
      .Width($bits(entry_t)),
      .Depth(2)
  ) u_in_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(in_valid_i),
      .push_ready_o(in_ready_o),
      .push_data_i (push_entry),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .level_o     (in_level)
  );

  // ---------------------------------------------------------------------------
  // PIECES
  // ---------------------------------------------------------------------------
  logic cur_valid_q;
  hn_desc_t cur_q;
  logic [PiMarkW-1:0] mark_q;
  logic [1:0] lbads_q;
  logic split_q;  // data pieces end at block ends
  logic md_next_q;  // the metadata run follows this descriptor
  logic md_phase_q;
  logic [InPageW-1:0] lo_q;
  logic [PageLenW-1:0] rem_q;
  logic [RoomW-1:0] room_q;  // bytes to the end of the block
  logic [RoomW-1:0] step_q;  // room_q plus the PI slot
  logic fit_q;  // the rest lies in the block
  logic [BufAddrW-1:0] buf_q;

  logic [MdHighW-1:0] md_hi_q;
  logic [MdPageW-1:0] md_lo_q;
  logic [PageLenW-1:0] md_rem_q;
  logic [RoomW-1:0] md_room_q;  // bytes to the next 4 KiB boundary
  logic md_fit_q;
  logic [BufAddrW-1:0] md_buf_q;

  logic out_free;
  logic emit;
  logic emit_final;
  logic load;

  assign emit = cur_valid_q && out_free;
  assign emit_final = md_phase_q ? md_fit_q : (fit_q && !md_next_q);
  assign load = !cur_valid_q || (emit && emit_final);
  assign head_pop = load && head_valid;

  // Load: the block a piece starts in, and its slot in the buffer
  logic head_split;
  logic [RoomW-1:0] head_room;
  logic [RoomW-1:0] head_step;
  logic [BufAddrW-1:0] head_buf;
  logic [RoomW-1:0] head_md_room;

  always_comb begin
    head_split = (head.pi.map == MapGap) && !head.desc.err && !head.desc.bit_bucket;
    head_room = block_bytes(head.pi.lbads) - RoomW'(head.in_block);
    head_step = block_bytes(head.pi.lbads) + RoomW'(8) - RoomW'(head.in_block);
    head_buf = head.desc.buf_addr + head.slot;
    head_md_room = RoomW'(13'h1000 - {1'b0, head.pi.md_host[MdPageW-1:0]});
  end

  // Next piece: a whole block, or the next 4 KiB of metadata. Each sum has a
  // signal of its own, so synthesis does not share one adder between the load
  // and the step behind a late select.
  logic [InPageW-1:0] lo_next;
  logic [BufAddrW-1:0] buf_next;
  logic [BufAddrW-1:0] md_buf_next;
  logic [PageLenW-1:0] rem_next;
  logic [PageLenW-1:0] md_rem_next;
  logic [MdHalfW-1:0] md_hi_low_inc;
  logic [MdHighW-MdHalfW-1:0] md_hi_up_inc;
  logic [MdHighW-1:0] md_hi_inc;

  always_comb begin
    lo_next = lo_q + InPageW'(room_q);
    buf_next = buf_q + BufAddrW'(step_q);
    md_buf_next = md_buf_q + BufAddrW'(md_room_q);
    rem_next = rem_q - PageLenW'(room_q);
    md_rem_next = md_rem_q - PageLenW'(md_room_q);
    md_hi_low_inc = md_hi_q[MdHalfW-1:0] + 1'b1;
    md_hi_up_inc = md_hi_q[MdHighW-1:MdHalfW] + 1'b1;
    md_hi_inc = {
      (&md_hi_q[MdHalfW-1:0]) ? md_hi_up_inc : md_hi_q[MdHighW-1:MdHalfW], md_hi_low_inc
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q       <= '0;
      mark_q      <= '0;
      lbads_q     <= '0;
      split_q     <= 1'b0;
      md_next_q   <= 1'b0;
      md_phase_q  <= 1'b0;
      lo_q        <= '0;
      rem_q       <= '0;
      room_q      <= '0;
      step_q      <= '0;
      fit_q       <= 1'b0;
      buf_q       <= '0;
      md_hi_q     <= '0;
      md_lo_q     <= '0;
      md_rem_q    <= '0;
      md_room_q   <= '0;
      md_fit_q    <= 1'b0;
      md_buf_q    <= '0;
    end else if (load) begin
      cur_valid_q <= head_valid;
      if (head_valid) begin
        cur_q      <= head.desc;
        mark_q     <= head.pi.mark;
        lbads_q    <= head.pi.lbads;
        split_q    <= head_split;
        md_next_q  <= (head.pi.map == MapMeta) && head.desc.last && !head.desc.err;
        md_phase_q <= 1'b0;
        lo_q       <= head.desc.host_addr[InPageW-1:0];
        rem_q      <= head.desc.length;
        room_q     <= head_room;
        step_q     <= head_step;
        fit_q      <= !head_split || (head.desc.length <= PageLenW'(head_room));
        buf_q      <= head_buf;
        md_hi_q    <= head.pi.md_host[HostAddrW-1:MdPageW];
        md_lo_q    <= head.pi.md_host[MdPageW-1:0];
        md_rem_q   <= head.pi.md_len;
        md_room_q  <= head_md_room;
        md_fit_q   <= (head.pi.md_len <= PageLenW'(head_md_room));
        md_buf_q   <= head.pi.base;
      end
    end else if (emit) begin
      if (md_phase_q) begin
        md_hi_q   <= md_hi_inc;
        md_lo_q   <= '0;
        md_rem_q  <= md_rem_next;
        md_room_q <= RoomW'(13'h1000);
        md_fit_q  <= (md_rem_next <= PageLenW'(17'h1000));
        md_buf_q  <= md_buf_next;
      end else if (fit_q) begin
        md_phase_q <= 1'b1;
      end else begin
        lo_q   <= lo_next;
        rem_q  <= rem_next;
        room_q <= block_bytes(lbads_q);
        step_q <= block_bytes(lbads_q) + RoomW'(8);
        fit_q  <= (rem_next <= PageLenW'(block_bytes(lbads_q)));
        buf_q  <= buf_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  // Pieces leave through a second two-entry queue, so the ready of the data
  // mover selects no piece arithmetic.
  hn_desc_t piece;

  always_comb begin
    piece = cur_q;
    piece.mark = hn_pi_mark_t'(mark_q);
    if (md_phase_q) begin
      // The run may follow a bit bucket, whose flag it must not take
      piece.bit_bucket = 1'b0;
      piece.host_addr = {md_hi_q, md_lo_q};
      piece.buf_addr = md_buf_q;
      piece.length = md_fit_q ? md_rem_q : PageLenW'(md_room_q);
      piece.last = md_fit_q;
    end else begin
      piece.host_addr = {cur_q.host_addr[HostAddrW-1:InPageW], lo_q};
      piece.buf_addr = buf_q;
      piece.length = fit_q ? rem_q : PageLenW'(room_q);
      piece.last = cur_q.last && fit_q && !md_next_q;
    end
  end

  hn_fifo #(
      .Width($bits(hn_desc_t)),
      .Depth(2)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(emit),
      .push_ready_o(out_free),
      .push_data_i (piece),
      .pop_valid_o (desc_valid_o),
      .pop_ready_i (desc_ready_i),
      .pop_data_o  (desc_o),
      .level_o     (out_level)
  );

  assign idle_o = !head_valid && !cur_valid_q && !desc_valid_o;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(desc_stable_a, desc_valid_o, desc_ready_i, desc_o)
  `HN_ASSERT_KNOWN(desc_valid_known_a, desc_valid_o)
  `HN_ASSERT(piece_not_empty_a, emit && !cur_q.err |-> (piece.length != '0))
  `HN_ASSERT(piece_dwords_a,
             emit && !cur_q.err |-> (piece.length[1:0] == 2'b00) && (piece.host_addr[1:0] == 2'b00))
  `HN_ASSERT(md_in_4k_a, emit && md_phase_q |-> (32'(md_lo_q) + 32'(piece.length) <= 32'h1000))
  `HN_ASSERT(gap_in_block_a,
             emit && !md_phase_q && split_q |-> (32'(piece.length) <= 32'(block_bytes(lbads_q))))
  `HN_ASSERT(md_only_after_data_a, md_phase_q |-> md_next_q && !cur_q.err)
  `HN_ASSERT(md_moves_bytes_a, emit && md_phase_q |-> !piece.bit_bucket && !piece.err)
  `HN_ASSERT(md_not_empty_a, cur_valid_q && md_next_q |-> (md_rem_q != '0))
  `HN_ASSERT(piece_in_window_a,
             emit && !md_phase_q && !cur_q.err |-> ({1'b0, lo_q} + piece.length <= 17'h10000))
  `HN_COVER(gap_split_c, emit && !md_phase_q && split_q && !fit_q)
  `HN_COVER(md_split_c, emit && md_phase_q && !md_fit_q)

endmodule
