  // ---------------------------------------------------------------------------
  // FETCH AND QUEUE LIST WATCH
  // ---------------------------------------------------------------------------
  typedef struct {
    int qid;
    int unsigned first;
    int unsigned count;
  } lim_batch_t;

  lim_batch_t lim_batches[$];  // fetch ARs of I/O SQs while lim_watch is set
  bit lim_watch;
  bit lim_chain[longint unsigned];  // chain entry addresses of the queue lists under test
  longint unsigned lim_qm_addr[$];  // queue list reads of the admin engine
  int unsigned lim_qm_len[$];
  int unsigned lim_walk_chain_reads;
  longint unsigned lim_pg_cycle[$];  // page walk ARs
  longint unsigned lim_pg_addr[$];
  int lim_next_qid;

  function automatic void lim_note_batch(longint unsigned addr, int unsigned len);
    tb_perm_t p;
    tb_sq q;
    lim_batch_t b;
    if (!mem.perm.exists(addr >> 5)) return;
    p = mem.perm[addr>>5];
    if (p.kind != RgnSq || p.owner == 0 || !sqs.exists(p.owner)) return;
    q = sqs[p.owner];
    b.qid = q.qid;
    b.first = (p.qoff + addr % 32) / q.es;
    b.count = (32 * (len + 1)) / q.es;
    if (b.count == 0) b.count = 1;
    lim_batches.push_back(b);
  endfunction

  function automatic int unsigned lim_chain_hits(longint unsigned addr, int unsigned len);
    longint unsigned last;
    int unsigned n;
    last = (addr & ~64'h1f) + 32 * (len + 1);
    n = 0;
    foreach (lim_chain[a]) if (a >= addr && a < last) n++;
    return n;
  endfunction

  function automatic void lim_note_list(logic [7:0] id, longint unsigned addr, int unsigned len);
    if (id < IdCplBase) begin
      lim_qm_addr.push_back(addr);
      lim_qm_len.push_back(len);
    end else begin
      lim_walk_chain_reads += lim_chain_hits(addr, len);
      lim_pg_cycle.push_back(cycle);
      lim_pg_addr.push_back(addr);
    end
  endfunction

  always @(posedge clk_i) begin
    if (model_rst_ni && m_arvalid && m_arready) begin
      if (lim_watch && m_arid >= IdFetchBase && m_arid < IdPrpBase) lim_note_batch(m_araddr, m_arlen);
      if ((m_arid >= IdQmBase && m_arid < IdCplBase) || m_arid >= IdPgBase) lim_note_list(m_arid, m_araddr, m_arlen);
    end
  end

  function automatic void lim_add_chains(longint unsigned list_base[$]);
    foreach (list_base[i]) if (i + 1 < list_base.size()) lim_chain[list_base[i] + page_bytes() - 8] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // HOST HELPERS
  // ---------------------------------------------------------------------------
  // Flush entries with NSID 1 in every slot, for an SQ on pages or contiguous
  function automatic void lim_prefill(tb_sq q);
    longint unsigned bytes, p, n;
    if (q.pc) begin
      prefill_flush(q);
      return;
    end
    p = page_bytes();
    bytes = longint'(q.size) * q.es;
    foreach (q.pages[i]) begin
      n = bytes - longint'(i) * p;
      if (n > p) n = p;
      for (longint unsigned off = 0; off < n; off += 32)
        mem.line[(q.pages[i]+off)>>5] = (off % q.es == 0) ? 256'h1 << 32 : 256'h0;
    end
  endfunction

  // Commands of the background traffic, and the queues it runs on
  bit lim_feed_on;
  bit lim_feed_busy;
  bit lim_feed_sgl;
  int lim_feed_qids[$];
  tb_cmd lim_feed_cmds[$];
  int unsigned lim_feed_count;
  int unsigned lim_feed_max = 24;

  function automatic int unsigned lim_feed_open();
    int unsigned n;
    while (lim_feed_cmds.size() != 0 && lim_feed_cmds[0].done) void'(lim_feed_cmds.pop_front());
    n = 0;
    foreach (lim_feed_cmds[i]) if (!lim_feed_cmds[i].done) n++;
    return n;
  endfunction

  // Reads and writes of random shape on the feed queues until lim_feed_on drops. A queue
  // without room is skipped, so the feeder never blocks in a fatal state.
  task automatic lim_feeder();
    lim_feed_busy = 1;
    while (lim_feed_on) begin
      tb_sq q;
      tb_cmd c;
      tb_shape_t s;
      int qid, owner;
      bit to_host;
      qid = lim_feed_qids[$urandom%lim_feed_qids.size()];
      if (!sqs.exists(qid) || lim_feed_open() >= lim_feed_max || sqs[qid].space() == 0) begin
        repeat (8) @(posedge clk_i);
        continue;
      end
      q = sqs[qid];
      to_host = chance(50);
      if (lim_feed_sgl && SglEn && chance(15)) begin
        owner = (q.qid << 16) | q.next_cid;
        c = lim_sgl_two(to_host, owner, urange(1, 31));
        c.ok_status.push_back(StOk);
        submit(q, c);
      end else begin
        s = shape_random();
        submit_io(q, to_host, chance(50) ? urange(0, 7) : urange(8, nlb_max), s, 1, c);
      end
      lim_feed_cmds.push_back(c);
      lim_feed_count++;
      repeat (urange(1, 30)) @(posedge clk_i);
    end
    lim_feed_busy = 0;
  endtask

  task automatic lim_feed_start(int qids[$]);
    lim_feed_qids = qids;
    lim_feed_on = 1;
    fork
      lim_feeder();
    join_none
    @(posedge clk_i);
  endtask

  task automatic lim_feed_stop();
    lim_feed_on = 0;
    while (lim_feed_busy) @(posedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // SGL BUILDERS
  // ---------------------------------------------------------------------------
  // SGL1 points to a Segment of two Data Blocks and a Last Segment, which holds two more
  function automatic tb_cmd lim_sgl_two(bit to_host, int owner, int unsigned nlb, bit seg_kind_last = 1);
    tb_cmd c;
    logic [127:0] first[$], second[$];
    int unsigned cut[3], total;
    longint unsigned a;
    c = sgl_cmd(to_host, nlb);
    total = c.total;
    cut[0] = 4 * urange(1, total / 16);
    cut[1] = cut[0] + 4 * urange(1, total / 16);
    cut[2] = cut[1] + 4 * urange(1, total / 16);
    second = '{sgl_block(c, owner, cut[1], cut[2] - cut[1], 4 * urange(0, 1023)),
               sgl_block(c, owner, cut[2], total - cut[2], 4 * urange(0, 1023))};
    a = sgl_segment(c, owner, second);
    first = '{sgl_block(c, owner, 0, cut[0], 4 * urange(0, 1023)),
              sgl_block(c, owner, cut[0], cut[1] - cut[0], 4 * urange(0, 1023)),
              sgl_desc(seg_kind_last ? SglLastSegment : SglSegment, a, 16 * second.size())};
    a = sgl_segment(c, owner, first);
    c.sqe[32*6+:128] = sgl_desc(SglSegment, a, 16 * first.size());
    return c;
  endfunction

  // A run of links Segment descriptors that add no data bytes, the last pointing to a segment
  // that holds tail. The descriptor returned is the first of the run. With filler set, each
  // empty segment also holds a zero-length Data Block (or Bit Bucket on a read).
  function automatic logic [127:0] lim_empty_run(tb_cmd c, int owner, int unsigned links, logic [127:0] tail[$],
                                                 bit filler, bit last_kind);
    logic [127:0] ptr, descs[$];
    longint unsigned a;
    a = sgl_segment(c, owner, tail);
    ptr = sgl_desc(last_kind ? SglLastSegment : SglSegment, a, 16 * tail.size());
    for (int unsigned i = 1; i < links; i++) begin
      descs.delete();
      if (filler) descs.push_back((c.to_host && chance(50)) ? sgl_desc(SglBitBucket, 0, 0) : sgl_desc(SglDataBlock, 0, 0));
      descs.push_back(ptr);
      a = sgl_segment(c, owner, descs);
      ptr = sgl_desc(SglSegment, a, 16 * descs.size());
    end
    return ptr;
  endfunction

  // ---------------------------------------------------------------------------
  // 65,536-ENTRY QUEUES ON PRP LISTS
  // ---------------------------------------------------------------------------
  // One enable: a PRP-list SQ and CQ of sq_size and cq_size, count flush commands through
  // them, and reads and writes on two other pairs meanwhile.
  task automatic lim_list_run(int unsigned mps, int unsigned sqes, int unsigned cqes, int unsigned sq_size,
                              int unsigned cq_size, longint unsigned count);
    tb_cmd c;
    tb_sq q;
    longint unsigned start;
    int unsigned sq_chains, cq_chains, chain_reads;
    ctrl_enable(mps, sqes, cqes, 8);
    note($sformatf("page %0d KiB, SQ of %0d entries of %0d bytes, CQ of %0d entries of %0d bytes", page_bytes() / 1024,
                   sq_size, 1 << sqes, cq_size, 1 << cqes));
    lim_chain.delete();
    lim_qm_addr.delete();
    lim_qm_len.delete();
    lim_walk_chain_reads = 0;

    create_cq(1, cq_size, 0, -1, 1, c);
    expect_status(c, StOk, "Create PRP-list CQ 1");
    create_sq(1, sq_size, 1, 0, 0, 0, c);
    expect_status(c, StOk, "Create PRP-list SQ 1");
    if (!sqs.exists(1) || !cqs.exists(1)) return;
    chain_reads = 0;
    sq_chains = sqs[1].list_base.size() - 1;
    cq_chains = cqs[1].list_base.size() - 1;
    note($sformatf("SQ 1: %0d pages, %0d list pages; CQ 1: %0d pages, %0d list pages", sqs[1].pages.size(),
                   sq_chains + 1, cqs[1].pages.size(), cq_chains + 1));
    lim_add_chains(sqs[1].list_base);
    lim_add_chains(cqs[1].list_base);

    // The Create walks the whole list, so it reads every chain entry
    foreach (lim_qm_addr[i]) chain_reads += lim_chain_hits(lim_qm_addr[i], lim_qm_len[i]);
    if (chain_reads < sq_chains + cq_chains)
      fail($sformatf("Create read %0d of the %0d chain entries of the queue lists", chain_reads, sq_chains + cq_chains));
    if (sq_chains != 0) cover_hit("queue_list_chain_at_create");

    // Other queues: a contiguous pair and a PRP-list pair
    pair(2, 200);
    create_cq(3, 300, 0, -1, 1, c);
    expect_status(c, StOk, "Create PRP-list CQ 3");
    create_sq(3, 300, 3, 0, 0, 0, c);
    expect_status(c, StOk, "Create PRP-list SQ 3");

    q = sqs[1];
    lim_prefill(q);
    lim_feed_count = 0;
    lim_feed_start('{2, 3});
    step($sformatf("%0d flush commands on SQ 1", count));
    start = cycle;
    for (longint unsigned i = 0; i < count; i++) begin
      while (outstanding.size() >= 8192) @(posedge clk_i);
      submit_flush_fast(q, c);
      if (i % 256 == 255) ring_sq(q);
    end
    ring_sq(q);
    while (q.fetched_total < count && cycle - start < 40 * count) repeat (64) @(posedge clk_i);
    lim_feed_stop();
    wait_idle(2_000_000);
    note($sformatf("%0d commands on SQ 1 in %0d cycles, %0d reads and writes on SQ 2 and 3", count, cycle - start,
                   lim_feed_count));
    note($sformatf("chain entries read by the page walk: %0d", lim_walk_chain_reads));

    if (q.fetched_total != count) fail($sformatf("SQ 1 fetched %0d entries of %0d", q.fetched_total, count));
    if (cqs[1].consumed != count) fail($sformatf("CQ 1 consumed %0d entries of %0d", cqs[1].consumed, count));
    if (lim_feed_count == 0) fail("no traffic on the other queues");
    if (sq_chains != 0 && q.fetched_total > 511 * page_bytes() / q.es) cover_hit("queue_list_chain_passed_by_fetch");
    if (lim_walk_chain_reads != 0) cover_hit("queue_walk_chain_read");
  endtask

  // Both queues wrap twice, phase checked on every entry and at slots 0 and N - 1, first with
  // 4 KiB pages (the SQ list chains twice and the CQ list fills its one list page exactly),
  // then after a controller reset with 64 KiB pages.
  // With CAP.CQR set a PRP-list queue is refused
  task automatic lim_no_lists();
    tb_cmd c;
    ctrl_enable(0, 6, 5, 8);
    create_cq(1, 65536, 0, -1, 1, c);
    expect_status(c, st(SctGeneric, ScInvalidField), "Create PRP-list CQ with CAP.CQR set");
  endtask

  task automatic t_qlist_wrap();
    localparam int unsigned Size = 65536;
    longint unsigned total;
    max_cycles = 40_000_000;
    power_on();
    if (CapCqr) begin
      lim_no_lists();
      return;
    end
    fork
      port_monitor();
    join_none
    cq_poll_gap = 1;
    cq_db_batch = 512;
    total = 2 * Size + 100;
    for (int round = 0; round < 2; round++) begin
      lim_list_run(round ? 4 : 0, 6, 5, Size, Size, total);
      if (mon_first_writes[1] != 3 || mon_last_writes[1] != 2)
        fail($sformatf("CQ 1 slot 0 written %0d times and slot %0d %0d times, expected 3 and 2", mon_first_writes[1],
                       Size - 1, mon_last_writes[1]));
      if (mon_first_writes[1] == 3) cover_hit(round ? "list_cq_wrapped_twice_64k" : "list_cq_wrapped_twice_4k");
      if (sqs.exists(1) && sqs[1].fetched_total > 2 * Size)
        cover_hit(round ? "list_sq_wrapped_twice_64k" : "list_sq_wrapped_twice_4k");
      if (round == 0) ctrl_disable();
    end
  endtask

  // Short form for the regression list: 128-byte SQ entries, so the fetches pass the SQ list's
  // chain entry after 16,352 entries, and a 65,536-entry CQ whose list fills one list page.
  task automatic t_qlist_chain();
    power_on();
    if (CapCqr) begin
      lim_no_lists();
      return;
    end
    fork
      port_monitor();
    join_none
    cq_poll_gap = 1;
    cq_db_batch = 512;
    lim_list_run(0, 7, 5, 16448, 65536, 16448 + 200);
  endtask

  // ---------------------------------------------------------------------------
  // FETCH AT THE END OF THE QUEUE
  // ---------------------------------------------------------------------------
  // Submits flush commands until the tail reaches slot to, and waits for every one of them
  task automatic lim_move(tb_sq q, int unsigned to);
    tb_cmd c, cmds[$];
    while (q.tail != to) begin
      c = flush_cmd();
      submit(q, c, 0);
      cmds.push_back(c);
      if (cmds.size() % 16 == 0 || q.space() == 0) ring_sq(q);
    end
    if (cmds.size() != 0) ring_sq(q);
    foreach (cmds[i]) wait_cmd(cmds[i]);
    repeat (2000) begin
      if (q.head == q.tail) break;
      @(posedge clk_i);
    end
    if (q.head != q.tail) fail($sformatf("SQ %0d: SQHD %0d short of tail %0d with every command done", q.qid, q.head, q.tail));
  endtask

  // With the fetch pointer at slot from, one doorbell makes count entries available
  task automatic lim_ring_at(tb_sq q, int unsigned from, int unsigned count);
    tb_cmd c, cmds[$];
    int unsigned seen, per_block, expect_first;
    string sizes;
    lim_move(q, from);
    lim_batches.delete();
    lim_watch = 1;
    for (int unsigned i = 0; i < count; i++) begin
      c = flush_cmd();
      submit(q, c, 0);
      cmds.push_back(c);
    end
    ring_sq(q);
    foreach (cmds[i]) wait_cmd(cmds[i]);
    lim_watch = 0;

    // Batches in order, never past the queue end or a 4 KiB block (contiguous) or page (list)
    per_block = (q.pc ? 4096 : page_bytes()) / q.es;
    seen = 0;
    expect_first = from;
    sizes = "";
    foreach (lim_batches[i]) begin
      lim_batch_t b;
      b = lim_batches[i];
      if (b.qid != q.qid) continue;
      sizes = {sizes, $sformatf(" %0d@%0d", b.count, b.first)};
      if (b.first != expect_first)
        fail($sformatf("SQ %0d: batch at slot %0d, expected slot %0d", q.qid, b.first, expect_first));
      if (b.first + b.count > q.size)
        fail($sformatf("SQ %0d: batch of %0d at slot %0d runs past the queue end", q.qid, b.count, b.first));
      if (b.first / per_block != (b.first + b.count - 1) / per_block)
        fail($sformatf("SQ %0d: batch of %0d at slot %0d crosses a %0d-entry %s", q.qid, b.count, b.first, per_block,
                       q.pc ? "4 KiB block" : "page"));
      if (b.count > 8) fail($sformatf("SQ %0d: batch of %0d entries", q.qid, b.count));
      if (b.first + b.count == q.size && b.count == 8) cover_hit("fetch_eight_at_queue_end");
      if (b.first + b.count == q.size && b.count < 8) cover_hit("fetch_short_at_queue_end");
      seen += b.count;
      expect_first = (b.first + b.count) % q.size;
    end
    if (seen != count) fail($sformatf("SQ %0d: %0d entries fetched for a doorbell of %0d", q.qid, seen, count));
    note($sformatf("SQ %0d of %0d, %0d entries from slot %0d: batches%s", q.qid, q.size, count, from, sizes));
  endtask

  // A doorbell of 8 - k entries from slot N - 8 leaves the pointer k slots before the end, where
  // the next doorbell makes k entries available, so half of the cases need no move.
  task automatic lim_end_cases(tb_sq q);
    int unsigned n;
    n = q.size;
    step($sformatf("SQ %0d of %0d entries: doorbells at the queue end", q.qid, n));
    for (int unsigned k = 1; k <= 7; k++) begin
      lim_ring_at(q, n - 8, 8 - k);
      lim_ring_at(q, n - k, k);
    end
    for (int unsigned count = 8; count <= 16; count++) lim_ring_at(q, n - 8, count);
  endtask

  task automatic t_fetch_end();
    tb_cmd c;
    power_on();
    for (int round = 0; round < 2; round++) begin
      ctrl_enable(0, round ? 7 : 6, 4, 8);

      // One 4 KiB block, then a queue whose last 8 slots open a new block
      pair(1, 64);
      pair(2, 72);
      lim_end_cases(sqs[1]);
      if (round == 0) lim_end_cases(sqs[2]);

      // PRP-list SQ of two pages
      if (!CapCqr) begin
        pair(3, 64);
        create_sq(4, 2 * page_bytes() / (1 << cc_iosqes), 3, 0, 0, 0, c);
        expect_status(c, StOk, "Create PRP-list SQ 4");
        lim_end_cases(sqs[4]);
      end
      wait_idle();
      if (round == 0) ctrl_disable();
    end
  endtask

  // With 64 KiB pages a PRP-list SQ page holds sixteen 4 KiB blocks. A batch may run to the
  // page end, and no burst may cross 4 KiB, so a batch that spans a block boundary inside the
  // page needs an AR on each side. A contiguous SQ beside it stops at the block end.
  task automatic t_fetch_page_block();
    tb_cmd c;
    power_on();
    if (CapCqr) begin
      lim_no_lists();
      return;
    end
    ctrl_enable(4, 6, 4, 8);
    pair(1, 2048);
    create_sq(2, 2048, 1, 0, 0, 0, c);
    expect_status(c, StOk, "Create PRP-list SQ 2");
    step("8 entries 4 slots before a 4 KiB boundary");
    lim_ring_at(sqs[1], 60, 8);
    lim_ring_at(sqs[2], 60, 8);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // SGL SEGMENT LIMITS
  // ---------------------------------------------------------------------------
  task automatic t_sgl_limits();
    tb_cmd c;
    int owner;
    logic [127:0] tail[$], head[$];
    longint unsigned a;
    power_on();
    ctrl_enable(0, 6, 4, 4);
    pair(1, 64);
    for (int d = 0; d < 2; d++) begin
      bit to_host;
      to_host = d == 0;

      // Exactly two segments, the second reached by a Last Segment and by a Segment
      for (int k = 0; k < 2; k++) begin
        owner = (1 << 16) | sqs[1].next_cid;
        c = lim_sgl_two(to_host, owner, 15, k == 0);
        sgl_run($sformatf("two segments, %s", k == 0 ? "Last Segment" : "Segment"), c, StOk);
      end

      // Empty runs from SGL1, at the limit and one past it
      for (int filler = 0; filler < 2; filler++) begin
        for (int unsigned links = SglMaxEmptySegments; links <= SglMaxEmptySegments + 1; links++) begin
          bit ok;
          ok = links <= SglMaxEmptySegments;
          owner = (1 << 16) | sqs[1].next_cid;
          c = sgl_cmd(to_host, 7);
          tail = '{sgl_block(c, owner, 0, 1500, 4 * urange(0, 255), ok), sgl_block(c, owner, 1500, 2596, 0, ok)};
          c.sqe[32*6+:128] = lim_empty_run(c, owner, links, tail, filler, filler);
          sgl_run($sformatf("%0d empty Segment descriptors from SGL1%s", links, filler ? " with zero-length blocks" : ""),
                  c, ok ? StOk : st(SctGeneric, ScInvalidSglSegDesc));
        end
      end

      // Empty runs after data. The first 1,024 bytes may move before the run fails.
      for (int unsigned links = SglMaxEmptySegments; links <= SglMaxEmptySegments + 1; links++) begin
        bit ok;
        ok = links <= SglMaxEmptySegments;
        owner = (1 << 16) | sqs[1].next_cid;
        c = sgl_cmd(to_host, 7);
        tail = '{sgl_block(c, owner, 1024, 3072, 4 * urange(0, 255), ok)};
        head = '{sgl_block(c, owner, 0, 1024, 4 * urange(0, 255)), lim_empty_run(c, owner, links, tail, 0, 0)};
        a = sgl_segment(c, owner, head);
        c.sqe[32*6+:128] = sgl_desc(SglSegment, a, 16 * head.size());
        sgl_run($sformatf("%0d empty Segment descriptors after a Data Block", links), c,
                ok ? StOk : st(SctGeneric, ScInvalidSglSegDesc));
      end
    end
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // HOST MEMORY PORT: BACKPRESSURE, REORDERING AND ERRORS PER CLIENT
  // ---------------------------------------------------------------------------
  task automatic lim_mem_plain();
    u_mem.ar_stall = -1;
    u_mem.aw_stall = -1;
    u_mem.w_stall = -1;
    u_mem.r_stall = -1;
    u_mem.b_stall = -1;
    u_mem.youngest_first = 0;
    u_mem.hold_id_lo = 1;
    u_mem.hold_id_hi = 0;
    u_mem.hold_b_id_lo = 1;
    u_mem.hold_b_id_hi = 0;
  endtask

  // Stall of one channel: 0 AR, 1 R, 2 AW, 3 W, 4 B
  task automatic lim_set_stall(int ch, int pct);
    case (ch)
      0: u_mem.ar_stall = pct;
      1: u_mem.r_stall = pct;
      2: u_mem.aw_stall = pct;
      3: u_mem.w_stall = pct;
      default: u_mem.b_stall = pct;
    endcase
  endtask

  task automatic lim_mport_queues();
    tb_cmd c;
    lim_next_qid = 8;
    ctrl_enable(0, 6, 4, 16);
    pair(1, 128);
    pair(2, 64);
    if (!CapCqr) begin
      create_cq(3, 512, 0, -1, 1, c);
      expect_status(c, StOk, "Create PRP-list CQ 3");
      create_sq(3, 512, 3, 0, 0, 0, c);
      expect_status(c, StOk, "Create PRP-list SQ 3");
    end
  endtask

  function automatic void lim_mport_qids(output int qids[$]);
    qids = CapCqr ? '{1, 2} : '{1, 2, 3};
  endfunction

  // A new PRP-list SQ on CQ 3, for queue list reads among the traffic. These SQs are never
  // deleted, because a Delete can complete with a page walk read of the queue still open (see
  // t_delete_walk_held).

  task automatic lim_list_sq_create();
    tb_cmd c;
    if (CapCqr) return;
    create_sq(lim_next_qid, 2048, 3, 0, 0, 0, c);
    expect_status(c, StOk, $sformatf("Create PRP-list SQ %0d", lim_next_qid));
    lim_next_qid++;
  endtask

  // Create of a PRP-list queue whose list read answers with an error on the line of one entry
  task automatic lim_list_err_create(bit is_cq, int qid, int unsigned size, int unsigned err_entry);
    tb_cmd c, h;
    longint unsigned p, a, prp1, bytes;
    int unsigned es, npages, left, i;
    int li;
    p = page_bytes();
    es = is_cq ? (1 << cc_iocqes) : (1 << cc_iosqes);
    bytes = longint'(size) * es;
    npages = (bytes + p - 1) / p;
    h = new();
    prp1 = place_queue(bytes, 0, is_cq ? RgnCq : RgnSq, qid, h);

    // Address of the entry, walked as the list was built
    a = h.alloc_base[0];
    li = 0;
    left = npages;
    i = 0;
    while (1) begin
      if (a % p == p - 8 && left > 1) begin
        li++;
        a = h.alloc_base[li];
        continue;
      end
      if (i == err_entry) break;
      i++;
      left--;
      a += 8;
    end
    mem.set_err(a, 8, 1);
    if (is_cq) c = admin_cmd(AdmCreateIoCq, {16'(size - 1), 16'(qid)}, {16'(qid % NumVectors), 14'h0, 2'b10}, 0, prp1);
    else c = admin_cmd(AdmCreateIoSq, {16'(size - 1), 16'(qid)}, {16'(3), 13'h0, 2'b00, 1'b0}, 0, prp1);
    c.qlist = h.alloc_base;
    run_admin(c);
    expect_status(c, st(SctGeneric, ScDataXferError),
                  $sformatf("Create %s %0d with an error on list entry %0d", is_cq ? "CQ" : "SQ", qid, err_entry));
    if (c.status != st(SctGeneric, ScDataXferError))
      fail($sformatf("Create %s %0d with a list read error ended %s", is_cq ? "CQ" : "SQ", qid, st_str(c.status)));
    mem.set_err(a, 8, 0);
    foreach (h.seg_addr[k]) mem.free(h.seg_addr[k], p);
    foreach (h.alloc_base[k]) mem.free(h.alloc_base[k], p);
  endtask

  // ---------------------------------------------------------------------------
  // UNALIGNED BURSTS
  // ---------------------------------------------------------------------------
  longint unsigned lim_data_aw[$];  // DMA burst addresses since the test cleared them
  longint unsigned lim_data_ar[$];

  always @(posedge clk_i) begin
    if (m_awvalid && m_awready && m_awid >= IdDmaWrBase && m_awid < IdFetchBase) lim_data_aw.push_back(m_awaddr);
    if (m_arvalid && m_arready && m_arid < IdDmaWrBase) lim_data_ar.push_back(m_araddr);
  end

  // The lowest burst address inside a byte range, from its 32-byte line on, must be its first byte
  function automatic void expect_burst_at(bit reads, longint unsigned start, int unsigned len, string what);
    longint unsigned low;
    longint unsigned bursts[$];
    if (reads) bursts = lim_data_ar;
    else bursts = lim_data_aw;
    low = '1;
    foreach (bursts[i])
      if (bursts[i] >= (start & ~64'h1f) && bursts[i] < start + len && bursts[i] < low) low = bursts[i];
    if (low == '1) fail($sformatf("%s: no burst inside %h to %h", what, start, start + len - 1));
    else if (low != start) fail($sformatf("%s: first burst at %h, expected %h", what, low, start));
    else note($sformatf("%s: first burst at %h", what, low));
  endfunction

  // One DATA request over the whole command, sent by the test on the FTL model's records
  task automatic one_request(input tb_cmd c, input int unsigned data_bytes, input string what);
    int tag, gen;
    bit ok;
    longint unsigned t0;
    t0 = cycle;
    while (!u_ftl.tag_of(c, tag, gen) && cycle - t0 < 20000) @(posedge clk_i);
    if (tag < 0) begin
      fail($sformatf("%s: the command did not reach the FTL", what));
      return;
    end
    u_ftl.run_piece(u_ftl.held[tag], 0, data_bytes, 0, ok);
    if (!ok) fail($sformatf("%s: the DATA request did not end with DoneOk", what));
    u_ftl.manual_complete(tag);
    wait_cmd(c);
    expect_status(c, StOk, what);
  endtask

  task automatic t_burst_first_byte();
    int unsigned sizes[3] = '{512, 2048, 1536};  // one buffer slot at most
    int unsigned offsets[3] = '{'h694, 'h694, 'hfec};
    tb_shape_t s;
    tb_cmd c;
    string what;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 16);

    // Data at an unaligned PRP1, the first burst of each page at its first byte
    for (int dir = 0; dir < 2; dir++) begin
      foreach (sizes[i]) begin
        what = $sformatf("%s of %0d bytes at PRP1 offset %0h", dir ? "Write" : "Read", sizes[i], offsets[i]);
        step(what);
        s = shape_plain();
        s.off1 = offsets[i];
        s.list_off = 0;
        lim_data_aw.delete();
        lim_data_ar.delete();
        submit_io(sqs[1], dir == 0, sizes[i] / LbaBytes - 1, s, 0, c);
        c.ftl_manual = 1;
        ring_sq(sqs[1]);
        one_request(c, sizes[i], what);
        foreach (c.seg_addr[k])
          expect_burst_at(dir, c.seg_addr[k], c.seg_len[k], $sformatf("%s, page %0d", what, k));
      end
    end

    // Separate metadata at an unaligned MPTR
    if (PiEn) begin
      tb_pi_shape_t ps;
      int unsigned moff[2] = '{'h6a4, 'hff4};
      ns_format(7, fmt_word(512, 16, 0, 0, 0));
      for (int dir = 0; dir < 2; dir++) begin
        foreach (moff[i]) begin
          what = $sformatf("%s of one 512+16 block, separate metadata at MPTR offset %0h", dir ? "Write" : "Read",
                           moff[i]);
          step(what);
          ps = pi_shape(dir ? NvmWrite : NvmRead, 7, 0);
          ps.off1 = 'h694;
          c = pi_new(sqs[1], ps);
          c.meta_off = moff[i];
          c.ftl_manual = 1;
          lim_data_aw.delete();
          lim_data_ar.delete();
          pi_submit(sqs[1], c);
          one_request(c, 512, what);
          expect_burst_at(dir, c.seg_addr[0], c.seg_len[0], {what, ", data"});
          expect_burst_at(dir, c.meta_addr, c.meta_len, {what, ", metadata"});
        end
      end
    end
    wait_idle();
  endtask

  bit lim_cycle_busy;
  int unsigned hold_lo[7] = '{IdDmaRdBase, IdFetchBase, IdPrpBase, IdQmBase, IdPgBase, IdDmaWrBase, IdCplBase};
  int unsigned hold_hi[7] = '{IdDmaWrBase - 1, IdPrpBase - 1, IdQmBase - 1, IdCplBase - 1, 255, IdFetchBase - 1,
                              IdPgBase - 1};

  task automatic t_mport_stress();
    int qids[$];
    tb_cmd c, errs[$];
    longint unsigned a, lines[$];
    string names[5] = '{"AR", "R", "AW", "W", "B"};
    int e;
    logic [31:0] dw3;
    max_cycles = 6_000_000;
    power_on();
    lim_mport_queues();
    lim_mport_qids(qids);
    lim_feed_sgl = 1;

    // Each channel slow, then held, with every client on the port
    for (int ch = 0; ch < 5; ch++) begin
      step($sformatf("%s channel back-pressured", names[ch]));
      lim_mem_plain();
      u_mem.stall_pct = 0;
      lim_set_stall(ch, 90);
      lim_feed_start(qids);
      lim_list_sq_create();
      while (lim_feed_count < 20 * (ch + 1)) @(posedge clk_i);
      step($sformatf("%s channel held", names[ch]));
      lim_set_stall(ch, 100);
      repeat (1500) @(posedge clk_i);
      lim_set_stall(ch, 90);
      lim_list_sq_create();
      lim_feed_stop();
      wait_idle();
    end

    // Answers youngest first, with the reads or write responses of one client held at a time.
    // Queue list reads are held while a Create waits on them.
    lim_mem_plain();
    u_mem.stall_pct = 30;
    u_mem.youngest_first = 1;
    lim_feed_start(qids);
    for (int k = 0; k < 7; k++) begin
      step($sformatf("%s of IDs %0h to %0h held", k < 5 ? "reads" : "write responses", hold_lo[k], hold_hi[k]));
      if (k < 5) begin
        u_mem.hold_id_lo = hold_lo[k];
        u_mem.hold_id_hi = hold_hi[k];
      end else begin
        u_mem.hold_b_id_lo = hold_lo[k];
        u_mem.hold_b_id_hi = hold_hi[k];
      end
      lim_cycle_busy = hold_lo[k] == IdQmBase;
      if (lim_cycle_busy)
        fork
          begin
            lim_list_sq_create();
            lim_cycle_busy = 0;
          end
        join_none
      repeat (1200) @(posedge clk_i);
      lim_mem_plain();
      u_mem.youngest_first = 1;
      while (lim_cycle_busy) @(posedge clk_i);
      repeat (300) @(posedge clk_i);
    end
    lim_feed_stop();
    wait_idle();

    // Error answers of every client that ends one command, among traffic
    for (int round = 0; round < 2; round++) begin
      u_mem.err_resp = round ? AxiDecErr : AxiSlvErr;
      u_mem.stall_pct = 40;
      u_mem.youngest_first = round == 0;
      e = evt_code.size();
      lim_feed_start('{2});
      step($sformatf("%s on data reads and writes, data lists and segments", round ? "DECERR" : "SLVERR"));
      for (int i = 0; i < 2; i++) begin
        err_data(sqs[1], 0, c);
        errs.push_back(c);
        err_data(sqs[1], 1, c);
        errs.push_back(c);
        err_prp_list(sqs[1], i, c, a);
        errs.push_back(c);
        lines.push_back(a);
        if (SglEn) begin
          err_sgl_segment(sqs[1], 1 - i, c, a);
          errs.push_back(c);
          lines.push_back(a);
        end
      end
      if (!CapCqr) begin
        step("error on queue list reads at Create");
        lim_list_err_create(0, 5, 2048, 0);
        lim_list_err_create(0, 5, 36000, 540);
        lim_list_err_create(1, 6, 32768, 100);
        lim_list_err_create(1, 6, 4096, 0);
      end
      lim_feed_stop();
      wait_idle();
      foreach (errs[i])
        if (errs[i].status != st(SctGeneric, ScDataXferError))
          fail($sformatf("SQ %0d CID %0d ended %s", errs[i].sqid, errs[i].cid, st_str(errs[i].status)));
      foreach (lines[i]) mem.set_err(lines[i], 32, 0);
      errs.delete();
      lines.delete();
      expect_no_event(e, "AXI errors that end one command");
    end

    // Fatal errors with another client's traffic open: an SQ fetch error on the last entry of
    // an eight-entry batch, a CQ entry write error and, with PRP-list queues, a page walk error
    for (int kind = 0; kind < 3; kind++) begin
      tb_sq probe;
      if (kind == 2 && CapCqr) break;
      step($sformatf("fatal %s error among traffic", kind == 0 ? "SQ fetch" : kind == 1 ? "CQ entry write" : "page walk"));
      u_mem.err_resp = AxiSlvErr;
      lim_mem_plain();
      u_mem.stall_pct = 20;
      u_mem.youngest_first = 1;
      e = evt_code.size();
      lim_feed_start('{2});
      repeat (300) @(posedge clk_i);
      case (kind)
        0: begin
          a = sqs[1].slot_addr((sqs[1].tail + 7) % sqs[1].size);
          mem.set_err(a, 64, 1);
          for (int i = 0; i < 8; i++) begin
            c = flush_cmd();
            submit(sqs[1], c, i == 7);
          end
        end
        1: begin
          a = cqs[1].slot_addr(cqs[1].head);
          dw3 = mem.rd32(a + 12);
          dw3[16] = !cqs[1].phase;
          mem.wr32(a + 12, dw3);
          mem.set_err(a, 16, 1);
          c = flush_cmd();
          submit(sqs[1], c);
        end
        default: begin
          foreach (sqs[3].list_base[i]) mem.set_err(sqs[3].list_base[i], page_bytes(), 1);
          for (int i = 0; i < 70; i++) begin
            c = flush_cmd();
            submit(sqs[3], c, i == 69);
          end
        end
      endcase
      wait_csts(32'h2, 32'h2, dw3, 40000);
      lim_feed_stop();
      probe = sqs[2];
      expect_fatal("fatal error among traffic", probe);
      expect_event(e, EvtFatalAxi, {22'h0, AxiSlvErr, 8'(kind)}, 32'h0000_0303, "fatal error among traffic");
      expect_no_event(e + 1, "fatal error among traffic");
      if (kind == 0) mem.set_err(a, 64, 0);
      if (kind == 1) mem.set_err(a, 16, 0);
      if (kind == 2) foreach (sqs[3].list_base[i]) mem.set_err(sqs[3].list_base[i], page_bytes(), 0);
      recover("fatal error among traffic");
      lim_mport_queues();
    end

    // Plain traffic after the errors
    lim_mem_plain();
    u_mem.stall_pct = 20;
    traffic(60, qids);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // DELETE WITH PAGE WALK READS HELD
  // ---------------------------------------------------------------------------
  // The host frees a queue's pages and list once its Delete has completed, so no read of them
  // may be answered after that. Page walk reads are held while a PRP-list SQ is created and
  // deleted (with and without entries submitted) and while a PRP-list CQ is. The Delete must
  // still be open 2,000 cycles later, and completes once the reads are released.
  // Page walk ARs of a list after a Delete's entry was written
  function automatic void lim_walk_after(longint unsigned list_base[$], tb_cmd del, string what);
    foreach (lim_pg_addr[i])
      foreach (list_base[k])
        if ((lim_pg_addr[i] & ~(page_bytes() - 1)) == list_base[k] && lim_pg_cycle[i] > del.post_cycle)
          fail($sformatf("%s: page walk AR at %h in cycle %0d, after the Delete entry in cycle %0d", what,
                         lim_pg_addr[i], lim_pg_cycle[i], del.post_cycle));
  endfunction

  task automatic t_delete_walk_held();
    tb_cmd c;
    longint unsigned lists[$];
    int unsigned held;
    string what;
    if (CapCqr) begin
      note("no PRP-list queues in this build");
      return;
    end
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 64);
    for (int k = 0; k < 3; k++) begin
      step($sformatf("page walk reads held: %s", k == 0 ? "SQ without entries" : k == 1 ? "SQ with entries" : "CQ"));
      u_mem.hold_id_lo = IdPgBase;
      u_mem.hold_id_hi = 255;
      if (k < 2) begin
        create_sq(2, 2048, 1, 0, 0, 0, c);
        expect_status(c, StOk, "Create PRP-list SQ 2");
        if (k == 1)
          for (int i = 0; i < 4; i++) begin
            c = flush_cmd();
            submit(sqs[2], c, i == 3);
          end
        repeat (100) @(posedge clk_i);
        lists.delete();
        if (sqs.exists(2)) lists = sqs[2].list_base;
        delete_sq(2, c, 0);
        what = "Delete SQ 2";
      end else begin
        create_cq(3, 2048, 0, -1, 1, c);
        expect_status(c, StOk, "Create PRP-list CQ 3");
        repeat (100) @(posedge clk_i);
        lists.delete();
        if (cqs.exists(3)) lists = cqs[3].list_base;
        c = admin_cmd(AdmDeleteIoCq, 3);
        run_admin(c, 0);
        what = "Delete CQ 3";
      end
      held = u_mem.held_reads();
      note($sformatf("%0d page walk reads held at the Delete", held));
      repeat (2000) @(posedge clk_i);
      if (held > 0 && c.done) fail($sformatf("%s completed with a page walk read of its queue held", what));
      u_mem.hold_id_lo = 1;
      u_mem.hold_id_hi = 0;
      wait_cmd(c);
      expect_status(c, StOk, what);
      repeat (500) @(posedge clk_i);
      lim_walk_after(lists, c, k < 2 ? "SQ 2" : "CQ 3");
    end

    // The same with slow reads and no hold
    step("page walk reads slow");
    u_mem.r_stall = 95;
    for (int k = 0; k < 4; k++) begin
      create_sq(2, 2048, 1, 0, 0, 0, c);
      expect_status(c, StOk, "Create PRP-list SQ 2");
      lists.delete();
      if (sqs.exists(2)) lists = sqs[2].list_base;
      delete_sq(2, c);
      expect_status(c, StOk, "Delete SQ 2");
      repeat (1500) @(posedge clk_i);
      lim_walk_after(lists, c, "SQ 2 with slow reads");
    end
    u_mem.r_stall = -1;
    traffic(20, '{1});
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  task automatic run_test_limits(string name, output bit found);
    found = 1'b1;
    case (name)
      "qlist_wrap": fork t_qlist_wrap(); join
      "qlist_chain": fork t_qlist_chain(); join
      "fetch_end": fork t_fetch_end(); join
      "fetch_page_block": fork t_fetch_page_block(); join
      "sgl_limits": fork t_sgl_limits(); join
      "mport_stress": fork t_mport_stress(); join
      "burst_first_byte": t_burst_first_byte();
      "delete_walk_held": fork t_delete_walk_held(); join
      default: found = 1'b0;
    endcase
  endtask
