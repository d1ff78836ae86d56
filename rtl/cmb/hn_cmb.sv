// Controller memory buffer shared by the BAR0 window and the manager port's CMB side.
module hn_cmb
  import hn_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] cmbmsc_i,

    // BAR0 window
    input  logic        win_req_valid_i,
    output logic        win_req_ready_o,
    input  hn_win_req_t win_req_i,
    output logic        win_rsp_valid_o,
    output hn_win_rsp_t win_rsp_o,

    // Manager side
    input  logic   ar_valid_i,
    output logic   ar_ready_o,
    input  hn_ax_t ar_i,
    output logic   r_valid_o,
    input  logic   r_ready_i,
    output hn_r_t  r_o,
    input  logic   aw_valid_i,
    output logic   aw_ready_o,
    input  hn_ax_t aw_i,
    input  logic   w_valid_i,
    output logic   w_ready_o,
    input  hn_w_t  w_i,
    output logic   b_valid_o,
    input  logic   b_ready_i,
    output hn_b_t  b_o,

    // Accesses that fell outside the CMB
    output logic      evt_valid_o,
    input  logic      evt_ready_i,
    output hn_event_t evt_o
);
  `include "hn_assert.svh"

  localparam int unsigned Lines = CmbBytes / BufLineBytes;
  localparam int unsigned LineW = $clog2(Lines);
  localparam int unsigned OffW = $clog2(CmbBytes);  // 15
  localparam int unsigned PageW = MAxiAddrW - 12;
  localparam int unsigned LowPageW = 16;  // page bits subtracted in the first cycle
  localparam int unsigned HighPageW = PageW - LowPageW;
  localparam int unsigned QwordSel = 2;  // 64-bit words in a line, as a select width
  localparam int unsigned RDepth = 2;
  localparam int unsigned RCntW = $clog2(RDepth + 1);

  // Window bounds check over two cycles: the low bits of the page difference and
  // their borrow first, the upper bits next, because a 52-bit subtract does not fit
  // one cycle.
  // The high half must be zero, so it is compared against the base, or with the
  // borrow tested for being the base plus one, bit by bit, and never subtracted.
  typedef struct packed {
    logic                 on;         // CMSE set and CBAI clear
    logic [LowPageW:0]    low;        // borrow in the top bit
    logic [HighPageW-1:0] addr_high;
    logic [HighPageW-1:0] base_high;
    logic [11:0]          page_off;
  } chk_t;

  function automatic chk_t check_low(input logic [MAxiAddrW-1:0] addr,
                                     input logic [PageW-1:0] base, input logic on);
    chk_t c;
    c.on = on;
    c.low = {1'b0, addr[12+:LowPageW]} - {1'b0, base[LowPageW-1:0]};
    c.addr_high = addr[MAxiAddrW-1-:HighPageW];
    c.base_high = base[PageW-1-:HighPageW];
    c.page_off = addr[11:0];
    return c;
  endfunction

  // a is b plus one where they differ in a run of low bits whose top bit is set
  // in a and the rest in b, or where b wraps to zero.
  function automatic logic is_next(input logic [HighPageW-1:0] a,
                                   input logic [HighPageW-1:0] b);
    logic [HighPageW-1:0] diff;
    diff = a ^ b;
    return diff[0] && ((diff[HighPageW-1:1] & ~diff[HighPageW-2:0]) == '0) &&
        (((a & diff) == (diff & ~(diff >> 1))) || ((a == '0) && (b == '1)));
  endfunction

  function automatic logic check_high(input logic [LowPageW:0] low,
                                      input logic [HighPageW-1:0] addr_high,
                                      input logic [HighPageW-1:0] base_high);
    logic high_zero;
    high_zero = low[LowPageW] ? is_next(addr_high, base_high) : (addr_high == base_high);
    return high_zero && (low[LowPageW-1:OffW-12] == '0);
  endfunction

  // The same check by subtraction, for the assertions
  function automatic logic subtract_check(input logic [LowPageW:0] low,
                                          input logic [HighPageW-1:0] addr_high,
                                          input logic [HighPageW-1:0] base_high);
    return (addr_high - base_high - HighPageW'(low[LowPageW]) == '0) &&
        (low[LowPageW-1:OffW-12] == '0);
  endfunction

  logic [PageW-1:0] base;
  logic cmse;
  logic cbai;
  logic cmb_on;
  assign base = cmbmsc_i[63:12];
  assign cmse = cmbmsc_i[1];

  // Queue accesses follow CMSE as the queue checks do, and CRE only gates
  // register reads. A CMB that ends past 2^64 holds no queue.
  assign cbai = (&cmbmsc_i[63:OffW]) && (cmbmsc_i[OffW-1:12] != '0);
  assign cmb_on = cmse && !cbai;

  logic unused_inputs;
  assign unused_inputs = ^{cmbmsc_i[11:2], cmbmsc_i[0], ar_i.cmb, aw_i.cmb};

  // ---------------------------------------------------------------------------
  // SRAM PORT
  // ---------------------------------------------------------------------------
  logic ram_req;
  logic ram_we;
  logic [LineW-1:0] ram_line;
  logic [LineBits-1:0] ram_wdata;
  logic [LineDws-1:0] ram_wmask;
  logic [LineBits-1:0] ram_rdata;

  hn_ram_1p #(
      .Words(Lines),
      .Width(LineBits),
      .Lanes(LineDws)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_line),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // WINDOW
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WinIdle,
    WinAccess,
    WinRespond
  } win_state_e;

  win_state_e win_state_q;
  hn_win_req_t win_q;
  logic win_err_q;
  logic win_go;
  logic win_ram;
  logic win_rsp_valid_q;
  hn_win_rsp_t win_rsp_q;
  logic win_read_q;
  logic [QwordSel-1:0] win_sel_q;

  assign win_req_ready_o = rst_ni && (win_state_q == WinIdle);
  assign win_go = win_req_valid_i && win_req_ready_o;
  assign win_ram = (win_state_q == WinAccess) && !win_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_state_q <= WinIdle;
      win_q <= '0;
      win_err_q <= 1'b0;
      win_rsp_valid_q <= 1'b0;
      win_rsp_q <= '0;
      win_read_q <= 1'b0;
      win_sel_q <= '0;
    end else begin
      win_rsp_valid_q <= 1'b0;
      win_read_q <= 1'b0;
      case (win_state_q)
        WinIdle: begin
          if (win_go) begin
            win_state_q <= WinAccess;
            win_q <= win_req_i;
            win_err_q <= (win_req_i.addr >= WinAddrW'(CmbBytes));
          end
        end
        WinAccess: begin
          // The window always has the SRAM in this cycle.
          win_state_q <= WinRespond;
          win_read_q  <= win_ram && !win_q.we;
          win_sel_q   <= win_q.addr[3+:QwordSel];
        end
        default: begin
          win_state_q <= WinIdle;
          win_rsp_valid_q <= 1'b1;
          win_rsp_q.err <= win_err_q;
          win_rsp_q.rdata <= win_read_q ? ram_rdata[win_sel_q*SAxiDataW+:SAxiDataW] : '0;
        end
      endcase
    end
  end

  assign win_rsp_valid_o = win_rsp_valid_q;
  assign win_rsp_o = win_rsp_q;

  // ---------------------------------------------------------------------------
  // READS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RdIdle,
    RdCheck,
    RdRun
  } rd_state_e;

  rd_state_e rd_state_q;
  logic [MAxiIdW-1:0] rd_id_q;
  logic [AxiLenW-1:0] rd_len_q;
  chk_t rd_chk_q;
  logic rd_err_q;
  logic rd_err_d;
  logic [OffW-1:0] rd_off;
  logic rd_evt_q;  // event of an access outside the CMB waits
  logic [LineW-1:0] rd_line_q;
  logic [AxiLenW-1:0] rd_left_q;
  logic rd_issue;
  logic rd_ram;
  logic rd_pend_q;
  logic [MAxiIdW-1:0] rd_pend_id_q;
  logic rd_pend_err_q;
  logic rd_pend_last_q;
  logic rd_pend_ram_q;
  hn_r_t r_push;
  logic r_push_ready;
  logic [RCntW-1:0] r_level;
  logic win_busy;
  logic wr_ram;

  assign ar_ready_o = rst_ni && (rd_state_q == RdIdle);
  assign win_busy = (win_state_q == WinAccess);
  assign rd_issue = (rd_state_q == RdRun) && !win_busy && !wr_ram &&
      ((r_level + RCntW'(rd_pend_q)) < RCntW'(RDepth));
  assign rd_ram = rd_issue && !rd_err_q;
  assign rd_err_d = !check_high(rd_chk_q.low, rd_chk_q.addr_high, rd_chk_q.base_high) ||
      !rd_chk_q.on;
  assign rd_off = {rd_chk_q.low[OffW-13:0], rd_chk_q.page_off};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RdIdle;
      rd_id_q <= '0;
      rd_len_q <= '0;
      rd_chk_q <= '0;
      rd_err_q <= 1'b0;
      rd_line_q <= '0;
      rd_left_q <= '0;
      rd_pend_q <= 1'b0;
      rd_pend_id_q <= '0;
      rd_pend_err_q <= 1'b0;
      rd_pend_last_q <= 1'b0;
      rd_pend_ram_q <= 1'b0;
    end else begin
      case (rd_state_q)
        RdIdle: begin
          if (ar_valid_i && ar_ready_o) begin
            rd_state_q <= RdCheck;
            rd_id_q <= ar_i.id;
            rd_len_q <= ar_i.len;
            rd_chk_q <= check_low(ar_i.addr, base, cmb_on);
          end
        end
        RdCheck: begin
          if (!rd_evt_q) begin
            rd_state_q <= RdRun;
            rd_err_q   <= rd_err_d;
            rd_line_q  <= rd_off[OffW-1:5];
            rd_left_q  <= rd_len_q;
          end
        end
        default: begin
          if (rd_issue) begin
            rd_line_q <= rd_line_q + 1'b1;
            rd_left_q <= rd_left_q - 1'b1;
            if (rd_left_q == '0) rd_state_q <= RdIdle;
          end
        end
      endcase

      rd_pend_q <= rd_issue;
      rd_pend_ram_q <= rd_ram;
      if (rd_issue) begin
        rd_pend_id_q   <= rd_id_q;
        rd_pend_err_q  <= rd_err_q;
        rd_pend_last_q <= (rd_left_q == '0);
      end
    end
  end

  assign r_push = '{
          id: rd_pend_id_q,
          data: rd_pend_ram_q ? ram_rdata : '0,
          resp: rd_pend_err_q ? AxiSlvErr : AxiOkay,
          last: rd_pend_last_q
      };

  hn_fifo #(
      .Width($bits(hn_r_t)),
      .Depth(RDepth)
  ) u_r (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(rd_pend_q),
      .push_ready_o(r_push_ready),
      .push_data_i (r_push),
      .pop_valid_o (r_valid_o),
      .pop_ready_i (r_ready_i),
      .pop_data_o  (r_o),
      .level_o     (r_level)
  );

  // ---------------------------------------------------------------------------
  // WRITES
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WrIdle,
    WrCheck,
    WrRun,
    WrResp
  } wr_state_e;

  wr_state_e wr_state_q;
  logic [MAxiIdW-1:0] wr_id_q;
  logic [AxiLenW-1:0] wr_len_q;
  chk_t wr_chk_q;
  logic wr_err_q;
  logic wr_err_d;
  logic [OffW-1:0] wr_off;
  logic wr_evt_q;
  logic [LineW-1:0] wr_line_q;
  logic [AxiLenW-1:0] wr_beat_q;
  logic w_go;
  logic [LineDws-1:0] w_den;
  logic b_valid_q;
  hn_b_t b_q;

  assign aw_ready_o = rst_ni && (wr_state_q == WrIdle);
  assign w_ready_o = rst_ni && (wr_state_q == WrRun) && !win_busy;
  assign w_go = w_valid_i && w_ready_o;
  assign wr_ram = w_go && !wr_err_q;
  assign wr_err_d = !check_high(wr_chk_q.low, wr_chk_q.addr_high, wr_chk_q.base_high) ||
      !wr_chk_q.on;
  assign wr_off = {wr_chk_q.low[OffW-13:0], wr_chk_q.page_off};

  always_comb begin
    for (int lane = 0; lane < LineDws; lane++) w_den[lane] = &w_i.strb[lane*4+:4];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WrIdle;
      wr_id_q <= '0;
      wr_len_q <= '0;
      wr_chk_q <= '0;
      wr_err_q <= 1'b0;
      wr_line_q <= '0;
      wr_beat_q <= '0;
      b_valid_q <= 1'b0;
      b_q <= '0;
    end else begin
      case (wr_state_q)
        WrIdle: begin
          if (aw_valid_i && aw_ready_o) begin
            wr_state_q <= WrCheck;
            wr_id_q <= aw_i.id;
            wr_len_q <= aw_i.len;
            wr_chk_q <= check_low(aw_i.addr, base, cmb_on);
          end
        end
        WrCheck: begin
          if (!wr_evt_q) begin
            wr_state_q <= WrRun;
            wr_err_q   <= wr_err_d;
            wr_line_q  <= wr_off[OffW-1:5];
            wr_beat_q  <= '0;
          end
        end
        WrRun: begin
          if (w_go) begin
            wr_line_q <= wr_line_q + 1'b1;
            wr_beat_q <= wr_beat_q + 1'b1;
            if (w_i.last) begin
              wr_state_q <= WrResp;
              b_valid_q <= 1'b1;
              b_q <= '{id: wr_id_q, resp: wr_err_q ? AxiSlvErr : AxiOkay};
            end
          end
        end
        default: begin
          if (b_ready_i) begin
            b_valid_q  <= 1'b0;
            wr_state_q <= WrIdle;
          end
        end
      endcase
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_o = b_q;

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  // Each side keeps one waiting event, and its next check waits until that
  // event has been taken, so no event is lost when both sides fail together.
  logic [OffW-1:0] rd_evt_off_q;
  logic [OffW-1:0] wr_evt_off_q;
  logic rd_evt_set;
  logic wr_evt_set;
  logic evt_free;
  logic evt_valid_q;
  hn_event_t evt_q;

  assign rd_evt_set = (rd_state_q == RdCheck) && !rd_evt_q && rd_err_d;
  assign wr_evt_set = (wr_state_q == WrCheck) && !wr_evt_q && wr_err_d;
  assign evt_free = !evt_valid_q || evt_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_evt_q <= 1'b0;
      rd_evt_off_q <= '0;
      wr_evt_q <= 1'b0;
      wr_evt_off_q <= '0;
      evt_valid_q <= 1'b0;
      evt_q <= '{code: EvtCmbError, arg: '0, fn: '0};
    end else begin
      if (rd_evt_set) begin
        rd_evt_q <= 1'b1;
        rd_evt_off_q <= rd_off;
      end
      if (wr_evt_set) begin
        wr_evt_q <= 1'b1;
        wr_evt_off_q <= wr_off;
      end

      // reads first
      if (evt_free) begin
        evt_valid_q <= rd_evt_q || wr_evt_q;
        evt_q.code  <= EvtCmbError;
        if (rd_evt_q) begin
          rd_evt_q <= 1'b0;
          evt_q.arg <= 32'(rd_evt_off_q);
        end else if (wr_evt_q) begin
          wr_evt_q <= 1'b0;
          evt_q.arg <= 32'(wr_evt_off_q);
        end
      end
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;

  // ---------------------------------------------------------------------------
  // SRAM SELECT
  // ---------------------------------------------------------------------------
  // The window goes first, then a write beat, then a read beat, so every access is
  // applied in the cycle it wins and a later access sees it.
  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_line = rd_line_q;
    ram_wdata = {(LineBits / SAxiDataW) {win_q.wdata}};
    ram_wmask = '0;
    if (win_ram) begin
      ram_req  = 1'b1;
      ram_we   = win_q.we;
      ram_line = win_q.addr[5+:LineW];
      for (int lane = 0; lane < LineDws; lane++) begin
        ram_wmask[lane] = (QwordSel'(lane / 2) == win_q.addr[3+:QwordSel]) &&
            (&win_q.strb[(lane%2)*4+:4]);
      end
    end else if (wr_ram) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_line = wr_line_q;
      ram_wdata = w_i.data;
      ram_wmask = w_den;
    end else if (rd_ram) begin
      ram_req = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HN_ASSERT_STABLE(r_stable_a, r_valid_o, r_ready_i, r_o)
  `HN_ASSERT_STABLE(b_stable_a, b_valid_o, b_ready_i, b_o)
  `HN_ASSERT(r_room_a, rd_pend_q |-> r_push_ready)
  `HN_ASSERT(rd_high_check_a,
             rd_state_q == RdCheck |-> (rd_err_d == (!subtract_check(rd_chk_q.low, rd_chk_q.addr_high,
                                                                    rd_chk_q.base_high) || !rd_chk_q.on)))
  `HN_ASSERT(wr_high_check_a,
             wr_state_q == WrCheck |-> (wr_err_d == (!subtract_check(wr_chk_q.low, wr_chk_q.addr_high,
                                                                    wr_chk_q.base_high) || !wr_chk_q.on)))
  `HN_ASSERT_STABLE(evt_stable_a, evt_valid_o, evt_ready_i, evt_o)
  `HN_ASSERT(one_ram_user_a, $onehot0({win_ram, wr_ram, rd_ram}))
  `HN_ASSERT(win_one_rsp_a, win_go |-> ##3 win_rsp_valid_o)
  `HN_ASSERT(w_last_matches_a, w_go |-> (w_i.last == (wr_beat_q == wr_len_q)))
  `HN_ASSERT_KNOWN(win_rsp_known_a, win_rsp_valid_o)
  `HN_COVER(cmb_out_of_range_c, (rd_state_q == RdRun) && rd_err_q)
  `HN_COVER(evt_both_sides_c, rd_evt_set && wr_evt_set)

endmodule
