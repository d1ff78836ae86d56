// Types and sizes private to the fetch engine.
package hn_fetch_pkg;
  import hn_pkg::*;

  localparam int unsigned MaxBatch = 8;  // entries of one claim
  localparam int unsigned BatchW = 4;
  localparam int unsigned MaxClaims = 4;  // claims waiting for their pipe answers
  localparam int unsigned ClaimW = $clog2(MaxClaims);
  localparam int unsigned IoRobSlots = 64;
  localparam int unsigned AdmRobSlots = 8;
  localparam int unsigned SlotW = $clog2(IoRobSlots);
  localparam int unsigned AdmIds = 4;  // held back for the admin SQ
  localparam int unsigned IoIds = FetchIds - AdmIds;
  localparam int unsigned IdW = $clog2(FetchIds);
  localparam int unsigned CmdDepth = 2;
  localparam int unsigned AdmQueueDepth = 4;
  localparam int unsigned MbxQueueDepth = 4;
  localparam int unsigned CplQueueDepth = 2;
  localparam int unsigned ConsumeDepth = 4;  // consume ops waiting for the SQ pipe

  // Claim resolved by both pipes, ready for an ID, ROB slots and its read
  typedef struct packed {
    logic                 admin;
    logic [BatchW-1:0]    count;
    logic                 wide;      // 128-byte entries
    logic [QidW-1:0]      sqid;
    logic [QidW-1:0]      cqid;
    logic [NvmSetW-1:0]   nvmset;
    logic                 deleting;
    logic [HostAddrW-1:0] addr;
    logic                 cmb;
  } hn_fetch_alloc_t;

  // Per read ID: where its entries go and what dispatch needs to know
  typedef struct packed {
    logic               admin;
    logic [SlotW-1:0]   base;
    logic               wide;
    logic [QidW-1:0]    sqid;
    logic [QidW-1:0]    cqid;
    logic [NvmSetW-1:0] nvmset;
    logic               deleting;
  } hn_fetch_claim_t;

  // Entry leaving the ROB for dispatch
  typedef struct packed {
    logic [SqeBits-1:0] sqe;
    logic               admin;
    logic               drop;
    logic [QidW-1:0]    sqid;
    logic [QidW-1:0]    cqid;
    logic [NvmSetW-1:0] nvmset;
    logic               deleting;
    logic [IdW-1:0]     id;
  } hn_fetch_entry_t;

  function automatic logic [BatchW-1:0] min4(input logic [BatchW-1:0] a,
                                             input logic [BatchW-1:0] b);
    return (a < b) ? a : b;
  endfunction

endpackage
