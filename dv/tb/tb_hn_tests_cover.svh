  // ---------------------------------------------------------------------------
  // ABRUPT SHUTDOWN
  // ---------------------------------------------------------------------------
  task automatic t_shutdown_abrupt();
    int qids[$] = '{1, 2};
    logic [31:0] csts;
    longint unsigned shn_cycle, abrupt_cycle, last_fetch_ar;
    int unsigned abrupt_seen, held_at_abrupt, fetched;
    bit watch;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 64);
    pair(2, 64, 1);

    // Commands held at the FTL, more waiting in the SQs
    ftl_hold = 1;
    traffic(40, qids, 0, 0);
    while (ftl_accepted < 20) @(posedge clk_i);
    watch = 1;
    abrupt_seen = 0;
    last_fetch_ar = 0;
    fork
      while (watch) begin
        @(posedge clk_i);
        if (m_arvalid && m_arready && m_arid >= IdFetchBase && m_arid < IdPrpBase) last_fetch_ar = cycle;
        if (be_ctl_valid && be_ctl_ready && be_ctl.kind == CtlShutdownAbrupt) begin
          abrupt_seen++;
          abrupt_cycle = cycle;
          held_at_abrupt = u_ftl.held.size();
        end
        if (be_ctl_valid && be_ctl.kind == CtlShutdown) fail("normal shutdown offered for an abrupt one");
      end
    join_none

    // Abrupt shutdown: the message goes out at once, without waiting for the held commands
    step("abrupt shutdown");
    wr32(RegCc, cc_value(1, 2));
    shn_cycle = bar_w_cycle;
    wait_csts(32'hC, 32'h8, csts, 20000);
    if (abrupt_seen != 1) fail($sformatf("%0d CtlShutdownAbrupt messages taken", abrupt_seen));
    else if (held_at_abrupt == 0) fail("CtlShutdownAbrupt only after the FTL had completed everything");
    if (csts[6] != 0) fail($sformatf("CSTS.ST set after abrupt shutdown (CSTS %h)", csts));
    note($sformatf("SHN written at %0d, CtlShutdownAbrupt at %0d with %0d commands at the FTL, SHST complete by %0d",
                   shn_cycle, abrupt_cycle, held_at_abrupt, cycle));

    // Fetching has stopped, doorbells and completions go on. Whether commands fetched but not
    // yet dispatched are dispatched after an abrupt shutdown is left open, so only commands
    // at the FTL must complete.
    foreach (sqs[q]) if (q != 0) ring_sq(sqs[q]);
    ftl_hold = 0;
    begin
      longint unsigned t0;
      int unsigned open;
      t0 = cycle;
      do begin
        repeat (16) @(posedge clk_i);
        open = 0;
        foreach (outstanding[k]) if (outstanding[k].at_ftl) open++;
      end while (open != 0 && cycle - t0 < 20000);
      foreach (outstanding[k])
        if (outstanding[k].at_ftl)
          fail($sformatf("SQ %0d CID %0d taken by the FTL and not completed after the shutdown",
                         outstanding[k].sqid, outstanding[k].cid));
    end
    repeat (1000) @(posedge clk_i);
    if (last_fetch_ar > abrupt_cycle)
      fail($sformatf("fetch AR at %0d after CtlShutdownAbrupt at %0d", last_fetch_ar, abrupt_cycle));
    fetched = 0;
    foreach (outstanding[k]) if (outstanding[k].fetched && outstanding[k].kind != KindAer) fetched++;
    note($sformatf("%0d commands fetched and never dispatched after the shutdown, last fetch AR at %0d", fetched,
                   last_fetch_ar));
    watch = 0;

    // Entries not dispatched stay behind until the controller reset, so the host forgets them
    foreach (outstanding[k]) if (!outstanding[k].at_ftl) outstanding.delete(k);
    ctrl_disable();
  endtask

  // ---------------------------------------------------------------------------
  // NORMAL SHUTDOWN WITH ENTRIES WAITING FOR A CQ PAGE
  // ---------------------------------------------------------------------------
  // Host memory holds back every page pointer read of a PRP-list CQ, so entries
  // past the pages already known wait for a page. A normal shutdown does not wait
  // for them. They are posted if the pointer arrives after the shutdown, and
  // dropped if a controller reset comes first.
  task automatic shutdown_page_round(input bit reset_first);
    tb_cmd c;
    tb_cmd waiting[$];
    logic [31:0] csts;
    int unsigned submitted, open;
    longint unsigned t0;
    ctrl_enable(0, 6, 4, 8);
    // 16-byte entries, 256 a page: three pages and a part
    create_cq(1, 3 * 256 + 40, 0, -1, 1, c);
    expect_status(c, StOk, "Create PRP-list CQ 1");
    create_sq(1, 256, 1, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 1");

    // Commands until some of them wait for a page: the tail reaches a page whose
    // pointer read is held, at the latest when it wraps
    step("commands with the page pointer reads held");
    u_mem.hold_id_lo = IdPgBase;
    u_mem.hold_id_hi = 255;
    submitted = 0;
    while (submitted < 2000) begin
      tb_shape_t s;
      tb_cmd o;
      int unsigned stuck;
      stuck = 0;
      foreach (outstanding[k])
        if (outstanding[k].fetched && !outstanding[k].posted && cycle - outstanding[k].fetch_cycle > 3000) stuck++;
      if (stuck >= 4) break;
      if (outstanding.size() >= 48) begin
        repeat (16) @(posedge clk_i);
        continue;
      end
      s = shape_random();
      s.err = 0;
      s.media_err = 0;
      submit_io(sqs[1], chance(50), urange(0, 3), s, 0, o);
      submitted++;
      if (submitted % 4 == 0) ring_sq(sqs[1]);
      repeat (urange(1, 30)) @(posedge clk_i);
    end
    ring_sq(sqs[1]);
    repeat (6000) @(posedge clk_i);
    foreach (outstanding[k]) begin
      if (!outstanding[k].fetched)
        fail($sformatf("SQ %0d CID %0d not fetched before the shutdown", outstanding[k].sqid, outstanding[k].cid));
      else if (!outstanding[k].posted) waiting.push_back(outstanding[k]);
    end
    note($sformatf("%0d commands submitted, %0d of them waiting for a CQ page", submitted, waiting.size()));
    if (waiting.size() == 0) fail("no CQ entry waits for a page");
    else cover_hit("shutdown_page_wait");

    // The shutdown completes with the entries still waiting
    step("normal shutdown with entries waiting for a page");
    wr32(RegCc, cc_value(1, 1));
    wait_csts(32'hC, 32'h8, csts, 20000);
    open = 0;
    foreach (outstanding[k]) if (!outstanding[k].posted) open++;
    if (open != waiting.size())
      fail($sformatf("%0d commands open at SHST 10b, %0d were waiting for a page", open, waiting.size()));

    if (!reset_first) begin
      // Completions go on after the shutdown, so the pointers let every entry post
      step("page pointers released after the shutdown");
      u_mem.hold_id_lo = 1;
      u_mem.hold_id_hi = 0;
      t0 = cycle;
      do begin
        repeat (16) @(posedge clk_i);
        open = outstanding.size();
      end while (open != 0 && cycle - t0 < 20000);
      if (open != 0) fail($sformatf("%0d commands not completed after the page pointers arrived", open));
      ctrl_disable();
    end else begin
      // The pointers arrive once the reset has stopped posting, and the entries
      // are dropped with the engine's clear
      step("controller reset with entries waiting for a page");
      wr32(RegCc, cc_value(0));
      repeat (2000) @(posedge clk_i);
      u_mem.hold_id_lo = 1;
      u_mem.hold_id_hi = 0;
      wait_csts(32'h1, 32'h0, csts, 100000);
      repeat (2000) @(posedge clk_i);
      foreach (waiting[i])
        if (waiting[i].posted)
          fail($sformatf("SQ %0d CID %0d posted across the controller reset", waiting[i].sqid, waiting[i].cid));
      host_run = 0;
      host_clear();
    end
  endtask

  task automatic t_shutdown_page_wait();
    if (!Enterprise) begin
      fail("shutdown_page_wait needs the enterprise build (CAP.CQR 0)");
      return;
    end
    power_on();
    shutdown_page_round(0);
    shutdown_page_round(1);
  endtask

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  task automatic run_test_cover(string name, output bit found);
    found = 1'b1;
    case (name)
      "shutdown_abrupt": fork t_shutdown_abrupt(); join
      "shutdown_page_wait": fork t_shutdown_page_wait(); join
      default: found = 1'b0;
    endcase
  endtask
