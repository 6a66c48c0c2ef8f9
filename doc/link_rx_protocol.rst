Link receiver lane alignment
============================

The link receiver gets four lanes of 128-bit words from its own PCS, each
with its own skew of up to 32 link cycles. Every lane writes its non-IDLE
words into a lane FIFO of 128 words, and the receiver reassembles columns by
popping the four FIFOs together. To find which words belong to one column,
it searches for ALIGN words that carry the same sequence number on all four
lanes, and from then on it takes one column whenever every FIFO holds a word.
While searching, a lane never waits on its own data words, because it drops
them up to its next ALIGN word in one cycle.
We checked the search, the loss of alignment and the recovery from lane
faults with a Murphi model (``dv/murphi/link_rx_search.m``), and several rules
below came out of that.

Normal operation
----------------

After a reset the receiver searches. Every lane whose head is a data word
skips on its own, without waiting for the other lanes. A skip drops the head
and every data word behind it up to the lane's next ALIGN word, or all the
lane holds when no ALIGN word follows. When all four heads are ALIGN words,
the receiver compares their sequence numbers. If they are equal, the receiver
is aligned and takes that ALIGN column. Otherwise every lane that is behind
skips past its ALIGN word to its next one, and the search goes on. Lane ``l``
is behind when some other lane ``m`` has ``(seq[m] - seq[l]) mod 256`` between
1 and 127.

Once aligned, the receiver takes a column in every cycle in which all four
FIFOs hold a word. An ALIGN column with equal sequence numbers is accepted.
The data column right after an ALIGN column is the header of a frame, and the
50th data column after it is the trailer, which carries the verdict. A frame
is committed only if it was taken whole while aligned and its CRC and header
are right. The receiver does not check that consecutive ALIGN columns carry
consecutive sequence numbers, so a transmitter reset costs nothing.

For example, with lane 2 late by 32 cycles, lanes 0, 1 and 3 hold the ALIGN
column of a frame and 32 of its data words by the time lane 2 delivers its
ALIGN word. From then on every column is taken as soon as lane 2's word
arrives, and the other lanes keep their 32 extra words until an idle gap
drains them.

The skip is what keeps a lost ALIGN word from costing the next frame as well.
Take lane delays of 29, 21, 3 and 0 cycles, and lane 2's ALIGN word of frame
``n`` failing its check. Lanes 0, 1 and 3 hold ALIGN ``n`` while lane 2 skips
the data of frame ``n`` as it arrives. When lane 2's ALIGN ``n + 1`` reaches
its head, the other three lanes are behind. Lane 3 already holds ALIGN
``n + 1`` and jumps to it. Lanes 0 and 1 do not hold it yet, so they drop what
they hold and then the rest of frame ``n`` as it arrives, and the column
``n + 1`` is complete as soon as lane 0 delivers its word, which is when a
link without the fault takes it too. If the lanes popped one word per cycle
instead, lanes 0, 1 and 3 would pop the 50 data words of frame ``n`` after
lane 2 showed ALIGN ``n + 1``, and frame ``n + 1`` would be taken about 50
cycles late, which costs it at the aligner when it arrives late in its
window.

In the RTL a skip moves the lane FIFO's read pointer to the next ALIGN word,
which a per-entry ALIGN mark and a priority encoder from the head find in the
same cycle. The head queue is then refilled from the RAM.

Loss and recovery
-----------------

While aligned, a column in which some but not all heads are ALIGN, or in
which the ALIGN sequence numbers differ, is an alignment loss. So is a data
column that is neither inside a frame nor right after an ALIGN column, and so
is a lane FIFO overflow. On a loss the receiver counts it (``CNT_RX_ALIGN``),
releases the frame in progress and searches again. It pops nothing. The
column that showed the loss stays in the FIFOs, and the search starts on it
in the next cycle. This matters because the lane that caused the loss often
already holds the next ALIGN word. A lane that dropped a data word shows the
next frame's ALIGN word at the trailer column, and a word inserted between
frames sits in front of the next ALIGN word. If the loss column were popped,
the other lanes would lose that ALIGN word and with it the next frame.

A lane FIFO that overflows makes the receiver flush all four lane FIFOs,
count the overflow once (``CNT_RX_LANE_OVF``) and search. Flushing all four
restarts every lane at the same point of the stream. When only the
overflowing lane is flushed, the other lanes keep old words, and in the model
a slip and a corrupted word with frames back to back make the lanes overflow
in turn.

A lane that writes nothing into its FIFO for 256 link cycles is dark, and its
FIFO is flushed. A working lane writes an ALIGN word at least every 64
cycles. Without this rule a dark lane keeps old ALIGN words, and after 256
ALIGN columns one of them has the same sequence number as a fresh one, so
the receiver aligns on two different columns.

A sequence difference of exactly 128 makes neither lane behind, and the
search stalls. This needs one lane to hold close to 128 ALIGN words, after a
long dark period of another lane on an idle link, and the stall ends when
that lane overflows. Counting 128 as behind would be worse. In the model both
lanes then pop on every new ALIGN word, the full lane gets the same word one
cycle later and is full again, and the search never ends while the link is
idle.

The verdict relies on the CRC to catch a lane that slipped by one word inside
a frame. A duplicated or inserted data word shifts that lane for the rest of
the frame, every column is still a data column, and the alignment checks see
the shift only at the next ALIGN column, after the trailer.

The model
---------

The model steps one link cycle at a time. In every cycle the receiver acts on
what the lane FIFOs held at the start of the cycle, with at most one pop or
skip per lane, and then the transmitter sends a column and every lane writes
its word.
A word is therefore never popped in the cycle it is written. Each lane delays
the column stream by a fixed number of cycles, from zero to the skew bound.
The transmitter sends frames back to back for as long as it likes, which is
harder on the FIFOs than the real frame rate. When idle it sends an ALIGN
column exactly when its idle timer expires.

Faults are chosen by the checker in any cycle, on any lane, up to two in one
run. A corrupted word becomes data (a corrupted ALIGN fails its check). A
dropped word is not written, an inserted word is written in front of the
column's own word, and a slip moves the lane's delay by one cycle, which
repeats or skips one column. A lane that goes dark writes nothing until the
checker brings it back.

Every word carries ghost fields for the column it was sent in, so the checks
can tell an ALIGN word of one column from a stale word with the same
sequence number. Ghost ages are kept relative to the newest ALIGN column,
which keeps the state space small. The CRC is modelled as ideal. It fails
whenever a word taken is not the word its frame sent at that place. With an
ideal CRC the commit property can only fail through the verdict rule, and it
does fail when the model's CRC is reduced to catching corrupted words
(constant ``CRC_SEES_PLACEMENT``), because of the slip described above. The
other rule choices named in this document are constants of the model too,
so each counterexample can be run again.

.. list-table:: Sizes
   :header-rows: 1

   * - Quantity
     - RTL
     - Model
   * - Lanes
     - 4
     - 3
   * - Frame (ALIGN column and data columns)
     - 1 + 50
     - 1 + 2
   * - Skew bound, link cycles
     - 32
     - 1
   * - Lane FIFO depth
     - 128
     - 6
   * - Sequence numbers, behind window
     - 256, 1 to 127
     - 12, 1 to 5
   * - Idle ALIGN interval, link cycles
     - 64
     - 3
   * - Dark lane flush, link cycles without a write
     - 256
     - 6

The model keeps the relations between these sizes. The sequence range is
twice the depth, and the frame is about as long as the idle ALIGN interval.
The depth is the frame, the skew and two more words. With skips a single
fault needs one word less, since the early lanes drop their backlog at once,
and a depth of 5 passes every property, but we kept 6 because the
counterexample for flushing one lane below needs it.

.. list-table:: Properties and how they are checked
   :header-rows: 1

   * - Property
     - Check
   * - Never aligned on different sequence numbers
     - every ALIGN column taken asserts that all lanes' words come from the
       same transmitted column, by ghost age, which also catches two columns
       with the same sequence number
   * - A committed frame has all its columns from one transmitted frame, in
       order
     - the verdict asserts it for every commit, and the receiver's own start
       and verdict messages are checked for order (a verdict with no frame
       open, or a start while a frame is open, is an error)
   * - A single fault costs at most the frame it hit
     - with one fault and no dark lane, every word thrown away (popped while
       searching, flushed, or dropped on overflow) and every released frame
       must belong to the frame the fault hit, from both start states (zero
       skew and one lane late by the skew bound)
   * - Aligned again after the faults stop
     - a counter of cycles since the last fault, reset while a lane is dark,
       and the invariant that the receiver is aligned once it reaches 22
   * - No deadlock
     - the relock invariant, which fails if the search can stall or loop. The
       checker's deadlock detection is on but cannot fire, because the
       transmitter can always send a column
   * - A single fault delays a later frame by at most ``TAKE_LAG`` cycles
     - with one fault and no dark lane, the oldest framed ALIGN column that
       every lane holds, other than the one of the frame hit, must be taken
       within ``TAKE_LAG`` (2) cycles after the cycle in which its last lane
       wrote it. Without the fault it is taken in the next cycle

Covers show that the checks see the collisions they depend on. They are a
corrupted ALIGN followed by realignment, with zero skew and with one lane
late, a single fault that fills a lane FIFO to one word short of the brim,
heads with different sequence numbers, a stall on heads half the sequence
range apart, a frame open while a lane is dark, and a later frame taken
exactly ``TAKE_LAG`` cycles late. A cover that is never reached fails the
run. That last cover makes the lag bound exact. The two cycles are the loss
column, which is not popped, and the skip.

.. list-table:: Results
   :header-rows: 1

   * - Configuration
     - Relock bound, link cycles
     - States
     - Rules fired
     - Time, 2 threads
   * - 3 lanes (as checked in)
     - 22
     - 722,219
     - 3,332,292
     - 27 s
   * - 2 lanes
     - 17
     - 733,333
     - 2,097,684
     - 11 s

Compiling the generated C takes a few seconds. The times were taken on a
shared machine with other jobs running. Both relock bounds are exact, since
21 cycles fail with three lanes and 16 with two. The worst case has two
lanes dark at different times on an idle link. The lane that stays up fills
with idle ALIGN words, one lane overflows and every lane is flushed, and a
frame and an idle gap then pass before every lane holds the same ALIGN column.

At the RTL's sizes the same chain of events is one fill to overflow
(128 cycles), a frame and an idle interval (51 and 64), and the skew (32),
about 280 link cycles. A lane that is behind drops a frame in one skip, so a
chase costs a few cycles rather than a frame. We keep 400 as the bound. This figure is derived, not checked
at that size.

The lag bound at the RTL's sizes is derived from the model's two cycles. The
loss column and the skip take one link cycle each, the refill of the head
queue two more, and the verdict crosses into the core with up to two core
cycles of jitter, about 6.2 link cycles in all. We give 12 link cycles as
``RX_FAULT_LAG``, which leaves room for a second skip and its refill. The
receiver testbench measures 1 link cycle or less, against about 47 with
one-word pops.

What the model leaves out
-------------------------

* The model has three lanes, not four. Three is the smallest number at which
  one lane can be behind two lanes that differ from each other. With two
  lanes (change ``LANES`` and ``RELOCK_CYCLES``) the model also reaches the
  collisions that need a fault on every lane, an ALIGN column inside a
  frame, a data column outside a frame and a frame taken under the idle
  ALIGN column before its own. All properties hold there as well.
* Lane index, control bit and zero-bit checks are reduced to one outcome, a
  corrupted ALIGN word becomes data. A corruption that turns an ALIGN word
  into a valid ALIGN word with a wrong sequence number needs errors in both
  the number and its inverted copy and is not modelled. If the wrong number
  is ahead, the good lanes pop frames until the bad lane overflows or
  they align with it on the wrong column, which costs two or three frames.
* Skew changes are slips, which count as faults. Idle insertion and deletion
  by the PCS, which moves the skew at IDLE columns only, is not modelled on
  its own, and neither is skew beyond the bound.
* The frame has two data columns, the CRC is ideal, and header validity,
  counters and status bits are not modelled.
* A skip takes effect in the cycle it is made. The two cycles in which the
  RTL refills a lane's head queue after a skip, and the crossing into the
  core, are left out of the lag bound and added at the RTL's sizes.
* Receive resets and the clock-crossing FIFO are left to the aligner models
  (``doc/aligner_protocol.rst``).
* At most two faults occur in a run, and only one for the single-fault
  property. The relock bound holds for any two faults, dark periods
  included.

Decisions
---------

The interface specification leaves these open, and the model was run with
the choice below.

.. list-table:: Decisions
   :header-rows: 1

   * - Question
     - Decision
   * - What the search drops from a lane
     - the head and every data word behind it up to the next ALIGN word, in
       one cycle (a skip)
   * - What is popped on an alignment loss
     - nothing, the search starts on the loss column
   * - Which lanes are flushed on an overflow
     - all four, counted once, and it is a loss when aligned
   * - What happens to a dark lane
     - its FIFO is flushed after 256 cycles without a write
   * - Is a difference of 128 behind
     - no, the window is 1 to 127
   * - When is a loss declared
     - in the cycle a column is taken, before the verdict of a trailer column,
       and on an overflow
   * - When is a verdict good
     - at the trailer, if the frame was taken whole while aligned, the
       trailer column is a data column and the CRC and header are right
   * - What an ALIGN column inside a frame does
     - it releases the frame (``CNT_RX_CRC``) and the receiver stays aligned
   * - How often the idle transmitter sends ALIGN
     - when its 64-cycle idle timer expires, not more often

Rules for the specification
---------------------------

The Receiver section of the interface specification states these rules. This
is the text it was taken from.

  Each lane decodes its words and writes every non-IDLE word into a lane FIFO
  of 128 words, so a PCS that inserts or deletes idles does not disturb
  alignment. A word that fails the ALIGN check (inverted sequence number,
  lane index or zero bits) is a data word. While aligned, the receiver pops
  at most one word per lane per link cycle.

  While searching, the receiver removes words by skipping. A skip drops the
  lane's head and every data word behind it up to the next ALIGN word in its
  lane FIFO, or every word the FIFO holds when it holds no further ALIGN
  word, in one link cycle. Every lane whose head is a data word skips on its
  own. When all four heads are ALIGN and their sequence numbers are equal,
  the receiver is aligned and takes that column. Otherwise every lane that is
  behind skips, lane ``l`` being behind when another lane ``m`` has
  ``(seq[m] - seq[l]) mod 256`` from 1 to 127. All heads are compared before
  any lane skips.

  While aligned, a column is taken when all four lane FIFOs hold a word. The
  data column after an ALIGN column is a frame header and the 50th data
  column after it is the trailer. Sequence numbers of successive ALIGN
  columns are not compared. An ALIGN column with equal sequence numbers
  inside a frame releases that frame (``CNT_RX_CRC``). A column in which some
  but not all heads are ALIGN, in which the sequence numbers differ, or a data
  column outside a frame is an alignment loss (``CNT_RX_ALIGN``, ``RX_ALIGN``).
  On a loss the frame in progress is released and the receiver searches
  again, starting on the same column, which is not popped.

  A lane FIFO that overflows causes all four lane FIFOs to be flushed, counted
  once in ``CNT_RX_LANE_OVF``. The arriving word is dropped. While aligned,
  this is also an alignment loss. A lane that writes no word into its FIFO
  for 256 link cycles has its FIFO flushed.

  A frame goes on to the CRC and header checks below only if its ALIGN
  column and all its data columns were taken while aligned with no loss in
  between. A single corrupted, dropped, inserted or repeated word on
  one lane costs at most the frame it hit, with lane skew up to 32 link
  cycles, and the receiver is aligned again within 400 link cycles after
  the last fault. After such a fault, the verdict of every later frame
  reaches the core at most ``RX_FAULT_LAG`` link cycles later than it would
  without the fault.

The Transmitter section needs one addition.

  An idle ALIGN column is sent when 64 link cycles have passed since the last
  ALIGN column, and not earlier.

The model restarts its idle timer on data columns too. On an idle link, which
is where the spacing matters to the search, the two rules send the same
columns.

Rules that failed
-----------------

Each of the other choices was run in the model and failed as listed, except
where the table says otherwise. The constants named are those of the model.

.. list-table:: Counterexamples
   :header-rows: 1

   * - Choice
     - What the model found
   * - Pop one word per lane and cycle while searching (``SKIP_TO_ALIGN``
       false)
     - a corrupted ALIGN word on one lane with frames back to back. The other
       lanes pop the hit frame's data one word per cycle after the faulty lane
       shows the next ALIGN word, and the next frame is taken more than
       ``TAKE_LAG`` cycles late
   * - Pop the loss column (``POP_ON_LOSS``)
     - a word inserted on one lane in front of a frame's ALIGN word costs
       that frame, which no fault touched
   * - Flush only the overflowing lane (``FLUSH_ALL_LANES`` false)
     - with frames back to back, a slip and a corrupted word make the lanes
       overflow in turn, and the receiver is not aligned within the relock
       bound
   * - Count a difference of half the range as behind (``WINDOW_INCLUSIVE``)
     - after a dark period on an idle link, the receiver is not aligned within
       the relock bound
   * - No dark lane flush (``DARK_FLUSH`` false)
     - passes with skips at the model's sizes. We keep the flush, because a
       dark lane can still hold stale ALIGN words that alias fresh ones once
       the sequence numbers wrap, and this was not rerun at the RTL's sizes
   * - A CRC that sees only corrupted words (``CRC_SEES_PLACEMENT`` false)
     - a slip inside a frame leaves one lane a column behind, and the frame is
       committed with columns mixed
   * - A FIFO two words smaller (``DEPTH`` 4)
     - a corrupted ALIGN on the late lane with frames back to back overflows
       the early lane, and the next frame is lost too

The first is case 7 below at the RTL's sizes. Popping the loss column, the
missing dark flush, the weak CRC and the small FIFO were reproduced at the
RTL's sizes with one-word pops and are cases 1 to 5. Flushing one lane and
the inclusive window were found only at the model's size, where the FIFO
holds just one frame, the skew and two words, and we did not find them at the
RTL's sizes. We kept the rule that passes anyway, because it costs no more
logic and does not depend on the margin of the RTL's FIFO.

Cases for the receiver testbench
--------------------------------

Each case comes from a counterexample found with another choice of rule, or
from a property the model checks, and is given at the RTL's sizes. Frames are
numbered from the first one sent, and "back to back" means every frame
starts right after the previous trailer. Unless a case says otherwise the
lanes have zero skew and the receiver is aligned before the fault.

#. Corrupted ALIGN. Frames back to back. Flip bit 16 of lane 2's ALIGN word
   of frame 10, so the check fails. Frame 10 is lost, every other frame
   commits, ``CNT_RX_ALIGN`` counts one and ``CNT_RX_LANE_OVF`` none. Repeat
   with lane 2 late by 32 cycles, and with lane 2 early by 32 cycles and the
   others late. Lanes 0, 1 and 3 then hold up to 85 words, and no FIFO may
   overflow. A FIFO of fewer words than the frame, the skew and two more
   loses frame 11 as well.
#. Word inserted between frames. Frames back to back. Write one extra data
   word on lane 2 after the trailer of frame 10. ``CNT_RX_ALIGN`` counts one
   at the ALIGN column of frame 11, and frames 10 and 11 both commit. A
   receiver that pops the loss column loses frame 11.
#. Dropped data word. Drop payload word 19 of frame 10 on lane 1. The loss
   is found at the trailer column of frame 10, which is released, and
   frame 11 commits. A receiver that pops the loss column loses frame 11.
#. Repeated data word. Lane 2 delivers payload word 19 of frame 10 twice.
   Frame 10 is taken whole while aligned but fails its CRC (``CNT_RX_CRC``),
   ``CNT_RX_ALIGN`` counts one at the ALIGN column of frame 11, and frame 11
   commits.
#. Stale lane. Idle link. Lanes 0, 2 and 3 go dark, lane 1 stays up for
   127 idle ALIGN columns (8,128 cycles) and then goes dark, and 100 cycles
   later lanes 0, 2 and 3 come back. Lane 1 comes back 20,000 cycles later.
   The receiver must not align before lane 1 is back. Without the dark lane
   flush it aligns on lane 1's stale ALIGN word about 8,000 cycles after
   lanes 0, 2 and 3 return, when the sequence numbers wrap to the same
   value.
#. Relock. With random skews up to 32 cycles and any two of the faults above,
   including dark periods of up to 1,000 cycles, the receiver is aligned
   within 400 cycles after the last fault and every later frame commits.
#. Lag of the next frame. Lane delays 29, 21, 3 and 0 cycles, frames at the
   aligner's rate with the frame hit and the next one back to back. The same
   pattern is sent once on a clean link and once with the fault, and every
   frame after the one hit must reach the core within ``RX_FAULT_LAG`` link
   cycles of its twin. The faults are an ALIGN word that fails its form on
   lane 2, on lane 0 (the latest) and on lane 3 (the earliest), a dropped
   ALIGN word on lane 2, and a dropped, an inserted and a repeated data word.
   With one-word pops the four ALIGN faults delay the next frame by about 47
   link cycles.
