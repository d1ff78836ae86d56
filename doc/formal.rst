Formal verification
===================

The command tracker (``hn_trk``) is proved without a bound by k-induction,
its progress properties included. The completion
engine (``hn_cpl``) is proved against the CQ pipe's proved contract rather
than together with the pipe, by k-induction except for two properties with a
bounded proof and its progress bound, which only the simulation checks. The CQ pipe of the queue context store
(``hn_qctx_cqpipe``) is proved without a bound by a split induction (see the
CQ pipe proof). All proofs run in SymbiYosys at 4 queues and 8 tags. They build
the boot configuration (the CQ pipe proof the enterprise one as well) with
``HN_NUM_IOQ=3`` and ``HN_NUM_TAGS=8``, which
gives the admin pair plus three I/O queue pairs, two admin tags (0 and 1) and
six I/O tags (2 to 7). Two mutants of the SGL walker are proved equivalent to
the unit by the same flow.

Each proof has a harness that instantiates the unit, drives every input
through assumptions that follow the interface rules, keeps a shadow of what
the unit's users can see and asserts against it. The proof flow reads
SystemVerilog through the slang front end of Yosys, which takes immediate
assertions or a clocked ``assert property`` of one expression. The harness
assertions are written in that form, and every property is written again as a
concurrent assertion in a checker module that runs in simulation under a
random testbench. The harness assertions, the strengthening invariants
included, run in that simulation as well.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - File
     - Content
   * - ``formal/hn_fv_pkg.sv``
     - shadow tag phases, the CQ model state and the predicted CQ pipe outcome
   * - ``formal/hn_fv_assert.svh``
     - clocked one-expression assertion, assumption and cover macros, and the
       macro that splits a proof into groups
   * - ``formal/hn_fv_trk.sv``, ``formal/hn_fv_trk.sby``
     - tracker harness and its proof
   * - ``formal/hn_fv_cq.sv``, ``formal/hn_fv_cq.sby``
     - CQ pipe harness, its invariants and its proof
   * - ``formal/hn_fv_trk_sim.sv``, ``formal/tb_hn_fv_trk.sv``, ``formal/hn_fv_trk.f``
     - tracker properties as concurrent assertions, random testbench, file list
   * - ``formal/hn_fv_cq_sim.sv``, ``formal/tb_hn_fv_cq.sv``, ``formal/hn_fv_cq.f``
     - CQ pipe properties as concurrent assertions, random testbench, file list
   * - ``formal/hn_fv_cpl_pkg.sv``
     - tag phases of the completion engine harness, the entry address and
       layout the harness expects, and the progress bound
   * - ``formal/hn_fv_cpl.sv``, ``formal/hn_fv_cpl.sby``
     - completion engine harness with the modelled CQ and SQ pipes, its
       invariants, and its induction and bounded proofs
   * - ``formal/hn_fv_cpl_sim.sv``, ``formal/tb_hn_fv_cpl.sv``, ``formal/hn_fv_cpl.f``
     - completion engine properties as concurrent assertions, random
       testbench, file list
   * - ``formal/hn_eq_sgl.sv``, ``formal/hn_eq_sgl.sby``, ``formal/eq_stage.sh``
     - miter of the SGL walker against a mutated copy, its proof, and the
       script that makes the copies from the mutant table
   * - ``formal/run.sh``
     - runs the proofs of one set and the three testbenches on two seeds

Running
-------

``make formal`` calls ``formal/run.sh``, which takes the simulator command
from ``SIM``, its top and seed options from ``SIM_TOP_OPT`` and
``SIM_SEED_OPT`` (the values of the tool include in ``tools/``), and writes
into ``BUILD`` (``build/formal`` by default). Each proof row ends with its set.
``make formal`` (``FORMAL_SET=ci``) runs the rows marked ``ci``, and ``make
formal-release`` (``FORMAL_SET=all``) runs every row, those marked ``release``
included. Both run the three testbenches. The rows left to the release are the
tracker's ``bmc`` and ``bmc_inv`` and the completion engine's ``deep_post``,
``deep_entry`` and ``cover_deep``, for the reasons given in the README. The
proof tasks run side by side, at most ``FORMAL_JOBS`` at once (8 by default),
each under its own wall-clock limit, and each is judged only when all have
ended. Each line gives the wall time and the processor time of the task's
whole process tree.
The script prints one ``PASS`` or ``FAIL`` line per proof and per simulation
and ends with ``N passed, N failed``. A task passes only when SymbiYosys
reports PASS. FAIL, UNKNOWN, TIMEOUT, ERROR and a task stopped at its limit are
failures, and so is a simulation that exits non-zero or prints no ``PASS``
line.

The cover tasks remove every assertion before they search, because the
assertions play no part in reaching a cover and only slow the solver. Each
task names its solver in its ``.sby`` file: Boolector for the tracker cover,
Bitwuzla for the tracker induction groups, the mutant miters, the CQ groups
that relate counts (``prove_count``, ``prove_write``, ``prove_write_count``,
``prove_ram0`` to ``prove_ram3`` and ``prove_model0`` to ``prove_model3``) and
the completion engine induction, the bounded model checker of ABC (``bmc3``)
for the bounded tracker tasks and the completion engine's bounded tasks, and
Yices for the rest. In
our runs Boolector took the tracker cover in under a third of the time Yices
needed, and Bitwuzla the m09 miter in about a fifth.

CQ pipe proof
-------------

The harness holds a reference model of each CQ (created, size, head, tail,
phase, reserved slots and bound SQs), written from the specification's rules
for doorbells, posts and slot reservation. When an op enters the pipe the
model predicts its response and updates itself, and the prediction travels
with the op for the pipe's three cycles. The admin CQ takes no reservations,
and a post to it is granted only while room is left.

The environment obeys these rules:

- ``rst_ni`` is low in the first cycle only. A controller reset comes one
  cycle at a time and with no op on offer. Ops already in the pipe may still
  be there.
- Every op offer stays valid and unchanged until taken. ``hold_i`` is free.
- Each client sends only its own ops: fetch sends Reserve (1 to 8 slots) and
  Unreserve on I/O CQs, the completion engine sends Post, the admin engine
  sends Create, Delete, Bind, Unbind and Query, the reset controller creates
  CQ 0, and doorbells send Head with any 16-bit value. No page op arrives.
- When an op enters the pipe it is legal for the model's state: Create names a
  missing CQ with QSIZE of 1 or more, Delete an unbound CQ with nothing
  reserved, Bind a CQ with fewer than 3 bound SQs, Unbind a bound one,
  Unreserve at most what is reserved, and a Post to an I/O CQ has a
  reservation to consume.

QSIZE and the queue base address are free, so the proof covers every queue
size from 2 to 65,536 entries. Only the cover task takes QSIZE 1 to 3 or 65535,
so that small queues wrap within its bound. It also sends ops to CQ 0 and 1
only, with tag, page pointer and base address zero, because no cover reads
them and the search took less than half the time that way.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - ``one_rsp_a``, ``rsp_order_a``
     - Every op gets exactly one response, three cycles after it entered, with
       its kind, source, queue and tag, so responses come in pipe order.
   * - ``post_room_a``
     - No post is granted into a CQ whose occupied entries have reached size - 1.
   * - ``post_grant_a``, ``post_phase_a``
     - A post is granted exactly when the model grants it, at the model's tail
       slot and with its phase, and the model inverts the phase when the tail
       wraps from size - 1 to 0.
   * - ``phase_wrap_a``
     - The pipe writes the phase of a granted post inverted exactly when its
       new tail is 0.
   * - ``head_check_a``
     - A head doorbell is refused exactly when the queue is missing, the value
       is not below the size or it moves the head past the posted tail.
   * - ``reserve_grant_a``, ``unreserve_a``
     - A reservation grants min(request, size - 1 - occupied - reserved) and an
       unreservation returns the count left.
   * - ``reserve_rule_a``, ``reserved_in_room_a``
     - For every queue the pipe holds valid, posted plus reserved entries in
       the context RAMs never exceed size - 1 (outside the initialization that
       follows a controller reset), and the same holds for the op in the write
       stage. The simulation checks the same rule for every CQ as
       ``cq_reserve_rule_a`` and ``cq_reserved_in_room_a``.
   * - ``bound_count_a``
     - Bind, Unbind and Query report the model's count of bound SQs.
   * - ``accept_bound_a``
     - An op offered with ``hold_i`` low is taken within 12 cycles
       (2 x 6 inputs), counted outside initialization. The fairness
       assumption is that the op stays unheld. The bound comes from the
       round-robin pick, which serves every other input at most once first,
       and from the same-queue spacing, which costs at most one cycle after
       each take.

The induction rests on these invariants, each also an assertion:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Rule
   * - ``inv_ram_a``, ``inv_valid_a``
     - For each queue the context RAMs and the valid bit hold the model's
       state, or, while an op of the queue is in stage B or C, the state the
       model had when that op entered.
   * - ``inv_b_model_a``, ``inv_c_model_a``
     - The model of a queue with an op in stage B or C is that op applied to
       the state it entered with.
   * - ``inv_b_read_a``, ``inv_c_read_a``
     - Stage B (RAM read or forward from stage D) and stage C hold the RAM
       words of their queue.
   * - ``inv_b_expect_a``, ``inv_c_expect_a``, ``inv_b_legal_a``, ``inv_c_legal_a``, ``inv_b_valid_a``, ``inv_c_valid_a``
     - The prediction travelling with an op is the model's outcome of that op
       from its entry state, the op was legal there, and the valid bit the
       stage read matches.
   * - ``inv_c_sums_a``, ``inv_c_occupied_a``, ``inv_c_released_a``, ``inv_c_fill_a``
     - The sums stage B prepares for stage C follow from the RAM words, and
       stage C takes an existing CQ as contiguous.
   * - ``inv_c_write_count_a``, ``inv_c_write_a``
     - The words stage C writes are the model's state after the op (size,
       head, tail, phase, reserved count, bound SQs and the contiguous flag),
       and the valid bit it leaves matches the model.
   * - ``inv_b_c_apart_a``, ``inv_init_a``, ``inv_pending_a``
     - Stages B and C never hold the same queue, the initializer runs with an
       empty pipe and all valid bits clear, and the model holds no queue while
       initialization is due.
   * - ``inv_model_sane_a``
     - Every created queue in the model keeps occupied + reserved below its
       size, head and tail below its size, fewer than 4 bound SQs, and no
       reservation on the admin CQ.
   * - ``inv_no_walk_a``
     - Enterprise build only. No list walk is in flight, because no CQ is
       built from a PRP list.
   * - ``inv_last_a``, ``inv_turn_a``, ``inv_wait_a``
     - The round-robin pointer names an input. The wait count of an input is
       at most twice the takes of other inputs since it began waiting, and
       those takes plus the inputs still ahead of it in the round-robin order
       never exceed the number of inputs.

The induction depth is 2. The proof is split into 15 groups that run as
separate tasks. Each proves its own assertions and assumes every other
assertion of the harness up to two cycles back (``HN_FV_PROVE`` in
``formal/hn_fv_assert.svh``), so the groups together prove every assertion at
every cycle by induction over time. The proof flow checks a clocked assertion
one step late, so an assumption of the cycle before meets the assertion it
stands for in the same step. An earlier version of the macro took the other
groups one cycle back, which made the groups circular, and the proof was run
again with the macro fixed.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Group
     - Task
     - Assertions
   * - 1
     - ``prove_rsp``
     - ``one_rsp_a``, ``rsp_order_a``, ``post_room_a``, ``post_grant_a``,
       ``post_phase_a``, ``phase_wrap_a``, ``reserved_in_room_a``
   * - 6
     - ``prove_count``
     - ``head_check_a``, ``reserve_grant_a``, ``unreserve_a``,
       ``bound_count_a``
   * - 10 to 13
     - ``prove_ram0`` to ``prove_ram3``
     - ``reserve_rule_a`` and ``inv_ram_a`` of CQ 0 to 3, one CQ a group
   * - 20 to 23
     - ``prove_model0`` to ``prove_model3``
     - ``inv_valid_a``, ``inv_pending_a`` and ``inv_model_sane_a`` of CQ 0 to
       3, one CQ a group
   * - 8
     - ``prove_write_count``
     - ``inv_c_write_count_a``
   * - 9
     - ``prove_write``
     - ``inv_c_write_a``
   * - 3
     - ``prove_b``
     - stage B invariants, ``inv_last_a``, ``inv_init_a``
   * - 4
     - ``prove_c``
     - stage C read and sum invariants
   * - 5
     - ``prove_progress``
     - ``accept_bound_a``, ``inv_turn_a``, ``inv_wait_a``, and
       ``inv_no_walk_a`` in the enterprise build

The same groups run in the enterprise build as tasks ``ent_prove_rsp`` to
``ent_prove_write_count`` (``HN_ENTERPRISE``, still at 4 queues and 8 tags),
with contiguous CQs only, so they show that the list walk of that build
leaves contiguous CQs alone. The walk's in-flight count must be tied to the
CQs for the induction there. Without ``inv_no_walk_a`` the walk's full flag
could stand high from the first step and hold every op off, and
``inv_wait_a`` failed. ``inv_c_sums_a`` also had to allow a list flag in
stage C for a missing CQ, because the initializer clears the contiguous bit
of every CQ and the enterprise build reads that bit for any op.

The RAM and model invariants were first proved in one group each, over all
four CQs, which took about 21 and 7 minutes in CI. With one CQ a group and the
words of the write stage proved apart (``inv_c_write_a`` and
``inv_c_write_count_a``), the RAM groups no longer redo the grant and wrap
sums. All groups close, the longest (``prove_b``) in 153 s in the run of the
results table. The cover task (bound 22) reaches a granted admin post and a refused
head doorbell at step 12, a refused reservation on a full CQ at step 14 and a
post with phase 0 after a wrap at step 20. The search stops once every cover
is reached, so a lower bound would not shorten it, and nearly all of its time
goes into steps 15 to 20.

We compared solvers on single tasks, two at a time on a machine shared with
other work (load average 20 to 35 on 8 cores). On ``inv_c_write_a`` with the
reserved count still in it, Bitwuzla closed in 306 s, while Yices and
Boolector had no answer after 6.7 and 6 minutes and were stopped. On the
cover task, Yices and Boolector took 511 s and 501 s over the full
environment, and 207 s and 204 s with the cover environment above. Holding
``hold_i`` low and ``clear_i`` low as well did not make the search faster.
ABC ``pdr`` proved ``prove_progress`` in 218 s, against under 10 s by
k-induction with Yices, and had not ended ``prove_ram0`` when it was stopped
after 360 s, so it is not used.

Tracker proof
-------------

The harness follows every tag through the phases its users see: free, taken
(handed out on ``io_tag`` or ``adm_tag``), recorded, completed (a COMPLETE with
the current generation was accepted) and posted (the completion was taken on
``cpl``). It also keeps each tag's generation, the DATA requests of the current
generation whose ``be_done`` has not been taken, the DATA requests of any
generation still owed a ``be_done``, and the transfers sent to the data path
whose result has not come back.

The environment obeys these rules:

- ``rst_ni`` is low in the first cycle only.
- Every input offer stays valid and unchanged until taken. Offers may be
  withdrawn in the cycle of a controller reset.
- A controller reset (``ctrl.clear``) comes one cycle at a time, from an idle
  tracker, with ``ctrl.data_abort`` already raised and no transfer outstanding.
  ``data_abort`` stays raised until the reset.
- A record is written once for a tag just taken, with that tag's generation.
- DATA with the current generation comes from the tag's holder (FTL or
  firmware by ``fw``) before its COMPLETE, for an opcode that moves data. Its
  range is fixed (offset 0, 4 bytes, total 4,096). DATA with a stale
  generation may name any tag.
- A COMPLETE with the current generation comes once, from the holder the
  record names (FTL or firmware, admin engine, or dispatch for ``DestNone``),
  and never while a DATA of the same tag is still on offer. A stale COMPLETE
  may name any tag.
- The data path answers each transfer once, with its tag and generation.
- A tag is freed once, after its completion was taken.
- A tag is freed only once every ``be_done`` of that tag has been taken, and a
  controller reset comes only once every ``be_done`` has been taken. The
  second rule is step 4 of the controller reset in the specification, which
  clears the tables only after every ``be_done``. The specification holds a
  COMPLETE for the ``be_done`` of the tag's current DATA requests but sets no
  such limit on the free for a DATA request with a stale generation. We need
  it because the generation has 4 bits, so a ``be_done`` held back over 16
  generations of its tag would carry the generation of a later command.
- Data pointers and DW1 are zero, CIDs and DW0 use two bits and status
  fields three bits, so that the proof stays small.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - ``io_tag_owned_a``, ``adm_tag_owned_a``
     - A tag offered on a stream is free in the shadow and belongs to that
       stream, so no tag is handed out twice without a free in between.
   * - ``io_tag_gen_a``, ``adm_tag_gen_a``
     - The generation offered with a tag is 0 after ``rst_ni`` plus one for
       every free of that tag and every controller reset.
   * - ``io_count_bound_a``, ``adm_count_bound_a``
     - Free count plus tags in use never exceeds the stream's tag count, so no
       tag is freed twice.
   * - ``io_count_exact_a``, ``adm_count_exact_a``
     - Free count plus tags in use equals the stream's tag count whenever no
       free or initializer write is in the second pipe stage.
   * - ``cpl_data_done_a``
     - A completion is offered only when every ``be_done`` of the tag's DATA
       requests has been taken.
   * - ``cpl_once_a``, ``cpl_status_a``
     - A completion is offered once per accepted COMPLETE, with its status and
       DW0 unless a transfer error replaced them.
   * - ``cpl_ids_a``
     - A completion carries the CID, SQ ID and CQ ID of its tag's record.
   * - ``stale_no_write_a``
     - A DATA or COMPLETE with a stale generation writes no tag state.
   * - ``stale_done_a``, ``xfer_live_a``
     - A ``be_done`` for an old generation reports DoneAborted, and every
       transfer carries the current generation of a dispatched tag.
   * - ``done_owed_a``
     - A ``be_done`` is offered only for a tag that is still owed one, counted
       over all DATA requests of the tag, stale ones included, so no request
       gets two.
   * - ``io_offer_bound_a``, ``adm_offer_bound_a``
     - While a tag of the stream is free, one is offered within 3 cycles
       (``OfferBound``, the free-list write, the RAM read and the output
       buffer). Cycles of a controller reset and of the initializer pass that
       follows it or ``rst_ni`` are not counted.

The progress properties need no fairness assumption, because the tag offers
wait on no input. A cycle counts towards the bound when the shadow holds a
free tag of the stream and the stream offers none, so the count starts at the
later of the free and the end of the initializer pass. We leave out the
controller reset and the initializer pass because the specification gives no
bound there. The tag lists are among the per-tag tables that return to their
reset state in step 4 of a controller reset, and no port offers while the
logic behind it is in reset. An earlier version of the properties counted
those cycles against a bound of ``NumTags`` + 2 and failed when a controller
reset came after a free and before the freed tag was offered, because the
wait before the reset and the 8 cycles of the initializer pass added up to 10
(``fv_trk_offer_reset`` in ``dv/tests.list`` runs that case).

Invariants
~~~~~~~~~~

For an induction proof the harness holds invariants that tie the tracker's
state to the shadow, tag by tag. Each is a clocked assertion in one of five
groups (``HN_FV_GROUP``, one ``prove_*`` task each), and all of them run in
the bounded proof and in the simulation below.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Group
     - Task
     - Invariants
   * - 1
     - ``prove_list``
     - Pointers and levels of both free-tag queues and their output buffers.
       Every listed word (RAM between the pointers, the word being read and
       the buffer) is a free tag of the list's stream with its current
       generation, and a free tag that is not returning stands in its list
       exactly once. The ownership, generation and count properties.
   * - 2
     - ``prove_state``
     - Initializer position and pass. The second stage holds the RAM words of
       its tag, read or forwarded, and request fields that agree with the
       tag. The state word of each tag matches its phase and generation, with
       a record, COMPLETE or free in the second stage taken into account. The
       record matches the shadow, and so do the holder, range and total of
       DATA.
   * - 3
     - ``prove_count``
     - The data count of a tag equals its waiting transfers, transfers out,
       counted ``be_done`` results of its current generation and taken
       results not yet counted down. The shadow's open DATA count is the same
       sum plus a DATA in the second stage, and the ``be_done`` results owed
       per tag match the queues. The active count matches the state words.
   * - 4
     - ``prove_out``
     - Queue pointers and room for what the second stage pushes. Every
       waiting transfer, ``be_done``, taken result and completion matches the
       shadow. The stale flag matches the second stage, a transfer error is
       in the shadow, a held status matches, and an idle cycle leaves the
       queues empty. The completion, stale and ``done_owed_a`` properties.
   * - 5
     - ``prove_offer``
     - Outside the initializer pass, the tags of a stream in its list plus
       its tags in use plus a free or initializer write of the stream in the
       second stage equal the stream's tag count. A free tag that has waited
       1, 2 or 3 cycles is at least as far down the list as the RAM, the read
       or the output buffer, and none waits longer. The progress properties.

The tracker's own count of owed results (``owed_q``, simulation only) is
checked against the same sums by ``inv_rtl_owed_a``, which the proof flow
does not build.

A group task asserts its own checks and assumes the others in the cycle
before. The proof flow compares an asserted expression with ``$past`` of an
assumed one in the same cycle, so the harness writes the cycle before as
``$past(expr, 2)``. With ``$past(expr)``, two tasks that each assume the
other's check both pass when both checks are false (a two-register example
showed this in induction and in a bounded run).

All five groups close by k-induction of depth 2 with bitwuzla. Together they
prove every property of the table above without a bound, under the
environment rules listed. We ran the tasks by hand outside ``make formal``,
three at a time, while other jobs kept the load average of the 8-core machine
between 15 and 40. Each group took between 23 s and 373 s (see the results
table for the last run).

With yices, ``prove_list`` had taken 1,938 s and ``prove_out`` 903 s to
1,443 s, and yices gave ``prove_count`` no answer within 2,100 s. Boolector
gave ``prove_count`` no answer within 5 minutes. We also split ``prove_list``
into three groups (each free list and the listed count) and ``prove_out`` into
three (queues, queue slots and properties). With bitwuzla the parts took 74 s
to 131 s each, about as long as the whole group (105 s and 115 s at a lower
load). ``prove_count`` split in two took 177 s and 128 s, run side by side with
the whole group, which took 203 s. The splits cost more processor time than
they save in wall time, so the groups were kept whole. Before the first split,
with every check in one induction, yices ran 30 minutes without an answer,
bitwuzla and boolector 10 minutes each, and abc ``pdr`` was at frame 5 after 5
minutes when it was stopped. Each of about a dozen induction counterexamples
on the way pointed to a missing invariant, which was then added.

To check that the progress proof can fail, ``prove_offer`` was run on two
copies of the harness. With ``OfferBound`` at 2 the induction step fails on
``adm_offer_bound_a``. With the old count, which goes on through the
controller reset and the initializer pass, it fails on ``inv_adm_wait_a`` and
``inv_io_wait_a``. Both runs end as UNKNOWN, which ``make formal`` counts as a
failure. In simulation a bound of 2 fails both progress assertions on seed 1,
and so does the old count in the ``+OFFER_RESET`` case.

Bounded proof and its depth
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Task ``bmc`` proves the properties to a bound of 18 cycles, and task
``bmc_inv`` the invariants to a bound of 12 cycles, both with abc ``bmc3``.
Both are kept as quick checks that do not rest on the invariants. The
invariants are kept out of ``bmc`` because, asserted with the properties, they
made the run much slower (frame 11 after 118 s, against frame 14 after 27 s for
the properties alone, on the same loaded machine). The initializer holds every
tag for the first 9 cycles, so the first tags are offered in cycle 9. Within 18
cycles every I/O tag can be handed out, a tag can be recorded and sent DATA
whose transfer result comes back, a command without DATA can complete and free
its tag, and stale requests can arrive. A completion that waited for DATA, the
second hand-out of most tags and the initializer pass after a controller reset
need more cycles, which the induction groups cover. In simulation the
invariants also flag bugs 4 and 5 of the table below (``inv_count_a`` and
``inv_moving_a`` for bug 5), and task ``bmc`` run against bug 5 fails
``cpl_data_done_a`` in frame 15. A failing abc ``bmc3`` run ends as ERROR
without a trace, because the trace cannot be converted, so a trace needs a
rerun with an ``smtbmc`` engine.

Two hand-outs of every tag take at least 37 cycles. The first tags are offered
in cycle 9. Before its second hand-out each of the 8 tags needs a record, a
COMPLETE and a free, and each of these 24 operations takes the one admission of
a cycle, so the last free enters no earlier than cycle 33. A freed tag is
offered 4 cycles after its free enters. Task ``twice`` (not run by ``make
formal``) looks for the first cycle with two hand-outs of every tag as the
failure of ``twice_probe_a``. It found none up to frame 26, after 345 s in a
run that took the invariants as given, and was stopped. A bounded proof to 37
cycles is out of reach (abc ``bmc3`` took 1,015 s to frame 19 and had not
finished frame 20 after 45 minutes), which is why the progress properties are
proved by induction.

The cover task (bound 17) reaches a stale DATA request, all six I/O tags in
use, a freed tag and a transfer result.

Completion engine
-----------------

The completion engine (``hn_cpl`` with ``hn_cpl_wait``) is checked against
the contract that the CQ pipe proof establishes, not together with the pipe.
The harness ``hn_fv_cpl`` instantiates the engine alone, answers its CQ ops
with a model of the pipe and keeps a shadow of every tag as the engine's
ports show it: free, taken, posted (slot granted), written (entry AW taken),
done (write response taken) and dropped (taken while a controller reset
discards completions).

The modelled CQ pipe follows the rules that the CQ pipe proof shows for this
client:

- A post taken from the engine gets its response exactly 3 cycles later with
  its kind, source, CQ and tag (``one_rsp_a``, ``rsp_order_a``), and no other
  response falls in that cycle.
- A post to the admin CQ is granted when occupied + 1 is below the size, and a
  post to an I/O CQ when the CQ holds a reservation (``post_grant_a``,
  ``post_room_a``). A granted post gets the tail slot and its phase, and the
  phase inverts when the tail wraps (``post_phase_a``, ``phase_wrap_a``).
- A head doorbell response is refused past the size or the posted tail
  (``head_check_a``) and otherwise moves the head. Doorbell values are free,
  so the host may also free slots whose entries are not yet written.
- Responses to other clients come in free cycles and carry another source.

The entry address is opaque to the engine, so the model returns the slot's
address (CQ *q* at 16 MiB + *q* x 32 MiB, slots of 16 or 32 bytes) with the
tag of the granted completion in bits 29:27. This tells apart two grants of
one slot. The reservations are counted by the harness: every I/O completion
taken and not yet posted holds one.

The rest of the environment obeys these rules:

- ``rst_ni`` is low in the first cycle only.
- The tracker offers a completion only for a free tag, holds it until taken
  and withdraws it only in a clear. Admin tags (0 and 1) complete on CQ 0 and
  SQ 0, I/O tags on I/O queues, and an I/O completion arrives only while its
  CQ has occupied + reserved + 1 below the size (its slot was reserved at
  fetch).
- The SQ pipe answers every op after 3 cycles, in order, and a head read
  returns the SQ's head, which moves on freely. This latency is assumed, as
  no proof of the SQ pipe exists.
- A write response comes only for an ID whose AW and W were taken, once, and
  is held until taken. Its response code is free.
- The reset controller clears the engine for one cycle, only after the engine
  reported idle with posting stopped and ``data_abort`` raised, and posting
  starts again only after the clear. ``data_abort`` never comes with
  ``post_en``.
- CQ sizes (2 to 65,536), entry sizes, vectors and IEN are fixed for a run.
- After ``rst_ni`` and after every clear each CQ is empty at a slot and phase
  that are free but fixed for the run, as a CQ stands after some laps. The
  specification creates a CQ at slot 0 with phase 1, which is one of these
  starts, and the others let the first posts of a bounded run already wrap.

.. list-table::
   :header-rows: 1
   :widths: 28 56 16

   * - Property
     - Rule
     - Proof
   * - ``post_offer_a``
     - Every post offered is a CqOpPost from the engine, for a completion
       taken and neither posted nor in the pipe, on the CQ its request named.
       With the pipe's grant rule this means every completion is posted at
       most once and an I/O post always has its reservation, which is the
       rule the CQ pipe proof assumes of the engine.
     - induction (6)
   * - ``post_stable_a``, ``clear_quiet_a``
     - A post offer stays unchanged until taken, and none is on offer in the
       cycle of a clear (both assumed by the CQ pipe proof).
     - induction (5)
   * - ``post_order_a``
     - A completion is granted only after every completion of its CQ that the
       engine took before it (the CQ's slots follow the order of the takes).
     - bounded
   * - ``no_overrun_a``
     - For every CQ, occupied + reserved stays below the size.
     - induction (6)
   * - ``entry_slot_a``
     - An entry AW has one beat, an ID of the engine's range with no write
       response due, and the address of a posted completion's granted slot.
     - induction (7)
   * - ``entry_strb_a``, ``entry_data_a``, ``entry_sqhd_a``
     - W carries the entry in the half the slot selects (16-byte entries) or
       in the low half with every strobe set (32-byte entries). For the
       watched tag (any tag, fixed for a run) it holds the request's DW0, DW1,
       CID, SQ ID and status and the granted phase, and its SQHD is a head of
       that SQ read no earlier than when the request was taken.
     - induction (7), ``entry_sqhd_a`` bounded
   * - ``free_after_b_a``, ``irq_after_b_a``, ``sq_op_a``
     - The tag is freed, an MSI-X request offered and the SQ's outstanding
       count retired only after the entry's write response (the message only
       for an OKAY response, on the vector and IEN of its CQ). Every SQ op is
       a head read or a retire of the engine.
     - induction (7)
   * - ``fatal_a``
     - An error write response raises ``fatal_o`` until the next clear.
     - induction (7)
   * - ``progress_a``
     - A completion reaches its entry AW within 48 prompt cycles, counted
       while posting runs, every ready of the engine's outputs is high and,
       for the admin CQ, the CQ has room. No error response may have come
       since the last clear.
     - simulation only

The engine's ports carry nothing of the data writes, so the rule that an
entry is written only after the write responses of its command's data is
split. The tracker offers a completion only after every ``be_done`` of its
DATA requests (``cpl_data_done_a`` of the tracker proof), and
``entry_slot_a`` allows an entry AW only for a completion the engine has
taken and posted.

One behaviour of the engine is allowed by the harness on purpose:

- The engine can offer a head read to the SQ pipe in the cycle of a clear, for
  a completion taken before posting stopped, and its answer comes after the
  clear and is dropped. ``clear_quiet_a`` covers the CQ pipe only, and
  whether the SQ pipe takes an op in that cycle is not checked.

Induction and its invariants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most of the properties are proved without a bound, by k-induction in three
groups that run as separate tasks, all with Bitwuzla. Group 5 (``prove_ring``,
depth 3) proves the ring and FIFO invariants below, ``post_stable_a`` and
``clear_quiet_a`` on their own. These invariants name no tag state, so they
hold whatever the wait lists hand back. Group 6 (``prove_tags``, depth 4)
proves the wait-list and ring tag invariants, ``post_offer_a`` and
``no_overrun_a``. Group 7 (``prove_write``, depth 4) proves the invariants of
the entry writes and of the work after their responses, and the entry and
after-response properties. Groups 6 and 7 take the checks of group 5 as
given, because ``prove_ring`` proves them alone, and each takes the other's
checks as held two cycles back, in the same way as the CQ pipe groups
(``HN_FV_CPL_CHECK`` in the harness). Every invariant is a clocked assertion
of the harness, so the simulation below runs all of them too.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Group 5 invariant
     - Rule
   * - ``inv_ring_ptrs_a``, ``inv_ring_valid_a``
     - The issue and head read pointers of the ring lie between its head and
       insert pointers, and the valid bits mark exactly the slots in between.
   * - ``inv_ring_fresh_a``, ``inv_ring_unread_a``, ``inv_ring_outcome_a``
     - A slot not yet issued has no park bit and no post outcome, a slot not
       yet read has no SQ head, and no slot is both parked and answered or
       OK without an answer.
   * - ``inv_issue_copy_a``
     - The registered issue head, its CQ matches and the CQ of the next slot
       are copies of the ring.
   * - ``inv_fifo_ptrs_a``, ``inv_track_count_a``, ``inv_track_entry_a``, ``inv_line_entry_a``, ``inv_out_entry_a``
     - Every post issued and not answered has one entry of the current epoch
       in the CQ track FIFO, in ring order, and sits in the modelled pipe
       (oldest first) or in the post FIFO behind it, with the tag and CQ of
       its slot.
   * - ``inv_sq_fifo_a``, ``inv_sq_entry_a``, ``inv_sq_order_a``
     - The SQ track FIFO holds the ops of the SQ op register and of the
       modelled SQ pipe. Only its oldest entry may be left from before a
       clear, and its head reads of the current epoch are the ring slots read
       and not answered, in ring order.

Groups 6 and 7 keep a ghost of the wait lists, updated on the list operations
that the ring head issues. Each listed tag has its CQ and a position counted from
the appends and pops of that CQ, so the list RAM, the link RAM and the SQ ID
RAM can be compared entry by entry.

.. list-table::
   :header-rows: 1
   :widths: 35 8 57

   * - Invariant
     - Group
     - Rule
   * - ``inv_list_len_a``, ``inv_listed_a``, ``inv_list_pos_a``
     - 6
     - A list holds its appends less its pops at distinct positions, and its
       waiting bit is set exactly while it is not empty or its last entry is
       being popped. A listed tag is taken (or posted while its repost waits
       at the ring head) on the list's CQ, its SQ ID is in the SQ ID RAM, and
       it is in the ring only as the repost of its list's head.
   * - ``inv_list_word_a``, ``inv_list_next_a``
     - 6
     - The list word of a CQ names the tags at its head and tail positions,
       and the link of each listed tag names the tag at the next position,
       except for the words that an operation under way is about to write.
   * - ``inv_wait_state_a``, ``inv_wait_pop_a``, ``inv_wait_peek_a``, ``inv_wait_maps_a``
     - 6
     - The registers of the wait engine during an append, a pop and a peek,
       the bitmap bits past the last CQ, and the drain candidate's copies of
       its bits.
   * - ``inv_drain_a``, ``inv_drain_busy_a``, ``inv_repost_a``, ``inv_before_run_a``
     - 6
     - The drain offer is the head of its list. At most one repost is in the
       ring, and only while a drain is under way. A drain under way has its
       head being read, on offer, reposted or being popped, unless a
       controller reset dropped the repost. Nothing is listed or issued
       before posting first starts after a reset.
   * - ``inv_ring_unique_a``, ``inv_ring_shadow_a``, ``inv_in_pipe_a``, ``inv_line_unique_a``
     - 6
     - Ring slots hold distinct tags with the CQ and SQ of their requests. A
       slot answered OK holds a posted tag and every other slot a taken one,
       and only a slot whose post is out has its tag in the modelled pipe.
   * - ``inv_ring_post_a``, ``inv_aw_a``, ``inv_w_a``, ``inv_tag_where_a``, ``inv_wr_a``
     - 7
     - The post response kept for a slot answered OK is the granted address,
       phase, entry size, vector and IEN of its tag. The AW on offer and every
       write ID with a response due belong to a posted or written tag, with
       write information that matches its request. A posted tag is in the
       ring or on the AW, a written tag holds exactly one write ID, and a done
       tag has an entry in the work FIFO that still owes its free.
   * - ``inv_act_fifo_a``, ``inv_act_entry_a``, ``inv_act_unique_a``, ``inv_credit_a``
     - 7
     - The work FIFO after the write responses, its done flags and pending
       offers, ``fatal_o`` against the error responses seen, and the
       harness's retire and message credits against the entries that still
       owe them.
   * - ``inv_watch_a``, ``inv_payload_read_a``
     - 7
     - The payload word of the watched tag holds its request's fields while
       the tag is taken or posted, and the payload read word is that of the
       ring head.
   * - ``inv_cq_model_a``
     - 6
     - The model's head and tail lie within the CQ.

The group 6 and 7 invariants read internal names of both modules (the ring, its
FIFOs, the wait engine's state, RAMs and drain registers, the write IDs and
the work FIFO), so a change there must be followed in the harness.

Bounded part
~~~~~~~~~~~~

Two properties are proved to a bound only:

- ``post_order_a`` would need invariants that tie the order of each wait list
  and of the ring to the harness's record of older completions, and these are
  not written.
- ``entry_sqhd_a`` is not an invariant of the engine. The SQ head index wraps
  at 65,536, so the modular comparison of the harness fails once an SQ has
  moved a full lap while a completion waits, which the engine cannot see.

Tasks ``bmc_post`` (``post_order_a``) and ``bmc_entry`` (``entry_sqhd_a``)
check them to 12 steps in the full environment. Tasks ``deep_post`` (22
steps) and ``deep_entry`` (18 steps) check them in a narrowed environment
(``HN_FV_DEEP``): only the two admin tags complete, posting runs from the
second cycle, and there is no controller reset, no error response, no head
doorbell on another CQ and no response to another client. All four use ABC's
``bmc3``. A completion that comes back to a 2-entry CQ needs its tag freed
and taken again, so a second wrap takes 17 steps (``cover_deep`` reaches
``wrap_twice_c`` there), and both depths cover it. A refused completion
granted again from its wait list (``wake_c``) was first reached in step 19,
so ``deep_post`` covered a wake-up. Since a post waits for the answer to an
older post of its CQ, the wake-up comes in step 23, beyond both depths. A run
of ``deep_post`` to 24 steps by hand had reached step 21 after 219 s, with
each step taking about twice as long as the one before, and was stopped. The full
environment reaches neither within 12 steps. In a run of ``bmc_post`` to 20
steps by hand, each step past 12 took several times as long as the one
before, so the full environment stays at 12.

To keep the bounded tasks and the induction small, every task but the
simulation fixes the CQ sizes at 2, 2, 3 and 4 entries (CQ 0 to 3) and keeps
two bits of CID, DW0, DW1 and SC, with the other entry fields zero
(``HN_FV_SMALL``). The bounded tasks also start every memory and FIFO word at
zero, where the hardware starts with unknown contents. The induction does not
depend on the start state. The engine's own assertions are left to the
simulation in every task.

``progress_a`` is in no task, because its bound of 48 cycles is longer than
any depth reached. The cover task ``cover_deep`` (depth 25, in the narrowed
environment, so every trace it finds is one of the full environment too)
reaches a refused post (``park_c``), an entry write (``entry_c``), a granted
post that wraps the tail and inverts the phase to 0 (``wrap_c``), a second
wrap of the 2-entry admin CQ (``wrap_twice_c``) and a completion granted from
its wait list (``wake_c``). Its depth was 20 and a cover task of the full
environment at depth 10 reached the first three, until a post began to wait for
the answer to an older post of its CQ. That moved the first refused post from
step 8 to step 12 and the wake-up to step 23, and the full-environment cover
had not ended step 11 after 8 minutes, so it was dropped.

Mutant equivalence
------------------

Mutants m09 and m12 of the mutant table change lines of ``hn_prp_sgl`` that
only matter in states where the changed value is never read (the reasons are
in the mutant list). ``formal/eq_stage.sh`` copies the unit and writes one
copy per mutant with the table's new text on the table's line, checking that
the line still holds the old text. The miter ``hn_eq_sgl`` drives the unit and
the copy from the same inputs, with the walk RAM and its read register equal
at power-up, and asserts that every output is equal in every cycle after
reset.

The proof is k-induction at depth 3 in the enterprise build, with the context
count ``NumCtx`` cut from 16 to 2 in a copy of the package so that the walk
RAM stays small. Its invariant (``same_state_a``) states that every register
and RAM word of the two copies is equal, except the ones the mutated line
writes and the registers that follow them:

- m09: the copy also moves the descriptor index and its line when the walk
  stands at its root or at the last descriptor of its segment, and from there
  the next state always goes to the error state. The descriptor index may
  differ in the error, idle and load states, and the load replaces the whole
  walk. The line index (``line_index_q``) and the segment-end flag
  (``seg_at_last_q``) follow the walk a cycle late, so they may also differ in
  the prep state, at whose end the line index is summed again from the loaded
  walk. The line increment (``line_inc_q``) is one more cycle behind and may
  also differ in the step state, which does not read it.
- m12: the window valid bit may be set in the copy and clear in the unit only
  for the context of the window while that context's saved walk (if any)
  stands at its root descriptor, or while that context walks from its root.
  A walk at its root never looks the window up (``root_no_read_a``), and the
  segment step that leaves the root clears the bit in both.

Both tasks run in ``make formal``, m09 with a limit of 300 s and m12 with
600 s. On the current walker each closed in 26 s to 61 s of wall-clock time
in our runs, which varied with the load of the machine. An earlier m09
invariant required the line index and the segment-end flag to be equal in the
prep state. After a load that follows the error exit both still hold the
copy's own values there, so that invariant was false and its induction could
not close.

To check that the miter can fail, the m09 task was run as a bounded check of
depth 20 against mutant m06 (killed by ``unit_prp_ent``) on the current
walker. It failed ``same_state_a`` at step 11.

Simulation of the same properties
---------------------------------

``tb_hn_fv_trk`` and ``tb_hn_fv_cq`` instantiate the harnesses and drive them
with random legal traffic read from the shadow, so the harness assumptions act
as checks on the testbench. The checker modules ``hn_fv_trk_sim`` and
``hn_fv_cq_sim`` hold every property as a concurrent assertion with
implication, cycle delays and repetition, and the harness assertions and the
units' own assertions run as well. The tracker testbench runs 100,000 cycles
with random readies, stale requests, transfer errors, abort lookups and about
one controller reset in 2,000 cycles. It sends no stale DATA for a tag that
waits for its free, and frees a tag only once its ``be_done`` results have been
taken. With ``+OFFER_RESET`` it runs instead the directed case of a controller
reset before the offer of a freed tag (see the tracker proof), and fails unless
an admin tag is offered within ``OfferBound`` cycles of the end of the
initializer pass. The CQ testbench
runs 100,000 cycles over queue sizes of 2 to 65,536 entries with random holds
and controller resets. Each testbench fails unless it reached tag reuse,
completions after DATA, stale requests and resets (tracker) or phase 0 posts,
granted admin posts, refused reservations and refused doorbells (CQ pipe). The
CQ testbench also checks ``cq_state_match_a``, which compares head, tail,
phase, reserved count and size in the write stage with the model.
``make formal`` runs the CQ testbench in the boot build only. It was run by
hand in the enterprise build as well (``+define+HN_ENTERPRISE`` added to
a copy of its file list), where it passed on seeds 1 and 2 with the same
counts as in the boot build, because it creates contiguous CQs only.

``tb_hn_fv_cpl`` drives the completion engine harness in the same way, and
``hn_fv_cpl_sim`` holds its properties as concurrent assertions. The
testbench uses the full environment of the harness without the bounded
proof's settings: CQ sizes of 2 to 65,536 entries (CQ 1 always 2, CQ 0 2 to
4) with random start slots and phases, full entry fields, memories starting unknown, and the engine's own
assertions on. It checks the entry fields of every tag against its own copy
of the requests, where the harness checks only the watched tag. Over 100,000
cycles it gives random readies, doorbells (mostly only past written entries,
sometimes up to the posted tail, sometimes any value), write responses in any
order with one error in 2,000, and about one controller reset in 4,000
cycles, with a stop after every error response. Stretches of 50 to 400 prompt
cycles, in which every ready is high, let the progress bound apply. In the
last 2,000 cycles no completion is offered, every ready is high and doorbells
free every CQ, and the testbench fails if any tag has not come back free.
It also fails unless it reached refused posts, parked completions posted
after a wake-up, at least two wraps of a 2-entry CQ, controller resets and
entries written after one.

Results
-------

In the final CI run ``make formal`` ran beside the simulation targets with
three entries at a time (``FORMAL_JOBS=3``) and passed all 55 of them (49
proof tasks and the six simulation seeds). The longest were the completion
engine's ``prove_tags`` (733 s), ``prove_write`` (594 s) and ``deep_post``
(587 s), then its ``cover_deep`` (251 s) and the CQ pipe's ``ent_prove_b``
(166 s). Every tracker task ended within 112 s and every CQ pipe group within
166 s.

The table below gives the run times of the hand runs described with each
proof, which loaded the machine differently, so they are a guide only. The
tracker rows come from a copy of ``formal/run.sh`` that held only the tracker
entries, with the same limits and ``FORMAL_JOBS=3``, at a load average between
18 and 22 (6 minutes 11 s in all). Every tracker task has a limit of 10
minutes, except ``bmc`` and ``prove_count``, which took up to 403 s and 373 s
at a load average above 30 and have 15 minutes.

The CQ pipe rows come from a later run of the CQ pipe tasks and testbench
alone, through a copy of the lists in ``formal/run.sh`` with
``FORMAL_JOBS=2``, on a machine shared with other work at a load average of
15 to 41 on 8 cores. The 33 entries took 14.5 minutes in all. Every CQ pipe
task has a limit of 10 minutes in ``make formal``.

The completion engine rows come from its tasks run by hand with the same
commands, three at a time at a load average of about 20, on the final engine.
An earlier run, at most two at a time on a shared machine with a load average
of 15 to 35, was on the engine before a post waited for the
answer to an older post of its CQ. Its ``prove_tags`` and ``prove_write`` took
418 s and 278 s in that run (463 s and 350 s in an earlier one). On the final
engine, at three tasks side by side and a load average of about 20, they took
956 s and 738 s of wall clock (455 s and 302 s of CPU time), and ``deep_post``
with the stricter ``post_order_a`` took 652 s (270 s of CPU time), so these
three have limits of 20 minutes.

.. list-table::
   :header-rows: 1
   :widths: 30 18 12 14 26

   * - Check
     - Mode
     - Depth
     - Run time
     - Result
   * - CQ pipe, ``prove_rsp``
     - k-induction
     - 2
     - 11 s
     - PASS
   * - CQ pipe, ``prove_count``
     - k-induction
     - 2
     - 9 s
     - PASS
   * - CQ pipe, ``prove_write``
     - k-induction
     - 2
     - 61 s
     - PASS
   * - CQ pipe, ``prove_write_count``
     - k-induction
     - 2
     - 71 s
     - PASS
   * - CQ pipe, ``prove_ram0``
     - k-induction
     - 2
     - 14 s
     - PASS
   * - CQ pipe, ``prove_ram1``
     - k-induction
     - 2
     - 21 s
     - PASS
   * - CQ pipe, ``prove_ram2``
     - k-induction
     - 2
     - 31 s
     - PASS
   * - CQ pipe, ``prove_ram3``
     - k-induction
     - 2
     - 30 s
     - PASS
   * - CQ pipe, ``prove_model0``
     - k-induction
     - 2
     - 10 s
     - PASS
   * - CQ pipe, ``prove_model1``
     - k-induction
     - 2
     - 68 s
     - PASS
   * - CQ pipe, ``prove_model2``
     - k-induction
     - 2
     - 61 s
     - PASS
   * - CQ pipe, ``prove_model3``
     - k-induction
     - 2
     - 60 s
     - PASS
   * - CQ pipe, ``prove_b``
     - k-induction
     - 2
     - 153 s
     - PASS
   * - CQ pipe, ``prove_c``
     - k-induction
     - 2
     - 37 s
     - PASS
   * - CQ pipe, ``prove_progress``
     - k-induction
     - 2
     - 6 s
     - PASS
   * - CQ pipe cover
     - cover
     - 22
     - 190 s
     - PASS, all 4 reached (steps 12 to 20)
   * - CQ pipe enterprise build, ``ent_prove_rsp``
     - k-induction
     - 2
     - 18 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_count``
     - k-induction
     - 2
     - 13 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_write``
     - k-induction
     - 2
     - 58 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_write_count``
     - k-induction
     - 2
     - 64 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_ram0``
     - k-induction
     - 2
     - 17 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_ram1``
     - k-induction
     - 2
     - 25 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_ram2``
     - k-induction
     - 2
     - 26 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_ram3``
     - k-induction
     - 2
     - 51 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_model0``
     - k-induction
     - 2
     - 16 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_model1``
     - k-induction
     - 2
     - 60 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_model2``
     - k-induction
     - 2
     - 63 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_model3``
     - k-induction
     - 2
     - 65 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_b``
     - k-induction
     - 2
     - 173 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_c``
     - k-induction
     - 2
     - 45 s
     - PASS
   * - CQ pipe enterprise build, ``ent_prove_progress``
     - k-induction
     - 2
     - 9 s
     - PASS
   * - Mutant m09 miter
     - k-induction
     - 3
     - 14 s
     - PASS
   * - Mutant m12 miter
     - k-induction
     - 3
     - 15 s
     - PASS
   * - Tracker properties (``bmc``)
     - BMC
     - 18
     - 239 s
     - PASS
   * - Tracker invariants (``bmc_inv``)
     - BMC
     - 12
     - 178 s
     - PASS
   * - Tracker ``prove_list``
     - k-induction, bitwuzla
     - 2
     - 76 s
     - PASS
   * - Tracker ``prove_state``
     - k-induction, bitwuzla
     - 2
     - 86 s
     - PASS
   * - Tracker ``prove_count``
     - k-induction, bitwuzla
     - 2
     - 128 s
     - PASS
   * - Tracker ``prove_out``
     - k-induction, bitwuzla
     - 2
     - 114 s
     - PASS
   * - Tracker ``prove_offer``
     - k-induction, bitwuzla
     - 2
     - 24 s
     - PASS
   * - Tracker cover
     - cover
     - 17
     - 124 s
     - PASS, all 4 reached (steps 10 to 16)
   * - Tracker simulation, seeds 1 and 2
     - 100,000 cycles
     -
     - 2 s each
     - PASS. Seed 1: 15,166 tags reused, 5,126 completions after DATA, 2,039
       stale requests, 52 controller resets. Seed 2: 15,026, 5,187, 1,957 and
       54.
   * - Tracker simulation, ``+OFFER_RESET``
     - directed
     -
     - 1 s
     - PASS, an admin tag is offered in the first cycle after the initializer
       pass (row ``fv_trk_offer_reset`` of ``dv/tests.list``, run by the test
       runner rather than ``formal/run.sh``)
   * - CQ pipe simulation, seeds 1 and 2
     - 100,000 cycles
     -
     - 1 s and 2 s
     - PASS. Seed 1: 12,306 granted posts, 4,546 with phase 0, 4,290 admin
       posts, 4,050 full refusals and 10,319 refused doorbells. Seed 2:
       11,584, 4,665, 4,341, 4,824 and 10,573.
   * - Completion engine, ``prove_ring``
     - k-induction
     - 3
     - 131 s
     - PASS
   * - Completion engine, ``prove_tags``
     - k-induction
     - 4
     - 956 s
     - PASS
   * - Completion engine, ``prove_write``
     - k-induction
     - 4
     - 738 s
     - PASS
   * - Completion engine, ``bmc_post`` (``post_order_a``)
     - BMC
     - 12
     - 90 s
     - PASS
   * - Completion engine, ``bmc_entry`` (``entry_sqhd_a``)
     - BMC
     - 12
     - 34 s
     - PASS
   * - Completion engine, ``deep_post`` (``post_order_a``, narrowed)
     - BMC
     - 22
     - 652 s
     - PASS
   * - Completion engine, ``deep_entry`` (``entry_sqhd_a``, narrowed)
     - BMC
     - 18
     - 272 s
     - PASS
   * - Completion engine ``cover_deep``
     - cover
     - 25
     - 272 s
     - PASS, all 5 reached: ``wrap_c`` in step 7, ``entry_c`` 9, ``park_c`` 12, ``wrap_twice_c`` 17, ``wake_c`` 23
   * - Completion engine simulation, seeds 1 and 2
     - 102,000 cycles
     -
     - 1 to 2 s each
     - PASS. Seed 1: 8,612 entries, 576 refused posts, 433 posts after a
       wake-up, 1,415 wraps of 2-entry CQs, 19 controller resets, longest
       prompt wait 27 cycles (admin) and 9 (I/O). Seed 2: 9,389, 985, 676,
       1,372, 20, 26 and 10.

Deliberate test bugs
--------------------

Each bug below was planted in a copy of the source outside the repository, and
the proof was run unchanged against it. The step is the cycle of the first
failing assertion of the bounded proof. The simulation caught every one of
them as well. The tracker rows were run before ``cpl_ids_a`` was added. The
CQ pipe rows were first run against an earlier bounded CQ proof (bound 17).
Bugs 7, 8 and 10 were run again against the induction proof in its current 15
groups, where the induction step of the named group failed on the property in
the last column (UNKNOWN, which ``make formal`` counts as a failure). Because
each group assumes the others, a group whose own property a bug breaks can
still pass, and one failing group fails the proof. The line of bug 9 has
since changed, and it was not run again. Bug 12 was run against the current
harness only, as a bounded check to depth 14 with every assertion asserted.
These runs came before ``inv_no_walk_a`` was added and ``inv_c_sums_a`` was
relaxed for missing CQs, and neither change alters the boot build. Tracker bugs 1, 4 and 6 were run against the tracker induction
groups with bitwuzla in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 18 35 18 8 16

   * - #
     - File
     - Change
     - Failing property
     - Step
     - Induction proof
   * - 1
     - ``hn_trk_free.sv``
     - ``io_push`` loses its tag range check, so admin tags join the I/O list
     - ``io_tag_owned_a``, ``io_count_bound_a``
     - 10
     - ``prove_list``, ``inv_io_ram_a``, ``inv_listed_a`` and ``io_count_bound_a``
   * - 2
     - ``hn_trk.sv``
     - the first initializer pass writes generation 1 instead of 0
     - ``io_tag_gen_a``, ``adm_tag_gen_a``
     - 10
     - bounded proof only
   * - 3
     - ``hn_trk.sv``
     - DATA skips the generation check (``else if (!gen_match)`` becomes ``else if (1'b0)``)
     - ``stale_done_a``
     - 12
     - bounded proof only
   * - 4
     - ``hn_trk_tag_fifo.sv``
     - ``count_o`` leaves out the read in flight
     - ``io_count_exact_a``
     - 12
     - ``prove_list``, ``io_count_exact_a``
   * - 5
     - ``hn_trk.sv``
     - a COMPLETE posts at once whatever the data count (``if (state_cur.count == '0)`` becomes ``if (1'b1)``)
     - ``cpl_data_done_a``
     - 15
     - bounded proof only
   * - 6
     - ``hn_trk_free.sv``
     - ``adm_tag_valid_o`` waits for ``adm_tag_ready_i``
     - ``adm_offer_bound_a``
     - 12
     - ``prove_offer``, ``adm_offer_bound_a``
   * - 7
     - ``hn_qctx_cqpipe.sv``
     - a post keeps the phase at wrap (``c_ptr_q.phase ^ c_wrap`` becomes ``c_ptr_q.phase``)
     - ``phase_wrap_a``
     - 15
     - ``prove_rsp``, ``phase_wrap_a``, and ``prove_write``, ``inv_c_write_a``
   * - 8
     - ``hn_qctx_cqpipe.sv``
     - a head doorbell is no longer checked against the posted tail
     - ``head_check_a``
     - 12
     - ``prove_write``, ``inv_c_write_a`` (``prove_count`` passes)
   * - 9
     - ``hn_qctx_cqpipe.sv``
     - a reservation takes all slots when one more than the room is asked (``c_want_total_q <= c_fill_limit + 1'b1``)
     - ``reserve_grant_a``
     - 12
     - not run again
   * - 10
     - ``hn_qctx_cqpipe.sv``
     - an admin post no longer needs room (``&& (c_fill_limit != '0)`` removed)
     - ``post_room_a``, ``post_grant_a``
     - 14
     - ``prove_write``, ``inv_c_write_a`` (``prove_rsp`` passes)
   * - 11
     - ``hn_qctx_cqpipe.sv``
     - the response of a Query op is dropped
     - ``one_rsp_a``
     - 10
     - not run
   * - 12
     - ``hn_qctx_cqpipe.sv``
     - a reservation is granted in full beyond the room (``&& !c_short_q`` removed from ``c_take_all``)
     - ``inv_c_write_count_a``
     - 11
     - ``prove_write_count``, ``inv_c_write_count_a`` (``prove_count`` passes)

The completion engine bugs below were planted in the same way in a copy of
``hn_cpl.sv`` and run against the testbench (seed 1) and, where a step is
given, against the named bounded task. The cycle is the testbench cycle of
the first failing assertion. Bug 13 was also run against ``prove_tags``,
whose base case passed (no I/O post is offered within its 4 steps) and whose
induction step failed on ``inv_out_entry_a``, which ``make formal`` counts as
a failure. The other bugs were not run against the induction tasks, and the
bounded tasks named in the table had the property groups of that run.

.. list-table::
   :header-rows: 1
   :widths: 5 45 22 10 18

   * - #
     - Change
     - Failing property
     - Cycle
     - Bounded proof
   * - 12
     - the entry is written with the phase inverted (``hd_post.phase`` becomes ``!hd_post.phase``)
     - ``entry_data_a``
     - 16
     - ``bmc_entry``, step 9
   * - 13
     - a post names the SQ instead of the CQ (``cq_op_new.qid = cq_slot.sqid``)
     - ``post_offer_a``
     - 47
     - ``bmc_post``, step 4
   * - 14
     - the retire is issued again in every cycle until the entry's work is done (``&& !retire_done_q`` removed)
     - ``sq_op_a``
     - 22
     - ``bmc_after``, step 13
   * - 15
     - bit 0 of the CID is inverted in the entry
     - ``entry_data_a``
     - 16
     - not run
   * - 16
     - the phase kept from the post response is always 1
     - ``entry_data_a``
     - 16
     - not run
   * - 17
     - SQHD is one less than the head read
     - ``entry_data_a`` (SQHD check)
     - 20
     - not run
   * - 18
     - the tag is also offered for freeing when an entry AW is taken
     - ``free_after_b_a``
     - 17
     - not run
   * - 19
     - head doorbells no longer unblock a CQ (``evt_valid = cq_live``)
     - ``progress_a``
     - 683
     - beyond the depth
   * - 20
     - a parked completion is posted as well (``cq_load = cq_advance``)
     - ``post_offer_a``
     - 1,174
     - beyond the depth
   * - 21
     - a completion no longer parks behind an older one of its CQ that was refused and has not yet joined the wait list (``|ahead_parked`` removed)
     - ``post_order_a``
     - 38,198
     - beyond the depth

What the proofs leave out
-------------------------

- The tracker's progress bound does not count the cycles of a controller
  reset and of the initializer pass after it (see the tracker proof).
- The tracker harness takes one rule the specification does not state: a tag
  is freed only once every ``be_done`` of it has been taken, also that of a
  DATA request with a stale generation.
- The completion engine induction and its bounded tasks fix the CQ sizes at
  2, 2, 3 and 4 entries and narrow the entry fields. ``post_order_a`` and
  ``entry_sqhd_a`` hold to 12 steps in the full environment and to 22 and
  18 steps in the narrowed one, which covers two wraps of the 2-entry admin
  CQ but neither a wake-up from the wait list (step 23) nor a controller
  reset. That a parked completion is woken and posted once room
  appears, and the progress bound of 48 cycles, are liveness properties and
  are checked by the simulation only. The SQ pipe's latency
  and answers are assumed, and the entry address the harness hands out
  carries the tag, which a real CQ pipe does not. The enterprise build of the
  engine (PRP-list CQs and their page wake-ups) is not checked.
- The CQ pipe is proved with contiguous CQs only, in both builds. PRP-list
  CQs, page ops, the list walk and its requests, stale page pointers and the
  wake-up responses of page ops are not proved. The harness creates
  contiguous CQs only and offers no page op, and its model grants a post
  without asking whether the slot's page is known, so a run with the PRP-list
  path enabled needs a model of the walk and of the page answers first, which
  was not in reach for this proof.
- Of a CQ pipe response the proof checks kind, source, queue and tag, the ok
  bit and count of the op kinds in the property table, and the slot and phase
  of a granted post. The entry address, ``cmb``, ``cqes``, ``vector`` and
  ``ien``, the bad doorbell event and the walk outputs are not checked, and
  the entry size (``iocqes_i``) is free.
- Abort lookups are driven in the tracker proof but their answers are not
  checked, and neither are the event queue, ``fatal_o`` and
  ``active_cmds_o``.
- DATA range checks and FTL protocol violations are not exercised, because
  every current-generation request is legal.
- Entry addresses are not checked, and ``rst_ni`` is asserted only at the
  start.
- The harnesses read registers inside the units by name (the tracker's
  initializer and second stage, the CQ pipe's stage registers, context RAM
  words, initializer and round-robin pointer, and most of the completion
  engine's state for the invariants), so a rename there must be followed in
  the harness. The mutant miter names every
  register of ``hn_prp_sgl`` in the same way.
