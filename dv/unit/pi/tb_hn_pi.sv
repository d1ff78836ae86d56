// Self-checking testbench of the protection information engine.
module tb_hn_pi;
  import hn_pkg::*;
  import tb_hn_pi_pkg::*;

  `include "hn_assert.svh"

  localparam int unsigned StallCycles = 20000;
  localparam int unsigned DrainCycles = 400000;
  localparam int unsigned RspLatency = 2;

  typedef struct {
    longint              due;
    logic [LineBits-1:0] data;
    int                  id;
  } rsp_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  hn_ctrl_t ctrl;

  logic xfer_valid_i;
  logic xfer_ready_o;
  hn_xfer_t xfer_i;
  logic xfer_valid_o;
  logic xfer_ready_i;
  hn_xfer_t xfer_o;
  logic ddone_valid_i;
  logic ddone_ready_o;
  hn_data_done_t ddone_i;
  logic ddone_valid_o;
  logic ddone_ready_i;
  hn_data_done_t ddone_o;
  logic tb_buf_valid;
  logic tb_buf_ready;
  hn_buf_req_t tb_buf;
  logic tb_buf_rsp_valid;
  hn_buf_rsp_t tb_buf_rsp;
  logic fb_buf_valid;
  logic fb_buf_ready;
  hn_buf_req_t fb_buf;
  logic fb_buf_rsp_valid;
  hn_buf_rsp_t fb_buf_rsp;
  logic idle;

  hn_pi dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctrl_i            (ctrl),
      .xfer_valid_i      (xfer_valid_i),
      .xfer_ready_o      (xfer_ready_o),
      .xfer_i            (xfer_i),
      .xfer_valid_o      (xfer_valid_o),
      .xfer_ready_i      (xfer_ready_i),
      .xfer_o            (xfer_o),
      .ddone_valid_i     (ddone_valid_i),
      .ddone_ready_o     (ddone_ready_o),
      .ddone_i           (ddone_i),
      .land_valid_i      (1'b0),
      .land_slot_i       ('0),
      .land_line_i       ('0),
      .ddone_valid_o     (ddone_valid_o),
      .ddone_ready_i     (ddone_ready_i),
      .ddone_o           (ddone_o),
      .tb_buf_valid_o    (tb_buf_valid),
      .tb_buf_ready_i    (tb_buf_ready),
      .tb_buf_o          (tb_buf),
      .tb_buf_rsp_valid_i(tb_buf_rsp_valid),
      .tb_buf_rsp_i      (tb_buf_rsp),
      .fb_buf_valid_o    (fb_buf_valid),
      .fb_buf_ready_i    (fb_buf_ready),
      .fb_buf_o          (fb_buf),
      .fb_buf_rsp_valid_i(fb_buf_rsp_valid),
      .fb_buf_rsp_i      (fb_buf_rsp),
      .idle_o            (idle)
  );

  always #5 clk_i = !clk_i;

  // ---------------------------------------------------------------------------
  // PORT RULES
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(xfer_o_stable_a, xfer_valid_o, xfer_ready_i, xfer_o)
  `HN_ASSERT_STABLE(ddone_o_stable_a, ddone_valid_o, ddone_ready_i, ddone_o)
  `HN_ASSERT_STABLE(tb_buf_stable_a, tb_buf_valid, tb_buf_ready, tb_buf)
  `HN_ASSERT_STABLE(fb_buf_stable_a, fb_buf_valid, fb_buf_ready, fb_buf)
  `HN_ASSERT_KNOWN(xfer_valid_known_a, xfer_valid_o)
  `HN_ASSERT_KNOWN(xfer_ready_known_a, xfer_ready_o)
  `HN_ASSERT_KNOWN(ddone_valid_known_a, ddone_valid_o)
  `HN_ASSERT_KNOWN(ddone_ready_known_a, ddone_ready_o)
  `HN_ASSERT_KNOWN(tb_buf_valid_known_a, tb_buf_valid)
  `HN_ASSERT_KNOWN(fb_buf_valid_known_a, fb_buf_valid)
  `HN_ASSERT_KNOWN(idle_known_a, idle)
  `HN_ASSERT(xfer_o_known_a, xfer_valid_o |-> !$isunknown(xfer_o))
  `HN_ASSERT(ddone_o_known_a, ddone_valid_o |-> !$isunknown(ddone_o))
  `HN_ASSERT(tb_buf_known_a, tb_buf_valid |-> !$isunknown({tb_buf.we, tb_buf.line, tb_buf.den}))
  `HN_ASSERT(fb_buf_known_a, fb_buf_valid |-> !$isunknown({fb_buf.we, fb_buf.line}))
  `HN_ASSERT(fb_read_only_a, fb_buf_valid |-> !fb_buf.we)
  `HN_ASSERT(ddone_o_unmarked_a, ddone_valid_o |-> !ddone_o.mark.valid)
  `HN_ASSERT(idle_offer_a,
             idle |-> !(xfer_valid_o || ddone_valid_o || tb_buf_valid || fb_buf_valid))

  // No port takes or offers a transfer while rst_ni is low
  rst_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |-> !(xfer_valid_o || xfer_ready_o || ddone_valid_o ||
                                                  ddone_ready_o || tb_buf_valid || fb_buf_valid))
  else $error("tb_hn_pi: a port is active while rst_ni is low");

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic [LineBits-1:0] mem[Lines];
  int line_owner[Lines];
  int slot_owner[PiSlots];  // request waiting for its data in the slot
  int slot_last[PiSlots];  // last request given the slot
  pi_req reqs[int];
  int by_key[int];
  int tag_live[int];  // requests alive per tag
  logic [GenW-1:0] tag_gen[int];
  int tag_reqid[int];
  int next_id;
  int alloc_ptr;
  int errors;
  longint cyc;
  int abort_age;
  longint last_event;
  longint max_cycles;

  int offer_q[$];
  int offer_id;
  bit xfer_taken;
  int ddi_id;
  bit ddi_taken;
  int dma_q[$];
  int lane_tb[$];
  int lane_fb[$];
  rsp_t tb_rsp_q[$];
  rsp_t fb_rsp_q[$];
  logic tb_take;
  logic fb_take;
  logic fb_first;
  logic lanes_met;  // both lanes asked for one free bank at the last edge
  logic [BufBanks-1:0] bank_busy;
  logic [511:0] noise;  // payload of an input without valid

  // stimulus settings, in percent
  int p_offer;
  int p_xfer_rdy;
  int p_ddone_rdy;
  int p_tb_take;
  int p_fb_take;
  int p_bank;
  int p_dma;
  int p_inorder;
  int dma_lat_min;
  int dma_lat_max;
  int p_dma_err;
  int p_dma_abort;
  bit dma_hold;
  int dma_budget;  // ddone_i the held data mover may still send
  bit offer_en;
  bit force_offer;
  bit abort_on;
  int abort_end;  // controller reset end: clear pulse, then data_abort low
  bit rst_assert;
  bit rst_release;

  // measurement
  bit measure;
  longint lane_first[2];
  longint lane_last[2];
  int lane_lines[2];
  int lane_writes;

  // counters
  int n_in;
  int n_out;
  int n_xfer_o;
  int n_pass_ok[2];  // by direction, 1 is controller to host
  int n_pass_fail[2];
  int n_insert;
  int n_bypass;
  int n_aborted[2];
  int n_abort_direct;
  int n_lost;  // requests inside the unit when rst_ni fell
  int n_arrive_abort[2];  // requests with a pass taken during a controller reset
  int n_must_abort[2];  // passes not finished when a controller reset started
  int n_passthrough_err;
  int n_tb_reads;
  int n_fb_reads;
  int n_tb_writes;
  int n_merged_writes;
  int n_one_dword_writes;
  int n_straddle;
  int n_escape[4];
  int n_wrap;
  int n_slots_max;
  int slots_busy;
  int n_slot_early;  // slots given out again before the last holder's ddone_o
  int writes_open;  // writes with a pass between xfer_o and ddone_o
  int n_writes_open_max;
  int n_first_cycle;
  int n_out_of_order_dma;
  int cov_fail[2][3][3];  // direction, check, first middle last
  int cov_lbads[4];
  int cov_md[17];
  int cov_type[4];
  int cov_pif[2];
  int cov_ext[2];
  int cov_pract[2][2];
  int cov_prchk[2][8];
  int cov_buf_dw[8];
  int cov_block_dw[8];
  int cov_pi_dw[8];

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic int key_of(input logic [TagW-1:0] tag, input logic [ReqIdW-1:0] reqid);
    return (int'(tag) << ReqIdW) | int'(reqid);
  endfunction

  // +TRACE=N prints every port event of request N
  int trace_id;

  task automatic trace(input int id, input string what);
    if (id == trace_id) $display("tb_hn_pi: cycle %0d: request %0d %s", cyc, id, what);
  endtask

  task automatic fail(input string msg);
    errors++;
    $error("tb_hn_pi: cycle %0d: %s", cyc, msg);
  endtask

  function automatic string tell(input pi_req r);
    return $sformatf(
        "request %0d (tag %0d reqid %0d, %s, D %0d M %0d n %0d k0 %0d type %0d pif %0d ext %0d pract %0d prchk %03b, buf %0h)",
        r.id,
        r.x.req.tag,
        r.x.req.reqid,
        r.x.to_host ? "C2H" : "H2C",
        r.d,
        r.m,
        r.n,
        r.k0,
        r.ptype,
        r.pif,
        r.ext,
        r.x.pi.pract,
        r.x.pi.prchk,
        r.buf_addr()
    );
  endfunction

  function automatic string progress(input pi_req r);
    return $sformatf(
        "taken at %0d, xfer_o at %0d, ddone_i %s %0d, %0d lines read, %0d PI writes",
        r.acc_cyc,
        r.on_xfer_o ? r.xfer_o_cyc : -1,
        r.ddi_acc ? "taken" : (r.ddi_sent ? "offered" : "not sent"),
        r.ddi_acc ? int'(r.ddi.done) : -1,
        r.reads,
        r.writes
    );
  endfunction

  function automatic string tell_done(input hn_data_done_t o);
    return $sformatf("done %0d status sct %0h sc %0h dnr %0d", o.done, o.status.sct, o.status.sc,
                     o.status.dnr);
  endfunction

  // ---------------------------------------------------------------------------
  // BUFFER MODEL
  // ---------------------------------------------------------------------------
  // Eight line-interleaved banks. The bench's own traffic holds random banks, and the two
  // lanes meeting on one bank take turns.
  logic [BufBankW-1:0] tb_bank;
  logic [BufBankW-1:0] fb_bank;
  logic lanes_meet;

  assign tb_bank = tb_buf.line[BufBankW-1:0];
  assign fb_bank = fb_buf.line[BufBankW-1:0];
  assign lanes_meet = tb_buf_valid && fb_buf_valid && (tb_bank == fb_bank);
  assign tb_buf_ready = rst_ni && tb_take && !bank_busy[tb_bank] &&
                        !(lanes_meet && fb_take && fb_first);
  assign fb_buf_ready = rst_ni && fb_take && !bank_busy[fb_bank] &&
                        !(lanes_meet && tb_take && !fb_first);

  function automatic byte unsigned mem_byte(input int addr);
    return mem[addr/LineBytes][8*(addr%LineBytes)+:8];
  endfunction

  task automatic mem_put(input int addr, input byte unsigned value);
    mem[addr/LineBytes][8*(addr%LineBytes)+:8] = value;
  endtask

  function automatic int alloc_lines(input int count);
    int start;
    int i;
    int busy;
    for (int pass_index = 0; pass_index < 2; pass_index++) begin
      start = (pass_index == 0) ? alloc_ptr : 0;
      i = start;
      while (i + count <= Lines) begin
        busy = -1;
        for (int l = i; l < i + count; l++) begin
          if (line_owner[l] >= 0) begin
            busy = l;
            break;
          end
        end
        if (busy < 0) begin
          alloc_ptr = (i + count + $urandom_range(0, 3)) % Lines;
          return i;
        end
        i = busy + 1;
      end
    end
    return -1;
  endfunction

  function automatic int alloc_at(input int base, input int count);
    if (base + count > Lines) $fatal(1, "tb_hn_pi: bench asked for lines past the buffer");
    for (int l = base; l < base + count; l++) if (line_owner[l] >= 0) return -1;
    return base;
  endfunction

  // The data mover's writes of a host-to-controller request
  task automatic land(input pi_req r);
    for (int i = 0; i < r.lines * LineBytes; i++) begin
      if (r.landed[i]) mem_put(r.region_base() + i, r.post[i]);
    end
  endtask

  function automatic bit region_is(input pi_req r, input int img, output int addr);
    for (int i = 0; i < r.lines * LineBytes; i++) begin
      if (mem_byte(r.region_base() + i) != r.img_get(img, i)) begin
        addr = r.region_base() + i;
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  function automatic int host_block(input req_cfg c);
    int d;
    int m;
    d = 512 << c.fmt.lbads;
    m = 8 * int'(c.fmt.md_units);
    if (c.fmt.valid && c.fmt.ext && (m != 0) && !(c.pract && (m == 8))) return d + m;
    return d;
  endfunction

  // A request as the tracker hands it on, with its buffer region and bytes
  task automatic send(input req_cfg c, output int id);
    pi_req r;
    hn_xfer_t x;
    int tag;
    int d;
    int m;
    int bytes;
    int align;
    int nlines;
    int base;
    int waited;
    bit has_md;
    d = 512 << c.fmt.lbads;
    m = c.fmt.valid ? 8 * int'(c.fmt.md_units) : 0;
    has_md = c.fmt.valid && (m != 0);

    // command
    if (c.tag >= 0) begin
      tag = c.tag;
    end else begin
      do tag = $urandom_range(0, NumTags - 1); while (tag_live.exists(tag) && tag_live[tag] != 0);
      tag_gen[tag] = GenW'($urandom());
      tag_reqid[tag] = $urandom_range(0, 255);
      c.tag = tag;
    end
    if (!tag_live.exists(tag)) tag_live[tag] = 0;
    x = '0;
    x.req.tag = TagW'(tag);
    x.req.gen = tag_gen[tag];
    x.req.reqid = ReqIdW'(tag_reqid[tag]);
    tag_reqid[tag] = (tag_reqid[tag] + 1) % 256;
    x.req.fw = 1'($urandom());
    x.to_host = c.to_host;
    x.psdt = 2'($urandom_range(0, 1));
    x.dptr1 = {$urandom(), $urandom()};
    x.dptr2 = {$urandom(), $urandom()};
    x.pi.fmt = c.fmt;
    if (has_md) begin
      x.req.offset = XferLenW'(c.first_block * d);
      x.req.length = XferLenW'(c.blocks * d);
      x.req.total  = XferLenW'((c.first_block + c.blocks + c.extra_blocks) * d);
      if ((c.first_block + c.blocks + c.extra_blocks) * host_block(c) > HostMax)
        $fatal(1, "tb_hn_pi: bench asked for a host total over 256 KiB");
      x.pi.ilbrt = c.ilbrt;
      x.pi.lbat  = c.lbat;
      x.pi.lbatm = c.lbatm;
      x.pi.mptr  = {$urandom(), $urandom() & 32'hFFFF_FFFC};
      if (c.fmt.pi_type != 0) begin
        x.pi.pract = c.pract;
        x.pi.prchk = c.prchk;
      end
      bytes = c.blocks * (d + m);
    end else begin
      x.req.length = XferLenW'(4 * c.blocks);
      x.req.offset = XferLenW'(4 * c.first_block);
      x.req.total = XferLenW'(4 * (c.first_block + c.blocks + c.extra_blocks));
      bytes = 4 * c.blocks;
    end

    id = next_id++;
    r  = new(id);
    if (has_md && (c.fmt.pi_type != 0) && ((c.prchk != 0) || (c.pract && !c.to_host))) begin
      align  = (c.align >= 0) ? c.align : $urandom_range(0, 7);
      nlines = (4 * align + bytes + LineBytes - 1) / LineBytes;
      if (nlines > Lines) $fatal(1, "tb_hn_pi: bench asked for %0d lines", nlines);
      waited = 0;
      base   = (c.base >= 0) ? alloc_at(c.base, nlines) : alloc_lines(nlines);
      while (base < 0) begin
        @(negedge clk_i);
        waited++;
        if (waited > DrainCycles) $fatal(1, "tb_hn_pi: no buffer region of %0d lines", nlines);
        base = (c.base >= 0) ? alloc_at(c.base, nlines) : alloc_lines(nlines);
      end
      x.req.buf_addr = BufAddrW'(base * LineBytes + 4 * align);
      r.build(c, x, base, nlines);
      for (int l = base; l < base + nlines; l++) line_owner[l] = id;
      for (int i = 0; i < nlines * LineBytes; i++) mem_put(base * LineBytes + i, r.pre[i]);
      // the FTL fills the buffer before it sends a read's DATA request
      if (c.to_host) begin
        for (int i = 0; i < nlines * LineBytes; i++) mem_put(base * LineBytes + i, r.post[i]);
      end
      count_cover(r);
    end else begin
      x.req.buf_addr = BufAddrW'(4 * $urandom_range(0, (BufBytes - bytes) / 4));
      r.build(c, x, 0, 0);
      n_bypass++;
    end
    r.dma_delay = -1;
    reqs[id] = r;
    by_key[key_of(x.req.tag, x.req.reqid)] = id;
    tag_live[tag]++;
    offer_q.push_back(id);
  endtask

  task automatic count_cover(input pi_req r);
    int dir;
    dir = r.x.to_host ? 1 : 0;
    cov_lbads[r.x.pi.fmt.lbads]++;
    cov_md[r.x.pi.fmt.md_units]++;
    cov_type[r.ptype]++;
    cov_pif[r.pif]++;
    cov_ext[r.ext]++;
    cov_pract[dir][r.x.pi.pract]++;
    cov_prchk[dir][r.x.pi.prchk]++;
    cov_buf_dw[(r.buf_addr()%LineBytes)/4]++;
    for (int j = 0; j < r.n; j++) begin
      cov_block_dw[(r.data_at(j)%LineBytes)/4]++;
      cov_pi_dw[(r.pi_at(j)%LineBytes)/4]++;
    end
    n_straddle += r.straddles;
    if (r.wrapped) n_wrap++;
    for (int e = 1; e < 4; e++) if (r.ptype == e) n_escape[e] += r.escapes;
  endtask

  function automatic void lane_drop(input int id);
    for (int i = 0; i < lane_tb.size(); i++) begin
      if (lane_tb[i] == id) begin
        lane_tb.delete(i);
        break;
      end
    end
    for (int i = 0; i < lane_fb.size(); i++) begin
      if (lane_fb[i] == id) begin
        lane_fb.delete(i);
        break;
      end
    end
  endfunction

  // A pass has given its outcome, on xfer_o or ddone_o
  task automatic resolve(input pi_req r, input bit aborted, input bit failed, input bit on_ddone);
    int q[$];
    pi_req e;
    bit e_ddone;
    int dir;
    int pos;
    dir = r.x.to_host ? 1 : 0;
    r.resolved = 1'b1;
    if (r.must_abort && !aborted)
      fail($sformatf(
           "%s finished its pass, which had lines left to read when the reset started", tell(r)));
    if (aborted) begin
      n_aborted[dir]++;
      if (r.reads_out != 0)
        fail($sformatf("%s retired aborted with %0d reads outstanding", tell(r), r.reads_out));
    end else begin
      if (!failed) begin
        for (int l = 0; l < r.lines; l++) begin
          if (r.need[l] && (r.read_count[l] == 0))
            fail($sformatf("%s passed without reading line %0d", tell(r), r.base_line + l));
        end
      end
      if (r.insert) begin
        foreach (r.pi_dw_writes[a]) begin
          if (r.pi_dw_writes[a] == 0)
            fail($sformatf("%s ended without writing PI dword at %0h", tell(r), 4 * a));
        end
      end
      // one lane checks its requests in arrival order
      q = r.x.to_host ? lane_fb : lane_tb;
      foreach (q[i]) begin
        if (q[i] == r.id) break;
        e = reqs[q[i]];
        e_ddone = !e.x.to_host || e.fail;
        if (!e.resolved && !e.lane_abort && !r.lane_abort && (e_ddone == on_ddone))
          fail($sformatf("%s ended before %s, which reached the lane first", tell(r), tell(e)));
      end
      if (failed && r.fail) begin
        pos = (r.fail_block == 0) ? 0 : ((r.fail_block == r.n - 1) ? 2 : 1);
        cov_fail[dir][int'(r.status.sc)-'h82][pos]++;
        n_pass_fail[dir]++;
      end else if (r.insert) begin
        n_insert++;
      end else begin
        n_pass_ok[dir]++;
      end
    end
    if (measure && !aborted) begin
      if (r.reads != 0) begin
        if (lane_lines[dir] == 0 || r.first_read < lane_first[dir]) lane_first[dir] = r.first_read;
        if (r.last_read > lane_last[dir]) lane_last[dir] = r.last_read;
        lane_lines[dir] += r.reads;
      end
      lane_writes += r.writes;
    end
    r.in_lane = 1'b0;
    lane_drop(r.id);
  endtask

  // The slot names its request to the data mover and back, so it is taken again only after the
  // holder's ddone_i.
  task automatic free_slot(input pi_req r);
    if (r.mark.valid && (slot_owner[r.mark.slot] == r.id)) begin
      slot_owner[r.mark.slot] = -1;
      slots_busy--;
    end
  endtask

  task automatic retire(input pi_req r);
    free_slot(r);
    if (r.pass && !r.x.to_host && r.on_xfer_o) writes_open--;
    for (int l = 0; l < r.lines; l++) line_owner[r.base_line+l] = -1;
    by_key.delete(key_of(r.x.req.tag, r.x.req.reqid));
    tag_live[int'(r.x.req.tag)]--;
    lane_drop(r.id);
    for (int i = 0; i < dma_q.size(); i++) begin
      if (dma_q[i] == r.id) begin
        dma_q.delete(i);
        break;
      end
    end
    reqs.delete(r.id);
    n_out++;
  endtask

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  task automatic tb_grant();
    string who;
    int l;
    int id;
    int a;
    int blocks_hit;
    int first_owner_block;
    pi_req r;
    rsp_t rsp;
    l = int'(tb_buf.line);
    id = line_owner[l];
    last_event = cyc;
    if (tb_buf.we) begin
      n_tb_writes++;
      blocks_hit = 0;
      first_owner_block = -1;
      for (int w = 0; w < LineDws; w++) begin
        if (!tb_buf.den[w]) continue;
        a = l * LineDws + w;
        if (id < 0) begin
          fail($sformatf("PI write to line %0d, which no request holds", l));
        end else begin
          r = reqs[id];
          if (!r.insert || !r.in_lane || r.resolved) begin
            fail($sformatf("PI write to line %0d of %s, which is not inserting now", l, tell(r)));
          end else if (!r.pi_dw.exists(a)) begin
            fail($sformatf("PI write to dword %0h outside the PI of %s", 4 * a, tell(r)));
          end else begin
            if (tb_buf.wdata[32*w+:32] != r.pi_dw[a]) begin
              who = tell(r);
              fail($sformatf(
                   "PI write of %h to %0h, model %h, %s",
                   tb_buf.wdata[32*w+:32],
                   4 * a,
                   r.pi_dw[a],
                   who
                   ));
            end
            r.pi_dw_writes[a]++;
            trace(r.id, $sformatf("PI write of %h to %0h", tb_buf.wdata[32*w+:32], 4 * a));
            if (blocks_hit == 0) r.writes++;
            if (r.pi_block[a] != first_owner_block) begin
              first_owner_block = r.pi_block[a];
              blocks_hit++;
            end
          end
        end
        mem[l][32*w+:32] = tb_buf.wdata[32*w+:32];
      end
      if (blocks_hit > 1) n_merged_writes++;
      if ($countones(tb_buf.den) == 1) n_one_dword_writes++;
    end else begin
      n_tb_reads++;
      rsp.due  = cyc + RspLatency;
      rsp.data = mem[l];
      rsp.id   = id;
      tb_rsp_q.push_back(rsp);
      if (id < 0) begin
        fail($sformatf("to-buffer lane read of line %0d, which no request holds", l));
      end else begin
        r = reqs[id];
        if (r.x.to_host || !r.pass || !r.in_lane || r.resolved) begin
          fail($sformatf(
               "to-buffer lane read of line %0d of %s, which is not in that lane", l, tell(r)));
        end else begin
          r.read_count[l-r.base_line]++;
          trace(r.id, $sformatf("to-buffer read of line %0d", l));
          if (r.read_count[l-r.base_line] > 1)
            fail($sformatf("line %0d of %s read twice", l, tell(r)));
          if (r.reads == 0) r.first_read = cyc;
          r.last_read = cyc;
          r.reads++;
          r.reads_out++;
        end
      end
    end
  endtask

  task automatic fb_grant();
    int l;
    int id;
    pi_req r;
    rsp_t rsp;
    l = int'(fb_buf.line);
    id = line_owner[l];
    last_event = cyc;
    n_fb_reads++;
    if (fb_buf.we) begin
      fail($sformatf("write on the from-buffer lane to line %0d", l));
      return;
    end
    rsp.due  = cyc + RspLatency;
    rsp.data = mem[l];
    rsp.id   = id;
    fb_rsp_q.push_back(rsp);
    if (id < 0) begin
      fail($sformatf("from-buffer lane read of line %0d, which no request holds", l));
      return;
    end
    r = reqs[id];
    if (!r.x.to_host || !r.pass || !r.in_lane || r.resolved) begin
      fail($sformatf(
           "from-buffer lane read of line %0d of %s, which is not in that lane", l, tell(r)));
      return;
    end
    r.read_count[l-r.base_line]++;
    trace(r.id, $sformatf("from-buffer read of line %0d", l));
    if (r.read_count[l-r.base_line] > 1) fail($sformatf("line %0d of %s read twice", l, tell(r)));
    if (r.reads == 0) r.first_read = cyc;
    r.last_read = cyc;
    r.reads++;
    r.reads_out++;
  endtask

  task automatic xfer_in();
    pi_req r;
    last_event = cyc;
    xfer_taken = 1'b1;
    if (!reqs.exists(offer_id)) begin
      fail("xfer_i taken with no request on offer");
      return;
    end
    r = reqs[offer_id];
    trace(r.id, "taken on xfer_i");
    r.accepted  = 1'b1;
    r.acc_cyc   = cyc;
    r.acc_abort = ctrl.data_abort && (abort_age >= 2);
    if (ctrl.data_abort) r.abort_any = 1'b1;
    if (r.acc_abort && r.pass) n_arrive_abort[r.x.to_host]++;
    if (r.pass && r.x.to_host) begin
      r.in_lane = 1'b1;
      if (ctrl.data_abort) r.lane_abort = 1'b1;
      lane_fb.push_back(r.id);
    end
    n_in++;
  endtask

  task automatic ddone_in();
    pi_req r;
    last_event = cyc;
    ddi_taken  = 1'b1;
    if (!reqs.exists(ddi_id)) begin
      fail("ddone_i taken for a request that has already ended");
      return;
    end
    r = reqs[ddi_id];
    trace(r.id, $sformatf("ddone_i taken, %s", tell_done(ddone_i)));
    r.ddi_acc = 1'b1;
    r.ddi = ddone_i;
    free_slot(r);
    if (r.pass && !r.x.to_host && (ddone_i.done == DoneOk)) begin
      r.in_lane   = 1'b1;
      r.ddi_abort = ctrl.data_abort && (abort_age >= 2);
      if (ctrl.data_abort) r.lane_abort = 1'b1;
      lane_tb.push_back(r.id);
    end
  endtask

  task automatic xfer_out();
    pi_req holder;
    string who;
    pi_req r;
    hn_xfer_t seen;
    int k;
    last_event = cyc;
    n_xfer_o++;
    k = key_of(xfer_o.req.tag, xfer_o.req.reqid);
    if (!by_key.exists(k)) begin
      fail($sformatf(
           "xfer_o of tag %0d reqid %0d, which is not in the unit", xfer_o.req.tag, xfer_o.req.reqid
           ));
      return;
    end
    r   = reqs[by_key[k]];
    who = tell(r);
    trace(r.id, $sformatf("on xfer_o, mark %0d slot %0d", xfer_o.mark.valid, xfer_o.mark.slot));
    if (!r.accepted) fail($sformatf("xfer_o of %s before xfer_i took it", who));
    if (r.on_xfer_o) fail($sformatf("xfer_o of %s twice", who));
    seen = xfer_o;
    seen.mark = '0;
    if (seen != r.x) fail($sformatf("xfer_o of %s changed the request: %p", who, xfer_o));
    if (!r.pass) begin
      if (xfer_o.mark != '0) fail($sformatf("xfer_o of %s, which needs no pass, is marked", who));
    end else if (!r.x.to_host) begin
      if (!xfer_o.mark.valid) begin
        fail($sformatf("xfer_o of %s without a PI slot", who));
      end else if (slot_owner[xfer_o.mark.slot] >= 0) begin
        holder = reqs[slot_owner[xfer_o.mark.slot]];
        fail($sformatf(
             "xfer_o of %s in slot %0d, which %s holds", who, xfer_o.mark.slot, tell(holder)));
        fail($sformatf("holder of slot %0d: %s", xfer_o.mark.slot, progress(holder)));
      end else begin
        if (reqs.exists(slot_last[xfer_o.mark.slot])) n_slot_early++;
        writes_open++;
        if (writes_open > n_writes_open_max) n_writes_open_max = writes_open;
        slot_owner[xfer_o.mark.slot] = r.id;
        slot_last[xfer_o.mark.slot]  = r.id;
        slots_busy++;
        if (slots_busy > n_slots_max) n_slots_max = slots_busy;
      end
    end else begin
      if (xfer_o.mark != '0) fail($sformatf("xfer_o of read %s is marked", who));
      if (r.fail) fail($sformatf("%s failed its check but reached xfer_o", who));
      if (r.acc_abort)
        fail($sformatf("%s arrived during the controller reset but reached xfer_o", who));
      resolve(r, 1'b0, 1'b0, 1'b0);
    end
    r.on_xfer_o = 1'b1;
    r.xfer_o_cyc = cyc;
    r.xfer_o_abort = ctrl.data_abort;
    r.mark = xfer_o.mark;
    if (r.dma_delay < 0) r.dma_delay = $urandom_range(dma_lat_min, dma_lat_max);
    dma_q.push_back(r.id);
  endtask

  task automatic ddone_out();
    string who;
    string got;
    pi_req r;
    hn_data_done_t want;
    hn_data_done_t aborted;
    hn_data_done_t o;
    int k;
    int addr;
    bit got_abort;
    last_event = cyc;
    o = ddone_o;
    k = key_of(o.tag, o.reqid);
    if (!by_key.exists(k)) begin
      fail($sformatf("ddone_o of tag %0d reqid %0d, which is not in the unit", o.tag, o.reqid));
      return;
    end
    r   = reqs[by_key[k]];
    who = tell(r);
    got = tell_done(o);
    trace(r.id, $sformatf("on ddone_o, %s", got));
    if (!r.accepted) fail($sformatf("ddone_o of %s before xfer_i took it", who));
    aborted = '0;
    aborted.tag = r.x.req.tag;
    aborted.gen = r.x.req.gen;
    aborted.reqid = r.x.req.reqid;
    aborted.fw = r.x.req.fw;
    aborted.done = DoneAborted;
    want = aborted;
    got_abort = (o == aborted);

    if (!r.pass) begin
      // no pass: the data mover's outcome as it came
      if (r.ddi_acc) begin
        want.done   = r.ddi.done;
        want.status = r.ddi.status;
        if (o != want)
          fail($sformatf("ddone_o of %s: %s, data mover said %s", who, got, tell_done(want)));
      end else if (!r.on_xfer_o && r.abort_any) begin
        if (!got_abort) fail($sformatf("ddone_o of %s: %s during the controller reset", who, got));
        n_abort_direct++;
      end else begin
        fail($sformatf("ddone_o of %s before its ddone_i", who));
      end
    end else if (!r.x.to_host) begin
      if (r.ddi_acc && (r.ddi.done != DoneOk)) begin
        want.done   = r.ddi.done;
        want.status = r.ddi.status;
        if ((o != want) && !(r.abort_any && got_abort))
          fail($sformatf("ddone_o of %s: %s, data mover said %s", who, got, tell_done(want)));
        n_passthrough_err++;
        if (!got_abort && !region_is(r, 0, addr))
          fail($sformatf("buffer byte %0h of %s changed without a pass", addr, who));
      end else if (r.ddi_acc) begin
        if (r.fail) begin
          want.done   = DoneXferErr;
          want.status = r.status;
        end else begin
          want.done = DoneOk;
        end
        if (r.ddi_abort) begin
          if (!got_abort)
            fail($sformatf("ddone_o of %s: %s, its data landed during the reset", who, got));
        end else if ((o != want) && !(r.lane_abort && got_abort)) begin
          fail($sformatf(
               "ddone_o of %s: %s, model %s (block %0d)", who, got, tell_done(want), r.fail_block));
        end
        resolve(r, got_abort, r.fail, 1'b1);
        if (!got_abort) begin
          if (r.insert && !region_is(r, 2, addr))
            fail($sformatf(
                 "buffer byte %0h of %s is %h after the insert, model %h",
                 addr,
                 who,
                 mem[addr/LineBytes][8*(addr%LineBytes)+:8],
                 r.expv[addr-r.region_base()]
                 ));
          if (!r.insert && !region_is(r, 1, addr))
            fail($sformatf("buffer byte %0h of %s changed by its check", addr, who));
        end
      end else if (!r.on_xfer_o && r.abort_any) begin
        if (!got_abort) fail($sformatf("ddone_o of %s: %s during the controller reset", who, got));
        n_abort_direct++;
      end else begin
        fail($sformatf("ddone_o of %s before its data landed", who));
      end
    end else begin
      if (r.on_xfer_o) begin
        if (r.ddi_acc) begin
          want.done   = r.ddi.done;
          want.status = r.ddi.status;
          if (o != want)
            fail($sformatf("ddone_o of %s: %s, data mover said %s", who, got, tell_done(want)));
        end else begin
          fail($sformatf("ddone_o of %s before its ddone_i", who));
        end
      end else begin
        if (r.fail) begin
          want.done   = DoneXferErr;
          want.status = r.status;
        end
        if (r.acc_abort) begin
          if (!got_abort)
            fail($sformatf("ddone_o of %s: %s, it arrived during the reset", who, got));
        end else if (r.fail) begin
          if ((o != want) && !(r.abort_any && got_abort))
            fail($sformatf(
                 "ddone_o of %s: %s, model %s (block %0d)", who, got, tell_done(want), r.fail_block
                 ));
        end else if (!(r.abort_any && got_abort)) begin
          fail($sformatf("ddone_o of %s: %s, model passes it to xfer_o", who, got));
        end
        resolve(r, got_abort, !got_abort, 1'b1);
      end
      if (!region_is(r, 1, addr)) fail($sformatf("buffer byte %0h of read %s changed", addr, who));
    end
    retire(r);
  endtask

  task automatic rsp_pop(ref rsp_t q[$]);
    if (q.size() == 0) begin
      fail("buffer response with none due");
      return;
    end
    if (reqs.exists(q[0].id)) reqs[q[0].id].reads_out--;
    void'(q.pop_front());
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      abort_age = ctrl.data_abort ? abort_age + 1 : 0;
      if (tb_buf_valid && tb_buf_ready) tb_grant();
      if (fb_buf_valid && fb_buf_ready) fb_grant();
      lanes_met = lanes_meet && tb_take && fb_take && !bank_busy[tb_bank];
      if (xfer_valid_i && xfer_ready_o) xfer_in();
      if (ddone_valid_i && ddone_ready_o) ddone_in();
      // A slot freed by a ddone_o may go out again on xfer_o at the same edge
      if (ddone_valid_o && ddone_ready_i) ddone_out();
      if (xfer_valid_o && xfer_ready_i) xfer_out();
      if (tb_buf_rsp_valid) rsp_pop(tb_rsp_q);
      if (fb_buf_rsp_valid) rsp_pop(fb_rsp_q);
      if (ctrl.data_abort) begin
        foreach (reqs[id]) begin
          if (reqs[id].accepted) reqs[id].abort_any = 1'b1;
          if (reqs[id].in_lane) reqs[id].lane_abort = 1'b1;
          // A pass that still had a line to read on the second edge of the reset cannot have
          // finished, so it must end aborted. One edge is left for data_abort to arrive.
          if ((abort_age == 2) && reqs[id].in_lane && !reqs[id].resolved && !reqs[id].fail &&
              reqs[id].lines_left()) begin
            reqs[id].must_abort = 1'b1;
            n_must_abort[reqs[id].x.to_host]++;
          end
        end
      end
      if ((reqs.size() != 0) && (cyc - last_event > StallCycles))
        $fatal(
            1,
            "tb_hn_pi: no transfer for %0d cycles with %0d requests open",
            StallCycles,
            reqs.size()
        );
    end
    if (cyc > max_cycles) $fatal(1, "tb_hn_pi: cycle limit %0d reached", max_cycles);
    cyc++;
  end

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  // Every input of the unit and every step of both resets changes here, at the falling edge.
  task automatic wipe();
    reqs.delete();
    by_key.delete();
    tag_live.delete();
    offer_q.delete();
    dma_q.delete();
    lane_tb.delete();
    lane_fb.delete();
    tb_rsp_q.delete();
    fb_rsp_q.delete();
    foreach (line_owner[l]) line_owner[l] = -1;
    foreach (slot_owner[s]) slot_owner[s] = -1;
    foreach (slot_last[s]) slot_last[s] = -1;
    slots_busy = 0;
    writes_open = 0;
    offer_id = -1;
    ddi_id = -1;
    xfer_taken = 1'b0;
    ddi_taken = 1'b0;
  endtask

  function automatic hn_done_e dma_outcome(input pi_req r, output hn_status_t status);
    int roll;
    status = '0;
    if (r.xfer_o_abort) return DoneAborted;
    if (ctrl.data_abort && ($urandom_range(0, 1) == 0)) return DoneAborted;
    roll = $urandom_range(0, 99);
    if (roll < p_dma_err) begin
      status = ($urandom_range(0, 1) == 0) ? hn_status(SctGeneric, ScDataXferError) :
          hn_status(SctGeneric, ScInvalidSglSegDesc);
      return DoneXferErr;
    end
    if (roll < p_dma_err + p_dma_abort) return DoneAborted;
    return DoneOk;
  endfunction

  always @(negedge clk_i) begin
    bit offer_now;
    bit dma_now;
    int idx;
    pi_req r;
    hn_status_t status;
    hn_done_e done;

    // resets
    if (rst_assert) begin
      rst_assert = 1'b0;
      rst_ni = 1'b0;
      wipe();
    end else if (rst_release) begin
      rst_release = 1'b0;
      rst_ni = 1'b1;
      offer_en = 1'b1;
      force_offer = 1'b1;
    end
    ctrl.clear = 1'b0;
    if (abort_end == 1) begin
      ctrl.clear = 1'b1;
      abort_end  = 2;
    end else if (abort_end == 2) begin
      abort_on = 1'b0;
      abort_end = 0;
      offer_en = 1'b1;
      force_offer = 1'b1;
    end
    ctrl.data_abort = abort_on;

    // buffer grants and responses. The turn changes here, because a change at the rising edge
    // would reach the unit's ready inputs before the unit samples them.
    if (lanes_met) fb_first = !fb_first;
    lanes_met = 1'b0;
    tb_take   = chance(p_tb_take);
    fb_take   = chance(p_fb_take);
    for (int b = 0; b < BufBanks; b++) bank_busy[b] = chance(p_bank);
    tb_buf_rsp_valid = 1'b0;
    tb_buf_rsp.rdata = {8{$urandom()}};
    if (tb_rsp_q.size() != 0) begin
      if (tb_rsp_q[0].due < cyc) $fatal(1, "tb_hn_pi: buffer response missed");
      if (tb_rsp_q[0].due == cyc) begin
        tb_buf_rsp_valid = 1'b1;
        tb_buf_rsp.rdata = tb_rsp_q[0].data;
      end
    end
    fb_buf_rsp_valid = 1'b0;
    fb_buf_rsp.rdata = {8{$urandom()}};
    if (fb_rsp_q.size() != 0) begin
      if (fb_rsp_q[0].due < cyc) $fatal(1, "tb_hn_pi: buffer response missed");
      if (fb_rsp_q[0].due == cyc) begin
        fb_buf_rsp_valid = 1'b1;
        fb_buf_rsp.rdata = fb_rsp_q[0].data;
      end
    end

    // outputs of the unit
    xfer_ready_i  = chance(p_xfer_rdy);
    ddone_ready_i = chance(p_ddone_rdy);

    // tracker side
    if (xfer_taken || !rst_ni) begin
      xfer_valid_i = 1'b0;
      offer_id = -1;
      xfer_taken = 1'b0;
    end
    offer_now = rst_ni && !xfer_valid_i && offer_en && (offer_q.size() != 0);
    if (offer_now && (force_offer || chance(p_offer))) begin
      offer_id = offer_q.pop_front();
      xfer_i = reqs[offer_id].x;
      xfer_valid_i = 1'b1;
      if (force_offer) n_first_cycle++;
    end else if (!xfer_valid_i) begin
      noise  = {16{$urandom()}};
      xfer_i = noise[$bits(hn_xfer_t)-1:0];
    end
    force_offer = 1'b0;

    // data mover
    if (ddi_taken || !rst_ni) begin
      ddone_valid_i = 1'b0;
      ddi_id = -1;
      ddi_taken = 1'b0;
    end
    dma_now = rst_ni && !ddone_valid_i && (!dma_hold || (dma_budget != 0)) && (dma_q.size() != 0);
    if (dma_now && chance(p_dma)) begin
      idx = chance(p_inorder) ? 0 : $urandom_range(0, dma_q.size() - 1);
      r   = reqs[dma_q[idx]];
      if ((cyc >= r.xfer_o_cyc + r.dma_delay) || ctrl.data_abort) begin
        done = dma_outcome(r, status);
        if (!r.x.to_host && (done == DoneOk)) land(r);
        ddone_i = '0;
        ddone_i.tag = r.x.req.tag;
        ddone_i.gen = r.x.req.gen;
        ddone_i.reqid = r.x.req.reqid;
        ddone_i.fw = r.x.req.fw;
        ddone_i.done = done;
        ddone_i.status = status;
        ddone_i.mark = r.mark;
        ddone_valid_i = 1'b1;
        ddi_id = r.id;
        r.ddi_sent = 1'b1;
        if (dma_hold) dma_budget--;
        if (idx != 0) n_out_of_order_dma++;
        dma_q.delete(idx);
      end
    end
    if (!ddone_valid_i) begin
      noise   = {16{$urandom()}};
      ddone_i = noise[$bits(hn_data_done_t)-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // TEST STEPS
  // ---------------------------------------------------------------------------
  task automatic knobs(input int offer, input int out_rdy, input int take, input int bank,
                       input int inorder, input int lat_max);
    p_offer = offer;
    p_xfer_rdy = out_rdy;
    p_ddone_rdy = out_rdy;
    p_tb_take = take;
    p_fb_take = take;
    p_bank = bank;
    p_dma = 100;
    p_inorder = inorder;
    dma_lat_min = 0;
    dma_lat_max = lat_max;
  endtask

  task automatic wait_drain(input string where);
    int n;
    n = 0;
    while ((reqs.size() != 0) || (offer_q.size() != 0) || xfer_valid_i || ddone_valid_i) begin
      @(negedge clk_i);
      n++;
      if (n > DrainCycles)
        $fatal(
            1,
            "tb_hn_pi: %s did not drain, %0d requests open, %0d to offer",
            where,
            reqs.size(),
            offer_q.size()
        );
    end
    n = 0;
    while (!idle || (tb_rsp_q.size() != 0) || (fb_rsp_q.size() != 0)) begin
      @(negedge clk_i);
      n++;
      if (n > 50) begin
        fail($sformatf("%s: idle_o still low 50 cycles after the last request ended", where));
        break;
      end
    end
    if (slots_busy != 0) fail($sformatf("%s: %0d PI slots still held", where, slots_busy));
    if (n_in != n_out) fail($sformatf("%s: %0d requests taken, %0d ended", where, n_in, n_out));
  endtask

  // Several requests of one command in rising offset order
  task automatic send_command(input req_cfg c, input int parts);
    int id;
    int first;
    first = c.first_block;
    c.extra_blocks = 0;
    for (int p = 0; p < parts; p++) begin
      c.first_block  = first + p * c.blocks;
      c.extra_blocks = (parts - 1 - p) * c.blocks;
      c.faults.delete();
      send(c, id);
    end
  endtask

  function automatic req_cfg pass_cfg(input bit to_host, input int lbads, input int md_units,
                                      input int pi_type, input bit pif, input bit ext,
                                      input int blocks);
    req_cfg c;
    c = new();
    c.to_host = to_host;
    c.set_fmt(lbads, md_units, pi_type, pif, ext);
    c.blocks = blocks;
    c.prchk  = 3'b111;
    c.pract  = 1'b0;
    fit(c);
    return c;
  endfunction

  // Keeps the command's host bytes within 256 KiB and its buffer bytes within the buffer
  function automatic void fit(input req_cfg c);
    int limit;
    while (buf_bytes(c.fmt, c.blocks) + 28 > BufBytes) c.blocks--;
    limit = HostMax / host_block(c);
    if (c.blocks > limit) c.blocks = limit;
    if (c.first_block + c.blocks + c.extra_blocks > limit) begin
      c.extra_blocks = 0;
      if (c.first_block + c.blocks > limit) c.first_block = limit - c.blocks;
    end
  endfunction

  function automatic req_cfg rand_cfg(input int max_bytes);
    req_cfg c;
    int roll;
    int lbads;
    int d;
    int m;
    int most;
    c = new();
    c.to_host = 1'($urandom());
    roll = $urandom_range(0, 99);
    if (roll < 70) begin
      roll  = $urandom_range(0, 99);
      lbads = (roll < 50) ? 0 : ((roll < 70) ? 1 : ((roll < 85) ? 2 : 3));
      c.set_fmt(lbads, $urandom_range(1, 16), $urandom_range(1, 3), 1'($urandom()), 1'($urandom()));
      if (c.to_host) begin
        c.pract = 1'($urandom());
        c.prchk = 3'($urandom_range(1, 7));
      end else begin
        c.pract = 1'($urandom());
        c.prchk = c.pract ? 3'($urandom()) : 3'($urandom_range(1, 7));
      end
      roll = $urandom_range(0, 9);
      if (roll < 2) c.lbatm = 16'h0;
      else if (roll < 4) c.lbatm = 16'hFFFF;
      if ($urandom_range(0, 9) == 0) c.ilbrt = 32'hFFFF_FFFF - $urandom_range(0, 6);
      d = 512 << lbads;
      m = 8 * int'(c.fmt.md_units);
      most = max_bytes / (d + m);
      if (most < 1) most = 1;
      if (most > 8) most = 8;
      c.blocks = $urandom_range(1, most);
      c.first_block = $urandom_range(0, 20);
      c.extra_blocks = $urandom_range(0, 3);
      fit(c);
      if (chance(40)) begin
        repeat ($urandom_range(1, 3))
            c.fault($urandom_range(0, c.blocks - 1), fault_e'($urandom_range(0, int'(FaultMeta))));
      end
    end else begin
      roll = $urandom_range(0, 4);
      case (roll)
        0: c.fmt = '0;
        1:
        c.set_fmt($urandom_range(0, 3), $urandom_range(1, 16), 0, 1'($urandom()), 1'($urandom()));
        2: begin
          c.set_fmt($urandom_range(0, 3), $urandom_range(1, 16), $urandom_range(1, 3),
                    1'($urandom()), 1'($urandom()));
          c.prchk = 3'b000;
          c.pract = 1'b0;
        end
        3: begin
          c.to_host = 1'b1;
          c.set_fmt($urandom_range(0, 3), $urandom_range(1, 16), $urandom_range(1, 3),
                    1'($urandom()), 1'($urandom()));
          c.prchk = 3'b000;
          c.pract = 1'b1;
        end
        default: c.set_fmt($urandom_range(0, 3), 0, 0, 1'($urandom()), 1'($urandom()));
      endcase
      if (c.fmt.valid && c.fmt.md_units != 0) begin
        c.blocks = $urandom_range(1, 4);
        c.first_block = $urandom_range(0, 8);
        fit(c);
      end else begin
        c.blocks = $urandom_range(1, 1024);
        c.first_block = $urandom_range(0, 1024);
      end
    end
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // Every size, type, location and layout, both directions, PRACT both ways
  task automatic test_formats();
    req_cfg c;
    int id;
    int md_list[8] = '{1, 2, 3, 5, 8, 11, 15, 16};
    int blocks;
    $display("tb_hn_pi: formats");
    knobs(90, 80, 80, 10, 70, 20);
    for (int lbads = 0; lbads < 4; lbads++) begin
      for (int mi = 0; mi < 8; mi++) begin
        for (int t = 1; t <= 3; t++) begin
          for (int lay = 0; lay < 4; lay++) begin
            blocks = (lbads == 0) ? 3 : ((lbads == 3) ? 1 : 2);
            c = pass_cfg(1'b1, lbads, md_list[mi], t, lay[0], lay[1], blocks);
            c.prchk = 3'($urandom_range(1, 7));
            c.pract = 1'($urandom());
            send(c, id);
            c = pass_cfg(1'b0, lbads, md_list[mi], t, lay[0], lay[1], blocks);
            c.pract = ((lay + t + mi) % 2) == 0;
            c.prchk = c.pract ? 3'($urandom()) : 3'($urandom_range(1, 7));
            if ($urandom_range(0, 1) == 0) c.host_pi_valid = 1'b1;
            send(c, id);
          end
        end
      end
    end
    // every metadata size on 512-byte blocks
    for (int md = 1; md <= 16; md++) begin
      for (int dir = 0; dir < 2; dir++) begin
        c = pass_cfg(1'(dir), 0, md, $urandom_range(1, 3), 1'($urandom()), 1'($urandom()), 4);
        c.pract = (dir == 0) && (md % 2 == 0);
        send(c, id);
      end
    end
    wait_drain("formats");
  endtask

  // Every PRCHK value against a clean block and each single fault
  task automatic test_prchk();
    req_cfg c;
    int id;
    $display("tb_hn_pi: prchk");
    knobs(90, 80, 80, 10, 70, 20);
    for (int prchk = 0; prchk < 8; prchk++) begin
      for (int dir = 0; dir < 2; dir++) begin
        for (int pract = 0; pract < 2; pract++) begin
          for (int t = 1; t <= 3; t++) begin
            for (int f = 0; f < 5; f++) begin
              c = pass_cfg(1'(dir), $urandom_range(0, 1), 2, t, 1'($urandom()), 1'($urandom()), 2);
              c.prchk = 3'(prchk);
              c.pract = 1'(pract);
              c.lbatm = 16'hF0F0;
              case (f)
                1: c.fault(1, FaultData);
                2: c.fault(1, FaultApp);
                3: c.fault(1, FaultRef);
                4: c.fault(0, FaultAppFree);
                default: ;
              endcase
              send(c, id);
            end
          end
        end
      end
    end
    wait_drain("prchk");
  endtask

  // buf_addr at every dword of a line, so block starts and PI tuples fall at every dword
  task automatic test_align();
    req_cfg c;
    int id;
    int md_list[3] = '{1, 3, 5};
    $display("tb_hn_pi: alignment");
    knobs(90, 80, 80, 10, 70, 20);
    for (int align = 0; align < 8; align++) begin
      for (int lay = 0; lay < 4; lay++) begin
        for (int mi = 0; mi < 3; mi++) begin
          for (int kind = 0; kind < 3; kind++) begin
            c = pass_cfg(kind == 0, 0, md_list[mi], $urandom_range(1, 3), lay[0], lay[1], 4);
            c.align = align;
            c.pract = (kind == 2);
            c.prchk = (kind == 2) ? 3'($urandom()) : 3'b111;
            send(c, id);
          end
        end
      end
    end
    wait_drain("alignment");
  endtask

  // Each check failing at the first, a middle and the last block, and the order inside a block
  task automatic test_faults();
    int lbads;
    req_cfg c;
    int id;
    int blk;
    fault_e kinds[4] = '{FaultData, FaultGuard, FaultApp, FaultRef};
    $display("tb_hn_pi: faults");
    knobs(90, 80, 80, 10, 70, 20);
    for (int dir = 0; dir < 2; dir++) begin
      for (int ki = 0; ki < 4; ki++) begin
        for (int pos = 0; pos < 3; pos++) begin
          for (int t = 1; t <= 3; t++) begin
            lbads = $urandom_range(0, 3);
            c = pass_cfg(1'(dir), lbads, $urandom_range(1, 16), t, 1'($urandom()), 1'($urandom()),
                         5);
            c.lbatm = 16'hFF0F;
            if (c.blocks < 3) c.blocks = 3;
            fit(c);
            blk = (pos == 0) ? 0 : ((pos == 1) ? c.blocks / 2 : c.blocks - 1);
            c.fault(blk, kinds[ki]);
            send(c, id);
          end
        end
      end
      // guard before application tag before reference tag, and the first failing block decides
      for (int t = 1; t <= 2; t++) begin
        c = pass_cfg(1'(dir), 0, 1, t, 1'($urandom()), 1'($urandom()), 4);
        c.lbatm = 16'hFFFF;
        c.fault(1, FaultData);
        c.fault(1, FaultApp);
        c.fault(1, FaultRef);
        send(c, id);
        c = pass_cfg(1'(dir), 0, 1, t, 1'($urandom()), 1'($urandom()), 4);
        c.lbatm = 16'hFFFF;
        c.fault(2, FaultApp);
        c.fault(2, FaultRef);
        send(c, id);
        c = pass_cfg(1'(dir), 0, 1, t, 1'($urandom()), 1'($urandom()), 4);
        c.lbatm = 16'hFFFF;
        c.fault(1, FaultRef);
        c.fault(2, FaultGuard);
        c.fault(3, FaultApp);
        send(c, id);
        c = pass_cfg(1'(dir), 0, 3, t, 1'b0, 1'($urandom()), 4);
        c.fault(2, FaultMeta);
        send(c, id);
        c = pass_cfg(1'(dir), 0, 3, t, 1'b1, 1'($urandom()), 4);
        c.fault(2, FaultMeta);
        send(c, id);
      end
    end
    wait_drain("faults");
  endtask

  // Escape values, near misses, the unchecked type 3 reference tag and the 2^32 wrap
  task automatic test_escapes();
    req_cfg c;
    int id;
    $display("tb_hn_pi: escapes");
    knobs(90, 80, 80, 10, 70, 20);
    for (int dir = 0; dir < 2; dir++) begin
      for (int t = 1; t <= 2; t++) begin
        c = pass_cfg(1'(dir), 0, 1, t, 1'($urandom()), 1'($urandom()), 3);
        c.fault(1, FaultAppEscape);
        c.fault(1, FaultGuard);
        c.fault(1, FaultRef);
        send(c, id);
        c = pass_cfg(1'(dir), 0, 1, t, 1'($urandom()), 1'($urandom()), 3);
        c.fault(1, FaultAppNear);
        c.fault(1, FaultGuard);
        send(c, id);
        c = pass_cfg(1'(dir), 0, 1, t, 1'($urandom()), 1'($urandom()), 3);
        c.fault(0, FaultAppEscape);
        c.fault(0, FaultRef);
        c.fault(2, FaultRefEscape);
        c.fault(2, FaultData);
        send(c, id);
        c = pass_cfg(1'(dir), 0, 1, t, 1'($urandom()), 1'($urandom()), 3);
        c.fault(0, FaultRefEscape);
        c.fault(0, FaultRef);
        send(c, id);
      end
      c = pass_cfg(1'(dir), 0, 1, 3, 1'($urandom()), 1'($urandom()), 3);
      c.fault(1, FaultAppEscape);
      c.fault(1, FaultRefEscape);
      c.fault(1, FaultData);
      send(c, id);
      c = pass_cfg(1'(dir), 0, 1, 3, 1'($urandom()), 1'($urandom()), 3);
      c.fault(1, FaultAppEscape);
      c.fault(1, FaultRefNear);
      c.fault(1, FaultData);
      send(c, id);
      c = pass_cfg(1'(dir), 0, 1, 3, 1'($urandom()), 1'($urandom()), 3);
      c.fault(1, FaultAppNear);
      c.fault(1, FaultRefEscape);
      c.fault(1, FaultGuard);
      send(c, id);
      c = pass_cfg(1'(dir), 0, 1, 3, 1'($urandom()), 1'($urandom()), 3);
      c.prchk = 3'b010;
      c.lbat = 16'h1234;
      c.lbatm = 16'h00FF;
      c.fault(1, FaultAppEscape);
      c.fault(1, FaultRefNear);
      send(c, id);
      // type 3 never compares the reference tag
      for (int prchk = 1; prchk < 8; prchk += 6) begin
        c = pass_cfg(1'(dir), 0, 1, 3, 1'($urandom()), 1'($urandom()), 3);
        c.prchk = 3'(prchk);
        c.fault(0, FaultRef);
        c.fault(2, FaultRef);
        send(c, id);
      end
      // reference tags across 2^32
      for (int t = 1; t <= 3; t++) begin
        for (int pract = 0; pract < 2; pract++) begin
          c = pass_cfg(1'(dir), 0, 1, t, 1'($urandom()), 1'($urandom()), 6);
          c.ilbrt = 32'hFFFF_FFFD;
          c.pract = 1'(pract);
          send(c, id);
          c = pass_cfg(1'(dir), 0, 1, t, 1'($urandom()), 1'($urandom()), 4);
          c.ilbrt = 32'hFFFF_FFF0;
          c.first_block = 14;
          c.pract = 1'(pract);
          fit(c);
          send(c, id);
        end
      end
    end
    wait_drain("escapes");
  endtask

  // Block index from the offset, several requests of one command in one lane
  task automatic test_commands();
    int lbads;
    int md;
    req_cfg c;
    int id;
    $display("tb_hn_pi: commands");
    knobs(90, 80, 80, 10, 40, 60);
    for (int dir = 0; dir < 2; dir++) begin
      for (int kind = 0; kind < 3; kind++) begin
        lbads = $urandom_range(0, 1);
        md = $urandom_range(1, 16);
        c = pass_cfg(1'(dir), lbads, md, $urandom_range(1, 2), 1'($urandom()), 1'($urandom()), 2);
        c.first_block = 3;
        c.pract = (dir == 0) && (kind == 2);
        c.tag = -1;
        send_command(c, 5);
        // a reference tag off by one where the offset moves the index
        c = pass_cfg(1'(dir), 0, 1, $urandom_range(1, 2), 1'($urandom()), 1'($urandom()), 2);
        c.first_block = 7;
        c.prchk = 3'b001;
        c.fault(1, FaultRef);
        send(c, id);
      end
    end
    wait_drain("commands");
  endtask

  // Requests that bypass the unit, and data mover errors on requests with a pass
  task automatic test_bypass();
    req_cfg c;
    int id;
    $display("tb_hn_pi: bypass");
    knobs(90, 80, 80, 10, 50, 20);
    p_dma_err   = 30;
    p_dma_abort = 15;
    for (int i = 0; i < 200; i++) begin
      c = rand_cfg(4096);
      send(c, id);
    end
    wait_drain("bypass");
    p_dma_err   = 0;
    p_dma_abort = 0;
  endtask

  // Requests at both ends of the buffer and one over nearly all of it
  task automatic test_edges();
    req_cfg c;
    int id;
    int nlines;
    $display("tb_hn_pi: buffer edges");
    knobs(90, 80, 80, 10, 70, 20);
    for (int dir = 0; dir < 2; dir++) begin
      for (int pract = 0; pract < 2; pract++) begin
        c = pass_cfg(1'(dir), 0, 1, 1, 1'b0, 1'b1, 3);
        c.base = 0;
        c.align = 0;
        c.pract = 1'(pract);
        send(c, id);
        // the last block's PI ends at byte 65535
        c = pass_cfg(1'(dir), 0, 1, 1, 1'b0, 1'b1, 3);
        c.align = 7;
        nlines = (28 + buf_bytes(c.fmt, c.blocks) + LineBytes - 1) / LineBytes;
        c.base = Lines - nlines;
        c.pract = 1'(pract);
        send(c, id);
        wait_drain("buffer edges");
        c = pass_cfg(1'(dir), 3, 16, 1 + pract, 1'b0, 1'b1, 15);
        c.base = 0;
        c.pract = 1'(pract);
        c.fault(14, FaultData);
        send(c, id);
        wait_drain("buffer edges");
        c = pass_cfg(1'(dir), 0, 1, 2, 1'b1, 1'b0, 120);
        c.pract = 1'(pract);
        send(c, id);
        wait_drain("buffer edges");
      end
    end
  endtask

  // Every PI slot held by a write whose data has not landed
  task automatic test_slots();
    req_cfg c;
    int id;
    int n;
    int seen;
    bit used[PiSlots];
    $display("tb_hn_pi: slots");
    knobs(100, 100, 100, 0, 100, 0);
    dma_hold = 1'b1;
    for (int i = 0; i < PiSlots + 8; i++) begin
      c = pass_cfg(1'b0, 0, 1, 1, 1'b1, 1'b1, 1);
      c.pract = 1'(i % 2);
      send(c, id);
    end
    n = 0;
    while (n_slots_max < PiSlots) begin
      @(negedge clk_i);
      n++;
      if (n > 5000) begin
        fail($sformatf("only %0d PI slots taken with %0d writes waiting", n_slots_max, PiSlots + 8
             ));
        break;
      end
    end
    repeat (300) @(negedge clk_i);
    seen = 0;
    foreach (reqs[i]) if (reqs[i].on_xfer_o) seen++;
    if (seen != PiSlots) fail($sformatf("%0d writes on xfer_o with every slot held", seen));
    foreach (slot_owner[s]) used[s] = (slot_owner[s] >= 0);
    foreach (used[s]) if (!used[s]) fail($sformatf("slot %0d unused with every slot held", s));
    p_inorder = 0;
    dma_hold  = 1'b0;
    wait_drain("slots");
  endtask

  // A 33rd write waits while the 32 before it wait for their data or their pass, and goes once
  // one pass has ended, even while that request's ddone_o is held
  task automatic test_slot_limit();
    req_cfg c;
    int id;
    int last_id;
    int n;
    $display("tb_hn_pi: slot limit");
    knobs(100, 100, 100, 0, 100, 0);
    dma_hold = 1'b1;
    for (int i = 0; i <= PiSlots; i++) begin
      c = pass_cfg(1'b0, 0, 1, 1, 1'b1, 1'b1, 1);
      send(c, id);
    end
    last_id = id;
    n = 0;
    while (slots_busy < PiSlots) begin
      @(negedge clk_i);
      n++;
      if (n > 5000) $fatal(1, "tb_hn_pi: slots never all held");
    end
    repeat (100) @(negedge clk_i);
    if (reqs[last_id].on_xfer_o) fail("the 33rd write reached xfer_o with every slot waiting");
    p_ddone_rdy = 0;
    dma_budget = 1;
    n = 0;
    while (!ddone_valid_o) begin
      @(negedge clk_i);
      if (reqs[last_id].on_xfer_o) fail("the 33rd write reached xfer_o before any pass ended");
      n++;
      if (n > 5000) $fatal(1, "tb_hn_pi: the landed write never offered its ddone_o");
    end
    repeat (200) @(negedge clk_i);
    if (!reqs[last_id].on_xfer_o) fail("the 33rd write still waits after a pass ended");
    p_ddone_rdy = 100;
    dma_hold = 1'b0;
    wait_drain("slot limit");
  endtask

  task automatic test_random(input int count);
    req_cfg c;
    int id;
    $display("tb_hn_pi: random, %0d requests", count);
    for (int i = 0; i < count; i++) begin
      if (i % 200 == 0) begin
        case ((i / 200) % 6)
          0: knobs(100, 100, 100, 0, 100, 0);
          1: knobs(70, 60, 60, 25, 30, 80);
          2: knobs(90, 30, 90, 40, 60, 200);
          3: knobs(100, 5, 100, 0, 50, 10);
          4: knobs(100, 90, 25, 70, 80, 10);
          default: knobs(50, 90, 40, 10, 0, 40);
        endcase
        p_dma_err   = ((i / 200) % 3 == 1) ? 5 : 0;
        p_dma_abort = ((i / 200) % 3 == 2) ? 3 : 0;
      end
      c = rand_cfg(($urandom_range(0, 9) == 0) ? 20000 : 3000);
      send(c, id);
      while (offer_q.size() > 24) @(negedge clk_i);
    end
    wait_drain("random");
    p_dma_err   = 0;
    p_dma_abort = 0;
  endtask

  // A controller reset with requests queued in both lanes and a pass in progress in each
  task automatic test_ctrl_reset(input int round);
    req_cfg c;
    int id;
    int n;
    int busy_tb;
    int busy_fb;
    int in_before;
    int first[3];
    $display("tb_hn_pi: controller reset %0d", round);
    knobs(100, 90, 90, 10, 60, 30);
    for (int i = 0; i < 4; i++) begin
      c = pass_cfg(1'b1, 0, 8, 1, 1'b1, 1'b1, 8);
      send(c, id);
      c = pass_cfg(1'b0, 0, 8, 2, 1'b0, 1'b1, 8);
      c.pract = (i == 3);
      send(c, id);
      c = rand_cfg(2000);
      send(c, id);
    end
    for (int i = 0; i < 4; i++) begin
      c = pass_cfg(1'b0, 0, 1, 1, 1'b1, 1'b1, 2);
      send(c, id);
      reqs[id].dma_delay = 3000;
    end

    // both lanes inside a pass, with more queued behind
    n = 0;
    do begin
      @(negedge clk_i);
      n++;
      busy_tb = 0;
      busy_fb = 0;
      foreach (reqs[i]) begin
        if (reqs[i].in_lane && (reqs[i].reads > 0) && !reqs[i].resolved) begin
          if (reqs[i].x.to_host) busy_fb++;
          else busy_tb++;
        end
      end
      if (n > 20000) $fatal(1, "tb_hn_pi: both lanes never busy before the reset");
    end while (!((busy_tb != 0) && (busy_fb != 0) && (lane_tb.size() >= 2 || round >= 2) &&
                 (lane_fb.size() >= 2 || round >= 2)));
    repeat ((round < 3) ? round * 7 : $urandom_range(0, 300)) @(negedge clk_i);
    $display("tb_hn_pi: reset starts with %0d and %0d requests in the lanes, %0d slots held",
             lane_tb.size(), lane_fb.size(), slots_busy);
    abort_on = 1'b1;

    // requests that arrive during the reset
    repeat (20) @(negedge clk_i);
    for (int i = 0; i < 6; i++) begin
      c = (i < 2) ? pass_cfg(1'b1, 0, 1, 1, 1'b1, 1'b1, 2) :
          ((i < 4) ? pass_cfg(1'b0, 0, 1, 1, 1'b1, 1'b1, 2) : rand_cfg(1000));
      send(c, id);
    end
    n = 0;
    while ((reqs.size() != 0) || (offer_q.size() != 0) || xfer_valid_i || ddone_valid_i) begin
      @(negedge clk_i);
      n++;
      if (n > DrainCycles) $fatal(1, "tb_hn_pi: the controller reset never drained the unit");
    end
    if (n_in != n_out)
      fail($sformatf("controller reset: %0d requests taken, %0d ended", n_in, n_out));
    repeat (5) @(negedge clk_i);

    // the end of the reset, with requests in its first cycle
    offer_en = 1'b0;
    c = pass_cfg(1'b1, 0, 1, 1, 1'b1, 1'b1, 2);
    send(c, first[0]);
    c = pass_cfg(1'b0, 0, 1, 1, 1'b1, 1'b1, 2);
    c.pract = 1'b1;
    send(c, first[1]);
    c = rand_cfg(1000);
    send(c, first[2]);
    abort_end = 1;
    wait_drain("after the controller reset");
    offer_en = 1'b1;
  endtask

  // A controller reset with every slot held and more writes waiting for one
  task automatic test_reset_slots();
    req_cfg c;
    int id;
    int n;
    $display("tb_hn_pi: controller reset with every slot held");
    knobs(100, 100, 100, 0, 100, 0);
    dma_hold = 1'b1;
    for (int i = 0; i < PiSlots + 6; i++) begin
      c = pass_cfg(1'b0, 0, 1, 1, 1'b1, 1'b1, 1);
      c.pract = 1'(i % 2);
      send(c, id);
    end
    for (int i = 0; i < 3; i++) begin
      c = pass_cfg(1'b1, 0, 1, 1, 1'b1, 1'b1, 2);
      send(c, id);
    end
    n = 0;
    while (slots_busy < PiSlots) begin
      @(negedge clk_i);
      n++;
      if (n > 5000) $fatal(1, "tb_hn_pi: slots never all held before the reset");
    end
    repeat (50) @(negedge clk_i);
    abort_on = 1'b1;
    repeat (30) @(negedge clk_i);
    dma_hold = 1'b0;
    n = 0;
    while ((reqs.size() != 0) || (offer_q.size() != 0) || xfer_valid_i || ddone_valid_i) begin
      @(negedge clk_i);
      n++;
      if (n > DrainCycles) $fatal(1, "tb_hn_pi: the controller reset never drained the unit");
    end
    if (n_in != n_out)
      fail($sformatf("controller reset: %0d requests taken, %0d ended", n_in, n_out));
    offer_en = 1'b0;
    c = pass_cfg(1'b0, 0, 1, 1, 1'b1, 1'b1, 2);
    send(c, id);
    abort_end = 1;
    wait_drain("after the controller reset with every slot held");
    offer_en = 1'b1;
  endtask

  // rst_ni in mid-traffic, then requests in the first cycle after it
  task automatic test_rst();
    req_cfg c;
    int id;
    $display("tb_hn_pi: rst_ni");
    knobs(90, 80, 80, 10, 60, 30);
    for (int i = 0; i < 30; i++) begin
      c = rand_cfg(3000);
      send(c, id);
    end
    repeat (600) @(negedge clk_i);
    rst_assert = 1'b1;
    @(negedge clk_i);
    @(negedge clk_i);
    // requests inside the unit at rst_ni are gone with it
    n_lost = n_lost + n_in - n_out;
    n_out  = n_in;
    repeat (4) @(negedge clk_i);
    offer_en = 1'b0;
    c = pass_cfg(1'b1, 0, 1, 1, 1'b1, 1'b1, 2);
    send(c, id);
    c = pass_cfg(1'b0, 0, 1, 2, 1'b1, 1'b1, 2);
    c.pract = 1'b1;
    send(c, id);
    rst_release = 1'b1;
    @(negedge clk_i);
    for (int i = 0; i < 40; i++) begin
      c = rand_cfg(3000);
      send(c, id);
    end
    wait_drain("after rst_ni");
  endtask

  // Lines a cycle of each lane on long requests, ready always high
  task automatic measure_lanes(input string what, input int to_host_count, input int to_ctrl_count,
                               input int lbads, input int md, input int blocks, input bit pract,
                               input real floor_rate);
    req_cfg c;
    int id;
    real rate[2];
    bit hold;
    knobs(100, 100, 100, 0, 100, 0);
    measure = 1'b1;
    lane_lines = '{0, 0};
    lane_first = '{-1, -1};
    lane_last = '{0, 0};
    lane_writes = 0;
    hold = (to_ctrl_count != 0);
    dma_hold = hold;
    offer_en = 1'b0;
    for (int i = 0; i < to_host_count; i++) begin
      c = pass_cfg(1'b1, lbads, md, 1, 1'b1, 1'b1, blocks);
      send(c, id);
    end
    for (int i = 0; i < to_ctrl_count; i++) begin
      c = pass_cfg(1'b0, lbads, md, 1, 1'b1, 1'b1, blocks);
      c.pract = pract;
      send(c, id);
    end
    offer_en = 1'b1;
    if (hold) begin
      while (dma_q.size() < to_ctrl_count) @(negedge clk_i);
      dma_hold = 1'b0;
    end
    wait_drain(what);
    measure = 1'b0;
    for (int dir = 0; dir < 2; dir++) begin
      rate[dir] = (lane_lines[dir] == 0) ? 0.0 :
          real'(lane_lines[dir]) / real'(lane_last[dir] - lane_first[dir] + 1);
    end
    $display(
        "tb_hn_pi: lane rate, %s: to-buffer %0d lines and %0d PI writes in %0d cycles (%.3f lines a cycle), from-buffer %0d lines in %0d cycles (%.3f a cycle)",
        what, lane_lines[0], lane_writes,
        (lane_lines[0] == 0) ? 0 : lane_last[0] - lane_first[0] + 1, rate[0], lane_lines[1],
        (lane_lines[1] == 0) ? 0 : lane_last[1] - lane_first[1] + 1, rate[1]);
    for (int dir = 0; dir < 2; dir++) begin
      if ((lane_lines[dir] != 0) && (rate[dir] < floor_rate))
        fail($sformatf(
             "%s: %s lane streams %.3f lines a cycle, below %.2f",
             what,
             dir ? "from-buffer" : "to-buffer",
             rate[dir],
             floor_rate
             ));
    end
  endtask

  task automatic test_rate();
    $display("tb_hn_pi: lane rates");
    measure_lanes("reads alone", 4, 0, 3, 1, 3, 1'b0, 0.95);
    measure_lanes("write checks alone", 0, 4, 3, 1, 3, 1'b0, 0.95);
    measure_lanes("both lanes", 2, 2, 3, 1, 3, 1'b0, 0.0);
    measure_lanes("inserts", 0, 4, 0, 1, 16, 1'b1, 0.0);
    measure_lanes("short reads", 16, 0, 0, 1, 1, 1'b0, 0.0);
    measure_lanes("short write checks", 0, 16, 0, 1, 1, 1'b0, 0.0);
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  int missed;

  task automatic want(input string what, input int count);
    if (count == 0) begin
      missed++;
      $display("tb_hn_pi: stimulus missed %s", what);
    end
  endtask

  task automatic check_cover();
    missed = 0;
    foreach (cov_lbads[i]) want($sformatf("LBADS %0d", i), cov_lbads[i]);
    for (int i = 1; i <= 16; i++) want($sformatf("%0d metadata bytes", 8 * i), cov_md[i]);
    for (int i = 1; i <= 3; i++) want($sformatf("PI type %0d", i), cov_type[i]);
    foreach (cov_pif[i]) want($sformatf("PIF %0d", i), cov_pif[i]);
    foreach (cov_ext[i]) want($sformatf("EXT %0d", i), cov_ext[i]);
    foreach (cov_pract[d, p]) want($sformatf("direction %0d PRACT %0d", d, p), cov_pract[d][p]);
    for (int p = 0; p < 8; p++) want($sformatf("write PRCHK %03b", p), cov_prchk[0][p]);
    for (int p = 1; p < 8; p++) want($sformatf("read PRCHK %03b", p), cov_prchk[1][p]);
    foreach (cov_buf_dw[i]) want($sformatf("buf_addr at dword %0d", i), cov_buf_dw[i]);
    foreach (cov_block_dw[i]) want($sformatf("block start at dword %0d", i), cov_block_dw[i]);
    foreach (cov_pi_dw[i]) want($sformatf("PI at dword %0d", i), cov_pi_dw[i]);
    foreach (cov_fail[d, k, p])
      want($sformatf("direction %0d check %0h failing at position %0d", d, 'h82 + k, p),
           cov_fail[d][k][p]);
    for (int t = 1; t <= 3; t++) want($sformatf("escape of type %0d", t), n_escape[t]);
    want("PI tuple across lines", n_straddle);
    want("reference tag wrap", n_wrap);
    want("every slot held", n_slots_max == PiSlots);
    want("write aborted in its lane", n_aborted[0]);
    want("read aborted in its lane", n_aborted[1]);
    want("write with a pass arriving during the reset", n_arrive_abort[0]);
    want("read with a pass arriving during the reset", n_arrive_abort[1]);
    want("write pass cut by the reset", n_must_abort[0]);
    want("read pass cut by the reset", n_must_abort[1]);
    want("data mover error passed on", n_passthrough_err);
    want("ddone_i out of order", n_out_of_order_dma);
    want("four first-cycle offers", n_first_cycle >= 4);
    if (missed != 0) fail($sformatf("stimulus missed %0d cases", missed));
  endtask

  string test;
  int count;

  // rst_ni falls before the first clock edge, so the flops see its edge
  initial #1 rst_ni = 1'b0;

  initial begin
    cyc = 0;
    errors = 0;
    next_id = 0;
    alloc_ptr = 0;
    abort_age = 0;
    last_event = 0;
    ctrl = '0;
    ctrl.ready = 1'b1;
    ctrl.fetch_en = 1'b1;
    ctrl.post_en = 1'b1;
    ctrl.iosqes = 4'd6;
    ctrl.iocqes = 4'd4;
    xfer_valid_i = 1'b0;
    ddone_valid_i = 1'b0;
    xfer_i = '0;
    ddone_i = '0;
    xfer_ready_i = 1'b0;
    ddone_ready_i = 1'b0;
    tb_take = 1'b0;
    fb_take = 1'b0;
    fb_first = 1'b0;
    lanes_met = 1'b0;
    bank_busy = '0;
    tb_buf_rsp_valid = 1'b0;
    fb_buf_rsp_valid = 1'b0;
    tb_buf_rsp = '0;
    fb_buf_rsp = '0;
    measure = 1'b0;
    dma_hold = 1'b0;
    dma_budget = 0;
    offer_en = 1'b1;
    force_offer = 1'b0;
    abort_on = 1'b0;
    abort_end = 0;
    rst_assert = 1'b0;
    rst_release = 1'b0;
    p_dma_err = 0;
    p_dma_abort = 0;
    knobs(100, 100, 100, 0, 100, 0);
    foreach (mem[l]) mem[l] = {8{$urandom()}};
    wipe();
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    if (!$value$plusargs("COUNT=%d", count)) count = 3000;
    if (!$value$plusargs("TRACE=%d", trace_id)) trace_id = -1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 20_000_000;

    // the bench's own CRC against the check value of the specification
    if (guard_string("123456789") != 16'hD0DB)
      $fatal(1, "tb_hn_pi: bench CRC of \"123456789\" is %h, not D0DB", guard_string("123456789"));

    repeat (3) @(negedge clk_i);
    rst_release = 1'b1;
    repeat (3) @(negedge clk_i);

    if (test == "all" || test == "directed") begin
      test_formats();
      test_prchk();
      test_align();
      test_faults();
      test_escapes();
      test_commands();
      test_bypass();
      test_edges();
    end
    if (test == "all" || test == "slots") test_slots();
    if (test == "slot_limit") test_slot_limit();
    if (test == "all" || test == "random") test_random(count);
    if (test == "all" || test == "reset") begin
      for (int round = 0; round < 6; round++) test_ctrl_reset(round);
      test_reset_slots();
      test_rst();
    end
    if (test == "all" || test == "rate") test_rate();

    $display("tb_hn_pi: %0d requests, %0d on xfer_o, %0d ended, %0d lost to rst_ni, %0d bypassed",
             next_id, n_xfer_o, n_out, n_lost, n_bypass);
    $display("tb_hn_pi: passes ok %0d write %0d read, failed %0d write %0d read, %0d inserts",
             n_pass_ok[0], n_pass_ok[1], n_pass_fail[0], n_pass_fail[1], n_insert);
    $display(
        "tb_hn_pi: aborted in the lanes %0d write %0d read (%0d and %0d cut short), %0d aborted without a pass, %0d data mover errors passed on",
        n_aborted[0], n_aborted[1], n_must_abort[0], n_must_abort[1], n_abort_direct,
        n_passthrough_err);
    $display(
        "tb_hn_pi: buffer reads %0d to-buffer %0d from-buffer, %0d PI writes (%0d over several blocks, %0d of one dword), %0d tuples across lines",
        n_tb_reads, n_fb_reads, n_tb_writes, n_merged_writes, n_one_dword_writes, n_straddle);
    $display(
        "tb_hn_pi: %0d slots given out again before the last holder's ddone_o, at most %0d writes with a pass between xfer_o and ddone_o",
        n_slot_early, n_writes_open_max);
    $display(
        "tb_hn_pi: escapes by type %0d %0d %0d, %0d reference tag wraps, %0d slots at most, %0d done out of order, %0d first-cycle offers",
        n_escape[1], n_escape[2], n_escape[3], n_wrap, n_slots_max, n_out_of_order_dma,
        n_first_cycle);
    if (test == "all") check_cover();
    if (errors != 0) $fatal(1, "tb_hn_pi: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
