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
        for (longint unsigned f = 0; f < frames; f++) used_frame[(base>>12)+f] = 1;
        return base;
      end
      $fatal(1, "tb: host memory allocator gave up");
    endfunction

    function void free(longint unsigned base, longint unsigned bytes);
      longint unsigned frames;
      frames = (bytes + 4095) / 4096;
      for (longint unsigned f = 0; f < frames; f++) used_frame.delete((base >> 12) + f);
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
  longint unsigned msix_last_entry[int];
  longint unsigned msix_last_offer[int];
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
      nsqa = NumIoQueues - 1;
      ncqa = NumIoQueues - 1;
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
          else if (iv >= NumVectors) s = st(SctCmdSpecific, ScInvalidVector);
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
              nsqa = (cdw11[15:0] < NumIoQueues - 1) ? cdw11[15:0] : NumIoQueues - 1;
              ncqa = (cdw11[31:16] < NumIoQueues - 1) ? cdw11[31:16] : NumIoQueues - 1;
              c.dw0 = {ncqa[15:0], nsqa[15:0]};
            end
          end else begin
            case (cdw10[10:8])
              3'b000: c.dw0 = {ncqa[15:0], nsqa[15:0]};
              3'b001, 3'b010: c.dw0 = {16'(NumIoQueues - 1), 16'(NumIoQueues - 1)};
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
  int unsigned ftl_flush_sq_count;

  // Firmware model
  bit fw_run;
  bit fw_ack_reset = 1;
  int unsigned fw_rst_acks;
  int unsigned fw_aer_held;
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
