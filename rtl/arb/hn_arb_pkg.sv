// Types and helpers of the SQ arbiter.
package hn_arb_pkg;
  import hn_pkg::*;

  localparam int unsigned GroupSize = 32;
  localparam int unsigned NumGroups = (NumQueues + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned OffsetW = $clog2(GroupSize);
  localparam int unsigned NumSlots = WrrEn ? 4 : 1;  // QPRIO classes, or one for round robin
  localparam int unsigned CreditW = 12;

  // Lowest requester of a group
  typedef struct packed {
    logic               valid;
    logic [OffsetW-1:0] offset;
  } hn_arb_hit_t;

  function automatic hn_arb_hit_t lowest_hit(input logic [GroupSize-1:0] req);
    hn_arb_hit_t hit;
    hit = '0;
    for (int i = GroupSize - 1; i >= 0; i--) begin
      if (req[i]) begin
        hit.valid  = 1'b1;
        hit.offset = OffsetW'(i);
      end
    end
    return hit;
  endfunction

  function automatic logic [GroupSize-1:0] without_hit(input logic [GroupSize-1:0] req,
                                                       input hn_arb_hit_t hit);
    logic [GroupSize-1:0] rest;
    rest = req;
    if (hit.valid) rest[hit.offset] = 1'b0;
    return rest;
  endfunction

endpackage
