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

  localparam int unsigned Latency = 4;  // accept to response
  localparam int unsigned BoundCntW = BoundW;
  localparam int unsigned DiffW = QCntW + 1;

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
  function automatic logic [QCntW-1:0] occupied_of(hn_fv_cq_state_t s);
    return (s.tail >= s.head) ? QCntW'(s.tail) - QCntW'(s.head) :
        QCntW'(s.tail) + s.size - QCntW'(s.head);
  endfunction

  // Outcome of an op on a queue in state s
  function automatic hn_fv_cq_expect_t cq_expect(hn_cq_op_t op, hn_fv_cq_state_t s);
    hn_fv_cq_expect_t e;
    logic [QCntW-1:0] occupied;
    logic [QCntW-1:0] room;  // size - 1 - occupied - reserved
    logic [QCntW-1:0] head_move;
    logic [QCntW-1:0] grant;
    occupied = occupied_of(s);
    room = s.size - 1'b1 - occupied - s.reserved;
    head_move = (QCntW'(op.value) >= QCntW'(s.head)) ? QCntW'(op.value) - QCntW'(s.head) :
        QCntW'(op.value) + s.size - QCntW'(s.head);
    grant = (op.value < room) ? op.value : room;

    e = '0;
    e.valid = 1'b1;
    e.kind = op.kind;
    e.src = op.src;
    e.qid = op.qid;
    e.tag = op.tag;
    e.qvalid = s.valid;
    e.size = s.size;
    e.head = s.head;
    e.tail = s.tail;
    e.tail_phase = s.phase;
    e.reserved = s.reserved;
    e.bound = s.bound;
    e.occupied = occupied;
    unique case (op.kind)
      CqOpHead: e.ok = s.valid && (op.value < s.size) && (head_move <= occupied);
      CqOpReserve: begin
        e.ok = s.valid && (grant != '0);
        e.count = s.valid ? grant : '0;
      end
      CqOpUnreserve: begin
        e.ok = s.valid;
        e.count = s.valid ? s.reserved - op.value : '0;
      end
      CqOpPost: begin
        e.ok = s.valid && ((op.qid == '0) ? (occupied + 1'b1 < s.size) : (s.reserved != '0));
        e.index = s.tail;
        e.phase = s.phase;
      end
      CqOpCreate: e.ok = 1'b1;
      CqOpDelete: e.ok = s.valid;
      CqOpBind: begin
        e.ok = s.valid;
        e.count = s.valid ? QCntW'(s.bound + 1'b1) : '0;
      end
      CqOpUnbind: begin
        e.ok = s.valid;
        e.count = s.valid ? QCntW'(s.bound - 1'b1) : '0;
      end
      CqOpQuery: begin
        e.ok = s.valid;
        e.count = s.valid ? QCntW'(s.bound) : '0;
      end
      default: e.ok = 1'b0;
    endcase
    return e;
  endfunction

  // State of the queue after the op
  function automatic hn_fv_cq_state_t cq_next(hn_cq_op_t op, hn_fv_cq_state_t s);
    hn_fv_cq_state_t n;
    hn_fv_cq_expect_t e;
    logic [QIdxW-1:0] tail_next;
    e = cq_expect(op, s);
    tail_next = (QCntW'(s.tail) + 1'b1 == s.size) ? '0 : s.tail + 1'b1;
    n = s;
    unique case (op.kind)
      CqOpHead: if (e.ok) n.head = QIdxW'(op.value);
      CqOpReserve: if (s.valid) n.reserved = s.reserved + e.count;
      CqOpUnreserve: if (s.valid) n.reserved = e.count;
      CqOpPost: begin
        if (e.ok) begin
          n.tail = tail_next;
          if (tail_next == '0) n.phase = !s.phase;
          if (op.qid != '0) n.reserved = s.reserved - 1'b1;
        end
      end
      CqOpCreate: begin
        n.valid = 1'b1;
        n.size = QCntW'(op.create.qsize) + 1'b1;
        n.head = '0;
        n.tail = '0;
        n.phase = 1'b1;
        n.reserved = '0;
        n.bound = '0;
      end
      CqOpDelete: n.valid = 1'b0;
      CqOpBind: if (s.valid) n.bound = s.bound + 1'b1;
      CqOpUnbind: if (s.valid) n.bound = s.bound - 1'b1;
      default: ;
    endcase
    return n;
  endfunction

  // Ops a client may send to a queue in state s: create a missing queue with
  // QSIZE 1 or more, delete only an unbound queue with nothing reserved,
  // unbind only a bound one, give back and post only what was reserved. The
  // admin CQ reserves nothing.
  function automatic logic cq_legal(hn_cq_op_t op, hn_fv_cq_state_t s);
    unique case (op.kind)
      CqOpHead: return op.value[QCntW-1:QIdxW] == '0;
      CqOpReserve: return s.valid && (op.qid != '0) && (op.value != '0) &&
          (op.value <= QCntW'(MaxBatch));
      CqOpUnreserve: return s.valid && (op.qid != '0) && (op.value <= s.reserved);
      CqOpPost: return s.valid && ((op.qid == '0) || (s.reserved != '0));
      CqOpCreate: return !s.valid && (op.create.qsize != '0) && op.create.pc;
      CqOpDelete: return s.valid && (s.bound == '0) && (s.reserved == '0);
      CqOpBind: return s.valid && (32'(s.bound) < NumQueues - 1);
      CqOpUnbind: return s.valid && (s.bound != '0);
      CqOpQuery: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Bounds every created queue keeps. The admin CQ holds no reservation.
  function automatic logic cq_sane(hn_fv_cq_state_t s, logic admin);
    return !s.valid || ((DiffW'(occupied_of(s)) + DiffW'(s.reserved) < DiffW'(s.size)) &&
                        (!admin || (s.reserved == '0)) &&
                        (s.head < s.size) && (s.tail < s.size) && (s.size > QCntW'(1)) &&
                        (32'(s.bound) < NumQueues)
`ifdef HN_FV_COVER_SIZES
                        && ((s.size <= QCntW'(4)) || (s.size == QCntW'(65536)))
`endif
                        );
  endfunction

  // Queue state held in an expected outcome
  function automatic hn_fv_cq_state_t before_of(hn_fv_cq_expect_t e);
    hn_fv_cq_state_t s;
    s.valid = e.qvalid;
    s.size = e.size;
    s.head = e.head;
    s.tail = e.tail;
    s.phase = e.tail_phase;
    s.reserved = e.reserved;
    s.bound = e.bound;
    return s;
  endfunction

  logic first_q = 1'b1;
  hn_fv_cq_state_t model_q[NumQueues];

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumQueues; q++) model_q[q] <= '0;
    end else if (clear_i) begin
      for (int q = 0; q < NumQueues; q++) model_q[q].valid <= 1'b0;
    end else if (take) begin
      model_q[op.qid] <= cq_next(op, model_q[op.qid]);
    end
  end

  // Model fields by name, for the testbench
  logic [NumQueues-1:0] valid_q;
  logic [QCntW-1:0] size_q[NumQueues];
  logic [QIdxW-1:0] head_q[NumQueues];
  logic [QIdxW-1:0] tail_q[NumQueues];
  logic [QCntW-1:0] reserved_q[NumQueues];
  logic [BoundCntW-1:0] bound_q[NumQueues];

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      valid_q[q] = model_q[q].valid;
      size_q[q] = model_q[q].size;
      head_q[q] = model_q[q].head;
      tail_q[q] = model_q[q].tail;
      reserved_q[q] = model_q[q].reserved;
      bound_q[q] = model_q[q].bound;
    end
  end

  hn_fv_cq_state_t m_state;
  hn_fv_cq_expect_t expect_d;

  always_comb begin
    m_state = model_q[op.qid];
    expect_d = cq_expect(op, m_state);
    expect_d.valid = take;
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

  // Legal sequences, judged when the op enters the pipe
  `HN_FV_ASSUME(legal_m, !take || cq_legal(op, m_state))

  // The cover search takes QSIZE 1 to 3, so that queues wrap within its
  // bound, and 65535, so that every size bit is used
`ifdef HN_FV_COVER_SIZES
  `HN_FV_ASSUME(cover_size_m, !take || (op.kind != CqOpCreate) ||
                              (op.create.qsize < QSizeW'(4)) || (op.create.qsize == '1))

  // It also keeps to CQ 0 and 1 and zeroes the fields that no cover reads,
  // which more than halves its run time
  for (genvar i = 0; i < CqInputs; i++) begin : g_cover_env
    `HN_FV_ASSUME(cover_narrow_m, !op_valid_i[i] ||
                                  ((32'(op_i[i].qid) < 2) && (op_i[i].tag == '0) &&
                                   (op_i[i].page == '0) && (op_i[i].create.base == '0)))
  end
`endif

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // One response per op, in pipe order
  `HN_FV_PROVE(1, one_rsp_a, !rst_ni || (rsp_valid_o == at_rsp.valid))
  `HN_FV_PROVE(1, rsp_order_a, !rst_ni || !rsp_valid_o ||
                               ((rsp_o.kind == at_rsp.kind) && (rsp_o.src == at_rsp.src) &&
                                (rsp_o.qid == at_rsp.qid) && (rsp_o.tag == at_rsp.tag)))

  // Posts: never into a full CQ, slot and phase follow the tail
  `HN_FV_PROVE(1, post_room_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpPost) || !rsp_o.ok ||
                               (at_rsp.occupied + 1'b1 < at_rsp.size))
  `HN_FV_PROVE(1, post_grant_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpPost) ||
                                (rsp_o.ok == at_rsp.ok))
  `HN_FV_PROVE(1, post_phase_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpPost) || !rsp_o.ok ||
                                ((rsp_o.index == at_rsp.index) && (rsp_o.phase == at_rsp.phase)))

  // Head doorbells outside the occupied range are refused
  `HN_FV_PROVE(6, head_check_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpHead) ||
                                (rsp_o.ok == at_rsp.ok))

  // Reservations grant at most the room and give back only what is held
  `HN_FV_PROVE(6, reserve_grant_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpReserve) ||
                                   ((rsp_o.ok == at_rsp.ok) && (rsp_o.count == at_rsp.count)))
  `HN_FV_PROVE(6, unreserve_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpUnreserve) ||
                               ((rsp_o.ok == at_rsp.ok) && (rsp_o.count == at_rsp.count)))
  `HN_FV_PROVE(6, bound_count_a, !rst_ni || !rsp_valid_o ||
                                 !((rsp_o.kind == CqOpBind) || (rsp_o.kind == CqOpUnbind) ||
                                   (rsp_o.kind == CqOpQuery)) ||
                                 ((rsp_o.ok == at_rsp.ok) && (rsp_o.count == at_rsp.count)))

  // The pipe writes a post's phase inverted exactly when its tail wraps, and
  // keeps reservations within the room
  `HN_FV_PROVE(1, phase_wrap_a, !rst_ni || !u_cq.c_valid_q || (u_cq.c_op_q.kind != CqOpPost) ||
                                !u_cq.c_can_post ||
                                (u_cq.c_ptr_new.phase == (u_cq.c_ptr_q.phase ^ (u_cq.c_ptr_new.tail == '0))))
  `HN_FV_PROVE(1, reserved_in_room_a, !rst_ni || !u_cq.c_valid_q || !u_cq.c_qvalid_q ||
                                      (QCntW'(u_cq.c_occupied_q) + u_cq.c_ptr_q.reserved <
                                       u_cq.c_size_q))

  // ---------------------------------------------------------------------------
  // RESERVATION RULE AND PROGRESS
  // ---------------------------------------------------------------------------
  // Stage registers and context RAMs read by the invariants below
  logic pending;  // initializer due or running, no op enters
  logic b_valid;
  hn_cq_op_t b_op;
  logic s_valid;
  hn_cq_op_t s_op;
  logic c_valid;
  hn_cq_op_t c_op;
  hn_cq_cfg_t cfg_mem[NumQueues];
  hn_cq_ptr_t ptr_mem[NumQueues];

  assign pending = u_cq.init_waiting || u_cq.init_busy;
  assign b_valid = u_cq.b_valid_q;
  assign b_op = u_cq.b_op_q;
  assign s_valid = u_cq.s_valid_q;
  assign s_op = u_cq.s_op_q;
  assign c_valid = u_cq.c_valid_q;
  assign c_op = u_cq.c_op_q;
  for (genvar q = 0; q < NumQueues; q++) begin : g_mem
    assign cfg_mem[q] = u_cq.u_cfg_ram.g_flops.g_memory.mem_q[q];
    assign ptr_mem[q] = u_cq.u_ptr_ram.g_flops.g_memory.mem_q[q];
  end

  // Cycles an offered op that is not held has waited, and ops of other
  // inputs taken meanwhile, counted outside initialization
  localparam int unsigned WaitW = 4;
  localparam int unsigned AcceptBound = 2 * CqInputs;

  logic [WaitW-1:0] wait_q[CqInputs];
  logic [WaitW-1:0] others_q[CqInputs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < int'(CqInputs); i++) begin
        wait_q[i] <= '0;
        others_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < int'(CqInputs); i++) begin
        if (op_valid_i[i] && !hold_i[i] && !op_ready_o[i] && !pending &&
            (wait_q[i] != '1)) begin
          wait_q[i] <= wait_q[i] + 1'b1;
          others_q[i] <= others_q[i] + WaitW'(take);
        end else begin
          wait_q[i] <= '0;
          others_q[i] <= '0;
        end
      end
    end
  end

`ifdef HN_ENTERPRISE
  // The harness builds no CQ from a PRP list, so no page walk is in flight
  `HN_FV_PROVE(5, inv_no_walk_a, !rst_ni || (u_cq.g_walk.u_walk.walks_q == '0))
`endif

  `HN_FV_PROVE(3, inv_last_a, !rst_ni || (32'(u_cq.u_pick.last_q) < CqInputs))

  for (genvar i = 0; i < CqInputs; i++) begin : g_progress
    // Inputs ahead of this one in the round-robin order, itself included
    logic [WaitW-1:0] turn;

    assign turn = (32'(u_cq.u_pick.last_q) < i) ? WaitW'(i - 32'(u_cq.u_pick.last_q)) :
        WaitW'(i + CqInputs - 32'(u_cq.u_pick.last_q));

    // An op offered without hold is taken within 2 * CqInputs cycles
    `HN_FV_PROVE(5, accept_bound_a, !rst_ni || (32'(wait_q[i]) < AcceptBound))

    // Every other input is served at most once ahead of it, and a cycle
    // without a take follows a take
    `HN_FV_PROVE(5, inv_turn_a, !rst_ni || ((wait_q[i] == '0) ? (others_q[i] == '0) :
                                            (32'(others_q[i]) + 32'(turn) <= CqInputs)))
    `HN_FV_PROVE(5, inv_wait_a, !rst_ni || (32'(wait_q[i]) <= 2 * 32'(others_q[i]) +
                                            (b_valid ? 0 : 1)))
  end

  // The RAM and model invariants are proved one queue per group. The proof
  // tasks list these groups for 4 queues, so another size would leave some
  // invariants assumed and never proved.
  localparam int unsigned RamGroup = 10;
  localparam int unsigned ModelGroup = 20;

  if ((`HN_FV_GROUP != 0) && (NumQueues != 4)) begin : g_group_check
    $error("the proof groups are listed for 4 queues");
  end

  logic [NumQueues-1:0] rule;  // reservation rule of each queue, as the RAMs hold it

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    // State the RAMs must hold: before the oldest op of the queue still in
    // stage B, S or C, else the model
    logic in_b;
    logic in_s;
    logic in_c;
    hn_fv_cq_state_t ram_state;
    logic [QCntW-1:0] ram_occupied;

    assign in_b = b_valid && (b_op.qid == QidW'(q));
    assign in_s = s_valid && (s_op.qid == QidW'(q));
    assign in_c = c_valid && (c_op.qid == QidW'(q));
    assign ram_state = in_c ? before_of(expect_q[2]) : in_s ? before_of(expect_q[1]) :
        in_b ? before_of(expect_q[0]) : model_q[q];
    assign ram_occupied = (ptr_mem[q].tail >= ptr_mem[q].head) ?
        QCntW'(ptr_mem[q].tail) - QCntW'(ptr_mem[q].head) :
        QCntW'(ptr_mem[q].tail) + QCntW'(cfg_mem[q].qsize) + 1'b1 - QCntW'(ptr_mem[q].head);

    // Reserved plus posted entries never exceed the size less one, outside
    // the initialization that follows a controller reset
    assign rule[q] = (DiffW'(ram_occupied) + DiffW'(ptr_mem[q].reserved) <=
                      DiffW'(cfg_mem[q].qsize));

    `HN_FV_PROVE(RamGroup + q, reserve_rule_a, !rst_ni || pending || !u_cq.valid_q[q] || rule[q])

    // Strengthening invariants of the induction
    `HN_FV_PROVE(ModelGroup + q, inv_valid_a, !rst_ni || pending || (u_cq.valid_q[q] == ram_state.valid))
    `HN_FV_PROVE(RamGroup + q, inv_ram_a, !rst_ni || !ram_state.valid ||
                               ((QCntW'(cfg_mem[q].qsize) + 1'b1 == ram_state.size) &&
                                (ptr_mem[q].head == ram_state.head) &&
                                (ptr_mem[q].tail == ram_state.tail) &&
                                (ptr_mem[q].phase == ram_state.phase) &&
                                (ptr_mem[q].reserved == ram_state.reserved) &&
                                (BoundCntW'(ptr_mem[q].bound) == ram_state.bound) &&
                                cfg_mem[q].pc))
    `HN_FV_PROVE(ModelGroup + q, inv_pending_a, !rst_ni || !pending || !model_q[q].valid)
    `HN_FV_PROVE(ModelGroup + q, inv_model_sane_a, !rst_ni || cq_sane(model_q[q], q == 0))
  end

  // Stage B holds the RAM words of its queue, forwarded or read. An op of the
  // same queue may be in stage C, and the state of stage B follows from it.
  logic b_after_c;
  assign b_after_c = b_valid && c_valid && (b_op.qid == c_op.qid);

  `HN_FV_PROVE(3, inv_b_read_a, !rst_ni || !b_valid ||
                                ((u_cq.b_cfg == cfg_mem[b_op.qid]) && (u_cq.b_ptr == ptr_mem[b_op.qid])))
  `HN_FV_PROVE(3, inv_b_expect_a, !rst_ni || (b_valid ? (expect_q[0] ==
                                  cq_expect(b_op, before_of(expect_q[0]))) : !expect_q[0].valid))
  `HN_FV_PROVE(3, inv_b_legal_a, !rst_ni || !b_valid || (cq_legal(b_op, before_of(expect_q[0])) &&
                                                         cq_sane(before_of(expect_q[0]), b_op.qid == '0)))
  `HN_FV_PROVE(3, inv_b_model_a, !rst_ni || pending || !b_valid ||
                                 (model_q[b_op.qid] == cq_next(b_op, before_of(expect_q[0]))))
  `HN_FV_PROVE(3, inv_b_s_apart_a, !rst_ni || !b_valid || !s_valid || (b_op.qid != s_op.qid))
  `HN_FV_PROVE(2, inv_b_after_c_a, !rst_ni || !b_after_c ||
                                   (before_of(expect_q[0]) == cq_next(c_op, before_of(expect_q[2]))))
  `HN_FV_PROVE(3, inv_b_valid_a, !rst_ni || !b_valid || b_after_c ||
                                 (expect_q[0].qvalid == u_cq.valid_q[b_op.qid]))

  // Stage S holds the RAM words of its queue, forwarded or held
  `HN_FV_PROVE(2, inv_s_read_a, !rst_ni || !s_valid ||
                                ((u_cq.s_cfg == cfg_mem[s_op.qid]) && (u_cq.s_ptr == ptr_mem[s_op.qid])))
  `HN_FV_PROVE(2, inv_s_expect_a, !rst_ni || (s_valid ? (expect_q[1] ==
                                  cq_expect(s_op, before_of(expect_q[1]))) : !expect_q[1].valid))
  `HN_FV_PROVE(2, inv_s_legal_a, !rst_ni || !s_valid || (cq_legal(s_op, before_of(expect_q[1])) &&
                                                         cq_sane(before_of(expect_q[1]), s_op.qid == '0)))
  `HN_FV_PROVE(2, inv_s_model_a, !rst_ni || pending || !s_valid ||
                                 (model_q[s_op.qid] == cq_next(s_op, before_of(expect_q[1]))))
  `HN_FV_PROVE(2, inv_s_c_apart_a, !rst_ni || !s_valid || !c_valid || (s_op.qid != c_op.qid))
  `HN_FV_PROVE(2, inv_s_valid_a, !rst_ni || !s_valid || (expect_q[1].qvalid ==
                                                         u_cq.valid_q[s_op.qid]))

  // Stage C holds the RAM words of its queue and sums made from them
  `HN_FV_PROVE(4, inv_c_read_a, !rst_ni || !c_valid ||
                                ((u_cq.c_cfg_q == cfg_mem[c_op.qid]) &&
                                 (u_cq.c_ptr_q == ptr_mem[c_op.qid])))
  `HN_FV_PROVE(4, inv_c_expect_a, !rst_ni || (c_valid ? (expect_q[2] ==
                                  cq_expect(c_op, before_of(expect_q[2]))) : !expect_q[2].valid))
  `HN_FV_PROVE(4, inv_c_legal_a, !rst_ni || !c_valid || (cq_legal(c_op, before_of(expect_q[2])) &&
                                                         cq_sane(before_of(expect_q[2]), c_op.qid == '0)))
  `HN_FV_PROVE(4, inv_c_model_a, !rst_ni || pending || !c_valid || b_after_c ||
                                 (model_q[c_op.qid] == cq_next(c_op, before_of(expect_q[2]))))
  `HN_FV_PROVE(4, inv_c_valid_a, !rst_ni || !c_valid || ((u_cq.c_qvalid_q == expect_q[2].qvalid) &&
                                                         (u_cq.c_qvalid_q == u_cq.valid_q[c_op.qid])))
  `HN_FV_PROVE(4, inv_c_sums_a, !rst_ni || !c_valid ||
                                ((u_cq.c_size_q == QCntW'(u_cq.c_cfg_q.qsize) + 1'b1) &&
                                 (u_cq.c_tail_inc_q == QCntW'(u_cq.c_ptr_q.tail) + 1'b1) &&
                                 (u_cq.c_reserved_dec_q == u_cq.c_ptr_q.reserved - 1'b1) &&
                                 (u_cq.c_bound_up_q == u_cq.c_ptr_q.bound + 1'b1) &&
                                 (u_cq.c_bound_down_q == u_cq.c_ptr_q.bound - 1'b1) &&
                                 (u_cq.c_want_total_q == DiffW'(u_cq.c_ptr_q.reserved) +
                                                         DiffW'(c_op.value)) &&
                                 (u_cq.c_unreserved_q == DiffW'(u_cq.c_ptr_q.reserved) -
                                                         DiffW'(c_op.value)) &&
                                 (u_cq.c_head_ok_q == (c_op.value < u_cq.c_size_q)) &&
                                 (!u_cq.c_list_q || !u_cq.c_qvalid_q)))
  `HN_FV_PROVE(4, inv_c_occupied_a, !rst_ni || !c_valid ||
                                    (u_cq.c_occupied_q == ((u_cq.c_ptr_q.tail >= u_cq.c_ptr_q.head) ?
                                     QCntW'(u_cq.c_ptr_q.tail) - QCntW'(u_cq.c_ptr_q.head) :
                                     QCntW'(u_cq.c_ptr_q.tail) + u_cq.c_size_q -
                                     QCntW'(u_cq.c_ptr_q.head))))
  `HN_FV_PROVE(4, inv_c_released_a, !rst_ni || !c_valid ||
                                    (u_cq.c_released_q == ((c_op.value >= QCntW'(u_cq.c_ptr_q.head)) ?
                                     c_op.value - QCntW'(u_cq.c_ptr_q.head) :
                                     c_op.value + u_cq.c_size_q - QCntW'(u_cq.c_ptr_q.head))))
  hn_cq_sums_t c_sums;
  assign c_sums = cq_sums(u_cq.c_ptr_q.head, u_cq.c_ptr_q.tail, u_cq.c_ptr_q.reserved,
                          u_cq.c_cfg_q.qsize, c_op.value);
  `HN_FV_PROVE(4, inv_c_fill_a, !rst_ni || !c_valid ||
                                ((u_cq.c_fill_limit_q == c_sums.fill_limit) &&
                                 (u_cq.c_room_q == c_sums.room) &&
                                 (u_cq.c_short_q == c_sums.short_of)))

  // Stage C writes the model's state after its op, and sets the valid bit
  // exactly for a queue that the op leaves created. Proving this apart keeps
  // the grant and wrap sums out of the RAM groups, and the reserved count,
  // which carries the grant, has a group of its own.
  hn_fv_cq_state_t c_after;
  assign c_after = cq_next(c_op, before_of(expect_q[2]));
  `HN_FV_PROVE(8, inv_c_write_count_a, !rst_ni || !c_valid || !c_after.valid ||
                                       (u_cq.c_ptr_new.reserved == c_after.reserved))
  `HN_FV_PROVE(9, inv_c_write_a, !rst_ni || !c_valid ||
                                 ((c_after.valid == (u_cq.c_set_valid ||
                                                     (u_cq.c_qvalid_q && !u_cq.c_clr_valid))) &&
                                  (!c_after.valid ||
                                   ((QCntW'(u_cq.c_cfg_new.qsize) + 1'b1 == c_after.size) &&
                                    (u_cq.c_ptr_new.head == c_after.head) &&
                                    (u_cq.c_ptr_new.tail == c_after.tail) &&
                                    (u_cq.c_ptr_new.phase == c_after.phase) &&
                                    (BoundCntW'(u_cq.c_ptr_new.bound) == c_after.bound) &&
                                    u_cq.c_cfg_new.pc))))

  `HN_FV_PROVE(3, inv_init_a, !rst_ni || !u_cq.init_busy || ((u_cq.valid_q == '0) && !b_valid &&
                                                           !s_valid && !c_valid))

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
