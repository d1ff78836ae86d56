// Self-checking testbench of the command tracker.
module tb_hn_trk;
  import hn_pkg::*;

  localparam int unsigned Ways = 4;
  localparam int unsigned Sets = (2 * NumTags) / Ways;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned MaxLive = 64;
  localparam int unsigned Watchdog = 400000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  hn_ctrl_t ctrl;

  logic io_tag_valid;
  logic io_tag_ready;
  hn_tag_t io_tag;
  logic adm_tag_valid;
  logic adm_tag_ready;
  hn_tag_t adm_tag;
  logic [TagW:0] io_tags_free;
  logic [TagW:0] adm_tags_free;
  logic rec_valid;
  logic rec_ready;
  hn_trk_wr_t rec;
  logic data_valid;
  logic data_ready;
  hn_data_req_t data;
  logic xfer_valid;
  logic xfer_ready;
  hn_xfer_t xfer;
  logic hint_valid;
  hn_xfer_t hint;
  logic ddone_valid;
  logic ddone_ready;
  hn_data_done_t ddone;
  logic done_valid;
  logic done_ready;
  hn_be_done_t done;
  logic done_fw;
  logic ftl_cpl_valid;
  logic ftl_cpl_ready;
  hn_complete_t ftl_cpl;
  logic ftl_cpl_fw;
  logic qm_cpl_valid;
  logic qm_cpl_ready;
  hn_complete_t qm_cpl;
  logic disp_cpl_valid;
  logic disp_cpl_ready;
  hn_complete_t disp_cpl;
  logic cpl_valid;
  logic cpl_ready;
  hn_cpl_req_t cpl;
  logic free_valid;
  logic free_ready;
  logic [TagW-1:0] free_tag;
  logic abort_valid;
  logic abort_ready;
  hn_abort_req_t abort_req;
  logic abort_rsp_valid;
  hn_abort_rsp_t abort_rsp;
  logic [TagW:0] active_cmds;
  logic evt_valid;
  logic evt_ready;
  hn_event_t evt;
  logic fatal;
  logic idle;

  hn_trk dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .io_tag_valid_o   (io_tag_valid),
      .io_tag_ready_i   (io_tag_ready),
      .io_tag_o         (io_tag),
      .adm_tag_valid_o  (adm_tag_valid),
      .adm_tag_ready_i  (adm_tag_ready),
      .adm_tag_o        (adm_tag),
      .io_tags_free_o   (io_tags_free),
      .adm_tags_free_o  (adm_tags_free),
      .rec_wr_valid_i   (rec_valid),
      .rec_wr_ready_o   (rec_ready),
      .rec_wr_i         (rec),
      .data_valid_i     (data_valid),
      .data_ready_o     (data_ready),
      .data_i           (data),
      .xfer_valid_o     (xfer_valid),
      .xfer_ready_i     (xfer_ready),
      .xfer_o           (xfer),
      .hint_valid_o     (hint_valid),
      .hint_o           (hint),
      .ddone_valid_i    (ddone_valid),
      .ddone_ready_o    (ddone_ready),
      .ddone_i          (ddone),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done),
      .done_fw_o        (done_fw),
      .ftl_cpl_valid_i  (ftl_cpl_valid),
      .ftl_cpl_ready_o  (ftl_cpl_ready),
      .ftl_cpl_i        (ftl_cpl),
      .ftl_cpl_fw_i     (ftl_cpl_fw),
      .qm_cpl_valid_i   (qm_cpl_valid),
      .qm_cpl_ready_o   (qm_cpl_ready),
      .qm_cpl_i         (qm_cpl),
      .disp_cpl_valid_i (disp_cpl_valid),
      .disp_cpl_ready_o (disp_cpl_ready),
      .disp_cpl_i       (disp_cpl),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (cpl_ready),
      .cpl_o            (cpl),
      .free_valid_i     (free_valid),
      .free_ready_o     (free_ready),
      .free_tag_i       (free_tag),
      .abort_valid_i    (abort_valid),
      .abort_ready_o    (abort_ready),
      .abort_i          (abort_req),
      .abort_rsp_valid_o(abort_rsp_valid),
      .abort_rsp_o      (abort_rsp),
      .active_cmds_o    (active_cmds),
      .evt_valid_o      (evt_valid),
      .evt_ready_i      (evt_ready),
      .evt_o            (evt),
      .fatal_o          (fatal),
      .idle_o           (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  typedef enum int {
    MFree,
    MTaken,
    MActive,
    MHeld,
    MPosting
  } mstate_e;

  typedef struct packed {
    hn_be_done_t done;
    logic        fw;
    logic        counted;  // holds a data count until it is taken
  } done_exp_t;

  mstate_e m_state[NumTags];
  logic [GenW-1:0] m_gen[NumTags];
  hn_trk_rec_t m_rec[NumTags];
  int m_out[NumTags];
  bit m_err[NumTags];
  hn_status_t m_err_status[NumTags];
  bit m_total_valid[NumTags];
  int m_total[NumTags];
  hn_status_t m_status[NumTags];
  hn_status_t m_cpl_status[NumTags];  // status of the last completion expected
  logic [31:0] m_dw0[NumTags];
  logic [31:0] m_dw1[NumTags];
  bit m_indexed[NumTags];
  int m_plan_total[NumTags];
  int m_planned[NumTags];
  int m_issued[NumTags];
  int set_fill[Sets];
  int key_tag[int];
  int m_active;
  int m_active_d1;  // model count one and two cycles back
  int m_active_d2;
  int active_skip;
  int cid_next[NumQueues];

  hn_xfer_t exp_xfer[$];
  done_exp_t exp_done[$];
  hn_cpl_req_t exp_cpl[int];  // by tag, posting order between tags is free
  hn_event_t exp_evt[$];
  hn_abort_rsp_t exp_rsp[$];
  int exp_fatal;
  int seen_fatal;
  int errors;

  int taken[$];
  int live[$];
  hn_data_done_t prp_pend[$];
  int posted[$];

  // counters for the summary
  int n_xfer;
  int n_done;
  int n_cpl;
  int n_evt;
  int n_abort_found;
  int n_abort;
  int n_gate;
  int n_reason[8];
  int n_md_moved;  // transfers of commands with metadata
  int n_pi_err;  // PI check failures returned by the data path
  int n_nvme;  // be_done with a nonzero NVMe status
  int n_race;  // records taken while a DATA request of their tag waited
  bit manual_on;  // the directed cases drive the tag takers

  // stimulus switches
  int data_offer_tag;  // tag of the DATA offer not yet taken
  int cpl_offer_tag;
  bit take_on;
  bit ftl_on;
  bit inject_on;
  bit abort_on;
  int live_limit;  // live and taken tags the tag takers stop at
  bit none_free_check;  // no tag may be offered while the model has none free
  int abort_eval;
  hn_abort_req_t abort_key;

  function automatic int set_of(input logic [QidW-1:0] sqid, input logic [15:0] cid);
    logic [QidW+15:0] key;
    int set;
    key = {sqid, cid};
    set = 0;
    for (int i = 0; i < QidW + 16; i++) begin
      if (key[i]) set = set ^ (1 << (i % SetBits));
    end
    return set;
  endfunction

  function automatic int key_of(input logic [QidW-1:0] sqid, input logic [15:0] cid);
    return (int'(sqid) << 16) | int'(cid);
  endfunction

  function automatic bit in_use(input int t);
    return (m_state[t] == MActive) || (m_state[t] == MHeld) || (m_state[t] == MPosting);
  endfunction

  function automatic hn_status_t err_final(input int t, input hn_status_t status);
    hn_status_t s;
    s = status;
    if (m_err[t]) begin
      s = m_err_status[t];
      s.dnr = 1'b1;
    end
    return s;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("tb_hn_trk: %s", msg);
  endtask

  function automatic logic [31:0] evt_arg(input int reason, input logic [GenW-1:0] gen,
                                          input bit is_cpl, input bit fw, input int tag);
    logic [31:0] arg;
    arg = '0;
    arg[15:0] = 16'(tag);
    arg[19:16] = gen;
    arg[20] = is_cpl;
    arg[22] = fw;
    arg[27:24] = 4'(reason);
    return arg;
  endfunction

  task automatic expect_evt(input hn_evt_code_e code, input logic [31:0] arg);
    hn_event_t e;
    e.code = code;
    e.arg  = arg;
    e.fn   = '0;
    exp_evt.push_back(e);
  endtask

  task automatic expect_cpl(input int t, input hn_status_t status, input logic [31:0] dw0,
                            input logic [31:0] dw1);
    hn_cpl_req_t c;
    c.tag = TagW'(t);
    c.sqid = m_rec[t].sqid;
    c.cqid = m_rec[t].cqid;
    c.cid = m_rec[t].cid;
    c.status = err_final(t, status);
    c.dw0 = m_err[t] ? '0 : dw0;
    c.dw1 = m_err[t] ? '0 : dw1;
    c.counted = (m_rec[t].dest == DestFtl) || (m_rec[t].dest == DestQm);
    if (exp_cpl.exists(t)) fail($sformatf("second completion expected for tag %0d", t));
    exp_cpl[t] = c;
    m_cpl_status[t] = c.status;
    m_state[t] = MPosting;
  endtask

  task automatic model_reset(input bit advance);
    for (int t = 0; t < NumTags; t++) begin
      m_state[t] = MFree;
      m_gen[t] = advance ? m_gen[t] + 1'b1 : '0;
      m_out[t] = 0;
      m_indexed[t] = 0;
    end
    for (int s = 0; s < Sets; s++) set_fill[s] = 0;
    key_tag.delete();
    m_active = 0;
    exp_cpl.delete();
    taken.delete();
    live.delete();
    posted.delete();
    exp_rsp.delete();
    abort_eval = 0;
    if (!advance) begin
      exp_xfer.delete();
      exp_done.delete();
      exp_evt.delete();
      prp_pend.delete();
    end
  endtask

  // METADATA RULES
  // D = 512 << LBADS and M = 8 x MS. A command has metadata when its format is
  // valid with MS not 0, and moves it unless PRACT is set with M = 8.
  function automatic bit has_md(input hn_pi_cmd_t pi);
    return PiEn && pi.fmt.valid && (pi.fmt.md_units != 0);
  endfunction

  function automatic int blk_data(input hn_pi_cmd_t pi);
    return 512 << pi.fmt.lbads;
  endfunction

  function automatic int blk_md(input hn_pi_cmd_t pi);
    return 8 * int'(pi.fmt.md_units);
  endfunction

  function automatic bit md_moved(input hn_pi_cmd_t pi);
    return !(pi.pract && (blk_md(pi) == 8));
  endfunction

  // host bytes of x data bytes, and buffer bytes of a request of x data bytes
  function automatic int host_bytes(input hn_pi_cmd_t pi, input int x);
    if (has_md(pi) && pi.fmt.ext && md_moved(pi))
      return (x / blk_data(pi)) * (blk_data(pi) + blk_md(pi));
    return x;
  endfunction

  function automatic int buf_bytes(input hn_pi_cmd_t pi, input int x);
    if (has_md(pi)) return (x / blk_data(pi)) * (blk_data(pi) + blk_md(pi));
    return x;
  endfunction

  // Protocol violation cause of a DATA request with the current generation, 0 for none
  function automatic int data_reason(input int t, input hn_data_req_t d);
    hn_dest_e holder;
    hn_pi_cmd_t pi;
    bit whole;
    holder = d.fw ? DestMbx : DestFtl;
    pi = m_rec[t].pi;
    whole = !has_md(pi) ||
        ((int'(d.total) % blk_data(pi) == 0) && (int'(d.offset) % blk_data(pi) == 0) &&
         (int'(d.length) % blk_data(pi) == 0));
    if (!in_use(t) || (m_rec[t].dest != holder)) return 1;
    if (m_state[t] != MActive) return 2;
    if ((d.length == 0) || (d.length % 4 != 0) || (d.offset % 4 != 0) || (d.buf_addr % 4 != 0) ||
        (int'(d.offset) + int'(d.length) > int'(d.total)) ||
        (int'(d.buf_addr) + int'(d.length) > BufBytes) || !whole ||
        (int'(d.buf_addr) + buf_bytes(
            pi, int'(d.length)
        ) > BufBytes))
      return 4;
    if ((d.total > MaxXferBytes) || (m_total_valid[t] && (m_total[t] != int'(d.total))) ||
        (host_bytes(
            pi, int'(d.total)
        ) > MaxXferBytes))
      return 5;
    if ((m_rec[t].opcode[1:0] == 2'b00) || (m_rec[t].opcode[1:0] == 2'b11)) return 6;
    return 0;
  endfunction

  // Outcome of the last DATA request accepted, for the directed cases
  int last_reason;
  bit last_moved;
  hn_done_e last_done;

  // A DATA request as the tracker must judge it when it is accepted
  task automatic model_data(input hn_data_req_t d);
    int t;
    int reason;
    done_exp_t de;
    hn_xfer_t x;
    t = int'(d.tag);
    de = '0;
    de.done.tag = d.tag;
    de.done.gen = d.gen;
    de.done.reqid = d.reqid;
    de.fw = d.fw;
    reason = 0;
    last_moved = 0;
    // Every be_done of a tag not yet posted holds its COMPLETE, also one
    // answered at once without a transfer.
    de.counted = (d.gen == m_gen[t]) && ((m_state[t] == MActive) || (m_state[t] == MHeld));
    if (de.counted) m_out[t]++;
    if (ctrl.data_abort) begin
      de.done.status = DoneAborted;
    end else if (d.gen != m_gen[t]) begin
      de.done.status = DoneAborted;
      expect_evt(EvtStaleGen, evt_arg(0, d.gen, 0, d.fw, t));
    end else begin
      reason = data_reason(t, d);
      if (reason != 0) begin
        n_reason[reason]++;
        de.done.status = DoneReject;
        expect_evt(EvtProtocol, evt_arg(reason, d.gen, 0, d.fw, t));
        exp_fatal++;
      end else if (m_err[t]) begin
        // refused without a host access, with the status recorded for the tag
        de.done.status = DoneXferErr;
        if (PiEn) de.done.nvme_status = m_err_status[t];
      end else begin
        x = '0;
        x.req = d;
        x.to_host = (m_rec[t].opcode[1:0] == XferCtrlToHost);
        x.psdt = m_rec[t].psdt;
        x.dptr1 = m_rec[t].dptr1;
        x.dptr2 = m_rec[t].dptr2;
        x.pi = PiEn ? m_rec[t].pi : '0;
        x.mark = '0;
        exp_xfer.push_back(x);
        m_total_valid[t] = 1;
        m_total[t] = int'(d.total);
        if (has_md(m_rec[t].pi)) n_md_moved++;
        last_reason = 0;
        last_moved  = 1;
        last_done   = DoneOk;
        return;
      end
    end
    last_reason = reason;
    last_done   = de.done.status;
    exp_done.push_back(de);
  endtask

  task automatic model_complete(input hn_complete_t c, input bit fw, input int src);
    int t;
    hn_dest_e holder;
    t = int'(c.tag);
    holder = fw ? DestMbx : DestFtl;
    if (src == 0) begin
      if (ctrl.data_abort) return;
      if (c.gen != m_gen[t]) begin
        expect_evt(EvtStaleGen, evt_arg(0, c.gen, 1, fw, t));
        return;
      end
      if (!in_use(t) || (m_rec[t].dest != holder)) begin
        expect_evt(EvtProtocol, evt_arg(1, c.gen, 1, fw, t));
        exp_fatal++;
        return;
      end
      if (m_state[t] != MActive) begin
        expect_evt(EvtProtocol, evt_arg(3, c.gen, 1, fw, t));
        exp_fatal++;
        return;
      end
    end else begin
      if ((c.gen != m_gen[t]) || (m_state[t] != MActive)) return;
    end
    if (m_out[t] == 0) begin
      expect_cpl(t, c.status, c.dw0, c.dw1);
    end else begin
      m_state[t] = MHeld;
      m_status[t] = c.status;
      m_dw0[t] = c.dw0;
      m_dw1[t] = c.dw1;
    end
  endtask

  task automatic model_ddone(input hn_data_done_t d);
    done_exp_t de;
    int t;
    t = int'(d.tag);
    de = '0;
    de.done.tag = d.tag;
    de.done.gen = d.gen;
    de.done.reqid = d.reqid;
    de.done.status = d.done;
    if (PiEn && (d.done == DoneXferErr)) de.done.nvme_status = d.status;
    de.fw = d.fw;
    de.counted = (d.gen == m_gen[t]) && in_use(t);
    exp_done.push_back(de);
    if (de.counted && (d.done == DoneXferErr) && !m_err[t]) begin
      m_err[t] = 1;
      m_err_status[t] = d.status;
    end
  endtask

  // A held COMPLETE goes out once the last be_done of its tag has been taken.
  task automatic model_done_taken(input done_exp_t de);
    int t;
    t = int'(de.done.tag);
    if (!de.counted || (de.done.gen != m_gen[t])) return;
    m_out[t]--;
    if ((m_state[t] == MHeld) && (m_out[t] == 0)) begin
      n_gate++;
      expect_cpl(t, m_status[t], m_dw0[t], m_dw1[t]);
    end
  endtask

  task automatic model_record(input hn_trk_wr_t w);
    int t;
    int s;
    t = int'(w.tag);
    if (m_state[t] != MTaken) fail($sformatf("record for tag %0d not taken", t));
    m_state[t] = MActive;
    m_rec[t] = w.rec;
    m_out[t] = 0;
    m_err[t] = 0;
    m_total_valid[t] = 0;
    m_issued[t] = 0;
    s = set_of(w.rec.sqid, w.rec.cid);
    m_indexed[t] = (set_fill[s] < Ways);
    if (m_indexed[t]) begin
      set_fill[s]++;
      key_tag[key_of(w.rec.sqid, w.rec.cid)] = t;
    end
    if ((w.rec.dest == DestFtl) || (w.rec.dest == DestQm)) m_active++;
    live.push_back(t);
  endtask

  task automatic model_free(input int t);
    if (m_state[t] != MPosting) fail($sformatf("free of tag %0d not posted", t));
    m_state[t] = MFree;
    m_gen[t]   = m_gen[t] + 1'b1;
    // counted until the write response of its CQ entry
    if ((m_rec[t].dest == DestFtl) || (m_rec[t].dest == DestQm)) m_active--;
    if (m_indexed[t]) begin
      set_fill[set_of(m_rec[t].sqid, m_rec[t].cid)]--;
      key_tag.delete(key_of(m_rec[t].sqid, m_rec[t].cid));
      m_indexed[t] = 0;
    end
    for (int i = 0; i < live.size(); i++) begin
      if (live[i] == t) begin
        live.delete(i);
        break;
      end
    end
  endtask

  task automatic model_abort_eval();
    hn_abort_rsp_t r;
    int k;
    int t;
    r = '0;
    k = key_of(abort_key.sqid, abort_key.cid);
    if (key_tag.exists(k) && (m_state[key_tag[k]] == MActive) && (abort_key.sqid != 0)) begin
      t = key_tag[k];
      r.found = 1'b1;
      r.at_ftl = (m_rec[t].dest == DestFtl);
      r.tag = TagW'(t);
      r.gen = m_gen[t];
    end
    exp_rsp.push_back(r);
  endtask

  function automatic int free_count(input bit admin);
    int n;
    n = 0;
    for (int t = 0; t < NumTags; t++) begin
      if ((m_state[t] == MFree) && ((t < NumAdminTags) == admin)) n++;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // LIST HINTS
  // ---------------------------------------------------------------------------
  // A PRP Read or Write released to the FTL is named to the PRP engine in the
  // cycle after its record is taken, with NLB + 1 blocks of the format's data
  // size (512 bytes without one) as its whole transfer, if that fits 256 KiB.
  bit hint_due;
  hn_xfer_t hint_want;
  int n_hint;

  function automatic bit expect_hint(input hn_trk_wr_t w, output hn_xfer_t h);
    longint unsigned bytes;
    int unsigned d;
    d = (PiEn && w.rec.pi.fmt.valid) ? (512 << w.rec.pi.fmt.lbads) : 512;
    bytes = (longint'(w.nlb) + 1) * longint'(d);
    h = '0;
    h.req.tag = w.tag;
    h.req.gen = w.gen;
    h.req.total = XferLenW'(bytes);
    h.req.length = XferLenW'(bytes);
    h.to_host = (w.rec.opcode == NvmRead);
    h.psdt = w.rec.psdt;
    h.dptr1 = w.rec.dptr1;
    h.dptr2 = w.rec.dptr2;
    h.pi = PiEn ? w.rec.pi : '0;
    return (w.rec.dest == DestFtl) && (w.rec.psdt == PsdtPrp) && (bytes <= MaxXferBytes) &&
        ((w.rec.opcode == NvmRead) || (w.rec.opcode == NvmWrite));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      hint_due <= 1'b0;
    end else begin
      if (hint_valid != hint_due) begin
        fail($sformatf("hint valid %0b, want %0b", hint_valid, hint_due));
      end else if (hint_valid && (hint != hint_want)) begin
        fail($sformatf(
             "hint of tag %0d total %0d, want tag %0d total %0d",
             hint.req.tag,
             hint.req.total,
             hint_want.req.tag,
             hint_want.req.total
             ));
      end
      if (hint_valid) n_hint++;
      hint_due <= 1'b0;
      if (rec_valid && rec_ready && !ctrl.clear) begin
        hn_xfer_t h;
        hint_due  <= expect_hint(rec, h);
        hint_want <= h;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  int cycle;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "tb_hn_trk: watchdog expired at cycle %0d", cycle);
    end
    if (!rst_n) active_skip = 3;
    if (rst_n) begin
      // The count follows a request two cycles after it is taken.
      if (active_skip > 0) active_skip--;
      else if (int'(active_cmds) != m_active_d2)
        fail($sformatf("active_cmds %0d, model %0d", active_cmds, m_active_d2));

      // inputs, in any order since at most one is taken a cycle
      if (rec_valid && rec_ready) begin
        if (data_valid && (data.tag == rec.tag)) n_race++;
        model_record(rec);
        rec_valid <= 1'b0;
      end
      if (data_valid && data_ready) begin
        model_data(data);
        data_valid <= 1'b0;
        data_offer_tag = -1;
      end
      if (ftl_cpl_valid && ftl_cpl_ready) begin
        model_complete(ftl_cpl, ftl_cpl_fw, 0);
        ftl_cpl_valid <= 1'b0;
        cpl_offer_tag = -1;
      end
      if (qm_cpl_valid && qm_cpl_ready) begin
        model_complete(qm_cpl, 1'b0, 1);
        qm_cpl_valid <= 1'b0;
      end
      if (disp_cpl_valid && disp_cpl_ready) begin
        model_complete(disp_cpl, 1'b0, 2);
        disp_cpl_valid <= 1'b0;
      end
      if (ddone_valid && ddone_ready) begin
        model_ddone(ddone);
        ddone_valid <= 1'b0;
      end
      if (free_valid && free_ready) begin
        model_free(int'(free_tag));
        free_valid <= 1'b0;
      end
      if (abort_valid && abort_ready) begin
        abort_key  = abort_req;
        abort_eval = 2;
        n_abort++;
        abort_valid <= 1'b0;
      end
      if ($countones(
              {rec_valid && rec_ready, data_valid && data_ready, ftl_cpl_valid && ftl_cpl_ready,
               qm_cpl_valid && qm_cpl_ready, disp_cpl_valid && disp_cpl_ready,
               ddone_valid && ddone_ready, free_valid && free_ready, abort_valid && abort_ready}
          ) > 1) begin
        fail("more than one request taken in a cycle");
      end

      // The abort answer reflects requests taken up to the cycle after it.
      if (abort_eval > 0) begin
        abort_eval--;
        if (abort_eval == 0) model_abort_eval();
      end

      // tag offers
      if (none_free_check && io_tag_valid && (free_count(0) == 0))
        fail("I/O tag offered with none free");
      if (none_free_check && adm_tag_valid && (free_count(1) == 0))
        fail("admin tag offered with none free");
      if (io_tag_valid && io_tag_ready) begin
        if ((int'(io_tag.tag) < NumAdminTags) || (m_state[io_tag.tag] != MFree) ||
            (io_tag.gen != m_gen[io_tag.tag]))
          fail($sformatf("bad I/O tag offer %0d gen %0d", io_tag.tag, io_tag.gen));
        m_state[io_tag.tag] = MTaken;
        taken.push_back(int'(io_tag.tag));
      end
      if (adm_tag_valid && adm_tag_ready) begin
        if ((int'(adm_tag.tag) >= NumAdminTags) || (m_state[adm_tag.tag] != MFree) ||
            (adm_tag.gen != m_gen[adm_tag.tag]))
          fail($sformatf("bad admin tag offer %0d gen %0d", adm_tag.tag, adm_tag.gen));
        m_state[adm_tag.tag] = MTaken;
        taken.push_back(int'(adm_tag.tag));
      end

      // outputs
      if (xfer_valid && xfer_ready) begin
        n_xfer++;
        if (exp_xfer.size() == 0) fail("unexpected xfer");
        else if (xfer !== exp_xfer[0])
          fail($sformatf("xfer mismatch tag %0d: %p, expected %p", xfer.req.tag, xfer, exp_xfer[0]
               ));
        else void'(exp_xfer.pop_front());
        prp_pend.push_back('{tag: xfer.req.tag, gen: xfer.req.gen, reqid: xfer.req.reqid,
                           fw: xfer.req.fw, done: DoneOk, status: '0, mark: '0});
      end
      if (done_valid && done_ready) begin
        n_done++;
        if (done.nvme_status != '0) n_nvme++;
        if (exp_done.size() == 0) fail("unexpected be_done");
        else if ({done, done_fw} !== {exp_done[0].done, exp_done[0].fw})
          fail($sformatf(
               "be_done tag %0d status %0d NVMe %h, expected tag %0d status %0d NVMe %h",
               done.tag,
               done.status,
               done.nvme_status,
               exp_done[0].done.tag,
               exp_done[0].done.status,
               exp_done[0].done.nvme_status
               ));
        else model_done_taken(exp_done.pop_front());
      end
      if (cpl_valid && cpl_ready) begin
        n_cpl++;
        if (!exp_cpl.exists(int'(cpl.tag)))
          fail($sformatf("unexpected completion of tag %0d", cpl.tag));
        else if (cpl !== exp_cpl[int'(cpl.tag)])
          fail($sformatf(
               "completion mismatch tag %0d: %p, expected %p", cpl.tag, cpl, exp_cpl[int'(cpl.tag)]
               ));
        else exp_cpl.delete(int'(cpl.tag));
        posted.push_back(int'(cpl.tag));
      end
      if (evt_valid && evt_ready) begin
        n_evt++;
        if (exp_evt.size() == 0) fail("unexpected event");
        else if (evt !== exp_evt[0])
          fail($sformatf("event mismatch %h, expected %h", evt, exp_evt[0]));
        else void'(exp_evt.pop_front());
      end
      if (abort_rsp_valid) begin
        if (exp_rsp.size() == 0) fail("unexpected abort answer");
        else if (abort_rsp != exp_rsp[0])
          fail($sformatf("abort answer %p, expected %p", abort_rsp, exp_rsp[0]));
        else begin
          if (abort_rsp.found) n_abort_found++;
          void'(exp_rsp.pop_front());
        end
      end
      if (fatal) seen_fatal++;
      m_active_d2 = m_active_d1;
      m_active_d1 = m_active;

      // controller reset, after every handshake of this cycle
      if (ctrl.clear) begin
        active_skip = 3;
        model_reset(1'b1);
        rec_valid <= 1'b0;
        data_valid <= 1'b0;
        ftl_cpl_valid <= 1'b0;
        qm_cpl_valid <= 1'b0;
        disp_cpl_valid <= 1'b0;
        ddone_valid <= 1'b0;
        free_valid <= 1'b0;
        abort_valid <= 1'b0;
        data_offer_tag = -1;
        cpl_offer_tag  = -1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  function automatic bit chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int pick_live(input int want);
    int t;
    if (live.size() == 0) return -1;
    for (int i = 0; i < 8; i++) begin
      t = live[$urandom_range(live.size()-1)];
      if (want == 0 && m_state[t] == MActive &&
          (m_rec[t].dest == DestFtl || m_rec[t].dest == DestMbx) && m_issued[t] < m_planned[t] &&
          cpl_offer_tag != t)
        return t;
      if (want == 1 && m_state[t] == MActive &&
          (m_rec[t].dest == DestFtl || m_rec[t].dest == DestMbx) && m_issued[t] >= m_planned[t] &&
          data_offer_tag != t)
        return t;
      if (want == 2 && m_state[t] == MActive && m_rec[t].dest == DestQm) return t;
      if (want == 3 && m_state[t] == MActive && m_rec[t].dest == DestNone) return t;
      if (want == 4) return t;
      if (want == 5 && (m_state[t] == MHeld || m_state[t] == MPosting)) return t;
    end
    return -1;
  endfunction

  // A PI part as the fetch engine builds it: fields other than the format are
  // zero without metadata, and the tracker keeps and forwards all of them.
  function automatic hn_pi_cmd_t random_pi();
    hn_pi_cmd_t pi;
    pi = '0;
    if (chance(40)) return pi;
    pi.fmt.valid = chance(90);
    pi.fmt.lbads = 2'($urandom);
    pi.fmt.md_units = chance(15) ? '0 : MdUnitW'($urandom_range(MdUnitMax, 1));
    pi.fmt.pi_type = (pi.fmt.md_units == 0) ? 2'd0 : 2'($urandom);
    pi.fmt.pi_first = 1'($urandom);
    pi.fmt.ext = 1'($urandom);
    if (pi.fmt.valid && (pi.fmt.md_units != 0)) begin
      pi.pract = (pi.fmt.pi_type != 0) && chance(40);
      pi.prchk = (pi.fmt.pi_type != 0) ? 3'($urandom) : 3'b000;
      pi.ilbrt = $urandom;
      pi.lbat  = 16'($urandom);
      pi.lbatm = 16'($urandom);
      pi.mptr  = {$urandom, $urandom};
    end
    return pi;
  endfunction

  // Total data bytes of a command: whole blocks whose host bytes fit the maximum
  // transfer, now and then one block past it
  function automatic int plan_total(input hn_pi_cmd_t pi);
    int blocks;
    int host_blk;
    if (!has_md(pi)) return 4 * $urandom_range(MaxXferBytes / 4, 1);
    host_blk = host_bytes(pi, blk_data(pi));
    blocks   = MaxXferBytes / host_blk;
    if (inject_on && chance(3) && ((blocks + 1) * blk_data(pi) <= MaxXferBytes)) blocks++;
    else blocks = $urandom_range(blocks, 1);
    return blocks * blk_data(pi);
  endfunction

  task automatic drive_record();
    int t;
    hn_trk_wr_t w;
    if (rec_valid || taken.size() == 0 || !chance(70)) return;
    t = taken.pop_front();
    w = '0;
    w.tag = TagW'(t);
    w.gen = m_gen[t];
    if (t < NumAdminTags) begin
      w.rec.sqid = '0;
      w.rec.dest = chance(40) ? DestMbx : (chance(60) ? DestQm : DestNone);
    end else begin
      w.rec.sqid = QidW'($urandom_range(NumIoQueues, 1));
      w.rec.dest = chance(85) ? DestFtl : DestNone;
    end
    w.rec.cqid = QidW'($urandom_range(NumIoQueues));
    w.rec.cid  = 16'(cid_next[w.rec.sqid]);
    cid_next[w.rec.sqid] += 1 + (chance(10) ? 3 * Sets : 0);
    w.rec.opcode = 8'($urandom);
    if (chance(90)) w.rec.opcode[1:0] = chance(50) ? XferCtrlToHost : XferHostToCtrl;
    if (chance(30)) w.rec.opcode = chance(50) ? NvmRead : NvmWrite;
    w.nlb = chance(60) ? 16'($urandom_range(0, 600)) : 16'($urandom);
    w.rec.psdt = 2'($urandom);
    w.rec.dptr1 = {$urandom, $urandom};
    w.rec.dptr2 = {$urandom, $urandom};
    w.rec.pi = random_pi();
    m_plan_total[t] = plan_total(w.rec.pi);
    m_planned[t] = $urandom_range(3);
    if ((w.rec.opcode[1:0] == 2'b00 || w.rec.opcode[1:0] == 2'b11) && !chance(10)) m_planned[t] = 0;
    rec <= w;
    rec_valid <= 1'b1;
  endtask

  task automatic drive_data();
    int t;
    int e;
    hn_data_req_t d;
    hn_pi_cmd_t pi;
    if (data_valid || !ftl_on || !chance(50)) return;
    e = (inject_on && chance(4)) ? $urandom_range(11) : -1;
    t = pick_live((e == 5) ? 5 : 0);
    if (e == 6) t = $urandom_range(NumTags - 1);
    if (t < 0) return;
    pi = m_rec[t].pi;
    if ((e >= 8) && !has_md(pi)) e = -1;
    d = '0;
    d.tag = TagW'(t);
    d.gen = m_gen[t];
    d.reqid = 8'($urandom);
    d.fw = (m_rec[t].dest == DestMbx);
    d.total = XferLenW'(m_plan_total[t]);
    if (has_md(pi)) begin
      int blocks;
      int fit;
      blocks = m_plan_total[t] / blk_data(pi);
      fit = BufBytes / (blk_data(pi) + blk_md(pi));
      d.length = XferLenW'(blk_data(pi) * $urandom_range((blocks < fit) ? blocks : fit, 1));
      d.offset = XferLenW'(blk_data(pi) * $urandom_range(blocks - int'(d.length) / blk_data(pi)));
      d.buf_addr = BufAddrW'(4 * $urandom_range((BufBytes - buf_bytes(pi, int'(d.length))) / 4));
    end else begin
      d.length =
          XferLenW'(4 * $urandom_range((m_plan_total[t] / 4 < 64) ? m_plan_total[t] / 4 : 64, 1));
      d.offset = XferLenW'(4 * $urandom_range((m_plan_total[t] - int'(d.length)) / 4));
      d.buf_addr = BufAddrW'(4 * $urandom_range((BufBytes - int'(d.length)) / 4));
    end
    case (e)
      0: d.gen = d.gen - 1'b1;
      1: d.length = '0;
      2: d.offset = d.total;
      3: d.total = d.total + 4;
      4: d.fw = !d.fw;
      7: begin
        d.buf_addr = BufAddrW'(BufBytes - 4);
        d.length   = 19'd8;
      end
      // not whole blocks, with every plain rule kept
      8: d.offset = d.offset + 4;
      9: d.length = d.length - 4;
      // the data fits the buffer and its metadata does not
      10: d.buf_addr = BufAddrW'(BufBytes - int'(d.length));
      11: d.total = d.total - 4;
      default: ;
    endcase
    if (e < 0) m_issued[t]++;
    data <= d;
    data_valid <= 1'b1;
    data_offer_tag = t;
  endtask

  task automatic drive_ftl_complete();
    int t;
    int e;
    hn_complete_t c;
    if (ftl_cpl_valid || !ftl_on || !chance(40)) return;
    e = (inject_on && chance(3)) ? $urandom_range(1) : -1;
    t = pick_live((e == 1) ? 5 : 1);
    if (t < 0) return;
    c.tag = TagW'(t);
    c.gen = (e == 0) ? m_gen[t] - 1'b1 : m_gen[t];
    c.status = chance(80) ? '0 : hn_status(SctGeneric, 8'($urandom_range(255)));
    c.dw0 = $urandom;
    c.dw1 = $urandom;
    ftl_cpl <= c;
    ftl_cpl_fw <= (m_rec[t].dest == DestMbx);
    ftl_cpl_valid <= 1'b1;
    cpl_offer_tag = t;
  endtask

  task automatic drive_internal_complete();
    int t;
    hn_complete_t c;
    if (!ftl_on) return;
    if (!qm_cpl_valid && chance(30)) begin
      t = pick_live(2);
      if (t >= 0) begin
        c.tag = TagW'(t);
        c.gen = m_gen[t];
        c.status = chance(80) ? '0 : hn_status(SctCmdSpecific, ScInvalidQid);
        c.dw0 = $urandom;
        c.dw1 = '0;
        qm_cpl <= c;
        qm_cpl_valid <= 1'b1;
      end
    end
    if (!disp_cpl_valid && chance(30)) begin
      t = pick_live(3);
      if (t >= 0) begin
        c.tag = TagW'(t);
        c.gen = m_gen[t];
        c.status = hn_status(SctGeneric, chance(50) ? ScAbortSqDeleted : ScInvalidField);
        c.dw0 = '0;
        c.dw1 = '0;
        disp_cpl <= c;
        disp_cpl_valid <= 1'b1;
      end
    end
  endtask

  task automatic drive_ddone();
    int i;
    hn_data_done_t d;
    if (ddone_valid || prp_pend.size() == 0 || !chance(40)) return;
    i = $urandom_range(prp_pend.size() - 1);
    d = prp_pend[i];
    prp_pend.delete(i);
    if (chance(10)) begin
      d.done = DoneXferErr;
      if (PiEn && chance(40)) begin
        d.status = hn_status(SctMediaError, 8'($urandom_range(ScRefTagCheck, ScGuardCheck)));
        n_pi_err++;
      end else begin
        d.status = hn_status(SctGeneric, chance(50) ? ScDataXferError : ScPrpOffsetInvalid);
      end
    end else if (chance(3)) begin
      d.done = DoneAborted;
    end
    ddone <= d;
    ddone_valid <= 1'b1;
  endtask

  task automatic drive_free();
    int i;
    if (free_valid || posted.size() == 0 || !chance(40)) return;
    i = $urandom_range(posted.size() - 1);
    free_tag <= TagW'(posted[i]);
    posted.delete(i);
    free_valid <= 1'b1;
  endtask

  task automatic drive_abort();
    int t;
    hn_abort_req_t a;
    if (abort_valid || !abort_on || abort_eval != 0 || exp_rsp.size() != 0 || !chance(2)) return;
    t = pick_live(4);
    if (t >= 0 && chance(80)) begin
      a.sqid = m_rec[t].sqid;
      a.cid  = m_rec[t].cid;
    end else begin
      a.sqid = QidW'($urandom_range(NumIoQueues));
      a.cid  = 16'($urandom);
    end
    abort_req   <= a;
    abort_valid <= 1'b1;
  endtask

  bit drivers_on;

  always @(negedge clk) begin
    if (rst_n && drivers_on && !ctrl.clear) begin
      io_tag_ready  <= take_on && (live.size() + taken.size() < live_limit) && chance(60);
      adm_tag_ready <= take_on && (live.size() + taken.size() < live_limit) && chance(30);
      drive_record();
      drive_data();
      drive_ftl_complete();
      drive_internal_complete();
      drive_ddone();
      drive_free();
      drive_abort();
    end else if (!manual_on) begin
      io_tag_ready  <= 1'b0;
      adm_tag_ready <= 1'b0;
    end
    // the data path stalls in one window of every 2,048 cycles, so the transfer queue fills
    xfer_ready <= chance(70) && ((cycle % 2048) >= 200);
    done_ready <= chance(70);
    cpl_ready  <= chance(60);
    evt_ready  <= chance(50);
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic clear_inputs();
    rec_valid = 1'b0;
    data_valid = 1'b0;
    ftl_cpl_valid = 1'b0;
    qm_cpl_valid = 1'b0;
    disp_cpl_valid = 1'b0;
    ddone_valid = 1'b0;
    free_valid = 1'b0;
    abort_valid = 1'b0;
    data_offer_tag = -1;
    cpl_offer_tag = -1;
  endtask

  task automatic wait_idle(input string where);
    int n;
    n = 0;
    while (!idle) begin
      @(negedge clk);
      n++;
      if (n > 20000) $fatal(1, "tb_hn_trk: no idle %s", where);
    end
  endtask

  task automatic check_quiet(input string where);
    repeat (20) @(negedge clk);
    wait_idle(where);
    if (int'(io_tags_free) != free_count(0))
      fail($sformatf("%s: io_tags_free %0d, model %0d", where, io_tags_free, free_count(0)));
    if (int'(adm_tags_free) != free_count(1))
      fail($sformatf("%s: adm_tags_free %0d, model %0d", where, adm_tags_free, free_count(1)));
    if (int'(active_cmds) != m_active)
      fail($sformatf("%s: active_cmds %0d, model %0d", where, active_cmds, m_active));
    if (seen_fatal != exp_fatal)
      fail($sformatf("%s: %0d fatal pulses, model %0d", where, seen_fatal, exp_fatal));
  endtask

  task automatic run(input int cycles);
    drivers_on = 1'b1;
    repeat (cycles) @(negedge clk);
  endtask

  // Stop new work, let the FTL model finish its commands and every tag return.
  task automatic drain(input string where);
    int n;
    take_on = 1'b0;
    inject_on = 1'b0;
    abort_on = 1'b0;
    n = 0;
    while (live.size() != 0 || taken.size() != 0 || posted.size() != 0 || exp_done.size() != 0 ||
           exp_evt.size() != 0 || exp_rsp.size() != 0) begin
      @(negedge clk);
      n++;
      if (n > 60000) begin
        $fatal(1, "tb_hn_trk: %s did not drain, %0d live, %0d posted, %0d done", where,
               live.size(), posted.size(), exp_done.size());
      end
    end
    check_quiet(where);
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED CASES
  // ---------------------------------------------------------------------------
  // Each step waits for its handshake, and the monitor checks every output
  // against the model. The intended outcome of each request is also checked
  // against the model's, so that a case cannot pass by testing something else.
  int dir_moving[NumTags];  // transfers of the directed cases not yet answered

  task automatic dir_take(input bit admin, output int t);
    int n;
    n = 0;
    if (admin) adm_tag_ready = 1'b1;
    else io_tag_ready = 1'b1;
    while (taken.size() == 0) begin
      @(negedge clk);
      if (++n > 5000) $fatal(1, "tb_hn_trk: no tag offered");
    end
    io_tag_ready = 1'b0;
    adm_tag_ready = 1'b0;
    t = taken.pop_front();
  endtask

  task automatic dir_record(input int t, input logic [7:0] opcode, input hn_dest_e dest,
                            input hn_pi_cmd_t pi);
    hn_trk_wr_t w;
    w = '0;
    w.tag = TagW'(t);
    w.gen = m_gen[t];
    w.rec.sqid = (t < NumAdminTags) ? '0 : QidW'(1);
    w.rec.cqid = QidW'(1);
    w.rec.cid = 16'(cid_next[w.rec.sqid]);
    cid_next[w.rec.sqid] += 1;
    w.rec.opcode = opcode;
    w.rec.psdt = PsdtPrp;
    w.rec.dptr1 = {$urandom, $urandom};
    w.rec.dptr2 = {$urandom, $urandom};
    w.rec.dest = dest;
    w.rec.pi = pi;
    rec = w;
    rec_valid = 1'b1;
    while (rec_valid) @(negedge clk);
  endtask

  function automatic hn_data_req_t dir_req(input int t, input int total, input int offset,
                                           input int length, input int buf_addr);
    hn_data_req_t d;
    d = '0;
    d.tag = TagW'(t);
    d.gen = m_gen[t];
    d.reqid = 8'($urandom);
    d.fw = (m_rec[t].dest == DestMbx);
    d.total = XferLenW'(total);
    d.offset = XferLenW'(offset);
    d.length = XferLenW'(length);
    d.buf_addr = BufAddrW'(buf_addr);
    return d;
  endfunction

  // want is the violation cause expected in the enterprise build, and the boot
  // build applies the plain rules only
  task automatic dir_data(input string what, input int t, input int total, input int offset,
                          input int length, input int buf_addr, input int want,
                          input int want_boot);
    data = dir_req(t, total, offset, length, buf_addr);
    data_valid = 1'b1;
    while (data_valid) @(negedge clk);
    if (last_reason != (PiEn ? want : want_boot))
      fail($sformatf(
           "%s: model gives cause %0d, the case intends %0d",
           what,
           last_reason,
           PiEn ? want : want_boot
           ));
    if (last_moved) dir_moving[t]++;
  endtask

  // Returns the oldest transfer of tag t with the given result
  task automatic dir_answer(input int t, input hn_done_e result, input hn_status_t status);
    int n;
    int i;
    hn_data_done_t d;
    n = 0;
    i = -1;
    while (i < 0) begin
      foreach (prp_pend[k]) if ((i < 0) && (int'(prp_pend[k].tag) == t)) i = k;
      if (i < 0) begin
        @(negedge clk);
        if (++n > 5000) $fatal(1, "tb_hn_trk: no transfer of tag %0d", t);
      end
    end
    d = prp_pend[i];
    prp_pend.delete(i);
    dir_moving[t]--;
    d.done = result;
    d.status = status;
    ddone = d;
    ddone_valid = 1'b1;
    while (ddone_valid) @(negedge clk);
  endtask

  // COMPLETE from the holder, then the free once the entry has been posted
  task automatic dir_finish(input int t, input hn_status_t status, input bit check,
                            input hn_status_t want);
    int n;
    bit found;
    while (dir_moving[t] > 0) dir_answer(t, DoneOk, '0);
    if ((m_rec[t].dest == DestFtl) || (m_rec[t].dest == DestMbx)) begin
      ftl_cpl = '{tag: TagW'(t), gen: m_gen[t], status: status, dw0: $urandom, dw1: $urandom};
      ftl_cpl_fw = (m_rec[t].dest == DestMbx);
      ftl_cpl_valid = 1'b1;
      while (ftl_cpl_valid) @(negedge clk);
    end else begin
      disp_cpl = '{tag: TagW'(t), gen: m_gen[t], status: status, dw0: '0, dw1: '0};
      disp_cpl_valid = 1'b1;
      while (disp_cpl_valid) @(negedge clk);
    end
    n = 0;
    found = 0;
    while (!found) begin
      foreach (posted[k]) begin
        if (!found && (posted[k] == t)) begin
          found = 1;
          posted.delete(k);
        end
      end
      if (!found) begin
        @(negedge clk);
        if (++n > 5000) $fatal(1, "tb_hn_trk: tag %0d never posted", t);
      end
    end
    if (check && (m_cpl_status[t] != want))
      fail($sformatf(
           "tag %0d: model completes with %h, the case intends %h", t, m_cpl_status[t], want));
    free_tag   = TagW'(t);
    free_valid = 1'b1;
    while (free_valid) @(negedge clk);
  endtask

  function automatic hn_pi_cmd_t dir_pi(input bit valid, input int lbads, input int md_units,
                                        input bit ext, input bit pract);
    hn_pi_cmd_t pi;
    pi = '0;
    pi.fmt.valid = valid;
    pi.fmt.lbads = 2'(lbads);
    pi.fmt.md_units = MdUnitW'(md_units);
    pi.fmt.ext = ext;
    pi.fmt.pi_type = (md_units != 0) ? 2'd1 : 2'd0;
    if (valid && (md_units != 0)) begin
      pi.pract = pract;
      pi.prchk = 3'b111;
      pi.ilbrt = $urandom;
      pi.lbat  = 16'($urandom);
      pi.lbatm = 16'($urandom);
      pi.mptr  = {$urandom, $urandom};
    end
    return pi;
  endfunction

  task automatic directed_cases();
    int t;
    int a;
    int held[$];
    hn_status_t guard;
    hn_status_t reftag;
    hn_status_t ok;
    hn_pi_cmd_t pi;
    hn_pi_cmd_t plain;
    hn_pi_cmd_t blocks_4k;
    int fatal_before;
    manual_on = 1'b1;
    drivers_on = 1'b0;
    guard = hn_status(SctMediaError, ScGuardCheck);
    reftag = hn_status(SctMediaError, ScRefTagCheck);
    ok = '0;

    // be_done NVMe status: the status of a failed transfer, the recorded one for
    // a request refused after it, none for other outcomes, and the first error
    // of the tag replaces the COMPLETE status (PI check failures of SCT 2h
    // included)
    dir_take(1'b0, t);
    dir_record(t, NvmRead, DestFtl, dir_pi(1, 0, 1, 1, 0));
    dir_data("first read", t, 4096, 0, 2048, 0, 0, 0);
    dir_data("second read", t, 4096, 2048, 2048, 4096, 0, 0);
    dir_answer(t, DoneXferErr, guard);
    dir_answer(t, DoneXferErr, reftag);
    dir_data("read after the error", t, 4096, 0, 512, 8192, 0, 0);
    if (last_done != DoneXferErr) fail("request after a transfer error not refused");
    dir_finish(t, ok, 1'b1, guard);

    dir_take(1'b0, t);
    dir_record(t, NvmWrite, DestFtl, dir_pi(1, 1, 2, 0, 1));
    dir_data("write", t, 8192, 0, 4096, 0, 0, 0);
    dir_data("write", t, 8192, 4096, 4096, 8192, 0, 0);
    dir_answer(t, DoneOk, guard);
    dir_answer(t, DoneAborted, reftag);
    dir_finish(t, hn_status(SctGeneric, ScInternalError), 1'b1, hn_status(
               SctGeneric, ScInternalError));

    // DATA rules of a command with metadata: host total with interleaved
    // metadata against 256 KiB (512 + 8 extended), at the limit and one block
    // past it
    pi = dir_pi(1, 0, 1, 1, 0);
    dir_take(1'b0, t);
    dir_record(t, NvmWrite, DestFtl, pi);
    dir_data("256 KiB of 512+8 extended", t, 262144, 0, 4096, 0, 5, 0);
    dir_data("more blocks than the buffer holds", t, 504 * 512, 0, 131072, 0, 4, 4);
    dir_data("504 blocks of 512+8 extended", t, 504 * 512, 0, 4096, 0, 0, 5);
    dir_data("505 blocks after 504", t, 505 * 512, 0, 4096, 0, 5, 5);
    dir_finish(t, ok, 1'b0, ok);

    dir_take(1'b0, t);
    dir_record(t, NvmRead, DestFtl, pi);
    dir_data("505 blocks of 512+8 extended", t, 505 * 512, 0, 512, 0, 5, 0);
    dir_finish(t, ok, 1'b0, ok);

    // no interleaved metadata counted: PRACT with 8 bytes, and a separate format
    dir_take(1'b0, t);
    dir_record(t, NvmWrite, DestFtl, dir_pi(1, 0, 1, 1, 1));
    dir_data("256 KiB with PRACT and 8 bytes", t, 262144, 0, 4096, 0, 0, 0);
    dir_finish(t, ok, 1'b0, ok);

    dir_take(1'b0, t);
    dir_record(t, NvmWrite, DestFtl, dir_pi(1, 0, 16, 0, 0));
    dir_data("256 KiB of 512+128 separate", t, 262144, 0, 512, 0, 0, 0);
    dir_finish(t, ok, 1'b0, ok);

    // whole blocks and the buffer, 4096+16 separate
    dir_take(1'b0, t);
    dir_record(t, NvmRead, DestFtl, dir_pi(1, 3, 2, 0, 0));
    dir_data("offset not whole blocks", t, 16384, 512, 4096, 0, 4, 0);
    dir_data("length not whole blocks", t, 16384, 0, 2048, 0, 4, 0);
    dir_data("total not whole blocks", t, 16896, 0, 4096, 0, 4, 5);
    dir_data("metadata past the buffer", t, 16384, 0, 4096, 65536 - 4096, 4, 0);
    dir_data("metadata to the buffer end", t, 16384, 4096, 4096, 65536 - 4112, 0, 0);
    dir_data("two blocks", t, 16384, 8192, 8192, 0, 0, 0);
    dir_finish(t, ok, 1'b0, ok);

    // a format without metadata, or not valid, keeps the plain rules
    dir_take(1'b0, t);
    dir_record(t, NvmRead, DestFtl, dir_pi(1, 3, 0, 1, 0));
    dir_data("512+0 format", t, 4100, 4, 4096, 0, 0, 0);
    dir_finish(t, ok, 1'b0, ok);

    pi = dir_pi(1, 3, 16, 1, 0);
    pi.fmt.valid = 1'b0;
    dir_take(1'b0, t);
    dir_record(t, NvmRead, DestFtl, pi);
    dir_data("format not valid", t, 4100, 4, 4096, 60000, 0, 0);
    dir_finish(t, ok, 1'b0, ok);

    // A record written while a DATA request of its tag waits for its block
    // checks: the request is judged by the new record. The other admin tags are
    // held, so the one tag comes back each round with the last round's PI word.
    plain = dir_pi(0, 0, 0, 0, 0);
    blocks_4k = dir_pi(1, 3, 1, 0, 0);
    dir_take(1'b1, a);
    dir_record(a, NvmRead, DestMbx, plain);
    dir_finish(a, ok, 1'b0, ok);
    for (int i = 0; i < NumAdminTags - 1; i++) begin
      dir_take(1'b1, t);
      held.push_back(t);
    end
    for (int round = 0; round < 6; round++) begin
      int r;
      int want;
      dir_take(1'b1, r);
      if (r != a) fail($sformatf("admin tag %0d came back, expected %0d", r, a));
      data = dir_req(a, 8192, 0, 512, 0);
      data.fw = 1'b1;
      data_valid = 1'b1;
      repeat (round % 3) @(negedge clk);
      rec = '0;
      rec.tag = TagW'(a);
      rec.gen = m_gen[a];
      rec.rec.opcode = NvmRead;
      rec.rec.dest = DestMbx;
      rec.rec.pi = (round % 2 == 0) ? blocks_4k : plain;
      rec_valid = 1'b1;
      while (rec_valid || data_valid) @(negedge clk);
      // Without the block checks the boot build takes a DATA request at once,
      // ahead of a record offered after it.
      if (PiEn) want = (round % 2 == 0) ? 4 : 0;
      else want = (round % 3 == 0) ? 0 : 1;
      if (last_reason != want)
        fail($sformatf(
             "round %0d: model gives cause %0d, the case intends %0d", round, last_reason, want));
      if (last_moved) dir_moving[a]++;
      dir_finish(a, ok, 1'b0, ok);
    end
    foreach (held[i]) begin
      dir_record(held[i], AdmIdentify, DestNone, plain);
      dir_finish(held[i], hn_status(SctGeneric, ScInvalidField), 1'b0, ok);
    end

    manual_on = 1'b0;
    check_quiet("directed cases");
    if (n_race < (PiEn ? 6 : 2))
      fail($sformatf("only %0d records met a waiting DATA request", n_race));
  endtask

  int old_tag;
  logic [GenW-1:0] old_gen;

  initial begin
    cycle = 0;
    errors = 0;
    exp_fatal = 0;
    seen_fatal = 0;
    ctrl = '0;
    drivers_on = 1'b0;
    take_on = 1'b1;
    ftl_on = 1'b1;
    inject_on = 1'b1;
    abort_on = 1'b1;
    live_limit = MaxLive;
    none_free_check = 1'b0;
    manual_on = 1'b0;
    for (int t = 0; t < NumTags; t++) dir_moving[t] = 0;
    for (int q = 0; q < NumQueues; q++) cid_next[q] = $urandom_range(65535);
    for (int t = 0; t < NumTags; t++) begin
      m_rec[t] = '0;
      m_plan_total[t] = 512;
      m_planned[t] = 0;
      m_issued[t] = 0;
      m_err[t] = 0;
      m_err_status[t] = '0;
      m_total_valid[t] = 0;
      m_total[t] = 0;
      m_status[t] = '0;
      m_dw0[t] = '0;
      m_dw1[t] = '0;
    end
    clear_inputs();
    io_tag_ready = 1'b0;
    adm_tag_ready = 1'b0;
    rec = '0;
    data = '0;
    ftl_cpl = '0;
    ftl_cpl_fw = 1'b0;
    qm_cpl = '0;
    disp_cpl = '0;
    ddone = '0;
    free_tag = '0;
    abort_req = '0;
    rst_n = 1'b0;
    model_reset(1'b0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    ctrl.fetch_en = 1'b1;
    check_quiet("after reset");

    directed_cases();

    // random traffic with injected faults
    run(40000);

    // controller reset in mid-traffic
    ctrl.data_abort = 1'b1;
    abort_on = 1'b0;
    run(300);
    drivers_on = 1'b0;
    while (prp_pend.size() != 0 || exp_xfer.size() != 0 || ddone_valid || xfer_valid) begin
      if (ddone_valid == 1'b0 && prp_pend.size() != 0) begin
        ddone <= prp_pend.pop_front();
        ddone_valid <= 1'b1;
      end
      xfer_ready <= 1'b1;
      @(negedge clk);
    end
    old_tag = -1;
    foreach (live[i]) begin
      if (m_rec[live[i]].dest == DestFtl) begin
        old_tag = live[i];
        old_gen = m_gen[live[i]];
      end
    end
    ctrl.clear = 1'b1;
    @(negedge clk);
    ctrl.clear = 1'b0;
    ctrl.data_abort = 1'b0;
    check_quiet("after controller reset");

    // a request that names a tag issued before the reset is stale
    if (old_tag >= 0) begin
      data.tag = TagW'(old_tag);
      data.gen = old_gen;
      data.fw = 1'b0;
      data.total = 19'd512;
      data.offset = '0;
      data.length = 19'd512;
      data_valid = 1'b1;
      while (data_valid) @(negedge clk);
    end
    take_on   = 1'b1;
    inject_on = 1'b1;
    abort_on  = 1'b1;
    run(40000);

    // rst_ni in mid-traffic, and a request in the first cycle after it
    rst_n = 1'b0;
    drivers_on = 1'b0;
    clear_inputs();
    model_reset(1'b0);
    // a violation of the last cycles before rst_ni loses its fatal pulse
    exp_fatal = seen_fatal;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    data = '0;
    data.tag = TagW'(NumAdminTags + 3);
    data.gen = '0;
    data.total = 19'd64;
    data.length = 19'd64;
    data_valid = 1'b1;
    while (data_valid) @(negedge clk);
    check_quiet("after rst_ni");
    run(40000);

    // Every tag of both streams taken and held, then the takers keep asking. No tag may be
    // offered until one is freed again.
    ftl_on = 1'b0;
    inject_on = 1'b0;
    abort_on = 1'b0;
    live_limit = NumTags;
    none_free_check = 1'b1;
    for (int n = 0; (free_count(0) != 0) || (free_count(1) != 0) || (taken.size() != 0); n++) begin
      if (n > 8 * NumTags + 2000) begin
        $fatal(1, "tb_hn_trk: %0d I/O and %0d admin tags still free", free_count(0), free_count(1));
      end
      @(negedge clk);
    end
    repeat (200) @(negedge clk);
    if (io_tags_free != '0) fail($sformatf("io_tags_free %0d with every tag taken", io_tags_free));
    if (adm_tags_free != '0)
      fail($sformatf("adm_tags_free %0d with every tag taken", adm_tags_free));
    none_free_check = 1'b0;
    live_limit = MaxLive;
    ftl_on = 1'b1;

    drain("end of test");
    $display("tb_hn_trk: %0d tags, %0d admin tags, %0d queues", NumTags, NumAdminTags, NumQueues);
    $display("tb_hn_trk: %0d xfers, %0d be_done, %0d completions (%0d through the gate)", n_xfer,
             n_done, n_cpl, n_gate);
    $display("tb_hn_trk: %0d events, %0d fatal, %0d aborts (%0d found)", n_evt, seen_fatal,
             n_abort, n_abort_found);
    $display("tb_hn_trk: DATA rejected by reason 1 to 6: %0d %0d %0d %0d %0d %0d", n_reason[1],
             n_reason[2], n_reason[3], n_reason[4], n_reason[5], n_reason[6]);
    $display("tb_hn_trk: %0d transfers with metadata, %0d PI check failures", n_md_moved, n_pi_err);
    $display("tb_hn_trk: %0d be_done with an NVMe status, %0d records met a waiting request",
             n_nvme, n_race);
    $display("tb_hn_trk: %0d list hints", n_hint);
    if (n_hint < 20) fail("too few list hints");
    if (n_gate == 0 || n_abort_found == 0 || n_evt == 0 || n_xfer < 1000)
      fail("stimulus missed a case");
    if (PiEn && ((n_md_moved < 500) || (n_pi_err == 0) || (n_nvme < 10)))
      fail("stimulus missed a metadata case");
    if (!PiEn && (n_nvme != 0)) fail("be_done with an NVMe status in the boot build");
    if (errors != 0) $fatal(1, "tb_hn_trk: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
