// Types private to the command tracker.
package hn_trk_pkg;
  import hn_pkg::*;

  localparam int unsigned CountW = 8;  // DATA requests in flight for one tag
  localparam int unsigned IndexWays = 4;
  localparam int unsigned IndexSets = (2 * NumTags) / IndexWays;
  localparam int unsigned SetW = (IndexSets > 1) ? $clog2(IndexSets) : 1;
  localparam int unsigned WayW = $clog2(IndexWays);
  localparam int unsigned KeyW = QidW + 16;

  typedef enum logic [1:0] {
    TagFree    = 2'd0,
    TagActive  = 2'd1,  // dispatched, no COMPLETE yet
    TagHeld    = 2'd2,  // COMPLETE seen, waiting for the data count
    TagPosting = 2'd3   // sent to the completion engine
  } hn_trk_state_e;

  // Per-tag state word, one RAM entry per tag
  typedef struct packed {
    hn_trk_state_e       state;
    logic [GenW-1:0]     gen;
    logic [CountW-1:0]   count;
    logic                err;
    hn_status_t          err_status;
    logic                total_valid;
    logic [XferLenW-1:0] total;
    logic                indexed;
    logic [WayW-1:0]     way;
    hn_status_t          status;       // held COMPLETE
    logic [31:0]         dw0;
    logic [31:0]         dw1;
  } hn_trk_tag_t;

  typedef struct packed {
    logic            valid;
    logic [QidW-1:0] sqid;
    logic [15:0]     cid;
    logic [TagW-1:0] tag;
  } hn_trk_way_t;

  typedef enum logic [3:0] {
    OpInit      = 4'd0,
    OpAbortMark = 4'd1,
    OpFree      = 4'd2,
    OpDone      = 4'd3,
    OpRecord    = 4'd4,
    OpDispCpl   = 4'd5,
    OpQmCpl     = 4'd6,
    OpFtlCpl    = 4'd7,
    OpData      = 4'd8,
    OpAbortLook = 4'd9,
    OpSent      = 4'd10  // a counted be_done has been taken
  } hn_trk_op_e;

  // Protocol violation reasons, carried in the event argument
  localparam logic [3:0] ReasonNotHeld = 4'd1;
  localparam logic [3:0] ReasonAfterComplete = 4'd2;
  localparam logic [3:0] ReasonSecondComplete = 4'd3;
  localparam logic [3:0] ReasonRange = 4'd4;
  localparam logic [3:0] ReasonTotal = 4'd5;
  localparam logic [3:0] ReasonNoData = 4'd6;

  // Event argument: tag, generation, COMPLETE or DATA, firmware source, cause
  function automatic logic [31:0] hn_trk_evt_arg(input logic [3:0] reason,
                                                 input logic [GenW-1:0] gen, input logic is_cpl,
                                                 input logic fw, input logic [TagW-1:0] tag);
    logic [31:0] arg;
    arg = '0;
    arg[15:0] = 16'(tag);
    arg[19:16] = gen;
    arg[20] = is_cpl;
    arg[22] = fw;
    arg[27:24] = reason;
    return arg;
  endfunction

  // Set index of {sqid, cid}, an XOR fold of the key
  function automatic logic [SetW-1:0] hn_trk_hash(input logic [QidW-1:0] sqid,
                                                  input logic [15:0] cid);
    logic [KeyW-1:0] key;
    logic [SetW-1:0] set;
    key = {sqid, cid};
    set = '0;
    for (int i = 0; i < KeyW; i++) set[i%SetW] = set[i%SetW] ^ key[i];
    return set;
  endfunction

endpackage
