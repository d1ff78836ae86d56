module tb_hn_ftl
  import hn_pkg::*;
  import tb_hn_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        cmd_valid_i,
    output logic        cmd_ready_o,
    input  hn_be_cmd_t  cmd_i,
    output logic        rsp_valid_o,
    input  logic        rsp_ready_i,
    output hn_be_rsp_t  rsp_o,
    input  logic        done_valid_i,
    output logic        done_ready_o,
    input  hn_be_done_t done_i,
    input  logic        ctl_valid_i,
    output logic        ctl_ready_o,
    input  hn_be_ctl_t  ctl_i,
    output logic        buf_req_valid_o,
    input  logic        buf_req_ready_i,
    output hn_buf_req_t buf_req_o,
    input  logic        buf_rsp_valid_i,
    input  hn_buf_rsp_t buf_rsp_i
);

`include "hn_assert.svh"

  // ---------------------------------------------------------------------------
  // RECORDS
  // ---------------------------------------------------------------------------
  // Every command and DATA request is a record that the clocked block below moves from
  // step to step. Nothing runs in a process of its own, so both simulators see the same model.
  typedef enum int {
    CmdStart,  // waiting for its start latency
    CmdIssue,  // DATA requests going out, at most four open
    CmdDrain,  // waiting for its open requests
    CmdTail,  // latency before COMPLETE
    CmdHold,  // held by ftl_hold
    CmdManual,  // the test sends its DATA requests and COMPLETE
    CmdOver
  } cmd_state_e;

  typedef enum int {
    PieceSlot,  // waiting for a buffer slot
    PieceFill,  // buffer writes of a read
    PieceData,  // DATA sent, waiting for its be_done
    PieceCheck,  // buffer reads of a write
    PieceOver
  } piece_state_e;

  typedef class ftl_piece;

  class ftl_cmd;
    int tag;
    int gen;
    int sqid;
    logic [511:0] sqe;
    int unsigned total;
    longint unsigned lba;
    bit to_host;
    bit aborted;
    bit dropped;
    bit completed;
    int epoch;
    int unsigned issued;  // DATA requests queued on be_rsp
    cmd_state_e state;
    int unsigned offs[$];  // pieces in issue order
    int unsigned lens[$];
    int unsigned next_piece;
    int unsigned running;
    bit in_hold;
    longint unsigned wake;  // no step before this cycle
    tb_cmd host;  // the host's record of the command, when it has one
    hn_ns_fmt_t fmt;  // as taken on be_cmd
    tb_pi pi;  // the host's plan under that format
    bit md;  // whole blocks, buffer laid out by the format
    ftl_piece pieces[$];
  endclass

  class ftl_piece;
    ftl_cmd cmd;
    int unsigned offset;
    int unsigned length;
    int reqid;
    int slot;
    int unsigned buf_addr;
    int unsigned first;
    int unsigned last;
    longint unsigned seed;
    piece_state_e state;
    bit counted;  // part of its command's open count
    bit ok;
    tb_buf_req reads[$];
    tb_buf_req last_req;
    bit md;  // of a command with metadata
    bit run;  // holds a run of lines rather than one slot
    int unsigned k0;  // first block of the command in the request
    int unsigned nblk;
    int unsigned bytes;  // buffer bytes
    int unsigned line0;  // buffer lines held by a request with metadata
    int unsigned lines;
    bit has_space;
    int exp_fail;  // index in the request of the first block that fails its check, -1 for none
    logic [7:0] exp_sc;
    logic [14:0] nvme;  // be_done.nvme_status
  endclass

  class ftl_flush;
    int sqid;
    bit acked;
  endclass

  ftl_cmd held[int];  // by tag
  hn_be_rsp_t rsp_q[$];
  int done_seen[int];  // status by tag, generation and request number, -1 while open
  int free_slots[$];
  int epoch;
  int last_slot[int];  // SQ order on be_cmd
  tb_buf_req rd_wait[$];
  tb_buf_req buf_cur;
  tb_buf_req init_last;  // last write of the buffer clear
  int unsigned stall_pct = 20;

  // Work lists of the clocked block
  ftl_cmd start_q[$];  // accepted, start latency not drawn yet
  int flush_q[$];  // CtlFlushSq taken this cycle
  ftl_flush flushes[$];  // flush-SQ waiting for the SQ's commands
  ftl_cmd timer[longint unsigned][$];  // commands to step at a cycle
  ftl_cmd kick_q[$];  // commands to step this cycle
  ftl_cmd hold_q[$];
  ftl_piece slot_wait[$];
  ftl_piece buf_pieces[$];  // pieces with buffer accesses open
  ftl_piece data_open[int];  // by done key
  ftl_piece done_q[$];  // be_done taken this cycle
  longint unsigned complete_at[int];  // COMPLETEs a test queues at a cycle, by tag
  longint unsigned complete_taken[int];  // cycle each COMPLETE was taken on be_rsp, by tag
  int complete_cqid[int];  // CQ of each COMPLETE on its way, by tag

  // Buffer space. Requests without metadata take 2 KiB slots in FIFO order. Requests with
  // metadata, and larger ones without, take runs of lines anywhere below ftl_lines, and a slot
  // is free only while all its lines are. A waiting request is started once a run fits its
  // largest skew. With ftl_whole_buffer set, when firmware moves no data, the FTL takes the
  // whole buffer and waits only for the run it will take, so a request of the whole buffer can
  // start. ftl_exact_fit keeps the buffer to the FTL's own part and also waits only for that run.
  localparam int unsigned FtlLines = FtlSlots * SlotBytes / BufLineBytes;
  localparam int unsigned BufLines = BufBytes / BufLineBytes;
  localparam int unsigned SlotLines = SlotBytes / BufLineBytes;
  bit ftl_whole_buffer;
  bit ftl_exact_fit;
  int unsigned ftl_lines;
  bit line_used[BufLines];
  bit slot_free[FtlSlots];

  // Kept for callers that wait on the model's progress
  event done_ev;
  event slot_ev;
  event piece_ev;

  function automatic int done_key(int tag, int gen, int reqid);
    return (tag << 12) | (gen << 8) | reqid;
  endfunction

  function automatic void reset_state();
    ftl_lines = ftl_whole_buffer ? BufLines : FtlLines;
    held.delete();
    rsp_q.delete();
    done_seen.delete();
    free_slots.delete();
    for (int i = 0; i < FtlSlots; i++) free_slots.push_back(i);
    foreach (line_used[l]) line_used[l] = 0;
    foreach (slot_free[i]) slot_free[i] = 1;
    last_slot.delete();
    start_q.delete();
    flush_q.delete();
    flushes.delete();
    timer.delete();
    kick_q.delete();
    hold_q.delete();
    slot_wait.delete();
    buf_pieces.delete();
    data_open.delete();
    done_q.delete();
    complete_at.delete();
    complete_cqid.delete();
    rd_wait.delete();
    buf_q.delete();
    buf_cur = null;
    epoch++;
    ->done_ev;
    ->slot_ev;
    ->piece_ev;
  endfunction

  initial begin
    cmd_ready_o = 0;
    rsp_valid_o = 0;
    rsp_o = '0;
    done_ready_o = 0;
    ctl_ready_o = 0;
    buf_req_valid_o = 0;
    buf_req_o = '0;
    reset_state();
  end

  // ---------------------------------------------------------------------------
  // CHANNEL DRIVERS AND COMMAND STEPS
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      cmd_ready_o <= 0;
      rsp_valid_o <= 0;
      done_ready_o <= 0;
      ctl_ready_o <= 0;
      buf_req_valid_o <= 0;
    end else begin
      // be_cmd
      if (cmd_valid_i && cmd_ready_o) begin
        accept_cmd(cmd_i);
        last_progress = cycle;
      end
      cmd_ready_o <= !ftl_block && (init_last == null || init_last.done) && (ftl_fast || !chance(stall_pct));

      // be_rsp, one queue so an ACK stays behind every earlier response
      if (rsp_valid_o && rsp_ready_i) begin
        if (rsp_q[0].kind == RspComplete) begin
          complete_cycle = cycle;
          complete_taken[rsp_q[0].tag] = cycle;
          note_cmb_entry(rsp_q[0].tag);
        end
        if (rsp_q[0].kind == RspData) ftl_data_taken++;
        void'(rsp_q.pop_front());
        rsp_valid_o <= 0;
        last_progress = cycle;
        if (rsp_q.size() != 0) begin
          rsp_valid_o <= 1;
          rsp_o <= rsp_q[0];
        end
      end else if (!rsp_valid_o && rsp_q.size() != 0) begin
        rsp_valid_o <= 1;
        rsp_o <= rsp_q[0];
      end

      // be_done
      if (done_valid_i && done_ready_o) begin
        int k;
        k = done_key(done_i.tag, done_i.gen, done_i.reqid);
        ftl_done_taken++;
        if (!done_seen.exists(k) || done_seen[k] != -1)
          fail($sformatf("be_done for tag %0d gen %0d req %0d that is not open", done_i.tag, done_i.gen,
                         done_i.reqid));
        else begin
          done_seen[k] = done_i.status;
          check_done(done_i, data_open.exists(k) ? data_open[k] : null);
          if (data_open.exists(k)) begin
            done_q.push_back(data_open[k]);
            data_open.delete(k);
          end
          ->done_ev;
        end
        last_progress = cycle;
      end
      done_ready_o <= !ftl_done_block && (ftl_fast || !chance(stall_pct));

      // be_ctl
      if (ctl_valid_i && ctl_ready_o) begin
        take_ctl(ctl_i);
        last_progress = cycle;
      end
      ctl_ready_o <= !chance(stall_pct);

      // be_buf requests in order, read data back in order
      if (buf_rsp_valid_i) begin
        if (rd_wait.size() == 0) fail("be_buf read data with no read open");
        else begin
          rd_wait[0].rdata = buf_rsp_i.rdata;
          rd_wait[0].done = 1;
          void'(rd_wait.pop_front());
        end
      end
      if (buf_req_valid_o && buf_req_ready_i) begin
        if (buf_cur.we) buf_cur.done = 1;
        else rd_wait.push_back(buf_cur);
        buf_cur = null;
        buf_req_valid_o <= 0;
        last_progress = cycle;
      end
      if ((buf_cur == null) && buf_q.size() != 0) begin
        hn_buf_req_t r;
        buf_cur = buf_q.pop_front();
        r.we = buf_cur.we;
        r.line = buf_cur.line[BufLineW-1:0];
        r.wdata = buf_cur.wdata;
        r.den = buf_cur.den;
        buf_req_valid_o <= 1;
        buf_req_o <= r;
      end

      step_model();
    end
  end

  // Buffer contents are undefined after rst_ni, so the FTL clears them before use
  always @(posedge rst_ni) begin
    if (!$test$plusargs("NO_BUF_INIT")) begin
      for (int l = 0; l < BufBytes / BufLineBytes; l++) begin
        tb_buf_req b;
        b = new();
        b.we = 1;
        b.line = l;
        b.wdata = '0;
        b.den = 8'hFF;
        buf_q.push_back(b);
        init_last = b;
      end
    end
  end

  // The head of the queue may have been replaced while nothing was offered
  always @(negedge clk_i) begin
    if (rst_ni && rsp_valid_o && rsp_q.size() != 0 && rsp_o != rsp_q[0]) fail("ftl: be_rsp offer changed");
  end

  // ---------------------------------------------------------------------------
  // CHANNEL MESSAGES
  // ---------------------------------------------------------------------------
  task automatic accept_cmd(hn_be_cmd_t c);
    ftl_cmd f;
    int key, sqid, cid;
    tb_cmd h;
    ftl_accepted++;
    sqid = c.sqid;
    cid = c.sqe[31:16];
    key = (sqid << 16) | cid;
    h = null;
    if (c.tag < NumAdminTags) fail($sformatf("be_cmd tag %0d from the admin range", c.tag));
    if (held.exists(c.tag)) fail($sformatf("be_cmd tag %0d already held", c.tag));
    if (!PiEn && c.fmt != '0) fail($sformatf("be_cmd fmt %h in the boot build", c.fmt));
    if (int'(c.fn) != host_fn) fail($sformatf("be_cmd SQ %0d of function %0d with fn %0d", c.sqid, host_fn, c.fn));
    if (!outstanding.exists(key)) begin
      fail($sformatf("be_cmd SQ %0d CID %0d was never submitted or already completed", sqid, cid));
    end else begin
      bit fmt_ok;
      h = outstanding[key];

      // Commands a test placed in its queue without submit resolve against the table as it is
      if (h.fmt_allowed.size() == 0) h.fmt_allowed.push_back(fmt_resolve(sqid, c.sqe[7:0], c.sqe[32*1+:32]));
      fmt_ok = 0;
      foreach (h.fmt_allowed[i]) if (h.fmt_allowed[i] == c.fmt) fmt_ok = 1;
      if (!fmt_ok)
        fail($sformatf("be_cmd SQ %0d CID %0d opcode %h fmt %s, expected %s", sqid, cid, c.sqe[7:0], fmt_str(c.fmt),
                       (h.fmt_allowed.size() != 0) ? fmt_str(h.fmt_allowed[0]) : "none"));
      h.fmt_used = c.fmt;
      if (h.pi_aware) h.pi_used = h.pi.with_fmt(c.fmt);
      h.at_ftl = 1;
      if (!h.fetched) fail($sformatf("be_cmd SQ %0d CID %0d before its fetch", sqid, cid));
      if (h.kind != KindIo) fail($sformatf("be_cmd SQ %0d CID %0d should not reach the FTL", sqid, cid));
      if (c.sqe != h.sqe) fail($sformatf("be_cmd SQ %0d CID %0d entry differs from the host's", sqid, cid));
      if (c.nvmset != (NvmSetEn ? sqs[sqid].nvmset : 0))
        fail($sformatf("be_cmd SQ %0d nvmset %0d", sqid, c.nvmset));
      if (last_slot.exists(sqid)) begin
        int unsigned next;

        // Commands completed at dispatch leave their slots out
        next = (last_slot[sqid] + 1) % sqs[sqid].size;
        while (next != h.slot && sqs[sqid].slot_cmd.exists(next) && sqs[sqid].slot_cmd[next].kind == KindDispatchFail)
          next = (next + 1) % sqs[sqid].size;
        if (h.slot != next) fail($sformatf("be_cmd SQ %0d slot %0d after slot %0d", sqid, h.slot, last_slot[sqid]));
      end
      last_slot[sqid] = h.slot;
    end
    f = new();
    f.tag = c.tag;
    f.gen = c.gen;
    f.sqid = sqid;
    f.sqe = c.sqe;
    f.to_host = c.sqe[1:0] == XferCtrlToHost;
    f.lba = c.sqe[32*10+:64];
    f.total = 0;
    if (c.sqe[7:0] == NvmRead || c.sqe[7:0] == NvmWrite) f.total = (c.sqe[32*12+:16] + 1) * LbaBytes;
    f.host = h;
    f.fmt = c.fmt;
    if (h != null && h.pi_aware) begin
      f.pi = h.pi_used;
      f.md = f.pi.md;
      if (c.sqe[7:0] inside {NvmRead, NvmWrite, NvmCompare}) f.total = f.pi.total();
      else f.total = 0;
    end
    if (h != null && h.total_given) f.total = h.total;
    f.epoch = epoch;
    f.state = CmdStart;
    held[c.tag] = f;
    start_q.push_back(f);
  endtask

  task automatic take_ctl(hn_be_ctl_t c);
    case (c.kind)
      CtlAbort: begin
        cover_hit("ctl_abort");
        ftl_aborts_seen++;
        if (held.exists(c.tag) && held[c.tag].gen == c.gen && !held[c.tag].completed) held[c.tag].aborted = 1;
      end
      CtlFlushSq: begin
        cover_hit("ctl_flush_sq");
        ftl_flush_sq_count++;
        flush_q.push_back(c.sqid);
      end
      CtlFlushAll: begin
        cover_hit("ctl_flush_all");
        foreach (held[t]) held[t].dropped = 1;
        held.delete();
        last_slot.delete();
        push_ack(CtlFlushAll, 0);
        ftl_flush_all_acks++;
      end
      CtlShutdown, CtlShutdownAbrupt: begin
        cover_hit("ctl_shutdown");
        push_ack(c.kind, 0, c.fn);
      end

      // Function reset. The model holds commands of the host's function only.
      CtlFlushFn: begin
        int n;
        cover_hit("ctl_flush_fn");
        ftl_flush_fn_count++;
        ftl_flush_fn_order.push_back(c.fn);
        n = 0;
        if (int'(c.fn) == host_fn) foreach (held[t]) if (!held[t].completed) n++;
        if (n != 0) fail($sformatf("ftl: CtlFlushFn of function %0d with %0d commands held, not modelled", c.fn, n));
        push_ack(CtlFlushFn, 0, c.fn);
      end
      default: fail($sformatf("be_ctl kind %0d", c.kind));
    endcase
  endtask

  function automatic void push_ack(hn_ctl_kind_e kind, int sqid, int fn = 0);
    hn_be_rsp_t r;
    r = '0;
    r.kind = RspAck;
    r.ack_kind = kind;
    r.ack_sqid = sqid;
    r.ack_fn = hn_fn_t'(fn);
    rsp_q.push_back(r);
  endfunction

  // ---------------------------------------------------------------------------
  // COMMAND STEPS
  // ---------------------------------------------------------------------------
  function automatic void at_cycle(ftl_cmd f, int unsigned delay);
    f.wake = cycle + delay;
    timer[f.wake].push_back(f);
  endfunction

  // Split into pieces of random size, issued in random order
  function automatic void split(ftl_cmd f);
    int unsigned at, n;
    if (f.md) begin
      split_md(f);
      return;
    end
    at = 0;
    while (at < f.total) begin
      n = 4 * urange(1, ftl_piece_max / 4);
      if (n < f.total / 128) n = ((f.total / 128) + 3) & ~3;
      if (ftl_fast || chance(30)) n = ftl_piece_max - (at % ftl_piece_max);
      if (n > f.total - at) n = f.total - at;
      f.offs.push_back(at);
      f.lens.push_back(n);
      at += n;
    end
    shuffle(f);
  endfunction

  // Whole blocks for a command with metadata, in the test's sizes when it gave them
  function automatic void split_md(ftl_cmd f);
    int unsigned at, n, maxb, room;
    tb_pi pi;
    pi = f.pi;
    room = (f.host.piece_bytes != 0) ? f.host.piece_bytes : ftl_md_piece_bytes;
    maxb = room / (pi.d + pi.m);
    if (maxb == 0) maxb = 1;
    at = 0;
    foreach (f.host.split_blocks[i]) begin
      if (at >= pi.nblk) break;
      n = f.host.split_blocks[i];
      if (n > pi.nblk - at) n = pi.nblk - at;
      f.offs.push_back(at * pi.d);
      f.lens.push_back(n * pi.d);
      at += n;
    end
    while (at < pi.nblk) begin
      n = (ftl_fast || chance(30)) ? maxb : urange(1, maxb);
      if (n > pi.nblk - at) n = pi.nblk - at;
      f.offs.push_back(at * pi.d);
      f.lens.push_back(n * pi.d);
      at += n;
    end
    if (!f.host.split_in_order) shuffle(f);
  endfunction

  function automatic void shuffle(ftl_cmd f);
    if (!ftl_fast) begin
      for (int i = f.offs.size() - 1; i > 0; i--) begin
        int j;
        int unsigned t;
        j = $urandom % (i + 1);
        t = f.offs[i];
        f.offs[i] = f.offs[j];
        f.offs[j] = t;
        t = f.lens[i];
        f.lens[i] = f.lens[j];
        f.lens[j] = t;
      end
    end
  endfunction

  function automatic void complete(ftl_cmd f);
    hn_be_rsp_t r;
    logic [31:0] cdw13;
    r = '0;
    r.kind = RspComplete;
    r.tag = f.tag;
    r.gen = f.gen;
    cdw13 = f.sqe[32*13+:32];
    r.status = '0;
    if (f.aborted) r.status = hn_status(SctGeneric, ScAbortRequested);
    else if (cdw13[31:24] == 8'hE1) r.status = hn_status(SctMediaError, 8'h81);
    r.dw0 = ftl_dw0(f.sqe);
    r.dw1 = ftl_dw1(f.sqe);
    f.completed = 1;
    held.delete(f.tag);
    if (f.host != null) complete_cqid[f.tag] = f.host.cqid;
    rsp_q.push_back(r);
  endfunction

  // No port shows when an entry written to a CQ in the CMB counts on its vector, so the capture
  // model takes it as an entry that its vector may cover from the cycle its COMPLETE is taken
  function automatic void note_cmb_entry(int tag);
    int cqid, v;
    if (!complete_cqid.exists(tag)) return;
    cqid = complete_cqid[tag];
    complete_cqid.delete(tag);
    if (!cqs.exists(cqid) || !cqs[cqid].cmb) return;
    v = cq_vector_of(cqid);
    if (v < 0) return;
    if (!msix_entries.exists(v)) msix_entries[v] = 0;
    msix_entries[v]++;
    msix_cmb_at[v].push_back(cycle);
  endfunction

  // Moves a command as far as it can go this cycle. A command left to the test stays where it is.
  function automatic void cmd_step(ftl_cmd f);
    if (f.epoch != epoch || f.state == CmdOver || f.state == CmdManual || cycle < f.wake) return;
    if (f.state == CmdStart) begin
      if (f.host != null && f.host.ftl_manual) begin
        f.state = CmdManual;
        return;
      end
      split(f);
      f.state = CmdIssue;
    end
    if (f.state == CmdIssue) begin
      while (f.next_piece < f.offs.size()) begin
        ftl_piece p;
        if (f.dropped) begin
          f.state = CmdOver;
          return;
        end
        if (f.running >= 4) return;
        p = new();
        p.cmd = f;
        p.offset = f.offs[f.next_piece];
        p.length = f.lens[f.next_piece];
        p.reqid = f.next_piece;
        p.counted = 1;
        f.pieces.push_back(p);
        f.running++;
        f.next_piece++;
        piece_start(p);
        if (!ftl_fast && chance(30)) begin
          at_cycle(f, urange(1, 10));
          return;
        end
      end
      f.state = CmdDrain;
    end
    if (f.state == CmdDrain) begin
      if (f.running != 0 && !(ftl_complete_early && f.issued == f.offs.size())) return;
      f.state = CmdTail;
      if (!ftl_fast) begin
        int unsigned d;
        d = urange(0, ftl_lat_max / 2);
        if (d != 0) begin
          at_cycle(f, d);
          return;
        end
      end
    end
    if (f.state == CmdTail) f.state = CmdHold;
    if (f.dropped) begin
      f.state = CmdOver;
      return;
    end
    if (ftl_hold && !f.aborted) begin
      if (!f.in_hold) hold_q.push_back(f);
      f.in_hold = 1;
      return;
    end
    f.state = CmdOver;
    complete(f);
  endfunction

  // ---------------------------------------------------------------------------
  // DATA REQUESTS
  // ---------------------------------------------------------------------------
  function automatic void buf_push(ftl_piece p, bit we, int unsigned l, logic [255:0] wdata, logic [7:0] den);
    tb_buf_req b;
    b = new();
    b.we = we;
    b.line = l;
    b.wdata = wdata;
    b.den = den;
    buf_q.push_back(b);
    p.last_req = b;
    if (!we) p.reads.push_back(b);
  endfunction

  // A slot is taken, then a read's data is written around the DATA request's range
  function automatic void piece_start(ftl_piece p);
    ftl_cmd f;
    f = p.cmd;
    if (f.md) begin
      p.md = 1;
      p.k0 = p.offset / f.pi.d;
      p.nblk = p.length / f.pi.d;
      p.bytes = f.pi.buf_of(p.length);
      p.exp_fail = f.pi.first_fail(p.k0, p.nblk, p.exp_sc);
    end else p.bytes = p.length;
    p.run = p.md || p.length > SlotBytes;
    if (!take_space(p)) begin
      p.state = PieceSlot;
      slot_wait.push_back(p);
      return;
    end
    p.seed = f.to_host ? seed_read(f.lba) : seed_write(f.lba);
    if (p.md) begin
      p.first = p.buf_addr / 32;
      p.last = (p.buf_addr + p.bytes - 1) / 32;
      if (f.to_host) begin
        byte unsigned img[$];
        f.pi.buf_image(p.k0, p.nblk, 0, img);
        buf_write_image(p, img);
        p.state = PieceFill;
        buf_pieces.push_back(p);
        return;
      end
      piece_send(p);
      return;
    end
    p.first = p.buf_addr / 32;
    p.last = (p.buf_addr + p.length - 1) / 32;
    if (f.to_host && !ftl_fast) begin
      for (int unsigned l = p.first; l <= p.last; l++) begin
        logic [255:0] wdata;
        logic [7:0] den;
        den = '0;
        wdata = '0;
        for (int d = 0; d < 8; d++) begin
          int unsigned a;
          a = l * 32 + d * 4;
          if (a >= p.buf_addr && a < p.buf_addr + p.length) begin
            den[d] = 1;
            for (int i = 0; i < 4; i++) wdata[8*(4*d+i)+:8] = pat_byte(p.seed, p.offset + a + i - p.buf_addr);
          end
        end
        buf_push(p, 1, l, wdata, den);
      end
      p.state = PieceFill;
      buf_pieces.push_back(p);
      return;
    end
    piece_send(p);
  endfunction

  // Buffer bytes from buf_addr on, line by line with dword enables
  function automatic void buf_write_image(ftl_piece p, byte unsigned img[$]);
    for (int unsigned l = p.first; l <= p.last; l++) begin
      logic [255:0] wdata;
      logic [7:0] den;
      den = '0;
      wdata = '0;
      for (int unsigned b = 0; b < 32; b++) begin
        int unsigned a;
        a = l * 32 + b;
        if (a >= p.buf_addr && a < p.buf_addr + img.size()) begin
          den[b/4] = 1;
          wdata[8*b+:8] = img[a-p.buf_addr];
        end
      end
      buf_push(p, 1, l, wdata, den);
    end
  endfunction

  // Lines a request with metadata needs, with room for its dword skew
  function automatic int unsigned md_lines(ftl_piece p, int unsigned skew);
    return (skew + p.bytes + BufLineBytes - 1) / BufLineBytes;
  endfunction

  // First run of n free lines, starting at line at or later, else anywhere
  function automatic int find_lines(int unsigned n, int unsigned at);
    int r;
    r = scan_lines(n, at);
    if (r < 0 && at != 0) r = scan_lines(n, 0);
    return r;
  endfunction

  function automatic int scan_lines(int unsigned n, int unsigned from);
    int unsigned run;
    run = 0;
    for (int unsigned l = from; l < ftl_lines; l++) begin
      if (line_used[l]) run = 0;
      else begin
        run++;
        if (run == n) return int'(l + 1 - n);
      end
    end
    return -1;
  endfunction

  function automatic bit space_free_for(ftl_piece p);
    if (!p.run) return free_slots.size() != 0;
    return find_lines(md_lines(p, ((ftl_whole_buffer || ftl_exact_fit) && ftl_fast) ? 0 : 28), 0) >= 0;
  endfunction

  function automatic bit take_space(ftl_piece p);
    int l0;
    int unsigned skew;
    if (!p.run) begin
      if (free_slots.size() == 0) return 0;
      p.slot = free_slots.pop_front();
      slot_free[p.slot] = 0;
      for (int unsigned l = 0; l < SlotLines; l++) line_used[p.slot*SlotLines+l] = 1;
      p.buf_addr = p.slot * SlotBytes + 4 * urange(0, (SlotBytes - p.length) / 4);
      if (ftl_fast) p.buf_addr = p.slot * SlotBytes;
      p.has_space = 1;
      return 1;
    end
    skew = ftl_fast ? 0 : 4 * urange(0, 7);
    l0 = find_lines(md_lines(p, skew), ftl_fast ? 0 : urange(0, ftl_lines - 1));
    if (l0 < 0) return 0;
    p.line0 = l0;
    p.lines = md_lines(p, skew);
    for (int unsigned l = p.line0; l < p.line0 + p.lines; l++) begin
      int s;
      line_used[l] = 1;
      s = l / SlotLines;
      if (s < FtlSlots && slot_free[s]) begin
        slot_free[s] = 0;
        foreach (free_slots[i])
          if (free_slots[i] == s) begin
            free_slots.delete(i);
            break;
          end
      end
    end
    p.buf_addr = p.line0 * BufLineBytes + skew;
    p.has_space = 1;
    return 1;
  endfunction

  function automatic void give_space(ftl_piece p);
    if (!p.has_space) return;
    p.has_space = 0;
    if (!p.run) begin
      for (int unsigned l = 0; l < SlotLines; l++) line_used[p.slot*SlotLines+l] = 0;
      slot_free[p.slot] = 1;
      free_slots.push_back(p.slot);
      return;
    end
    for (int unsigned l = p.line0; l < p.line0 + p.lines; l++) line_used[l] = 0;
    for (int unsigned s = p.line0 / SlotLines; s <= (p.line0 + p.lines - 1) / SlotLines && s < FtlSlots; s++) begin
      bit all_free;
      all_free = !slot_free[s];
      for (int unsigned l = 0; l < SlotLines && all_free; l++) if (line_used[s*SlotLines+l]) all_free = 0;
      if (all_free) begin
        slot_free[s] = 1;
        free_slots.push_back(s);
      end
    end
  endfunction

  function automatic void piece_send(ftl_piece p);
    hn_be_rsp_t r;
    ftl_cmd f;
    int k;
    f = p.cmd;
    if (f.dropped || f.epoch != epoch) begin
      piece_end(p);
      return;
    end
    r = '0;
    r.kind = RspData;
    r.tag = f.tag;
    r.gen = f.gen;
    r.reqid = p.reqid;
    r.total = f.total;
    r.offset = p.offset;
    r.length = p.length;
    r.buf_addr = p.buf_addr;
    k = done_key(f.tag, f.gen, p.reqid);
    done_seen[k] = -1;
    data_open[k] = p;
    rsp_q.push_back(r);
    f.issued++;
    p.state = PieceData;
    kick_q.push_back(f);
    ->piece_ev;
  endfunction

  // be_done taken: a write's data is read back from the buffer and checked
  function automatic void piece_done(ftl_piece p);
    ftl_cmd f;
    int k, status;
    f = p.cmd;
    k = done_key(f.tag, f.gen, p.reqid);
    status = done_seen[k];
    p.ok = status == DoneOk;
    if (status == DoneXferErr) cover_hit("done_xfer_err");
    if (status == DoneAborted) cover_hit("done_aborted");
    if (status == DoneReject) fail($sformatf("be_done reject for tag %0d", f.tag));
    if (status == DoneAborted && !f.dropped) note($sformatf("ftl: tag %0d req %0d aborted", f.tag, p.reqid));
    done_seen.delete(k);
    if (f.host != null && f.host.pi_aware) begin
      f.host.req_off.push_back(p.offset);
      f.host.req_len.push_back(p.length);
      f.host.req_done.push_back(status);
      f.host.req_nvme.push_back(p.nvme);
    end
    if (p.ok && !f.to_host && !ftl_fast && !f.dropped && !(p.md && p.cmd.pi.checks() && p.exp_fail >= 0)) begin
      for (int unsigned l = p.first; l <= p.last; l++) buf_push(p, 0, l, '0, '0);
      p.state = PieceCheck;
      buf_pieces.push_back(p);
      return;
    end
    piece_end(p);
  endfunction

  function automatic void piece_check(ftl_piece p);
    ftl_cmd f;
    f = p.cmd;
    if (p.md) begin
      piece_check_md(p);
      return;
    end
    foreach (p.reads[i]) begin
      tb_buf_req b;
      b = p.reads[i];
      for (int unsigned a = b.line * 32; a < b.line * 32 + 32; a++) begin
        byte unsigned want;
        if (a < p.buf_addr || a >= p.buf_addr + p.length) continue;
        want = pat_byte(p.seed, p.offset + a - p.buf_addr);
        if (b.rdata[8*(a%32)+:8] != want) begin
          fail($sformatf("ftl: write data of tag %0d byte %0d is %h, host wrote %h", f.tag, p.offset + a - p.buf_addr,
                         b.rdata[8*(a%32)+:8], want));
          break;
        end
      end
    end
  endfunction

  // Data, metadata as transferred, and inserted PI, against the host's plan
  function automatic void piece_check_md(ftl_piece p);
    byte unsigned img[$];
    tb_pi pi;
    pi = p.cmd.pi;
    pi.buf_image(p.k0, p.nblk, 1, img);
    foreach (p.reads[i]) begin
      tb_buf_req b;
      b = p.reads[i];
      for (int unsigned a = b.line * 32; a < b.line * 32 + 32; a++) begin
        int unsigned x, j, r;
        string what;
        if (a < p.buf_addr || a >= p.buf_addr + p.bytes) continue;
        x = a - p.buf_addr;
        if (b.rdata[8*(a%32)+:8] == img[x]) continue;
        if (pi.ext) begin
          j = x / (pi.d + pi.m);
          r = x % (pi.d + pi.m);
          what = (r < pi.d) ? $sformatf("data byte %0d", r) : $sformatf("metadata byte %0d", r - pi.d);
        end else if (x < p.nblk * pi.d) begin
          j = x / pi.d;
          what = $sformatf("data byte %0d", x % pi.d);
        end else begin
          j = (x - p.nblk * pi.d) / pi.m;
          what = $sformatf("metadata byte %0d", (x - p.nblk * pi.d) % pi.m);
        end
        fail($sformatf("ftl: tag %0d opcode %h block %0d (%s, %s%s) %s is %h in the buffer, expected %h", p.cmd.tag,
                       p.cmd.sqe[7:0], p.k0 + j,
                       fmt_str(pi.fmt), pi.pract ? "PRACT" : "PRACT clear",
                       pi.xfer_md ? "" : ", no metadata from the host", what, b.rdata[8*(a%32)+:8], img[x]));
        return;
      end
    end
  endfunction

  // be_done against the request's own check and its command's recorded error
  function automatic void check_done(hn_be_done_t d, ftl_piece p);
    tb_cmd h;
    logic [14:0] ns;
    bit ok;
    ns = d.nvme_status;
    if (p != null) p.nvme = ns;
    if (!PiEn || d.status != DoneXferErr) begin
      if (ns != 0)
        fail($sformatf("be_done tag %0d req %0d status %0d with nvme_status %s", d.tag, d.reqid, d.status, st_str(ns)));
    end
    if (p == null) return;
    if (p.md) pi_cover_done(d, p);
    if (d.status == DoneAborted && ftl_aborted_fails && !p.cmd.dropped)
      fail($sformatf("be_done aborted for tag %0d req %0d of a command the FTL holds", d.tag, d.reqid));
    if (d.status == DoneOk && p.md && p.exp_fail >= 0)
      fail($sformatf("be_done ok for tag %0d req %0d (blocks %0d to %0d, %s), block %0d should fail with %s",
                     d.tag, d.reqid, p.k0, p.k0 + p.nblk - 1, fmt_str(p.cmd.pi.fmt), p.k0 + p.exp_fail,
                     st_str(st(SctMediaError, p.exp_sc))));
    if (d.status != DoneXferErr || !PiEn) return;
    if (ns == 0) begin
      fail($sformatf("be_done transfer error for tag %0d req %0d without an NVMe status", d.tag, d.reqid));
      return;
    end
    h = p.cmd.host;
    if (h == null) return;
    ok = 0;
    foreach (h.ok_status[i]) if (h.ok_status[i] == ns && ns != StOk) ok = 1;
    if (h.pi_aware) begin
      ok = 0;
      foreach (p.cmd.pieces[i])
        if (p.cmd.pieces[i].md && p.cmd.pieces[i].exp_fail >= 0 && ns == st(SctMediaError, p.cmd.pieces[i].exp_sc))
          ok = 1;
      if (h.data_err_ok && ns == st(SctGeneric, ScDataXferError)) ok = 1;
      foreach (h.xfer_ok[i]) if (h.xfer_ok[i] == ns) ok = 1;
    end
    if (!ok) begin
      string want;
      want = "";
      if (p.md && p.exp_fail >= 0) want = $sformatf(", its block %0d fails with %s", p.k0 + p.exp_fail,
                                                       st_str(st(SctMediaError, p.exp_sc)));
      fail($sformatf("be_done transfer error for SQ %0d CID %0d opcode %h req %0d (offset %0d length %0d, be_cmd fmt %s) with %s%s",
                     h.sqid, h.cid, h.opcode(), d.reqid, p.offset, p.length, fmt_str(p.cmd.fmt), st_str(ns), want));
    end
    if (h.pi_aware && !h.err_recorded) begin
      h.err_recorded = 1;
      h.ok_status.delete();
      h.ok_status.push_back(ns);
    end
  endfunction

  // Cover samples of a request with metadata as it ends
  function automatic void pi_cover_done(hn_be_done_t d, ftl_piece p);
    tb_pi_cov_t c;
    tb_pi pi;
    pi = p.cmd.pi;
    c = pi_cov_blank(PiCovReq);
    c.fmt = pi.fmt;
    c.pract = pi.pract;
    c.prchk = pi.prchk;
    c.to_host = pi.to_host;
    c.split = p.cmd.offs.size() > 1;
    c.xfer_md = pi.xfer_md;
    if (d.status == DoneOk) begin
      pi_cover(c);
      cover_hit($sformatf("pi_req_%s_%s_%s", pi.ext ? "extended" : "separate", pi.xfer_md ? "md" : "stripped",
                          pi.to_host ? "read" : "write"));
    end
    if (d.status == DoneXferErr && p.exp_fail >= 0 && d.nvme_status == st(SctMediaError, p.exp_sc)) begin
      c.kind = PiCovErr;
      c.sc = p.exp_sc;
      c.pos = (p.exp_fail == 0) ? 0 : (p.exp_fail == p.nblk - 1) ? 2 : 1;
      pi_cover(c);
      cover_hit($sformatf("pi_fail_%02h_%s", p.exp_sc, (c.pos == 0) ? "first" : (c.pos == 2) ? "last" : "middle"));
      cover_hit($sformatf("pi_fail_%s_%s", c.to_host ? "read" : "write", c.split ? "split" : "single"));
    end
    if (!pi.checks() || (d.status != DoneOk && d.status != DoneXferErr)) return;
    for (int unsigned j = 0; j < p.nblk; j++) begin
      int unsigned k;
      k = p.k0 + j;
      if (p.exp_fail >= 0 && j > p.exp_fail) break;
      c.kind = PiCovEscape;
      c.esc = 0;
      if (pi.escaped(k) != 0 && pi.fault.exists(k)) c.esc = pi.pit;
      else if (pi.pit == 3 && pi.escape.exists(k) && pi.escape[k] == PiEscApp) c.esc = 4;
      if (c.esc != 0) begin
        pi_cover(c);
        cover_hit($sformatf("pi_escape_%0d", c.esc));
      end
    end
  endfunction

  // The slot goes to the next waiting piece, and the command may move on
  function automatic void piece_end(ftl_piece p);
    p.state = PieceOver;
    give_space(p);
    ->slot_ev;
    if (p.counted) begin
      p.cmd.running--;
      kick_q.push_back(p.cmd);
    end
    ->piece_ev;
  endfunction

  // ---------------------------------------------------------------------------
  // ONE CYCLE OF THE MODEL
  // ---------------------------------------------------------------------------
  function automatic void step_model();
    ftl_piece still[$];
    ftl_cmd waiting[$];
    longint unsigned t;

    // Start latency counted from the cycle after be_cmd
    while (start_q.size() != 0) at_cycle(start_q.pop_front(), 1 + (ftl_fast ? 0 : urange(0, ftl_lat_max)));

    // Flush SQ from the cycle after be_ctl: ACK once the SQ has no command left at the FTL
    foreach (flushes[i]) begin
      bit open;
      open = 0;
      foreach (held[tag]) if (held[tag].sqid == flushes[i].sqid && !held[tag].completed) open = 1;
      if (!open) begin
        push_ack(CtlFlushSq, flushes[i].sqid);
        flushes[i].acked = 1;
      end
    end
    for (int i = flushes.size() - 1; i >= 0; i--) if (flushes[i].acked) flushes.delete(i);
    while (flush_q.size() != 0) begin
      ftl_flush fl;
      fl = new();
      fl.sqid = flush_q.pop_front();
      flushes.push_back(fl);
    end

    // Timers due
    while (timer.first(t) && t <= cycle) begin
      ftl_cmd due[$];
      due = timer[t];
      timer.delete(t);
      foreach (due[i]) kick_q.push_back(due[i]);
    end

    // be_done and buffer accesses that finished
    while (done_q.size() != 0) piece_done(done_q.pop_front());
    foreach (buf_pieces[i]) begin
      ftl_piece p;
      p = buf_pieces[i];
      if (!p.last_req.done) still.push_back(p);
      else if (p.state == PieceFill) piece_send(p);
      else begin
        piece_check(p);
        piece_end(p);
      end
    end
    buf_pieces = still;

    // Free space to waiting pieces, in order
    while (slot_wait.size() != 0 && space_free_for(slot_wait[0])) piece_start(slot_wait.pop_front());

    // COMPLETEs a test placed at this cycle
    begin
      int due[$];
      foreach (complete_at[tag]) if (complete_at[tag] <= cycle) due.push_back(tag);
      foreach (due[i]) begin
        complete_at.delete(due[i]);
        manual_complete(due[i]);
      end
    end

    // Commands held by ftl_hold
    foreach (hold_q[i]) begin
      ftl_cmd f;
      f = hold_q[i];
      if (f.epoch != epoch || f.state == CmdOver) continue;
      if (f.dropped || f.aborted || !ftl_hold) begin
        f.in_hold = 0;
        kick_q.push_back(f);
      end else waiting.push_back(f);
    end
    hold_q = waiting;

    while (kick_q.size() != 0) cmd_step(kick_q.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // BLOCKING CALLS FOR TESTS
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic buf_access(tb_buf_req r);
    buf_q.push_back(r);
    while (!r.done) @(posedge clk_i);
  endtask

  // Runs a command record through the model and returns when it has completed or ended
  task automatic run_cmd(ftl_cmd f);
    f.epoch = epoch;
    f.state = CmdStart;
    start_q.push_back(f);
    while (f.state != CmdOver && f.epoch == epoch) @(posedge clk_i);
  endtask

  // One DATA request outside the command's own split
  task automatic run_piece(ftl_cmd f, int unsigned offset, int unsigned length, int reqid, output bit ok);
    ftl_piece p;
    p = new();
    p.cmd = f;
    p.offset = offset;
    p.length = length;
    p.reqid = reqid;
    piece_start(p);
    while (p.state != PieceOver && f.epoch == epoch) @(posedge clk_i);
    ok = p.ok;
  endtask

  // Flush SQ as if CtlFlushSq had been taken, returning once its ACK is queued
  task automatic flush_sq(int sqid);
    ftl_flush fl;
    int my_epoch;
    my_epoch = epoch;
    fl = new();
    fl.sqid = sqid;
    flushes.push_back(fl);
    while (my_epoch == epoch && !fl.acked) @(posedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // TEST HOOKS
  // ---------------------------------------------------------------------------
  // Queues a response that the model would never build, such as an unknown kind
  function automatic void inject_rsp(hn_be_rsp_t r);
    rsp_q.push_back(r);
  endfunction

  // A DATA request built by a test gets its be_done checked like the model's own
  function automatic void expect_done(int tag, int gen, int reqid);
    done_seen[done_key(tag, gen, reqid)] = -1;
  endfunction

  // COMPLETE of a command whose DATA requests the test sent itself
  function automatic void manual_complete(int tag);
    ftl_cmd f;
    if (!held.exists(tag)) begin
      fail($sformatf("ftl: no command held with tag %0d", tag));
      return;
    end
    f = held[tag];
    f.state = CmdOver;
    complete(f);
  endfunction

  // COMPLETE of a command left to the test, queued on be_rsp at the given cycle
  function automatic void complete_at_cycle(int tag, longint unsigned at);
    complete_taken.delete(tag);
    complete_at[tag] = at;
  endfunction

  // Tag and generation the FTL holds a host command under
  function automatic bit tag_of(tb_cmd h, output int tag, output int gen);
    tag = -1;
    gen = 0;
    foreach (held[t]) begin
      if (held[t].host == h) begin
        tag = t;
        gen = held[t].gen;
        return 1;
      end
    end
    return 0;
  endfunction

  // Requests with metadata waiting for their be_done, by direction
  function automatic int unsigned open_md(bit to_host);
    int unsigned n;
    n = 0;
    foreach (data_open[k]) if (data_open[k].md && data_open[k].cmd.to_host == to_host) n++;
    return n;
  endfunction

  // DATA requests taken on be_rsp whose be_done has not been taken
  function automatic int unsigned open_requests();
    int unsigned n;
    n = 0;
    foreach (done_seen[k]) if (done_seen[k] == -1) n++;
    return n;
  endfunction

  // Status of that be_done, or -1 while it is open
  function automatic int done_status(int tag, int gen, int reqid);
    if (!done_seen.exists(done_key(tag, gen, reqid))) return -2;
    return done_seen[done_key(tag, gen, reqid)];
  endfunction

  // ---------------------------------------------------------------------------
  // PROTOCOL
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(be_cmd_stable, cmd_valid_i, cmd_ready_o, cmd_i)
  `HN_ASSERT_STABLE(be_done_stable, done_valid_i, done_ready_o, done_i)
  `HN_ASSERT_STABLE(be_ctl_stable, ctl_valid_i, ctl_ready_o, ctl_i)
  `HN_ASSERT_KNOWN(be_cmd_valid_known, cmd_valid_i)
  `HN_ASSERT_KNOWN(be_done_valid_known, done_valid_i)
  `HN_ASSERT_KNOWN(be_ctl_valid_known, ctl_valid_i)
  `HN_ASSERT_KNOWN(be_buf_rsp_valid_known, buf_rsp_valid_i)

endmodule
