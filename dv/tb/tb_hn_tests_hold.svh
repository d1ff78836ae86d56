  // ---------------------------------------------------------------------------
  // BE_DONE HELD WHILE EVERY TAG CYCLES, WITH OR WITHOUT A CONTROLLER RESET
  // ---------------------------------------------------------------------------
  // Watcher state at module scope, as the forked watchers of the other tests
  int unsigned bdr_uses[int];  // be_cmd takes by tag
  int bdr_pending[int];  // DATA accepted and be_done not yet taken, by tag
  int bdr_gen[int];  // generation the next be_cmd of a tag must carry
  tb_cmd bdr_cmd_of[int];  // last command handed each tag
  int unsigned bdr_resets;  // controller resets since rst_ni
  bit bdr_watch;
  bit bdr_holding;  // the held be_done is on the port and not taken
  hn_be_done_t bdr_held;
  longint unsigned bdr_held_take;
  tb_cmd bdr_final;
  int bdr_final_tag;
  int bdr_final_gen;
  int unsigned bdr_final_data;
  int unsigned bdr_final_done;
  longint unsigned bdr_final_last_done;

  task automatic bdr_watcher();
    while (bdr_watch) begin
      @(posedge clk_i);

      // Tag hand-out: no be_done of the tag open, generation as the specification counts it
      if (be_cmd_valid && be_cmd_ready) begin
        int tag, key, want;
        tag = be_cmd.tag;
        key = (int'(be_cmd.sqid) << 16) | int'(be_cmd.sqe[31:16]);
        if (bdr_pending.exists(tag) && bdr_pending[tag] != 0)
          fail($sformatf("tag %0d handed out on be_cmd with %0d be_done of it not taken", tag, bdr_pending[tag]));
        want = bdr_gen.exists(tag) ? bdr_gen[tag] : bdr_resets % 16;
        if (int'(be_cmd.gen) != want)
          fail($sformatf("be_cmd tag %0d gen %0d, the generation count gives %0d", tag, be_cmd.gen, want));
        bdr_gen[tag] = (int'(be_cmd.gen) + 1) % 16;
        if (!bdr_uses.exists(tag)) bdr_uses[tag] = 0;
        bdr_uses[tag]++;
        bdr_cmd_of[tag] = outstanding.exists(key) ? outstanding[key] : null;
        if (bdr_final != null && outstanding.exists(key) && outstanding[key] == bdr_final) begin
          bdr_final_tag = tag;
          bdr_final_gen = be_cmd.gen;
        end
      end

      // DATA requests taken
      if (be_rsp_valid && be_rsp_ready && be_rsp.kind == RspData) begin
        int tag;
        tag = be_rsp.tag;
        if (!bdr_pending.exists(tag)) bdr_pending[tag] = 0;
        bdr_pending[tag]++;
        if (tag == bdr_final_tag && int'(be_rsp.gen) == bdr_final_gen) bdr_final_data++;
      end

      // be_done taken: the held one first, and no CQ entry of the tag's command before it
      if (be_done_valid && be_done_ready) begin
        int tag;
        tag = be_done.tag;
        if (!bdr_pending.exists(tag) || bdr_pending[tag] == 0)
          fail($sformatf("be_done for tag %0d with no DATA request of it open", tag));
        else bdr_pending[tag]--;
        if (bdr_cmd_of.exists(tag) && bdr_cmd_of[tag] != null && bdr_cmd_of[tag].posted)
          fail($sformatf("CQ entry of SQ %0d CID %0d (tag %0d) at %0d, before a be_done of its tag at %0d",
                         bdr_cmd_of[tag].sqid, bdr_cmd_of[tag].cid, tag, bdr_cmd_of[tag].post_cycle, cycle));
        if (bdr_holding) begin
          if (be_done != bdr_held)
            fail($sformatf("first be_done taken after the release is tag %0d gen %0d req %0d, not the held one",
                           be_done.tag, be_done.gen, be_done.reqid));
          bdr_holding = 0;
          bdr_held_take = cycle;
        end else if (tag == bdr_final_tag && int'(be_done.gen) == bdr_final_gen) begin
          bdr_final_done++;
          bdr_final_last_done = cycle;
        end
      end else if (bdr_holding && (!be_done_valid || be_done != bdr_held))
        fail("held be_done offer withdrawn or changed before it was taken");
    end
  endtask

  // Offers that must not start while the reset waits for the held be_done
  bit bdr_quiet;
  longint unsigned bdr_quiet_from;
  int unsigned bdr_quiet_fetches;

  task automatic bdr_quiet_watch();
    bit ar_wait, aw_wait, msix_wait, cmd_wait;
    ar_wait = 0;
    aw_wait = 0;
    msix_wait = 0;
    cmd_wait = 0;
    bdr_quiet_fetches = 0;
    while (bdr_quiet) begin
      @(posedge clk_i);
      if (cycle > bdr_quiet_from) begin
        if (m_arvalid && !ar_wait && m_arid >= IdFetchBase && m_arid < IdPrpBase) begin
          bdr_quiet_fetches++;
          fail($sformatf("fetch AR id %h started %0d cycles after the CC.EN clear", m_arid,
                         cycle - bdr_quiet_from + 16));
        end
        if (m_awvalid && !aw_wait && m_awid >= IdCplBase && m_awid < IdPgBase)
          fail($sformatf("CQ entry AW at %h started %0d cycles after the CC.EN clear", m_awaddr,
                         cycle - bdr_quiet_from + 16));
        if (msix_valid && !msix_wait)
          fail($sformatf("MSI-X offer started %0d cycles after the CC.EN clear", cycle - bdr_quiet_from + 16));
        if (be_cmd_valid && !cmd_wait)
          fail($sformatf("be_cmd offer of tag %0d started %0d cycles after the CC.EN clear", be_cmd.tag,
                         cycle - bdr_quiet_from + 16));
      end
      ar_wait = m_arvalid && !m_arready;
      aw_wait = m_awvalid && !m_awready;
      msix_wait = msix_valid && !msix_ready;
      cmd_wait = be_cmd_valid && !be_cmd_ready;
    end
  endtask

  function automatic int unsigned bdr_least_use(int skip_tag, output int least_tag);
    int unsigned least;
    least = '1;
    least_tag = -1;
    for (int t = NumAdminTags; t < NumTags; t++) begin
      int unsigned n;
      if (t == skip_tag) continue;
      n = bdr_uses.exists(t) ? bdr_uses[t] : 0;
      if (n < least) begin
        least = n;
        least_tag = t;
      end
    end
    return least;
  endfunction

  // Waits until every command but the held one has its entry
  task automatic bdr_drain(tb_cmd held, int unsigned limit = 400000);
    longint unsigned start;
    int open;
    step("drain");
    start = cycle;
    do begin
      repeat (16) @(posedge clk_i);
      open = 0;
      foreach (outstanding[k]) if (outstanding[k].kind != KindAer && outstanding[k] != held) open++;
    end while (open != 0 && cycle - start < limit);
    if (open != 0) fail($sformatf("%0d commands still open after %0d cycles", open, limit));
  endtask

  task automatic t_be_done_cycle(bit with_reset);
    localparam int unsigned Rounds = 17;
    localparam int unsigned BdrHold = 4000;  // cycles the be_done is held after CC.EN clear
    localparam int unsigned BdrResetEnd = 20000;  // cycles from its release to CSTS.RDY 0
    localparam int unsigned NumSq = 4;
    tb_cmd c, held_cmd;
    tb_shape_t s;
    logic [31:0] csts;
    logic [63:0] pba;
    int held_tag, least_tag, skip_tag;
    int unsigned acks0, rst_acks0, admin_count, flush_count, least, cap;
    longint unsigned clear_cycle, ready_cycle, release_cycle;
    bit admin_done;

    power_on();
    ctrl_enable(0, 6, 4, 32);
    if (with_reset) pair(1, 64);
    else for (int q = 1; q <= NumSq; q++) pair(q, 256);
    bdr_uses.delete();
    bdr_pending.delete();
    bdr_gen.delete();
    bdr_cmd_of.delete();
    bdr_resets = 0;
    bdr_holding = 0;
    bdr_final = null;
    bdr_final_tag = -1;
    bdr_final_gen = -1;
    bdr_final_data = 0;
    bdr_final_done = 0;
    bdr_final_last_done = 0;
    bdr_watch = 1;
    fork
      bdr_watcher();
    join_none

    // One DATA request of 2 KiB, its be_done offered and held. Without the reset the FTL
    // completes the write at once, so its CQ entry waits for that be_done.
    step("write of one DATA request, be_done held");
    ftl_done_block = 1;
    ftl_fast = 1;
    ftl_complete_early = !with_reset;
    s = shape_random();
    s.off1 = 0;
    s.err = 0;
    s.media_err = 0;
    submit_io(sqs[1], 0, 3, s, 1, held_cmd);
    begin
      longint unsigned t0;
      t0 = cycle;
      while (!be_done_valid && cycle - t0 < 20000) @(posedge clk_i);
    end
    if (!be_done_valid) begin
      fail("no be_done offered for the write");
      bdr_watch = 0;
      return;
    end
    if (!with_reset) begin
      longint unsigned t0;
      t0 = cycle;
      while (complete_cycle < held_cmd.submit_cycle && cycle - t0 < 20000) @(posedge clk_i);
      if (complete_cycle < held_cmd.submit_cycle) fail("no COMPLETE for the write with its be_done held");
    end
    ftl_complete_early = 0;
    ftl_fast = 0;
    bdr_held = be_done;
    bdr_holding = 1;
    held_tag = be_done.tag;
    skip_tag = held_tag;
    if (bdr_cmd_of[held_tag] != held_cmd) fail($sformatf("held be_done names tag %0d, not the write's", held_tag));
    note($sformatf("be_done of tag %0d gen %0d req %0d held, status %0d", held_tag, bdr_held.gen, bdr_held.reqid,
                   bdr_held.status));

    if (with_reset) begin
      // A masked vector keeps its PBA bit until step 4 returns the PBA to its reset state
      step("vector 1 masked, a Flush on SQ 1");
      msix_mask(1, 1);
      c = flush_cmd();
      submit(sqs[1], c);
      wait_cmd(c);
      repeat (50) @(posedge clk_i);
      rd64(MsixPbaBase, pba);
      if (!pba[1]) fail($sformatf("PBA %h: vector 1 bit clear after an entry of CQ 1 while masked", pba));

      // Controller reset with the be_done held. Step 4 waits for it, so the tables are not cleared
      // and CSTS.RDY stays 1. Fetching, posting, MSI-X and be_cmd stay stopped, and a doorbell is ignored.
      step("CC.EN clear with be_done held");
      acks0 = ftl_flush_all_acks;
      rst_acks0 = fw_rst_acks;
      wr32(RegCc, cc_value(0));
      clear_cycle = cycle;
      bdr_quiet_from = clear_cycle + 16;
      bdr_quiet = 1;
      fork
        bdr_quiet_watch();
      join_none
      repeat (urange(100, 400)) @(posedge clk_i);
      c = flush_cmd();
      submit(sqs[1], c);
      do begin
        rd32(RegCsts, csts);
        if (!csts[0]) break;
        repeat (20) @(posedge clk_i);
      end while (cycle - clear_cycle < BdrHold);
      if (!csts[0])
        fail($sformatf("CSTS.RDY 0 at %0d, %0d cycles after CC.EN clear, with the be_done of before the reset held",
                       cycle, cycle - clear_cycle));
      if (!bdr_holding) fail("held be_done taken during the hold");
      rd64(MsixPbaBase, pba);
      if (!pba[1]) fail($sformatf("PBA %h: vector 1 bit cleared with the be_done of before the reset held", pba));
      note($sformatf("%0d cycles held after CC.EN clear: CSTS.RDY %0d, %0d flush-all ACK", cycle - clear_cycle, csts[0],
                     ftl_flush_all_acks - acks0));

      // Release: the held be_done goes first, then the reset ends within the bound
      step("held be_done released");
      release_cycle = cycle;
      ftl_done_block = 0;
      begin
        longint unsigned t0;
        t0 = cycle;
        while (bdr_holding && cycle - t0 < 2000) @(posedge clk_i);
      end
      if (bdr_holding) fail("held be_done not taken within 2000 cycles of its release");
      wait_csts(32'h1, 32'h0, csts, BdrResetEnd);
      ready_cycle = cycle;
      bdr_quiet = 0;
      if (csts[0])
        fail($sformatf("CSTS.RDY still 1 %0d cycles after the held be_done was released", cycle - release_cycle));
      if (ftl_flush_all_acks != acks0 + 1)
        fail($sformatf("%0d flush-all ACKs during the reset, expected 1", ftl_flush_all_acks - acks0));
      if (fw_rst_acks != rst_acks0 + 1)
        fail($sformatf("%0d firmware reset ACKs during the reset, expected 1", fw_rst_acks - rst_acks0));
      if (ready_cycle <= bdr_held_take)
        fail($sformatf("CSTS.RDY 0 seen at %0d, held be_done taken at %0d", ready_cycle, bdr_held_take));
      rd64(MsixPbaBase, pba);
      if (pba[1]) fail($sformatf("PBA %h: vector 1 bit still set after the reset", pba));
      msix_mask(1, 0);
      if (bdr_quiet_fetches != 0)
        fail($sformatf("%0d fetch ARs after the doorbell written during the reset", bdr_quiet_fetches));
      host_run = 0;
      repeat (20) @(posedge clk_i);
      host_clear();
      note($sformatf("CC.EN clear at %0d, be_done released at %0d, taken at %0d, CSTS.RDY 0 seen at %0d", clear_cycle,
                     release_cycle, bdr_held_take, ready_cycle));

      // Every generation advances at the reset, the held tag from the generation of its be_done
      foreach (bdr_gen[t]) bdr_gen[t] = (bdr_gen[t] + 1) % 16;
      bdr_gen[held_tag] = (int'(bdr_held.gen) + 1) % 16;
      bdr_resets++;

      step("enable after the reset");
      ctrl_enable(0, 6, 4, 32);
      for (int q = 1; q <= NumSq; q++) pair(q, 256);
      skip_tag = -1;
    end
    io_max_out = NumSq * 255;
    cq_db_batch = 32;
    cq_poll_gap = 2;

    // Admin stream: Get Features 07h, run by the admin engine one at a time
    admin_done = 0;
    admin_count = Rounds * NumAdminTags + NumAdminTags;
    fork
      begin
        for (int unsigned i = 0; i < admin_count; i++) begin
          tb_cmd a;
          a = admin_cmd(AdmGetFeatures, FidNumQueues);
          run_admin(a);
          expect_status(a, StOk, "Get Features 07h");
        end
        admin_done = 1;
      end
    join_none

    // I/O stream: Flush without data on every SQ until every I/O tag is used enough, the held
    // one left out while its be_done is still held
    step("Flush commands cycling the tags");
    ftl_fast = 1;
    flush_count = 0;
    cap = 3 * Rounds * (NumTags - NumAdminTags);
    least = 0;
    while (flush_count < cap) begin
      int unsigned issued;
      least = bdr_least_use(skip_tag, least_tag);
      if (least >= Rounds) break;
      issued = 0;
      for (int q = 1; q <= NumSq; q++) begin
        int unsigned n;
        n = 0;
        while (n < 32 && sqs[q].space() != 0 && outstanding.size() < io_max_out) begin
          c = flush_cmd();
          submit(sqs[q], c, 0);
          n++;
        end
        if (n != 0) ring_sq(sqs[q]);
        issued += n;
      end
      flush_count += issued;
      if (issued == 0) repeat (8) @(posedge clk_i);
    end
    bdr_drain(held_cmd);
    while (!admin_done) @(posedge clk_i);
    least = bdr_least_use(skip_tag, least_tag);
    note($sformatf("%0d Flush and %0d admin commands after the enable, least used I/O tag %0d taken %0d times",
                   flush_count, admin_count, least_tag, least));
    if (least < Rounds)
      fail($sformatf("I/O tag %0d taken %0d times after %0d Flush commands, %0d wanted", least_tag, least, flush_count,
                     Rounds));
    if (!bdr_holding && ftl_done_block) fail("held be_done taken before its release");
    if (bdr_uses.exists(held_tag))
      note($sformatf("held tag %0d taken %0d times on be_cmd", held_tag, bdr_uses[held_tag]));
    ftl_fast = 0;

    // One command with DATA. Its COMPLETE comes before its be_done, so only that be_done may
    // let its CQ entry out.
    step(with_reset ? "write with DATA" : "write with DATA, then the held be_done released");
    ftl_complete_early = 1;
    s = shape_random();
    s.err = 0;
    s.media_err = 0;
    c = null;
    bdr_final = io_cmd(0, urange(0, 7), s, (1 << 16) | sqs[1].next_cid);
    submit(sqs[1], bdr_final);
    begin
      longint unsigned t0;
      t0 = cycle;
      while (bdr_final_data == 0 && cycle - t0 < 20000) @(posedge clk_i);
      repeat (2000) @(posedge clk_i);
    end
    if (bdr_final_data == 0) fail("no DATA request taken for the write");
    if (ftl_done_block && bdr_final.posted)
      fail($sformatf("CQ entry of the write at %0d while the held be_done blocks its own", bdr_final.post_cycle));
    if (!with_reset && held_cmd.posted)
      fail($sformatf("CQ entry of the held write at %0d with its be_done not taken", held_cmd.post_cycle));
    ftl_done_block = 0;
    wait_cmd(bdr_final);
    if (!with_reset) begin
      wait_cmd(held_cmd);
      if (held_cmd.posted && held_cmd.post_cycle <= bdr_held_take)
        fail($sformatf("CQ entry of the held write at %0d, its be_done taken at %0d", held_cmd.post_cycle,
                       bdr_held_take));
    end
    ftl_complete_early = 0;
    wait_idle();
    if (bdr_holding) fail("held be_done never taken");
    if (bdr_final_done != bdr_final_data)
      fail($sformatf("write tag %0d: %0d be_done taken for %0d DATA requests", bdr_final_tag, bdr_final_done,
                     bdr_final_data));
    if (bdr_final.posted && bdr_final.post_cycle <= bdr_final_last_done)
      fail($sformatf("CQ entry of the write at %0d, its last be_done at %0d", bdr_final.post_cycle,
                     bdr_final_last_done));
    if (bdr_final_tag == held_tag) cover_hit("be_done_final_on_held_tag");
    note($sformatf("write tag %0d gen %0d: %0d DATA, last own be_done %0d, entry %0d, held be_done taken at %0d",
                   bdr_final_tag, bdr_final_gen, bdr_final_data, bdr_final_last_done, bdr_final.post_cycle,
                   bdr_held_take));

    // The tags keep working afterwards
    traffic(60, '{1, 2});
    wait_idle();
    bdr_watch = 0;
    bdr_final = null;
  endtask

  // ---------------------------------------------------------------------------
  // PRP-LIST CQ WITH SLOW PAGE READS, ADMIN CQ FULL
  // ---------------------------------------------------------------------------
  localparam int unsigned LcoWindow = 64;  // cycles inside which two completions may swap slots

  longint unsigned lco_ready[int];  // COMPLETE taken, by command key, for commands without host writes
  tb_cmd lco_cmd_of[int];
  tb_cmd lco_open[int];  // COMPLETE taken and no entry yet, every command of CQ 1
  bit lco_watch;
  bit lco_hold_run;
  int unsigned lco_holds;
  int unsigned lco_waited;  // releases with CQ 1 completions waiting
  int unsigned lco_most_waiting;
  int unsigned lco_most_sqs;  // SQs with completions waiting at one release

  task automatic lco_watcher();
    while (lco_watch) begin
      @(posedge clk_i);
      if (be_cmd_valid && be_cmd_ready) begin
        int key;
        key = (int'(be_cmd.sqid) << 16) | int'(be_cmd.sqe[31:16]);
        lco_cmd_of[be_cmd.tag] = outstanding.exists(key) ? outstanding[key] : null;
      end
      if (be_rsp_valid && be_rsp_ready && be_rsp.kind == RspComplete && lco_cmd_of.exists(be_rsp.tag)) begin
        tb_cmd c;
        c = lco_cmd_of[be_rsp.tag];
        if (c != null && c.cqid == 1 && !c.to_host) lco_ready[c.key()] = cycle;
        if (c != null && c.cqid == 1) lco_open[c.key()] = c;
      end
    end
  endtask

  function automatic int unsigned lco_waiting();
    int keys[$];
    foreach (lco_open[k]) if (lco_open[k].posted || lco_open[k].done) keys.push_back(k);
    foreach (keys[i]) lco_open.delete(keys[i]);
    return lco_open.size();
  endfunction

  // Holds every read of CQ 1's list page until completions wait for it, then lets it go
  task automatic lco_holder(longint unsigned list_page);
    while (lco_hold_run) begin
      longint unsigned t0;
      int unsigned hold, waiting;
      u_mem.hold_addr_lo = list_page;
      u_mem.hold_addr_hi = list_page + page_bytes() - 1;
      while (lco_hold_run && u_mem.held_reads() == 0) @(posedge clk_i);
      if (!lco_hold_run) break;
      lco_holds++;
      hold = urange(200, 2500);
      t0 = cycle;
      do begin
        repeat (16) @(posedge clk_i);
        waiting = lco_waiting();
      end while (lco_hold_run && (cycle - t0 < hold || (waiting < 8 && cycle - t0 < 20000)));
      if (waiting != 0) lco_waited++;
      if (waiting > lco_most_waiting) lco_most_waiting = waiting;
      begin
        bit sq_seen[int];
        foreach (lco_open[k]) sq_seen[lco_open[k].sqid] = 1;
        if (sq_seen.size() > lco_most_sqs) lco_most_sqs = sq_seen.size();
      end
      u_mem.hold_addr_lo = 1;
      u_mem.hold_addr_hi = 0;
      repeat (300) @(posedge clk_i);
    end
    u_mem.hold_addr_lo = 1;
    u_mem.hold_addr_hi = 0;
  endtask

  task automatic t_list_cq_order();
    localparam int unsigned NumSq = 4;
    localparam int unsigned AdminCq = 4;
    tb_cmd c;
    int unsigned size, per_page, count, admin_rounds, admin_fills, io_during_hold;
    int qids[$];
    bit admin_done;
    if (!Enterprise) begin
      fail("list_cq_order needs the enterprise build (CAP.CQR 0)");
      return;
    end
    sqhd_check = 1;
    power_on();

    // Admin SQ of 16 entries, admin CQ of 4
    ctrl_enable(0, 6, urange(4, 5), 16, 0, 1, AdminCq);
    per_page = page_bytes() / (1 << cc_iocqes);
    size = 3 * per_page + urange(8, per_page - 8);
    create_cq(1, size, 0, -1, 1, c);
    expect_status(c, StOk, "Create PRP-list CQ 1");
    if (cqs[1].list_base.size() != 1) fail($sformatf("CQ 1 list takes %0d pages", cqs[1].list_base.size()));
    for (int q = 1; q <= NumSq; q++) begin
      create_sq(q, urange(16, 64), 1, 1, 0, 0, c);
      expect_status(c, StOk, $sformatf("Create SQ %0d on CQ 1", q));
      qids.push_back(q);
    end
    note($sformatf("CQ 1: %0d entries of %0d bytes, %0d a page, %0d SQs", size, 1 << cc_iocqes, per_page, NumSq));

    lco_ready.delete();
    lco_cmd_of.delete();
    lco_holds = 0;
    lco_waited = 0;
    lco_most_waiting = 0;
    lco_most_sqs = 0;
    lco_open.delete();
    cq_order.delete();
    cq_order_qid = 1;
    lco_watch = 1;
    lco_hold_run = 1;
    fork
      lco_watcher();
      lco_holder(cqs[1].list_base[0]);
      // The FTL holds its completions for a while and then lets them go together
      while (lco_hold_run) begin
        repeat (urange(200, 1500)) @(posedge clk_i);
        ftl_hold = !ftl_hold && lco_hold_run;
      end
    join_none
    io_max_out = 200;

    // Admin CQ filled while I/O runs: entries past the fourth wait for head doorbells
    admin_done = 0;
    admin_rounds = 6;
    admin_fills = 0;
    io_during_hold = 0;
    fork
      for (int r = 0; r < admin_rounds; r++) begin
        tb_cmd a[$];
        int unsigned n, done0;
        longint unsigned t0;
        repeat (urange(500, 3000)) @(posedge clk_i);
        cq_hold[0] = 1;
        n = urange(6, 10);
        for (int unsigned i = 0; i < n; i++) begin
          tb_cmd x;
          x = admin_cmd(AdmGetFeatures, FidNumQueues);
          run_admin(x, 0);
          a.push_back(x);
        end
        t0 = cycle;
        while (cqs[0].written.size() < AdminCq - 1 && cycle - t0 < 20000) @(posedge clk_i);
        if (cqs[0].written.size() < AdminCq - 1) fail($sformatf("admin CQ holds %0d entries", cqs[0].written.size()));
        else admin_fills++;
        done0 = completed_count;
        repeat (urange(500, 2000)) @(posedge clk_i);
        io_during_hold += completed_count - done0;
        cq_hold[0] = 0;
        foreach (a[i]) begin
          wait_cmd(a[i]);
          expect_status(a[i], StOk, "Get Features 07h");
        end
      end
      admin_done = 1;
    join_none

    // I/O on every SQ until CQ 1 has wrapped twice
    nlb_max = 15;
    count = 3 * size;
    traffic(count, qids);
    wait_idle();
    while (!admin_done) @(posedge clk_i);
    lco_hold_run = 0;
    ftl_hold = 0;
    repeat (400) @(posedge clk_i);
    wait_idle();
    lco_watch = 0;

    // Slot order of CQ 1 against the COMPLETE order
    begin
      longint unsigned latest;
      int latest_ix, checked, swaps;
      latest = 0;
      latest_ix = -1;
      checked = 0;
      swaps = 0;
      foreach (cq_order[i]) begin
        int k;
        k = cq_order[i].key();
        if (!lco_ready.exists(k)) continue;
        checked++;
        if (latest_ix >= 0 && latest > lco_ready[k] + LcoWindow) begin
          swaps++;
          if (swaps <= 5)
            fail($sformatf({"CQ 1 consume position %0d: SQ %0d CID %0d, COMPLETE at %0d, comes after SQ %0d CID %0d ",
                            "at position %0d, COMPLETE at %0d"}, i, cq_order[i].sqid, cq_order[i].cid, lco_ready[k],
                           cq_order[latest_ix].sqid, cq_order[latest_ix].cid, latest_ix, latest));
        end
        if (lco_ready[k] > latest) begin
          latest = lco_ready[k];
          latest_ix = i;
        end
      end
      if (swaps > 5) fail($sformatf("%0d entries of CQ 1 in all behind later COMPLETEs", swaps));
      note($sformatf({"CQ 1: %0d entries, %0d checked for order, %0d page reads held, %0d with completions ",
                      "waiting, at most %0d from %0d SQs"}, cq_order.size(), checked, lco_holds, lco_waited,
                     lco_most_waiting, lco_most_sqs));
    end
    cq_order_qid = -1;
    if (cqs[1].consumed < 2 * size) fail($sformatf("CQ 1 took %0d entries, not two wraps of %0d", cqs[1].consumed, size));
    io_max_out = 64;
    if (lco_holds < 3) fail($sformatf("only %0d CQ 1 page reads held", lco_holds));
    if (lco_waited == 0) fail("no completion of CQ 1 waited for a held page read");
    if (lco_most_sqs < 2) fail("completions of CQ 1 from one SQ only waited for a held page read");
    else cover_hit("list_cq_order_page_wait");
    if (admin_fills != admin_rounds) fail($sformatf("admin CQ full in %0d of %0d rounds", admin_fills, admin_rounds));
    if (io_during_hold == 0) fail("no completion while the admin CQ was full");
    note($sformatf("admin CQ full %0d times, %0d completions while it was held", admin_fills, io_during_hold));
  endtask

  task automatic run_test_hold(string name, output bit found);
    found = 1'b1;
    case (name)
      "be_done_reset": fork t_be_done_cycle(1); join
      "be_done_cycle": fork t_be_done_cycle(0); join
      "list_cq_order": fork t_list_cq_order(); join
      default: found = 1'b0;
    endcase
  endtask
