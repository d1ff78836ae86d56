  // ---------------------------------------------------------------------------
  // ABORT BEFORE DISPATCH
  // ---------------------------------------------------------------------------
  // A target the FTL had not taken when its Abort ran ends in one of two ways
  task automatic abort_outcome(tb_cmd t, string what);
    if (!t.done) begin
      fail($sformatf("%s: target SQ %0d CID %0d did not complete", what, t.sqid, t.cid));
      return;
    end
    if (t.at_ftl) begin
      if (t.status != StOk) fail($sformatf("%s: target taken by the FTL ended %s", what, st_str(t.status)));
      if (abort_sent_for(t) >= 0) fail($sformatf("%s: CtlAbort for a target that the FTL took after the Abort", what));
      foreach (watch_abort_tag[i])
        if (watch_abort_tag[i] == watch_tag[t.key()] && watch_abort_gen[i] == watch_gen[t.key()] &&
            watch_abort_cycle[i] > t.fetch_cycle && watch_abort_cycle[i] <= watch_take[t.key()])
          fail($sformatf("%s: CtlAbort for tag %0d gen %0d at %0d, before be_cmd took the target at %0d", what,
                         watch_abort_tag[i], watch_abort_gen[i], watch_abort_cycle[i], watch_take[t.key()]));
      cover_hit("abort_before_dispatch_reached_ftl");
    end else begin
      if (t.status != st(SctGeneric, ScAbortRequested))
        fail($sformatf("%s: target never taken by the FTL ended %s", what, st_str(t.status)));
      cover_hit("abort_before_dispatch");
    end
    note($sformatf("%s: SQ %0d CID %0d %s", what, t.sqid, t.cid,
                   t.at_ftl ? $sformatf("reached the FTL at %0d as tag %0d gen %0d and completed normally",
                                        watch_take[t.key()], watch_tag[t.key()], watch_gen[t.key()]) :
                              "ended Command Abort Requested"));
  endtask

  function automatic tb_cmd abort_target_cmd();
    tb_cmd t;
    t = flush_cmd();
    t.abort_target = 1;
    t.ok_status.push_back(st(SctGeneric, ScAbortRequested));
    return t;
  endfunction

  task automatic t_abort_dispatch();
    tb_cmd c, ab, held[$], targets[$];
    int unsigned n, fetched, last, quiet;
    longint unsigned t0;
    power_on();
    fork
      ftl_watch();
    join_none
    ctrl_enable(0, 6, 4, 16);
    pair(1, 64);
    pair(2, Enterprise ? 2048 : 1024);

    // Reorder buffer: the target's entry has returned, an earlier entry of its SQ has not
    for (int round = 0; round < 4; round++) begin
      tb_cmd first, target;
      step($sformatf("Abort behind a held fetch, round %0d", round));
      first = flush_cmd();
      submit(sqs[1], first, 0);
      u_mem.hold_addr_lo = sqs[1].slot_addr(first.slot);
      u_mem.hold_addr_hi = u_mem.hold_addr_lo + sqs[1].es - 1;
      ring_sq(sqs[1]);
      t0 = cycle;
      while (!first.fetched && cycle - t0 < 4000) @(posedge clk_i);
      if (!first.fetched) fail("SQ 1 entry not fetched after its doorbell");
      target = abort_target_cmd();
      submit(sqs[1], target);
      t0 = cycle;
      while (!target.fetched && cycle - t0 < 4000) @(posedge clk_i);
      if (!target.fetched) note("SQ 1 fetched nothing more while its earlier fetch was held");
      else cover_hit("fetch_behind_held_fetch");
      repeat (100 + 300 * round) @(posedge clk_i);
      ab = admin_cmd(AdmAbort, {16'(target.cid), 16'd1});
      run_admin(ab);
      expect_status(ab, StOk, "Abort of a command behind a held fetch");
      if (first.done || target.at_ftl)
        fail($sformatf("held fetch overtaken: first done %0d, target at the FTL %0d", first.done, target.at_ftl));
      u_mem.hold_addr_lo = 1;
      u_mem.hold_addr_hi = 0;
      wait_cmd(first);
      wait_cmd(target);
      if (first.status != StOk) fail($sformatf("command ahead of the target ended %s", st_str(first.status)));
      abort_outcome(target, $sformatf("behind a held fetch, round %0d", round));
    end

    // Queue in front of be_cmd full: the last entries fetched wait in the reorder buffer
    step("Abort of commands held by a closed be_cmd");
    ftl_block = 1;
    n = Enterprise ? 1200 : 600;
    for (int unsigned i = 0; i < n; i++) begin
      c = flush_cmd();
      submit(sqs[2], c, 0);
      held.push_back(c);
      if (i % 32 == 31) ring_sq(sqs[2]);
    end
    ring_sq(sqs[2]);
    last = 0;
    quiet = 0;
    t0 = cycle;
    do begin
      repeat (500) @(posedge clk_i);
      fetched = 0;
      foreach (held[i]) if (held[i].fetched) fetched++;
      if (fetched == last) quiet++;
      else quiet = 0;
      last = fetched;
    end while (quiet < 6 && cycle - t0 < 100000);
    note($sformatf("%0d of %0d commands fetched with be_cmd closed, %0d taken by the FTL", fetched, n, ftl_accepted));
    if (fetched < 3) fail("fewer than three commands fetched with be_cmd closed");
    else begin
      int pick[3];
      pick = '{0, fetched / 2, fetched - 1};
      foreach (pick[i]) begin
        tb_cmd t;
        t = held[pick[i]];
        t.abort_target = 1;
        t.ok_status.push_back(st(SctGeneric, ScAbortRequested));
        targets.push_back(t);
        ab = admin_cmd(AdmAbort, {16'(t.cid), 16'd2});
        run_admin(ab);
        expect_status(ab, StOk, $sformatf("Abort of fetched command %0d of %0d", pick[i] + 1, fetched));
        if (t.at_ftl) fail("be_cmd took a command while closed");
      end
    end
    repeat (200) @(posedge clk_i);
    ftl_block = 0;
    wait_idle();
    foreach (targets[i]) abort_outcome(targets[i], $sformatf("closed be_cmd, target %0d", i));
    foreach (watch_abort_tag[i])
      note($sformatf("CtlAbort for tag %0d gen %0d at %0d", watch_abort_tag[i], watch_abort_gen[i],
                     watch_abort_cycle[i]));
    foreach (held[i])
      if (!held[i].abort_target && held[i].status != StOk)
        fail($sformatf("SQ 2 CID %0d, not a target, ended %s", held[i].cid, st_str(held[i].status)));
  endtask

  // ---------------------------------------------------------------------------
  // NORMAL SHUTDOWN WITH ENTRIES PARKED ON A PRP-LIST CQ PAGE
  // ---------------------------------------------------------------------------
  task automatic t_shutdown_list_cq();
    tb_cmd c, cmds[$];
    logic [31:0] csts;
    int unsigned parked, held, open;
    longint unsigned t0, shn_cycle;
    if (!Enterprise) begin
      fail("shutdown_list_cq needs the enterprise build (CAP.CQR 0)");
      return;
    end
    power_on();
    ctrl_enable(0, 6, 4, 8);
    // 16-byte entries, 256 a page: two pages
    create_cq(1, 300, 0, -1, 1, c);
    expect_status(c, StOk, "Create PRP-list CQ 1");
    create_sq(1, 512, 1, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 1");

    // Every queue page walk read is held from here on, so the CQ learns no page address
    step("entries parked on a held CQ page");
    u_mem.hold_id_lo = IdPgBase;
    u_mem.hold_id_hi = 255;
    // Batches until an entry waits, because the page whose address is read first is the design's choice
    parked = 0;
    held = 0;
    open = 0;
    for (int batch = 0; batch < 40 && (parked == 0 || held == 0) && open == 0; batch++) begin
      for (int i = 0; i < 20; i++) begin
        c = flush_cmd();
        submit(sqs[1], c, 0);
        cmds.push_back(c);
      end
      ring_sq(sqs[1]);
      t0 = cycle;
      do begin
        repeat (50) @(posedge clk_i);
        open = 0;
        foreach (cmds[i]) if (!cmds[i].at_ftl) open++;
      end while ((open != 0 || u_ftl.held.size() != 0 || u_ftl.rsp_q.size() != 0) && cycle - t0 < 30000);
      repeat (500) @(posedge clk_i);
      parked = 0;
      foreach (cmds[i]) if (!cmds[i].posted) parked++;
      held = u_mem.held_reads();
    end
    note($sformatf("%0d commands completed by the FTL, %0d entries not written, %0d page walk reads held", cmds.size(),
                   parked, held));
    if (open != 0) fail($sformatf("%0d commands never reached the FTL", open));
    if (parked == 0 || held == 0) fail("no CQ entry parked behind a held page walk read, so the case was not reached");
    else begin
      // The shutdown waits for dispatched commands, not for entries parked on a CQ page
      step("normal shutdown with entries parked");
      wr32(RegCc, cc_value(1, 1));
      shn_cycle = bar_w_cycle;
      t0 = cycle;
      do begin
        rd32(RegCsts, csts);
        if (csts[3:2] == 2'b10) break;
        repeat (20) @(posedge clk_i);
      end while (cycle - t0 < 20000);
      parked = 0;
      foreach (cmds[i]) if (!cmds[i].posted) parked++;
      if (csts[3:2] != 2'b10)
        fail($sformatf("SHST %b %0d cycles after SHN 01b, with %0d entries parked on the held CQ page", csts[3:2],
                       cycle - shn_cycle, parked));
      else begin
        note($sformatf("SHST 10b %0d cycles after SHN 01b, %0d entries still parked", cycle - shn_cycle, parked));
        if (parked != 0) cover_hit("shutdown_past_parked_entries");
      end
    end

    // Completions go on after the shutdown once the page address arrives
    u_mem.hold_id_lo = 1;
    u_mem.hold_id_hi = 0;
    wait_idle();
    wait_csts(32'hC, 32'h8, csts, 20000);
    ctrl_disable();
  endtask

  // ---------------------------------------------------------------------------
  // FIRST CYCLE AFTER EACH RESET
  // ---------------------------------------------------------------------------
  localparam logic [7:0] EvtStaleGenCode = 8'h02;

  function automatic bit outputs_quiet();
    return !(s_awready || s_wready || s_arready || s_bvalid || s_rvalid || m_awvalid || m_wvalid || m_arvalid ||
             m_bready || m_rready || msix_valid || be_cmd_valid || be_rsp_ready || be_done_valid || be_ctl_valid ||
             be_buf_req_ready || be_buf_rsp_valid || pready || fw_irq);
  endfunction

  function automatic hn_be_rsp_t data_rsp(int tag, int gen, int reqid);
    hn_be_rsp_t r;
    r = '0;
    r.kind = RspData;
    r.tag = TagW'(tag);
    r.gen = 4'(gen);
    r.reqid = 8'(reqid);
    r.total = 512;
    r.offset = 0;
    r.length = 512;
    r.buf_addr = 0;
    return r;
  endfunction

  function automatic hn_be_rsp_t complete_rsp(int tag, int gen);
    hn_be_rsp_t r;
    r = '0;
    r.kind = RspComplete;
    r.tag = TagW'(tag);
    r.gen = 4'(gen);
    return r;
  endfunction

  task automatic wait_done_status(input int tag, input int gen, input int reqid, output int status);
    longint unsigned t0;
    t0 = cycle;
    do begin
      @(posedge clk_i);
      status = u_ftl.done_status(tag, gen, reqid);
    end while (status == -1 && cycle - t0 < 4000);
  endtask

  task automatic t_reset_first_cycle();
    int qids[$] = '{1, 2};
    logic [31:0] aqa, apb_value, v, csts;
    logic [63:0] d;
    logic [1:0] bresp, resp;
    int e, status, tag, gen;
    int unsigned acks;
    longint unsigned t0;
    tb_cmd t;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 64);
    pair(2, 64, 1);
    fork
      traffic(200, qids);
    join_none
    repeat (urange(2000, 5000)) @(posedge clk_i);

    // rst_ni in mid-traffic, then BAR0, APB and be_rsp offers from the first cycle after release
    step("rst_ni pulse, offers in the first cycle after release");
    fw_run = 0;
    disable fork;
    apply_reset(urange(3, 9));
    aqa = {4'h0, 12'(urange(1, 4095)), 4'h0, 12'(urange(1, 4095))};
    apb_value = $urandom;
    s_awid <= 4'h6;
    s_awaddr <= RegAqa;
    s_awlen <= 0;
    s_awsize <= 3'd2;
    s_awburst <= 2'b01;
    s_awvalid <= 1;
    s_wdata <= {aqa, aqa};
    s_wstrb <= RegAqa[2] ? 8'hF0 : 8'h0F;
    s_wlast <= 1;
    s_wvalid <= 1;
    bresp = 2'b11;
    fork
      begin
        for (int edge_count = 1; edge_count <= 2; edge_count++) begin
          @(posedge clk_i);
          if (!outputs_quiet())
            fail($sformatf("a ready or valid output high before clock edge %0d after rst_ni rose", edge_count));
        end
      end
      begin
        bit aw_done, w_done;
        aw_done = 0;
        w_done = 0;
        while (!(aw_done && w_done)) begin
          @(posedge clk_i);
          if (s_awvalid && s_awready) begin
            aw_done = 1;
            s_awvalid <= 0;
          end
          if (s_wvalid && s_wready) begin
            w_done = 1;
            s_wvalid <= 0;
          end
        end
        s_bready <= 1;
        do @(posedge clk_i); while (!(s_bvalid && s_bready));
        bresp = s_bresp;
        if (s_bid != 4'h6) fail($sformatf("BAR0 B id %h for AW id 6", s_bid));
        s_bready <= 0;
      end
      u_fw.wr(ApbRspDw1, apb_value, 0);
      begin
        @(negedge clk_i);
        u_ftl.expect_done(NumAdminTags + 3, 0, 8'hA5);
        u_ftl.inject_rsp(data_rsp(NumAdminTags + 3, 0, 8'hA5));
        u_ftl.inject_rsp(complete_rsp(NumAdminTags + 4, 0));
      end
    join
    if (bresp != AxiOkay) fail($sformatf("BAR0 write of AQA in the first cycle after rst_ni got resp %0d", bresp));
    rd32(RegAqa, v);
    if (v != aqa) fail($sformatf("AQA written in the first cycle after rst_ni reads %h, wrote %h", v, aqa));
    u_fw.rd(ApbRspDw1, v, 0);
    if (v != apb_value)
      fail($sformatf("ApbRspDw1 written in the first cycle after rst_ni reads %h, wrote %h", v, apb_value));
    wait_done_status(NumAdminTags + 3, 0, 8'hA5, status);
    if (status != DoneAborted)
      fail($sformatf("DATA offered in the first cycle after rst_ni ended with be_done status %0d, expected DoneAborted",
                     status));
    e = evt_code.size();
    fw_run = 1;
    ctrl_enable(0, 6, 4, 8);
    identify();
    pair(1, 32);
    traffic(40, '{1});
    wait_idle();
    if (evt_code.size() != e)
      fail($sformatf("event %h arg %h after requests dropped during the reset handshakes", evt_code[e], evt_arg[e]));

    // Controller reset whose last handshake the test makes, then offers as soon as RDY reads 0
    step("controller reset, offers as soon as it ends");
    fork
      ftl_watch();
    join_none
    ftl_hold = 1;
    c_flush(sqs[1], t);
    t0 = cycle;
    while (!t.at_ftl && cycle - t0 < 10000) @(posedge clk_i);
    if (!t.at_ftl) begin
      fail("flush not taken by the FTL");
      return;
    end
    tag = watch_tag[t.key()];
    gen = watch_gen[t.key()];
    fw_ack_reset = 0;
    acks = ftl_flush_all_acks;
    wr32(RegCc, cc_value(0));
    host_run = 0;
    t0 = cycle;
    while ((ftl_flush_all_acks == acks || u_ftl.rsp_q.size() != 0) && cycle - t0 < 20000) @(posedge clk_i);
    if (ftl_flush_all_acks == acks) fail("no CtlFlushAll after the CC.EN clear");
    repeat (300) @(posedge clk_i);
    rd32(RegCsts, csts);
    if (!csts[0]) fail($sformatf("CSTS %h: RDY cleared before firmware acknowledged the reset event", csts));
    u_fw.rd(ApbRstStatus, v, 0);
    if (!v[0]) fail($sformatf("ApbRstStatus %h: no reset event waits after the CC.EN clear", v));
    u_fw.wr(ApbRstAck, 1, 0);
    t0 = cycle;
    do rd32(RegCsts, csts); while (csts[0] && cycle - t0 < 20000);
    if (csts[0]) fail($sformatf("CSTS %h: RDY still set after both reset handshakes", csts));
    e = evt_code.size();
    fork
      begin
        u_ftl.expect_done(tag, gen, 8'h5A);
        u_ftl.inject_rsp(data_rsp(tag, gen, 8'h5A));
        u_ftl.inject_rsp(complete_rsp(tag, gen));
      end
      db_raw(sq_db(1), 16'd5, 4'hF);
    join
    wait_done_status(tag, gen, 8'h5A, status);
    if (status != DoneAborted)
      fail($sformatf("stale DATA after the controller reset ended with be_done status %0d, expected DoneAborted",
                     status));
    expect_event(e, EvtStaleGenCode, {9'h0, 1'b0, 1'b0, 1'b0, 4'(gen), 16'(tag)}, 32'h005F_FFFF,
                 "stale DATA after the controller reset");
    expect_event(e + 1, EvtStaleGenCode, {9'h0, 1'b0, 1'b0, 1'b1, 4'(gen), 16'(tag)}, 32'h005F_FFFF,
                 "stale COMPLETE after the controller reset");
    expect_no_event(e + 2, "doorbell after the controller reset");
    fw_ack_reset = 1;
    ftl_hold = 0;
    host_clear();

    ctrl_enable(0, 6, 4, 8);
    pair(1, 32);
    traffic(40, '{1});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // ADMIN COMMANDS THAT MEET A DELETE OR A CONTROLLER RESET
  // ---------------------------------------------------------------------------
  task automatic t_admin_races();
    tb_cmd c, del, cre, del_cq, cre_cq, feat, held[$], race[$];
    tb_sq nq;
    logic [31:0] csts;
    longint unsigned prp1, t0;
    int e;
    power_on();
    fork
      ftl_watch();
      reset_watch();
    join_none
    rst_clear_at = 0;
    rst_flush_at = 0;
    rst_rdy0_at = 0;
    ctrl_enable(0, 6, 4, 16);
    rst_flush_alls = 0;
    pair(1, 64);
    create_cq(2, 32, 1, -1, 1, c);
    expect_status(c, StOk, "Create CQ 2");

    // Delete I/O SQ 1 waits for the FTL, Create I/O SQ 1 and Delete I/O CQ 1 queue behind it
    step("Create of a QID whose SQ is being deleted");
    ftl_hold = 1;
    for (int i = 0; i < 6; i++) begin
      c_flush(sqs[1], c);
      held.push_back(c);
    end
    t0 = cycle;
    while (cycle - t0 < 10000) begin
      int n;
      n = 0;
      foreach (held[i]) if (held[i].at_ftl) n++;
      if (n == held.size()) break;
      @(posedge clk_i);
    end
    foreach (held[i]) if (!held[i].at_ftl) fail($sformatf("SQ 1 CID %0d not taken by the FTL", held[i].cid));
    delete_sq(1, del, 0);
    nq = new_sq(1, 32, 64, 2);
    begin
      tb_cmd h;
      h = new();
      prp1 = place_queue(32 * 64, 1, RgnSq, 1, h);
      nq.base = h.seg_addr[0];
    end
    cre = admin_cmd(AdmCreateIoSq, {16'd31, 16'd1}, {16'd2, 13'h0, 2'd0, 1'b1}, 0, prp1);
    admin_queue(cre);
    del_cq = admin_cmd(AdmDeleteIoCq, 1);
    admin_queue(del_cq);
    begin
      tb_cmd h;
      h = new();
      prp1 = place_queue(16 * 16, 1, RgnCq, 3, h);
    end
    cre_cq = admin_cmd(AdmCreateIoCq, {16'd15, 16'd3}, {16'd0, 14'h0, 1'b1, 1'b1}, 0, prp1);
    admin_queue(cre_cq);
    ring_sq(sqs[0]);
    if (cre.ok_status[0] != StOk || del_cq.ok_status[0] != StOk || cre_cq.ok_status[0] != StOk)
      fail("reference model does not give Success to the three commands behind the Delete");
    repeat (1500) @(posedge clk_i);

    // A doorbell of the SQ being deleted names an existing queue and fetches nothing
    e = evt_code.size();
    db_raw(sq_db(1), 16'((sqs[1].tail + 3) % sqs[1].size), 4'hF);
    expect_no_event(e, "tail doorbell of an SQ being deleted");

    // A doorbell applied before the Create's completion finds no queue
    e = evt_code.size();
    db_raw(cq_db(3), 16'd0, 4'hF);
    expect_event(e, EvtBadDoorbell, db_arg(16'd0, 3, 0, 1), 32'hBFFF_FFFF, "CQ 3 head doorbell before its Create");
    expect_no_event(e + 1, "CQ 3 head doorbell before its Create", 100);
    if (del.done || cre.done || del_cq.done || cre_cq.done)
      fail($sformatf("admin commands ran past a Delete I/O SQ that waits for the FTL: %0d %0d %0d %0d", del.done,
                     cre.done, del_cq.done, cre_cq.done));
    ftl_hold = 0;
    wait_cmd(del);
    wait_cmd(cre);
    wait_cmd(del_cq);
    wait_cmd(cre_cq);
    if (del.status != StOk) fail($sformatf("Delete SQ 1 ended %s", st_str(del.status)));
    if (cre.status != StOk) fail($sformatf("Create SQ 1 behind its Delete ended %s", st_str(cre.status)));
    if (del_cq.status != StOk) fail($sformatf("Delete CQ 1 after SQ 1 moved to CQ 2 ended %s", st_str(del_cq.status)));
    if (cre_cq.status != StOk) fail($sformatf("Create CQ 3 behind the Delete ended %s", st_str(cre_cq.status)));
    if (!(del.post_cycle < cre.post_cycle && cre.post_cycle < del_cq.post_cycle &&
          del_cq.post_cycle < cre_cq.post_cycle))
      fail($sformatf("admin entries out of order: Delete SQ %0d, Create SQ %0d, Delete CQ %0d, Create CQ %0d",
                     del.post_cycle, cre.post_cycle, del_cq.post_cycle, cre_cq.post_cycle));
    foreach (held[i])
      if (held[i].status != StOk) fail($sformatf("SQ 1 CID %0d ended %s", held[i].cid, st_str(held[i].status)));

    // A doorbell applied after the Delete's completion finds no queue
    e = evt_code.size();
    db_raw(cq_db(1), 16'd0, 4'hF);
    expect_event(e, EvtBadDoorbell, db_arg(16'd0, 1, 0, 1), 32'hBFFF_FFFF, "CQ 1 head doorbell after its Delete");
    expect_no_event(e + 1, "CQ 1 head doorbell after its Delete", 100);
    nq.live = 1;
    sqs[1] = nq;
    // The FTL model checks SQ order per QID, and the new SQ 1 starts again at slot 0
    u_ftl.last_slot.delete(1);
    traffic(40, '{1});
    wait_idle();

    // CC.EN cleared while admin commands run
    for (int round = 0; round < 12; round++) begin
      step($sformatf("CC.EN clear with admin commands queued, round %0d", round));
      race.delete();
      race.push_back(admin_cmd(AdmSetFeatures, 32'h07, {16'd3, 16'd3}));
      race.push_back(admin_cmd(AdmGetFeatures, 32'h07));
      race.push_back(admin_cmd(AdmAbort, {16'h4321, 16'd1}));
      race.push_back(admin_cmd(AdmKeepAlive, 0));
      race.push_back(admin_cmd(AdmDeleteIoCq, 2));
      race.push_back(admin_cmd(AdmDeleteIoSq, 1));
      race.push_back(admin_cmd(AdmGetFeatures, 32'h07 | (32'd3 << 8)));
      traffic(20, '{1}, 0, 1);
      // Delete I/O SQ 1 in the batch may catch commands of SQ 1 between fetch and dispatch
      foreach (outstanding[k])
        if (outstanding[k].sqid == 1 && outstanding[k].kind == KindIo)
          outstanding[k].ok_status.push_back(st(SctGeneric, ScAbortSqDeleted));
      foreach (race[i]) admin_queue(race[i]);
      ring_sq(sqs[0]);
      repeat ((round % 2 == 0) ? urange(0, 60) : 250 * (round / 2 % 3 + 1) + urange(0, 100)) @(posedge clk_i);
      wr32(RegCc, cc_value(0));
      rst_clear_at = cycle;
      wait_csts(32'h1, 32'h0, csts, 100000);
      rst_rdy0_at = cycle;
      host_run = 0;
      repeat (500) @(posedge clk_i);
      note($sformatf("round %0d: CC.EN clear B at %0d, CtlFlushAll offered at %0d, RDY 0 read at %0d", round,
                     rst_clear_at, rst_flush_at, rst_rdy0_at));
      e = 0;
      foreach (race[i]) if (race[i].done) e++;
      note($sformatf("round %0d: %0d of %0d admin commands completed before the reset", round, e, race.size()));
      if (e != 0) cover_hit("admin_done_before_reset");
      if (e != race.size()) cover_hit("admin_dropped_at_reset");
      host_clear();
      rst_clear_at = 0;
      rst_flush_at = 0;
      rst_rdy0_at = 0;

      // Tables and the allocation are back to their reset state
      ctrl_enable(0, 6, 4, 16);
      feat = admin_cmd(AdmGetFeatures, 32'h07);
      run_admin(feat);
      expect_status(feat, StOk, "Get Features 07h after the controller reset");
      feat = admin_cmd(AdmSetFeatures, 32'h07, {16'd7, 16'd7});
      run_admin(feat);
      expect_status(feat, StOk, "Set Features 07h after the controller reset");
      pair(1, 64);
      create_cq(2, 32, 1, -1, 1, c);
      expect_status(c, StOk, "Create CQ 2 after the controller reset");
    end
    traffic(40, '{1});
    wait_idle();
    if (rst_flush_alls != 12) fail($sformatf("%0d CtlFlushAll taken for 12 controller resets", rst_flush_alls));
  endtask

  // ---------------------------------------------------------------------------
  // CONTROLLER RESET IN MID-TRAFFIC WITH BE_CMD OPEN
  // ---------------------------------------------------------------------------
  // Nothing waits on be_cmd, so CtlFlushAll can follow the clear at once, while fetches
  // and data PRP list reads are still being issued
  task automatic t_reset_traffic();
    tb_cmd c;
    logic [31:0] csts;
    int unsigned open;
    power_on();
    fork
      ftl_watch();
      reset_watch();
    join_none
    rst_clear_at = 0;
    rst_flush_at = 0;
    rst_rdy0_at = 0;
    for (int round = 0; round < 10; round++) begin
      ctrl_enable(round % 3, 6, 4, 8);
      if (round == 0) rst_flush_alls = 0;
      pair(1, 256);
      pair(2, 256, 1);
      step($sformatf("CC.EN clear in mid-traffic, round %0d", round));
      for (int i = 0; i < 200; i++) begin
        tb_shape_t shape;
        shape = shape_random();
        shape.media_err = 0;
        submit_io(sqs[1 + i % 2], chance(50), chance(50) ? urange(0, 7) : urange(8, 63), shape, 0, c);
        if (i % 16 == 15) begin
          ring_sq(sqs[1]);
          ring_sq(sqs[2]);
        end
      end
      ring_sq(sqs[1]);
      ring_sq(sqs[2]);
      repeat (urange(100, 3000)) @(posedge clk_i);

      // The clear follows a tail doorbell closely, so a fetch of that doorbell may be on its way
      for (int i = 0; i < 8; i++) begin
        tb_shape_t shape;
        shape = shape_random();
        shape.media_err = 0;
        submit_io(sqs[1], chance(50), urange(0, 7), shape, 0, c);
      end
      ring_sq(sqs[1]);
      repeat ((round % 2 == 0) ? urange(0, 8) : urange(10, 40)) @(posedge clk_i);
      open = 0;
      foreach (outstanding[k]) if (outstanding[k].fetched && !outstanding[k].done) open++;
      wr32(RegCc, cc_value(0));
      rst_clear_at = cycle;
      wait_csts(32'h1, 32'h0, csts, 100000);
      rst_rdy0_at = cycle;
      host_run = 0;
      repeat (500) @(posedge clk_i);
      note($sformatf("round %0d: %0d commands fetched and open at the clear, clear B at %0d, CtlFlushAll at %0d", round,
                     open, rst_clear_at, rst_flush_at));
      if (rst_reads_open != 0 || rst_writes_open != 0)
        fail($sformatf("manager port has %0d reads and %0d writes open after CSTS.RDY cleared", rst_reads_open,
                       rst_writes_open));
      if (watch_data_open != 0) fail($sformatf("%0d DATA requests without be_done after the reset", watch_data_open));
      host_clear();
      rst_clear_at = 0;
      rst_flush_at = 0;
      rst_rdy0_at = 0;
    end
    if (rst_flush_alls != 10) fail($sformatf("%0d CtlFlushAll taken for 10 controller resets", rst_flush_alls));
    ctrl_enable(0, 6, 4, 8);
    pair(1, 64);
    traffic(60, '{1});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // CQ HEAD DOORBELL RACING A POST
  // ---------------------------------------------------------------------------
  // The doorbell names the slot the next entry takes, so it is legal only once that entry's
  // slot was taken. A W beat after the entry's AW must be accepted, one before the COMPLETE
  // is taken must fail with cause 2, and either outcome is allowed in between.
  task automatic t_cq_db_race();
    tb_cmd c;
    tb_cq q;
    int e;
    int unsigned accepted, rejected, value, delay;
    longint unsigned aw_at, w_at, complete_at, t0;
    bit rejected_now;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 16);
    q = cqs[1];
    cq_hold[1] = 1;
    accepted = 0;
    rejected = 0;
    for (int round = 0; round < 40; round++) begin
      step($sformatf("head doorbell against a post, round %0d", round));
      ftl_hold = 1;
      c_flush(sqs[1], c);
      t0 = cycle;
      while (!c.at_ftl && cycle - t0 < 10000) @(posedge clk_i);
      if (!c.at_ftl) begin
        fail("flush not taken by the FTL");
        break;
      end
      // Start and tail latencies of the FTL model end within 100 cycles, so the command is held
      repeat (150) @(posedge clk_i);
      value = (q.head + 1) % q.size;
      // The doorbell write starts up to 40 cycles before or after the FTL is let go
      delay = urange(0, 80);
      aw_at = 0;
      complete_at = 0;
      w_at = 0;
      e = evt_code.size();
      fork
        begin
          if (delay > 40) repeat (delay - 40) @(posedge clk_i);
          db_raw(cq_db(1), 16'(value), 4'hF);
          w_at = bar_w_cycle;
        end
        begin
          if (delay < 40) repeat (40 - delay) @(posedge clk_i);
          ftl_hold = 0;
        end
        begin
          t0 = cycle;
          while (aw_at == 0 && cycle - t0 < 5000) begin
            @(posedge clk_i);
            if (be_rsp_valid && be_rsp_ready && be_rsp.kind == RspComplete && complete_at == 0) complete_at = cycle;
            if (m_awvalid && m_awready && m_awid >= IdCplBase && m_awid < IdPgBase) aw_at = cycle;
          end
        end
      join
      repeat (600) @(posedge clk_i);
      rejected_now = evt_code.size() > e;
      if (rejected_now) begin
        rejected++;
        expect_event(e, EvtBadDoorbell, db_arg(16'(value), 1, 2, 1), 32'hBFFF_FFFF, "head doorbell against a post");
        expect_no_event(e + 1, "head doorbell against a post", 100);
      end else accepted++;
      if (aw_at == 0) fail("no CQ entry AW for the completed flush");
      else if (w_at > aw_at && rejected_now)
        fail($sformatf("head doorbell W at %0d, after the entry's AW at %0d, failed with cause 2", w_at, aw_at));
      if (w_at < complete_at && !rejected_now)
        fail($sformatf("head doorbell W at %0d, before the COMPLETE at %0d, was accepted", w_at, complete_at));
      note($sformatf("round %0d: doorbell W at %0d, COMPLETE at %0d, entry AW at %0d, %s", round, w_at, complete_at,
                     aw_at, rejected_now ? "cause 2" : "accepted"));

      // The host reads the entry, and moves the head itself if the doorbell failed
      if (drain_quiet(q) != 1) fail("CQ 1 entry of the flush not found");
      if (rejected_now) ring_cq(q);
      else q.db_head = q.head;
      wait_cmd(c);
    end
    note($sformatf("%0d doorbells accepted, %0d failed with cause 2", accepted, rejected));
    if (accepted != 0) cover_hit("cq_db_race_accepted");
    if (rejected != 0) cover_hit("cq_db_race_cause2");
    cq_hold[1] = 0;
    traffic(40, '{1});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  task automatic run_test_closure(string name, output bit found);
    found = 1'b1;
    case (name)
      "abort_dispatch": fork t_abort_dispatch(); join
      "shutdown_list_cq": fork t_shutdown_list_cq(); join
      "reset_first_cycle": fork t_reset_first_cycle(); join
      "admin_races": fork t_admin_races(); join
      "cq_db_race": fork t_cq_db_race(); join
      "reset_traffic": fork t_reset_traffic(); join
      default: found = 1'b0;
    endcase
  endtask
