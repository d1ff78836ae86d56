// Host memory manager port: request arbitration, W ordering and response routing by ID range.
module hn_mport
  import hn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Clients
    input  logic      [NumArClients-1:0] ar_valid_i,
    output logic      [NumArClients-1:0] ar_ready_o,
    input  hn_ax_t    [NumArClients-1:0] ar_i,
    output logic      [NumArClients-1:0] r_valid_o,
    input  logic      [NumArClients-1:0] r_ready_i,
    output hn_r_t                        r_o,
    input  logic      [NumAwClients-1:0] aw_valid_i,
    output logic      [NumAwClients-1:0] aw_ready_o,
    input  hn_ax_t    [NumAwClients-1:0] aw_i,
    input  logic      [NumAwClients-1:0] w_valid_i,
    output logic      [NumAwClients-1:0] w_ready_o,
    input  hn_w_t     [NumAwClients-1:0] w_i,
    output logic      [NumAwClients-1:0] b_valid_o,
    input  logic      [NumAwClients-1:0] b_ready_i,
    output hn_b_t                        b_o,
    output hn_stamp_t                    b_stamp_o,   // cycle the B on b_o returned

    // Cycle stamp
    output hn_stamp_t stamp_o,

    // Host memory
    output logic [  MAxiIdW-1:0] m_axi_awid_o,
    output logic [MAxiAddrW-1:0] m_axi_awaddr_o,
    output logic [  AxiLenW-1:0] m_axi_awlen_o,
    output logic [          2:0] m_axi_awsize_o,
    output logic [          1:0] m_axi_awburst_o,
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    output logic [MAxiDataW-1:0] m_axi_wdata_o,
    output logic [MAxiStrbW-1:0] m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    input  logic [  MAxiIdW-1:0] m_axi_bid_i,
    input  logic [          1:0] m_axi_bresp_i,
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    output logic [  MAxiIdW-1:0] m_axi_arid_o,
    output logic [MAxiAddrW-1:0] m_axi_araddr_o,
    output logic [  AxiLenW-1:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    input  logic [  MAxiIdW-1:0] m_axi_rid_i,
    input  logic [MAxiDataW-1:0] m_axi_rdata_i,
    input  logic [          1:0] m_axi_rresp_i,
    input  logic                 m_axi_rlast_i,
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,

    // Controller memory buffer
    output logic   cmb_ar_valid_o,
    input  logic   cmb_ar_ready_i,
    output hn_ax_t cmb_ar_o,
    input  logic   cmb_r_valid_i,
    output logic   cmb_r_ready_o,
    input  hn_r_t  cmb_r_i,
    output logic   cmb_aw_valid_o,
    input  logic   cmb_aw_ready_i,
    output hn_ax_t cmb_aw_o,
    output logic   cmb_w_valid_o,
    input  logic   cmb_w_ready_i,
    output hn_w_t  cmb_w_o,
    input  logic   cmb_b_valid_i,
    output logic   cmb_b_ready_o,
    input  hn_b_t  cmb_b_i
);
  `include "hn_assert.svh"

  localparam int unsigned ArClW = $clog2(NumArClients);
  localparam int unsigned ArSlots = 1 << ArClW;  // the R route indexes a full power of two
  localparam int unsigned AwClW = (NumAwClients > 1) ? $clog2(NumAwClients) : 1;
  localparam int unsigned WOrderDepth = 16;
  localparam logic [2:0] AxSize32 = 3'd5;
  localparam logic [1:0] AxBurstIncr = 2'b01;

  typedef struct packed {
    logic [AwClW-1:0]        client;
    logic [NumAwClients-1:0] select;  // the client again, one-hot
    logic                    cmb;
  } w_order_t;

  typedef struct packed {
    logic [ArClW-1:0] client;
    hn_r_t            r;
  } r_route_t;

  typedef struct packed {
    hn_stamp_t stamp;
    hn_b_t     b;
  } b_stamped_t;

  typedef struct packed {
    logic [AwClW-1:0] client;
    hn_stamp_t        stamp;
    hn_b_t            b;
  } b_route_t;

  // ---------------------------------------------------------------------------
  // ID RANGES
  // ---------------------------------------------------------------------------
  function automatic logic id_in(input logic [MAxiIdW-1:0] id, input logic [MAxiIdW-1:0] base,
                                 input logic [MAxiIdW:0] count);
    return ({1'b0, id} >= {1'b0, base}) && ({1'b0, id} < ({1'b0, base} + count));
  endfunction

  function automatic logic ar_client_owns(input int unsigned client, input logic [MAxiIdW-1:0] id);
    case (client)
      ArDma: return id_in(id, IdDmaRdBase, (MAxiIdW + 1)'(DmaRdIds));
      ArFetch: return id_in(id, IdFetchBase, (MAxiIdW + 1)'(FetchIds));
      ArPrp: return id_in(id, IdPrpBase, (MAxiIdW + 1)'(PrpIds));
      ArQm: return id_in(id, IdQmBase, (MAxiIdW + 1)'(QmIds));
      ArPage: return id_in(id, IdPgBase, (MAxiIdW + 1)'(PgIds));
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic aw_client_owns(input int unsigned client, input logic [MAxiIdW-1:0] id);
    case (client)
      AwDma:   return id_in(id, IdDmaWrBase, (MAxiIdW + 1)'(DmaWrIds));
      AwCpl:   return id_in(id, IdCplBase, (MAxiIdW + 1)'(CplIds));
      default: return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // AR
  // ---------------------------------------------------------------------------
  hn_ax_t host_ar;
  logic host_ar_valid;
  logic ar_grant;
  logic [ArClW-1:0] ar_grant_idx;
  logic ar_grant_cmb;

  hn_mport_arb #(
      .NumClients(NumArClients)
  ) u_ar_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .gate_i      (1'b1),
      .valid_i     (ar_valid_i),
      .ready_o     (ar_ready_o),
      .req_i       (ar_i),
      .grant_o     (ar_grant),
      .grant_idx_o (ar_grant_idx),
      .grant_cmb_o (ar_grant_cmb),
      .host_valid_o(host_ar_valid),
      .host_ready_i(m_axi_arready_i),
      .host_o      (host_ar),
      .cmb_valid_o (cmb_ar_valid_o),
      .cmb_ready_i (cmb_ar_ready_i),
      .cmb_o       (cmb_ar_o)
  );

  assign m_axi_arvalid_o = host_ar_valid;
  assign m_axi_arid_o = host_ar.id;
  assign m_axi_araddr_o = host_ar.addr;
  assign m_axi_arlen_o = host_ar.len;
  assign m_axi_arsize_o = AxSize32;
  assign m_axi_arburst_o = AxBurstIncr;

  logic unused_ar_grant;
  assign unused_ar_grant = ^{ar_grant, ar_grant_idx, ar_grant_cmb};

  // ---------------------------------------------------------------------------
  // AW AND W ORDER
  // ---------------------------------------------------------------------------
  logic order_ready;
  logic aw_any;
  logic [AwClW-1:0] aw_pick;
  logic aw_pick_cmb;
  hn_ax_t host_aw;
  logic host_aw_valid;
  w_order_t order_push;
  w_order_t order_head;
  logic order_valid;
  logic order_pop;
  logic [$clog2(WOrderDepth + 1)-1:0] order_level;

  hn_mport_arb #(
      .NumClients(NumAwClients)
  ) u_aw_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .gate_i      (order_ready),
      .valid_i     (aw_valid_i),
      .ready_o     (aw_ready_o),
      .req_i       (aw_i),
      .grant_o     (aw_any),
      .grant_idx_o (aw_pick),
      .grant_cmb_o (aw_pick_cmb),
      .host_valid_o(host_aw_valid),
      .host_ready_i(m_axi_awready_i),
      .host_o      (host_aw),
      .cmb_valid_o (cmb_aw_valid_o),
      .cmb_ready_i (cmb_aw_ready_i),
      .cmb_o       (cmb_aw_o)
  );

  assign m_axi_awvalid_o = host_aw_valid;
  assign m_axi_awid_o = host_aw.id;
  assign m_axi_awaddr_o = host_aw.addr;
  assign m_axi_awlen_o = host_aw.len;
  assign m_axi_awsize_o = AxSize32;
  assign m_axi_awburst_o = AxBurstIncr;

  // W beats leave in AW grant order, one granted writer at a time. The order
  // entry also holds the writer one-hot, so the ready and valid terms of the
  // writers do not wait behind the index that selects the wide W data.
  assign order_push = '{client: aw_pick, select: NumAwClients'(1) << aw_pick, cmb: aw_pick_cmb};

  hn_fifo #(
      .Width($bits(w_order_t)),
      .Depth(WOrderDepth)
  ) u_w_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(aw_any),
      .push_ready_o(order_ready),
      .push_data_i (order_push),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_head),
      .level_o     (order_level)
  );

  logic  host_w_ready;
  logic  cmb_w_slice_ready;
  logic  w_target_ready;
  logic  w_go;
  hn_w_t w_head;
  hn_w_t host_w;
  logic  host_w_valid;

  assign w_target_ready = order_head.cmb ? cmb_w_slice_ready : host_w_ready;
  assign w_head = w_i[order_head.client];
  assign w_go = order_valid && |(w_valid_i & order_head.select) && w_target_ready;
  assign order_pop = w_go && w_head.last;

  assign w_ready_o = order_head.select & {NumAwClients{order_valid && w_target_ready}};

  hn_mport_slice #(
      .Width($bits(hn_w_t))
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_go && !order_head.cmb),
      .in_ready_o (host_w_ready),
      .in_data_i  (w_head),
      .out_valid_o(host_w_valid),
      .out_ready_i(m_axi_wready_i),
      .out_data_o (host_w)
  );

  logic unused_order_level;
  assign unused_order_level = ^order_level;

  assign m_axi_wvalid_o = host_w_valid;
  assign m_axi_wdata_o = host_w.data;
  assign m_axi_wstrb_o = host_w.strb;
  assign m_axi_wlast_o = host_w.last;

  // ---------------------------------------------------------------------------
  // R ROUTING
  // ---------------------------------------------------------------------------
  logic [ArSlots-1:0] r_ready_slot;
  hn_r_t host_r_in;
  hn_r_t host_r;
  logic host_r_valid;
  logic host_r_ready;
  logic cmb_r_valid;
  logic cmb_r_take;
  hn_r_t r_sel;
  logic r_sel_valid;
  logic r_from_cmb;
  logic r_prefer_cmb_q;
  logic r_route_ready;
  logic r_route_hit;
  r_route_t r_route;
  r_route_t r_out;
  logic r_out_valid;

  assign host_r_in = '{
          id: m_axi_rid_i,
          data: m_axi_rdata_i,
          resp: m_axi_rresp_i,
          last: m_axi_rlast_i
      };

  hn_mport_slice #(
      .Width($bits(hn_r_t))
  ) u_r_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid_i),
      .in_ready_o (m_axi_rready_o),
      .in_data_i  (host_r_in),
      .out_valid_o(host_r_valid),
      .out_ready_i(host_r_ready),
      .out_data_o (host_r)
  );

  // Host and CMB returns alternate when both wait.
  assign cmb_r_valid = CmbEn && cmb_r_valid_i;
  assign r_from_cmb = cmb_r_valid && (!host_r_valid || r_prefer_cmb_q);
  assign r_sel = r_from_cmb ? cmb_r_i : host_r;
  assign r_sel_valid = host_r_valid || cmb_r_valid;
  assign host_r_ready = r_route_ready && !r_from_cmb;
  assign cmb_r_take = r_route_ready && r_from_cmb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r_prefer_cmb_q <= 1'b0;
    else if (r_sel_valid && r_route_ready) r_prefer_cmb_q <= !r_from_cmb;
  end

  always_comb begin
    r_route.client = '0;
    r_route.r = r_sel;
    r_route_hit = 1'b0;
    for (int client = 0; client < NumArClients; client++) begin
      if (ar_client_owns(client, r_sel.id)) begin
        r_route.client = ArClW'(client);
        r_route_hit = 1'b1;
      end
    end
  end

  // A beat with an ID nobody owns is taken and dropped.
  hn_mport_slice #(
      .Width($bits(r_route_t))
  ) u_r_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r_sel_valid && r_route_hit),
      .in_ready_o (r_route_ready),
      .in_data_i  (r_route),
      .out_valid_o(r_out_valid),
      .out_ready_i(r_ready_slot[r_out.client]),
      .out_data_o (r_out)
  );

  always_comb begin
    r_ready_slot = '0;
    r_ready_slot[NumArClients-1:0] = r_ready_i;
  end

  always_comb begin
    r_valid_o = '0;
    if (r_out_valid) r_valid_o[r_out.client] = 1'b1;
  end
  assign r_o = r_out.r;

  // ---------------------------------------------------------------------------
  // CYCLE STAMP
  // ---------------------------------------------------------------------------
  hn_stamp_t stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stamp_q <= '0;
    else stamp_q <= stamp_q + 1'b1;
  end

  assign stamp_o = stamp_q;

  // ---------------------------------------------------------------------------
  // B ROUTING
  // ---------------------------------------------------------------------------
  // A host B is stamped at its handshake on m_axi and a CMB B when the merge
  // takes it, and the stamp travels with it through both slices.
  b_stamped_t host_b_in;
  b_stamped_t host_b;
  logic host_b_valid;
  logic host_b_ready;
  logic cmb_b_valid;
  logic cmb_b_take;
  hn_b_t b_sel;
  logic b_sel_valid;
  logic b_from_cmb;
  logic b_prefer_cmb_q;
  logic b_route_ready;
  logic b_route_hit;
  b_route_t b_route;
  b_route_t b_out;
  logic b_out_valid;

  assign host_b_in = '{stamp: stamp_q, b: '{id: m_axi_bid_i, resp: m_axi_bresp_i}};

  hn_mport_slice #(
      .Width($bits(b_stamped_t))
  ) u_b_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_bvalid_i),
      .in_ready_o (m_axi_bready_o),
      .in_data_i  (host_b_in),
      .out_valid_o(host_b_valid),
      .out_ready_i(host_b_ready),
      .out_data_o (host_b)
  );

  assign cmb_b_valid = CmbEn && cmb_b_valid_i;
  assign b_from_cmb = cmb_b_valid && (!host_b_valid || b_prefer_cmb_q);
  assign b_sel = b_from_cmb ? cmb_b_i : host_b.b;
  assign b_sel_valid = host_b_valid || cmb_b_valid;
  assign host_b_ready = b_route_ready && !b_from_cmb;
  assign cmb_b_take = b_route_ready && b_from_cmb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) b_prefer_cmb_q <= 1'b0;
    else if (b_sel_valid && b_route_ready) b_prefer_cmb_q <= !b_from_cmb;
  end

  always_comb begin
    b_route.client = '0;
    b_route.stamp = b_from_cmb ? stamp_q : host_b.stamp;
    b_route.b = b_sel;
    b_route_hit = 1'b0;
    for (int client = 0; client < NumAwClients; client++) begin
      if (aw_client_owns(client, b_sel.id)) begin
        b_route.client = AwClW'(client);
        b_route_hit = 1'b1;
      end
    end
  end

  hn_mport_slice #(
      .Width($bits(b_route_t))
  ) u_b_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_sel_valid && b_route_hit),
      .in_ready_o (b_route_ready),
      .in_data_i  (b_route),
      .out_valid_o(b_out_valid),
      .out_ready_i(b_ready_i[b_out.client]),
      .out_data_o (b_out)
  );

  always_comb begin
    b_valid_o = '0;
    if (b_out_valid) b_valid_o[b_out.client] = 1'b1;
  end
  assign b_o = b_out.b;
  assign b_stamp_o = b_out.stamp;

  // ---------------------------------------------------------------------------
  // CMB SIDE
  // ---------------------------------------------------------------------------
  if (CmbEn) begin : g_cmb
    hn_mport_slice #(
        .Width($bits(hn_w_t))
    ) u_cmb_w_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (w_go && order_head.cmb),
        .in_ready_o (cmb_w_slice_ready),
        .in_data_i  (w_head),
        .out_valid_o(cmb_w_valid_o),
        .out_ready_i(cmb_w_ready_i),
        .out_data_o (cmb_w_o)
    );

    assign cmb_r_ready_o = cmb_r_take;
    assign cmb_b_ready_o = cmb_b_take;
  end else begin : g_no_cmb
    assign cmb_w_slice_ready = 1'b0;
    assign cmb_w_valid_o = 1'b0;
    assign cmb_w_o = '0;
    assign cmb_r_ready_o = 1'b0;
    assign cmb_b_ready_o = 1'b0;

    logic unused_cmb;
    assign unused_cmb = ^{cmb_w_ready_i, cmb_r_i, cmb_b_i, cmb_r_take, cmb_b_take};
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  for (genvar client = 0; client < NumArClients; client++) begin : g_ar_check
    `HN_ASSERT_STABLE(ar_stable_a, ar_valid_i[client], ar_ready_o[client], ar_i[client])
    `HN_ASSERT(ar_id_owned_a, ar_valid_i[client] |-> ar_client_owns(client, ar_i[client].id))
    `HN_ASSERT(ar_len_a, ar_valid_i[client] |-> (ar_i[client].len < AxiLenW'(16)))
    if (!CmbEn) begin : g_boot
      `HN_ASSERT(ar_no_cmb_a, !(ar_valid_i[client] && ar_i[client].cmb))
    end
  end

  for (genvar client = 0; client < NumAwClients; client++) begin : g_aw_check
    `HN_ASSERT_STABLE(aw_stable_a, aw_valid_i[client], aw_ready_o[client], aw_i[client])
    `HN_ASSERT_STABLE(w_stable_a, w_valid_i[client], w_ready_o[client], w_i[client])
    `HN_ASSERT(aw_id_owned_a, aw_valid_i[client] |-> aw_client_owns(client, aw_i[client].id))
    if (!CmbEn) begin : g_boot
      `HN_ASSERT(aw_no_cmb_a, !(aw_valid_i[client] && aw_i[client].cmb))
    end
  end

  `HN_ASSERT(w_one_grant_a, $onehot0(w_ready_o))
  `HN_ASSERT(r_route_known_a, r_sel_valid |-> r_route_hit)
  `HN_ASSERT(b_route_known_a, b_sel_valid |-> b_route_hit)
  `HN_ASSERT_STABLE(m_ar_stable_a, m_axi_arvalid_o, m_axi_arready_i, host_ar)
  `HN_ASSERT_STABLE(m_aw_stable_a, m_axi_awvalid_o, m_axi_awready_i, host_aw)
  `HN_ASSERT_STABLE(m_w_stable_a, m_axi_wvalid_o, m_axi_wready_i, host_w)
  `HN_ASSERT_KNOWN(m_arvalid_known_a, m_axi_arvalid_o)
  `HN_ASSERT_KNOWN(m_awvalid_known_a, m_axi_awvalid_o)
  `HN_ASSERT(w_order_grant_a, aw_any |-> order_ready)
  `HN_ASSERT(w_order_select_a,
             order_valid |-> (order_head.select == NumAwClients'(1) << order_head.client))
  `HN_ASSERT_KNOWN(m_wvalid_known_a, m_axi_wvalid_o)
  `HN_COVER(r_backpressure_c, |(r_valid_o & ~r_ready_i))

endmodule
