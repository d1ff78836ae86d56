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
  // DISPATCH
  // ---------------------------------------------------------------------------
  task automatic run_test_cover(string name, output bit found);
    found = 1'b1;
    case (name)
      "shutdown_abrupt": fork t_shutdown_abrupt(); join
      default: found = 1'b0;
    endcase
  endtask
