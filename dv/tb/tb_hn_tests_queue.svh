  // ---------------------------------------------------------------------------
  // HOST HELPERS
  // ---------------------------------------------------------------------------
  // Queues an admin command without ringing, so several can go back to back
  task automatic admin_queue(tb_cmd c);
    c.sqid = 0;
    refm.predict_admin(c, c.qlist);
    submit(sqs[0], c, 0);
  endtask

  // Flush entry with only dword 0 written, for queues whose memory already holds the rest
  task automatic submit_flush_fast(tb_sq q, output tb_cmd c);
    c = flush_cmd();
    while (q.space() == 0) @(posedge clk_i);
    c.sqid = q.qid;
    c.cqid = q.cqid;
    c.slot = q.tail;
    c.slot_pos = q.tail_pos;
    c.cid = q.next_cid;
    do begin
      q.next_cid = (q.next_cid + 1) % 65536;
    end while (outstanding.exists((q.qid << 16) | q.next_cid));
    c.sqe[31:16] = c.cid;
    c.submit_cycle = cycle;
    mem.wr32(q.slot_addr(q.tail), c.sqe[31:0]);
    q.slot_cmd[q.tail] = c;
    outstanding[c.key()] = c;
    q.tail = (q.tail + 1) % q.size;
    q.tail_pos++;
    submitted_count++;
  endtask

  // Every slot of a contiguous SQ as a flush entry with NSID 1
  function automatic void prefill_flush(tb_sq q);
    for (longint unsigned l = q.base >> 5; l < (q.base + longint'(q.size) * q.es) >> 5; l++)
      mem.line[l] = ((l << 5) - q.base) % q.es == 0 ? 256'h1 << 32 : 256'h0;
  endfunction

  // Reads the entries the block wrote, without a head doorbell, for a CQ being deleted
  function automatic int unsigned drain_quiet(tb_cq q);
    logic [31:0] dw[4];
    longint unsigned a;
    int unsigned taken;
    taken = 0;
    forever begin
      a = q.slot_addr(q.head);
      dw[3] = mem.rd32(a + 12);
      if (dw[3][16] != q.phase || !q.written.exists(q.head)) break;
      dw[0] = mem.rd32(a);
      dw[1] = mem.rd32(a + 4);
      dw[2] = mem.rd32(a + 8);
      q.written.delete(q.head);
      check_entry(q, q.head, dw);
      q.head = (q.head + 1) % q.size;
      if (q.head == 0) q.phase = !q.phase;
      q.consumed++;
      taken++;
    end
    return taken;
  endfunction

  // Create I/O CQ built as create_cq does, for queuing behind other admin commands
  function automatic tb_cmd cq_create_cmd(int qid, int unsigned size, output tb_cq q, input bit pc = 1);
    tb_cmd c, h;
    longint unsigned prp1;
    q = new();
    q.qid = qid;
    q.size = size;
    q.es = 1 << ((cc_iocqes == 5) ? 5 : 4);
    q.pc = pc;
    q.vector = qid % NumVectors;
    q.ien = 1;
    q.phase = 1;
    h = new();
    prp1 = place_queue(size * q.es, pc, RgnCq, qid, h);
    if (pc) q.base = h.seg_addr[0];
    else q.pages = h.seg_addr;
    q.list_base = h.alloc_base;
    c = admin_cmd(AdmCreateIoCq, {16'(size - 1), 16'(qid)}, {16'(q.vector), 14'h0, 1'b1, pc}, 0, prp1);
    c.qlist = q.list_base;
    return c;
  endfunction

  function automatic int unsigned fetched_of(int qid);
    int unsigned n;
    n = 0;
    foreach (outstanding[k]) if (outstanding[k].sqid == qid && outstanding[k].fetched) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // CQ ROOM AND POST MONITOR
  // ---------------------------------------------------------------------------
  // Per I/O CQ: SQ entries fetched for it, slots released by head doorbell, entries posted.
  // A doorbell counts from its W beat, before the block can see it, so the room check can
  // only be late, never early.
  tb_cq mon_cq[int];
  longint unsigned mon_fetched[int];
  longint unsigned mon_released[int];
  longint unsigned mon_posts[int];
  longint unsigned mon_last_post[int];
  int unsigned mon_head[int];
  int unsigned mon_peak[int];
  int unsigned mon_first_writes[int];  // writes of slot 0
  int unsigned mon_last_writes[int];  // writes of slot N - 1

  typedef struct {
    logic [7:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned next;
  } mon_aw_t;

  mon_aw_t mon_aw_q[$];

  function automatic void mon_sync(int q);
    if (mon_cq.exists(q) && mon_cq[q] == cqs[q]) return;
    mon_cq[q] = cqs[q];
    mon_fetched[q] = 0;
    mon_released[q] = 0;
    mon_posts[q] = 0;
    mon_last_post[q] = cycle;
    mon_head[q] = cqs[q].db_head;
    mon_peak[q] = 0;
    mon_first_writes[q] = 0;
    mon_last_writes[q] = 0;
  endfunction

  function automatic void mon_fetch(longint unsigned addr, int unsigned len);
    tb_perm_t p;
    tb_sq s;
    int cq;
    int unsigned n;
    longint unsigned open;
    if (!mem.perm.exists(addr >> 5)) return;
    p = mem.perm[addr>>5];
    if (p.kind != RgnSq || p.owner == 0 || !sqs.exists(p.owner)) return;
    s = sqs[p.owner];
    cq = s.cqid;
    if (!cqs.exists(cq)) return;
    mon_sync(cq);
    n = (32 * (len + 1)) / s.es;
    if (n == 0) n = 1;
    mon_fetched[cq] += n;
    open = mon_fetched[cq] - mon_released[cq];
    if (open > mon_peak[cq]) mon_peak[cq] = open;
    if (open == cqs[cq].size - 1) cover_hit("cq_room_taken");
    if (open > cqs[cq].size - 1)
      fail($sformatf("fetch of %0d entries of SQ %0d leaves %0d fetched and not released on CQ %0d of %0d slots", n,
                     s.qid, open, cq, cqs[cq].size));
  endfunction

  function automatic void mon_post(longint unsigned addr, logic [255:0] data);
    tb_perm_t p;
    tb_cq q;
    int unsigned lane, slot;
    bit phase, want;
    if (!mem.perm.exists(addr >> 5)) return;
    p = mem.perm[addr>>5];
    if (p.kind != RgnCq || !cqs.exists(p.owner)) return;
    q = cqs[p.owner];
    mon_sync(q.qid);
    lane = addr % 32;
    slot = (p.qoff + lane) / q.es;
    phase = data[8*lane+96+16];
    mon_posts[q.qid]++;
    mon_last_post[q.qid] = cycle;
    if (slot == 0) begin
      want = mon_first_writes[q.qid] % 2 == 0;
      mon_first_writes[q.qid]++;
      if (phase != want)
        fail($sformatf("CQ %0d slot 0 write %0d has phase %0d, expected %0d", q.qid, mon_first_writes[q.qid], phase,
                       want));
    end
    if (slot == q.size - 1) begin
      want = mon_last_writes[q.qid] % 2 == 0;
      mon_last_writes[q.qid]++;
      if (phase != want)
        fail($sformatf("CQ %0d slot %0d write %0d has phase %0d, expected %0d", q.qid, slot, mon_last_writes[q.qid],
                       phase, want));
    end
  endfunction

  task automatic port_monitor();
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        mon_aw_q.delete();
        continue;
      end
      foreach (cqs[q]) begin
        if (q == 0) continue;
        mon_sync(q);
        if (cqs[q].db_head != mon_head[q]) begin
          mon_released[q] += (cqs[q].db_head + cqs[q].size - mon_head[q]) % cqs[q].size;
          mon_head[q] = cqs[q].db_head;
        end
      end
      if (m_arvalid && m_arready && m_arid >= IdFetchBase && m_arid < IdPrpBase) mon_fetch(m_araddr, m_arlen);
      if (m_awvalid && m_awready) begin
        mon_aw_t w;
        w.id = m_awid;
        w.addr = m_awaddr;
        w.beats = m_awlen + 1;
        w.next = 0;
        mon_aw_q.push_back(w);
      end
      if (m_wvalid && m_wready && mon_aw_q.size() != 0) begin
        if (mon_aw_q[0].next == 0 && mon_aw_q[0].id >= IdCplBase && mon_aw_q[0].id < IdPgBase)
          mon_post(mon_aw_q[0].addr, m_wdata);
        mon_aw_q[0].next++;
        if (mon_aw_q[0].next == mon_aw_q[0].beats) void'(mon_aw_q.pop_front());
      end
    end
  endtask

  // Waits until CQ q has had no new entry for quiet cycles
  task automatic wait_posts_settle(int q, int unsigned quiet, int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (cycle - start < limit) begin
      repeat (16) @(posedge clk_i);
      if (mon_cq.exists(q) && cycle - mon_last_post[q] >= quiet) return;
    end
    fail($sformatf("CQ %0d still receiving entries after %0d cycles", q, limit));
  endtask

  // ---------------------------------------------------------------------------
  // FTL AND CONTROL PORT WATCH
  // ---------------------------------------------------------------------------
  int unsigned watch_data_open;  // DATA requests taken and their be_done not yet taken
  bit watch_ftl_open[int];  // tags taken on be_cmd and not completed on be_rsp
  int watch_tag[int];  // be_cmd tag by command key
  int watch_gen[int];
  longint unsigned watch_take[int];
  int watch_abort_tag[$];  // CtlAbort messages taken
  int watch_abort_gen[$];
  longint unsigned watch_abort_cycle[$];
  longint unsigned watch_flush_sq_offer[int];  // first cycle CtlFlushSq was offered, by SQ

  task automatic ftl_watch();
    bit ctl_wait;
    ctl_wait = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        watch_data_open = 0;
        watch_ftl_open.delete();
        continue;
      end
      if (be_rsp_valid && be_rsp_ready && be_rsp.kind == RspData) watch_data_open++;
      if (be_rsp_valid && be_rsp_ready && be_rsp.kind == RspComplete) watch_ftl_open.delete(be_rsp.tag);
      if (be_rsp_valid && be_rsp_ready && be_rsp.kind == RspAck && be_rsp.ack_kind == CtlFlushAll)
        watch_ftl_open.delete();
      if (be_done_valid && be_done_ready && watch_data_open != 0) watch_data_open--;
      if (be_cmd_valid && be_cmd_ready) begin
        int k;
        k = (int'(be_cmd.sqid) << 16) | int'(be_cmd.sqe[31:16]);
        watch_tag[k] = be_cmd.tag;
        watch_gen[k] = be_cmd.gen;
        watch_take[k] = cycle;
        watch_ftl_open[be_cmd.tag] = 1;
      end
      if (be_ctl_valid && !ctl_wait && be_ctl.kind == CtlFlushSq && !watch_flush_sq_offer.exists(be_ctl.sqid))
        watch_flush_sq_offer[be_ctl.sqid] = cycle;
      if (be_ctl_valid && be_ctl_ready && be_ctl.kind == CtlAbort) begin
        watch_abort_tag.push_back(be_ctl.tag);
        watch_abort_gen.push_back(be_ctl.gen);
        watch_abort_cycle.push_back(cycle);
      end
      ctl_wait = be_ctl_valid && !be_ctl_ready;
    end
  endtask

  // Index of the CtlAbort for the command's tag and generation, or -1
  function automatic int abort_sent_for(tb_cmd c);
    if (!watch_tag.exists(c.key())) return -1;
    foreach (watch_abort_tag[i])
      if (watch_abort_tag[i] == watch_tag[c.key()] && watch_abort_gen[i] == watch_gen[c.key()] &&
          watch_abort_cycle[i] > watch_take[c.key()])
        return i;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // CONTROLLER RESET WITH EVERY TAG OR 1,000 COMMANDS IN FLIGHT
  // ---------------------------------------------------------------------------
  longint unsigned rst_clear_at;  // clearing write returned
  longint unsigned rst_flush_at;  // CtlFlushAll first offered
  longint unsigned rst_rdy0_at;  // CSTS read showing RDY 0 returned
  int unsigned rst_flush_alls;
  int rst_reads_open;  // manager port transactions without their last R or B
  int rst_writes_open;

  // Offers that start after each reset step, from the ports alone
  task automatic reset_watch();
    bit ar_wait, aw_wait, cmd_wait, msix_wait, ctl_wait;
    ar_wait = 0;
    aw_wait = 0;
    cmd_wait = 0;
    msix_wait = 0;
    ctl_wait = 0;
    forever begin
      @(posedge clk_i);
      if (rst_clear_at != 0) begin
        if (m_arvalid && !ar_wait && m_arid >= IdFetchBase && m_arid < IdPrpBase && cycle > rst_clear_at + 16)
          fail($sformatf("fetch AR id %h started %0d cycles after the CC.EN clear", m_arid, cycle - rst_clear_at));
        if (m_awvalid && !aw_wait && m_awid >= IdCplBase && m_awid < IdPgBase && cycle > rst_clear_at + 16)
          fail($sformatf("CQ entry AW at %h started %0d cycles after the CC.EN clear", m_awaddr, cycle - rst_clear_at));
        if (msix_valid && !msix_wait && cycle > rst_clear_at + 16)
          fail($sformatf("MSI-X offer started %0d cycles after the CC.EN clear", cycle - rst_clear_at));
        if (be_cmd_valid && !cmd_wait && cycle > rst_clear_at + 16)
          fail($sformatf("be_cmd offer of tag %0d started %0d cycles after the CC.EN clear", be_cmd.tag,
                         cycle - rst_clear_at));
        if (rst_flush_at != 0 && ((m_arvalid && !ar_wait) || (m_awvalid && !aw_wait)))
          fail($sformatf("AR or AW started after CtlFlushAll was offered (AR id %h valid %0d, AW id %h valid %0d)",
                         m_arid, m_arvalid, m_awid, m_awvalid));
        if (rst_flush_at != 0 && be_cmd_valid && be_cmd_ready)
          fail($sformatf("be_cmd tag %0d taken after CtlFlushAll was offered", be_cmd.tag));
        if (be_ctl_valid && !ctl_wait && be_ctl.kind == CtlFlushAll && rst_flush_at == 0) rst_flush_at = cycle;
        if (rst_rdy0_at != 0 && (m_arvalid || m_awvalid || m_wvalid || m_rvalid || m_bvalid))
          fail($sformatf("manager port traffic after CSTS.RDY cleared: AR %0d AW %0d W %0d R %0d B %0d", m_arvalid,
                         m_awvalid, m_wvalid, m_rvalid, m_bvalid));
        if (rst_rdy0_at != 0 && (be_cmd_valid || msix_valid))
          fail($sformatf("be_cmd %0d or MSI-X %0d offered after CSTS.RDY cleared", be_cmd_valid, msix_valid));
      end
      if (be_ctl_valid && be_ctl_ready && be_ctl.kind == CtlFlushAll) rst_flush_alls++;
      if (m_arvalid && m_arready) rst_reads_open++;
      if (m_rvalid && m_rready && m_rlast) rst_reads_open--;
      if (m_awvalid && m_awready) rst_writes_open++;
      if (m_bvalid && m_bready) rst_writes_open--;
      ar_wait = m_arvalid && !m_arready;
      aw_wait = m_awvalid && !m_awready;
      cmd_wait = be_cmd_valid && !be_cmd_ready;
      msix_wait = msix_valid && !msix_ready;
      ctl_wait = be_ctl_valid && !be_ctl_ready;
    end
  endtask

  task automatic t_reset_full();
    tb_cmd c;
    int unsigned open_fetched, waiting, flush_before;
    logic [31:0] csts;
    power_on();
    fork
      ftl_watch();
      reset_watch();
    join_none
    rst_clear_at = 0;
    rst_flush_at = 0;
    rst_rdy0_at = 0;
    rst_flush_alls = 0;
    io_max_out = 4000;
    ftl_hold = 1;
    if (!Enterprise) begin
      // Boot: every I/O tag at the FTL, every admin tag behind an AER at the firmware
      ctrl_enable(0, 6, 4, 32);
      create_cq(1, 512, 1, -1, 1, c);
      expect_status(c, StOk, "Create CQ 1");
      create_cq(2, 512, 1, -1, 1, c);
      expect_status(c, StOk, "Create CQ 2");
      for (int q = 1; q <= 4; q++) begin
        create_sq(q, 256, 1 + q % 2, 1, 0, 0, c);
        expect_status(c, StOk, "Create SQ");
      end
      for (int i = 0; i < NumAdminTags; i++) begin
        c = admin_cmd(AdmAsyncEvent, 0);
        run_admin(c, 0);
      end
      for (int i = 0; i < 600; i++) begin
        tb_shape_t s;
        tb_sq q;
        q = sqs[1 + i % 4];
        s = shape_random();
        if (chance(70)) begin
          c = flush_cmd();
          submit(q, c, 0);
        end else submit_io(q, chance(50), urange(0, 7), s, 0, c);
        if (i % 32 >= 28) ring_sq(q);
      end
      for (int q = 1; q <= 4; q++) ring_sq(sqs[q]);
      step("every tag in use");
      begin
        longint unsigned t0;
        t0 = cycle;
        while ((watch_ftl_open.size() < NumIoTags || fw_aer_held < NumAdminTags) && cycle - t0 < 60000)
          @(posedge clk_i);
        repeat (2000) @(posedge clk_i);
      end
      if (watch_ftl_open.size() != NumIoTags)
        fail($sformatf("FTL holds %0d commands, expected every I/O tag (%0d)", watch_ftl_open.size(), NumIoTags));
      if (fw_aer_held != NumAdminTags)
        fail($sformatf("firmware holds %0d AERs, expected every admin tag (%0d)", fw_aer_held, NumAdminTags));
      else cover_hit("reset_every_tag");
    end else begin
      // Enterprise: 1,000 commands at the FTL and behind a closed be_cmd, writes moving data
      ctrl_enable(0, 6, 4, 16);
      for (int q = 1; q <= 4; q++) pair(q, 512);
      for (int i = 0; i < 950; i++) begin
        tb_shape_t s;
        tb_sq q;
        q = sqs[1 + i % 4];
        s = shape_random();
        s.media_err = 0;
        if (chance(75)) begin
          c = flush_cmd();
          submit(q, c, 0);
        end else submit_io(q, chance(50), urange(0, 7), s, 0, c);
        if (i % 32 >= 28) ring_sq(q);
      end
      for (int q = 1; q <= 4; q++) ring_sq(sqs[q]);
      while (ftl_accepted < 950) @(posedge clk_i);

      // Slow host reads, so the next writes are still moving data at the clear
      u_mem.rd_lat_min = 3000;
      u_mem.rd_lat_max = 3000;
      for (int i = 0; i < 60; i++) begin
        tb_shape_t s;
        s = shape_random();
        s.media_err = 0;
        submit_io(sqs[1 + i % 4], 0, 63, s, 0, c);
      end
      for (int q = 1; q <= 4; q++) ring_sq(sqs[q]);
      while (ftl_accepted < 1010) @(posedge clk_i);
      ftl_block = 1;
      for (int i = 0; i < 80; i++) begin
        c = flush_cmd();
        submit(sqs[1 + i % 4], c, 0);
      end
      for (int q = 1; q <= 4; q++) ring_sq(sqs[q]);
      repeat (4000) @(posedge clk_i);
      if (!be_cmd_valid) fail("no command offered on be_cmd before the clear");
      if (watch_data_open == 0) fail("no DATA request open at the clear");
      else cover_hit("reset_data_open");
    end
    open_fetched = 0;
    waiting = 0;
    foreach (outstanding[k]) begin
      if (outstanding[k].kind == KindAer) continue;
      if (outstanding[k].fetched) open_fetched++;
      else waiting++;
    end
    note($sformatf("at the clear: %0d commands fetched and open, %0d waiting in SQs, FTL holds %0d, %0d DATA open",
                   open_fetched, waiting, watch_ftl_open.size(), watch_data_open));
    if (Enterprise && open_fetched < 1000)
      fail($sformatf("only %0d commands fetched and open at the clear", open_fetched));
    if (waiting == 0) fail("no entry waiting in the SQs at the clear");

    // Clear, then open be_cmd so the offer can be taken before CtlFlushAll
    step("CC.EN clear");
    flush_before = ftl_flush_all_acks;
    rst_flush_alls = 0;
    wr32(RegCc, cc_value(0));
    rst_clear_at = cycle;
    fork
      begin
        repeat (600) @(posedge clk_i);
        ftl_block = 0;
      end
    join_none
    wait_csts(32'h1, 32'h0, csts, 200000);
    rst_rdy0_at = cycle;
    host_run = 0;
    ftl_hold = 0;
    note($sformatf("clear at %0d, CtlFlushAll offered at %0d, RDY 0 read at %0d", rst_clear_at, rst_flush_at,
                   rst_rdy0_at));
    if (rst_reads_open != 0 || rst_writes_open != 0)
      fail($sformatf("manager port has %0d reads and %0d writes open after CSTS.RDY cleared", rst_reads_open,
                     rst_writes_open));

    // Quiet until the next enable
    repeat (3000) @(posedge clk_i);
    if (ftl_flush_all_acks != flush_before + 1 || rst_flush_alls != 1)
      fail($sformatf("%0d CtlFlushAll taken for one controller reset", rst_flush_alls));
    if (watch_data_open != 0) fail($sformatf("%0d DATA requests without be_done after the reset", watch_data_open));
    host_clear();
    rst_clear_at = 0;
    rst_rdy0_at = 0;
    u_mem.rd_lat_min = 4;
    u_mem.rd_lat_max = 40;
    io_max_out = 64;

    // Another page size, lists chained across a list page
    ctrl_enable(Enterprise ? 1 : 2, 6, 4, 8);
    identify();
    pair(1, 64);
    pair(2, 64, 1);
    prp_case("list across list pages after the reset", 1, 300, 0, page_bytes() - 8 * 2);
    prp_case("list across list pages after the reset", 0, 400, 12, page_bytes() - 8);
    traffic(80, '{1, 2});
    wait_idle();
    if (rst_flush_alls != 1) fail($sformatf("%0d CtlFlushAll taken in the test, expected 1", rst_flush_alls));
  endtask

  // ---------------------------------------------------------------------------
  // 65,536-ENTRY QUEUES WRAPPED TWICE
  // ---------------------------------------------------------------------------
  task automatic t_qwrap_max();
    localparam int unsigned Size = 65536;
    longint unsigned total, start;
    tb_cmd c;
    tb_sq q;
    power_on();
    fork
      port_monitor();
    join_none
    ctrl_enable(0, 6, 4, 8);
    pair(1, Size);
    q = sqs[1];
    prefill_flush(q);
    ftl_fast = 1;
    cq_poll_gap = 1;
    cq_db_batch = 512;
    u_mem.stall_pct = 0;
    u_mem.rd_lat_min = 4;
    u_mem.rd_lat_max = 12;

    // Two wraps of both queues and a few entries into the third pass
    total = 2 * Size + 100;
    step($sformatf("%0d flush commands", total));
    start = cycle;
    for (longint unsigned i = 0; i < total; i++) begin
      while (outstanding.size() >= 8192) @(posedge clk_i);
      submit_flush_fast(q, c);
      if (i % 256 == 255) ring_sq(q);
    end
    ring_sq(q);
    wait_idle(2_000_000);
    note($sformatf("%0d commands in %0d cycles", total, cycle - start));
    if (q.fetched_total != total) fail($sformatf("SQ 1 fetched %0d entries of %0d", q.fetched_total, total));
    if (cqs[1].consumed != total) fail($sformatf("CQ 1 consumed %0d entries of %0d", cqs[1].consumed, total));
    if (mon_first_writes[1] != 3 || mon_last_writes[1] != 2)
      fail($sformatf("CQ 1 slot 0 written %0d times and slot %0d %0d times, expected 3 and 2", mon_first_writes[1],
                     Size - 1, mon_last_writes[1]));
    if (q.fetched_total > 2 * Size) cover_hit("sq_wrapped_twice");
    if (mon_first_writes[1] == 3) cover_hit("cq_wrapped_twice");
  endtask

  // ---------------------------------------------------------------------------
  // QUEUES IN THE CONTROLLER MEMORY BUFFER
  // ---------------------------------------------------------------------------
  // BAR0 offset of a CMB host address
  function automatic logic [17:0] cmb_bar(longint unsigned a);
    return 18'(CmbBase + (a - refm.cba));
  endfunction

  task automatic cmb_zero(longint unsigned off, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i += 8) wr64(18'(CmbBase + off + i), 64'h0);
  endtask

  // The block reads CMB entries itself, so the host marks them fetched when it writes them
  task automatic cmb_submit(tb_sq q, tb_cmd c, bit ring = 1);
    longint unsigned a;
    while (q.space() == 0) @(posedge clk_i);
    c.sqid = q.qid;
    c.cqid = q.cqid;
    c.slot = q.tail;
    c.slot_pos = q.tail_pos;
    c.cid = q.next_cid;
    do begin
      q.next_cid = (q.next_cid + 1) % 65536;
    end while (outstanding.exists((q.qid << 16) | q.next_cid));
    c.sqe[31:16] = c.cid;
    c.submit_cycle = cycle;
    a = q.slot_addr(q.tail);
    for (int i = 0; i < 8; i++) wr64(cmb_bar(a + 8 * i), c.sqe[64*i+:64]);
    c.fetched = 1;
    q.slot_cmd[q.tail] = c;
    outstanding[c.key()] = c;
    q.tail = (q.tail + 1) % q.size;
    q.tail_pos++;
    submitted_count++;
    if (ring) ring_sq(q);
  endtask

  task automatic cmb_submit_io(tb_sq q, bit to_host, int unsigned nlb, bit ring, output tb_cmd c);
    tb_shape_t s;
    int key;
    while (q.space() == 0) @(posedge clk_i);
    s = shape_random();
    key = (q.qid << 16) | q.next_cid;
    c = io_cmd(to_host, nlb, s, key);
    cmb_submit(q, c, ring);
    if (c.key() != key) fail("tb: CID changed between data placement and submit");
  endtask

  // Host side of a CQ in the CMB: phase dword first, then the rest, all through BAR0
  task automatic cmb_consume(tb_cq q);
    logic [63:0] hi, lo;
    logic [31:0] dw[4];
    int unsigned taken;
    taken = 0;
    while (cqs.exists(q.qid) && cqs[q.qid] == q) begin
      if (!host_run) begin
        @(posedge clk_i);
        continue;
      end
      rd64(cmb_bar(q.slot_addr(q.head) + 8), hi);
      if (hi[48] !== q.phase) begin
        if (taken != 0) ring_cq(q);
        taken = 0;
        repeat (urange(1, 8)) @(posedge clk_i);
        continue;
      end
      rd64(cmb_bar(q.slot_addr(q.head)), lo);
      dw[0] = lo[31:0];
      dw[1] = lo[63:32];
      dw[2] = hi[31:0];
      dw[3] = hi[63:32];
      cover_hit("cmb_cq_entry");
      check_entry(q, q.head, dw);
      q.head = (q.head + 1) % q.size;
      if (q.head == 0) q.phase = !q.phase;
      q.consumed++;
      taken++;
      if (taken >= 4) begin
        ring_cq(q);
        taken = 0;
      end
    end
  endtask

  task automatic cmb_create_cq(input int qid, input int unsigned size, input longint unsigned off, input bit pc,
                               output tb_cmd c, input bit ien = 0, input int vector = 0);
    tb_cq q;
    q = new();
    q.qid = qid;
    q.size = size;
    q.es = 1 << ((cc_iocqes == 5) ? 5 : 4);
    q.pc = 1;
    q.base = refm.cba + off;
    q.vector = vector;
    q.ien = ien;
    q.cmb = 1;
    q.phase = 1;
    c = admin_cmd(AdmCreateIoCq, {16'(size - 1), 16'(qid)}, {16'(vector), 14'h0, ien, pc}, 0, refm.cba + off);
    if (ien && vector < host_num_vec && !vec_addr.exists(vector)) msix_program(vector);
    run_admin(c);
    if (c.ok_status[0] == StOk) begin
      q.live = 1;
      cqs[qid] = q;
      cq_hold[qid] = 1;
      fork
        cmb_consume(q);
      join_none
    end
  endtask

  task automatic cmb_create_sq(input int qid, input int unsigned size, input longint unsigned off, input bit pc,
                               input int cqid, output tb_cmd c);
    tb_sq q;
    q = new_sq(qid, size, 1 << ((cc_iosqes == 7) ? 7 : 6), cqid);
    q.base = refm.cba + off;
    c = admin_cmd(AdmCreateIoSq, {16'(size - 1), 16'(qid)}, {16'(cqid), 13'h0, 2'b00, pc}, 0, refm.cba + off);
    run_admin(c);
    if (c.ok_status[0] == StOk) begin
      q.live = 1;
      sqs[qid] = q;
    end
  endtask

  task automatic t_cmb_queues();
    tb_cmd c;
    tb_status_t CmbBad, OffBad;
    logic [31:0] v;
    int unsigned cmb_cmds;
    int sq_ids[$];
    if (!CmbEn) begin
      fail("cmb_queues needs the enterprise build (CAP.CMBS 1)");
      return;
    end
    CmbBad = st(SctGeneric, ScInvalidCmbUse);
    OffBad = st(SctGeneric, ScPrpOffsetInvalid);
    power_on();
    ctrl_enable(0, 6, 4, 8);

    // CMB above the allocator's range
    refm.cba = 64'h0000_8000_0000_0000;
    refm.cmb_on = 1;
    wr64(RegCmbmsc, refm.cba | 64'h3);
    rd32(RegCmbsts, v);
    if (v != 0) fail($sformatf("CMBSTS %h with the CMB below 2^64", v));
    cmb_zero(16'h1000, 4096);
    cmb_zero(16'h7000, 4096);
    create_cq(2, 64, 1, 2, 1, c);
    expect_status(c, StOk, "Create CQ 2 in host memory");

    // Placement
    step("CMB placement checks");
    cmb_create_cq(1, 257, 16'h7000, 1, c);
    expect_status(c, CmbBad, "Create CQ one entry past the CMB end");
    cmb_create_cq(1, 8, 16'h1000, 0, c);
    expect_status(c, CmbBad, "Create CQ in the CMB with PC 0");
    cmb_create_cq(1, 8, 16'h1040, 1, c);
    expect_status(c, OffBad, "Create CQ in the CMB with a PRP1 offset");
    cmb_create_cq(1, 256, 16'h7FF0, 1, c);
    expect_status(c, CmbBad, "Create CQ in the CMB with an offset and past the end");
    cmb_create_sq(1, 65, 16'h7000, 1, 2, c);
    expect_status(c, CmbBad, "Create SQ one entry past the CMB end");
    cmb_create_sq(1, 8, 16'h0, 0, 2, c);
    expect_status(c, CmbBad, "Create SQ in the CMB with PC 0");
    cmb_create_sq(1, 8, 16'h40, 1, 2, c);
    expect_status(c, OffBad, "Create SQ in the CMB with a PRP1 offset");
    cmb_create_sq(1, 8, 16'h0, 1, 3, c);
    expect_status(c, st(SctCmdSpecific, ScCqInvalid), "Create SQ in the CMB on a CQ never created");
    begin
      // PRP-list SQ in host memory with its first queue page in the CMB
      tb_cmd h;
      longint unsigned prp1;
      h = new();
      prp1 = place_queue(128 * 64, 0, RgnSq, 1, h);
      mem.wr64(prp1, refm.cba + 64'h3000);
      c = admin_cmd(AdmCreateIoSq, {16'd127, 16'd1}, {16'd2, 13'h0, 2'b00, 1'b0}, 0, prp1);
      c.qlist = h.alloc_base;
      run_admin(c);
      expect_status(c, CmbBad, "Create SQ from a list with a page in the CMB");
      foreach (h.seg_addr[i]) mem.free(h.seg_addr[i], page_bytes());
      foreach (h.alloc_base[i]) mem.free(h.alloc_base[i], page_bytes());
    end

    // Layout: SQ 1 at 0h, CQ 1 at 1000h, SQ 3 at 2000h, SQ 5 at 6000h and CQ 4 at 7000h up to the end
    step("CMB queues");
    cmb_create_cq(1, 256, 16'h1000, 1, c);
    expect_status(c, StOk, "Create CQ 1 in the CMB");
    cmb_create_cq(4, 256, 16'h7000, 1, c);
    expect_status(c, StOk, "Create CQ 4 ending at the CMB end");
    cmb_create_sq(1, 64, 16'h0, 1, 2, c);
    expect_status(c, StOk, "Create SQ 1 in the CMB on host CQ 2");
    create_sq(2, 64, 1, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 2 in host memory on CMB CQ 1");
    cmb_create_sq(3, 64, 16'h2000, 1, 1, c);
    expect_status(c, StOk, "Create SQ 3 in the CMB on CMB CQ 1");
    cmb_create_sq(5, 64, 16'h6000, 1, 4, c);
    expect_status(c, StOk, "Create SQ 5 ending where CQ 4 starts");
    create_cq(3, 128, 1, 3, 1, c);
    expect_status(c, StOk, "Create CQ 3 in host memory");
    create_sq(4, 128, 3, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 4 in host memory");

    // Traffic on all five SQs, the CMB ones written through BAR0
    sq_ids = '{1, 2, 3, 4, 5};
    cmb_cmds = 0;
    io_max_out = 96;
    nlb_max = 15;
    for (int i = 0; i < 400; i++) begin
      tb_sq q;
      int unsigned nlb;
      while (outstanding.size() >= io_max_out) @(posedge clk_i);
      q = sqs[sq_ids[$urandom%sq_ids.size()]];
      nlb = urange(0, nlb_max);
      if (q.qid == 1 || q.qid == 3 || q.qid == 5) begin
        if (chance(20)) begin
          c = flush_cmd();
          cmb_submit(q, c, chance(50));
        end else cmb_submit_io(q, chance(50), nlb, chance(50), c);
        cmb_cmds++;
        cover_hit("cmb_sq_entry");
      end else begin
        tb_shape_t s;
        s = shape_random();
        submit_io(q, chance(50), nlb, s, chance(50), c);
      end
      if (chance(10)) foreach (sq_ids[j]) ring_sq(sqs[sq_ids[j]]);
    end
    foreach (sq_ids[j]) ring_sq(sqs[sq_ids[j]]);
    wait_idle();
    note($sformatf("%0d commands through CMB SQs, CQ 1 took %0d entries, CQ 4 %0d", cmb_cmds, cqs[1].consumed,
                   cqs[4].consumed));
    if (cqs[1].consumed == 0 || cqs[4].consumed == 0) fail("a CMB CQ received no entry");

    // Everything goes again
    for (int q = 1; q <= 5; q++) begin
      delete_sq(q, c);
      expect_status(c, StOk, $sformatf("Delete SQ %0d", q));
    end
    for (int q = 1; q <= 4; q++) begin
      delete_cq(q, c);
      expect_status(c, StOk, $sformatf("Delete CQ %0d", q));
    end
  endtask

  // ---------------------------------------------------------------------------
  // ABORT IN EVERY STATE AND THE ABORT LIMIT
  // ---------------------------------------------------------------------------
  // DW0 is checked with the entry against the prediction
  task automatic expect_abort_status(tb_cmd ab, bit limit, string what);
    tb_status_t want;
    want = limit ? st(SctCmdSpecific, ScAbortLimit) : StOk;
    if (!ab.done) fail($sformatf("%s did not complete", what));
    else if (ab.status != want) fail($sformatf("%s ended %s, expected %s", what, st_str(ab.status), st_str(want)));
  endtask

  task automatic t_abort_states();
    tb_cmd t1, t2, t3, t5, ab, del, lim[6], sq2[$];
    tb_shape_t s;
    int unsigned aborts0, k;
    int i1;
    power_on();
    fork
      ftl_watch();
    join_none
    ctrl_enable(0, 6, 4, 16);
    cq_db_batch = 64;
    pair(1, 64);
    create_sq(2, 64, 1, 1, 0, 0, t1);
    expect_status(t1, StOk, "Create SQ 2");
    s = shape_random();
    s.err = 0;
    s.media_err = 0;

    // At the FTL: CtlAbort before the Abort's entry, the FTL's status for the target
    step("Abort of a command at the FTL");
    ftl_hold = 1;
    submit_io(sqs[1], 1, 3, s, 1, t1);
    while (!t1.at_ftl) @(posedge clk_i);
    ab = admin_cmd(AdmAbort, {16'(t1.cid), 16'd1});
    run_admin(ab);
    expect_status(ab, StOk, "Abort of a command at the FTL");
    i1 = abort_sent_for(t1);
    if (i1 < 0) fail("no CtlAbort for the command at the FTL");
    else if (watch_abort_cycle[i1] >= ab.post_cycle)
      fail($sformatf("CtlAbort at %0d, Abort entry at %0d", watch_abort_cycle[i1], ab.post_cycle));
    t1.ok_status = '{st(SctGeneric, ScAbortRequested)};  // the FTL model's answer to CtlAbort
    ftl_hold = 0;
    wait_cmd(t1);

    // Fetched, not taken by the FTL: Command Abort Requested without the FTL, or the FTL's status with no CtlAbort
    step("Abort of a command fetched and not dispatched");
    // The target sits behind other commands, so it is not the one offered on be_cmd
    ftl_block = 1;
    for (int i = 0; i < 3; i++) c_flush(sqs[1], t2);
    c_flush(sqs[1], t2);
    while (!t2.fetched) @(posedge clk_i);
    repeat (300) @(posedge clk_i);
    t2.ok_status.push_back(st(SctGeneric, ScAbortRequested));
    ab = admin_cmd(AdmAbort, {16'(t2.cid), 16'd1});
    run_admin(ab);
    expect_status(ab, StOk, "Abort of a command not yet dispatched");
    repeat (200) @(posedge clk_i);
    ftl_block = 0;
    wait_cmd(t2);
    if (t2.at_ftl) begin
      if (t2.status != StOk) fail($sformatf("target taken by the FTL ended %s", st_str(t2.status)));
      if (abort_sent_for(t2) >= 0) fail("CtlAbort for a target the FTL took after the Abort");
      cover_hit("abort_before_dispatch_reached_ftl");
    end else begin
      if (t2.status != st(SctGeneric, ScAbortRequested))
        fail($sformatf("target never taken by the FTL ended %s", st_str(t2.status)));
      cover_hit("abort_before_dispatch");
    end

    // Completed, unknown CID, SQID 0, SQ that does not exist: nothing happens
    step("Abort with no target");
    c_flush(sqs[1], t3);
    wait_cmd(t3);
    aborts0 = watch_abort_tag.size();
    ab = admin_cmd(AdmAbort, {16'(t3.cid), 16'd1});
    run_admin(ab);
    expect_status(ab, StOk, "Abort of a completed command");
    ab = admin_cmd(AdmAbort, {16'(sqs[1].next_cid ^ 16'h8000), 16'd1});
    run_admin(ab);
    expect_status(ab, StOk, "Abort of an unknown CID");
    ab = admin_cmd(AdmAbort, {16'(ab.cid), 16'd0});
    run_admin(ab);
    expect_status(ab, StOk, "Abort with SQID 0");
    ab = admin_cmd(AdmAbort, {16'd5, 16'd9});
    run_admin(ab);
    expect_status(ab, StOk, "Abort on an SQ that does not exist");
    if (watch_abort_tag.size() != aborts0) fail("CtlAbort sent for an Abort with no target");

    // Limit: a Delete SQ waits behind a closed be_cmd, six Aborts queue behind it
    step("Abort Command Limit Exceeded");
    ftl_block = 1;
    for (int i = 0; i < 4; i++) begin
      tb_cmd o;
      c_flush(sqs[2], o);
      sq2.push_back(o);
    end
    repeat (1500) @(posedge clk_i);
    if (!be_cmd_valid) fail("no command offered on be_cmd before the Delete");
    t5 = flush_cmd();
    submit(sqs[1], t5, 0);
    aborts0 = watch_abort_tag.size();
    foreach (outstanding[key])
      if (outstanding[key].sqid == 2 && outstanding[key].kind == KindIo)
        outstanding[key].ok_status.push_back(st(SctGeneric, ScAbortSqDeleted));
    sqs[2].deleting = 1;
    del = admin_cmd(AdmDeleteIoSq, 2);
    admin_queue(del);
    lim[0] = admin_cmd(AdmAbort, {16'(t5.cid ^ 16'h4000), 16'd1});  // unknown CID
    lim[1] = admin_cmd(AdmAbort, {16'h1234, 16'd0});  // SQID 0
    lim[2] = admin_cmd(AdmAbort, {16'(t3.cid), 16'd1});  // completed
    lim[3] = admin_cmd(AdmAbort, {16'(t5.cid), 16'd1});  // written, doorbell not rung
    lim[4] = admin_cmd(AdmAbort, {16'(sq2[0].cid), 16'd2});
    lim[5] = admin_cmd(AdmAbort, {16'(sq2[1].cid), 16'd2});
    for (int i = 0; i < 6; i++) begin
      admin_queue(lim[i]);
      if (i >= MaxAbortCmds) begin
        lim[i].ok_status = '{st(SctCmdSpecific, ScAbortLimit)};
        lim[i].dw0 = 0;
      end
    end
    ring_sq(sqs[0]);
    begin
      longint unsigned t0;
      t0 = cycle;
      while (!(lim[4].done && lim[5].done) && cycle - t0 < 4000) @(posedge clk_i);
    end
    for (int i = MaxAbortCmds; i < 6; i++)
      expect_abort_status(lim[i], 1, $sformatf("Abort %0d behind the Delete", i + 1));
    if (del.done) fail("Delete SQ 2 completed with be_cmd closed");
    for (int i = 0; i < MaxAbortCmds; i++)
      if (lim[i].done) fail($sformatf("Abort %0d completed while the Delete SQ in front of it waits", i + 1));
    if (lim[4].done && lim[5].done) cover_hit("abort_limit");
    ftl_block = 0;
    wait_cmd(del);
    expect_status(del, StOk, "Delete SQ 2 behind a closed be_cmd");
    for (int i = 0; i < MaxAbortCmds; i++) begin
      wait_cmd(lim[i]);
      expect_abort_status(lim[i], 0, $sformatf("Abort %0d", i + 1));
    end
    if (watch_abort_tag.size() != aborts0)
      fail($sformatf("%0d CtlAbort sent for Aborts with no target or over the limit",
                     watch_abort_tag.size() - aborts0));
    k = 0;
    foreach (sq2[i]) if (sq2[i].done && sq2[i].status == st(SctGeneric, ScAbortRequested)) k++;
    if (k != 0) fail($sformatf("%0d commands of SQ 2 ended Command Abort Requested after Aborts over the limit", k));
    ring_sq(sqs[1]);
    wait_cmd(t5);
    if (t5.status != StOk) fail($sformatf("command fetched after its Abort ended %s", st_str(t5.status)));
    wait_idle();
  endtask

  task automatic c_flush(tb_sq q, output tb_cmd c);
    c = flush_cmd();
    submit(q, c);
  endtask

  // ---------------------------------------------------------------------------
  // COMMAND ABORTED DUE TO SQ DELETION
  // ---------------------------------------------------------------------------
  // Fetch ARs of the SQ under deletion and the end of their R data, by command key
  longint unsigned win_ret[int];
  longint unsigned win_ar[int];
  int unsigned win_beat[int];  // beats of each fetch ID so far
  int unsigned win_sq;
  tb_cmd win_ids[int][$];  // commands of each fetch ID in flight

  task automatic window_watch();
    forever begin
      @(posedge clk_i);
      if (m_arvalid && m_arready && m_arid >= IdFetchBase && m_arid < IdPrpBase && mem.perm.exists(m_araddr >> 5)) begin
        tb_perm_t p;
        p = mem.perm[m_araddr>>5];
        win_ids[m_arid] = {};
        win_beat.delete(m_arid);
        if (p.kind == RgnSq && p.owner == win_sq && sqs.exists(win_sq)) begin
          tb_sq q;
          int unsigned first, n;
          q = sqs[win_sq];
          first = (p.qoff + m_araddr % 32) / q.es;
          n = (32 * (m_arlen + 1)) / q.es;
          for (int unsigned i = 0; i < n; i++)
            if (q.slot_cmd.exists((first + i) % q.size)) begin
              win_ids[m_arid].push_back(q.slot_cmd[(first+i)%q.size]);
              win_ar[q.slot_cmd[(first+i)%q.size].key()] = cycle;
            end
        end
      end
      // An entry is in once its own last beat is, and may leave before the burst ends
      if (m_rvalid && m_rready && win_ids.exists(m_rid)) begin
        tb_cmd batch[$];
        int unsigned beat, per;
        batch = win_ids[m_rid];
        beat = win_beat.exists(m_rid) ? win_beat[m_rid] : 0;
        per = sqs.exists(win_sq) ? sqs[win_sq].es / 32 : 2;
        if ((beat + 1) % per == 0 && (beat + 1) / per <= batch.size()) win_ret[batch[(beat+1)/per-1].key()] = cycle;
        win_beat[m_rid] = beat + 1;
        if (m_rlast) begin
          win_ids.delete(m_rid);
          win_beat.delete(m_rid);
        end
      end
    end
  endtask

  task automatic t_delete_sq_window();
    int unsigned gaps[7] = '{0, 150, 400, 800, 1500, 2500, 4000};
    tb_cmd io[$], del, c;
    tb_status_t orig[$];
    int unsigned late, late_taken, aborted, taken, total_late, total_aborted;
    int late_cid;
    power_on();
    fork
      ftl_watch();
      window_watch();
    join_none
    ctrl_enable(0, 6, 4, 8);
    cq_db_batch = 64;
    create_cq(1, 256, 1, -1, 1, c);
    expect_status(c, StOk, "Create CQ 1");
    create_sq(2, 64, 1, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 2");
    win_sq = 1;
    total_late = 0;
    total_aborted = 0;
    foreach (gaps[r]) begin
      longint unsigned flush_at, rung_at;
      u_mem.rd_lat_min = 4;
      u_mem.rd_lat_max = 40;
      create_sq(1, 64, 1, 1, 0, 0, c);
      expect_status(c, StOk, "Create SQ 1");
      u_ftl.last_slot.delete(1);
      watch_flush_sq_offer.delete(1);
      io.delete();
      orig.delete();
      win_ret.delete();
      win_ar.delete();
      for (int i = 0; i < 16; i++) begin
        tb_shape_t s;
        s = shape_random();
        s.media_err = 0;
        if (chance(50)) begin
          c = flush_cmd();
          submit(sqs[1], c, 0);
        end else submit_io(sqs[1], chance(50), urange(0, 3), s, 0, c);
        io.push_back(c);
        orig.push_back(c.ok_status[0]);
      end
      for (int i = 0; i < 8; i++) begin
        c = flush_cmd();
        submit(sqs[2], c, 0);
      end

      // Slow, reordered reads: the Delete's own fetch returns while SQ 1's fetches are out
      u_mem.rd_lat_min = 1500;
      u_mem.rd_lat_max = 3000;
      step($sformatf("Delete SQ 1, its doorbell %0d cycles later", gaps[r]));
      delete_sq(1, del, 0);
      repeat (gaps[r]) @(posedge clk_i);
      ring_sq(sqs[2]);
      rung_at = cycle;
      if (sqs.exists(1)) ring_sq(sqs[1]);
      else begin
        // Delete already done: the doorbell finds no queue
        logic [1:0] resp;
        bar_write(sq_db(1), {2{32'd16}}, 8'h0F, 2, resp);
        cover_hit("doorbell_after_delete");
      end
      wait_cmd(del, 100000);
      expect_status(del, StOk, "Delete SQ 1");
      wait_idle();
      flush_at = watch_flush_sq_offer.exists(1) ? watch_flush_sq_offer[1] : 0;
      if (flush_at == 0) fail("Delete SQ 1 completed without CtlFlushSq");

      // Data back after CtlFlushSq means the command had not left the reorder buffer at the mark
      late = 0;
      late_taken = 0;
      aborted = 0;
      taken = 0;
      foreach (io[i]) begin
        c = io[i];
        if (!c.fetched) continue;
        if (!c.posted) begin
          fail($sformatf("SQ 1 CID %0d fetched and without an entry", c.cid));
          continue;
        end
        if (flush_at != 0 && rung_at > flush_at)
          fail($sformatf("SQ 1 CID %0d fetched at %0d from a doorbell rung at %0d, after CtlFlushSq at %0d", c.cid,
                         win_ar[c.key()], rung_at, flush_at));
        if (c.post_cycle >= del.post_cycle)
          fail($sformatf("SQ 1 CID %0d entry at %0d, after the Delete's at %0d", c.cid, c.post_cycle, del.post_cycle));
        if (c.at_ftl) begin
          taken++;
          if (c.status != orig[i])
            fail($sformatf("SQ 1 CID %0d taken by the FTL ended %s, the FTL sent %s", c.cid, st_str(c.status),
                           st_str(orig[i])));
        end else if (c.status != st(SctGeneric, ScAbortSqDeleted))
          fail($sformatf("SQ 1 CID %0d never taken by the FTL ended %s", c.cid, st_str(c.status)));
        else aborted++;
        if (flush_at != 0 && win_ret.exists(c.key()) && win_ret[c.key()] > flush_at) begin
          late++;
          if (c.at_ftl) begin
            if (late_taken == 0) late_cid = c.cid;
            late_taken++;
          end
        end
      end
      if (late_taken != 0)
        fail($sformatf({"%0d SQ 1 commands reached the FTL with their fetch data back after CtlFlushSq at %0d ",
                        "(first CID %0d: AR at %0d, data at %0d, be_cmd at %0d, Delete entry at %0d)"}, late_taken,
                       flush_at, late_cid, win_ar[(1<<16)|late_cid], win_ret[(1<<16)|late_cid],
                       watch_take[(1<<16)|late_cid], del.post_cycle));
      note($sformatf("gap %0d: %0d fetched, %0d taken by the FTL, %0d aborted, %0d with data back after CtlFlushSq",
                     gaps[r], taken + aborted, taken, aborted, late));
      total_late += late;
      total_aborted += aborted;
    end
    note($sformatf("%0d commands aborted due to SQ deletion, %0d of them fetched across the mark", total_aborted,
                   total_late));
    if (total_aborted != 0) cover_hit("sq_deletion_window");
    u_mem.rd_lat_min = 4;
    u_mem.rd_lat_max = 40;
  endtask

  // ---------------------------------------------------------------------------
  // SQ ASLEEP ON A FULL CQ
  // ---------------------------------------------------------------------------
  // Flush commands split over SQ 2 and SQ 3, rung at once: completions per 1,000 cycles
  task automatic sleep_rate(int unsigned n, output real rate);
    tb_cmd c, last[$];
    longint unsigned start;
    for (int unsigned i = 0; i < n; i++) begin
      c = flush_cmd();
      submit(sqs[2 + i % 2], c, 0);
      last.push_back(c);
    end
    start = cycle;
    ring_sq(sqs[2]);
    ring_sq(sqs[3]);
    foreach (last[i]) wait_cmd(last[i]);
    rate = 1000.0 * real'(n) / real'(cycle - start);
  endtask

  task automatic t_sq_sleep();
    int unsigned sq1_size, sq1_count, n;
    real free_rate, stalled_rate;
    tb_cmd c, ab1, ab2, del, target, sq1[$];
    power_on();
    fork
      port_monitor();
    join_none
    ctrl_enable(0, 6, 4, 8);
    sq1_size = Enterprise ? 4096 : 1024;
    sq1_count = Enterprise ? 3000 : 800;
    create_cq(1, 2, 1, -1, 1, c);
    expect_status(c, StOk, "Create CQ 1 of 2 entries");
    create_sq(1, sq1_size, 1, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 1");
    pair(2, 1024);
    pair(3, 1024);
    create_sq(4, 64, 2, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 4");
    ftl_fast = 1;
    cq_poll_gap = 1;
    cq_db_batch = 16;
    io_max_out = 8000;

    step("rate with SQ 1 idle");
    sleep_rate(1600, free_rate);

    // SQ 1 fills its CQ and sleeps, doorbells keep coming
    step("SQ 1 stalled");
    cq_hold[1] = 1;
    for (int unsigned i = 0; i < sq1_count; i++) begin
      c = flush_cmd();
      submit(sqs[1], c, i % 10 == 9);
      sq1.push_back(c);
    end
    ring_sq(sqs[1]);
    repeat (3000) @(posedge clk_i);
    n = fetched_of(1);
    if (n != 1) fail($sformatf("%0d commands of SQ 1 fetched with a CQ of 2 entries and the host reading nothing", n));
    if (cqs[1].written.size() != 1) fail($sformatf("CQ 1 holds %0d entries, expected 1", cqs[1].written.size()));

    step("rate with SQ 1 stalled");
    sleep_rate(1600, stalled_rate);
    $display("FIGURE sq_sleep completions per 1000 cycles on other CQs: %0.1f with SQ 1 idle, %0.1f with SQ 1 stalled",
             free_rate, stalled_rate);
    if (stalled_rate < 0.9 * free_rate)
      fail($sformatf("other SQs slowed to %0.1f from %0.1f completions per 1000 cycles by the stalled SQ", stalled_rate,
                     free_rate));

    // Admin commands while SQ 1 sleeps: Abort of an unfetched SQ 1 command, Abort on SQ 2, Delete SQ 4
    step("admin commands while SQ 1 is stalled");
    ftl_fast = 0;
    cq_db_batch = 64;
    for (int i = 0; i < 20; i++) begin
      tb_shape_t s;
      s = shape_random();
      submit_io(sqs[4], chance(50), urange(0, 7), s, 1, c);
      submit_io(sqs[2], chance(50), urange(0, 7), s, 1, c);
    end
    target = c;
    target.abort_target = 1;
    ab1 = admin_cmd(AdmAbort, {16'(sq1[sq1_count/2].cid), 16'd1});
    run_admin(ab1);
    expect_status(ab1, StOk, "Abort of an SQ 1 command not yet fetched");
    ab2 = admin_cmd(AdmAbort, {16'(target.cid), 16'd2});
    run_admin(ab2);
    expect_status(ab2, StOk, "Abort of an SQ 2 command");
    delete_sq(4, del);
    expect_status(del, StOk, "Delete SQ 4 while SQ 1 is stalled");
    wait_cmd(target);
    n = fetched_of(1);
    if (n != 1) fail($sformatf("%0d commands of SQ 1 fetched after the admin commands", n));

    // The host reads CQ 1 again: every SQ 1 command completes, the aborted one normally
    step("SQ 1 released");
    u_mem.rd_lat_max = 12;
    u_mem.stall_pct = 0;
    cq_hold[1] = 0;
    cq_db_batch = 1;
    wait_idle(2_000_000);
    n = 0;
    foreach (sq1[i]) begin
      if (!sq1[i].done) n++;
      else if (sq1[i].status != StOk)
        fail($sformatf("SQ 1 CID %0d ended %s", sq1[i].cid, st_str(sq1[i].status)));
    end
    if (n != 0) fail($sformatf("%0d SQ 1 commands never completed", n));
    note($sformatf("CQ 1 peak of entries fetched and not released: %0d", mon_peak[1]));
    if (cqs[1].consumed != sq1_count)
      fail($sformatf("CQ 1 took %0d entries for %0d commands", cqs[1].consumed, sq1_count));
  endtask

  // ---------------------------------------------------------------------------
  // CQ DELETED AND CREATED AGAIN BEHIND A DELETE SQ
  // ---------------------------------------------------------------------------
  task automatic t_cq_recreate();
    int unsigned old_sizes[4] = '{32, 8, 64, 16};
    int unsigned new_sizes[4] = '{8, 2, 3, 16};
    tb_cmd c, dsq, dcq, ccq;
    tb_cq nq;
    int unsigned drained, fetched, open;
    bit consuming;
    power_on();
    fork
      port_monitor();
    join_none
    ctrl_enable(0, 6, 4, 8);
    foreach (old_sizes[r]) begin
      step($sformatf("round %0d: CQ 1 of %0d entries, then %0d", r, old_sizes[r], new_sizes[r]));
      cq_hold[0] = 0;
      cq_hold[1] = 0;
      consuming = r % 2 == 0;
      ftl_fast = consuming;
      cq_poll_gap = consuming ? 1 : 4;
      cq_db_batch = consuming ? 1 : 64;
      create_cq(1, old_sizes[r], 1, -1, 1, c);
      expect_status(c, StOk, "Create CQ 1");
      create_sq(1, 256, 1, 1, 0, 0, c);
      expect_status(c, StOk, "Create SQ 1");
      u_ftl.last_slot.delete(1);

      // SQ 1 busy, claims and FTL commands in flight
      for (int i = 0; i < 250; i++) begin
        tb_shape_t s;
        s = shape_random();
        s.media_err = 0;
        if (chance(60)) begin
          c = flush_cmd();
          submit(sqs[1], c, i % 8 == 7);
        end else submit_io(sqs[1], chance(50), urange(0, 3), s, i % 8 == 7, c);
      end
      ring_sq(sqs[1]);
      repeat (urange(100, 400)) @(posedge clk_i);

      // Back to back. In odd rounds the host stops reading CQ 1 first, so the block holds
      // reservations. In even rounds it keeps reading and ringing CQ 1, so claims meet the
      // Delete, and its late head doorbells reach a deleted or new CQ 1, where they are dropped.
      if (!consuming) cq_hold[1] = 1;
      cq_hold[0] = 1;
      foreach (outstanding[k])
        if (outstanding[k].sqid == 1 && outstanding[k].kind == KindIo)
          outstanding[k].ok_status.push_back(st(SctGeneric, ScAbortSqDeleted));
      sqs[1].deleting = 1;
      fetched = fetched_of(1);
      dsq = admin_cmd(AdmDeleteIoSq, 1);
      admin_queue(dsq);
      dcq = admin_cmd(AdmDeleteIoCq, 1);
      admin_queue(dcq);
      ccq = cq_create_cmd(1, new_sizes[r], nq);
      admin_queue(ccq);
      ring_sq(sqs[0]);
      begin
        longint unsigned t0;
        t0 = cycle;
        while (cqs[0].written.size() < 3 && cycle - t0 < 60000) @(posedge clk_i);
        if (cqs[0].written.size() < 3) fail("Delete SQ, Delete CQ and Create CQ not all completed");
      end
      cq_hold[1] = 1;
      drained = drain_quiet(cqs[1]);
      cq_hold[0] = 0;
      wait_cmd(dsq);
      wait_cmd(dcq);
      wait_cmd(ccq);
      expect_status(dsq, StOk, "Delete SQ 1");
      expect_status(dcq, StOk, "Delete CQ 1 right behind it");
      expect_status(ccq, StOk, "Create CQ 1 right behind that");
      note($sformatf("%0d SQ 1 commands fetched at the Delete, %0d entries left on the old CQ 1", fetched, drained));
      open = 0;
      foreach (outstanding[k]) if (outstanding[k].sqid == 1) open++;
      if (open != 0) fail($sformatf("%0d SQ 1 commands open after the Delete", open));
      nq.live = 1;
      cqs[1] = nq;

      // The new CQ takes exactly N - 1 entries with the host reading nothing
      create_sq(1, 64, 1, 1, 0, 0, c);
      expect_status(c, StOk, "Create SQ 1 on the new CQ 1");
      u_ftl.last_slot.delete(1);
      cq_hold[1] = 1;
      for (int i = 0; i < 2 * new_sizes[r] + 4; i++) begin
        c = flush_cmd();
        submit(sqs[1], c, 0);
      end
      ring_sq(sqs[1]);
      wait_posts_settle(1, 3000, 40000);
      if (mon_posts[1] != new_sizes[r] - 1 || cqs[1].written.size() != new_sizes[r] - 1)
        fail($sformatf("new CQ 1 of %0d entries took %0d entries (%0d unconsumed), expected %0d", new_sizes[r],
                       mon_posts[1], cqs[1].written.size(), new_sizes[r] - 1));
      else cover_hit("cq_recreated_full");
      cq_hold[1] = 0;
      wait_idle();
      delete_sq(1, c);
      expect_status(c, StOk, "Delete SQ 1");
      delete_cq(1, c);
      expect_status(c, StOk, "Delete CQ 1");
    end
  endtask

  // ---------------------------------------------------------------------------
  // DELETE OF A PRP-LIST CQ WITH ITS LIST READ OUT
  // ---------------------------------------------------------------------------
  longint unsigned list_read_ids[int];  // address by AXI ID, at module scope for the forked watcher
  longint unsigned list_read_addr, list_answer_at;
  int unsigned list_answers;

  // Create I/O CQ from a PRP list and Delete I/O CQ are fetched together while
  // every host read takes a fixed latency. The Delete must complete only after
  // the controller's read of the first list entry has been answered. Five rounds
  // wrap any small create count, and the last CQ must then take its entries.
  task automatic t_list_cq_delete();
    int unsigned lat, n, rounds;
    tb_cmd c, ccq, dcq;
    tb_cq q;
    longint unsigned delete_seen;
    bit watch;
    if (!Enterprise) begin
      fail("list_cq_delete needs the enterprise build (CAP.CQR 0)");
      return;
    end
    power_on();
    ctrl_enable(0, 6, 4, 8);
    cq_poll_gap = 1;
    lat = 3000;
    rounds = 5;
    watch = 1;
    fork
      while (watch) begin
        @(posedge clk_i);
        if (m_arvalid && m_arready && m_araddr == list_read_addr) list_read_ids[int'(m_arid)] = m_araddr;
        if (m_rvalid && m_rready && m_rlast && list_read_ids.exists(int'(m_rid))) begin
          if (list_read_ids[int'(m_rid)] == list_read_addr) begin
            list_answer_at = cycle;
            list_answers++;
          end
          list_read_ids.delete(int'(m_rid));
        end
      end
    join_none

    for (int round = 0; round < int'(rounds); round++) begin
      step($sformatf("round %0d: Create and Delete of PRP-list CQ 1 fetched together", round));
      u_mem.rd_lat_min = lat;
      u_mem.rd_lat_max = lat;
      ccq = cq_create_cmd(1, 64 + 32 * round, q, 0);
      list_read_addr = ccq.sqe[32*6+:64];
      list_answers = 0;
      list_answer_at = 0;
      admin_queue(ccq);
      dcq = admin_cmd(AdmDeleteIoCq, 1);
      admin_queue(dcq);
      ring_sq(sqs[0]);
      wait_cmd(ccq, 40000);
      wait_cmd(dcq, 40000);
      delete_seen = cycle;
      expect_status(ccq, StOk, "Create PRP-list CQ 1");
      expect_status(dcq, StOk, "Delete PRP-list CQ 1");
      // The list is read by the Create's check and again by the CQ pipe
      if (list_answers < 2)
        fail($sformatf("%0d reads of the first list entry answered, expected the check and the CQ's own", list_answers));
      else if (delete_seen <= list_answer_at)
        fail($sformatf("Delete completed at %0d, before the list read answered at %0d", delete_seen, list_answer_at));
      else note($sformatf("Delete seen at %0d, list read answered at %0d", delete_seen, list_answer_at));
    end
    watch = 0;

    u_mem.rd_lat_min = 4;
    u_mem.rd_lat_max = 40;
    step("PRP-list CQ 1 created again takes its entries");
    create_cq(1, 300, 0, -1, 1, c);
    expect_status(c, StOk, "Create PRP-list CQ 1 after the rounds");
    create_sq(1, 128, 1, 1, 0, 0, c);
    expect_status(c, StOk, "Create SQ 1");
    n = 400;
    for (int unsigned i = 0; i < n; i++) begin
      tb_shape_t s;
      tb_cmd o;
      while (sqs[1].space() == 0) @(posedge clk_i);
      s = shape_random();
      s.err = 0;
      s.media_err = 0;
      submit_io(sqs[1], 1, 0, s, i % 16 == 15, o);
    end
    ring_sq(sqs[1]);
    wait_idle(200000);
    if (cqs[1].consumed != n) fail($sformatf("CQ 1 consumed %0d entries for %0d commands", cqs[1].consumed, n));
  endtask

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  task automatic run_test_queue(string name, output bit found);
    found = 1'b1;
    case (name)
      "reset_full": t_reset_full();
      "qwrap_max": t_qwrap_max();
      "cmb_queues": t_cmb_queues();
      "abort_states": t_abort_states();
      "delete_sq_window": t_delete_sq_window();
      "sq_sleep": t_sq_sleep();
      "cq_recreate": t_cq_recreate();
      "list_cq_delete": t_list_cq_delete();
      default: found = 1'b0;
    endcase
  endtask
