// Miter of a PI lane sequencer against a copy with one mutated line.
module hn_eq_piseq
  import hn_pkg::*;
  import hn_pi_pkg::*;
#(
    parameter bit Insert = 1'b1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      abort_i,
    input logic                      req_valid_i,
    input hn_pi_lreq_t               req_i,
    input logic        [HandleW-1:0] handle_i,
    input logic                      step_take_i
);
  `include "hn_fv_assert.svh"

  // ---------------------------------------------------------------------------
  // BOTH COPIES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic req_ready;
    logic step_valid;
    hn_pi_step_t step;
    logic read;
    logic [BufLineW-1:0] read_line;
    logic busy;
  } seq_out_t;

  seq_out_t gold_raw;
  seq_out_t gate_raw;
  seq_out_t gold;
  seq_out_t gate;

  hn_pi_seq #(
      .Insert(Insert)
  ) u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .abort_i     (abort_i),
      .req_valid_i (req_valid_i),
      .req_ready_o (gold_raw.req_ready),
      .req_i       (req_i),
      .handle_i    (handle_i),
      .step_valid_o(gold_raw.step_valid),
      .step_take_i (step_take_i),
      .step_o      (gold_raw.step),
      .read_o      (gold_raw.read),
      .read_line_o (gold_raw.read_line),
      .busy_o      (gold_raw.busy)
  );

  `HN_EQ_GATE #(
      .Insert(Insert)
  ) u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .abort_i     (abort_i),
      .req_valid_i (req_valid_i),
      .req_ready_o (gate_raw.req_ready),
      .req_i       (req_i),
      .handle_i    (handle_i),
      .step_valid_o(gate_raw.step_valid),
      .step_take_i (step_take_i),
      .step_o      (gate_raw.step),
      .read_o      (gate_raw.read),
      .read_line_o (gate_raw.read_line),
      .busy_o      (gate_raw.busy)
  );

  // A step is read only with its valid and a line number only with its read
  always_comb begin
    gold = gold_raw;
    gate = gate_raw;
    if (!gold_raw.step_valid) gold.step = '0;
    if (!gate_raw.step_valid) gate.step = '0;
    if (!gold_raw.read) gold.read_line = '0;
    if (!gate_raw.read) gate.read_line = '0;
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  `HN_FV_ASSUME(reset_first_m, !first_q || !rst_ni)
  `HN_FV_ASSUME(reset_once_m, first_q || rst_ni)
  // The lane takes a step only while one is offered
  `HN_FV_ASSUME(take_when_valid_m, !step_take_i || gold_raw.step_valid)

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  `HN_FV_ASSERT(same_outputs_a, first_q || (gold == gate))

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANT
  // ---------------------------------------------------------------------------
  // Both copies hold the same registers, except the region flag while no pass is
  // active, which the next load sets before it is read.
  logic same_regs;

  always_comb begin
    same_regs =
        (u_gold.setup_valid_q == u_gate.setup_valid_q) &&
        (u_gold.setup_q == u_gate.setup_q) &&
        (u_gold.act_q == u_gate.act_q) &&
        (u_gold.geom_q == u_gate.geom_q) &&
        (u_gold.line_q == u_gate.line_q) &&
        (u_gold.pos_q == u_gate.pos_q) &&
        (u_gold.left_q == u_gate.left_q) &&
        (u_gold.left_small_q == u_gate.left_small_q) &&
        (u_gold.end_q == u_gate.end_q) &&
        (u_gold.rec_q == u_gate.rec_q) &&
        (u_gold.blk_q == u_gate.blk_q) &&
        (u_gold.newline_q == u_gate.newline_q) &&
        (u_gold.fresh_q == u_gate.fresh_q) &&
        (u_gold.first_q == u_gate.first_q) &&
        (u_gold.line_pi_q == u_gate.line_pi_q) &&
        (u_gold.rec_dws_q == u_gate.rec_dws_q) &&
        (u_gold.tail_q == u_gate.tail_q) &&
        (u_gold.rec_small_q == u_gate.rec_small_q) &&
        (u_gold.cov_small_q == u_gate.cov_small_q) &&
        (u_gold.has_pi_q == u_gate.has_pi_q);
  end

  `HN_FV_ASSERT(same_regs_a, first_q || same_regs)
  `HN_FV_ASSERT(same_region_a, first_q || !u_gold.act_q || (u_gold.meta_q == u_gate.meta_q))

endmodule
