// Proof harness of the CQ pipe with a reference model of every CQ.
module hn_fv_cq
  import hn_pkg::*;
  import hn_qctx_pkg::*;
  import hn_fv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic [3:0] iocqes_i,

    input  logic      [CqInputs-1:0] op_valid_i,
    output logic      [CqInputs-1:0] op_ready_o,
    input  hn_cq_op_t [CqInputs-1:0] op_i,
    input  logic      [CqInputs-1:0] hold_i,
    output logic                     rsp_valid_o,
    output hn_cq_rsp_t               rsp_o,
    output logic                     idle_o
);
  `include "hn_fv_assert.svh"

  localparam int unsigned Latency = 3;  // accept to response
  localparam int unsigned BoundCntW = BoundW;
  localparam int unsigned SmallQueues = 4;

  // ---------------------------------------------------------------------------
  // UNIT
  // ---------------------------------------------------------------------------
  hn_ctrl_t ctrl;
  logic evt_valid;
  hn_event_t evt;
  logic walk_valid;
  hn_walk_req_t walk;
  logic walk_clear;

  always_comb begin
    ctrl = '0;
    ctrl.clear = clear_i;
    ctrl.iocqes = iocqes_i;
  end

  hn_qctx_cqpipe u_cq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (ctrl),
      .op_valid_i  (op_valid_i),
      .op_ready_o  (op_ready_o),
      .op_i        (op_i),
      .hold_i      (hold_i),
      .rsp_valid_o (rsp_valid_o),
      .rsp_o       (rsp_o),
      .evt_valid_o (evt_valid),
      .evt_o       (evt),
      .walk_valid_o(walk_valid),
      .walk_o      (walk),
      .walk_clear_o(walk_clear),
      .idle_o      (idle_o)
  );

  // ---------------------------------------------------------------------------
  // ACCEPTED OP
  // ---------------------------------------------------------------------------
  logic take;
  hn_cq_op_t op;

  always_comb begin
    take = 1'b0;
    op = '0;
    for (int i = 0; i < int'(CqInputs); i++) begin
      if (op_valid_i[i] && op_ready_o[i]) begin
        take = 1'b1;
        op = op_i[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;
  logic [NumQueues-1:0] valid_q;
  logic [QCntW-1:0] size_q[NumQueues];
  logic [QIdxW-1:0] head_q[NumQueues];
  logic [QIdxW-1:0] tail_q[NumQueues];
  logic phase_q[NumQueues];
  logic [QCntW-1:0] reserved_q[NumQueues];
  logic [BoundCntW-1:0] bound_q[NumQueues];

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // State of the op's queue before the op
  logic m_valid;
  logic [QCntW-1:0] m_size;
  logic [QIdxW-1:0] m_head;
  logic [QIdxW-1:0] m_tail;
  logic m_phase;
  logic [QCntW-1:0] m_reserved;
  logic [BoundCntW-1:0] m_bound;
  logic [QCntW-1:0] m_occupied;
  logic [QCntW-1:0] m_room;  // size - 1 - occupied - reserved

  always_comb begin
    m_valid = valid_q[op.qid];
    m_size = size_q[op.qid];
    m_head = head_q[op.qid];
    m_tail = tail_q[op.qid];
    m_phase = phase_q[op.qid];
    m_reserved = reserved_q[op.qid];
    m_bound = bound_q[op.qid];
    m_occupied = (m_tail >= m_head) ? QCntW'(m_tail) - QCntW'(m_head) :
        QCntW'(m_tail) + m_size - QCntW'(m_head);
    m_room = m_size - 1'b1 - m_occupied - m_reserved;
  end


  hn_fv_cq_expect_t expect_d;
  logic [QCntW-1:0] head_move;
  logic [QCntW-1:0] grant;
  logic post_ok;
  logic [QIdxW-1:0] tail_next;

  always_comb begin
    head_move = (QCntW'(op.value) >= QCntW'(m_head)) ? QCntW'(op.value) - QCntW'(m_head) :
        QCntW'(op.value) + m_size - QCntW'(m_head);
    grant = (op.value < m_room) ? op.value : m_room;
    post_ok = m_valid && ((op.qid == '0) ? (m_occupied + 1'b1 < m_size) : (m_reserved != '0));
    tail_next = (QCntW'(m_tail) + 1'b1 == m_size) ? '0 : m_tail + 1'b1;

    expect_d = '0;
    expect_d.valid = take;
    expect_d.kind = op.kind;
    expect_d.src = op.src;
    expect_d.qid = op.qid;
    expect_d.tag = op.tag;
    expect_d.qvalid = m_valid;
    expect_d.size = m_size;
    expect_d.head = m_head;
    expect_d.tail = m_tail;
    expect_d.tail_phase = m_phase;
    expect_d.reserved = m_reserved;
    expect_d.occupied = m_occupied;
    unique case (op.kind)
      CqOpHead: begin
        expect_d.ok = m_valid && (op.value < m_size) && (head_move <= m_occupied);
      end
      CqOpReserve: begin
        expect_d.ok = m_valid && (grant != '0);
        expect_d.count = m_valid ? grant : '0;
      end
      CqOpUnreserve: begin
        expect_d.ok = m_valid;
        expect_d.count = m_valid ? m_reserved - op.value : '0;
      end
      CqOpPost: begin
        expect_d.ok = post_ok;
        expect_d.index = m_tail;
        expect_d.phase = m_phase;
      end
      CqOpCreate: expect_d.ok = 1'b1;
      CqOpDelete: expect_d.ok = m_valid;
      CqOpBind: begin
        expect_d.ok = m_valid;
        expect_d.count = m_valid ? QCntW'(m_bound + 1'b1) : '0;
      end
      CqOpUnbind: begin
        expect_d.ok = m_valid;
        expect_d.count = m_valid ? QCntW'(m_bound - 1'b1) : '0;
      end
      CqOpQuery: begin
        expect_d.ok = m_valid;
        expect_d.count = m_valid ? QCntW'(m_bound) : '0;
      end
      default: expect_d.ok = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int q = 0; q < NumQueues; q++) begin
        size_q[q] <= '0;
        head_q[q] <= '0;
        tail_q[q] <= '0;
        phase_q[q] <= 1'b0;
        reserved_q[q] <= '0;
        bound_q[q] <= '0;
      end
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (take) begin
      unique case (op.kind)
        CqOpHead: if (expect_d.ok) head_q[op.qid] <= QIdxW'(op.value);
        CqOpReserve: if (m_valid) reserved_q[op.qid] <= m_reserved + grant;
        CqOpUnreserve: if (m_valid) reserved_q[op.qid] <= m_reserved - op.value;
        CqOpPost: begin
          if (post_ok) begin
            tail_q[op.qid] <= tail_next;
            if (tail_next == '0) phase_q[op.qid] <= !m_phase;
            if (op.qid != '0) reserved_q[op.qid] <= m_reserved - 1'b1;
          end
        end
        CqOpCreate: begin
          valid_q[op.qid] <= 1'b1;
          size_q[op.qid] <= QCntW'(op.create.qsize) + 1'b1;
          head_q[op.qid] <= '0;
          tail_q[op.qid] <= '0;
          phase_q[op.qid] <= 1'b1;
          reserved_q[op.qid] <= '0;
          bound_q[op.qid] <= '0;
        end
        CqOpDelete: valid_q[op.qid] <= 1'b0;
        CqOpBind: if (m_valid) bound_q[op.qid] <= m_bound + 1'b1;
        CqOpUnbind: if (m_valid) bound_q[op.qid] <= m_bound - 1'b1;
        default: ;
      endcase
    end
  end

  // Expected outcomes on their way down the pipe
  hn_fv_cq_expect_t expect_q[Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Latency; s++) expect_q[s] <= '0;
    end else begin
      expect_q[0] <= expect_d;
      for (int s = 1; s < Latency; s++) expect_q[s] <= expect_q[s-1];
    end
  end

  hn_fv_cq_expect_t at_write;
  hn_fv_cq_expect_t at_rsp;

  assign at_write = expect_q[Latency-2];
  assign at_rsp = expect_q[Latency-1];

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  `HN_FV_ASSUME(reset_first_m, !first_q || !rst_ni)
  `HN_FV_ASSUME(reset_once_m, first_q || !$past(rst_ni) || rst_ni)
  `HN_FV_ASSUME(clear_pulse_m, first_q || !$past(clear_i) || !clear_i)

  // Offers are held until taken. A controller reset starts with no op on offer.
  `HN_FV_ASSUME(clear_quiet_m, !clear_i || (op_valid_i == '0))
  for (genvar i = 0; i < CqInputs; i++) begin : g_env
    `HN_FV_ASSUME(op_stable_m, first_q || !$past(rst_ni && op_valid_i[i] && !op_ready_o[i]) ||
                               (op_valid_i[i] && (op_i[i] == $past(op_i[i]))))
  end

  // Each client sends its own kinds of op
  `HN_FV_ASSUME(fetch_ops_m, !op_valid_i[CqClFetch] || ((op_i[CqClFetch].src == SrcFetch) &&
                             (op_i[CqClFetch].qid != '0) &&
                             ((op_i[CqClFetch].kind == CqOpReserve) &&
                              (op_i[CqClFetch].value != '0) &&
                              (op_i[CqClFetch].value <= QCntW'(MaxBatch)) ||
                              (op_i[CqClFetch].kind == CqOpUnreserve))))
  `HN_FV_ASSUME(cpl_ops_m, !op_valid_i[CqClCpl] || ((op_i[CqClCpl].src == SrcCpl) &&
                                                    (op_i[CqClCpl].kind == CqOpPost)))
  `HN_FV_ASSUME(qm_ops_m, !op_valid_i[CqClQm] || ((op_i[CqClQm].src == SrcQm) &&
                                                  ((op_i[CqClQm].kind == CqOpCreate) ||
                                                   (op_i[CqClQm].kind == CqOpDelete) ||
                                                   (op_i[CqClQm].kind == CqOpBind) ||
                                                   (op_i[CqClQm].kind == CqOpUnbind) ||
                                                   (op_i[CqClQm].kind == CqOpQuery))))
  `HN_FV_ASSUME(rst_ops_m, !op_valid_i[CqClRst] || ((op_i[CqClRst].src == SrcRst) &&
                                                    (op_i[CqClRst].kind == CqOpCreate) &&
                                                    (op_i[CqClRst].qid == '0)))
  `HN_FV_ASSUME(db_ops_m, !op_valid_i[InDoorbell] || ((op_i[InDoorbell].src == SrcRegs) &&
                                                      (op_i[InDoorbell].kind == CqOpHead) &&
                                                      (op_i[InDoorbell].value[QCntW-1:QIdxW] == '0)))
  `HN_FV_ASSUME(no_page_m, !op_valid_i[InPage])

  // Legal sequences, judged when the op enters the pipe: create a missing queue
  // with QSIZE 1 or more, delete only an unbound queue with nothing reserved,
  // unbind only a bound one, give back and post only what was reserved. The
  // admin CQ reserves nothing.
  `HN_FV_ASSUME(create_legal_m, !take || (op.kind != CqOpCreate) ||
                                (!m_valid && (op.create.qsize != '0) && op.create.pc))

  // The proof takes small sizes, so that queues wrap inside its depth, and the
  // largest, so that every size bit is used. Entry addresses are not checked.
`ifdef FORMAL
  `HN_FV_ASSUME(create_size_m, !take || (op.kind != CqOpCreate) ||
                               (op.create.qsize < QSizeW'(SmallQueues)) ||
                               (op.create.qsize == '1))
  `HN_FV_ASSUME(create_base_m, !take || (op.kind != CqOpCreate) || (op.create.base == '0))
`endif
  `HN_FV_ASSUME(delete_legal_m, !take || (op.kind != CqOpDelete) ||
                                (m_valid && (m_bound == '0) && (m_reserved == '0)))
  `HN_FV_ASSUME(bind_legal_m, !take || (op.kind != CqOpBind) ||
                              (m_valid && (32'(m_bound) < NumQueues - 1)))
  `HN_FV_ASSUME(unbind_legal_m, !take || (op.kind != CqOpUnbind) || (m_valid && (m_bound != '0)))
  `HN_FV_ASSUME(reserve_legal_m, !take || (op.kind != CqOpReserve) || m_valid)
  `HN_FV_ASSUME(unreserve_legal_m, !take || (op.kind != CqOpUnreserve) ||
                                   (m_valid && (op.value <= m_reserved)))
  `HN_FV_ASSUME(post_legal_m, !take || (op.kind != CqOpPost) ||
                              (m_valid && ((op.qid == '0) || (m_reserved != '0))))

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // One response per op, in pipe order
  `HN_FV_ASSERT(one_rsp_a, !rst_ni || (rsp_valid_o == at_rsp.valid))
  `HN_FV_ASSERT(rsp_order_a, !rst_ni || !rsp_valid_o ||
                             ((rsp_o.kind == at_rsp.kind) && (rsp_o.src == at_rsp.src) &&
                              (rsp_o.qid == at_rsp.qid) && (rsp_o.tag == at_rsp.tag)))

  // Posts: never into a full CQ, slot and phase follow the tail
  `HN_FV_ASSERT(post_room_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpPost) || !rsp_o.ok ||
                             (at_rsp.occupied + 1'b1 < at_rsp.size))
  `HN_FV_ASSERT(post_grant_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpPost) ||
                              (rsp_o.ok == at_rsp.ok))
  `HN_FV_ASSERT(post_phase_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpPost) || !rsp_o.ok ||
                              ((rsp_o.index == at_rsp.index) && (rsp_o.phase == at_rsp.phase)))

  // Head doorbells outside the occupied range are refused
  `HN_FV_ASSERT(head_check_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpHead) ||
                              (rsp_o.ok == at_rsp.ok))

  // Reservations grant at most the room and give back only what is held
  `HN_FV_ASSERT(reserve_grant_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpReserve) ||
                                 ((rsp_o.ok == at_rsp.ok) && (rsp_o.count == at_rsp.count)))
  `HN_FV_ASSERT(unreserve_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpUnreserve) ||
                             ((rsp_o.ok == at_rsp.ok) && (rsp_o.count == at_rsp.count)))
  `HN_FV_ASSERT(bound_count_a, !rst_ni || !rsp_valid_o ||
                               !((rsp_o.kind == CqOpBind) || (rsp_o.kind == CqOpUnbind) ||
                                 (rsp_o.kind == CqOpQuery)) ||
                               ((rsp_o.ok == at_rsp.ok) && (rsp_o.count == at_rsp.count)))

  // The pipe writes a post's phase inverted exactly when its tail wraps, and
  // keeps reservations within the room
  `HN_FV_ASSERT(phase_wrap_a, !rst_ni || !u_cq.c_valid_q || (u_cq.c_op_q.kind != CqOpPost) ||
                              !u_cq.c_can_post ||
                              (u_cq.c_ptr_new.phase == (u_cq.c_ptr_q.phase ^ (u_cq.c_ptr_new.tail == '0))))
  `HN_FV_ASSERT(reserved_in_room_a, !rst_ni || !u_cq.c_valid_q || !u_cq.c_qvalid_q ||
                                    (QCntW'(u_cq.c_occupied_q) + u_cq.c_ptr_q.reserved <
                                     u_cq.c_size_q))

  // ---------------------------------------------------------------------------
  // REACHABILITY
  // ---------------------------------------------------------------------------
  `HN_FV_COVER(phase_flip_c, rst_ni && rsp_valid_o && (rsp_o.kind == CqOpPost) && rsp_o.ok &&
                             !rsp_o.phase)
  `HN_FV_COVER(admin_post_c, rst_ni && rsp_valid_o && (rsp_o.kind == CqOpPost) && rsp_o.ok &&
                             (rsp_o.qid == '0))
  `HN_FV_COVER(full_refusal_c, rst_ni && rsp_valid_o && (rsp_o.kind == CqOpReserve) && !rsp_o.ok &&
                               at_rsp.qvalid)
  `HN_FV_COVER(bad_head_c, rst_ni && rsp_valid_o && (rsp_o.kind == CqOpHead) && !rsp_o.ok &&
                           at_rsp.qvalid)

  logic unused_bits;
  assign unused_bits = ^{evt_valid, evt, walk_valid, walk, walk_clear};

endmodule
