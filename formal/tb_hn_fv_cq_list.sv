// Random legal ops on the PRP-list CQ harness, with a host that answers list reads in any order.
module tb_hn_fv_cq_list;
  import hn_pkg::*;
  import hn_qctx_pkg::*;
  import hn_fv_pkg::*;
  import hn_fv_cq_list_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned Inputs = CqInputs;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic [3:0] iocqes = 4'd4;
  logic [3:0] mps = 4'd0;
  logic [HostAddrW-1:0] key = '0;
  logic [Inputs-1:0] op_valid = '0;
  logic [Inputs-1:0] op_ready;
  hn_cq_op_t [Inputs-1:0] op = '0;
  logic [Inputs-1:0] hold = '0;
  logic answer_valid = 1'b0;
  logic [ReadIdxW-1:0] answer = '0;
  logic answer_err = 1'b0;
  logic rsp_valid;
  hn_cq_rsp_t rsp;
  logic walk_valid;
  hn_walk_req_t walk;
  logic idle;

  always #5 clk = !clk;

  hn_fv_cq_list u_fv (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .iocqes_i      (iocqes),
      .mps_i         (mps),
      .key_i         (key),
      .op_valid_i    (op_valid),
      .op_ready_o    (op_ready),
      .op_i          (op),
      .hold_i        (hold),
      .answer_valid_i(answer_valid),
      .answer_i      (answer),
      .answer_err_i  (answer_err),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .walk_valid_o  (walk_valid),
      .walk_o        (walk),
      .idle_o        (idle)
  );

  logic [NumQueues-1:0] read_owed;
  logic [NumQueues-1:0] qvalid;
  logic [NumQueues-1:0] rule;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      qvalid[q] = u_fv.u_cq.valid_q[q];
      rule[q] = u_fv.rule[q];
      read_owed[q] = !u_fv.model_q[q].valid || !u_fv.mwalk_q[q].list || u_fv.mwalk_q[q].failed ||
          u_fv.mwalk_q[q].busy ||
          page_known(u_fv.mwalk_q[q], page_of(u_fv.model_q[q].tail, u_fv.mwalk_q[q].wide, mps),
                     last_of(u_fv.model_q[q].size, u_fv.mwalk_q[q].wide, mps));
    end
  end

  hn_fv_cq_list_sim u_sva (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .take_i      (u_fv.take),
      .expect_i    (u_fv.expect_d),
      .rsp_valid_i (rsp_valid),
      .rsp_i       (rsp),
      .walk_valid_i(walk_valid),
      .walk_i      (walk),
      .epoch_i     (u_fv.epoch_q),
      .read_room_i (u_fv.read_room),
      .pending_i   (u_fv.pending),
      .qvalid_i    (qvalid),
      .rule_i      (rule),
      .read_owed_i (read_owed),
      .chain_i     (u_fv.u_cq.c_valid_q && (u_fv.u_cq.c_op_q.kind == CqOpPage) &&
                    u_fv.u_cq.c_page_live && u_fv.u_cq.c_view_q.chain)
  );

  // STIMULUS
  logic [NumQueues-1:0] busy;  // a queue with an op on offer that needs its state
  logic [QidW-1:0] busy_qid[Inputs];
  logic quiesce;
  int unsigned hold_cycles;  // ops go on until the host holds a read
  logic mps_due;
  logic slow_host;  // the host holds its reads for a while
  int unsigned list_posts;
  int unsigned page_moves;
  int unsigned list_wraps;
  int unsigned page_waits;
  int unsigned fills;
  int unsigned stale;
  int unsigned list_creates;
  int unsigned resets;
  int unsigned mps_changes;

  function automatic logic [QCntW-1:0] occupied(input int q);
    logic [QCntW-1:0] size = u_fv.model_q[q].size;
    logic [QIdxW-1:0] head = u_fv.model_q[q].head;
    logic [QIdxW-1:0] tail = u_fv.model_q[q].tail;
    return (tail >= head) ? QCntW'(tail - head) : QCntW'(tail) + size - QCntW'(head);
  endfunction

  // Small queues wrap often, large ones cross pages of 4 KiB at 256 or 128 entries
  function automatic logic [QSizeW-1:0] pick_qsize();
    int unsigned roll = $urandom_range(0, 9);
    if (roll < 3) return QSizeW'($urandom_range(1, 3));
    if (roll < 5) return QSizeW'($urandom_range(4, 40));
    if (roll < 9) return QSizeW'($urandom_range(257, 700));
    return QSizeW'($urandom_range(701, 65535));
  endfunction

  task automatic make_op(input int client, output logic made, output hn_cq_op_t new_op,
                         output logic sensitive);
    int q;
    int roll;
    made = 1'b0;
    sensitive = 1'b1;
    new_op = '0;
    q = $urandom_range(0, NumQueues - 1);
    new_op.qid = QidW'(q);
    new_op.tag = TagW'($urandom);
    if (busy[q] && (client != InDoorbell)) return;
    unique case (client)
      CqClFetch: begin
        if ((q == 0) || !u_fv.model_q[q].valid) return;
        new_op.src = SrcFetch;
        if ((u_fv.model_q[q].reserved != '0) && ($urandom_range(0, 5) == 0)) begin
          new_op.kind = CqOpUnreserve;
          new_op.value = QCntW'($urandom_range(0, int'(u_fv.model_q[q].reserved)));
        end else begin
          new_op.kind = CqOpReserve;
          new_op.value = QCntW'($urandom_range(1, MaxBatch));
        end
      end
      CqClCpl: begin
        if (!u_fv.model_q[q].valid || ((q != 0) && (u_fv.model_q[q].reserved == '0))) return;
        new_op.src = SrcCpl;
        new_op.kind = CqOpPost;
      end
      CqClQm: begin
        new_op.src = SrcQm;
        roll = $urandom_range(0, 99);
        if (!u_fv.model_q[q].valid) begin
          if (q == 0) return;
          new_op.kind = CqOpCreate;
          new_op.create.qsize = pick_qsize();
          new_op.create.pc = ($urandom_range(0, 3) == 0);
          new_op.create.base = {$urandom, $urandom};
          if (!new_op.create.pc) begin
            if (u_fv.old_reads != '0) return;
            new_op.create.base &= ~page_mask(mps);
          end
        end else if ((roll < 10) && (u_fv.model_q[q].bound == '0) &&
                     (u_fv.model_q[q].reserved == '0)) begin
          new_op.kind = CqOpDelete;
        end else if ((roll < 30) && (32'(u_fv.model_q[q].bound) < NumQueues - 1)) begin
          new_op.kind = CqOpBind;
        end else if ((roll < 60) && (u_fv.model_q[q].bound != '0)) begin
          new_op.kind = CqOpUnbind;
        end else begin
          new_op.kind = CqOpQuery;
          sensitive = 1'b0;
        end
      end
      CqClRst: begin
        if ((q != 0) || u_fv.model_q[0].valid) return;
        new_op.src = SrcRst;
        new_op.kind = CqOpCreate;
        new_op.create.qsize = pick_qsize();
        new_op.create.pc = 1'b1;
      end
      InDoorbell: begin
        new_op.src = SrcRegs;
        new_op.kind = CqOpHead;
        sensitive = 1'b0;
        if ($urandom_range(0, 19) == 0) begin
          new_op.value = QCntW'($urandom_range(0, 65535));
        end else begin
          new_op.value = QCntW'((32'(u_fv.model_q[q].head) +
                                 $urandom_range(0, int'(occupied(q)))) %
                                (u_fv.model_q[q].size == 0 ? 1 : int'(u_fv.model_q[q].size)));
        end
      end
      default: return;
    endcase
    made = 1'b1;
  endtask

  // The host answers any read it holds, after any delay. Before a controller
  // reset it holds the reads of the current epoch, so that their answers
  // arrive stale after it.
  task automatic host_answer();
    int unsigned pick;
    if ($urandom_range(0, 499) == 0) slow_host = !slow_host;
    if (answer_valid || ($urandom_range(0, slow_host ? 199 : 3) != 0)) return;
    pick = $urandom_range(0, NumReads - 1);
    for (int r = 0; r < int'(NumReads); r++) begin
      if (quiesce && (u_fv.reads_q[(pick+r)%NumReads].tag.epoch == u_fv.epoch_q)) continue;
      if (u_fv.reads_q[(pick+r)%NumReads].valid) begin
        answer = ReadIdxW'((pick + r) % NumReads);
        answer_err = ($urandom_range(0, 3999) == 0);
        answer_valid = 1'b1;
        return;
      end
    end
  endtask

  // DIRECTED CASE
  task automatic send(input int client, input hn_cq_op_t new_op);
    @(negedge clk);
    op[client] = new_op;
    op_valid[client] = 1'b1;
    do @(posedge clk); while (!op_ready[client]);
    @(negedge clk);
    op_valid[client] = 1'b0;
  endtask

  task automatic answer_read(input logic [HostAddrW-1:0] addr);
    int slot = -1;
    @(negedge clk);
    for (int r = 0; r < int'(NumReads); r++) begin
      if (u_fv.reads_q[r].valid && (u_fv.reads_q[r].addr == addr)) slot = r;
    end
    if (slot < 0) $error("no read of %h is held", addr);
    answer = ReadIdxW'(slot);
    answer_err = 1'b0;
    answer_valid = 1'b1;
    do @(posedge clk); while (!op_ready[InPage]);
    @(negedge clk);
    answer_valid = 1'b0;
  endtask

  task automatic delete_cq(input logic held);
    hn_cq_op_t new_op;
    new_op = '0;
    new_op.src = SrcQm;
    new_op.qid = QidW'(1);
    new_op.kind = CqOpDelete;
    send(CqClQm, new_op);
    do @(posedge clk); while (!(rsp_valid && (rsp.kind == CqOpDelete)));
    if (!rsp.ok || (rsp.count != QCntW'(held)) || (u_fv.model_q[1].valid != held)) begin
      $error("Delete of CQ 1: ok %0d count %0d, expected count %0d", rsp.ok, rsp.count, held);
    end
  endtask

  // CQ 1 is created from five lists in turn, and the host holds the read of
  // each list while the CQ is deleted. Every Delete is refused until the
  // host answers, so the first entry goes to the page that the last list names.
  task automatic alias_case();
    hn_cq_op_t new_op;
    logic [HostAddrW-1:0] base[5];
    logic [HostAddrW-1:0] expected;
    for (int n = 0; n < 5; n++) base[n] = HostAddrW'(n + 1) << 20;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (!u_fv.pending);
    new_op = '0;
    new_op.src = SrcRst;
    new_op.kind = CqOpCreate;
    new_op.create.qsize = QSizeW'(3);
    new_op.create.pc = 1'b1;
    send(CqClRst, new_op);
    for (int n = 0; n < 5; n++) begin
      new_op = '0;
      new_op.src = SrcQm;
      new_op.qid = QidW'(1);
      new_op.kind = CqOpCreate;
      new_op.create.qsize = QSizeW'(3);
      new_op.create.base = base[n];
      send(CqClQm, new_op);
      if (n == 4) break;
      repeat (4) @(negedge clk);
      repeat (4) delete_cq(1'b1);
      answer_read(base[n]);
      repeat (4) @(negedge clk);
      delete_cq(1'b0);
    end
    repeat (4) @(negedge clk);
    answer_read(base[4]);
    new_op = '0;
    new_op.src = SrcFetch;
    new_op.qid = QidW'(1);
    new_op.kind = CqOpReserve;
    new_op.value = QCntW'(1);
    send(CqClFetch, new_op);
    new_op = '0;
    new_op.src = SrcCpl;
    new_op.qid = QidW'(1);
    new_op.kind = CqOpPost;
    send(CqClCpl, new_op);
    expected = list_content(key, base[4]);
    do @(posedge clk); while (!(rsp_valid && (rsp.kind == CqOpPost)));
    if (!rsp.ok || (rsp.addr != expected)) begin
      $error("first entry of CQ 1: ok %0d at %h, expected %h", rsp.ok, rsp.addr, expected);
    end else begin
      $display("PASS");
    end
    repeat (2) @(negedge clk);
    $finish;
  endtask

  initial begin
    logic made;
    logic sensitive;
    logic [Inputs-1:0] taken;
    logic answer_taken;
    hn_cq_op_t new_op;
    busy = '0;
    quiesce = 1'b0;
    hold_cycles = 0;
    mps_due = 1'b0;
    slow_host = 1'b0;
    list_posts = 0;
    page_moves = 0;
    list_wraps = 0;
    page_waits = 0;
    fills = 0;
    stale = 0;
    list_creates = 0;
    resets = 0;
    mps_changes = 0;
    key = {$urandom, $urandom};
    if ($test$plusargs("ALIAS")) alias_case();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      taken = op_valid & op_ready;
      answer_taken = answer_valid && op_ready[InPage];
      if (u_fv.take && (u_fv.op.kind == CqOpPost) && u_fv.expect_d.cq.ok &&
          u_fv.expect_d.walk.list) begin
        list_posts++;
        if (u_fv.expect_d.read) page_moves++;
        if (32'(u_fv.expect_d.cq.tail) + 1 == 32'(u_fv.expect_d.cq.size)) list_wraps++;
      end
      if (u_fv.take && (u_fv.op.kind == CqOpPost) && !u_fv.expect_d.cq.ok &&
          u_fv.expect_d.walk.list && u_fv.expect_d.cq.qvalid) page_waits++;
      if (u_fv.take && (u_fv.op.kind == CqOpPage)) begin
        if (u_fv.expect_d.cq.ok) fills++;
        if (!u_fv.expect_d.live) stale++;
      end
      if (u_fv.take && (u_fv.op.kind == CqOpCreate) && !u_fv.op.create.pc) list_creates++;

      @(negedge clk);
      for (int i = 0; i < int'(Inputs); i++) begin
        if (taken[i]) begin
          op_valid[i] = 1'b0;
          if (busy_qid[i] != '1) busy[busy_qid[i]] = 1'b0;
        end
      end
      if (answer_taken) answer_valid = 1'b0;
      if (clear) begin
        clear = 1'b0;
        mps_due = ($urandom_range(0, 1) == 0);
      end

      // a new page size while the initializer clears the tables
      if (mps_due && u_fv.u_cq.init_busy && (u_fv.u_cq.init_idx != '0)) begin
        mps = 4'($urandom_range(0, 4));
        mps_changes++;
        mps_due = 1'b0;
      end
      iocqes = ($urandom_range(0, 1) == 0) ? 4'd4 : 4'd5;
      hold = '0;
      for (int i = 0; i < int'(Inputs); i++) hold[i] = ($urandom_range(0, 7) == 0);
      host_answer();

      // controller reset from a quiet pipe once the host has answered the
      // reads of the reset before
      if (!quiesce && ($urandom_range(0, 9999) == 0)) begin
        quiesce = 1'b1;
        hold_cycles = 4000;
        slow_host = 1'b1;
      end
      if (hold_cycles != 0) hold_cycles = (u_fv.new_reads != '0) ? 0 : hold_cycles - 1;
      if (quiesce && (hold_cycles == 0) && (op_valid == '0) && !answer_valid && idle &&
          (u_fv.old_reads == '0)) begin
        clear = 1'b1;
        quiesce = 1'b0;
        busy = '0;
        resets++;
        continue;
      end
      if ((quiesce && (hold_cycles == 0)) || mps_due || u_fv.pending) continue;

      for (int i = 0; i < int'(Inputs); i++) begin
        if ((i == int'(InPage)) || op_valid[i] || ($urandom_range(0, 2) != 0)) continue;
        make_op(i, made, new_op, sensitive);
        if (!made) continue;
        op[i] = new_op;
        op_valid[i] = 1'b1;
        busy_qid[i] = sensitive ? new_op.qid : '1;
        if (sensitive) busy[new_op.qid] = 1'b1;
      end
    end

    $display("list creates %0d, list posts %0d, page moves %0d, list wraps %0d, page waits %0d",
             list_creates, list_posts, page_moves, list_wraps, page_waits);
    $display("fills %0d, stale answers %0d, controller resets %0d, page size changes %0d",
             fills, stale, resets, mps_changes);
    if ((page_moves == 0) || (list_wraps == 0) || (page_waits == 0) || (stale == 0)) begin
      $error("stimulus missed a case");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
