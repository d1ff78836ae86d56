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
  logic db_valid;
  logic db_ready;
  hn_db_t db;
  logic msix_req_valid;
  logic msix_req_ready;
  hn_win_req_t msix_req;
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
      .db_valid_o      (db_valid),
      .db_ready_i      (db_ready),
      .db_o            (db),
      .msix_req_valid_o(msix_req_valid),
      .msix_req_ready_i(msix_req_ready),
      .msix_req_o      (msix_req),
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

  // register state as the specification gives it
  logic [31:0] m_cc;
  logic [31:0] m_aqa;
  logic [63:0] m_asq;
  logic [63:0] m_acq;
  logic [63:0] m_cmbmsc;
  int cc_writes_expected;
  int cc_writes_seen;

  hn_db_t db_expect[$];
  hn_win_req_t msix_expect[$];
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
  int win_seen;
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

  function automatic logic [63:0] reg_read(logic [SAxiAddrW-1:0] a);
    logic [SAxiAddrW-1:0] q;
    q = {a[SAxiAddrW-1:3], 3'b000};
    case (q)
      'h00: return Enterprise ? CapEnterprise : CapBoot;
      'h08: return {32'h0, 32'h0002_0200};
      'h10: return {m_cc, 32'h0};
      'h18: return {28'h0, csts.shst, csts.cfs, csts.rdy, 32'h0};
      'h20: return {m_aqa, 32'h0};
      'h28: return m_asq;
      'h30: return m_acq;
      'h38: return (Enterprise && m_cmbmsc[0]) ? {32'h0000_8003, 32'h0001_0000} : 64'h0;
      'h50: return Enterprise ? m_cmbmsc : 64'h0;
      'h58: return {32'h0, cmbsts_value()};
      'h68: return {32'h0, 32'h0000_001E};
      default: return 64'h0;
    endcase
  endfunction

  // CSS, MPS and AMS keep their values only when EN is 1 before and after.
  function automatic void reg_write_dword(logic [SAxiAddrW-1:0] d, logic [31:0] v,
                                          logic [3:0] strb);
    case (d)
      'h14: begin
        logic [31:0] n;
        n = merge(m_cc, v, strb);
        if (m_cc[0] && n[0]) m_cc = (m_cc & ~32'h00FF_C001) | (n & 32'h00FF_C001);
        else m_cc = n & 32'h00FF_FFF1;
        cc_writes_expected++;
      end
      'h24: m_aqa = merge(m_aqa, v, strb) & 32'h0FFF_0FFF;
      'h28: m_asq[31:0] = merge(m_asq[31:0], v, strb) & 32'hFFFF_F000;
      'h2C: m_asq[63:32] = merge(m_asq[63:32], v, strb);
      'h30: m_acq[31:0] = merge(m_acq[31:0], v, strb) & 32'hFFFF_F000;
      'h34: m_acq[63:32] = merge(m_acq[63:32], v, strb);
      'h50: if (Enterprise) m_cmbmsc[31:0] = merge(m_cmbmsc[31:0], v, strb) & 32'hFFFF_F003;
      'h54: if (Enterprise) m_cmbmsc[63:32] = merge(m_cmbmsc[63:32], v, strb);
      default: ;
    endcase
  endfunction

  // The whole transaction takes effect at its address handshake, because the
  // block serves one transaction at a time in that order.
  function automatic void model_write(txn_t t);
    bit bad;
    bit slverr;
    bit decerr;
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
          if (strb[4*h+:4] != 0) reg_write_dword(q + 4 * h, t.data[beat][32*h+:32], strb[4*h+:4]);
        end
      end else if (q < 'h8000) begin
        for (int h = 0; h < 2; h++) begin
          int rel;
          int idx;
          rel = int'(q + 4 * h - 'h1000);
          idx = rel / (4 << Dstrd);
          if ((&strb[4*h+:2]) && m_cc[0] && csts.rdy && (rel % (4 << Dstrd) == 0) &&
              idx / 2 < NumQueues) begin
            hn_db_t e;
            e.qid   = QidW'(idx / 2);
            e.is_cq = idx[0];
            e.value = t.data[beat][32*h+:16];
            db_expect.push_back(e);
          end
        end
      end else if (msix_region(q) || cmb_region(q)) begin
        hn_win_req_t e;
        e.we = 1'b1;
        e.addr = WinAddrW'(q - (msix_region(q) ? 'h8000 : 'h10000));
        e.wdata = t.data[beat];
        e.strb = strb;
        if (msix_region(q)) msix_expect.push_back(e);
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
        e.data = reg_read(q);
      end else if (msix_region(q) || cmb_region(q)) begin
        hn_win_req_t w;
        w = '0;
        w.addr = WinAddrW'(q - (msix_region(q) ? 'h8000 : 'h10000));
        if (msix_region(q)) msix_expect.push_back(w);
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

  function automatic txn_t random_txn(bit write);
    txn_t t;
    int   pick;
    t.write = write;
    t.id = $urandom_range(0, (1 << SAxiIdW) - 1);
    pick = $urandom_range(0, 99);
    if (pick < 40) t.addr = SAxiAddrW'($urandom_range(0, 'h70));
    else if (pick < 45) t.addr = SAxiAddrW'($urandom_range(0, 'hFFF));
    else if (pick < 65) t.addr = SAxiAddrW'('h1000 + $urandom_range(0, 8 * NumQueues + 32));
    else if (pick < 70) t.addr = SAxiAddrW'($urandom_range('h1000, 'h7FFF));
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

  function automatic void check_window(bit is_cmb, hn_win_req_t got);
    hn_win_req_t e;
    if (is_cmb ? cmb_expect.size() == 0 : msix_expect.size() == 0) begin
      fail($sformatf("unexpected %s window access at %h", is_cmb ? "CMB" : "MSI-X", got.addr));
      return;
    end
    e = is_cmb ? cmb_expect.pop_front() : msix_expect.pop_front();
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

      // register outputs follow the model
      if (!wr_busy || (b_expect.size() == 0 && !bvalid)) begin
        if (cc !== hn_cc_t'(m_cc)) fail("cc_o differs from CC");
        if (aqa !== hn_aqa_t'(m_aqa)) fail("aqa_o differs from AQA");
        if (asq !== m_asq || acq !== m_acq) fail("asq_o or acq_o differs");
        if (cmbmsc !== (Enterprise ? m_cmbmsc : 64'h0)) fail("cmbmsc_o differs");
      end
      if (cc_write) cc_writes_seen++;

      // windows: one response per request, after a random delay
      msix_rsp_valid <= 1'b0;
      cmb_rsp_valid  <= 1'b0;
      if (msix_req_valid && msix_req_ready) begin
        check_window(1'b0, msix_req);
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
        check_window(1'b1, cmb_req);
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
    m_cc = '0;
    m_aqa = '0;
    m_asq = '0;
    m_acq = '0;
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

  task automatic write_then_read(logic [SAxiAddrW-1:0] a, logic [63:0] v);
    txn_t t;
    t.write = 1'b1;
    t.id = 1;
    t.addr = a;
    t.len = 0;
    t.size = 3;
    t.burst = 2'b01;
    t.data.push_back(v);
    t.strb.push_back(8'hFF);
    wr_queue.push_back(t);
    t.write = 1'b0;
    rd_queue.push_back(t);
    wait_host_idle();
  endtask

  initial begin
    txn_t t;
    cycle = 0;
    errors = 0;
    writes_done = 0;
    reads_done = 0;
    dbs_seen = 0;
    win_seen = 0;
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
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
    msix_rsp = '0;
    cmb_rsp = '0;
    csts = '0;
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
    random_phase(NumTxns / 4);
    csts.rdy  = 1'b1;
    csts.shst = 2'b01;
    random_phase(NumTxns / 4);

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
    msix_expect.delete();
    cmb_expect.delete();
    reset_all();
    cc_writes_expected = cc_writes_seen;
    write_then_read('h14, 64'h0046_0001_0000_0000);

    csts.cfs = 1'b1;
    random_phase(NumTxns / 2);
    repeat (20) @(negedge clk);

    if (db_expect.size() != 0) fail($sformatf("%0d doorbells never forwarded", db_expect.size()));
    if (msix_expect.size() != 0 || cmb_expect.size() != 0) fail("window accesses missing");
    if (cc_writes_seen != cc_writes_expected)
      fail($sformatf("%0d cc_write pulses, expected %0d", cc_writes_seen, cc_writes_expected));
    $display("writes %0d, reads %0d, doorbells %0d, window accesses %0d", writes_done, reads_done,
             dbs_seen, win_seen);
    if (dbs_seen == 0 || win_seen == 0) fail("no doorbell or window traffic");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL with %0d errors", errors);
    $finish;
  end

endmodule
