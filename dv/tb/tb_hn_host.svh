  // ---------------------------------------------------------------------------
  // BAR0 ACCESSES
  // ---------------------------------------------------------------------------
  logic [3:0] bar_id;
  longint unsigned bar_w_cycle;
  longint unsigned sq_db_cycle[int];  // W beat of the last tail doorbell of each SQ
  int unsigned reset_count;  // rst_ni pulses so far

  // One process owns the port. Callers queue a request and wait for it, which keeps the
  // handshake code in one place (Verilator inlines every task at every call).
  class tb_bar_req;
    bit write;
    logic [17:0] addr;
    logic [63:0] data;
    logic [7:0] strb;
    int size;
    int cq_db;
    int sq_db;
    int unsigned db_value;
    int mask_vec;
    bit mask_val;
    int fn;  // function whose BAR0 the access addresses
    logic [63:0] rdata;
    logic [1:0] resp;
    bit done;
  endclass

  tb_bar_req bar_q[$];

  // A CQ head doorbell counts from the cycle its W beat is taken, a mask from its B.
  task automatic bar_write(input logic [17:0] addr, input logic [63:0] data, input logic [7:0] strb,
                           input int size, output logic [1:0] resp, input int cq_db = -1,
                           input int unsigned db_value = 0, input int mask_vec = -1, input bit mask_val = 0,
                           input int sq_db = -1, input int fn = -1);
    tb_bar_req r;
    r = new();
    r.write = 1;
    r.fn = (fn < 0) ? host_fn : fn;
    r.addr = addr;
    r.data = data;
    r.strb = strb;
    r.size = size;
    r.cq_db = cq_db;
    r.sq_db = sq_db;
    r.db_value = db_value;
    r.mask_vec = mask_vec;
    r.mask_val = mask_val;
    bar_q.push_back(r);
    while (!r.done) @(posedge clk_i);
    resp = r.resp;
  endtask

  task automatic bar_read(input logic [17:0] addr, input int size, output logic [63:0] data,
                          output logic [1:0] resp, input int fn = -1);
    tb_bar_req r;
    r = new();
    r.write = 0;
    r.fn = (fn < 0) ? host_fn : fn;
    r.addr = addr;
    r.size = size;
    r.mask_vec = -1;
    bar_q.push_back(r);
    while (!r.done) @(posedge clk_i);
    data = r.rdata;
    resp = r.resp;
  endtask

  task automatic bar_serve_write(tb_bar_req r);
    bit aw_done, w_done;
    logic [3:0] id;
    id = bar_id++;
    s_awid <= id;
    s_awaddr <= r.addr;
    s_awlen <= 0;
    s_awsize <= r.size;
    s_awburst <= 2'b01;
    s_awuser <= hn_fn_t'(r.fn);
    s_awvalid <= 1;
    s_wdata <= r.data;
    s_wstrb <= r.strb;
    s_wlast <= 1;
    s_wvalid <= 1;
    aw_done = 0;
    w_done = 0;
    while (!(aw_done && w_done)) begin
      @(posedge clk_i);
      if (!rst_ni) break;
      if (s_awvalid && s_awready) begin
        aw_done = 1;
        s_awvalid <= 0;
      end
      if (s_wvalid && s_wready) begin
        w_done = 1;
        s_wvalid <= 0;
        bar_w_cycle = cycle;
        if (r.sq_db >= 0) sq_db_cycle[r.sq_db] = cycle;
        if (r.cq_db >= 0 && cqs.exists(r.cq_db)) cqs[r.cq_db].db_head = r.db_value;
        if (r.sq_db >= 0 && sqs.exists(r.sq_db)) sqs[r.sq_db].db_tail = r.db_value;
        if (r.mask_vec >= 0 && !r.mask_val) vec_masked[r.mask_vec] = 0;
      end
    end
    s_bready <= 1;
    r.resp = 2'b11;
    while (rst_ni) begin
      @(posedge clk_i);
      if (s_bvalid && s_bready) begin
        if (s_bid != id) fail($sformatf("BAR0 B id %h for AW id %h", s_bid, id));
        r.resp = s_bresp;
        if (r.mask_vec >= 0 && r.mask_val) vec_masked[r.mask_vec] = 1;
        break;
      end
    end
    s_bready <= 0;
    if (!rst_ni) begin
      s_awvalid <= 0;
      s_wvalid <= 0;
    end
  endtask

  task automatic bar_serve_read(tb_bar_req r);
    logic [3:0] id;
    id = bar_id++;
    s_arid <= id;
    s_araddr <= r.addr;
    s_arlen <= 0;
    s_arsize <= r.size;
    s_arburst <= 2'b01;
    s_aruser <= hn_fn_t'(r.fn);
    s_arvalid <= 1;
    do @(posedge clk_i); while (!(s_arvalid && s_arready) && rst_ni);
    s_arvalid <= 0;
    s_rready <= 1;
    r.rdata = 'x;
    r.resp = 2'b11;
    while (rst_ni) begin
      @(posedge clk_i);
      if (s_rvalid && s_rready) begin
        if (s_rid != id) fail($sformatf("BAR0 R id %h for AR id %h", s_rid, id));
        if (!s_rlast) fail("BAR0 R of a single beat without rlast");
        r.rdata = s_rdata;
        r.resp = s_rresp;
        break;
      end
    end
    s_rready <= 0;
  endtask

  initial begin
    tb_bar_req r;
    forever begin
      @(posedge clk_i);
      while (bar_q.size() != 0 && rst_ni) begin
        r = bar_q.pop_front();
        if (r.write) bar_serve_write(r);
        else bar_serve_read(r);
        r.done = 1;
      end
    end
  end

  task automatic wr32(input logic [17:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    bar_write(addr, {data, data}, addr[2] ? 8'hF0 : 8'h0F, 2, resp);
    if (resp != AxiOkay) fail($sformatf("BAR0 write %h got resp %0d", addr, resp));
  endtask

  task automatic wr64(input logic [17:0] addr, input logic [63:0] data);
    logic [1:0] resp;
    bar_write(addr, data, 8'hFF, 3, resp);
    if (resp != AxiOkay) fail($sformatf("BAR0 write %h got resp %0d", addr, resp));
  endtask

  task automatic rd32(input logic [17:0] addr, output logic [31:0] data);
    logic [63:0] d;
    logic [1:0] resp;
    bar_read(addr, 2, d, resp);
    if (resp != AxiOkay) fail($sformatf("BAR0 read %h got resp %0d", addr, resp));
    data = addr[2] ? d[63:32] : d[31:0];
  endtask

  task automatic rd64(input logic [17:0] addr, output logic [63:0] data);
    logic [1:0] resp;
    bar_read(addr, 3, data, resp);
    if (resp != AxiOkay) fail($sformatf("BAR0 read %h got resp %0d", addr, resp));
  endtask

  function automatic logic [17:0] sq_db(int qid);
    return 18'(DoorbellBase + (2 * qid) * DoorbellStride);
  endfunction

  function automatic logic [17:0] cq_db(int qid);
    return 18'(DoorbellBase + (2 * qid + 1) * DoorbellStride);
  endfunction

  // Requests are served in order, so a doorbell value never goes backwards
  // A doorbell cut short by rst_ni has no response to check
  task automatic ring_sq(tb_sq q);
    logic [1:0] resp;
    int unsigned resets;
    resets = reset_count;
    bar_write(sq_db(q.qid), {2{16'h0, q.tail[15:0]}}, (sq_db(q.qid) & 4) ? 8'hF0 : 8'h0F, 2, resp, -1, q.tail, -1,
              0, q.qid);
    if (resp != AxiOkay && reset_count == resets) fail($sformatf("SQ %0d doorbell resp %0d", q.qid, resp));
  endtask

  task automatic ring_cq(tb_cq q);
    logic [1:0] resp;
    int unsigned resets;
    resets = reset_count;
    bar_write(cq_db(q.qid), {2{16'h0, q.head[15:0]}}, (cq_db(q.qid) & 4) ? 8'hF0 : 8'h0F, 2, resp, q.qid,
              q.head);
    if (resp != AxiOkay && reset_count == resets) fail($sformatf("CQ %0d doorbell resp %0d", q.qid, resp));
  endtask

  // ---------------------------------------------------------------------------
  // MSI-X TABLE
  // ---------------------------------------------------------------------------
  task automatic msix_program(int v);
    logic [1:0] resp;
    vec_addr[v] = 64'h0000_00FE_E000_0000 | (v << 4);
    vec_data[v] = 32'h4D00_0000 | v;
    wr32(18'(MsixTableBase + 16 * v), vec_addr[v][31:0]);
    wr32(18'(MsixTableBase + 16 * v + 4), vec_addr[v][63:32]);
    wr32(18'(MsixTableBase + 16 * v + 8), vec_data[v]);
    bar_write(18'(MsixTableBase + 16 * v + 12), 64'h0, 8'hF0, 2, resp, -1, 0, v, 0);
    if (resp != AxiOkay) fail($sformatf("MSI-X vector %0d unmask resp %0d", v, resp));
  endtask

  task automatic msix_mask(int v, bit masked);
    logic [1:0] resp;
    bar_write(18'(MsixTableBase + 16 * v + 12), {32'(masked), 32'(masked)}, 8'hF0, 2, resp, -1, 0, v, masked);
    if (resp != AxiOkay) fail($sformatf("MSI-X vector %0d mask write resp %0d", v, resp));
  endtask

  // ---------------------------------------------------------------------------
  // HOST STATE
  // ---------------------------------------------------------------------------
  bit host_run;
  int unsigned cq_poll_gap = 4;
  int unsigned cq_db_batch = 4;
  bit cq_slow;  // hold entries for a while before consuming
  bit cq_hold[int];  // consume nothing from these CQs
  int cq_order_qid = -1;  // entries of this CQ are kept in consume order
  tb_cmd cq_order[$];
  int unsigned io_max_out = 64;

  task automatic host_clear();
    foreach (outstanding[k]) begin
      tb_cmd c;
      c = outstanding[k];
      foreach (c.alloc_base[i]) mem.free(c.alloc_base[i], c.alloc_len[i]);
      foreach (c.seg_addr[i]) mem.revoke(c.seg_addr[i], c.seg_len[i]);
    end
    outstanding.delete();
    foreach (sqs[q]) begin
      mem.free(sqs[q].base, sqs[q].size * sqs[q].es);
      foreach (sqs[q].pages[i]) mem.free(sqs[q].pages[i], page_bytes());
      foreach (sqs[q].list_base[i]) mem.free(sqs[q].list_base[i], page_bytes());
    end
    foreach (cqs[q]) begin
      mem.free(cqs[q].base, cqs[q].size * cqs[q].es);
      foreach (cqs[q].pages[i]) mem.free(cqs[q].pages[i], page_bytes());
      foreach (cqs[q].list_base[i]) mem.free(cqs[q].list_base[i], page_bytes());
    end
    sqs.delete();
    cqs.delete();
    msix_entries.delete();
    msix_msgs.delete();
    msix_last_offer.delete();
    msix_entry_at.delete();
    msix_cmb_at.delete();
  endtask

  function automatic tb_sq new_sq(int qid, int unsigned size, int unsigned es, int cqid);
    tb_sq q;
    q = new();
    q.qid = qid;
    q.size = size;
    q.es = es;
    q.cqid = cqid;
    q.pc = 1;
    q.next_cid = urange(0, 1000);
    return q;
  endfunction

  // ---------------------------------------------------------------------------
  // PRP LISTS
  // ---------------------------------------------------------------------------
  // Writes a list of pages, chaining at offset P-8 while more than one entry is left.
  function automatic longint unsigned build_list(longint unsigned entries[$], int unsigned list_off, tb_rgn_e kind,
                                                 int owner, tb_cmd holder, int bad_entry = -1);
    longint unsigned p, lp, a, first;
    int unsigned i;
    p = page_bytes();
    lp = mem.alloc(p, p);
    holder.alloc_base.push_back(lp);
    holder.alloc_len.push_back(p);
    first = lp + list_off;
    a = first;
    i = 0;
    while (i < entries.size()) begin
      if (a % p == p - 8 && entries.size() - i > 1) begin
        lp = mem.alloc(p, p);
        holder.alloc_base.push_back(lp);
        holder.alloc_len.push_back(p);
        mem.wr64(a, lp);
        mem.grant(a, 8, kind, owner, 1, 0);
        cover_hit(kind == RgnList ? "prp_list_chained" : "queue_list_chained");
        a = lp;
        continue;
      end
      mem.wr64(a, (i == bad_entry) ? entries[i] + 64'h200 : entries[i]);
      mem.grant(a, 8, kind, owner, 1, 0);
      i++;
      a += 8;
    end
    return first;
  endfunction

  // ---------------------------------------------------------------------------
  // ADMIN COMMANDS
  // ---------------------------------------------------------------------------
  task automatic submit(tb_sq q, tb_cmd c, bit ring = 1);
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
    if (!c.fmt_preset) begin
      c.fmt_allowed.delete();
      c.fmt_allowed.push_back(fmt_resolve(q.qid, c.sqe[7:0], c.sqe[32*1+:32]));
    end
    a = q.slot_addr(q.tail);
    for (int i = 0; i < 16; i++) mem.wr32(a + 4 * i, c.sqe[32*i+:32]);
    for (int i = 16; i < q.es / 4; i++) mem.wr32(a + 4 * i, $urandom);
    q.slot_cmd[q.tail] = c;
    outstanding[c.key()] = c;
    q.tail = (q.tail + 1) % q.size;
    q.tail_pos++;
    submitted_count++;
    if (ring) ring_sq(q);
  endtask

  task automatic wait_cmd(tb_cmd c, int unsigned limit = 200000);
    longint unsigned start;
    start = cycle;
    while (!c.done) begin
      @(posedge clk_i);
      if (cycle - start > limit) begin
        fail($sformatf("SQ %0d CID %0d opcode %h not completed after %0d cycles", c.sqid, c.cid, c.opcode(), limit));
        break;
      end
    end
  endtask

  function automatic tb_cmd admin_cmd(logic [7:0] opc, logic [31:0] cdw10, logic [31:0] cdw11 = 0,
                                      logic [31:0] cdw12 = 0, logic [63:0] prp1 = 0, logic [63:0] prp2 = 0);
    tb_cmd c;
    c = new();
    c.sqe = '0;
    c.sqe[7:0] = opc;
    c.sqe[32*6+:64] = prp1;
    c.sqe[32*8+:64] = prp2;
    c.sqe[32*10+:32] = cdw10;
    c.sqe[32*11+:32] = cdw11;
    c.sqe[32*12+:32] = cdw12;
    return c;
  endfunction

  task automatic run_admin(tb_cmd c, input bit wait_done = 1);
    c.sqid = 0;
    step($sformatf("admin opcode %h cdw10 %h", c.sqe[7:0], c.sqe[32*10+:32]));
    refm.predict_admin(c, c.qlist);
    submit(sqs[0], c);
    if (wait_done && c.kind != KindAer) wait_cmd(c);
  endtask

  // Queue memory: contiguous at a page, or pages behind a PRP list. The holder gets the queue
  // pages in seg_addr and the list pages in alloc_base.
  function automatic longint unsigned place_queue(int unsigned bytes, bit pc, tb_rgn_e kind, int qid,
                                                  tb_cmd holder, int bad_entry = -1);
    longint unsigned p, base;
    int unsigned n;
    p = page_bytes();
    n = (bytes + p - 1) / p;
    if (pc) begin
      base = mem.alloc(bytes, p);
      mem.grant(base, bytes, kind, qid, kind == RgnSq, kind == RgnCq, 0);
      holder.seg_addr.push_back(base);
      return base;
    end
    for (int unsigned i = 0; i < n; i++) begin
      holder.seg_addr.push_back(mem.alloc(p, p));
      mem.grant(holder.seg_addr[i], (i == n - 1) ? bytes - i * p : p, kind, qid, kind == RgnSq, kind == RgnCq, i * p);
    end
    return build_list(holder.seg_addr, 0, RgnQList, qid, holder, bad_entry);
  endfunction

  task automatic create_cq(input int qid, input int unsigned size, input bit pc = 1, input int vector = -1,
                           input bit ien = 1, output tb_cmd c, input logic [63:0] prp1_force = '1,
                           input int bad_entry = -1, input bit cmb_entry = 0);
    tb_cq q;
    longint unsigned prp1, lens[$];
    q = new();
    q.qid = qid;
    q.size = size;
    q.es = 1 << ((cc_iocqes == 5) ? 5 : 4);
    q.pc = pc;
    q.vector = (vector < 0) ? qid % host_num_vec : vector;
    q.ien = ien;
    q.phase = 1;
    if (size >= 2) begin
      tb_cmd h;
      h = new();
      prp1 = place_queue(size * q.es, pc, RgnCq, qid, h, bad_entry);
      if (!pc && cmb_entry) mem.wr64(prp1, refm.cba);
      if (pc) q.base = h.seg_addr[0];
      else q.pages = h.seg_addr;
      q.list_base = h.alloc_base;
    end else prp1 = mem.alloc(4096, page_bytes());
    if (prp1_force != '1) prp1 = prp1_force;
    c = admin_cmd(AdmCreateIoCq, {16'(size - 1), 16'(qid)}, {16'(q.vector), 14'h0, ien, pc}, 0, prp1);
    if (q.vector < host_num_vec && !vec_addr.exists(q.vector)) msix_program(q.vector);
    c.qlist = q.list_base;
    run_admin(c);
    if (c.ok_status[0] == StOk) begin
      q.live = 1;
      cqs[qid] = q;
    end else begin
      mem.free(q.base, q.size * q.es);
      foreach (q.pages[i]) mem.free(q.pages[i], page_bytes());
      foreach (q.list_base[i]) mem.free(q.list_base[i], page_bytes());
    end
  endtask

  task automatic create_sq(input int qid, input int unsigned size, input int cqid, input bit pc = 1,
                           input int qprio = 0, input int nvmset = 0, output tb_cmd c,
                           input logic [63:0] prp1_force = '1);
    tb_sq q;
    longint unsigned prp1;
    q = new_sq(qid, size, 1 << ((cc_iosqes == 7) ? 7 : 6), cqid);
    q.pc = pc;
    q.qprio = qprio;
    q.nvmset = nvmset;
    if (size >= 2) begin
      tb_cmd h;
      h = new();
      prp1 = place_queue(size * q.es, pc, RgnSq, qid, h);
      if (pc) q.base = h.seg_addr[0];
      else q.pages = h.seg_addr;
      q.list_base = h.alloc_base;
    end else prp1 = mem.alloc(4096, page_bytes());
    if (prp1_force != '1) prp1 = prp1_force;
    c = admin_cmd(AdmCreateIoSq, {16'(size - 1), 16'(qid)}, {16'(cqid), 13'h0, 2'(qprio), pc}, nvmset, prp1);
    c.qlist = q.list_base;
    run_admin(c);
    if (c.ok_status[0] == StOk) begin
      q.live = 1;
      sqs[qid] = q;
    end else begin
      mem.free(q.base, q.size * q.es);
      foreach (q.pages[i]) mem.free(q.pages[i], page_bytes());
      foreach (q.list_base[i]) mem.free(q.list_base[i], page_bytes());
    end
  endtask

  // Commands fetched but not yet dispatched when the SQ is marked may end aborted
  task automatic delete_sq(input int qid, output tb_cmd c, input bit wait_done = 1);
    foreach (outstanding[k])
      if (outstanding[k].sqid == qid && outstanding[k].kind == KindIo)
        outstanding[k].ok_status.push_back(st(SctGeneric, ScAbortSqDeleted));
    c = admin_cmd(AdmDeleteIoSq, qid);
    if (sqs.exists(qid) && refm.sq_exists.exists(qid)) sqs[qid].deleting = 1;
    run_admin(c, wait_done);
  endtask

  task automatic delete_cq(input int qid, output tb_cmd c);
    c = admin_cmd(AdmDeleteIoCq, qid);
    run_admin(c);
  endtask

  // ---------------------------------------------------------------------------
  // I/O COMMANDS
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned off1;  // PRP1 offset, dword multiple
    int unsigned list_off;  // PRP2 offset in its list page, qword multiple
    int err;  // 0 none, 1 PRP1 bits 1:0, 2 PRP2 offset, 3 list entry offset, 4 AXI error on data
    bit media_err;  // the FTL answers with an error status
    logic [1:0] psdt;
  } tb_shape_t;

  function automatic tb_shape_t shape_random();
    tb_shape_t s;
    longint unsigned p;
    p = page_bytes();
    s.off1 = chance(40) ? 4 * urange(0, p / 4 - 1) : 0;
    s.list_off = chance(30) ? p - 8 * urange(1, 4) : 8 * urange(0, 8);
    s.err = 0;
    s.media_err = chance(5);
    s.psdt = 0;
    return s;
  endfunction

  function automatic tb_cmd io_cmd(bit to_host, int unsigned nlb, tb_shape_t s, int owner_key);
    tb_cmd c;
    longint unsigned p, a, prp1, prp2, first;
    longint unsigned pages[$];
    int unsigned total, left, n;
    tb_status_t err_st;
    c = new();
    c.kind = KindIo;
    c.to_host = to_host;
    c.lba = {$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFFF;
    total = (nlb + 1) * LbaBytes;
    c.total = total;
    c.has_data = 1;
    c.sqe = '0;
    c.sqe[7:0] = to_host ? NvmRead : NvmWrite;
    c.sqe[15:14] = s.psdt;
    c.sqe[32*1+:32] = 1;
    c.sqe[32*10+:64] = c.lba;
    c.sqe[32*12+:16] = nlb;
    if (s.media_err) c.sqe[32*13+24+:8] = 8'hE1;
    p = page_bytes();

    // Data pages, scattered
    a = mem.alloc(p, p);
    c.alloc_base.push_back(a);
    c.alloc_len.push_back(p);
    prp1 = a + s.off1;
    first = p - s.off1;
    n = (total <= first) ? total : first;
    c.seg_addr.push_back(prp1);
    c.seg_len.push_back(n);
    left = total - n;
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
    if (pages.size() == 0) prp2 = {$urandom, $urandom} & ~64'h3;  // never used
    else if (pages.size() == 1) prp2 = (s.err == 2) ? pages[0] + 64'h100 : pages[0];
    else prp2 = build_list(pages, s.list_off, RgnList, owner_key, c, (s.err == 3) ? 0 : -1);
    if (s.err == 1) prp1 = prp1 | 64'h2;
    if (s.off1 != 0) cover_hit("prp1_offset");
    c.sqe[32*6+:64] = prp1;
    c.sqe[32*8+:64] = prp2;

    // Permissions, and what the command completes with
    err_st = StOk;
    case (s.err)
      1: err_st = st(SctGeneric, ScPrpOffsetInvalid);
      2, 3: err_st = st(SctGeneric, ScPrpOffsetInvalid);
      4: err_st = st(SctGeneric, ScDataXferError);
      default: ;
    endcase
    // Only the page behind the bad pointer stays closed. DATA requests that need only valid list
    // entries may still move their bytes, in any order around the failing one.
    foreach (c.seg_addr[i]) begin
      if (s.err == 1) break;
      if ((s.err == 2 || s.err == 3) && i == 1) continue;
      mem.grant(c.seg_addr[i], c.seg_len[i], RgnData, owner_key, !to_host, to_host);
      if (!to_host) mem.fill_pat(c.seg_addr[i], c.seg_len[i], seed_write(c.lba), data_offset(c, i));
    end
    if (s.err == 4) begin
      int i;
      i = urange(0, c.seg_addr.size() - 1);
      mem.set_err(c.seg_addr[i] + (c.seg_len[i] / 2 & ~64'h1f), 1, 1);
    end
    if (s.psdt == 2'b11 || (s.psdt != 0 && !SglEn)) begin
      c.kind = KindDispatchFail;
      err_st = st(SctGeneric, ScInvalidField);
      c.has_data = 0;
    end
    if (err_st != StOk) c.ok_status.push_back(err_st);
    else if (s.media_err) c.ok_status.push_back(st(SctMediaError, 8'h81));
    else c.ok_status.push_back(StOk);
    return c;
  endfunction

  function automatic int unsigned data_offset(tb_cmd c, int seg);
    int unsigned o;
    if (seg < c.seg_off.size()) return c.seg_off[seg];
    o = 0;
    for (int i = 0; i < seg; i++) o += c.seg_len[i];
    return o;
  endfunction

  function automatic tb_cmd flush_cmd();
    tb_cmd c;
    c = new();
    c.kind = KindIo;
    c.sqe = '0;
    c.sqe[7:0] = NvmFlush;
    c.sqe[32*1+:32] = 1;
    c.ok_status.push_back(StOk);
    return c;
  endfunction

  // The CID is only known at submit, so the data owner is the SQ's next CID
  task automatic submit_io(tb_sq q, bit to_host, int unsigned nlb, tb_shape_t s, bit ring = 1,
                           output tb_cmd c);
    int key;
    while (q.space() == 0) @(posedge clk_i);
    key = (q.qid << 16) | q.next_cid;
    c = io_cmd(to_host, nlb, s, key);
    submit(q, c, ring);
    if (c.key() != key) fail("tb: CID changed between data placement and submit");
  endtask

  // ---------------------------------------------------------------------------
  // COMPLETION QUEUES
  // ---------------------------------------------------------------------------
  function automatic void check_entry(tb_cq q, int unsigned slot, logic [31:0] dw[4]);
    int sqid, cid, key;
    int unsigned sqhd, n;
    tb_status_t s;
    tb_cmd c;
    tb_sq sq;
    bit ok;
    sqid = dw[2][31:16];
    sqhd = dw[2][15:0];
    cid = dw[3][15:0];
    s = dw[3][31:17];
    key = (sqid << 16) | cid;
    if (!outstanding.exists(key)) begin
      fail($sformatf("CQ %0d slot %0d: entry for SQ %0d CID %0d that is not outstanding", q.qid, slot, sqid, cid));
      return;
    end
    c = outstanding[key];
    if (c.cqid != q.qid) fail($sformatf("SQ %0d CID %0d completed on CQ %0d, bound to CQ %0d", sqid, cid, q.qid, c.cqid));
    if (!c.fetched) fail($sformatf("SQ %0d CID %0d completed but never fetched", sqid, cid));
    ok = 0;
    foreach (c.ok_status[i]) if (c.ok_status[i] == s) ok = 1;
    if (c.abort_target && !c.err_recorded && (s == st(SctGeneric, ScAbortRequested) || s == StOk)) ok = 1;
    if (s == st(SctGeneric, ScAbortSqDeleted)) cover_hit("abort_sq_deleted");
    if (!ok) begin
      string want;
      want = "";
      foreach (c.ok_status[i]) want = {want, " ", st_str(c.ok_status[i])};
      fail($sformatf("SQ %0d CID %0d opcode %h status %s, expected%s", sqid, cid, c.opcode(), st_str(s), want));
    end
    if (c.kind == KindIo) begin
      bit ftl_status;
      ftl_status = (s == StOk) || (s == st(SctMediaError, 8'h81)) || (s == st(SctGeneric, ScAbortRequested));
      if (ftl_status && !(c.abort_target && s != StOk) && (dw[0] != ftl_dw0(c.sqe) || dw[1] != ftl_dw1(c.sqe)))
        fail($sformatf("SQ %0d CID %0d DW0/DW1 %h/%h, FTL sent %h/%h", sqid, cid, dw[0], dw[1], ftl_dw0(c.sqe),
                       ftl_dw1(c.sqe)));
      if (!ftl_status && (dw[0] != 0 || dw[1] != 0))
        fail($sformatf("SQ %0d CID %0d failed with DW0/DW1 %h/%h", sqid, cid, dw[0], dw[1]));
    end else if (c.kind != KindIdentify && c.kind != KindFw && !c.dw0_any) begin
      if (dw[0] != c.dw0 || dw[1] != c.dw1)
        fail($sformatf("SQ %0d CID %0d opcode %h DW0/DW1 %h/%h, expected %h/%h", sqid, cid, c.opcode(), dw[0], dw[1],
                       c.dw0, c.dw1));
    end

    // SQHD window
    // The host reuses slots as soon as SQHD passes them, so the tail can lap the command's slot
    // before its entry is read. Positions are therefore counted from SQ creation, and SQHD is
    // placed at the first position with its value that the window allows.
    if (sqs.exists(sqid)) begin
      longint unsigned low, first, pos;
      sq = sqs[sqid];
      n = sq.size;
      low = c.slot_pos + 1;
      first = low + (sqhd + n - low % n) % n;
      if (sq.has_sqhd && sq.sqhd_pos > low) low = sq.sqhd_pos;
      pos = low + (sqhd + n - low % n) % n;
      if (sqhd >= n || first > sq.tail_pos) begin
        string msg;
        msg = $sformatf("SQ %0d CID %0d opcode %h slot %0d: SQHD %0d outside slot+1..tail %0d (positions %0d..%0d)",
                        sqid, cid, c.opcode(), c.slot, sqhd, sq.tail, c.slot_pos + 1, sq.tail_pos);
        if (sqhd_check) fail(msg);
        else note(msg);
      end else if (pos > sq.tail_pos) begin
        string msg;
        msg = $sformatf("SQ %0d CID %0d: SQHD moved back from %0d to %0d", sqid, cid, sq.sqhd_pos % n, sqhd);
        if (sqhd_check) fail(msg);
        else note(msg);
      end else begin
        sq.has_sqhd = 1;
        sq.sqhd_pos = pos;
        if (pos > sq.head_pos) begin
          sq.head_pos = pos;
          sq.head = pos % n;
        end
      end
    end

    // Bytes moved to the host
    // The fast FTL leaves the buffer as it is, so there is no data to compare
    if (c.pi_aware && c.kind == KindIo && c.to_host && !ftl_fast) pi_check_read(c);
    if (c.kind == KindDispatchFail && c.pi_why != 0 && s == c.ok_status[0]) pi_cover_dispatch(c);
    if (c.kind == KindIo && c.to_host && s == StOk && !ftl_fast && !c.pi_aware) begin
      foreach (c.seg_addr[i]) begin
        int bad;
        bad = mem.check_pat(c.seg_addr[i], c.seg_len[i], seed_read(c.lba), data_offset(c, i));
        if (bad >= 0) begin
          fail($sformatf("SQ %0d CID %0d read data differs at byte %0d", sqid, cid, data_offset(c, i) + bad));
          break;
        end
      end
    end
    if (c.kind == KindIdentify && s == StOk) begin
      longint unsigned a;
      int unsigned cns;
      cns = c.sqe[32*10+:8];
      foreach (c.seg_addr[i]) begin
        for (int unsigned b = 0; b < c.seg_len[i]; b++) begin
          a = c.seg_addr[i] + b;
          if (mem.rd8(a) != identify_byte(cns, data_offset(c, i) + b)) begin
            fail($sformatf("Identify byte %0d is %h, firmware sent %h", data_offset(c, i) + b, mem.rd8(a),
                           identify_byte(cns, data_offset(c, i) + b)));
            break;
          end
        end
      end
    end

    // Done
    c.status = s;
    c.done = 1;
    if (q.qid == cq_order_qid) cq_order.push_back(c);
    outstanding.delete(key);
    foreach (c.seg_addr[i]) mem.revoke(c.seg_addr[i], c.seg_len[i]);
    foreach (c.alloc_base[i]) mem.free(c.alloc_base[i], c.alloc_len[i]);
    completed_count++;
    if (c.kind == KindQm && s == StOk) admin_done(c);
  endfunction

  // Host bookkeeping after a queue command succeeded
  function automatic void admin_done(tb_cmd c);
    int qid;
    qid = c.sqe[32*10+:16];
    if (c.opcode() == AdmDeleteIoSq && sqs.exists(qid)) begin
      tb_sq q;
      q = sqs[qid];
      foreach (q.slot_cmd[s]) begin
        tb_cmd t;
        t = q.slot_cmd[s];
        if (t.done) continue;
        if (t.fetched) fail($sformatf("Delete SQ %0d completed before CID %0d that was fetched", qid, t.cid));
        else begin
          outstanding.delete(t.key());
          foreach (t.seg_addr[i]) mem.revoke(t.seg_addr[i], t.seg_len[i]);
          foreach (t.alloc_base[i]) mem.free(t.alloc_base[i], t.alloc_len[i]);
          t.done = 1;
        end
      end
      mem.free(q.base, q.size * q.es);
      foreach (q.pages[i]) mem.free(q.pages[i], page_bytes());
      foreach (q.list_base[i]) mem.free(q.list_base[i], page_bytes());
      sqs.delete(qid);
    end
    if (c.opcode() == AdmDeleteIoCq && cqs.exists(qid)) begin
      tb_cq q;
      q = cqs[qid];
      mem.free(q.base, q.size * q.es);
      foreach (q.pages[i]) mem.free(q.pages[i], page_bytes());
      foreach (q.list_base[i]) mem.free(q.list_base[i], page_bytes());
      cqs.delete(qid);
    end
  endfunction

  task automatic consume_cq(tb_cq q);
    int unsigned taken;
    logic [31:0] dw[4];
    longint unsigned a;
    taken = 0;
    forever begin
      a = q.slot_addr(q.head);
      dw[3] = mem.rd32(a + 12);
      if (dw[3][16] != q.phase) break;
      if (!q.written.exists(q.head)) break;  // phase of stale memory only
      dw[0] = mem.rd32(a);
      dw[1] = mem.rd32(a + 4);
      dw[2] = mem.rd32(a + 8);
      q.written.delete(q.head);
      check_entry(q, q.head, dw);
      q.head = (q.head + 1) % q.size;
      if (q.head == 0) q.phase = !q.phase;
      q.consumed++;
      taken++;
      if (!cqs.exists(q.qid)) return;
      if (taken >= cq_db_batch) break;
    end
    if (taken != 0) ring_cq(q);
  endtask

  initial begin
    forever begin
      @(posedge clk_i);
      if (!host_run || !rst_ni) continue;
      foreach (cqs[id]) begin
        if (cqs.exists(id) && cqs[id].live && !(cq_slow && chance(90)) && !(cq_hold.exists(id) && cq_hold[id])) consume_cq(cqs[id]);
      end
      repeat (urange(1, cq_poll_gap)) @(posedge clk_i);
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROLLER ENABLE AND RESET
  // ---------------------------------------------------------------------------
  task automatic wait_csts(input logic [31:0] mask, input logic [31:0] value, output logic [31:0] csts,
                           input int unsigned limit = 40000);
    longint unsigned start;
    start = cycle;
    do begin
      rd32(RegCsts, csts);
      if ((csts & mask) == value) return;
      repeat (20) @(posedge clk_i);
    end while (cycle - start < limit);
    fail($sformatf("CSTS %h did not reach %h under mask %h", csts, value, mask));
  endtask

  function automatic logic [31:0] cc_value(bit en, int unsigned shn = 0);
    return {8'h0, 4'(cc_iocqes), 4'(cc_iosqes), 2'(shn), 3'(cc_ams), 4'(cc_mps), 3'b000, 3'b000, en};
  endfunction

  // An acq_size of 0 gives the admin CQ the size of the admin SQ
  task automatic ctrl_enable(int unsigned mps = 0, int unsigned sqes = 6, int unsigned cqes = 4,
                             int unsigned asize = 32, int unsigned ams = 0, bit expect_ok = 1,
                             int unsigned acq_size = 0);
    tb_sq sq;
    tb_cq cq;
    logic [31:0] csts;
    if (acq_size == 0) acq_size = asize;
    step($sformatf("enable, MPS %0d", mps));
    cc_mps = mps;
    cc_iosqes = sqes;
    cc_iocqes = cqes;
    cc_ams = ams;
    sq = new_sq(0, asize, 64, 0);
    sq.base = mem.alloc(asize * 64, 4096);
    mem.grant(sq.base, asize * 64, RgnSq, 0, 1, 0, 0);
    sq.live = 1;
    cq = new();
    cq.qid = 0;
    cq.size = acq_size;
    cq.es = 16;
    cq.pc = 1;
    cq.vector = 0;
    cq.ien = 1;
    cq.phase = 1;
    cq.base = mem.alloc(acq_size * 16, 4096);
    mem.grant(cq.base, acq_size * 16, RgnCq, 0, 0, 1, 0);
    cq.live = 1;
    sqs[0] = sq;
    cqs[0] = cq;
    refm.reset();
    if (!vec_addr.exists(0)) msix_program(0);
    wr32(RegAqa, {4'h0, 12'(acq_size - 1), 4'h0, 12'(asize - 1)});
    wr64(RegAsq, sq.base);
    wr64(RegAcq, cq.base);
    wr32(RegCc, cc_value(1));
    if (expect_ok) begin
      wait_csts(32'h3, 32'h1, csts);
      host_run = 1;
    end
  endtask

  task automatic ctrl_disable();
    logic [31:0] csts;
    step("CC.EN clear");
    wr32(RegCc, cc_value(0));
    wait_csts(32'h1, 32'h0, csts, 100000);
    host_run = 0;
    repeat (20) @(posedge clk_i);
    host_clear();
  endtask

  task automatic apply_reset(int unsigned cycles = 5);
    rst_ni <= 1'b0;
    reset_count++;
    host_run = 0;
    foreach (bar_q[i]) begin
      bar_q[i].resp = 2'b11;
      bar_q[i].done = 1;
    end
    bar_q.delete();
    s_awvalid <= 0;
    s_wvalid <= 0;
    s_arvalid <= 0;
    s_bready <= 0;
    s_rready <= 0;
    repeat (cycles) @(posedge clk_i);
    host_clear();
    vec_addr.delete();
    vec_data.delete();
    vec_masked.delete();
    rst_ni <= 1'b1;
    last_progress = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // TRAFFIC
  // ---------------------------------------------------------------------------
  int unsigned nlb_max = 63;  // 32 KiB

  task automatic traffic(int unsigned count, int qids[$], int unsigned err_pct = 0, bit flushes = 1);
    tb_cmd c;
    step($sformatf("traffic of %0d commands", count));
    for (int unsigned i = 0; i < count; i++) begin
      tb_sq q;
      tb_shape_t s;
      int unsigned nlb;
      while (outstanding.size() >= io_max_out) @(posedge clk_i);
      q = sqs[qids[$urandom%qids.size()]];
      s = shape_random();
      if (chance(err_pct)) s.err = urange(1, 4);
      nlb = chance(50) ? urange(0, 7) : urange(0, nlb_max);
      if (flushes && chance(5)) begin
        while (q.space() == 0) @(posedge clk_i);
        c = flush_cmd();
        submit(q, c, 0);
      end else submit_io(q, chance(50), nlb, s, 0, c);
      if (chance(40) || q.space() == 0) ring_sq(q);
      else
        fork
          begin
            automatic tb_sq qq = q;
            repeat (urange(5, 50)) @(posedge clk_i);
            ring_sq(qq);
          end
        join_none
      if (chance(10)) repeat (urange(1, 200)) @(posedge clk_i);
    end
    foreach (qids[i]) ring_sq(sqs[qids[i]]);
  endtask

  task automatic wait_idle(int unsigned limit = 400000);
    longint unsigned start;
    int open;
    step("drain");
    start = cycle;
    forever begin
      open = 0;
      foreach (outstanding[k]) if (outstanding[k].kind != KindAer) open++;
      if (open == 0) break;
      if (cycle - start > limit) begin
        foreach (outstanding[k])
          if (outstanding[k].kind != KindAer)
            note($sformatf("open: SQ %0d CID %0d opcode %h fetched %0d", outstanding[k].sqid, outstanding[k].cid,
                           outstanding[k].opcode(), outstanding[k].fetched));
        fail($sformatf("%0d commands still open after %0d cycles", open, limit));
        break;
      end
      repeat (16) @(posedge clk_i);
    end
  endtask

  function automatic void dump_state();
    int n;
    n = 0;
    note($sformatf("state: %0d outstanding, FTL took %0d, flush-all ACKs %0d, firmware reset ACKs %0d, AERs %0d",
                   outstanding.size(), ftl_accepted, ftl_flush_all_acks, fw_rst_acks, fw_aer_held));
    foreach (outstanding[k]) begin
      if (n++ < 12)
        note($sformatf("  SQ %0d CID %0d opcode %h kind %s fetched %0d posted %0d", outstanding[k].sqid,
                       outstanding[k].cid, outstanding[k].opcode(), outstanding[k].kind.name(), outstanding[k].fetched,
                       outstanding[k].posted));
    end
    foreach (sqs[q])
      note($sformatf("  SQ %0d tail %0d doorbell %0d head %0d next fetch %0d", q, sqs[q].tail, sqs[q].db_tail,
                     sqs[q].head, sqs[q].fetch_ptr));
    foreach (cqs[q]) note($sformatf("  CQ %0d head %0d doorbell %0d", q, cqs[q].head, cqs[q].db_head));
  endfunction

  // ---------------------------------------------------------------------------
  // END OF TEST
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    repeat (200) @(posedge clk_i);
    foreach (outstanding[k]) begin
      if (outstanding[k].fetched && outstanding[k].kind != KindAer)
        fail($sformatf("SQ %0d CID %0d was fetched and never completed", outstanding[k].sqid, outstanding[k].cid));
    end
    if (msix_enable_bits[host_fn] && !msix_mask_bits[host_fn])
      foreach (msix_entry_at[v])
        if (!(vec_masked.exists(v) && vec_masked[v]) && msix_entry_at[v].size() != 0)
          fail($sformatf("vector %0d has no message for its CQ entry at cycle %0d", v, msix_entry_at[v][0]));
    note($sformatf("submitted %0d, completed %0d, FTL took %0d, messages %0d", submitted_count, completed_count,
                   ftl_accepted, msix_count));
    foreach (covered[name]) $display("COVER %s %0d", name, covered[name]);
    // The else is needed, because Verilator runs on to the end of the time step after $finish
    if (errors == 0) begin
      $display("PASS %s (%s)", test_name, Enterprise ? "enterprise" : "boot");
      $finish;
    end else $fatal(1, "FAIL %s with %0d errors", test_name, errors);
  endtask
