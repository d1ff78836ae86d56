// Unit testbench of the queue context store with a reference model of both pipes.
module tb_hn_qctx;
  import hn_pkg::*;

  localparam int unsigned TestQueues = (NumQueues < 12) ? NumQueues : 12;
  localparam int unsigned Rounds = 6;
  localparam int unsigned RoundCycles = 1500;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned RspLimit = 5;  // cycles from accept to response
  localparam int unsigned DriverDepth = 2;
  localparam int unsigned NoReserveCq = 5;  // posts to it are always refused

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  hn_ctrl_t ctrl;
  logic db_valid;
  logic db_ready;
  hn_db_t db;
  logic [NumSqClients-1:0] sq_op_valid;
  logic [NumSqClients-1:0] sq_op_ready;
  hn_sq_op_t [NumSqClients-1:0] sq_op;
  logic sq_rsp_valid;
  hn_sq_rsp_t sq_rsp;
  logic [NumCqClients-1:0] cq_op_valid;
  logic [NumCqClients-1:0] cq_op_ready;
  hn_cq_op_t [NumCqClients-1:0] cq_op;
  logic cq_rsp_valid;
  hn_cq_rsp_t cq_rsp;
  logic [NumQueues-1:0] sq_elig;
  logic [NumQueues-1:0][1:0] sq_prio;
  logic ar_valid;
  logic ar_ready;
  hn_ax_t ar;
  logic r_valid;
  logic r_ready;
  hn_r_t r;
  logic evt_valid;
  logic evt_ready;
  hn_event_t evt;
  logic fatal;
  logic idle;

  hn_qctx u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctrl_i        (ctrl),
      .db_valid_i    (db_valid),
      .db_ready_o    (db_ready),
      .db_i          (db),
      .sq_op_valid_i (sq_op_valid),
      .sq_op_ready_o (sq_op_ready),
      .sq_op_i       (sq_op),
      .sq_rsp_valid_o(sq_rsp_valid),
      .sq_rsp_o      (sq_rsp),
      .cq_op_valid_i (cq_op_valid),
      .cq_op_ready_o (cq_op_ready),
      .cq_op_i       (cq_op),
      .cq_rsp_valid_o(cq_rsp_valid),
      .cq_rsp_o      (cq_rsp),
      .sq_elig_o     (sq_elig),
      .sq_prio_o     (sq_prio),
      .ar_valid_o    (ar_valid),
      .ar_ready_i    (ar_ready),
      .ar_o          (ar),
      .r_valid_i     (r_valid),
      .r_ready_o     (r_ready),
      .r_i           (r),
      .evt_valid_o   (evt_valid),
      .evt_ready_i   (evt_ready),
      .evt_o         (evt),
      .fatal_o       (fatal),
      .idle_o        (idle)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    bit deleting;
    longint unsigned base;
    int size;
    bit pc;
    bit cmb;
    int cqid;
    int qprio;
    int nvmset;
    int entry;
    int per_page;  // entries per memory page of a list queue
    int tail;
    int fetch;
    int head;
    int outstanding;
  } sq_model_t;

  typedef struct {
    bit valid;
    longint unsigned base;
    int size;
    bit pc;
    bit cmb;
    int vector;
    bit ien;
    int entry;
    int per_page;
    int head;
    int tail;
    int reserved;
    int bound;
    bit phase;
  } cq_model_t;

  // Ops are applied to the model when answered, which is pipe order, so an
  // answer that depends on the walk's timing can be taken back.
  typedef struct {
    bit clear;  // controller reset marker
    hn_sq_op_t op;
    hn_ctrl_t ctrl;
    longint cycle;
  } sq_exp_t;

  typedef struct {
    bit clear;
    hn_cq_op_t op;
    hn_ctrl_t ctrl;
    longint cycle;
  } cq_exp_t;

  // Host memory holding the queue PRP lists, by qword address
  longint unsigned host_mem[longint unsigned];
  longint unsigned list_pages[longint unsigned][$];  // data pages of the list at a base
  longint unsigned sq_pages[NumQueues][$];
  longint unsigned cq_pages[NumQueues][$];
  longint unsigned next_list_page;

  sq_model_t sqm[NumQueues];
  cq_model_t cqm[NumQueues];
  sq_exp_t sq_exp[$];
  cq_exp_t cq_exp[$];
  hn_event_t sq_evt_exp[$];
  hn_event_t cq_evt_exp[$];

  longint cycle;
  int errors;
  int sq_checked;
  int cq_checked;
  int evt_checked;
  int elig_checked;
  int claims_granted;
  int posts_taken;
  int posts_refused;
  int wraps_seen;
  int list_claims;
  int list_posts;
  int page_misses;
  // A refused reservation and the next room event of its CQ, as they leave
  // the pipe: the arbiter relies on the pipe order of the two
  int refused_cq[int];
  int refusals_seen;
  int wakes_after_refusal;
  int page_rsps;
  int list_reads;

  function automatic int wrap_sub(int a, int b, int size);
    return (a - b + size) % size;
  endfunction

  function automatic int imin(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic hn_sq_rsp_t model_sq(hn_sq_op_t op, hn_ctrl_t c);
    hn_sq_rsp_t rsp;
    int q;
    int avail;
    int to_end;
    int to_4k;
    int k;
    longint unsigned addr;
    q = int'(op.qid);
    rsp = '0;
    rsp.kind = op.kind;
    rsp.src = op.src;
    rsp.qid = op.qid;
    case (op.kind)
      SqOpTail: begin
        if (sqm[q].valid && int'(op.value) < sqm[q].size) begin
          sqm[q].tail = int'(op.value);
          rsp.ok = 1'b1;
        end else begin
          hn_event_t e;
          e.code = EvtBadDoorbell;
          e.arg  = {1'b0, 1'b0, sqm[q].valid ? 2'd1 : 2'd0, 12'(op.qid), op.value[15:0]};
          sq_evt_exp.push_back(e);
        end
      end
      SqOpClaim: begin
        if (sqm[q].valid && !sqm[q].deleting) begin
          avail  = wrap_sub(sqm[q].tail, sqm[q].fetch, sqm[q].size);
          to_end = sqm[q].size - sqm[q].fetch;
          if (sqm[q].pc) begin
            addr = sqm[q].base + longint'(sqm[q].fetch) * sqm[q].entry;
          end else begin
            addr = sq_pages[q][sqm[q].fetch / sqm[q].per_page] +
                longint'(sqm[q].fetch % sqm[q].per_page) * sqm[q].entry;
          end
          to_4k = (4096 - int'(addr % 4096)) / sqm[q].entry;
          k = imin(imin(imin(int'(op.value), avail), imin(to_end, to_4k)), 8);
          rsp.index = QIdxW'(sqm[q].fetch);
          rsp.addr = addr;
          rsp.count = 4'(k);
          rsp.ok = (k > 0);
          if (sqm[q].fetch + k == sqm[q].size) wraps_seen++;
          sqm[q].fetch = (sqm[q].fetch + k) % sqm[q].size;
          sqm[q].outstanding += k;
          if (k > 0) claims_granted++;
        end
      end
      SqOpUnclaim: begin
        if (sqm[q].valid) begin
          sqm[q].fetch = wrap_sub(sqm[q].fetch, int'(op.value), sqm[q].size);
          sqm[q].outstanding -= int'(op.value);
          rsp.ok = 1'b1;
        end
      end
      SqOpConsume: begin
        if (sqm[q].valid) begin
          sqm[q].head = (sqm[q].head + int'(op.value)) % sqm[q].size;
          rsp.ok = 1'b1;
          rsp.index = QIdxW'(sqm[q].head);
        end
      end
      SqOpRetire: begin
        if (sqm[q].valid) begin
          sqm[q].outstanding -= 1;
          rsp.ok = 1'b1;
        end
      end
      SqOpHeadRead: begin
        rsp.ok = sqm[q].valid;
        rsp.index = QIdxW'(sqm[q].head);
      end
      SqOpQuery: begin
        rsp.ok = sqm[q].valid;
      end
      SqOpCreate: begin
        sqm[q].valid = 1'b1;
        sqm[q].deleting = 1'b0;
        sqm[q].base = op.create.base;
        sqm[q].size = int'(op.create.qsize) + 1;
        sqm[q].pc = op.create.pc;
        sqm[q].cmb = op.create.cmb && CmbEn;
        sqm[q].cqid = int'(op.create.cqid);
        sqm[q].qprio = WrrEn ? int'(op.create.qprio) : 0;
        sqm[q].nvmset = NvmSetEn ? int'(op.create.nvmset) : 0;
        sqm[q].entry = (q != 0 && c.iosqes == 4'd7) ? 128 : 64;
        sqm[q].per_page = (4096 << c.mps) / sqm[q].entry;
        if (!sqm[q].pc) sq_pages[q] = list_pages[sqm[q].base];
        sqm[q].tail = 0;
        sqm[q].fetch = 0;
        sqm[q].head = 0;
        sqm[q].outstanding = 0;
        rsp.ok = 1'b1;
      end
      SqOpMarkDel: begin
        if (sqm[q].valid) sqm[q].deleting = 1'b1;
        rsp.ok = sqm[q].valid;
      end
      SqOpDelete: begin
        rsp.ok = sqm[q].valid;
        sqm[q].valid = 1'b0;
        sqm[q].deleting = 1'b0;
      end
      default: rsp.ok = 1'b0;
    endcase
    rsp.cmb = sqm[q].cmb;
    rsp.cqid = QidW'(sqm[q].cqid);
    rsp.qprio = 2'(sqm[q].qprio);
    rsp.nvmset = NvmSetW'(sqm[q].nvmset);
    rsp.deleting = sqm[q].deleting;
    rsp.outstanding = QCntW'(sqm[q].outstanding);
    return rsp;
  endfunction

  function automatic hn_cq_rsp_t model_cq(hn_cq_op_t op, hn_ctrl_t c);
    hn_cq_rsp_t rsp;
    int q;
    int occupied;
    int room;
    int granted;
    q = int'(op.qid);
    rsp = '0;
    rsp.kind = op.kind;
    rsp.src = op.src;
    rsp.qid = op.qid;
    rsp.tag = op.tag;
    case (op.kind)
      CqOpHead: begin
        if (cqm[q].valid && int'(op.value) < cqm[q].size && wrap_sub(
                int'(op.value), cqm[q].head, cqm[q].size
            ) <= wrap_sub(
                cqm[q].tail, cqm[q].head, cqm[q].size
            )) begin
          cqm[q].head = int'(op.value);
          rsp.ok = 1'b1;
        end else begin
          hn_event_t e;
          e.code = EvtBadDoorbell;
          e.arg = {
            1'b1,
            1'b0,
            !cqm[q].valid ? 2'd0 : (int'(op.value) >= cqm[q].size) ? 2'd1 : 2'd2,
            12'(op.qid),
            op.value[15:0]
          };
          cq_evt_exp.push_back(e);
        end
      end
      CqOpReserve: begin
        if (cqm[q].valid && q != 0) begin
          occupied = wrap_sub(cqm[q].tail, cqm[q].head, cqm[q].size);
          room = cqm[q].size - 1 - occupied - cqm[q].reserved;
          granted = imin(int'(op.value), room);
          cqm[q].reserved += granted;
          rsp.count = QCntW'(granted);
          rsp.ok = (granted > 0);
        end
      end
      CqOpUnreserve: begin
        if (cqm[q].valid) cqm[q].reserved -= int'(op.value);
        rsp.ok = cqm[q].valid;
      end
      CqOpPost: begin
        // The admin CQ posts against room, every other CQ against a reservation
        occupied = wrap_sub(cqm[q].tail, cqm[q].head, cqm[q].size);
        if (cqm[q].valid && ((q == 0) ? (occupied < cqm[q].size - 1) : (cqm[q].reserved > 0))) begin
          rsp.ok = 1'b1;
          rsp.index = QIdxW'(cqm[q].tail);
          rsp.phase = cqm[q].phase;
          if (cqm[q].pc) rsp.addr = cqm[q].base + longint'(cqm[q].tail) * cqm[q].entry;
          else
            rsp.addr = cq_pages[q][cqm[q].tail / cqm[q].per_page] +
                longint'(cqm[q].tail % cqm[q].per_page) * cqm[q].entry;
          cqm[q].tail = (cqm[q].tail + 1) % cqm[q].size;
          if (cqm[q].tail == 0) cqm[q].phase = !cqm[q].phase;
          if (q != 0) cqm[q].reserved -= 1;
          posts_taken++;
        end else begin
          posts_refused++;
        end
      end
      CqOpCreate: begin
        cqm[q].valid = 1'b1;
        cqm[q].base = op.create.base;
        cqm[q].size = int'(op.create.qsize) + 1;
        cqm[q].pc = op.create.pc;
        cqm[q].cmb = op.create.cmb && CmbEn;
        cqm[q].vector = int'(op.create.vector);
        cqm[q].ien = op.create.ien;
        cqm[q].entry = (q != 0 && c.iocqes == 4'd5) ? 32 : 16;
        cqm[q].per_page = (4096 << c.mps) / cqm[q].entry;
        if (!cqm[q].pc) cq_pages[q] = list_pages[cqm[q].base];
        cqm[q].head = 0;
        cqm[q].tail = 0;
        cqm[q].reserved = 0;
        cqm[q].bound = 0;
        cqm[q].phase = 1'b1;
        rsp.ok = 1'b1;
      end
      CqOpDelete: begin
        rsp.ok = cqm[q].valid;
        cqm[q].valid = 1'b0;
      end
      CqOpBind, CqOpUnbind: begin
        if (cqm[q].valid) cqm[q].bound += (op.kind == CqOpBind) ? 1 : -1;
        rsp.ok = cqm[q].valid;
        rsp.count = QCntW'(cqm[q].bound);
      end
      CqOpQuery: begin
        rsp.ok = cqm[q].valid;
        rsp.count = QCntW'(cqm[q].bound);
      end
      default: rsp.ok = 1'b0;
    endcase
    rsp.cmb = cqm[q].cmb;
    rsp.cqes = (cqm[q].entry == 32) ? 2'd1 : 2'd0;
    rsp.vector = VecW'(cqm[q].vector);
    rsp.ien = cqm[q].ien;
    return rsp;
  endfunction

  function automatic void model_clear_sq();
    for (int q = 0; q < int'(NumQueues); q++) begin
      sqm[q].valid = 1'b0;
      sqm[q].deleting = 1'b0;
      sqm[q].tail = 0;
      sqm[q].fetch = 0;
      sqm[q].head = 0;
      sqm[q].outstanding = 0;
    end
  endfunction

  function automatic void model_clear_cq();
    for (int q = 0; q < int'(NumQueues); q++) cqm[q].valid = 1'b0;
  endfunction

  // Eligibility of a list SQ also needs its page, which the model cannot time
  function automatic logic [NumQueues-1:0] model_elig();
    logic [NumQueues-1:0] e;
    for (int q = 0; q < int'(NumQueues); q++)
    e[q] = sqm[q].valid && !sqm[q].deleting && (sqm[q].tail != sqm[q].fetch);
    return e;
  endfunction

  function automatic logic [NumQueues-1:0] model_list();
    logic [NumQueues-1:0] l;
    for (int q = 0; q < int'(NumQueues); q++) l[q] = sqm[q].valid && !sqm[q].pc;
    return l;
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  task automatic check_sq_rsp(hn_sq_rsp_t got, hn_sq_rsp_t e, longint accepted);
    bit bad;
    bad = (got.kind != e.kind) || (got.src != e.src) || (got.qid != e.qid) || (got.ok != e.ok);
    if (cycle - accepted > longint'(RspLimit))
      fail($sformatf("SQ response late by %0d", cycle - accepted));
    case (e.kind)
      SqOpClaim: begin
        bad |= (got.count != e.count);
        if (e.ok)
          bad |= (got.index != e.index) || (got.addr != e.addr) || (got.cmb != e.cmb) ||
              (got.cqid != e.cqid) || (got.qprio != e.qprio) || (got.nvmset != e.nvmset) ||
              (got.deleting != e.deleting) || (got.outstanding != e.outstanding);
      end
      SqOpHeadRead, SqOpConsume: if (e.ok) bad |= (got.index != e.index);
      SqOpQuery:
      if (e.ok)
        bad |= (got.outstanding != e.outstanding) || (got.cqid != e.cqid) ||
            (got.deleting != e.deleting);
      SqOpCreate: bad |= (got.cqid != e.cqid) || (got.qprio != e.qprio) || (got.nvmset != e.nvmset);
      default: ;
    endcase
    if (bad) fail($sformatf("SQ response\n  got %p\n  exp %p", got, e));
    sq_checked++;
  endtask

  task automatic check_cq_rsp(hn_cq_rsp_t got, hn_cq_rsp_t e, longint accepted);
    bit bad;
    bad = (got.kind != e.kind) || (got.src != e.src) || (got.qid != e.qid) || (got.ok != e.ok) ||
        (got.tag != e.tag);
    if (cycle - accepted > longint'(RspLimit))
      fail($sformatf("CQ response late by %0d", cycle - accepted));
    case (e.kind)
      CqOpReserve: bad |= (got.count != e.count);
      CqOpBind, CqOpUnbind, CqOpQuery: if (e.ok) bad |= (got.count != e.count);
      CqOpPost:
      if (e.ok)
        bad |= (got.index != e.index) || (got.phase != e.phase) || (got.addr != e.addr) ||
            (got.cmb != e.cmb) || (got.cqes != e.cqes) || (got.vector != e.vector) ||
            (got.ien != e.ien);
      default: ;
    endcase
    if (bad) fail($sformatf("CQ response\n  got %p\n  exp %p", got, e));
    cq_checked++;
  endtask

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  hn_sq_op_t sq_drv[NumSqClients][$];
  hn_cq_op_t cq_drv[NumCqClients][$];
  hn_db_t db_drv[$];
  int accept_pct;  // chance that an idle driver offers its next op

  int owed[NumQueues];  // claimed entries not yet given back or retired
  int unread[NumQueues];  // claimed entries not yet given back or consumed
  int last_grant[NumQueues];  // what an unclaim may still give back
  int claims_open[NumQueues];  // claims sent and not answered
  int resv_free[NumQueues];  // reservations not yet used or given back
  int bound_plan[NumQueues];
  bit gen_en;
  bit in_reset;
  int phase_ops;

  function automatic bit drivers_empty();
    bit e;
    e = (db_drv.size() == 0) && !db_valid;
    for (int i = 0; i < int'(NumSqClients); i++) e &= (sq_drv[i].size() == 0) && !sq_op_valid[i];
    for (int i = 0; i < int'(NumCqClients); i++) e &= (cq_drv[i].size() == 0) && !cq_op_valid[i];
    return e;
  endfunction

  function automatic hn_sq_op_t sq_new(hn_sq_op_e kind, hn_src_e src, int q, int value);
    hn_sq_op_t op;
    op = '0;
    op.kind = kind;
    op.src = src;
    op.qid = QidW'(q);
    op.value = QCntW'(value);
    return op;
  endfunction

  function automatic hn_cq_op_t cq_new(hn_cq_op_e kind, hn_src_e src, int q, int value);
    hn_cq_op_t op;
    op = '0;
    op.kind = kind;
    op.src = src;
    op.qid = QidW'(q);
    op.value = QCntW'(value);
    op.tag = TagW'($urandom);
    return op;
  endfunction

  function automatic int pick_queue();
    if ($urandom_range(0, 19) == 0) return int'($urandom_range(0, NumQueues - 1));
    return int'($urandom_range(0, TestQueues - 1));
  endfunction

  function automatic int pick_size();
    case ($urandom_range(
        0, 9
    ))
      0: return 2;
      1: return 3;
      2: return 5;
      3: return 17;
      4: return 100;
      5: return 65536;
      6: return 64;
      default: return int'($urandom_range(2, 300));
    endcase
  endfunction

  // Traffic for one cycle, every op legal for the unit's assertions
  task automatic generate_traffic();
    int q;
    int n;
    if (sq_drv[SqClFetch].size() < DriverDepth) begin
      q = pick_queue();
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3: begin
          claims_open[q]++;
          sq_drv[SqClFetch].push_back(sq_new(SqOpClaim, SrcFetch, q, int'($urandom_range(0, 12))));
        end
        4: begin
          // An unclaim gives back the end of the last claim, with no claim between
          if (owed[q] > 0 && unread[q] > 0 && last_grant[q] > 0 && claims_open[q] == 0) begin
            n = int'($urandom_range(1, imin(imin(owed[q], unread[q]), last_grant[q])));
            last_grant[q] -= n;
            owed[q] -= n;
            unread[q] -= n;
            sq_drv[SqClFetch].push_back(sq_new(SqOpUnclaim, SrcFetch, q, n));
          end
        end
        5, 6: begin
          // Releases come in claim batches, so one consume stays below the size
          n = int'($urandom_range(0, imin(unread[q], imin(8, sqm[q].size - 1))));
          unread[q] -= n;
          sq_drv[SqClFetch].push_back(sq_new(SqOpConsume, SrcFetch, q, n));
        end
        default: ;
      endcase
    end
    if (sq_drv[SqClCpl].size() < DriverDepth) begin
      q = pick_queue();
      case ($urandom_range(
          0, 5
      ))
        0, 1, 2: begin
          if (owed[q] > 0) begin
            owed[q] -= 1;
            sq_drv[SqClCpl].push_back(sq_new(SqOpRetire, SrcCpl, q, 0));
          end
        end
        3: sq_drv[SqClCpl].push_back(sq_new(SqOpHeadRead, SrcCpl, q, 0));
        default: ;
      endcase
    end
    if (sq_drv[SqClQm].size() < DriverDepth && $urandom_range(0, 7) == 0) begin
      q = pick_queue();
      if ($urandom_range(0, 15) == 0 && q != 0)
        sq_drv[SqClQm].push_back(sq_new(SqOpMarkDel, SrcQm, q, 0));
      else sq_drv[SqClQm].push_back(sq_new(SqOpQuery, SrcQm, q, 0));
    end
    if (sq_drv[SqClRst].size() < DriverDepth && $urandom_range(0, 15) == 0)
      sq_drv[SqClRst].push_back(sq_new(SqOpQuery, SrcRst, pick_queue(), 0));

    if (db_drv.size() < DriverDepth && $urandom_range(0, 2) == 0) begin
      hn_db_t d;
      q = pick_queue();
      d.qid = QidW'(q);
      d.is_cq = $urandom_range(0, 1);
      if (!d.is_cq) begin
        if (sqm[q].valid && $urandom_range(0, 9) != 0)
          d.value = 16'((sqm[q].tail + int'($urandom_range(0, 12))) % sqm[q].size);
        else d.value = 16'($urandom);
      end else begin
        if (cqm[q].valid && $urandom_range(0, 9) != 0)
          d.value = 16'((cqm[q].head + int'($urandom_range(0, 6))) % cqm[q].size);
        else d.value = 16'($urandom);
      end
      db_drv.push_back(d);
    end

    if (cq_drv[CqClFetch].size() < DriverDepth) begin
      q = pick_queue();
      case ($urandom_range(
          0, 5
      ))
        0, 1: begin
          if (q != NoReserveCq)
            cq_drv[CqClFetch].push_back(cq_new(CqOpReserve, SrcFetch, q, int'($urandom_range(0, 10))
                                        ));
        end
        2: begin
          if (resv_free[q] > 0) begin
            n = int'($urandom_range(1, resv_free[q]));
            resv_free[q] -= n;
            cq_drv[CqClFetch].push_back(cq_new(CqOpUnreserve, SrcFetch, q, n));
          end
        end
        default: ;
      endcase
    end
    if (cq_drv[CqClCpl].size() < DriverDepth) begin
      q = pick_queue();
      if (resv_free[q] > 0) begin
        resv_free[q] -= 1;
        cq_drv[CqClCpl].push_back(cq_new(CqOpPost, SrcCpl, q, 0));
      end else if ($urandom_range(0, 7) == 0) begin
        cq_drv[CqClCpl].push_back(cq_new(CqOpPost, SrcCpl, NoReserveCq, 0));
      end
    end
    if (cq_drv[CqClQm].size() < DriverDepth && $urandom_range(0, 5) == 0) begin
      q = pick_queue();
      case ($urandom_range(
          0, 2
      ))
        0: begin
          bound_plan[q] += 1;
          cq_drv[CqClQm].push_back(cq_new(CqOpBind, SrcQm, q, 0));
        end
        1: begin
          if (bound_plan[q] > 0) begin
            bound_plan[q] -= 1;
            cq_drv[CqClQm].push_back(cq_new(CqOpUnbind, SrcQm, q, 0));
          end
        end
        default: cq_drv[CqClQm].push_back(cq_new(CqOpQuery, SrcQm, q, 0));
      endcase
    end
    if (cq_drv[CqClRst].size() < DriverDepth && $urandom_range(0, 15) == 0)
      cq_drv[CqClRst].push_back(cq_new(CqOpQuery, SrcRst, pick_queue(), 0));
  endtask

  // ---------------------------------------------------------------------------
  // CYCLE LOOP
  // ---------------------------------------------------------------------------
  logic [NumQueues-1:0] elig_hist[8];
  int elig_quiet;  // cycles left before eligibility is compared again
  logic clear_pulse;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (sq_op_ready != '0 || cq_op_ready != '0 || db_ready || r_ready || evt_valid || ar_valid ||
          sq_rsp_valid || cq_rsp_valid)
        fail("a port moves while the unit is in reset");
      model_clear_sq();
      model_clear_cq();
      sq_exp.delete();
      cq_exp.delete();
      sq_evt_exp.delete();
      cq_evt_exp.delete();
      for (int i = 0; i < int'(NumSqClients); i++) sq_drv[i].delete();
      for (int i = 0; i < int'(NumCqClients); i++) cq_drv[i].delete();
      db_drv.delete();
      for (int q = 0; q < int'(NumQueues); q++) begin
        owed[q] = 0;
        unread[q] = 0;
        last_grant[q] = 0;
        claims_open[q] = 0;
        resv_free[q] = 0;
        bound_plan[q] = 0;
      end
      sq_op_valid <= '0;
      cq_op_valid <= '0;
      db_valid <= 1'b0;
      elig_quiet <= 8;
    end else begin
      // Responses, applied to the model in pipe order
      while (sq_exp.size() != 0 && sq_exp[0].clear) begin
        model_clear_sq();
        void'(sq_exp.pop_front());
      end
      while (cq_exp.size() != 0 && cq_exp[0].clear) begin
        model_clear_cq();
        void'(cq_exp.pop_front());
      end
      if (sq_rsp_valid && sq_rsp.kind == SqOpPage) begin
        // The walker's own op, answered in pipe order between client ops
        if (!Enterprise || sq_rsp.src != SrcRegs) fail("SQ page response out of place");
        page_rsps++;
      end else if (sq_rsp_valid) begin
        if (sq_exp.size() == 0) fail("SQ response with no op");
        else begin
          sq_model_t saved;
          hn_sq_rsp_t e;
          int q;
          q = int'(sq_exp[0].op.qid);
          saved = sqm[q];
          e = model_sq(sq_exp[0].op, sq_exp[0].ctrl);
          // A list SQ whose page has not arrived grants nothing
          if (e.kind == SqOpClaim && e.ok && !saved.pc && !sq_rsp.ok && sq_rsp.count == '0) begin
            sqm[q] = saved;
            e.ok = 1'b0;
            e.count = '0;
            page_misses++;
          end else if (e.kind == SqOpClaim && e.ok && !saved.pc) begin
            list_claims++;
          end
          check_sq_rsp(sq_rsp, e, sq_exp[0].cycle);
          void'(sq_exp.pop_front());
          if (sq_rsp.src == SrcFetch && sq_rsp.kind == SqOpClaim) begin
            owed[sq_rsp.qid] += int'(sq_rsp.count);
            unread[sq_rsp.qid] += int'(sq_rsp.count);
            last_grant[sq_rsp.qid] = int'(sq_rsp.count);
            if (claims_open[sq_rsp.qid] > 0) claims_open[sq_rsp.qid]--;
          end
        end
      end
      if (cq_rsp_valid && cq_rsp.kind == CqOpPage) begin
        if (!Enterprise || cq_rsp.src != SrcRegs) fail("CQ page response out of place");
        page_rsps++;
      end else if (cq_rsp_valid) begin
        if (cq_exp.size() == 0) fail("CQ response with no op");
        else begin
          cq_model_t saved;
          hn_cq_rsp_t e;
          int q;
          q = int'(cq_exp[0].op.qid);
          saved = cqm[q];
          e = model_cq(cq_exp[0].op, cq_exp[0].ctrl);
          if (e.kind == CqOpPost && e.ok && !saved.pc && !cq_rsp.ok) begin
            // A post refused for a missing page keeps its reservation
            cqm[q] = saved;
            e.ok   = 1'b0;
            page_misses++;
            posts_taken--;
            if (cq_rsp.src == SrcCpl) resv_free[q] += 1;
          end else if (e.kind == CqOpPost && e.ok && !saved.pc) begin
            list_posts++;
          end
          check_cq_rsp(cq_rsp, e, cq_exp[0].cycle);
          void'(cq_exp.pop_front());
          if (cq_rsp.kind == CqOpReserve && cq_rsp.src == SrcFetch && !cq_rsp.ok) begin
            refused_cq[q] = 1;
            refusals_seen++;
          end else if ((cq_rsp.kind == CqOpHead || cq_rsp.kind == CqOpUnreserve) && cq_rsp.ok) begin
            if (refused_cq.exists(q)) wakes_after_refusal++;
            refused_cq.delete(q);
          end
          if (cq_rsp.src == SrcFetch && cq_rsp.kind == CqOpReserve)
            resv_free[cq_rsp.qid] += int'(cq_rsp.count);
        end
      end

      // Events, SQ and CQ streams may interleave
      if (evt_valid && evt_ready) begin
        hn_event_t e;
        if (evt.arg[31]) begin
          if (cq_evt_exp.size() == 0) fail("unexpected CQ doorbell event");
          else e = cq_evt_exp.pop_front();
        end else begin
          if (sq_evt_exp.size() == 0) fail("unexpected SQ doorbell event");
          else e = sq_evt_exp.pop_front();
        end
        if (evt != e) fail($sformatf("event got %p exp %p", evt, e));
        evt_checked++;
      end

      // Accepted ops wait for their answers
      for (int i = 0; i < int'(NumSqClients); i++) begin
        if (sq_op_valid[i] && sq_op_ready[i]) sq_exp.push_back('{0, sq_op[i], ctrl, cycle});
      end
      if (db_valid && db_ready) begin
        if (db.is_cq) begin
          hn_cq_op_t op;
          op = cq_new(CqOpHead, SrcRegs, int'(db.qid), int'(db.value));
          op.tag = '0;
          cq_exp.push_back('{0, op, ctrl, cycle});
        end else begin
          sq_exp.push_back('{0, sq_new(SqOpTail, SrcRegs, int'(db.qid), int'(db.value)), ctrl, cycle
                           });
        end
      end
      for (int i = 0; i < int'(NumCqClients); i++) begin
        if (cq_op_valid[i] && cq_op_ready[i]) cq_exp.push_back('{0, cq_op[i], ctrl, cycle});
      end
      if (ctrl.clear) begin
        sq_exp.push_back('{1, '0, ctrl, cycle});
        cq_exp.push_back('{1, '0, ctrl, cycle});
        elig_quiet <= 8;
      end

      // Eligibility follows the answered ops within a cycle. A list SQ may be
      // held back further while its page is on its way.
      begin
        logic [NumQueues-1:0] now;
        logic [NumQueues-1:0] list;
        now  = model_elig();
        list = model_list();
        if (elig_quiet > 0) elig_quiet <= elig_quiet - 1;
        else if (!ctrl.clear) begin
          for (int q = 0; q < int'(NumQueues); q++) begin
            if (list[q]) begin
              if (sq_elig[q] && !now[q] && !elig_hist[0][q])
                fail($sformatf("list sq_elig[%0d] set with nothing to fetch", q));
            end else if (now[q] == elig_hist[0][q] && sq_elig[q] != now[q]) begin
              fail($sformatf("sq_elig[%0d] is %0b, model %0b", q, sq_elig[q], now[q]));
            end
          end
          elig_checked++;
        end
        for (int i = 7; i > 0; i--) elig_hist[i] <= elig_hist[i-1];
        elig_hist[0] <= now;
      end

      // Traffic
      if (gen_en) generate_traffic();

      // Valid/ready sources, an offer stays until taken
      for (int i = 0; i < int'(NumSqClients); i++) begin
        if (!sq_op_valid[i] || sq_op_ready[i]) begin
          if (sq_drv[i].size() != 0 && $urandom_range(0, 99) < accept_pct) begin
            sq_op_valid[i] <= 1'b1;
            sq_op[i] <= sq_drv[i].pop_front();
          end else begin
            sq_op_valid[i] <= 1'b0;
          end
        end
      end
      for (int i = 0; i < int'(NumCqClients); i++) begin
        if (!cq_op_valid[i] || cq_op_ready[i]) begin
          if (cq_drv[i].size() != 0 && $urandom_range(0, 99) < accept_pct) begin
            cq_op_valid[i] <= 1'b1;
            cq_op[i] <= cq_drv[i].pop_front();
          end else begin
            cq_op_valid[i] <= 1'b0;
          end
        end
      end
      if (!db_valid || db_ready) begin
        if (db_drv.size() != 0 && $urandom_range(0, 99) < accept_pct) begin
          db_valid <= 1'b1;
          db <= db_drv.pop_front();
        end else begin
          db_valid <= 1'b0;
        end
      end

      evt_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // HOST MEMORY
  // ---------------------------------------------------------------------------
  typedef struct {
    longint due;
    hn_r_t  r;
  } read_t;

  read_t reads[$];
  bit err_next;  // answer the next list read with an error

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      r_valid  <= 1'b0;
      ar_ready <= 1'b0;
    end else begin
      if (ar_valid && ar_ready) begin
        read_t rd;
        longint unsigned line;
        if (ar.len != '0 || ar.cmb || int'(ar.id) < int'(IdPgBase) ||
            int'(ar.id) >= int'(IdPgBase) + int'(PgIds))
          fail($sformatf("bad page read %p", ar));
        if (ar.addr[2:0] != 3'd0 || !host_mem.exists(ar.addr))
          fail($sformatf("page read at %h, outside every queue list", ar.addr));
        line = {ar.addr[63:5], 5'd0};
        rd.r.id = ar.id;
        rd.r.last = 1'b1;
        rd.r.resp = err_next ? AxiSlvErr : AxiOkay;
        err_next = 1'b0;
        for (int i = 0; i < 4; i++) begin
          longint unsigned a;
          a = line + longint'(8 * i);
          rd.r.data[i*64+:64] = host_mem.exists(a) ? host_mem[a] : {$urandom, $urandom};
        end
        rd.due = cycle + longint'($urandom_range(3, 40));
        reads.push_back(rd);
        list_reads++;
      end

      // Returns in any order once due, held until taken
      if (!r_valid || r_ready) begin
        int pick;
        pick = -1;
        for (int i = 0; i < reads.size(); i++) begin
          if (reads[i].due <= cycle && (pick < 0 || $urandom_range(0, 1) == 0)) pick = i;
        end
        if (pick >= 0) begin
          r_valid <= 1'b1;
          r <= reads[pick].r;
          reads.delete(pick);
        end else begin
          r_valid <= 1'b0;
        end
      end
      ar_ready <= $urandom_range(0, 1);
    end
  end

  // A queue of size entries in a PRP list, with a chain entry at the end of
  // every full list page. Returns the list base.
  function automatic longint unsigned build_list(int size, int entry, int mps);
    longint unsigned page_bytes;
    longint unsigned base;
    longint unsigned list_page;
    longint unsigned pages[$];
    int npages;
    int slot;
    int per_list;
    page_bytes = longint'(4096) << mps;
    npages = int'((longint'(size) * entry + page_bytes - 1) / page_bytes);
    per_list = int'(page_bytes / 8);
    next_list_page = (next_list_page + page_bytes - 1) / page_bytes * page_bytes;
    base = next_list_page;
    list_page = base;
    next_list_page += page_bytes;
    slot = 0;
    for (int i = 0; i < npages; i++) begin
      longint unsigned data_page;
      if (slot == per_list - 1 && npages - i > 1) begin
        host_mem[list_page+8*slot] = next_list_page;
        list_page = next_list_page;
        next_list_page += page_bytes;
        slot = 0;
      end
      data_page = {28'($urandom), $urandom} * page_bytes;
      host_mem[list_page+8*slot] = data_page;
      pages.push_back(data_page);
      slot++;
    end
    list_pages[base] = pages;
    return base;
  endfunction

  // Nothing may stay unanswered for long
  always @(posedge clk) begin
    if (rst_n) begin
      if (sq_exp.size() != 0 && cycle - sq_exp[0].cycle > longint'(2 * RspLimit)) begin
        $fatal(1, "SQ op at cycle %0d never answered", sq_exp[0].cycle);
      end
      if (cq_exp.size() != 0 && cycle - cq_exp[0].cycle > longint'(2 * RspLimit)) begin
        $fatal(1, "CQ op at cycle %0d never answered", cq_exp[0].cycle);
      end
    end
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while (!(drivers_empty() && sq_exp.size() == 0 && cq_exp.size() == 0 && idle &&
             sq_evt_exp.size() == 0 && cq_evt_exp.size() == 0)) begin
      @(posedge clk);
      guard++;
      if (guard > 5000) $fatal(1, "drain did not finish");
    end
    // With nothing in flight every list SQ knows the page it fetches from
    @(posedge clk);
    if (sq_elig != model_elig() && !fatal)
      fail($sformatf("quiet sq_elig %h, model %h", sq_elig, model_elig()));
  endtask

  // Delete and create queues while traffic is stopped
  task automatic reconfigure();
    logic [3:0] new_mps;
    logic [3:0] new_sqes;
    logic [3:0] new_cqes;
    gen_en = 1'b0;
    drain();
    new_mps  = 4'($urandom_range(0, 4));
    new_sqes = $urandom_range(0, 1) ? 4'd7 : 4'd6;
    new_cqes = $urandom_range(0, 1) ? 4'd5 : 4'd4;
    // The page size holds while queues exist, so a change rebuilds every list queue
    if (new_mps != ctrl.mps) begin
      for (int q = 0; q < int'(TestQueues); q++) begin
        if (sqm[q].valid && !sqm[q].pc) sq_drv[SqClQm].push_back(sq_new(SqOpDelete, SrcQm, q, 0));
        if (cqm[q].valid && !cqm[q].pc) cq_drv[CqClQm].push_back(cq_new(CqOpDelete, SrcQm, q, 0));
      end
      drain();
    end
    ctrl.mps <= new_mps;
    ctrl.iosqes <= new_sqes;
    ctrl.iocqes <= new_cqes;
    @(posedge clk);
    for (int q = 0; q < int'(TestQueues); q++) begin
      int choice;
      choice = int'($urandom_range(0, 5));
      if (choice == 0) begin
        sq_drv[SqClQm].push_back(sq_new(SqOpDelete, SrcQm, q, 0));
        cq_drv[CqClQm].push_back(cq_new(CqOpDelete, SrcQm, q, 0));
      end else if (choice < 4 || !sqm[q].valid) begin
        hn_sq_op_t sop;
        hn_cq_op_t cop;
        int client;
        client = (q == 0) ? SqClRst : SqClQm;
        sop = sq_new(SqOpCreate, (q == 0) ? SrcRst : SrcQm, q, 0);
        sop.create.base = {32'($urandom), 20'($urandom), 12'h000};
        if ($urandom_range(0, 3) == 0) sop.create.base[63:32] = 32'hFFFF_FFFF;
        sop.create.qsize = QSizeW'(pick_size() - 1);
        sop.create.pc = 1'b1;
        if (Enterprise && q != 0 && $urandom_range(0, 2) == 0) begin
          sop.create.pc = 1'b0;
          sop.create.cmb = 1'b0;
          sop.create.base =
              build_list(int'(sop.create.qsize) + 1, (new_sqes == 4'd7) ? 128 : 64, int'(new_mps));
        end
        sop.create.cmb = $urandom_range(0, 1);
        sop.create.cqid = QidW'($urandom_range(0, TestQueues - 1));
        sop.create.qprio = 2'($urandom);
        sop.create.nvmset = NvmSetW'($urandom);
        sq_drv[client].push_back(sop);
        cop = cq_new(CqOpCreate, (q == 0) ? SrcRst : SrcQm, q, 0);
        cop.create.base = {32'($urandom), 20'($urandom), 12'h000};
        cop.create.qsize = QSizeW'(pick_size() - 1);
        cop.create.pc = 1'b1;
        if (Enterprise && q != 0 && q != NoReserveCq && $urandom_range(0, 2) == 0) begin
          cop.create.pc = 1'b0;
          cop.create.cmb = 1'b0;
          cop.create.base =
              build_list(int'(cop.create.qsize) + 1, (new_cqes == 4'd5) ? 32 : 16, int'(new_mps));
        end
        cop.create.cmb = $urandom_range(0, 1);
        cop.create.vector = VecW'($urandom_range(0, NumVectors - 1));
        cop.create.ien = $urandom_range(0, 1);
        cq_drv[client].push_back(cop);
      end
    end
    drain();
    for (int q = 0; q < int'(NumQueues); q++) begin
      owed[q] = 0;
      unread[q] = 0;
      last_grant[q] = 0;
      claims_open[q] = 0;
      resv_free[q] = 0;
      bound_plan[q] = 0;
    end
    // A claim or post that finds nothing is checked here on a quiet queue
    sq_drv[SqClFetch].push_back(sq_new(SqOpClaim, SrcFetch, 1, 8));
    cq_drv[CqClCpl].push_back(cq_new(CqOpPost, SrcCpl, 1, 0));
    drain();
  endtask

  // A query of an SQ follows its mark, delete or create two cycles behind, so
  // the query reads the queue state while that op writes it.
  task automatic state_follow(hn_sq_op_t op);
    sq_drv[SqClQm].push_back(op);
    @(posedge clk);
    sq_drv[SqClRst].push_back(sq_new(SqOpQuery, SrcRst, int'(op.qid), 0));
    drain();
  endtask

  task automatic state_forward();
    hn_sq_op_t sop;
    accept_pct = 100;
    for (int q = 1; q < int'(TestQueues); q++) begin
      if (!sqm[q].valid) begin
        sop = sq_new(SqOpCreate, SrcQm, q, 0);
        sop.create.base = {32'($urandom), 20'($urandom), 12'h000};
        sop.create.qsize = QSizeW'(pick_size() - 1);
        sop.create.pc = 1'b1;
        sop.create.cqid = QidW'(q);
        state_follow(sop);
      end
      state_follow(sq_new(SqOpMarkDel, SrcQm, q, 0));
      state_follow(sq_new(SqOpDelete, SrcQm, q, 0));
      sop = sq_new(SqOpCreate, SrcQm, q, 0);
      sop.create.base = {32'($urandom), 20'($urandom), 12'h000};
      sop.create.qsize = QSizeW'(pick_size() - 1);
      sop.create.pc = 1'b1;
      sop.create.cqid = QidW'(q);
      state_follow(sop);
    end
  endtask

  // One list SQ walked across list pages, its chain entries and its wrap
  task automatic long_walk();
    hn_sq_op_t sop;
    int q;
    int size;
    int fetched;
    int stall;
    q = 1;
    size = 65536;
    ctrl.mps <= 4'd0;
    ctrl.iosqes <= 4'd7;
    @(posedge clk);
    sop = sq_new(SqOpCreate, SrcQm, q, 0);
    sop.create.qsize = QSizeW'(size - 1);
    sop.create.cqid = QidW'(1);
    sop.create.base = build_list(size, 128, 0);
    sq_drv[SqClQm].push_back(sop);
    drain();
    for (int q2 = 0; q2 < int'(NumQueues); q2++) begin
      owed[q2]   = 0;
      unread[q2] = 0;
    end
    fetched = 0;
    accept_pct = 100;
    // Two list pages hold 1,022 data pages of 32 entries
    while (fetched < 34000) begin
      int tail;
      int start;
      start = sqm[q].fetch;
      tail  = (start + 2000) % size;
      db_drv.push_back('{qid: QidW'(q), is_cq: 1'b0, value: 16'(tail)});
      drain();
      stall = 0;
      while (sqm[q].fetch != tail) begin
        int last_pos;
        last_pos = sqm[q].fetch;
        sq_drv[SqClFetch].push_back(sq_new(SqOpClaim, SrcFetch, q, 8));
        while (sq_drv[SqClFetch].size() > 2) @(posedge clk);
        // Claims that find the next page missing grant nothing, so wait for it
        if (sq_elig[q] == 1'b0) repeat (4) @(posedge clk);
        stall = (sqm[q].fetch == last_pos) ? stall + 1 : 0;
        if (stall > 500) $fatal(1, "long walk stuck at fetch pointer %0d", sqm[q].fetch);
      end
      drain();
      fetched += 2000;
      // Keep the outstanding count in range
      for (int i = 0; i < owed[q]; i++) begin
        sq_drv[SqClCpl].push_back(sq_new(SqOpRetire, SrcCpl, q, 0));
        while (sq_drv[SqClCpl].size() > 2) @(posedge clk);
      end
      owed[q] = 0;
      unread[q] = 0;
      last_grant[q] = 0;
      claims_open[q] = 0;
      drain();
    end
    $display("long walk: fetch pointer %0d after %0d list claims", sqm[q].fetch, list_claims);
    if (sqm[q].fetch < 16400 && sqm[q].fetch > 2000)
      fail("long walk did not pass the second list page");
  endtask

  // One list CQ posted across its pages and around its end several times
  task automatic cq_long_walk();
    hn_cq_op_t cop;
    int q;
    int size;
    int posted;
    int stall;
    q = 3;
    size = 4096;
    ctrl.mps <= 4'd0;
    ctrl.iocqes <= 4'd4;
    @(posedge clk);
    cop = cq_new(CqOpCreate, SrcQm, q, 0);
    cop.create.qsize = QSizeW'(size - 1);
    cop.create.base = build_list(size, 16, 0);
    cq_drv[CqClQm].push_back(cop);
    drain();
    resv_free[q] = 0;
    posted = 0;
    stall = 0;
    while (posted < 3 * size) begin
      int last_pos;
      last_pos = cqm[q].tail;
      cq_drv[CqClFetch].push_back(cq_new(CqOpReserve, SrcFetch, q, 64));
      drain();
      while (resv_free[q] > 0) begin
        resv_free[q] -= 1;
        cq_drv[CqClCpl].push_back(cq_new(CqOpPost, SrcCpl, q, 0));
        while (cq_drv[CqClCpl].size() > 2) @(posedge clk);
      end
      drain();
      // The host consumes everything posted
      db_drv.push_back('{qid: QidW'(q), is_cq: 1'b1, value: 16'(cqm[q].tail)});
      drain();
      posted += wrap_sub(cqm[q].tail, last_pos, size);
      stall = (cqm[q].tail == last_pos) ? stall + 1 : 0;
      if (stall > 200) $fatal(1, "CQ walk stuck at tail %0d", cqm[q].tail);
    end
    // Give back what is still held
    if (resv_free[q] > 0) begin
      cq_drv[CqClFetch].push_back(cq_new(CqOpUnreserve, SrcFetch, q, resv_free[q]));
      resv_free[q] = 0;
      drain();
    end
    $display("CQ long walk: %0d entries posted, %0d list posts in all", posted, list_posts);
  endtask

  // An error on a list read stops the controller
  task automatic page_error();
    hn_sq_op_t sop;
    int guard;
    err_next = 1'b1;
    sop = sq_new(SqOpCreate, SrcQm, 2, 0);
    sop.create.qsize = QSizeW'(99);
    sop.create.cqid = QidW'(1);
    sop.create.base = build_list(100, 64, int'(ctrl.mps));
    if (fatal) fail("fatal before the error");
    sq_drv[SqClQm].push_back(sop);
    guard = 0;
    while (!fatal && guard < 200) begin
      @(posedge clk);
      guard++;
    end
    if (!fatal) fail("list read error did not raise fatal");
    drain();
    ctrl.clear <= 1'b1;
    @(posedge clk);
    ctrl.clear <= 1'b0;
    wait_cycles(2);
    drain();
    if (fatal) fail("fatal kept after the controller reset");
  endtask

  task automatic hard_reset();
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    // An offer in the first cycle after reset must be taken later as usual
    db_drv.push_back('{qid: QidW'(1), is_cq: 1'b0, value: 16'd1});
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    sq_checked = 0;
    cq_checked = 0;
    evt_checked = 0;
    elig_checked = 0;
    claims_granted = 0;
    posts_taken = 0;
    posts_refused = 0;
    wraps_seen = 0;
    list_claims = 0;
    list_posts = 0;
    page_misses = 0;
    refusals_seen = 0;
    wakes_after_refusal = 0;
    page_rsps = 0;
    list_reads = 0;
    err_next = 1'b0;
    next_list_page = 64'h0000_7000_0000_0000;
    gen_en = 1'b0;
    accept_pct = 80;
    ctrl = '0;
    ctrl.ready = 1'b1;
    ctrl.fetch_en = 1'b1;
    ctrl.post_en = 1'b1;
    ctrl.iosqes = 4'd6;
    ctrl.iocqes = 4'd4;
    sq_op_valid = '0;
    sq_op = '0;
    cq_op_valid = '0;
    cq_op = '0;
    db_valid = 1'b0;
    db = '0;
    evt_ready = 1'b1;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;

    for (int round = 0; round < int'(Rounds); round++) begin
      reconfigure();
      accept_pct = (round % 2 == 0) ? 90 : 40;
      gen_en = 1'b1;
      if (round == 2) begin
        // Controller reset with traffic in the pipes
        wait_cycles(RoundCycles / 2);
        ctrl.clear <= 1'b1;
        gen_en = 1'b0;
        @(posedge clk);
        ctrl.clear <= 1'b0;
      end else if (round == 4) begin
        wait_cycles(RoundCycles / 2);
        gen_en = 1'b0;
        hard_reset();
      end else begin
        wait_cycles(RoundCycles);
      end
    end
    gen_en = 1'b0;
    drain();
    state_forward();
    if (Enterprise) begin
      long_walk();
      cq_long_walk();
      page_error();
    end

    $display("SQ responses %0d, CQ responses %0d, events %0d, eligibility checks %0d", sq_checked,
             cq_checked, evt_checked, elig_checked);
    $display("claims granted %0d, queue wraps %0d, posts taken %0d, posts refused %0d",
             claims_granted, wraps_seen, posts_taken, posts_refused);
    $display("list claims %0d, list posts %0d, page misses %0d, page ops %0d, list reads %0d",
             list_claims, list_posts, page_misses, page_rsps, list_reads);
    if (claims_granted < 100 || posts_taken < 100 || evt_checked < 10 || posts_refused < 10 ||
        wraps_seen < 5)
      fail("traffic too thin to trust the run");
    if (Enterprise && (list_claims < 3000 || list_posts < 50 || page_rsps < 500))
      fail("list queues too little used to trust the run");
    $display("reservations refused %0d, room events after a refusal %0d", refusals_seen,
             wakes_after_refusal);
    if (refusals_seen < 10 || wakes_after_refusal < 10)
      fail("refused reservations and the room events after them too rare");
    if (!Enterprise && list_reads != 0) fail("page read in the boot build");
    if (errors != 0) $fatal(1, "FAIL with %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
