// Context table of the list cache: owners, pins, LRU order and readiness.
module hn_prp_cache
  import hn_pkg::*;
  import hn_prp_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  logic                                      abort_i,
    input  logic                                      place_valid_i,
    input  hn_prp_place_t                             place_i,
    input  logic                                      place_load_i,
    input  hn_prp_owner_t                             place_next_owner_i,
    output logic                                      park_o,
    output logic                                      alloc_o,
    output logic          [  CtxW-1:0]                park_ctx_o,
    output logic                                      hint_alloc_o,
    input  logic          [NumCtx-1:0]                busy_i,
    input  logic                                      ahead_ok_i,
    input  logic                                      take_valid_i,
    input  logic          [  CtxW-1:0]                take_ctx_i,
    input  logic                                      sgl_take_valid_i,
    input  logic          [  CtxW-1:0]                sgl_take_ctx_i,
    input  logic                                      release_valid_i,
    input  logic          [  CtxW-1:0]                release_ctx_i,
    input  logic                                      release_fail_i,
    input  logic          [       7:0]                release_sc_i,
    input  logic                                      sgl_release_valid_i,
    input  logic          [  CtxW-1:0]                sgl_release_ctx_i,
    input  logic                                      sgl_release_fail_i,
    input  logic          [       7:0]                sgl_release_sc_i,
    input  logic                                      fill_done_valid_i,
    input  hn_prp_fill_t                              fill_done_i,
    input  logic                                      hint_end_valid_i,
    input  logic          [  CtxW-1:0]                hint_end_ctx_i,
    input  logic          [NumCtx-1:0]                freed_i,
    output logic          [NumCtx-1:0]                valid_o,
    output hn_prp_owner_t [NumCtx-1:0]                owner_o,
    output logic          [NumCtx-1:0]                failed_o,
    output logic          [NumCtx-1:0][          7:0] fail_sc_o,
    output logic          [NumCtx-1:0][EntryCntW-1:0] lo_o,
    output logic          [NumCtx-1:0][EntryCntW-1:0] fetched_o,
    output logic          [NumCtx-1:0][EntryCntW-1:0] first_o,
    output logic          [NumCtx-1:0][EntryCntW-1:0] total_o,
    output logic          [NumCtx-1:0]                firm_o,
    output logic          [NumCtx-1:0]                parked_o,
    output logic          [NumCtx-1:0]                want_o,
    output logic                                      ahead_left_o,
    output logic          [NumCtx-1:0]                ready_o,
    output logic          [NumCtx-1:0]                sgl_ready_o
);
  `include "hn_assert.svh"

  localparam int unsigned RankW = CtxW;
  localparam int unsigned GroupW = 4;  // contexts searched together for a victim
  localparam int unsigned Groups = (NumCtx + GroupW - 1) / GroupW;

  // Lowest set bit, searched within groups and then across them, so neither
  // search runs through every context
  function automatic logic [CtxW-1:0] lowest_set(input logic [NumCtx-1:0] bits);
    logic [Groups-1:0] group_any;
    logic [Groups-1:0][CtxW-1:0] group_low;
    logic [CtxW-1:0] low;
    for (int g = 0; g < int'(Groups); g++) begin
      group_any[g] = 1'b0;
      group_low[g] = '0;
      for (int k = int'(GroupW) - 1; k >= 0; k--) begin
        if ((g * int'(GroupW) + k < int'(NumCtx)) && bits[g*GroupW+k]) begin
          group_any[g] = 1'b1;
          group_low[g] = CtxW'(g * GroupW + k);
        end
      end
    end
    low = '0;
    for (int g = int'(Groups) - 1; g >= 0; g--) begin
      if (group_any[g]) low = group_low[g];
    end
    return low;
  endfunction

  // ---------------------------------------------------------------------------
  // CONTEXT TABLE
  // ---------------------------------------------------------------------------
  logic [NumCtx-1:0] valid_q;
  hn_prp_owner_t [NumCtx-1:0] owner_q;
  logic [NumCtx-1:0] failed_q;
  logic [NumCtx-1:0][7:0] fail_sc_q;
  logic [NumCtx-1:0] read_err_q;  // entries from fetched_q on are lost
  logic [NumCtx-1:0][7:0] read_sc_q;
  logic [NumCtx-1:0][EntryCntW-1:0] lo_q;  // entries present start here
  logic [NumCtx-1:0][EntryCntW-1:0] fetched_q;  // and end here
  logic [NumCtx-1:0][EntryCntW-1:0] first_q;
  logic [NumCtx-1:0][EntryCntW-1:0] need_q;
  logic [NumCtx-1:0][EntryCntW-1:0] total_q;
  logic [NumCtx-1:0] sgl_q;  // owner uses an SGL
  logic [NumCtx-1:0] parked_q;
  logic [NumCtx-1:0] taken_q;
  logic [NumCtx-1:0] hinted_q;  // reads on to the list end without a request
  logic [NumCtx-1:0] firm_q;  // the total is a request's, not a hint's
  logic [NumCtx-1:0] held_q;  // the hinted read waits for a request's total
  logic [NumCtx-1:0] spent_q;  // a request has taken the last entry
  logic [NumCtx-1:0] hint_new_q;  // hinted in the cycle before, rank not yet moved
  logic [NumCtx-1:0][RankW-1:0] rank_q;  // 0 is least recently used
  logic touch_valid_q;
  logic [CtxW-1:0] touch_idx_q;

  logic [NumCtx-1:0] pinned;
  logic [NumCtx-1:0] present;  // the parked request finds all its entries

  // Lookup and victim
  logic [NumCtx-1:0] hit;
  logic hit_any;
  logic [CtxW-1:0] hit_idx;
  logic [NumCtx-1:0] pinned_next;
  logic [NumCtx-1:0] lru_free;
  logic [NumCtx-1:0] reuse_free;
  logic [CtxW-1:0] victim_next;
  logic victim_valid_q;
  logic victim_reuse_q;  // the victim is empty or spent
  logic [CtxW-1:0] victim_q;
  logic victim_any;
  logic park;
  logic alloc;
  logic hint_alloc;
  logic [CtxW-1:0] park_idx;

  // A context just taken by a hint is pinned for one cycle, until its rank
  // has moved, so the victim search does not take it as least recently used.
  assign pinned = parked_q | busy_i | hint_new_q;

  // Owners are matched as the request enters placement, against the table
  // with the allocation of that cycle, so the compare stays off the placement.
  logic [NumCtx-1:0] hit_next;
  logic [NumCtx-1:0] owner_hit_q;

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      hit_next[i] = (alloc && (park_idx == CtxW'(i))) ? (place_i.item.owner == place_next_owner_i) :
          (owner_q[i] == place_next_owner_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) owner_hit_q <= '0;
    else if (place_load_i) owner_hit_q <= hit_next;
  end

  always_comb begin
    hit = valid_q & owner_hit_q;
    hit_any = |hit;
    hit_idx = '0;
    for (int i = NumCtx - 1; i >= 0; i--) begin
      if (hit[i]) hit_idx = CtxW'(i);
    end
  end

  // An empty or spent context goes first, else the least recently used
  // unpinned one. A hint takes only the first kind, so it never evicts a list
  // whose entries a request may still need.
  // The victim is chosen a cycle ahead, with the context that a request may
  // park on now counted as pinned, so the rank compare stays off the placement.
  // A victim pinned since then is not taken, and the request tries again.
  // Both the hit and the current victim count as pinned while a request is
  // placed, which keeps the hit reduction off the victim path.
  always_comb begin
    pinned_next = pinned;
    if (place_valid_i && place_i.ctx) pinned_next = pinned | hit | (NumCtx'(1) << victim_q);
    for (int i = 0; i < NumCtx; i++) begin
      reuse_free[i] = (!valid_q[i] || spent_q[i]) && !pinned_next[i];
      lru_free[i]   = !pinned_next[i];
      for (int j = 0; j < NumCtx; j++) begin
        if (j != i && !pinned_next[j] && rank_q[j] < rank_q[i]) lru_free[i] = 1'b0;
      end
    end
    victim_next = (reuse_free != '0) ? lowest_set(reuse_free) : lowest_set(lru_free);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_valid_q <= 1'b0;
      victim_reuse_q <= 1'b0;
      victim_q <= '0;
    end else begin
      victim_valid_q <= (pinned_next != '1);
      victim_reuse_q <= (reuse_free != '0);
      victim_q <= victim_next;
    end
  end

  assign victim_any = victim_valid_q && !pinned[victim_q];

  // A request parks on its own context, or takes a victim. A hint of a command
  // that has no context takes an empty or spent one, else it is dropped.
  always_comb begin
    park = 1'b0;
    alloc = 1'b0;
    hint_alloc = 1'b0;
    park_idx = hit_any ? hit_idx : victim_q;
    if (place_valid_i && place_i.ctx) begin
      if (place_i.hint) begin
        hint_alloc = !hit_any && victim_any && victim_reuse_q;
        alloc = hint_alloc;
      end else if (hit_any) begin
        park = !parked_q[hit_idx];
      end else begin
        park  = victim_any;
        alloc = victim_any;
      end
    end
  end

  assign park_o = park;
  assign alloc_o = alloc;
  assign hint_alloc_o = hint_alloc;
  assign park_ctx_o = park_idx;

  // Readiness
  // A context reads while a request is parked on it, first the entries that
  // request lacks and then ahead to the end of the transfer. A hinted context
  // also reads ahead with no request parked, when the fill allows it. Other
  // lists are not read once their command has no request left here. A failed
  // list read fails only the requests that need entries the context does not
  // hold.
  logic [NumCtx-1:0] lost;  // the parked request needs an entry lost to a read error
  logic [NumCtx-1:0] ahead;
  logic [NumCtx-1:0] can_read;
  logic [NumCtx-1:0] keep_reading;
  logic [NumCtx-1:0] hint_left;  // a hinted list still has entries to read

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      present[i] = (first_q[i] >= lo_q[i]) && (need_q[i] <= fetched_q[i]);
      lost[i] = read_err_q[i] && !present[i];
      ahead[i] = fetched_q[i] < total_q[i];
      can_read[i] = valid_q[i] && !sgl_q[i] && !failed_q[i] && !read_err_q[i] && !abort_i &&
          (parked_q[i] || ahead_ok_i);
      keep_reading[i] = parked_q[i] || (hinted_q[i] && !held_q[i]);
      hint_left[i] = valid_q[i] && hinted_q[i] && !held_q[i] && !sgl_q[i] && !failed_q[i] &&
          !read_err_q[i] && !abort_i && ahead[i];
      want_o[i] = can_read[i] && ((parked_q[i] && !taken_q[i] && !present[i]) ||
                                  (keep_reading[i] && ahead[i]));
      ready_o[i] = valid_q[i] && parked_q[i] && !taken_q[i] && !sgl_q[i]
                 && (failed_q[i] || lost[i] || abort_i || present[i]);
      sgl_ready_o[i] = valid_q[i] && parked_q[i] && !taken_q[i] && sgl_q[i];
      failed_o[i] = failed_q[i] || lost[i];
      fail_sc_o[i] = failed_q[i] ? fail_sc_q[i] : read_sc_q[i];
    end
  end

  // Table update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      owner_q    <= '0;
      failed_q   <= '0;
      fail_sc_q  <= '0;
      read_err_q <= '0;
      read_sc_q  <= '0;
      fetched_q  <= '0;
      lo_q       <= '0;
      first_q    <= '0;
      need_q     <= '0;
      total_q    <= '0;
      sgl_q      <= '0;
      parked_q   <= '0;
      taken_q    <= '0;
      hinted_q   <= '0;
      firm_q     <= '0;
      held_q     <= '0;
      spent_q    <= '0;
      hint_new_q <= '0;
      for (int i = 0; i < NumCtx; i++) rank_q[i] <= RankW'(i);
      touch_valid_q <= 1'b0;
      touch_idx_q   <= '0;
    end else begin
      // A freed context is empty from here on. It stays pinned while a read
      // of it is open, and the fill drops the beats of that read.
      for (int i = 0; i < NumCtx; i++) begin
        if (freed_i[i]) begin
          valid_q[i]  <= 1'b0;
          hinted_q[i] <= 1'b0;
        end
      end

      if (alloc) begin
        valid_q[park_idx]    <= 1'b1;
        owner_q[park_idx]    <= place_i.item.owner;
        failed_q[park_idx]   <= (place_i.item.dptr2[2:0] != 3'b000);
        fail_sc_q[park_idx]  <= ScPrpOffsetInvalid;
        read_err_q[park_idx] <= 1'b0;
        fetched_q[park_idx]  <= '0;
        lo_q[park_idx]       <= '0;
        total_q[park_idx]    <= place_i.total;
        sgl_q[park_idx]      <= place_i.item.sgl;
        hinted_q[park_idx]   <= place_i.hint;
        firm_q[park_idx]     <= !place_i.hint;
        held_q[park_idx]     <= 1'b0;
        spent_q[park_idx]    <= 1'b0;
        first_q[park_idx]    <= '0;
        need_q[park_idx]     <= '0;
        if (place_i.item.sgl) failed_q[park_idx] <= 1'b0;
      end

      // A hinted list whose read stopped short of a page's last qword waits
      // for a request, because only the request's total tells whether that
      // qword is an entry or the pointer to the next page.
      if (hint_end_valid_i && !firm_q[hint_end_ctx_i]) held_q[hint_end_ctx_i] <= 1'b1;

      // A request's total replaces the hint's, which may count too few bytes
      // when the FTL's LBA data size is unknown here.
      if (park) begin
        parked_q[park_idx] <= 1'b1;
        firm_q[park_idx]   <= 1'b1;
        held_q[park_idx]   <= 1'b0;
        need_q[park_idx]   <= place_i.need;
        first_q[park_idx]  <= place_i.first;
        total_q[park_idx]  <= place_i.total;
        if (!place_i.item.sgl && (place_i.need == place_i.total)) spent_q[park_idx] <= 1'b1;
      end

      // The LRU order moves a cycle after the park or the hint, when the
      // context is already pinned, so the late update never picks a wrong victim.
      touch_valid_q <= park || hint_alloc;
      touch_idx_q   <= park_idx;
      hint_new_q    <= '0;
      if (hint_alloc) hint_new_q[park_idx] <= 1'b1;
      if (touch_valid_q) begin
        for (int i = 0; i < NumCtx; i++) begin
          if (rank_q[i] > rank_q[touch_idx_q]) rank_q[i] <= rank_q[i] - 1'b1;
        end
        rank_q[touch_idx_q] <= RankW'(NumCtx - 1);
      end
      if (take_valid_i) taken_q[take_ctx_i] <= 1'b1;
      if (sgl_take_valid_i) taken_q[sgl_take_ctx_i] <= 1'b1;
      if (sgl_release_valid_i) begin
        parked_q[sgl_release_ctx_i] <= 1'b0;
        taken_q[sgl_release_ctx_i]  <= 1'b0;
        if (sgl_release_fail_i) begin
          failed_q[sgl_release_ctx_i]  <= 1'b1;
          fail_sc_q[sgl_release_ctx_i] <= sgl_release_sc_i;
        end
      end
      if (release_valid_i) begin
        parked_q[release_ctx_i] <= 1'b0;
        taken_q[release_ctx_i]  <= 1'b0;
        if (release_fail_i) begin
          failed_q[release_ctx_i]  <= 1'b1;
          fail_sc_q[release_ctx_i] <= release_sc_i;
        end
      end
      if (fill_done_valid_i && !fill_done_i.drop) begin
        fetched_q[fill_done_i.ctx] <= fill_done_i.fetched;
        lo_q[fill_done_i.ctx]      <= fill_done_i.lo;
        if (fill_done_i.fail) begin
          read_err_q[fill_done_i.ctx] <= 1'b1;
          read_sc_q[fill_done_i.ctx]  <= fill_done_i.fail_sc;
        end
      end
      if (clear_i) begin
        valid_q  <= '0;
        parked_q <= '0;
        taken_q  <= '0;
        hinted_q <= '0;
      end
    end
  end

  assign ahead_left_o = (hint_left != '0);
  assign valid_o = valid_q;
  assign owner_o = owner_q;
  assign lo_o = lo_q;
  assign first_o = first_q;
  assign fetched_o = fetched_q;
  assign total_o = total_q;
  assign firm_o = firm_q;
  assign parked_o = parked_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(one_context_per_owner_a, $onehot0(hit))
  for (genvar i = 0; i < NumCtx; i++) begin : g_hit_check
    `HN_ASSERT(owner_hit_current_a,
               place_valid_i |-> (hit[i] == (valid_q[i] && (owner_q[i] == place_i.item.owner))))
  end
  `HN_ASSERT(alloc_unpinned_a, alloc |-> !pinned[park_idx])
  `HN_ASSERT(park_free_slot_a, park |-> !parked_q[park_idx])
  `HN_ASSERT(release_parked_a,
             release_valid_i |-> parked_q[release_ctx_i] && taken_q[release_ctx_i])
  `HN_ASSERT(sgl_release_parked_a,
             sgl_release_valid_i |-> parked_q[sgl_release_ctx_i] && taken_q[sgl_release_ctx_i])
  `HN_ASSERT(two_releases_apart_a,
             release_valid_i && sgl_release_valid_i |-> (release_ctx_i != sgl_release_ctx_i))
  `HN_ASSERT(take_parked_a, take_valid_i |-> parked_q[take_ctx_i] && !taken_q[take_ctx_i])
  `HN_ASSERT(sgl_take_parked_a,
             sgl_take_valid_i |-> parked_q[sgl_take_ctx_i] && !taken_q[sgl_take_ctx_i])
  `HN_ASSERT(clear_without_reads_a, clear_i |-> (busy_i == '0))
  `HN_ASSERT(fill_owner_kept_a, fill_done_valid_i && fill_done_i.drop |-> !valid_q[fill_done_i.ctx])
  `HN_ASSERT(freed_unparked_a, (freed_i & parked_q) == '0)
  `HN_ASSERT(ranks_unique_a, $onehot(lru_free) || (pinned_next == '1))
  `HN_ASSERT(hint_reuses_only_a, hint_alloc |-> !valid_q[park_idx] || spent_q[park_idx])
  `HN_ASSERT(hint_never_parks_a, park |-> !place_i.hint)
  `HN_ASSERT(firm_when_parked_a, (parked_q & ~firm_q) == '0)
  `HN_ASSERT(held_only_hinted_a, (held_q & (firm_q | ~hinted_q) & valid_q) == '0)
  `HN_COVER(all_pinned_c, place_valid_i && place_i.ctx && !hit_any && !victim_any)
  `HN_COVER(evict_c, alloc && valid_q[park_idx])
  `HN_COVER(hint_alloc_c, hint_alloc)
  `HN_COVER(hint_reuse_spent_c, hint_alloc && valid_q[park_idx])
  `HN_COVER(hint_dropped_c, place_valid_i && place_i.ctx && place_i.hint && !hit_any && !hint_alloc)
  `HN_COVER(park_on_hint_c, park && hinted_q[park_idx])
  `HN_COVER(hint_end_c, hint_end_valid_i && !firm_q[hint_end_ctx_i])
  `HN_COVER(park_after_hint_end_c, park && valid_q[park_idx] && held_q[park_idx])
  `HN_COVER(read_ahead_unparked_c, |(want_o & hinted_q & ~parked_q))
  `HN_COVER(freed_in_read_c, |(freed_i & valid_q & busy_i))

endmodule
