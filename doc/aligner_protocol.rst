Reduction aligner matching protocol
===================================

A chip in the middle or tail role adds the partial beam sums of the chip
upstream to its own. Upstream frames come in over the link, cross from the
link clock into the core clock through a FIFO, and are written into a
six-slot upstream buffer. The aligner reads local frames out at a fixed hold,
one every 64 cycles and never stalled, and for each one it decides whether an
upstream frame is added or the frame goes out local-only with the
upstream-missing flag. We checked the hand-over between the receive side,
the buffer writer and the aligner with two Murphi models (``dv/murphi``)
before the RTL was written, and several rules below came out of that.

Normal operation
----------------

The receive side turns every upstream frame into two messages in the FIFO. A
start message is sent with the frame's first column and carries the sequence
number of the frame's ALIGN column, the frame timestamp and the mode. A
verdict message is sent at the trailer and carries the same sequence number
and either commit (CRC and header good) or release. The payload columns travel
between the two, but they change no control state, so the models leave them
out.

The buffer writer in the core domain takes the start message, picks any free
slot and writes the frame's columns into it. If no slot is free, the frame is
dropped whole and counted (``CNT_UP_FULL``), and its verdict is read and
ignored. When the verdict arrives the writer checks that its sequence number
is the one of the frame being written. On commit, the slot index is appended
to the commit queue. On release, the slot is freed.

The commit queue holds the slots of committed frames in commit order, so the
aligner only ever looks at its head. We call ``n`` the frame of the next
readout start. While the readout of ``f`` runs, ``n`` is ``f + 1``. A frame
is out of the window when it is stamped earlier than ``n`` or later than
``n + 384`` ticks (more than six frames ahead).

Every cycle, the purge discards the queue head if it is out of the window,
frees its slot and counts it (``CNT_UP_STALE``). It takes one frame per cycle
and runs in the background between readouts.

When the readout of ``f`` starts, the aligner looks at the head alone.

.. list-table:: Head at readout start
   :header-rows: 1

   * - Queue head
     - Outcome
   * - stamped ``f``, same mode
     - dequeued, rows added as they stream out, slot freed at readout end
   * - stamped ``f``, other mode
     - dequeued and freed, ``f`` goes out local-only with the upstream-missing flag
   * - out of the window
     - dequeued, freed and counted as stale, ``f`` goes out local-only with the
       upstream-missing flag
   * - for a later readout within the window, or no frame
     - stays, ``f`` goes out local-only with the upstream-missing flag

An out-of-window head at a readout start is a frame the purge has not yet
reached, which can only happen in the corner described below.

For example, take a queue holding frames stamped ``f - 2``, ``f + 9`` and
``f``, committed in that order before readout ``f``. The purge removes
``f - 2`` and then ``f + 9``, a cycle each, and readout ``f`` finds ``f`` at
the head and adds it. The rule in the interface specification reaches the
same result by skipping the first two at the readout start itself. That
search over several heads in one cycle is what the RTL cannot build.

Why the purge is equivalent
---------------------------

Matching at the readout with a search skips every out-of-window frame at the
head and then decides on the first frame in the window. The purge removes the
same frames earlier, and a frame that is out of the window stays out of it
until the next readout, because ``n`` only moves at a readout start. So the
head at a readout start is the first frame in the window, and the decision is
the same, as long as the purge has caught up.

It has always caught up, except in one corner. A head goes out of the window
only at a readout start (frames stamped ``f`` become stale) or when it is
committed. After a readout start the purge has 64 cycles to remove at most
six frames. Commits are a whole link frame apart, so a frame committed behind
an out-of-window head finds that head gone. What is left is a frame that
commits to an empty queue in the last cycle before a readout start and is
out of the window. That readout start discards it itself. Nothing was behind
it, so the outcome is again the same as with the search.

The purge compares with ``n``, the frame of the next readout, and never with
the frame being read out. A frame stamped ``f + 7`` that commits while readout
``f`` runs is inside the window of readout ``f + 1`` and is kept.

Note that the purge frees stale and far frames earlier than matching at the
readout would, so the two differ in when a slot comes free and therefore in
which frames find the buffer full. A testbench that compares the RTL against
a model of the readout rule must free these frames the same way, at the
cycle they reach the head.

Resets
------

A reset of either the receive domain or the core domain flushes the FIFO. The
flush takes effect on both sides, which see it through their own reset
synchronizers at different times. While it is in progress, the writer reads
nothing from the FIFO and the receive side writes nothing into it. When it
completes, the writer releases the frame it had started and the receive side
drops the rest of the frame it was receiving, trailer included. The receive
side then waits for the next frame's ALIGN column. A frame whose header
arrives during the flush is dropped whole. So a frame cut by a reset never
gets a verdict, and the next frame may land in any free slot.

A core reset also frees every slot, empties the commit queue, ends any
readout in progress and restarts the local frame sequence.

When the receiver loses alignment in the middle of a frame, it sends a
release verdict for that frame itself before it searches again. The flush is
the only way a started frame ends without a verdict.

Rules for the specification
---------------------------

The following rules came out of the checking and must be stated in the
specification of the aligner and the receiver.

#. The committed upstream frames form a queue in commit order, and only its
   head is examined.
#. Every cycle except a readout start cycle, the head is discarded and
   counted (``CNT_UP_STALE``) if it is stamped earlier than the frame of the
   next readout start, ``n``, or later than ``n + 384`` ticks. At most one
   frame is discarded per cycle. A purge made while the next readout is ``f``
   counts towards readout ``f`` in ``STATUS.UP_STALE``.
#. At the readout start of ``f``, the head is examined as it stood at the end
   of the previous cycle. If it is stamped ``f`` with the same mode, it is
   dequeued and added. If it is stamped ``f`` with another mode, it is
   dequeued, freed and counted (``CNT_UP_MODE``), and ``f`` goes out
   local-only. If it is out of the window, it is dequeued, freed and counted
   (``CNT_UP_STALE``), and ``f`` goes out local-only. Otherwise it stays and
   ``f`` goes out local-only. A frame that commits in the readout start cycle
   or later is not seen by that readout.
#. At a readout start, the purge owes nothing except possibly one frame that
   committed in the previous cycle to an empty queue. This holds as long as
   commits are at least two cycles apart, which the length of an upstream
   frame guarantees by a wide margin, and the RTL should assert it.
#. The slot of a matched frame stays allocated until the last row of the
   readout has been read, and is freed at the readout end.
#. A slot is allocated at the first column of a frame. A frame that finds no
   free slot there is dropped whole and counted (``CNT_UP_FULL``), and its
   verdict is ignored.
#. A verdict commits a slot only if its sequence number is that of the frame
   being written. A start message while a frame is open and a verdict for any
   other frame cannot occur. If one does, the writer releases the open frame
   and drops the message, and a simulation assertion fires.
#. The receive side ends every frame it has started with a verdict (commit
   or release), and this includes a frame cut by alignment loss. The only
   exception is a frame cut by a flush.
#. A reset of either domain flushes the FIFO. Until the flush has taken
   effect on both sides, the writer reads nothing and the receive side writes
   nothing. Then the writer releases its open frame and the receive side
   drops the rest of the current frame, trailer included, and resumes at the
   next ALIGN column.
#. A core reset frees every slot, empties the queue, ends the readout in
   progress and restarts the local frame sequence, in addition to the flush.
#. Timestamps are compared as 64-bit tick counts, so no wrap-around handling
   is needed.
#. A good frame stamped ``f`` with the local mode that commits before
   readout ``f`` starts is matched, unless a frame stamped ``f`` to
   ``f + 384`` was committed ahead of it. Frames that fail the CRC or header
   checks, frames cut by a reset, stale frames and far frames never hold back
   a later frame. A frame stamped ``f`` with another mode costs frame ``f``.
   A frame stamped out of order but within the window costs every frame
   committed behind it with an earlier stamp, which is accepted because
   stamps are covered by the CRC and such a frame means a wrong upstream
   timebase.

The models
----------

There are two models, run by ``make model``. ``aligner_messages.m`` is the
message model. It contains the link, the receive side, the FIFO as a queue
of start and verdict messages, the flush, both resets, the writer and the
slots, and the aligner only as something that frees a committed slot at any
time. Every message the writer does not expect stops the checker with an
error. ``aligner_readout.m`` is the readout model. It contains the slots, the
commit queue, the purge and the readout in three steps (start, rows streaming,
end), with frames that start, end with a good or bad verdict, or are cut by a
receive reset, and a core reset at any point. Rows stream between the
readout start and end steps, so the read slot is checked at the end.

In the readout model the upstream may send, in any order and interleaved
with readouts, good frames stamped in the past, for the next readout, for any
later readout in the window, just past the window and far away, in either
mode, and bad frames. Timestamps are kept relative to ``n`` and move down by one at each
readout start. All past stamps are one value, and far stamps never come back
into the window. A frame stamped just past the window does come into it
after one readout. Slots and sequence numbers are symmetric (Murphi
scalarsets), so the checker treats states that differ only by which slot or
number was picked as one.

.. list-table:: Properties and how they are checked
   :header-rows: 1

   * - Property
     - Check
   * - No two sums with different timestamps are added
     - readout end asserts the read slot holds a good frame stamped for this
       readout, in the local mode, still owned by the readout
   * - Every local frame is emitted once and in order
     - the readout alternates start and end, and the invariant "a readout
       start waits for nothing but the purge" shows that the start can only
       be held back by frames the purge removes in at most one cycle each
   * - No slot leaks, no slot is owned twice
     - invariant "every slot has exactly the owner its state names" (readout
       model) and "the writer fills exactly its own slot and only good frames
       commit" (message model)
   * - Nothing deadlocks
     - the "drain" invariants show that from every state, with the upstream
       quiet after the frame in progress, the FIFO empties, the writer goes
       idle and every slot is free again within nine readouts, and the
       checker's own deadlock detection is on
   * - A good frame for readout ``f`` is matched
     - readout start asserts rule 12 above
   * - A bad or cut frame never reaches the adder
     - the writer's message errors, and a ghost flag for the frame's CRC that
       the read slot must have
   * - The purge and head rule equals matching at the readout
     - readout start runs the search on the same queue and asserts that it
       takes the same frame, or none

Each model also has cover properties for the collisions the checks depend on,
such as a frame dropped on a full buffer while a readout holds a slot, a
flush with a verdict and the next start in the FIFO, and past, far and
wrong-mode frames behind a head that waits. A cover that is never reached
fails the run.

.. list-table:: Results
   :header-rows: 1

   * - Model
     - Size
     - States
     - Time, 8 threads
   * - ``aligner_messages.m``
     - 6 slots, FIFO of 4 messages, 4 sequence numbers
     - 1,877
     - under 1 s
   * - ``aligner_readout.m``
     - 4 slots, window of 6 frames
     - 698,121
     - 40 to 55 s

Compiling the generated C takes about 5 s for each model. The readout model
on one thread takes about 90 s.

What the models leave out
-------------------------

* The readout model has four slots, not six. That is the smallest buffer in
  which a readout, a frame being written and two queued frames collide. With
  five slots and the full window the checker passed 5.7 million states and
  did not finish in five minutes. The message model has all six slots.
* The two models are separate. The readout model reduces the messages to a
  frame that starts, ends or is cut, and the message model reduces the
  aligner to freeing a committed slot at any time.
* Cycle timing is abstracted. The purge owing at most one frame at a readout
  start (rule 4) is an assumption of the readout model, and the RTL has to
  meet it. The FIFO never overflows, because the link waits while it is
  full, so the real FIFO must be sized for the link rate. The flush is one
  step, with everything in between the two sides seeing it covered by the
  receive side writing nothing during the flush.
* Payload columns, CRC computation, the count sums and the flags are not
  modelled, and neither are the counters and status bits.
* The upstream sends at any rate, so the buffer can fill up in ways the
  fixed hold and the link rate would not allow. The models check what
  happens then, but not that it is rare.
* The local mode is reduced to whether the upstream frame's mode agrees with
  the mode of the local frame it is stamped for.
* Sequence numbers are only compared for equality, so four values stand for
  the 8-bit ALIGN sequence number. The model checks that a free value is
  always left for the next header.

Cases for the aligner testbench
-------------------------------

Each case below comes from a counterexample the models found for a rule we
then changed or made precise. Stamps are given in frames, so ``f + 1`` is
stamped ``f + 64`` ticks, and "before readout ``f``" means after readout
``f - 1`` has started. Unless a case says otherwise, frames are good and have
the local mode.

#. Wrong mode ahead. Before readout ``f``, commit a frame stamped ``f`` in
   another mode and then a frame stamped ``f``. Frame ``f`` must go out
   local-only with the upstream-missing flag and ``CNT_UP_MODE`` must count
   one. The second frame is discarded as stale after readout ``f`` starts.
#. Out of order in the window. Before readout ``f``, commit ``f + 1`` and then
   ``f``. Frame ``f`` goes out local-only, the frame stamped ``f + 1`` is
   added at readout ``f + 1``, and the frame stamped ``f`` is discarded as
   stale once it reaches the head.
#. Far and stale ahead of a match. Before readout ``f``, commit ``f + 7``,
   ``f - 1`` and ``f``. The first two are discarded as stale before readout
   ``f``, and ``f`` is added. A design that purges only stale frames and drops
   one far frame at the readout start misses ``f`` here.
#. Slot held through the readout. Commit ``f`` to ``f + 5`` so that all six
   slots are used, and let the next upstream frame start during readout
   ``f``. That frame is dropped as full, and every row of ``f`` carries the
   sum with frame ``f``. A design that frees the slot at the readout start
   writes the new frame over the one being read.
#. Purge backlog. Commit ``f - 1`` and, at least two cycles later, ``f``,
   both before readout ``f``. The first is discarded as stale and ``f`` is
   added.
#. Last cycle before the readout. Commit ``f`` alone to an empty queue in the
   last cycle before readout ``f``, and it is added. Commit ``f - 1`` alone in
   that cycle instead, and the readout start discards it as stale while ``f``
   goes out local-only. Commit ``f`` in the readout start cycle, and
   readout ``f`` does not see it, goes out local-only, and the late frame is
   discarded as stale.
#. Far future. Commit a frame stamped ``f + 1000``, then ``f``, ``f + 1`` and
   ``f + 2``. The far frame is discarded before readout ``f``, and the other
   three are added. Without the far rule it sits at the head and blocks the
   buffer.
#. Window edge. Before readout ``f``, commit ``f + 7`` and then ``f + 6``. The
   first is discarded and the second is added at readout ``f + 6``. Then
   commit ``f + 7`` while readout ``f`` runs. It is inside the window of the
   next readout, so it stays and is added at readout ``f + 7``.
#. Core reset with a header in the FIFO. Let frame ``a``'s first column enter
   the FIFO and reset the core domain before ``a``'s trailer arrives. After
   the flush no verdict for ``a`` may reach the writer, every slot must be
   free, and the next frame ``b`` must commit normally.
#. Core reset with a verdict in the FIFO. Let frame ``a`` end while its slot
   is being written, so that its verdict waits in the FIFO, and reset the
   core domain. The writer must read nothing until the flush completes,
   ``a`` is not committed, and ``b`` commits normally.
#. Core reset during writing. Reset the core domain while frame ``a`` is
   being written, after its first column and before its trailer. The FIFO is
   flushed on both sides, ``a``'s verdict never arrives, and ``b`` commits
   normally.
#. Alignment loss in a frame. Slip one lane in the middle of frame ``a``.
   The slot of ``a`` is released and ``CNT_RX_ALIGN`` counts one, the
   receiver realigns, and the next frame commits. Repeated more than six
   times, this must leave all six slots able to take frames.
#. Header during a flush. Hold the core domain in reset across a whole
   upstream frame. That frame is dropped whole and sends no verdict, and the
   first frame whose ALIGN column arrives after the flush completes is
   received and committed.
