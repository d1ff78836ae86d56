// Internal types and helpers of the PRP and SGL engine.
package hn_prp_pkg;
  import hn_pkg::*;

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned NumCtx = 32;  // commands whose list entries are held
  localparam int unsigned CtxW = $clog2(NumCtx);
  localparam int unsigned ReadSlots = PrpIds - 1;  // list reads open at once
  localparam int unsigned SlotW = $clog2(ReadSlots);
  localparam logic [MAxiIdW-1:0] IdSglRead = IdPrpBase + MAxiIdW'(ReadSlots);
  localparam int unsigned MaxEntries = 64;  // list entries of 256 KiB at 4 KiB pages
  localparam int unsigned EntryIdxW = $clog2(MaxEntries);
  localparam int unsigned EntryCntW = EntryIdxW + 1;
  localparam int unsigned EntryBanks = 4;  // one qword lane of a 32-byte beat each
  localparam int unsigned BankW = $clog2(EntryBanks);
  localparam int unsigned BankWords = NumCtx * MaxEntries / EntryBanks;
  localparam int unsigned BankAddrW = $clog2(BankWords);
  localparam int unsigned PosW = 20;  // byte position counted from the start of PRP1's page
  localparam int unsigned PageIdxW = PosW - 12;
  localparam int unsigned InPageW = 16;  // byte offset inside a page of up to 64 KiB
  localparam int unsigned QwordW = 64;
  localparam int unsigned ReadQwW = 7;  // qwords of one list read, up to 64
  localparam int unsigned MaxReadBeats = MaxBurstBytes / 32;

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [GenW-1:0] gen;
  } hn_prp_owner_t;

  // Host mapping of a request with metadata, applied to its descriptors
  typedef enum logic [1:0] {
    MapPlain = 2'd0,  // descriptors as expanded
    MapGap   = 2'd1,  // each block's data into its slot of D + 8 buffer bytes
    MapMeta  = 2'd2   // a separate metadata run follows the data
  } hn_prp_map_e;

  // The fields shrink to one bit in the boot build, where no queue or RAM
  // stores them.
  localparam int unsigned PiMarkW = PiEn ? $bits(hn_pi_mark_t) : 1;
  localparam int unsigned PiBufW = PiEn ? BufAddrW : 1;
  localparam int unsigned PiHostW = PiEn ? HostAddrW : 1;
  localparam int unsigned PiLenW = PiEn ? PageLenW : 1;

  typedef struct packed {
    logic [PiMarkW-1:0] mark;
    hn_prp_map_e        map;
    logic [1:0]         lbads;
    logic [PiBufW-1:0]  base;     // gap: first block, meta: metadata region
    logic [PiHostW-1:0] md_host;  // first metadata byte of the request
    logic [PiLenW-1:0]  md_len;
  } hn_prp_pi_t;

  // One DATA request on its way to expansion. The host mapping comes first, so
  // queues and RAMs of the boot build can leave it out of their words.
  typedef struct packed {
    hn_prp_pi_t           pi;        // zero in the boot build
    hn_prp_owner_t        owner;
    logic [ReqIdW-1:0]    reqid;
    logic                 fw;
    logic                 to_host;
    logic [PosW-1:0]      start;     // PRP1 offset plus request offset
    logic [XferLenW-1:0]  length;
    logic [BufAddrW-1:0]  buf_addr;
    logic [HostAddrW-1:0] dptr1;
    logic [HostAddrW-1:0] dptr2;
    logic                 list;      // pages past the first come from a context
    logic                 sgl;
    logic                 bad;       // fails before any mapping
    logic [7:0]           bad_sc;
    logic [CtxW-1:0]      ctx;
  } hn_prp_item_t;

  // A request with its positions, ahead of the placement stage
  typedef struct packed {
    hn_prp_item_t         item;
    logic [PosW-1:0]      finish; // last byte of the request
    logic [PosW-1:0]      total;  // last byte of the transfer
    logic                 hint;   // a whole command's list read-ahead, not a request
  } hn_prp_pos_t;

  // A request at the placement stage
  typedef struct packed {
    hn_prp_item_t         item;
    logic                 ctx;    // needs list entries from a context
    logic [EntryCntW-1:0] first;  // first list entry of the request
    logic [EntryCntW-1:0] need;   // list entries up to the request end
    logic [EntryCntW-1:0] total;  // list entries of the transfer
    logic                 hint;
  } hn_prp_place_t;

  // One piece between the generator and the address stage
  typedef struct packed {
    hn_prp_owner_t        owner;
    logic [ReqIdW-1:0]    reqid;
    logic                 fw;
    logic                 to_host;
    logic [HostAddrW-1:0] dptr1;
    logic [HostAddrW-1:0] dptr2;
    logic                 list;
    logic                 from_ctx;
    logic [CtxW-1:0]      ctx;
    logic [PageIdxW-1:0]  page;
    logic [InPageW-1:0]   in_page;
    logic [PageLenW-1:0]  length;
    logic [BufAddrW-1:0]  buf_addr;
    logic                 last;
    logic                 err;
    logic [7:0]           err_sc;
    logic [EntryBanks-1:0] list_lane;  // entry lane when the page comes from the list
    logic                 dptr2_bad;  // DPTR2 names the page and has an offset
    hn_prp_pi_t           pi;
  } hn_prp_piece_t;

  // Result of one list read
  typedef struct packed {
    logic                 drop;     // owner changed, leave the context alone
    logic [CtxW-1:0]      ctx;
    logic [EntryCntW-1:0] lo;       // first entry present
    logic [EntryCntW-1:0] fetched;  // entries present end here
    logic                 fail;
    logic [7:0]           fail_sc;
  } hn_prp_fill_t;

  typedef enum logic [3:0] {
    FillIdle  = 4'd0,
    FillPos   = 4'd1,
    FillSpan  = 4'd2,
    FillStart = 4'd3,
    FillLimit = 4'd4,
    FillTrim  = 4'd5,
    FillNote  = 4'd6,
    FillIssue = 4'd7,
    FillLoad  = 4'd8
  } hn_prp_fill_state_e;

  // Open list read of one slot
  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    hn_prp_owner_t        owner;
    logic [EntryCntW+1:0] base;        // entry index of qword 0 of the first beat, may be negative
    logic [EntryCntW-1:0] lo;          // first entry written
    logic [EntryCntW-1:0] hi;          // entries present after the read
    logic                 keep_lo;     // entries before the read stay valid
    logic                 chain;       // last qword read is the next list page pointer
    logic [BankW-1:0]     chain_lane;
    logic [4:0]           beats;
    logic [4:0]           beat;
    logic                 err;
    logic [EntryCntW-1:0] err_at;      // first entry lost to the error
  } hn_prp_read_t;

  // SGL descriptor as it sits in host memory, byte 0 at bit 0
  typedef struct packed {
    logic [3:0]  kind;
    logic [3:0]  subtype;
    logic [23:0] reserved;
    logic [31:0] length;
    logic [63:0] addr;
  } hn_sgl_desc_t;

  localparam int unsigned SegIdxW = 28;  // descriptors in a segment of up to 4 GiB
  localparam int unsigned EmptyRunW = $clog2(SglMaxEmptySegments + 1);

  // Walk position kept per context between DATA requests
  typedef struct packed {
    hn_sgl_desc_t         cur;        // descriptor the walk stands at
    logic [PosW-1:0]      pos;        // transfer offset of its first byte
    logic [HostAddrW-1:0] seg_base;
    logic [SegIdxW-1:0]   seg_count;
    logic [SegIdxW-1:0]   index;      // of the current descriptor in its segment
    logic                 root;       // standing at the descriptor of DW6 to DW9
    logic                 final_seg;
    logic [EmptyRunW-1:0] empty_run;
  } hn_sgl_walk_t;

  typedef enum logic [3:0] {
    SglIdle   = 4'd0,
    SglLoad   = 4'd1,
    SglStep   = 4'd2,
    SglNext   = 4'd3,
    SglLocate = 4'd4,
    SglAddr   = 4'd5,
    SglAddrHi = 4'd6,
    SglIssue  = 4'd7,
    SglWait   = 4'd8,
    SglEnter  = 4'd9,
    SglPiece  = 4'd10,
    SglErr    = 4'd11,
    SglDone   = 4'd12,
    SglAlign  = 4'd13,
    SglSize   = 4'd14,
    SglPrep   = 4'd15
  } hn_sgl_state_e;

  typedef enum logic [1:0] {
    OutNone = 2'd0,
    OutPrp  = 2'd1,
    OutSgl  = 2'd2
  } hn_prp_out_e;

  // ---------------------------------------------------------------------------
  // PAGE HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic [2:0] page_shift_sel(input logic [3:0] mps);
    return (mps > 4'd4) ? 3'd4 : mps[2:0];
  endfunction

  function automatic logic [InPageW-1:0] page_mask(input logic [3:0] mps);
    return InPageW'((17'h1000 << page_shift_sel(mps)) - 17'd1);
  endfunction

  function automatic logic [PageLenW-1:0] page_bytes(input logic [3:0] mps);
    return PageLenW'(17'h1000 << page_shift_sel(mps));
  endfunction

  function automatic logic [PageIdxW-1:0] page_index(input logic [PosW-1:0] pos,
                                                     input logic [3:0] mps);
    return PageIdxW'(pos >> (12 + 32'(page_shift_sel(mps))));
  endfunction

endpackage
