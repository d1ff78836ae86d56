// Command tracker: tags, per-tag state, the data gate and the abort index.
module hn_trk
  import hn_pkg::*;
  import hn_trk_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input hn_ctrl_t ctrl_i,

    // free tags
    output logic             io_tag_valid_o,
    input  logic             io_tag_ready_i,
    output hn_tag_t          io_tag_o,
    output logic             adm_tag_valid_o,
    input  logic             adm_tag_ready_i,
    output hn_tag_t          adm_tag_o,
    output logic    [TagW:0] io_tags_free_o,
    output logic    [TagW:0] adm_tags_free_o,

    // record written at release
    input  logic       rec_wr_valid_i,
    output logic       rec_wr_ready_o,
    input  hn_trk_wr_t rec_wr_i,

    // DATA requests and their results
    input  logic          data_valid_i,
    output logic          data_ready_o,
    input  hn_data_req_t  data_i,
    output logic          xfer_valid_o,
    input  logic          xfer_ready_i,
    output hn_xfer_t      xfer_o,
    input  logic          ddone_valid_i,
    output logic          ddone_ready_o,
    input  hn_data_done_t ddone_i,
    output logic          done_valid_o,
    input  logic          done_ready_i,
    output hn_be_done_t   done_o,
    output logic          done_fw_o,

    // completions
    input  logic                    ftl_cpl_valid_i,
    output logic                    ftl_cpl_ready_o,
    input  hn_complete_t            ftl_cpl_i,
    input  logic                    ftl_cpl_fw_i,
    input  logic                    qm_cpl_valid_i,
    output logic                    qm_cpl_ready_o,
    input  hn_complete_t            qm_cpl_i,
    input  logic                    disp_cpl_valid_i,
    output logic                    disp_cpl_ready_o,
    input  hn_complete_t            disp_cpl_i,
    output logic                    cpl_valid_o,
    input  logic                    cpl_ready_i,
    output hn_cpl_req_t             cpl_o,
    input  logic                    free_valid_i,
    output logic                    free_ready_o,
    input  logic         [TagW-1:0] free_tag_i,

    // abort lookup
    input  logic          abort_valid_i,
    output logic          abort_ready_o,
    input  hn_abort_req_t abort_i,
    output logic          abort_rsp_valid_o,
    output hn_abort_rsp_t abort_rsp_o,

    output logic      [TagW:0] active_cmds_o,
    output logic               evt_valid_o,
    input  logic               evt_ready_i,
    output hn_event_t          evt_o,
    output logic               fatal_o,
    output logic               idle_o
);
  `include "hn_assert.svh"

  localparam int unsigned RecW = $bits(hn_trk_rec_t);
  localparam int unsigned StateW = $bits(hn_trk_tag_t);
  localparam logic [CountW-1:0] CountMax = '1;

  // ---------------------------------------------------------------------------
  // INITIALIZER
  // ---------------------------------------------------------------------------
  // After rst_ni the generations are unknown and start at 0. A controller reset
  // advances each one from its stored value instead.
  logic init_busy_q;
  logic init_first_q;
  logic [TagW-1:0] init_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q  <= 1'b1;
      init_first_q <= 1'b1;
      init_tag_q   <= '0;
    end else if (ctrl_i.clear) begin
      init_busy_q  <= 1'b1;
      init_first_q <= init_first_q && init_busy_q;
      init_tag_q   <= '0;
    end else if (init_busy_q) begin
      init_tag_q <= init_tag_q + 1'b1;
      if (init_tag_q == TagW'(NumTags - 1)) begin
        init_busy_q  <= 1'b0;
        init_first_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ADMISSION
  // ---------------------------------------------------------------------------
  // One operation enters the pipe a cycle. An operation is admitted only when
  // every output queue it might push to has a slot left after the operation
  // already in the second stage, so the pipe never stalls.
  // Records go ahead of frees and data-done ops, so the dispatch handshake
  // does not wait on the free offer of the completion engine.
  logic s1_valid_q;
  hn_trk_op_e s1_kind_q;
  logic [TagW-1:0] s1_tag_q;
  logic [GenW-1:0] s1_gen_q;
  hn_data_req_t s1_data_q;
  logic [XferLenW:0] s1_end_q;
  hn_complete_t s1_cpl_q;
  logic s1_fw_q;
  logic s1_counted_q;  // record for the FTL or the admin engine
  logic s1_buf_over_q;  // DATA range past the end of the buffer
  logic s1_abort_q;  // taken while the controller reset runs
  logic s1_first_q;  // initializer pass after rst_ni
  hn_data_done_t s1_ddone_q;
  hn_abort_req_t s1_key_q;
  logic mark_pending_q;
  logic [TagW-1:0] mark_tag_q;
  hn_abort_req_t mark_key_q;

  logic s1_xfer;
  logic s1_done;
  logic s1_cpl;
  logic s1_evt;
  logic xfer_room;
  logic done_room;
  logic cpl_room;
  logic evt_room;
  logic abort_busy;

  assign s1_xfer = s1_valid_q && (s1_kind_q == OpData);
  assign s1_done = s1_valid_q && ((s1_kind_q == OpData) || (s1_kind_q == OpDone));
  assign s1_cpl = s1_valid_q && ((s1_kind_q == OpSent) || (s1_kind_q == OpFtlCpl) ||
                                 (s1_kind_q == OpQmCpl) || (s1_kind_q == OpDispCpl));
  assign s1_evt = s1_valid_q && ((s1_kind_q == OpData) || (s1_kind_q == OpFtlCpl));
  assign abort_busy = mark_pending_q || (s1_valid_q && ((s1_kind_q == OpAbortLook) ||
                                                        (s1_kind_q == OpAbortMark)));

  logic xfer_push;
  hn_xfer_t xfer_d;
  logic done_push;
  hn_be_done_t done_d;
  logic done_fw_d;
  logic done_counted;
  logic cpl_push;
  hn_cpl_req_t cpl_d;
  logic evt_push;
  hn_event_t evt_d;
  logic out_empty;
  logic sent_valid;
  logic sent_pop;
  hn_tag_t sent_tag;

  hn_trk_out u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (ctrl_i.clear),
      .held_xfer_i     (s1_xfer),
      .held_done_i     (s1_done),
      .held_cpl_i      (s1_cpl),
      .held_evt_i      (s1_evt),
      .xfer_room_o     (xfer_room),
      .done_room_o     (done_room),
      .cpl_room_o      (cpl_room),
      .evt_room_o      (evt_room),
      .empty_o         (out_empty),
      .xfer_push_i     (xfer_push),
      .xfer_push_data_i(xfer_d),
      .done_push_i     (done_push),
      .done_push_data_i(done_d),
      .done_push_fw_i  (done_fw_d),
      .done_counted_i  (done_counted),
      .sent_valid_o    (sent_valid),
      .sent_ready_i    (sent_pop),
      .sent_o          (sent_tag),
      .cpl_push_i      (cpl_push),
      .cpl_push_data_i (cpl_d),
      .evt_push_i      (evt_push),
      .evt_push_data_i (evt_d),
      .xfer_valid_o    (xfer_valid_o),
      .xfer_ready_i    (xfer_ready_i),
      .xfer_o          (xfer_o),
      .done_valid_o    (done_valid_o),
      .done_ready_i    (done_ready_i),
      .done_o          (done_o),
      .done_fw_o       (done_fw_o),
      .cpl_valid_o     (cpl_valid_o),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_o           (cpl_o),
      .evt_valid_o     (evt_valid_o),
      .evt_ready_i     (evt_ready_i),
      .evt_o           (evt_o)
  );

  logic admit;
  hn_trk_op_e admit_kind;
  logic [TagW-1:0] admit_tag;
  logic [GenW-1:0] admit_gen;
  hn_complete_t admit_cpl;

  always_comb begin
    admit = 1'b0;
    admit_kind = OpInit;
    sent_pop = 1'b0;
    free_ready_o = 1'b0;
    ddone_ready_o = 1'b0;
    rec_wr_ready_o = 1'b0;
    disp_cpl_ready_o = 1'b0;
    qm_cpl_ready_o = 1'b0;
    ftl_cpl_ready_o = 1'b0;
    data_ready_o = 1'b0;
    abort_ready_o = 1'b0;
    if (init_busy_q) begin
      admit = 1'b1;
      admit_kind = OpInit;
    end else if (ctrl_i.clear) begin
      admit = 1'b0;
    end else if (mark_pending_q) begin
      admit = 1'b1;
      admit_kind = OpAbortMark;
    end else if (sent_valid && cpl_room) begin
      admit = 1'b1;
      admit_kind = OpSent;
      sent_pop = 1'b1;
    end else if (rec_wr_valid_i) begin
      admit = 1'b1;
      admit_kind = OpRecord;
      rec_wr_ready_o = 1'b1;
    end else if (free_valid_i) begin
      admit = 1'b1;
      admit_kind = OpFree;
      free_ready_o = 1'b1;
    end else if (ddone_valid_i && done_room && cpl_room) begin
      admit = 1'b1;
      admit_kind = OpDone;
      ddone_ready_o = 1'b1;
    end else if (disp_cpl_valid_i && cpl_room) begin
      admit = 1'b1;
      admit_kind = OpDispCpl;
      disp_cpl_ready_o = 1'b1;
    end else if (qm_cpl_valid_i && cpl_room) begin
      admit = 1'b1;
      admit_kind = OpQmCpl;
      qm_cpl_ready_o = 1'b1;
    end else if (ftl_cpl_valid_i && cpl_room && evt_room) begin
      admit = 1'b1;
      admit_kind = OpFtlCpl;
      ftl_cpl_ready_o = 1'b1;
    end else if (data_valid_i && xfer_room && done_room && evt_room) begin
      admit = 1'b1;
      admit_kind = OpData;
      data_ready_o = 1'b1;
    end else if (abort_valid_i && !abort_busy) begin
      admit = 1'b1;
      admit_kind = OpAbortLook;
      abort_ready_o = 1'b1;
    end
  end

  always_comb begin
    admit_tag = '0;
    admit_gen = '0;
    admit_cpl = disp_cpl_i;
    unique case (admit_kind)
      OpInit: admit_tag = init_tag_q;
      OpAbortMark: admit_tag = mark_tag_q;
      OpFree: admit_tag = free_tag_i;
      OpSent: begin
        admit_tag = sent_tag.tag;
        admit_gen = sent_tag.gen;
      end
      OpDone: begin
        admit_tag = ddone_i.tag;
        admit_gen = ddone_i.gen;
      end
      OpRecord: begin
        admit_tag = rec_wr_i.tag;
        admit_gen = rec_wr_i.gen;
      end
      OpDispCpl: admit_cpl = disp_cpl_i;
      OpQmCpl: admit_cpl = qm_cpl_i;
      OpFtlCpl: admit_cpl = ftl_cpl_i;
      OpData: begin
        admit_tag = data_i.tag;
        admit_gen = data_i.gen;
      end
      default: ;
    endcase
    if ((admit_kind == OpDispCpl) || (admit_kind == OpQmCpl) || (admit_kind == OpFtlCpl)) begin
      admit_tag = admit_cpl.tag;
      admit_gen = admit_cpl.gen;
    end
  end

  // ---------------------------------------------------------------------------
  // FIRST STAGE: RAM READS
  // ---------------------------------------------------------------------------
  hn_trk_tag_t state_rdata;
  logic fwd_valid_q;
  logic [TagW-1:0] fwd_tag_q;
  hn_trk_tag_t fwd_data_q;
  hn_trk_tag_t state_cur;
  hn_trk_rec_t rec_rdata;
  logic state_we;
  hn_trk_tag_t state_wdata;

  hn_ram_1r1w #(
      .Words(NumTags),
      .Width(StateW),
      .Lanes(1)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_we),
      .waddr_i(s1_tag_q),
      .wdata_i(state_wdata),
      .wmask_i(1'b1),
      .re_i   (admit && (admit_kind != OpAbortLook)),
      .raddr_i(admit_tag),
      .rdata_o(state_rdata)
  );

  // The record is written as the operation enters, so every later operation on
  // the tag reads it without forwarding.
  logic rec_we;

  assign rec_we = admit && (admit_kind == OpRecord);

  hn_ram_1r1w #(
      .Words(NumTags),
      .Width(RecW),
      .Lanes(1)
  ) u_rec_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (rec_we),
      .waddr_i(rec_wr_i.tag),
      .wdata_i(rec_wr_i.rec),
      .wmask_i(1'b1),
      .re_i   (admit && !rec_we && (admit_kind != OpInit) && (admit_kind != OpAbortLook)),
      .raddr_i(admit_tag),
      .rdata_o(rec_rdata)
  );

  // ---------------------------------------------------------------------------
  // STAGE REGISTER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_kind_q  <= OpInit;
      s1_tag_q   <= '0;
      s1_gen_q   <= '0;
      s1_data_q  <= '0;
      s1_end_q   <= '0;
      s1_cpl_q   <= '0;
      s1_fw_q    <= 1'b0;
      s1_abort_q <= 1'b0;
      s1_counted_q <= 1'b0;
      s1_buf_over_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_ddone_q <= '0;
      s1_key_q   <= '0;
    end else begin
      s1_valid_q <= admit;
      if (admit) begin
        s1_kind_q <= admit_kind;
        s1_tag_q <= admit_tag;
        s1_gen_q <= admit_gen;
        s1_fw_q <= (admit_kind == OpData) ? data_i.fw : ftl_cpl_fw_i && (admit_kind == OpFtlCpl);
        s1_abort_q <= ctrl_i.data_abort;
        s1_first_q <= init_first_q;
      end
      if (admit && (admit_kind == OpData)) begin
        s1_data_q <= data_i;
        s1_end_q <= (XferLenW + 1)'(data_i.offset) + (XferLenW + 1)'(data_i.length);
        s1_buf_over_q <= ((XferLenW + 1)'(data_i.buf_addr) + (XferLenW + 1)'(data_i.length)) >
            (XferLenW + 1)'(BufBytes);
      end
      if (admit && ((admit_kind == OpDispCpl) || (admit_kind == OpQmCpl) ||
                    (admit_kind == OpFtlCpl))) begin
        s1_cpl_q <= admit_cpl;
      end
      if (admit && (admit_kind == OpDone)) s1_ddone_q <= ddone_i;
      if (admit && (admit_kind == OpRecord)) begin
        s1_counted_q <= (rec_wr_i.rec.dest == DestFtl) || (rec_wr_i.rec.dest == DestQm);
      end
      if (admit && (admit_kind == OpAbortLook)) s1_key_q <= abort_i;
      if (admit && (admit_kind == OpAbortMark)) s1_key_q <= mark_key_q;
    end
  end

  // ---------------------------------------------------------------------------
  // ABORT INDEX
  // ---------------------------------------------------------------------------
  logic index_hit;
  logic [TagW-1:0] index_hit_tag;
  logic index_room;
  logic [WayW-1:0] index_room_way;
  logic index_insert;
  logic index_remove;
  logic index_wipe;

  hn_trk_abort_index u_index (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lookup_i     (admit && ((admit_kind == OpRecord) || (admit_kind == OpAbortLook))),
      .lookup_sqid_i((admit_kind == OpRecord) ? rec_wr_i.rec.sqid : abort_i.sqid),
      .lookup_cid_i ((admit_kind == OpRecord) ? rec_wr_i.rec.cid : abort_i.cid),
      .hit_o        (index_hit),
      .hit_tag_o    (index_hit_tag),
      .room_o       (index_room),
      .room_way_o   (index_room_way),
      .insert_i     (index_insert),
      .insert_tag_i (s1_tag_q),
      .remove_i     (index_remove),
      .remove_sqid_i(rec_rdata.sqid),
      .remove_cid_i (rec_rdata.cid),
      .remove_way_i (state_cur.way),
      .wipe_i       (index_wipe),
      .wipe_set_i   (SetW'(s1_tag_q))
  );

  // ---------------------------------------------------------------------------
  // SECOND STAGE: CHECK AND UPDATE
  // ---------------------------------------------------------------------------
  // The state RAM returns the old word when the previous operation wrote the
  // same tag in the cycle of this read.
  assign state_cur = (fwd_valid_q && (fwd_tag_q == s1_tag_q)) ? fwd_data_q : state_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
      fwd_tag_q   <= '0;
      fwd_data_q  <= '0;
    end else begin
      fwd_valid_q <= state_we;
      if (state_we) begin
        fwd_tag_q  <= s1_tag_q;
        fwd_data_q <= state_wdata;
      end
    end
  end

  // A transfer error recorded for the tag replaces the status, with DW0 and DW1
  // cleared.
  function automatic hn_cpl_req_t make_cpl(
      input logic [TagW-1:0] tag, input logic [QidW-1:0] sqid, input logic [QidW-1:0] cqid,
      input logic [15:0] cid, input logic err, input hn_status_t err_status,
      input hn_status_t status, input logic [31:0] dw0, input logic [31:0] dw1);
    hn_cpl_req_t req;
    req.tag = tag;
    req.sqid = sqid;
    req.cqid = cqid;
    req.cid = cid;
    req.status = status;
    req.dw0 = dw0;
    req.dw1 = dw1;
    if (err) begin
      req.status = err_status;
      req.status.dnr = 1'b1;
      req.dw0 = '0;
      req.dw1 = '0;
    end
    return req;
  endfunction

  hn_dest_e holder;
  logic gen_match;
  logic [3:0] reason;
  logic violation;
  logic stale;
  logic active_inc;
  logic active_dec;
  logic free_push;
  hn_tag_t free_d;
  logic mark_set;
  logic rsp_valid;
  hn_abort_rsp_t rsp_d;

  assign holder = s1_fw_q ? DestMbx : DestFtl;

  always_comb begin
    state_we = 1'b0;
    state_wdata = state_cur;
    gen_match = (s1_gen_q == state_cur.gen);
    reason = '0;
    violation = 1'b0;
    stale = 1'b0;
    xfer_push = 1'b0;
    xfer_d = '{
        req: s1_data_q,
        to_host: (rec_rdata.opcode[1:0] == XferCtrlToHost),
        psdt: rec_rdata.psdt,
        dptr1: rec_rdata.dptr1,
        dptr2: rec_rdata.dptr2
    };
    done_push = 1'b0;
    done_d = '{tag: s1_tag_q, gen: s1_gen_q, reqid: s1_data_q.reqid, status: DoneOk};
    done_fw_d = s1_fw_q;
    done_counted = 1'b0;
    cpl_push = 1'b0;
    cpl_d = make_cpl(
      s1_tag_q,
      rec_rdata.sqid,
      rec_rdata.cqid,
      rec_rdata.cid,
      state_cur.err,
      state_cur.err_status,
      s1_cpl_q.status,
      s1_cpl_q.dw0,
      s1_cpl_q.dw1
    );
    evt_push = 1'b0;
    evt_d = '{code: EvtStaleGen, arg: '0};
    active_inc = 1'b0;
    active_dec = 1'b0;
    free_push = 1'b0;
    free_d = '{tag: s1_tag_q, gen: state_cur.gen + 1'b1};
    index_insert = 1'b0;
    index_remove = 1'b0;
    index_wipe = 1'b0;
    mark_set = 1'b0;
    rsp_valid = 1'b0;
    rsp_d = '0;

    if (s1_valid_q) begin
      unique case (s1_kind_q)
        OpInit: begin
          state_we = 1'b1;
          state_wdata = '0;
          state_wdata.state = TagFree;
          state_wdata.gen = s1_first_q ? '0 : state_cur.gen + 1'b1;
          free_push = 1'b1;
          free_d.gen = state_wdata.gen;
          index_wipe = (32'(s1_tag_q) < IndexSets);
        end

        OpRecord: begin
          state_we = 1'b1;
          state_wdata.state = TagActive;
          state_wdata.count = '0;
          state_wdata.err = 1'b0;
          state_wdata.total_valid = 1'b0;
          state_wdata.indexed = index_room;
          state_wdata.way = index_room_way;
          index_insert = index_room;
          active_inc = s1_counted_q;
        end

        OpFree: begin
          if (state_cur.state != TagFree) begin
            state_we = 1'b1;
            state_wdata.state = TagFree;
            state_wdata.gen = state_cur.gen + 1'b1;
            state_wdata.indexed = 1'b0;
            index_remove = state_cur.indexed;
            free_push = 1'b1;
          end
        end

        OpDone: begin
          done_push = 1'b1;
          done_d.gen = s1_ddone_q.gen;
          done_d.reqid = s1_ddone_q.reqid;
          done_d.status = s1_ddone_q.done;
          done_fw_d = s1_ddone_q.fw;
          if (gen_match && (state_cur.state != TagFree) && (state_cur.count != '0)) begin
            done_counted = 1'b1;
            if ((s1_ddone_q.done == DoneXferErr) && !state_cur.err) begin
              state_we = 1'b1;
              state_wdata.err = 1'b1;
              state_wdata.err_status = s1_ddone_q.status;
            end
          end
        end

        // The data count drops only when the be_done has been taken, so a held
        // COMPLETE is never posted ahead of a be_done of its tag.
        OpSent: begin
          if (gen_match && (state_cur.state != TagFree) && (state_cur.count != '0)) begin
            state_we = 1'b1;
            state_wdata.count = state_cur.count - 1'b1;
            if ((state_cur.state == TagHeld) && (state_cur.count == CountW'(1))) begin
              state_wdata.state = TagPosting;
              cpl_push = 1'b1;
              cpl_d = make_cpl(
                s1_tag_q,
                rec_rdata.sqid,
                rec_rdata.cqid,
                rec_rdata.cid,
                state_cur.err,
                state_cur.err_status,
                state_cur.status,
                state_cur.dw0,
                state_cur.dw1
              );
            end
          end
        end

        OpDispCpl, OpQmCpl, OpFtlCpl: begin
          // A COMPLETE from the FTL or firmware is dropped while the controller
          // reset runs.
          if (!gen_match || ((s1_kind_q == OpFtlCpl) && s1_abort_q)) begin
            stale = (s1_kind_q == OpFtlCpl) && !s1_abort_q;
          end else if ((s1_kind_q == OpFtlCpl) &&
                       ((state_cur.state == TagFree) || (rec_rdata.dest != holder))) begin
            violation = 1'b1;
            reason = ReasonNotHeld;
          end else if ((s1_kind_q == OpFtlCpl) && (state_cur.state != TagActive)) begin
            violation = 1'b1;
            reason = ReasonSecondComplete;
          end else if (state_cur.state == TagActive) begin
            state_we   = 1'b1;
            active_dec = (rec_rdata.dest == DestFtl) || (rec_rdata.dest == DestQm);
            if (state_cur.count == '0) begin
              state_wdata.state = TagPosting;
              cpl_push = 1'b1;
            end else begin
              state_wdata.state = TagHeld;
              state_wdata.status = s1_cpl_q.status;
              state_wdata.dw0 = s1_cpl_q.dw0;
              state_wdata.dw1 = s1_cpl_q.dw1;
            end
          end
          evt_d.arg = hn_trk_evt_arg(reason, s1_gen_q, 1'b1, s1_fw_q, s1_tag_q);
        end

        // Every be_done of a tag not yet posted holds a count until it has been
        // taken, also one answered here without a transfer.
        OpData: begin
          done_push = 1'b1;
          if (gen_match && ((state_cur.state == TagActive) || (state_cur.state == TagHeld))) begin
            state_we = 1'b1;
            state_wdata.count = state_cur.count + 1'b1;
            done_counted = 1'b1;
          end
          if (s1_abort_q) begin
            done_d.status = DoneAborted;
          end else if (!gen_match) begin
            done_d.status = DoneAborted;
            stale = 1'b1;
          end else begin
            if ((state_cur.state == TagFree) || (rec_rdata.dest != holder)) begin
              reason = ReasonNotHeld;
            end else if (state_cur.state != TagActive) begin
              reason = ReasonAfterComplete;
            end else if ((s1_data_q.length == '0) || (s1_data_q.length[1:0] != 2'b00) ||
                         (s1_data_q.offset[1:0] != 2'b00) || (s1_data_q.buf_addr[1:0] != 2'b00) ||
                         (s1_end_q > (XferLenW + 1)'(s1_data_q.total)) || s1_buf_over_q) begin
              reason = ReasonRange;
            end else if ((32'(s1_data_q.total) > MaxXferBytes) ||
                         (state_cur.total_valid && (state_cur.total != s1_data_q.total))) begin
              reason = ReasonTotal;
            end else if ((rec_rdata.opcode[1:0] == 2'b00) || (rec_rdata.opcode[1:0] == 2'b11)) begin
              reason = ReasonNoData;
            end
            violation = (reason != '0);
            if (violation) begin
              done_d.status = DoneReject;
            end else if (state_cur.err) begin
              done_d.status = DoneXferErr;
            end else begin
              done_push = 1'b0;
              done_counted = 1'b0;
              xfer_push = 1'b1;
              state_wdata.total_valid = 1'b1;
              state_wdata.total = s1_data_q.total;
            end
          end
          evt_d.arg = hn_trk_evt_arg(reason, s1_gen_q, 1'b0, s1_fw_q, s1_tag_q);
        end

        OpAbortLook: begin
          if (index_hit) mark_set = 1'b1;
          else rsp_valid = 1'b1;
        end

        OpAbortMark: begin
          rsp_valid = 1'b1;
          // Admin commands are never abort targets.
          if ((state_cur.state == TagActive) && (rec_rdata.sqid == s1_key_q.sqid) &&
              (rec_rdata.cid == s1_key_q.cid) && (s1_key_q.sqid != '0)) begin
            rsp_d.found = 1'b1;
            rsp_d.tag = s1_tag_q;
            rsp_d.gen = state_cur.gen;
            rsp_d.at_ftl = (rec_rdata.dest == DestFtl);
          end
        end

        default: ;
      endcase
    end

    if (stale) begin
      evt_push   = 1'b1;
      evt_d.code = EvtStaleGen;
    end
    if (violation) begin
      evt_push   = 1'b1;
      evt_d.code = EvtProtocol;
    end
  end

  // ---------------------------------------------------------------------------
  // FREE TAGS
  // ---------------------------------------------------------------------------
  hn_trk_free u_free (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (ctrl_i.clear),
      .hold_i         (init_busy_q),
      .push_i         (free_push),
      .push_tag_i     (free_d),
      .io_tag_valid_o (io_tag_valid_o),
      .io_tag_ready_i (io_tag_ready_i),
      .io_tag_o       (io_tag_o),
      .adm_tag_valid_o(adm_tag_valid_o),
      .adm_tag_ready_i(adm_tag_ready_i),
      .adm_tag_o      (adm_tag_o),
      .io_tags_free_o (io_tags_free_o),
      .adm_tags_free_o(adm_tags_free_o)
  );

  // ---------------------------------------------------------------------------
  // COUNTS, ABORT AND STATUS FLOPS
  // ---------------------------------------------------------------------------
  logic [TagW:0] active_q;
  logic rsp_valid_q;
  hn_abort_rsp_t rsp_q;
  logic fatal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      mark_pending_q <= 1'b0;
      mark_tag_q <= '0;
      mark_key_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      fatal_q <= 1'b0;
    end else begin
      if (ctrl_i.clear) active_q <= '0;
      else if (active_inc) active_q <= active_q + 1'b1;
      else if (active_dec) active_q <= active_q - 1'b1;

      if (ctrl_i.clear) mark_pending_q <= 1'b0;
      else if (mark_set) mark_pending_q <= 1'b1;
      else if (admit && (admit_kind == OpAbortMark)) mark_pending_q <= 1'b0;
      if (mark_set) begin
        mark_tag_q <= index_hit_tag;
        mark_key_q <= s1_key_q;
      end

      rsp_valid_q <= rsp_valid;
      if (rsp_valid) rsp_q <= rsp_d;
      fatal_q <= violation;
    end
  end

  assign active_cmds_o = active_q;

  logic unused_bits;
  assign unused_bits = ^{ctrl_i, s1_cpl_q.tag, s1_cpl_q.gen, s1_ddone_q.tag};
  assign abort_rsp_valid_o = rsp_valid_q;
  assign abort_rsp_o = rsp_q;
  assign fatal_o = fatal_q;
  assign idle_o = !init_busy_q && !s1_valid_q && !mark_pending_q && out_empty;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(record_on_free_tag_a,
             s1_valid_q && (s1_kind_q == OpRecord) |-> (state_cur.state == TagFree) && gen_match)
  `HN_ASSERT(free_of_posting_tag_a,
             s1_valid_q && (s1_kind_q == OpFree) |-> (state_cur.state == TagPosting))
  `HN_ASSERT(count_no_overflow_a,
             s1_valid_q && (s1_kind_q == OpData) && state_we |-> (state_cur.count != CountMax))
  `HN_ASSERT(
      done_has_count_a,
      s1_valid_q && (s1_kind_q == OpDone) && gen_match && (state_cur.state != TagFree) |-> (state_cur.count != '0))
  `HN_ASSERT(
      sent_has_count_a,
      s1_valid_q && (s1_kind_q == OpSent) && gen_match && (state_cur.state != TagFree) |-> (state_cur.count != '0))
  `HN_ASSERT(active_no_underflow_a, active_dec |-> (active_q != '0))
  `HN_ASSERT(active_in_range_a, active_q <= (TagW + 1)'(NumTags))
  `HN_ASSERT(one_admit_a, $onehot0({free_ready_o, ddone_ready_o, rec_wr_ready_o, disp_cpl_ready_o,
                                    qm_cpl_ready_o, ftl_cpl_ready_o, data_ready_o, abort_ready_o}))
  `HN_ASSERT_KNOWN(admit_known_a, admit)
  `HN_ASSERT_KNOWN(ready_known_a, {free_ready_o, ddone_ready_o, rec_wr_ready_o, data_ready_o})

  // No completion of a tag leaves while a be_done of its current generation
  // is owed: sent to the PRP engine, answered at once, or waiting in the queue.
`ifndef SYNTHESIS
  logic [CountW-1:0] owed_q[NumTags];
  logic [GenW-1:0] owed_gen_q[NumTags];
  logic owed_inc;
  logic owed_dec;

  assign owed_inc = s1_valid_q && (s1_kind_q == OpData) && gen_match &&
      ((state_cur.state == TagActive) || (state_cur.state == TagHeld));
  assign owed_dec = done_valid_o && done_ready_i && (done_o.gen == owed_gen_q[done_o.tag]) &&
      (owed_q[done_o.tag] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumTags; i++) begin
        owed_q[i] <= '0;
        owed_gen_q[i] <= '0;
      end
    end else begin
      if (owed_dec) owed_q[done_o.tag] <= owed_q[done_o.tag] - 1'b1;
      if (state_we) owed_gen_q[s1_tag_q] <= state_wdata.gen;
      if (state_we && (state_wdata.gen != state_cur.gen)) begin
        owed_q[s1_tag_q] <= '0;
      end else if (state_we && (s1_kind_q == OpRecord)) begin
        owed_q[s1_tag_q] <= '0;
      end else if (owed_inc && !(owed_dec && (done_o.tag == s1_tag_q))) begin
        owed_q[s1_tag_q] <= owed_q[s1_tag_q] + 1'b1;
      end else if (owed_inc) begin
        owed_q[s1_tag_q] <= owed_q[s1_tag_q];
      end
    end
  end
`endif

  `HN_ASSERT(cpl_after_done_a, cpl_valid_o |-> (owed_q[cpl_o.tag] == '0))
  `HN_COVER(data_gate_cover_c, cpl_push && s1_valid_q && (s1_kind_q == OpDone))
  `HN_COVER(abort_found_cover_c, rsp_valid && rsp_d.found)
  `HN_COVER(stale_cover_c, stale)

endmodule
