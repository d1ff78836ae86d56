module tb_hn_host_mem
  import hn_pkg::*;
  import tb_hn_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [MAxiIdW-1:0]   awid_i,
    input  logic [MAxiAddrW-1:0] awaddr_i,
    input  logic [AxiLenW-1:0]   awlen_i,
    input  logic [2:0]           awsize_i,
    input  logic [1:0]           awburst_i,
    input  hn_fn_t               awuser_i,
    input  logic                 awvalid_i,
    output logic                 awready_o,
    input  logic [MAxiDataW-1:0] wdata_i,
    input  logic [MAxiStrbW-1:0] wstrb_i,
    input  logic                 wlast_i,
    input  logic                 wvalid_i,
    output logic                 wready_o,
    output logic [MAxiIdW-1:0]   bid_o,
    output logic [1:0]           bresp_o,
    output logic                 bvalid_o,
    input  logic                 bready_i,
    input  logic [MAxiIdW-1:0]   arid_i,
    input  logic [MAxiAddrW-1:0] araddr_i,
    input  logic [AxiLenW-1:0]   arlen_i,
    input  logic [2:0]           arsize_i,
    input  logic [1:0]           arburst_i,
    input  hn_fn_t               aruser_i,
    input  logic                 arvalid_i,
    output logic                 arready_o,
    output logic [MAxiIdW-1:0]   rid_o,
    output logic [MAxiDataW-1:0] rdata_o,
    output logic [1:0]           rresp_o,
    output logic                 rlast_o,
    output logic                 rvalid_o,
    input  logic                 rready_i
);

`include "hn_assert.svh"

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  int unsigned rd_lat_min = 4;
  int unsigned rd_lat_max = 40;
  int unsigned b_lat_min = 2;
  int unsigned b_lat_max = 30;
  int unsigned stall_pct = 20;  // ready low on a channel this often
  bit interleave = 1;
  bit reorder = 1;
  logic [1:0] err_resp = AxiSlvErr;  // answer on a line marked with mem.set_err

  // Per channel ready or valid gaps in percent, -1 to follow stall_pct (R and B: half of it)
  int ar_stall = -1;
  int aw_stall = -1;
  int w_stall = -1;
  int r_stall = -1;
  int b_stall = -1;
  bit youngest_first;  // answer the newest ready read and the newest ready write first

  // Reads a test holds back, by ID range or by start address range, until it clears the range
  int unsigned hold_id_lo = 1;
  int unsigned hold_id_hi = 0;
  longint unsigned hold_addr_lo = 1;
  longint unsigned hold_addr_hi = 0;

  // Write responses a test holds back by ID range
  int unsigned hold_b_id_lo = 1;
  int unsigned hold_b_id_hi = 0;

  // With hold_cq_b set, the write response of a CQ entry waits for the cycle a test gives it, by entry key
  bit hold_cq_b;
  longint unsigned cq_b_release_at[int];

  // ---------------------------------------------------------------------------
  // OUTSTANDING TRANSACTIONS
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [MAxiIdW-1:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned next;
    longint unsigned due;
  } rd_t;

  typedef struct {
    logic [MAxiIdW-1:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned next;
    bit err;
    int owner;
    bit is_cq;
    int cqid;
    int slot;
    int key;
  } wr_t;

  typedef struct {
    logic [MAxiIdW-1:0] id;
    logic [1:0] resp;
    longint unsigned due;
    int owner;
    bit is_data;
    bit is_cq;
    int cqid;
    int key;
  } b_t;

  rd_t rd_q[$];
  wr_t aw_q[$];
  b_t b_q[$];
  bit id_busy_rd[int];
  bit id_busy_wr[int];
  int data_wr_open[int];  // data bursts to host not yet answered, by command key
  int cur_rd;
  int cur_b;
  bit r_busy;
  bit b_busy;

  function automatic tb_rgn_e id_kind(logic [7:0] id, bit write);
    if (id < IdDmaWrBase) return write ? RgnNone : RgnData;
    if (id < IdFetchBase) return write ? RgnData : RgnNone;
    if (id < IdPrpBase) return write ? RgnNone : RgnSq;
    if (id < IdQmBase) return write ? RgnNone : RgnList;
    if (id < IdCplBase) return write ? RgnNone : RgnQList;
    if (id < IdPgBase) return write ? RgnCq : RgnNone;
    return write ? RgnNone : RgnQList;
  endfunction

  function automatic bit rd_held(rd_t r);
    if (r.next != 0) return 0;
    return (r.id >= hold_id_lo && r.id <= hold_id_hi) || (r.addr >= hold_addr_lo && r.addr <= hold_addr_hi);
  endfunction

  function automatic bit b_held(b_t b);
    if (b.id >= hold_b_id_lo && b.id <= hold_b_id_hi) return 1;
    if (!hold_cq_b || !b.is_cq) return 0;
    return !cq_b_release_at.exists(b.key) || cycle < cq_b_release_at[b.key];
  endfunction

  function automatic bit stall(int setting, int unsigned fallback);
    return chance((setting < 0) ? fallback : setting);
  endfunction

  function automatic int pick_of(int ready_ix[$]);
    if (youngest_first) return ready_ix[ready_ix.size()-1];
    return reorder ? ready_ix[$urandom%ready_ix.size()] : ready_ix[0];
  endfunction

  function automatic int unsigned held_reads();
    int unsigned n;
    n = 0;
    foreach (rd_q[i]) if (rd_held(rd_q[i])) n++;
    return n;
  endfunction

  // Bytes the burst may touch: from addr to the end of its last beat
  function automatic void check_burst(string ch, logic [7:0] id, longint unsigned addr,
                                      int unsigned len, int unsigned size, int unsigned burst);
    longint unsigned last;
    last = (addr & ~64'h1f) + 32 * (len + 1) - 1;
    if (size != 5) fail($sformatf("m_axi %s size %0d", ch, size));
    if (burst != 1) fail($sformatf("m_axi %s burst %0d", ch, burst));
    if (len > 15) fail($sformatf("m_axi %s len %0d above 16 beats", ch, len));
    if ((last >> 12) != (addr >> 12))
      fail($sformatf("m_axi %s id %h addr %h len %0d crosses 4 KiB", ch, id, addr, len));
    if (id_kind(id, ch == "aw") == RgnNone) fail($sformatf("m_axi %s uses id %h", ch, id));
  endfunction

  // The user field names the function that owns the bytes, the PF for every page a VF was not given
  function automatic void check_user(string ch, logic [7:0] id, longint unsigned addr, hn_fn_t user);
    int want;
    want = mem.fn_of(addr);
    if ($isunknown(user)) fail($sformatf("m_axi %suser unknown, id %h addr %h", ch, id, addr));
    else if (int'(user) != want)
      fail($sformatf("m_axi %suser %0d, id %h addr %h belongs to function %0d", ch, user, id, addr, want));
    else if (user != 0) cover_hit("m_axi_user_vf");
  endfunction

  // Every byte a read beat starts at must be readable by that client
  function automatic void guard_read(logic [7:0] id, longint unsigned a);
    tb_rgn_e want;
    want = id_kind(id, 0);
    if (!mem.perm.exists(a >> 5) || !mem.perm[a>>5].rd[a%32]) begin
      fail($sformatf("guard: read id %h at %h not described", id, a));
      return;
    end
    if (mem.perm[a>>5].kind != want)
      fail($sformatf("guard: read id %h at %h hits %s memory", id, a, mem.perm[a>>5].kind.name()));
  endfunction

  // SQ fetch: the slots read must have been submitted and not fetched yet
  function automatic void note_fetch(logic [7:0] id, longint unsigned addr, int unsigned len);
    tb_perm_t p;
    tb_sq q;
    int unsigned first, count;
    if (!mem.perm.exists(addr >> 5)) return;
    p = mem.perm[addr>>5];
    if (p.kind != RgnSq || !sqs.exists(p.owner)) return;
    q = sqs[p.owner];
    if ((p.qoff + addr % 32) % q.es != 0) fail($sformatf("fetch of SQ %0d at %h not on an entry", q.qid, addr));
    first = (p.qoff + addr % 32) / q.es;
    count = (32 * (len + 1)) / q.es;
    if (count == 0) count = 1;
    if (count > 8) fail($sformatf("fetch of SQ %0d batch of %0d entries", q.qid, count));
    if (count == 8) cover_hit("fetch_batch_8");
    if (first + count == q.size) cover_hit("fetch_batch_ends_at_queue_end");
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned s;
      s = (first + i) % q.size;
      if (s != q.fetch_ptr || s == q.db_tail || !q.slot_cmd.exists(s) || q.slot_cmd[s].fetched) begin
        fail($sformatf("fetch of SQ %0d slot %0d (batch at %0d of %0d): next new slot %0d, doorbell tail %0d",
                       q.qid, s, first, count, q.fetch_ptr, q.db_tail));
        break;
      end
      if (s == 0 && q.fetched_total >= q.size) cover_hit("sq_fetch_wraps");
      q.fetched_total++;
      q.slot_cmd[s].fetched = 1;
      q.slot_cmd[s].fetch_cycle = cycle;
      q.fetch_ptr = (s + 1) % q.size;
    end
  endfunction

  // Beat 0 starts at the lane of the address and every beat but the last ends at lane 31, so the
  // strobes of a burst cover one byte range without a hole and with no empty beat
  function automatic void check_strobes(wr_t w, logic [31:0] strb);
    int unsigned first, lane;
    logic [32:0] run;
    first = (w.next == 0) ? w.addr % 32 : 0;
    if (strb == '0) begin
      fail($sformatf("m_axi w id %h addr %h beat %0d of %0d without strobes", w.id, w.addr, w.next, w.beats));
      return;
    end
    lane = 0;
    while (!strb[lane]) lane++;
    if (lane != first)
      fail($sformatf("m_axi w id %h addr %h beat %0d of %0d strobes %h from lane %0d, expected lane %0d", w.id,
                     w.addr, w.next, w.beats, strb, lane, first));
    run = {1'b0, strb} >> lane;
    if ((run & (run + 1)) != 0)
      fail($sformatf("m_axi w id %h addr %h beat %0d strobes %h with a hole", w.id, w.addr, w.next, strb));
    if (w.next + 1 != w.beats && !strb[31])
      fail($sformatf("m_axi w id %h addr %h beat %0d of %0d strobes %h stop before lane 31", w.id, w.addr, w.next,
                     w.beats, strb));
    if (w.next == 0 && w.addr % 32 != 0) cover_hit("m_axi_aw_unaligned");
  endfunction

  // CQ entry write: slot free, phase, strobes, data before entry
  function automatic void note_cq_beat(inout wr_t w, input logic [255:0] data, input logic [31:0] strb);
    tb_perm_t p;
    tb_cq q;
    longint unsigned a;
    int unsigned s, lane;
    logic [31:0] dw[8];
    a = w.addr;
    if (!mem.perm.exists(a >> 5)) return;
    p = mem.perm[a>>5];
    if (p.kind != RgnCq || !cqs.exists(p.owner)) return;
    q = cqs[p.owner];
    if (w.beats != 1) fail($sformatf("CQ %0d entry write of %0d beats", q.qid, w.beats));
    if ((p.qoff + a % 32) % q.es != 0) fail($sformatf("CQ %0d entry at %h not on a slot", q.qid, a));
    lane = a % 32;
    if (strb != ((q.es == 32) ? 32'hFFFF_FFFF : (32'hFFFF << lane)))
      fail($sformatf("CQ %0d entry strobes %h", q.qid, strb));
    s = (p.qoff + lane) / q.es;
    for (int i = 0; i < 8; i++) dw[i] = data[8*lane+32*i+:32];
    if (q.es == 32 && {dw[4], dw[5], dw[6], dw[7]} != '0) fail($sformatf("CQ %0d entry bytes 16-31 not zero", q.qid));
    if (q.written.exists(s)) fail($sformatf("CQ %0d overrun: slot %0d written again before it was consumed", q.qid, s));
    if ((s + q.size - q.db_head) % q.size > q.size - 2)
      fail($sformatf("CQ %0d overrun: slot %0d with doorbell head %0d", q.qid, s, q.db_head));
    if (!q.slot_phase.exists(s)) q.slot_phase[s] = 1'b1;
    if (dw[3][16] != q.slot_phase[s])
      fail($sformatf("CQ %0d slot %0d phase %0d, expected %0d", q.qid, s, dw[3][16], q.slot_phase[s]));
    q.slot_phase[s] = !q.slot_phase[s];
    q.written[s] = 1;
    if (dw[3][16] == 1'b0) cover_hit("cq_entry_phase_0");
    if (q.written.size() == q.size - 1) cover_hit("cq_full");
    w.is_cq = 1;
    w.cqid = q.qid;
    w.slot = s;
    w.key = (dw[2][31:16] << 16) | dw[3][15:0];
    if (outstanding.exists(w.key)) begin
      outstanding[w.key].posted = 1;
      outstanding[w.key].post_cycle = cycle;
    end
    if (data_wr_open.exists(w.key) && data_wr_open[w.key] != 0)
      fail($sformatf("CQ %0d entry for SQ %0d CID %0d before %0d data write responses",
                     q.qid, dw[2][31:16], dw[3][15:0], data_wr_open[w.key]));
  endfunction

  // ---------------------------------------------------------------------------
  // CHANNELS
  // ---------------------------------------------------------------------------
  initial begin
    awready_o = 0;
    wready_o = 0;
    arready_o = 0;
    bvalid_o = 0;
    rvalid_o = 0;
    bid_o = 0;
    bresp_o = 0;
    rid_o = 0;
    rdata_o = 0;
    rresp_o = 0;
    rlast_o = 0;
    void'($value$plusargs("RD_LAT_MIN=%d", rd_lat_min));
    void'($value$plusargs("RD_LAT_MAX=%d", rd_lat_max));
    void'($value$plusargs("MEM_STALL=%d", stall_pct));
    if ($test$plusargs("IN_ORDER")) begin
      interleave = 0;
      reorder = 0;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      id_busy_rd.delete();
      id_busy_wr.delete();
      data_wr_open.delete();
      r_busy = 0;
      b_busy = 0;
      awready_o <= 0;
      wready_o <= 0;
      arready_o <= 0;
      bvalid_o <= 0;
      rvalid_o <= 0;
    end else begin
      // AR
      if (watch_fetch && arvalid_i && arid_i >= IdFetchBase && arid_i < IdPrpBase) begin
        first_fetch_cycle = cycle;
        watch_fetch = 0;
      end
      if (arvalid_i && arready_o && $isunknown({arid_i, araddr_i, arlen_i, arsize_i, arburst_i}))
        fail($sformatf("m_axi ar with unknown bits: id %h addr %h len %h", arid_i, araddr_i, arlen_i));
      else if (arvalid_i && arready_o) begin
        rd_t r;
        check_burst("ar", arid_i, araddr_i, arlen_i, arsize_i, arburst_i);
        check_user("ar", arid_i, araddr_i, aruser_i);
        if (id_busy_rd.exists(arid_i)) fail($sformatf("m_axi ar id %h reused while outstanding", arid_i));
        id_busy_rd[arid_i] = 1;
        r.id = arid_i;
        r.addr = araddr_i;
        r.beats = arlen_i + 1;
        r.next = 0;
        r.due = cycle + urange(rd_lat_min, rd_lat_max);
        rd_q.push_back(r);
        if (arid_i >= IdFetchBase && arid_i < IdPrpBase) note_fetch(arid_i, araddr_i, arlen_i);
        last_progress = cycle;
      end
      arready_o <= !stall(ar_stall, stall_pct);

      // R
      if (rvalid_o && rready_i) begin
        r_beats++;
        last_progress = cycle;
        rd_q[cur_rd].next++;
        if (rd_q[cur_rd].next == rd_q[cur_rd].beats) begin
          id_busy_rd.delete(rd_q[cur_rd].id);
          rd_q.delete(cur_rd);
          r_busy = 0;
        end
        rvalid_o <= 0;
      end
      if (!(rvalid_o && !rready_i)) begin
        int pick;
        pick = -1;
        if (r_busy && !(interleave && chance(25))) pick = cur_rd;
        else begin
          int ready_ix[$];
          ready_ix.delete();
          foreach (rd_q[i]) if (rd_q[i].due <= cycle && !rd_held(rd_q[i])) ready_ix.push_back(i);
          if (ready_ix.size() != 0) pick = pick_of(ready_ix);
        end
        if (pick >= 0 && !stall(r_stall, stall_pct / 2)) begin
          longint unsigned a;
          rd_t r;
          r = rd_q[pick];
          a = (r.next == 0) ? r.addr : (r.addr & ~64'h1f) + 32 * r.next;
          guard_read(r.id, a);
          cur_rd = pick;
          r_busy = 1;
          rvalid_o <= 1;
          rid_o <= r.id;
          rdata_o <= mem.get_line(a >> 5);
          rresp_o <= mem.is_err(a) ? err_resp : AxiOkay;
          if (mem.is_err(a)) cover_hit("axi_read_error");
          if (r_busy && pick != cur_rd) cover_hit("r_interleaved");
          rlast_o <= (r.next + 1 == r.beats);
        end
      end

      // AW
      if (watch_cq_aw && awvalid_i && awid_i >= IdCplBase && awid_i < IdPgBase) begin
        cq_aw_cycle = cycle;
        watch_cq_aw = 0;
      end
      if (awvalid_i && awready_o && $isunknown({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}))
        fail($sformatf("m_axi aw with unknown bits: id %h addr %h len %h", awid_i, awaddr_i, awlen_i));
      else if (awvalid_i && awready_o) begin
        wr_t w;
        check_burst("aw", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i);
        check_user("aw", awid_i, awaddr_i, awuser_i);
        if (id_busy_wr.exists(awid_i)) fail($sformatf("m_axi aw id %h reused while outstanding", awid_i));
        id_busy_wr[awid_i] = 1;
        w.id = awid_i;
        w.addr = awaddr_i;
        w.beats = awlen_i + 1;
        w.next = 0;
        w.err = 0;
        w.is_cq = 0;
        w.key = -1;
        w.owner = -1;
        if (awid_i >= IdDmaWrBase && awid_i < IdFetchBase && mem.perm.exists(awaddr_i >> 5)) begin
          w.owner = mem.perm[awaddr_i>>5].owner;
          if (!data_wr_open.exists(w.owner)) data_wr_open[w.owner] = 0;
          data_wr_open[w.owner]++;
        end
        aw_q.push_back(w);
        last_progress = cycle;
      end
      awready_o <= !stall(aw_stall, stall_pct);

      // W, only once its AW is in
      if (wvalid_i && wready_o) begin
        longint unsigned a, l;
        logic [255:0] d;
        tb_rgn_e want;
        if (aw_q.size() == 0) fail("m_axi w beat without an address");
        else begin
          a = (aw_q[0].next == 0) ? aw_q[0].addr : (aw_q[0].addr & ~64'h1f) + 32 * aw_q[0].next;
          l = a >> 5;
          want = id_kind(aw_q[0].id, 1);
          if (aw_q[0].next == 0 && (wstrb_i & ((32'h1 << (a % 32)) - 1)) != 0)
            fail($sformatf("m_axi w strobes below the start address %h", a));
          check_strobes(aw_q[0], wstrb_i);
          if (wlast_i != (aw_q[0].next + 1 == aw_q[0].beats))
            fail($sformatf("m_axi wlast %0d on beat %0d of %0d", wlast_i, aw_q[0].next, aw_q[0].beats));
          if (want == RgnCq && aw_q[0].next == 0) begin
            wr_t w;
            w = aw_q[0];
            note_cq_beat(w, wdata_i, wstrb_i);
            aw_q[0] = w;
          end
          d = mem.get_line(l);
          for (int b = 0; b < 32; b++) begin
            if (!wstrb_i[b]) continue;
            if (!mem.perm.exists(l) || !mem.perm[l].wr[b]) begin
              fail($sformatf("guard: write id %h at %h not described", aw_q[0].id, (l << 5) + b));
              break;
            end
            if (mem.perm[l].kind != want) begin
              fail($sformatf("guard: write id %h at %h hits %s memory", aw_q[0].id, (l << 5) + b,
                             mem.perm[l].kind.name()));
              break;
            end
          end
          if (mem.is_err(a)) aw_q[0].err = 1;
          else begin
            for (int b = 0; b < 32; b++) if (wstrb_i[b]) d[8*b+:8] = wdata_i[8*b+:8];
            mem.line[l] = d;
          end
          aw_q[0].next++;
          if (aw_q[0].next == aw_q[0].beats) begin
            b_t b;
            b.id = aw_q[0].id;
            b.resp = aw_q[0].err ? err_resp : AxiOkay;
            b.due = cycle + urange(b_lat_min, b_lat_max);
            b.owner = aw_q[0].owner;
            b.is_data = aw_q[0].owner != -1;
            b.is_cq = aw_q[0].is_cq;
            b.cqid = aw_q[0].cqid;
            b.key = aw_q[0].key;
            b_q.push_back(b);
            void'(aw_q.pop_front());
          end
        end
        last_progress = cycle;
      end
      wready_o <= (aw_q.size() != 0) && !stall(w_stall, stall_pct);

      // B
      if (bvalid_o && bready_i) begin
        b_t b;
        b = b_q[cur_b];
        id_busy_wr.delete(b.id);
        if (b.is_data) data_wr_open[b.owner]--;
        if (b.is_cq && b.resp == AxiOkay) begin
          int v;
          v = cq_vector_of(b.cqid);
          if (v >= 0) begin
            if (!msix_entries.exists(v)) msix_entries[v] = 0;
            msix_entries[v]++;
            msix_entry_at[v].push_back(cycle);
          end
        end
        b_q.delete(cur_b);
        bvalid_o <= 0;
        b_busy = 0;
        last_progress = cycle;
      end
      if (!(bvalid_o && !bready_i)) begin
        int ready_ix[$];
        ready_ix.delete();
        foreach (b_q[i])
          if (b_q[i].due <= cycle && !b_held(b_q[i])) ready_ix.push_back(i);
        if (ready_ix.size() != 0 && !stall(b_stall, stall_pct / 2)) begin
          cur_b = pick_of(ready_ix);
          bvalid_o <= 1;
          bid_o <= b_q[cur_b].id;
          bresp_o <= b_q[cur_b].resp;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROTOCOL
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(m_ar_stable, arvalid_i, arready_o, {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, aruser_i})
  `HN_ASSERT_STABLE(m_aw_stable, awvalid_i, awready_o, {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awuser_i})
  `HN_ASSERT_STABLE(m_w_stable, wvalid_i, wready_o, {wdata_i, wstrb_i, wlast_i})
  `HN_ASSERT_KNOWN(m_ar_valid_known, arvalid_i)
  `HN_ASSERT_KNOWN(m_aw_valid_known, awvalid_i)
  `HN_ASSERT_KNOWN(m_w_valid_known, wvalid_i)
  `HN_ASSERT_KNOWN(m_r_ready_known, rready_i)
  `HN_ASSERT_KNOWN(m_b_ready_known, bready_i)

endmodule
