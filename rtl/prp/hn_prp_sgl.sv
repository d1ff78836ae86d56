// SGL walker: maps DATA requests through data block, segment and last segment descriptors.
module hn_prp_sgl
  import hn_pkg::*;
  import hn_prp_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic         [        3:0]      mps_i,
    input  logic                            abort_i,
    input  logic                            clear_i,
    input  logic                            alloc_valid_i,
    input  logic         [   CtxW-1:0]      alloc_ctx_i,
    input  logic         [ NumCtx-1:0]      ready_i,
    input  logic         [ NumCtx-1:0]      failed_i,
    input  logic         [ NumCtx-1:0][7:0] fail_sc_i,
    output logic                            take_valid_o,
    output logic         [   CtxW-1:0]      take_ctx_o,
    // The context index and the PRP fields of a parked item are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hn_prp_item_t                    park_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            ar_valid_o,
    input  logic                            ar_ready_i,
    output hn_ax_t                          ar_o,
    output logic                            read_open_o,
    output logic         [MAxiIdW-1:0]      read_id_o,
    input  logic                            r_valid_i,
    input  hn_r_t                           r_i,
    output logic                            release_valid_o,
    output logic         [   CtxW-1:0]      release_ctx_o,
    output logic                            release_fail_o,
    output logic         [        7:0]      release_sc_o,
    output logic                            desc_valid_o,
    input  logic                            desc_ready_i,
    output hn_desc_t                        desc_o,
    input  hn_prp_pi_t   [ NumCtx-1:0]      ctx_pi_i,
    output hn_prp_pi_t                      desc_pi_o,
    output logic                            idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned LineIdxW = SegIdxW;  // line of a segment, counted from its first line

  hn_sgl_state_e state_q, state_d;

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  logic [CtxW-1:0] ctx_q;
  hn_prp_owner_t owner_q;
  logic [ReqIdW-1:0] reqid_q;
  logic fw_q;
  logic to_host_q;
  logic [PosW-1:0] cursor_q;  // next transfer byte to map
  logic [XferLenW-1:0] remain_q;
  logic [BufAddrW-1:0] buf_q;
  logic [7:0] err_sc_q;
  logic err_mark_q;  // the error fails the command

  hn_sgl_walk_t walk_q;
  hn_sgl_walk_t saved;
  hn_sgl_walk_t root;
  logic [NumCtx-1:0] walk_valid_q;
  logic [CtxW-1:0] last_pick_q;
  logic pick_valid;
  logic [CtxW-1:0] pick_idx;

  hn_rr_pick #(
      .N(NumCtx)
  ) u_pick (
      .req_i  (ready_i),
      .last_i (last_pick_q),
      .valid_o(pick_valid),
      .idx_o  (pick_idx)
  );

  assign take_valid_o = (state_q == SglIdle) && pick_valid;
  assign take_ctx_o   = pick_idx;

  hn_ram_1r1w #(
      .Words(NumCtx),
      .Width($bits(hn_sgl_walk_t))
  ) u_walk_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_q == SglDone),
      .waddr_i(ctx_q),
      .wdata_i(walk_q),
      .wmask_i(1'b1),
      .re_i   (take_valid_o),
      .raddr_i(pick_idx),
      .rdata_o(saved)
  );

  always_comb begin
    root           = '0;
    root.cur       = {park_i.dptr2, park_i.dptr1};
    root.root      = 1'b1;
    root.pos       = '0;
    root.empty_run = '0;
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTOR WINDOW
  // ---------------------------------------------------------------------------
  // Segments are 16-byte aligned, so a descriptor sits in one 32-byte line
  // with its neighbour. Only the line of the descriptor the walk needs is read,
  // because the host allows reads of descriptors the transfer needs and the
  // next one may not be needed. The read starts at the descriptor itself, so
  // for a descriptor in the upper half the lower half is not read.
  logic win_valid_q;
  logic [CtxW-1:0] win_ctx_q;
  logic [LineIdxW-1:0] win_index_q;  // line of the segment held
  logic win_lo_q;  // the lower half was read
  logic [LineBits-1:0] win_line_q;

  logic [LineIdxW-1:0] line_index;
  logic [LineIdxW-1:0] line_index_q;  // line_index, kept as the walk moves
  logic [LineIdxW-1:0] line_inc_q;  // line_index_q plus one, a cycle behind
  logic upper_half;  // the descriptor is in the upper half of its line
  logic in_window;
  hn_sgl_desc_t window_desc;

  always_comb begin
    line_index = LineIdxW'(({1'b0, walk_q.index} + (SegIdxW + 1)'(walk_q.seg_base[4])) >> 1);
    upper_half = walk_q.index[0] ^ walk_q.seg_base[4];
    in_window = win_valid_q && (win_ctx_q == ctx_q) && (win_index_q == line_index_q)
              && (upper_half || win_lo_q);
    window_desc = upper_half
                ? hn_sgl_desc_t'(win_line_q[LineBits-1:LineBits/2])
                : hn_sgl_desc_t'(win_line_q[LineBits/2-1:0]);
  end

  // Fetch
  logic [LineIdxW-1:0] fetch_line_q;
  logic fetch_upper_q;  // the read starts in the upper half of the line
  logic [32:0] fetch_lo_q;  // low line address bits with carry
  logic [16:0] line_lo_sum;
  logic [16:0] line_hi_sum;
  logic [17:0] line_hi_sum1;  // upper half plus one, in bits 17:1

  // Line address as two 16-bit halves with a carry select
  assign line_lo_sum = {1'b0, walk_q.seg_base[20:5]} + {1'b0, fetch_line_q[15:0]};
  assign line_hi_sum = {1'b0, walk_q.seg_base[36:21]} + 17'(fetch_line_q[LineIdxW-1:16]);
  assign line_hi_sum1 = {1'b0, walk_q.seg_base[36:21], 1'b1} +
      {5'd0, fetch_line_q[LineIdxW-1:16], 1'b1};

  logic unused_sum_bit;
  assign unused_sum_bit = line_hi_sum1[0];
  logic [HostAddrW-1:0] fetch_addr_q;
  logic read_err_q;

  always_comb begin
    ar_o      = '0;
    ar_o.id   = IdSglRead;
    ar_o.addr = fetch_addr_q;
    ar_o.len  = '0;
    ar_o.cmb  = 1'b0;
  end

  assign ar_valid_o  = (state_q == SglIssue);
  assign read_open_o = (state_q == SglIssue) || (state_q == SglWait);
  assign read_id_o   = ar_o.id;

  // ---------------------------------------------------------------------------
  // STEP DECODE
  // ---------------------------------------------------------------------------
  // Reserved descriptor bytes are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  hn_sgl_desc_t cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PosW-1:0] into_q;  // cursor minus the block start, a cycle behind
  logic block_hit;
  logic is_data;
  logic is_bucket;
  logic is_block;
  logic is_segment;
  logic block_bad;
  logic [7:0] block_sc;
  logic segment_misplaced;
  logic segment_bad;
  logic [EmptyRunW-1:0] empty_next;
  logic [SegIdxW-1:0] next_index;
  logic seg_at_last;  // the current descriptor is the last of its segment
  logic seg_at_last_q;  // the same, a cycle behind

  always_comb begin
    cur = walk_q.cur;
    block_hit = (32'(into_q) < cur.length);
    is_data = (cur.kind == SglDataBlock) && (cur.subtype == 4'h0);
    is_bucket = (cur.kind == SglBitBucket) && (cur.subtype == 4'h0);
    is_block = is_data || is_bucket;
    is_segment = ((cur.kind == SglSegment) || (cur.kind == SglLastSegment))
               && (cur.subtype == 4'h0);

    // A bit bucket only skips bytes the controller sends to the host
    block_bad = 1'b0;
    block_sc = ScSglGranularity;
    if (is_bucket && !to_host_q) begin
      block_bad = 1'b1;
      block_sc  = ScSglDescTypeInvalid;
    end else if (is_data && (cur.addr[1:0] != '0 || cur.length[1:0] != '0)) begin
      block_bad = 1'b1;
    end

    empty_next = walk_q.empty_run + 1'b1;
    next_index = walk_q.index + 1'b1;
    seg_at_last = seg_at_last_q;
    segment_misplaced = !walk_q.root && (walk_q.final_seg || !seg_at_last);
    segment_bad = segment_misplaced || (cur.length == '0) || (cur.length[3:0] != '0)
                || (cur.addr[3:0] != '0) || (walk_q.empty_run == EmptyRunW'(SglMaxEmptySegments));
  end

  // ---------------------------------------------------------------------------
  // PIECES
  // ---------------------------------------------------------------------------
  // The address is kept as a 16-bit low part and a high part whose increment
  // is prepared in halves, so a piece only waits for a 17-bit add. A piece
  // never crosses a page, so the carry out of the low part moves the high part
  // by one, and the next increment is prepared as the following piece is sized.
  localparam int unsigned HiW = HostAddrW - InPageW;
  localparam int unsigned HiHalfW = HiW / 2;

  logic [InPageW-1:0] host_lo_q;
  logic [HiW-1:0] host_hi_q;
  logic [HiHalfW-1:0] hi_low_inc_q;  // lower half of host_hi_q plus one
  logic [HiW-HiHalfW-1:0] hi_up_inc_q;  // upper half plus one
  logic hi_low_full_q;  // the lower half is all ones
  logic [HiW-1:0] host_hi_inc;
  logic bucket_q;
  logic [31:0] block_left_q;
  logic [XferLenW-1:0] take_q;  // bytes of this block the request still takes
  logic request_ends_q;  // the request ends inside this block
  logic [PageLenW-1:0] room_q;  // bytes to the page end
  logic [InPageW-1:0] mask;
  logic take_done;
  logic take_done_q;  // the piece is the rest of the block
  logic [PageLenW-1:0] piece_len_q;
  logic [InPageW:0] host_lo_next_q;  // piece end, with the carry into host_hi_q
  logic piece_last;
  logic out_free;
  logic desc_valid_q;
  hn_desc_t desc_q;
  logic [InPageW:0] host_lo_take;
  logic [InPageW:0] host_lo_room;
  logic [PosW:0] skip_low_q;  // low block bytes from the cursor on, borrow on top
  logic [PosW:0] entry_low_q;  // low address bits of the cursor, carry on top
  logic [31-PosW:0] addr_mid_inc_q;  // address bits 31:PosW of cur plus one
  logic addr_mid_max_q;  // address bits 31:PosW of cur are all ones
  logic [31:0] addr_hi_inc_q;  // upper address word of cur plus one
  logic [31:0] entry_hi;

  assign mask = page_mask(mps_i);
  assign out_free = !desc_valid_q || desc_ready_i;

  assign host_hi_inc = {hi_low_full_q ? hi_up_inc_q : host_hi_q[HiW-1:HiHalfW], hi_low_inc_q};

  // A piece is sized a cycle before it is emitted. Both ends are summed while
  // the compare settles, and the page end needs no adder on room_q.
  assign take_done = ({1'b0, take_q} <= (XferLenW + 1)'(room_q));
  assign host_lo_take = {1'b0, host_lo_q} + (InPageW + 1)'(PageLenW'(take_q));
  assign host_lo_room = {1'b0, host_lo_q | mask} + 1'b1;
  assign piece_last = request_ends_q && take_done_q;

  // Offsets into a block are below 2^PosW, so the block sums are taken in
  // two steps: the low bits in the step, the carry into the upper ones on entry.
  // The upper address increments are prepared a cycle ahead, so entry only
  // selects them.
  logic [31-PosW:0] skip_high;
  logic [31-PosW:0] entry_high;

  assign skip_high = skip_low_q[PosW] ? cur.length[31:PosW] - 1'b1 : cur.length[31:PosW];
  assign entry_high = entry_low_q[PosW] ? addr_mid_inc_q : cur.addr[31:PosW];
  assign entry_hi = (entry_low_q[PosW] && addr_mid_max_q) ? addr_hi_inc_q : cur.addr[63:32];

  // ---------------------------------------------------------------------------
  // STATE MACHINE
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SglIdle: if (pick_valid) state_d = SglLoad;
      SglLoad: begin
        if (abort_i || failed_i[ctx_q]) state_d = SglErr;
        else state_d = SglPrep;
      end
      SglPrep: state_d = SglStep;
      SglStep: begin
        if (abort_i) state_d = SglErr;
        else if (block_bad) state_d = SglErr;
        else if (is_block) state_d = block_hit ? SglEnter : SglNext;
        else if (is_segment) state_d = segment_bad ? SglErr : SglLocate;
        else state_d = SglErr;
      end
      SglNext: begin
        if (walk_q.root || seg_at_last) state_d = SglErr;
        else state_d = SglLocate;
      end
      SglLocate: state_d = in_window ? SglStep : SglAddr;
      SglAddr: state_d = SglAddrHi;
      SglAddrHi: state_d = SglIssue;
      SglIssue: if (ar_ready_i) state_d = SglWait;
      SglWait: begin
        if (r_valid_i && r_i.last)
          state_d = (read_err_q || r_i.resp != AxiOkay) ? SglErr : SglLocate;
      end
      SglEnter: state_d = SglAlign;
      SglAlign: state_d = SglSize;
      SglSize: state_d = SglPiece;
      SglPiece: begin
        if (out_free && piece_last) state_d = SglDone;
        else if (out_free && take_done_q) state_d = SglNext;
        else if (out_free) state_d = SglSize;
      end
      SglErr: if (out_free) state_d = SglIdle;
      SglDone: state_d = SglIdle;
      default: state_d = SglIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SglIdle;
      ctx_q          <= '0;
      owner_q        <= '0;
      reqid_q        <= '0;
      fw_q           <= 1'b0;
      to_host_q      <= 1'b0;
      cursor_q       <= '0;
      remain_q       <= '0;
      buf_q          <= '0;
      err_sc_q       <= '0;
      err_mark_q     <= 1'b0;
      walk_q         <= '0;
      walk_valid_q   <= '0;
      last_pick_q    <= '0;
      win_valid_q    <= 1'b0;
      win_ctx_q      <= '0;
      win_index_q    <= '0;
      win_lo_q       <= 1'b0;
      win_line_q     <= '0;
      fetch_line_q   <= '0;
      fetch_upper_q  <= 1'b0;
      fetch_lo_q     <= '0;
      fetch_addr_q   <= '0;
      read_err_q     <= 1'b0;
      into_q         <= '0;
      host_lo_q      <= '0;
      host_hi_q      <= '0;
      hi_low_inc_q   <= '0;
      hi_up_inc_q    <= '0;
      hi_low_full_q  <= 1'b0;
      bucket_q       <= 1'b0;
      block_left_q   <= '0;
      take_q         <= '0;
      request_ends_q <= 1'b0;
      room_q         <= '0;
      line_index_q   <= '0;
      line_inc_q     <= '0;
      addr_mid_inc_q <= '0;
      addr_mid_max_q <= 1'b0;
      addr_hi_inc_q  <= '0;
      seg_at_last_q  <= 1'b0;
      take_done_q    <= 1'b0;
      piece_len_q    <= '0;
      host_lo_next_q <= '0;
      skip_low_q     <= '0;
      entry_low_q    <= '0;
    end else begin
      // Position and segment tests, the next line and the address increments
      // settle a cycle ahead. What they read of the walk never changes in the
      // cycle before a step, a next or an entry, so they are current there.
      state_q        <= state_d;
      into_q         <= cursor_q - walk_q.pos;
      seg_at_last_q  <= (next_index == walk_q.seg_count);
      line_inc_q     <= line_index_q + 1'b1;
      addr_mid_inc_q <= cur.addr[31:PosW] + 1'b1;
      addr_mid_max_q <= &cur.addr[31:PosW];
      addr_hi_inc_q  <= cur.addr[63:32] + 1'b1;
      unique case (state_q)
        SglIdle: begin
          if (pick_valid) begin
            ctx_q       <= pick_idx;
            last_pick_q <= pick_idx;
          end
        end

        // Continue the cached walk, or restart it for an earlier offset
        SglLoad: begin
          owner_q   <= park_i.owner;
          reqid_q   <= park_i.reqid;
          fw_q      <= park_i.fw;
          to_host_q <= park_i.to_host;
          cursor_q  <= park_i.start;
          remain_q  <= park_i.length;
          buf_q     <= park_i.buf_addr;
          if (walk_valid_q[ctx_q] && (park_i.start >= saved.pos)) begin
            walk_q <= saved;
          end else begin
            walk_q <= root;
            if (win_ctx_q == ctx_q) win_valid_q <= 1'b0;
          end
          err_mark_q <= 1'b0;
          if (abort_i) begin
            err_sc_q <= ScAbortRequested;
          end else begin
            err_sc_q <= fail_sc_i[ctx_q];
          end
        end

        SglStep: begin
          skip_low_q   <= {1'b0, cur.length[PosW-1:0]} - {1'b0, into_q};
          entry_low_q  <= {1'b0, cur.addr[PosW-1:0]} + {1'b0, into_q};
          err_mark_q   <= !abort_i;
          if (abort_i) begin
            err_sc_q <= ScAbortRequested;
          end else if (is_block) begin
            if (block_bad) begin
              err_sc_q <= block_sc;
            end else if (!block_hit) begin
              walk_q.pos <= walk_q.pos + PosW'(cur.length);
            end
            if (cur.length != '0) walk_q.empty_run <= '0;
          end else if (is_segment) begin
            if (segment_misplaced) begin
              err_sc_q <= ScInvalidSglCount;
            end else if (segment_bad) begin
              err_sc_q <= ScInvalidSglSegDesc;
            end else begin
              walk_q.seg_base  <= cur.addr;
              walk_q.seg_count <= SegIdxW'(cur.length >> 4);
              walk_q.index     <= '0;
              line_index_q     <= '0;
              walk_q.root      <= 1'b0;
              walk_q.final_seg <= (cur.kind == SglLastSegment);
              walk_q.empty_run <= empty_next;
              win_valid_q      <= 1'b0;
            end
          end else begin
            err_sc_q <= ScSglDescTypeInvalid;
          end
        end

        // Past the last descriptor the SGL has ended
        SglNext: begin
          err_mark_q <= 1'b1;
          err_sc_q   <= ScDataSglLenInvalid;
          if (!walk_q.root && !seg_at_last) begin
            walk_q.index <= next_index;
            if (upper_half) line_index_q <= line_inc_q;
          end
        end

        // The line of a walk loaded from the cache is summed once here
        SglPrep: line_index_q <= line_index;

        SglLocate: begin
          if (in_window) walk_q.cur <= window_desc;
          fetch_line_q  <= line_index_q;
          fetch_upper_q <= upper_half;
        end

        // The line address is summed over two cycles
        SglAddr: begin
          fetch_lo_q <= {line_lo_sum[16] ? line_hi_sum1[17:1] : line_hi_sum, line_lo_sum[15:0]};
        end

        SglAddrHi: begin
          fetch_addr_q <= {
            walk_q.seg_base[63:37] + 27'(fetch_lo_q[32]), fetch_lo_q[31:0], fetch_upper_q, 4'b0
          };
          read_err_q <= 1'b0;
        end

        SglIssue: begin
          if (ar_ready_i) begin
            win_valid_q <= 1'b1;
            win_ctx_q   <= ctx_q;
            win_index_q <= fetch_line_q;
            win_lo_q    <= !fetch_upper_q;
          end
        end

        SglWait: begin
          if (r_valid_i) begin
            if (r_i.resp != AxiOkay) read_err_q <= 1'b1;
            win_line_q <= r_i.data;
            if (r_i.last && (read_err_q || r_i.resp != AxiOkay)) begin
              err_sc_q    <= ScDataXferError;
              err_mark_q  <= 1'b1;
              win_valid_q <= 1'b0;
            end
          end
        end

        SglEnter: begin
          {host_hi_q, host_lo_q} <= is_bucket ? '0 : {entry_hi, entry_high, entry_low_q[PosW-1:0]};
          bucket_q               <= is_bucket;
          block_left_q           <= {skip_high, skip_low_q[PosW-1:0]};
          walk_q.empty_run       <= '0;
        end

        SglAlign: begin
          request_ends_q <= (32'(remain_q) <= block_left_q);
          take_q         <= (32'(remain_q) <= block_left_q) ? remain_q : XferLenW'(block_left_q);
          room_q         <= page_bytes(mps_i) - PageLenW'(host_lo_q & mask);
        end

        SglSize: begin
          take_done_q    <= take_done;
          piece_len_q    <= take_done ? PageLenW'(take_q) : room_q;
          host_lo_next_q <= take_done ? host_lo_take : host_lo_room;
          hi_low_inc_q   <= host_hi_q[HiHalfW-1:0] + 1'b1;
          hi_up_inc_q    <= host_hi_q[HiW-1:HiHalfW] + 1'b1;
          hi_low_full_q  <= &host_hi_q[HiHalfW-1:0];
        end

        SglPiece: begin
          if (out_free) begin
            cursor_q  <= cursor_q + PosW'(piece_len_q);
            remain_q  <= remain_q - XferLenW'(piece_len_q);
            buf_q     <= buf_q + BufAddrW'(piece_len_q);
            take_q    <= take_q - XferLenW'(piece_len_q);
            room_q    <= page_bytes(mps_i);
            host_lo_q <= host_lo_next_q[InPageW-1:0];
            if (host_lo_next_q[InPageW]) host_hi_q <= host_hi_inc;
            if (take_done_q && !request_ends_q) walk_q.pos <= cursor_q + PosW'(piece_len_q);
          end
        end

        SglDone: walk_valid_q[ctx_q] <= 1'b1;

        SglErr: if (out_free) walk_valid_q[ctx_q] <= 1'b0;

        default: ;
      endcase

      if (alloc_valid_i) begin
        walk_valid_q[alloc_ctx_i] <= 1'b0;
        if (win_ctx_q == alloc_ctx_i) win_valid_q <= 1'b0;
      end
      if (clear_i) begin
        walk_valid_q <= '0;
        win_valid_q  <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  logic emit_piece;
  logic emit_err;
  hn_prp_pi_t desc_pi_q;

  assign emit_piece = (state_q == SglPiece) && out_free;
  assign emit_err   = (state_q == SglErr) && out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
      desc_q       <= '0;
      desc_pi_q    <= '0;
    end else begin
      if (emit_piece || emit_err) begin
        desc_valid_q      <= 1'b1;
        desc_pi_q         <= ctx_pi_i[ctx_q];
        desc_q            <= '0;
        desc_q.tag        <= owner_q.tag;
        desc_q.gen        <= owner_q.gen;
        desc_q.reqid      <= reqid_q;
        desc_q.fw         <= fw_q;
        desc_q.to_host    <= to_host_q;
        desc_q.buf_addr   <= buf_q;
        desc_q.bit_bucket <= emit_piece && bucket_q;
        desc_q.last       <= emit_err || piece_last;
        desc_q.err        <= emit_err;
        if (emit_err) begin
          desc_q.err_status <= hn_status(SctGeneric, err_sc_q);
        end else begin
          desc_q.host_addr <= {host_hi_q, host_lo_q};
          desc_q.length    <= piece_len_q;
        end
      end else if (desc_ready_i) begin
        desc_valid_q <= 1'b0;
      end
    end
  end

  assign desc_valid_o = desc_valid_q;
  assign desc_o = desc_q;
  assign desc_pi_o = desc_pi_q;

  assign release_valid_o = (state_q == SglDone) || emit_err;
  assign release_ctx_o = ctx_q;
  assign release_fail_o = (state_q == SglErr) && err_mark_q;
  assign release_sc_o = err_sc_q;

  assign idle_o = (state_q == SglIdle) && !desc_valid_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(ar_stable_a, ar_valid_o, ar_ready_i, ar_o)
  `HN_ASSERT_STABLE(desc_stable_a, desc_valid_o, desc_ready_i, desc_o)
  `HN_ASSERT_KNOWN(desc_valid_known_a, desc_valid_o)
  `HN_ASSERT(r_only_when_waiting_a, r_valid_i |-> (state_q == SglWait) && (r_i.id == ar_o.id))
  `HN_ASSERT(r_one_beat_a, r_valid_i |-> r_i.last)
  `HN_ASSERT(segment_aligned_a, !walk_q.root |-> (walk_q.seg_base[3:0] == '0))
  `HN_ASSERT(read_after_segment_start_a, ar_valid_o |-> (ar_o.addr >= walk_q.seg_base))
  `HN_ASSERT(read_before_segment_end_a,
             ar_valid_o |-> ((ar_o.addr - walk_q.seg_base) < HostAddrW'({walk_q.seg_count, 4'b0})))
  `HN_ASSERT(piece_nonzero_a, emit_piece |-> (piece_len_q != '0))
  `HN_ASSERT(block_sums_a, state_q == SglEnter
                           |-> ({skip_high, skip_low_q[PosW-1:0]} == cur.length - 32'(into_q))
                               && ({entry_hi, entry_high, entry_low_q[PosW-1:0]} == cur.addr + 64'(into_q)))
  `HN_ASSERT(entry_incs_current_a, state_q == SglEnter
                                   |-> (addr_mid_inc_q == cur.addr[31:PosW] + 1'b1)
                                       && (addr_mid_max_q == (&cur.addr[31:PosW]))
                                       && (addr_hi_inc_q == cur.addr[63:32] + 1'b1))
  `HN_ASSERT(line_index_current_a, (state_q == SglLocate) |-> (line_index_q == line_index))
  `HN_ASSERT(line_inc_current_a, (state_q == SglNext) |-> (line_inc_q == line_index_q + 1'b1))
  `HN_ASSERT(into_current_a, (state_q == SglStep) || (state_q == SglEnter)
                             |-> (into_q == cursor_q - walk_q.pos))
  `HN_ASSERT(seg_last_current_a, (state_q == SglStep) || (state_q == SglNext)
                                 |-> (seg_at_last_q == (next_index == walk_q.seg_count)))
  `HN_ASSERT(room_is_page_end_a, state_q == SglSize
                                 |-> (host_lo_room == {1'b0, host_lo_q} + (InPageW + 1)'(room_q)))
  `HN_ASSERT(piece_sized_a, emit_piece |-> (take_done_q == take_done)
                            && (piece_len_q == (take_done ? PageLenW'(take_q) : room_q)))
  `HN_COVER(segment_followed_c, state_q == SglStep && is_segment && !segment_bad)
  `HN_COVER(window_hit_c, state_q == SglLocate && in_window)

endmodule
