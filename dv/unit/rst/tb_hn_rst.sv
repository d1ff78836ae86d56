// Self-checking testbench of the reset and error controller: fatal causes, events and shutdown.
`timescale 1ns / 1ps

module tb_hn_rst;
  import hn_pkg::*;

  localparam longint unsigned Watchdog = 200000;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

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
  hn_cc_t cc = '0;
  hn_aqa_t aqa = '0;
  hn_part_t pf_part = part_reset(0);
  hn_csts_t csts;
  hn_ctrl_t ctrl;

  logic sq_op_valid;
  hn_sq_op_t sq_op;
  logic sq_rsp_valid = 1'b0;
  hn_sq_rsp_t sq_rsp = '0;
  logic cq_op_valid;
  hn_cq_op_t cq_op;
  logic cq_rsp_valid = 1'b0;
  hn_cq_rsp_t cq_rsp = '0;

  logic ctl_valid;
  hn_be_ctl_t ctl;
  logic ack_valid = 1'b0;
  hn_be_rsp_t ack = '0;
  logic fw_rst_event;
  logic fw_rst_ack = 1'b0;

  logic [TagW:0] active_cmds = '0;
  logic [TagW:0] page_parked = '0;
  logic [NumIdle-1:0] idle = '1;
  logic fetch_quiet = 1'b1;
  logic [NumFatal-1:0] fatal = '0;
  logic [NumAxiFatal-1:0][1:0] fatal_resp = '0;
  logic evt_valid;
  hn_event_t evt;

  hn_rst u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cc_i          (cc),
      .cc_write_i    (1'b0),
      .aqa_i         (aqa),
      .asq_i         (64'h1000),
      .acq_i         (64'h2000),
      .part_i        (pf_part),
      .csts_o        (csts),
      .ctrl_o        (ctrl),
      .sq_op_valid_o (sq_op_valid),
      .sq_op_ready_i (1'b1),
      .sq_op_o       (sq_op),
      .sq_rsp_valid_i(sq_rsp_valid),
      .sq_rsp_i      (sq_rsp),
      .cq_op_valid_o (cq_op_valid),
      .cq_op_ready_i (1'b1),
      .cq_op_o       (cq_op),
      .cq_rsp_valid_i(cq_rsp_valid),
      .cq_rsp_i      (cq_rsp),
      .ctl_valid_o   (ctl_valid),
      .ctl_ready_i   (1'b1),
      .ctl_o         (ctl),
      .ack_valid_i   (ack_valid),
      .ack_i         (ack),
      .fw_rst_event_o(fw_rst_event),
      .fw_rst_ack_i  (fw_rst_ack),
      .cmd_drained_i (1'b1),
      .active_cmds_i (active_cmds),
      .page_parked_i (page_parked),
      .idle_i        (idle),
      .fetch_quiet_i (fetch_quiet),
      .fatal_i       (fatal),
      .fatal_resp_i  (fatal_resp),
      .evt_valid_o   (evt_valid),
      .evt_ready_i   (1'b1),
      .evt_o         (evt)
  );

  // ---------------------------------------------------------------------------
  // MODELS
  // ---------------------------------------------------------------------------
  // Admin queue creation answered two cycles after each op
  always @(posedge clk) begin
    sq_rsp_valid <= 1'b0;
    cq_rsp_valid <= 1'b0;
    if (sq_op_valid) begin
      repeat (2) @(posedge clk);
      sq_rsp_valid <= 1'b1;
      sq_rsp.kind <= SqOpCreate;
      sq_rsp.src <= SrcRst;
      sq_rsp.ok <= 1'b1;
    end
    if (cq_op_valid) begin
      repeat (2) @(posedge clk);
      cq_rsp_valid <= 1'b1;
      cq_rsp.kind <= CqOpCreate;
      cq_rsp.src <= SrcRst;
      cq_rsp.ok <= 1'b1;
    end
  end

  // Flush-all and shutdown answered by the FTL, the reset event by firmware
  bit hold_ack = 1'b0;
  bit hold_fw_ack = 1'b0;  // firmware alone holds its acknowledgement
  int unsigned flushes = 0;
  int unsigned shutdowns = 0;
  int unsigned ack_wait = 0;
  hn_ctl_kind_e ack_kind = CtlFlushAll;
  longint unsigned shutdown_cycle = 0;
  hn_ctl_kind_e shutdown_kind = CtlShutdown;

  always @(posedge clk) begin
    ack_valid  <= 1'b0;
    fw_rst_ack <= 1'b0;
    if (rst_n && ctl_valid && ((ctl.kind == CtlFlushAll) || (ctl.kind == CtlShutdown) ||
                               (ctl.kind == CtlShutdownAbrupt))) begin
      if (ctl.kind == CtlFlushAll) flushes++;
      else begin
        shutdowns++;
        shutdown_cycle = cycle;
        shutdown_kind = ctl.kind;
      end
      ack_kind = ctl.kind;
      ack_wait = 6;
    end else if (ack_wait > 1) begin
      ack_wait--;
    end else if ((ack_wait == 1) && !hold_ack) begin
      ack_wait = 0;
      ack_valid <= 1'b1;
      ack.kind <= RspAck;
      ack.ack_kind <= ack_kind;
    end
    if (rst_n && fw_rst_event && !fw_rst_ack && !hold_ack && !hold_fw_ack) fw_rst_ack <= 1'b1;
  end

  hn_event_t events[$];

  always @(posedge clk) if (rst_n && evt_valid) events.push_back(evt);

  int unsigned clears = 0;
  longint unsigned clear_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && ctrl.clear) begin
      clears++;
      clear_cycle = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // STEPS
  // ---------------------------------------------------------------------------
  task automatic enable();
    int unsigned n = 0;
    cc.mps = 4'd0;
    cc.css = 3'd0;
    cc.ams = 3'd0;
    cc.iosqes = 4'd6;
    cc.iocqes = 4'd4;
    aqa.asqs = 12'd31;
    aqa.acqs = 12'd31;
    cc.en = 1'b1;
    while (csts.rdy !== 1'b1) begin
      @(posedge clk);
      n++;
      if (n > 200) begin
        fail("CSTS.RDY not set by the enable");
        return;
      end
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic clear_enable();
    int unsigned n = 0;
    cc.en = 1'b0;
    @(posedge clk);
    while (csts.rdy || csts.cfs || fw_rst_event) begin
      @(posedge clk);
      n++;
      if (n > 500) begin
        fail("controller reset did not finish");
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic pulse(input int unsigned source, input logic [1:0] resp);
    fatal[source] <= 1'b1;
    if (source < NumAxiFatal) fatal_resp[source] <= resp;
    @(posedge clk);
    fatal[source] <= 1'b0;
  endtask

  function automatic hn_event_t axi_evt(input int unsigned source, input logic [1:0] resp);
    hn_event_t e;
    e.code = EvtFatalAxi;
    e.arg  = {22'd0, resp, 6'd0, 2'(source)};
    e.fn   = '0;
    return e;
  endfunction

  task automatic expect_events(input hn_event_t want[$], input string what);
    repeat (6) @(posedge clk);
    if (events.size() != want.size()) begin
      fail($sformatf("%s: %0d events, expected %0d", what, events.size(), want.size()));
    end else begin
      foreach (want[i]) begin
        if (events[i] !== want[i]) begin
          fail($sformatf("%s: event %0d is %p, expected %p", what, i, events[i], want[i]));
        end
      end
    end
    events.delete();
  endtask

  task automatic expect_fatal(input bit on, input string what);
    if (csts.cfs !== on) fail($sformatf("%s: CSTS.CFS %b", what, csts.cfs));
    if (ctrl.fetch_en === on) fail($sformatf("%s: fetch_en %b", what, ctrl.fetch_en));
    if (ctrl.post_en === on) fail($sformatf("%s: post_en %b", what, ctrl.post_en));
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    hn_event_t want[$];

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (40) @(posedge clk);
    if (flushes != 1) fail($sformatf("%0d flush-all messages after rst_ni", flushes));
    if (csts !== '0) fail("CSTS not 0 after the power-on handshake");

    // Each AXI source with each response: CFS, fatal state and one event
    for (int source = 0; source < NumAxiFatal; source++) begin
      for (int r = 0; r < 2; r++) begin
        logic [1:0] resp;
        resp = (r == 0) ? RespSlvErr : RespDecErr;
        enable();
        expect_fatal(1'b0, "running");
        pulse(source, resp);
        repeat (3) @(posedge clk);
        expect_fatal(1'b1, $sformatf("after an AXI error of source %0d", source));
        want.delete();
        want.push_back(axi_evt(source, resp));
        expect_events(want, $sformatf("first AXI error of source %0d", source));

        // later errors of any source queue no event
        for (int other = 0; other < NumAxiFatal; other++) pulse(other, RespDecErr);
        want.delete();
        expect_events(want, "AXI errors in the fatal state");
        clear_enable();
        if (csts.cfs !== 1'b0) fail("CSTS.CFS kept by the controller reset");
      end
    end

    // Errors of several sources in one cycle: one event, naming one of them
    enable();
    fatal_resp[FatalFetch] <= RespDecErr;
    fatal_resp[FatalCpl] <= RespSlvErr;
    fatal_resp[FatalQctx] <= RespDecErr;
    fatal <= '1;
    @(posedge clk);
    fatal <= '0;
    repeat (6) @(posedge clk);
    if (events.size() != 1) begin
      fail($sformatf("%0d events for simultaneous AXI errors", events.size()));
    end else if (!((events[0] == axi_evt(
            FatalFetch, RespDecErr
        )) || (events[0] == axi_evt(
            FatalCpl, RespSlvErr
        )) || (events[0] == axi_evt(
            FatalQctx, RespDecErr
        )))) begin
      fail($sformatf("simultaneous AXI errors gave %p", events[0]));
    end
    events.delete();
    expect_fatal(1'b1, "simultaneous AXI errors");
    clear_enable();

    // A protocol violation and an unknown kind set the fatal state with no event here,
    // and a later AXI error still queues its event
    for (int source = FatalTrk; source < NumFatal; source++) begin
      enable();
      pulse(source, '0);
      repeat (3) @(posedge clk);
      expect_fatal(1'b1, $sformatf("after fatal cause %0d", source));
      want.delete();
      expect_events(want, $sformatf("fatal cause %0d", source));
      pulse(FatalCpl, RespSlvErr);
      want.push_back(axi_evt(FatalCpl, RespSlvErr));
      expect_events(want, "AXI error after another fatal cause");
      clear_enable();
    end

    // Errors while the controller reset runs change nothing
    enable();
    hold_ack = 1'b1;
    cc.en = 1'b0;
    repeat (10) @(posedge clk);
    if (csts.rdy !== 1'b1) fail("CSTS.RDY cleared before the handshakes");
    for (int source = 0; source < NumFatal; source++) pulse(source, RespDecErr);
    repeat (3) @(posedge clk);
    if (csts.cfs !== 1'b0) fail("an error during the controller reset set CSTS.CFS");
    want.delete();
    expect_events(want, "errors during the controller reset");
    hold_ack = 1'b0;
    clear_enable();

    // Unsupported enable values queue EvtBadEnable with the failed checks
    cc.mps = 4'd15;
    cc.ams = 3'd7;
    aqa.asqs = 12'd0;
    aqa.acqs = 12'd31;
    cc.en = 1'b1;
    repeat (10) @(posedge clk);
    if (csts.cfs !== 1'b1 || csts.rdy !== 1'b0) fail("bad enable: CSTS.CFS or CSTS.RDY wrong");
    want.delete();
    want.push_back('{code: EvtBadEnable, arg: 32'b01101, fn: '0});
    expect_events(want, "bad enable");
    clear_enable();

    // An empty partition entry of the PF fails its enable in the enterprise build
    pf_part = '0;
    pf_part.first_qp = 1;
    pf_part.first_vec = 1;
    if (SriovEn) begin
      cc.mps = 4'd0;
      cc.css = 3'd0;
      cc.ams = 3'd0;
      aqa.asqs = 12'd31;
      aqa.acqs = 12'd31;
      cc.en = 1'b1;
      repeat (10) @(posedge clk);
      if (csts.cfs !== 1'b1 || csts.rdy !== 1'b0) fail("empty entry: CSTS.CFS or CSTS.RDY wrong");
      want.delete();
      want.push_back('{code: EvtBadEnable, arg: 32'h20, fn: '0});
      expect_events(want, "enable on an empty entry");
      clear_enable();
    end else begin
      enable();
      clear_enable();
    end
    pf_part = part_reset(0);

    // After a full run the one-shot is armed again
    enable();
    pulse(FatalQctx, RespSlvErr);
    want.delete();
    want.push_back(axi_evt(FatalQctx, RespSlvErr));
    expect_events(want, "AXI error after a bad enable and a reset");
    clear_enable();

    // Normal shutdown: CtlShutdown waits for fetch to stay idle and for every
    // command at the FTL or the admin engine to have its CQ entry written
    enable();
    idle[IdleFetch] <= 1'b0;
    active_cmds <= 3;
    cc.shn = ShnNormal;
    repeat (4) @(posedge clk);
    if (csts.shst !== ShstOccuring) fail($sformatf("SHST %b after SHN 01b", csts.shst));
    if (ctrl.fetch_en !== 1'b0) fail("fetch_en kept during the shutdown");
    active_cmds <= 0;
    repeat (20) @(posedge clk);
    if (shutdowns != 0) fail("CtlShutdown offered while fetch was busy");
    idle[IdleFetch] <= 1'b1;
    active_cmds <= 1;
    repeat (20) @(posedge clk);
    if (shutdowns != 0) fail("CtlShutdown offered with a command open");
    if (csts.shst !== ShstOccuring) fail("SHST complete with a command open");
    active_cmds <= 0;
    begin
      longint unsigned zero_cycle;
      zero_cycle = cycle;
      repeat (20) @(posedge clk);
      if (shutdowns != 1) fail($sformatf("%0d CtlShutdown messages", shutdowns));
      else if (shutdown_cycle <= zero_cycle) fail("CtlShutdown offered before the count reached 0");
    end
    if (csts.shst !== ShstComplete) fail($sformatf("SHST %b after the shutdown ACK", csts.shst));

    // Fetch turning idle in the cycle the count drops still waits its settle time
    cc.shn = ShnNone;
    clear_enable();
    shutdowns = 0;
    enable();
    idle[IdleFetch] <= 1'b0;
    cc.shn = ShnNormal;
    repeat (6) @(posedge clk);
    idle[IdleFetch] <= 1'b1;
    active_cmds <= 0;
    @(posedge clk);
    idle[IdleFetch] <= 1'b0;
    active_cmds <= 1;
    repeat (10) @(posedge clk);
    if (shutdowns != 0) fail("CtlShutdown offered on a single idle cycle of fetch");
    idle[IdleFetch] <= 1'b1;
    active_cmds <= 0;
    repeat (20) @(posedge clk);
    if (shutdowns != 1) fail($sformatf("%0d CtlShutdown messages after fetch settled", shutdowns));
    if (csts.shst !== ShstComplete) fail("SHST not complete after fetch settled");
    cc.shn = ShnNone;
    clear_enable();

    // Entries parked for a CQ page stay counted, and the shutdown completes
    // without them. It waits while any other command is open.
    shutdowns = 0;
    enable();
    active_cmds <= 4;
    page_parked <= 2;
    cc.shn = ShnNormal;
    repeat (20) @(posedge clk);
    if (shutdowns != 0) fail("CtlShutdown offered with two commands open beside two parked");
    active_cmds <= 3;
    repeat (20) @(posedge clk);
    if (shutdowns != 0) fail("CtlShutdown offered with one command open beside two parked");
    page_parked <= 3;
    begin
      longint unsigned parked_cycle;
      parked_cycle = cycle;
      repeat (20) @(posedge clk);
      if (shutdowns != 1) fail($sformatf("%0d CtlShutdown messages with every open command parked", shutdowns));
      else if (shutdown_cycle <= parked_cycle) fail("CtlShutdown offered before every open command was parked");
    end
    if (csts.shst !== ShstComplete) fail("SHST not complete with every open command parked");

    // The parked entries post later, and nothing more is offered
    active_cmds <= 1;
    page_parked <= 1;
    repeat (4) @(posedge clk);
    active_cmds <= 0;
    page_parked <= 0;
    repeat (20) @(posedge clk);
    if (shutdowns != 1) fail($sformatf("%0d CtlShutdown messages after the parked entries posted", shutdowns));
    if (csts.shst !== ShstComplete) fail("SHST left complete after the parked entries posted");
    cc.shn = ShnNone;
    clear_enable();

    // A fatal error stops posting, so the shutdown no longer waits for commands
    shutdowns = 0;
    enable();
    active_cmds <= 5;
    cc.shn = ShnNormal;
    repeat (20) @(posedge clk);
    if (shutdowns != 0) fail("CtlShutdown offered with commands open");
    pulse(FatalTrk, '0);
    repeat (20) @(posedge clk);
    if (shutdowns != 1) fail($sformatf("%0d CtlShutdown messages after a fatal error", shutdowns));
    if (csts.shst !== ShstComplete) fail("SHST not complete after a fatal error");
    active_cmds <= 0;
    cc.shn = ShnNone;
    clear_enable();

    // A normal shutdown with every command done still waits for fetch to report
    // that no SQ read can start
    shutdowns = 0;
    enable();
    fetch_quiet <= 1'b0;
    cc.shn = ShnNormal;
    repeat (30) @(posedge clk);
    if (shutdowns != 0) fail("CtlShutdown offered before fetch reported AR quiet");
    fetch_quiet <= 1'b1;
    repeat (20) @(posedge clk);
    if (shutdowns != 1) fail($sformatf("%0d CtlShutdown messages after AR quiet", shutdowns));
    cc.shn = ShnNone;
    clear_enable();

    // Abrupt shutdown: CtlShutdownAbrupt waits for AR quiet and for nothing else
    shutdowns = 0;
    enable();
    fetch_quiet <= 1'b0;
    idle[IdleFetch] <= 1'b0;
    active_cmds <= 3;
    cc.shn = ShnAbrupt;
    repeat (4) @(posedge clk);
    if (csts.shst !== ShstOccuring) fail($sformatf("SHST %b after SHN 10b", csts.shst));
    if (ctrl.fetch_en !== 1'b0) fail("fetch_en kept during the abrupt shutdown");
    repeat (30) @(posedge clk);
    if (shutdowns != 0) fail("CtlShutdownAbrupt offered before fetch reported AR quiet");
    begin
      longint unsigned quiet_cycle;
      quiet_cycle = cycle;
      fetch_quiet <= 1'b1;
      repeat (20) @(posedge clk);
      if (shutdowns != 1) fail($sformatf("%0d abrupt shutdown messages after AR quiet", shutdowns));
      else begin
        if (shutdown_kind != CtlShutdownAbrupt) fail($sformatf("shutdown message %s for SHN 10b", shutdown_kind.name()));
        if (shutdown_cycle <= quiet_cycle) fail("CtlShutdownAbrupt offered before AR quiet");
        if (shutdown_cycle > quiet_cycle + 8) fail("CtlShutdownAbrupt more than 8 cycles after AR quiet");
      end
    end
    if (csts.shst !== ShstComplete) fail("SHST not complete after the abrupt shutdown ACK");
    active_cmds <= 0;
    idle[IdleFetch] <= 1'b1;
    cc.shn = ShnNone;
    clear_enable();

    // be_done results still waiting hold the controller reset: those of the tracker
    // hold the flush-all, and the table clear also waits for the backend interface
    enable();
    flushes = 0;
    clears  = 0;
    idle[IdleTrk]  <= 1'b0;
    idle[IdleBeif] <= 1'b0;
    cc.en = 1'b0;
    repeat (200) @(posedge clk);
    if (flushes != 0) fail("CtlFlushAll offered while the tracker is busy");
    idle[IdleTrk] <= 1'b1;
    repeat (40) @(posedge clk);
    if (flushes != 1) fail($sformatf("%0d flush-all messages once the tracker is idle", flushes));
    repeat (200) @(posedge clk);
    if (clears != 0) fail("tables cleared while the backend interface is busy");
    if (csts.rdy !== 1'b1) fail("CSTS.RDY cleared while the backend interface is busy");
    begin
      longint unsigned release_cycle;
      release_cycle = cycle;
      idle[IdleBeif] <= 1'b1;
      repeat (20) @(posedge clk);
      if (clears != 1) fail($sformatf("%0d table clears once every unit is idle", clears));
      else if (clear_cycle <= release_cycle)
        fail("tables cleared before the backend interface was idle");
      if (csts.rdy !== 1'b0) fail("CSTS.RDY not cleared once every unit is idle");
    end
    repeat (4) @(posedge clk);

    // The tables are cleared only once firmware has acknowledged the reset event,
    // however long after the flush-all ACK that comes
    enable();
    flushes = 0;
    clears  = 0;
    hold_fw_ack = 1'b1;
    cc.en = 1'b0;
    for (int n = 0; (n < 500) && (flushes == 0); n++) @(posedge clk);
    if (flushes != 1) fail($sformatf("%0d flush-all messages with the firmware ACK held", flushes));
    repeat (300) @(posedge clk);
    if (fw_rst_event !== 1'b1) fail("no reset event waits for firmware");
    if (clears != 0) fail("tables cleared before firmware acknowledged the reset event");
    if (csts.rdy !== 1'b1) fail("CSTS.RDY cleared before firmware acknowledged the reset event");
    begin
      longint unsigned release_cycle;
      release_cycle = cycle;
      hold_fw_ack = 1'b0;
      repeat (40) @(posedge clk);
      if (clears != 1) fail($sformatf("%0d table clears once firmware acknowledged", clears));
      else if (clear_cycle <= release_cycle)
        fail("tables cleared before firmware acknowledged the reset event");
      if (fw_rst_event !== 1'b0) fail("reset event still raised after its acknowledgement");
      if (csts.rdy !== 1'b0) fail("CSTS.RDY not cleared once firmware acknowledged");
    end
    repeat (4) @(posedge clk);

    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL with %0d errors", errors);
    $finish;
  end

  always @(posedge clk) if (cycle > Watchdog) $fatal(1, "watchdog");

endmodule
