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

  localparam int unsigned OpenW = 4;
  localparam int unsigned WaitW = 5;
  localparam int unsigned OfferBound = NumTags + 2;  // initializer pass and free-list read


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

  always_ff @(posedge clk_i) first_q <= 1'b0;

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

  // Cycles a free tag of each stream has waited for its offer
  logic [WaitW-1:0] adm_wait_q;
  logic [WaitW-1:0] io_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  `HN_FV_ASSUME(reset_first_m, !first_q || !rst_ni)
  `HN_FV_ASSUME(reset_once_m, first_q || !$past(rst_ni) || rst_ni)

  // Controller reset comes from an idle tracker with data aborts already raised
  `HN_FV_ASSUME(clear_idle_m, !clear_i || (!first_q && $past(idle_o) && $past(data_abort_i) &&
                                           !$past(clear_i) && $past(moving_none) && moving_none))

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
                                               (data_i.length == XferLenW'(4)) &&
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

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Exclusive ownership, on the right stream
  `HN_FV_ASSERT(io_tag_owned_a, !rst_ni || !io_tag_valid_o || ((phase_q[io_tag_o.tag] == ShFree) &&
                                                               (32'(io_tag_o.tag) >= NumAdminTags)))
  `HN_FV_ASSERT(adm_tag_owned_a, !rst_ni || !adm_tag_valid_o ||
                                 ((phase_q[adm_tag_o.tag] == ShFree) &&
                                  (32'(adm_tag_o.tag) < NumAdminTags)))

  // Generations advance at a free and at a controller reset only
  `HN_FV_ASSERT(io_tag_gen_a, !rst_ni || !io_tag_valid_o || (io_tag_o.gen == gen_q[io_tag_o.tag]))
  `HN_FV_ASSERT(adm_tag_gen_a, !rst_ni || !adm_tag_valid_o ||
                               (adm_tag_o.gen == gen_q[adm_tag_o.tag]))

  // Free count plus tags in use is the tag count, exactly once nothing is returning
  `HN_FV_ASSERT(adm_count_bound_a, !rst_ni ||
                                   (32'(adm_tags_free_o) + 32'(adm_used) <= NumAdminTags))
  `HN_FV_ASSERT(io_count_bound_a, !rst_ni || (32'(io_tags_free_o) + 32'(io_used) <= NumIoTags))
  `HN_FV_ASSERT(adm_count_exact_a, !rst_ni || returning ||
                                   (32'(adm_tags_free_o) + 32'(adm_used) == NumAdminTags))
  `HN_FV_ASSERT(io_count_exact_a, !rst_ni || returning ||
                                  (32'(io_tags_free_o) + 32'(io_used) == NumIoTags))

  // A completion leaves once per COMPLETE, after every be_done of its tag
  `HN_FV_ASSERT(cpl_data_done_a, !rst_ni || !cpl_valid_o || (open_q[cpl_o.tag] == '0))
  `HN_FV_ASSERT(cpl_once_a, !rst_ni || !cpl_valid_o || (phase_q[cpl_o.tag] == ShCompleted))
  `HN_FV_ASSERT(cpl_ids_a, !rst_ni || !cpl_valid_o || ((cpl_o.cid == cid_q[cpl_o.tag]) &&
                                                      (cpl_o.sqid == sqid_q[cpl_o.tag]) &&
                                                      (cpl_o.cqid == cqid_q[cpl_o.tag])))
  `HN_FV_ASSERT(cpl_status_a, !rst_ni || !cpl_valid_o || err_q[cpl_o.tag] ||
                              ((cpl_o.status == status_q[cpl_o.tag]) &&
                               (cpl_o.dw0 == dw0_q[cpl_o.tag])))

  // Stale requests change no tag state and move no data
  `HN_FV_ASSERT(stale_no_write_a, !rst_ni || !stale_q || !u_trk.state_we)
  `HN_FV_ASSERT(stale_done_a, !rst_ni || !done_valid_o || (done_o.gen == gen_q[done_o.tag]) ||
                              (done_o.status == DoneAborted))
  `HN_FV_ASSERT(xfer_live_a, !rst_ni || !xfer_valid_o ||
                             ((xfer_o.req.gen == gen_q[xfer_o.req.tag]) &&
                              (phase_q[xfer_o.req.tag] == ShRecorded ||
                               phase_q[xfer_o.req.tag] == ShCompleted)))

  // Progress of the free lists
  `HN_FV_ASSERT(adm_offer_bound_a, !rst_ni || (32'(adm_wait_q) < OfferBound) ||
                                   (32'(adm_used) == NumAdminTags) || adm_tag_valid_o)
  `HN_FV_ASSERT(io_offer_bound_a, !rst_ni || (32'(io_wait_q) < OfferBound) ||
                                  (32'(io_used) == NumIoTags) || io_tag_valid_o)

  // ---------------------------------------------------------------------------
  // REACHABILITY
  // ---------------------------------------------------------------------------
  `HN_FV_COVER(all_io_taken_c, rst_ni && (32'(io_used) == NumIoTags))
  `HN_FV_COVER(data_back_c, rst_ni && ddone_take && (ddone_i.done == DoneOk))
  `HN_FV_COVER(stale_data_c, rst_ni && data_take && (data_i.gen != gen_q[data_i.tag]))
  `HN_FV_COVER(freed_c, rst_ni && free_take)

  logic unused_bits;
  assign unused_bits = ^{done_fw, abort_rsp_valid, abort_rsp, active_cmds, evt_valid, evt, fatal};

endmodule
