Design review
=============

Before design work the architecture was checked against the requirements
alone, by running concrete cases through it (requests meeting on one queue or
tag, full queues, errors and resets in mid-operation) and by recomputing its
budgets. Every finding below comes with a failing case and is fixed in the
architecture and in the interface specification. A second round on the fixed
architecture found the five cases of the second table. The plan of end-to-end
data protection got a round of its own before its design work, which found
the six cases of the third table. Its budgets were recomputed too (about 130
write beats and 129 lane lines per random read, 2.7 buffer accesses per cycle
of 8 on sequential writes) and hold. The plan of SR-IOV virtual functions
got a round of its own before any of its design work, which found five cases,
and a check of the admin tags against that plan found a sixth. They are the
fourth table. A round on three mechanisms that changed after release 1.1 (the
hand-over of CQ entries to the interrupt engine, the fatal state of the
completion engine and the PRP list read-ahead) found the three cases of the
fifth table, two in the interrupt hand-over and one in the list read-ahead.
A round on the cycle stamp of write responses, the list hints at command
release and the pacing of data reads found the three cases of the sixth
table.

Each finding names the test or run that covers it. A test that does not exist
yet is named as not yet written.

First round
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An SQ of 100 entries has its fetch pointer at 96 and its tail at 4. A batch of 8 reads entries 96 to 103, so four entries come from memory past the queue, and the pointer ends at 104.
     - high
     - A batch stops at the end of the queue and the fetch pointer wraps to 0.
     - ``make test``: ``top_qwrap_boot`` and ``top_qwrap_enterprise`` (queues of 2, 3, 100 and 65,536 entries with batches that meet the queue end), ``top_qwrap_max_*`` (65,536-entry SQ and CQ wrapped twice) and ``unit_qctx``
   * - 2
     - A PRP-list CQ (PC 0, 256 entries a page) refuses entry 256 because the next page address has not arrived, and parks it. The host consumes everything and writes the head once, then the address arrives and nothing wakes the parked entry. The CQ hangs.
     - high
     - The arriving page address is written by an operation in the queue's own pipeline, which wakes the CQ (or marks the SQ eligible) in the same order as a head doorbell.
     - ``make test``: ``unit_qctx_ent`` (PRP-list SQs and CQs with reordered page pointer reads), ``top_list_cq_wake_enterprise`` (a PRP-list CQ and SQ with 2,000-cycle host reads), and ``make model`` (CQ pipeline model)
   * - 3
     - Thirty-three commands with PRP lists ask for data within 100 cycles. The thirty-third evicts a cache context whose list read is still in flight, the old fill lands in the new owner's context, and data goes to another command's pages.
     - high
     - A context is pinned while its fill is outstanding or a request is being expanded from it, allocation waits while all 32 are pinned, and every fill carries its owner's tag and generation.
     - ``make test``: ``top_prp_contexts_boot`` and ``top_prp_contexts_enterprise`` (48 list commands open at once, checked by the address guard) and ``unit_prp``
   * - 4
     - A fetched command of SQ 7 waits in the reorder buffer behind a slow fetch of SQ 3 and holds no tag yet. Delete SQ sees nothing outstanding and completes, the host deletes the CQ, and the command is later completed to a deleted queue.
     - high
     - Each SQ counts its commands from the claim to the write response of the CQ entry, in the SQ pipeline. Delete SQ waits for the count to reach zero.
     - ``make test``: ``top_delete_sq_load_*``, ``top_delete_sq_held_*`` and ``top_delete_sq_window_*`` (fetches still out when the SQ is marked), ``unit_fetch`` (claims and reads of an SQ in flight at its mark). Commands parked behind a full CQ cannot occur with slot reservation.
   * - 5
     - An abort for tag 7 waits on ``be_ctl`` while tag 7 completes and is handed out again, so the FTL aborts the new command. A late flush of an SQ kills commands of a recreated SQ with the same number.
     - high
     - Every message that names a tag carries its generation, and stale ones are dropped. Delete SQ waits for the FTL's ACK of the flush.
     - ``make test``: ``top_abort_*`` (aborts racing completions), ``top_abort_states_*``, ``top_delete_sq_reserve_*`` (Delete SQ and CQ under traffic, then the same QIDs created again) and ``top_cq_recreate_*`` (Delete SQ, Delete CQ and Create CQ of one QID back to back)
   * - 6
     - A controller reset clears valid bits and the free list but keeps outstanding counts, data counts, the abort index and the PRP cache. After an enable with another page size a reissued tag hits a stale cache entry, and a later Delete SQ waits forever.
     - high
     - The reset returns every per-queue, per-tag and per-vector table to its reset state, by sequential initializer where large, and advances every generation.
     - ``make test``: ``top_en_clear_*`` (CC.EN cleared with up to 300 commands in flight, then a 16 KiB page and lists across a list page) and ``top_reset_full_*`` (every tag in use in the boot build, 1,080 commands fetched and open in the enterprise build, then another page size)
   * - 7
     - CC.EN clears with a DATA request half issued, a COMPLETE queued on ``be_rsp`` and an Identify at firmware. Queued bursts write after the next enable or never get their ``be_done``, and late responses hit reissued tags.
     - high
     - Unissued DATA requests end with an aborted ``be_done``. The FTL's ACK follows its earlier responses on ``be_rsp``, firmware acknowledges a reset event over APB, and generations drop anything late.
     - ``make test``: ``top_en_clear_*``, ``top_reset_full_*`` (DATA requests open at the clear, one ``be_done`` each) and ``top_rst_pulse_*`` (accesses in the first cycle after reset)
   * - 8
     - Weights 8:4:2 with AB 3. Every batch takes 8 entries, so each class gets 8 a round (a third each), and the pipelined pick acts on stale counters.
     - high
     - A class is charged min(remaining weight, 2^AB, 8) when it is picked, which caps the batch. The unused part is refunded and an overdraft is carried into the next round.
     - ``make test``: ``top_wrr_enterprise``, ``top_wrr_classes_enterprise`` (weights up to 255 with AB 0, 2 and 7, several SQs a class, behind urgent SQs) and ``unit_arb_ent`` (six weight and burst settings)
   * - 9
     - With 8 one-port buffer banks and an FTL port that cannot be held, the DMA fill loses every conflict and reaches at most B/(B+1) = 88.9% of the host read port.
     - high
     - ``be_buf`` has a ready, banks are shared fairly, and the fill writes from a staging queue that takes any landed beat whose bank is free.
     - ``make test``: ``top_perf_seq_write_fasthost_enterprise`` (99.4% of R beats against the fast host) and ``unit_dma``
   * - 10
     - The claim computes the available count, the limit and the wrapped pointer and forwards them in one cycle, about 2.8 ns against 1.876 ns at the slow corner.
     - medium
     - The claim arithmetic spans two pipeline stages with an interlock between operations on one queue. The latency budget is recounted at 17 cycles.
     - ``make synth`` (timing report) and ``make test``: ``top_latency_*`` (16 cycles from doorbell to fetch in the boot build, 17 in the enterprise build)

Second round
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - CC.EN clears while commands sit in the block's queue towards ``be_cmd``. Flush-all goes out first, then a queued command is offered, and the FTL runs a command from before the reset whose responses later meet a reissued tag.
     - high
     - Before flush-all the block stops filling its ``be_cmd`` queue, drops the commands not yet offered (no CQ entry is needed during a reset), waits until an offer in progress is taken, and only then sends flush-all. A flush covers every command accepted before it.
     - ``make test``: ``top_en_clear_*`` (the FTL holds commands at the reset). ``top_reset_cmd_held_*`` and ``top_reset_full_enterprise`` hold ``be_cmd_ready_i`` low across the reset.
   * - 2
     - ``rst_ni`` resets the block but not the FTL or firmware. Generations restart at 0, so an old response for tag 5 generation 0 matches the new command on tag 5.
     - high
     - After every ``rst_ni`` release the block sends flush-all and a firmware reset event and drops their requests until both have answered. CSTS.RDY is not set before that.
     - ``make test``: ``top_rst_pulse_*`` (``rst_ni`` in mid-traffic with the FTL and firmware models keeping their state)
   * - 3
     - Normal shutdown waits for every outstanding command. Asynchronous Event Requests never complete, and an entry parked on a PRP-list CQ page may never post, so SHST never reaches 10b.
     - high
     - Shutdown waits only for commands dispatched to the FTL and to the admin engine. Mailbox commands and parked entries are dropped at the next controller reset.
     - ``make test``: ``top_shutdown_*`` (normal shutdown with an Asynchronous Event Request outstanding)
   * - 4
     - The host stops consuming one CQ. Commands bound to it are fetched, hold tags and wait for room, until every tag is held. Other SQs stop, and admin commands (among them the Delete that would fix it) cannot get a tag.
     - high
     - A CQ slot is reserved when a batch is claimed, so a command never waits for room while holding a tag, and the admin SQ has 16 tags of its own.
     - ``make test``: ``top_cq_full_*`` (four SQs on a CQ of 3 entries), ``top_sq_sleep_*`` (an SQ stalled on a full CQ of 2 entries while other SQs and admin commands run), ``unit_qctx``, and ``make formal`` (the reservation rule of the CQ pipe, proved without a bound)
   * - 5
     - A host builds an SGL whose Segment descriptor points to a segment holding only a Segment descriptor that points back. The walk never ends, its context stays pinned, and other DATA requests starve.
     - high
     - At most 8 Segment or Last Segment descriptors in a row may add no data bytes. The next one fails the DATA request with Invalid SGL Segment Descriptor and releases the context.
     - ``make test``: ``top_sgl_enterprise`` (a Segment that points to itself) and ``unit_prp_ent``

End-to-end data protection
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - Every command that names a namespace took its format. A Dataset Management on a 512+8 namespace sends a 16-byte DATA request, which is not whole blocks, so the controller goes fatal. An Identify for that NSID writes metadata through an MPTR of zero.
     - high
     - Only Read, Write and Compare on I/O queues resolve a format. Every other command, admin commands included, resolves to none.
     - ``make test``: ``top_pi_no_format_enterprise`` (Dataset Management, Identify and a vendor I/O command with data on namespaces of every format) and ``unit_fetch_ent``
   * - 12
     - The total stayed in data bytes where the PRP and SGL rules need host bytes. A 16-block 512+8 extended write with PRACT clear moves 8,320 host bytes over three pages, but a total of 8,192 makes PRP2 look like a data page.
     - high
     - Total, offset and length are converted to host bytes before every PRP and SGL rule, and the 256 KiB limit counts host bytes.
     - ``make test``: ``top_pi_host_pages_enterprise`` (extended transfers crossing one more page in host bytes, with PRP lists and SGLs), ``top_pi_protocol_enterprise`` (a host total over 256 KiB), ``unit_prp_ent`` and ``unit_trk_ent``
   * - 13
     - Firmware reformats NSID 2 from 512+0 to 4096+8 with I/O in flight. A Read released a cycle after the write gets 4096+8 while the FTL still lays out 512+0.
     - medium
     - The resolved format goes to the FTL on ``be_cmd``, which lays out the buffer by it.
     - ``make test``: ``top_pi_fmt_rewrite_enterprise`` (the table rewritten between commands of one namespace under traffic, the FTL model laying out by ``be_cmd.fmt``)
   * - 14
     - CC.EN clears while the to-buffer lane is inside a request. Queued requests end aborted but the one in the lane is dropped, so a flush-all that waits on its DATA requests never ends.
     - medium
     - A stopped pass ends its request with ``DoneAborted`` once its issued buffer reads and PI writes are done.
     - ``make test``: ``top_pi_reset_enterprise`` (a controller reset with a request in each lane and more queued, every ``be_done`` counted) and ``unit_pi_ent`` (six reset rounds with both lanes inside a pass)
   * - 15
     - A separate-metadata write with MPTR ending in 2h lands its metadata 2 bytes off, so every block fails its guard, and a read writes bytes before MPTR.
     - medium
     - A Read, Write or Compare that moves metadata through MPTR with bits 1:0 set completes at dispatch with Invalid Field in Command.
     - ``make test``: ``top_pi_dispatch_enterprise`` (misaligned MPTR in each direction, with PRPs and with SGL data) and ``unit_fetch_ent``
   * - 16
     - On a 512+8 namespace of PI type 0 a write with PRACT set made the PRP engine treat the host data as data only while the PI engine skipped it, so metadata slots were never written and data was shifted.
     - medium
     - PRACT and PRCHK are taken as 0 at release on a format of PI type 0.
     - ``make test``: ``top_pi_type0_enterprise`` (PRACT and PRCHK on PI type 0 namespaces, both directions) and ``unit_fetch_ent``

SR-IOV virtual functions
------------------------

The partition table, the per-function BAR0 registers and the per-function
MSI-X table are built, and the tests of rows 19 to 21 run in ``make test``.
The other rows cover parts of SR-IOV that are not built yet. Their tests are
planned in the test plan's section on SR-IOV and have not been run.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - VF 2's admin CQ of 2 entries is full and two admin completions wait for room. An FLR marks VF 2 stopping, so no head doorbell of VF 2 takes effect, the waiting posts never leave, its in-flight count stays at 2 and ``cfg_flr_done_o`` never pulses. Every later function reset waits behind it. Posts held by a fatal CQ write error hang the same way.
     - high
     - At the stop one drain operation per CQ of the function goes down the CQ pipeline and retires every waiting post of the function as a dropped post.
     - not yet written: ``top_sriov_reset_drain_enterprise`` (FLR and CC.EN clear of a VF with a full admin CQ and waiting entries, with posts held by a CQ write error, and with a PRP-list CQ waiting for a page address)
   * - 18
     - Nine functions each delete an SQ while the FTL is slow to acknowledge the flushes. A table of eight waiting Deletes fills, the ninth holds the admin engine, its queue fills, and the admin fetches of every function stop until the FTL answers.
     - high
     - A waiting Delete keeps its state in the SQ's own context and is completed by the event that meets its last condition, so any number can wait and the admin engine goes on.
     - not yet written: ``top_sriov_delete_wait_enterprise`` (Deletes of SQs in many functions at once with the FTL holding its flush ACKs, while another function creates and deletes queues)
   * - 19
     - The PF and every VF get an in-flight limit of 256, 8,192 in all against 2,048 tags. Functions with slow commands hold every tag, and a function below its limit finds no free tag and fetches nothing.
     - high
     - A partition commit is refused when the limits of all functions would add up to more than the I/O tags, so a function below its limit always finds one.
     - ``make test``: ``top_sriov_partition_enterprise`` (limit sums at and one over the I/O tags). Not yet passing: ``top_sriov_limit_enterprise`` (a function held at its limit), a known issue, because the limit is not applied to claims yet.
   * - 20
     - VF 1 writes its own BAR0 at 10000h plus an offset. The decode sends the write to the CMB, where it overwrites an SQ entry of the PF, which the PF later fetches and runs.
     - high
     - The CMB window is decoded for the PF alone. A VF reads 0 there and its writes are dropped, and only PF queues can be CMB queues.
     - ``make test``: ``top_sriov_cmb_window_enterprise`` (VF reads and writes across the CMB window while the PF runs SQs in the CMB, checked against the PF's entries)
   * - 21
     - VF 2 programs and unmasks vectors 40 to 47 and is then disabled by a controller reset, which keeps the MSI-X table. Firmware gives vectors 40 to 47 to VF 1, whose vector 0 then sends its message to VF 2's address.
     - high
     - An accepted partition commit runs a vector initializer over the function's new vectors, which masks each and zeroes its table entry, PBA bit and coalescing-disable bit.
     - ``make test``: ``top_sriov_msix_table_enterprise`` (a partition rewrite that moves vectors from one VF to another, checked through the new owner's table and PBA) and ``top_sriov_vector_cd_enterprise``. Interrupts of a VF wait for VF queues.
   * - 22
     - With 16 admin tags shared by every admin SQ, firmware holds four Asynchronous Event Requests from each of the PF and VFs 1 to 3. No admin tag is free, so VF 5's Create I/O CQ is never fetched, nor any later admin command of the PF.
     - high
     - Each function has 8 admin tags of its own, and its admin SQ claims only those. Firmware reports an AERL that leaves one of them free.
     - not yet written: ``top_sriov_admin_tags_enterprise`` (every function holding its Asynchronous Event Requests at firmware while each creates and deletes queues)

Interrupt hand-over, fatal state and list read-ahead
----------------------------------------------------

When these rows were found, the interrupt engine took each CQ entry three
cycles after its write response and counted a message first offered in the
last three cycles as covering it. That holds only for a host response that
passes the manager port's two B slices without a wait, which rows 23 and 24
break. Row 25 is a list read error meeting a request below the context's
window.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - In the enterprise build CQ 2 is in host memory on vector 1, which has coalescing disabled, and CQ 1 is a CMB CQ with IEN 0. The write response of entry E1 of CQ 2 makes a message due, which an idle engine first offers on ``msix`` 8 cycles later, in cycle *m*. The host returns the B of entry E2 of CQ 2 in cycle *m* - 1, and the CMB answers an entry write of CQ 1 in cycle *m*. The B merge of the manager port passes the CMB response first, because the last response it passed came from the host, so E2 reaches the interrupt engine in cycle *m* + 3, when the message has left the window. E2 then makes a second message due, although its response returned while the first message was due and not yet offered, so the first message covers it. With a threshold instead, E2 is counted and the next message comes one entry early.
     - low
     - Fixed. Each write response carries a cycle stamp taken where it enters the manager port (its ``m_axi`` B handshake, or the cycle the B merge takes a CMB response). The interrupt engine keeps the first offers of the last eight cycles and counts as covering an entry only those first offered after its response.
     - ``make test``: ``top_intr_cmb_meet_enterprise`` and ``top_intr_cmb_meet_thr_enterprise`` (host responses swept across a first offer with a CMB COMPLETE swept around them), ``unit_intr_entry_age`` and ``unit_intr_entry_age_ent`` (entries of every age from 1 to 8 one cycle either side of a first offer), and ``irq_stamp_a`` of the completion engine proof (``prove_ring``)
   * - 24
     - A CMB CQ on vector 1, with coalescing disabled, posts entries E1 and E2. The message of E1 is first offered on ``msix`` in cycle *m*, and the CMB returns the write response of E2 in the same cycle. A CMB response passes only the B output slice, so E2 reaches the interrupt engine in cycle *m* + 2 and is taken as covered by the message first offered two cycles before. The specification counts an entry whose response returns while the message is being offered towards the next message, so a second message is due and none is offered. Under a threshold or a timer E2 is not counted at all, and the last entry of a burst gets no message after its write response.
     - low
     - Fixed by the stamp of row 23. A CMB entry reaches the engine two cycles after its response, and a message first offered in the cycle of that response no longer covers it.
     - ``unit_intr_entry_age`` and ``unit_intr_entry_age_ent`` (ages 1 to 8, which take in the two cycles of a CMB response). At the top level no port shows the cycle of a CMB response, so ``top_intr_cmb_meet_ien_enterprise`` checks a CMB CQ with IEN 1 only within the cycles from its COMPLETE to the end of a trial.
   * - 25
     - A command of 164 KiB with PRP1 at a page start has a list of 40 entries. PRP2 lies at offset F80h of a 4 KiB page, so that list page holds entries 0 to 14 and a pointer to a second page with entries 15 to 39. The FTL asks first for 16 KiB at offset 124 KiB (entries 30 to 33). The read-ahead reads the pointer alone and then entries 30 to 39 in four beats, and the host answers the last beat (entry 39) with SLVERR. The request is served, and the context keeps entries 30 to 38. The FTL then asks for 16 KiB at offset 20 KiB (entries 4 to 7), which lie below the context's first entry, and because no entry is read after the error this request ends with ``DoneXferErr`` and Data Transfer Error. The rule fails only requests that need an entry of the failed beat or a later one, and it gives no outcome for this one. The same request also fails when entries 4 to 7 had arrived in an earlier read and left the context when a later request skipped ahead, although the rule then says it is served.
     - low
     - Fixed in the specification. The PRP rules state that after a list read error a request that needs an entry the engine no longer holds fails as well, which is what the engine does.
     - not yet written: ``unit_prp_list_error`` (requests below the context's first entry after a list read error, with and without their entries read before, in both builds)

Stamped entries, list hints and read pacing
-------------------------------------------

The review worked cases through the three mechanisms on their RTL and
measured the pacing against hosts whose latency varies. It found no fault in
the covering of entries by cycle stamp: the completion engine never holds a
write response, so a host response reaches the interrupt engine 3 to 6
cycles after its handshake and a CMB response 2 cycles after the merge takes
it, inside the 8 cycles the engine keeps.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 26
     - Command A (tag 109, generation 5) is hinted and its list read, and it ends with no DATA request. Contexts are matched on tag and generation and nothing releases one when its command ends, so the context stays. The tracker hands out tags in FIFO order, and about 16 uses of the tag later (some 7,900 I/O commands in the boot build, 32,500 in the enterprise build) command B gets tag 109 with generation 5 again. B's hint finds A's context and takes nothing, and B's requests park on it, find A's entries present and move B's data to A's pages. The same happens when A ran to its end and left its context spent, and with SGL contexts.
     - high
     - Fixed. The PRP engine takes the tracker's tag free and releases every context of the tag (compared on the tag alone), so no context outlives its command. A context with a read open stays pinned until the read ends and its late beats are dropped.
     - ``make test``: ``unit_prp_tag_free`` and ``unit_prp_tag_free_ent`` (a hinted command with no request, and one run to its end, freed and its tag taken through 15 more generations before the next command of the same tag and generation, with an SGL walk in the enterprise build, checked against the unit's model; both fail on the RTL before the fix)
   * - 27
     - The FTL fails a hinted 128 KiB Write with no DATA request while other requests keep the list fill busy. The hinted context goes on reading ahead after the command's CQ entry is posted, following chain pointers in memory the host may have reused. A hint that waits at the engine's input behind requests can also enter after its command completed and read the whole list.
     - medium
     - Fixed. At the tag free the engine stops the reads of the tag's contexts within three cycles and drops a hint of the tag waiting at its input. Up to four tags freed while hints are in flight between the input and placement are kept, a hint of such a tag takes no context, and a fifth free drops every hint then in flight.
     - ``make test``: ``unit_prp_tag_free`` and ``unit_prp_tag_free_ent`` (a command freed with its list read open, a hint freed while waiting at the input, and hints freed between the input and placement, alone and after four other frees)
   * - 28
     - 128 KiB sequential writes with 16 KiB DATA requests, host reads answered in 133 to 933 cycles at random (533 on average). The data mover paced its reads to the least latency seen plus 128 beats, so it kept about 270 beats open where the mean latency needs over 533, and the read port reached 57.5% against 91.1% without the pacing (81.2% against 86.6% at 283 to 783 cycles).
     - low
     - Fixed. Reads are paced to the mean latency of reads whose first beat follows a cycle without R, which carry little wait behind other due reads, plus 128 beats. The same writes now reach 98.5% at 133 to 933 cycles and 99.2% at 283 to 783, and 97.2% at a fixed 533.
     - ``make test``: ``top_perf_seq_write_spread_16k_boot`` (133 to 933 cycles) and ``top_perf_seq_write_spread_16k_enterprise`` (283 to 783 cycles), both failing below 90%
   * - 29
     - Boot build, MPS 4 KiB. A Write with NLB 23 moves 24 blocks of 4 KiB, PRP1 at a page start and PRP2 at offset FF0h of list page L1, whose qword at FF8h points to list page L2. The hint counts 24 blocks of 512 bytes, two list entries, so its read takes FF0h and FF8h both as entries. The first DATA request's total needs 23 entries, and the fill goes on from L1 + 1000h, outside the list, and uses the pointer to L2 as the data page of entry 2. For a Read the block writes 4 KiB of data over L2. The same holds in the enterprise build for an NSID without a valid format, and with other counts of entries before the pointer.
     - high
     - Fixed. The context table marks a total as firm once a request parks. A read under a hint's total that would end the list on a page's last qword stops one qword short, and the context then waits for a request, whose total decides whether that qword is the last entry or the pointer.
     - ``make test``: ``top_prp_list_ahead_chain_boot`` and ``top_prp_list_ahead_chain_enterprise`` (the case above with 1, 2, 3 and 5 entries before the pointer, a Write and a Read each), ``unit_prp_short_hint`` and ``unit_prp_short_hint_ent`` (hints that end on the last qword of a list page where it is a pointer and where it is an entry), all failing on the RTL before the fix, and mutants m88 to m99
   * - 30
     - The PRP rules bounded the reads of a command's list by three cycles after the tag free, an event no port shows. At the ports, a hinted list read that was not yet offered when its command completed came six cycles after the B handshake of the command's CQ entry.
     - low
     - Fixed in the specification. The bound is given at the ports: seven cycles after the B handshake of the CQ entry, plus the cycles of the waits the PRP rules list (six after the manager port takes the response of a CMB CQ). The sentences on the tag free say that it comes after the write response.
     - not checked by a test: a probe over the top-level rows saw no list read after its command's B handshake, and a stress case outside the suite saw seven cycles at most
