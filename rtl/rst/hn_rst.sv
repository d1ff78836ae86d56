// Reset and error controller: enable, controller reset, shutdown and fatal state.
module hn_rst
  import hn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // controller registers
    input  hn_cc_t          cc_i,
    input  logic            cc_write_i,
    input  hn_aqa_t         aqa_i,
    input  logic     [63:0] asq_i,
    input  logic     [63:0] acq_i,
    input  hn_part_t        part_i,      // partition entry of the PF
    output hn_csts_t        csts_o,
    output hn_ctrl_t        ctrl_o,

    // admin queue creation
    output logic       sq_op_valid_o,
    input  logic       sq_op_ready_i,
    output hn_sq_op_t  sq_op_o,
    input  logic       sq_rsp_valid_i,
    input  hn_sq_rsp_t sq_rsp_i,
    output logic       cq_op_valid_o,
    input  logic       cq_op_ready_i,
    output hn_cq_op_t  cq_op_o,
    input  logic       cq_rsp_valid_i,
    input  hn_cq_rsp_t cq_rsp_i,

    // FTL control and firmware handshake
    output logic       ctl_valid_o,
    input  logic       ctl_ready_i,
    output hn_be_ctl_t ctl_o,
    input  logic       ack_valid_i,
    input  hn_be_rsp_t ack_i,
    output logic       fw_rst_event_o,
    input  logic       fw_rst_ack_i,

    // drain and status of the units
    input logic                        cmd_drained_i,
    input logic [         TagW:0]      active_cmds_i,
    input logic [         TagW:0]      page_parked_i,  // of active_cmds_i, waiting for a CQ page
    input logic [    NumIdle-1:0]      idle_i,
    input logic                        fetch_quiet_i,  // no SQ read can start or is open
    input logic [   NumFatal-1:0]      fatal_i,
    input logic [NumAxiFatal-1:0][1:0] fatal_resp_i,   // AXI response of each AXI source

    output logic      evt_valid_o,
    input  logic      evt_ready_i,
    output hn_event_t evt_o
);
  `include "hn_assert.svh"

  typedef enum logic [3:0] {
    RstPorFlush,  // after rst_ni, flush-all and firmware event
    RstPorWait,
    RstOff,
    RstEnSq,  // admin SQ create
    RstEnSqWait,
    RstEnCq,  // admin CQ create
    RstEnCqWait,
    RstOn,
    RstFailed,  // enable refused, waits for EN to clear
    RstDrain,  // controller reset, commands not yet offered are purged
    RstFlush,
    RstFlushWait,
    RstIdle1,
    RstClear,
    RstIdle2
  } rst_state_e;

  typedef enum logic [2:0] {
    ShIdle,
    ShWaitCmds,
    ShSend,
    ShAck,
    ShDone
  } sh_state_e;

  localparam int unsigned SettleCycles = 3;  // idle flags follow clear a cycle late
  localparam int unsigned StopCycles = 16;  // fetch, posting and MSI-X stop within this

  rst_state_e state_q;
  rst_state_e state_d;
  sh_state_e sh_q;
  sh_state_e sh_d;

  logic rdy_q;
  logic cfs_q;
  logic fatal_q;
  hn_shst_e shst_q;
  logic shut_seen_q;  // SHN left 00b since the last controller reset
  logic shut_abrupt_q;
  logic [1:0] shn_prev_q;
  logic fw_event_q;
  logic fw_acked_q;
  logic flush_acked_q;
  logic [3:0] mps_q;
  logic [2:0] ams_q;
  logic [1:0] settle_q;
  logic [1:0] quiet_q;  // fetch idle cycles left before the command count is trusted
  logic [4:0] stop_wait_q;  // drain cycles left before the manager port clients are trusted
  logic [1:0] axi_quiet_q;  // client idle cycles left before the flush-all

  // ---------------------------------------------------------------------------
  // ENABLE CHECKS
  // ---------------------------------------------------------------------------
  logic bad_mps;
  logic bad_css;
  logic bad_ams;
  logic bad_asqs;
  logic bad_acqs;
  logic bad_part;
  logic bad_enable;

  assign bad_mps = (cc_i.mps > MpsMax);
  assign bad_css = (cc_i.css != 3'b000);
  assign bad_ams = !((cc_i.ams == AmsRoundRobin) || (WrrEn && (cc_i.ams == AmsWrrUrgent)));
  assign bad_asqs = (aqa_i.asqs == '0);
  assign bad_acqs = (aqa_i.acqs == '0);
  assign bad_part = SriovEn && (part_i.num_qp == '0) && (part_i.num_vec == '0) &&
      (part_i.limit == '0);
  assign bad_enable = bad_mps || bad_css || bad_ams || bad_asqs || bad_acqs || bad_part;

  // ---------------------------------------------------------------------------
  // ADMIN QUEUE CREATE
  // ---------------------------------------------------------------------------
  logic sq_mine;
  logic cq_mine;

  assign sq_mine = sq_rsp_valid_i && (sq_rsp_i.src == SrcRst);
  assign cq_mine = cq_rsp_valid_i && (cq_rsp_i.src == SrcRst);

  always_comb begin
    sq_op_o = '0;
    sq_op_o.kind = SqOpCreate;
    sq_op_o.src = SrcRst;
    sq_op_o.create.base = asq_i;
    sq_op_o.create.qsize = QSizeW'(aqa_i.asqs);
    sq_op_o.create.pc = 1'b1;
    cq_op_o = '0;
    cq_op_o.kind = CqOpCreate;
    cq_op_o.src = SrcRst;
    cq_op_o.create.base = acq_i;
    cq_op_o.create.qsize = QSizeW'(aqa_i.acqs);
    cq_op_o.create.pc = 1'b1;
    cq_op_o.create.ien = 1'b1;
  end

  assign sq_op_valid_o = (state_q == RstEnSq);
  assign cq_op_valid_o = (state_q == RstEnCq);

  // ---------------------------------------------------------------------------
  // CONTROL MESSAGES
  // ---------------------------------------------------------------------------
  logic ctl_valid_q;
  hn_be_ctl_t ctl_q;
  logic flush_load;
  logic shut_load;
  logic ack_flush;
  logic ack_shut;

  assign flush_load = ((state_q == RstFlush) || (state_q == RstPorFlush)) && !ctl_valid_q;
  assign shut_load = (sh_q == ShSend) && !ctl_valid_q && !flush_load;
  assign ack_flush = ack_valid_i && (ack_i.kind == RspAck) && (ack_i.ack_kind == CtlFlushAll);
  assign ack_shut = ack_valid_i && (ack_i.kind == RspAck) &&
      (ack_i.ack_kind == (shut_abrupt_q ? CtlShutdownAbrupt : CtlShutdown));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_valid_q <= 1'b0;
      ctl_q <= '0;
    end else if (flush_load || shut_load) begin
      ctl_valid_q <= 1'b1;
      ctl_q <= '0;
      if (flush_load) ctl_q.kind <= CtlFlushAll;
      else ctl_q.kind <= shut_abrupt_q ? CtlShutdownAbrupt : CtlShutdown;
    end else if (ctl_ready_i) begin
      ctl_valid_q <= 1'b0;
    end
  end

  assign ctl_valid_o = ctl_valid_q;
  assign ctl_o = ctl_q;

  // ---------------------------------------------------------------------------
  // MAIN SEQUENCE
  // ---------------------------------------------------------------------------
  logic running;  // enabled and ready
  logic all_idle;
  logic flush_sent;
  logic axi_idle;
  logic axi_quiet;
  logic drain_done;

  assign running = (state_q == RstOn);
  assign all_idle = &idle_i;

  // The flush-all promises that no AR or AW starts after it, so it waits until
  // every manager port client is empty, with its last request answered, and
  // stays so. Their sources are stopped by then: fetch and posting within
  // StopCycles, and the tracker answers DATA without a transfer.
  assign axi_idle = idle_i[IdleQctx] && idle_i[IdleFetch] && idle_i[IdleTrk] && idle_i[IdlePrp] &&
      idle_i[IdleDma] && idle_i[IdleCpl] && idle_i[IdleQm];
  assign axi_quiet = (stop_wait_q == '0) && (axi_quiet_q == '0) && axi_idle;
  assign drain_done = cmd_drained_i && axi_quiet;
  assign flush_sent = ((state_q == RstFlush) || (state_q == RstPorFlush)) && ctl_valid_q &&
      ctl_ready_i && (ctl_q.kind == CtlFlushAll);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RstPorFlush: if (flush_sent) state_d = RstPorWait;
      RstPorWait: if (flush_acked_q && fw_acked_q) state_d = RstOff;
      RstOff: begin
        if (cc_i.en) state_d = bad_enable ? RstFailed : RstEnSq;
      end
      RstEnSq: if (sq_op_ready_i) state_d = RstEnSqWait;
      RstEnSqWait: if (sq_mine) state_d = RstEnCq;
      RstEnCq: if (cq_op_ready_i) state_d = RstEnCqWait;
      RstEnCqWait: if (cq_mine) state_d = cc_i.en ? RstOn : RstDrain;
      RstOn, RstFailed: if (!cc_i.en) state_d = RstDrain;
      RstDrain: if (drain_done) state_d = RstFlush;
      RstFlush: if (flush_sent) state_d = RstFlushWait;
      RstFlushWait: if (flush_acked_q && fw_acked_q) state_d = RstIdle1;
      // The tracker and the backend interface are idle only once every be_done they
      // queued has been taken, so none is left to be counted after the generations
      // advance.
      RstIdle1: if (all_idle) state_d = RstClear;
      RstClear: state_d = RstIdle2;
      RstIdle2: if (settle_q == '0 && all_idle) state_d = RstOff;
      default: state_d = RstOff;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RstPorFlush;
      rdy_q <= 1'b0;
      cfs_q <= 1'b0;
      fatal_q <= 1'b0;
      fw_event_q <= 1'b1;
      fw_acked_q <= 1'b0;
      flush_acked_q <= 1'b0;
      mps_q <= '0;
      ams_q <= '0;
      settle_q <= '0;
      stop_wait_q <= 5'(StopCycles);
      axi_quiet_q <= 2'(SettleCycles);
    end else begin
      state_q <= state_d;

      // manager port quiet before the flush-all
      if (state_q != RstDrain) stop_wait_q <= 5'(StopCycles);
      else if (stop_wait_q != '0) stop_wait_q <= stop_wait_q - 1'b1;
      if ((state_q != RstDrain) || !axi_idle) axi_quiet_q <= 2'(SettleCycles);
      else if (axi_quiet_q != '0) axi_quiet_q <= axi_quiet_q - 1'b1;

      // enable
      if (state_q == RstOff && cc_i.en && bad_enable) cfs_q <= 1'b1;
      if (state_q == RstOff && cc_i.en && !bad_enable) begin
        mps_q <= cc_i.mps;
        ams_q <= cc_i.ams;
      end
      if (state_q == RstEnCqWait && cq_mine && cc_i.en) rdy_q <= 1'b1;

      // fatal state holds until EN clears
      if (running && (|fatal_i)) begin
        fatal_q <= 1'b1;
        cfs_q   <= 1'b1;
      end

      // flush-all and firmware handshake
      if ((state_q == RstDrain) && drain_done) begin
        fw_event_q <= 1'b1;
        fw_acked_q <= 1'b0;
        flush_acked_q <= 1'b0;
      end
      if (fw_event_q && fw_rst_ack_i) begin
        fw_event_q <= 1'b0;
        fw_acked_q <= 1'b1;
      end
      if (ack_flush && ((state_q == RstPorWait) || (state_q == RstFlushWait))) begin
        flush_acked_q <= 1'b1;
      end

      // clear, then let the initializers start before looking at idle
      if (state_q == RstClear) settle_q <= 2'(SettleCycles - 1);
      else if (settle_q != '0) settle_q <= settle_q - 1'b1;

      if ((state_q == RstIdle2) && (state_d == RstOff)) begin
        rdy_q   <= 1'b0;
        cfs_q   <= 1'b0;
        fatal_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SHUTDOWN
  // ---------------------------------------------------------------------------
  // Commands already fetched are still dispatched, so the count of commands at
  // the FTL and the admin engine is read only once fetch has been idle for a
  // few cycles and its last record has reached the tracker's count. The count
  // drops at the write response of the CQ entry. Entries parked for a CQ page
  // stay in it, and the shutdown does not wait for them. After a fatal error
  // no entry is written any more, so the shutdown stops waiting.
  // Either message waits for the fetch unit to report that no SQ read can
  // start any more. An abrupt shutdown waits for nothing else, so commands
  // already fetched may still be dispatched after it.
  logic shn_start;
  logic cmds_done;

  assign cmds_done = fetch_quiet_i && (shut_abrupt_q || fatal_q ||
      ((quiet_q == '0) && idle_i[IdleFetch] && (active_cmds_i == page_parked_i)));

  assign shn_start = (shn_prev_q == ShnNone) &&
      ((cc_i.shn == ShnNormal) || (cc_i.shn == ShnAbrupt)) && !shut_seen_q;

  always_comb begin
    sh_d = sh_q;
    unique case (sh_q)
      ShIdle: begin
        if (shn_start && running) sh_d = ShWaitCmds;
      end
      ShWaitCmds: if (cmds_done) sh_d = ShSend;
      ShSend: if (shut_load) sh_d = ShAck;
      ShAck: if (ack_shut) sh_d = ShDone;
      ShDone: ;
      default: sh_d = ShIdle;
    endcase
    // a controller reset abandons the shutdown, an offer already made is still taken
    if (!running && (sh_q != ShIdle) && (sh_q != ShDone)) sh_d = ShIdle;
    if ((state_q == RstIdle2) && (state_d == RstOff)) sh_d = ShIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_q <= ShIdle;
      quiet_q <= '0;
      shst_q <= ShstNormal;
      shut_seen_q <= 1'b0;
      shut_abrupt_q <= 1'b0;
      shn_prev_q <= ShnNone;
    end else begin
      sh_q <= sh_d;
      shn_prev_q <= cc_i.shn;
      if ((sh_q != ShWaitCmds) || !idle_i[IdleFetch]) quiet_q <= 2'(SettleCycles);
      else if (quiet_q != '0) quiet_q <= quiet_q - 1'b1;
      if (shn_start) begin
        shut_seen_q <= 1'b1;
        shut_abrupt_q <= (cc_i.shn == ShnAbrupt);
        shst_q <= running ? ShstOccuring : ShstComplete;
      end
      if ((sh_q == ShAck) && ack_shut) shst_q <= ShstComplete;
      if ((state_q == RstIdle2) && (state_d == RstOff)) begin
        shst_q <= ShstNormal;
        shut_seen_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  logic resetting;
  logic resetting_d;
  logic ready_q;
  logic abort_q;
  logic clear_q;

  assign resetting = (state_q == RstPorFlush) || (state_q == RstPorWait) || (state_q >= RstDrain);
  assign resetting_d = (state_d == RstPorFlush) || (state_d == RstPorWait) || (state_d >= RstDrain);

  // Decoded from the next state, so they equal the state decode cycle by cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      abort_q <= 1'b1;
      clear_q <= 1'b0;
    end else begin
      ready_q <= (state_d == RstOn);
      abort_q <= resetting_d;
      clear_q <= (state_d == RstClear);
    end
  end

  always_comb begin
    csts_o = '0;
    csts_o.rdy = rdy_q;
    csts_o.cfs = cfs_q;
    csts_o.shst = shst_q;

    ctrl_o = '0;
    ctrl_o.ready = ready_q;
    ctrl_o.fetch_en = ready_q && !fatal_q && !shut_seen_q;
    ctrl_o.post_en = ready_q && !fatal_q;
    ctrl_o.data_abort = abort_q;
    ctrl_o.clear = clear_q;
    ctrl_o.mps = mps_q;
    ctrl_o.iosqes = cc_i.iosqes;
    ctrl_o.iocqes = cc_i.iocqes;
    ctrl_o.ams = ams_q;
  end

  assign fw_rst_event_o = fw_event_q;

  // ---------------------------------------------------------------------------
  // FATAL AXI ERROR
  // ---------------------------------------------------------------------------
  // Only the first AXI error while running is reported until the controller reset
  // ends. Of sources that report in one cycle the lowest number wins.
  logic axi_err;
  logic [1:0] axi_unit;
  logic [1:0] axi_resp;
  logic axi_seen_q;
  logic axi_wait_q;  // event not yet in the event register
  logic [1:0] axi_unit_q;
  logic [1:0] axi_resp_q;
  logic axi_load;

  always_comb begin
    axi_err  = 1'b0;
    axi_unit = '0;
    axi_resp = '0;
    for (int s = NumAxiFatal - 1; s >= 0; s--) begin
      if (fatal_i[s]) begin
        axi_err  = 1'b1;
        axi_unit = 2'(s);
        axi_resp = fatal_resp_i[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_seen_q <= 1'b0;
      axi_wait_q <= 1'b0;
      axi_unit_q <= '0;
      axi_resp_q <= '0;
    end else begin
      if (running && axi_err && !axi_seen_q) begin
        axi_seen_q <= 1'b1;
        axi_wait_q <= 1'b1;
        axi_unit_q <= axi_unit;
        axi_resp_q <= axi_resp;
      end else if (axi_load) begin
        axi_wait_q <= 1'b0;
      end
      if ((state_q == RstIdle2) && (state_d == RstOff)) axi_seen_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  logic evt_valid_q;
  hn_event_t evt_q;
  logic evt_free;
  logic enable_load;

  assign evt_free = !evt_valid_q || evt_ready_i;
  assign enable_load = (state_q == RstOff) && cc_i.en && bad_enable && evt_free;
  assign axi_load = axi_wait_q && evt_free && !enable_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q <= '{code: EvtBadEnable, arg: '0, fn: '0};
    end else if (enable_load) begin
      evt_valid_q <= 1'b1;
      evt_q.code  <= EvtBadEnable;
      evt_q.arg   <= {26'd0, bad_part, bad_acqs, bad_asqs, bad_ams, bad_css, bad_mps};
    end else if (axi_load) begin
      evt_valid_q <= 1'b1;
      evt_q.code  <= EvtFatalAxi;
      evt_q.arg   <= {22'd0, axi_resp_q, 6'd0, axi_unit_q};
    end else if (evt_ready_i) begin
      evt_valid_q <= 1'b0;
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;

  logic shut_offered;

  assign shut_offered = ctl_valid_o && shut_seen_q &&
      ((ctl_o.kind == CtlShutdown) || (ctl_o.kind == CtlShutdownAbrupt));

  logic unused_inputs;
  assign unused_inputs = ^{cc_write_i, cc_i, aqa_i, ack_i, sq_rsp_i, cq_rsp_i, part_i};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(sq_op_stable_a, sq_op_valid_o, sq_op_ready_i, sq_op_o)
  `HN_ASSERT_STABLE(cq_op_stable_a, cq_op_valid_o, cq_op_ready_i, cq_op_o)
  `HN_ASSERT_STABLE(ctl_stable_a, ctl_valid_o, ctl_ready_i, ctl_o)
  `HN_ASSERT_STABLE(evt_stable_a, evt_valid_o, evt_ready_i, evt_o)
  `HN_ASSERT(sq_rsp_expected_a, sq_mine |-> (state_q == RstEnSqWait))
  `HN_ASSERT(cq_rsp_expected_a, cq_mine |-> (state_q == RstEnCqWait))
  `HN_ASSERT(admin_sq_created_a, sq_mine |-> sq_rsp_i.ok)
  `HN_ASSERT(admin_cq_created_a, cq_mine |-> cq_rsp_i.ok)
  `HN_ASSERT(ready_after_handshake_a, rdy_q |-> !fw_event_q || resetting)
  `HN_ASSERT(no_fetch_in_reset_a, resetting |-> !ctrl_o.fetch_en && !ctrl_o.post_en)
  `HN_ASSERT(clear_one_cycle_a, ctrl_o.clear |=> !ctrl_o.clear)
  `HN_ASSERT(clear_after_be_done_a, ctrl_o.clear |-> $past(all_idle && flush_acked_q))
  `HN_ASSERT(
      ctrl_decode_a,
      (ctrl_o.clear == (state_q == RstClear)) && (ctrl_o.ready == running) && (ctrl_o.data_abort == resetting))
  `HN_ASSERT(flush_after_drain_a, (state_q == RstFlush) |-> cmd_drained_i)
  `HN_ASSERT(flush_after_quiet_a, (state_q == RstDrain) && (state_d == RstFlush) |-> axi_idle)
  `HN_COVER(flush_waits_for_clients_c, (state_q == RstDrain) && cmd_drained_i && !axi_quiet)
  `HN_ASSERT_KNOWN(ctrl_known_a, ctrl_o)
  `HN_ASSERT_KNOWN(csts_known_a, csts_o)
  `HN_ASSERT(axi_event_once_a, axi_load |=> !axi_wait_q)
  `HN_ASSERT(fatal_from_axi_a, running && axi_err |=> fatal_q && cfs_q)
  `HN_ASSERT(
      shutdown_after_cmds_a,
      running && (sh_q == ShSend) && !shut_abrupt_q && !fatal_q |-> (active_cmds_i == page_parked_i))
  `HN_ASSERT(shutdown_after_fetch_a, shut_offered |-> fetch_quiet_i)
  `HN_ASSERT(parked_within_active_a, page_parked_i <= active_cmds_i)
  `HN_COVER(shutdown_past_parked_c, (sh_q == ShWaitCmds) && cmds_done && (page_parked_i != '0))
  `HN_COVER(shutdown_done_c, (sh_q == ShAck) && ack_shut)
  `HN_COVER(fatal_axi_event_c, axi_load)
  `HN_COVER(reset_from_fatal_c, fatal_q && (state_q == RstDrain))

endmodule
