// Random legal traffic on the completion engine harness, checked by its shadow and assertions.
module tb_hn_fv_cpl;
  import hn_pkg::*;
  import hn_cpl_pkg::*;
  import hn_fv_cpl_pkg::*;

  localparam int unsigned Cycles = 100000;
  localparam int unsigned DrainCycles = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic post_en = 1'b0;
  logic data_abort = 1'b0;
  logic clear = 1'b0;
  logic req_valid = 1'b0;
  logic req_ready;
  hn_cpl_req_t req = '0;
  logic cq_op_ready = 1'b0;
  logic db_valid = 1'b0;
  logic [QidW-1:0] db_qid = '0;
  logic [QIdxW-1:0] db_value = '0;
  logic other_valid = 1'b0;
  logic [QidW-1:0] other_qid = '0;
  logic page_valid = 1'b0;
  logic [QidW-1:0] page_qid = '0;
  logic page_fill = 1'b0;
  logic [NumQueues-1:0] page_cross = '0;
  logic [NumQueues-1:0] page_start = '0;
  logic [NumQueues-1:0][QCntW-1:0] cq_size;
  logic [NumQueues-1:0] cq_wide;
  logic [NumQueues-1:0][VecW-1:0] cq_vector;
  logic [NumQueues-1:0] cq_ien;
  logic sq_op_ready = 1'b0;
  logic [NumQueues-1:0] sq_consume = '0;
  logic aw_ready = 1'b0;
  logic w_ready = 1'b0;
  logic b_valid = 1'b0;
  hn_b_t b = '0;
  hn_stamp_t b_stamp = '0;
  hn_stamp_t b_stamp_taken = '0;  // stamp of the last response taken
  logic free_ready = 1'b0;
  logic irq_ready = 1'b0;
  logic [TagW-1:0] watch_tag;
  logic [NumQueues-1:0][QIdxW-1:0] cq_start;
  logic [NumQueues-1:0] cq_start_phase;

  always #5 clk = !clk;

  hn_fv_cpl u_fv (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .post_en_i    (post_en),
      .data_abort_i (data_abort),
      .clear_i      (clear),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_i        (req),
      .cq_op_ready_i(cq_op_ready),
      .db_valid_i   (db_valid),
      .db_qid_i     (db_qid),
      .db_value_i   (db_value),
      .other_valid_i(other_valid),
      .other_qid_i  (other_qid),
      .page_valid_i (page_valid),
      .page_qid_i   (page_qid),
      .page_fill_i  (page_fill),
      .page_cross_i (page_cross),
      .page_start_i (page_start),
      .cq_size_i    (cq_size),
      .cq_wide_i    (cq_wide),
      .cq_vector_i  (cq_vector),
      .cq_ien_i     (cq_ien),
      .cq_start_i      (cq_start),
      .cq_start_phase_i(cq_start_phase),
      .watch_tag_i  (watch_tag),
      .sq_op_ready_i(sq_op_ready),
      .sq_consume_i (sq_consume),
      .aw_ready_i   (aw_ready),
      .w_ready_i    (w_ready),
      .b_valid_i    (b_valid),
      .b_i          (b),
      .b_stamp_i    (b_stamp),
      .free_ready_i (free_ready),
      .irq_ready_i  (irq_ready)
  );

  // CHECKER
  // Entry fields are checked here for every tag, and in the harness for the watched one
  hn_cpl_req_t sent[NumTags];
  logic [QIdxW-1:0] sent_floor[NumTags];
  logic [QIdxW-1:0] sent_moved[NumTags];  // SQ head moves since the take, held at all ones
  logic [127:0] w_entry;
  logic [LineBits-1:0] w_expect;
  logic w_sqhd_ok;

  always_comb begin
    w_entry = entry_of(sent[u_fv.w_tag], u_fv.slot_phase_q[u_fv.w_tag], u_fv.w_sqhd);
    w_expect = u_fv.w_upper ? {w_entry, 128'h0} : {128'h0, w_entry};
    w_sqhd_ok = (QIdxW'(u_fv.w_sqhd - sent_floor[u_fv.w_tag]) <= sent_moved[u_fv.w_tag]);
  end

  logic [NumTags-1:0] offer_ok;
  logic [NumTags-1:0] waiting;
  logic [NumQueues-1:0] room_ok;
  logic [QidW-1:0] tag_cqid[NumTags];

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      offer_ok[t] = (u_fv.state_q[t] == TagTaken) && !u_fv.in_pipe_q[t];
      tag_cqid[t] = u_fv.req_q[t].cqid;
      waiting[t] = ((u_fv.state_q[t] == TagTaken) || (u_fv.state_q[t] == TagPosted)) &&
          u_fv.prompt && ((u_fv.req_q[t].cqid != '0) ? u_fv.page_known[u_fv.req_q[t].cqid] :
                          (u_fv.occupied[0] + 1'b1 < u_fv.cq_size_i[0]));
    end
    for (int q = 0; q < NumQueues; q++) begin
      room_ok[q] = (18'(u_fv.occupied[q]) + 18'(u_fv.reserved[q]) < 18'(u_fv.cq_size_i[q]));
    end
  end

  hn_fv_cpl_sim u_sva (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .cq_op_valid_i  (u_fv.cq_op_valid),
      .cq_op_ready_i  (cq_op_ready),
      .cq_op_i        (u_fv.cq_op),
      .cq_rsp_valid_i (u_fv.cq_rsp_valid),
      .cq_rsp_i       (u_fv.cq_rsp),
      .grant_i        (u_fv.grant),
      .offer_ok_i     (offer_ok),
      .older_taken_i  (u_fv.older_q[u_fv.grant_tag] & u_fv.taken_mask),
      .tag_cqid_i     (tag_cqid),
      .room_ok_i      (room_ok),
      .aw_valid_i     (u_fv.aw_valid),
      .aw_ready_i     (aw_ready),
      .aw_i           (u_fv.aw),
      .aw_posted_i    (u_fv.aw_match),
      .aw_id_free_i   (!u_fv.wr_aw_q[u_fv.aw.id[WrIdW-1:0]]),
      .w_valid_i      (u_fv.w_valid),
      .w_ready_i      (w_ready),
      .w_i            (u_fv.w),
      .w_expect_i     (w_expect),
      .w_strb_expect_i(u_fv.w_strb),
      .w_sqhd_ok_i    (w_sqhd_ok),
      .b_take_i       (u_fv.b_take),
      .b_error_i      (b.resp != AxiOkay),
      .free_valid_i   (u_fv.free_valid),
      .free_ready_i   (free_ready),
      .free_tag_i     (u_fv.free_tag),
      .free_done_i    (u_fv.state_q[u_fv.free_tag] == TagDone),
      .irq_valid_i    (u_fv.irq_valid),
      .irq_owed_i     (u_fv.irq_pick != '0),
      .irq_stamp_ok_i (u_fv.irq.stamp == b_stamp_taken),
      .retire_valid_i (u_fv.sq_op_valid && (u_fv.sq_op.kind == SqOpRetire)),
      .retire_owed_i  (u_fv.retire_credit_q[u_fv.sq_op.qid] != '0),
      .fatal_i        (u_fv.fatal),
      .error_seen_i   (u_fv.error_q),
      .waiting_i      (waiting)
  );

  // STIMULUS
  typedef enum int {
    PhaseRun,
    PhaseStop,  // posting stopped, reset starting
    PhaseAbort,  // data_abort raised, waiting for idle
    PhaseClear,
    PhaseOff  // after the clear, before posting starts again
  } phase_e;

  phase_e phase;
  int unsigned phase_wait;
  int unsigned parks;
  int unsigned wakes;
  int unsigned wraps;
  int unsigned small_wraps;  // wraps of a 2-entry CQ
  int unsigned resets;
  int unsigned entries;
  int unsigned errors;
  int unsigned after_reset;  // entries written after a controller reset
  int unsigned prompt_left;  // cycles left with every ready high
  int unsigned wait_max[2];  // longest wait counted, admin and I/O
  int unsigned wake_max;  // longest wait counted after a page park
  int unsigned page_parks;
  int unsigned page_wakes;
  int unsigned page_left[NumQueues];  // cycles until the page of the tail is answered
  int unsigned page_wraps;  // wraps of 2-entry I/O CQs after a page wake of the same CQ
  logic [NumQueues-1:0] page_woken;  // a page wake since the last reset
  logic drain;  // last cycles: no new requests, every entry must get out

  function automatic int unsigned pick_size();
    int unsigned roll = $urandom_range(0, 9);
    if (roll < 5) return 2;
    if (roll < 7) return $urandom_range(3, 5);
    if (roll < 9) return $urandom_range(6, 40);
    return 65536;
  endfunction

  // Furthest head a doorbell of q can give without freeing an unwritten slot
  function automatic int unsigned head_limit(input int q);
    int unsigned limit = int'(u_fv.occupied[q]);
    for (int t = 0; t < NumTags; t++) begin
      if ((u_fv.state_q[t] == TagPosted) && (u_fv.req_q[t].cqid == QidW'(q))) begin
        int unsigned s = int'(steps(u_fv.slot_q[t], u_fv.head_q[q], u_fv.cq_size_i[q]));
        if (s < limit) limit = s;
      end
    end
    return limit;
  endfunction

  task automatic make_req();
    int tag;
    int q;
    tag = $urandom_range(0, NumTags - 1);
    if (u_fv.state_q[tag] != TagFree) return;
    req = '0;
    req.tag = TagW'(tag);
    if (tag < int'(NumAdminTags)) begin
      req.cqid = '0;
      req.sqid = '0;
    end else begin
      q = $urandom_range(1, NumQueues - 1);
      if (int'(u_fv.occupied[q]) + int'(u_fv.reserved[q]) + 2 > int'(u_fv.cq_size_i[q])) return;
      req.cqid = QidW'(q);
      req.sqid = QidW'($urandom_range(1, NumQueues - 1));
    end
    req.cid = 16'($urandom);
    req.status = hn_status_t'($urandom);
    req.dw0 = $urandom;
    req.dw1 = $urandom;
    req.counted = 1'($urandom);
    req_valid = 1'b1;
  endtask

  initial begin
    logic req_taken;
    logic b_taken;
    int q;
    int unsigned limit;
    logic [CplIds-1:0] b_due;
    int id;

    for (int i = 0; i < int'(NumQueues); i++) begin
      cq_size[i] = QCntW'(pick_size());
      cq_wide[i] = ($urandom_range(0, 3) == 0);
      cq_vector[i] = VecW'($urandom_range(0, NumQueues - 1));
      cq_ien[i] = ($urandom_range(0, 3) != 0);
    end
    cq_size[0] = QCntW'($urandom_range(2, 4));
    cq_size[1] = QCntW'(2);
    watch_tag = TagW'($urandom_range(0, NumTags - 1));
    for (int i = 0; i < int'(NumQueues); i++) begin
      cq_start[i] = QIdxW'($urandom_range(0, int'(cq_size[i]) - 1));
      cq_start_phase[i] = 1'($urandom_range(0, 1));
    end
    for (int t = 0; t < int'(NumTags); t++) begin
      sent[t] = '0;
      sent_floor[t] = '0;
      sent_moved[t] = '0;
    end
    phase = PhaseOff;
    phase_wait = 5;
    parks = 0;
    wakes = 0;
    wraps = 0;
    small_wraps = 0;
    resets = 0;
    entries = 0;
    errors = 0;
    after_reset = 0;
    prompt_left = 0;
    drain = 1'b0;
    wait_max = '{0, 0};
    wake_max = 0;
    page_parks = 0;
    page_wakes = 0;
    page_wraps = 0;
    page_woken = '0;
    for (int i = 0; i < int'(NumQueues); i++) page_left[i] = 0;
    page_start = NumQueues'($urandom);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles + DrainCycles; cycle++) begin
      @(posedge clk);
      drain = (cycle >= Cycles);
      req_taken = req_valid && req_ready;
      b_taken = b_valid && u_fv.b_ready;
      if (u_fv.cq_line_q[CqPipeLatency-1].valid && !u_fv.post_ok) parks++;
      if (u_fv.grant && u_fv.refused_q[u_fv.grant_tag]) wakes++;
      if (u_fv.u_cpl.page_park) page_parks++;
      if (u_fv.grant && u_fv.refused_q[u_fv.grant_tag] && (u_fv.post_q != '0)) begin
        page_wakes++;
        page_woken[u_fv.post_q] = 1'b1;
      end
      if (clear) page_woken = '0;
      if (u_fv.grant && (u_fv.tail_next == '0)) begin
        wraps++;
        if (u_fv.cq_size_i[u_fv.post_q] == QCntW'(2)) small_wraps++;
        if ((u_fv.cq_size_i[u_fv.post_q] == QCntW'(2)) && page_woken[u_fv.post_q]) page_wraps++;
      end
      if (u_fv.aw_take) begin
        entries++;
        if (resets != 0) after_reset++;
      end
      if (b_taken && (b.resp != AxiOkay)) errors++;
      for (int t = 0; t < int'(NumTags); t++) begin
        if (int'(u_fv.wait_q[t]) > wait_max[t >= NumAdminTags]) wait_max[t >= NumAdminTags] = u_fv.wait_q[t];
        if (int'(u_fv.wake_q[t]) > wake_max) wake_max = u_fv.wake_q[t];
      end
      for (int t = 0; t < int'(NumTags); t++) begin
        if (sent_moved[t] != '1) sent_moved[t] += QIdxW'(sq_consume[sent[t].sqid]);
      end
      if (req_taken) begin
        sent[req.tag] = req;
        sent_floor[req.tag] = u_fv.sq_head_q[req.sqid];
        sent_moved[req.tag] = QIdxW'(sq_consume[req.sqid]);
      end

      @(negedge clk);
      clear = 1'b0;
      if (req_taken) req_valid = 1'b0;
      if (b_taken) begin
        b_valid = 1'b0;
        b_stamp_taken = b_stamp;
      end

      // reset controller
      unique case (phase)
        PhaseRun: begin
          post_en = 1'b1;
          if (u_fv.fatal || (!drain && (prompt_left == 0) && ($urandom_range(0, 3999) == 0))) begin
            phase = PhaseStop;
            phase_wait = $urandom_range(1, 40);
          end
        end
        PhaseStop: begin
          post_en = 1'b0;
          if (phase_wait != 0) phase_wait--;
          else phase = PhaseAbort;
        end
        PhaseAbort: begin
          data_abort = 1'b1;
          if (u_fv.idle && !post_en && data_abort && ($urandom_range(0, 3) == 0)) phase = PhaseClear;
        end
        PhaseClear: begin
          clear = 1'b1;
          page_start = NumQueues'($urandom);
          resets++;
          phase = PhaseOff;
          phase_wait = $urandom_range(1, 20);
        end
        default: begin
          if (phase_wait != 0) phase_wait--;
          else begin
            data_abort = 1'b0;
            phase = PhaseRun;
          end
        end
      endcase
      if (phase == PhaseClear) begin
        // clear only from idle, checked again after the step above
        if (!u_fv.idle) phase = PhaseAbort;
      end

      // tracker
      if (!req_valid && !clear && !drain && ($urandom_range(0, 2) == 0)) make_req();

      // stretches of a prompt environment, in which the progress bound applies
      if (prompt_left != 0) prompt_left--;
      else if ($urandom_range(0, 499) == 0) prompt_left = $urandom_range(50, 400);

      // CQ pipe
      cq_op_ready = ($urandom_range(0, 3) != 0);
      other_valid = ($urandom_range(0, 7) == 0);
      other_qid = QidW'($urandom_range(0, NumQueues - 1));
      db_valid = 1'b0;
      if ($urandom_range(0, 3) == 0) begin
        q = $urandom_range(0, NumQueues - 1);
        limit = head_limit(q);
        db_qid = QidW'(q);
        if ($urandom_range(0, 9) == 0) begin
          db_value = QIdxW'($urandom_range(0, 65535));
        end else begin
          // mostly only past written entries, sometimes up to the posted tail
          if ($urandom_range(0, 3) == 0) limit = int'(u_fv.occupied[q]);
          db_value = QIdxW'((int'(u_fv.head_q[q]) + $urandom_range(0, limit)) % int'(u_fv.cq_size_i[q]));
        end
        db_valid = 1'b1;
      end

      // page answers, in the enterprise build only, mostly after a short
      // delay and sometimes after hundreds of cycles
      page_valid = 1'b0;
      page_fill = 1'b0;
      for (int i = 0; i < int'(NumQueues); i++) page_cross[i] = ($urandom_range(0, 2) == 0);
      if (Enterprise) begin
        for (int i = 1; i < int'(NumQueues); i++) begin
          if (u_fv.page_known[i]) begin
            page_left[i] = ($urandom_range(0, 19) == 0) ? $urandom_range(100, 600) : $urandom_range(0, 30);
          end else if (page_left[i] != 0) begin
            page_left[i]--;
          end
        end
        q = $urandom_range(1, NumQueues - 1);
        if (!u_fv.page_known[q] && ((page_left[q] == 0) || drain)) begin
          page_valid = 1'b1;
          page_qid = QidW'(q);
          page_fill = 1'b1;
        end else if ($urandom_range(0, 29) == 0) begin
          // stale answer, or one that fills the next page
          page_valid = 1'b1;
          page_qid = QidW'(q);
          page_fill = u_fv.page_known[q] && ($urandom_range(0, 1) == 0);
        end
      end

      // SQ pipe
      sq_op_ready = ($urandom_range(0, 3) != 0);
      for (int i = 0; i < int'(NumQueues); i++) sq_consume[i] = ($urandom_range(0, 7) == 0);

      // manager port
      aw_ready = ($urandom_range(0, 3) != 0);
      w_ready = ($urandom_range(0, 3) != 0);
      if (!b_valid && ($urandom_range(0, 1) == 0)) begin
        b_due = u_fv.wr_aw_q & u_fv.wr_w_q;
        if (b_due != '0) begin
          do id = $urandom_range(0, CplIds - 1); while (!b_due[id]);
          b.id = IdCplBase | MAxiIdW'(id);
          b.resp = ($urandom_range(0, 1999) == 0) ? AxiSlvErr : AxiOkay;
          b_stamp = hn_stamp_t'($urandom);
          b_valid = 1'b1;
        end
      end
      free_ready = ($urandom_range(0, 3) != 0);
      irq_ready = ($urandom_range(0, 3) != 0);
      if ((prompt_left != 0) || drain) begin
        cq_op_ready = 1'b1;
        sq_op_ready = 1'b1;
        aw_ready = 1'b1;
        w_ready = 1'b1;
        free_ready = 1'b1;
        irq_ready = 1'b1;
      end
      if (drain && !db_valid && !page_valid) begin
        q = $urandom_range(0, NumQueues - 1);
        db_qid = QidW'(q);
        db_value = u_fv.tail_q[q];
        db_valid = 1'b1;
      end
    end

    // every completion taken has left the engine
    for (int t = 0; t < int'(NumTags); t++) begin
      if ((u_fv.state_q[t] != TagFree) && (u_fv.state_q[t] != TagDropped)) begin
        $error("tag %0d still in state %s after the drain", t, u_fv.state_q[t].name());
      end
    end

    $display("entries %0d, parks %0d, wakes %0d, wraps %0d, wraps of 2-entry CQs %0d, resets %0d, entries after a reset %0d, error responses %0d, longest prompt wait %0d (admin) and %0d (I/O) cycles",
             entries, parks, wakes, wraps, small_wraps, resets, after_reset, errors, wait_max[0], wait_max[1]);
    if (Enterprise) begin
      $display("page parks %0d, page wakes %0d, wraps of a 2-entry CQ after a page wake %0d, longest prompt wait with the page held %0d cycles",
               page_parks, page_wakes, page_wraps, wake_max);
    end
    if ((parks == 0) || (wakes == 0) || (small_wraps < 2) || (resets == 0) || (after_reset == 0) ||
        (Enterprise && ((page_parks == 0) || (page_wakes == 0) || (page_wraps < 2)))) begin
      $error("stimulus missed a case");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
