// Types of the completion engine harness and its simulation checker.
package hn_fv_cpl_pkg;
  import hn_pkg::*;

  localparam int unsigned CqPipeLatency = 4;  // op taken to response, CQ pipe
  localparam int unsigned SqPipeLatency = 3;  // op taken to response, SQ pipe
  localparam int unsigned WrIdW = $clog2(CplIds);
  localparam int unsigned WaitW = 6;
  localparam int unsigned CreditW = 4;
  localparam int unsigned ProgressBound = 48;  // prompt cycles from request to entry AW
  // Prompt cycles with its page held from a page park to the grant. The wait
  // lists drain one repost at a time, so every tag may be ahead of it once.
  localparam int unsigned WakeBound = NumTags * ProgressBound;
  localparam int unsigned WakeW = $clog2(WakeBound + 1);
  localparam int unsigned AddrTagLsb = 27;

  // Where a completion stands, as the engine's ports show it
  typedef enum logic [2:0] {
    TagFree    = 3'd0,
    TagTaken   = 3'd1,  // request taken, no slot granted yet
    TagPosted  = 3'd2,  // slot granted, entry AW not taken
    TagWritten = 3'd3,  // entry AW taken
    TagDone    = 3'd4,  // write response taken, tag not yet freed
    TagDropped = 3'd5   // taken during a controller reset and dropped
  } hn_fv_tag_e;

  // Op in flight in one of the queue pipes
  typedef struct packed {
    logic            valid;
    logic [3:0]      kind;
    logic [QidW-1:0] qid;
    logic [TagW-1:0] tag;
  } hn_fv_pipe_op_t;

  // Address of slot index of queue q, 16- or 32-byte entries. The engine
  // treats the address as opaque, so the modelled pipe puts the tag of the
  // granted completion in bits 29:27, which tells apart two grants of one slot.
  function automatic logic [HostAddrW-1:0] entry_addr(input logic [QidW-1:0] q,
                                                      input logic [QIdxW-1:0] index,
                                                      input logic wide,
                                                      input logic [TagW-1:0] tag);
    logic [HostAddrW-1:0] base;
    base = HostAddrW'({tag, q, 1'b1, 24'h0});
    return base | (wide ? HostAddrW'({index, 5'h0}) : HostAddrW'({index, 4'h0}));
  endfunction

  // Steps from slot from to slot to along a queue of size entries
  function automatic logic [QCntW-1:0] steps(input logic [QIdxW-1:0] to,
                                            input logic [QIdxW-1:0] from,
                                            input logic [QCntW-1:0] size);
    return (to >= from) ? QCntW'(to) - QCntW'(from) : QCntW'(to) + size - QCntW'(from);
  endfunction

  // CQ entry as the specification lays it out
  function automatic logic [127:0] entry_of(input hn_cpl_req_t req, input logic phase,
                                            input logic [QIdxW-1:0] sqhd);
    return {req.status, phase, req.cid, 16'(req.sqid), sqhd, req.dw1, req.dw0};
  endfunction

endpackage
