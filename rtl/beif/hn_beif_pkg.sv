// Types private to the backend interface.
package hn_beif_pkg;
  import hn_pkg::*;

  localparam int unsigned CmdDepth = 2;  // skid buffer ahead of the be_cmd offer
  localparam int unsigned OfferDepth = 8;  // dispatch queue, skid buffer and offer, 5 used
  localparam int unsigned RspDepth = 2;  // be_rsp input queue
  localparam int unsigned DoneDepth = 16;  // firmware DATA done queue
  localparam int unsigned MbxPtrW = $clog2(MbxDepth);
  localparam int unsigned MbxCntW = $clog2(MbxDepth + 1);
  localparam int unsigned EvtCntW = $clog2(EvtDepth + 1);
  localparam int unsigned DoneCntW = $clog2(DoneDepth + 1);
  localparam int unsigned NumEvtSlots = NumEvtSrc + 1;  // the inputs and hn_beif's own
  localparam int unsigned EvtSlotBeif = NumEvtSrc;

  localparam logic [15:0] ApbIdValue = 16'h484E;
  localparam logic [15:0] PrescaleReset = 16'd53300;
  localparam logic [2:0] ArbBurstReset = 3'd3;
  localparam int unsigned MaxNvmSets = 32;

  // IRQ status bits
  localparam int unsigned IrqMbx = 0;
  localparam int unsigned IrqDone = 1;
  localparam int unsigned IrqEvt = 2;
  localparam int unsigned IrqRst = 3;
  localparam int unsigned NumIrq = 4;

  localparam logic [3:0] ProtoBadKind = 4'd7;  // EvtProtocol cause

  // ApbNsFmt word, lowest bit of each field
  localparam int unsigned NsFmtValidBit = 0;
  localparam int unsigned NsFmtLbadsBit = 1;
  localparam int unsigned NsFmtMsBit = 4;
  localparam int unsigned NsFmtPitBit = 12;
  localparam int unsigned NsFmtPifBit = 16;
  localparam int unsigned NsFmtExtBit = 17;

  // Mailbox entry, the SQID of an admin command is always 0. The function comes
  // last, so the boot build can leave it out of the RAM.
  typedef struct packed {
    logic [SqeBits-1:0] sqe;
    logic [TagW-1:0]    tag;
    logic [GenW-1:0]    gen;
    hn_fn_t             fn;
  } hn_mbx_ent_t;

  // Firmware response built from the APB registers
  typedef struct packed {
    logic                is_cpl;
    logic [TagW-1:0]     tag;
    logic [GenW-1:0]     gen;
    logic [ReqIdW-1:0]   reqid;
    logic [XferLenW-1:0] total;
    logic [XferLenW-1:0] offset;
    logic [XferLenW-1:0] length;
    logic [BufAddrW-1:0] buf_addr;
    hn_status_t          status;
    logic [31:0]         dw0;
    logic [31:0]         dw1;
  } hn_fw_rsp_t;

  // Entry of the firmware DATA done queue. ApbDoneStatus has no room for the NVMe
  // status, and firmware DATA requests belong to admin commands, which have no PI.
  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [GenW-1:0]   gen;
    logic [ReqIdW-1:0] reqid;
    hn_done_e          status;
  } hn_fw_done_t;

  // Partition registers: first in [9:0] and count in [25:16] of ApbPartQueues and
  // ApbPartVectors, the limit in [11:0] of ApbPartLimit, the function in [4:0] of
  // ApbPartCommit
  localparam int unsigned PartFieldW = 10;
  localparam int unsigned PartCountLsb = 16;
  localparam int unsigned PartLimitFieldW = 12;
  localparam int unsigned PartFnFieldW = 5;
  localparam int unsigned PartEntryBytes = 16;  // ApbPartEntry stride
  localparam int unsigned PartSumW = PartLimitFieldW + 1;  // limits in place plus a staged one
  localparam int unsigned IoTags = NumTags - (SriovEn ? AdminTagsPerFn * NumFunctions : NumAdminTags);

  // Words of one ApbPartEntry
  localparam logic [1:0] PartWordQueues = 2'd0;
  localparam logic [1:0] PartWordVectors = 2'd1;
  localparam logic [1:0] PartWordLimit = 2'd2;
  localparam logic [1:0] PartWordStatus = 2'd3;

  // Partition entry at the widths of its APB fields, as staged and as read back
  typedef struct packed {
    logic [PartFieldW-1:0]      first_qp;
    logic [PartFieldW-1:0]      num_qp;
    logic [PartFieldW-1:0]      first_vec;
    logic [PartFieldW-1:0]      num_vec;
    logic [PartLimitFieldW-1:0] limit;
  } hn_part_word_t;

  typedef enum logic [1:0] {
    CommitIdle,
    CommitCompare,
    CommitDecide
  } hn_commit_e;

  localparam logic [ApbDataW-1:0] ArbMask = 32'hFFFF_FF07;  // AB, LPW, MPW and HPW

  function automatic logic [ApbDataW-1:0] part_range_word(input logic [PartFieldW-1:0] first,
                                                          input logic [PartFieldW-1:0] count);
    logic [ApbDataW-1:0] word;
    word = '0;
    word[0+:PartFieldW] = first;
    word[PartCountLsb+:PartFieldW] = count;
    return word;
  endfunction

  function automatic logic [ApbDataW-1:0] ns_fmt_word(input hn_ns_fmt_t fmt);
    logic [ApbDataW-1:0] word;
    word = '0;
    word[NsFmtValidBit] = fmt.valid;
    word[NsFmtLbadsBit+:2] = fmt.lbads;
    word[NsFmtMsBit+:MdUnitW] = fmt.md_units;
    word[NsFmtPitBit+:2] = fmt.pi_type;
    word[NsFmtPifBit] = fmt.pi_first;
    word[NsFmtExtBit] = fmt.ext;
    return word;
  endfunction

  function automatic hn_ns_fmt_t ns_fmt_fields(input logic [ApbDataW-1:0] word);
    hn_ns_fmt_t fmt;
    fmt.valid = word[NsFmtValidBit];
    fmt.lbads = word[NsFmtLbadsBit+:2];
    fmt.md_units = word[NsFmtMsBit+:MdUnitW];
    fmt.pi_type = word[NsFmtPitBit+:2];
    fmt.pi_first = word[NsFmtPifBit];
    fmt.ext = word[NsFmtExtBit];
    return fmt;
  endfunction

endpackage
