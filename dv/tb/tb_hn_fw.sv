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

  always @(negedge rst_ni) begin
    epoch++;
    aer_tags.delete();
    apb_q.delete();
    psel_o <= 0;
    penable_o <= 0;
  end

  // ---------------------------------------------------------------------------
  // APB ACCESSES
  // ---------------------------------------------------------------------------
  // One process drives the port and drops psel only when no access is waiting. Verilator
  // was seen to keep the earlier of two nonblocking writes of one signal in a time step,
  // so a task that ended one access and started the next lost psel.
  class apb_req;
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    bit err;
    bit done;
  endclass

  apb_req apb_q[$];
  event apb_kick;

  // A pass of the main loop that a reset cut short makes no further accesses
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err, input bit from_loop);
    apb_req r;
    int my_epoch;
    rdata = 0;
    err = 0;
    if (from_loop && (loop_epoch != epoch || !fw_run)) return;
    my_epoch = epoch;
    r = new();
    r.write = write;
    r.addr = addr;
    r.wdata = wdata;
    apb_q.push_back(r);
    ->apb_kick;
    while (!r.done && my_epoch == epoch) @(posedge clk_i);
    rdata = r.rdata;
    err = r.err;
  endtask

  initial begin
    apb_req r;
    int my_epoch;
    forever begin
      @(posedge clk_i or apb_kick);
      while (apb_q.size() != 0 && rst_ni) begin
        r = apb_q.pop_front();
        my_epoch = epoch;
        psel_o <= 1;
        penable_o <= 0;
        pwrite_o <= r.write;
        paddr_o <= r.addr;
        pwdata_o <= r.wdata;
        pstrb_o <= r.write ? 4'hF : 4'h0;
        @(posedge clk_i);
        penable_o <= 1;
        do @(posedge clk_i); while (!pready_i && my_epoch == epoch);
        r.rdata = prdata_i;
        r.err = pslverr_i;
        r.done = 1;
        if (my_epoch != epoch) break;
        if (apb_q.size() == 0) begin
          psel_o <= 0;
          penable_o <= 0;
        end
      end
    end
  end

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

  // ---------------------------------------------------------------------------
  // RESPONSES
  // ---------------------------------------------------------------------------
  task automatic send_complete(logic [15:0] tag, logic [3:0] gen, logic [14:0] status, logic [31:0] dw0);
    wr(ApbRspTag, {12'h0, gen, tag});
    wr(ApbRspDw0, dw0);
    wr(ApbRspDw1, 0);
    wr(ApbRspStatus, {17'h0, status});
    wr(ApbRspKind, 1);
  endtask

  task automatic send_data(logic [15:0] tag, logic [3:0] gen, int unsigned total, int unsigned offset,
                           int unsigned length, int unsigned buf_addr, int reqid, output int status);
    logic [31:0] d;
    int my_epoch;
    my_epoch = epoch;
    wr(ApbRspTag, {12'h0, gen, tag});
    wr(ApbRspTotal, total);
    wr(ApbRspOffset, offset);
    wr(ApbRspLength, length);
    wr(ApbRspBuf, buf_addr);
    wr(ApbRspReqId, reqid);
    wr(ApbRspKind, 0);
    status = -1;
    while (my_epoch == epoch) begin
      rd(ApbDoneStatus, d);
      if (d[31]) begin
        if (d[26:16] != tag[10:0] || d[15:12] != gen || d[7:0] != reqid[7:0])
          fail($sformatf("fw: done queue head %h, expected tag %0d gen %0d req %0d", d, tag, gen, reqid));
        status = d[9:8];
        wr(ApbDonePop, 1);
        break;
      end
      repeat (4) @(posedge clk_i);
    end
  endtask

  task automatic buf_write_line(int unsigned l, logic [255:0] data);
    tb_buf_req b;
    b = new();
    b.we = 1;
    b.line = l;
    b.wdata = data;
    b.den = 8'hFF;
    buf_q.push_back(b);
    while (!b.done) @(posedge clk_i);
  endtask

  task automatic serve_identify(logic [15:0] tag, logic [3:0] gen, logic [511:0] sqe);
    int unsigned cns;
    int status, status2;
    cns = sqe[32*10+:8];
    for (int l = 0; l < 128; l++) begin
      logic [255:0] d;
      for (int b = 0; b < 32; b++) d[8*b+:8] = identify_byte(cns, l * 32 + b);
      buf_write_line(FwBase / 32 + l, d);
    end
    send_data(tag, gen, 4096, 2048, 2048, FwBase + 2048, 1, status2);
    send_data(tag, gen, 4096, 0, 2048, FwBase, 0, status);
    if (status != DoneOk || status2 != DoneOk) note($sformatf("fw: Identify data ended %0d %0d", status, status2));
    send_complete(tag, gen, 0, 0);
  endtask

  task automatic serve_mailbox();
    logic [31:0] t, d, cnt;
    logic [511:0] sqe;
    logic [15:0] tag, cid;
    logic [3:0] gen;
    logic [7:0] opc, fid;
    rd(ApbMbxStatus, cnt);
    if (cnt[3:0] > MbxDepth) fail($sformatf("fw: mailbox holds %0d", cnt[3:0]));
    if (cnt[3:0] == 0) return;
    rd(ApbMbxTag, t);
    for (int i = 0; i < 16; i++) begin
      rd(ApbMbxSqe + 4 * i, d);
      sqe[32*i+:32] = d;
    end
    wr(ApbMbxPop, 1);
    mbx_served++;
    tag = t[15:0];
    gen = t[19:16];
    cid = sqe[31:16];
    opc = sqe[7:0];
    fid = sqe[32*10+:8];
    if (t[31:20] != 0) fail($sformatf("fw: mailbox SQID %0d", t[31:20]));
    if (tag >= NumAdminTags) fail($sformatf("fw: mailbox tag %0d outside the admin tags", tag));
    if (!outstanding.exists(cid)) fail($sformatf("fw: mailbox command CID %0d was not submitted", cid));
    else if (outstanding[cid].sqe != sqe) fail($sformatf("fw: mailbox entry of CID %0d differs", cid));
    else if (outstanding[cid].kind inside {KindQm, KindDispatchFail, KindIo})
      fail($sformatf("fw: mailbox got opcode %h", opc));
    case (opc)
      AdmIdentify: serve_identify(tag, gen, sqe);
      AdmAsyncEvent: begin
        aer_tags.push_back(t);
        fw_aer_held = aer_tags.size();
      end
      AdmSetFeatures: begin
        case (fid)
          FidArbitration: wr(ApbArb, sqe[32*11+:32]);
          FidIntCoalescing: wr(ApbCoalesce, sqe[32*11+:32]);
          FidIntVectorCfg: wr(ApbVecCd, sqe[32*11+:32]);
          default: ;
        endcase
        send_complete(tag, gen, 0, 0);
      end
      AdmGetFeatures, AdmGetLogPage, AdmKeepAlive: send_complete(tag, gen, 0, 0);
      default: send_complete(tag, gen, 15'(hn_status(SctGeneric, ScInvalidOpcode)), 0);
    endcase
  endtask

  task automatic serve_events();
    logic [31:0] s, c, a;
    rd(ApbEvtStatus, s);
    for (int i = 0; i < s[4:0]; i++) begin
      rd(ApbEvtCode, c);
      rd(ApbEvtArg, a);
      wr(ApbEvtPop, 32'h8000_0000);
      evt_code.push_back(c[7:0]);
      evt_arg.push_back(a);
      note($sformatf("fw: event %h arg %h", c[7:0], a));
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN LOOP
  // ---------------------------------------------------------------------------
  initial begin
    logic [31:0] irq, r;
    forever begin
      @(posedge clk_i);
      if (!rst_ni || !fw_run) continue;
      loop_epoch = epoch;
      while (fw_cfg_addr.size() != 0) wr(fw_cfg_addr.pop_front(), fw_cfg_data.pop_front());
      rd(ApbIrqStatus, irq);
      if (irq != 0) wr(ApbIrqStatus, irq);
      if (fw_ack_reset) begin
        rd(ApbRstStatus, r);
        if (r[0]) begin
          wr(ApbRstAck, 1);
          fw_rst_acks++;
          aer_tags.delete();
          fw_aer_held = 0;
        end
      end
      if (irq[2]) serve_events();
      if (irq[0] || irq[1]) begin
        logic [31:0] cnt;
        do begin
          serve_mailbox();
          rd(ApbMbxStatus, cnt);
        end while (cnt[3:0] != 0 && fw_run);
      end
      repeat (urange(2, 12)) @(posedge clk_i);
    end
  end

  // ---------------------------------------------------------------------------
  // PROTOCOL
  // ---------------------------------------------------------------------------
  `HN_ASSERT_KNOWN(apb_pready_known, pready_i)
  `HN_ASSERT_KNOWN(apb_irq_known, irq_i)

endmodule
