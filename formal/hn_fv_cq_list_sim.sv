// PRP-list CQ properties as concurrent assertions for simulation.
module hn_fv_cq_list_sim
  import hn_pkg::*;
  import hn_qctx_pkg::*;
  import hn_fv_pkg::*;
  import hn_fv_cq_list_pkg::*;
#(
    parameter int unsigned Latency = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       take_i,
    input hn_fv_cql_expect_t          expect_i,      // model outcome of the op entering now
    input logic                       rsp_valid_i,
    input hn_cq_rsp_t                 rsp_i,
    input logic                       walk_valid_i,
    input hn_walk_req_t               walk_i,
    input logic                       epoch_i,       // model epoch
    input logic                       read_room_i,   // the host has room for another read
    input logic                       pending_i,
    input logic       [NumQueues-1:0] qvalid_i,
    input logic       [NumQueues-1:0] rule_i,
    input logic       [NumQueues-1:0] read_owed_i,   // list CQ whose tail page is held or read
    input logic                       chain_i        // a live answer in the write stage names a list page
);
  `include "hn_assert.svh"

  // ONE RESPONSE PER OP
  `HN_ASSERT(cql_rsp_follows_op_a, take_i |-> ##Latency rsp_valid_i &&
             (rsp_i.kind == $past(expect_i.cq.kind, Latency)) &&
             (rsp_i.src == $past(expect_i.cq.src, Latency)) &&
             (rsp_i.qid == $past(expect_i.cq.qid, Latency)) &&
             (rsp_i.tag == $past(expect_i.cq.tag, Latency)))
  `HN_ASSERT(cql_rsp_has_op_a, rsp_valid_i |-> $past(take_i, Latency))

  // POSTS
  `HN_ASSERT(cql_post_room_a, take_i && (expect_i.cq.kind == CqOpPost) &&
             (expect_i.cq.occupied + 1'b1 >= expect_i.cq.size) |-> ##Latency !rsp_i.ok)
  `HN_ASSERT(cql_post_grant_a, take_i && (expect_i.cq.kind == CqOpPost) |->
             ##Latency (rsp_i.ok == $past(expect_i.cq.ok, Latency)))
  `HN_ASSERT(cql_post_phase_a, take_i && (expect_i.cq.kind == CqOpPost) && expect_i.cq.ok |->
             ##Latency (rsp_i.index == $past(expect_i.cq.index, Latency)) &&
             (rsp_i.phase == $past(expect_i.cq.phase, Latency)))
  `HN_ASSERT(cql_post_addr_a, take_i && (expect_i.cq.kind == CqOpPost) && expect_i.cq.ok &&
             expect_i.cq.qvalid && expect_i.walk.list |->
             ##Latency (rsp_i.addr == $past(expect_i.addr, Latency)))

  // HEAD DOORBELLS, RESERVATIONS AND BINDINGS
  `HN_ASSERT(cql_head_check_a, take_i && (expect_i.cq.kind == CqOpHead) |->
             ##Latency (rsp_i.ok == $past(expect_i.cq.ok, Latency)))
  `HN_ASSERT(cql_count_a, take_i && ((expect_i.cq.kind == CqOpReserve) ||
             (expect_i.cq.kind == CqOpUnreserve) || (expect_i.cq.kind == CqOpBind) ||
             (expect_i.cq.kind == CqOpUnbind) || (expect_i.cq.kind == CqOpQuery) ||
             (expect_i.cq.kind == CqOpDelete)) |->
             ##Latency (rsp_i.ok == $past(expect_i.cq.ok, Latency)) &&
             (rsp_i.count == $past(expect_i.cq.count, Latency)))

  // PAGE ANSWERS AND LIST READS
  `HN_ASSERT(cql_page_wake_a, take_i && (expect_i.cq.kind == CqOpPage) |->
             ##Latency (rsp_i.ok == $past(expect_i.cq.ok, Latency)))
  `HN_ASSERT(cql_read_follows_op_a, take_i && expect_i.read |-> ##Latency walk_valid_i &&
             (walk_i.qid == $past(expect_i.cq.qid, Latency)) &&
             (walk_i.addr == $past(expect_i.read_addr, Latency)) &&
             (walk_i.tag.gen == $past(expect_i.read_gen, Latency)) &&
             (walk_i.tag.epoch == epoch_i) && !walk_i.tag.err && !walk_i.cmb)
  `HN_ASSERT(cql_read_has_op_a, walk_valid_i |-> $past(take_i && expect_i.read, Latency))
  `HN_ASSERT(cql_read_room_a, walk_valid_i |-> read_room_i)
  `HN_ASSERT(cql_no_chain_a, !chain_i)

  // PER QUEUE
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    `HN_ASSERT(cql_reserve_rule_a, !pending_i && qvalid_i[q] |-> rule_i[q])
    `HN_ASSERT(cql_read_owed_a, read_owed_i[q])
  end

endmodule
