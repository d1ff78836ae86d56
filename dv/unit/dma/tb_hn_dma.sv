// Unit testbench of the data mover with the data buffer and the manager port.
`timescale 1ns / 1ps

module tb_hn_dma;
  import hn_pkg::*;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  localparam int unsigned BufDws = BufBytes / 4;
  localparam int unsigned Lines = BufBytes / BufLineBytes;
  localparam longint unsigned Watchdog = 400000;
  localparam int unsigned ReqTimeout = 60000;

  // Host memory behaviour, changed per phase
  int unsigned lat_min = 4;
  int unsigned lat_max = 600;
  int unsigned ar_stall = 20;  // percent of cycles with ready low
  int unsigned r_stall = 15;
  int unsigned aw_stall = 20;
  int unsigned w_stall = 15;
  int unsigned b_stall = 15;
  int unsigned rerr_pct = 0;  // bursts answered with SLVERR
  int unsigned berr_pct = 0;
  int unsigned done_stall = 20;
  int unsigned desc_stall = 10;
  int unsigned ext_stall = 10;
  bit r_in_order = 1'b0;  // oldest due burst first instead of a random one
  int unsigned cmb_r_pct = 0;  // cycles with a new CMB return offered

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  hn_ctrl_t ctrl;
  logic desc_valid = 1'b0;
  logic desc_ready;
  hn_desc_t desc = '0;
  logic done_valid;
  logic done_ready;
  hn_data_done_t done;

  logic [NumArClients-1:0] ar_valid;
  logic [NumArClients-1:0] ar_ready;
  hn_ax_t [NumArClients-1:0] ar;
  logic [NumArClients-1:0] r_valid;
  logic [NumArClients-1:0] r_ready;
  hn_r_t r;
  logic [NumAwClients-1:0] aw_valid;
  logic [NumAwClients-1:0] aw_ready;
  hn_ax_t [NumAwClients-1:0] aw;
  logic [NumAwClients-1:0] w_valid;
  logic [NumAwClients-1:0] w_ready;
  hn_w_t [NumAwClients-1:0] w;
  logic [NumAwClients-1:0] b_valid;
  logic [NumAwClients-1:0] b_ready;
  hn_b_t b;

  logic fill_valid;
  logic fill_ready;
  hn_buf_req_t fill;
  logic drain_valid;
  logic drain_ready;
  hn_buf_req_t drain;
  logic drain_rsp_valid;
  hn_buf_rsp_t drain_rsp;
  logic ext_valid = 1'b0;
  logic ext_ready;
  hn_buf_req_t ext = '0;
  logic ext_rsp_valid;
  hn_buf_rsp_t ext_rsp;
  logic dma_idle;

  logic [MAxiIdW-1:0] m_awid;
  logic [MAxiAddrW-1:0] m_awaddr;
  logic [AxiLenW-1:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awvalid;
  logic m_awready;
  logic [MAxiDataW-1:0] m_wdata;
  logic [MAxiStrbW-1:0] m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_wready;
  logic [MAxiIdW-1:0] m_bid;
  logic [1:0] m_bresp;
  logic m_bvalid;
  logic m_bready;
  logic [MAxiIdW-1:0] m_arid;
  logic [MAxiAddrW-1:0] m_araddr;
  logic [AxiLenW-1:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arvalid;
  logic m_arready;
  logic [MAxiIdW-1:0] m_rid;
  logic [MAxiDataW-1:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;
  logic m_rvalid;
  logic m_rready;

  logic cmb_ar_valid;
  hn_ax_t cmb_ar;
  logic cmb_r_valid = 1'b0;
  logic cmb_r_ready;
  hn_r_t cmb_r = '0;
  logic cmb_aw_valid;
  hn_ax_t cmb_aw;
  logic cmb_w_valid;
  hn_w_t cmb_w;
  logic cmb_b_ready;
  logic land_valid;
  logic [PiSlotW-1:0] land_slot;
  logic [BufLineW:0] land_line;

  hn_dma u_dma (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .desc_valid_i     (desc_valid),
      .desc_ready_o     (desc_ready),
      .desc_i           (desc),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done),
      .ar_valid_o       (ar_valid[ArDma]),
      .ar_ready_i       (ar_ready[ArDma]),
      .ar_o             (ar[ArDma]),
      .r_valid_i        (r_valid[ArDma]),
      .r_ready_o        (r_ready[ArDma]),
      .r_i              (r),
      .aw_valid_o       (aw_valid[AwDma]),
      .aw_ready_i       (aw_ready[AwDma]),
      .aw_o             (aw[AwDma]),
      .w_valid_o        (w_valid[AwDma]),
      .w_ready_i        (w_ready[AwDma]),
      .w_o              (w[AwDma]),
      .b_valid_i        (b_valid[AwDma]),
      .b_ready_o        (b_ready[AwDma]),
      .b_i              (b),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready),
      .fill_o           (fill),
      .drain_valid_o    (drain_valid),
      .drain_ready_i    (drain_ready),
      .drain_o          (drain),
      .drain_rsp_valid_i(drain_rsp_valid),
      .drain_rsp_i      (drain_rsp),
      .land_valid_o     (land_valid),
      .land_slot_o      (land_slot),
      .land_line_o      (land_line),
      .idle_o           (dma_idle)
  );

  hn_buf u_buf (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fill_valid_i     (fill_valid),
      .fill_ready_o     (fill_ready),
      .fill_i           (fill),
      .drain_valid_i    (drain_valid),
      .drain_ready_o    (drain_ready),
      .drain_i          (drain),
      .drain_rsp_valid_o(drain_rsp_valid),
      .drain_rsp_o      (drain_rsp),
      .ext_valid_i      (ext_valid),
      .ext_ready_o      (ext_ready),
      .ext_i            (ext),
      .ext_rsp_valid_o  (ext_rsp_valid),
      .ext_rsp_o        (ext_rsp),
      .pi_tb_valid_i    (1'b0),
      .pi_tb_ready_o    (),
      .pi_tb_i          ('0),
      .pi_tb_rsp_valid_o(),
      .pi_tb_rsp_o      (),
      .pi_fb_valid_i    (1'b0),
      .pi_fb_ready_o    (),
      .pi_fb_i          ('0),
      .pi_fb_rsp_valid_o(),
      .pi_fb_rsp_o      ()
  );

  // The other manager clients stay quiet and always take their responses.
  for (genvar client = 0; client < NumArClients; client++) begin : g_ar_idle
    if (client != ArDma) begin : g_idle
      assign ar_valid[client] = 1'b0;
      assign ar[client] = '0;
      assign r_ready[client] = 1'b1;
    end
  end
  for (genvar client = 0; client < NumAwClients; client++) begin : g_aw_idle
    if (client != AwDma) begin : g_idle
      assign aw_valid[client] = 1'b0;
      assign aw[client] = '0;
      assign w_valid[client] = 1'b0;
      assign w[client] = '0;
      assign b_ready[client] = 1'b1;
    end
  end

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
      .m_axi_awid_o   (m_awid),
      .m_axi_awaddr_o (m_awaddr),
      .m_axi_awlen_o  (m_awlen),
      .m_axi_awsize_o (m_awsize),
      .m_axi_awburst_o(m_awburst),
      .m_axi_awvalid_o(m_awvalid),
      .m_axi_awready_i(m_awready),
      .m_axi_wdata_o  (m_wdata),
      .m_axi_wstrb_o  (m_wstrb),
      .m_axi_wlast_o  (m_wlast),
      .m_axi_wvalid_o (m_wvalid),
      .m_axi_wready_i (m_wready),
      .m_axi_bid_i    (m_bid),
      .m_axi_bresp_i  (m_bresp),
      .m_axi_bvalid_i (m_bvalid),
      .m_axi_bready_o (m_bready),
      .m_axi_arid_o   (m_arid),
      .m_axi_araddr_o (m_araddr),
      .m_axi_arlen_o  (m_arlen),
      .m_axi_arsize_o (m_arsize),
      .m_axi_arburst_o(m_arburst),
      .m_axi_arvalid_o(m_arvalid),
      .m_axi_arready_i(m_arready),
      .m_axi_rid_i    (m_rid),
      .m_axi_rdata_i  (m_rdata),
      .m_axi_rresp_i  (m_rresp),
      .m_axi_rlast_i  (m_rlast),
      .m_axi_rvalid_i (m_rvalid),
      .m_axi_rready_o (m_rready),
      .cmb_ar_valid_o (cmb_ar_valid),
      .cmb_ar_ready_i (1'b0),
      .cmb_ar_o       (cmb_ar),
      .cmb_r_valid_i  (cmb_r_valid),
      .cmb_r_ready_o  (cmb_r_ready),
      .cmb_r_i        (cmb_r),
      .cmb_aw_valid_o (cmb_aw_valid),
      .cmb_aw_ready_i (1'b0),
      .cmb_aw_o       (cmb_aw),
      .cmb_w_valid_o  (cmb_w_valid),
      .cmb_w_ready_i  (1'b0),
      .cmb_w_o        (cmb_w),
      .cmb_b_valid_i  (1'b0),
      .cmb_b_ready_o  (cmb_b_ready),
      .cmb_b_i        ('0)
  );

  // ---------------------------------------------------------------------------
  // ERRORS
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;

  function automatic void fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  class req_c;
    int unsigned tag;
    int unsigned gen;
    int unsigned reqid;
    bit fw;
    bit to_host;
    longint unsigned haddr[$];
    int unsigned dlen[$];  // bytes
    int unsigned dbuf[$];  // buffer byte address
    bit dbb[$];  // bit bucket
    bit derr;  // last descriptor reports a pointer error
    hn_status_t derr_status;
    int unsigned buf_lo;  // buffer dword range of the request
    int unsigned buf_dws;
    bit axi_err;
    bit abort_touched;  // was in flight while data_abort was high
    bit abort_class;  // started under data_abort, must come back aborted
    int unsigned aw_bursts;
    longint unsigned aw_addr[$];
    int unsigned b_seen;
    int unsigned dws_written;
    int unsigned epoch;
    longint unsigned start;
    int mark_slot = -1;  // PI slot of a marked host-to-controller request
    int unsigned land_bound;
  endclass

  typedef struct {
    longint unsigned lo;  // byte range [lo, hi)
    longint unsigned hi;
    bit to_host;
    req_c owner;
  } region_t;

  req_c live[int unsigned];  // by tag
  region_t regions[$];
  int unsigned epoch = 0;
  int unsigned next_tag = 0;
  int unsigned started = 0;
  int unsigned finished = 0;
  int unsigned n_ok = 0;
  int unsigned n_xfer = 0;
  int unsigned n_abort = 0;
  longint unsigned host_next = 64'h0000_0000_FFFF_0000;

  // ---------------------------------------------------------------------------
  // BUFFER SHADOW
  // ---------------------------------------------------------------------------
  logic [31:0] shadow[BufDws];
  bit known[BufDws];
  bit busy[BufDws];  // target of a read request in flight
  bit alloc[BufDws];

  // ---------------------------------------------------------------------------
  // HOST MEMORY
  // ---------------------------------------------------------------------------
  logic [31:0] hwritten[longint unsigned];

  function automatic logic [31:0] host_seed(input longint unsigned dw);
    logic [63:0] x;
    x = dw * 64'h9E37_79B9_7F4A_7C15;
    return x[63:32] ^ x[31:0] ^ 32'h5A5A_0F0F;
  endfunction

  function automatic logic [31:0] host_dw(input longint unsigned dw);
    if (hwritten.exists(dw)) return hwritten[dw];
    return host_seed(dw);
  endfunction

  function automatic bit line_readable(input longint unsigned line);
    longint unsigned lo = line * 32;
    longint unsigned hi = lo + 32;
    foreach (regions[i]) begin
      if (!regions[i].to_host && (regions[i].lo < hi) && (lo < regions[i].hi)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int find_region(input longint unsigned byte_addr, input bit to_host);
    foreach (regions[i]) begin
      if ((regions[i].to_host == to_host) && (regions[i].lo <= byte_addr) &&
          (byte_addr < regions[i].hi))
        return i;
    end
    return -1;
  endfunction

  // Region that shares a line with a burst starting at this line
  function automatic int find_region_line(input longint unsigned line, input int unsigned beats,
                                          input bit to_host);
    longint unsigned lo = line * 32;
    longint unsigned hi = lo + 32 * beats;
    foreach (regions[i]) begin
      if ((regions[i].to_host == to_host) && (regions[i].lo < hi) && (lo < regions[i].hi)) return i;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // AR AND R
  // ---------------------------------------------------------------------------
  class rburst_c;
    int unsigned id;
    longint unsigned line;
    int unsigned beats;
    int unsigned beat;
    longint unsigned due;
    int err_beat;
    req_c owner;
  endclass

  rburst_c rq[$];
  bit rid_busy[256];
  int unsigned reads_out = 0;
  rburst_c r_cur;
  longint unsigned r_beats = 0;
  longint unsigned r_first = 0;
  longint unsigned r_last = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_arready <= 1'b0;
      rq.delete();
      foreach (rid_busy[i]) rid_busy[i] = 1'b0;
      reads_out = 0;
    end else begin
      if (m_arvalid && m_arready) begin
        automatic rburst_c burst;
        automatic int region;
        automatic longint unsigned first_line;
        automatic longint unsigned last_line;
        burst = new();
        first_line = m_araddr >> 5;
        last_line = first_line + m_arlen;
        if (m_arsize != 3'd5 || m_arburst != 2'b01) fail("AR size or burst type");
        if (m_arlen > 15) fail("AR longer than 16 beats");
        if (m_araddr[1:0] != 0) fail("AR not dword aligned");
        if ((first_line >> 7) != (last_line >> 7)) fail($sformatf("AR %h crosses 4 KiB", m_araddr));
        if (rid_busy[m_arid]) fail($sformatf("AR ID %0h reused while outstanding", m_arid));
        if (reads_out >= 64) fail("more than 64 reads outstanding");
        for (longint unsigned line = first_line; line <= last_line; line++) begin
          if (!line_readable(line))
            fail($sformatf("AR %h reads line %h outside every range", m_araddr, line * 32));
        end
        region = find_region_line(first_line, m_arlen + 1, 1'b0);
        burst.id = m_arid;
        burst.line = first_line;
        burst.beats = m_arlen + 1;
        burst.beat = 0;
        burst.due = cycle + $urandom_range(lat_max, lat_min);
        burst.err_beat = -1;
        burst.owner = (region >= 0) ? regions[region].owner : null;
        if ($urandom_range(99, 0) < rerr_pct) begin
          burst.err_beat = $urandom_range(m_arlen, 0);
          if (burst.owner != null) burst.owner.axi_err = 1'b1;
        end
        rid_busy[m_arid] = 1'b1;
        reads_out++;
        rq.push_back(burst);
      end
      m_arready <= ($urandom_range(99, 0) >= ar_stall);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rvalid <= 1'b0;
      r_cur = null;
    end else begin
      if (m_rvalid && m_rready) begin
        r_beats++;
        if (r_first == 0) r_first = cycle;
        r_last = cycle;
        r_cur.beat++;
        if (r_cur.beat == r_cur.beats) begin
          rid_busy[r_cur.id] = 1'b0;
          reads_out--;
          foreach (rq[i]) begin
            if (rq[i] == r_cur) begin
              rq.delete(i);
              break;
            end
          end
        end
        r_cur = null;
      end
      if (!m_rvalid || m_rready) begin
        m_rvalid <= 1'b0;
        if (($urandom_range(99, 0) >= r_stall) && (rq.size() > 0)) begin
          automatic int due[$];
          foreach (rq[i]) if (rq[i].due <= cycle) due.push_back(i);
          if (due.size() > 0) begin
            automatic int pick;
            automatic logic [255:0] data;
            pick  = r_in_order ? due[0] : due[$urandom_range(due.size()-1, 0)];
            r_cur = rq[pick];
            for (int lane = 0; lane < 8; lane++) begin
              data[lane*32+:32] = host_dw((r_cur.line + r_cur.beat) * 8 + lane);
            end
            m_rvalid <= 1'b1;
            m_rid <= r_cur.id;
            m_rdata <= data;
            m_rlast <= (r_cur.beat + 1 == r_cur.beats);
            m_rresp <= (int'(r_cur.beat) == r_cur.err_beat) ? AxiSlvErr : AxiOkay;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CMB RETURNS
  // ---------------------------------------------------------------------------
  // Beats for the fetch client, which takes every beat, meet the host returns of the data
  // mover at the R select. After each reset the first one is offered with the first host beat.
  bit cmb_r_first = 1'b1;
  int unsigned cmb_r_beats = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmb_r_valid <= 1'b0;
      cmb_r_first = 1'b1;
    end else if (CmbEn) begin
      if (cmb_r_valid && cmb_r_ready) begin
        cmb_r_valid <= 1'b0;
        cmb_r_beats++;
      end
      if ((!cmb_r_valid || cmb_r_ready) && (cmb_r_first ? (m_rvalid && m_rready) : ($urandom_range(
              99, 0
          ) < cmb_r_pct))) begin
        hn_r_t beat;
        beat.id = IdFetchBase + MAxiIdW'($urandom_range(FetchIds - 1, 0));
        for (int lane = 0; lane < 8; lane++) beat.data[lane*32+:32] = $urandom();
        beat.resp = AxiOkay;
        beat.last = 1'($urandom_range(1, 0));
        cmb_r <= beat;
        cmb_r_valid <= 1'b1;
        cmb_r_first = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // R ROUTE MODEL
  // ---------------------------------------------------------------------------
  // Host beats pass a two-entry slice to the select, and every selected beat a two-entry slice
  // to its client. Host and CMB beats that wait together alternate, the host first after reset.
  typedef struct {
    hn_r_t r;
    int unsigned client;
  } routed_t;

  hn_r_t route_host_q[$];
  routed_t route_out_q[$];
  bit route_cmb_turn = 1'b0;
  bit route_fresh = 1'b1;  // no beat selected since reset
  int unsigned route_both = 0;
  int unsigned route_both_fresh = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      route_host_q.delete();
      route_out_q.delete();
      route_cmb_turn = 1'b0;
      route_fresh = 1'b1;
    end else begin
      automatic bit host_wait = route_host_q.size() != 0;
      automatic bit cmb_wait = CmbEn && cmb_r_valid;
      automatic bit out_room = route_out_q.size() < 2;
      automatic bit pick_cmb = cmb_wait && (!host_wait || route_cmb_turn);
      automatic logic [NumArClients-1:0] want_valid = '0;

      if (route_out_q.size() != 0) want_valid[route_out_q[0].client] = 1'b1;
      if (m_rready !== (route_host_q.size() < 2))
        fail($sformatf("host R ready %b, model has %0d beats", m_rready, route_host_q.size()));
      if (cmb_r_ready !== (out_room && pick_cmb))
        fail($sformatf("CMB R ready %b, model expects %b", cmb_r_ready, out_room && pick_cmb));
      if (r_valid !== want_valid)
        fail($sformatf("R valid %b, model expects %b", r_valid, want_valid));
      else if (route_out_q.size() != 0 && r !== route_out_q[0].r)
        fail($sformatf("R beat ID %0h, model expects ID %0h", r.id, route_out_q[0].r.id));
      if (host_wait && cmb_wait) begin
        route_both++;
        if (route_fresh) route_both_fresh++;
      end

      if (route_out_q.size() != 0 && r_ready[route_out_q[0].client]) void'(route_out_q.pop_front());
      if (out_room && (host_wait || cmb_wait)) begin
        routed_t beat;
        beat.r = pick_cmb ? cmb_r : route_host_q[0];
        beat.client = pick_cmb ? ArFetch : ArDma;
        route_out_q.push_back(beat);
        if (!pick_cmb) void'(route_host_q.pop_front());
        route_cmb_turn = !pick_cmb;
        route_fresh = 1'b0;
      end
      if (m_rvalid && m_rready) route_host_q.push_back('{m_rid, m_rdata, m_rresp, m_rlast});
    end
  end

  // ---------------------------------------------------------------------------
  // AW, W AND B
  // ---------------------------------------------------------------------------
  class wburst_c;
    int unsigned id;
    longint unsigned line;
    int unsigned start;  // byte of beat 0 that the address names
    int unsigned beats;
    int unsigned beat;
    int first_byte = -1;  // strobed bytes, counted from byte 0 of beat 0
    int unsigned last_byte;
    int unsigned strobed;
    longint unsigned due;
    bit err;
    req_c owner;
  endclass

  typedef struct {
    logic [255:0] data;
    logic [31:0] strb;
    logic last;
  } wbeat_t;

  wburst_c awq[$];
  wbeat_t wq[$];
  wburst_c bq[$];
  bit wid_busy[256];
  longint unsigned w_beats = 0;
  longint unsigned w_first = 0;
  longint unsigned w_last = 0;

  task automatic apply_w();
    while ((awq.size() > 0) && (wq.size() > 0)) begin
      wburst_c burst;
      wbeat_t beat;
      longint unsigned line;
      burst = awq[0];
      beat  = wq.pop_front();
      line  = burst.line + burst.beat;
      for (int lane = 0; lane < 8; lane++) begin
        logic [3:0] strb;
        strb = beat.strb[lane*4+:4];
        if (strb != 4'h0 && strb != 4'hF) fail("partial dword strobe");
        if (strb == 4'hF) begin
          longint unsigned byte_addr;
          int region;
          byte_addr = line * 32 + lane * 4;
          if (burst.first_byte < 0) burst.first_byte = burst.beat * 32 + lane * 4;
          burst.last_byte = burst.beat * 32 + lane * 4 + 3;
          burst.strobed += 4;
          region = find_region(byte_addr, 1'b1);
          if (region < 0) begin
            fail($sformatf("W strobe at %h outside every range", byte_addr));
          end else begin
            hwritten[byte_addr>>2] = beat.data[lane*32+:32];
            if (regions[region].owner == burst.owner) burst.owner.dws_written++;
            else fail($sformatf("W at %h lands in another request", byte_addr));
          end
        end
      end
      burst.beat++;
      if (beat.last != (burst.beat == burst.beats)) fail("WLAST misplaced");
      if (burst.beat == burst.beats) begin
        // The address is the first byte written, and the strobes run without a gap into
        // the last beat.
        if (burst.first_byte != int'(burst.start))
          fail($sformatf("AW %h names byte %0d of beat 0, first strobe at byte %0d",
                         burst.line * 32 + burst.start, burst.start, burst.first_byte));
        else if (burst.strobed != burst.last_byte - burst.first_byte + 1)
          fail($sformatf("AW %h strobes have a gap", burst.line * 32 + burst.start));
        else if (burst.last_byte < 32 * (burst.beats - 1))
          fail($sformatf("AW %h has %0d beats, its bytes end in beat %0d",
                         burst.line * 32 + burst.start, burst.beats, burst.last_byte / 32));
        void'(awq.pop_front());
        burst.due = cycle + $urandom_range(lat_max / 2, 1);
        burst.err = ($urandom_range(99, 0) < berr_pct);
        if (burst.err && burst.owner != null) burst.owner.axi_err = 1'b1;
        bq.push_back(burst);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      m_awready <= 1'b0;
      m_wready  <= 1'b0;
      m_bvalid  <= 1'b0;
      awq.delete();
      wq.delete();
      bq.delete();
      foreach (wid_busy[i]) wid_busy[i] = 1'b0;
    end else begin
      if (m_awvalid && m_awready) begin
        automatic wburst_c burst;
        automatic int region;
        automatic longint unsigned first_line;
        burst = new();
        first_line = m_awaddr >> 5;
        if (m_awsize != 3'd5 || m_awburst != 2'b01) fail("AW size or burst type");
        if (m_awlen > 15) fail("AW longer than 16 beats");
        if ((first_line >> 7) != ((first_line + m_awlen) >> 7)) fail("AW crosses 4 KiB");
        if (wid_busy[m_awid]) fail("AW ID reused while outstanding");
        region = find_region(m_awaddr, 1'b1);
        if (region < 0) begin
          fail($sformatf("AW %h outside every range", m_awaddr));
          region = find_region_line(first_line, m_awlen + 1, 1'b1);
        end
        burst.id = m_awid;
        burst.line = first_line;
        burst.start = m_awaddr[4:0];
        burst.beats = m_awlen + 1;
        burst.beat = 0;
        burst.owner = (region >= 0) ? regions[region].owner : null;
        if (burst.owner != null) begin
          burst.owner.aw_bursts++;
          burst.owner.aw_addr.push_back(m_awaddr);
        end
        wid_busy[m_awid] = 1'b1;
        awq.push_back(burst);
      end
      if (m_wvalid && m_wready) begin
        automatic wbeat_t beat;
        beat.data = m_wdata;
        beat.strb = m_wstrb;
        beat.last = m_wlast;
        wq.push_back(beat);
        w_beats++;
        if (w_first == 0) w_first = cycle;
        w_last = cycle;
      end
      apply_w();
      if (m_bvalid && m_bready) begin
        automatic wburst_c burst;
        foreach (bq[i]) begin
          if (bq[i].id == m_bid && bq[i].due == 0) begin
            burst = bq[i];
            bq.delete(i);
            break;
          end
        end
        if (burst == null) begin
          fail("B with no burst on the bus");
        end else begin
          wid_busy[burst.id] = 1'b0;
          if (burst.owner != null) burst.owner.b_seen++;
        end
      end
      if (!m_bvalid || m_bready) begin
        m_bvalid <= 1'b0;
        if (($urandom_range(99, 0) >= b_stall) && (bq.size() > 0)) begin
          automatic int due[$];
          foreach (bq[i]) if (bq[i].due != 0 && bq[i].due <= cycle) due.push_back(i);
          if (due.size() > 0) begin
            automatic int pick;
            pick = due[$urandom_range(due.size()-1, 0)];
            bq[pick].due = 0;  // on the bus
            m_bvalid <= 1'b1;
            m_bid <= bq[pick].id;
            m_bresp <= bq[pick].err ? AxiSlvErr : AxiOkay;
          end
        end
      end
      m_awready <= ($urandom_range(99, 0) >= aw_stall);
      m_wready  <= ($urandom_range(99, 0) >= w_stall);
    end
  end

  // ---------------------------------------------------------------------------
  // EXTERNAL BUFFER PORT
  // ---------------------------------------------------------------------------
  typedef struct {
    bit we;
    int unsigned line;
    logic [255:0] data;
    logic [7:0] den;
    bit check;
    int unsigned epoch;
    int unsigned tag;  // request whose check this read belongs to, or -1
  } ext_op_t;

  typedef struct {
    int unsigned  line;
    logic [255:0] expect_data;
    logic [7:0]   expect_mask;
    int unsigned  tag;
  } ext_chk_t;

  ext_op_t ext_q[$];
  ext_chk_t ext_pend[$];
  int unsigned check_reads_left[int unsigned];  // by tag
  req_c pending_release[$];
  longint unsigned ext_writes = 0;
  longint unsigned ext_writes_queued = 0;
  ext_op_t ext_cur;

  function automatic void release_buf(input int unsigned lo, input int unsigned dws);
    for (int unsigned i = 0; i < dws; i++) alloc[(lo+i)%BufDws] = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ext_valid <= 1'b0;
      ext_pend.delete();
    end else begin
      if (ext_valid && ext_ready) begin
        if (ext_cur.we) begin
          for (int lane = 0; lane < 8; lane++) begin
            if (ext_cur.den[lane]) begin
              shadow[ext_cur.line*8+lane] = ext_cur.data[lane*32+:32];
              known[ext_cur.line*8+lane]  = 1'b1;
            end
          end
          ext_writes++;
        end else begin
          automatic ext_chk_t chk;
          chk.line = ext_cur.line;
          chk.tag  = ext_cur.tag;
          for (int lane = 0; lane < 8; lane++) begin
            automatic int unsigned dw = ext_cur.line * 8 + lane;
            chk.expect_mask[lane] = known[dw] && !busy[dw];
            chk.expect_data[lane*32+:32] = shadow[dw];
          end
          ext_pend.push_back(chk);
        end
        ext_valid <= 1'b0;
      end
      if (!ext_valid || ext_ready) begin
        while (ext_q.size() > 0 && ext_q[0].epoch != epoch) void'(ext_q.pop_front());
        if ((ext_q.size() > 0) && ($urandom_range(99, 0) >= ext_stall)) begin
          ext_cur = ext_q.pop_front();
          ext_valid <= 1'b1;
          ext.we <= ext_cur.we;
          ext.line <= BufLineW'(ext_cur.line);
          ext.wdata <= ext_cur.data;
          ext.den <= ext_cur.den;
        end
      end
      if (ext_rsp_valid) begin
        automatic ext_chk_t chk;
        if (ext_pend.size() == 0) begin
          fail("buffer read response with no read");
        end else begin
          chk = ext_pend.pop_front();
          for (int lane = 0; lane < 8; lane++) begin
            if (chk.expect_mask[lane] &&
                ext_rsp.rdata[lane*32+:32] !== chk.expect_data[lane*32+:32]) begin
              fail($sformatf(
                   "buffer dword %h: got %h, expected %h",
                   chk.line * 8 + lane,
                   ext_rsp.rdata[lane*32+:32],
                   chk.expect_data[lane*32+:32]
                   ));
            end
          end
          if (chk.tag != '1 && check_reads_left.exists(chk.tag)) begin
            check_reads_left[chk.tag]--;
            if (check_reads_left[chk.tag] == 0) check_reads_left.delete(chk.tag);
          end
        end
      end
    end
  end

  // Reads of a dword range, queued for checking
  function automatic int unsigned queue_check(input int unsigned lo, input int unsigned dws,
                                              input int unsigned tag);
    int unsigned first = lo / 8;
    int unsigned count = ((lo % 8) + dws + 7) / 8;
    for (int unsigned i = 0; i < count; i++) begin
      ext_op_t op;
      op.we = 1'b0;
      op.line = (first + i) % Lines;
      op.data = '0;
      op.den = '0;
      op.check = 1'b1;
      op.epoch = epoch;
      op.tag = tag;
      ext_q.push_back(op);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // DESCRIPTORS
  // ---------------------------------------------------------------------------
  typedef struct {
    hn_desc_t d;
    int unsigned epoch;
  } desc_item_t;

  desc_item_t desc_q[$];
  desc_item_t desc_cur;

  always @(posedge clk) begin
    if (desc_valid && desc_ready) begin
      if (!rst_n) fail("descriptor taken in reset");
      desc_valid <= 1'b0;
    end
    if (!desc_valid || desc_ready) begin
      while (desc_q.size() > 0 && desc_q[0].epoch != epoch) void'(desc_q.pop_front());
      if ((desc_q.size() > 0) && ($urandom_range(99, 0) >= desc_stall)) begin
        desc_cur = desc_q.pop_front();
        desc_valid <= 1'b1;
        desc <= desc_cur.d;
      end
    end else if (desc_cur.epoch != epoch) begin
      desc_valid <= 1'b0;
    end
  end

  initial desc_cur.epoch = '1;

  // ---------------------------------------------------------------------------
  // DONE CHECKS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      done_ready <= 1'b0;
    end else begin
      if (done_valid && done_ready) check_done(done);
      done_ready <= ($urandom_range(99, 0) >= done_stall);
    end
  end

  // ---------------------------------------------------------------------------
  // LANDING PROGRESS
  // ---------------------------------------------------------------------------
  // In the enterprise build host-to-controller requests that do not wrap the buffer are
  // marked as PI requests while a slot is free. Each landing bound must rise, arrive before
  // the request's done, and come only once every dword the request fills below it has
  // been written through the fill port.
  req_c marked[PiSlots];
  bit filled[BufDws];
  int unsigned land_events = 0;
  int unsigned land_checked = 0;

  function automatic void mark_request(input req_c req);
    if (!PiEn || req.to_host || req.abort_class || (req.buf_lo + req.buf_dws > BufDws)) return;
    foreach (marked[slot]) begin
      if (marked[slot] == null) begin
        marked[slot] = req;
        req.mark_slot = slot;
        req.land_bound = req.buf_lo / 8;
        for (int unsigned k = 0; k < req.buf_dws; k++) filled[req.buf_lo+k] = 1'b0;
        return;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && fill_valid && fill_ready) begin
      for (int lane = 0; lane < 8; lane++) if (fill.den[lane]) filled[fill.line*8+lane] = 1'b1;
    end
    if (rst_n && land_valid) begin
      req_c req;
      req = marked[land_slot];
      land_events++;
      if (req == null) begin
        fail($sformatf("landing progress of PI slot %0d, which holds no request", land_slot));
      end else begin
        if (land_line < req.land_bound)
          fail($sformatf("landing bound of tag %0d fell from line %0d to %0d", req.tag,
                         req.land_bound, land_line));
        if (land_line * 8 > req.buf_lo + req.buf_dws + 7)
          fail($sformatf("landing bound of tag %0d at line %0d, past its last line", req.tag, land_line));
        req.land_bound = land_line;
        if (!req.axi_err && !req.abort_touched) begin
          land_checked++;
          foreach (req.dlen[i]) begin
            if (req.dbb[i]) continue;
            for (int unsigned k = 0; k < req.dlen[i] / 4; k++) begin
              int unsigned dw;
              dw = req.dbuf[i] / 4 + k;
              if (dw < land_line * 8 && !filled[dw]) begin
                fail($sformatf("landing bound of tag %0d at line %0d before buffer dword %h was filled",
                               req.tag, land_line, dw));
                break;
              end
            end
          end
        end
      end
    end
  end

  function automatic void drop_regions(input req_c req);
    for (int i = regions.size() - 1; i >= 0; i--) begin
      if (regions[i].owner == req) regions.delete(i);
    end
  endfunction

  function automatic void check_done(input hn_data_done_t d);
    req_c req;
    hn_done_e expect_done;
    hn_status_t expect_status;
    int unsigned want_dws;
    if (!live.exists(d.tag)) begin
      fail($sformatf("done for tag %0d that has no request in flight", d.tag));
      return;
    end
    req = live[d.tag];
    live.delete(d.tag);
    finished++;
    if (req.mark_slot >= 0) marked[req.mark_slot] = null;
    if (d.gen != req.gen || d.reqid != req.reqid || d.fw != req.fw) begin
      fail($sformatf(
           "done for tag %0d carries gen %0d reqid %0d fw %0d", d.tag, d.gen, d.reqid, d.fw));
    end

    expect_done   = DoneOk;
    expect_status = '0;
    if (req.derr) begin
      expect_done   = DoneXferErr;
      expect_status = req.derr_status;
    end else if (req.axi_err) begin
      expect_done   = DoneXferErr;
      expect_status = '{dnr: 1'b1, more: 1'b0, crd: 2'b00, sct: 3'h0, sc: 8'h04};
    end
    if (req.abort_class) expect_done = DoneAborted;

    if (d.done == DoneAborted && req.abort_touched) begin
      // allowed for any request that saw the abort
    end else if (d.done != expect_done) begin
      fail($sformatf("tag %0d done %s, expected %s", d.tag, d.done.name(), expect_done.name()));
    end else if (d.done == DoneXferErr && d.status != expect_status) begin
      fail($sformatf("tag %0d status %h, expected %h", d.tag, d.status, expect_status));
    end

    case (d.done)
      DoneOk: n_ok++;
      DoneXferErr: n_xfer++;
      default: n_abort++;
    endcase

    want_dws = 0;
    foreach (req.dlen[i]) if (!req.dbb[i]) want_dws += req.dlen[i] / 4;

    if (req.to_host) begin
      if (req.b_seen != req.aw_bursts) begin
        fail($sformatf(
             "tag %0d done with %0d of %0d write responses", d.tag, req.b_seen, req.aw_bursts));
      end
      if (d.done == DoneOk) begin
        if (req.dws_written != want_dws) begin
          fail($sformatf("tag %0d wrote %0d dwords, expected %0d", d.tag, req.dws_written, want_dws
               ));
        end
        foreach (req.haddr[i]) begin
          for (int unsigned k = 0; k < req.dlen[i] / 4; k++) begin
            int unsigned bdw = ((req.dbuf[i] / 4) + k) % BufDws;
            longint unsigned hdw = (req.haddr[i] / 4) + k;
            if (host_dw(hdw) !== shadow[bdw]) begin
              fail($sformatf(
                   "tag %0d host dword %h = %h, buffer dword %h = %h",
                   d.tag,
                   hdw * 4,
                   host_dw(
                       hdw
                   ),
                   bdw,
                   shadow[bdw]
                   ));
              break;
            end
          end
        end
      end
      release_buf(req.buf_lo, req.buf_dws);
    end else begin
      foreach (req.haddr[i]) begin
        if (req.dbb[i]) continue;
        for (int unsigned k = 0; k < req.dlen[i] / 4; k++) begin
          int unsigned bdw = ((req.dbuf[i] / 4) + k) % BufDws;
          if (d.done == DoneOk) begin
            shadow[bdw] = host_seed((req.haddr[i] / 4) + k);
            known[bdw]  = 1'b1;
          end else begin
            known[bdw] = 1'b0;
          end
        end
      end
      for (int unsigned k = 0; k < req.buf_dws; k++) busy[(req.buf_lo+k)%BufDws] = 1'b0;
      if (d.done == DoneOk) begin
        check_reads_left[d.tag] = queue_check(req.buf_lo, req.buf_dws, d.tag);
        pending_release.push_back(req);
      end else begin
        release_buf(req.buf_lo, req.buf_dws);
      end
    end
    drop_regions(req);
  endfunction

  always @(posedge clk) begin
    for (int i = pending_release.size() - 1; i >= 0; i--) begin
      if (!check_reads_left.exists(pending_release[i].tag)) begin
        release_buf(pending_release[i].buf_lo, pending_release[i].buf_dws);
        pending_release.delete(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ABORT
  // ---------------------------------------------------------------------------
  bit abort_level = 1'b0;

  always_comb begin
    ctrl = '0;
    ctrl.data_abort = abort_level;
  end

  always @(posedge clk) begin
    if (abort_level) begin
      foreach (live[tag]) live[tag].abort_touched = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST GENERATION
  // ---------------------------------------------------------------------------
  int unsigned buf_next = 0;
  bit seq_shifted = 1'b0;  // sequential reads land at a buffer offset that is not line aligned

  // Finds free buffer dwords for a request, or returns 0
  function automatic bit take_buf(input int unsigned dws, input bit aligned,
                                  output int unsigned lo);
    for (int attempt = 0; attempt < 4; attempt++) begin
      bit clash = 1'b0;
      int unsigned start = aligned ? ((buf_next + 7) / 8 * 8) % BufDws : (buf_next + $urandom_range(
          7, 0
      )) % BufDws;
      for (int unsigned k = 0; k < dws; k++) begin
        if (alloc[(start+k)%BufDws]) begin
          clash = 1'b1;
          break;
        end
      end
      if (!clash) begin
        for (int unsigned k = 0; k < dws; k++) alloc[(start+k)%BufDws] = 1'b1;
        lo = start;
        buf_next = (start + dws) % BufDws;
        return 1'b1;
      end
      buf_next = (buf_next + (aligned ? 512 : $urandom_range(2048, 64))) % BufDws;
    end
    return 1'b0;
  endfunction

  typedef enum int {
    ShapeRandom,
    ShapeSeqRead,
    ShapeRandWrite,
    ShapeWriteStart
  } shape_e;

  // Waits for the buffer preload of a request, then opens its guard ranges and queues
  // its descriptors.
  task automatic issue_request(input req_c req, input longint unsigned target);
    int unsigned ndesc = req.dlen.size();
    while (ext_writes < target && req.epoch == epoch) @(posedge clk);
    if (req.epoch != epoch) return;
    if (!req.to_host) begin
      for (int unsigned k = 0; k < req.buf_dws; k++) busy[(req.buf_lo+k)%BufDws] = 1'b1;
    end
    mark_request(req);

    // Address guard ranges. An aborted request or a bit bucket must touch nothing.
    if (!req.abort_class) begin
      foreach (req.haddr[i]) begin
        region_t region;
        if (req.dbb[i]) continue;
        region.lo = req.haddr[i];
        region.hi = req.haddr[i] + req.dlen[i];
        region.to_host = req.to_host;
        region.owner = req;
        regions.push_back(region);
      end
    end

    for (int i = 0; i < ndesc + (req.derr ? 1 : 0); i++) begin
      desc_item_t item;
      item.epoch = epoch;
      item.d = '0;
      item.d.tag = TagW'(req.tag);
      item.d.gen = GenW'(req.gen);
      item.d.reqid = ReqIdW'(req.reqid);
      item.d.fw = req.fw;
      item.d.to_host = req.to_host;
      if (req.mark_slot >= 0) item.d.mark = '{valid: 1'b1, slot: PiSlotW'(req.mark_slot)};
      if (i < ndesc) begin
        item.d.host_addr = req.haddr[i];
        item.d.buf_addr = BufAddrW'(req.dbuf[i]);
        item.d.length = PageLenW'(req.dlen[i]);
        item.d.bit_bucket = req.dbb[i];
        item.d.last = !req.derr && (i == ndesc - 1);
      end else begin
        item.d.host_addr = 64'hDEAD_0000_0000_0000;
        item.d.err = 1'b1;
        item.d.err_status = req.derr_status;
        item.d.last = 1'b1;
      end
      desc_q.push_back(item);
    end
  endtask

  // Builds one request and queues its buffer preload and its descriptors.
  task automatic start_request(input shape_e shape, input bit abort_class, output bit ok);
    req_c req;
    int unsigned ndesc;
    int unsigned total;
    int unsigned lo;
    int unsigned offset;
    bit preload;
    longint unsigned target;
    req = new();
    ok = 1'b0;
    req.to_host = (shape == ShapeRandWrite || shape == ShapeWriteStart) ? 1'b1 :
        (shape == ShapeSeqRead) ? 1'b0 : $urandom_range(1, 0);
    ndesc = (shape == ShapeRandom) ? $urandom_range(4, 1) : (shape == ShapeSeqRead) ? 2 : 1;
    total = 0;
    for (int i = 0; i < ndesc; i++) begin
      int unsigned len;
      case (shape)
        ShapeSeqRead, ShapeRandWrite: len = 4096;
        ShapeWriteStart: len = 512;
        default: begin
          case ($urandom_range(
              3, 0
          ))
            0: len = 4 * $urandom_range(8, 1);
            1: len = 4 * $urandom_range(160, 1);
            2: len = 4 * $urandom_range(1024, 100);
            default: begin
              len = 4 * $urandom_range(3000, 1);
              if ($urandom_range(15, 0) == 0) len = 4 * $urandom_range(16384, 4096);
            end
          endcase
        end
      endcase
      req.dlen.push_back(len);
      req.dbb.push_back((shape == ShapeRandom) && !req.to_host && ($urandom_range(19, 0) == 0));
      total += len;
    end
    req.derr = (shape == ShapeRandom) && ($urandom_range(24, 0) == 0);
    req.derr_status = '{dnr: 1'b1, more: 1'b0, crd: 2'b00, sct: 3'h0, sc: 8'h13};
    if (req.derr) req.derr_status.sc = ($urandom_range(1, 0) != 0) ? 8'h13 : 8'h0F;
    if (!take_buf(total / 4, (shape != ShapeRandom) && !seq_shifted, lo)) return;
    req.buf_lo = lo;
    req.buf_dws = total / 4;
    offset = lo * 4;
    for (int i = 0; i < ndesc; i++) begin
      longint unsigned h;
      if (shape == ShapeSeqRead) begin
        h = host_next;
        host_next += req.dlen[i];
      end else if (shape == ShapeRandWrite) begin
        h = (host_next + 4095) & ~64'hFFF;
        host_next = h + 4096 + 4096 * $urandom_range(3, 0);
      end else if (shape == ShapeWriteStart) begin
        h = ((host_next + 4095) & ~64'hFFF) + 64'h694;
        host_next = h + req.dlen[i];
      end else begin
        h = host_next + 64 + 4 * $urandom_range(300, 0);
        host_next = h + req.dlen[i];
      end
      req.haddr.push_back(h);
      req.dbuf.push_back(offset % BufBytes);
      offset += req.dlen[i];
    end
    if (shape != ShapeSeqRead) host_next += 64;
    req.tag = next_tag % NumTags;
    req.gen = $urandom_range(15, 0);
    req.reqid = $urandom_range(255, 0);
    req.fw = $urandom_range(1, 0);
    req.abort_class = abort_class;
    req.abort_touched = abort_class;
    req.epoch = epoch;
    req.start = cycle;
    next_tag++;
    if (live.exists(req.tag)) begin
      release_buf(req.buf_lo, req.buf_dws);
      return;
    end

    // Data for a write goes into the buffer through the external port first. The write
    // stream phase uses what the buffer already holds, so the port does not pace it.
    preload = req.to_host;
    if (shape == ShapeRandWrite) begin
      preload = 1'b0;
      for (int unsigned k = 0; k < req.buf_dws; k++) begin
        if (!known[(req.buf_lo+k)%BufDws]) preload = 1'b1;
      end
    end
    if (preload) begin
      for (int unsigned k = 0; k < req.buf_dws;) begin
        ext_op_t op;
        int unsigned dw = (req.buf_lo + k) % BufDws;
        op.we = 1'b1;
        op.line = dw / 8;
        op.den = '0;
        op.check = 1'b0;
        op.epoch = epoch;
        op.tag = '1;
        for (int lane = 0; lane < 8; lane++) op.data[lane*32+:32] = $urandom();
        for (int lane = dw % 8; lane < 8 && k < req.buf_dws; lane++) begin
          op.den[lane] = 1'b1;
          k++;
        end
        ext_q.push_back(op);
        ext_writes_queued++;
      end
    end
    target = ext_writes_queued;
    live[req.tag] = req;
    started++;
    fork
      issue_request(req, target);
    join_none
    ok = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  task automatic wait_quiet(input longint unsigned limit);
    longint unsigned deadline = cycle + limit;
    while ((live.size() > 0 || desc_q.size() > 0 || ext_q.size() > 0 || ext_pend.size() > 0 ||
            pending_release.size() > 0 || !dma_idle) && cycle < deadline) begin
      @(posedge clk);
    end
    if (cycle >= deadline) fail($sformatf("traffic did not drain, %0d requests left", live.size()));
  endtask

  bit stop_gen = 1'b0;

  task automatic run_traffic(input shape_e shape, input int unsigned count,
                             input int unsigned max_live);
    int unsigned made = 0;
    while (made < count && !stop_gen) begin
      bit ok;
      if (live.size() < max_live && desc_q.size() < 16) begin
        start_request(shape, abort_level, ok);
        if (ok) made++;
        else @(posedge clk);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // One 512-byte write from page offset 694h. Its first AW must carry that byte's address.
  task automatic directed_write_start();
    bit ok;
    req_c req;
    int unsigned saved_berr;
    saved_berr = berr_pct;
    berr_pct = 0;
    start_request(ShapeWriteStart, 1'b0, ok);
    if (!ok) begin
      fail("no buffer room for the unaligned write");
      return;
    end
    req = live[(next_tag-1)%NumTags];
    wait_quiet(ReqTimeout);
    berr_pct = saved_berr;
    $display("[%0d] unaligned write: range %h, %0d bytes, %0d bursts", cycle, req.haddr[0],
             req.dlen[0], req.aw_addr.size());
    foreach (req.aw_addr[i]) $display("  AW %h", req.aw_addr[i]);
    if (req.aw_addr.size() == 0) fail("unaligned write issued no AW");
    else if (req.aw_addr[0] != req.haddr[0])
      fail($sformatf("first AW %h, expected %h", req.aw_addr[0], req.haddr[0]));
    if (req.dws_written != req.dlen[0] / 4)
      fail($sformatf("unaligned write strobed %0d dwords, expected %0d", req.dws_written,
                     req.dlen[0] / 4));
  endtask

  task automatic do_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    epoch++;
    foreach (live[tag]) begin
      if (!live[tag].to_host) begin
        for (int unsigned k = 0; k < live[tag].buf_dws; k++) begin
          int unsigned dw = (live[tag].buf_lo + k) % BufDws;
          known[dw] = 1'b0;
          busy[dw]  = 1'b0;
        end
      end
    end
    live.delete();
    foreach (marked[slot]) marked[slot] = null;
    regions.delete();
    desc_q.delete();
    ext_q.delete();
    ext_writes_queued = ext_writes;
    pending_release.delete();
    check_reads_left.delete();
    foreach (alloc[i]) alloc[i] = 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic init_buffer();
    for (int unsigned line = 0; line < Lines; line++) begin
      ext_op_t op;
      op.we = 1'b1;
      op.line = line;
      op.den = '1;
      op.check = 1'b0;
      op.epoch = epoch;
      op.tag = '1;
      for (int lane = 0; lane < 8; lane++) op.data[lane*32+:32] = $urandom();
      ext_q.push_back(op);
      ext_writes_queued++;
    end
    while (ext_writes < ext_writes_queued) @(posedge clk);
  endtask

  task automatic scan_buffer();
    for (int unsigned line = 0; line < Lines; line++) begin
      ext_op_t op;
      op.we = 1'b0;
      op.line = line;
      op.data = '0;
      op.den = '0;
      op.check = 1'b1;
      op.epoch = epoch;
      op.tag = '1;
      ext_q.push_back(op);
    end
    while (ext_q.size() > 0 || ext_pend.size() > 0) @(posedge clk);
  endtask

  task automatic set_fast_host();
    lat_min = 533;
    lat_max = 533;
    ar_stall = 0;
    r_stall = 0;
    aw_stall = 0;
    w_stall = 0;
    b_stall = 0;
    rerr_pct = 0;
    berr_pct = 0;
    done_stall = 0;
    desc_stall = 0;
    ext_stall = 0;
    r_in_order = 1'b1;
    cmb_r_pct = 0;
  endtask

  task automatic set_random_host();
    lat_min = 4;
    lat_max = 600;
    ar_stall = 20;
    r_stall = 15;
    aw_stall = 20;
    w_stall = 15;
    b_stall = 15;
    rerr_pct = 3;
    berr_pct = 3;
    done_stall = 20;
    desc_stall = 10;
    ext_stall = 10;
    r_in_order = 1'b0;
    cmb_r_pct = 10;
  endtask

  // Scenario counts, read from inside the design only to show that the stimulus reached
  // each case
  int unsigned cov_spill = 0;
  int unsigned cov_interleave = 0;
  int unsigned cov_prime = 0;
  int unsigned cov_tail = 0;
  int unsigned cov_pool_full = 0;
  int unsigned cov_abort_inflight = 0;
  int unsigned cov_bank_clash = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dma.u_rd.b_spill) cov_spill++;
      if (u_dma.u_rd.b_valid_q && u_dma.u_rd.fwd_valid_q && !u_dma.u_rd.b_first_q &&
          u_dma.u_rd.fwd_id_q != u_dma.u_rd.b_id_q)
        cov_interleave++;
      if (u_dma.u_wr.prime_go) cov_prime++;
      if (u_dma.u_wr.beat_go && u_dma.u_wr.last_beat && u_dma.u_wr.plan_head.tail) cov_tail++;
      if (!m_rready && m_rvalid) cov_pool_full++;
      if (abort_level && !u_dma.u_rd.idle_o) cov_abort_inflight++;
      if (fill_valid && ext_valid && fill.line[2:0] == ext.line[2:0]) cov_bank_clash++;
    end
  end


  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    real util;
    longint unsigned beats0;
    longint unsigned span;
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    if (test != "all" && test != "write_start") $fatal(1, "unknown test %s", test);
    foreach (known[i]) begin
      known[i] = 1'b0;
      busy[i]  = 1'b0;
      alloc[i] = 1'b0;
    end
    $display("build: %s, %0d tags", Enterprise ? "enterprise" : "boot", NumTags);
    set_random_host();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    init_buffer();

    directed_write_start();
    if (test == "write_start") begin
      if (errors == 0) $display("PASS");
      else $fatal(1, "FAIL with %0d errors", errors);
      $finish;
    end

    // Random traffic in both directions with errors and backpressure
    $display("[%0d] random traffic", cycle);
    run_traffic(ShapeRandom, 150, 24);
    wait_quiet(ReqTimeout);

    // Abort in the middle of traffic
    $display("[%0d] data abort", cycle);
    rerr_pct = 0;
    berr_pct = 0;
    fork
      run_traffic(ShapeRandom, 40, 24);
      begin
        repeat ($urandom_range(600, 200)) @(posedge clk);
        for (int wait_cycles = 0; wait_cycles < 5000 && reads_out == 0; wait_cycles++) begin
          @(posedge clk);
        end
        abort_level = 1'b1;
        $display("[%0d] abort raised with %0d requests in flight, %0d reads out", cycle,
                 live.size(), reads_out);
      end
    join
    wait_quiet(ReqTimeout);
    abort_level = 1'b0;
    repeat (10) @(posedge clk);

    // Reset in the middle of traffic, then a descriptor in the first cycle after it
    $display("[%0d] reset under traffic", cycle);
    set_random_host();
    fork
      run_traffic(ShapeRandom, 30, 24);
      begin
        repeat ($urandom_range(900, 300)) @(posedge clk);
        stop_gen = 1'b1;
      end
    join
    do_reset(4);
    stop_gen = 1'b0;
    begin
      bit ok;
      start_request(ShapeSeqRead, 1'b0, ok);
      if (!ok) fail("no request for the first cycle after reset");
      while (!desc_valid) @(posedge clk);
    end
    rst_n <= 1'b1;
    run_traffic(ShapeRandom, 60, 24);
    wait_quiet(ReqTimeout);
    scan_buffer();

    // Sequential host reads at 533 cycles of latency, the buffer checked by the external port
    $display("[%0d] sequential read stream", cycle);
    set_fast_host();
    host_next = (host_next + 4095) & ~64'hFFF;
    beats0 = r_beats;
    r_first = 0;
    run_traffic(ShapeSeqRead, 96, 8);
    wait_quiet(ReqTimeout);
    span = r_last - r_first + 1;
    util = real'(r_beats - beats0) / real'(span);
    $display("R channel: %0d beats in %0d cycles, utilization %0.3f", r_beats - beats0, span, util);
    if (util < 0.90) fail($sformatf("R utilization %0.3f below 0.90", util));

    // The same stream shifted against the buffer lines, measured only
    seq_shifted = 1'b1;
    beats0 = r_beats;
    r_first = 0;
    run_traffic(ShapeSeqRead, 48, 8);
    wait_quiet(ReqTimeout);
    seq_shifted = 1'b0;
    span = r_last - r_first + 1;
    util = real'(r_beats - beats0) / real'(span);
    $display("R channel, buffer not line aligned: %0d beats in %0d cycles, utilization %0.3f",
             r_beats - beats0, span, util);

    // Random 4 KiB writes
    $display("[%0d] random 4 KiB writes", cycle);
    lat_min = 100;
    lat_max = 500;
    w_first = 0;
    beats0  = w_beats;
    run_traffic(ShapeRandWrite, 48, 16);
    wait_quiet(ReqTimeout);
    span = w_last - w_first + 1;
    util = real'(w_beats - beats0) / real'(span);
    $display("W channel: %0d beats in %0d cycles, %0.3f beats per cycle", w_beats - beats0, span,
             util);

    scan_buffer();
    $display("requests %0d started, %0d done: %0d ok, %0d transfer errors, %0d aborted", started,
             finished, n_ok, n_xfer, n_abort);
    if (n_ok == 0 || n_xfer == 0 || n_abort == 0) fail("a result kind was never seen");
    $display(
        "cases: spill %0d, interleave %0d, prime %0d, tail %0d, R held %0d, abort %0d, clash %0d",
        cov_spill, cov_interleave, cov_prime, cov_tail, cov_pool_full, cov_abort_inflight,
        cov_bank_clash);
    $display("landing progress: %0d bounds, %0d checked against the fills", land_events,
             land_checked);
    if (PiEn && land_checked == 0) fail("no landing progress checked");
    if (cov_spill == 0 || cov_interleave == 0 || cov_prime == 0 || cov_tail == 0 ||
        cov_pool_full == 0 || cov_abort_inflight == 0 || cov_bank_clash == 0)
      fail("a scenario was never reached");
    $display(
        "R select: %0d CMB beats, %0d cycles with both waiting, %0d of them before a beat since reset",
        cmb_r_beats, route_both, route_both_fresh);
    if (CmbEn && (route_both == 0 || route_both_fresh < 2))
      fail("host and CMB returns did not wait together, after each reset included");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL with %0d errors", errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > Watchdog) $fatal(1, "watchdog: test ran past %0d cycles", Watchdog);
    foreach (live[tag]) begin
      if (cycle - live[tag].start > ReqTimeout) begin
        $fatal(1, "tag %0d got no done within %0d cycles", tag, ReqTimeout);
      end
    end
  end

  // No handshake while in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (desc_ready || ext_ready || m_rready || m_bready || m_arvalid || m_awvalid || m_wvalid)
        fail("port active in reset");
    end
  end

endmodule
