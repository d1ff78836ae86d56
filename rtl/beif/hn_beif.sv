// Backend interface: FTL command, response, done and control channels, and firmware APB.
module hn_beif
  import hn_pkg::*;
  import hn_beif_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input hn_ctrl_t ctrl_i,

    // FTL
    output logic        be_cmd_valid_o,
    input  logic        be_cmd_ready_i,
    output hn_be_cmd_t  be_cmd_o,
    input  logic        be_rsp_valid_i,
    output logic        be_rsp_ready_o,
    input  hn_be_rsp_t  be_rsp_i,
    output logic        be_done_valid_o,
    input  logic        be_done_ready_i,
    output hn_be_done_t be_done_o,
    output logic        be_ctl_valid_o,
    input  logic        be_ctl_ready_i,
    output hn_be_ctl_t  be_ctl_o,
    input  logic        be_buf_req_valid_i,
    output logic        be_buf_req_ready_o,
    input  hn_buf_req_t be_buf_req_i,
    output logic        be_buf_rsp_valid_o,
    output hn_buf_rsp_t be_buf_rsp_o,

    // firmware
    input  logic                fw_apb_psel_i,
    input  logic                fw_apb_penable_i,
    input  logic                fw_apb_pwrite_i,
    input  logic [ApbAddrW-1:0] fw_apb_paddr_i,
    input  logic [ApbDataW-1:0] fw_apb_pwdata_i,
    input  logic [         3:0] fw_apb_pstrb_i,
    output logic [ApbDataW-1:0] fw_apb_prdata_o,
    output logic                fw_apb_pready_o,
    output logic                fw_apb_pslverr_o,
    output logic                fw_irq_o,

    // dispatch
    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    input  hn_be_cmd_t cmd_i,
    output logic       cmd_drained_o,
    input  logic       rec_valid_i,    // tracker record taken
    input  hn_trk_wr_t rec_i,
    input  logic       mbx_valid_i,
    output logic       mbx_ready_o,
    input  hn_be_cmd_t mbx_i,

    // tracker
    output logic         data_valid_o,
    input  logic         data_ready_i,
    output hn_data_req_t data_o,
    output logic         complete_valid_o,
    input  logic         complete_ready_i,
    output hn_complete_t complete_o,
    output logic         complete_fw_o,
    input  logic         done_valid_i,
    output logic         done_ready_o,
    input  hn_be_done_t  done_i,
    input  logic         done_fw_i,

    // control messages and acknowledgements
    input  logic       qm_ctl_valid_i,
    output logic       qm_ctl_ready_o,
    input  hn_be_ctl_t qm_ctl_i,
    input  logic       rst_ctl_valid_i,
    output logic       rst_ctl_ready_o,
    input  hn_be_ctl_t rst_ctl_i,
    output logic       ack_valid_o,
    output hn_be_rsp_t ack_o,

    // data buffer port
    output logic        buf_req_valid_o,
    input  logic        buf_req_ready_i,
    output hn_buf_req_t buf_req_o,
    input  logic        buf_rsp_valid_i,
    input  hn_buf_rsp_t buf_rsp_i,

    // events, settings and the firmware reset handshake
    input  logic        [   NumEvtSrc-1:0] evt_valid_i,
    output logic        [   NumEvtSrc-1:0] evt_ready_o,
    input  hn_event_t   [   NumEvtSrc-1:0] evt_i,
    output hn_fw_cfg_t                     fw_cfg_o,
    output hn_ns_fmt_t  [NumNsFormats-1:0] ns_fmt_o,
    output logic                           vec_cfg_valid_o,
    output hn_vec_cfg_t                    vec_cfg_o,
    input  logic                           fw_rst_event_i,
    input  hn_fn_t                         fw_rst_fn_i,
    input  logic                           fw_rst_flr_i,
    output logic                           fw_rst_ack_o,
    output logic                           fatal_o,
    output logic                           idle_o,

    // partition and per-function settings
    output hn_part_t   [NumFunctions-1:0] part_o,
    output hn_fn_cfg_t [NumFunctions-1:0] fn_cfg_o,
    output logic                          vinit_valid_o,
    input  logic                          vinit_ready_i,
    output hn_vinit_t                     vinit_o,
    input  logic                          vinit_busy_i,
    input  logic       [NumFunctions-1:0] fn_enabled_i,
    input  logic       [NumFunctions-1:0] fn_in_reset_i
);
  `include "hn_assert.svh"

  logic abort;

  assign abort = ctrl_i.data_abort;

  // ---------------------------------------------------------------------------
  // COMMANDS TO THE FTL
  // ---------------------------------------------------------------------------
  // A controller reset purges the queue but keeps an offer already on be_cmd.
  logic cmd_push_ready;
  logic cmd_head_valid;
  hn_be_cmd_t cmd_head;
  logic cmd_load;
  logic cmd_offer_q;
  hn_be_cmd_t cmd_offer_data_q;
  logic [$clog2(CmdDepth+1)-1:0] cmd_level;

  // The boot build has no namespace format and no function, so its queue leaves
  // the two last fields out rather than holding zeros in flops without reset.
  localparam int unsigned CmdW = $bits(hn_be_cmd_t);
  localparam int unsigned CmdKeepW = CmdW - (PiEn ? 0 : $bits(hn_ns_fmt_t)) - (SriovEn ? 0 : FnW);
  logic [CmdKeepW-1:0] cmd_head_kept;

  assign cmd_ready_o = rst_ni && cmd_push_ready && !abort;
  assign cmd_load = cmd_head_valid && !abort && (!cmd_offer_q || be_cmd_ready_i);

  hn_fifo #(
      .Width(CmdKeepW),
      .Depth(CmdDepth)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (abort),
      .push_valid_i(cmd_valid_i && cmd_ready_o),
      .push_ready_o(cmd_push_ready),
      .push_data_i (cmd_i[CmdW-1-:CmdKeepW]),
      .pop_valid_o (cmd_head_valid),
      .pop_ready_i (cmd_load),
      .pop_data_o  (cmd_head_kept),
      .level_o     (cmd_level)
  );

  assign cmd_head = hn_be_cmd_t'(CmdW'(cmd_head_kept) << (CmdW - CmdKeepW));

  if (!PiEn) begin : g_no_fmt
    logic unused_fmt;
    assign unused_fmt = ^cmd_i.fmt;
  end

  if (!SriovEn) begin : g_no_fn
    logic unused_fn;
    assign unused_fn = ^cmd_i.fn;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_offer_q <= 1'b0;
      cmd_offer_data_q <= '0;
    end else if (cmd_load) begin
      cmd_offer_q <= 1'b1;
      cmd_offer_data_q <= cmd_head;
    end else if (be_cmd_ready_i) begin
      cmd_offer_q <= 1'b0;
    end
  end

  assign be_cmd_valid_o = cmd_offer_q;
  assign be_cmd_o = cmd_offer_data_q;
  assign cmd_drained_o = !cmd_head_valid && !cmd_offer_q;

  // ---------------------------------------------------------------------------
  // COMMANDS NOT YET TAKEN
  // ---------------------------------------------------------------------------
  // Tags recorded for the FTL and not yet taken on be_cmd, oldest first. A
  // CtlAbort for one of them is dropped, because the FTL has not accepted that
  // command and will run it normally. Entries purged by a controller reset stay
  // until the clear.
  localparam int unsigned OfferPtrW = $clog2(OfferDepth);

  logic [OfferDepth-1:0] offer_valid_q;
  hn_tag_t [OfferDepth-1:0] offer_tag_q;
  logic [OfferPtrW-1:0] offer_wr_q;
  logic [OfferPtrW-1:0] offer_rd_q;
  logic offer_push;
  logic offer_pop;
  logic offer_hit;

  assign offer_push = rec_valid_i && (rec_i.rec.dest == DestFtl);
  assign offer_pop  = be_cmd_valid_o && be_cmd_ready_i && offer_valid_q[offer_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= '0;
      offer_tag_q <= '0;
      offer_wr_q <= '0;
      offer_rd_q <= '0;
    end else if (ctrl_i.clear) begin
      offer_valid_q <= '0;
      offer_wr_q <= '0;
      offer_rd_q <= '0;
    end else begin
      if (offer_push) begin
        offer_valid_q[offer_wr_q] <= 1'b1;
        offer_tag_q[offer_wr_q] <= '{tag: rec_i.tag, gen: rec_i.gen};
        offer_wr_q <= offer_wr_q + 1'b1;
      end
      if (offer_pop) begin
        offer_valid_q[offer_rd_q] <= 1'b0;
        offer_rd_q <= offer_rd_q + 1'b1;
      end
    end
  end

  // The entry taken in this cycle no longer counts
  always_comb begin
    offer_hit = 1'b0;
    for (int i = 0; i < OfferDepth; i++) begin
      if (offer_valid_q[i] && !(offer_pop && (offer_rd_q == OfferPtrW'(i))) &&
          (offer_tag_q[i].tag == qm_ctl_i.tag) && (offer_tag_q[i].gen == qm_ctl_i.gen)) begin
        offer_hit = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FTL RESPONSES
  // ---------------------------------------------------------------------------
  logic rsp_push_ready;
  hn_be_rsp_t rsp_push_data;
  logic rsp_head_valid;
  hn_be_rsp_t rsp_head;
  logic rsp_pop;
  logic head_data;
  logic head_cpl;
  logic head_ack;
  logic head_bad;
  logic [$clog2(RspDepth+1)-1:0] rsp_level;

  assign be_rsp_ready_o = rst_ni && rsp_push_ready;

  // The boot build has one function, so its queue holds a constant in place of ack_fn
  always_comb begin
    rsp_push_data = be_rsp_i;
    if (!SriovEn) rsp_push_data.ack_fn = '0;
  end

  hn_fifo #(
      .Width($bits(hn_be_rsp_t)),
      .Depth(RspDepth)
  ) u_rsp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(be_rsp_valid_i && be_rsp_ready_o),
      .push_ready_o(rsp_push_ready),
      .push_data_i (rsp_push_data),
      .pop_valid_o (rsp_head_valid),
      .pop_ready_i (rsp_pop),
      .pop_data_o  (rsp_head),
      .level_o     (rsp_level)
  );

  assign head_data = rsp_head_valid && (rsp_head.kind == RspData);
  assign head_cpl  = rsp_head_valid && (rsp_head.kind == RspComplete);
  assign head_ack  = rsp_head_valid && (rsp_head.kind == RspAck);
  assign head_bad  = rsp_head_valid && !(head_data || head_cpl || head_ack);

  // ---------------------------------------------------------------------------
  // FIRMWARE RESPONSES
  // ---------------------------------------------------------------------------
  logic fw_rsp_valid;
  logic fw_rsp_ready;
  hn_fw_rsp_t fw_rsp;
  logic fw_data;
  logic fw_cpl;

  assign fw_data = fw_rsp_valid && !fw_rsp.is_cpl;
  assign fw_cpl  = fw_rsp_valid && fw_rsp.is_cpl;

  // ---------------------------------------------------------------------------
  // DATA REQUESTS TO THE TRACKER
  // ---------------------------------------------------------------------------
  // While data_abort is high every DATA request ends here with DoneAborted and every
  // COMPLETE is dropped, so nothing reaches the tracker.
  logic data_q;
  hn_data_req_t data_req_q;
  logic data_free;
  logic data_take_ftl;
  logic data_take_fw;
  logic data_fw_first_q;

  // Each source's DATA requests and COMPLETEs reach the tracker in the order it sent
  // them. The tracker admits a COMPLETE ahead of a DATA request, so either waits
  // while the other of its source is still on offer.
  logic data_wait_ftl;
  logic data_wait_fw;
  logic cpl_wait_ftl;
  logic cpl_wait_fw;

  assign data_free = !data_q || data_ready_i;
  assign data_take_fw = fw_data && !abort && data_free && !cpl_wait_fw &&
      (data_fw_first_q || !head_data);
  assign data_take_ftl = head_data && !abort && data_free && !cpl_wait_ftl && !data_take_fw;
  assign data_wait_ftl = data_q && !data_req_q.fw && !data_ready_i;
  assign data_wait_fw = data_q && data_req_q.fw && !data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= 1'b0;
      data_req_q <= '0;
      data_fw_first_q <= 1'b0;
    end else begin
      if (data_take_ftl || data_take_fw) begin
        data_q <= 1'b1;
        data_fw_first_q <= data_take_ftl;
        data_req_q.fw <= data_take_fw;
        if (data_take_fw) begin
          data_req_q.tag <= fw_rsp.tag;
          data_req_q.gen <= fw_rsp.gen;
          data_req_q.reqid <= fw_rsp.reqid;
          data_req_q.total <= fw_rsp.total;
          data_req_q.offset <= fw_rsp.offset;
          data_req_q.length <= fw_rsp.length;
          data_req_q.buf_addr <= fw_rsp.buf_addr;
        end else begin
          data_req_q.tag <= rsp_head.tag;
          data_req_q.gen <= rsp_head.gen;
          data_req_q.reqid <= rsp_head.reqid;
          data_req_q.total <= rsp_head.total;
          data_req_q.offset <= rsp_head.offset;
          data_req_q.length <= rsp_head.length;
          data_req_q.buf_addr <= rsp_head.buf_addr;
        end
      end else if (data_ready_i) begin
        data_q <= 1'b0;
      end
    end
  end

  assign data_valid_o = data_q;
  assign data_o = data_req_q;

  // ---------------------------------------------------------------------------
  // COMPLETIONS TO THE TRACKER
  // ---------------------------------------------------------------------------
  logic cpl_q;
  hn_complete_t cpl_data_q;
  logic cpl_fw_q;
  logic cpl_free;
  logic cpl_take_ftl;
  logic cpl_take_fw;
  logic cpl_fw_first_q;

  assign cpl_free = !cpl_q || complete_ready_i;
  assign cpl_take_fw = fw_cpl && !abort && cpl_free && !data_wait_fw &&
      (cpl_fw_first_q || !head_cpl);
  assign cpl_take_ftl = head_cpl && !abort && cpl_free && !data_wait_ftl && !cpl_take_fw;
  assign cpl_wait_ftl = cpl_q && !cpl_fw_q && !complete_ready_i;
  assign cpl_wait_fw = cpl_q && cpl_fw_q && !complete_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_q <= 1'b0;
      cpl_data_q <= '0;
      cpl_fw_q <= 1'b0;
      cpl_fw_first_q <= 1'b0;
    end else begin
      if (cpl_take_ftl || cpl_take_fw) begin
        cpl_q <= 1'b1;
        cpl_fw_q <= cpl_take_fw;
        cpl_fw_first_q <= cpl_take_ftl;
        if (cpl_take_fw) begin
          cpl_data_q <= '{
              tag: fw_rsp.tag,
              gen: fw_rsp.gen,
              status: fw_rsp.status,
              dw0: fw_rsp.dw0,
              dw1: fw_rsp.dw1
          };
        end else begin
          cpl_data_q <= '{
              tag: rsp_head.tag,
              gen: rsp_head.gen,
              status: rsp_head.status,
              dw0: rsp_head.dw0,
              dw1: rsp_head.dw1
          };
        end
      end else if (complete_ready_i) begin
        cpl_q <= 1'b0;
      end
    end
  end

  assign complete_valid_o = cpl_q;
  assign complete_o = cpl_data_q;
  assign complete_fw_o = cpl_fw_q;

  // ---------------------------------------------------------------------------
  // DONE TO THE FTL
  // ---------------------------------------------------------------------------
  // The tracker's result goes to be_done straight from its queue, so the tracker
  // sees it taken only in the cycle the FTL accepts it. A held COMPLETE must not
  // post before that. Aborted results of DATA requests at the response head use
  // a register of their own, which never replaces a tracker result on offer.
  logic done_q;
  hn_be_done_t done_data_q;
  logic trk_offer;
  logic done_take_abort;
  logic head_abort;

  assign head_abort = head_data && abort;
  assign trk_offer = done_valid_i && !done_fw_i;
  assign done_take_abort = head_abort &&
      (done_q ? (be_done_ready_i && !trk_offer) : (!trk_offer || be_done_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      done_data_q <= '0;
    end else begin
      if (done_take_abort) begin
        done_q <= 1'b1;
        done_data_q <= '{
            tag: rsp_head.tag,
            gen: rsp_head.gen,
            reqid: rsp_head.reqid,
            status: DoneAborted,
            nvme_status: '0
        };
      end else if (be_done_ready_i) begin
        done_q <= 1'b0;
      end
    end
  end

  assign be_done_valid_o = done_q || trk_offer;
  assign be_done_o = done_q ? done_data_q : done_i;

  // ---------------------------------------------------------------------------
  // FIRMWARE DONE QUEUE FEED
  // ---------------------------------------------------------------------------
  logic fw_done_valid;
  logic fw_done_ready;
  hn_be_done_t fw_done;
  logic fw_abort;
  logic fw_abort_take;

  // the tracker goes first, an aborted firmware DATA waits a cycle
  assign fw_abort = fw_data && abort;
  assign fw_abort_take = fw_abort && fw_done_ready && !(done_valid_i && done_fw_i);
  assign fw_done_valid = (done_valid_i && done_fw_i) || fw_abort;

  always_comb begin
    if (done_valid_i && done_fw_i) begin
      fw_done = done_i;
    end else begin
      fw_done = '{
          tag: fw_rsp.tag,
          gen: fw_rsp.gen,
          reqid: fw_rsp.reqid,
          status: DoneAborted,
          nvme_status: '0
      };
    end
  end

  assign done_ready_o = done_fw_i ? fw_done_ready : (be_done_ready_i && !done_q);

  // ---------------------------------------------------------------------------
  // RESPONSE HEAD AND FIRMWARE REQUEST RELEASE
  // ---------------------------------------------------------------------------
  // An ACK leaves only behind every older DATA and COMPLETE of the FTL.
  logic ack_q;
  hn_be_rsp_t ack_data_q;
  hn_be_rsp_t ack_head;
  logic ack_go;

  // ack_fn counts for flush SQ, flush function and shutdown, and reads 0 otherwise
  always_comb begin
    ack_head = rsp_head;
    if ((rsp_head.ack_kind == CtlFlushAll) || (rsp_head.ack_kind == CtlAbort)) begin
      ack_head.ack_fn = '0;
    end
  end

  assign ack_go = head_ack && !data_q && !cpl_q;
  assign rsp_pop = data_take_ftl || cpl_take_ftl || done_take_abort || (head_cpl && abort) ||
      ack_go || head_bad;
  assign fw_rsp_ready = data_take_fw || cpl_take_fw || fw_abort_take || (fw_cpl && abort);

  // A response of an unknown kind is dropped at the head, with its event and a fatal pulse
  logic bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      ack_data_q <= '0;
      bad_q <= 1'b0;
    end else begin
      ack_q <= ack_go;
      if (ack_go) ack_data_q <= ack_head;
      bad_q <= head_bad;
    end
  end

  assign ack_valid_o = ack_q;
  assign ack_o = ack_data_q;

  // ---------------------------------------------------------------------------
  // CONTROL MESSAGES
  // ---------------------------------------------------------------------------
  logic ctl_q;
  hn_be_ctl_t ctl_data_q;
  logic ctl_free;
  logic qm_ctl_drop;  // CtlAbort of a command the FTL has not taken

  assign ctl_free = !ctl_q || be_ctl_ready_i;
  assign rst_ctl_ready_o = rst_ni && ctl_free && rst_ctl_valid_i;
  assign qm_ctl_ready_o = rst_ni && ctl_free && !rst_ctl_valid_i && qm_ctl_valid_i;
  assign qm_ctl_drop = (qm_ctl_i.kind == CtlAbort) && offer_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= 1'b0;
      ctl_data_q <= '0;
    end else if (rst_ctl_ready_o) begin
      ctl_q <= 1'b1;
      ctl_data_q <= rst_ctl_i;
    end else if (qm_ctl_ready_o && !qm_ctl_drop) begin
      ctl_q <= 1'b1;
      ctl_data_q <= qm_ctl_i;
    end else if (be_ctl_ready_i) begin
      ctl_q <= 1'b0;
    end
  end

  assign be_ctl_valid_o = ctl_q;
  assign be_ctl_o = ctl_data_q;

  // ---------------------------------------------------------------------------
  // BUFFER PORT
  // ---------------------------------------------------------------------------
  // Requests pass a register slice with a skid entry, so the FTL's input timing
  // never reaches the bank picks and the drain handshake behind them. The offer
  // to the buffer comes straight from a register. Reads still return in order.
  logic buf_push;
  hn_buf_req_t buf_push_data;
  logic buf_out_free;
  logic buf_out_valid_q;
  hn_buf_req_t buf_out_q;
  logic buf_skid_valid_q;
  hn_buf_req_t buf_skid_q;

  assign be_buf_req_ready_o = !buf_skid_valid_q && rst_ni;
  assign buf_push = be_buf_req_valid_i && be_buf_req_ready_o;
  assign buf_out_free = !buf_out_valid_q || buf_req_ready_i;

  // A read may leave wdata and den undefined, so they are zeroed before storage
  always_comb begin
    buf_push_data = be_buf_req_i;
    if (!be_buf_req_i.we) begin
      buf_push_data.wdata = '0;
      buf_push_data.den   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_out_valid_q  <= 1'b0;
      buf_skid_valid_q <= 1'b0;
    end else if (buf_out_free) begin
      buf_out_valid_q  <= buf_skid_valid_q || buf_push;
      buf_skid_valid_q <= 1'b0;
    end else if (buf_push) begin
      buf_skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_out_free && (buf_skid_valid_q || buf_push)) begin
      buf_out_q <= buf_skid_valid_q ? buf_skid_q : buf_push_data;
    end else if (buf_push) begin
      buf_skid_q <= buf_push_data;
    end
  end

  assign buf_req_valid_o = buf_out_valid_q && rst_ni;
  assign buf_req_o = buf_out_q;
  assign be_buf_rsp_valid_o = buf_rsp_valid_i;
  assign be_buf_rsp_o = buf_rsp_i;

  // ---------------------------------------------------------------------------
  // FIRMWARE REGISTERS
  // ---------------------------------------------------------------------------
  logic [NumEvtSlots-1:0] evt_valid;
  logic [NumEvtSlots-1:0] evt_ready;
  hn_event_t [NumEvtSlots-1:0] evt;
  hn_event_t bad_kind_evt;
  logic apb_idle;

  always_comb begin
    bad_kind_evt.code = EvtProtocol;
    bad_kind_evt.fn   = '0;
    bad_kind_evt.arg  = {4'd0, ProtoBadKind, 3'd0, 1'b0, rsp_head.gen, 16'(rsp_head.tag)};
  end

  assign evt_valid = {head_bad, evt_valid_i};
  assign evt = {bad_kind_evt, evt_i};
  assign evt_ready_o = evt_ready[NumEvtSrc-1:0];

  hn_beif_apb u_apb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctrl_i          (ctrl_i),
      .fw_apb_psel_i   (fw_apb_psel_i),
      .fw_apb_penable_i(fw_apb_penable_i),
      .fw_apb_pwrite_i (fw_apb_pwrite_i),
      .fw_apb_paddr_i  (fw_apb_paddr_i),
      .fw_apb_pwdata_i (fw_apb_pwdata_i),
      .fw_apb_pstrb_i  (fw_apb_pstrb_i),
      .fw_apb_prdata_o (fw_apb_prdata_o),
      .fw_apb_pready_o (fw_apb_pready_o),
      .fw_apb_pslverr_o(fw_apb_pslverr_o),
      .fw_irq_o        (fw_irq_o),
      .mbx_valid_i     (mbx_valid_i),
      .mbx_ready_o     (mbx_ready_o),
      .mbx_i           (mbx_i),
      .rsp_valid_o     (fw_rsp_valid),
      .rsp_ready_i     (fw_rsp_ready),
      .rsp_o           (fw_rsp),
      .done_valid_i    (fw_done_valid),
      .done_ready_o    (fw_done_ready),
      .done_i          (fw_done),
      .evt_valid_i     (evt_valid),
      .evt_ready_o     (evt_ready),
      .evt_i           (evt),
      .fw_cfg_o        (fw_cfg_o),
      .ns_fmt_o        (ns_fmt_o),
      .vec_cfg_valid_o (vec_cfg_valid_o),
      .vec_cfg_o       (vec_cfg_o),
      .fw_rst_event_i  (fw_rst_event_i),
      .fw_rst_fn_i     (fw_rst_fn_i),
      .fw_rst_flr_i    (fw_rst_flr_i),
      .fw_rst_ack_o    (fw_rst_ack_o),
      .part_o          (part_o),
      .fn_cfg_o        (fn_cfg_o),
      .vinit_valid_o   (vinit_valid_o),
      .vinit_ready_i   (vinit_ready_i),
      .vinit_o         (vinit_o),
      .vinit_busy_i    (vinit_busy_i),
      .fn_enabled_i    (fn_enabled_i),
      .fn_in_reset_i   (fn_in_reset_i),
      .idle_o          (apb_idle)
  );

  assign fatal_o = bad_q;
  assign idle_o = cmd_drained_o && !rsp_head_valid && !data_q && !cpl_q && !done_q && !ack_q &&
      !ctl_q && apb_idle;

  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i, rsp_head.ack_kind, rsp_head.ack_sqid, rsp_head.ack_fn, cmd_level,
                        rsp_level, evt_ready[EvtSlotBeif], rec_i.rec, rec_i.nlb};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(be_cmd_stable_a, be_cmd_valid_o, be_cmd_ready_i, be_cmd_o)
  `HN_ASSERT_STABLE(be_done_stable_a, be_done_valid_o, be_done_ready_i, be_done_o)
  `HN_ASSERT_STABLE(be_ctl_stable_a, be_ctl_valid_o, be_ctl_ready_i, be_ctl_o)
  `HN_ASSERT_STABLE(data_stable_a, data_valid_o, data_ready_i, data_o)
  `HN_ASSERT_STABLE(cpl_stable_a, complete_valid_o, complete_ready_i, {complete_o, complete_fw_o})
  `HN_ASSERT(one_data_source_a, !(data_take_ftl && data_take_fw))
  `HN_ASSERT(one_cpl_source_a, !(cpl_take_ftl && cpl_take_fw))
  `HN_ASSERT(source_order_a, !(data_q && cpl_q && (data_req_q.fw == cpl_fw_q)))
  `HN_ASSERT(
      done_taken_by_ftl_a,
      trk_offer && done_ready_o |-> be_done_valid_o && be_done_ready_i && (be_done_o == done_i))
  `HN_ASSERT(no_cmd_in_reset_a, abort |-> !(cmd_valid_i && cmd_ready_o))

  // No tracker result is offered or was just taken, and no DATA request is on its
  // way to the tracker, when the tables clear. A be_done counted with an old
  // generation would otherwise meet a later command of its tag.
  `HN_ASSERT(clear_without_done_a, ctrl_i.clear |-> !done_valid_i && !data_valid_o)
  `HN_ASSERT(no_clear_after_done_a,
             (done_valid_i && done_ready_o) || (data_valid_o && data_ready_i) |=> !ctrl_i.clear)
  `HN_ASSERT(nothing_to_tracker_in_reset_a,
             abort |-> !(data_take_ftl || data_take_fw || cpl_take_ftl || cpl_take_fw))
  `HN_ASSERT_STABLE(buf_req_stable_a, buf_req_valid_o, buf_req_ready_i, buf_req_o)
  `HN_ASSERT_KNOWN(buf_req_valid_known_a, buf_req_valid_o)
  `HN_ASSERT(buf_req_known_a, buf_req_valid_o |-> !$isunknown(buf_req_o))
  `HN_ASSERT(buf_skid_behind_out_a, buf_skid_valid_q |-> buf_out_valid_q)
  `HN_ASSERT(bad_kind_popped_a, head_bad |-> rsp_pop)
  `HN_ASSERT(fatal_follows_bad_kind_a, head_bad |=> fatal_o)
  `HN_ASSERT(offer_no_overflow_a, offer_push |-> !offer_valid_q[offer_wr_q])
  `HN_ASSERT(
      offer_in_order_a,
      offer_pop |-> (offer_tag_q[offer_rd_q].tag == be_cmd_o.tag) && (offer_tag_q[offer_rd_q].gen == be_cmd_o.gen))
  `HN_ASSERT(offer_head_first_a, (offer_valid_q != '0) |-> offer_valid_q[offer_rd_q])
  `HN_COVER(abort_data_c, done_take_abort)
  `HN_COVER(abort_not_taken_c, qm_ctl_ready_o && qm_ctl_drop)
  `HN_COVER(buf_skid_used_c, buf_skid_valid_q)
  `HN_COVER(bad_kind_c, head_bad)

endmodule
