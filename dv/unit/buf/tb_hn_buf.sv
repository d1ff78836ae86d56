// Self-checking testbench of the data buffer: random traffic on every port against a memory model.
`timescale 1ns / 1ps

module tb_hn_buf;
  import hn_pkg::*;

  localparam int unsigned AllPorts = 5;
  localparam int unsigned NumPorts = PiEn ? 5 : 3;  // the PI lanes exist in the enterprise build
  localparam int unsigned PortFill = 0;
  localparam int unsigned PortDrain = 1;
  localparam int unsigned PortExt = 2;
  localparam int unsigned PortPiTb = 3;
  localparam int unsigned PortPiFb = 4;
  localparam int unsigned Lines = BufBytes / BufLineBytes;
  localparam int unsigned Rows = Lines / BufBanks;
  localparam int unsigned ReadLatency = 2;  // grant to response
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned HotCycles = 2000;
  localparam longint unsigned Watchdog = 400000;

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
  logic [AllPorts-1:0] valid;
  hn_buf_req_t req[AllPorts];
  logic [AllPorts-1:0] ready;
  logic [AllPorts-1:0] rsp_valid;
  hn_buf_rsp_t rsp[AllPorts];

  // The fill port returns nothing
  assign rsp_valid[PortFill] = 1'b0;
  assign rsp[PortFill] = '0;

  hn_buf u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fill_valid_i     (valid[PortFill]),
      .fill_ready_o     (ready[PortFill]),
      .fill_i           (req[PortFill]),
      .drain_valid_i    (valid[PortDrain]),
      .drain_ready_o    (ready[PortDrain]),
      .drain_i          (req[PortDrain]),
      .drain_rsp_valid_o(rsp_valid[PortDrain]),
      .drain_rsp_o      (rsp[PortDrain]),
      .ext_valid_i      (valid[PortExt]),
      .ext_ready_o      (ready[PortExt]),
      .ext_i            (req[PortExt]),
      .ext_rsp_valid_o  (rsp_valid[PortExt]),
      .ext_rsp_o        (rsp[PortExt]),
      .pi_tb_valid_i    (valid[PortPiTb]),
      .pi_tb_ready_o    (ready[PortPiTb]),
      .pi_tb_i          (req[PortPiTb]),
      .pi_tb_rsp_valid_o(rsp_valid[PortPiTb]),
      .pi_tb_rsp_o      (rsp[PortPiTb]),
      .pi_fb_valid_i    (valid[PortPiFb]),
      .pi_fb_ready_o    (ready[PortPiFb]),
      .pi_fb_i          (req[PortPiFb]),
      .pi_fb_rsp_valid_o(rsp_valid[PortPiFb]),
      .pi_fb_rsp_o      (rsp[PortPiFb])
  );

  // ---------------------------------------------------------------------------
  // MEMORY MODEL
  // ---------------------------------------------------------------------------
  // Dwords not written since the last rst_ni are unknown and not compared.
  logic [LineBits-1:0] mem[Lines];
  logic [LineDws-1:0] known[Lines];

  typedef struct {
    longint unsigned     due;
    logic [LineBits-1:0] data;
    logic [LineDws-1:0]  known;
    logic [BufLineW-1:0] line;
  } read_t;

  read_t pending[AllPorts][$];
  int unsigned grants[AllPorts];
  int unsigned reads_checked[AllPorts];
  int unsigned writes_done[AllPorts];
  int unsigned waited[AllPorts];
  int unsigned max_wait[AllPorts];
  int unsigned bank_meets = 0;

  function automatic bit port_writes(input int unsigned port, input hn_buf_req_t r);
    if (port == PortFill) return 1'b1;
    if ((port == PortDrain) || (port == PortPiFb)) return 1'b0;
    return r.we;
  endfunction

  // Everything below samples the values from before the clock edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < AllPorts; port++) begin
        pending[port].delete();
        waited[port] = 0;
        if (ready[port] === 1'b1) fail($sformatf("port %0d ready during rst_ni", port));
      end
    end else begin
      // Requests taken at this edge: reads see the memory before this edge's writes, which
      // never share a bank with them
      logic [BufBanks-1:0] banks_taken;
      banks_taken = '0;
      for (int port = 0; port < AllPorts; port++) begin
        if ((port >= NumPorts) && ((ready[port] !== 1'b0) || (rsp_valid[port] !== 1'b0))) begin
          fail($sformatf("port %0d, not in this build, is active", port));
        end
        if (valid[port] && (ready[port] === 1'b1)) begin
          logic [BufBankW-1:0] bank;
          bank = req[port].line[BufBankW-1:0];
          if (banks_taken[bank]) fail($sformatf("two requests taken on bank %0d", bank));
          banks_taken[bank] = 1'b1;
          if (!port_writes(port, req[port])) begin
            pending[port].push_back('{
                due: cycle + ReadLatency,
                data: mem[req[port].line],
                known: known[req[port].line],
                line: req[port].line
            });
          end
        end
      end
      for (int port = 0; port < AllPorts; port++) begin
        if (valid[port] && (ready[port] === 1'b1)) begin
          grants[port]++;
          if (port_writes(port, req[port])) begin
            for (int dw = 0; dw < LineDws; dw++) begin
              if (req[port].den[dw]) begin
                mem[req[port].line][32*dw+:32] = req[port].wdata[32*dw+:32];
                known[req[port].line][dw] = 1'b1;
              end
            end
            writes_done[port]++;
          end
        end
      end

      // Round robin per bank: a held request waits for at most one grant of every
      // other port
      for (int port = 0; port < NumPorts; port++) begin
        if (valid[port] && (ready[port] !== 1'b1)) begin
          waited[port]++;
          if (waited[port] > max_wait[port]) max_wait[port] = waited[port];
          if (waited[port] >= NumPorts) begin
            fail($sformatf("port %0d waited %0d cycles on one bank", port, waited[port]));
          end
        end else begin
          waited[port] = 0;
        end
        for (int other = 0; other < NumPorts; other++) begin
          if ((other != port) && valid[port] && valid[other] &&
              (req[port].line[BufBankW-1:0] == req[other].line[BufBankW-1:0])) begin
            bank_meets++;
          end
        end
      end

      // Read data, in request order and exactly two cycles after the grant
      for (int port = 0; port < AllPorts; port++) begin
        if (rsp_valid[port] === 1'b1) begin
          if ((pending[port].size() == 0) || (pending[port][0].due != cycle)) begin
            fail($sformatf("port %0d read data with no read due", port));
          end else begin
            read_t r;
            r = pending[port].pop_front();
            for (int dw = 0; dw < LineDws; dw++) begin
              if (r.known[dw] && (rsp[port].rdata[32*dw+:32] !== r.data[32*dw+:32])) begin
                fail($sformatf("port %0d line %0d dword %0d read %h, expected %h", port, r.line,
                               dw, rsp[port].rdata[32*dw+:32], r.data[32*dw+:32]));
              end
            end
            reads_checked[port]++;
          end
        end else if (rsp_valid[port] !== 1'b0) begin
          fail($sformatf("port %0d response valid unknown", port));
        end
        if ((pending[port].size() != 0) && (pending[port][0].due <= cycle) &&
            (rsp_valid[port] !== 1'b1)) begin
          fail($sformatf("port %0d read of line %0d not returned", port, pending[port][0].line));
          void'(pending[port].pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUESTERS
  // ---------------------------------------------------------------------------
  // Traffic modes: spread over every bank, every port on one bank, or two banks.
  typedef enum int {
    ModeIdle,
    ModeFill,
    ModeSpread,
    ModeHot,
    ModeTwoBanks
  } mode_e;

  mode_e mode = ModeIdle;
  bit fill_done = 1'b0;
  int unsigned max_gap = 3;
  logic [BufBankW-1:0] hot_bank = '0;

  function automatic hn_buf_req_t random_req(input int unsigned port);
    hn_buf_req_t r;
    logic [BufBankW-1:0] bank;
    logic [BufLineW-BufBankW-1:0] row;
    row = ($urandom_range(3, 0) == 0) ? (BufLineW - BufBankW)'($urandom_range(3, 0)) :
        (BufLineW - BufBankW)'($urandom_range(Rows - 1, 0));
    unique case (mode)
      ModeHot: bank = hot_bank;
      ModeTwoBanks: bank = hot_bank + BufBankW'($urandom_range(1, 0));
      default: bank = BufBankW'($urandom());
    endcase
    r.line = {row, bank};
    for (int dw = 0; dw < LineDws; dw++) r.wdata[32*dw+:32] = $urandom();
    unique case (port)
      PortFill: begin
        r.we  = 1'b1;
        r.den = ($urandom_range(1, 0) == 0) ? '1 : LineDws'($urandom());
      end
      PortDrain, PortPiFb: begin
        r.we  = 1'b0;
        r.den = '0;
      end
      default: begin
        r.we  = ($urandom_range(2, 0) == 0);
        r.den = r.we ? LineDws'($urandom()) : '0;
      end
    endcase
    return r;
  endfunction

  // Each port has its own driver and variables, so no two processes write parts of one
  // variable in a time step, which the Verilator build commits in source order. One offer
  // at a time, held until taken. Back-to-back offers keep valid high.
  for (genvar port = 0; port < AllPorts; port++) begin : g_port
    logic offer = 1'b0;
    hn_buf_req_t offer_req = '0;

    assign valid[port] = offer;
    assign req[port] = offer_req;

    if (port < NumPorts) begin : g_driver
      initial begin
        int unsigned gap;
        forever begin
          if (mode == ModeIdle) begin
            @(posedge clk);
          end else if (mode == ModeFill) begin
            // The fill port writes every line whole, others idle
            if ((port == PortFill) && !fill_done) begin
              for (int line = 0; line < Lines; line++) begin
                hn_buf_req_t r;
                r.we = 1'b1;
                r.line = BufLineW'(line);
                r.den = '1;
                for (int dw = 0; dw < LineDws; dw++) r.wdata[32*dw+:32] = $urandom();
                offer <= 1'b1;
                offer_req <= r;
                @(posedge clk);
                while (ready[port] !== 1'b1) @(posedge clk);
              end
              offer <= 1'b0;
              fill_done = 1'b1;
            end else begin
              @(posedge clk);
            end
          end else begin
            gap = (mode == ModeHot) ? 0 : $urandom_range(max_gap, 0);
            if (gap != 0) begin
              offer <= 1'b0;
              repeat (gap) @(posedge clk);
            end
            if ((mode != ModeIdle) && (mode != ModeFill)) begin
              offer <= 1'b1;
              offer_req <= random_req(port);
              @(posedge clk);
              while (ready[port] !== 1'b1) @(posedge clk);
            end
            if (mode == ModeIdle) offer <= 1'b0;
          end
        end
      end
    end
  end

  task automatic fill_all();
    fill_done = 1'b0;
    mode = ModeFill;
    wait (fill_done);
    @(posedge clk);
    mode = ModeIdle;
  endtask

  // Offers stop, and every read returns
  task automatic settle();
    mode = ModeIdle;
    repeat (NumPorts * 4 + ReadLatency + 2) @(posedge clk);
    for (int port = 0; port < AllPorts; port++) begin
      if (valid[port]) fail($sformatf("port %0d still offering after the traffic stopped", port));
      if (pending[port].size() != 0) fail($sformatf("port %0d reads never returned", port));
    end
  endtask

  // Every port on one bank, always offering: each gets the same share
  task automatic hot_bank_share();
    int unsigned start_grants[AllPorts];
    int unsigned share;
    hot_bank = BufBankW'($urandom());
    mode = ModeHot;
    repeat (20) @(posedge clk);
    for (int port = 0; port < AllPorts; port++) start_grants[port] = grants[port];
    repeat (HotCycles) @(posedge clk);
    for (int port = 0; port < NumPorts; port++) begin
      share = grants[port] - start_grants[port];
      if ((share + 1 < HotCycles / NumPorts) || (share > HotCycles / NumPorts + 1)) begin
        fail($sformatf("port %0d got %0d of %0d grants on one bank", port, share, HotCycles));
      end
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    for (int line = 0; line < Lines; line++) known[line] = '0;
    for (int port = 0; port < AllPorts; port++) begin
      grants[port] = 0;
      reads_checked[port] = 0;
      writes_done[port] = 0;
      waited[port] = 0;
      max_wait[port] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fill_all();

    // Random traffic over every bank, then at the highest rate
    mode = ModeSpread;
    repeat (RandomCycles / 2) @(posedge clk);
    max_gap = 0;
    repeat (RandomCycles / 2) @(posedge clk);
    settle();
    max_gap = 3;

    hot_bank_share();
    hot_bank_share();
    mode = ModeTwoBanks;
    hot_bank = BufBankW'($urandom());
    repeat (RandomCycles / 4) @(posedge clk);
    settle();

    // rst_ni in mid-traffic: reads in flight are dropped, no port is ready, and offers
    // held across it are taken from the first cycle after
    mode = ModeSpread;
    max_gap = 1;
    repeat (500) @(posedge clk);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    for (int line = 0; line < Lines; line++) known[line] = '0;
    rst_n <= 1'b1;
    repeat (RandomCycles / 4) @(posedge clk);
    settle();
    max_gap = 3;
    fill_all();
    mode = ModeSpread;
    repeat (RandomCycles / 4) @(posedge clk);
    settle();

    for (int port = 0; port < NumPorts; port++) begin
      $display("port %0d: %0d grants, %0d reads checked, %0d writes, longest wait %0d", port,
               grants[port], reads_checked[port], writes_done[port], max_wait[port]);
      if (grants[port] == 0) fail($sformatf("port %0d never granted", port));
      if ((port != PortFill) && (reads_checked[port] == 0)) begin
        fail($sformatf("port %0d never read", port));
      end
      if ((port == PortExt || port == PortPiTb) && (writes_done[port] == 0)) begin
        fail($sformatf("port %0d never wrote", port));
      end
      if (max_wait[port] == 0) fail($sformatf("port %0d never waited for a bank", port));
    end
    if (bank_meets == 0) fail("no two ports ever met on a bank");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL with %0d errors", errors);
    $finish;
  end

  always @(posedge clk) if (cycle > Watchdog) $fatal(1, "watchdog");

endmodule
