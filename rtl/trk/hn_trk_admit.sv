// Admission to the tracker pipe: picks one operation a cycle and its tag.
module hn_trk_admit
  import hn_pkg::*;
  import hn_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               init_busy_i,
    input logic    [TagW-1:0] init_tag_i,
    input logic               clear_i,
    input logic               abort_i,         // controller reset running
    input logic               mark_pending_i,
    input logic    [TagW-1:0] mark_tag_i,
    input logic               sent_valid_i,
    input hn_tag_t            sent_tag_i,

    // room in the output queues and the abort lookup
    input logic xfer_room_i,
    input logic done_room_i,
    input logic cpl_room_i,
    input logic evt_room_i,
    input logic abort_busy_i,
    input logic uncounted_i,   // a queued be_done holds no data count
    input logic data_held_i,   // the second stage holds a DATA request

    // requests
    input  logic                     rec_wr_valid_i,
    output logic                     rec_wr_ready_o,
    input  hn_trk_wr_t               rec_wr_i,
    input  logic                     free_valid_i,
    output logic                     free_ready_o,
    input  logic          [TagW-1:0] free_tag_i,
    input  logic                     ddone_valid_i,
    output logic                     ddone_ready_o,
    input  hn_data_done_t            ddone_i,
    input  logic                     disp_cpl_valid_i,
    output logic                     disp_cpl_ready_o,
    input  hn_complete_t             disp_cpl_i,
    input  logic                     qm_cpl_valid_i,
    output logic                     qm_cpl_ready_o,
    input  hn_complete_t             qm_cpl_i,
    input  logic                     ftl_cpl_valid_i,
    output logic                     ftl_cpl_ready_o,
    input  hn_complete_t             ftl_cpl_i,
    input  logic                     data_valid_i,
    output logic                     data_ready_o,
    input  hn_data_req_t             data_i,
    input  logic                     abort_valid_i,
    output logic                     abort_ready_o,

    // the operation admitted
    output logic                    admit_o,
    output hn_trk_op_e              kind_o,
    output logic         [TagW-1:0] tag_o,
    output logic         [GenW-1:0] gen_o,
    output hn_complete_t            cpl_o,
    output logic                    sent_pop_o
);
  `include "hn_assert.svh"

  // While the controller reset runs no completion leaves the tracker, a
  // COMPLETE is dropped and a DATA request only gets an aborted be_done. None
  // of them waits for room in the completion, transfer or event queues, which
  // can stay full because posting has stopped.
  logic cpl_ok;
  logic cpl_fits;
  logic data_fits;

  assign cpl_ok = cpl_room_i || abort_i;
  assign cpl_fits = abort_i || (cpl_room_i && evt_room_i);
  assign data_fits = done_room_i && (abort_i || (xfer_room_i && evt_room_i));

  // A free waits for every be_done that holds no count, also for the one the
  // DATA request in the second stage may push, so the tag's generation never
  // moves on under a be_done still owed for it. A DATA request then waits a
  // cycle, so that a run of them cannot hold the free off.
  logic free_go;
  logic data_go;

  assign free_go = free_valid_i && !uncounted_i && !data_held_i;
  assign data_go = data_valid_i && data_fits && !(free_valid_i && data_held_i);

  // Records go ahead of frees and data-done ops, so the dispatch handshake
  // does not wait on the free offer of the completion engine.
  always_comb begin
    admit_o = 1'b0;
    kind_o = OpInit;
    sent_pop_o = 1'b0;
    free_ready_o = 1'b0;
    ddone_ready_o = 1'b0;
    rec_wr_ready_o = 1'b0;
    disp_cpl_ready_o = 1'b0;
    qm_cpl_ready_o = 1'b0;
    ftl_cpl_ready_o = 1'b0;
    data_ready_o = 1'b0;
    abort_ready_o = 1'b0;
    if (init_busy_i) begin
      admit_o = 1'b1;
      kind_o  = OpInit;
    end else if (clear_i) begin
      admit_o = 1'b0;
    end else if (mark_pending_i) begin
      admit_o = 1'b1;
      kind_o  = OpAbortMark;
    end else if (sent_valid_i && cpl_ok) begin
      admit_o = 1'b1;
      kind_o = OpSent;
      sent_pop_o = 1'b1;
    end else if (rec_wr_valid_i) begin
      admit_o = 1'b1;
      kind_o = OpRecord;
      rec_wr_ready_o = 1'b1;
    end else if (free_go) begin
      admit_o = 1'b1;
      kind_o = OpFree;
      free_ready_o = 1'b1;
    end else if (ddone_valid_i && done_room_i && cpl_ok) begin
      admit_o = 1'b1;
      kind_o = OpDone;
      ddone_ready_o = 1'b1;
    end else if (disp_cpl_valid_i && cpl_ok) begin
      admit_o = 1'b1;
      kind_o = OpDispCpl;
      disp_cpl_ready_o = 1'b1;
    end else if (qm_cpl_valid_i && cpl_ok) begin
      admit_o = 1'b1;
      kind_o = OpQmCpl;
      qm_cpl_ready_o = 1'b1;
    end else if (ftl_cpl_valid_i && cpl_fits) begin
      admit_o = 1'b1;
      kind_o = OpFtlCpl;
      ftl_cpl_ready_o = 1'b1;
    end else if (data_go) begin
      admit_o = 1'b1;
      kind_o = OpData;
      data_ready_o = 1'b1;
    end else if (abort_valid_i && !abort_busy_i) begin
      admit_o = 1'b1;
      kind_o = OpAbortLook;
      abort_ready_o = 1'b1;
    end
  end

  always_comb begin
    tag_o = '0;
    gen_o = '0;
    cpl_o = disp_cpl_i;
    unique case (kind_o)
      OpInit: tag_o = init_tag_i;
      OpAbortMark: tag_o = mark_tag_i;
      OpFree: tag_o = free_tag_i;
      OpSent: begin
        tag_o = sent_tag_i.tag;
        gen_o = sent_tag_i.gen;
      end
      OpDone: begin
        tag_o = ddone_i.tag;
        gen_o = ddone_i.gen;
      end
      OpRecord: begin
        tag_o = rec_wr_i.tag;
        gen_o = rec_wr_i.gen;
      end
      OpDispCpl: cpl_o = disp_cpl_i;
      OpQmCpl: cpl_o = qm_cpl_i;
      OpFtlCpl: cpl_o = ftl_cpl_i;
      OpData: begin
        tag_o = data_i.tag;
        gen_o = data_i.gen;
      end
      default: ;
    endcase
    if ((kind_o == OpDispCpl) || (kind_o == OpQmCpl) || (kind_o == OpFtlCpl)) begin
      tag_o = cpl_o.tag;
      gen_o = cpl_o.gen;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{rec_wr_i.rec, rec_wr_i.nlb, data_i.reqid, data_i.total, data_i.offset,
                           data_i.length, data_i.buf_addr, data_i.fw, ddone_i.reqid, ddone_i.done,
                           ddone_i.status, ddone_i.fw, ddone_i.mark};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(one_admit_a, $onehot0({free_ready_o, ddone_ready_o, rec_wr_ready_o, disp_cpl_ready_o,
                                    qm_cpl_ready_o, ftl_cpl_ready_o, data_ready_o, abort_ready_o}))
  `HN_ASSERT_KNOWN(admit_known_a, admit_o)
  `HN_ASSERT_KNOWN(ready_known_a, {free_ready_o, ddone_ready_o, rec_wr_ready_o, data_ready_o})

endmodule
