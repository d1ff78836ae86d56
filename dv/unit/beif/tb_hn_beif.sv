// Self-checking testbench of the backend interface: firmware APB side, partition table, be_cmd and be_done.
`timescale 1ns / 1ps

module tb_hn_beif;
  import hn_pkg::*;

  localparam int unsigned Responses = 400;
  localparam longint unsigned Watchdog = 3000000;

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
  hn_fn_t fw_rst_fn = '0;
  logic fw_rst_flr = 1'b0;
  logic fw_rst_ack;

  hn_part_t [NumFunctions-1:0] part;
  hn_fn_cfg_t [NumFunctions-1:0] fn_cfg;
  logic vinit_valid;
  logic vinit_ready = 1'b1;
  hn_vinit_t vinit;
  logic vinit_busy = 1'b0;
  logic [NumFunctions-1:0] fn_enabled = '0;
  logic [NumFunctions-1:0] fn_in_reset = '0;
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
      .fw_rst_fn_i       (fw_rst_fn),
      .fw_rst_flr_i      (fw_rst_flr),
      .fw_rst_ack_o      (fw_rst_ack),
      .part_o            (part),
      .fn_cfg_o          (fn_cfg),
      .vinit_valid_o     (vinit_valid),
      .vinit_ready_i     (vinit_ready),
      .vinit_o           (vinit),
      .vinit_busy_i      (vinit_busy),
      .fn_enabled_i      (fn_enabled),
      .fn_in_reset_i     (fn_in_reset),
      .fatal_o           (fatal),
      .idle_o            (idle)
  );

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  int unsigned rst_acks = 0;
  hn_ns_fmt_t [NumNsFormats-1:0] ns_fmt_at_pready;  // table as the access completes
  hn_part_t [NumFunctions-1:0] part_at_pready;
  int unsigned wait_cycles;  // cycles of the last access with pready low

  // ApbEvtCode: the code in bits 7:0 and the function in bits 20:16
  function automatic logic [31:0] code_word(input hn_event_t e);
    return {11'd0, 5'(e.fn), 8'd0, e.code};
  endfunction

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
        part_at_pready = part;
        break;
      end
      waited++;
      if (waited > 2000) $fatal(1, "APB access to %h got no pready", addr);
      @(negedge clk);
    end
    wait_cycles = waited;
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
      c.fn = SriovEn ? hn_fn_t'($urandom()) : '0;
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
  // VECTOR INITIALIZER
  // ---------------------------------------------------------------------------
  // Takes a request while vinit_ready is high and is busy from the next cycle, for
  // one cycle a vector and init_extra cycles more.
  hn_vinit_t vinit_seen[$];
  hn_vinit_t vinit_expected[$];
  int unsigned init_extra = 0;
  int unsigned init_left = 0;
  longint unsigned last_busy_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_left  <= 0;
      vinit_busy <= 1'b0;
    end else if (vinit_valid && vinit_ready) begin
      if (vinit_busy) fail("initializer request while the initializer runs");
      vinit_seen.push_back(vinit);
      init_left  <= int'(vinit.count) + init_extra;
      vinit_busy <= 1'b1;
    end else if (init_left > 1) begin
      init_left <= init_left - 1;
    end else begin
      init_left  <= 0;
      vinit_busy <= 1'b0;
    end
    if (vinit_busy) last_busy_cycle = cycle;
    if (rst_n && !SriovEn && vinit_valid) fail("initializer request in the boot build");
  end

  // Every request the accepted commits asked for, in order, once the last is taken
  task automatic vinit_check(input string what);
    int unsigned waited = 0;
    while (vinit_valid) begin
      @(posedge clk);
      if (++waited > 100) begin
        fail($sformatf("%s: initializer request never taken", what));
        break;
      end
    end
    @(posedge clk);
    if (vinit_seen.size() != vinit_expected.size()) begin
      fail($sformatf("%s: %0d initializer requests, expected %0d", what, vinit_seen.size(),
                     vinit_expected.size()));
    end else begin
      foreach (vinit_seen[i]) begin
        if (vinit_seen[i] !== vinit_expected[i]) begin
          fail($sformatf("%s: initializer request %p, expected %p", what, vinit_seen[i],
                         vinit_expected[i]));
        end
      end
    end
    vinit_seen.delete();
    vinit_expected.delete();
  endtask

  task automatic vinit_wait_idle();
    int unsigned waited = 0;
    while (vinit_valid || vinit_busy) begin
      @(posedge clk);
      if (++waited > 5000) $fatal(1, "vector initializer never ended");
    end
  endtask

  // ---------------------------------------------------------------------------
  // PARTITION MODEL
  // ---------------------------------------------------------------------------
  // The rules of the partition commit, numbered as the specification lists them.
  // The first rule that refuses is reported, and 0 means accepted.
  typedef struct {
    int unsigned q0;
    int unsigned nq;
    int unsigned v0;
    int unsigned nv;
    int unsigned limit;
  } part_entry_t;

  localparam int unsigned SpecIoTags = SriovEn ? NumTags - 8 * NumFunctions : NumTags - 16;
  localparam logic [31:0] RangeFields = 32'h03FF_03FF;
  localparam logic [31:0] LimitFields = 32'h0000_0FFF;

  part_entry_t pm[NumFunctions];
  logic [31:0] stage_queues_m = '0;
  logic [31:0] stage_vectors_m = '0;
  logic [31:0] stage_limit_m = '0;
  int unsigned rule_hits[7];
  int unsigned last_init_fn = 0;
  logic [ApbAddrW-1:0] part_unmapped[$];

  function automatic part_entry_t pe(input int unsigned q0, input int unsigned nq,
                                     input int unsigned v0, input int unsigned nv,
                                     input int unsigned limit);
    part_entry_t e;
    e.q0 = q0;
    e.nq = nq;
    e.v0 = v0;
    e.nv = nv;
    e.limit = limit;
    return e;
  endfunction

  function automatic void pm_reset();
    for (int f = 0; f < NumFunctions; f++) pm[f] = pe(0, 0, 0, 0, 0);
    pm[0] = pe(0, NumQueues, 0, NumVectors, SpecIoTags);
  endfunction

  function automatic bit nonempty(input part_entry_t e);
    return (e.nq != 0) || (e.nv != 0) || (e.limit != 0);
  endfunction

  function automatic bit ranges_meet(input int unsigned a0, input int unsigned an,
                                     input int unsigned b0, input int unsigned bn);
    return (an != 0) && (bn != 0) && (a0 < b0 + bn) && (b0 < a0 + an);
  endfunction

  function automatic int unsigned part_rule(input int unsigned fn, input part_entry_t s);
    int unsigned sum;
    if (fn >= NumFunctions) return 1;
    if (fn_enabled[fn] || fn_in_reset[fn]) return 2;
    if (nonempty(s)) begin
      if ((s.nq < 2) || (s.nv == 0) || (s.limit == 0)) return 3;
      if ((s.q0 + s.nq > NumQueues) || (s.v0 + s.nv > NumVectors)) return 4;
      for (int g = 0; g < NumFunctions; g++) begin
        if ((g != fn) && nonempty(pm[g]) &&
            (ranges_meet(s.q0, s.nq, pm[g].q0, pm[g].nq) ||
             ranges_meet(s.v0, s.nv, pm[g].v0, pm[g].nv))) begin
          return 5;
        end
      end
    end
    sum = s.limit;
    for (int g = 0; g < NumFunctions; g++) if (g != fn) sum += pm[g].limit;
    if (sum > SpecIoTags) return 6;
    return 0;
  endfunction

  function automatic hn_part_t part_port(input part_entry_t e);
    hn_part_t p;
    p.first_qp = QidW'(e.q0);
    p.num_qp = PartCountW'(e.nq);
    p.first_vec = VecW'(e.v0);
    p.num_vec = PartCountW'(e.nv);
    p.limit = PartLimitW'(e.limit);
    return p;
  endfunction

  function automatic logic [31:0] range_word(input int unsigned first, input int unsigned count);
    return {6'd0, 10'(count), 6'd0, 10'(first)};
  endfunction

  task automatic part_check_ports(input hn_part_t [NumFunctions-1:0] seen, input string what);
    for (int f = 0; f < NumFunctions; f++) begin
      if (seen[f] !== part_port(pm[f])) begin
        fail($sformatf("%s: part_o[%0d] %p, expected %p", what, f, seen[f], part_port(pm[f])));
      end
    end
  endtask

  function automatic logic [ApbAddrW-1:0] entry_addr(input int unsigned fn, input int unsigned word);
    return ApbAddrW'(32'(ApbPartEntryBase) + 16 * fn + 4 * word);
  endfunction

  // The status word expects no initializer run unless init_fn names a function
  task automatic part_read_entry(input int unsigned fn, input string what, input int init_fn = -1);
    logic [31:0] status;
    status = {29'd0, (init_fn == int'(fn)), fn_in_reset[fn], fn_enabled[fn]};
    apb_expect(entry_addr(fn, 0), range_word(pm[fn].q0, pm[fn].nq), $sformatf("%s: queues of %0d",
                                                                             what, fn));
    apb_expect(entry_addr(fn, 1), range_word(pm[fn].v0, pm[fn].nv), $sformatf("%s: vectors of %0d",
                                                                             what, fn));
    apb_expect(entry_addr(fn, 2), 32'(pm[fn].limit), $sformatf("%s: limit of %0d", what, fn));
    apb_expect(entry_addr(fn, 3), status, $sformatf("%s: status of %0d", what, fn));
  endtask

  task automatic part_read_all(input string what);
    for (int f = 0; f < NumFunctions; f++) part_read_entry(f, what);
    part_check_ports(part, what);
  endtask

  task automatic part_stage(input part_entry_t s);
    apb_wr(ApbPartQueues, range_word(s.q0, s.nq));
    apb_wr(ApbPartVectors, range_word(s.v0, s.nv));
    apb_wr(ApbPartLimit, 32'(s.limit));
    stage_queues_m = range_word(s.q0, s.nq);
    stage_vectors_m = range_word(s.v0, s.nv);
    stage_limit_m = 32'(s.limit);
  endtask

  // Commit of the staged entry with random strobes, which an action register ignores.
  // The rules are applied to the state seen as the access ends, and expect_rule, when
  // given, checks that a directed case meets the rule it was written for.
  task automatic part_commit(input logic [31:0] fn_word, input part_entry_t s, input string what,
                             input int expect_rule = -1, input bit stage = 1'b1);
    logic [31:0] unused_rdata;
    int unsigned fn;
    int unsigned rule;
    bit err;
    hn_vinit_t request;
    if (stage) part_stage(s);
    fn = int'(fn_word[4:0]);
    apb(1'b1, ApbPartCommit, fn_word, 4'($urandom()), unused_rdata, err);
    rule = part_rule(fn, s);
    if ((expect_rule >= 0) && (rule != expect_rule)) begin
      fail($sformatf("%s: the model gives rule %0d, the case was written for %0d", what, rule,
                     expect_rule));
    end
    if (err != (rule != 0)) begin
      fail($sformatf("%s: commit of %0d pslverr %0d, expected %0d (rule %0d)", what, fn, err,
                     rule != 0, rule));
    end
    rule_hits[rule]++;
    if (rule == 0) begin
      pm[fn] = s;
      if (s.nv != 0) begin
        request.fn = hn_fn_t'(fn);
        request.first = VecW'(s.v0);
        request.count = PartCountW'(s.nv);
        vinit_expected.push_back(request);
        last_init_fn = fn;
      end
    end
    part_check_ports(part_at_pready, what);
  endtask

  // ---------------------------------------------------------------------------
  // PARTITION TESTS
  // ---------------------------------------------------------------------------
  task automatic part_directed();
    int unsigned others;
    int unsigned top;

    // After rst_ni the PF owns everything and the stage is zero
    part_read_all("after rst_ni");
    apb_expect(ApbPartQueues, 32'h0, "ApbPartQueues after rst_ni");
    apb_expect(ApbPartVectors, 32'h0, "ApbPartVectors after rst_ni");
    apb_expect(ApbPartLimit, 32'h0, "ApbPartLimit after rst_ni");

    // Rule 2: the function's own enable or reset, never another's
    fn_enabled[0] <= 1'b1;
    part_commit(0, pe(0, 8, 0, 8, 100), "PF shrink while CC.EN or RDY", 2);
    part_read_entry(0, "PF refused while enabled");
    fn_enabled[0] <= 1'b0;
    fn_in_reset[0] <= 1'b1;
    part_commit(0, pe(0, 8, 0, 8, 100), "PF shrink in reset", 2);
    part_read_entry(0, "PF refused in reset");
    fn_in_reset[0] <= 1'b0;
    fn_enabled[1] <= 1'b1;
    fn_in_reset[2] <= 1'b1;
    part_commit(0, pe(0, 8, 0, 8, 100), "PF shrink with other functions busy", 0);
    fn_enabled[1] <= 1'b0;
    fn_in_reset[2] <= 1'b0;
    vinit_check("PF shrink");

    // Rule 3: a nonempty entry needs 2 pairs, a vector and a limit
    part_commit(1, pe(NumQueues - 2, 1, NumVectors - 1, 1, 10), "one queue pair", 3);
    part_commit(1, pe(NumQueues - 2, 2, NumVectors - 1, 0, 10), "no vector", 3);
    part_commit(1, pe(NumQueues - 2, 2, NumVectors - 1, 1, 0), "limit 0", 3);
    part_commit(1, pe(0, 0, 0, 0, 5), "limit alone", 3);
    part_commit(1, pe(0, 0, 0, 3, 0), "vectors alone", 3);
    part_commit(1, pe(40, 2, 0, 0, 0), "queue pairs alone", 3);

    // Rule 4: exactly at the end of each pool, and one past it
    part_commit(1, pe(NumQueues - 2, 3, NumVectors - 1, 1, 10), "one pair past the pool", 4);
    part_commit(1, pe(NumQueues - 2, 2, NumVectors - 1, 2, 10), "one vector past the pool", 4);
    part_commit(1, pe(1023, 1023, NumVectors - 1, 1, 10), "first and count at the field maximum", 4);
    part_commit(1, pe(NumQueues - 2, 2, 1023, 1023, 10), "vector fields at the maximum", 4);
    part_commit(1, pe(NumQueues - 2, 2, NumVectors - 1, 1, 10), "exactly at both pool ends", 0);
    part_read_entry(1, "VF 1 at the pool ends");

    // Rule 5: touching ranges are accepted, one shared pair or vector is not
    part_commit(2, pe(8, 4, 8, 2, 10), "touching the PF", 0);
    part_commit(3, pe(11, 4, 20, 2, 10), "one pair of VF 2", 5);
    part_commit(3, pe(12, 4, 9, 2, 10), "one vector of VF 2", 5);
    part_commit(3, pe(12, 4, 10, 2, 10), "touching VF 2", 0);
    part_commit(4, pe(7, 2, 30, 1, 10), "last pair of the PF", 5);
    part_commit(4, pe(NumQueues - 3, 2, 30, 1, 10), "first pair of VF 1", 5);
    part_commit(4, pe(40, 2, NumVectors - 2, 2, 10), "the vector of VF 1", 5);
    part_commit(4, pe(NumQueues - 4, 2, NumVectors - 2, 1, 10), "touching VF 1 from below", 0);

    // An empty entry meets nothing, wherever its first pair and vector point
    part_commit(5, pe(20, 0, 40, 0, 0), "empty with leftover ranges", 0);
    part_commit(6, pe(18, 4, 39, 3, 10), "over the leftovers of VF 5", 0);

    // A function's own entry does not count against it
    part_commit(2, pe(8, 4, 8, 2, 10), "the same entry again", 0);
    part_commit(2, pe(8, 3, 8, 1, 12), "shrunk inside its own range", 0);
    part_commit(3, pe(11, 5, 10, 2, 10), "into the pair VF 2 gave back", 0);
    vinit_check("range rules");
    part_read_all("after the range rules");

    // Rule 6: the limits add up to exactly the I/O tags, then one more
    others = 0;
    for (int f = 0; f < NumFunctions; f++) if (f != 7) others += pm[f].limit;
    top = SpecIoTags - others;
    part_commit(7, pe(30, 2, 50, 1, top), "limits exactly at the I/O tags", 0);
    part_commit(5, pe(40, 2, 60, 1, 1), "one tag over", 6);
    part_commit(7, pe(30, 2, 50, 1, top), "own limit replaced, not added", 0);
    part_commit(7, pe(30, 2, 50, 1, top + 1), "own limit one over", 6);
    part_commit(7, pe(30, 2, 50, 1, top - 1), "one tag under", 0);
    part_commit(5, pe(40, 2, 60, 1, 1), "the last tag", 0);
    part_commit(5, pe(40, 2, 60, 1, 2), "one past the last tag", 6);
    part_commit(5, pe(40, 2, 60, 1, 4095), "limit at the field maximum", 6);
    part_commit(5, pe(0, 0, 0, 0, 0), "emptied", 0);
    part_commit(5, pe(40, 2, 60, 1, 1), "the freed tag", 0);
    vinit_check("limit sum");

    // Rule 1, and the bits above the function field
    if (NumFunctions < 32) begin
      part_commit(NumFunctions, pe(100 % NumQueues, 2, 100 % NumVectors, 1, 1), "first function past the last", 1);
      part_commit(31, pe(0, 0, 0, 0, 0), "function 31", 1);
    end
    part_commit(32'hA5A5_A5A0 | 32'd6, pe(0, 0, 0, 0, 0), "reserved bits set", 0);
    part_commit(NumFunctions - 1, pe(0, 0, 0, 0, 0), "last function", 0);
    vinit_check("function numbers");
    part_read_all("after the directed commits");

    // A controller reset keeps the table and the stage
    ctrl.data_abort <= 1'b1;
    @(posedge clk);
    ctrl.clear <= 1'b1;
    @(posedge clk);
    ctrl.clear <= 1'b0;
    repeat (4) @(posedge clk);
    ctrl.data_abort <= 1'b0;
    part_read_all("after a controller reset");
    apb_expect(ApbPartQueues, stage_queues_m, "ApbPartQueues after a controller reset");
  endtask

  // A commit written while the initializer runs waits for its end, and its checks see
  // the state of that moment
  task automatic part_init_hold();
    longint unsigned ready_cycle;
    vinit_wait_idle();
    init_extra = 300;
    part_commit(6, pe(18, 4, 39, 3, 10), "commit that starts a long initializer", 0);
    repeat (2) @(posedge clk);
    part_read_entry(6, "function whose initializer runs", 6);
    part_read_entry(2, "function whose initializer does not run", 6);

    // VF 5 enabled as its commit is written, disabled before the initializer ends
    fn_enabled[5] <= 1'b1;
    fork
      begin
        repeat (40) @(posedge clk);
        fn_enabled[5] <= 1'b0;
      end
    join_none
    part_commit(5, pe(40, 2, 60, 1, 1), "commit held, disabled meanwhile", 0);
    ready_cycle = cycle;
    if (ready_cycle <= last_busy_cycle + 1) begin
      fail($sformatf("held commit answered in cycle %0d, initializer busy until %0d", ready_cycle,
                     last_busy_cycle));
    end
    if (wait_cycles < 200) fail($sformatf("held commit waited only %0d cycles", wait_cycles));
    part_read_entry(6, "after the initializer");

    // VF 4 disabled as its commit is written, enabled before the initializer ends
    init_extra = 100;
    part_commit(3, pe(11, 5, 10, 2, 10), "commit that starts the next initializer", 0);
    fork
      begin
        repeat (30) @(posedge clk);
        fn_enabled[4] <= 1'b1;
      end
    join_none
    part_commit(4, pe(NumQueues - 4, 2, NumVectors - 2, 1, 10), "commit held, enabled meanwhile", 2);
    fn_enabled[4] <= 1'b0;

    // An initializer request that is not taken holds the next commit as well
    init_extra = 0;
    vinit_wait_idle();
    vinit_ready <= 1'b0;
    part_commit(4, pe(NumQueues - 4, 2, NumVectors - 2, 1, 10), "commit whose request waits", 0);
    fork
      begin
        repeat (60) @(posedge clk);
        vinit_ready <= 1'b1;
      end
    join_none
    part_commit(3, pe(11, 5, 10, 2, 10), "commit behind a waiting request", 0);
    if (wait_cycles < 50) fail($sformatf("commit behind a waiting request waited %0d cycles",
                                         wait_cycles));

    // An empty entry asks for no initializer and holds nothing
    vinit_wait_idle();
    part_commit(4, pe(0, 0, 0, 0, 0), "empty entry", 0);
    part_commit(4, pe(NumQueues - 4, 2, NumVectors - 2, 1, 10), "right behind an empty entry", 0);
    if (wait_cycles > 4) fail($sformatf("commit behind an empty entry waited %0d cycles", wait_cycles));
    vinit_check("initializer hold");
  endtask

  // Random commits against the model, with random enables and resets
  task automatic part_random(input int unsigned count);
    int unsigned span_q;
    int unsigned span_v;
    int unsigned span_l;
    span_q = (2 * NumQueues) / NumFunctions + 2;
    span_v = (2 * NumVectors) / NumFunctions + 1;
    span_l = (2 * SpecIoTags) / NumFunctions + 1;
    for (int i = 0; i < count; i++) begin
      part_entry_t s;
      logic [31:0] fn_word;
      int unsigned pick;
      fn_word = ($urandom_range(9, 0) == 0) ? $urandom() : 32'($urandom_range(NumFunctions - 1, 0));
      pick = $urandom_range(19, 0);
      if (pick < 3) begin
        s = pe($urandom_range(1023, 0), 0, $urandom_range(1023, 0), 0, 0);
      end else if (pick < 16) begin
        s.nq = $urandom_range(span_q, 2);
        s.nv = $urandom_range(span_v, 1);
        s.q0 = $urandom_range(NumQueues - 1, 0);
        s.v0 = $urandom_range(NumVectors - 1, 0);
        if (s.q0 + s.nq > NumQueues && $urandom_range(1, 0)) s.q0 = NumQueues - s.nq;
        if (s.v0 + s.nv > NumVectors && $urandom_range(1, 0)) s.v0 = NumVectors - s.nv;
        s.limit = $urandom_range(span_l, 1);
      end else begin
        s = pe($urandom_range(1023, 0), $urandom_range(4, 0), $urandom_range(1023, 0),
               $urandom_range(3, 0), $urandom_range(4095, 0));
        if ($urandom_range(1, 0)) s.limit = $urandom_range(2, 0);
      end
      for (int f = 0; f < NumFunctions; f++) begin
        fn_enabled[f] <= ($urandom_range(7, 0) == 0);
        fn_in_reset[f] <= ($urandom_range(15, 0) == 0);
      end
      init_extra = $urandom_range(3, 0);
      part_commit(fn_word, s, "random commit");
      if ($urandom_range(3, 0) == 0) begin
        vinit_wait_idle();
        part_read_entry($urandom_range(NumFunctions - 1, 0), "random read");
      end
    end
    fn_enabled <= '0;
    fn_in_reset <= '0;
    vinit_wait_idle();
    vinit_check("random commits");
    part_read_all("after the random commits");
  endtask

  // Staging registers take strobed bytes, the commit reads 0, entries ignore writes,
  // and the words around the map are unmapped
  task automatic stage_random_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] fields,
                                    input string name, inout logic [31:0] model);
    logic [31:0] wdata;
    logic [31:0] unused_rdata;
    logic [3:0] strb;
    bit err;
    wdata = $urandom();
    strb  = 4'($urandom());
    apb(1'b1, addr, wdata, strb, unused_rdata, err);
    if (err) fail($sformatf("%s write refused", name));
    model = ((model & ~strobe_mask(strb)) | (wdata & strobe_mask(strb))) & fields;
  endtask

  task automatic part_register_tests();
    logic [31:0] rdata;
    for (int i = 0; i < 40; i++) begin
      stage_random_write(ApbPartQueues, RangeFields, "ApbPartQueues", stage_queues_m);
      stage_random_write(ApbPartVectors, RangeFields, "ApbPartVectors", stage_vectors_m);
      stage_random_write(ApbPartLimit, LimitFields, "ApbPartLimit", stage_limit_m);
      apb_expect(ApbPartQueues, stage_queues_m, "ApbPartQueues after a strobed write");
      apb_expect(ApbPartVectors, stage_vectors_m, "ApbPartVectors after a strobed write");
      apb_expect(ApbPartLimit, stage_limit_m, "ApbPartLimit after a strobed write");
    end

    // A commit of the strobed stage is checked as staged
    part_commit(4, pe(stage_queues_m[9:0], stage_queues_m[25:16], stage_vectors_m[9:0],
                      stage_vectors_m[25:16], stage_limit_m[11:0]), "commit of a strobed stage", -1,
                1'b0);
    vinit_wait_idle();
    vinit_check("strobed stage");

    apb_expect(ApbPartCommit, 32'h0, "ApbPartCommit read");
    for (int i = 0; i < 20; i++) begin
      int unsigned fn = $urandom_range(NumFunctions - 1, 0);
      apb_wr(entry_addr(fn, $urandom_range(3, 0)), $urandom());
    end
    part_read_all("after writes to the read-only entries");

    foreach (part_unmapped[i]) begin
      apb_rd(part_unmapped[i], rdata, 1'b1);
      if (rdata != 0) fail($sformatf("unmapped %h read %h", part_unmapped[i], rdata));
      apb_wr(part_unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end
    part_read_all("after writes to unmapped words");
  endtask

  // ---------------------------------------------------------------------------
  // PER-FUNCTION SETTINGS
  // ---------------------------------------------------------------------------
  logic [31:0] arb_m[NumFunctions];
  logic [31:0] coal_m[NumFunctions];

  task automatic fn_cfg_check(input string what);
    for (int f = 0; f < NumFunctions; f++) begin
      hn_fn_cfg_t want;
      want.arb_burst = arb_m[f][2:0];
      want.arb_low = arb_m[f][15:8];
      want.arb_mid = arb_m[f][23:16];
      want.arb_high = arb_m[f][31:24];
      want.coal_thr = coal_m[f][7:0];
      want.coal_time = coal_m[f][15:8];
      if (fn_cfg[f] !== want) fail($sformatf("%s: fn_cfg_o[%0d] %p, expected %p", what, f, fn_cfg[f], want));
    end
    if ((fw_cfg.arb_burst !== arb_m[0][2:0]) || (fw_cfg.coal_thr !== coal_m[0][7:0]) ||
        (fw_cfg.arb_high !== arb_m[0][31:24]) || (fw_cfg.coal_time !== coal_m[0][15:8])) begin
      fail($sformatf("%s: fw_cfg_o is not the PF's setting", what));
    end
  endtask

  task automatic fn_cfg_read_all(input string what);
    for (int f = 0; f < NumFunctions; f++) begin
      apb_expect(ApbFnArbBase + ApbAddrW'(4 * f), arb_m[f], $sformatf("%s: ApbFnArb %0d", what, f));
      apb_expect(ApbFnCoalesceBase + ApbAddrW'(4 * f), coal_m[f], $sformatf("%s: ApbFnCoalesce %0d",
                                                                             what, f));
    end
    apb_expect(ApbArb, arb_m[0], $sformatf("%s: ApbArb", what));
    apb_expect(ApbCoalesce, coal_m[0], $sformatf("%s: ApbCoalesce", what));
    fn_cfg_check(what);
  endtask

  task automatic fn_cfg_tests();
    logic [31:0] rdata;
    logic [31:0] unused_rdata;
    bit err;
    apb_wr(ApbArb, 32'h3);
    apb_wr(ApbCoalesce, 32'h0);
    for (int f = 0; f < NumFunctions; f++) begin
      arb_m[f]  = 32'h3;
      coal_m[f] = 32'h0;
    end
    fn_cfg_read_all("settings at their reset values");
    for (int i = 0; i < 300; i++) begin
      int unsigned f;
      bit coalesce;
      logic [ApbAddrW-1:0] addr;
      logic [31:0] wdata;
      logic [3:0] strb;
      f = $urandom_range(NumFunctions - 1, 0);
      coalesce = $urandom_range(1, 0);
      wdata = $urandom();
      strb = ($urandom_range(1, 0) == 0) ? 4'hF : 4'($urandom());
      if ((f == 0) && $urandom_range(1, 0)) addr = coalesce ? ApbCoalesce : ApbArb;
      else addr = (coalesce ? ApbFnCoalesceBase : ApbFnArbBase) + ApbAddrW'(4 * f);
      apb(1'b1, addr, wdata, strb, unused_rdata, err);
      if (err) fail($sformatf("setting write to %h refused", addr));
      if (coalesce) begin
        coal_m[f] = ((coal_m[f] & ~strobe_mask(strb)) | (wdata & strobe_mask(strb))) & 32'hFFFF;
      end else begin
        arb_m[f] = ((arb_m[f] & ~strobe_mask(strb)) | (wdata & strobe_mask(strb))) & 32'hFFFF_FF07;
      end
      fn_cfg_check("after a setting write");
      if ($urandom_range(7, 0) == 0) begin
        f = $urandom_range(NumFunctions - 1, 0);
        apb_expect(ApbFnArbBase + ApbAddrW'(4 * f), arb_m[f], "random ApbFnArb read");
      end
    end
    fn_cfg_read_all("after random setting writes");
    if (NumFunctions < 32) begin
      apb_rd(ApbFnArbBase + ApbAddrW'(4 * NumFunctions), rdata, 1'b1);
      apb_rd(ApbFnCoalesceBase + ApbAddrW'(4 * NumFunctions), rdata, 1'b1);
      apb_wr(ApbFnArbBase + ApbAddrW'(4 * NumFunctions), 32'hFFFF_FFFF, 1'b1);
    end
    apb_rd(12'h900, rdata, 1'b1);
    fn_cfg_read_all("after unmapped setting words");
  endtask

  // ---------------------------------------------------------------------------
  // RESET EVENTS AND ACKNOWLEDGEMENTS
  // ---------------------------------------------------------------------------
  // A function reset shows its function and FLR bit in the enterprise build. The boot
  // build has whole-block resets only.
  task automatic rst_status_tests();
    hn_fn_t fn;
    int unsigned acks;
    fn = SriovEn ? hn_fn_t'(NumFunctions - 1) : '0;
    acks = rst_acks;
    fw_rst_fn <= fn;
    fw_rst_flr <= 1'b1;
    fw_rst_event <= 1'b1;
    @(posedge clk);
    apb_expect(ApbRstStatus, SriovEn ? {11'd0, 5'(fn), 13'd0, 3'b101} : 32'h3, "ApbRstStatus of an FLR");
    fw_rst_flr <= 1'b0;
    @(posedge clk);
    apb_expect(ApbRstStatus, SriovEn ? {11'd0, 5'(fn), 13'd0, 3'b001} : 32'h3,
               "ApbRstStatus of a function reset");
    apb_wr(ApbRstAck, 32'h0);
    @(posedge clk);
    if (rst_acks != acks + 1) fail("reset event of a function not acknowledged");
    fw_rst_event <= 1'b0;
    fw_rst_fn <= '0;
    @(posedge clk);
    apb_expect(ApbRstStatus, 32'h0, "ApbRstStatus with no event");
    apb_wr(ApbIrqStatus, 32'hF);
  endtask

  // ack_fn counts on the ACK of a flush SQ, a shutdown and a flush function, and reads
  // 0 on the ACK of a flush-all and always in the boot build
  task automatic ack_fn_tests();
    hn_ctl_kind_e kinds[5];
    kinds = '{CtlFlushSq, CtlShutdown, CtlShutdownAbrupt, hn_ctl_kind_e'(3'd5), CtlFlushAll};
    foreach (kinds[i]) begin
      hn_be_rsp_t r;
      int unsigned base;
      int unsigned waited;
      hn_fn_t want;
      r = '0;
      r.kind = RspAck;
      r.ack_kind = kinds[i];
      r.ack_sqid = QidW'($urandom());
      r.ack_fn = hn_fn_t'($urandom_range((1 << FnW) - 1, 1));
      want = (SriovEn && (kinds[i] != CtlFlushAll)) ? r.ack_fn : '0;
      base = acks_seen;
      ftl_send(r);
      waited = 0;
      while (acks_seen == base) begin
        @(posedge clk);
        if (++waited > 20) break;
      end
      if (acks_seen != base + 1) fail($sformatf("ACK of kind %0d not delivered", kinds[i]));
      else if ((ack.ack_kind !== kinds[i]) || (ack.ack_sqid !== r.ack_sqid) || (ack.ack_fn !== want)) begin
        fail($sformatf("ACK of kind %0d delivered as %p, ack_fn expected %0d", kinds[i], ack, want));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // SR-IOV REGISTERS
  // ---------------------------------------------------------------------------
  task automatic sriov_tests();
    rst_status_tests();
    ack_fn_tests();
    if (SriovEn) begin
      part_unmapped = '{12'h4DC, 12'h4F0, 12'h4F4, 12'h4F8, 12'h4FC, 12'h700, 12'h7FC, 12'h900};
      if (NumFunctions < 32) begin
        part_unmapped.push_back(entry_addr(NumFunctions, 0));
        part_unmapped.push_back(entry_addr(NumFunctions, 3));
        part_unmapped.push_back(12'h6FC);
      end
      pm_reset();
      part_directed();
      part_init_hold();
      part_register_tests();
      part_random(400);
      fn_cfg_tests();
      $display("partition commits: %0d accepted, refused by rule 1 to 6: %0d %0d %0d %0d %0d %0d",
               rule_hits[0], rule_hits[1], rule_hits[2], rule_hits[3], rule_hits[4], rule_hits[5],
               rule_hits[6]);
      for (int r = 0; r < 7; r++) begin
        if ((rule_hits[r] == 0) && !((r == 1) && (NumFunctions == 32))) begin
          fail($sformatf("no commit met rule %0d", r));
        end
      end
    end else begin
      // None of the SR-IOV offsets is in the boot build's map
      logic [ApbAddrW-1:0] offsets[$];
      logic [31:0] rdata;
      offsets = '{ApbPartQueues, ApbPartVectors, ApbPartLimit, ApbPartCommit, ApbPartEntryBase,
                  ApbPartEntryBase + 12'hC, 12'h6FC, ApbFnArbBase, ApbFnArbBase + 12'h4, 12'h87C,
                  ApbFnCoalesceBase, ApbFnCoalesceBase + 12'h4, 12'h8FC};
      apb_wr(ApbArb, 32'h3);
      apb_wr(ApbCoalesce, 32'h0);
      foreach (offsets[i]) begin
        apb_wr(offsets[i], 32'hFFFF_FFFF, 1'b1);
        apb_rd(offsets[i], rdata, 1'b1);
        if (rdata != 0) fail($sformatf("boot build read %h from %h", rdata, offsets[i]));
      end
      apb_expect(ApbArb, 32'h3, "ApbArb after writes to ApbFnArb offsets");
      apb_expect(ApbCoalesce, 32'h0, "ApbCoalesce after writes to ApbFnCoalesce offsets");
      pm_reset();
      part_check_ports(part, "boot build");
      for (int f = 0; f < NumFunctions; f++) begin
        arb_m[f]  = 32'h3;
        coal_m[f] = 32'h0;
      end
      fn_cfg_check("boot build");
    end
  endtask

  // After rst_ni the table, stage and settings are back at their reset values, and the
  // reset event is a whole-block one whatever the function inputs say
  task automatic sriov_after_reset();
    fw_rst_event <= 1'b1;
    fw_rst_fn <= '1;
    fw_rst_flr <= 1'b1;
    @(posedge clk);
    apb_expect(ApbRstStatus, 32'h3, "ApbRstStatus after a second rst_ni");
    apb_wr(ApbRstAck, 32'h0);
    fw_rst_event <= 1'b0;
    fw_rst_fn <= '0;
    fw_rst_flr <= 1'b0;
    if (SriovEn) begin
      pm_reset();
      part_read_all("after a second rst_ni");
      apb_expect(ApbPartQueues, 32'h0, "ApbPartQueues after a second rst_ni");
      apb_expect(ApbPartLimit, 32'h0, "ApbPartLimit after a second rst_ni");
      for (int f = 0; f < NumFunctions; f++) begin
        arb_m[f]  = 32'h3;
        coal_m[f] = 32'h0;
      end
      fn_cfg_read_all("after a second rst_ni");
    end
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
    apb_expect(ApbId, {16'h484E, 3'd0, 5'(NumFunctions - 1), 7'd0, Enterprise}, "ApbId");
    apb_expect(ApbIrqStatus, 32'h8, "ApbIrqStatus after reset");
    apb_expect(ApbIrqEnable, 32'h0, "ApbIrqEnable after reset");
    apb_expect(ApbRstStatus, 32'h3, "ApbRstStatus with the reset event after rst_ni");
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
      c.fmt = '0;
      c.fn = SriovEn ? hn_fn_t'($urandom()) : '0;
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
      apb_expect(ApbMbxTag, {5'(cmds[0].fn), 7'd0, cmds[0].gen, 16'(cmds[0].tag)}, "ApbMbxTag");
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
        want[s].fn = SriovEn ? hn_fn_t'($urandom()) : '0;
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
          if (!found && !got[s] && (code == code_word(want[s])) && (arg == want[s].arg)) begin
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
          e.fn = SriovEn ? hn_fn_t'($urandom()) : '0;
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
        end else if ((code != code_word(raised[s][0])) || (arg != raised[s][0].arg)) begin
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
      e.fn = SriovEn ? hn_fn_t'($urandom()) : '0;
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
      apb_expect(ApbEvtCode, code_word(evts[0]), "ApbEvtCode");
      apb_expect(ApbEvtArg, evts[0].arg, "ApbEvtArg");
      apb_wr(ApbEvtPop, 32'h0);
      void'(evts.pop_front());
    end
    apb_expect(ApbEvtStatus, 32'h0, "ApbEvtStatus drained");
    apb_expect(ApbEvtCode, 32'h0, "ApbEvtCode empty");

    send_cmds(40);
    ns_fmt_tests();
    sriov_tests();

    repeat (10) @(posedge clk);
    if (!idle) fail("not idle at the end");
    ns_reset_test();
    sriov_after_reset();
    if (cmd_seen != 40) fail($sformatf("%0d commands on be_cmd, 40 sent", cmd_seen));
    if (PiEn && (ns_refused == 0 || ns_taken == 0)) fail("format writes not both taken and refused");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL with %0d errors", errors);
    $finish;
  end

  always @(posedge clk) if (cycle > Watchdog) $fatal(1, "watchdog");

endmodule
