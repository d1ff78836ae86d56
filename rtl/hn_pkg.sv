// Build parameters, NVMe constants and inter-unit messages of the controller.
// The package lists the specification's constants, and no build uses all of them.
/* verilator lint_off UNUSEDPARAM */
package hn_pkg;

  // ---------------------------------------------------------------------------
  // BUILD
  // ---------------------------------------------------------------------------
`ifdef HN_ENTERPRISE
  localparam bit Enterprise = 1'b1;
`else
  localparam bit Enterprise = 1'b0;
`endif

  // The layout run and the proofs shrink the tables through these defines.
`ifdef HN_NUM_IOQ
  localparam int unsigned NumIoQueues = `HN_NUM_IOQ;
`else
  localparam int unsigned NumIoQueues = Enterprise ? 512 : 32;
`endif
`ifdef HN_NUM_TAGS
  localparam int unsigned NumTags = `HN_NUM_TAGS;
`else
  localparam int unsigned NumTags = Enterprise ? 2048 : 512;
`endif
`ifdef HN_DSTRD
  localparam int unsigned Dstrd = `HN_DSTRD;
`else
  localparam int unsigned Dstrd = 0;
`endif

  localparam int unsigned NumQueues = NumIoQueues + 1;  // admin pair included
  localparam int unsigned NumVectors = NumQueues;
  localparam int unsigned NumAdminTags = (NumTags >= 64) ? 16 : 2;  // held back for the admin SQ
  localparam int unsigned NumIoTags = NumTags - NumAdminTags;

  localparam bit CapCqr = !Enterprise;
  localparam bit SglEn = Enterprise;
  localparam bit WrrEn = Enterprise;
  localparam bit NvmSetEn = Enterprise;
  localparam bit CmbEn = Enterprise;
  localparam int unsigned NumNvmSets = 32;
  localparam int unsigned CmbBytes = 32 * 1024;
  localparam int unsigned MaxAbortCmds = 4;  // Identify Controller ACL is this minus one
  localparam bit PiEn = Enterprise;  // end-to-end data protection

  // SR-IOV. The layout run at 64 queue pairs takes 8 functions, and the proofs
  // shrink them through HN_NUM_FN.
  localparam bit SriovEn = Enterprise;
`ifdef HN_NUM_FN
  localparam int unsigned NumFunctions = `HN_NUM_FN;
`else
  localparam int unsigned NumFunctions = !SriovEn ? 1 : (NumIoQueues >= 256) ? 32 : 8;
`endif
  localparam int unsigned AdminTagsPerFn = 8;  // tags 8f to 8f+7 of function f

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned QidW = $clog2(NumQueues);
  localparam int unsigned TagW = $clog2(NumTags);
  localparam int unsigned GenW = 4;
  localparam int unsigned VecW = $clog2(NumVectors);
  localparam int unsigned ReqIdW = 8;
  localparam int unsigned NvmSetW = 6;  // set 32 needs six bits, 0 is none
  localparam int unsigned FnW = (NumFunctions > 1) ? $clog2(NumFunctions) : 1;
  localparam int unsigned PartCountW = $clog2(NumQueues + 1);  // pairs or vectors of an entry
  localparam int unsigned PartLimitW = $clog2(NumTags + 1);

  typedef logic [FnW-1:0] hn_fn_t;  // function number, 0 is the PF

  localparam int unsigned QSizeW = 16;  // zero-based queue size, as in the command
  localparam int unsigned QIdxW = 16;  // slot index in a queue
  localparam int unsigned QCntW = 17;  // entries, up to 65536

  localparam int unsigned HostAddrW = 64;
  localparam int unsigned MaxXferBytes = 256 * 1024;
  localparam int unsigned XferLenW = $clog2(MaxXferBytes + 1);  // 19
  localparam int unsigned PageLenW = 17;  // up to one 64 KiB page

  localparam int unsigned BufBytes = 64 * 1024;
  localparam int unsigned BufLineBytes = 32;
  localparam int unsigned BufAddrW = $clog2(BufBytes);  // byte address
  localparam int unsigned BufLineW = $clog2(BufBytes / BufLineBytes);
  localparam int unsigned BufBanks = 8;
  localparam int unsigned BufBankW = $clog2(BufBanks);

  localparam int unsigned SqeBits = 512;  // bytes past 63 of a 128-byte entry are dropped
  localparam int unsigned DwBits = 32;
  localparam int unsigned LineBits = 256;
  localparam int unsigned LineDws = LineBits / DwBits;

  // AXI
  localparam int unsigned SAxiIdW = 4;
  localparam int unsigned SAxiAddrW = 18;
  localparam int unsigned SAxiDataW = 64;
  localparam int unsigned SAxiStrbW = SAxiDataW / 8;
  localparam int unsigned MAxiIdW = 8;
  localparam int unsigned MAxiAddrW = 64;
  localparam int unsigned MAxiDataW = 256;
  localparam int unsigned MAxiStrbW = MAxiDataW / 8;
  localparam int unsigned AxiLenW = 8;

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // ---------------------------------------------------------------------------
  // MANAGER ID RANGES
  // ---------------------------------------------------------------------------
  // Each client owns a fixed range, so R and B are routed on the upper ID bits.
  localparam logic [MAxiIdW-1:0] IdDmaRdBase = 8'h00;  // 64 reads
  localparam logic [MAxiIdW-1:0] IdDmaWrBase = 8'h40;  // 64 write bursts
  localparam logic [MAxiIdW-1:0] IdFetchBase = 8'h80;  // 32 fetch reads
  localparam logic [MAxiIdW-1:0] IdPrpBase = 8'hA0;  // 16 list reads
  localparam logic [MAxiIdW-1:0] IdQmBase = 8'hB0;  // 16 queue list reads
  localparam logic [MAxiIdW-1:0] IdCplBase = 8'hC0;  // 32 entry writes
  localparam logic [MAxiIdW-1:0] IdPgBase = 8'hE0;  // 32 queue page pointer reads
  localparam int unsigned DmaRdIds = 64;
  localparam int unsigned DmaWrIds = 64;
  localparam int unsigned FetchIds = 32;
  localparam int unsigned PrpIds = 16;
  localparam int unsigned QmIds = 16;
  localparam int unsigned CplIds = 32;
  localparam int unsigned PgIds = 32;

  localparam int unsigned MaxBurstBytes = 512;
  localparam int unsigned MaxReadsInFlight = 64;

  // ---------------------------------------------------------------------------
  // BAR0 MAP
  // ---------------------------------------------------------------------------
  localparam logic [SAxiAddrW-1:0] RegCap = 'h00;
  localparam logic [SAxiAddrW-1:0] RegVs = 'h08;
  localparam logic [SAxiAddrW-1:0] RegIntms = 'h0C;
  localparam logic [SAxiAddrW-1:0] RegIntmc = 'h10;
  localparam logic [SAxiAddrW-1:0] RegCc = 'h14;
  localparam logic [SAxiAddrW-1:0] RegCsts = 'h1C;
  localparam logic [SAxiAddrW-1:0] RegNssr = 'h20;
  localparam logic [SAxiAddrW-1:0] RegAqa = 'h24;
  localparam logic [SAxiAddrW-1:0] RegAsq = 'h28;
  localparam logic [SAxiAddrW-1:0] RegAcq = 'h30;
  localparam logic [SAxiAddrW-1:0] RegCmbloc = 'h38;
  localparam logic [SAxiAddrW-1:0] RegCmbsz = 'h3C;
  localparam logic [SAxiAddrW-1:0] RegCmbmsc = 'h50;
  localparam logic [SAxiAddrW-1:0] RegCmbsts = 'h58;
  localparam logic [SAxiAddrW-1:0] RegCrto = 'h68;
  localparam logic [SAxiAddrW-1:0] DoorbellBase = 'h1000;
  localparam logic [SAxiAddrW-1:0] MsixTableBase = 'h8000;
  localparam logic [SAxiAddrW-1:0] MsixPbaBase = 'hC000;
  localparam logic [SAxiAddrW-1:0] CmbBase = 'h10000;
  localparam int unsigned DoorbellStride = 4 << Dstrd;

  localparam logic [31:0] VsValue = 32'h0002_0200;  // 2.2.0
  localparam logic [7:0] CapTimeout = 8'd30;  // 15 s in 500 ms units
  localparam logic [3:0] MpsMin = 4'd0;  // 4 KiB
  localparam logic [3:0] MpsMax = 4'd4;  // 64 KiB
  localparam logic [3:0] SqesMin = 4'd6;
  localparam logic [3:0] SqesMax = 4'd7;
  localparam logic [3:0] CqesMin = 4'd4;
  localparam logic [3:0] CqesMax = 4'd5;
  localparam logic [15:0] Mqes = 16'hFFFF;

  // Register layouts
  typedef struct packed {
    logic [2:0]  reserved_63;
    logic        crms_crims;
    logic        crms_crwms;
    logic        nsss;
    logic        cmbs;
    logic        pmrs;
    logic [3:0]  mpsmax;
    logic [3:0]  mpsmin;
    logic [1:0]  cps;
    logic        bps;
    logic [7:0]  css;
    logic        nssrs;
    logic [3:0]  dstrd;
    logic [7:0]  to;
    logic [4:0]  reserved_19;
    logic [1:0]  ams;
    logic        cqr;
    logic [15:0] mqes;
  } hn_cap_t;

  typedef struct packed {
    logic [6:0] reserved_25;
    logic       crime;
    logic [3:0] iocqes;
    logic [3:0] iosqes;
    logic [1:0] shn;
    logic [2:0] ams;
    logic [3:0] mps;
    logic [2:0] css;
    logic [2:0] reserved_1;
    logic       en;
  } hn_cc_t;

  typedef struct packed {
    logic [24:0] reserved_7;
    logic        st;
    logic        pp;
    logic        nssro;
    logic [1:0]  shst;
    logic        cfs;
    logic        rdy;
  } hn_csts_t;

  typedef struct packed {
    logic [3:0]  reserved_28;
    logic [11:0] acqs;
    logic [3:0]  reserved_12;
    logic [11:0] asqs;
  } hn_aqa_t;

  typedef enum logic [1:0] {
    ShnNone   = 2'b00,
    ShnNormal = 2'b01,
    ShnAbrupt = 2'b10
  } hn_shn_e;

  typedef enum logic [1:0] {
    ShstNormal   = 2'b00,
    ShstOccuring = 2'b01,
    ShstComplete = 2'b10
  } hn_shst_e;

  typedef enum logic [2:0] {
    AmsRoundRobin = 3'b000,
    AmsWrrUrgent  = 3'b001
  } hn_ams_e;

  // ---------------------------------------------------------------------------
  // FIRMWARE APB MAP
  // ---------------------------------------------------------------------------
  localparam logic [ApbAddrW-1:0] ApbId = 'h000;
  localparam logic [ApbAddrW-1:0] ApbIrqStatus = 'h004;  // write 1 to clear
  localparam logic [ApbAddrW-1:0] ApbIrqEnable = 'h008;
  localparam logic [ApbAddrW-1:0] ApbMbxStatus = 'h010;  // commands waiting
  localparam logic [ApbAddrW-1:0] ApbMbxPop = 'h014;
  localparam logic [ApbAddrW-1:0] ApbMbxTag = 'h018;  // tag, generation, SQID
  localparam logic [ApbAddrW-1:0] ApbMbxSqe = 'h040;  // 16 dwords of the head entry
  localparam logic [ApbAddrW-1:0] ApbRspKind = 'h080;  // writing it sends the response
  localparam logic [ApbAddrW-1:0] ApbRspTag = 'h084;
  localparam logic [ApbAddrW-1:0] ApbRspDw0 = 'h088;
  localparam logic [ApbAddrW-1:0] ApbRspDw1 = 'h08C;
  localparam logic [ApbAddrW-1:0] ApbRspStatus = 'h090;
  localparam logic [ApbAddrW-1:0] ApbRspTotal = 'h094;
  localparam logic [ApbAddrW-1:0] ApbRspOffset = 'h098;
  localparam logic [ApbAddrW-1:0] ApbRspLength = 'h09C;
  localparam logic [ApbAddrW-1:0] ApbRspBuf = 'h0A0;
  localparam logic [ApbAddrW-1:0] ApbRspReqId = 'h0A4;
  localparam logic [ApbAddrW-1:0] ApbDoneStatus = 'h0C0;  // DATA done from the head
  localparam logic [ApbAddrW-1:0] ApbDonePop = 'h0C4;
  localparam logic [ApbAddrW-1:0] ApbArb = 'h100;  // AB, LPW, MPW, HPW as Set Features 01h
  localparam logic [ApbAddrW-1:0] ApbCoalesce = 'h104;  // THR, TIME as Set Features 08h
  localparam logic [ApbAddrW-1:0] ApbTimerPrescale = 'h108;  // clocks per 100 us
  localparam logic [ApbAddrW-1:0] ApbNvmSets = 'h10C;
  localparam logic [ApbAddrW-1:0] ApbVecCd = 'h110;  // vector number, CD in bit 16
  localparam logic [ApbAddrW-1:0] ApbEvtStatus = 'h200;
  localparam logic [ApbAddrW-1:0] ApbEvtCode = 'h204;
  localparam logic [ApbAddrW-1:0] ApbEvtArg = 'h208;
  localparam logic [ApbAddrW-1:0] ApbEvtPop = 'h20C;
  localparam logic [ApbAddrW-1:0] ApbRstStatus = 'h300;
  localparam logic [ApbAddrW-1:0] ApbRstAck = 'h304;

  localparam logic [ApbAddrW-1:0] ApbNsFmtBase = 'h400;  // NSID 1 to 32, one word each
  localparam logic [ApbAddrW-1:0] ApbPartQueues = 'h4E0;  // staged first pair and count
  localparam logic [ApbAddrW-1:0] ApbPartVectors = 'h4E4;  // staged first vector and count
  localparam logic [ApbAddrW-1:0] ApbPartLimit = 'h4E8;  // staged in-flight limit
  localparam logic [ApbAddrW-1:0] ApbPartCommit = 'h4EC;  // function number, commits the stage
  localparam logic [ApbAddrW-1:0] ApbPartEntryBase = 'h500;  // 16 bytes a function, read only
  localparam logic [ApbAddrW-1:0] ApbFnArbBase = 'h800;  // one word a function, 0 is ApbArb
  localparam logic [ApbAddrW-1:0] ApbFnCoalesceBase = 'h880;  // 0 is ApbCoalesce

  localparam int unsigned MbxDepth = 8;
  localparam int unsigned EvtDepth = 16;

  // ---------------------------------------------------------------------------
  // OPCODES
  // ---------------------------------------------------------------------------
  typedef enum logic [7:0] {
    AdmDeleteIoSq   = 8'h00,
    AdmCreateIoSq   = 8'h01,
    AdmGetLogPage   = 8'h02,
    AdmDeleteIoCq   = 8'h04,
    AdmCreateIoCq   = 8'h05,
    AdmIdentify     = 8'h06,
    AdmAbort        = 8'h08,
    AdmSetFeatures  = 8'h09,
    AdmGetFeatures  = 8'h0A,
    AdmAsyncEvent   = 8'h0C,
    AdmKeepAlive    = 8'h18
  } hn_adm_opc_e;

  typedef enum logic [7:0] {
    NvmFlush        = 8'h00,
    NvmWrite        = 8'h01,
    NvmRead         = 8'h02,
    NvmWriteUncor   = 8'h04,
    NvmCompare      = 8'h05,
    NvmWriteZeroes  = 8'h08,
    NvmDatasetMgmt  = 8'h09,
    NvmVerify       = 8'h0C
  } hn_nvm_opc_e;

  localparam logic [7:0] FidArbitration = 8'h01;
  localparam logic [7:0] FidNumQueues = 8'h07;
  localparam logic [7:0] FidIntCoalescing = 8'h08;
  localparam logic [7:0] FidIntVectorCfg = 8'h09;

  // Data direction in opcode bits 1:0
  localparam logic [1:0] XferHostToCtrl = 2'b01;
  localparam logic [1:0] XferCtrlToHost = 2'b10;

  // PSDT
  localparam logic [1:0] PsdtPrp = 2'b00;
  localparam logic [1:0] PsdtSglBuf = 2'b01;
  localparam logic [1:0] PsdtSglSeg = 2'b10;

  // SGL descriptor types
  localparam logic [3:0] SglDataBlock = 4'h0;
  localparam logic [3:0] SglBitBucket = 4'h1;
  localparam logic [3:0] SglSegment = 4'h2;
  localparam logic [3:0] SglLastSegment = 4'h3;
  localparam int unsigned SglMaxEmptySegments = 8;  // segments in a row that add no bytes

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       dnr;
    logic       more;
    logic [1:0] crd;
    logic [2:0] sct;
    logic [7:0] sc;
  } hn_status_t;

  localparam logic [2:0] SctGeneric = 3'h0;
  localparam logic [2:0] SctCmdSpecific = 3'h1;
  localparam logic [2:0] SctMediaError = 3'h2;

  // Generic command status
  localparam logic [7:0] ScSuccess = 8'h00;
  localparam logic [7:0] ScInvalidOpcode = 8'h01;
  localparam logic [7:0] ScInvalidField = 8'h02;
  localparam logic [7:0] ScDataXferError = 8'h04;
  localparam logic [7:0] ScInternalError = 8'h06;
  localparam logic [7:0] ScAbortRequested = 8'h07;
  localparam logic [7:0] ScAbortSqDeleted = 8'h08;
  localparam logic [7:0] ScCmdSeqError = 8'h0C;
  localparam logic [7:0] ScInvalidSglSegDesc = 8'h0D;
  localparam logic [7:0] ScInvalidSglCount = 8'h0E;
  localparam logic [7:0] ScDataSglLenInvalid = 8'h0F;
  localparam logic [7:0] ScSglDescTypeInvalid = 8'h11;
  localparam logic [7:0] ScInvalidCmbUse = 8'h12;
  localparam logic [7:0] ScPrpOffsetInvalid = 8'h13;
  localparam logic [7:0] ScSglOffsetInvalid = 8'h16;
  localparam logic [7:0] ScSglGranularity = 8'h1E;

  // Command specific status
  localparam logic [7:0] ScCqInvalid = 8'h00;
  localparam logic [7:0] ScInvalidQid = 8'h01;
  localparam logic [7:0] ScInvalidQSize = 8'h02;
  localparam logic [7:0] ScAbortLimit = 8'h03;
  localparam logic [7:0] ScInvalidVector = 8'h08;
  localparam logic [7:0] ScInvalidQDeletion = 8'h0C;
  localparam logic [7:0] ScFeatureNotSaveable = 8'h0D;
  localparam logic [7:0] ScInvalidProtInfo = 8'h81;

  // Media and data integrity errors
  localparam logic [7:0] ScGuardCheck = 8'h82;
  localparam logic [7:0] ScAppTagCheck = 8'h83;
  localparam logic [7:0] ScRefTagCheck = 8'h84;

  function automatic hn_status_t hn_status(input logic [2:0] sct, input logic [7:0] sc);
    hn_status_t s;
    s = '0;
    s.sct = sct;
    s.sc = sc;
    s.dnr = (sct != SctGeneric) || (sc != ScSuccess);
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // END-TO-END DATA PROTECTION
  // ---------------------------------------------------------------------------
  localparam int unsigned NumNsFormats = 32;  // NSID 1 to 32
  localparam int unsigned NsidW = 32;
  localparam int unsigned MdUnitW = 5;  // metadata size in 8-byte units, 0 to 16
  localparam int unsigned MdUnitMax = 16;
  localparam logic [15:0] PiCrcPoly = 16'h8BB7;
  // host-to-controller requests awaiting their check
`ifdef HN_PI_SLOTS
  localparam int unsigned PiSlots = `HN_PI_SLOTS;
`else
  localparam int unsigned PiSlots = 32;
`endif
  localparam int unsigned PiSlotW = $clog2(PiSlots);

  // PRCHK bits as in CDW12 bits 28:26
  localparam int unsigned PrchkGuard = 2;
  localparam int unsigned PrchkApp = 1;
  localparam int unsigned PrchkRef = 0;

  // LBA data size is 512 bytes << lbads
  typedef struct packed {
    logic               valid;
    logic               ext;  // metadata interleaved with the data (extended LBA)
    logic               pi_first;  // PI in the first 8 metadata bytes, else the last
    logic [1:0]         pi_type;  // 0 none, 1 to 3
    logic [MdUnitW-1:0] md_units;
    logic [1:0]         lbads;
  } hn_ns_fmt_t;

  // Resolved at release and kept in the tracker record. Zero for a command without metadata.
  typedef struct packed {
    hn_ns_fmt_t  fmt;
    logic        pract;
    logic [2:0]  prchk;
    logic [31:0] ilbrt;  // CDW14, EILBRT of the 16b Guard format
    logic [15:0] lbat;  // CDW15 15:0
    logic [15:0] lbatm;  // CDW15 31:16
    logic [63:0] mptr;  // CDW5:CDW4
  } hn_pi_cmd_t;

  // Marks a host-to-controller DATA request whose check waits in a PI slot
  typedef struct packed {
    logic               valid;
    logic [PiSlotW-1:0] slot;
  } hn_pi_mark_t;

  // ---------------------------------------------------------------------------
  // SHARED CONTROL
  // ---------------------------------------------------------------------------
  // Broadcast from the reset controller to every unit
  typedef struct packed {
    logic       ready;  // CSTS.RDY, doorbells taken
    logic       fetch_en;  // arbitration, fetch and dispatch
    logic       post_en;  // CQ entries and MSI-X messages
    logic       data_abort;  // unissued DATA requests retire aborted
    logic       clear;  // one-cycle pulse, tables start their initializer
    logic [3:0] mps;  // CC.MPS
    logic [3:0] iosqes;
    logic [3:0] iocqes;
    logic [2:0] ams;
  } hn_ctrl_t;

  // Firmware-owned settings from APB
  typedef struct packed {
    logic [2:0]  arb_burst;  // AB
    logic [7:0]  arb_low;  // LPW
    logic [7:0]  arb_mid;  // MPW
    logic [7:0]  arb_high;  // HPW
    logic [7:0]  coal_thr;  // zero-based
    logic [7:0]  coal_time;  // 100 us units
    logic [15:0] timer_prescale;  // clocks per 100 us
    logic [5:0]  nvm_sets;  // sets defined, 0 to 32
  } hn_fw_cfg_t;

  typedef enum logic [7:0] {
    EvtBadDoorbell    = 8'h01,
    EvtStaleGen       = 8'h02,
    EvtProtocol       = 8'h03,
    EvtFatalAxi       = 8'h04,
    EvtBadEnable      = 8'h05,
    EvtCmbError       = 8'h06
  } hn_evt_code_e;

  typedef struct packed {
    hn_evt_code_e code;
    logic [31:0]  arg;
    hn_fn_t       fn;  // function the event belongs to
  } hn_event_t;

  // Event inputs of hn_beif, which also queues events of its own
  localparam int unsigned NumEvtSrc = 5;
  localparam int unsigned EvtSrcQctx = 0;
  localparam int unsigned EvtSrcTrk = 1;
  localparam int unsigned EvtSrcRst = 2;
  localparam int unsigned EvtSrcCmb = 3;
  localparam int unsigned EvtSrcRegs = 4;  // doorbells past the function's queue count

  // ---------------------------------------------------------------------------
  // REGISTER WINDOWS
  // ---------------------------------------------------------------------------
  // MSI-X and CMB accesses leave hn_regs as single 64-bit accesses, answered in order
  localparam int unsigned WinAddrW = 16;
  typedef struct packed {
    logic                 we;
    logic [WinAddrW-1:0]  addr;  // byte offset inside the window
    logic [SAxiDataW-1:0] wdata;
    logic [SAxiStrbW-1:0] strb;
  } hn_win_req_t;

  typedef struct packed {
    logic [SAxiDataW-1:0] rdata;
    logic                 err;
  } hn_win_rsp_t;

  typedef struct packed {
    logic [QidW-1:0] qid;
    logic            is_cq;
    logic [15:0]     value;
  } hn_db_t;

  // ---------------------------------------------------------------------------
  // QUEUE PIPES
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SrcRegs  = 3'd0,
    SrcFetch = 3'd1,
    SrcCpl   = 3'd2,
    SrcQm    = 3'd3,
    SrcRst   = 3'd4
  } hn_src_e;

  typedef enum logic [3:0] {
    SqOpTail     = 4'd0,  // tail doorbell
    SqOpClaim    = 4'd1,  // take up to count entries
    SqOpConsume  = 4'd2,  // head advances by count at release
    SqOpRetire   = 4'd3,  // outstanding count drops by one
    SqOpHeadRead = 4'd4,  // consumed head for a CQ entry
    SqOpCreate   = 4'd5,
    SqOpDelete   = 4'd6,  // invalidate
    SqOpMarkDel  = 4'd7,  // stop picking, keep counts
    SqOpPage     = 4'd8,  // next queue page pointer arrived
    SqOpQuery    = 4'd9,  // outstanding count and binding
    SqOpUnclaim  = 4'd10  // give back the last count entries of a claim
  } hn_sq_op_e;

  typedef enum logic [3:0] {
    CqOpHead      = 4'd0,  // head doorbell
    CqOpReserve   = 4'd1,  // hold slots for claimed commands
    CqOpUnreserve = 4'd2,  // give unused slots back
    CqOpPost      = 4'd3,  // take the tail slot
    CqOpCreate    = 4'd4,
    CqOpDelete    = 4'd5,
    CqOpBind      = 4'd6,  // an SQ was created on this CQ
    CqOpUnbind    = 4'd7,  // an SQ on this CQ was deleted
    CqOpPage      = 4'd8,  // next queue page pointer arrived
    CqOpQuery     = 4'd9
  } hn_cq_op_e;

  // Create arguments, shared by both pipes
  typedef struct packed {
    logic [HostAddrW-1:0] base;  // PRP1, queue memory or list
    logic [QSizeW-1:0]    qsize;  // zero-based
    logic                 pc;  // physically contiguous
    logic                 cmb;  // queue memory in the CMB
    logic [QidW-1:0]      cqid;  // SQ only
    logic [1:0]           qprio;  // SQ only
    logic [NvmSetW-1:0]   nvmset;  // SQ only
    logic [VecW-1:0]      vector;  // CQ only
    logic                 ien;  // CQ only
  } hn_qcreate_t;

  typedef struct packed {
    hn_sq_op_e            kind;
    hn_src_e              src;
    logic [QidW-1:0]      qid;
    logic [QCntW-1:0]     value;  // tail, claim limit or consumed count
    logic [HostAddrW-1:0] page;  // SqOpPage pointer
    hn_qcreate_t          create;
  } hn_sq_op_t;

  typedef struct packed {
    hn_sq_op_e            kind;
    hn_src_e              src;
    logic [QidW-1:0]      qid;
    logic                 ok;  // valid queue, nonzero claim, create done
    logic [QIdxW-1:0]     index;  // first claimed slot, or consumed head
    logic [3:0]           count;  // entries granted
    logic [HostAddrW-1:0] addr;  // address of the first claimed entry
    logic                 cmb;
    logic [QidW-1:0]      cqid;
    logic [1:0]           qprio;
    logic [NvmSetW-1:0]   nvmset;
    logic                 deleting;
    logic [QCntW-1:0]     outstanding;
    logic                 walk_open;  // a page walk read of the queue is open
  } hn_sq_rsp_t;

  typedef struct packed {
    hn_cq_op_e            kind;
    hn_src_e              src;
    logic [QidW-1:0]      qid;
    logic [QCntW-1:0]     value;  // head, or slots to reserve
    logic [HostAddrW-1:0] page;  // CqOpPage pointer
    logic [TagW-1:0]      tag;  // CqOpPost owner or CqOpReserve SQ, echoed
    hn_qcreate_t          create;
  } hn_cq_op_t;

  typedef struct packed {
    hn_cq_op_e            kind;
    hn_src_e              src;
    logic [QidW-1:0]      qid;
    logic                 ok;  // slot taken, reservation granted, valid queue
    logic [TagW-1:0]      tag;
    logic [QIdxW-1:0]     index;  // slot posted
    logic                 phase;  // phase tag for that slot
    logic [QCntW-1:0]     count;  // slots reserved, or SQs bound
    logic [HostAddrW-1:0] addr;  // entry address
    logic                 cmb;
    logic [1:0]           cqes;  // 0: 16 bytes, 1: 32 bytes
    logic [VecW-1:0]      vector;
    logic                 ien;
  } hn_cq_rsp_t;

  // ---------------------------------------------------------------------------
  // ARBITRATION AND FETCH
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ClassAdmin  = 3'd0,
    ClassUrgent = 3'd1,
    ClassHigh   = 3'd2,
    ClassMedium = 3'd3,
    ClassLow    = 3'd4
  } hn_class_e;

  typedef struct packed {
    logic [QidW-1:0] qid;
    hn_class_e       cls;
    logic [3:0]      charge;  // claim cap from the class weight and burst
  } hn_pick_t;

  typedef struct packed {
    hn_class_e  cls;
    logic [3:0] amount;
  } hn_refund_t;

  typedef enum logic [1:0] {
    DestFtl  = 2'd0,
    DestQm   = 2'd1,
    DestMbx  = 2'd2,
    DestNone = 2'd3  // completed at dispatch
  } hn_dest_e;

  // Tracker record, written at release
  typedef struct packed {
    logic [QidW-1:0]      sqid;
    logic [QidW-1:0]      cqid;
    logic [15:0]          cid;
    logic [7:0]           opcode;
    logic [1:0]           psdt;
    logic [HostAddrW-1:0] dptr1;  // PRP1 or SGL descriptor bytes 0-7
    logic [HostAddrW-1:0] dptr2;  // PRP2 or SGL descriptor bytes 8-15
    hn_dest_e             dest;
    hn_pi_cmd_t           pi;  // zero in the boot build
  } hn_trk_rec_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [GenW-1:0] gen;
    hn_trk_rec_t     rec;
    logic [15:0]     nlb;  // CDW12 15:0, sizes the list read-ahead, not stored
  } hn_trk_wr_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [GenW-1:0] gen;
  } hn_tag_t;

  // Command to the FTL and to the mailbox
  typedef struct packed {
    logic [SqeBits-1:0] sqe;
    logic [TagW-1:0]    tag;
    logic [GenW-1:0]    gen;
    logic [QidW-1:0]    sqid;
    logic [NvmSetW-1:0] nvmset;
    hn_ns_fmt_t         fmt;  // resolved namespace format, zero in the boot build
    hn_fn_t             fn;  // zero in the boot build
  } hn_be_cmd_t;

  // Admin command run in hardware
  typedef struct packed {
    logic [SqeBits-1:0] sqe;
    logic [TagW-1:0]    tag;
    logic [GenW-1:0]    gen;
    hn_fn_t             fn;  // zero in the boot build
  } hn_adm_cmd_t;

  // ---------------------------------------------------------------------------
  // FTL CHANNELS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RspData     = 2'd0,
    RspComplete = 2'd1,
    RspAck      = 2'd2
  } hn_rsp_kind_e;

  typedef enum logic [2:0] {
    CtlAbort         = 3'd0,
    CtlFlushSq       = 3'd1,
    CtlFlushAll      = 3'd2,
    CtlShutdown      = 3'd3,
    CtlShutdownAbrupt = 3'd4,
    CtlFlushFn       = 3'd5  // function reset of the enterprise build
  } hn_ctl_kind_e;

  typedef struct packed {
    hn_rsp_kind_e         kind;
    logic [TagW-1:0]      tag;
    logic [GenW-1:0]      gen;
    logic [ReqIdW-1:0]    reqid;  // DATA
    logic [XferLenW-1:0]  total;  // DATA, bytes of the command
    logic [XferLenW-1:0]  offset;  // DATA
    logic [XferLenW-1:0]  length;  // DATA
    logic [BufAddrW-1:0]  buf_addr;  // DATA, dword aligned
    hn_status_t           status;  // COMPLETE
    logic [31:0]          dw0;  // COMPLETE
    logic [31:0]          dw1;  // COMPLETE
    hn_ctl_kind_e         ack_kind;  // ACK
    logic [QidW-1:0]      ack_sqid;  // ACK of flush SQ
    hn_fn_t               ack_fn;  // ACK
  } hn_be_rsp_t;

  typedef enum logic [1:0] {
    DoneOk      = 2'd0,
    DoneXferErr = 2'd1,  // AXI error or pointer error, command fails
    DoneAborted = 2'd2,  // reset, abort or stale generation, nothing moved
    DoneReject  = 2'd3   // protocol violation
  } hn_done_e;

  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [GenW-1:0]   gen;
    logic [ReqIdW-1:0] reqid;
    hn_done_e          status;
    hn_status_t        nvme_status;  // of DoneXferErr, zero otherwise and in the boot build
  } hn_be_done_t;

  typedef struct packed {
    hn_ctl_kind_e    kind;
    logic [TagW-1:0] tag;
    logic [GenW-1:0] gen;
    logic [QidW-1:0] sqid;
    hn_fn_t          fn;
  } hn_be_ctl_t;

  typedef struct packed {
    logic                we;
    logic [BufLineW-1:0] line;
    logic [LineBits-1:0] wdata;
    logic [LineDws-1:0]  den;  // dword enables
  } hn_buf_req_t;

  typedef struct packed {logic [LineBits-1:0] rdata;} hn_buf_rsp_t;

  // ---------------------------------------------------------------------------
  // DATA PATH
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TagW-1:0]     tag;
    logic [GenW-1:0]     gen;
    logic [ReqIdW-1:0]   reqid;
    logic                fw;  // request came from firmware
    logic [XferLenW-1:0] total;
    logic [XferLenW-1:0] offset;
    logic [XferLenW-1:0] length;
    logic [BufAddrW-1:0] buf_addr;
  } hn_data_req_t;

  // Tracker to PRP and SGL engine
  typedef struct packed {
    hn_data_req_t         req;
    logic                 to_host;  // controller to host
    logic [1:0]           psdt;
    logic [HostAddrW-1:0] dptr1;
    logic [HostAddrW-1:0] dptr2;
    hn_pi_cmd_t           pi;
    hn_pi_mark_t          mark;  // set by hn_pi, carried to the descriptors and the done
  } hn_xfer_t;

  // Transfer descriptor, one host page or SGL block piece
  typedef struct packed {
    logic [TagW-1:0]      tag;
    logic [GenW-1:0]      gen;
    logic [ReqIdW-1:0]    reqid;
    logic                 fw;
    logic                 to_host;
    logic [HostAddrW-1:0] host_addr;
    logic [BufAddrW-1:0]  buf_addr;
    logic [PageLenW-1:0]  length;  // 0 only with err
    logic                 bit_bucket;  // SGL bit bucket, skip the bytes
    logic                 last;  // last piece of the DATA request
    logic                 err;  // pointer error, nothing to move
    hn_status_t           err_status;
    hn_pi_mark_t          mark;
  } hn_desc_t;

  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [GenW-1:0]   gen;
    logic [ReqIdW-1:0] reqid;
    logic              fw;
    hn_done_e          done;
    hn_status_t        status;  // command status on a transfer error
    hn_pi_mark_t       mark;
  } hn_data_done_t;

  // Completion from the FTL, firmware, hn_qm or dispatch
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [GenW-1:0] gen;
    hn_status_t      status;
    logic [31:0]     dw0;
    logic [31:0]     dw1;
  } hn_complete_t;

  // Tracker to completion engine
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sqid;
    logic [QidW-1:0] cqid;
    logic [15:0]     cid;
    hn_status_t      status;
    logic [31:0]     dw0;
    logic [31:0]     dw1;
    logic            counted;  // at the FTL or the admin engine, in the shutdown count
  } hn_cpl_req_t;

  // Cycle stamp of a write response, taken where it enters the manager port.
  // It wraps, so it orders only events a few cycles apart (StampAgeMax).
  localparam int unsigned StampW = 4;
  localparam int unsigned StampAgeMax = 8;  // oldest response age the interrupt engine takes
  typedef logic [StampW-1:0] hn_stamp_t;

  typedef struct packed {
    logic [VecW-1:0] vector;
    logic            ien;
    hn_stamp_t       stamp;  // cycle its write response returned
  } hn_irq_req_t;

  // Abort lookup
  typedef struct packed {
    logic [QidW-1:0] sqid;
    logic [15:0]     cid;
  } hn_abort_req_t;

  typedef struct packed {
    logic            found;
    logic            at_ftl;  // a control message is needed
    logic [TagW-1:0] tag;
    logic [GenW-1:0] gen;
  } hn_abort_rsp_t;

  // ---------------------------------------------------------------------------
  // MANAGER PORT
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [MAxiIdW-1:0]   id;
    logic [MAxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]   len;
    logic                 cmb;  // served by the CMB, not the host
  } hn_ax_t;

  typedef struct packed {
    logic [MAxiIdW-1:0]   id;
    logic [MAxiDataW-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } hn_r_t;

  typedef struct packed {
    logic [MAxiDataW-1:0] data;
    logic [MAxiStrbW-1:0] strb;
    logic                 last;
  } hn_w_t;

  typedef struct packed {
    logic [MAxiIdW-1:0] id;
    logic [1:0]         resp;
  } hn_b_t;

  localparam logic [1:0] AxiOkay = 2'b00;
  localparam logic [1:0] AxiSlvErr = 2'b10;
  localparam logic [1:0] AxiDecErr = 2'b11;

  localparam int unsigned NumArClients = 5;  // dma, fetch, prp, qm, queue page walk in qctx
  localparam int unsigned NumAwClients = 2;  // dma, cpl
  localparam int unsigned ArDma = 0;
  localparam int unsigned ArFetch = 1;
  localparam int unsigned ArPrp = 2;
  localparam int unsigned ArQm = 3;
  localparam int unsigned ArPage = 4;
  localparam int unsigned AwDma = 0;
  localparam int unsigned AwCpl = 1;

  // ---------------------------------------------------------------------------
  // CLIENT INDICES
  // ---------------------------------------------------------------------------
  localparam int unsigned NumSqClients = 4;
  localparam int unsigned SqClFetch = 0;
  localparam int unsigned SqClCpl = 1;
  localparam int unsigned SqClQm = 2;
  localparam int unsigned SqClRst = 3;
  localparam int unsigned NumCqClients = 4;
  localparam int unsigned CqClFetch = 0;
  localparam int unsigned CqClCpl = 1;
  localparam int unsigned CqClQm = 2;
  localparam int unsigned CqClRst = 3;

  // Fatal causes. The AXI sources come first, numbered as in the EvtFatalAxi argument.
  localparam int unsigned NumAxiFatal = 3;
  localparam int unsigned NumFatal = 5;
  localparam int unsigned FatalFetch = 0;  // SQ fetch
  localparam int unsigned FatalCpl = 1;  // CQ entry write
  localparam int unsigned FatalQctx = 2;  // queue page walk
  localparam int unsigned FatalTrk = 3;  // protocol violation
  localparam int unsigned FatalBeif = 4;  // FTL response of an unknown kind

  // Units that report idle: drained, initializer finished
  localparam int unsigned NumIdle = 10;
  localparam int unsigned IdleQctx = 0;
  localparam int unsigned IdleFetch = 1;
  localparam int unsigned IdleTrk = 2;
  localparam int unsigned IdlePrp = 3;
  localparam int unsigned IdleDma = 4;
  localparam int unsigned IdleCpl = 5;
  localparam int unsigned IdleIntr = 6;
  localparam int unsigned IdleQm = 7;
  localparam int unsigned IdleBeif = 8;
  localparam int unsigned IdlePi = 9;

  typedef struct packed {
    logic [VecW-1:0] vector;
    logic            cd;  // coalescing disable
  } hn_vec_cfg_t;

  // ---------------------------------------------------------------------------
  // FUNCTIONS
  // ---------------------------------------------------------------------------
  // Every unit names a physical queue or vector with QidW and VecW, translated
  // once where a function's own number enters.
  // Partition entry of one function, empty when every count is zero
  typedef struct packed {
    logic [QidW-1:0]       first_qp;
    logic [PartCountW-1:0] num_qp;
    logic [VecW-1:0]       first_vec;
    logic [PartCountW-1:0] num_vec;
    logic [PartLimitW-1:0] limit;  // I/O commands in flight
  } hn_part_t;

  // After rst_ni the PF owns every queue pair, vector and I/O tag
  function automatic hn_part_t part_reset(input int unsigned fn);
    hn_part_t entry;
    entry = '0;
    if (fn == 0) begin
      entry.num_qp  = PartCountW'(NumQueues);
      entry.num_vec = PartCountW'(NumVectors);
      entry.limit   = PartLimitW'(NumTags - (SriovEn ? AdminTagsPerFn * NumFunctions : NumAdminTags));
    end
    return entry;
  endfunction

  // Per-function firmware settings, as Set Features 01h and 08h
  typedef struct packed {
    logic [2:0] arb_burst;
    logic [7:0] arb_low;
    logic [7:0] arb_mid;
    logic [7:0] arb_high;
    logic [7:0] coal_thr;
    logic [7:0] coal_time;
  } hn_fn_cfg_t;

  // Ranged vector initializer, started by an accepted partition commit
  typedef struct packed {
    hn_fn_t                fn;
    logic [VecW-1:0]       first;
    logic [PartCountW-1:0] count;
  } hn_vinit_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
