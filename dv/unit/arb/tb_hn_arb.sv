// Unit testbench of the SQ arbiter: round-robin order, strict classes, WRR shares and sleep.
module tb_hn_arb;
  import hn_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned StableCycles = 6;  // eligibility unchanged this long before an order check
  localparam real ShareTolerance = 0.03;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  hn_ctrl_t ctrl;
  hn_fw_cfg_t fw_cfg;
  logic [NumQueues-1:0] sq_elig;
  logic [NumQueues-1:0][1:0] sq_prio;
  logic pick_valid;
  logic pick_ready;
  hn_pick_t pick;
  logic refund_valid;
  hn_refund_t refund;
  logic sq_rsp_valid;
  hn_sq_rsp_t sq_rsp;
  logic cq_rsp_valid;
  hn_cq_rsp_t cq_rsp;

  hn_arb u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctrl_i        (ctrl),
      .fw_cfg_i      (fw_cfg),
      .sq_elig_i     (sq_elig),
      .sq_prio_i     (sq_prio),
      .pick_valid_o  (pick_valid),
      .pick_ready_i  (pick_ready),
      .pick_o        (pick),
      .refund_valid_i(refund_valid),
      .refund_i      (refund),
      .sq_rsp_valid_i(sq_rsp_valid),
      .sq_rsp_i      (sq_rsp),
      .cq_rsp_valid_i(cq_rsp_valid),
      .cq_rsp_i      (cq_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // FETCH MODEL AND CHECKS
  // ---------------------------------------------------------------------------
  typedef struct {
    longint due;
    hn_refund_t refund;
  } refund_t;

  longint cycle;
  int errors;
  int ready_pct;
  int full_claim_pct;
  refund_t refunds[$];
  longint fetched[5];  // per class
  longint picks;
  longint order_checked;
  int last_qid[5];  // per class, -1 before the first pick
  longint stable_since;
  logic [NumQueues-1:0] elig_prev;
  logic [NumQueues-1:0] elig_hist[4];
  bit expect_admin_only;
  bit expect_urgent_only;
  bit counting;
  bit offer_seen;
  bit rate_window;
  longint rate_cycles;
  longint rate_picks;

  // Sleep model: an SQ whose reservation was refused is left out until a
  // room event of its CQ, in the order the CQ pipe results arrive.
  localparam int unsigned ResultDelay = 3;  // result on the port to the pick that sees it
  typedef struct {
    longint     due;
    bit         is_cq;
    hn_sq_rsp_t sq;
    hn_cq_rsp_t cq;
  } result_t;

  result_t results[$];
  bit drv_bound[NumQueues];  // bindings as driven, ahead of the model
  int drv_cqid[NumQueues];
  bit model_asleep[NumQueues];
  bit model_bound[NumQueues];
  int model_cqid[NumQueues];
  logic [NumQueues-1:0] elig_eff;
  longint sleeps;
  longint wakes;
  longint sleeper_wakes;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic void apply_result(result_t r);
    if (r.is_cq) begin
      hn_cq_rsp_t c;
      c = r.cq;
      if (c.kind == CqOpReserve && c.src == SrcFetch && !c.ok) begin
        int q;
        q = int'(c.tag);
        if (model_bound[q]) begin
          model_asleep[q] = 1'b1;
          sleeps++;
        end
      end else if ((c.kind == CqOpHead && c.ok) || (c.kind == CqOpUnreserve && c.ok) ||
                   c.kind == CqOpCreate || c.kind == CqOpDelete) begin
        wakes++;
        for (int q = 1; q < int'(NumQueues); q++) begin
          if (model_bound[q] && model_cqid[q] == int'(c.qid)) begin
            if (model_asleep[q]) sleeper_wakes++;
            model_asleep[q] = 1'b0;
          end
        end
      end
    end else begin
      hn_sq_rsp_t a;
      int q;
      a = r.sq;
      q = int'(a.qid);
      if (a.kind == SqOpCreate && a.ok) begin
        model_bound[q]  = 1'b1;
        model_cqid[q]   = int'(a.cqid);
        model_asleep[q] = 1'b0;
      end else if (a.kind == SqOpMarkDel) begin
        model_asleep[q] = 1'b0;
      end else if (a.kind == SqOpDelete) begin
        model_asleep[q] = 1'b0;
        model_bound[q]  = 1'b0;
      end
    end
  endfunction

  function automatic void model_clear();
    results.delete();
    for (int q = 0; q < int'(NumQueues); q++) begin
      model_asleep[q] = 1'b0;
      model_bound[q] = 1'b0;
      model_cqid[q] = 0;
      drv_bound[q] = 1'b0;
      drv_cqid[q] = 0;
    end
  endfunction

  function automatic int class_of(int q);
    if (ctrl.ams != AmsWrrUrgent) return -1;
    if (q == 0) return int'(ClassAdmin);
    return int'(ClassUrgent) + int'(sq_prio[q]);
  endfunction

  // Next SQ after the last one served, among the eligible SQs of the same class
  function automatic int next_in_class(int cls, int last);
    int first;
    int after;
    first = -1;
    after = -1;
    for (int q = 0; q < int'(NumQueues); q++) begin
      if (elig_eff[q] && class_of(q) == cls) begin
        if (first < 0) first = q;
        if (after < 0 && q > last) after = q;
      end
    end
    return (after >= 0) ? after : first;
  endfunction

  function automatic int cap_of(hn_fw_cfg_t cfg);
    return (cfg.arb_burst >= 3) ? 8 : (1 << cfg.arb_burst);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      refunds.delete();
      model_clear();
      offer_seen = 1'b0;
      refund_valid <= 1'b0;
      pick_ready   <= 1'b0;
    end else begin
      // results the pick stage sees from this cycle on
      while (results.size() != 0 && results[0].due <= cycle) apply_result(results.pop_front());
      for (int q = 0; q < int'(NumQueues); q++) elig_eff[q] = sq_elig[q] && !model_asleep[q];

      if (elig_eff != elig_prev) stable_since = cycle;
      elig_prev = elig_eff;
      for (int i = 3; i > 0; i--) elig_hist[i] = elig_hist[i-1];
      elig_hist[0] = elig_eff;

      // A new offer is judged against the eligibility it was picked from
      if (pick_valid && !offer_seen) begin
        int q;
        int cls;
        q = int'(pick.qid);
        offer_seen = 1'b1;
        if (!(elig_hist[1][q] || elig_hist[2][q] || elig_hist[3][q]))
          fail($sformatf("pick of SQ %0d that was not eligible", q));
        if (int'(pick.charge) < 1 || int'(pick.charge) > cap_of(fw_cfg))
          fail($sformatf("charge %0d outside 1 to %0d", pick.charge, cap_of(fw_cfg)));

        cls = class_of(q);
        if (cls >= 0 && int'(pick.cls) != cls)
          fail($sformatf("SQ %0d picked as class %0d, QPRIO gives %0d", q, pick.cls, cls));
        if (expect_admin_only && q != 0) fail($sformatf("SQ %0d picked while admin waits", q));
        if (expect_urgent_only && !(q == 0 || pick.cls == ClassUrgent))
          fail($sformatf("class %0d picked while urgent SQs wait", pick.cls));

        // Round robin within the class, checked while eligibility is steady
        if (cls < 0) cls = 0;
        if (cycle - stable_since > longint'(StableCycles) && last_qid[cls] >= 0 && q != 0) begin
          int exp_q;
          exp_q = next_in_class(class_of(q), last_qid[cls]);
          if (q != exp_q)
            fail($sformatf(
                 "class %0d picked SQ %0d after %0d, expected %0d", cls, q, last_qid[cls], exp_q));
          order_checked++;
        end
        last_qid[cls] = q;
      end

      if (rate_window && cycle - stable_since > 4 && elig_eff != '0) begin
        rate_cycles++;
        if (pick_valid && pick_ready) rate_picks++;
      end

      if (pick_valid && pick_ready) begin
        int k;
        offer_seen = 1'b0;
        picks++;

        // The claim takes all or part of the charge, the rest comes back later
        // Lower classes fall short more often, so only refunds keep their shares
        k = ($urandom_range(0, 99) < full_claim_pct >> (int'(pick.cls) - int'(ClassUrgent))) ?
            int'(pick.charge) : int'($urandom_range(0, pick.charge));
        if (counting) fetched[pick.cls] += k;
        if (k < int'(pick.charge)) begin
          refund_t r;
          r.due = cycle + longint'($urandom_range(2, 20));
          r.refund.cls = pick.cls;
          r.refund.amount = 4'(int'(pick.charge) - k);
          refunds.push_back(r);
        end
      end

      refund_valid <= 1'b0;
      if (refunds.size() != 0 && refunds[0].due <= cycle) begin
        refund_valid <= 1'b1;
        refund <= refunds[0].refund;
        void'(refunds.pop_front());
      end
      pick_ready <= ($urandom_range(0, 99) < ready_pct);
    end
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired");
  end

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // No offer in flight while the classes or weights change
  task automatic quiesce();
    int saved;
    saved = ready_pct;
    sq_elig <= '0;
    ready_pct = 100;
    wait_cycles(8);
    while (pick_valid) @(posedge clk);
    wait_cycles(2);
    ready_pct = saved;
  endtask

  task automatic restart();
    for (int c = 0; c < 5; c++) begin
      fetched[c]  = 0;
      last_qid[c] = -1;
    end
  endtask

  // Round robin over a changing eligible set
  task automatic run_round_robin(int cycles);
    quiesce();
    ctrl.ams = AmsRoundRobin;
    restart();
    for (int t = 0; t < cycles; t += 60) begin
      logic [NumQueues-1:0] e;
      for (int q = 0; q < int'(NumQueues); q++) e[q] = ($urandom_range(0, 3) == 0);
      sq_elig <= e;
      wait_cycles(60);
    end
  endtask

  // Weighted classes under saturation, shares checked against HPW+1 : MPW+1 : LPW+1
  task automatic run_shares(int hpw, int mpw, int lpw, int ab, int cycles);
    real total;
    real share [3];
    real want  [3];
    real wsum;
    quiesce();
    ctrl.ams = AmsWrrUrgent;
    fw_cfg.arb_high = 8'(hpw);
    fw_cfg.arb_mid = 8'(mpw);
    fw_cfg.arb_low = 8'(lpw);
    fw_cfg.arb_burst = 3'(ab);
    sq_elig <= '0;
    for (int q = 1; q < int'(NumQueues); q++) begin
      sq_prio[q] = 2'($urandom_range(1, 3));
      sq_elig[q] <= ($urandom_range(0, 2) == 0);
    end
    // At least one SQ per weighted class
    sq_prio[1] = 2'd1;
    sq_prio[2] = 2'd2;
    sq_prio[NumQueues-1] = 2'd3;
    sq_elig[1] <= 1'b1;
    sq_elig[2] <= 1'b1;
    sq_elig[NumQueues-1] <= 1'b1;
    wait_cycles(200);
    restart();
    counting = 1'b1;
    wait_cycles(cycles);
    counting = 1'b0;
    total = real'(fetched[ClassHigh] + fetched[ClassMedium] + fetched[ClassLow]);
    wsum = real'(hpw + mpw + lpw + 3);
    want[0] = real'(hpw + 1) / wsum;
    want[1] = real'(mpw + 1) / wsum;
    want[2] = real'(lpw + 1) / wsum;
    share[0] = real'(fetched[ClassHigh]) / total;
    share[1] = real'(fetched[ClassMedium]) / total;
    share[2] = real'(fetched[ClassLow]) / total;
    $display(
        "WRR HPW %0d MPW %0d LPW %0d AB %0d: %0.0f commands, shares %0.4f %0.4f %0.4f, want %0.4f %0.4f %0.4f",
        hpw, mpw, lpw, ab, total, share[0], share[1], share[2], want[0], want[1], want[2]);
    if (total < 2000) fail("too few commands fetched to judge the shares");
    for (int c = 0; c < 3; c++) begin
      if (share[c] - want[c] > ShareTolerance || want[c] - share[c] > ShareTolerance)
        fail($sformatf("class %0d share %0.4f, configured %0.4f", c, share[c], want[c]));
    end
  endtask

  task automatic run_strict(int cycles);
    quiesce();
    ctrl.ams = AmsWrrUrgent;
    restart();
    // Urgent SQs shut out the weighted classes
    for (int q = 1; q < int'(NumQueues); q++) sq_prio[q] = 2'($urandom_range(0, 3));
    sq_prio[3] = 2'd0;
    sq_elig <= '0;
    for (int q = 1; q < int'(NumQueues); q++) sq_elig[q] <= ($urandom_range(0, 1) == 0);
    sq_elig[3] <= 1'b1;
    wait_cycles(6);
    expect_urgent_only = 1'b1;
    wait_cycles(cycles);
    expect_urgent_only = 1'b0;
    // The admin SQ shuts out everything
    sq_elig[0] <= 1'b1;
    wait_cycles(6);
    expect_admin_only = 1'b1;
    wait_cycles(cycles / 4);
    expect_admin_only = 1'b0;
    sq_elig[0] <= 1'b0;
    wait_cycles(10);
  endtask

  // One cycle of pipe results on the ports, seen by the model after the
  // register stages of the sleep logic
  task automatic drive(bit do_sq, hn_sq_rsp_t a, bit do_cq, hn_cq_rsp_t c);
    result_t r;
    @(posedge clk);
    sq_rsp_valid <= do_sq;
    sq_rsp <= a;
    cq_rsp_valid <= do_cq;
    cq_rsp <= c;
    r.due = cycle + longint'(ResultDelay);
    if (do_cq) begin
      r.is_cq = 1'b1;
      r.cq = c;
      results.push_back(r);
    end
    if (do_sq) begin
      r.is_cq = 1'b0;
      r.sq = a;
      results.push_back(r);
      if (a.kind == SqOpCreate) begin
        drv_bound[a.qid] = 1'b1;
        drv_cqid[a.qid]  = int'(a.cqid);
      end
      if (a.kind == SqOpDelete) drv_bound[a.qid] = 1'b0;
    end
  endtask

  task automatic idle_ports();
    @(posedge clk);
    sq_rsp_valid <= 1'b0;
    cq_rsp_valid <= 1'b0;
  endtask

  function automatic hn_sq_rsp_t sq_result(hn_sq_op_e kind, int q, int cq);
    hn_sq_rsp_t a;
    a = '0;
    a.kind = kind;
    a.src = SrcQm;
    a.qid = QidW'(q);
    a.ok = 1'b1;
    a.cqid = QidW'(cq);
    return a;
  endfunction

  function automatic hn_cq_rsp_t cq_result(hn_cq_op_e kind, hn_src_e src, int cq, bit ok, int sq);
    hn_cq_rsp_t c;
    c = '0;
    c.kind = kind;
    c.src = src;
    c.qid = QidW'(cq);
    c.ok = ok;
    c.tag = TagW'(sq);
    c.count = ok ? QCntW'(1) : '0;
    return c;
  endfunction

  function automatic int bound_sq_on(int cq);
    int pick_q;
    pick_q = -1;
    for (int n = 0; n < 50 && pick_q < 0; n++) begin
      int q;
      q = $urandom_range(NumQueues - 1, 1);
      if (drv_bound[q] && (cq < 0 || drv_cqid[q] == cq)) pick_q = q;
    end
    return pick_q;
  endfunction

  // Sleep and wake under round robin. Every check of the pick monitor runs
  // against the eligibility with the model's sleepers taken out.
  task automatic run_sleep(int cycles);
    int cqs;
    int q;
    int c;
    hn_sq_rsp_t none_sq;
    hn_cq_rsp_t none_cq;
    longint sleeps_before;
    none_sq = '0;
    none_cq = '0;
    quiesce();
    ctrl.ams = AmsRoundRobin;
    restart();
    cqs = (NumIoQueues > 8) ? 5 : 3;

    // every I/O SQ bound to one of a few CQs
    for (q = 1; q < int'(NumQueues); q++) begin
      drive(1'b1, sq_result(SqOpCreate, q, 1 + (q % cqs)), 1'b0, none_cq);
    end
    idle_ports();
    sq_elig <= '1;
    wait_cycles(20);

    // A refusal followed at once by a room event of its CQ leaves the SQ
    // awake, and the other order leaves it asleep
    q = 2;
    c = model_cqid[q];
    drive(1'b0, none_sq, 1'b1, cq_result(CqOpReserve, SrcFetch, c, 1'b0, q));
    drive(1'b0, none_sq, 1'b1, cq_result(CqOpHead, SrcRegs, c, 1'b1, 0));
    q = 3;
    c = model_cqid[q];
    drive(1'b0, none_sq, 1'b1, cq_result(CqOpUnreserve, SrcFetch, c, 1'b1, 0));
    drive(1'b0, none_sq, 1'b1, cq_result(CqOpReserve, SrcFetch, c, 1'b0, q));
    idle_ports();
    wait_cycles(3 * int'(NumQueues));
    if (model_asleep[2] || !model_asleep[3]) fail("sleep order case not set up");

    // Results that must not put an SQ to sleep or wake one
    q = 3;
    c = model_cqid[q];
    drive(1'b0, none_sq, 1'b1, cq_result(CqOpHead, SrcRegs, c, 1'b0, 0));
    drive(1'b0, none_sq, 1'b1, cq_result(CqOpReserve, SrcQm, model_cqid[4], 1'b0, 4));
    drive(1'b0, none_sq, 1'b1, cq_result(CqOpReserve, SrcFetch, model_cqid[5], 1'b1, 5));
    drive(1'b0, none_sq, 1'b1, cq_result(CqOpPost, SrcCpl, c, 1'b1, 0));
    idle_ports();
    wait_cycles(3 * int'(NumQueues));
    if (!model_asleep[3] || model_asleep[4] || model_asleep[5])
      fail("model disagrees with the results it was given");

    // random refusals and room events, a few SQs deleted and created again
    sleeps_before = sleeps;
    for (int t = 0; t < cycles; t += 4) begin
      int r;
      bit do_sq;
      bit do_cq;
      hn_sq_rsp_t a;
      hn_cq_rsp_t b;
      do_sq = 1'b0;
      do_cq = 1'b0;
      a = '0;
      b = '0;
      r = $urandom_range(0, 99);
      if (r < 45) begin
        q = bound_sq_on(-1);
        if (q > 0) begin
          do_cq = 1'b1;
          b = cq_result(CqOpReserve, SrcFetch, drv_cqid[q], 1'b0, q);
        end
      end else if (r < 52) begin
        do_cq = 1'b1;
        b = cq_result(CqOpHead, SrcRegs, $urandom_range(cqs, 1), 1'b1, 0);
      end else if (r < 56) begin
        do_cq = 1'b1;
        b = cq_result(CqOpUnreserve, SrcFetch, $urandom_range(cqs, 1), 1'b1, 0);
      end else if (r < 62) begin
        do_cq = 1'b1;
        b = cq_result(CqOpHead, SrcRegs, $urandom_range(cqs, 1), 1'b0, 0);
      end else if (r < 64) begin
        q = $urandom_range(NumQueues - 1, 1);
        do_sq = 1'b1;
        a = sq_result(SqOpMarkDel, q, 0);
      end else if (r < 66) begin
        q = $urandom_range(NumQueues - 1, 1);
        do_sq = 1'b1;
        a = sq_result(SqOpDelete, q, 0);
      end else if (r < 70) begin
        q = $urandom_range(NumQueues - 1, 1);
        do_sq = 1'b1;
        a = sq_result(SqOpCreate, q, $urandom_range(cqs, 1));
      end
      // an SQ event never shares a cycle with a refusal of the same SQ
      if (do_sq && do_cq && b.kind == CqOpReserve && int'(b.tag) == int'(a.qid)) do_sq = 1'b0;
      // a refusal never follows the deletion of its SQ
      if (do_sq && a.kind == SqOpDelete) do_cq = 1'b0;
      drive(do_sq, a, do_cq, b);
      idle_ports();
      if ($urandom_range(0, 3) == 0) wait_cycles($urandom_range(60, 2));
      if ($urandom_range(0, 999) == 0) begin
        logic [NumQueues-1:0] e;
        for (int i = 0; i < int'(NumQueues); i++) e[i] = ($urandom_range(0, 4) != 0);
        sq_elig <= e;
      end
    end
    if (sleeps - sleeps_before < 100) fail("too few SQs put to sleep");

    // A controller reset wakes every SQ
    wait_cycles(10);
    ctrl.clear <= 1'b1;
    @(posedge clk);
    ctrl.clear <= 1'b0;
    model_clear();
    wait_cycles(3 * int'(NumQueues));
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    picks = 0;
    order_checked = 0;
    stable_since = 0;
    elig_prev = '0;
    for (int i = 0; i < 4; i++) elig_hist[i] = '0;
    expect_admin_only = 1'b0;
    expect_urgent_only = 1'b0;
    counting = 1'b0;
    offer_seen = 1'b0;
    rate_window = 1'b0;
    rate_cycles = 0;
    rate_picks = 0;
    ready_pct = 70;
    full_claim_pct = 70;
    ctrl = '0;
    ctrl.ready = 1'b1;
    ctrl.fetch_en = 1'b1;
    fw_cfg = '0;
    fw_cfg.arb_burst = 3'd3;
    sq_elig = '0;
    sq_prio = '0;
    refund_valid = 1'b0;
    refund = '0;
    sq_rsp_valid = 1'b0;
    sq_rsp = '0;
    cq_rsp_valid = 1'b0;
    cq_rsp = '0;
    sleeps = 0;
    wakes = 0;
    sleeper_wakes = 0;
    model_clear();
    pick_ready = 1'b0;
    restart();
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(3);

    run_round_robin(6000);
    // With the fetch always ready a pick is offered every cycle
    ready_pct   = 100;
    rate_window = 1'b1;
    run_round_robin(3000);
    rate_window = 1'b0;
    $display("pick rate %0d of %0d cycles", rate_picks, rate_cycles);
    if (rate_cycles < 1000 || rate_picks * 100 < rate_cycles * 99)
      fail("fewer than one pick a cycle");

    // A reset with picks in flight, then round robin again
    ready_pct = 50;
    rst_n <= 1'b0;
    wait_cycles(2);
    rst_n <= 1'b1;
    run_round_robin(3000);

    ready_pct = 70;
    run_sleep(20000);
    $display("sleep: %0d sleeps, %0d room events, %0d sleepers woken", sleeps, wakes,
             sleeper_wakes);
    if (sleeper_wakes < 50) fail("too few sleepers woken");

    if (WrrEn) begin
      ready_pct = 100;
      run_shares(7, 3, 1, 7, 20000);
      ready_pct = 60;
      run_shares(7, 3, 1, 3, 20000);
      run_shares(0, 0, 0, 1, 20000);
      full_claim_pct = 30;
      run_shares(31, 15, 3, 2, 30000);
      run_shares(255, 100, 10, 7, 60000);
      full_claim_pct = 70;
      run_strict(3000);
      // Controller reset in mid-traffic, then the shares hold again
      ctrl.clear <= 1'b1;
      @(posedge clk);
      ctrl.clear <= 1'b0;
      run_shares(3, 1, 0, 0, 20000);
    end

    $display("picks %0d, order checks %0d", picks, order_checked);
    if (order_checked < 1000) fail("too few order checks");
    if (errors != 0) $fatal(1, "FAIL with %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
