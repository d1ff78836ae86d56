// Self-checking testbench of the fetch engine.
module tb_hn_fetch;
  import hn_pkg::*;

  localparam int unsigned NumSq = 6;
  localparam int unsigned PipeLatency = 4;
  localparam int unsigned IoTagCount = 40;
  localparam int unsigned AdmTagCount = 4;
  localparam int unsigned Watchdog = 300000;
  localparam logic [63:0] HostBase = 64'h0000_0001_0000_0000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  hn_ctrl_t ctrl;
  hn_ns_fmt_t [NumNsFormats-1:0] ns_fmt;
  logic pick_valid;
  logic pick_ready;
  hn_pick_t pick;
  logic refund_valid;
  hn_refund_t refund;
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
  logic io_tag_valid;
  logic io_tag_ready;
  hn_tag_t io_tag;
  logic adm_tag_valid;
  logic adm_tag_ready;
  hn_tag_t adm_tag;
  logic [TagW:0] io_tags_free;
  logic [TagW:0] adm_tags_free;
  logic trk_wr_valid;
  logic trk_wr_ready;
  hn_trk_wr_t trk_wr;
  logic cmd_valid;
  logic cmd_ready;
  hn_be_cmd_t cmd;
  logic adm_valid;
  logic adm_ready;
  hn_adm_cmd_t adm;
  logic mbx_valid;
  logic mbx_ready;
  hn_be_cmd_t mbx;
  logic cpl_valid;
  logic cpl_ready;
  hn_complete_t cpl;
  logic [QidW-1:0] probe_qid;
  logic probe_busy;
  logic fatal;
  logic idle;
  logic ar_quiet;
  int n_quiet_wait = 0;

  hn_fetch dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .ns_fmt_i       (ns_fmt),
      .pick_valid_i   (pick_valid),
      .pick_ready_o   (pick_ready),
      .pick_i         (pick),
      .refund_valid_o (refund_valid),
      .refund_o       (refund),
      .sq_op_valid_o  (sq_op_valid),
      .sq_op_ready_i  (sq_op_ready),
      .sq_op_o        (sq_op),
      .sq_rsp_valid_i (sq_rsp_valid),
      .sq_rsp_i       (sq_rsp),
      .cq_op_valid_o  (cq_op_valid),
      .cq_op_ready_i  (cq_op_ready),
      .cq_op_o        (cq_op),
      .cq_rsp_valid_i (cq_rsp_valid),
      .cq_rsp_i       (cq_rsp),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (ar_ready),
      .ar_o           (ar),
      .r_valid_i      (r_valid),
      .r_ready_o      (r_ready),
      .r_i            (r),
      .io_tag_valid_i (io_tag_valid),
      .io_tag_ready_o (io_tag_ready),
      .io_tag_i       (io_tag),
      .adm_tag_valid_i(adm_tag_valid),
      .adm_tag_ready_o(adm_tag_ready),
      .adm_tag_i      (adm_tag),
      .io_tags_free_i (io_tags_free),
      .adm_tags_free_i(adm_tags_free),
      .trk_wr_valid_o (trk_wr_valid),
      .trk_wr_ready_i (trk_wr_ready),
      .trk_wr_o       (trk_wr),
      .cmd_valid_o    (cmd_valid),
      .cmd_ready_i    (cmd_ready),
      .cmd_o          (cmd),
      .adm_valid_o    (adm_valid),
      .adm_ready_i    (adm_ready),
      .adm_o          (adm),
      .mbx_valid_o    (mbx_valid),
      .mbx_ready_i    (mbx_ready),
      .mbx_o          (mbx),
      .cpl_valid_o    (cpl_valid),
      .cpl_ready_i    (cpl_ready),
      .cpl_o          (cpl),
      .probe_qid_i    (probe_qid),
      .probe_busy_o   (probe_busy),
      .fatal_o        (fatal),
      .ar_quiet_o     (ar_quiet),
      .idle_o         (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // QUEUE MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [SqeBits-1:0] sqe;
    bit                 deleting;
    bit                 drop;
    int                 serial;
    int                 version;   // namespace format table in force at the claim
  } entry_t;

  typedef struct {
    int sq;
    int serial;
    int count;
    logic [63:0] addr;
    bit cmb;
  } ar_exp_t;

  typedef struct {
    int id;
    int sq;
    int first;
    int beats;
    int sent;
    int ready_at;
    bit err;
  } read_t;

  typedef struct packed {
    logic [QidW-1:0]    sqid;
    logic [SqeBits-1:0] sqe;
    logic [NvmSetW-1:0] nvmset;
    hn_tag_t            tag;
    int                 sq;
    int                 order;   // consume ops of the SQ it needs
    hn_ns_fmt_t         fmt;
  } disp_exp_t;

  int sq_qid[NumSq];
  int sq_size[NumSq];
  int sq_cqid[NumSq];
  int sq_fp[NumSq];
  int sq_tail[NumSq];
  int sq_head[NumSq];
  bit sq_deleting[NumSq];
  bit sq_cmb[NumSq];
  int sq_nvmset[NumSq];
  bit sq_busy[NumSq];
  logic [SqeBits-1:0] mem[NumSq][128];
  entry_t claimed[NumSq][$];
  int dispatched[NumSq];
  int consumed[NumSq];
  int cq_room[NumQueues];
  int serial_next;

  hn_sq_rsp_t sq_pipe[$];
  int sq_pipe_time[$];
  hn_cq_rsp_t cq_pipe[$];
  int cq_pipe_time[$];
  hn_sq_rsp_t create_q[$];
  int sq_stale;  // answers owed from before a controller reset
  int cq_stale;

  // claims in pick order
  // claims in pick order, filled in as their ops and answers go by
  typedef struct {
    hn_pick_t    pick;
    int          sq;
    int          value;
    bit          k_valid;
    int          k;
    int          serial;
    logic [63:0] addr;
    bit          sq_ans;
    bit          j_valid;
    int          j;
    bit          cq_ans;
  } claim_rec_t;
  claim_rec_t claims[$];
  int exp_unres_cq[$];  // give-backs due, in resolve order
  int exp_unres_n[$];
  bit sq_wide[NumSq];  // 128-byte entries, fixed at Create
  int refund_exp[8];
  int refund_got[8];

  read_t reads[$];
  ar_exp_t ar_exp[$];
  bit id_used[256];

  int io_free[$];
  int adm_free[$];
  logic [GenW-1:0] tag_gen[NumTags];
  int tag_back[$];
  int tag_back_time[$];

  disp_exp_t exp_cmd[$];
  disp_exp_t exp_adm[$];
  disp_exp_t exp_mbx[$];
  hn_complete_t exp_cpl[$];
  disp_exp_t exp_cpl_src[$];

  int errors;
  int cycle;
  int n_disp;
  int n_disp_adm;
  int n_cpl;
  int n_unclaim;
  int n_unreserve;
  int n_refused;
  int n_fatal;
  int n_wide;
  int n_deleting;
  int first_ar_latency;
  int pick_time;
  bit inject_err;
  bit traffic_on;
  bit host_on;
  bit ftl_stall;
  bit fast;
  bit hold_cq;  // CQ pipe takes no op
  bit hold_ar;  // no fetch read is taken
  bit hold_r;  // no read data is returned
  int n_reserve;
  int n_unreserve_ans;
  int n_clear_ops;  // pipe ops taken in the cycle of a controller reset
  bit fmt_churn;
  longint marked_at[NumSq];  // cycle a deleting mark reached the port, -1 for none

  function automatic void fail(input string msg);
    errors++;
    $error("tb_hn_fetch: %s", msg);
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int sq_of(input int qid);
    for (int s = 0; s < NumSq; s++) if (sq_qid[s] == qid) return s;
    return -1;
  endfunction

  function automatic int esize(input int s);
    return sq_wide[s] ? 128 : 64;
  endfunction

  function automatic logic [63:0] sq_addr(input int s, input int idx);
    return HostBase + 64'(sq_qid[s]) * 64'h10_0000 + 64'(idx * esize(s));
  endfunction

  function automatic logic [SqeBits-1:0] new_entry(input int s);
    logic [SqeBits-1:0] e;
    for (int i = 0; i < SqeBits / 32; i++) e[i*32+:32] = $urandom;
    if (sq_qid[s] == 0) begin
      case ($urandom_range(
          7
      ))
        0: e[7:0] = AdmCreateIoSq;
        1: e[7:0] = AdmDeleteIoCq;
        2: e[7:0] = AdmAbort;
        3: begin
          e[7:0] = chance(50) ? AdmSetFeatures : AdmGetFeatures;
          e[327:320] = chance(70) ? FidNumQueues : FidArbitration;
        end
        4: e[7:0] = AdmIdentify;
        5: e[7:0] = AdmGetLogPage;
        default: e[7:0] = AdmAsyncEvent;
      endcase
    end
    e[9:8]   = chance(95) ? 2'b00 : 2'($urandom_range(3, 1));
    e[15:14] = chance(85) ? PsdtPrp : 2'($urandom_range(3, 1));
    // opcode, NSID, reference tag and metadata pointer of the format rules
    if (chance(80)) begin
      case ($urandom_range(
          9
      ))
        0, 1: e[7:0] = NvmRead;
        2, 3: e[7:0] = NvmWrite;
        4: e[7:0] = NvmCompare;
        5: e[7:0] = NvmWriteZeroes;
        6: e[7:0] = NvmVerify;
        7: e[7:0] = NvmDatasetMgmt;
        default: ;
      endcase
    end
    if (sq_qid[s] == 0 && chance(50)) e[7:0] = chance(50) ? AdmIdentify : AdmGetLogPage;
    case ($urandom_range(
        9
    ))
      8, 9: e[63:32] = 32'($urandom_range(4, 1));
      0: e[63:32] = 32'd0;
      1: e[63:32] = chance(50) ? 32'd33 : 32'hFFFF_FFFF;
      2: e[63:32] = 32'($urandom_range(32, 1)) | (32'd1 << $urandom_range(31, 6));
      default: e[63:32] = 32'($urandom_range(32, 1));
    endcase
    if (chance(50)) e[479:448] = e[351:320];
    if (chance(70)) e[129:128] = 2'b00;
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // NAMESPACE FORMAT MODEL
  // ---------------------------------------------------------------------------
  // Every table the block has been given, oldest first. A command takes the
  // table in force at some point between its claim and its release.
  hn_ns_fmt_t [NumNsFormats-1:0] fmt_hist[$];
  int fmt_first;  // version number of fmt_hist[0]

  function automatic int fmt_version();
    return fmt_first + fmt_hist.size() - 1;
  endfunction

  // A table word as firmware may write it: MS 0 to 16, PIT 0 without metadata
  function automatic hn_ns_fmt_t random_fmt();
    hn_ns_fmt_t f;
    f = '0;
    f.valid = chance(80);
    f.lbads = 2'($urandom);
    f.md_units = chance(20) ? '0 : MdUnitW'(chance(50) ? 1 : $urandom_range(MdUnitMax, 1));
    f.pi_type = (f.md_units == 0) ? 2'd0 : 2'($urandom);
    f.pi_first = 1'($urandom);
    f.ext = 1'($urandom);
    return f;
  endfunction

  task automatic set_table(input hn_ns_fmt_t [NumNsFormats-1:0] words);
    fmt_hist.push_back(words);
    ns_fmt = words;
  endtask

  typedef struct packed {
    hn_pi_cmd_t pi;
    logic       bad_prot_info;  // reference tag check at dispatch
    logic       bad_md_ptr;     // metadata pointer check at dispatch
  } pi_exp_t;

  // The PI part of a command and its two dispatch checks, by the release rules
  function automatic pi_exp_t pi_expect(input int s, input logic [SqeBits-1:0] e,
                                        input hn_ns_fmt_t [NumNsFormats-1:0] words);
    pi_exp_t x;
    logic [7:0] opc;
    logic [31:0] nsid;
    logic [31:0] cdw12;
    hn_ns_fmt_t entry;
    bit rwc;
    bit has_md;
    bit moved;
    x = '0;
    opc = e[7:0];
    nsid = e[63:32];
    cdw12 = e[415:384];
    if (!PiEn || (sq_qid[s] == 0)) return x;
    entry = ((nsid >= 1) && (nsid <= NumNsFormats)) ? words[nsid-1] : '0;
    rwc   = (opc == 8'h01) || (opc == 8'h02) || (opc == 8'h05);
    if (rwc && entry.valid) x.pi.fmt = entry;
    has_md = x.pi.fmt.valid && (x.pi.fmt.md_units != 0);
    if (has_md) begin
      x.pi.pract = (x.pi.fmt.pi_type != 0) && cdw12[29];
      x.pi.prchk = (x.pi.fmt.pi_type != 0) ? cdw12[28:26] : 3'b000;
      x.pi.ilbrt = e[479:448];
      x.pi.lbat  = e[495:480];
      x.pi.lbatm = e[511:496];
      x.pi.mptr  = e[191:128];
    end
    x.bad_prot_info = (rwc || (opc == 8'h08) || (opc == 8'h0C)) && entry.valid &&
        (entry.pi_type == 2'd1) && cdw12[26] && (e[479:448] != e[351:320]);
    moved = !(x.pi.pract && (x.pi.fmt.md_units == 1));
    x.bad_md_ptr = has_md && !x.pi.fmt.ext && moved &&
        ((e[129:128] != 2'b00) || (e[15:14] == PsdtSglSeg));
    return x;
  endfunction

  // Destination and status by the routing table and the checks at release
  task automatic classify(input int s, input entry_t en, input pi_exp_t px, output hn_dest_e dest,
                          output hn_status_t status);
    logic [7:0] opc;
    opc = en.sqe[7:0];
    status = '0;
    if (sq_qid[s] != 0) dest = DestFtl;
    else if ((opc == 8'h00) || (opc == 8'h01) || (opc == 8'h04) || (opc == 8'h05) ||
             (opc == 8'h08) || (((opc == 8'h09) || (opc == 8'h0A)) && (en.sqe[327:320] == 8'h07)))
      dest = DestQm;
    else dest = DestMbx;
    if (en.deleting) begin
      dest   = DestNone;
      status = hn_status(SctGeneric, ScAbortSqDeleted);
    end else if ((en.sqe[15:14] == 2'b11) ||
                 ((en.sqe[15:14] != 2'b00) && ((sq_qid[s] == 0) || !Enterprise))) begin
      dest   = DestNone;
      status = hn_status(SctGeneric, ScInvalidField);
    end else if (px.bad_prot_info) begin
      dest   = DestNone;
      status = hn_status(SctCmdSpecific, 8'h81);
    end else if (px.bad_md_ptr) begin
      dest   = DestNone;
      status = hn_status(SctGeneric, ScInvalidField);
    end
  endtask

  task automatic model_reset();
    for (int s = 0; s < NumSq; s++) begin
      sq_fp[s] = 0;
      sq_tail[s] = 0;
      sq_head[s] = 0;
      sq_deleting[s] = 0;
      sq_busy[s] = 0;
      claimed[s].delete();
      dispatched[s] = 0;
      consumed[s] = 0;
      sq_size[s] = (s == 0) ? 16 : $urandom_range(96, 2);
      sq_cqid[s] = (s == 0) ? 0 : $urandom_range(NumIoQueues, 1);
      sq_cmb[s] = Enterprise && (s != 0) && chance(30);
      sq_nvmset[s] = $urandom_range(31);
    end
    for (int q = 0; q < NumQueues; q++) cq_room[q] = $urandom_range(12, 2);
    claims.delete();
    exp_unres_cq.delete();
    exp_unres_n.delete();
    ar_exp.delete();
    exp_cmd.delete();
    exp_adm.delete();
    exp_mbx.delete();
    exp_cpl.delete();
    exp_cpl_src.delete();
    io_free.delete();
    adm_free.delete();
    tag_back.delete();
    tag_back_time.delete();
    for (int t = 0; t < AdmTagCount; t++) adm_free.push_back(t);
    for (int t = 0; t < IoTagCount; t++) io_free.push_back(NumAdminTags + 7 * t);
    for (int i = 0; i < 8; i++) begin
      refund_exp[i] = 0;
      refund_got[i] = 0;
    end
  endtask

  task automatic clear_model();
    sq_stale = sq_pipe.size();
    cq_stale = cq_pipe.size();
    model_reset();
    for (int s = 0; s < NumSq; s++) begin
      hn_sq_rsp_t c;
      c = '0;
      c.kind = SqOpCreate;
      c.src = (s == 0) ? SrcRst : SrcQm;
      c.qid = QidW'(sq_qid[s]);
      c.ok = 1'b1;
      c.cqid = QidW'(sq_cqid[s]);
      create_q.push_back(c);
      sq_wide[s] = (s != 0) && (ctrl.iosqes == SqesMax);
    end
  endtask

  // ---------------------------------------------------------------------------
  // PIPE MODELS
  // ---------------------------------------------------------------------------
  task automatic take_sq_op(input hn_sq_op_t op);
    hn_sq_rsp_t rsp;
    int s;
    int k;
    int avail;
    int to_end;
    int to_page;
    int ci;
    s = sq_of(int'(op.qid));
    rsp = '0;
    rsp.kind = op.kind;
    rsp.src = SrcFetch;
    rsp.qid = op.qid;
    // An op taken in the cycle of a controller reset belongs to no claim the
    // model keeps. Its answer arrives after the reset and must be dropped.
    if (ctrl.clear) begin
      n_clear_ops++;
      sq_pipe.push_back(rsp);
      sq_pipe_time.push_back(cycle + PipeLatency);
      return;
    end
    if (s < 0) begin
      fail($sformatf("SQ op for unknown SQ %0d", op.qid));
      return;
    end
    case (op.kind)
      SqOpClaim: begin
        if (sq_busy[s]) fail($sformatf("second claim of SQ %0d in flight", sq_qid[s]));
        sq_busy[s] = 1;
        ci = -1;
        for (int i = 0; i < claims.size(); i++) begin
          if (!claims[i].k_valid) begin
            ci = i;
            break;
          end
        end
        if (ci < 0) begin
          fail("claim without a pick");
          ci = 0;
          claims.push_back('{default: 0});
        end
        if (int'(op.value) != claims[ci].value || op.value == 0 ||
            int'(op.value) > int'(claims[ci].pick.charge))
          fail($sformatf(
               "claim of %0d entries for a charge of %0d", op.value, claims[ci].pick.charge));
        if (op.value > 8) fail("claim beyond eight entries");
        if (esize(s) == 128 && op.value > 4) fail("claim of 128-byte entries beyond 512 bytes");
        avail = (sq_tail[s] - sq_fp[s] + sq_size[s]) % sq_size[s];
        to_end = sq_size[s] - sq_fp[s];
        to_page = (4096 - int'(sq_addr(s, sq_fp[s]) % 4096)) / esize(s);
        k = int'(op.value);
        if (avail < k) k = avail;
        if (to_end < k) k = to_end;
        if (to_page < k) k = to_page;
        if (k > 0 && chance(10)) k = $urandom_range(k, 1);
        rsp.ok = (k != 0);
        rsp.count = 4'(k);
        rsp.index = 16'(sq_fp[s]);
        rsp.addr = sq_addr(s, sq_fp[s]);
        rsp.cmb = sq_cmb[s];
        rsp.cqid = QidW'(sq_cqid[s]);
        rsp.nvmset = NvmSetW'(sq_nvmset[s]);
        rsp.deleting = sq_deleting[s];
        claims[ci].k_valid = 1;
        claims[ci].k = k;
        claims[ci].serial = serial_next;
        claims[ci].addr = rsp.addr;
        for (int i = 0; i < k; i++) begin
          entry_t en;
          en.sqe = mem[s][(sq_fp[s]+i)%sq_size[s]];
          en.deleting = sq_deleting[s];
          en.drop = 0;
          en.serial = serial_next++;
          en.version = fmt_version();
          claimed[s].push_back(en);
        end
        sq_fp[s] = (sq_fp[s] + k) % sq_size[s];
      end
      SqOpUnclaim: begin
        n_unclaim++;
        for (int i = 0; i < int'(op.value); i++) void'(claimed[s].pop_back());
        sq_fp[s] = (sq_fp[s] - int'(op.value) + sq_size[s]) % sq_size[s];
        rsp.ok   = 1'b1;
      end
      SqOpConsume: begin
        consumed[s]++;
        sq_head[s] = (sq_head[s] + 1) % sq_size[s];
        if (consumed[s] > dispatched[s])
          fail($sformatf("SQ %0d consumed before dispatch", sq_qid[s]));
        if (op.value != 1) fail("consume of more than one entry");
        rsp.ok = 1'b1;
      end
      default: fail($sformatf("unexpected SQ op kind %0d", op.kind));
    endcase
    sq_pipe.push_back(rsp);
    sq_pipe_time.push_back(cycle + PipeLatency);
  endtask

  task automatic take_cq_op(input hn_cq_op_t op);
    hn_cq_rsp_t rsp;
    int j;
    int ci;
    rsp = '0;
    rsp.kind = op.kind;
    rsp.src = SrcFetch;
    rsp.qid = op.qid;
    if (ctrl.clear) begin
      n_clear_ops++;
      cq_pipe.push_back(rsp);
      cq_pipe_time.push_back(cycle + PipeLatency);
      return;
    end
    case (op.kind)
      CqOpReserve: begin
        n_reserve++;
        ci = -1;
        for (int i = 0; i < claims.size(); i++) begin
          if (!claims[i].j_valid) begin
            ci = i;
            break;
          end
        end
        j = (cq_room[op.qid] < int'(op.value)) ? cq_room[op.qid] : int'(op.value);
        if (ci < 0) begin
          fail("reserve without a claim");
        end else begin
          if (int'(op.qid) != sq_cqid[claims[ci].sq])
            fail($sformatf("reserve on CQ %0d, SQ bound to CQ %0d", op.qid, sq_cqid[claims[ci].sq]
                 ));
          if (int'(op.value) != claims[ci].value) fail("reserve and claim sizes differ");
          if (int'(op.tag) != int'(claims[ci].pick.qid))
            fail($sformatf("reserve names SQ %0d for a pick of SQ %0d", op.tag, claims[ci].pick.qid
                 ));
          claims[ci].j_valid = 1;
          claims[ci].j = j;
        end
        cq_room[op.qid] -= j;
        rsp.ok = (j != 0);
        rsp.count = QCntW'(j);
      end
      CqOpUnreserve: begin
        n_unreserve++;
        if (exp_unres_cq.size() == 0) begin
          fail($sformatf("give-back of %0d slots on CQ %0d that no claim owes", op.value, op.qid));
        end else begin
          if (int'(op.qid) != exp_unres_cq[0] || int'(op.value) != exp_unres_n[0])
            fail($sformatf(
                 "give-back of %0d slots on CQ %0d, expected %0d on CQ %0d",
                 op.value,
                 op.qid,
                 exp_unres_n[0],
                 exp_unres_cq[0]
                 ));
          void'(exp_unres_cq.pop_front());
          void'(exp_unres_n.pop_front());
        end
        cq_room[op.qid] += int'(op.value);
        rsp.ok = 1'b1;
      end
      default: fail($sformatf("unexpected CQ op kind %0d", op.kind));
    endcase
    cq_pipe.push_back(rsp);
    cq_pipe_time.push_back(cycle + PipeLatency + $urandom_range(2));
  endtask

  // The engine must use min(k, j) entries, read them in one burst and give back
  // the rest of the charge.
  task automatic try_resolve();
    claim_rec_t c;
    int n;
    while (claims.size() != 0 && claims[0].sq_ans && claims[0].cq_ans) begin
      c = claims.pop_front();
      n = (c.k < c.j) ? c.k : c.j;
      refund_exp[c.pick.cls] += int'(c.pick.charge) - n;
      // an I/O claim gives back the slots it reserved and does not use
      if (sq_qid[c.sq] != 0 && c.j > n) begin
        exp_unres_cq.push_back(sq_cqid[c.sq]);
        exp_unres_n.push_back(c.j - n);
      end
      if (n > 0) begin
        ar_exp.push_back('{sq: c.sq, serial: c.serial, count: n, addr: c.addr,
                         cmb: sq_cmb[c.sq]});
      end
      if (c.k <= c.j) sq_busy[c.sq] = 0;
    end
  endtask

  task automatic sq_answered(input hn_sq_rsp_t rsp);
    int s;
    s = sq_of(int'(rsp.qid));
    if (rsp.kind == SqOpClaim) begin
      for (int i = 0; i < claims.size(); i++) begin
        if (!claims[i].sq_ans) begin
          claims[i].sq_ans = 1;
          break;
        end
      end
      try_resolve();
    end
    if (rsp.kind == SqOpUnclaim) sq_busy[s] = 0;
  endtask

  // The admin SQ reserves no CQ slot, so its claims need no CQ answer.
  task automatic cq_answered(input hn_cq_rsp_t rsp);
    if (rsp.kind == CqOpUnreserve) n_unreserve_ans++;
    if (rsp.kind == CqOpReserve) begin
      for (int i = 0; i < claims.size(); i++) begin
        if (!claims[i].cq_ans) begin
          claims[i].cq_ans = 1;
          break;
        end
      end
      try_resolve();
    end
  endtask

  // ---------------------------------------------------------------------------
  // DISPATCH CHECKS
  // ---------------------------------------------------------------------------
  task automatic check_record(input hn_trk_wr_t w, input hn_tag_t t);
    int s;
    entry_t en;
    pi_exp_t px;
    hn_dest_e dest;
    hn_status_t status;
    disp_exp_t d;
    s = sq_of(int'(w.rec.sqid));
    if (s < 0) begin
      fail("record for an unknown SQ");
      return;
    end
    while (claimed[s].size() != 0 && claimed[s][0].drop) void'(claimed[s].pop_front());
    if (claimed[s].size() == 0) begin
      fail($sformatf("record for SQ %0d with nothing claimed", sq_qid[s]));
      return;
    end
    en = claimed[s].pop_front();
    dispatched[s]++;
    n_disp++;
    if (sq_qid[s] == 0) n_disp_adm++;
    if (en.deleting) n_deleting++;
    // the table version this release took: any one since the claim
    begin
      int first;
      int match;
      first = (en.version > fmt_first) ? en.version : fmt_first;
      match = -1;
      for (int v = fmt_version(); v >= first; v--) begin
        pi_exp_t cand;
        hn_dest_e cand_dest;
        hn_status_t cand_status;
        cand = pi_expect(s, en.sqe, fmt_hist[v-fmt_first]);
        classify(s, en, cand, cand_dest, cand_status);
        if ((match < 0) && (w.rec.pi === cand.pi) && (w.rec.dest == cand_dest)) begin
          match = v;
          px = cand;
        end
      end
      if (match < 0) begin
        px = pi_expect(s, en.sqe, fmt_hist[fmt_version()-fmt_first]);
        fail($sformatf(
             "SQ %0d CID %h record PI %p, expected %p", sq_qid[s], en.sqe[31:16], w.rec.pi, px.pi));
      end else if (match != fmt_version()) begin
        n_fmt_old++;
      end
      classify(s, en, px, dest, status);
      count_pi(s, en, px, dest);
      seen_dest[en.sqe[31:16]] = dest;
      seen_status[en.sqe[31:16]] = status;
      seen_pi[en.sqe[31:16]] = px.pi;
    end
    if (w.rec.cqid != QidW'(sq_cqid[s])) fail("record CQID");
    if (w.rec.cid != en.sqe[31:16])
      fail($sformatf("SQ %0d record CID %h, expected %h", sq_qid[s], w.rec.cid, en.sqe[31:16]));
    if (w.rec.opcode != en.sqe[7:0]) fail("record opcode");
    if (w.rec.psdt != en.sqe[15:14]) fail("record PSDT");
    if (w.rec.dptr1 != en.sqe[255:192] || w.rec.dptr2 != en.sqe[319:256])
      fail("record data pointer");
    if (w.rec.dest != dest)
      fail($sformatf("SQ %0d entry routed to %0d, expected %0d", sq_qid[s], w.rec.dest, dest));
    if (w.gen != t.gen || w.tag != t.tag) fail("record tag");
    if ((t.tag < NumAdminTags) != (sq_qid[s] == 0)) fail("tag from the wrong stream");
    d.sqid = w.rec.sqid;
    d.sqe = en.sqe;
    d.nvmset = NvmSetEn ? NvmSetW'(sq_nvmset[s]) : '0;
    d.tag = t;
    d.sq = s;
    d.order = dispatched[s];
    d.fmt = px.pi.fmt;
    case (dest)
      DestFtl: exp_cmd.push_back(d);
      DestQm:  exp_adm.push_back(d);
      DestMbx: exp_mbx.push_back(d);
      default: begin
        n_cpl++;
        exp_cpl.push_back('{tag: t.tag, gen: t.gen, status: status, dw0: '0, dw1: '0});
        exp_cpl_src.push_back(d);
      end
    endcase
  endtask

  // model outcome by CID, for the directed cases
  hn_dest_e seen_dest[logic [15:0]];
  hn_status_t seen_status[logic [15:0]];
  hn_pi_cmd_t seen_pi[logic [15:0]];

  // Cases of the format rules that the run must reach
  int n_fmt_old;  // releases that took a table older than the one in force
  int n_resolved;  // commands with a format
  int n_resolved_md;  // with metadata
  int n_bad_prot_info;
  int n_bad_md_ptr;
  int n_cleared;  // PRACT or PRCHK set on a format of PI type 0 with metadata
  int n_unresolved_rwc;  // Read, Write or Compare on a valid NSID left without a format

  task automatic count_pi(input int s, input entry_t en, input pi_exp_t px, input hn_dest_e dest);
    logic [31:0] nsid;
    nsid = en.sqe[63:32];
    if (px.pi.fmt.valid) n_resolved++;
    if (px.pi.fmt.valid && (px.pi.fmt.md_units != 0)) n_resolved_md++;
    if ((dest == DestNone) && px.bad_prot_info && !en.deleting) n_bad_prot_info++;
    if ((dest == DestNone) && px.bad_md_ptr && !px.bad_prot_info && !en.deleting) n_bad_md_ptr++;
    if (px.pi.fmt.valid && (px.pi.fmt.md_units != 0) && (px.pi.fmt.pi_type == 0) &&
        (en.sqe[413:410] != 4'b0000))
      n_cleared++;
    if ((sq_qid[s] == 0) && ((en.sqe[7:0] == 8'h01) || (en.sqe[7:0] == 8'h02)) && (nsid >= 1) &&
        (nsid <= NumNsFormats))
      n_unresolved_rwc++;
  endtask

  // SQHD must already cover a command when it reaches its destination
  task automatic check_consumed(input disp_exp_t d, input string where);
    if (consumed[d.sq] < d.order)
      fail($sformatf("SQ %0d %s offered before its consume op was taken", sq_qid[d.sq], where));
  endtask

  task automatic give_back_tag(input hn_tag_t t);
    tag_back.push_back(int'(t.tag));
    tag_back_time.push_back(cycle + $urandom_range(40, 2));
  endtask

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  bit pick_taken_q;
  hn_pick_t pick_taken;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "tb_hn_fetch: watchdog expired at cycle %0d", cycle);
    // Pipe answers and read data stop with rst_ni, so none from before it is
    // offered in the first cycle after.
    if (!rst_n) begin
      pick_taken_q = 0;
      sq_rsp_valid <= 1'b0;
      cq_rsp_valid <= 1'b0;
    end
    if (rst_n) begin
      // A pick is held in the engine until it is issued or refused, and the
      // next pick is taken only after that. The cycle the engine takes picks
      // again has the claim and reservation of an issued pick on offer, and
      // for a refused pick its whole charge comes back.
      if (pick_taken_q && pick_ready && (pick_time < cycle)) begin
        if (sq_op_valid && sq_op.kind == SqOpClaim) begin
          claim_rec_t c;
          int ms;
          c = '{default: 0};
          if (sq_op.qid != pick_taken.qid) fail("claim for another SQ than the pick");
          ms = sq_of(int'(pick_taken.qid));
          if (ms >= 0 && marked_at[ms] >= 0 && cycle > marked_at[ms] + 2)
            fail($sformatf("claim of SQ %0d after its deleting mark", pick_taken.qid));
          c.pick = pick_taken;
          c.sq = sq_of(int'(pick_taken.qid));
          c.value = int'(sq_op.value);
          if (pick_taken.qid == '0) begin
            c.j_valid = 1;
            c.j = c.value;
            c.cq_ans = 1;
          end else if (!(cq_op_valid && cq_op.kind == CqOpReserve)) begin
            fail("claim without a reservation");
          end
          claims.push_back(c);
        end else begin
          n_refused++;
          refund_exp[pick_taken.cls] += int'(pick_taken.charge);
        end
        pick_taken_q = 0;
      end
      if (pick_valid && pick_ready) begin
        if (pick_taken_q) fail("pick taken while another is held");
        pick_taken_q = 1;
        pick_taken = pick;
        pick_time = cycle;
        pick_valid <= 1'b0;
      end

      if (sq_op_valid && sq_op_ready) take_sq_op(sq_op);
      if (cq_op_valid && cq_op_ready) take_cq_op(cq_op);

      if (ar_valid && first_ar_latency < 0) first_ar_latency = cycle - pick_time;
      if (ar_valid && ar_ready) begin
        read_t rd;
        ar_exp_t ae;
        int s;
        if (ar_exp.size() == 0) begin
          fail("unexpected AR");
        end else begin
          ae = ar_exp.pop_front();
          s  = ae.sq;
          if (ar.id < IdFetchBase || ar.id >= IdFetchBase + FetchIds) fail("AR ID out of range");
          if (id_used[ar.id]) fail("AR ID still in use");
          if (ar.addr != ae.addr) fail($sformatf("AR address %h, expected %h", ar.addr, ae.addr));
          if (ar.cmb != ae.cmb) fail("AR CMB flag");
          if (int'(ar.len) + 1 != ae.count * esize(s) / 32)
            fail($sformatf("AR length %0d for %0d entries", ar.len, ae.count));
          if (int'(ar.addr[11:0]) + 32 * (int'(ar.len) + 1) > 4096) fail("AR crosses 4 KiB");
          id_used[ar.id] = 1;
          rd.id = int'(ar.id);
          rd.sq = s;
          rd.first = int'((ar.addr - sq_addr(s, 0)) / 64'(esize(s)));
          rd.beats = int'(ar.len) + 1;
          rd.sent = 0;
          rd.ready_at = cycle + $urandom_range(60, 4);
          rd.err = inject_err && chance(30);
          if (esize(s) == 128) n_wide++;
          if (rd.err) begin
            for (int i = 0; i < claimed[s].size(); i++) begin
              if (claimed[s][i].serial >= ae.serial && claimed[s][i].serial < ae.serial + ae.count)
                claimed[s][i].drop = 1;
            end
          end
          reads.push_back(rd);
        end
      end

      if (io_tag_valid && io_tag_ready) void'(io_free.pop_front());
      if (adm_tag_valid && adm_tag_ready) void'(adm_free.pop_front());
      if (trk_wr_valid && trk_wr_ready) begin
        if (io_tag_ready == adm_tag_ready) fail("record without exactly one tag taken");
        check_record(trk_wr, io_tag_ready ? io_tag : adm_tag);
      end

      if (cmd_valid && cmd_ready) begin
        if (exp_cmd.size() == 0) fail("unexpected command");
        else if ((cmd.sqe != exp_cmd[0].sqe) || (cmd.tag != exp_cmd[0].tag.tag) ||
                 (cmd.gen != exp_cmd[0].tag.gen) || (cmd.sqid != exp_cmd[0].sqid) ||
                 (cmd.nvmset != exp_cmd[0].nvmset) || (cmd.fmt !== exp_cmd[0].fmt))
          fail($sformatf("command mismatch (format %h, expected %h)", cmd.fmt, exp_cmd[0].fmt));
        else begin
          check_consumed(exp_cmd[0], "command");
          give_back_tag(exp_cmd.pop_front().tag);
        end
      end
      if (adm_valid && adm_ready) begin
        if (exp_adm.size() == 0) fail("unexpected admin command");
        else if ((adm.sqe != exp_adm[0].sqe) || (adm.tag != exp_adm[0].tag.tag) ||
                 (adm.gen != exp_adm[0].tag.gen))
          fail("admin command mismatch");
        else begin
          check_consumed(exp_adm[0], "admin command");
          give_back_tag(exp_adm.pop_front().tag);
        end
      end
      if (mbx_valid && mbx_ready) begin
        if (exp_mbx.size() == 0) fail("unexpected mailbox command");
        else if ((mbx.sqe != exp_mbx[0].sqe) || (mbx.tag != exp_mbx[0].tag.tag) ||
                 (mbx.gen != exp_mbx[0].tag.gen) || (mbx.sqid != '0) || (mbx.nvmset != '0) ||
                 (mbx.fmt !== '0))
          fail("mailbox command mismatch");
        else begin
          check_consumed(exp_mbx[0], "mailbox command");
          give_back_tag(exp_mbx.pop_front().tag);
        end
      end
      if (cpl_valid && cpl_ready) begin
        if (exp_cpl.size() == 0) fail("unexpected completion");
        else if (cpl != exp_cpl[0]) fail($sformatf("completion %p, expected %p", cpl, exp_cpl[0]));
        else begin
          check_consumed(exp_cpl_src.pop_front(), "completion");
          give_back_tag('{tag: cpl.tag, gen: cpl.gen});
          void'(exp_cpl.pop_front());
        end
      end
      if (refund_valid) begin
        if (refund.amount == 0 || refund.amount > 8) fail("refund amount");
        refund_got[refund.cls] += int'(refund.amount);
      end
      if (fatal) n_fatal++;

      // pipe answers, mixed with answers to other clients
      sq_rsp_valid <= 1'b0;
      if (sq_pipe.size() != 0 && sq_pipe_time[0] <= cycle) begin
        hn_sq_rsp_t rsp;
        rsp = sq_pipe.pop_front();
        void'(sq_pipe_time.pop_front());
        sq_rsp <= rsp;
        sq_rsp_valid <= 1'b1;
        if (sq_stale > 0) sq_stale--;
        else sq_answered(rsp);
      end else if (create_q.size() != 0) begin
        hn_sq_rsp_t own;
        int ms;
        own = create_q.pop_front();
        ms  = sq_of(int'(own.qid));
        if (ms >= 0) marked_at[ms] = (own.kind == SqOpMarkDel) ? longint'(cycle) : -1;
        sq_rsp <= own;
        sq_rsp_valid <= 1'b1;
      end else if (chance(10)) begin
        hn_sq_rsp_t other;
        other = '0;
        other.kind = chance(50) ? SqOpClaim : SqOpUnclaim;
        other.src = SrcCpl;
        other.count = 4'd3;
        other.ok = 1'b1;
        sq_rsp <= other;
        sq_rsp_valid <= 1'b1;
      end
      cq_rsp_valid <= 1'b0;
      if (cq_pipe.size() != 0 && cq_pipe_time[0] <= cycle) begin
        hn_cq_rsp_t rsp;
        rsp = cq_pipe.pop_front();
        void'(cq_pipe_time.pop_front());
        cq_rsp <= rsp;
        cq_rsp_valid <= 1'b1;
        if (cq_stale > 0) cq_stale--;
        else cq_answered(rsp);
      end else if (chance(10)) begin
        hn_cq_rsp_t other;
        other = '0;
        other.kind = CqOpReserve;
        other.src = SrcQm;
        other.count = 5;
        other.ok = 1'b1;
        cq_rsp <= other;
        cq_rsp_valid <= 1'b1;
      end

      for (int i = tag_back.size() - 1; i >= 0; i--) begin
        if (tag_back_time[i] <= cycle) begin
          tag_gen[tag_back[i]] = tag_gen[tag_back[i]] + 1'b1;
          if (tag_back[i] < NumAdminTags) adm_free.push_back(tag_back[i]);
          else io_free.push_back(tag_back[i]);
          tag_back.delete(i);
          tag_back_time.delete(i);
        end
      end

      if (ctrl.clear) begin
        pick_valid <= 1'b0;
        pick_taken_q = 0;
        clear_model();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n) begin
      if (traffic_on && !pick_valid && chance(40)) begin
        int s;
        hn_pick_t p;
        s = $urandom_range(NumSq - 1);
        p.qid = QidW'(sq_qid[s]);
        p.cls = (s == 0) ? ClassAdmin : hn_class_e'($urandom_range(4, 1));
        p.charge = 4'($urandom_range(8, 1));
        pick <= p;
        pick_valid <= 1'b1;
      end

      if (host_on) begin
        for (int s = 0; s < NumSq; s++) begin
          if (chance(
                  20
              ) && ((sq_tail[s] - sq_head[s] + sq_size[s]) % sq_size[s]) < sq_size[s] - 1) begin
            mem[s][sq_tail[s]] = new_entry(s);
            sq_tail[s] = (sq_tail[s] + 1) % sq_size[s];
          end
        end
      end

      if (traffic_on) begin
        int s;
        s = $urandom_range(NumSq - 1, 1);
        if (sq_deleting[s] ? chance(2) : ($urandom_range(9999) < 5))
          sq_deleting[s] = !sq_deleting[s];
      end

      if (chance(30)) begin
        int q;
        q = sq_cqid[$urandom_range(NumSq-1)];
        if (cq_room[q] < 12) cq_room[q]++;
      end

      // firmware rewrites a table word now and then, mostly of NSIDs 1 to 4
      if (fmt_churn && chance(5)) begin
        hn_ns_fmt_t [NumNsFormats-1:0] words;
        words = ns_fmt;
        words[chance(50)?$urandom_range(3) : $urandom_range(NumNsFormats-1)] = random_fmt();
        set_table(words);
      end

      // read data in any order, interleaved across IDs
      r_valid <= 1'b0;
      if (!hold_r && reads.size() != 0 && chance(80)) begin
        int i;
        i = $urandom_range(reads.size() - 1);
        if (reads[i].ready_at <= cycle) begin
          hn_r_t beat;
          int s;
          int e;
          int part;
          s = reads[i].sq;
          e = reads[i].sent * 32 / esize(s);
          part = (reads[i].sent * 32 % esize(s)) / 32;
          beat.id = MAxiIdW'(reads[i].id);
          beat.last = (reads[i].sent == reads[i].beats - 1);
          beat.resp = (reads[i].err && (reads[i].sent == 0 || beat.last)) ? AxiSlvErr : AxiOkay;
          if (part < 2) beat.data = mem[s][(reads[i].first+e)%sq_size[s]][part*256+:256];
          else beat.data = {8{$urandom}};
          r <= beat;
          r_valid <= 1'b1;
          reads[i].sent++;
          if (beat.last) begin
            id_used[reads[i].id] = 0;
            reads.delete(i);
          end
        end
      end

      sq_op_ready <= fast || chance(70);
      cq_op_ready <= !hold_cq && (fast || chance(70));
      ar_ready <= !hold_ar && (fast || chance(60));
      trk_wr_ready <= fast || chance(70);
      cmd_ready <= !ftl_stall && (fast || chance(50));
      adm_ready <= fast || chance(50);
      mbx_ready <= fast || chance(50);
      cpl_ready <= fast || chance(50);
    end else begin
      r_valid <= 1'b0;
    end
    io_tag_valid <= (io_free.size() != 0);
    io_tag <= '{
        tag: TagW'((io_free.size() != 0) ? io_free[0] : 0),
        gen: tag_gen[(io_free.size()!=0)?io_free[0] : 0]
    };
    adm_tag_valid <= (adm_free.size() != 0);
    adm_tag <= '{
        tag: TagW'((adm_free.size() != 0) ? adm_free[0] : 0),
        gen: tag_gen[(adm_free.size()!=0)?adm_free[0] : 0]
    };
    io_tags_free <= (TagW + 1)'(io_free.size());
    adm_tags_free <= (TagW + 1)'(adm_free.size());
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic wait_idle(input string where);
    int n;
    n = 0;
    while (!(idle && exp_cmd.size() == 0 && exp_adm.size() == 0 && exp_mbx.size() == 0 &&
             exp_cpl.size() == 0 && sq_pipe.size() == 0 && cq_pipe.size() == 0 &&
             reads.size() == 0 && create_q.size() == 0 && !pick_valid)) begin
      @(negedge clk);
      n++;
      if (n > 20000) begin
        $display(
            "idle %0d cmd %0d adm %0d mbx %0d cpl %0d sqp %0d cqp %0d reads %0d creates %0d pick %0d",
            idle, exp_cmd.size(), exp_adm.size(), exp_mbx.size(), exp_cpl.size(), sq_pipe.size(),
            cq_pipe.size(), reads.size(), create_q.size(), pick_valid);
        $fatal(1, "tb_hn_fetch: %s did not go idle", where);
      end
    end
  endtask

  task automatic quiesce(input string where);
    traffic_on = 0;
    host_on = 0;
    ftl_stall = 0;
    wait_idle(where);
    repeat (50) @(negedge clk);
    wait_idle(where);
    for (int c = 0; c < 8; c++) begin
      if (refund_exp[c] != refund_got[c])
        fail($sformatf(
             "%s: class %0d got %0d back, expected %0d", where, c, refund_got[c], refund_exp[c]));
    end
    for (int s = 0; s < NumSq; s++) begin
      while (claimed[s].size() != 0 && claimed[s][0].drop) void'(claimed[s].pop_front());
      if (claimed[s].size() != 0)
        fail($sformatf(
             "%s: SQ %0d has %0d entries claimed and not dispatched",
             where,
             sq_qid[s],
             claimed[s].size()
             ));
      if (consumed[s] != dispatched[s])
        fail($sformatf(
             "%s: SQ %0d consumed %0d of %0d", where, sq_qid[s], consumed[s], dispatched[s]));
    end
  endtask

  task automatic controller_reset();
    @(negedge clk);
    ctrl.clear = 1'b1;
    @(negedge clk);
    ctrl.clear = 1'b0;
    // queues exist again before any doorbell
    while (create_q.size() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  task automatic traffic(input int cycles);
    traffic_on = 1;
    host_on = 1;
    repeat (cycles) @(negedge clk);
  endtask

  int adm_before;

  task automatic offer_pick(input int s, input int charge);
    pick.qid = QidW'(sq_qid[s]);
    pick.cls = ClassHigh;
    pick.charge = 4'(charge);
    pick_valid = 1'b1;
    while (pick_valid) @(negedge clk);
  endtask

  task automatic hold_probe(input int cycles, input string what);
    repeat (cycles) begin
      @(negedge clk);
      if (!probe_busy) fail($sformatf("probe idle %s", what));
    end
  endtask

  // A claim of an SQ being deleted keeps the probe busy until its unused
  // reservation has been answered, with the CQ pipe holding the give-back
  // back, and a pick after the deleting mark sends no op at all.
  task automatic delete_race();
    int s;
    int reserves;
    int answers;
    int refused;
    int n;
    hn_sq_rsp_t mark;
    s = 2;
    quiesce("before the delete race");
    sq_deleting[s] = 0;
    probe_qid = QidW'(sq_qid[s]);
    repeat (3) @(negedge clk);
    if (probe_busy) fail("probe busy with no claim open");

    // the SQ is empty, so the claim takes nothing and the reservation goes back
    sq_tail[s] = sq_fp[s];
    cq_room[sq_cqid[s]] = 12;
    hold_cq = 1;
    reserves = n_reserve;
    answers = n_unreserve_ans;
    offer_pick(s, 4);
    repeat (2) @(negedge clk);
    hold_probe(200, "while the reservation waits for the CQ pipe");
    hold_cq = 0;
    while (n_reserve == reserves) begin
      @(negedge clk);
      if (!probe_busy) fail("probe idle while the reservation is taken");
    end
    hold_cq = 1;
    hold_probe(300, "while the give-back waits for the CQ pipe");
    hold_cq = 0;
    n = 0;
    while (n_unreserve_ans == answers) begin
      @(negedge clk);
      if (++n > 200) begin
        fail("give-back never answered");
        break;
      end
    end
    repeat (2) @(negedge clk);
    if (probe_busy) fail("probe busy after the give-back was answered");

    // deleting mark, then picks of the SQ are refused without an op
    mark = '0;
    mark.kind = SqOpMarkDel;
    mark.src = SrcQm;
    mark.qid = QidW'(sq_qid[s]);
    mark.ok = 1'b1;
    mark.cqid = QidW'(sq_cqid[s]);
    mark.deleting = 1'b1;
    create_q.push_back(mark);
    while (create_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    mem[s][sq_fp[s]] = new_entry(s);
    sq_tail[s] = (sq_fp[s] + 1) % sq_size[s];
    refused = n_refused;
    for (int i = 0; i < 10; i++) begin
      offer_pick(s, 2);
      repeat (3) @(negedge clk);
      if (probe_busy) fail("probe busy for a refused pick");
    end
    if (n_refused != refused + 10) fail("pick after the deleting mark not refused");

    // created again, the SQ is fetched as before
    mark.kind = SqOpCreate;
    mark.deleting = 1'b0;
    create_q.push_back(mark);
    while (create_q.size() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
    sq_tail[s] = sq_fp[s];
    quiesce("delete race");
  endtask

  // Entries of an SQ claimed before its deleting mark, whose data returns after
  // it, complete with Command Aborted due to SQ Deletion, although their claim
  // answers did not carry the flag. At the mark two claims of the SQ have their
  // reads queued and a third is resolved but waits for a read ID, behind which a
  // claim of another SQ waits too.
  task automatic delete_window();
    int s;
    int other;
    int n;
    int del_before;
    int marked;
    int disp_before;
    int taken;
    int refused;
    hn_sq_rsp_t mark;
    quiesce("before the delete window");
    s = 1;
    for (int i = 2; i < NumSq; i++) if (sq_size[i] > sq_size[s]) s = i;
    other = (s == 1) ? 2 : 1;
    // the random traffic may have left either SQ marked deleting
    sq_deleting[s] = 0;
    sq_deleting[other] = 0;
    probe_qid = QidW'(sq_qid[s]);
    hold_ar = 1;
    hold_r = 1;
    // entries the stopped traffic left unfetched are dropped
    sq_tail[s] = sq_fp[s];
    sq_tail[other] = sq_fp[other];
    for (int i = 0; i < 12 && i < sq_size[s] - 1; i++) begin
      mem[s][sq_tail[s]] = new_entry(s);
      sq_tail[s] = (sq_tail[s] + 1) % sq_size[s];
    end
    for (int i = 0; i < 4 && i < sq_size[other] - 1; i++) begin
      mem[other][sq_tail[other]] = new_entry(other);
      sq_tail[other] = (sq_tail[other] + 1) % sq_size[other];
    end
    cq_room[sq_cqid[s]] = 12;
    cq_room[sq_cqid[other]] = 12;
    // a pick refused while the previous claim still gives back is offered again
    taken = 0;
    for (int i = 0; i < 20 && taken < 4; i++) begin
      refused = n_refused;
      offer_pick((taken == 3) ? other : s, 4);
      while (pick_taken_q) @(negedge clk);
      if (n_refused == refused) taken++;
      n = 0;
      while (claims.size() != 0 || sq_pipe.size() != 0 || cq_pipe.size() != 0) begin
        @(negedge clk);
        if (++n > 500) begin
          fail("claims of the delete window never answered");
          break;
        end
      end
      repeat (10) @(negedge clk);
    end
    if (taken < 4) fail("picks of the delete window refused");
    if (!probe_busy) fail("no claim of the SQ waits for a read ID at the mark");

    // the mark reaches the engine with every claim answered and no data back
    mark = '0;
    mark.kind = SqOpMarkDel;
    mark.src = SrcQm;
    mark.qid = QidW'(sq_qid[s]);
    mark.ok = 1'b1;
    mark.cqid = QidW'(sq_cqid[s]);
    mark.deleting = 1'b1;
    marked = 0;
    for (int i = 0; i < claimed[s].size(); i++) begin
      claimed[s][i].deleting = 1;
      marked++;
    end
    if (marked < 3) fail($sformatf("only %0d entries claimed before the mark", marked));
    del_before = n_deleting;
    create_q.push_back(mark);
    while (create_q.size() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
    hold_ar = 0;
    repeat (30) @(negedge clk);
    hold_r = 0;
    quiesce("delete window");
    if (n_deleting - del_before != marked)
      fail($sformatf(
           "%0d of %0d entries claimed before the mark ended as deleting",
           n_deleting - del_before,
           marked
           ));

    // created again, its entries are dispatched as before
    mark.kind = SqOpCreate;
    mark.deleting = 1'b0;
    create_q.push_back(mark);
    while (create_q.size() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
    del_before  = n_deleting;
    disp_before = dispatched[s];
    sq_tail[s]  = sq_fp[s];
    for (int i = 0; i < 4 && i < sq_size[s] - 1; i++) begin
      mem[s][sq_tail[s]] = new_entry(s);
      sq_tail[s] = (sq_tail[s] + 1) % sq_size[s];
    end
    cq_room[sq_cqid[s]] = 12;
    offer_pick(s, 4);
    quiesce("after the delete window");
    if (n_deleting != del_before) fail("entries of the created SQ ended as deleting");
    if (dispatched[s] == disp_before) fail("entries of the created SQ not dispatched");
  endtask

  // ---------------------------------------------------------------------------
  // FORMAT CASES
  // ---------------------------------------------------------------------------
  // Each case is one SQ entry, dispatched alone with a fixed table. The model
  // checks the record and the destination, and the case checks that the model
  // gives the outcome it was written for.
  typedef struct {
    string       what;
    bit          admin;
    logic [7:0]  opcode;
    logic [31:0] nsid;
    bit          pract;
    logic [2:0]  prchk;
    bit          ref_equal;  // CDW14 equal to CDW10
    logic [1:0]  mptr_low;
    logic [1:0]  psdt;
    int          want;       // 0 dispatched, 1 Invalid Protection Information, 2 Invalid Field
    bit          want_fmt;   // resolves to a format
  } fmt_case_t;

  function automatic fmt_case_t fc(
      input string what, input bit admin, input logic [7:0] opcode, input logic [31:0] nsid,
      input bit pract, input logic [2:0] prchk, input bit ref_equal, input logic [1:0] mptr_low,
      input logic [1:0] psdt, input int want, input bit want_fmt);
    fmt_case_t c;
    c.what = what;
    c.admin = admin;
    c.opcode = opcode;
    c.nsid = nsid;
    c.pract = pract;
    c.prchk = prchk;
    c.ref_equal = ref_equal;
    c.mptr_low = mptr_low;
    c.psdt = psdt;
    c.want = want;
    c.want_fmt = want_fmt;
    return c;
  endfunction

  function automatic hn_ns_fmt_t nf(input bit valid, input int lbads, input int md_units,
                                    input int pi_type, input bit pi_first, input bit ext);
    hn_ns_fmt_t f;
    f.valid = valid;
    f.ext = ext;
    f.pi_first = pi_first;
    f.pi_type = 2'(pi_type);
    f.md_units = MdUnitW'(md_units);
    f.lbads = 2'(lbads);
    return f;
  endfunction

  task automatic submit(input int s, input logic [SqeBits-1:0] e);
    int n;
    int before_count;
    before_count = dispatched[s];
    mem[s][sq_tail[s]] = e;
    sq_tail[s] = (sq_tail[s] + 1) % sq_size[s];
    n = 0;
    while (dispatched[s] == before_count) begin
      if (!pick_valid && !pick_taken_q) begin
        pick.qid = QidW'(sq_qid[s]);
        pick.cls = (s == 0) ? ClassAdmin : ClassHigh;
        pick.charge = 4'd1;
        pick_valid = 1'b1;
      end
      @(negedge clk);
      if (++n > 5000) $fatal(1, "tb_hn_fetch: format case entry never dispatched");
    end
  endtask

  task automatic format_cases();
    hn_ns_fmt_t [NumNsFormats-1:0] words;
    fmt_case_t cases[$];
    quiesce("before the format cases");
    fmt_churn = 0;
    for (int n = 0; n < NumNsFormats; n++) words[n] = random_fmt();
    words[0]  = nf(1, 0, 1, 1, 1, 1);  // 512+8 type 1 extended
    words[1]  = nf(1, 3, 1, 1, 0, 0);  // 4096+8 type 1 separate
    words[2]  = nf(1, 0, 1, 0, 0, 0);  // 512+8 type 0 separate
    words[3]  = nf(1, 0, 2, 2, 1, 1);  // 512+16 type 2 extended
    words[4]  = nf(0, 1, 1, 1, 0, 0);  // not valid
    words[5]  = nf(1, 2, 0, 0, 0, 0);  // 2048+0
    words[6]  = nf(1, 1, 4, 3, 0, 0);  // 1024+32 type 3 separate
    words[30] = nf(1, 0, 1, 1, 1, 1);
    words[31] = nf(1, 1, 8, 3, 0, 0);  // NSID 32
    set_table(words);

    cases.push_back(fc("read, every PRCHK bit", 0, NvmRead, 1, 1, 3'b111, 1, 0, 0, 0, 1));
    cases.push_back(fc("write, reference tag off", 0, NvmWrite, 1, 0, 3'b001, 0, 0, 0, 1, 1));
    cases.push_back(fc("compare, reference tag on", 0, NvmCompare, 1, 0, 3'b001, 1, 0, 0, 0, 1));
    cases.push_back(
        fc("write zeroes, reference tag off", 0, NvmWriteZeroes, 1, 0, 3'b001, 0, 0, 0, 1, 0));
    cases.push_back(fc("verify, reference tag off", 0, NvmVerify, 2, 0, 3'b101, 0, 0, 0, 1, 0));
    cases.push_back(fc("verify, reference tag on", 0, NvmVerify, 2, 0, 3'b001, 1, 0, 0, 0, 0));
    cases.push_back(fc("write zeroes on type 0", 0, NvmWriteZeroes, 3, 0, 3'b001, 0, 0, 0, 0, 0));
    cases.push_back(fc("dataset management", 0, NvmDatasetMgmt, 1, 0, 3'b001, 0, 2, 0, 0, 0));
    cases.push_back(fc("flush", 0, NvmFlush, 1, 1, 3'b111, 0, 2, 0, 0, 0));
    cases.push_back(fc("compare on type 2", 0, NvmCompare, 4, 0, 3'b001, 0, 0, 0, 0, 1));
    cases.push_back(fc("read on type 3", 0, NvmRead, 7, 0, 3'b001, 0, 0, 0, 0, 1));
    cases.push_back(fc("read on type 0, PRACT and PRCHK", 0, NvmRead, 3, 1, 3'b111, 0, 0, 0, 0, 1));
    cases.push_back(fc("write on type 0, PRACT, MPTR 2", 0, NvmWrite, 3, 1, 3'b010, 0, 2, 0, 2, 1));
    cases.push_back(fc("read, PRACT with 8 bytes, MPTR 1", 0, NvmRead, 2, 1, 3'b111, 1, 1, 0, 0, 1
                    ));
    cases.push_back(fc("read, MPTR 3", 0, NvmRead, 2, 0, 3'b110, 1, 3, 0, 2, 1));
    cases.push_back(fc("write, MPTR 2", 0, NvmWrite, 2, 0, 3'b000, 0, 2, 0, 2, 1));
    cases.push_back(fc("read, metadata SGL", 0, NvmRead, 2, 0, 3'b000, 0, 0, PsdtSglSeg, 2, 1));
    cases.push_back(fc("read, SGL data", 0, NvmRead, 2, 0, 3'b000, 0, 0, PsdtSglBuf, 0, 1));
    cases.push_back(fc("read extended, MPTR 2", 0, NvmRead, 1, 0, 3'b000, 0, 2, 0, 0, 1));
    cases.push_back(
        fc("write, PRACT with 32 bytes, MPTR 1", 0, NvmWrite, 7, 1, 3'b000, 0, 1, 0, 2, 1));
    cases.push_back(fc("read, entry not valid", 0, NvmRead, 5, 0, 3'b001, 0, 2, 0, 0, 0));
    cases.push_back(fc("read, no metadata", 0, NvmRead, 6, 1, 3'b111, 0, 2, 0, 0, 1));
    cases.push_back(fc("read, NSID 0", 0, NvmRead, 0, 0, 3'b001, 0, 2, 0, 0, 0));
    cases.push_back(fc("read, NSID 33", 0, NvmRead, 33, 0, 3'b001, 0, 2, 0, 0, 0));
    cases.push_back(fc("read, NSID 65", 0, NvmRead, 65, 0, 3'b001, 0, 2, 0, 0, 0));
    cases.push_back(fc("read, broadcast NSID", 0, NvmRead, 32'hFFFF_FFFF, 0, 3'b001, 0, 2, 0, 0, 0
                    ));
    cases.push_back(fc("read, NSID 32", 0, NvmRead, 32, 0, 3'b111, 0, 0, 0, 0, 1));
    cases.push_back(fc("read, NSID 31", 0, NvmRead, 31, 0, 3'b001, 1, 0, 0, 0, 1));
    cases.push_back(
        fc("PSDT 11b ahead of the reference tag", 0, NvmWrite, 1, 0, 3'b001, 0, 0, 2'b11, 2, 1));
    cases.push_back(fc("reference tag ahead of MPTR", 0, NvmWrite, 2, 0, 3'b001, 0, 2, 0, 1, 1));
    cases.push_back(fc("admin Identify", 1, AdmIdentify, 1, 1, 3'b111, 0, 2, 0, 0, 0));
    cases.push_back(fc("admin Get Log Page", 1, AdmGetLogPage, 1, 0, 3'b001, 0, 2, 0, 0, 0));
    cases.push_back(fc("admin Create I/O SQ", 1, AdmCreateIoSq, 2, 0, 3'b001, 0, 2, 0, 0, 0));
    cases.push_back(fc("admin Create I/O CQ", 1, AdmCreateIoCq, 1, 0, 3'b001, 0, 0, 0, 0, 0));

    foreach (cases[k]) begin
      logic [SqeBits-1:0] e;
      logic [15:0] cid;
      int s;
      int want;
      fmt_case_t c;
      c   = cases[k];
      s   = c.admin ? 0 : 1;
      cid = 16'hD000 + 16'(k);
      for (int i = 0; i < SqeBits / 32; i++) e[i*32+:32] = $urandom;
      e[7:0] = c.opcode;
      e[9:8] = 2'b00;
      e[15:14] = c.psdt;
      e[31:16] = cid;
      e[63:32] = c.nsid;
      e[129:128] = c.mptr_low;
      e[413] = c.pract;
      e[412:410] = c.prchk;
      e[479:448] = c.ref_equal ? e[351:320] : ~e[351:320];
      sq_deleting[s] = 0;
      cq_room[sq_cqid[s]] = 12;
      submit(s, e);
      // The boot build has no format and refuses only PSDT other than 00b.
      want = PiEn ? c.want : ((c.psdt != 2'b00) ? 2 : 0);
      if (!seen_status.exists(cid)) begin
        fail($sformatf("format case %s not seen", c.what));
      end else begin
        int got;
        got = (seen_status[cid] == '0) ?
            0 : ((seen_status[cid] == hn_status(SctCmdSpecific, 8'h81)) ?
                 1 : ((seen_status[cid] == hn_status(SctGeneric, ScInvalidField)) ? 2 : 3));
        if (got != want)
          fail($sformatf(
               "format case %s: model gives outcome %0d, the case intends %0d", c.what, got, want));
        if ((want == 0) && (seen_pi[cid].fmt.valid != (PiEn && c.want_fmt)))
          fail($sformatf("format case %s: model resolves %0d", c.what, seen_pi[cid].fmt.valid));
        if ((seen_pi[cid].fmt.pi_type == 2'd0) && (seen_pi[cid].pract || (seen_pi[cid].prchk != 0)))
          fail($sformatf("format case %s: PRACT or PRCHK kept on PI type 0", c.what));
      end
    end
    quiesce("format cases");
    fmt_churn = 1;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    first_ar_latency = -1;
    serial_next = 0;
    sq_stale = 0;
    cq_stale = 0;
    ctrl = '0;
    ctrl.iosqes = 4'd6;
    sq_qid[0] = 0;
    sq_qid[1] = 1;
    sq_qid[2] = 2;
    sq_qid[3] = 5;
    sq_qid[4] = 9;
    sq_qid[5] = NumIoQueues;
    for (int t = 0; t < NumTags; t++) tag_gen[t] = 4'($urandom);
    fmt_first = 0;
    fmt_churn = 0;
    begin
      hn_ns_fmt_t [NumNsFormats-1:0] words;
      for (int n = 0; n < NumNsFormats; n++) words[n] = random_fmt();
      set_table(words);
    end
    pick_valid = 1'b0;
    pick = '0;
    sq_rsp_valid = 1'b0;
    sq_rsp = '0;
    cq_rsp_valid = 1'b0;
    cq_rsp = '0;
    r_valid = 1'b0;
    r = '0;
    traffic_on = 0;
    host_on = 0;
    inject_err = 0;
    ftl_stall = 0;
    fast = 1;
    hold_cq = 0;
    hold_ar = 0;
    hold_r = 0;
    n_reserve = 0;
    n_unreserve_ans = 0;
    probe_qid = '0;
    for (int i = 0; i < NumSq; i++) marked_at[i] = -1;
    rst_n = 1'b0;
    clear_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    ctrl.fetch_en = 1'b1;
    wait_idle("reset");

    // idle latency, one entry in SQ 1
    mem[1][0] = new_entry(1);
    sq_tail[1] = 1;
    cq_room[sq_cqid[1]] = 8;
    pick.qid = QidW'(sq_qid[1]);
    pick.cls = ClassHigh;
    pick.charge = 4'd4;
    pick_valid = 1'b1;
    quiesce("first fetch");
    $display("tb_hn_fetch: idle pick offered to AR valid in %0d cycles with %0d-cycle pipes",
             first_ar_latency, PipeLatency);
    fast = 0;

    format_cases();

    traffic(30000);
    quiesce("random traffic");

    delete_race();
    traffic(5000);
    quiesce("after the delete race");

    delete_window();
    traffic(5000);
    quiesce("after the delete window");

    // a stalled FTL must not hold back admin commands
    ftl_stall = 1;
    traffic(3000);
    adm_before = n_disp_adm;
    traffic(6000);
    if (n_disp_adm == adm_before) fail("admin commands stopped behind a stalled FTL");
    quiesce("FTL stall");

    // fetch_en dropped in mid-traffic: the AR quiet flag rises once every read
    // already claimed has returned, and no AR follows it while fetch_en is low
    if (ar_quiet) fail("AR quiet flag set while fetch_en is high");
    traffic(3000);

    // The pick model follows pick_ready, so fetch_en drops with no pick held.
    // Reads and claims already made are still in flight, and picks are offered
    // again while fetch_en is low.
    traffic_on = 0;
    while (pick_valid || pick_taken_q) @(negedge clk);
    ctrl.fetch_en = 1'b0;
    traffic_on = 1;
    begin
      int n;
      n = 0;
      while (!ar_quiet) begin
        @(negedge clk);
        n++;
        if (n > 5000) begin
          fail("AR quiet flag not set after fetch_en dropped");
          break;
        end
      end
      n_quiet_wait = n;
    end
    repeat (1000) begin
      @(negedge clk);
      if (pick_ready) fail("pick taken while fetch_en is low");
      if (!ar_quiet) fail("AR quiet flag dropped while fetch_en is low");
      if (ar_valid) fail("AR offered after the AR quiet flag");
      if (reads.size() != 0) fail("read open after the AR quiet flag");
    end
    // fetch_en returns only after a controller reset
    traffic_on = 0;
    host_on = 0;
    controller_reset();
    if (!ar_quiet) fail("AR quiet flag dropped by the controller reset");
    ctrl.fetch_en = 1'b1;
    repeat (2) @(negedge clk);
    if (ar_quiet) fail("AR quiet flag kept after fetch_en returned");
    traffic(3000);
    quiesce("fetch_en dropped in mid-traffic");

    // 128-byte entries, for queues created while CC.IOSQES is 7
    ctrl.iosqes = SqesMax;
    controller_reset();
    traffic(20000);
    quiesce("128-byte entries");
    ctrl.iosqes = 4'd6;
    controller_reset();

    // controller reset in mid-traffic: answers and read data from before it
    // still arrive and must be dropped
    traffic(5000);
    traffic_on = 0;
    host_on = 0;
    controller_reset();
    traffic(3000);
    quiesce("controller reset");

    // read errors are fatal and drop their entries
    inject_err = 1;
    traffic(3000);
    traffic_on = 0;
    host_on = 0;
    repeat (500) @(negedge clk);
    inject_err = 0;
    if (n_fatal == 0) fail("no fatal report for read errors");
    wait_idle("read errors");
    controller_reset();
    traffic(3000);
    quiesce("after read errors");

    // rst_ni in mid-traffic
    traffic(4000);
    rst_n = 1'b0;
    traffic_on = 0;
    host_on = 0;
    pick_valid = 1'b0;
    reads.delete();
    sq_pipe.delete();
    sq_pipe_time.delete();
    cq_pipe.delete();
    cq_pipe_time.delete();
    for (int i = 0; i < 256; i++) id_used[i] = 0;
    clear_model();
    sq_stale = 0;
    cq_stale = 0;
    repeat (3) @(negedge clk);
    // an admin pick offered in the first cycle after rst_ni rises
    mem[0][0] = new_entry(0);
    sq_tail[0] = 1;
    pick.qid = '0;
    pick.cls = ClassAdmin;
    pick.charge = 4'd2;
    pick_valid = 1'b1;
    rst_n = 1'b1;
    while (create_q.size() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
    quiesce("first pick after rst_ni");
    if (dispatched[0] != 1) fail("admin entry after rst_ni not dispatched");
    traffic(10000);
    quiesce("after rst_ni");

    $display(
        "tb_hn_fetch: %0d entries dispatched (%0d admin, %0d completed at release, %0d deleting)",
        n_disp, n_disp_adm, n_cpl, n_deleting);
    $display("tb_hn_fetch: AR quiet %0d cycles after fetch_en dropped in traffic", n_quiet_wait);
    $display(
        "tb_hn_fetch: %0d unclaims, %0d unreserves, %0d refused picks, %0d wide reads, %0d fatal",
        n_unclaim, n_unreserve, n_refused, n_wide, n_fatal);
    $display("tb_hn_fetch: %0d with a format (%0d with metadata), %0d on an older table",
             n_resolved, n_resolved_md, n_fmt_old);
    $display(
        "tb_hn_fetch: %0d Invalid Protection Information, %0d MPTR refusals, %0d PI type 0 clears",
        n_bad_prot_info, n_bad_md_ptr, n_cleared);
    if (n_disp < 2000 || n_unclaim == 0 || n_unreserve == 0 || n_refused == 0 || n_wide == 0 ||
        n_cpl == 0 || n_deleting == 0 || n_unresolved_rwc == 0)
      fail("stimulus missed a case");
    if (PiEn && ((n_resolved_md < 100) || (n_bad_prot_info < 20) || (n_bad_md_ptr < 20) ||
                 (n_cleared < 10) || (n_fmt_old == 0)))
      fail("stimulus missed a format case");
    if (!PiEn && (n_resolved != 0)) fail("format resolved in the boot build");
    if (errors != 0) $fatal(1, "tb_hn_fetch: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
