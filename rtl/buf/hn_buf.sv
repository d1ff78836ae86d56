// Data buffer of eight line-interleaved one-port banks, arbitrated per bank among its requesters.
module hn_buf
  import hn_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        fill_valid_i,
    output logic        fill_ready_o,
    input  hn_buf_req_t fill_i,
    input  logic        drain_valid_i,
    output logic        drain_ready_o,
    input  hn_buf_req_t drain_i,
    output logic        drain_rsp_valid_o,
    output hn_buf_rsp_t drain_rsp_o,
    input  logic        ext_valid_i,
    output logic        ext_ready_o,
    input  hn_buf_req_t ext_i,
    output logic        ext_rsp_valid_o,
    output hn_buf_rsp_t ext_rsp_o,
    input  logic        pi_tb_valid_i,
    output logic        pi_tb_ready_o,
    input  hn_buf_req_t pi_tb_i,
    output logic        pi_tb_rsp_valid_o,
    output hn_buf_rsp_t pi_tb_rsp_o,
    input  logic        pi_fb_valid_i,
    output logic        pi_fb_ready_o,
    input  hn_buf_req_t pi_fb_i,
    output logic        pi_fb_rsp_valid_o,
    output hn_buf_rsp_t pi_fb_rsp_o
);
  `include "hn_assert.svh"

  localparam int unsigned NumPorts = PiEn ? 5 : 3;
  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned PortSlots = 1 << PortW;  // the pick indexes a full power of two
  localparam int unsigned PortFill = 0;
  localparam int unsigned PortDrain = 1;
  localparam int unsigned PortExt = 2;
  localparam int unsigned PortPiTb = 3;  // PI lanes, enterprise build only
  localparam int unsigned PortPiFb = 4;
  localparam int unsigned BankLines = (BufBytes / BufLineBytes) / BufBanks;
  localparam int unsigned RowW = $clog2(BankLines);

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  logic [NumPorts-1:0] port_valid;
  hn_buf_req_t [NumPorts-1:0] port_in;
  hn_buf_req_t [PortSlots-1:0] port_req;
  logic [NumPorts-1:0] port_ready;
  hn_buf_req_t fill_write;
  hn_buf_req_t drain_read;

  // The fill port only writes, and the drain and from-buffer PI ports only read.
  always_comb begin
    fill_write = fill_i;
    fill_write.we = 1'b1;
    drain_read = drain_i;
    drain_read.we = 1'b0;
  end

  if (PiEn) begin : g_pi_in
    hn_buf_req_t pi_fb_read;

    always_comb begin
      pi_fb_read = pi_fb_i;
      pi_fb_read.we = 1'b0;
    end

    assign port_valid = {pi_fb_valid_i, pi_tb_valid_i, ext_valid_i, drain_valid_i, fill_valid_i};
    assign port_in = {pi_fb_read, pi_tb_i, ext_i, drain_read, fill_write};
  end else begin : g_no_pi_in
    assign port_valid = {ext_valid_i, drain_valid_i, fill_valid_i};
    assign port_in = {ext_i, drain_read, fill_write};
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) port_req[port] = port_in[port];
    for (int port = NumPorts; port < PortSlots; port++) port_req[port] = '0;
  end

  // ---------------------------------------------------------------------------
  // BANK ARBITRATION
  // ---------------------------------------------------------------------------
  logic [BufBanks-1:0][NumPorts-1:0] bank_want;
  logic [BufBanks-1:0] bank_any;
  logic [BufBanks-1:0][PortW-1:0] bank_pick;
  logic [BufBanks-1:0][PortW-1:0] bank_last_q;
  logic [BufBanks-1:0] bank_req;
  logic [BufBanks-1:0] bank_we;
  logic [BufBanks-1:0][RowW-1:0] bank_row;
  logic [BufBanks-1:0][LineBits-1:0] bank_wdata;
  logic [BufBanks-1:0][LineDws-1:0] bank_wmask;
  logic [BufBanks-1:0][LineBits-1:0] bank_rdata;

  always_comb begin
    for (int bank = 0; bank < BufBanks; bank++) begin
      for (int port = 0; port < NumPorts; port++) begin
        bank_want[bank][port] = port_valid[port] &&
            (port_req[port].line[BufBankW-1:0] == BufBankW'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < BufBanks; bank++) begin : g_bank
    hn_rr_pick #(
        .N(NumPorts)
    ) u_pick (
        .req_i  (bank_want[bank]),
        .last_i (bank_last_q[bank]),
        .valid_o(bank_any[bank]),
        .idx_o  (bank_pick[bank])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_last_q[bank] <= PortW'(NumPorts - 1);
      end else if (bank_any[bank]) begin
        bank_last_q[bank] <= bank_pick[bank];
      end
    end

    assign bank_req[bank] = bank_any[bank] && rst_ni;
    assign bank_we[bank] = port_req[bank_pick[bank]].we;
    assign bank_row[bank] = port_req[bank_pick[bank]].line[BufLineW-1:BufBankW];
    assign bank_wdata[bank] = port_req[bank_pick[bank]].wdata;
    assign bank_wmask[bank] = port_req[bank_pick[bank]].den;

    hn_ram_1p #(
        .Words(BankLines),
        .Width(LineBits),
        .Lanes(LineDws)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_row[bank]),
        .wdata_i(bank_wdata[bank]),
        .wmask_i(bank_wmask[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // A port is granted when the bank its line sits in picks it.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      port_ready[port] = 1'b0;
      for (int bank = 0; bank < BufBanks; bank++) begin
        if (bank_want[bank][port] && bank_any[bank] && (bank_pick[bank] == PortW'(port))) begin
          port_ready[port] = rst_ni;
        end
      end
    end
  end

  assign fill_ready_o  = port_ready[PortFill];
  assign drain_ready_o = port_ready[PortDrain];
  assign ext_ready_o   = port_ready[PortExt];

  // ---------------------------------------------------------------------------
  // READ RETURN
  // ---------------------------------------------------------------------------
  // Every read takes two cycles, RAM then output register, so each port gets its
  // lines back in request order without a queue.
  logic drain_read_q;
  logic ext_read_q;
  logic [BufBankW-1:0] drain_bank_q;
  logic [BufBankW-1:0] ext_bank_q;
  logic drain_rsp_valid_q;
  logic ext_rsp_valid_q;
  logic [LineBits-1:0] drain_rdata_q;
  logic [LineBits-1:0] ext_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_read_q <= 1'b0;
      ext_read_q <= 1'b0;
      drain_bank_q <= '0;
      ext_bank_q <= '0;
      drain_rsp_valid_q <= 1'b0;
      ext_rsp_valid_q <= 1'b0;
    end else begin
      drain_read_q <= drain_valid_i && drain_ready_o;
      ext_read_q   <= ext_valid_i && ext_ready_o && !ext_i.we;
      if (drain_valid_i && drain_ready_o) drain_bank_q <= drain_i.line[BufBankW-1:0];
      if (ext_valid_i && ext_ready_o) ext_bank_q <= ext_i.line[BufBankW-1:0];
      drain_rsp_valid_q <= drain_read_q;
      ext_rsp_valid_q   <= ext_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_read_q) drain_rdata_q <= bank_rdata[drain_bank_q];
    if (ext_read_q) ext_rdata_q <= bank_rdata[ext_bank_q];
  end

  assign drain_rsp_valid_o = drain_rsp_valid_q;
  assign drain_rsp_o.rdata = drain_rdata_q;
  assign ext_rsp_valid_o   = ext_rsp_valid_q;
  assign ext_rsp_o.rdata   = ext_rdata_q;

  // PI lanes, to-buffer (reads and writes) and from-buffer (reads)
  if (PiEn) begin : g_pi_rsp
    logic tb_read_q;
    logic fb_read_q;
    logic [BufBankW-1:0] tb_bank_q;
    logic [BufBankW-1:0] fb_bank_q;
    logic tb_rsp_valid_q;
    logic fb_rsp_valid_q;
    logic [LineBits-1:0] tb_rdata_q;
    logic [LineBits-1:0] fb_rdata_q;

    assign pi_tb_ready_o = port_ready[PortPiTb];
    assign pi_fb_ready_o = port_ready[PortPiFb];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tb_read_q <= 1'b0;
        fb_read_q <= 1'b0;
        tb_bank_q <= '0;
        fb_bank_q <= '0;
        tb_rsp_valid_q <= 1'b0;
        fb_rsp_valid_q <= 1'b0;
      end else begin
        tb_read_q <= pi_tb_valid_i && pi_tb_ready_o && !pi_tb_i.we;
        fb_read_q <= pi_fb_valid_i && pi_fb_ready_o;
        if (pi_tb_valid_i && pi_tb_ready_o) tb_bank_q <= pi_tb_i.line[BufBankW-1:0];
        if (pi_fb_valid_i && pi_fb_ready_o) fb_bank_q <= pi_fb_i.line[BufBankW-1:0];
        tb_rsp_valid_q <= tb_read_q;
        fb_rsp_valid_q <= fb_read_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (tb_read_q) tb_rdata_q <= bank_rdata[tb_bank_q];
      if (fb_read_q) fb_rdata_q <= bank_rdata[fb_bank_q];
    end

    assign pi_tb_rsp_valid_o = tb_rsp_valid_q;
    assign pi_tb_rsp_o.rdata = tb_rdata_q;
    assign pi_fb_rsp_valid_o = fb_rsp_valid_q;
    assign pi_fb_rsp_o.rdata = fb_rdata_q;
  end else begin : g_no_pi_rsp
    assign pi_tb_ready_o = 1'b0;
    assign pi_fb_ready_o = 1'b0;
    assign pi_tb_rsp_valid_o = 1'b0;
    assign pi_tb_rsp_o = '0;
    assign pi_fb_rsp_valid_o = 1'b0;
    assign pi_fb_rsp_o = '0;

    logic unused_pi;
    assign unused_pi = ^{pi_tb_valid_i, pi_tb_i, pi_fb_valid_i, pi_fb_i};
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(fill_stable_a, fill_valid_i, fill_ready_o, fill_i)
  `HN_ASSERT_STABLE(drain_stable_a, drain_valid_i, drain_ready_o, drain_i)
  `HN_ASSERT_STABLE(ext_stable_a, ext_valid_i, ext_ready_o, ext_i)
  `HN_ASSERT(fill_is_write_a, fill_valid_i |-> fill_i.we)
  `HN_ASSERT(drain_is_read_a, drain_valid_i |-> !drain_i.we)
  logic [NumPorts-1:0] port_go;
  assign port_go = port_valid & port_ready;
  `HN_ASSERT(
      fill_drain_banks_differ_a,
      port_go[PortFill] && port_go[PortDrain] |-> (fill_i.line[BufBankW-1:0] != drain_i.line[BufBankW-1:0]))
  `HN_ASSERT(
      fill_ext_banks_differ_a,
      port_go[PortFill] && port_go[PortExt] |-> (fill_i.line[BufBankW-1:0] != ext_i.line[BufBankW-1:0]))
  `HN_ASSERT(
      drain_ext_banks_differ_a,
      port_go[PortDrain] && port_go[PortExt] |-> (drain_i.line[BufBankW-1:0] != ext_i.line[BufBankW-1:0]))
  `HN_ASSERT(rsp_after_read_a, drain_rsp_valid_o |-> $past(drain_read_q))
  `HN_ASSERT_KNOWN(fill_ready_known_a, fill_ready_o)
  `HN_ASSERT_KNOWN(drain_ready_known_a, drain_ready_o)
  `HN_ASSERT_KNOWN(ext_ready_known_a, ext_ready_o)
  `HN_COVER(fill_ext_conflict_c,
            fill_valid_i && ext_valid_i && (fill_i.line[BufBankW-1:0] == ext_i.line[BufBankW-1:0]))
  `HN_ASSERT(ext_rsp_after_read_a, ext_rsp_valid_o |-> $past(port_go[PortExt] && !ext_i.we, 2))

  if (PiEn) begin : g_pi_checks
    logic [NumPorts-1:0][BufBankW-1:0] port_bank;

    always_comb begin
      for (int port = 0; port < NumPorts; port++) begin
        port_bank[port] = port_in[port].line[BufBankW-1:0];
      end
    end

    `HN_ASSERT_STABLE(pi_tb_stable_a, pi_tb_valid_i, pi_tb_ready_o, pi_tb_i)
    `HN_ASSERT_STABLE(pi_fb_stable_a, pi_fb_valid_i, pi_fb_ready_o, pi_fb_i)
    `HN_ASSERT(pi_fb_is_read_a, pi_fb_valid_i |-> !pi_fb_i.we)
    `HN_ASSERT_KNOWN(pi_tb_ready_known_a, pi_tb_ready_o)
    `HN_ASSERT_KNOWN(pi_fb_ready_known_a, pi_fb_ready_o)

    // Bank exclusivity of each PI lane against every other port
    for (genvar other = 0; other < PortPiTb; other++) begin : g_other
      `HN_ASSERT(tb_banks_differ_a,
                 port_go[PortPiTb] && port_go[other] |-> (port_bank[PortPiTb] != port_bank[other]))
      `HN_ASSERT(fb_banks_differ_a,
                 port_go[PortPiFb] && port_go[other] |-> (port_bank[PortPiFb] != port_bank[other]))
    end
    `HN_ASSERT(
        tb_fb_banks_differ_a,
        port_go[PortPiTb] && port_go[PortPiFb] |-> (port_bank[PortPiTb] != port_bank[PortPiFb]))

    // Each read returns two cycles after its grant, and nothing else returns
    `HN_ASSERT(tb_read_returns_a, port_go[PortPiTb] && !pi_tb_i.we |-> ##2 pi_tb_rsp_valid_o)
    `HN_ASSERT(fb_read_returns_a, port_go[PortPiFb] |-> ##2 pi_fb_rsp_valid_o)
    `HN_ASSERT(tb_rsp_after_read_a,
               pi_tb_rsp_valid_o |-> $past(port_go[PortPiTb] && !pi_tb_i.we, 2))
    `HN_ASSERT(fb_rsp_after_read_a, pi_fb_rsp_valid_o |-> $past(port_go[PortPiFb], 2))

    // PI lanes meeting fill, drain and the external port on one bank
    for (genvar other = 0; other < PortPiTb; other++) begin : g_meet
      `HN_COVER(
          tb_meets_c,
          port_valid[PortPiTb] && port_valid[other] && (port_bank[PortPiTb] == port_bank[other]))
      `HN_COVER(tb_write_meets_c,
                port_valid[PortPiTb] && pi_tb_i.we && port_valid[other] &&
                (port_bank[PortPiTb] == port_bank[other]))
      `HN_COVER(
          fb_meets_c,
          port_valid[PortPiFb] && port_valid[other] && (port_bank[PortPiFb] == port_bank[other]))
    end
  end

`ifndef SYNTHESIS
  // Round robin per bank: a request held on one bank waits for at most one grant of
  // every other port.
  localparam int unsigned WaitW = $clog2(NumPorts + 1);
  logic [NumPorts-1:0][WaitW-1:0] wait_q;
  logic [BufBanks-1:0] bank_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        wait_q[port] <= (port_valid[port] && !port_ready[port]) ? wait_q[port] + 1'b1 : '0;
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_wait
    `HN_ASSERT(wait_bounded_a, 32'(wait_q[port]) < NumPorts)
  end

  always_comb begin
    for (int bank = 0; bank < BufBanks; bank++) bank_full[bank] = &bank_want[bank];
  end
  `HN_COVER(all_ports_one_bank_c, bank_full != '0)
`endif

endmodule
