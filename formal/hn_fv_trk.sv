// Proof harness of the command tracker with a shadow of every tag.
module hn_fv_trk
  import hn_pkg::*;
  import hn_trk_pkg::*;
  import hn_fv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic data_abort_i,

    output logic             io_tag_valid_o,
    input  logic             io_tag_ready_i,
    output hn_tag_t          io_tag_o,
    output logic             adm_tag_valid_o,
    input  logic             adm_tag_ready_i,
    output hn_tag_t          adm_tag_o,
    output logic    [TagW:0] io_tags_free_o,
    output logic    [TagW:0] adm_tags_free_o,

    input  logic       rec_wr_valid_i,
    output logic       rec_wr_ready_o,
    input  hn_trk_wr_t rec_wr_i,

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

    input  logic          abort_valid_i,
    output logic          abort_ready_o,
    input  hn_abort_req_t abort_i,

    input  logic evt_ready_i,
    output logic idle_o
);
  `include "hn_fv_assert.svh"

// A check of group 1 to 5. A run of one group asserts the checks of that group
// and takes the others as given in the cycle before. The proof flow compares
// an asserted expression with the $past of an assumed one in the same cycle,
// so the cycle before is $past(expr, 2) here.
`define HN_FV_INV(group, name, expr) \
  if ((`HN_FV_GROUP == 0) || (`HN_FV_GROUP == (group))) begin : name``_g \
    name: assert property (@(posedge clk_i) (expr)); \
  end else begin : name``_h \
    name: assume property (@(posedge clk_i) (first_q || $past(first_q) || $past(expr, 2))); \
  end

  localparam int unsigned OpenW = 4;
  localparam int unsigned WaitW = 5;
  localparam int unsigned OfferBound = 3;  // free-list write, RAM read and output buffer
`ifdef HN_ENTERPRISE
  // Whole 4 KiB blocks, so that the range is legal in every namespace format
  localparam int unsigned DataLength = 4096;
`else
  localparam int unsigned DataLength = 4;
`endif


  // ---------------------------------------------------------------------------
  // UNIT
  // ---------------------------------------------------------------------------
  hn_ctrl_t ctrl;
  logic done_fw;
  logic abort_rsp_valid;
  hn_abort_rsp_t abort_rsp;
  logic [TagW:0] active_cmds;
  logic evt_valid;
  hn_event_t evt;
  logic fatal;

  always_comb begin
    ctrl = '0;
    ctrl.clear = clear_i;
    ctrl.data_abort = data_abort_i;
  end

  // The list hint only starts PRP list reads early, and no property here covers it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic hint_valid;
  hn_xfer_t hint;
  /* verilator lint_on UNUSEDSIGNAL */

  hn_trk u_trk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctrl_i           (ctrl),
      .io_tag_valid_o   (io_tag_valid_o),
      .io_tag_ready_i   (io_tag_ready_i),
      .io_tag_o         (io_tag_o),
      .adm_tag_valid_o  (adm_tag_valid_o),
      .adm_tag_ready_i  (adm_tag_ready_i),
      .adm_tag_o        (adm_tag_o),
      .io_tags_free_o   (io_tags_free_o),
      .adm_tags_free_o  (adm_tags_free_o),
      .rec_wr_valid_i   (rec_wr_valid_i),
      .rec_wr_ready_o   (rec_wr_ready_o),
      .rec_wr_i         (rec_wr_i),
      .data_valid_i     (data_valid_i),
      .data_ready_o     (data_ready_o),
      .data_i           (data_i),
      .xfer_valid_o     (xfer_valid_o),
      .xfer_ready_i     (xfer_ready_i),
      .xfer_o           (xfer_o),
      .hint_valid_o     (hint_valid),
      .hint_o           (hint),
      .ddone_valid_i    (ddone_valid_i),
      .ddone_ready_o    (ddone_ready_o),
      .ddone_i          (ddone_i),
      .done_valid_o     (done_valid_o),
      .done_ready_i     (done_ready_i),
      .done_o           (done_o),
      .done_fw_o        (done_fw),
      .ftl_cpl_valid_i  (ftl_cpl_valid_i),
      .ftl_cpl_ready_o  (ftl_cpl_ready_o),
      .ftl_cpl_i        (ftl_cpl_i),
      .ftl_cpl_fw_i     (ftl_cpl_fw_i),
      .qm_cpl_valid_i   (qm_cpl_valid_i),
      .qm_cpl_ready_o   (qm_cpl_ready_o),
      .qm_cpl_i         (qm_cpl_i),
      .disp_cpl_valid_i (disp_cpl_valid_i),
      .disp_cpl_ready_o (disp_cpl_ready_o),
      .disp_cpl_i       (disp_cpl_i),
      .cpl_valid_o      (cpl_valid_o),
      .cpl_ready_i      (cpl_ready_i),
      .cpl_o            (cpl_o),
      .free_valid_i     (free_valid_i),
      .free_ready_o     (free_ready_o),
      .free_tag_i       (free_tag_i),
      .abort_valid_i    (abort_valid_i),
      .abort_ready_o    (abort_ready_o),
      .abort_i          (abort_i),
      .abort_rsp_valid_o(abort_rsp_valid),
      .abort_rsp_o      (abort_rsp),
      .active_cmds_o    (active_cmds),
      .evt_valid_o      (evt_valid),
      .evt_ready_i      (evt_ready_i),
      .evt_o            (evt),
      .fatal_o          (fatal),
      .idle_o           (idle_o)
  );

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic io_take;
  logic adm_take;
  logic rec_take;
  logic data_take;
  logic xfer_take;
  logic ddone_take;
  logic done_take;
  logic ftl_take;
  logic qm_take;
  logic disp_take;
  logic cpl_take;
  logic free_take;

  assign io_take = io_tag_valid_o && io_tag_ready_i;
  assign adm_take = adm_tag_valid_o && adm_tag_ready_i;
  assign rec_take = rec_wr_valid_i && rec_wr_ready_o;
  assign data_take = data_valid_i && data_ready_o;
  assign xfer_take = xfer_valid_o && xfer_ready_i;
  assign ddone_take = ddone_valid_i && ddone_ready_o;
  assign done_take = done_valid_o && done_ready_i;
  assign ftl_take = ftl_cpl_valid_i && ftl_cpl_ready_o;
  assign qm_take = qm_cpl_valid_i && qm_cpl_ready_o;
  assign disp_take = disp_cpl_valid_i && disp_cpl_ready_o;
  assign cpl_take = cpl_valid_o && cpl_ready_i;
  assign free_take = free_valid_i && free_ready_o;

  // ---------------------------------------------------------------------------
  // SHADOW
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;
  hn_fv_phase_e phase_q[NumTags];
  logic [GenW-1:0] gen_q[NumTags];
  hn_dest_e dest_q[NumTags];
  logic has_data_q[NumTags];
  logic [OpenW-1:0] open_q[NumTags];  // DATA accepted, be_done not taken
  logic [OpenW-1:0] moving_q[NumTags];  // transfers out, result not back
  logic err_q[NumTags];
  hn_status_t status_q[NumTags];
  logic [31:0] dw0_q[NumTags];
  logic [QidW-1:0] sqid_q[NumTags];  // from the record
  logic [QidW-1:0] cqid_q[NumTags];
  logic [15:0] cid_q[NumTags];
  logic [OpenW-1:0] owed_q[NumTags];  // DATA of any generation taken, be_done not taken

  always_ff @(posedge clk_i) first_q <= 1'b0;

`ifdef HN_ENTERPRISE
  hn_pi_cmd_t pi_q[NumTags];  // PI part of the record

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTags; t++) pi_q[t] <= '0;
    end else if (rec_take && !clear_i) begin
      pi_q[rec_wr_i.tag] <= rec_wr_i.rec.pi;
    end
  end
`endif

  // The COMPLETE that counts, from whichever source took it
  logic cpl_in;
  hn_complete_t cpl_in_data;
  logic cpl_in_live;

  always_comb begin
    cpl_in = ftl_take || qm_take || disp_take;
    cpl_in_data = ftl_take ? ftl_cpl_i : qm_take ? qm_cpl_i : disp_cpl_i;
    cpl_in_live = cpl_in && (cpl_in_data.gen == gen_q[cpl_in_data.tag]) &&
        !(ftl_take && data_abort_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTags; t++) begin
        phase_q[t] <= ShFree;
        gen_q[t] <= '0;
        dest_q[t] <= DestFtl;
        has_data_q[t] <= 1'b0;
        open_q[t] <= '0;
        moving_q[t] <= '0;
        err_q[t] <= 1'b0;
        status_q[t] <= '0;
        dw0_q[t] <= '0;
        sqid_q[t] <= '0;
        cqid_q[t] <= '0;
        cid_q[t] <= '0;
      end
    end else if (clear_i) begin
      for (int t = 0; t < NumTags; t++) begin
        phase_q[t] <= ShFree;
        gen_q[t] <= gen_q[t] + 1'b1;
        open_q[t] <= '0;
        err_q[t] <= 1'b0;
      end
    end else begin
      if (io_take) phase_q[io_tag_o.tag] <= ShTaken;
      if (adm_take) phase_q[adm_tag_o.tag] <= ShTaken;

      if (rec_take) begin
        phase_q[rec_wr_i.tag] <= ShRecorded;
        dest_q[rec_wr_i.tag] <= rec_wr_i.rec.dest;
        has_data_q[rec_wr_i.tag] <= (rec_wr_i.rec.opcode[1:0] == XferHostToCtrl) ||
            (rec_wr_i.rec.opcode[1:0] == XferCtrlToHost);
        err_q[rec_wr_i.tag] <= 1'b0;
        sqid_q[rec_wr_i.tag] <= rec_wr_i.rec.sqid;
        cqid_q[rec_wr_i.tag] <= rec_wr_i.rec.cqid;
        cid_q[rec_wr_i.tag] <= rec_wr_i.rec.cid;
      end

      // transfers are counted per tag, one update per event
      for (int t = 0; t < NumTags; t++) begin
        open_q[t] <= open_q[t] +
            OpenW'(data_take && (32'(data_i.tag) == t) && (data_i.gen == gen_q[t])) -
            OpenW'(done_take && (32'(done_o.tag) == t) && (done_o.gen == gen_q[t]));
        moving_q[t] <= moving_q[t] + OpenW'(xfer_take && (32'(xfer_o.req.tag) == t)) -
            OpenW'(ddone_take && (32'(ddone_i.tag) == t));
      end
      if (ddone_take && (ddone_i.done == DoneXferErr) && (ddone_i.gen == gen_q[ddone_i.tag])) begin
        err_q[ddone_i.tag] <= 1'b1;
      end

      if (cpl_in_live) begin
        phase_q[cpl_in_data.tag] <= ShCompleted;
        status_q[cpl_in_data.tag] <= cpl_in_data.status;
        dw0_q[cpl_in_data.tag] <= cpl_in_data.dw0;
      end

      if (cpl_take) phase_q[cpl_o.tag] <= ShPosted;

      if (free_take && (phase_q[free_tag_i] == ShPosted)) begin
        phase_q[free_tag_i] <= ShFree;
        gen_q[free_tag_i] <= gen_q[free_tag_i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTags; t++) owed_q[t] <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        owed_q[t] <= owed_q[t] + OpenW'(data_take && (32'(data_i.tag) == t)) -
            OpenW'(done_take && (32'(done_o.tag) == t));
      end
    end
  end

  logic owed_none;

  always_comb begin
    owed_none = 1'b1;
    for (int t = 0; t < NumTags; t++) owed_none = owed_none && (owed_q[t] == '0);
  end

  // Tags in use by stream
  logic [TagW:0] adm_used;
  logic [TagW:0] io_used;

  always_comb begin
    adm_used = '0;
    io_used = '0;
    for (int t = 0; t < NumTags; t++) begin
      if (phase_q[t] != ShFree) begin
        if (t < NumAdminTags) adm_used = adm_used + 1'b1;
        else io_used = io_used + 1'b1;
      end
    end
  end

  // A free or initializer write in the second stage has left the shadow but
  // not yet reached the count.
  logic returning;

  assign returning = u_trk.init_busy_q || (u_trk.s1_valid_q &&
      ((u_trk.s1_kind_q == OpFree) || (u_trk.s1_kind_q == OpInit)));

  // Requests that met a stale generation, checked in the second stage
  logic stale_in;
  logic stale_q;

  assign stale_in = (data_take && (data_i.gen != gen_q[data_i.tag])) ||
      (cpl_in && (cpl_in_data.gen != gen_q[cpl_in_data.tag]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stale_q <= 1'b0;
    else stale_q <= stale_in && !clear_i;
  end

  // Cycles a free tag of each stream has waited for its offer. The tag lists
  // are in reset during a controller reset and the initializer pass that
  // follows it or rst_ni, so those cycles are not counted.
  logic [WaitW-1:0] adm_wait_q;
  logic [WaitW-1:0] io_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_wait_q <= '0;
      io_wait_q  <= '0;
    end else if (clear_i || u_trk.init_busy_q) begin
      adm_wait_q <= '0;
      io_wait_q  <= '0;
    end else begin
      if ((32'(adm_used) < NumAdminTags) && !adm_tag_valid_o) adm_wait_q <= adm_wait_q + 1'b1;
      else adm_wait_q <= '0;
      if ((32'(io_used) < NumIoTags) && !io_tag_valid_o) io_wait_q <= io_wait_q + 1'b1;
      else io_wait_q <= '0;
    end
  end

  logic moving_none;

  always_comb begin
    moving_none = 1'b1;
    for (int t = 0; t < NumTags; t++) moving_none = moving_none && (moving_q[t] == '0);
  end

  // Inputs and state of the cycle before, for the reset rules below
  logic idle_q;
  logic abort_q;
  logic clear_q;
  logic moving_none_q;

  always_ff @(posedge clk_i) begin
    idle_q <= idle_o;
    abort_q <= data_abort_i;
    clear_q <= clear_i;
    moving_none_q <= moving_none;
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  `HN_FV_ASSUME(reset_first_m, !first_q || !rst_ni)
  `HN_FV_ASSUME(reset_once_m, first_q || !$past(rst_ni) || rst_ni)

  // Controller reset comes from an idle tracker with data aborts already raised
  `HN_FV_ASSUME(clear_idle_m, !clear_i || (!first_q && idle_q && abort_q && !clear_q &&
                                           moving_none_q && moving_none))

  // Data aborts stay raised until the controller reset
  `HN_FV_ASSUME(abort_held_m, first_q || !$past(rst_ni && data_abort_i && !clear_i) || data_abort_i)

  // Offers are held until taken, except across a controller reset
  `HN_FV_ASSUME(rec_stable_m, first_q || !$past(rst_ni && rec_wr_valid_i && !rec_wr_ready_o &&
                              !clear_i) || (rec_wr_valid_i && (rec_wr_i == $past(rec_wr_i))))
  `HN_FV_ASSUME(data_stable_m, first_q || !$past(rst_ni && data_valid_i && !data_ready_o &&
                               !clear_i) || (data_valid_i && (data_i == $past(data_i))))
  `HN_FV_ASSUME(ddone_stable_m, first_q || !$past(rst_ni && ddone_valid_i && !ddone_ready_o &&
                                !clear_i) || (ddone_valid_i && (ddone_i == $past(ddone_i))))
  `HN_FV_ASSUME(ftl_stable_m, first_q || !$past(rst_ni && ftl_cpl_valid_i && !ftl_cpl_ready_o &&
                              !clear_i) || (ftl_cpl_valid_i && (ftl_cpl_i == $past(ftl_cpl_i)) &&
                                            (ftl_cpl_fw_i == $past(ftl_cpl_fw_i))))
  `HN_FV_ASSUME(qm_stable_m, first_q || !$past(rst_ni && qm_cpl_valid_i && !qm_cpl_ready_o &&
                             !clear_i) || (qm_cpl_valid_i && (qm_cpl_i == $past(qm_cpl_i))))
  `HN_FV_ASSUME(disp_stable_m, first_q || !$past(rst_ni && disp_cpl_valid_i && !disp_cpl_ready_o &&
                               !clear_i) || (disp_cpl_valid_i && (disp_cpl_i == $past(disp_cpl_i))))
  `HN_FV_ASSUME(free_stable_m, first_q || !$past(rst_ni && free_valid_i && !free_ready_o &&
                               !clear_i) || (free_valid_i && (free_tag_i == $past(free_tag_i))))
  `HN_FV_ASSUME(abort_stable_m, first_q || !$past(rst_ni && abort_valid_i && !abort_ready_o &&
                                !clear_i) || (abort_valid_i && (abort_i == $past(abort_i))))

  // The record is written once for a tag just taken, with its generation
  `HN_FV_ASSUME(rec_legal_m, !rec_wr_valid_i || ((phase_q[rec_wr_i.tag] == ShTaken) &&
                                                 (rec_wr_i.gen == gen_q[rec_wr_i.tag])))
  // Fields the properties do not read are held narrow to keep the proof fast
  `HN_FV_ASSUME(rec_narrow_m, !rec_wr_valid_i || ((rec_wr_i.rec.dptr1 == '0) &&
                                                  (rec_wr_i.rec.dptr2 == '0) &&
                                                  (rec_wr_i.rec.cid[15:2] == '0) &&
                                                  (rec_wr_i.rec.opcode[7:2] == '0) &&
                                                  (rec_wr_i.rec.psdt == PsdtPrp)))
  `HN_FV_ASSUME(abort_narrow_m, !abort_valid_i || (abort_i.cid[15:2] == '0))
`ifdef HN_ENTERPRISE
  // The PI part follows the rules of the format table and of release, with the
  // tag fields narrow
  function automatic logic pi_legal(input hn_pi_cmd_t pi);
    return (pi == '0) ||
        (pi.fmt.valid && (pi.fmt.md_units != '0) && (32'(pi.fmt.md_units) <= MdUnitMax) &&
         (pi.ilbrt[31:2] == '0) && (pi.lbat[15:2] == '0) && (pi.lbatm[15:2] == '0) &&
         (pi.mptr == '0) && ((pi.fmt.pi_type != 2'd0) || ((pi.prchk == '0) && !pi.pract)));
  endfunction

  `HN_FV_ASSUME(rec_pi_m, !rec_wr_valid_i || pi_legal(rec_wr_i.rec.pi))

  // The data path ends a transfer with DoneOk, DoneXferErr or DoneAborted
  `HN_FV_ASSUME(ddone_no_reject_m, !ddone_valid_i || (ddone_i.done != DoneReject))
`endif
  `HN_FV_ASSUME(ftl_narrow_m, !ftl_cpl_valid_i || ((ftl_cpl_i.dw0[31:2] == '0) &&
                                                   (ftl_cpl_i.dw1 == '0) &&
                                                   (ftl_cpl_i.status[14:3] == '0)))
  `HN_FV_ASSUME(qm_narrow_m, !qm_cpl_valid_i || ((qm_cpl_i.dw0[31:2] == '0) &&
                                                 (qm_cpl_i.dw1 == '0) &&
                                                 (qm_cpl_i.status[14:3] == '0)))
  `HN_FV_ASSUME(disp_narrow_m, !disp_cpl_valid_i || ((disp_cpl_i.dw0[31:2] == '0) &&
                                                     (disp_cpl_i.dw1 == '0) &&
                                                     (disp_cpl_i.status[14:3] == '0)))
  `HN_FV_ASSUME(ddone_narrow_m, !ddone_valid_i || (ddone_i.status[14:3] == '0))

  // DATA with the current generation comes from the holder before its
  // COMPLETE. A stale one may name any tag. Every range is the same legal one.
  logic data_live;

  assign data_live = data_valid_i && (data_i.gen == gen_q[data_i.tag]);

  `HN_FV_ASSUME(data_legal_m, !data_live || ((phase_q[data_i.tag] == ShRecorded) &&
                                             (dest_q[data_i.tag] == (data_i.fw ? DestMbx : DestFtl)) &&
                                             has_data_q[data_i.tag] &&
                                             (open_q[data_i.tag] < OpenW'(6))))
  `HN_FV_ASSUME(data_range_m, !data_valid_i || ((data_i.total == XferLenW'(4096)) &&
                                               (data_i.offset == '0) &&
                                               (data_i.length == XferLenW'(DataLength)) &&
                                               (data_i.buf_addr == '0)))

  // A COMPLETE with the current generation comes once from the holder, and
  // never ahead of a DATA of its tag still on offer
  `HN_FV_ASSUME(ftl_legal_m, !ftl_cpl_valid_i || (ftl_cpl_i.gen != gen_q[ftl_cpl_i.tag]) ||
                             ((phase_q[ftl_cpl_i.tag] == ShRecorded) &&
                              (dest_q[ftl_cpl_i.tag] == (ftl_cpl_fw_i ? DestMbx : DestFtl)) &&
                              !(data_live && (data_i.tag == ftl_cpl_i.tag))))
  `HN_FV_ASSUME(qm_legal_m, !qm_cpl_valid_i || (qm_cpl_i.gen != gen_q[qm_cpl_i.tag]) ||
                            ((phase_q[qm_cpl_i.tag] == ShRecorded) &&
                             (dest_q[qm_cpl_i.tag] == DestQm)))
  `HN_FV_ASSUME(disp_legal_m, !disp_cpl_valid_i || (disp_cpl_i.gen != gen_q[disp_cpl_i.tag]) ||
                              ((phase_q[disp_cpl_i.tag] == ShRecorded) &&
                               (dest_q[disp_cpl_i.tag] == DestNone)))

  // The data path answers each transfer once, with its generation
  `HN_FV_ASSUME(ddone_legal_m, !ddone_valid_i || ((moving_q[ddone_i.tag] != '0) &&
                                                  (ddone_i.gen == gen_q[ddone_i.tag])))

  // A tag is freed once, after its entry was posted
  `HN_FV_ASSUME(free_legal_m, !free_valid_i || (phase_q[free_tag_i] == ShPosted))

  // A controller reset clears the tables only once every be_done has been taken
  `HN_FV_ASSUME(clear_owed_m, !clear_i || owed_none)

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Exclusive ownership, on the right stream
  `HN_FV_INV(1, io_tag_owned_a, !rst_ni || !io_tag_valid_o || ((phase_q[io_tag_o.tag] == ShFree) &&
                                                               (32'(io_tag_o.tag) >= NumAdminTags)))
  `HN_FV_INV(1, adm_tag_owned_a, !rst_ni || !adm_tag_valid_o ||
                                 ((phase_q[adm_tag_o.tag] == ShFree) &&
                                  (32'(adm_tag_o.tag) < NumAdminTags)))

  // Generations advance at a free and at a controller reset only
  `HN_FV_INV(1, io_tag_gen_a, !rst_ni || !io_tag_valid_o || (io_tag_o.gen == gen_q[io_tag_o.tag]))
  `HN_FV_INV(1, adm_tag_gen_a, !rst_ni || !adm_tag_valid_o ||
                               (adm_tag_o.gen == gen_q[adm_tag_o.tag]))

  // Free count plus tags in use is the tag count, exactly once nothing is returning
  `HN_FV_INV(1, adm_count_bound_a, !rst_ni ||
                                   (32'(adm_tags_free_o) + 32'(adm_used) <= NumAdminTags))
  `HN_FV_INV(1, io_count_bound_a, !rst_ni || (32'(io_tags_free_o) + 32'(io_used) <= NumIoTags))
  `HN_FV_INV(1, adm_count_exact_a, !rst_ni || returning ||
                                   (32'(adm_tags_free_o) + 32'(adm_used) == NumAdminTags))
  `HN_FV_INV(1, io_count_exact_a, !rst_ni || returning ||
                                  (32'(io_tags_free_o) + 32'(io_used) == NumIoTags))

  // A completion leaves once per COMPLETE, after every be_done of its tag
  `HN_FV_INV(4, cpl_data_done_a, !rst_ni || !cpl_valid_o || (open_q[cpl_o.tag] == '0))
  `HN_FV_INV(4, cpl_once_a, !rst_ni || !cpl_valid_o || (phase_q[cpl_o.tag] == ShCompleted))
  `HN_FV_INV(4, cpl_ids_a, !rst_ni || !cpl_valid_o || ((cpl_o.cid == cid_q[cpl_o.tag]) &&
                                                      (cpl_o.sqid == sqid_q[cpl_o.tag]) &&
                                                      (cpl_o.cqid == cqid_q[cpl_o.tag])))
  `HN_FV_INV(4, cpl_status_a, !rst_ni || !cpl_valid_o || err_q[cpl_o.tag] ||
                              ((cpl_o.status == status_q[cpl_o.tag]) &&
                               (cpl_o.dw0 == dw0_q[cpl_o.tag])))

  // Stale requests change no tag state and move no data
  `HN_FV_INV(4, stale_no_write_a, !rst_ni || !stale_q || !u_trk.state_we)
  `HN_FV_INV(4, stale_done_a, !rst_ni || !done_valid_o || (done_o.gen == gen_q[done_o.tag]) ||
                              (done_o.status == DoneAborted))
  `HN_FV_INV(4, xfer_live_a, !rst_ni || !xfer_valid_o ||
                             ((xfer_o.req.gen == gen_q[xfer_o.req.tag]) &&
                              (phase_q[xfer_o.req.tag] == ShRecorded ||
                               phase_q[xfer_o.req.tag] == ShCompleted)))

  // Progress of the free lists
  `HN_FV_INV(5, adm_offer_bound_a, !rst_ni || (32'(adm_wait_q) < OfferBound) ||
                                   (32'(adm_used) == NumAdminTags) || adm_tag_valid_o)
  `HN_FV_INV(5, io_offer_bound_a, !rst_ni || (32'(io_wait_q) < OfferBound) ||
                                  (32'(io_used) == NumIoTags) || io_tag_valid_o)

  // A be_done answers a DATA request of its tag still owed one
  `HN_FV_INV(4, done_owed_a, !rst_ni || !done_valid_o || (owed_q[done_o.tag] != '0))

  // A tag is freed only once every be_done of it has been taken, a stale one
  // included. The generation has 4 bits, so a be_done left behind by a free
  // could carry the generation of a later command of its tag.
  `HN_FV_INV(4, free_done_a, !rst_ni || !free_take || (owed_q[free_tag_i] == '0))

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  localparam int unsigned QueueDepth = 4;  // output queues and free-list buffers
  localparam int unsigned NumW = 8;  // wide enough that no sum below wraps

  // Words of the tracker's queues, which hold neither the PI part of a transfer
  // nor the NVMe status of a result
  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [GenW-1:0]   gen;
    logic [ReqIdW-1:0] reqid;
    hn_done_e          status;
  } done_base_t;

  typedef struct packed {
    done_base_t done;
    logic       fw;
    logic       counted;
  } done_entry_t;

  // Second stage
  logic s1_valid;
  hn_trk_op_e s1_kind;
  logic [TagW-1:0] s1_tag;
  logic [GenW-1:0] s1_gen;
  logic s1_is_cpl;
  logic s1_reads_rec;

  assign s1_valid = u_trk.s1_valid_q;
  assign s1_kind = u_trk.s1_kind_q;
  assign s1_tag = u_trk.s1_tag_q;
  assign s1_gen = u_trk.s1_gen_q;
  assign s1_is_cpl = (s1_kind == OpDispCpl) || (s1_kind == OpQmCpl) || (s1_kind == OpFtlCpl);
  assign s1_reads_rec = (s1_kind != OpInit) && (s1_kind != OpAbortLook) && (s1_kind != OpRecord);

  // RAM words
  hn_trk_tag_t state_mem[NumTags];
  hn_trk_rec_t rec_mem[NumTags];

  for (genvar t = 0; t < NumTags; t++) begin : g_mem
    assign state_mem[t] = u_trk.u_state_ram.g_flops.g_memory.mem_q[t];
    // The record RAM holds the record without its PI part, which reads as zero here.
    assign rec_mem[t] = hn_trk_rec_t'({u_trk.u_rec_ram.g_flops.g_memory.mem_q[t],
                                       {$bits(hn_pi_cmd_t) {1'b0}}});
  end

  // Slot k of a four-entry queue holds an entry
  function automatic logic slot_used(input int unsigned k, input logic [1:0] rd_ptr,
                                     input logic [2:0] level);
    return 32'(2'(k - 32'(rd_ptr))) < 32'(level);
  endfunction

  // Entries of the output queues by tag
  logic [NumW-1:0] xfer_n[NumTags];  // transfers waiting
  logic [NumW-1:0] done_all_n[NumTags];  // be_done results waiting
  logic [NumW-1:0] done_live_n[NumTags];  // of those, counted ones of the current generation
  logic [NumW-1:0] sent_n[NumTags];  // taken results not yet counted down
  logic [NumW-1:0] cpl_n[NumTags];  // completions waiting
  hn_xfer_t xfer_slot[QueueDepth];
  done_entry_t done_slot[QueueDepth];
  hn_tag_t sent_slot[QueueDepth];
  hn_cpl_req_t cpl_slot[QueueDepth];
  logic [QueueDepth-1:0] xfer_used;
  logic [QueueDepth-1:0] done_used;
  logic [QueueDepth-1:0] sent_used;
  logic [QueueDepth-1:0] cpl_used;

  always_comb begin
    for (int k = 0; k < QueueDepth; k++) begin
      xfer_slot[k] = hn_xfer_t'({u_trk.u_out.u_xfer_fifo.mem_q[k],
                                 {($bits(hn_pi_cmd_t) + $bits(hn_pi_mark_t)) {1'b0}}});
      done_slot[k] = u_trk.u_out.u_done_fifo.mem_q[k];
      sent_slot[k] = u_trk.u_out.u_sent_fifo.mem_q[k];
      cpl_slot[k] = u_trk.u_out.u_cpl_fifo.mem_q[k];
      xfer_used[k] = slot_used(k, u_trk.u_out.u_xfer_fifo.rd_ptr_q, u_trk.u_out.u_xfer_fifo.level_q);
      done_used[k] = slot_used(k, u_trk.u_out.u_done_fifo.rd_ptr_q, u_trk.u_out.u_done_fifo.level_q);
      sent_used[k] = slot_used(k, u_trk.u_out.u_sent_fifo.rd_ptr_q, u_trk.u_out.u_sent_fifo.level_q);
      cpl_used[k] = slot_used(k, u_trk.u_out.u_cpl_fifo.rd_ptr_q, u_trk.u_out.u_cpl_fifo.level_q);
    end
    for (int t = 0; t < NumTags; t++) begin
      xfer_n[t] = '0;
      done_all_n[t] = '0;
      done_live_n[t] = '0;
      sent_n[t] = '0;
      cpl_n[t] = '0;
      for (int k = 0; k < QueueDepth; k++) begin
        if (xfer_used[k] && (32'(xfer_slot[k].req.tag) == t)) xfer_n[t] = xfer_n[t] + 1'b1;
        if (done_used[k] && (32'(done_slot[k].done.tag) == t)) begin
          done_all_n[t] = done_all_n[t] + 1'b1;
          if (done_slot[k].counted && (done_slot[k].done.gen == gen_q[t])) begin
            done_live_n[t] = done_live_n[t] + 1'b1;
          end
        end
        if (sent_used[k] && (32'(sent_slot[k].tag) == t)) sent_n[t] = sent_n[t] + 1'b1;
        if (cpl_used[k] && (32'(cpl_slot[k].tag) == t)) cpl_n[t] = cpl_n[t] + 1'b1;
      end
    end
  end

  // Free-tag queues, each the RAM words between the pointers, the word read and the buffer
  localparam int unsigned AdmPtrW = (NumAdminTags > 1) ? $clog2(NumAdminTags) : 1;
  localparam int unsigned IoPtrW = $clog2(NumIoTags);

  hn_tag_t adm_ram[NumAdminTags];
  hn_tag_t io_ram[NumIoTags];
  hn_tag_t adm_buf[QueueDepth];
  hn_tag_t io_buf[QueueDepth];
  logic [NumAdminTags-1:0] adm_ram_used;
  logic [NumIoTags-1:0] io_ram_used;
  logic [QueueDepth-1:0] adm_buf_used;
  logic [QueueDepth-1:0] io_buf_used;
  hn_tag_t adm_read;
  hn_tag_t io_read;
  logic [NumW-1:0] listed_n[NumTags];  // times the tag stands in its free list

  always_comb begin
    adm_read = u_trk.u_free.u_adm_free.u_ram.rdata_q;
    io_read = u_trk.u_free.u_io_free.u_ram.rdata_q;
    for (int j = 0; j < NumAdminTags; j++) begin
      int unsigned offset;
      adm_ram[j] = u_trk.u_free.u_adm_free.u_ram.g_flops.g_memory.mem_q[j];
      offset = (j >= 32'(u_trk.u_free.u_adm_free.rd_ptr_q)) ?
          j - 32'(u_trk.u_free.u_adm_free.rd_ptr_q) :
          j + NumAdminTags - 32'(u_trk.u_free.u_adm_free.rd_ptr_q);
      adm_ram_used[j] = offset < 32'(u_trk.u_free.u_adm_free.stored_q);
    end
    for (int j = 0; j < NumIoTags; j++) begin
      int unsigned offset;
      io_ram[j] = u_trk.u_free.u_io_free.u_ram.g_flops.g_memory.mem_q[j];
      offset = (j >= 32'(u_trk.u_free.u_io_free.rd_ptr_q)) ?
          j - 32'(u_trk.u_free.u_io_free.rd_ptr_q) :
          j + NumIoTags - 32'(u_trk.u_free.u_io_free.rd_ptr_q);
      io_ram_used[j] = offset < 32'(u_trk.u_free.u_io_free.stored_q);
    end
    for (int k = 0; k < QueueDepth; k++) begin
      adm_buf[k] = u_trk.u_free.u_adm_free.u_out.mem_q[k];
      io_buf[k] = u_trk.u_free.u_io_free.u_out.mem_q[k];
      adm_buf_used[k] = slot_used(k, u_trk.u_free.u_adm_free.u_out.rd_ptr_q,
                                  u_trk.u_free.u_adm_free.u_out.level_q);
      io_buf_used[k] = slot_used(k, u_trk.u_free.u_io_free.u_out.rd_ptr_q,
                                 u_trk.u_free.u_io_free.u_out.level_q);
    end
    for (int t = 0; t < NumTags; t++) begin
      listed_n[t] = '0;
      for (int j = 0; j < NumAdminTags; j++) begin
        if (adm_ram_used[j] && (32'(adm_ram[j].tag) == t)) listed_n[t] = listed_n[t] + 1'b1;
      end
      for (int j = 0; j < NumIoTags; j++) begin
        if (io_ram_used[j] && (32'(io_ram[j].tag) == t)) listed_n[t] = listed_n[t] + 1'b1;
      end
      if (u_trk.u_free.u_adm_free.read_pending_q && (32'(adm_read.tag) == t)) begin
        listed_n[t] = listed_n[t] + 1'b1;
      end
      if (u_trk.u_free.u_io_free.read_pending_q && (32'(io_read.tag) == t)) begin
        listed_n[t] = listed_n[t] + 1'b1;
      end
      for (int k = 0; k < QueueDepth; k++) begin
        if (adm_buf_used[k] && (32'(adm_buf[k].tag) == t)) listed_n[t] = listed_n[t] + 1'b1;
        if (io_buf_used[k] && (32'(io_buf[k].tag) == t)) listed_n[t] = listed_n[t] + 1'b1;
      end
    end
  end

  // A listed tag is free in the shadow, of the list's stream, with its generation.
  // The checks read these flags, because a function called in an assertion sees
  // the current values of the shadow rather than the sampled ones.
  logic [NumAdminTags-1:0] adm_ram_ok;
  logic [NumIoTags-1:0] io_ram_ok;
  logic [QueueDepth-1:0] adm_buf_ok;
  logic [QueueDepth-1:0] io_buf_ok;
  logic adm_read_ok;
  logic io_read_ok;

  function automatic logic listed_ok(input hn_tag_t entry, input logic admin,
                                     input hn_fv_phase_e phase, input logic [GenW-1:0] gen);
    return (phase == ShFree) && (entry.gen == gen) && ((32'(entry.tag) < NumAdminTags) == admin);
  endfunction

  always_comb begin
    for (int j = 0; j < NumAdminTags; j++) begin
      adm_ram_ok[j] = listed_ok(adm_ram[j], 1'b1, phase_q[adm_ram[j].tag], gen_q[adm_ram[j].tag]);
    end
    for (int j = 0; j < NumIoTags; j++) begin
      io_ram_ok[j] = listed_ok(io_ram[j], 1'b0, phase_q[io_ram[j].tag], gen_q[io_ram[j].tag]);
    end
    for (int k = 0; k < QueueDepth; k++) begin
      adm_buf_ok[k] = listed_ok(adm_buf[k], 1'b1, phase_q[adm_buf[k].tag], gen_q[adm_buf[k].tag]);
      io_buf_ok[k] = listed_ok(io_buf[k], 1'b0, phase_q[io_buf[k].tag], gen_q[io_buf[k].tag]);
    end
    adm_read_ok = listed_ok(adm_read, 1'b1, phase_q[adm_read.tag], gen_q[adm_read.tag]);
    io_read_ok = listed_ok(io_read, 1'b0, phase_q[io_read.tag], gen_q[io_read.tag]);
  end

  // Pointers and levels of the free-tag queues and their buffers
  `HN_FV_INV(1, inv_adm_list_ptr_a, !rst_ni ||
               ((32'(u_trk.u_free.u_adm_free.rd_ptr_q) < NumAdminTags) &&
                (32'(u_trk.u_free.u_adm_free.wr_ptr_q) ==
                 (32'(u_trk.u_free.u_adm_free.rd_ptr_q) + 32'(u_trk.u_free.u_adm_free.stored_q)) %
                 NumAdminTags) &&
                (32'(u_trk.u_free.u_adm_free.stored_q) + 32'(u_trk.u_free.u_adm_free.read_pending_q) +
                 32'(u_trk.u_free.u_adm_free.u_out.level_q) <= NumAdminTags) &&
                (32'(u_trk.u_free.u_adm_free.read_pending_q) +
                 32'(u_trk.u_free.u_adm_free.u_out.level_q) <= QueueDepth) &&
                (u_trk.u_free.u_adm_free.u_out.wr_ptr_q == u_trk.u_free.u_adm_free.u_out.rd_ptr_q +
                 u_trk.u_free.u_adm_free.u_out.level_q[1:0])))
  `HN_FV_INV(1, inv_io_list_ptr_a, !rst_ni ||
               ((32'(u_trk.u_free.u_io_free.rd_ptr_q) < NumIoTags) &&
                (32'(u_trk.u_free.u_io_free.wr_ptr_q) ==
                 (32'(u_trk.u_free.u_io_free.rd_ptr_q) + 32'(u_trk.u_free.u_io_free.stored_q)) %
                 NumIoTags) &&
                (32'(u_trk.u_free.u_io_free.stored_q) + 32'(u_trk.u_free.u_io_free.read_pending_q) +
                 32'(u_trk.u_free.u_io_free.u_out.level_q) <= NumIoTags) &&
                (32'(u_trk.u_free.u_io_free.read_pending_q) +
                 32'(u_trk.u_free.u_io_free.u_out.level_q) <= QueueDepth) &&
                (u_trk.u_free.u_io_free.u_out.wr_ptr_q == u_trk.u_free.u_io_free.u_out.rd_ptr_q +
                 u_trk.u_free.u_io_free.u_out.level_q[1:0])))

  // Every listed tag is free, on its own list, once
  for (genvar j = 0; j < NumAdminTags; j++) begin : g_adm_ram
    `HN_FV_INV(1, inv_adm_ram_a, !rst_ni || !adm_ram_used[j] || adm_ram_ok[j])
  end
  for (genvar j = 0; j < NumIoTags; j++) begin : g_io_ram
    `HN_FV_INV(1, inv_io_ram_a, !rst_ni || !io_ram_used[j] || io_ram_ok[j])
  end
  for (genvar k = 0; k < QueueDepth; k++) begin : g_list_buf
    `HN_FV_INV(1, inv_adm_buf_a, !rst_ni || !adm_buf_used[k] || adm_buf_ok[k])
    `HN_FV_INV(1, inv_io_buf_a, !rst_ni || !io_buf_used[k] || io_buf_ok[k])
  end
  `HN_FV_INV(1, inv_adm_read_a, !rst_ni || !u_trk.u_free.u_adm_free.read_pending_q ||
                                  adm_read_ok)
  `HN_FV_INV(1, inv_io_read_a, !rst_ni || !u_trk.u_free.u_io_free.read_pending_q ||
                                 io_read_ok)

  // be_done results that hold no count
  logic [NumW-1:0] uncounted_n;

  always_comb begin
    uncounted_n = '0;
    for (int k = 0; k < QueueDepth; k++) begin
      if (done_used[k] && !done_slot[k].counted) uncounted_n = uncounted_n + 1'b1;
    end
  end

  `HN_FV_INV(4, inv_uncounted_a, !rst_ni || (NumW'(u_trk.u_out.uncounted_q) == uncounted_n))

  // Output queue pointers
  `HN_FV_INV(4, inv_queue_ptr_a, !rst_ni ||
               ((u_trk.u_out.u_xfer_fifo.wr_ptr_q == u_trk.u_out.u_xfer_fifo.rd_ptr_q +
                 u_trk.u_out.u_xfer_fifo.level_q[1:0]) &&
                (u_trk.u_out.u_done_fifo.wr_ptr_q == u_trk.u_out.u_done_fifo.rd_ptr_q +
                 u_trk.u_out.u_done_fifo.level_q[1:0]) &&
                (u_trk.u_out.u_sent_fifo.wr_ptr_q == u_trk.u_out.u_sent_fifo.rd_ptr_q +
                 u_trk.u_out.u_sent_fifo.level_q[1:0]) &&
                (u_trk.u_out.u_cpl_fifo.wr_ptr_q == u_trk.u_out.u_cpl_fifo.rd_ptr_q +
                 u_trk.u_out.u_cpl_fifo.level_q[1:0]) &&
                (u_trk.u_out.u_evt_fifo.wr_ptr_q == u_trk.u_out.u_evt_fifo.rd_ptr_q +
                 u_trk.u_out.u_evt_fifo.level_q[1:0]) &&
                (32'(u_trk.u_out.u_xfer_fifo.level_q) <= QueueDepth) &&
                (32'(u_trk.u_out.u_done_fifo.level_q) <= QueueDepth) &&
                (32'(u_trk.u_out.u_sent_fifo.level_q) <= QueueDepth) &&
                (32'(u_trk.u_out.u_cpl_fifo.level_q) <= QueueDepth) &&
                (32'(u_trk.u_out.u_evt_fifo.level_q) <= QueueDepth)))

  // An idle cycle leaves the queues empty and the abort flag in the second stage
  `HN_FV_INV(4, inv_idle_a, !rst_ni || first_q ||
               ((!idle_q || ((u_trk.init_busy_q == clear_q) && !u_trk.mark_pending_q &&
                             (u_trk.u_out.u_xfer_fifo.level_q == '0) &&
                             (u_trk.u_out.u_done_fifo.level_q == '0) &&
                             (u_trk.u_out.u_sent_fifo.level_q == '0) &&
                             (u_trk.u_out.u_evt_fifo.level_q == '0) &&
                             (!moving_none_q || moving_none))) &&
                (!s1_valid || (u_trk.s1_abort_q == abort_q))))

  // Room for what the operation in the second stage pushes
  `HN_FV_INV(4, inv_queue_room_a, !rst_ni ||
               ((32'(u_trk.u_out.u_done_fifo.level_q) + 32'(u_trk.s1_done) <= QueueDepth) &&
                (u_trk.s1_abort_q ||
                 ((32'(u_trk.u_out.u_xfer_fifo.level_q) + 32'(u_trk.s1_xfer) <= QueueDepth) &&
                  (32'(u_trk.u_out.u_cpl_fifo.level_q) + 32'(u_trk.s1_cpl) <= QueueDepth) &&
                  (32'(u_trk.u_out.u_evt_fifo.level_q) + 32'(u_trk.s1_evt) <= QueueDepth)))))

  // Free tags of each stream on their way to the offer. Outside the
  // initializer pass a tag the shadow has freed is counted by the list, or its
  // free or initializer write is in the second stage.
  logic adm_back;
  logic io_back;
  logic [TagW:0] adm_free_n;
  logic [TagW:0] io_free_n;

  assign adm_back = s1_valid && ((s1_kind == OpFree) || (s1_kind == OpInit)) &&
      (32'(s1_tag) < NumAdminTags);
  assign io_back = s1_valid && ((s1_kind == OpFree) || (s1_kind == OpInit)) &&
      (32'(s1_tag) >= NumAdminTags);
  assign adm_free_n = (TagW + 1)'(u_trk.u_free.u_adm_free.stored_q) +
      (TagW + 1)'(u_trk.u_free.u_adm_free.read_pending_q) +
      (TagW + 1)'(u_trk.u_free.u_adm_free.u_out.level_q);
  assign io_free_n = (TagW + 1)'(u_trk.u_free.u_io_free.stored_q) +
      (TagW + 1)'(u_trk.u_free.u_io_free.read_pending_q) +
      (TagW + 1)'(u_trk.u_free.u_io_free.u_out.level_q);

  `HN_FV_INV(5, inv_adm_back_a, !rst_ni || u_trk.init_busy_q ||
                                  (32'(adm_free_n) + 32'(adm_used) + 32'(adm_back) == NumAdminTags))
  `HN_FV_INV(5, inv_io_back_a, !rst_ni || u_trk.init_busy_q ||
                                 (32'(io_free_n) + 32'(io_used) + 32'(io_back) == NumIoTags))

  // A waiting free tag has moved one step down the list for every cycle waited
  `HN_FV_INV(5, inv_adm_wait_a, !rst_ni || (adm_wait_q == '0) ||
               (!u_trk.init_busy_q &&
                (((adm_wait_q == WaitW'(1)) && ((u_trk.u_free.u_adm_free.stored_q != '0) ||
                                                u_trk.u_free.u_adm_free.read_pending_q ||
                                                (u_trk.u_free.u_adm_free.u_out.level_q != '0))) ||
                 ((adm_wait_q == WaitW'(2)) && (u_trk.u_free.u_adm_free.read_pending_q ||
                                                (u_trk.u_free.u_adm_free.u_out.level_q != '0))) ||
                 ((adm_wait_q == WaitW'(3)) && (u_trk.u_free.u_adm_free.u_out.level_q != '0)))))
  `HN_FV_INV(5, inv_io_wait_a, !rst_ni || (io_wait_q == '0) ||
               (!u_trk.init_busy_q &&
                (((io_wait_q == WaitW'(1)) && ((u_trk.u_free.u_io_free.stored_q != '0) ||
                                               u_trk.u_free.u_io_free.read_pending_q ||
                                               (u_trk.u_free.u_io_free.u_out.level_q != '0))) ||
                 ((io_wait_q == WaitW'(2)) && (u_trk.u_free.u_io_free.read_pending_q ||
                                               (u_trk.u_free.u_io_free.u_out.level_q != '0))) ||
                 ((io_wait_q == WaitW'(3)) && (u_trk.u_free.u_io_free.u_out.level_q != '0)))))

  // Initializer and the second stage
  `HN_FV_INV(2, inv_init_a, !rst_ni ||
               (u_trk.init_busy_q ? ((u_trk.init_tag_q == '0) ? !s1_valid :
                                     (s1_valid && (s1_kind == OpInit) &&
                                      (s1_tag == u_trk.init_tag_q - 1'b1))) :
                                    ((u_trk.init_tag_q == '0) && !u_trk.init_first_q &&
                                     (!s1_valid || (s1_kind != OpInit) ||
                                      (32'(s1_tag) == NumTags - 1)))))
  `HN_FV_INV(2, inv_init_quiet_a, !rst_ni || !u_trk.init_busy_q ||
                                    (!u_trk.mark_pending_q && (u_trk.active_q == '0) &&
                                     !stale_q && moving_none && owed_none &&
                                     (u_trk.u_out.u_xfer_fifo.level_q == '0) &&
                                     (u_trk.u_out.u_done_fifo.level_q == '0) &&
                                     (u_trk.u_out.u_sent_fifo.level_q == '0) &&
                                     (u_trk.u_out.u_cpl_fifo.level_q == '0)))
  `HN_FV_INV(2, inv_init_first_a, !rst_ni || !s1_valid || (s1_kind != OpInit) ||
                                    !u_trk.init_busy_q || (u_trk.s1_first_q == u_trk.init_first_q))
  `HN_FV_INV(2, inv_state_read_a, !rst_ni || !s1_valid || (s1_kind == OpAbortLook) ||
                                    ((s1_kind == OpInit) && u_trk.s1_first_q) ||
                                    (u_trk.state_cur == state_mem[s1_tag]))
  `HN_FV_INV(2, inv_state_fwd_a, !rst_ni || !u_trk.fwd_valid_q ||
                                   (u_trk.fwd_data_q == state_mem[u_trk.fwd_tag_q]))
  // A stale request may read a word never written, which is unknown on both
  // sides in simulation.
  `HN_FV_INV(2, inv_rec_read_a, !rst_ni || !s1_valid || !s1_reads_rec ||
                                  (hn_trk_rec_t'({u_trk.rec_base_rdata, {$bits(hn_pi_cmd_t) {1'b0}}}) ===
                                   rec_mem[s1_tag]))
  `HN_FV_INV(2, inv_s1_fields_a, !rst_ni || !s1_valid ||
               (((s1_kind != OpData) || ((u_trk.s1_data_q.tag == s1_tag) &&
                                         (u_trk.s1_data_q.gen == s1_gen))) &&
                ((s1_kind != OpDone) || ((u_trk.s1_ddone_q.tag == s1_tag) &&
                                         (u_trk.s1_ddone_q.gen == s1_gen) &&
                                         (s1_gen == gen_q[s1_tag]))) &&
                ((s1_kind != OpSent) || (s1_gen == gen_q[s1_tag])) &&
                (!s1_is_cpl || ((u_trk.s1_cpl_q.tag == s1_tag) && (u_trk.s1_cpl_q.gen == s1_gen))) &&
                ((s1_kind != OpRecord) || ((u_trk.s1_counted_q == ((rec_mem[s1_tag].dest == DestFtl) ||
                                                                   (rec_mem[s1_tag].dest == DestQm))) &&
                                           (s1_gen == gen_q[s1_tag])))))
  `HN_FV_INV(2, inv_s1_data_a, !rst_ni || !s1_valid || (s1_kind != OpData) ||
                                 ((u_trk.s1_data_q.total == XferLenW'(4096)) &&
                                  (u_trk.s1_data_q.offset == '0) &&
                                  (u_trk.s1_data_q.length == XferLenW'(DataLength)) &&
                                  (u_trk.s1_data_q.buf_addr == '0) &&
                                  (u_trk.s1_end_q == (XferLenW + 1)'(DataLength)) &&
                                  !u_trk.s1_buf_over_q &&
                                  (u_trk.s1_fw_q == u_trk.s1_data_q.fw)))
  `HN_FV_INV(4, inv_stale_a, !rst_ni || (stale_q == (s1_valid && ((s1_kind == OpData) || s1_is_cpl) &&
                                                      (s1_gen != gen_q[s1_tag]))))

  // Tags the RTL counts as active
  logic [TagW:0] active_n;

  always_comb begin
    active_n = '0;
    for (int t = 0; t < NumTags; t++) begin
      logic due;
      due = (u_trk.init_busy_q && (32'(t) >= 32'(u_trk.init_tag_q))) ||
          (s1_valid && (s1_kind == OpInit) && (32'(s1_tag) == t));
      if (!due && (state_mem[t].state != TagFree) &&
          ((rec_mem[t].dest == DestFtl) || (rec_mem[t].dest == DestQm))) begin
        active_n = active_n + 1'b1;
      end
    end
  end

  `HN_FV_INV(3, inv_active_a, !rst_ni || (u_trk.active_q == active_n))

  for (genvar t = 0; t < NumTags; t++) begin : g_tag
    logic here;
    logic init_due;  // not yet written by the running initializer pass
    logic first_pass;
    logic rec_pend;
    logic free_pend;
    logic cpl_pend;  // COMPLETE of the current generation
    logic data_pend;  // DATA of the current generation
    logic done_pend;
    logic sent_pend;
    logic [NumW-1:0] in_flight;  // counted DATA not yet taken as be_done
    hn_trk_tag_t word;
    hn_trk_rec_t rec;
    logic state_ok;

    assign here = s1_valid && (32'(s1_tag) == t);
    assign init_due = (u_trk.init_busy_q && (32'(t) >= 32'(u_trk.init_tag_q))) ||
        (here && (s1_kind == OpInit));
    assign first_pass = (here && (s1_kind == OpInit)) ? u_trk.s1_first_q : u_trk.init_first_q;
    assign rec_pend = here && (s1_kind == OpRecord);
    assign free_pend = here && (s1_kind == OpFree);
    assign cpl_pend = here && s1_is_cpl && (s1_gen == gen_q[t]) &&
        !((s1_kind == OpFtlCpl) && u_trk.s1_abort_q);
    assign data_pend = here && (s1_kind == OpData) && (s1_gen == gen_q[t]);
    assign done_pend = here && (s1_kind == OpDone) && (s1_gen == gen_q[t]);
    assign sent_pend = here && (s1_kind == OpSent) && (s1_gen == gen_q[t]);
    assign in_flight = xfer_n[t] + moving_q[t] + NumW'(done_pend) + done_live_n[t];
    assign word = state_mem[t];
    assign rec = rec_mem[t];

    always_comb begin
      unique case (phase_q[t])
        ShFree, ShTaken: state_ok = (word.state == TagFree);
        ShRecorded: state_ok = rec_pend ? (word.state == TagFree) : (word.state == TagActive);
        ShCompleted: state_ok = cpl_pend ? (word.state == TagActive) :
            ((word.state == TagHeld) || (word.state == TagPosting));
        default: state_ok = (word.state == TagPosting);
      endcase
    end

    // Generation and state before the initializer reaches the tag
    `HN_FV_INV(2, inv_due_a, !rst_ni || !init_due ||
                               ((phase_q[t] == ShFree) && (listed_n[t] == '0) && (open_q[t] == '0) &&
                                (owed_q[t] == '0) && (sent_n[t] == '0) && (cpl_n[t] == '0) &&
                                (first_pass ? (gen_q[t] == '0) : (word.gen + 1'b1 == gen_q[t]))))

    // State word against the shadow
    `HN_FV_INV(2, inv_word_a, !rst_ni || init_due ||
                                (free_pend ? ((phase_q[t] == ShFree) && (word.state == TagPosting) &&
                                              (word.gen + 1'b1 == gen_q[t]) && (word.count == '0)) :
                                 ((word.gen == gen_q[t]) && state_ok)))
    `HN_FV_INV(2, inv_pend_holder_a, !rst_ni ||
                                       (((!data_pend && !(cpl_pend && (s1_kind == OpFtlCpl))) ||
                                         (rec.dest == (u_trk.s1_fw_q ? DestMbx : DestFtl))) &&
                                        (!cpl_pend || (s1_kind != OpQmCpl) || (rec.dest == DestQm)) &&
                                        (!cpl_pend || (s1_kind != OpDispCpl) ||
                                         (rec.dest == DestNone))))
    `HN_FV_INV(2, inv_total_a, !rst_ni || init_due || !word.total_valid ||
                                 (word.total == XferLenW'(4096)))
    `HN_FV_INV(2, inv_pend_phase_a, !rst_ni || ((!rec_pend || (phase_q[t] == ShRecorded)) &&
                                                  (!cpl_pend || (phase_q[t] == ShCompleted)) &&
                                                  (!data_pend || (phase_q[t] == ShRecorded))))

    // Free list membership
    `HN_FV_INV(1, inv_listed_a, !rst_ni || init_due ||
                                  (listed_n[t] == NumW'((phase_q[t] == ShFree) && !free_pend)))

    // Data counts
    `HN_FV_INV(3, inv_count_a, !rst_ni || init_due || free_pend ||
                                 ((word.count == in_flight + sent_n[t] + NumW'(sent_pend)) &&
                                  (open_q[t] == in_flight + NumW'(data_pend)) &&
                                  ((word.state != TagHeld) || (word.count != '0)) &&
                                  (((word.state != TagFree) && (word.state != TagPosting)) ||
                                   (word.count == '0))))
    `HN_FV_INV(3, inv_free_count_a, !rst_ni || !free_pend || ((open_q[t] == '0) &&
                                                                (owed_q[t] == '0) &&
                                                                (sent_n[t] == '0)))

    // The tracker's own count of be_done results owed, kept in simulation only
`ifndef SYNTHESIS
    `HN_FV_ASSERT(inv_rtl_owed_a, !rst_ni ||
                                  ((u_trk.owed_q[t] == ((init_due || free_pend) ? '0 : in_flight)) &&
                                   (u_trk.owed_gen_q[t] == ((init_due && first_pass) ? '0 : word.gen))))
`endif
    `HN_FV_INV(3, inv_open_bound_a, !rst_ni || (open_q[t] <= OpenW'(6)))
    `HN_FV_INV(3, inv_owed_a, !rst_ni ||
                                (owed_q[t] == NumW'(here && (s1_kind == OpData)) + xfer_n[t] +
                                              moving_q[t] + NumW'(here && (s1_kind == OpDone)) +
                                              done_all_n[t]))
    `HN_FV_INV(3, inv_moving_a, !rst_ni || ((xfer_n[t] == '0) && (moving_q[t] == '0)) ||
                                  (!init_due && ((phase_q[t] == ShRecorded) ||
                                                 (phase_q[t] == ShCompleted))))

    // Record against the shadow
    `HN_FV_INV(2, inv_rec_a, !rst_ni || init_due || (phase_q[t] == ShFree) ||
                               (phase_q[t] == ShTaken) ||
                               ((rec.sqid == sqid_q[t]) && (rec.cqid == cqid_q[t]) &&
                                (rec.cid == cid_q[t]) && (rec.dest == dest_q[t]) &&
                                (has_data_q[t] == ((rec.opcode[1:0] == XferHostToCtrl) ||
                                                   (rec.opcode[1:0] == XferCtrlToHost)))))

    // Status held for a completion
    `HN_FV_INV(4, inv_err_a, !rst_ni || init_due || rec_pend || !word.err ||
                               (phase_q[t] == ShFree) || (phase_q[t] == ShTaken) || err_q[t])
    `HN_FV_INV(4, inv_err_pend_a, !rst_ni || !done_pend || (u_trk.s1_ddone_q.done != DoneXferErr) ||
                                    err_q[t])
    `HN_FV_INV(4, inv_held_a, !rst_ni || init_due || (word.state != TagHeld) ||
                                ((word.status == status_q[t]) && (word.dw0 == dw0_q[t])))
    `HN_FV_INV(4, inv_cpl_pend_a, !rst_ni || !cpl_pend ||
                                    ((u_trk.s1_cpl_q.status == status_q[t]) &&
                                     (u_trk.s1_cpl_q.dw0 == dw0_q[t])))

    // Completions waiting
    `HN_FV_INV(4, inv_cpl_n_a, !rst_ni || (cpl_n[t] == '0) ||
                                 ((cpl_n[t] == NumW'(1)) && !init_due && (word.state == TagPosting) &&
                                  (phase_q[t] == ShCompleted)))
  end

  // Entries of the output queues
  for (genvar k = 0; k < QueueDepth; k++) begin : g_slot
    `HN_FV_INV(4, inv_xfer_slot_a, !rst_ni || !xfer_used[k] ||
                                     (xfer_slot[k].req.gen == gen_q[xfer_slot[k].req.tag]))
    `HN_FV_INV(4, inv_done_slot_a, !rst_ni || !done_used[k] ||
                                     ((done_slot[k].done.gen == gen_q[done_slot[k].done.tag]) ?
                                      done_slot[k].counted :
                                      (!done_slot[k].counted &&
                                       (done_slot[k].done.status == DoneAborted))))
    `HN_FV_INV(4, inv_sent_slot_a, !rst_ni || !sent_used[k] ||
                                     (sent_slot[k].gen == gen_q[sent_slot[k].tag]))
    `HN_FV_INV(4, inv_cpl_slot_a, !rst_ni || !cpl_used[k] ||
                                    ((cpl_slot[k].cid == cid_q[cpl_slot[k].tag]) &&
                                     (cpl_slot[k].sqid == sqid_q[cpl_slot[k].tag]) &&
                                     (cpl_slot[k].cqid == cqid_q[cpl_slot[k].tag]) &&
                                     (err_q[cpl_slot[k].tag] ||
                                      ((cpl_slot[k].status == status_q[cpl_slot[k].tag]) &&
                                       (cpl_slot[k].dw0 == dw0_q[cpl_slot[k].tag])))))
  end

`ifdef HN_ENTERPRISE
  // ---------------------------------------------------------------------------
  // PI PART OF THE RECORD
  // ---------------------------------------------------------------------------
  localparam int unsigned BufRoomLeft = BufBytes - DataLength;
  localparam logic [1:0] MdIdle = 2'd0;  // phases of the record read
  localparam logic [1:0] MdRead = 2'd1;
  localparam logic [1:0] MdReady = 2'd3;

  hn_pi_cmd_t pi_mem[NumTags];
  hn_pi_cmd_t pi_word;
  logic data_live_now;
  logic s1_data_live;

  for (genvar t = 0; t < NumTags; t++) begin : g_pi_mem
    assign pi_mem[t] = u_trk.g_pi.u_md.u_pi_ram.g_flops.g_memory.mem_q[t];
  end

  assign pi_word = u_trk.g_pi.u_md.pi_word;
  assign data_live_now = data_live && !clear_i;
  assign s1_data_live = s1_valid && (s1_kind == OpData) && (s1_gen == gen_q[s1_tag]) &&
      !u_trk.s1_abort_q;

  // Every DATA request of the harness is legal in its format, and carries the
  // PI part of its record to the data path
  `HN_FV_INV(6, xfer_pi_a, !rst_ni || !xfer_valid_o || (xfer_o.pi == pi_q[xfer_o.req.tag]))
  `HN_FV_INV(6, md_no_reject_a, !rst_ni || !done_valid_o || (done_o.status != DoneReject))

  for (genvar t = 0; t < NumTags; t++) begin : g_pi_tag
    `HN_FV_INV(6, inv_pi_mem_a, !rst_ni || (phase_q[t] == ShFree) || (phase_q[t] == ShTaken) ||
                                  ((pi_mem[t] == pi_q[t]) && pi_legal(pi_q[t])))
  end

  // The word read for the request on offer, its fields and the block figures
  `HN_FV_INV(6, inv_md_word_a, !rst_ni || !data_live_now ||
                                 (u_trk.g_pi.u_md.phase_q == MdIdle) ||
                                 (pi_word == pi_q[data_i.tag]))
  `HN_FV_INV(6, inv_md_fields_a, !rst_ni || !data_live_now ||
               (u_trk.g_pi.u_md.phase_q == MdIdle) ||
               (u_trk.g_pi.u_md.phase_q == MdRead) ||
               ((u_trk.g_pi.u_md.valid_q == pi_q[data_i.tag].fmt.valid) &&
                (u_trk.g_pi.u_md.ext_q == pi_q[data_i.tag].fmt.ext) &&
                (u_trk.g_pi.u_md.pract_q == pi_q[data_i.tag].pract) &&
                (u_trk.g_pi.u_md.lbads_q == pi_q[data_i.tag].fmt.lbads) &&
                (u_trk.g_pi.u_md.md_units_q == pi_q[data_i.tag].fmt.md_units) &&
                (32'(u_trk.g_pi.u_md.buf_room_q) == BufRoomLeft)))
  `HN_FV_INV(6, inv_md_ready_a, !rst_ni || !data_live_now ||
               (u_trk.g_pi.u_md.phase_q != MdReady) ||
               (!u_trk.g_pi.u_md.unaligned_q && !u_trk.g_pi.u_md.host_over_q &&
                (32'(u_trk.g_pi.u_md.buf_md_units_q) <= 8 * MdUnitMax)))
  `HN_FV_INV(6, inv_md_s1_a, !rst_ni || !s1_data_live ||
                               (!u_trk.g_pi.u_md.range_bad_q && !u_trk.g_pi.u_md.total_bad_q &&
                                (pi_word == pi_q[s1_tag]) && has_data_q[s1_tag]))

  `HN_FV_INV(6, inv_ddone_s1_a, !rst_ni || !s1_valid || (s1_kind != OpDone) ||
                                  (u_trk.s1_ddone_q.done != DoneReject))

  // PI parts of the waiting transfers
  `HN_FV_INV(6, inv_pi_ptr_a, !rst_ni ||
                                ((u_trk.u_out.g_pi.pi_rd_q == u_trk.u_out.u_xfer_fifo.rd_ptr_q) &&
                                 (u_trk.u_out.g_pi.pi_wr_q == u_trk.u_out.u_xfer_fifo.wr_ptr_q)))
  for (genvar k = 0; k < QueueDepth; k++) begin : g_pi_slot
    `HN_FV_INV(6, inv_pi_slot_a, !rst_ni || !xfer_used[k] ||
                                   (u_trk.u_out.g_pi.pi_slot_q[k] == pi_q[xfer_slot[k].req.tag]))
    `HN_FV_INV(6, inv_done_no_reject_a, !rst_ni || !done_used[k] ||
                                          (done_slot[k].done.status != DoneReject))
  end

  `HN_FV_COVER(md_xfer_c, rst_ni && xfer_take && (xfer_o.pi.fmt.md_units != '0))
`endif

  // ---------------------------------------------------------------------------
  // REACHABILITY
  // ---------------------------------------------------------------------------
  // The first cycle with two hand-outs of every tag, found as the failure of
  // the check below by a bounded run of its own
`ifdef HN_FV_TWICE_PROBE
  logic [1:0] handed_q[NumTags];  // hand-outs since rst_ni, counted to two
  logic all_twice;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTags; t++) handed_q[t] <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (((io_take && (32'(io_tag_o.tag) == t)) || (adm_take && (32'(adm_tag_o.tag) == t))) &&
            (handed_q[t] != 2'd2)) begin
          handed_q[t] <= handed_q[t] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    all_twice = 1'b1;
    for (int t = 0; t < NumTags; t++) all_twice = all_twice && (handed_q[t] == 2'd2);
  end

  twice_probe_a: assert property (@(posedge clk_i) !(rst_ni && all_twice));
`endif

  `HN_FV_COVER(all_io_taken_c, rst_ni && (32'(io_used) == NumIoTags))
  `HN_FV_COVER(data_back_c, rst_ni && ddone_take && (ddone_i.done == DoneOk))
  `HN_FV_COVER(stale_data_c, rst_ni && data_take && (data_i.gen != gen_q[data_i.tag]))
  `HN_FV_COVER(freed_c, rst_ni && free_take)
  `HN_FV_COVER(free_held_c, rst_ni && free_valid_i && !free_ready_o && (owed_q[free_tag_i] != '0))

  logic unused_bits;
  assign unused_bits = ^{done_fw, abort_rsp_valid, abort_rsp, active_cmds, evt_valid, evt, fatal};

endmodule
