// Random legal ops on the CQ pipe harness, checked by its model and assertions.
module tb_hn_fv_cq;
  import hn_pkg::*;
  import hn_qctx_pkg::*;
  import hn_fv_pkg::*;

  localparam int unsigned Cycles = 100000;
  localparam int unsigned Inputs = CqInputs;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic [3:0] iocqes = 4'd4;
  logic [Inputs-1:0] op_valid = '0;
  logic [Inputs-1:0] op_ready;
  hn_cq_op_t [Inputs-1:0] op = '0;
  logic [Inputs-1:0] hold = '0;
  logic rsp_valid;
  hn_cq_rsp_t rsp;
  logic idle;

  always #5 clk = !clk;

  hn_fv_cq u_fv (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .iocqes_i   (iocqes),
      .op_valid_i (op_valid),
      .op_ready_o (op_ready),
      .op_i       (op),
      .hold_i     (hold),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .idle_o     (idle)
  );

  hn_fv_cq_sim u_sva (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .take_i           (u_fv.take),
      .expect_i         (u_fv.expect_d),
      .rsp_valid_i      (rsp_valid),
      .rsp_i            (rsp),
      .write_valid_i    (u_fv.u_cq.c_valid_q),
      .write_qvalid_i   (u_fv.u_cq.c_qvalid_q),
      .write_ptr_i      (u_fv.u_cq.c_ptr_q),
      .write_size_i     (u_fv.u_cq.c_size_q),
      .write_occupied_i (u_fv.u_cq.c_occupied_q),
      .write_expect_i   (u_fv.at_write),
      .write_post_i     ((u_fv.u_cq.c_op_q.kind == CqOpPost) && u_fv.u_cq.c_can_post),
      .write_new_phase_i(u_fv.u_cq.c_ptr_new.phase),
      .write_new_tail_i (u_fv.u_cq.c_ptr_new.tail),
      .pending_i        (u_fv.pending),
      .offer_i          (op_valid & ~hold),
      .ready_i          (op_ready),
      .qvalid_i         (u_fv.u_cq.valid_q),
      .rule_i           (u_fv.rule)
  );

  // STIMULUS
  logic [NumQueues-1:0] busy;  // a queue with an op on offer that needs its state
  logic [QidW-1:0] busy_qid[Inputs];
  logic quiesce;
  int unsigned flips;
  int unsigned admin_posts;
  int unsigned refusals;
  int unsigned bad_heads;
  int unsigned posts;

  function automatic logic [QCntW-1:0] occupied(input int q);
    logic [QCntW-1:0] size = u_fv.size_q[q];
    logic [QIdxW-1:0] head = u_fv.head_q[q];
    logic [QIdxW-1:0] tail = u_fv.tail_q[q];
    return (tail >= head) ? QCntW'(tail - head) : QCntW'(tail) + size - QCntW'(head);
  endfunction

  function automatic logic [QSizeW-1:0] pick_qsize();
    int unsigned roll = $urandom_range(0, 9);
    if (roll < 6) return QSizeW'($urandom_range(1, 3));
    if (roll < 9) return QSizeW'($urandom_range(4, 20));
    return QSizeW'($urandom_range(21, 65535));
  endfunction

  // One new op for a client, or nothing when no legal op fits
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
        if ((q == 0) || !u_fv.valid_q[q]) return;
        new_op.src = SrcFetch;
        if ((u_fv.reserved_q[q] != '0) && ($urandom_range(0, 2) == 0)) begin
          new_op.kind = CqOpUnreserve;
          new_op.value = QCntW'($urandom_range(0, int'(u_fv.reserved_q[q])));
        end else begin
          new_op.kind = CqOpReserve;
          new_op.value = QCntW'($urandom_range(1, MaxBatch));
        end
      end
      CqClCpl: begin
        if (!u_fv.valid_q[q] || ((q != 0) && (u_fv.reserved_q[q] == '0))) return;
        new_op.src = SrcCpl;
        new_op.kind = CqOpPost;
      end
      CqClQm: begin
        new_op.src = SrcQm;
        roll = $urandom_range(0, 9);
        if (!u_fv.valid_q[q]) begin
          if (q == 0) return;
          new_op.kind = CqOpCreate;
          new_op.create.qsize = pick_qsize();
          new_op.create.pc = 1'b1;
          new_op.create.base = {$urandom, $urandom};
        end else if ((roll == 0) && (u_fv.bound_q[q] == '0) && (u_fv.reserved_q[q] == '0)) begin
          new_op.kind = CqOpDelete;
        end else if ((roll < 4) && (32'(u_fv.bound_q[q]) < NumQueues - 1)) begin
          new_op.kind = CqOpBind;
        end else if ((roll < 7) && (u_fv.bound_q[q] != '0)) begin
          new_op.kind = CqOpUnbind;
        end else begin
          new_op.kind = CqOpQuery;
          sensitive = 1'b0;
        end
      end
      CqClRst: begin
        if ((q != 0) || u_fv.valid_q[0]) return;
        new_op.src = SrcRst;
        new_op.kind = CqOpCreate;
        new_op.create.qsize = pick_qsize();
        new_op.create.pc = 1'b1;
      end
      InDoorbell: begin
        new_op.src = SrcRegs;
        new_op.kind = CqOpHead;
        sensitive = 1'b0;
        if ($urandom_range(0, 4) == 0) begin
          new_op.value = QCntW'($urandom_range(0, 65535));
        end else begin
          new_op.value = QCntW'((32'(u_fv.head_q[q]) + $urandom_range(0, int'(occupied(q)) + 1)) %
                                (u_fv.size_q[q] == 0 ? 1 : int'(u_fv.size_q[q])));
        end
      end
      default: return;
    endcase
    made = 1'b1;
  endtask

  initial begin
    logic made;
    logic sensitive;
    logic [Inputs-1:0] taken;
    hn_cq_op_t new_op;
    busy = '0;
    quiesce = 1'b0;
    flips = 0;
    admin_posts = 0;
    refusals = 0;
    bad_heads = 0;
    posts = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      taken = op_valid & op_ready;
      if (rsp_valid && (rsp.kind == CqOpPost) && rsp.ok) begin
        posts++;
        if (!rsp.phase) flips++;
        if (rsp.qid == '0) admin_posts++;
      end
      if (rsp_valid && (rsp.kind == CqOpReserve) && !rsp.ok && (rsp.qid != '0)) refusals++;
      if (rsp_valid && (rsp.kind == CqOpHead) && !rsp.ok) bad_heads++;

      @(negedge clk);
      for (int i = 0; i < int'(Inputs); i++) begin
        if (taken[i]) begin
          op_valid[i] = 1'b0;
          if (busy_qid[i] != '1) busy[busy_qid[i]] = 1'b0;
        end
      end
      clear = 1'b0;
      iocqes = ($urandom_range(0, 1) == 0) ? 4'd4 : 4'd5;
      hold = '0;
      for (int i = 0; i < int'(Inputs); i++) hold[i] = ($urandom_range(0, 7) == 0);

      // controller reset from a quiet pipe
      if (!quiesce && ($urandom_range(0, 2999) == 0)) quiesce = 1'b1;
      if (quiesce && (op_valid == '0) && idle) begin
        clear = 1'b1;
        quiesce = 1'b0;
        busy = '0;
        continue;
      end
      if (quiesce) continue;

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

    $display("posts %0d, phase 0 posts %0d, admin posts %0d, full refusals %0d, bad heads %0d",
             posts, flips, admin_posts, refusals, bad_heads);
    if ((flips == 0) || (admin_posts == 0) || (refusals == 0) || (bad_heads == 0)) begin
      $error("stimulus missed a case");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
