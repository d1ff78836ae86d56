// Fetch engine: claims SQ entries, reads them, reorders them and dispatches them.
module hn_fetch
  import hn_pkg::*;
  import hn_fetch_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input hn_ctrl_t                      ctrl_i,
    input hn_ns_fmt_t [NumNsFormats-1:0] ns_fmt_i, // namespace format table, index NSID-1

    input  logic       pick_valid_i,
    output logic       pick_ready_o,
    input  hn_pick_t   pick_i,
    output logic       refund_valid_o,
    output hn_refund_t refund_o,

    output logic       sq_op_valid_o,
    input  logic       sq_op_ready_i,
    output hn_sq_op_t  sq_op_o,
    input  logic       sq_rsp_valid_i,
    input  hn_sq_rsp_t sq_rsp_i,
    output logic       cq_op_valid_o,
    input  logic       cq_op_ready_i,
    output hn_cq_op_t  cq_op_o,
    input  logic       cq_rsp_valid_i,
    input  hn_cq_rsp_t cq_rsp_i,

    output logic   ar_valid_o,
    input  logic   ar_ready_i,
    output hn_ax_t ar_o,
    input  logic   r_valid_i,
    output logic   r_ready_o,
    input  hn_r_t  r_i,

    input  logic                io_tag_valid_i,
    output logic                io_tag_ready_o,
    input  hn_tag_t             io_tag_i,
    input  logic                adm_tag_valid_i,
    output logic                adm_tag_ready_o,
    input  hn_tag_t             adm_tag_i,
    input  logic       [TagW:0] io_tags_free_i,
    input  logic       [TagW:0] adm_tags_free_i,
    output logic                trk_wr_valid_o,
    input  logic                trk_wr_ready_i,
    output hn_trk_wr_t          trk_wr_o,

    output logic         cmd_valid_o,
    input  logic         cmd_ready_i,
    output hn_be_cmd_t   cmd_o,
    output logic         adm_valid_o,
    input  logic         adm_ready_i,
    output hn_adm_cmd_t  adm_o,
    output logic         mbx_valid_o,
    input  logic         mbx_ready_i,
    output hn_be_cmd_t   mbx_o,
    output logic         cpl_valid_o,
    input  logic         cpl_ready_i,
    output hn_complete_t cpl_o,

    input  logic [QidW-1:0] probe_qid_i,
    output logic            probe_busy_o,

    output logic       fatal_o,
    output logic [1:0] fatal_resp_o,  // AXI response of the error
    output logic       ar_quiet_o,    // fetch off and no SQ read can start or is open
    output logic       idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned BeatW = 5;  // beats of one read, up to 16

  // ---------------------------------------------------------------------------
  // CLAIMS
  // ---------------------------------------------------------------------------
  logic [SlotW:0] io_rob_used;
  logic [SlotW:0] adm_rob_used;
  logic [2:0] adm_level;
  logic [2:0] mbx_level;
  logic alloc_valid;
  logic alloc_ready;
  hn_fetch_alloc_t alloc;
  logic consume_valid;
  logic consume_ready;
  logic [QidW-1:0] consume_qid;
  logic consume_done;
  logic release_valid;
  logic release_admin;
  logic [IdW-1:0] release_id;
  logic claim_idle;
  logic [IdW:0] io_ids_free;
  logic [IdW:0] adm_ids_free;

  hn_fetch_claim u_claim (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctrl_i           (ctrl_i),
      .pick_valid_i     (pick_valid_i),
      .pick_ready_o     (pick_ready_o),
      .pick_i           (pick_i),
      .refund_valid_o   (refund_valid_o),
      .refund_o         (refund_o),
      .sq_op_valid_o    (sq_op_valid_o),
      .sq_op_ready_i    (sq_op_ready_i),
      .sq_op_o          (sq_op_o),
      .sq_rsp_valid_i   (sq_rsp_valid_i),
      .sq_rsp_i         (sq_rsp_i),
      .cq_op_valid_o    (cq_op_valid_o),
      .cq_op_ready_i    (cq_op_ready_i),
      .cq_op_o          (cq_op_o),
      .cq_rsp_valid_i   (cq_rsp_valid_i),
      .cq_rsp_i         (cq_rsp_i),
      .io_tags_free_i   (io_tags_free_i),
      .adm_tags_free_i  (adm_tags_free_i),
      .io_rob_used_i    (io_rob_used),
      .adm_rob_used_i   (adm_rob_used),
      .adm_queue_level_i(adm_level),
      .mbx_queue_level_i(mbx_level),
      .io_ids_free_i    (io_ids_free),
      .adm_ids_free_i   (adm_ids_free),
      .alloc_valid_o    (alloc_valid),
      .alloc_ready_i    (alloc_ready),
      .alloc_o          (alloc),
      .probe_qid_i      (probe_qid_i),
      .probe_busy_o     (probe_busy_o),
      .consume_valid_i  (consume_valid),
      .consume_ready_o  (consume_ready),
      .consume_qid_i    (consume_qid),
      .consume_done_o   (consume_done),
      .release_i        (release_valid),
      .release_admin_i  (release_admin),
      .idle_o           (claim_idle)
  );

  // ---------------------------------------------------------------------------
  // READ IDS
  // ---------------------------------------------------------------------------
  // An ID stays busy from its AR until its last beat, across a controller reset,
  // so a late beat of an old read never lands in a new claim. It is live from
  // its claim until every entry has left the ROB.
  logic [FetchIds-1:0] id_busy_q;
  logic [FetchIds-1:0] id_live_q;
  logic [FetchIds-1:0] id_err_q;
  logic [FetchIds-1:0][BatchW-1:0] id_left_q;
  logic [FetchIds-1:0][BeatW-1:0] id_beat_q;
  hn_fetch_claim_t [FetchIds-1:0] id_claim_q;
  logic [FetchIds-1:0] id_deleting_q;  // SQ marked deleting since the claim

  logic [FetchIds-1:0] id_free;
  logic id_found;
  logic [IdW-1:0] id_pick;
  logic io_alloc;
  logic adm_alloc;
  logic [SlotW-1:0] io_base;
  logic [SlotW-1:0] adm_base;
  logic ar_push_ready;
  logic [1:0] ar_level;
  logic ar_push;
  hn_ax_t ar_d;

  assign id_free = ~(id_busy_q | id_live_q);

  always_comb begin
    io_ids_free  = '0;
    adm_ids_free = '0;
    for (int i = 0; i < FetchIds; i++) begin
      if (i < IoIds) io_ids_free = io_ids_free + (IdW + 1)'(id_free[i]);
      else adm_ids_free = adm_ids_free + (IdW + 1)'(id_free[i]);
    end
  end

  // The admin SQ has IDs of its own so that I/O claims waiting on a stalled FTL
  // cannot use up every ID. Both pools are searched every cycle and the claim
  // only selects the result, to keep the search off the resolve path.
  logic io_found;
  logic adm_found;
  logic [IdW-1:0] io_pick;
  logic [IdW-1:0] adm_pick;
  logic [FetchIds-1:0] io_pick_hot;
  logic [FetchIds-1:0] adm_pick_hot;
  logic [FetchIds-1:0] id_pick_hot;

  always_comb begin
    io_found = 1'b0;
    io_pick = '0;
    io_pick_hot = '0;
    for (int i = IoIds - 1; i >= 0; i--) begin
      if (id_free[i]) begin
        io_found = 1'b1;
        io_pick = IdW'(i);
        io_pick_hot = FetchIds'(1) << i;
      end
    end
  end

  always_comb begin
    adm_found = 1'b0;
    adm_pick = '0;
    adm_pick_hot = '0;
    for (int i = FetchIds - 1; i >= IoIds; i--) begin
      if (id_free[i]) begin
        adm_found = 1'b1;
        adm_pick = IdW'(i);
        adm_pick_hot = FetchIds'(1) << i;
      end
    end
  end

  assign id_found = alloc.admin ? adm_found : io_found;
  assign id_pick = alloc.admin ? adm_pick : io_pick;
  assign id_pick_hot = alloc.admin ? adm_pick_hot : io_pick_hot;

  assign alloc_ready = id_found && ar_push_ready && !ctrl_i.clear;
  assign ar_push = alloc_valid && alloc_ready;
  assign io_alloc = ar_push && !alloc.admin;
  assign adm_alloc = ar_push && alloc.admin;
  assign ar_d = '{
          id: IdFetchBase + MAxiIdW'(id_pick),
          addr: alloc.addr,
          len:
          alloc.wide
          ?
          AxiLenW'({alloc.count, 2'b00} - 1'b1)
          :
          AxiLenW
          '(
          {alloc.count, 1'b0} - 1'b1
          ),
          cmb: CmbEn ? alloc.cmb : 1'b0
      };

  hn_fifo #(
      .Width($bits(hn_ax_t)),
      .Depth(2)
  ) u_ar_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctrl_i.clear),
      .push_valid_i(ar_push),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_d),
      .pop_valid_o (ar_valid_o),
      .pop_ready_i (ar_ready_i),
      .pop_data_o  (ar_o),
      .level_o     (ar_level)
  );

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  logic r_valid_q;
  hn_r_t r_q;
  logic r_ready_q;
  logic [IdW-1:0] beat_id;
  hn_fetch_claim_t beat_claim;
  logic [BeatW-1:0] beat;
  logic [BatchW-1:0] beat_entry;
  logic [1:0] beat_part;
  logic beat_live;
  logic beat_err;
  logic beat_keep;
  logic [SlotW-1:0] beat_slot;
  logic io_wr;
  logic adm_wr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_q <= '0;
      r_ready_q <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i && r_ready_q;
      if (r_valid_i) r_q <= r_i;
      r_ready_q <= 1'b1;
    end
  end

  assign r_ready_o = r_ready_q;
  assign beat_id = r_q.id[IdW-1:0];
  assign beat_claim = id_claim_q[beat_id];
  assign beat = id_beat_q[beat_id];
  assign beat_live = r_valid_q && id_live_q[beat_id];
  assign beat_err = (r_q.resp != AxiOkay);

  // A 64-byte entry is two beats and a 128-byte entry four, of which the last
  // two are dropped.
  always_comb begin
    if (beat_claim.wide) begin
      beat_entry = BatchW'(beat >> 2);
      beat_part  = beat[1:0];
    end else begin
      beat_entry = BatchW'(beat >> 1);
      beat_part  = {1'b0, beat[0]};
    end
    beat_keep = beat_live && (beat_part < 2'd2);
    if (beat_claim.admin) begin
      beat_slot = SlotW'((beat_claim.base + SlotW'(beat_entry)) & SlotW'(AdmRobSlots - 1));
    end else begin
      beat_slot = SlotW'((beat_claim.base + SlotW'(beat_entry)) & SlotW'(IoRobSlots - 1));
    end
  end

  assign io_wr  = beat_keep && !beat_claim.admin;
  assign adm_wr = beat_keep && beat_claim.admin;

  // ---------------------------------------------------------------------------
  // ID TABLE
  // ---------------------------------------------------------------------------
  logic fatal_q;
  logic [1:0] fatal_resp_q;
  logic mark_seen;
  logic alloc_marked;

  // The SQ pipe answers the deleting mark before the queue manager offers
  // CtlFlushSq, so every entry that leaves the ROB after that offer sees the
  // flag of its ID.
  assign mark_seen = sq_rsp_valid_i && (sq_rsp_i.kind == SqOpMarkDel) && sq_rsp_i.ok;
  assign alloc_marked = alloc.deleting || (mark_seen && (sq_rsp_i.qid == alloc.sqid));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
      id_live_q <= '0;
      id_err_q <= '0;
      id_left_q <= '0;
      id_beat_q <= '0;
      id_claim_q <= '0;
      id_deleting_q <= '0;
      fatal_q <= 1'b0;
      fatal_resp_q <= AxiOkay;
    end else begin
      fatal_q <= beat_live && beat_err && !ctrl_i.clear;
      if (beat_live && beat_err) fatal_resp_q <= r_q.resp;
      if (ar_valid_o && ar_ready_i) begin
        id_busy_q[ar_o.id[IdW-1:0]] <= 1'b1;
      end
      if (r_valid_q && r_q.last) id_busy_q[beat_id] <= 1'b0;

      if (ctrl_i.clear) begin
        id_live_q <= '0;
        id_err_q <= '0;
        id_deleting_q <= '0;
      end else begin
        for (int i = 0; i < FetchIds; i++) begin
          if (ar_push && id_pick_hot[i]) begin
            id_live_q[i] <= 1'b1;
            id_err_q[i] <= 1'b0;
            id_left_q[i] <= alloc.count;
            id_beat_q[i] <= '0;
            id_claim_q[i] <= '{
                admin: alloc.admin,
                base: alloc.admin ? adm_base : io_base,
                wide: alloc.wide,
                sqid: alloc.sqid,
                cqid: alloc.cqid,
                nvmset: alloc.nvmset
            };
            id_deleting_q[i] <= alloc_marked;
          end else if (mark_seen && (id_claim_q[i].sqid == sq_rsp_i.qid)) begin
            id_deleting_q[i] <= 1'b1;
          end
        end
        if (beat_live) begin
          id_beat_q[beat_id] <= beat + 1'b1;
          if (beat_err) id_err_q[beat_id] <= 1'b1;
        end
        if (release_valid) id_left_q[release_id] <= id_left_q[release_id] - 1'b1;
        for (int i = 0; i < FetchIds; i++) begin
          if (id_live_q[i] && (id_left_q[i] == '0) && !id_busy_q[i]) id_live_q[i] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REORDER BUFFERS
  // ---------------------------------------------------------------------------
  logic io_out_valid;
  logic io_out_ready;
  logic [SqeBits-1:0] io_out_sqe;
  logic io_out_drop;
  logic [IdW-1:0] io_out_id;
  logic adm_out_valid;
  logic adm_out_ready;
  logic [SqeBits-1:0] adm_out_sqe;
  logic adm_out_drop;
  logic [IdW-1:0] adm_out_id;

  hn_fetch_rob #(
      .Slots(IoRobSlots)
  ) u_io_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (ctrl_i.clear),
      .alloc_i      (io_alloc),
      .alloc_count_i(alloc.count),
      .base_o       (io_base),
      .used_o       (io_rob_used),
      .wr_i         (io_wr),
      .wr_slot_i    (beat_slot),
      .wr_upper_i   (beat_part[0]),
      .wr_data_i    (r_q.data),
      .wr_done_i    (beat_part[0]),
      .wr_drop_i    (beat_err || id_err_q[beat_id]),
      .wr_id_i      (beat_id),
      .out_valid_o  (io_out_valid),
      .out_ready_i  (io_out_ready),
      .out_sqe_o    (io_out_sqe),
      .out_drop_o   (io_out_drop),
      .out_id_o     (io_out_id)
  );

  hn_fetch_rob #(
      .Slots(AdmRobSlots)
  ) u_adm_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (ctrl_i.clear),
      .alloc_i      (adm_alloc),
      .alloc_count_i(alloc.count),
      .base_o       (adm_base),
      .used_o       (adm_rob_used),
      .wr_i         (adm_wr),
      .wr_slot_i    (beat_slot),
      .wr_upper_i   (beat_part[0]),
      .wr_data_i    (r_q.data),
      .wr_done_i    (beat_part[0]),
      .wr_drop_i    (beat_err || id_err_q[beat_id]),
      .wr_id_i      (beat_id),
      .out_valid_o  (adm_out_valid),
      .out_ready_i  (adm_out_ready),
      .out_sqe_o    (adm_out_sqe),
      .out_drop_o   (adm_out_drop),
      .out_id_o     (adm_out_id)
  );

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  hn_fetch_entry_t io_entry;
  hn_fetch_entry_t adm_entry;
  logic disp_idle;

  assign io_entry = '{
          sqe: io_out_sqe,
          admin: 1'b0,
          drop: io_out_drop,
          sqid: id_claim_q[io_out_id].sqid,
          cqid: id_claim_q[io_out_id].cqid,
          nvmset: id_claim_q[io_out_id].nvmset,
          deleting: id_deleting_q[io_out_id],
          id: io_out_id
      };
  assign adm_entry = '{
          sqe: adm_out_sqe,
          admin: 1'b1,
          drop: adm_out_drop,
          sqid: '0,
          cqid: '0,
          nvmset: '0,
          deleting: 1'b0,
          id: adm_out_id
      };

  hn_fetch_disp u_disp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl_i),
      .ns_fmt_i       (ns_fmt_i),
      .io_valid_i     (io_out_valid),
      .io_ready_o     (io_out_ready),
      .io_entry_i     (io_entry),
      .adm_valid_i    (adm_out_valid),
      .adm_ready_o    (adm_out_ready),
      .adm_entry_i    (adm_entry),
      .io_tag_valid_i (io_tag_valid_i),
      .io_tag_ready_o (io_tag_ready_o),
      .io_tag_i       (io_tag_i),
      .adm_tag_valid_i(adm_tag_valid_i),
      .adm_tag_ready_o(adm_tag_ready_o),
      .adm_tag_i      (adm_tag_i),
      .trk_wr_valid_o (trk_wr_valid_o),
      .trk_wr_ready_i (trk_wr_ready_i),
      .trk_wr_o       (trk_wr_o),
      .cmd_valid_o    (cmd_valid_o),
      .cmd_ready_i    (cmd_ready_i),
      .cmd_o          (cmd_o),
      .adm_valid_o    (adm_valid_o),
      .adm_ready_i    (adm_ready_i),
      .adm_o          (adm_o),
      .mbx_valid_o    (mbx_valid_o),
      .mbx_ready_i    (mbx_ready_i),
      .mbx_o          (mbx_o),
      .cpl_valid_o    (cpl_valid_o),
      .cpl_ready_i    (cpl_ready_i),
      .cpl_o          (cpl_o),
      .consume_valid_o(consume_valid),
      .consume_ready_i(consume_ready),
      .consume_qid_o  (consume_qid),
      .consume_done_i (consume_done),
      .release_o      (release_valid),
      .release_admin_o(release_admin),
      .release_id_o   (release_id),
      .adm_level_o    (adm_level),
      .mbx_level_o    (mbx_level),
      .idle_o         (disp_idle)
  );

  assign fatal_o = fatal_q;
  assign fatal_resp_o = fatal_resp_q;

  logic unused_bits;
  assign unused_bits = ^{ar_level, beat_claim};
  // During a reset I/O entries are parked (dispatch holds them back) and only
  // the clear drops them, so only reads in flight and admin entries count.
  logic io_parked;

  assign io_parked = ctrl_i.data_abort;
  assign idle_o = claim_idle && disp_idle && ((io_rob_used == '0) || io_parked) &&
      (adm_rob_used == '0) && (!io_out_valid || io_parked) && !adm_out_valid &&
      (id_busy_q == '0) && ((id_live_q == '0) || io_parked) && !ar_valid_o && !r_valid_q;

  // AR QUIET
  // Only claims make SQ reads, and none is taken while fetch_en is low, so the
  // flag is held until fetch_en returns. It is held rather than recomputed
  // because dispatch still sends consume and release work through the claim
  // unit. Reads the manager port has taken count until their last beat,
  // because its slice can still hold the AR.
  logic ar_quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_quiet_q <= 1'b0;
    end else begin
      ar_quiet_q <= !ctrl_i.fetch_en && (ar_quiet_q ||
          (claim_idle && !alloc_valid && !ar_valid_o && (id_busy_q == '0)));
    end
  end

  assign ar_quiet_o = ar_quiet_q;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // offers waiting for their ready
  logic ar_held;

  assign ar_held = ar_valid_o && !ar_ready_i && !ctrl_i.clear;

  `HN_ASSERT(ar_stable_a, ar_held |=> ctrl_i.clear || (ar_valid_o && $stable(ar_o)))
  `HN_ASSERT(ar_quiet_holds_a,
             ar_quiet_o && !ctrl_i.fetch_en |-> !alloc_valid && !ar_valid_o && (id_busy_q == '0))
  `HN_ASSERT(ar_burst_limit_a, ar_valid_o |-> (ar_o.len < AxiLenW'(16)))
  `HN_ASSERT(ar_in_block_a, ar_valid_o |-> (8'(ar_o.addr[11:5]) + 8'(ar_o.len)) < 8'd128)
  `HN_ASSERT(
      ar_id_range_a,
      ar_valid_o |-> (ar_o.id >= IdFetchBase) && (ar_o.id < IdFetchBase + MAxiIdW'(FetchIds)))
  `HN_ASSERT(
      beat_id_range_a,
      r_valid_i && r_ready_o |-> (r_i.id >= IdFetchBase) && (r_i.id < IdFetchBase + MAxiIdW'(FetchIds)))
  `HN_ASSERT(beat_on_busy_id_a, r_valid_q |-> id_busy_q[beat_id])
  `HN_ASSERT(release_of_live_id_a,
             release_valid |-> id_live_q[release_id] && (id_left_q[release_id] != '0))
  `HN_ASSERT(consume_has_room_a, consume_valid |-> consume_ready)
  `HN_ASSERT_KNOWN(pick_ready_known_a, pick_ready_o)
  `HN_ASSERT(admin_never_deleting_a,
             (id_live_q[FetchIds-1:IoIds] & id_deleting_q[FetchIds-1:IoIds]) == '0)
  `HN_COVER(wide_entry_c, beat_keep && beat_claim.wide && (beat_part == 2'd1))
  `HN_COVER(deleting_after_alloc_c, io_out_valid && io_out_ready && id_deleting_q[io_out_id])

endmodule
