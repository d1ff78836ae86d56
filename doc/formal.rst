Formal verification
===================

The command tracker (``hn_trk``) and the CQ pipe of the queue context store
(``hn_qctx_cqpipe``) are checked by bounded proofs in SymbiYosys at 4 queues
and 8 tags. The proofs build the boot configuration with ``HN_NUM_IOQ=3`` and
``HN_NUM_TAGS=8``, which gives the admin pair plus three I/O queue pairs, two
admin tags (0 and 1) and six I/O tags (2 to 7).

Each proof has a harness that instantiates the unit, drives every input through
assumptions that follow the interface rules, keeps a shadow of what the unit's
users can see and asserts against it. The proof flow reads SystemVerilog
through the slang front end of Yosys, which takes immediate assertions or a
clocked ``assert property`` of one expression. The harness assertions are
written in that form, and every one of them is written again as a concurrent
assertion in a checker module that runs in simulation under a random testbench.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - File
     - Content
   * - ``formal/hn_fv_pkg.sv``
     - shadow tag phases and the predicted CQ pipe outcome
   * - ``formal/hn_fv_assert.svh``
     - clocked one-expression assertion, assumption and cover macros
   * - ``formal/hn_fv_trk.sv``, ``formal/hn_fv_trk.sby``
     - tracker harness and its proof
   * - ``formal/hn_fv_cq.sv``, ``formal/hn_fv_cq.sby``
     - CQ pipe harness and its proof
   * - ``formal/hn_fv_trk_sim.sv``, ``formal/tb_hn_fv_trk.sv``, ``formal/hn_fv_trk.f``
     - tracker properties as concurrent assertions, random testbench, file list
   * - ``formal/hn_fv_cq_sim.sv``, ``formal/tb_hn_fv_cq.sv``, ``formal/hn_fv_cq.f``
     - CQ pipe properties as concurrent assertions, random testbench, file list
   * - ``formal/run.sh``
     - runs every proof and both testbenches on two seeds, exits non-zero unless all pass

Running
-------

``formal/run.sh`` takes the simulator command from ``SIM``, its top and seed
options from ``SIM_TOP_OPT`` and ``SIM_SEED_OPT`` (the values of the tool
include in ``tools/``), and writes into ``BUILD`` (``build/formal`` by
default). The four proof tasks run side by side, and each is judged only when
all have ended. A task passes when SymbiYosys reports PASS. FAIL, UNKNOWN,
TIMEOUT and ERROR are failures, and so is a simulation that exits non-zero or
prints no ``PASS`` line.

Tracker proof
-------------

The harness follows every tag through the phases its users see: free, taken
(handed out on ``io_tag`` or ``adm_tag``), recorded, completed (a COMPLETE with
the current generation was accepted) and posted (the completion was taken on
``cpl``). It also keeps each tag's generation, the DATA requests of the current
generation whose ``be_done`` has not been taken, and the transfers sent to the
data path whose result has not come back.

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
   * - ``stale_no_write_a``
     - A DATA or COMPLETE with a stale generation writes no tag state.
   * - ``stale_done_a``, ``xfer_live_a``
     - A ``be_done`` for an old generation reports DoneAborted, and every
       transfer carries the current generation of a dispatched tag.
   * - ``io_offer_bound_a``, ``adm_offer_bound_a``
     - While a tag of the stream is free, one is offered within 10 cycles
       (``NumTags`` + 2, the initializer pass and the free-list read).

The proof is bounded at 17 cycles. The initializer holds every tag for the
first 9 cycles, so the first tags are offered in cycle 9. Within the bound
every I/O tag can be handed out, a tag can be recorded and sent DATA whose
transfer result comes back, a command without DATA can complete and free its
tag, and stale requests can arrive. A completion that waited for DATA, the
second hand-out of a tag and the initializer pass after a controller reset
need more cycles and fall outside the bound. The simulation below covers all
three. The cover task (bound 17) reaches a stale DATA request, all six I/O
tags in use, a freed tag and a transfer result.

CQ pipe proof
-------------

The harness holds a reference model of each CQ (created, size, head, tail,
phase, reserved slots and bound SQs), written from the specification's rules
for doorbells, posts and slot reservation. When an op enters the pipe the
model predicts its response and updates itself, and the prediction travels
with the op for the pipe's three cycles. The admin CQ takes no reservations,
and a post to it is granted only while room is left.

The environment obeys these rules:

- ``rst_ni`` is low in the first cycle only. A controller reset comes with no
  op on offer.
- Every op offer stays valid and unchanged until taken.
- Each client sends only its own ops: fetch sends Reserve (1 to 8 slots) and
  Unreserve on I/O CQs, the completion engine sends Post, the admin engine
  sends Create, Delete, Bind, Unbind and Query, the reset controller creates
  CQ 0, and doorbells send Head with any 16-bit value. No page op arrives.
- When an op enters the pipe it is legal for the model's state: Create names a
  missing CQ with QSIZE of 1 or more, Delete an unbound CQ with nothing
  reserved, Unbind a bound one, Unreserve at most what is reserved, and a Post
  to an I/O CQ has a reservation to consume.
- QSIZE is 1 to 3 or 65535, so that small queues wrap within the bound and
  every size bit is used, and queue base addresses are zero.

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
       unreservation returns the count left, so reservations never go negative
       and never exceed the room.
   * - ``reserved_in_room_a``
     - In the write stage, occupied plus reserved is below the size for every
       created queue.
   * - ``bound_count_a``
     - Bind, Unbind and Query report the model's count of bound SQs.

The proof is bounded at 17 cycles. The initializer takes the first 6 cycles,
so ops enter from cycle 6 on, and a CQ of two entries can take a post, a head
doorbell and a second post that wraps its tail within the bound. That wrap is
checked in the write stage (``phase_wrap_a``). The response of the next post,
which carries the inverted phase, comes after the bound and is checked in
simulation. The cover task (bound 22) reaches a granted admin post and a
refused head doorbell at step 12, a refused reservation on a full CQ at step
14 and a post with phase 0 after a wrap at step 20.

Simulation of the same properties
---------------------------------

``tb_hn_fv_trk`` and ``tb_hn_fv_cq`` instantiate the harnesses and drive them
with random legal traffic read from the shadow, so the harness assumptions act
as checks on the testbench. The checker modules ``hn_fv_trk_sim`` and
``hn_fv_cq_sim`` hold every property as a concurrent assertion with
implication, cycle delays and repetition, and the harness assertions and the
units' own assertions run as well. The tracker testbench runs 100,000 cycles
with random readies, stale requests, transfer errors, abort lookups and about
one controller reset in 2,000 cycles. The CQ testbench runs 100,000 cycles over
queue sizes of 2 to 65,536 entries with random holds and controller resets.
Each testbench fails unless it reached tag reuse, completions after DATA,
stale requests and resets (tracker) or phase 0 posts, granted admin posts,
refused reservations and refused doorbells (CQ pipe). The CQ testbench also
checks ``cq_state_match_a``, which compares head, tail, phase, reserved count
and size in the write stage with the model. It is left out of the proof
because it makes every step several times slower.

Results
-------

The four proof tasks ran side by side on an 8-core machine that other jobs
shared, so run times are wall-clock and vary with load.

.. list-table::
   :header-rows: 1
   :widths: 30 16 12 14 28

   * - Check
     - Mode
     - Bound
     - Run time
     - Result
   * - Tracker proof
     - BMC
     - 17
     - 541 s
     - PASS
   * - Tracker cover
     - cover
     - 17
     - 350 s
     - PASS, all 4 reached
   * - CQ pipe proof
     - BMC
     - 17
     - 557 s
     - PASS
   * - CQ pipe cover
     - cover
     - 22
     - 180 s
     - PASS, all 4 reached
   * - Tracker simulation, seeds 1 and 2
     - 100,000 cycles
     -
     - under 2 s
     - FAIL, ``cpl_data_done_a``
   * - CQ pipe simulation, seeds 1 and 2
     - 100,000 cycles
     -
     - under 2 s
     - PASS

The tracker simulation fails on a completion that leaves while a ``be_done``
of its tag is still waiting. A DATA request that arrives after a transfer
error on its tag is answered DoneXferErr at once, without raising the data
count, so the COMPLETE that follows is passed on before that ``be_done`` has
been taken. The specification (FTL channels) holds the COMPLETE until every
``be_done`` of the tag has been taken. With ``done_ready_i`` held low the
tag can be freed and handed out again while the old ``be_done`` waits, which
``stale_done_a`` then reports as well. The sequence is longer than the
tracker proof's bound, which passes. The check stays failing until the
tracker is fixed.

Deliberate test bugs
--------------------

Each bug below was planted in a copy of the source outside the repository, and
the proof was run unchanged against it. The step is the cycle of the first
failing assertion. The simulation caught every one of them as well.

.. list-table::
   :header-rows: 1
   :widths: 6 22 40 20 12

   * - #
     - File
     - Change
     - Failing property
     - Step
   * - 1
     - ``hn_trk_free.sv``
     - ``io_push`` loses its tag range check, so admin tags join the I/O list
     - ``io_tag_owned_a``, ``io_count_bound_a``
     - 10
   * - 2
     - ``hn_trk.sv``
     - the first initializer pass writes generation 1 instead of 0
     - ``io_tag_gen_a``, ``adm_tag_gen_a``
     - 10
   * - 3
     - ``hn_trk.sv``
     - DATA skips the generation check (``else if (!gen_match)`` becomes ``else if (1'b0)``)
     - ``stale_done_a``
     - 12
   * - 4
     - ``hn_trk_tag_fifo.sv``
     - ``count_o`` leaves out the read in flight
     - ``io_count_exact_a``
     - 12
   * - 5
     - ``hn_trk.sv``
     - a COMPLETE posts at once whatever the data count (``if (state_cur.count == '0)`` becomes ``if (1'b1)``)
     - ``cpl_data_done_a``
     - 15
   * - 6
     - ``hn_trk_free.sv``
     - ``adm_tag_valid_o`` waits for ``adm_tag_ready_i``
     - ``adm_offer_bound_a``
     - 12
   * - 7
     - ``hn_qctx_cqpipe.sv``
     - a post keeps the phase at wrap (``c_ptr_q.phase ^ c_wrap`` becomes ``c_ptr_q.phase``)
     - ``phase_wrap_a``
     - 15
   * - 8
     - ``hn_qctx_cqpipe.sv``
     - a head doorbell is no longer checked against the posted tail
     - ``head_check_a``
     - 12
   * - 9
     - ``hn_qctx_cqpipe.sv``
     - a reservation takes all slots when one more than the room is asked (``c_want_total_q <= c_fill_limit + 1'b1``)
     - ``reserve_grant_a``
     - 12
   * - 10
     - ``hn_qctx_cqpipe.sv``
     - an admin post no longer needs room (``&& (c_fill_limit != '0)`` removed)
     - ``post_room_a``, ``post_grant_a``
     - 14
   * - 11
     - ``hn_qctx_cqpipe.sv``
     - the response of a Query op is dropped
     - ``one_rsp_a``
     - 10

What the proofs leave out
-------------------------

- Both proofs are bounded. The flow cannot relate RAM contents to the shadow,
  so an induction proof would need invariants that it cannot state.
- The enterprise build is not proved. PRP-list CQs, page ops and their
  wake-up responses are outside the CQ proof.
- Abort lookups are driven in the tracker proof but their answers are not
  checked, and neither are the event queue, ``fatal_o`` and
  ``active_cmds_o``.
- DATA range checks and FTL protocol violations are not exercised, because
  every current-generation request is legal.
- Entry addresses are not checked, and ``rst_ni`` is asserted only at the
  start.
- The harnesses read a few pipe registers by name (the tracker's initializer
  and second stage, the CQ pipe's write stage), so a rename there must be
  followed in the harness.
