// Random legal traffic on the command tracker harness, checked by its shadow and assertions.
module tb_hn_fv_trk;
  import hn_pkg::*;
  import hn_trk_pkg::*;
  import hn_fv_pkg::*;

  localparam int unsigned Cycles = 100000;
`ifdef HN_ENTERPRISE
  localparam int unsigned DataLength = 4096;  // whole blocks in every format
`else
  localparam int unsigned DataLength = 4;
`endif

  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [GenW-1:0]   gen;
    logic [ReqIdW-1:0] reqid;
    logic              fw;
  } moving_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic data_abort = 1'b0;

  logic io_tag_valid;
  logic io_tag_ready = 1'b0;
  hn_tag_t io_tag;
  logic adm_tag_valid;
  logic adm_tag_ready = 1'b0;
  hn_tag_t adm_tag;
  logic [TagW:0] io_tags_free;
  logic [TagW:0] adm_tags_free;
  logic rec_valid = 1'b0;
  logic rec_ready;
  hn_trk_wr_t rec = '0;
  logic data_valid = 1'b0;
  logic data_ready;
  hn_data_req_t data = '0;
  logic xfer_valid;
  logic xfer_ready = 1'b0;
  hn_xfer_t xfer;
  logic ddone_valid = 1'b0;
  logic ddone_ready;
  hn_data_done_t ddone = '0;
  logic done_valid;
  logic done_ready = 1'b0;
  hn_be_done_t done;
  logic ftl_valid = 1'b0;
  logic ftl_ready;
  hn_complete_t ftl = '0;
  logic ftl_fw = 1'b0;
  logic qm_valid = 1'b0;
  logic qm_ready;
  hn_complete_t qm = '0;
  logic disp_valid = 1'b0;
  logic disp_ready;
  hn_complete_t disp = '0;
  logic cpl_valid;
  logic cpl_ready = 1'b0;
  hn_cpl_req_t cpl;
  logic free_valid = 1'b0;
  logic free_ready;
  logic [TagW-1:0] free_tag = '0;
  logic abort_valid = 1'b0;
  logic abort_ready;
  hn_abort_req_t abort_req = '0;
  logic evt_ready = 1'b0;
  logic idle;

  always #5 clk = !clk;

  hn_fv_trk u_fv (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .data_abort_i    (data_abort),
      .io_tag_valid_o  (io_tag_valid),
      .io_tag_ready_i  (io_tag_ready),
      .io_tag_o        (io_tag),
      .adm_tag_valid_o (adm_tag_valid),
      .adm_tag_ready_i (adm_tag_ready),
      .adm_tag_o       (adm_tag),
      .io_tags_free_o  (io_tags_free),
      .adm_tags_free_o (adm_tags_free),
      .rec_wr_valid_i  (rec_valid),
      .rec_wr_ready_o  (rec_ready),
      .rec_wr_i        (rec),
      .data_valid_i    (data_valid),
      .data_ready_o    (data_ready),
      .data_i          (data),
      .xfer_valid_o    (xfer_valid),
      .xfer_ready_i    (xfer_ready),
      .xfer_o          (xfer),
      .ddone_valid_i   (ddone_valid),
      .ddone_ready_o   (ddone_ready),
      .ddone_i         (ddone),
      .done_valid_o    (done_valid),
      .done_ready_i    (done_ready),
      .done_o          (done),
      .ftl_cpl_valid_i (ftl_valid),
      .ftl_cpl_ready_o (ftl_ready),
      .ftl_cpl_i       (ftl),
      .ftl_cpl_fw_i    (ftl_fw),
      .qm_cpl_valid_i  (qm_valid),
      .qm_cpl_ready_o  (qm_ready),
      .qm_cpl_i        (qm),
      .disp_cpl_valid_i(disp_valid),
      .disp_cpl_ready_o(disp_ready),
      .disp_cpl_i      (disp),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready),
      .cpl_o           (cpl),
      .free_valid_i    (free_valid),
      .free_ready_o    (free_ready),
      .free_tag_i      (free_tag),
      .abort_valid_i   (abort_valid),
      .abort_ready_o   (abort_ready),
      .abort_i         (abort_req),
      .evt_ready_i     (evt_ready),
      .idle_o          (idle)
  );

  // CHECKER
  hn_fv_phase_e [NumTags-1:0] phases;
  logic [NumTags-1:0][GenW-1:0] gens;
  logic [NumTags-1:0][3:0] opens;
  logic [NumTags-1:0][3:0] oweds;
  logic [NumTags-1:0] errs;
  hn_status_t [NumTags-1:0] statuses;
  logic [NumTags-1:0][31:0] dw0s;
  logic [NumTags-1:0][15:0] cids;
  logic [NumTags-1:0][QidW-1:0] sqids;
  logic [NumTags-1:0][QidW-1:0] cqids;

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      phases[t] = u_fv.phase_q[t];
      gens[t] = u_fv.gen_q[t];
      opens[t] = u_fv.open_q[t];
      oweds[t] = u_fv.owed_q[t];
      errs[t] = u_fv.err_q[t];
      statuses[t] = u_fv.status_q[t];
      dw0s[t] = u_fv.dw0_q[t];
      cids[t] = u_fv.cid_q[t];
      sqids[t] = u_fv.sqid_q[t];
      cqids[t] = u_fv.cqid_q[t];
    end
  end

  localparam int unsigned OfferBound = 3;

  hn_fv_trk_sim #(
      .OfferBound(OfferBound)
  ) u_sva (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .phase_i        (phases),
      .gen_i          (gens),
      .open_i         (opens),
      .owed_i         (oweds),
      .err_i          (errs),
      .status_i       (statuses),
      .dw0_i          (dw0s),
      .cid_i          (cids),
      .sqid_i         (sqids),
      .cqid_i         (cqids),
      .io_tag_valid_i (io_tag_valid),
      .io_tag_i       (io_tag),
      .adm_tag_valid_i(adm_tag_valid),
      .adm_tag_i      (adm_tag),
      .io_free_i      (io_tags_free),
      .adm_free_i     (adm_tags_free),
      .io_used_i      (u_fv.io_used),
      .adm_used_i     (u_fv.adm_used),
      .returning_i    (u_fv.returning),
      .resetting_i    (clear || u_fv.u_trk.init_busy_q),
      .cpl_valid_i    (cpl_valid),
      .cpl_i          (cpl),
      .done_valid_i   (done_valid),
      .done_i         (done),
      .xfer_valid_i   (xfer_valid),
      .xfer_i         (xfer),
      .free_take_i    (free_valid && free_ready),
      .free_tag_i     (free_tag),
      .stale_i        (u_fv.stale_in),
      .state_we_i     (u_fv.u_trk.state_we)
  );

  // TESTBENCH STATE
  hn_tag_t to_record[$];
  logic [TagW-1:0] to_free[$];
  moving_t moving[$];
  int data_left[NumTags];
  logic quiesce;
  int quiet_cycles;
  int reused;
  int data_cpls;
  int stale_sent;
  int clears;
  int held_frees;
  int had_data[NumTags];

  function automatic logic pick_tag(input hn_fv_phase_e want, input hn_dest_e dest_a,
                                    input hn_dest_e dest_b, input logic need_data,
                                    output logic [TagW-1:0] tag);
    int start;
    start = $urandom_range(0, NumTags - 1);
    for (int k = 0; k < NumTags; k++) begin
      int t = (start + k) % NumTags;
      if ((u_fv.phase_q[t] == want) &&
          ((u_fv.dest_q[t] == dest_a) || (u_fv.dest_q[t] == dest_b)) &&
          (need_data ? ((data_left[t] > 0) && (u_fv.open_q[t] < 5)) : (data_left[t] == 0))) begin
        tag = TagW'(t);
        return 1'b1;
      end
    end
    tag = '0;
    return 1'b0;
  endfunction

  function automatic hn_complete_t make_cpl(input logic [TagW-1:0] tag, input logic [GenW-1:0] gen);
    hn_complete_t c = '0;
    c.tag = tag;
    c.gen = gen;
    c.status.sc = 8'($urandom_range(0, 7));
    c.dw0 = 32'($urandom_range(0, 3));
    return c;
  endfunction

  // Admin tag 0 is taken, recorded, completed and its completion taken. The
  // offer stays open for the given number of cycles after tag 0 is seen.
  task automatic post_admin_tag0(input int hold, output hn_tag_t next);
    adm_tag_ready = 1'b1;
    while (!(adm_tag_valid && (adm_tag.tag == '0))) @(negedge clk);
    next = adm_tag;
    repeat (hold) @(negedge clk);
    adm_tag_ready = 1'b0;
    rec = '0;
    rec.tag = next.tag;
    rec.gen = next.gen;
    rec.rec.dest = DestNone;
    rec_valid = 1'b1;
    do @(posedge clk); while (!rec_ready);
    @(negedge clk);
    rec_valid = 1'b0;
    disp = make_cpl(next.tag, next.gen);
    disp_valid = 1'b1;
    do @(posedge clk); while (!disp_ready);
    @(negedge clk);
    disp_valid = 1'b0;
    cpl_ready = 1'b1;
    do @(posedge clk); while (!cpl_valid);
    @(negedge clk);
    cpl_ready = 1'b0;
  endtask

  initial begin
    logic [TagW-1:0] tag;
    logic took_io, took_adm, took_rec, took_data, took_xfer, took_ddone;
    logic took_ftl, took_qm, took_disp, took_cpl, took_free, took_abort;
    logic idle_seen;
    hn_tag_t io_seen, adm_seen;
    hn_xfer_t xfer_seen;
    hn_cpl_req_t cpl_seen;
    hn_tag_t next;
    int pick;
    int init_cycles;
    int offer_cycles;

    for (int t = 0; t < NumTags; t++) begin
      data_left[t] = 0;
      had_data[t] = 0;
    end
    quiesce = 1'b0;
    quiet_cycles = 0;
    reused = 0;
    data_cpls = 0;
    stale_sent = 0;
    clears = 0;
    held_frees = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // RESET BEFORE THE OFFER OF A FREED TAG
    // Both admin tags are taken and tag 0 is freed, and a controller reset
    // comes before tag 0 is offered again. The free admin tag waits through
    // the initializer pass, and an admin tag must be offered within the bound
    // once the pass has ended.
    if ($test$plusargs("OFFER_RESET")) begin
      post_admin_tag0(2, next);
      free_tag = next.tag;
      free_valid = 1'b1;
      data_abort = 1'b1;
      do @(posedge clk); while (!free_ready);
      @(negedge clk);
      free_valid = 1'b0;
      repeat (2) @(negedge clk);
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
      data_abort = 1'b0;
      init_cycles = 0;
      while (u_fv.u_trk.init_busy_q && (init_cycles < 4 * NumTags)) begin
        @(negedge clk);
        init_cycles++;
      end
      offer_cycles = 0;
      while (!adm_tag_valid && (offer_cycles <= OfferBound)) begin
        @(negedge clk);
        offer_cycles++;
      end
      if (u_fv.u_trk.init_busy_q || !adm_tag_valid) begin
        $error("no admin tag offered within %0d cycles of the initializer pass", OfferBound);
      end else begin
        $display("admin tag %0d offered %0d cycles after the initializer pass", adm_tag.tag,
                 offer_cycles);
        $display("PASS");
      end
      $finish;
    end

    // FREE BEHIND A STALE BE_DONE
    // Admin tag 0 is completed and posted, and a DATA request with an older
    // generation of it is taken while be_done is held. The free offered next
    // must wait until that be_done has been taken.
    post_admin_tag0(1, next);
    data = '0;
    data.tag = next.tag;
    data.gen = next.gen - 1'b1;
    data.reqid = ReqIdW'(8'h5A);
    data.total = XferLenW'(4096);
    data.length = XferLenW'(DataLength);
    data_valid = 1'b1;
    do @(posedge clk); while (!data_ready);
    @(negedge clk);
    data_valid = 1'b0;
    stale_sent++;
    free_tag = next.tag;
    free_valid = 1'b1;
    took_free = 1'b0;
    for (int wait_cycle = 0; (wait_cycle < 20) && !took_free; wait_cycle++) begin
      @(posedge clk);
      took_free = free_ready;
      @(negedge clk);
    end
    if (took_free) begin
      free_valid = 1'b0;
      $error("tag %0d freed while the be_done of its stale DATA waits", next.tag);
    end else if (!done_valid || (done.tag != next.tag) || (done.gen != data.gen) ||
                 (done.status != DoneAborted)) begin
      $error("no DoneAborted be_done offered for the stale DATA of tag %0d", next.tag);
    end
    done_ready = 1'b1;
    @(posedge clk);
    @(negedge clk);
    done_ready = 1'b0;
    for (int wait_cycle = 0; (wait_cycle < 10) && !took_free; wait_cycle++) begin
      @(posedge clk);
      took_free = free_ready;
      @(negedge clk);
    end
    if (!took_free) $error("tag %0d not freed after its last be_done was taken", next.tag);
    free_valid = 1'b0;
    held_frees++;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // HANDSHAKES AT THE EDGE
      @(posedge clk);
      took_io = io_tag_valid && io_tag_ready;
      took_adm = adm_tag_valid && adm_tag_ready;
      took_rec = rec_valid && rec_ready;
      took_data = data_valid && data_ready;
      took_xfer = xfer_valid && xfer_ready;
      took_ddone = ddone_valid && ddone_ready;
      took_ftl = ftl_valid && ftl_ready;
      took_qm = qm_valid && qm_ready;
      took_disp = disp_valid && disp_ready;
      took_cpl = cpl_valid && cpl_ready;
      took_free = free_valid && free_ready;
      took_abort = abort_valid && abort_ready;
      io_seen = io_tag;
      adm_seen = adm_tag;
      xfer_seen = xfer;
      cpl_seen = cpl;
      idle_seen = idle;

      @(negedge clk);
      if (clear) begin
        clear = 1'b0;
        data_abort = 1'b0;
        quiesce = 1'b0;
        to_record.delete();
        to_free.delete();
            for (int t = 0; t < NumTags; t++) data_left[t] = 0;
        rec_valid = 1'b0;
        data_valid = 1'b0;
        ftl_valid = 1'b0;
        qm_valid = 1'b0;
        disp_valid = 1'b0;
        free_valid = 1'b0;
        abort_valid = 1'b0;
        continue;
      end

      if (took_io) begin
        to_record.push_back(io_seen);
        if (io_seen.gen != '0) reused++;
      end
      if (took_adm) to_record.push_back(adm_seen);
      if (took_rec) begin
        rec_valid = 1'b0;
        data_left[rec.tag] = ((rec.rec.dest == DestFtl) || (rec.rec.dest == DestMbx)) &&
            (rec.rec.opcode[1:0] != 2'b00) && (rec.rec.opcode[1:0] != 2'b11) ?
            $urandom_range(0, 3) : 0;
        had_data[rec.tag] = data_left[rec.tag];
      end
      if (took_data) begin
        data_valid = 1'b0;
        if (data.gen == u_fv.gen_q[data.tag] && (data_left[data.tag] > 0)) data_left[data.tag]--;
      end
      if (took_xfer) begin
        moving.push_back('{tag: xfer_seen.req.tag, gen: xfer_seen.req.gen,
                           reqid: xfer_seen.req.reqid, fw: xfer_seen.req.fw});
      end
      if (took_ddone) ddone_valid = 1'b0;
      if (took_ftl) ftl_valid = 1'b0;
      if (took_qm) qm_valid = 1'b0;
      if (took_disp) disp_valid = 1'b0;
      if (took_cpl) begin
        to_free.push_back(cpl_seen.tag);
        if (had_data[cpl_seen.tag] > 0) data_cpls++;
      end
      if (took_free) free_valid = 1'b0;
      if (took_abort) abort_valid = 1'b0;

      // RANDOM READIES
      io_tag_ready = ($urandom_range(0, 3) != 0);
      adm_tag_ready = ($urandom_range(0, 3) != 0);
      xfer_ready = ($urandom_range(0, 2) != 0);
      done_ready = ($urandom_range(0, 2) != 0);
      cpl_ready = ($urandom_range(0, 2) != 0);
      evt_ready = ($urandom_range(0, 1) != 0);

      // CONTROLLER RESET
      if (!quiesce && ($urandom_range(0, 1999) == 0)) begin
        quiesce = 1'b1;
        quiet_cycles = 0;
      end
      if (quiesce) begin
        data_abort = 1'b1;
        io_tag_ready = 1'b0;
        adm_tag_ready = 1'b0;
        xfer_ready = 1'b1;
        done_ready = 1'b1;
        cpl_ready = 1'b1;
        evt_ready = 1'b1;
        if (idle_seen && !rec_valid && !data_valid && !ftl_valid && !qm_valid && !disp_valid &&
            !free_valid && !abort_valid && !ddone_valid && (moving.size() == 0)) begin
          quiet_cycles++;
        end else begin
          quiet_cycles = 0;
        end
        if (quiet_cycles >= 3) begin
          clear = 1'b1;
          clears++;
        end
      end

      // DATA PATH RESULTS
      if (!ddone_valid && (moving.size() != 0) && ($urandom_range(0, 1) == 0)) begin
        pick = $urandom_range(0, moving.size() - 1);
        ddone = '0;
        ddone.tag = moving[pick].tag;
        ddone.gen = moving[pick].gen;
        ddone.reqid = moving[pick].reqid;
        ddone.fw = moving[pick].fw;
        ddone.done = ($urandom_range(0, 9) == 0) ? DoneXferErr : DoneOk;
        ddone.status.sc = ScDataXferError;
        ddone_valid = 1'b1;
        moving.delete(pick);
      end
      if (quiesce) continue;

      // RECORDS
      if (!rec_valid && (to_record.size() != 0) && ($urandom_range(0, 1) == 0)) begin
        next = to_record.pop_front();
        rec = '0;
        rec.tag = next.tag;
        rec.gen = next.gen;
        rec.rec.sqid = QidW'($urandom);
        rec.rec.cqid = QidW'($urandom);
        rec.rec.cid = 16'($urandom_range(0, 3));
        rec.rec.opcode = 8'($urandom_range(0, 3));
`ifdef HN_ENTERPRISE
        // A namespace format with metadata on most commands, the tag fields narrow
        if ($urandom_range(0, 3) != 0) begin
          rec.rec.pi.fmt.valid = 1'b1;
          rec.rec.pi.fmt.ext = 1'($urandom);
          rec.rec.pi.fmt.pi_first = 1'($urandom);
          rec.rec.pi.fmt.lbads = 2'($urandom);
          rec.rec.pi.fmt.md_units = MdUnitW'($urandom_range(1, MdUnitMax));
          rec.rec.pi.fmt.pi_type = 2'($urandom);
          if (rec.rec.pi.fmt.pi_type != 2'd0) begin
            rec.rec.pi.prchk = 3'($urandom);
            rec.rec.pi.pract = 1'($urandom);
          end
          rec.rec.pi.ilbrt = 32'($urandom_range(0, 3));
          rec.rec.pi.lbat = 16'($urandom_range(0, 3));
          rec.rec.pi.lbatm = 16'($urandom_range(0, 3));
        end
`endif
        unique case ($urandom_range(0, 5))
          0: rec.rec.dest = DestQm;
          1: rec.rec.dest = DestNone;
          2: rec.rec.dest = DestMbx;
          default: rec.rec.dest = DestFtl;
        endcase
        rec_valid = 1'b1;
      end

      // DATA REQUESTS
      if (!data_valid && ($urandom_range(0, 1) == 0)) begin
        data = '0;
        data.total = XferLenW'(4096);
        data.length = XferLenW'(DataLength);
        data.reqid = ReqIdW'($urandom);
        if ($urandom_range(0, 19) == 0) begin
          data.tag = TagW'($urandom);
          data.gen = u_fv.gen_q[data.tag] - 4'($urandom_range(1, 3));
          data.fw = 1'($urandom);
          data_valid = 1'b1;
          stale_sent++;
        end else if (pick_tag(ShRecorded, DestFtl, DestMbx, 1'b1, tag)) begin
          data.tag = tag;
          data.gen = u_fv.gen_q[tag];
          data.fw = (u_fv.dest_q[tag] == DestMbx);
          data_valid = 1'b1;
        end
      end

      // COMPLETIONS FROM THE FTL, FIRMWARE, ADMIN ENGINE AND DISPATCH
      if (!ftl_valid && ($urandom_range(0, 1) == 0)) begin
        if ($urandom_range(0, 19) == 0) begin
          tag = TagW'($urandom);
          ftl = make_cpl(tag, u_fv.gen_q[tag] - 4'($urandom_range(1, 3)));
          ftl_fw = 1'($urandom);
          ftl_valid = 1'b1;
          stale_sent++;
        end else if (pick_tag(ShRecorded, DestFtl, DestMbx, 1'b0, tag) &&
                     !(data_valid && (data.tag == tag))) begin
          ftl = make_cpl(tag, u_fv.gen_q[tag]);
          ftl_fw = (u_fv.dest_q[tag] == DestMbx);
          ftl_valid = 1'b1;
        end
      end
      if (!qm_valid && pick_tag(ShRecorded, DestQm, DestQm, 1'b0, tag)) begin
        qm = make_cpl(tag, u_fv.gen_q[tag]);
        qm_valid = 1'b1;
      end
      if (!disp_valid && pick_tag(ShRecorded, DestNone, DestNone, 1'b0, tag)) begin
        disp = make_cpl(tag, u_fv.gen_q[tag]);
        disp_valid = 1'b1;
      end

      // FREES
      if (!free_valid && (to_free.size() != 0) && ($urandom_range(0, 1) == 0)) begin
        free_tag = to_free.pop_front();
        free_valid = 1'b1;
        if (u_fv.owed_q[free_tag] != '0) held_frees++;
      end

      // ABORT LOOKUPS
      if (!abort_valid && ($urandom_range(0, 49) == 0)) begin
        abort_req.sqid = QidW'($urandom);
        abort_req.cid = 16'($urandom_range(0, 3));
        abort_valid = 1'b1;
      end
    end

    $display("tags reused %0d, completions after data %0d, stale requests %0d, resets %0d",
             reused, data_cpls, stale_sent, clears);
    $display("frees offered while a be_done of the tag was owed %0d", held_frees);
    if ((reused == 0) || (data_cpls == 0) || (stale_sent == 0) || (clears == 0) ||
        (held_frees < 2)) begin
      $error("stimulus missed a case");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
