// Self-checking testbench of the PRP and SGL engine.
module tb_hn_prp;
  import hn_pkg::*;

  localparam int unsigned NumIds = PrpIds;
  localparam int unsigned Contexts = hn_prp_pkg::NumCtx;  // list cache contexts
  localparam int unsigned Window = Contexts + 16;  // commands in progress
  localparam longint unsigned Watchdog = 40000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  hn_ctrl_t ctrl;
  logic xfer_valid;
  logic xfer_ready;
  hn_xfer_t xfer;
  logic hint_valid;
  hn_xfer_t hint;
  logic free_valid;
  logic [TagW-1:0] free_tag;
  logic desc_valid;
  logic desc_ready;
  hn_desc_t desc;
  logic ar_valid;
  logic ar_ready;
  hn_ax_t ar;
  logic r_valid;
  logic r_ready;
  hn_r_t r;
  logic idle;

  always #1 clk_i = !clk_i;

  hn_prp u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (ctrl),
      .xfer_valid_i(xfer_valid),
      .xfer_ready_o(xfer_ready),
      .xfer_i      (xfer),
      .hint_valid_i(hint_valid),
      .hint_i      (hint),
      .free_valid_i(free_valid),
      .free_tag_i  (free_tag),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_ready),
      .desc_o      (desc),
      .ar_valid_o  (ar_valid),
      .ar_ready_i  (ar_ready),
      .ar_o        (ar),
      .r_valid_i   (r_valid),
      .r_ready_o   (r_ready),
      .r_i         (r),
      .idle_o      (idle)
  );

  // ---------------------------------------------------------------------------
  // COMMANDS AND THE REFERENCE EXPANSION
  // ---------------------------------------------------------------------------
  typedef enum int {
    KindGood,
    KindBadPrp1,
    KindBadPrp2,
    KindBadListPtr,
    KindBadEntry,
    KindBadChain,
    KindAxiErr,
    NumKinds
  } kind_e;

  typedef enum int {
    SglGood,
    SglBadType,
    SglBucketToCtrl,
    SglGranularity,
    SglMisplaced,
    SglSegAddr,
    SglSegLen,
    SglShort,
    SglEmpty,
    SglAxiErr,
    NumSglKinds
  } sgl_kind_e;

  class prp_cmd;
    int tag;
    int gen;
    kind_e kind;
    int total;
    bit to_host;
    bit fw;
    longint unsigned prp1;
    longint unsigned prp2;
    int pages;  // pages the transfer touches
    int entry_page[$];  // list page that holds each entry
    longint unsigned entry_at[$];  // host address of each entry
    longint unsigned chain_at[$];  // pointer qword at the end of each list page
    int req_off[$];
    int req_len[$];
    longint unsigned entry[$];  // list entries as the host wrote them
    byte reach_sc[$];  // status met on the way to each entry, 0 if none
    byte planted_sc;
    int chains;
    int next_reqid;
    // SGL commands: blocks in transfer order and the first error the walk meets
    bit sgl;
    logic [1:0] psdt;
    longint unsigned blk_pos[$];
    longint unsigned blk_len[$];
    longint unsigned blk_addr[$];
    bit blk_bucket[$];
    longint unsigned err_pos;
    byte err_sc;
    int followed;
    // Commands with metadata: total above counts host bytes, data_total data bytes
    bit pi;
    int map;
    int lbads;
    int dsize;
    int mdu;
    int msize;
    bit ext;
    bit pract;
    int data_total;
    longint unsigned mptr;
  endclass

  class prp_exp;
    prp_cmd cmd;
    int key;
    hn_desc_t piece[$];
    int progress;
    bit must_err;
    byte err_sc;
    bit may_abort;
    bit timed;  // pieces must leave one per cycle
    bit strict;  // fails only as must_err says, whatever the command's planted fault
    longint unsigned first_cycle;
    hn_pi_mark_t mark;
    // Requests of commands with metadata, checked dword by dword against the host map
    bit pi;
    longint unsigned hoff;  // host bytes of the transfer before the request
    longint unsigned hlen;
    int buf0;
    longint unsigned err_rel;  // request host bytes before the error, when one is due
    longint unsigned md_host;
    int md_len;
    int md_buf;
    longint unsigned data_prog;
    int md_prog;
    int blk_cur;
    int descs;
    int want_descs;  // exact descriptor count of a directed case, -1 if free
  endclass

  longint unsigned page_size;
  bit force_list = 1'b0;
  bit hold_ready = 1'b0;
  bit desc_block = 1'b0;  // no descriptor taken
  bit timed_next = 1'b0;
  bit strict_next = 1'b0;
  int lost_from = -1;  // first list entry a strict request cannot get, -1 for none
  int list_offs[$];  // offsets of the first list pages a directed case asks for
  int cov_timed;
  longint unsigned next_page;

  // Host memory and its guard
  longint unsigned qmem[longint unsigned];
  int needed_line[longint unsigned];
  bit err_line[longint unsigned];
  longint unsigned seg_of[longint unsigned];  // segment start of each 16-byte chunk in a segment
  bit seg_line[longint unsigned];  // lines that hold part of a segment

  prp_exp sb[int];  // open requests by {tag, gen, reqid}
  int open_reqs[prp_cmd];  // requests of each command not yet finished
  bit free_in_traffic = 1'b0;
  prp_cmd free_wait[$];  // commands whose tags are freed when their requests finish
  longint unsigned free_due[prp_cmd];

  // Coverage tallies, each must be hit
  int cov_mps[5];
  int cov_chain;
  int cov_sc[byte];
  int cov_evict_window;
  int cov_descs;
  int cov_abort;
  int cov_reset;

  int errors = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  bit abort_phase = 1'b0;

  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  // Scattered pages from a bump allocator over a random 64-bit region
  function automatic longint unsigned new_page();
    next_page += page_size * longint'($urandom_range(1, 7));
    return next_page;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("tb_hn_prp: %s", msg);
  endfunction

  function automatic void mark_line(longint unsigned addr);
    longint unsigned line = addr >> 5;
    if (needed_line.exists(line)) needed_line[line]++;
    else needed_line[line] = 1;
  endfunction

  // Build a command and write its list into host memory.
  function automatic prp_cmd new_cmd(int tag, int gen, kind_e kind, int want_total = 0,
                                     int want_off = -1);
    prp_cmd c = new();
    int o;
    c.tag = tag;
    c.gen = gen;
    c.kind = kind;
    c.to_host = 1'($urandom());
    c.fw = ($urandom_range(0, 9) == 0);
    c.planted_sc = 0;
    c.chains = 0;
    c.next_reqid = 0;
    o = 4 * $urandom_range(0, int'(page_size / 4) - 1);
    if ($urandom_range(0, 3) == 0) o = 0;
    if (want_off >= 0) o = want_off;
    // Pages touched: one, two or a list, up to the 256 KiB limit
    case ((kind == KindGood) ? $urandom_range(
        0, 5
    ) : 5)
      0: c.total = 4 * $urandom_range(1, (int'(page_size) - o) / 4);
      1: c.total = int'(page_size) - o + 4 * $urandom_range(1, int'(page_size) / 4);
      default: c.total = 4 * $urandom_range(1, 65536);
    endcase
    if (kind == KindBadPrp2) begin
      c.total = int'(page_size) - o + 4 * $urandom_range(1, int'(page_size) / 4);
    end
    if ((force_list || kind inside {KindBadListPtr, KindBadEntry, KindBadChain, KindAxiErr})
        && longint'(o + c.total) <= 2 * page_size) begin
      c.total = int'(2 * page_size) - o + 4 * $urandom_range(1, 4096);
    end
    if (want_total > 0) c.total = want_total;
    if (c.total > 262144) c.total = 262144;
    c.pages = int'((longint'(o) + c.total + page_size - 1) / page_size);
    c.prp1  = new_page() + longint'(o);
    if (kind == KindBadPrp1) begin
      c.prp1 += 64'($urandom_range(1, 3));
      c.planted_sc = ScPrpOffsetInvalid;
    end
    c.prp2 = 0;
    if (c.pages == 2) begin
      c.prp2 = new_page();
      if (kind == KindBadPrp2) begin
        c.prp2 += 64'(4 * $urandom_range(1, int'(page_size / 4) - 1));
        c.planted_sc = ScPrpOffsetInvalid;
      end
    end
    if (c.pages > 2) build_list(c);
    return c;
  endfunction

  // Write the list pages of a command and work out which entries can be reached.
  function automatic void build_list(prp_cmd c);
    int ntot = c.pages - 1;
    longint unsigned list_page;
    int list_off;
    int qwords;
    int idx = 0;
    int page_no = 0;
    int bad_entry;
    longint unsigned err_at;
    bad_entry = (c.kind == KindBadEntry) ? $urandom_range(0, ntot - 1) : -1;
    list_page = new_page();
    if ($urandom_range(0, 2) == 0) list_off = int'(page_size) - 8 * $urandom_range(1, ntot);
    else list_off = 8 * $urandom_range(0, int'(page_size / 8) - 1);
    if (list_offs.size() > 0) list_off = list_offs[0];
    c.prp2 = list_page + longint'(list_off);
    if (c.kind == KindBadListPtr) c.prp2 += 64'($urandom_range(1, 7));
    if (c.kind inside {KindBadListPtr, KindBadChain, KindBadEntry})
      c.planted_sc = ScPrpOffsetInvalid;
    if (c.kind == KindAxiErr) c.planted_sc = ScDataXferError;
    qwords = (int'(page_size) - list_off) / 8;
    while (idx < ntot) begin
      int here;
      here = (ntot - idx > qwords) ? qwords - 1 : ntot - idx;
      for (int q = 0; q < here; q++) begin
        c.entry.push_back(new_page() + ((idx == bad_entry) ? 64'(4 * $urandom_range(1, 255)) : 0));
        c.entry_at.push_back(list_page + longint'(list_off) + 64'(8 * q));
        c.entry_page.push_back(page_no);
        qmem[c.entry_at[idx]>>3] = c.entry[idx];
        idx++;
      end
      if (idx < ntot) begin
        longint unsigned next_list;
        int next_off;
        next_list = new_page();
        case ($urandom_range(
            0, 2
        ))
          0: next_off = int'(page_size) - 8 * $urandom_range(1, 4);
          1: next_off = 8 * $urandom_range(0, 7);
          default: next_off = 0;
        endcase
        if (list_offs.size() > page_no + 1) next_off = list_offs[page_no+1];
        c.chain_at.push_back(list_page + longint'(list_off) + 64'(8 * (qwords - 1)));
        qmem[c.chain_at[page_no] >> 3] = next_list + longint'(next_off)
            + ((c.kind == KindBadChain && page_no == 0) ? 64'($urandom_range(1, 7)) : 64'(0));
        list_page = next_list;
        list_off = next_off;
        qwords = (int'(page_size) - list_off) / 8;
        page_no++;
        c.chains++;
      end
    end
    // Status met on the way to each entry
    err_at = (c.kind == KindAxiErr) ? (c.entry_at[$urandom_range(0, ntot-1)] >> 5) : 64'(-1);
    if (c.kind == KindAxiErr) err_line[err_at] = 1'b1;
    for (int i = 0; i < ntot; i++) begin
      byte sc = 0;
      if (c.kind == KindBadListPtr) sc = ScPrpOffsetInvalid;
      if (c.kind == KindBadChain && c.entry_page[i] > 0) sc = ScPrpOffsetInvalid;
      if (c.kind == KindAxiErr) begin
        if ((c.entry_at[i] >> 5) == err_at) sc = ScDataXferError;
        for (int p = 0; p < c.entry_page[i]; p++) begin
          if ((c.chain_at[p] >> 5) == err_at) sc = ScDataXferError;
        end
      end
      c.reach_sc.push_back(sc);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // SGL COMMANDS
  // ---------------------------------------------------------------------------
  int cov_sgl_sc[byte];
  int cov_bucket;
  int cov_followed;
  int cov_edge;  // segment reads past a 2 MiB boundary of their segment
  int cov_rising;  // walks continued by requests in rising offset order
  bit count_reads = 1'b0;
  int read_chunk[longint unsigned];  // descriptors read in the current walk

  function automatic longint unsigned sgl_word(int kind, int subtype, longint unsigned len);
    return {4'(kind), 4'(subtype), 24'h0, 32'(len)};
  endfunction

  // Segments sit 16-byte aligned, mostly not 32-byte aligned, sometimes at
  // the end of a 4 KiB page, sometimes across a 2 MiB boundary
  function automatic longint unsigned new_segment(int descs);
    longint unsigned base = new_page();
    bit odd = ($urandom_range(0, 3) != 0);
    if (descs >= 3 && $urandom_range(0, 5) == 0) begin
      // Straddle: one or two descriptors below the boundary, the rest above
      longint unsigned boundary = ((base >> 21) + 1) << 21;
      next_page = boundary;
      return boundary - 64'(16 * $urandom_range(1, 2));
    end
    if ($urandom_range(0, 2) == 0 && descs < 200) begin
      return base + 4096 - 64'(16 * descs) - ((odd != descs[0]) ? 64'd16 : 64'd0);
    end
    return base + 64'(16 * (2 * $urandom_range(0, 50) + int'(odd)));
  endfunction

  function automatic void mark_segment(longint unsigned base, longint unsigned count);
    for (longint unsigned k = 0; k < count && k < 4096; k++) begin
      seg_of[(base>>4)+k] = base;
      seg_line[(base+16*k)>>5] = 1'b1;
    end
  endfunction

  function automatic void put_desc(longint unsigned at, longint unsigned addr,
                                   longint unsigned word);
    qmem[at>>3] = addr;
    qmem[(at>>3)+1] = word;
  endfunction

  // Walk the SGL by the rules and record blocks, reads and the first error
  function automatic void sgl_model(prp_cmd c);
    longint unsigned pos = 0;
    int empty = 0;
    bit root = 1'b1;
    bit final_seg = 1'b0;
    longint unsigned seg_base = 0;
    longint unsigned count = 0;
    longint unsigned idx = 0;
    longint unsigned d_addr = c.prp1;
    longint unsigned d_word = c.prp2;
    c.err_pos  = 64'hFFFF_FFFF_FFFF_FFFF;
    c.err_sc   = 0;
    c.followed = 0;
    while (pos < longint'(c.total)) begin
      int kind;
      int subtype;
      longint unsigned len;
      byte sc;
      bit follow;
      kind = int'(d_word[63:60]);
      subtype = int'(d_word[59:56]);
      len = {32'h0, d_word[31:0]};
      sc = 0;
      follow = 1'b0;
      if (subtype != 0 || kind > 3) begin
        sc = ScSglDescTypeInvalid;
      end else if (kind == 0 || kind == 1) begin
        if (kind == 1 && !c.to_host) sc = ScSglDescTypeInvalid;
        else if (kind == 0 && (d_addr[1:0] != 0 || len[1:0] != 0)) sc = ScSglGranularity;
        else begin
          c.blk_pos.push_back(pos);
          c.blk_len.push_back(len);
          c.blk_addr.push_back(d_addr);
          c.blk_bucket.push_back(kind == 1);
          pos += len;
          if (len != 0) empty = 0;
        end
      end else begin
        if (!root && (final_seg || idx != count - 1)) sc = ScInvalidSglCount;
        else if (len == 0 || len[3:0] != 0 || d_addr[3:0] != 0) sc = ScInvalidSglSegDesc;
        else if (empty == SglMaxEmptySegments) sc = ScInvalidSglSegDesc;
        else follow = 1'b1;
      end
      if (sc != 0) begin
        c.err_pos = pos;
        c.err_sc  = sc;
        return;
      end
      if (follow) begin
        empty++;
        c.followed++;
        seg_base = d_addr;
        count = len >> 4;
        mark_segment(seg_base, count);
        idx = 0;
        final_seg = (kind == 3);
        root = 1'b0;
      end else begin
        if (pos >= longint'(c.total)) return;
        if (root || idx == count - 1) begin
          c.err_pos = pos;
          c.err_sc  = ScDataSglLenInvalid;
          return;
        end
        idx++;
      end
      // Read the next descriptor
      mark_line(seg_base + 16 * idx);
      if (err_line.exists((seg_base + 16 * idx) >> 5)) begin
        c.err_pos = pos;
        c.err_sc  = ScDataXferError;
        return;
      end
      d_addr = qmem.exists((seg_base + 16 * idx) >> 3) ? qmem[(seg_base+16*idx)>>3] : 0;
      d_word = qmem.exists(((seg_base + 16 * idx) >> 3) + 1) ? qmem[((seg_base+16*idx)>>3)+1] : 0;
    end
  endfunction

  function automatic prp_cmd new_sgl_cmd(int tag, int gen, sgl_kind_e skind, int want_total = 0);
    prp_cmd c = new();
    longint unsigned covered = 0;
    int kinds[$];
    longint unsigned addrs[$];
    longint unsigned lens[$];
    int group[$];  // descriptors per segment
    longint unsigned seg_at[$];
    longint unsigned ptr_word[$];  // pointer to each segment
    longint unsigned ptr_addr[$];
    int nseg;
    int first;
    bit misplace_last;
    int misplace_seg;
    c.sgl = 1'b1;
    c.kind = KindGood;
    c.tag = tag;
    c.gen = gen;
    c.fw = ($urandom_range(0, 9) == 0);
    c.to_host = (skind == SglBucketToCtrl) ? 1'b0 : 1'($urandom());
    c.psdt = 2'($urandom_range(1, 2));
    c.total = (want_total > 0) ? want_total : 4 * $urandom_range(1, 24576);
    c.next_reqid = 0;
    c.chains = 0;
    c.pages = 0;

    // Blocks covering the transfer, some empty, some bit buckets
    while (covered < longint'(c.total)) begin
      longint unsigned len;
      case ($urandom_range(
          0, 9
      ))
        0: len = 0;
        1, 2, 3: len = 4 * $urandom_range(1, 64);
        4, 5, 6, 7: len = 4 * $urandom_range(1, 1024);
        default: len = 4 * $urandom_range(1, 16384);
      endcase
      if (c.to_host && $urandom_range(0, 9) == 0) begin
        kinds.push_back(1);
        addrs.push_back(0);
      end else begin
        kinds.push_back(0);
        addrs.push_back(new_page() + 64'(4 * $urandom_range(0, 1023)));
      end
      lens.push_back(len);
      covered += len;
    end
    if ($urandom_range(0, 3) == 0) begin
      kinds.push_back(0);
      addrs.push_back(new_page());
      lens.push_back(64'(4 * $urandom_range(1, 1024)));
    end
    if (skind == SglShort) c.total = int'(covered) + 4 * $urandom_range(1, 64);
    if (c.total > 262144) c.total = 262144;
    begin
      int at = $urandom_range(0, kinds.size() - 1);
      case (skind)
        SglBadType: kinds[at] = ($urandom_range(0, 1) == 0) ? 4 : 16 + 0;
        SglBucketToCtrl: kinds[at] = 1;
        SglGranularity: begin
          if ($urandom_range(0, 1) == 0) addrs[at] |= 2;
          else lens[at] += 2;
          kinds[at] = 0;
        end
        default: ;
      endcase
    end

    // One block alone as SGL1, or segments chained by their last descriptor
    if (kinds.size() == 1 && $urandom_range(
            0, 1
        ) == 0 && !(skind inside {SglMisplaced, SglSegAddr, SglSegLen, SglEmpty, SglAxiErr})) begin
      c.prp1 = addrs[0];
      c.prp2 = (kinds[0] == 16) ? sgl_word(0, 1, lens[0]) : sgl_word(kinds[0], 0, lens[0]);
      sgl_model(c);
      c.planted_sc = (c.err_pos < longint'(c.total)) ? c.err_sc : 0;
      return c;
    end
    first = 0;
    while (first < kinds.size()) begin
      int n = $urandom_range(1, 5);
      if (first + n > kinds.size()) n = kinds.size() - first;
      group.push_back(n);
      first += n;
    end
    nseg = group.size();
    misplace_last = (skind == SglMisplaced) && ($urandom_range(0, 1) == 0);
    misplace_seg = misplace_last ? nseg - 1 : $urandom_range(0, nseg - 1);
    for (int g = 0; g < nseg; g++) seg_at.push_back(new_segment(group[g] + 2));
    // Pointer descriptors, Last Segment sometimes on the final hop
    for (int g = 0; g < nseg; g++) begin
      int count = group[g] + ((g < nseg - 1) ? 1 : 0);
      int kind = (g == nseg - 1 && (misplace_last || $urandom_range(0, 1) == 0)) ? 3 : 2;
      ptr_addr.push_back(seg_at[g]);
      ptr_word.push_back(sgl_word(kind, 0, 16 * count));
    end
    begin
      int k = 0;
      for (int g = 0; g < nseg; g++) begin
        int count = group[g] + ((g < nseg - 1) ? 1 : 0);
        for (int i = 0; i < group[g]; i++) begin
          longint unsigned w;
          w = (kinds[k] == 16) ? sgl_word(0, 1, lens[k]) : sgl_word(kinds[k], 0, lens[k]);
          put_desc(seg_at[g] + 16 * i, addrs[k], w);
          k++;
        end
        if (g < nseg - 1) put_desc(seg_at[g] + 16 * group[g], ptr_addr[g+1], ptr_word[g+1]);
        if (skind == SglMisplaced && g == misplace_seg) begin
          // A segment descriptor where it may not stand: inside a segment, or
          // anywhere in the final segment
          int at = misplace_last ? group[g] - 1 : $urandom_range(0, group[g] - 1);
          if (!misplace_last && group[g] > 1 && g < nseg - 1) at = $urandom_range(0, group[g] - 2);
          put_desc(seg_at[g] + 16 * at, seg_at[0], sgl_word(2, 0, 16));
        end
      end
    end
    c.prp1 = ptr_addr[0];
    c.prp2 = ptr_word[0];
    if (skind == SglSegAddr || skind == SglSegLen) begin
      int g = $urandom_range(0, nseg - 1);
      longint unsigned a = (skind == SglSegAddr) ? ptr_addr[g] + 8 : ptr_addr[g];
      longint unsigned w = (skind == SglSegLen) ? (($urandom_range(
          0, 1
      ) == 0) ? sgl_word(
          2, 0, 0
      ) : ptr_word[g] + 4) : ptr_word[g];
      if (g == 0) begin
        c.prp1 = a;
        c.prp2 = w;
      end else begin
        put_desc(seg_at[g-1] + 16 * group[g-1], a, w);
      end
    end
    if (skind == SglEmpty) begin
      // Segments that hold only the pointer to the next one
      int k = $urandom_range(6, 10);
      longint unsigned next_addr = c.prp1;
      longint unsigned next_word = c.prp2;
      for (int i = 0; i < k; i++) begin
        longint unsigned at = new_segment(1);
        put_desc(at, next_addr, next_word);
        next_addr = at;
        next_word = sgl_word(2, 0, 16);
      end
      c.prp1 = next_addr;
      c.prp2 = next_word;
    end
    if (skind == SglAxiErr) begin
      int g = $urandom_range(0, nseg - 1);
      err_line[(seg_at[g]+64'(16*$urandom_range(0, group[g]-1)))>>5] = 1'b1;
    end
    sgl_model(c);
    c.planted_sc = (c.err_pos < longint'(c.total)) ? c.err_sc : 0;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // COMMANDS WITH METADATA
  // ---------------------------------------------------------------------------
  // The host map of a request is written here from the rules alone: host byte
  // q of a request lies at host offset hoff + q of the command's PRPs or SGL,
  // and moves to the buffer byte the layout gives it. Metadata runs lie apart
  // from every data page, so a descriptor's host address says which it is.
  localparam int PiConv = 0;  // extended, metadata interleaved in the host bytes
  localparam int PiGap = 1;  // extended, PRACT with 8 bytes: host holds data only
  localparam int PiMeta = 2;  // separate, metadata run from MPTR
  localparam int PiSep = 3;  // separate, PRACT with 8 bytes: no metadata run

  int cov_map[4];
  int cov_md_desc;
  int cov_md_split;  // metadata descriptors that start at a 4 KiB boundary inside the run
  int cov_gap_desc;
  int cov_pi_err;
  int cov_conv_list;  // the host bytes need a PRP list where the data bytes alone would not
  int want_descs_next = -1;

  function automatic longint unsigned pi_host(prp_cmd c, longint unsigned x);
    return (c.map == PiConv) ? x + (x / longint'(c.dsize)) * longint'(c.msize) : x;
  endfunction

  function automatic void pick_pi_fmt(prp_cmd c, int want_map, int want_lbads, int want_mdu);
    c.pi = 1'b1;
    c.map = (want_map >= 0) ? want_map : $urandom_range(0, 3);
    c.lbads = (want_lbads >= 0) ? want_lbads : $urandom_range(0, 3);
    c.dsize = 512 << c.lbads;
    c.ext = (c.map == PiConv) || (c.map == PiGap);
    if (c.map == PiGap || c.map == PiSep) begin
      c.pract = 1'b1;
      c.mdu   = 1;
    end else begin
      c.mdu = (want_mdu > 0) ? want_mdu
            : ($urandom_range(0, 2) == 0) ? $urandom_range(1, 16) : $urandom_range(1, 3);
      c.pract = (c.mdu == 1) ? 1'b0 : 1'($urandom());
    end
    c.msize = 8 * c.mdu;
  endfunction

  // Metadata runs sit above the data pages handed out so far, sometimes a
  // little below a 256 KiB boundary
  function automatic longint unsigned new_md_run();
    longint unsigned at;
    if ($urandom_range(0, 3) == 0) begin
      longint unsigned boundary = ((next_page >> 18) + 1) << 18;
      at = boundary - 64'(4 * $urandom_range(1, 1024));
      next_page = boundary + 64'h2_0000;
    end else begin
      at = new_page() + 64'(4 * $urandom_range(0, 1023));
      if ($urandom_range(0, 3) == 0) begin
        at = at - (at & 64'hFFF) + 64'h1000 - 64'(4 * $urandom_range(1, 8));
      end
      next_page = next_page + 64'h2_0000;
    end
    return at;
  endfunction

  function automatic prp_cmd new_pi_cmd(int tag, int gen, bit sgl, int want_map, int want_blocks,
                                        int want_off, kind_e kind, sgl_kind_e skind,
                                        int want_lbads = -1, int want_mdu = -1);
    prp_cmd f = new();
    prp_cmd c;
    int per_block;
    int blocks;
    int o;
    pick_pi_fmt(f, want_map, want_lbads, want_mdu);
    per_block = (f.map == PiConv) ? f.dsize + f.msize : f.dsize;
    blocks = (want_blocks > 0) ? want_blocks : $urandom_range(1, (262144 / per_block < 48) ?
                                                                  262144 / per_block : 48);
    f.data_total = blocks * f.dsize;
    if (sgl) begin
      if (skind == SglShort) skind = SglGood;
      c = new_sgl_cmd(tag, gen, skind, int'(pi_host(f, 64'(f.data_total))));
    end else begin
      o = 4 * $urandom_range(0, int'(page_size / 4) - 1);
      if ($urandom_range(0, 3) == 0) o = 0;
      if (want_off >= 0) o = want_off;
      c = new_cmd(tag, gen, kind, int'(pi_host(f, 64'(f.data_total))), o);
      if (c.pages > 2 && longint'(o + f.data_total) <= 2 * page_size) cov_conv_list++;
    end
    c.pi = 1'b1;
    c.map = f.map;
    c.lbads = f.lbads;
    c.dsize = f.dsize;
    c.mdu = f.mdu;
    c.msize = f.msize;
    c.ext = f.ext;
    c.pract = f.pract;
    c.data_total = f.data_total;
    c.mptr = (c.map == PiMeta) ? new_md_run() : rand64() & 64'hFFFF_FFFF_FFFF_FFFC;
    return c;
  endfunction

  // Requests of whole blocks, each small enough for the buffer with its metadata
  function automatic void plan_pi_requests(prp_cmd c);
    int nb = c.data_total / c.dsize;
    int most = 65536 / (c.dsize + c.msize);
    int chunks = $urandom_range(1, 4);
    int order = $urandom_range(0, 9);
    int off = 0;
    if (most > nb / chunks + 1) most = nb / chunks + 1;
    while (off < nb) begin
      int len = $urandom_range(1, most);
      if (off + len > nb) len = nb - off;
      c.req_off.push_back(off * c.dsize);
      c.req_len.push_back(len * c.dsize);
      off += len;
    end
    if (order == 0) c.req_off.reverse();
    if (order == 0) c.req_len.reverse();
    if (order == 1 && c.req_off.size() > 1) begin
      int j = $urandom_range(0, c.req_off.size() - 2);
      int t;
      t = c.req_off[j];
      c.req_off[j] = c.req_off[j+1];
      c.req_off[j+1] = t;
      t = c.req_len[j];
      c.req_len[j] = c.req_len[j+1];
      c.req_len[j+1] = t;
    end
    if (order == 2) begin
      c.req_off.push_back(c.req_off[0]);
      c.req_len.push_back(c.req_len[0]);
    end
  endfunction

  // Host address of host byte q of a PRP transfer
  function automatic longint unsigned prp_host_at(prp_cmd c, longint unsigned q);
    longint unsigned o = c.prp1 % page_size;
    longint unsigned k = (o + q) / page_size;
    longint unsigned base;
    if (k == 0) base = c.prp1 - o;
    else if (c.pages == 2) base = c.prp2;
    else base = c.entry[k-1];
    return base + (o + q) % page_size;
  endfunction

  // Status a PRP transfer meets at page k, 0 if none
  function automatic byte prp_page_sc(prp_cmd c, longint unsigned k);
    if (c.kind == KindBadPrp1) return ScPrpOffsetInvalid;
    if (k == 0) return 0;
    if (c.pages == 2) return ((c.prp2 % page_size) != 0) ? ScPrpOffsetInvalid : 0;
    if (c.reach_sc[k-1] != 0) return c.reach_sc[k-1];
    return ((c.entry[k-1] % page_size) != 0) ? ScPrpOffsetInvalid : 0;
  endfunction

  // Host address of host byte q of an SGL transfer, found from the block the
  // last lookup stopped in
  function automatic bit sgl_host_at(prp_exp e, longint unsigned q, output longint unsigned addr,
                                     output bit bucket);
    prp_cmd c = e.cmd;
    addr   = 0;
    bucket = 1'b0;
    if (e.blk_cur >= c.blk_pos.size() || q < c.blk_pos[e.blk_cur]) e.blk_cur = 0;
    while (e.blk_cur < c.blk_pos.size() && q >= c.blk_pos[e.blk_cur] + c.blk_len[e.blk_cur]) begin
      e.blk_cur++;
    end
    if (e.blk_cur >= c.blk_pos.size() || q < c.blk_pos[e.blk_cur]) return 1'b0;
    bucket = c.blk_bucket[e.blk_cur];
    if (!bucket) addr = c.blk_addr[e.blk_cur] + (q - c.blk_pos[e.blk_cur]);
    return 1'b1;
  endfunction

  // Buffer byte of request host byte q
  function automatic int pi_buf_at(prp_exp e, longint unsigned q);
    longint unsigned b = longint'(e.buf0) + q;
    if (e.cmd.map == PiGap) b += 8 * (q / longint'(e.cmd.dsize));
    return int'(b % 65536);
  endfunction

  function automatic prp_exp expect_pi(prp_cmd c, int off, int len, int buf_addr, int reqid);
    prp_exp e = new();
    longint unsigned end_pos;
    e.cmd = c;
    e.key = (c.tag << 12) | (c.gen << 8) | reqid;
    e.progress = 0;
    e.may_abort = abort_phase;
    e.pi = 1'b1;
    e.hoff = pi_host(c, 64'(off));
    e.hlen = pi_host(c, 64'(off + len)) - e.hoff;
    e.buf0 = buf_addr;
    e.md_host = c.mptr + 64'((off / c.dsize) * c.msize);
    e.md_len = (c.map == PiMeta) ? (len / c.dsize) * c.msize : 0;
    e.md_buf = (buf_addr + len) % 65536;
    e.data_prog = 0;
    e.md_prog = 0;
    e.blk_cur = 0;
    e.descs = 0;
    e.want_descs = want_descs_next;
    e.must_err = 1'b0;
    e.err_sc = 0;
    e.err_rel = 0;
    end_pos = e.hoff + e.hlen;
    if (c.sgl) begin
      if (end_pos > c.err_pos) begin
        e.must_err = 1'b1;
        e.err_sc   = c.err_sc;
        e.err_rel  = (c.err_pos > e.hoff) ? c.err_pos - e.hoff : 0;
      end
    end else begin
      longint unsigned o = c.prp1 % page_size;
      longint unsigned first = (o + e.hoff) / page_size;
      longint unsigned last = (o + end_pos - 1) / page_size;
      for (longint unsigned k = first; k <= last; k++) begin
        byte sc = prp_page_sc(c, k);
        if (sc != 0) begin
          e.must_err = 1'b1;
          e.err_sc   = sc;
          e.err_rel  = (k * page_size > o + e.hoff) ? k * page_size - o - e.hoff : 0;
          break;
        end
      end
    end
    return e;
  endfunction

  // A data or metadata descriptor of a request with metadata, dword by dword
  function automatic void check_pi_desc(hn_desc_t d, prp_exp e);
    bit is_md;
    e.descs++;
    if (d.length == 0 || d.length[1:0] != 0 || d.host_addr[1:0] != 0 || d.buf_addr[1:0] != 0) begin
      fail($sformatf("tag %0d reqid %0d: descriptor host %h buf %h length %0d not in dwords",
                     d.tag, d.reqid, d.host_addr, d.buf_addr, d.length));
    end
    is_md = (e.md_len != 0) && !d.bit_bucket && (d.host_addr >= e.md_host)
          && (d.host_addr < e.md_host + 64'(e.md_len));
    if (is_md) begin
      cov_md_desc++;
      if (e.md_prog != 0 && d.host_addr[11:0] == 0) cov_md_split++;
      if (longint'(d.host_addr[11:0]) + longint'(d.length) > 4096) begin
        fail($sformatf("tag %0d reqid %0d: metadata at %h length %0d crosses 4 KiB", d.tag, d.reqid,
                       d.host_addr, d.length));
      end
      for (int i = 0; i < int'(d.length); i += 4) begin
        int rel = e.md_prog + i;
        if (rel >= e.md_len) begin
          fail($sformatf("tag %0d reqid %0d: metadata beyond its %0d bytes", d.tag, d.reqid,
                         e.md_len));
          break;
        end
        if (d.host_addr + 64'(i) != e.md_host + 64'(rel)
            || int'(d.buf_addr + BufAddrW'(i)) != (e.md_buf + rel) % 65536) begin
          fail($sformatf(
               "tag %0d reqid %0d: metadata byte %0d at host %h buf %h, want %h %h",
               d.tag, d.reqid, rel, d.host_addr + 64'(i), d.buf_addr + BufAddrW'(i),
               e.md_host + 64'(rel), (e.md_buf + rel) % 65536));
          break;
        end
      end
      e.md_prog += int'(d.length);
    end else begin
      if (e.cmd.map == PiGap) cov_gap_desc++;
      if (!d.bit_bucket && (d.host_addr % page_size) + longint'(d.length) > page_size) begin
        fail($sformatf("tag %0d reqid %0d: data at %h length %0d crosses a page", d.tag, d.reqid,
                       d.host_addr, d.length));
      end
      for (int i = 0; i < int'(d.length); i += 4) begin
        longint unsigned rel = e.data_prog + 64'(i);
        longint unsigned want_host;
        bit bucket;
        bit found;
        if (rel >= e.hlen || (e.must_err && rel >= e.err_rel)) begin
          fail($sformatf(
               "tag %0d reqid %0d: data byte %0d at host %h beyond the %0d due%s (metadata at %h)",
               d.tag, d.reqid, rel, d.host_addr + 64'(i), e.must_err ? e.err_rel : e.hlen,
               e.must_err ? " before the error" : "", e.md_host));
          break;
        end
        if (e.cmd.sgl) begin
          found = sgl_host_at(e, e.hoff + rel, want_host, bucket);
        end else begin
          found = 1'b1;
          bucket = 1'b0;
          want_host = prp_host_at(e.cmd, e.hoff + rel);
        end
        if (!found || bucket != d.bit_bucket
            || (!bucket && (d.host_addr + 64'(i) != want_host
                            || int'(d.buf_addr + BufAddrW'(i)) != pi_buf_at(e, rel)))) begin
          fail($sformatf(
               "tag %0d reqid %0d: data byte %0d at host %h buf %h bucket %0b, want %h %h %0b",
               d.tag, d.reqid, rel, d.host_addr + 64'(i), d.buf_addr + BufAddrW'(i), d.bit_bucket,
               want_host, pi_buf_at(e, rel), bucket));
          break;
        end
      end
      e.data_prog += 64'(d.length);
    end
    if (d.last) begin
      if (e.must_err) begin
        fail($sformatf("tag %0d reqid %0d: ended without error %0h", d.tag, d.reqid, e.err_sc));
      end
      if (e.data_prog != e.hlen || e.md_prog != e.md_len) begin
        fail($sformatf("tag %0d reqid %0d: last with %0d of %0d data and %0d of %0d metadata bytes",
                       d.tag, d.reqid, e.data_prog, e.hlen, e.md_prog, e.md_len));
      end
      if (e.want_descs >= 0 && e.descs != e.want_descs) begin
        fail($sformatf("tag %0d reqid %0d: %0d descriptors, want %0d", d.tag, d.reqid, e.descs,
                       e.want_descs));
      end
      retire(e);
    end
  endfunction

  // Pieces of an SGL request: blocks cut at page boundaries, buckets in page-sized steps
  function automatic prp_exp expect_sgl(prp_cmd c, int off, int len, int buf_addr, int reqid);
    prp_exp e = new();
    longint unsigned stop;
    longint unsigned end_off;
    e.cmd = c;
    e.key = (c.tag << 12) | (c.gen << 8) | reqid;
    e.progress = 0;
    e.may_abort = abort_phase;
    end_off = longint'(off) + longint'(len);
    e.must_err = (end_off > c.err_pos);
    e.err_sc = e.must_err ? c.err_sc : 0;
    stop = e.must_err ? c.err_pos : end_off;
    foreach (c.blk_pos[b]) begin
      longint unsigned s0;
      longint unsigned s1;
      longint unsigned host;
      longint unsigned step;
      s0   = (longint'(off) > c.blk_pos[b]) ? longint'(off) : c.blk_pos[b];
      s1   = (stop < c.blk_pos[b] + c.blk_len[b]) ? stop : c.blk_pos[b] + c.blk_len[b];
      host = c.blk_bucket[b] ? 0 : c.blk_addr[b] + (s0 - c.blk_pos[b]);
      while (s0 < s1) begin
        hn_desc_t d;
        step = page_size - (host % page_size);
        if (step > s1 - s0) step = s1 - s0;
        d = '0;
        d.tag = TagW'(c.tag);
        d.gen = GenW'(c.gen);
        d.reqid = ReqIdW'(reqid);
        d.fw = c.fw;
        d.to_host = c.to_host;
        d.host_addr = host;
        d.buf_addr = BufAddrW'((longint'(buf_addr) + s0 - longint'(off)) % 65536);
        d.length = PageLenW'(step);
        d.bit_bucket = c.blk_bucket[b];
        d.last = !e.must_err && (s0 + step == end_off);
        e.piece.push_back(d);
        s0 += step;
        host += step;
      end
    end
    return e;
  endfunction

  // Lines the list reads of a command may touch: every entry up to its total,
  // which is read ahead of the requests, and the page pointers on the way
  function automatic void mark_command(prp_cmd c);
    if (c.pages <= 2 || c.kind == KindBadListPtr) return;
    for (int i = 0; i < c.pages - 1; i++) begin
      for (int p = 0; p < c.entry_page[i]; p++) begin
        mark_line(c.chain_at[p]);
        if (c.kind == KindBadChain) break;
      end
      if (!(c.kind == KindBadChain && c.entry_page[i] > 0)) mark_line(c.entry_at[i]);
    end
  endfunction

  // Pieces a request must produce, from the PRP rules alone
  function automatic prp_exp expect_req(prp_cmd c, int off, int len, int buf_addr, int reqid);
    prp_exp e = new();
    longint unsigned o;
    longint unsigned pos;
    longint unsigned rem;
    int b;
    e.cmd = c;
    e.key = (c.tag << 12) | (c.gen << 8) | reqid;
    e.progress = 0;
    e.must_err = 1'b0;
    e.err_sc = 0;
    e.may_abort = abort_phase;
    o = c.prp1 % page_size;
    if (c.kind == KindBadPrp1) begin
      e.must_err = 1'b1;
      e.err_sc   = ScPrpOffsetInvalid;
      return e;
    end
    pos = o + longint'(off);
    rem = longint'(len);
    b   = buf_addr;
    while (rem > 0) begin
      longint unsigned k;
      longint unsigned in_page;
      longint unsigned piece;
      longint unsigned base;
      hn_desc_t d;
      k = pos / page_size;
      in_page = pos % page_size;
      piece = (rem < page_size - in_page) ? rem : page_size - in_page;
      if (k == 0) begin
        base = c.prp1 - o;
      end else if (c.pages == 2) begin
        base = c.prp2;
      end else begin
        if (c.reach_sc[k-1] != 0) begin
          e.must_err = 1'b1;
          e.err_sc   = c.reach_sc[k-1];
          return e;
        end
        base = c.entry[k-1];
      end
      if (k != 0 && (base % page_size) != 0) begin
        e.must_err = 1'b1;
        e.err_sc   = ScPrpOffsetInvalid;
        return e;
      end
      d = '0;
      d.tag = TagW'(c.tag);
      d.gen = GenW'(c.gen);
      d.reqid = ReqIdW'(reqid);
      d.fw = c.fw;
      d.to_host = c.to_host;
      d.host_addr = base + in_page;
      d.buf_addr = BufAddrW'(b);
      d.length = PageLenW'(piece);
      d.last = (rem == piece);
      e.piece.push_back(d);
      if (k != 0 && c.pages > 2 && c.entry_page[k-1] > 0) cov_chain++;
      pos += piece;
      rem -= piece;
      b = (b + int'(piece)) % 65536;
    end
    return e;
  endfunction

  // Requests that cover the transfer, in rising, falling or mixed order
  function automatic void plan_requests(prp_cmd c);
    int off = 0;
    int chunks = $urandom_range(1, 6);
    int order = $urandom_range(0, 9);
    while (off < c.total) begin
      int len;
      len = 4 * $urandom_range(1, (c.total / chunks + 3) / 4 + 1);
      if ($urandom_range(0, 4) == 0) len = 4 * $urandom_range(1, 64);
      if (off + len > c.total) len = c.total - off;
      c.req_off.push_back(off);
      c.req_len.push_back(len);
      off += len;
    end
    if (order == 0) c.req_off.reverse();
    if (order == 0) c.req_len.reverse();
    if (order == 1 && c.req_off.size() > 1) begin
      int j = $urandom_range(0, c.req_off.size() - 2);
      int t;
      t = c.req_off[j];
      c.req_off[j] = c.req_off[j+1];
      c.req_off[j+1] = t;
      t = c.req_len[j];
      c.req_len[j] = c.req_len[j+1];
      c.req_len[j+1] = t;
    end
    // An overlapping repeat of an earlier range
    if (order == 2) begin
      c.req_off.push_back(c.req_off[0]);
      c.req_len.push_back(c.req_len[0]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DESCRIPTOR CHECK
  // ---------------------------------------------------------------------------
  int open_list_cmds[prp_cmd];

  longint unsigned open_since[int];  // cycle each open request was handed over

  function automatic void retire(prp_exp e);
    sb.delete(e.key);
    if (open_reqs.exists(e.cmd)) begin
      open_reqs[e.cmd]--;
      if (open_reqs[e.cmd] == 0) open_reqs.delete(e.cmd);
    end
    open_since.delete(e.key);
    if (open_list_cmds.exists(e.cmd)) begin
      open_list_cmds[e.cmd]--;
      if (open_list_cmds[e.cmd] == 0) open_list_cmds.delete(e.cmd);
    end
    last_progress = cycle;
  endfunction

  function automatic void check_desc(hn_desc_t d);
    int key;
    prp_exp e;
    key = (int'(d.tag) << 12) | (int'(d.gen) << 8) | int'(d.reqid);
    if (!sb.exists(key)) begin
      fail($sformatf(
           "descriptor for no open request: tag %0d gen %0d reqid %0d", d.tag, d.gen, d.reqid));
      return;
    end
    e = sb[key];
    cov_descs++;
    cov_mps[ctrl.mps]++;
    if (d.fw != e.cmd.fw || d.to_host != e.cmd.to_host || (d.bit_bucket && d.err)) begin
      fail($sformatf("tag %0d: fw, direction or bit bucket wrong", d.tag));
    end
    if (d.mark != e.mark) begin
      fail($sformatf("tag %0d reqid %0d: mark %h, want %h", d.tag, d.reqid, d.mark, e.mark));
    end
    if (d.err) begin
      bit ok;
      // A metadata run is never cut by an error
      if (e.pi) begin
        cov_pi_err++;
        if (e.md_prog != 0 && e.md_prog != e.md_len) begin
          fail($sformatf("tag %0d reqid %0d: error after %0d of %0d metadata bytes", d.tag,
                         d.reqid, e.md_prog, e.md_len));
        end
      end
      ok = (e.must_err && d.err_status.sc == e.err_sc)
         || (!e.strict && e.cmd.planted_sc != 0 && d.err_status.sc == e.cmd.planted_sc)
         || (e.may_abort && d.err_status.sc == ScAbortRequested);
      if (!ok || d.err_status.sct != SctGeneric || !d.err_status.dnr || !d.last
          || d.length != 0) begin
        fail($sformatf(
             "tag %0d reqid %0d: error descriptor sc %0h last %0b length %0d, want %0s %0h",
             d.tag,
             d.reqid,
             d.err_status.sc,
             d.last,
             d.length,
             e.must_err ? "error" : "data",
             e.err_sc
             ));
      end
      if (e.cmd.sgl) begin
        if (cov_sgl_sc.exists(d.err_status.sc)) cov_sgl_sc[d.err_status.sc]++;
        else cov_sgl_sc[d.err_status.sc] = 1;
      end else begin
        if (cov_sc.exists(d.err_status.sc)) cov_sc[d.err_status.sc]++;
        else cov_sc[d.err_status.sc] = 1;
      end
      retire(e);
      return;
    end
    if (e.pi) begin
      check_pi_desc(d, e);
      return;
    end
    if (e.progress >= e.piece.size()) begin
      fail($sformatf(
           "tag %0d reqid %0d: piece %0d beyond the %0d expected (error %0h due)",
           d.tag,
           d.reqid,
           e.progress,
           e.piece.size(),
           e.err_sc
           ));
      retire(e);
      return;
    end
    begin
      hn_desc_t x;
      x = e.piece[e.progress];
      if (d.host_addr != x.host_addr || d.length != x.length || d.buf_addr != x.buf_addr
          || d.last != x.last || d.bit_bucket != x.bit_bucket) begin
        fail($sformatf(
             "tag %0d reqid %0d piece %0d: host %h len %0d buf %h last %0b, want %h %0d %h %0b",
             d.tag,
             d.reqid,
             e.progress,
             d.host_addr,
             d.length,
             d.buf_addr,
             d.last,
             x.host_addr,
             x.length,
             x.buf_addr,
             x.last
             ));
      end
    end
    if (e.progress == 0) e.first_cycle = cycle;
    if (d.bit_bucket) cov_bucket++;
    e.progress++;
    if (d.last && e.timed) begin
      cov_timed++;
      if (cycle - e.first_cycle != longint'(e.piece.size() - 1)) begin
        fail($sformatf(
             "tag %0d reqid %0d: %0d cached pieces took %0d cycles",
             d.tag,
             d.reqid,
             e.piece.size(),
             cycle - e.first_cycle + 1
             ));
      end
    end
    if (d.last) retire(e);
  endfunction

  // ---------------------------------------------------------------------------
  // HOST MEMORY
  // ---------------------------------------------------------------------------
  bit rd_open[NumIds];
  longint unsigned rd_line[NumIds];
  int rd_beats[NumIds];
  int rd_beat[NumIds];
  longint unsigned rd_due[NumIds];
  bit r_busy;
  int r_id;
  int list_ars;
  int read_count[longint unsigned];  // beats read of each line
  bit slow_reads = 1'b0;  // list reads answer late, so a tag free finds them open
  longint unsigned freed_line[longint unsigned];  // cycle of the tag free of each list line
  bit ar_held = 1'b0;  // the AR offer seen last cycle was not taken
  bit span_on = 1'b0;  // list reads must lie inside one of the spans below
  longint unsigned span_lo[$];  // first and last list line of each list page
  longint unsigned span_hi[$];

  function automatic void check_ar(hn_ax_t a);
    int id;
    longint unsigned line0;
    id = int'(a.id) - int'(IdPrpBase);
    if (id < 0 || id >= NumIds) begin
      fail($sformatf("AR id %h outside the engine's range", a.id));
      return;
    end
    if (rd_open[id]) fail($sformatf("AR id %h reused while open", a.id));
    if (a.len > 15) fail($sformatf("AR len %0d above 15", a.len));
    if (a.cmb) fail("AR sent to the CMB");
    line0 = a.addr >> 5;
    if (!seg_line.exists(line0)) list_ars++;
    for (int b = 0; b <= int'(a.len); b++) read_count[line0+b]++;
    if (((line0 << 5) & 4095) + (longint'(a.len) + 1) * 32 > 4096) begin
      fail($sformatf("AR at %h len %0d crosses 4 KiB", a.addr, a.len));
    end
    // A segment read may start at a descriptor and covers whole beats from
    // there, so every byte up to the last beat's lower half must lie in the
    // segment; only the upper half of the last beat may pass its end.
    if (seg_line.exists(line0)) begin
      longint unsigned first = a.addr >> 4;
      longint unsigned last = (line0 + longint'(a.len)) << 1;
      if (a.addr[3:0] != 0) fail($sformatf("segment read at %h not on a descriptor", a.addr));
      // Rising offsets continue the kept walk: no descriptor is read twice
      if (count_reads) begin
        for (longint unsigned k = first; k <= last + 1; k++) begin
          if (read_chunk.exists(k)) begin
            fail($sformatf("descriptor at %h read again by a walk in rising offset order", k << 4));
          end
          read_chunk[k] = 1;
        end
      end
      if (!seg_of.exists(first)) begin
        fail($sformatf("segment read at %h starts outside any segment", a.addr));
      end else begin
        if ((seg_of[first] >> 21) != (a.addr >> 21)) cov_edge++;
        for (longint unsigned k = first + 1; k <= last; k++) begin
          if (!seg_of.exists(k) || seg_of[k] != seg_of[first]) begin
            fail($sformatf(
                 "segment read at %h len %0d reads %h outside segment %h",
                 a.addr,
                 a.len,
                 k << 4,
                 seg_of[first]
                 ));
            break;
          end
        end
      end
    end
    if (span_on) begin
      bit on_page = 1'b0;
      foreach (span_lo[p]) begin
        if (line0 >= span_lo[p] && line0 + longint'(a.len) <= span_hi[p]) on_page = 1'b1;
      end
      if (!on_page) fail($sformatf("AR at %h len %0d leaves the list pages", a.addr, a.len));
    end
    for (int b = 0; b <= int'(a.len); b++) begin
      if (!needed_line.exists(line0 + b)) begin
        fail($sformatf(
             "AR at %h len %0d reads line %h that holds no needed list qword",
             a.addr,
             a.len,
             (line0 + b) << 5
             ));
      end
    end
    rd_open[id]  = 1'b1;
    rd_line[id]  = line0;
    rd_beats[id] = int'(a.len) + 1;
    rd_beat[id]  = 0;
    rd_due[id]   = cycle + (slow_reads ? 64'(600) : 64'($urandom_range(2, 400)));
  endfunction

  // A list read may be offered up to FreeLag cycles after the free of its
  // command's tag, and never later.
  localparam longint unsigned FreeLag = 3;

  function automatic void check_offer(hn_ax_t a);
    longint unsigned line0 = a.addr >> 5;
    for (int b = 0; b <= int'(a.len); b++) begin
      if (freed_line.exists(line0 + b) && cycle > freed_line[line0+b] + FreeLag) begin
        fail($sformatf(
             "AR at %h offered %0d cycles after the tag free of its list",
             a.addr,
             cycle - freed_line[line0+b]
             ));
        break;
      end
    end
  endfunction

  function automatic hn_r_t make_beat(int id);
    hn_r_t beat;
    longint unsigned line;
    line = rd_line[id] + longint'(rd_beat[id]);
    beat = '0;
    beat.id = IdPrpBase + MAxiIdW'(id);
    for (int q = 0; q < 4; q++) begin
      longint unsigned qa = (line << 2) + q;
      beat.data[q*64+:64] = qmem.exists(qa) ? qmem[qa] : rand64();
    end
    beat.resp = err_line.exists(line) ? AxiSlvErr : AxiOkay;
    beat.last = (rd_beat[id] == rd_beats[id] - 1);
    return beat;
  endfunction

  int stall_left = 0;
  bit in_reset = 1'b0;  // reset was already low at the last falling edge
  bit r_take = 1'b0;

  // Everything is driven and sampled on the falling edge, so a handshake seen
  // here completes at the next rising edge.
  always @(negedge clk_i) begin
    cycle = cycle + 1;
    if (!rst_ni) begin
      if (in_reset && (xfer_ready || r_ready || desc_valid || ar_valid)) begin
        fail("a port is open during reset");
      end
      in_reset = 1'b1;
      for (int i = 0; i < NumIds; i++) rd_open[i] = 1'b0;
      r_take = 1'b0;
      r_valid = 1'b0;
      r = '0;
      ar_ready = 1'b0;
      ar_held = 1'b0;
      desc_ready = 1'b0;
    end else begin
      in_reset = 1'b0;
      // Descriptors
      if (stall_left > 0) stall_left--;
      else if ($urandom_range(0, 99) == 0) stall_left = $urandom_range(5, 60);
      desc_ready = !desc_block && (hold_ready || ((stall_left == 0) && ($urandom_range(0, 3) != 0)));
      if (desc_valid && desc_ready) check_desc(desc);

      // List reads
      if (ar_valid && !ar_held) check_offer(ar);
      ar_ready = ($urandom_range(0, 2) != 0);
      if (ar_valid && ar_ready) check_ar(ar);
      ar_held = ar_valid && !ar_ready;

      // Returns, one beat a cycle, interleaved across IDs
      if (r_take) begin
        rd_beat[r_id]++;
        if (rd_beat[r_id] == rd_beats[r_id]) rd_open[r_id] = 1'b0;
        r_valid = 1'b0;
      end
      if (!r_valid) begin
        int pick[$];
        pick.delete();
        for (int i = 0; i < NumIds; i++) begin
          if (rd_open[i] && rd_due[i] <= cycle) pick.push_back(i);
        end
        if (pick.size() > 0 && $urandom_range(0, 4) != 0) begin
          r_id = pick[$urandom_range(0, pick.size()-1)];
          r = make_beat(r_id);
          r_valid = 1'b1;
        end else begin
          r = '0;
        end
      end
      r_take = r_valid && r_ready;

      // Idle only with no request open, two cycles after the request was taken
      if (idle) begin
        foreach (open_since[key]) begin
          if (cycle - open_since[key] >= 2) begin
            fail($sformatf("idle with request %0h open since cycle %0d", key, open_since[key]));
            break;
          end
        end
      end

      // Watchdog
      if (sb.size() != 0 && cycle - last_progress > Watchdog) begin
        $fatal(1, "tb_hn_prp: no request finished for %0d cycles, %0d open", Watchdog, sb.size());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  bit stop_drive = 1'b0;
  int epoch_gen = 0;
  int tag_base = 0;

  // The command fields the tracker hands over with a request
  function automatic hn_pi_cmd_t pi_fields(prp_cmd c);
    hn_pi_cmd_t p;
    p = '0;
    p.fmt.valid = 1'b1;
    p.fmt.ext = c.ext;
    p.fmt.pi_first = 1'($urandom());
    p.fmt.pi_type = c.pract ? 2'($urandom_range(1, 3)) : 2'($urandom_range(0, 3));
    p.fmt.md_units = MdUnitW'(c.mdu);
    p.fmt.lbads = 2'(c.lbads);
    p.pract = c.pract;
    p.prchk = (p.fmt.pi_type != 0) ? 3'($urandom()) : 3'b000;
    p.ilbrt = $urandom();
    p.lbat = 16'($urandom());
    p.lbatm = 16'($urandom());
    p.mptr = c.mptr;
    return p;
  endfunction

  // Formats without metadata: no namespace, or one with no metadata bytes
  function automatic hn_pi_cmd_t no_md_fields();
    hn_pi_cmd_t p;
    if (!PiEn || $urandom_range(0, 2) == 0) return '0;
    p = '0;
    p.fmt.valid = ($urandom_range(0, 3) != 0);
    p.fmt.ext = 1'($urandom());
    p.fmt.lbads = 2'($urandom());
    p.fmt.md_units = p.fmt.valid ? '0 : MdUnitW'($urandom_range(1, 16));
    p.pract = 1'($urandom());
    p.mptr = rand64();
    return p;
  endfunction

  // Offer one request and wait for it to be taken
  task automatic send(prp_cmd c, int off, int len);
    prp_exp e;
    int reqid;
    int buf_addr;
    hn_pi_mark_t mark;
    reqid = c.next_reqid++;
    buf_addr = 4 * $urandom_range(0, 16383);
    if (c.pi) begin
      int span = (len / c.dsize) * (c.dsize + c.msize);
      buf_addr = 4 * $urandom_range(0, (65536 - span) / 4);
      e = expect_pi(c, off, len, buf_addr, reqid);
      cov_map[c.map]++;
    end else begin
      e = c.sgl ? expect_sgl(c, off, len, buf_addr, reqid)
                : expect_req(c, off, len, buf_addr, reqid);
    end
    mark = hn_pi_mark_t'($urandom());
    e.mark = PiEn ? mark : '0;
    xfer = '0;
    xfer.req.tag = TagW'(c.tag);
    xfer.req.gen = GenW'(c.gen);
    xfer.req.reqid = ReqIdW'(reqid);
    xfer.req.fw = c.fw;
    xfer.req.total = XferLenW'(c.total);
    xfer.req.offset = XferLenW'(off);
    xfer.req.length = XferLenW'(len);
    xfer.req.buf_addr = BufAddrW'(buf_addr);
    xfer.to_host = c.to_host;
    xfer.psdt = c.sgl ? c.psdt : PsdtPrp;
    xfer.dptr1 = c.prp1;
    xfer.dptr2 = c.prp2;
    xfer.mark = mark;
    xfer.pi = c.pi ? pi_fields(c) : no_md_fields();
    if (c.pi) xfer.req.total = XferLenW'(c.data_total);
    xfer_valid = 1'b1;
    while (!(xfer_ready && rst_ni) && !stop_drive) @(negedge clk_i);
    e.timed = timed_next;
    e.strict = strict_next;
    if (strict_next && !c.sgl && !c.pi && c.pages > 2 && lost_from >= 0) begin
      // Pages k of the request need list entry k - 1
      longint unsigned o = c.prp1 % page_size;
      longint unsigned last = (o + longint'(off) + longint'(len) - 1) / page_size;
      e.must_err = (last >= 1) && (last - 1 >= longint'(lost_from));
      e.err_sc = e.must_err ? ScDataXferError : 0;
    end
    if (!c.sgl) mark_command(c);
    if (!stop_drive) begin
      sb[e.key] = e;
      if (open_reqs.exists(c)) open_reqs[c]++;
      else open_reqs[c] = 1;
      open_since[e.key] = cycle;
      last_progress = cycle;
      if (c.pages > 2 || c.sgl) begin
        if (open_list_cmds.exists(c)) open_list_cmds[c]++;
        else open_list_cmds[c] = 1;
        if (open_list_cmds.size() > Contexts) cov_evict_window++;
      end
    end
    @(negedge clk_i);
    xfer_valid = 1'b0;
  endtask

  function automatic kind_e pick_kind(int n);
    if ($urandom_range(0, 5) != 0) return KindGood;
    return kind_e'(1 + (n % (int'(NumKinds) - 1)));
  endfunction

  int sgl_rotor = 0;
  int pi_rotor = 0;

  int pi_sgl_rotor = 0;

  // Planted faults of commands with metadata take turns of their own. A short
  // SGL is left out, because its total is not the host bytes of whole blocks.
  function automatic kind_e pi_kind();
    if ($urandom_range(0, 3) != 0) return KindGood;
    pi_rotor++;
    return kind_e'(1 + (pi_rotor % (int'(NumKinds) - 1)));
  endfunction

  function automatic sgl_kind_e pi_sgl_kind();
    if ($urandom_range(0, 2) != 0) return SglGood;
    do begin
      pi_sgl_rotor++;
    end while (sgl_kind_e'(1 + (pi_sgl_rotor % (int'(NumSglKinds) - 1))) == SglShort);
    return sgl_kind_e'(1 + (pi_sgl_rotor % (int'(NumSglKinds) - 1)));
  endfunction

  // Planted SGL faults take turns
  function automatic sgl_kind_e next_sgl_error();
    sgl_rotor++;
    return sgl_kind_e'(1 + (sgl_rotor % (int'(NumSglKinds) - 1)));
  endfunction

  // Run ncmds commands with up to Window in progress, their requests interleaved.
  task automatic traffic(int ncmds);
    prp_cmd win[$];
    int made = 0;
    while ((made < ncmds || win.size() > 0) && !stop_drive) begin
      int w;
      while (win.size() < Window && made < ncmds) begin
        prp_cmd c;
        if (PiEn && $urandom_range(0, 2) == 0) begin
          bit sgl = SglEn && ($urandom_range(0, 9) < 4);
          c = new_pi_cmd(
              (tag_base + made) % NumTags,
              epoch_gen % 16,
              sgl,
              -1,
              0,
              -1,
              pi_kind(),
              pi_sgl_kind()
          );
          plan_pi_requests(c);
        end else if (SglEn && $urandom_range(0, 9) < 4) begin
          c = new_sgl_cmd(
              (tag_base + made) % NumTags,
              epoch_gen % 16,
              ($urandom_range(
                  0, 2) != 0) ? SglGood : next_sgl_error()
          );
          cov_followed += c.followed;
        end else begin
          c = new_cmd((tag_base + made) % NumTags, epoch_gen % 16, pick_kind(made));
        end
        if (!c.pi) plan_requests(c);
        win.push_back(c);
        made++;
      end
      w = $urandom_range(0, win.size() - 1);
      send(win[w], win[w].req_off[0], win[w].req_len[0]);
      void'(win[w].req_off.pop_front());
      void'(win[w].req_len.pop_front());
      if (win[w].req_off.size() == 0) begin
        if (free_in_traffic) free_wait.push_back(win[w]);
        win.delete(w);
      end
      if ($urandom_range(0, 7) == 0) repeat ($urandom_range(1, 6)) @(negedge clk_i);
    end
    tag_base += ncmds;
  endtask

  task automatic traffic_burst(int ncmds);
    for (int n = 0; n < ncmds; n++) begin
      prp_cmd c;
      c = new_cmd((tag_base + n) % NumTags, epoch_gen % 16, KindGood);
      send(c, 0, c.total);
    end
    tag_base += ncmds;
  endtask

  task automatic wait_drained();
    while (sb.size() != 0) @(negedge clk_i);
  endtask

  function automatic int next_tag();
    return (tag_base++) % NumTags;
  endfunction

  // While the first request of a 128 KiB command is held parked, the whole
  // list is read, so the later requests of the command read nothing. The
  // request has more pieces than the host mapping stage holds, so it stays
  // parked in both builds until descriptors are taken again.
  task automatic read_ahead();
    prp_cmd c;
    int earlier;
    force_list = 1'b1;
    c = new_cmd(next_tag(), epoch_gen % 16, KindGood, 131072, 0);
    force_list = 1'b0;
    desc_block = 1'b1;
    send(c, 0, 16 * int'(page_size));
    repeat (8000) @(negedge clk_i);
    desc_block = 1'b0;
    wait_drained();
    earlier = list_ars;
    for (int off = 16 * int'(page_size); off < c.total; off += int'(page_size)) begin
      send(c, off, int'(page_size));
    end
    wait_drained();
    if (list_ars != earlier) begin
      fail($sformatf("%0d list reads after the first request of a command", list_ars - earlier));
    end
  endtask

  // Directed cases of the host map, at 4 KiB pages, one request at a time
  task automatic pi_directed();
    prp_cmd c;

    // 16 blocks of 512+8 extended with PRACT clear take 8,320 host bytes on
    // three pages, so PRP2 is a list
    c = new_pi_cmd(next_tag(), epoch_gen % 16, 1'b0, PiConv, 16, 0, KindGood, SglGood, 0, 1);
    if (c.total != 8320 || c.pages != 3) fail("the 16-block extended case is not on three pages");
    want_descs_next = 3;
    send(c, 0, 8192);
    wait_drained();

    // The same in two requests, the second from host byte 4,160 across a page end
    c = new_pi_cmd(next_tag(), epoch_gen % 16, 1'b0, PiConv, 16, 0, KindGood, SglGood, 0, 1);
    want_descs_next = 2;
    send(c, 0, 4096);
    wait_drained();
    send(c, 4096, 4096);
    wait_drained();
    want_descs_next = -1;

    // Interleaved host bytes through an SGL, in rising requests
    if (SglEn) begin
      c = new_pi_cmd(next_tag(), epoch_gen % 16, 1'b1, PiConv, 32, -1, KindGood, SglGood, 0, 2);
      send(c, 0, 4096);
      wait_drained();
      send(c, 4096, 8192);
      wait_drained();
      send(c, 12288, 4096);
      wait_drained();
    end

    // Host data only: 512-byte blocks into 520-byte slots, a block across a page end
    c = new_pi_cmd(next_tag(), epoch_gen % 16, 1'b0, PiGap, 16, 256, KindGood, SglGood, 0);
    send(c, 0, 8192);
    wait_drained();
    send(c, 3584, 1024);
    wait_drained();

    // 4 KiB blocks, each across two pages
    c = new_pi_cmd(next_tag(), epoch_gen % 16, 1'b0, PiGap, 4, 2048, KindGood, SglGood, 3);
    send(c, 0, 16384);
    wait_drained();

    // Separate metadata across a 4 KiB boundary where the address carries
    // through bit 41, then from an offset whose sum carries the same way
    c = new_pi_cmd(next_tag(), epoch_gen % 16, 1'b0, PiMeta, 40, -1, KindGood, SglGood, 0, 2);
    c.mptr = 64'h0000_01FF_FFFF_FF00;
    send(c, 0, 10240);
    wait_drained();
    send(c, 10240, 10240);
    wait_drained();

    // MPTR 8 bytes below a 4 KiB boundary, then 8 KiB of metadata over three pages
    c = new_pi_cmd(next_tag(), epoch_gen % 16, 1'b0, PiMeta, 8, -1, KindGood, SglGood, 0, 1);
    c.mptr = new_page() + 64'd4088;
    next_page += 64'h2_0000;
    send(c, 0, 4096);
    wait_drained();
    c = new_pi_cmd(next_tag(), epoch_gen % 16, 1'b0, PiMeta, 64, -1, KindGood, SglGood, 0, 16);
    c.mptr = new_page() + 64'd4088;
    next_page += 64'h2_0000;
    want_descs_next = -1;
    send(c, 0, 32768);
    wait_drained();

    // A pointer error ends the request before its metadata run
    c = new_pi_cmd(next_tag(), epoch_gen % 16, 1'b0, PiMeta, 4, -1, KindBadPrp1, SglGood);
    want_descs_next = 1;
    send(c, 0, c.data_total);
    wait_drained();
    want_descs_next = -1;

    // Separate with PRACT and 8 bytes of metadata: no metadata run
    c = new_pi_cmd(next_tag(), epoch_gen % 16, 1'b0, PiSep, 8, -1, KindGood, SglGood);
    send(c, 0, c.data_total);
    wait_drained();
  endtask

  // Good SGL commands one at a time, each in requests of rising offset sent
  // one after another; the walk position is kept, so no descriptor is read twice
  task automatic rising_walks(int ncmds);
    int made = 0;
    while (made < ncmds) begin
      prp_cmd c;
      int off = 0;
      int parts;
      int sent = 0;
      c = new_sgl_cmd(tag_base % NumTags, epoch_gen % 16, SglGood);
      tag_base++;
      if (c.planted_sc != 0 || c.followed == 0) continue;
      parts = $urandom_range(2, 6);
      read_chunk.delete();
      count_reads = 1'b1;
      while (off < c.total) begin
        int len;
        len = 4 * $urandom_range(1, (c.total / parts + 3) / 4);
        if (off + len > c.total) len = c.total - off;
        send(c, off, len);
        wait_drained();
        off += len;
        sent++;
      end
      count_reads = 1'b0;
      if (sent > 1) cov_rising++;
      made++;
    end
  endtask

  // Controller reset of the unit: abort, drain, clear, new page size
  task automatic controller_reset(int mps);
    ctrl.data_abort = 1'b1;
    begin
      longint unsigned waited = 0;
      do begin
        @(negedge clk_i);
        waited++;
        if (waited > Watchdog) $fatal(1, "tb_hn_prp: not idle %0d cycles into a controller reset", waited);
      end while (!idle);
    end
    @(negedge clk_i);
    ctrl.clear = 1'b1;
    @(negedge clk_i);
    ctrl.clear = 1'b0;
    ctrl.data_abort = 1'b0;
    ctrl.mps = 4'(mps);
    page_size = 64'h1000 << mps;
    next_page = (rand64() & 64'h0000_FFFF_FFF0_0000) | 64'h0001_0000_0000_0000;
    needed_line.delete();
    err_line.delete();
    freed_line.delete();
    free_wait.delete();
    free_due.delete();
    epoch_gen++;
  endtask

  // Reset while requests and list reads are in flight
  task automatic reset_in_traffic(int ncmds, int after);
    fork
      traffic(ncmds);
      begin
        repeat (after) @(posedge clk_i);
        @(negedge clk_i);
        stop_drive = 1'b1;
        rst_ni = 1'b0;
      end
    join
    repeat (3) @(posedge clk_i);
    sb.delete();
    open_reqs.delete();
    free_wait.delete();
    free_due.delete();
    open_since.delete();
    open_list_cmds.delete();
    needed_line.delete();
    err_line.delete();
    epoch_gen++;
    cov_reset++;
    stop_drive = 1'b0;
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // LIST HINTS
  // ---------------------------------------------------------------------------
  int cov_hint;
  int cov_hint_err;

  // The hint of a command's release: its whole transfer, offset 0, no buffer.
  // A total given here stands for a hint counted in other blocks than the FTL's.
  task automatic send_hint(prp_cmd c, int total = 0);
    hint = '0;
    hint.req.tag = TagW'(c.tag);
    hint.req.gen = GenW'(c.gen);
    hint.req.total = XferLenW'((total > 0) ? total : c.pi ? c.data_total : c.total);
    hint.req.length = hint.req.total;
    hint.to_host = c.to_host;
    hint.psdt = PsdtPrp;
    hint.dptr1 = c.prp1;
    hint.dptr2 = c.prp2;
    hint.pi = c.pi ? pi_fields(c) : no_md_fields();
    hint_valid = 1'b1;
    @(negedge clk_i);
    hint_valid = 1'b0;
    hint = '0;
    cov_hint++;
  endtask

  task automatic wait_idle();
    longint unsigned waited = 0;
    repeat (4) @(negedge clk_i);
    while (!idle) begin
      @(negedge clk_i);
      waited++;
      if (waited > Watchdog) $fatal(1, "tb_hn_prp: not idle %0d cycles after a hint", waited);
    end
  endtask

  // Lines that hold the entries and page pointers of a command's list
  function automatic void list_lines(prp_cmd c, ref bit lines[longint unsigned]);
    lines.delete();
    foreach (c.entry_at[i]) lines[c.entry_at[i]>>5] = 1'b1;
    foreach (c.chain_at[i]) lines[c.chain_at[i]>>5] = 1'b1;
  endfunction

  function automatic int reads_of(prp_cmd c);
    bit lines [longint unsigned];
    int n = 0;
    list_lines(c, lines);
    foreach (lines[l]) if (read_count.exists(l)) n += read_count[l];
    return n;
  endfunction

  // List entries a hint of the given host bytes reads, 0 without a list
  function automatic int hint_entries(prp_cmd c, longint unsigned total);
    longint unsigned pages = ((c.prp1 % page_size) + total + page_size - 1) / page_size;
    return (pages > 2) ? int'(pages) - 1 : 0;
  endfunction

  // Qwords of the list, entries and page pointers in walk order, that a hint
  // of count entries reads before any request. The hint chains where more
  // entries remain than its page holds, so up to its last entry it walks the
  // host's list. Where its count ends on the last qword of a list page, that
  // qword waits for a request's total and is left out.
  function automatic void hint_qwords(prp_cmd c, int count, ref longint unsigned qwords[$],
                                      output bit held);
    longint unsigned at = c.prp2;
    int index = 0;
    qwords.delete();
    held = 1'b0;
    if (count < 2) return;
    while (index < count) begin
      int left = int'((page_size - at % page_size) / 8);
      if (count - index > left) begin
        longint unsigned pointer = at + 64'(8 * (left - 1));
        bit listed = 1'b0;
        for (int q = 0; q < left; q++) qwords.push_back(at + 64'(8 * q));
        foreach (c.chain_at[p]) if (c.chain_at[p] == pointer) listed = 1'b1;
        if (!listed) begin
          fail($sformatf("tag %0d: a hint of %0d entries chains at %h, no pointer of the list",
                         c.tag, count, pointer));
          return;
        end
        index += left - 1;
        at = qmem[pointer>>3];
      end else begin
        for (int q = 0; q < count - index; q++) qwords.push_back(at + 64'(8 * q));
        held  = (count - index == left);
        index = count;
      end
    end
    if (held) void'(qwords.pop_back());
  endfunction

  function automatic bit hint_held(prp_cmd c, int count);
    longint unsigned qwords[$];
    bit held;
    hint_qwords(c, count, qwords, held);
    return held;
  endfunction

  // Each line of the qwords a hint reads was read once, and no other line of
  // the list was read
  function automatic void check_hint_reads(prp_cmd c, int count, string what);
    longint unsigned qwords[$];
    bit held;
    bit want[longint unsigned];
    bit lines[longint unsigned];
    hint_qwords(c, count, qwords, held);
    foreach (qwords[i]) want[qwords[i]>>5] = 1'b1;
    list_lines(c, lines);
    foreach (lines[l]) begin
      int seen = read_count.exists(l) ? read_count[l] : 0;
      if (seen != int'(want.exists(l))) begin
        fail($sformatf("%s: list line %h read %0d times before any request, want %0d%s", what,
                       l << 5, seen, want.exists(l), held ? " (hint ends on a page end)" : ""));
        break;
      end
    end
  endfunction

  function automatic prp_cmd list_cmd(int total, int off);
    prp_cmd c;
    force_list = 1'b1;
    c = new_cmd(next_tag(), epoch_gen % 16, KindGood, total, off);
    force_list = 1'b0;
    return c;
  endfunction

  // Requests of four pages each in offset order, each drained before the next
  task automatic send_in_order(prp_cmd c);
    int step = 4 * int'(page_size);
    for (int off = 0; off < c.total; off += step) begin
      send(c, off, (c.total - off < step) ? c.total - off : step);
      wait_drained();
    end
  endtask

  task automatic hint_cases();
    prp_cmd c;
    prp_cmd held[$];
    int reads_before;

    // A hint reads the whole list, chained pages included, before any request,
    // and the requests that follow read nothing more. Where the list ends on
    // the last qword of a list page, the first request reads that qword alone.
    controller_reset(0);
    read_count.delete();
    c = list_cmd(131072 + 4 * $urandom_range(1, 1023), 4 * $urandom_range(0, 1023));
    mark_command(c);
    send_hint(c);
    wait_idle();
    check_hint_reads(c, c.pages - 1, "hinted command");
    reads_before = list_ars;
    send_in_order(c);
    if (list_ars - reads_before != int'(hint_held(c, c.pages - 1)))
      fail($sformatf("%0d list reads after a hint", list_ars - reads_before));

    // With metadata interleaved, the host bytes decide the entries read
    if (PiEn) begin
      read_count.delete();
      c = new_pi_cmd(next_tag(), epoch_gen % 16, 1'b0, PiConv, 248, 0, KindGood, SglGood, 0, 1);
      if (c.pages != 32) fail($sformatf("248 blocks of 520 bytes on %0d pages, want 32", c.pages));
      mark_command(c);
      send_hint(c);
      wait_idle();
      check_hint_reads(c, c.pages - 1, "hinted command with metadata");
      reads_before = list_ars;
      for (int blk = 0; blk < 248; blk += 31) begin
        send(c, blk * 512, 31 * 512);
        wait_drained();
      end
      if (list_ars - reads_before != int'(hint_held(c, c.pages - 1)))
        fail($sformatf("%0d list reads after a hint with metadata", list_ars - reads_before));
    end

    // Hints of as many commands as contexts take every context. The next hint
    // finds none empty or spent and is dropped, so its lines, not marked as
    // needed, must not be read, and its requests read the list as before.
    controller_reset(0);
    read_count.delete();
    held.delete();
    for (int n = 0; n < Contexts; n++) begin
      held.push_back(list_cmd(65536, 0));
      mark_command(held[n]);
      send_hint(held[n]);
      repeat ($urandom_range(0, 3)) @(negedge clk_i);
    end
    wait_idle();
    foreach (held[n]) begin
      check_hint_reads(held[n], held[n].pages - 1, "one of as many hints as contexts");
    end
    c = list_cmd(65536, 0);
    send_hint(c);
    wait_idle();
    reads_before = list_ars;
    send_in_order(c);
    if (reads_of(c) == 0) fail("the requests of a dropped hint read no list");
    if (list_ars == reads_before) fail("no list read after a dropped hint");

    // The last hinted command runs to its end without a read, but the one of a
    // last qword held at a page end, which leaves its context spent, and the
    // next hint takes a spent context
    c = held[Contexts-1];
    reads_before = list_ars;
    send_in_order(c);
    if (list_ars - reads_before != int'(hint_held(c, c.pages - 1)))
      fail($sformatf("%0d list reads by the last hinted command", list_ars - reads_before));
    read_count.delete();
    c = list_cmd(98304, 0);
    mark_command(c);
    send_hint(c);
    wait_idle();
    check_hint_reads(c, c.pages - 1, "hint on a spent context");
    reads_before = list_ars;
    send_in_order(c);
    if (list_ars - reads_before != int'(hint_held(c, c.pages - 1)))
      fail($sformatf("%0d list reads after a hint on a spent context", list_ars - reads_before));

    // An AXI error on a hint's read: the requests whose entries arrived before
    // the failed beat are served, and every one that needs a later entry fails
    controller_reset(0);
    begin
      int tries = 0;
      do begin
        err_line.delete();
        force_list = 1'b1;
        c = new_cmd(next_tag(), epoch_gen % 16, KindAxiErr, 4096 * $urandom_range(12, 60), 0);
        force_list = 1'b0;
        lost_from = -1;
        foreach (c.reach_sc[i]) if (c.reach_sc[i] != 0 && lost_from < 0) lost_from = i;
        tries++;
      end while ((lost_from < 8 || lost_from > c.pages - 6) && tries < 100);
      if (tries == 100) fail("no list error far enough inside a list");
    end
    mark_command(c);
    send_hint(c);
    wait_idle();
    strict_next = 1'b1;
    send_in_order(c);
    strict_next = 1'b0;
    lost_from   = -1;
    err_line.delete();
    cov_hint_err++;
  endtask

  // ---------------------------------------------------------------------------
  // TAG FREES
  // ---------------------------------------------------------------------------
  int cov_free;

  // The tracker takes the free of a command's tag. Its list lines may be read
  // for FreeLag cycles more, and never after that.
  task automatic send_free(prp_cmd c);
    bit lines[longint unsigned];
    free_valid = 1'b1;
    free_tag   = TagW'(c.tag);
    @(posedge clk_i);
    if (!c.sgl) begin
      list_lines(c, lines);
      foreach (lines[l]) freed_line[l] = cycle;
    end
    @(negedge clk_i);
    free_valid = 1'b0;
    free_tag   = '0;
    cov_free++;
  endtask

  // In traffic, a command's tag is freed a few cycles after its last request
  // has finished, as the tracker frees it after the completion.
  initial begin
    forever begin
      int ready;
      prp_cmd c;
      @(negedge clk_i);
      ready = -1;
      foreach (free_wait[i]) begin
        c = free_wait[i];
        if (!free_due.exists(c) && !open_reqs.exists(c)) begin
          free_due[c] = cycle + 64'($urandom_range(4, 40));
        end
        if (ready < 0 && free_due.exists(c) && free_due[c] <= cycle) ready = i;
      end
      if (ready >= 0 && rst_ni && !ctrl.data_abort) begin
        c = free_wait[ready];
        free_wait.delete(ready);
        free_due.delete(c);
        send_free(c);
      end
    end
  end

  // Commands of one page or two, which need no context, take the tag through
  // the 15 generations between two commands with the same owner.
  task automatic cycle_generations(int tag, int gen);
    for (int k = 1; k < 16; k++) begin
      prp_cmd c;
      c = new_cmd(tag, (gen + k) % 16, KindGood, 4096 * $urandom_range(1, 2), 0);
      send_in_order(c);
      send_free(c);
    end
  endtask

  function automatic prp_cmd own_list(int tag, int gen);
    prp_cmd c;
    force_list = 1'b1;
    c = new_cmd(tag, gen, KindGood, 65536, 0);
    force_list = 1'b0;
    return c;
  endfunction

  function automatic prp_cmd chained_cmd(int tag, int gen);
    prp_cmd c;
    force_list = 1'b1;
    do begin
      c = new_cmd(tag, gen, KindGood, 262144, 0);
    end while (c.chains == 0);
    force_list = 1'b0;
    return c;
  endfunction

  // A command whose list is held when its tag is freed, then the command 16
  // generations later with the same tag and generation and a list of its own.
  // Every piece of the later one must come from its own list.
  task automatic stale_owner_cases();
    prp_cmd a;
    prp_cmd b;
    int tag;
    int gen;

    // Hinted, list read, no request
    controller_reset(0);
    tag = next_tag();
    gen = epoch_gen % 16;
    a   = own_list(tag, gen);
    mark_command(a);
    send_hint(a);
    wait_idle();
    send_free(a);
    cycle_generations(tag, gen);
    b = own_list(tag, gen);
    mark_command(b);
    send_hint(b);
    wait_idle();
    send_in_order(b);
    send_free(b);
    $display("tb_hn_prp: stale owner of a hinted list, %0d errors", errors);

    // Run to its end, so its context is spent
    controller_reset(0);
    tag = next_tag();
    gen = epoch_gen % 16;
    a   = own_list(tag, gen);
    send_in_order(a);
    send_free(a);
    cycle_generations(tag, gen);
    b = own_list(tag, gen);
    send_in_order(b);
    send_free(b);
    $display("tb_hn_prp: stale owner of a spent list, %0d errors", errors);

    // An SGL walk kept at the end of a first request
    if (SglEn) begin
      int split;
      controller_reset(0);
      tag = next_tag();
      gen = epoch_gen % 16;
      do begin
        a = new_sgl_cmd(tag, gen, SglGood);
      end while (a.planted_sc != 0 || a.followed == 0 || a.total < 64);
      split = 4 * $urandom_range(1, a.total / 8);
      send(a, 0, split);
      wait_drained();
      send_free(a);
      cycle_generations(tag, gen);
      do begin
        b = new_sgl_cmd(tag, gen, SglGood);
      end while (b.planted_sc != 0 || b.total <= split);
      send(b, split, b.total - split);
      wait_drained();
      send(b, 0, split);
      wait_drained();
      send_free(b);
      $display("tb_hn_prp: stale owner of an SGL walk, %0d errors", errors);
    end
  endtask

  // A hinted command is freed with the read of its list open. No read of that
  // list follows, and the late beats land in no context: the next command
  // with the same tag and generation gets only its own entries.
  task automatic freed_in_read();
    prp_cmd a;
    prp_cmd b;
    int tag;
    int gen;
    int reads_before;
    longint unsigned waited = 0;
    controller_reset(0);
    tag = next_tag();
    gen = epoch_gen % 16;
    a   = chained_cmd(tag, gen);
    mark_command(a);
    slow_reads   = 1'b1;
    reads_before = list_ars;
    send_hint(a);
    while (list_ars == reads_before) begin
      @(negedge clk_i);
      waited++;
      if (waited > Watchdog) $fatal(1, "tb_hn_prp: no list read after a hint");
    end
    repeat (20) @(negedge clk_i);
    begin
      bit lines[longint unsigned];
      bit open = 1'b0;
      list_lines(a, lines);
      foreach (rd_open[id]) if (rd_open[id] && lines.exists(rd_line[id])) open = 1'b1;
      if (!open) fail("no read of the list open at its tag free");
    end
    send_free(a);
    b = chained_cmd(tag, gen);
    mark_command(b);
    send_hint(b);
    slow_reads = 1'b0;
    wait_idle();
    send_in_order(b);
    send_free(b);
  endtask

  // A hint that waits at the input behind requests when its tag is freed is
  // dropped, so its list, marked as needed by no one, is never read.
  task automatic freed_while_waiting();
    prp_cmd a;
    int tag;
    int stuck = 0;
    bit sent_all = 1'b0;
    controller_reset(0);
    tag = next_tag();
    a = chained_cmd(tag, epoch_gen % 16);
    desc_block = 1'b1;
    fork
      begin
        for (int n = 0; n < 24; n++) begin
          prp_cmd c;
          c = new_cmd(next_tag(), epoch_gen % 16, KindGood, 4096, 0);
          send(c, 0, c.total);
        end
        sent_all = 1'b1;
      end
      begin
        while (stuck < 8 && !sent_all) begin
          @(negedge clk_i);
          stuck = (xfer_valid && !xfer_ready) ? stuck + 1 : 0;
        end
        if (sent_all) fail("requests never held at the input");
        send_hint(a);
        repeat (2) @(negedge clk_i);
        if (!xfer_valid || xfer_ready) fail("the hint was not held at the input at its free");
        send_free(a);
        repeat (6) @(negedge clk_i);
        desc_block = 1'b0;
      end
    join
    wait_drained();
    wait_idle();
    if (reads_of(a) != 0)
      fail($sformatf("%0d beats read of a list freed at the input", reads_of(a)));
  endtask

  // Requests of one page that the engine takes while no descriptor leaves it
  task automatic held_capacity(output int taken);
    bit stop_fill = 1'b0;
    int stuck = 0;
    taken = 0;
    desc_block = 1'b1;
    fork
      while (!stop_fill) begin
        prp_cmd c;
        c = new_cmd(next_tag(), epoch_gen % 16, KindGood, 4096, 0);
        send(c, 0, c.total);
        if (!stop_fill) taken++;
      end
      begin
        while (stuck < 16) begin
          @(negedge clk_i);
          stuck = (xfer_valid && !xfer_ready) ? stuck + 1 : 0;
        end
        stop_fill  = 1'b1;
        desc_block = 1'b0;
      end
    join
    wait_drained();
    wait_idle();
  endtask

  // A hint takes the last place the engine has while descriptors are held,
  // so it waits between the input and placement. The free of its tag drops
  // it, with the tag kept in the engine's list, or after four frees of other
  // tags have filled that list.
  task automatic freed_in_flight(int others);
    prp_cmd a;
    prp_cmd other;
    int capacity;
    controller_reset(0);
    held_capacity(capacity);
    a = chained_cmd(next_tag(), epoch_gen % 16);
    desc_block = 1'b1;
    for (int n = 0; n < capacity - 1; n++) begin
      prp_cmd c;
      c = new_cmd(next_tag(), epoch_gen % 16, KindGood, 4096, 0);
      send(c, 0, c.total);
    end
    repeat (20) @(negedge clk_i);
    send_hint(a);
    repeat (8) @(negedge clk_i);
    for (int n = 0; n < others; n++) begin
      other = new_cmd(next_tag(), epoch_gen % 16, KindGood, 4096, 0);
      send_free(other);
    end
    send_free(a);
    repeat (6) @(negedge clk_i);
    desc_block = 1'b0;
    wait_drained();
    wait_idle();
    if (reads_of(a) != 0)
      fail($sformatf("%0d beats read of a list freed on its way to placement", reads_of(a)));
  endtask

  task automatic tag_free_cases();
    int earlier = errors;
    stale_owner_cases();
    $display("tb_hn_prp: stale owners, %0d errors", errors - earlier);
    earlier = errors;
    freed_in_read();
    $display("tb_hn_prp: free with a list read open, %0d errors", errors - earlier);
    earlier = errors;
    freed_while_waiting();
    $display("tb_hn_prp: free of a waiting hint, %0d errors", errors - earlier);
    earlier = errors;
    freed_in_flight(0);
    $display("tb_hn_prp: free of a hint on its way, %0d errors", errors - earlier);
    earlier = errors;
    freed_in_flight(4);
    $display("tb_hn_prp: free of a hint on its way after four others, %0d errors",
             errors - earlier);
  endtask

  // ---------------------------------------------------------------------------
  // HINTS SHORTER THAN THE TRANSFER
  // ---------------------------------------------------------------------------
  // Without a format a hint counts blocks of 512 bytes. Where the FTL's blocks
  // are larger, the hint's count can end on the last qword of a list page that
  // is really the pointer to the next list page.
  int cov_short_pointer;  // the held qword is a page pointer
  int cov_short_entry;  // the held qword is the last entry of the request's list
  int cov_short_later;  // the held qword is on the second list page or a later one
  int cov_short_prp2;  // PRP2 is a page's last qword, and the hint chains from it
  int cov_short_pages;  // the hint counts two pages and reads no list
  int cov_short_mps[5];

  // First and last list line of each list page
  function automatic void set_span(prp_cmd c);
    span_lo.delete();
    span_hi.delete();
    for (int p = 0; p <= c.chains; p++) begin
      longint unsigned low = 64'hFFFF_FFFF_FFFF_FFFF;
      longint unsigned high = 0;
      foreach (c.entry_at[i]) begin
        if (c.entry_page[i] == p && c.entry_at[i] < low) low = c.entry_at[i];
        if (c.entry_page[i] == p && c.entry_at[i] > high) high = c.entry_at[i];
      end
      if (p < c.chains) begin
        if (c.chain_at[p] < low) low = c.chain_at[p];
        if (c.chain_at[p] > high) high = c.chain_at[p];
      end
      span_lo.push_back(low >> 5);
      span_hi.push_back(high >> 5);
    end
    span_on = 1'b1;
  endfunction

  function automatic longint unsigned pages_of(int offset, longint unsigned bytes);
    return (longint'(offset) + bytes + page_size - 1) / page_size;
  endfunction

  // A command whose hint of 512-byte blocks counts up to the last qword of
  // list page `page` (0 is the page of PRP2), after `prior` entries on that
  // page. Each earlier list page holds up to two entries and its pointer. The
  // first holds its pointer alone for an even prior count but 0, and an entry
  // or two for 0, so that the hint needs a list. With last set, that qword is
  // also the last entry of the request's list, else the list goes on past it.
  function automatic prp_cmd short_hint_cmd(int prior, int page, bit last, int blocks,
                                            output int hint_total);
    prp_cmd c;
    int offset;
    int count;
    int total = 0;
    int low;
    int high;
    bit built;
    offset = ($urandom_range(0, 2) == 0) ? 4 * $urandom_range(1, 1023) : 0;
    if (blocks > 0) offset = 0;
    list_offs.delete();
    count = prior + 1;
    for (int k = 0; k < page; k++) begin
      int qwords = $urandom_range(1, 3);
      if (k == 0 && prior == 0) qwords = $urandom_range(2, 3);
      else if (k == 0 && prior % 2 == 0) qwords = 1;
      list_offs.push_back(int'(page_size) - 8 * qwords);
      count += qwords - 1;
    end
    list_offs.push_back(int'(page_size) - 8 * (prior + 1));

    // Blocks of the hint, whose host bytes need count entries
    low  = int'((longint'(count) * page_size - longint'(offset)) / 512) + 1;
    high = int'((longint'(count + 1) * page_size - longint'(offset)) / 512);
    if (blocks == 0) blocks = $urandom_range(low, high);
    hint_total = 512 * blocks;

    // The request counts the same blocks in the FTL's size, the largest that
    // fits 256 KiB, else any total that needs more entries
    if (last) begin
      high  = int'(longint'(count + 1) * page_size) - offset;
      total = hint_total;
      if ($urandom_range(0, 1) == 0) total += 4 * $urandom_range(0, (high - hint_total) / 4);
    end else begin
      for (int size = 4096; size >= 1024 && total == 0; size /= 2) begin
        if (size * blocks <= 262144) total = size * blocks;
      end
      if (total == 0 || pages_of(offset, total) <= count + 1) begin
        low   = int'((longint'(count + 1) * page_size - longint'(offset)) / 512) + 1;
        total = 512 * $urandom_range(low, 512);
      end
    end
    c = new_cmd(next_tag(), epoch_gen % 16, KindGood, total, offset);
    list_offs.delete();

    // The case is what it claims to be
    built = (hint_entries(c, hint_total) == ((count < 2) ? 0 : count));
    if (count >= 2 && !hint_held(c, count)) built = 1'b0;
    if (last && (c.pages - 1 != count || c.entry_at[count-1] % page_size != page_size - 8)) begin
      built = 1'b0;
    end
    if (!last && (c.pages - 1 <= count || c.chains <= page)) built = 1'b0;
    if (!built) begin
      fail($sformatf("short hint case of %0d entries before the end of list page %0d not built",
                     prior, page));
    end
    return c;
  endfunction

  // After the first request and the reads it lets on, each line of the list
  // was read once, and the line of the qword the hint held once more where the
  // hint had read that line for an earlier qword
  function automatic void check_list_reads(prp_cmd c, ref longint unsigned early[$], string what);
    bit early_qword[longint unsigned];
    bit early_line[longint unsigned];
    bit late_line[longint unsigned];
    bit lines[longint unsigned];
    foreach (early[i]) begin
      early_qword[early[i]]   = 1'b1;
      early_line[early[i]>>5] = 1'b1;
    end
    foreach (c.entry_at[i]) begin
      if (!early_qword.exists(c.entry_at[i])) late_line[c.entry_at[i]>>5] = 1'b1;
    end
    foreach (c.chain_at[i]) begin
      if (!early_qword.exists(c.chain_at[i])) late_line[c.chain_at[i]>>5] = 1'b1;
    end
    list_lines(c, lines);
    foreach (lines[l]) begin
      int seen = read_count.exists(l) ? read_count[l] : 0;
      int want = int'(early_line.exists(l)) + int'(late_line.exists(l));
      if (seen != want) begin
        fail($sformatf("%s: list line %h read %0d times, want %0d", what, l << 5, seen, want));
        break;
      end
    end
  endfunction

  task automatic check_stays_idle(int cycles, string what);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk_i);
      if (!idle) begin
        fail($sformatf("%s: busy %0d cycles after its hint was read, with no request", what, n));
        break;
      end
    end
  endtask

  // The hint, then the requests as mode says:
  //   0: the first request at offset 0 runs to its end and the reads it lets
  //      on finish, then the rest in offset order, each run to its end
  //   1: requests of four pages in offset order, one after the other
  //   2: requests of random size and order, one after the other
  //   3: the first request at offset 0 delay cycles after the hint, then as 1
  task automatic short_hint_case(prp_cmd c, int hint_total, int mode, int delay);
    int count = hint_entries(c, hint_total);
    int step = 4 * int'(page_size);
    int reads_before;
    longint unsigned early[$];
    bit held;
    string what;
    what = $sformatf("tag %0d, hint of %0d of %0d entries", c.tag, count, c.pages - 1);
    read_count.delete();
    mark_command(c);
    set_span(c);
    hint_qwords(c, count, early, held);
    if (count < 2) cov_short_pages++;
    else if (c.pages - 1 == count) cov_short_entry++;
    else cov_short_pointer++;
    if (count >= 2 && c.prp2 % page_size == page_size - 8) cov_short_prp2++;
    if (held && c.chains > 0 && c.chain_at[0] inside {early}) cov_short_later++;
    cov_short_mps[ctrl.mps]++;
    send_hint(c, hint_total);

    if (mode == 3) begin
      repeat (delay) @(negedge clk_i);
    end else begin
      wait_idle();
      check_hint_reads(c, count, what);
      check_stays_idle(100, what);
    end

    if (mode == 0) begin
      send(c, 0, (c.total < step) ? c.total : step);
      wait_drained();
      wait_idle();
      if (count >= 2) check_list_reads(c, early, what);
      reads_before = list_ars;
      for (int off = step; off < c.total; off += step) begin
        send(c, off, (c.total - off < step) ? c.total - off : step);
        wait_drained();
      end
      if (count >= 2 && list_ars != reads_before) begin
        fail($sformatf("%s: %0d list reads after the whole list", what, list_ars - reads_before));
      end
    end else if (mode == 2) begin
      plan_requests(c);
      foreach (c.req_off[r]) send(c, c.req_off[r], c.req_len[r]);
    end else begin
      for (int off = 0; off < c.total; off += step) begin
        send(c, off, (c.total - off < step) ? c.total - off : step);
      end
    end
    wait_drained();
    wait_idle();
    span_on = 1'b0;
    send_free(c);
  endtask

  task automatic short_hint_cases();
    int mps_list[4] = '{0, 1, 2, 4};
    int priors[5] = '{0, 1, 2, 3, 5};
    int runs = 0;
    int hint_total;
    prp_cmd c;

    // 24 blocks of 4 KiB and a hint of 24 blocks of 512 bytes, PRP1 a page
    // start and PRP2 at FF0h, so FF8h is the pointer to the second list page
    controller_reset(0);
    for (int dir = 0; dir < 2; dir++) begin
      c = short_hint_cmd(1, 0, 1'b0, 24, hint_total);
      c.to_host = 1'(dir);
      short_hint_case(c, hint_total, 1, 0);
    end

    // Up to five entries before the held qword, on the first three list
    // pages, as a pointer and as the last entry, both directions. Larger
    // pages take a subset, because a request holds at most 256 KiB.
    foreach (mps_list[m]) begin
      controller_reset(mps_list[m]);
      foreach (priors[b]) begin
        for (int page = 0; page < 3; page++) begin
          for (int last = 0; last < 2; last++) begin
            for (int dir = 0; dir < 2; dir++) begin
              if (priors[b] == 0 && page == 0 && last == 1) continue;
              if (mps_list[m] == 1 && page == 2) continue;
              if (mps_list[m] == 2 && (page == 2 || !(priors[b] inside {1, 5}))) continue;
              if (mps_list[m] == 4 && (page != 0 || priors[b] != 1)) continue;
              c = short_hint_cmd(priors[b], page, 1'(last), 0, hint_total);
              c.to_host = 1'(dir);
              short_hint_case(c, hint_total, runs % 3, 0);
              runs++;
            end
          end
        end
      end
    end

    // The first request parks around the hint's read up to the held qword,
    // which is the hint's first read when that qword is on PRP2's page
    controller_reset(0);
    for (int delay = 0; delay < 40; delay++) begin
      c = short_hint_cmd($urandom_range(1, 5), 0, 1'(delay % 2), 0, hint_total);
      short_hint_case(c, hint_total, 3, delay);
    end
    controller_reset(0);
    $display("tb_hn_prp: short hints, %0d with a pointer held, %0d with an entry held, %0d %s",
             cov_short_pointer, cov_short_entry, cov_short_later, "past the first list page");
    if (cov_short_pointer == 0 || cov_short_entry == 0 || cov_short_later == 0
        || cov_short_prp2 == 0 || cov_short_pages == 0) begin
      fail("a kind of short hint never ran");
    end
    foreach (mps_list[m]) begin
      if (cov_short_mps[mps_list[m]] == 0) fail($sformatf("no short hint at MPS %0d", mps_list[m]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  int mps_order[5] = '{0, 3, 1, 4, 2};
  byte sgl_want[7] = '{
      ScSglDescTypeInvalid,
      ScSglGranularity,
      ScInvalidSglCount,
      ScInvalidSglSegDesc,
      ScDataSglLenInvalid,
      ScDataXferError,
      ScAbortRequested
  };

  string test_name;

  initial begin
    ctrl = '0;
    xfer_valid = 1'b0;
    xfer = '0;
    hint_valid = 1'b0;
    hint = '0;
    free_valid = 1'b0;
    free_tag = '0;
    ctrl.mps = 4'd0;
    page_size = 64'h1000;
    next_page = (rand64() & 64'h0000_FFFF_FFF0_0000) | 64'h0001_0000_0000_0000;
    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    ctrl.ready = 1'b1;

    // The tag free cases or the short hint cases alone
    if ($value$plusargs("TEST=%s", test_name)) begin
      if (test_name == "tag_free") begin
        tag_free_cases();
        controller_reset(0);
        if (cov_free == 0) fail("no tag free sent");
      end else if (test_name == "short_hint") begin
        short_hint_cases();
      end else begin
        $fatal(1, "tb_hn_prp: unknown test %s", test_name);
      end
      if (errors == 0) $display("PASS");
      else $fatal(1, "tb_hn_prp: %0d errors", errors);
      $finish;
    end

    foreach (mps_order[i]) begin
      controller_reset(mps_order[i]);
      free_in_traffic = (i % 2 == 1);
      traffic(70);
      wait_drained();
      if (i == 1) begin
        // Reset in traffic, then a request in the first cycle after it
        reset_in_traffic(40, 300);
        controller_reset(mps_order[i]);
        traffic(30);
        wait_drained();
      end
      if (i == 0) begin
        // Entries already cached give one descriptor a cycle
        prp_cmd c;
        hold_ready = 1'b1;
        force_list = 1'b1;
        c = new_cmd(tag_base % NumTags, epoch_gen % 16, KindGood);
        force_list = 1'b0;
        tag_base++;
        send(c, 0, c.total);
        wait_drained();
        timed_next = 1'b1;
        send(c, 0, c.total);
        wait_drained();
        timed_next = 1'b0;
        hold_ready = 1'b0;
        read_ahead();
        hint_cases();
        tag_free_cases();
        short_hint_cases();
        if (PiEn) pi_directed();
      end
      if (SglEn && i == 2) rising_walks(30);
      if (i == 3) begin
        // More list commands at once than contexts, one request each
        force_list = 1'b1;
        traffic_burst(Contexts + 24);
        force_list = 1'b0;
        wait_drained();
      end
      if (i == 4) begin
        // Abort raised in traffic, with requests parked on list reads and walks
        // in progress, then requests that arrive during the abort
        traffic(20);
        abort_phase = 1'b1;
        foreach (sb[k]) sb[k].may_abort = 1'b1;
        fork
          traffic(20);
          begin
            repeat ($urandom_range(20, 300)) @(negedge clk_i);
            ctrl.data_abort = 1'b1;
          end
        join
        traffic(10);
        wait_drained();
        ctrl.data_abort = 1'b0;
        abort_phase = 1'b0;
      end
    end
    free_in_traffic = 1'b0;
    controller_reset(0);

    // Every rule of the plan must have been met
    foreach (cov_mps[i]) if (cov_mps[i] == 0) fail($sformatf("no descriptor at MPS %0d", i));
    if (cov_chain == 0) fail("no request used a chained list page");
    if (cov_evict_window == 0) fail("never more list commands open than contexts");
    if (!cov_sc.exists(ScPrpOffsetInvalid)) fail("PRP Offset Invalid never seen");
    if (!cov_sc.exists(ScDataXferError)) fail("Data Transfer Error never seen");
    if (!cov_sc.exists(ScAbortRequested)) fail("abort status never seen");
    if (cov_reset == 0) fail("no reset in traffic");
    if (cov_timed == 0) fail("no cached request was timed");
    if (cov_hint_err == 0) fail("no list error on a hint's read");
    if (cov_free == 0) fail("no tag free sent");
    $display("tb_hn_prp: %0d list hints, %0d tag frees", cov_hint, cov_free);
    if (SglEn) begin
      $display("tb_hn_prp: %0d bit bucket pieces, %0d segments followed", cov_bucket, cov_followed);
      foreach (cov_sgl_sc[sc])
      $display("tb_hn_prp: SGL status %h seen %0d times", sc, cov_sgl_sc[sc]);
      if (cov_bucket == 0) fail("no bit bucket piece");
      if (cov_edge == 0) fail("no segment read across a 2 MiB boundary");
      if (cov_rising == 0) fail("no walk continued in rising offset order");
      $display("tb_hn_prp: %0d reads across 2 MiB, %0d rising walks", cov_edge, cov_rising);
      foreach (sgl_want[i]) begin
        if (!cov_sgl_sc.exists(sgl_want[i]))
          fail($sformatf("SGL status %h never seen", sgl_want[i]));
      end
    end
    if (PiEn) begin
      $display("tb_hn_prp: metadata requests by map %0d %0d %0d %0d, %0d metadata descriptors",
               cov_map[PiConv], cov_map[PiGap], cov_map[PiMeta], cov_map[PiSep], cov_md_desc);
      $display("tb_hn_prp: %0d metadata splits, %0d gap descriptors, %0d errors, %0d host lists",
               cov_md_split, cov_gap_desc, cov_pi_err, cov_conv_list);
      foreach (cov_map[i]) if (cov_map[i] == 0) fail($sformatf("no request of host map %0d", i));
      if (cov_md_split == 0) fail("no metadata run split at 4 KiB");
      if (cov_gap_desc == 0) fail("no data-only extended descriptor");
      if (cov_pi_err == 0) fail("no error on a request with metadata");
      if (cov_conv_list == 0) fail("no list needed by interleaved metadata alone");
    end
    $display("tb_hn_prp: %0d descriptors, %0d chained pieces, %0d cycles", cov_descs, cov_chain,
             cycle);
    $display("tb_hn_prp: %0d issues with more list commands open than contexts", cov_evict_window);
    foreach (cov_sc[sc]) $display("tb_hn_prp: status %h seen %0d times", sc, cov_sc[sc]);
    if (errors == 0) $display("PASS");
    else $fatal(1, "tb_hn_prp: %0d errors", errors);
    $finish;
  end

endmodule
