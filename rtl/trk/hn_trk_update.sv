// Second stage of the tracker pipe: checks one operation against its tag and decides the update.
module hn_trk_update
  import hn_pkg::*;
  import hn_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // operation in the second stage
    input logic                       valid_i,
    input hn_trk_op_e                 kind_i,
    input logic          [  TagW-1:0] tag_i,
    input logic          [  GenW-1:0] gen_i,
    input hn_data_req_t               data_i,
    input logic          [XferLenW:0] data_end_i,      // offset plus length
    input hn_complete_t               cpl_i,
    input logic                       fw_i,
    input logic                       counted_i,
    input logic                       buf_over_i,
    input logic                       md_range_bad_i,  // not whole blocks, or past the buffer
    input logic                       md_total_bad_i,  // host total above the maximum
    input logic                       abort_i,
    input logic                       first_i,
    input hn_data_done_t              ddone_i,
    input hn_abort_req_t              key_i,

    // tag state, record and abort index
    input hn_trk_tag_t            state_i,
    input hn_trk_rec_t            rec_i,
    input logic                   index_hit_i,
    input logic                   index_room_i,
    input logic        [WayW-1:0] index_room_way_i,

    // state write
    output logic        state_we_o,
    output hn_trk_tag_t state_wdata_o,

    // output queues
    output logic        xfer_push_o,
    output hn_xfer_t    xfer_o,
    output logic        done_push_o,
    output hn_be_done_t done_o,
    output logic        done_fw_o,
    output logic        done_counted_o,
    output logic        cpl_push_o,
    output hn_cpl_req_t cpl_o,
    output logic        evt_push_o,
    output hn_event_t   evt_o,

    // free list, counts, abort index and abort answer
    output logic          active_inc_o,
    output logic          active_dec_o,
    output logic          free_push_o,
    output hn_tag_t       free_o,
    output logic          index_insert_o,
    output logic          index_remove_o,
    output logic          index_wipe_o,
    output logic          mark_set_o,
    output logic          rsp_valid_o,
    output hn_abort_rsp_t rsp_o,
    output logic          violation_o
);
  `include "hn_assert.svh"

  localparam logic [CountW-1:0] CountMax = '1;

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
  logic stale;
  logic gen_match;
  logic [3:0] reason;

  assign holder = fw_i ? DestMbx : DestFtl;

  always_comb begin
    state_we_o = 1'b0;
    state_wdata_o = state_i;
    gen_match = (gen_i == state_i.gen);
    reason = '0;
    violation_o = 1'b0;
    stale = 1'b0;
    xfer_push_o = 1'b0;
    xfer_o = '{
        req: data_i,
        to_host: (rec_i.opcode[1:0] == XferCtrlToHost),
        psdt: rec_i.psdt,
        dptr1: rec_i.dptr1,
        dptr2: rec_i.dptr2,
        pi: rec_i.pi,
        mark: '0
    };
    done_push_o = 1'b0;
    // The output queue offers nvme_status with a DoneXferErr only, so it is set
    // here without waiting for the outcome.
    done_o = '{
        tag: tag_i,
        gen: gen_i,
        reqid: data_i.reqid,
        status: DoneOk,
        nvme_status: state_i.err_status
    };
    done_fw_o = fw_i;
    done_counted_o = 1'b0;
    cpl_push_o = 1'b0;
    cpl_o = make_cpl(
      tag_i,
      rec_i.sqid,
      rec_i.cqid,
      rec_i.cid,
      state_i.err,
      state_i.err_status,
      cpl_i.status,
      cpl_i.dw0,
      cpl_i.dw1
    );
    evt_push_o = 1'b0;
    evt_o = '{code: EvtStaleGen, arg: '0, fn: '0};
    active_inc_o = 1'b0;
    active_dec_o = 1'b0;
    free_push_o = 1'b0;
    free_o = '{tag: tag_i, gen: state_i.gen + 1'b1};
    index_insert_o = 1'b0;
    index_remove_o = 1'b0;
    index_wipe_o = 1'b0;
    mark_set_o = 1'b0;
    rsp_valid_o = 1'b0;
    rsp_o = '0;

    if (valid_i) begin
      unique case (kind_i)
        OpInit: begin
          state_we_o = 1'b1;
          state_wdata_o = '0;
          state_wdata_o.state = TagFree;
          state_wdata_o.gen = first_i ? '0 : state_i.gen + 1'b1;
          free_push_o = 1'b1;
          free_o.gen = state_wdata_o.gen;
          index_wipe_o = (32'(tag_i) < IndexSets);
        end

        OpRecord: begin
          state_we_o = 1'b1;
          state_wdata_o.state = TagActive;
          state_wdata_o.count = '0;
          state_wdata_o.err = 1'b0;
          state_wdata_o.total_valid = 1'b0;
          state_wdata_o.indexed = index_room_i;
          state_wdata_o.way = index_room_way_i;
          index_insert_o = index_room_i;
          active_inc_o = counted_i;
        end

        // A command of the FTL or the admin engine stays counted until the
        // write response of its CQ entry, which a normal shutdown waits for.
        OpFree: begin
          if (state_i.state != TagFree) begin
            state_we_o = 1'b1;
            active_dec_o = (rec_i.dest == DestFtl) || (rec_i.dest == DestQm);
            state_wdata_o.state = TagFree;
            state_wdata_o.gen = state_i.gen + 1'b1;
            state_wdata_o.indexed = 1'b0;
            index_remove_o = state_i.indexed;
            free_push_o = 1'b1;
          end
        end

        OpDone: begin
          done_push_o = 1'b1;
          done_o.gen = ddone_i.gen;
          done_o.reqid = ddone_i.reqid;
          done_o.status = ddone_i.done;
          done_o.nvme_status = ddone_i.status;
          done_fw_o = ddone_i.fw;
          if (gen_match && (state_i.state != TagFree) && (state_i.count != '0)) begin
            done_counted_o = 1'b1;
            if ((ddone_i.done == DoneXferErr) && !state_i.err) begin
              state_we_o = 1'b1;
              state_wdata_o.err = 1'b1;
              state_wdata_o.err_status = ddone_i.status;
            end
          end
        end

        // The data count drops only when the be_done has been taken, so a held
        // COMPLETE is never posted ahead of a be_done of its tag.
        OpSent: begin
          if (gen_match && (state_i.state != TagFree) && (state_i.count != '0)) begin
            state_we_o = 1'b1;
            state_wdata_o.count = state_i.count - 1'b1;
            if ((state_i.state == TagHeld) && (state_i.count == CountW'(1))) begin
              state_wdata_o.state = TagPosting;
              cpl_push_o = 1'b1;
              cpl_o = make_cpl(
                tag_i,
                rec_i.sqid,
                rec_i.cqid,
                rec_i.cid,
                state_i.err,
                state_i.err_status,
                state_i.status,
                state_i.dw0,
                state_i.dw1
              );
            end
          end
        end

        OpDispCpl, OpQmCpl, OpFtlCpl: begin
          // A COMPLETE from the FTL or firmware is dropped while the controller
          // reset runs.
          if (!gen_match || ((kind_i == OpFtlCpl) && abort_i)) begin
            stale = (kind_i == OpFtlCpl) && !abort_i;
          end else if ((kind_i == OpFtlCpl) &&
                       ((state_i.state == TagFree) || (rec_i.dest != holder))) begin
            violation_o = 1'b1;
            reason = ReasonNotHeld;
          end else if ((kind_i == OpFtlCpl) && (state_i.state != TagActive)) begin
            violation_o = 1'b1;
            reason = ReasonSecondComplete;
          end else if (state_i.state == TagActive) begin
            state_we_o = 1'b1;
            if (state_i.count == '0) begin
              state_wdata_o.state = TagPosting;
              cpl_push_o = 1'b1;
            end else begin
              state_wdata_o.state = TagHeld;
              state_wdata_o.status = cpl_i.status;
              state_wdata_o.dw0 = cpl_i.dw0;
              state_wdata_o.dw1 = cpl_i.dw1;
            end
          end
          evt_o.arg = hn_trk_evt_arg(reason, gen_i, 1'b1, fw_i, tag_i);
        end

        // Every be_done of a tag not yet posted holds a count until it has been
        // taken, also one answered here without a transfer.
        OpData: begin
          done_push_o = 1'b1;
          if (gen_match && ((state_i.state == TagActive) || (state_i.state == TagHeld))) begin
            state_we_o = 1'b1;
            state_wdata_o.count = state_i.count + 1'b1;
            done_counted_o = 1'b1;
          end
          if (abort_i) begin
            done_o.status = DoneAborted;
          end else if (!gen_match) begin
            done_o.status = DoneAborted;
            stale = 1'b1;
          end else begin
            if ((state_i.state == TagFree) || (rec_i.dest != holder)) begin
              reason = ReasonNotHeld;
            end else if (state_i.state != TagActive) begin
              reason = ReasonAfterComplete;
            end else if ((data_i.length == '0) || (data_i.length[1:0] != 2'b00) ||
                         (data_i.offset[1:0] != 2'b00) || (data_i.buf_addr[1:0] != 2'b00) ||
                         (data_end_i > (XferLenW + 1)'(data_i.total)) || buf_over_i ||
                         md_range_bad_i) begin
              reason = ReasonRange;
            end else if ((32'(data_i.total) > MaxXferBytes) || md_total_bad_i ||
                         (state_i.total_valid && (state_i.total != data_i.total))) begin
              reason = ReasonTotal;
            end else if ((rec_i.opcode[1:0] == 2'b00) || (rec_i.opcode[1:0] == 2'b11)) begin
              reason = ReasonNoData;
            end
            violation_o = (reason != '0);
            if (violation_o) begin
              done_o.status = DoneReject;
            end else if (state_i.err) begin
              done_o.status = DoneXferErr;
            end else begin
              done_push_o = 1'b0;
              done_counted_o = 1'b0;
              xfer_push_o = 1'b1;
              state_wdata_o.total_valid = 1'b1;
              state_wdata_o.total = data_i.total;
            end
          end
          evt_o.arg = hn_trk_evt_arg(reason, gen_i, 1'b0, fw_i, tag_i);
        end

        OpAbortLook: begin
          if (index_hit_i) mark_set_o = 1'b1;
          else rsp_valid_o = 1'b1;
        end

        OpAbortMark: begin
          rsp_valid_o = 1'b1;
          // Admin commands are never abort targets.
          if ((state_i.state == TagActive) && (rec_i.sqid == key_i.sqid) &&
              (rec_i.cid == key_i.cid) && (key_i.sqid != '0)) begin
            rsp_o.found = 1'b1;
            rsp_o.tag = tag_i;
            rsp_o.gen = state_i.gen;
            rsp_o.at_ftl = (rec_i.dest == DestFtl);
          end
        end

        default: ;
      endcase
    end

    // no CQ entry once the controller reset has started
    if (abort_i) cpl_push_o = 1'b0;
    cpl_o.counted = (rec_i.dest == DestFtl) || (rec_i.dest == DestQm);

    if (stale) begin
      evt_push_o = 1'b1;
      evt_o.code = EvtStaleGen;
    end
    if (violation_o) begin
      evt_push_o = 1'b1;
      evt_o.code = EvtProtocol;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{cpl_i.tag, cpl_i.gen, ddone_i.tag, ddone_i.mark};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(record_on_free_tag_a,
             valid_i && (kind_i == OpRecord) |-> (state_i.state == TagFree) && gen_match)
  `HN_ASSERT(free_of_posting_tag_a, valid_i && (kind_i == OpFree) |-> (state_i.state == TagPosting))
  `HN_ASSERT(count_no_overflow_a,
             valid_i && (kind_i == OpData) && state_we_o |-> (state_i.count != CountMax))
  `HN_ASSERT(
      done_has_count_a,
      valid_i && (kind_i == OpDone) && gen_match && (state_i.state != TagFree) |-> (state_i.count != '0))
  `HN_ASSERT(
      sent_has_count_a,
      valid_i && (kind_i == OpSent) && gen_match && (state_i.state != TagFree) |-> (state_i.count != '0))
  `HN_COVER(stale_cover_c, stale)

endmodule
