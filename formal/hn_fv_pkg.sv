// Types shared by the proof harnesses and their simulation checkers.
package hn_fv_pkg;
  import hn_pkg::*;

  // Where a tag stands, as its users see it
  typedef enum logic [2:0] {
    ShFree      = 3'd0,
    ShTaken     = 3'd1,
    ShRecorded  = 3'd2,
    ShCompleted = 3'd3,
    ShPosted    = 3'd4
  } hn_fv_phase_e;

  // Outcome of a CQ pipe op predicted at its entry, with the queue state before it
  typedef struct packed {
    logic             valid;
    hn_cq_op_e        kind;
    hn_src_e          src;
    logic [QidW-1:0]  qid;
    logic [TagW-1:0]  tag;
    logic             ok;
    logic [QIdxW-1:0] index;
    logic             phase;
    logic [QCntW-1:0] count;
    logic             qvalid;
    logic [QCntW-1:0] size;
    logic [QIdxW-1:0] head;
    logic [QIdxW-1:0] tail;
    logic             tail_phase;
    logic [QCntW-1:0] reserved;
    logic [QidW:0]    bound;
    logic [QCntW-1:0] occupied;
  } hn_fv_cq_expect_t;

  // Model of one CQ
  typedef struct packed {
    logic              valid;
    logic [QCntW-1:0]  size;
    logic [QIdxW-1:0]  head;
    logic [QIdxW-1:0]  tail;
    logic              phase;
    logic [QCntW-1:0]  reserved;
    logic [QidW:0]     bound;  // as wide as the pipe keeps it
  } hn_fv_cq_state_t;

endpackage
