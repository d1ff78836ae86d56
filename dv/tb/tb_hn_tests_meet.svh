  // ---------------------------------------------------------------------------
  // WRITE RESPONSES OF HOST AND CMB ENTRIES AROUND A FIRST OFFER
  // ---------------------------------------------------------------------------
  // Counting state of one vector as the interrupt rules give it
  typedef struct {
    int unsigned thr;  // zero-based entries per message, 0 where every entry makes one due
    int unsigned count;
    bit due;
    longint unsigned due_at;  // write response that made the message due
  } meet_count_t;

  tb_cmd meet_host_pool[$];  // flush commands of SQ 2 held at the FTL
  tb_cmd meet_cmb_pool[$];  // flush commands of SQ 1, whose CQ is in the CMB
  int unsigned meet_trials;
  int unsigned meet_fails;
  int unsigned meet_edge_hits;  // trials with a host write response in the cycle before a first offer
  int unsigned meet_max_fails = 8;
  bit meet_verbose;

  // Replays the write responses e and first offers o of one vector, both in rising cycle order.
  // An offer is taken before the entries of its own cycle, because those count towards the next message.
  function automatic bit meet_replay(inout meet_count_t s, input longint unsigned e[$], input longint unsigned o[$],
                                     input longint unsigned settled, output string why);
    int i, k;
    longint unsigned c;
    i = 0;
    k = 0;
    why = "";
    while (i < e.size() || k < o.size()) begin
      if (k < o.size() && (i == e.size() || o[k] <= e[i])) c = o[k];
      else c = e[i];

      if (k < o.size() && o[k] == c) begin
        if (!s.due) begin
          why = $sformatf("message at cycle %0d with none due", c);
          return 0;
        end
        if (c > s.due_at + OfferLatency) begin
          why = $sformatf("message at cycle %0d, due since the entry at cycle %0d", c, s.due_at);
          return 0;
        end
        s.due = 0;
        k++;
      end

      while (i < e.size() && e[i] == c) begin
        if (!s.due) begin
          s.count++;
          if (s.count == s.thr + 1) begin
            s.due = 1;
            s.due_at = c;
            s.count = 0;
          end
        end
        i++;
      end
    end
    if (s.due && settled > s.due_at + OfferLatency) begin
      why = $sformatf("no message for the one due at the entry at cycle %0d", s.due_at);
      return 0;
    end
    return 1;
  endfunction

  function automatic void meet_insert(inout longint unsigned e[$], input longint unsigned x);
    int i;
    i = 0;
    while (i < e.size() && e[i] <= x) i++;
    e.insert(i, x);
  endfunction

  function automatic string meet_rel(longint unsigned c[$], longint unsigned base);
    string list;
    list = "";
    foreach (c[i]) list = {list, $sformatf(" %0d", longint'(c[i]) - longint'(base))};
    return list;
  endfunction

  // Submits flush commands on SQ 2 and SQ 1 that the FTL takes and holds until the test completes them
  task automatic meet_fill(int unsigned host_count, int unsigned cmb_count);
    tb_cmd c, fresh[$];
    int tag, gen;
    longint unsigned t0;
    for (int unsigned i = 0; i < host_count; i++) begin
      c = flush_cmd();
      c.ftl_manual = 1;
      submit(sqs[2], c, i == host_count - 1);
      fresh.push_back(c);
      meet_host_pool.push_back(c);
    end
    for (int unsigned i = 0; i < cmb_count; i++) begin
      c = flush_cmd();
      c.ftl_manual = 1;
      submit(sqs[1], c, i == cmb_count - 1);
      fresh.push_back(c);
      meet_cmb_pool.push_back(c);
    end
    t0 = cycle;
    foreach (fresh[i]) while (!u_ftl.tag_of(fresh[i], tag, gen) && cycle - t0 < 20000) @(posedge clk_i);
    foreach (fresh[i])
      if (!u_ftl.tag_of(fresh[i], tag, gen)) fail($sformatf("SQ %0d CID %0d not held at the FTL", fresh[i].sqid,
                                                            fresh[i].cid));
  endtask

  // One trial on vector v. The host entries of SQ 2 are written with their write responses held, then
  // released in cycles t0 + rel[i], and the COMPLETE of one SQ 1 command is queued on be_rsp in cycle
  // t0 + cmb_rel. With cmb_counts set the CMB entry counts on v as well, in a cycle no port shows, and
  // the messages must fit some cycle from its COMPLETE on. Returns the write responses and first offers.
  task automatic meet_trial(input int v, input int rel[$], input int cmb_rel, input bit cmb_counts,
                            inout meet_count_t s, input string what, output longint unsigned e[$],
                            output longint unsigned o[$]);
    tb_cmd h[$], m;
    int tag, gen, cmb_tag, lead;
    longint unsigned from, t0, start, settled, taken, base;
    bit ok;
    string why, story;
    e.delete();
    o.delete();
    if (meet_host_pool.size() < rel.size() || meet_cmb_pool.size() == 0) meet_fill(8 * rel.size(), 8);
    foreach (rel[i]) h.push_back(meet_host_pool.pop_front());
    m = meet_cmb_pool.pop_front();
    from = cycle;

    // Host entries written, their write responses held
    foreach (h[i]) begin
      if (!u_ftl.tag_of(h[i], tag, gen)) begin
        fail($sformatf("%s: SQ 2 CID %0d not held at the FTL", what, h[i].cid));
        return;
      end
      u_ftl.manual_complete(tag);
    end
    start = cycle;
    forever begin
      int n;
      @(posedge clk_i);
      n = 0;
      foreach (h[i])
        foreach (u_mem.b_q[j])
          if (u_mem.b_q[j].is_cq && u_mem.b_q[j].key == h[i].key() && u_mem.b_q[j].due <= cycle) n++;
      if (n == h.size()) break;
      if (cycle - start > 20000) begin
        fail($sformatf("%s: %0d of %0d host entries written", what, n, h.size()));
        return;
      end
    end

    // Release cycles
    lead = 10;
    foreach (rel[i]) if (10 - rel[i] > lead) lead = 10 - rel[i];
    if (10 - cmb_rel > lead) lead = 10 - cmb_rel;
    t0 = cycle + lead;
    foreach (h[i]) u_mem.cq_b_release_at[h[i].key()] = longint'(t0) + rel[i];
    void'(u_ftl.tag_of(m, cmb_tag, gen));
    u_ftl.complete_at_cycle(cmb_tag, longint'(t0) + cmb_rel);

    // Every write response taken and the CMB entry read by the host, then time for any message still to come
    start = cycle;
    while (cycle - start < 20000) begin
      bit all;
      all = m.done && u_ftl.complete_taken.exists(cmb_tag);
      foreach (h[i])
        foreach (u_mem.b_q[j]) if (u_mem.b_q[j].is_cq && u_mem.b_q[j].key == h[i].key()) all = 0;
      if (all) break;
      @(posedge clk_i);
    end
    foreach (h[i]) u_mem.cq_b_release_at.delete(h[i].key());
    if (!m.done || !u_ftl.complete_taken.exists(cmb_tag)) begin
      fail($sformatf("%s: the CMB entry of SQ 1 CID %0d was not posted", what, m.cid));
      return;
    end
    repeat (OfferLatency + 20) @(posedge clk_i);
    settled = cycle;
    taken = u_ftl.complete_taken[cmb_tag];
    irq_cycles(irq_entries, v, from, e);
    irq_cycles(irq_offers, v, from, o);
    meet_trials++;
    if (e.size() != h.size()) begin
      fail($sformatf("%s: %0d write responses counted on vector %0d, expected %0d", what, e.size(), v, h.size()));
      return;
    end
    foreach (e[i]) foreach (o[k]) if (e[i] + 1 == o[k]) meet_edge_hits++;

    // Check against the rules
    if (!cmb_counts) ok = meet_replay(s, e, o, settled, why);
    else begin
      ok = 0;
      for (longint unsigned x = taken; x <= settled && !ok; x++) begin
        meet_count_t t;
        longint unsigned ex[$];
        string w;
        t = s;
        ex = e;
        meet_insert(ex, x);
        if (meet_replay(t, ex, o, settled, w)) begin
          ok = 1;
          s = t;
        end
      end
      if (!ok) why = "no cycle of the CMB entry from its COMPLETE on gives these messages";
    end
    base = e[0];
    story = $sformatf("%s: host write responses at%s, CMB COMPLETE taken at %0d, messages at%s (from cycle %0d)", what,
                      meet_rel(e, base), longint'(taken) - longint'(base), meet_rel(o, base), base);
    if (meet_verbose) note(story);
    if (ok) return;
    meet_fails++;
    fail($sformatf("%s: %s", story, why));
  endtask

  // Queues, CMB and MSI-X set up for the trials: CQ 1 in the CMB with SQ 1, CQ 2 in host memory on vector 1
  // with SQ 2
  task automatic meet_setup(bit cmb_ien);
    tb_cmd c;
    power_on();
    u_msix.stall_pct = 0;
    ctrl_enable(0, 6, 4, 16);
    refm.cba = 64'h0000_8000_0000_0000;
    refm.cmb_on = 1;
    wr64(RegCmbmsc, refm.cba | 64'h3);
    cmb_zero(16'h1000, 64 * 16);
    cmb_create_cq(1, 64, 16'h1000, 1, c, cmb_ien, 1);
    expect_status(c, StOk, "Create CQ 1 in the CMB");
    create_sq(1, 64, 1, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 1 on CQ 1");
    create_cq(2, 256, 1, 1, 1, c);
    expect_status(c, StOk, "Create CQ 2 on vector 1");
    create_sq(2, 256, 2, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 2 on CQ 2");
    u_mem.b_stall = 0;
    u_mem.hold_cq_b = 1;
    meet_trials = 0;
    meet_fails = 0;
    meet_edge_hits = 0;
    void'($value$plusargs("MEET_MAX_FAILS=%d", meet_max_fails));
    meet_verbose = $test$plusargs("MEET_VERBOSE");
  endtask

  // Completes what is left in the pools with their write responses free
  task automatic meet_drain();
    int tag, gen;
    u_mem.hold_cq_b = 0;
    foreach (meet_host_pool[i]) if (u_ftl.tag_of(meet_host_pool[i], tag, gen)) u_ftl.manual_complete(tag);
    foreach (meet_cmb_pool[i]) if (u_ftl.tag_of(meet_cmb_pool[i], tag, gen)) u_ftl.manual_complete(tag);
    meet_host_pool.delete();
    meet_cmb_pool.delete();
    wait_idle();
  endtask

  // The sweep must have put a host write response in the cycle before a first offer
  function automatic void meet_summary(string what);
    note($sformatf("%s: %0d trials, %0d failed, %0d with a write response in the cycle before a first offer", what,
                   meet_trials, meet_fails, meet_edge_hits));
    if (meet_edge_hits == 0) fail($sformatf("%s: no trial put a write response in the cycle before a first offer",
                                            what));
  endfunction

  // Offer latency of vector 1 from one host entry, with the CMB COMPLETE far behind it
  task automatic meet_calibrate(input bit cmb_counts, inout meet_count_t s, output int latency);
    longint unsigned e[$], o[$];
    meet_trial(1, '{0}, OfferLatency, cmb_counts, s, "calibration", e, o);
    latency = 0;
    if (e.size() == 1 && o.size() != 0 && o[0] > e[0]) latency = int'(o[0] - e[0]);
    if (latency == 0) fail("calibration: no single message for one entry on vector 1");
    note($sformatf("vector 1 offers %0d cycles after the write response of an entry", latency));
  endtask

  // ---------------------------------------------------------------------------
  // COALESCING DISABLED
  // ---------------------------------------------------------------------------
  // Entries E1 and E2 of CQ 2 on vector 1 with coalescing disabled, E2 swept over the cycles up to and
  // past the first offer of the message of E1, and the COMPLETE of a CMB entry swept around E2.
  // With cmb_ien the CMB CQ counts on vector 1 too.
  task automatic t_intr_cmb_meet(bit cmb_ien);
    meet_count_t s;
    longint unsigned e[$], o[$];
    int latency;
    string what;
    if (!CmbEn) begin
      fail("intr_cmb_meet needs the enterprise build (CAP.CMBS 1)");
      return;
    end
    meet_setup(cmb_ien);
    set_feature(FidIntVectorCfg, {15'h0, 1'b1, 16'd1}, "Set Features 09h vector 1 CD 1");
    s.thr = 0;
    s.count = 0;
    s.due = 0;
    s.due_at = 0;
    meet_calibrate(cmb_ien, s, latency);
    step(cmb_ien ? "E1 and E2 on vector 1 beside a CMB CQ on vector 1" : "E1 and E2 on vector 1 beside a CMB CQ");
    for (int gap = 1; gap <= latency + 3 && meet_fails < meet_max_fails; gap++)
      for (int d = -4 * latency; d <= 4 && meet_fails < meet_max_fails; d++) begin
        what = $sformatf("E2 %0d after E1, CMB COMPLETE queued %0d from E2", gap, d);
        meet_trial(1, '{0, gap}, gap + d, cmb_ien, s, what, e, o);
      end
    meet_summary(cmb_ien ? "CMB CQ on vector 1" : "CMB CQ with IEN 0");
    meet_drain();
  endtask

  // ---------------------------------------------------------------------------
  // THRESHOLD
  // ---------------------------------------------------------------------------
  // THR 1 with the timer stopped: E1 and E2 make the message due, E3 is swept up to and past its first
  // offer with a CMB COMPLETE around it, and E4 and E5 come later. The replay counts exactly which
  // entry makes each message due.
  task automatic t_intr_cmb_meet_thr();
    meet_count_t s;
    longint unsigned e[$], o[$];
    int latency, late;
    string what;
    if (!CmbEn) begin
      fail("intr_cmb_meet_thr needs the enterprise build (CAP.CMBS 1)");
      return;
    end
    meet_setup(0);
    fw_setting(ApbTimerPrescale, 0);
    set_feature(FidIntCoalescing, {16'h0, 8'd255, 8'd1}, "Set Features 08h THR 1");
    s.thr = 1;
    s.count = 0;
    s.due = 0;
    s.due_at = 0;
    meet_trial(1, '{0, 1}, OfferLatency, 0, s, "calibration", e, o);
    latency = (e.size() == 2 && o.size() == 1 && o[0] > e[1]) ? int'(o[0] - e[1]) : 0;
    if (latency == 0) fail("calibration: no single message for two entries on vector 1 with THR 1");
    note($sformatf("vector 1 offers %0d cycles after the write response of the second entry", latency));
    late = 4 * latency + 40;
    step("E1 to E5 on vector 1 with THR 1");
    for (int gap = 1; gap <= latency + 3 && meet_fails < meet_max_fails; gap++)
      for (int d = -4 * latency; d <= 4 && meet_fails < meet_max_fails; d++) begin
        what = $sformatf("E3 %0d after E2, CMB COMPLETE queued %0d from E3", gap, d);
        meet_trial(1, '{0, 1, 1 + gap, 1 + gap + late, 1 + gap + 2 * late}, 1 + gap + d, 0, s, what, e, o);
      end
    meet_summary("THR 1");

    // Without a threshold the drain's entries also give the count of the sweep a message
    set_feature(FidIntCoalescing, 32'h0, "Set Features 08h THR 0 TIME 0");
    meet_drain();
    host_writes(2, '{2});
  endtask

  task automatic run_test_meet(string name, output bit found);
    found = 1'b1;
    case (name)
      "intr_cmb_meet": t_intr_cmb_meet(0);
      "intr_cmb_meet_ien": t_intr_cmb_meet(1);
      "intr_cmb_meet_thr": t_intr_cmb_meet_thr();
      default: found = 1'b0;
    endcase
  endtask
