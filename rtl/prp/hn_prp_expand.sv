// Cuts DATA requests into page pieces and forms the transfer descriptors.
module hn_prp_expand
  import hn_pkg::*;
  import hn_prp_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic         [           3:0]                mps_i,
    input  logic                                         abort_i,
    input  logic                                         byp_valid_i,
    output logic                                         byp_ready_o,
    input  hn_prp_item_t                                 byp_i,
    input  logic         [    NumCtx-1:0]                ready_i,
    input  logic         [    NumCtx-1:0]                failed_i,
    input  logic         [    NumCtx-1:0][          7:0] fail_sc_i,
    output logic                                         take_valid_o,
    output logic         [      CtxW-1:0]                take_ctx_o,
    input  hn_prp_item_t                                 park_i,
    output logic         [EntryBanks-1:0]                rd_en_o,
    output logic         [EntryBanks-1:0][BankAddrW-1:0] rd_addr_o,
    input  logic         [EntryBanks-1:0][   QwordW-1:0] rd_data_i,
    output logic                                         release_valid_o,
    output logic         [      CtxW-1:0]                release_ctx_o,
    output logic                                         release_fail_o,
    output logic         [           7:0]                release_sc_o,
    output logic                                         desc_valid_o,
    input  logic                                         desc_ready_i,
    output hn_desc_t                                     desc_o,
    input  hn_prp_pi_t   [    NumCtx-1:0]                ctx_pi_i,
    output hn_prp_pi_t                                   desc_pi_o,
    output logic                                         idle_o
);
  `include "hn_assert.svh"

  logic [ InPageW-1:0] mask;
  logic [PageLenW-1:0] page_size;

  assign mask = page_mask(mps_i);
  assign page_size = page_bytes(mps_i);

  // ---------------------------------------------------------------------------
  // NEXT REQUEST
  // ---------------------------------------------------------------------------
  logic next_valid_q;
  logic next_from_ctx_q;
  logic [CtxW-1:0] next_ctx_q;
  hn_prp_item_t next_byp_q;
  hn_prp_item_t next_item;
  logic prefer_ctx_q;
  logic [CtxW-1:0] last_ctx_q;
  logic ctx_any;
  logic [CtxW-1:0] ctx_idx;
  logic select;
  logic select_ctx;
  logic load;

  hn_rr_pick #(
      .N(NumCtx)
  ) u_pick (
      .req_i  (ready_i),
      .last_i (last_ctx_q),
      .valid_o(ctx_any),
      .idx_o  (ctx_idx)
  );

  // The park RAM output holds while no new context is taken.
  assign next_item = next_from_ctx_q ? park_i : next_byp_q;
  assign select = (!next_valid_q || load) && (ctx_any || byp_valid_i);
  assign select_ctx = ctx_any && (prefer_ctx_q || !byp_valid_i);
  assign take_valid_o = select && select_ctx;
  assign take_ctx_o = ctx_idx;
  assign byp_ready_o = select && !select_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q    <= 1'b0;
      next_from_ctx_q <= 1'b0;
      next_ctx_q      <= '0;
      next_byp_q      <= '0;
      prefer_ctx_q    <= 1'b0;
      last_ctx_q      <= '0;
    end else begin
      if (select) begin
        next_valid_q    <= 1'b1;
        next_from_ctx_q <= select_ctx;
        prefer_ctx_q    <= !select_ctx;
        if (select_ctx) begin
          next_ctx_q <= ctx_idx;
          last_ctx_q <= ctx_idx;
        end else begin
          next_byp_q <= byp_i;
        end
      end else if (load) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PIECE GENERATOR
  // ---------------------------------------------------------------------------
  logic gen_active_q;
  // Position fields of the request are used at load only, so they stay unread here.
  /* verilator lint_off UNUSEDSIGNAL */
  hn_prp_item_t gen_item_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic gen_from_ctx_q;
  logic gen_err_q;
  logic [7:0] gen_err_sc_q;
  logic [PageIdxW-1:0] gen_page_q;
  logic [InPageW-1:0] gen_in_page_q;
  logic [PageLenW-1:0] gen_left_q;  // bytes to the end of the current page
  logic [XferLenW-1:0] gen_rem_q;
  logic gen_fit_q;  // the rest of the item lies in the current page
  logic [BufAddrW-1:0] gen_buf_q;

  logic piece_valid_q;
  hn_prp_piece_t piece_q;
  logic piece_move;
  logic piece_free;
  logic kill;
  logic produce;
  logic gen_last;
  logic [PageLenW-1:0] gen_len;
  logic [EntryIdxW-1:0] entry;

  // Load decision
  logic load_err;
  logic [7:0] load_sc;
  logic [InPageW-1:0] load_in_page;

  always_comb begin
    load_err = 1'b1;
    load_sc  = ScAbortRequested;
    if (abort_i) begin
      load_sc = ScAbortRequested;
    end else if (next_item.bad) begin
      load_sc = next_item.bad_sc;
    end else if (next_from_ctx_q && failed_i[next_ctx_q]) begin
      load_sc = fail_sc_i[next_ctx_q];
    end else begin
      load_err = 1'b0;
    end
    load_in_page = next_item.start[InPageW-1:0] & mask;
  end

  // The page fit is kept in a flop, because the end of an item decides the
  // load of the next one. At load it is found for both sources and selected
  // last, so the wide select of the next item does not delay the sums.
  logic [XferLenW:0] park_left;
  logic [XferLenW:0] byp_left;
  logic park_fit;
  logic byp_fit;
  logic [XferLenW:0] page_left;

  assign park_left = (XferLenW + 1)'(page_size - PageLenW'(park_i.start[InPageW-1:0] & mask));
  assign byp_left = (XferLenW + 1)'(page_size - PageLenW'(next_byp_q.start[InPageW-1:0] & mask));
  assign park_fit = (park_left >= {1'b0, park_i.length});
  assign byp_fit = (byp_left >= {1'b0, next_byp_q.length});
  assign page_left = (XferLenW + 1)'(page_size);

  assign piece_free = !piece_valid_q || piece_move;
  assign produce = gen_active_q && piece_free && !kill;
  assign gen_last = gen_err_q || gen_fit_q;
  assign gen_len = gen_err_q ? '0 : gen_last ? PageLenW'(gen_rem_q) : gen_left_q;
  assign load = next_valid_q && (!gen_active_q || kill || (produce && gen_last));
  assign entry = EntryIdxW'(gen_page_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_active_q   <= 1'b0;
      gen_item_q     <= '0;
      gen_from_ctx_q <= 1'b0;
      gen_err_q      <= 1'b0;
      gen_err_sc_q   <= '0;
      gen_page_q     <= '0;
      gen_in_page_q  <= '0;
      gen_left_q     <= '0;
      gen_rem_q      <= '0;
      gen_fit_q      <= 1'b1;
      gen_buf_q      <= '0;
    end else begin
      if (load) begin
        gen_active_q   <= 1'b1;
        gen_item_q     <= next_item;
        gen_from_ctx_q <= next_from_ctx_q;
        gen_err_q      <= load_err;
        gen_err_sc_q   <= load_sc;
        gen_page_q     <= page_index(next_item.start, mps_i);
        gen_in_page_q  <= load_in_page;
        gen_left_q     <= page_size - PageLenW'(load_in_page);
        gen_rem_q      <= next_item.length;
        gen_fit_q      <= next_from_ctx_q ? park_fit : byp_fit;
        gen_buf_q      <= next_item.buf_addr;
      end else if (kill || (produce && gen_last)) begin
        gen_active_q <= 1'b0;
      end else if (produce) begin
        gen_page_q    <= gen_page_q + 1'b1;
        gen_in_page_q <= '0;
        gen_left_q    <= page_size;
        gen_rem_q     <= gen_rem_q - XferLenW'(gen_left_q);
        gen_fit_q     <= (page_left >= {1'b0, gen_rem_q - XferLenW'(gen_left_q)});
        gen_buf_q     <= gen_buf_q + BufAddrW'(gen_left_q);
      end
    end
  end

  // The pointer checks are split by source here, so the address stage only
  // tests the list entry lanes and the kill stays short.
  logic [EntryBanks-1:0] gen_list_lane;
  logic gen_dptr2_bad;

  always_comb begin
    for (int bank = 0; bank < EntryBanks; bank++) begin
      gen_list_lane[bank] = gen_item_q.list && (gen_page_q != '0) &&
          (entry[BankW-1:0] == BankW'(bank));
    end
  end

  assign gen_dptr2_bad = !gen_item_q.list && (gen_page_q != '0) &&
      ((gen_item_q.dptr2[InPageW-1:0] & mask) != '0);

  // List entry read for pages past the first
  always_comb begin
    for (int bank = 0; bank < EntryBanks; bank++) begin
      rd_en_o[bank] = produce && !gen_err_q && gen_item_q.list && (gen_page_q != '0)
                    && (entry[BankW-1:0] == BankW'(bank));
      rd_addr_o[bank] = {gen_item_q.ctx, entry[EntryIdxW-1:BankW]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_valid_q <= 1'b0;
      piece_q       <= '0;
    end else begin
      if (produce) begin
        piece_valid_q    <= 1'b1;
        piece_q.owner    <= gen_item_q.owner;
        piece_q.reqid    <= gen_item_q.reqid;
        piece_q.fw       <= gen_item_q.fw;
        piece_q.to_host  <= gen_item_q.to_host;
        piece_q.dptr1    <= gen_item_q.dptr1;
        piece_q.dptr2    <= gen_item_q.dptr2;
        piece_q.list     <= gen_item_q.list;
        piece_q.from_ctx <= gen_from_ctx_q;
        piece_q.ctx      <= gen_item_q.ctx;
        piece_q.page     <= gen_page_q;
        piece_q.in_page  <= gen_in_page_q;
        piece_q.length   <= gen_len;
        piece_q.buf_addr <= gen_buf_q;
        piece_q.last     <= gen_last;
        piece_q.err      <= gen_err_q;
        piece_q.err_sc   <= gen_err_sc_q;
        piece_q.list_lane <= gen_list_lane;
        piece_q.dptr2_bad <= gen_dptr2_bad;
        piece_q.pi       <= PiEn ? gen_item_q.pi : '0;
      end else if (piece_move) begin
        piece_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ADDRESS AND CHECK
  // ---------------------------------------------------------------------------
  logic desc_valid_q;
  hn_desc_t desc_q;
  hn_prp_pi_t desc_pi_q;
  logic [BankW-1:0] piece_bank;
  logic [HostAddrW-1:0] base;
  logic bad;
  hn_desc_t desc_d;

  assign piece_bank = BankW'(piece_q.page - 1'b1);
  assign piece_move = piece_valid_q && (!desc_valid_q || desc_ready_i);

  logic [EntryBanks-1:0] lane_offset;

  always_comb begin
    for (int bank = 0; bank < EntryBanks; bank++) begin
      lane_offset[bank] = (rd_data_i[bank][InPageW-1:0] & mask) != '0;
    end
  end

  always_comb begin
    if (piece_q.page == '0) base = piece_q.dptr1;
    else if (!piece_q.list) base = piece_q.dptr2;
    else base = rd_data_i[piece_bank];
    bad = !piece_q.err && (piece_q.dptr2_bad || ((piece_q.list_lane & lane_offset) != '0));

    desc_d = '0;
    desc_d.tag = piece_q.owner.tag;
    desc_d.gen = piece_q.owner.gen;
    desc_d.reqid = piece_q.reqid;
    desc_d.fw = piece_q.fw;
    desc_d.to_host = piece_q.to_host;
    desc_d.buf_addr = piece_q.buf_addr;
    desc_d.bit_bucket = 1'b0;
    desc_d.last = piece_q.last || bad;
    desc_d.err = piece_q.err || bad;
    if (piece_q.err) begin
      desc_d.err_status = hn_status(SctGeneric, piece_q.err_sc);
    end else if (bad) begin
      desc_d.err_status = hn_status(SctGeneric, ScPrpOffsetInvalid);
    end else begin
      desc_d.host_addr = {base[HostAddrW-1:InPageW], (base[InPageW-1:0] & ~mask) | piece_q.in_page};
      desc_d.length = piece_q.length;
    end
  end

  // A bad entry ends the request here, so the generator drops its remaining pieces.
  assign kill = piece_move && bad && !piece_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
      desc_q       <= '0;
      desc_pi_q    <= '0;
    end else begin
      if (piece_move) begin
        desc_valid_q <= 1'b1;
        desc_q       <= desc_d;
        desc_pi_q    <= !PiEn ? '0 : piece_q.from_ctx ? ctx_pi_i[piece_q.ctx] : piece_q.pi;
      end else if (desc_ready_i) begin
        desc_valid_q <= 1'b0;
      end
    end
  end

  assign desc_valid_o = desc_valid_q;
  assign desc_o = desc_q;
  assign desc_pi_o = desc_pi_q;

  // Context release once its request has left the address stage
  assign release_valid_o = piece_move && piece_q.from_ctx && desc_d.last;
  assign release_ctx_o = piece_q.ctx;
  assign release_fail_o = bad;
  assign release_sc_o = ScPrpOffsetInvalid;

  assign idle_o = !next_valid_q && !gen_active_q && !piece_valid_q && !desc_valid_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(desc_stable_a, desc_valid_o, desc_ready_i, desc_o)
`ifndef SYNTHESIS
  logic [31:0] desc_page_end;
  logic entry_read;

  assign desc_page_end = 32'(desc_o.host_addr[InPageW-1:0] & mask) + 32'(desc_o.length);
  assign entry_read = produce && !gen_err_q && gen_item_q.list && (gen_page_q != '0);
`endif

  `HN_ASSERT_KNOWN(desc_valid_known_a, desc_valid_o)
  `HN_ASSERT(desc_known_a, desc_valid_o |-> !$isunknown(desc_o))
  `HN_ASSERT(desc_length_a, desc_valid_o |-> (desc_o.err == (desc_o.length == '0)))
  `HN_ASSERT(gen_fit_a,
             gen_active_q |-> (gen_fit_q == ({1'b0, gen_rem_q} <= (XferLenW + 1)'(gen_left_q))))
  `HN_ASSERT(desc_in_page_a, desc_valid_o && !desc_o.err |-> (desc_page_end <= 32'(page_size)))
  `HN_ASSERT(err_is_last_a, desc_valid_o && desc_o.err |-> desc_o.last)
  `HN_ASSERT(entry_in_window_a, entry_read |-> (32'(gen_page_q) <= MaxEntries))
  `HN_ASSERT(take_only_ready_a, take_valid_o |-> ready_i[take_ctx_o])
  `HN_ASSERT(kill_only_active_a, kill |-> gen_active_q)
  `HN_ASSERT(bad_split_a, piece_valid_q |-> (bad == (!piece_q.err && (piece_q.page != '0) &&
                                                     ((base[InPageW-1:0] & mask) != '0))))
  `HN_COVER(back_to_back_c, piece_move && desc_ready_i && desc_valid_q)
  `HN_COVER(bad_entry_c, piece_move && bad && piece_q.list)

endmodule
