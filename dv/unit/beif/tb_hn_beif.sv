// Self-checking testbench of the backend interface: firmware APB side, be_cmd and be_done.
`timescale 1ns / 1ps

module tb_hn_beif;
  import hn_pkg::*;

  localparam int unsigned Responses = 400;
  localparam longint unsigned Watchdog = 500000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned errors = 0;

  function automatic void fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  hn_ctrl_t ctrl = '0;
  logic be_cmd_valid;
  hn_be_cmd_t be_cmd;
  logic be_rsp_ready;
  logic be_done_valid;
  logic be_done_ready = 1'b1;
  hn_be_done_t be_done;
  logic be_ctl_valid;
  hn_be_ctl_t be_ctl;
  logic be_buf_req_ready;
  logic be_buf_rsp_valid;
  hn_buf_rsp_t be_buf_rsp;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic fw_irq;

  logic cmd_valid = 1'b0;
  hn_be_cmd_t cmd = '0;
  logic cmd_ready;
  logic cmd_drained;
  logic mbx_valid = 1'b0;
  logic mbx_ready;
  hn_be_cmd_t mbx = '0;

  logic data_valid;
  logic data_ready = 1'b1;
  hn_data_req_t data;
  logic complete_valid;
  logic complete_ready = 1'b1;
  hn_complete_t complete;
  logic complete_fw;
  logic done_valid = 1'b0;
  logic done_ready;
  hn_be_done_t done = '0;
  logic done_fw = 1'b0;

  logic qm_ctl_ready;
  logic rst_ctl_ready;
  logic ack_valid;
  hn_be_rsp_t ack;
  logic buf_req_valid;
  hn_buf_req_t buf_req;

  logic [NumEvtSrc-1:0] evt_valid = '0;
  logic [NumEvtSrc-1:0] evt_ready;
  hn_event_t [NumEvtSrc-1:0] evt = '0;
  hn_fw_cfg_t fw_cfg;
  hn_ns_fmt_t [NumNsFormats-1:0] ns_fmt;
  logic vec_cfg_valid;
  hn_vec_cfg_t vec_cfg;
  logic fw_rst_event = 1'b0;
  logic fw_rst_ack;
  logic fatal;
  logic idle;

  logic be_rsp_valid = 1'b0;
  hn_be_rsp_t be_rsp = '0;

  hn_beif u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ctrl_i            (ctrl),
      .be_cmd_valid_o    (be_cmd_valid),
      .be_cmd_ready_i    (1'b1),
      .be_cmd_o          (be_cmd),
      .be_rsp_valid_i    (be_rsp_valid),
      .be_rsp_ready_o    (be_rsp_ready),
      .be_rsp_i          (be_rsp),
      .be_done_valid_o   (be_done_valid),
      .be_done_ready_i   (be_done_ready),
      .be_done_o         (be_done),
      .be_ctl_valid_o    (be_ctl_valid),
      .be_ctl_ready_i    (1'b1),
      .be_ctl_o          (be_ctl),
      .be_buf_req_valid_i(1'b0),
      .be_buf_req_ready_o(be_buf_req_ready),
      .be_buf_req_i      ('0),
      .be_buf_rsp_valid_o(be_buf_rsp_valid),
      .be_buf_rsp_o      (be_buf_rsp),
      .fw_apb_psel_i     (psel),
      .fw_apb_penable_i  (penable),
      .fw_apb_pwrite_i   (pwrite),
      .fw_apb_paddr_i    (paddr),
      .fw_apb_pwdata_i   (pwdata),
      .fw_apb_pstrb_i    (pstrb),
      .fw_apb_prdata_o   (prdata),
      .fw_apb_pready_o   (pready),
      .fw_apb_pslverr_o  (pslverr),
      .fw_irq_o          (fw_irq),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .cmd_drained_o     (cmd_drained),
      .rec_valid_i       (1'b0),
      .rec_i             ('0),
      .mbx_valid_i       (mbx_valid),
      .mbx_ready_o       (mbx_ready),
      .mbx_i             (mbx),
      .data_valid_o      (data_valid),
      .data_ready_i      (data_ready),
      .data_o            (data),
      .complete_valid_o  (complete_valid),
      .complete_ready_i  (complete_ready),
      .complete_o        (complete),
      .complete_fw_o     (complete_fw),
      .done_valid_i      (done_valid),
      .done_ready_o      (done_ready),
      .done_i            (done),
      .done_fw_i         (done_fw),
      .qm_ctl_valid_i    (1'b0),
      .qm_ctl_ready_o    (qm_ctl_ready),
      .qm_ctl_i          ('0),
      .rst_ctl_valid_i   (1'b0),
      .rst_ctl_ready_o   (rst_ctl_ready),
      .rst_ctl_i         ('0),
      .ack_valid_o       (ack_valid),
      .ack_o             (ack),
      .buf_req_valid_o   (buf_req_valid),
      .buf_req_ready_i   (1'b1),
      .buf_req_o         (buf_req),
      .buf_rsp_valid_i   (1'b0),
      .buf_rsp_i         ('0),
      .evt_valid_i       (evt_valid),
      .evt_ready_o       (evt_ready),
      .evt_i             (evt),
      .fw_cfg_o          (fw_cfg),
      .ns_fmt_o          (ns_fmt),
      .vec_cfg_valid_o   (vec_cfg_valid),
      .vec_cfg_o         (vec_cfg),
      .fw_rst_event_i    (fw_rst_event),
      .fw_rst_ack_o      (fw_rst_ack),
      .fatal_o           (fatal),
      .idle_o            (idle)
  );

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  int unsigned rst_acks = 0;
  hn_ns_fmt_t [NumNsFormats-1:0] ns_fmt_at_pready;  // table as the access completes

  task automatic apb(input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned waited = 0;
    // drive at the falling edge, check pready before the rising edge that completes
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      #0.5;
      if (pready) begin
        ns_fmt_at_pready = ns_fmt;
        break;
      end
      waited++;
      if (waited > 2000) $fatal(1, "APB access to %h got no pready", addr);
      @(negedge clk);
    end
    rdata = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_wr(input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                        input bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, wdata, 4'hF, rdata, err);
    if (err != expect_err) fail($sformatf("APB write %h: pslverr %0d", addr, err));
  endtask

  task automatic apb_rd(input logic [ApbAddrW-1:0] addr, output logic [31:0] rdata,
                        input bit expect_err = 1'b0);
    bit err;
    apb(1'b0, addr, '0, '0, rdata, err);
    if (err != expect_err) fail($sformatf("APB read %h: pslverr %0d", addr, err));
  endtask

  task automatic apb_expect(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] rdata;
    apb_rd(addr, rdata);
    if (rdata !== expected) fail($sformatf("%s: read %h, expected %h", what, rdata, expected));
  endtask

  always @(posedge clk) if (fw_rst_ack) rst_acks++;

  // ---------------------------------------------------------------------------
  // FTL SIDE
  // ---------------------------------------------------------------------------
  int unsigned fatal_pulses = 0;
  int unsigned acks_seen = 0;
  int unsigned ftl_done_seen = 0;

  always @(posedge clk) begin
    if (rst_n && fatal) fatal_pulses++;
    if (rst_n && ack_valid) acks_seen++;
    if (rst_n && be_done_valid) ftl_done_seen++;
  end

  // Back-to-back offers keep valid high, so no time step has two nonblocking
  // writes to it. Where two such writes of one variable fall in one time step,
  // the Verilator build commits them in the order of the statements in the
  // source, not the order they ran, and the offer was dropped.
  task automatic ftl_offer(input hn_be_rsp_t r);
    be_rsp_valid <= 1'b1;
    be_rsp <= r;
    @(posedge clk);
    while (!be_rsp_ready) @(posedge clk);
    if (!be_rsp_valid) fail("be_rsp offer withdrawn before it was taken");
  endtask

  task automatic ftl_idle();
    be_rsp_valid <= 1'b0;
  endtask

  task automatic ftl_send(input hn_be_rsp_t r);
    ftl_offer(r);
    ftl_idle();
  endtask

  // A tracker result leaves the tracker only in the cycle the FTL takes it from
  // be_done. Every other be_done is the aborted result of an FTL DATA request.
  hn_be_done_t ftl_dones[$];
  int unsigned trk_taken = 0;

  always @(posedge clk) begin
    if (rst_n && done_valid && !done_fw && done_ready) begin
      trk_taken++;
      if (!(be_done_valid && be_done_ready)) fail("tracker result taken while the FTL did not take be_done");
      else if (be_done !== done) fail($sformatf("be_done %p while the tracker's %p was taken", be_done, done));
    end
    if (rst_n && be_done_valid && be_done_ready) ftl_dones.push_back(be_done);
  end

  // One tracker result, held until taken. Results in a row go through
  // trk_offer and end with trk_idle, as for be_rsp above.
  task automatic trk_offer(input hn_be_done_t d);
    done_valid <= 1'b1;
    done_fw <= 1'b0;
    done <= d;
    @(posedge clk);
    while (!done_ready) @(posedge clk);
    if (!done_valid) fail("tracker result withdrawn before it was taken");
  endtask

  task automatic trk_idle();
    done_valid <= 1'b0;
  endtask

  task automatic trk_done(input hn_be_done_t d);
    trk_offer(d);
    trk_idle();
  endtask

  function automatic hn_be_done_t random_done();
    hn_be_done_t d;
    d.tag = TagW'($urandom());
    d.gen = 4'($urandom());
    d.reqid = 8'($urandom());
    d.status = hn_done_e'($urandom_range(1, 0));
    d.nvme_status = (PiEn && (d.status == DoneXferErr)) ? hn_status_t'(15'($urandom())) : '0;
    return d;
  endfunction

  // Argument of EvtProtocol for a response of kind 3: tag, generation and cause 7
  function automatic logic [31:0] bad_kind_arg(input hn_be_rsp_t r);
    return {4'd0, 4'd7, 4'd0, r.gen, 16'(r.tag)};
  endfunction

  // ---------------------------------------------------------------------------
  // TRACKER SIDE
  // ---------------------------------------------------------------------------
  // Ready low for stretches while stall is set
  bit stall = 1'b0;
  int unsigned data_left = 0;
  int unsigned cpl_left = 0;

  always @(posedge clk) begin
    if (!stall) begin
      data_ready <= 1'b1;
      complete_ready <= 1'b1;
    end else begin
      if (data_left == 0) begin
        data_ready <= !data_ready;
        data_left  <= $urandom_range(data_ready ? 40 : 6, 1);
      end else data_left <= data_left - 1;
      if (cpl_left == 0) begin
        complete_ready <= !complete_ready;
        cpl_left <= $urandom_range(complete_ready ? 40 : 6, 1);
      end else cpl_left <= cpl_left - 1;
    end
  end

  hn_data_req_t exp_data[$];
  hn_complete_t exp_cpl[$];
  int unsigned data_seen = 0;
  int unsigned cpl_seen = 0;

  always @(posedge clk) begin
    if (rst_n && data_valid && data_ready) begin
      if (!data.fw) fail("DATA to the tracker without fw");
      if (exp_data.size() == 0) fail("DATA to the tracker that firmware did not send");
      else begin
        if (data !== exp_data[0]) begin
          fail($sformatf("DATA to the tracker: got %p, expected %p", data, exp_data[0]));
        end
        void'(exp_data.pop_front());
      end
      data_seen++;
    end
    if (rst_n && complete_valid && complete_ready) begin
      if (!complete_fw) fail("COMPLETE to the tracker without fw");
      if (exp_cpl.size() == 0) fail("COMPLETE to the tracker that firmware did not send");
      else begin
        if (complete !== exp_cpl[0]) begin
          fail($sformatf("COMPLETE to the tracker: got %p, expected %p", complete, exp_cpl[0]));
        end
        void'(exp_cpl.pop_front());
      end
      cpl_seen++;
    end
  end

  // One firmware response through the response registers
  task automatic fw_response(input bit is_cpl);
    logic [TagW-1:0] tag = TagW'($urandom());
    logic [3:0] gen = 4'($urandom());
    logic [31:0] dw0 = $urandom();
    logic [31:0] dw1 = $urandom();
    logic [14:0] status = 15'($urandom());
    logic [18:0] total = 19'($urandom_range(65536, 1) * 4);
    logic [18:0] offset = 19'($urandom_range(1000, 0) * 4);
    logic [18:0] length = 19'($urandom_range(1000, 1) * 4);
    logic [15:0] buf_addr = 16'($urandom_range(16383, 0) * 4);
    logic [7:0] reqid = 8'($urandom());
    apb_wr(ApbRspTag, {12'd0, gen, 16'(tag)});
    if (is_cpl) begin
      apb_wr(ApbRspDw0, dw0);
      apb_wr(ApbRspDw1, dw1);
      apb_wr(ApbRspStatus, 32'(status));
      exp_cpl.push_back('{tag: tag, gen: gen, status: hn_status_t'(status), dw0: dw0, dw1: dw1});
    end else begin
      apb_wr(ApbRspTotal, 32'(total));
      apb_wr(ApbRspOffset, 32'(offset));
      apb_wr(ApbRspLength, 32'(length));
      apb_wr(ApbRspBuf, 32'(buf_addr));
      apb_wr(ApbRspReqId, 32'(reqid));
      exp_data.push_back('{
          tag: tag,
          gen: gen,
          reqid: reqid,
          fw: 1'b1,
          total: total,
          offset: offset,
          length: length,
          buf_addr: buf_addr
      });
    end
    apb_wr(ApbRspKind, {31'd0, is_cpl});
  endtask

  task automatic drain(input string what);
    int unsigned waited = 0;
    while (exp_data.size() != 0 || exp_cpl.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 500) begin
        fail($sformatf("%s: %0d DATA and %0d COMPLETE never reached the tracker", what,
                       exp_data.size(), exp_cpl.size()));
        exp_data.delete();
        exp_cpl.delete();
      end
    end
  endtask


  // ---------------------------------------------------------------------------
  // COMMANDS TO THE FTL
  // ---------------------------------------------------------------------------
  hn_be_cmd_t exp_cmd[$];
  int unsigned cmd_seen = 0;

  always @(posedge clk) begin
    if (rst_n && be_cmd_valid) begin
      cmd_seen++;
      if (exp_cmd.size() == 0) fail("be_cmd with no command sent");
      else begin
        if (be_cmd !== exp_cmd[0]) fail($sformatf("be_cmd %p, expected %p", be_cmd, exp_cmd[0]));
        void'(exp_cmd.pop_front());
      end
    end
  end

  // Commands with random formats pass to be_cmd whole and in order
  task automatic send_cmds(input int unsigned count);
    int unsigned waited = 0;
    for (int i = 0; i < count; i++) begin
      hn_be_cmd_t c;
      for (int d = 0; d < 16; d++) c.sqe[32*d+:32] = $urandom();
      c.tag = TagW'($urandom());
      c.gen = 4'($urandom());
      c.sqid = QidW'($urandom());
      c.nvmset = NvmSetW'($urandom());
      c.fmt = PiEn ? hn_ns_fmt_t'($urandom()) : '0;
      cmd_valid <= 1'b1;
      cmd <= c;
      @(posedge clk);
      while (!cmd_ready) @(posedge clk);
      exp_cmd.push_back(c);
    end
    cmd_valid <= 1'b0;
    while (exp_cmd.size() != 0) begin
      @(posedge clk);
      if (++waited > 100) begin
        fail($sformatf("%0d commands never reached be_cmd", exp_cmd.size()));
        exp_cmd.delete();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // NAMESPACE FORMAT TABLE
  // ---------------------------------------------------------------------------
  // The bench keeps each entry as the register word reads, and derives the exported
  // format from it. In the boot build every access is refused and nothing changes.
  localparam logic [31:0] NsFmtFields = 32'h0003_31F7;  // VALID, LBADS, MS, PIT, PIF, EXT

  logic [31:0] ns_model[NumNsFormats];
  int unsigned ns_refused = 0;
  int unsigned ns_taken = 0;

  function automatic hn_ns_fmt_t ns_expect(input logic [31:0] word);
    hn_ns_fmt_t f;
    f.valid = word[0];
    f.lbads = word[2:1];
    f.md_units = word[8:4];
    f.pi_type = word[13:12];
    f.pi_first = word[16];
    f.ext = word[17];
    return f;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // MS above 16, or a PI type without metadata, on the word the write makes
  function automatic bit ns_breaks_rules(input logic [31:0] word);
    return (word[8:4] > 5'd16) || ((word[13:12] != 2'd0) && (word[8:4] == 5'd0));
  endfunction

  function automatic logic [31:0] ns_addr(input int unsigned entry);
    return 32'(ApbNsFmtBase) + 32'(4 * entry);
  endfunction

  task automatic ns_check_all(input hn_ns_fmt_t [NumNsFormats-1:0] seen, input string what);
    for (int e = 0; e < NumNsFormats; e++) begin
      if (seen[e] !== ns_expect(ns_model[e])) begin
        fail($sformatf("%s: ns_fmt_o[%0d] %h, expected %h", what, e, seen[e], ns_expect(ns_model[e])));
      end
    end
  endtask

  // One write with strobes. The table seen as pready rises must already hold it.
  task automatic ns_write(input int unsigned entry, input logic [31:0] wdata, input logic [3:0] strb,
                          input string what);
    logic [31:0] unused_rdata;
    logic [31:0] merged;
    bit err;
    bit expect_err;
    merged = ((ns_model[entry] & ~strobe_mask(strb)) | (wdata & strobe_mask(strb))) & NsFmtFields;
    expect_err = !PiEn || ns_breaks_rules(merged);
    apb(1'b1, ApbAddrW'(ns_addr(entry)), wdata, strb, unused_rdata, err);
    if (err != expect_err) begin
      fail($sformatf("%s: write %h strobes %b to NSID %0d, pslverr %0d, expected %0d", what, wdata,
                     strb, entry + 1, err, expect_err));
    end
    if (!expect_err) begin
      ns_model[entry] = merged;
      ns_taken++;
    end else begin
      ns_refused++;
    end
    ns_check_all(ns_fmt_at_pready, what);
  endtask

  task automatic ns_read(input int unsigned entry, input string what);
    logic [31:0] rdata;
    apb_rd(ApbAddrW'(ns_addr(entry)), rdata, !PiEn);
    if (rdata !== ns_model[entry]) begin
      fail($sformatf("%s: NSID %0d read %h, expected %h", what, entry + 1, rdata, ns_model[entry]));
    end
  endtask

  task automatic ns_read_all(input string what);
    for (int e = 0; e < NumNsFormats; e++) ns_read(e, what);
    ns_check_all(ns_fmt, what);
  endtask

  // A word that keeps the rules, with reserved bits set at random
  function automatic logic [31:0] ns_random_word();
    logic [31:0] word;
    word = $urandom();
    word[8:4] = 5'($urandom_range(16, 0));
    if (word[8:4] == 0) word[13:12] = 2'd0;
    return word;
  endfunction

  task automatic ns_fmt_tests();
    int unsigned entry;

    // After rst_ni every entry is 0, and the words around the table are unmapped
    ns_read_all("table after reset");
    begin
      logic [31:0] rdata;
      apb_rd(ApbNsFmtBase - 12'h4, rdata, 1'b1);
      apb_rd(ApbNsFmtBase + 12'(4 * NumNsFormats), rdata, 1'b1);
    end

    // Each field on its own entry, reserved bits set
    ns_write(0, 32'h1, 4'hF, "VALID");
    ns_read(0, "VALID");
    for (int lbads = 0; lbads < 4; lbads++) begin
      ns_write(1, ~NsFmtFields | 32'h1 | 32'(lbads << 1), 4'hF, "LBADS");
      ns_read(1, "LBADS");
    end
    for (int ms = 0; ms <= 16; ms++) begin
      ns_write(2, ~NsFmtFields | 32'h1 | 32'(ms << 4), 4'hF, "MS");
      ns_read(2, "MS");
    end
    for (int pit = 0; pit < 4; pit++) begin
      ns_write(3, 32'h1 | 32'(1 << 4) | 32'(pit << 12), 4'hF, "PIT with 8 bytes of metadata");
      ns_read(3, "PIT");
      ns_write(3, 32'h1 | 32'(16 << 4) | 32'(pit << 12), 4'hF, "PIT with 128 bytes of metadata");
      ns_read(3, "PIT");
    end
    for (int bits = 0; bits < 4; bits++) begin
      ns_write(4, 32'h1 | 32'(2 << 4) | 32'(bits << 16), 4'hF, "PIF and EXT");
      ns_read(4, "PIF and EXT");
    end

    // Refused writes leave the entry as it was
    ns_write(5, 32'h0001_1025, 4'hF, "entry before refused writes");
    for (int ms = 17; ms < 32; ms++) ns_write(5, 32'h1 | 32'(ms << 4), 4'hF, "MS above 16");
    for (int pit = 1; pit < 4; pit++) ns_write(5, 32'h1 | 32'(pit << 12), 4'hF, "PI type without metadata");
    ns_write(5, 32'hFFFF_FFFF, 4'hF, "every bit set");
    ns_read(5, "after refused writes");

    // Byte strobes: bytes left out keep their bits, and the rules see the merged word
    ns_write(6, 32'h0003_2101, 4'hF, "entry before strobed writes");
    ns_write(6, 32'h0000_00F0, 4'b0001, "byte 0 making MS 31");
    ns_write(6, 32'h0000_0001, 4'b0001, "byte 0 making MS 16 with PI");
    ns_write(6, 32'h0000_0000, 4'b0010, "byte 1 clearing MS bit 4 with PI");
    ns_write(6, 32'hFFFF_0000, 4'b0100, "byte 2 only");
    ns_write(6, 32'hFFFF_FFFF, 4'b1000, "reserved byte 3 only");
    ns_write(6, 32'hFFFF_FFFF, 4'b0000, "no strobe");
    ns_read(6, "after strobed writes");
    ns_write(7, 32'h0000_1010, 4'b0010, "PI type onto an entry without metadata");
    ns_write(7, 32'h0000_1010, 4'b0011, "PI type with metadata in one write");
    ns_write(7, 32'h0000_0000, 4'b0001, "byte 0 clearing MS under PI type 1");
    ns_read(7, "after the PI type writes");

    // Random writes, mostly within the rules, with random strobes
    for (int i = 0; i < 600; i++) begin
      entry = $urandom_range(NumNsFormats - 1, 0);
      ns_write(entry, ($urandom_range(3, 0) == 0) ? $urandom() : ns_random_word(),
               ($urandom_range(1, 0) == 0) ? 4'hF : 4'($urandom()), "random write");
      if ($urandom_range(3, 0) == 0) ns_read($urandom_range(NumNsFormats - 1, 0), "random read");
    end

    // Every entry with a value of its own
    for (int e = 0; e < NumNsFormats; e++) ns_write(e, ns_random_word() | 32'h1, 4'hF, "full table");
    ns_read_all("full table");

    // A controller reset keeps the table
    ctrl.data_abort <= 1'b1;
    @(posedge clk);
    ctrl.clear <= 1'b1;
    @(posedge clk);
    ctrl.clear <= 1'b0;
    repeat (4) @(posedge clk);
    ctrl.data_abort <= 1'b0;
    ns_check_all(ns_fmt, "after a controller reset");
    ns_read_all("after a controller reset");
    $display("format table: %0d writes taken, %0d refused", ns_taken, ns_refused);
  endtask

  // rst_ni clears the table at once, and a write in the first cycle after it counts
  task automatic ns_reset_test();
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    #0.5;
    for (int e = 0; e < NumNsFormats; e++) ns_model[e] = '0;
    ns_check_all(ns_fmt, "during rst_ni");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    ns_write(9, 32'h0002_1231, 4'hF, "first write after rst_ni");
    ns_read_all("after rst_ni");
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    logic [31:0] rdata;
    hn_be_cmd_t cmds[$];
    hn_be_done_t dones[$];
    hn_event_t evts[$];

    for (int e = 0; e < NumNsFormats; e++) ns_model[e] = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fw_rst_event <= 1'b1;
    repeat (2) @(posedge clk);

    // Reset values and the reset event
    apb_expect(ApbId, {16'h484E, 15'd0, Enterprise}, "ApbId");
    apb_expect(ApbIrqStatus, 32'h8, "ApbIrqStatus after reset");
    apb_expect(ApbIrqEnable, 32'h0, "ApbIrqEnable after reset");
    apb_expect(ApbRstStatus, 32'h1, "ApbRstStatus with a reset event");
    apb_expect(ApbArb, 32'h3, "ApbArb after reset");
    apb_expect(ApbTimerPrescale, 32'd53300, "ApbTimerPrescale after reset");
    if (fw_irq) fail("fw_irq with every enable clear");
    apb_wr(ApbIrqEnable, 32'h8);
    @(posedge clk);
    if (!fw_irq) fail("no fw_irq for the reset event");
    apb_wr(ApbRstAck, 32'h0);
    @(posedge clk);
    if (rst_acks != 1) fail($sformatf("ApbRstAck gave %0d acknowledgements", rst_acks));
    fw_rst_event <= 1'b0;
    apb_wr(ApbIrqStatus, 32'h8);
    apb_expect(ApbIrqStatus, 32'h0, "ApbIrqStatus after W1C");
    @(posedge clk);
    if (fw_irq) fail("fw_irq after the status was cleared");
    apb_expect(ApbRstStatus, 32'h0, "ApbRstStatus after the acknowledgement");
    apb_wr(ApbRstAck, 32'h0);
    @(posedge clk);
    if (rst_acks != 1) fail("ApbRstAck acknowledged with no reset event");
    begin
      logic [31:0] unmapped;
      apb_rd(12'h0FC, unmapped, 1'b1);
      if (unmapped != 0) fail("unmapped address read non-zero");
    end

    // Byte strobes merge into the register's own value
    begin
      logic [31:0] unused_rdata;
      bit err;
      apb_wr(ApbCoalesce, 32'h0000_1234);
      apb(1'b1, ApbCoalesce, 32'hFFFF_56FF, 4'b0010, unused_rdata, err);
      apb_expect(ApbCoalesce, 32'h0000_5634, "ApbCoalesce after a strobed write");
      apb(1'b1, ApbArb, 32'h7788_99AA, 4'b1001, unused_rdata, err);
      apb_expect(ApbArb, 32'h7700_0002, "ApbArb after a strobed write");
      apb_wr(ApbArb, 32'h0000_0003);
      apb_wr(ApbCoalesce, 32'h0);
    end

    // Mailbox
    apb_expect(ApbMbxStatus, 32'h0, "ApbMbxStatus empty");
    apb_expect(ApbMbxTag, 32'h0, "ApbMbxTag empty");
    for (int i = 0; i < MbxDepth; i++) begin
      hn_be_cmd_t c;
      for (int d = 0; d < 16; d++) c.sqe[32*d+:32] = $urandom();
      c.tag = TagW'($urandom());
      c.gen = 4'($urandom());
      c.sqid = '0;
      c.nvmset = '0;
      cmds.push_back(c);
      mbx_valid <= 1'b1;
      mbx <= c;
      @(posedge clk);
      while (!mbx_ready) @(posedge clk);
    end
    mbx_valid <= 1'b0;
    @(posedge clk);
    if (mbx_ready) fail("mailbox ready with 8 commands waiting");
    apb_expect(ApbIrqStatus, 32'h1, "ApbIrqStatus after mailbox pushes");
    while (cmds.size() != 0) begin
      apb_expect(ApbMbxStatus, 32'(cmds.size()), "ApbMbxStatus");
      apb_expect(ApbMbxTag, {12'd0, cmds[0].gen, 16'(cmds[0].tag)}, "ApbMbxTag");
      for (int d = 0; d < 16; d++) begin
        apb_expect(ApbMbxSqe + 12'(4 * d), cmds[0].sqe[32*d+:32], $sformatf("ApbMbxSqe %0d", d));
      end
      apb_wr(ApbMbxPop, 32'h0);
      void'(cmds.pop_front());
    end
    apb_expect(ApbMbxStatus, 32'h0, "ApbMbxStatus drained");
    apb_expect(ApbMbxSqe, 32'h0, "ApbMbxSqe empty");
    apb_wr(ApbMbxPop, 32'h0);
    apb_expect(ApbMbxStatus, 32'h0, "ApbMbxStatus after a pop of an empty mailbox");
    apb_wr(ApbIrqStatus, 32'hF);

    // Firmware responses, the tracker always ready
    for (int i = 0; i < 20; i++) fw_response($urandom_range(1, 0));
    drain("ready tracker");
    if (exp_data.size() != 0) fail("lost DATA");

    // A bad kind is refused and sends nothing
    begin
      int unsigned sent;
      sent = data_seen + cpl_seen;
      apb_wr(ApbRspKind, 32'h2, 1'b1);
      apb_wr(ApbRspKind, 32'h3, 1'b1);
      repeat (10) @(posedge clk);
      if (data_seen + cpl_seen != sent) fail("a bad kind sent a request");
    end

    // Firmware responses with the tracker ready low for stretches
    stall = 1'b1;
    for (int i = 0; i < Responses; i++) fw_response($urandom_range(2, 0) == 0);
    stall = 1'b0;
    drain("stalled tracker");
    $display("DATA %0d, COMPLETE %0d", data_seen, cpl_seen);

    // DATA done queue
    apb_expect(ApbDoneStatus, 32'h0, "ApbDoneStatus empty");
    apb_wr(ApbIrqStatus, 32'hF);
    for (int i = 0; i < 5; i++) begin
      hn_be_done_t d;
      d.tag = TagW'($urandom());
      d.gen = 4'($urandom());
      d.reqid = 8'($urandom());
      d.status = hn_done_e'($urandom_range(3, 0));
      d.nvme_status = hn_status_t'(15'($urandom()));
      dones.push_back(d);
      done_valid <= 1'b1;
      done_fw <= 1'b1;
      done <= d;
      @(posedge clk);
      while (!done_ready) @(posedge clk);
    end
    done_valid <= 1'b0;
    done_fw <= 1'b0;
    @(posedge clk);
    if (be_done_valid) fail("firmware done reached be_done");
    apb_expect(ApbIrqStatus, 32'h2, "ApbIrqStatus after done pushes");
    while (dones.size() != 0) begin
      apb_expect(ApbDoneStatus, {1'b1, 4'd0, 11'(dones[0].tag), dones[0].gen, 2'd0,
                                 dones[0].status, dones[0].reqid}, "ApbDoneStatus");
      apb_wr(ApbDonePop, 32'h0);
      void'(dones.pop_front());
    end
    apb_expect(ApbDoneStatus, 32'h0, "ApbDoneStatus drained");
    apb_wr(ApbIrqStatus, 32'hF);

    // FTL responses of kind 3: dropped, one event and one fatal pulse each, the ACK
    // behind them still delivered. The last two arrive back to back.
    apb_expect(ApbEvtStatus, 32'h0, "ApbEvtStatus empty before bad kinds");
    begin
      hn_be_rsp_t bad[$];
      hn_be_rsp_t r;
      int unsigned sent;
      sent = data_seen + cpl_seen;
      for (int i = 0; i < 3; i++) begin
        r = '0;
        r.kind = hn_rsp_kind_e'(2'd3);
        r.tag = TagW'($urandom());
        r.gen = 4'($urandom());
        r.reqid = 8'($urandom());
        r.status = hn_status_t'(15'($urandom()));
        bad.push_back(r);
        if (i < 2) begin
          ftl_send(r);
          repeat (4) @(posedge clk);
        end else begin
          // the ACK below follows the last one at once
          ftl_offer(bad[1]);
          ftl_offer(r);
          bad.insert(2, bad[1]);
        end
      end
      r = '0;
      r.kind = RspAck;
      r.ack_kind = CtlFlushAll;
      ftl_send(r);
      repeat (10) @(posedge clk);
      if (fatal_pulses != bad.size()) begin
        fail($sformatf("%0d fatal pulses for %0d responses of kind 3", fatal_pulses, bad.size()));
      end
      if (acks_seen != 1) fail($sformatf("%0d ACKs behind the bad kinds, expected 1", acks_seen));
      if (ack.ack_kind != CtlFlushAll) fail("ACK kind changed");
      if (data_seen + cpl_seen != sent) fail("a response of kind 3 reached the tracker");
      if (ftl_done_seen != 0) fail("a response of kind 3 got a be_done");
      apb_expect(ApbIrqStatus, 32'h4, "ApbIrqStatus after bad kinds");
      while (bad.size() != 0) begin
        apb_expect(ApbEvtStatus, 32'(bad.size()), "ApbEvtStatus with bad kinds");
        apb_expect(ApbEvtCode, 32'(EvtProtocol), "ApbEvtCode of a bad kind");
        apb_expect(ApbEvtArg, bad_kind_arg(bad[0]), "ApbEvtArg of a bad kind");
        apb_wr(ApbEvtPop, 32'h0);
        void'(bad.pop_front());
      end
      apb_wr(ApbIrqStatus, 32'hF);
    end

    // A tracker result waits on be_done while the FTL holds ready low, and the
    // tracker sees it taken only with the FTL's handshake
    begin
      hn_be_done_t d;
      hn_be_done_t sent[$];
      hn_be_done_t aborted[$];
      int unsigned base;
      int unsigned sent_before_abort;
      ftl_dones.delete();
      base = trk_taken;
      be_done_ready <= 1'b0;
      d = random_done();
      fork
        trk_done(d);
      join_none
      repeat (40) @(posedge clk);
      if (trk_taken != base) fail("tracker result taken with be_done_ready low");
      if (!be_done_valid || (be_done !== d)) fail("tracker result not offered on be_done");
      be_done_ready <= 1'b1;
      repeat (3) @(posedge clk);
      if (trk_taken != base + 1) fail("tracker result not taken once the FTL was ready");
      if ((ftl_dones.size() != 1) || (ftl_dones[0] !== d)) fail("be_done of the held result wrong");
      disable fork;

      // back to back with the FTL ready at random
      ftl_dones.delete();
      fork
        begin
          while (sent.size() < 60 || done_valid) begin
            be_done_ready <= ($urandom_range(2, 0) != 0);
            @(posedge clk);
          end
          be_done_ready <= 1'b1;
        end
        begin
          for (int i = 0; i < 60; i++) begin
            d = random_done();
            sent.push_back(d);
            trk_offer(d);
          end
          trk_idle();
        end
      join
      repeat (4) @(posedge clk);
      if (ftl_dones.size() != sent.size()) begin
        fail($sformatf("%0d be_done for %0d tracker results", ftl_dones.size(), sent.size()));
      end else begin
        foreach (sent[i]) if (ftl_dones[i] !== sent[i]) fail($sformatf("be_done %0d out of order", i));
      end

      // Aborted results of FTL DATA requests share be_done with tracker results
      ftl_dones.delete();
      sent.delete();
      sent_before_abort = data_seen + cpl_seen;
      ctrl.data_abort <= 1'b1;
      fork
        begin
          while (sent.size() < 30 || aborted.size() < 30 || done_valid || be_rsp_valid) begin
            be_done_ready <= ($urandom_range(2, 0) != 0);
            @(posedge clk);
          end
          be_done_ready <= 1'b1;
        end
        begin
          for (int i = 0; i < 30; i++) begin
            d = random_done();
            sent.push_back(d);
            trk_offer(d);
          end
          trk_idle();
        end
        begin
          for (int i = 0; i < 30; i++) begin
            hn_be_rsp_t r;
            r = '0;
            r.kind = RspData;
            r.tag = TagW'($urandom());
            r.gen = 4'($urandom());
            r.reqid = 8'($urandom());
            r.length = 19'd4;
            r.total = 19'd4;
            aborted.push_back('{
                tag: r.tag,
                gen: r.gen,
                reqid: r.reqid,
                status: DoneAborted,
                nvme_status: '0
            });
            ftl_offer(r);
          end
          ftl_idle();
        end
      join
      repeat (6) @(posedge clk);
      ctrl.data_abort <= 1'b0;
      if (ftl_dones.size() != sent.size() + aborted.size()) begin
        fail($sformatf("%0d be_done for %0d tracker results and %0d aborted DATA", ftl_dones.size(),
                       sent.size(), aborted.size()));
      end else begin
        foreach (ftl_dones[i]) begin
          if ((sent.size() != 0) && (ftl_dones[i] === sent[0])) void'(sent.pop_front());
          else if ((aborted.size() != 0) && (ftl_dones[i] === aborted[0])) void'(aborted.pop_front());
          else fail($sformatf("be_done %p neither the next tracker result nor the next aborted DATA",
                              ftl_dones[i]));
        end
      end
      if (data_seen + cpl_seen != sent_before_abort) fail("DATA reached the tracker during data_abort");
    end

    // Every event input at once, each queued
    begin
      hn_event_t want[NumEvtSrc];
      bit got[NumEvtSrc];
      logic [31:0] code;
      logic [31:0] arg;
      for (int s = 0; s < NumEvtSrc; s++) begin
        want[s].code = hn_evt_code_e'(8'($urandom_range(6, 1)));
        want[s].arg = $urandom();
        got[s] = 1'b0;
        evt_valid[s] <= 1'b1;
        evt[s] <= want[s];
      end
      @(posedge clk);
      evt_valid <= '0;
      repeat (NumEvtSrc + 2) @(posedge clk);
      apb_expect(ApbEvtStatus, 32'(NumEvtSrc), "ApbEvtStatus after simultaneous events");
      for (int i = 0; i < NumEvtSrc; i++) begin
        bit found;
        apb_rd(ApbEvtCode, code);
        apb_rd(ApbEvtArg, arg);
        apb_wr(ApbEvtPop, 32'h0);
        found = 1'b0;
        for (int s = 0; s < NumEvtSrc; s++) begin
          if (!found && !got[s] && (code == 32'(want[s].code)) && (arg == want[s].arg)) begin
            got[s] = 1'b1;
            found  = 1'b1;
          end
        end
        if (!found) fail($sformatf("event %h %h was not raised", code, arg));
      end
      apb_wr(ApbIrqStatus, 32'hF);
    end

    // Every source raising an event each cycle: nothing is dropped until the
    // queue is full, and each source's events keep their order
    for (int extra = 0; extra < 2; extra++) begin
      hn_event_t raised[NumEvtSrc][$];
      int unsigned cycles;
      logic [31:0] status;
      logic [31:0] code;
      logic [31:0] arg;
      cycles = (EvtDepth / NumEvtSrc) + extra;
      for (int c = 0; c < cycles; c++) begin
        for (int s = 0; s < NumEvtSrc; s++) begin
          hn_event_t e;
          e.code = hn_evt_code_e'(8'($urandom_range(6, 1)));
          e.arg = {4'(s), 12'(c), 16'($urandom())};
          raised[s].push_back(e);
          evt_valid[s] <= 1'b1;
          evt[s] <= e;
        end
        @(posedge clk);
      end
      evt_valid <= '0;
      repeat (4) @(posedge clk);
      apb_rd(ApbEvtStatus, status);
      if (extra == 0) begin
        if (status != 32'(cycles * NumEvtSrc)) begin
          fail($sformatf("ApbEvtStatus %h after %0d events with room", status, cycles * NumEvtSrc));
        end
      end else if (status != {1'b1, 26'd0, 5'(EvtDepth)}) begin
        fail($sformatf("ApbEvtStatus %h after %0d events for a queue of %0d", status,
                       cycles * NumEvtSrc, EvtDepth));
      end
      for (int i = 0; i < int'(status[4:0]); i++) begin
        int s;
        apb_rd(ApbEvtCode, code);
        apb_rd(ApbEvtArg, arg);
        apb_wr(ApbEvtPop, 32'h8000_0000);
        s = int'(arg[31:28]);
        if ((s >= NumEvtSrc) || (raised[s].size() == 0)) begin
          fail($sformatf("event %h %h was not raised", code, arg));
        end else if ((code != 32'(raised[s][0].code)) || (arg != raised[s][0].arg)) begin
          fail($sformatf("event %h %h of source %0d out of order, expected %h", code, arg, s,
                         raised[s][0].arg));
        end else begin
          void'(raised[s].pop_front());
        end
      end
      apb_expect(ApbEvtStatus, 32'h0, "ApbEvtStatus after the full-rate events");
      apb_wr(ApbIrqStatus, 32'hF);
    end

    // Events of one cycle that find room for some of them: as many enter as fit
    for (int left = 1; left < NumEvtSrc; left++) begin
      hn_event_t raised[NumEvtSrc][$];
      logic [31:0] code;
      logic [31:0] arg;
      foreach (raised[s]) raised[s].delete();
      for (int c = 0; c < EvtDepth - left; c++) begin
        hn_event_t e;
        e.code = EvtFatalAxi;
        e.arg = {4'(0), 12'(c), 16'($urandom())};
        raised[0].push_back(e);
        evt_valid[0] <= 1'b1;
        evt[0] <= e;
        @(posedge clk);
      end
      for (int s = 0; s < NumEvtSrc; s++) begin
        hn_event_t e;
        e.code = hn_evt_code_e'(8'($urandom_range(6, 1)));
        e.arg = {4'(s), 12'hFFF, 16'($urandom())};
        raised[s].push_back(e);
        evt_valid[s] <= 1'b1;
        evt[s] <= e;
      end
      @(posedge clk);
      evt_valid <= '0;
      repeat (4) @(posedge clk);
      apb_expect(ApbEvtStatus, {1'b1, 26'd0, 5'(EvtDepth)},
                 $sformatf("ApbEvtStatus with room for %0d of %0d events", left, NumEvtSrc));
      for (int i = 0; i < EvtDepth; i++) begin
        int s;
        apb_rd(ApbEvtCode, code);
        apb_rd(ApbEvtArg, arg);
        apb_wr(ApbEvtPop, 32'h8000_0000);
        s = int'(arg[31:28]);
        if ((s >= NumEvtSrc) || (raised[s].size() == 0)) begin
          fail($sformatf("event %h %h was not raised or entered twice", code, arg));
        end else if ((code != 32'(raised[s][0].code)) || (arg != raised[s][0].arg)) begin
          fail($sformatf("event %h %h of source %0d out of order, expected %h", code, arg, s,
                         raised[s][0].arg));
        end else begin
          void'(raised[s].pop_front());
        end
      end
      apb_expect(ApbEvtStatus, 32'h0, "ApbEvtStatus after the partly taken events");
      apb_wr(ApbIrqStatus, 32'hF);
    end

    // Event queue
    apb_expect(ApbEvtStatus, 32'h0, "ApbEvtStatus empty");
    for (int i = 0; i < 3; i++) begin
      hn_event_t e;
      e.code = EvtFatalAxi;
      e.arg = $urandom();
      evts.push_back(e);
      evt_valid[EvtSrcQctx] <= 1'b1;
      evt[EvtSrcQctx] <= e;
      @(posedge clk);
      evt_valid[EvtSrcQctx] <= 1'b0;
      repeat (3) @(posedge clk);
    end
    apb_expect(ApbIrqStatus, 32'h4, "ApbIrqStatus after events");
    while (evts.size() != 0) begin
      apb_expect(ApbEvtStatus, 32'(evts.size()), "ApbEvtStatus");
      apb_expect(ApbEvtCode, 32'(evts[0].code), "ApbEvtCode");
      apb_expect(ApbEvtArg, evts[0].arg, "ApbEvtArg");
      apb_wr(ApbEvtPop, 32'h0);
      void'(evts.pop_front());
    end
    apb_expect(ApbEvtStatus, 32'h0, "ApbEvtStatus drained");
    apb_expect(ApbEvtCode, 32'h0, "ApbEvtCode empty");

    send_cmds(40);
    ns_fmt_tests();

    repeat (10) @(posedge clk);
    if (!idle) fail("not idle at the end");
    ns_reset_test();
    if (cmd_seen != 40) fail($sformatf("%0d commands on be_cmd, 40 sent", cmd_seen));
    if (PiEn && (ns_refused == 0 || ns_taken == 0)) fail("format writes not both taken and refused");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL with %0d errors", errors);
    $finish;
  end

  always @(posedge clk) if (cycle > Watchdog) $fatal(1, "watchdog");

endmodule
