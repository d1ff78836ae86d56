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
    output logic          hint_valid_o,
    output hn_xfer_t      hint_o,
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
  localparam int unsigned PiW = $bits(hn_pi_cmd_t);
  localparam int unsigned RecBaseW = RecW - PiW;  // the record without its PI part
  localparam int unsigned StateW = $bits(hn_trk_tag_t);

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
  logic uncounted;
  logic sent_valid;
  logic sent_pop;
  hn_tag_t sent_tag;

  hn_trk_out u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (ctrl_i.clear),
      .abort_i         (ctrl_i.data_abort),
      .held_xfer_i     (s1_xfer),
      .held_done_i     (s1_done),
      .held_cpl_i      (s1_cpl),
      .held_evt_i      (s1_evt),
      .xfer_room_o     (xfer_room),
      .done_room_o     (done_room),
      .cpl_room_o      (cpl_room),
      .evt_room_o      (evt_room),
      .empty_o         (out_empty),
      .uncounted_o     (uncounted),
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
  logic data_checked;  // the DATA request on offer may enter

  hn_trk_admit u_admit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_busy_i     (init_busy_q),
      .init_tag_i      (init_tag_q),
      .clear_i         (ctrl_i.clear),
      .abort_i         (ctrl_i.data_abort),
      .mark_pending_i  (mark_pending_q),
      .mark_tag_i      (mark_tag_q),
      .sent_valid_i    (sent_valid),
      .sent_tag_i      (sent_tag),
      .xfer_room_i     (xfer_room),
      .done_room_i     (done_room),
      .cpl_room_i      (cpl_room),
      .evt_room_i      (evt_room),
      .abort_busy_i    (abort_busy),
      .uncounted_i     (uncounted),
      .data_held_i     (s1_xfer),
      .rec_wr_valid_i  (rec_wr_valid_i),
      .rec_wr_ready_o  (rec_wr_ready_o),
      .rec_wr_i        (rec_wr_i),
      .free_valid_i    (free_valid_i),
      .free_ready_o    (free_ready_o),
      .free_tag_i      (free_tag_i),
      .ddone_valid_i   (ddone_valid_i),
      .ddone_ready_o   (ddone_ready_o),
      .ddone_i         (ddone_i),
      .disp_cpl_valid_i(disp_cpl_valid_i),
      .disp_cpl_ready_o(disp_cpl_ready_o),
      .disp_cpl_i      (disp_cpl_i),
      .qm_cpl_valid_i  (qm_cpl_valid_i),
      .qm_cpl_ready_o  (qm_cpl_ready_o),
      .qm_cpl_i        (qm_cpl_i),
      .ftl_cpl_valid_i (ftl_cpl_valid_i),
      .ftl_cpl_ready_o (ftl_cpl_ready_o),
      .ftl_cpl_i       (ftl_cpl_i),
      .data_valid_i    (data_valid_i && data_checked),
      .data_ready_o    (data_ready_o),
      .data_i          (data_i),
      .abort_valid_i   (abort_valid_i),
      .abort_ready_o   (abort_ready_o),
      .admit_o         (admit),
      .kind_o          (admit_kind),
      .tag_o           (admit_tag),
      .gen_o           (admit_gen),
      .cpl_o           (admit_cpl),
      .sent_pop_o      (sent_pop)
  );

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
  logic [RecBaseW-1:0] rec_base_rdata;
  hn_pi_cmd_t pi_rdata;

  assign rec_we = admit && (admit_kind == OpRecord);

  hn_ram_1r1w #(
      .Words(NumTags),
      .Width(RecBaseW),
      .Lanes(1)
  ) u_rec_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (rec_we),
      .waddr_i(rec_wr_i.tag),
      .wdata_i(rec_wr_i.rec[RecW-1:PiW]),
      .wmask_i(1'b1),
      .re_i   (admit && !rec_we && (admit_kind != OpInit) && (admit_kind != OpAbortLook)),
      .raddr_i(admit_tag),
      .rdata_o(rec_base_rdata)
  );

  // PI PART OF THE RECORD
  // Only DATA requests use it. It is read for the request on offer, before it is
  // admitted, so that its block checks are ready when it enters.
  logic md_range_bad;
  logic md_total_bad;

  if (PiEn) begin : g_pi
    hn_trk_md u_md (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (ctrl_i.clear),
        .data_valid_i(data_valid_i),
        .data_i      (data_i),
        .data_take_i (data_valid_i && data_ready_o),
        .rec_we_i    (rec_we),
        .rec_tag_i   (rec_wr_i.tag),
        .rec_pi_i    (rec_wr_i.rec.pi),
        .pi_o        (pi_rdata),
        .checked_o   (data_checked),
        .range_bad_o (md_range_bad),
        .total_bad_o (md_total_bad)
    );
  end else begin : g_no_pi
    assign pi_rdata = '0;
    assign data_checked = 1'b1;
    assign md_range_bad = 1'b0;
    assign md_total_bad = 1'b0;

    logic unused_pi;
    assign unused_pi = ^rec_wr_i.rec.pi;
  end

  assign rec_rdata = hn_trk_rec_t'({rec_base_rdata, pi_rdata});

  // ---------------------------------------------------------------------------
  // LIST HINT
  // ---------------------------------------------------------------------------
  // A PRP Read or Write for the FTL is offered to the PRP engine as its record is
  // written, ahead of be_cmd, so that its list can be read before the first DATA
  // request. The hint counts NLB + 1 blocks of the resolved LBA data size, or of
  // 512 bytes without a format, which never exceeds the bytes the command moves.
  // Transfers past 256 KiB get no hint, because their DATA requests are refused.
  // The fields are taken in every cycle and the valid flag only with the record.
  logic hint_kind;
  logic hint_fits;
  logic [1:0] hint_lbads;
  logic [XferLenW-1:0] hint_total;
  logic hint_valid_q;
  hn_xfer_t hint_d;
  hn_xfer_t hint_q;

  always_comb begin
    hint_lbads = (PiEn && rec_wr_i.rec.pi.fmt.valid) ? rec_wr_i.rec.pi.fmt.lbads : 2'd0;
    hint_kind = (rec_wr_i.rec.dest == DestFtl) && (rec_wr_i.rec.psdt == PsdtPrp) &&
        ((rec_wr_i.rec.opcode == NvmWrite) || (rec_wr_i.rec.opcode == NvmRead));
    hint_fits = ((rec_wr_i.nlb >> (5'd9 - 5'(hint_lbads))) == '0);
    hint_total = XferLenW'({10'(rec_wr_i.nlb[8:0]) + 10'd1, 9'd0} << hint_lbads);

    hint_d = '0;
    hint_d.req.tag = rec_wr_i.tag;
    hint_d.req.gen = rec_wr_i.gen;
    hint_d.req.total = hint_total;
    hint_d.req.length = hint_total;
    hint_d.to_host = (rec_wr_i.rec.opcode[1:0] == XferCtrlToHost);
    hint_d.psdt = rec_wr_i.rec.psdt;
    hint_d.dptr1 = rec_wr_i.rec.dptr1;
    hint_d.dptr2 = rec_wr_i.rec.dptr2;
    hint_d.pi = PiEn ? rec_wr_i.rec.pi : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_valid_q <= 1'b0;
      hint_q <= '0;
    end else begin
      hint_valid_q <= rec_we && hint_kind && hint_fits && !ctrl_i.clear;
      hint_q <= hint_d;
    end
  end

  assign hint_valid_o = hint_valid_q;
  assign hint_o = hint_q;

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

  logic active_inc;
  logic active_dec;
  logic free_push;
  hn_tag_t free_d;
  logic mark_set;
  logic rsp_valid;
  hn_abort_rsp_t rsp_d;
  logic violation;

  hn_trk_update u_update (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (s1_valid_q),
      .kind_i          (s1_kind_q),
      .tag_i           (s1_tag_q),
      .gen_i           (s1_gen_q),
      .data_i          (s1_data_q),
      .data_end_i      (s1_end_q),
      .cpl_i           (s1_cpl_q),
      .fw_i            (s1_fw_q),
      .counted_i       (s1_counted_q),
      .buf_over_i      (s1_buf_over_q),
      .md_range_bad_i  (md_range_bad),
      .md_total_bad_i  (md_total_bad),
      .abort_i         (s1_abort_q),
      .first_i         (s1_first_q),
      .ddone_i         (s1_ddone_q),
      .key_i           (s1_key_q),
      .state_i         (state_cur),
      .rec_i           (rec_rdata),
      .index_hit_i     (index_hit),
      .index_room_i    (index_room),
      .index_room_way_i(index_room_way),
      .state_we_o      (state_we),
      .state_wdata_o   (state_wdata),
      .xfer_push_o     (xfer_push),
      .xfer_o          (xfer_d),
      .done_push_o     (done_push),
      .done_o          (done_d),
      .done_fw_o       (done_fw_d),
      .done_counted_o  (done_counted),
      .cpl_push_o      (cpl_push),
      .cpl_o           (cpl_d),
      .evt_push_o      (evt_push),
      .evt_o           (evt_d),
      .active_inc_o    (active_inc),
      .active_dec_o    (active_dec),
      .free_push_o     (free_push),
      .free_o          (free_d),
      .index_insert_o  (index_insert),
      .index_remove_o  (index_remove),
      .index_wipe_o    (index_wipe),
      .mark_set_o      (mark_set),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp_d),
      .violation_o     (violation)
  );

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
  assign unused_bits = ^ctrl_i;
  assign abort_rsp_valid_o = rsp_valid_q;
  assign abort_rsp_o = rsp_q;
  assign fatal_o = fatal_q;
  assign idle_o = !init_busy_q && !s1_valid_q && !mark_pending_q && out_empty;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(active_no_underflow_a, active_dec |-> (active_q != '0))
  `HN_ASSERT(active_in_range_a, active_q <= (TagW + 1)'(NumTags))

  // No completion of a tag leaves while a be_done of its current generation
  // is owed: sent to the PRP engine, answered at once, or waiting in the queue.
`ifndef SYNTHESIS
  logic [CountW-1:0] owed_q[NumTags];
  logic [GenW-1:0] owed_gen_q[NumTags];
  logic owed_inc;
  logic owed_dec;

  assign owed_inc = s1_valid_q && (s1_kind_q == OpData) && (s1_gen_q == state_cur.gen) &&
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
  `HN_ASSERT(hint_total_in_range_a, hint_valid_o |-> (32'(hint_o.req.total) <= MaxXferBytes))
  `HN_COVER(hint_c, hint_valid_o)
  `HN_COVER(data_gate_cover_c, cpl_push && s1_valid_q && (s1_kind_q == OpDone))
  `HN_COVER(abort_found_cover_c, rsp_valid && rsp_d.found)

endmodule
