// Unit testbench of the controller memory buffer behind the manager port (enterprise build).
`timescale 1ns / 1ps

module tb_hn_cmb;
  import hn_pkg::*;

  localparam int unsigned CmbDws = CmbBytes / 4;
  localparam int unsigned Ops = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned errors = 0;

  function automatic void fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic [63:0] cmbmsc = '0;
  logic win_req_valid = 1'b0;
  logic win_req_ready;
  hn_win_req_t win_req = '0;
  logic win_rsp_valid;
  hn_win_rsp_t win_rsp;

  logic [NumArClients-1:0] ar_valid = '0;
  logic [NumArClients-1:0] ar_ready;
  hn_ax_t [NumArClients-1:0] ar = '0;
  logic [NumArClients-1:0] r_valid;
  logic [NumArClients-1:0] r_ready;
  hn_r_t r;
  logic [NumAwClients-1:0] aw_valid = '0;
  logic [NumAwClients-1:0] aw_ready;
  hn_ax_t [NumAwClients-1:0] aw = '0;
  logic [NumAwClients-1:0] w_valid = '0;
  logic [NumAwClients-1:0] w_ready;
  hn_w_t [NumAwClients-1:0] w = '0;
  logic [NumAwClients-1:0] b_valid;
  logic [NumAwClients-1:0] b_ready;
  hn_b_t b;

  logic cmb_ar_valid;
  logic cmb_ar_ready;
  hn_ax_t cmb_ar;
  logic cmb_r_valid;
  logic cmb_r_ready;
  hn_r_t cmb_r;
  logic cmb_aw_valid;
  logic cmb_aw_ready;
  hn_ax_t cmb_aw;
  logic cmb_w_valid;
  logic cmb_w_ready;
  hn_w_t cmb_w;
  logic cmb_b_valid;
  logic cmb_b_ready;
  hn_b_t cmb_b;

  logic m_awvalid;
  logic m_wvalid;
  logic m_arvalid;
  logic m_rready;
  logic m_bready;
  logic r_stall = 1'b0;
  logic evt_valid;
  logic evt_ready = 1'b1;
  hn_event_t evt;

  assign r_ready = {NumArClients{!r_stall}};
  assign b_ready = '1;

  hn_mport u_mport (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ar_valid_i     (ar_valid),
      .ar_ready_o     (ar_ready),
      .ar_i           (ar),
      .r_valid_o      (r_valid),
      .r_ready_i      (r_ready),
      .r_o            (r),
      .aw_valid_i     (aw_valid),
      .aw_ready_o     (aw_ready),
      .aw_i           (aw),
      .w_valid_i      (w_valid),
      .w_ready_o      (w_ready),
      .w_i            (w),
      .b_valid_o      (b_valid),
      .b_ready_i      (b_ready),
      .b_o            (b),
      .m_axi_awid_o   (),
      .m_axi_awaddr_o (),
      .m_axi_awlen_o  (),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_awvalid_o(m_awvalid),
      .m_axi_awready_i(1'b1),
      .m_axi_wdata_o  (),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (),
      .m_axi_wvalid_o (m_wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (m_bready),
      .m_axi_arid_o   (),
      .m_axi_araddr_o (),
      .m_axi_arlen_o  (),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_arvalid_o(m_arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_rid_i    ('0),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  ('0),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (m_rready),
      .cmb_ar_valid_o (cmb_ar_valid),
      .cmb_ar_ready_i (cmb_ar_ready),
      .cmb_ar_o       (cmb_ar),
      .cmb_r_valid_i  (cmb_r_valid),
      .cmb_r_ready_o  (cmb_r_ready),
      .cmb_r_i        (cmb_r),
      .cmb_aw_valid_o (cmb_aw_valid),
      .cmb_aw_ready_i (cmb_aw_ready),
      .cmb_aw_o       (cmb_aw),
      .cmb_w_valid_o  (cmb_w_valid),
      .cmb_w_ready_i  (cmb_w_ready),
      .cmb_w_o        (cmb_w),
      .cmb_b_valid_i  (cmb_b_valid),
      .cmb_b_ready_o  (cmb_b_ready),
      .cmb_b_i        (cmb_b)
  );

  hn_cmb u_cmb (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmbmsc_i       (cmbmsc),
      .win_req_valid_i(win_req_valid),
      .win_req_ready_o(win_req_ready),
      .win_req_i      (win_req),
      .win_rsp_valid_o(win_rsp_valid),
      .win_rsp_o      (win_rsp),
      .ar_valid_i     (cmb_ar_valid),
      .ar_ready_o     (cmb_ar_ready),
      .ar_i           (cmb_ar),
      .r_valid_o      (cmb_r_valid),
      .r_ready_i      (cmb_r_ready),
      .r_o            (cmb_r),
      .aw_valid_i     (cmb_aw_valid),
      .aw_ready_o     (cmb_aw_ready),
      .aw_i           (cmb_aw),
      .w_valid_i      (cmb_w_valid),
      .w_ready_o      (cmb_w_ready),
      .w_i            (cmb_w),
      .b_valid_o      (cmb_b_valid),
      .b_ready_i      (cmb_b_ready),
      .b_o            (cmb_b),
      .evt_valid_o    (evt_valid),
      .evt_ready_i    (evt_ready),
      .evt_o          (evt)
  );

  always @(posedge clk) begin
    if (m_awvalid || m_wvalid || m_arvalid) fail("CMB access reached host memory");
    r_stall   <= ($urandom_range(3, 0) == 0);
    evt_ready <= ($urandom_range(3, 0) != 0);
  end

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  logic [31:0] model[CmbDws];
  int unsigned win_ops = 0;
  int unsigned mgr_reads = 0;
  int unsigned mgr_writes = 0;
  int unsigned range_errors = 0;

  function automatic longint unsigned cba();
    return {cmbmsc[63:12], 12'h000};
  endfunction

  // Every manager access outside the CMB raises one EvtCmbError whose argument
  // is its address minus CBA, modulo the CMB size. A read and a write may fail
  // together, so the events are matched in any order.
  logic [31:0] evt_expected[$];
  int unsigned evt_seen = 0;

  function automatic void expect_event(input longint unsigned addr);
    evt_expected.push_back(32'((addr - cba()) & 64'(CmbBytes - 1)));
  endfunction

  always @(posedge clk) begin
    if (evt_valid && evt_ready) begin
      int idx[$];
      idx = evt_expected.find_first_index(x) with (x == evt.arg);
      if (evt.code != EvtCmbError) fail($sformatf("event code %h", evt.code));
      if (idx.size() == 0) fail($sformatf("unexpected EvtCmbError %h", evt.arg));
      else evt_expected.delete(idx[0]);
      evt_seen++;
    end
  end

  task automatic expect_no_event_left();
    repeat (20) @(posedge clk);
    if (evt_expected.size() != 0) begin
      fail($sformatf("%0d EvtCmbError events missing, first %h", evt_expected.size(),
                     evt_expected[0]));
      evt_expected.delete();
    end
  endtask

  task automatic win_access(input bit we, input int unsigned addr, input logic [63:0] data,
                            input logic [7:0] strb, output logic [63:0] rdata, output bit err);
    int unsigned waited = 0;
    win_req_valid <= 1'b1;
    win_req <= '{we: we, addr: WinAddrW'(addr), wdata: data, strb: strb};
    @(posedge clk);
    while (!win_req_ready) @(posedge clk);
    win_req_valid <= 1'b0;
    @(posedge clk);
    while (!win_rsp_valid) begin
      waited++;
      if (waited > 100) $fatal(1, "window access got no response");
      @(posedge clk);
    end
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
    @(posedge clk);
    if (win_rsp_valid) fail("second window response");
  endtask

  // A manager write of beats lines starting at a host address, from the completion client
  task automatic mgr_write(input longint unsigned addr, input int unsigned beats, output bit err);
    logic [255:0] data[$];
    logic [31:0] strb[$];
    int unsigned waited = 0;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      logic [255:0] d;
      logic [ 31:0] s;
      for (int lane = 0; lane < 8; lane++) begin
        d[lane*32+:32] = $urandom();
        s[lane*4+:4]   = ($urandom_range(2, 0) != 0) ? 4'hF : 4'h0;
      end
      data.push_back(d);
      strb.push_back(s);
    end
    aw_valid[AwCpl] <= 1'b1;
    aw[AwCpl] <= '{id: IdCplBase + 8'(beats), addr: addr, len: AxiLenW'(beats - 1), cmb: 1'b1};
    @(posedge clk);
    while (!aw_ready[AwCpl]) @(posedge clk);
    aw_valid[AwCpl] <= 1'b0;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      w_valid[AwCpl] <= 1'b1;
      w[AwCpl] <= '{data: data[beat], strb: strb[beat], last: beat == beats - 1};
      @(posedge clk);
      while (!w_ready[AwCpl]) @(posedge clk);
    end
    w_valid[AwCpl] <= 1'b0;
    while (!b_valid[AwCpl]) begin
      waited++;
      if (waited > 200) $fatal(1, "CMB write got no response");
      @(posedge clk);
    end
    if (b.id != IdCplBase + 8'(beats)) fail("B with the wrong ID");
    err = (b.resp != AxiOkay);
    if (!err) begin
      longint unsigned offset = addr - cba();
      for (int unsigned beat = 0; beat < beats; beat++) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (strb[beat][lane*4+:4] == 4'hF) begin
            model[(offset/32+beat)*8+lane] = data[beat][lane*32+:32];
          end
        end
      end
    end
    @(posedge clk);
  endtask

  // A manager read from the fetch client, checked against the model
  task automatic mgr_read(input longint unsigned addr, input int unsigned beats,
                          input bit expect_err);
    int unsigned got = 0;
    int unsigned waited = 0;
    longint unsigned offset = addr - cba();
    ar_valid[ArFetch] <= 1'b1;
    ar[ArFetch] <= '{
        id: IdFetchBase + 8'(beats),
        addr: addr,
        len: AxiLenW'(beats - 1),
        cmb: 1'b1
    };
    @(posedge clk);
    while (!ar_ready[ArFetch]) @(posedge clk);
    ar_valid[ArFetch] <= 1'b0;
    while (got < beats) begin
      @(posedge clk);
      waited++;
      if (waited > 300) $fatal(1, "CMB read got no data");
      if (r_valid[ArFetch] && r_ready[ArFetch]) begin
        if (r.id != IdFetchBase + 8'(beats)) fail("R with the wrong ID");
        if (r.last != (got == beats - 1)) fail("RLAST misplaced");
        if (expect_err) begin
          if (r.resp != AxiSlvErr) fail($sformatf("read of %h outside the CMB not refused", addr));
        end else begin
          if (r.resp != AxiOkay) fail($sformatf("read of %h refused", addr));
          for (int lane = 0; lane < 8; lane++) begin
            if (r.data[lane*32+:32] !== model[(offset/32+got)*8+lane]) begin
              fail($sformatf(
                   "CMB read dword %h: got %h, expected %h",
                   (offset / 32 + got) * 8 + lane,
                   r.data[lane*32+:32],
                   model[(offset/32+got)*8+lane]
                   ));
            end
          end
        end
        got++;
      end
      if (|(r_valid & ~(NumArClients'(1) << ArFetch))) fail("R routed to another client");
    end
  endtask

  // CMSE clear, then a CMB that ends past 2^64 (CMBSTS.CBAI): accesses at CBA are refused
  task automatic step_cmb_off();
    logic [63:0] rdata;
    logic [63:0] wdata;
    bit err;
    logic [63:0] saved;
    saved = cmbmsc;
    cmbmsc <= saved & ~64'h2;
    @(posedge clk);
    wdata = {$urandom(), $urandom()};
    win_access(1'b1, 64, wdata, 8'hFF, rdata, err);
    if (err) fail("window write with CMSE clear refused");
    {model[17], model[16]} = wdata;
    expect_event(cba() + 64);
    mgr_read(cba() + 64, 2, 1'b1);
    expect_event(cba() + 32);
    mgr_write(cba() + 32, 1, err);
    if (!err) fail("CMB write with CMSE clear not refused");
    range_errors += 2;
    expect_no_event_left();

    cmbmsc <= 64'hFFFF_FFFF_FFFF_9002;
    @(posedge clk);
    expect_event(cba());
    mgr_read(cba(), 1, 1'b1);
    expect_event(cba() + 96);
    mgr_write(cba() + 96, 2, err);
    if (!err) fail("CMB write past 2^64 not refused");
    range_errors += 2;
    expect_no_event_left();

    // The window stays open, and the contents are kept
    cmbmsc <= saved;
    @(posedge clk);
    win_access(1'b0, 64, '0, '0, rdata, err);
    if (err || rdata !== {model[17], model[16]}) fail("window read after the CMB was off");
    mgr_read(cba(), 4, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    logic [63:0] rdata;
    bit err;
    if (!CmbEn) begin
      $display("boot build has no CMB");
      $display("PASS");
      $finish;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // The window is open with CMBMSC clear
    cmbmsc <= 64'h0000_0000_FFFF_C000;
    @(posedge clk);
    win_access(1'b1, 'h100, 64'h1122_3344_5566_7788, 8'hFF, rdata, err);
    if (err) fail("window write with CMSE clear refused");
    win_access(1'b0, 'h100, '0, '0, rdata, err);
    if (rdata != 64'h1122_3344_5566_7788 || err) fail("window read with CMSE clear");

    // Fill the CMB through the window with CMSE set
    cmbmsc <= 64'h0000_003F_FFFF_C002;  // the window straddles 2^38, the split of the check
    @(posedge clk);
    for (int unsigned qw = 0; qw < CmbBytes / 8; qw++) begin
      logic [63:0] d;
      d = {$urandom(), $urandom()};
      win_access(1'b1, qw * 8, d, 8'hFF, rdata, err);
      if (err) fail("window write refused");
      model[qw*2]   = d[31:0];
      model[qw*2+1] = d[63:32];
    end

    // Window bounds: the last qword is inside, offset 32 KiB and just above are outside
    win_access(1'b0, CmbBytes - 8, '0, '0, rdata, err);
    if (err) fail("window read of the last qword refused");
    if (rdata !== {model[CmbDws-1], model[CmbDws-2]}) fail("window read of the last qword");
    win_access(1'b1, CmbBytes, 64'hDEAD_BEEF_0BAD_F00D, 8'hFF, rdata, err);
    if (!err) fail("window write at offset 32 KiB not refused");
    win_access(1'b0, CmbBytes, '0, '0, rdata, err);
    if (!err) fail("window read at offset 32 KiB not refused");
    if (rdata != 0) fail("window read at offset 32 KiB returned data");
    win_access(1'b0, CmbBytes + 8, '0, '0, rdata, err);
    if (!err) fail("window read above 32 KiB not refused");
    win_access(1'b0, 0, '0, '0, rdata, err);
    if (err || rdata !== {model[1], model[0]}) fail("refused window write changed offset 0");

    for (int op = 0; op < Ops; op++) begin
      automatic int unsigned kind = $urandom_range(5, 0);
      if ($urandom_range(199, 0) == 0) begin
        if ($urandom_range(1, 0) != 0) begin
          cmbmsc <= {$urandom(), $urandom() & 32'hFFFF_F000} | 64'h2;
        end else begin
          cmbmsc <= {26'($urandom()), 38'h3F_FFFF_F000 - 38'($urandom_range(7, 0) * 4096)} | 64'h2;
        end
        @(posedge clk);
      end
      case (kind)
        0, 1: begin
          automatic int unsigned addr = $urandom_range(CmbBytes / 8 - 1, 0) * 8;
          automatic logic [63:0] d = {$urandom(), $urandom()};
          automatic logic [7:0] strb = $urandom();
          automatic bit outside = ($urandom_range(15, 0) == 0);
          if (outside) addr = addr + CmbBytes;
          win_access(1'b1, addr, d, strb, rdata, err);
          if (err != outside) fail($sformatf("window write at %h: err %0d", addr, err));
          if (!outside) begin
            if (&strb[3:0]) model[addr/4] = d[31:0];
            if (&strb[7:4]) model[addr/4+1] = d[63:32];
          end
          win_ops++;
        end
        2: begin
          automatic int unsigned addr = $urandom_range(CmbBytes / 8 - 1, 0) * 8;
          automatic bit outside = ($urandom_range(15, 0) == 0);
          win_access(1'b0, outside ? addr + CmbBytes : addr, '0, '0, rdata, err);
          if (err != outside) fail("window read range");
          if (!outside && rdata !== {model[addr/4+1], model[addr/4]}) begin
            fail($sformatf(
                 "window read at %h: got %h, expected %h",
                 addr,
                 rdata,
                 {
                   model[addr/4+1], model[addr/4]
                 }
                 ));
          end
          win_ops++;
        end
        3, 4: begin
          automatic int unsigned beats = $urandom_range(4, 1);
          automatic int unsigned line = $urandom_range(7, 0) * 128 + $urandom_range(128 - beats, 0);
          automatic bit outside = ($urandom_range(9, 0) == 0);
          automatic longint unsigned addr = cba() + line * 32;
          if (outside)
            addr = ($urandom_range(
                1, 0
            ) != 0) ? cba() + CmbBytes + line * 32 : cba() - 4096 + (line % 128) * 32;
          if (outside) expect_event(addr);
          mgr_write(addr, beats, err);
          if (err != outside) fail($sformatf("CMB write at %h: err %0d", addr, err));
          if (err) range_errors++;
          mgr_writes++;
        end
        default: begin
          automatic int unsigned beats = $urandom_range(4, 1);
          automatic int unsigned line = $urandom_range(7, 0) * 128 + $urandom_range(128 - beats, 0);
          automatic bit outside = ($urandom_range(9, 0) == 0);
          automatic longint unsigned addr = cba() + line * 32 + 4 * $urandom_range(7, 0);
          if (outside) addr = cba() + CmbBytes + line * 32;
          if (outside) expect_event(addr);
          mgr_read(addr, beats, outside);
          if (outside) range_errors++;
          mgr_reads++;
        end
      endcase
    end

    expect_no_event_left();

    // A disabled CMB holds no queue: every manager access is refused with an event
    step_cmb_off();

    // A read and a write outside the CMB at once both raise their event
    for (int i = 0; i < 40; i++) begin
      automatic longint unsigned rd_addr = cba() + CmbBytes + $urandom_range(255, 0) * 32;
      automatic longint unsigned wr_addr = cba() - 32 * $urandom_range(64, 1);
      automatic int unsigned rd_delay = $urandom_range(2, 0);
      automatic int unsigned wr_delay = $urandom_range(2, 0);
      expect_event(rd_addr);
      expect_event(wr_addr);
      fork
        begin
          repeat (rd_delay) @(posedge clk);
          mgr_read(rd_addr, $urandom_range(2, 1), 1'b1);
        end
        begin
          bit wr_err;
          repeat (wr_delay) @(posedge clk);
          mgr_write(wr_addr, $urandom_range(2, 1), wr_err);
          if (!wr_err) fail($sformatf("CMB write at %h below the CMB not refused", wr_addr));
        end
      join
      range_errors += 2;
    end
    expect_no_event_left();

    $display("window %0d, manager reads %0d, writes %0d, refused %0d, events %0d", win_ops,
             mgr_reads, mgr_writes, range_errors, evt_seen);
    if (evt_seen != range_errors) fail("events and refused accesses differ in number");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL with %0d errors", errors);
    $finish;
  end

  always @(posedge clk) if (cycle > 2000000) $fatal(1, "watchdog");

endmodule
