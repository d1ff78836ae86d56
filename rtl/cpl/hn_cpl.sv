// Completion engine, posting CQ entries and retiring them on their write responses.
module hn_cpl
  import hn_pkg::*;
  import hn_cpl_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input hn_ctrl_t ctrl_i,

    // Completions from the tracker
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  hn_cpl_req_t req_i,

    // Queue pipes
    output logic       cq_op_valid_o,
    input  logic       cq_op_ready_i,
    output hn_cq_op_t  cq_op_o,
    input  logic       cq_rsp_valid_i,
    input  hn_cq_rsp_t cq_rsp_i,
    output logic       sq_op_valid_o,
    input  logic       sq_op_ready_i,
    output hn_sq_op_t  sq_op_o,
    input  logic       sq_rsp_valid_i,
    input  hn_sq_rsp_t sq_rsp_i,

    // Entry writes on the manager port
    output logic      aw_valid_o,
    input  logic      aw_ready_i,
    output hn_ax_t    aw_o,
    output logic      w_valid_o,
    input  logic      w_ready_i,
    output hn_w_t     w_o,
    input  logic      b_valid_i,
    output logic      b_ready_o,
    input  hn_b_t     b_i,
    input  hn_stamp_t b_stamp_i,   // cycle the B returned

    // After the write response
    output logic                   free_valid_o,
    input  logic                   free_ready_i,
    output logic        [TagW-1:0] free_tag_o,
    output logic                   irq_valid_o,
    input  logic                   irq_ready_i,
    output hn_irq_req_t            irq_o,

    output logic          fatal_o,
    output logic [   1:0] fatal_resp_o,   // AXI response of the first error
    output logic [TagW:0] page_parked_o,  // counted entries waiting for a CQ page
    output logic          idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned TrackDepth = 16;
  localparam int unsigned TrackLevelW = $clog2(TrackDepth + 1);
  localparam int unsigned WrIdW = $clog2(CplIds);
  localparam int unsigned ActDepth = 8;
  localparam int unsigned ActLevelW = $clog2(ActDepth + 1);
  localparam int unsigned EntryBits = 128;

  logic clear;
  logic run;
  logic discard;
  logic epoch_q;
  logic fatal_q;

  assign clear = ctrl_i.clear;
  assign run   = ctrl_i.post_en && !fatal_q;

  // ---------------------------------------------------------------------------
  // RING
  // ---------------------------------------------------------------------------
  hn_cpl_slot_t ring_q[RingDepth];
  hn_cpl_post_t post_q[RingDepth];
  logic [QIdxW-1:0] sqhd_q[RingDepth];
  logic [RingDepth-1:0] valid_q;
  logic [RingDepth-1:0] park_q;  // sent to the wait list without a post
  logic [RingDepth-1:0] counted_q;  // in the tracker's shutdown count
  logic [RingDepth-1:0] cq_done_q;
  logic [RingDepth-1:0] in_pipe_q;  // post issued, its answer not yet back
  logic [RingDepth-1:0] ok_q;
  logic [RingDepth-1:0] sq_done_q;
  logic [RingW:0] wr_ptr_q;
  logic [RingW:0] cq_ptr_q;
  logic [RingW:0] sq_ptr_q;
  logic [RingW:0] rd_ptr_q;

  logic ring_room;
  logic ins_new;
  logic ins_repost;
  hn_cpl_slot_t ins_slot;

  logic drain_valid;
  logic drain_ready;
  logic [QidW-1:0] drain_qid;
  logic [TagW-1:0] drain_tag;
  logic [QidW-1:0] drain_sqid;

  assign ring_room = (wr_ptr_q - rd_ptr_q) != (RingW + 1)'(RingDepth);
  // In a controller reset, and in the fatal state (ready with posting stopped),
  // completions and re-posts are taken and dropped, so a full ring never holds
  // back the tracker's be_done and FTL responses. The clear frees their tags.
  assign discard = !run && (ctrl_i.data_abort || ctrl_i.ready);
  assign drain_ready = !clear && (discard || ring_room);
  assign ins_repost = drain_valid && drain_ready && !discard;
  assign req_ready_o = !clear && (discard || (ring_room && !drain_valid));
  assign ins_new = req_valid_i && req_ready_o && !discard;

  always_comb begin
    ins_slot.repost = ins_repost;
    ins_slot.tag = ins_repost ? drain_tag : req_i.tag;
    ins_slot.sqid = ins_repost ? drain_sqid : req_i.sqid;
    ins_slot.cqid = ins_repost ? drain_qid : req_i.cqid;
  end

  // ---------------------------------------------------------------------------
  // POST ISSUE
  // ---------------------------------------------------------------------------
  logic [RingW-1:0] cq_idx;
  logic [RingW-1:0] cq_idx_nx;
  hn_cpl_slot_t cq_slot;
  hn_cpl_slot_t ring_d[RingDepth];
  hn_cpl_slot_t stay_slot;
  hn_cpl_slot_t adv_slot;
  logic [QidW-1:0] cq_next_cqid_q;  // CQ of the ring entry after cq_slot
  logic [RingDepth-1:0] stay_match;
  logic [RingDepth-1:0] adv_match;
  logic [RingDepth-1:0] cq_match_q;  // ring entry has the CQ of cq_slot
  logic cq_pending;
  logic [RingDepth-1:0] ahead_parked;
  logic ahead_in_pipe;
  logic cq_waiting;
  logic park_now;
  logic cq_advance;
  logic cq_load;
  logic cq_out_ready;
  hn_cq_op_t cq_op_new;
  logic [1:0] cq_out_level;
  logic cq_track_push;
  logic cq_track_ready;
  logic cq_track_valid;
  hn_cpl_track_t cq_track;
  logic [TrackLevelW-1:0] cq_track_level;

  assign cq_idx = cq_ptr_q[RingW-1:0];
  assign cq_idx_nx = cq_idx + 1'b1;
  assign cq_pending = (cq_ptr_q != wr_ptr_q);

  // The post issue head and its CQ matches against the ring are registered,
  // for both head positions of the next cycle, so the park decision is short.
  always_comb begin
    for (int i = 0; i < RingDepth; i++) begin
      ring_d[i] = ((ins_new || ins_repost) && (wr_ptr_q[RingW-1:0] == RingW'(i))) ?
          ins_slot : ring_q[i];
    end
    stay_slot = ring_d[cq_idx];
    adv_slot  = ring_d[cq_idx_nx];
    for (int i = 0; i < RingDepth; i++) begin
      stay_match[i] = (ring_d[i].cqid == stay_slot.cqid);
      adv_match[i]  = (ring_d[i].cqid == adv_slot.cqid);
    end
  end

  // The wait-list query looks up the ring entries and both insert sources
  // apart, so the insert and advance decisions only pick among the answers.
  logic stay_at_insert;
  logic adv_at_insert;
  logic next_at_insert;
  logic [QueryCands-1:0][QidW-1:0] query_qid;
  logic [QueryCands-1:0] query_sel;

  assign stay_at_insert = (ins_new || ins_repost) && (wr_ptr_q[RingW-1:0] == cq_idx);
  assign adv_at_insert = (ins_new || ins_repost) && (wr_ptr_q[RingW-1:0] == cq_idx_nx);
  assign next_at_insert = cq_advance ? adv_at_insert : stay_at_insert;
  assign query_qid = {req_i.cqid, drain_qid, cq_next_cqid_q, cq_slot.cqid};
  assign query_sel = {
    ins_new && next_at_insert,
    ins_repost && next_at_insert,
    cq_advance && !adv_at_insert,
    !cq_advance && !stay_at_insert
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_slot <= '0;
      cq_next_cqid_q <= '0;
      cq_match_q <= '0;
    end else begin
      cq_slot <= cq_advance ? adv_slot : stay_slot;
      cq_next_cqid_q <= cq_advance ? ring_d[cq_idx + 2'd2].cqid : adv_slot.cqid;
      cq_match_q <= cq_advance ? adv_match : stay_match;
    end
  end

  // A completion parks when its CQ already has a list, or when an older one
  // of the same CQ in the ring is about to join it.
  assign ahead_parked = valid_q & (park_q | (cq_done_q & ~ok_q)) & cq_match_q;

  // A post also waits while an older post of its CQ is in the CQ pipe. Were
  // that one refused, a wake-up handled between the two would give this one
  // the slot, ahead of an entry that now waits and must be posted first.
  assign ahead_in_pipe = |(in_pipe_q & cq_match_q);

  assign park_now = !cq_slot.repost && (cq_waiting || (|ahead_parked));
  assign cq_advance = cq_pending && run && !clear &&
      (park_now || (!ahead_in_pipe && cq_out_ready && cq_track_ready));
  assign cq_load = cq_advance && !park_now;
  assign cq_track_push = cq_load;

  // Posts leave through two registered slots, so the CQ pipe's ready only
  // pops them and never reaches the post issue decision.
  always_comb begin
    cq_op_new = '0;
    cq_op_new.kind = CqOpPost;
    cq_op_new.src = SrcCpl;
    cq_op_new.qid = cq_slot.cqid;
    cq_op_new.tag = cq_slot.tag;
  end

  hn_fifo #(
      .Width($bits(hn_cq_op_t)),
      .Depth(2)
  ) u_cq_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(cq_load),
      .push_ready_o(cq_out_ready),
      .push_data_i (cq_op_new),
      .pop_valid_o (cq_op_valid_o),
      .pop_ready_i (cq_op_ready_i),
      .pop_data_o  (cq_op_o),
      .level_o     (cq_out_level)
  );

  hn_fifo #(
      .Width($bits(hn_cpl_track_t)),
      .Depth(TrackDepth)
  ) u_cq_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(cq_track_push),
      .push_ready_o(cq_track_ready),
      .push_data_i ({epoch_q, 1'b0, cq_idx}),
      .pop_valid_o (cq_track_valid),
      .pop_ready_i (cq_rsp_valid_i && (cq_rsp_i.src == SrcCpl)),
      .pop_data_o  (cq_track),
      .level_o     (cq_track_level)
  );

  // ---------------------------------------------------------------------------
  // SQ HEAD READ AND RETIRE ISSUE
  // ---------------------------------------------------------------------------
  logic [RingW-1:0] sq_idx;
  logic head_read_req;
  logic retire_req;
  logic pick_retire;
  logic sq_free;
  logic sq_load_read;
  logic sq_load_retire;
  logic sq_prefer_retire_q;
  logic sq_op_valid_q;
  hn_sq_op_t sq_op_q;
  logic sq_track_ready;
  logic sq_track_valid;
  hn_cpl_track_t sq_track;
  logic [TrackLevelW-1:0] sq_track_level;
  hn_cpl_act_t act;
  logic act_valid;

  assign sq_idx = sq_ptr_q[RingW-1:0];
  assign head_read_req = (sq_ptr_q != wr_ptr_q) && !clear;
  assign sq_free = (!sq_op_valid_q || sq_op_ready_i) && sq_track_ready;
  assign pick_retire = retire_req && (!head_read_req || sq_prefer_retire_q);
  assign sq_load_read = sq_free && head_read_req && !pick_retire;
  assign sq_load_retire = sq_free && pick_retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_op_valid_q <= 1'b0;
      sq_op_q <= '0;
      sq_prefer_retire_q <= 1'b0;
    end else begin
      if (sq_load_read || sq_load_retire) begin
        sq_op_valid_q <= 1'b1;
        sq_op_q <= '0;
        sq_op_q.kind <= sq_load_retire ? SqOpRetire : SqOpHeadRead;
        sq_op_q.src <= SrcCpl;
        sq_op_q.qid <= sq_load_retire ? act.info.sqid : ring_q[sq_idx].sqid;
      end else if (sq_op_ready_i) begin
        sq_op_valid_q <= 1'b0;
      end
      if (head_read_req && retire_req && sq_free) sq_prefer_retire_q <= !sq_prefer_retire_q;
    end
  end

  assign sq_op_valid_o = sq_op_valid_q;
  assign sq_op_o = sq_op_q;

  hn_fifo #(
      .Width($bits(hn_cpl_track_t)),
      .Depth(TrackDepth)
  ) u_sq_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(sq_load_read || sq_load_retire),
      .push_ready_o(sq_track_ready),
      .push_data_i ({epoch_q, sq_load_retire, sq_idx}),
      .pop_valid_o (sq_track_valid),
      .pop_ready_i (sq_rsp_valid_i && (sq_rsp_i.src == SrcCpl)),
      .pop_data_o  (sq_track),
      .level_o     (sq_track_level)
  );

  // ---------------------------------------------------------------------------
  // PIPE RESPONSES
  // ---------------------------------------------------------------------------
  logic cq_mine;
  logic cq_live;
  logic cq_wake;
  logic sq_mine;
  logic sq_live;
  logic evt_valid;
  logic evt_block;

  assign cq_mine = cq_rsp_valid_i && (cq_rsp_i.src == SrcCpl);
  assign cq_live = cq_mine && (cq_track.epoch == epoch_q) && !clear;
  assign cq_wake = cq_rsp_valid_i && (cq_rsp_i.src == SrcRegs) &&
      ((cq_rsp_i.kind == CqOpHead) || (cq_rsp_i.kind == CqOpPage));
  assign sq_mine = sq_rsp_valid_i && (sq_rsp_i.src == SrcCpl);
  assign sq_live = sq_mine && (sq_track.epoch == epoch_q) && !sq_track.retire && !clear;

  // Refusals block the CQ, and posts that went through and wake-ups unblock
  // it, in the order the CQ pipe produced them.
  assign evt_valid = cq_live || (cq_wake && !clear);
  assign evt_block = cq_live && !cq_rsp_i.ok;

  // ---------------------------------------------------------------------------
  // RING HEAD
  // ---------------------------------------------------------------------------
  logic [RingW-1:0] hd_idx;
  hn_cpl_slot_t hd_slot;
  hn_cpl_post_t hd_post;
  logic hd_valid;
  logic hd_ready;
  logic hd_ok;
  logic hd_pop;
  logic payload_ok_q;
  hn_cpl_payload_t payload;
  logic write_can;
  logic write_load;
  logic list_valid;
  logic list_ready;
  hn_cpl_list_e list_kind;

  logic [CplIds-1:0] wr_busy_q;
  logic [CplIds-1:0] wr_stale_q;
  hn_cpl_write_t wr_info_q[CplIds];
  logic wr_free_any;
  logic [WrIdW-1:0] wr_free_id;

  logic aw_valid_q;
  hn_ax_t aw_q;
  logic w_valid_q;
  hn_w_t w_q;

  assign hd_idx = rd_ptr_q[RingW-1:0];
  assign hd_slot = ring_q[hd_idx];
  assign hd_post = post_q[hd_idx];
  assign hd_valid = (rd_ptr_q != wr_ptr_q);
  assign hd_ready = hd_valid && sq_done_q[hd_idx] && (park_q[hd_idx] || cq_done_q[hd_idx]) &&
      !clear;
  assign hd_ok = !park_q[hd_idx] && ok_q[hd_idx];

  always_comb begin
    wr_free_any = 1'b0;
    wr_free_id  = '0;
    for (int i = CplIds - 1; i >= 0; i--) begin
      if (!wr_busy_q[i]) begin
        wr_free_any = 1'b1;
        wr_free_id  = WrIdW'(i);
      end
    end
  end

  // Open writes and responses waiting in the response queue never exceed its
  // depth, so no write response is held back and each counts on its vector
  // in the cycle it returns.
  logic [ActLevelW-1:0] wr_open_q;
  logic [ActLevelW-1:0] act_level;
  logic act_room;

  assign act_room = (wr_open_q + act_level) < ActLevelW'(ActDepth);

  assign write_can = payload_ok_q && wr_free_any && run && act_room &&
      (!aw_valid_q || aw_ready_i) && (!w_valid_q || w_ready_i);

  always_comb begin
    if (!hd_slot.repost) list_kind = ListAppend;
    else if (hd_ok) list_kind = ListPop;
    else list_kind = ListRelease;
  end

  assign list_valid = hd_ready && (!hd_ok || (hd_slot.repost && write_can));
  assign hd_pop = hd_ready && (hd_ok ? (write_can && (!hd_slot.repost || list_ready)) : list_ready);
  assign write_load = hd_pop && hd_ok;

  hn_ram_1r1w #(
      .Words(NumTags),
      .Width($bits(hn_cpl_payload_t))
  ) u_payload_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ins_new),
      .waddr_i(req_i.tag),
      .wdata_i({req_i.cid, req_i.status, req_i.dw0, req_i.dw1, req_i.counted}),
      .wmask_i(1'b1),
      .re_i   (hd_valid),
      .raddr_i(hd_slot.tag),
      .rdata_o(payload)
  );

  // The payload read is issued every cycle the head is present, so its data
  // is good from the second cycle of each head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) payload_ok_q <= 1'b0;
    else payload_ok_q <= hd_valid && !hd_pop && !clear;
  end

  // RING STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      cq_ptr_q <= '0;
      sq_ptr_q <= '0;
      rd_ptr_q <= '0;
      valid_q <= '0;
      park_q <= '0;
      counted_q <= '0;
      cq_done_q <= '0;
      in_pipe_q <= '0;
      ok_q <= '0;
      sq_done_q <= '0;
      epoch_q <= 1'b0;
    end else if (clear) begin
      wr_ptr_q <= '0;
      cq_ptr_q <= '0;
      sq_ptr_q <= '0;
      rd_ptr_q <= '0;
      valid_q <= '0;
      park_q <= '0;
      counted_q <= '0;
      cq_done_q <= '0;
      in_pipe_q <= '0;
      ok_q <= '0;
      sq_done_q <= '0;
      epoch_q <= !epoch_q;
    end else begin
      if (hd_pop) begin
        valid_q[hd_idx] <= 1'b0;
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (ins_new || ins_repost) begin
        valid_q[wr_ptr_q[RingW-1:0]] <= 1'b1;
        park_q[wr_ptr_q[RingW-1:0]] <= 1'b0;
        counted_q[wr_ptr_q[RingW-1:0]] <= ins_new && req_i.counted;
        cq_done_q[wr_ptr_q[RingW-1:0]] <= 1'b0;
        ok_q[wr_ptr_q[RingW-1:0]] <= 1'b0;
        sq_done_q[wr_ptr_q[RingW-1:0]] <= 1'b0;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (cq_advance) begin
        if (park_now) park_q[cq_idx] <= 1'b1;
        cq_ptr_q <= cq_ptr_q + 1'b1;
      end
      if (cq_load) in_pipe_q[cq_idx] <= 1'b1;
      if (sq_load_read) sq_ptr_q <= sq_ptr_q + 1'b1;
      if (cq_live) begin
        cq_done_q[cq_track.idx] <= 1'b1;
        in_pipe_q[cq_track.idx] <= 1'b0;
        ok_q[cq_track.idx] <= cq_rsp_i.ok;
      end
      if (sq_live) sq_done_q[sq_track.idx] <= 1'b1;
    end
  end

  // The post issue head reads a slot before it is filled, and its CQ number
  // indexes the wait bitmaps, so the slots are reset to stay in range.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < RingDepth; i++) ring_q[i] <= '0;
    end else if (ins_new || ins_repost) begin
      ring_q[wr_ptr_q[RingW-1:0]] <= ins_slot;
    end
  end

  // RING DATA
  always_ff @(posedge clk_i) begin
    if (cq_live) begin
      post_q[cq_track.idx].phase <= cq_rsp_i.phase;
      post_q[cq_track.idx].addr <= cq_rsp_i.addr;
      post_q[cq_track.idx].cmb <= cq_rsp_i.cmb;
      post_q[cq_track.idx].wide <= cq_rsp_i.cqes[0];
      post_q[cq_track.idx].vector <= cq_rsp_i.vector;
      post_q[cq_track.idx].ien <= cq_rsp_i.ien;
    end
    if (sq_live) sqhd_q[sq_track.idx] <= sq_rsp_i.index;
  end

  // ---------------------------------------------------------------------------
  // ENTRY WRITE
  // ---------------------------------------------------------------------------
  logic [EntryBits-1:0] entry;
  logic upper_half;

  assign entry = {
    payload.status,
    hd_post.phase,
    payload.cid,
    16'(hd_slot.sqid),
    sqhd_q[hd_idx],
    payload.dw1,
    payload.dw0
  };
  assign upper_half = hd_post.addr[4] && !hd_post.wide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      w_valid_q <= 1'b0;
      w_q <= '0;
    end else begin
      if (write_load) begin
        aw_valid_q <= 1'b1;
        aw_q.id <= IdCplBase + MAxiIdW'(wr_free_id);
        aw_q.addr <= hd_post.addr;
        aw_q.len <= '0;
        aw_q.cmb <= hd_post.cmb;
        w_valid_q <= 1'b1;
        w_q.data <= upper_half ? {entry, 128'b0} : {128'b0, entry};
        w_q.strb <= hd_post.wide ? '1 : (upper_half ? {16'hFFFF, 16'h0} : {16'h0, 16'hFFFF});
        w_q.last <= 1'b1;
      end else begin
        if (aw_ready_i) aw_valid_q <= 1'b0;
        if (w_ready_i) w_valid_q <= 1'b0;
      end
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;
  assign w_valid_o = w_valid_q;
  assign w_o = w_q;

  // ---------------------------------------------------------------------------
  // WRITES IN FLIGHT
  // ---------------------------------------------------------------------------
  logic b_take;
  logic [WrIdW-1:0] b_slot;
  logic act_push_ready;
  logic irq_room;

  assign b_slot = b_i.id[WrIdW-1:0];
  assign b_ready_o = act_push_ready && irq_room;
  assign b_take = b_valid_i && b_ready_o;

  // Writes already on the manager port when the controller reset clears the
  // engine still get their responses, which are then dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q  <= '0;
      wr_stale_q <= '0;
      wr_open_q  <= '0;
    end else begin
      wr_open_q <= wr_open_q + ActLevelW'(write_load) - ActLevelW'(b_take);
      if (b_take) wr_busy_q[b_slot] <= 1'b0;
      if (write_load) begin
        wr_busy_q[wr_free_id]  <= 1'b1;
        wr_stale_q[wr_free_id] <= 1'b0;
      end
      if (clear) wr_stale_q <= '1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_load) begin
      wr_info_q[wr_free_id].tag <= hd_slot.tag;
      wr_info_q[wr_free_id].sqid <= hd_slot.sqid;
      wr_info_q[wr_free_id].vector <= hd_post.vector;
      wr_info_q[wr_free_id].ien <= hd_post.ien;
    end
  end

  logic [1:0] fatal_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      fatal_resp_q <= AxiOkay;
    end else if (clear) begin
      fatal_q <= 1'b0;
    end else if (b_take && (b_i.resp != AxiOkay) && !wr_stale_q[b_slot]) begin
      fatal_q <= 1'b1;
      if (!fatal_q) fatal_resp_q <= b_i.resp;
    end
  end

  assign fatal_o = fatal_q;
  assign fatal_resp_o = fatal_resp_q;

  // ---------------------------------------------------------------------------
  // INTERRUPT
  // ---------------------------------------------------------------------------
  // The entry is handed to the interrupt engine in the cycle after its write
  // response, not from the head of the response queue, because an entry counts
  // on its vector when the response returns and the head can wait on the SQ
  // port or the tag free. A response that errs, or arrives stale after a
  // clear, makes no offer.
  logic irq_valid_q;
  hn_irq_req_t irq_q;

  assign irq_room = !irq_valid_q || irq_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_valid_q <= 1'b0;
    end else if (irq_room) begin
      irq_valid_q <= b_take && (b_i.resp == AxiOkay) && !wr_stale_q[b_slot] && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (irq_room) begin
      irq_q.vector <= wr_info_q[b_slot].vector;
      irq_q.ien <= wr_info_q[b_slot].ien;
      irq_q.stamp <= b_stamp_i;
    end
  end

  assign irq_valid_o = irq_valid_q;
  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // TAG FREE AND RETIRE
  // ---------------------------------------------------------------------------
  logic act_pop;
  logic act_stale;
  logic need_free;
  logic free_done_q;
  logic retire_done_q;
  logic free_offer_q;

  hn_fifo #(
      .Width($bits(hn_cpl_act_t)),
      .Depth(ActDepth)
  ) u_act_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(b_valid_i && irq_room),
      .push_ready_o(act_push_ready),
      .push_data_i ({wr_info_q[b_slot], epoch_q, wr_stale_q[b_slot]}),
      .pop_valid_o (act_valid),
      .pop_ready_i (act_pop),
      .pop_data_o  (act),
      .level_o     (act_level)
  );

  // An offer already on a port when the engine is cleared is completed, as
  // the handshake rules require, and nothing else is sent for that entry.
  assign act_stale = act.stale || (act.epoch != epoch_q) || clear;
  assign need_free = !act_stale || free_offer_q;
  assign retire_req = act_valid && !act_stale && !retire_done_q;

  assign free_valid_o = act_valid && need_free && !free_done_q;
  assign free_tag_o = act.info.tag;

  assign act_pop = act_valid && (!need_free || free_done_q || free_ready_i) &&
      (act_stale || retire_done_q || sq_load_retire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_done_q <= 1'b0;
      retire_done_q <= 1'b0;
      free_offer_q <= 1'b0;
    end else begin
      free_offer_q <= free_valid_o && !free_ready_i;
      if (act_pop) begin
        free_done_q <= 1'b0;
        retire_done_q <= 1'b0;
      end else begin
        if (free_valid_o && free_ready_i) free_done_q <= 1'b1;
        if (sq_load_retire) retire_done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WAIT LISTS
  // ---------------------------------------------------------------------------
  logic wait_idle;

  hn_cpl_wait u_wait (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .op_valid_i      (list_valid),
      .op_ready_o      (list_ready),
      .op_kind_i       (list_kind),
      .op_qid_i        (hd_slot.cqid),
      .op_tag_i        (hd_slot.tag),
      .op_sqid_i       (hd_slot.sqid),
      .evt_valid_i     (evt_valid),
      .evt_qid_i       (cq_rsp_i.qid),
      .evt_block_i     (evt_block),
      .query_qid_i     (query_qid),
      .query_sel_i     (query_sel),
      .query_waiting_o (cq_waiting),
      .drain_valid_o   (drain_valid),
      .drain_ready_i   (drain_ready),
      .drain_qid_o     (drain_qid),
      .drain_tag_o     (drain_tag),
      .drain_sqid_o    (drain_sqid),
      .idle_o          (wait_idle)
  );

  // PAGE WAIT COUNT
  // An I/O CQ refuses a post only while the page of its tail is not known,
  // because every I/O command reserved its slot when it was claimed. The admin
  // CQ is contiguous. So a counted entry parked on an I/O CQ is one that a
  // normal shutdown does not wait for.
  logic page_park;
  logic page_unpark;
  logic [TagW:0] page_parked_q;

  assign page_park = Enterprise && list_valid && list_ready && (list_kind == ListAppend) &&
      counted_q[hd_idx] && (hd_slot.cqid != '0);
  assign page_unpark = Enterprise && list_valid && list_ready && (list_kind == ListPop) &&
      payload.counted && (hd_slot.cqid != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) page_parked_q <= '0;
    else if (clear) page_parked_q <= '0;
    else if (page_park) page_parked_q <= page_parked_q + 1'b1;
    else if (page_unpark) page_parked_q <= page_parked_q - 1'b1;
  end

  assign page_parked_o = page_parked_q;

  // Ring entries that are not posted stay until the clear of a controller reset
  assign idle_o = (discard || !(|valid_q)) && !(|wr_busy_q) && !aw_valid_q && !w_valid_q && !act_valid &&
      !irq_valid_q && !cq_op_valid_o && !sq_op_valid_q && !cq_track_valid && !sq_track_valid && wait_idle;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic unused;
  assign unused = ^{cq_rsp_i.index, cq_rsp_i.count, cq_rsp_i.tag, cq_rsp_i.cqes[1], cq_out_level,
                    sq_rsp_i.ok, sq_rsp_i.count, sq_rsp_i.addr, sq_rsp_i.cmb, sq_rsp_i.cqid,
                    sq_rsp_i.qprio, sq_rsp_i.nvmset, sq_rsp_i.deleting, sq_rsp_i.outstanding,
                    sq_rsp_i.walk_open, sq_rsp_i.qid, b_i.id[MAxiIdW-1:WrIdW], ctrl_i,
                    cq_track.retire, cq_track_level, sq_track_level, act_level, cq_slot.sqid};

  `HN_ASSERT_STABLE(cq_op_stable_a, cq_op_valid_o, cq_op_ready_i, cq_op_o)
  `HN_ASSERT_STABLE(sq_op_stable_a, sq_op_valid_o, sq_op_ready_i, sq_op_o)
  `HN_ASSERT_STABLE(aw_stable_a, aw_valid_o, aw_ready_i, aw_o)
  `HN_ASSERT_STABLE(w_stable_a, w_valid_o, w_ready_i, w_o)
  `HN_ASSERT_STABLE(free_stable_a, free_valid_o, free_ready_i, free_tag_o)
  `HN_ASSERT_STABLE(irq_stable_a, irq_valid_o, irq_ready_i, irq_o)
  `HN_ASSERT(b_never_held_a, b_valid_i |-> act_push_ready)
  `HN_ASSERT(wr_open_count_a, 32'(wr_open_q) == $countones(wr_busy_q))
  // the clear withdraws an offer of the tracker
  `HN_ASSERT(req_stable_a, req_valid_i && !req_ready_o && !clear |=> req_valid_i && $stable(req_i))
  `HN_ASSERT(cq_rsp_expected_a, cq_mine |-> cq_track_valid && (cq_rsp_i.kind == CqOpPost))
  `HN_ASSERT(
      sq_rsp_expected_a,
      sq_mine |-> sq_track_valid && (sq_rsp_i.kind == (sq_track.retire ? SqOpRetire : SqOpHeadRead)))
  `HN_ASSERT(
      b_expected_a,
      b_valid_i |-> wr_busy_q[b_slot] && (b_i.id[MAxiIdW-1:WrIdW] == IdCplBase[MAxiIdW-1:WrIdW]))
  `HN_ASSERT(
      ring_order_a,
      !clear |-> ((wr_ptr_q - cq_ptr_q) <= (wr_ptr_q - rd_ptr_q)) && ((wr_ptr_q - sq_ptr_q) <= (wr_ptr_q - rd_ptr_q)))
  `HN_ASSERT(no_entry_without_post_en_a, aw_valid_o && !$past(aw_valid_o) |-> $past(ctrl_i.post_en))
  `HN_ASSERT(entry_aligned_a, aw_valid_o |-> (aw_o.addr[3:0] == 4'h0))
  `HN_ASSERT(req_qids_in_range_a,
             req_valid_i |-> (32'(req_i.cqid) < NumQueues) && (32'(req_i.sqid) < NumQueues))
  `HN_ASSERT_KNOWN(fatal_known_a, fatal_o)
  `HN_ASSERT(discard_when_stopped_a, discard |-> !ctrl_i.post_en || fatal_q)
  `HN_COVER(discard_c, discard && req_valid_i)
  logic [RingDepth-1:0] cq_match_chk;
  always_comb begin
    for (int i = 0; i < RingDepth; i++) cq_match_chk[i] = (ring_q[i].cqid == cq_slot.cqid);
  end
  `HN_ASSERT(cq_match_copy_a,
             cq_pending && !clear |-> ((cq_match_q & valid_q) == (cq_match_chk & valid_q)))
  `HN_ASSERT(cq_slot_copy_a, cq_pending && !clear |-> (cq_slot == ring_q[cq_idx]))
  `HN_ASSERT(cq_next_copy_a, cq_pending && (cq_ptr_q + 1'b1 != wr_ptr_q) && !clear
                             |-> (cq_next_cqid_q == ring_q[cq_idx_nx].cqid))
  `HN_COVER(park_cover_c, cq_advance && park_now)
  logic pipe_shared;
  always_comb begin
    pipe_shared = 1'b0;
    for (int i = 0; i < RingDepth; i++) begin
      for (int j = i + 1; j < RingDepth; j++) begin
        if (in_pipe_q[i] && in_pipe_q[j] && (ring_q[i].cqid == ring_q[j].cqid)) pipe_shared = 1'b1;
      end
    end
  end
  `HN_ASSERT(one_post_per_cq_a, !pipe_shared)
  `HN_ASSERT(in_pipe_tracked_a, 32'($countones(in_pipe_q)) <= 32'(cq_track_level))

  // A post goes out only once every older entry of its CQ in the ring was
  // granted, and a plain post only while its CQ has no wait list.
  logic [RingW:0] issued_count;
  logic [RingW-1:0] slot_age[RingDepth];
  logic [RingDepth-1:0] posting;
  logic post_out_of_order;

  always_comb begin
    issued_count = cq_ptr_q - rd_ptr_q;
    post_out_of_order = 1'b0;
    for (int i = 0; i < RingDepth; i++) begin
      slot_age[i] = RingW'(i) - rd_ptr_q[RingW-1:0];
      posting[i] = valid_q[i] && ((RingW + 1)'(slot_age[i]) < issued_count) && !park_q[i] &&
          !cq_done_q[i];
    end
    for (int i = 0; i < RingDepth; i++) begin
      for (int j = 0; j < RingDepth; j++) begin
        post_out_of_order = post_out_of_order | (posting[i] && !ring_q[i].repost && valid_q[j] &&
            (slot_age[j] < slot_age[i]) && (ring_q[j].cqid == ring_q[i].cqid) &&
            !(cq_done_q[j] && ok_q[j]));
      end
    end
  end

  `HN_ASSERT(in_pipe_posting_a, in_pipe_q == posting)
  `HN_ASSERT(post_after_older_a, !post_out_of_order)
  `HN_COVER(post_behind_pipe_c, cq_pending && run && !park_now && ahead_in_pipe)
  `HN_ASSERT(page_unpark_parked_a, page_unpark |-> (page_parked_q != '0))
  `HN_ASSERT(page_parked_in_range_a, page_parked_q <= (TagW + 1)'(NumTags))
  `HN_COVER(page_park_cover_c, page_park)
  `HN_COVER(refused_cover_c, cq_live && !cq_rsp_i.ok)
  `HN_COVER(repost_ok_cover_c, write_load && hd_slot.repost)

endmodule
