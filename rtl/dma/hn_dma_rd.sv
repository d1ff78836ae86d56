// Read engine: host reads, beat realignment to the buffer and the fill staging pool.
module hn_dma_rd
  import hn_pkg::*;
  import hn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                         burst_valid_i,
    output logic                         burst_ready_o,
    input  hn_dma_burst_t                burst_i,
    input  logic          [ReqSlots-1:0] slot_aborted_i,

    output logic   ar_valid_o,
    input  logic   ar_ready_i,
    output hn_ax_t ar_o,
    input  logic   r_valid_i,
    output logic   r_ready_o,
    input  hn_r_t  r_i,

    output logic                       fill_valid_o,
    input  logic                       fill_ready_i,
    output hn_buf_req_t                fill_o,
    input  logic                       drain_hint_valid_i,
    input  logic        [BufBankW-1:0] drain_hint_bank_i,

    // Count events for the request slots
    output logic             staged_valid_o,
    output logic             staged_two_o,    // a last beat and its residue at once
    output logic [SlotW-1:0] staged_slot_o,
    output logic             end_valid_o,
    output logic [SlotW-1:0] end_slot_o,
    output logic             end_err_o,
    output logic             filled_valid_o,
    output logic [SlotW-1:0] filled_slot_o,

    // Bursts of a PI request landed in issue order, and the lines below the bound they reach
    output logic               land_valid_o,
    output logic [PiSlotW-1:0] land_slot_o,
    output logic [ BufLineW:0] land_line_o,

    output logic idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned NumIds = DmaRdIds;
  localparam int unsigned IdW = $clog2(NumIds);
  localparam int unsigned PoolDepth = 16;
  localparam int unsigned PoolW = $clog2(PoolDepth);
  localparam int unsigned PoolCntW = $clog2(PoolDepth + 1);
  localparam int unsigned PoolLimit = PoolDepth - 2;  // room for a beat and one in flight
  localparam int unsigned NumSpill = 2;  // residues of last beats, beside the pool
  // Bursts of requests with a to-buffer PI pass that may be open at once. The pass reads
  // lines in order, and the host may answer any open read first, so the pass trails the
  // landed data by about this many bursts. Half the IDs still cover over 500 cycles of
  // host latency.
  localparam int unsigned PiReadIds = NumIds / 2;
  localparam int unsigned SpillW = $clog2(NumSpill);

  typedef struct packed {
    logic [SlotW-1:0]    slot;
    logic [BufLineW-1:0] base_line;
    logic [LaneW-1:0]    shift;
    logic [LaneW-1:0]    first_lane;
    logic [LaneW-1:0]    last_lane;
  } ctx_t;

  typedef struct packed {
    logic [LineDws-1:0]  mask;
    logic [LineBits-1:0] data;
  } carry_t;

  // ---------------------------------------------------------------------------
  // READ IDS
  // ---------------------------------------------------------------------------
  // IDs 0 to 63 are handed out fresh after reset, then recycled through the free list.
  logic [IdW:0] id_fresh_q;
  logic id_free_valid;
  logic [IdW-1:0] id_free_head;
  logic id_free_pop;
  logic id_avail;
  logic pi_room;
  logic [IdW-1:0] id_next;
  logic id_release;
  logic [IdW-1:0] id_release_id;
  logic id_free_ready;
  logic [$clog2(NumIds + 1)-1:0] id_free_level;
  logic [IdW:0] inflight_q;

  assign id_avail = !id_fresh_q[IdW] || id_free_valid;
  assign id_next  = !id_fresh_q[IdW] ? id_fresh_q[IdW-1:0] : id_free_head;

  hn_fifo #(
      .Width(IdW),
      .Depth(NumIds)
  ) u_id_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(id_release),
      .push_ready_o(id_free_ready),
      .push_data_i (id_release_id),
      .pop_valid_o (id_free_valid),
      .pop_ready_i (id_free_pop),
      .pop_data_o  (id_free_head),
      .level_o     (id_free_level)
  );

  // ---------------------------------------------------------------------------
  // AR ISSUE
  // ---------------------------------------------------------------------------
  logic ar_valid_q;
  hn_ax_t ar_q;
  logic issue;
  logic open_ok;
  hn_dma_place_t place;
  ctx_t ctx_wdata;
  logic [NumIds-1:0] residue_q;  // the last beat spills into one more buffer line
  logic [NumIds-1:0][BeatW-1:0] beat_q;
  logic [NumIds-1:0] id_err_q;  // an earlier beat of the burst had an error

  assign place = hn_dma_place(burst_i.host_addr[8:2], burst_i.bytes[BurstLenW-1:2], burst_i.buf_dw);
  assign burst_ready_o = rst_ni && id_avail && pi_room && open_ok && (!ar_valid_q || ar_ready_i);
  assign issue = burst_valid_i && burst_ready_o;
  assign id_free_pop = issue && id_fresh_q[IdW];

  assign ctx_wdata = '{
          slot: burst_i.slot,
          base_line: place.base_line,
          shift: place.shift,
          first_lane: place.first_lane,
          last_lane: place.last_lane
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      id_fresh_q <= '0;
    end else begin
      if (issue) begin
        ar_valid_q <= 1'b1;
        ar_q.id <= IdDmaRdBase + MAxiIdW'(id_next);
        ar_q.addr <= burst_i.host_addr;
        ar_q.len <= AxiLenW'(place.beats_m1);
        ar_q.cmb <= 1'b0;
        if (!id_fresh_q[IdW]) id_fresh_q <= id_fresh_q + 1'b1;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // ---------------------------------------------------------------------------
  // BEAT LANDING, STAGE A
  // ---------------------------------------------------------------------------
  logic a_go;
  logic [IdW-1:0] a_id;
  logic b_valid_q;
  logic [IdW-1:0] b_id_q;
  logic [LineBits-1:0] b_data_q;
  logic b_err_q;
  logic b_last_q;
  logic b_first_q;
  logic b_marked_q;  // the beat's burst belongs to a request with a PI pass
  logic [BeatW-1:0] b_beat_q;
  logic r_valid_prev_q;
  logic b_after_idle_q;  // no R was offered in the cycle before the beat
  logic b_spill;
  logic spill_full;
  logic [PoolCntW-1:0] pool_used_q;
  logic [NumIds-1:0] id_marked_q;  // the burst belongs to a request with a PI pass

  assign a_id = r_i.id[IdW-1:0];
  assign b_spill = b_valid_q && b_last_q && residue_q[b_id_q];
  assign r_ready_o = rst_ni && (pool_used_q <= PoolCntW'(PoolLimit)) && !spill_full;
  assign a_go = r_valid_i && r_ready_o;

  hn_dma_pace #(
      .NumIds(NumIds)
  ) u_pace (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .issue_i         (issue),
      .issue_id_i      (id_next),
      .issue_beats_m1_i(place.beats_m1),
      .beat_i          (a_go),
      .first_i         (b_valid_q && b_first_q && b_after_idle_q),
      .first_id_i      (b_id_q),
      .open_ok_o       (open_ok)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      residue_q <= '0;
      beat_q <= '0;
      id_err_q <= '0;
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_err_q <= 1'b0;
      b_last_q <= 1'b0;
      b_first_q <= 1'b0;
      b_marked_q <= 1'b0;
      b_beat_q <= '0;
      r_valid_prev_q <= 1'b0;
      b_after_idle_q <= 1'b0;
    end else begin
      r_valid_prev_q <= r_valid_i;
      if (b_valid_q && b_err_q) id_err_q[b_id_q] <= 1'b1;
      if (issue) begin
        beat_q[id_next] <= '0;
        id_err_q[id_next] <= 1'b0;
        residue_q[id_next] <= (place.shift != '0) &&
            (({1'b0, place.last_lane} + {1'b0, place.shift}) >= (LaneW + 1)'(LineDws));
      end
      if (a_go) beat_q[a_id] <= beat_q[a_id] + 1'b1;
      b_valid_q <= a_go;
      if (a_go) begin
        b_id_q <= a_id;
        b_err_q <= (r_i.resp != AxiOkay);
        b_last_q <= r_i.last;
        b_first_q <= (beat_q[a_id] == '0);
        b_marked_q <= id_marked_q[a_id];
        b_beat_q <= beat_q[a_id];
        b_after_idle_q <= !r_valid_prev_q;
      end
    end
  end

  // The data is taken on valid alone, to keep the ready off its enables. It is
  // read only behind b_valid_q, which follows the ready.
  always_ff @(posedge clk_i) begin
    if (r_valid_i) b_data_q <= r_i.data;
  end

  // ---------------------------------------------------------------------------
  // CONTEXT AND CARRY
  // ---------------------------------------------------------------------------
  ctx_t ctx;
  carry_t carry_ram;
  carry_t carry_wdata;
  logic fwd_valid_q;
  logic [IdW-1:0] fwd_id_q;
  carry_t fwd_q;
  carry_t carry_in;

  hn_ram_1r1w #(
      .Words(NumIds),
      .Width($bits(ctx_t))
  ) u_ctx (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (issue),
      .waddr_i(id_next),
      .wdata_i(ctx_wdata),
      .wmask_i(1'b1),
      .re_i   (a_go),
      .raddr_i(a_id),
      .rdata_o(ctx)
  );

  hn_ram_1r1w #(
      .Words(NumIds),
      .Width($bits(carry_t))
  ) u_carry (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (b_valid_q),
      .waddr_i(b_id_q),
      .wdata_i(carry_wdata),
      .wmask_i(1'b1),
      .re_i   (a_go),
      .raddr_i(a_id),
      .rdata_o(carry_ram)
  );

  // Back-to-back beats of one ID read the carry before the earlier beat wrote it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
      fwd_id_q <= '0;
    end else begin
      fwd_valid_q <= b_valid_q;
      if (b_valid_q) fwd_id_q <= b_id_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) fwd_q <= carry_wdata;
  end

  assign carry_in = (fwd_valid_q && (fwd_id_q == b_id_q)) ? fwd_q : carry_ram;

  // ---------------------------------------------------------------------------
  // REALIGN, STAGE B
  // ---------------------------------------------------------------------------
  logic [LineDws-1:0] host_mask;
  logic [LineBits-1:0] rot_data;
  logic [LineDws-1:0] rot_mask;
  logic [LineBits-1:0] line_data;
  logic [LineDws-1:0] line_den;
  logic [LineDws-1:0] spill_den;
  logic [BufLineW-1:0] line_addr;
  logic b_drop;
  logic b_err;

  assign host_mask = hn_dma_lanes(b_first_q, b_last_q, ctx.first_lane, ctx.last_lane);

  // Host lane l lands in buffer lane l + shift. Lanes that wrap past 7 belong to the
  // next buffer line and wait in the carry for the next beat of the same ID.
  always_comb begin
    for (int lane = 0; lane < LineDws; lane++) begin
      logic [LaneW-1:0] src;
      src = LaneW'(lane) - ctx.shift;
      rot_data[lane*DwBits+:DwBits] = b_data_q[src*DwBits+:DwBits];
      rot_mask[lane] = host_mask[src];
    end
    for (int lane = 0; lane < LineDws; lane++) begin
      if (LaneW'(lane) >= ctx.shift) begin
        line_data[lane*DwBits+:DwBits] = rot_data[lane*DwBits+:DwBits];
        line_den[lane] = rot_mask[lane];
        spill_den[lane] = 1'b0;
      end else begin
        line_data[lane*DwBits+:DwBits] = carry_in.data[lane*DwBits+:DwBits];
        line_den[lane] = carry_in.mask[lane] && !b_first_q;
        spill_den[lane] = rot_mask[lane];
      end
    end
  end

  assign carry_wdata = '{mask: spill_den, data: rot_data};
  assign line_addr = ctx.base_line + BufLineW'(b_beat_q);
  assign b_err = b_err_q || id_err_q[b_id_q];
  assign b_drop = b_err || slot_aborted_i[ctx.slot];

  // Residue of the last beat, staged beside the pool in the same cycle as the beat. A
  // beat is taken only while a residue entry will be free for it.
  logic [NumSpill-1:0] spill_staged_q;
  logic [NumSpill-1:0] spill_offered_q;
  logic [NumSpill-1:0][BufLineW-1:0] spill_line_q;
  logic [NumSpill-1:0][LineDws-1:0] spill_den_q;
  logic [NumSpill-1:0][SlotW-1:0] spill_slot_q;
  logic [NumSpill-1:0][IdW-1:0] spill_id_q;
  logic [NumSpill-1:0][LineBits-1:0] spill_data_q;
  logic [NumSpill-1:0] spill_free;
  logic spill_we;
  logic [SpillW-1:0] spill_widx;

  assign spill_free = ~(spill_staged_q | spill_offered_q);
  assign spill_full = (spill_free == '0) || (b_spill && !(&spill_free));
  assign spill_we   = b_spill && !b_drop;
  assign spill_widx = spill_free[0] ? SpillW'(0) : SpillW'(1);

  always_ff @(posedge clk_i) begin
    if (spill_we) begin
      spill_line_q[spill_widx] <= line_addr + 1'b1;
      spill_den_q[spill_widx]  <= spill_den;
      spill_slot_q[spill_widx] <= ctx.slot;
      spill_id_q[spill_widx]   <= b_id_q;
      spill_data_q[spill_widx] <= rot_data;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGING POOL
  // ---------------------------------------------------------------------------
  logic [PoolDepth-1:0] pool_valid_q;
  logic [PoolDepth-1:0][BufLineW-1:0] pool_line_q;
  logic [PoolDepth-1:0][LineDws-1:0] pool_den_q;
  logic [PoolDepth-1:0][SlotW-1:0] pool_slot_q;
  logic [PoolDepth-1:0][IdW-1:0] pool_id_q;
  logic pool_we;
  logic [PoolW-1:0] pool_widx;
  logic [BufLineW-1:0] pool_wline;
  logic [LineDws-1:0] pool_wden;
  logic [LineBits-1:0] pool_wdata;
  logic [SlotW-1:0] pool_wslot;
  logic [IdW-1:0] pool_wid;
  logic pool_has_free;

  logic [PoolDepth-1:0] pick_pref;
  logic pick_pref_any;
  logic [PoolW-1:0] pick_pref_idx;
  logic pick_any;
  logic [PoolW-1:0] pick_any_idx;
  logic [PoolW-1:0] pick_idx;
  logic [PoolW-1:0] pick_last_q;
  logic pick;
  logic [NumSpill-1:0] spill_pref;
  logic spill_pref_any;
  logic spill_any;
  logic [SpillW-1:0] spill_pick_idx;
  logic use_spill;
  logic offer_spill_q;  // the offer holds a residue entry
  logic [SpillW-1:0] offer_spill_idx_q;
  logic [LineBits-1:0] pool_rdata;

  logic offer_valid_q;
  logic [BufLineW-1:0] offer_line_q;
  logic [LineDws-1:0] offer_den_q;
  logic [SlotW-1:0] offer_slot_q;
  logic [IdW-1:0] offer_id_q;
  logic [LineBits-1:0] offer_data;
  logic fill_go;

  assign pool_we = b_valid_q && !b_drop && (line_den != '0);
  assign pool_wline = line_addr;
  assign pool_wden = line_den;
  assign pool_wdata = line_data;
  assign pool_wslot = ctx.slot;
  assign pool_wid = b_id_q;

  always_comb begin
    pool_widx = '0;
    pool_has_free = 1'b0;
    for (int entry = PoolDepth - 1; entry >= 0; entry--) begin
      if (!pool_valid_q[entry]) begin
        pool_widx = PoolW'(entry);
        pool_has_free = 1'b1;
      end
    end
  end

  // Any staged line may go next. One whose bank the drain is not asking for is
  // preferred, and a residue before a pool line.
  always_comb begin
    for (int entry = 0; entry < PoolDepth; entry++) begin
      pick_pref[entry] = pool_valid_q[entry] &&
          !(drain_hint_valid_i && (pool_line_q[entry][BufBankW-1:0] == drain_hint_bank_i));
    end
    for (int entry = 0; entry < NumSpill; entry++) begin
      spill_pref[entry] = spill_staged_q[entry] &&
          !(drain_hint_valid_i && (spill_line_q[entry][BufBankW-1:0] == drain_hint_bank_i));
    end
  end

  assign spill_pref_any = |spill_pref;
  assign spill_any = |spill_staged_q;
  assign use_spill = spill_pref_any || (!pick_pref_any && spill_any);
  always_comb begin
    if (spill_pref_any) spill_pick_idx = spill_pref[0] ? SpillW'(0) : SpillW'(1);
    else spill_pick_idx = spill_staged_q[0] ? SpillW'(0) : SpillW'(1);
  end

  hn_rr_pick #(
      .N(PoolDepth)
  ) u_pick_pref (
      .req_i  (pick_pref),
      .last_i (pick_last_q),
      .valid_o(pick_pref_any),
      .idx_o  (pick_pref_idx)
  );

  hn_rr_pick #(
      .N(PoolDepth)
  ) u_pick_any (
      .req_i  (pool_valid_q),
      .last_i (pick_last_q),
      .valid_o(pick_any),
      .idx_o  (pick_any_idx)
  );

  assign pick_idx = pick_pref_any ? pick_pref_idx : pick_any_idx;
  assign fill_go = offer_valid_q && fill_ready_i;
  assign pick = (pick_any || spill_any) && (!offer_valid_q || fill_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_valid_q <= '0;
      pool_line_q <= '0;
      pool_den_q <= '0;
      pool_slot_q <= '0;
      pool_id_q <= '0;
      pool_used_q <= '0;
      pick_last_q <= '0;
      offer_valid_q <= 1'b0;
      offer_line_q <= '0;
      offer_den_q <= '0;
      offer_slot_q <= '0;
      offer_id_q <= '0;
      offer_spill_q <= 1'b0;
      offer_spill_idx_q <= '0;
      spill_staged_q <= '0;
      spill_offered_q <= '0;
    end else begin
      if (spill_we) spill_staged_q[spill_widx] <= 1'b1;
      if (fill_go && offer_spill_q) spill_offered_q[offer_spill_idx_q] <= 1'b0;
      if (pool_we) begin
        pool_valid_q[pool_widx] <= 1'b1;
        pool_line_q[pool_widx]  <= pool_wline;
        pool_den_q[pool_widx]   <= pool_wden;
        pool_slot_q[pool_widx]  <= pool_wslot;
        pool_id_q[pool_widx]    <= pool_wid;
      end
      if (pick && use_spill) begin
        spill_staged_q[spill_pick_idx] <= 1'b0;
        spill_offered_q[spill_pick_idx] <= 1'b1;
        offer_line_q <= spill_line_q[spill_pick_idx];
        offer_den_q <= spill_den_q[spill_pick_idx];
        offer_slot_q <= spill_slot_q[spill_pick_idx];
        offer_id_q <= spill_id_q[spill_pick_idx];
        offer_spill_idx_q <= spill_pick_idx;
      end else if (pick) begin
        pool_valid_q[pick_idx] <= 1'b0;
        pick_last_q <= pick_idx;
        offer_line_q <= pool_line_q[pick_idx];
        offer_den_q <= pool_den_q[pick_idx];
        offer_slot_q <= pool_slot_q[pick_idx];
        offer_id_q <= pool_id_q[pick_idx];
      end
      if (pick) offer_spill_q <= use_spill;
      if (pick) offer_valid_q <= 1'b1;
      else if (fill_go) offer_valid_q <= 1'b0;
      pool_used_q <= pool_used_q + PoolCntW'(pool_we) - PoolCntW'(pick && !use_spill);
    end
  end

  // Every beat is written into a free entry, and pool_valid_q alone says whether
  // it stays, so the RAM enable waits on no lane or drop decision.
  logic pool_ram_we;

  assign pool_ram_we = b_valid_q && pool_has_free;

  hn_ram_1r1w #(
      .Words(PoolDepth),
      .Width(LineBits)
  ) u_pool (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (pool_ram_we),
      .waddr_i(pool_widx),
      .wdata_i(pool_wdata),
      .wmask_i(1'b1),
      .re_i   (pick && !use_spill),
      .raddr_i(pick_idx),
      .rdata_o(pool_rdata)
  );

  assign offer_data = offer_spill_q ? spill_data_q[offer_spill_idx_q] : pool_rdata;

  assign fill_valid_o = offer_valid_q;
  assign fill_o = '{we: 1'b1, line: offer_line_q, wdata: offer_data, den: offer_den_q};

  // ---------------------------------------------------------------------------
  // EVENTS AND IDS
  // ---------------------------------------------------------------------------
  // A burst ends when its last beat leaves stage B, and its ID is free then, because the
  // residue no longer needs the context. A burst of a request with a PI pass ends and frees
  // its ID only once it has landed, in issue order, and waits a cycle for an end of another.
  logic end_now;
  logic plain_end;
  logic land_retire;
  logic [IdW-1:0] land_id;
  logic [SlotW-1:0] land_dma_slot;

  assign end_now = b_valid_q && b_last_q;
  assign plain_end = end_now && !b_marked_q;
  assign id_release = plain_end || land_retire;
  assign id_release_id = plain_end ? b_id_q : land_id;

  assign staged_valid_o = pool_we || spill_we;
  assign staged_two_o = pool_we && spill_we;
  assign staged_slot_o = pool_wslot;
  assign end_valid_o = id_release;
  assign end_slot_o = plain_end ? ctx.slot : land_dma_slot;
  assign end_err_o = plain_end ? b_err : id_err_q[land_id];
  assign filled_valid_o = fill_go;
  assign filled_slot_o = offer_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inflight_q <= '0;
    else inflight_q <= inflight_q + (IdW + 1)'(issue) - (IdW + 1)'(id_release);
  end

  // ---------------------------------------------------------------------------
  // LANDING
  // ---------------------------------------------------------------------------

  if (PiEn) begin : g_land
    localparam int unsigned LandW = $clog2(PiReadIds);

    typedef struct packed {
      logic [IdW-1:0]     id;
      logic [SlotW-1:0]   dma_slot;
      logic [PiSlotW-1:0] slot;
      logic [BufLineW:0]  bound;     // lines below it are whole once the burst has landed
    } land_t;

    land_t [PiReadIds-1:0] ring_q;
    logic [LandW-1:0] ring_wr_q;
    logic [LandW-1:0] ring_rd_q;
    logic [LandW:0] ring_count_q;
    logic [NumIds-1:0] ended_q;  // every beat of the burst is staged or dropped
    logic ring_push;
    land_t head;
    land_t head_q;
    logic head_staged;
    logic head_landed;
    logic landed_q;  // head_q has landed
    logic land_valid_q;
    logic [PiSlotW-1:0] land_slot_q;
    logic [BufLineW:0] land_line_q;
    logic [BufDwW:LaneW] end_line;  // first line past the burst's last dword

    assign end_line = (BufLineW + 1)'(({1'b0, burst_i.buf_dw}
                                       + (BufDwW + 1)'(burst_i.bytes[BurstLenW-1:2])) >> LaneW);
    assign pi_room = !burst_i.mark.valid || (ring_count_q != (LandW + 1)'(PiReadIds));
    assign ring_push = issue && burst_i.mark.valid;
    assign head = ring_q[ring_rd_q];

    // The oldest burst has landed when it has ended and none of its lines waits in the
    // pool, the residue entries or on the fill port. A line granted this cycle is in the
    // bank next cycle. The finding is registered with the head, and so is not made for
    // the cycle after a retire, because the ring read and the ID compares do not fit in
    // the cycle of the retire's ID and count updates.
    always_comb begin
      head_staged = offer_valid_q && (offer_id_q == head.id);
      for (int entry = 0; entry < PoolDepth; entry++) begin
        if (pool_valid_q[entry] && (pool_id_q[entry] == head.id)) head_staged = 1'b1;
      end
      for (int entry = 0; entry < NumSpill; entry++) begin
        if (spill_staged_q[entry] && (spill_id_q[entry] == head.id)) head_staged = 1'b1;
      end
    end

    assign head_landed = (ring_count_q != '0) && ended_q[head.id] && !head_staged;
    assign land_retire = landed_q && !plain_end;
    assign land_id = head_q.id;
    assign land_dma_slot = head_q.dma_slot;

    always_ff @(posedge clk_i) begin
      head_q <= head;
    end

    always_ff @(posedge clk_i) begin
      if (ring_push) begin
        ring_q[ring_wr_q].id <= id_next;
        ring_q[ring_wr_q].dma_slot <= burst_i.slot;
        ring_q[ring_wr_q].slot <= burst_i.mark.slot;
        ring_q[ring_wr_q].bound <= end_line;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_wr_q <= '0;
        ring_rd_q <= '0;
        ring_count_q <= '0;
        ended_q <= '0;
        id_marked_q <= '0;
        landed_q <= 1'b0;
        land_valid_q <= 1'b0;
        land_slot_q <= '0;
        land_line_q <= '0;
      end else begin
        if (ring_push) ring_wr_q <= ring_wr_q + 1'b1;
        if (land_retire) ring_rd_q <= ring_rd_q + 1'b1;
        landed_q <= head_landed && !land_retire;
        ring_count_q <= ring_count_q + (LandW + 1)'(ring_push) - (LandW + 1)'(land_retire);
        if (end_now) ended_q[b_id_q] <= 1'b1;
        if (issue) begin
          ended_q[id_next] <= 1'b0;
          id_marked_q[id_next] <= burst_i.mark.valid;
        end
        land_valid_q <= land_retire;
        if (land_retire) begin
          land_slot_q <= head_q.slot;
          land_line_q <= head_q.bound;
        end
      end
    end

    assign land_valid_o = land_valid_q;
    assign land_slot_o  = land_slot_q;
    assign land_line_o  = land_line_q;

    `HN_ASSERT(ring_bound_a, ring_count_q <= (LandW + 1)'(PiReadIds))
    `HN_ASSERT(ring_head_marked_a, (ring_count_q != '0) |-> id_marked_q[head.id])
    `HN_ASSERT(marked_end_once_a, end_now && id_marked_q[b_id_q] |-> !ended_q[b_id_q])
    `HN_ASSERT(landed_is_head_a, landed_q |-> (ring_count_q != '0) && (head_q == head))
    `HN_COVER(retire_waits_for_end_c, landed_q && plain_end)
  end else begin : g_no_land
    assign pi_room = 1'b1;
    assign land_retire = 1'b0;
    assign land_id = '0;
    assign land_dma_slot = '0;
    assign id_marked_q = '0;
    assign land_valid_o = 1'b0;
    assign land_slot_o = '0;
    assign land_line_o = '0;

    logic unused_land;
    assign unused_land = ^{burst_i.mark, pool_id_q, offer_id_q, spill_id_q};
  end

  assign idle_o = (inflight_q == '0) && !ar_valid_q && !b_valid_q && (pool_valid_q == '0) &&
      (spill_staged_q == '0) && !offer_valid_q;

  logic unused_level;
  assign unused_level = ^{id_free_level, r_i.id[MAxiIdW-1:IdW], burst_i.noop, burst_i.req_last,
                         burst_i.to_host};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(ar_stable_a, ar_valid_o, ar_ready_i, ar_o)
  `HN_ASSERT_STABLE(fill_stable_a, fill_valid_o, fill_ready_i, fill_o)
  `HN_ASSERT(r_id_in_range_a, r_valid_i |-> ((r_i.id - IdDmaRdBase) < MAxiIdW'(NumIds)))
  `HN_ASSERT(id_free_no_overflow_a, id_release |-> id_free_ready)
  `HN_ASSERT(inflight_bound_a, inflight_q <= (IdW + 1)'(NumIds))
  `HN_ASSERT(pool_room_a, pool_we |-> pool_has_free)
  `HN_ASSERT(pool_kept_written_a, pool_we |-> pool_ram_we)
  `HN_ASSERT(pool_count_a, pool_used_q <= PoolCntW'(PoolDepth))
  `HN_ASSERT(spill_matches_residue_a,
             b_valid_q && b_last_q && !b_drop |-> (residue_q[b_id_q] == (spill_den != '0)))
  `HN_ASSERT(spill_room_a, spill_we |-> spill_free[spill_widx])
  `HN_ASSERT(spill_offer_one_a, $onehot0(spill_offered_q)
             && ((offer_valid_q && offer_spill_q) == (spill_offered_q != '0)))
  `HN_ASSERT(beat_in_burst_a, b_valid_q |-> (b_last_q || (b_beat_q != '1)))
  `HN_ASSERT(fill_lanes_a, fill_valid_o |-> (fill_o.den != '0))
  `HN_COVER(interleaved_ids_c, b_valid_q && fwd_valid_q && (fwd_id_q != b_id_q) && !b_first_q)
  `HN_COVER(spill_c, b_spill)
  `HN_COVER(spill_both_c, spill_staged_q == '1)
  `HN_COVER(spill_beside_beat_c, spill_we && pool_we)
  `HN_COVER(pool_full_c, pool_used_q > PoolCntW'(PoolLimit))

endmodule
