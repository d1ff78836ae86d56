// Address channel arbiter of the manager port, steering each grant to the host or the CMB.
module hn_mport_arb
  import hn_pkg::*;
#(
    parameter  int unsigned NumClients = 2,
    localparam int unsigned IdxW       = (NumClients > 1) ? $clog2(NumClients) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic gate_i,  // a grant may be taken this cycle

    // clients
    input  logic   [NumClients-1:0] valid_i,
    output logic   [NumClients-1:0] ready_o,
    input  hn_ax_t [NumClients-1:0] req_i,

    // the grant of this cycle
    output logic            grant_o,
    output logic [IdxW-1:0] grant_idx_o,
    output logic            grant_cmb_o,

    // host and CMB sides
    output logic   host_valid_o,
    input  logic   host_ready_i,
    output hn_ax_t host_o,
    output logic   cmb_valid_o,
    input  logic   cmb_ready_i,
    output hn_ax_t cmb_o
);
  `include "hn_assert.svh"

  localparam int unsigned Slots = 1 << IdxW;  // the pick indexes a full power of two

  // ---------------------------------------------------------------------------
  // PICK
  // ---------------------------------------------------------------------------
  logic host_slice_ready;
  logic cmb_slice_ready;
  logic [Slots-1:0] slot_cmb;
  hn_ax_t [Slots-1:0] slot_req;
  logic [NumClients-1:0] want;
  logic any;
  logic [IdxW-1:0] pick;
  logic [IdxW-1:0] last_q;

  always_comb begin
    slot_cmb = '0;
    slot_req = '0;
    for (int client = 0; client < NumClients; client++) begin
      slot_req[client] = req_i[client];
      slot_cmb[client] = CmbEn && req_i[client].cmb;
      want[client] = valid_i[client] && gate_i &&
          (slot_cmb[client] ? cmb_slice_ready : host_slice_ready);
    end
  end

  hn_rr_pick #(
      .N(NumClients)
  ) u_pick (
      .req_i  (want),
      .last_i (last_q),
      .valid_o(any),
      .idx_o  (pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_q <= '0;
    else if (any) last_q <= pick;
  end

  always_comb begin
    ready_o = '0;
    if (any) ready_o[pick] = 1'b1;
  end

  assign grant_o = any;
  assign grant_idx_o = pick;
  assign grant_cmb_o = slot_cmb[pick];

  // ---------------------------------------------------------------------------
  // HOST AND CMB SLICES
  // ---------------------------------------------------------------------------
  hn_mport_slice #(
      .Width($bits(hn_ax_t))
  ) u_host_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (any && !slot_cmb[pick]),
      .in_ready_o (host_slice_ready),
      .in_data_i  (slot_req[pick]),
      .out_valid_o(host_valid_o),
      .out_ready_i(host_ready_i),
      .out_data_o (host_o)
  );

  if (CmbEn) begin : g_cmb
    hn_mport_slice #(
        .Width($bits(hn_ax_t))
    ) u_cmb_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (any && slot_cmb[pick]),
        .in_ready_o (cmb_slice_ready),
        .in_data_i  (slot_req[pick]),
        .out_valid_o(cmb_valid_o),
        .out_ready_i(cmb_ready_i),
        .out_data_o (cmb_o)
    );
  end else begin : g_no_cmb
    assign cmb_slice_ready = 1'b0;
    assign cmb_valid_o = 1'b0;
    assign cmb_o = '0;

    logic unused_cmb;
    assign unused_cmb = cmb_ready_i;
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HN_ASSERT(one_grant_a, $onehot0(ready_o))
  `HN_ASSERT(grant_is_valid_a, any |-> valid_i[pick] && gate_i)
  `HN_ASSERT_STABLE(host_stable_a, host_valid_o, host_ready_i, host_o)
  `HN_ASSERT_STABLE(cmb_stable_a, cmb_valid_o, cmb_ready_i, cmb_o)
  `HN_ASSERT_KNOWN(host_valid_known_a, host_valid_o)

endmodule
