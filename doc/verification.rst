Top-level verification
======================

The top-level testbench (``tb_hn_top``) drives ``hn_top`` from behavioral
models of every device around it and checks each transfer against a
transaction-level reference model. The model and the tests are written from
the interface specification alone. Where the design and the specification
disagree, the specification decides, and the case goes to the failure list
with its test and seed.

The testbench is plain SystemVerilog classes, tasks and processes. It runs in
the simulator with assertions on and in Verilator, which measures coverage, so
it avoids the sequence operators ``or``, ``within`` and ``[->N]`` and keeps
``randomize()`` out of the per-beat loops. All stimulus comes from
``$urandom`` under the seed of the run.

The FTL, firmware and host memory models are clocked processes that step
explicit records: commands and DATA requests by tag and generation, mailbox
commands, and bursts by AXI ID. Every latency is drawn as a due cycle, and no
model forks a process that carries local variables, so both simulators run the
same model.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - host driver (``tb_hn_host.svh``)
     - BAR0 accesses through the AXI4 subordinate, enable and reset, admin and
       I/O queues of random size and placement, SQ entries of 64 or 128 bytes,
       PRP1, PRP2 and PRP lists that chain across list pages, tail doorbells in
       batches, CQ consumption by phase with head doorbells, MSI-X table setup
   * - host memory (``tb_hn_host_mem``)
     - AXI4 manager model, 256-bit, 8-bit IDs, sparse memory in 32-byte lines,
       scattered page allocator above and below 4 GiB, random read and B
       latency (``+RD_LAT_MIN``, ``+RD_LAT_MAX``), reordered and interleaved
       returns by ID, back-pressure on every channel (``+MEM_STALL``, or per
       channel with ``ar_stall`` and the like), answers youngest first
       (``youngest_first``), SLVERR or DECERR injection by line
       (``err_resp``), reads held back by ID or start address range and write
       responses by ID range until the test releases them (``hold_id_lo``,
       ``hold_addr_lo`` and ``hold_b_id_lo`` with their upper bounds), the
       write response of each CQ entry held until a cycle the test gives it
       by SQID and CID (``hold_cq_b``, ``cq_b_release_at``), and the address
       guard
   * - FTL model (``tb_hn_ftl``)
     - takes ``be_cmd`` with back-pressure, splits each command into DATA
       requests of random size in random order with at most four open (of
       one size in offset order when it answers at once), fills
       the buffer with the LBA pattern before a read's DATA and reads it back
       after a write's ``DoneOk``, completes out of order after random latency,
       answers abort, flush SQ, flush-all and shutdown with the ACK behind its
       earlier responses, and queues a response built by a test
       (``inject_rsp``), whose ``be_done`` it then expects (``expect_done``).
       A command marked ``ftl_manual`` waits for the test, which sends its
       DATA requests through the model (``run_piece``) and its COMPLETE
       (``manual_complete``), at once or in a given cycle
       (``complete_at_cycle``). The cycle each COMPLETE was taken is kept by
       tag (``complete_taken``).
       One clocked block steps the command records (start latency, issue,
       drain, tail latency, hold) and the DATA request records (buffer slot,
       fill, ``be_done``, check).
   * - firmware model (``tb_hn_fw``)
     - APB mailbox service (Identify with a 4 KiB transfer in two DATA requests,
       Set Features 01h, 08h and 09h into the settings registers, AERs held),
       reset event acknowledge, event queue reads. A clocked state machine
       issues each step's APB accesses as one batch to a clocked APB driver.
   * - coverage collector (``tb_hn_cover``)
     - samples the cover points below as covergroups at the ports
   * - MSI-X capture (``tb_hn_msix``)
     - records every message with its cycle and checks it against the table
       and the rules. An entry of a CMB CQ with IEN 1 is known to it only
       from the cycle its COMPLETE was taken on ``be_rsp``, and a message
       with no host entry before it may cover one such entry.
   * - interrupt monitor (``tb_hn_tests_periph.svh``)
     - records the cycle of every CQ entry's OKAY write response by vector and
       the first cycle of every MSI-X offer, for the interrupt tests' windows
   * - reference model (``tb_ref`` in ``tb_hn_pkg``)
     - predicts the status, DW0 and DW1 of every command, the data each
       command moves, and the queue and allocation state of the admin engine
   * - watchdog
     - fails a test after 40,000 cycles without a handshake on a design port,
       and at ``+MAX_CYCLES``, and prints the open commands and queue pointers

Data patterns are a hash of the LBA and the byte offset, with different seeds
for the two directions, so data copied the wrong way or to the wrong offset
is caught. The FTL model answers DW0 and DW1 as a hash of the entry, so a
completion carrying another command's values is caught too.

Buffer contents are undefined after ``rst_ni``, so the FTL model clears the
64 KiB buffer once after every ``rst_ni`` and takes no command before that.
The ``buf_undefined`` test reads lines that were never written.

At power-on ``rst_ni`` is high for three cycles before the test asserts it,
so both simulators see a falling edge on the asynchronous reset. The design's
state is undefined until then, so assertions are switched off and the device
models are held in reset until ``rst_ni`` first falls. A row of the test list
asks for a random initial state of ``hn_top`` with the plusarg
``+RANDOM_INIT=N``. The test runner replaces it with the simulator's option
for a random two-state start with seed *N*, which the Makefile passes in
``SIM_RANDOM_INIT``, and a row that asks for it fails when that option is
not set.

Reference model
---------------

The model predicts in submission order, which is the order in which the
admin engine runs its commands.

- Create I/O CQ and Create I/O SQ walk the check tables of the specification
  in order, including the queue PRP list walk (entry offset, CMB range, read
  error) with the page size of CC.MPS and chaining at offset *P* - 8.
- Delete I/O SQ and CQ, Number of Queues (Set with SV, sequence error and
  65535 checks, Get with every SEL), Abort (Success with IANP), and PSDT on an
  admin command.
- The allocation returns to the build maximum at every enable, and the
  "queue created" condition is cleared.
- I/O commands complete with the FTL's status and DW0/DW1. A PRP offset
  error or an AXI error on the data replaces the status, with DW0 and DW1
  zero. A command with PSDT 11b, or an SGL in the boot build, fails at
  dispatch with Invalid Field in Command.
- Firmware-run admin commands complete with the status the firmware model
  writes. Unknown opcodes get Invalid Command Opcode.

Checks
------

The three invariants are checked on every entry and every burst:

- Every fetched command yields exactly one completion, on its bound CQ, with
  its own CID and SQ ID. Fetches are matched to the submitted slots from the
  fetch AR (address, length, entry size), slot by slot in queue order, so a
  double fetch, a fetch past the doorbell or a skipped slot fails at once. A
  CQ entry for a command that is not outstanding fails, and at the end every
  fetched command must have completed.
- No CQ is overrun, and the phase tag inverts exactly at wrap. Each CQ write
  is checked against the head of the last doorbell (counted from its W beat),
  so a slot is never written while unconsumed and at most *N* - 1 are
  outstanding. Each slot carries its own expected phase, which flips at every
  write of the slot.
- Data touches only the host addresses its PRPs or SGLs describe. Every
  queue, list, segment and data byte has read and write permissions, granted
  when the host builds the command and revoked when it completes. Each read beat and each strobed
  write byte is checked, and the AXI ID range must match the kind of memory
  (fetch IDs on SQ memory, completion IDs on CQ memory, and so on).

Other checks:

- Manager port: size 5, INCR, at most 16 beats, no 4 KiB crossing, no ID
  reused while outstanding, ``wlast`` on the last beat, no unknown bits on an
  accepted address. The first strobed lane of write beat 0 is
  ``awaddr[4:0]``, every beat has strobes, and they run without a hole from
  there to lane 31 of every beat but the last, so the beat count is that of
  the byte range. A read beat is checked at its first byte, which for beat 0
  is ``araddr``.
- A CQ entry is one beat with strobes over exactly 16 or 32 bytes, bytes 16
  to 31 zero, and no data write of its command still waiting for its B.
- SQHD lies between the slot after the command and the tail, and along one
  CQ it never moves back for one SQ. The host reuses a slot as soon as an
  SQHD has passed it, so the tail may lap a command's slot before its entry
  is read. The model therefore counts slots from the creation of the SQ without
  wrapping, and places each SQHD at the first position with its value that is
  past both the command's slot and the last SQHD seen. Commands completed at
  dispatch are checked the same way.
- ``be_cmd`` carries the host's 64 entry bytes, the SQ ID, NVM Set and an I/O
  tag, in SQ order per SQ. The mailbox shows the host's entry with an admin
  tag.
- Exactly one ``be_done`` per DATA request.
- MSI-X: the message matches a programmed vector, is not offered while the
  vector is masked (after the mask write's B), nor while MSI-X is disabled or
  function masked, and no more messages than entries written. A message
  covers the entries of its vector whose write response was taken before its
  first offer and that no earlier message covered, and it must cover at least
  one. An entry taken in the cycle of the first offer or later counts towards
  the next message. By the end of the test every entry of an unmasked vector
  is covered. While a vector is masked, an entry counted on it must leave its
  PBA bit set, and the bit must clear once the vector is unmasked and the
  message has gone.
- No ready or valid output is high while ``rst_ni`` is low, nor before the
  second clock edge after it rises. Payloads are stable while a valid waits
  (``HN_ASSERT_STABLE``).

Tests
-----

Each test runs in both builds unless noted, on a fixed seed, and ends with a
``PASS`` line only when no check failed.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Stimulus
     - Rules checked
   * - ``smoke``
     - enable, Identify through the mailbox, one I/O CQ and SQ, a 4 KiB read
       and a 4 KiB write
     - enable, mailbox, data movement, completions
   * - ``rand_mix``
     - random CC.MPS, IOSQES, IOCQES and admin size, up to 4 CQs and 6 SQs of
       random size, 300 reads, writes and flushes of random shape, then every
       queue deleted
     - all invariants, Delete I/O SQ and CQ
   * - ``qwrap``
     - SQ and CQ pairs of 2, 3, 100 and 65,536 entries, doorbells in batches
       so that fetches meet the queue end
     - fetch batch limits, phase at wrap, SQHD
   * - ``mps``
     - every page size from 4 KiB to 64 KiB, each after a controller reset,
       transfers up to 128 KiB
     - PRP rules at every *P*
   * - ``entry_sizes``
     - IOSQES 6 and 7 with IOCQES 4 and 5
     - entry sizes, bytes 16 to 31 zero
   * - ``prp_shapes``
     - PRP1 only, PRP1 with offset, PRP1 and PRP2, lists, lists chained across
       list pages with PRP2 near the page end, 256 KiB, PRP1 bits 1:0, PRP2
       offset, list entry offset, in both directions
     - PRP rules, error statuses. With a bad list entry only its own page is
       closed, because DATA requests that need only valid entries may move
       their bytes in any order around the failing one. The FTL model always
       issues requests over the whole transfer, so the status is certain.
   * - ``prp_contexts``
     - 48 list commands held at the FTL, each with several DATA requests at
       once
     - more open list commands than the 32 PRP contexts
   * - ``prp_list_ahead``
     - one list command at a time taken by the FTL, which holds its DATA
       requests for 3,000 cycles and then asks for 16 KiB at a time in
       offset order: 128 KiB with lists of 31 and 32 entries, chained after
       9 and 11 entries, 256 KiB with 64 entries over two list pages, a list
       across a 4 KiB boundary of a 16 KiB list page, and at 64 KiB pages a
       list whose first qword is the chain pointer and one of 2 entries
     - list read ahead of requests. Every entry and chain pointer the
       command's length needs is read while the requests are held, each
       once over the whole command. A list read starts at a needed qword,
       and its last beat holds one. Data, status and the address guard as
       everywhere.
   * - ``prp_list_ahead_many``
     - 40 list commands of 8 KiB to 256 KiB held at the FTL, then moved in
       random order of commands, four at a time, each in requests of random
       size and order
     - data and status of every command, list reads inside their own lists
       as for ``prp_list_ahead``. Lists may be read again.
   * - ``prp_list_ahead_err``
     - SLVERR on the line of one list entry (in the first list page, and in
       the second after a chain) of a 128 KiB write and two reads held at
       the FTL, then a request for the first page alone and requests of
       16 KiB in offset order
     - the faulty line is read before any request. Requests that need an
       entry of that line or a later one end with ``DoneXferErr``, and the
       pages of those entries are never given to the controller, so any
       access to them fails the guard. A request whose entries all came in
       before the faulty beat, and every request ahead of the first that
       fails, ends with ``DoneOk`` and a read's bytes are checked. No list
       read after the faulty beat, and the command completes with Data
       Transfer Error.
   * - ``prp_list_ahead_chain``
     - one list command at a time, a write and then a read of each layout,
       held at the FTL for 3,000 cycles and then asked for in requests of
       16 KiB in offset order, started one a cycle as the FTL's buffer allows.
       PRP1 is a page start and PRP2 lies 1, 2, 3 or 5 entries ahead of the
       last qword of list page L1, which points to L2. The FTL moves 4 KiB
       blocks, so the hint counts an eighth of the data: NLB 23 (96 KiB) with
       each layout, and NLB 31, 39 and 55, whose hints end on the pointer's
       slot. The enterprise build uses an NSID whose ``ApbNsFmt`` entry holds
       4 KiB blocks without VALID. Every qword of the page after L1 names a
       page that is never given to the controller.
     - the hint's entries short of the last qword of L1 are read before any
       request. The data in command order (the FTL's buffer against the
       host's pages for a write, the host's pages for a read), ``DoneOk``
       and Success. No write to L1, L2 or the page after L1, no data access
       outside the command's pages, and no list read outside L1 and L2 or
       past the entries the command needs.
   * - ``cq_full``
     - four SQs on one CQ of 3 entries, host slow to consume, the CQ's vector
       masked for a while
     - CQ slot reservation, no overrun, vector Mask and PBA
   * - ``admin_checks``
     - every row of the Create, Delete and Number of Queues tables, two
       failing conditions at once to check the order, create before IOCQES
       and IOSQES are set, QID reuse, an SQ on a deleted CQ, NVMSETID and CMB
       placement with CMBSZ and CMBLOC (enterprise), PSDT on an admin command,
       Abort with no target
     - admin commands run in hardware
   * - ``en_clear``
     - CC.EN cleared with up to 300 commands in flight and the FTL holding
       them, then enable with a 16 KiB page and lists that cross a list page
     - controller reset, flush-all, PRP lists after a page size change
   * - ``rst_pulse``
     - ``rst_ni`` pulsed twice in mid-traffic, a BAR0 read and an APB read
       offered in the first cycle after release
     - power-on reset, reset values, first-cycle access. A doorbell write cut
       short by the pulse has no response to check.
   * - ``shutdown``
     - normal shutdown with traffic and an Asynchronous Event Request
       outstanding
     - SHST only after every dispatched command's entry, AER not waited for
   * - ``shutdown_abrupt``
     - abrupt shutdown (CC.SHN 10b) with commands held at the FTL and more in
       the SQs, doorbells rung after it
     - ``CtlShutdownAbrupt`` at once, SHST 10b, no fetch after the message,
       CSTS.ST 0, every command taken by the FTL still completes (Shutdown)
   * - ``shutdown_page_wait``
     - enterprise only. Normal shutdown while host memory holds back the page
       pointer reads of a PRP-list CQ and some entries wait for a page, twice:
       the pointers arrive after the shutdown, then during a controller reset
     - SHST 10b with only the waiting entries open, which post after the
       shutdown and are dropped by the reset (Shutdown, Resource and reset rules)
   * - ``delete_sq_load``
     - Delete I/O SQ while two SQs on one CQ are busy and the traffic keeps
       writing SQ 1 until the Delete completes
     - SQ deletion, flush SQ, no fetched command lost. A command of SQ 1
       submitted before the Delete completes may end with its FTL status or
       Command Aborted due to SQ Deletion, the latter only if ``be_cmd``
       never took it and always if its fetch started after ``CtlFlushSq``.
       Every SQ 1 entry comes before the Delete's entry (Delete I/O
       Submission Queue, Requests that meet)
   * - ``delete_sq_held``
     - 24 commands fetched while ``be_cmd`` takes nothing, then Delete I/O
       SQ, with ``be_cmd`` opened once ``CtlFlushSq`` arrives
     - one entry per fetched command: Command Aborted due to SQ Deletion if
       ``be_cmd`` never took it, the FTL's status if it did. The Delete's
       entry after every entry of the SQ, after ``CtlFlushSq`` and its ACK,
       and no ``be_cmd`` take of the SQ after it. In both builds all 24
       commands were queued for ``be_cmd`` at the mark and reached the FTL
       after ``CtlFlushSq``, so none ended aborted.
   * - ``abort``
     - Abort of commands held at the FTL, then Aborts racing completions
     - CtlAbort before the Abort's entry, one entry per target
   * - ``axi_err``
     - SLVERR on data lines of half the commands
     - Data Transfer Error, no further access for the tag
   * - ``latency``
     - single commands on an idle controller
     - idle latency targets
   * - ``buf_undefined``
     - be_buf reads of lines never written (``+NO_BUF_INIT``)
     - one read response per read
   * - ``perf_rand_read``
     - enterprise, 4 KiB reads over 64 queues at depth 64, FTL answering at
       once, 533-cycle reads (``+RD_LAT_MIN=533 +RD_LAT_MAX=533``)
     - random read target
   * - ``perf_seq_write``
     - 128 KiB writes from PRP lists on one SQ, FTL answering at once, reads
       answered after 4 to 40 cycles (fast host)
     - 90% of cycles with an R beat against the fast host, which is not the
       sequential write target
   * - ``perf_seq_write_queues``
     - 128 KiB writes from PRP lists over four SQs of depth 8, FTL answering
       at once in DATA requests of one size (``+DATA_BYTES``), 533-cycle
       reads, see Sequential writes below
     - sequential write target
   * - ``perf_pi_seq_write_queues``
     - enterprise, as ``perf_seq_write_queues`` to a type 1 namespace with 8
       bytes of metadata, DATA requests of ``+BLOCKS`` blocks
     - sequential write target with PI
   * - ``wrr``
     - enterprise, three weighted classes under saturation
     - arbitration shares
   * - ``sgl``
     - reads and writes of 8 KiB through a Segment, a Segment and a Last
       Segment with Data Blocks across 4 KiB (a Bit Bucket of 512 bytes on
       the read), one Data Block in SGL1, a Segment that points to itself,
       and a Bit Bucket on a write
     - enterprise: SGL rules, data placement around the Bit Bucket, the
       empty-segment limit (Invalid SGL Segment Descriptor), SGL Descriptor
       Type Invalid. Boot: Invalid Field in Command at dispatch.
   * - ``be_done_hold``
     - one read whose COMPLETE the FTL sends right after its DATA requests,
       ``be_done`` held closed for 1,000 cycles while 12 more commands are
       queued, then 60 commands of traffic
     - no CQ entry and no ``be_cmd`` reuse of the tag before the tag's last
       ``be_done`` is taken, then exactly one entry (Queue protocol rules,
       FTL channels)
   * - ``delete_sq_reserve``
     - CQ of 8 entries filled by its SQ with the host not consuming, Delete
       I/O SQ issued as the host starts consuming, FTL answering at once;
       then Delete I/O CQ, the same QIDs created again and filled with the
       host not consuming, then traffic
     - the Delete's entry after every fetched command's entry, one entry per
       fetched command, Delete I/O CQ Success, the new CQ holds exactly 7
       unconsumed entries (CQ slot reservation, Delete I/O SQ)
   * - ``list_cq_wake``
     - enterprise, PRP-list CQ of 424 32-byte entries (4 pages) and PRP-list
       SQ, every host read 2,000 cycles, host consuming at once, six bursts
       of 150 to 210 reads held at the FTL and completed together so the
       tail crosses a page before the next list read returns
     - every COMPLETE has its entry within two list reads, phase at each
       wrap, at least two wraps (CQ slot reservation, Queue protocol rules)
   * - ``reset_cmd_held``
     - CC.EN cleared with ``be_cmd`` closed and a command offered on it,
       ``be_cmd`` opened 600 cycles later, then enable and traffic on the
       same QIDs
     - no ``CtlFlushAll`` before the offer is taken, only that offer taken
       during the reset and none after ``CtlFlushAll``, the reset completes,
       tags in use before the reset run again (Resets and mode changes,
       Resource and reset rules)
   * - ``be_done_reset``
     - a 2 KiB write with one DATA request whose ``be_done`` the FTL holds,
       then a Flush whose entry counts on masked vector 1, CC.EN cleared and
       the ``be_done`` held for 4,000 cycles with a tail doorbell written
       meanwhile, then released. Enable, Flush commands on four SQs of 256
       entries until every I/O tag has been handed out at least 17 times,
       and 288 Get Features 07h on the admin SQ beside them, then a write
       whose COMPLETE the FTL sends before its ``be_done``.
     - while the ``be_done`` is held, CSTS.RDY stays 1, the PBA bit of
       vector 1 stays set, the offer is unchanged, and no fetch AR, CQ entry
       AW, MSI-X or ``be_cmd`` offer starts later than 16 cycles after the
       clearing write. After the release the held ``be_done`` is taken
       first, and within 20,000 cycles the reset completes with one
       flush-all ACK, one firmware reset ACK, CSTS.RDY 0 and the PBA bit
       clear. Throughout, no ``be_cmd`` hand-out of a tag with a ``be_done``
       not taken, no CQ entry before a ``be_done`` of its tag, and the
       generation of every ``be_cmd`` as counted from the frees and the
       reset (Tag generations, Controller reset, Queue protocol rules)
   * - ``be_done_cycle``
     - a 2 KiB write with one DATA request whose ``be_done`` the FTL holds
       and whose COMPLETE it sends at once, with no reset. Flush commands on
       four SQs of 256 entries until every I/O tag but the held one has been
       handed out at least 17 times, and 288 Get Features 07h beside them.
       Then a write whose COMPLETE the FTL sends before its ``be_done``, and
       the held ``be_done`` released.
     - the ``be_done`` offer held and unchanged, the held ``be_done`` taken
       first after the release, the held write's CQ entry only after its
       ``be_done`` is taken, and the hand-out, entry and generation checks of
       ``be_done_reset``
   * - ``list_cq_order``
     - enterprise, a PRP-list CQ of three pages and a part with four SQs on
       it, every read of its list page held until completions wait for it
       (at least 200 cycles, at most 20,000), FTL completions held and let go
       in bursts, and an admin SQ of 16 with an admin CQ of 4 entries filled
       six times by Get Features 07h while the host stops consuming it. The
       CQ wraps at least twice.
     - completions from at least two SQs wait at one release, phase and
       SQHD of every entry. Writes and Flush commands take CQ 1
       slots in the order their COMPLETEs were taken, where the COMPLETEs are
       more than 64 cycles apart, because entries waiting for a page are
       posted in order and later ones queue behind them (CQ slot
       reservation, Queue protocol rules). Admin entries past the third wait
       for head doorbells, and I/O keeps completing while the admin CQ is
       full.
   * - ``list_cq_delete``
     - enterprise, five rounds of Create I/O CQ from a new PRP list and
       Delete I/O CQ of the same QID fetched together, with every host read
       taking 3,000 cycles, then a PRP-list CQ 1 of 300 entries with an SQ
       and 400 reads
     - both commands of each round complete with Success, the first list
       entry is read twice (the Create's check and the CQ's own read) and the
       Delete completes only after the second read is answered (Delete I/O
       Completion Queue), and the last CQ takes an entry for every command
   * - ``intr_coalesce``
     - Set Features 08h with the timer stopped (THR 3, entries one at a time
       and four at once), THR 255 with TIME 3 (one entry, then five inside one
       time), THR 3 with TIME 20, TIME 0, four admin commands with THR 3, Set
       Features 09h with CD set and cleared on vector 2, and a CQ with IEN 0.
       Prescale 400 clocks (boot) or 2,000 (enterprise).
     - Interrupts: exactly the predicted messages per vector, each inside its
       window. A count makes a message due at the entry's write response, a
       time between TIME - 1 and TIME ticks after the first entry plus the
       sweep of 4/3 x ``NumVectors`` clocks. We allow 100 cycles from due to
       offer, because the specification gives no bound.
   * - ``intr_mask``
     - vector 1 masked with three entries, its table entry rewritten while
       masked, then function mask and MSI-X Enable low with entries on two
       vectors
     - no message while held, PBA bits set and no PBA bits at or above
       ``NumVectors``, exactly one message per held vector after the unmask,
       carrying the table entry of that time, PBA clear after it, an unmasked
       vector unaffected. The specification gives no bound here, so we allow
       one sweep of 4/3 x ``NumVectors`` clocks plus 100 cycles for each held
       message.
   * - ``intr_entry_cover``
     - a known issue. CQ 1 on vector 0 with the FTL holding six commands,
       then releasing them, with the six write responses held by host memory
       and returned in six cycles and ``msix_ready_i`` always 1. One more
       entry. Then vector 2 with THR 2 and TIME 2 (prescale as in
       ``intr_coalesce``): five write responses in five cycles, then three
       more.
     - Interrupts: each message covers at least one entry that the message
       before it left, and one message covers all six on vector 0 when they
       come before its first offer. The first message of vector 2 comes with
       the third entry. Entries taken before it are covered by it, so without
       later ones no second message comes within TIME ticks and a sweep, and
       with later ones one comes after TIME - 1 to TIME ticks. The three more
       entries give exactly one message, at the third.
   * - ``intr_cmb_meet``
     - enterprise, CMB enabled. CQ 1 in the CMB with IEN 0 and SQ 1 on it,
       CQ 2 in host memory on vector 1 with coalescing disabled and SQ 2 on
       it, ``msix_ready_i`` always 1. The FTL holds flush commands of both
       SQs. In each trial host memory holds the write responses of entries E1
       and E2 of CQ 2 and returns them in chosen cycles, and the FTL model
       queues the COMPLETE of one SQ 1 command in a chosen cycle. One trial
       first measures the offer latency *L* of one entry. The sweep then puts
       E2 1 to *L* + 3 cycles after E1 and the COMPLETE -4 *L* to 4 cycles
       from E2.
     - Interrupts: the write responses and first offers of vector 1 are
       replayed in cycle order against the counting rules. An offer needs a
       message due, every due message is offered within 100 cycles, and an
       entry whose B comes before a first offer is covered by it, so E1 and
       E2 before the first offer give one message. At least one trial must
       put a B in the cycle before a first offer (row 23 of the design
       review).
   * - ``intr_cmb_meet_thr``
     - as ``intr_cmb_meet`` with vector 1 at THR 1 and the timer stopped
       (prescale 0). E1 and E2 come in consecutive cycles, E3 is swept as E2
       above with the COMPLETE around it, and E4 and E5 follow 4 *L* + 40
       and 8 *L* + 80 cycles after E3.
     - as ``intr_cmb_meet``. The replay counts which entry makes each
       message due, so E3 before the first offer is covered and E5 makes the
       second message due.
   * - ``intr_cmb_meet_ien``
     - as ``intr_cmb_meet`` with CQ 1 at IEN 1 on vector 1
     - as ``intr_cmb_meet``, with the CMB entry placed in whichever cycle
       from its COMPLETE to the end of the trial explains the messages,
       because no port shows when a CMB entry's write response returns. The
       capture model lets a message with no host entry before it cover one
       CMB entry whose COMPLETE was taken earlier.
   * - ``bad_doorbell``
     - Number of Queues 4/4, doorbells for missing queues (above the
       allocation and the highest doorbell included), tails and heads at or
       above the size, CQ heads beyond the posted tail with 0 and 3 entries
       posted, partial strobes, doorbells past the last queue and before the
       enable, all beside traffic on another queue pair
     - each invalid write gives exactly one ``EvtBadDoorbell`` with its value,
       queue, cause and CQ bit, read over APB. A wrongly taken write would show
       as a fetch past the doorbell or a CQ overrun, and a held CQ of 16 must
       hold exactly 15 entries. Partial strobes and doorbells past the last
       queue give no event and no effect, and strobes of bytes 0 and 1 alone
       take effect.
   * - ``wrr_classes``
     - enterprise, 2 urgent, 3 high, 2 medium and 3 low SQs, weights 7/3/1
       with AB 0, 31/15/0 with AB 2 and 255/63/7 with AB 7 by Set Features
       01h, urgent SQs filled before the weighted ones
     - no weighted fetch while the urgent SQs hold more than 16 entries, and
       each weighted class within 3% of (weight + 1) / (HPW + MPW + LPW + 3)
       over a whole number of rounds of at least 1,000 fetched commands
   * - ``axi_err_kinds``
     - SLVERR, then DECERR, on data reads, data writes, data PRP list reads,
       SGL segment reads (enterprise), an SQ fetch, a CQ entry write and the
       queue page walk of a PRP-list SQ (enterprise)
     - Data Transfer Error on the command for the data, list and segment
       errors with no event. CSTS.CFS, ``EvtFatalAxi`` with the access in
       bits 1:0 and the response in bits 9:8, no fetch and no CQ entry in the
       fatal state (the PRP-list SQ never reaches its second page), CFS clear
       after the controller reset.
   * - ``ftl_bad_kind``
     - one ``be_rsp`` of kind 3 after traffic
     - ``EvtProtocol`` with cause 7, CSTS.CFS, no fetch in the fatal state,
       traffic after the controller reset.
   * - ``fatal_drain``
     - a known issue. Reads of 4 KiB held at the FTL, SLVERR on a CQ entry
       write, then COMPLETE without data for 16 held reads and a DATA request
       of 4 KiB for another, all in the fatal state. The FTL completes the
       rest, and the host clears CC.EN. Again with 24 COMPLETEs.
     - Errors: ``EvtFatalAxi``, ``DoneOk`` for the request within 5,000
       cycles whatever the number of COMPLETEs before it (the specification
       gives no bound), no CQ entry write and no MSI-X message in the fatal
       state, the controller reset ends with CFS clear and a ``be_done`` for
       every DATA request taken, then traffic.
   * - ``random_init``
     - from a random initial state of ``hn_top`` (``+RANDOM_INIT=1``, and
       seeds 2 and 3 in the enterprise build), enable, Identify, a read and a
       write, three SQs with 100 commands, every queue deleted
     - all invariants and design assertions.
   * - ``reset_full``
     - CC.EN cleared with the FTL holding commands. Boot: every I/O tag at the
       FTL, every admin tag held by an Asynchronous Event Request at the
       firmware, and 104 entries left in the SQs. Enterprise: 1,080 commands
       fetched and open, 1,010 of them at the FTL, the rest behind a closed
       ``be_cmd``, and 32 KiB writes moving data with 3,000-cycle host reads.
       Then an enable with another CC.MPS, PRP lists chained across a list
       page, and traffic
     - no fetch AR, CQ entry AW, MSI-X offer or ``be_cmd`` offer starting
       more than 16 cycles after the clearing write, no AR or AW after
       ``CtlFlushAll`` is offered and no ``be_cmd`` take after it, exactly one
       ``CtlFlushAll``, no manager port transaction open or started and no
       ``be_cmd`` or MSI-X offer once CSTS.RDY reads 0, a ``be_done`` for
       every DATA request (Controller reset, Ports during and after a reset)
   * - ``qwrap_max``
     - SQ and CQ of 65,536 entries, 131,172 flush commands with the FTL
       answering at once, so both queues wrap twice
     - every slot fetched once in order, phase 1, 0 and 1 in the three
       writes of CQ slot 0 and 1 and 0 in the two writes of slot 65,535, one
       entry per command
   * - ``cmb_queues``
     - enterprise, CMB enabled above the host pages. Create I/O CQ and SQ
       past the CMB end by one entry, with PC 0, with a PRP1 offset, on a
       missing CQ, and an SQ from a PRP list with a page in the CMB. Then two
       CQs and three SQs in the CMB (one CQ ending exactly at the CMB end),
       beside host-memory queues, SQ entries written and CQ entries read
       through BAR0, 400 reads, writes and flushes
     - CMB placement statuses, no manager port access to CMB queues, all
       invariants on CQ entries read through BAR0. CMB CQs have IEN 0
       because the MSI-X checks count entries from manager port responses.
   * - ``abort_states``
     - Abort of a command held at the FTL, of one fetched behind a closed
       ``be_cmd``, of a completed one, of an unknown CID, SQID 0 and a missing
       SQ. Then a Delete I/O SQ held by a closed ``be_cmd`` with six Aborts
       queued behind it
     - ``CtlAbort`` with the target's tag and generation before the Abort's
       entry and none for Aborts without a target, the target's status by
       state, Success with DW0 1 for the first four queued Aborts and Abort
       Command Limit Exceeded with DW0 0 for the fifth and sixth, before the
       Delete completes (Abort)
   * - ``delete_sq_window``
     - SQ entries written, Delete I/O SQ rung, the SQ's doorbell rung 0 to
       4,000 cycles later, every host read taking 1,500 to 3,000 cycles, so
       fetches of the SQ are still out when it is marked
     - per command, the FTL's status if ``be_cmd`` took it and Command Aborted
       due to SQ Deletion otherwise. A command whose entry data came back
       after ``CtlFlushSq`` was offered must end aborted. No fetch from a
       doorbell rung after ``CtlFlushSq``.
   * - ``sq_sleep``
     - SQ 1 (4,096 entries, boot 1,024) on a CQ of 2 entries that the host
       stops reading, 3,000 flushes (boot 800) with a doorbell every 10,
       1,600 flushes on two other SQs timed with SQ 1 idle and stalled, an
       Abort of an unfetched SQ 1 command, an Abort on SQ 2 and Delete I/O SQ
       of SQ 4 while SQ 1 waits, then the host reads CQ 1 again
     - entries fetched and not released by head doorbell never above *N* - 1
       at any fetch AR of any CQ, exactly one SQ 1 command fetched while
       stalled, the other SQs at 90% or more of their idle completion rate,
       admin commands complete while SQ 1 waits, every SQ 1 command completes
       with Success (CQ slot reservation)
   * - ``cq_recreate``
     - four rounds of Delete I/O SQ, Delete I/O CQ and Create I/O CQ of the
       same QID queued back to back while the SQ is busy (host still reading
       the CQ in two rounds, stopped in the other two), then a new SQ filling
       the new CQ of 8, 2, 3 or 16 entries with the host reading nothing
     - the three complete with Success, every fetched command has its entry,
       the new CQ takes exactly *N* - 1 entries, the room check at every
       fetch AR, then everything completes (CQ slot reservation)
   * - ``abort_dispatch``
     - Abort of a command whose fetch returned while an earlier fetch of its
       SQ is held back by host memory (four rounds), then 600 (boot) or 1,200
       (enterprise) flushes behind a closed ``be_cmd`` and Aborts of the first,
       middle and last command fetched
     - each target completes once, with Command Abort Requested if the FTL
       never took it, or with the FTL's status and no ``CtlAbort`` (before or
       after the take) if it did. Both builds only saw the second outcome
   * - ``shutdown_list_cq``
     - enterprise, PRP-list CQ of 300 entries, every queue page walk read
       held back by host memory, flushes in batches of 20 until an entry waits
       for its page, then a normal shutdown, then the reads released
     - SHST 10b within 20,000 cycles while the entries still wait, then every
       entry written after the shutdown (Shutdown, Resource and reset rules)
   * - ``reset_first_cycle``
     - ``rst_ni`` pulsed in mid-traffic, with a BAR0 write of AQA, an APB
       write, a DATA and a COMPLETE on ``be_rsp`` offered from the first cycle
       after release. Then a CC.EN clear whose ``ApbRstAck`` the test writes,
       and as soon as CSTS.RDY reads 0 a DATA and a COMPLETE with the old
       generation and an SQ tail doorbell
     - no ready or valid output before the second clock edge after release,
       the write taken with OKAY and read back, DATA answered ``DoneAborted``
       and the COMPLETE dropped without events during the handshakes, RDY
       still 1 before ``ApbRstAck``, then after the controller reset
       ``DoneAborted`` and one ``EvtStaleGen`` each for the DATA and the
       COMPLETE, and no event for the doorbell (Power-on reset, Controller
       reset)
   * - ``admin_races``
     - Delete I/O SQ held by the FTL with Create I/O SQ of the same QID,
       Delete I/O CQ of its old CQ and Create I/O CQ 3 queued behind it, a tail
       doorbell of the SQ being deleted and a head doorbell of CQ 3. Then 12
       CC.EN clears, each up to 60 cycles after seven admin commands and 20 I/O
       commands were queued (even rounds) or 250 to 850 cycles after (odd
       rounds)
     - the four complete with Success in order after the FTL releases its
       commands, no event and no fetch for the SQ doorbell, and cause 0 for
       the head doorbells of CQ 3 before its Create and of the deleted CQ. At
       each clear the model checks every admin entry written, and the reset
       checks of ``reset_full`` apply. After each reset Number of Queues is back at the
       build maximum and the queues can be created again. The firmware
       model's reads of a mailbox entry in the pass that wrote ``ApbRstAck``
       may meet the reset's clear of the mailbox, and such an entry, which
       reads zero from the clear on and matches no command, is dropped
   * - ``reset_traffic``
     - ten rounds of 200 reads and writes on two SQs with the FTL answering
       normally, page size changed at each enable, then eight more commands
       and their tail doorbell, and CC.EN cleared 0 to 8 cycles (even rounds)
       or 10 to 40 cycles (odd rounds) after the doorbell's B
     - the reset checks of ``reset_full``, with nothing offered on ``be_cmd``
       so that ``CtlFlushAll`` can follow the clear at once, a ``be_done`` for
       every DATA request, then traffic (Controller reset)
   * - ``cq_db_race``
     - 40 rounds on a CQ of 16 entries that the host reads without head
       doorbells: one flush held at the FTL, then a head doorbell naming the
       slot after the one its entry will take, written up to 40 cycles before
       or after the FTL is let go
     - a doorbell whose W beat follows the entry's AW is accepted, one before
       the COMPLETE is taken fails with ``EvtBadDoorbell`` cause 2, either
       outcome in between, and exactly one event per failing doorbell
       (Requests that meet, Doorbells)
   * - ``fetch_end``
     - SQs of 64 entries (one 4 KiB block), 72 entries (the last 8 slots in
       a second block) and, in the enterprise build, 128 entries on a PRP
       list of two pages. With the fetch pointer 8 slots before the end, one
       doorbell makes 1 to 16 entries available, and with it *k* slots
       before the end, *k* entries (*k* 1 to 7). Again after a controller
       reset with 128-byte entries, on the 64-entry and the PRP-list SQ.
     - every fetch AR in slot order from the fetch pointer, never past the
       queue end, a 4 KiB block (contiguous SQ) or a page (PRP-list SQ), at
       most 8 entries, and exactly the entries the doorbell made available
       (Arbitration and fetch)
   * - ``fetch_page_block``
     - enterprise. 64 KiB pages, a contiguous SQ and a
       PRP-list SQ of 2,048 entries, each with the fetch pointer 4 slots
       before a 4 KiB boundary and one doorbell of 8 entries
     - as ``fetch_end``, and no AR crossing 4 KiB (Host memory manager)
   * - ``sgl_limits``
     - read and write with SGLs of exactly two segments (the second reached
       by a Last Segment and by a Segment). Runs of 8 and 9 Segment
       descriptors that add no data bytes from SGL1, again with a
       zero-length Data Block (or Bit Bucket on reads) in each empty segment
       and a Last Segment at the end of the run, and runs of 8 and 9 after a
       1 KiB Data Block. Boot: every such command fails at dispatch.
     - Success with every byte moved for runs of 8, Invalid SGL Segment
       Descriptor for runs of 9, and no access to the data blocks behind a
       failing run (SGL rules, empty segments)
   * - ``qlist_chain``
     - enterprise, 4 KiB pages, 128-byte SQ entries: a PRP-list SQ of 16,448
       entries (514 pages, so its list chains once) and a PRP-list CQ of
       65,536 32-byte entries (512 pages, a list that fills its one list page
       to the last entry). 16,648 flush commands, so the fetches pass page
       511 and the SQ wraps once, with reads and writes on a contiguous pair
       and a PRP-list pair. Boot: Create I/O CQ with PC 0 only. A CQ list
       never chains, because the largest CQ (65,536 entries of 32 bytes at
       4 KiB pages) takes 512 pages, which one list page holds.
     - the Create reads every chain entry of the lists, every slot fetched
       once in order, one entry per command, phase on every entry. Boot:
       Invalid Field in Command (Create I/O Completion Queue, check 6).
   * - ``qlist_wrap``
     - enterprise, release list only. A PRP-list SQ and CQ of 65,536 entries
       (64-byte and 32-byte entries) and 131,172 flush commands, with reads
       and writes on a contiguous pair and a PRP-list pair. First with 4 KiB
       pages (the SQ list chains twice, the CQ list fills one list page),
       then after a controller reset with 64 KiB pages.
     - as ``qlist_chain``, and phase 1, 0 and 1 in the three writes of CQ
       slot 0 and 1 and 0 in the two writes of slot 65,535 in both rounds
   * - ``mport_stress``
     - every client of the manager port at once (data reads and writes with
       PRP lists and, enterprise, SGLs, fetches, CQ entries, PRP-list queues
       and their Create). Each channel in turn stalled 90% of cycles and
       then held for 1,500 cycles. Answers youngest first with the reads of
       each client's ID range held for 1,200 cycles in turn (queue
       list reads while a Create waits on them), then the write responses of
       data and of CQ entries. SLVERR, then DECERR, on data reads and writes,
       data PRP lists, SGL segments and (enterprise) the queue list read at
       Create, on the first entry and on one behind a chain. Then, with
       traffic on another SQ, an SQ fetch error on the last entry of an
       8-entry batch, a CQ entry write error and (enterprise) a page walk
       error.
     - all invariants, Data Transfer Error for each command and Create that
       met an error, with no event, and for the three fatal errors the
       ``axi_err_kinds`` checks
   * - ``burst_first_byte``
     - a known issue. A Read and a Write of 512 bytes at PRP1 offset 694h,
       of 2,048 bytes at 694h and of 1,536 bytes at FECh (over a page end),
       each moved by one DATA request. Enterprise: a Read and a Write of one
       block of 512+16 bytes with separate metadata at MPTR offsets 6A4h and
       FF4h.
     - Host memory manager: the lowest burst in each page of the data, and
       in the metadata, starts at its first byte (the strobe checks above
       cover the rest), the data in host memory.
   * - ``delete_walk_held``
     - enterprise, a listed known issue in its CQ round. Page walk reads
       held while a PRP-list SQ is created and deleted (without entries, and
       with 4 entries submitted) and while a PRP-list CQ is, released 2,000
       cycles after the Delete was submitted. Then four Create and Delete
       pairs of a PRP-list SQ with read data held back 95% of cycles and no
       hold.
     - the Delete still open while a page walk read of its queue is held
       (Delete I/O Submission Queue), Success once the reads are released,
       no read of the queue's pages or list answered after its Delete
       completed, because the host may then free them (Create I/O Completion
       Queue), and no page walk AR of its list after the Delete entry

Cover points
------------

Cover points are counters printed as ``COVER name count`` at the end of each
test. The same events are also sampled as covergroups (see Coverage below),
whose bins Verilator counts over the whole list.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Event
   * - ``fetch_batch_8``
     - a fetch of 8 entries
   * - ``fetch_batch_ends_at_queue_end``
     - a batch cut at the end of the queue
   * - ``sq_fetch_wraps``
     - a fetch of slot 0 after the queue has wrapped
   * - ``cq_entry_phase_0``
     - a CQ entry written with phase 0
   * - ``cq_full``
     - a CQ holding *N* - 1 unconsumed entries
   * - ``prp_list_chained``, ``queue_list_chained``
     - a list page chained to the next
   * - ``prp1_offset``
     - a PRP1 with a nonzero offset
   * - ``axi_read_error``
     - a read beat answered with SLVERR
   * - ``r_interleaved``
     - read beats of two IDs interleaved
   * - ``done_xfer_err``, ``done_aborted``
     - ``be_done`` with that status
   * - ``ctl_abort``, ``ctl_flush_sq``, ``ctl_flush_all``, ``ctl_shutdown``
     - that ``be_ctl`` message
   * - ``msix_held``
     - a message offered while ``msix_ready_i`` is low
   * - ``msix_covers_entries``
     - a message that covers more than one entry of its vector
   * - ``m_axi_aw_unaligned``
     - a write burst whose address is not on a 32-byte line
   * - ``pba_set``
     - a PBA bit read as set while its vector was masked
   * - ``abort_sq_deleted``
     - a command completed with Command Aborted due to SQ Deletion
   * - ``sgl_chain``
     - an SGL command with three segments
   * - ``cq_room_taken``
     - a fetch AR that leaves exactly *N* - 1 entries fetched and not
       released on its CQ
   * - ``cq_recreated_full``
     - a re-created CQ holding exactly *N* - 1 entries
   * - ``reset_every_tag``, ``reset_data_open``
     - a controller reset with every tag in use, or with DATA requests open
   * - ``cmb_sq_entry``, ``cmb_cq_entry``
     - an SQ entry written to the CMB, a CQ entry read from it
   * - ``abort_limit``
     - Abort Command Limit Exceeded
   * - ``abort_before_dispatch``, ``abort_before_dispatch_reached_ftl``
     - an Abort of a fetched command that the FTL had not taken, by outcome
   * - ``fetch_behind_held_fetch``
     - a fetch of an SQ issued while an earlier fetch of that SQ is held
   * - ``shutdown_past_parked_entries``
     - SHST 10b with CQ entries still waiting for a PRP-list CQ page
   * - ``cq_db_race_accepted``, ``cq_db_race_cause2``
     - a head doorbell racing a post on its CQ, by outcome
   * - ``admin_done_before_reset``, ``admin_dropped_at_reset``
     - a CC.EN clear after some or before all of the queued admin commands
       completed
   * - ``sq_deletion_window``, ``doorbell_after_delete``
     - a command aborted by SQ deletion in ``delete_sq_window``, a doorbell
       rung after the Delete completed
   * - ``sq_wrapped_twice``, ``cq_wrapped_twice``
     - both 65,536-entry queues on their third pass
   * - ``fetch_eight_at_queue_end``, ``fetch_short_at_queue_end``
     - a fetch AR of 8 entries, or of fewer, that ends at the last slot
   * - ``queue_list_chain_at_create``, ``queue_list_chain_passed_by_fetch``,
       ``queue_walk_chain_read``
     - a queue list chained at Create, fetches past page 511 of a PRP-list
       SQ, a page walk read holding a chain entry
   * - ``list_sq_wrapped_twice_4k``, ``list_cq_wrapped_twice_4k`` and the
       same with ``_64k``
     - both 65,536-entry PRP-list queues on their third pass, by page size

Targets
-------

The figures are printed as ``FIGURE`` lines. A missed target leaves the test
failing and listed as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 30 25 20 25

   * - Figure
     - Test
     - Target
     - Measured
   * - tail doorbell W beat to first fetch AR, idle
     - ``latency``
     - 20 cycles
     - 16 cycles boot, 17 enterprise
   * - COMPLETE on ``be_rsp`` to CQ entry AW, idle
     - ``latency``
     - 24 cycles
     - 13 cycles, both builds
   * - cycles per command, 4 KiB random reads
     - ``perf_rand_read``
     - 170
     - 129.0 over 20,000 commands, 129.2 over 3,000 (enterprise)
   * - R beats per cycle, 128 KiB writes, 533-cycle reads
     - ``perf_seq_write_queues``
     - 90%
     - 97.2% to 100.0%, see Sequential writes
   * - weighted class shares (HPW 3, MPW 1, LPW 0)
     - ``wrr``
     - within 3%
     - 0.584, 0.279, 0.138 against 0.571, 0.286, 0.143
   * - weighted class shares (7/3/1 AB 0, 31/15/0 AB 2, 255/63/7 AB 7)
     - ``wrr_classes``
     - within 3%
     - 0.571, 0.286, 0.143 against 0.571, 0.286, 0.143. 0.656, 0.324, 0.020
       against 0.653, 0.327, 0.020. 0.787, 0.192, 0.021 against 0.780,
       0.195, 0.024 (enterprise)
   * - cycles per command, 4 KiB random reads of a 4096+8 type 1 namespace, separate metadata, PRCHK 111b
     - ``perf_pi_rand_read``
     - 170
     - 130.2 over 20,000 commands, 130.5 over 3,000 (enterprise)
   * - R beats per cycle, 128 KiB writes to a type 1 namespace with 8 bytes of metadata, PRCHK 111b, 533-cycle reads
     - ``perf_pi_seq_write_queues``
     - 90%
     - missed, see Sequential writes (enterprise)

The list runs ``perf_rand_read`` and ``perf_pi_rand_read`` on 3,000
commands to keep ``make test`` short. The same tests with ``+COUNT=20000``
are the full measurements. All
top-level tests of the list take under three minutes in the simulator.

``perf_seq_write`` and ``perf_pi_seq_write`` run against the fast host (reads
answered after 4 to 40 cycles), and their rows carry ``fasthost`` in the
name. They find losses inside the block, but their figures do not measure
the sequential write target.

Sequential writes
~~~~~~~~~~~~~~~~~

``perf_seq_write_queues`` measures the sequential write target. It sets a
memory page size of 4 KiB and creates four I/O CQs and four SQs of 9
entries, so each SQ holds 8 commands. It writes 128 commands (``+COUNT``) of
128 KiB, each with PRP1 at offset 0 and PRP2 pointing to a PRP list at
offset 0 of its page (31 entries, or 32 for 512+8 extended). The host puts
each command in the next SQ with room, in round robin, and rings its tail
doorbell.

- Host memory answers a read 533 cycles after its AR
  (``+RD_LAT_MIN=533 +RD_LAT_MAX=533``) unless the R channel is still busy,
  with every channel ready (``+MEM_STALL=0``). Reads that are due share R in
  the model's default order, which picks one of them at random and may
  interleave bursts.
- The FTL model answers at once and moves each command in DATA requests of
  one size in offset order: ``+DATA_BYTES`` bytes without metadata, or
  ``+BLOCKS`` blocks with it. It keeps at most four requests of a command
  open, so it works on every command it holds at once. A request over 2 KiB
  takes a line-aligned run of the FTL's 60 KiB of buffer, and a waiting
  request starts as soon as its run is free.
- ``+WHOLE_BUFFER`` gives the FTL model the whole 64 KiB buffer, as
  ``+FTL_FULL_BUFFER`` does in ``perf_pi_seq_write``, so it holds four
  requests of 16 KiB instead of three.
- ``perf_pi_seq_write_queues`` writes the same 128 KiB of data to a type 1
  namespace with 8 bytes of metadata and every check on, in the format that
  ``+LBA_BYTES`` and ``+SEPARATE`` select as for ``perf_pi_seq_write``.

The figure is R beats of every kind on the host read port per cycle of a
window. The window opens in the cycle in which the run's R beats reach
1/8 of the data beats of all its commands, and closes when they reach 7/8.
A command has 4,096 data beats, plus 8 bytes of metadata a block with PI,
so the window of 128 commands without metadata runs from beat 65,536 to
beat 458,752. This leaves out the start, when the first fetches and list
reads wait 533 cycles with nothing else open, and the drain of the last
commands. The test fails below 90%. The stall probe counts inside the
window only.

The count of 128 commands is the shortest at which the rows
``_4k_enterprise``, ``_16k_boot`` and ``_pi512ext_16k_enterprise`` came
within half a point of a run of 256 commands, and seeds 2 and 3 came within
a point of seed 1.

.. list-table:: ``make test`` rows, seed 1
   :header-rows: 1
   :widths: 44 12 10 14 10 10

   * - Row
     - Build
     - Request
     - Format
     - Figure
     - Status
   * - ``top_perf_seq_write_533_4k_boot``
     - boot
     - 4 KiB
     - none
     - 99.9%
     - pass
   * - ``top_perf_seq_write_533_16k_boot``
     - boot
     - 16 KiB
     - none
     - 97.2%
     - pass
   * - ``top_perf_seq_write_533_4k_enterprise``
     - enterprise
     - 4 KiB
     - none
     - 100.0%
     - pass
   * - ``top_perf_seq_write_533_16k_enterprise``
     - enterprise
     - 16 KiB
     - none
     - 97.3%
     - pass
   * - ``top_perf_seq_write_533_whole_4k_boot``
     - boot
     - 4 KiB, whole buffer
     - none
     - 99.9%
     - pass
   * - ``top_perf_seq_write_533_whole_16k_boot``
     - boot
     - 16 KiB, whole buffer
     - none
     - 99.5%
     - pass
   * - ``top_perf_seq_write_533_whole_4k_enterprise``
     - enterprise
     - 4 KiB, whole buffer
     - none
     - 100.0%
     - pass
   * - ``top_perf_seq_write_533_whole_16k_enterprise``
     - enterprise
     - 16 KiB, whole buffer
     - none
     - 99.8%
     - pass
   * - ``top_perf_seq_write_spread_16k_boot``
     - boot
     - 16 KiB, reads in 133 to 933 cycles
     - none
     - 98.5%
     - pass
   * - ``top_perf_seq_write_spread_16k_enterprise``
     - enterprise
     - 16 KiB, reads in 283 to 783 cycles
     - none
     - 99.5%
     - pass
   * - ``top_perf_seq_write_533_pi512ext_4k_enterprise``
     - enterprise
     - 8 blocks
     - 512+8 extended
     - 55.0%
     - known issue
   * - ``top_perf_seq_write_533_pi512ext_16k_enterprise``
     - enterprise
     - 32 blocks
     - 512+8 extended
     - 57.1%
     - known issue
   * - ``top_perf_seq_write_533_pi512sep_4k_enterprise``
     - enterprise
     - 8 blocks
     - 512+8 separate
     - 55.1%
     - known issue
   * - ``top_perf_seq_write_533_pi512sep_16k_enterprise``
     - enterprise
     - 32 blocks
     - 512+8 separate
     - 56.4%
     - known issue
   * - ``top_perf_seq_write_533_pi4096sep_4k_enterprise``
     - enterprise
     - 1 block
     - 4096+8 separate
     - 54.9%
     - known issue
   * - ``top_perf_seq_write_533_pi4096sep_16k_enterprise``
     - enterprise
     - 4 blocks
     - 4096+8 separate
     - 56.8%
     - known issue

The rows without PI meet the target, and the rows with PI miss it. Without
PI the stall probe puts most of the lost cycles down to reads open at the
host with no beat due (2.9% of the window at 16 KiB, enterprise). Each list
is read from the command's release, so a request seldom waits for its
entries, and the data reads are paced to the host's latency, so the host
holds only about 128 beats of due reads and the bursts of one request land
close together. Without the pacing the host would answer the due reads of
all three requests of the FTL in random order, so they would finish close
together, and the next three would start their reads together and wait a
host latency. With PI a burst is held by the PI read window of 32 bursts in
96% of the window, the lane waits for landing in 37% to 42% and reads are
open at the host in 43% to 45%.

Sequential writes with PI
~~~~~~~~~~~~~~~~~~~~~~~~~

``perf_pi_seq_write`` writes 32 commands of 128 KiB from PRP lists with every
check on, the FTL model answering at once and the fast host. The namespace is 512+8
extended with PI type 1, and the FTL asks for 4 blocks a DATA request. These
plusargs change that:

- ``+BLOCKS=N`` sets the blocks of a DATA request
- ``+SEPARATE`` selects separate metadata
- ``+LBA_BYTES=4096`` selects 4096+8 blocks
- ``+NO_PI`` formats the namespace with PI type 0, so the metadata moves without a pass
- ``+FTL_FULL_BUFFER`` lets the FTL model take the whole 64 KiB buffer

The largest request the buffer holds is 126 blocks of 512+8 (65,520 bytes)
and 15 blocks of 4096+8. By default the FTL model keeps the last 4 KiB for
firmware, so its largest requests are 118 and 14 blocks. When it answers at
once it places requests line aligned, but a waiting request starts only once
a free run would take it at any dword skew. With ``+FTL_FULL_BUFFER`` it
takes the whole buffer and waits only for the run it will take, which a
request of the whole buffer needs. A real FTL has neither limit. Firmware
moves no data in this test.

``dv/tb/tb_hn_perf_probe.svh`` counts, while the test runs, every cycle
without an R beat by its first cause (the data mover's staging full, reads
open at the host, a burst waiting for a read ID, the FTL waiting for buffer
space, no request), and beside it the waits of the PI engine and the
tracker. The counts are printed as ``PROBE`` lines.

We traced the loss on the RTL of release 1.1 with the same sizes with and
without PI. These figures were taken by ``dv/run_tests.sh`` on a list of
the runs, not by a make target.

.. list-table:: 512+8 extended, release 1.1 RTL
   :header-rows: 1
   :widths: 20 20 20 40

   * - Blocks a request
     - Without PI
     - With PI
     - Largest cause with PI
   * - 1
     - 91.0%
     - 90.6%
     - R held for residue lines (7.2%)
   * - 4
     - 99.4%
     - 96.5%
     - R held (2.0%)
   * - 15
     - 94.5%
     - 90.8%
     - R held (5.6%)
   * - 32
     - 95.6%
     - 73.2%
     - FTL waiting for buffer space (24.1%)
   * - 118
     - 91.6%
     - 47.7%
     - FTL waiting for buffer space (50.1%)
   * - 126, whole buffer
     - 91.4%
     - 47.6%
     - FTL waiting for buffer space (50.1%)

Without PI the port stays at 91% or more, so the loss at 32 blocks and up
comes from the PI engine. The to-buffer pass started only once its request
had landed whole, so every request held its buffer space through its fill
and then through its whole pass, and the FTL model, which holds two or three
requests of 32 blocks and one of 118, waited for space. At small sizes the
loss was the data mover's own: the last beat of a burst whose dwords spill
into one more buffer line took the staging pool's write port for a second
cycle, and R was held for it. With 520-byte blocks nearly every burst
spills. The other candidates were small. Under 0.1% of the cycles without a
beat had a burst waiting for a read ID, the fill waited for a bank in under
3% of the cycles, and the lane waited for a bank grant in under 2%. The
tracker held DATA requests mostly at 1 block (84% of the cycles), because
all 32 PI slots were taken. It takes one DATA request in 4 cycles, and the
smallest request moves 17 beats, so its rate was not a limit.

The RTL now does the following:

- A burst of a request with a to-buffer pass keeps its read ID until every
  line of it is in the buffer. These bursts retire in issue order, and each
  retirement gives the PI engine the line below which its request has
  landed. The pass joins the lane's queue at its request's first landed
  burst, in landing order as before, and reads a line once it lies below
  that bound or the whole request has landed.
- An insert pass still waits until its request has landed whole, and a pass
  whose request ended with an error or was stopped ends before its next
  line. Its end goes out with the data mover's outcome, so both reach
  ``be_done`` as before.
- At most 32 bursts of requests with a pass are open at once. The pass reads
  in order and the host model answers any open read first, so each open
  burst adds to how far the pass trails the landed data.
- The residue line of a spilling last beat goes to one of two registers
  beside the staging pool in the same cycle, so R is no longer held for it.

.. list-table:: ``make test`` rows against the fast host, enterprise build
   :header-rows: 1
   :widths: 46 14 14 26

   * - Row
     - Blocks
     - R beats per cycle
     - Status
   * - ``top_perf_seq_write_fasthost_pi_b1_enterprise``
     - 1
     - 90.5%
     - passes
   * - ``top_perf_seq_write_fasthost_pi_enterprise``
     - 4
     - 96.3%
     - passes
   * - ``top_perf_seq_write_fasthost_pi_b15_enterprise``
     - 15
     - 92.1%
     - passes
   * - ``top_perf_seq_write_fasthost_pi_b32_enterprise``
     - 32
     - 96.6%
     - passes
   * - ``top_perf_seq_write_fasthost_pi_b126_enterprise``
     - 126, whole buffer
     - 76.0%
     - known issue
   * - ``top_perf_seq_write_fasthost_pi_b118_enterprise``
     - 118
     - 73.6%
     - known issue
   * - ``top_perf_seq_write_fasthost_pi_sep_b1_enterprise``
     - 1, separate
     - 95.7%
     - passes
   * - ``top_perf_seq_write_fasthost_pi_sep_b4_enterprise``
     - 4, separate
     - 97.5%
     - passes
   * - ``top_perf_seq_write_fasthost_pi_sep_b15_enterprise``
     - 15, separate
     - 96.3%
     - passes
   * - ``top_perf_seq_write_fasthost_pi_sep_b32_enterprise``
     - 32, separate
     - 96.5%
     - passes
   * - ``top_perf_seq_write_fasthost_pi_sep_b126_enterprise``
     - 126, separate, whole buffer
     - 76.3%
     - known issue
   * - ``top_perf_seq_write_fasthost_pi_sep_b118_enterprise``
     - 118, separate
     - 74.0%
     - known issue
   * - ``top_perf_seq_write_fasthost_pi_4k_sep_b1_enterprise``
     - 1 of 4096+8, separate
     - 96.6%
     - passes
   * - ``top_perf_seq_write_fasthost_pi_4k_sep_b4_enterprise``
     - 4 of 4096+8, separate
     - 96.7%
     - passes
   * - ``top_perf_seq_write_fasthost_pi_4k_sep_b15_enterprise``
     - 15 of 4096+8, separate, whole buffer
     - 75.2%
     - known issue
   * - ``top_perf_seq_write_fasthost_pi_4k_sep_b14_enterprise``
     - 14 of 4096+8, separate
     - 73.6%
     - known issue

Requests of 32 blocks of 4096+8 do not fit the buffer, so the 4096+8 rows
stop at 15 blocks. Without PI (``+NO_PI``) the 512+8 extended rows keep
94.5% to 99.8% at 1 to 32 blocks and 93.6% at 126 blocks. These five runs
were taken by ``dv/run_tests.sh`` on a list of the rows with ``+NO_PI``
added, not by a make target.

The largest requests still miss the target. A request that fills the buffer
lets the FTL start the next one only after its ``be_done``. When its last
burst lands, the pass still trails by the lines of the bursts that the host
answered late, up to 32 bursts of 16 lines, and it reads one line a cycle,
so the port waits for buffer space in about 20% of the cycles. Shrinking the
window further would cost the latency that the read IDs are there to cover.
A lane that checks faster than the port fills, or checks blocks out of
order, would be needed.

End-to-end data protection
--------------------------

The PI tests run in the enterprise build, and their ``_boot`` rows check
that the boot build has no table, resolves no format and leaves
``be_cmd.fmt`` and ``be_done.nvme_status`` at zero.

The models add:

- firmware model: ``ApbNsFmt`` writes and reads with byte strobes, the
  expected ``pslverr`` of refused values, and the table cleared at ``rst_ni``
- host driver (``tb_hn_host_pi.svh``): Read, Write and Compare with NSID,
  PRACT, PRCHK, ILBRT, LBAT, LBATM and MPTR, PRPs and SGLs over host bytes,
  host-generated PI interleaved or in an MPTR buffer, and a poison pattern in
  read buffers, so a failed read is seen to move nothing
- FTL model: the buffer laid out by ``be_cmd.fmt`` in whole blocks, read data
  with correct PI or with a planted guard, application tag or reference tag
  fault on chosen blocks, and after each write's ``DoneOk`` a check of data,
  host metadata and inserted PI in the buffer; every ``be_done.nvme_status``
  is checked
- reference model (``tb_pi`` in ``tb_hn_pkg``): format resolution, dispatch
  checks 5 and 6, the expected buffer image and host bytes of every request,
  and the per-block check results with the first failing block. The guard
  is a bitwise CRC-16, and the CRC of "123456789" is checked against D0DBh at
  the start of every PI test.

.. list-table::
   :header-rows: 1
   :widths: 20 52 28

   * - Test
     - Stimulus
     - Rules checked
   * - ``pi_table``
     - reserved bits, refused values, strobes, NSID 33, a controller reset and
       ``rst_ni``, every opcode and queue kind
     - Namespace formats
   * - ``pi_rand_mix``
     - 16 formats (512 B to 4 KiB, metadata 0 to 128 bytes, types 0 to 3, PI
       first and last, extended and separate), random PRACT, PRCHK and LBATM,
       PRP and SGL data, planted faults and escapes, back-pressure. Seeds 1
       to 3, and seed 4 on the memory macros.
     - every byte moved, every status, every ``be_done``
   * - ``pi_checks``
     - each check failing at the first, a middle and the last block of the
       middle of three DATA requests, PRCHK bits one at a time, every escape
       and near miss, a reference tag wrap, insert and strip, an AXI error on
       the metadata run
     - check order, first failing block, escapes, insertion
   * - ``pi_dispatch``
     - check 5 for each of its five opcodes, check 6 with MPTR bits 1, 2 and 3
       and PSDT 10b, PRP and SGL data, both directions
     - Dispatch checks 5 and 6
   * - ``pi_no_format``
     - Dataset Management, vendor commands with lengths that are not whole
       blocks, Flush and Identify on namespaces of every format
     - only Read, Write and Compare resolve a format
   * - ``pi_host_pages``
     - extended transfers that need one more page in host bytes, with PRP
       lists and SGLs, 504 blocks of 512+8 and a host total over 256 KiB
     - host-byte conversion, the 256 KiB limit
   * - ``pi_protocol``
     - DATA requests that are not whole blocks, run past the buffer in
       metadata bytes, or exceed 256 KiB of host bytes
     - ``DoneReject``, ``EvtProtocol`` causes 4 and 5, recovery
   * - ``pi_fmt_rewrite``
     - NSID 2 rewritten through four formats under traffic
     - ``be_cmd.fmt`` is an entry in force between the doorbell and
       ``be_cmd``, and the data follows it
   * - ``pi_reset``
     - four controller resets with PI requests open in both directions
     - one ``be_done`` per DATA request
   * - ``pi_type0``
     - PRACT and PRCHK on metadata namespaces of PI type 0, both directions
     - nothing checked, metadata moved as it is
   * - ``pi_abort``
     - Abort and Delete I/O SQ with PI requests open
     - requests end with their own outcome
   * - ``pi_mps``
     - page sizes 16, 64, 8 and 4 KiB across controller resets with PI traffic
     - PRP rules in host bytes at every *P*
   * - ``pi_big``
     - 64 blocks of 4096+128 separate (256 KiB and 8 KiB of metadata), 409
       blocks of 512+128 extended with a reference tag fault
     - the largest transfers
   * - ``pi_slots``
     - up to 44 write requests open at once
     - more than 32 requests competing for passes

``tb_hn_pi`` (``dv/unit/pi``) tests the PI engine alone against its own
model of the buffer and the data mover: every data size and metadata size,
types 1 to 3, PI first and last, extended and separate, both directions,
PRACT set and clear, all eight PRCHK values against a clean block and each
single fault, ``buf_addr`` at all 8 dwords of a line with blocks, PI tuples
split across lines, each check failing at the first, a middle and the last
block, every escape, the slot limit, random back-pressure and bank
conflicts, six controller resets with both lanes inside a pass, and
``rst_ni`` in mid-traffic. It checks every output field, every buffer write
(only PI dwords of requests being inserted, with the model's value), that
each line of a pass is read once, and the lane rate: 1.000 lines per cycle
per lane on long requests, alone and with both lanes at once, and 0.936
lines per cycle with 512+8 inserts, whose PI writes share the lane's port.
``unit_pi_ent_macro`` runs the same test with the slot table on the memory
macro models. At the top level ``pi_rand_mix`` and ``pi_checks`` also run
from a random initial state of ``hn_top`` (``top_pi_random_init_enterprise``,
``top_pi_checks_random_init_enterprise``).

``cg_pi_cmd``, ``cg_pi_err``, ``cg_pi_escape``, ``cg_pi_dispatch`` and
``cg_pi_req`` in ``tb_hn_cover`` sample the format, PI type, location,
layout, PRACT and each PRCHK bit of every command, each check failure at
the first, a middle and the last block in both directions, each escape,
each dispatch failure, and bypassed, checked and inserted requests.

Interrupt engine
----------------

``tb_hn_intr`` (``dv/unit/intr``) stands in for the completion engine and
the manager port. It keeps a cycle stamp, stamps each entry with the cycle
of its write response and hands it over three cycles later, unless a test
asks for another age. Its model counts entries per vector, and it checks the table, PBA,
masks, coalescing, the timer under an entry in every cycle and, in the
enterprise build, vectors moved between functions.

The ``unit_intr_due_bursts`` rows (both builds) run bursts of entries in
consecutive cycles on vector 0, on a vector with coalescing disabled and on a
vector with THR 2 and the timer stopped: six and then one entry, then five,
two and one, then 20 rounds of one to nine entries on each beside single
entries on the other vectors. A second pass repeats this with the message
port ready in about one cycle of three, at random, so that due messages queue
up. The testbench records the cycle of each write response and of each first
offer, and replays them by the counting rule of the specification
(Interrupts): an entry returned before an offer is covered by the due
message, and one returned in or after the offer cycle counts towards the
next. The number of messages must match the replay, no message may go out
with no entry due, and no entry may wait to be taken.

The ``unit_intr_entry_age`` rows (both builds) hand over, at every age from
1 to 8, an entry returned one cycle before a message's first offer and one
returned in that cycle, then bursts of random ages on 8 vectors with the
message port always ready and then ready at random. Message counts are
checked against the same replay, with the entries sorted by return cycle.

PRP and SGL engine
------------------

``tb_hn_prp`` (``dv/unit/prp``) drives the engine's request, hint and tag
free ports and answers its list reads from a host model. Besides its random
traffic, in which every second page-size pass frees each command's tag 4 to
40 cycles after its last request, it checks the list hints: a hint reads the
whole list before any request and a later request reads nothing more, a 33rd
hint finds no free context and is dropped, a spent context takes a new hint,
and an AXI error on a hinted read fails only the requests past the failed
beat. Where a hinted list ends on the last qword of a list page, the model
expects that qword unread before the first request and read alone by it.
The ``unit_prp_tag_free`` rows (both builds) free a hinted command with
no request, and one run to its end, then take the tag through 15 more
generations, so the next command of the same tag and generation must get its
own list (in the enterprise build also after an SGL walk). They also free a
command with its list read open (no read of that list more than three
cycles after the free), a hint waiting at the input, and hints between the
input and placement, alone and after four other frees.

The ``unit_prp_short_hint`` rows (both builds, also run inside ``unit_prp``
and ``unit_prp_ent``) hint fewer bytes than the requests move, as a hint of
512-byte blocks does for an FTL with larger blocks. The first case is 24
blocks of 4 KiB with PRP1 at a page start and PRP2 at offset FF0h, so the
hint counts two entries and the qword at FF8h is the pointer to the second
list page. The other cases place the end of the hint's count on the last
qword of the first, second or third list page, after 0, 1, 2, 3 or 5 entries
on that page, with a first list page that holds only its pointer among them.
That qword is the pointer to the next list page in about half the cases
and the last entry of the request's list in the others. Every case runs in
both directions at a page size of 4 KiB, and subsets run at 8, 16 and
64 KiB, because a request moves at most 256 KiB. A hint of two pages needs
no list and reads nothing.

The requests follow in one of four ways. In the first three the engine is
let go idle after the hint, and the model walks the host's list as far as
the hint counts. The lines of the hint's entries and page pointers, without
the held qword, must have been read once each and no other list line at all,
and the engine must stay idle for 100 more cycles. Then come:

- the first request, drained, and idle again, after which every list line
  has been read once, the held qword's line twice if the hint read it for an
  earlier qword, and the later requests read nothing
- requests of four pages back to back in offset order
- requests of random size and order back to back

In the fourth way the first request comes 0 to 39 cycles after the hint, so
that in some cases it parks while the hint reads its first list page.

Every list read must lie between the first and the last list qword of one
list page, and every descriptor must carry the host address that the model's
entries give.

Mutants m88 to m99 (chosen, not drawn) put faults on the lines of
``hn_prp_fill`` and ``hn_prp_cache`` that hold the last qword back: the
held compare, the read length, the held flag of a read and its end, and the
setting and clearing of the firm and held flags. The short hint rows kill
all twelve, five of them (m88, m92, m97, m98 and m99) by assertions of the
design.

Data read pacing
----------------

``tb_hn_dma_pace`` (``dv/unit/dma``) drives the data mover's pacing alone,
as the read engine does: it issues reads of random length on free IDs
whenever the pacing allows, and a host model answers each after a latency
drawn from a range, one beat a cycle, with due reads picked at random and 3%
of cycles left without a beat. An ID issues again no sooner than two cycles
after its last beat, as the read engine's free list returns it. The model
times each read whose first beat follows a cycle without a beat, modulo
8,192 cycles, and keeps the limit of the specification (Host memory
manager): the first time, then the mean of each group of 16, plus 128 beats.
In every cycle it checks that a read issues only with fewer open beats than
the limit, and that the pacing holds reads back only at the limit or above.
The engine's times run a few cycles over the model's, because it stamps them
behind its own stages, so both checks allow 4 beats, and for 8 cycles after
a new limit either the old or the new one holds.

The rows run 3,000 reads of 12 to 16 beats at 533 cycles
(``unit_dma_pace``), of 1 to 16 beats at 100 to 900 cycles
(``unit_dma_pace_spread``) and at 4 to 40 cycles with one cycle in ten idle
(``unit_dma_pace_short``), and 600 reads of 16 beats at 9,000 cycles, which
the engine counts as 808 (``unit_dma_pace_wrap``). Each fails with fewer
than 32 timed reads, if the pacing never held a read back, or if no read
issued within 16 beats of the limit.

SR-IOV virtual functions
------------------------

SR-IOV lands in layers, and we test each layer at the top level as it lands.
The first layer holds the partition table and the SR-IOV registers of the
firmware port, the BAR0 registers, doorbells and CMB window of every function,
and the MSI-X table and PBA of every function with the vector initializer. A
VF cannot be enabled in it, so its tests drive VFs through their registers and
tables while the PF carries all the traffic. Tests of later layers that we
have written stand in the list as known issues, each with the part it waits
for, and the rest of the plan is below them.

Models
~~~~~~

- Host driver. ``bar_write`` and ``bar_read`` take the function of the access
  and drive it on ``s_axi_awuser_i`` and ``s_axi_aruser_i``, and
  ``tb_hn_fn.svh`` adds 32- and 64-bit accesses of any function. The whole
  driver can act as one function (``host_fn``), with its own queues, data
  pages, vectors and queue and vector counts. It drives one function at a
  time.
- Host memory. Every 4 KiB frame belongs to one function, the PF unless the
  driver allocated it while acting as a VF. Every AR and AW is checked:
  ``m_axi_aruser_o`` or ``m_axi_awuser_o`` must name the owner of its first
  byte. The check is always on, so every existing test checks that PF traffic
  carries function 0.
- MSI-X capture. ``msix_fn_o`` must name the function the driver acts as, and
  that function's bits of ``cfg_msix_enable_i`` and ``cfg_msix_mask_i`` must
  allow the message. The testbench drives the PF's bits from the existing
  enable and mask controls and every VF's bits from controls of its own.
- FTL model. ``be_cmd.fn`` must name the driver's function. Shutdown ACKs
  carry ``ack_fn``, and ``CtlFlushFn`` is answered with its ACK when the model
  holds no command of that function. With commands held it fails, because
  the flush of commands in flight is not modelled yet.
- Firmware model. ``ApbMbxTag`` must carry SQID 0 and the driver's function,
  and a VF's mailbox command one of its own admin tags. Each event keeps its
  function from ``ApbEvtCode`` bits 20:16, and each acknowledged reset event
  its ``ApbRstStatus``.
- ``cfg_flr_done_o`` may pulse only on a function whose ``cfg_flr_i`` is high,
  and never in the boot build. This check is always on.
- Reference model. The partition table applies the six refusal rules in
  order and gives the expected ``pslverr`` of every commit and the entries
  read back. The register view keeps CC, AQA, ASQ and ACQ of every function
  and the values that CAP, VS and CRTO must read in all of them. The MSI-X
  table is kept by physical vector, a function's vector *v* is *V0* + *v*,
  reads past *NV* give 0, writes past it are dropped, and an accepted commit
  returns its new vectors to masked with address and data 0. The admin
  engine model takes the Number of Queues maximum and the vector count from
  the entry of the driver's function.

Tests of the first layer
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test (``top_NAME_enterprise``)
     - Stimulus
     - Rules checked
   * - ``sriov_apb_fields``, also ``_boot``
     - ``ApbRstStatus`` and ``ApbId`` before firmware runs, reset values of the
       staged and committed entries, status words, ``ApbFnArb`` and
       ``ApbFnCoalesce`` of every function, ``ApbArb`` and ``ApbCoalesce`` as
       function 0, byte strobes on a staged register, writes to the read-only
       entries, holes of the SR-IOV range, then the function of a PF event.
       The boot row checks that every SR-IOV address answers ``pslverr``.
     - Firmware APB
   * - ``sriov_boot_inputs`` (``_boot`` only)
     - BAR0 accesses with the user fields set, then the FLR input raised for
       2,000 cycles under traffic
     - the boot build ignores the function inputs
   * - ``sriov_partition``, also at 64 queue pairs (``_ioq64``)
     - each refusal alone with its boundary (minimum counts, the pool ends,
       overlaps of pairs and of vectors, adjacent entries, an entry moved over
       its own, empty entries, limit sums at and one over the I/O tags), the
       PF enabled and a VF with CC.EN 1, a commit held while an initializer of
       480 vectors runs, review row 19 (a limit of 256 for every function),
       and rule 1 where there are fewer than 32 functions
     - Partition, Requests that meet
   * - ``sriov_bar0_view``
     - reset values, random CC, AQA, ASQ and ACQ in every function, the PF's
       CMB registers and window beside VF writes, reserved, doorbell and
       unmapped addresses, VF writes while the PF runs traffic
     - BAR0, Controller registers
   * - ``sriov_cmb_window``
     - review row 20: PF entries written to an SQ in the CMB, VFs write
       across their own CMB window at the same offsets, then the PF rings and
       every fetched entry must be the PF's
     - BAR0, Isolation
   * - ``sriov_doorbell``
     - PF on 5 queue pairs: tail and head doorbells at and past *NQ* up to
       ``NumIoQueues``, and past it. VFs ring doorbells, the PF's SQ 1 among
       them, while disabled.
     - Doorbells, ``EvtBadDoorbell`` with its function
   * - ``sriov_msix_table``
     - PF and three VFs: the initializer after each commit, every dword of
       every vector of each function and past its count, the last vector of
       the table, PBA reads, PF interrupts after the VF writes, and review row
       21 (vectors that VF 2 programmed and unmasked moved to VF 1)
     - MSI-X table and PBA, Partition
   * - ``sriov_msix_enable``
     - PF interrupts with every VF disabled and masked, then with the PF's own
       Function Mask and MSI-X Enable holding them while the VFs allow theirs
     - Interrupts per function
   * - ``sriov_vector_cd``
     - CD of a PF vector set in ``ApbVecCd`` gives a message per entry. The PF
       is reset and its entry committed again, and then, with THR 3 and the
       timer stopped, the fourth entry sends the first message.
     - Partition (the initializer clears CD), Interrupts
   * - ``sriov_empty_enable``
     - CC.EN of the PF on an empty entry
     - ``EvtBadEnable`` bit 5, function 0
   * - ``sriov_vf_empty_enable``
     - CC.EN of two VFs on empty entries, one with AQA 0, then PF traffic
     - CSTS.CFS of the VF, ``EvtBadEnable`` with its function
   * - ``sriov_first_cycle``
     - ``rst_ni`` in mid-traffic after commits and VF register writes, then a
       VF read of CAP, a VF write of AQA and an APB read of the PF's entry
       offered in the first cycle after release
     - reset values of every function, Power-on reset
   * - ``sriov_rand_regs``, seeds 1 to 3
     - random commits (valid and breaking any rule), register writes and
       reads of any function, table writes and reads within and past the
       counts, ``ApbFnArb`` and ``ApbFnCoalesce``, then PF traffic when the
       run leaves the PF a usable entry
     - Partition, BAR0 and the MSI-X table against the model
   * - ``sriov_rand_beside_pf``, seeds 1 and 2
     - 400 PF commands on three queue pairs with interrupts, while disabled
       VFs commit random entries (some over the PF's), write and read their
       registers, tables and PBA, and ring doorbells
     - Isolation of the PF's queues, vectors and messages

   * - ``sriov_cq_vector``
     - a known issue. The PF on Q0 0, NQ 9, V0 0 and NV 9, committed while
       disabled, then Create I/O CQ 3 with IV 9 and IEN 1, CQ 4 with IV 9 and
       IEN 0, and CQ 5 with IV 8 and traffic on it
     - Invalid Interrupt Vector for IV 9 with either IEN and Success for IV 8
       (Create I/O Completion Queue, check 10)

Tests of later layers
~~~~~~~~~~~~~~~~~~~~~

These rows are listed as known issues, each with the part that is missing.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test (``top_NAME_enterprise``)
     - Stimulus
     - Waits for
   * - ``sriov_vf_io``
     - the driver acts as a VF on 8 pairs and vectors: enable, Identify,
       Number of Queues (default, Set of 1000, current), Create with QIDs and
       CQIDs at and past the allocation and IV at and past *NV*, a doorbell
       at *NQ*, random traffic, Delete
     - VF enable, queues, fetch and data
   * - ``sriov_pf_offset``
     - the same on the PF with its entry at pair 16 and vector 20
     - the admin pair and the Create and Delete QIDs translated by the entry
   * - ``sriov_flr_idle``
     - FLR of an idle VF beside PF traffic, held by firmware to check the
       in-reset status and a refused commit, then two FLRs in one cycle and
       two a cycle apart
     - Function reset: ``CtlFlushFn``, the reset event, the clear and
       ``cfg_flr_done_o``
   * - ``sriov_vf_enable_clear``
     - FLR of every VF in one cycle under PF traffic
     - Function reset
   * - ``sriov_limit``
     - the PF on an in-flight limit of 4 with 24 I/O commands held by the
       FTL, then an Identify at the limit
     - the in-flight limit in the fetch

Results
~~~~~~~

We ran every row above in the simulator. On the RTL before the first layer
every first-layer row failed at its first per-function access or partition
commit, except ``sriov_boot_inputs_boot``, which passed. On the RTL of the
first layer all 19 first-layer rows pass, and the five later-layer rows fail
for the parts they wait for: the VF never sets CSTS.RDY (``sriov_vf_io``), the
PF's Identify on an entry at pair 16 is never completed
(``sriov_pf_offset``), an FLR gives no ``CtlFlushFn``, reset event or
``cfg_flr_done_o`` pulse (``sriov_flr_idle``, ``sriov_vf_enable_clear``), and
24 commands are fetched against a limit of 4 (``sriov_limit``).
``sriov_cq_vector`` fails on the present RTL, because Create I/O CQ with IV 9
and either IEN completes with Success on a PF of 9 vectors. The existing
top-level rows of both builds pass with the new checks, before and after the
first layer, except the six sequential write rows with PI that are listed as
known issues and miss their target. The testbench passes a Verilator lint of both builds, but
Verilator has not run the new rows, and the gate-level runs have not been
made with it.

Planned tests
~~~~~~~~~~~~~

The rest of the plan is not written yet. ``sriov_translate`` is covered by
``sriov_doorbell``, ``sriov_msix_table``, ``sriov_empty_enable`` and
``sriov_vf_io``, ``sriov_cmb_window`` and ``sriov_vector_move`` by the rows
above, and ``sriov_limits`` in part by ``sriov_partition`` (the sums) and
``sriov_limit`` (one function at its limit).

.. list-table::
   :header-rows: 1
   :widths: 20 52 28

   * - Test
     - Stimulus
     - Rules checked
   * - ``sriov_rand_mix``
     - ``rand_mix`` on 8 functions at once with random partitions, CC values
       and queue shapes, PRP and SGL data, back-pressure
     - all invariants per function, AXI user on every transaction
   * - ``sriov_mps``
     - functions with 4 KiB and 64 KiB pages and all entry sizes side by side,
       PRP-list queues in each
     - per-function CC fields in the data path
   * - ``sriov_ams``
     - round robin in some functions and weighted round robin in others, one
       function at its in-flight limit with admin commands pending
     - two-level pick, each function's AMS
   * - ``sriov_msix``
     - per-function MSI-X Enable and Function Mask, vector masks and
       coalescing per function
     - Interrupts per function, ``msix_fn_o``
   * - ``sriov_fatal``
     - AXI errors on a VF's SQ fetch, page walk and CQ entry write, protocol
       violations on a VF's tag, a ``kind`` 3 response, with other functions
       running
     - which function's CSTS.CFS is set, other functions unaffected, the
       failed fetch's entries retired
   * - ``sriov_reset_steps``
     - CC.EN clear and FLR of a VF held at each of steps 1 to 5 by the FTL
       model and firmware model, with commands at every place of the table,
       DATA requests open and partly issued, waiting posts and Deletes
     - Function reset, each item's outcome, one ``be_done`` per DATA request
   * - ``sriov_reset_drain``
     - reset of a VF with a full admin CQ and waiting entries, with posts held
       by a CQ write error, and with a PRP-list CQ waiting for a page address
     - the drain, ``cfg_flr_done_o``
   * - ``sriov_two_resets``
     - two and then all functions stopping at once, in the same cycle and
       overlapping, a reset joined by an FLR, CC.EN = 1 during a reset
     - order of reset events, flushes and step 4
   * - ``sriov_pf_reset``
     - CC.EN clear and FLR of the PF while VFs run
     - the VFs unaffected
   * - ``sriov_shutdown``
     - normal and abrupt shutdown of one function while the others run
     - Shutdown per function
   * - ``sriov_delete_wait``
     - Deletes of SQs in many functions with the FTL holding its flush ACKs,
       while another function creates and deletes queues
     - waiting Deletes, no admin engine stall
   * - ``sriov_limits``
     - limit sums at and over the I/O tags, a function held at its limit by a
       slow FTL while another runs at full rate
     - in-flight limits
   * - ``sriov_admin_tags``
     - every function holding its Asynchronous Event Requests at firmware
       while each creates and deletes queues
     - admin tags per function
   * - ``sriov_races``
     - a partition commit against CC.EN = 1, doorbells and CQ entry writes
       against the start of their function's reset, ``CtlFlushSq`` before and
       after ``CtlFlushFn``
     - Requests that meet

Cover points are printed as ``COVER`` lines at the end of each test and
are not yet covergroups of ``tb_hn_cover``. The first layer's rows count
every ``part_refused_*`` point but ``part_refused_in_reset``, and
``part_commit_held``, ``xlate_db_queue``, ``xlate_msix_past``,
``xlate_empty_enable``, ``fn_msix_function_masked`` and ``fn_msix_disabled``.
The later-layer rows count ``part_refused_in_reset``, ``xlate_create_qid``,
``xlate_create_iv``, ``fn_two_stops_same_cycle``, ``fn_vf_enable_clear`` and
``fn_at_limit``. The plan's cover points:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Event
   * - ``part_refused_enabled``, ``part_refused_in_reset``,
       ``part_refused_minimum``, ``part_refused_pool_end``,
       ``part_refused_overlap``, ``part_refused_limit_sum``,
       ``part_refused_function``
     - a commit refused for that reason alone
   * - ``part_commit_held``
     - a commit held while the vector initializer runs
   * - ``xlate_db_queue``, ``xlate_create_qid``, ``xlate_create_iv``,
       ``xlate_msix_past``, ``xlate_empty_enable``
     - each translation error
   * - ``fn_reset_step_N``, ``fn_flr_step_N`` (*N* 1 to 5)
     - a CC.EN clear reset or an FLR seen in step *N* with commands, DATA
       requests, waiting posts and a waiting Delete of the function
   * - ``fn_reset_drain_admin``, ``fn_reset_drain_page``,
       ``fn_reset_drain_fatal``
     - a post retired by the drain, by kind of wait
   * - ``fn_two_stops_same_cycle``, ``fn_flr_joins_reset``
     - two functions starting their resets in one cycle, an FLR joining a
       reset
   * - ``fn_ams_rr``, ``fn_ams_wrr``
     - functions of both arbitration modes fetching at once
   * - ``fn_msix_function_masked``, ``fn_msix_disabled``
     - a message held by one function's mask or enable while another's goes
   * - ``fn_fatal_fetch``, ``fn_fatal_cpl``, ``fn_fatal_walk``,
       ``fn_fatal_protocol``
     - a VF's fatal error by cause, with another function running
   * - ``fn_at_limit``
     - a claim capped by the function's in-flight limit
   * - ``fn_vf_enable_clear``, ``fn_pf_reset_vfs_running``,
       ``fn_shutdown_one``
     - those events under traffic of other functions
   * - ``fn_flush_sq_after_flush_fn``
     - a ``CtlFlushSq`` offered after the ``CtlFlushFn`` of its function

Targets on functions, printed as ``FIGURE`` lines like the others:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Test
     - Target
   * - idle latencies of a VF
     - ``sriov_latency``
     - as ``latency``
   * - cycles per command, 4 KiB random reads over 8 functions of 8 queues
     - ``perf_sriov_rand_read``
     - 170
   * - weighted class shares inside one function while the others saturate
     - ``sriov_wrr``
     - within 3%
   * - shares of saturating functions with equal depths and batches
     - ``sriov_fn_shares``
     - within 3%
   * - a function reset and an FLR with 1,000 commands in flight across
       functions
     - ``sriov_reset_load``
     - every other function's commands completed once and correctly

Each planned test gets a top-level row ``top_NAME_enterprise`` with a
``_boot`` row where the build matters.

Coverage
--------

``make coverage`` runs the whole test list in Verilator: the unit tests, the
proof properties run as simulation and the top-level tests of both builds.
``dv/vlt_run.sh`` builds each file list, top and set of ``+define+`` options
of the list once, with ``--coverage-line --coverage-user``, and runs every
test of that build with its own seed (``+verilator+seed+N``) and plusargs, up
to ``nproc`` at a time. The coverage files of all runs are merged with
``verilator_coverage``, and ``dv/cov_report.py`` reports them per unit. The
run prints one PASS or FAIL line per test and per check and ends with
``N passed, N failed``. It fails when a test fails (a test that does not
build, crashes or times out fails too), when line or branch coverage of
``rtl/`` is below 90%, when a covergroup bin is neither hit nor waived, or when
a waiver matches nothing. A test listed as a known issue is reported but does
not fail the run, as in ``make test``. Because the top-level tests already run
in the simulator under ``make test``, this run is the one Verilator run of the
list.

- Only files under ``rtl/`` count. Testbench and proof harness files are left
  out of the instrumentation by ``dv/vlt_cover.vlt``.
- A line counts when a line coverage point covers it, and it is hit when one
  of its points is. Branch coverage counts the arms of ``if``, ``case`` and
  the conditional operator as Verilator gives them, where an ``if`` without
  ``else`` has an empty else arm.
- Both builds and every unit test add to the same points, so a line in a
  generate branch that one build leaves out counts only in the build that has
  it.
- Exclusions are listed in ``dv/coverage_waivers.txt``, one a line with its
  reason, and the report counts them apart.
- The run takes the test list without two kinds of row. The rows on the
  memory macro models are left out, because the macro arrays differ from the
  flop arrays only inside the RAM wrappers, so the macro arrays themselves are
  not in the figures. ``qwrap_max`` is left out because its two wraps of
  65,536-entry queues take most of an hour in the coverage build, and
  ``qwrap`` wraps queues there. The random read measurement runs 500
  commands instead of 20,000.
- When ccache is installed, the Verilator runtime compiles once per run
  instead of once per build.

Covergroups
~~~~~~~~~~~

``tb_hn_cover`` samples the cover points of the plan as covergroups with
explicit bins and plain crosses. Every sample is taken at the falling edge
before the handshake, so the models have not yet updated their state for it.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Covergroup
     - Sampled at
     - Coverpoints and bins
   * - ``cg_fetch``
     - fetch AR
     - entries in the batch (1, 2 to 7, 8), batch ends at the last slot, slot
       0 after the queue has wrapped, admin or I/O queue, and the cross of
       batch size and queue end
   * - ``cg_cq_entry``
     - first W beat of a CQ entry write
     - phase (0, 1), entry size (16, 32 bytes), CQ full after the write,
       status (success, Command Abort Requested, Command Aborted due to SQ
       Deletion, Data Transfer Error, Invalid Field in Command, other error),
       admin or I/O CQ, crosses of phase with size and of full with queue
   * - ``cg_cmd``
     - ``be_cmd`` of a read or write
     - direction, data pointer shape (PRP1 only, PRP1 and PRP2, PRP list,
       PRP list chained across list pages, SGL), PRP1 offset, and the cross of
       direction and shape
   * - ``cg_sgl``
     - ``be_cmd`` with an SGL
     - segments behind SGL1 (data block in SGL1, 1, 2, 3 or more)
   * - ``cg_read``
     - R beat
     - SLVERR, beat of another ID while a burst is open, and their cross
   * - ``cg_list``
     - AR of a data PRP list, a queue list at create or a queue page walk
     - client, burst holding the last entry of a list page, and their cross
   * - ``cg_done``
     - ``be_done``
     - status (ok, transfer error, aborted)
   * - ``cg_ctl``
     - ``be_ctl``
     - abort, flush SQ, flush all, shutdown, abrupt shutdown
   * - ``cg_msix``
     - first cycle of an MSI-X offer
     - taken at once or held by ``msix_ready_i``
   * - ``cg_pba``
     - BAR0 read data of the PBA
     - a bit set or all clear

Figures
~~~~~~~

The figures below are from ``make coverage`` on the RTL of release 1.1, run
with ``JOBS=4`` on an eight-core machine that was running ``.ci/run``,
``make formal-release`` and a layout beside it. All 173 runs passed and the
three coverage checks passed, so the run ended with ``176 passed, 0 failed``.
The run took 4,121 s of wall clock. The two top-level builds took 267 s
(enterprise) and 181 s (boot), and the longest runs were
``top_qlist_wrap_enterprise`` (2,088 s), ``top_sq_sleep_enterprise`` (389 s)
and ``top_list_cq_order_enterprise`` (370 s). The two PI rows from a random
initial state were added to the list after this run.

It gave 99.4% of lines (6,215 of 6,253) and 98.1% of branch arms
(2,698 of 2,749), and every one of the 191 covergroup bins was hit, the 100
bins of the five PI covergroups among them. Eleven lines and eleven branch
arms are waived in ``dv/coverage_waivers.txt`` and left out of these counts.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 12

   * - Unit
     - Lines hit
     - Branch arms hit
     - Waived lines / arms
   * - ``arb``
     - 239 of 239 (100.0%)
     - 96 of 96 (100.0%)
     - 0 / 0
   * - ``beif``
     - 339 of 341 (99.4%)
     - 157 of 162 (96.9%)
     - 0 / 0
   * - ``buf``
     - 74 of 74 (100.0%)
     - 29 of 29 (100.0%)
     - 0 / 0
   * - ``cmb``
     - 167 of 167 (100.0%)
     - 55 of 57 (96.5%)
     - 0 / 0
   * - ``common``
     - 60 of 60 (100.0%)
     - 42 of 42 (100.0%)
     - 0 / 0
   * - ``cpl``
     - 345 of 347 (99.4%)
     - 174 of 177 (98.3%)
     - 0 / 0
   * - ``dma``
     - 441 of 441 (100.0%)
     - 175 of 176 (99.4%)
     - 0 / 0
   * - ``fetch``
     - 540 of 540 (100.0%)
     - 234 of 234 (100.0%)
     - 2 / 2
   * - ``intr``
     - 203 of 204 (99.5%)
     - 91 of 92 (98.9%)
     - 0 / 0
   * - ``mport``
     - 67 of 67 (100.0%)
     - 36 of 36 (100.0%)
     - 9 / 9
   * - ``pi``
     - 561 of 561 (100.0%)
     - 210 of 210 (100.0%)
     - 0 / 0
   * - ``prp``
     - 998 of 1,001 (99.7%)
     - 416 of 421 (98.8%)
     - 0 / 0
   * - ``qctx``
     - 725 of 735 (98.6%)
     - 262 of 272 (96.3%)
     - 0 / 0
   * - ``qm``
     - 539 of 554 (97.3%)
     - 261 of 271 (96.3%)
     - 0 / 0
   * - ``regs``
     - 203 of 204 (99.5%)
     - 129 of 130 (99.2%)
     - 0 / 0
   * - ``rst``
     - 179 of 182 (98.4%)
     - 118 of 127 (92.9%)
     - 0 / 0
   * - ``top``
     - 4 of 4 (100.0%)
     - 4 of 4 (100.0%)
     - 0 / 0
   * - ``trk``
     - 531 of 532 (99.8%)
     - 209 of 213 (98.1%)
     - 0 / 0
   * - overall
     - 6,215 of 6,253 (99.4%)
     - 2,698 of 2,749 (98.1%)
     - 11 / 11

The waived lines are the nine case arms at lines 108 to 113 and 119 to 121
of ``hn_mport.sv``, in ``ar_client_owns`` and ``aw_client_owns``, which
every R and B beat passes through, and the two ``if`` arms at lines 79 and 80
of ``hn_fetch_room.sv``. Each arm ends in ``return``, and Verilator 5.052
places the arm's count after the jump that the ``return`` becomes, so the
count is never reached. A separate Verilator build with the options of
``dv/vlt_run.sh`` showed it: a function whose case arms end in ``return``
had none of its arms counted, whether its argument was a constant loop index
or a signal, and the same function with each arm assigning a result had
every arm counted with both kinds of argument.

The line and branch holes of the run are in these files, and the full list
is written to ``holes.txt`` in the build folder:

- ``rtl/beif/hn_beif_apb.sv`` 386, 391, 489, 501, 502
- ``rtl/cmb/hn_cmb.sv`` 268, 376
- ``rtl/cpl/hn_cpl.sv`` 593, 774
- ``rtl/cpl/hn_cpl_wait.sv`` 258
- ``rtl/dma/hn_dma.sv`` 141
- ``rtl/intr/hn_intr.sv`` 545
- ``rtl/prp/hn_prp_fill.sv`` 152, 224
- ``rtl/prp/hn_prp_sgl.sv`` 274, 317, 535
- ``rtl/qctx/hn_qctx_cqpipe.sv`` 333 to 335, 390, 452, 453
- ``rtl/qctx/hn_qctx_pagewalk.sv`` 241
- ``rtl/qctx/hn_qctx_pick.sv`` 43 to 45
- ``rtl/qctx/hn_qctx_sqpipe.sv`` 570, 656, 657
- ``rtl/qctx/hn_qctx_walk_step.sv`` 58
- ``rtl/qm/hn_qm.sv`` 441, 448, 449, 487, 488, 506, 507, 517, 518, 546, 547, 580
- ``rtl/qm/hn_qm_check.sv`` 271, 272
- ``rtl/qm/hn_qm_walk.sv`` 253, 264
- ``rtl/regs/hn_regs.sv`` 494
- ``rtl/rst/hn_rst.sv`` 214, 216, 217, 228, 323, 326, 329, 349, 474
- ``rtl/trk/hn_trk_update.sv`` 178, 196, 242, 320

Covergroup bins of the same run:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Coverpoint or cross
     - Bins and their counts
   * - ``cg_cmd.cp_dir``
     - from_host 9,833, to_host 12,124
   * - ``cg_cmd.cp_offset``
     - offset 8,269, page 13,688
   * - ``cg_cmd.cp_shape``
     - chained_list 875, list 3,282, prp1 13,198, prp2 4,167, sgl 435
   * - ``cg_cmd.x_dir_shape``
     - from_host_x_chained_list 459, from_host_x_list 1,656, from_host_x_prp1 5,385, from_host_x_prp2 2,114, from_host_x_sgl 219, to_host_x_chained_list 416, to_host_x_list 1,626, to_host_x_prp1 7,813, to_host_x_prp2 2,053, to_host_x_sgl 216
   * - ``cg_cq_entry.cp_bytes``
     - bytes16 172,509, bytes32 281,617
   * - ``cg_cq_entry.cp_full``
     - full 3,918, room 450,208
   * - ``cg_cq_entry.cp_phase``
     - one 246,689, zero 207,437
   * - ``cg_cq_entry.cp_queue``
     - admin 3,236, io 450,890
   * - ``cg_cq_entry.cp_status``
     - abort_requested 44, abort_sq_deleted 362, data_xfer_error 126, invalid_field 132, other_error 872, success 452,590
   * - ``cg_cq_entry.x_full_queue``
     - full_x_admin 34, full_x_io 3,884, room_x_admin 3,202, room_x_io 447,006
   * - ``cg_cq_entry.x_phase_bytes``
     - one_x_bytes16 96,729, one_x_bytes32 149,960, zero_x_bytes16 75,780, zero_x_bytes32 131,657
   * - ``cg_ctl.cp_kind``
     - abort 47, flush_all 260, flush_sq 109, shutdown 5, shutdown_abrupt 4
   * - ``cg_done.cp_status``
     - aborted 1,759, ok 94,972, xfer_err 1,400
   * - ``cg_fetch.cp_at_end``
     - inside_queue 203,589, queue_end 1,107
   * - ``cg_fetch.cp_count``
     - eight 7,720, one 87,912, some 109,064
   * - ``cg_fetch.cp_queue``
     - admin 3,205, io 201,491
   * - ``cg_fetch.cp_wrap``
     - after_wrap 1,062, first_lap 203,634
   * - ``cg_fetch.x_count_end``
     - eight_x_inside_queue 7,675, eight_x_queue_end 45, one_x_inside_queue 87,239, one_x_queue_end 673, some_x_inside_queue 108,675, some_x_queue_end 389
   * - ``cg_list.cp_chain``
     - chain_entry 7,905, entries 37,461
   * - ``cg_list.cp_client``
     - data_list 41,103, queue_create 123, queue_walk 4,140
   * - ``cg_list.x_client_chain``
     - data_list_x_chain_entry 7,870, data_list_x_entries 33,233, queue_create_x_chain_entry 7, queue_create_x_entries 116, queue_walk_x_chain_entry 28, queue_walk_x_entries 4,112
   * - ``cg_msix.cp_held``
     - held 135,832, taken_at_once 317,422
   * - ``cg_pba.cp_set``
     - clear 10, set 12
   * - ``cg_pi_cmd.cp_app``
     - off 453, on 1,289
   * - ``cg_pi_cmd.cp_dir``
     - from_host 776, to_host 966
   * - ``cg_pi_cmd.cp_ext``
     - extended 682, separate 1,060
   * - ``cg_pi_cmd.cp_guard``
     - off 425, on 1,317
   * - ``cg_pi_cmd.cp_lbads``
     - b4k 883, b512 525, between 334
   * - ``cg_pi_cmd.cp_md``
     - m128 212, m16 128, m64 184, m8 951, none 121, other 146
   * - ``cg_pi_cmd.cp_pif``
     - first 343, last 1,399
   * - ``cg_pi_cmd.cp_pit``
     - none 236, type1 1,052, type2 242, type3 212
   * - ``cg_pi_cmd.cp_pract``
     - clear 1,425, set 317
   * - ``cg_pi_cmd.cp_ref``
     - off 454, on 1,288
   * - ``cg_pi_cmd.x_ext_dir``
     - extended_x_from_host 432, extended_x_to_host 250, separate_x_from_host 344, separate_x_to_host 716
   * - ``cg_pi_cmd.x_ext_pif``
     - extended_x_first 178, extended_x_last 504, separate_x_first 165, separate_x_last 895
   * - ``cg_pi_cmd.x_pit_pract``
     - none_x_clear 187, none_x_set 49, type1_x_clear 928, type1_x_set 124, type2_x_clear 165, type2_x_set 77, type3_x_clear 145, type3_x_set 67
   * - ``cg_pi_cmd.x_pract_dir``
     - clear_x_from_host 587, clear_x_to_host 838, set_x_from_host 189, set_x_to_host 128
   * - ``cg_pi_dispatch.cp_why``
     - compare 5, mptr_bits 59, psdt_10b 49, read 49, verify 4, write 59, write_zeroes 7
   * - ``cg_pi_err.cp_dir``
     - from_host 107, to_host 73
   * - ``cg_pi_err.cp_pos``
     - first 87, last 27, middle 66
   * - ``cg_pi_err.cp_sc``
     - app_tag 44, guard 90, ref_tag 46
   * - ``cg_pi_err.cp_split``
     - one_request 55, several 125
   * - ``cg_pi_err.x_sc_dir``
     - app_tag_x_from_host 25, app_tag_x_to_host 19, guard_x_from_host 51, guard_x_to_host 39, ref_tag_x_from_host 31, ref_tag_x_to_host 15
   * - ``cg_pi_err.x_sc_pos``
     - app_tag_x_first 20, app_tag_x_last 7, app_tag_x_middle 17, guard_x_first 46, guard_x_last 12, guard_x_middle 32, ref_tag_x_first 21, ref_tag_x_last 8, ref_tag_x_middle 17
   * - ``cg_pi_escape.cp_esc``
     - type1 18, type2 15, type3 8, type3_app_alone 11
   * - ``cg_pi_req.cp_dir``
     - from_host 3,721, to_host 1,539
   * - ``cg_pi_req.cp_layout``
     - extended 3,637, extended_stripped 68, separate 1,438, separate_stripped 117
   * - ``cg_pi_req.cp_pass``
     - bypass 410, check 4,426, insert 424
   * - ``cg_pi_req.x_layout_dir``
     - extended_stripped_x_from_host 57, extended_stripped_x_to_host 11, extended_x_from_host 3,029, extended_x_to_host 608, separate_stripped_x_from_host 69, separate_stripped_x_to_host 48, separate_x_from_host 566, separate_x_to_host 872
   * - ``cg_read.cp_error``
     - okay 2,944,493, slverr 96
   * - ``cg_read.cp_interleaved``
     - in_burst 2,555,447, interleaved 389,142
   * - ``cg_read.x_error_interleaved``
     - okay_x_in_burst 2,555,381, okay_x_interleaved 389,112, slverr_x_in_burst 66, slverr_x_interleaved 30
   * - ``cg_sgl.cp_segments``
     - data_block 78, one 184, three_or_more 16, two 157

The report also lists the design's own cover properties, which are not a
check. Seven were never hit in this run: ``hn_dma.ring_full_c``,
``hn_trk.data_gate_cover_c``, and in the from-buffer PI lane, which makes no
buffer writes, ``port_write_waits_c`` (which it cannot hit) and
``lines_full_c`` in both of its builds (its ID width differs between the top
level and the unit test), and ``ring_full_c`` in one of them.


Verilator notes
~~~~~~~~~~~~~~~

- Verilator inlines every task at every call site. ``run_test`` calls each test
  inside its own ``fork ... join``, so each test compiles as a function of its
  own and the build spreads over many files. Tests in the other dispatch tasks
  should be called the same way. The top-level build takes about four minutes
  of compiler time at ``-O0``.
- A variable declared inside a loop of an ``initial`` or ``always`` block is a
  single static variable in Verilator, so processes forked in such a loop all
  see its last value. This made the old FTL model send a second COMPLETE for
  one tag under Verilator alone, and the models therefore fork nothing.
- Verilator cannot write an element of an associative array of the parent
  task from a fork, so such arrays are kept at module scope.
- After ``$finish`` the process runs on to the end of the time step, so code
  that must not run after it sits in an ``else``.
- A function cannot call a task. Covergroups need explicit bins, because
  automatic bins, and crosses that use them, are dropped. A comment that
  begins with the word ``verilator`` is read as a directive.
- In a task that waits on the clock, Verilator was seen to keep the earlier of
  two nonblocking writes to one signal in one time step. The drivers never
  write a signal twice in one time step.

Fault injection
---------------

To show that the tests can fail, we changed one line of a copy of the RTL at
a time and ran the tests on it (boot build, seed 1).

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Fault
     - Caught by
   * - CQ phase not inverted at wrap (CQ pipe)
     - ``qwrap``, ``cq_full``, ``rand_mix``, ``admin_checks`` (phase check)
   * - vector Mask left out of the MSI-X offer condition
     - none, no message was offered while masked in ``cq_full``, so the
       mask is also applied elsewhere or the change is equivalent
   * - CQ entry writes on DMA write IDs
     - every test (design assertion on the ID owner, and the ID check of the
       address guard)
   * - Delete I/O CQ with a bound SQ answers Invalid Queue Identifier
     - ``admin_checks``
   * - DMA write strobes always set
     - ``smoke``, ``rand_mix``, ``qwrap``, ``cq_full``, ``axi_err``,
       ``admin_checks`` (address guard, read data)
   * - Command Aborted due to SQ Deletion replaced by Command Abort Requested
     - ``delete_sq_window``

Mutants
-------

``make mutants`` runs every row of ``dv/mutants/table.tsv``. A row is a
deliberate test fault: one RTL line, its old and new text and the test that
must catch it. ``dv/mutants/run.sh`` copies ``rtl/`` and ``dv/`` to
``build/mutants/ID``, puts the new text on the line in the copy, checks that
the mutated unit still elaborates, and runs the row's test from
``dv/tests.list``. The product tree is never changed.

A row counts as passed when its test fails at run time, which includes a
design assertion and the testbench's cycle watchdog. A build error, the
600 s wall-clock limit, a test that stops without a run-time failure and a
test that passes each fail the run, unless ``dv/mutants/known.tsv`` lists the
row. A listed row whose reason names ``dv/mutants/equiv.sh`` passes only when
that proof passes in the same run.

Drawing
~~~~~~~

``dv/mutants/draw.sh`` shuffles candidate lines with ``shuf`` from a fixed
random source and gives each line the first operator of a fixed list that
matches it. Half of each draw comes from control logic, and a unit draw takes
its odd line from control logic. A unit draw keeps only lines inside the
ranges it is given and skips lines that already have a row. The draws so far,
in order:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Rows
     - Command
   * - m00 to m29
     - ``draw.sh 30``, across all units
   * - m30 to m33
     - ``draw.sh --unit trk 4 rtl/trk/hn_trk.sv:86-102 rtl/trk/hn_trk_free.sv:33-69
       rtl/trk/hn_trk_tag_fifo.sv:115-181 rtl/trk/hn_trk_update.sv:131-175
       rtl/trk/hn_trk_update.sv:183-183 rtl/trk/hn_trk_update.sv:196-196
       rtl/trk/hn_trk_update.sv:220-221`` (initializer, free lists, tag generations)
   * - m34 to m37
     - ``draw.sh --unit regs 4 rtl/regs/hn_regs.sv:149-173 rtl/regs/hn_regs.sv:240-291
       rtl/regs/hn_regs.sv:347-353 rtl/regs/hn_regs.sv:376-392
       rtl/regs/hn_regs.sv:441-454`` (doorbell checks, CC and AQA writes)
   * - m38 to m41
     - ``draw.sh --unit rst 4 rtl/rst/hn_rst.sv:192-293 rtl/rst/hn_rst.sv:368-382``
       (reset steps and the controls decoded from them)
   * - m42 to m45
     - ``draw.sh --unit mport 4 rtl/mport/hn_mport.sv:101-123 rtl/mport/hn_mport.sv:206-240
       rtl/mport/hn_mport.sv:303-351 rtl/mport/hn_mport.sv:387-428`` (ID ranges, W order,
       R and B routing)
   * - m46 to m49
     - ``draw.sh --unit buf 4 rtl/buf/hn_buf.sv:66-129 rtl/buf/hn_buf.sv:145-166``
       (bank arbitration and read return)
   * - m50 to m62
     - ``draw.sh --unit U N`` over all files of the unit: qm 2, cmb 2, beif 2, cpl 1,
       intr 3, arb 3
   * - m63 to m66
     - the buffer draw again with 2 rows, the manager port draw with 1 and the
       register block draw with 1, because a loop bound drawn in each of them
       is equivalent
   * - m67 and m68
     - ``draw.sh --unit intr 2 rtl/intr/hn_intr.sv:134-195`` (entry and sweep
       selection of the aggregation pipeline), after m58 left the table
   * - m69 to m74
     - a prp unit draw over the host-byte conversion, the buffer mapping
       (``hn_prp_map``) and the lines of ``hn_prp`` changed for PI. m70 lies
       in the boot branch and runs against ``unit_prp``
   * - m75 to m84
     - a pi unit draw over the files of ``rtl/pi``
   * - m85 to m87
     - chosen, not drawn: the margin, the window sum and the stamp read of the
       data read pacing, each against a row of its own unit test
   * - m88 to m99
     - chosen, not drawn: the lines of the PRP list fill and context table that
       hold a hinted read short of a list page's last qword, against the
       ``unit_prp_short_hint`` rows

m58 left the table because its line was rewritten when the sweep was given
three ops in four while entries wait (see below), and m67 left it when the
same line was rewritten again for the sweep's own lane. m19 and m56 left
when the completion engine's interrupt offer moved from the head of its
response queue to the write response, which removed the offer flag and the
interrupt term of the pop line. m69 left when the idle line of
``hn_prp_host`` was rewritten for its product stage. A row whose line is
gone leaves. Of the 93 rows, 51 are in control logic. Every unit has at
least four but the completion engine (2) and the interrupt engine (3), whose
other rows left.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 10 40 40

   * - Unit
     - Rows
     - Killed by
     - Survivors
   * - trk
     - 4
     - ``unit_trk_ent``, all 4
     -
   * - regs
     - 5
     - ``unit_regs_ent``, 4
     - m37 equivalent
   * - rst
     - 4
     - ``unit_rst_ent``, all 4
     -
   * - mport
     - 5
     - ``unit_dma_ent``, 4
     - m44 equivalent
   * - buf
     - 6
     - ``unit_dma_ent``, 4
     - m48 and m49 equivalent
   * - dma
     - 8
     - ``unit_dma_ent``, 5, and ``unit_dma_pace``, ``unit_dma_pace_spread``
       and ``unit_dma_pace_short``, one each
     -
   * - qm
     - 4
     - ``unit_qm_ent``, all 4
     -
   * - qctx
     - 4
     - ``unit_qctx_ent``, 3
     - m23 waived
   * - cmb
     - 4
     - ``unit_cmb``, 2
     - m02 and m52 equivalent
   * - fetch
     - 4
     - ``unit_fetch_ent``, all 4
     -
   * - beif
     - 4
     - ``unit_beif_ent`` and ``top_en_clear_enterprise``, all 4
     -
   * - prp
     - 22
     - ``unit_prp_ent``, 6, ``unit_prp``, 1 (m70), and ``unit_prp_short_hint``
       and ``unit_prp_short_hint_ent``, 6 each
     - m09, m12 and m20 equivalent
   * - pi
     - 10
     - ``unit_pi_ent``, 8
     - m82 and m84 equivalent
   * - cpl
     - 2
     - ``unit_cpl_ent``, both
     -
   * - intr
     - 3
     - ``unit_intr_ent``, 2
     - m68 equivalent
   * - arb
     - 4
     - ``unit_arb_ent``, 2
     - m21 and m61 equivalent

The table gives the rows of the units above. In the last run of ``make
mutants`` all 93 rows of the table ran (86 passed, 0 failed): 78 are killed,
14 are equivalent and 1 is waived (m23). The reasons are in
``dv/mutants/known.tsv``.

Two survivors of the new draws were killed by new checks:

- m30 offered an I/O tag whenever the initializer was not running, also with
  an empty free list. The tracker testbench never held more than 64 tags. It
  now takes and holds every tag of both streams before its final drain, and
  checks that no tag is offered and both free counts read 0 while the model
  has none free.
- m40 set the firmware acknowledgement flag instead of clearing it when the
  flush-all starts, so the tables were cleared without ``ApbRstAck``. The
  reset controller testbench held both acknowledgements together only. It now
  holds the firmware acknowledgement alone for 300 cycles after the flush-all
  ACK and checks that no table clear comes and CSTS.RDY stays 1 until it is
  given (step 4 of the controller reset).

Five rows turn a loop bound from ``<`` into ``<=`` (m37, m44, m48, m49 and
m61). The extra pass only writes past the end of fixed-size arrays, which is
ignored, asks for a client that owns no ID, or reads the urgent slot in a
branch that runs only when that slot is empty. m52 changes the reset value of
a flag that is loaded again in every cycle and read only with a push that
never follows a reset cycle. ``dv/mutants/equiv.sh`` proves each of the six
equal to its unit in both builds, in every run of ``make mutants``. It reads
the unit and the mutated copy with every RAM wrapper as a port-only black
box, turns the asynchronous resets into synchronous ones, leaves the net
that the mutated line assigns unmatched, and proves every output and every
other net of the same name in both equal with Yosys
(``equiv_make``, ``equiv_simple`` and ``equiv_induct``, then ``equiv_status
-assert``). This is the SAT engine that eqy runs on each of its partitions.
We did not run eqy itself, because it split ``hn_buf`` into about 4,000
partitions and had not finished after 10 minutes. The arbiter of the full
enterprise build took over 8 minutes to read, so m61 is proved there at 64
queue pairs, the size of the enterprise layout. To show that the proof can
fail, it was run on m46 (killed by ``unit_dma_ent``), and equalities stayed
unproved in each build.

Two rows survived the earlier table past the limit of two waivers, and
neither was equivalent:

- m58 gave the entries of the interrupt engine one turn in four instead of
  three. Reading the RTL for it showed that the specification's bound of 4/3
  x ``NumVectors`` clocks on a late due time holds only if the sweep gets
  three ops in four, while the RTL gave it one in four while entries wait, so
  a due time could be seen up to 4 x ``NumVectors`` clocks late. The sweep
  now has a lane of its own and visits one vector a clock beside the entries,
  and the bound is ``NumVectors`` clocks. ``unit_intr`` and ``unit_intr_ent``
  offer an entry on one vector in every cycle while another vector's timer
  (TIME 20, prescale 2) runs out, in 12 trials, and check that its message
  comes no later than TIME ticks plus ``NumVectors`` clocks plus 8 clocks of
  offer latency after its entry, and no earlier than TIME - 1 ticks. On a copy with
  the old RTL the check failed in both builds: in 6 of 12 trials of the boot
  build, with messages up to 170 clocks after their entries (bound 92), and
  in each of the 11 trials of the enterprise build before the testbench
  stopped at its error limit, up to 1,863 clocks (bound 732). With the
  sweep lane the latest are 77 and 444 clocks (bounds 81 and 561), and the
  entry stream is taken at one entry a clock (1,977 entries in 2,001 clocks
  in the boot build).
- m65 changed the reset value of the flag that alternates host and CMB read
  returns in the manager port. The specification leaves the order of returns
  with different IDs free, but the port's own rule is that host and CMB beats
  that wait together at its R select alternate beat by beat, the host first
  after reset. The data mover testbench now offers CMB returns for the fetch
  client beside the host returns, the first one after each reset together
  with the first host beat, and checks the host and CMB ready signals and
  every routed beat in every cycle against its own model of the two slices
  and the select. ``unit_dma_ent`` kills m65 at the first beat after reset.

m68 changes the reset value of ``s1_due_q``, which is loaded in every cycle
and read only with ``s1_valid_q``, which reset clears. ``dv/mutants/equiv.sh``
proves it equal in both builds, with ``s1_due_q`` and ``s1_due``, which only
renames it, left unmatched. To show that this proof can fail, it was run on
m67 (killed by ``unit_intr_ent``), and ``irq_ready_o`` stayed unproved in the
boot build.

A full run of ``make mutants`` with all 67 rows ended with 58 passed (52
killed and 6 proved equal), 0 failed and 9 listed survivors. It took 692 s of
wall-clock time and 726 s of CPU time (user and system of every process it
started) on one core of a shared machine. About 265 s of that CPU time are
the six proofs, most of it the m61 proof at 64 queue pairs (about 165 s when
run alone).

Seed sweep
----------

Every top-level test that draws its commands at random ran in both
builds, on ten seeds that no row of ``dv/tests.list`` uses (101 to 110), in
the simulator with the environment of ``make test``, two runs at a time. These
are the tests that use the shared traffic generator (``admin_checks``,
``admin_races``, ``axi_err_kinds``, ``bad_doorbell``, ``be_done_hold``,
``cq_db_race``, ``cq_full``, ``delete_sq_load``, ``delete_sq_reserve``,
``en_clear``, ``entry_sizes``, ``ftl_bad_kind``, ``intr_mask``, ``mps``,
``qwrap``, ``rand_mix``, ``random_init``, ``reset_cmd_held``,
``reset_first_cycle``, ``reset_full``, ``rst_pulse``, ``shutdown``,
``shutdown_abrupt``) and ``reset_traffic``, 48 runs a seed. ``random_init``
took the run's seed for its initial state too. The other top-level tests,
which build their own command sequences with random shapes and latencies, the
performance measurements and the runs on the memory macro models were not
swept.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Seeds
     - Runs passed
     - Runs failed
   * - 101
     - 47 of 48
     - ``shutdown_abrupt`` (enterprise)
   * - 102
     - 48 of 48
     - none
   * - 103
     - 47 of 48
     - ``delete_sq_load`` (boot)
   * - 104 to 108
     - 240 of 240
     - none
   * - 109
     - 47 of 48
     - ``shutdown_abrupt`` (enterprise)
   * - 110
     - 47 of 48
     - ``delete_sq_load`` (enterprise)

In all 476 of 480 runs passed. The runs took 9,490 s of wall clock summed over runs, on a shared machine, and the longest took 246 s.

A failing run is a row of ``dv/tests.list`` with its seed and status
``known``. Passing runs are not listed.

- ``top_shutdown_abrupt_enterprise_s101`` and ``_s109``: a fetch AR was
  first offered in the cycle ``CtlShutdownAbrupt`` was taken (seed 101, five
  cycles after the CC.SHN write, accepted two cycles later) or three cycles
  after it (seed 109, nine cycles after the write). The specification says
  that fetching stops and the message is offered at once, and the test
  allows no fetch after the message. The RTL was fixed: either shutdown
  message now waits for the fetch unit to report that no SQ read can start
  or is open. Both rows pass and are listed with status ``-``. The sweep
  above was not run again.
- ``top_delete_sq_load_boot_s103`` and ``top_delete_sq_load_enterprise_s110``
  failed because of the test. The traffic generator is still writing SQ 1
  when the test issues Delete I/O SQ, and the test allowed Command Aborted
  due to SQ Deletion only for commands submitted before that. Commands
  submitted 110 to 140 cycles after the Delete and fetched before
  ``CtlFlushSq`` was taken ended with that status, which the specification
  allows for a command claimed before the deleting mark. The test now
  allows it for every SQ 1 command submitted until the Delete completes,
  and both rows pass with status ``-``.

A second sweep ran 13 tests that draw their commands or timing at random
(``rand_mix``, ``random_init``, ``reset_traffic``, ``admin_races``,
``cq_db_race``, ``delete_sq_load``, ``shutdown_abrupt``, ``en_clear``,
``abort_states``, ``mport_stress``, ``sgl``, ``prp_shapes`` and
``be_done_cycle``) in both builds on seeds 1001 to 1015, 390 runs on three
cores. 389 passed. On the fixed RTL (commit ``9d8c59d``) the same 390 runs
all passed, in 760 s with five jobs.

- ``top_be_done_cycle_enterprise_s1014``: the FTL sent two DATA requests of a
  write and its COMPLETE in three consecutive cycles. The second DATA request
  waited on offer to the tracker while the COMPLETE was taken from the
  response queue, and the tracker, which admits a COMPLETE ahead of a DATA
  request, took the COMPLETE first. It raised
  ``EvtProtocol`` with cause 2 (DATA after COMPLETE) and entered the fatal
  state, where no CQ entry is written. The specification orders the FTL's
  messages as sent. The RTL was fixed: the backend interface now holds a
  COMPLETE while a DATA request of the same source is on offer to the
  tracker, and the other way round, and asserts that order
  (``source_order_a``, which fails on this seed without the fix). The row
  passes with status ``-``.

Known limits
------------

- Queues in the CMB are driven by ``cmb_queues`` with IEN 0. A CMB CQ with
  IEN 1 is driven by ``intr_cmb_meet_ien`` only, and its messages are checked
  loosely. No port shows in which cycle the write response of an entry in
  the CMB returns, so a CMB entry may stand for any one cycle
  from its COMPLETE on, and a late host entry next to it cannot be told from
  a late CMB entry. SGLs are driven by ``sgl`` only, with fixed shapes.
- Random initial states are run with seed 1 in the boot build and seeds 1
  to 3 in the enterprise build. Seeds 1 to 5 of both builds passed when they
  were last run by hand.
- Whether an Abort of a command fetched and not yet taken by the FTL ends
  with Command Abort Requested or reaches the FTL depends on timing. In
  ``abort_states`` and ``abort_dispatch`` the target always reached the FTL,
  also when it was fetched while an earlier fetch of its SQ was held back and
  when it was the last of 70 commands fetched behind a closed ``be_cmd``, so
  the other outcome is not seen.
- ``reset_first_cycle`` makes its accesses after the controller reset as soon
  as a CSTS read shows RDY 0, which is some cycles after the reset ended,
  because the end of step 5 is not visible at any port.
- The CMB test reads the phase dword of a CQ entry through BAR0 before the
  other dwords. The specification does not say whether an entry written to
  the CMB can be seen half written.
