// Completion engine properties as concurrent assertions for simulation.
module hn_fv_cpl_sim
  import hn_pkg::*;
  import hn_fv_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // CQ pipe side
    input logic                     cq_op_valid_i,
    input logic                     cq_op_ready_i,
    input hn_cq_op_t                cq_op_i,
    input logic                     cq_rsp_valid_i,
    input hn_cq_rsp_t               cq_rsp_i,
    input logic                     grant_i,         // a post granted now
    input logic      [NumTags-1:0] offer_ok_i,      // tag taken, not posted, not in the pipe
    input logic      [NumTags-1:0] older_taken_i,   // of the granted tag, taken before it and not posted
    input logic      [   QidW-1:0] tag_cqid_i     [NumTags],
    input logic      [NumQueues-1:0] room_ok_i,     // posted plus reserved below the size

    // Manager port
    input logic                 aw_valid_i,
    input logic                 aw_ready_i,
    input hn_ax_t               aw_i,
    input logic                 aw_posted_i,   // the AW address is the slot of a posted completion
    input logic                 aw_id_free_i,  // no write response due on that ID
    input logic                 w_valid_i,
    input logic                 w_ready_i,
    input hn_w_t                w_i,
    input logic [LineBits-1:0]  w_expect_i,
    input logic [MAxiStrbW-1:0] w_strb_expect_i,
    input logic                 w_sqhd_ok_i,   // SQHD read after the completion was taken
    input logic                 b_take_i,
    input logic                 b_error_i,

    // After the write response
    input logic                 free_valid_i,
    input logic                 free_ready_i,
    input logic [TagW-1:0]      free_tag_i,
    input logic                 free_done_i,   // that tag's write response was taken
    input logic                 irq_valid_i,
    input logic                 irq_owed_i,    // a CQ of that vector is owed a message
    input logic                 irq_stamp_ok_i,  // it carries the stamp of the last response taken
    input logic                 retire_valid_i,  // retire op offered
    input logic                 retire_owed_i,
    input logic                 fatal_i,
    input logic                 error_seen_i,   // an error response since the last reset

    // Progress
    input logic [NumTags-1:0] waiting_i  // waiting for its entry, environment prompt, CQ with room
);
  `include "hn_assert.svh"

  // POSTS
  `HN_ASSERT(cpl_post_offer_a, cq_op_valid_i |-> (cq_op_i.kind == CqOpPost) && (cq_op_i.src == SrcCpl) &&
             offer_ok_i[cq_op_i.tag] && (cq_op_i.qid == tag_cqid_i[cq_op_i.tag]))
  `HN_ASSERT(cpl_post_stable_a, cq_op_valid_i && !cq_op_ready_i |=> cq_op_valid_i && $stable(cq_op_i))
  `HN_ASSERT(cpl_post_rsp_a, cq_op_valid_i && cq_op_ready_i |-> ##CqPipeLatency cq_rsp_valid_i &&
             (cq_rsp_i.src == SrcCpl) && (cq_rsp_i.tag == $past(cq_op_i.tag, CqPipeLatency)))
  `HN_ASSERT(cpl_clear_quiet_a, clear_i |-> !cq_op_valid_i)
  `HN_ASSERT(cpl_post_order_a, grant_i |-> (older_taken_i == '0))
  for (genvar q = 0; q < NumQueues; q++) begin : g_room
    `HN_ASSERT(cpl_no_overrun_a, room_ok_i[q])
  end

  // ENTRY WRITES
  `HN_ASSERT(cpl_entry_slot_a, aw_valid_i |-> aw_posted_i && aw_id_free_i && (aw_i.len == '0) &&
             !aw_i.cmb && (aw_i.id[MAxiIdW-1:WrIdW] == IdCplBase[MAxiIdW-1:WrIdW]))
  `HN_ASSERT(cpl_aw_stable_a, aw_valid_i && !aw_ready_i |=> aw_valid_i && $stable(aw_i))
  `HN_ASSERT(cpl_entry_data_a, w_valid_i |-> (w_i.data == w_expect_i) && (w_i.strb == w_strb_expect_i) &&
             w_i.last && w_sqhd_ok_i)
  `HN_ASSERT(cpl_w_stable_a, w_valid_i && !w_ready_i |=> w_valid_i && $stable(w_i))

  // AFTER THE WRITE RESPONSE
  `HN_ASSERT(cpl_free_after_b_a, free_valid_i |-> free_done_i)
  `HN_ASSERT(cpl_free_stable_a, free_valid_i && !free_ready_i |=> free_valid_i && $stable(free_tag_i))
  `HN_ASSERT(cpl_irq_after_b_a, irq_valid_i |-> irq_owed_i)
  `HN_ASSERT(cpl_irq_stamp_a, irq_valid_i |-> irq_stamp_ok_i)
  `HN_ASSERT(cpl_retire_after_b_a, retire_valid_i |-> retire_owed_i)
  `HN_ASSERT(cpl_fatal_a, b_take_i && b_error_i |=> fatal_i)

  // PROGRESS: no completion waits ProgressBound prompt cycles in a row
  for (genvar t = 0; t < NumTags; t++) begin : g_progress
    `HN_ASSERT(cpl_progress_a, (!error_seen_i && waiting_i[t]) [* ProgressBound - 1] |=>
               !(!error_seen_i && waiting_i[t]))
  end

endmodule
