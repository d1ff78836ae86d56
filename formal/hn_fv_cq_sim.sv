// CQ pipe properties as concurrent assertions for simulation.
module hn_fv_cq_sim
  import hn_pkg::*;
  import hn_qctx_pkg::*;
  import hn_fv_pkg::*;
#(
    parameter int unsigned Latency = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             take_i,
    input hn_fv_cq_expect_t expect_i,    // model outcome of the op entering now
    input logic             rsp_valid_i,
    input hn_cq_rsp_t       rsp_i,
    input logic             write_valid_i,  // op in the write stage
    input logic             write_qvalid_i,
    input hn_cq_ptr_t       write_ptr_i,
    input logic [QCntW-1:0] write_size_i,
    input logic [QCntW-1:0] write_occupied_i,
    input hn_fv_cq_expect_t write_expect_i,
    input logic             write_post_i,  // a granted post
    input logic             write_new_phase_i,
    input logic [QIdxW-1:0] write_new_tail_i,
    input logic             pending_i,  // initializer due or running
    input logic [CqInputs-1:0] offer_i,  // op on offer and not held
    input logic [CqInputs-1:0] ready_i,
    input logic [NumQueues-1:0] qvalid_i,  // queues the pipe holds valid
    input logic [NumQueues-1:0] rule_i  // occupied plus reserved below the size, from the RAMs
);
  `include "hn_assert.svh"

  // ONE RESPONSE PER OP
  `HN_ASSERT(cq_rsp_follows_op_a, take_i |-> ##Latency rsp_valid_i &&
             (rsp_i.kind == $past(expect_i.kind, Latency)) &&
             (rsp_i.src == $past(expect_i.src, Latency)) &&
             (rsp_i.qid == $past(expect_i.qid, Latency)) &&
             (rsp_i.tag == $past(expect_i.tag, Latency)))
  `HN_ASSERT(cq_rsp_has_op_a, rsp_valid_i |-> $past(take_i, Latency))

  // POSTS
  `HN_ASSERT(cq_post_room_a, take_i && (expect_i.kind == CqOpPost) &&
             (expect_i.occupied + 1'b1 >= expect_i.size) |-> ##Latency !rsp_i.ok)
  `HN_ASSERT(cq_post_grant_a, take_i && (expect_i.kind == CqOpPost) |->
             ##Latency (rsp_i.ok == $past(expect_i.ok, Latency)))
  `HN_ASSERT(cq_post_phase_a, take_i && (expect_i.kind == CqOpPost) && expect_i.ok |->
             ##Latency (rsp_i.index == $past(expect_i.index, Latency)) &&
             (rsp_i.phase == $past(expect_i.phase, Latency)))

  // HEAD DOORBELLS
  `HN_ASSERT(cq_head_check_a, take_i && (expect_i.kind == CqOpHead) |->
             ##Latency (rsp_i.ok == $past(expect_i.ok, Latency)))

  // RESERVATIONS
  `HN_ASSERT(cq_reserve_grant_a, take_i && (expect_i.kind == CqOpReserve) |->
             ##Latency (rsp_i.ok == $past(expect_i.ok, Latency)) &&
             (rsp_i.count == $past(expect_i.count, Latency)))
  `HN_ASSERT(cq_unreserve_a, take_i && (expect_i.kind == CqOpUnreserve) |->
             ##Latency (rsp_i.ok == $past(expect_i.ok, Latency)) &&
             (rsp_i.count == $past(expect_i.count, Latency)))
  `HN_ASSERT(cq_bound_count_a, take_i && ((expect_i.kind == CqOpBind) ||
             (expect_i.kind == CqOpUnbind) || (expect_i.kind == CqOpQuery)) |->
             ##Latency (rsp_i.ok == $past(expect_i.ok, Latency)) &&
             (rsp_i.count == $past(expect_i.count, Latency)))

  // CONTEXT IN THE WRITE STAGE
  `HN_ASSERT(cq_state_match_a, write_valid_i && write_expect_i.qvalid |-> write_qvalid_i &&
             (write_ptr_i.head == write_expect_i.head) && (write_ptr_i.tail == write_expect_i.tail) &&
             (write_ptr_i.phase == write_expect_i.tail_phase) &&
             (write_ptr_i.reserved == write_expect_i.reserved) &&
             (write_size_i == write_expect_i.size))
  `HN_ASSERT(cq_phase_wrap_a, write_valid_i && write_post_i |->
             (write_new_phase_i == (write_ptr_i.phase ^ (write_new_tail_i == '0))))
  `HN_ASSERT(cq_reserved_in_room_a, write_valid_i && write_qvalid_i |->
             (write_occupied_i + write_ptr_i.reserved < write_size_i))


  // RESERVATION RULE
  for (genvar q = 0; q < NumQueues; q++) begin : g_rule
    `HN_ASSERT(cq_reserve_rule_a, !pending_i && qvalid_i[q] |-> rule_i[q])
  end

  // PROGRESS: no op waits 2 * CqInputs cycles outside initialization
  for (genvar i = 0; i < CqInputs; i++) begin : g_progress
    `HN_ASSERT(cq_accept_bound_a, (offer_i[i] && !ready_i[i] && !pending_i) [* 2 * CqInputs - 1]
               |=> !(offer_i[i] && !ready_i[i] && !pending_i))
  end

endmodule
