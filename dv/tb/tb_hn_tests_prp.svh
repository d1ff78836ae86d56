  // ---------------------------------------------------------------------------
  // LIST READ WATCH
  // ---------------------------------------------------------------------------
  typedef struct {
    int owner;  // command key of the list line the burst starts in, -1 for none
    longint unsigned addr;
    int unsigned beats;
    longint unsigned cycle;
  } prp_rd_t;

  localparam int unsigned PrpHoldCycles = 3000;  // FTL holds its DATA requests this long

  prp_rd_t prp_reads[$];  // list and segment ARs since the last clear
  prp_rd_t prp_open[int];  // by ID, with beats taken in prp_open_next
  int unsigned prp_open_next[int];
  longint unsigned prp_line_at[longint unsigned];  // first OKAY beat of each list line
  longint unsigned prp_err_line[$];  // list beats answered with an error
  longint unsigned prp_err_at[$];
  int prp_done[int];  // be_done status by tag, generation and request number
  bit prp_need[int][longint unsigned];  // entry and chain qwords each command needs, by key
  int unsigned prp_active;  // commands of prp_list_ahead_many moving data

  always @(posedge clk_i) begin
    if (rst_ni && m_arvalid && m_arready && m_arid >= IdPrpBase && m_arid < IdQmBase) begin
      prp_rd_t r;
      r.owner = -1;
      if (mem.perm.exists(m_araddr >> 5) && mem.perm[m_araddr>>5].kind == RgnList)
        r.owner = mem.perm[m_araddr>>5].owner;
      r.addr = m_araddr;
      r.beats = m_arlen + 1;
      r.cycle = cycle;
      prp_reads.push_back(r);
      prp_open[m_arid] = r;
      prp_open_next[m_arid] = 0;
    end
    if (rst_ni && m_rvalid && m_rready && m_rid >= IdPrpBase && m_rid < IdQmBase && prp_open.exists(m_rid)) begin
      longint unsigned l;
      l = (prp_open[m_rid].addr >> 5) + prp_open_next[m_rid];
      if (m_rresp != AxiOkay) begin
        prp_err_line.push_back(l);
        prp_err_at.push_back(cycle);
      end else if (!prp_line_at.exists(l)) prp_line_at[l] = cycle;
      prp_open_next[m_rid]++;
      if (m_rlast) begin
        prp_open.delete(m_rid);
        prp_open_next.delete(m_rid);
      end
    end
    if (rst_ni && be_done_valid && be_done_ready)
      prp_done[(int'(be_done.tag) << 12) | (int'(be_done.gen) << 8) | int'(be_done.reqid)] = be_done.status;
  end

  function automatic void prp_watch_clear();
    prp_reads.delete();
    prp_line_at.delete();
    prp_err_line.delete();
    prp_err_at.delete();
    prp_done.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // EXPECTED LIST
  // ---------------------------------------------------------------------------
  // Entries the command's length needs, walked from PRP2 with the chain rule, and the chain
  // pointers on the way. Nothing for a command without a list.
  function automatic void prp_list_of(tb_cmd c, output longint unsigned ent[$], output longint unsigned ptr[$]);
    prp_list_for(c, c.total, ent, ptr);
  endfunction

  // The same for a transfer of the given length, such as the hint's
  function automatic void prp_list_for(tb_cmd c, int unsigned total, output longint unsigned ent[$],
                                       output longint unsigned ptr[$]);
    longint unsigned p, a;
    int unsigned first, n, i;
    ent.delete();
    ptr.delete();
    p = page_bytes();
    first = p - c.sqe[32*6+:64] % p;
    n = (total <= first) ? 0 : (total - first + p - 1) / p;
    if (n < 2) return;
    a = c.sqe[32*8+:64];
    i = 0;
    while (i < n) begin
      if (a % p == p - 8 && n - i > 1) begin
        ptr.push_back(a);
        a = mem.rd64(a);
        continue;
      end
      ent.push_back(a);
      i++;
      a += 8;
    end
  endfunction

  function automatic void prp_note_need(tb_cmd c);
    longint unsigned ent[$], ptr[$];
    prp_list_of(c, ent, ptr);
    foreach (ent[i]) prp_need[c.key()][ent[i]] = 1;
    foreach (ptr[i]) prp_need[c.key()][ptr[i]] = 1;
  endfunction

  // A list read must start at a qword its command needs, and its last beat must hold one
  function automatic void prp_check_bounds(string what);
    foreach (prp_reads[r]) begin
      longint unsigned lo, hi;
      bit need[longint unsigned];
      bit last_used;
      lo = prp_reads[r].addr;
      hi = (lo & ~64'h1f) + 32 * prp_reads[r].beats;
      if (prp_reads[r].owner < 0 || !prp_need.exists(prp_reads[r].owner)) begin
        fail($sformatf("%s: list read at %h of %0d beats outside every list under test", what, lo, prp_reads[r].beats));
        continue;
      end
      need = prp_need[prp_reads[r].owner];
      if (!need.exists(lo)) begin
        fail($sformatf("%s: list read at %h does not start at an entry its command needs", what, lo));
        continue;
      end
      last_used = 0;
      foreach (need[q]) if (q >= hi - 32 && q >= lo && q < hi) last_used = 1;
      if (!last_used)
        fail($sformatf("%s: list read at %h of %0d beats runs a beat past the entries its command needs", what, lo,
                       prp_reads[r].beats));
    end
  endfunction

  // Times each needed qword was read, counting every burst whose bytes from its address to the
  // end of its last beat hold it. Reads at or after the release cycle are counted apart.
  function automatic void prp_count_reads(tb_cmd c, longint unsigned release_at, output int unsigned missing,
                                          output int unsigned twice, output int unsigned late,
                                          output longint unsigned first_missing);
    int unsigned seen[longint unsigned];
    bit need[longint unsigned];
    missing = 0;
    twice = 0;
    late = 0;
    first_missing = 0;
    if (!prp_need.exists(c.key())) return;
    need = prp_need[c.key()];
    foreach (need[q]) seen[q] = 0;
    foreach (prp_reads[r]) begin
      longint unsigned lo, hi;
      if (prp_reads[r].owner != c.key()) continue;
      lo = prp_reads[r].addr;
      hi = (lo & ~64'h1f) + 32 * prp_reads[r].beats;
      if (prp_reads[r].cycle >= release_at) late++;
      foreach (seen[q]) if (q >= lo && q < hi) seen[q]++;
    end
    foreach (seen[q]) begin
      if (seen[q] == 0 && missing++ == 0) first_missing = q;
      if (seen[q] > 1) twice++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DATA REQUESTS SENT BY THE TEST
  // ---------------------------------------------------------------------------
  task automatic prp_wait_ftl(tb_cmd c, string what, output int tag, output int gen);
    longint unsigned t0;
    t0 = cycle;
    while (!u_ftl.tag_of(c, tag, gen) && cycle - t0 < 20000) @(posedge clk_i);
    if (tag < 0) fail($sformatf("%s: the command did not reach the FTL", what));
  endtask

  // One DATA request, returning its be_done status
  task automatic prp_request(int tag, int gen, int unsigned offset, int unsigned length, int reqid,
                             output int status);
    bit ok;
    int k;
    k = (tag << 12) | (gen << 8) | reqid;
    prp_done.delete(k);
    u_ftl.run_piece(u_ftl.held[tag], offset, length, reqid, ok);
    status = prp_done.exists(k) ? prp_done[k] : -1;
  endtask

  // Host bytes of a read command between two data offsets against the FTL's pattern
  function automatic void prp_check_host(tb_cmd c, int unsigned offset, int unsigned length, string what);
    foreach (c.seg_addr[i]) begin
      int unsigned s, lo, hi;
      int bad;
      s = data_offset(c, i);
      lo = (offset > s) ? offset : s;
      hi = (offset + length < s + c.seg_len[i]) ? offset + length : s + c.seg_len[i];
      if (lo >= hi) continue;
      bad = mem.check_pat(c.seg_addr[i] + lo - s, hi - lo, seed_read(c.lba), lo);
      if (bad >= 0) begin
        fail($sformatf("%s: read data differs at byte %0d", what, lo + bad));
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // LIST READ AHEAD OF REQUESTS
  // ---------------------------------------------------------------------------
  // The FTL takes the command and holds its requests. The whole list must be read in that time,
  // every needed qword once, and nothing of it again once the requests come in offset order.
  task automatic prp_ahead_case(string what, bit to_host, int unsigned nlb, int unsigned off1, int unsigned list_off);
    tb_shape_t s;
    tb_cmd c;
    int tag, gen, status, reqid;
    int unsigned missing, twice, late, entries;
    longint unsigned first_missing, release_at, taken_at;
    longint unsigned ent[$], ptr[$];
    step(what);
    prp_watch_clear();
    s = shape_plain();
    s.off1 = off1;
    s.list_off = list_off;
    submit_io(sqs[1], to_host, nlb, s, 0, c);
    c.ftl_manual = 1;
    prp_note_need(c);
    prp_list_of(c, ent, ptr);
    entries = ent.size();
    if (entries < 2) fail($sformatf("%s: tb: the command has no list", what));
    ring_sq(sqs[1]);
    prp_wait_ftl(c, what, tag, gen);
    if (tag < 0) return;
    taken_at = cycle;
    repeat (PrpHoldCycles) @(posedge clk_i);

    // Read while the requests were held
    release_at = cycle;
    prp_count_reads(c, release_at, missing, twice, late, first_missing);
    if (missing != 0)
      fail($sformatf("%s: %0d of %0d list qwords not read %0d cycles after be_cmd, first at %h", what, missing,
                     entries + ptr.size(), PrpHoldCycles, first_missing));
    if (twice != 0) fail($sformatf("%s: %0d list qwords read twice before any DATA request", what, twice));
    if (prp_reads.size() != 0)
      note($sformatf("%s: %0d entries and %0d chain pointers, %0d list reads before any DATA request, the first %0d cycles after be_cmd",
                     what, entries, ptr.size(), prp_reads.size(), longint'(prp_reads[0].cycle) - longint'(taken_at)));

    // Requests of 16 KiB in offset order
    reqid = 0;
    for (int unsigned off = 0; off < c.total; off += 16384) begin
      int unsigned len;
      len = (c.total - off < 16384) ? c.total - off : 16384;
      prp_request(tag, gen, off, len, reqid, status);
      if (status != DoneOk) fail($sformatf("%s: request at offset %0d ended with be_done status %0d", what, off, status));
      reqid++;
    end
    u_ftl.manual_complete(tag);
    wait_cmd(c);
    expect_status(c, StOk, what);

    // Nothing read again after the release
    prp_count_reads(c, release_at, missing, twice, late, first_missing);
    if (twice != 0) fail($sformatf("%s: %0d list qwords read more than once", what, twice));
    if (late != 0) note($sformatf("%s: %0d list reads after the first DATA request", what, late));
    prp_check_bounds(what);
    prp_need.delete(c.key());
  endtask

  task automatic t_prp_list_ahead();
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 16);
    prp_ahead_case("128 KiB write, list of 31 entries", 0, 255, 0, 0);
    prp_ahead_case("128 KiB write, list chained after 9 entries", 0, 255, 0, 4096 - 80);
    prp_ahead_case("128 KiB read, PRP1 offset 200h, list chained after 11 entries", 1, 255, 'h200, 4096 - 96);
    prp_ahead_case("256 KiB write, PRP1 offset 404h, 64 entries over two list pages", 0, 511, 'h404, 4096 - 160);
    ctrl_disable();

    // The list page is 16 KiB, so its entries cross a 4 KiB boundary without a chain
    ctrl_enable(2, 6, 4, 8);
    pair(1, 16);
    prp_ahead_case("256 KiB write, 16 KiB pages, list across a 4 KiB boundary", 0, 511, 0, 'h1000 - 'h30);
    ctrl_disable();

    ctrl_enable(4, 6, 4, 8);
    pair(1, 16);
    prp_ahead_case("128 KiB write, 64 KiB pages, PRP1 offset 1000h, chain pointer first", 0, 255, 'h1000, 65536 - 8);
    prp_ahead_case("128 KiB read, 64 KiB pages, PRP1 offset 4, list of 2 entries", 1, 255, 4, 'h7f8);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // MORE HELD COMMANDS THAN CONTEXTS
  // ---------------------------------------------------------------------------
  // 40 list commands wait at the FTL, then move their data in random order of commands, four
  // at a time, each in requests of random size and order. Lists may be read again after an
  // eviction, but every read stays inside its own list.
  task automatic prp_many_run(tb_cmd c, int tag, int gen);
    int unsigned offs[$], lens[$], at, n;
    int status;
    at = 0;
    while (at < c.total) begin
      n = 4096 * urange(1, 4) - (chance(30) ? 4 * urange(1, 255) : 0);
      if (n > c.total - at) n = c.total - at;
      offs.push_back(at);
      lens.push_back(n);
      at += n;
    end
    for (int i = offs.size() - 1; i > 0; i--) begin
      int j;
      int unsigned t;
      j = $urandom % (i + 1);
      t = offs[i];
      offs[i] = offs[j];
      offs[j] = t;
      t = lens[i];
      lens[i] = lens[j];
      lens[j] = t;
    end
    foreach (offs[i]) begin
      prp_request(tag, gen, offs[i], lens[i], i, status);
      if (status != DoneOk)
        fail($sformatf("SQ %0d CID %0d: request at offset %0d of %0d bytes ended with be_done status %0d", c.sqid,
                       c.cid, offs[i], lens[i], status));
    end
    u_ftl.manual_complete(tag);
  endtask

  task automatic t_prp_list_ahead_many();
    localparam int unsigned Count = 40;
    tb_cmd cmds[$], order[$];
    int unsigned reread, missing, twice, late;
    longint unsigned first_missing;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 64);
    prp_watch_clear();
    step($sformatf("%0d list commands held at the FTL", Count));
    for (int i = 0; i < Count; i++) begin
      tb_shape_t s;
      tb_cmd c;
      s = shape_plain();
      submit_io(sqs[1], chance(50), (i % 10 == 0) ? 511 : urange(16, 255), s, 0, c);
      c.ftl_manual = 1;
      prp_note_need(c);
      cmds.push_back(c);
    end
    ring_sq(sqs[1]);
    foreach (cmds[i]) begin
      int tag, gen;
      prp_wait_ftl(cmds[i], "held command", tag, gen);
    end
    repeat (PrpHoldCycles) @(posedge clk_i);

    step("release in random order");
    order = cmds;
    order.shuffle();
    prp_active = 0;
    foreach (order[i]) begin
      int tag, gen;
      while (prp_active >= 4) @(posedge clk_i);
      if (!u_ftl.tag_of(order[i], tag, gen)) begin
        fail($sformatf("SQ %0d CID %0d is no longer held at the FTL", order[i].sqid, order[i].cid));
        continue;
      end
      prp_active++;
      fork
        automatic tb_cmd cc = order[i];
        automatic int tt = tag;
        automatic int gg = gen;
        begin
          prp_many_run(cc, tt, gg);
          prp_active--;
        end
      join_none
    end
    wait_idle();
    foreach (cmds[i]) expect_status(cmds[i], StOk, $sformatf("SQ %0d CID %0d", cmds[i].sqid, cmds[i].cid));

    prp_check_bounds("held commands");
    reread = 0;
    foreach (cmds[i]) begin
      prp_count_reads(cmds[i], '1, missing, twice, late, first_missing);
      if (missing != 0)
        fail($sformatf("SQ %0d CID %0d: list qword at %h never read", cmds[i].sqid, cmds[i].cid, first_missing));
      if (twice != 0) reread++;
    end
    note($sformatf("%0d list reads, %0d of %0d commands had part of their list read again", prp_reads.size(), reread,
                   Count));
    prp_need.delete();
  endtask

  // ---------------------------------------------------------------------------
  // AXI ERROR ON A LIST READ AHEAD OF REQUESTS
  // ---------------------------------------------------------------------------
  // First error beat on the line of an address, all ones while none came
  function automatic longint unsigned prp_err_cycle(longint unsigned a);
    longint unsigned at;
    at = '1;
    foreach (prp_err_line[i]) if (prp_err_line[i] == a >> 5 && prp_err_at[i] < at) at = prp_err_at[i];
    return at;
  endfunction

  // SLVERR on the line of one entry while the FTL holds the requests. The pages of the entries
  // from that line on are never given to the controller, so any access to them fails the guard.
  // The first request moves only the first page and needs no entry. Requests of 16 KiB follow
  // in offset order, so every request that the rule serves comes before the first that fails.
  task automatic prp_err_case(string what, bit to_host, int unsigned off1, int unsigned list_off, int err_entry);
    tb_shape_t s;
    tb_cmd c;
    int tag, gen, status, reqid, bad_entry;
    longint unsigned ent[$], ptr[$], err_addr, err_at, p;
    int unsigned first, at, len;
    bit failed_once;
    step(what);
    prp_watch_clear();
    s = shape_plain();
    s.off1 = off1;
    s.list_off = list_off;
    submit_io(sqs[1], to_host, 255, s, 0, c);
    c.ftl_manual = 1;
    prp_note_need(c);
    prp_list_of(c, ent, ptr);
    p = page_bytes();
    first = p - off1;

    // Every entry from the first on the faulty line fails
    err_addr = ent[err_entry] & ~64'h1f;
    bad_entry = -1;
    foreach (ent[i]) if (bad_entry < 0 && (ent[i] >> 5) == (err_addr >> 5)) bad_entry = i;
    foreach (ptr[i])
      if ((ptr[i] >> 5) == (err_addr >> 5)) fail($sformatf("%s: tb: chain pointer on the faulty line", what));
    if (bad_entry < 0) begin
      fail($sformatf("%s: tb: no entry on line %h", what, err_addr));
      return;
    end
    mem.set_err(err_addr, 32, 1);
    for (int i = bad_entry; i < ent.size(); i++) mem.revoke(c.seg_addr[i+1], c.seg_len[i+1]);
    c.ok_status.delete();
    c.ok_status.push_back(st(SctGeneric, ScDataXferError));
    note($sformatf("%s: %0d entries, SLVERR on entries %0d on", what, ent.size(), bad_entry));
    ring_sq(sqs[1]);
    prp_wait_ftl(c, what, tag, gen);
    if (tag < 0) return;
    repeat (PrpHoldCycles) @(posedge clk_i);
    err_at = prp_err_cycle(err_addr);
    if (err_at == '1) fail($sformatf("%s: the faulty list line was not read before the first DATA request", what));

    // First page alone, then 16 KiB at a time
    reqid = 0;
    failed_once = 0;
    at = 0;
    while (at < c.total) begin
      int first_entry, last_entry;
      bit arrived;
      len = (at == 0) ? first : 16384;
      if (len > c.total - at) len = c.total - at;
      first_entry = (at < first) ? 0 : (at - first) / p;
      last_entry = (at + len <= first) ? -1 : (at + len - 1 - first) / p;
      prp_request(tag, gen, at, len, reqid, status);

      // Entries that came in before the faulty beat, or before the request ended if it has not come
      err_at = prp_err_cycle(err_addr);
      arrived = 1;
      for (int e = first_entry; e <= last_entry; e++)
        if (!prp_line_at.exists(ent[e] >> 5) || prp_line_at[ent[e]>>5] >= err_at) arrived = 0;
      if (last_entry >= bad_entry) begin
        if (status != DoneXferErr)
          fail($sformatf("%s: request at offset %0d needs entry %0d on, be_done status %0d, expected DoneXferErr", what,
                         at, bad_entry, status));
        failed_once = 1;
      end else if (!failed_once && arrived) begin
        if (status != DoneOk)
          fail($sformatf("%s: request at offset %0d (entries %0d to %0d, read before the faulty beat) ended with be_done status %0d",
                         what, at, first_entry, last_entry, status));
        else if (to_host) prp_check_host(c, at, len, what);
      end else note($sformatf("%s: request at offset %0d ended with be_done status %0d, either outcome allowed", what, at,
                              status));
      reqid++;
      at += len;
    end
    u_ftl.manual_complete(tag);
    wait_cmd(c);
    expect_status(c, st(SctGeneric, ScDataXferError), what);

    // No entry read once the error was seen
    foreach (prp_reads[r])
      if (prp_reads[r].owner == c.key() && prp_reads[r].cycle > err_at)
        fail($sformatf("%s: list read at %h after the faulty beat", what, prp_reads[r].addr));
    prp_check_bounds(what);
    mem.set_err(err_addr, 32, 0);
    prp_need.delete(c.key());
  endtask

  task automatic t_prp_list_ahead_err();
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 16);
    prp_err_case("128 KiB write, SLVERR on entries 12 to 15", 0, 0, 0, 12);
    prp_err_case("128 KiB read, SLVERR on entries 12 to 15", 1, 0, 0, 12);
    prp_err_case("128 KiB read, PRP1 offset 800h, SLVERR on entries 9 to 12 of the second list page", 1, 'h800,
                 4096 - 48, 10);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // CHAIN POINTER IN THE LAST QWORD OF A HINTED LIST
  // ---------------------------------------------------------------------------
  // The FTL moves 4 KiB blocks that the block does not know, so a hint counts an eighth of the
  // bytes that the requests move (12 KiB of 96 KiB at NLB 23). When the hint's entries reach the
  // last qword of list page L1, the requests' total makes that qword the pointer to L2.
  localparam int unsigned ChainBlockBytes = 4096;  // the FTL's block
  localparam int unsigned ChainReqBytes = 16384;
  localparam int unsigned ChainDecoys = 4;

  bit chain_watch;
  longint unsigned chain_frame_l1;  // 4 KiB frames of the two list pages and the page after L1
  longint unsigned chain_frame_l2;
  longint unsigned chain_frame_after;
  bit chain_data_frame[longint unsigned];  // frames of the pages the PRPs name
  int unsigned chain_open;  // DATA requests not yet ended

  // Writes and data reads against the pages of the command, list reads against the list pages
  always @(posedge clk_i) begin
    if (rst_ni && chain_watch && m_awvalid && m_awready) begin
      longint unsigned f;
      f = m_awaddr >> 12;
      if (f == chain_frame_l1 || f == chain_frame_l2)
        fail($sformatf("host write id %h at %h in a list page", m_awid, m_awaddr));
      else if (f == chain_frame_after)
        fail($sformatf("host write id %h at %h in the page after list page L1", m_awid, m_awaddr));
      else if (m_awid >= IdDmaWrBase && m_awid < IdFetchBase && !chain_data_frame.exists(f))
        fail($sformatf("data write at %h outside the pages the PRPs name", m_awaddr));
    end
    if (rst_ni && chain_watch && m_arvalid && m_arready) begin
      longint unsigned f;
      f = m_araddr >> 12;
      if (m_arid < IdDmaWrBase && !chain_data_frame.exists(f))
        fail($sformatf("data read at %h outside the pages the PRPs name", m_araddr));
      if (m_arid >= IdPrpBase && m_arid < IdQmBase && f == chain_frame_after)
        fail($sformatf("list read at %h of %0d beats in the page after list page L1", m_araddr, m_arlen + 1));
      else if (m_arid >= IdPrpBase && m_arid < IdQmBase && f != chain_frame_l1 && f != chain_frame_l2)
        fail($sformatf("list read at %h of %0d beats outside list pages L1 and L2", m_araddr, m_arlen + 1));
    end
  end

  // PRP1 is a page start and PRP2 lies the given number of entries ahead of the last qword of
  // L1, which points to L2. Every qword of the page after L1 names a decoy page that holds other
  // data and is never given to the controller. Runs at a 4 KiB page size only.
  task automatic prp_chain_case(bit to_host, int unsigned nlb, int unsigned ahead, int nsid);
    string what;
    tb_sq q;
    tb_cmd c;
    int key, tag, gen;
    int unsigned pages, requests, missing, twice, late, hint_n;
    longint unsigned p, l1, l2, after, prp2, a, taken_at, release_at, first_missing;
    longint unsigned decoy[$], ent[$], ptr[$], hint[$], hint_ptr[$];
    what = $sformatf("%s of NLB %0d in 4 KiB blocks, %0d %s ahead of the chain pointer", to_host ? "Read" : "Write",
                     nlb, ahead, (ahead == 1) ? "entry" : "entries");
    step(what);
    prp_watch_clear();
    p = page_bytes();
    q = sqs[1];
    while (q.space() == 0) @(posedge clk_i);
    key = (q.qid << 16) | q.next_cid;

    c = new();
    c.kind = KindIo;
    c.to_host = to_host;
    c.has_data = 1;
    c.total = (nlb + 1) * ChainBlockBytes;
    c.total_given = 1;
    c.lba = {$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFFF;
    c.sqe = '0;
    c.sqe[7:0] = to_host ? NvmRead : NvmWrite;
    c.sqe[32*1+:32] = 32'(nsid);
    c.sqe[32*10+:64] = c.lba;
    c.sqe[32*12+:16] = nlb;
    c.ftl_manual = 1;
    c.ok_status.push_back(StOk);

    // L1 and the page after it in one piece
    l1 = mem.alloc(2 * p, p);
    after = l1 + p;
    l2 = mem.alloc(p, p);
    c.alloc_base.push_back(l1);
    c.alloc_len.push_back(2 * p);
    c.alloc_base.push_back(l2);
    c.alloc_len.push_back(p);

    // Data pages
    pages = c.total / p;
    for (int unsigned i = 0; i < pages; i++) begin
      a = mem.alloc(p, p);
      c.alloc_base.push_back(a);
      c.alloc_len.push_back(p);
      c.seg_addr.push_back(a);
      c.seg_len.push_back(p);
      mem.grant(a, p, RgnData, key, !to_host, to_host);
      if (!to_host) mem.fill_pat(a, p, seed_write(c.lba), i * p);
    end

    // Decoys
    for (int i = 0; i < ChainDecoys; i++) begin
      a = mem.alloc(p, p);
      c.alloc_base.push_back(a);
      c.alloc_len.push_back(p);
      decoy.push_back(a);
      mem.fill_pat(a, p, seed_write(c.lba) ^ 64'hDEC0_0000, 0);
    end
    for (longint unsigned o = 0; o < p; o += 8) mem.wr64(after + o, decoy[(o/8)%ChainDecoys]);

    // Lists
    prp2 = l1 + p - 8 * (ahead + 1);
    for (int unsigned i = 1; i < pages; i++) begin
      a = (i <= ahead) ? prp2 + 8 * (i - 1) : l2 + 8 * (i - 1 - ahead);
      mem.wr64(a, c.seg_addr[i]);
      mem.grant(a, 8, RgnList, key, 1, 0);
    end
    mem.wr64(l1 + p - 8, l2);
    mem.grant(l1 + p - 8, 8, RgnList, key, 1, 0);
    c.sqe[32*6+:64] = c.seg_addr[0];
    c.sqe[32*8+:64] = prp2;

    submit(q, c, 0);
    if (c.key() != key) fail("tb: CID changed between data placement and submit");
    prp_note_need(c);
    prp_list_of(c, ent, ptr);
    if (ent.size() != pages - 1 || ptr.size() != 1 || ptr[0] != l1 + p - 8)
      fail($sformatf("%s: tb: the walk gives %0d entries and %0d chain pointers", what, ent.size(), ptr.size()));
    foreach (ent[i])
      if (mem.rd64(ent[i]) != c.seg_addr[i+1]) fail($sformatf("%s: tb: entry %0d at %h", what, i + 1, ent[i]));

    // The hint's own walk, 512-byte blocks because the command resolves to no format
    prp_list_for(c, (nlb + 1) * LbaBytes, hint, hint_ptr);
    hint_n = hint.size();
    if (hint_n != 0)
      note($sformatf("%s: the hint counts %0d entries, the last at L1 + %h", what, hint_n, hint[hint_n-1] - l1));

    chain_frame_l1 = l1 >> 12;
    chain_frame_l2 = l2 >> 12;
    chain_frame_after = after >> 12;
    chain_data_frame.delete();
    foreach (c.seg_addr[i]) chain_data_frame[c.seg_addr[i]>>12] = 1;
    chain_watch = 1;
    ring_sq(q);
    prp_wait_ftl(c, what, tag, gen);
    if (tag < 0) begin
      chain_watch = 0;
      return;
    end
    taken_at = cycle;
    repeat (PrpHoldCycles) @(posedge clk_i);

    // The hint's entries are read while the requests are held, but for a last qword of a page,
    // which only a request can tell from a chain pointer
    foreach (hint[i]) begin
      bit seen;
      if (hint[i] % p == p - 8) continue;
      seen = 0;
      foreach (prp_reads[r])
        if (hint[i] >= prp_reads[r].addr && hint[i] < (prp_reads[r].addr & ~64'h1f) + 32 * prp_reads[r].beats) seen = 1;
      if (!seen)
        fail($sformatf("%s: hinted entry at L1 + %h not read %0d cycles after be_cmd", what, hint[i] - l1,
                       PrpHoldCycles));
    end
    foreach (prp_reads[r])
      note($sformatf("%s: list read at L1 + %h of %0d beats %0d cycles after be_cmd", what, prp_reads[r].addr - l1,
                     prp_reads[r].beats, longint'(prp_reads[r].cycle) - longint'(taken_at)));

    // Requests of 16 KiB in offset order, one a cycle as far as the FTL's buffer allows
    release_at = cycle;
    requests = (c.total + ChainReqBytes - 1) / ChainReqBytes;
    chain_open = 0;
    for (int unsigned i = 0; i < requests; i++) begin
      chain_open++;
      fork
        automatic int unsigned n = i;
        automatic int unsigned len = (c.total - i * ChainReqBytes < ChainReqBytes) ? c.total - i * ChainReqBytes :
            ChainReqBytes;
        automatic int t = tag;
        begin
          bit ok;
          repeat (n) @(posedge clk_i);
          u_ftl.run_piece(u_ftl.held[t], n * ChainReqBytes, len, n, ok);
          chain_open--;
        end
      join_none
    end
    while (chain_open != 0) @(posedge clk_i);
    for (int i = 0; i < requests; i++) begin
      int k;
      k = (tag << 12) | (gen << 8) | i;
      if (!prp_done.exists(k)) fail($sformatf("%s: no be_done for the request at offset %0d", what, i * ChainReqBytes));
      else if (prp_done[k] != DoneOk)
        fail($sformatf("%s: request at offset %0d ended with be_done status %0d", what, i * ChainReqBytes, prp_done[k]));
    end
    u_ftl.manual_complete(tag);
    wait_cmd(c);
    if (c.done && c.status != StOk) fail($sformatf("%s: completed with %s", what, st_str(c.status)));

    // Every list read inside the list, each needed qword read
    prp_count_reads(c, release_at, missing, twice, late, first_missing);
    if (missing != 0) fail($sformatf("%s: %0d list qwords never read, first at %h", what, missing, first_missing));
    if (twice != 0) note($sformatf("%s: %0d list qwords read more than once", what, twice));
    prp_check_bounds(what);
    chain_watch = 0;
    prp_need.delete(c.key());
  endtask

  task automatic t_prp_list_ahead_chain();
    int unsigned ahead[4] = '{1, 2, 3, 5};
    int unsigned nlb[$];
    int nsid;
    power_on();
    ctrl_enable(0, 6, 4, 8);
    pair(1, 16);
    nsid = 1;
    if (PiEn) begin
      // 4 KiB blocks without VALID, so the NSID resolves to no format
      nsid = 9;
      ns_format(nsid, fmt_word(4096, 0, 0, 0, 0, 0));
      ns_format_check(nsid, "format entry without VALID");
    end
    // NLB 23, and the NLB whose hint ends on the chain pointer's slot (8 blocks a page)
    foreach (ahead[i]) begin
      nlb.delete();
      nlb.push_back(23);
      if (8 * (ahead[i] + 2) - 1 != 23) nlb.push_back(8 * (ahead[i] + 2) - 1);
      foreach (nlb[j]) begin
        prp_chain_case(0, nlb[j], ahead[i], nsid);
        prp_chain_case(1, nlb[j], ahead[i], nsid);
      end
    end
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  task automatic run_test_prp(string name, output bit found);
    found = 1'b1;
    case (name)
      "prp_list_ahead": fork t_prp_list_ahead(); join
      "prp_list_ahead_many": fork t_prp_list_ahead_many(); join
      "prp_list_ahead_err": fork t_prp_list_ahead_err(); join
      "prp_list_ahead_chain": fork t_prp_list_ahead_chain(); join
      default: found = 1'b0;
    endcase
  endtask
