  // ---------------------------------------------------------------------------
  // FIRMWARE EVENTS
  // ---------------------------------------------------------------------------
  // The firmware model pops every event into evt_code and evt_arg. Events are
  // compared one by one, each on the bits the specification defines.
  task automatic expect_event(input int index, input logic [7:0] code, input logic [31:0] arg,
                              input logic [31:0] mask, input string what);
    longint unsigned start;
    start = cycle;
    while (evt_code.size() <= index && cycle - start < 5000) @(posedge clk_i);
    if (evt_code.size() <= index) begin
      logic [31:0] status, irq;
      u_fw.rd(ApbEvtStatus, status, 0);
      u_fw.rd(ApbIrqStatus, irq, 0);
      fail($sformatf("%s: no event %0d (code %h) within 5000 cycles, ApbEvtStatus %h, ApbIrqStatus %h", what, index,
                     code, status, irq));
      return;
    end
    if (evt_code[index] != code || (evt_arg[index] & mask) != (arg & mask))
      fail($sformatf("%s: event %h arg %h, expected %h arg %h under mask %h", what, evt_code[index], evt_arg[index],
                     code, arg, mask));
  endtask

  // No event beyond the first count within a settling time
  task automatic expect_no_event(input int count, input string what, input int unsigned settle = 400);
    repeat (settle) @(posedge clk_i);
    if (evt_code.size() > count)
      fail($sformatf("%s: unexpected event %h arg %h", what, evt_code[count], evt_arg[count]));
  endtask

  // ---------------------------------------------------------------------------
  // COMMON STEPS
  // ---------------------------------------------------------------------------
  function automatic tb_shape_t shape_plain();
    tb_shape_t s;
    s = shape_random();
    s.err = 0;
    s.media_err = 0;
    s.psdt = 0;
    return s;
  endfunction

  // Waits for CSTS.CFS, then checks that the fatal state fetches nothing
  task automatic expect_fatal(input string what, input tb_sq probe);
    logic [31:0] csts;
    tb_cmd c;
    wait_csts(32'h2, 32'h2, csts, 20000);
    if (!csts[1]) return;
    note($sformatf("%s: CSTS %h", what, csts));
    c = flush_cmd();
    submit(probe, c);
    repeat (600) @(posedge clk_i);
    if (c.fetched) fail($sformatf("%s: SQ %0d fetched in the fatal state", what, probe.qid));
    if (c.posted) fail($sformatf("%s: CQ entry written in the fatal state", what));
  endtask

  // Writes one at a time, each with its own message. Data moves only from the host, so no burst to
  // the host depends on where the FTL's DATA requests start.
  task automatic host_writes(int unsigned count, int qids[$]);
    tb_cmd c;
    for (int unsigned i = 0; i < count; i++) begin
      submit_io(sqs[qids[i%qids.size()]], 0, urange(0, 15), shape_plain(), 1, c);
      wait_cmd(c);
    end
    wait_idle();
  endtask

  // CC.EN clear after a fatal error, then CFS must read 0
  task automatic recover(input string what);
    logic [31:0] csts;
    ctrl_disable();
    rd32(RegCsts, csts);
    if (csts[1] || csts[0]) fail($sformatf("%s: CSTS %h after the controller reset", what, csts));
  endtask

  // ---------------------------------------------------------------------------
  // INTERRUPT MONITOR
  // ---------------------------------------------------------------------------
  typedef struct {
    int vector;
    longint unsigned cycle;
  } tb_irq_ev_t;

  tb_irq_ev_t irq_entries[$];  // OKAY write responses of CQ entries, CQs with IEN 1 only
  tb_irq_ev_t irq_offers[$];  // first cycle of each MSI-X offer
  longint unsigned cpl_aw_addr[int];  // CQ entry address by AXI ID
  bit irq_offering;

  always @(posedge clk_i) begin
    if (!model_rst_ni) begin
      irq_offering = 0;
      cpl_aw_addr.delete();
    end else begin
      if (m_awvalid && m_awready && m_awid >= IdCplBase && m_awid < IdPgBase) cpl_aw_addr[m_awid] = m_awaddr;
      if (m_bvalid && m_bready && cpl_aw_addr.exists(m_bid)) begin
        longint unsigned a;
        int v;
        tb_irq_ev_t ev;
        a = cpl_aw_addr[m_bid];
        cpl_aw_addr.delete(m_bid);
        v = -1;
        if (m_bresp == AxiOkay && mem.perm.exists(a >> 5) && mem.perm[a>>5].kind == RgnCq)
          v = cq_vector_of(mem.perm[a>>5].owner);
        if (v >= 0) begin
          ev.vector = v;
          ev.cycle = cycle;
          irq_entries.push_back(ev);
        end
      end
      if (msix_valid && !irq_offering) begin
        tb_irq_ev_t ev;
        ev.vector = -1;
        foreach (vec_addr[k]) if (vec_addr[k] == msix_addr && vec_data[k] == msix_data) ev.vector = k;
        ev.cycle = cycle;
        irq_offers.push_back(ev);
        irq_offering = 1;
      end
      if (msix_valid && msix_ready) irq_offering = 0;
    end
  end

  function automatic int irq_count(tb_irq_ev_t evs[$], int v, longint unsigned from);
    int n;
    n = 0;
    foreach (evs[i]) if (evs[i].vector == v && evs[i].cycle >= from) n++;
    return n;
  endfunction

  function automatic void irq_cycles(input tb_irq_ev_t evs[$], input int v, input longint unsigned from,
                                     output longint unsigned got[$]);
    got.delete();
    foreach (evs[i]) if (evs[i].vector == v && evs[i].cycle >= from) got.push_back(evs[i].cycle);
  endfunction

  // The specification gives no bound from a due message to its offer, so we allow this many cycles.
  // A message held by a mask may wait for the sweep over the vectors, which the specification
  // bounds for timers at 4/3 x NumVectors clocks, and we allow one sweep for each held message.
  localparam int unsigned OfferLatency = 100;
  localparam int unsigned SweepCycles = (4 * NumVectors + 2) / 3;

  // The offers of vector v from cycle from on must be exactly one in each window, in order
  function automatic void check_offers(int v, longint unsigned from, longint unsigned lo[$], longint unsigned hi[$],
                                       string what);
    longint unsigned got[$];
    string list;
    irq_cycles(irq_offers, v, from, got);
    list = "";
    foreach (got[i]) list = {list, $sformatf(" %0d", got[i])};
    if (got.size() != lo.size()) begin
      fail($sformatf("%s: vector %0d has %0d messages (at%s), expected %0d", what, v, got.size(), list, lo.size()));
      return;
    end
    foreach (got[i])
      if (got[i] < lo[i] || got[i] > hi[i])
        fail($sformatf("%s: vector %0d message %0d at cycle %0d, expected %0d to %0d", what, v, i, got[i], lo[i],
                       hi[i]));
    note($sformatf("%s: vector %0d messages at%s", what, v, list));
  endfunction

  function automatic void check_no_offers(int v, longint unsigned from, string what);
    longint unsigned none[$];
    check_offers(v, from, none, none, what);
  endfunction

  // Submits count flush commands on one SQ, rings once, and waits for their entries on vector v
  task automatic entry_burst(input int sqid, input int count, input int v, output longint unsigned b[$]);
    tb_cmd c;
    int n0;
    longint unsigned start;
    n0 = irq_count(irq_entries, v, 0);
    for (int i = 0; i < count; i++) begin
      c = flush_cmd();
      submit(sqs[sqid], c, i == count - 1);
    end
    start = cycle;
    while (irq_count(irq_entries, v, 0) < n0 + count && cycle - start < 20000) @(posedge clk_i);
    if (irq_count(irq_entries, v, 0) != n0 + count)
      fail($sformatf("vector %0d: %0d of %0d entries written", v, irq_count(irq_entries, v, 0) - n0, count));
    b.delete();
    foreach (irq_entries[i]) if (irq_entries[i].vector == v) b.push_back(irq_entries[i].cycle);
    while (b.size() > count) void'(b.pop_front());
  endtask

  task automatic fw_setting(logic [11:0] addr, logic [31:0] data);
    fw_cfg_addr.push_back(addr);
    fw_cfg_data.push_back(data);
    while (fw_cfg_addr.size() != 0) @(posedge clk_i);
    repeat (40) @(posedge clk_i);
  endtask

  task automatic set_feature(logic [7:0] fid, logic [31:0] cdw11, string what);
    tb_cmd c;
    c = admin_cmd(AdmSetFeatures, fid, cdw11);
    run_admin(c);
    expect_status(c, StOk, what);
    repeat (40) @(posedge clk_i);
  endtask

  function automatic bit pba_bit(logic [63:0] pba, int v);
    return pba[v%64];
  endfunction

  // ---------------------------------------------------------------------------
  // INTERRUPT COALESCING AND VECTOR CONFIGURATION
  // ---------------------------------------------------------------------------
  task automatic t_intr_coalesce();
    tb_cmd c;
    longint unsigned b[$], lo[$], hi[$], from, prescale, sweep, first;
    int unsigned thr, ticks;
    power_on();
    ctrl_enable(0, 6, 4, 16);
    pair(1, 64);
    pair(2, 64);
    create_cq(3, 16, 1, 3, 0, c);
    expect_status(c, StOk, "Create CQ 3 with IEN 0");
    create_sq(3, 16, 3, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 3");
    sweep = SweepCycles;
    prescale = Enterprise ? 2000 : 400;

    // Count only: the timer is stopped, THR 3 makes every fourth entry due
    step("coalescing by count, timer stopped");
    fw_setting(ApbTimerPrescale, 0);
    thr = 3;
    set_feature(FidIntCoalescing, {16'h0, 8'd5, 8'(thr)}, "Set Features 08h THR 3 TIME 5");
    from = cycle;
    lo.delete();
    hi.delete();
    for (int group = 0; group < 3; group++) begin
      for (int i = 0; i <= thr; i++) begin
        entry_burst(1, 1, 1, b);
        if (i == thr) begin
          lo.push_back(b[0]);
          hi.push_back(b[0] + OfferLatency);
        end
        repeat (urange(150, 400)) @(posedge clk_i);
      end
    end
    check_offers(1, from, lo, hi, "THR 3, entries one at a time");

    // Four entries at once make one message
    from = cycle;
    entry_burst(2, thr + 1, 2, b);
    repeat (300) @(posedge clk_i);
    check_offers(2, from, '{b[thr]}, '{b[thr] + OfferLatency}, "THR 3, four entries at once");

    // Time only: THR 255 is never reached. The delay is between TIME - 1 and TIME ticks, and the sweep
    // over the vectors may see it up to 4/3 x NumVectors clocks late.
    step("coalescing by time");
    fw_setting(ApbTimerPrescale, 32'(prescale));
    ticks = 3;
    set_feature(FidIntCoalescing, {16'h0, 8'(ticks), 8'd255}, "Set Features 08h THR 255 TIME 3");
    from = cycle;
    entry_burst(1, 1, 1, b);
    first = b[0];
    repeat (ticks * prescale + sweep + 300) @(posedge clk_i);
    check_offers(1, from, '{first + (ticks - 1) * prescale}, '{first + ticks * prescale + sweep + OfferLatency},
                 "TIME 3, one entry");
    from = cycle;
    entry_burst(1, 5, 1, b);
    first = b[0];
    if (b[4] >= first + (ticks - 1) * prescale) fail("tb: five entries spread over more than TIME - 1 ticks");
    repeat (ticks * prescale + sweep + 300) @(posedge clk_i);
    check_offers(1, from, '{first + (ticks - 1) * prescale}, '{first + ticks * prescale + sweep + OfferLatency},
                 "TIME 3, five entries inside one time");

    // Count before time, with both set
    set_feature(FidIntCoalescing, {16'h0, 8'd20, 8'd3}, "Set Features 08h THR 3 TIME 20");
    from = cycle;
    entry_burst(2, 4, 2, b);
    repeat (400) @(posedge clk_i);
    check_offers(2, from, '{b[3]}, '{b[3] + OfferLatency}, "THR 3 TIME 20, four entries at once");

    // TIME 0 makes every entry due at once
    step("TIME 0");
    set_feature(FidIntCoalescing, {16'h0, 8'd0, 8'd255}, "Set Features 08h THR 255 TIME 0");
    from = cycle;
    lo.delete();
    hi.delete();
    for (int i = 0; i < 3; i++) begin
      entry_burst(1, 1, 1, b);
      lo.push_back(b[0]);
      hi.push_back(b[0] + OfferLatency);
      repeat (300) @(posedge clk_i);
    end
    check_offers(1, from, lo, hi, "TIME 0");

    // The admin vector is never aggregated: every admin entry has its own message
    step("admin vector with THR 3 TIME 20");
    set_feature(FidIntCoalescing, {16'h0, 8'd20, 8'd3}, "Set Features 08h THR 3 TIME 20");
    repeat (300) @(posedge clk_i);
    from = cycle;
    for (int i = 0; i < 4; i++) begin
      c = admin_cmd(AdmGetFeatures, {21'h0, 3'b000, FidNumQueues});
      run_admin(c);
      repeat (300) @(posedge clk_i);
    end
    irq_cycles(irq_entries, 0, from, b);
    lo = b;
    hi.delete();
    foreach (b[i]) hi.push_back(b[i] + OfferLatency);
    if (b.size() != 4) fail($sformatf("%0d admin entries counted on vector 0, expected 4", b.size()));
    check_offers(0, from, lo, hi, "admin vector, THR 3");

    // Interrupt Vector Configuration: coalescing disabled on vector 2 only
    step("Set Features 09h, CD on vector 2");
    set_feature(FidIntVectorCfg, {15'h0, 1'b1, 16'd2}, "Set Features 09h vector 2 CD 1");
    from = cycle;
    lo.delete();
    hi.delete();
    for (int i = 0; i < 4; i++) begin
      entry_burst(2, 1, 2, b);
      lo.push_back(b[0]);
      hi.push_back(b[0] + OfferLatency);
      repeat (300) @(posedge clk_i);
    end
    check_offers(2, from, lo, hi, "vector 2 with CD 1");
    entry_burst(1, 4, 1, b);
    repeat (300) @(posedge clk_i);
    check_offers(1, from, '{b[3]}, '{b[3] + OfferLatency}, "vector 1 beside a CD vector");

    step("Set Features 09h, CD cleared on vector 2");
    set_feature(FidIntVectorCfg, {15'h0, 1'b0, 16'd2}, "Set Features 09h vector 2 CD 0");
    from = cycle;
    entry_burst(2, 4, 2, b);
    repeat (300) @(posedge clk_i);
    check_offers(2, from, '{b[3]}, '{b[3] + OfferLatency}, "vector 2 with CD 0 again");

    // A CQ with IEN 0 never makes a message
    step("CQ with IEN 0");
    set_feature(FidIntCoalescing, 32'h0, "Set Features 08h THR 0 TIME 0");
    from = cycle;
    for (int i = 0; i < 3; i++) begin
      c = flush_cmd();
      submit(sqs[3], c);
      wait_cmd(c);
    end
    repeat (300) @(posedge clk_i);
    check_no_offers(3, from, "CQ 3 with IEN 0");
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // VECTOR MASK, FUNCTION MASK AND MSI-X ENABLE
  // ---------------------------------------------------------------------------
  task automatic t_intr_mask();
    longint unsigned b[$], from, at;
    logic [63:0] pba;
    power_on();
    ctrl_enable(0, 6, 4, 16);
    pair(1, 64);
    pair(2, 64);

    // Vector mask: entries set the PBA bit, the unmask sends one message for all of them
    step("vector 1 masked");
    msix_mask(1, 1);
    from = cycle;
    entry_burst(1, 1, 1, b);
    repeat (100) @(posedge clk_i);
    rd64(MsixPbaBase, pba);
    if (!pba_bit(pba, 1) || pba_bit(pba, 2)) fail($sformatf("PBA %h with vector 1 masked and one entry", pba));
    for (int v = NumVectors; v < 64; v++)
      if (pba[v]) fail($sformatf("PBA %h has bit %0d set, at or above NumVectors", pba, v));
    if (pba_bit(pba, 1)) cover_hit("pba_set");
    entry_burst(1, 2, 1, b);
    entry_burst(2, 1, 2, b);
    repeat (200) @(posedge clk_i);
    check_offers(2, from, '{b[0]}, '{b[0] + OfferLatency}, "vector 2 beside a masked vector");
    check_no_offers(1, from, "vector 1 masked");
    msix_mask(1, 0);
    at = cycle;
    repeat (SweepCycles + 300) @(posedge clk_i);
    check_offers(1, from, '{bar_w_cycle}, '{at + SweepCycles + OfferLatency}, "vector 1 unmasked");
    rd64(MsixPbaBase, pba);
    if (pba_bit(pba, 1)) fail($sformatf("PBA %h, vector 1 bit still set after its message", pba));

    // The message carries the table entry as it is when first offered
    step("table entry rewritten while masked");
    msix_mask(1, 1);
    from = cycle;
    entry_burst(1, 1, 1, b);
    vec_addr[1] = 64'h0000_0001_FEE0_1230;
    vec_data[1] = 32'h5A5A_0001;
    wr32(18'(MsixTableBase + 16 + 0), vec_addr[1][31:0]);
    wr32(18'(MsixTableBase + 16 + 4), vec_addr[1][63:32]);
    wr32(18'(MsixTableBase + 16 + 8), vec_data[1]);
    msix_mask(1, 0);
    at = cycle;
    repeat (SweepCycles + 300) @(posedge clk_i);
    check_offers(1, from, '{bar_w_cycle}, '{at + SweepCycles + OfferLatency}, "vector 1 with a new table entry");

    // Function mask and MSI-X Enable hold every vector
    for (int round = 0; round < 2; round++) begin
      string what;
      what = round ? "MSI-X disabled" : "function masked";
      step(what);
      repeat (200) @(posedge clk_i);
      if (round) cfg_msix_enable = 1'b0;
      else cfg_msix_mask = 1'b1;
      repeat (20) @(posedge clk_i);
      from = cycle;
      entry_burst(1, 2, 1, b);
      entry_burst(2, 1, 2, b);
      repeat (200) @(posedge clk_i);
      rd64(MsixPbaBase, pba);
      if (!pba_bit(pba, 1) || !pba_bit(pba, 2)) fail($sformatf("PBA %h, %s with entries on vectors 1 and 2", pba, what));
      check_no_offers(1, from, what);
      check_no_offers(2, from, what);
      at = cycle;
      if (round) cfg_msix_enable = 1'b1;
      else cfg_msix_mask = 1'b0;
      // Two held messages may take a sweep each
      repeat (2 * (SweepCycles + OfferLatency) + 200) @(posedge clk_i);
      check_offers(1, from, '{at}, '{at + 2 * (SweepCycles + OfferLatency)}, {what, ", then allowed"});
      check_offers(2, from, '{at}, '{at + 2 * (SweepCycles + OfferLatency)}, {what, ", then allowed"});
      rd64(MsixPbaBase, pba);
      if (pba_bit(pba, 1) || pba_bit(pba, 2)) fail($sformatf("PBA %h after the messages", pba));
    end
    traffic(40, '{1, 2});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // INVALID DOORBELLS
  // ---------------------------------------------------------------------------
  // Writes one doorbell dword without the host's bookkeeping, so a write that the design
  // wrongly takes shows up as a fetch past the doorbell or a CQ overrun.
  task automatic db_raw(input logic [17:0] addr, input logic [15:0] value, input logic [3:0] strb);
    logic [1:0] resp;
    logic [31:0] d;
    d = {16'($urandom), value};
    bar_write(addr, {d, d}, addr[2] ? {strb, 4'h0} : {4'h0, strb}, 2, resp);
    if (resp != AxiOkay) fail($sformatf("doorbell write %h got resp %0d", addr, resp));
  endtask

  function automatic logic [31:0] db_arg(logic [15:0] value, int qid, int cause, bit cq);
    return {cq, 1'b0, 2'(cause), 12'(qid), value};
  endfunction

  task automatic bad_db(input bit cq, input int qid, input logic [15:0] value, input int cause, input string what);
    int e;
    e = evt_code.size();
    step($sformatf("bad doorbell: %s", what));
    db_raw(cq ? cq_db(qid) : sq_db(qid), value, 4'hF);
    expect_event(e, EvtBadDoorbell, db_arg(value, qid, cause, cq), 32'hBFFF_FFFF, what);
    expect_no_event(e + 1, what, 100);
    bad_db_count++;
  endtask

  task automatic ignored_db(input logic [17:0] addr, input logic [15:0] value, input logic [3:0] strb,
                            input string what);
    int e;
    e = evt_code.size();
    step($sformatf("ignored doorbell: %s", what));
    db_raw(addr, value, strb);
    expect_no_event(e, what);
  endtask

  int bad_db_count;

  task automatic t_bad_doorbell();
    tb_cmd c, held[$];
    int unsigned h, n, top;
    int e0;
    bit traffic_done;
    power_on();
    ignored_db(sq_db(0), 1, 4'hF, "admin SQ tail before the enable");
    ctrl_enable(0, 6, 4, 8);

    // Allocation of four queues each, so queue 5 is above the count and missing
    c = admin_cmd(AdmSetFeatures, FidNumQueues, {16'd3, 16'd3});
    run_admin(c);
    expect_status(c, StOk, "Number of Queues 4/4");
    e0 = evt_code.size();
    bad_db_count = 0;
    pair(1, 64, -1, 16);
    pair(2, 32);

    // Valid traffic on queue pair 2 throughout
    traffic_done = 0;
    fork
      begin
        traffic(150, '{2});
        traffic_done = 1;
      end
    join_none

    // Missing queues
    top = NumIoQueues;
    bad_db(0, 3, 16'($urandom), 0, "SQ 3 tail, queue not created");
    bad_db(1, 4, 16'($urandom), 0, "CQ 4 head, queue not created");
    bad_db(0, 5, 16'h0001, 0, "SQ 5 tail, above the allocated count");
    bad_db(1, top, 16'hFFFF, 0, "CQ head of the highest doorbell, not created");
    bad_db(0, top, 16'h0000, 0, "SQ tail of the highest doorbell, not created");

    // Values at or above the size
    bad_db(0, 1, 16'd64, 1, "SQ 1 tail equal to the size");
    bad_db(0, 1, 16'hFFFF, 1, "SQ 1 tail 65535");
    bad_db(1, 1, 16'd16, 1, "CQ 1 head equal to the size");
    bad_db(1, 1, 16'd16 + 16'($urandom % 1000), 1, "CQ 1 head above the size");

    // CQ head beyond the posted tail, first with nothing posted
    h = cqs[1].db_head;
    bad_db(1, 1, 16'((h + urange(1, 15)) % 16), 2, "CQ 1 head beyond the tail, CQ empty");

    // Then with three entries posted and held by the host
    cq_hold[1] = 1;
    for (int i = 0; i < 3; i++) begin
      c = flush_cmd();
      submit(sqs[1], c);
      held.push_back(c);
    end
    foreach (held[i]) while (!held[i].posted) @(posedge clk_i);
    repeat (100) @(posedge clk_i);
    h = cqs[1].db_head;
    bad_db(1, 1, 16'((h + 4) % 16), 2, "CQ 1 head one past the posted tail");
    bad_db(1, 1, 16'((h + 15) % 16), 2, "CQ 1 head just behind the old head");

    // A head taken wrongly would free slots that the host still holds
    step("CQ 1 filled while the host holds it");
    for (int i = 0; i < 14; i++) begin
      c = flush_cmd();
      submit(sqs[1], c);
      held.push_back(c);
    end
    repeat (2000) @(posedge clk_i);
    n = 0;
    foreach (held[i]) if (held[i].posted) n++;
    if (n != 15) fail($sformatf("CQ 1 of 16 holds %0d posted entries with the host consuming none", n));
    cq_hold[1] = 0;
    foreach (held[i]) wait_cmd(held[i]);
    held.delete();

    // Strobes without bytes 0 and 1 both set leave the doorbell untouched, with no check and no event
    c = flush_cmd();
    submit(sqs[1], c, 0);
    ignored_db(sq_db(1), 16'(sqs[1].tail), 4'b0001, "SQ 1 tail, byte 0 strobe only");
    ignored_db(sq_db(1), 16'(sqs[1].tail), 4'b0010, "SQ 1 tail, byte 1 strobe only");
    ignored_db(sq_db(1), 16'(sqs[1].tail), 4'b1101, "SQ 1 tail, byte 1 strobe clear");
    ignored_db(sq_db(1), 16'hFFFF, 4'b1100, "SQ 1 tail, bytes 2 and 3 only");
    ignored_db(cq_db(1), 16'hFFFF, 4'b0001, "CQ 1 head above the size, byte 0 strobe only");
    if (c.fetched) fail("a doorbell write without both low strobes was taken");
    begin
      logic [1:0] resp;
      logic [31:0] d;
      int e;
      e = evt_code.size();
      step("SQ 1 tail with strobes of bytes 0 and 1 only");
      d = {16'hFFFF, 16'(sqs[1].tail)};
      bar_write(sq_db(1), {d, d}, (sq_db(1) & 4) ? 8'h30 : 8'h03, 2, resp, -1, sqs[1].tail, -1, 0, 1);
      if (resp != AxiOkay) fail($sformatf("SQ 1 doorbell resp %0d", resp));
      wait_cmd(c);
      expect_no_event(e, "SQ 1 tail with two strobes");
    end

    // Doorbells past the last queue are ignored without an event
    ignored_db(sq_db(top + 1), 16'h0001, 4'hF, "SQ tail past the last queue");
    ignored_db(cq_db(top + 1), 16'h0001, 4'hF, "CQ head past the last queue");
    ignored_db(18'h7FF8, 16'h0001, 4'hF, "last dword pair of the doorbell range");
    ignored_db(18'h7FFC, 16'h0001, 4'hF, "last dword of the doorbell range");

    // Queues that were missing start from slot 0 once created
    step("queue pair 3 created after its bad doorbell");
    pair(3, 8);
    traffic(20, '{1, 3});
    while (!traffic_done) @(posedge clk_i);
    wait_idle();
    repeat (400) @(posedge clk_i);
    if (evt_code.size() != e0 + bad_db_count)
      fail($sformatf("%0d events for %0d invalid doorbells", evt_code.size() - e0, bad_db_count));
  endtask

  // ---------------------------------------------------------------------------
  // AXI ERRORS ON THE MANAGER PORT
  // ---------------------------------------------------------------------------
  task automatic err_data(tb_sq q, bit to_host, output tb_cmd c);
    tb_shape_t s;
    s = shape_plain();
    s.err = 4;
    submit_io(q, to_host, urange(0, 31), s, 1, c);
    if (c.ok_status.size() != 1 || c.ok_status[0] != st(SctGeneric, ScDataXferError))
      fail("reference model does not give Data Transfer Error for an AXI error on data");
  endtask

  // The first line of the data PRP list answers with an error
  task automatic err_prp_list(tb_sq q, bit to_host, output tb_cmd c, output longint unsigned line);
    tb_shape_t s;
    int key;
    s = shape_plain();
    while (q.space() == 0) @(posedge clk_i);
    key = (q.qid << 16) | q.next_cid;
    c = io_cmd(to_host, 8 * urange(3, 6) * (page_bytes() / 4096) - 1, s, key);
    line = c.sqe[32*8+:64];
    mem.set_err(line, 8, 1);
    c.ok_status.delete();
    c.ok_status.push_back(st(SctGeneric, ScDataXferError));
    submit(q, c);
    if (c.key() != key) fail("tb: CID changed between data placement and submit");
  endtask

  // SGL whose only segment answers with an error
  task automatic err_sgl_segment(tb_sq q, bit to_host, output tb_cmd c, output longint unsigned seg);
    int owner;
    logic [127:0] descs[$];
    while (q.space() == 0) @(posedge clk_i);
    owner = (q.qid << 16) | q.next_cid;
    c = sgl_cmd(to_host, 7);
    descs = '{sgl_block(c, owner, 0, 1024, 64), sgl_block(c, owner, 1024, 3072, 4096 - 512)};
    seg = sgl_segment(c, owner, descs);
    mem.set_err(seg, 32, 1);
    c.sqe[32*6+:128] = sgl_desc(SglLastSegment, seg, 32);
    c.ok_status.push_back(st(SctGeneric, ScDataXferError));
    submit(q, c);
  endtask

  task automatic t_axi_err_kinds();
    tb_cmd c, cmds[$];
    longint unsigned lines[$], a;
    int e;
    logic [1:0] resp;
    logic [31:0] dw3;
    power_on();
    for (int round = 0; round < 2; round++) begin
      resp = round ? AxiDecErr : AxiSlvErr;
      u_mem.err_resp = resp;
      note($sformatf("host memory answers error lines with %s", round ? "DECERR" : "SLVERR"));

      // Errors that end one command, with good commands around them
      ctrl_enable(round, 6, 4, 8);
      pair(1, 64);
      pair(2, 64, 1);
      e = evt_code.size();
      for (int i = 0; i < 3; i++) begin
        step("AXI error on a data read");
        err_data(sqs[1], 0, c);
        cmds.push_back(c);
        step("AXI error on a data write");
        err_data(sqs[2], 1, c);
        cmds.push_back(c);
        step("AXI error on a data PRP list read");
        err_prp_list(sqs[1 + i % 2], i % 2, c, a);
        cmds.push_back(c);
        lines.push_back(a);
        if (SglEn) begin
          step("AXI error on an SGL segment read");
          err_sgl_segment(sqs[1 + i % 2], i % 2, c, a);
          cmds.push_back(c);
          lines.push_back(a);
        end
        traffic(10, '{1, 2}, 0, 1);
      end
      wait_idle();
      foreach (cmds[i])
        if (cmds[i].status != st(SctGeneric, ScDataXferError))
          fail($sformatf("SQ %0d CID %0d ended %s", cmds[i].sqid, cmds[i].cid, st_str(cmds[i].status)));
      foreach (lines[i]) mem.set_err(lines[i], 32, 0);
      cmds.delete();
      lines.delete();
      expect_no_event(e, "AXI errors on data");

      // SQ fetch
      step("AXI error on an SQ fetch");
      a = sqs[1].slot_addr(sqs[1].tail);
      mem.set_err(a, 64, 1);
      c = flush_cmd();
      submit(sqs[1], c);
      expect_fatal("SQ fetch error", sqs[2]);
      expect_event(e, EvtFatalAxi, {22'h0, resp, 8'h00}, 32'h0000_0303, "SQ fetch error");
      expect_no_event(e + 1, "SQ fetch error");
      mem.set_err(a, 64, 0);
      recover("SQ fetch error");

      // CQ entry write. The slot keeps the old phase, so the host never takes it.
      ctrl_enable(0, 6, 4, 8);
      pair(1, 64);
      pair(2, 64, 1);
      traffic(10, '{1, 2});
      wait_idle();
      step("AXI error on a CQ entry write");
      e = evt_code.size();
      a = cqs[1].slot_addr(cqs[1].head);
      dw3 = mem.rd32(a + 12);
      dw3[16] = !cqs[1].phase;
      mem.wr32(a + 12, dw3);
      mem.set_err(a, 16, 1);
      c = flush_cmd();
      submit(sqs[1], c);
      expect_fatal("CQ entry write error", sqs[2]);
      expect_event(e, EvtFatalAxi, {22'h0, resp, 8'h01}, 32'h0000_0303, "CQ entry write error");
      expect_no_event(e + 1, "CQ entry write error");
      mem.set_err(a, 16, 0);
      recover("CQ entry write error");

      // Queue page walk of a PRP-list SQ, whose list pages fail once the Create has walked them.
      // The walk must read the pointer of page 1 before entry 64 is fetched.
      if (!CapCqr) begin
        ctrl_enable(0, 6, 4, 8);
        pair(2, 64);
        create_cq(1, 256, 1, 1, 1, c);
        expect_status(c, StOk, "Create CQ 1");
        create_sq(1, 256, 1, 0, 0, 0, c);
        expect_status(c, StOk, "Create PRP-list SQ 1");
        step("AXI error on a queue page walk");
        e = evt_code.size();
        foreach (sqs[1].list_base[i]) mem.set_err(sqs[1].list_base[i], page_bytes(), 1);
        for (int i = 0; i < 70; i++) begin
          c = flush_cmd();
          submit(sqs[1], c, i == 69);
        end
        expect_fatal("queue page walk error", sqs[2]);
        expect_event(e, EvtFatalAxi, {22'h0, resp, 8'h02}, 32'h0000_0303, "queue page walk error");
        expect_no_event(e + 1, "queue page walk error");
        if (sqs[1].fetched_total >= 64)
          fail($sformatf("%0d entries of the PRP-list SQ fetched with its list failing", sqs[1].fetched_total));
        foreach (sqs[1].list_base[i]) mem.set_err(sqs[1].list_base[i], page_bytes(), 0);
        recover("queue page walk error");
      end
    end

    // Normal traffic after both fatal errors
    u_mem.err_resp = AxiSlvErr;
    ctrl_enable(0, 6, 4, 8);
    identify();
    pair(1, 32);
    traffic(40, '{1});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // FTL RESPONSE OF AN UNKNOWN KIND
  // ---------------------------------------------------------------------------
  task automatic t_ftl_bad_kind();
    hn_be_rsp_t r;
    int e;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 32);
    pair(2, 32, 1);
    traffic(40, '{1, 2});
    wait_idle();

    step("be_rsp of kind 3");
    e = evt_code.size();
    r = '0;
    r.kind = hn_rsp_kind_e'(2'd3);
    r.tag = TagW'(NumAdminTags + 5);
    u_ftl.inject_rsp(r);
    expect_fatal("be_rsp kind 3", sqs[2]);
    expect_event(e, EvtProtocol, {4'h0, 4'd7, 1'b0, 1'b0, 22'h0}, 32'h0F40_0000, "be_rsp kind 3");
    expect_no_event(e + 1, "be_rsp kind 3");
    recover("be_rsp kind 3");

    ctrl_enable(0, 6, 4, 8);
    pair(1, 32);
    traffic(40, '{1});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // WEIGHTED ROUND ROBIN WITH URGENT CLASS
  // ---------------------------------------------------------------------------
  bit wrr_feed;

  // Keeps every SQ of the list at least 64 entries ahead of its fetches
  task automatic wrr_feeder(int qids[$]);
    tb_cmd c;
    while (wrr_feed) begin
      foreach (qids[i]) begin
        tb_sq q;
        q = sqs[qids[i]];
        if (q.tail_pos - q.fetched_total < 64 && q.space() >= 32)
          for (int k = 0; k < 32; k++) begin
            c = flush_cmd();
            submit(q, c, k == 31);
          end
      end
      repeat (4) @(posedge clk_i);
    end
  endtask

  function automatic longint unsigned fetched_sum(int qids[$]);
    longint unsigned n;
    n = 0;
    foreach (qids[i]) n += sqs[qids[i]].fetched_total;
    return n;
  endfunction

  function automatic longint unsigned waiting_sum(int qids[$]);
    longint unsigned n;
    n = 0;
    foreach (qids[i]) n += sqs[qids[i]].tail_pos - sqs[qids[i]].fetched_total;
    return n;
  endfunction

  // Shares are counted over a whole number of rounds of HPW + MPW + LPW + 3 fetched commands, so the
  // order of the classes inside a round does not matter.
  task automatic t_wrr_classes();
    int unsigned hpw[3] = '{7, 31, 255};
    int unsigned mpw[3] = '{3, 15, 63};
    int unsigned lpw[3] = '{1, 0, 7};
    int unsigned ab[3] = '{0, 2, 7};
    int urgent[$] = '{1, 2};
    int high_sqs[$] = '{3, 4, 5};
    int medium_sqs[$] = '{6, 7};
    int low_sqs[$] = '{8, 9, 10};
    int weighted[$];
    tb_cmd c;
    power_on();
    if (!WrrEn) begin
      note("no weighted round robin in this build");
      return;
    end
    ctrl_enable(0, 6, 4, 16, 1);
    create_cq(1, 4096, 1, 1, 1, c);
    expect_status(c, StOk, "Create CQ 1");
    create_cq(2, 4096, 1, 2, 1, c);
    expect_status(c, StOk, "Create CQ 2");
    foreach (urgent[i]) begin
      create_sq(urgent[i], 512, 1, 1, 0, 0, c);
      expect_status(c, StOk, "Create urgent SQ");
    end
    foreach (high_sqs[i]) begin
      create_sq(high_sqs[i], 256, 2, 1, 1, 0, c);
      expect_status(c, StOk, "Create high SQ");
    end
    foreach (medium_sqs[i]) begin
      create_sq(medium_sqs[i], 256, 2, 1, 2, 0, c);
      expect_status(c, StOk, "Create medium SQ");
    end
    foreach (low_sqs[i]) begin
      create_sq(low_sqs[i], 256, 2, 1, 3, 0, c);
      expect_status(c, StOk, "Create low SQ");
    end
    weighted = {high_sqs, medium_sqs, low_sqs};
    ftl_fast = 1;
    cq_db_batch = 16;
    cq_poll_gap = 1;

    for (int set = 0; set < 3; set++) begin
      int unsigned round, window, violations;
      longint unsigned count0[3], count1[3], total0, total, weighted_prev, urgent_prev, start;
      step($sformatf("Set Features 01h: HPW %0d MPW %0d LPW %0d AB %0d", hpw[set], mpw[set], lpw[set], ab[set]));
      set_feature(FidArbitration, {8'(hpw[set]), 8'(mpw[set]), 8'(lpw[set]), 5'h0, 3'(ab[set])},
                  "Set Features 01h");
      round = hpw[set] + mpw[set] + lpw[set] + 3;
      window = round * ((1000 + round - 1) / round);

      // Urgent SQs first, then every weighted SQ while the urgent ones still hold entries
      step("urgent SQs filled");
      foreach (urgent[i])
        for (int k = 0; k < 200; k++) begin
          c = flush_cmd();
          submit(sqs[urgent[i]], c, k == 199);
        end
      start = cycle;
      while (fetched_sum(urgent) == 0 && cycle - start < 5000) @(posedge clk_i);
      weighted_prev = fetched_sum(weighted);
      total0 = weighted_prev;
      wrr_feed = 1;
      fork
        wrr_feeder(weighted);
      join_none
      violations = 0;
      urgent_prev = waiting_sum(urgent);
      start = cycle;
      while (waiting_sum(urgent) != 0 && cycle - start < 100000) begin
        @(posedge clk_i);
        if (fetched_sum(weighted) != weighted_prev && urgent_prev > 16) violations++;
        weighted_prev = fetched_sum(weighted);
        urgent_prev = waiting_sum(urgent);
      end
      note($sformatf("urgent SQs drained at cycle %0d, %0d weighted commands fetched meanwhile", cycle,
                     weighted_prev - total0));
      if (waiting_sum(urgent) != 0) fail("urgent SQs not drained");
      if (violations != 0)
        fail($sformatf("%0d weighted fetches while the urgent SQs held more than 16 entries", violations));

      // Shares of the weighted classes under saturation
      step($sformatf("shares over %0d fetched commands", window));
      start = cycle;
      while (fetched_sum(weighted) < weighted_prev + 2 * round + 64) @(posedge clk_i);
      count0 = '{fetched_sum(high_sqs), fetched_sum(medium_sqs), fetched_sum(low_sqs)};
      total0 = count0[0] + count0[1] + count0[2];
      do begin
        @(posedge clk_i);
        total = fetched_sum(weighted);
      end while (total < total0 + window);
      count1 = '{fetched_sum(high_sqs), fetched_sum(medium_sqs), fetched_sum(low_sqs)};
      total = count1[0] + count1[1] + count1[2] - total0;
      for (int k = 0; k < 3; k++) begin
        real want, got;
        int unsigned w;
        w = (k == 0) ? hpw[set] : (k == 1) ? mpw[set] : lpw[set];
        want = real'(w + 1) / real'(round);
        got = real'(count1[k] - count0[k]) / real'(total);
        $display("FIGURE wrr weights %0d/%0d/%0d AB %0d class %0d share %0.3f, configured %0.3f", hpw[set], mpw[set],
                 lpw[set], ab[set], k + 1, got, want);
        if (got - want > 0.03 || want - got > 0.03)
          fail($sformatf("class %0d share %0.3f, configured %0.3f (weights %0d/%0d/%0d, AB %0d)", k + 1, got, want,
                         hpw[set], mpw[set], lpw[set], ab[set]));
      end
      wrr_feed = 0;
      wait_idle(400000);
    end
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM INITIAL STATE
  // ---------------------------------------------------------------------------
  // Run with the simulator's random two-state start of the design: smoke, then a short mix
  task automatic t_random_init();
    tb_cmd rd, wr, c;
    int qids[$] = '{1, 2, 3};
    power_on();
    ctrl_enable(0, 6, 4, 8);
    identify();
    pair(1, 16);
    submit_io(sqs[1], 1, 7, shape_plain(), 1, rd);
    wait_cmd(rd);
    submit_io(sqs[1], 0, 7, shape_plain(), 1, wr);
    wait_cmd(wr);
    create_cq(2, 40, 1, -1, 1, c);
    expect_status(c, StOk, "Create CQ 2");
    create_sq(2, 24, 2, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 2");
    create_sq(3, 9, 1, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 3");
    traffic(100, qids);
    wait_idle();
    for (int q = 1; q <= 3; q++) begin
      delete_sq(q, c);
      expect_status(c, StOk, "Delete SQ");
    end
    for (int q = 1; q <= 2; q++) begin
      delete_cq(q, c);
      expect_status(c, StOk, "Delete CQ");
    end
  endtask

  // ---------------------------------------------------------------------------
  // ENTRIES THAT MEET A DUE MESSAGE
  // ---------------------------------------------------------------------------
  // Host memory holds the write responses of CQ entries from here on
  task automatic cq_b_hold();
    u_mem.b_stall = 0;
    u_mem.hold_b_id_lo = IdCplBase;
    u_mem.hold_b_id_hi = IdPgBase - 1;
  endtask

  // Waits until count entry writes wait for their write responses, then lets all of them go at once
  task automatic cq_b_release(input int count, input string what);
    longint unsigned t0;
    int n;
    t0 = cycle;
    do begin
      @(posedge clk_i);
      n = 0;
      foreach (u_mem.b_q[i]) if (u_mem.b_q[i].is_cq && u_mem.b_q[i].due <= cycle) n++;
    end while (n < count && cycle - t0 < 20000);
    if (n < count) fail($sformatf("%s: %0d of %0d CQ entry writes issued with their write responses held", what, n,
                                  count));
    u_mem.hold_b_id_lo = 1;
    u_mem.hold_b_id_hi = 0;
  endtask

  // Waits for count more entries counted on vector v, and returns their write response cycles
  task automatic entries_seen(input int v, input longint unsigned from, input int count, input string what,
                              output longint unsigned b[$]);
    longint unsigned t0;
    t0 = cycle;
    while (irq_count(irq_entries, v, from) < count && cycle - t0 < 20000) @(posedge clk_i);
    irq_cycles(irq_entries, v, from, b);
    if (b.size() != count) fail($sformatf("%s: %0d entries counted on vector %0d, expected %0d", what, b.size(), v,
                                          count));
  endtask

  function automatic string cycle_list(longint unsigned c[$]);
    string list;
    list = "";
    foreach (c[i]) list = {list, $sformatf(" %0d", c[i])};
    return list;
  endfunction

  // Each message of vector v from cycle from on covers the entries before its first offer that the
  // message before it left, and must cover at least one. No entry is left without a message.
  function automatic void check_covered(int v, longint unsigned from, string what);
    longint unsigned e[$], o[$];
    int k, n;
    irq_cycles(irq_entries, v, from, e);
    irq_cycles(irq_offers, v, from, o);
    note($sformatf("%s: vector %0d entries at%s, messages at%s", what, v, cycle_list(e), cycle_list(o)));
    k = 0;
    foreach (o[i]) begin
      n = 0;
      while (k < e.size() && e[k] < o[i]) begin
        k++;
        n++;
      end
      if (n == 0) fail($sformatf("%s: vector %0d message %0d at cycle %0d with no entry since the message before", what,
                                 v, i, o[i]));
    end
    if (k < e.size()) fail($sformatf("%s: vector %0d entry at cycle %0d has no message", what, v, e[k]));
  endfunction

  task automatic t_intr_entry_cover();
    tb_cmd c, held[$];
    longint unsigned b[$], o[$], from, prescale, first, t0;
    int unsigned ticks, thr, after;
    power_on();
    u_msix.stall_pct = 0;
    ctrl_enable(0, 6, 4, 16);
    create_cq(1, 32, 1, 0, 1, c);
    expect_status(c, StOk, "Create CQ 1 on vector 0");
    create_sq(1, 32, 1, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 1");
    pair(2, 32);
    repeat (500) @(posedge clk_i);

    // Vector 0 makes a message due at every entry, and one message covers the six
    step("six entries on vector 0, write responses in six cycles");
    ftl_hold = 1;
    for (int i = 0; i < 6; i++) begin
      c = flush_cmd();
      submit(sqs[1], c, i == 5);
      held.push_back(c);
    end
    t0 = cycle;
    foreach (held[i]) while (!held[i].at_ftl && cycle - t0 < 20000) @(posedge clk_i);
    repeat (100) @(posedge clk_i);
    from = cycle;
    cq_b_hold();
    ftl_hold = 0;
    cq_b_release(6, "vector 0");
    entries_seen(0, from, 6, "vector 0", b);
    if (b.size() != 6) return;
    repeat (600) @(posedge clk_i);
    check_covered(0, from, "six entries on vector 0");
    irq_cycles(irq_offers, 0, from, o);
    if (o.size() != 0 && o[0] > b[0] + OfferLatency)
      fail($sformatf("vector 0: first message at cycle %0d, more than %0d cycles after the entry at %0d", o[0],
                     OfferLatency, b[0]));

    step("one more entry on vector 0");
    from = cycle;
    c = flush_cmd();
    submit(sqs[1], c);
    wait_cmd(c);
    entries_seen(0, from, 1, "vector 0, one more entry", b);
    if (b.size() != 1) return;
    repeat (300) @(posedge clk_i);
    check_offers(0, from, '{b[0]}, '{b[0] + OfferLatency}, "vector 0, one more entry");

    // THR 2 and TIME 2 on vector 2. Entries taken before the first offer count towards that message.
    step("vector 2 with THR 2 TIME 2, five write responses in five cycles");
    prescale = Enterprise ? 2000 : 400;
    fw_setting(ApbTimerPrescale, 32'(prescale));
    thr = 2;
    ticks = 2;
    set_feature(FidIntCoalescing, {16'h0, 8'(ticks), 8'(thr)}, "Set Features 08h THR 2 TIME 2");
    from = cycle;
    cq_b_hold();
    for (int i = 0; i < 5; i++) begin
      c = flush_cmd();
      submit(sqs[2], c, i == 4);
    end
    cq_b_release(5, "vector 2");
    entries_seen(2, from, 5, "vector 2", b);
    if (b.size() != 5) return;
    repeat (50) @(posedge clk_i);
    irq_cycles(irq_offers, 2, from, o);
    note($sformatf("vector 2: write responses at%s, messages at%s", cycle_list(b), cycle_list(o)));
    if (o.size() == 0 || o[0] < b[thr] || o[0] > b[thr] + OfferLatency)
      fail($sformatf("vector 2: first message at%s, expected one from the entry at %0d within %0d cycles",
                     cycle_list(o), b[thr], OfferLatency));
    else begin
      // Entries taken from the first offer on start the next count and time
      after = 0;
      first = 0;
      foreach (b[i])
        if (b[i] >= o[0]) begin
          if (after == 0) first = b[i];
          after++;
        end
      repeat (ticks * prescale + SweepCycles + 300) @(posedge clk_i);
      if (after == 0)
        check_offers(2, from, '{o[0]}, '{o[0]}, "vector 2, every entry before the first offer");
      else
        check_offers(2, from, '{o[0], first + (ticks - 1) * prescale},
                     '{o[0], first + ticks * prescale + SweepCycles + OfferLatency},
                     "vector 2, entries after the offer");
    end

    step("vector 2, three more entries");
    from = cycle;
    cq_b_hold();
    for (int i = 0; i <= thr; i++) begin
      c = flush_cmd();
      submit(sqs[2], c, i == thr);
    end
    cq_b_release(thr + 1, "vector 2, three more");
    entries_seen(2, from, thr + 1, "vector 2, three more", b);
    if (b.size() != thr + 1) return;
    repeat (300) @(posedge clk_i);
    check_offers(2, from, '{b[thr]}, '{b[thr] + OfferLatency}, "vector 2, THR + 1 more entries");
    check_covered(2, from, "vector 2, THR + 1 more entries");
    set_feature(FidIntCoalescing, 32'h0, "Set Features 08h THR 0 TIME 0");
    host_writes(40, '{1, 2});
  endtask

  // ---------------------------------------------------------------------------
  // DRAIN IN THE FATAL STATE
  // ---------------------------------------------------------------------------
  int unsigned cpl_aw_count;  // CQ entry writes issued

  always @(posedge clk_i) if (m_awvalid && m_awready && m_awid >= IdCplBase && m_awid < IdPgBase) cpl_aw_count++;

  // The specification bounds no DATA request, so we allow a few thousand cycles for one of 4 KiB
  localparam int unsigned DrainDoneCycles = 5000;

  task automatic t_fatal_drain();
    int unsigned counts[2] = '{16, 24};
    for (int round = 0; round < 2; round++) begin
      tb_cmd c, reads[$];
      tb_shape_t s;
      hn_be_rsp_t r;
      longint unsigned a, t0;
      logic [31:0] dw3;
      int tag, gen, e, status;
      int unsigned aw0, offers0;
      string what;
      what = $sformatf("%0d COMPLETEs in the fatal state", counts[round]);
      reads.delete();
      if (round == 0) power_on();
      ctrl_enable(0, 6, 4, 8);
      pair(1, 64);
      pair(2, 64, 1);
      host_writes(10, '{1, 2});

      step($sformatf("%0d reads of 4 KiB held at the FTL", counts[round] + 4));
      for (int i = 0; i < counts[round] + 4; i++) begin
        s = shape_plain();
        s.off1 = 0;
        submit_io(sqs[1], 1, 7, s, 0, c);
        c.ftl_manual = 1;
        reads.push_back(c);
      end
      ring_sq(sqs[1]);
      t0 = cycle;
      foreach (reads[i]) while (!u_ftl.tag_of(reads[i], tag, gen) && cycle - t0 < 20000) @(posedge clk_i);

      // The slot keeps the old phase, so the host never takes it
      step("SLVERR on a CQ entry write");
      e = evt_code.size();
      a = cqs[1].slot_addr(cqs[1].head);
      dw3 = mem.rd32(a + 12);
      dw3[16] = !cqs[1].phase;
      mem.wr32(a + 12, dw3);
      mem.set_err(a, 16, 1);
      c = flush_cmd();
      submit(sqs[1], c);
      expect_fatal(what, sqs[2]);
      expect_event(e, EvtFatalAxi, {22'h0, AxiSlvErr, 8'h01}, 32'h0000_0303, what);
      mem.set_err(a, 16, 0);
      aw0 = cpl_aw_count;
      offers0 = u_msix.log_q.size();

      step(what);
      for (int i = 0; i < counts[round]; i++) begin
        void'(u_ftl.tag_of(reads[i], tag, gen));
        u_ftl.manual_complete(tag);
      end
      step("DATA request of a held read in the fatal state");
      void'(u_ftl.tag_of(reads[counts[round]], tag, gen));
      r = data_rsp(tag, gen, 9);
      r.total = 4096;
      r.length = 4096;
      u_ftl.expect_done(tag, gen, 9);
      u_ftl.inject_rsp(r);
      t0 = cycle;
      do begin
        @(posedge clk_i);
        status = u_ftl.done_status(tag, gen, 9);
      end while (status == -1 && cycle - t0 < DrainDoneCycles);
      if (status == -1)
        fail($sformatf("%s: no be_done for the DATA request within %0d cycles", what, DrainDoneCycles));
      else if (status != DoneOk)
        fail($sformatf("%s: be_done status %0d for the DATA request, expected DoneOk", what, status));
      else note($sformatf("%s: be_done DoneOk after %0d cycles", what, cycle - t0));

      // The FTL drains the rest, so the reset flushes no command
      for (int i = counts[round]; i < reads.size(); i++) begin
        void'(u_ftl.tag_of(reads[i], tag, gen));
        u_ftl.manual_complete(tag);
      end
      repeat (500) @(posedge clk_i);
      if (cpl_aw_count != aw0) fail($sformatf("%s: %0d CQ entry writes in the fatal state", what, cpl_aw_count - aw0));
      if (u_msix.log_q.size() != offers0)
        fail($sformatf("%s: %0d MSI-X messages in the fatal state", what, u_msix.log_q.size() - offers0));
      recover(what);
      if (u_ftl.open_requests() != 0 || ftl_data_taken != ftl_done_taken)
        fail($sformatf("%s: %0d DATA requests taken, %0d be_done taken, %0d open after the reset", what,
                       ftl_data_taken, ftl_done_taken, u_ftl.open_requests()));
    end

    step("traffic after the reset");
    ctrl_enable(0, 6, 4, 8);
    pair(1, 64);
    host_writes(100, '{1});
  endtask

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  task automatic run_test_periph(string name, output bit found);
    found = 1'b1;
    case (name)
      "bad_doorbell": t_bad_doorbell();
      "axi_err_kinds": t_axi_err_kinds();
      "ftl_bad_kind": t_ftl_bad_kind();
      "random_init": t_random_init();
      "intr_coalesce": t_intr_coalesce();
      "intr_mask": t_intr_mask();
      "intr_entry_cover": t_intr_entry_cover();
      "fatal_drain": t_fatal_drain();
      "wrr_classes": t_wrr_classes();
      default: found = 1'b0;
    endcase
  endtask
