package tb_hn_pkg;
  import hn_pkg::*;

  // ---------------------------------------------------------------------------
  // RUN STATE
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned errors;
  string test_name = "none";
  string step_name = "start";

  // Function the host driver acts as, and the queue and vector counts of that function
  int host_fn;
  int unsigned host_num_ioq = NumIoQueues;  // I/O queues the function may have
  int unsigned host_num_vec = NumVectors;

  function automatic void step(string s);
    step_name = s;
    $display("[%0d] step: %s", cycle, s);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "FAIL %s: too many errors", test_name);
  endfunction

  function automatic void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // Cover points, printed at the end of every test
  int unsigned covered[string];

  function automatic void cover_hit(string name);
    if (!covered.exists(name)) covered[name] = 0;
    covered[name]++;
  endfunction

  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // STATUS HELPERS
  // ---------------------------------------------------------------------------
  typedef logic [14:0] tb_status_t;  // DNR, More, CRD, SCT, SC as in the CQ entry

  function automatic tb_status_t st(logic [2:0] sct, logic [7:0] sc);
    return tb_status_t'(hn_status(sct, sc));
  endfunction

  localparam tb_status_t StOk = 15'h0;

  function automatic string st_str(tb_status_t s);
    return $sformatf("%0h/%02h%s", s[10:8], s[7:0], s[14] ? " dnr" : "");
  endfunction

  // ---------------------------------------------------------------------------
  // DATA PATTERNS
  // ---------------------------------------------------------------------------
  // Host data for writes and FTL data for reads differ, so a copy in the wrong direction shows.
  function automatic logic [31:0] mix32(longint unsigned x);
    longint unsigned z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return z[31:0];
  endfunction

  function automatic byte unsigned pat_byte(longint unsigned seed, int unsigned offset);
    logic [31:0] w;
    w = mix32(seed ^ (longint'(offset >> 2) << 20));
    return w[8*(offset%4)+:8];
  endfunction

  function automatic longint unsigned seed_read(longint unsigned lba);
    return (lba << 8) ^ 64'h5244;
  endfunction

  function automatic longint unsigned seed_write(longint unsigned lba);
    return (lba << 8) ^ 64'h5752;
  endfunction

  localparam int unsigned LbaBytes = 512;

  // ---------------------------------------------------------------------------
  // HOST MEMORY
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RgnNone  = 3'd0,
    RgnSq    = 3'd1,
    RgnCq    = 3'd2,
    RgnData  = 3'd3,
    RgnList  = 3'd4,  // data PRP list
    RgnQList = 3'd5   // queue PRP list
  } tb_rgn_e;

  typedef struct {
    tb_rgn_e kind;
    int      owner;  // queue number, or command key for data and lists
    int      qoff;  // queue byte offset of the line
    bit [31:0] rd;
    bit [31:0] wr;
    bit      err;  // answer SLVERR
  } tb_perm_t;

  class tb_mem;
    logic [255:0] line[longint unsigned];
    tb_perm_t perm[longint unsigned];
    bit used_frame[longint unsigned];  // 4 KiB frames handed out
    int page_fn[longint unsigned];  // function owning a 4 KiB frame, the PF when absent

    function int fn_of(longint unsigned a);
      if (page_fn.exists(a >> 12)) return page_fn[a>>12];
      return 0;
    endfunction

    function logic [255:0] get_line(longint unsigned l);
      if (line.exists(l)) return line[l];
      return {mix32(l), mix32(l + 1), mix32(l + 2), mix32(l + 3), mix32(l + 4), mix32(l + 5),
              mix32(l + 6), mix32(l + 7)};
    endfunction

    function byte unsigned rd8(longint unsigned a);
      logic [255:0] d;
      d = get_line(a >> 5);
      return d[8*(a%32)+:8];
    endfunction

    function void wr8(longint unsigned a, byte unsigned v);
      logic [255:0] d;
      d = get_line(a >> 5);
      d[8*(a%32)+:8] = v;
      line[a>>5] = d;
    endfunction

    function logic [31:0] rd32(longint unsigned a);
      return {rd8(a + 3), rd8(a + 2), rd8(a + 1), rd8(a)};
    endfunction

    function void wr32(longint unsigned a, logic [31:0] v);
      for (int i = 0; i < 4; i++) wr8(a + i, v[8*i+:8]);
    endfunction

    function logic [63:0] rd64(longint unsigned a);
      return {rd32(a + 4), rd32(a)};
    endfunction

    function void wr64(longint unsigned a, logic [63:0] v);
      wr32(a, v[31:0]);
      wr32(a + 4, v[63:32]);
    endfunction

    // Permissions, byte exact
    function void grant(longint unsigned base, longint unsigned len, tb_rgn_e kind, int owner,
                        bit rd, bit wr, longint unsigned qoff = 0);
      longint unsigned a, l;
      a = base;
      while (a < base + len) begin
        tb_perm_t p;
        l = a >> 5;
        if (perm.exists(l)) p = perm[l];
        else begin
          p.kind = RgnNone;
          p.rd = '0;
          p.wr = '0;
          p.err = 0;
          p.owner = 0;
          p.qoff = 0;
        end
        if (p.kind != RgnNone && p.kind != kind && (p.rd | p.wr) != 0)
          fail($sformatf("tb: line %h given to two kinds", l << 5));
        p.kind = kind;
        p.owner = owner;
        p.qoff = int'(qoff + (l << 5) - base);  // queue memory is line aligned
        do begin
          if (rd) p.rd[a%32] = 1'b1;
          if (wr) p.wr[a%32] = 1'b1;
          a++;
        end while (a % 32 != 0 && a < base + len);
        perm[l] = p;
      end
    endfunction

    function void revoke(longint unsigned base, longint unsigned len);
      for (longint unsigned a = base; a < base + len; a++) begin
        if (perm.exists(a >> 5)) begin
          perm[a>>5].rd[a%32] = 1'b0;
          perm[a>>5].wr[a%32] = 1'b0;
          if (perm[a>>5].rd == 0 && perm[a>>5].wr == 0 && !perm[a>>5].err) perm.delete(a >> 5);
        end
      end
    endfunction

    function void set_err(longint unsigned base, longint unsigned len, bit on);
      for (longint unsigned l = base >> 5; l <= (base + len - 1) >> 5; l++) begin
        if (!perm.exists(l)) begin
          tb_perm_t p;
          p.kind = RgnNone;
          p.rd = '0;
          p.wr = '0;
          p.owner = 0;
          p.qoff = 0;
          p.err = on;
          perm[l] = p;
        end else perm[l].err = on;
      end
    endfunction

    function bit is_err(longint unsigned a);
      return perm.exists(a >> 5) && perm[a>>5].err;
    endfunction

    // Patterns by line, so large transfers stay quick
    function void fill_pat(longint unsigned addr, int unsigned len, longint unsigned seed, int unsigned off0);
      longint unsigned a;
      a = addr;
      while (a < addr + len) begin
        logic [255:0] d;
        d = get_line(a >> 5);
        do begin
          d[8*(a%32)+:8] = pat_byte(seed, off0 + int'(a - addr));
          a++;
        end while (a % 32 != 0 && a < addr + len);
        line[(a-1)>>5] = d;
      end
    endfunction

    // Index of the first byte that differs, or -1
    function int check_pat(longint unsigned addr, int unsigned len, longint unsigned seed, int unsigned off0);
      for (longint unsigned a = addr; a < addr + len; a++) begin
        if (rd8(a) != pat_byte(seed, off0 + int'(a - addr))) return int'(a - addr);
      end
      return -1;
    endfunction

    // Page allocator: scattered, above and below 4 GiB
    function longint unsigned alloc(longint unsigned bytes, longint unsigned align = 4096);
      longint unsigned base, frames;
      bit clash;
      if (align < 4096) align = 4096;
      frames = (bytes + 4095) / 4096;
      for (int tries = 0; tries < 1000; tries++) begin
        base = {$urandom, $urandom} % (64'h1_0000_0000_0000 >> 1);
        if (chance(30)) base = base % 64'h1_0000_0000;
        base = base & ~(align - 1);
        if (base < 64'h10_0000) continue;
        clash = 0;
        for (longint unsigned f = 0; f < frames; f++)
          if (used_frame.exists((base >> 12) + f)) clash = 1;
        if (clash) continue;
        for (longint unsigned f = 0; f < frames; f++) begin
          used_frame[(base>>12)+f] = 1;
          if (host_fn != 0) page_fn[(base>>12)+f] = host_fn;
        end
        return base;
      end
      $fatal(1, "tb: host memory allocator gave up");
    endfunction

    function void free(longint unsigned base, longint unsigned bytes);
      longint unsigned frames;
      frames = (bytes + 4095) / 4096;
      for (longint unsigned f = 0; f < frames; f++) begin
        used_frame.delete((base >> 12) + f);
        page_fn.delete((base >> 12) + f);
      end
      revoke(base, bytes);
    endfunction
  endclass

  tb_mem mem = new();

  // ---------------------------------------------------------------------------
  // CONTROLLER SETTINGS SEEN BY THE HOST
  // ---------------------------------------------------------------------------
  int unsigned cc_mps;
  int unsigned cc_iosqes;
  int unsigned cc_iocqes;
  int unsigned cc_ams;

  function automatic longint unsigned page_bytes();
    return 64'd4096 << cc_mps;
  endfunction

  // ---------------------------------------------------------------------------
  // END-TO-END DATA PROTECTION
  // ---------------------------------------------------------------------------
  localparam logic [31:0] NsFmtDefined = 32'h0003_31F7;  // VALID, LBADS, MS, PIT, PIF, EXT

  // Namespace format table as the reference holds it, by NSID, in the APB word layout
  logic [31:0] ns_fmt_reg[int];

  function automatic hn_ns_fmt_t fmt_of_word(logic [31:0] w);
    hn_ns_fmt_t f;
    f.valid = w[0];
    f.lbads = w[2:1];
    f.md_units = w[8:4];
    f.pi_type = w[13:12];
    f.pi_first = w[16];
    f.ext = w[17];
    return f;
  endfunction

  function automatic logic [31:0] word_of_fmt(hn_ns_fmt_t f);
    logic [31:0] w;
    w = '0;
    w[0] = f.valid;
    w[2:1] = f.lbads;
    w[8:4] = f.md_units;
    w[13:12] = f.pi_type;
    w[16] = f.pi_first;
    w[17] = f.ext;
    return w;
  endfunction

  // A format word from data bytes, metadata bytes, PI type, PI first and extended
  function automatic logic [31:0] fmt_word(int unsigned d, int unsigned m, int unsigned pit, bit pif, bit ext,
                                           bit valid = 1);
    logic [31:0] w;
    w = '0;
    w[0] = valid;
    w[2:1] = (d == 512) ? 2'd0 : (d == 1024) ? 2'd1 : (d == 2048) ? 2'd2 : 2'd3;
    w[8:4] = 5'(m / 8);
    w[13:12] = 2'(pit);
    w[16] = pif;
    w[17] = ext;
    return w;
  endfunction

  function automatic string fmt_str(hn_ns_fmt_t f);
    if (!f.valid) return "none";
    return $sformatf("%0d+%0d type %0d %s %s", 512 << f.lbads, 8 * f.md_units, f.pi_type,
                     f.pi_first ? "first" : "last", f.ext ? "extended" : "separate");
  endfunction

  // Value a write leaves, before the refusal rule
  function automatic logic [31:0] ns_fmt_merge(logic [31:0] old, logic [31:0] wdata, logic [3:0] strb);
    logic [31:0] w;
    w = old;
    for (int b = 0; b < 4; b++) if (strb[b]) w[8*b+:8] = wdata[8*b+:8];
    return w & NsFmtDefined;
  endfunction

  function automatic bit ns_fmt_refused(logic [31:0] w);
    return w[8:4] > MdUnitMax || (w[13:12] != 0 && w[8:4] == 0);
  endfunction

  // Format a command resolves to at release
  function automatic hn_ns_fmt_t fmt_resolve(int sqid, logic [7:0] opc, logic [31:0] nsid);
    hn_ns_fmt_t f;
    f = '0;
    if (!PiEn || sqid == 0) return f;
    if (!(opc inside {NvmWrite, NvmRead, NvmCompare})) return f;
    if (nsid < 1 || nsid > NumNsFormats || !ns_fmt_reg.exists(int'(nsid))) return f;
    f = fmt_of_word(ns_fmt_reg[int'(nsid)]);
    if (!f.valid) f = '0;
    return f;
  endfunction

  // Dispatch checks 5 and 6, which follow the four older ones. StOk when both pass.
  function automatic logic [14:0] pi_dispatch_status(int sqid, logic [511:0] sqe);
    logic [7:0] opc;
    hn_ns_fmt_t ent, f;
    logic [31:0] nsid, cdw12;
    bit pract;
    opc = sqe[7:0];
    nsid = sqe[32*1+:32];
    cdw12 = sqe[32*12+:32];
    if (!PiEn || sqid == 0) return 15'h0;
    ent = '0;
    if (nsid >= 1 && nsid <= NumNsFormats && ns_fmt_reg.exists(int'(nsid))) ent = fmt_of_word(ns_fmt_reg[int'(nsid)]);
    if ((opc inside {NvmRead, NvmWrite, NvmCompare, NvmWriteZeroes, NvmVerify}) && ent.valid && ent.pi_type == 1 &&
        cdw12[26] && sqe[32*14+:32] != sqe[32*10+:32])
      return 15'(hn_status(SctCmdSpecific, ScInvalidProtInfo));
    f = fmt_resolve(sqid, opc, nsid);
    pract = cdw12[29] && f.pi_type != 0;
    if (f.valid && f.md_units != 0 && !f.ext && !(pract && f.md_units == 1) &&
        (sqe[32*4+:2] != 2'b00 || sqe[15:14] == PsdtSglSeg))
      return 15'(hn_status(SctGeneric, ScInvalidField));
    return 15'h0;
  endfunction

  // Guard CRC-16 with polynomial 8BB7h, bit by bit, most significant bit of each byte first
  function automatic logic [15:0] crc16_byte(logic [15:0] crc, byte unsigned b);
    crc = crc ^ {b, 8'h00};
    for (int i = 0; i < 8; i++) crc = crc[15] ? ((crc << 1) ^ PiCrcPoly) : (crc << 1);
    return crc;
  endfunction

  function automatic logic [15:0] crc16_str(string s);
    logic [15:0] crc;
    crc = 16'h0;
    for (int i = 0; i < s.len(); i++) crc = crc16_byte(crc, s[i]);
    return crc;
  endfunction

  // CRC of a pattern run, kept, because long runs repeat across commands
  logic [15:0] crc_memo[logic [127:0]];

  function automatic logic [15:0] crc16_pat(longint unsigned seed, int unsigned off0, int unsigned len);
    logic [127:0] key;
    logic [15:0] crc;
    key = {64'(seed), 32'(off0), 32'(len)};
    if (crc_memo.exists(key)) return crc_memo[key];
    crc = 16'h0;
    for (int unsigned i = 0; i < len; i++) crc = crc16_byte(crc, pat_byte(seed, off0 + i));
    crc_memo[key] = crc;
    return crc;
  endfunction

  // Fault plan of one block, bit per check
  localparam int unsigned PiFaultGuard = 1;
  localparam int unsigned PiFaultApp = 2;
  localparam int unsigned PiFaultRef = 4;

  // Escape values planned on a block
  localparam int unsigned PiEscApp = 1;  // application tag FFFFh
  localparam int unsigned PiEscBoth = 2;  // and reference tag FFFFFFFFh
  localparam int unsigned PiEscRef = 3;  // reference tag FFFFFFFFh alone

  // One command's protection fields and content plan, viewed through one namespace format.
  // The host uses it for what it writes and expects, the FTL for what it fills and expects.
  class tb_pi;
    // Command fields
    logic [7:0] opc;
    bit to_host;
    int unsigned nlb;  // zero-based
    bit pract_raw;
    logic [2:0] prchk_raw;
    logic [31:0] ilbrt;
    logic [15:0] lbat;
    logic [15:0] lbatm;
    longint unsigned mptr;
    longint unsigned dseed;  // data pattern
    longint unsigned mseed;  // metadata bytes outside the PI

    // Content plan, by block of the command
    int unsigned fault[int];
    int unsigned escape[int];

    // Format applied
    hn_ns_fmt_t fmt;
    int unsigned d;
    int unsigned m;
    int unsigned nblk;
    int unsigned pit;
    bit pif;
    bit ext;
    bit md;  // has metadata
    bit xfer_md;  // metadata transferred
    bit pract;
    logic [2:0] prchk;
    byte unsigned meta_q[int][$];

    function void apply(hn_ns_fmt_t f);
      fmt = f;
      d = f.valid ? (512 << f.lbads) : LbaBytes;
      m = f.valid ? 8 * f.md_units : 0;
      md = m != 0;
      pit = md ? f.pi_type : 0;
      pif = f.pi_first;
      ext = f.ext;
      pract = md && pit != 0 && pract_raw;
      prchk = (md && pit != 0) ? prchk_raw : 3'b000;
      xfer_md = md && !(pract && m == 8);
      nblk = nlb + 1;
      meta_q.delete();
    endfunction

    function tb_pi with_fmt(hn_ns_fmt_t f);
      tb_pi p;
      p = new();
      p.opc = opc;
      p.to_host = to_host;
      p.nlb = nlb;
      p.pract_raw = pract_raw;
      p.prchk_raw = prchk_raw;
      p.ilbrt = ilbrt;
      p.lbat = lbat;
      p.lbatm = lbatm;
      p.mptr = mptr;
      p.dseed = dseed;
      p.mseed = mseed;
      p.fault = fault;
      p.escape = escape;
      p.apply(f);
      return p;
    endfunction

    // Bytes of the command in the host's and the buffer's view
    function int unsigned total();
      return nblk * d;
    endfunction

    function int unsigned host_of(int unsigned x);
      if (md && ext && xfer_md) return (x / d) * (d + m);
      return x;
    endfunction

    function int unsigned buf_of(int unsigned len);
      return (len / d) * (d + m);
    endfunction

    // A DATA request gets a pass, and checks in it
    function bit has_pass();
      return md && pit != 0 && (prchk != 0 || (pract && !to_host));
    endfunction

    function bit checks();
      return md && pit != 0 && prchk != 0 && (to_host || !pract);
    endfunction

    function int unsigned pi_at();
      return pif ? 0 : m - 8;
    endfunction

    function byte unsigned data_byte(int unsigned k, int unsigned i);
      return pat_byte(dseed, k * d + i);
    endfunction

    // Guard over the block as it should be, data then the metadata ahead of a last-placed PI
    function logic [15:0] true_guard(int unsigned k);
      logic [15:0] g;
      g = crc16_pat(dseed, k * d, d);
      if (!pif && m > 8) for (int unsigned i = 0; i < m - 8; i++) g = crc16_byte(g, pat_byte(mseed, k * m + i));
      return g;
    endfunction

    function logic [15:0] app_tag(int unsigned k);
      logic [15:0] v, free_bits;
      int unsigned e;
      e = escape.exists(k) ? escape[k] : 0;
      if (e == PiEscApp || e == PiEscBoth) return 16'hFFFF;
      free_bits = ~lbatm;
      v = (lbat & lbatm) | (16'(mix32(mseed ^ k ^ 64'hA7)) & free_bits);
      if (fault.exists(k) && (fault[k] & PiFaultApp) && lbatm != 0) begin
        for (int b = 0; b < 16; b++) begin
          if (lbatm[b] && (v ^ (16'h1 << b)) != 16'hFFFF) begin
            v = v ^ (16'h1 << b);
            break;
          end
        end
      end
      if (v == 16'hFFFF && free_bits != 0) begin
        for (int b = 0; b < 16; b++) begin
          if (free_bits[b]) begin
            v[b] = 1'b0;
            break;
          end
        end
      end
      return v;
    endfunction

    function logic [31:0] ref_tag(int unsigned k);
      logic [31:0] v;
      int unsigned e;
      e = escape.exists(k) ? escape[k] : 0;
      if (e == PiEscBoth || e == PiEscRef) return 32'hFFFF_FFFF;
      if (pit == 3) begin
        v = mix32(mseed ^ k ^ 64'h3E);
        if (v == 32'hFFFF_FFFF) v = 32'h0;
      end else v = ilbrt + 32'(k);
      if (fault.exists(k) && (fault[k] & PiFaultRef)) v = v + 32'h1;
      return v;
    endfunction

    // Metadata of block k as its writer lays it out. Without a PI type the PI bytes are patterns too.
    function void meta_of(int unsigned k, output byte unsigned b[$]);
      logic [15:0] g, app;
      logic [31:0] rt;
      int unsigned p0;
      if (meta_q.exists(k)) begin
        b = meta_q[k];
        return;
      end
      b.delete();
      for (int unsigned i = 0; i < m; i++) b.push_back(pat_byte(mseed, k * m + i));
      if (md && pit != 0) begin
        p0 = pi_at();
        g = true_guard(k);
        if (fault.exists(k) && (fault[k] & PiFaultGuard)) g = g ^ (16'h1 << (k % 16));
        app = app_tag(k);
        rt = ref_tag(k);
        b[p0] = g[15:8];
        b[p0+1] = g[7:0];
        b[p0+2] = app[15:8];
        b[p0+3] = app[7:0];
        for (int i = 0; i < 4; i++) b[p0+4+i] = rt[31-8*i-:8];
      end
      meta_q[k] = b;
    endfunction

    function byte unsigned meta_byte(int unsigned k, int unsigned i);
      byte unsigned b[$];
      if (!meta_q.exists(k)) meta_of(k, b);
      return meta_q[k][i];
    endfunction

    // PI the insert writes
    function void insert_of(int unsigned k, output byte unsigned pi[8]);
      logic [15:0] g;
      logic [31:0] rt;
      g = true_guard(k);
      rt = (pit == 3) ? ilbrt : ilbrt + 32'(k);
      pi[0] = g[15:8];
      pi[1] = g[7:0];
      pi[2] = lbat[15:8];
      pi[3] = lbat[7:0];
      for (int i = 0; i < 4; i++) pi[4+i] = rt[31-8*i-:8];
    endfunction

    // Escape a block's PI takes, 0 for none
    function int unsigned escaped(int unsigned k);
      byte unsigned b[$];
      int unsigned p0;
      logic [15:0] app;
      logic [31:0] rt;
      if (!md || pit == 0) return 0;
      meta_of(k, b);
      p0 = pi_at();
      app = {b[p0+2], b[p0+3]};
      rt = {b[p0+4], b[p0+5], b[p0+6], b[p0+7]};
      if ((pit == 1 || pit == 2) && app == 16'hFFFF) return PiEscApp;
      if (pit == 3 && app == 16'hFFFF && rt == 32'hFFFF_FFFF) return PiEscBoth;
      return 0;
    endfunction

    // Check of one block in the specification's order, 0 or the status code
    function logic [7:0] check_block(int unsigned k);
      byte unsigned b[$];
      int unsigned p0;
      logic [15:0] g, app;
      logic [31:0] rt;
      if (!checks() || escaped(k) != 0) return 8'h0;
      meta_of(k, b);
      p0 = pi_at();
      g = {b[p0], b[p0+1]};
      app = {b[p0+2], b[p0+3]};
      rt = {b[p0+4], b[p0+5], b[p0+6], b[p0+7]};
      if (prchk[PrchkGuard] && g != true_guard(k)) return ScGuardCheck;
      if (prchk[PrchkApp] && (app & lbatm) != (lbat & lbatm)) return ScAppTagCheck;
      if (prchk[PrchkRef] && pit != 3 && rt != ilbrt + 32'(k)) return ScRefTagCheck;
      return 8'h0;
    endfunction

    // Index in the request of its first failing block, or -1
    function int first_fail(int unsigned k0, int unsigned n, output logic [7:0] sc);
      sc = 8'h0;
      for (int unsigned j = 0; j < n; j++) begin
        sc = check_block(k0 + j);
        if (sc != 0) return int'(j);
      end
      return -1;
    endfunction

    // Buffer image of a request of n blocks from block k0, as the FTL fills it for a read or
    // as the buffer must hold it after a host-to-controller request ended DoneOk
    function void buf_image(int unsigned k0, int unsigned n, bit landed, output byte unsigned img[$]);
      byte unsigned mb[$], mq[$];
      byte unsigned pi[8];
      img.delete();
      mq.delete();
      for (int unsigned j = 0; j < n; j++) begin
        int unsigned k;
        k = k0 + j;
        for (int unsigned i = 0; i < d; i++) img.push_back(data_byte(k, i));
        if (!md) continue;
        meta_of(k, mb);
        if (landed && pract && pit != 0) begin
          insert_of(k, pi);
          for (int i = 0; i < 8; i++) mb[pi_at()+i] = pi[i];
        end
        if (ext) foreach (mb[i]) img.push_back(mb[i]);
        else foreach (mb[i]) mq.push_back(mb[i]);
      end
      foreach (mq[i]) img.push_back(mq[i]);
    endfunction

    // Host data stream byte at host offset x (data, or data and metadata interleaved)
    function byte unsigned host_byte(int unsigned x);
      int unsigned k, r;
      if (md && ext && xfer_md) begin
        k = x / (d + m);
        r = x % (d + m);
        return (r < d) ? data_byte(k, r) : meta_byte(k, r - d);
      end
      return data_byte(x / d, x % d);
    endfunction

    // Byte y of the separate metadata run at MPTR
    function byte unsigned host_meta_byte(int unsigned y);
      return meta_byte(y / m, y % m);
    endfunction
  endclass

  // Cover samples of the data protection, taken by tb_hn_cover
  typedef enum int {
    PiCovCmd,  // be_cmd with a valid format
    PiCovErr,  // a request failed its check as predicted
    PiCovEscape,  // a block with a fault escaped its checks
    PiCovDispatch,  // a command completed by check 5 or 6
    PiCovReq  // a request with metadata ended DoneOk
  } tb_pi_cov_e;

  typedef struct {
    tb_pi_cov_e kind;
    hn_ns_fmt_t fmt;
    bit pract;
    logic [2:0] prchk;
    bit to_host;
    int unsigned sc;  // 82h to 84h, or dispatch 81h and 02h
    int unsigned pos;  // 0 first, 1 middle, 2 last block of the request
    int unsigned esc;  // PI type of an escape that hid a fault, 4 for type 3 with FFFFh alone
    int unsigned why;  // opcode failing check 5, 1 for MPTR bits or 2 for PSDT 10b in check 6
    bit split;  // the command has more than one request
    bit xfer_md;
  } tb_pi_cov_t;

  tb_pi_cov_t pi_cov_q[$];

  function automatic tb_pi_cov_t pi_cov_blank(tb_pi_cov_e kind);
    tb_pi_cov_t c;
    c.kind = kind;
    c.fmt = '0;
    c.pract = 0;
    c.prchk = 0;
    c.to_host = 0;
    c.sc = 0;
    c.pos = 0;
    c.esc = 0;
    c.why = 0;
    c.split = 0;
    c.xfer_md = 0;
    return c;
  endfunction

  function automatic void pi_cover(tb_pi_cov_t c);
    pi_cov_q.push_back(c);
  endfunction

  // ---------------------------------------------------------------------------
  // COMMANDS AND QUEUES
  // ---------------------------------------------------------------------------
  typedef enum int {
    KindIo,
    KindQm,
    KindIdentify,
    KindFw,
    KindAer,
    KindDispatchFail
  } tb_kind_e;

  class tb_cmd;
    int sqid;
    int cid;
    int cqid;
    int slot;
    longint unsigned slot_pos;  // slot counted from SQ creation, without wrap
    logic [511:0] sqe;
    tb_kind_e kind;
    bit to_host;
    bit has_data;
    int unsigned total;
    longint unsigned lba;
    longint unsigned seg_addr[$];  // data bytes, in command order
    int unsigned seg_len[$];
    int unsigned seg_off[$];  // command offset of each range, when they are not back to back
    longint unsigned alloc_base[$];  // pages to free
    longint unsigned alloc_len[$];
    tb_status_t ok_status[$];  // any of these is correct
    logic [31:0] dw0;
    logic [31:0] dw1;
    bit dw0_any;  // DW0 depends on which status came
    bit fetched;
    bit posted;  // entry write seen
    longint unsigned fetch_cycle;
    longint unsigned post_cycle;
    bit done;
    longint unsigned submit_cycle;
    bit abort_target;
    bit at_ftl;  // taken on be_cmd
    tb_status_t status;  // status of its CQ entry
    longint unsigned qlist[$];  // list pages of a queue being created

    // Namespace format and data protection
    hn_ns_fmt_t fmt_allowed[$];  // be_cmd.fmt may be any of these
    bit fmt_preset;  // set by the test, not at submit
    hn_ns_fmt_t fmt_used;  // as taken on be_cmd
    bit pi_aware;  // built with a protection plan, checked request by request
    tb_pi pi;  // plan, without a format applied
    tb_pi pi_used;  // plan under fmt_used
    bit total_given;  // the FTL moves total bytes, whatever the opcode
    longint unsigned meta_addr;  // separate metadata run laid out at MPTR
    int meta_off = -1;  // MPTR offset from its 4 KiB frame, random when negative
    int unsigned meta_len;
    int unsigned req_off[$];  // DATA requests as they ended, data bytes
    int unsigned req_len[$];
    int req_done[$];
    logic [14:0] req_nvme[$];
    bit err_recorded;  // a DoneXferErr was taken, its status replaces the FTL's
    bit data_err_ok;  // a planned AXI error may move part of a request
    bit ftl_manual;  // the FTL takes it and leaves its DATA requests to the test
    int unsigned split_blocks[$];  // blocks of each DATA request, in command order
    int unsigned piece_bytes;  // buffer bytes a DATA request may take, 0 for the default
    bit split_in_order;  // DATA requests in rising offset order
    int unsigned pi_why;  // dispatch check expected: opcode for check 5, 1 MPTR or 2 PSDT for check 6
    int unsigned prp_off1;  // PRP1 offset and list offset the data is placed with
    int unsigned prp_list_off;
    int unsigned sgl_bytes;  // host bytes the SGL describes, 0 for all of them
    tb_status_t xfer_ok[$];  // statuses a DoneXferErr may carry besides the checks'

    function int key();
      return (sqid << 16) | cid;
    endfunction

    function logic [7:0] opcode();
      return sqe[7:0];
    endfunction
  endclass

  class tb_sq;
    int qid;
    int unsigned size;
    int unsigned es;  // 64 or 128
    bit pc;
    longint unsigned base;
    longint unsigned pages[$];  // PC 0 queue pages
    longint unsigned list_base[$];
    int cqid;
    int qprio;
    int nvmset;
    int unsigned tail;
    int unsigned head;  // last SQHD seen
    longint unsigned tail_pos;  // entries submitted since creation
    longint unsigned head_pos;  // head as a position, without wrap
    longint unsigned sqhd_pos;  // last SQHD seen, as a position
    bit has_sqhd;
    int unsigned fetch_ptr;  // next slot the controller must fetch
    int unsigned db_tail;  // tail as last taken by the doorbell
    int unsigned fetched_total;
    tb_cmd slot_cmd[int];
    int next_cid;
    bit deleting;
    bit live;

    function longint unsigned slot_addr(int unsigned s);
      longint unsigned off;
      off = longint'(s) * es;
      if (pc) return base + off;
      return pages[off/page_bytes()] + off % page_bytes();
    endfunction

    function int unsigned space();
      return size - 1 - ((tail + size - head) % size);
    endfunction
  endclass

  class tb_cq;
    int qid;
    int unsigned size;
    int unsigned es;  // 16 or 32
    bit pc;
    longint unsigned base;
    longint unsigned pages[$];
    longint unsigned list_base[$];
    int vector;
    bit ien;
    bit cmb;  // placed in the controller memory buffer
    int unsigned head;  // host consume position
    bit phase;  // expected phase at head
    int unsigned db_head;  // head as last sent by doorbell
    bit written[int];  // slots holding an unconsumed entry
    bit slot_phase[int];  // phase the next write of the slot must carry
    int unsigned consumed;
    bit live;

    function longint unsigned slot_addr(int unsigned s);
      longint unsigned off;
      off = longint'(s) * es;
      if (pc) return base + off;
      return pages[off/page_bytes()] + off % page_bytes();
    endfunction
  endclass

  tb_sq sqs[int];
  tb_cq cqs[int];
  tb_cmd outstanding[int];  // by key
  int unsigned completed_count;
  bit sqhd_check = 1;  // +SQHD_CHECK=0 reports SQHD faults as notes, for triage only
  int unsigned submitted_count;

  // ---------------------------------------------------------------------------
  // MSI-X TABLE AS PROGRAMMED
  // ---------------------------------------------------------------------------
  logic [63:0] vec_addr[int];
  logic [31:0] vec_data[int];
  bit vec_masked[int];
  int unsigned msix_entries[int];  // CQ entries whose write response returned, by vector
  int unsigned msix_msgs[int];  // messages offered, by vector
  longint unsigned msix_last_offer[int];
  longint unsigned msix_entry_at[int][$];  // write response cycles of entries no message covers yet
  longint unsigned msix_cmb_at[int][$];  // COMPLETE cycles of CMB CQ entries, whose count cycle no port shows
  int unsigned msix_count;

  function automatic int cq_vector_of(int cqid);
    if (!cqs.exists(cqid)) return -1;
    if (!cqs[cqid].ien) return -1;
    return cqs[cqid].vector;
  endfunction

  // ---------------------------------------------------------------------------
  // FIRMWARE EVENTS
  // ---------------------------------------------------------------------------
  logic [7:0] evt_code[$];
  logic [31:0] evt_arg[$];
  logic [4:0] evt_fn[$];  // ApbEvtCode bits 20:16

  // ---------------------------------------------------------------------------
  // FIGURES
  // ---------------------------------------------------------------------------
  longint unsigned first_fetch_cycle;
  bit watch_fetch;
  longint unsigned complete_cycle;
  longint unsigned cq_aw_cycle;
  bit watch_cq_aw;
  longint unsigned r_beats;

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL OF THE ADMIN ENGINE
  // ---------------------------------------------------------------------------
  class tb_ref;
    int unsigned nsqa;
    int unsigned ncqa;
    bit created;
    bit cq_exists[int];
    bit sq_exists[int];
    int sq_cq[int];
    int cq_bound[int];
    int unsigned nvm_sets;
    bit cmb_on;
    longint unsigned cba;
    bit list_err[longint unsigned];  // queue list pages answering SLVERR

    function void reset();
      nsqa = host_num_ioq - 1;
      ncqa = host_num_ioq - 1;
      created = 0;
      cq_exists.delete();
      sq_exists.delete();
      sq_cq.delete();
      cq_bound.delete();
      cq_exists[0] = 1;
      sq_exists[0] = 1;
      cq_bound[0] = 1;
    endfunction

    function new();
      reset();
    endfunction

    function bit in_cmb(longint unsigned a);
      return CmbEn && cmb_on && a >= cba && a < cba + CmbBytes;
    endfunction

    // Queue list entries as the host laid them out, checked in walk order
    function tb_status_t list_status(longint unsigned list_pages[$], int unsigned pages);
      longint unsigned p, e, a;
      int unsigned left, idx, per;
      p = page_bytes();
      per = p / 8;
      left = pages;
      idx = 0;
      a = list_pages[0];
      while (left > 0) begin
        if (list_err.exists(a >> 12) || mem.is_err(a)) return st(SctGeneric, ScDataXferError);
        e = mem.rd64(a);
        if ((a % p) == p - 8 && left > 1) begin
          a = e;
          continue;
        end
        if (e % p != 0) return st(SctGeneric, ScPrpOffsetInvalid);
        if (in_cmb(e)) return st(SctGeneric, ScInvalidCmbUse);
        left--;
        a += 8;
      end
      return StOk;
    endfunction

    function void predict_admin(tb_cmd c, longint unsigned list_pages[$]);
      logic [7:0] opc;
      logic [31:0] cdw10, cdw11, cdw12;
      logic [63:0] prp1;
      int unsigned qid, qsize, cqid, iv, nset;
      bit pc, cmb;
      tb_status_t s;
      int unsigned es, npages;

      opc = c.sqe[7:0];
      cdw10 = c.sqe[32*10+:32];
      cdw11 = c.sqe[32*11+:32];
      cdw12 = c.sqe[32*12+:32];
      prp1 = c.sqe[32*6+:64];
      qid = cdw10[15:0];
      qsize = cdw10[31:16];
      pc = cdw11[0];
      c.dw0 = 0;
      c.dw1 = 0;
      c.ok_status.delete();
      s = StOk;

      if (c.sqe[15:14] != 2'b00) begin
        c.kind = KindDispatchFail;
        c.ok_status.push_back(st(SctGeneric, ScInvalidField));
        return;
      end

      case (opc)
        AdmCreateIoCq: begin
          c.kind = KindQm;
          iv = cdw11[31:16];
          cmb = in_cmb(prp1);
          es = 1 << cc_iocqes;
          npages = ((qsize + 1) * es + page_bytes() - 1) / page_bytes();
          if (cc_iocqes != 4 && cc_iocqes != 5) s = st(SctCmdSpecific, ScInvalidQSize);
          else if (qid == 0) s = st(SctCmdSpecific, ScInvalidQid);
          else if (qid > ncqa + 1) s = st(SctCmdSpecific, ScInvalidQid);
          else if (cq_exists.exists(qid)) s = st(SctCmdSpecific, ScInvalidQid);
          else if (qsize == 0 || qsize > Mqes) s = st(SctCmdSpecific, ScInvalidQSize);
          else if (!pc && CapCqr) s = st(SctGeneric, ScInvalidField);
          else if (cmb && !pc) s = st(SctGeneric, ScInvalidCmbUse);
          else if (cmb && prp1 + (qsize + 1) * es > cba + CmbBytes) s = st(SctGeneric, ScInvalidCmbUse);
          else if (prp1 % page_bytes() != 0) s = st(SctGeneric, ScPrpOffsetInvalid);
          else if (iv >= host_num_vec) s = st(SctCmdSpecific, ScInvalidVector);
          else if (!pc) s = list_status(list_pages, npages);
          if (s == StOk) begin
            cq_exists[qid] = 1;
            cq_bound[qid] = 0;
            created = 1;
          end
        end

        AdmCreateIoSq: begin
          c.kind = KindQm;
          cqid = cdw11[31:16];
          nset = cdw12[15:0];
          cmb = in_cmb(prp1);
          es = 1 << cc_iosqes;
          npages = ((qsize + 1) * es + page_bytes() - 1) / page_bytes();
          if (cc_iosqes != 6 && cc_iosqes != 7) s = st(SctCmdSpecific, ScInvalidQSize);
          else if (qid == 0) s = st(SctCmdSpecific, ScInvalidQid);
          else if (qid > nsqa + 1) s = st(SctCmdSpecific, ScInvalidQid);
          else if (sq_exists.exists(qid)) s = st(SctCmdSpecific, ScInvalidQid);
          else if (qsize == 0 || qsize > Mqes) s = st(SctCmdSpecific, ScInvalidQSize);
          else if (!pc && CapCqr) s = st(SctGeneric, ScInvalidField);
          else if (cmb && !pc) s = st(SctGeneric, ScInvalidCmbUse);
          else if (cmb && prp1 + (qsize + 1) * es > cba + CmbBytes) s = st(SctGeneric, ScInvalidCmbUse);
          else if (prp1 % page_bytes() != 0) s = st(SctGeneric, ScPrpOffsetInvalid);
          else if (cqid == 0) s = st(SctCmdSpecific, ScInvalidQid);
          else if (cqid > ncqa + 1) s = st(SctCmdSpecific, ScInvalidQid);
          else if (!cq_exists.exists(cqid)) s = st(SctCmdSpecific, ScCqInvalid);
          else if (NvmSetEn && nset != 0 && nset > nvm_sets) s = st(SctGeneric, ScInvalidField);
          else if (!pc) s = list_status(list_pages, npages);
          if (s == StOk) begin
            sq_exists[qid] = 1;
            sq_cq[qid] = cqid;
            cq_bound[cqid]++;
            created = 1;
          end
        end

        AdmDeleteIoSq: begin
          c.kind = KindQm;
          if (qid == 0) s = st(SctCmdSpecific, ScInvalidQid);
          else if (qid > nsqa + 1 || !sq_exists.exists(qid)) s = st(SctCmdSpecific, ScInvalidQid);
          if (s == StOk) begin
            cq_bound[sq_cq[qid]]--;
            sq_exists.delete(qid);
            sq_cq.delete(qid);
          end
        end

        AdmDeleteIoCq: begin
          c.kind = KindQm;
          if (qid == 0) s = st(SctCmdSpecific, ScInvalidQid);
          else if (qid > ncqa + 1 || !cq_exists.exists(qid)) s = st(SctCmdSpecific, ScInvalidQid);
          else if (cq_bound[qid] != 0) s = st(SctCmdSpecific, ScInvalidQDeletion);
          if (s == StOk) begin
            cq_exists.delete(qid);
            cq_bound.delete(qid);
          end
        end

        AdmSetFeatures, AdmGetFeatures: begin
          if (cdw10[7:0] != FidNumQueues) begin
            c.kind = KindFw;
            c.ok_status.push_back(StOk);
            return;
          end
          c.kind = KindQm;
          if (opc == AdmSetFeatures) begin
            if (cdw10[31]) s = st(SctCmdSpecific, ScFeatureNotSaveable);
            else if (created) s = st(SctGeneric, ScCmdSeqError);
            else if (cdw11[15:0] == 16'hFFFF || cdw11[31:16] == 16'hFFFF)
              s = st(SctGeneric, ScInvalidField);
            if (s == StOk) begin
              nsqa = (cdw11[15:0] < host_num_ioq - 1) ? cdw11[15:0] : host_num_ioq - 1;
              ncqa = (cdw11[31:16] < host_num_ioq - 1) ? cdw11[31:16] : host_num_ioq - 1;
              c.dw0 = {ncqa[15:0], nsqa[15:0]};
            end
          end else begin
            case (cdw10[10:8])
              3'b000: c.dw0 = {ncqa[15:0], nsqa[15:0]};
              3'b001, 3'b010: c.dw0 = {16'(host_num_ioq - 1), 16'(host_num_ioq - 1)};
              3'b011: c.dw0 = 32'h4;
              default: s = st(SctGeneric, ScInvalidField);
            endcase
          end
        end

        AdmAbort: begin
          c.kind = KindQm;
          c.dw0 = 32'h1;
        end

        AdmIdentify: begin
          c.kind = KindIdentify;
          c.ok_status.push_back(StOk);
          return;
        end

        AdmAsyncEvent: begin
          c.kind = KindAer;
          return;
        end

        AdmGetLogPage, AdmKeepAlive: begin
          c.kind = KindFw;
          c.ok_status.push_back(StOk);
          return;
        end

        default: begin
          c.kind = KindFw;
          c.ok_status.push_back(st(SctGeneric, ScInvalidOpcode));
          return;
        end
      endcase
      c.ok_status.push_back(s);
    endfunction
  endclass

  tb_ref refm = new();


  // ---------------------------------------------------------------------------
  // DATA BUFFER PORT, SHARED BY THE FTL AND FIRMWARE MODELS
  // ---------------------------------------------------------------------------
  class tb_buf_req;
    bit we;
    int unsigned line;
    logic [255:0] wdata;
    logic [7:0] den;
    logic [255:0] rdata;
    bit done;
  endclass

  tb_buf_req buf_q[$];

  localparam int unsigned SlotBytes = 2048;
  localparam int unsigned FtlSlots = 30;  // firmware has the last 4 KiB
  localparam int unsigned FwBase = FtlSlots * SlotBytes;

  // FTL behaviour
  int unsigned ftl_lat_max = 60;
  bit ftl_fast;  // answer at once, no buffer fill or check
  int unsigned ftl_piece_max = SlotBytes;
  int unsigned ftl_accepted;
  int unsigned ftl_flush_all_acks;
  int unsigned ftl_aborts_seen;
  bit ftl_hold;  // keep every command until released
  bit ftl_block;  // take no command on be_cmd
  bit ftl_done_block;  // take no message on be_done
  bit ftl_complete_early;  // COMPLETE once every DATA is sent, before its be_done
  int unsigned ftl_md_piece_bytes = 8192;  // buffer bytes of a DATA request of a command with metadata
  bit ftl_aborted_fails;  // a DoneAborted for a command the FTL still holds is an error
  longint unsigned ftl_data_taken;  // DATA requests taken on be_rsp
  longint unsigned ftl_done_taken;  // be_done messages of them
  int unsigned ftl_flush_sq_count;
  int unsigned ftl_flush_fn_count;
  int ftl_flush_fn_order[$];  // function of each CtlFlushFn taken


  // Firmware model
  bit fw_run;
  bit fw_ack_reset = 1;
  int unsigned fw_rst_acks;
  int unsigned fw_aer_held;
  logic [31:0] fw_rst_seen[$];  // ApbRstStatus of each reset event acknowledged
  logic [11:0] fw_cfg_addr[$];  // settings writes asked of firmware
  logic [31:0] fw_cfg_data[$];

  // ---------------------------------------------------------------------------
  // IDENTIFY CONTROLLER AS THE FIRMWARE MODEL BUILDS IT
  // ---------------------------------------------------------------------------
  function automatic byte unsigned identify_byte(int unsigned cns, int unsigned offset);
    byte unsigned b;
    b = pat_byte(64'h4944_0000 + cns, offset);
    if (cns != 1) return b;
    case (offset)
      77: b = 8'd6;  // MDTS
      258: b = 8'd3;  // ACL
      512: b = 8'h76;  // SQES
      513: b = 8'h54;  // CQES
      520: b = 8'h10;  // ONCS, save and select
      521: b = 8'h00;
      536: b = Enterprise ? 8'h01 : 8'h00;  // SGLS
      537, 538, 539: b = 8'h00;
      default: ;
    endcase
    return b;
  endfunction

  // FTL answers every command with DW0 and DW1 derived from the entry
  function automatic logic [31:0] ftl_dw0(logic [511:0] sqe);
    return mix32({sqe[63:0]} ^ 64'hD0);
  endfunction

  function automatic logic [31:0] ftl_dw1(logic [511:0] sqe);
    return mix32(sqe[32*10+:64] ^ 64'hD1);
  endfunction

endpackage
