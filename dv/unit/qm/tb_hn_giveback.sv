// Directed testbench of Delete SQ, Delete CQ and Create CQ against a slow reservation give-back.
module tb_hn_giveback;
  import hn_pkg::*;

  localparam int unsigned Watchdog = 200000;
  localparam int unsigned HoldCycles = 5000;  // give-back held back by the CQ pipe
  localparam int unsigned CqSize = 8;
  localparam int unsigned SqSize = 16;
  localparam int unsigned Sq = 1;
  localparam int unsigned Cq = 1;
  localparam logic [63:0] QueueBase = 64'h0000_0010_0000_0000;

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  hn_ctrl_t ctrl;
  hn_fw_cfg_t fw_cfg;

  always #1 clk_i = !clk_i;

  // queue pipes and their clients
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
  logic page_ar_valid;
  hn_ax_t page_ar;
  logic page_r_ready;
  logic qctx_evt_valid;
  hn_event_t qctx_evt;
  logic qctx_fatal;
  logic qctx_idle;

  hn_qctx u_qctx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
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
      .ar_valid_o    (page_ar_valid),
      .ar_ready_i    (1'b1),
      .ar_o          (page_ar),
      .r_valid_i     (1'b0),
      .r_ready_o     (page_r_ready),
      .r_i           ('0),
      .evt_valid_o   (qctx_evt_valid),
      .evt_ready_i   (1'b1),
      .evt_o         (qctx_evt),
      .fatal_o       (qctx_fatal),
      .idle_o        (qctx_idle)
  );

  // claim side of the fetch engine, its ops passing gates the test can close
  logic pick_valid;
  logic pick_ready;
  hn_pick_t pick;
  logic refund_valid;
  hn_refund_t refund;
  logic claim_sq_valid;
  hn_sq_op_t claim_sq;
  logic claim_cq_valid;
  hn_cq_op_t claim_cq;
  logic hold_sq;
  logic hold_cq;
  logic alloc_valid;
  hn_fetch_pkg::hn_fetch_alloc_t alloc;
  logic consume_ready;
  logic consume_done;
  logic [QidW-1:0] probe_qid;
  logic probe_busy;
  logic claim_idle;

  hn_fetch_claim u_claim (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctrl_i           (ctrl),
      .pick_valid_i     (pick_valid),
      .pick_ready_o     (pick_ready),
      .pick_i           (pick),
      .refund_valid_o   (refund_valid),
      .refund_o         (refund),
      .sq_op_valid_o    (claim_sq_valid),
      .sq_op_ready_i    (sq_op_ready[SqClFetch] && !hold_sq),
      .sq_op_o          (claim_sq),
      .sq_rsp_valid_i   (sq_rsp_valid),
      .sq_rsp_i         (sq_rsp),
      .cq_op_valid_o    (claim_cq_valid),
      .cq_op_ready_i    (cq_op_ready[CqClFetch] && !hold_cq),
      .cq_op_o          (claim_cq),
      .cq_rsp_valid_i   (cq_rsp_valid),
      .cq_rsp_i         (cq_rsp),
      .io_tags_free_i   ((TagW + 1)'(NumIoTags)),
      .adm_tags_free_i  ((TagW + 1)'(NumAdminTags)),
      .io_rob_used_i    ('0),
      .adm_rob_used_i   ('0),
      .adm_queue_level_i(3'd0),
      .mbx_queue_level_i(3'd0),
      .io_ids_free_i    ((hn_fetch_pkg::IdW + 1)'(hn_fetch_pkg::IoIds)),
      .adm_ids_free_i   ((hn_fetch_pkg::IdW + 1)'(hn_fetch_pkg::AdmIds)),
      .alloc_valid_o    (alloc_valid),
      .alloc_ready_i    (1'b1),
      .alloc_o          (alloc),
      .probe_qid_i      (probe_qid),
      .probe_busy_o     (probe_busy),
      .consume_valid_i  (1'b0),
      .consume_ready_o  (consume_ready),
      .consume_qid_i    ('0),
      .consume_done_o   (consume_done),
      .release_i        (1'b0),
      .release_admin_i  (1'b0),
      .idle_o           (claim_idle)
  );

  // queue management
  logic adm_valid;
  logic adm_ready;
  hn_adm_cmd_t adm;
  hn_part_t [NumFunctions-1:0] part;  // entries after rst_ni

  always_comb for (int f = 0; f < NumFunctions; f++) part[f] = part_reset(f);
  logic qm_ar_valid;
  hn_ax_t qm_ar;
  logic qm_r_ready;
  logic abort_valid;
  hn_abort_req_t abort_req;
  logic ctl_valid;
  hn_be_ctl_t ctl;
  logic ack_valid;
  hn_be_rsp_t ack;
  logic cpl_valid;
  hn_complete_t cpl;
  logic qm_idle;

  hn_qm u_qm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctrl_i           (ctrl),
      .fw_cfg_i         (fw_cfg),
      .cmbmsc_i         (64'h0),
      .part_i           (part),
      .adm_valid_i      (adm_valid),
      .adm_ready_o      (adm_ready),
      .adm_i            (adm),
      .sq_op_valid_o    (sq_op_valid[SqClQm]),
      .sq_op_ready_i    (sq_op_ready[SqClQm]),
      .sq_op_o          (sq_op[SqClQm]),
      .sq_rsp_valid_i   (sq_rsp_valid),
      .sq_rsp_i         (sq_rsp),
      .cq_op_valid_o    (cq_op_valid[CqClQm]),
      .cq_op_ready_i    (cq_op_ready[CqClQm]),
      .cq_op_o          (cq_op[CqClQm]),
      .cq_rsp_valid_i   (cq_rsp_valid),
      .cq_rsp_i         (cq_rsp),
      .ar_valid_o       (qm_ar_valid),
      .ar_ready_i       (1'b1),
      .ar_o             (qm_ar),
      .r_valid_i        (1'b0),
      .r_ready_o        (qm_r_ready),
      .r_i              ('0),
      .abort_valid_o    (abort_valid),
      .abort_ready_i    (1'b1),
      .abort_o          (abort_req),
      .abort_rsp_valid_i(1'b0),
      .abort_rsp_i      ('0),
      .ctl_valid_o      (ctl_valid),
      .ctl_ready_i      (1'b1),
      .ctl_o            (ctl),
      .ack_valid_i      (ack_valid),
      .ack_i            (ack),
      .claim_qid_o      (probe_qid),
      .claim_busy_i     (probe_busy),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (1'b1),
      .cpl_o            (cpl),
      .idle_o           (qm_idle)
  );

  assign sq_op_valid[SqClFetch] = claim_sq_valid && !hold_sq;
  assign sq_op[SqClFetch] = claim_sq;
  assign cq_op_valid[CqClFetch] = claim_cq_valid && !hold_cq;
  assign cq_op[CqClFetch] = claim_cq;

  // the test drives the completion client of the CQ pipe, the others stay quiet
  logic cpl_op_valid;
  hn_cq_op_t cpl_op;

  assign cq_op_valid[CqClCpl] = cpl_op_valid;
  assign cq_op[CqClCpl] = cpl_op;
  assign cq_op_valid[CqClRst] = 1'b0;
  assign cq_op[CqClRst] = '0;
  assign sq_op_valid[SqClCpl] = 1'b0;
  assign sq_op[SqClCpl] = '0;
  assign sq_op_valid[SqClRst] = 1'b0;
  assign sq_op[SqClRst] = '0;

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [7:0] opc;
    logic [TagW-1:0] tag;
  } sent_t;

  int errors;
  longint cycle;
  sent_t sent[$];
  hn_complete_t done[$];
  longint done_at[$];
  longint unreserve_at;
  longint mark_at;
  longint claim_at;
  int unreserved;
  int refusals;
  logic [TagW-1:0] next_tag;
  hn_cq_rsp_t cpl_rsp[$];

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "tb_hn_giveback: watchdog expired");
    ack_valid <= 1'b0;
    if (rst_ni) begin
      if (cpl_valid) begin
        done.push_back(cpl);
        done_at.push_back(cycle);
      end
      if (ctl_valid && ctl.kind == CtlFlushSq) begin
        hn_be_rsp_t a;
        a = '0;
        a.kind = RspAck;
        a.ack_kind = CtlFlushSq;
        a.ack_sqid = ctl.sqid;
        ack <= a;
        ack_valid <= 1'b1;
      end
      if (sq_op_valid[SqClFetch] && sq_op_ready[SqClFetch] && claim_sq.kind == SqOpClaim)
        claim_at = cycle;
      if (cq_op_valid[CqClFetch] && cq_op_ready[CqClFetch] && claim_cq.kind == CqOpUnreserve) begin
        unreserve_at = cycle;
        unreserved += int'(claim_cq.value);
      end
      if (sq_rsp_valid && sq_rsp.kind == SqOpMarkDel) mark_at = cycle;
      if (cq_rsp_valid && cq_rsp.src == SrcCpl) cpl_rsp.push_back(cq_rsp);
      if (cq_rsp_valid && cq_rsp.src == SrcFetch && cq_rsp.kind == CqOpReserve && !cq_rsp.ok)
        refusals++;
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic send(input logic [7:0] opc, input logic [63:0] prp1, input logic [31:0] cdw10,
                      input logic [31:0] cdw11);
    @(negedge clk_i);
    adm = '0;
    adm.sqe[7:0] = opc;
    adm.sqe[32*6+:64] = prp1;
    adm.sqe[32*10+:32] = cdw10;
    adm.sqe[32*11+:32] = cdw11;
    adm.tag = next_tag;
    adm.gen = '0;
    adm_valid = 1'b1;
    sent.push_back('{opc: opc, tag: next_tag});
    next_tag = next_tag + 1'b1;
    do @(posedge clk_i); while (!adm_ready);
    @(negedge clk_i);
    adm_valid = 1'b0;
  endtask

  // Waits for the completion of the oldest command sent and checks its status
  task automatic expect_done(input string what, output longint at);
    sent_t  s;
    longint n;
    n = 0;
    while (done.size() == 0) begin
      @(negedge clk_i);
      if (++n > 50000) begin
        fail($sformatf("%s never completed", what));
        at = -1;
        return;
      end
    end
    s  = sent.pop_front();
    at = done_at.pop_front();
    if (done[0].tag != s.tag) fail($sformatf("%s completed out of order", what));
    if (done[0].status != hn_status(SctGeneric, ScSuccess))
      fail($sformatf("%s completed with status %h", what, done[0].status));
    void'(done.pop_front());
  endtask

  task automatic cq_client_op(input hn_cq_op_e kind, input int value, output hn_cq_rsp_t rsp);
    int n;
    @(negedge clk_i);
    cpl_op = '0;
    cpl_op.kind = kind;
    cpl_op.src = SrcCpl;
    cpl_op.qid = QidW'(Cq);
    cpl_op.value = QCntW'(value);
    cpl_op_valid = 1'b1;
    do @(posedge clk_i); while (!cq_op_ready[CqClCpl]);
    @(negedge clk_i);
    cpl_op_valid = 1'b0;
    n = 0;
    while (cpl_rsp.size() == 0 && n < 100) begin
      @(negedge clk_i);
      n++;
    end
    if (cpl_rsp.size() == 0) begin
      fail("CQ pipe did not answer");
      rsp = '0;
    end else begin
      rsp = cpl_rsp.pop_front();
    end
  endtask

  longint t_delete_sq;
  longint t_delete_cq;
  longint t_create_cq;
  longint t_unused;
  hn_cq_rsp_t r;
  bit early;

  initial begin
    errors = 0;
    cycle = 0;
    next_tag = '0;
    unreserve_at = -1;
    mark_at = -1;
    claim_at = -1;
    unreserved = 0;
    refusals = 0;
    early = 1'b0;
    ctrl = '0;
    ctrl.ready = 1'b1;
    ctrl.fetch_en = 1'b1;
    ctrl.post_en = 1'b1;
    ctrl.iosqes = 4'd6;
    ctrl.iocqes = 4'd4;
    fw_cfg = '0;
    db_valid = 1'b0;
    db = '0;
    pick_valid = 1'b0;
    pick = '0;
    hold_sq = 1'b0;
    hold_cq = 1'b0;
    adm_valid = 1'b0;
    adm = '0;
    cpl_op_valid = 1'b0;
    cpl_op = '0;
    ack = '0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (4) @(negedge clk_i);

    // CQ 1 of 8 entries and SQ 1 on it, with four entries waiting
    send(AdmCreateIoCq, QueueBase, {16'(CqSize - 1), 16'(Cq)}, {16'd0, 14'd0, 1'b0, 1'b1});
    expect_done("Create I/O CQ", t_unused);
    send(AdmCreateIoSq, QueueBase + 64'h10_0000, {16'(SqSize - 1), 16'(Sq)}, {
         16'(Cq), 13'd0, 2'd0, 1'b1});
    expect_done("Create I/O SQ", t_unused);
    @(negedge clk_i);
    db = '{qid: QidW'(Sq), is_cq: 1'b0, value: 16'd4};
    db_valid = 1'b1;
    do @(posedge clk_i); while (!db_ready);
    @(negedge clk_i);
    db_valid = 1'b0;
    repeat (8) @(negedge clk_i);

    // A pick of the SQ is taken, and both its ops wait at the pipe inputs
    hold_sq = 1'b1;
    hold_cq = 1'b1;
    pick = '{qid: QidW'(Sq), cls: ClassUrgent, charge: 4'd4};
    pick_valid = 1'b1;
    do @(posedge clk_i); while (!pick_ready);
    @(negedge clk_i);
    pick_valid = 1'b0;

    // Delete SQ, Delete CQ and Create CQ back to back
    fork
      begin
        send(AdmDeleteIoSq, 64'h0, 32'(Sq), 32'h0);
        send(AdmDeleteIoCq, 64'h0, 32'(Cq), 32'h0);
        send(AdmCreateIoCq, QueueBase + 64'h20_0000, {16'(CqSize - 1), 16'(Cq)}, {
             16'd0, 14'd0, 1'b0, 1'b1});
      end
      begin
        // The claim reaches the SQ pipe behind the deleting mark and gets
        // nothing, the reservation is granted, and its give-back is then held
        // back by the CQ pipe for as long as the test likes.
        while (mark_at < 0) @(negedge clk_i);
        hold_sq = 1'b0;
        hold_cq = 1'b0;
        while (!(claim_cq_valid && claim_cq.kind == CqOpUnreserve)) @(negedge clk_i);
        hold_cq = 1'b1;
        for (int i = 0; i < int'(HoldCycles); i++) begin
          @(negedge clk_i);
          if (done.size() != 0 && !early) begin
            fail("Delete SQ completed with a give-back still held");
            early = 1'b1;
          end
        end
        hold_cq = 1'b0;
      end
    join
    expect_done("Delete I/O SQ", t_delete_sq);
    expect_done("Delete I/O CQ", t_delete_cq);
    expect_done("Create I/O CQ again", t_create_cq);
    if (claim_at < mark_at) fail("claim reached the SQ pipe ahead of the deleting mark");
    if (unreserve_at < 0 || unreserved != 4) fail("reservation not given back in full");
    if (unreserve_at >= t_delete_sq)
      fail("Delete SQ completed before the give-back reached the CQ pipe");

    // The new CQ takes exactly 7 reservations, one slot at a time, and posts
    // all of them in slots 0 to 6 with phase 1
    for (int i = 0; i < int'(CqSize) - 1; i++) begin
      cq_client_op(CqOpReserve, 1, r);
      if (!r.ok || r.count != QCntW'(1)) fail($sformatf("reservation %0d refused", i));
    end
    cq_client_op(CqOpReserve, 1, r);
    if (r.ok || r.count != '0) fail("reservation beyond the last slot granted");
    for (int i = 0; i < int'(CqSize) - 1; i++) begin
      cq_client_op(CqOpPost, 0, r);
      if (!r.ok || r.index != QIdxW'(i) || !r.phase)
        fail($sformatf("post %0d: ok %0d slot %0d phase %0d", i, r.ok, r.index, r.phase));
    end
    cq_client_op(CqOpReserve, 1, r);
    if (r.ok) fail("reservation granted in a full CQ");

    $display("tb_hn_giveback: mark %0d, give-back %0d, Delete SQ done %0d, Create CQ done %0d",
             mark_at, unreserve_at, t_delete_sq, t_create_cq);
    if (errors != 0) $fatal(1, "tb_hn_giveback: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
