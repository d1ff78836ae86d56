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
    input logic  b_valid_i,
    input hn_b_t b_i,
    input logic  free_ready_i,
    input logic  irq_ready_i
);
  `include "hn_fv_assert.svh"

  // The bounded proof runs the property groups as separate tasks. Each group
  // stands alone and assumes nothing of the others, so every task holds to
  // its own depth.
`ifndef HN_FV_CPL_GROUP
`define HN_FV_CPL_GROUP 0
`endif
`define HN_FV_CPL_CHECK(group, name, expr) \
  if ((`HN_FV_CPL_GROUP == 0) || (`HN_FV_CPL_GROUP == (group))) begin : name``_g \
    name: assert property (@(posedge clk_i) (expr)); \
  end

  localparam int unsigned DiffW = QCntW + 1;

  // ---------------------------------------------------------------------------
  // BOUNDED PROOF SETTINGS
  // ---------------------------------------------------------------------------
  // The bounded proof fixes the CQ sizes and narrows the entry fields to keep
  // its solver time down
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
  logic idle;

  always_comb begin
    ctrl = '0;
    ctrl.ready = post_en_i;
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
      .free_valid_o  (free_valid),
      .free_ready_i  (free_ready_i),
      .free_tag_o    (free_tag),
      .irq_valid_o   (irq_valid),
      .irq_ready_i   (irq_ready_i),
      .irq_o         (irq),
      .fatal_o       (fatal),
      .fatal_resp_o  (fatal_resp),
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

  // The engine drops what it takes while posting is stopped in a controller reset
  assign discard = data_abort_i && !(post_en_i && !fatal);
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

  // Posts leave the CQ pipe in order, PipeLatency cycles after they were
  // taken (one_rsp_a, rsp_order_a of the CQ pipe proof)
  hn_fv_pipe_op_t cq_line_q[PipeLatency];
  hn_fv_pipe_op_t at_post;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < PipeLatency; s++) cq_line_q[s] <= '0;
    end else begin
      cq_line_q[0] <= {cq_take, 4'(cq_op.kind), cq_op.qid, cq_op.tag};
      for (int s = 1; s < PipeLatency; s++) cq_line_q[s] <= cq_line_q[s-1];
    end
  end

  assign at_post = cq_line_q[PipeLatency-1];

  // A post is granted at the tail with its phase when an admin CQ has room
  // or an I/O CQ has a reservation (post_grant_a, post_phase_a, post_room_a)
  logic post_ok;
  logic [QidW-1:0] post_q;
  logic head_ok;
  logic db_rsp;

  assign post_q = at_post.qid;
  assign post_ok = (post_q == '0) ? (occupied[0] + 1'b1 < cq_size[0]) : (reserved[post_q] != '0);
  // A head doorbell is refused past the size or the posted tail (head_check_a)
  assign head_ok = (QCntW'(db_value_i) < cq_size[db_qid_i]) &&
      (steps(db_value_i, head_q[db_qid_i], cq_size[db_qid_i]) <= occupied[db_qid_i]);
  assign db_rsp = !at_post.valid && db_valid_i;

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

  // ---------------------------------------------------------------------------
  // SQ PIPE CONTRACT
  // ---------------------------------------------------------------------------
  // SQ ops are answered in order after the same latency. A head read returns
  // the SQ's head, which the environment moves on freely.
  hn_fv_pipe_op_t sq_line_q[PipeLatency];
  hn_fv_pipe_op_t at_sq;
  logic [QIdxW-1:0] sq_head_q[NumQueues];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < PipeLatency; s++) sq_line_q[s] <= '0;
      for (int q = 0; q < NumQueues; q++) sq_head_q[q] <= '0;
    end else begin
      sq_line_q[0] <= {sq_take, 4'(sq_op.kind), sq_op.qid, TagW'(0)};
      for (int s = 1; s < PipeLatency; s++) sq_line_q[s] <= sq_line_q[s-1];
      for (int q = 0; q < NumQueues; q++) sq_head_q[q] <= sq_head_q[q] + QIdxW'(sq_consume_i[q]);
    end
  end

  assign at_sq = sq_line_q[PipeLatency-1];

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
  logic prompt;  // every ready high and posting on
  logic [TagW-1:0] b_tag;

  assign b_tag = wr_tag_q[b_id];
  assign prompt = post_en_i && !data_abort_i && !clear_i && !fatal && cq_op_ready_i &&
      sq_op_ready_i && aw_ready_i && w_ready_i && free_ready_i && irq_ready_i;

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
        if (req.tag == watch_tag_i) begin
          watch_req_q <= req;
          watch_floor_q <= sq_head_q[req.sqid];
        end
        refused_q[req.tag] <= 1'b0;
        for (int u = 0; u < NumTags; u++) older_q[u][req.tag] <= 1'b0;
        for (int u = 0; u < NumTags; u++) begin
          older_q[req.tag][u] <= (state_q[u] == TagTaken) && refused_q[u] &&
              (req_q[u].cqid == req.cqid);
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
        else if (prompt && ((req_q[t].cqid != '0) || (occupied[0] + 1'b1 < cq_size[0])) &&
                 (wait_q[t] != '1)) begin
          wait_q[t] <= wait_q[t] + 1'b1;
        end
      end
      // a request taken in this cycle starts from zero
      if (req_take) wait_q[req.tag] <= '0;
    end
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

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Posts: only of a completion taken and not yet posted or in the pipe, on
  // its own CQ, in the form the CQ pipe proof assumes of this client
  `HN_FV_CPL_CHECK(1, post_offer_a, !rst_ni || !cq_op_valid ||
                              ((cq_op.kind == CqOpPost) && (cq_op.src == SrcCpl) &&
                               (state_q[cq_op.tag] == TagTaken) && !in_pipe_q[cq_op.tag] &&
                               (cq_op.qid == req_q[cq_op.tag].cqid)))
  `HN_FV_CPL_CHECK(1, post_stable_a, first_q || !$past(rst_ni && cq_op_valid && !cq_op_ready_i) ||
                               (cq_op_valid && (cq_op == $past(cq_op))))
  `HN_FV_CPL_CHECK(1, clear_quiet_a, !rst_ni || !clear_i || !cq_op_valid)

  // A completion taken while others of its CQ wait is posted after them
  logic [NumTags-1:0] taken_mask;

  always_comb begin
    for (int t = 0; t < NumTags; t++) taken_mask[t] = (state_q[t] == TagTaken);
  end

  `HN_FV_CPL_CHECK(1, post_order_a, !rst_ni || !grant || ((older_q[grant_tag] & taken_mask) == '0))

  // No CQ holds more than size - 1 entries and reservations
  for (genvar q = 0; q < NumQueues; q++) begin : g_room
    `HN_FV_CPL_CHECK(1, no_overrun_a, !rst_ni || (DiffW'(occupied[q]) + DiffW'(reserved[q]) <
                                            DiffW'(cq_size[q])))
  end

  // Entry writes: one AW of one beat at the granted slot of a posted
  // completion, and W with its own fields, the granted phase and the SQ head
  `HN_FV_CPL_CHECK(2, entry_slot_a, !rst_ni || !aw_valid ||
                              (aw_match && (aw.len == '0) && !aw.cmb &&
                               (aw.id[MAxiIdW-1:WrIdW] == IdCplBase[MAxiIdW-1:WrIdW]) &&
                               !wr_aw_q[aw.id[WrIdW-1:0]]))
  `HN_FV_CPL_CHECK(2, entry_strb_a, !rst_ni || !w_valid ||
                              ((!aw_valid || aw_match) && (w.strb == w_strb) && w.last))
  `HN_FV_CPL_CHECK(2, entry_data_a, !rst_ni || !w_valid || (w_tag != watch_tag_i) || (w.data == w_data))
  `HN_FV_CPL_CHECK(2, entry_sqhd_a, !rst_ni || !w_valid || (w_tag != watch_tag_i) ||
                              (steps(w_sqhd, watch_floor_q, 17'h10000) <=
                               steps(sq_head_q[w_req.sqid], watch_floor_q, 17'h10000)))

  // After the write response: free, retire and message
  `HN_FV_CPL_CHECK(3, free_after_b_a, !rst_ni || !free_valid || (state_q[free_tag] == TagDone))
  `HN_FV_CPL_CHECK(3, irq_after_b_a, !rst_ni || !irq_valid || (irq_pick != '0))
  `HN_FV_CPL_CHECK(3, sq_op_a, !rst_ni || !sq_op_valid ||
                         ((sq_op.src == SrcCpl) && ((sq_op.kind == SqOpHeadRead) ||
                          ((sq_op.kind == SqOpRetire) && (retire_credit_q[sq_op.qid] != '0)))))
  `HN_FV_CPL_CHECK(3, fatal_a, !rst_ni || !error_q || fatal)

  // Progress under a prompt environment
  for (genvar t = 0; t < NumTags; t++) begin : g_progress
    `HN_FV_CPL_CHECK(4, progress_a, !rst_ni || error_q || (32'(wait_q[t]) < ProgressBound))
  end

  // ---------------------------------------------------------------------------
  // REACHABILITY
  // ---------------------------------------------------------------------------
  `HN_FV_COVER(park_c, rst_ni && at_post.valid && !post_ok)
  `HN_FV_COVER(entry_c, rst_ni && aw_take && w_take)
  `HN_FV_COVER(wrap_c, rst_ni && grant && (tail_next == '0) && !phase_q[post_q])

  logic unused_bits;
  assign unused_bits = ^{fatal_resp};

endmodule
