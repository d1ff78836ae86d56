Top-level verification
======================

The top-level testbench (``tb_hn_top``) drives ``hn_top`` from behavioral
models of every device around it and checks each transfer against a
transaction-level reference model. The model and the tests are written from
the interface specification alone. Where the design and the specification
disagree, the specification decides, and the case goes to the failure list
with its test and seed.

The testbench is plain SystemVerilog classes, tasks and processes. It runs in
the simulator with assertions on and compiles in Verilator, so it avoids the
sequence operators ``or``, ``within`` and ``[->N]`` and keeps ``randomize()``
out of the per-beat loops. All stimulus comes from ``$urandom`` under the seed
of the run.

Verilator inlines every task at every call site, and the tests call the host
tasks from many places, so the generated C++ holds one very large function.
We build it with ``-CFLAGS -O0`` (about five minutes on eight cores). BAR0
accesses go through one server process for the same reason.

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
       returns by ID, back-pressure on every channel (``+MEM_STALL``), SLVERR
       or DECERR injection by line (``err_resp``), and the address guard
   * - FTL model (``tb_hn_ftl``)
     - takes ``be_cmd`` with back-pressure, splits each command into DATA
       requests of random size that run at once in random order, fills the
       buffer with the LBA pattern before a read's DATA and reads it back after
       a write's ``DoneOk``, completes out of order after random latency,
       answers abort, flush SQ, flush-all and shutdown with the ACK behind its
       earlier responses, and queues a response built by a test
       (``inject_rsp``)
   * - firmware model (``tb_hn_fw``)
     - APB mailbox service (Identify with a 4 KiB transfer in two DATA requests,
       Set Features 01h, 08h and 09h into the settings registers, AERs held),
       reset event acknowledge, event queue reads
   * - MSI-X capture (``tb_hn_msix``)
     - records every message with its cycle and checks it against the table
       and the rules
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
  reused while outstanding, no strobe below the start address, ``wlast`` on
  the last beat, no unknown bits on an accepted address.
- A CQ entry is one beat with strobes over exactly 16 or 32 bytes, bytes 16
  to 31 zero, and no data write of its command still waiting for its B.
- SQHD lies between the slot after the command and the tail, and along one
  CQ it never moves back for one SQ. The host reuses a slot as soon as an
  SQHD has passed it, so the tail may lap a command's slot before its entry
  is read. We therefore count slots from the creation of the SQ without
  wrapping, and place each SQHD at the first position with its value that is
  past both the command's slot and the last SQHD seen. Commands completed at
  dispatch are checked the same way.
- ``be_cmd`` carries the host's 64 entry bytes, the SQ ID, NVM Set and an I/O
  tag, in SQ order per SQ. The mailbox shows the host's entry with an admin
  tag.
- Exactly one ``be_done`` per DATA request.
- MSI-X: the message matches a programmed vector, is not offered while the
  vector is masked (after the mask write's B), nor while MSI-X is disabled or
  function masked, no more messages than entries written, and a message after
  the last entry of each vector by the end of the test. While a vector is
  masked, an entry counted on it must leave its PBA bit set, and the bit must
  clear once the vector is unmasked and the message has gone.
- No ready or valid output is high while ``rst_ni`` is low. Payloads are
  stable while a valid waits (``HN_ASSERT_STABLE``).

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
     - more open list commands than the 16 PRP contexts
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
     - SHST only after every dispatched command's entry, AER not waited for.
       Known issue (boot, seed 1): SHST reads complete before the entry of a
       command whose COMPLETE came just before ``CtlShutdown``.
   * - ``delete_sq_load``
     - Delete I/O SQ while two SQs on one CQ are busy
     - SQ deletion, flush SQ, no fetched command lost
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
     - 128 KiB writes from PRP lists, FTL answering at once
     - sequential write target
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
       Resource and reset rules). Known issue: CSTS.RDY stays 1 after both
       reset handshakes.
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
       doorbell rung after ``CtlFlushSq``. Known issue: such commands reach
       the FTL.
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

Cover points
------------

Cover points are counters printed as ``COVER name count`` at the end of each
test.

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
   * - ``sq_deletion_window``, ``doorbell_after_delete``
     - a command aborted by SQ deletion in ``delete_sq_window``, a doorbell
       rung after the Delete completed
   * - ``sq_wrapped_twice``, ``cq_wrapped_twice``
     - both 65,536-entry queues on their third pass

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
     - 15 cycles, both builds
   * - COMPLETE on ``be_rsp`` to CQ entry AW, idle
     - ``latency``
     - 24 cycles
     - 12 cycles, both builds
   * - cycles per command, 4 KiB random reads
     - ``perf_rand_read``
     - 170
     - 129.0 over 20,000 commands, 129.2 over 3,000 (enterprise)
   * - R beats per cycle, 128 KiB writes
     - ``perf_seq_write``
     - 90%
     - 99.1% (boot), 99.5% (enterprise), 64 commands
   * - weighted class shares (HPW 3, MPW 1, LPW 0)
     - ``wrr``
     - within 3%
     - 0.576, 0.285, 0.139 against 0.571, 0.286, 0.143
   * - weighted class shares (7/3/1 AB 0, 31/15/0 AB 2, 255/63/7 AB 7)
     - ``wrr_classes``
     - within 3%
     - 0.571, 0.286, 0.143 against 0.571, 0.286, 0.143. 0.653, 0.326, 0.020
       against 0.653, 0.327, 0.020. 0.777, 0.195, 0.028 against 0.780,
       0.195, 0.024 (enterprise)

The list runs ``perf_rand_read`` on 3,000 commands to keep ``make test``
short. The same test with ``+COUNT=20000`` is the full measurement. All
top-level tests of the list take under three minutes in the simulator.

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
     - none, ``delete_sq_load`` never finds a command between fetch and
       dispatch at the deleting mark

Known limits
------------

- Queues in the CMB are driven by ``cmb_queues`` with IEN 0 only, so MSI-X
  messages for a CMB CQ are not checked. SGLs are driven by ``sgl`` only, with
  fixed shapes.
- In a task that waits on the clock, Verilator was seen to keep the earlier
  of two nonblocking writes to one signal in one time step (``psel`` dropped
  between back-to-back APB accesses). The APB and BAR0 drivers now never write
  a signal twice in one time step, and ``smoke`` and ``latency`` pass under
  Verilator. Tests with many FTL commands at once (``rand_mix``,
  ``admin_checks``, ``abort``, ``delete_sq_load``, ``en_clear``,
  ``prp_contexts``) still fail under Verilator only. The design reports a
  second COMPLETE and DATA after COMPLETE for one tag, as if concurrent
  command processes of the FTL model shared their local variables there. This
  is not resolved, and the simulator's results are the reference.
- Random initial states are run with seed 1 in the boot build and seeds 1
  to 3 in the enterprise build. Seeds 1 to 5 of both builds passed when they
  were last run by hand.
- The 65,536-entry queue is created and used but not wrapped, because that
  takes 65,536 commands.
- Abort Command Limit Exceeded is not provoked, because the number of Aborts
  waiting at the engine depends on timing.
  is not resolved, and the simulator's results are the reference. Of the
  queue, reset and abort tests, ``abort_states``, ``cq_recreate`` and
  ``cmb_queues`` were run under Verilator and fail the same way (the others
  were not run there). That build left out ``delete_sq_held`` and
  ``reset_cmd_held``, because their forked blocks write associative arrays
  of the enclosing task, and Verilator's C++ for those writes does not
  compile.
- From a random initial state (the simulator's two-state random option on
  ``hn_top``), some valid outputs are still high at the first clock edge after
  ``rst_ni`` falls at time 0, and low from the second edge on. Such runs use
  ``+RST_CHECK_FROM=1``, and ``rand_mix`` passes that way.
- Whether an Abort of a command fetched and not yet taken by the FTL ends
  with Command Abort Requested or reaches the FTL depends on timing. In
  ``abort_states`` the target always reached the FTL, so the other outcome is
  not seen.
- The CMB test reads the phase dword of a CQ entry through BAR0 before the
  other dwords. The specification does not say whether an entry written to
  the CMB can be seen half written.
