// Unit testbench of the BAR0 block with AXI host, window and doorbell models.
`timescale 1ns / 1ps
module tb_hn_regs;
  import hn_pkg::*;

  localparam int NumTxns = 3000;
  localparam int MaxCycles = 400000;
  localparam logic [63:0] CapBoot = 64'h0840_0020_1E01_FFFF;
  localparam logic [63:0] CapEnterprise = 64'h0A40_0020_1E02_FFFF;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic [SAxiIdW-1:0] awid;
  logic [SAxiAddrW-1:0] awaddr;
  logic [AxiLenW-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  hn_fn_t awuser;
  logic awvalid;
  logic awready;
  logic [SAxiDataW-1:0] wdata;
  logic [SAxiStrbW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [SAxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [SAxiIdW-1:0] arid;
  logic [SAxiAddrW-1:0] araddr;
  logic [AxiLenW-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  hn_fn_t aruser;
  logic arvalid;
  logic arready;
  logic [SAxiIdW-1:0] rid;
  logic [SAxiDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  hn_csts_t csts;
  hn_cc_t cc;
  logic cc_write;
  hn_aqa_t aqa;
  logic [63:0] asq;
  logic [63:0] acq;
  logic [63:0] cmbmsc;
  hn_part_t [NumFunctions-1:0] part;
  logic [NumFunctions-1:0] fn_enabled;
  hn_cc_t [NumFunctions-1:0] fn_cc;
  logic evt_valid;
  logic evt_ready;
  hn_event_t evt;
  logic db_valid;
  logic db_ready;
  hn_db_t db;
  logic msix_req_valid;
  logic msix_req_ready;
  hn_win_req_t msix_req;
  hn_fn_t msix_req_fn;
  logic msix_rsp_valid;
  hn_win_rsp_t msix_rsp;
  logic cmb_req_valid;
  logic cmb_req_ready;
  hn_win_req_t cmb_req;
  logic cmb_rsp_valid;
  hn_win_rsp_t cmb_rsp;

  hn_regs dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axi_awid_i    (awid),
      .s_axi_awaddr_i  (awaddr),
      .s_axi_awlen_i   (awlen),
      .s_axi_awsize_i  (awsize),
      .s_axi_awburst_i (awburst),
      .s_axi_awuser_i  (awuser),
      .s_axi_awvalid_i (awvalid),
      .s_axi_awready_o (awready),
      .s_axi_wdata_i   (wdata),
      .s_axi_wstrb_i   (wstrb),
      .s_axi_wlast_i   (wlast),
      .s_axi_wvalid_i  (wvalid),
      .s_axi_wready_o  (wready),
      .s_axi_bid_o     (bid),
      .s_axi_bresp_o   (bresp),
      .s_axi_bvalid_o  (bvalid),
      .s_axi_bready_i  (bready),
      .s_axi_arid_i    (arid),
      .s_axi_araddr_i  (araddr),
      .s_axi_arlen_i   (arlen),
      .s_axi_arsize_i  (arsize),
      .s_axi_arburst_i (arburst),
      .s_axi_aruser_i  (aruser),
      .s_axi_arvalid_i (arvalid),
      .s_axi_arready_o (arready),
      .s_axi_rid_o     (rid),
      .s_axi_rdata_o   (rdata),
      .s_axi_rresp_o   (rresp),
      .s_axi_rlast_o   (rlast),
      .s_axi_rvalid_o  (rvalid),
      .s_axi_rready_i  (rready),
      .csts_i          (csts),
      .cc_o            (cc),
      .cc_write_o      (cc_write),
      .aqa_o           (aqa),
      .asq_o           (asq),
      .acq_o           (acq),
      .cmbmsc_o        (cmbmsc),
      .part_i          (part),
      .fn_enabled_o    (fn_enabled),
      .fn_cc_o         (fn_cc),
      .evt_valid_o     (evt_valid),
      .evt_ready_i     (evt_ready),
      .evt_o           (evt),
      .db_valid_o      (db_valid),
      .db_ready_i      (db_ready),
      .db_o            (db),
      .msix_req_valid_o(msix_req_valid),
      .msix_req_ready_i(msix_req_ready),
      .msix_req_o      (msix_req),
      .msix_req_fn_o   (msix_req_fn),
      .msix_rsp_valid_i(msix_rsp_valid),
      .msix_rsp_i      (msix_rsp),
      .cmb_req_valid_o (cmb_req_valid),
      .cmb_req_ready_i (cmb_req_ready),
      .cmb_req_o       (cmb_req),
      .cmb_rsp_valid_i (cmb_rsp_valid),
      .cmb_rsp_i       (cmb_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // TRANSACTIONS AND REFERENCE MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    bit write;
    int id;
    int fn;  // function on awuser or aruser
    logic [SAxiAddrW-1:0] addr;
    int len;
    int size;
    logic [1:0] burst;
    logic [63:0] data[$];
    logic [7:0] strb[$];
  } txn_t;

  typedef struct {
    logic [63:0] data;
    logic [1:0]  resp;
  } rbeat_t;

  typedef struct {
    hn_win_req_t req;
    int fn;
  } win_t;

  // register state of each function as the specification gives it
  logic [31:0] m_cc[NumFunctions];
  logic [31:0] m_aqa[NumFunctions];
  logic [63:0] m_asq[NumFunctions];
  logic [63:0] m_acq[NumFunctions];
  bit m_cfs[NumFunctions];  // CSTS.CFS of the VFs
  logic [63:0] m_cmbmsc;
  int cc_writes_expected;
  int cc_writes_seen;

  hn_db_t db_expect[$];
  hn_event_t evt_expect[$];
  win_t msix_expect[$];
  hn_win_req_t cmb_expect[$];
  logic [1:0] b_expect[$];
  int bid_expect[$];
  rbeat_t r_expect[$];
  int rid_expect[$];

  txn_t wr_txn;
  txn_t rd_txn;
  bit wr_busy;
  bit rd_busy;
  int errors;
  int writes_done;
  int reads_done;
  int dbs_seen;
  int dbs_moved;  // doorbells expected on a physical queue other than the function's own
  int evts_seen;
  int bad_dbs_seen;
  int bad_enables_seen;
  int win_seen;
  int vf_win_seen;
  longint cycle;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // Window models answer from the address alone, so the expected read data
  // does not depend on timing.
  function automatic logic [63:0] win_data(bit is_cmb, logic [15:0] a);
    return {16'hA5A5 ^ 16'(is_cmb), a, ~a, 16'h5A5A};
  endfunction

  function automatic bit win_bad(logic [15:0] a);
    return a[8:3] == 6'h3F;
  endfunction

  function automatic logic [SAxiAddrW-1:0] beat_addr(txn_t t, int beat);
    logic [SAxiAddrW-1:0] a;
    logic [SAxiAddrW-1:0] step;
    a = t.addr;
    step = SAxiAddrW'(1) << t.size;
    for (int i = 0; i < beat; i++) a = (a & ~(step - 1)) + step;
    return a;
  endfunction

  function automatic bit cmb_region(logic [SAxiAddrW-1:0] a);
    return Enterprise && a >= 'h10000 && a < 'h18000;
  endfunction

  function automatic bit cmb_off_region(logic [SAxiAddrW-1:0] a);
    return !Enterprise && a >= 'h10000 && a < 'h18000;
  endfunction

  // table at 8000h, one qword of PBA per 64 vectors at C000h
  function automatic bit msix_region(logic [SAxiAddrW-1:0] a);
    return (a >= 'h8000 && a < 'h8000 + 16 * NumVectors) ||
        (a >= 'hC000 && a < 'hC000 + 8 * ((NumVectors + 63) / 64));
  endfunction

  function automatic bit unmapped(logic [SAxiAddrW-1:0] a);
    return a >= 'h8000 && !msix_region(a) && !cmb_region(a) && !cmb_off_region(a);
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] v, logic [3:0] strb);
    logic [31:0] r;
    r = old;
    for (int b = 0; b < 4; b++) if (strb[b]) r[8*b+:8] = v[8*b+:8];
    return r;
  endfunction

  function automatic logic [31:0] cmbsts_value();
    return {31'b0, Enterprise && m_cmbmsc[1] && (m_cmbmsc[63:12] > 52'hF_FFFF_FFFF_FFF8)};
  endfunction

  // The boot build has one controller and ignores the function of an access.
  function automatic int fn_of(txn_t t);
    return SriovEn ? t.fn : 0;
  endfunction

  function automatic bit entry_empty(int f);
    return part[f].num_qp == 0 && part[f].num_vec == 0 && part[f].limit == 0;
  endfunction

  // The PF's CSTS comes from the reset controller. A VF is never made ready by
  // this block yet, so its doorbells are ignored.
  function automatic logic [31:0] csts_of(int f);
    if (f == 0) return {28'h0, csts.shst, csts.cfs, csts.rdy};
    return {30'h0, m_cfs[f], 1'b0};
  endfunction

  function automatic bit ready(int f);
    return f == 0 && csts.rdy;
  endfunction

  function automatic logic [63:0] reg_read(int f, logic [SAxiAddrW-1:0] a);
    logic [SAxiAddrW-1:0] q;
    q = {a[SAxiAddrW-1:3], 3'b000};
    case (q)
      'h00: return (Enterprise ? CapEnterprise : CapBoot) | (64'(Dstrd) << 32);
      'h08: return {32'h0, 32'h0002_0200};
      'h10: return {m_cc[f], 32'h0};
      'h18: return {csts_of(f), 32'h0};
      'h20: return {m_aqa[f], 32'h0};
      'h28: return m_asq[f];
      'h30: return m_acq[f];
      'h38: return (Enterprise && f == 0 && m_cmbmsc[0]) ? {32'h0000_8003, 32'h0001_0000} : 64'h0;
      'h50: return (Enterprise && f == 0) ? m_cmbmsc : 64'h0;
      'h58: return (f == 0) ? {32'h0, cmbsts_value()} : 64'h0;
      'h68: return {32'h0, 32'h0000_001E};
      default: return 64'h0;
    endcase
  endfunction

  // Enable checks of a VF: MPS, CSS, AMS, ASQS, ACQS and an empty entry.
  function automatic void vf_enable(int f);
    logic [5:0] bad;
    bad[0] = m_cc[f][10:7] > 4;
    bad[1] = m_cc[f][6:4] != 0;
    bad[2] = m_cc[f][13:11] > 1;
    bad[3] = m_aqa[f][11:0] == 0;
    bad[4] = m_aqa[f][27:16] == 0;
    bad[5] = entry_empty(f);
    if (bad != 0) begin
      m_cfs[f] = 1'b1;
      evt_expect.push_back('{code: EvtBadEnable, arg: {26'h0, bad}, fn: hn_fn_t'(f)});
    end
  endfunction

  // CSS, MPS and AMS keep their values only when EN is 1 before and after.
  function automatic void reg_write_dword(int f, logic [SAxiAddrW-1:0] d, logic [31:0] v,
                                          logic [3:0] strb);
    case (d)
      'h14: begin
        logic [31:0] n;
        bit was_en;
        was_en = m_cc[f][0];
        n = merge(m_cc[f], v, strb);
        if (m_cc[f][0] && n[0]) m_cc[f] = (m_cc[f] & ~32'h00FF_C001) | (n & 32'h00FF_C001);
        else m_cc[f] = n & 32'h00FF_FFF1;
        if (f == 0) cc_writes_expected++;
        else if (!was_en && m_cc[f][0]) vf_enable(f);
        else if (was_en && !m_cc[f][0]) m_cfs[f] = 1'b0;
      end
      'h24: m_aqa[f] = merge(m_aqa[f], v, strb) & 32'h0FFF_0FFF;
      'h28: m_asq[f][31:0] = merge(m_asq[f][31:0], v, strb) & 32'hFFFF_F000;
      'h2C: m_asq[f][63:32] = merge(m_asq[f][63:32], v, strb);
      'h30: m_acq[f][31:0] = merge(m_acq[f][31:0], v, strb) & 32'hFFFF_F000;
      'h34: m_acq[f][63:32] = merge(m_acq[f][63:32], v, strb);
      'h50:
      if (Enterprise && f == 0) m_cmbmsc[31:0] = merge(m_cmbmsc[31:0], v, strb) & 32'hFFFF_F003;
      'h54: if (Enterprise && f == 0) m_cmbmsc[63:32] = merge(m_cmbmsc[63:32], v, strb);
      default: ;
    endcase
  endfunction

  // Queue y of a function is physical pair Q0 + y, and y not below NQ is
  // dropped with EvtBadDoorbell cause 0.
  function automatic void doorbell(int f, int idx, logic [15:0] value);
    int y;
    y = idx / 2;
    if (SriovEn && y >= int'(part[f].num_qp)) begin
      evt_expect.push_back('{code: EvtBadDoorbell, arg: {idx[0], 3'b000, 12'(y), value},
                           fn: hn_fn_t'(f)});
    end else begin
      hn_db_t e;
      e.qid   = QidW'(SriovEn ? int'(part[f].first_qp) + y : y);
      e.is_cq = idx[0];
      e.value = value;
      db_expect.push_back(e);
      if (SriovEn && part[f].first_qp != 0) dbs_moved++;
    end
  endfunction

  // The whole transaction takes effect at its address handshake, because the
  // block serves one transaction at a time in that order.
  function automatic void model_write(txn_t t);
    bit bad;
    bit slverr;
    bit decerr;
    int f;
    f = fn_of(t);
    bad = (t.burst != 2'b01) || (t.size > 3);
    slverr = bad;
    decerr = 1'b0;
    for (int beat = 0; beat <= t.len; beat++) begin
      logic [SAxiAddrW-1:0] a;
      logic [SAxiAddrW-1:0] q;
      logic [7:0] strb;
      a = beat_addr(t, beat);
      q = {a[SAxiAddrW-1:3], 3'b000};
      strb = t.strb[beat];
      if (bad) continue;
      if (q < 'h1000) begin
        for (int h = 0; h < 2; h++) begin
          if (strb[4*h+:4] != 0)
            reg_write_dword(f, q + 4 * h, t.data[beat][32*h+:32], strb[4*h+:4]);
        end
      end else if (q < 'h8000) begin
        for (int h = 0; h < 2; h++) begin
          int rel;
          int idx;
          rel = int'(q + 4 * h - 'h1000);
          idx = rel / (4 << Dstrd);
          if ((&strb[4*h+:2]) && m_cc[f][0] && ready(
                  f
              ) && (rel % (4 << Dstrd) == 0) && idx / 2 < NumQueues) begin
            doorbell(f, idx, t.data[beat][32*h+:16]);
          end
        end
      end else if (msix_region(q) || (cmb_region(q) && f == 0)) begin
        hn_win_req_t e;
        e.we = 1'b1;
        e.addr = WinAddrW'(q - (msix_region(q) ? 'h8000 : 'h10000));
        e.wdata = t.data[beat];
        e.strb = strb;
        if (msix_region(q)) msix_expect.push_back('{req: e, fn: f});
        else cmb_expect.push_back(e);
        if (win_bad(e.addr)) slverr = 1'b1;
      end else if (cmb_off_region(q)) begin
        slverr = 1'b1;
      end else if (unmapped(q)) begin
        decerr = 1'b1;
      end
    end
    b_expect.push_back(decerr ? AxiDecErr : slverr ? AxiSlvErr : AxiOkay);
    bid_expect.push_back(t.id);
  endfunction

  function automatic void model_read(txn_t t);
    bit bad;
    int f;
    f   = fn_of(t);
    bad = (t.burst != 2'b01) || (t.size > 3);
    for (int beat = 0; beat <= t.len; beat++) begin
      logic [SAxiAddrW-1:0] q;
      rbeat_t e;
      q = {beat_addr(t, beat) [SAxiAddrW-1:3], 3'b000};
      e.data = '0;
      e.resp = AxiOkay;
      if (bad) begin
        e.resp = AxiSlvErr;
      end else if (q < 'h1000) begin
        e.data = reg_read(f, q);
      end else if (msix_region(q) || (cmb_region(q) && f == 0)) begin
        hn_win_req_t w;
        w = '0;
        w.addr = WinAddrW'(q - (msix_region(q) ? 'h8000 : 'h10000));
        if (msix_region(q)) msix_expect.push_back('{req: w, fn: f});
        else cmb_expect.push_back(w);
        e.data = win_data(cmb_region(q), w.addr);
        if (win_bad(w.addr)) e.resp = AxiSlvErr;
      end else if (cmb_off_region(q)) begin
        e.resp = AxiSlvErr;
      end else if (unmapped(q)) begin
        e.resp = AxiDecErr;
      end
      r_expect.push_back(e);
      rid_expect.push_back(t.id);
    end
  endfunction

  // Half the accesses go to the PF. The boot build gets random user bits too.
  function automatic int random_fn();
    if (!SriovEn) return $urandom_range(0, 1);
    if ($urandom_range(0, 1) == 0) return 0;
    return $urandom_range(1, NumFunctions - 1);
  endfunction

  function automatic txn_t random_txn(bit write);
    txn_t t;
    int   pick;
    t.write = write;
    t.id = $urandom_range(0, (1 << SAxiIdW) - 1);
    t.fn = random_fn();
    pick = $urandom_range(0, 99);
    if (pick < 40) t.addr = SAxiAddrW'($urandom_range(0, 'h70));
    else if (pick < 45) t.addr = SAxiAddrW'($urandom_range(0, 'hFFF));
    else if (pick < 55) t.addr = SAxiAddrW'('h1000 + $urandom_range(0, 8 * NumQueues + 32));
    else if (pick < 65) begin
      // doorbells around the function's own queue count
      int y;
      y = int'(part[fn_of(t)].num_qp) + $urandom_range(0, 4) - 3;
      if (y < 0) y = $urandom_range(0, 2);
      t.addr = SAxiAddrW'('h1000 + (2 * y + $urandom_range(0, 1)) * (4 << Dstrd));
    end else if (pick < 70) t.addr = SAxiAddrW'($urandom_range('h1000, 'h7FFF));
    else if (pick < 80) t.addr = SAxiAddrW'($urandom_range('h8000, 'h8000 + 16 * NumVectors + 64));
    else if (pick < 82) t.addr = SAxiAddrW'($urandom_range('h8000, 'hFFFF));
    else if (pick < 86) t.addr = SAxiAddrW'($urandom_range('hC000, 'hC0FF));
    else if (pick < 95) t.addr = SAxiAddrW'($urandom_range('h10000, 'h17FFF));
    else t.addr = SAxiAddrW'($urandom_range('h18000, 'h3FFFF));
    pick = $urandom_range(0, 9);
    t.size = (pick < 6) ? 3 : (pick < 9) ? 2 : $urandom_range(0, 1);
    t.addr = t.addr & ~((SAxiAddrW'(1) << t.size) - 1);
    t.len = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0;
    pick = $urandom_range(0, 29);
    t.burst = (pick == 0) ? 2'b00 : (pick == 1) ? 2'b10 : 2'b01;
    if (pick == 2) t.size = 4;
    for (int beat = 0; beat <= t.len; beat++) begin
      logic [7:0] lanes;
      logic [SAxiAddrW-1:0] a;
      a = beat_addr(t, beat);
      lanes = 8'(((1 << (1 << t.size)) - 1) << (t.size >= 3 ? 0 : a[2:0]));
      if ($urandom_range(0, 4) == 0) lanes = lanes & 8'($urandom());
      t.strb.push_back(lanes);
      t.data.push_back({$urandom(), $urandom()});
    end
    return t;
  endfunction

  // A partition that firmware could commit: entries in function order with
  // random gaps, some of them empty, within the queue pairs, vectors and I/O
  // tags. The boot build gets random bits, which it must ignore.
  function automatic void random_partition();
    int q;
    int v;
    int tags;
    q = 0;
    v = 0;
    tags = NumTags - AdminTagsPerFn * NumFunctions;
    for (int f = 0; f < NumFunctions; f++) begin
      hn_part_t e;
      e = '0;
      if (!SriovEn) begin
        e = hn_part_t'({$urandom(), $urandom()});
      end else if ($urandom_range(0, 4) != 0) begin
        int nq;
        int nv;
        q += $urandom_range(0, 3);
        v += $urandom_range(0, 3);
        nq = (f == 0 && $urandom_range(0, 1) == 0) ? $urandom_range(2, NumQueues / 2) :
            $urandom_range(2, 2 * NumQueues / NumFunctions);
        nv = $urandom_range(1, 2 * NumVectors / NumFunctions);
        if (q + nq <= int'(NumQueues) && v + nv <= int'(NumVectors) && tags > 0) begin
          e.first_qp = QidW'(q);
          e.num_qp = PartCountW'(nq);
          e.first_vec = VecW'(v);
          e.num_vec = PartCountW'(nv);
          e.limit = PartLimitW'($urandom_range(1, (tags + 1) / 2));
          tags -= int'(e.limit);
          q += nq;
          v += nv;
        end
      end
      part[f] = e;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // HOST DRIVER
  // ---------------------------------------------------------------------------
  // The driver runs in the clocked process below, so every simulator sees the
  // handshakes on the same edge as the block does.
  txn_t wr_queue[$];
  txn_t rd_queue[$];
  int   wr_beat;
  bit   aw_done;

  function automatic bit host_idle();
    return !wr_busy && !rd_busy && wr_queue.size() == 0 && rd_queue.size() == 0;
  endfunction

  task automatic wait_host_idle();
    do @(negedge clk); while (!host_idle());
  endtask

  // ---------------------------------------------------------------------------
  // CYCLE CHECKS AND PERIPHERAL MODELS
  // ---------------------------------------------------------------------------
  int msix_delay;
  int cmb_delay;
  bit msix_pending;
  bit cmb_pending;
  hn_win_req_t msix_held;
  hn_win_req_t cmb_held;

  function automatic void check_window(bit is_cmb, hn_win_req_t got, int got_fn);
    hn_win_req_t e;
    int e_fn;
    if (is_cmb ? cmb_expect.size() == 0 : msix_expect.size() == 0) begin
      fail($sformatf("unexpected %s window access at %h", is_cmb ? "CMB" : "MSI-X", got.addr));
      return;
    end
    e_fn = 0;
    if (is_cmb) e = cmb_expect.pop_front();
    else begin
      win_t w;
      w = msix_expect.pop_front();
      e = w.req;
      e_fn = w.fn;
      if (got_fn != e_fn)
        fail($sformatf("MSI-X access of function %0d, expected %0d", got_fn, e_fn));
      if (e_fn != 0) vf_win_seen++;
    end
    if (got.we !== e.we || got.addr !== e.addr || got.strb !== e.strb || (e.we && got.wdata !== e.wdata))
      fail($sformatf(
           "window access we %0d addr %h strb %h data %h, expected we %0d addr %h strb %h data %h",
           got.we,
           got.addr,
           got.strb,
           got.wdata,
           e.we,
           e.addr,
           e.strb,
           e.wdata
           ));
    win_seen++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "cycle limit reached");
    if (!rst_n) begin
      if (awready || arready || wready) fail("ready asserted in reset");
      db_ready <= 1'b0;
      evt_ready <= 1'b0;
      msix_req_ready <= 1'b0;
      cmb_req_ready <= 1'b0;
      msix_rsp_valid <= 1'b0;
      cmb_rsp_valid <= 1'b0;
      bready <= 1'b0;
      rready <= 1'b0;
      msix_pending = 1'b0;
      cmb_pending  = 1'b0;
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      wr_busy = 1'b0;
      rd_busy = 1'b0;
      wr_queue.delete();
      rd_queue.delete();
    end else begin
      // reference model steps at the address handshakes, write first
      if (awvalid && awready) begin
        model_write(wr_txn);
        awvalid <= 1'b0;
      end
      if (arvalid && arready) begin
        model_read(rd_txn);
        arvalid <= 1'b0;
      end

      // write data beats, with random gaps
      if (wr_busy && wr_beat <= wr_txn.len) begin
        if (wvalid && wready) wr_beat++;
        if (wr_beat <= wr_txn.len && ($urandom_range(0, 3) != 0 || (wvalid && !wready))) begin
          wvalid <= 1'b1;
          wdata  <= wr_txn.data[wr_beat];
          wstrb  <= wr_txn.strb[wr_beat];
          wlast  <= (wr_beat == wr_txn.len);
        end else begin
          wvalid <= 1'b0;
        end
      end else begin
        wvalid <= 1'b0;
      end

      // new transactions, a write and a read may start in one cycle
      if (!wr_busy && wr_queue.size() != 0) begin
        wr_txn  = wr_queue.pop_front();
        wr_busy = 1'b1;
        wr_beat = 0;
        awid <= SAxiIdW'(wr_txn.id);
        awaddr <= wr_txn.addr;
        awlen <= AxiLenW'(wr_txn.len);
        awsize <= 3'(wr_txn.size);
        awburst <= wr_txn.burst;
        awuser <= hn_fn_t'(wr_txn.fn);
        awvalid <= 1'b1;
      end
      if (!rd_busy && rd_queue.size() != 0) begin
        rd_txn  = rd_queue.pop_front();
        rd_busy = 1'b1;
        arid <= SAxiIdW'(rd_txn.id);
        araddr <= rd_txn.addr;
        arlen <= AxiLenW'(rd_txn.len);
        arsize <= 3'(rd_txn.size);
        arburst <= rd_txn.burst;
        aruser <= hn_fn_t'(rd_txn.fn);
        arvalid <= 1'b1;
      end

      if (bvalid && bready) begin
        if (b_expect.size() == 0) fail("B without a write");
        else begin
          logic [1:0] e;
          int ei;
          e  = b_expect.pop_front();
          ei = bid_expect.pop_front();
          if (bresp !== e) fail($sformatf("BRESP %0d, expected %0d", bresp, e));
          if (int'(bid) != ei) fail("BID wrong");
        end
        wr_busy = 1'b0;
        writes_done++;
      end
      if (rvalid && rready) begin
        if (r_expect.size() == 0) fail("R without a read");
        else begin
          rbeat_t e;
          int ei;
          e  = r_expect.pop_front();
          ei = rid_expect.pop_front();
          if (rresp !== e.resp)
            fail($sformatf("RRESP %0d, expected %0d at %h", rresp, e.resp, rd_txn.addr));
          else if (rdata !== e.data)
            fail($sformatf("RDATA %h, expected %h (read at %h)", rdata, e.data, rd_txn.addr));
          if (int'(rid) != ei) fail("RID wrong");
          if (rlast !== (r_expect.size() == 0)) fail("RLAST wrong");
          if (rlast) begin
            rd_busy = 1'b0;
            reads_done++;
          end
        end
      end
      bready <= ($urandom_range(0, 3) != 0);
      rready <= ($urandom_range(0, 3) != 0);

      // doorbells
      if (db_valid && db_ready) begin
        if (db_expect.size() == 0) fail($sformatf("unexpected doorbell qid %0d", db.qid));
        else begin
          hn_db_t e;
          e = db_expect.pop_front();
          if (db !== e)
            fail($sformatf(
                 "doorbell %0d/%0d/%h, expected %0d/%0d/%h",
                 db.qid,
                 db.is_cq,
                 db.value,
                 e.qid,
                 e.is_cq,
                 e.value
                 ));
        end
        dbs_seen++;
      end
      db_ready <= ($urandom_range(0, 2) != 0);

      // events, one source in order
      if (evt_valid && !SriovEn) fail("event from the boot build");
      if (evt_valid && evt_ready) begin
        if (evt_expect.size() == 0) fail($sformatf("unexpected event %p", evt));
        else begin
          hn_event_t e;
          e = evt_expect.pop_front();
          if (evt !== e) fail($sformatf("event %p, expected %p", evt, e));
          if (e.code == EvtBadDoorbell) bad_dbs_seen++;
          else bad_enables_seen++;
        end
        evts_seen++;
      end
      evt_ready <= ($urandom_range(0, 3) != 0);

      // register outputs follow the model
      if (!wr_busy || (b_expect.size() == 0 && !bvalid)) begin
        if (cc !== hn_cc_t'(m_cc[0])) fail("cc_o differs from CC of the PF");
        if (aqa !== hn_aqa_t'(m_aqa[0])) fail("aqa_o differs from AQA of the PF");
        if (asq !== m_asq[0] || acq !== m_acq[0]) fail("asq_o or acq_o differs");
        if (cmbmsc !== (Enterprise ? m_cmbmsc : 64'h0)) fail("cmbmsc_o differs");
        for (int f = 0; f < NumFunctions; f++) begin
          if (fn_cc[f] !== hn_cc_t'(m_cc[f])) fail($sformatf("fn_cc_o of function %0d differs", f));
          if (fn_enabled[f] !== (m_cc[f][0] || ready(f)))
            fail($sformatf("fn_enabled_o of function %0d is %b", f, fn_enabled[f]));
        end
      end
      if (cc_write) cc_writes_seen++;

      // windows: one response per request, after a random delay
      msix_rsp_valid <= 1'b0;
      cmb_rsp_valid  <= 1'b0;
      if (msix_req_valid && msix_req_ready) begin
        check_window(1'b0, msix_req, int'(msix_req_fn));
        msix_held = msix_req;
        msix_pending = 1'b1;
        msix_delay = $urandom_range(0, 4);
      end else if (msix_pending) begin
        if (msix_delay == 0) begin
          msix_rsp_valid <= 1'b1;
          msix_rsp.rdata <= msix_held.we ? 64'hDEAD : win_data(1'b0, msix_held.addr);
          msix_rsp.err   <= win_bad(msix_held.addr);
          msix_pending = 1'b0;
        end else msix_delay--;
      end
      if (cmb_req_valid && cmb_req_ready) begin
        if (!Enterprise) fail("CMB window used in the boot build");
        check_window(1'b1, cmb_req, 0);
        cmb_held = cmb_req;
        cmb_pending = 1'b1;
        cmb_delay = $urandom_range(0, 4);
      end else if (cmb_pending) begin
        if (cmb_delay == 0) begin
          cmb_rsp_valid <= 1'b1;
          cmb_rsp.rdata <= cmb_held.we ? 64'hBEEF : win_data(1'b1, cmb_held.addr);
          cmb_rsp.err   <= win_bad(cmb_held.addr);
          cmb_pending = 1'b0;
        end else cmb_delay--;
      end
      msix_req_ready <= ($urandom_range(0, 2) != 0);
      cmb_req_ready  <= ($urandom_range(0, 2) != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCES
  // ---------------------------------------------------------------------------
  task automatic reset_all();
    @(negedge clk);
    rst_n <= 1'b0;
    for (int f = 0; f < NumFunctions; f++) begin
      m_cc[f]  = '0;
      m_aqa[f] = '0;
      m_asq[f] = '0;
      m_acq[f] = '0;
      m_cfs[f] = 1'b0;
    end
    m_cmbmsc = '0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic random_phase(int n);
    for (int i = 0; i < n; i++) begin
      // writes and reads overlap so both orders of address handshakes occur
      if ($urandom_range(0, 1) == 0) wr_queue.push_back(random_txn(1'b1));
      if ($urandom_range(0, 2) == 0) rd_queue.push_back(random_txn(1'b0));
      wait_host_idle();
    end
  endtask

  function automatic txn_t single(bit write, int fn, logic [SAxiAddrW-1:0] a, logic [63:0] v);
    txn_t t;
    t.write = write;
    t.id = 1;
    t.fn = fn;
    t.addr = a;
    t.len = 0;
    t.size = 3;
    t.burst = 2'b01;
    t.data.push_back(v);
    t.strb.push_back(8'hFF);
    return t;
  endfunction

  task automatic write_then_read(logic [SAxiAddrW-1:0] a, logic [63:0] v, int fn = 0);
    wr_queue.push_back(single(1'b1, fn, a, v));
    rd_queue.push_back(single(1'b0, fn, a, v));
    wait_host_idle();
  endtask

  task automatic access (bit write, int fn, logic [SAxiAddrW-1:0] a, logic [63:0] v = '0);
    if (write) wr_queue.push_back(single(1'b1, fn, a, v));
    else rd_queue.push_back(single(1'b0, fn, a, v));
    wait_host_idle();
  endtask

  // SQ tail doorbell of queue y, with the CQ head beside it at a 4-byte stride
  function automatic logic [SAxiAddrW-1:0] sq_doorbell(int y);
    return SAxiAddrW'('h1000 + 2 * y * (4 << Dstrd));
  endfunction

  // Directed function cases, checked by the model like the random ones
  task automatic function_cases();
    int vf_empty;
    int vf_full;
    int vf_other;
    int vf_full_and_pf[2];
    // the boot build sees the same accesses with user bits it ignores
    vf_empty = 1;
    vf_full  = SriovEn ? NumFunctions - 1 : 1;
    vf_other = SriovEn ? NumFunctions / 2 : 1;
    if (SriovEn) begin
      part[0] = '{
          first_qp: QidW'(3),
          num_qp: PartCountW'(5),
          first_vec: VecW'(2),
          num_vec: PartCountW'(4),
          limit: PartLimitW'(10)
      };
      part[vf_empty] = '0;
      part[vf_full] = '{
          first_qp: QidW'(10),
          num_qp: PartCountW'(4),
          first_vec: VecW'(8),
          num_vec: PartCountW'(2),
          limit: PartLimitW'(5)
      };
      part[vf_other] = '{
          first_qp: QidW'(20),
          num_qp: PartCountW'(2),
          first_vec: VecW'(12),
          num_vec: PartCountW'(1),
          limit: PartLimitW'(1)
      };
    end

    // each function keeps its own AQA, ASQ and ACQ
    write_then_read('h20, 64'h001F_001F_0000_0000, vf_empty);
    write_then_read('h20, 64'h0007_0003_0000_0000, vf_full);
    write_then_read('h28, 64'hAAAA_0000_0000_1000, vf_full);
    write_then_read('h30, 64'h5555_0000_0000_2000, vf_other);
    access (1'b0, 0, 'h20);
    access (1'b0, 0, 'h28);

    // enable of a VF with an empty entry, then with bad values as well
    write_then_read('h10, 64'h0046_0001_0000_0000, vf_empty);
    access (1'b0, vf_empty, 'h18);
    access (1'b1, vf_empty, 'h10, 64'h0046_0000_0000_0000);
    access (1'b0, vf_empty, 'h18);
    access (1'b1, vf_empty, 'h10, 64'h0046_0781_0000_0000);
    access (1'b0, vf_empty, 'h18);
    access (1'b1, vf_empty, 'h10, 64'h0);

    // enable of a VF with an entry: no event, not ready, doorbells ignored
    write_then_read('h10, 64'h0046_0001_0000_0000, vf_full);
    access (1'b0, vf_full, 'h18);
    access (1'b1, vf_full, sq_doorbell(1), 64'h0000_0001_0000_0001);

    // CMB of the PF seen from a VF
    vf_full_and_pf = '{0, vf_full};
    access (1'b1, 0, 'h50, 64'h0000_0000_8000_0003);
    foreach (vf_full_and_pf[i]) begin
      access (1'b0, vf_full_and_pf[i], 'h38);
      access (1'b0, vf_full_and_pf[i], 'h50);
      access (1'b0, vf_full_and_pf[i], 'h58);
    end
    access (1'b1, vf_full, 'h50, 64'h0000_0001_0000_0000);
    access (1'b0, 0, 'h50);
    access (1'b1, vf_full, 'h10000, 64'h1111_2222_3333_4444);
    access (1'b0, vf_full, 'h10000);
    access (1'b0, 0, 'h10000);
    access (1'b1, 0, 'h17FF8, 64'h1111_2222_3333_4444);
    access (1'b0, vf_other, 'h17FF8);

    // MSI-X window accesses carry the function and its own offset
    access (1'b1, vf_full, 'h8010, 64'h0000_0001_FEE0_0000);
    access (1'b0, vf_full, 'h8010);
    access (1'b0, vf_other, 'hC000);

    // PF doorbells at the edges of its entry
    write_then_read('h20, 64'h001F_001F_0000_0000);
    write_then_read('h10, 64'h0046_0001_0000_0000);
    csts.rdy = 1'b1;
    for (int y = 0; y <= 6; y++) begin
      access (1'b1, 0, sq_doorbell(y), {16'h0, 16'(y + 40), 16'h0, 16'(y + 20)});
    end
    access (1'b1, 0, sq_doorbell(NumQueues - 1), 64'h0000_0002_0000_0003);
    access (1'b1, 0, sq_doorbell(NumQueues), 64'h0000_0002_0000_0003);
    csts.rdy = 1'b0;
    access (1'b1, 0, 'h10, 64'h0);
  endtask

  initial begin
    txn_t t;
    cycle = 0;
    errors = 0;
    writes_done = 0;
    reads_done = 0;
    dbs_seen = 0;
    dbs_moved = 0;
    evts_seen = 0;
    bad_dbs_seen = 0;
    bad_enables_seen = 0;
    win_seen = 0;
    vf_win_seen = 0;
    cc_writes_expected = 0;
    cc_writes_seen = 0;
    wr_busy = 1'b0;
    rd_busy = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    awuser = '0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
    aruser = '0;
    msix_rsp = '0;
    cmb_rsp = '0;
    csts = '0;
    for (int f = 0; f < NumFunctions; f++) part[f] = part_reset(f);
    rst_n = 1'b0;
    reset_all();

    // a read presented in the first cycle after reset is answered
    t = random_txn(1'b0);
    t.addr = 'h00;
    t.len = 0;
    t.size = 3;
    t.burst = 2'b01;
    rd_queue.push_back(t);
    wait_host_idle();

    // a write and a read of one register presented together: the write goes first
    write_then_read('h28, 64'h1234_5678_9ABC_D000);
    write_then_read('h50, 64'hFFFF_FFFF_FFFF_9003);

    csts.rdy = 1'b0;
    random_phase(NumTxns / 8);
    csts.rdy  = 1'b1;
    csts.shst = 2'b01;
    random_phase(NumTxns / 8);
    csts = '0;

    function_cases();

    // The block reads the entry at each access, so the test may change it
    // between accesses.
    for (int round = 0; round < 4; round++) begin
      random_partition();
      write_then_read('h10, 64'h0046_0001_0000_0000);
      csts.rdy = 1'(round % 2 == 0);
      random_phase(NumTxns / 16);
    end
    csts = '0;

    // reset with a transaction in flight, then an access in the first cycle
    wr_queue.push_back(random_txn(1'b1));
    rd_queue.push_back(random_txn(1'b0));
    repeat ($urandom_range(1, 6)) @(negedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    b_expect.delete();
    bid_expect.delete();
    r_expect.delete();
    rid_expect.delete();
    db_expect.delete();
    evt_expect.delete();
    msix_expect.delete();
    cmb_expect.delete();
    reset_all();
    cc_writes_expected = cc_writes_seen;
    write_then_read('h14, 64'h0046_0001_0000_0000);

    csts.cfs = 1'b1;
    csts.rdy = 1'b1;
    random_partition();
    random_phase(NumTxns / 4);
    repeat (20) @(negedge clk);

    if (db_expect.size() != 0) fail($sformatf("%0d doorbells never forwarded", db_expect.size()));
    if (evt_expect.size() != 0) fail($sformatf("%0d events never raised", evt_expect.size()));
    if (msix_expect.size() != 0 || cmb_expect.size() != 0) fail("window accesses missing");
    if (cc_writes_seen != cc_writes_expected)
      fail($sformatf("%0d cc_write pulses, expected %0d", cc_writes_seen, cc_writes_expected));
    $display("writes %0d, reads %0d, doorbells %0d (%0d moved), window accesses %0d (%0d of VFs)",
             writes_done, reads_done, dbs_seen, dbs_moved, win_seen, vf_win_seen);
    $display("events %0d: bad doorbells %0d, refused enables %0d", evts_seen, bad_dbs_seen,
             bad_enables_seen);
    if (dbs_seen == 0 || win_seen == 0) fail("no doorbell or window traffic");
    if (SriovEn && (dbs_moved == 0 || bad_dbs_seen == 0 || bad_enables_seen == 0 || vf_win_seen == 0))
      fail("function cases not reached");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL with %0d errors", errors);
    $finish;
  end

endmodule
