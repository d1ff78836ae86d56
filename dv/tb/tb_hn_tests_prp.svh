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
    longint unsigned p, a;
    int unsigned first, n, i;
    ent.delete();
    ptr.delete();
    p = page_bytes();
    first = p - c.sqe[32*6+:64] % p;
    n = (c.total <= first) ? 0 : (c.total - first + p - 1) / p;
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
  // DISPATCH
  // ---------------------------------------------------------------------------
  task automatic run_test_prp(string name, output bit found);
    found = 1'b1;
    case (name)
      "prp_list_ahead": fork t_prp_list_ahead(); join
      "prp_list_ahead_many": fork t_prp_list_ahead_many(); join
      "prp_list_ahead_err": fork t_prp_list_ahead_err(); join
      default: found = 1'b0;
    endcase
  endtask
