// Input pick of a queue context pipe: one op a cycle, two ops of one queue a cycle apart.
module hn_qctx_pick
  import hn_pkg::*;
  import hn_qctx_pkg::*;
#(
    parameter int unsigned Inputs = SqInputs,
    parameter int unsigned PageInput = InPage,
    parameter type op_t = hn_sq_op_t,
    localparam int unsigned PickW = $clog2(Inputs)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [Inputs-1:0] op_valid_i,
    output logic [Inputs-1:0] op_ready_o,
    input  op_t  [Inputs-1:0] op_i,
    input  logic [Inputs-1:0] hold_i,
    input  logic              walks_full_i,  // only page ops may enter
    input  logic              stall_i,       // initializer waiting or running
    input  logic              wide_i,        // I/O queues take the larger entry size
    output logic              accept_o,
    output logic [  QidW-1:0] pick_qid_o,
    output logic              b_valid_o,
    output op_t               b_op_o,
    output logic              b_wide_o
);
  `include "hn_assert.svh"

  logic [Inputs-1:0] pick_req;
  logic [PickW-1:0] last_q;
  logic pick_valid;
  logic [PickW-1:0] pick_idx;
  op_t pick_op;
  logic conflict;
  logic accept;

  logic b_valid_q;
  op_t b_op_q;
  logic b_wide_q;

  // Page ops always pass, so a walk in progress always finishes
  always_comb begin
    pick_req = op_valid_i & ~hold_i;
    if (walks_full_i) begin
      for (int i = 0; i < int'(Inputs); i++) begin
        if (i != int'(PageInput)) pick_req[i] = 1'b0;
      end
    end
  end

  hn_rr_pick #(
      .N(Inputs)
  ) u_pick (
      .req_i  (pick_req),
      .last_i (last_q),
      .valid_o(pick_valid),
      .idx_o  (pick_idx)
  );

  // Muxes are written out so that an index past the last entry reads zero
  always_comb begin
    pick_op = '0;
    for (int i = 0; i < int'(Inputs); i++) begin
      if (pick_idx == PickW'(i)) pick_op = op_i[i];
    end
  end

  // Two ops of one queue are kept a cycle apart, so stage B only ever needs the
  // registered result of stage D and never the arithmetic of stage C.
  // The queue compare is made on every input ahead of the pick, so a ready
  // only waits for the grant.
  logic [Inputs-1:0] conflict_in;

  always_comb begin
    for (int i = 0; i < int'(Inputs); i++) begin
      conflict_in[i] = b_valid_q && (b_op_q.qid == op_i[i].qid);
    end
  end

  assign conflict = b_valid_q && (b_op_q.qid == pick_op.qid);
  assign accept   = pick_valid && !conflict && !stall_i;

  always_comb begin
    for (int i = 0; i < int'(Inputs); i++) begin
      op_ready_o[i] = pick_valid && (pick_idx == PickW'(i)) && !conflict_in[i] && !stall_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= PickW'(Inputs - 1);
      b_valid_q <= 1'b0;
      b_op_q <= '0;
      b_wide_q <= 1'b0;
    end else begin
      b_valid_q <= accept;
      if (accept) begin
        last_q   <= pick_idx;
        b_op_q   <= pick_op;
        b_wide_q <= (pick_op.qid != '0) && wide_i;
      end
    end
  end

  assign accept_o  = accept;
  assign pick_qid_o = pick_op.qid;
  assign b_valid_o = b_valid_q;
  assign b_op_o    = b_op_q;
  assign b_wide_o  = b_wide_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < Inputs; i++) begin : g_in_check
    `HN_ASSERT_STABLE(op_stable_a, op_valid_i[i], op_ready_o[i], op_i[i])
  end

  `HN_ASSERT(one_accept_a, $onehot0(op_ready_o))
  `HN_ASSERT(ready_only_valid_a, (op_ready_o & ~op_valid_i) == '0)
  `HN_ASSERT(accept_is_ready_a, accept == (op_ready_o != '0))
  `HN_ASSERT(no_hold_taken_a, (op_ready_o & hold_i) == '0)
  `HN_ASSERT(walks_full_pages_only_a, walks_full_i && accept |-> pick_idx == PickW'(PageInput))

endmodule
