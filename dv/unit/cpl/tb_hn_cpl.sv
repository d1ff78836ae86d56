// Unit testbench of the completion engine with queue pipe, host memory and tracker models.
`timescale 1ns / 1ps
module tb_hn_cpl;
  import hn_pkg::*;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  localparam int NumCq = 4;  // CQ ids 1 to NumCq
  localparam int NumSq = 4;  // SQ ids 1 to NumSq
  localparam int NumTbTags = 24;
  localparam int MaxCqSize = 8;
  localparam int PageEntries = 4;  // entries per queue page of a PRP-list CQ
  localparam int TargetCompletions = 12000;
  localparam int MaxCycles = 1000000;
  localparam int StallLimit = 6000;
  localparam int IdleLatencyLimit = 11;  // with a 5-cycle pipe model
  localparam int FatalTakeLimit = 64;  // cycles an offer may wait in the fatal state

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  hn_ctrl_t ctrl;
  logic req_valid;
  logic req_ready;
  hn_cpl_req_t req;
  logic cq_op_valid;
  logic cq_op_ready;
  hn_cq_op_t cq_op;
  logic cq_rsp_valid;
  hn_cq_rsp_t cq_rsp;
  logic sq_op_valid;
  logic sq_op_ready;
  hn_sq_op_t sq_op;
  logic sq_rsp_valid;
  hn_sq_rsp_t sq_rsp;
  logic aw_valid;
  logic aw_ready;
  hn_ax_t aw;
  logic w_valid;
  logic w_ready;
  hn_w_t w;
  logic b_valid;
  logic b_ready;
  hn_b_t b;
  hn_stamp_t b_stamp;
  logic free_valid;
  logic free_ready;
  logic [TagW-1:0] free_tag;
  logic irq_valid;
  logic irq_ready;
  hn_irq_req_t irq;
  logic fatal;
  logic [TagW:0] page_parked;
  logic idle;

  hn_cpl dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctrl_i        (ctrl),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .cq_op_valid_o (cq_op_valid),
      .cq_op_ready_i (cq_op_ready),
      .cq_op_o       (cq_op),
      .cq_rsp_valid_i(cq_rsp_valid),
      .cq_rsp_i      (cq_rsp),
      .sq_op_valid_o (sq_op_valid),
      .sq_op_ready_i (sq_op_ready),
      .sq_op_o       (sq_op),
      .sq_rsp_valid_i(sq_rsp_valid),
      .sq_rsp_i      (sq_rsp),
      .aw_valid_o    (aw_valid),
      .aw_ready_i    (aw_ready),
      .aw_o          (aw),
      .w_valid_o     (w_valid),
      .w_ready_i     (w_ready),
      .w_o           (w),
      .b_valid_i     (b_valid),
      .b_ready_o     (b_ready),
      .b_i           (b),
      .b_stamp_i     (b_stamp),
      .free_valid_o  (free_valid),
      .free_ready_i  (free_ready),
      .free_tag_o    (free_tag),
      .irq_valid_o   (irq_valid),
      .irq_ready_i   (irq_ready),
      .irq_o         (irq),
      .fatal_o       (fatal),
      .page_parked_o (page_parked),
      .idle_o        (idle)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // MODEL STATE
  // ---------------------------------------------------------------------------
  typedef struct {
    int size;
    int head;
    int tail;
    bit phase;
    bit list;  // PRP list, may miss its next page pointer
    bit page_missing;
    bit wide;
    bit cmb;
    longint base;
    int vector;
    bit ien;
    int host_head;  // host view, moved at its doorbell
  } cq_t;

  typedef struct {
    bit busy;
    int sqid;
    int cqid;
    logic [15:0] cid;
    hn_status_t status;
    logic [31:0] dw0;
    logic [31:0] dw1;
    int sqhd_low;
    bit posted;
    bit written;
    bit bdone;
    bit err;
    bit counted;  // in the tracker's shutdown count
    longint accept_time;
  } tag_t;

  typedef struct {
    int kind;
    int src;
    int qid;
    int tag;
    int value;
    int epoch;
    longint due;
  } pipe_op_t;

  typedef struct {
    bit live;
    int cq;
    int slot;
    bit phase;
    int tag;
  } slot_ref_t;

  typedef struct {
    int id;
    int tag;
    bit live;
    bit err;
    longint due;
  } bwait_t;

  typedef struct {
    int tag;
    longint refuse_time;
  } waiter_t;

  cq_t cqs[NumCq+1];
  tag_t tags[NumTbTags];
  int sq_head[NumSq+1];
  bit slot_written[NumCq+1][MaxCqSize];
  int slot_tag[NumCq+1][MaxCqSize];
  int slot_sqhd[NumCq+1][MaxCqSize];
  int slot_sqid[NumCq+1][MaxCqSize];
  int last_sqhd[NumCq+1][NumSq+1];
  waiter_t waiters[NumCq+1][$];
  slot_ref_t posted_by_addr[longint];
  slot_ref_t old_by_addr[longint];

  pipe_op_t cq_pipe[$];
  pipe_op_t sq_pipe[$];
  pipe_op_t host_events[$];
  hn_ax_t aw_seen[$];
  hn_w_t w_seen[$];
  bwait_t bwait[$];
  int irq_expect[$];  // irq_key() of each owed request
  int retire_expect[NumSq+1];
  int epoch;

  longint cycle;
  longint last_progress;
  int completions;
  int entries_written;
  int refusals;
  int reposts_seen;
  int errors;
  int cq_lat;
  int sq_lat;
  bit traffic_on;
  bit host_on;
  bit inject_err;
  bit err_armed;
  bit allow_old_free;
  bit allow_old_irq;
  bit allow_old_retire;
  bit in_reset;
  longint cq_last_due;
  longint sq_last_due;
  longint lat_start;
  int idle_latency;
  int event_after_tag;  // a host event follows this tag's post into the pipe
  int event_kind;
  int event_value;
  int watch_cq;
  int watch_grants[$];  // tags granted on watch_cq, in pipe order
  string test;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // Vector, IEN and the stamp of the write response, as one key
  function automatic int irq_key(int vector, bit ien, hn_stamp_t stamp);
    return ((vector * 2 + int'(ien)) << StampW) | int'(stamp);
  endfunction

  // A page answer waits as a host event or is in the CQ pipe
  function automatic bit page_event_due();
    foreach (host_events[i]) if (host_events[i].kind == CqOpPage) return 1'b1;
    foreach (cq_pipe[i]) if (cq_pipe[i].kind == CqOpPage) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int entry_bytes(int q);
    return cqs[q].wide ? 32 : 16;
  endfunction

  function automatic void config_cqs(bit simple);
    for (int q = 1; q <= NumCq; q++) begin
      cqs[q].size = simple ? MaxCqSize : $urandom_range(2, MaxCqSize);
      cqs[q].head = 0;
      cqs[q].tail = 0;
      cqs[q].phase = 1'b1;
      cqs[q].list = simple ? 1'b0 : ($urandom_range(0, 1) == 1);
      cqs[q].page_missing = 1'b0;
      cqs[q].wide = simple ? 1'b0 : ($urandom_range(0, 2) == 0);
      cqs[q].cmb = simple ? 1'b0 : (q == NumCq);
      cqs[q].base = 64'h1_0000_0000 + longint'(q) * 64'h1_0000 +
          longint'($urandom_range(0, 7)) * 4096;
      cqs[q].vector = $urandom_range(0, NumVectors - 1);
      cqs[q].ien = simple ? 1'b1 : ($urandom_range(0, 3) != 0);
      cqs[q].host_head = 0;
      for (int s = 0; s < MaxCqSize; s++) begin
        slot_written[q][s] = 1'b0;
        slot_tag[q][s] = -1;
      end
      for (int s = 0; s <= NumSq; s++) last_sqhd[q][s] = 0;
      waiters[q].delete();
    end
  endfunction

  function automatic void clear_models();
    for (int t = 0; t < NumTbTags; t++) tags[t].busy = 1'b0;
    for (int s = 0; s <= NumSq; s++) retire_expect[s] = 0;
    irq_expect.delete();
    posted_by_addr.delete();
    host_events.delete();
  endfunction

  function automatic int pick_free_tag();
    int start;
    start = $urandom_range(0, NumTbTags - 1);
    for (int i = 0; i < NumTbTags; i++) begin
      if (!tags[(start+i)%NumTbTags].busy) return (start + i) % NumTbTags;
    end
    return -1;
  endfunction

  function automatic int busy_tags();
    int n;
    n = 0;
    for (int t = 0; t < NumTbTags; t++) if (tags[t].busy) n++;
    return n;
  endfunction

  // Counted entries accepted and not yet written, the most that can be parked
  function automatic int parkable_tags();
    int n;
    n = 0;
    for (int t = 0; t < NumTbTags; t++) if (tags[t].busy && tags[t].counted && !tags[t].written) n++;
    return n;
  endfunction

  function automatic longint push_due(ref longint last_due, input int lat);
    longint due;
    due = cycle + lat;
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    return due;
  endfunction

  // ---------------------------------------------------------------------------
  // CQ PIPE MODEL
  // ---------------------------------------------------------------------------
  // Ops are answered one a cycle in arrival order. A post is refused when the
  // CQ is full or, for a PRP-list CQ, when the page of its tail is missing.
  function automatic hn_cq_rsp_t cq_process(pipe_op_t op);
    hn_cq_rsp_t r;
    int q;
    r = '0;
    r.kind = hn_cq_op_e'(op.kind);
    r.src = hn_src_e'(op.src);
    r.qid = QidW'(op.qid);
    r.tag = TagW'(op.tag);
    q = op.qid;
    if (op.src != SrcCpl) begin
      // events of the queues before a controller reset change nothing
      r.ok = (op.epoch == epoch);
      if (r.ok && op.kind == CqOpHead) cqs[q].head = op.value;
      else if (r.ok && op.kind == CqOpPage) cqs[q].page_missing = 1'b0;
      return r;
    end
    if (op.epoch != epoch || q < 1 || q > NumCq) begin
      r.ok = 1'b0;
      return r;
    end
    if (((cqs[q].tail + 1) % cqs[q].size == cqs[q].head) || cqs[q].page_missing) begin
      waiter_t wt;
      int found;
      r.ok = 1'b0;
      refusals++;
      found = 0;
      for (int i = 0; i < waiters[q].size(); i++) if (waiters[q][i].tag == op.tag) found = 1;
      if (!found) begin
        wt.tag = op.tag;
        wt.refuse_time = cycle;
        waiters[q].push_back(wt);
      end
      return r;
    end
    // ordering: a waiting entry is posted first, and only completions accepted
    // before it began waiting may pass it
    if (waiters[q].size() > 0) begin
      if (waiters[q][0].tag == op.tag) begin
        void'(waiters[q].pop_front());
        reposts_seen++;
      end else begin
        for (int i = 1; i < waiters[q].size(); i++) begin
          if (waiters[q][i].tag == op.tag)
            fail($sformatf("CQ %0d tag %0d posted out of wait order", q, op.tag));
        end
        if (tags[op.tag].accept_time > waiters[q][0].refuse_time)
          fail($sformatf("CQ %0d tag %0d passed waiting tag %0d", q, op.tag, waiters[q][0].tag));
      end
    end
    r.ok = 1'b1;
    r.index = QIdxW'(cqs[q].tail);
    r.phase = cqs[q].phase;
    r.addr = cqs[q].base + longint'(cqs[q].tail * entry_bytes(q));
    r.cmb = cqs[q].cmb;
    r.cqes = cqs[q].wide ? 2'd1 : 2'd0;
    r.vector = VecW'(cqs[q].vector);
    r.ien = cqs[q].ien;
    if (!tags[op.tag].busy || tags[op.tag].posted || tags[op.tag].cqid != q)
      fail($sformatf("post for tag %0d not expected on CQ %0d", op.tag, q));
    // slots of one CQ go in the order the completions were accepted
    for (int u = 0; u < NumTbTags; u++) begin
      if (u != op.tag && tags[u].busy && !tags[u].posted && tags[u].cqid == q &&
          tags[u].accept_time < tags[op.tag].accept_time)
        fail($sformatf("CQ %0d tag %0d posted before tag %0d, accepted earlier", q, op.tag, u));
    end
    if (q == watch_cq) watch_grants.push_back(op.tag);
    tags[op.tag].posted = 1'b1;
    begin
      slot_ref_t ref_slot;
      ref_slot.live = 1'b1;
      ref_slot.cq = q;
      ref_slot.slot = cqs[q].tail;
      ref_slot.phase = cqs[q].phase;
      ref_slot.tag = op.tag;
      posted_by_addr[r.addr] = ref_slot;
    end
    slot_tag[q][cqs[q].tail] = op.tag;
    cqs[q].tail = (cqs[q].tail + 1) % cqs[q].size;
    if (cqs[q].tail == 0) cqs[q].phase = !cqs[q].phase;
    if (cqs[q].list && (cqs[q].tail % PageEntries == 0) && ($urandom_range(0, 1) == 1)) begin
      pipe_op_t pg;
      cqs[q].page_missing = 1'b1;
      pg.kind = CqOpPage;
      pg.src = SrcRegs;
      pg.qid = q;
      pg.tag = 0;
      pg.value = 0;
      pg.epoch = epoch;
      pg.due = cycle + $urandom_range(5, 150);
      host_events.push_back(pg);
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // SQ PIPE MODEL
  // ---------------------------------------------------------------------------
  function automatic hn_sq_rsp_t sq_process(pipe_op_t op);
    hn_sq_rsp_t r;
    r = '0;
    r.kind = hn_sq_op_e'(op.kind);
    r.src = hn_src_e'(op.src);
    r.qid = QidW'(op.qid);
    r.ok = 1'b1;
    if (op.src == SrcCpl && op.qid >= 1 && op.qid <= NumSq) r.index = QIdxW'(sq_head[op.qid]);
    else r.index = QIdxW'($urandom());
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // ENTRY CHECK
  // ---------------------------------------------------------------------------
  function automatic void check_write(hn_ax_t a, hn_w_t d);
    slot_ref_t s;
    logic [127:0] entry;
    logic [255:0] exp_data;
    logic [31:0] exp_strb;
    int t;
    int q;
    int sqhd;
    bit old;
    bwait_t bw;

    if (a.len != 0) fail("entry burst longer than one beat");
    if (a.id < IdCplBase || a.id >= IdCplBase + CplIds)
      fail($sformatf("AW id %0h outside the range", a.id));
    foreach (bwait[i])
    if (bwait[i].id == a.id) fail($sformatf("AW id %0h reused before its B", a.id));
    if (!d.last) fail("W beat without last");
    old = 1'b0;
    if (posted_by_addr.exists(a.addr)) begin
      s = posted_by_addr[a.addr];
      posted_by_addr.delete(a.addr);
    end else if (old_by_addr.exists(a.addr)) begin
      s = old_by_addr[a.addr];
      old_by_addr.delete(a.addr);
      old = 1'b1;
    end else begin
      fail($sformatf("entry write to %0h, no slot posted there", a.addr));
      return;
    end
    bw.id   = a.id;
    bw.tag  = s.tag;
    bw.live = !old;
    bw.err  = 1'b0;
    bw.due  = cycle + $urandom_range(2, 60);
    if (inject_err && !old) begin
      bw.err = 1'b1;
      inject_err = 1'b0;
      err_armed = 1'b1;
    end
    bwait.push_back(bw);
    if (old) return;
    q = s.cq;
    t = s.tag;
    if (a.cmb != cqs[q].cmb) fail("AW cmb does not follow the CQ");
    entry = d.data[(a.addr[4]&&!cqs[q].wide)*128+:128];
    sqhd = int'(entry[79:64]);
    exp_data = '0;
    exp_strb = '0;
    if (cqs[q].wide) begin
      exp_strb = '1;
    end else begin
      exp_strb[a.addr[4]*16+:16] = 16'hFFFF;
    end
    if (d.strb !== exp_strb) fail($sformatf("strobes %h, expected %h", d.strb, exp_strb));
    if (cqs[q].wide && d.data[255:128] !== '0) fail("bytes 16 to 31 of a wide entry not zero");
    if (entry[31:0] !== tags[t].dw0)
      fail($sformatf("tag %0d DW0 %h, expected %h", t, entry[31:0], tags[t].dw0));
    if (entry[63:32] !== tags[t].dw1) fail($sformatf("tag %0d DW1 wrong", t));
    if (entry[95:80] !== 16'(tags[t].sqid))
      fail($sformatf("tag %0d SQID %0d, expected %0d", t, entry[95:80], tags[t].sqid));
    if (sqhd < tags[t].sqhd_low || sqhd > sq_head[tags[t].sqid])
      fail($sformatf(
           "tag %0d SQHD %0d outside [%0d, %0d]", t, sqhd, tags[t].sqhd_low, sq_head[tags[t].sqid]
           ));
    if (entry[111:96] !== tags[t].cid) fail($sformatf("tag %0d CID wrong", t));
    if (entry[112] !== s.phase)
      fail($sformatf("tag %0d phase %0d, expected %0d", t, entry[112], s.phase));
    if (entry[127:113] !== tags[t].status) fail($sformatf("tag %0d status wrong", t));
    if (tags[t].written) fail($sformatf("tag %0d written twice", t));
    tags[t].written = 1'b1;
    slot_sqhd[q][s.slot] = sqhd;
    slot_sqid[q][s.slot] = tags[t].sqid;
    entries_written++;
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE MODEL
  // ---------------------------------------------------------------------------
  bit prev_post_en;
  bit prev_aw_valid;
  bit prev_cq_op_valid;
  bit prev_fatal;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cq_op_ready <= 1'b0;
      sq_op_ready <= 1'b0;
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      b_valid <= 1'b0;
      free_ready <= 1'b0;
      irq_ready <= 1'b0;
      cq_rsp_valid <= 1'b0;
      sq_rsp_valid <= 1'b0;
      req_valid <= 1'b0;
    end else begin
      // INVARIANTS
      if (idle && (bwait.size() != 0 || aw_valid || w_valid || aw_seen.size() != 0))
        fail("idle while an entry write is outstanding");
      if (aw_valid && !prev_aw_valid && !prev_post_en)
        fail("entry write issued while post_en was 0");
      if (cq_op_valid && !prev_cq_op_valid && !prev_post_en)
        fail("post issued while post_en was 0");
      if (aw_valid && !prev_aw_valid && prev_fatal) fail("entry write issued after a fatal error");
      // An I/O CQ of the engine's own count refuses posts only for a page, so
      // every counted entry parked on CQ 1 to NumCq is in the count.
      if (!in_reset && (int'(page_parked) > parkable_tags()))
        fail($sformatf("%0d entries counted as parked, %0d counted entries unwritten", page_parked,
                       parkable_tags()));
      prev_post_en = ctrl.post_en;
      prev_aw_valid = aw_valid;
      prev_cq_op_valid = cq_op_valid;
      prev_fatal = fatal;

      // REQUESTS
      if (req_valid && req_ready) begin
        int t;
        t = int'(req.tag);
        tags[t].busy = 1'b1;
        tags[t].sqid = int'(req.sqid);
        tags[t].cqid = int'(req.cqid);
        tags[t].cid = req.cid;
        tags[t].status = req.status;
        tags[t].dw0 = req.dw0;
        tags[t].dw1 = req.dw1;
        tags[t].sqhd_low = sq_head[req.sqid];
        tags[t].posted = 1'b0;
        tags[t].written = 1'b0;
        tags[t].bdone = 1'b0;
        tags[t].err = 1'b0;
        tags[t].counted = req.counted;
        tags[t].accept_time = cycle;
        if (lat_start < 0) lat_start = cycle;
        req_valid <= 1'b0;
      end
      if ((!req_valid || req_ready) && traffic_on && ($urandom_range(0, 99) < 40)) begin
        int t;
        t = pick_free_tag();
        if (t >= 0 && !(req_valid && req_ready && int'(req.tag) == t)) begin
          hn_cpl_req_t nr;
          nr = '0;
          nr.tag = TagW'(t);
          nr.sqid = QidW'($urandom_range(1, NumSq));
          nr.cqid = QidW'($urandom_range(1, NumCq));
          nr.cid = 16'($urandom());
          nr.status = hn_status_t'($urandom());
          nr.dw0 = $urandom();
          nr.dw1 = $urandom();
          nr.counted = 1'($urandom());
          req <= nr;
          req_valid <= 1'b1;
          tags[t].busy   = 1'b1;  // held until accepted
          tags[t].posted = 1'b1;
        end
      end

      // SQ HEAD DRIFT
      for (int s = 1; s <= NumSq; s++)
      if ($urandom_range(0, 19) == 0) sq_head[s] += $urandom_range(1, 3);

      // CQ PIPE
      if (cq_op_valid && cq_op_ready) begin
        pipe_op_t op;
        op.kind  = int'(cq_op.kind);
        op.src   = int'(cq_op.src);
        op.qid   = int'(cq_op.qid);
        op.tag   = int'(cq_op.tag);
        op.value = 0;
        op.epoch = epoch;
        op.due   = push_due(cq_last_due, cq_lat > 0 ? cq_lat : $urandom_range(3, 8));
        if (cq_op.kind != CqOpPost || cq_op.src != SrcCpl) fail("unexpected CQ op");
        cq_pipe.push_back(op);
        if (op.tag == event_after_tag && op.qid == watch_cq) begin
          pipe_op_t ev;
          ev.kind  = event_kind;
          ev.src   = SrcRegs;
          ev.qid   = op.qid;
          ev.tag   = 0;
          ev.value = event_value;
          ev.epoch = epoch;
          ev.due   = push_due(cq_last_due, 1);
          cq_pipe.push_back(ev);
          event_after_tag = -1;
        end
      end
      for (int i = 0; i < host_events.size(); i++) begin
        if (host_events[i].due <= cycle) begin
          pipe_op_t ev;
          ev = host_events[i];
          ev.due = push_due(cq_last_due, 3);
          cq_pipe.push_back(ev);
          host_events.delete(i);
          break;
        end
      end
      cq_op_ready  <= cq_lat > 0 ? 1'b1 : ($urandom_range(0, 99) < 70);
      cq_rsp_valid <= 1'b0;
      if (cq_pipe.size() != 0 && cq_pipe[0].due <= cycle) begin
        cq_rsp <= cq_process(cq_pipe.pop_front());
        cq_rsp_valid <= 1'b1;
      end else if ($urandom_range(0, 9) == 0) begin
        hn_cq_rsp_t noise;
        noise = '0;
        noise.qid = QidW'($urandom_range(0, NumCq));
        noise.ok = 1'($urandom());
        noise.index = QIdxW'($urandom());
        noise.phase = 1'($urandom());
        noise.addr = {$urandom(), $urandom()};
        noise.src = SrcFetch;
        noise.kind = CqOpReserve;
        cq_rsp <= noise;
        cq_rsp_valid <= 1'b1;
      end

      // SQ PIPE
      if (sq_op_valid && sq_op_ready) begin
        pipe_op_t op;
        op.kind  = int'(sq_op.kind);
        op.src   = int'(sq_op.src);
        op.qid   = int'(sq_op.qid);
        op.tag   = 0;
        op.value = 0;
        op.epoch = epoch;
        op.due   = push_due(sq_last_due, sq_lat > 0 ? sq_lat : $urandom_range(2, 9));
        if (sq_op.src != SrcCpl) fail("SQ op with a foreign source");
        if (sq_op.kind == SqOpRetire) begin
          if (allow_old_retire) allow_old_retire = 1'b0;
          else if (retire_expect[sq_op.qid] == 0)
            fail($sformatf("retire for SQ %0d not expected", sq_op.qid));
          else retire_expect[sq_op.qid]--;
        end else if (sq_op.kind != SqOpHeadRead) begin
          fail("unexpected SQ op kind");
        end
        sq_pipe.push_back(op);
      end
      sq_op_ready  <= sq_lat > 0 ? 1'b1 : ($urandom_range(0, 99) < 70);
      sq_rsp_valid <= 1'b0;
      if (sq_pipe.size() != 0 && sq_pipe[0].due <= cycle) begin
        sq_rsp <= sq_process(sq_pipe.pop_front());
        sq_rsp_valid <= 1'b1;
      end else if ($urandom_range(0, 9) == 0) begin
        hn_sq_rsp_t noise;
        noise = '0;
        noise.qid = QidW'($urandom_range(0, NumSq));
        noise.ok = 1'($urandom());
        noise.index = QIdxW'($urandom());
        noise.src = SrcFetch;
        noise.kind = SqOpClaim;
        sq_rsp <= noise;
        sq_rsp_valid <= 1'b1;
      end

      // HOST WRITE PORT
      if (aw_valid && aw_ready) begin
        aw_seen.push_back(aw);
        if (lat_start >= 0 && idle_latency < 0) idle_latency = int'(cycle - lat_start);
      end
      if (w_valid && w_ready) w_seen.push_back(w);
      while (aw_seen.size() != 0 && w_seen.size() != 0)
      check_write(aw_seen.pop_front(), w_seen.pop_front());
      aw_ready <= (cq_lat > 0) ? 1'b1 : ($urandom_range(0, 99) < 60);
      w_ready  <= (cq_lat > 0) ? 1'b1 : ($urandom_range(0, 99) < 60);

      if (b_valid && b_ready) begin
        for (int i = 0; i < bwait.size(); i++) begin
          if (bwait[i].id == int'(b.id)) begin
            if (bwait[i].live) begin
              int t;
              t = bwait[i].tag;
              tags[t].bdone = 1'b1;
              tags[t].err = bwait[i].err;
              retire_expect[tags[t].sqid]++;
              if (!bwait[i].err)
                irq_expect.push_back(irq_key(
                                     cqs[tags[t].cqid].vector, cqs[tags[t].cqid].ien, b_stamp));
              // the host sees the entry once its write has returned
              for (int s = 0; s < cqs[tags[t].cqid].size; s++) begin
                if (slot_tag[tags[t].cqid][s] == t) slot_written[tags[t].cqid][s] = 1'b1;
              end
            end
            bwait.delete(i);
            break;
          end
        end
        b_valid <= 1'b0;
      end
      if (!b_valid || b_ready) begin
        b_valid <= 1'b0;
        for (int i = 0; i < bwait.size(); i++) begin
          if (bwait[i].due <= cycle && $urandom_range(0, 2) != 0) begin
            b_valid <= 1'b1;
            b.id <= MAxiIdW'(bwait[i].id);
            b.resp <= bwait[i].err ? AxiSlvErr : AxiOkay;
            b_stamp <= hn_stamp_t'($urandom());
            bwait[i].due = 64'h7FFF_FFFF_FFFF_FFFF;  // presented
            break;
          end
        end
      end

      // TAG FREE AND INTERRUPTS
      if (free_valid && free_ready) begin
        int t;
        t = int'(free_tag);
        if (allow_old_free) allow_old_free = 1'b0;
        else if (t >= NumTbTags || !tags[t].busy || !tags[t].bdone)
          fail($sformatf("free of tag %0d before its write response", t));
        else begin
          tags[t].busy = 1'b0;
          completions++;
          last_progress = cycle;
        end
      end
      if (irq_valid && irq_ready) begin
        int key;
        int found;
        key   = irq_key(int'(irq.vector), irq.ien, irq.stamp);
        found = -1;
        foreach (irq_expect[i]) if (found < 0 && irq_expect[i] == key) found = i;
        if (allow_old_irq) allow_old_irq = 1'b0;
        else if (found < 0)
          fail($sformatf(
               "irq vector %0d ien %0d stamp %0d not expected", irq.vector, irq.ien, irq.stamp));
        else irq_expect.delete(found);
      end
      free_ready <= (cq_lat > 0) ? 1'b1 : ($urandom_range(0, 99) < 70);
      irq_ready  <= (cq_lat > 0) ? 1'b1 : ($urandom_range(0, 99) < 70);

      // HOST CONSUMER
      if (host_on) begin
        for (int q = 1; q <= NumCq; q++) begin
          if ($urandom_range(0, 9) == 0) begin
            int n;
            int h;
            n = 0;
            h = cqs[q].host_head;
            while (n < cqs[q].size - 1 && slot_written[q][h]) begin
              n++;
              h = (h + 1) % cqs[q].size;
            end
            if (n > 0) begin
              pipe_op_t ev;
              int k;
              k = $urandom_range(1, n);
              for (int i = 0; i < k; i++) begin
                int s;
                int t;
                s = cqs[q].host_head;
                t = slot_sqid[q][s];
                if (slot_sqhd[q][s] < last_sqhd[q][t])
                  fail($sformatf("CQ %0d SQ %0d head moved back in CQ order", q, t));
                last_sqhd[q][t] = slot_sqhd[q][s];
                slot_written[q][s] = 1'b0;
                slot_tag[q][s] = -1;
                cqs[q].host_head = (s + 1) % cqs[q].size;
              end
              ev.kind  = CqOpHead;
              ev.src   = SrcRegs;
              ev.qid   = q;
              ev.tag   = 0;
              ev.value = cqs[q].host_head;
              ev.epoch = epoch;
              ev.due   = cycle;
              host_events.push_back(ev);
            end else if ($urandom_range(0, 9) == 0) begin
              // doorbell that repeats the current head
              pipe_op_t ev;
              ev.kind  = CqOpHead;
              ev.src   = SrcRegs;
              ev.qid   = q;
              ev.tag   = 0;
              ev.value = cqs[q].host_head;
              ev.epoch = epoch;
              ev.due   = cycle;
              host_events.push_back(ev);
            end
          end
        end
      end

      if (fatal && err_armed) err_armed = 1'b0;

      // CONTROLLER CLEAR, seen on the same edge as the engine sees it. Slots
      // already posted may still be written once by entries on the port, and
      // an offer already presented may still complete.
      if (ctrl.clear) begin
        foreach (posted_by_addr[a]) old_by_addr[a] = posted_by_addr[a];
        foreach (bwait[i]) bwait[i].live = 1'b0;
        allow_old_free = free_valid && !free_ready;
        allow_old_irq = irq_valid && !irq_ready;
        allow_old_retire = sq_op_valid && !sq_op_ready && (sq_op.kind == SqOpRetire);
        epoch++;
        clear_models();
        config_cqs(1'b0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCES
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Offers a successful completion of tag t for one queue pair, with the tag in DW0
  task automatic offer_success(int t, int qid, logic [15:0] cid, logic counted);
    hn_cpl_req_t nr;
    nr = '0;
    nr.tag = TagW'(t);
    nr.sqid = QidW'(qid);
    nr.cqid = QidW'(qid);
    nr.cid = cid;
    nr.status = hn_status(SctGeneric, ScSuccess);
    nr.dw0 = 32'(t);
    nr.dw1 = 32'h0;
    nr.counted = counted;
    req <= nr;
    req_valid <= 1'b1;
    tags[t].busy   = 1'b1;  // held until accepted
    tags[t].posted = 1'b1;
  endtask

  // Clear pulse of a controller reset, then the engine idle and its fatal flag down
  task automatic clear_engine();
    int n;
    ctrl.clear <= 1'b1;
    @(posedge clk);
    ctrl.clear <= 1'b0;
    @(posedge clk);
    n = 0;
    while (!idle || bwait.size() != 0) begin
      @(posedge clk);
      n++;
      if (n > 5000) $fatal(1, "engine not idle after the controller reset");
    end
    if (fatal) fail("fatal_o still set after the controller reset");
    old_by_addr.delete();
    allow_old_free = 1'b0;
    allow_old_irq = 1'b0;
    allow_old_retire = 1'b0;
  endtask

  task automatic controller_reset();
    // an offer still waiting on req stays up across the clear and is taken later
    traffic_on = 1'b0;
    ctrl.post_en <= 1'b0;
    wait_cycles(40);
    clear_engine();
    ctrl.post_en <= 1'b1;
    traffic_on = 1'b1;
  endtask

  task automatic block_reset();
    in_reset = 1'b1;
    rst_n <= 1'b0;
    wait_cycles(4);
    epoch++;
    cq_pipe.delete();
    sq_pipe.delete();
    aw_seen.delete();
    w_seen.delete();
    bwait.delete();
    old_by_addr.delete();
    clear_models();
    config_cqs(1'b0);
    for (int s = 0; s <= NumSq; s++) sq_head[s] = 0;
    rst_n <= 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic drain_all();
    int n;
    traffic_on = 1'b0;
    n = 0;
    while (busy_tags() != 0 || req_valid) begin
      @(posedge clk);
      n++;
      if (n > 20000) $fatal(1, "%0d completions never finished", busy_tags());
    end
    wait_cycles(50);
  endtask

  // FATAL STATE
  // The entry write of tag 0 gets SLVERR, and the reset controller then drops
  // post_en with ready still high until the host clears CC.EN. Every other tag
  // is offered in that state. Each offer must be taken, because the FTL's
  // COMPLETEs and be_done results queue behind it, and none may be posted,
  // written, freed or signalled. The controller reset then clears them all and
  // posting works again.
  task automatic fatal_drain_case();
    int n;
    int written_before;
    int freed_before;
    config_cqs(1'b1);
    cq_lat = 5;
    sq_lat = 4;
    ctrl.ready <= 1'b1;
    inject_err = 1'b1;
    offer_success(0, 1, 16'h5000, 1'b1);
    n = 0;
    while (!fatal || tags[0].busy) begin
      @(posedge clk);
      n++;
      if (n > 2000) $fatal(1, "tag 0 not written and freed with an error response");
    end
    ctrl.post_en <= 1'b0;
    @(posedge clk);
    written_before = entries_written;
    freed_before   = completions;

    for (int t = 1; t < NumTbTags; t++) begin
      offer_success(t, 1 + (t % NumCq), 16'(16'h5000 + t), 1'(t % 2));
      @(posedge clk);
      n = 0;
      while (req_valid) begin
        @(posedge clk);
        n++;
        if (n > FatalTakeLimit)
          $fatal(1, "completion %0d of the fatal state not taken in %0d cycles", t, FatalTakeLimit);
      end
    end
    wait_cycles(100);
    if (entries_written != written_before)
      fail($sformatf("%0d entries written in the fatal state", entries_written - written_before));
    if (completions != freed_before)
      fail($sformatf("%0d tags freed in the fatal state", completions - freed_before));
    if (irq_expect.size() != 0) fail("interrupt request owed in the fatal state");
    $display("fatal state: %0d completions taken, none written", NumTbTags - 1);

    // controller reset
    ctrl.ready <= 1'b0;
    ctrl.data_abort <= 1'b1;
    n = 0;
    while (!idle || bwait.size() != 0) begin
      @(posedge clk);
      n++;
      if (n > 5000) $fatal(1, "engine not idle before the clear of the controller reset");
    end
    clear_engine();
    ctrl.data_abort <= 1'b0;
    wait_cycles(3);
    config_cqs(1'b1);
    ctrl.ready   <= 1'b1;
    ctrl.post_en <= 1'b1;
    wait_cycles(3);

    // posting again after the reset
    written_before = entries_written;
    for (int t = 0; t < 8; t++) begin
      while (req_valid) @(posedge clk);
      offer_success(t, 1 + (t % NumCq), 16'(16'h6000 + t), 1'b1);
      @(posedge clk);
    end
    drain_all();
    if (entries_written != written_before + 8)
      fail($sformatf(
           "%0d entries written after the reset, expected 8", entries_written - written_before));
    if (irq_expect.size() != 0)
      fail($sformatf("%0d interrupt requests missing", irq_expect.size()));
    for (int s = 1; s <= NumSq; s++)
      if (retire_expect[s] != 0) fail($sformatf("SQ %0d missing %0d retires", s, retire_expect[s]));
  endtask

  // Stall watchdog and end of time
  always @(posedge clk) begin
    if (rst_n && traffic_on && busy_tags() != 0 && cycle - last_progress > StallLimit)
      $fatal(1, "no completion for %0d cycles with %0d outstanding", StallLimit, busy_tags());
    if (cycle > MaxCycles) $fatal(1, "cycle limit reached");
  end

  initial begin
    cycle = 0;
    last_progress = 0;
    completions = 0;
    entries_written = 0;
    refusals = 0;
    reposts_seen = 0;
    errors = 0;
    epoch = 0;
    cq_lat = 5;
    sq_lat = 4;
    traffic_on = 1'b0;
    host_on = 1'b1;
    inject_err = 1'b0;
    err_armed = 1'b0;
    allow_old_free = 1'b0;
    allow_old_irq = 1'b0;
    allow_old_retire = 1'b0;
    in_reset = 1'b0;
    cq_last_due = 0;
    sq_last_due = 0;
    lat_start = -1;
    idle_latency = -1;
    event_after_tag = -1;
    event_kind = CqOpPage;
    event_value = 0;
    watch_cq = 0;
    prev_post_en = 1'b0;
    prev_aw_valid = 1'b0;
    prev_cq_op_valid = 1'b0;
    prev_fatal = 1'b0;
    ctrl = '0;
    req = '0;
    req_valid = 1'b0;
    b = '0;
    b_stamp = '0;
    b_valid = 1'b0;
    cq_rsp = '0;
    sq_rsp = '0;
    cq_rsp_valid = 1'b0;
    sq_rsp_valid = 1'b0;
    for (int s = 0; s <= NumSq; s++) sq_head[s] = 0;
    clear_models();
    config_cqs(1'b1);
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);
    ctrl.post_en <= 1'b1;
    wait_cycles(3);

    if ($value$plusargs("TEST=%s", test) && (test == "fatal_drain")) begin
      fatal_drain_case();
      if (errors == 0) $display("PASS");
      else $fatal(1, "FAIL with %0d errors", errors);
      $finish;
    end

    // IDLE LATENCY: one completion, every port ready, 5-cycle CQ pipe
    begin
      hn_cpl_req_t nr;
      nr = '0;
      nr.tag = 0;
      nr.sqid = 1;
      nr.cqid = 1;
      nr.cid = 16'h1234;
      nr.status = hn_status(SctGeneric, ScSuccess);
      nr.dw0 = 32'hCAFE_0001;
      nr.dw1 = 32'h0;
      req <= nr;
      req_valid <= 1'b1;
      tags[0].busy = 1'b1;
      wait_cycles(60);
      if (idle_latency < 0) fail("idle completion never written");
      else if (idle_latency > IdleLatencyLimit)
        fail($sformatf("idle latency %0d cycles, limit %0d", idle_latency, IdleLatencyLimit));
      $display("idle completion to AW: %0d cycles with a %0d-cycle CQ pipe", idle_latency, cq_lat);
      drain_all();
    end

    // RANDOM TRAFFIC
    cq_lat = 0;
    sq_lat = 0;
    config_cqs(1'b0);
    traffic_on = 1'b1;
    last_progress = cycle;
    while (completions < TargetCompletions / 4) @(posedge clk);

    // short pause of posting
    ctrl.post_en <= 1'b0;
    wait_cycles(60);
    ctrl.post_en <= 1'b1;

    while (completions < TargetCompletions / 2) @(posedge clk);
    $display("controller reset in traffic at cycle %0d", cycle);
    controller_reset();
    last_progress = cycle;

    while (completions < (TargetCompletions * 5) / 8) @(posedge clk);
    $display("block reset in traffic at cycle %0d", cycle);
    block_reset();
    wait_cycles(1);
    ctrl.post_en <= 1'b1;
    last_progress = cycle;

    while (completions < (TargetCompletions * 3) / 4) @(posedge clk);
    $display("entry write fault injected at cycle %0d", cycle);
    inject_err = 1'b1;
    begin
      int n;
      n = 0;
      while (!fatal) begin
        @(posedge clk);
        n++;
        if (n > 5000) $fatal(1, "fatal_o not raised by the write error");
      end
    end
    wait_cycles(100);
    controller_reset();
    last_progress = cycle;

    while (completions < TargetCompletions) @(posedge clk);
    drain_all();
    if (page_parked != 0) fail($sformatf("%0d entries counted as parked after the drain", page_parked));

    // PAGE WAIT COUNT
    // CQ 1 is a PRP list whose next page is not known. Its completions park,
    // and the counted ones are in the count until the page arrives. The boot
    // build has no PRP-list CQ and keeps no count.
    begin
      int want;
      int written_before;
      int quiet;
      pipe_op_t pg;
      // A page answer still due from the traffic would end the wait early
      while (page_event_due()) @(posedge clk);
      config_cqs(1'b1);
      cqs[1].list = 1'b1;
      cqs[1].page_missing = 1'b1;
      written_before = entries_written;
      want = 0;
      for (int t = 0; t < 6; t++) begin
        logic counted;
        while (req_valid) @(posedge clk);
        counted = (t % 3) != 1;
        if (counted && Enterprise) want++;
        offer_success(t, 1, 16'(16'h2000 + t), counted);
        @(posedge clk);
      end
      while (req_valid) @(posedge clk);
      quiet = 0;
      for (int n = 0; quiet < 20; n++) begin
        @(posedge clk);
        quiet = idle ? quiet + 1 : 0;
        if (n > 5000) $fatal(1, "engine not idle with CQ 1 waiting for its page");
      end
      if (entries_written != written_before) fail("entry written while its CQ page was missing");
      if (int'(page_parked) != want)
        fail($sformatf("%0d entries counted as parked for a page, expected %0d", page_parked, want));
      $display("parked for a page: 6 entries, %0d of them counted", page_parked);

      pg.kind = CqOpPage;
      pg.src = SrcRegs;
      pg.qid = 1;
      pg.tag = 0;
      pg.value = 0;
      pg.epoch = epoch;
      pg.due = cycle;
      host_events.push_back(pg);
      drain_all();
      if (entries_written != written_before + 6)
        fail($sformatf("%0d entries written after the page arrived, expected 6", entries_written - written_before));
      if (page_parked != 0) fail($sformatf("%0d entries counted as parked after the page arrived", page_parked));
    end

    // ORDER BEHIND A PAGE WAIT
    // CQ 1 is a PRP list whose tail page is not known. Two completions are
    // posted back to back, and the page address reaches the CQ pipe right
    // after the first post. The first is refused and waits for the page, and
    // the second was accepted after it, so it must take the slot after it.
    begin
      config_cqs(1'b1);
      cqs[1].list = 1'b1;
      cqs[1].page_missing = 1'b1;
      cq_lat = 5;
      sq_lat = 4;
      watch_grants.delete();
      watch_cq = 1;
      event_kind = CqOpPage;
      event_value = 0;
      event_after_tag = 0;
      for (int t = 0; t < 2; t++) begin
        while (req_valid) @(posedge clk);
        offer_success(t, 1, 16'(16'h3000 + t), 1'b1);
        @(posedge clk);
      end
      drain_all();
      if (event_after_tag >= 0) fail("first post of the page wait case never issued");
      if (watch_grants.size() != 2 || watch_grants[0] != 0 || watch_grants[1] != 1)
        fail($sformatf("CQ 1 slots 0 and 1 granted to tags %p, expected '{0, 1}", watch_grants));
      else $display("page wait case: slots granted in acceptance order");
      watch_cq = 0;
    end

    // ORDER BEHIND A ROOM WAIT
    // CQ 2 holds two entries, and tag 2 fills it. The host consumes that entry,
    // and its head doorbell reaches the CQ pipe right after the post of tag 0,
    // which is refused for room. Tag 1 was accepted after tag 0, so the slots
    // go to tags 2, 0 and 1 in that order.
    begin
      int n;
      config_cqs(1'b1);
      cqs[2].size = 2;
      cq_lat = 5;
      sq_lat = 4;
      host_on = 1'b0;
      watch_grants.delete();
      watch_cq = 2;
      for (int i = 0; i < 3; i++) begin
        int t;
        t = (i == 0) ? 2 : i - 1;
        while (req_valid) @(posedge clk);
        if (i == 1) begin
          // tag 2 written, then taken by the host, whose doorbell is held back
          n = 0;
          while (!tags[2].bdone) begin
            @(posedge clk);
            n++;
            if (n > 2000) $fatal(1, "first entry of the room wait case never written");
          end
          slot_written[2][0] = 1'b0;
          slot_tag[2][0] = -1;
          cqs[2].host_head = 1;
          event_kind = CqOpHead;
          event_value = 1;
          event_after_tag = 0;
        end
        offer_success(t, 2, 16'(16'h4000 + t), 1'b0);
        @(posedge clk);
      end
      wait_cycles(100);
      host_on = 1'b1;
      drain_all();
      if (event_after_tag >= 0) fail("refused post of the room wait case never issued");
      if (watch_grants.size() != 3 || watch_grants[0] != 2 || watch_grants[1] != 0 ||
          watch_grants[2] != 1)
        fail($sformatf("CQ 2 slots granted to tags %p, expected '{2, 0, 1}", watch_grants));
      else $display("room wait case: slots granted in acceptance order");
      watch_cq = 0;
    end

    if (irq_expect.size() != 0)
      fail($sformatf("%0d interrupt requests missing", irq_expect.size()));
    for (int s = 1; s <= NumSq; s++)
    if (retire_expect[s] != 0) fail($sformatf("SQ %0d missing %0d retires", s, retire_expect[s]));
    $display("completions %0d, entries %0d, refusals %0d, wait-list posts %0d, cycles %0d",
             completions, entries_written, refusals, reposts_seen, cycle);
    if (refusals == 0 || reposts_seen == 0) fail("no post was refused and drained");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL with %0d errors", errors);
    $finish;
  end

endmodule
