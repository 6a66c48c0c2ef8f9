Nagpur-BF interface specification
#################################

Nagpur-BF forms beams from 16 dual-polarization antennas and adds them to the
partial beams of the chip upstream. One chip has 32 antenna-polarization inputs
(AP, numbered ``p = 2a + pol`` for antenna ``a`` and polarization ``pol``, with
``pol = 0`` for X) and 128 beam lanes. Up to 16 chips form a chain. The head
starts the sums, each middle chip adds its own, and the tail requantizes the
station beams and sends them to an Ethernet MAC as beam packets. A chip on its
own has the single role, which is head and tail at once. With 4-bit input one
chip takes 32 antennas on the same lanes, as `Input width`_ describes.

This document specifies everything that can be seen at the ports and
registers, with every number and rounding rule that a reference model needs.
Where two requests can meet on one resource, the outcome is given in
`Concurrent requests`_.

Notation
========

All arithmetic is on two's-complement integers. ``x >>> s`` is an arithmetic
shift right (a floor division by ``2^s``). Two helper functions are used
throughout:

* ``rnd_s(x) = (x + 2^(s-1)) >>> s``, which rounds to nearest with ties towards
  plus infinity.
* ``sat_w(x)`` clamps ``x`` to ``[-2^(w-1), 2^(w-1) - 1]``.

A value "modulo its width" wraps as a register of that width does. Field
``[m:n]`` of a vector means bits ``m`` down to ``n``, bit 0 being the least
significant. Multi-byte fields are little-endian.

Clocks, resets and ports
========================

There are three clock domains, each with its own synchronous active-low reset.

.. list-table:: Clock domains
   :header-rows: 1

   * - Domain
     - Clock, reset
     - Frequency
     - Contents
   * - core
     - ``i_clk``, ``i_rst_n``
     - 360 MHz
     - beamformer, model engine, aligner, tail, control, both AXI slaves
   * - link receive
     - ``i_rx_clk``, ``i_rx_rst_n``
     - 286.875 to 390.625 MHz
     - receive lane logic
   * - link transmit
     - ``i_tx_clk``, ``i_tx_rst_n``
     - 286.875 to 390.625 MHz
     - transmit lane logic

A link clock must give at least 51 cycles in every 64 core cycles, which is
286.875 MHz with the core at 360 MHz. A link frame takes 51 columns, the
aligner can complete a frame every 64 core cycles, and each side of the link
moves at most one column per link cycle. Below that rate the
transmitter falls behind, and frames that find no room in its crossing FIFO
are dropped and counted in ``CNT_TX_DROP``. The link domains are timed at
390.625 MHz.

A link clock that the role does not use may stay idle from power-up. The
single role uses neither, the head role does not use ``i_rx_clk`` and the
tail role does not use ``i_tx_clk``. Before the chip takes a role that uses
such a clock, the clock must run and its domain must be reset.

.. list-table:: Ports of ``ngp_top``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Domain
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core
     - core clock and reset
   * - ``i_rx_clk``, ``i_rx_rst_n``
     - in
     - 1
     - rx
     - link receive clock and reset
   * - ``i_tx_clk``, ``i_tx_rst_n``
     - in
     - 1
     - tx
     - link transmit clock and reset
   * - ``i_sync``
     - in
     - 1
     - core
     - timebase load strobe
   * - ``o_irq``
     - out
     - 1
     - core
     - interrupt, OR of the enabled status bits
   * - ``i_in_tvalid``, ``o_in_tready``
     - in, out
     - 1
     - core
     - input stream handshake
   * - ``i_in_tdata``
     - in
     - 512
     - core
     - one sample of every AP
   * - ``i_in_tuser``
     - in
     - 96
     - core
     - timestamp and antenna flags
   * - ``i_in_tlast``
     - in
     - 1
     - core
     - last beat of an input frame
   * - ``o_out_tvalid``, ``i_out_tready``
     - out, in
     - 1
     - core
     - beam packet stream handshake
   * - ``o_out_tdata``
     - out
     - 512
     - core
     - beam packet beat
   * - ``o_out_tlast``
     - out
     - 1
     - core
     - last beat of a packet
   * - ``i_rx_data``
     - in
     - 4 x 128
     - rx
     - receive lane words, lane ``l`` in ``[128l+127:128l]``
   * - ``i_rx_ctrl``
     - in
     - 4
     - rx
     - control bit of each lane word
   * - ``i_rx_valid``
     - in
     - 4
     - rx
     - a lane word is present on lane ``l``
   * - ``o_tx_data``, ``o_tx_ctrl``, ``o_tx_valid``
     - out
     - 4 x 128, 4, 4
     - tx
     - transmit lane words, same layout
   * - ``i_regs_*``, ``o_regs_*``
     - 
     - 
     - core
     - AXI4-Lite register slave, 16-bit address, 32-bit data
   * - ``i_tbl_*``, ``o_tbl_*``
     - 
     - 
     - core
     - AXI4 model-table slave, 16-bit address, 64-bit data, 4-bit IDs

The AXI4-Lite slave has the channels ``aw`` (``awaddr``, ``awprot``),
``w`` (``wdata``, ``wstrb``), ``b`` (``bresp``), ``ar`` (``araddr``,
``arprot``) and ``r`` (``rdata``, ``rresp``), each with ``valid`` and
``ready``. Inputs are named ``i_regs_<signal>`` and outputs
``o_regs_<signal>``. The AXI4 slave adds ``awid``, ``awlen``, ``awsize``,
``awburst``, ``wlast``, ``bid``, ``arid``, ``arlen``, ``arsize``,
``arburst``, ``rid`` and ``rlast`` under the prefix ``tbl``. Lock, cache,
QoS and region signals are not present. ``awprot`` and ``arprot`` are ignored.

No port accepts a transfer while the logic behind it is in reset. While
``i_rst_n`` is low, ``o_in_tready``, every AXI ready and every AXI response
valid are low. ``o_out_tvalid`` comes straight from a register that the core
reset clears, so it is low from the first rising edge of ``i_clk`` that samples
``i_rst_n`` low until the reset has ended. A beat presented at that edge was
presented before the reset and belongs to the packet that the reset cuts.
``o_tx_valid`` is driven from a register too and follows ``i_tx_rst_n`` one
edge late: it is low after every rising edge of ``i_tx_clk`` that samples the
reset low and high after every edge that samples it high. At the first edge of
a transmit reset the lanes still carry the last column formed before it. While
``i_rx_rst_n`` is low the receive lanes are ignored. In the first cycle after a
reset ends, every port of that domain accepts transfers as in any other cycle.

Time, modes and the schedule
============================

Ticks and the timebase
----------------------

Time is counted in ticks, one per core cycle. The 64-bit timebase ``TB`` is
loaded and then advances by one every core cycle. Software writes the load
value to ``TB_LOAD`` and sets ``TB_ARM``. In the first cycle in which
``i_sync`` is high while the load is armed, the load happens: ``TB`` reads
``TB_LOAD`` in the next cycle and ``TB_LOAD + 1`` in the one after. The arm
is then cleared and ``STATUS.TB_RUNNING`` is set. A load while the timebase
is running is allowed and restarts the datapath as described in
`Starting and stopping`_. Every chip of a chain sees the same ``i_sync``
cycle, so all chips agree on the tick.

Every timestamp in the design is a tick: input timestamps, switch ticks,
epochs, link frame headers and beam packet headers.

Modes
-----

The mode code ``m`` (0 to 3) sets ``N = 2^m`` core cycles per sample. In mode
``N`` a sample starts on every tick that is a multiple of ``N``, and its
timestamp is that tick. Each lane serves ``N`` beams, one per cycle. The
cycle within the sample, ``j = t mod N``, is the lane context, and beam
``b = 4j + s`` is served by slot ``s`` (0 to 3). So there are ``4N`` beams
per polarization.

.. list-table:: Modes
   :header-rows: 1

   * - Mode code
     - N
     - Sample rate
     - Beams per polarization
     - With 4-bit input
   * - 0
     - 1
     - 360 Msps
     - 4
     - 2
   * - 1
     - 2
     - 180 Msps
     - 8
     - 4
   * - 2
     - 4
     - 90 Msps
     - 16
     - 8
   * - 3
     - 8
     - 45 Msps
     - 32
     - 16

.. list-table:: Units of time
   :header-rows: 1

   * - Unit
     - Ticks
     - Alignment
     - Used for
   * - sample
     - N
     - multiple of N
     - one input beat, one branch filter step
   * - block
     - 64N
     - multiple of 64N
     - delay and weight updates, table switches
   * - frame
     - 64
     - multiple of 64
     - link frames, skew buffer slots, beam packets
   * - epoch
     - 
     - multiple of 512
     - mode changes and staged settings

A frame is numbered by its first tick, so frame ``f`` covers ticks ``f`` to
``f + 63`` (``f`` a multiple of 64). A row is the 8 sums that the adder trees
produce for one tick (4 slots by 2 polarizations). Frame ``f`` holds the rows
of its 64 ticks, which are ``64/N`` samples of ``4N`` beams.

Input width
-----------

``CTRL.WIDTH`` selects 8-bit input (0, the reset value) or 4-bit input (1).
With 8-bit input the chip beams 16 antennas as described throughout, and the
rules for 4-bit input leave that case unchanged. With 4-bit input it beams 32
antennas, AP ``p = 2a + pol`` for ``a`` 0 to 31, so a 256-antenna station needs
8 chips.

The lanes are not duplicated. Instead antennas ``a`` and ``a + 16`` (``a`` 0 to
15) share coarse delay buffer ``a``, the branch filters of AP ``2a + pol`` and
their window entries, and part at the lanes. The lane pairs of slots 0 and 1
serve antenna ``a`` and those of slots 2 and 3 serve antenna ``a + 16``, for
the same beams. There are ``2N`` beams per
polarization, and beam ``beta = 2j + s'`` (``s'`` 0 or 1) is formed by slot
``s'`` over antennas 0 to 15 and by slot ``s' + 2`` over antennas 16 to 31.
The adder trees, rows, aligner and link work as with 8-bit input and carry the
two halves of a beam as two sums of the row. In rows, link frames and their
count sums, ``b = 4j + s`` keeps its meaning with either width and is called
the row beam where the two differ. Only the tail adds the halves.

The width may be changed only while ``CTRL.ENABLE`` is 0, like role and
position. A ``CTRL`` write that changes it while ``ENABLE`` is 1 is refused
with SLVERR and changes nothing. Every chip of a chain must use the same width.
Link frames carry the width, and a chip drops upstream frames of the other
width.

The schedule
------------

Processing is locked to the timebase, not to input arrival. Every unit in the
core handles data tagged with the tick it belongs to and schedules by that tag,
never by the live timebase, so a block or frame boundary means the same sample
everywhere. No unit in the core waits for data or stalls. A sample that has not
arrived in time is processed as missing. The latency from the timebase to every
unit is a design constant, and every chip of a chain emits frame ``f`` in the
same cycle.

Epochs and staged settings
--------------------------

The mode, the coarse delays, the Farrow coefficients and the tail scales are
staged settings. Each has an active value and a shadow register. Software
writes the shadows, writes the epoch tick ``E`` to ``EPOCH`` and then writes
``EPOCH_ARM``. From then on the epoch is pending (``STATUS.EPOCH_PENDING``).
Every unit uses the shadow value for data tagged ``E`` or later and the active
value for earlier data. The last stage to use a staged setting is the tail
scaling stage, which a row reaches in the cycle in which it leaves the aligner
(see `Tail output`_). The epoch ends in the cycle after the row tagged ``E``
leaves the aligner. From that cycle on ``STATUS.EPOCH_PENDING`` reads 0 and
every active value reads its shadow value, and in every cycle before it the
flag reads 1.

While an epoch is pending, writes to shadow registers and to ``EPOCH`` and
``EPOCH_ARM`` are refused with SLVERR and change nothing, because the tail of
a long chain reaches tag ``E`` thousands of cycles after the timebase passes
``E`` and a shadow changed in between would be used for part of the data.

An arm is refused with SLVERR, and nothing changes, unless all of these hold
when it is written: the timebase is running, ``E`` is a multiple of 512,
``E >= TB + 2048``, and no epoch is pending. The margin of 2048 ticks covers
the input lead of up to 256 samples in mode 3, because input for the new mode
arrives before the epoch tick.

While the timebase is not running (after a core reset and before the first
load), a write to a shadow register also sets the active value. This is how
the chip is configured before it starts.

A timebase load ends a pending epoch at once. In the cycle after the load
``STATUS.EPOCH_PENDING`` reads 0 and every active value reads its shadow
value, so the run that the load starts uses the shadow values from its start
tick. The ticks of the old timebase that are still in flight are not handled
after the load (see `Starting and stopping`_), and their rows end no epoch,
not even one armed after the load for a tick that they carry. An
``EPOCH_ARM`` write in the cycle of the load is refused with SLVERR.

At an epoch the input history is restarted. Input samples stamped before ``E``
read as missing from ``E`` on, and every branch filter tap and history window
entry that holds a sample stamped before ``E`` is flagged. The model tables are
rebased, as described in `Table time`_.

Starting and stopping
---------------------

``CTRL.ENABLE`` starts the datapath. Role, chain position and input width may
only be changed while ``ENABLE`` is 0. When ``ENABLE`` is 1 and the timebase is
running, the datapath is running from the start tick

``T_START = 512 * (floor(T / 512) + 3)``

where ``T`` is the value of ``TB`` in the first cycle in which both hold
(after a write that sets ``ENABLE``, or after a timebase load). Rows are
produced for ticks ``t >= T_START`` only, and the first frame out is frame
``T_START``. The start acts as an epoch with the mode in force. Input samples
stamped before ``T_START`` read as missing, the filter history is flagged, and
the tables are rebased to ``T_START``.

Clearing ``ENABLE`` stops the datapath in the first cycle in which ``ENABLE``
reads 0. A row, sample or readout that would reach its stage in that cycle or
later is not handled and counts nothing. A frame is emitted only if its last
row left the aligner before that cycle, so a frame that was not complete at
the aligner output is never emitted, on the link or as a beam packet. Rows of
the cut frame that the tail scaled before the stop still count in
``SAT_CNT``. Packets already in the output FIFO still go out. Clearing
``ENABLE`` does not reset registers, counters, the power integration, tables
or the timebase, and the upstream buffer keeps its slots and queue. A timebase
load while running stops the datapath as a clear of ``ENABLE`` would in the
cycle after the load, and starts it again with a new ``T_START`` from the
loaded value.

A start does not empty the coarse delay buffers. A beat written before a stop
whose stamp is ``T_START`` or later is read at its tick after the next start,
like any other written beat, unless a later beat has reused its entry or the
input width has changed since it was written. In mode 3 the input lead of up
to 2040 ticks reaches past ``T_START`` when the chip is started again within
about 1000 ticks of the stop, so this case occurs in normal operation. A
timebase load keeps the buffers too and continues their index as a start
does, so a beat written before the load whose stamp is the new ``T_START`` or
later is read at its tick in the same way. When the load ends a pending epoch
that changes the mode, a beat stamped before ``E`` was written at an entry of
the old mode and reads as missing.

The schedule's tags keep running while the datapath is stopped, so an epoch
that is pending at a stop is passed on time. It ends in the cycle after the
row tagged ``E`` leaves the aligner, exactly as while running. Software that
stops the chip to reconfigure it therefore never waits for a start to write
its shadows again. When the chip is started again before tag ``E`` has passed,
data tagged ``E`` or later uses the shadow values as usual.

A ``CTRL`` write while stopped that changes the hold ``H`` (a new position or
role) drops the rows held in the skew buffer. With ``H'`` the new hold, no row
leaves the aligner for ``H' + 4`` cycles, and the first row after that gap
leaves ``H' + 11`` cycles after the write's handshake. Rows follow the new
hold from then on. An epoch ends in the fourth cycle after the first row
tagged ``E - 3`` or later leaves the aligner, which is the cycle after the row
tagged ``E`` leaves whenever no row is missing in between. So when the gap
takes the row tagged ``E - 3``, a pending epoch ends in the fourth cycle after
the first row after the gap leaves the aligner.

The engine also follows the schedule while the datapath is stopped, so table
switches go on landing on time. A switch that is pending at a stop lands at
the block given by the rule of `Table switches`_, whether the datapath is
running then or not, and the next start rebases the table to ``T_START`` as
described in `Table time`_. ``SWITCH_LATE`` is set only by that rule.

The upstream buffer's discards ahead of the readout follow the schedule too,
so while the datapath is stopped the buffer goes on discarding stale and
far-future frames at its head and counting them in ``CNT_UP_STALE``.

Input stream
============

One beat of the 512-bit input stream carries one sample of every AP, 32 APs
with 8-bit input and 64 with 4-bit input.

.. list-table:: Input beat
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - I of AP ``p``, 8-bit input
     - ``TDATA[16p+7:16p]``
     - signed 8-bit
   * - Q of AP ``p``, 8-bit input
     - ``TDATA[16p+15:16p+8]``
     - signed 8-bit
   * - I of AP ``p``, 4-bit input
     - ``TDATA[8p+3:8p]``
     - signed 4-bit
   * - Q of AP ``p``, 4-bit input
     - ``TDATA[8p+7:8p+4]``
     - signed 4-bit
   * - timestamp
     - ``TUSER[63:0]``
     - tick of the frame's first beat, valid on that beat only
   * - flags
     - ``TUSER[95:64]``
     - bit ``64+a`` flags antenna ``a`` (both polarizations), every beat.
       Bits ``[95:80]`` are ignored with 8-bit input
   * - last
     - ``TLAST``
     - last beat of an input frame

Framing, stamps and the checks below are the same for both widths.

An input frame is the run of beats from the first beat after reset or after a
``TLAST`` beat, up to and including the next ``TLAST`` beat. A frame may have
any length. ``o_in_tready`` is high in every cycle outside core reset, so the
source is never stalled. Input is accepted but discarded (no counter moves)
while the timebase is not running or ``ENABLE`` is 0.

The stride of a frame is the ``N`` in force at its timestamp ``ts``: the
pending epoch's mode if an epoch is pending and ``ts >= E``, and the active
mode otherwise. Beat ``k`` of the frame is stamped ``s_k = ts + k*N``.

The checks below are made on each beat when it is accepted, with ``T`` the
value of ``TB`` in that cycle. They are applied in this order, and each beat is
counted in exactly one counter or written.

.. list-table:: Input checks
   :header-rows: 1

   * - Check
     - Outcome
     - Counter, interrupt bit
   * - ``ts`` is not a multiple of the frame's ``N``
     - every beat of the frame dropped
     - ``CNT_IN_TS``, ``IN_TS``
   * - an epoch is pending, ``ts < E`` and ``s_k >= E`` (frame straddles the
       epoch)
     - this beat dropped
     - ``CNT_IN_TS``, ``IN_TS``
   * - ``s_k < T``
     - late, dropped
     - ``CNT_IN_LATE``, ``IN_LATE``
   * - the beat leads ``T`` by 256 samples or more
     - early, dropped
     - ``CNT_IN_EARLY``, ``IN_EARLY``
   * - otherwise
     - written to the coarse delay buffers
     - 

The lead of a beat is counted in buffer entries, which are samples of the
mode in force at each stamp. Normally it is ``floor((s_k - T) / N)``. While an
epoch ``E`` is pending and ``T < E <= s_k``, it is
``ceil((E - T) / N_old) + (s_k - E) / N_new``, with the modes before and after
the epoch. A source whose lead is constant in time, up to 255 ticks, therefore
never gets an early beat at a mode change. The stride and timestamp of a frame
are fixed at its first beat, also when that beat is discarded.

Per-AP power and per-antenna flag counts are taken over written beats. Each
AP accumulates ``I^2 + Q^2`` over ``PWR_SAMPLES`` written beats, then copies
the sum to its ``POWER`` register and starts again. Each antenna counts the
written beats that carry its flag in ``FLAGCNT``. With 4-bit input the sums
are taken of the 4-bit values for 64 APs, and 32 antennas count flags. With
8-bit input ``POWER[32]`` to ``POWER[63]`` and ``FLAGCNT[16]`` to
``FLAGCNT[31]`` keep their values. The first written beat of the other width
starts a new integration, because a sum of 8-bit and 4-bit squares means
nothing. ``POWER`` keeps its values until that integration completes.

Coarse delay
------------

Each antenna has a buffer of 512 samples (both polarizations, the flag and a
tag), so that 256 samples cover the coarse delay ``d`` (0 to 255 samples) and
256 cover the input lead. The delay in force for tick ``t`` is staged like every
other setting. On each sample tick ``t`` the read side fetches, for each
antenna, the sample stamped ``t - N*d``. It is missing when any of these holds:

* no beat with that stamp was written since the last core reset,
* a later beat has reused its entry (the entry's tag does not match),
* the stamp is earlier than the epoch or start tick in force for ``t``,
* the entry was written with the other input width.

A missing sample enters the branch filters with value 0 and its flag set, and
increments ``CNT_UNDERRUN`` once per antenna. A sample that was written and was
neither late nor early is never missing because of the buffer size, in every
mode and across every epoch. This holds because the buffer index continues
across an epoch. Entry ``i(s) = (I_E + (s - E) / N) mod 512`` holds stamp
``s``, where ``I_E`` is the index that the old mode would have given to tick
``E``.

The buffer of antenna ``a`` (0 to 15) is built as two halves of 16 data bits
and a flag, each with its own tag and its own macros, which makes 32 half
buffers of 512 entries. Both halves of a beat are written at the same entry,
and each half is read once on every sample tick. With 8-bit input half 0
holds pol X and half 1 pol Y of antenna ``a``, and both are read at one entry.
With 4-bit input half 0 holds antenna ``a`` and half 1 antenna ``a + 16``, each
with both polarizations, and each half is read with the delay of its own
antenna. So every rule of this section applies per antenna with either width,
and with 4-bit input to all 32 antennas, each with its own ``COARSE_DELAY``.

Spectral-kurtosis flagging
--------------------------

Each antenna's samples are tested for non-Gaussian statistics over blocks of
``M = 2^m`` samples, and an antenna whose statistic leaves a programmed band is
flagged. Its samples then enter the branch filters flagged, so the lanes drop
them like any other flagged entry and the antenna neither contributes to the
beams nor counts. This catches a broken receive chain and interference that
reaches one antenna and not the others. With ``SK_CTRL.ENABLE`` at 0, the reset
value, every unit behaves exactly as without the flagging, and every latency
constant is unchanged.

The unit measures what the coarse delay read returns on each sample tick, with
the sample flags as they are before any SK flag is added (input flag or
missing). Blocks are counted in read ticks, the ticks of the schedule, so a
block covers the same ticks for every antenna whatever its coarse delay, and
every chip of a chain tests and flags on the same ticks.

Statistics are taken per AP: 32 APs with 8-bit input and 64 with 4-bit input,
where AP ``p = 2a + pol`` for antennas ``a`` 0 to 31. For each sample of AP
``p`` the power is ``P = I^2 + Q^2`` of its 8-bit or 4-bit values (a missing
sample counts as 0), at most ``2^15``. Over a block the unit forms exactly

* ``S1 = sum P``, an unsigned value of ``m + 16`` bits,
* ``S2 = sum P^2``, an unsigned value of ``m + 31`` bits.

Neither sum can overflow, even for an antenna stuck at ``(-128, -128)`` at
``m = 16``, where ``S1 = 2^31`` and ``S2 = 2^46``.

Estimator and bounds
~~~~~~~~~~~~~~~~~~~~

The generalized estimator of Nita and Gary for the power of one complex
voltage is

``SK = (M + 1) / (M - 1) * (M * S2 / S1^2 - 1)``

which is 1 for Gaussian noise, with a standard deviation close to
``2 / sqrt(M)``. The unit never divides. Software turns its bounds on SK into
bounds on ``R = M * S2 / S1^2``,

``R = 1 + SK * (M - 1) / (M + 1)``

and writes them as unsigned 18-bit values with 16 fractional bits (``R`` times
``2^16``, rounded to nearest) to ``SK_R_LOW`` and ``SK_R_HIGH``. AP ``p`` is
out of band in a tested block when any of these holds:

* high: ``S2 * 2^(m+16) > SK_R_HIGH * S1^2``,
* low: ``S2 * 2^(m+16) < SK_R_LOW * S1^2``,
* floor: ``S1 < SK_FLOOR * 2^m``, that is, its mean power is below
  ``SK_FLOOR`` (in input steps squared).

Both sides of the first two compares are exact integers of up to 82 bits. A
block of zeros makes both sides zero and passes them, so the floor's reset
value of 1 flags such a block. An antenna is out of band when either of its
two APs is.

For example, with ``m = 10`` (``M = 1024``) and SK bounds of 0.8125 and
1.1875 (three standard deviations), ``R`` is 1.810915 and 2.185183, and
software writes ``SK_R_LOW = 118680`` (``0x1CF98``) and
``SK_R_HIGH = 143208`` (``0x22F68``). A stuck input has constant power, so
``R = 1`` and it is low. A pulse of noise in a quiet block raises ``R`` and it
is high.

Quantized input
~~~~~~~~~~~~~~~

Rounding and clipping move ``R`` away from its Gaussian value of 2, so bounds
from Gaussian theory hold only over a range of input levels. The table gives
the expected ``R`` of Gaussian noise rounded to the nearest step and clipped,
for a standard deviation of ``sigma`` steps in each of I and Q, and the shift
from 2 in standard deviations of ``R`` at ``M = 65536``.

.. list-table:: Expected R of quantized Gaussian noise
   :header-rows: 1

   * - Input
     - ``sigma`` (steps)
     - Expected ``R``
     - Shift at ``M = 65536``
   * - 8-bit
     - 0.7
     - 1.9915
     - -1.1
   * - 8-bit
     - 1 to 32
     - 1.9965 to 2.0000
     - under 0.5
   * - 8-bit
     - 40
     - 1.9757
     - -3.1
   * - 4-bit
     - 1 to 1.5
     - 1.9965 to 1.9992
     - under 0.5
   * - 4-bit
     - 2
     - 1.9947
     - -0.7
   * - 4-bit
     - 2.5
     - 1.9587
     - -5.3
   * - 4-bit
     - 3
     - 1.8798
     - -15.4

With 8-bit input from 1 to 32 steps RMS, bounds from Gaussian theory can be
used as they are. Outside that range, and with 4-bit input above 1.5 steps
RMS, they flag healthy antennas, most at large ``M``. There software must set
the bounds around the ``R`` of the quantized input at its actual level, which
it can take from the capture (below) or compute from the quantizer as in the
table, and keep their width in standard deviations. The shift grows with
``sqrt(M)``, so at ``M = 1024`` it is 8 times smaller than in the table.

Blocks and decisions
~~~~~~~~~~~~~~~~~~~~

Blocks start ``256 * N`` ticks after ``T_START`` of a run and after every epoch,
in the mode ``N`` in force from there. That is the first read tick from which
no read can be missing because of the start or the epoch. Block ``k`` (``k``
0, 1, ...) of such a run of blocks covers the read ticks from
``B0 + k * M * N`` to ``B0 + (k + 1) * M * N - 1``, where ``B0`` is the start
of the first. Its end tick ``B`` is the first tick after it. The block is
tested for AP ``p`` unless one of these holds:

* one of its samples of AP ``p`` is flagged or missing (the flag before the SK
  flag is added, which with either width belongs to the antenna, so both APs
  of an antenna are tested or not together),
* it is cut short, that is, an epoch tick lies after its first tick and
  before its end tick, or the read of its last sample would come in or after
  the stop cycle,
* ``SK_CTRL.ENABLE`` in force is 0.

A block cut short never completes, so nothing of it is reported. At the end of
each complete block the sums of every AP are copied to a holding stage
together with ``m``, ``SK_R_LOW``, ``SK_R_HIGH`` and ``SK_FLOOR``. The bounds
and the floor are taken as the registers hold them in the cycle in which
``TB = B + SK_COPY_LAG``. A register write takes effect in the cycle after its
``aw`` and ``w`` handshake, so a write whose handshake comes at or before
``TB = B + SK_COPY_LAG - 1`` is used by the block ending at ``B`` and a later
one by the next block. Writing the bounds or the floor therefore never costs a
sample.

One shared comparator then tests the APs one per cycle, and the decision of
the block lands at read tick ``B + SK_DECISION_LAT`` (128 ticks in every mode,
so it lands on the same tick in every chip of a chain). For each antenna
whose block was tested, the decision sets its flag if it is out of band and
clears it otherwise. An antenna whose block was not tested keeps its flag. The
flag in force at read tick ``t`` is ORed into both polarizations of the
antenna's sample of tick ``t`` at the coarse delay read, so from read tick
``B + SK_DECISION_LAT`` on the antenna's samples enter the branch filters
flagged or unflagged as decided. The block during which an interference burst
starts is therefore not flagged itself. Flagging the measured block would
need a delay line of one block for every AP in front of the filters.

With 8-bit input antennas 0 to 15 are tested and flagged. With 4-bit input
the flag of antenna ``a`` (0 to 31) is ORed into half ``a div 16`` of buffer
``a mod 16``, that is, into the nibbles of that antenna alone.

Settings, epochs, starts and stops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``SK_CTRL`` (enable and ``m``) is a staged setting like the mode. An epoch at
which the active ``SK_CTRL`` changes clears every SK flag for read ticks ``E``
and later, and every decision of an earlier block that would land at ``E`` or
later is dropped (it sets no flag and counts nothing). Any other epoch leaves
the flags and the pending decisions as they are, so a decision of a block that
ended at or before ``E`` still lands, while the block cut by the epoch is not
tested. The bounds and the floor are not staged, because each block uses the
values copied with its sums.

A stop leaves the flags as they are, and a decision whose landing read would
come in or after the stop cycle is dropped, like every other event of the
stopped datapath. A start, and a timebase load, leave the flags as they are
too, and start counting blocks from ``T_START + 256 * N``. So an antenna
flagged before a stop stays out of the beams after the next start until a
tested block clears it. A change of ``CTRL.WIDTH`` clears every flag, because
the antenna numbers then name other inputs. A core reset clears every flag,
sum and pending decision, and returns the SK registers to their reset values.

Reporting
~~~~~~~~~

Each decision that lands is reported to software in the cycle in which
``TB = B + SK_DECISION_LAT + SK_REPORT_LAG``: a read whose ``ar`` handshake
comes in that cycle or later sees it, and an earlier read does not. The
report is:

* ``SK_FLAGGED``, a bit per antenna, set while its flag is set,
* ``SK_CNT[a]``, which counts the tested blocks in which antenna ``a`` was out
  of band (with 8-bit input ``SK_CNT[16]`` to ``SK_CNT[31]`` keep their
  values),
* ``IRQ_STATUS.SK_FLAG``, set by a decision in which any antenna was out of
  band,
* the capture, when the block is the one the capture waits for.

A clear by an epoch shows in ``SK_FLAGGED`` in the cycle in which
``TB = E + SK_REPORT_LAG``.

The capture gives software the sums of one AP in one block, so that bounds can
be set from measured statistics and the estimator checked. Software writes the
AP to ``SK_CAP_SEL`` and a tick to ``SK_CAP_TICK``, then writes
``SK_CAP_ARM``, which clears ``done`` and sets ``armed``. The capture takes the
first complete block, tested or not, whose first tick is ``SK_CAP_TICK`` or
later and whose bounds are copied after the arm, that is, a block ending at
``B`` when the ``SK_CAP_ARM`` handshake comes at or before
``TB = B + SK_COPY_LAG - 1``, like a write of the bounds. A block whose bounds
were copied before the arm is not captured even if its decision is reported
after it. The capture records ``S1``, ``S2``, the block's first tick, whether
the block was tested and, for a tested block, which compares found the AP out
of band, then clears ``armed`` and sets ``done``. Blocks are counted, summed
and captured with ``SK_CTRL.ENABLE`` at 0 too, untested. The capture
registers change only then, so a read always returns one consistent capture.
With 8-bit input an AP of 32 or more captures zero sums and reads as not
tested. A block whose decision is dropped is not captured.

The flagging adds no stage to the datapath. ``SK_CNT`` counts even while the
antenna's flag is already set, so it gives the number of bad blocks, not the
number of changes.

Branch filters
==============

Each AP has four complex 8-tap branch filters sharing one programmable set of
32 coefficients ``h[r][k]`` (branch ``r`` 0 to 3, tap ``k`` 0 to 7), each an
18-bit signed value scaled by ``2^-16``. Register ``FARROW[8r + k]`` holds
``h[r][k]``. On each sample tick ``t`` the filter of AP ``p`` takes the new
sample ``x(t)`` and computes, for I and Q separately,

``v_r(t) = sat_20( rnd_8( sum_{k=0..7} h[r][k] * x(t - k*N) ) )``

with the coefficient set in force at ``t``. The flag of the result is the OR of
the flags of the eight samples ``x(t - k*N)``. Taps that hold a sample stamped
before the epoch or start tick in force at ``t`` are flagged. With 4-bit input
the filters of AP ``2a + pol`` serve APs ``2a + pol`` and ``2a + pol + 32``, as
`Split products`_ describes.

The reset coefficient set is the cubic Farrow interpolator of the reference
thesis (Minimum Symbol Error Rate Timing Recovery System, figure 3.3), placed
on the centre taps 2 to 5 with zeros elsewhere. Each value is
``round(2^16 * c)`` of the exact fraction.

.. list-table:: Reset coefficients ``h[r][k]`` (taps 0, 1, 6 and 7 are zero)
   :header-rows: 1

   * - Branch
     - Tap 2
     - Tap 3
     - Tap 4
     - Tap 5
   * - 0
     - 0
     - 65536
     - 0
     - 0
   * - 1
     - -21845
     - -32768
     - 65536
     - -10923
   * - 2
     - 32768
     - -65536
     - 32768
     - 0
   * - 3
     - -10923
     - 32768
     - -32768
     - 10923

With these values the Horner sum of the lanes interpolates between the samples
``x(t - 3N)`` and ``x(t - 4N)``. A ``mu`` of 0 gives ``x(t - 3N)``, and a
``mu`` near 1 moves towards ``x(t - 4N)``. The output is delayed by
``3 + mu`` samples from the newest sample.

Split products
--------------

The filters work on nibbles, so that one filter serves two antennas with
4-bit input. Filter ``p = 2a + pol`` (``a`` 0 to 15) takes for each component
a byte ``x`` and splits it into the high nibble ``xh = x[7:4]``, always
signed, and the low nibble ``xl = x[3:0]``:

* With 8-bit input ``x`` is the sample of AP ``p`` and ``xl`` is unsigned, so
  ``x = 16*xh + xl``.
* With 4-bit input the I byte is ``{I of antenna a + 16, I of antenna a}`` in
  polarization ``pol``, the Q byte is built the same way, and ``xl`` is
  signed. So ``xl`` is the sample of AP ``p`` and ``xh`` that of AP ``p + 32``.

Each tap product is split into a product of ``xh`` and one of ``xl``, and the
two are summed over the taps separately:

* ``H_r(t) = sum_{k=0..7} h[r][k] * xh(t - k*N)``
* ``L_r(t) = sum_{k=0..7} h[r][k] * xl(t - k*N)``

With 8-bit input the result is ``v_r(t) = sat_20( rnd_8( (H_r << 4) + L_r ) )``.
This is the formula of `Branch filters`_ exactly, so a model can use either
form.

With 4-bit input the low sum is the output of antenna ``a`` and the high sum
that of antenna ``a + 16``. Each is rounded to 1/16 of the 4-bit input step
and saturated at 64 input steps either way, an 11-bit value:

* ``u0_r(t) = sat_11( rnd_12( L_r(t) ) )`` for antenna ``a`` (half 0),
* ``u1_r(t) = sat_11( rnd_12( H_r(t) ) )`` for antenna ``a + 16`` (half 1).

Ties go towards plus infinity, as in ``rnd_s`` everywhere. Each half has its
own flag, the OR of the flags of its own antenna's eight samples. Taps that
hold a sample stamped before the epoch or start tick in force at ``t`` flag
both halves.

An output of one half saturates when any of its eight values (four branches, I
and Q) is clamped by ``sat_11``, and ``CNT_BF_SAT`` then increments by one. The
count is thus per AP and sample, up to 64 on one sample tick. A half whose flag
is set is not counted. ``CNT_BF_SAT`` does not count with 8-bit input, where a
clamp by ``sat_20`` is not counted either.

For the stop rule of `Starting and stopping`_, the outputs of sample tick ``t``
reach their stage with the coarse delay read of tick ``t``, the stage at which
``CNT_UNDERRUN`` counts. Their saturations therefore count if that read comes
before the stop cycle, even though the filters complete them after it.

The rounding to 1/16 step adds about ``1.1e-3`` step^2 of noise per complex
sample at the lane output (the four branches' rounding noise weighted by the
Horner sum and averaged over ``mu``). That is about 22 dB below the
quantization noise of the 4-bit input itself (1/6 step^2). It is small against
the float64 error of a coefficient set designed over 0.9 of Nyquist, which is
the set the accuracy targets are measured with. For a set designed for a much
narrower band it dominates. A least-squares set designed over ``0.5*pi``, with
a float64 error near -70 dB, gives a fixed-point error of -45.7 dB.

The fractional-delay error of a set is measured on a multitone, with tones of
equal power and random phase on every frequency bin inside the band, rounded
to input steps at 32 steps RMS per component (2.5 with 4-bit input). For each
of 16 values of ``mu``, ``(i + 1/2) / 16`` for ``i`` 0 to 15, the output is
compared with the same samples ideally delayed by ``3 + mu``. The error is the
in-band power of the difference summed over the 16 values, relative to the
in-band power of the ideally delayed samples summed the same way.

History window
--------------

Each AP keeps its last 32 filter results in a history window. Entry ``w[i]``
(``i`` 0 to 31) is the result for the sample ``i`` samples older than the
newest sample. An entry that belongs to a sample stamped before the epoch or
start tick in force is flagged.

An entry has 178 bits: a 22-bit field for each branch and component, and a
flag per half.

.. list-table:: Window entry
   :header-rows: 1

   * - Bits
     - Field
   * - ``[44r+21:44r]``
     - I of branch ``r``
   * - ``[44r+43:44r+22]``
     - Q of branch ``r``
   * - ``[176]``
     - flag of half 0
   * - ``[177]``
     - flag of half 1

With 8-bit input a field holds ``v_r`` sign-extended to 22 bits, and both flags
are the flag of the result. With 4-bit input a field holds ``u1_r`` in its bits
``[21:11]`` and ``u0_r`` in its bits ``[10:0]``. An entry flagged for the epoch
or start has both flags set.

Delay model and tables
======================

Per antenna-beam pair the active table holds a delay polynomial
``tau(u) = c0 + c1*u + c2*u^2`` in samples and a fringe phase
``phi(u) = p0 + p1*u`` in turns, where ``u`` counts samples from the table
time origin. Per AP it holds a complex calibration gain, for 64 APs.

.. list-table:: Table entry formats
   :header-rows: 1

   * - Field
     - Width
     - Format
     - Unit
   * - ``c0``
     - 32
     - signed
     - ``2^-16`` sample
   * - ``c1``
     - 32
     - signed
     - ``2^-40`` sample per sample
   * - ``c2``
     - 32
     - signed
     - ``2^-60`` sample per sample squared
   * - ``p0``
     - 32
     - unsigned
     - ``2^-32`` turn
   * - ``p1``
     - 32
     - signed
     - ``2^-46`` turn per sample
   * - gain I, Q
     - 16, 16
     - signed
     - ``2^-14``

Table memory map
----------------

The AXI4 slave addresses only the inactive bank. With 8-bit input pair
``q = 32a + b`` (antenna ``a`` 0 to 15, beam ``b`` 0 to 31) has four 64-bit
words at byte address ``32q``. With 4-bit input pair ``q = 16a + beta``
(antenna ``a`` 0 to 31, beam ``beta`` 0 to 15) has them at the same address.

.. list-table:: Table address map
   :header-rows: 1

   * - Address
     - Bits 31 to 0
     - Bits 63 to 32
   * - ``0x0000 + 32q``
     - ``c0``
     - ``c1``
   * - ``0x0008 + 32q``
     - ``c2``
     - ``p0``
   * - ``0x0010 + 32q``
     - ``p1``
     - reserved
   * - ``0x0018 + 32q``
     - reserved
     - reserved
   * - ``0x4000 + 8p``
     - gain of AP ``p`` (0 to 63), I in ``[15:0]``, Q in ``[31:16]``
     - reserved

Each pair is one lane pair in one context. With 8-bit input pair ``(a, b)`` is lane pair ``(a, b mod 4)`` in context
``b div 4``. With 4-bit input pair ``(a, beta)`` is lane pair
``(a mod 16, (beta mod 2) + 2*(a div 16))`` in context ``beta div 2``. The
banks hold the pairs by lane context and the decoder maps each access with the
width in force, so a table written with the other width must be written again
before it is used.
Gains are held by AP. The gains of APs 32 to 63 (``0x4100`` to ``0x41F8``) are
used with 4-bit input only and are kept, readable and writable, with 8-bit
input.

Reserved fields read as zero and ignore writes. An address at or above
``0x4200`` answers DECERR. The slave takes INCR and FIXED bursts of any
length with ``size`` 3 (8 bytes), several IDs, and reads and writes at once.
A write with a ``wstrb`` other than all ones, or a burst with another
``size``, answers SLVERR and writes nothing. A write while a table switch is
pending answers SLVERR and writes nothing, because the inactive bank is the one
armed to become active. Reads are always answered OKAY from the inactive bank.
Responses for one ID come in order. Every beat of a burst gets its own error
decision, and a write burst's response is the worst of its beats.

Table switches
--------------

After a core reset there is no valid table, and every lane contributes zero.
Software writes the inactive bank, writes the switch tick to ``SWITCH`` and
writes ``SWITCH_ARM``. Let ``B0`` be the first block boundary at or after the
switch tick. The switch lands at ``B0`` if the arm was written while
``TB <= B0 - 64*N' - 64``, where ``N'`` belongs to the block before ``B0``
and ``TB`` is its value in the cycle of the arm's ``aw`` and ``w`` handshake.
Otherwise it lands at the first later block boundary ``B`` for which the arm
was written while ``TB <= B - 64*N' - 64``, and ``IRQ_STATUS.SWITCH_LATE`` is
set. From the block at which it lands, the new bank is active and valid. The
switch stops being pending (``STATUS.SWITCH_PENDING``) before the block at
which it lands, once the engine has started evaluating that block. From then
on the AXI4 slave addresses the other bank. An arm while a switch is pending is
refused with SLVERR and the pending switch stays.

A timebase load leaves a pending switch pending, and the rule above then
compares the switch tick and the ``TB`` of the arm, as plain numbers, with the
blocks of the new timebase. After a load backwards the switch therefore waits
for the new timebase to reach them. After a load forward past the switch tick
it lands at the first block that the engine evaluates on the new timebase,
with ``SWITCH_LATE`` set.

Table time
----------

The table time origin ``T_REF`` of a block ``B`` is the latest of the block
at which the active bank landed, the last epoch and the start tick, at or
before ``B``. A late switch is therefore rebased to the block where it landed.
A switch that lands before the start tick makes its bank active from that
block, and the start tick then rebases it. Let ``kB = (B - T_REF) / (64N)`` count blocks from the origin.
The delay state in units of ``2^-48`` sample and the phase state in units of
``2^-40`` turn are, with every product taken exactly,

* ``tau(k) = (c0 << 32) + k*(c1 << 14) + k^2 * c2``, modulo ``2^64``,
* ``delta(k) = (c1 << 14) + (2k + 1) * c2``, modulo ``2^64``,
* ``phi(k) = (p0 << 8) + k*p1``, modulo ``2^40``.

These equal ``tau`` and ``phi`` at ``u = 64k``. The engine computes them by
exact forward differences, ``tau(k+1) = tau(k) + delta(k)``,
``delta(k+1) = delta(k) + 2*c2`` and ``phi(k+1) = phi(k) + p1``, and takes the
first value it needs for a pair from the closed form, at ``k = 0`` or
``k = 1``.

Engine schedule and valid tables
--------------------------------

During block ``B'`` the engine evaluates, one pair per cycle, the pairs of the
next block ``B`` in the order ``q = 64j + 4a + s`` (context first, then
antenna, then slot). It evaluates the first ``64N'`` of the ``64N`` pairs of
``B``. A pair of block ``B`` has a valid table when a bank is active for ``B``
and the pair was evaluated. Pairs are skipped only at an epoch that raises
``N``. The first block at the start tick skips none, because the block before
it is taken in the same mode, unless the start tick is also an epoch that
raises ``N``, where pairs are skipped as at any such epoch. For example,
from mode 0 to mode 3 only context 0 (beams 0 to 3) is valid in the first new
block, and beams 4 to 31 contribute zero with count zero in that block. A
pair skipped in block ``B`` starts in the next block from the closed form at
``k = 1``.

Values sent to the lanes
------------------------

For each valid pair of block ``B`` the engine sends:

* the start offset ``k0 = sat_8(tau >>> 48)`` and the start residue
  ``r0 = tau[47:16]`` (32 bits, unsigned),
* the decrement ``w = (-delta) >>> 22``, wrapped to 32 bits (signed),
* the phase ``theta = phi[39:16]`` (24 bits),
* the weights ``WX`` and ``WY`` from the phasor unit.

Phasor
======

The phasor unit turns ``theta`` into an 18-bit cosine and sine with a
16-stage CORDIC in rotation mode, exactly as follows.

1. Quadrant ``qd = theta[23:22]``, and ``z0 = theta[21:0]`` as a positive
   26-bit value (units of ``2^-24`` turn, ``0 <= z0 < 2^22``).
2. ``x0 = 159188`` (``round(2^18 / A)`` with ``A`` the CORDIC gain of 16
   iterations, 1.6467602578...), ``y0 = 0``. ``x`` and ``y`` are 22-bit
   signed.
3. For ``i = 0`` to 15: ``d = +1`` if ``z_i >= 0``, else ``-1``;
   ``x_{i+1} = x_i - d*(y_i >>> i)``, ``y_{i+1} = y_i + d*(x_i >>> i)``,
   ``z_{i+1} = z_i - d*ATAN[i]``, with
   ``ATAN[i] = round(2^24 * atan(2^-i) / (2*pi))``.
4. By quadrant, ``(c, s)`` is ``(x, y)``, ``(-y, x)``, ``(-x, -y)`` or
   ``(y, -x)`` for ``qd`` 0 to 3, with ``x = x_16`` and ``y = y_16``.
5. ``cos = sat_18(rnd_2(c))`` and ``sin = sat_18(rnd_2(s))``, scaled by
   ``2^-16``.

.. list-table:: ``ATAN[i]`` for i = 0 to 15
   :header-rows: 0

   * - 2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
       10430, 5215, 2608, 1304, 652, 326, 163, 81

The weight of AP ``p`` for the pair is the phasor times its gain ``(gr, gi)``:

* ``Wr = sat_18( rnd_14( cos*gr - sin*gi ) )``
* ``Wi = sat_18( rnd_14( cos*gi + sin*gr ) )``

``WX`` uses the gain of AP ``2a`` and ``WY`` that of AP ``2a + 1``, where ``a``
is the antenna that the lane pair serves. With 4-bit input the lane pairs of
slots 2 and 3 therefore take the gains of antenna ``a + 16``, APs ``2a + 32``
and ``2a + 33``. Weights are scaled by ``2^-16``.

Beam lanes
==========

Lane pair ``(a, s)`` serves antenna ``a`` and slot ``s`` for both
polarizations. At tick ``t`` it handles context ``j = t mod N``, beam
``b = 4j + s``, and the sample ``n`` stamped ``t - j``. With 4-bit input it
serves antenna ``a + 16*(s div 2)`` and beam ``beta = 2j + (s mod 2)``, and its
half of the window entry is half ``s div 2``. Let ``B`` be the start
of the block containing ``t`` and ``mb = (t - j - B) / N`` the sample within
the block (0 to 63).

Modulo-1 counter
----------------

Each context runs the decrementing modulo-1 counter of the reference thesis
(section 3.2). The counter is the 40-bit value ``C`` whose upper 8 bits are the
signed integer offset and whose lower 32 bits are the residue. At the first
sample of the block it loads ``C = {k0, r0}``. On each later sample of the
block it steps ``C <- C - w`` modulo ``2^40``, so ``C(mb) = {k0, r0} - mb*w``.
A borrow out of the residue steps the offset down and a carry steps it up. The
offset is ``k = C[39:32]`` (signed) and ``mu = C[31:16]`` (16-bit unsigned,
scaled by ``2^-16``).

Contribution
------------

The lane pair contributes for the sample only when the pair has a valid table
for ``B``, ``-15 <= k <= 15``, and the window entry ``w[16 + k]`` of its
antenna is not flagged. A pair with a valid table and ``k`` outside that range
is clamped. ``CNT_CLAMP`` then increments and ``IRQ_STATUS.CLAMP`` is set, once
per lane pair and cycle. The flag is the same for both polarizations. With
4-bit input the flag is that of the lane pair's half. A lane pair that does not
contribute adds zero to both sums and is not counted.

For the stop rule of `Starting and stopping`_, the clamps of tick ``t`` reach
their stage when the lane pairs check the offset of tick ``t``, which comes
before the row of tick ``t`` reaches the aligner. They count if that check
comes before the stop cycle. The check of tick ``t`` is made in the cycle in
which ``TB`` reads ``t + LANE_LAG``, where ``LANE_LAG`` is the design's
pipeline constant from a tick to its lanes (15 cycles in this release, of
which the coarse delay read of tick ``t`` takes the first 6).

For each polarization the lane reads the entry ``w[16 + k]`` of AP
``p = 2a + pol``. With 8-bit input ``v_r`` is the field of branch ``r``. With
4-bit input the lane takes its half and expands it to 20 bits, as
``v_r = u0_r * 256`` in slots 0 and 1 and ``v_r = u1_r * 256`` in slots 2 and
3. At that scale a 4-bit sample counts as the high nibble of an 8-bit sample
(4-bit ``x`` as 8-bit ``16x``), so Horner, weights, gains and tail scales mean
the same with either width. The lane then evaluates Horner in ``mu``, for I and
Q separately:

* ``a3 = v3``
* ``a2 = sat_20( v2 + rnd_16(a3 * mu) )``
* ``a1 = sat_20( v1 + rnd_16(a2 * mu) )``
* ``y = sat_20( v0 + rnd_16(a1 * mu) )``

and applies the weight ``W`` of its polarization:

* ``zr = sat_16( rnd_17( yr*Wr - yi*Wi ) )``
* ``zi = sat_16( rnd_17( yr*Wi + yi*Wr ) )``

The lane output is scaled so that one unit of input with unit gain gives 128,
and one step of 4-bit input gives 2048.
Centre entry 16 and the default coefficients give every beam a fixed delay of
19 samples plus its coarse delay and ``tau``.

Adder trees and rows
====================

For each slot ``s`` and polarization, the row sum at tick ``t`` is the sum of
the 16 lane pairs' contributions, a 24-bit two's-complement value, and the
count ``cnt_s(t)`` is the number of contributing lane pairs (0 to 16). With
4-bit input slots 0 and 1 sum antennas 0 to 15 and slots 2 and 3 antennas 16 to
31. Because every contribution fits 16 bits and a slot sums at most 16 lane
pairs per chip, and so 256 over a chain, no sum in the design can overflow. Every sum is a plain modular 24-bit addition.

Frame ``f`` carries, per beam ``b``, the count sum ``CS_b``, which is the sum
of ``cnt_s(t)`` over the ticks ``t`` of the frame with ``4*(t mod N) + s = b``.
It is at most ``64 * 256`` over a chain and is carried in 15 bits. Beams
``4N`` and above have count sum 0.

Frame ``f`` has the input-missing flag when any coarse delay read on a sample
tick of the frame returned a missing sample, in either half.

Reduction aligner
=================

The aligner emits one row every cycle, a fixed hold ``H = 256 * P`` cycles
after the row left the adder trees, where ``P`` is the chain position
(``CTRL.POSITION``, 0 to 15). In the head and single roles ``P`` must be 0 and
rows pass straight through. In the middle and tail roles local rows wait in
the skew buffer.

Upstream frames are committed into a six-frame upstream buffer by the link
receiver. The readout of local frame ``f`` starts in the cycle in which ``TB``
reads ``f + H + READOUT_LAG``, two cycles before the frame's first row leaves
the aligner. The aligner then examines the oldest committed upstream frame. A
frame committed in the first cycle of the readout or later is not seen by
that readout.

.. list-table:: Matching at readout
   :header-rows: 1

   * - Oldest committed upstream frame
     - Outcome
     - Counter
   * - stamped earlier than ``f``
     - discarded as stale, the next one is examined
     - ``CNT_UP_STALE``
   * - stamped later than ``f + 384``
     - discarded, the next one is examined
     - ``CNT_UP_STALE``
   * - stamped ``f``, same mode and input width
     - added to frame ``f``
     - ``CNT_UP_MATCH``
   * - stamped ``f``, other mode or other input width
     - discarded, ``f`` goes out local-only with the upstream-missing flag
     - ``CNT_UP_MODE``, ``CNT_UP_MISSING``
   * - stamped ``f + 64`` to ``f + 384``, or none
     - kept, ``f`` goes out local-only with the upstream-missing flag
     - ``CNT_UP_MISSING``

Committed frames form a queue in commit order, and only its head is examined.
In every cycle other than a readout start, a head stamped earlier than the next
readout's frame, or later than it by more than 384 ticks, is discarded and
counted, one per cycle, so the discards of the table above are made ahead of
the readout. Upstream frames of a run that arrive before its first readout
belong to the run, so until the first readout of a run the next readout's
frame is the run's first frame ``T_START``. For example, a tail at position 4
that is sent ten frames stamped ``T_START`` to ``T_START + 576`` in one burst,
about 1,000 cycles before its first readout, keeps the first six, counts the
other four in ``CNT_UP_FULL`` and adds the one stamped ``T_START`` at that
readout. A matched frame's slot is freed at the end of the last cycle of its
readout. A slot freed by a discard, a failed verdict or the end of a
readout can be taken by a first column from the next cycle. A slot
is allocated at a frame's first column, and a frame that finds no free slot is
dropped whole (``CNT_UP_FULL``) and its verdict ignored. A verdict commits only
the frame with its sequence number. A core reset frees every slot. The
reasons for these rules, and the model checks behind them, are in the
aligner protocol document (Reduction aligner matching protocol, section Rules
for the specification).

When frames are added, each row's sums are added modulo ``2^24``, the count sums
are added, the flags are ORed and the number of chips summed is the upstream's
plus one. A local-only frame has chips summed 1. The far-future rule stops a
frame stamped by a wrong timebase from blocking the buffer until time catches
up, so a bad upstream frame costs only its own contribution.
``STATUS.UP_STALE`` is set while at least 8 of the last 16 readouts discarded a
stale frame, which points to a wrong position setting.

Link
====

Lane words
----------

A column is 512 bits sent in one link cycle, lane ``l`` carrying bits
``[128l+127:128l]``. Each lane word has a control bit. A lane word with control
bit 1 is decoded as below. A control word that matches neither form is treated
as a data word.

.. list-table:: Control words
   :header-rows: 1

   * - Word
     - Bits
   * - IDLE
     - ``[7:0] = 0x07``, all other bits 0
   * - ALIGN
     - ``[7:0] = 0x78``, ``[15:8]`` lane index, ``[23:16]`` sequence number,
       ``[31:24]`` the sequence number inverted, all other bits 0

An ALIGN column carries the same sequence number on all four lanes. The
transmitter increments the sequence number, modulo 256, for every ALIGN
column it sends.

Frames
------

A frame is one ALIGN column and 50 data columns: the header, 48 payload columns
and the trailer.

.. list-table:: Header column
   :header-rows: 1

   * - Bits
     - Field
   * - ``[63:0]``
     - frame timestamp ``f``
   * - ``[65:64]``
     - mode code
   * - ``[70:66]``
     - chips summed (1 to 16)
   * - ``[71]``
     - upstream missing
   * - ``[72]``
     - input missing
   * - ``[76:73]``
     - position of the sending chip
   * - ``[77]``
     - input width (0 for 8-bit, 1 for 4-bit)
   * - ``[511:78]``
     - zero

Row ``r`` of the frame (tick ``f + r``) holds, for element ``e = 2s + pol``,
the I sum in ``[48e+23:48e]`` and the Q sum in ``[48e+47:48e+24]`` of its 384
bits. Rows ``4g`` to ``4g + 3`` are packed into payload columns ``3g`` to
``3g + 2``. Row ``4g + i`` takes bits ``[384i+383:384i]`` of the 1536-bit
group, and payload column ``3g + c`` is bits ``[512c+511:512c]`` of the group.

The trailer holds the count sum of beam ``b`` in ``[15b+14:15b]`` (``b`` 0 to
31) and the CRC in ``[511:480]``. The CRC is the standard CRC-32 (as
``zlib.crc32`` computes it) over the bytes of the header, the 48 payload
columns and the first 60 bytes of the trailer, each column sent as its bytes
0 to 63, byte ``k`` being bits ``[8k+7:8k]``. The CRC value is placed with its
least significant byte in bits ``[487:480]``.

Transmitter
-----------

The transmitter sends frames in the head and middle roles only. In the other
roles it sends IDLE and ALIGN columns.

Aligner rows go through a 4-to-3 gearbox into a clock-crossing FIFO of 128
columns, and the trailer with the frame's count sums follows the 48 payload
columns. The header fields cross in a small descriptor FIFO that is written at
the frame's last row. On the transmit side a frame is copied into a local store
of 64 columns, and it starts only when its descriptor and all 49 of its columns
are there. It is then sent back to back: the ALIGN column, the header, the
payload and the trailer with the CRC. So a frame once started always goes out
whole, even when the core is reset in the middle of it. The time from a frame's
last row at the aligner to its ALIGN column on the lanes is about 30 ns.

When it has no frame to send, the transmitter sends IDLE columns, and an ALIGN
column when 64 link cycles have passed since the last ALIGN column. Each frame
also starts with an ALIGN column, so ALIGN columns are never more than 64 link
cycles apart. After a link transmit reset the lanes carry IDLE columns from the
first cycle, and the first ALIGN column follows within five link cycles with
sequence number 0.

The transmitter takes room in the crossing FIFO for a frame at the frame's
second row. A frame that finds no room then, or whose writing is cut by a reset
of the link transmit domain, is dropped whole and counted once in
``CNT_TX_DROP`` (``TX_DROP``), a few core cycles after its last row. A frame
that the aligner does not complete (a core reset or a stop in the middle of
it) is neither sent nor counted. Nothing pushes back on the aligner. At one
frame every 69.44 link cycles the FIFO never fills in any mode.

Receiver
--------

Each lane decodes its words and writes every non-IDLE word into a lane FIFO of
128 words, so a PCS that inserts or deletes idles does not disturb alignment.
An ALIGN word counts only on the lane its index names. A word that fails the
ALIGN form (inverted sequence number, lane index or zero bits) is a data word.
While aligned, the receiver pops at most one word per lane per link cycle.

While searching, the receiver removes words by skipping. A skip drops the
lane's head and every data word behind it up to the next ALIGN word in its
lane FIFO, or every word the FIFO holds when it holds no further ALIGN word,
all in one link cycle. A word written in the cycle of the skip is kept. In the two
link cycles after a skip the lane shows no head while its head refills, and
the search treats it as an empty lane.

Every lane whose head is a data word skips on its own, and no ALIGN head is
removed in that cycle. When no head is a data word but a lane FIFO is empty,
nothing is removed. When all four heads are ALIGN and their sequence numbers
are equal, the receiver is aligned and takes that column. Otherwise every lane
that is behind skips, lane ``l`` being behind when another lane ``m`` has
``(seq[m] - seq[l]) mod 256`` from 1 to 127. All heads are compared before any
lane skips. Heads exactly 128 apart therefore hold until a lane FIFO
overflows. For example, when lane 2 loses the ALIGN word of frame ``n`` and
the other lanes hold ALIGN ``n``, lane 2 skips the data of frame ``n`` as it
arrives. Once its ALIGN ``n + 1`` is at the head, the other lanes skip straight
to their own ALIGN ``n + 1``, or drop the rest of frame ``n`` as it arrives
when they do not hold it yet.

While aligned, a column is taken when all four lane FIFOs hold a word. The data
column after an ALIGN column is a frame header, and the 50th data column after
it is the trailer. A frame takes the sequence number of its ALIGN column.
Sequence numbers of successive ALIGN columns are not compared, so a
transmitter reset costs nothing. An ALIGN column with equal sequence numbers
inside a frame releases that frame (``CNT_RX_CRC``). A column in which some but
not all heads are ALIGN, a column whose sequence numbers differ, or a data
column outside a frame is an alignment loss (``CNT_RX_ALIGN``, ``RX_ALIGN``).
On a loss the frame in progress is released and the receiver searches again,
starting on the same column, which is not popped.

A word that arrives at a lane FIFO holding 128 words after that cycle's pop is
an overflow. All four lane FIFOs are then flushed, the arriving word included,
and ``CNT_RX_LANE_OVF`` counts one. While aligned, an overflow is also an
alignment loss. Flushing every lane, not only the one that overflowed, keeps a
stale ALIGN word of a quiet lane from being matched with fresh ones later. For
the same reason a lane that writes no word for 256 link cycles has its FIFO
flushed. That flush is not counted and is not by itself an alignment loss.

A single corrupted, dropped, inserted or repeated word on one lane costs at
most the frame it hit, with lane skew up to 32 link cycles, and the receiver is
aligned again within 400 link cycles after the last fault. After such a fault,
the verdict of every later frame reaches the core at most ``RX_FAULT_LAG``
link cycles later than it would without the fault. The search and these rules
were model-checked, as the link receiver search document describes
(Link receiver lane alignment, section Rules for the specification).

A frame is committed to the upstream buffer only if its ALIGN column and all
its data columns were taken while aligned, its CRC is right and its header is
valid: reserved bits zero, chips summed 1 to 15, and the sender's position one
less than this chip's. Every frame whose header reached the core ends with a
verdict, commit or release. A released frame's space is freed. A CRC or header
error is counted in ``CNT_RX_CRC`` (``RX_CRC``), and a frame cut by an
alignment loss only in ``CNT_RX_ALIGN``. A frame that finds the upstream buffer
full is dropped and counted (``CNT_UP_FULL``). When the receive crossing FIFO
is full the receiver stops taking columns and the lane FIFOs hold the words,
so a long stop ends in an overflow.

Receive events reach the core through gray-coded counters, so events in
consecutive link cycles are all counted. Events are not counted while the
receive domain is in reset or in the first five core cycles after a core reset.
``STATUS.RX_ALIGNED`` is the search state, two core cycles late. The receiver
works in the middle and tail roles. In the single and head roles it ignores the
lanes, holds its lane FIFOs empty and shows ``STATUS.RX_ALIGNED`` as 0.

Tail output
===========

Rows from the aligner are scaled per beam and polarization. Register
``TAIL_SCALE[2b + pol]`` holds the multiplier ``M`` (16-bit unsigned, bits
``[15:0]``) and the shift ``R`` (0 to 31, bits ``[20:16]``), staged at epochs.
For each 24-bit sum ``S`` (I and Q separately) the output is

``o = sat_8( rnd_R(S * M) )``, with ``rnd_0(x) = x``.

An output sample saturates when its I or its Q saturates, and the saturation
counter ``SAT_CNT[2b + pol]`` then increments by one. Scaling and saturation
counting happen in the single and tail roles only.

With 4-bit input the tail first adds the two halves of each beam. For beam
``beta = 2j + s'`` and each polarization, the 24-bit sums ``S'`` of slot ``s'``
and ``S''`` of slot ``s' + 2`` give the 25-bit sum ``S = S' + S''`` (both
sign-extended), for I and Q separately, and

``o = sat_8( rnd_R(S * M) )``

with ``M`` and ``R`` from ``TAIL_SCALE[2*beta + pol]``. A saturated sample
increments ``SAT_CNT[2*beta + pol]``. A row thus gives 4 output samples, and
``TAIL_SCALE`` and ``SAT_CNT`` 32 to 63 are not used.

For the stop rule of `Starting and stopping`_, a row reaches the tail scaling
stage in the cycle in which it leaves the aligner. Its saturations therefore
count if it left the aligner before the stop cycle, as those of every row of
an emitted frame do, even though the tail completes them after it.

Each frame becomes one beam packet of 18 beats: two header beats and 16
payload beats. With 4-bit input a packet has 10 beats: two header beats and 8
payload beats. Packets are sent in the single and tail roles only.

.. list-table:: Packet header beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - ``[31:0]``
     - magic ``0x4E475042``
   * - ``[39:32]``
     - version 1
   * - ``[41:40]``
     - mode code
   * - ``[42]``
     - input width (0 for 8-bit, 1 for 4-bit)
   * - ``[47:43]``
     - zero
   * - ``[52:48]``
     - chips summed
   * - ``[55:53]``
     - zero
   * - ``[56]``
     - upstream missing
   * - ``[57]``
     - input missing
   * - ``[63:58]``
     - zero
   * - ``[67:64]``
     - chain position of the emitting chip
   * - ``[127:68]``
     - zero
   * - ``[191:128]``
     - frame timestamp ``f``
   * - ``[511:192]``
     - zero

Header beat 1 holds the count sum of beam ``b`` in ``[16b+14:16b]``, with bit
``16b+15`` zero. Payload beat ``k`` holds rows ``4k`` to ``4k + 3``. Row
``4k + i`` takes bits ``[128i+127:128i]``, in which element ``e = 2s + pol``
has the 8-bit I in ``[16e+7:16e]`` and Q in ``[16e+15:16e+8]``. ``o_out_tlast``
is high on beat 17.

With 4-bit input header beat 1 holds the 16-bit count sum of beam ``beta`` in
``[16*beta+15:16*beta]`` (``beta`` 0 to 15), which is
``CS_(4j+s') + CS_(4j+s'+2)`` for ``beta = 2j + s'``, and bits ``[511:256]``
are zero. Payload beat ``k`` (0 to 7) holds rows ``8k`` to ``8k + 7``. Row
``8k + i`` takes bits ``[64i+63:64i]``, in which element ``e = 2s' + pol`` has
the 8-bit I in ``[16e+7:16e]`` and Q in ``[16e+15:16e+8]``. So the I of row
``8k + i``, element ``e``, is byte ``8i + 2e`` of the beat and its Q the byte
after it. ``o_out_tlast`` is high on beat 9.

The output FIFO holds four packets of either width. The packet of frame ``f``
is written only if the whole packet fits in the cycle in which ``TB`` reads
``f + H + PKT_FIT_LAG``, five cycles after its first row leaves the aligner. A
packet holds its place until its last beat is accepted, and a place freed in a
cycle can be taken from the next one. For example, with ``H = 0`` and the
FIFO full, the packet of frame ``f`` is written if the last beat of the oldest
packet is accepted at ``TB = f + 41`` or earlier, and dropped if it is
accepted from ``TB = f + 42`` on. With the MAC ready, the packets in the FIFO
go out back to back. A packet that does not fit is dropped whole,
``CNT_PKT_DROP`` increments and ``IRQ_STATUS.PKT_DROP`` is set. The beamformer
never waits for the MAC. ``CNT_PKT_SENT`` counts packets whose last beat was
accepted.

With the MAC ready and the FIFO empty, the first beat of the packet for frame
``f`` is presented a constant number of cycles after ``TB`` reaches ``f``, plus
``H``. That constant is ``OUT_LATENCY`` in `Constants`_, the same for both
input widths.

Registers
=========

The AXI4-Lite slave has 32-bit registers at word-aligned byte addresses.
A read or write of an unmapped address answers SLVERR. A write to a read-only
register answers SLVERR and changes nothing. ``wstrb`` is ignored, and a write
replaces the whole register. Reserved bits read as zero. Counters are 32 bits,
wrap at ``2^32`` and are cleared by a core reset only. The input counters,
``POWER`` and ``FLAGCNT`` count while the timebase runs and ``ENABLE`` is 1.
The other counters count events of ticks at or after the start tick. The software header ``sw/ngp_regs.h`` defines every address
and field below. The registers that only 4-bit input uses (``COARSE_DELAY``
and ``FLAGCNT`` 16 to 31, ``POWER`` 32 to 63 and ``CNT_BF_SAT``) are mapped
with either width.

.. list-table:: Register map
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x4E475042``
     - block identifier
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``0x00010002``
     - major in ``[31:16]``, minor in ``[15:0]``
   * - ``0x008``
     - ``CTRL``
     - RW
     - 0
     - ``[0]`` ENABLE, ``[3:2]`` ROLE (0 single, 1 head, 2 middle, 3 tail),
       ``[11:8]`` POSITION, ``[12]`` WIDTH (0 8-bit input, 1 4-bit input)
   * - ``0x00C``
     - ``STATUS``
     - RO
     - 0
     - ``[0]`` TB_RUNNING, ``[1]`` RUNNING, ``[2]`` TB_ARMED, ``[3]``
       EPOCH_PENDING, ``[4]`` SWITCH_PENDING, ``[5]`` ACTIVE_BANK, ``[6]``
       TABLE_VALID, ``[7]`` RX_ALIGNED, ``[8]`` UP_STALE, ``[9]`` RX_IN_RESET,
       ``[10]`` TX_IN_RESET
   * - ``0x010``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - sticky event bits, see `Interrupts`_
   * - ``0x014``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - ``0x018``
     - ``TB_LOAD_LO``
     - RW
     - 0
     - load value ``[31:0]``
   * - ``0x01C``
     - ``TB_LOAD_HI``
     - RW
     - 0
     - load value ``[63:32]``
   * - ``0x020``
     - ``TB_ARM``
     - RW
     - 0
     - ``[0]`` write 1 to arm the load, reads 1 while armed; writing 0
       disarms
   * - ``0x024``
     - ``TB_LO``
     - RO
     - 0
     - ``TB[31:0]``; reading it captures ``TB[63:32]`` into ``TB_HI``
   * - ``0x028``
     - ``TB_HI``
     - RO
     - 0
     - ``TB[63:32]`` as captured by the last ``TB_LO`` read
   * - ``0x030``
     - ``EPOCH_LO``
     - RW, staged
     - 0
     - epoch tick ``[31:0]``
   * - ``0x034``
     - ``EPOCH_HI``
     - RW, staged
     - 0
     - epoch tick ``[63:32]``
   * - ``0x038``
     - ``EPOCH_ARM``
     - WO
     - 
     - write 1 to arm, see `Epochs and staged settings`_; reads 0
   * - ``0x040``
     - ``MODE``
     - RW, staged
     - 0
     - ``[1:0]`` mode code (shadow)
   * - ``0x044``
     - ``MODE_ACTIVE``
     - RO
     - 0
     - ``[1:0]`` active mode code
   * - ``0x048``
     - ``PWR_SAMPLES``
     - RW
     - 1024
     - ``[16:0]`` beats per power integration, 1 to 65536 (0 acts as 1)
   * - ``0x050``
     - ``SWITCH_LO``
     - RW
     - 0
     - table switch tick ``[31:0]``
   * - ``0x054``
     - ``SWITCH_HI``
     - RW
     - 0
     - table switch tick ``[63:32]``
   * - ``0x058``
     - ``SWITCH_ARM``
     - WO
     - 
     - write 1 to arm a table switch; reads 0
   * - ``0x060``
     - ``PROBE_SEL``
     - RW
     - 0
     - ``[3:0]`` antenna, ``[5:4]`` slot
   * - ``0x064``
     - ``PROBE_TICK_LO``
     - RW
     - 0
     - probe tick ``[31:0]``
   * - ``0x068``
     - ``PROBE_TICK_HI``
     - RW
     - 0
     - probe tick ``[63:32]``
   * - ``0x06C``
     - ``PROBE_ARM``
     - WO
     - 
     - write 1 to arm the probe; reads 0
   * - ``0x070``
     - ``PROBE_STATE``
     - RO
     - 0
     - ``[7:0]`` offset ``k``, ``[8]`` table valid, ``[9]`` clamped, ``[12:10]``
       context, ``[30]`` armed, ``[31]`` done
   * - ``0x074``
     - ``PROBE_MU``
     - RO
     - 0
     - ``[15:0]`` ``mu``
   * - ``0x078``
     - ``PROBE_WX_I``
     - RO
     - 0
     - ``[17:0]`` ``WX`` real part, sign-extended
   * - ``0x07C``
     - ``PROBE_WX_Q``
     - RO
     - 0
     - ``[17:0]`` ``WX`` imaginary part, sign-extended
   * - ``0x080``
     - ``PROBE_WY_I``
     - RO
     - 0
     - ``WY`` real part
   * - ``0x084``
     - ``PROBE_WY_Q``
     - RO
     - 0
     - ``WY`` imaginary part
   * - ``0x100`` to ``0x144``
     - counters
     - RO
     - 0
     - see `Counters`_
   * - ``0x200 + 4p``
     - ``POWER[p]``
     - RO
     - 0
     - last completed power sum of AP ``p`` (saturating at ``2^32 - 1``), ``p``
       0 to 31
   * - ``0x280 + 4a``
     - ``FLAGCNT[a]``
     - RO
     - 0
     - flagged written beats of antenna ``a`` (0 to 31)
   * - ``0x300 + 4a``
     - ``COARSE_DELAY[a]``
     - RW, staged
     - 0
     - ``[7:0]`` coarse delay of antenna ``a`` (0 to 31) in samples
   * - ``0x400 + 4i``
     - ``FARROW[i]``
     - RW, staged
     - reset set
     - ``[17:0]`` ``h[i/8][i mod 8]``; reads return it sign-extended
   * - ``0x500 + 4i``
     - ``TAIL_SCALE[i]``
     - RW, staged
     - ``0x00070001``
     - ``i = 2b + pol`` (``2*beta + pol`` with 4-bit input), ``[15:0]``
       multiplier, ``[20:16]`` shift
   * - ``0x600 + 4i``
     - ``SAT_CNT[i]``
     - RO
     - 0
     - saturated output samples of beam ``b``, polarization ``pol``
       (``i = 2b + pol``, or ``2*beta + pol`` with 4-bit input)
   * - ``0x700 + 4(p - 32)``
     - ``POWER[p]``
     - RO
     - 0
     - power sum of AP ``p``, ``p`` 32 to 63
   * - ``0x800``
     - ``SK_CTRL``
     - RW, staged
     - ``0x00000A00``
     - ``[0]`` ENABLE, ``[12:8]`` ``m``, 8 to 16; a write with another
       ``m`` is refused with SLVERR
   * - ``0x804``
     - ``SK_CTRL_ACTIVE``
     - RO
     - ``0x00000A00``
     - ``SK_CTRL`` in force
   * - ``0x808``
     - ``SK_R_LOW``
     - RW
     - 0
     - ``[17:0]`` low bound on ``R``, 16 fractional bits
   * - ``0x80C``
     - ``SK_R_HIGH``
     - RW
     - ``0x3FFFF``
     - ``[17:0]`` high bound on ``R``, 16 fractional bits
   * - ``0x810``
     - ``SK_FLOOR``
     - RW
     - 1
     - ``[15:0]`` mean power floor in input steps squared
   * - ``0x814``
     - ``SK_FLAGGED``
     - RO
     - 0
     - bit ``a`` set while antenna ``a`` (0 to 31) is flagged
   * - ``0x818``
     - ``SK_CAP_SEL``
     - RW
     - 0
     - ``[5:0]`` AP of the capture
   * - ``0x81C``
     - ``SK_CAP_TICK_LO``
     - RW
     - 0
     - earliest first tick of the captured block ``[31:0]``
   * - ``0x820``
     - ``SK_CAP_TICK_HI``
     - RW
     - 0
     - ``[63:32]``
   * - ``0x824``
     - ``SK_CAP_ARM``
     - WO
     - 
     - write 1 to arm the capture; reads 0
   * - ``0x828``
     - ``SK_CAP_STATE``
     - RO
     - 0
     - ``[0]`` tested, ``[1]`` low, ``[2]`` high, ``[3]`` floor, ``[30]``
       armed, ``[31]`` done
   * - ``0x82C``
     - ``SK_CAP_S1``
     - RO
     - 0
     - ``S1`` of the captured block
   * - ``0x830``
     - ``SK_CAP_S2_LO``
     - RO
     - 0
     - ``S2[31:0]``
   * - ``0x834``
     - ``SK_CAP_S2_HI``
     - RO
     - 0
     - ``[14:0]`` ``S2[46:32]``
   * - ``0x838``
     - ``SK_CAP_BLOCK_LO``
     - RO
     - 0
     - first tick of the captured block ``[31:0]``
   * - ``0x83C``
     - ``SK_CAP_BLOCK_HI``
     - RO
     - 0
     - ``[63:32]``
   * - ``0x880 + 4a``
     - ``SK_CNT[a]``
     - RO
     - 0
     - tested blocks in which antenna ``a`` (0 to 31) was out of band

Staged registers read back their shadow value. ``FARROW`` writes take bits
``[17:0]`` and ignore the rest.

``STATUS.RUNNING`` reads 1 while ``CTRL.ENABLE`` and ``STATUS.TB_RUNNING`` are
both set, from the first cycle in which both hold, well before ``T_START``. It
reads 0 in the stop cycle of a timebase load while running, the cycle after
the load. A read shows the state of the cycle of its ``ar`` handshake.

A ``PWR_SAMPLES`` write applies to the integration in progress from the beat
accepted four cycles before the write's ``aw`` and ``w`` handshake. That
integration completes at the first written beat from there on that brings its
count to the new value or past it.

Counters
--------

.. list-table:: Counters
   :header-rows: 1

   * - Address
     - Name
     - Counts
   * - ``0x100``
     - ``CNT_IN_LATE``
     - late input beats
   * - ``0x104``
     - ``CNT_IN_EARLY``
     - early input beats
   * - ``0x108``
     - ``CNT_IN_TS``
     - beats dropped for a bad timestamp or an epoch straddle
   * - ``0x10C``
     - ``CNT_UNDERRUN``
     - missing samples, per antenna and sample
   * - ``0x110``
     - ``CNT_CLAMP``
     - clamped offsets, per lane pair and cycle
   * - ``0x114``
     - ``CNT_RX_CRC``
     - frames with a CRC or header error
   * - ``0x118``
     - ``CNT_RX_ALIGN``
     - receiver alignment losses
   * - ``0x11C``
     - ``CNT_RX_LANE_OVF``
     - lane FIFO overflows, one per flush of all four lanes
   * - ``0x120``
     - ``CNT_UP_MISSING``
     - local-only frames sent with the upstream-missing flag (a frame cut at
       the aligner output by a stop is not counted)
   * - ``0x124``
     - ``CNT_UP_STALE``
     - stale and far-future upstream frames discarded
   * - ``0x128``
     - ``CNT_UP_FULL``
     - upstream frames dropped on a full buffer
   * - ``0x12C``
     - ``CNT_UP_MODE``
     - upstream frames dropped for a mode or input width mismatch
   * - ``0x130``
     - ``CNT_UP_MATCH``
     - upstream frames added
   * - ``0x134``
     - ``CNT_TX_DROP``
     - aligner frames of the head and middle roles that the transmitter did
       not take whole
   * - ``0x138``
     - ``CNT_PKT_DROP``
     - beam packets dropped at the tail
   * - ``0x13C``
     - ``CNT_PKT_SENT``
     - beam packets sent
   * - ``0x140``
     - ``CNT_FRAMES``
     - frames out of the aligner
   * - ``0x144``
     - ``CNT_BF_SAT``
     - saturated 4-bit branch filter outputs, per AP and sample

Interrupts
----------

Each bit of ``IRQ_STATUS`` is set by its event and stays set until software
writes 1 to it. ``o_irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not
zero. It is a registered output.

.. list-table:: Interrupt bits
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - ``IN_LATE``
     - late input beat
   * - 1
     - ``IN_EARLY``
     - early input beat
   * - 2
     - ``IN_TS``
     - bad timestamp or epoch straddle
   * - 3
     - ``CLAMP``
     - clamped offset
   * - 4
     - ``SWITCH_LATE``
     - table switch landed late
   * - 5
     - ``RX_ALIGN``
     - receiver alignment loss
   * - 6
     - ``RX_CRC``
     - CRC or header error
   * - 7
     - ``UP_MISSING``
     - local-only frame sent in the middle or tail role
   * - 8
     - ``TX_DROP``
     - transmitter dropped a frame
   * - 9
     - ``PKT_DROP``
     - beam packet dropped
   * - 10
     - ``SK_FLAG``
     - an SK decision found an antenna out of band

Delay probe
-----------

The probe captures what lane pair ``(a, s)`` of ``PROBE_SEL`` uses at tick
``PROBE_TICK``. Writing ``PROBE_ARM`` clears ``done`` and sets ``armed``. When
the lane pair handles the tick ``PROBE_TICK``, it captures the context
``j = PROBE_TICK mod N``, the offset ``k`` and ``mu`` of that sample, whether
the pair had a valid table and whether the offset was clamped, and the weights
``WX`` and ``WY`` of the context. Then ``armed`` clears and ``done`` sets.
The offset, ``mu`` and weights are meaningful only when the table-valid bit
is set. The
captured beam is ``4j + s``. With 4-bit input ``PROBE_SEL`` still names the
lane pair, and the capture belongs to antenna ``a + 16*(s div 2)`` and beam
``2j + (s mod 2)``. The lanes handle every tick while the timebase runs,
before ``T_START`` and while stopped too, so the probe captures
``PROBE_TICK`` whether or not the datapath runs then. A probe armed for a tick
that the lanes have already passed stays armed until it is armed again. The
probe registers change only at a capture, so a read always returns one
consistent capture.

Concurrent requests
===================

.. list-table:: Requests that meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - W1C write to ``IRQ_STATUS`` and a new event on the same bit in the same
       cycle
     - the bit stays set
   * - shadow register write while an epoch is pending
     - refused with SLVERR, nothing changes
   * - ``EPOCH_ARM`` while an epoch is pending
     - refused with SLVERR, the pending epoch stays
   * - ``SWITCH_ARM`` while a switch is pending
     - refused with SLVERR, the pending switch stays
   * - AXI4 table write while a switch is pending
     - SLVERR, not written
   * - AXI4 table read and the engine
     - never meet, because the engine reads only the active bank
   * - AXI4 table read and write to the same address in flight
     - the order between the read and write channels is free, each is
       answered as if it had happened entirely before or after the other
   * - table switch and epoch at the same tick
     - both take effect at that tick, and the table time origin is that tick
   * - ``TB_ARM`` and ``i_sync`` in the same cycle
     - the sync is ignored, also when a load was armed by an earlier write,
       whatever value the write carries, and the write takes effect from the
       next cycle
   * - ``EPOCH_ARM`` in the cycle of a timebase load
     - refused with SLVERR, and the load ends any pending epoch
   * - ``CTRL`` write that changes ROLE, POSITION or WIDTH while ENABLE is 1
     - refused with SLVERR, nothing changes; a write that clears ENABLE
       and keeps ROLE, POSITION and WIDTH is accepted
   * - counter event and counter read in the same cycle
     - the read returns the value before the event
   * - ``PROBE_ARM`` in the cycle the probe captures
     - the capture completes, then the probe is armed again
   * - upstream frame commit in the first cycle of a readout
     - not seen by that readout, stale at the next one
   * - ``SK_R_LOW``, ``SK_R_HIGH`` or ``SK_FLOOR`` write and the copy of a
       block's settings
     - a write whose handshake comes at or before ``TB = B + SK_COPY_LAG - 1``
       is used by the block ending at ``B``, a later one by the next block
   * - ``SK_CAP_ARM`` in the cycle a capture is reported
     - the capture completes, then the capture is armed again, so
       ``SK_CAP_STATE`` shows the captured block with ``armed`` set and
       ``done`` clear
   * - an SK decision and a clearing epoch on the same read tick
     - the epoch wins, the decision is dropped and the flags are clear

Resets of one domain
====================

A core reset returns every register and counter to its reset value, stops the
timebase, clears the tables' valid state (the table contents are not cleared),
empties the coarse delay buffers (every entry reads as missing until written),
the skew buffer, the upstream buffer and the output FIFO, and ends any packet
in progress on ``o_out_*`` without completing it. The link domains keep running.
The clock-crossing FIFOs to and from the core are emptied on both sides, so the
transmitter never sends a frame cut by the reset, and the receiver drops the
frame in progress.

A reset of the link receive domain alone drops the frame in progress on both
sides of the receive crossing FIFO. The core keeps running, and every local
frame goes out local-only with the upstream-missing flag until upstream frames
are committed again. ``STATUS.RX_IN_RESET`` is high while the reset is seen in
the core domain.

A reset of the link transmit domain alone drops every frame in the transmit
crossing FIFO without counting those that were already whole. Frames that
arrive from the aligner while the transmitter is in reset are dropped whole and
counted in ``CNT_TX_DROP``. After a reset of either side the crossing FIFO
restarts only after a handshake between its two sides, which ends within 32
cycles of each of its two clocks after the last reset of either side, so a
frame whose first row comes earlier (in the first cycle after a core reset,
say) is dropped and counted too. ``STATUS.TX_IN_RESET`` is high while the reset is seen in the core
domain.

Each crossing FIFO restarts through a handshake of its own. Each side shows
the other three values, each through its own synchronizer, beside its pointer:

.. list-table:: Restart handshake of one side
   :header-rows: 1

   * - Value
     - Width
     - Meaning
   * - stop flag
     - 1
     - high from a reset or a stop until the side's tag is echoed
   * - tag
     - 3
     - the side's request, one of six codes, or zero after a reset
   * - echo
     - 3
     - the last tag of the other side that this side has taken

A side moves words only while the other side echoes its tag, it echoes the
other side's tag and the other side's stop flag is low. A reset, or any change
of that match while a side runs, zeroes its pointer and raises its stop flag
in the same cycle, and the side's flush output pulses if it was running. The
pointer crosses through one synchronizer stage more than the flag, so the
other side sees the flag no later than the pointer's jump to zero. Two cycles
later the side takes as its new tag the code that follows the echo it sees,
and it lowers its flag once that tag comes back as the echo. It then moves
words after it has seen the whole match for two cycles in a row, by which time
the other side's pointer that it reads is no older than the other side's last
stop.

The tags step through a fixed cycle of gray codes, 001, 011, 010, 110, 111,
101 and back to 001, and zero leads into it. A side takes a new tag into its
echo only when the tag is the code after the one it holds and has been seen in
two cycles in a row, so a tag left over from before a reset can't pull an
echo back, and zero is never echoed. A side whose echo, as seen from the other
side, can no longer step onto its own tag asks again. For example, let both
sides run with write tag 011 and read tag 110 when the write side is reset.
Its tag and echo return to zero. The read side sees the write flag, stops and
asks for 001, the code after the write side's echo of zero. The write side
asks for 010, the code after the read side's echo of 011. Each side's new tag
is the code after the echo that the other side holds, so each is echoed, and
both run again.

The bound of 32 cycles is checked by the proofs ``cdc_restart``,
``cdc_restart_1to2`` and ``cdc_restart_2to1`` of ``make formal`` at the
clock ratios 1:1, 1:2 and 2:1, with synchronizers that may take a changing
bit a cycle late (see the test plan).

After a core reset the receiver drops whole every frame whose header arrives
while the crossing is being flushed or the core is in reset. After a reset of
the link receive domain alone, a frame whose ALIGN column arrives in the first
cycle after the reset is received.

Around a reset of the link transmit domain alone, ``CNT_TX_DROP`` counts
exactly the frames that are not yet whole in the crossing FIFO when its core
side stops, and whose first row leaves the aligner before the FIFO has
restarted. A frame is whole within 16 core cycles after its last row leaves
the aligner. The core side stops within the restart bound after the reset's
first edge, and the FIFO restarts within that bound after its last edge (the
first and last rising edges of ``i_tx_clk`` that sample the reset low). The
count is therefore fixed by the two edges when no frame's last row leaves the
aligner from 16 core cycles before the first edge to 32 cycles of each clock
after it, and no frame's first row within 32 cycles of each clock after the
last edge. A frame whose last row leaves earlier is sent or dropped without
being counted, one whose last row leaves later and whose first row leaves
before the last edge is counted, and one whose first row leaves later is
sent. For example, in mode 0 a frame leaves the aligner in 64 consecutive
cycles, and a transmit reset from row 20 of frame ``f`` to row 20 of frame
``f + 128`` (about 139 link cycles) counts 3, for frames ``f``, ``f + 64``
and ``f + 128``. Frame ``f - 64`` left 21 cycles before the reset and is not
counted, and frame ``f + 192``, whose first row leaves 44 core cycles after
the reset, is sent.

Errors
======

.. list-table:: Error outcomes
   :header-rows: 1

   * - Condition
     - Response
     - Reported
   * - input beat late, early or with a bad timestamp
     - dropped
     - counter, interrupt
   * - sample missing at its tick
     - processed as flagged
     - ``CNT_UNDERRUN``
   * - delay offset beyond 15 samples either way
     - clamped, pair does not contribute
     - counter, interrupt
   * - table switch armed too late
     - switch at the next reachable block boundary
     - interrupt
   * - AXI4 write to the bank armed to become active
     - SLVERR, not written
     - none
   * - link alignment loss
     - frame dropped, receiver searches
     - counter, interrupt
   * - CRC or header error
     - frame dropped
     - counter, interrupt
   * - upstream frame stale, far future, full buffer or mode mismatch
     - dropped
     - counter
   * - upstream frame of the other input width
     - dropped, local-only frame with flag
     - ``CNT_UP_MODE``, ``CNT_UP_MISSING``
   * - 4-bit branch filter output beyond 11 bits
     - saturated
     - ``CNT_BF_SAT``
   * - upstream frame missing at readout
     - local-only frame with flag
     - counter, interrupt
   * - transmit FIFO cannot take a frame
     - frame dropped whole
     - counter, interrupt
   * - MAC too slow
     - packet dropped whole
     - counter, interrupt
   * - reset of one domain
     - that domain's partial frames dropped on both sides of its FIFOs
     - status
   * - receiver lane FIFO overflow
     - FIFO flushed, search goes on
     - counter
   * - SK statistic of an antenna outside its bounds, or its mean power below
       the floor
     - antenna flagged from ``SK_DECISION_LAT`` ticks after the block's end
     - ``SK_CNT``, ``SK_FLAGGED``, interrupt

Constants
=========

.. list-table:: Constants
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``EPOCH_MIN_LEAD``
     - 2048
     - ticks between an epoch arm and its tick
   * - ``SWITCH_MARGIN``
     - 64
     - ticks before the evaluation of a block by which an arm must arrive
   * - ``START_BOUNDARIES``
     - 3
     - 512-tick boundaries from enable to ``T_START``
   * - ``H_STEP``
     - 256
     - aligner hold per chain position
   * - ``FAR_FUTURE``
     - 384
     - ticks beyond which an upstream frame is discarded
   * - ``RX_FAULT_LAG``
     - 12
     - link cycles by which one word fault on one lane may delay the verdict of
       a later frame at the receiver's core side
   * - ``OUT_LATENCY``
     - 111
     - cycles from ``TB = f`` to the first packet beat with the MAC ready, in
       the single role
   * - ``READOUT_LAG``
     - 35
     - cycles from ``TB = f + H`` to the start of the readout of frame ``f``
   * - ``PKT_FIT_LAG``
     - 42
     - cycles from ``TB = f + H`` to the output FIFO's decision on the packet
       of frame ``f``
   * - ``NUM_ANT_4BIT``
     - 32
     - antennas with 4-bit input
   * - ``BRANCH_HALF_W``
     - 11
     - 4-bit branch output, in 1/16 input step
   * - ``HALF_EXPAND_SHIFT``
     - 8
     - left shift from a 4-bit branch output to the 20-bit lane scale
   * - ``BRANCH_FIELD_W``
     - 22
     - field of one branch and component in a window entry
   * - ``WINDOW_ENTRY_W``
     - 178
     - bits of a window entry
   * - ``TAIL_SUM_W``
     - 25
     - sum of the two halves of a 4-bit beam at the tail
   * - ``COUNT_SUM_4BIT_W``
     - 16
     - count sum of a 4-bit beam in the packet header
   * - ``PKT_PAYLOAD_BEATS_4BIT``
     - 8
     - payload beats of a packet with 4-bit input
   * - ``SK_START_SAMPLES``
     - 256
     - samples from a start or an epoch to the first SK block
   * - ``SK_COPY_LAG``
     - 16
     - cycles from ``TB = B`` to the copy of a block's bounds and floor
   * - ``SK_DECISION_LAT``
     - 128
     - ticks from a block's end tick to the read tick at which its decision
       lands
   * - ``SK_REPORT_LAG``
     - 10
     - cycles from ``TB`` equal to a landing read tick to the reads that see
       the decision
