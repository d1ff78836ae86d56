// Proof harness of the completion engine against the contract of the CQ pipe.
module hn_fv_cpl
  import hn_pkg::*;
  import hn_cpl_pkg::*;
  import hn_fv_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Reset controller
    input logic post_en_i,
    input logic data_abort_i,
    input logic clear_i,

    // Tracker
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  hn_cpl_req_t req_i,

    // CQ pipe: ready, and the responses to other clients in free slots
    input logic                  cq_op_ready_i,
    input logic                  db_valid_i,     // head doorbell response
    input logic [      QidW-1:0] db_qid_i,
    input logic [     QIdxW-1:0] db_value_i,
    input logic                  other_valid_i,  // response to the fetch engine
    input logic [      QidW-1:0] other_qid_i,
    input logic                  page_valid_i,   // answer to a list read, enterprise only
    input logic [      QidW-1:0] page_qid_i,
    input logic                  page_fill_i,    // the answer fills a page of its walk
    input logic [ NumQueues-1:0] page_cross_i,   // a grant moves the tail off the pages held
    input logic [ NumQueues-1:0] page_start_i,   // page of the tail held after a reset

    // CQ settings, fixed for the run
    input logic [NumQueues-1:0][QCntW-1:0] cq_size_i,
    input logic [NumQueues-1:0]            cq_wide_i,
    input logic [NumQueues-1:0][ VecW-1:0] cq_vector_i,
    input logic [NumQueues-1:0]            cq_ien_i,
    input logic [NumQueues-1:0][QIdxW-1:0] cq_start_i,  // slot of the empty CQ after a reset
    input logic [NumQueues-1:0]            cq_start_phase_i,
    input logic [     TagW-1:0]            watch_tag_i,  // tag whose entry fields are checked

    // SQ pipe
    input logic                 sq_op_ready_i,
    input logic [NumQueues-1:0] sq_consume_i,  // SQ head moves on by one

    // Manager port and the tag and interrupt outputs
    input logic  aw_ready_i,
    input logic  w_ready_i,
    input logic      b_valid_i,
    input hn_b_t     b_i,
    input hn_stamp_t b_stamp_i,
    input logic      free_ready_i,
    input logic      irq_ready_i
);
  `include "hn_fv_assert.svh"

  // Each task proves one group. The ring group (5) stands alone. Groups 6 and
  // 7 take group 5 as given, because its own task proves it, and each takes
  // the other's checks as held two cycles back, for the reason given in
  // hn_fv_assert.svh. Groups 8 to 10 take groups 5 to 7 as given, and group
  // 9 takes group 8 as well. No other group rests on them.
`ifndef HN_FV_CPL_GROUP
`define HN_FV_CPL_GROUP 0
`endif
`define HN_FV_CPL_CHECK(group, name, expr) \
  if ((`HN_FV_CPL_GROUP == 0) || (`HN_FV_CPL_GROUP == (group))) begin : name``_g \
    name: assert property (@(posedge clk_i) (expr)); \
  end else if (((`HN_FV_CPL_GROUP >= 6) && ((group) == 5)) || \
               ((`HN_FV_CPL_GROUP >= 8) && ((group) >= 6) && ((group) <= 7)) || \
               ((`HN_FV_CPL_GROUP == 9) && ((group) == 8))) begin : name``_p \
    name: assume property (@(posedge clk_i) (expr)); \
  end else if ((`HN_FV_CPL_GROUP >= 6) && (`HN_FV_CPL_GROUP <= 7) && ((group) >= 6) && \
               ((group) <= 7)) begin : name``_h \
    name: assume property (@(posedge clk_i) (first_q || $past(first_q) || $past(expr, 2))); \
  end

  localparam int unsigned DiffW = QCntW + 1;

  // ---------------------------------------------------------------------------
  // PROOF SETTINGS
  // ---------------------------------------------------------------------------
  // The proof tasks fix the CQ sizes and narrow the entry fields to keep
  // their solver time down
  hn_cpl_req_t req;
  logic [NumQueues-1:0][QCntW-1:0] cq_size;

  always_comb begin
    req = req_i;
    cq_size = cq_size_i;
`ifdef HN_FV_SMALL
    req.cid[15:2] = '0;
    req.status.dnr = 1'b0;
    req.status.more = 1'b0;
    req.status.crd = '0;
    req.status.sct = '0;
    req.status.sc[7:2] = '0;
    req.dw0[31:2] = '0;
    req.dw1[31:2] = '0;
    cq_size[0] = QCntW'(2);
    cq_size[1] = QCntW'(2);
    cq_size[2] = QCntW'(3);
    cq_size[3] = QCntW'(4);
`endif
  end

  // ---------------------------------------------------------------------------
  // UNIT
  // ---------------------------------------------------------------------------
  hn_ctrl_t ctrl;
  logic ready;  // CSTS.RDY
  logic cq_op_valid;
  hn_cq_op_t cq_op;
  logic cq_rsp_valid;
  hn_cq_rsp_t cq_rsp;
  logic sq_op_valid;
  hn_sq_op_t sq_op;
  logic sq_rsp_valid;
  hn_sq_rsp_t sq_rsp;
  logic aw_valid;
  hn_ax_t aw;
  logic w_valid;
  hn_w_t w;
  logic b_ready;
  logic free_valid;
  logic [TagW-1:0] free_tag;
  logic irq_valid;
  hn_irq_req_t irq;
  logic fatal;
  logic [1:0] fatal_resp;
  logic [TagW:0] page_parked;
  logic idle;

  always_comb begin
    ctrl = '0;
    ctrl.ready = ready;
    ctrl.post_en = post_en_i;
    ctrl.data_abort = data_abort_i;
    ctrl.clear = clear_i;
  end

  hn_cpl u_cpl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_i        (ctrl),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready_o),
      .req_i         (req),
      .cq_op_valid_o (cq_op_valid),
      .cq_op_ready_i (cq_op_ready_i),
      .cq_op_o       (cq_op),
      .cq_rsp_valid_i(cq_rsp_valid),
      .cq_rsp_i      (cq_rsp),
      .sq_op_valid_o (sq_op_valid),
      .sq_op_ready_i (sq_op_ready_i),
      .sq_op_o       (sq_op),
      .sq_rsp_valid_i(sq_rsp_valid),
      .sq_rsp_i      (sq_rsp),
      .aw_valid_o    (aw_valid),
      .aw_ready_i    (aw_ready_i),
      .aw_o          (aw),
      .w_valid_o     (w_valid),
      .w_ready_i     (w_ready_i),
      .w_o           (w),
      .b_valid_i     (b_valid_i),
      .b_ready_o     (b_ready),
      .b_i           (b_i),
      .b_stamp_i     (b_stamp_i),
      .free_valid_o  (free_valid),
      .free_ready_i  (free_ready_i),
      .free_tag_o    (free_tag),
      .irq_valid_o   (irq_valid),
      .irq_ready_i   (irq_ready_i),
      .irq_o         (irq),
      .fatal_o       (fatal),
      .fatal_resp_o  (fatal_resp),
      .page_parked_o (page_parked),
      .idle_o        (idle)
  );

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic discard;
  logic req_take;
  logic cq_take;
  logic sq_take;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic free_take;
  logic irq_take;
  logic [WrIdW-1:0] b_id;

  // The engine drops what it takes while posting is stopped in a controller
  // reset, or in the fatal state (its own or raised elsewhere)
  assign discard = !(post_en_i && !fatal) && (data_abort_i || ready);
  assign req_take = req_valid_i && req_ready_o;
  assign cq_take = cq_op_valid && cq_op_ready_i;
  assign sq_take = sq_op_valid && sq_op_ready_i;
  assign aw_take = aw_valid && aw_ready_i;
  assign w_take = w_valid && w_ready_i;
  assign b_take = b_valid_i && b_ready;
  assign free_take = free_valid && free_ready_i;
  assign irq_take = irq_valid && irq_ready_i;
  assign b_id = b_i.id[WrIdW-1:0];

  logic first_q = 1'b1;
  logic post_en_q;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) post_en_q <= 1'b0;
    else post_en_q <= post_en_i;
  end

  // ---------------------------------------------------------------------------
  // CQ MODEL AND PIPE CONTRACT
  // ---------------------------------------------------------------------------
  // Head, posted tail and phase of every CQ. Every CQ exists from the start.
  // After each reset it is empty at a fixed but free slot and phase, as a CQ
  // is after some laps, so that the first posts can already wrap.
  logic start_q;  // first cycle after rst_ni
  logic [QIdxW-1:0] head_q[NumQueues];
  logic [QIdxW-1:0] tail_q[NumQueues];
  logic [NumQueues-1:0] phase_q;
  logic [QCntW-1:0] occupied[NumQueues];
  logic [QCntW-1:0] reserved[NumQueues];  // I/O completions taken and not posted

  // Shadow of every tag
  hn_fv_tag_e state_q[NumTags];
  hn_cpl_req_t req_q[NumTags];
  logic [NumTags-1:0] in_pipe_q;  // post in the CQ pipe
  logic [NumTags-1:0] refused_q;  // a post of this completion was refused
  logic [QIdxW-1:0] slot_q[NumTags];
  logic [NumTags-1:0] slot_phase_q;
  hn_cpl_req_t watch_req_q;  // last request of the watched tag
  logic [QIdxW-1:0] watch_floor_q;  // SQ head when that request was taken
  logic [QIdxW-1:0] watch_moved_q;  // SQ head moves since then, held at all ones
  logic [NumTags-1:0] older_q[NumTags];  // completions of its CQ waiting when it was taken
  logic [WaitW-1:0] wait_q[NumTags];

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      occupied[q] = steps(tail_q[q], head_q[q], cq_size[q]);
      reserved[q] = '0;
      for (int t = 0; t < NumTags; t++) begin
        if ((state_q[t] == TagTaken) && (req_q[t].cqid == QidW'(q)) && (q != 0)) begin
          reserved[q] = reserved[q] + 1'b1;
        end
      end
    end
  end

  // Posts leave the CQ pipe in order, CqPipeLatency cycles after they were
  // taken (one_rsp_a, rsp_order_a of the CQ pipe proof)
  hn_fv_pipe_op_t cq_line_q[CqPipeLatency];
  hn_fv_pipe_op_t at_post;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < CqPipeLatency; s++) cq_line_q[s] <= '0;
    end else begin
      cq_line_q[0] <= {cq_take, 4'(cq_op.kind), cq_op.qid, cq_op.tag};
      for (int s = 1; s < CqPipeLatency; s++) cq_line_q[s] <= cq_line_q[s-1];
    end
  end

  assign at_post = cq_line_q[CqPipeLatency-1];

  // In the enterprise build every I/O CQ is taken to be a PRP-list CQ. The
  // page of its tail is held from an answer that fills a page until a grant
  // that the environment chooses moves the tail off the pages held, so any
  // page size and any answer order or delay fits (post_grant_a,
  // page_wake_a, list_read_owed_a of the PRP-list CQ pipe proof). Answers
  // that fill no page are stale or failed reads, and come at any time.
  logic [NumQueues-1:0] page_known_q;
  logic [NumQueues-1:0] page_known;
  logic page_rsp;

  assign page_known = Enterprise ? (page_known_q | NumQueues'(1)) : '1;

  // A post is granted at the tail with its phase when an admin CQ has room
  // or an I/O CQ has a reservation and its tail's page (post_grant_a,
  // post_phase_a, post_room_a)
  logic post_ok;
  logic [QidW-1:0] post_q;
  logic head_ok;
  logic db_rsp;

  assign post_q = at_post.qid;
  assign post_ok = (post_q == '0) ? (occupied[0] + 1'b1 < cq_size[0]) :
      ((reserved[post_q] != '0) && page_known[post_q]);
  // A head doorbell is refused past the size or the posted tail (head_check_a)
  assign head_ok = (QCntW'(db_value_i) < cq_size[db_qid_i]) &&
      (steps(db_value_i, head_q[db_qid_i], cq_size[db_qid_i]) <= occupied[db_qid_i]);
  assign db_rsp = !at_post.valid && db_valid_i;
  assign page_rsp = Enterprise && !at_post.valid && !db_valid_i && page_valid_i;

  always_comb begin
    cq_rsp_valid = 1'b0;
    cq_rsp = '0;
    if (at_post.valid) begin
      cq_rsp_valid = 1'b1;
      cq_rsp.kind = hn_cq_op_e'(at_post.kind);
      cq_rsp.src = SrcCpl;
      cq_rsp.qid = post_q;
      cq_rsp.tag = at_post.tag;
      cq_rsp.ok = post_ok;
      cq_rsp.index = tail_q[post_q];
      cq_rsp.phase = phase_q[post_q];
      cq_rsp.addr = entry_addr(post_q, tail_q[post_q], cq_wide_i[post_q], at_post.tag);
      cq_rsp.cqes = {1'b0, cq_wide_i[post_q]};
      cq_rsp.vector = cq_vector_i[post_q];
      cq_rsp.ien = cq_ien_i[post_q];
    end else if (db_valid_i) begin
      cq_rsp_valid = 1'b1;
      cq_rsp.kind = CqOpHead;
      cq_rsp.src = SrcRegs;
      cq_rsp.qid = db_qid_i;
      cq_rsp.ok = head_ok;
    end else if (page_rsp) begin
      cq_rsp_valid = 1'b1;
      cq_rsp.kind = CqOpPage;
      cq_rsp.src = SrcRegs;
      cq_rsp.qid = page_qid_i;
      cq_rsp.ok = page_fill_i;
    end else if (other_valid_i) begin
      cq_rsp_valid = 1'b1;
      cq_rsp.kind = CqOpReserve;
      cq_rsp.src = SrcFetch;
      cq_rsp.qid = other_qid_i;
    end
  end

  logic grant;
  logic [TagW-1:0] grant_tag;
  logic [QIdxW-1:0] tail_next;

  assign grant = at_post.valid && post_ok;
  assign grant_tag = at_post.tag;
  assign tail_next = (QCntW'(tail_q[post_q]) + 1'b1 == cq_size[post_q]) ? '0 :
      tail_q[post_q] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_q <= 1'b1;
    else start_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumQueues; q++) begin
        head_q[q] <= '0;
        tail_q[q] <= '0;
      end
      phase_q <= '1;
    end else if (start_q || clear_i) begin
      for (int q = 0; q < NumQueues; q++) begin
        head_q[q] <= cq_start_i[q];
        tail_q[q] <= cq_start_i[q];
      end
      phase_q <= cq_start_phase_i;
    end else begin
      if (grant) begin
        tail_q[post_q] <= tail_next;
        if (tail_next == '0) phase_q[post_q] <= !phase_q[post_q];
      end
      if (db_rsp && head_ok) head_q[db_qid_i] <= db_value_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_known_q <= '1;
    end else if (start_q || clear_i) begin
      page_known_q <= page_start_i;
    end else begin
      if (grant && page_cross_i[post_q]) page_known_q[post_q] <= 1'b0;
      if (page_rsp && page_fill_i) page_known_q[page_qid_i] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // SQ PIPE CONTRACT
  // ---------------------------------------------------------------------------
  // SQ ops are answered in order after the same latency. A head read returns
  // the SQ's head, which the environment moves on freely.
  hn_fv_pipe_op_t sq_line_q[SqPipeLatency];
  hn_fv_pipe_op_t at_sq;
  logic [QIdxW-1:0] sq_head_q[NumQueues];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SqPipeLatency; s++) sq_line_q[s] <= '0;
      for (int q = 0; q < NumQueues; q++) sq_head_q[q] <= '0;
    end else begin
      sq_line_q[0] <= {sq_take, 4'(sq_op.kind), sq_op.qid, TagW'(0)};
      for (int s = 1; s < SqPipeLatency; s++) sq_line_q[s] <= sq_line_q[s-1];
      for (int q = 0; q < NumQueues; q++) sq_head_q[q] <= sq_head_q[q] + QIdxW'(sq_consume_i[q]);
    end
  end

  assign at_sq = sq_line_q[SqPipeLatency-1];

  always_comb begin
    sq_rsp_valid = at_sq.valid;
    sq_rsp = '0;
    sq_rsp.kind = hn_sq_op_e'(at_sq.kind);
    sq_rsp.src = SrcCpl;
    sq_rsp.qid = at_sq.qid;
    sq_rsp.ok = 1'b1;
    sq_rsp.index = sq_head_q[at_sq.qid];
  end

  // ---------------------------------------------------------------------------
  // ENTRY WRITES
  // ---------------------------------------------------------------------------
  logic [CplIds-1:0] wr_aw_q;  // AW taken, write response due
  logic [CplIds-1:0] wr_w_q;  // W taken
  logic [TagW-1:0] wr_tag_q[CplIds];
  logic [WrIdW-1:0] last_aw_id_q;
  logic [TagW-1:0] last_aw_tag_q;

  // The posted completion an address belongs to
  logic [TagW-1:0] aw_tag;
  logic aw_match;
  logic [TagW-1:0] w_tag;
  logic [WrIdW-1:0] w_id;

  assign aw_tag = aw.addr[AddrTagLsb+:TagW];
  assign aw_match = (state_q[aw_tag] == TagPosted) &&
      (aw.addr == entry_addr(req_q[aw_tag].cqid, slot_q[aw_tag], cq_wide_i[req_q[aw_tag].cqid], aw_tag));

  // W goes with the AW on offer, or with the last AW taken
  assign w_tag = aw_valid ? aw_tag : last_aw_tag_q;
  assign w_id = aw_valid ? aw.id[WrIdW-1:0] : last_aw_id_q;

  logic [127:0] w_entry;
  logic [255:0] w_data;
  logic [31:0] w_strb;
  logic w_wide;
  logic w_upper;
  logic [HostAddrW-1:0] w_addr;
  logic [QIdxW-1:0] w_sqhd;  // checked apart against the SQ head
  hn_cpl_req_t w_req;

  always_comb begin
    w_req = watch_req_q;
    w_wide = cq_wide_i[req_q[w_tag].cqid];
    w_addr = entry_addr(req_q[w_tag].cqid, slot_q[w_tag], w_wide, w_tag);
    w_upper = w_addr[4] && !w_wide;
    w_sqhd = w_upper ? w.data[128+64+:QIdxW] : w.data[64+:QIdxW];
    w_entry = entry_of(w_req, slot_phase_q[w_tag], w_sqhd);
    w_data = w_upper ? {w_entry, 128'h0} : {128'h0, w_entry};
    w_strb = w_wide ? '1 : (w_upper ? {16'hFFFF, 16'h0} : {16'h0, 16'hFFFF});
  end


  // ---------------------------------------------------------------------------
  // AFTER THE WRITE RESPONSE
  // ---------------------------------------------------------------------------
  logic [CreditW-1:0] irq_credit_q[NumQueues];  // entries of each CQ owed a message
  logic [CreditW-1:0] retire_credit_q[NumQueues];  // entries of each SQ owed a retire
  logic error_q;  // error response since the last controller reset
  logic down_q;  // posting stopped, waiting for the controller reset

  // The reset controller drops CSTS.RDY together with post_en when a controller
  // reset starts, and keeps it high in the fatal state, so posting stopped
  // without data_abort is a fatal state raised outside the engine.
  assign ready = post_en_i || ((post_en_q || down_q) && !data_abort_i);

  logic [NumQueues-1:0] irq_pick;
  logic [QidW-1:0] irq_q;

  always_comb begin
    irq_pick = '0;
    irq_q = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if ((irq_credit_q[q] != '0) && (cq_vector_i[q] == irq.vector) && (cq_ien_i[q] == irq.ien)) begin
        irq_pick[q] = 1'b1;
        irq_q = QidW'(q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SHADOW UPDATE
  // ---------------------------------------------------------------------------
  logic ready_all;  // every ready high and posting on
  logic prompt;  // and no page missing or waited for
  logic page_wait;  // an I/O completion refused or listed and not yet posted
  logic [TagW-1:0] b_tag;

  // The wait lists drain one repost at a time, shared by every CQ, so a CQ
  // whose list grew while its page was missing holds up the others for
  // several reposts. Such cycles are left out of the progress count.
  assign b_tag = wr_tag_q[b_id];
  assign ready_all = post_en_i && !data_abort_i && !clear_i && !fatal && cq_op_ready_i &&
      sq_op_ready_i && aw_ready_i && w_ready_i && free_ready_i && irq_ready_i;
  assign prompt = ready_all && (&page_known) && !page_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTags; t++) begin
        state_q[t] <= TagFree;
        req_q[t] <= '0;
        slot_q[t] <= '0;
        older_q[t] <= '0;
        wait_q[t] <= '0;
      end
      in_pipe_q <= '0;
      refused_q <= '0;
      slot_phase_q <= '0;
      watch_req_q <= '0;
      watch_floor_q <= '0;
      wr_aw_q <= '0;
      wr_w_q <= '0;
      for (int i = 0; i < CplIds; i++) wr_tag_q[i] <= '0;
      last_aw_id_q <= '0;
      last_aw_tag_q <= '0;
      for (int q = 0; q < NumQueues; q++) begin
        irq_credit_q[q] <= '0;
        retire_credit_q[q] <= '0;
      end
      error_q <= 1'b0;
      down_q <= 1'b0;
    end else if (clear_i) begin
      // The engine was idle, and the tracker frees every tag
      for (int t = 0; t < NumTags; t++) begin
        state_q[t] <= TagFree;
        older_q[t] <= '0;
        wait_q[t] <= '0;
      end
      in_pipe_q <= '0;
      refused_q <= '0;
      for (int q = 0; q < NumQueues; q++) begin
        irq_credit_q[q] <= '0;
        retire_credit_q[q] <= '0;
      end
      error_q <= 1'b0;
      down_q <= 1'b0;
    end else begin
      if (post_en_q && !post_en_i) down_q <= 1'b1;

      // request
      if (req_take) begin
        state_q[req.tag] <= discard ? TagDropped : TagTaken;
        req_q[req.tag].cqid <= req.cqid;
        req_q[req.tag].sqid <= req.sqid;
        req_q[req.tag].counted <= req.counted;
        if (req.tag == watch_tag_i) begin
          watch_req_q <= req;
          watch_floor_q <= sq_head_q[req.sqid];
        end
        refused_q[req.tag] <= 1'b0;
        for (int u = 0; u < NumTags; u++) older_q[u][req.tag] <= 1'b0;
        for (int u = 0; u < NumTags; u++) begin
          older_q[req.tag][u] <= (state_q[u] == TagTaken) && (req_q[u].cqid == req.cqid);
        end
      end

      // post in and out of the CQ pipe
      if (cq_take) in_pipe_q[cq_op.tag] <= 1'b1;
      if (at_post.valid) begin
        in_pipe_q[at_post.tag] <= 1'b0;
        if (!post_ok) refused_q[at_post.tag] <= 1'b1;
      end
      if (grant) begin
        state_q[grant_tag] <= TagPosted;
        slot_q[grant_tag] <= tail_q[post_q];
        slot_phase_q[grant_tag] <= phase_q[post_q];
      end

      // entry write
      if (aw_take) begin
        state_q[aw_tag] <= TagWritten;
        wr_aw_q[aw.id[WrIdW-1:0]] <= 1'b1;
        wr_tag_q[aw.id[WrIdW-1:0]] <= aw_tag;
        last_aw_id_q <= aw.id[WrIdW-1:0];
        last_aw_tag_q <= aw_tag;
      end
      if (w_take) wr_w_q[w_id] <= 1'b1;
      if (b_take) begin
        wr_aw_q[b_id] <= 1'b0;
        wr_w_q[b_id] <= 1'b0;
        state_q[b_tag] <= TagDone;
        if (b_i.resp != AxiOkay) error_q <= 1'b1;
      end

      // tag, interrupt and retire
      if (free_take) state_q[free_tag] <= TagFree;
      for (int q = 0; q < NumQueues; q++) begin
        irq_credit_q[q] <= irq_credit_q[q] +
            CreditW'(b_take && (b_i.resp == AxiOkay) && (req_q[b_tag].cqid == QidW'(q))) -
            CreditW'(irq_take && (irq_q == QidW'(q)));
        retire_credit_q[q] <= retire_credit_q[q] +
            CreditW'(b_take && (req_q[b_tag].sqid == QidW'(q))) -
            CreditW'(sq_take && (sq_op.kind == SqOpRetire) && (sq_op.qid == QidW'(q)));
      end

      // cycles a completion waits for its entry while the environment is
      // prompt and its CQ has room
      for (int t = 0; t < NumTags; t++) begin
        if ((state_q[t] != TagTaken) && (state_q[t] != TagPosted)) wait_q[t] <= '0;
        else if (prompt && ((req_q[t].cqid != '0) ? page_known[req_q[t].cqid] :
                             (occupied[0] + 1'b1 < cq_size[0])) &&
                 (wait_q[t] != '1)) begin
          wait_q[t] <= wait_q[t] + 1'b1;
        end
      end
      // a request taken in this cycle starts from zero
      if (req_take) wait_q[req.tag] <= '0;
    end
  end

  // The SQ head also moves in a clear. At all ones it has been at every index
  // since the take.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) watch_moved_q <= '0;
    else if (req_take && (req.tag == watch_tag_i)) watch_moved_q <= QIdxW'(sq_consume_i[req.sqid]);
    else if (watch_moved_q != '1) watch_moved_q <= watch_moved_q + QIdxW'(sq_consume_i[watch_req_q.sqid]);
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  `HN_FV_ASSUME(reset_first_m, !first_q || !rst_ni)
  `HN_FV_ASSUME(reset_once_m, first_q || !$past(rst_ni) || rst_ni)

  // The reset controller stops posting, raises data_abort and clears the
  // engine for one cycle once it reported idle. Posting starts again only
  // after the clear.
  `HN_FV_ASSUME(abort_stops_m, !data_abort_i || !post_en_i)
  `HN_FV_ASSUME(clear_m, !clear_i || (!first_q && $past(rst_ni) && !$past(clear_i) && $past(idle) &&
                                      !$past(post_en_i) && !post_en_i && data_abort_i))
  `HN_FV_ASSUME(restart_m, first_q || $past(post_en_i) || !post_en_i || !down_q)

  // Tracker: a free tag, admin tags on the admin pair, I/O tags on I/O
  // queues with a slot reserved at fetch, held until taken
  `HN_FV_ASSUME(req_tag_m, !req_valid_i || (state_q[req.tag] == TagFree))
  `HN_FV_ASSUME(req_queues_m, !req_valid_i ||
                ((32'(req.tag) < NumAdminTags) ? ((req.cqid == '0) && (req.sqid == '0)) :
                 ((req.cqid != '0) && (req.sqid != '0))))
  `HN_FV_ASSUME(req_room_m, !req_valid_i || (req.cqid == '0) ||
                (occupied[req.cqid] + reserved[req.cqid] + QCntW'(2) <= cq_size[req.cqid]))
  `HN_FV_ASSUME(req_stable_m, first_q || !$past(rst_ni && req_valid_i && !req_ready_o && !clear_i) ||
                              (req_valid_i && (req_i == $past(req_i))))

  // Page answers come for list CQs only, which the admin CQ never is
  `HN_FV_ASSUME(page_qid_m, !page_rsp || ((page_qid_i != '0) && (32'(page_qid_i) < NumQueues)))

  // CQ settings
  for (genvar q = 0; q < NumQueues; q++) begin : g_cq_env
    `HN_FV_ASSUME(size_m, (cq_size_i[q] >= QCntW'(2)) && (cq_size_i[q] <= QCntW'(65536)))
    `HN_FV_ASSUME(start_m, QCntW'(cq_start_i[q]) < cq_size[q])
  end
  `HN_FV_ASSUME(settings_m, first_q || ((cq_size_i == $past(cq_size_i)) &&
                                        (cq_wide_i == $past(cq_wide_i)) &&
                                        (cq_vector_i == $past(cq_vector_i)) &&
                                        (cq_ien_i == $past(cq_ien_i)) &&
                                        (cq_start_i == $past(cq_start_i)) &&
                                        (cq_start_phase_i == $past(cq_start_phase_i)) &&
                                        (watch_tag_i == $past(watch_tag_i))))

  // Write responses come once per entry write, after its AW and W, and are
  // held until taken
  `HN_FV_ASSUME(b_legal_m, !b_valid_i || ((b_i.id[MAxiIdW-1:WrIdW] == IdCplBase[MAxiIdW-1:WrIdW]) &&
                                         wr_aw_q[b_id] && wr_w_q[b_id]))
  `HN_FV_ASSUME(b_stable_m, first_q || !$past(rst_ni && b_valid_i && !b_ready) ||
                            (b_valid_i && (b_i == $past(b_i))))

`ifdef HN_FV_DEEP
  // The deep cover task takes completions of the admin tags only, with
  // posting on from the second cycle, no controller reset, no error response,
  // doorbells on the admin CQ only and no responses to other clients
  `HN_FV_ASSUME(deep_run_m, first_q || (post_en_i && !data_abort_i && !clear_i))
  `HN_FV_ASSUME(deep_quiet_m, !other_valid_i && (db_qid_i == '0) && (!b_valid_i || (b_i.resp == AxiOkay)))
  `HN_FV_ASSUME(deep_tags_m, !req_valid_i || (32'(req.tag) < NumAdminTags))
`endif

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Posts: only of a completion taken and not yet posted or in the pipe, on
  // its own CQ, in the form the CQ pipe proof assumes of this client
  `HN_FV_CPL_CHECK(6, post_offer_a, !rst_ni || !cq_op_valid ||
                              ((cq_op.kind == CqOpPost) && (cq_op.src == SrcCpl) &&
                               (state_q[cq_op.tag] == TagTaken) && !in_pipe_q[cq_op.tag] &&
                               (cq_op.qid == req_q[cq_op.tag].cqid)))
  `HN_FV_CPL_CHECK(5, post_stable_a, first_q || !$past(rst_ni && cq_op_valid && !cq_op_ready_i) ||
                               (cq_op_valid && (cq_op == $past(cq_op))))
  `HN_FV_CPL_CHECK(5, clear_quiet_a, !rst_ni || !clear_i || !cq_op_valid)

  // A completion taken while others of its CQ wait is posted after them
  logic [NumTags-1:0] taken_mask;

  always_comb begin
    for (int t = 0; t < NumTags; t++) taken_mask[t] = (state_q[t] == TagTaken);
  end

  `HN_FV_CPL_CHECK(9, post_order_a, !rst_ni || !grant || ((older_q[grant_tag] & taken_mask) == '0))

  // No CQ holds more than size - 1 entries and reservations
  for (genvar q = 0; q < NumQueues; q++) begin : g_room
    `HN_FV_CPL_CHECK(6, no_overrun_a, !rst_ni || (DiffW'(occupied[q]) + DiffW'(reserved[q]) <
                                            DiffW'(cq_size[q])))
  end

  // Entry writes: one AW of one beat at the granted slot of a posted
  // completion, and W with its own fields, the granted phase and the SQ head
  `HN_FV_CPL_CHECK(7, entry_slot_a, !rst_ni || !aw_valid ||
                              (aw_match && (aw.len == '0) && !aw.cmb &&
                               (aw.id[MAxiIdW-1:WrIdW] == IdCplBase[MAxiIdW-1:WrIdW]) &&
                               !wr_aw_q[aw.id[WrIdW-1:0]]))
  `HN_FV_CPL_CHECK(7, entry_strb_a, !rst_ni || !w_valid ||
                              ((!aw_valid || aw_match) && (w.strb == w_strb) && w.last))
  `HN_FV_CPL_CHECK(7, entry_data_a, !rst_ni || !w_valid || (w_tag != watch_tag_i) || (w.data == w_data))
  `HN_FV_CPL_CHECK(10, entry_sqhd_a, !rst_ni || !w_valid || (w_tag != watch_tag_i) ||
                              (QIdxW'(w_sqhd - watch_floor_q) <= watch_moved_q))

  // After the write response: free, retire and message. The message request
  // carries the stamp of the last response taken, because none is taken
  // while a request waits. That check names no tag, so the ring task proves it.
  hn_stamp_t b_stamp_q;

  always_ff @(posedge clk_i) begin
    if (b_take) b_stamp_q <= b_stamp_i;
  end

  `HN_FV_CPL_CHECK(7, free_after_b_a, !rst_ni || !free_valid || (state_q[free_tag] == TagDone))
  `HN_FV_CPL_CHECK(7, irq_after_b_a, !rst_ni || !irq_valid || (irq_pick != '0))
  `HN_FV_CPL_CHECK(5, irq_stamp_a, !rst_ni || !irq_valid || (irq.stamp == b_stamp_q))
  `HN_FV_CPL_CHECK(7, sq_op_a, !rst_ni || !sq_op_valid ||
                         ((sq_op.src == SrcCpl) && ((sq_op.kind == SqOpHeadRead) ||
                          ((sq_op.kind == SqOpRetire) && (retire_credit_q[sq_op.qid] != '0)))))
  `HN_FV_CPL_CHECK(7, fatal_a, !rst_ni || !error_q || fatal)

  // Progress under a prompt environment
  for (genvar t = 0; t < NumTags; t++) begin : g_progress
    `HN_FV_CPL_CHECK(4, progress_a, !rst_ni || error_q || (32'(wait_q[t]) < ProgressBound))
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS OF THE POST PATH
  // ---------------------------------------------------------------------------
  // These tie the ring pointers and flags, the post and track FIFOs and the
  // modelled CQ pipe together. They name no tag state, so they hold whatever
  // the wait lists hand back, and group 5 proves them by induction alone.
  localparam int unsigned TrackDepth = 16;
  localparam int unsigned TrackPtrW = $clog2(TrackDepth);

  logic [RingW:0] ring_count;  // entries between the head and the insert point
  logic [RingW:0] ring_issued;  // of those, past the post issue
  logic [RingW:0] ring_read;  // of those, past the SQ head read issue
  logic [RingW-1:0] ring_age[RingDepth];  // distance of each slot from the head
  logic [RingDepth-1:0] ring_posting;  // issued, not parked and not answered
  logic [3:0] posting_count;
  logic [2:0] line_count;
  hn_fv_pipe_op_t line_old[CqPipeLatency];  // valid pipe entries, oldest first
  hn_cpl_track_t track_at[TrackDepth];  // track FIFO entries, oldest first
  hn_cq_op_t out_at[2];  // post FIFO entries, oldest first
  hn_cq_op_t out_expect[2];
  logic [TrackPtrW:0] track_level;
  logic [1:0] out_level;

  always_comb begin
    ring_count = u_cpl.wr_ptr_q - u_cpl.rd_ptr_q;
    ring_issued = u_cpl.cq_ptr_q - u_cpl.rd_ptr_q;
    ring_read = u_cpl.sq_ptr_q - u_cpl.rd_ptr_q;
    posting_count = '0;
    for (int i = 0; i < RingDepth; i++) begin
      ring_age[i] = RingW'(i) - u_cpl.rd_ptr_q[RingW-1:0];
      ring_posting[i] = u_cpl.valid_q[i] && ((RingW + 1)'(ring_age[i]) < ring_issued) &&
          !u_cpl.park_q[i] && !u_cpl.cq_done_q[i];
      posting_count = posting_count + 4'(ring_posting[i]);
    end

    line_count = '0;
    for (int k = 0; k < CqPipeLatency; k++) line_old[k] = '0;
    for (int s = CqPipeLatency - 1; s >= 0; s--) begin
      if (cq_line_q[s].valid) begin
        line_old[line_count] = cq_line_q[s];
        line_count = line_count + 1'b1;
      end
    end

    track_level = u_cpl.u_cq_track.level_q;
    for (int j = 0; j < TrackDepth; j++) begin
      track_at[j] = u_cpl.u_cq_track.mem_q[TrackPtrW'(u_cpl.u_cq_track.rd_ptr_q + TrackPtrW'(j))];
    end
    out_level = u_cpl.u_cq_out.level_q;
    for (int m = 0; m < 2; m++) begin
      out_at[m] = u_cpl.u_cq_out.mem_q[1'(u_cpl.u_cq_out.rd_ptr_q + 1'(m))];
      out_expect[m] = '0;
      out_expect[m].kind = CqOpPost;
      out_expect[m].src = SrcCpl;
      out_expect[m].qid = u_cpl.ring_q[track_at[32'(line_count)+m].idx].cqid;
      out_expect[m].tag = u_cpl.ring_q[track_at[32'(line_count)+m].idx].tag;
    end
  end

  `HN_FV_CPL_CHECK(5, inv_ring_ptrs_a, !rst_ni || ((ring_count <= (RingW + 1)'(RingDepth)) &&
                                                (ring_issued <= ring_count) &&
                                                (ring_read <= ring_count)))
  for (genvar i = 0; i < RingDepth; i++) begin : g_ring_inv
    // valid marks exactly the live slots, and a slot not yet issued has no outcome
    `HN_FV_CPL_CHECK(5, inv_ring_valid_a, !rst_ni ||
                     (u_cpl.valid_q[i] == ((RingW + 1)'(ring_age[i]) < ring_count)))
    `HN_FV_CPL_CHECK(5, inv_ring_fresh_a, !rst_ni || !u_cpl.valid_q[i] ||
                     ((RingW + 1)'(ring_age[i]) < ring_issued) ||
                     (!u_cpl.park_q[i] && !u_cpl.cq_done_q[i] && !u_cpl.ok_q[i]))
    `HN_FV_CPL_CHECK(5, inv_ring_unread_a, !rst_ni || !u_cpl.valid_q[i] ||
                     ((RingW + 1)'(ring_age[i]) < ring_read) || !u_cpl.sq_done_q[i])
    `HN_FV_CPL_CHECK(5, inv_ring_outcome_a, !rst_ni || !u_cpl.valid_q[i] ||
                     (!(u_cpl.park_q[i] && u_cpl.cq_done_q[i]) && (u_cpl.cq_done_q[i] || !u_cpl.ok_q[i])))
  end

  // The issue head and its registered look-ups are copies of the ring
  `HN_FV_CPL_CHECK(5, inv_issue_copy_a, !rst_ni || !u_cpl.cq_pending ||
                   ((u_cpl.cq_slot == u_cpl.ring_q[u_cpl.cq_idx]) &&
                    (((u_cpl.cq_match_q ^ u_cpl.cq_match_chk) & u_cpl.valid_q) == '0) &&
                    ((u_cpl.cq_ptr_q + 1'b1 == u_cpl.wr_ptr_q) ||
                     (u_cpl.cq_next_cqid_q == u_cpl.ring_q[u_cpl.cq_idx_nx].cqid))))

  // FIFO pointers follow their levels
  `HN_FV_CPL_CHECK(5, inv_fifo_ptrs_a, !rst_ni ||
                   ((u_cpl.u_cq_track.level_q <= (TrackPtrW + 1)'(TrackDepth)) &&
                    (u_cpl.u_cq_track.wr_ptr_q ==
                     TrackPtrW'(u_cpl.u_cq_track.rd_ptr_q + u_cpl.u_cq_track.level_q)) &&
                    (u_cpl.u_cq_out.level_q <= 2'd2) &&
                    (u_cpl.u_cq_out.wr_ptr_q == 1'(u_cpl.u_cq_out.rd_ptr_q + u_cpl.u_cq_out.level_q))))

  // Every post issued and not answered has a track entry, in ring order, and
  // sits in the modelled pipe (oldest first) or in the post FIFO behind it
  `HN_FV_CPL_CHECK(5, inv_track_count_a, !rst_ni ||
                   ((32'(track_level) == 32'(posting_count)) &&
                    (32'(track_level) == 32'(line_count) + 32'(out_level))))
  for (genvar j = 0; j < TrackDepth; j++) begin : g_track_inv
    `HN_FV_CPL_CHECK(5, inv_track_entry_a, !rst_ni || (32'(track_level) <= j) ||
                     ((track_at[j].epoch == u_cpl.epoch_q) && !track_at[j].retire &&
                      ring_posting[track_at[j].idx] &&
                      ((j + 1 >= TrackDepth) || (32'(track_level) <= j + 1) ||
                       (ring_age[track_at[j].idx] < ring_age[track_at[(j+1)%TrackDepth].idx]))))
  end
  for (genvar k = 0; k < CqPipeLatency; k++) begin : g_line_inv
    `HN_FV_CPL_CHECK(5, inv_line_entry_a, !rst_ni || (32'(line_count) <= k) ||
                     ((line_old[k].kind == 4'(CqOpPost)) &&
                      (line_old[k].tag == u_cpl.ring_q[track_at[k].idx].tag) &&
                      (line_old[k].qid == u_cpl.ring_q[track_at[k].idx].cqid)))
  end
  for (genvar m = 0; m < 2; m++) begin : g_out_inv
    `HN_FV_CPL_CHECK(5, inv_out_entry_a, !rst_ni || (32'(out_level) <= m) || (out_at[m] == out_expect[m]))
  end

  // SQ track entries: at most the oldest is left from before a clear, and the
  // head reads of the current epoch match the ring slots read and not answered
  logic [1:0] sq_line_count;
  hn_fv_pipe_op_t sq_line_old[SqPipeLatency];
  hn_cpl_track_t sq_at[TrackDepth];
  logic [TrackPtrW:0] sq_level;
  logic [TrackDepth-1:0] sq_current_read;
  logic [RingDepth-1:0] ring_reading;
  logic [4:0] sq_read_count;
  logic [4:0] reading_count;

  always_comb begin
    sq_line_count = '0;
    for (int k = 0; k < SqPipeLatency; k++) sq_line_old[k] = '0;
    for (int s = SqPipeLatency - 1; s >= 0; s--) begin
      if (sq_line_q[s].valid) begin
        sq_line_old[sq_line_count] = sq_line_q[s];
        sq_line_count = sq_line_count + 1'b1;
      end
    end

    sq_level = u_cpl.u_sq_track.level_q;
    sq_read_count = '0;
    for (int j = 0; j < TrackDepth; j++) begin
      sq_at[j] = u_cpl.u_sq_track.mem_q[TrackPtrW'(u_cpl.u_sq_track.rd_ptr_q + TrackPtrW'(j))];
      sq_current_read[j] = (32'(sq_level) > j) && (sq_at[j].epoch == u_cpl.epoch_q) && !sq_at[j].retire;
      sq_read_count = sq_read_count + 5'(sq_current_read[j]);
    end
    reading_count = '0;
    for (int i = 0; i < RingDepth; i++) begin
      ring_reading[i] = u_cpl.valid_q[i] && ((RingW + 1)'(ring_age[i]) < ring_read) &&
          !u_cpl.sq_done_q[i];
      reading_count = reading_count + 5'(ring_reading[i]);
    end
  end

  `HN_FV_CPL_CHECK(5, inv_sq_fifo_a, !rst_ni ||
                   ((sq_level <= (TrackPtrW + 1)'(TrackDepth)) &&
                    (u_cpl.u_sq_track.wr_ptr_q == TrackPtrW'(u_cpl.u_sq_track.rd_ptr_q + sq_level)) &&
                    (32'(sq_level) == 32'(sq_line_count) + 32'(u_cpl.sq_op_valid_q)) &&
                    (sq_read_count == reading_count)))
  for (genvar j = 0; j < TrackDepth; j++) begin : g_sq_inv
    `HN_FV_CPL_CHECK(5, inv_sq_entry_a, !rst_ni || (32'(sq_level) <= j) ||
                     (((j == 0) || (sq_at[j].epoch == u_cpl.epoch_q)) &&
                      (!sq_current_read[j] || ring_reading[sq_at[j].idx]) &&
                      ((32'(sq_line_count) <= j) ||
                       (sq_line_old[(j < SqPipeLatency) ? j : 0].kind ==
                        (sq_at[j].retire ? 4'(SqOpRetire) : 4'(SqOpHeadRead)))) &&
                      ((32'(sq_line_count) != j) ||
                       (u_cpl.sq_op_q.kind == (sq_at[j].retire ? SqOpRetire : SqOpHeadRead)))))
    for (genvar n = j + 1; n < TrackDepth; n++) begin : g_pair
      `HN_FV_CPL_CHECK(5, inv_sq_order_a, !rst_ni || !sq_current_read[j] || !sq_current_read[n] ||
                       (ring_age[sq_at[j].idx] < ring_age[sq_at[n].idx]))
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS OF THE TAGS
  // ---------------------------------------------------------------------------
  // A ghost of the wait lists follows the list operations the ring head
  // issues. Each listed tag has its CQ and a position, counted from the pops
  // and appends of that CQ, so the lists in RAM can be compared entry by
  // entry. Group 6 proves these invariants and the post properties that rest
  // on them.
  localparam int unsigned PosW = TagW + 1;
  localparam logic [2:0] WaitIdle = 3'd0;
  localparam logic [2:0] WaitOpList = 3'd1;
  localparam logic [2:0] WaitPopNext = 3'd2;
  localparam logic [2:0] WaitPeekList = 3'd3;
  localparam logic [2:0] WaitPeekSqid = 3'd4;

  logic [NumTags-1:0] listed_q;
  logic [QidW-1:0] list_cq_q[NumTags];
  logic [PosW-1:0] list_pos_q[NumTags];
  logic [PosW-1:0] appends_q[NumQueues];
  logic [PosW-1:0] pops_q[NumQueues];
  logic list_append;
  logic list_pop;

  assign list_append = u_cpl.list_valid && u_cpl.list_ready && (u_cpl.list_kind == ListAppend);
  assign list_pop = u_cpl.list_valid && u_cpl.list_ready && (u_cpl.list_kind == ListPop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      for (int t = 0; t < NumTags; t++) begin
        list_cq_q[t] <= '0;
        list_pos_q[t] <= '0;
      end
      for (int q = 0; q < NumQueues; q++) begin
        appends_q[q] <= '0;
        pops_q[q] <= '0;
      end
    end else if (clear_i) begin
      listed_q <= '0;
      for (int q = 0; q < NumQueues; q++) pops_q[q] <= appends_q[q];
    end else begin
      if (list_append) begin
        listed_q[u_cpl.hd_slot.tag] <= 1'b1;
        list_cq_q[u_cpl.hd_slot.tag] <= u_cpl.hd_slot.cqid;
        list_pos_q[u_cpl.hd_slot.tag] <= appends_q[u_cpl.hd_slot.cqid];
        appends_q[u_cpl.hd_slot.cqid] <= appends_q[u_cpl.hd_slot.cqid] + 1'b1;
      end
      if (list_pop) begin
        listed_q[u_cpl.hd_slot.tag] <= 1'b0;
        pops_q[u_cpl.hd_slot.cqid] <= pops_q[u_cpl.hd_slot.cqid] + 1'b1;
      end
    end
  end

  always_comb begin
    page_wait = 1'b0;
    for (int t = 0; t < NumTags; t++) begin
      if (((state_q[t] == TagTaken) && refused_q[t] && (req_q[t].cqid != '0)) ||
          (listed_q[t] && (list_cq_q[t] != '0))) begin
        page_wait = Enterprise;
      end
    end
  end

  // Cycles an I/O completion refused or listed waits for its grant while the
  // environment is prompt and its page is held
  logic [WakeW-1:0] wake_q[NumTags];
  logic [NumTags-1:0] parked;

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      parked[t] = (state_q[t] == TagTaken) && (refused_q[t] || listed_q[t]) && (req_q[t].cqid != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTags; t++) wake_q[t] <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (clear_i || !parked[t]) wake_q[t] <= '0;
        else if (ready_all && page_known[req_q[t].cqid] && (wake_q[t] != '1)) wake_q[t] <= wake_q[t] + 1'b1;
      end
    end
  end

  for (genvar t = 0; t < NumTags; t++) begin : g_wake
    `HN_FV_CPL_CHECK(4, wake_wait_a, !rst_ni || error_q || (32'(wake_q[t]) < WakeBound))
  end

  logic [2:0] wait_state;
  logic [PosW-1:0] list_len[NumQueues];
  logic [PosW-1:0] list_members[NumQueues];
  logic [TagW-1:0] list_mem_head[NumQueues];
  logic [TagW-1:0] list_mem_tail[NumQueues];
  logic [TagW-1:0] next_mem[NumTags];
  logic [QidW-1:0] sqid_mem[NumTags];
  logic [NumTags-1:0] is_head;  // listed at the pop position of its CQ
  logic [NumTags-1:0] is_tail;  // listed at the last append position of its CQ
  logic [NumTags-1:0] in_ring;
  logic [NumTags-1:0] in_ring_repost;
  logic [NumTags-1:0] in_line;
  logic [4:0] repost_count;
  logic list_op_pending;  // an append or pop between accept and its RAM writes
  logic op_pop;

  always_comb begin
    wait_state = 3'(u_cpl.u_wait.state_q);
    op_pop = (u_cpl.u_wait.kind_q == ListPop);
    list_op_pending = (wait_state == WaitOpList) || (wait_state == WaitPopNext);
    for (int q = 0; q < NumQueues; q++) begin
      list_len[q] = appends_q[q] - pops_q[q];
      list_members[q] = '0;
      list_mem_head[q] = u_cpl.u_wait.u_list_ram.g_flops.g_memory.mem_q[q][2*TagW-1:TagW];
      list_mem_tail[q] = u_cpl.u_wait.u_list_ram.g_flops.g_memory.mem_q[q][TagW-1:0];
    end
    for (int t = 0; t < NumTags; t++) begin
      next_mem[t] = u_cpl.u_wait.u_next_ram.g_flops.g_memory.mem_q[t];
      sqid_mem[t] = u_cpl.u_wait.u_sqid_ram.g_flops.g_memory.mem_q[t];
      is_head[t] = listed_q[t] && (list_pos_q[t] == pops_q[list_cq_q[t]]);
      is_tail[t] = listed_q[t] && (list_pos_q[t] == appends_q[list_cq_q[t]] - 1'b1);
      for (int q = 0; q < NumQueues; q++) begin
        if (listed_q[t] && (list_cq_q[t] == QidW'(q))) list_members[q] = list_members[q] + 1'b1;
      end
    end
    in_ring = '0;
    in_ring_repost = '0;
    repost_count = '0;
    for (int i = 0; i < RingDepth; i++) begin
      if (u_cpl.valid_q[i]) begin
        in_ring[u_cpl.ring_q[i].tag] = 1'b1;
        if (u_cpl.ring_q[i].repost) begin
          in_ring_repost[u_cpl.ring_q[i].tag] = 1'b1;
          repost_count = repost_count + 1'b1;
        end
      end
    end
    in_line = '0;
    for (int s = 0; s < CqPipeLatency; s++) begin
      if (cq_line_q[s].valid) in_line[cq_line_q[s].tag] = 1'b1;
    end
  end

  // Lists: lengths, members and positions
  for (genvar q = 0; q < NumQueues; q++) begin : g_list_inv
    `HN_FV_CPL_CHECK(6, inv_list_len_a, !rst_ni ||
                     ((list_members[q] == list_len[q]) && (list_len[q] <= PosW'(NumTags)) &&
                      (u_cpl.u_wait.waiting_q[q] == ((list_len[q] != '0) ||
                       (list_op_pending && op_pop && (u_cpl.u_wait.qid_q == QidW'(q)))))))
    // the RAM word of a list, except while an operation on it is pending
    `HN_FV_CPL_CHECK(6, inv_list_word_a, !rst_ni || (list_len[q] == '0) ||
                     (list_op_pending && (u_cpl.u_wait.qid_q == QidW'(q))) ||
                     (listed_q[list_mem_head[q]] && (list_cq_q[list_mem_head[q]] == QidW'(q)) &&
                      is_head[list_mem_head[q]] &&
                      listed_q[list_mem_tail[q]] && (list_cq_q[list_mem_tail[q]] == QidW'(q)) &&
                      is_tail[list_mem_tail[q]]))
  end
  for (genvar t = 0; t < NumTags; t++) begin : g_tag_inv
    `HN_FV_CPL_CHECK(6, inv_listed_a, !rst_ni || !listed_q[t] ||
                     ((32'(list_cq_q[t]) < NumQueues) &&
                      (PosW'(list_pos_q[t] - pops_q[list_cq_q[t]]) < list_len[list_cq_q[t]]) &&
                      ((state_q[t] == TagTaken) || (in_ring_repost[t] && (state_q[t] == TagPosted))) && (req_q[t].cqid == list_cq_q[t]) &&
                      (sqid_mem[t] == req_q[t].sqid) &&
                      (in_ring[t] == in_ring_repost[t]) && (!in_ring_repost[t] || is_head[t])))
    for (genvar u = 0; u < NumTags; u++) begin : g_pair
      if (u != t) begin : g_other
        `HN_FV_CPL_CHECK(6, inv_list_pos_a, !rst_ni || !listed_q[t] || !listed_q[u] ||
                         (list_cq_q[t] != list_cq_q[u]) || (list_pos_q[t] != list_pos_q[u]))
        // the link of each member but the tail, except the old tail of a
        // pending append
        `HN_FV_CPL_CHECK(6, inv_list_next_a, !rst_ni || !listed_q[t] || !listed_q[u] ||
                         (list_cq_q[t] != list_cq_q[u]) || (list_pos_q[u] != list_pos_q[t] + 1'b1) ||
                         ((wait_state == WaitOpList) && !op_pop && (u_cpl.u_wait.tag_q == TagW'(u))) ||
                         (next_mem[t] == TagW'(u)))
      end
    end
    // ring entries: one per tag, the ghost shadow state by outcome
    `HN_FV_CPL_CHECK(6, inv_ring_tag_a, !rst_ni || !in_ring[t] || in_ring_repost[t] || !listed_q[t])
  end
  `HN_FV_CPL_CHECK(6, inv_repost_a, !rst_ni ||
                   ((repost_count <= 5'd1) &&
                    ((repost_count == '0) || (u_cpl.u_wait.drain_busy_q && !u_cpl.u_wait.drain_valid_q &&
                                               (wait_state != WaitPeekList) &&
                                               (wait_state != WaitPeekSqid) &&
                                               !(list_op_pending && op_pop)))))
  for (genvar i = 0; i < RingDepth; i++) begin : g_ring_tag_inv
    for (genvar n = i + 1; n < RingDepth; n++) begin : g_pair
      `HN_FV_CPL_CHECK(6, inv_ring_unique_a, !rst_ni || !u_cpl.valid_q[i] || !u_cpl.valid_q[n] ||
                       (u_cpl.ring_q[i].tag != u_cpl.ring_q[n].tag))
    end
    `HN_FV_CPL_CHECK(6, inv_ring_shadow_a, !rst_ni || !u_cpl.valid_q[i] ||
                     ((req_q[u_cpl.ring_q[i].tag].cqid == u_cpl.ring_q[i].cqid) &&
                      (req_q[u_cpl.ring_q[i].tag].sqid == u_cpl.ring_q[i].sqid) &&
                      (!u_cpl.ring_q[i].repost ||
                       (listed_q[u_cpl.ring_q[i].tag] && (u_cpl.ring_q[i].cqid == u_cpl.u_wait.drain_qid_q))) &&
                      (state_q[u_cpl.ring_q[i].tag] ==
                       ((u_cpl.cq_done_q[i] && u_cpl.ok_q[i]) ? TagPosted : TagTaken)) &&
                      (!u_cpl.cq_done_q[i] || u_cpl.ok_q[i] || refused_q[u_cpl.ring_q[i].tag]) &&
                      (ring_posting[i] || !in_line[u_cpl.ring_q[i].tag])))
  end
  // tags in the pipe are posts of the ring, and no other tag is marked
  `HN_FV_CPL_CHECK(6, inv_in_pipe_a, !rst_ni || (in_pipe_q == in_line))
  for (genvar k = 0; k < CqPipeLatency; k++) begin : g_line_tag_inv
    for (genvar n = k + 1; n < CqPipeLatency; n++) begin : g_pair
      `HN_FV_CPL_CHECK(6, inv_line_unique_a, !rst_ni || !cq_line_q[k].valid || !cq_line_q[n].valid ||
                       (cq_line_q[k].tag != cq_line_q[n].tag))
    end
  end

  // Before posting first starts after a reset nothing is issued or listed
  `HN_FV_CPL_CHECK(6, inv_before_run_a, !rst_ni || post_en_q || down_q ||
                   ((listed_q == '0) && (ring_issued == '0) && !u_cpl.u_wait.drain_busy_q &&
                    !u_cpl.u_wait.drain_valid_q && (wait_state == WaitIdle)))

  // Bitmaps past the last CQ and the drain candidate's copies of its bits
  `HN_FV_CPL_CHECK(6, inv_wait_maps_a, !rst_ni ||
                   (((u_cpl.u_wait.waiting_q >> NumQueues) == '0) &&
                    ((u_cpl.u_wait.blocked_q >> NumQueues) == '0) &&
                    (!u_cpl.u_wait.cand_valid_q ||
                     ((32'(u_cpl.u_wait.cand_qid_q) < NumQueues) &&
                      (u_cpl.u_wait.cand_waiting_q == u_cpl.u_wait.waiting_q[u_cpl.u_wait.cand_qid_q]) &&
                      (u_cpl.u_wait.cand_blocked_q == u_cpl.u_wait.blocked_q[u_cpl.u_wait.cand_qid_q])))))

  // Wait engine registers while an operation or a peek is under way
  `HN_FV_CPL_CHECK(6, inv_wait_state_a, !rst_ni ||
                   ((wait_state <= WaitPeekSqid) &&
                    ((wait_state != WaitOpList) ||
                     ((u_cpl.u_wait.kind_q != ListRelease) &&
                      ((!op_pop && !u_cpl.u_wait.was_waiting_q) ||
                       (u_cpl.u_wait.list_rdata ==
                        {list_mem_head[u_cpl.u_wait.qid_q], list_mem_tail[u_cpl.u_wait.qid_q]})) &&
                      (op_pop ? (u_cpl.u_wait.drain_busy_q && !listed_q[u_cpl.u_wait.tag_q] &&
                                 (list_mem_head[u_cpl.u_wait.qid_q] == u_cpl.u_wait.tag_q) &&
                                 (PosW'(pops_q[u_cpl.u_wait.qid_q] + list_len[u_cpl.u_wait.qid_q]) ==
                                  appends_q[u_cpl.u_wait.qid_q]) &&
                                 ((list_len[u_cpl.u_wait.qid_q] == '0) ||
                                  (listed_q[list_mem_tail[u_cpl.u_wait.qid_q]] &&
                                   is_tail[list_mem_tail[u_cpl.u_wait.qid_q]] &&
                                   (list_cq_q[list_mem_tail[u_cpl.u_wait.qid_q]] == u_cpl.u_wait.qid_q) &&
                                   (next_mem[u_cpl.u_wait.tag_q] != u_cpl.u_wait.tag_q) &&
                                   listed_q[next_mem[u_cpl.u_wait.tag_q]] &&
                                   is_head[next_mem[u_cpl.u_wait.tag_q]] &&
                                   (list_cq_q[next_mem[u_cpl.u_wait.tag_q]] == u_cpl.u_wait.qid_q))) &&
                                 ((list_len[u_cpl.u_wait.qid_q] != '0) ||
                                  (list_mem_tail[u_cpl.u_wait.qid_q] == u_cpl.u_wait.tag_q))) :
                       (listed_q[u_cpl.u_wait.tag_q] && is_tail[u_cpl.u_wait.tag_q] &&
                        (list_cq_q[u_cpl.u_wait.tag_q] == u_cpl.u_wait.qid_q) &&
                        (u_cpl.u_wait.was_waiting_q == (list_len[u_cpl.u_wait.qid_q] != PosW'(1))) &&
                        ((list_len[u_cpl.u_wait.qid_q] == PosW'(1)) ||
                         (is_head[list_mem_head[u_cpl.u_wait.qid_q]] &&
                          listed_q[list_mem_head[u_cpl.u_wait.qid_q]] &&
                          (list_cq_q[list_mem_head[u_cpl.u_wait.qid_q]] == u_cpl.u_wait.qid_q) &&
                          listed_q[list_mem_tail[u_cpl.u_wait.qid_q]] &&
                          (list_cq_q[list_mem_tail[u_cpl.u_wait.qid_q]] == u_cpl.u_wait.qid_q) &&
                          (PosW'(list_pos_q[list_mem_tail[u_cpl.u_wait.qid_q]] + 2'd2) ==
                           appends_q[u_cpl.u_wait.qid_q])))))))))
  `HN_FV_CPL_CHECK(6, inv_wait_pop_a, !rst_ni || (wait_state != WaitPopNext) ||
                   (u_cpl.u_wait.drain_busy_q && !listed_q[u_cpl.u_wait.tag_q] &&
                    (u_cpl.u_wait.head_q == u_cpl.u_wait.tag_q) &&
                    (list_mem_head[u_cpl.u_wait.qid_q] == u_cpl.u_wait.tag_q) &&
                    ((u_cpl.u_wait.head_q == u_cpl.u_wait.tail_q) == (list_len[u_cpl.u_wait.qid_q] == '0)) &&
                    ((list_len[u_cpl.u_wait.qid_q] == '0) ||
                     ((list_mem_tail[u_cpl.u_wait.qid_q] == u_cpl.u_wait.tail_q) &&
                      listed_q[u_cpl.u_wait.tail_q] && is_tail[u_cpl.u_wait.tail_q] &&
                      (list_cq_q[u_cpl.u_wait.tail_q] == u_cpl.u_wait.qid_q) &&
                      listed_q[u_cpl.u_wait.next_rdata] && is_head[u_cpl.u_wait.next_rdata] &&
                      (list_cq_q[u_cpl.u_wait.next_rdata] == u_cpl.u_wait.qid_q)))))
  `HN_FV_CPL_CHECK(6, inv_wait_peek_a, !rst_ni ||
                   (((wait_state != WaitPeekList) && (wait_state != WaitPeekSqid)) ||
                    (u_cpl.u_wait.drain_busy_q && !u_cpl.u_wait.drain_valid_q && (list_len[u_cpl.u_wait.qid_q] != '0))) &&
                   ((wait_state != WaitPeekList) ||
                    (u_cpl.u_wait.list_rdata ==
                        {list_mem_head[u_cpl.u_wait.qid_q], list_mem_tail[u_cpl.u_wait.qid_q]})) &&
                   ((wait_state != WaitPeekSqid) ||
                    (is_head[u_cpl.u_wait.head_q] && (list_cq_q[u_cpl.u_wait.head_q] == u_cpl.u_wait.qid_q) &&
                     (u_cpl.u_wait.sqid_rdata == req_q[u_cpl.u_wait.head_q].sqid))))
  `HN_FV_CPL_CHECK(6, inv_drain_a, !rst_ni || !u_cpl.u_wait.drain_valid_q ||
                   (u_cpl.u_wait.drain_busy_q && (repost_count == '0) && is_head[u_cpl.u_wait.drain_tag_q] &&
                    (list_cq_q[u_cpl.u_wait.drain_tag_q] == u_cpl.u_wait.drain_qid_q) &&
                    (u_cpl.u_wait.drain_sqid_q == req_q[u_cpl.u_wait.drain_tag_q].sqid) &&
                    (wait_state != WaitPeekList) && (wait_state != WaitPeekSqid) &&
                    !(list_op_pending && op_pop)))
  // a drain under way has its head reposted, on offer or being read, unless
  // a controller reset or the engine's own error response dropped the repost
  `HN_FV_CPL_CHECK(6, inv_drain_busy_a, !rst_ni || !u_cpl.u_wait.drain_busy_q ||
                   (wait_state == WaitPeekList) || (wait_state == WaitPeekSqid) ||
                   u_cpl.u_wait.drain_valid_q || (repost_count == 5'd1) || (list_op_pending && op_pop) || down_q ||
                   fatal)

  // Entry writes and the work after their responses
  localparam int unsigned ActDepth = 8;
  localparam int unsigned ActPtrW = $clog2(ActDepth);

  hn_cpl_act_t act_at[ActDepth];
  logic [ActPtrW:0] act_level;
  logic [ActDepth-1:0] act_live;  // entry present
  logic [NumTags-1:0] aw_owner;  // tag of the AW on offer
  logic [NumTags-1:0] act_owner;  // tag of an entry still owed its free
  logic [NumTags-1:0][5:0] wr_owners;  // write IDs with an AW taken, per tag
  logic [WrIdW-1:0] aw_id;
  logic [ActDepth-1:0] act_class;  // vector and IEN of some CQ

  hn_cpl_post_t post_at[RingDepth];  // copies, field selects of a memory are not taken
  hn_cpl_write_t wr_info[CplIds];

  always_comb begin
    for (int i = 0; i < RingDepth; i++) post_at[i] = u_cpl.post_q[i];
    for (int i = 0; i < CplIds; i++) wr_info[i] = u_cpl.wr_info_q[i];
    act_level = u_cpl.u_act_fifo.level_q;
    aw_id = aw.id[WrIdW-1:0];
    aw_owner = '0;
    if (aw_valid) aw_owner[aw_tag] = 1'b1;
    act_owner = '0;
    for (int j = 0; j < ActDepth; j++) begin
      act_at[j] = u_cpl.u_act_fifo.mem_q[ActPtrW'(u_cpl.u_act_fifo.rd_ptr_q + ActPtrW'(j))];
      act_live[j] = (32'(act_level) > j);
      act_class[j] = 1'b0;
      for (int q = 0; q < NumQueues; q++) begin
        if ((act_at[j].info.vector == cq_vector_i[q]) && (act_at[j].info.ien == cq_ien_i[q])) begin
          act_class[j] = 1'b1;
        end
      end
      if (act_live[j] && !((j == 0) && u_cpl.free_done_q)) act_owner[act_at[j].info.tag] = 1'b1;
    end
    for (int t = 0; t < NumTags; t++) begin
      wr_owners[t] = '0;
      for (int i = 0; i < CplIds; i++) begin
        if (wr_aw_q[i] && (wr_tag_q[i] == TagW'(t))) wr_owners[t] = wr_owners[t] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < RingDepth; i++) begin : g_ring_post_inv
    `HN_FV_CPL_CHECK(7, inv_ring_post_a, !rst_ni || !u_cpl.valid_q[i] || !u_cpl.cq_done_q[i] ||
                     !u_cpl.ok_q[i] ||
                     ((post_at[i].addr == entry_addr(u_cpl.ring_q[i].cqid,
                                                          slot_q[u_cpl.ring_q[i].tag],
                                                          cq_wide_i[u_cpl.ring_q[i].cqid],
                                                          u_cpl.ring_q[i].tag)) &&
                      (post_at[i].phase == slot_phase_q[u_cpl.ring_q[i].tag]) &&
                      (post_at[i].wide == cq_wide_i[u_cpl.ring_q[i].cqid]) &&
                      !post_at[i].cmb &&
                      (post_at[i].vector == cq_vector_i[u_cpl.ring_q[i].cqid]) &&
                      (post_at[i].ien == cq_ien_i[u_cpl.ring_q[i].cqid])))
  end
  `HN_FV_CPL_CHECK(7, inv_aw_a, !rst_ni || !aw_valid ||
                   ((state_q[aw_tag] == TagPosted) && aw_match && !in_ring[aw_tag] &&
                    (aw.len == '0) && !aw.cmb && (aw.id[MAxiIdW-1:WrIdW] == IdCplBase[MAxiIdW-1:WrIdW]) &&
                    u_cpl.wr_busy_q[aw_id] && !wr_aw_q[aw_id] && !u_cpl.wr_stale_q[aw_id] &&
                    (wr_info[aw_id].tag == aw_tag) &&
                    (wr_info[aw_id].sqid == req_q[aw_tag].sqid) &&
                    (wr_info[aw_id].vector == cq_vector_i[req_q[aw_tag].cqid]) &&
                    (wr_info[aw_id].ien == cq_ien_i[req_q[aw_tag].cqid]) &&
                    (w_valid ? !wr_w_q[aw_id] : wr_w_q[aw_id])))
  `HN_FV_CPL_CHECK(7, inv_w_a, !rst_ni || !w_valid || aw_valid ||
                   (wr_aw_q[last_aw_id_q] && !wr_w_q[last_aw_id_q] &&
                    (wr_tag_q[last_aw_id_q] == last_aw_tag_q)))
  for (genvar t = 0; t < NumTags; t++) begin : g_tag_post_inv
    `HN_FV_CPL_CHECK(7, inv_tag_where_a, !rst_ni ||
                     (((state_q[t] != TagPosted) || (in_ring[t] != aw_owner[t])) &&
                      ((state_q[t] == TagWritten) == (wr_owners[t] != '0)) && (wr_owners[t] <= 6'd1) &&
                      ((state_q[t] == TagDone) == act_owner[t])))
  end
  for (genvar i = 0; i < CplIds; i++) begin : g_wr_inv
    `HN_FV_CPL_CHECK(7, inv_wr_a, !rst_ni ||
                     ((u_cpl.wr_busy_q[i] == (wr_aw_q[i] || (aw_valid && (aw_id == WrIdW'(i))))) &&
                      (u_cpl.wr_busy_q[i] || !wr_w_q[i]) &&
                      (!wr_aw_q[i] ||
                       ((state_q[wr_tag_q[i]] == TagWritten) && !u_cpl.wr_stale_q[i] &&
                        (wr_info[i].tag == wr_tag_q[i]) &&
                        (wr_info[i].sqid == req_q[wr_tag_q[i]].sqid) &&
                        (wr_info[i].vector == cq_vector_i[req_q[wr_tag_q[i]].cqid]) &&
                        (wr_info[i].ien == cq_ien_i[req_q[wr_tag_q[i]].cqid])))))
  end
  `HN_FV_CPL_CHECK(7, inv_act_fifo_a, !rst_ni ||
                   ((act_level <= (ActPtrW + 1)'(ActDepth)) &&
                    (32'(u_cpl.wr_open_q) == $countones(u_cpl.wr_busy_q)) &&
                    ((32'(u_cpl.wr_open_q) + 32'(act_level)) <= ActDepth) &&
                    (u_cpl.u_act_fifo.wr_ptr_q == ActPtrW'(u_cpl.u_act_fifo.rd_ptr_q + act_level)) &&
                    (!u_cpl.free_offer_q || (act_live[0] && !u_cpl.free_done_q)) &&
                    (act_live[0] || (!u_cpl.free_done_q && !u_cpl.retire_done_q)) &&
                    (error_q == u_cpl.fatal_q) && ((u_cpl.wr_stale_q & u_cpl.wr_busy_q) == '0)))
  for (genvar j = 0; j < ActDepth; j++) begin : g_act_inv
    `HN_FV_CPL_CHECK(7, inv_act_entry_a, !rst_ni || !act_live[j] ||
                     ((act_at[j].epoch == u_cpl.epoch_q) && !act_at[j].stale && act_class[j] &&
                      (((j == 0) && u_cpl.free_done_q) ||
                       ((state_q[act_at[j].info.tag] == TagDone) &&
                        (act_at[j].info.sqid == req_q[act_at[j].info.tag].sqid) &&
                        (act_at[j].info.vector == cq_vector_i[req_q[act_at[j].info.tag].cqid]) &&
                        (act_at[j].info.ien == cq_ien_i[req_q[act_at[j].info.tag].cqid])))))
    for (genvar n = j + 1; n < ActDepth; n++) begin : g_pair
      `HN_FV_CPL_CHECK(7, inv_act_unique_a, !rst_ni || !act_live[n] ||
                       (act_at[j].info.tag != act_at[n].info.tag) || ((j == 0) && u_cpl.free_done_q))
    end
  end

  // Entry fields of the watched tag, in the payload RAM and its read word
  logic [$bits(hn_cpl_payload_t)-1:0] watch_payload;
  logic [$bits(hn_cpl_payload_t)-1:0] head_payload;

  assign watch_payload = u_cpl.u_payload_ram.g_flops.g_memory.mem_q[watch_tag_i];
  assign head_payload = u_cpl.u_payload_ram.g_flops.g_memory.mem_q[u_cpl.hd_slot.tag];

  `HN_FV_CPL_CHECK(7, inv_watch_a, !rst_ni ||
                   ((watch_req_q.cqid == req_q[watch_tag_i].cqid) &&
                    (watch_req_q.sqid == req_q[watch_tag_i].sqid) &&
                    (((state_q[watch_tag_i] != TagTaken) && (state_q[watch_tag_i] != TagPosted)) ||
                     (watch_payload[$bits(hn_cpl_payload_t)-1:1] ==
                      {watch_req_q.cid, watch_req_q.status, watch_req_q.dw0, watch_req_q.dw1}))))
  `HN_FV_CPL_CHECK(7, inv_payload_read_a, !rst_ni || !u_cpl.payload_ok_q ||
                   (u_cpl.hd_valid && (u_cpl.payload == head_payload)))

  // Credits of the harness against the entries still owed a retire or a
  // message. At most one message is owed, the registered offer, and the bound
  // on each message credit keeps the sums from wrapping.
  logic [4:0] retire_owed[NumQueues];
  logic [4:0] irq_owed[NumQueues];
  logic [4:0] irq_credits[NumQueues];

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      retire_owed[q] = 5'(u_cpl.sq_op_valid_q && (u_cpl.sq_op_q.kind == SqOpRetire) &&
                          (u_cpl.sq_op_q.qid == QidW'(q)));
      irq_owed[q] = '0;
      irq_credits[q] = '0;
      for (int j = 0; j < ActDepth; j++) begin
        if (act_live[j] && (act_at[j].info.sqid == QidW'(q)) && !((j == 0) && u_cpl.retire_done_q)) begin
          retire_owed[q] = retire_owed[q] + 1'b1;
        end
      end
      if (u_cpl.irq_valid_q && (u_cpl.irq_q.vector == cq_vector_i[q]) && (u_cpl.irq_q.ien == cq_ien_i[q])) begin
        irq_owed[q] = 5'd1;
      end
      for (int r = 0; r < NumQueues; r++) begin
        if ((cq_vector_i[r] == cq_vector_i[q]) && (cq_ien_i[r] == cq_ien_i[q])) begin
          irq_credits[q] = irq_credits[q] + 5'(irq_credit_q[r]);
        end
      end
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_credit_inv
    `HN_FV_CPL_CHECK(7, inv_credit_a, !rst_ni ||
                     ((5'(retire_credit_q[q]) == retire_owed[q]) && (irq_credits[q] == irq_owed[q]) &&
                      (irq_credit_q[q] <= CreditW'(1))))
  end

  // CQ model in range
  for (genvar q = 0; q < NumQueues; q++) begin : g_model_inv
    `HN_FV_CPL_CHECK(6, inv_cq_model_a, !rst_ni || ((QCntW'(head_q[q]) < cq_size[q]) &&
                                                  (QCntW'(tail_q[q]) < cq_size[q])))
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS OF THE POST ORDER
  // ---------------------------------------------------------------------------
  // The completions of a CQ that are taken and not yet granted stand in one
  // order: its wait list by position, then its plain ring entries by age. A
  // post that is not a repost goes out only while its CQ has no list and every
  // older ring entry of its CQ is granted, and a repost is the head of its list.
  logic [RingW-1:0] tag_age[NumTags];  // age of the tag's ring slot
  logic [PosW-1:0] list_rank[NumTags];  // position in its list, from the head

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      tag_age[t] = '0;
      list_rank[t] = list_pos_q[t] - pops_q[list_cq_q[t]];
    end
    for (int i = 0; i < RingDepth; i++) begin
      if (u_cpl.valid_q[i]) tag_age[u_cpl.ring_q[i].tag] = tag_age[u_cpl.ring_q[i].tag] | ring_age[i];
    end
  end

  for (genvar t = 0; t < NumTags; t++) begin : g_order_inv
    `HN_FV_CPL_CHECK(8, inv_taken_home_a, !rst_ni || (state_q[t] != TagTaken) || listed_q[t] || in_ring[t])
    `HN_FV_CPL_CHECK(8, inv_older_self_a, !rst_ni || !older_q[t][t])
    for (genvar u = 0; u < NumTags; u++) begin : g_pair
      if (u != t) begin : g_other
        `HN_FV_CPL_CHECK(8, inv_older_a, !rst_ni || !older_q[t][u] ||
                         ((req_q[t].cqid == req_q[u].cqid) &&
                          ((state_q[t] != TagTaken) || (state_q[u] != TagTaken) ||
                           (listed_q[u] ? (!listed_q[t] || (list_rank[u] < list_rank[t])) :
                                          (!listed_q[t] && (tag_age[u] < tag_age[t]))))))
      end
    end
  end

  // the registered wait-list answer for the post issue head
  `HN_FV_CPL_CHECK(9, inv_query_a, !rst_ni || !u_cpl.cq_pending ||
                   (u_cpl.cq_waiting == u_cpl.u_wait.waiting_q[u_cpl.cq_slot.cqid]))
  for (genvar i = 0; i < RingDepth; i++) begin : g_post_alone_inv
    `HN_FV_CPL_CHECK(9, inv_in_pipe_slot_a, !rst_ni || (u_cpl.in_pipe_q[i] == ring_posting[i]))
    `HN_FV_CPL_CHECK(9, inv_post_alone_a, !rst_ni || !ring_posting[i] || u_cpl.ring_q[i].repost ||
                     !u_cpl.u_wait.waiting_q[u_cpl.ring_q[i].cqid])
    for (genvar j = 0; j < RingDepth; j++) begin : g_pair
      if (j != i) begin : g_other
        `HN_FV_CPL_CHECK(9, inv_post_first_a, !rst_ni || !ring_posting[i] || u_cpl.ring_q[i].repost ||
                         !u_cpl.valid_q[j] || (u_cpl.ring_q[j].cqid != u_cpl.ring_q[i].cqid) ||
                         (ring_age[j] > ring_age[i]) || (u_cpl.cq_done_q[j] && u_cpl.ok_q[j]))
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS OF THE SQ HEAD
  // ---------------------------------------------------------------------------
  // Every SQ head the engine holds for the watched tag was read after its
  // request was taken, so it lies within the moves of the SQ head since then.
  logic [QIdxW-1:0] sqhd_at[RingDepth];  // copy, as for post_at

  always_comb begin
    for (int i = 0; i < RingDepth; i++) sqhd_at[i] = u_cpl.sqhd_q[i];
  end

  `HN_FV_CPL_CHECK(10, inv_sq_moved_a, !rst_ni || (watch_moved_q == '1) ||
                   (sq_head_q[watch_req_q.sqid] == QIdxW'(watch_floor_q + watch_moved_q)))
  for (genvar i = 0; i < RingDepth; i++) begin : g_sqhd_inv
    `HN_FV_CPL_CHECK(10, inv_sqhd_ring_a, !rst_ni || !u_cpl.valid_q[i] || (u_cpl.ring_q[i].tag != watch_tag_i) ||
                     !u_cpl.sq_done_q[i] || (QIdxW'(sqhd_at[i] - watch_floor_q) <= watch_moved_q))
  end
  // a head read in flight names the SQ of its ring slot
  for (genvar j = 0; j < TrackDepth; j++) begin : g_sq_qid_inv
    `HN_FV_CPL_CHECK(10, inv_sq_qid_a, !rst_ni || !sq_current_read[j] ||
                     ((32'(sq_line_count) > j) ?
                      (sq_line_old[(j < SqPipeLatency) ? j : 0].qid == u_cpl.ring_q[sq_at[j].idx].sqid) :
                      ((32'(sq_line_count) != j) || (u_cpl.sq_op_q.qid == u_cpl.ring_q[sq_at[j].idx].sqid))))
  end

  // ---------------------------------------------------------------------------
  // PAGE PARK COUNT
  // ---------------------------------------------------------------------------
  // An I/O completion waits in its CQ's list only for the page of the tail,
  // so the page-parked count is the number of counted completions listed on
  // I/O CQs. Append and pop read the counted bit from the ring slot and from
  // the payload RAM, which these invariants tie to the request.
  logic [TagW:0] page_listed;
  logic [NumTags-1:0] payload_counted;
  logic [NumQueues-1:0] lost_wake;  // list held blocked while the model holds the page

  always_comb begin
    page_listed = '0;
    for (int t = 0; t < NumTags; t++) begin
      payload_counted[t] = u_cpl.u_payload_ram.g_flops.g_memory.mem_q[t][0];
      if (listed_q[t] && req_q[t].counted && (list_cq_q[t] != '0)) page_listed = page_listed + 1'b1;
    end
    for (int q = 0; q < NumQueues; q++) begin
      lost_wake[q] = (q != 0) && u_cpl.u_wait.blocked_q[q] && page_known[q];
    end
  end

  if (Enterprise) begin : g_page
    `HN_FV_CPL_CHECK(11, page_count_a, !rst_ni || (page_parked == page_listed))
    // An I/O CQ's list is blocked only by a refusal, and only a page answer
    // that fills the page ends that, so no wake-up is lost
    `HN_FV_CPL_CHECK(11, page_wake_kept_a, !rst_ni || (lost_wake == '0))
    `HN_FV_CPL_CHECK(11, inv_start_quiet_a, !rst_ni || !start_q ||
                     ((u_cpl.u_wait.blocked_q == '0) && (line_count == '0)))
    for (genvar t = 0; t < NumTags; t++) begin : g_tag
      `HN_FV_CPL_CHECK(11, inv_payload_counted_a, !rst_ni ||
                       ((state_q[t] != TagTaken) && (state_q[t] != TagPosted)) ||
                       (payload_counted[t] == req_q[t].counted))
    end
    for (genvar i = 0; i < RingDepth; i++) begin : g_slot
      `HN_FV_CPL_CHECK(11, inv_ring_counted_a, !rst_ni || !u_cpl.valid_q[i] || u_cpl.ring_q[i].repost ||
                       (u_cpl.counted_q[i] == req_q[u_cpl.ring_q[i].tag].counted))
    end
  end

  // ---------------------------------------------------------------------------
  // REACHABILITY
  // ---------------------------------------------------------------------------
  `HN_FV_COVER(park_c, rst_ni && at_post.valid && !post_ok)
  `HN_FV_COVER(entry_c, rst_ni && aw_take && w_take)
  `HN_FV_COVER(wrap_c, rst_ni && grant && (tail_next == '0) && !phase_q[post_q])

`ifdef HN_FV_DEEP
  // second wrap of a 2-entry CQ since the last reset
  logic [NumQueues-1:0] wrapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wrapped_q <= '0;
    else if (clear_i) wrapped_q <= '0;
    else if (grant && (tail_next == '0)) wrapped_q[post_q] <= 1'b1;
  end

  `HN_FV_COVER(wrap_twice_c, rst_ni && grant && (tail_next == '0) && wrapped_q[post_q] &&
                             (cq_size[post_q] == QCntW'(2)))
  // a refused completion granted from its wait list
  `HN_FV_COVER(wake_c, rst_ni && grant && refused_q[grant_tag])
`endif

`ifdef HN_FV_PAGE_DEEP
  // The page cover task takes I/O completions on CQ 1 only, with posting on
  // from the second cycle, no controller reset, no error response and no
  // response to another client
  `HN_FV_ASSUME(page_run_m, first_q || (post_en_i && !data_abort_i && !clear_i))
  `HN_FV_ASSUME(page_quiet_m, !other_valid_i && (db_qid_i == QidW'(1)) && (!page_valid_i || (page_qid_i == QidW'(1))) &&
                              (!b_valid_i || (b_i.resp == AxiOkay)))
  `HN_FV_ASSUME(page_tags_m, !req_valid_i || (req.cqid == QidW'(1)))

  `HN_FV_COVER(page_park_c, rst_ni && u_cpl.page_park)
  `HN_FV_COVER(page_wake_c, rst_ni && grant && refused_q[grant_tag] && (post_q != '0))
`endif

  logic unused_bits;
  assign unused_bits = ^{fatal_resp};

endmodule
