module tb_hn_fw
  import hn_pkg::*;
  import tb_hn_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [ApbAddrW-1:0] paddr_o,
    output logic [ApbDataW-1:0] pwdata_o,
    output logic [3:0]          pstrb_o,
    input  logic [ApbDataW-1:0] prdata_i,
    input  logic                pready_i,
    input  logic                pslverr_i,
    input  logic                irq_i
);

`include "hn_assert.svh"

  int epoch;
  int loop_epoch;  // epoch at the start of the main loop's pass
  int unsigned mbx_served;
  logic [31:0] aer_tags[$];

  initial begin
    psel_o = 0;
    penable_o = 0;
    pwrite_o = 0;
    paddr_o = 0;
    pwdata_o = 0;
    pstrb_o = 0;
  end

  // ---------------------------------------------------------------------------
  // APB ACCESSES
  // ---------------------------------------------------------------------------
  // One clocked driver owns the port and keeps psel high while accesses are waiting.
  class apb_req;
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic [31:0] rdata;
    bit err;
    bit done;
    longint unsigned done_cycle;
  endclass

  typedef enum int {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_state_e;

  apb_req apb_q[$];
  apb_req apb_cur;
  apb_state_e apb_state;
  event apb_kick;

  longint unsigned apb_done_cycle;  // cycle the last access of apb() completed

  // A pass of the main loop that a reset cut short makes no further accesses
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err, input bit from_loop, input logic [3:0] strb = 4'hF);
    apb_req r;
    int my_epoch;
    rdata = 0;
    err = 0;
    if (from_loop && (loop_epoch != epoch || !fw_run)) return;
    my_epoch = epoch;
    r = apb_push(write, addr, wdata, strb);
    ->apb_kick;
    while (!r.done && my_epoch == epoch) @(posedge clk_i);
    rdata = r.rdata;
    err = r.err;
    apb_done_cycle = r.done_cycle;
  endtask

  // Accesses queued back to back, each with its read data, error and completion cycle
  task automatic apb_batch(input bit write[$], input logic [11:0] addr[$], input logic [31:0] wdata[$],
                           output logic [31:0] rdata[$], output bit err[$], output longint unsigned done_cycle[$]);
    apb_req r[$];
    int my_epoch;
    my_epoch = epoch;
    foreach (addr[i]) r.push_back(apb_push(write[i], addr[i], wdata[i]));
    ->apb_kick;
    while (!r[r.size()-1].done && my_epoch == epoch) @(posedge clk_i);
    rdata.delete();
    err.delete();
    done_cycle.delete();
    foreach (r[i]) begin
      rdata.push_back(r[i].rdata);
      err.push_back(r[i].err);
      done_cycle.push_back(r[i].done_cycle);
    end
  endtask

  function automatic apb_req apb_push(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb = 4'hF);
    apb_req r;
    r = new();
    r.write = write;
    r.addr = addr;
    r.wdata = wdata;
    r.strb = strb;
    apb_q.push_back(r);
    return r;
  endfunction

  function automatic void apb_start();
    apb_cur = apb_q.pop_front();
    psel_o <= 1;
    penable_o <= 0;
    pwrite_o <= apb_cur.write;
    paddr_o <= apb_cur.addr;
    pwdata_o <= apb_cur.wdata;
    pstrb_o <= apb_cur.write ? apb_cur.strb : 4'h0;
    apb_state = ApbSetup;
  endfunction

  function automatic void apb_step();
    case (apb_state)
      ApbIdle: if (apb_q.size() != 0) apb_start();
      ApbSetup: begin
        penable_o <= 1;
        apb_state = ApbAccess;
      end
      default: begin
        if (pready_i) begin
          apb_cur.rdata = prdata_i;
          apb_cur.err = pslverr_i;
          apb_cur.done = 1;
          apb_cur.done_cycle = cycle;
          apb_state = ApbIdle;
          if (apb_q.size() != 0) apb_start();
          else begin
            psel_o <= 0;
            penable_o <= 0;
          end
        end
      end
    endcase
  endfunction

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit from_loop = 1);
    bit err;
    apb(0, addr, 0, data, err, from_loop);
    if (err) fail($sformatf("fw: APB read of %h got pslverr", addr));
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit from_loop = 1);
    logic [31:0] unused;
    bit err;
    apb(1, addr, data, unused, err, from_loop);
    if (err) fail($sformatf("fw: APB write of %h got pslverr", addr));
  endtask

  // Namespace format table, as Format NVM and Namespace Management leave it
  task automatic ns_fmt_write(input int nsid, input logic [31:0] wdata, input logic [3:0] strb, output bit err);
    logic [31:0] unused;
    apb(1, 12'(ApbNsFmtBase + 4 * (nsid - 1)), wdata, unused, err, 0, strb);
  endtask

  task automatic ns_fmt_read(input int nsid, output logic [31:0] rdata, output bit err);
    apb(0, 12'(ApbNsFmtBase + 4 * (nsid - 1)), 0, rdata, err, 0);
  endtask

  // ---------------------------------------------------------------------------
  // MAIN LOOP
  // ---------------------------------------------------------------------------
  // The loop is a clocked state machine. Each state issues a batch of APB accesses and the
  // next state runs once the last of them is done, so each pass reads the same registers in
  // the same order as firmware would.
  typedef enum int {
    FwWait,  // gap between passes
    FwIrq,  // IRQ status read
    FwRst,  // reset status read
    FwRstAck,
    FwEvtStatus,
    FwEvtItems,
    FwMbxStatus,
    FwMbxEntry,
    FwIdentBuf,  // Identify data into the buffer
    FwDataSent,  // DATA request written, done status read
    FwDataPoll,  // waiting before the next done status read
    FwDataPop,
    FwComplete
  } fw_state_e;

  // Mailbox command being served, with its DATA requests
  class fw_cmd;
    logic [15:0] tag;
    logic [3:0] gen;
    logic [511:0] sqe;
    int unsigned offset[$];
    int unsigned length[$];
    int unsigned buf_addr[$];
    int reqid[$];
    int status[$];
    int unsigned next;  // DATA request in progress
  endclass

  fw_state_e fw_state;
  apb_req fw_ops[$];  // accesses of the current state
  longint unsigned fw_wake;
  logic [31:0] fw_irq;
  fw_cmd fw_cur;
  tb_buf_req fw_buf_last;
  bit in_reset;
  bit fw_acked_pass;  // this pass acknowledged a reset event

  function automatic void fw_rd(logic [11:0] addr);
    fw_ops.push_back(apb_push(0, addr, 0));
  endfunction

  function automatic void fw_wr(logic [11:0] addr, logic [31:0] data);
    fw_ops.push_back(apb_push(1, addr, data));
  endfunction

  // Read data of the accesses just done, each checked for pslverr
  function automatic void fw_collect(output logic [31:0] data[$]);
    data.delete();
    foreach (fw_ops[i]) begin
      if (fw_ops[i].err)
        fail($sformatf("fw: APB %s of %h got pslverr", fw_ops[i].write ? "write" : "read", fw_ops[i].addr));
      data.push_back(fw_ops[i].rdata);
    end
    fw_ops.delete();
  endfunction

  function automatic void fw_pass_end();
    fw_acked_pass = 0;
    fw_wake = cycle + urange(2, 12) + 1;
    fw_state = FwWait;
  endfunction

  function automatic void fw_events();
    if (fw_irq[2]) begin
      fw_rd(ApbEvtStatus);
      fw_state = FwEvtStatus;
    end else fw_mailbox();
  endfunction

  function automatic void fw_mailbox();
    if (fw_irq[0] || fw_irq[1]) begin
      fw_rd(ApbMbxStatus);
      fw_state = FwMbxStatus;
    end else fw_pass_end();
  endfunction

  function automatic void fw_send_complete(fw_cmd c, logic [14:0] status);
    fw_wr(ApbRspTag, {12'h0, c.gen, c.tag});
    fw_wr(ApbRspDw0, 0);
    fw_wr(ApbRspDw1, 0);
    fw_wr(ApbRspStatus, {17'h0, status});
    fw_wr(ApbRspKind, 1);
    fw_state = FwComplete;
  endfunction

  function automatic void fw_send_data(fw_cmd c);
    int i;
    i = c.next;
    fw_wr(ApbRspTag, {12'h0, c.gen, c.tag});
    fw_wr(ApbRspTotal, 4096);
    fw_wr(ApbRspOffset, c.offset[i]);
    fw_wr(ApbRspLength, c.length[i]);
    fw_wr(ApbRspBuf, c.buf_addr[i]);
    fw_wr(ApbRspReqId, c.reqid[i]);
    fw_wr(ApbRspKind, 0);
    fw_rd(ApbDoneStatus);
    fw_state = FwDataSent;
  endfunction

  // Mailbox entry read: check it and start its service
  function automatic void fw_take_entry(logic [31:0] data[$]);
    logic [31:0] t;
    logic [511:0] sqe;
    logic [15:0] cid;
    logic [7:0] opc, fid;
    fw_cmd c;
    t = data[0];
    for (int i = 0; i < 16; i++) sqe[32*i+:32] = data[1+i];

    // The controller reset may empty the mailbox during the reads of the pass
    // that acknowledged it, and the words read from then on are zero. Such an
    // entry matches no submitted command and ends in zero words.
    if (fw_acked_pass && !(outstanding.exists(sqe[31:16]) && outstanding[sqe[31:16]].sqe == sqe)) begin
      int unsigned zero_from;
      zero_from = data.size();
      while (zero_from > 0 && data[zero_from-1] == '0) zero_from--;
      if (zero_from < data.size()) begin
        note($sformatf("fw: mailbox emptied by the controller reset after %0d of its reads", zero_from));
        fw_pass_end();
        return;
      end
    end
    mbx_served++;
    c = new();
    c.tag = t[15:0];
    c.gen = t[19:16];
    c.sqe = sqe;
    cid = sqe[31:16];
    opc = sqe[7:0];
    fid = sqe[32*10+:8];
    if (t[26:20] != 0) fail($sformatf("fw: mailbox SQID %0d", t[26:20]));
    if (int'(t[31:27]) != host_fn)
      fail($sformatf("fw: mailbox command of function %0d from the admin SQ of function %0d", t[31:27], host_fn));
    if (host_fn == 0 && c.tag >= NumAdminTags) fail($sformatf("fw: mailbox tag %0d outside the admin tags", c.tag));
    if (host_fn != 0 && (c.tag < AdminTagsPerFn * host_fn || c.tag >= AdminTagsPerFn * (host_fn + 1)))
      fail($sformatf("fw: mailbox tag %0d outside the admin tags of function %0d", c.tag, host_fn));
    if (!outstanding.exists(cid)) fail($sformatf("fw: mailbox command CID %0d was not submitted", cid));
    else if (outstanding[cid].sqe != sqe) fail($sformatf("fw: mailbox entry of CID %0d differs", cid));
    else if (outstanding[cid].kind inside {KindQm, KindDispatchFail, KindIo})
      fail($sformatf("fw: mailbox got opcode %h", opc));
    fw_cur = c;
    case (opc)
      AdmIdentify: begin
        int unsigned cns;
        cns = sqe[32*10+:8];
        for (int l = 0; l < 128; l++) begin
          tb_buf_req b;
          b = new();
          b.we = 1;
          b.line = FwBase / 32 + l;
          b.den = 8'hFF;
          for (int i = 0; i < 32; i++) b.wdata[8*i+:8] = identify_byte(cns, l * 32 + i);
          buf_q.push_back(b);
          fw_buf_last = b;
        end
        // Second half first, so the controller sees DATA requests out of order
        c.offset = '{2048, 0};
        c.length = '{2048, 2048};
        c.buf_addr = '{FwBase + 2048, FwBase};
        c.reqid = '{1, 0};
        fw_state = FwIdentBuf;
      end
      AdmAsyncEvent: begin
        aer_tags.push_back(t);
        fw_aer_held = aer_tags.size();
        fw_rd(ApbMbxStatus);
        fw_state = FwMbxStatus;
      end
      AdmSetFeatures: begin
        case (fid)
          FidArbitration: fw_wr(ApbArb, sqe[32*11+:32]);
          FidIntCoalescing: fw_wr(ApbCoalesce, sqe[32*11+:32]);
          FidIntVectorCfg: fw_wr(ApbVecCd, sqe[32*11+:32]);
          default: ;
        endcase
        fw_send_complete(c, 0);
      end
      AdmGetFeatures, AdmGetLogPage, AdmKeepAlive: fw_send_complete(c, 0);
      default: fw_send_complete(c, 15'(hn_status(SctGeneric, ScInvalidOpcode)));
    endcase
  endfunction

  // One state step, once every access of the state is done
  function automatic void fw_step();
    logic [31:0] data[$];
    logic [31:0] r;
    if (fw_state == FwWait) begin
      if (cycle < fw_wake || !fw_run) return;
      loop_epoch = epoch;
      while (fw_cfg_addr.size() != 0) fw_wr(fw_cfg_addr.pop_front(), fw_cfg_data.pop_front());
      fw_rd(ApbIrqStatus);
      fw_state = FwIrq;
      return;
    end
    if (fw_ops.size() != 0 && !fw_ops[$].done) return;
    if (fw_state == FwIdentBuf && !fw_buf_last.done) return;
    if (fw_state == FwDataPoll && cycle < fw_wake) return;
    fw_collect(data);
    if (data.size() != 0) r = data[$];

    // A pass that fw_run cleared stops at the next step
    if (!fw_run) begin
      fw_pass_end();
      return;
    end

    case (fw_state)
      FwIrq: begin
        fw_irq = r;
        if (fw_irq != 0) fw_wr(ApbIrqStatus, fw_irq);
        if (fw_ack_reset) begin
          fw_rd(ApbRstStatus);
          fw_state = FwRst;
        end else fw_events();
      end
      FwRst: begin
        if (r[0]) begin
          fw_rst_seen.push_back(r);
          fw_wr(ApbRstAck, 1);
          fw_state = FwRstAck;
        end else fw_events();
      end
      FwRstAck: begin
        fw_rst_acks++;
        fw_acked_pass = 1;
        aer_tags.delete();
        fw_aer_held = 0;
        fw_events();
      end
      FwEvtStatus: begin
        for (int i = 0; i < r[4:0]; i++) begin
          fw_rd(ApbEvtCode);
          fw_rd(ApbEvtArg);
          fw_wr(ApbEvtPop, 32'h8000_0000);
        end
        if (r[4:0] != 0) fw_state = FwEvtItems;
        else fw_mailbox();
      end
      FwEvtItems: begin
        for (int i = 0; i + 2 < data.size(); i += 3) begin
          evt_code.push_back(data[i][7:0]);
          evt_arg.push_back(data[i+1]);
          evt_fn.push_back(data[i][20:16]);
          if (!SriovEn && data[i][20:16] != 0) fail($sformatf("fw: event %h of function %0d in the boot build",
                                                             data[i][7:0], data[i][20:16]));
          note($sformatf("fw: event %h arg %h function %0d", data[i][7:0], data[i+1], data[i][20:16]));
        end
        fw_mailbox();
      end
      FwMbxStatus: begin
        if (r[3:0] > MbxDepth) fail($sformatf("fw: mailbox holds %0d", r[3:0]));
        if (r[3:0] == 0) fw_pass_end();
        else begin
          fw_rd(ApbMbxTag);
          for (int i = 0; i < 16; i++) fw_rd(ApbMbxSqe + 4 * i);
          fw_wr(ApbMbxPop, 1);
          fw_state = FwMbxEntry;
        end
      end
      FwMbxEntry: fw_take_entry(data);
      FwIdentBuf: fw_send_data(fw_cur);
      FwDataPoll: begin
        fw_rd(ApbDoneStatus);
        fw_state = FwDataSent;
      end
      FwDataSent: begin
        if (!r[31]) begin
          fw_wake = cycle + 4;
          fw_state = FwDataPoll;
        end else begin
          int i;
          i = fw_cur.next;
          if (r[26:16] != fw_cur.tag[10:0] || r[15:12] != fw_cur.gen || r[7:0] != fw_cur.reqid[i][7:0])
            fail($sformatf("fw: done queue head %h, expected tag %0d gen %0d req %0d", r, fw_cur.tag, fw_cur.gen,
                           fw_cur.reqid[i]));
          fw_cur.status.push_back(r[9:8]);
          fw_wr(ApbDonePop, 1);
          fw_state = FwDataPop;
        end
      end
      FwDataPop: begin
        fw_cur.next++;
        if (fw_cur.next < fw_cur.offset.size()) fw_send_data(fw_cur);
        else begin
          foreach (fw_cur.status[i])
            if (fw_cur.status[i] != DoneOk) note($sformatf("fw: Identify data ended %0d", fw_cur.status[i]));
          fw_send_complete(fw_cur, 0);
        end
      end
      FwComplete: begin
        fw_rd(ApbMbxStatus);
        fw_state = FwMbxStatus;
      end
      default: fw_pass_end();
    endcase
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Cleared once, as rst_ni falls. A request queued in the cycle rst_ni rises must
      // survive the last clock edge of the reset.
      if (!in_reset) begin
        epoch++;
        ns_fmt_reg.delete();
        aer_tags.delete();
        apb_q.delete();
        apb_cur = null;
        apb_state = ApbIdle;
        fw_ops.delete();
        fw_state = FwWait;
        fw_wake = 0;
      end
      in_reset = 1;
      psel_o <= 0;
      penable_o <= 0;
    end else begin
      in_reset = 0;
      fw_step();
      apb_step();
    end
  end

  // ---------------------------------------------------------------------------
  // PROTOCOL
  // ---------------------------------------------------------------------------
  `HN_ASSERT_KNOWN(apb_pready_known, pready_i)
  `HN_ASSERT_KNOWN(apb_irq_known, irq_i)

endmodule
