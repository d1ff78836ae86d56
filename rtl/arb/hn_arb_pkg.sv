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

  // Lowest two requesters of a group
  typedef struct packed {
    hn_arb_hit_t first;
    hn_arb_hit_t second;
  } hn_arb_pair_t;

  function automatic hn_arb_pair_t merge_pair(input hn_arb_pair_t low, input hn_arb_pair_t high);
    hn_arb_pair_t pair;
    pair.first = low.first.valid ? low.first : high.first;
    if (low.second.valid) pair.second = low.second;
    else if (low.first.valid) pair.second = high.first;
    else pair.second = high.second;
    return pair;
  endfunction

  // Pairs are merged over a binary tree, so the depth grows with the log of the
  // group size instead of running through two chained priority encoders.
  function automatic hn_arb_pair_t lowest_two(input logic [GroupSize-1:0] req);
    hn_arb_pair_t node[GroupSize];
    for (int i = 0; i < int'(GroupSize); i++) begin
      node[i] = '0;
      if (req[i]) begin
        node[i].first.valid  = 1'b1;
        node[i].first.offset = OffsetW'(i);
      end
    end
    for (int level = 0; level < int'(OffsetW); level++) begin
      for (int i = 0; i < int'(GroupSize >> (level + 1)); i++) begin
        node[i] = merge_pair(node[2*i], node[2*i+1]);
      end
    end
    return node[0];
  endfunction

endpackage
