// Proof harness of the PI engine with a shadow of every DATA request.
module hn_fv_pi
  import hn_pkg::*;
  import hn_pi_pkg::*;
  import hn_fv_pi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic data_abort_i,

    input  logic          xfer_valid_i,
    output logic          xfer_ready_o,
    input  hn_xfer_t      xfer_i,
    output logic          xfer_valid_o,
    input  logic          xfer_ready_i,
    output hn_xfer_t      xfer_o,
    input  logic          ddone_valid_i,
    output logic          ddone_ready_o,
    input  hn_data_done_t ddone_i,
    input  logic          land_valid_i,
    input  logic [PiSlotW-1:0] land_slot_i,
    input  logic [BufLineW:0] land_line_i,
    output logic          ddone_valid_o,
    input  logic          ddone_ready_i,
    output hn_data_done_t ddone_o,

    output logic                tb_buf_valid_o,
    input  logic                tb_buf_ready_i,
    output hn_buf_req_t         tb_buf_o,
    input  logic                tb_rsp_valid_i,
    input  logic [LineBits-1:0] tb_rdata_i,
    output logic                fb_buf_valid_o,
    input  logic                fb_buf_ready_i,
    output hn_buf_req_t         fb_buf_o,
    input  logic                fb_rsp_valid_i,
    input  logic [LineBits-1:0] fb_rdata_i,

    output logic idle_o
);
  `include "hn_fv_assert.svh"

  localparam int unsigned ReadCntW = 4;

  // ---------------------------------------------------------------------------
  // UNIT
  // ---------------------------------------------------------------------------
  hn_ctrl_t ctrl;
  hn_buf_rsp_t tb_rsp;
  hn_buf_rsp_t fb_rsp;

  always_comb begin
    ctrl = '0;
    ctrl.data_abort = data_abort_i;
    tb_rsp.rdata = tb_rdata_i;
    fb_rsp.rdata = fb_rdata_i;
  end

  hn_pi u_pi (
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
      .land_valid_i      (land_valid_i),
      .land_slot_i       (land_slot_i),
      .land_line_i       (land_line_i),
      .ddone_valid_o     (ddone_valid_o),
      .ddone_ready_i     (ddone_ready_i),
      .ddone_o           (ddone_o),
      .tb_buf_valid_o    (tb_buf_valid_o),
      .tb_buf_ready_i    (tb_buf_ready_i),
      .tb_buf_o          (tb_buf_o),
      .tb_buf_rsp_valid_i(tb_rsp_valid_i),
      .tb_buf_rsp_i      (tb_rsp),
      .fb_buf_valid_o    (fb_buf_valid_o),
      .fb_buf_ready_i    (fb_buf_ready_i),
      .fb_buf_o          (fb_buf_o),
      .fb_buf_rsp_valid_i(fb_rsp_valid_i),
      .fb_buf_rsp_i      (fb_rsp),
      .idle_o            (idle_o)
  );

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic xfer_in;
  logic xfer_out;
  logic ddone_in;
  logic ddone_out;
  logic [IdW-1:0] in_id;
  logic [IdW-1:0] xo_id;
  logic [IdW-1:0] di_id;
  logic [IdW-1:0] do_id;

  assign xfer_in = xfer_valid_i && xfer_ready_o;
  assign xfer_out = xfer_valid_o && xfer_ready_i;
  assign ddone_in = ddone_valid_i && ddone_ready_o;
  assign ddone_out = ddone_valid_o && ddone_ready_i;
  assign in_id = id_of(xfer_i.req.reqid);
  assign xo_id = id_of(xfer_o.req.reqid);
  assign di_id = id_of(ddone_i.reqid);
  assign do_id = id_of(ddone_o.reqid);

  // Lane events inside the engine. A request reaches the to-buffer lane when its
  // slot is queued for a pass, at its first landing report or its end, and the
  // from-buffer lane when it is queued for its check. A pass starts with its
  // first step and ends with its result.
  logic tb_enter;
  logic fb_enter;
  logic [IdW-1:0] tb_enter_id;
  logic [IdW-1:0] fb_enter_id;
  logic tb_start;
  logic fb_start;
  logic tb_exit;
  logic fb_exit;
  logic [IdW-1:0] tb_exit_id;
  logic [IdW-1:0] fb_exit_id;

  assign tb_enter = u_pi.tbq_push;
  assign fb_enter = u_pi.fb_push;
  assign fb_enter_id = id_of(u_pi.in_xfer.req.reqid);
`ifdef HN_FV_PI_LANE_MODEL
  assign tb_start = u_pi.u_tb_lane.start;
  assign fb_start = u_pi.u_fb_lane.start;
`else
  assign tb_start = u_pi.u_tb_lane.u_seq.step_take_i && u_pi.u_tb_lane.u_seq.step_o.req_first;
  assign fb_start = u_pi.u_fb_lane.u_seq.step_take_i && u_pi.u_fb_lane.u_seq.step_o.req_first;
`endif
  assign tb_exit = u_pi.tb_res_valid && u_pi.tb_res_ready;
  assign tb_exit_id = id_of(u_pi.tb_res_owner.reqid);
  assign fb_exit = u_pi.fb_res_valid && u_pi.fb_res_ready;
  assign fb_exit_id = id_of(u_pi.held_head.xfer.req.reqid);

  // ---------------------------------------------------------------------------
  // SHADOW
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;
  hn_fv_id_e state_q[NumIds];
  hn_fv_kind_e kind_q[NumIds];
  logic to_host_q[NumIds];
  hn_pi_mark_t mark_q[NumIds];  // given on xfer_o
  logic landed_q[NumIds];  // its end came in with a mark
  logic reported_q[NumIds];  // a landing report came for it
  logic [BufLineW:0] bound_q[NumIds];  // highest line bound reported
  logic [BufLineW:0] end_line_q[NumIds];  // end of its lines in the buffer
  hn_done_e back_done_q[NumIds];  // end taken on ddone_i
  hn_status_t back_status_q[NumIds];
  logic laned_q[NumIds];
  logic started_q[NumIds];
  logic doomed_q[NumIds];  // waited for its pass during a controller reset
  logic [IdW-1:0] ticket_q[NumIds];  // place in its lane
  logic [IdW-1:0] tb_enter_q;
  logic [IdW-1:0] tb_start_q;
  logic [IdW-1:0] tb_exit_q;
  logic [IdW-1:0] fb_enter_q;
  logic [IdW-1:0] fb_start_q;
  logic [IdW-1:0] fb_exit_q;
  logic [PiSlots-1:0] owned_q;  // slot named on xfer_o and not yet released
  logic [IdW-1:0] owner_q[PiSlots];

  always_ff @(posedge clk_i) first_q <= 1'b0;

  assign tb_enter_id = owner_q[u_pi.tbq_push_slot];

  // A request waits for its pass from its arrival (from-buffer) or its queueing
  // (to-buffer) until its first step, or until its end is on offer.
  logic waiting[NumIds];

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      waiting[i] = !started_q[i] && !(ddone_valid_o && (do_id == IdW'(i))) &&
          (((kind_q[i] == KindFb) && (state_q[i] == IdIn)) ||
           ((kind_q[i] == KindTb) && laned_q[i]));
    end
  end

  // One block with its metadata, from the request's first byte
  logic [BufLineW:0] in_end_line;
  logic [IdW-1:0] land_id;

  assign in_end_line = (BufLineW + 1)'((32'(xfer_i.req.buf_addr) + 512 +
                                        8 * 32'(xfer_i.pi.fmt.md_units) + 31) / 32);
  assign land_id = owner_q[land_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumIds; i++) begin
        state_q[i] <= IdFree;
        kind_q[i] <= KindPlain;
        to_host_q[i] <= 1'b0;
        mark_q[i] <= '0;
        landed_q[i] <= 1'b0;
        reported_q[i] <= 1'b0;
        bound_q[i] <= '0;
        end_line_q[i] <= '0;
        back_done_q[i] <= DoneOk;
        back_status_q[i] <= '0;
        laned_q[i] <= 1'b0;
        started_q[i] <= 1'b0;
        doomed_q[i] <= 1'b0;
        ticket_q[i] <= '0;
      end
      tb_enter_q <= '0;
      tb_start_q <= '0;
      tb_exit_q <= '0;
      fb_enter_q <= '0;
      fb_start_q <= '0;
      fb_exit_q <= '0;
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        if (data_abort_i && waiting[i]) doomed_q[i] <= 1'b1;
      end

      if (tb_enter) begin
        laned_q[tb_enter_id] <= 1'b1;
        ticket_q[tb_enter_id] <= tb_enter_q;
        tb_enter_q <= tb_enter_q + 1'b1;
      end
      if (fb_enter) begin
        laned_q[fb_enter_id] <= 1'b1;
        ticket_q[fb_enter_id] <= fb_enter_q;
        fb_enter_q <= fb_enter_q + 1'b1;
      end
      if (tb_start) tb_start_q <= tb_start_q + 1'b1;
      if (fb_start) fb_start_q <= fb_start_q + 1'b1;
      for (int i = 0; i < NumIds; i++) begin
        if (tb_start && laned_q[i] && (kind_q[i] == KindTb) && (ticket_q[i] == tb_start_q)) begin
          started_q[i] <= 1'b1;
        end
        if (fb_start && laned_q[i] && (kind_q[i] == KindFb) && (ticket_q[i] == fb_start_q)) begin
          started_q[i] <= 1'b1;
        end
      end
      if (tb_exit) begin
        laned_q[tb_exit_id] <= 1'b0;
        tb_exit_q <= tb_exit_q + 1'b1;
      end
      if (fb_exit) begin
        laned_q[fb_exit_id] <= 1'b0;
        fb_exit_q <= fb_exit_q + 1'b1;
      end

      if (xfer_out) begin
        state_q[xo_id] <= IdOut;
        mark_q[xo_id] <= xfer_o.mark;
      end
      if (land_valid_i) begin
        reported_q[land_id] <= 1'b1;
        bound_q[land_id] <= land_line_i;
      end
      if (ddone_in) begin
        state_q[di_id] <= IdBack;
        landed_q[di_id] <= ddone_i.mark.valid;
        back_done_q[di_id] <= ddone_i.done;
        back_status_q[di_id] <= ddone_i.status;
      end
      if (ddone_out) begin
        state_q[do_id] <= IdFree;
        landed_q[do_id] <= 1'b0;
        reported_q[do_id] <= 1'b0;
        bound_q[do_id] <= '0;
        started_q[do_id] <= 1'b0;
        doomed_q[do_id] <= 1'b0;
      end

      // A new request of a number that has just left
      if (xfer_in) begin
        state_q[in_id] <= IdIn;
        kind_q[in_id] <= kind_of(xfer_i);
        to_host_q[in_id] <= xfer_i.to_host;
        mark_q[in_id] <= '0;
        landed_q[in_id] <= 1'b0;
        reported_q[in_id] <= 1'b0;
        bound_q[in_id] <= '0;
        end_line_q[in_id] <= in_end_line;
        laned_q[in_id] <= 1'b0;
        started_q[in_id] <= 1'b0;
        doomed_q[in_id] <= 1'b0;
      end
    end
  end

  // Slot owners, from the slot's naming on xfer_o to its release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      for (int s = 0; s < PiSlots; s++) owner_q[s] <= '0;
    end else begin
      if (u_pi.pass_release) owned_q[u_pi.pass_release_idx] <= 1'b0;
      if (xfer_out && xfer_o.mark.valid) begin
        owned_q[xfer_o.mark.slot] <= 1'b1;
        owner_q[xfer_o.mark.slot] <= xo_id;
      end
    end
  end

  // Reads granted and not yet answered, and fairness counts
  logic [ReadCntW-1:0] tb_reads_q;
  logic [ReadCntW-1:0] fb_reads_q;
  logic tb_read_grant;
  logic fb_read_grant;

  assign tb_read_grant = tb_buf_valid_o && tb_buf_ready_i && !tb_buf_o.we;
  assign fb_read_grant = fb_buf_valid_o && fb_buf_ready_i && !fb_buf_o.we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_reads_q <= '0;
      fb_reads_q <= '0;
    end else begin
      tb_reads_q <= tb_reads_q + ReadCntW'(tb_read_grant) - ReadCntW'(tb_rsp_valid_i);
      fb_reads_q <= fb_reads_q + ReadCntW'(fb_read_grant) - ReadCntW'(fb_rsp_valid_i);
    end
  end

  // Inputs of the cycle before
  logic abort_q;
  logic idle_q;
  logic tb_offer_q;  // a buffer request was on offer and not taken
  logic fb_offer_q;
  logic tb_skid_q;  // a read waited behind it in the lane's skid register
  logic fb_skid_q;
  logic tb_skid;
  logic fb_skid;

`ifdef HN_FV_PI_LANE_MODEL
  assign tb_skid = 1'b0;
  assign fb_skid = 1'b0;
`else
  assign tb_skid = u_pi.u_tb_lane.skid_valid_q && !u_pi.u_tb_lane.skid_q.we;
  assign fb_skid = u_pi.u_fb_lane.skid_valid_q;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
      idle_q <= 1'b0;
      tb_offer_q <= 1'b0;
      fb_offer_q <= 1'b0;
      tb_skid_q <= 1'b0;
      fb_skid_q <= 1'b0;
    end else begin
      abort_q <= data_abort_i;
      idle_q <= idle_o;
      tb_offer_q <= tb_buf_valid_o && !tb_buf_ready_i;
      fb_offer_q <= fb_buf_valid_o && !fb_buf_ready_i;
      tb_skid_q <= tb_skid;
      fb_skid_q <= fb_skid;
    end
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  `HN_FV_ASSUME(reset_first_m, !first_q || !rst_ni)
  `HN_FV_ASSUME(reset_once_m, first_q || !$past(rst_ni) || rst_ni)

  // Data aborts end only while the engine is idle, as the reset controller
  // clears the tables once every unit is idle
  `HN_FV_ASSUME(abort_held_m, first_q || !abort_q || data_abort_i || (idle_q && idle_o))

  // Offers are held until taken
  `HN_FV_ASSUME(xfer_stable_m, first_q || !$past(rst_ni && xfer_valid_i && !xfer_ready_o) ||
                               (xfer_valid_i && (xfer_i == $past(xfer_i))))
  `HN_FV_ASSUME(ddone_stable_m, first_q || !$past(rst_ni && ddone_valid_i && !ddone_ready_o) ||
                                (ddone_valid_i && (ddone_i == $past(ddone_i))))

  // A request takes a free number, with the tag, generation and firmware bit of
  // that number. Only the fields that decide the pass are free. One block of 512
  // bytes with 8 or 16 metadata bytes keeps every pass short, and the buffer
  // address covers every dword of a line.
  `HN_FV_ASSUME(xfer_id_m, !xfer_valid_i || ((state_q[in_id] == IdFree) &&
                                             (xfer_i.req.reqid[ReqIdW-1:IdW] == '0) &&
                                             (xfer_i.req.tag == tag_of(in_id)) &&
                                             (xfer_i.req.gen == gen_of(in_id)) &&
                                             (xfer_i.req.fw == fw_of(in_id))))
  `HN_FV_ASSUME(xfer_shape_m, !xfer_valid_i || ((xfer_i.req.total == XferLenW'(4096)) &&
                                                (xfer_i.req.offset[XferLenW-1:10] == '0) &&
                                                (xfer_i.req.offset[8:0] == '0) &&
                                                (xfer_i.req.length == XferLenW'(512)) &&
                                                (xfer_i.req.buf_addr[BufAddrW-1:8] == '0) &&
                                                (xfer_i.req.buf_addr[1:0] == '0) &&
                                                (xfer_i.psdt == '0) && (xfer_i.dptr1 == '0) &&
                                                (xfer_i.dptr2 == '0) && (xfer_i.mark == '0)))
  `HN_FV_ASSUME(xfer_pi_m, !xfer_valid_i || (xfer_i.pi.fmt.valid && (xfer_i.pi.fmt.lbads == '0) &&
                                             ((xfer_i.pi.fmt.md_units == MdUnitW'(1)) ||
                                              (xfer_i.pi.fmt.md_units == MdUnitW'(2))) &&
                                             (xfer_i.pi.ilbrt[31:2] == '0) &&
                                             (xfer_i.pi.lbat[15:2] == '0) &&
                                             (xfer_i.pi.lbatm[15:2] == '0) &&
                                             (xfer_i.pi.mptr == '0)))

  // The data path ends each request it was given once, with its mark, and never
  // rejects one
  `HN_FV_ASSUME(ddone_id_m, !ddone_valid_i || ((state_q[di_id] == IdOut) &&
                                               (ddone_i.reqid[ReqIdW-1:IdW] == '0) &&
                                               (ddone_i.tag == tag_of(di_id)) &&
                                               (ddone_i.gen == gen_of(di_id)) &&
                                               (ddone_i.fw == fw_of(di_id)) &&
                                               (ddone_i.mark == mark_q[di_id]) &&
                                               (ddone_i.done != DoneReject) &&
                                               ((ddone_i.done == DoneXferErr) ||
                                                (ddone_i.status == '0))))

  // The data mover reports the landed bursts of a request it was given, in
  // order, each with a bound within the request's lines, and none after the
  // request's end. Reports come in any cycle, during a reset too.
  `HN_FV_ASSUME(land_m, !land_valid_i || (owned_q[land_slot_i] && (state_q[land_id] == IdOut) &&
                                          (land_line_i >= bound_q[land_id]) &&
                                          (land_line_i <= end_line_q[land_id])))

  // The buffer answers reads only, in order, at least a cycle after the grant
  `HN_FV_ASSUME(tb_rsp_m, !tb_rsp_valid_i || (tb_reads_q != '0))
  `HN_FV_ASSUME(fb_rsp_m, !fb_rsp_valid_i || (fb_reads_q != '0))


  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Each request leaves once on xfer_o, a read only after its check passed, and
  // keeps its fields. A to-buffer request carries a slot no other request holds.
  `HN_FV_ASSERT(xfer_once_a, !rst_ni || !xfer_valid_o ||
                             ((state_q[xo_id] == IdIn) &&
                              ((kind_q[xo_id] != KindFb) || (started_q[xo_id] && !laned_q[xo_id]))))
  `HN_FV_ASSERT(xfer_fields_a, !rst_ni || !xfer_valid_o ||
                               ((xfer_o.req.reqid[ReqIdW-1:IdW] == '0) &&
                                (xfer_o.req.tag == tag_of(xo_id)) &&
                                (xfer_o.req.gen == gen_of(xo_id)) &&
                                (xfer_o.req.fw == fw_of(xo_id)) &&
                                (xfer_o.to_host == to_host_q[xo_id]) &&
                                (xfer_o.mark.valid == (kind_q[xo_id] == KindTb)) &&
                                (xfer_o.mark.valid || (xfer_o.mark.slot == '0))))
  `HN_FV_ASSERT(slot_free_a, !rst_ni || !xfer_valid_o || !xfer_o.mark.valid ||
                             !owned_q[xfer_o.mark.slot])

  // Each request, or end taken from the data path, leaves once as a be_done
  `HN_FV_ASSERT(done_once_a, !rst_ni || !ddone_valid_o ||
                             (state_q[do_id] == IdBack) ||
                             ((state_q[do_id] == IdIn) && (kind_q[do_id] == KindFb) &&
                              (!laned_q[do_id] || started_q[do_id])))
  `HN_FV_ASSERT(done_fields_a, !rst_ni || !ddone_valid_o ||
                               ((ddone_o.reqid[ReqIdW-1:IdW] == '0) &&
                                (ddone_o.tag == tag_of(do_id)) && (ddone_o.gen == gen_of(do_id)) &&
                                (ddone_o.fw == fw_of(do_id)) && (ddone_o.mark == '0)))

  // An end without a pass goes out as it came, a landed one that was checked
  // ends with its check, and a read that fails ends without moving
  logic do_checked;
  logic do_check_code;

  assign do_checked = (state_q[do_id] == IdIn) ||
      ((kind_q[do_id] == KindTb) && (back_done_q[do_id] == DoneOk));
  assign do_check_code = (ddone_o.done == DoneOk) || (ddone_o.done == DoneAborted) ||
      ((ddone_o.done == DoneXferErr) && (ddone_o.status.sct == SctMediaError) &&
       (ddone_o.status.crd == '0) &&
       ((ddone_o.status.sc == ScGuardCheck) || (ddone_o.status.sc == ScAppTagCheck) ||
        (ddone_o.status.sc == ScRefTagCheck)));

  `HN_FV_ASSERT(done_passthrough_a, !rst_ni || !ddone_valid_o || do_checked ||
                                    ((ddone_o.done == back_done_q[do_id]) &&
                                     (ddone_o.status == back_status_q[do_id])))
  `HN_FV_ASSERT(done_checked_a, !rst_ni || !ddone_valid_o || !do_checked ||
                                (do_check_code && ((ddone_o.done == DoneXferErr) ||
                                                   (ddone_o.status == '0)) &&
                                 ((state_q[do_id] != IdIn) || (ddone_o.done != DoneOk))))

  // A controller reset ends every request still waiting for its pass as aborted,
  // unless the data mover failed it, which decides
  `HN_FV_ASSERT(reset_aborted_a, !rst_ni || !ddone_valid_o || !doomed_q[do_id] || !do_checked ||
                                 ((ddone_o.done == DoneAborted) && (ddone_o.status == '0)))
  `HN_FV_ASSERT(reset_no_pass_a, !rst_ni || !xfer_valid_o || !doomed_q[xo_id])
  `HN_FV_ASSERT(reset_no_read_a, !rst_ni || !abort_q ||
                                 ((!tb_buf_valid_o || tb_buf_o.we || tb_offer_q || tb_skid_q) &&
                                  (!fb_buf_valid_o || fb_offer_q || fb_skid_q)))

  // Ends waiting in the data mover's queue
  logic in_dd[NumIds];
  hn_data_done_t dd_entry[2];

  always_comb begin
    for (int k = 0; k < 2; k++) dd_entry[k] = u_pi.u_done_fifo.mem_q[k];
    for (int i = 0; i < NumIds; i++) begin
      in_dd[i] = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if ((IdW'((k + 2 - 32'(u_pi.u_done_fifo.rd_ptr_q)) % 2) < IdW'(u_pi.u_done_fifo.level_q)) &&
            (id_of(dd_entry[k].reqid) == IdW'(i))) begin
          in_dd[i] = 1'b1;
        end
      end
    end
  end

  // Slots: the lane checks the request that holds its slot, and a slot is freed
  // by the request that holds it, once its end is in
  `HN_FV_ASSERT(slot_lane_a, !rst_ni || !(u_pi.tb_read_q && u_pi.tb_lane_ready) ||
                             (owned_q[u_pi.tb_read_slot_q] &&
                              (owner_q[u_pi.tb_read_slot_q] == id_of(u_pi.tb_owner.reqid)) &&
                              (u_pi.tb_owner.tag == tag_of(owner_q[u_pi.tb_read_slot_q])) &&
                              (u_pi.tb_owner.gen == gen_of(owner_q[u_pi.tb_read_slot_q])) &&
                              (u_pi.tb_owner.fw == fw_of(owner_q[u_pi.tb_read_slot_q]))))
  `HN_FV_ASSERT(slot_pass_release_a, !rst_ni || !u_pi.pass_release ||
                                     (owned_q[u_pi.pass_release_idx] &&
                                      (owner_q[u_pi.pass_release_idx] == tb_exit_id)))
  `HN_FV_ASSERT(slot_release_landed_a, !rst_ni || !u_pi.pass_release ||
                                       ((state_q[tb_exit_id] == IdBack) && !in_dd[tb_exit_id]))

  // The landing state a pass sees by its slot is its own request's: its end is
  // in once the engine says so, with that end's outcome, and a bound shown is
  // the latest its request's reports gave
  for (genvar k = 0; k < PiSlots; k++) begin : g_land
    logic [IdW-1:0] id;

    assign id = owner_q[k];

    `HN_FV_ASSERT(land_all_a, !rst_ni || !owned_q[k] || !u_pi.landed_q[k] ||
                              ((state_q[id] == IdBack) && !in_dd[id] &&
                               (u_pi.outcome_q[k].done == back_done_q[id]) &&
                               (u_pi.outcome_q[k].status == back_status_q[id])))
    `HN_FV_ASSERT(land_line_a, !rst_ni || !owned_q[k] || !u_pi.wm_valid_q ||
                               (u_pi.wm_slot_q != PiSlotW'(k)) ||
                               (reported_q[id] && (u_pi.wm_line_q == bound_q[id])))
  end

  // Each lane returns its results in the order its requests reached it
  `HN_FV_ASSERT(tb_order_a, !rst_ni || !tb_exit ||
                            (laned_q[tb_exit_id] && (kind_q[tb_exit_id] == KindTb) &&
                             started_q[tb_exit_id] && (ticket_q[tb_exit_id] == tb_exit_q)))
  `HN_FV_ASSERT(fb_order_a, !rst_ni || !fb_exit ||
                            (laned_q[fb_exit_id] && (kind_q[fb_exit_id] == KindFb) &&
                             started_q[fb_exit_id] && (ticket_q[fb_exit_id] == fb_exit_q)))

  // Nothing is held while the engine reports idle
  logic held_any;

  always_comb begin
    held_any = 1'b0;
    for (int i = 0; i < NumIds; i++) begin
      held_any = held_any || (state_q[i] == IdIn) || (state_q[i] == IdBack);
    end
  end

  `HN_FV_ASSERT(idle_empty_a, !rst_ni || !idle_o || !held_any)

`ifdef HN_FV_PI_LANE_MODEL
  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // The engine's queues, the abstract lanes and the slot table against the
  // shadow. Every request in the engine stands in exactly one place, in order.
  localparam int unsigned InDepth = 2;
  localparam int unsigned HeldDepth = 4;
  localparam int unsigned CntW = 4;

  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [GenW-1:0]   gen;
    logic [ReqIdW-1:0] reqid;
    logic              fw;
    hn_pi_lreq_t       lreq;
  } slot_view_t;


  function automatic logic [IdW-1:0] place(input int unsigned k, input int unsigned rd,
                                           input int unsigned depth);
    return IdW'((k + depth - rd) % depth);
  endfunction

  // Fields that follow from the request number
  function automatic logic xfer_ok(input hn_xfer_t xfer);
    return (xfer.req.reqid[ReqIdW-1:IdW] == '0) && (xfer.req.tag == tag_of(id_of(xfer.req.reqid))) &&
        (xfer.req.gen == gen_of(id_of(xfer.req.reqid))) &&
        (xfer.req.fw == fw_of(id_of(xfer.req.reqid)));
  endfunction

  function automatic logic done_ok(input hn_data_done_t done);
    return (done.reqid[ReqIdW-1:IdW] == '0) && (done.tag == tag_of(id_of(done.reqid))) &&
        (done.gen == gen_of(id_of(done.reqid))) && (done.fw == fw_of(id_of(done.reqid)));
  endfunction

  // A pass's end: the data mover's failure as it came, or else the check's
  // outcome, aborted if the pass waited through a reset
  function automatic logic end_fields_ok(input hn_data_done_t word, input hn_done_e back_done,
                                         input hn_status_t back_status, input logic doomed);
    logic code_form;
    code_form = (word.done == DoneOk) || (word.done == DoneAborted) ||
        ((word.done == DoneXferErr) && (word.status.sct == SctMediaError) && (word.status.crd == '0) &&
         ((word.status.sc == ScGuardCheck) || (word.status.sc == ScAppTagCheck) ||
          (word.status.sc == ScRefTagCheck)));
    if (word.mark != '0) return 1'b0;
    if (back_done != DoneOk) return (word.done == back_done) && (word.status == back_status);
    return code_form && ((word.done == DoneXferErr) || (word.status == '0)) &&
        (!doomed || (word.done == DoneAborted));
  endfunction

  function automatic logic owner_ok(input hn_pi_owner_t owner);
    return (owner.reqid[ReqIdW-1:IdW] == '0) && (owner.tag == tag_of(id_of(owner.reqid))) &&
        (owner.gen == gen_of(id_of(owner.reqid))) && (owner.fw == fw_of(id_of(owner.reqid)));
  endfunction

  // Queue words
  hn_xfer_t in_word[InDepth];
  logic [InDepth-1:0] in_used;
  hn_xfer_t held_word[HeldDepth];
  logic [1:0] held_order[HeldDepth];
  logic [HeldDepth-1:0] held_used;
  logic [IdW-1:0] held_pos[HeldDepth];
  logic [1:0] lreq_order[HeldDepth];
  logic [HeldDepth-1:0] lreq_used;
  logic [IdW-1:0] lreq_pos[HeldDepth];
  hn_data_done_t dd_word[2];
  logic [1:0] dd_used;
  logic [PiSlotW-1:0] tbq_word[PiSlots];
  logic [PiSlots-1:0] tbq_used;
  logic [IdW-1:0] tbq_pos[PiSlots];
  hn_data_done_t end_word[PiSlots];
  logic [PiSlots-1:0] end_used;
  slot_view_t table_word[PiSlots];
  hn_pi_owner_t tb_ring[NumHandles];
  logic [NumHandles-1:0] tb_ring_used;
  logic [IdW-1:0] tb_ring_pos[NumHandles];
  logic [1:0] fb_ring[NumHandles];
  logic [NumHandles-1:0] fb_ring_used;
  logic [IdW-1:0] fb_ring_pos[NumHandles];
  logic [IdW-1:0] tb_count;
  logic [IdW-1:0] tb_started;
  logic [IdW-1:0] fb_count;
  logic [IdW-1:0] fb_started;
  logic [IdW-1:0] xo_word_id;
  logic [IdW-1:0] do_word_id;

  assign tb_count = IdW'(u_pi.u_tb_lane.count_q);
  assign tb_started = IdW'(u_pi.u_tb_lane.started_q);
  assign fb_count = IdW'(u_pi.u_fb_lane.count_q);
  assign fb_started = IdW'(u_pi.u_fb_lane.started_q);
  assign xo_word_id = id_of(u_pi.xo_q.req.reqid);
  assign do_word_id = id_of(u_pi.do_q.reqid);

  always_comb begin
    for (int k = 0; k < InDepth; k++) begin
      in_word[k] = u_pi.u_in_fifo.mem_q[k];
      in_used[k] = place(k, u_pi.u_in_fifo.rd_ptr_q, InDepth) < IdW'(u_pi.u_in_fifo.level_q);
      dd_word[k] = u_pi.u_done_fifo.mem_q[k];
      dd_used[k] = place(k, u_pi.u_done_fifo.rd_ptr_q, 2) < IdW'(u_pi.u_done_fifo.level_q);
    end
    for (int k = 0; k < HeldDepth; k++) begin
      {held_order[k], held_word[k]} = u_pi.u_held_fifo.mem_q[k];
      held_pos[k] = place(k, u_pi.u_held_fifo.rd_ptr_q, HeldDepth);
      held_used[k] = held_pos[k] < IdW'(u_pi.u_held_fifo.level_q);
      lreq_order[k] = u_pi.u_fb_lreq_fifo.mem_q[k][1:0];
      lreq_pos[k] = place(k, u_pi.u_fb_lreq_fifo.rd_ptr_q, HeldDepth);
      lreq_used[k] = lreq_pos[k] < IdW'(u_pi.u_fb_lreq_fifo.level_q);
    end
    for (int k = 0; k < PiSlots; k++) begin
      tbq_word[k] = u_pi.u_tb_fifo.mem_q[k];
      tbq_pos[k] = place(k, u_pi.u_tb_fifo.rd_ptr_q, PiSlots);
      tbq_used[k] = tbq_pos[k] < IdW'(u_pi.u_tb_fifo.level_q);
      end_word[k] = u_pi.u_tb_end_fifo.mem_q[k];
      end_used[k] = place(k, u_pi.u_tb_end_fifo.rd_ptr_q, PiSlots) < IdW'(u_pi.u_tb_end_fifo.level_q);
      table_word[k] = u_pi.u_table.g_flops.g_memory.mem_q[k];
    end
    for (int h = 0; h < NumHandles; h++) begin
      tb_ring[h] = u_pi.u_tb_lane.ids_q[h];
      tb_ring_pos[h] = place(h, u_pi.u_tb_lane.rd_q, NumHandles);
      tb_ring_used[h] = tb_ring_pos[h] < tb_count;
      fb_ring[h] = u_pi.u_fb_lane.ids_q[h];
      fb_ring_pos[h] = place(h, u_pi.u_fb_lane.rd_q, NumHandles);
      fb_ring_used[h] = fb_ring_pos[h] < fb_count;
    end
  end

  // Places of each request outside the to-buffer lane, and the places inside a lane
  logic [CntW-1:0] places[NumIds];
  logic [CntW-1:0] lane_places[NumIds];

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      lane_places[i] = '0;
      for (int k = 0; k < HeldDepth; k++) begin
        if (held_used[k] && (id_of(held_word[k].req.reqid) == IdW'(i))) begin
          lane_places[i] = lane_places[i] + 1'b1;
        end
      end
      for (int k = 0; k < PiSlots; k++) begin
        if (tbq_used[k] && owned_q[tbq_word[k]] && (owner_q[tbq_word[k]] == IdW'(i))) begin
          lane_places[i] = lane_places[i] + 1'b1;
        end
      end
      for (int h = 0; h < NumHandles; h++) begin
        if (tb_ring_used[h] && (id_of(tb_ring[h].reqid) == IdW'(i))) begin
          lane_places[i] = lane_places[i] + 1'b1;
        end
      end
      if (u_pi.tb_read_q && owned_q[u_pi.tb_read_slot_q] &&
          (owner_q[u_pi.tb_read_slot_q] == IdW'(i))) begin
        lane_places[i] = lane_places[i] + 1'b1;
      end
      places[i] = '0;
      for (int k = 0; k < InDepth; k++) begin
        if (in_used[k] && (id_of(in_word[k].req.reqid) == IdW'(i))) places[i] = places[i] + 1'b1;
        if (dd_used[k] && (id_of(dd_word[k].reqid) == IdW'(i))) places[i] = places[i] + 1'b1;
      end
      for (int k = 0; k < HeldDepth; k++) begin
        if (held_used[k] && (id_of(held_word[k].req.reqid) == IdW'(i))) places[i] = places[i] + 1'b1;
      end
      for (int k = 0; k < PiSlots; k++) begin
        if (end_used[k] && (id_of(end_word[k].reqid) == IdW'(i))) places[i] = places[i] + 1'b1;
      end
      if (u_pi.xo_valid_q && (xo_word_id == IdW'(i))) places[i] = places[i] + 1'b1;
      if (u_pi.do_valid_q && (do_word_id == IdW'(i))) places[i] = places[i] + 1'b1;
    end
  end

  for (genvar i = 0; i < NumIds; i++) begin : g_id
    logic held;
    logic exited;
    logic out_or_back;

    assign held = (state_q[i] == IdIn) || (state_q[i] == IdBack);
    assign exited = started_q[i] && !laned_q[i];
    assign out_or_back = (state_q[i] == IdOut) || (state_q[i] == IdBack);

    // A to-buffer request whose end has been taken in stands only in its lane
    `HN_FV_ASSERT(inv_places_a, !rst_ni || ((places[i] == CntW'(held && !((kind_q[i] == KindTb) &&
                                                                        (state_q[i] == IdBack) &&
                                                                        laned_q[i] && !in_dd[i]))) &&
                                            (lane_places[i] == CntW'(laned_q[i]))))
    `HN_FV_ASSERT(inv_flags_a, !rst_ni ||
                               ((!laned_q[i] || ((kind_q[i] == KindFb) && (state_q[i] == IdIn)) ||
                                 ((kind_q[i] == KindTb) && out_or_back)) &&
                                (!started_q[i] || ((kind_q[i] == KindFb) && (state_q[i] != IdFree)) ||
                                 ((kind_q[i] == KindTb) && out_or_back)) &&
                                (!started_q[i] || laned_q[i] || (kind_q[i] != KindTb) ||
                                 (state_q[i] == IdBack)) &&
                                (!landed_q[i] || ((state_q[i] == IdBack) && (kind_q[i] == KindTb))) &&
                                (!reported_q[i] || ((kind_q[i] == KindTb) && out_or_back)) &&
                                (!reported_q[i] || laned_q[i] || started_q[i]) &&
                                (bound_q[i] <= end_line_q[i]) &&
                                (((state_q[i] == IdBack) && (kind_q[i] == KindTb)) == landed_q[i]) &&
                                ((kind_q[i] != KindTb) || (state_q[i] != IdBack) || laned_q[i] ||
                                 started_q[i] || in_dd[i]) &&
                                (!in_dd[i] || (state_q[i] == IdBack)) &&
                                ((kind_q[i] != KindFb) || (state_q[i] != IdBack) ||
                                 !mark_q[i].valid) &&
                                (((state_q[i] != IdIn) && (kind_q[i] == KindTb)) ||
                                 (mark_q[i] == '0)) &&
                                ((state_q[i] == IdIn) || (state_q[i] == IdFree) ||
                                 (mark_q[i].valid == (kind_q[i] == KindTb))) &&
                                (!mark_q[i].valid || (mark_q[i].slot < PiSlots)) &&
                                ((kind_q[i] != KindFb) || (state_q[i] != IdOut) || exited) &&
                                ((kind_q[i] != KindFb) || (state_q[i] != IdBack) || exited) &&
                                ((kind_q[i] != KindFb) || !exited || !doomed_q[i] ||
                                 (state_q[i] == IdIn)) &&
                                (kind_q[i] != hn_fv_kind_e'(2'd3)) &&
                                ((state_q[i] != IdBack) || ((back_done_q[i] != DoneReject) &&
                                 ((back_done_q[i] == DoneXferErr) || (back_status_q[i] == '0)))) &&
                                (!doomed_q[i] || ((kind_q[i] == KindFb) && (state_q[i] == IdIn)) ||
                                 ((kind_q[i] == KindTb) && out_or_back && (laned_q[i] || started_q[i])))))
    `HN_FV_ASSERT(inv_doomed_a, !rst_ni || !doomed_q[i] || !waiting[i] || abort_q)
    // A slot is held by its request from its naming on xfer_o until its pass ends
    `HN_FV_ASSERT(inv_owner_a, !rst_ni || !mark_q[i].valid || (state_q[i] == IdIn) ||
                               (state_q[i] == IdFree) ||
                               ((owned_q[mark_q[i].slot] && (owner_q[mark_q[i].slot] == IdW'(i))) ==
                                !exited))
  end

  // Input queue and output registers
  for (genvar k = 0; k < InDepth; k++) begin : g_in
    `HN_FV_ASSERT(inv_in_a, !rst_ni || !in_used[k] ||
                            (xfer_ok(in_word[k]) && (state_q[id_of(in_word[k].req.reqid)] == IdIn) &&
                             (kind_of(in_word[k]) == kind_q[id_of(in_word[k].req.reqid)]) &&
                             (in_word[k].to_host == to_host_q[id_of(in_word[k].req.reqid)]) &&
                             (in_word[k].mark == '0) && !laned_q[id_of(in_word[k].req.reqid)] &&
                             !started_q[id_of(in_word[k].req.reqid)]))
  end
  `HN_FV_ASSERT(inv_xo_a, !rst_ni || !u_pi.xo_valid_q ||
                          (xfer_ok(u_pi.xo_q) && (state_q[xo_word_id] == IdIn) &&
                           (u_pi.xo_q.to_host == to_host_q[xo_word_id]) &&
                           (u_pi.xo_q.mark.valid == (kind_q[xo_word_id] == KindTb)) &&
                           (u_pi.xo_q.mark.valid || (u_pi.xo_q.mark.slot == '0)) &&
                           ((kind_q[xo_word_id] != KindFb) ||
                            (started_q[xo_word_id] && !laned_q[xo_word_id] && !doomed_q[xo_word_id])) &&
                           ((kind_q[xo_word_id] == KindFb) ||
                            (!started_q[xo_word_id] && !laned_q[xo_word_id])) &&
                           (!u_pi.xo_q.mark.valid ||
                            (u_pi.busy_q[u_pi.xo_q.mark.slot] && !owned_q[u_pi.xo_q.mark.slot] &&
                             (table_word[u_pi.xo_q.mark.slot].reqid == u_pi.xo_q.req.reqid) &&
                             (table_word[u_pi.xo_q.mark.slot].tag == u_pi.xo_q.req.tag) &&
                             (table_word[u_pi.xo_q.mark.slot].gen == u_pi.xo_q.req.gen) &&
                             (table_word[u_pi.xo_q.mark.slot].fw == u_pi.xo_q.req.fw)))))
  `HN_FV_ASSERT(inv_do_a, !rst_ni || !u_pi.do_valid_q ||
                          (done_ok(u_pi.do_q) && ((state_q[do_word_id] == IdBack) ||
                                                  ((state_q[do_word_id] == IdIn) &&
                                                   (kind_q[do_word_id] == KindFb) &&
                                                   !laned_q[do_word_id])) &&
                           (started_q[do_word_id] || (kind_q[do_word_id] == KindPlain) ||
                            ((kind_q[do_word_id] == KindFb) && (u_pi.do_q.done == DoneAborted) &&
                             (u_pi.do_q.status == '0))) &&
                           ((kind_q[do_word_id] != KindTb) || (!laned_q[do_word_id] &&
                            end_fields_ok(u_pi.do_q, back_done_q[do_word_id], back_status_q[do_word_id],
                                          doomed_q[do_word_id]))) &&
                           (u_pi.do_q.mark == '0)))

  // Reads waiting for their check, in lane order
  `HN_FV_ASSERT(inv_fb_levels_a, !rst_ni ||
                                 ((32'(u_pi.u_held_fifo.level_q) ==
                                   32'(u_pi.u_fb_lreq_fifo.level_q) + 32'(fb_count)) &&
                                  (fb_enter_q == fb_exit_q + IdW'(u_pi.u_held_fifo.level_q)) &&
                                  (fb_start_q == fb_exit_q + fb_started) &&
                                  (fb_started <= fb_count) &&
                                  (u_pi.u_held_fifo.wr_ptr_q == u_pi.u_held_fifo.rd_ptr_q +
                                   2'(u_pi.u_held_fifo.level_q)) &&
                                  (u_pi.u_fb_lreq_fifo.wr_ptr_q == u_pi.u_fb_lreq_fifo.rd_ptr_q +
                                   2'(u_pi.u_fb_lreq_fifo.level_q)) &&
                                  (32'(u_pi.u_held_fifo.level_q) <= HeldDepth) &&
                                  (u_pi.u_fb_lane.wr_q == u_pi.u_fb_lane.rd_q + HandleW'(fb_count)) &&
                                  (32'(fb_count) <= NumHandles)))
  for (genvar k = 0; k < HeldDepth; k++) begin : g_held
    logic [IdW-1:0] id;
    logic [HandleW-1:0] handle;

    assign id = id_of(held_word[k].req.reqid);
    assign handle = HandleW'(u_pi.u_fb_lane.rd_q + HandleW'(held_pos[k]));

    `HN_FV_ASSERT(inv_held_a, !rst_ni || !held_used[k] ||
                              (xfer_ok(held_word[k]) && (state_q[id] == IdIn) &&
                               (kind_q[id] == KindFb) && laned_q[id] &&
                               (held_word[k].to_host == to_host_q[id]) &&
                               (kind_of(held_word[k]) == KindFb) && (held_word[k].mark == '0) &&
                               (ticket_q[id] == fb_exit_q + held_pos[k]) &&
                               (held_order[k] == 2'(u_pi.fb_order_q - 2'(u_pi.u_held_fifo.level_q) +
                                                    2'(held_pos[k]))) &&
                               (started_q[id] == (held_pos[k] < fb_started)) &&
                               ((held_pos[k] >= fb_count) ||
                                ((fb_ring[handle] == held_order[k]) &&
                                 (u_pi.u_fb_lane.doomed_q[handle] == doomed_q[id])))))
    `HN_FV_ASSERT(inv_lreq_a, !rst_ni || !lreq_used[k] ||
                              (lreq_order[k] == 2'(u_pi.fb_order_q - 2'(u_pi.u_fb_lreq_fifo.level_q) +
                                                   2'(lreq_pos[k]))))
  end

  // Landed writes: ends from the data path, queued slots, the slot read, the lane
  `HN_FV_ASSERT(inv_tb_levels_a, !rst_ni ||
                                 ((tb_enter_q == tb_exit_q + tb_count + IdW'(u_pi.tb_read_q) +
                                   IdW'(u_pi.u_tb_fifo.level_q)) &&
                                  (tb_start_q == tb_exit_q + tb_started) && (tb_started <= tb_count) &&
                                  (u_pi.u_tb_lane.wr_q == u_pi.u_tb_lane.rd_q + HandleW'(tb_count)) &&
                                  (32'(tb_count) <= NumHandles) &&
                                  (32'(u_pi.u_tb_fifo.level_q) <= PiSlots) &&
                                  (32'(u_pi.u_tb_end_fifo.level_q) <= PiSlots) &&
                                  (32'(u_pi.u_done_fifo.level_q) <= 2) &&
                                  (32'(u_pi.u_in_fifo.level_q) <= InDepth)))
  for (genvar k = 0; k < 2; k++) begin : g_dd
    logic [IdW-1:0] id;

    assign id = id_of(dd_word[k].reqid);

    `HN_FV_ASSERT(inv_dd_a, !rst_ni || !dd_used[k] ||
                            (done_ok(dd_word[k]) && (state_q[id] == IdBack) &&
                             (dd_word[k].mark == mark_q[id]) && (dd_word[k].done == back_done_q[id]) &&
                             (dd_word[k].status == back_status_q[id]) &&
                             ((kind_q[id] == KindTb) ||
                              (!laned_q[id] && (started_q[id] == (kind_q[id] == KindFb)))) &&
                             (landed_q[id] == dd_word[k].mark.valid) &&
                             ((kind_q[id] != KindTb) || (owned_q[dd_word[k].mark.slot] &&
                                                         (owner_q[dd_word[k].mark.slot] == id) &&
                                                         (laned_q[id] || !started_q[id]) &&
                                                         !u_pi.landed_q[dd_word[k].mark.slot] &&
                                                         (u_pi.queued_q[dd_word[k].mark.slot] ==
                                                          laned_q[id])))))
  end
  for (genvar k = 0; k < PiSlots; k++) begin : g_tb
    logic [IdW-1:0] id;
    logic [IdW-1:0] end_id;

    assign id = owner_q[tbq_word[k]];
    assign end_id = id_of(end_word[k].reqid);

    `HN_FV_ASSERT(inv_tbq_a, !rst_ni || !tbq_used[k] ||
                             (owned_q[tbq_word[k]] && laned_q[id] && !started_q[id] &&
                              (ticket_q[id] == tb_exit_q + tb_count + IdW'(u_pi.tb_read_q) + tbq_pos[k])))
    `HN_FV_ASSERT(inv_end_a, !rst_ni || !end_used[k] ||
                             ((end_word[k].reqid[ReqIdW-1:IdW] == '0) &&
                              (end_word[k].tag == tag_of(end_id)) && (end_word[k].gen == gen_of(end_id)) &&
                              (end_word[k].fw == fw_of(end_id)) && (state_q[end_id] == IdBack) &&
                              landed_q[end_id] && started_q[end_id] && !laned_q[end_id] &&
                              !in_dd[end_id] &&
                              end_fields_ok(end_word[k], back_done_q[end_id], back_status_q[end_id],
                                            doomed_q[end_id])))
    // A busy slot is named on xfer_o or waiting there, and its word names its request
    `HN_FV_ASSERT(inv_busy_a, !rst_ni ||
                              ((u_pi.busy_q[k] == (owned_q[k] || (u_pi.xo_valid_q && u_pi.xo_q.mark.valid &&
                                                                   (u_pi.xo_q.mark.slot == k)))) &&
                               (!owned_q[k] ||
                                ((table_word[k].reqid[ReqIdW-1:IdW] == '0) &&
                                 (id_of(table_word[k].reqid) == owner_q[k]) &&
                                 (table_word[k].tag == tag_of(owner_q[k])) &&
                                 (table_word[k].gen == gen_of(owner_q[k])) &&
                                 (table_word[k].fw == fw_of(owner_q[k])) &&
                                 (state_q[owner_q[k]] != IdFree) && (state_q[owner_q[k]] != IdIn) &&
                                 mark_q[owner_q[k]].valid && (mark_q[owner_q[k]].slot == PiSlotW'(k)) &&
                                 (u_pi.queued_q[k] == laned_q[owner_q[k]]) &&
                                 (u_pi.landed_q[k] == ((state_q[owner_q[k]] == IdBack) &&
                                                       !in_dd[owner_q[k]])))) &&
                               (!u_pi.busy_q[k] || owned_q[k] ||
                                (!u_pi.queued_q[k] && !u_pi.landed_q[k] &&
                                 !(u_pi.wm_valid_q && (u_pi.wm_slot_q == PiSlotW'(k)))))))
  end
  `HN_FV_ASSERT(inv_read_a, !rst_ni || !u_pi.tb_read_q ||
                            (owned_q[u_pi.tb_read_slot_q] &&
                             laned_q[owner_q[u_pi.tb_read_slot_q]] &&
                             !started_q[owner_q[u_pi.tb_read_slot_q]] &&
                             (ticket_q[owner_q[u_pi.tb_read_slot_q]] == tb_exit_q + tb_count) &&
                             (u_pi.table_rdata == table_word[u_pi.tb_read_slot_q])))
  for (genvar h = 0; h < NumHandles; h++) begin : g_tb_ring
    logic [IdW-1:0] id;

    assign id = id_of(tb_ring[h].reqid);

    `HN_FV_ASSERT(inv_tb_ring_a, !rst_ni || !tb_ring_used[h] ||
                                 (owner_ok(tb_ring[h]) && laned_q[id] && owned_q[tb_ring[h].slot] &&
                                  (owner_q[tb_ring[h].slot] == id) &&
                                  (ticket_q[id] == tb_exit_q + tb_ring_pos[h]) &&
                                  (started_q[id] == (tb_ring_pos[h] < tb_started)) &&
                                  (u_pi.u_tb_lane.doomed_q[h] == doomed_q[id])))
  end

  // The abstract lanes hold a result on offer unchanged
  `HN_FV_ASSERT(inv_lane_offer_a, !rst_ni ||
                                  ((!u_pi.u_tb_lane.offer_q || ((tb_started != '0) &&
                                    (u_pi.u_tb_lane.code_q <= PiAborted) &&
                                    (!u_pi.u_tb_lane.doomed_q[u_pi.u_tb_lane.rd_q] ||
                                     (u_pi.u_tb_lane.code_q == PiAborted)))) &&
                                   (!u_pi.u_fb_lane.offer_q || ((fb_started != '0) &&
                                    (u_pi.u_fb_lane.code_q <= PiAborted) &&
                                    (!u_pi.u_fb_lane.doomed_q[u_pi.u_fb_lane.rd_q] ||
                                     (u_pi.u_fb_lane.code_q == PiAborted))))))

  // Queue pointers
  function automatic logic ptrs_ok(input int unsigned rd, input int unsigned wr,
                                   input int unsigned level, input int unsigned depth);
    return (rd < depth) && (level <= depth) && (wr == (rd + level) % depth);
  endfunction

  `HN_FV_ASSERT(inv_ptrs_a, !rst_ni ||
                            (ptrs_ok(u_pi.u_in_fifo.rd_ptr_q, u_pi.u_in_fifo.wr_ptr_q,
                                     u_pi.u_in_fifo.level_q, InDepth) &&
                             ptrs_ok(u_pi.u_done_fifo.rd_ptr_q, u_pi.u_done_fifo.wr_ptr_q,
                                     u_pi.u_done_fifo.level_q, 2) &&
                             ptrs_ok(u_pi.u_tb_fifo.rd_ptr_q, u_pi.u_tb_fifo.wr_ptr_q,
                                     u_pi.u_tb_fifo.level_q, PiSlots) &&
                             ptrs_ok(u_pi.u_tb_end_fifo.rd_ptr_q, u_pi.u_tb_end_fifo.wr_ptr_q,
                                     u_pi.u_tb_end_fifo.level_q, PiSlots) &&
                             ptrs_ok(u_pi.u_held_fifo.rd_ptr_q, u_pi.u_held_fifo.wr_ptr_q,
                                     u_pi.u_held_fifo.level_q, HeldDepth) &&
                             ptrs_ok(u_pi.u_fb_lreq_fifo.rd_ptr_q, u_pi.u_fb_lreq_fifo.wr_ptr_q,
                                     u_pi.u_fb_lreq_fifo.level_q, HeldDepth)))

  // Nothing is taken before the first cycle after reset
  `HN_FV_ASSERT(inv_live_a, !rst_ni || u_pi.live_q || (!held_any && (u_pi.u_in_fifo.level_q == '0) &&
                                                          !u_pi.xo_valid_q && !u_pi.do_valid_q))
`endif

  // ---------------------------------------------------------------------------
  // LANES
  // ---------------------------------------------------------------------------
  // Whether each lane holds a request, for the progress check of the testbench
  logic tb_holds;
  logic fb_holds;

`ifdef HN_FV_PI_LANE_MODEL
  assign tb_holds = u_pi.u_tb_lane.count_q != '0;
  assign fb_holds = u_pi.u_fb_lane.count_q != '0;
`else
  assign tb_holds = u_pi.u_tb_lane.ring_count_q != '0;
  assign fb_holds = u_pi.u_fb_lane.ring_count_q != '0;
`endif

  // ---------------------------------------------------------------------------
  // REACHABILITY
  // ---------------------------------------------------------------------------
  `HN_FV_COVER(tb_result_c, rst_ni && tb_exit)
  `HN_FV_COVER(fb_result_c, rst_ni && fb_exit)
  `HN_FV_COVER(tb_two_c, rst_ni && tb_exit && (tb_exit_q == IdW'(1)))
  `HN_FV_COVER(fb_pass_c, rst_ni && xfer_out && (kind_q[xo_id] == KindFb))
  `HN_FV_COVER(reset_doomed_c, rst_ni && ddone_out && doomed_q[do_id])
  `HN_FV_COVER(reset_mid_pass_c, rst_ni && data_abort_i && u_pi.tb_busy && !abort_q)
  `HN_FV_COVER(tb_early_c, rst_ni && tb_start &&
                           (state_q[owner_q[u_pi.tb_act_owner.slot]] == IdOut))
  `HN_FV_COVER(tb_failed_end_c, rst_ni && tb_exit && (back_done_q[tb_exit_id] == DoneXferErr))

endmodule
