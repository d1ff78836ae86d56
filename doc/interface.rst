Hula-NVMe interface specification
=================================

Hula-NVMe (``hn_top``) is an NVMe 2.2 host-interface controller. It sits
between the transaction layer of a PCIe Gen5 x4 endpoint and the flash
translation layer (FTL) of the SSD. The host reaches it through BAR0 on an
AXI4 subordinate port, and the controller reaches host memory through a
256-bit AXI4 manager port. Commands leave towards the FTL on ``be_cmd``, the
FTL asks for data movement and completes commands on ``be_rsp``, and admin
commands that the hardware does not run are handed to firmware over APB.

Everything runs on ``clk_i`` (533 MHz on ASAP7). ``rst_ni`` is active low and
asynchronous, and its release is synchronized inside over two clock edges.

This document is the reference for the transaction-level model and the tests.
Where it and the RTL disagree, this document decides which one is fixed.
Register offsets, opcodes and status values follow the NVM Express Base
Specification 2.2 and are held in ``hn_pkg``. Names in ``code`` are the
package and port names.

Builds
------

One source gives two builds. The enterprise build is selected with the
``HN_ENTERPRISE`` define. ``HN_NUM_IOQ``, ``HN_NUM_TAGS`` and ``HN_DSTRD``
shrink the tables for the layout run and the proofs, and ``HN_PI_SLOTS`` and
``HN_PI_HANDLE_W`` the PI engine's slots and lane handles for its proof. The
numbers below are the shipped sizes.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Setting
     - Boot-class
     - Enterprise
   * - I/O queue pairs (``NumIoQueues``)
     - 32
     - 512 (64 in the layout run)
   * - Queues with the admin pair (``NumQueues``)
     - 33
     - 513
   * - Tags, commands in flight (``NumTags``)
     - 512
     - 2,048
   * - Tags held for admin SQs (``NumAdminTags``)
     - 16 (tags 0 to 15)
     - 8 for each function (``AdminTagsPerFn``), tags 8 *f* to 8 *f* + 7 for function *f*, 256 in all (64 in the layout run)
   * - MSI-X vectors (``NumVectors``)
     - 33
     - 513 (65 in the layout run)
   * - CAP.CQR
     - 1
     - 0, I/O queues may be PRP lists
   * - Data pointers
     - PRP
     - PRP and SGL (dword granularity)
   * - Arbitration (CAP.AMS)
     - round robin (00b)
     - round robin, weighted round robin with urgent class (01b)
   * - SQ associations
     - no, NVMSETID ignored
     - yes, up to 32 NVM Sets
   * - Controller memory buffer
     - none (CAP.CMBS 0)
     - 32 KiB, SQs and CQs, CMBLOC.CQPDS 0
   * - Functions (``NumFunctions``)
     - 1, no SR-IOV
     - 32: the PF (function 0) and VFs 1 to 31 (8 in the layout run, VFs 1 to 7)
   * - Function number width (``FnW``)
     - 1, always 0
     - 5 (3 in the layout run)
   * - CAP.MQES
     - FFFFh (65,536 entries)
     - FFFFh (65,536 entries)
   * - Memory page size (CC.MPS)
     - 4 KiB to 64 KiB (0 to 4)
     - 4 KiB to 64 KiB (0 to 4)
   * - SQ entry (CC.IOSQES)
     - 64 or 128 bytes (6 or 7)
     - 64 or 128 bytes (6 or 7)
   * - CQ entry (CC.IOCQES)
     - 16 or 32 bytes (4 or 5)
     - 16 or 32 bytes (4 or 5)
   * - Data buffer
     - 64 KiB
     - 64 KiB
   * - Maximum transfer per command
     - 256 KiB
     - 256 KiB
   * - Abort commands in hardware at once (``MaxAbortCmds``)
     - 4 (Identify ACL 3)
     - 4 (Identify ACL 3)

Bytes 64 to 127 of a 128-byte SQ entry are fetched and dropped. Bytes 16 to 31
of a 32-byte CQ entry are written as zero. Firmware owns Identify Controller
and must report the values above (MDTS 6, which is 256 KiB at the 4 KiB minimum page,
ACL 3, SQES and CQES, SGLS in the enterprise build only) and set ONCS bit 4
(Save and Select fields supported).

Top-level ports
---------------

Every ``*_valid``/``*_ready`` pair is a valid/ready handshake. A transfer
happens on a rising clock edge where both are high. A source never withdraws
or changes an offer before it is taken. Outputs without a ready
(``be_buf_rsp_valid_o``) must be taken in the cycle they are offered.

While ``rst_ni`` is low, and for the two clock edges of the synchronizer after
it rises, every ready and valid output of the block is low, ``fw_apb_pready_o``,
``fw_irq_o`` and ``cfg_flr_done_o`` are low, and no transfer is accepted on
any port.

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Description
   * - ``clk_i``
     - in
     - the only clock
   * - ``rst_ni``
     - in
     - asynchronous reset, active low, released through two flops

BAR0 subordinate
~~~~~~~~~~~~~~~~

AXI4 with 64-bit data, 18-bit address (BAR0 is 256 KiB) and 4-bit IDs.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Description
   * - ``s_axi_aw{id,addr,len,size,burst}_i``, ``s_axi_awvalid_i``, ``s_axi_awready_o``
     - in/out
     - write address channel
   * - ``s_axi_w{data,strb,last}_i``, ``s_axi_wvalid_i``, ``s_axi_wready_o``
     - in/out
     - write data, 8 byte strobes
   * - ``s_axi_b{id,resp}_o``, ``s_axi_bvalid_o``, ``s_axi_bready_i``
     - out/in
     - one write response per burst, ``bid`` equal to ``awid``
   * - ``s_axi_ar{id,addr,len,size,burst}_i``, ``s_axi_arvalid_i``, ``s_axi_arready_o``
     - in/out
     - read address channel
   * - ``s_axi_r{id,data,resp,last}_o``, ``s_axi_rvalid_o``, ``s_axi_rready_i``
     - out/in
     - read data, ``rid`` equal to ``arid``
   * - ``s_axi_awuser_i[FnW-1:0]``, ``s_axi_aruser_i[FnW-1:0]``
     - in
     - function whose BAR0 the burst addresses, taken with the address. Ignored in the boot build.

Rules of the subordinate:

- Only INCR bursts (``burst`` 01b) are served. A FIXED or WRAP burst gets
  SLVERR on every R beat (data zero) or on its B, and writes nothing.
- ``size`` 0 to 3 is accepted. Beat addresses follow the AXI INCR rule. Every
  R beat carries the whole aligned 8-byte doubleword that holds the beat
  address. No BAR0 location has a read side effect, so this is safe.
- A write changes exactly the bytes whose strobe is set. Strobes are not
  masked by ``size``. Each beat is decoded on its own address, so one burst
  may touch registers, doorbells and tables in turn.
- Write bursts are applied in AW order and beat order, and both dwords of a
  64-bit beat are applied lower address first. Reads are answered in AR order.
  Reads and writes are applied one at a time, in the order in which their
  address handshakes complete. A read whose AR handshake completes after the
  AW handshake of a write returns the value that write left.
- Response codes are OKAY (00b), SLVERR (10b) and DECERR (11b). An R beat
  carries its own code. A B carries DECERR if any beat hit an unmapped
  address, else SLVERR if any beat got SLVERR, else OKAY.
- The subordinate may hold ``awready``, ``wready`` and ``arready`` low for any
  time (doorbell queue full, table access in progress).

Host memory manager
~~~~~~~~~~~~~~~~~~~

AXI4 with 256-bit data, 64-bit address and 8-bit IDs. Host memory may return
read data out of order and interleaved across IDs and may apply back-pressure
on every channel.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Description
   * - ``m_axi_aw{id,addr,len,size,burst}_o``, ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out/in
     - write address
   * - ``m_axi_w{data,strb,last}_o``, ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out/in
     - write data, 32 byte strobes
   * - ``m_axi_b{id,resp}_i``, ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in/out
     - write response
   * - ``m_axi_ar{id,addr,len,size,burst}_o``, ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out/in
     - read address
   * - ``m_axi_r{id,data,resp,last}_i``, ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in/out
     - read data
   * - ``m_axi_awuser_o[FnW-1:0]``, ``m_axi_aruser_o[FnW-1:0]``
     - out
     - function that owns the transaction (see Isolation), valid with ``awvalid`` and ``arvalid``. The endpoint issues the request with that function's requester ID. Always 0 in the boot build.

Every burst has ``size`` 5 (32-byte beats) and ``burst`` INCR. A burst is at
most 16 beats (512 bytes) and never crosses a 4 KiB boundary. The address is
the first byte to move and may be unaligned. Beat 0 uses the lanes from
``addr[4:0]`` upward, and the burst has as many beats as the byte range spans.
Write strobes are set for exactly the bytes to be written. W beats follow AW
order with no interleaving. An ID is never reused while a transaction on it is
outstanding, so every response may be returned in any order. A SLVERR or
DECERR response is handled as described under errors.

Data reads are paced to the host. The data mover times each data read
whose first R beat comes after a cycle in which it was offered no R beat,
from the read's issue to that beat (the host's AR to R latency plus the
block's own AR and R paths, with 13-bit counts that wrap at 8,192 cycles).
The first such time stands for the host's latency, and from the end of each
group of 16 times the mean of the group. Once it has a time, it issues a data
read only while the beats of its open data reads are fewer than that latency
plus 128. It never has more than 64 data reads open. A host that answers due
reads in any order then holds about 128 beats of them, so the bursts of one
DATA request land close together.

.. list-table:: Manager ID ranges
   :header-rows: 1
   :widths: 25 20 55

   * - Client
     - IDs
     - Traffic
   * - DMA read (``IdDmaRdBase``)
     - 00h to 3Fh
     - data from the host, up to 64 reads in flight
   * - DMA write (``IdDmaWrBase``)
     - 40h to 7Fh
     - data to the host
   * - Fetch (``IdFetchBase``)
     - 80h to 9Fh
     - SQ entries
   * - PRP and SGL (``IdPrpBase``)
     - A0h to AFh
     - data PRP lists and SGL segments
   * - Queue management (``IdQmBase``)
     - B0h to BFh
     - queue PRP list walk at Create
   * - Completion (``IdCplBase``)
     - C0h to DFh
     - CQ entries
   * - Queue page walk (``IdPgBase``)
     - E0h to FFh
     - next page pointers of PRP-list queues

Accesses to queues placed in the CMB are served inside the block and never
appear on the manager port.

MSI-X and configuration inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Description
   * - ``msix_valid_o``, ``msix_ready_i``
     - out/in
     - one MSI-X message per transfer
   * - ``msix_addr_o[63:0]``, ``msix_data_o[31:0]``
     - out
     - message address and data from the vector's table entry
   * - ``msix_fn_o[FnW-1:0]``
     - out
     - function of the message, the owner of its vector. Always 0 in the boot build.
   * - ``cfg_msix_enable_i[NumFunctions-1:0]``
     - in
     - MSI-X Enable of each function from configuration space, a level in the ``clk_i`` domain
   * - ``cfg_msix_mask_i[NumFunctions-1:0]``
     - in
     - MSI-X Function Mask of each function from configuration space, a level in the ``clk_i`` domain
   * - ``cfg_flr_i[NumFunctions-1:0]``
     - in
     - Function Level Reset of each function, a level in the ``clk_i`` domain. The endpoint raises bit *f* to start an FLR of function *f*, holds it until ``cfg_flr_done_o[f]`` pulses, and lowers it after the pulse. It raises every VF's bit when VF Enable is cleared. Ignored in the boot build.
   * - ``cfg_flr_done_o[NumFunctions-1:0]``
     - out
     - one-cycle pulse on bit *f* when the FLR of function *f* has ended (see Function reset). Always 0 in the boot build.

FTL channels
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 10 20 40

   * - Port
     - Dir
     - Type
     - Description
   * - ``be_cmd_valid_o``, ``be_cmd_ready_i``, ``be_cmd_o``
     - out
     - ``hn_be_cmd_t``
     - I/O command to the FTL
   * - ``be_rsp_valid_i``, ``be_rsp_ready_o``, ``be_rsp_i``
     - in
     - ``hn_be_rsp_t``
     - DATA, COMPLETE or ACK from the FTL
   * - ``be_done_valid_o``, ``be_done_ready_i``, ``be_done_o``
     - out
     - ``hn_be_done_t``
     - end of one FTL DATA request
   * - ``be_ctl_valid_o``, ``be_ctl_ready_i``, ``be_ctl_o``
     - out
     - ``hn_be_ctl_t``
     - abort, flush and shutdown messages
   * - ``be_buf_req_valid_i``, ``be_buf_req_ready_o``, ``be_buf_req_i``
     - in
     - ``hn_buf_req_t``
     - FTL access to the data buffer
   * - ``be_buf_rsp_valid_o``, ``be_buf_rsp_o``
     - out
     - ``hn_buf_rsp_t``
     - read data, in request order, no ready

``hn_be_cmd_t`` (one I/O command):

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Width
     - Content
   * - ``sqe``
     - 512
     - bytes 0 to 63 of the SQ entry, command dword *i* in ``sqe[32*i +: 32]``
   * - ``tag``
     - ``TagW``
     - tag of the command, at least ``NumAdminTags``
   * - ``gen``
     - 4
     - generation of the tag
   * - ``sqid``
     - ``QidW``
     - SQ the command was fetched from, numbered as its function numbers it (the SQID of its CQ entry)
   * - ``fn``
     - ``FnW``
     - function of that SQ, 0 in the boot build
   * - ``nvmset``
     - ``NvmSetW``
     - NVM Set of that SQ from Create I/O SQ, 0 for none and in the boot build
   * - ``fmt``
     - 12
     - ``hn_ns_fmt_t``, the namespace format the block applies to the command's DATA requests (see End-to-end data protection), 0 for a command that resolves to no format and in the boot build

``hn_be_rsp_t`` (the ``kind`` field selects the fields that count, and the
others are ignored):

.. list-table::
   :header-rows: 1
   :widths: 15 12 15 58

   * - Field
     - Width
     - Kind
     - Content
   * - ``kind``
     - 2
     - all
     - ``RspData`` 0, ``RspComplete`` 1, ``RspAck`` 2, and 3 is a protocol violation
   * - ``tag``, ``gen``
     - ``TagW``, 4
     - DATA, COMPLETE
     - the command
   * - ``reqid``
     - 8
     - DATA
     - FTL's own request number, echoed in ``be_done``
   * - ``total``
     - 19
     - DATA
     - bytes the whole command moves, the same in every DATA of one command, at most 256 KiB
   * - ``offset``
     - 19
     - DATA
     - first byte of this request inside the command's data
   * - ``length``
     - 19
     - DATA
     - bytes in this request, not zero, ``offset + length <= total``
   * - ``buf_addr``
     - 16
     - DATA
     - buffer byte address, dword aligned, ``buf_addr + length <= 65536``
   * - ``status``
     - 15
     - COMPLETE
     - ``hn_status_t``, copied into the CQ entry
   * - ``dw0``, ``dw1``
     - 32, 32
     - COMPLETE
     - command specific DW0 and DW1 of the CQ entry
   * - ``ack_kind``
     - 3
     - ACK
     - the ``be_ctl`` kind acknowledged
   * - ``ack_sqid``
     - ``QidW``
     - ACK
     - SQ of an acknowledged flush SQ, as in its ``be_ctl`` message
   * - ``ack_fn``
     - ``FnW``
     - ACK
     - function of an acknowledged flush SQ, flush function or shutdown, as in its ``be_ctl`` message

``offset``, ``length`` and ``total`` are multiples of 4. The direction comes
from opcode bits 1:0 of the command (01b host to controller, 10b controller to
host). A command may take any number of DATA requests, in any order and at the
same time, followed by exactly one COMPLETE. The COMPLETE is held until the
``be_done`` of every DATA request of the tag has been taken (for firmware,
until its entry is in the DATA done queue). A tag is freed only once the
``be_done`` of every DATA request that named it has been taken in the same
sense, a stale one included, so the generation of a tag never advances while
one of its ``be_done`` messages is still waiting. A ``be_done`` that holds back
no COMPLETE (that of a stale DATA request, for example) holds back the free of
every tag until it is taken, so an FTL that holds it back stops the return of
tags.

``hn_be_done_t`` (exactly one per DATA request accepted on ``be_rsp``, in any
order):

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Width
     - Content
   * - ``tag``, ``gen``, ``reqid``
     - ``TagW``, 4, 8
     - copied from the DATA request
   * - ``status``
     - 2
     - ``DoneOk`` 0: data moved. ``DoneXferErr`` 1: AXI error, pointer error or failed protection information check, the command will complete with the error status. ``DoneAborted`` 2: stale generation, controller reset or the handshake after ``rst_ni``, and any data moved must not be used. ``DoneReject`` 3: protocol violation with the current generation.
   * - ``nvme_status``
     - 15
     - ``hn_status_t`` of a ``DoneXferErr``: the status of the error that ended this request, or for a request refused without a host access because of an earlier error of the tag, the recorded status. Zero with the other outcomes and always zero in the boot build.

``hn_be_ctl_t`` has the fields ``kind`` (3 bits), ``tag`` (``TagW``),
``gen`` (4), ``sqid`` (``QidW``) and ``fn`` (``FnW``). Fields a kind does not
use are 0.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - ``kind``
     - Fields used
     - Meaning and answer
   * - ``CtlAbort`` 0
     - ``tag``, ``gen``, ``fn``
     - Abort command for that tag, whose command belongs to function ``fn``. No ACK. The FTL completes the command (any status, usually Command Abort Requested) or ignores the message if it no longer holds that tag and generation.
   * - ``CtlFlushSq`` 1
     - ``sqid``, ``fn``
     - Delete I/O SQ ``sqid`` of function ``fn``. The FTL sends COMPLETE for every command of that SQ it accepted on ``be_cmd`` before this message, then an ACK with ``ack_sqid`` and ``ack_fn``.
   * - ``CtlFlushAll`` 2
     - none
     - controller reset of the boot build, and the start after ``rst_ni`` in both builds. The FTL drops every command it accepted before this message and answers with an ACK. After the ACK it sends nothing for those commands.
   * - ``CtlShutdown`` 3
     - ``fn``
     - normal shutdown of function ``fn``, ACK with ``ack_fn`` when the FTL's state for that function is safe
   * - ``CtlShutdownAbrupt`` 4
     - ``fn``
     - abrupt shutdown of function ``fn``, ACK with ``ack_fn`` when the FTL's state for that function is safe
   * - ``CtlFlushFn`` 5
     - ``fn``
     - function reset of ``fn``, enterprise build only. The FTL sends COMPLETE (any status) for every command of that function it accepted on ``be_cmd`` before this message, then an ACK with ``ack_fn``. After the ACK it sends nothing for those commands.

The ACK travels on ``be_rsp`` behind every earlier response of the FTL, so
the block knows that nothing older is still on its way. ACKs of different
messages may come in any order. An ACK that answers no message the block is
waiting for is taken and ignored, without an event. Kinds 6 and 7 are never
sent. In the boot build ``fn`` and ``ack_fn`` are always 0.

``hn_buf_req_t`` addresses the 64 KiB buffer by 32-byte line:

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Width
     - Content
   * - ``we``
     - 1
     - 1 write, 0 read
   * - ``line``
     - 11
     - line number, byte address divided by 32
   * - ``wdata``
     - 256
     - write data, byte *b* of the line in ``wdata[8*b +: 8]``
   * - ``den``
     - 8
     - dword write enables, ignored on reads

Requests are served in order. A read returns one ``be_buf_rsp_o.rdata`` at
least one cycle after it is accepted, in request order. A write accepted on
``be_buf`` before a DATA request is accepted on ``be_rsp`` is seen by that
request, and the data of a host-to-controller DATA request is in the buffer
when its ``DoneOk`` is sent.

Tag generations
~~~~~~~~~~~~~~~

Every tag has a 4-bit generation. It is 0 for every tag after ``rst_ni``,
advances by one (modulo 16) when the tag is freed, after the write response of
its CQ entry has returned (see Completions), and advances by one for every tag
when a controller reset of the boot build clears the tables. A function reset
frees each tag of its function at its dropped post, so only the tags of that function advance. Every message that names a tag carries the generation. A DATA or
COMPLETE whose generation differs from the current one is stale. It is dropped
(a DATA gets ``DoneAborted``) and an ``EvtStaleGen`` event is queued. Tag
numbers handed out are free for the design to choose. Admin SQ commands take
tags 0 to ``NumAdminTags``-1 and I/O commands take the others. In the
enterprise build the admin SQ of function *f* takes only its own admin tags,
8 *f* to 8 *f* + 7.

Firmware APB
~~~~~~~~~~~~

APB4 subordinate with 32-bit data and a 12-bit address, and a level interrupt.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Description
   * - ``fw_apb_psel_i``, ``fw_apb_penable_i``, ``fw_apb_pwrite_i``
     - in
     - APB control
   * - ``fw_apb_paddr_i[11:0]``, ``fw_apb_pwdata_i[31:0]``, ``fw_apb_pstrb_i[3:0]``
     - in
     - address, write data, byte strobes
   * - ``fw_apb_prdata_o[31:0]``, ``fw_apb_pready_o``, ``fw_apb_pslverr_o``
     - out
     - read data, ready (wait states allowed), error
   * - ``fw_irq_o``
     - out
     - high while any bit of ``ApbIrqStatus`` and ``ApbIrqEnable`` is set in both

APB rules:

- Settings registers take the strobed bytes. Registers with an action (pops,
  ``ApbRspKind``, ``ApbRstAck``, ``ApbPartCommit``) act on any write,
  whatever the strobes.
- Reads of an action register return 0. Writes to a read-only register are
  ignored without error.
- An address not in the map reads 0 and ignores writes, both with
  ``pslverr`` 1.
- APB accesses are handled in order, so a response written before
  ``ApbRstAck`` reaches the controller before the acknowledgement.
- ``pready``, ``prdata`` and ``pslverr`` are driven from registers, so every
  access has at least one wait state.

.. list-table:: APB map
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Access
     - Fields and effect
   * - 000h
     - ``ApbId``
     - RO
     - [31:16] 484Eh, [12:8] ``NumFunctions`` - 1, [0] 1 in the enterprise build
   * - 004h
     - ``ApbIrqStatus``
     - RW1C
     - [0] mailbox, [1] DATA done, [2] event, [3] reset event. A bit is set every time an item enters its queue (or a reset event is raised) and cleared by writing 1. A set in the same cycle as a clear wins. Reset 8h.
   * - 008h
     - ``ApbIrqEnable``
     - RW
     - [3:0] enables of the four status bits. Reset 0.
   * - 010h
     - ``ApbMbxStatus``
     - RO
     - [3:0] admin commands waiting in the mailbox, 0 to 8
   * - 014h
     - ``ApbMbxPop``
     - WO
     - any write removes the head command. Ignored when empty.
   * - 018h
     - ``ApbMbxTag``
     - RO
     - head command: [15:0] tag, [19:16] generation, [26:20] SQID (always 0), [31:27] function. Zero when empty.
   * - 040h to 07Ch
     - ``ApbMbxSqe``
     - RO
     - command dwords 0 to 15 of the head command, dword *i* at 040h + 4 *i*. Zero when empty.
   * - 080h
     - ``ApbRspKind``
     - WO
     - [1:0] kind, 0 DATA or 1 COMPLETE. The write sends the request built from 084h to 0A4h. ``pready`` is held low until the request is taken. Kind 2 or 3 is ignored with ``pslverr`` 1.
   * - 084h
     - ``ApbRspTag``
     - RW
     - [15:0] tag, [19:16] generation
   * - 088h
     - ``ApbRspDw0``
     - RW
     - COMPLETE DW0
   * - 08Ch
     - ``ApbRspDw1``
     - RW
     - COMPLETE DW1
   * - 090h
     - ``ApbRspStatus``
     - RW
     - COMPLETE status as ``hn_status_t``: [7:0] SC, [10:8] SCT, [12:11] CRD, [13] More, [14] DNR
   * - 094h
     - ``ApbRspTotal``
     - RW
     - [18:0] DATA total bytes
   * - 098h
     - ``ApbRspOffset``
     - RW
     - [18:0] DATA offset
   * - 09Ch
     - ``ApbRspLength``
     - RW
     - [18:0] DATA length
   * - 0A0h
     - ``ApbRspBuf``
     - RW
     - [15:0] DATA buffer byte address
   * - 0A4h
     - ``ApbRspReqId``
     - RW
     - [7:0] DATA request number
   * - 0C0h
     - ``ApbDoneStatus``
     - RO
     - head of the firmware DATA done queue: [7:0] request number, [9:8] ``hn_done_e``, [15:12] generation, [26:16] tag, [31] valid (queue not empty). Zero when empty. Firmware answers only admin commands, which carry no metadata, so the queue keeps no ``nvme_status``.
   * - 0C4h
     - ``ApbDonePop``
     - WO
     - any write removes the head entry. Ignored when empty.
   * - 100h
     - ``ApbArb``
     - RW
     - as Set Features 01h DW11: [2:0] AB, [15:8] LPW, [23:16] MPW, [31:24] HPW. Reset: AB 3, weights 0. In the enterprise build this is the setting of the PF, the same register as ``ApbFnArb`` of function 0.
   * - 104h
     - ``ApbCoalesce``
     - RW
     - as Set Features 08h DW11: [7:0] THR (zero-based), [15:8] TIME (100 us units). Reset 0. In the enterprise build this is the setting of the PF, the same register as ``ApbFnCoalesce`` of function 0.
   * - 108h
     - ``ApbTimerPrescale``
     - RW
     - [15:0] clocks per 100 us. Reset 53,300 (D034h). 0 turns the aggregation timer off.
   * - 10Ch
     - ``ApbNvmSets``
     - RW
     - [5:0] NVM Sets defined, 0 to 32. A value above 32 is ignored with ``pslverr`` 1. Reads 0 and ignores writes in the boot build. Reset 0.
   * - 110h
     - ``ApbVecCd``
     - RW
     - as Set Features 09h: [15:0] vector, [16] coalescing disable. The write sets CD of that vector, and reads return the last value written. A vector at or above ``NumVectors`` is ignored with ``pslverr`` 1. Reset: CD 0 for every vector.
   * - 200h
     - ``ApbEvtStatus``
     - RO
     - [4:0] events waiting, 0 to 16, [31] overflow: an event was dropped because the queue was full
   * - 204h
     - ``ApbEvtCode``
     - RO
     - [7:0] code of the head event (``hn_evt_code_e``), [20:16] its function (see the event table). Zero when empty.
   * - 208h
     - ``ApbEvtArg``
     - RO
     - argument of the head event. Zero when empty.
   * - 20Ch
     - ``ApbEvtPop``
     - WO
     - any write removes the head event (ignored when empty). Bit 31 of the write also clears the overflow flag.
   * - 300h
     - ``ApbRstStatus``
     - RO
     - the waiting reset event: [0] a reset event waits for acknowledgement, [1] it is a whole-block reset (after ``rst_ni``, or a controller reset of the boot build), [2] it is an FLR, [20:16] the function of a function reset (0 for a whole-block reset). Reset 3h.
   * - 304h
     - ``ApbRstAck``
     - WO
     - any write acknowledges the waiting reset event. Ignored when none waits.
   * - 400h to 47Ch
     - ``ApbNsFmt``
     - RW
     - namespace format of NSID *n* at 400h + 4 (*n* - 1), enterprise build only (see Namespace formats). Reset 0. A value that breaks the rules of that section is ignored with ``pslverr`` 1. In the boot build the range is not in the map.
   * - 4E0h
     - ``ApbPartQueues``
     - RW
     - staged partition entry: [9:0] first physical queue pair, [25:16] number of queue pairs. Reset 0.
   * - 4E4h
     - ``ApbPartVectors``
     - RW
     - staged partition entry: [9:0] first physical vector, [25:16] number of vectors. Reset 0.
   * - 4E8h
     - ``ApbPartLimit``
     - RW
     - staged partition entry: [11:0] in-flight limit, the most I/O commands the function may have in flight. Reset 0.
   * - 4ECh
     - ``ApbPartCommit``
     - WO
     - [4:0] function. The write commits the three staged registers as the partition entry of that function, or is refused with ``pslverr`` 1 and changes nothing (see Partition).
   * - 500h to 6FCh
     - ``ApbPartEntry``
     - RO
     - committed partition entry of function *f* at 500h + 10h *f*: +0h queue pairs and +4h vectors (fields as ``ApbPartQueues``), +8h in-flight limit (as ``ApbPartLimit``), +Ch status: [0] enabled (CC.EN or CSTS.RDY of *f* is 1), [1] in reset (a function reset or FLR of *f* runs), [2] the vector initializer of a commit of *f* runs. Reset: see Partition.
   * - 800h to 87Ch
     - ``ApbFnArb``
     - RW
     - arbitration setting of function *f* at 800h + 4 *f*, fields and reset as ``ApbArb``
   * - 880h to 8FCh
     - ``ApbFnCoalesce``
     - RW
     - interrupt coalescing setting of function *f* at 880h + 4 *f*, fields and reset as ``ApbCoalesce``

The registers from 4E0h to 8FCh exist in the enterprise build only, and only
for functions below ``NumFunctions`` (500h to 57Ch, 800h to 81Ch and 880h to
89Ch in the layout run). Other addresses of the range are not in the map.

Settings in ``ApbArb``, ``ApbCoalesce``, ``ApbTimerPrescale``, ``ApbNvmSets``,
``ApbVecCd``, ``ApbNsFmt``, ``ApbFnArb`` and ``ApbFnCoalesce``, and the staged
and committed partition entries, are kept across controller resets, function
resets and FLRs, and return to their reset values only with ``rst_ni``.
Firmware writes them when it runs Set Features 01h, 08h and 09h, when it
defines NVM Sets and when it shares out the functions' resources. It sees
every reset event and writes the settings again where the NVM Express Base
Specification 2.2 asks for default values after a reset.

.. list-table:: Event codes and arguments
   :header-rows: 1
   :widths: 22 8 70

   * - Code
     - Value
     - Argument
   * - ``EvtBadDoorbell``
     - 01h
     - [15:0] value written, [27:16] queue number, [29:28] cause (0 missing queue, 1 value not below the queue size, 2 CQ head beyond the posted tail), [31] 1 for a CQ head doorbell
   * - ``EvtStaleGen``
     - 02h
     - [15:0] tag, [19:16] generation in the request, [20] 1 for COMPLETE, 0 for DATA, [22] from firmware
   * - ``EvtProtocol``
     - 03h
     - as ``EvtStaleGen``, and [27:24] cause: 1 tag not held by the requesting source (free, or held by the other source or the admin engine), 2 DATA after COMPLETE, 3 second COMPLETE, 4 bad range (zero length, not a multiple of 4, not whole blocks of a command with metadata, beyond ``total``, beyond the buffer), 5 ``total`` above 256 KiB (in host bytes for a command with metadata) or different from an earlier DATA, 6 DATA on a command without data, 7 ``kind`` 3 on ``be_rsp``. With cause 7, [15:0] and [19:16] hold the ``tag`` and ``gen`` fields as received, and [20] and [22] are 0.
   * - ``EvtFatalAxi``
     - 04h
     - [1:0] source: 0 SQ fetch, 1 CQ entry write, 2 queue page walk. [9:8] AXI response of the error: 10b SLVERR, 11b DECERR. Other bits are 0.
   * - ``EvtBadEnable``
     - 05h
     - bits set for each failed check at CC.EN 0 to 1: [0] MPS, [1] CSS, [2] AMS, [3] ASQS 0, [4] ACQS 0, [5] empty partition entry (enterprise build)
   * - ``EvtCmbError``
     - 06h
     - [14:0] address minus CBA, modulo 32 KiB, of a CMB queue access that fell outside the CMB. Other bits are 0.

In the enterprise build ``ApbEvtCode`` bits 20:16 name the function of the
event, and they are 0 in the boot build:

- ``EvtBadDoorbell``: the function whose BAR0 took the doorbell. Its
  argument holds the queue number as that function numbers it.
- ``EvtStaleGen`` and ``EvtProtocol``: the function of the command that holds
  the tag when the request is checked, or 0 when the tag is free and for
  cause 7.
- ``EvtFatalAxi`` and ``EvtBadEnable``: the function whose CSTS.CFS is set.
- ``EvtCmbError``: always 0, because only the PF has a CMB.

The queue holds 16 events for all functions together. Sources are never held back by it. An event that
finds the queue full is dropped and sets the overflow flag. Events of one
source enter in the order they were raised, and the order between sources is
free.

BAR0
----

In the enterprise build every function has a BAR0 of this layout, and the
function of an access is the one on ``s_axi_awuser_i`` or ``s_axi_aruser_i``.
CAP, VS and CRTO read the same in every function. Every other register, the
doorbells, the MSI-X table and the PBA are the function's own. The CMB and
its registers belong to the PF.

.. list-table:: BAR0 map
   :header-rows: 1
   :widths: 25 75

   * - Range
     - Content
   * - 00000h to 00FFFh
     - controller registers, reserved offsets read 0 and ignore writes (OKAY)
   * - 01000h to 07FFFh
     - doorbells, other addresses in the range read 0 and ignore writes (OKAY)
   * - 08000h to 08000h + 16 x ``NumVectors`` - 1
     - MSI-X table (boot to 0820Fh, enterprise to 0A00Fh)
   * - 0C000h onward, one qword per 64 vectors
     - MSI-X PBA (boot 0C000h to 0C007h, enterprise 0C000h to 0C047h)
   * - 10000h to 17FFFh
     - CMB of the PF in the enterprise build. A VF's accesses read 0 and its writes are dropped, with OKAY. In the boot build every access gets SLVERR.
   * - everything else
     - unmapped, DECERR, reads return 0 and writes have no effect

Controller registers
~~~~~~~~~~~~~~~~~~~~

64-bit registers may be accessed as one doubleword or as two dwords, and each
half takes effect on its own write. Fields not listed are reserved, read 0 and
ignore writes. Reset values are those after ``rst_ni``.

CAP (00h, 64 bits, RO)

.. list-table::
   :header-rows: 1
   :widths: 15 12 18 18 37

   * - Field
     - Bits
     - Boot
     - Enterprise
     - Note
   * - MQES
     - 15:0
     - FFFFh
     - FFFFh
     - zero-based
   * - CQR
     - 16
     - 1
     - 0
     -
   * - AMS
     - 18:17
     - 00b
     - 01b
     - bit 17 weighted round robin with urgent class
   * - TO
     - 31:24
     - 1Eh
     - 1Eh
     - 15 s
   * - DSTRD
     - 35:32
     - ``Dstrd`` (0)
     - ``Dstrd`` (0)
     - stride 4 << DSTRD bytes
   * - NSSRS
     - 36
     - 0
     - 0
     -
   * - CSS
     - 44:37
     - 01h
     - 01h
     - NVM command set only
   * - BPS, CPS
     - 45, 47:46
     - 0
     - 0
     -
   * - MPSMIN
     - 51:48
     - 0
     - 0
     - 4 KiB
   * - MPSMAX
     - 55:52
     - 4
     - 4
     - 64 KiB
   * - PMRS
     - 56
     - 0
     - 0
     -
   * - CMBS
     - 57
     - 0
     - 1
     -
   * - NSSS
     - 58
     - 0
     - 0
     -
   * - CRWMS
     - 59
     - 1
     - 1
     - controller ready with media
   * - CRIMS
     - 60
     - 0
     - 0
     -

Other registers:

.. list-table::
   :header-rows: 1
   :widths: 14 8 20 10 48

   * - Register
     - Offset
     - Field (bits)
     - Reset
     - Access and write effect
   * - VS
     - 08h
     - MJR 31:16, MNR 15:8, TER 7:0
     - 00020200h
     - RO, version 2.2.0
   * - INTMS
     - 0Ch
     - all
     - 0
     - reads 0, writes ignored (MSI-X only)
   * - INTMC
     - 10h
     - all
     - 0
     - reads 0, writes ignored (MSI-X only)
   * - CC
     - 14h
     - EN 0
     - 0
     - RW. 0 to 1 starts enable, 1 to 0 starts a controller reset (see resets).
   * -
     -
     - CSS 6:4
     - 0
     - RW. Must be 000b at enable. Kept while a write leaves EN at 1.
   * -
     -
     - MPS 10:7
     - 0
     - RW. 0 to 4 at enable. Kept while a write leaves EN at 1.
   * -
     -
     - AMS 13:11
     - 0
     - RW. 000b, or 001b in the enterprise build, at enable. Kept while a write leaves EN at 1.
   * -
     -
     - SHN 15:14
     - 0
     - RW. A change from 00b to 01b (normal) or 10b (abrupt) starts a shutdown.
   * -
     -
     - IOSQES 19:16
     - 0
     - RW at any time. Read by every Create I/O SQ when it runs.
   * -
     -
     - IOCQES 23:20
     - 0
     - RW at any time. Read by every Create I/O CQ when it runs.
   * -
     -
     - CRIME 24
     - 0
     - RO 0 (CAP.CRIMS is 0)
   * - CSTS
     - 1Ch
     - RDY 0, CFS 1, SHST 3:2, NSSRO 4, PP 5, ST 6
     - 0
     - RO. NSSRO, PP and ST are always 0.
   * - NSSR
     - 20h
     - all
     - 0
     - reads 0, writes ignored (CAP.NSSRS 0)
   * - AQA
     - 24h
     - ASQS 11:0, ACQS 27:16
     - 0
     - RW, zero-based sizes, used at the next enable
   * - ASQ
     - 28h
     - ASQB 63:12
     - 0
     - RW, bits 11:0 read 0, used at the next enable
   * - ACQ
     - 30h
     - ACQB 63:12
     - 0
     - RW, bits 11:0 read 0, used at the next enable
   * - CMBLOC
     - 38h
     - BIR 2:0, CQMMS 3, CQPDS 4, CDPMLS 5, CDPCILS 6, CDMMMS 7, CQDA 8, OFST 31:12
     - see below
     - RO. Boot: 0. Enterprise: OFST 10h (64 KiB in 4 KiB units), every other field 0, so 00010000h. Reads 0 while CMBMSC.CRE is 0.
   * - CMBSZ
     - 3Ch
     - SQS 0, CQS 1, LISTS 2, RDS 3, WDS 4, SZU 11:8, SZ 31:12
     - see below
     - RO. Boot: 0. Enterprise: SQS 1, CQS 1, SZU 0 (4 KiB), SZ 8, so 00008003h. Reads 0 while CMBMSC.CRE is 0.
   * - CMBMSC
     - 50h
     - CRE 0, CMSE 1, CBA 63:12
     - 0
     - RW in the enterprise build, reads 0 and ignores writes in the boot build
   * - CMBSTS
     - 58h
     - CBAI 0
     - 0
     - RO. 1 while CMSE is 1 and CBA + 32 KiB is above 2^64. The CMB then holds no queue.
   * - CRTO
     - 68h
     - CRWMT 15:0, CRIMT 31:16
     - 0000001Eh
     - RO, CRWMT equal to CAP.TO

In a VF, CMBLOC, CMBSZ, CMBMSC and CMBSTS read 0 and ignore writes.

Enable (CC.EN 0 to 1) checks CSS, MPS and AMS against the table above and
AQA.ASQS and AQA.ACQS against 0. If a check fails, CSTS.CFS is set, CSTS.RDY
stays 0 and ``EvtBadEnable`` is queued. Otherwise the admin SQ and CQ are
created (contiguous, at ASQ and ACQ, sizes ASQS + 1 and ACQS + 1, vector 0,
interrupts enabled) and CSTS.RDY is set. IOSQES and IOCQES are not checked at
enable. In the enterprise build the enable of a function also fails when its
partition entry is empty (see Partition), and it waits while the vector
initializer of a commit of that function runs.

The CMB is at BAR0 offset 10000h and, while CMBMSC.CRE and CMBMSC.CMSE are 1
and CMBSTS.CBAI is 0, at host addresses CBA to CBA + 7FFFh. A queue whose PRP1 falls in that
host range is a CMB queue. Every access to a CMB queue is decoded against the
CBA and CMSE in force at that moment, so a host that moves the CMB or clears
CMSE while CMB queues exist makes those accesses fall outside it. Each such
access queues ``EvtCmbError`` and then ends as an AXI error (SLVERR) of that
access, which is fatal.
Data pointers and PRP lists are never compared
with the CMB range (CMBSZ.LISTS, RDS and WDS are 0) and always go to host
memory. The BAR0 window of the CMB is always open in the enterprise build,
whatever CMBMSC holds.
Each beat of a BAR0 read of the CMB reads the CMB when it is served, so a
host reads the phase tag of a CQ entry before the rest of it.

Only queues of the PF can be CMB queues. A VF queue whose PRP1 falls in the
CMB host range is a queue in host memory, and every access of a VF goes to
the manager port whatever its address.

Doorbells
~~~~~~~~~

The tail doorbell of SQ *y* is at 1000h + (2 *y*) x (4 << DSTRD) and the head
doorbell of CQ *y* at 1000h + (2 *y* + 1) x (4 << DSTRD), for *y* from 0 to
``NumIoQueues``. Bits 15:0 hold the value and bits 31:16 are ignored. A
doorbell write takes effect only if the strobes of bytes 0 and 1 of its dword
are both set. Doorbells read 0. DSTRD must keep every doorbell below 8000h,
which allows DSTRD up to 2 in the enterprise build and up to 6 in the boot
build.

A doorbell write is forwarded only while CC.EN is 1 and CSTS.RDY is 1. At any
other time it is ignored without an event, and a doorbell that follows a CC
write clearing EN (in the same burst or later) is ignored. Doorbells keep
being taken during a shutdown. In the enterprise build these are the CC and
CSTS of the doorbell's function, and its queue *y* is the function's own
queue *y*, physical queue pair *Q0* + *y* (see Functions).

A forwarded doorbell is checked in queue order. A failing write is dropped,
changes nothing and queues ``EvtBadDoorbell`` with the cause:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Check (*N* is the queue size, QSIZE + 1)
     - Failing case
   * - queue in the function
     - enterprise build: *y* >= *NQ*, the function's number of queue pairs (cause 0)
   * - queue exists
     - the SQ or CQ *y* is not created (cause 0). A queue being deleted still exists.
   * - value below the size
     - SQ tail or CQ head value >= *N* (cause 1)
   * - CQ head not beyond the posted tail
     - with head *H*, posted tail *T* and new value *V*, fails when (*V* - *H*) mod *N* > (*T* - *H*) mod *N* (cause 2)

The posted tail is the slot after the last entry whose slot was taken by a
post, whether or not its write has completed. *V* equal to *H* is legal and
changes nothing. An SQ tail that passes entries already fetched cannot be
told from a wrapped queue and is taken as written.

Doorbell addresses for *y* above ``NumIoQueues`` (inside 1000h to 7FFFh) are
ignored without an event.

MSI-X table and PBA
~~~~~~~~~~~~~~~~~~~

Each vector has 16 bytes at 8000h + 16 x vector. In the enterprise build the
vector is the function's own vector *v*, which is physical vector *V0* + *v*
(see Functions). An access of a function to an entry or PBA bit of a vector
*v* >= *NV*, its number of vectors, reads 0 and its write is dropped, with
OKAY. Firmware sets the MSI-X Table Size of each function in the endpoint to
match *NV*.

.. list-table::
   :header-rows: 1
   :widths: 12 28 12 48

   * - Offset
     - Field
     - Reset
     - Access
   * - 0h
     - Message Address [31:0]
     - 0
     - RW, bits 1:0 read 0
   * - 4h
     - Message Upper Address
     - 0
     - RW
   * - 8h
     - Message Data
     - 0
     - RW
   * - Ch
     - Vector Control, bit 0 Mask
     - 1
     - RW bit 0, bits 31:1 read 0

The PBA holds one bit per vector, vector *v* at bit *v* mod 64 of the qword at
0C000h + 8 x (*v* / 64). It is read-only, writes are ignored (OKAY), and bits
at or above ``NumVectors`` read 0. The table keeps its values across
controller resets and returns to reset values only with ``rst_ni``. The PBA
is cleared by both resets. In the enterprise build the entries and PBA bits of
a function's vectors also return to reset values at an FLR of the function
and when a partition commit gives the vectors to a function, and a
function reset clears the PBA bits of its own vectors.

Admin commands run in hardware
------------------------------

Admin commands are routed when they leave the SQ. These go to the queue
management engine:

- Delete I/O SQ (00h), Create I/O SQ (01h), Delete I/O CQ (04h),
  Create I/O CQ (05h), Abort (08h)
- Set Features (09h) and Get Features (0Ah) with FID (CDW10 bits 7:0) 07h

Every other admin opcode, including Set and Get Features with any other FID
and unknown opcodes, goes to the firmware mailbox. The Create checks below
cover every rule of the reference note on I/O queue creation, with the
statuses that the NVM Express Base Specification 2.2 gives in its Create I/O
Completion Queue, Create I/O Submission Queue and Set Features sections. Before routing, an admin
command with PSDT (CDW0 bits 15:14) not 00b completes with Invalid Field in
Command, whatever its opcode.

The engine runs one command at a time in arrival order from an 8-entry queue.
Its completions carry DW1 0. DW0 is 0 except where stated, and statuses
follow the rule under Completions. A queue count below means the
allocation from Number of Queues (zero-based NSQA or NCQA plus one). The
checks of each command run in the order of its table, and the first that
fails gives the status. Status types are generic (SCT 0h) and command
specific (SCT 1h).

In the enterprise build the engine takes the admin commands of every
function from one queue, in arrival order. A command works on its own
function's queues, allocation and CC: QID and CQID are the function's own
numbers, IV is the function's own vector, and "the queue is in the CMB" can
hold only in the PF (see Partition). Every count and check below is that of
the command's function.

Create I/O Completion Queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fields: PRP1 (CDW6 and CDW7), QID (CDW10 15:0), QSIZE (CDW10 31:16,
zero-based), PC (CDW11 bit 0), IEN (CDW11 bit 1), IV (CDW11 31:16). The page
size *P* is 4 KiB << CC.MPS.

.. list-table::
   :header-rows: 1
   :widths: 5 55 40

   * - #
     - Check fails when
     - Status
   * - 1
     - CC.IOCQES is not 4 or 5 (0 after reset, before the host sets it)
     - Invalid Queue Size (1h/02h)
   * - 2
     - QID is 0
     - Invalid Queue Identifier (1h/01h)
   * - 3
     - QID is above the CQ count
     - Invalid Queue Identifier (1h/01h)
   * - 4
     - a CQ with that QID exists
     - Invalid Queue Identifier (1h/01h)
   * - 5
     - QSIZE is 0 or above CAP.MQES
     - Invalid Queue Size (1h/02h)
   * - 6
     - PC is 0 and CAP.CQR is 1
     - Invalid Field in Command (0h/02h)
   * - 7
     - the queue is in the CMB and PC is 0 (CMBLOC.CQPDS is 0)
     - Invalid Use of Controller Memory Buffer (0h/12h)
   * - 8
     - the queue is in the CMB, PC is 1 and PRP1 + (QSIZE + 1) x entry size is beyond CBA + 32 KiB
     - Invalid Use of Controller Memory Buffer (0h/12h)
   * - 9
     - PRP1 mod *P* is not 0
     - PRP Offset Invalid (0h/13h)
   * - 10
     - IV >= ``NumVectors``, in the enterprise build IV >= *NV* of the function (checked whatever IEN is)
     - Invalid Interrupt Vector (1h/08h)
   * - 11
     - PC is 0: a list entry has a nonzero offset (mod *P*)
     - PRP Offset Invalid (0h/13h)
   * - 12
     - PC is 0: a list entry falls in the CMB host range
     - Invalid Use of Controller Memory Buffer (0h/12h)
   * - 13
     - PC is 0: the list read gets an AXI error
     - Data Transfer Error (0h/04h)

With CAP.MQES at FFFFh the second half of check 5 can never fail, but it is
kept. The queue takes ceil((QSIZE + 1) x entry size / *P*) pages. For PC 0,
checks 11 to 13 walk the whole list once, in order, reading entries as a data
PRP list is read (the last entry of a list page points to the next list page
when more entries remain). The first failing entry decides the status. The
host must not change the list until the queue is deleted or the controller is
reset, because the controller reads it again as the queue advances. On
Success the queue exists with head 0, tail 0 and phase 1.

Create I/O Submission Queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fields: PRP1, QID and QSIZE as above, PC (CDW11 bit 0), QPRIO (CDW11 2:1),
CQID (CDW11 31:16), NVMSETID (CDW12 15:0).

.. list-table::
   :header-rows: 1
   :widths: 5 55 40

   * - #
     - Check fails when
     - Status
   * - 1
     - CC.IOSQES is not 6 or 7 (0 after reset)
     - Invalid Queue Size (1h/02h)
   * - 2
     - QID is 0
     - Invalid Queue Identifier (1h/01h)
   * - 3
     - QID is above the SQ count
     - Invalid Queue Identifier (1h/01h)
   * - 4
     - an SQ with that QID exists (being deleted included)
     - Invalid Queue Identifier (1h/01h)
   * - 5
     - QSIZE is 0 or above CAP.MQES
     - Invalid Queue Size (1h/02h)
   * - 6
     - PC is 0 and CAP.CQR is 1
     - Invalid Field in Command (0h/02h)
   * - 7
     - the queue is in the CMB and PC is 0
     - Invalid Use of Controller Memory Buffer (0h/12h)
   * - 8
     - the queue is in the CMB, PC is 1 and it ends beyond the CMB
     - Invalid Use of Controller Memory Buffer (0h/12h)
   * - 9
     - PRP1 mod *P* is not 0
     - PRP Offset Invalid (0h/13h)
   * - 10
     - CQID is 0
     - Invalid Queue Identifier (1h/01h)
   * - 11
     - CQID is above the CQ count
     - Invalid Queue Identifier (1h/01h)
   * - 12
     - the CQ CQID does not exist (never created, or deleted)
     - Completion Queue Invalid (1h/00h)
   * - 13
     - enterprise build: NVMSETID is not 0 and is above ``ApbNvmSets``
     - Invalid Field in Command (0h/02h)
   * - 14 to 16
     - PC is 0: list entry offset, list entry in the CMB, list read error, as for the CQ
     - as for the CQ

QPRIO has no invalid value (00b urgent, 01b high, 10b medium, 11b low). It is
stored and used only while CC.AMS is 001b. In the boot build NVMSETID is
ignored and ``be_cmd_o.nvmset`` is 0. NVMSETID 0 means no NVM Set. On
Success the SQ exists, bound to CQID, with head 0 and tail 0, and the CQ
counts one more bound SQ.

Delete I/O Submission Queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Field: QID (CDW10 15:0).

.. list-table::
   :header-rows: 1
   :widths: 5 55 40

   * - #
     - Check fails when
     - Status
   * - 1
     - QID is 0
     - Invalid Queue Identifier (1h/01h)
   * - 2
     - QID is above the SQ count, or the SQ does not exist or is already being deleted
     - Invalid Queue Identifier (1h/01h)

Then the SQ is marked deleting and is never picked again. Entries between its
head and tail that were not fetched are dropped. A command of this SQ that was
fetched but has not yet left the reorder buffer for its destination's queue
completes with Command Aborted due to SQ Deletion (0h/08h). A command already
in the queue in front of ``be_cmd`` is still offered to the FTL, possibly after
``CtlFlushSq``, and the FTL handles it normally. ``CtlFlushSq`` goes to the
FTL after the mark has taken effect in the fetch engine. A command leaves the
reorder buffer only after the last beat of its entry has arrived, so a command
whose entry data returns after ``CtlFlushSq`` is offered on ``be_ctl`` always
completes with 0h/08h and never reaches ``be_cmd``. Delete I/O SQ completes
with Success once the FTL's ACK for that SQ has arrived, every command
fetched from the SQ has had its CQ entry written (write response returned),
every CQ slot reserved for a claim of the SQ has been used or given back
to the CQ (see CQ slot reservation), and no page walk read of the SQ (a read
of its PRP list on the queue page walk IDs) is open. The host may free the
queue pages and the list once the Delete has completed.
The SQ is then removed and its CQ counts one bound SQ less. The admin engine
waits for this before it starts its next command, in both builds, so
a host that never answers a page walk read of the SQ holds back the Delete
and every admin command behind it.

Delete I/O Completion Queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Field: QID (CDW10 15:0).

.. list-table::
   :header-rows: 1
   :widths: 5 55 40

   * - #
     - Check fails when
     - Status
   * - 1
     - QID is 0
     - Invalid Queue Identifier (1h/01h)
   * - 2
     - QID is above the CQ count, or the CQ does not exist
     - Invalid Queue Identifier (1h/01h)
   * - 3
     - an SQ (being deleted included) is bound to the CQ
     - Invalid Queue Deletion (1h/0Ch)

On Success the CQ is removed and the command completes. No entry can be
waiting for it, because every SQ bound to it is gone.

A CQ built from a PRP list (PC 0) has at most one read of its list in flight.
While that read is unanswered the Delete waits, and the CQ is removed only
after the host has answered it. The queue management engine takes no other
command in the meantime, so a host that never answers a list read of the CQ
holds back the Delete and every later Create, Delete, Number of Queues and
Abort command. The wait keeps the answer to a read of an old list from being
taken for the list of a CQ created later with the same QID.

Number of Queues (Feature 07h)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Set Features: SV (CDW10 bit 31), NSQR (CDW11 15:0) and NCQR (CDW11 31:16),
both zero-based. NSID is ignored.

.. list-table::
   :header-rows: 1
   :widths: 5 55 40

   * - #
     - Check fails when
     - Status
   * - 1
     - SV is 1
     - Feature Identifier Not Saveable (1h/0Dh)
   * - 2
     - an I/O SQ or CQ was created (with Success) since the last reset, even if deleted since
     - Command Sequence Error (0h/0Ch)
   * - 3
     - NSQR is FFFFh or NCQR is FFFFh
     - Invalid Field in Command (0h/02h)

On Success the allocation becomes NSQA = min(NSQR, ``NumIoQueues`` - 1) and
NCQA = min(NCQR, ``NumIoQueues`` - 1), and DW0 returns NSQA in bits 15:0 and
NCQA in bits 31:16. Set may be repeated until the first queue is created. A
failing Set leaves the allocation unchanged.

Get Features with FID 07h reads SEL (CDW10 10:8):

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - SEL
     - Result
   * - 000b current
     - Success, DW0 = NCQA << 16 | NSQA
   * - 001b default, 010b saved
     - Success, DW0 = (``NumIoQueues`` - 1) << 16 | (``NumIoQueues`` - 1)
   * - 011b supported capabilities
     - Success, DW0 = 4h (changeable, not saveable, not namespace specific)
   * - 1xxb
     - Invalid Field in Command (0h/02h)

After ``rst_ni`` and after every controller reset the allocation is the build
maximum (NSQA = NCQA = ``NumIoQueues`` - 1, so 31 or 511) until a Set
succeeds, and the "queue created" condition of check 2 is cleared.

In the enterprise build each function has its own allocation and "queue
created" condition, which its own reset clears. Its maximum is *NQ* - 2
(zero-based, so *NQ* - 1 I/O queues), taken from its partition entry, in
place of ``NumIoQueues`` - 1 in the Success rule and in the default and saved
values. A queue created in one function never gives Command Sequence Error in
another.

Abort
~~~~~

Fields: SQID (CDW10 15:0), CID (CDW10 31:16).

An Abort that reaches the engine while ``MaxAbortCmds`` (4) earlier Aborts
wait in its queue or run completes at once with Abort Command Limit Exceeded
(1h/03h) and DW0 0. Any other Abort completes with Success and DW0 bit 0
(IANP) set to 1, bits 31:1 zero. The controller never reports an immediate
abort, because the target's CQ entry is not ordered ahead of the Abort's.

The target is looked up by SQID and CID among the commands fetched and not yet
completed. In the enterprise build the lookup is among the commands of the
Abort's own function, and ``MaxAbortCmds`` counts the Aborts of that
function alone. The effect on the target is best effort:

- SQID 0, no match, or a command that did not fit in the abort index: nothing
  happens.
- A match that the FTL has accepted on ``be_cmd`` and not yet completed gets
  ``CtlAbort`` with its tag and generation on ``be_ctl`` before the Abort's CQ
  entry is posted. The FTL decides the target's status.
- A match that has been fetched but not yet accepted by the FTL either
  completes with Command Abort Requested (0h/07h) without reaching the FTL, or
  reaches the FTL with no ``CtlAbort`` and completes normally. Which of the two
  happens depends on timing, so a test must accept both.

Command flow
------------

Arbitration and fetch
~~~~~~~~~~~~~~~~~~~~~

An SQ takes part in arbitration while it exists, is not being deleted, has
entries between its fetch pointer and its tail, is not asleep on a full CQ (see
CQ slot reservation), and (for a PRP-list SQ) knows the address of the page it
fetches from. A tail doorbell is never lost. Every
entry that a tail doorbell makes visible is fetched once, unless the SQ is
deleted, a controller reset runs or a shutdown stops fetching first.

Each pick fetches a batch from one SQ with the fetch client, one AR for each
512 bytes of the batch. The batch is at most 8 entries and never more than any
of these:

- the entries available, and the entries up to the end of the queue (the
  fetch pointer then wraps to 0)
- the entries up to the end of the 4 KiB block that holds the first entry
  (queue pages are aligned to the memory page size, so in a PRP-list queue
  this block lies inside its queue page)
- 2^AB from ``ApbArb`` (AB 111b sets no limit), from the function's
  ``ApbFnArb`` in the enterprise build
- in weighted round robin, the class weight still unspent in this round
- free tags of the right stream (admin tags for the admin SQ, I/O tags
  otherwise), in the enterprise build the function's own admin tags for an
  admin SQ
- free slots of the bound CQ, for an I/O SQ (see CQ slot reservation)
- in the enterprise build, for an I/O SQ, the in-flight limit of its function
  less the function's in-flight count (see Admin tags and in-flight limits)

The AR address is the address of the first entry and its length covers the
batch (entry size 64 or 128 bytes from CC.IOSQES at Create, 64 bytes for the
admin SQ). Commands of one SQ leave for their destinations in SQ order, so
``be_cmd`` carries the commands of one SQ in SQ order. The order between SQs
is free.

Round robin (CC.AMS 000b) serves the admin SQ and every I/O SQ alike, one
batch per eligible SQ in turn in rising QID order. Weighted round robin with
urgent class (CC.AMS 001b, enterprise build only) serves the admin SQ first,
then urgent SQs (QPRIO 00b), both with strict priority. The high, medium and
low classes (QPRIO 01b, 10b and 11b) then share the remaining fetches in the
ratio HPW + 1 : MPW + 1 : LPW + 1, counted in fetched commands, and each
class serves its SQs by round robin. A class that takes more than its weight
in one round (possible because picks are pipelined) is charged the excess in
the next round, so over many rounds every class gets its share.

In the enterprise build the pick has two levels. Functions that have an
eligible SQ share the claims by round robin in rising function number, one
claim a turn. A function whose in-flight count has reached its limit takes
part only while its admin SQ is eligible, and then only for its admin SQ.
Inside the picked function its own CC.AMS and ``ApbFnArb`` apply as above,
over its own SQs in rising QID order, with its own class counters, debts and
round-robin pointers. The shares of weighted round robin therefore hold
inside each function, whatever the other functions do.

Dispatch
~~~~~~~~

A fetched command is checked in this order as it leaves the reorder buffer.
A command that fails is completed at once on the bound CQ with DW0 and DW1 0,
and is never seen by the FTL, the admin engine or firmware.

.. list-table::
   :header-rows: 1
   :widths: 5 55 40

   * - #
     - Check fails when
     - Status
   * - 1
     - the SQ has been marked deleting (see Delete I/O Submission Queue), or its function has been marked stopping (enterprise build, see Function reset, where the post is dropped)
     - Command Aborted due to SQ Deletion (0h/08h)
   * - 2
     - PSDT is 11b
     - Invalid Field in Command (0h/02h)
   * - 3
     - admin command with PSDT not 00b
     - Invalid Field in Command (0h/02h)
   * - 4
     - boot build, I/O command with PSDT 01b or 10b
     - Invalid Field in Command (0h/02h)
   * - 5
     - enterprise build, Read, Write, Compare, Write Zeroes (08h) or Verify (0Ch) on an I/O SQ whose NSID has a valid format of PI type 1, with PRCHK bit 0 (CDW12 bit 26, reference tag) set and ILBRT (CDW14) unequal to SLBA bits 31:0 (CDW10)
     - Invalid Protection Information (1h/81h)
   * - 6
     - enterprise build, Read, Write or Compare whose resolved format moves metadata through MPTR (separate metadata, transferred), with MPTR bits 1:0 not zero or PSDT 10b
     - Invalid Field in Command (0h/02h)

A command that passes goes to ``be_cmd`` (every I/O command, whatever its
opcode), to the admin engine (the opcodes listed under admin commands) or to
the firmware mailbox (every other admin command). The FTL answers unknown I/O
opcodes itself.

Data movement
-------------

The FTL (or firmware) names the bytes to move with DATA requests. The block
translates offset and length through the command's PRPs or SGL into host
addresses, moves the bytes between host memory and the buffer in bursts that
never cross 4 KiB, and sends ``be_done``. Pointers are read and checked only
when a DATA request needs them, so a command without DATA requests is never
checked. The memory page size *P* is 4 KiB << CC.MPS at the time of the
request, in the enterprise build from the CC of the command's function.

A pointer error or an AXI error fails the DATA request with ``DoneXferErr``.
Bytes before the failing point may already have moved. The first error of a
tag is recorded, every later DATA request of that tag gets ``DoneXferErr``
without a host access, and the COMPLETE of the tag is replaced by the recorded
status with DW0 and DW1 0.

PRP rules
~~~~~~~~~

With PRP1 and PRP2 from the command (``dptr1``, ``dptr2``), the first page
holds *P* - (PRP1 mod *P*) bytes of the command's ``total``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Rule
   * - every command
     - PRP1 bits 1:0 must be 0, else PRP Offset Invalid (0h/13h)
   * - ``total`` fits in the first page
     - PRP2 is not used
   * - ``total`` fits in the first page and one more
     - PRP2 is the second page and must have offset 0, else PRP Offset Invalid
   * - otherwise
     - PRP2 points to a PRP list and must be qword aligned (bits 2:0 zero), else PRP Offset Invalid
   * - list entry
     - every entry must have offset 0 (mod *P*), else PRP Offset Invalid
   * - list chaining
     - when more than one page is still to be described, the last entry of a list page (at offset *P* - 8) points to the next list page
   * - AXI error on a list read
     - Data Transfer Error (0h/04h)

The list of a command is read ahead of its requests. As the tracker writes the
record of a Read or Write with PRPs that goes to the FTL, it hints the whole
transfer to the PRP engine: NLB + 1 blocks of the resolved LBA data size, or
of 512 bytes without a format, converted to host bytes as a request is. NVMe
requires the list to describe that transfer, so every entry read for a hint
lies in the host's list. A hint is dropped when its data bytes exceed 256 KiB,
when its list needs more than 64 entries, when the next hint arrives before it
has entered the engine's request path, or during a data abort. When the
transfer needs a PRP list and the engine holds no context for the command, the
hint takes a context that is empty or spent (a request of its command has
taken the last entry), and it is dropped when there is none. A request of a
command without a context takes an empty or spent context, else the least
recently used one that no request or read is using. A hinted list is read from
the first entry up to the last entry that the transfer needs, with or without
a request of the command in the engine. Where the hint's count ends on the
last qword of a list page, that qword is used only once a request of the
command has parked, because the request's ``total`` decides whether it is an
entry or the pointer to the next list page. The request then reads it again. Any other list is read from the first
entry its request needs up to the last entry of the request's ``total``, and
only while a request of the command is parked in the engine. A request's
``total`` replaces a hint's, so a list that the hint sized too short is read
on from the first request. Reads follow chained list pages, each is at most
512 bytes and within a 4 KiB page, and later requests find their entries
present or arriving. A context holds a whole list (up to 64 entries), and the
engine holds the lists of 32 commands. Reads for contexts without a parked
request are open one at a time, wait while a context with one needs a read,
and leave two of the 15 list read IDs to requests. A command that loses its
context has its list read again from the first entry its next request needs.
When the tracker takes the free of a tag, the engine releases every context
of that tag and drops each hint of it that waits at the input or has not yet
been placed (up to four such frees are kept while hints are in flight, and
past that every hint then in flight is dropped). No read of the command's
list is first offered on ``m_axi`` more than seven cycles after the B handshake
of its CQ entry on ``m_axi``, plus one cycle for every cycle of the waits
below, and the beats of a read still open are discarded. Seven cycles is the
bound when nothing waits, and the tag is then freed at its earliest (see
Completions). The waits are these:

- The write response waits behind earlier CQ entry write responses in the
  completion engine. These leave in order, each once the tracker has taken its
  tag free and its SQ's count update has been issued. In the enterprise build
  a host response and a CMB response that wait together take turns.
- At the tracker, when other operations wait in the same cycle, the record of
  a command being dispatched, the count of each ``be_done`` that the FTL has
  taken for a command in flight and the second step of an Abort command's
  lookup go before the free. No free is taken while a ``be_done`` of a DATA
  request that names no command in flight (such as a stale one) waits for the
  FTL, nor in the cycle after the tracker takes a DATA request.
- A read already offered by the engine waits while other reads of the manager
  port go first (round robin with the port's other read requesters, and in the
  enterprise build one SGL segment read of the engine) and while
  ``m_axi_arready`` is low.

For a CQ in the CMB, whose write response no port shows, the bound is six
cycles after the cycle in which the manager port takes that response, plus the
same waits.

An AXI error on a list read fails the requests that need an entry of the
failed beat or a later one, and no further entry of that command is read.
Requests whose entries the engine still holds are served, and a request that
needs an entry it no longer holds fails as well. Lists are read
and chained with the page size of the current CC.MPS, so after a controller
reset with a new CC.MPS they follow the new page size.

SGL rules
~~~~~~~~~

SGLs exist in the enterprise build for I/O commands with PSDT 01b or 10b.
SGL1 is the 16-byte descriptor in ``dptr1`` and ``dptr2``. Byte 15 of a
descriptor holds the type in bits 7:4 and the subtype in bits 3:0.
MPTR is used only as End-to-end data protection describes.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Rule
   * - Data Block (0h)
     - address and length must be multiples of 4, else SGL Data Block Granularity Invalid (0h/1Eh)
   * - Bit Bucket (1h)
     - controller-to-host only, the bytes are counted and not written. On a host-to-controller command, SGL Descriptor Type Invalid (0h/11h).
   * - Segment (2h)
     - points to the next segment. Allowed only as SGL1 or as the last descriptor of a segment, else Invalid Number of SGL Descriptors (0h/0Eh)
   * - Last Segment (3h)
     - as Segment, and the segment it points to must hold no Segment or Last Segment descriptor, else Invalid Number of SGL Descriptors (0h/0Eh)
   * - segment address
     - not a multiple of 16 gives Invalid SGL Segment Descriptor (0h/0Dh)
   * - segment length
     - zero or not a multiple of 16 gives Invalid SGL Segment Descriptor (0h/0Dh)
   * - any other type, or subtype not 0h
     - SGL Descriptor Type Invalid (0h/11h)
   * - SGL ends before the bytes a request needs
     - Data SGL Length Invalid (0h/0Fh)
   * - empty segments
     - after 8 (``SglMaxEmptySegments``) Segment or Last Segment descriptors in a row with no Data Block or Bit Bucket of nonzero length between them, following the next one fails with Invalid SGL Segment Descriptor (0h/0Dh)
   * - AXI error on a segment read
     - Data Transfer Error (0h/04h)

Bytes the SGL describes beyond ``total`` are ignored. The walk position is
kept, so DATA requests in rising offset order continue where the last one
stopped. A request at a lower offset walks again from SGL1, so a segment may
be read more than once.

Buffer
~~~~~~

The buffer is shared by the block and the FTL and has no ownership rules of
its own. Two DATA requests, or a DATA request and ``be_buf``, that write
different dwords of one line both take effect, because every write carries
dword enables. When they touch the same bytes the order is free, and the FTL
must not issue such requests where the result matters.

End-to-end data protection
--------------------------

The enterprise build inserts and checks protection information (PI) as the
NVM Command Set Specification describes in its section on end-to-end data
protection. We offer the 16b Guard PI format only, with no storage tag, and
PI types 1 to 3. Firmware owns Format NVM, Namespace Management and
Identify, so it keeps a table of namespace formats in the block, and the
hardware applies that table to Read, Write and Compare. The boot build has
none of this: ``fmt`` on ``be_cmd`` and ``nvme_status`` on ``be_done`` are
zero there and every DATA request moves plain bytes.

Below, *D* is the LBA data size, *M* the metadata size in bytes, a block is
one logical block of the command, and the block index *k* of a data byte
offset *x* is *x* / *D*, counted from the command's first block.

Namespace formats
~~~~~~~~~~~~~~~~~

``ApbNsFmt`` holds one word per NSID from 1 to 32. The table is exported
inside the block as ``hn_ns_fmt_t``.

.. list-table:: ``ApbNsFmt`` word
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 0
     - VALID
     - the entry describes the namespace
   * - 2:1
     - LBADS
     - LBA data size *D*: 0 512 bytes, 1 1 KiB, 2 2 KiB, 3 4 KiB
   * - 8:4
     - MS
     - metadata size *M* in units of 8 bytes, 0 to 16 (0 to 128 bytes)
   * - 13:12
     - PIT
     - PI type, 0 for none
   * - 16
     - PIF
     - 1 when PI is the first 8 bytes of the metadata, 0 when it is the last 8
   * - 17
     - EXT
     - 1 when the metadata is interleaved with the data (extended LBA), 0 when it is held in a separate buffer named by MPTR
   * - others
     - reserved
     - read 0

A write whose result would have MS above 16, or PIT not 0 with MS 0, is
ignored with ``pslverr`` 1. Byte strobes apply as for other settings, and
the rule is checked on the word that the strobed bytes would produce.

A command resolves its format when it leaves the reorder buffer. A Read
(02h), Write (01h) or Compare (05h) from an I/O SQ whose NSID (CDW1) is 1 to
32 with VALID set resolves to that entry. Every other command, admin
commands and Dataset Management included, and an NSID outside 1 to 32 or on
an entry without VALID, resolves to format 0, which moves plain bytes. The
resolved format goes to the FTL in ``be_cmd.fmt``, and the FTL lays out the
buffer by it. With the format the command keeps PRACT (CDW12 bit 29), PRCHK
(CDW12 bits 28:26: guard, application tag, reference tag), ILBRT (CDW14),
LBAT (CDW15 bits 15:0), LBATM (CDW15 bits 31:16) and MPTR (CDW5:CDW4). On a
format of PI type 0 PRACT and PRCHK are taken as 0, because the
specification ignores them there.

We say a command *has metadata* when its resolved format has VALID set and
MS not 0, and that its metadata is *transferred* unless PRACT is set with
*M* = 8, in which case the host holds no PI and the block strips or inserts
it.

DATA requests with metadata
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a command with metadata, ``total``, ``offset`` and ``length`` of a DATA
request count logical block data bytes and must be multiples of *D*. The
bytes a request covers in the host's view are

- *H*\ (*x*) = (*x* / *D*) (*D* + *M*) for an extended format with metadata
  transferred, and
- *H*\ (*x*) = *x* otherwise.

*H*\ (``total``) must not exceed 256 KiB, because the maximum transfer
counts host bytes with interleaved metadata, as MDTS does. The request
occupies *B* = (``length`` / *D*) (*D* + *M*) buffer bytes from
``buf_addr``, and ``buf_addr`` + *B* must not exceed 65,536. A request that
breaks one of these rules is a protocol violation (``EvtProtocol`` cause 4
for a length, offset, total or buffer range that is not whole blocks or
runs past the buffer, cause 5 for a host total above 256 KiB). Requests of
commands without metadata follow the plain rules unchanged.

Buffer layout
~~~~~~~~~~~~~

A request of *n* = ``length`` / *D* blocks starts at ``buf_addr`` with its
first block, in one of two layouts chosen by EXT.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Format
     - Block *j* of the request (0 to *n* - 1)
   * - extended
     - data at ``buf_addr`` + *j* (*D* + *M*), its metadata right after it. The PI slot is kept even when the host transfers no PI.
   * - separate
     - data at ``buf_addr`` + *j D*, metadata at ``buf_addr`` + *n D* + *j M* (a data region, then a metadata region)

PI is metadata bytes 0 to 7 when PIF is 1 and bytes *M* - 8 to *M* - 1 when
PIF is 0.

Host layout
~~~~~~~~~~~

The PRP and SGL rules apply to host bytes. ``total``, ``offset`` and
``length`` are converted with *H* before any of them, so the first-page
bytes, the choice between a PRP2 page and a PRP2 list, the list entries
read and the SGL walk all see host bytes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Format and PRACT
     - Host bytes of the request
   * - extended, metadata transferred
     - one run of *H*\ (``length``) bytes from host offset *H*\ (``offset``), block *j* at *H*\ (``offset``) + *j* (*D* + *M*), to or from the buffer bytes in order
   * - extended, PRACT with *M* = 8
     - data bytes ``offset`` to ``offset`` + ``length`` - 1 through the PRPs or SGL. Block *j*'s data goes to or from its buffer slot, and the PI slots are not moved.
   * - separate
     - data bytes ``offset`` to ``offset`` + ``length`` - 1 through the PRPs or SGL, to or from the data region. When metadata is transferred, (``length`` / *D*) *M* bytes from MPTR + (``offset`` / *D*) *M*, one contiguous run to or from the metadata region, in AXI bursts that never cross 4 KiB.

An AXI error on the metadata run ends the request with ``DoneXferErr`` and
Data Transfer Error, like an error on data. The order of data and metadata
bursts of a request is free. MPTR is used as a plain address with PSDT 00b
and 01b. A metadata SGL (PSDT 10b with metadata transferred) is refused at
dispatch.

Protection information
~~~~~~~~~~~~~~~~~~~~~~

The 8-byte PI tuple is big-endian: guard in bytes 0 and 1 (byte 0 holds
bits 15:8), application tag in bytes 2 and 3, reference tag in bytes 4 to
7. The guard is a CRC-16 with polynomial 8BB7h, initial value 0, no
reflection and no final XOR, taken over bytes in rising address order with
the most significant bit of each byte first. The CRC of the ASCII string
"123456789" is D0DBh. It covers the block's *D* data bytes and, when PIF is
0 and *M* is above 8, the *M* - 8 metadata bytes ahead of the PI.

A request gets a PI pass when its command's PI type is not 0 and PRCHK is
not 0, or PRACT is set on a host-to-controller command. Other requests
bypass it. The pass of a host-to-controller request (Write, Compare) runs on
the buffer while its bytes land, reading each line once it has landed, and
ends before its ``be_done``. A request with PRACT set starts its pass only
after all of its bytes have landed. A request whose transfer fails stops its
pass and ends with the transfer's status, as if no pass had run. The pass of a controller-to-host request (Read) runs on the
buffer before any byte moves to the host, and a request that fails its
check moves nothing.

Each block that the pass checks is checked in this order, and the first
failing block of the request decides the status:

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - #
     - Check, done when
     - Fails with (SCT 2h, DNR set)
   * - 1
     - guard, PRCHK bit 2: the guard computed over the buffer against the PI's guard
     - End-to-end Guard Check Error (82h)
   * - 2
     - application tag, PRCHK bit 1: (tag AND LBATM) against (LBAT AND LBATM)
     - End-to-end Application Tag Check Error (83h)
   * - 3
     - reference tag, PRCHK bit 0, types 1 and 2: the PI's tag against (ILBRT + *k*) modulo 2\ :sup:`32`
     - End-to-end Reference Tag Check Error (84h)

Types 1 and 2 skip every check of a block whose application tag is FFFFh.
Type 3 skips every check of a block whose application tag is FFFFh and
reference tag FFFFFFFFh, and never compares the reference tag, as the
specification recommends.

The checks run on every controller-to-host request with a pass and on a
host-to-controller request with PRACT clear. With PRACT set on a
host-to-controller request nothing is checked, and the pass writes each
block's PI slot in the buffer with the computed guard, LBAT, and ILBRT +
*k* (types 1 and 2) or ILBRT (type 3). When *M* is above 8 it overwrites
the PI the host sent. Only the eight PI bytes of each block are written.

A failed check ends the request with ``DoneXferErr`` and the check's status
in ``nvme_status``. It is a transfer error of the tag like any other, so the
first error recorded for a tag replaces the FTL's COMPLETE status and later
DATA requests of the tag end with ``DoneXferErr`` without a host access.

Requests that wait for a pass, controller reset and aborts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each direction has its own pass engine, a lane, which reads one buffer line
per cycle and reads each line of a request once. The lanes share the
buffer banks with the data mover and ``be_buf`` in round-robin per bank, so
none of them is starved. Requests of one direction are checked one after
another in the order they reach their lane: a host-to-controller request
when the tracker passes it on, a controller-to-host request likewise. Up to
32 host-to-controller requests with a pass may wait for their bytes to land
or for their pass at once, and a further one waits at the tracker until one
of them has ended. A request holds its place until both its pass and its
data transfer have ended, even while its ``be_done`` waits. At most 32 read
bursts of such requests are open on the manager port at once, so reads of
other requests always find a read ID.

When a controller reset starts, requests waiting for a pass, and requests
that arrive during the reset, end with ``DoneAborted``. A pass in progress
stops at a line boundary and its request ends with ``DoneAborted`` once the
buffer reads and PI writes it has issued are done. Buffer contents of an
aborted request are undefined. Every accepted DATA request still gets
exactly one ``be_done``.

An Abort or a Delete I/O SQ does nothing to a request in or waiting for a
lane. The request ends with its own outcome, and the command completes when
the FTL sends its COMPLETE, as for any other DATA request.

Completions
-----------

When a COMPLETE has been accepted and every DATA request of the tag has
ended, the completion engine takes a slot of the bound CQ and writes the
entry with one AW of one beat whose strobes cover exactly the 16 or 32 entry
bytes. Commands that the admin engine runs complete on CQ 0 (of their
function, in the enterprise build) the same way.

.. list-table:: CQ entry
   :header-rows: 1
   :widths: 12 18 70

   * - Dword
     - Bits
     - Content
   * - 0
     - 31:0
     - DW0 from the COMPLETE or the admin engine, 0 for dispatch failures
   * - 1
     - 31:0
     - DW1
   * - 2
     - 15:0
     - SQHD, the SQ head when the entry is built
   * - 2
     - 31:16
     - SQID
   * - 3
     - 15:0
     - CID of the command
   * - 3
     - 16
     - phase tag
   * - 3
     - 31:17
     - status: SC 24:17, SCT 27:25, CRD 29:28, More 30, DNR 31
   * - 4 to 7
     - all
     - zero, 32-byte entries only

A CQ is created with phase 1. The entry written to a slot carries the current
phase, and the phase inverts when the tail wraps from *N* - 1 to 0. SQHD is
the slot after the last entry of that SQ that has been handed to its
destination or completed at dispatch, so it is always past the command's own
slot. Because the host may reuse slots up to SQHD as soon as it sees an entry,
SQHD counts forward from the command's slot, wrapping at the queue size: it
lies between the slot after the command's own and the tail, counted along the
queue without wrapping back past the command. Along one CQ the SQHD values of
one SQ never move backwards in posting order.

Entries may be posted in any order relative to the commands' order in their
SQs (the FTL completes out of order).

Every status that the block sets itself and that is not Success has DNR set,
More 0 and CRD 0. The status of a COMPLETE is copied as given.

Ordering towards the host
~~~~~~~~~~~~~~~~~~~~~~~~~

- A CQ entry's AW is issued only after the write responses of every data
  write of that command have returned.
- An MSI-X message is offered only after the write response of the last CQ
  entry it covers.
- The tag is freed, its generation advances and the SQ's count of outstanding
  commands drops after the entry's write response has returned, never in the
  cycle in which it returns. The free comes three cycles after the B handshake
  on ``m_axi`` at the earliest, or two cycles after the manager port takes the
  response of a CMB CQ, and it can wait longer (see PRP rules).

CQ slot reservation
~~~~~~~~~~~~~~~~~~~

A CQ of *N* entries holds at most *N* - 1 entries that the host has not
consumed. An I/O command is fetched only after a slot of its bound CQ has been
reserved for it, so the completion never waits for room. At every fetch AR,
for every I/O CQ, the entries posted and not consumed plus the commands fetched
(or being fetched) for it and not yet posted is at most *N* - 1. A full CQ
therefore holds back only the SQs bound to it, and a command never holds a
tag while it waits for CQ room.

The admin SQ reserves no slot, because Asynchronous Event Requests held by
firmware would otherwise fill a small admin CQ and stop every later admin
command. The admin SQ has its own tags, so its completions may wait for room in
the admin CQ without holding back any I/O queue. Such an entry waits in the
admin CQ's wait list and is posted after a head doorbell makes room.

The only other entries that wait are those for a PRP-list CQ whose next page
address has not arrived. They wait in order in the CQ's wait list, later
entries for that CQ queue behind them, and they are posted when the address
arrives.

On every CQ the entries take their slots in the order in which their
completions reach the completion engine. An entry that waits therefore holds
back every later completion of its CQ until it has been posted, also when room
or the page address arrives before the later one is posted.

A claim of an I/O SQ reserves up to its batch size in slots of the bound CQ
and takes entries from the SQ at the same time. The batch is the smaller of
the two grants. Slots reserved and not used are given back to the CQ, and
entries claimed and not used are returned to the SQ, so neither is lost.

Sleep on a full CQ
^^^^^^^^^^^^^^^^^^

A claim whose reservation is refused because the CQ has no free slot
(posted and not consumed plus reserved equals *N* - 1) fetches nothing, and
its SQ falls asleep. A sleeping SQ takes no part in arbitration. It keeps its
tail and every entry a tail doorbell made visible, before or during the
sleep, so no doorbell is lost.

Every SQ asleep on a CQ wakes, and takes part in arbitration again, on any of
these:

- a head doorbell of that CQ that is accepted (one that is dropped as invalid
  wakes nothing, and one that frees no slot still wakes)
- an unused reservation on that CQ given back
- Create I/O CQ or Delete I/O CQ of that CQ number
- Create I/O SQ, the deleting mark of Delete I/O SQ and the removal of the
  SQ, for that SQ alone
- a controller reset, which wakes every SQ

A post to the CQ and the arrival of a page address of a PRP-list CQ wake
nothing, because they free no slot. The refusal and the wake events take
effect in the order the CQ handles its requests. A head doorbell handled
after the refused reservation wakes the SQ. A head doorbell handled before it
was already counted in the room that the reservation saw. A sleep has no
status. While an SQ sleeps no fetch is issued for it, and after the wake its
entries are fetched as if its tail doorbell had just been written.

Give-back against Delete and Create
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A claim that is picked before its SQ is marked deleting may still reserve a
slot after the mark and give it back later. Delete I/O SQ completes only after
every claim of the SQ has used or given back its reservation, and a pick of
the SQ after the mark reserves nothing. The give-back therefore always
reaches the CQ before Delete I/O SQ completes, so before a Delete I/O CQ of
that CQ can run. A CQ created again with the same number starts with no
reservation and takes exactly *N* - 1 reservations.

Interrupts
----------

A CQ entry of a CQ with IEN 1 counts on the CQ's vector when its write
response returns. The write response of an entry in host memory returns in
the cycle of its B handshake on ``m_axi``. An entry of a CMB CQ has its
response returned in the cycle the manager port takes the CMB's write
response, which no port shows. For each vector:

- Vector 0, and a vector with coalescing disabled in ``ApbVecCd``, make a
  message due at every entry.
- Every other vector makes a message due when THR + 1 entries have been
  counted, or when the aggregation time ends. The time starts at the first
  counted entry with TIME loaded into the vector's timer. The timer steps down
  every ``ApbTimerPrescale`` clocks (one 100 us tick) and the message is due
  when it reaches 0, so the delay is between TIME - 1 and TIME ticks. Timers
  are checked by a sweep that visits one vector a clock, so a due time can be
  seen up to ``NumVectors`` clocks late (33 clocks in the boot build and 513
  in the enterprise build, under 1% of one tick). TIME 0
  makes every entry due at once. A prescale of 0 stops the timer, and then
  only the count makes messages due.
- When a message becomes due the count and timer restart from zero. Entries
  whose write responses return while a message is due, before the cycle in
  which it is first offered on ``msix``, are covered by it. An entry whose
  write response returns in that cycle or later counts towards the next
  message.
- A due message is offered on ``msix`` when ``cfg_msix_enable_i`` is 1,
  ``cfg_msix_mask_i`` is 0 and the vector's Mask bit is 0. Otherwise its PBA
  bit is set and it is offered when all three allow it. The PBA bit clears
  when the message transfers.
- The message carries the address and data of the table entry at the time
  it is first offered. An offer is never withdrawn, so a mask set while a
  message is offered does not stop that message.

In the enterprise build each vector belongs to the function whose partition
entry holds it. Vector 0 above is vector 0 of each function (physical *V0*),
which serves its admin CQ. THR and TIME come from ``ApbFnCoalesce`` of the
owning function, the enable and mask inputs are that function's bits of
``cfg_msix_enable_i`` and ``cfg_msix_mask_i``, and ``msix_fn_o`` names it.
The functions' vectors share one sweep, so the lateness bound above holds for
all of them.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Outcome
   * - invalid doorbell write
     - write dropped, ``EvtBadDoorbell``
   * - doorbell while CC.EN or CSTS.RDY is 0
     - ignored, no event
   * - BAR0 unmapped address
     - DECERR, no effect
   * - BAR0 FIXED or WRAP burst, boot-build CMB window
     - SLVERR, no effect
   * - AXI error on data, on a data PRP list or on an SGL segment
     - ``DoneXferErr``, the command completes with Data Transfer Error (0h/04h) unless an earlier error of the tag was recorded
   * - PRP or SGL pointer error
     - ``DoneXferErr``, the command completes with the pointer status
   * - AXI error on the queue list read at Create
     - that Create completes with Data Transfer Error (0h/04h)
   * - AXI error on an SQ fetch, a queue page walk or a CQ entry write
     - CSTS.CFS, ``EvtFatalAxi`` for the first one, fatal state
   * - internal CMB queue access outside the CMB
     - ``EvtCmbError``, then as an AXI error of that access
   * - FTL or firmware request with a stale generation
     - dropped (DATA gets ``DoneAborted``), ``EvtStaleGen``
   * - FTL or firmware request with the current generation that breaks the protocol (causes under ``EvtProtocol``), including a request for a tag held by the other source or by the admin engine
     - dropped (DATA gets ``DoneReject``), ``EvtProtocol``, CSTS.CFS, fatal state
   * - FTL response with ``kind`` 3
     - dropped with no ``be_done``, ``EvtProtocol`` with cause 7, CSTS.CFS, fatal state
   * - CC.EN 0 to 1 with unsupported CC values or ASQS or ACQS of 0
     - CSTS.CFS, ``EvtBadEnable``, CSTS.RDY stays 0

In the fatal state no SQ is fetched, no CQ entry is written and no MSI-X
message is offered, until the host clears CC.EN. DATA requests are still
served and COMPLETEs accepted, so the FTL can drain. A completion that is due
in the fatal state, or whose CQ entry write has not started when the state is
entered, is dropped, and the controller reset that follows frees its tag and
clears CSTS.CFS.

Apart from the enable check, the errors above set CSTS.CFS and the fatal
state only while the controller runs, that is while CSTS.RDY is 1 and CC.EN
has not been cleared. An error whose response or request is accepted at the
port before CSTS.RDY reads 1, or after the B of the write that clears CC.EN,
leaves CSTS.CFS and the fatal state alone and queues no ``EvtFatalAxi``. For
one accepted in the last cycles before that B either outcome is allowed. Its
other event is still queued, unless the reset rules drop the request without
events. A ``kind`` 3 response taken on ``be_rsp`` always queues its
``EvtProtocol``, also while a controller reset runs.

``EvtFatalAxi`` is queued once per run. The first AXI error of the three
kinds while the controller runs queues it, also when the fatal state was
already entered for another cause, and further AXI errors queue none until
the controller reset has ended. When several such errors are outstanding
together, the event names one of them with that error's own response, and
which one is free.

In the enterprise build the fatal state, CSTS.CFS and ``EvtFatalAxi`` belong
to one function, and the other functions keep running:

- An AXI error on an SQ fetch, a queue page walk or a CQ entry write, and an
  internal CMB access outside the CMB, stop the function that owns the
  transaction (see Isolation).
- An FTL or firmware protocol violation with the current generation stops
  the function of the command that holds the tag. A request for a tag that
  no command holds (cause 1) and a response of ``kind`` 3 stop the PF.
- An enable that fails its checks sets CSTS.CFS of that function.

The function's posts that wait while it is fatal stay in their wait lists
until its reset drains them. The entries of an SQ fetch that got an AXI
error are dropped and retire as dropped posts (see Function reset), so their
SQ and function counts and CQ slots are given back before the reset waits on
them. "While the controller runs" above means while that function runs (its
CSTS.RDY is 1 and its reset has not started), and ``EvtFatalAxi`` is queued
once per run of each function.

Resets and mode changes
-----------------------

Power-on reset (``rst_ni``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``rst_ni`` is low no port accepts or offers a transfer, and every
register, table valid bit, tag generation (0), APB setting and MSI-X table
entry returns to its reset value. Transactions on either AXI port that were
outstanding when ``rst_ni`` fell are lost, so the host side must be reset at
the same time.

The internal reset ends on the second clock edge after ``rst_ni`` rises. A
transfer offered in the first cycle after ``rst_ni`` rises waits until then.
From then on:

- BAR0 answers with reset values. CSTS is 0. A doorbell is ignored. A write
  of CC.EN = 1 is taken, but CSTS.RDY is set only after the two handshakes
  below have finished.
- ``CtlFlushAll`` is offered on ``be_ctl`` and a whole-block reset event
  waits on APB. ``ApbRstStatus`` bits 0 and 1 and ``ApbIrqStatus`` bit 3
  have reset value 1, so firmware sees the event in the first APB read.
- Until the ACK of that flush-all has arrived and firmware has written
  ``ApbRstAck``, every FTL and firmware DATA request is taken and answered
  with ``DoneAborted``, and every COMPLETE is taken and dropped, without
  events. The ACK itself is taken.
- ``be_cmd`` offers nothing until CSTS.RDY is 1.

In the enterprise build this start covers every function: no function's
CSTS.RDY is set before both handshakes have finished, and an FLR that starts
meanwhile runs its steps after them (see Function reset).

Controller reset (CC.EN 1 to 0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This whole-block reset is the controller reset of the boot build. In the
enterprise build a CC.EN clear runs a function reset instead (see Function
reset). A write that clears CC.EN, with or without the fatal state, starts
the controller reset. The steps are visible in this order:

1. Fetching, posting and MSI-X stop. No fetch AR, CQ entry AW or MSI-X offer
   starts later than 16 cycles after the B of the clearing write. Offers
   already made on any port stay until taken. Doorbells are ignored from the
   clearing write on.
2. DATA requests, or the parts of them not yet issued to AXI, and those that
   arrive now, end with ``DoneAborted``. AXI transactions already issued finish
   (W beats of an issued AW are still sent), and their data is dropped. No AR
   or AW starts after ``CtlFlushAll`` is offered.
3. Commands not yet offered on ``be_cmd`` are dropped with no CQ entry. An
   offer already on ``be_cmd`` stays until the FTL takes it. Then
   ``CtlFlushAll`` is offered on ``be_ctl``, covering every command the FTL has
   accepted. Firmware gets a reset event (``ApbRstStatus`` bit 0 and
   ``ApbIrqStatus`` bit 3). From the clearing write until step 5, COMPLETEs
   are dropped and DATA requests end with ``DoneAborted``, without events.
   ``CtlFlushAll`` can wait for the FTL to take the ``be_done`` of DATA
   requests accepted before the clearing write, so the FTL must keep taking
   ``be_done`` while it waits for ``CtlFlushAll``.
4. After the ACK and ``ApbRstAck``, and once every ``be_done`` of a DATA
   request accepted on ``be_rsp`` before the ACK has been taken, every
   per-queue, per-tag and per-vector table returns to its reset state:
   queues, tags, the mailbox, aggregation counts and timers, and the PBA.
   Every tag generation advances by one. The Number of Queues allocation
   returns to the build maximum.
5. CSTS.RDY, CSTS.CFS and CSTS.SHST clear together.

An FTL that holds ``be_done_ready_i`` low therefore holds the controller reset
before step 4. For a firmware DATA request, the entry in the DATA done queue
counts as its ``be_done``. Because no ``be_done`` from before the reset is left
when the generations advance, none of them can match a later generation of
its tag.

CC, AQA, ASQ, ACQ, CMBMSC, the MSI-X table, the APB settings, the event queue
and the firmware DATA done queue keep their contents. BAR0 registers can be
read and written throughout. A CC.EN = 1 written before step 5 is kept and
the enable runs after step 5. After step 5 a doorbell is ignored, and a stale
FTL or firmware request is dropped with ``EvtStaleGen``.

Ports during and after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The middle column is the controller reset of the boot build. During a
function reset the ports carry the other functions' traffic as usual, and
the traffic of the function in reset follows Function reset.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Port
     - ``rst_ni`` low
     - controller reset running
     - first cycle after it ends
   * - ``s_axi``
     - no ready, no response
     - registers, tables and CMB work, doorbells ignored
     - reset values (``rst_ni``) or kept values, CSTS.RDY 0, doorbells ignored
   * - ``m_axi``
     - no valid, no ready
     - issued transactions finish, nothing new after flush-all
     - no traffic until the enable and a doorbell
   * - ``msix``
     - no valid
     - an offered message stays, nothing new
     - nothing until the enable and a CQ entry
   * - ``be_cmd``
     - no valid
     - an offered command stays, nothing new
     - nothing until CSTS.RDY is 1 and a command is fetched
   * - ``be_rsp``
     - no ready
     - taken, DATA ends ``DoneAborted``, COMPLETE dropped, ACK taken
     - after ``rst_ni``, as while running until both handshakes end. After a controller reset, checked normally (stale generations dropped)
   * - ``be_done``
     - no valid
     - works, and step 4 waits for it
     - works
   * - ``be_ctl``
     - no valid
     - flush-all offered after the ``be_cmd`` offer is taken
     - flush-all offered (after ``rst_ni``), otherwise idle
   * - ``be_buf``
     - no ready, no response
     - works, contents kept
     - works, contents kept (undefined after ``rst_ni``)
   * - APB
     - no ``pready``
     - works, reset event raised
     - works, reset event raised after ``rst_ni``

Enable (CC.EN 0 to 1)
~~~~~~~~~~~~~~~~~~~~~

The enable checks and the admin queue creation are described with CC. The
first doorbell accepted is one whose write is applied after CSTS.RDY reads 1.

Shutdown
~~~~~~~~

A write that changes CC.SHN from 00b while CSTS.RDY is 1 starts a shutdown
and sets CSTS.SHST to 01b. In the enterprise build each function shuts down
alone, with its own CC and CSTS. Only its own SQs, commands and SQ reads count
below, its shutdown message carries ``fn``, the ACK with that ``ack_fn`` sets
its SHST, and several functions may shut down at once. Later SHN writes are ignored until the next
controller reset, and a SHN write while CSTS.RDY is 0 sets SHST to 10b at
once. CSTS.ST is always 0.

- Normal (01b): fetching stops, commands already fetched are still
  dispatched, and every command dispatched to the FTL or the admin engine
  completes as usual. Mailbox commands (Asynchronous Event Requests among
  them) and entries waiting for a PRP-list CQ page are not waited for. A
  command counts as complete when the write response of its CQ entry has
  returned. Then ``CtlShutdown`` is offered, and its ACK sets SHST to 10b.
  After a fatal error no CQ entry is written, so ``CtlShutdown`` then does
  not wait for commands.
- Abrupt (10b): fetching stops and ``CtlShutdownAbrupt`` is offered at once.
  Its ACK sets SHST to 10b.

Fetching has stopped when no SQ read AR can be offered on the host memory
port any more and every SQ read already taken by that port has returned its
last beat. Either shutdown message is offered only after that point, so no
SQ read AR is offered from the cycle the message is first offered until the
next controller reset. An abrupt shutdown waits for nothing else, and commands
fetched before it may still be dispatched after the message.

Completions, MSI-X messages, doorbells and DATA requests keep working during
and after a shutdown. Fetching resumes only after a controller reset and a
new enable.

Functions (enterprise build)
----------------------------

The enterprise build is a PCIe device with one physical function (PF,
function 0) and ``NumFunctions`` - 1 virtual functions (VFs), as the PCI
Express Base Specification describes in its chapter Single Root I/O
Virtualization and Sharing. Each function is an NVMe controller of its own.
It owns:

- its BAR0 registers, doorbells, MSI-X table and PBA (see BAR0)
- its admin queue pair and I/O queues, numbered from 0 as its host sees them
- its Number of Queues allocation, arbitration and coalescing settings,
  fatal state and shutdown
- its admin tags (``AdminTagsPerFn``) and an in-flight limit of I/O commands
- its bits of ``cfg_msix_enable_i``, ``cfg_msix_mask_i``, ``cfg_flr_i`` and
  ``cfg_flr_done_o``.

The endpoint decodes BARs and configuration space and names the function of
every BAR0 access. The block names the owning function on every manager
transaction, MSI-X message, ``be_cmd`` command, ``be_ctl`` message, mailbox
command and event. The CMB belongs to the PF. One namespace format table
serves the commands of every function, because an NSID names a namespace of
the NVM subsystem. The block resolves the format of any NSID, and the FTL
answers a command for a namespace that is not attached to its function
(``be_cmd.fn``). ``ApbTimerPrescale``, ``ApbNvmSets`` and ``ApbVecCd`` are
shared as well, and ``ApbVecCd`` names physical vectors.

Firmware owns Identify, including the Primary Controller Capabilities and
the Secondary Controller List. A Virtualization Management command reaches
it through the mailbox like any other admin command, and firmware applies it
by committing the partition entries of functions that are disabled.

The boot build has one controller and none of this section. It ignores
``s_axi_awuser_i``, ``s_axi_aruser_i`` and ``cfg_flr_i``, and drives
``m_axi_awuser_o``, ``m_axi_aruser_o``, ``msix_fn_o`` and ``cfg_flr_done_o``
with 0.

We specify SR-IOV ahead of its RTL. The present enterprise RTL has one
function.

Partition
~~~~~~~~~

The ``NumQueues`` physical queue pairs, the ``NumVectors`` vectors and the
I/O tags (``NumTags`` - ``NumAdminTags``, which is 1,792, or 1,984 in the
layout run) are shared out by a partition table with one entry per function.
The entry of a function holds:

- *Q0* and *NQ*, its first physical queue pair and number of queue pairs.
  Its queue *y* is physical pair *Q0* + *y*, and its queue 0 is its admin
  pair, so it has at most *NQ* - 1 I/O queue pairs.
- *V0* and *NV*, its first physical vector and number of vectors. Its vector
  *v* is physical vector *V0* + *v*.
- *L*, its in-flight limit, the most I/O commands it may have in flight.

An entry is empty when *NQ*, *NV* and *L* are all 0, and nonempty otherwise.
After ``rst_ni`` the PF's entry is *Q0* 0, *NQ* ``NumQueues``, *V0* 0, *NV*
``NumVectors`` and *L* all I/O tags, and the entry of every VF is 0. A block
that carries only PF traffic therefore behaves as one controller, except that
the PF's admin SQ has fewer admin tags (see Builds).

Firmware writes an entry by staging it in ``ApbPartQueues``,
``ApbPartVectors`` and ``ApbPartLimit`` and writing the function number to
``ApbPartCommit``. The commit is refused with ``pslverr`` 1, and no entry
changes, when:

1. the function number is ``NumFunctions`` or above
2. the function is enabled (its CC.EN or CSTS.RDY is 1) or in reset (from the
   start of a function reset or FLR until its CSTS.RDY clears in step 5)
3. the staged entry is nonempty and has *NQ* < 2, *NV* = 0 or *L* = 0
4. the staged entry is nonempty and *Q0* + *NQ* > ``NumQueues`` or *V0* +
   *NV* > ``NumVectors``
5. the staged entry is nonempty and its queue pairs overlap those of the
   nonempty entry of another function, or its vectors overlap that entry's
   vectors
6. the in-flight limits of all functions, with the staged *L* in place of the
   function's own, add up to more than the I/O tags.

An accepted commit replaces the entry, which reads back at once at
``ApbPartEntry``. The commit then starts the vector initializer over the new
vector range, one vector a cycle (none for an empty entry). For each vector
it sets the Mask bit, zeroes the message address and data, clears the PBA
bit and clears the coalescing-disable bit of ``ApbVecCd``, so a function
never inherits another's interrupt settings. While it runs, status bit 2 of the function is
1, and a CC.EN = 1 written to the function is kept while its enable waits
for the initializer to end. A commit written while the initializer runs is
held with ``pready`` low until the initializer has ended, and its checks are
made then.

Because an entry changes only while its function is disabled and entries
never overlap, every translation is the function's base plus its own index,
checked against the count:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Function's number
     - Physical
     - When it is not below the count
   * - queue *y* of a doorbell
     - pair *Q0* + *y*
     - *y* >= *NQ*: ``EvtBadDoorbell`` cause 0 (see Doorbells)
   * - QID and CQID of a Create or Delete
     - pair *Q0* + QID
     - QID or CQID above the function's allocation, which is below *NQ*: Invalid Queue Identifier, as the command's checks give
   * - IV of Create I/O CQ
     - vector *V0* + IV
     - IV >= *NV*: Invalid Interrupt Vector (1h/08h)
   * - vector *v* of an MSI-X table entry or PBA bit
     - vector *V0* + *v*
     - *v* >= *NV*: reads 0, writes dropped, OKAY
   * - admin pair and its vector 0 at enable
     - pair *Q0*, vector *V0*
     - empty entry: CSTS.CFS and ``EvtBadEnable`` bit 5

Queue contexts keep their function and own QID, and the tracker keeps the
function of each command, so the SQID of a CQ entry, ``be_cmd.sqid`` and the
queue number of ``EvtBadDoorbell`` are the function's own numbers, and no
later step translates again. An SQ can only be bound to a CQ of its own
function, so a command never completes on another function's CQ.

Firmware gives a function its entry before its host enables it. Because the
PF owns every resource after ``rst_ni``, firmware shrinks the PF's entry
while the PF is disabled before it gives resources to a VF.

Per-function settings
~~~~~~~~~~~~~~~~~~~~~

Each function's CC applies to its own queues and commands:

- MPS: a DATA request uses the page size of its command's function for every
  PRP and list rule, and a queue page walk uses that of its queue's function,
  so functions with 4 KiB and 64 KiB pages run side by side.
- IOSQES and IOCQES: each Create takes the entry size from its own
  function's CC into the queue.
- AMS: arbitration among the function's own SQs (see Arbitration and fetch).
- SHN: shutdown of the function alone (see Shutdown).

Number of Queues (Feature 07h), with its Command Sequence Error, is kept per
function. Arbitration (Set Features 01h) and coalescing (08h) settings are
per function in ``ApbFnArb`` and ``ApbFnCoalesce``. Per-vector coalescing
disable (09h) stays per physical vector in ``ApbVecCd``.

Admin tags and in-flight limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The admin SQ of function *f* claims only its own admin tags, 8 *f* to 8 *f*
+ 7, so Asynchronous Event Requests held by firmware in one function never
stop another's admin commands. Firmware reports an AERL of at most 6 in each
function's Identify Controller, so one admin tag of the function is always
left for its other admin commands.

The in-flight count of a function counts its I/O commands from their claim
to the write response of their CQ entry, or to their dropped post, like the
outstanding count of an SQ. A claim of an I/O SQ takes at most *L* less the
count of its function. Because the limits add up to at most the I/O tags, a
function below its limit always finds a free I/O tag. A function at its
limit still takes part in arbitration with its admin SQ, so its admin
commands (an Abort or a Delete, for example) are still fetched.

Isolation
~~~~~~~~~

Every transaction on the manager port carries in ``m_axi_awuser_o`` or
``m_axi_aruser_o`` the function that owns it:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Transaction
     - Function
   * - SQ fetch, queue page walk read of an SQ
     - the SQ's
   * - CQ entry write, queue page walk read of a CQ
     - the CQ's
   * - data read and write, metadata run, data PRP list and SGL segment read
     - the command's
   * - queue list walk of a Create
     - the Create's

``msix_fn_o`` carries the function that owns the vector. Only accesses of
the PF reach the CMB. A VF address inside the CMB host range goes to the
manager port.

A fatal error stops only the function it belongs to (see Errors).

Function reset
~~~~~~~~~~~~~~

In the enterprise build a write that clears CC.EN of a function, with or
without its fatal state, and an FLR reset that function alone, while the
other functions keep running. The PF's reset is a function reset like any
other. The whole-block reset under Controller reset runs in the enterprise
build only as the start after ``rst_ni``. The boot build keeps it for every
CC.EN clear.

An FLR of *f* starts when ``cfg_flr_i[f]`` reads 1 in a cycle after a cycle
in which it read 0. A 1 in the first cycle after the internal reset ends
counts as such a rise. The start of a function reset is the B of the
clearing write, or the first cycle of the FLR. The steps for function *f*:

1. Stop. *f* is marked stopping. Doorbells of *f* are ignored from the start
   on, without events. No fetch AR, page walk AR, CQ entry AW or MSI-X offer
   of *f*, and no first offer of a command of *f* on ``be_cmd``, starts later
   than 16 cycles after the start. Offers already made stay until taken. The
   mark takes effect in the SQ pipeline's order, so a claim ordered after it
   fetches nothing. Each item of *f* then goes as the table below says.
2. Flush. When no command of *f* is offered on ``be_cmd`` any more (an offer
   in progress has been taken), ``CtlFlushFn`` with ``fn`` *f* is offered on
   ``be_ctl``, covering every command of *f* the FTL has accepted. Firmware
   gets a reset event of *f* (``ApbRstStatus`` and ``ApbIrqStatus`` bit 3).
   The FTL must keep taking ``be_done`` and answering for other functions
   while it works on the flush. No data, metadata, PRP list or SGL segment
   AR or AW of *f* starts after ``CtlFlushFn`` is offered.
3. Wait. The reset waits for the ACK of the flush, for ``ApbRstAck``, for the
   in-flight count of *f* to reach 0, for every admin tag of *f* to be free,
   and for every page walk read of the queues of *f* to return.
4. Clear. A ranged initializer returns the state of *f* to reset values, one
   entry a cycle: its queue contexts, pending and sleep bits, CQ slot
   reservations, wait lists, class counters and round-robin pointers, the
   aggregation counts, timers and PBA bits of its vectors, its Number of
   Queues allocation and "queue created" condition, and its shutdown state.
   Tags need no pass, because each tag of *f* was freed at its dropped post
   and its generation advanced then.
5. End. CSTS.RDY, CSTS.CFS and CSTS.SHST of *f* clear together. After a CC.EN
   clear, CC, AQA, ASQ, ACQ and the MSI-X table of *f* keep their values. After
   an FLR they return to reset values, so every vector of *f* is masked, and
   then ``cfg_flr_done_o[f]`` pulses for one cycle. The partition entry is
   kept in both cases.

A post is *dropped* when it writes no CQ entry and counts on no vector, but
still retires: its tag is freed and its generation advances, and the
outstanding count of its SQ, the in-flight count of its function and its CQ
slot are given back. From the start to step 5 the items of *f* go as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item of *f*
     - Outcome
   * - entry of an SQ not yet claimed
     - never fetched
   * - command fetched and still in the reorder buffer
     - completes at release with Command Aborted due to SQ Deletion, and its post is dropped
   * - command queued for ``be_cmd`` and not yet offered
     - dropped at the head of the queue, never offered, post dropped
   * - command the FTL accepted
     - the FTL completes it after ``CtlFlushFn`` (any status), post dropped
   * - DATA request not yet issued to AXI, waiting for a PI pass, or accepted after the start
     - ends with ``DoneAborted``, without an event
   * - DATA request partly issued, or in a PI pass
     - issued AXI transactions finish (W beats of an issued AW are still sent) and their data is dropped, a pass stops at a line boundary, and the request ends with ``DoneAborted`` once its issued accesses have finished
   * - COMPLETE of a command of *f*
     - taken, post dropped once every DATA request of the tag has ended
   * - post without an AW yet
     - dropped
   * - post whose AW was issued
     - the entry is written and retires at its write response, with no MSI-X message
   * - post waiting in a CQ wait list (admin CQ without room, PRP-list CQ without its page address, or held by the fatal state)
     - retired as a dropped post by the drain of its CQ (see Queue protocol rules)
   * - admin command queued for the admin engine
     - completed without effect, post dropped
   * - admin command that the admin engine runs
     - runs to its end (a Create finishes its list walk), post dropped. A Delete I/O SQ that waits for its flush and outstanding count ends when both are done, post dropped.
   * - admin command in the mailbox or held by firmware
     - firmware completes it (any status) before it writes ``ApbRstAck``. Its DATA requests end with ``DoneAborted`` and its post is dropped.
   * - MSI-X message due, or pending in the PBA
     - never offered. The PBA bits clear in step 4.
   * - shutdown of *f* in progress
     - ends. A shutdown message not yet offered is never offered, and the ACK of one already offered is taken and ignored.
   * - BAR0 access of *f*
     - served as while running, doorbells ignored. A CC.EN = 1 written before step 5 is kept and the enable runs after step 5, except after an FLR, whose step 5 returns CC to reset values.

Several functions can be in reset at once, each from its own start, and the
stop of each takes effect at once. Steps 2 and 4 run for one function at a
time, in the order of the starts, and starts in the same cycle are taken in
rising function number. The reset event of the next function is raised, and
its ``CtlFlushFn`` offered, after ``ApbRstAck`` of the one before, so one reset
event at a time waits. Its step 4 follows the step 4 of the one before. The
whole-block reset event after ``rst_ni`` comes before every function reset in
this order.

An FLR of *f* that starts while a reset of *f* runs joins that reset. No
second reset event is raised, and step 5 then does what an FLR does and
pulses ``cfg_flr_done_o[f]``. A CC.EN clear of *f* during its FLR changes CC
and nothing else.

When VF Enable is cleared, the endpoint raises ``cfg_flr_i`` of every VF,
whether or not the VF was enabled, and every step runs for each of them. The
PF is not touched. A reset of the PF does not touch the VFs, though an FLR
of the PF clears VF Enable in the endpoint, which then raises the FLRs of the
VFs.

The ports carry the other functions' traffic throughout. While ``rst_ni`` is
low, and during the start after it, the rules under Power-on reset apply to
every function.

Queue protocol rules
--------------------

The model check of the queue protocol (``make model``, described in
``doc/model.rst``) settled these rules, which hold at the ports:

- Delete I/O SQ completes only after the FTL's ACK of its flush-SQ and after
  every command taken from that SQ, including one whose CQ slot is being
  reserved, has had its CQ entry written. A claim on an SQ that is being
  deleted fetches nothing.
- On flush-SQ the FTL sends a COMPLETE for each command of that SQ that it
  holds, and then the ACK. A command of that SQ that reaches the FTL after
  the flush is handled normally.
- A DATA request counts as done when its ``be_done`` has been accepted. The
  CQ entry of a command follows the last ``be_done`` of its DATA requests.
  The free of its tag, and so its reuse on ``be_cmd``, follows the
  ``be_done`` of every DATA request that named the tag before the free, a
  stale one included. This holds across a controller
  reset too, because its step 4 follows every ``be_done`` of the commands
  from before it.
- The SQ head of an entry is read when the entry takes its CQ slot, in the
  order of the CQ's slots, so for one SQ the SQ head never moves backwards
  along a CQ.
- A refused reservation puts its SQ to sleep, and head doorbells and unused
  reservations given back wake every SQ of the CQ, in the CQ's order (see
  Sleep on a full CQ).
- A PRP-list CQ drops the pointer of a page when its tail leaves the page
  and reads the pointer of the next page when the tail enters a page. At
  wrap the first list entry is read again.

A second model runs two functions, one of which resets while the other runs.
It settled these rules of the function reset in the enterprise build:

- The stopping mark is set in the cycle the reset starts. From that cycle
  BAR0 ignores the function's doorbells, and the stop operation enters the SQ
  pipeline behind every doorbell of the function taken before the mark. No SQ
  of the function is picked after the mark, and a claim that reaches the SQ
  pipeline after the stop operation gets nothing and gives its CQ slot
  reservation back. A claim ordered before it fetches its batch, whose
  commands are then dropped at release.
- A command of the function released after the mark, admin commands
  included, completes at release with Command Aborted due to SQ Deletion and
  is dropped. None reaches ``be_cmd``, the mailbox or the admin engine.
- From the mark no post, CQ entry AW or interrupt request of the function is
  issued. A slot taken before the mark is left unwritten, and an entry whose
  write response returns after the mark requests no interrupt. An MSI-X
  offer already made stays.
- At the mark one drain operation per CQ of the function enters the CQ
  pipeline, behind the refusals before it, and retires every waiting post of
  that function as a dropped post: entries of its admin CQ waiting for room,
  entries of a PRP-list CQ waiting for a page address, and posts held by the
  fatal state. A post of the function that reaches the CQ after the drain is
  dropped at once.
- Step 2 starts only after the stop operation has passed the SQ pipeline and
  the FTL has taken every command of the function offered on ``be_cmd``, so
  ``CtlFlushFn`` never overtakes a command of its function.
- Step 3 also waits for the drain result of every CQ of the function. Its
  wait for the in-flight count and for the admin tags together covers every
  command of the function from its claim to its CQ entry write response or
  dropped post, admin commands included.
- Step 4 runs one function at a time in the order of the starts. A later
  reset whose step 3 has ended waits for the one before.
- A Delete I/O SQ waiting in its SQ context completes on whichever event
  leaves both its flush-SQ ACK seen and its outstanding count at zero: the
  ACK, a retire operation, a refused reservation or a claim that gets
  nothing. A Delete that waits when its function's reset starts completes as
  usual, and its completion is a dropped post. The admin engine completes a
  queued command of a stopping function without effect.

``doc/model.rst`` lists what the two-function model leaves out (DATA
requests, Abort, AXI errors, shutdown, the partition and the function pick
among them).

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - tail doorbell and a batch claim on one SQ
     - They are ordered in the SQ's pipeline. A claim after the doorbell sees the new tail. A claim before it may find the SQ empty, and the doorbell makes the SQ eligible again. Either way every entry is fetched once, and the batch boundaries are free.
   * - head doorbell and a post on one CQ
     - They are ordered in the CQ's pipeline. The doorbell is checked against the tail posted before it, so a head that names an entry posted after it fails with cause 2. Room for a post and wake-ups of waiting entries follow the same order, so no wake-up is lost.
   * - Abort and completion of its target
     - If the COMPLETE reaches the tracker first, the Abort finds nothing. Otherwise ``CtlAbort`` may reach the FTL after it completed the command. The FTL ignores an abort for a tag and generation it no longer holds. The target gets exactly one CQ entry either way.
   * - Delete I/O SQ and fetch of that SQ
     - Claims ordered after the deleting mark get nothing. Commands claimed before it that have not left the reorder buffer complete with Command Aborted due to SQ Deletion, which includes every command whose entry data returns after ``CtlFlushSq`` is offered. Commands already queued for ``be_cmd`` reach the FTL and complete with the FTL's status. The Delete's CQ entry is written after the entries of every command fetched from the SQ.
   * - refused reservation and a head doorbell or give-back on one CQ
     - They are ordered in the CQ's pipeline. A doorbell or give-back after the refusal wakes the SQ, and one before it was counted in the refused room. The SQ's entries are fetched once either way.
   * - Delete I/O SQ, then Delete I/O CQ and Create I/O CQ of its CQ, while a claim of the SQ gives back its reservation
     - Delete I/O SQ completes after the give-back has reached the CQ, and the commands run one at a time, so the give-back never reaches the new CQ. All three complete with Success and the new CQ takes *N* - 1 entries, in both builds.
   * - MSI-X table write and a message on that vector
     - A message first offered after the write's B carries the new value. A message offered before the B may carry either value. A Mask set by a write whose B has returned holds every message not yet offered.
   * - two DATA requests on one buffer line
     - different dwords both take effect, the same bytes are in a free order
   * - CMB write, then a doorbell
     - BAR0 writes are applied in order, so an SQ entry written to the CMB before a tail doorbell (in the same or an earlier burst) is the entry that is fetched
   * - doorbell and Create or Delete of its queue
     - a doorbell applied before the Create's completion, or after the Delete's, finds no queue (cause 0)
   * - CC.EN cleared and a doorbell in the same burst
     - the doorbell is ignored
   * - two admin commands on one queue or feature
     - the admin engine runs them one at a time in SQ order, in both builds. A Delete I/O SQ that waits holds back every later admin command until it completes.
   * - ``ApbNsFmt`` write and the release of a command of that NSID
     - the command takes the old or the new entry, the order is free, and ``be_cmd.fmt`` names the one its DATA requests get. A command whose SQ tail doorbell is written after the APB write has completed takes the new entry.
   * - two DATA requests of one command with PI passes
     - a command's direction fixes its lane, so they meet only in one lane. They are checked one after another, and each ends with its own outcome. If both fail, the command completes with the status of the one whose ``be_done`` comes first.
   * - a PI pass and ``be_buf`` or another DATA request on the same bytes
     - the order is free. The FTL must not touch a request's buffer bytes between its DATA request and its ``be_done``.
   * - a doorbell of a function and the start of that function's reset
     - BAR0 order decides. A doorbell applied before the clearing CC write, or accepted before the first cycle of an FLR, takes effect, and commands it makes visible may be claimed before the mark and are then dropped at release. A later one is ignored without an event. No command of the function reaches the FTL after its ``CtlFlushFn``.
   * - a CQ entry write of a function and the start of its reset
     - an entry whose AW starts within 16 cycles of the start may be written, and one that has not started by then is never written. Either way its post retires exactly once, and no MSI-X message of the function is offered for it.
   * - resets of two functions at once
     - each stops at its own start. Reset events, ``CtlFlushFn`` messages and step 4 follow the order of the starts, and starts in one cycle go in rising function number. Commands of other functions are not touched.
   * - a Delete I/O SQ that waits while its function resets
     - its ``CtlFlushSq`` is still offered if it was queued, and the Delete ends when the ACK has come and the SQ's count is 0, with its post dropped. Step 3 waits for it, because its tag is an admin tag of the function.
   * - ``CtlFlushSq`` and ``CtlFlushFn`` of one function
     - the order on ``be_ctl`` is free. The FTL answers each and completes every command once, under whichever message reaches it first. The reset waits for the flush ACK and, through the Delete's tag, for the flush-SQ ACK.
   * - partition commit of a function and CC.EN = 1 on that function
     - a commit whose APB access starts after the B of the enabling write is refused. A commit whose ``pready`` comes before the AW handshake of that write is accepted, and the enable waits for its vector initializer and checks the new entry. In between either outcome is allowed, and in both the enable checks a committed entry whose initializer has ended.
   * - partition commit of a function and its reset
     - refused from the start of the reset until its CSTS.RDY clears
   * - an FLR of a function during a CC.EN clear reset of the same function
     - the FLR joins the running reset (see Function reset) and ``cfg_flr_done_o`` pulses once at its end
   * - a CC.EN clear of a function during its FLR
     - CC takes the write, and step 5 of the FLR returns CC to its reset value. No second reset runs.
   * - CC.EN = 1 written during a reset of its function
     - kept, and the enable runs after step 5, except during an FLR

Resource and reset rules
------------------------

- A flush-all covers every command the FTL accepted on ``be_cmd`` before it.
  Commands not yet offered are dropped inside the block, and an offer in
  progress is completed before the flush-all is sent.
- After every ``rst_ni`` release the block sends flush-all to the FTL and a
  reset event to firmware, and drops their requests until both have
  answered. CSTS.RDY cannot be set before that. Generations start at 0,
  which is safe only because of this handshake.
- Normal shutdown waits only for commands dispatched to the FTL and to the
  admin engine. Mailbox commands and entries waiting for a PRP-list CQ page
  are dropped at the next controller reset.
- A CQ slot is reserved for every I/O command when it is claimed, and the
  admin SQ has its own tags (``NumAdminTags``, 8 for each function in the
  enterprise build), so a full CQ holds back only its own SQs and I/O load
  never starves admin commands of tags.
- In the enterprise build a function below its in-flight limit always finds
  a free I/O tag, and its admin SQ never waits for another function's admin
  commands.
- An SGL walk follows at most 8 Segment or Last Segment descriptors in a row
  that add no data bytes, and the next one fails the DATA request with
  Invalid SGL Segment Descriptor. The walk state is then released.

Targets
-------

These are the requirements' figures. The performance rows of ``make test``
and ``make test-release`` measure them, and the README gives each figure with
its row.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Figure
     - Measured as
     - Target
   * - idle doorbell latency
     - from the accepted W beat of an SQ tail doorbell to ``m_axi_arvalid_o`` of the first fetch, controller idle
     - at most 20 cycles
   * - idle completion latency
     - from the accepted COMPLETE on ``be_rsp`` (no DATA open) to ``m_axi_awvalid_o`` of its CQ entry, controller idle
     - at most 24 cycles
   * - 4 KiB random reads
     - 64 queues at depth 64, backend answering at once, 533 cycles of host read latency, 20,000 commands
     - at most 170 cycles per completed command on average
   * - 128 KiB sequential writes
     - data described by PRP lists, R beats taken per cycle on the host read port, 533 cycles of host read latency and an FTL answering at once, as for 4 KiB random reads, with DATA requests of 4 KiB and of 16 KiB in offset order
     - at least 90%
   * - weighted round robin
     - share of fetched commands of each weighted class under saturation
     - within 3% of the configured share
   * - 4 KiB random reads with PI
     - as 4 KiB random reads, on a 4096+8 namespace of PI type 1 with separate metadata, PRACT clear and PRCHK 111b (enterprise)
     - at most 170 cycles per completed command on average
   * - 128 KiB sequential writes with PI
     - as 128 KiB sequential writes, on a 512+8 extended namespace of PI type 1, PRACT clear and PRCHK 111b (enterprise)
     - at least 90%
   * - 4 KiB random reads on functions
     - as 4 KiB random reads, over 8 functions of 8 queues each (enterprise)
     - at most 170 cycles per completed command on average
   * - weighted round robin inside a function
     - as weighted round robin, in one function while the other functions saturate (enterprise)
     - within 3% of the configured share
   * - shares of functions
     - share of fetched commands of each function, functions saturating with equal queue depths and batch sizes (enterprise)
     - within 3% of an equal share
   * - function reset under load
     - a CC.EN clear or an FLR of one function with 1,000 commands in flight across functions (enterprise)
     - every command of the other functions completed correctly, each exactly once

The idle latency targets hold for commands without metadata, and on a VF as
on the PF. The rows of functions have not been measured.
