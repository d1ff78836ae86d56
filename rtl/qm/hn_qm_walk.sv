// PRP list walk of a queue that is not physically contiguous, run once at Create.
module hn_qm_walk
  import hn_pkg::*;
  import hn_qm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                    start_i,
    input  logic       [      63:0] base_i,   // first list page, page aligned
    input  logic       [PagesW-1:0] pages_i,  // queue pages the list describes, at least 1
    input  logic       [       3:0] mps_i,
    input  hn_qm_cmb_t              cmb_i,
    input  logic                    stop_i,   // controller reset, issue nothing more
    output logic                    busy_o,
    output logic                    done_o,   // one cycle, result below
    output logic                    err_o,
    output hn_status_t              status_o,

    output logic   ar_valid_o,
    input  logic   ar_ready_i,
    output hn_ax_t ar_o,
    input  logic   r_valid_i,
    output logic   r_ready_o,
    input  hn_r_t  r_i
);
  `include "hn_assert.svh"

  typedef enum logic [2:0] {
    WalkIdle,
    WalkPage,
    WalkIssue,
    WalkChain,
    WalkDrain,
    WalkDone
  } walk_state_e;

  walk_state_e state_q;
  walk_state_e state_d;

  // ---------------------------------------------------------------------------
  // WALK POSITION
  // ---------------------------------------------------------------------------
  logic [63:0] list_q;  // current list page
  logic [PagesW-1:0] left_q;  // pointers from this list page on
  logic [PagesW-1:0] left_after_q;  // pointers after this list page
  logic [ListPosW-1:0] page_rem_q;  // entries of this list page not yet requested
  logic [ListPosW-1:0] pos_q;  // next entry of this list page
  logic chain_q;  // last entry of this list page points to the next one
  logic [ListSeqW-1:0] seq_q;  // walk index of the next entry requested
  logic [3:0] mps_q;
  logic [PageMaskW-1:0] mask_q;

  logic [63:0] next_q;  // chained list page
  logic next_ok_q;

  logic err_q;
  logic [ListSeqW-1:0] err_seq_q;
  hn_status_t err_status_q;

  // ---------------------------------------------------------------------------
  // READ SLOTS
  // ---------------------------------------------------------------------------
  logic [WalkSlots-1:0] slot_busy_q;
  logic [WalkSlots-1:0] slot_chain_q;
  logic [WalkSlots-1:0][ListSeqW-1:0] slot_seq_q;
  logic [WalkSlots-1:0][BurstCntW-1:0] slot_n_q;
  logic [WalkSlots-1:0][BeatW-1:0] slot_beat_q;

  logic free_any;
  logic [WalkSlotW-1:0] free_slot;

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int s = WalkSlots - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        free_any  = 1'b1;
        free_slot = WalkSlotW'(s);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AR
  // ---------------------------------------------------------------------------
  logic ar_valid_q;
  hn_ax_t ar_q;
  logic [ListPosW-1:0] entries_per_page;
  logic [BurstCntW-1:0] burst_n;
  logic issue;

  assign entries_per_page = ListPosW'(512) << mps_q;
  assign burst_n = (page_rem_q > ListPosW'(BurstEntries)) ? BurstCntW'(BurstEntries) :
      BurstCntW'(page_rem_q);
  assign issue = (state_q == WalkIssue) && !ar_valid_q && free_any && (page_rem_q != '0) &&
      !err_q && !stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
      ar_q.id <= IdQmBase | MAxiIdW'(free_slot);
      // List pages are page aligned and a position never reaches the page end, so the
      // entry offset is ORed in without an adder.
      ar_q.addr <= list_q | 64'({pos_q, 3'b000});
      ar_q.len <= AxiLenW'((burst_n + BurstCntW'(BeatEntries - 1)) >> 2) - 1'b1;
      ar_q.cmb <= 1'b0;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // ---------------------------------------------------------------------------
  // R STAGE 1, BEAT TO ENTRIES
  // ---------------------------------------------------------------------------
  logic [WalkSlotW-1:0] r_slot;
  logic [BurstCntW-1:0] r_first;  // burst entry index of beat entry 0
  logic [BurstCntW-1:0] r_left;
  logic [BurstCntW-1:0] r_chain_idx;

  logic r1_valid_q;
  logic [MAxiDataW-1:0] r1_data_q;
  logic r1_err_q;
  logic [ListSeqW-1:0] r1_seq_q;
  logic [2:0] r1_count_q;  // valid entries in the beat
  logic r1_chain_q;
  logic [1:0] r1_chain_e_q;

  assign r_ready_o = rst_ni;
  assign r_slot = r_i.id[WalkSlotW-1:0];
  assign r_first = BurstCntW'({slot_beat_q[r_slot], 2'b00});
  assign r_left = slot_n_q[r_slot] - r_first;
  assign r_chain_idx = slot_n_q[r_slot] - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_data_q <= '0;
      r1_err_q <= 1'b0;
      r1_seq_q <= '0;
      r1_count_q <= '0;
      r1_chain_q <= 1'b0;
      r1_chain_e_q <= '0;
    end else begin
      r1_valid_q <= r_valid_i;
      if (r_valid_i) begin
        r1_data_q <= r_i.data;
        r1_err_q <= (r_i.resp != AxiOkay);
        r1_seq_q <= slot_seq_q[r_slot] + ListSeqW'(r_first);
        r1_count_q <= (r_left > BurstCntW'(BeatEntries)) ? 3'(BeatEntries) : 3'(r_left);
        r1_chain_q <= slot_chain_q[r_slot] &&
            (r_chain_idx[BurstCntW-1:2] == r_first[BurstCntW-1:2]);
        r1_chain_e_q <= r_chain_idx[1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // R STAGE 2, ENTRY CHECKS
  // ---------------------------------------------------------------------------
  logic [BeatEntries-1:0] e_fail;
  hn_status_t [BeatEntries-1:0] e_status;
  logic [63:0] chain_entry;
  logic r2_valid_d;
  logic [1:0] r2_first;

  always_comb begin
    for (int e = 0; e < BeatEntries; e++) begin
      logic [63:0] entry;
      logic off_bad;
      logic cmb_bad;
      entry = r1_data_q[64*e+:64];
      off_bad = |(entry[PageMaskW-1:0] & mask_q);
      cmb_bad = hn_qm_in_cmb(cmb_i, entry[63:12]);
      e_fail[e] = (3'(e) < r1_count_q) && (r1_err_q || off_bad || cmb_bad);
      if (r1_err_q) e_status[e] = hn_status(SctGeneric, ScDataXferError);
      else if (off_bad) e_status[e] = hn_status(SctGeneric, ScPrpOffsetInvalid);
      else e_status[e] = hn_status(SctGeneric, ScInvalidCmbUse);
    end
    r2_first = '0;
    for (int e = BeatEntries - 1; e >= 0; e--) begin
      if (e_fail[e]) r2_first = 2'(e);
    end
    chain_entry = r1_data_q[64*r1_chain_e_q+:64];
  end

  assign r2_valid_d = r1_valid_q && (|e_fail);

  logic r2_valid_q;
  logic [ListSeqW-1:0] r2_seq_q;
  hn_status_t r2_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
      r2_seq_q <= '0;
      r2_status_q <= '0;
    end else begin
      r2_valid_q <= r2_valid_d;
      if (r2_valid_d) begin
        r2_seq_q <= r1_seq_q + ListSeqW'(r2_first);
        r2_status_q <= e_status[r2_first];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT AND POSITION UPDATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_chain_q <= '0;
      slot_seq_q <= '0;
      slot_n_q <= '0;
      slot_beat_q <= '0;
    end else begin
      if (issue) begin
        slot_busy_q[free_slot] <= 1'b1;
        slot_chain_q[free_slot] <= chain_q && (page_rem_q == ListPosW'(burst_n));
        slot_seq_q[free_slot] <= seq_q;
        slot_n_q[free_slot] <= burst_n;
        slot_beat_q[free_slot] <= '0;
      end
      if (r_valid_i) begin
        slot_beat_q[r_slot] <= slot_beat_q[r_slot] + 1'b1;
        if (r_i.last) slot_busy_q[r_slot] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  logic drained;
  logic chain_arrives;

  assign drained = !ar_valid_q && (slot_busy_q == '0) && !r1_valid_q && !r2_valid_q;
  assign chain_arrives = r1_valid_q && r1_chain_q && !e_fail[r1_chain_e_q];

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      WalkIdle:  if (start_i) state_d = WalkPage;
      WalkPage:  state_d = WalkIssue;
      WalkIssue: begin
        if (err_q || stop_i) state_d = WalkDrain;
        else if (issue && (page_rem_q == ListPosW'(burst_n))) begin
          state_d = chain_q ? WalkChain : WalkDrain;
        end
      end
      WalkChain: begin
        if (err_q || stop_i) state_d = WalkDrain;
        else if (next_ok_q) state_d = WalkPage;
      end
      WalkDrain: if (drained) state_d = WalkDone;
      WalkDone:  state_d = WalkIdle;
      default:   state_d = WalkIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      list_q <= '0;
      left_q <= '0;
      left_after_q <= '0;
      page_rem_q <= '0;
      pos_q <= '0;
      chain_q <= 1'b0;
      seq_q <= '0;
      mps_q <= '0;
      mask_q <= '0;
      next_q <= '0;
      next_ok_q <= 1'b0;
      err_q <= 1'b0;
      err_seq_q <= '0;
      err_status_q <= '0;
    end else begin
      state_q <= state_d;

      // start and list pages
      if (state_q == WalkIdle && start_i) begin
        list_q <= base_i;
        left_q <= pages_i;
        seq_q <= '0;
        mps_q <= mps_i;
        mask_q <= hn_qm_page_mask(mps_i);
        err_q <= 1'b0;
        next_ok_q <= 1'b0;
      end
      if (state_q == WalkChain && next_ok_q && !err_q && !stop_i) begin
        list_q <= next_q;
        left_q <= left_after_q;
        next_ok_q <= 1'b0;
      end
      if (state_q == WalkPage) begin
        pos_q <= '0;
        if (32'(left_q) > 32'(entries_per_page)) begin
          page_rem_q <= entries_per_page;
          chain_q <= 1'b1;
          left_after_q <= left_q - PagesW'(entries_per_page - 1'b1);
        end else begin
          page_rem_q <= ListPosW'(left_q);
          chain_q <= 1'b0;
          left_after_q <= '0;
        end
      end

      // requests
      if (issue) begin
        pos_q <= pos_q + ListPosW'(burst_n);
        page_rem_q <= page_rem_q - ListPosW'(burst_n);
        seq_q <= seq_q + ListSeqW'(burst_n);
      end

      // chain pointer
      if (chain_arrives) begin
        next_q <= chain_entry;
        next_ok_q <= 1'b1;
      end

      // first failing entry in walk order
      if (r2_valid_q && (!err_q || (r2_seq_q < err_seq_q))) begin
        err_q <= 1'b1;
        err_seq_q <= r2_seq_q;
        err_status_q <= r2_status_q;
      end
    end
  end

  assign busy_o = (state_q != WalkIdle);
  assign done_o = (state_q == WalkDone);
  assign err_o = err_q;
  assign status_o = err_status_q;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(ar_stable_a, ar_valid_o, ar_ready_i, ar_o)
  `HN_ASSERT(r_owned_a, r_valid_i |-> slot_busy_q[r_slot])
  `HN_ASSERT(r_in_range_a,
             r_valid_i |-> (r_i.id[MAxiIdW-1:WalkSlotW] == IdQmBase[MAxiIdW-1:WalkSlotW]))
  `HN_ASSERT(r_beats_a, r_valid_i |-> (r_first < slot_n_q[r_slot]))
  `HN_ASSERT(start_idle_a, start_i |-> (state_q == WalkIdle))
  `HN_ASSERT(burst_aligned_a, ar_valid_o |-> (ar_o.addr[8:0] == '0))
  `HN_COVER(chain_cover_c, chain_arrives)
  `HN_COVER(walk_err_cover_c, done_o && err_o)

endmodule
