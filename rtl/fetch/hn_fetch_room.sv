// Room in the tag, reorder and admin pools for new claims, and the class charges handed back.
module hn_fetch_room
  import hn_pkg::*;
  import hn_fetch_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input hn_ctrl_t ctrl_i,

    // room for new entries
    input logic [ TagW:0] io_tags_free_i,
    input logic [ TagW:0] adm_tags_free_i,
    input logic [SlotW:0] io_rob_used_i,
    input logic [SlotW:0] adm_rob_used_i,
    input logic [    2:0] adm_queue_level_i,
    input logic [    2:0] mbx_queue_level_i,
    input logic [  IdW:0] io_ids_free_i,
    input logic [  IdW:0] adm_ids_free_i,

    // offered pick and its fate
    input  logic                   pick_admin_i,
    input  logic                   pick_wide_i,
    input  hn_class_e              pick_cls_i,
    input  logic      [       3:0] pick_charge_i,
    output logic      [BatchW-1:0] limit_o,
    input  logic                   pick_issue_i,
    input  logic                   pick_refuse_i,
    output logic                   refuse_held_o,

    // oldest claim, resolved
    input logic                   resolve_fire_i,
    input logic                   resolve_admin_i,
    input hn_class_e              resolve_cls_i,
    input logic      [       3:0] resolve_charge_i,
    input logic      [BatchW-1:0] resolve_limit_i,
    input logic      [BatchW-1:0] resolve_granted_i,

    // entries leaving the engine
    input logic release_i,
    input logic release_admin_i,

    output logic       refund_valid_o,
    output hn_refund_t refund_o,
    output logic       idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned PromW = TagW + 2;

  // ---------------------------------------------------------------------------
  // ROOM FOR A CLAIM
  // ---------------------------------------------------------------------------
  logic [PromW-1:0] prom_io_tags_q;
  logic [PromW-1:0] prom_adm_tags_q;
  logic [PromW-1:0] prom_io_rob_q;
  logic [PromW-1:0] prom_adm_rob_q;
  logic [PromW-1:0] prom_adm_credit_q;
  logic [ClaimW:0] pend_io_q;  // claims not yet given a read ID
  logic [ClaimW:0] pend_adm_q;
  logic id_room;
  logic [BatchW-1:0] limit;
  logic [3:0] refund_amount;
  logic resolve_refund;

  // The room of each pool is taken from the registered counters, and the
  // amount of the pick made in that same cycle is subtracted here. A refund or
  // release is seen a cycle later, which only shrinks the next claims. The
  // room is held up to twice a batch, so a full batch after a full batch is
  // still seen exactly.
  localparam int unsigned RoomW = BatchW + 1;
  localparam int unsigned RoomMax = 2 * MaxBatch - 1;

  function automatic logic [RoomW-1:0] room_held(input logic [PromW:0] total,
                                                 input logic [PromW:0] used);
    logic [PromW:0] left;
    left = total - used;
    if (total < used) return '0;
    if (left > (PromW + 1)'(RoomMax)) return RoomW'(RoomMax);
    return RoomW'(left);
  endfunction

  function automatic logic [RoomW-1:0] min_room(input logic [RoomW-1:0] a,
                                                input logic [RoomW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  logic [RoomW-1:0] io_room_d;
  logic [RoomW-1:0] adm_room_d;
  logic [RoomW-1:0] io_room_q;
  logic [RoomW-1:0] adm_room_q;
  logic io_id_room_q;  // one claim fits
  logic adm_id_room_q;
  logic io_id_room2_q;  // two claims fit
  logic adm_id_room2_q;
  logic [BatchW-1:0] last_io_amount_q;  // issued in the cycle the room was taken
  logic [BatchW-1:0] last_adm_amount_q;
  logic last_io_issue_q;
  logic last_adm_issue_q;

  // Room per pool
  always_comb begin
    io_room_d = min_room(
      room_held(
        (PromW + 1)'(io_tags_free_i), (PromW + 1)'(prom_io_tags_q)
      ),
      room_held(
        (PromW + 1)'(IoRobSlots), (PromW + 1)'(io_rob_used_i) + (PromW + 1)'(prom_io_rob_q))
    );
    adm_room_d = min_room(
      min_room(
        room_held(
          (PromW + 1)'(adm_tags_free_i), (PromW + 1)'(prom_adm_tags_q)
        ),
        room_held(
          (PromW + 1)'(AdmRobSlots), (PromW + 1)'(adm_rob_used_i) + (PromW + 1)'(prom_adm_rob_q))
      ),
      min_room(
        room_held(
          (PromW + 1)'(AdmQueueDepth),
          (PromW + 1)'(adm_queue_level_i) + (PromW + 1)'(prom_adm_credit_q)
        ),
        room_held(
          (PromW + 1)'(MbxQueueDepth),
          (PromW + 1)'(mbx_queue_level_i) + (PromW + 1)'(prom_adm_credit_q)))
    );
  end

  // Every claim in flight may need a read ID, so a pick is refused when the IDs
  // of its pool are spoken for. Otherwise I/O claims waiting for IDs behind a
  // stalled FTL would hold up the admin claims resolved after them.
  assign id_room = pick_admin_i ? (last_adm_issue_q ? adm_id_room2_q : adm_id_room_q) :
      (last_io_issue_q ? io_id_room2_q : io_id_room_q);

  always_comb begin
    logic [ RoomW-1:0] held;
    logic [ RoomW-1:0] spent;
    logic [ RoomW-1:0] left;
    logic [BatchW-1:0] pool;
    logic [BatchW-1:0] cap;
    held  = pick_admin_i ? adm_room_q : io_room_q;
    spent = RoomW'(pick_admin_i ? last_adm_amount_q : last_io_amount_q);
    left  = (held > spent) ? (held - spent) : '0;
    pool  = (left > RoomW'(MaxBatch)) ? BatchW'(MaxBatch) : BatchW'(left);
    // A burst carries at most 512 bytes, four entries of 128 bytes.
    cap   = (!pick_admin_i && pick_wide_i) ? BatchW'(MaxBatch / 2) : BatchW'(MaxBatch);
    limit = min4(min4(BatchW'(pick_charge_i), pool), cap);
    if (!id_room) limit = '0;
  end

  // ---------------------------------------------------------------------------
  // PROMISES AND REFUNDS
  // ---------------------------------------------------------------------------
  // The promises a claim no longer needs are handed back one cycle after it is
  // resolved. Holding them a cycle longer only shrinks the next claims, and it
  // keeps the resolve logic out of the counter adders.
  logic refund_valid_q;
  hn_refund_t refund_q;
  logic refuse_valid_q;  // charge of a refused pick
  hn_refund_t refuse_q;

  // Picks wait while a refused charge cannot leave, so a resolve never holds
  // up the pick handshake.
  assign refuse_held_o = refuse_valid_q && refund_valid_q;
  logic back_valid_q;
  logic back_admin_q;
  logic [PromW-1:0] back_unused_q;
  logic [PromW-1:0] back_limit_q;
  logic [PromW-1:0] back_io_unused;
  logic [PromW-1:0] back_adm_unused;
  logic [PromW-1:0] back_io_limit;
  logic [PromW-1:0] back_adm_limit;

  // The pick amount only reaches the low bits, so the upper bits are
  // incremented ahead and selected by the low carry.
  function automatic logic [PromW-1:0] add_pick(input logic [PromW-1:0] count,
                                                input logic [BatchW-1:0] amount);
    logic [BatchW:0] low;
    logic [PromW-BatchW-1:0] high;
    low  = {1'b0, count[BatchW-1:0]} + {1'b0, amount};
    high = count[PromW-1:BatchW] + 1'b1;
    return {low[BatchW] ? high : count[PromW-1:BatchW], low[BatchW-1:0]};
  endfunction

  // Promise counters with and without the pick, selected by the pick at the
  // end, because the pick handshake arrives late in the cycle
  logic pick_io_issue;
  logic pick_adm_issue;
  logic [PromW-1:0] io_tags_kept;
  logic [PromW-1:0] adm_tags_kept;
  logic [PromW-1:0] adm_credit_kept;
  logic [PromW-1:0] io_rob_kept;
  logic [PromW-1:0] adm_rob_kept;
  logic [PromW-1:0] io_tags_took;
  logic [PromW-1:0] adm_tags_took;
  logic [PromW-1:0] adm_credit_took;
  logic [PromW-1:0] io_rob_took;
  logic [PromW-1:0] adm_rob_took;

  // A release is counted a cycle late, which keeps the dispatch handshake out
  // of the counters and only holds the promise a cycle longer
  logic io_release_q;
  logic adm_release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_release_q  <= 1'b0;
      adm_release_q <= 1'b0;
    end else begin
      io_release_q  <= release_i && !release_admin_i && !ctrl_i.clear;
      adm_release_q <= release_i && release_admin_i && !ctrl_i.clear;
    end
  end

  assign pick_io_issue = pick_issue_i && !pick_admin_i;
  assign pick_adm_issue = pick_issue_i && pick_admin_i;

  assign io_tags_kept = prom_io_tags_q - back_io_unused - PromW'(io_release_q);
  assign adm_tags_kept = prom_adm_tags_q - back_adm_unused - PromW'(adm_release_q);
  assign adm_credit_kept = prom_adm_credit_q - back_adm_unused - PromW'(adm_release_q);
  assign io_rob_kept = prom_io_rob_q - back_io_limit;
  assign adm_rob_kept = prom_adm_rob_q - back_adm_limit;
  assign io_tags_took = add_pick(io_tags_kept, limit);
  assign adm_tags_took = add_pick(adm_tags_kept, limit);
  assign adm_credit_took = add_pick(adm_credit_kept, limit);
  assign io_rob_took = add_pick(io_rob_kept, limit);
  assign adm_rob_took = add_pick(adm_rob_kept, limit);
  assign back_io_unused = (back_valid_q && !back_admin_q) ? back_unused_q : '0;
  assign back_adm_unused = (back_valid_q && back_admin_q) ? back_unused_q : '0;
  assign back_io_limit = (back_valid_q && !back_admin_q) ? back_limit_q : '0;
  assign back_adm_limit = (back_valid_q && back_admin_q) ? back_limit_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prom_io_tags_q <= '0;
      prom_adm_tags_q <= '0;
      prom_io_rob_q <= '0;
      prom_adm_rob_q <= '0;
      prom_adm_credit_q <= '0;
      pend_io_q <= '0;
      pend_adm_q <= '0;
      back_valid_q <= 1'b0;
      back_admin_q <= 1'b0;
      back_unused_q <= '0;
      back_limit_q <= '0;
      refund_valid_q <= 1'b0;
      refund_q <= '0;
      refuse_valid_q <= 1'b0;
      refuse_q <= '0;
    end else if (ctrl_i.clear) begin
      pend_io_q <= '0;
      pend_adm_q <= '0;
      prom_io_tags_q <= '0;
      prom_adm_tags_q <= '0;
      prom_io_rob_q <= '0;
      prom_adm_rob_q <= '0;
      prom_adm_credit_q <= '0;
      back_valid_q <= 1'b0;
      refund_valid_q <= 1'b0;
      refuse_valid_q <= 1'b0;
    end else begin
      back_valid_q <= resolve_fire_i;
      back_admin_q <= resolve_admin_i;
      back_unused_q <= PromW'(resolve_limit_i - resolve_granted_i);
      back_limit_q <= PromW'(resolve_limit_i);

      prom_io_tags_q <= pick_io_issue ? io_tags_took : io_tags_kept;
      prom_adm_tags_q <= pick_adm_issue ? adm_tags_took : adm_tags_kept;
      prom_adm_credit_q <= pick_adm_issue ? adm_credit_took : adm_credit_kept;
      prom_io_rob_q <= pick_io_issue ? io_rob_took : io_rob_kept;
      prom_adm_rob_q <= pick_adm_issue ? adm_rob_took : adm_rob_kept;

      pend_io_q <= pend_io_q + (ClaimW + 1)'(pick_issue_i && !pick_admin_i) -
          (ClaimW + 1)'(resolve_fire_i && !resolve_admin_i);
      pend_adm_q <= pend_adm_q + (ClaimW + 1)'(pick_issue_i && pick_admin_i) -
          (ClaimW + 1)'(resolve_fire_i && resolve_admin_i);
      refund_valid_q <= resolve_refund;
      if (resolve_refund) refund_q <= '{cls: resolve_cls_i, amount: refund_amount};
      if (pick_refuse_i && (pick_charge_i != '0)) begin
        refuse_valid_q <= 1'b1;
        refuse_q <= '{cls: pick_cls_i, amount: pick_charge_i};
      end else if (!refund_valid_q) begin
        refuse_valid_q <= 1'b0;
      end
    end
  end

  assign refund_amount = resolve_charge_i - 4'(resolve_granted_i);
  assign resolve_refund = resolve_fire_i && (refund_amount != '0);
  assign limit_o = limit;

  // Room taken for the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_room_q <= '0;
      adm_room_q <= '0;
      io_id_room_q <= 1'b0;
      adm_id_room_q <= 1'b0;
      io_id_room2_q <= 1'b0;
      adm_id_room2_q <= 1'b0;
      last_io_amount_q <= '0;
      last_adm_amount_q <= '0;
      last_io_issue_q <= 1'b0;
      last_adm_issue_q <= 1'b0;
    end else begin
      io_room_q <= io_room_d;
      adm_room_q <= adm_room_d;
      io_id_room_q <= (32'(io_ids_free_i) > 32'(pend_io_q));
      adm_id_room_q <= (32'(adm_ids_free_i) > 32'(pend_adm_q));
      io_id_room2_q <= (32'(io_ids_free_i) > 32'(pend_io_q) + 32'd1);
      adm_id_room2_q <= (32'(adm_ids_free_i) > 32'(pend_adm_q) + 32'd1);
      last_io_issue_q <= pick_io_issue;
      last_adm_issue_q <= pick_adm_issue;
      last_io_amount_q <= pick_io_issue ? limit : '0;
      last_adm_amount_q <= pick_adm_issue ? limit : '0;
    end
  end

  // A resolve refund goes out first and a refused charge waits behind it
  assign refund_valid_o = refund_valid_q || refuse_valid_q;
  assign refund_o = refund_valid_q ? refund_q : refuse_q;
  assign idle_o = !refund_valid_q && !refuse_valid_q && !back_valid_q && !io_release_q &&
      !adm_release_q;

  logic unused_bits;
  assign unused_bits = ^{ctrl_i};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(no_promise_underflow_a,
             (prom_io_tags_q < PromW'(NumTags)) && (prom_adm_tags_q < PromW'(NumTags)))
  `HN_ASSERT(refund_in_charge_a, resolve_fire_i |-> 4'(resolve_granted_i) <= resolve_charge_i)
  `HN_ASSERT(no_limit_without_id_a, !id_room |-> limit == '0)

endmodule
