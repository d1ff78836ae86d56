Formal verification
===================

Four units are proved in SymbiYosys: the command tracker (``hn_trk``), the CQ
pipe of the queue context store (``hn_qctx_cqpipe``), the completion engine
(``hn_cpl`` with ``hn_cpl_wait``) and the PI engine (``hn_pi``). The guard CRC
step of the PI engine is proved against the bitwise CRC. Every proof runs at 4
queues and 8 tags, built with ``HN_NUM_IOQ=3`` and ``HN_NUM_TAGS=8``. That is
the admin pair and three I/O queue pairs, admin tags 0 and 1, and I/O tags 2 to
7. The proofs build the boot configuration. The tracker, the completion engine
and the CQ pipe are also proved in the enterprise build, the CQ pipe with
contiguous CQs and, in a second harness, with PRP-list CQs. The PI engine
exists in the enterprise build only. Two mutants of the SGL walker are proved
equivalent to the unit with the same flow.

Each harness instantiates one unit, drives every input through assumptions
that follow the interface rules, keeps a shadow of what the unit's users can
see and asserts against it. The proof flow reads SystemVerilog through the
slang front end of Yosys, which takes a clocked ``assert property`` of one
expression only, so every harness check is written in that form. Each property
is written again as a concurrent assertion in a checker module, and a random
testbench per unit runs it together with the harness checks and the unit's own
assertions.

Each induction proof is split into groups that run as separate tasks. A group
asserts its own checks and assumes the checks of the other groups two cycles
back (``$past(expr, 2)`` in ``HN_FV_INV``, ``HN_FV_PROVE`` and
``HN_FV_CPL_CHECK``). The proof flow checks a clocked assertion one step late,
so an assumption of only one cycle back meets the assertion it stands for in
the same step, and two groups that assume each other's checks would both pass
with both checks false.

Each unit has, in ``formal/``, a harness (``hn_fv_trk.sv``, ``hn_fv_cq.sv``,
``hn_fv_cpl.sv``), its proof tasks in the ``.sby`` file of the same name, a
checker module with the concurrent assertions (``hn_fv_trk_sim.sv`` and so
on), a testbench (``tb_hn_fv_trk.sv`` and so on) and a file list (``.f``).
The PRP-list harness ``hn_fv_cq_list.sv`` has its own package, checker,
testbench and file list (``hn_fv_cq_list_pkg.sv`` and so on), and its tasks
are the ``list_`` tasks of ``hn_fv_cq.sby``. ``hn_fv_pkg.sv``,
``hn_fv_cpl_pkg.sv`` and ``hn_fv_assert.svh`` hold the shadow types and the
check and group macros, and ``formal/run.sh`` runs it all. The PI engine
proof keeps its files under ``hn_fv_pi`` (`PI engine proof`_).

Running
-------

``make formal`` runs the rows of ``formal/run.sh`` marked ``ci``, and ``make
formal-release`` runs every row. The rows marked ``release`` are the tracker's
``bmc``, ``bmc_inv``, ``ent_bmc`` and ``ent_cover``, the PI lanes'
``lane_tb_cover``, ``lane_fb_cover``, ``lane_tb_progress`` and
``lane_fb_progress``, the completion engine's ``prove_tags``,
``prove_write``, ``cover_deep``, ``ent_prove_tags``, ``ent_prove_write`` and
``ent_cover``, the PRP-list CQ pipe's ``list_prove_b_model`` and ``list_prove_c``, and the
contiguous CQ pipe groups of the enterprise build (``ent_prove_*`` of
``hn_fv_cq`` but ``ent_prove_progress``). Both targets also run the six
testbenches on seeds 1 and 2, the tracker and completion engine testbenches in
both builds. The tasks run side by side, at most
``FORMAL_JOBS`` at once, each under its own wall-clock limit. A task passes
only when SymbiYosys reports PASS. FAIL, UNKNOWN, TIMEOUT, ERROR and a task
stopped at its limit are failures, and so is a simulation that exits non-zero
or prints no ``PASS`` line. The cover tasks remove every assertion before they
search, because assertions play no part in reaching a cover.

Tracker proof
-------------

The harness follows every tag through the phases its users see: free, taken
(handed out on ``io_tag`` or ``adm_tag``), recorded, completed (a COMPLETE of
the current generation was accepted) and posted (the completion was taken on
``cpl``). It also keeps each tag's generation, the DATA requests of the
current generation whose ``be_done`` has not been taken, the ``be_done``
results owed to the tag over all generations, and the transfers out to the
data path.

The tracker holds back every tag free while a queued ``be_done`` without a
data count is waiting (that of a stale, rejected or aborted DATA request). The
proof asserts the rule that this hold gives (``free_done_a``) rather than
assuming it of the environment.

Environment
~~~~~~~~~~~

- ``rst_ni`` is low in the first cycle only, because the proof starts from
  the reset state.
- Every input offer stays valid and unchanged until taken, as the handshake
  rules require. An offer may be withdrawn in the cycle of a controller
  reset, which clears the units that make it.
- A controller reset (``clear_i``) lasts one cycle and comes from an idle
  tracker, with ``data_abort`` raised and no transfer outstanding.
  ``data_abort`` stays raised until the reset. This is the order of steps 2
  to 4 of the controller reset.
- A controller reset comes only once every ``be_done`` has been taken, which
  is step 4 of the controller reset.
- A record is written once, by fetch, for the tag it has just taken and with
  that tag's generation.
- DATA of the current generation comes from the tag's holder (FTL, or
  firmware with ``fw``) before its COMPLETE, for an opcode that moves data.
  A stale DATA request may name any tag. Every range is offset 0, 4 bytes,
  total 4,096, because range checks are left out.
- A COMPLETE of the current generation comes once, from the holder the record
  names (FTL or firmware, admin engine, or dispatch for ``DestNone``), and
  never while a DATA request of its tag is on offer. A stale COMPLETE may name
  any tag. This is the FTL protocol of the interface.
- The data path answers each transfer once, with its tag and generation, as
  its interface requires.
- The free of a tag is offered once, at any time after its completion was
  taken. The completion engine proves that it frees a tag only after the
  entry's write response (``free_after_b_a``).
- Data pointers and DW1 are zero, CIDs and DW0 use two bits and status fields
  three bits. The properties only compare these fields, and the narrow widths
  keep the proof small.

Properties
~~~~~~~~~~

A row proved by k-induction holds without a bound.

.. csv-table::
   :header: "Property", "Meaning", "How proved", "Result", "Target"
   :widths: 22, 42, 18, 8, 10

   "``io_tag_owned_a``, ``adm_tag_owned_a``", "A tag offered on a stream is free and belongs to that stream, so no tag is handed out twice without a free between.", "``prove_list``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``io_tag_gen_a``, ``adm_tag_gen_a``", "The generation offered with a tag is 0 after ``rst_ni`` plus one for every free of the tag and every controller reset.", "``prove_list``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``io_count_bound_a``, ``adm_count_bound_a``", "Free count plus tags in use never exceeds the stream's tag count, so no tag is freed twice.", "``prove_list``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``io_count_exact_a``, ``adm_count_exact_a``", "Free count plus tags in use equals the tag count whenever no free or initializer write is in the second stage.", "``prove_list``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``cpl_data_done_a``", "A completion is offered only once every ``be_done`` of the tag's DATA requests has been taken.", "``prove_out``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``cpl_once_a``, ``cpl_status_a``", "A completion is offered once per accepted COMPLETE, with its status and DW0 unless a transfer error replaced them.", "``prove_out``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``cpl_ids_a``", "A completion carries the CID, SQ ID and CQ ID of its tag's record.", "``prove_out``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``stale_no_write_a``", "A DATA or COMPLETE of a stale generation writes no tag state.", "``prove_out``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``stale_done_a``, ``xfer_live_a``", "A ``be_done`` of an old generation reports ``DoneAborted``, and every transfer carries the current generation of a dispatched tag.", "``prove_out``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``done_owed_a``", "A ``be_done`` is offered only for a tag still owed one, counted over all its DATA requests, stale ones included.", "``prove_out``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``free_done_a``", "A tag is freed only once every ``be_done`` of it has been taken, a stale one included, so its generation never advances while a ``be_done`` of it is owed.", "``prove_out``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``io_offer_bound_a``, ``adm_offer_bound_a``", "While a tag of the stream is free, one is offered within ``OfferBound`` (3) cycles, outside a controller reset and the initializer pass after it or after ``rst_ni``.", "``prove_offer``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "all rows above", "The same properties without the invariants.", "``bmc``, bound 18, ABC ``bmc3``", "PASS", "``make formal-release``"
   "invariants", "The invariants below.", "``bmc_inv``, bound 12, ABC ``bmc3``", "PASS", "``make formal-release``"
   "``all_io_taken_c``, ``data_back_c``, ``stale_data_c``, ``freed_c``, ``free_held_c``", "Every I/O tag in use, a transfer result, a stale DATA request, a free, and a free offer held back by an owed ``be_done`` (step 15).", "``cover``, bound 17, Boolector", "all 5 reached, steps 10 to 16", "``make formal``"

The progress properties need no fairness assumption, because the tag offers
wait on no input. A cycle counts towards the bound when the shadow holds a
free tag of the stream and the stream offers none. The cycles of a controller
reset and of the initializer pass are not counted, because the specification
gives no bound there and no port offers while the logic behind it is in reset.
The ``fv_trk_offer_reset`` row of ``dv/tests.list`` runs a controller reset
between a free and the offer of the freed tag, and checks that a tag is
offered within the bound after the initializer pass.

The first tags are offered in cycle 9. Within the bound of ``bmc`` every I/O
tag can be handed out, a transfer result can come back, a command without DATA
can complete and free its tag, and stale requests can arrive. A completion
that waited for DATA, a second hand-out of a tag and the initializer pass
after a controller reset need more cycles, so only the induction covers them.
A failing ABC ``bmc3`` run ends as ERROR without a trace, and a trace needs a
rerun with an ``smtbmc`` engine.

Invariants
~~~~~~~~~~

The invariants tie the tracker's state to the shadow, tag by tag. Each group
(``HN_FV_GROUP``) is one task and also proves the properties named in the
table above.

.. csv-table::
   :header: "Group", "Task", "Invariants"
   :widths: 8, 16, 76

   "1", "``prove_list``", "Pointers and levels of both free-tag queues and their output buffers. Every listed word is a free tag of the list's stream with its current generation, and a free tag that is not returning stands in its list exactly once."
   "2", "``prove_state``", "Initializer position and pass. The second stage holds the RAM words of its tag and request fields that agree with it. Each tag's state word matches its phase and generation, and the record, holder, range and total of DATA match the shadow."
   "3", "``prove_count``", "The data count of a tag equals its waiting transfers, transfers out, counted ``be_done`` results and taken results not yet counted down. The owed ``be_done`` results per tag match the queues, and the active count matches the state words."
   "4", "``prove_out``", "Queue pointers and room for what the second stage pushes. Every waiting transfer, ``be_done``, taken result and completion matches the shadow, and so do the stale flag, transfer errors and held status. The count of queued results without a data count matches the queue (``inv_uncounted_a``)."
   "5", "``prove_offer``", "The tags of a stream in its list, in use and in a second-stage write equal its tag count. A free tag that has waited 1, 2 or 3 cycles is at least as far down the list as the RAM, the read or the output buffer."

The tracker's own count of owed results is checked against the same sums by
``inv_rtl_owed_a`` in simulation only.

Tracker in the enterprise build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``ent_`` tasks of ``hn_fv_trk.sby`` build the harness and the tracker with
``HN_ENTERPRISE``, which adds the PI part of the record in its one-port RAM
and the block checks of a DATA request (``hn_trk_md``). A DATA request waits
three cycles there before it is admitted. Every group and property of the boot
build is proved again, with these changes:

- The record's PI part follows the rules of the format table and of release.
  It is zero, or it has VALID set, MS of 1 to 16, PI type 0 with PRCHK and
  PRACT clear or 1 to 3, MPTR zero and ILBRT, LBAT and LBATM of two bits.
- Every DATA range is offset 0, 4,096 bytes, total 4,096, buffer address 0,
  which is whole blocks in every format, fits the buffer with the largest
  metadata and stays far below the host maximum.
- The data path never answers ``DoneReject``.

Group 6 (``ent_prove_md``) proves two properties of its own and the
invariants they need. Every transfer offered carries the PI part of its tag's
record (``xfer_pi_a``), and no ``be_done`` is ``DoneReject`` (``md_no_reject_a``),
so no legal request is refused by the metadata checks. Its invariants tie the
PI RAM word of every recorded tag to the shadow, the word on the RAM output
and the registered format fields and block figures to the request on offer,
the refusal flags to zero for a live request in the second stage, and the PI
words beside the transfer queue to the transfers in it. The group also needs
that a live DATA request in the second stage has a data opcode and that a data
path end in the second stage is no rejection, which the boot build never had
to state.

The stale record read of ``inv_rec_read_a`` is compared with ``===``, because
a stale request may read a record word never written, which is unknown on both
sides in simulation. ``ent_bmc`` (bound 18, ABC ``bmc3``) checks the
properties without the invariants, and ``ent_cover`` (bound 21) reaches every
cover of the boot build and ``md_xfer_c``, a transfer of a tag whose format
has metadata, at steps 10 to 18. The testbench runs in the enterprise build
from ``hn_fv_trk_ent.f``, with a format with metadata on three records in four.

Range violations with metadata are not exercised, for the same reason as in the
boot build, and neither is the host total above 256 KiB, so the refusal side of
the metadata checks is left to the unit and top-level tests.

CQ pipe proof
-------------

The harness holds a reference model of each CQ (created, size, head, tail,
phase, reserved slots and bound SQs), written from the specification's rules
for doorbells, posts and slot reservation. When an op enters the pipe the
model predicts its response and updates itself, and the prediction travels
with the op for the pipe's four cycles. The pipe picks an op (stage A), reads
its context (B), makes the pointer sums (S), writes the context (C) and
answers (D). The admin CQ takes no reservations, and a post to it is granted
only while room is left.

Environment
~~~~~~~~~~~

- ``rst_ni`` is low in the first cycle only, because the proof starts from
  the reset state.
- A controller reset lasts one cycle and comes with no op on offer, because
  its clients stop first (step 1 of the controller reset). Ops already in the
  pipe may still be there.
- Every op offer stays valid and unchanged until taken. ``hold_i`` is free,
  so every stall pattern is included.
- Each client sends only its own ops. Fetch sends Reserve (1 to 8 slots) and
  Unreserve on I/O CQs, the completion engine sends Post, the admin engine
  Create, Delete, Bind, Unbind and Query, the reset controller creates CQ 0,
  and doorbells send Head with any 16-bit value. No page op arrives, because
  every CQ of this harness is contiguous.
- An op is legal for the model's state when it enters. Create names a missing
  CQ with a QSIZE of 1 or more and Delete an unbound CQ with nothing
  reserved, because the admin engine ends the other cases with an error
  status first. Bind names a CQ with fewer than 3 bound SQs, as only 3 I/O
  SQs exist, and Unbind a bound one. Unreserve returns at most what is
  reserved. A Post to an I/O CQ has a reservation to consume, which
  the completion engine proof shows (``post_offer_a``).
- QSIZE and the base address are free, so every queue size from 2 to 65,536
  entries is proved. Only the cover task narrows them, to QSIZE 1 to 3 or
  65535 on CQ 0 and 1 with zero tag, page pointer and base address, so that
  small queues wrap within its bound.

Properties
~~~~~~~~~~

.. csv-table::
   :header: "Property", "Meaning", "How proved", "Result", "Target"
   :widths: 22, 42, 18, 8, 10

   "``one_rsp_a``, ``rsp_order_a``", "Every op gets exactly one response, four cycles after it entered, with its kind, source, queue and tag, so responses come in pipe order.", "``prove_rsp``, k-induction 2, Yices", "PASS", "``make formal``"
   "``post_room_a``", "No post is granted into a CQ whose occupied entries have reached size - 1.", "``prove_rsp``, k-induction 2, Yices", "PASS", "``make formal``"
   "``post_grant_a``, ``post_phase_a``", "A post is granted exactly when the model grants it, at the model's tail slot and with its phase, and the phase inverts when the tail wraps to 0.", "``prove_rsp``, k-induction 2, Yices", "PASS", "``make formal``"
   "``phase_wrap_a``", "The pipe writes the phase of a granted post inverted exactly when its new tail is 0.", "``prove_rsp``, k-induction 2, Yices", "PASS", "``make formal``"
   "``reserved_in_room_a``", "The op in the write stage leaves posted plus reserved entries at most size - 1.", "``prove_rsp``, k-induction 2, Yices", "PASS", "``make formal``"
   "``reserve_rule_a``", "For every queue the pipe holds valid, posted plus reserved entries in the context RAMs never exceed size - 1 outside initialization.", "``prove_ram0`` to ``prove_ram3``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``head_check_a``", "A head doorbell is refused exactly when the queue is missing, the value is not below the size, or it moves the head past the posted tail.", "``prove_count``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``reserve_grant_a``, ``unreserve_a``", "A reservation grants min(request, size - 1 - occupied - reserved), and an unreservation returns the count left.", "``prove_count``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``bound_count_a``", "Bind, Unbind and Query report the model's count of bound SQs.", "``prove_count``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``accept_bound_a``", "An op offered with ``hold_i`` low is taken within ``AcceptBound`` (12) cycles outside initialization.", "``prove_progress``, k-induction 2, Yices", "PASS", "``make formal``"
   "all rows above, enterprise build", "The same properties with ``HN_ENTERPRISE`` and contiguous CQs, so the list walk leaves contiguous CQs alone.", "``ent_`` tasks of the same groups and engines", "PASS", "``make formal``"
   "``admin_post_c``, ``bad_head_c``, ``full_refusal_c``, ``phase_flip_c``", "A granted admin post and a refused head doorbell (step 13), a refused reservation on a full CQ (step 15), and a post with phase 0 after a wrap (step 21).", "``cover``, bound 22, Yices", "all 4 reached", "``make formal``"

The fairness assumption of ``accept_bound_a`` is that the op stays unheld. The
bound of twice the 6 inputs comes from the round-robin pick, which serves
every other input at most once first, and from the same-queue spacing, which
costs at most one cycle after each take.

Invariants
~~~~~~~~~~

.. csv-table::
   :header: "Group", "Task", "Invariants"
   :widths: 10, 26, 64

   "1", "``prove_rsp``", "the response and post properties above"
   "2", "``prove_s``", "``inv_s_model_a``, ``inv_s_read_a``, ``inv_s_expect_a``, ``inv_s_legal_a``, ``inv_s_valid_a``, ``inv_s_c_apart_a``, ``inv_b_after_c_a``"
   "3", "``prove_b``", "``inv_b_model_a``, ``inv_b_read_a``, ``inv_b_expect_a``, ``inv_b_legal_a``, ``inv_b_valid_a``, ``inv_b_s_apart_a``, ``inv_init_a``, ``inv_last_a``"
   "4", "``prove_c``", "``inv_c_model_a``, ``inv_c_read_a``, ``inv_c_expect_a``, ``inv_c_legal_a``, ``inv_c_valid_a``, ``inv_c_sums_a``, ``inv_c_occupied_a``, ``inv_c_released_a``, ``inv_c_fill_a``"
   "5", "``prove_progress``", "``accept_bound_a``, ``inv_turn_a``, ``inv_wait_a``, and ``inv_no_walk_a`` in the enterprise build"
   "6", "``prove_count``", "the doorbell, reservation and binding properties above"
   "8", "``prove_write_count``", "``inv_c_write_count_a``"
   "9", "``prove_write``", "``inv_c_write_a``"
   "10 to 13", "``prove_ram0`` to ``prove_ram3``", "``reserve_rule_a`` and ``inv_ram_a``, one CQ a group"
   "20 to 23", "``prove_model0`` to ``prove_model3``", "``inv_valid_a``, ``inv_pending_a`` and ``inv_model_sane_a``, one CQ a group"

The context RAMs and valid bits hold the model's state, or the state at entry
of the oldest op of the queue still in stage B, S or C, and the prediction
travelling with an op is the model's outcome from that state. Two ops of one
queue can be in stages B and C together, and the state at entry of the op in
stage B is then the model's state after the op in stage C
(``inv_b_after_c_a``). In the enterprise build ``inv_no_walk_a``
is needed because the walk's full flag could otherwise stand high from the
first step and hold every op off. ``inv_c_sums_a`` allows a list flag in stage
C for a missing CQ there, because the initializer clears the contiguous bit of
every CQ.

CQ pipe proof with PRP-list CQs
-------------------------------

The harness ``hn_fv_cq_list`` builds the enterprise pipe with contiguous and
PRP-list CQs. For each list CQ its model adds the walk that the specification
describes, which holds the pointers of the tail's page and of the page after
it, owes one list read while it is busy, and reads the first list entry again
after the last page. A host stands in for the page walker. It holds up to 8
list reads and answers any of them after any delay, with an error or with the
pointer stored at that entry. Every entry holds a pointer made from its own
address and a free key (``key_i``), so a read of a wrong entry returns a
pointer that the model does not expect. The page size (4 KiB to 64 KiB), QSIZE
and the list addresses are free.

Environment
~~~~~~~~~~~

The rules of the contiguous harness hold, with page ops coming from the host,
and these are added:

- An answer is offered only for a read the host holds, and it stays on offer
  and unchanged until taken, because the walker keeps its offer.
- CC.MPS changes only while no CQ exists and the pipe is empty, because it is
  written while the controller is disabled.
- A list CQ is an I/O CQ whose list starts on a page boundary, because Create
  checks the offset of PRP1.
- A controller reset comes only while the initializer is neither due nor
  running and once every list read from before the previous reset has been
  answered, and no list CQ is created while such a read is open. The reset
  controller clears an idle pipe and waits for host reads.
- Nothing is assumed about Creates that meet held reads. Delete I/O CQ of a
  list CQ is refused while a read of its list is out, so every list read of
  the current epoch belongs to the current walk of its queue
  (``inv_no_stray_a``, group 2), and ``delete_wait_a`` checks the refusal.
  ``fv_cq_list_alias`` in ``dv/tests.list`` runs five creates with the read
  held and passes.

Properties
~~~~~~~~~~

.. csv-table::
   :header: "Property", "Meaning", "How proved", "Result", "Target"
   :widths: 22, 42, 18, 8, 10

   "``one_rsp_a``, ``rsp_order_a``, ``post_room_a``, ``post_phase_a``", "As in the contiguous harness.", "``list_prove_rsp``, k-induction 2, Yices", "PASS", "``make formal``"
   "``post_grant_a``", "As in the contiguous harness, and a post to a list CQ is granted only while the page of its tail is held.", "``list_prove_rsp``, k-induction 2, Yices", "PASS", "``make formal``"
   "``list_post_addr_a``", "A granted post to a list CQ carries the pointer of its page plus the offset of its slot in that page.", "``list_prove_rsp``, k-induction 2, Yices", "PASS", "``make formal``"
   "``page_wake_a``", "The response to an answer is ok exactly when the answer fills a page of its own walk.", "``list_prove_rsp``, k-induction 2, Yices", "PASS", "``make formal``"
   "``list_read_a``, ``list_read_addr_a``", "Exactly the ops that need a list read send one, four cycles after they entered, to the list base + 8 x page, with the create count and reset epoch of the walk.", "``list_prove_walk``, k-induction 2, Yices", "PASS", "``make formal``"
   "``read_room_a``", "At most 8 list reads are in flight.", "``list_prove_walk``, k-induction 2, Yices", "PASS", "``make formal``"
   "``head_check_a``, ``reserve_grant_a``, ``unreserve_a``, ``bound_count_a``", "As in the contiguous harness.", "``list_prove_count``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``reserve_rule_a``", "As in the contiguous harness.", "``list_prove_ram0`` to ``list_prove_ram3``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``list_read_owed_a``", "The page of a list CQ's tail is held or being read unless a list read failed, so a post refused for its page is woken by an answer.", "``list_prove_walk0`` to ``list_prove_walk3``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``list_no_chain_a``", "An answer that fills a page never reads the chain entry at the end of a list page. A list that starts on a page holds the 512 pages of the largest CQ (65,536 entries of 32 bytes at 4 KiB).", "``list_prove_step``, k-induction 2, Yices", "PASS", "``make formal``"
   "``page_fill_c``, ``list_post_c``, ``page_wait_c``, ``stale_page_c``", "An answer that fills a page, a granted post to a list CQ, a post refused for its page, and a stale answer.", "``list_cover``, bound 24, Yices", "all 4 reached, steps 15 to 20", "``make formal``"

The cover task keeps every client but the reset controller to CQ 1 with a
QSIZE of 1 to 3 and zero tag and page pointer. The pipe also asserts
``list_page_busy_a`` (a live answer finds its walk busy), ``list_next_idle_a``
(a held next page is never being read) and ``list_no_chain_a`` in its own
code, which only the testbench runs.

Invariants
~~~~~~~~~~

.. csv-table::
   :header: "Group", "Task", "Invariants"
   :widths: 10, 26, 64

   "1", "``list_prove_rsp``", "the response and post properties above"
   "2", "``list_prove_walk``", "the list read properties above, ``inv_epoch_a``, ``inv_walks_a``, ``inv_walks_room_a``, ``inv_req_a``, ``inv_old_reads_a``, ``inv_old_pending_a``, ``inv_no_err_a``"
   "3", "``list_prove_b``", "``inv_b_read_a``, ``inv_b_s_apart_a``, ``inv_b_valid_a``, ``inv_init_a``, ``inv_last_a``"
   "4", "``list_prove_c``", "``inv_c_read_a``, ``inv_c_expect_a``, ``inv_c_legal_a``, ``inv_c_model_a``, ``inv_c_valid_a``, ``inv_c_sums_a``, ``inv_c_occupied_a``, ``inv_c_released_a``, ``inv_c_fill_a``"
   "5", "``list_prove_b_model``", "``inv_b_expect_a``, ``inv_b_legal_a``, ``inv_b_model_a``"
   "6", "``list_prove_count``", "the doorbell, reservation and binding properties above"
   "7", "``list_prove_step``", "``inv_c_walk_write_a``, ``inv_c_walk_read_a``, ``list_no_chain_a``"
   "8", "``list_prove_write_count``", "``inv_c_write_count_a``"
   "9", "``list_prove_write``", "``inv_c_write_a``"
   "10 to 13", "``list_prove_ram0`` to ``list_prove_ram3``", "``reserve_rule_a`` and ``inv_ram_a``, one CQ a group"
   "14", "``list_prove_s``", "``inv_s_read_a``, ``inv_s_walk_a``, ``inv_s_c_apart_a``, ``inv_s_valid_a``"
   "15", "``list_prove_s_model``", "``inv_s_expect_a``, ``inv_s_legal_a``, ``inv_s_model_a``, ``inv_b_after_c_a``"
   "20 to 23", "``list_prove_model0`` to ``list_prove_model3``", "``inv_valid_a``, ``inv_pending_a`` and ``inv_model_sane_a``, one CQ a group"
   "30 to 33", "``list_prove_walk0`` to ``list_prove_walk3``", "``inv_walk_ram_a``, ``inv_walk_init_a``, ``inv_live_a`` and ``list_read_owed_a``, one CQ a group"

Groups 4 and 5 are the longest and run in ``make formal-release`` only, so a
CI run proves the other groups on invariants that only a release run proves.

Completion engine proof
-----------------------

The harness ``hn_fv_cpl`` instantiates the engine alone, answers its CQ ops
with a model of the CQ pipe and keeps a shadow of every tag as the engine's
ports show it: free, taken, posted (slot granted), written (entry AW taken),
done (write response taken) and dropped (taken while a controller reset or
the fatal state discards completions). Every property of the engine but ``progress_a`` and
``wake_wait_a`` is proved without a bound by k-induction, in the boot build and
in the enterprise build (`Enterprise build`_).

The modelled CQ pipe answers as the CQ pipe proof shows for this client
(``one_rsp_a``, ``rsp_order_a``, ``post_grant_a``, ``post_room_a``,
``post_phase_a``, ``phase_wrap_a``, ``head_check_a``). A post gets its
response exactly 4 cycles after it was taken, alone in that cycle. An admin
post is granted when occupied + 1 is below the size and an I/O post when its
CQ holds a reservation, at the tail slot and phase. Head doorbell values are
free, so the host may also free slots whose entries are not yet written.
Responses to other clients come in free cycles.

The model returns the slot's address (CQ *q* at 16 MiB + *q* x 32 MiB, slots
of 16 or 32 bytes) with the tag of the granted completion in bits 29:27, so
two grants of one slot can be told apart. The harness counts one reservation
for every I/O completion taken and not yet posted.

Environment
~~~~~~~~~~~

- ``rst_ni`` is low in the first cycle only, because the proof starts from
  the reset state.
- The tracker offers a completion only for a free tag, holds it until taken
  and withdraws it only in a clear (``cpl_once_a`` of the tracker proof).
  Admin tags complete on CQ 0 and SQ 0 and I/O tags on I/O queues. An I/O
  completion arrives only while its CQ has occupied + reserved + 1 below the
  size, because its slot was reserved at fetch.
- The SQ pipe answers every op after 3 cycles, in order, and a head read
  returns the SQ's head, which moves on freely. No proof of the SQ pipe
  exists, so this latency is assumed.
- A write response comes once, only for an ID whose AW and W were taken, and
  is held until taken, as AXI requires. Its response code is free.
- CSTS.RDY is high while posting runs and stays high after posting stops,
  until ``data_abort`` rises. Posting stopped without ``data_abort`` is
  therefore a fatal state raised outside the engine. In it, as after the
  engine's own error response, completions are taken and dropped.
- The reset controller clears the engine for one cycle, only after the engine
  reported idle with posting stopped and ``data_abort`` raised, and posting
  starts again only after the clear. ``data_abort`` never comes with
  ``post_en``. This is the order of the steps of the controller reset.
- CQ sizes (2 to 65,536), entry sizes, vectors and IEN are fixed for a run,
  which leaves out Create and Delete of a CQ.
- After ``rst_ni`` and after every clear each CQ is empty at a slot and phase
  that are free but fixed for the run. A created CQ starts at slot 0 with
  phase 1, and the other starts let the first posts of the cover task wrap.

Properties
~~~~~~~~~~

.. csv-table::
   :header: "Property", "Meaning", "How proved", "Result", "Target"
   :widths: 22, 42, 18, 8, 10

   "``post_offer_a``", "Every post is a CqOpPost for a completion taken and neither posted nor in the pipe, on the CQ its request named, so each completion is posted at most once and an I/O post has its reservation.", "``prove_tags``, k-induction 4, Bitwuzla", "PASS", "``make formal-release``"
   "``post_stable_a``, ``clear_quiet_a``", "A post offer stays unchanged until taken, and none is on offer in the cycle of a clear.", "``prove_ring``, k-induction 3, Bitwuzla", "PASS", "``make formal``"
   "``no_overrun_a``", "For every CQ, occupied + reserved stays below the size.", "``prove_tags``, k-induction 4, Bitwuzla", "PASS", "``make formal-release``"
   "``entry_slot_a``", "An entry AW has one beat, an ID of the engine's range with no response due, and the address of a posted completion's granted slot.", "``prove_write``, k-induction 4, Bitwuzla", "PASS", "``make formal-release``"
   "``entry_strb_a``, ``entry_data_a``", "W carries the entry in the half the slot selects (16-byte entries) or in the low half with every strobe (32-byte). For the watched tag it holds the request's DW0, DW1, CID, SQ ID, status and the granted phase.", "``prove_write``, k-induction 4, Bitwuzla", "PASS", "``make formal-release``"
   "``free_after_b_a``, ``irq_after_b_a``, ``sq_op_a``", "The tag is freed, an MSI-X request offered and the SQ's count retired only after the entry's write response (the message only after OKAY, on its CQ's vector and IEN). Every SQ op is a head read or a retire.", "``prove_write``, k-induction 4, Bitwuzla", "PASS", "``make formal-release``"
   "``fatal_a``", "An error write response raises ``fatal_o`` until the next clear.", "``prove_write``, k-induction 4, Bitwuzla", "PASS", "``make formal-release``"
   "``post_order_a``", "A completion is granted only after every completion of its CQ that the engine took before it.", "``prove_order``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``entry_sqhd_a``", "The SQHD of the watched tag's entry is an index that the head of its SQ has held since the request was taken.", "``prove_sqhd``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``progress_a``", "A completion reaches its entry AW within ``ProgressBound`` (48) prompt cycles, counted while posting runs, every ready is high and the admin CQ has room, with no error response since the last clear. In the enterprise build a cycle counts only while every I/O CQ holds its page and no I/O completion is refused or listed.", "simulation only", "PASS", "``make formal``"
   "``park_c``, ``entry_c``, ``wrap_c``, ``wrap_twice_c``, ``wake_c``", "A refused post, an entry write, a wrap to phase 0, a second wrap of the 2-entry admin CQ, and a completion granted from its wait list.", "``cover_deep``, bound 28 (narrowed), Yices", "all 5 reached", "``make formal-release``"

The engine's ports carry nothing of the data writes, so the rule that an entry
follows the write responses of its command's data is split. The tracker offers
a completion only after every ``be_done`` of its DATA requests
(``cpl_data_done_a``), and ``entry_slot_a`` allows an entry AW only for a
completion the engine has taken and posted.

For ``entry_sqhd_a`` the harness counts the moves of the watched SQ's head
since the request was taken (``watch_moved_q``) and holds the count at all
ones once the head has been at every index. A modular comparison with the head
at the take would fail once an SQ moves a full lap while a completion waits.

Induction groups
~~~~~~~~~~~~~~~~

Groups 6 and 7 take the checks of group 5 as given, because ``prove_ring``
proves them alone, and each takes the other's checks two cycles back. Groups 8
to 10 take groups 5 to 7 as given, group 9 takes group 8 as well, and no group
rests on them. They run at depth 2, as depth 1 cannot work when an assertion is
checked one step late.

.. csv-table::
   :header: "Group", "Task", "Invariants"
   :widths: 8, 16, 76

   "5", "``prove_ring``", "Ring pointers and valid bits, ring slot outcomes and copies, the CQ track FIFO, the modelled pipe and the post FIFO, and the SQ track FIFO: ``inv_ring_ptrs_a``, ``inv_ring_valid_a``, ``inv_ring_fresh_a``, ``inv_ring_unread_a``, ``inv_ring_outcome_a``, ``inv_issue_copy_a``, ``inv_fifo_ptrs_a``, ``inv_track_count_a``, ``inv_track_entry_a``, ``inv_line_entry_a``, ``inv_out_entry_a``, ``inv_sq_fifo_a``, ``inv_sq_entry_a``, ``inv_sq_order_a``. They name no tag state."
   "6", "``prove_tags``", "A ghost of the wait lists compared entry by entry with the list, link and SQ ID RAMs, the wait engine, the drain and repost, and the tags in the ring and pipe: ``inv_list_len_a``, ``inv_listed_a``, ``inv_list_pos_a``, ``inv_list_word_a``, ``inv_list_next_a``, ``inv_wait_state_a``, ``inv_wait_pop_a``, ``inv_wait_peek_a``, ``inv_wait_maps_a``, ``inv_drain_a``, ``inv_drain_busy_a``, ``inv_repost_a``, ``inv_before_run_a``, ``inv_ring_unique_a``, ``inv_ring_tag_a``, ``inv_ring_shadow_a``, ``inv_in_pipe_a``, ``inv_line_unique_a``, ``inv_cq_model_a``."
   "7", "``prove_write``", "Post responses kept in the ring, the AW, W and write IDs, the work FIFO after the responses (tag frees and retires), ``fatal_o``, the retire credits and the message credits against the one interrupt offer registered at a write response, and the watched tag's payload: ``inv_ring_post_a``, ``inv_aw_a``, ``inv_w_a``, ``inv_tag_where_a``, ``inv_wr_a``, ``inv_act_fifo_a``, ``inv_act_entry_a``, ``inv_act_unique_a``, ``inv_credit_a``, ``inv_watch_a``, ``inv_payload_read_a``."
   "8", "``prove_older``", "Every taken tag is listed or in the ring, and of two taken tags of one CQ the one taken first comes first (a lower list position, listed while the other is not, or neither listed and a lower ring age): ``inv_taken_home_a``, ``inv_older_self_a``, ``inv_older_a``."
   "9", "``prove_order``", "The registered wait answer is the waiting bit of the issue head's CQ, and a slot's in-pipe bit is set exactly while its post is out. While a plain post is out, its CQ has no wait list and every older ring entry of its CQ is granted: ``inv_query_a``, ``inv_in_pipe_slot_a``, ``inv_post_alone_a``, ``inv_post_first_a``. ``post_order_a`` then follows in the same step, because a repost is the head of its list."
   "10", "``prove_sqhd``", "The watched SQ's head is its head at the take plus the counted moves, unless the count stands at all ones. An SQ head held in a ring slot of the watched tag lies within those moves, and a head read in flight names the SQ of its slot: ``inv_sq_moved_a``, ``inv_sqhd_ring_a``, ``inv_sq_qid_a``."

Settings
~~~~~~~~

The cover task runs in a narrowed environment (``HN_FV_DEEP``), which
completes only the two admin tags, runs posting from the second cycle, and has
no controller reset, no error response, no head doorbell on another CQ and no
response to another client, so every trace it finds is one of the full
environment too. It reaches ``wrap_c`` at step 8, ``entry_c`` at 10,
``park_c`` at 14, ``wrap_twice_c`` at 20 and ``wake_c`` at 26.

Every proof task fixes the CQ sizes at 2, 2, 3 and 4 entries and keeps two
bits of CID, DW0, DW1 and SC, with the other entry fields zero
(``HN_FV_SMALL``). Every task starts each memory and FIFO word at zero, and
the induction step does not depend on the start state. The engine's own
assertions run in the simulation only.

Enterprise build
~~~~~~~~~~~~~~~~

In the enterprise build the CQ pipe refuses a post to a PRP-list CQ while the
page of its tail is not known, and the engine parks it in the CQ's wait list.
Every list read is answered later with a ``CqOpPage`` response, which the
engine takes as a wake-up of that list, and the engine counts the parked
completions that the tracker counts for shutdown (``page_parked_o``). The
``ent_`` tasks build the harness and the engine with ``HN_ENTERPRISE`` and
take every I/O CQ to be a PRP-list CQ. The CQ model gains one bit per I/O CQ,
set while the page of its tail is held. Everything else, the six groups and
their depths included, is as in the boot build.

These assumptions are added:

- An I/O post is granted only while its CQ has a reservation and the page of
  its tail is held, because ``post_grant_a`` of the PRP-list CQ pipe proof
  shows that rule. The admin CQ is contiguous and keeps its rule.
- Any grant to an I/O CQ may move the tail off the pages held
  (``page_cross_i``). This covers every page size and entry size, the wrap
  back to the first list page and a tail that reaches a page already read.
- A page answer may come in any cycle without a post or head doorbell
  response, for any I/O CQ, in any order and after any delay, because the page
  walker holds up to 8 reads and answers them out of order. An answer that
  fills a page (``page_fill_i``) makes the page held, as ``page_wake_a`` shows
  for an ok answer. Any other answer is stale, failed or for the next page,
  and changes nothing. No answer is ever forced, because a failed list read
  leaves its CQ without a page until the next controller reset.
- After ``rst_ni`` and after every clear the page of each I/O CQ is held or
  not, freely, because the walk starts again with the first list read.

.. csv-table::
   :header: "Property", "Meaning", "How proved", "Result", "Target"
   :widths: 22, 42, 18, 8, 10

   "every property of the table above that is proved by induction", "As in the boot build. ``post_offer_a`` means a parked completion is never posted twice, ``inv_taken_home_a`` (group 8) that a taken completion is always in the ring or in a wait list, so none is lost, and ``post_order_a`` that a woken completion keeps its CQ's order.", "``ent_prove_ring`` (k-induction 3), ``ent_prove_tags`` and ``ent_prove_write`` (4), ``ent_prove_older``, ``ent_prove_order`` and ``ent_prove_sqhd`` (2), Bitwuzla", "PASS", "``make formal``, and ``make formal-release`` for ``ent_prove_tags`` and ``ent_prove_write``"
   "``page_count_a``", "``page_parked_o`` equals the number of completions in the wait lists of I/O CQs whose request had ``counted`` set.", "``ent_prove_page``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``page_wake_kept_a``", "The wait list of an I/O CQ is never held blocked while the page of its tail is held, so a page answer that fills the page always reaches the list and no wake-up is lost.", "``ent_prove_page``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``wake_wait_a``", "A completion refused or listed on an I/O CQ is granted within ``WakeBound`` (384) cycles, counted while posting runs, every ready is high and its CQ holds its page, with no error response since the last clear. The lists drain one repost at a time, so the bound allows one ``ProgressBound`` for each tag.", "simulation only", "PASS", "``make formal``"
   "``page_park_c``, ``page_wake_c``", "A page park, and a grant of a completion refused for its page.", "``ent_cover``, bound 23 (narrowed), Yices", "both reached", "``make formal-release``"

Group 11 (``ent_prove_page``) takes groups 5 to 7 as given, as groups 8 to
10 do. Its invariants tie the counted bit that the append reads from the ring
slot and that the pop reads from the payload RAM to the request
(``inv_ring_counted_a``, ``inv_payload_counted_a``), and state that in the
first cycle after ``rst_ni`` no list is blocked and no post is in the pipe
(``inv_start_quiet_a``). ``ent_prove_page`` was run on three faulty copies
outside the repository, and each ended UNKNOWN: the count check counting
every listed completion, the RTL's decrement not reading the counted bit, and
the RTL not taking a page answer as a wake-up. The enterprise testbench
also fails ``page_wake_kept_a`` on the last of these, on both seeds.

The cover task (``HN_FV_PAGE_DEEP``) completes on CQ 1 only, with posting on
from the second cycle, doorbells and page answers on CQ 1 only, and no
controller reset, error response or response to another client. It reaches
``page_park_c`` at step 9 and ``page_wake_c`` at 20. A cover of a second wrap
of the 2-entry CQ 1 after a page change and a page wake was searched to step
26 in 15 minutes without an answer and was dropped, so that case is reached in
simulation only.

That a woken completion is then posted is not proved, because it rests on the
drain's round-robin scan and the induction holds safety properties only. The enterprise
testbench checks it (``tb_hn_fv_cpl_ent``, below). The model does not tie a
page answer to a list read owed, and the CQs are never created or deleted, so
a list CQ that is deleted and created again with answers still out is not
covered here.

``tb_hn_fv_cpl_ent`` (file list ``hn_fv_cpl_ent.f``) runs ``tb_hn_fv_cpl``
in the enterprise build, on seeds 1 and 2 in ``formal/run.sh``. A grant
moves the tail off its page 1 time in 3, a missing page is answered after 0 to
30 cycles (1 time in 20 after 100 to 600), a stale or next-page answer comes
about once in 30 cycles, the page at each reset and the counted bit are
random, and the drain answers every missing page. It also checks
``page_count_a`` and ``wake_wait_a`` as concurrent assertions, and must reach
page parks, page wakes and two wraps of a 2-entry I/O CQ after a page wake of
that CQ. The progress count of the enterprise build leaves out cycles with a
page missing or waited for, because with only the missing pages left out seed
2 gave 63 prompt cycles from request to entry AW while the lists of two I/O
CQs drained one repost at a time.

Guard CRC proof
---------------

The PI engine computes the guard of a whole 32-byte buffer line in one XOR
network, ``hn_pi_crc_line``, whose rows come from constant functions of the
polynomial. ``hn_fv_crc.sv`` proves, for every register value and every line,
that it gives the same 16 bits as 256 steps of the bitwise CRC-16 (8BB7h, most
significant bit of each byte first), which the harness writes out in its own
loop. The proof (``hn_fv_crc prove`` in ``hn_fv_crc.sby``, a ``ci`` row of
``formal/run.sh``) has no state to unroll. ABC collapses the comparison into
decision diagrams, which handle XOR networks well, and proves it with pdr
(``abc collapse; strash; pdr``), because a SAT engine alone did not finish it
within 5 minutes. It is the only engine, because on two cores
the solver of a second engine took both job slots and left ABC waiting past
the limit. A copy of the harness with a wrong polynomial does not pass: ABC
ends undecided, which fails the row.

``tb_hn_fv_crc`` runs the same comparison as a concurrent assertion on random
lines and register values, and checks that the bitwise model gives D0DBh for
"123456789" and that the line step gives the same value with the string
placed behind 23 zero bytes.

PI engine proof
---------------

The PI engine is proved in two parts, both by k-induction of depth 2 with
Bitwuzla. The first part proves the engine (``hn_pi``) with each lane replaced
by a model of the lane, the second proves each lane (``hn_pi_lane`` with its
sequencer and pass pipeline) against the behaviour the model allows. Both
build the enterprise configuration.

The engine runs at 2 slots and 2 request handles a lane. The proof reads the
RTL packages with ``HN_PI_SLOTS=2`` and ``HN_PI_HANDLE_W=1``, which set
``PiSlots`` and ``HandleW``. The shipped builds define neither and keep 32
slots and 4 handles, and the testbench runs them.

The harness gives every request one of 8 numbers in the low bits of ``reqid``,
and its tag, generation and firmware bit follow from that number, so every
output can be checked against the request it names without storing the
request. It keeps each number's state (free, in the engine, in the data path,
its end back in the engine), its kind (no pass, to-buffer or from-buffer
pass), the mark given on ``xfer_o``, the end of its lines in the buffer, the
highest line bound the data mover reported for it, its place in its lane,
whether its pass started and whether it waited through a controller reset. It
also keeps the owner of each slot from the slot's naming on ``xfer_o`` to its
release.

The guard datapath is cut. The guard states of each segment
(``close_state``, ``open_state``), the codes of each block's checks
(``c_code``, ``o_code``), the line a lane takes from its read queue
(``line_head``) and the PI data the to-buffer lane writes (``write_data``) are
driven by free values in every cycle, and the codes are assumed to be among
those the check returns (pass, guard, application tag, reference tag). The
proofs therefore hold for every outcome of every block check and every word
written, and say nothing about which outcome a block gets. The guard step
itself is the CRC proof above, and the check outcomes are left to the unit and
top-level tests.

Environment
~~~~~~~~~~~

- ``rst_ni`` is low in the first cycle only.
- ``data_abort`` may rise in any cycle and falls only in a cycle in which the
  engine is idle and was idle in the cycle before, because the reset
  controller clears the tables only once every unit is idle.
- Every offer stays valid and unchanged until taken. The outputs are taken at
  free times.
- The tracker offers a request of a free number, unmarked, with the number's
  tag, generation and firmware bit. It is one block of 512 bytes with 8 or 16
  bytes of metadata (LBADS 0), at offset 0 or 512, from any dword of the
  buffer's first 256 bytes, with any layout, PI position, PI type, PRCHK and
  PRACT, and ILBRT, LBAT and LBATM of two bits.
- The data path ends every request it was given once, in any order and after
  any delay, with the mark it was given and ``DoneOk``, ``DoneXferErr`` with a
  status, or ``DoneAborted``.
- The data mover reports landed lines (``land_valid_i``) only for a
  to-buffer request it was given and has not ended, by the request's slot. The
  bounds of one request never fall and never pass the end of its lines. A
  request may get any number of reports, none included, in any cycle, during a
  controller reset too, and reports of different requests interleave freely.
- The buffer answers every granted read once, in order, at least one cycle
  after the grant, with any data.

Properties
~~~~~~~~~~

.. csv-table::
   :header: "Property", "Meaning", "How proved", "Result", "Target"
   :widths: 22, 42, 18, 8, 10

   "``xfer_once_a``, ``xfer_fields_a``", "A request leaves on ``xfer_o`` only while it is in the engine, a read only after its pass has ended, with the tag, generation, firmware bit and direction it came with, and marked exactly when it takes a to-buffer pass.", "``glue_prove``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``done_once_a``, ``done_fields_a``", "A ``be_done`` leaves only for a request whose end came back from the data path, or for a read that never left, once, with its fields and no mark.", "``glue_prove``", "PASS", "``make formal``"
   "``done_passthrough_a``, ``done_checked_a``", "An end without a pass leaves as the data path gave it. A checked end is ``DoneOk``, ``DoneAborted`` or ``DoneXferErr`` with the guard, application tag or reference tag status, and a read that ends on ``be_done`` is never ``DoneOk``.", "``glue_prove``", "PASS", "``make formal``"
   "``slot_free_a``, ``slot_lane_a``, ``slot_pass_release_a``, ``slot_release_landed_a``", "A slot named on ``xfer_o`` is held by no other request. The pass of a slot is that of its holder, with its tag, generation, number and firmware bit, and a slot is freed only by its holder, at its pass result, once the data mover's end of the request is in.", "``glue_prove``", "PASS", "``make formal``"
   "``land_all_a``, ``land_line_a``", "The landing state the engine keeps by slot is its holder's: whole only once the holder's end is in, with that end's outcome, and a line bound shown for the slot is the latest one reported for the holder.", "``glue_prove``", "PASS", "``make formal``"
   "``tb_order_a``, ``fb_order_a``", "Each lane returns its results in the order its requests reached it (to-buffer when the slot is queued, at the first landing report or the end, from-buffer when the read is queued for its check), each after its pass started.", "``glue_prove``", "PASS", "``make formal``"
   "``reset_aborted_a``, ``reset_no_pass_a``", "A request that waited for its pass while ``data_abort`` was high ends with ``DoneAborted`` and status 0, unless the data mover ended it with an error, which then decides, and a read among them never leaves on ``xfer_o``.", "``glue_prove``", "PASS", "``make formal``"
   "``idle_empty_a``", "The engine reports idle only while no request is in it.", "``glue_prove``", "PASS", "``make formal``"
   "``inv_places_a``", "Every request in the engine stands in exactly one place (a queue word, an output register, the slot read or a lane), and in a lane exactly while the shadow has it there, so none is lost or duplicated.", "``glue_prove``", "PASS", "``make formal``"
   "``lane_ready_a``, ``lane_start_a``, ``lane_result_a``, ``lane_held_a``", "A lane takes a request only with a handle free, starts passes in order, offers one result per request in order with the request's identifier, only after its pass started, and holds it unchanged until taken.", "``lane_tb_prove``, ``lane_fb_prove``, k-induction 2, Bitwuzla", "PASS", "``make formal``"
   "``lane_code_a``", "A request that waited through a reset ends ``PiAborted``, one that met no reset and whose data mover end did not fail never does, and every code is one of the lane's.", "``lane_tb_prove``, ``lane_fb_prove``", "PASS", "``make formal``"
   "``lane_read_landed_a``, ``lane_act_a``", "A lane loads a line read only below a bound reported for the read's own request or once that request's end is in, and an inserting pass reads only once its end is in. The landing state it asks for (``act_id_o``) is that of the request it is stepping.", "``lane_tb_prove``, ``lane_fb_prove``", "PASS", "``make formal``"
   "``lane_no_read_a``, ``lane_no_load_a``, ``lane_read_only_a``", "No read is loaded while ``data_abort`` is high, and none is offered in a cycle after one with it high, except one already on offer or waiting in the skid register. The from-buffer lane only reads.", "``lane_tb_prove``, ``lane_fb_prove``", "PASS", "``make formal``"
   "``lane_idle_a``, ``lane_event_room_a``", "A lane reports idle only with no request, and its event queue never drops an event.", "``lane_tb_prove``, ``lane_fb_prove``", "PASS", "``make formal``"
   "``lane_progress_a``", "With a port that grants every read or write in the cycle it is offered, answers a read in every cycle while one is owed and takes every result at once, and with every request's end in when the lane takes it, a lane that holds a request offers a result within ``ResultBound`` (31) cycles.", "``lane_tb_progress``, ``lane_fb_progress``, bound 40, ABC ``bmc3``", "PASS", "``make formal-release``"
   "``reset_doomed_c``, ``fb_result_c``, ``fb_pass_c``, ``reset_mid_pass_c``, ``tb_result_c``, ``tb_two_c``, ``tb_early_c``, ``tb_failed_end_c``", "An aborted end of a read that waited through a reset, a read result and a passed read on ``xfer_o``, a reset during a to-buffer pass, a to-buffer result and a second one, a pass that starts before its request's end is in, and a pass whose request the data mover failed.", "``glue_cover``, bound 16, Boolector", "all 8 reached, steps 5 to 11", "``make formal``"
   "``lane_aborted_c``, ``lane_two_c``, ``lane_stopped_c``, ``lane_result_c``, ``lane_early_read_c``", "A result of a request that waited through a reset, two results, a pass stopped by a reset, a whole pass ended with a check code, and a line read before its request's end is in.", "``lane_tb_cover``, ``lane_fb_cover``, bound 32, Boolector", "all 5 reached in each, steps 9 to 27", "``make formal-release``"

A request leaves at most once by the properties above, and none is lost, by
``inv_places_a``, ``idle_empty_a`` and the progress bound of each lane. With a
port that grants within ``GrantBound`` cycles and answers a read at least every
``LineBound`` cycles while one is owed, the bound is (18 + 4) x max(``GrantBound``,
``LineBound``) + ``LineBound`` + 8. It counts the 18 lines of the longest
request of the harness (520 to 528 bytes from any dword of a line), up to two
lines that take a second step and two PI writes, each at the pace of the port,
the last line, and 8 cycles for the step queue, the three pipeline stages, the
event queue and the output. The proof and the testbench use ``GrantBound`` and
``LineBound`` of 1, which gives 31. The proof is bounded, to 40 cycles from
reset, so it covers the first passes of a lane only, and the cover tasks show
that a whole pass ends at step 27. The testbench checks the same bound over
60,000 cycles in its prompt stretches. Outside them the port and the outputs
are free, and the bound does not apply.

The cover tasks narrow the lane's environment (``HN_FV_PI_COVER``) to a port
that grants and answers at once, a request of the extended layout with 8
bytes of metadata at buffer address 0, a first request whose end is in when
the lane takes it, no failed end and every reported bound shown, so that a
whole pass is found within the bound.

How the parts fit
~~~~~~~~~~~~~~~~~

The lane model (``hn_fv_pi_lane_model.sv``) is a module named ``hn_pi_lane``,
which the ``glue_`` tasks read in place of the RTL lane, and its free choices
are cut points of the proof script. It holds a ring of two requests. It
takes an offered request, starts the oldest request not yet started and offers
the oldest started request's result at free times, and its code is
``PiAborted`` for a request that waited through a reset, any code for one that
met a reset after its start or whose data mover end came in failed, and any
other code otherwise. It asks for the landing state of its oldest request.
Its buffer port offers nothing. The lane harness (``hn_fv_pi_lane.sv``) keeps
the same ring beside the lane and proves the lane rules above, which are
exactly what the model allows. Its environment is what the engine gives a
lane: a held request of the engine's shape, a data abort that falls only while
the lane is idle, reads answered in order, and the landing state of the
request the lane asks for.

The lane harness keeps that landing state by handle, from the request's
acceptance to its result: whether its end is in, whether the end failed, and
the latest line bound reported. Reports and the end come at free times, at
most one report a cycle, with bounds that never fall and never pass the end of
the request's lines, no report after the end, and any failure value before the
end. A shown bound may also be hidden in any cycle, as the engine keeps one
bound for the slot reported last. ``land_all_a`` and ``land_line_a`` of the
engine proof show that what the engine gives a lane by slot stays within this
environment. The lane proofs use identifiers of 3 bits, which the lane only
stores and returns.

Invariants
~~~~~~~~~~

The engine invariants (``inv_`` checks of ``hn_fv_pi.sv`` under
``HN_FV_PI_LANE_MODEL``) state that every word of the input queue, the read
queues, the end queue of the data path, the slot queue, the end queue of the
to-buffer lane and the two output registers names a request in the matching
state, with its fields, its place in its lane and its slot. The queue
pointers are consistent, a busy slot is named on ``xfer_o`` or waiting there,
its table word names its holder, the slot read and the lane rings hold the
lane's requests in order, and a request that waited through a reset has a
raised ``data_abort``. Each slot's queued and landed bits follow its holder
(queued once it reached the lane, landed once its end left the end queue), a
to-buffer request whose end is in stands in the end queue or in its lane, and
a kept end has a status only with ``DoneXferErr``. The lane invariants state
that the accepted requests
stand in the setup register, as the active pass or as one end step on its way
through the step queue, the pipeline and the event queue, with the handles of
their places, that the active handle follows the ends on their way, that every
step belongs to a started request, that a stopped step is an end without a
line, that the event count matches the events on their way, that the written
flags follow the head event and a write in the port or the skid register, and
that a handle's landing state is its request's and empty once it is free.

Simulation
----------

Each testbench drives its harness with random legal traffic read from the
shadow, so the harness assumptions act as checks on the testbench. A run fails
unless it reached every case listed.

- ``tb_hn_fv_trk`` runs 100,000 cycles with random readies, stale requests,
  transfer errors, abort lookups and about one controller reset in 2,000
  cycles. It first takes a stale DATA request of admin tag 0 while
  ``be_done`` is held and checks that the free waits for it. It must reach
  tag reuse, completions after DATA, stale requests, controller resets and
  two frees offered while a ``be_done`` of the tag was owed.
- ``tb_hn_fv_cq`` runs 100,000 cycles over queue sizes of 2 to 65,536 entries
  with random holds and controller resets, in the boot build, and also checks
  ``cq_state_match_a`` in the write stage. It must reach phase 0 posts,
  granted admin posts, refused reservations and refused doorbells.
- ``tb_hn_fv_cq_list`` runs 200,000 cycles in the enterprise build, with a
  quarter of the I/O CQs contiguous, queue sizes of 2 to 65,536 entries,
  random holds and entry sizes, answers after random delays with one error in
  4,000, and about one controller reset in 10,000 cycles, half of them
  followed by a new page size. It must reach posts that move to a new page,
  wraps of list CQs, posts refused for their page and stale answers.
- ``tb_hn_fv_cpl`` runs 100,000 cycles without ``HN_FV_SMALL``, with random
  start slots and phases, full entry fields, memories starting unknown and
  the engine's assertions on. It checks the entry of every tag, gives write
  responses in any order with one error in 2,000, and has stretches of
  prompt cycles for ``progress_a``. It then offers nothing for 2,000 cycles
  and fails if any tag has not come back free. It must reach refused posts,
  posts after a wake-up, two wraps of a 2-entry CQ, controller resets and
  entries written after one.
- ``tb_hn_fv_pi`` runs the PI engine harness with the RTL lanes at the shipped
  sizes (32 slots, 4 handles) for 60,000 cycles, then drains with prompt
  ports. Requests of all three kinds come on random numbers, the data path
  ends one request in 20 with an error and one in 20 aborted, reads are
  answered 1 to 4 cycles after the grant (1 in 10 after 6 to 41), and a line is all
  zeros, whose guard is zero, 3 times in 4, so checks pass as well as fail.
  The data mover reports the lines of to-buffer requests in the order they
  left on ``xfer_o``, a few lines at a time up to the last, and ends such a
  request once all its lines have landed, or earlier one time in 10. In the
  prompt stretches a request lands whole at its first report.
  About one controller reset comes in 3,000 cycles, and its data abort is held
  until the engine has been idle for two cycles. Every 2,000 cycles the ports
  and outputs are made prompt (every offer taken at once, every read answered
  in the next cycle) or random by a coin, and ``pi_tb_progress_a`` and
  ``pi_fb_progress_a`` check ``ResultBound`` (31) in the prompt stretches,
  the to-buffer one while its active pass has landed whole. The checker
  ``hn_fv_pi_sim`` holds every
  engine property as a concurrent assertion. The run fails unless every
  request comes back free in the drain and it reached 100 to-buffer results,
  100 passed reads, 20 failed reads, 5 controller resets, 3 of them during a
  pass, 5 aborted ends of requests that waited through one, and 100 lines read
  before their request's end came in.

Mutant equivalence
------------------

Mutants m09 and m12 of ``dv/mutants/table.tsv`` change lines of ``hn_prp_sgl``
that matter only in states where the changed value is never read, for the
reasons given in ``dv/mutants/known.tsv``. ``formal/eq_stage.sh`` writes one
copy of the unit per mutant with the table's new text on its line, after
checking that the line still holds the old text. The miter ``hn_eq_sgl``
drives the unit and the copy from the same inputs and asserts that every
output is equal after reset. It is proved by k-induction of depth 3 with
Bitwuzla in the enterprise build, with ``NumCtx`` cut to 2. Its invariant
``same_state_a`` states that every register and RAM word of the two copies is
equal, except those the mutated line writes and the registers that follow them
in the states where they are not read (for m12 this rests on
``root_no_read_a``). Both tasks pass in ``make formal``.

Mutant m82 gives the region flag ``meta_q`` of the PI lane sequencer
(``hn_pi_seq``) a reset value of 1. The flag is read only while a pass is
active, and the load that starts a pass clears it. The miter ``hn_eq_piseq``
compares the sequencer with its copy (staged by the same script) on every
output, with the step payload compared only while a step is offered and the
read line only with its read, as the lane reads them, and under the lane's
rule that a step is taken only while offered. Its invariants state that every
register is equal, and ``meta_q`` too while a pass is active. Both tasks,
``m82_insert`` and ``m82_check`` (the two settings of ``Insert``), are proved by
k-induction of depth 3 with Bitwuzla in ``make formal``. The same miter on a
copy that sets the flag at the load instead did not pass.

Checks that the proofs can fail
-------------------------------

To show that the proofs can fail, each fault below was put into a copy of the
source outside the repository and the proof was run unchanged against it. In an
induction task the step fails, which ends as UNKNOWN and so as a failure.
Because each group assumes the others, the failing group need not be the one
of the broken property. The tracker steps come from ``bmc`` before
``cpl_ids_a`` was added. The CQ pipe steps come from an earlier bounded CQ
proof (bound 17), except the last, which is a bounded run of the present
harness to depth 14 with every assertion asserted. The completion engine steps
come from bounded runs to 12 steps that are no longer kept.

.. csv-table::
   :header: "Unit", "Fault", "Bounded proof", "Induction proof"
   :widths: 12, 38, 25, 25

   "tracker", "Tag frees no longer held by an owed ``be_done``", "", "``free_done_a`` in ``prove_out``"
   "tracker", "No hold for a DATA request in the second stage", "", "``free_done_a`` in ``prove_out``"
   "tracker", "``OfferBound`` of 2", "", "``adm_offer_bound_a`` in ``prove_offer``"
   "tracker", "Offer wait counted through the controller reset and the initializer pass", "", "``inv_adm_wait_a``, ``inv_io_wait_a`` in ``prove_offer``"
   "tracker", "``io_push`` loses its tag range check", "``io_tag_owned_a``, ``io_count_bound_a``, step 10", "``inv_io_ram_a``, ``inv_listed_a``, ``io_count_bound_a`` in ``prove_list``"
   "tracker", "First initializer pass writes generation 1", "``io_tag_gen_a``, ``adm_tag_gen_a``, step 10", "not run"
   "tracker", "DATA skips the generation check", "``stale_done_a``, step 12", "not run"
   "tracker", "``count_o`` leaves out the read in flight", "``io_count_exact_a``, step 12", "``io_count_exact_a`` in ``prove_list``"
   "tracker", "A COMPLETE posts whatever the data count", "``cpl_data_done_a``, step 15", "not run"
   "tracker", "``adm_tag_valid_o`` waits for ``adm_tag_ready_i``", "``adm_offer_bound_a``, step 12", "``adm_offer_bound_a`` in ``prove_offer``"
   "CQ pipe", "A post keeps the phase at wrap", "``phase_wrap_a``, step 15", "``phase_wrap_a`` in ``prove_rsp``, ``inv_c_write_a`` in ``prove_write``"
   "CQ pipe", "A head doorbell is not checked against the posted tail", "``head_check_a``, step 12", "``inv_c_write_a`` in ``prove_write``"
   "CQ pipe", "A reservation of one more than the room takes all slots", "``reserve_grant_a``, step 12", "not run"
   "CQ pipe", "An admin post no longer needs room", "``post_room_a``, ``post_grant_a``, step 14", "``inv_c_write_a`` in ``prove_write``"
   "CQ pipe", "The response of a Query op is dropped", "``one_rsp_a``, step 10", "not run"
   "CQ pipe", "A reservation is granted in full beyond the room", "``inv_c_write_count_a``, step 11", "``inv_c_write_count_a`` in ``prove_write_count``"
   "completion", "Entry written with the phase inverted", "``entry_data_a``, step 9", "not run"
   "completion", "A post names the SQ instead of the CQ", "``post_offer_a``, step 4", "``inv_out_entry_a`` in ``prove_tags``"
   "completion", "CID bit 0, the kept phase or SQHD wrong in the entry, a retire repeated, a tag also freed at its entry AW", "not run", "not run"
   "completion", "Head doorbells no longer unblock a CQ, a parked completion posted as well, no parking behind an older refused completion of the CQ", "beyond the depth", "not run"

Each PI engine fault below was applied to the RTL for one run and then taken
out again, and the proof task named ended UNKNOWN at the checks given. The
first six were run from staged copies of the engine before landing reports,
and the last three on the present one.

.. csv-table::
   :header: "Fault", "Task", "Failing checks"
   :widths: 40, 20, 40

   "A lane returns the identifier at its write pointer", "``lane_tb_prove``", "``lane_result_a``"
   "The sequencer never stops a pass for a reset", "``lane_fb_prove``", "``lane_no_read_a``"
   "The slot pick ignores busy slots", "``glue_prove``", "``inv_busy_a``, ``inv_xo_a``"
   "A read arriving during a reset ends ``DoneOk``", "``glue_prove``", "``done_checked_a``, ``inv_do_a``"
   "A pass result frees the slot of the slot read", "``glue_prove``", "``slot_pass_release_a``"
   "A read that passed its check goes out on ``xfer_o`` but stays in the read queue", "``glue_prove``", "``inv_places_a``, ``inv_xo_a``"
   "A lane reads the line at the reported bound", "``lane_tb_prove``", "``lane_read_landed_a``"
   "An inserting pass reads below the reported bound", "``lane_tb_prove``", "``lane_read_landed_a``"
   "A slot taken again keeps the bound its last holder left", "``glue_prove``", "``inv_busy_a``"

The fault of the read arriving during a reset also fails ``tb_hn_fv_pi`` on
seed 1 (``pi_done_checked_a``, ``pi_reset_aborted_a`` and the harness checks),
and so does the read at the reported bound (``pi_read_landed_a``).

Each completion engine fault failed its testbench on seed 1 (``entry_data_a``,
``sq_op_a``, ``free_after_b_a``, ``progress_a``, ``post_offer_a`` or
``post_order_a``), and so did every tracker and CQ pipe fault but the two of
``free_done_a``, for which only the proof runs are recorded. The m09 miter,
run as a bounded check of depth 20 against mutant m06, fails ``same_state_a``
at step 11.

In the completion engine testbench, ``ahead_in_pipe`` of ``hn_cpl`` tied to 0
fails the order invariants of the harness and ``post_after_older_a``, though
``post_order_a`` itself did not fail within 100,000 cycles. An SQ head stored
off by one fails ``entry_sqhd_a``, ``inv_sqhd_ring_a`` and the entry check. In
the list model of the PRP-list harness, a slot address always taken from the
current page fails ``cql_post_addr_a``, and a walk that never wraps fails
``inv_c_walk_write_a`` and ``cql_read_follows_op_a``.

What the proofs leave out
-------------------------

- The tracker's progress bound does not count the cycles of a controller
  reset and of the initializer pass after it.
- The completion engine proofs run at CQ sizes of 2 to 4 entries with narrow
  entry fields. That every parked completion is woken and posted, like the
  progress bound, is checked in simulation only. The SQ pipe's latency and
  answers are assumed, and the entry address carries the tag, which a real CQ
  pipe does not. The enterprise build of the engine (PRP-list CQs, their page
  park and wake-up) is not checked. A CI run proves groups 8 to 10 on
  invariants of groups 6 and 7 that only a release run proves.
- The PRP-list harness replaces the page walker by its host, so the walker's
  AXI slots and FIFOs are not proved, and it leaves out the pick's progress
  bound for list CQs.
- Of a CQ pipe response the contiguous proof checks kind, source, queue, tag,
  the ok bit and count, and the slot and phase of a granted post. The list
  proof also checks the entry address of a post to a list CQ and the list
  reads. Neither checks ``cmb``, ``cqes``, ``vector``, ``ien`` or the bad
  doorbell event, and ``iocqes_i`` is free.
- Abort lookups are driven in the tracker proof but their answers are not
  checked, and neither are the event queue, ``fatal_o`` and
  ``active_cmds_o``.
- DATA range checks and FTL protocol violations are not exercised, because
  every current-generation request is legal.
- ``rst_ni`` is asserted only at the start.
- The completion engine may offer a head read to the SQ pipe in the cycle of
  a clear, for a completion taken before posting stopped, and the answer is
  dropped after the clear. Whether the SQ pipe takes an op in that cycle is
  not checked.
- The PI engine proofs cut the guard states, the block check codes, the lines
  a lane takes and the PI data it writes, so they do not show which code a
  block gets or what is written. The guard step is the CRC proof, and the
  codes and data are left to the unit and top-level tests.
- The PI engine proofs run at 2 slots and 2 handles, on requests of one block
  of 512 bytes with 8 or 16 metadata bytes in the buffer's first 256 bytes.
  Longer requests, other block sizes and the end of the buffer are simulated
  only. The lane geometry matters to the
  progress bound only, because every safety property of a lane holds for any
  sequence of steps the sequencer takes.
- The PI progress bound is a bounded proof to 40 cycles from reset, with a
  port that grants and answers at once and every request's end in when the
  lane takes it, so it covers the first passes of a lane. Later passes are
  checked in simulation, and slower ports and slower landing not at all.
- The landing model allows any interleaving of the reports of different
  requests, which is more than the data mover does, and does not tie a report
  to the bursts it retires. That a report's bound covers only lines that have
  landed is the data mover's to show, and its tests check it.
- The lane's read rule is checked where a read is loaded into the port
  register. The buffer port's own order after that is assumed, not proved.
- A PI pass that has read its last line when a controller reset starts ends
  with its own result, as a pass stops only at a line boundary. The proofs show
  that no further line is read and that such a pass ends with its code or
  aborted, not which.
- The PI engine ignores ``clear``, and its proof keeps it low.
- The harnesses and the miter read registers inside the units by name, so a
  rename there must be followed in the harness.

Results
-------

The tracker (both builds) and PI engine figures give the wall time and, in
parentheses, the processor time. They come from runs of their rows of
``formal/run.sh`` on 8 cores shared with other runs at a load of 6 to 17, the
tracker rows one at a time beside up to two other proof tasks, and the PI rows
3 at a time. The contiguous CQ pipe figures come from its entries of
``formal/run.sh`` alone, 2 at a time at a load of 15 to 41. The PRP-list
figures are wall times on a loaded machine. The completion engine figures give
the wall time and, in parentheses, the processor time. The times vary with the
load and are a guide only. Every task passed.

.. csv-table::
   :header: "Unit", "Task", "Time"
   :widths: 20, 50, 30

   "tracker", "``prove_list``, ``prove_state``, ``prove_count``", "18 s (17 s), 23 s (21 s), 62 s (51 s)"
   "tracker", "``prove_out``, ``prove_offer``, ``cover``", "27 s (26 s), 9 s (8 s), 39 s (37 s)"
   "tracker", "``bmc``, ``bmc_inv``", "61 s (52 s), 42 s (45 s)"
   "tracker", "testbench, seeds 1 and 2", "about 1 s each"
   "CQ pipe", "``prove_rsp``, ``prove_count``, ``prove_progress``", "11 s, 9 s, 6 s"
   "CQ pipe", "``prove_write``, ``prove_write_count``, ``prove_b``, ``prove_c``", "61 s, 71 s, 153 s, 37 s"
   "CQ pipe", "``prove_ram0`` to ``prove_ram3``", "14 s, 21 s, 31 s, 30 s"
   "CQ pipe", "``prove_model0`` to ``prove_model3``", "10 s, 68 s, 61 s, 60 s"
   "CQ pipe", "``cover``", "190 s"
   "CQ pipe", "``ent_prove_rsp``, ``ent_prove_count``, ``ent_prove_progress``", "18 s, 13 s, 9 s"
   "CQ pipe", "``ent_prove_write``, ``ent_prove_write_count``, ``ent_prove_b``, ``ent_prove_c``", "58 s, 64 s, 173 s, 45 s"
   "CQ pipe", "``ent_prove_ram0`` to ``ent_prove_ram3``", "17 s, 25 s, 26 s, 51 s"
   "CQ pipe", "``ent_prove_model0`` to ``ent_prove_model3``", "16 s, 60 s, 63 s, 65 s"
   "CQ pipe", "testbench, seeds 1 and 2", "1 s and 2 s"
   "PRP-list CQs", "``list_prove_rsp``, ``list_prove_walk``, ``list_prove_b``, ``list_prove_step``", "25 s, 25 s, 71 s, 84 s"
   "PRP-list CQs", "``list_prove_b_model``, ``list_prove_c``, ``list_cover``", "406 s, 271 s, 170 s"
   "PRP-list CQs", "``list_prove_count``, ``list_prove_write_count``, ``list_prove_write``", "29 s, 177 s, 97 s"
   "PRP-list CQs", "``list_prove_ram0`` to ``list_prove_ram3``", "71 s, 83 s, 52 s, 55 s"
   "PRP-list CQs", "``list_prove_model0`` to ``list_prove_model3``", "49 s, 183 s, 122 s, 175 s"
   "PRP-list CQs", "``list_prove_walk0`` to ``list_prove_walk3``", "24 s, 55 s, 40 s, 61 s"
   "PRP-list CQs", "testbench, seeds 1 and 2", "about 6 s each"
   "completion", "``prove_ring``, ``prove_tags``, ``prove_write``", "74 s (43 s), 961 s (479 s), 781 s (387 s)"
   "completion", "``prove_older``, ``prove_order``, ``prove_sqhd``, ``cover_deep``", "302 s (169 s), 322 s (187 s), 206 s (122 s), 481 s (276 s)"
   "completion", "testbench, seeds 1 and 2", "9 s and 8 s"
   "miter", "``m09``, ``m12``", "14 s to 61 s each, with the load"
   "tracker, enterprise", "``ent_prove_list``, ``ent_prove_state``, ``ent_prove_count``", "21 s (19 s), 28 s (27 s), 64 s (54 s)"
   "tracker, enterprise", "``ent_prove_out``, ``ent_prove_offer``, ``ent_prove_md``", "33 s (32 s), 13 s (12 s), 28 s (23 s)"
   "tracker, enterprise", "``ent_cover``, ``ent_bmc``", "113 s (112 s), 50 s (47 s)"
   "tracker, enterprise", "testbench, seeds 1 and 2", "about 1 s each"
   "PI engine", "``glue_prove``, ``glue_cover``", "27 s (26 s), 13 s (14 s)"
   "PI engine", "``lane_tb_prove``, ``lane_fb_prove``", "6 s (5 s) each"
   "PI engine", "``lane_tb_cover``, ``lane_fb_cover``", "287 s (289 s), 285 s (284 s)"
   "PI engine", "``lane_tb_progress``, ``lane_fb_progress``", "305 s (307 s), 206 s (208 s)"
   "PI engine", "testbench, seeds 1 and 2", "about 1 s each"

The testbenches reached their cases as follows.

.. csv-table::
   :header: "Testbench", "Seed 1", "Seed 2"
   :widths: 20, 40, 40

   "tracker", "14,985 tags reused, 5,141 completions after DATA, 2,057 stale requests, 49 controller resets, 29 held frees", "14,904, 5,167, 2,171, 50 and 31"
   "CQ pipe", "12,306 granted posts, 4,546 with phase 0, 4,290 admin posts, 4,050 full refusals, 10,319 refused doorbells", "11,584, 4,665, 4,341, 4,824 and 10,573"
   "PRP-list CQs", "75 list creates, 15,197 list posts, 9 page moves, 268 wraps of list CQs, 540 posts waiting on a page, 6 stale answers, 14 page size changes", "51, 11,968, 19, 296, 307, 2 and 7"
   "completion", "8,150 entries, 400 refused posts, 314 posts after a wake-up, 1,445 wraps of 2-entry CQs, 16 controller resets, longest prompt wait 28 cycles (admin) and 12 (I/O)", "11,266, 1,073, 776, 1,531, 13, 28 and 17"
   "tracker, enterprise", "13,918 tags reused, 4,654 completions after DATA, 2,251 stale requests, 61 controller resets, 27 held frees", "13,554, 4,793, 2,339, 46 and 13"
   "PI engine", "3,129 to-buffer results, 275 passed reads, 1,269 failed reads, 1,818 check failures, 14 controller resets (all during a pass), 2,468 aborted ends, 92 stopped passes, 191 lines read before their request's end", "3,148, 346, 1,669, 2,347, 17 (all during a pass), 1,494, 128 and 118"
