// Sleep bits of SQs held back by a full CQ, set and cleared in CQ pipe order.
module hn_arb_sleep
  import hn_pkg::*;
  import hn_arb_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  hn_ctrl_t                   ctrl_i,
    input  logic                       sq_rsp_valid_i,
    input  hn_sq_rsp_t                 sq_rsp_i,
    input  logic                       cq_rsp_valid_i,
    input  hn_cq_rsp_t                 cq_rsp_i,
    output logic       [NumQueues-1:0] awake_o
);
  `include "hn_assert.svh"

  localparam int unsigned PadQueues = NumGroups * GroupSize;

  // ---------------------------------------------------------------------------
  // EVENT DECODE
  // ---------------------------------------------------------------------------
  // A refused reservation names its SQ in the echoed tag field. Every CQ pipe
  // result passes one register before it reaches the bits, refusals and wakes
  // alike, so they land in the order the pipe produced them.
  logic cq_sleep;
  logic cq_wake;
  logic sq_bind;
  logic sq_mark;
  logic sq_unbind;

  assign cq_sleep = cq_rsp_valid_i && (cq_rsp_i.kind == CqOpReserve) &&
      (cq_rsp_i.src == SrcFetch) && !cq_rsp_i.ok;
  assign cq_wake = cq_rsp_valid_i && (((cq_rsp_i.kind == CqOpHead) && cq_rsp_i.ok) ||
                                      ((cq_rsp_i.kind == CqOpUnreserve) && cq_rsp_i.ok) ||
                                      (cq_rsp_i.kind == CqOpCreate) || (cq_rsp_i.kind == CqOpDelete));
  assign sq_bind = sq_rsp_valid_i && (sq_rsp_i.kind == SqOpCreate) && sq_rsp_i.ok;
  assign sq_mark = sq_rsp_valid_i && (sq_rsp_i.kind == SqOpMarkDel);
  assign sq_unbind = sq_rsp_valid_i && (sq_rsp_i.kind == SqOpDelete);

  logic sleep_q;
  logic [QidW-1:0] sleep_sqid_q;
  logic [QidW-1:0] sleep_cqid_q;
  logic wake_q;
  logic [NumGroups-1:0][QidW-1:0] wake_cqid_q;  // one copy per group, to split the fan-out
  logic bind_q;
  logic mark_q;
  logic unbind_q;
  logic [QidW-1:0] sq_qid_q;
  logic [QidW-1:0] bind_cqid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_q <= 1'b0;
      sleep_sqid_q <= '0;
      sleep_cqid_q <= '0;
      wake_q <= 1'b0;
      wake_cqid_q <= '0;
      bind_q <= 1'b0;
      mark_q <= 1'b0;
      unbind_q <= 1'b0;
      sq_qid_q <= '0;
      bind_cqid_q <= '0;
    end else begin
      sleep_q  <= cq_sleep && !ctrl_i.clear;
      wake_q   <= cq_wake && !ctrl_i.clear;
      bind_q   <= sq_bind && !ctrl_i.clear;
      mark_q   <= sq_mark && !ctrl_i.clear;
      unbind_q <= sq_unbind && !ctrl_i.clear;
      if (cq_sleep) begin
        sleep_sqid_q <= QidW'(cq_rsp_i.tag);
        sleep_cqid_q <= cq_rsp_i.qid;
      end
      if (cq_wake) wake_cqid_q <= {NumGroups{cq_rsp_i.qid}};
      if (sq_bind || sq_mark || sq_unbind) begin
        sq_qid_q <= sq_rsp_i.qid;
        bind_cqid_q <= sq_rsp_i.cqid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SLEEP BITS
  // ---------------------------------------------------------------------------
  // Each SQ keeps the CQ it is bound to, so a wake clears every sleeper of that
  // CQ in one cycle with one compare per SQ and no table search.
  logic [PadQueues-1:0] asleep_q;
  logic [PadQueues-1:0] bound_q;
  logic [PadQueues-1:0][QidW-1:0] cqid_q;
  logic [PadQueues-1:0] woken;

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    for (genvar i = 0; i < GroupSize; i++) begin : g_sq
      localparam int unsigned Q = g * GroupSize + i;

      if (Q < NumQueues && Q != 0) begin : g_io
        logic put_to_sleep;
        logic own_event;

        // A refusal owed from before a controller reset finds its SQ unbound
        assign woken[Q] = wake_q && (cqid_q[Q] == wake_cqid_q[g]);
        assign put_to_sleep = sleep_q && (sleep_sqid_q == QidW'(Q)) && bound_q[Q];
        assign own_event = (bind_q || mark_q || unbind_q) && (sq_qid_q == QidW'(Q));

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            asleep_q[Q] <= 1'b0;
            bound_q[Q]  <= 1'b0;
            cqid_q[Q]   <= '0;
          end else if (ctrl_i.clear) begin
            asleep_q[Q] <= 1'b0;
            bound_q[Q]  <= 1'b0;
          end else begin
            if (own_event) asleep_q[Q] <= 1'b0;
            else if (put_to_sleep) asleep_q[Q] <= 1'b1;
            else if (woken[Q]) asleep_q[Q] <= 1'b0;
            if (own_event && bind_q) bound_q[Q] <= 1'b1;
            if (own_event && unbind_q) bound_q[Q] <= 1'b0;
            if (own_event && bind_q) cqid_q[Q] <= bind_cqid_q;
          end
        end
      end else begin : g_none
        // The admin SQ reserves no CQ slot, so it never sleeps
        assign asleep_q[Q] = 1'b0;
        assign bound_q[Q]  = (Q == 0);
        assign cqid_q[Q]   = '0;
        assign woken[Q]    = 1'b0;
      end
    end
  end

  assign awake_o = ~asleep_q[NumQueues-1:0];

  logic unused_bits;
  assign unused_bits = ^{ctrl_i, sq_rsp_i, cq_rsp_i, asleep_q, bound_q, cqid_q};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // Refusals owed from before a controller reset arrive before the first SQ
  // is created again, so every later refusal names a bound SQ.
  logic settled_q;
  logic [QidW-1:0] sleeper_cqid;
  logic sleeper_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 1'b0;
    else if (ctrl_i.clear) settled_q <= 1'b0;
    else if (bind_q) settled_q <= 1'b1;
  end

  // a refusal of a bound SQ, and no event of that SQ in the same cycle
  logic landed_q;
  logic [QidW-1:0] landed_qid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= 1'b0;
      landed_qid_q <= '0;
    end else begin
      landed_q <= sleep_q && sleeper_bound && !ctrl_i.clear &&
          !((bind_q || mark_q || unbind_q) && (sq_qid_q == sleep_sqid_q));
      landed_qid_q <= sleep_sqid_q;
    end
  end

  always_comb begin
    sleeper_cqid  = '0;
    sleeper_bound = 1'b0;
    for (int q = 0; q < int'(NumQueues); q++) begin
      if (sleep_sqid_q == QidW'(q)) begin
        sleeper_cqid  = cqid_q[q];
        sleeper_bound = bound_q[q];
      end
    end
  end

  `HN_ASSERT(one_cq_event_a, !(sleep_q && wake_q))
  `HN_ASSERT(sleep_sq_in_range_a,
             sleep_q |-> (32'(sleep_sqid_q) < NumQueues) && (sleep_sqid_q != '0))
  `HN_ASSERT(sleep_sq_bound_a, sleep_q && settled_q |-> sleeper_bound)
  `HN_ASSERT(sleep_on_own_cq_a, sleep_q && sleeper_bound |-> sleeper_cqid == sleep_cqid_q)
  `HN_ASSERT(sleep_lands_a, landed_q |-> !awake_o[landed_qid_q])
  `HN_ASSERT(wake_clears_a, wake_q && !ctrl_i.clear |=> (asleep_q & $past(woken)) == '0)
  `HN_ASSERT(admin_awake_a, awake_o[0])
  `HN_ASSERT(sleeper_is_bound_a, (asleep_q & ~bound_q) == '0)
  `HN_ASSERT_KNOWN(awake_known_a, awake_o)
  `HN_COVER(sleep_c, sleep_q && sleeper_bound)
  `HN_COVER(wake_sleeper_c, wake_q && ((woken & asleep_q) != '0))

endmodule
