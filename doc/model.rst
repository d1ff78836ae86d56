Model check of the queue protocol
=================================

The queue protocol is checked in Murphi before the completion engine's
hold-back and wake-up logic is written. ``model/`` holds three models:

- ``hn_queue.m`` follows the messages between the host, the controller
  units and the FTL, one atomic step per message.
- ``hn_cqpipe.m`` follows the CQ pipe cycle by cycle, with the completion
  engine's wait list and the claims that wait for CQ room.
- ``hn_function.m`` follows the messages of two SR-IOV functions, one of
  which is reset (CC.EN cleared or FLR) while the other runs.

All three are checked by rumur with ``make model``, which calls
``model/run.sh``. The script generates each checker, builds it with
``cc -O2 -mcx16``, runs it on one thread and fails when a model reports an
error, does not build or runs for more than 5 minutes. It installs nothing
and needs the Debian package ``rumur``. Idle fields are undefined so that
equal states compare equal, and tags are a scalarset so that the checker
folds states that differ only in tag numbers.

All three models contain the design decision that a claim reserves one slot of
its bound CQ before it takes the SQ entry. CQ room is the size minus 1, minus
the entries posted and not yet released by the head doorbell, minus the
reservations. An I/O completion therefore waits only when the next page
pointer of a PRP-list CQ has not arrived, and the room check at post time is
kept as a safety net. Admin completions reserve nothing, and in the function
model they wait for room in the admin CQ.

Message model
-------------

The host owns two I/O SQs that share one PRP-list CQ. It writes SQ entries
and rings tail doorbells, reads CQ entries when their phase matches, rings
the CQ head doorbell after each entry it reads, and may send one Delete SQ for
SQ 2. Host memory serves SQ entry reads, CQ page pointer reads, data writes
and CQ entry writes, and holds the ghost state that the checks read.

The controller side contains:

- SQ contexts with tail, fetch pointer, head, pending, deleting, blocked and
  the outstanding count.
- The CQ context with head, tail, phase, reserved count, parked count and
  page pointer state.
- Picks with tag credits, the CQ reservation, the claim, and the ROB that
  releases in issue order and runs the pre-dispatch check.
- The tracker record per tag, the data count and the held COMPLETE.
- The wait list with its wake flag and one re-post in flight.
- Delete SQ with flush SQ to the FTL and its ACK.

The CQ pipe results that the completion engine or the fetch engine must see
in order (reservation refused, post refused, head moved, room returned, page
pointer arrived) goes through one ordered queue. Posts that succeed take
their slot at once. A message that its receiver does not expect in its
current state stops the check with an error.

.. list-table:: Message model sizes
   :header-rows: 1

   * - Item
     - Size
   * - I/O SQs
     - 2, of 2 entries each
   * - CQ
     - 3 entries, PRP list of 2 pages (slots 0 and 1, slot 2)
   * - Tags
     - 2 (admin commands are handled apart)
   * - CIDs per SQ
     - 2
   * - CQ pipe result queue
     - 3
   * - Commands on SQ 2
     - 1, then Delete SQ
   * - DATA requests per command
     - 0 or 1

The checks are:

- A CQ slot is not written while the host owns it, and each write inverts
  the slot's phase tag.
- An SQ slot is read only while the host has it submitted and not yet
  released.
- The SQ head in an entry does not move backwards or past the tail, and does
  not release an entry that was not read.
- A CQ entry names a command that was fetched and not yet completed, so
  every fetched command gets exactly one completion. After Delete SQ no entry
  for that SQ arrives, and Delete SQ does not complete ahead of a fetched
  command.
- A CQ entry does not land while a data write of its command is still open.
- No MSI-X message is sent while an entry it covers has not landed.
- The CQ is not overcommitted and the parked count matches the wait list.
- Deadlock freedom by rumur's deadlock check (stuttering mode). The host can
  always submit or consume, so a state with nothing to do is a hang.
- A quiescent CQ (no result queued, no re-post in flight, no wake pending and
  no page pointer read out) has no parked entry that it could post, and no SQ
  is blocked on a CQ that has room.

CQ pipe model
-------------

The CQ pipe is modelled on one CQ of 3 entries with 2 pages and 3 tags, with
the stages, forwards and stalls of the RTL. The ops are reserve, unreserve,
post, re-post, head doorbell and page pointer arrival. The stages are:

- A picks an op and reads its context from the context RAM.
- B holds the read data and reads the walk word from the walk RAM. In the
  model the walk word is the set of page pointers held.
- S holds the context and makes the pointer sums.
- C modifies the context and the walk word and writes both RAMs.
- D holds the response and a copy of the new context and walk word. The
  completion engine, the fetch engine and the arbiter's sleep register take
  the response in this cycle.

Both RAMs return the old word when a word is read and written in the same
cycle, as the RAM wrapper does. The forwards are:

.. list-table:: CQ pipe forwards
   :header-rows: 1

   * - Word
     - Taken in
     - Op of the same CQ ahead
     - Source
   * - Context
     - B
     - in D (picked 3 cycles earlier)
     - D's copy, selected by a flag set at the pick
   * - Context
     - S, as the op leaves B
     - in C (picked 2 cycles earlier)
     - C's new context
   * - Walk word
     - S
     - in D, and it was in C at the walk RAM read
     - D's copy, when that op wrote the walk word

The pick holds back an op whose CQ has an op in stage B, so two ops of one CQ
enter at least two cycles apart and never sit in B and S, or in S and C,
together. With one CQ the pick holds back every op while B is full, and ops
of other CQs show up as idle cycles. Host memory, the page pointer read and
the host's reads and head doorbells run between cycles. The page pointer read
is requested as the post that needs it leaves stage C.

The model works out the sums in stage C from the context that stage S
registered. The RTL registers them in S from the same context, so the values
are equal. The model keeps the parked count of the wait list in the context
word, where it is read and forwarded with the context.

A tag stands for one SQ with one claim at a time. A refused reservation
returns the tag to idle at once, as the fetch engine does, and sends a sleep
event through one more register to the tag's sleep bit. Head-moved and
room-returned results send a wake event through the same register, which
clears every sleep bit. A sleeping tag cannot reserve. This is the path of the
RTL, where the arbiter keeps the sleep bits behind one register on the CQ pipe
results.

The checks are the slot ownership and phase checks of the message model, the
CQ overcommit invariant, rumur's deadlock check (an idle cycle is always
enabled, so a hang shows as stuttering), the two quiescence invariants, and
the spacing of two ops of one CQ in stages B and S and in S and C, which the
RTL asserts too. The second quiescence invariant says that with the pipe and
the sleep register empty and no head doorbell waiting, no tag sleeps while
the CQ has room. With 2 tags a refusal only happens while a head doorbell is
on its way, so the model uses 3 tags, at which a missing wake is found. A
refusal in cycle t followed by a head doorbell in cycle t+2, the closest that
two ops of one CQ can enter, is reached directly.

The model found no fault in stage S or its forwards. The state count fell
from 934,558 before stage S to 52,300, because ops of the CQ now enter at
most every second cycle. The read data of stage B is left undefined when
stage B forwards, and so are stage D's copies when no op behind will take
them.

Function reset model
--------------------

The function model has two functions of the enterprise build. Each has an
admin SQ and a contiguous admin CQ of 2 entries, one I/O SQ of 2 entries
bound to one I/O CQ of 2 entries, one I/O tag (its in-flight limit) and three
admin tags, which carry the admin CIDs. Admin commands go to firmware
through the mailbox, except Delete I/O SQ, which runs in the admin engine
that both functions share. The CQ pipe results of both functions reach the
completion engine through one ordered queue, and ``be_ctl`` is one ordered
queue to the FTL, so the functions meet there, in the admin engine and in the
reset steps that run one function at a time.

The host resets a function at most once. The reset is modelled as follows:

- The stop mark is set at once. From then on the host leaves the function
  alone, the arbiter picks none of its SQs, and the completion engine and the
  interrupt engine read the mark.
- The stop op goes to the SQ pipe behind the tail doorbell that BAR0 took
  before the mark. A claim that passes the SQ pipe after the stop op gets
  nothing.
- One drain op per CQ of the function enters the CQ pipe at the mark. When
  its result reaches the completion engine, every post of that CQ in the wait
  list retires as a dropped post.
- Step 2 sends flush-function on ``be_ctl`` and the reset event to firmware.
  The FTL completes every command of the function it holds and then sends the
  ACK. Firmware completes every admin command of the function it holds and
  then acknowledges.
- Step 3 waits for both acknowledgements, for the function's in-flight count
  to reach zero and for its drain results.
- Step 4 is the initializer. It clears the SQ side (contexts, pending, sleep
  and pick state) in one step and the CQ side (contexts, reservations, wait
  lists and their flags) in the next, while the other function runs.
- Step 5 clears CSTS.RDY. The host then enables the function again and
  creates its queues in one step, and may use them at once.

The host has a budget of commands per function, and the model starts in one
of three configurations. The checker explores all three in one run.

.. list-table:: Function model configurations
   :header-rows: 1

   * - Start state
     - Function 0
     - Function 1
   * - full admin CQ at the stop
     - 3 admin commands, reset
     - 1 I/O command
   * - Delete SQ waiting at the stop
     - 2 I/O commands, Delete I/O SQ, reset
     - Delete I/O SQ of its idle SQ
   * - two functions reset
     - 1 I/O command, reset
     - 1 I/O command, reset

The first covers an admin CQ that is full with two admin completions
waiting when the reset starts. The second covers a Delete that waits in the
SQ context for its flush-SQ ACK or its outstanding count when its function is
reset, Deletes of both functions in the admin engine, and a tail doorbell on
its way to the SQ pipe when the mark is set. The third has both functions in
reset at once, in either order.

The checks are the slot ownership, phase, SQ head and exactly-once checks of
the message model, the CQ overcommit and wait-list invariants of running
functions, and these:

- No CQ entry AW and no interrupt request of a function is issued once its
  mark is set.
- The in-flight count of a function equals its busy tags plus a pick that
  holds a reservation, and the SQ outstanding count equals its busy I/O tag
  plus the pick. A post that retired twice or not at all breaks one of them
  or underflows a count.
- The FTL never gets a command of a function after it took its
  flush-function, and every ACK, acknowledgement and drain result finds the
  state that expects it.
- The initializer never runs while a tag of its function is in use.
- The liveness property: from every state, a state can be reached where no
  function is in reset and no command is in flight. A reset that never ends,
  a command that never completes and a deadlock all break it. Because the
  budgets end in a state with nothing to do, rumur's deadlock check is off
  for this model and the liveness property takes its place.

Results
-------

Runs are on one thread of a shared machine, as ``make model`` runs them, so
the times are upper bounds.

.. list-table:: Measured runs
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``hn_queue.m``
     - 6,046,234
     - 26,352,968
     - 97 s
     - no error
   * - ``hn_cqpipe.m``
     - 52,300
     - 125,358
     - 1 s
     - no error
   * - ``hn_function.m``
     - 1,145,623
     - 4,057,410
     - 127 s
     - no error

What the models leave out
-------------------------

The first complete message model had about 125 million states, and with a
rumur liveness property it did not finish in 10 minutes. It was cut down as follows, and these parts are covered
by tests, not by the model:

- Claims take one entry. With SQs of 2 entries a batch cannot straddle the
  end of the queue, and the wrap cap is left to the directed wrap tests.
- Doorbells reach their pipe in the cycle they are written, FTL responses
  reach the controller at once, and the FTL takes ``be_cmd`` at release. The
  ordering of ``be_rsp`` (ACK behind earlier responses) holds by
  construction.
- The host reads one entry per head doorbell. SQ 2 carries one command before
  its deletion and is not created again. Delete CQ is not modelled.
- MSI-X is sent at the CQ entry write response without aggregation or masks.
- Controller reset, shutdown, Abort, tag generations, stale messages, AXI
  error responses, CMB queues, arbitration classes and invalid doorbells are
  not modelled.
- The admin SQ and CQ are abstract. Delete SQ arrives as an admin doorbell in
  write order with the I/O doorbells and its completion reaches the host at
  once.
- The pipe model has one CQ, so every compare on the CQ number in the pick
  and the forwards is true, and a wake clears every sleep bit. The pick's
  hold inputs and the stalls for the initializer and for a full walker are
  not modelled. With one CQ at most one list read is out, so the walker does
  not fill.
- Delete CQ and Create CQ are not modelled, so the rule that a reservation is
  given back before Delete SQ completes is not checked here. The unit test
  ``unit_giveback`` runs Delete SQ, Delete CQ and Create CQ against a
  give-back held back by the CQ pipe.

The first function model had both functions with I/O, admin commands,
Delete SQ and a reset each, a PRP-list I/O CQ and aggregated MSI-X messages.
It explored 17.9 million states in 10 minutes without finishing. It was cut down
as follows:

- Each function's full set of commands is not combined with the other's.
  The three start states share out the cases instead, so their spaces add
  rather than multiply.
- The I/O CQ is contiguous. Entries waiting for a page address of a PRP-list
  CQ are retired by the same drain as entries waiting for room, and step 3's
  wait for open page walk reads is not modelled. The message model covers the
  page walk of a running CQ.
- An interrupt is requested at the CQ entry write response and is not
  aggregated, so a message that is due but not yet offered at the mark is
  not modelled. The interrupt engine clears it with the vector state in
  step 4.
- DATA requests, ``be_done``, Abort, tag generations and stale messages, AXI
  errors and the fatal state, shutdown and the partition table with its
  vector initializer are not modelled. Posts held by a fatal CQ write error
  wait in the wait list like any other and are retired by the same drain.
- One I/O tag per function stands for its in-flight limit, so the claim
  cap, batches and the function pick are not modelled. The SQ entry read and
  the release to ``be_cmd`` are one step.
- The enable and the creation of the I/O queue pair are one step. No other
  Create is modelled, and Delete I/O CQ is not modelled.

Decisions for the specification
-------------------------------

- The SQ outstanding count is raised when the pick reserves a CQ slot, not at
  the claim. A refused reservation, or one the claim does not use, lowers it
  when its result is handled. Delete SQ completes only after the flush-SQ ACK
  and with the count at zero.
- The RTL sends the claim and the reservation at the same time and raises the
  count at the claim. To get the same effect, Delete SQ also waits until the
  fetch engine holds no claim of the SQ. A claim keeps its entry until its
  unused reservation has been given back, and a pick of an SQ marked deleting
  is dropped before it sends any op.
- A refused reservation marks the SQ blocked. A blocked SQ keeps its pending
  bit and is not picked until a head-moved or room-returned event of its CQ
  wakes it. A page-arrived event frees no slot, so it wakes only the wait
  list. The refusal and the events are handled in CQ pipe order.
- The RTL keeps the blocked bit, called the sleep bit, and the bound CQ of
  every SQ in the arbiter. A reservation carries its SQ in the tag field, and
  the arbiter takes every CQ pipe result through one register, so a refusal
  and a later wake land in pipe order. A wake compares the CQ number with the
  bound CQ of every SQ in one cycle. The RTL also wakes on Create and Delete
  of the CQ, on Create, deleting mark and removal of the SQ itself and at
  controller reset, events that the models do not contain.
- An unreserve op (reservation not used by the claim) emits a room-returned
  event. Without it an SQ blocked by a reservation that was never used
  sleeps for good.
- The claim op reads the deleting bit and grants nothing to a deleting SQ.
- A post is refused while the CQ has parked entries, while the page pointer
  of the tail slot is missing, and when the CQ is full. The last case cannot
  occur with reservations, and the RTL asserts that.
- The wait list re-posts its head, one op per CQ at a time. A wake event that
  arrives while the re-post is in flight sets a flag that is kept until the
  re-post result is handled.
- After a successful re-post the drain goes on while the parked count
  returned by the CQ pipe is nonzero, not while the wait list is nonempty,
  because a refusal for order can still be on its way to the list.
- The SQ head of an entry is read when its post is accepted, in CQ pipe
  order. It then cannot move backwards within one CQ.
- A DATA request counts as done when its ``be_done`` has been accepted. Only
  then does the data count drop, so the CQ entry and the reuse of the tag
  always follow the last ``be_done``.
- On flush SQ the FTL sends a COMPLETE for each command of that SQ it holds
  and then the ACK. A command of that SQ that reaches the FTL after the flush
  is handled normally, and Delete SQ still waits for it through the
  outstanding count.
- A PRP-list CQ drops the pointer of a page when its tail leaves it and
  prefetches the pointer of the next page when the tail enters a page. At
  wrap the list base entry is read again. Create CQ leaves the first page
  pointer loaded and the second one requested.
- Two ops of one CQ enter the CQ pipe at least two cycles apart. Stage B
  takes stage D's copy of the context, stage S takes the new context of
  stage C, and the walk word read in stage B takes stage D's copy in stage S.
  No RAM read needs the data written in the same cycle.
- Pipe results reach the completion engine through one register in pipe
  order. Head-moved events take the same path as refusals.

Counterexamples and tests
-------------------------

Each counterexample found while the models were written becomes a top-level
test.

.. list-table:: Counterexamples
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - Delete SQ while a pick of that SQ holds a CQ reservation
     - SQ 2 gets one entry and its tail doorbell, then Delete SQ for SQ 2 at
       once. The claim of SQ 2 is held between its CQ reservation and its SQ
       pipe op by back-pressure on the SQ pipe, and the FTL acknowledges flush
       SQ at once.
     - Delete SQ completes only after the claim has returned the reservation.
       The CQ reserved count is 0 afterwards, no entry of SQ 2 is fetched
       after the deleting bit is set, and Delete CQ then succeeds.
   * - ``be_done`` still waiting when the tag would be reused
     - The FTL sends DATA and then COMPLETE for one command and holds
       ``be_done`` ready low for 1,000 cycles. Enough other commands are
       queued to reuse every free tag.
     - No CQ entry is written for the command and its tag is not sent on
       ``be_cmd`` again until its ``be_done`` is accepted. The command then
       gets exactly one CQ entry.
   * - Wait-list drain stops with an entry parked
     - A PRP-list CQ whose next page pointer read is held by host memory for
       2,000 cycles. One completion is parked on the missing pointer, a
       second completion on the same CQ follows while the first is parked,
       then the read is released.
     - Both entries are posted in completion order soon after the pointer
       arrives, and no entry stays parked while the CQ has room and its
       pointer.

The third case came from the message model, where a successful re-post took
its slot ahead of a refusal still queued. The pipe model with in-order
results does not reach it (the old drain rule passes there with 52,300
states), so the case matters only if successes and refusals reach the
completion engine by different paths. The parked-count rule and the
test are kept either way.

Function reset decisions and counterexamples
--------------------------------------------

The architecture's function reset leaves the choices below open, or states a
rule that the model showed to be too weak. The function model contains every
decision in this list:

1. The in-flight count of a function covers its admin commands as well as
   its I/O commands, each from its claim (an I/O command from the pick that
   reserves its CQ slot) to its CQ entry write response or its dropped post.
   Step 3 waits for this count. The in-flight limit is compared with the I/O
   commands alone, so the RTL keeps the admin part as a count of its own.
2. The stop mark is set in the cycle the reset starts. BAR0 ignores
   doorbells of the function from then on, and the stop op enters the SQ pipe
   behind every doorbell of the function taken before the mark. A doorbell
   then either takes effect ahead of the stop op or is ignored.
3. The arbiter picks no SQ of a marked function. A claim picked before the
   mark that reaches the SQ pipe after the stop op gets nothing and gives its
   reservation back. A claim ahead of the stop op fetches, and its command is
   aborted at release and dropped.
4. The completion engine reads the mark at three points. A completion of a
   marked function is dropped without a post op and gives back the
   reservation of an I/O command. A slot taken before the mark whose AW has
   not been issued is left unwritten, and its post retires with nothing to
   give back. An entry whose write response returns after the mark requests
   no interrupt.
5. No post op and no re-post op of a marked function enters the CQ pipe
   after its drain op, so the drain result is the last post result of its CQ
   and the wait list it retires is complete.
6. The drain op of each CQ enters the CQ pipe at the mark. A post refused
   ahead of it reaches the wait list before the drain result, because the
   results keep pipe order.
7. Step 2 of a function starts after its stop op has passed the SQ pipe and
   after the FTL has taken any command of the function offered on
   ``be_cmd``. Step 2 of the next request starts once both acknowledgements
   of the earlier one have arrived.
8. Step 3 also waits until the drain results of every CQ of the function
   have reached the completion engine.
9. Step 4 runs for the oldest request first. A function whose step 3 has
   ended waits behind an older request still in step 3, while step 2 of a
   later request can run.
10. A Delete I/O SQ waiting in its SQ context completes on whichever event
    leaves the flush-SQ ACK seen and the outstanding count at zero: the ACK,
    the retire op, a refused reservation or a claim that gets nothing.
11. The admin engine completes a queued command of a marked function without
    effect. A Delete already waiting in its SQ context at the mark completes
    as usual, because its flush-SQ ACK comes ahead of the flush-function ACK
    and its commands retire as dropped posts. Its own completion is then a
    dropped post.
12. An admin command released after the mark is aborted at release like an
    I/O command. No command of the function reaches the mailbox or the admin
    engine after the mark, so firmware acknowledges the reset event once it
    has completed the commands it holds.
13. On flush-function the FTL completes every command of the function that it
    accepted before it, then sends the ACK. Decision 7 keeps it from getting
    one later.

Each counterexample below was found by running the model without the
decision named, and each becomes a top-level test of the enterprise build
once the RTL exists. VF 1 is the function that is reset, and the PF runs
traffic throughout. In every test no CQ entry and no MSI-X message of VF 1
may appear after the reset starts, ``cfg_flr_done_o`` (or CSTS.RDY clear for
CC.EN) must follow, every PF command must get exactly one CQ entry, and after
VF 1 is enabled again its new commands must complete normally.

.. list-table:: Function reset counterexamples
   :header-rows: 1
   :widths: 20 40 40

   * - Case and fix
     - Stimulus
     - Expected
   * - A waiting Delete never completes when a give-back brings the count to
       zero (decision 10)
     - VF 1 writes one entry to I/O SQ 1 and its tail doorbell, then Delete
       I/O SQ 1. The command completes while its pending bit is still set,
       so the SQ is picked again, and that claim is held in the SQ pipe by
       back-pressure. The FTL acknowledges flush-SQ at once, then the claim
       is released and gets nothing. Run once without and once with an FLR
       of VF 1 after the ACK.
     - Delete I/O SQ completes with Success right after the give-back, or is
       dropped by the FLR, which then ends.
   * - A reset with a full admin CQ never ends (drain op, decision 6)
     - VF 1 has an admin CQ of 2 entries. Firmware completes three admin
       commands of VF 1, the host leaves the first entry unconsumed, so two
       completions wait for room. Then FLR of VF 1, and in a second run
       CC.EN cleared.
     - The reset ends, and the two waiting completions are never written.
   * - Step 3 misses an admin command that straddles the mark (decisions 1,
       7 and 12)
     - VF 1 writes an admin SQ entry and its tail doorbell, and the FLR
       arrives while the entry is being fetched. Host memory holds the read
       for 500 cycles.
     - The command is aborted at release, reaches neither firmware nor the
       admin engine, and gets no CQ entry. The reset ends only after its tag
       is free. Firmware sees the reset event after the command was claimed.
   * - Flush-function overtakes a command offered on ``be_cmd`` (decision 7)
     - The FTL holds ``be_cmd_ready`` low while an I/O command of VF 1 is
       offered, and the FLR arrives. ``be_cmd_ready`` rises after 200
       cycles.
     - Flush-function is offered only after the FTL has taken the command.
       The FTL model reports any command of VF 1 taken after flush-function.
       The command gets no CQ entry.
   * - A drain result lands after the initializer (decision 8)
     - FLR of an idle VF 1 while PF head doorbells keep the CQ pipe results
       busy, then VF 1 is enabled again at once and runs I/O.
     - The reset ends after both drain results. Every later command of VF 1
       completes exactly once.
   * - A tail doorbell reaches the SQ pipe after the stop op (decision 2)
     - VF 1 writes an SQ entry and its tail doorbell, and the FLR arrives in
       the next cycle. After the reset the host enables VF 1, creates the SQ
       again and writes one new entry with its tail doorbell.
     - The old entry is fetched at most once and gets no CQ entry. After the
       enable only the new entry is fetched, once.
   * - A re-post after the mark races the drain (decision 5)
     - VF 1's admin CQ is full with one completion waiting. The host consumes
       an entry and rings the admin CQ head doorbell, and the FLR arrives in
       the next cycle.
     - The waiting completion is not written and retires. The reset ends.

The model reported these cases as follows when the decision was taken out.

.. list-table:: Reports without the decisions
   :header-rows: 1

   * - Case
     - Report
     - States
   * - waiting Delete and give-back
     - liveness property broken
     - 1,162,401
   * - full admin CQ, drain retires nothing
     - liveness property broken
     - 1,146,371
   * - step 3 counts I/O commands only
     - initializer with a tag of the function in use
     - 24,464
   * - step 2 before the stop op
     - initializer with a tag of the function in use
     - 27,795
   * - flush-function before the offer is taken
     - command for the FTL after its flush-function
     - 13,136
   * - step 3 does not wait for drain results
     - drain of a running function
     - 10,653
   * - stop op passes the doorbell
     - tail doorbell for a missing SQ
     - 32,894
   * - re-post after the mark
     - drain with a re-post in flight
     - 265,761

The two-reset configuration found no fault beyond these. Steps 2 and 4 run
one function at a time there, in request order, and neither function waits
for the other's step 3.

Deliberate test bugs
--------------------

To show that each check can fail, one bug at a time was planted in a copy of
a model and the model was run. Each bug was reported.

.. list-table:: Planted bugs
   :header-rows: 1

   * - Model
     - Bug
     - Report
     - States
   * - ``hn_queue.m``
     - phase not inverted at wrap
     - phase tag did not invert
     - 169,062
   * - ``hn_queue.m``
     - COMPLETE not held for open data
     - CQ entry landed before its data
     - 1,103
   * - ``hn_queue.m``
     - interrupt requested at CQ entry write issue
     - MSI-X ahead of the CQ entry write response
     - 1,986
   * - ``hn_queue.m``
     - Delete SQ ignores the outstanding count
     - Delete SQ completed with a command in flight
     - 464
   * - ``hn_queue.m``
     - unreserve without a room-returned event
     - quiescent SQ is not blocked while the CQ has room
     - 5,808
   * - ``hn_queue.m``
     - drain while the wait list is nonempty
     - quiescent CQ has no parked entry it could post
     - 1,802,365
   * - ``hn_queue.m``
     - outstanding count raised at the claim
     - reservation result for a deleted SQ
     - 40,789
   * - ``hn_queue.m``
     - data count dropped at the data write response
     - command for a busy FTL tag
     - 2,433
   * - ``hn_cqpipe.m``
     - stage S does not take the new context of stage C
     - underflow of the reserved count
     - 266
   * - ``hn_cqpipe.m``
     - stage B takes the read data in place of stage D's copy
     - underflow of the reserved count
     - 323
   * - ``hn_cqpipe.m``
     - the walk word does not take stage D's copy in stage S
     - quiescent CQ has no parked entry it could post
     - 12,336
   * - ``hn_cqpipe.m``
     - the pick does not hold back an op of the CQ in stage B
     - no two ops of the CQ in stages B and S
     - 3
   * - ``hn_cqpipe.m``
     - unreserve without a wake
     - quiescent CQ has no sleeping claim while it has room
     - 314
   * - ``hn_function.m``
     - CQ entry AW issued after the mark
     - CQ entry write of a stopping function
     - 13,088
   * - ``hn_function.m``
     - interrupt requested for an entry that lands after the mark
     - MSI-X of a stopping function
     - 20,323

The rows of ``hn_queue.m`` were run on 8 threads, where the state count at
which a bug is reported changes from run to run with the order in which the
threads explore. The rows of ``hn_cqpipe.m`` and ``hn_function.m`` were run
on one thread, those of ``hn_cqpipe.m`` on the pipe with stage S.

The pipe model before stage S also reported a refusal that passes one
register more than the wakes, with a wake applied first when both land in one
cycle. With stage S and two ops of one CQ at least two cycles apart, that bug
is no longer reported (82,550 states, no error). A wake then leaves stage D
two cycles after the refusal ahead of it at the earliest, so even the later
refusal lands first. The check still fails on a missing wake, as the row
above shows.
