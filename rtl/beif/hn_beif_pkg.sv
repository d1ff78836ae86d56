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

  // Mailbox entry, the SQID of an admin command is always 0
  typedef struct packed {
    logic [SqeBits-1:0] sqe;
    logic [TagW-1:0]    tag;
    logic [GenW-1:0]    gen;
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

endpackage
