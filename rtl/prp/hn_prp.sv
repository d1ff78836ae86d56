// PRP and SGL engine: DATA requests to page-sized transfer descriptors.
module hn_prp
  import hn_pkg::*;
  import hn_prp_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  hn_ctrl_t            ctrl_i,
    input  logic                xfer_valid_i,
    output logic                xfer_ready_o,
    input  hn_xfer_t            xfer_i,
    input  logic                hint_valid_i,
    input  hn_xfer_t            hint_i,
    input  logic                free_valid_i,
    input  logic     [TagW-1:0] free_tag_i,
    output logic                desc_valid_o,
    input  logic                desc_ready_i,
    output hn_desc_t            desc_o,
    output logic                ar_valid_o,
    input  logic                ar_ready_i,
    output hn_ax_t              ar_o,
    input  logic                r_valid_i,
    output logic                r_ready_o,
    input  hn_r_t               r_i,
    output logic                idle_o
);
  `include "hn_assert.svh"

  // The host mapping leads every request word. The boot build stores none of it.
  localparam int unsigned ItemPiW = $bits(hn_prp_pi_t);
  localparam int unsigned ItemW = $bits(hn_prp_item_t);
  localparam int unsigned DropW = PiEn ? 0 : ItemPiW;
  localparam int unsigned PosStoreW = $bits(hn_prp_pos_t) - DropW;
  localparam int unsigned PlaceStoreW = $bits(hn_prp_place_t) - DropW;
  localparam int unsigned ItemStoreW = ItemW - DropW;

  // ---------------------------------------------------------------------------
  // INPUTS
  // ---------------------------------------------------------------------------
  // Inputs open one cycle after reset, so nothing is taken while in reset.
  logic live_q;
  logic in_push_ready;
  logic fill_r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign xfer_ready_o = in_push_ready && live_q;
  assign r_ready_o = fill_r_ready && live_q;

  // FIFO levels and the control fields of other units are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] pos_level;
  logic [2:0] retry_level;
  logic [1:0] byp_level;
  hn_ctrl_t ctrl_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctrl_unused = ctrl_i;

  // ---------------------------------------------------------------------------
  // LIST HINTS
  // ---------------------------------------------------------------------------
  // A hint names a whole command at its release, so its list can be read before
  // the first DATA request. It only starts reads early, so it has no ready: a
  // waiting hint is replaced by the next one, and one is dropped during a data
  // abort, after which the command's requests read the list as they would
  // without it. A waiting hint enters only in a cycle without a request on the
  // port. The register loads on the hint's valid alone, so the port handshake
  // and the controls stay off its wide enable.
  logic hint_valid_q;
  hn_xfer_t hint_q;
  logic hint_take;
  logic in_hint;  // the input takes the hint this cycle
  hn_xfer_t in_xfer;
  logic hint_freed;  // the waiting hint's tag was freed
  logic hint_stale;  // the hint entering placement was freed on its way

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_valid_q <= 1'b0;
      hint_q <= '0;
    end else begin
      hint_valid_q <= (hint_valid_i || (hint_valid_q && !hint_take && !hint_freed)) && live_q &&
          !ctrl_i.data_abort && !ctrl_i.clear;
      if (hint_valid_i) hint_q <= hint_i;
    end
  end

  assign in_hint   = !xfer_valid_i;
  assign hint_take = hint_valid_q && in_hint && in_push_ready && live_q;
  assign in_xfer   = in_hint ? hint_q : xfer_i;

  // ---------------------------------------------------------------------------
  // HOST BYTES
  // ---------------------------------------------------------------------------
  // In the enterprise build the stages that convert ranges to host bytes take
  // the requests in place of the input queue. Their ready comes from their own
  // valid flags, so the port ready still depends on flops only.
  logic in_valid;  // a request waits in the input queue
  logic host_valid;
  logic host_ready;
  // The command's PI fields and mark reach the positions through host_pi.
  /* verilator lint_off UNUSEDSIGNAL */
  hn_xfer_t host_xfer;
  /* verilator lint_on UNUSEDSIGNAL */
  hn_prp_pi_t host_pi;
  logic host_hint;
  logic host_idle;

  if (PiEn) begin : g_host
    hn_prp_host u_host (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i ((xfer_valid_i && live_q) || hint_take),
        .in_ready_o (in_push_ready),
        .in_i       (in_xfer),
        .in_hint_i  (in_hint),
        .out_valid_o(host_valid),
        .out_ready_i(host_ready),
        .out_o      (host_xfer),
        .out_pi_o   (host_pi),
        .out_hint_o (host_hint),
        .idle_o     (host_idle)
    );

    assign in_valid = 1'b0;
  end else begin : g_no_host
    /* verilator lint_off UNUSEDSIGNAL */
    logic [1:0] in_level;
    logic unused_pi;
    /* verilator lint_on UNUSEDSIGNAL */

    hn_fifo #(
        .Width($bits(hn_xfer_t) + 1),
        .Depth(2)
    ) u_in_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (1'b0),
        .push_valid_i((xfer_valid_i && live_q) || hint_take),
        .push_ready_o(in_push_ready),
        .push_data_i ({in_hint, in_xfer}),
        .pop_valid_o (in_valid),
        .pop_ready_i (host_ready),
        .pop_data_o  ({host_hint, host_xfer}),
        .level_o     (in_level)
    );

    // Without metadata every range is already in host bytes.
    assign unused_pi = ^{host_xfer.pi, host_xfer.mark};
    assign host_valid = in_valid;
    assign host_pi = '0;
    assign host_idle = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // POSITIONS
  // ---------------------------------------------------------------------------
  // Byte positions are counted from the start of PRP1's page, so a page index
  // is a plain shift. The request end is summed here beside its start, because
  // the page stage behind the FIFO select has no time for an add.
  logic pos_valid;
  logic pos_ready;  // taken by the page stage
  // The boot build stores no host mapping of a request.
  /* verilator lint_off UNUSEDSIGNAL */
  hn_prp_pos_t pos_new;
  /* verilator lint_on UNUSEDSIGNAL */
  hn_prp_pos_t pos;
  logic [PosW-1:0] in_base;  // position of the transfer's first byte
  logic [InPageW-1:0] in_offset;
  logic in_sgl;

  assign in_offset = host_xfer.dptr1[InPageW-1:0] & page_mask(ctrl_i.mps);
  assign in_sgl = SglEn && (host_xfer.psdt != PsdtPrp);
  assign in_base = in_sgl ? '0 : PosW'(in_offset);

  always_comb begin
    pos_new = '0;
    pos_new.item.owner = '{tag: host_xfer.req.tag, gen: host_xfer.req.gen};
    pos_new.item.reqid = host_xfer.req.reqid;
    pos_new.item.fw = host_xfer.req.fw;
    pos_new.item.to_host = host_xfer.to_host;
    pos_new.item.start = in_base + PosW'(host_xfer.req.offset);
    pos_new.item.length = host_xfer.req.length;
    pos_new.item.buf_addr = host_xfer.req.buf_addr;
    pos_new.item.dptr1 = host_xfer.dptr1;
    pos_new.item.dptr2 = host_xfer.dptr2;
    pos_new.item.list = 1'b0;
    pos_new.item.sgl = in_sgl;
    pos_new.item.bad = !in_sgl && (host_xfer.dptr1[1:0] != 2'b00);
    pos_new.item.bad_sc = ScPrpOffsetInvalid;
    pos_new.item.ctx = '0;
    pos_new.item.pi = host_pi;
    pos_new.finish = in_base + PosW'(host_xfer.req.offset) + PosW'(host_xfer.req.length) - PosW'(1);
    pos_new.total = PosW'(in_offset) + PosW'(host_xfer.req.total) - PosW'(1);
    pos_new.hint = host_hint;
  end

  // Positions wait in two registered slots, so the take of the page stage,
  // which hangs on the placement, only moves their pointers.
  logic [PosStoreW-1:0] pos_word;

  assign pos = hn_prp_pos_t'(pos_word);

  hn_fifo #(
      .Width(PosStoreW),
      .Depth(2)
  ) u_pos_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(host_valid),
      .push_ready_o(host_ready),
      .push_data_i (pos_new[PosStoreW-1:0]),
      .pop_valid_o (pos_valid),
      .pop_ready_i (pos_ready),
      .pop_data_o  (pos_word),
      .level_o     (pos_level)
  );

  // ---------------------------------------------------------------------------
  // PAGES
  // ---------------------------------------------------------------------------
  // A request that finds its context busy with another request, or no context
  // free, steps aside into the retry queue, so requests of other commands pass.
  // A hint needs a context only for a PRP list that fits one, which host bytes
  // of interleaved metadata can pass, and is dropped otherwise.
  logic page_valid_q;
  logic page_load;
  logic page_done;
  hn_prp_place_t page_q;
  hn_prp_place_t pos_place;
  logic [PageIdxW-1:0] start_page;
  logic [PageIdxW-1:0] end_page;
  logic [PageIdxW-1:0] total_page;
  logic retry_push;
  logic retry_ready;
  logic retry_valid;
  logic retry_pop;
  hn_prp_place_t retry_head;
  logic retry_turn_q;
  logic take_retry;
  logic placed;

  assign start_page = page_index(pos.item.start, ctrl_i.mps);
  assign end_page   = page_index(pos.finish, ctrl_i.mps);
  assign total_page = page_index(pos.total, ctrl_i.mps);

  always_comb begin
    pos_place = '0;
    pos_place.item = pos.item;
    pos_place.item.list = (total_page >= PageIdxW'(2)) && !pos.item.sgl;
    pos_place.ctx = (pos.item.sgl && !pos.hint)
                  || ((total_page >= PageIdxW'(2)) && (end_page != '0) && !pos.item.bad
                      && (!pos.hint || ((total_page <= PageIdxW'(MaxEntries)) && !hint_stale)));
    pos_place.need = EntryCntW'(end_page);
    pos_place.first = (start_page == '0) ? '0 : EntryCntW'(start_page - 1'b1);
    pos_place.total = EntryCntW'(total_page);
    pos_place.hint = pos.hint;
  end

  assign retry_push = page_valid_q && !placed && retry_ready;
  assign page_done  = placed || retry_push;
  assign page_load  = !page_valid_q || page_done;
  assign take_retry = retry_valid && (retry_turn_q || !pos_valid);
  assign retry_pop  = page_load && take_retry;
  assign pos_ready  = page_load && !take_retry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_valid_q <= 1'b0;
      page_q       <= '0;
      retry_turn_q <= 1'b0;
    end else if (page_load) begin
      page_valid_q <= take_retry || pos_valid;
      page_q       <= take_retry ? retry_head : pos_place;
      if (take_retry || pos_valid) retry_turn_q <= !take_retry;
    end
  end

  logic [PlaceStoreW-1:0] retry_word;

  assign retry_head = hn_prp_place_t'(retry_word);

  hn_fifo #(
      .Width(PlaceStoreW),
      .Depth(4)
  ) u_retry_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(retry_push),
      .push_ready_o(retry_ready),
      .push_data_i (page_q[PlaceStoreW-1:0]),
      .pop_valid_o (retry_valid),
      .pop_ready_i (retry_pop),
      .pop_data_o  (retry_word),
      .level_o     (retry_level)
  );

  // ---------------------------------------------------------------------------
  // CONTEXT TABLE
  // ---------------------------------------------------------------------------
  logic [NumCtx-1:0] valid;
  hn_prp_owner_t [NumCtx-1:0] owner;
  logic [NumCtx-1:0] failed;
  logic [NumCtx-1:0][7:0] fail_sc;
  logic [NumCtx-1:0][EntryCntW-1:0] lo;
  logic [NumCtx-1:0][EntryCntW-1:0] fetched;
  logic [NumCtx-1:0][EntryCntW-1:0] first;
  logic [NumCtx-1:0][EntryCntW-1:0] total;
  logic [NumCtx-1:0] firm;
  logic [NumCtx-1:0] parked;
  logic [NumCtx-1:0] busy;
  logic [NumCtx-1:0] want;
  logic [NumCtx-1:0] ready;
  logic [NumCtx-1:0] sgl_ready;

  logic fill_done_valid;
  hn_prp_fill_t fill_done;
  logic hint_end_valid;
  logic [CtxW-1:0] hint_end_ctx;
  logic take_valid;
  logic [CtxW-1:0] take_ctx;
  logic release_valid;
  logic [CtxW-1:0] release_ctx;
  logic release_fail;
  logic [7:0] release_sc;
  logic sgl_take_valid;
  logic [CtxW-1:0] sgl_take_ctx;
  logic sgl_release_valid;
  logic [CtxW-1:0] sgl_release_ctx;
  logic sgl_release_fail;
  logic [7:0] sgl_release_sc;

  logic park;
  logic alloc;
  logic hint_alloc;
  logic ahead_ok;
  logic ahead_left;
  logic [CtxW-1:0] park_idx;
  logic byp_push;
  logic byp_ready;
  logic [NumCtx-1:0] freed;  // contexts of a freed tag

  hn_prp_cache u_cache (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (ctrl_i.clear),
      .abort_i            (ctrl_i.data_abort),
      .place_valid_i      (page_valid_q),
      .place_i            (page_q),
      .place_load_i       (page_load),
      .place_next_owner_i (take_retry ? retry_head.item.owner : pos_place.item.owner),
      .park_o             (park),
      .alloc_o            (alloc),
      .park_ctx_o         (park_idx),
      .hint_alloc_o       (hint_alloc),
      .busy_i             (busy),
      .ahead_ok_i         (ahead_ok),
      .take_valid_i       (take_valid),
      .take_ctx_i         (take_ctx),
      .sgl_take_valid_i   (sgl_take_valid),
      .sgl_take_ctx_i     (sgl_take_ctx),
      .release_valid_i    (release_valid),
      .release_ctx_i      (release_ctx),
      .release_fail_i     (release_fail),
      .release_sc_i       (release_sc),
      .sgl_release_valid_i(sgl_release_valid),
      .sgl_release_ctx_i  (sgl_release_ctx),
      .sgl_release_fail_i (sgl_release_fail),
      .sgl_release_sc_i   (sgl_release_sc),
      .fill_done_valid_i  (fill_done_valid),
      .fill_done_i        (fill_done),
      .hint_end_valid_i   (hint_end_valid),
      .hint_end_ctx_i     (hint_end_ctx),
      .freed_i            (freed),
      .valid_o            (valid),
      .owner_o            (owner),
      .failed_o           (failed),
      .fail_sc_o          (fail_sc),
      .lo_o               (lo),
      .fetched_o          (fetched),
      .first_o            (first),
      .total_o            (total),
      .firm_o             (firm),
      .parked_o           (parked),
      .want_o             (want),
      .ahead_left_o       (ahead_left),
      .ready_o            (ready),
      .sgl_ready_o        (sgl_ready)
  );

  // A hint is done at placement, whether it takes a context or not.
  assign byp_push = page_valid_q && !page_q.ctx && !page_q.hint;
  assign placed   = (byp_push && byp_ready) || park || (page_valid_q && page_q.hint);

  // ---------------------------------------------------------------------------
  // TAG FREES
  // ---------------------------------------------------------------------------
  // The tracker's tag free ends every context of the tag. Hints of the tag on
  // their way to placement are dropped, so none takes a context after it.
  hn_prp_free u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .free_valid_i(free_valid_i && live_q),
      .free_tag_i  (free_tag_i),
      .wait_tag_i  (hint_q.req.tag),
      .wait_freed_o(hint_freed),
      .hint_enter_i(hint_take),
      .hint_place_i(page_valid_q && page_q.hint),
      .next_tag_i  (pos.item.owner.tag),
      .next_stale_o(hint_stale),
      .owner_i     (owner),
      .alloc_i     (alloc),
      .alloc_ctx_i (park_idx),
      .release_o   (freed)
  );

  // ---------------------------------------------------------------------------
  // PARKED REQUESTS AND BYPASS
  // ---------------------------------------------------------------------------
  hn_prp_item_t park_wdata;
  hn_prp_item_t park_rdata;
  logic byp_valid;
  hn_prp_item_t byp_item;
  logic byp_pop;

  always_comb begin
    park_wdata = page_q.item;
    park_wdata.ctx = park_idx;
  end

  // The host mapping of a parked request is kept per context in flops and read
  // where its descriptors are formed, which is before the context is released.
  // So the park RAMs keep the width and the flop array they have without PI.
  logic [ItemW-ItemPiW-1:0] park_rest;
  hn_prp_pi_t [NumCtx-1:0] ctx_pi;

  hn_ram_1r1w #(
      .Words(NumCtx),
      .Width(ItemW - ItemPiW)
  ) u_park_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (park),
      .waddr_i(park_idx),
      .wdata_i(park_wdata[ItemW-ItemPiW-1:0]),
      .wmask_i(1'b1),
      .re_i   (take_valid),
      .raddr_i(take_ctx),
      .rdata_o(park_rest)
  );

  assign park_rdata = hn_prp_item_t'(park_rest);

  if (PiEn) begin : g_ctx_pi
    hn_prp_pi_t [NumCtx-1:0] ctx_pi_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) ctx_pi_q <= '0;
      else if (park) ctx_pi_q[park_idx] <= park_wdata.pi;
    end

    assign ctx_pi = ctx_pi_q;
  end else begin : g_no_ctx_pi
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_park_pi;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_park_pi = ^park_wdata.pi;
    assign ctx_pi = '0;
  end

  logic [ItemStoreW-1:0] byp_word;

  assign byp_item = hn_prp_item_t'(byp_word);

  hn_fifo #(
      .Width(ItemStoreW),
      .Depth(2)
  ) u_byp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(byp_push),
      .push_ready_o(byp_ready),
      .push_data_i (page_q.item[ItemStoreW-1:0]),
      .pop_valid_o (byp_valid),
      .pop_ready_i (byp_pop),
      .pop_data_o  (byp_word),
      .level_o     (byp_level)
  );

  // ---------------------------------------------------------------------------
  // LIST ENTRIES
  // ---------------------------------------------------------------------------
  logic [EntryBanks-1:0] wr_en;
  logic [EntryBanks-1:0][BankAddrW-1:0] wr_addr;
  logic [EntryBanks-1:0][QwordW-1:0] wr_data;
  logic [EntryBanks-1:0] rd_en;
  logic [EntryBanks-1:0][BankAddrW-1:0] rd_addr;
  logic [EntryBanks-1:0][QwordW-1:0] rd_data;

  for (genvar bank = 0; bank < EntryBanks; bank++) begin : g_bank
    hn_ram_1r1w #(
        .Words(BankWords),
        .Width(QwordW)
    ) u_entry_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr_en[bank]),
        .waddr_i(wr_addr[bank]),
        .wdata_i(wr_data[bank]),
        .wmask_i(1'b1),
        .re_i   (rd_en[bank]),
        .raddr_i(rd_addr[bank]),
        .rdata_o(rd_data[bank])
    );
  end

  logic fill_idle;
  logic fill_ar_valid;
  logic fill_ar_ready;
  hn_ax_t fill_ar;
  logic fill_r_valid;
  logic sgl_ar_valid;
  logic sgl_ar_ready;
  hn_ax_t sgl_ar;
  logic sgl_read_open;
  logic [MAxiIdW-1:0] sgl_read_id;
  logic sgl_r_valid;

  // The SGL walk has one read open at a time, on an ID of its own.
  assign sgl_r_valid  = r_valid_i && sgl_read_open && (r_i.id == sgl_read_id);
  assign fill_r_valid = r_valid_i && !sgl_r_valid;

  hn_prp_fill u_fill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mps_i           (ctrl_i.mps),
      .freed_i         (freed),
      .want_i          (want),
      .parked_i        (parked),
      .ahead_ok_o      (ahead_ok),
      .alloc_valid_i   (alloc),
      .alloc_ctx_i     (park_idx),
      .alloc_base_i    (page_q.item.dptr2),
      .lo_i            (lo),
      .first_i         (first),
      .fetched_i       (fetched),
      .total_i         (total),
      .firm_i          (firm),
      .valid_i         (valid),
      .owner_i         (owner),
      .busy_o          (busy),
      .ar_valid_o      (fill_ar_valid),
      .ar_ready_i      (fill_ar_ready),
      .ar_o            (fill_ar),
      .r_valid_i       (fill_r_valid),
      .r_ready_o       (fill_r_ready),
      .r_i             (r_i),
      .wr_en_o         (wr_en),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .done_valid_o    (fill_done_valid),
      .done_o          (fill_done),
      .hint_end_valid_o(hint_end_valid),
      .hint_end_ctx_o  (hint_end_ctx),
      .idle_o          (fill_idle)
  );

  // ---------------------------------------------------------------------------
  // EXPANSION
  // ---------------------------------------------------------------------------
  logic expand_idle;
  logic prp_desc_valid;
  logic prp_desc_ready;
  hn_desc_t prp_desc;
  hn_prp_pi_t prp_desc_pi;

  hn_prp_expand u_expand (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mps_i          (ctrl_i.mps),
      .abort_i        (ctrl_i.data_abort),
      .byp_valid_i    (byp_valid),
      .byp_ready_o    (byp_pop),
      .byp_i          (byp_item),
      .ready_i        (ready),
      .failed_i       (failed),
      .fail_sc_i      (fail_sc),
      .take_valid_o   (take_valid),
      .take_ctx_o     (take_ctx),
      .park_i         (park_rdata),
      .rd_en_o        (rd_en),
      .rd_addr_o      (rd_addr),
      .rd_data_i      (rd_data),
      .release_valid_o(release_valid),
      .release_ctx_o  (release_ctx),
      .release_fail_o (release_fail),
      .release_sc_o   (release_sc),
      .desc_valid_o   (prp_desc_valid),
      .desc_ready_i   (prp_desc_ready),
      .desc_o         (prp_desc),
      .ctx_pi_i       (ctx_pi),
      .desc_pi_o      (prp_desc_pi),
      .idle_o         (expand_idle)
  );

  // ---------------------------------------------------------------------------
  // SGL WALK
  // ---------------------------------------------------------------------------
  logic sgl_idle;
  logic sgl_desc_valid;
  logic sgl_desc_ready;
  hn_desc_t sgl_desc;
  hn_prp_pi_t sgl_desc_pi;

  if (SglEn) begin : g_sgl
    hn_prp_item_t sgl_park_rdata;
    logic [ItemW-ItemPiW-1:0] sgl_park_rest;

    hn_ram_1r1w #(
        .Words(NumCtx),
        .Width(ItemW - ItemPiW)
    ) u_sgl_park_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (park && page_q.item.sgl),
        .waddr_i(park_idx),
        .wdata_i(park_wdata[ItemW-ItemPiW-1:0]),
        .wmask_i(1'b1),
        .re_i   (sgl_take_valid),
        .raddr_i(sgl_take_ctx),
        .rdata_o(sgl_park_rest)
    );

    assign sgl_park_rdata = hn_prp_item_t'(sgl_park_rest);

    hn_prp_sgl u_sgl (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .mps_i          (ctrl_i.mps),
        .abort_i        (ctrl_i.data_abort),
        .clear_i        (ctrl_i.clear),
        .alloc_valid_i  (alloc),
        .alloc_ctx_i    (park_idx),
        .ready_i        (sgl_ready),
        .failed_i       (failed),
        .fail_sc_i      (fail_sc),
        .take_valid_o   (sgl_take_valid),
        .take_ctx_o     (sgl_take_ctx),
        .park_i         (sgl_park_rdata),
        .ar_valid_o     (sgl_ar_valid),
        .ar_ready_i     (sgl_ar_ready),
        .ar_o           (sgl_ar),
        .read_open_o    (sgl_read_open),
        .read_id_o      (sgl_read_id),
        .r_valid_i      (sgl_r_valid),
        .r_i            (r_i),
        .release_valid_o(sgl_release_valid),
        .release_ctx_o  (sgl_release_ctx),
        .release_fail_o (sgl_release_fail),
        .release_sc_o   (sgl_release_sc),
        .desc_valid_o   (sgl_desc_valid),
        .desc_ready_i   (sgl_desc_ready),
        .desc_o         (sgl_desc),
        .ctx_pi_i       (ctx_pi),
        .desc_pi_o      (sgl_desc_pi),
        .idle_o         (sgl_idle)
    );
  end else begin : g_no_sgl
    // The boot build has no SGL walker, so its handshakes end here.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_sgl;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_sgl = ^{sgl_ready, sgl_ar_ready, sgl_desc_ready};
    assign sgl_take_valid = 1'b0;
    assign sgl_take_ctx = '0;
    assign sgl_ar_valid = 1'b0;
    assign sgl_ar = '0;
    assign sgl_read_open = 1'b0;
    assign sgl_read_id = '0;
    assign sgl_release_valid = 1'b0;
    assign sgl_release_ctx = '0;
    assign sgl_release_fail = 1'b0;
    assign sgl_release_sc = '0;
    assign sgl_desc_valid = 1'b0;
    assign sgl_desc = '0;
    assign sgl_desc_pi = '0;
    assign sgl_idle = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // OUTPUT MERGE
  // ---------------------------------------------------------------------------
  // Pieces of one request stay together, so the lock holds from a request's
  // first offered piece to its last one taken.
  hn_prp_out_e out_lock_q, out_lock_d;
  logic out_turn_q;
  logic out_sgl;
  logic merge_valid;
  logic merge_ready;
  hn_desc_t merge_desc;
  hn_prp_pi_t merge_pi;
  logic map_idle;

  always_comb begin
    unique case (out_lock_q)
      OutPrp:  out_sgl = 1'b0;
      OutSgl:  out_sgl = 1'b1;
      default: out_sgl = sgl_desc_valid && (!prp_desc_valid || out_turn_q);
    endcase
    merge_valid = out_sgl ? sgl_desc_valid : prp_desc_valid;
    merge_desc = out_sgl ? sgl_desc : prp_desc;
    merge_pi = out_sgl ? sgl_desc_pi : prp_desc_pi;
    prp_desc_ready = merge_ready && !out_sgl;
    sgl_desc_ready = merge_ready && out_sgl;
    out_lock_d = out_lock_q;
    if (merge_valid && merge_ready && merge_desc.last) out_lock_d = OutNone;
    else if (merge_valid) out_lock_d = out_sgl ? OutSgl : OutPrp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_lock_q <= OutNone;
      out_turn_q <= 1'b0;
    end else begin
      out_lock_q <= out_lock_d;
      if (out_lock_q == OutNone && merge_valid) out_turn_q <= !out_sgl;
    end
  end

  // Block slots and the metadata run are placed behind the merge, so one
  // stage serves the list expansion and the SGL walk alike.
  if (PiEn) begin : g_map
    hn_prp_map u_map (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .in_valid_i  (merge_valid),
        .in_ready_o  (merge_ready),
        .in_desc_i   (merge_desc),
        .in_pi_i     (merge_pi),
        .desc_valid_o(desc_valid_o),
        .desc_ready_i(desc_ready_i),
        .desc_o      (desc_o),
        .idle_o      (map_idle)
    );
  end else begin : g_no_map
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_merge_pi;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_merge_pi = ^merge_pi;
    assign desc_valid_o = merge_valid;
    assign desc_o = merge_desc;
    assign merge_ready = desc_ready_i;
    assign map_idle = 1'b1;
  end

  // AR merge, held while an offer waits
  logic ar_hold_q;
  logic ar_sgl_q;
  logic ar_sgl;
  logic ar_sgl_turn;

  assign ar_sgl_turn = sgl_ar_valid && (!fill_ar_valid || ar_sgl_q);
  assign ar_sgl = ar_hold_q ? ar_sgl_q : ar_sgl_turn;
  assign ar_valid_o = ar_sgl ? sgl_ar_valid : fill_ar_valid;
  assign ar_o = ar_sgl ? sgl_ar : fill_ar;
  assign fill_ar_ready = ar_ready_i && !ar_sgl;
  assign sgl_ar_ready = ar_ready_i && ar_sgl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q <= 1'b0;
      ar_sgl_q  <= 1'b0;
    end else begin
      ar_hold_q <= ar_valid_o && !ar_ready_i;
      if (ar_valid_o && !ar_ready_i) ar_sgl_q <= ar_sgl;
      else if (ar_valid_o) ar_sgl_q <= !ar_sgl;
    end
  end

  assign idle_o = !hint_valid_q && !in_valid && host_idle && !pos_valid && !page_valid_q
                && !retry_valid && !byp_valid && (parked == '0) && !ahead_left && fill_idle
                && expand_idle && sgl_idle && map_idle;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(xfer_stable_a, xfer_valid_i, xfer_ready_o, xfer_i)
  `HN_ASSERT(xfer_not_empty_a, xfer_valid_i |-> (xfer_i.req.length != '0))
  `HN_ASSERT_KNOWN(xfer_valid_known_a, xfer_valid_i)
  `HN_ASSERT_KNOWN(idle_known_a, idle_o)
  `HN_ASSERT(r_only_when_ready_a, r_valid_i |-> r_ready_o)
  `HN_ASSERT(
      list_fits_window_a,
      page_valid_q && page_q.ctx && !page_q.item.sgl |-> (page_q.total <= EntryCntW'(MaxEntries)))
  `HN_ASSERT(need_within_list_a,
             page_valid_q && page_q.ctx && !page_q.item.sgl |-> (page_q.need <= page_q.total))
  `HN_ASSERT_STABLE(desc_stable_a, desc_valid_o, desc_ready_i, desc_o)
  `HN_ASSERT_STABLE(ar_stable_a, ar_valid_o, ar_ready_i, ar_o)
  `HN_ASSERT_KNOWN(hint_valid_known_a, hint_valid_i)
  `HN_ASSERT(hint_ctx_prp_a, page_valid_q && page_q.hint && page_q.ctx |-> !page_q.item.sgl)
  `HN_ASSERT(hint_never_retried_a, retry_push |-> !page_q.hint)
  `HN_ASSERT(hint_alloc_only_a, hint_alloc |-> page_valid_q && page_q.hint && alloc && !park)
  `HN_COVER(hint_replaced_c, hint_valid_i && hint_valid_q && !hint_take)
  `HN_COVER(hint_waits_c, hint_valid_q && xfer_valid_i)
  `HN_COVER(hint_no_context_c, page_valid_q && page_q.hint && page_q.ctx && !alloc)

endmodule
