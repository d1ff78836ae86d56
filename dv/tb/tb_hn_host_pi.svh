  // ---------------------------------------------------------------------------
  // NAMESPACE FORMAT TABLE
  // ---------------------------------------------------------------------------
  // One table write through firmware. pslverr must follow the rule, and the reference keeps
  // the value the rule gives, whatever the design answered.
  task automatic ns_format(input int nsid, input logic [31:0] w, input logic [3:0] strb = 4'hF);
    logic [31:0] old, want;
    bit err, refuse, mapped;
    mapped = PiEn && nsid >= 1 && nsid <= NumNsFormats;
    old = ns_fmt_reg.exists(nsid) ? ns_fmt_reg[nsid] : '0;
    want = ns_fmt_merge(old, w, strb);
    refuse = !mapped || ns_fmt_refused(want);
    u_fw.ns_fmt_write(nsid, w, strb, err);
    if (err != refuse)
      fail($sformatf("ApbNsFmt NSID %0d write %h strobes %b: pslverr %0d, expected %0d (entry %h, would be %h)", nsid,
                     w, strb, err, refuse, old, want));
    if (mapped && !refuse) ns_fmt_reg[nsid] = want;
    if (mapped && refuse) cover_hit("ns_fmt_refused");
  endtask

  task automatic ns_format_check(input int nsid, input string what);
    logic [31:0] rd, want;
    bit err, mapped;
    mapped = PiEn && nsid >= 1 && nsid <= NumNsFormats;
    want = (mapped && ns_fmt_reg.exists(nsid)) ? ns_fmt_reg[nsid] : '0;
    u_fw.ns_fmt_read(nsid, rd, err);
    if (err != !mapped) fail($sformatf("%s: ApbNsFmt NSID %0d read pslverr %0d", what, nsid, err));
    if (rd != want) fail($sformatf("%s: ApbNsFmt NSID %0d reads %h, expected %h", what, nsid, rd, want));
  endtask

  // ---------------------------------------------------------------------------
  // COMMANDS WITH PROTECTION INFORMATION
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [7:0] opc;
    int nsid;
    int unsigned nlb;  // zero-based
    bit pract;
    logic [2:0] prchk;
    bit ilbrt_bad;  // ILBRT unequal to SLBA bits 31:0
    logic [15:0] lbat;
    logic [15:0] lbatm;
    logic [1:0] psdt;
    int unsigned mptr_low;  // MPTR bits 1:0
    int unsigned off1;  // PRP1 offset in its page
    int unsigned list_off;
    bit media_err;  // the FTL completes with an error status
  } tb_pi_shape_t;

  function automatic tb_pi_shape_t pi_shape(logic [7:0] opc, int nsid, int unsigned nlb);
    tb_pi_shape_t s;
    s.opc = opc;
    s.nsid = nsid;
    s.nlb = nlb;
    s.pract = 0;
    s.prchk = 3'b111;
    s.ilbrt_bad = 0;
    s.lbat = 16'(urange(0, 16'hFFFE));
    s.lbatm = 16'hFFFF;
    s.psdt = PsdtPrp;
    s.mptr_low = 0;
    s.off1 = 0;
    s.list_off = 0;
    s.media_err = 0;
    return s;
  endfunction

  function automatic tb_pi_shape_t pi_shape_random(logic [7:0] opc, int nsid, int unsigned nlb);
    tb_pi_shape_t s;
    longint unsigned p;
    p = page_bytes();
    s = pi_shape(opc, nsid, nlb);
    s.pract = chance(35);
    s.prchk = 3'(urange(0, 7));
    s.lbatm = chance(20) ? 16'h0 : chance(40) ? 16'hFFFF : 16'(urange(1, 16'hFFFE));
    s.psdt = SglEn ? (chance(55) ? PsdtPrp : chance(75) ? PsdtSglBuf : PsdtSglSeg) : PsdtPrp;
    s.off1 = chance(40) ? 4 * urange(0, p / 4 - 1) : 0;
    s.list_off = chance(30) ? p - 8 * urange(1, 4) : 8 * urange(0, 8);
    s.media_err = chance(4);
    return s;
  endfunction

  // Builds the command and predicts the dispatch checks. Data is laid out by pi_place.
  function automatic tb_cmd pi_new(tb_sq q, tb_pi_shape_t s);
    tb_cmd c;
    tb_pi pi;
    logic [31:0] cdw12;
    tb_status_t ds;
    logic [63:0] mptr;
    c = new();
    c.kind = KindIo;
    c.pi_aware = 1;
    c.to_host = s.opc[1:0] == XferCtrlToHost;
    c.lba = {$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFFF;
    c.has_data = 1;
    pi = new();
    pi.opc = s.opc;
    pi.to_host = c.to_host;
    pi.nlb = s.nlb;
    pi.pract_raw = s.pract;
    pi.prchk_raw = s.prchk;
    pi.ilbrt = s.ilbrt_bad ? c.lba[31:0] ^ (32'h1 << urange(0, 31)) : c.lba[31:0];
    pi.lbat = s.lbat;
    pi.lbatm = s.lbatm;
    pi.dseed = c.to_host ? seed_read(c.lba) : seed_write(c.lba);
    pi.mseed = pi.dseed ^ 64'h4D45_5441;
    pi.mptr = 0;
    c.pi = pi;
    cdw12 = '0;
    cdw12[15:0] = 16'(s.nlb);
    cdw12[29] = s.pract;
    cdw12[28:26] = s.prchk;
    c.sqe = '0;
    c.sqe[7:0] = s.opc;
    c.sqe[15:14] = s.psdt;
    c.sqe[32*1+:32] = 32'(s.nsid);
    mptr = {$urandom, $urandom};
    mptr[1:0] = 2'(s.mptr_low);
    c.sqe[32*4+:64] = mptr;
    c.sqe[32*10+:64] = c.lba;
    c.sqe[32*12+:32] = cdw12;
    if (s.media_err) c.sqe[32*13+24+:8] = 8'hE1;
    c.sqe[32*14+:32] = pi.ilbrt;
    c.sqe[32*15+:32] = {s.lbatm, s.lbat};
    c.fmt_preset = 1;
    c.fmt_allowed.push_back(fmt_resolve(q.qid, s.opc, s.nsid));
    c.prp_off1 = s.off1;
    c.prp_list_off = s.list_off;

    // Dispatch checks
    ds = StOk;
    if (s.psdt == 2'b11 || (s.psdt != PsdtPrp && !SglEn)) ds = st(SctGeneric, ScInvalidField);
    else begin
      ds = pi_dispatch_status(q.qid, c.sqe);
      if (ds == st(SctCmdSpecific, ScInvalidProtInfo)) c.pi_why = s.opc;
      else if (ds != StOk) c.pi_why = (s.psdt == PsdtSglSeg) ? 2 : 1;
    end
    if (ds != StOk) begin
      c.kind = KindDispatchFail;
      c.has_data = 0;
      c.ok_status.push_back(ds);
    end else c.ok_status.push_back(s.media_err ? st(SctMediaError, 8'h81) : StOk);
    return c;
  endfunction

  // PRPs over the command's host bytes, as io_cmd lays them out
  function automatic void pi_prp(tb_cmd c, int unsigned hbytes, int unsigned off1, int unsigned list_off, int owner,
                                 output logic [63:0] prp1, output logic [63:0] prp2);
    longint unsigned p, a, first;
    longint unsigned pages[$];
    int unsigned left, n;
    p = page_bytes();
    a = mem.alloc(p, p);
    c.alloc_base.push_back(a);
    c.alloc_len.push_back(p);
    prp1 = a + off1;
    first = p - off1;
    n = (hbytes <= first) ? hbytes : first;
    c.seg_addr.push_back(prp1);
    c.seg_len.push_back(n);
    left = hbytes - n;
    while (left > 0) begin
      a = mem.alloc(p, p);
      c.alloc_base.push_back(a);
      c.alloc_len.push_back(p);
      pages.push_back(a);
      n = (left < p) ? left : p;
      c.seg_addr.push_back(a);
      c.seg_len.push_back(n);
      left -= n;
    end
    if (pages.size() == 0) prp2 = {$urandom, $urandom} & ~64'h3;
    else if (pages.size() == 1) prp2 = pages[0];
    else begin
      prp2 = build_list(pages, list_off, RgnList, owner, c);
      cover_hit("pi_prp_list");
    end
    if (off1 != 0) cover_hit("prp1_offset");
  endfunction

  // Data Blocks over the host bytes, in SGL1 alone, one Last Segment, or a Segment and a Last Segment
  function automatic logic [127:0] pi_sgl(tb_cmd c, int unsigned hbytes, int owner);
    int unsigned cuts[$], at;
    logic [127:0] descs[$], head[$], tail[$];
    longint unsigned x, y;
    int n;
    n = urange(1, 5);
    if (hbytes < 64) n = 1;
    for (int i = 0; i < n - 1; i++) cuts.push_back(4 * urange(1, hbytes / 4 - 1));
    cuts.push_back(hbytes);
    cuts.sort();
    at = 0;
    foreach (cuts[i]) begin
      longint unsigned a;
      int unsigned len;
      if (cuts[i] <= at) continue;
      len = cuts[i] - at;
      a = mem.alloc(len + 8192, 4096);
      c.alloc_base.push_back(a);
      c.alloc_len.push_back(len + 8192);
      a += 4 * urange(0, 1023);
      c.seg_addr.push_back(a);
      c.seg_len.push_back(len);
      c.seg_off.push_back(at);
      descs.push_back(sgl_desc(SglDataBlock, a, len));
      at = cuts[i];
    end
    if (descs.size() == 1) return descs[0];
    cover_hit("pi_sgl_segments");
    if (descs.size() == 2 || chance(50)) begin
      x = sgl_segment(c, owner, descs);
      return sgl_desc(SglLastSegment, x, 16 * descs.size());
    end
    foreach (descs[i]) begin
      if (i < descs.size() / 2) head.push_back(descs[i]);
      else tail.push_back(descs[i]);
    end
    y = sgl_segment(c, owner, tail);
    head.push_back(sgl_desc(SglLastSegment, y, 16 * tail.size()));
    x = sgl_segment(c, owner, head);
    return sgl_desc(SglSegment, x, 16 * head.size());
  endfunction

  function automatic longint unsigned pi_poison(tb_cmd c);
    return c.pi.dseed ^ 64'h504F_4953;
  endfunction

  // Host bytes of one format: data, or data and metadata interleaved, and the separate run.
  // Only the bytes that format moves are written.
  function automatic void pi_fill(tb_cmd c, tb_pi pv);
    int unsigned hbytes;
    hbytes = pv.host_of(pv.total());
    foreach (c.seg_addr[i]) begin
      int unsigned off;
      longint unsigned a, last;
      off = data_offset(c, i);
      if (off >= hbytes) continue;
      a = c.seg_addr[i];
      last = c.seg_addr[i] + ((off + c.seg_len[i] > hbytes) ? hbytes - off : c.seg_len[i]);
      while (a < last) begin
        logic [255:0] d;
        d = mem.get_line(a >> 5);
        do begin
          d[8*(a%32)+:8] = pv.host_byte(off + int'(a - c.seg_addr[i]));
          a++;
        end while (a % 32 != 0 && a < last);
        mem.line[(a-1)>>5] = d;
      end
    end
    if (pv.md && !pv.ext && pv.xfer_md)
      for (int unsigned y = 0; y < pv.nblk * pv.m; y++) mem.wr8(c.meta_addr + y, pv.host_meta_byte(y));
  endfunction

  // Lays out the data for every format the command may take. Their host byte counts must fall
  // in the same PRP case, which the tests that allow two formats make sure of.
  function automatic void pi_place(tb_cmd c, int owner);
    int unsigned hbytes, mbytes, mptr_low;
    logic [63:0] prp1, prp2;
    tb_pi views[$];
    if (c.kind != KindIo) return;
    mptr_low = c.sqe[32*4+:2];
    hbytes = 0;
    mbytes = 0;
    foreach (c.fmt_allowed[i]) begin
      tb_pi pv;
      pv = c.pi.with_fmt(c.fmt_allowed[i]);
      views.push_back(pv);
      if (pv.host_of(pv.total()) > hbytes) hbytes = pv.host_of(pv.total());
      if (pv.md && !pv.ext && pv.xfer_md && pv.nblk * pv.m > mbytes) mbytes = pv.nblk * pv.m;
    end
    c.total = hbytes;

    // Data pointers
    if (c.sqe[15:14] == PsdtPrp) begin
      pi_prp(c, hbytes, c.prp_off1, c.prp_list_off, owner, prp1, prp2);
      c.sqe[32*6+:64] = prp1;
      c.sqe[32*8+:64] = prp2;
    end else c.sqe[32*6+:128] = pi_sgl(c, (c.sgl_bytes != 0) ? c.sgl_bytes : hbytes, owner);
    foreach (c.seg_addr[i]) mem.grant(c.seg_addr[i], c.seg_len[i], RgnData, owner, !c.to_host, c.to_host);

    // Separate metadata, dword aligned unless the shape asks otherwise
    if (mbytes != 0) begin
      longint unsigned a;
      a = mem.alloc(mbytes + 4096, 4096);
      c.alloc_base.push_back(a);
      c.alloc_len.push_back(mbytes + 4096);
      c.meta_addr = a + ((c.meta_off >= 0) ? c.meta_off : 4 * urange(0, 1023) + mptr_low);
      c.meta_len = mbytes;
      c.sqe[32*4+:64] = c.meta_addr;
      mem.grant(c.meta_addr, mbytes, RgnData, owner, !c.to_host, c.to_host);
    end
    c.pi.mptr = c.sqe[32*4+:64];

    // The host's blocks for a write, a pattern that a read must replace
    if (c.to_host) begin
      foreach (c.seg_addr[i]) mem.fill_pat(c.seg_addr[i], c.seg_len[i], pi_poison(c), data_offset(c, i));
      if (mbytes != 0) mem.fill_pat(c.meta_addr, mbytes, pi_poison(c) ^ 64'h1, 0);
    end else foreach (views[i]) pi_fill(c, views[i]);
  endfunction

  task automatic pi_submit(tb_sq q, tb_cmd c, bit ring = 1);
    int key;
    while (q.space() == 0) @(posedge clk_i);
    key = (q.qid << 16) | q.next_cid;
    pi_place(c, key);
    submit(q, c, ring);
    if (c.key() != key) fail("tb: CID changed between data placement and submit");
  endtask

  // Builds, places and submits in one step
  task automatic pi_io(input tb_sq q, input tb_pi_shape_t s, output tb_cmd c, input bit ring = 1);
    c = pi_new(q, s);
    pi_submit(q, c, ring);
  endtask

  // ---------------------------------------------------------------------------
  // READ DATA IN HOST MEMORY
  // ---------------------------------------------------------------------------
  // Host bytes h0 to h1 of the data pointers against the blocks, or against the pattern left
  // before the command when nothing may have moved
  function automatic bit pi_cmp_data(tb_cmd c, tb_pi pv, int unsigned h0, int unsigned h1, bit moved, string what);
    foreach (c.seg_addr[i]) begin
      int unsigned so, lo, hi;
      so = data_offset(c, i);
      lo = (so > h0) ? so : h0;
      hi = (so + c.seg_len[i] < h1) ? so + c.seg_len[i] : h1;
      for (int unsigned x = lo; x < hi; x++) begin
        byte unsigned got, want;
        got = mem.rd8(c.seg_addr[i] + (x - so));
        want = moved ? pv.host_byte(x) : pat_byte(pi_poison(c), x);
        if (got != want) begin
          fail($sformatf("SQ %0d CID %0d %s: host byte %0d is %h, expected %h%s", c.sqid, c.cid, what, x, got, want,
                         moved ? "" : " (nothing may move)"));
          return 0;
        end
      end
    end
    return 1;
  endfunction

  function automatic bit pi_cmp_meta(tb_cmd c, tb_pi pv, int unsigned y0, int unsigned y1, bit moved, string what);
    for (int unsigned y = y0; y < y1; y++) begin
      byte unsigned got, want;
      got = mem.rd8(c.meta_addr + y);
      want = moved ? pv.host_meta_byte(y) : pat_byte(pi_poison(c) ^ 64'h1, y);
      if (got != want) begin
        fail($sformatf("SQ %0d CID %0d %s: metadata byte %0d at MPTR is %h, expected %h%s", c.sqid, c.cid, what, y, got,
                       want, moved ? "" : " (nothing may move)"));
        return 0;
      end
    end
    return 1;
  endfunction

  // Every DATA request of a read, with its blocks in host memory when it ended DoneOk and
  // nothing moved when it ended with a transfer error
  function automatic void pi_check_read(tb_cmd c);
    tb_pi pv;
    pv = c.pi_used;
    if (pv == null) return;
    foreach (c.req_off[i]) begin
      int unsigned off, len;
      bit moved;
      string what;
      off = c.req_off[i];
      len = c.req_len[i];
      if (c.req_done[i] == DoneOk) moved = 1;
      else if (c.req_done[i] == DoneXferErr && !c.data_err_ok) moved = 0;
      else continue;
      what = $sformatf("%s read, request at %0d of %0d bytes", fmt_str(pv.fmt), off, len);
      if (!pi_cmp_data(c, pv, pv.host_of(off), pv.host_of(off + len), moved, what)) return;
      if (pv.md && !pv.ext && pv.xfer_md)
        if (!pi_cmp_meta(c, pv, (off / pv.d) * pv.m, ((off + len) / pv.d) * pv.m, moved, what)) return;
    end
  endfunction

  function automatic void pi_cover_dispatch(tb_cmd c);
    tb_pi_cov_t v;
    v = pi_cov_blank(PiCovDispatch);
    v.sc = c.ok_status[0][7:0];
    v.why = c.pi_why;
    v.to_host = c.to_host;
    pi_cover(v);
    cover_hit($sformatf("pi_dispatch_%02h", c.pi_why));
  endfunction
