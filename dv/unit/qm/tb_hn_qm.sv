// Self-checking testbench of the queue management engine.
module tb_hn_qm;
  import hn_pkg::*;

  localparam longint unsigned Watchdog = 3000000;
  localparam longint unsigned StallLimit = 60000;  // cycles without a completion while busy
  localparam logic [63:0] ListArea = 64'h0000_0040_0000_0000;
  localparam logic [63:0] QueueArea = 64'h0000_0010_0000_0000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  hn_ctrl_t ctrl;
  hn_fw_cfg_t fw_cfg;
  logic [63:0] cmbmsc;
  logic adm_valid;
  logic adm_ready;
  hn_adm_cmd_t adm;
  hn_part_t [NumFunctions-1:0] part;
  logic sq_op_valid;
  logic sq_op_ready;
  hn_sq_op_t sq_op;
  logic sq_rsp_valid;
  hn_sq_rsp_t sq_rsp;
  logic cq_op_valid;
  logic cq_op_ready;
  hn_cq_op_t cq_op;
  logic cq_rsp_valid;
  hn_cq_rsp_t cq_rsp;
  logic ar_valid;
  logic ar_ready;
  hn_ax_t ar;
  logic r_valid;
  logic r_ready;
  hn_r_t r;
  logic abort_valid;
  logic abort_ready;
  hn_abort_req_t abort_req;
  logic abort_rsp_valid;
  hn_abort_rsp_t abort_rsp;
  logic ctl_valid;
  logic ctl_ready;
  hn_be_ctl_t ctl;
  logic ack_valid;
  hn_be_rsp_t ack;
  logic cpl_valid;
  logic cpl_ready;
  hn_complete_t cpl;
  logic [QidW-1:0] claim_qid;
  logic claim_busy;
  logic idle;

  always #1 clk_i = !clk_i;

  hn_qm u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctrl_i           (ctrl),
      .fw_cfg_i         (fw_cfg),
      .cmbmsc_i         (cmbmsc),
      .part_i           (part),
      .adm_valid_i      (adm_valid),
      .adm_ready_o      (adm_ready),
      .adm_i            (adm),
      .sq_op_valid_o    (sq_op_valid),
      .sq_op_ready_i    (sq_op_ready),
      .sq_op_o          (sq_op),
      .sq_rsp_valid_i   (sq_rsp_valid),
      .sq_rsp_i         (sq_rsp),
      .cq_op_valid_o    (cq_op_valid),
      .cq_op_ready_i    (cq_op_ready),
      .cq_op_o          (cq_op),
      .cq_rsp_valid_i   (cq_rsp_valid),
      .cq_rsp_i         (cq_rsp),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (ar_ready),
      .ar_o             (ar),
      .r_valid_i        (r_valid),
      .r_ready_o        (r_ready),
      .r_i              (r),
      .abort_valid_o    (abort_valid),
      .abort_ready_i    (abort_ready),
      .abort_o          (abort_req),
      .abort_rsp_valid_i(abort_rsp_valid),
      .abort_rsp_i      (abort_rsp),
      .ctl_valid_o      (ctl_valid),
      .ctl_ready_i      (ctl_ready),
      .ctl_o            (ctl),
      .ack_valid_i      (ack_valid),
      .ack_i            (ack),
      .claim_qid_o      (claim_qid),
      .claim_busy_i     (claim_busy),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (cpl_ready),
      .cpl_o            (cpl),
      .idle_o           (idle)
  );

  // ---------------------------------------------------------------------------
  // TEST STATE
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [7:0] opc;
    logic [63:0] prp1;
    logic [31:0] cdw10;
    logic [31:0] cdw11;
    logic [31:0] cdw12;
    logic [TagW-1:0] tag;
    logic [GenW-1:0] gen;
  } cmd_t;

  typedef struct {
    logic [TagW-1:0] tag;
    logic [GenW-1:0] gen;
    hn_status_t status;
    logic [31:0] dw0;
  } exp_cpl_t;

  typedef enum int {
    EffSq,
    EffCq,
    EffLook,
    EffCtl
  } eff_kind_e;

  typedef struct {
    eff_kind_e kind;
    int op;  // pipe op kind or control kind
    int qid;
    hn_qcreate_t create;
    logic [15:0] cid;
    logic [TagW-1:0] tag;
    logic [GenW-1:0] gen;
  } eff_t;

  typedef struct {
    logic at_ftl;
    logic [TagW-1:0] tag;
    logic [GenW-1:0] gen;
  } abort_ent_t;

  typedef struct {
    longint due;
    logic [MAxiIdW-1:0] id;
    logic [63:0] addr;
    int beats;
    int beat;
  } rd_t;

  longint cycle = 0;
  longint last_progress = 0;
  int errors = 0;
  int cmds_sent = 0;
  int cpls_seen = 0;
  int walks_ok = 0;
  int walks_bad = 0;
  int limit_hits = 0;
  int polls_waited = 0;
  int claim_waits = 0;
  int delete_waits = 0;  // Delete I/O CQ refused while a list read is out
  int busy_resets = 0;  // resets that found commands in the engine
  int seen_status[int];  // completions by {SCT, SC}
  bit in_reset = 0;  // controller reset window, completions may be dropped
  int ready_pct = 70;

  cmd_t pend_cmds[$];
  exp_cpl_t exp_q[$];
  exp_cpl_t exp_imm[$];
  eff_t eff_q[$];
  logic [TagW-1:0] next_tag = '0;

  // reference state
  int ref_nsqa;
  int ref_ncqa;
  bit ref_created;
  bit ref_sq_valid[NumQueues];
  bit ref_sq_del[NumQueues];
  int ref_sq_cqid[NumQueues];
  bit ref_cq_valid[NumQueues];
  int ref_cq_bound[NumQueues];
  int ref_aborts;

  // queue pipe model
  bit m_sq_valid[NumQueues];
  bit m_sq_del[NumQueues];
  int m_sq_cqid[NumQueues];
  int m_sq_out[NumQueues];
  int m_sq_claims[NumQueues];  // claims of the fetch engine still open, in cycles
  bit m_sq_acked[NumQueues];
  bit m_cq_valid[NumQueues];
  int m_cq_bound[NumQueues];
  hn_sq_rsp_t sq_rsp_q[$];
  longint sq_due_q[$];
  hn_cq_rsp_t cq_rsp_q[$];
  longint cq_due_q[$];

  // abort index, control and memory models
  abort_ent_t abort_tab[int unsigned];
  hn_abort_rsp_t look_q[$];
  longint look_due_q[$];
  int ack_sqid_q[$];
  longint ack_due_q[$];
  logic [63:0] mem[logic [63:0]];
  bit err_line[logic [63:0]];
  rd_t rd_q[$];
  bit id_busy[QmIds];
  logic [63:0] list_next = ListArea;
  bit ar_valid_prev = 0;
  bit abort_prev = 0;

  bit adm_taken = 0;
  bit abort_tags[logic [TagW-1:0]];  // Aborts that go through the engine

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // Abort completions of the engine lower the count of queued Aborts
  function automatic bit is_engine_abort(input logic [TagW-1:0] tag);
    if (abort_tags.exists(tag)) begin
      abort_tags.delete(tag);
      return 1;
    end
    return 0;
  endfunction

  function automatic void fail(input string msg);
    $error("tb_hn_qm: cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic int rnd(input int lo, input int hi);
    return int'($urandom_range(hi, lo));
  endfunction

  function automatic hn_status_t st(input logic [2:0] sct, input logic [7:0] sc);
    hn_status_t s;
    s = '0;
    s.sct = sct;
    s.sc = sc;
    s.dnr = !((sct == 3'h0) && (sc == 8'h00));
    return s;
  endfunction

  // Vectors a Create I/O CQ may name. Every command here is the PF's.
  function automatic int vector_count();
    return SriovEn ? int'(part[0].num_vec) : NumVectors;
  endfunction

  function automatic longint page_bytes();
    return longint'(4096) << ctrl.mps;
  endfunction

  // CMB host range, computed with wide arithmetic
  function automatic bit in_cmb(input logic [63:0] addr);
    logic [64:0] cba;
    logic [64:0] a;
    if (!CmbEn || !cmbmsc[1]) return 0;
    cba = {1'b0, cmbmsc[63:12], 12'h000};
    if (cba + 65'd32768 > 65'h1_0000_0000_0000_0000) return 0;
    a = {1'b0, addr};
    return (a >= cba) && (a < cba + 65'd32768);
  endfunction

  function automatic longint cmb_offset(input logic [63:0] addr);
    return longint'(addr - {cmbmsc[63:12], 12'h000});
  endfunction

  function automatic logic [63:0] rd64(input logic [63:0] a);
    if (mem.exists(a)) return mem[a];
    return 64'h0;
  endfunction

  // First failing entry of a queue PRP list, in walk order. Returns success when clean.
  function automatic hn_status_t ref_walk(input logic [63:0] base, input longint qbytes);
    longint p;
    longint e;
    longint left;
    logic [63:0] list;
    p = page_bytes();
    e = p / 8;
    left = (qbytes + p - 1) / p;
    list = base;
    while (left > 0) begin
      longint n;
      bit chain;
      chain = (left > e);
      n = chain ? e : left;
      for (longint i = 0; i < n; i++) begin
        logic [63:0] a;
        logic [63:0] v;
        a = list + 64'(8 * i);
        if (err_line.exists({a[63:5], 5'd0})) return st(SctGeneric, ScDataXferError);
        v = rd64(a);
        if ((v & 64'(p - 1)) != 0) return st(SctGeneric, ScPrpOffsetInvalid);
        if (in_cmb(v)) return st(SctGeneric, ScInvalidCmbUse);
      end
      if (chain) begin
        list = rd64(list + 64'(8 * (e - 1)));
        left = left - (e - 1);
      end else begin
        left = 0;
      end
    end
    return st(SctGeneric, ScSuccess);
  endfunction

  function automatic eff_t eff(input eff_kind_e kind, input int op, input int qid);
    eff_t x;
    x = '{kind: kind, op: op, qid: qid, create: '0, cid: '0, tag: '0, gen: '0};
    return x;
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  // Predicts completion and side effects of one command, in engine order.
  function automatic void ref_run(input cmd_t c);
    exp_cpl_t x;
    hn_status_t s;
    int qid;
    int qsize;
    bit pc;
    int es;
    longint qbytes;
    longint p;
    eff_t f;
    x.tag = c.tag;
    x.gen = c.gen;
    x.dw0 = '0;
    s = st(SctGeneric, ScSuccess);
    qid = int'(c.cdw10[15:0]);
    qsize = int'(c.cdw10[31:16]);
    pc = c.cdw11[0];
    p = page_bytes();

    unique case (c.opc)
      AdmCreateIoCq, AdmCreateIoSq: begin
        bit is_cq;
        int cqid;
        int iv;
        int nvm;
        is_cq = (c.opc == AdmCreateIoCq);
        es = is_cq ? int'(ctrl.iocqes) : int'(ctrl.iosqes);
        qbytes = longint'(qsize + 1) << es;
        cqid = int'(c.cdw11[31:16]);
        iv = int'(c.cdw11[31:16]);
        nvm = int'(c.cdw12[15:0]);
        if (is_cq ? (es < 4 || es > 5) : (es < 6 || es > 7)) s = st(SctCmdSpecific, ScInvalidQSize);
        else if (qid == 0) s = st(SctCmdSpecific, ScInvalidQid);
        else if (qid > (is_cq ? ref_ncqa : ref_nsqa) + 1) s = st(SctCmdSpecific, ScInvalidQid);
        else if (is_cq ? ref_cq_valid[qid] : ref_sq_valid[qid])
          s = st(SctCmdSpecific, ScInvalidQid);
        else if (qsize == 0) s = st(SctCmdSpecific, ScInvalidQSize);
        else if (!pc && CapCqr) s = st(SctGeneric, ScInvalidField);
        else if (in_cmb(c.prp1) && !pc) s = st(SctGeneric, ScInvalidCmbUse);
        else if (in_cmb(c.prp1) && (cmb_offset(c.prp1) + qbytes > 32768)) begin
          s = st(SctGeneric, ScInvalidCmbUse);
        end else if ((c.prp1 & 64'(p - 1)) != 0) s = st(SctGeneric, ScPrpOffsetInvalid);
        else if (is_cq && iv >= vector_count()) s = st(SctCmdSpecific, ScInvalidVector);
        else if (!is_cq && cqid == 0) s = st(SctCmdSpecific, ScInvalidQid);
        else if (!is_cq && cqid > ref_ncqa + 1) s = st(SctCmdSpecific, ScInvalidQid);
        else if (!is_cq && !ref_cq_valid[cqid]) s = st(SctCmdSpecific, ScCqInvalid);
        else if (!is_cq && NvmSetEn && nvm != 0 && nvm > int'(fw_cfg.nvm_sets)) begin
          s = st(SctGeneric, ScInvalidField);
        end else if (!pc) s = ref_walk(c.prp1, qbytes);
        if (s.sc == ScSuccess && s.sct == SctGeneric) begin
          f = eff(is_cq ? EffCq : EffSq, is_cq ? int'(CqOpCreate) : int'(SqOpCreate), qid);
          f.create.base = c.prp1;
          f.create.qsize = 16'(qsize);
          f.create.pc = pc;
          f.create.cmb = in_cmb(c.prp1);
          if (is_cq) begin
            f.create.vector = VecW'(iv);
            f.create.ien = c.cdw11[1];
          end else begin
            f.create.cqid   = QidW'(cqid);
            f.create.qprio  = c.cdw11[2:1];
            f.create.nvmset = NvmSetEn ? NvmSetW'(nvm) : '0;
          end
          eff_q.push_back(f);
          ref_created = 1;
          if (is_cq) begin
            ref_cq_valid[qid] = 1;
            ref_cq_bound[qid] = 0;
          end else begin
            ref_sq_valid[qid] = 1;
            ref_sq_del[qid]   = 0;
            ref_sq_cqid[qid]  = cqid;
            ref_cq_bound[cqid]++;
            eff_q.push_back(eff(EffCq, int'(CqOpBind), cqid));
          end
          if (!pc) walks_ok++;
        end else if (!pc && s.sct == SctGeneric &&
                     (s.sc == ScDataXferError || (s.sc == ScPrpOffsetInvalid &&
                      (c.prp1 & 64'(p - 1)) == 0) || s.sc == ScInvalidCmbUse)) begin
          walks_bad++;
        end
      end

      AdmDeleteIoSq: begin
        if (qid == 0 || qid > ref_nsqa + 1 || !ref_sq_valid[qid] || ref_sq_del[qid]) begin
          s = st(SctCmdSpecific, ScInvalidQid);
        end else begin
          f = eff(EffCtl, int'(CtlFlushSq), qid);
          eff_q.push_back(eff(EffSq, int'(SqOpMarkDel), qid));
          eff_q.push_back(f);
          eff_q.push_back(eff(EffSq, int'(SqOpDelete), qid));
          eff_q.push_back(eff(EffCq, int'(CqOpUnbind), ref_sq_cqid[qid]));
          ref_sq_valid[qid] = 0;
          ref_cq_bound[ref_sq_cqid[qid]]--;
        end
      end

      AdmDeleteIoCq: begin
        if (qid == 0 || qid > ref_ncqa + 1 || !ref_cq_valid[qid]) begin
          s = st(SctCmdSpecific, ScInvalidQid);
        end else if (ref_cq_bound[qid] != 0) begin
          s = st(SctCmdSpecific, ScInvalidQDeletion);
        end else begin
          eff_q.push_back(eff(EffCq, int'(CqOpDelete), qid));
          ref_cq_valid[qid] = 0;
        end
      end

      AdmSetFeatures: begin
        int nsqr;
        int ncqr;
        nsqr = int'(c.cdw11[15:0]);
        ncqr = int'(c.cdw11[31:16]);
        if (c.cdw10[31]) s = st(SctCmdSpecific, ScFeatureNotSaveable);
        else if (ref_created) s = st(SctGeneric, ScCmdSeqError);
        else if (nsqr == 65535 || ncqr == 65535) s = st(SctGeneric, ScInvalidField);
        else begin
          ref_nsqa = (nsqr > NumIoQueues - 1) ? NumIoQueues - 1 : nsqr;
          ref_ncqa = (ncqr > NumIoQueues - 1) ? NumIoQueues - 1 : ncqr;
          x.dw0 = {16'(ref_ncqa), 16'(ref_nsqa)};
        end
      end

      AdmGetFeatures: begin
        int sel;
        sel = int'(c.cdw10[10:8]);
        if (sel >= 4) s = st(SctGeneric, ScInvalidField);
        else if (sel == 0) x.dw0 = {16'(ref_ncqa), 16'(ref_nsqa)};
        else if (sel == 3) x.dw0 = 32'h4;
        else x.dw0 = {16'(NumIoQueues - 1), 16'(NumIoQueues - 1)};
      end

      AdmAbort: begin
        int sqid;
        logic [15:0] cid;
        sqid  = int'(c.cdw10[15:0]);
        cid   = c.cdw10[31:16];
        x.dw0 = 32'h1;
        if (sqid != 0 && sqid <= NumIoQueues) begin
          int unsigned key;
          f = eff(EffLook, 0, sqid);
          f.cid = cid;
          eff_q.push_back(f);
          key = {16'(sqid), cid};
          if (abort_tab.exists(key) && abort_tab[key].at_ftl) begin
            f = eff(EffCtl, int'(CtlAbort), 0);
            f.tag = abort_tab[key].tag;
            f.gen = abort_tab[key].gen;
            eff_q.push_back(f);
          end
        end
      end

      default: fail($sformatf("testbench sent opcode %0h", c.opc));
    endcase
    x.status = s;
    exp_q.push_back(x);
  endfunction

  function automatic void ref_clear();
    ref_nsqa = NumIoQueues - 1;
    ref_ncqa = NumIoQueues - 1;
    ref_created = 0;
    ref_aborts = 0;
    for (int q = 0; q < NumQueues; q++) begin
      ref_sq_valid[q] = 0;
      ref_sq_del[q] = 0;
      ref_sq_cqid[q] = 0;
      ref_cq_valid[q] = 0;
      ref_cq_bound[q] = 0;
      m_sq_valid[q] = 0;
      m_sq_del[q] = 0;
      m_sq_cqid[q] = 0;
      m_sq_out[q] = 0;
      m_sq_claims[q] = 0;
      m_sq_acked[q] = 0;
      m_cq_valid[q] = 0;
      m_cq_bound[q] = 0;
    end
    // the admin pair always exists in the pipes
    ref_cq_valid[0] = 1;
    m_cq_valid[0]   = 1;
    ref_sq_valid[0] = 1;
    m_sq_valid[0]   = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // EFFECT CHECK
  // ---------------------------------------------------------------------------
  function automatic void check_eff(input eff_t got, input string what);
    eff_t want;
    if (eff_q.size() == 0) begin
      fail($sformatf("unexpected %s kind %0d qid %0d", what, got.op, got.qid));
      return;
    end
    want = eff_q.pop_front();
    if (want.kind != got.kind || want.op != got.op || want.qid != got.qid) begin
      fail($sformatf(
           "%s: got kind %0d op %0d qid %0d, want kind %0d op %0d qid %0d",
           what,
           got.kind,
           got.op,
           got.qid,
           want.kind,
           want.op,
           want.qid
           ));
      return;
    end
    if (got.kind == EffLook && got.cid != want.cid) fail("abort lookup CID");
    if (got.kind == EffCtl && got.op == int'(CtlAbort) &&
        (got.tag != want.tag || got.gen != want.gen)) begin
      fail("CtlAbort tag or generation");
    end
    if (got.kind == EffCq && got.op == int'(CqOpCreate)) begin
      if (got.create.base != want.create.base || got.create.qsize != want.create.qsize ||
          got.create.pc != want.create.pc || got.create.cmb != want.create.cmb ||
          got.create.vector != want.create.vector || got.create.ien != want.create.ien) begin
        fail($sformatf("CqOpCreate fields %p, want %p", got.create, want.create));
      end
    end
    if (got.kind == EffSq && got.op == int'(SqOpCreate)) begin
      if (got.create.base != want.create.base || got.create.qsize != want.create.qsize ||
          got.create.pc != want.create.pc || got.create.cmb != want.create.cmb ||
          got.create.cqid != want.create.cqid || got.create.qprio != want.create.qprio ||
          (NvmSetEn && got.create.nvmset != want.create.nvmset)) begin
        fail($sformatf("SqOpCreate fields %p, want %p", got.create, want.create));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // QUEUE PIPE MODEL
  // ---------------------------------------------------------------------------
  function automatic hn_sq_rsp_t sq_exec(input hn_sq_op_t op);
    hn_sq_rsp_t x;
    int q;
    eff_t g;
    x = '0;
    x.kind = op.kind;
    x.src = op.src;
    x.qid = op.qid;
    q = int'(op.qid);
    if (op.src != SrcQm) fail("SQ op source");
    if (q >= NumQueues) begin
      fail($sformatf("SQ op on queue %0d out of range", q));
      return x;
    end
    if (op.kind != SqOpQuery) begin
      g = eff(EffSq, int'(op.kind), q);
      g.create = op.create;
      check_eff(g, "SQ op");
    end
    unique case (op.kind)
      SqOpQuery: ;
      SqOpCreate: begin
        m_sq_valid[q] = 1;
        m_sq_del[q]   = 0;
        m_sq_cqid[q]  = int'(op.create.cqid);
        m_sq_out[q]   = rnd(0, 3);
      end
      SqOpMarkDel: begin
        m_sq_del[q]   = m_sq_valid[q];
        m_sq_acked[q] = 0;
        // commands fetched before the mark are still on their way, and a
        // claim picked before it may still be giving its reservation back
        if (rnd(0, 1) == 0) m_sq_out[q] += rnd(1, 3);
        if (rnd(0, 2) != 0) m_sq_claims[q] = rnd(1, 400);
      end
      SqOpDelete: begin
        if (!m_sq_acked[q]) fail($sformatf("SQ %0d deleted before the flush ACK", q));
        if (m_sq_out[q] != 0)
          fail($sformatf("SQ %0d deleted with %0d outstanding", q, m_sq_out[q]));
        if (m_sq_claims[q] != 0)
          fail($sformatf("SQ %0d deleted with a claim open in the fetch engine", q));
        m_sq_valid[q] = 0;
        m_sq_del[q]   = 0;
      end
      default:   fail($sformatf("unexpected SQ op kind %0d", op.kind));
    endcase
    x.ok = m_sq_valid[q];
    if (m_sq_valid[q]) begin
      x.cqid = QidW'(m_sq_cqid[q]);
      x.deleting = m_sq_del[q];
      x.outstanding = QCntW'(m_sq_out[q]);
    end
    if (op.kind == SqOpDelete) begin
      x.ok   = 1;
      x.cqid = QidW'(m_sq_cqid[q]);
    end
    return x;
  endfunction

  function automatic hn_cq_rsp_t cq_exec(input hn_cq_op_t op);
    hn_cq_rsp_t x;
    int q;
    eff_t g;
    logic refused;
    x = '0;
    x.kind = op.kind;
    x.src = op.src;
    x.qid = op.qid;
    q = int'(op.qid);
    refused = 1'b0;
    if (op.src != SrcQm) fail("CQ op source");
    if (q >= NumQueues) begin
      fail($sformatf("CQ op on queue %0d out of range", q));
      return x;
    end
    if (op.kind != CqOpQuery) begin
      g = eff(EffCq, int'(op.kind), q);
      g.create = op.create;
      check_eff(g, "CQ op");
    end
    x.ok = m_cq_valid[q];
    unique case (op.kind)
      CqOpQuery: ;
      CqOpCreate: begin
        m_cq_valid[q] = 1;
        m_cq_bound[q] = 0;
        x.ok = 1;
      end
      // A list CQ refuses its Delete while a list read is out, and the same
      // Delete is expected again
      CqOpDelete: begin
        if (m_cq_bound[q] != 0) fail($sformatf("CQ %0d deleted with SQs bound", q));
        refused = !CapCqr && ($urandom_range(0, 2) == 0);
        if (refused) begin
          eff_q.push_front(g);
          delete_waits++;
        end else begin
          m_cq_valid[q] = 0;
        end
      end
      CqOpBind: m_cq_bound[q]++;
      CqOpUnbind: m_cq_bound[q]--;
      default: fail($sformatf("unexpected CQ op kind %0d", op.kind));
    endcase
    x.count = refused ? QCntW'(1) : QCntW'(m_cq_bound[q]);
    return x;
  endfunction

  // ---------------------------------------------------------------------------
  // MONITOR, ONE PASS PER RISING EDGE
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;

      // admin input, the limit uses the count before this edge
      if (adm_valid && adm_ready) begin
        cmd_t c;
        adm_taken = 1;
        c = pend_cmds.pop_front();
        cmds_sent++;
        if (c.opc == AdmAbort && ref_aborts >= MaxAbortCmds) begin
          exp_cpl_t x;
          x.tag = c.tag;
          x.gen = c.gen;
          x.status = st(SctCmdSpecific, ScAbortLimit);
          x.dw0 = '0;
          exp_imm.push_back(x);
          limit_hits++;
        end else begin
          if (c.opc == AdmAbort) ref_aborts++;
          ref_run(c);
        end
      end

      // completions
      if (cpl_valid && cpl_ready) begin
        exp_cpl_t x;
        int hit;
        cpls_seen++;
        last_progress = cycle;
        seen_status[{cpl.status.sct, cpl.status.sc}]++;
        hit = -1;
        for (int i = 0; i < exp_imm.size(); i++) begin
          if (exp_imm[i].tag == cpl.tag) hit = i;
        end
        if (hit >= 0) begin
          x = exp_imm[hit];
          exp_imm.delete(hit);
          if (abort_tags.exists(cpl.tag)) abort_tags.delete(cpl.tag);
        end else if (exp_q.size() == 0) begin
          fail($sformatf("completion for tag %0d not expected", cpl.tag));
          x = '{tag: cpl.tag, gen: cpl.gen, status: cpl.status, dw0: cpl.dw0};
        end else begin
          x = exp_q.pop_front();
        end
        if (cpl.tag != x.tag || cpl.gen != x.gen) begin
          fail($sformatf(
               "completion tag %0d gen %0d, want %0d gen %0d", cpl.tag, cpl.gen, x.tag, x.gen));
        end else if (cpl.status != x.status || cpl.dw0 != x.dw0 || cpl.dw1 != '0) begin
          fail($sformatf(
               "tag %0d: status %h dw0 %h dw1 %h, want status %h dw0 %h",
               cpl.tag,
               cpl.status,
               cpl.dw0,
               cpl.dw1,
               x.status,
               x.dw0
               ));
        end
        if (hit < 0 && is_engine_abort(cpl.tag)) ref_aborts--;
      end

      // queue pipes
      if (sq_op_valid && sq_op_ready) begin
        sq_rsp_q.push_back(sq_exec(sq_op));
        sq_due_q.push_back(cycle + longint'(rnd(1, 6)));
        if (sq_op.kind == SqOpQuery && m_sq_del[sq_op.qid] && m_sq_out[sq_op.qid] != 0) begin
          polls_waited++;
        end
        if (sq_op.kind == SqOpQuery && m_sq_del[sq_op.qid] && m_sq_out[sq_op.qid] == 0 &&
            m_sq_claims[sq_op.qid] != 0) begin
          claim_waits++;
        end
      end
      if (cq_op_valid && cq_op_ready) begin
        cq_rsp_q.push_back(cq_exec(cq_op));
        cq_due_q.push_back(cycle + longint'(rnd(1, 6)));
      end

      // abort lookup
      if (abort_valid && abort_ready) begin
        eff_t g;
        hn_abort_rsp_t x;
        int unsigned key;
        g = eff(EffLook, 0, int'(abort_req.sqid));
        g.cid = abort_req.cid;
        check_eff(g, "abort lookup");
        key = {16'(abort_req.sqid), abort_req.cid};
        x   = '0;
        if (abort_tab.exists(key)) begin
          x.found = 1;
          x.at_ftl = abort_tab[key].at_ftl;
          x.tag = abort_tab[key].tag;
          x.gen = abort_tab[key].gen;
        end
        look_q.push_back(x);
        look_due_q.push_back(cycle + longint'(rnd(1, 5)));
      end

      // control messages
      if (ctl_valid && ctl_ready) begin
        eff_t g;
        g = eff(EffCtl, int'(ctl.kind), (ctl.kind == CtlFlushSq) ? int'(ctl.sqid) : 0);
        g.tag = ctl.tag;
        g.gen = ctl.gen;
        check_eff(g, "control message");
        if (ctl.kind == CtlFlushSq) begin
          ack_sqid_q.push_back(int'(ctl.sqid));
          ack_due_q.push_back(cycle + longint'(rnd(2, 40)));
        end
      end

      // list reads
      if (ar_valid && ar_ready) begin
        rd_t x;
        int  slot;
        slot = int'(ar.id) - int'(IdQmBase);
        if (slot < 0 || slot >= QmIds) fail($sformatf("AR id %h outside the engine range", ar.id));
        else if (id_busy[slot]) fail($sformatf("AR id %h reused while outstanding", ar.id));
        else id_busy[slot] = 1;
        if (ar.cmb) fail("list read sent to the CMB");
        if (ar.len > 8'd15) fail("list read longer than 512 bytes");
        if ((ar.addr[11:0] + ((12'(ar.len) + 12'd1) << 5)) > 13'h1000 && ar.addr[11:0] != 0) begin
          fail("list read crosses 4 KiB");
        end
        if (!(ar.addr >= ListArea && ar.addr < list_next)) fail("list read outside every list");
        x.due = cycle + longint'(rnd(2, 60));
        x.id = ar.id;
        x.addr = ar.addr;
        x.beats = int'(ar.len) + 1;
        x.beat = 0;
        rd_q.push_back(x);
      end
      if (ar_valid && !ar_valid_prev && abort_prev) fail("list read started during a reset");
      ar_valid_prev = ar_valid;
      abort_prev = ctrl.data_abort;

      if (r_valid && !r_ready) fail("R beat refused");
    end
  end

  // ---------------------------------------------------------------------------
  // DRIVERS, ON THE FALLING EDGE
  // ---------------------------------------------------------------------------
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      adm_valid = 1'b0;
      sq_rsp_valid <= 1'b0;
      cq_rsp_valid <= 1'b0;
      abort_rsp_valid <= 1'b0;
      ack_valid <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      // command offer, held until taken
      if (adm_taken) begin
        adm_valid = 1'b0;
        adm_taken = 0;
      end
      if (!adm_valid && pend_cmds.size() != 0 && !in_reset && rnd(0, 99) < 80) begin
        cmd_t c;
        c = pend_cmds[0];
        adm.sqe = '0;
        adm.sqe[7:0] = c.opc;
        adm.sqe[32*6+:64] = c.prp1;
        adm.sqe[32*10+:32] = c.cdw10;
        adm.sqe[32*11+:32] = c.cdw11;
        adm.sqe[32*12+:32] = c.cdw12;
        adm.sqe[32*13+:32] = $urandom;
        adm.tag = c.tag;
        adm.gen = c.gen;
        adm_valid = 1'b1;
      end

      sq_op_ready <= (rnd(0, 99) < ready_pct);
      cq_op_ready <= (rnd(0, 99) < ready_pct);
      abort_ready <= (rnd(0, 99) < ready_pct);
      ctl_ready <= (rnd(0, 99) < ready_pct);
      cpl_ready <= (rnd(0, 99) < ready_pct);
      ar_ready <= (rnd(0, 99) < ready_pct);

      // pipe responses in order
      sq_rsp_valid <= 1'b0;
      if (sq_rsp_q.size() != 0 && sq_due_q[0] <= cycle) begin
        sq_rsp <= sq_rsp_q.pop_front();
        void'(sq_due_q.pop_front());
        sq_rsp_valid <= 1'b1;
      end else if (rnd(0, 99) < 20) begin
        // traffic of other clients on the broadcast
        hn_sq_rsp_t o;
        o = '0;
        o.kind = SqOpQuery;
        o.src = SrcFetch;
        o.ok = 1'b1;
        sq_rsp <= o;
        sq_rsp_valid <= 1'b1;
      end
      cq_rsp_valid <= 1'b0;
      if (cq_rsp_q.size() != 0 && cq_due_q[0] <= cycle) begin
        cq_rsp <= cq_rsp_q.pop_front();
        void'(cq_due_q.pop_front());
        cq_rsp_valid <= 1'b1;
      end else if (rnd(0, 99) < 20) begin
        hn_cq_rsp_t o;
        o = '0;
        o.kind = CqOpQuery;
        o.src = SrcCpl;
        o.ok = 1'b1;
        cq_rsp <= o;
        cq_rsp_valid <= 1'b1;
      end

      abort_rsp_valid <= 1'b0;
      if (look_q.size() != 0 && look_due_q[0] <= cycle) begin
        abort_rsp <= look_q.pop_front();
        void'(look_due_q.pop_front());
        abort_rsp_valid <= 1'b1;
      end

      // acknowledgements, with unrelated ones mixed in
      ack_valid <= 1'b0;
      if (ack_sqid_q.size() != 0 && ack_due_q[0] <= cycle) begin
        hn_be_rsp_t a;
        int q;
        q = ack_sqid_q.pop_front();
        void'(ack_due_q.pop_front());
        a = '0;
        a.kind = RspAck;
        a.ack_kind = CtlFlushSq;
        a.ack_sqid = QidW'(q);
        m_sq_acked[q] = 1;
        ack <= a;
        ack_valid <= 1'b1;
      end else if (rnd(0, 99) < 5) begin
        hn_be_rsp_t a;
        a = '0;
        a.kind = RspAck;
        a.ack_kind = (rnd(0, 1) == 0) ? CtlFlushAll : CtlFlushSq;
        a.ack_sqid = QidW'(rnd(1, NumIoQueues));
        if (a.ack_kind == CtlFlushSq && m_sq_del[a.ack_sqid] && !m_sq_acked[a.ack_sqid]) begin
          a.ack_kind = CtlShutdown;
        end
        ack <= a;
        ack_valid <= 1'b1;
      end

      // commands of deleting SQs retire, others are claimed and retired at random
      // open claims close after their time, and the busy flag follows a cycle late
      claim_busy <= (m_sq_claims[claim_qid] != 0);
      for (int q = 1; q < NumQueues; q++) begin
        if (m_sq_claims[q] != 0) m_sq_claims[q]--;
      end
      for (int q = 1; q < NumQueues; q++) begin
        if (m_sq_valid[q] && m_sq_out[q] != 0 && rnd(0, 99) < 3) m_sq_out[q]--;
        else if (m_sq_valid[q] && !m_sq_del[q] && rnd(0, 999) < 2) m_sq_out[q]++;
      end

      // list read data, one beat a cycle from any due read
      r_valid <= 1'b0;
      if (rd_q.size() != 0) begin
        int pick;
        pick = rnd(0, rd_q.size() - 1);
        if (rd_q[pick].due <= cycle) begin
          hn_r_t b;
          logic [63:0] a;
          a = rd_q[pick].addr + 64'(32 * rd_q[pick].beat);
          b = '0;
          b.id = rd_q[pick].id;
          for (int e = 0; e < 4; e++) b.data[64*e+:64] = rd64(a + 64'(8 * e));
          b.resp = err_line.exists({a[63:5], 5'd0}) ? AxiSlvErr : AxiOkay;
          rd_q[pick].beat++;
          b.last = (rd_q[pick].beat == rd_q[pick].beats);
          if (b.last) begin
            id_busy[int'(rd_q[pick].id)-int'(IdQmBase)] = 0;
            rd_q.delete(pick);
          end
          r <= b;
          r_valid <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic void send(input logic [7:0] opc, input logic [63:0] prp1,
                               input logic [31:0] cdw10, input logic [31:0] cdw11,
                               input logic [31:0] cdw12);
    cmd_t c;
    c.opc = opc;
    c.prp1 = prp1;
    c.cdw10 = cdw10;
    c.cdw11 = cdw11;
    c.cdw12 = cdw12;
    c.tag = next_tag;
    c.gen = GenW'($urandom);
    next_tag = next_tag + 1'b1;
    if (opc == AdmAbort) abort_tags[c.tag] = 1;
    pend_cmds.push_back(c);
  endfunction

  function automatic void create_cq(input int qid, input int qsize, input bit pc, input bit ien,
                                    input int iv, input logic [63:0] prp1);
    send(AdmCreateIoCq, prp1, {16'(qsize), 16'(qid)}, {16'(iv), 14'd0, ien, pc}, 32'h0);
  endfunction

  function automatic void create_sq(input int qid, input int qsize, input bit pc, input int qprio,
                                    input int cqid, input int nvmset, input logic [63:0] prp1);
    send(AdmCreateIoSq, prp1, {16'(qsize), 16'(qid)}, {16'(cqid), 13'd0, 2'(qprio), pc},
         32'(nvmset));
  endfunction

  function automatic void delete_sq(input int qid);
    send(AdmDeleteIoSq, 64'h0, 32'(qid), 32'h0, 32'h0);
  endfunction

  function automatic void delete_cq(input int qid);
    send(AdmDeleteIoCq, 64'h0, 32'(qid), 32'h0, 32'h0);
  endfunction

  function automatic void set_nq(input int nsqr, input int ncqr, input bit sv);
    send(AdmSetFeatures, 64'h0, {sv, 23'd0, FidNumQueues}, {16'(ncqr), 16'(nsqr)}, 32'h0);
  endfunction

  function automatic void get_nq(input int sel);
    send(AdmGetFeatures, 64'h0, {21'd0, 3'(sel), FidNumQueues}, 32'h0, 32'h0);
  endfunction

  function automatic void abort_cmd(input int sqid, input int cid);
    send(AdmAbort, 64'h0, {16'(cid), 16'(sqid)}, 32'h0, 32'h0);
  endfunction

  function automatic logic [63:0] queue_addr();
    return QueueArea + 64'(rnd(0, 4095)) * 64'h10000;
  endfunction

  // Builds a PRP list for a queue of qbytes, with an optional fault at one entry.
  // Faults: 0 none, 1 entry offset, 2 entry in the CMB, 3 AXI error, 4 bad chain pointer.
  function automatic logic [63:0] build_list(input longint qbytes, input int fault);
    longint p;
    longint e;
    longint left;
    longint total;
    longint bad;
    longint idx;
    logic [63:0] base;
    logic [63:0] list;
    p = page_bytes();
    e = p / 8;
    left = (qbytes + p - 1) / p;
    total = left;
    bad = longint'($urandom_range(32'(total - 1), 0));
    idx = 0;
    base = list_next;
    list = base;
    list_next = list_next + 64'h10000;
    while (left > 0) begin
      bit chain;
      longint n;
      chain = (left > e);
      n = chain ? e - 1 : left;
      for (longint i = 0; i < n; i++) begin
        logic [63:0] a;
        logic [63:0] v;
        a = list + 64'(8 * i);
        v = 64'h0000_0100_0000_0000 + 64'(idx) * 64'(p);
        if (idx == bad) begin
          unique case (fault)
            1: v = v + 64'(rnd(1, int'(p - 1)) & ~3);
            2: if (CmbEn) v = {cmbmsc[63:12], 12'h000} + 64'(rnd(0, 7) * 4096);
            3: err_line[{a[63:5], 5'd0}] = 1;
            default: ;
          endcase
          if (fault == 1 && (v & 64'(p - 1)) == 0) v = v + 64'h8;
        end
        mem[a] = v;
        idx++;
      end
      left = left - n;
      if (chain) begin
        logic [63:0] a;
        logic [63:0] nxt;
        a = list + 64'(8 * (e - 1));
        nxt = list_next;
        list_next = list_next + 64'h10000;
        if (fault == 4 && rnd(0, 1) == 0) begin
          mem[a] = nxt + 64'h40;
          return base;
        end
        mem[a] = nxt;
        list   = nxt;
      end
    end
    return base;
  endfunction

  function automatic void check_seen(input logic [2:0] sct, input logic [7:0] sc, input bit want);
    int key;
    key = {sct, sc};
    if (want && !seen_status.exists(key))
      fail($sformatf("status %0h/%02h never completed", sct, sc));
    if (!want && seen_status.exists(key))
      fail($sformatf("status %0h/%02h not in this build", sct, sc));
  endfunction

  task automatic wait_drain(input string where);
    longint start;
    start = cycle;
    while (pend_cmds.size() != 0 || exp_q.size() != 0 || exp_imm.size() != 0 || adm_valid ||
           !idle) begin
      @(posedge clk_i);
      if (cycle - start > StallLimit) begin
        $fatal(1, "tb_hn_qm: %s did not drain: %0d to send, %0d expected, idle %0d", where,
               pend_cmds.size(), exp_q.size() + exp_imm.size(), idle);
      end
    end
    repeat (4) @(posedge clk_i);
    if (eff_q.size() != 0) fail($sformatf("%s: %0d side effects missing", where, eff_q.size()));
    eff_q.delete();
  endtask

  task automatic set_ctrl(input int mps, input int sqes, input int cqes);
    wait_drain("settings change");
    @(negedge clk_i);
    ctrl.mps = 4'(mps);
    ctrl.iosqes = 4'(sqes);
    ctrl.iocqes = 4'(cqes);
    repeat (2) @(posedge clk_i);
  endtask

  // Controller reset while commands run: stop, wait for idle, clear, release.
  task automatic controller_reset(input int delay);
    longint start;
    if (delay != 0) begin
      while (idle) @(posedge clk_i);
      repeat (rnd(0, delay)) @(posedge clk_i);
    end
    @(negedge clk_i);
    if (!idle || exp_q.size() != 0) busy_resets++;
    in_reset = 1;
    ctrl.data_abort = 1'b1;
    start = cycle;
    repeat (3) @(posedge clk_i);
    while (!idle) begin
      @(posedge clk_i);
      if (cycle - start > StallLimit) $fatal(1, "tb_hn_qm: no idle during the controller reset");
    end
    @(negedge clk_i);
    if (sq_rsp_q.size() != 0 || cq_rsp_q.size() != 0 || look_q.size() != 0 || rd_q.size() != 0 ||
        sq_op_valid || cq_op_valid || ar_valid || abort_valid || ctl_valid || cpl_valid) begin
      fail("idle reported with requests outstanding");
    end
    ctrl.clear = 1'b1;
    @(negedge clk_i);
    ctrl.clear = 1'b0;
    pend_cmds.delete();
    if (adm_valid) begin
      // an offer in progress is kept and taken after the clear
      cmd_t c;
      c.opc   = adm.sqe[7:0];
      c.prp1  = adm.sqe[32*6+:64];
      c.cdw10 = adm.sqe[32*10+:32];
      c.cdw11 = adm.sqe[32*11+:32];
      c.cdw12 = adm.sqe[32*12+:32];
      c.tag   = adm.tag;
      c.gen   = adm.gen;
      pend_cmds.push_back(c);
    end
    exp_q.delete();
    exp_imm.delete();
    eff_q.delete();
    ack_sqid_q.delete();
    ack_due_q.delete();
    ref_clear();
    abort_tags.delete();
    if (adm_valid && adm.sqe[7:0] == AdmAbort) abort_tags[adm.tag] = 1;
    ctrl.data_abort = 1'b0;
    in_reset = 0;
    repeat (2) @(posedge clk_i);
  endtask

  // Power-on reset in mid-traffic, released with data_abort held as after rst_ni
  task automatic power_reset(input int delay);
    if (delay != 0) begin
      while (idle) @(posedge clk_i);
      repeat (rnd(0, delay)) @(posedge clk_i);
    end
    @(negedge clk_i);
    if (!idle || exp_q.size() != 0) busy_resets++;
    in_reset = 1;
    rst_ni = 1'b0;
    ctrl.data_abort = 1'b1;
    repeat (3) begin
      @(negedge clk_i);
      if (sq_op_valid || cq_op_valid || ar_valid || abort_valid || ctl_valid || cpl_valid ||
          adm_ready || r_ready) begin
        fail("a port is active while rst_ni is low");
      end
    end
    exp_q.delete();
    exp_imm.delete();
    eff_q.delete();
    sq_rsp_q.delete();
    sq_due_q.delete();
    cq_rsp_q.delete();
    cq_due_q.delete();
    look_q.delete();
    look_due_q.delete();
    ack_sqid_q.delete();
    ack_due_q.delete();
    rd_q.delete();
    for (int i = 0; i < QmIds; i++) id_busy[i] = 0;
    ref_clear();
    abort_tags.delete();
    foreach (pend_cmds[i]) if (pend_cmds[i].opc == AdmAbort) abort_tags[pend_cmds[i].tag] = 1;
    foreach (part[f]) part[f] = part_reset(f);
    adm_taken = 0;
    ar_valid_prev = 0;
    rst_ni = 1'b1;
    in_reset = 0;
    // commands are taken in the first cycle, and run once data_abort drops
    repeat (rnd(20, 60)) @(posedge clk_i);
    @(negedge clk_i);
    ctrl.data_abort = 1'b0;
  endtask

  // The PF's entry with its vector count changed, as firmware commits it while the PF is
  // disabled. Zero restores the entry after rst_ni.
  task automatic set_pf_vectors(input int count);
    wait_drain("partition commit");
    @(negedge clk_i);
    part[0] = part_reset(0);
    if (count != 0) begin
      part[0].num_qp = PartCountW'(9);
      part[0].num_vec = PartCountW'(count);
      part[0].limit = PartLimitW'(64);
    end
    repeat (2) @(posedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED CASES
  // ---------------------------------------------------------------------------
  // IV at the function's vector count is refused whatever IEN is, one below it is taken.
  // The enterprise build cuts the PF to 9 vectors, the boot build has NumVectors.
  task automatic directed_fn_vectors();
    int count;
    if (SriovEn) set_pf_vectors(9);
    count = vector_count();
    create_cq(3, 15, 1, 1, count, queue_addr());
    create_cq(4, 15, 1, 0, count, queue_addr());
    create_cq(5, 15, 1, 1, NumVectors - 1, queue_addr());
    create_cq(6, 15, 1, 1, count - 1, queue_addr());
    wait_drain("function vectors");
    $display("tb_hn_qm: vector count %0d, %0d Invalid Interrupt Vector completions", count,
             seen_status.exists({SctCmdSpecific, ScInvalidVector}) ?
             seen_status[{SctCmdSpecific, ScInvalidVector}] : 0);
    for (int qid = 3; qid <= 6; qid++) delete_cq(qid);
    wait_drain("function vectors cleanup");
    if (SriovEn) set_pf_vectors(0);
  endtask

  task automatic directed_create_cq();
    logic [63:0] q;
    set_ctrl(0, 0, 0);
    create_cq(1, 15, 1, 1, 1, queue_addr());  // CC.IOCQES 0
    wait_drain("cq iocqes 0");
    set_ctrl(0, 6, 3);
    create_cq(1, 15, 1, 1, 1, queue_addr());
    set_ctrl(0, 6, 6);
    create_cq(1, 15, 1, 1, 1, queue_addr());
    wait_drain("cq iocqes range");
    set_ctrl(0, 6, 4);
    create_cq(0, 15, 1, 1, 1, queue_addr());  // QID 0
    create_cq(NumIoQueues + 1, 15, 1, 1, 1, queue_addr());  // above the count
    create_cq(16'hFFFF, 15, 1, 1, 1, queue_addr());
    create_cq(1, 0, 1, 1, 1, queue_addr());  // QSIZE 0, QID checks pass
    create_cq(1, 15, 1, 1, 1, queue_addr() + 64'h800);  // PRP1 offset
    create_cq(1, 15, 1, 1, NumVectors, queue_addr());  // vector
    create_cq(1, 15, 1, 0, NumVectors + 7, queue_addr());  // vector checked without IEN
    create_cq(1, 15, 0, 1, 1, CapCqr ? queue_addr() : build_list(16 * 16, 0));  // PC 0
    create_cq(1, 15, 1, 1, 1, queue_addr());
    create_cq(2, 15, 1, 1, NumVectors - 1, queue_addr());
    create_cq(2, 15, 1, 1, 1, queue_addr());  // exists
    create_cq(NumIoQueues, 65535, 1, 1, 0, queue_addr());  // largest queue, last QID
    wait_drain("cq checks");
    set_ctrl(2, 6, 4);
    create_cq(3, 15, 1, 1, 1, queue_addr() + 64'h1000);  // offset only at 16 KiB pages
    create_cq(3, 15, 1, 1, 1, queue_addr() + 64'h4000);
    wait_drain("cq offset and mps");
    set_ctrl(0, 6, 4);
  endtask

  task automatic directed_create_sq();
    set_ctrl(0, 0, 4);
    create_sq(1, 15, 1, 0, 1, 0, queue_addr());  // CC.IOSQES 0
    set_ctrl(0, 8, 4);
    create_sq(1, 15, 1, 0, 1, 0, queue_addr());
    wait_drain("sq iosqes");
    set_ctrl(0, 7, 4);
    create_sq(0, 15, 1, 0, 1, 0, queue_addr());
    create_sq(NumIoQueues + 1, 15, 1, 0, 1, 0, queue_addr());
    create_sq(1, 0, 1, 0, 1, 0, queue_addr());
    create_sq(1, 15, 1, 0, 1, 0, queue_addr() + 64'h10);
    create_sq(1, 15, 1, 0, 0, 0, queue_addr());  // CQID 0
    create_sq(1, 15, 1, 0, NumIoQueues + 1, 0, queue_addr());  // CQID above the count
    create_sq(1, 15, 1, 0, 5, 0, queue_addr());  // CQ 5 never created
    create_sq(1, 15, 1, 0, 1, 0, 64'h3);  // offset ahead of CQID order
    create_sq(1, 15, 1, 2, 1, 33, queue_addr());  // NVMSETID above the sets (enterprise)
    create_sq(1, 15, 1, 3, 1, 0, queue_addr());
    create_sq(1, 15, 1, 3, 1, 0, queue_addr());  // exists
    create_sq(4, 15, 1, 1, 2, 2, queue_addr());
    wait_drain("sq checks");
    set_ctrl(0, 6, 4);
  endtask

  task automatic directed_delete();
    delete_sq(0);
    delete_sq(NumIoQueues + 1);
    delete_sq(7);  // not created
    delete_cq(0);
    delete_cq(NumIoQueues + 1);
    delete_cq(9);
    delete_cq(1);  // SQ 1 still bound
    delete_sq(1);
    delete_sq(1);  // gone
    delete_cq(1);  // SQ 4 is on CQ 2, CQ 1 is free now
    create_sq(1, 3, 1, 0, 1, 0, queue_addr());  // CQ 1 deleted
    delete_sq(4);
    delete_cq(2);
    wait_drain("deletes");
  endtask

  task automatic directed_features();
    get_nq(0);
    get_nq(1);
    get_nq(2);
    get_nq(3);
    get_nq(4);
    get_nq(7);
    set_nq(3, 4, 1);  // saveable
    set_nq(3, 4, 0);  // a queue exists since the reset
    wait_drain("features after create");
  endtask

  task automatic directed_features_fresh();
    set_nq(65535, 3, 0);
    set_nq(3, 65535, 0);
    set_nq(3, 1, 0);
    get_nq(0);
    create_cq(3, 7, 1, 1, 1, queue_addr());  // above NCQA + 1
    create_cq(2, 7, 1, 1, 1, queue_addr());
    create_sq(4, 7, 1, 0, 2, 0, queue_addr());
    create_sq(5, 7, 1, 0, 2, 0, queue_addr());  // above NSQA + 1
    create_sq(3, 7, 1, 0, 3, 0, queue_addr());  // CQID above NCQA + 1
    delete_sq(5);
    delete_cq(3);
    set_nq(1000, 2000, 0);  // command sequence error
    get_nq(0);
    wait_drain("allocation");
  endtask

  task automatic directed_abort();
    abort_tab.delete();
    abort_tab[{16'd3, 16'd77}] = '{at_ftl: 1'b1, tag: TagW'(40), gen: 4'd5};
    abort_tab[{16'd3, 16'd78}] = '{at_ftl: 1'b0, tag: TagW'(41), gen: 4'd6};
    abort_cmd(0, 77);
    abort_cmd(NumIoQueues + 1, 77);
    abort_cmd(3, 77);
    abort_cmd(3, 78);
    abort_cmd(3, 79);
    wait_drain("aborts");
    // hold completions so that Aborts pile up behind the limit
    ready_pct = 0;
    for (int i = 0; i < 8; i++) abort_cmd(3, (i % 2 == 0) ? 77 : 79);
    repeat (400) @(posedge clk_i);
    ready_pct = 70;
    wait_drain("abort limit");
  endtask

  task automatic directed_walk();
    longint p;
    if (CapCqr) return;
    create_cq(30, 255, 1, 1, 2, queue_addr());
    for (int mps = 0; mps <= 4; mps++) begin
      set_ctrl(mps, 7, 5);
      p = page_bytes();
      for (int fault = 0; fault <= 4; fault++) begin
        int qs;
        logic [63:0] b;
        // one list page, then a chained list
        qs = rnd(1, 200);
        b  = build_list(longint'(qs + 1) * 32, fault);
        create_cq(10 + fault, qs, 0, 1, 1, b);
        qs = 65535;
        b  = build_list(longint'(qs + 1) * 128, fault);
        create_sq(10 + fault, qs, 0, 0, 30, 0, b);
        wait_drain("walk");
        delete_sq(10 + fault);
        delete_cq(10 + fault);
        wait_drain("walk cleanup");
      end
    end
    delete_cq(30);
    set_ctrl(0, 6, 4);
  endtask

  task automatic directed_cmb();
    logic [63:0] cba;
    if (!CmbEn) return;
    cba = 64'h0000_0080_0000_3000;  // not 32 KiB aligned
    @(negedge clk_i);
    cmbmsc = cba | 64'h3;
    repeat (4) @(posedge clk_i);
    set_ctrl(0, 6, 4);
    create_cq(20, 15, 0, 1, 1, cba + 64'h1000);  // CMB and PC 0
    create_cq(20, 2047, 1, 1, 1, cba);  // exactly 32 KiB
    create_cq(21, 2047, 1, 1, 1, cba + 64'h1000);  // runs past the end
    create_sq(20, 63, 1, 0, 20, 0, cba + 64'h7000);  // 4 KiB at the last page
    create_sq(21, 64, 1, 0, 20, 0, cba + 64'h7000);  // one entry too many
    create_cq(22, 15, 1, 1, 1, cba + 64'h8000);  // just above the CMB
    create_cq(23, 15, 1, 1, 1, cba - 64'h1000);  // just below
    wait_drain("cmb");
    delete_sq(20);
    delete_cq(20);
    delete_cq(22);
    delete_cq(23);
    wait_drain("cmb cleanup");
    // CMSE clear, then an address range that wraps past 2^64
    @(negedge clk_i);
    cmbmsc = cba | 64'h1;
    repeat (4) @(posedge clk_i);
    create_cq(24, 15, 1, 1, 1, cba + 64'h1000);
    wait_drain("cmb off");
    @(negedge clk_i);
    cmbmsc = 64'hFFFF_FFFF_FFFF_D000 | 64'h3;
    repeat (4) @(posedge clk_i);
    create_cq(25, 15, 1, 1, 1, 64'hFFFF_FFFF_FFFF_E000);
    wait_drain("cmb wrap");
    @(negedge clk_i);
    cmbmsc = 64'hFFFF_FFFF_FFFF_8000 | 64'h3;
    repeat (4) @(posedge clk_i);
    create_cq(26, 15, 1, 1, 1, 64'hFFFF_FFFF_FFFF_F000);  // ends exactly at 2^64
    wait_drain("cmb top");
    delete_cq(24);
    delete_cq(25);
    delete_cq(26);
    wait_drain("cmb wrap cleanup");
    // a range whose upper part crosses a carry out of CBA[38:15]
    @(negedge clk_i);
    cmbmsc = 64'h0000_007F_FFFF_D000 | 64'h3;
    repeat (4) @(posedge clk_i);
    create_cq(27, 15, 1, 1, 1, 64'h0000_0080_0000_1000);  // inside, past the carry
    create_cq(28, 15, 1, 1, 1, 64'h0000_0080_0000_5000);  // just above
    wait_drain("cmb carry");
    delete_cq(27);
    delete_cq(28);
    wait_drain("cmb carry cleanup");
    @(negedge clk_i);
    cmbmsc = 64'h0000_0080_0000_0000 | 64'h3;
    repeat (4) @(posedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM COMMANDS
  // ---------------------------------------------------------------------------
  function automatic int pick_qid();
    int r;
    r = rnd(0, 99);
    if (r < 4) return 0;
    if (r < 8) return rnd(NumIoQueues - 1, NumIoQueues + 2);
    return rnd(1, 8);
  endfunction

  function automatic logic [63:0] pick_prp1(input bit pc, input longint qbytes);
    int r;
    r = rnd(0, 99);
    if (!pc && !CapCqr) return build_list(qbytes, (r < 70) ? 0 : rnd(1, 4));
    if (r < 8) return queue_addr() + 64'(rnd(1, 4095) & ~3);
    if (CmbEn && r < 16) return {cmbmsc[63:12], 12'h000} + 64'(rnd(0, 7) * 4096);
    return queue_addr();
  endfunction

  function automatic void random_cmd();
    int r;
    int qs;
    bit pc;
    r  = rnd(0, 99);
    qs = (rnd(0, 3) == 0) ? rnd(0, 3) : rnd(1, (rnd(0, 9) == 0) ? 65535 : 300);
    pc = CapCqr ? (rnd(0, 19) != 0) : (rnd(0, 2) != 0);
    if (r < 25) begin
      create_cq(pick_qid(), qs, pc, rnd(0, 1), (rnd(0, 9) == 0) ? NumVectors : rnd(0, 3), pick_prp1(
                pc, longint'(qs + 1) << ctrl.iocqes));
    end else if (r < 50) begin
      create_sq(pick_qid(), qs, pc, rnd(0, 3), pick_qid(), (rnd(0, 4) == 0) ? rnd(0, 40) : 0,
                pick_prp1(pc, longint'(qs + 1) << ctrl.iosqes));
    end else if (r < 65) delete_sq(pick_qid());
    else if (r < 78) delete_cq(pick_qid());
    else if (r < 84) set_nq(rnd(0, 1) ? 65535 : rnd(0, 40), rnd(0, 40), rnd(0, 9) == 0);
    else if (r < 89) get_nq(rnd(0, 7));
    else abort_cmd(rnd(0, 4), rnd(70, 80));
  endfunction

  task automatic random_phase(input int n, input int reset_kind);
    abort_tab.delete();
    for (int i = 0; i < 10; i++) begin
      abort_tab[{
        16'(rnd(1, 4)), 16'(rnd(70, 80))
      }] =
      '{at_ftl: 1'(rnd(0, 1)), tag: TagW'(rnd(16, 200)), gen: GenW'(rnd(0, 15))};
    end
    for (int i = 0; i < n; i++) begin
      if (pend_cmds.size() > 6) @(posedge clk_i);
      while (pend_cmds.size() > 12) @(posedge clk_i);
      if (rnd(0, 49) == 0) begin
        // change the entry sizes only between commands
        wait_drain("random settings");
        set_ctrl(rnd(0, 4), (rnd(0, 9) == 0) ? 0 : rnd(6, 7), (rnd(0, 9) == 0) ? 0 : rnd(4, 5));
      end
      random_cmd();
      if (reset_kind == 1 && i == n / 2) controller_reset(40);
      if (reset_kind == 2 && i == n / 2) power_reset(40);
    end
    wait_drain("random phase");
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    if (test != "all" && test != "fn_vectors") $fatal(1, "tb_hn_qm: unknown test %s", test);
    foreach (part[f]) part[f] = part_reset(f);
    ctrl = '0;
    fw_cfg = '0;
    fw_cfg.nvm_sets = 6'd32;
    cmbmsc = 64'h0000_0080_0000_0000 | 64'h3;
    adm = '0;
    sq_rsp = '0;
    cq_rsp = '0;
    abort_rsp = '0;
    ack = '0;
    r = '0;
    sq_op_ready = 0;
    cq_op_ready = 0;
    abort_ready = 0;
    ctl_ready = 0;
    cpl_ready = 0;
    claim_busy = 0;
    ar_ready = 0;
    ref_clear();
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    set_ctrl(0, 6, 4);

    directed_fn_vectors();
    if (test == "fn_vectors") begin
      check_seen(SctCmdSpecific, ScInvalidVector, 1);
      check_seen(SctGeneric, ScSuccess, 1);
      if (errors != 0) $fatal(1, "tb_hn_qm: %0d errors", errors);
      $display("PASS");
      $finish;
    end
    directed_create_cq();
    directed_create_sq();
    directed_features();
    directed_delete();
    directed_abort();
    directed_cmb();
    directed_walk();
    controller_reset(0);
    directed_features_fresh();
    controller_reset(0);
    set_ctrl(0, 6, 4);
    if (SriovEn) set_pf_vectors(rnd(1, 4));
    random_phase(300, 1);
    if (SriovEn) set_pf_vectors(0);
    controller_reset(0);
    set_ctrl(1, 7, 5);
    random_phase(300, 2);

    $display("tb_hn_qm: %0d commands, %0d completions, %0d walks clean, %0d walks failed",
             cmds_sent, cpls_seen, walks_ok, walks_bad);
    $display("tb_hn_qm: %0d Aborts over the limit, %0d polls with commands outstanding",
             limit_hits, polls_waited);
    $display("tb_hn_qm: %0d resets with commands in flight", busy_resets);
    $display("tb_hn_qm: %0d polls with only a claim open", claim_waits);
    $display("tb_hn_qm: %0d Delete I/O CQ refusals", delete_waits);
    check_seen(SctCmdSpecific, ScInvalidQSize, 1);
    check_seen(SctCmdSpecific, ScInvalidQid, 1);
    check_seen(SctCmdSpecific, ScCqInvalid, 1);
    check_seen(SctCmdSpecific, ScInvalidVector, 1);
    check_seen(SctCmdSpecific, ScInvalidQDeletion, 1);
    check_seen(SctCmdSpecific, ScAbortLimit, 1);
    check_seen(SctCmdSpecific, ScFeatureNotSaveable, 1);
    check_seen(SctGeneric, ScSuccess, 1);
    check_seen(SctGeneric, ScInvalidField, 1);
    check_seen(SctGeneric, ScCmdSeqError, 1);
    check_seen(SctGeneric, ScPrpOffsetInvalid, 1);
    check_seen(SctGeneric, ScInvalidCmbUse, CmbEn);
    check_seen(SctGeneric, ScDataXferError, !CapCqr);
    if (limit_hits == 0) fail("no Abort reached the limit");
    if (busy_resets < 2) fail("resets did not meet traffic");
    if (polls_waited == 0) fail("no Delete I/O SQ waited for outstanding commands");
    if (claim_waits == 0) fail("no Delete I/O SQ waited for an open claim");
    if (!CapCqr && (delete_waits == 0)) fail("no Delete I/O CQ was sent again");
    if (!CapCqr && (walks_ok == 0 || walks_bad == 0)) fail("list walks not covered");
    if (errors != 0) $fatal(1, "tb_hn_qm: %0d errors", errors);
    $display("PASS");
    $finish;
  end

  // watchdog
  always @(posedge clk_i) begin
    if (cycle > Watchdog) $fatal(1, "tb_hn_qm: watchdog expired at cycle %0d", cycle);
    if (rst_ni && (exp_q.size() != 0 || exp_imm.size() != 0) && !in_reset &&
        cycle - last_progress > StallLimit) begin
      $fatal(1, "tb_hn_qm: no completion for %0d cycles", StallLimit);
    end
    if (exp_q.size() == 0 && exp_imm.size() == 0) last_progress = cycle;
  end

endmodule
