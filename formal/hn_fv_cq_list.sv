// Proof harness of the CQ pipe with PRP-list CQs and a host that answers their list reads.
module hn_fv_cq_list
  import hn_pkg::*;
  import hn_qctx_pkg::*;
  import hn_fv_pkg::*;
  import hn_fv_cq_list_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clear_i,
    input logic [          3:0] iocqes_i,
    input logic [          3:0] mps_i,
    input logic [HostAddrW-1:0] key_i,

    input  logic      [CqInputs-1:0] op_valid_i,     // page input unused, see answer_*
    output logic      [CqInputs-1:0] op_ready_o,
    input  hn_cq_op_t [CqInputs-1:0] op_i,
    input  logic      [CqInputs-1:0] hold_i,
    input  logic                     answer_valid_i,
    input  logic      [ReadIdxW-1:0] answer_i,       // read the host answers
    input  logic                     answer_err_i,
    output logic                     rsp_valid_o,
    output hn_cq_rsp_t               rsp_o,
    output logic                     walk_valid_o,
    output hn_walk_req_t             walk_o,
    output logic                     idle_o
);
  `include "hn_fv_assert.svh"

  localparam int unsigned Latency = 4;
  localparam int unsigned BoundCntW = BoundW;
  localparam int unsigned DiffW = QCntW + 1;

  // ---------------------------------------------------------------------------
  // HOST READS
  // ---------------------------------------------------------------------------
  hn_fv_read_t reads_q[NumReads];
  hn_fv_read_t answered;
  hn_cq_op_t page_op;

  assign answered = reads_q[answer_i];

  always_comb begin
    page_op = '0;
    page_op.kind = CqOpPage;
    page_op.src = SrcRegs;
    page_op.qid = answered.qid;
    page_op.value = QCntW'({answer_err_i, answered.tag.epoch, answered.tag.gen});
    page_op.page = answer_err_i ? '0 : list_content(key_i, answered.addr);
  end

  // ---------------------------------------------------------------------------
  // UNIT
  // ---------------------------------------------------------------------------
  hn_ctrl_t ctrl;
  logic [CqInputs-1:0] in_valid;
  hn_cq_op_t [CqInputs-1:0] in_op;
  logic evt_valid;
  hn_event_t evt;
  logic walk_clear;

  always_comb begin
    ctrl = '0;
    ctrl.clear = clear_i;
    ctrl.iocqes = iocqes_i;
    ctrl.mps = mps_i;
    in_valid = op_valid_i;
    in_op = op_i;
    in_valid[InPage] = answer_valid_i;
    in_op[InPage] = page_op;
  end

  hn_qctx_cqpipe u_cq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (ctrl),
      .op_valid_i  (in_valid),
      .op_ready_o  (op_ready_o),
      .op_i        (in_op),
      .hold_i      (hold_i),
      .rsp_valid_o (rsp_valid_o),
      .rsp_o       (rsp_o),
      .evt_valid_o (evt_valid),
      .evt_o       (evt),
      .walk_valid_o(walk_valid_o),
      .walk_o      (walk_o),
      .walk_clear_o(walk_clear),
      .idle_o      (idle_o)
  );

  logic pending;  // initializer due or running, no op enters
  assign pending = u_cq.init_waiting || u_cq.init_busy;

  // ---------------------------------------------------------------------------
  // ACCEPTED OP
  // ---------------------------------------------------------------------------
  logic take;
  hn_cq_op_t op;
  logic page_take;

  always_comb begin
    take = 1'b0;
    op = '0;
    for (int i = 0; i < int'(CqInputs); i++) begin
      if (in_valid[i] && op_ready_o[i]) begin
        take = 1'b1;
        op = in_op[i];
      end
    end
  end

  assign page_take = in_valid[InPage] && op_ready_o[InPage];

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  function automatic logic [QCntW-1:0] occupied_of(hn_fv_cq_state_t s);
    return (s.tail >= s.head) ? QCntW'(s.tail) - QCntW'(s.head) :
        QCntW'(s.tail) + s.size - QCntW'(s.head);
  endfunction

  // Outcome of an op on a queue in state s with walk w
  function automatic hn_fv_cql_expect_t cq_expect(hn_cq_op_t op, hn_fv_cq_state_t s,
                                                  hn_fv_walk_state_t w, logic wide,
                                                  logic [3:0] mps, logic [HostAddrW-1:0] key,
                                                  logic epoch);
    hn_fv_cql_expect_t x;
    hn_fv_cq_expect_t e;
    hn_walk_tag_t tag;
    logic [QCntW-1:0] occupied;
    logic [QCntW-1:0] room;
    logic [QCntW-1:0] head_move;
    logic [QCntW-1:0] grant;
    logic listed;
    logic [QIdxW-1:0] last;
    logic [QIdxW-1:0] tail_page;
    occupied = occupied_of(s);
    room = s.size - 1'b1 - occupied - s.reserved;
    head_move = (QCntW'(op.value) >= QCntW'(s.head)) ? QCntW'(op.value) - QCntW'(s.head) :
        QCntW'(op.value) + s.size - QCntW'(s.head);
    grant = (op.value < room) ? op.value : room;
    listed = s.valid && w.list;
    last = last_of(s.size, w.wide, mps);
    tail_page = page_of(s.tail, w.wide, mps);
    tag = hn_walk_tag_t'(op.value[$bits(hn_walk_tag_t)-1:0]);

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

    x = '0;
    x.walk = w;
    x.wide = wide;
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
        e.ok = s.valid && ((op.qid == '0) ? (occupied + 1'b1 < s.size) : (s.reserved != '0)) &&
            (!listed || page_known(w, tail_page, last));
        e.index = s.tail;
        e.phase = s.phase;
        if (listed) x.addr = slot_addr(w, s.tail, mps, key);
        x.read = listed && e.ok && !(w.cur_ok && (tail_page == w.cur_page)) && !w.busy;
        x.read_addr = list_entry(w.base, w.walk);
        x.read_gen = w.gen;
      end
      CqOpCreate: begin
        e.ok = 1'b1;
        x.read = !op.create.pc;
        x.read_addr = op.create.base;
        x.read_gen = w.gen + 1'b1;
      end
      CqOpPage: begin
        x.live = listed && (tag.epoch == epoch) && (tag.gen == w.gen);
        e.ok = x.live && !tag.err;
        x.read = e.ok && !w.cur_ok && (last != '0);
        x.read_addr = list_entry(w.base, after(w.walk, last));
        x.read_gen = w.gen;
      end
      CqOpDelete: begin
        e.ok = s.valid;
        e.count = QCntW'(listed && w.busy);
      end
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
    x.cq = e;
    return x;
  endfunction

  // Queue state after the op
  function automatic hn_fv_cq_state_t cq_next(hn_cq_op_t op, hn_fv_cql_expect_t x);
    hn_fv_cq_state_t n;
    hn_fv_cq_state_t s;
    hn_fv_cq_expect_t e;
    logic [QIdxW-1:0] tail_next;
    e = x.cq;
    s = before_of(x);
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
      CqOpDelete: if (e.count == '0) n.valid = 1'b0;
      CqOpBind: if (s.valid) n.bound = s.bound + 1'b1;
      CqOpUnbind: if (s.valid) n.bound = s.bound - 1'b1;
      default: ;
    endcase
    return n;
  endfunction

  // Walk after the op: a post into the next page makes it the current one
  // and reads ahead, and an answer fills the current page first, then the
  // next one.
  function automatic hn_fv_walk_state_t walk_next(hn_cq_op_t op, hn_fv_cql_expect_t x,
                                                  logic [3:0] mps);
    hn_fv_walk_state_t w;
    hn_fv_walk_state_t n;
    hn_walk_tag_t tag;
    logic [QIdxW-1:0] last;
    w = x.walk;
    n = w;
    tag = hn_walk_tag_t'(op.value[$bits(hn_walk_tag_t)-1:0]);
    last = last_of(x.cq.size, w.wide, mps);
    unique case (op.kind)
      CqOpCreate: begin
        n.list = !op.create.pc;
        if (!op.create.pc) begin
          n.wide = x.wide;
          n.base = op.create.base;
          n.gen = w.gen + 1'b1;
          n.busy = 1'b1;
          n.cur_ok = 1'b0;
          n.next_ok = 1'b0;
          n.cur_page = '0;
          n.walk = '0;
          n.failed = 1'b0;
        end
      end
      CqOpPost: begin
        if (x.cq.ok && x.cq.qvalid && w.list && !(w.cur_ok && (page_of(x.cq.tail, w.wide, mps) == w.cur_page))) begin
          n.cur_page = page_of(x.cq.tail, w.wide, mps);
          n.next_ok = 1'b0;
          n.busy = 1'b1;
        end
      end
      CqOpPage: begin
        if (x.live) begin
          if (tag.err) begin
            n.busy = 1'b0;
            n.failed = 1'b1;
          end else begin
            if (!w.cur_ok) begin
              n.cur_ok = 1'b1;
              n.cur_page = w.walk;
            end else begin
              n.next_ok = 1'b1;
            end
            n.walk = after(w.walk, last);
            n.busy = !w.cur_ok && (last != '0);
          end
        end
      end
      default: ;
    endcase
    return n;
  endfunction

  // Ops a client may send to a queue in state s. A list CQ is an I/O CQ
  // whose list starts on a page boundary, as Create checks PRP1.
  function automatic logic cq_legal(hn_cq_op_t op, hn_fv_cq_state_t s, logic [3:0] mps);
    unique case (op.kind)
      CqOpHead: return op.value[QCntW-1:QIdxW] == '0;
      CqOpReserve: return s.valid && (op.qid != '0) && (op.value != '0) &&
          (op.value <= QCntW'(MaxBatch));
      CqOpUnreserve: return s.valid && (op.qid != '0) && (op.value <= s.reserved);
      CqOpPost: return s.valid && ((op.qid == '0) || (s.reserved != '0));
      CqOpCreate: return !s.valid && (op.create.qsize != '0) &&
          (op.create.pc || ((op.qid != '0) && ((op.create.base & page_mask(mps)) == '0)));
      CqOpDelete: return s.valid && (s.bound == '0) && (s.reserved == '0);
      CqOpBind: return s.valid && (32'(s.bound) < NumQueues - 1);
      CqOpUnbind: return s.valid && (s.bound != '0);
      CqOpQuery: return 1'b1;
      CqOpPage: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Bounds every created queue keeps
  function automatic logic cq_sane(hn_fv_cq_state_t s, logic admin);
    return !s.valid || ((DiffW'(occupied_of(s)) + DiffW'(s.reserved) < DiffW'(s.size)) &&
                        (!admin || (s.reserved == '0)) &&
                        (s.head < s.size) && (s.tail < s.size) && (s.size > QCntW'(1)) &&
                        (32'(s.bound) < NumQueues));
  endfunction

  // Bounds of a walk: pages in the queue, the read position one page past
  // the pages held, the next page only after the current one, and the tail
  // in the current page or the one after it
  function automatic logic walk_sane(hn_fv_walk_state_t w, hn_fv_cq_state_t s, logic admin,
                                     logic [3:0] mps);
    logic [QIdxW-1:0] last;
    last = last_of(s.size, w.wide, mps);
    return !s.valid || !w.list ||
        (!admin && ((w.base & page_mask(mps)) == '0) &&
         (w.cur_page <= last) && (w.walk <= last) &&
         (!w.next_ok || (w.cur_ok && !w.busy)) &&
         (!w.failed || (!w.busy && !w.next_ok)) &&
         (!(w.busy && !w.cur_ok) || ((w.walk == w.cur_page) && (w.cur_page == '0))) &&
         (!(w.busy && w.cur_ok) || (w.walk == after(w.cur_page, last))) &&
         (!(w.next_ok) || (w.walk == after(after(w.cur_page, last), last))) &&
         ((w.cur_page == page_of(s.tail, w.wide, mps)) ||
          (after(w.cur_page, last) == page_of(s.tail, w.wide, mps))) &&
         (!w.cur_ok || w.busy || w.failed || w.next_ok || (last == '0)) &&
         (w.cur_ok || w.busy || w.failed));
  endfunction

  // A live answer reaches a busy walk and carries the pointer of the entry
  // that walk reads, unless the read failed
  function automatic logic answer_legal(hn_cq_op_t op, hn_fv_cql_expect_t x,
                                        logic [HostAddrW-1:0] key);
    hn_walk_tag_t tag;
    tag = hn_walk_tag_t'(op.value[$bits(hn_walk_tag_t)-1:0]);
    return !x.live || (x.walk.busy && (tag.err ||
        (op.page == list_content(key, list_entry(x.walk.base, x.walk.walk)))));
  endfunction

  function automatic hn_fv_cq_state_t before_of(hn_fv_cql_expect_t x);
    hn_fv_cq_state_t s;
    s.valid = x.cq.qvalid;
    s.size = x.cq.size;
    s.head = x.cq.head;
    s.tail = x.cq.tail;
    s.phase = x.cq.tail_phase;
    s.reserved = x.cq.reserved;
    s.bound = x.cq.bound;
    return s;
  endfunction

  // Walk words of the pipe against the model walk of a queue in state s
  function automatic logic walk_match(hn_walk_t ram, hn_walk_flags_t flags, hn_fv_walk_state_t w,
                                      hn_fv_cq_state_t s, logic [3:0] mps,
                                      logic [HostAddrW-1:0] key);
    logic [QIdxW-1:0] last;
    last = last_of(s.size, w.wide, mps);
    return (flags.gen == w.gen) &&
        (!s.valid || !w.list ||
         ((flags.busy == w.busy) && (flags.cur_ok == w.cur_ok) && (flags.next_ok == w.next_ok) &&
          (ram.walk == w.walk) && (ram.cur_page == w.cur_page) &&
          (ram.entry == list_entry(w.base, w.walk)) &&
          (!w.cur_ok || (ram.cur == list_content(key, list_entry(w.base, w.cur_page)))) &&
          (!w.next_ok || (ram.next == list_content(key, list_entry(w.base, after(w.cur_page, last)))))));
  endfunction

  logic first_q = 1'b1;
  logic epoch_q;
  hn_fv_cq_state_t model_q[NumQueues];
  hn_fv_walk_state_t mwalk_q[NumQueues];

  always_ff @(posedge clk_i) first_q <= 1'b0;

  hn_fv_cq_state_t m_state;
  hn_fv_walk_state_t m_walk;
  hn_fv_cql_expect_t expect_d;

  always_comb begin
    m_state = model_q[op.qid];
    m_walk = mwalk_q[op.qid];
    expect_d = cq_expect(op, m_state, m_walk, (op.qid != '0) && (iocqes_i == 4'd5), mps_i, key_i,
                         epoch_q);
    expect_d.cq.valid = take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
      for (int q = 0; q < NumQueues; q++) begin
        model_q[q] <= '0;
        mwalk_q[q] <= '0;
      end
    end else begin
      if (walk_clear) epoch_q <= !epoch_q;
      if (clear_i) begin
        for (int q = 0; q < NumQueues; q++) begin
          model_q[q].valid <= 1'b0;
          mwalk_q[q] <= '0;
        end
      end else if (take) begin
        model_q[op.qid] <= cq_next(op, expect_d);
        mwalk_q[op.qid] <= walk_next(op, expect_d, mps_i);
      end
    end
  end

  hn_fv_cql_expect_t expect_q[Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Latency; s++) expect_q[s] <= '0;
    end else begin
      expect_q[0] <= expect_d;
      for (int s = 1; s < Latency; s++) expect_q[s] <= expect_q[s-1];
    end
  end

  hn_fv_cql_expect_t at_rsp;
  assign at_rsp = expect_q[Latency-1];

  // Reads the host holds. A read sent in the cycle of a controller reset
  // still carries the epoch before it.
  logic [NumReads-1:0] read_free;
  logic [ReadIdxW-1:0] read_slot;
  logic read_room;

  always_comb begin
    read_room = 1'b0;
    read_slot = '0;
    for (int r = NumReads - 1; r >= 0; r--) begin
      read_free[r] = !reads_q[r].valid;
      if (read_free[r]) begin
        read_room = 1'b1;
        read_slot = ReadIdxW'(r);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumReads; r++) reads_q[r] <= '0;
    end else begin
      if (page_take) reads_q[answer_i].valid <= 1'b0;
      if (walk_valid_o) begin
        reads_q[read_slot] <= '{valid: 1'b1, qid: walk_o.qid, tag: walk_o.tag, addr: walk_o.addr};
      end
    end
  end

  // Reads counted by epoch, and live reads of each queue
  logic [ReadCntW-1:0] old_reads;
  logic [ReadCntW-1:0] new_reads;
  logic b_page_new;
  logic s_page_new;
  logic c_page_new;

  always_comb begin
    old_reads = '0;
    new_reads = '0;
    for (int r = 0; r < NumReads; r++) begin
      if (reads_q[r].valid && (reads_q[r].tag.epoch != epoch_q)) old_reads += 1'b1;
      if (reads_q[r].valid && (reads_q[r].tag.epoch == epoch_q)) new_reads += 1'b1;
    end
  end

  hn_walk_tag_t b_page_tag;
  hn_walk_tag_t s_page_tag;
  hn_walk_tag_t c_page_tag;

  assign b_page_tag = hn_walk_tag_t'(u_cq.b_op_q.value[3:0]);
  assign s_page_tag = hn_walk_tag_t'(u_cq.s_op_q.value[3:0]);
  assign c_page_tag = hn_walk_tag_t'(u_cq.c_op_q.value[3:0]);
  assign b_page_new = u_cq.b_valid_q && (u_cq.b_op_q.kind == CqOpPage) &&
      (b_page_tag.epoch == epoch_q);
  assign s_page_new = u_cq.s_valid_q && (u_cq.s_op_q.kind == CqOpPage) &&
      (s_page_tag.epoch == epoch_q);
  assign c_page_new = u_cq.c_valid_q && (u_cq.c_op_q.kind == CqOpPage) &&
      (c_page_tag.epoch == epoch_q);

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  `HN_FV_ASSUME(reset_first_m, !first_q || !rst_ni)
  `HN_FV_ASSUME(reset_once_m, first_q || !$past(rst_ni) || rst_ni)
  `HN_FV_ASSUME(clear_pulse_m, first_q || !$past(clear_i) || !clear_i)
  `HN_FV_ASSUME(clear_quiet_m, !clear_i || ((op_valid_i == '0) && !answer_valid_i))
  `HN_FV_ASSUME(key_fixed_m, first_q || (key_i == $past(key_i)))

  // The page size is one of 4 KiB to 64 KiB and is changed only while no
  // queue exists and the pipe is empty, as CC.MPS is written while disabled
  logic quiet;
  always_comb begin
    quiet = !u_cq.b_valid_q && !u_cq.s_valid_q && !u_cq.c_valid_q && !take;
    for (int q = 0; q < NumQueues; q++) quiet &= !model_q[q].valid;
  end
  `HN_FV_ASSUME(mps_range_m, mps_i <= 4'd4)
  `HN_FV_ASSUME(mps_fixed_m, first_q || $past(quiet) || (mps_i == $past(mps_i)))

  for (genvar i = 0; i < CqInputs; i++) begin : g_env
    if (i != InPage) begin : g_client
      `HN_FV_ASSUME(op_stable_m, first_q || !$past(rst_ni && op_valid_i[i] && !op_ready_o[i]) ||
                                 (op_valid_i[i] && (op_i[i] == $past(op_i[i]))))
    end
  end

  // An answer is offered for a read the host holds and stays until taken
  `HN_FV_ASSUME(answer_held_m, !answer_valid_i || reads_q[answer_i].valid)
  `HN_FV_ASSUME(answer_stable_m, first_q || !$past(rst_ni && answer_valid_i && !op_ready_o[InPage]) ||
                                 (answer_valid_i && (answer_i == $past(answer_i)) &&
                                  (answer_err_i == $past(answer_err_i))))

  // The reset controller clears only an idle pipe, and it waits for every
  // host read, so reads from before the last reset have all been answered
  // before the next, and the pipe takes them before a list CQ is created
  // again
  `HN_FV_ASSUME(clear_idle_m, !clear_i || !pending)
  `HN_FV_ASSUME(clear_reads_m, !clear_i || (old_reads == '0))
  `HN_FV_ASSUME(old_reads_m, !take || (op.kind != CqOpCreate) || op.create.pc ||
                             (old_reads == '0))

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
                                                    (op_i[CqClRst].qid == '0) &&
                                                    op_i[CqClRst].create.pc))
  `HN_FV_ASSUME(db_ops_m, !op_valid_i[InDoorbell] || ((op_i[InDoorbell].src == SrcRegs) &&
                                                      (op_i[InDoorbell].kind == CqOpHead) &&
                                                      (op_i[InDoorbell].value[QCntW-1:QIdxW] == '0)))

  `HN_FV_ASSUME(legal_m, !take || cq_legal(op, m_state, mps_i))

  // The cover search keeps to CQ 1 with small queues and zeroes the fields
  // that no cover reads
`ifdef HN_FV_COVER_SIZES
  for (genvar i = 0; i < CqInputs; i++) begin : g_cover_env
    if (i != InPage) begin : g_client
      `HN_FV_ASSUME(cover_narrow_m, !op_valid_i[i] || (i == CqClRst) ||
                                    ((op_i[i].qid == QidW'(1)) && (op_i[i].tag == '0) &&
                                     (op_i[i].page == '0) && (op_i[i].create.qsize < QSizeW'(4))))
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  `HN_FV_PROVE(1, one_rsp_a, !rst_ni || (rsp_valid_o == at_rsp.cq.valid))
  `HN_FV_PROVE(1, rsp_order_a, !rst_ni || !rsp_valid_o ||
                               ((rsp_o.kind == at_rsp.cq.kind) && (rsp_o.src == at_rsp.cq.src) &&
                                (rsp_o.qid == at_rsp.cq.qid) && (rsp_o.tag == at_rsp.cq.tag)))
  `HN_FV_PROVE(1, post_room_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpPost) || !rsp_o.ok ||
                               (at_rsp.cq.occupied + 1'b1 < at_rsp.cq.size))
  `HN_FV_PROVE(1, post_grant_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpPost) ||
                                (rsp_o.ok == at_rsp.cq.ok))
  `HN_FV_PROVE(1, post_phase_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpPost) || !rsp_o.ok ||
                                ((rsp_o.index == at_rsp.cq.index) &&
                                 (rsp_o.phase == at_rsp.cq.phase)))
  `HN_FV_PROVE(6, head_check_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpHead) ||
                                (rsp_o.ok == at_rsp.cq.ok))
  `HN_FV_PROVE(6, reserve_grant_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpReserve) ||
                                   ((rsp_o.ok == at_rsp.cq.ok) && (rsp_o.count == at_rsp.cq.count)))
  `HN_FV_PROVE(6, unreserve_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpUnreserve) ||
                               ((rsp_o.ok == at_rsp.cq.ok) && (rsp_o.count == at_rsp.cq.count)))
  `HN_FV_PROVE(6, bound_count_a, !rst_ni || !rsp_valid_o ||
                                 !((rsp_o.kind == CqOpBind) || (rsp_o.kind == CqOpUnbind) ||
                                   (rsp_o.kind == CqOpQuery)) ||
                                 ((rsp_o.ok == at_rsp.cq.ok) && (rsp_o.count == at_rsp.cq.count)))

  // A post to a list CQ is written into the page that the list names for
  // its slot
  `HN_FV_PROVE(1, list_post_addr_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpPost) ||
                                    !rsp_o.ok || !at_rsp.walk.list || !at_rsp.cq.qvalid ||
                                    (rsp_o.addr == at_rsp.addr))

  // A Delete is refused, and the CQ kept, while its list read is out
  `HN_FV_PROVE(1, delete_wait_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpDelete) ||
                                 ((rsp_o.ok == at_rsp.cq.ok) && (rsp_o.count == at_rsp.cq.count)))

  // A page answer wakes posts exactly when it fills a page of its own walk
  `HN_FV_PROVE(1, page_wake_a, !rst_ni || !rsp_valid_o || (rsp_o.kind != CqOpPage) ||
                               (rsp_o.ok == at_rsp.cq.ok))

  // List reads: one for each op that must send one, of the entry of the
  // page that the walk needs
  `HN_FV_PROVE(2, list_read_a, !rst_ni || (walk_valid_o == (at_rsp.cq.valid && at_rsp.read)))
  `HN_FV_PROVE(2, list_read_addr_a, !rst_ni || !walk_valid_o ||
                                    ((walk_o.qid == at_rsp.cq.qid) &&
                                     (walk_o.addr == at_rsp.read_addr) &&
                                     (walk_o.tag.gen == at_rsp.read_gen) && !walk_o.tag.err &&
                                     (walk_o.tag.epoch == epoch_q) && !walk_o.cmb))
  `HN_FV_PROVE(2, read_room_a, !rst_ni || !walk_valid_o || read_room)

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  logic b_valid;
  hn_cq_op_t b_op;
  logic s_valid;
  hn_cq_op_t s_op;
  logic c_valid;
  hn_cq_op_t c_op;
  hn_cq_cfg_t cfg_mem[NumQueues];
  hn_cq_ptr_t ptr_mem[NumQueues];
  hn_walk_t walk_mem[NumQueues];
  hn_walk_flags_t flags_mem[NumQueues];

  assign b_valid = u_cq.b_valid_q;
  assign b_op = u_cq.b_op_q;
  assign s_valid = u_cq.s_valid_q;
  assign s_op = u_cq.s_op_q;
  assign c_valid = u_cq.c_valid_q;
  assign c_op = u_cq.c_op_q;
  for (genvar q = 0; q < NumQueues; q++) begin : g_mem
    assign cfg_mem[q] = u_cq.u_cfg_ram.g_flops.g_memory.mem_q[q];
    assign ptr_mem[q] = u_cq.u_ptr_ram.g_flops.g_memory.mem_q[q];
    assign {walk_mem[q], flags_mem[q]} = u_cq.g_walk.u_walk.u_walk_ram.g_flops.g_memory.mem_q[q];
  end

  // Walks in flight and the room the pick keeps for them
  logic [WalkCntW-1:0] walks;
  logic b_starts;
  logic s_starts;
  logic c_starts;
  assign walks = u_cq.g_walk.u_walk.walks_q;
  assign b_starts = b_valid && expect_q[0].read && (b_op.kind != CqOpPage);
  assign s_starts = s_valid && expect_q[1].read && (s_op.kind != CqOpPage);
  assign c_starts = c_valid && expect_q[2].read && (c_op.kind != CqOpPage);

  logic [NumQueues-1:0] list_valid;
  always_comb begin
    for (int q = 0; q < NumQueues; q++) list_valid[q] = model_q[q].valid && mwalk_q[q].list;
  end

  `HN_FV_PROVE(2, inv_epoch_a, !rst_ni || (u_cq.g_walk.u_walk.epoch_q == epoch_q))
  `HN_FV_PROVE(2, inv_walks_a, !rst_ni || (32'(walks) == 32'(new_reads) +
                                           32'(u_cq.g_walk.u_walk.req_valid_q) +
                                           32'(b_page_new) + 32'(s_page_new) + 32'(c_page_new)))
  `HN_FV_PROVE(2, inv_walks_room_a, !rst_ni || (32'(walks) + 32'(b_starts) + 32'(s_starts) +
                                                32'(c_starts) <= MaxWalks))
  `HN_FV_PROVE(2, inv_req_a, !rst_ni || !u_cq.g_walk.u_walk.req_valid_q ||
                             (u_cq.g_walk.u_walk.req_q.tag.epoch == epoch_q))
  `HN_FV_PROVE(2, inv_old_reads_a, !rst_ni || (old_reads == '0) ||
                                   ((new_reads == '0) && !u_cq.g_walk.u_walk.req_valid_q &&
                                    (walks == '0) && !b_page_new && !s_page_new && !c_page_new &&
                                    !b_starts && !s_starts && !c_starts && (list_valid == '0)))
  `HN_FV_PROVE(2, inv_old_pending_a, !rst_ni || !u_cq.init_waiting || (old_reads == '0))
  // Every list read of the current epoch belongs to the walk of its queue as
  // it stands, so no create of a list CQ meets a read that is still held
  logic [NumQueues-1:0] stray_read;
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      stray_read[q] = u_cq.g_walk.u_walk.req_valid_q && (walk_o.qid == QidW'(q)) &&
          (walk_o.tag.epoch == epoch_q) && !(list_valid[q] && (walk_o.tag.gen == mwalk_q[q].gen));
      for (int r = 0; r < NumReads; r++) begin
        if (reads_q[r].valid && (reads_q[r].qid == QidW'(q)) && (reads_q[r].tag.epoch == epoch_q) &&
            !(list_valid[q] && (reads_q[r].tag.gen == mwalk_q[q].gen))) begin
          stray_read[q] = 1'b1;
        end
      end
    end
  end
  `HN_FV_PROVE(2, inv_no_stray_a, !rst_ni || u_cq.init_waiting || (stray_read == '0))
  `HN_FV_PROVE(2, inv_no_err_a, !rst_ni || !u_cq.g_walk.u_walk.req_valid_q ||
                                !u_cq.g_walk.u_walk.req_q.tag.err)

  `HN_FV_PROVE(3, inv_last_a, !rst_ni || (32'(u_cq.u_pick.last_q) < CqInputs))

  localparam int unsigned RamGroup = 10;
  localparam int unsigned ModelGroup = 20;
  localparam int unsigned WalkGroup = 30;

  if ((`HN_FV_GROUP != 0) && (NumQueues != 4)) begin : g_group_check
    $error("the proof groups are listed for 4 queues");
  end

  logic [NumQueues-1:0] rule;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic in_b;
    logic in_s;
    logic in_c;
    hn_fv_cq_state_t ram_state;
    hn_fv_walk_state_t ram_walk;
    logic [QCntW-1:0] ram_occupied;
    logic [ReadCntW+1:0] live;  // live reads owed to the walk, sent or still to send
    logic live_addr_ok;

    assign in_b = b_valid && (b_op.qid == QidW'(q));
    assign in_s = s_valid && (s_op.qid == QidW'(q));
    assign in_c = c_valid && (c_op.qid == QidW'(q));
    assign ram_state = in_c ? before_of(expect_q[2]) : in_s ? before_of(expect_q[1]) :
        in_b ? before_of(expect_q[0]) : model_q[q];
    assign ram_walk = in_c ? expect_q[2].walk : in_s ? expect_q[1].walk :
        in_b ? expect_q[0].walk : mwalk_q[q];
    assign ram_occupied = (ptr_mem[q].tail >= ptr_mem[q].head) ?
        QCntW'(ptr_mem[q].tail) - QCntW'(ptr_mem[q].head) :
        QCntW'(ptr_mem[q].tail) + QCntW'(cfg_mem[q].qsize) + 1'b1 - QCntW'(ptr_mem[q].head);
    assign rule[q] = (DiffW'(ram_occupied) + DiffW'(ptr_mem[q].reserved) <=
                      DiffW'(cfg_mem[q].qsize));

    always_comb begin
      live = '0;
      live_addr_ok = 1'b1;
      for (int r = 0; r < NumReads; r++) begin
        if (reads_q[r].valid && (reads_q[r].qid == QidW'(q)) && (reads_q[r].tag.epoch == epoch_q) &&
            (reads_q[r].tag.gen == mwalk_q[q].gen)) begin
          live += 1'b1;
          if ((reads_q[r].addr != list_entry(mwalk_q[q].base, mwalk_q[q].walk)) ||
              reads_q[r].tag.err) live_addr_ok = 1'b0;
        end
      end
      if (u_cq.g_walk.u_walk.req_valid_q && (walk_o.qid == QidW'(q)) &&
          (walk_o.tag.gen == mwalk_q[q].gen)) begin
        live += 1'b1;
        if (walk_o.addr != list_entry(mwalk_q[q].base, mwalk_q[q].walk)) live_addr_ok = 1'b0;
      end
      if (in_b && expect_q[0].read) live += 1'b1;
      if (in_s && expect_q[1].read) live += 1'b1;
      if (in_c && expect_q[2].read) live += 1'b1;
    end

    `HN_FV_PROVE(RamGroup + q, reserve_rule_a, !rst_ni || pending || !u_cq.valid_q[q] || rule[q])

    `HN_FV_PROVE(ModelGroup + q, inv_valid_a, !rst_ni || pending ||
                                              (u_cq.valid_q[q] == ram_state.valid))
    `HN_FV_PROVE(RamGroup + q, inv_ram_a, !rst_ni || !ram_state.valid ||
                               ((QCntW'(cfg_mem[q].qsize) + 1'b1 == ram_state.size) &&
                                (ptr_mem[q].head == ram_state.head) &&
                                (ptr_mem[q].tail == ram_state.tail) &&
                                (ptr_mem[q].phase == ram_state.phase) &&
                                (ptr_mem[q].reserved == ram_state.reserved) &&
                                (BoundCntW'(ptr_mem[q].bound) == ram_state.bound) &&
                                (cfg_mem[q].pc == !ram_walk.list) &&
                                (!ram_walk.list || ((cfg_mem[q].wide == ram_walk.wide) &&
                                                    (cfg_mem[q].base == ram_walk.base)))))
    `HN_FV_PROVE(ModelGroup + q, inv_pending_a, !rst_ni || !pending ||
                                                (!model_q[q].valid && (mwalk_q[q] == '0)))
    `HN_FV_PROVE(ModelGroup + q, inv_model_sane_a, !rst_ni || (cq_sane(model_q[q], q == 0) &&
                                                   walk_sane(mwalk_q[q], model_q[q], q == 0, mps_i)))

    // The walk word holds the model walk. While an initialization is due the
    // model has dropped every queue, but ops in stages B, S and C still read
    // the walks of theirs.
    `HN_FV_PROVE(WalkGroup + q, inv_walk_ram_a, !rst_ni || (pending && !in_b && !in_s && !in_c) ||
                                                walk_match(walk_mem[q], flags_mem[q], ram_walk,
                                                           ram_state, mps_i, key_i))
    `HN_FV_PROVE(WalkGroup + q, inv_walk_init_a, !rst_ni || !u_cq.init_busy ||
                                                 (32'(u_cq.init_idx) <= q) ||
                                                 ((walk_mem[q] == '0) && (flags_mem[q] == '0)))
    // A busy list CQ is owed exactly one read, of the entry its walk reads
    `HN_FV_PROVE(WalkGroup + q, inv_live_a, !rst_ni || pending || !model_q[q].valid ||
                                            !mwalk_q[q].list ||
                                            ((32'(live) == (mwalk_q[q].busy ? 1 : 0)) &&
                                             live_addr_ok))

    // The page of the tail is held or being read unless a read failed, so a
    // post refused for its page is woken by an answer
    `HN_FV_PROVE(WalkGroup + q, list_read_owed_a, !rst_ni || !model_q[q].valid ||
                                                  !mwalk_q[q].list || mwalk_q[q].failed ||
                                                  mwalk_q[q].busy ||
                                                  page_known(mwalk_q[q],
                                                             page_of(model_q[q].tail,
                                                                     mwalk_q[q].wide, mps_i),
                                                             last_of(model_q[q].size,
                                                                     mwalk_q[q].wide, mps_i)))
  end

  // Stage B. An op of the same queue may be in stage C, and the state of
  // stage B follows from it.
  logic b_after_c;
  assign b_after_c = b_valid && c_valid && (b_op.qid == c_op.qid);

  `HN_FV_PROVE(3, inv_b_read_a, !rst_ni || !b_valid ||
                                ((u_cq.b_cfg == cfg_mem[b_op.qid]) &&
                                 (u_cq.b_ptr == ptr_mem[b_op.qid])))
  `HN_FV_PROVE(5, inv_b_expect_a, !rst_ni || (b_valid ?
                                  (expect_q[0] == cq_expect(b_op, before_of(expect_q[0]),
                                                            expect_q[0].walk, expect_q[0].wide,
                                                            mps_i, key_i, epoch_q)) &&
                                  (expect_q[0].wide == u_cq.b_wide_q) :
                                  !expect_q[0].cq.valid))
  `HN_FV_PROVE(5, inv_b_legal_a, !rst_ni || !b_valid ||
                                 (cq_legal(b_op, before_of(expect_q[0]), mps_i) &&
                                  cq_sane(before_of(expect_q[0]), b_op.qid == '0) &&
                                  walk_sane(expect_q[0].walk, before_of(expect_q[0]),
                                            b_op.qid == '0, mps_i) &&
                                  answer_legal(b_op, expect_q[0], key_i)))
  `HN_FV_PROVE(5, inv_b_model_a, !rst_ni || pending || !b_valid ||
                                 ((model_q[b_op.qid] == cq_next(b_op, expect_q[0])) &&
                                  (mwalk_q[b_op.qid] == walk_next(b_op, expect_q[0], mps_i))))
  `HN_FV_PROVE(15, inv_b_after_c_a, !rst_ni || !b_after_c ||
                                   ((before_of(expect_q[0]) == cq_next(c_op, expect_q[2])) &&
                                    (expect_q[0].walk == walk_next(c_op, expect_q[2], mps_i))))
  `HN_FV_PROVE(3, inv_b_s_apart_a, !rst_ni || !b_valid || !s_valid || (b_op.qid != s_op.qid))
  `HN_FV_PROVE(3, inv_b_valid_a, !rst_ni || !b_valid || b_after_c ||
                                 (expect_q[0].cq.qvalid == u_cq.valid_q[b_op.qid]))

  // Stage S
  `HN_FV_PROVE(14, inv_s_read_a, !rst_ni || !s_valid ||
                                ((u_cq.s_cfg == cfg_mem[s_op.qid]) &&
                                 (u_cq.s_ptr == ptr_mem[s_op.qid])))
  `HN_FV_PROVE(14, inv_s_walk_a, !rst_ni || !s_valid ||
                                ((u_cq.s_walk == walk_mem[s_op.qid]) &&
                                 (u_cq.s_wflags == flags_mem[s_op.qid])))
  `HN_FV_PROVE(15, inv_s_expect_a, !rst_ni || (s_valid ?
                                  (expect_q[1] == cq_expect(s_op, before_of(expect_q[1]),
                                                            expect_q[1].walk, expect_q[1].wide,
                                                            mps_i, key_i, epoch_q)) &&
                                  (expect_q[1].wide == u_cq.s_wide_q) :
                                  !expect_q[1].cq.valid))
  `HN_FV_PROVE(15, inv_s_legal_a, !rst_ni || !s_valid ||
                                 (cq_legal(s_op, before_of(expect_q[1]), mps_i) &&
                                  cq_sane(before_of(expect_q[1]), s_op.qid == '0) &&
                                  walk_sane(expect_q[1].walk, before_of(expect_q[1]),
                                            s_op.qid == '0, mps_i) &&
                                  answer_legal(s_op, expect_q[1], key_i)))
  `HN_FV_PROVE(15, inv_s_model_a, !rst_ni || pending || !s_valid ||
                                 ((model_q[s_op.qid] == cq_next(s_op, expect_q[1])) &&
                                  (mwalk_q[s_op.qid] == walk_next(s_op, expect_q[1], mps_i))))
  `HN_FV_PROVE(14, inv_s_c_apart_a, !rst_ni || !s_valid || !c_valid || (s_op.qid != c_op.qid))
  `HN_FV_PROVE(14, inv_s_valid_a, !rst_ni || !s_valid || (expect_q[1].cq.qvalid ==
                                                         u_cq.valid_q[s_op.qid]))

  // Stage C
  hn_walk_view_t c_view;

  hn_qctx_walk_view u_c_view (
      .walk_i       (u_cq.c_walk_q),
      .flags_i      (u_cq.c_wflags_q),
      .pos_i        (u_cq.c_ptr_q.tail),
      .qsize_i      (u_cq.c_cfg_q.qsize),
      .entry_shift_i(u_cq.c_cfg_q.wide ? 3'd1 : 3'd0),
      .mps_i        (mps_i),
      .view_o       (c_view)
  );

  `HN_FV_PROVE(4, inv_c_read_a, !rst_ni || !c_valid ||
                                ((u_cq.c_cfg_q == cfg_mem[c_op.qid]) &&
                                 (u_cq.c_ptr_q == ptr_mem[c_op.qid]) &&
                                 (u_cq.c_walk_q == walk_mem[c_op.qid]) &&
                                 (u_cq.c_wflags_q == flags_mem[c_op.qid])))
  `HN_FV_PROVE(4, inv_c_expect_a, !rst_ni || (c_valid ?
                                  (expect_q[2] == cq_expect(c_op, before_of(expect_q[2]),
                                                            expect_q[2].walk, expect_q[2].wide,
                                                            mps_i, key_i, epoch_q)) &&
                                  (expect_q[2].wide == u_cq.c_wide_q) :
                                  !expect_q[2].cq.valid))
  `HN_FV_PROVE(4, inv_c_legal_a, !rst_ni || !c_valid ||
                                 (cq_legal(c_op, before_of(expect_q[2]), mps_i) &&
                                  cq_sane(before_of(expect_q[2]), c_op.qid == '0) &&
                                  walk_sane(expect_q[2].walk, before_of(expect_q[2]),
                                            c_op.qid == '0, mps_i) &&
                                  answer_legal(c_op, expect_q[2], key_i)))
  `HN_FV_PROVE(4, inv_c_model_a, !rst_ni || pending || !c_valid || b_after_c ||
                                 ((model_q[c_op.qid] == cq_next(c_op, expect_q[2])) &&
                                  (mwalk_q[c_op.qid] == walk_next(c_op, expect_q[2], mps_i))))
  `HN_FV_PROVE(4, inv_c_valid_a, !rst_ni || !c_valid ||
                                 ((u_cq.c_qvalid_q == expect_q[2].cq.qvalid) &&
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
                                 (u_cq.c_list_q == !u_cq.c_cfg_q.pc) &&
                                 (u_cq.c_view_q == c_view)))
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

  // The write stage leaves the model's state after its op
  hn_fv_cq_state_t c_after;
  hn_fv_walk_state_t c_walk_after;
  hn_fv_cq_state_t c_before;
  hn_walk_t c_walk_word;
  hn_walk_flags_t c_flags_word;

  assign c_after = cq_next(c_op, expect_q[2]);
  assign c_walk_after = walk_next(c_op, expect_q[2], mps_i);
  assign c_before = before_of(expect_q[2]);
  assign c_walk_word = u_cq.g_walk.u_walk.c_we ? u_cq.g_walk.u_walk.c_walk_new : u_cq.c_walk_q;
  assign c_flags_word = u_cq.g_walk.u_walk.c_we ? u_cq.g_walk.u_walk.c_flags_new :
      u_cq.c_wflags_q;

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
                                    (u_cq.c_cfg_new.pc == !c_walk_after.list) &&
                                    (!c_walk_after.list ||
                                     ((u_cq.c_cfg_new.wide == c_walk_after.wide) &&
                                      (u_cq.c_cfg_new.base == c_walk_after.base)))))))
  `HN_FV_PROVE(7, inv_c_walk_write_a, !rst_ni || !c_valid ||
                                      walk_match(c_walk_word, c_flags_word, c_walk_after, c_after,
                                                 mps_i, key_i))
  `HN_FV_PROVE(7, inv_c_walk_read_a, !rst_ni || !c_valid ||
                                     (u_cq.g_walk.u_walk.c_read == expect_q[2].read))

  // A CQ list needs no chain entry, because Create takes a list that starts
  // on a page and a CQ of 65,536 entries of 32 bytes has 512 pages at 4 KiB
  `HN_FV_PROVE(7, list_no_chain_a, !rst_ni || !c_valid || (c_op.kind != CqOpPage) ||
                                   !u_cq.c_page_live || !u_cq.c_view_q.chain)

  `HN_FV_PROVE(3, inv_init_a, !rst_ni || !u_cq.init_busy || ((u_cq.valid_q == '0) && !b_valid &&
                                                           !s_valid && !c_valid))

  // ---------------------------------------------------------------------------
  // REACHABILITY
  // ---------------------------------------------------------------------------
  `HN_FV_COVER(page_fill_c, rst_ni && rsp_valid_o && (rsp_o.kind == CqOpPage) && rsp_o.ok)
  `HN_FV_COVER(list_post_c, rst_ni && rsp_valid_o && (rsp_o.kind == CqOpPost) && rsp_o.ok &&
                            at_rsp.walk.list)
  `HN_FV_COVER(page_wait_c, rst_ni && rsp_valid_o && (rsp_o.kind == CqOpPost) && !rsp_o.ok &&
                            at_rsp.walk.list && at_rsp.cq.qvalid && (at_rsp.cq.reserved != '0))
  `HN_FV_COVER(stale_page_c, rst_ni && rsp_valid_o && (rsp_o.kind == CqOpPage) && !at_rsp.live)
  `HN_FV_COVER(delete_wait_c, rst_ni && rsp_valid_o && (rsp_o.kind == CqOpDelete) &&
                              (rsp_o.count != '0))

  logic unused_bits;
  assign unused_bits = ^{evt_valid, evt, op_valid_i[InPage], op_i[InPage]};

endmodule
