Model check of the queue protocol
=================================

The queue protocol is checked in Murphi before the completion engine's
hold-back and wake-up logic is written. ``model/`` holds two models:

- ``hn_queue.m`` follows the messages between the host, the controller
  units and the FTL, one atomic step per message.
- ``hn_cqpipe.m`` follows the CQ pipe cycle by cycle, with the completion
  engine's wait list and the claims that wait for CQ room.

Both are checked by rumur with ``make model``, which calls ``model/run.sh``.
The script generates each checker, builds it with ``cc -O2 -mcx16``, runs it
and fails when a model reports an error or runs for more than 5 minutes. It
installs nothing and needs the Debian package ``rumur``. Idle fields are
undefined so that equal states compare equal, and tags are a scalarset so
that the checker folds states that differ only in tag numbers.

Both models contain the design decision that a claim reserves one slot of
its bound CQ before it takes the SQ entry. CQ room is the size minus 1, minus
the entries posted and not yet released by the head doorbell, minus the
reservations. A completion therefore waits only when the next page pointer of
a PRP-list CQ has not arrived, and the room check at post time is kept as a
safety net.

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

The CQ pipe is modelled on one CQ of 3 entries with 2 pages and 3 tags. Its
4 stages are read, read data, modify and write back. The ops are reserve,
unreserve, post, re-post, head doorbell and page pointer arrival. One op can
enter per cycle, and in each cycle the completion engine takes the result
that left the write stage in the cycle before. Host memory, the page pointer read
and the host's reads and head doorbells run between cycles.

A tag stands for one SQ with one claim at a time. A refused reservation
returns the tag to idle at once, as the fetch engine does, and sends a sleep
event through one more register to the tag's sleep bit. Head-moved and
room-returned results send a wake event through the same register, which
clears every sleep bit. A sleeping tag cannot reserve. This is the path of the
RTL, where the arbiter keeps the sleep bits behind one register on the CQ pipe
results.

The plan states only forwarding between ops on the same CQ, so the model has
no stall. The modify stage takes the context from the op directly ahead of it,
else from the write port of the same cycle, else from its read data. The read
data takes the write port when both fall in the same cycle.

The checks are the slot ownership and phase checks of the message model, the
CQ overcommit invariant, rumur's deadlock check (an idle cycle is always
enabled, so a hang shows as stuttering) and the two quiescence invariants. The
second one says that with the pipe, the result register and the sleep register
empty and no head doorbell waiting, no tag sleeps while the CQ has room. With
2 tags a refusal only happens while a head doorbell is on its way, so the
model uses 3 tags, at which a missing wake is found. A
refusal in cycle t followed by a head doorbell in cycle t+1 is reached
directly, because any op can enter in any cycle.

Results
-------

Runs are on 8 threads of a shared machine, so the times are upper bounds.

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
     - 219 s
     - no error
   * - ``hn_cqpipe.m``
     - 934,558
     - 2,411,630
     - 19 s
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
- The pipe model has one CQ, so the forwarding compare on the CQ number is
  always true, and a wake clears every sleep bit.
- Delete CQ and Create CQ are not modelled, so the rule that a reservation is
  given back before Delete SQ completes is not checked here. The unit test
  ``unit_giveback`` runs Delete SQ, Delete CQ and Create CQ against a
  give-back held back by the CQ pipe.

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
- The modify stage of the CQ pipe forwards from the op directly ahead and
  from the write port, and the read data is bypassed from the write port.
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
results does not reach it (the old drain rule passes there with 115,362
states), so the case matters only if successes and refusals reach the
completion engine by different paths. The parked-count rule and the
test are kept either way.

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
     - no forwarding from the op directly ahead (2 tags, before the sleep
       register)
     - CQ slot posted while the host owns it
     - 433
   * - ``hn_cqpipe.m``
     - head-moved result bypasses the result register (2 tags, before the
       sleep register)
     - quiescent CQ has no blocked claim while it has room
     - 981
   * - ``hn_cqpipe.m``
     - unreserve without a wake
     - quiescent CQ has no sleeping claim while it has room
     - 1,304
   * - ``hn_cqpipe.m``
     - refusal one register later than the wakes, and a wake applied first
       when both land in one cycle
     - quiescent CQ has no sleeping claim while it has room
     - 4,644

The state count at which a bug is reported changes from run to run with the
order in which the threads explore. In an earlier run the missing forward
showed first as an underflow of the reserved count.
