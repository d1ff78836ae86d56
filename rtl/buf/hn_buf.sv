// Data buffer in eight line-interleaved one-port banks shared by fill, drain and the external port.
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
    output hn_buf_rsp_t ext_rsp_o
);
  `include "hn_assert.svh"

  localparam int unsigned NumPorts = 3;
  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned PortSlots = 1 << PortW;  // the pick indexes a full power of two
  localparam int unsigned PortFill = 0;
  localparam int unsigned PortDrain = 1;
  localparam int unsigned PortExt = 2;
  localparam int unsigned BankLines = (BufBytes / BufLineBytes) / BufBanks;
  localparam int unsigned RowW = $clog2(BankLines);

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  logic [NumPorts-1:0] port_valid;
  hn_buf_req_t [PortSlots-1:0] port_req;
  logic [NumPorts-1:0] port_ready;

  // The fill port only writes and the drain port only reads.
  always_comb begin
    port_valid[PortFill] = fill_valid_i;
    port_req[PortFill] = fill_i;
    port_req[PortFill].we = 1'b1;
    port_valid[PortDrain] = drain_valid_i;
    port_req[PortDrain] = drain_i;
    port_req[PortDrain].we = 1'b0;
    port_valid[PortExt] = ext_valid_i;
    port_req[PortExt] = ext_i;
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

endmodule
