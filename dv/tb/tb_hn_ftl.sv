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
  // HELD COMMANDS
  // ---------------------------------------------------------------------------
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

  // Command and flush processes are forked here, which keeps forks out of the channel block
  ftl_cmd start_q[$];
  int flush_q[$];

  // Waiting processes sleep on these instead of waking every cycle, which matters with
  // thousands of commands open.
  event done_ev;
  event slot_ev;
  event piece_ev;

  function automatic int done_key(int tag, int gen, int reqid);
    return (tag << 12) | (gen << 8) | reqid;
  endfunction

  function automatic void reset_state();
    held.delete();
    rsp_q.delete();
    done_seen.delete();
    free_slots.delete();
    for (int i = 0; i < FtlSlots; i++) free_slots.push_back(i);
    last_slot.delete();
    start_q.delete();
    flush_q.delete();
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
  // CHANNEL DRIVERS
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
        if (rsp_q[0].kind == RspComplete) complete_cycle = cycle;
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
        if (!done_seen.exists(k) || done_seen[k] != -1)
          fail($sformatf("be_done for tag %0d gen %0d req %0d that is not open", done_i.tag, done_i.gen,
                         done_i.reqid));
        else begin
          done_seen[k] = done_i.status;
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
    end
  end

  initial begin
    forever begin
      @(posedge clk_i);
      while (start_q.size() != 0) begin
        automatic ftl_cmd f = start_q.pop_front();
        fork
          run_cmd(f);
        join_none
      end
      while (flush_q.size() != 0) begin
        automatic int sqid = flush_q.pop_front();
        fork
          flush_sq(sqid);
        join_none
      end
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
  // COMMANDS
  // ---------------------------------------------------------------------------
  task automatic accept_cmd(hn_be_cmd_t c);
    ftl_cmd f;
    int key, sqid, cid;
    tb_cmd h;
    ftl_accepted++;
    sqid = c.sqid;
    cid = c.sqe[31:16];
    key = (sqid << 16) | cid;
    if (c.tag < NumAdminTags) fail($sformatf("be_cmd tag %0d from the admin range", c.tag));
    if (held.exists(c.tag)) fail($sformatf("be_cmd tag %0d already held", c.tag));
    if (!outstanding.exists(key)) begin
      fail($sformatf("be_cmd SQ %0d CID %0d was never submitted or already completed", sqid, cid));
    end else begin
      h = outstanding[key];
      h.at_ftl = 1;
      if (!h.fetched) fail($sformatf("be_cmd SQ %0d CID %0d before its fetch", sqid, cid));
      if (h.kind != KindIo) fail($sformatf("be_cmd SQ %0d CID %0d should not reach the FTL", sqid, cid));
      if (c.sqe != h.sqe) fail($sformatf("be_cmd SQ %0d CID %0d entry differs from the host's", sqid, cid));
      if (c.nvmset != (NvmSetEn ? sqs[sqid].nvmset : 0))
        fail($sformatf("be_cmd SQ %0d nvmset %0d", sqid, c.nvmset));
      if (last_slot.exists(sqid) && h.slot != (last_slot[sqid] + 1) % sqs[sqid].size)
        fail($sformatf("be_cmd SQ %0d slot %0d after slot %0d", sqid, h.slot, last_slot[sqid]));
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
    f.epoch = epoch;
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
        push_ack(c.kind, 0);
      end
      default: fail($sformatf("be_ctl kind %0d", c.kind));
    endcase
  endtask

  function automatic void push_ack(hn_ctl_kind_e kind, int sqid);
    hn_be_rsp_t r;
    r = '0;
    r.kind = RspAck;
    r.ack_kind = kind;
    r.ack_sqid = sqid;
    rsp_q.push_back(r);
  endfunction

  task automatic flush_sq(int sqid);
    int my_epoch;
    bit open;
    my_epoch = epoch;
    do begin
      open = 0;
      foreach (held[t]) if (held[t].sqid == sqid && !held[t].completed) open = 1;
      if (open) @(posedge clk_i);
    end while (open && my_epoch == epoch);
    if (my_epoch == epoch) push_ack(CtlFlushSq, sqid);
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic buf_access(tb_buf_req r);
    buf_q.push_back(r);
    while (!r.done) @(posedge clk_i);
  endtask

  // One DATA request: fill or check the buffer around it
  task automatic run_piece(ftl_cmd f, int unsigned offset, int unsigned length, int reqid, output bit ok);
    int slot, k;
    int unsigned buf_addr, first, last;
    hn_be_rsp_t r;
    longint unsigned seed;
    ok = 0;
    while (free_slots.size() == 0) @(slot_ev);
    slot = free_slots.pop_front();
    buf_addr = slot * SlotBytes + 4 * urange(0, (SlotBytes - length) / 4);
    if (ftl_fast) buf_addr = slot * SlotBytes;
    first = buf_addr / 32;
    last = (buf_addr + length - 1) / 32;
    seed = f.to_host ? seed_read(f.lba) : seed_write(f.lba);

    if (f.to_host && !ftl_fast) begin
      for (int unsigned l = first; l <= last; l++) begin
        tb_buf_req b;
        b = new();
        b.we = 1;
        b.line = l;
        b.den = '0;
        b.wdata = '0;
        for (int d = 0; d < 8; d++) begin
          int unsigned a;
          a = l * 32 + d * 4;
          if (a >= buf_addr && a < buf_addr + length) begin
            b.den[d] = 1;
            for (int i = 0; i < 4; i++) b.wdata[8*(4*d+i)+:8] = pat_byte(seed, offset + a + i - buf_addr);
          end
        end
        buf_access(b);
      end
    end

    r = '0;
    r.kind = RspData;
    r.tag = f.tag;
    r.gen = f.gen;
    r.reqid = reqid;
    r.total = f.total;
    r.offset = offset;
    r.length = length;
    r.buf_addr = buf_addr;
    k = done_key(f.tag, f.gen, reqid);
    if (f.dropped || f.epoch != epoch) begin
      free_slots.push_back(slot);
      ->slot_ev;
      return;
    end
    done_seen[k] = -1;
    rsp_q.push_back(r);
    f.issued++;
    ->piece_ev;
    while (f.epoch == epoch && done_seen[k] == -1) @(done_ev);
    if (f.epoch != epoch) return;
    ok = done_seen[k] == DoneOk;
    if (done_seen[k] == DoneXferErr) cover_hit("done_xfer_err");
    if (done_seen[k] == DoneAborted) cover_hit("done_aborted");
    if (done_seen[k] == DoneReject) fail($sformatf("be_done reject for tag %0d", f.tag));
    if (done_seen[k] == DoneAborted && !f.dropped)
      note($sformatf("ftl: tag %0d req %0d aborted", f.tag, reqid));
    done_seen.delete(k);

    if (ok && !f.to_host && !ftl_fast && !f.dropped) begin
      for (int unsigned l = first; l <= last; l++) begin
        tb_buf_req b;
        b = new();
        b.we = 0;
        b.line = l;
        buf_access(b);
        for (int unsigned a = l * 32; a < l * 32 + 32; a++) begin
          byte unsigned want;
          if (a < buf_addr || a >= buf_addr + length) continue;
          want = pat_byte(seed, offset + a - buf_addr);
          if (b.rdata[8*(a%32)+:8] != want) begin
            fail($sformatf("ftl: write data of tag %0d byte %0d is %h, host wrote %h", f.tag, offset + a - buf_addr,
                           b.rdata[8*(a%32)+:8], want));
            break;
          end
        end
      end
    end
    free_slots.push_back(slot);
    ->slot_ev;
  endtask

  task automatic run_cmd(ftl_cmd f);
    int unsigned offs[$], lens[$];
    int unsigned at, n, running;
    hn_be_rsp_t r;
    logic [31:0] cdw13;

    if (!ftl_fast) wait_cycles(urange(0, ftl_lat_max));

    // Split into pieces of random size, issued in random order
    at = 0;
    while (at < f.total) begin
      n = 4 * urange(1, ftl_piece_max / 4);
      if (n < f.total / 128) n = ((f.total / 128) + 3) & ~3;
      if (ftl_fast || chance(30)) n = ftl_piece_max - (at % ftl_piece_max);
      if (n > f.total - at) n = f.total - at;
      offs.push_back(at);
      lens.push_back(n);
      at += n;
    end
    if (!ftl_fast) begin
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
    end

    running = 0;
    foreach (offs[i]) begin
      automatic int unsigned o = offs[i];
      automatic int unsigned l = lens[i];
      automatic int id = i;
      if (f.dropped || f.epoch != epoch) break;
      while (running >= 4) @(piece_ev);
      running++;
      fork
        begin
          bit ok;
          run_piece(f, o, l, id, ok);
          running--;
          ->piece_ev;
        end
      join_none
      if (!ftl_fast && chance(30)) wait_cycles(urange(1, 10));
    end
    while (running != 0 && f.epoch == epoch && !(ftl_complete_early && f.issued == offs.size())) @(piece_ev);
    if (!ftl_fast) wait_cycles(urange(0, ftl_lat_max / 2));
    while (ftl_hold && !f.aborted && f.epoch == epoch && !f.dropped) @(posedge clk_i);
    if (f.dropped || f.epoch != epoch) return;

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
    rsp_q.push_back(r);
  endtask

  // ---------------------------------------------------------------------------
  // TEST HOOKS
  // ---------------------------------------------------------------------------
  // Queues a response that the model would never build, such as an unknown kind
  function automatic void inject_rsp(hn_be_rsp_t r);
    rsp_q.push_back(r);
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
