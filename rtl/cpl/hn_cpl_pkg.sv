// Types private to the completion engine.
package hn_cpl_pkg;
  import hn_pkg::*;

  localparam int unsigned RingDepth = 8;  // completions between accept and entry write
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned QueryCands = 4;  // wait-list lookups for the next post issue head

  // Wait-list operations from the ring head
  typedef enum logic [1:0] {
    ListAppend,  // park at the tail
    ListPop,  // drained head was posted
    ListRelease  // drained head was refused again
  } hn_cpl_list_e;

  // Ring slot as inserted
  typedef struct packed {
    logic            repost;  // head of a wait list, posted again
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sqid;
    logic [QidW-1:0] cqid;
  } hn_cpl_slot_t;

  // Post response kept for the entry write
  typedef struct packed {
    logic                 phase;
    logic [HostAddrW-1:0] addr;
    logic                 cmb;
    logic                 wide;    // 32-byte entry
    logic [VecW-1:0]      vector;
    logic                 ien;
  } hn_cpl_post_t;

  // Entry fields stored by tag
  typedef struct packed {
    logic [15:0] cid;
    hn_status_t  status;
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic        counted;  // in the tracker's shutdown count
  } hn_cpl_payload_t;

  // Op waiting for its pipe response, in issue order
  typedef struct packed {
    logic             epoch;
    logic             retire;
    logic [RingW-1:0] idx;
  } hn_cpl_track_t;

  // Entry write in flight
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sqid;
    logic [VecW-1:0] vector;
    logic            ien;
  } hn_cpl_write_t;

  // Work left after a write response
  typedef struct packed {
    hn_cpl_write_t info;
    logic          epoch;
    logic          stale;
  } hn_cpl_act_t;

endpackage
