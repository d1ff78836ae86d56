// Types private to the queue management engine.
package hn_qm_pkg;
  import hn_pkg::*;

  localparam int unsigned AdmDepth = 8;
  localparam int unsigned AdmPtrW = $clog2(AdmDepth);
  localparam int unsigned AdmCntW = $clog2(AdmDepth + 1);
  localparam int unsigned AbortCntW = $clog2(MaxAbortCmds + 1);
  localparam int unsigned PollGap = 8;  // cycles between outstanding-count polls
  localparam int unsigned PollGapW = $clog2(PollGap + 1);

  // Queue list walk
  localparam int unsigned WalkSlots = QmIds;
  localparam int unsigned WalkSlotW = $clog2(WalkSlots);
  localparam int unsigned EntryBytes = 8;
  localparam int unsigned BurstEntries = MaxBurstBytes / EntryBytes;  // 64
  localparam int unsigned BurstCntW = $clog2(BurstEntries + 1);
  localparam int unsigned BeatEntries = MAxiDataW / (8 * EntryBytes);  // 4
  localparam int unsigned BeatW = $clog2(MaxBurstBytes / (MAxiDataW / 8));
  localparam int unsigned ListPosW = 14;  // entries in a 64 KiB list page, plus one
  localparam int unsigned PagesW = 16;  // queue pages, at most 2,048
  localparam int unsigned ListSeqW = 13;  // list entries read by one walk
  localparam int unsigned QBytesW = 24;  // queue bytes, at most 8 MiB
  localparam int unsigned PageMaskW = 16;  // offset bits of a 64 KiB page

  // Fields of a queued admin command, the rest of the SQ entry is not needed
  typedef struct packed {
    logic [7:0]      opcode;
    logic [63:0]     prp1;
    logic [31:0]     cdw10;
    logic [31:0]     cdw11;
    logic [15:0]     cdw12;
    logic [TagW-1:0] tag;
    logic [GenW-1:0] gen;
    hn_fn_t          fn;
  } hn_qm_cmd_t;

  // CMB host range, precomputed from CMBMSC
  typedef struct packed {
    logic        en;       // CMSE set and CBAI clear
    logic [48:0] hi;       // CBA[63:15]
    logic [48:0] hi_next;  // CBA[63:15] + 1
    logic [2:0]  lo;       // CBA[14:12]
  } hn_qm_cmb_t;

  // An address in [CBA, CBA + 32 KiB) either shares CBA's upper bits with a low part at or
  // above CBA's, or sits in the next 32 KiB block with a lower low part.
  function automatic logic hn_qm_in_cmb(input hn_qm_cmb_t cmb, input logic [63:12] addr);
    logic same;
    logic next;
    same = (addr[63:15] == cmb.hi) && (addr[14:12] >= cmb.lo);
    next = (addr[63:15] == cmb.hi_next) && (addr[14:12] < cmb.lo);
    return cmb.en && (same || next);
  endfunction

  function automatic logic [PageMaskW-1:0] hn_qm_page_mask(input logic [3:0] mps);
    logic [PageMaskW-1:0] mask;
    unique case (mps)
      4'd0: mask = 16'h0FFF;
      4'd1: mask = 16'h1FFF;
      4'd2: mask = 16'h3FFF;
      4'd3: mask = 16'h7FFF;
      default: mask = 16'hFFFF;
    endcase
    return mask;
  endfunction

endpackage
