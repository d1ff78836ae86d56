// Tag frees of the PRP engine: contexts to release and list hints to drop.
module hn_prp_free
  import hn_pkg::*;
  import hn_prp_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       free_valid_i,
    input  logic          [  TagW-1:0] free_tag_i,
    input  logic          [  TagW-1:0] wait_tag_i,
    output logic                       wait_freed_o,
    input  logic                       hint_enter_i,
    input  logic                       hint_place_i,
    input  logic          [  TagW-1:0] next_tag_i,
    output logic                       next_stale_o,
    input  hn_prp_owner_t [NumCtx-1:0] owner_i,
    input  logic                       alloc_i,
    input  logic          [  CtxW-1:0] alloc_ctx_i,
    output logic          [NumCtx-1:0] release_o
);
  `include "hn_assert.svh"

  localparam int unsigned Slots = 4;  // tags freed while older hints are in flight
  localparam int unsigned SeqW = 4;  // hint counts, wider than the hints in flight need

  // ---------------------------------------------------------------------------
  // INPUT REGISTERS
  // ---------------------------------------------------------------------------
  logic free_valid_q;
  logic [TagW-1:0] free_tag_q;
  logic late_valid_q;
  logic [TagW-1:0] late_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_tag_q   <= '0;
      late_valid_q <= 1'b0;
      late_tag_q   <= '0;
    end else begin
      free_valid_q <= free_valid_i;
      late_valid_q <= free_valid_q;
      if (free_valid_i) free_tag_q <= free_tag_i;
      if (free_valid_q) late_tag_q <= free_tag_q;
    end
  end

  // A hint waiting at the engine's input belongs to the freed command.
  assign wait_freed_o = free_valid_q && (wait_tag_i == free_tag_q);

  // ---------------------------------------------------------------------------
  // CONTEXT RELEASE
  // ---------------------------------------------------------------------------
  // Owners are compared a cycle after the free has reached the hint list, so
  // a context that a hint took in that cycle is already in the table. A
  // context allocated to a new owner since the compare keeps its owner.
  logic [NumCtx-1:0] match_q;
  logic alloc_q;
  logic [CtxW-1:0] alloc_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q     <= '0;
      alloc_q     <= 1'b0;
      alloc_ctx_q <= '0;
    end else begin
      for (int i = 0; i < NumCtx; i++) begin
        match_q[i] <= late_valid_q && (owner_i[i].tag == late_tag_q);
      end
      alloc_q     <= alloc_i;
      alloc_ctx_q <= alloc_ctx_i;
    end
  end

  always_comb begin
    release_o = match_q;
    if (alloc_q) release_o[alloc_ctx_q] = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // HINTS IN FLIGHT
  // ---------------------------------------------------------------------------
  // Hints are counted as they enter the input and as they are placed, in
  // order. A free that meets hints in flight is kept with the count of hints
  // entered so far, and drops the hints of its tag until all of those are
  // placed. When no slot is left, every hint entered so far is dropped.
  logic [SeqW-1:0] entered_q;
  logic [SeqW-1:0] placed_q;
  logic [SeqW-1:0] entered_d;
  logic [SeqW-1:0] placed_d;
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][TagW-1:0] slot_tag_q;
  logic [Slots-1:0][SeqW-1:0] slot_mark_q;
  logic flood_q;
  logic [SeqW-1:0] flood_mark_q;

  logic [Slots-1:0] slot_valid_d;
  logic [Slots-1:0][TagW-1:0] slot_tag_d;
  logic [Slots-1:0][SeqW-1:0] slot_mark_d;
  logic flood_d;
  logic [SeqW-1:0] flood_mark_d;
  logic in_flight;
  logic keep;
  logic slot_any;
  logic [$clog2(Slots)-1:0] slot_free;

  always_comb begin
    entered_d = entered_q + SeqW'(hint_enter_i);
    placed_d  = placed_q + SeqW'(hint_place_i);
    in_flight = (entered_d != placed_d);
    keep      = free_valid_q && in_flight;

    // Retire
    for (int k = 0; k < int'(Slots); k++) begin
      slot_valid_d[k] = slot_valid_q[k] && (slot_mark_q[k] != placed_d);
    end
    slot_tag_d = slot_tag_q;
    slot_mark_d = slot_mark_q;
    flood_d = flood_q && (flood_mark_q != placed_d);
    flood_mark_d = flood_mark_q;

    // Keep
    slot_any = (slot_valid_d != '1);
    slot_free = '0;
    for (int k = int'(Slots) - 1; k >= 0; k--) begin
      if (!slot_valid_d[k]) slot_free = ($clog2(Slots))'(k);
    end
    if (keep && slot_any) begin
      slot_valid_d[slot_free] = 1'b1;
      slot_tag_d[slot_free]   = free_tag_q;
      slot_mark_d[slot_free]  = entered_d;
    end

    // A controller reset frees every tag at once.
    if ((keep && !slot_any) || (clear_i && in_flight)) begin
      flood_d = 1'b1;
      flood_mark_d = entered_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q    <= '0;
      placed_q     <= '0;
      slot_valid_q <= '0;
      slot_tag_q   <= '0;
      slot_mark_q  <= '0;
      flood_q      <= 1'b0;
      flood_mark_q <= '0;
    end else begin
      entered_q    <= entered_d;
      placed_q     <= placed_d;
      slot_valid_q <= slot_valid_d;
      slot_tag_q   <= slot_tag_d;
      slot_mark_q  <= slot_mark_d;
      flood_q      <= flood_d;
      flood_mark_q <= flood_mark_d;
    end
  end

  // The hint loaded into the placement stage now is placed next cycle, so it
  // is checked against the list as that cycle will hold it. That hint is
  // itself in flight, so a free of this cycle always counts for it, and the
  // compare does not wait for the hint counts of the input port.
  logic [Slots-1:0] slot_hit;

  always_comb begin
    for (int k = 0; k < int'(Slots); k++) begin
      slot_hit[k] = slot_valid_d[k] && (slot_tag_q[k] == next_tag_i);
    end
    next_stale_o = (slot_hit != '0) || (flood_q && (flood_mark_q != placed_d)) || clear_i ||
        (free_valid_q && (!slot_any || (free_tag_q == next_tag_i)));
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_KNOWN(free_valid_known_a, free_valid_i)
  `HN_ASSERT(hints_in_flight_a, SeqW'(entered_q - placed_q) < SeqW'(1 << (SeqW - 1)))
  `HN_ASSERT(place_after_enter_a, hint_place_i |-> (entered_q != placed_q))
  `HN_COVER(release_c, release_o != '0)
  `HN_COVER(kept_free_c, keep && slot_any)
  `HN_COVER(flood_c, keep && !slot_any)
  `HN_COVER(wait_freed_c, wait_freed_o)

endmodule
