# Nagpur-BF

Nagpur-BF is a 16-antenna, dual-polarization, true-time-delay beamformer with
in-network reduction. It forms 4 to 32 beams per polarization from 8-bit
complex samples, adds them to the partial beams of the chip upstream, and
passes the sums on over a four-lane backplane link, so that a chain of up to
16 chips beams a 256-antenna station. With 4-bit input one chip takes 32
antennas and forms 2 to 16 beams per polarization, so 8 chips beam the same
station. The core runs at 360 MHz and the link at 390.625 MHz on ASAP7.

This is release 1.1, which adds the 4-bit input mode to every unit of
release 1.0. The targets that are still missed, the tests that still fail
and the checks still to be done are listed with their best figures in
[doc/known_issues.rst](doc/known_issues.rst).

```
                 i_regs (AXI4-Lite)      i_tbl (AXI4)
                        |                     |
                 +------+------+      +-------+--------+      +-----------+
   i_sync ------>|  ngp_ctrl   |----->| ngp_model_engine|----->| ngp_phasor|
                 | regs, time, |      | tables, fwd diff|      |  CORDIC   |
                 | epochs, irq |      +----------------+      +-----+-----+
                 +------+------+                                    | delays, weights
                        | schedule tag                              v
 i_in (512b) +----------+--+   +-------------------+   +---------------------+   +----------------+
 ----------->| ngp_ingest  |-->| ngp_branch_filter |-->| ngp_beam_lane x 64  |-->| ngp_adder_tree |
             | coarse delay|   | x 32, history     |   | counter, Horner, W  |   | x 8, counts    |
             +--+-------^--+   +-------------------+   +---------------------+   +-------+--------+
                |       | SK flags                                                        |
             +--v-------+--+                                                              |
             |   ngp_sk    |                                                              |
             | block sums, |                                                              |
             | compares    |                                                              |
             +-------------+                                                              |
                                                                                          | rows
 i_rx lanes  +-------------+   upstream frames    +-------------+      +------------+     |
 ----------->| ngp_link_rx |--------------------->| ngp_aligner |<----------------------- +
             +-------------+                      | skew, match |----->| ngp_tail   |--> o_out (512b)
 o_tx lanes  +-------------+                      +------+------+      | scale, pkts|
 <-----------| ngp_link_tx |<-----------------------------+             +------------+
             +-------------+
```

The specification of everything seen at the ports and registers is
[doc/interface.rst](doc/interface.rst). The software view is
[sw/ngp_regs.h](sw/ngp_regs.h).

## Test command

```
make ci
```

runs `make lint`, `make elab`, `make test`, `make coverage` and every row of
the mutant table (`make mutants-ci`) in turn, with `make formal` beside them
from the start. In
`make test` the top-level and chain benches run on Verilator, with one short
test each in the simulator. `make regress` runs every test of every bench in
both simulators, and is due before each release and after any change to the
datapath.
`.ci/run` installs what these need and calls it. The tools behind each step
and their versions are listed in [tools/README.rst](tools/README.rst), and the
test plan is [doc/test_plan.rst](doc/test_plan.rst). Outside CI, `make model`
checks the Murphi models of the aligner and receiver protocols, `make synth`
synthesizes the whole chip and `make pnr` lays it out unit by unit.

## Features

- The 512-bit input stream with its timestamp, antenna flags and framing, the
  input checks (late, early, bad timestamp, epoch straddle) and their counters,
  per-AP power and per-antenna flag counts.
- Coarse delays of 0 to 255 samples in SRAM macros, with missing samples
  flagged and counted.
- The branch filters with a programmable Farrow coefficient set (the cubic set
  of the reference thesis, Minimum Symbol Error Rate Timing Recovery System,
  at reset) and the 32-entry history windows.
- 128 beam lanes with the modulo-1 counter, Horner in mu and complex weights,
  and the adder trees with per-frame contributor count sums.
- The model engine with double-buffered tables behind an AXI4 slave, table
  switches at block edges, exact forward differences, and the CORDIC phasor.
- All four modes (360, 180, 90 and 45 Msps with 4, 8, 16 and 32 beams per
  polarization), staged settings and mode changes at epochs, and stopping and
  starting the datapath under traffic.
- The reduction aligner with its hold per chain position, skew buffer,
  six-frame upstream buffer and matching rules, in the single, head, middle
  and tail roles.
- The four-lane link: the transmitter's gearbox, store-and-forward framing
  with CRC-32, IDLE fill and ALIGN columns, and the receiver's lane FIFOs,
  alignment search, deskew of up to 32 link cycles, frame checks and commit
  by verdict.
- The tail with per-beam scaling, saturation counters, beam packets and a
  four-packet output FIFO that drops whole packets when the MAC is too slow.
- The register map of the specification, interrupts and the delay probe, with
  the software view in [sw/ngp_regs.h](sw/ngp_regs.h).
- A reset of each clock domain alone, with the other domains running on.
- The 4-bit input mode (`CTRL.WIDTH`), set while the chip is stopped. A beat
  carries 64 APs of 4-bit samples and `TUSER` the flags of 32 antennas.
  Antennas a and a + 16 share buffer a, whose two halves have their own
  delays and RAMs, the branch filters of AP 2a + pol, which split every tap
  product by nibble into two sum trees and give two 11-bit halves, and the
  window entries, and they part at the lanes: slots 0 and 1 serve antenna a
  and slots 2 and 3 antenna a + 16. The tail adds the two halves of each
  beam, packets of 10 beats carry the width, and link frames carry it too,
  so an upstream frame of the other width is dropped and counted.

The design review and the tests that cover each of its cases are in
[doc/design_review.rst](doc/design_review.rst).

## Measured results

Each figure names the make target that measured it. The CI figures come from
one run of `.ci/run` on a clean clone of commit b9078b8 with an empty home
folder, held to two of the machine's eight cores. The regression figures
come from `make regress` on commit b8c06e4, before this release's mutant and
CI changes (see Regression below).

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Tests: every unit bench in both simulators, the top-level and chain benches on Verilator with one test each in the simulator | 457 passed, 0 failed, and 4 known failures (`test_epoch_armed_at_previous_end` and its 4-bit twin, and `test_cdc_late_stop_after_stale_acknowledge` in both simulators, see the known issues) | all pass | `make test` |
| Throughput and exactness, single role, modes 0 to 3, 20,000 cycles | every frame bit-exact, input ready never low | bit-exact, nothing lost | `make test`, top-level `test_full_rate_bitexact` and `test_full_rate_mode1` to `test_full_rate_mode3` |
| Throughput and exactness, chain of three (head, middle, tail) at positions 0 to 2, 20,000 cycles, random lane skew and jitter | every frame summed and bit-exact in modes 0 to 3, input ready never low on any chip | bit-exact, nothing lost | `make test`, chain `test_full_rate_mode0` and `test_full_rate_mode3`; `make regress`, chain `test_full_rate_mode1` and `test_full_rate_mode2` |
| The same at positions 13 to 15 | modes 0 and 3, every frame bit-exact | bit-exact, nothing lost | `make test`, chain `test_full_rate_far_mode0`, `test_full_rate_far_mode3` |
| Robustness, a CRC error, a slipped word and a lane losing alignment mid-frame | only the frame hit loses its upstream part, no local sample lost | only that frame | `make test`, chain `test_crc_error`, `test_slipped_word`, `test_lane_alignment_loss` |
| Fractional-delay error over 0.9 of Nyquist, SciPy-designed cubic set | chip -24.05 dB, float64 -24.14 dB (the same through the chain) | within 1 dB | `make test`, top-level `test_fractional_delay_accuracy`, chain `test_chain_fractional_delay_accuracy` |
| Beam SNR of a noise-like point source, one chip | chip 12.388 dB, float64 12.418 dB | within 0.1 dB | `make test`, top-level `test_beam_snr` |
| Beam SNR through the chain of three | chips 17.445 dB, float64 17.477 dB | within 0.1 dB | `make test`, chain `test_chain_beam_snr` |
| Throughput and exactness with 4-bit input, single role, modes 0 to 3, 20,000 cycles | every packet bit-exact, input ready never low | bit-exact, nothing lost | `make test`, top-level `test_width4_full_rate_mode0` to `test_width4_full_rate_mode3` |
| The same in the chain of three with 4-bit input, modes 0 to 3 | every frame summed and bit-exact, input ready never low | bit-exact, nothing lost | `make test`, chain `test_width4_full_rate_mode0`, `test_width4_full_rate_mode3`; `make regress`, chain `test_width4_full_rate_mode1`, `test_width4_full_rate_mode2` |
| Fractional-delay error with 4-bit input, one chip | chip -23.98 dB, float64 -24.17 dB on the same 4-bit samples | within 1 dB | `make test`, top-level `test_width4_fractional_delay_accuracy` |
| Beam SNR with 4-bit input, one chip of 32 antennas | chip 15.271 dB, float64 15.312 dB | within 0.1 dB | `make test`, top-level `test_width4_beam_snr` |
| Fractional-delay error with 4-bit input, chain of three | chips -23.95 dB, float64 -24.17 dB on the same 4-bit samples | within 1 dB | `make test`, chain `test_width4_chain_fractional_delay_accuracy` |
| Beam SNR with 4-bit input, chain of three (96 antennas) | chips 20.107 dB, float64 20.162 dB | within 0.1 dB | `make test`, chain `test_width4_chain_beam_snr` |
| Robustness with 4-bit input, a CRC error and a lane losing alignment mid-frame in one run | only the frames hit lose their upstream part, every packet bit-exact | only that frame | `make test`, chain `test_width4_link_faults` |
| A chain whose middle chip has the other width (8-bit head and tail, 4-bit middle) | every upstream frame of the other width dropped and counted in `CNT_UP_MODE`, every frame sent local-only and flagged, counters equal to each chip's model | as the specification's mismatch rule | `make test`, chain `test_width4_middle_of_other_width` |
| Line coverage of the shipped RTL, every bench but the chain | 100.0% of 2,813 lines with the exclusions, 96.4% of 3,093 without | 90% in every file | `make coverage` |
| Branch coverage of the shipped RTL, every bench but the chain | 99.9% of 882 branches with the exclusions, 98.8% of 953 without | 90% in every file | `make coverage` |
| Functional cover points of the test plan | 146 of 146 bins hit | every bin hit | `make coverage` |
| Proofs | 18 of 19 proved, 13 unbounded and 5 bounded (12, 14, 25, 40 and 72 steps), 620 s of CPU; `cdc_metastable` (bounded, 40 steps) fails on the crossing FIFO's restart after stale acknowledges and is a known failure | every property of the test plan | `make formal` |
| Deliberate test bugs (mutants), the whole table of 55 rows | 50 killed, 3 proved equal to the product (rows 42, 43 and cdc4), 2 surviving with waivers (cdc3 and cdc6) | every survivor killed by a test or proved equivalent, at most two waived, each with a reason | `make mutants-ci` |
| Murphi states: aligner messages, aligner readout, receiver search | 1,877, 698,121 and 942,274, each under 130 s (last run before this release, the models are unchanged) | under five minutes | `make model` |
| Core clock at the slow corner, layout estimate by unit, with the 4-bit input and the SK unit | meets 2,778 ps with 183 ps to spare in every unit (191 ps before the SK unit), paths across unit borders not timed (147 ps for the whole chip before the 4-bit input) | met (routed slack by unit is the sign-off measure, see Layout) | `make synth` |
| Spectral-kurtosis unit alone at the slow corner | 64,284 cells, 12,981 flops, 9,371 um2, core clock met with 92 ps to spare on the netlist and 315 ps by the layout estimate | met | `make synth SYNTH_TOP=ngp_sk` |
| SK flag timing, proof at the smallest block | proved by induction over 6 steps, 12 s of CPU | every property of the test plan | `make formal` (`sk_flags`) |
| Mutant rows 51 to 58 on the SK unit and the control unit's SK registers | 8 of 8 killed | every survivor killed by a test or proved equivalent | `python3 dv/mutants/run.py --jobs 2 --ids 51 52 53 54 55 56 57 58` (the runner of `make mutants`) |
| SK flagging disabled (reset value of `SK_CTRL`), single role, both input widths | `test_full_rate_bitexact` and `test_width4_full_rate_mode0` pass with the SK unit in the chip | every latency and output as without the unit | `make test BENCH=top SIM=verilator COCOTB_TEST_FILTER='test_full_rate_bitexact\|test_width4_full_rate_mode0'` |
| Link clocks at the slow corner, netlist before buffering | receive +769 ps, transmit +1,247 ps against 2,560 ps | met | `make synth` |
| Cells, flops, area of the whole chip, with the 4-bit input and the SK unit | 3,669,953 cells, 694,504 flops, 687,013 um2 with 272 macros, of which the SK unit has 64,876 cells, 12,981 flops and 9,439 um2 (before the SK unit 3,593,725, 680,088 and 676,686; before the 4-bit input 3,342,601, 661,968 and 624,052 with 208); the branch filters grew by 13.8% in area with the 4-bit input, the ingest's macros doubled (see the design review) | | `make synth` |
| Layout by unit, with the 4-bit input | the branch filter, the beam lane, the ingest, the model engine, the tail, the control unit, the aligner, both link units and the SK unit route with no violation, have no negative slack at WC and BC, are proved equal to their RTL and pass gate level; the adder tree and the phasor, which the 4-bit input did not change, keep their runs on the RTL of release 1.0, which passed every step (see Layout) | every unit routed, no DRC, no negative slack at WC and BC | `make pnr` |
| Gate level of the chip with the 64 lane pairs at RTL, with the 4-bit input, on the RTL before this release's stop and epoch fixes: netlist of 1,666,927 cells and 335,427 flops | reset check from X in the simulator: all 23 control outputs known, 150 s, peak 12.8 GB | every control output known after reset from X | `make pnr-gate-top PNR_TOP_GATE_SECONDS=1200` |
| Gate level of the chip with the 64 lane pairs at RTL, on commit 0b7e646: netlist of 1,697,911 cells and 335,278 flops, on Verilator with the cells as their Liberty functions | `test_full_rate_bitexact` passes, 314 frames bit-exact with the model, 1,404 s at 16 core cycles a second, peak 0.40 GB; model built in 51.7 minutes, largest process 4.97 GB | one bit-exact top-level test passes | `make pnr-gate-top` |
| `make ci` on 8 cores | not measured for this release | about half an hour on 8 cores | `.ci/run` |
| `make ci` on 2 cores, clean clone, empty home folder | exit 0 in 2,929 s (48.8 minutes) | 60 minutes | `.ci/run` under `taskset` on two cores |

The synthesis figures are by unit in the output of `make synth`, and the
excerpts of the last full run, made with the 4-bit input, are kept with the
tools.

## Regression

`make regress` was run on commit b8c06e4, the commit of the release's
previous CI run, in parts, so that CI's own run counts for the tests it
holds. It was not run to
its end.

| Part | Result | Measured by |
|---|---|---|
| Every unit bench in both simulators, the top-level and chain benches on Verilator, one test each in the simulator | 457 passed, 0 failed, 2 known failures | `make test` (in `.ci/run`) |
| The chain's full-rate runs held back from CI, modes 1 and 2 of both input widths, on Verilator | 4 passed, 646 s | `make test REGRESS=1 BENCH=chain SIM=verilator` with those four tests |
| The top-level bench whole in the simulator, in four parts | 65 passed, and the two known-failing epoch tests failed as on Verilator, 3,483 s of CPU | `make test REGRESS=1 BENCH=top` with `SIM` set to the simulator |
| The chain bench whole in the simulator, in two parts | 23 of 34 passed and none failed when this was written, after about 75 minutes on two cores. Still running or not started: test_full_rate_far_mode0, test_full_rate_far_mode3 and the nine tests of dv/chain/test_width4.py | `make test REGRESS=1 BENCH=chain` with `SIM` set to the simulator |

## Layout

The whole chip is 3.6M cells, far past what the stock flow lays out whole in
a working session, so `make pnr` lays it out unit by unit. Each unit is
synthesized alone, flattened, from `rtl/ngp_top.f` and `syn/ngp_top.sdc`,
and laid out whole with its memory macros by the stock OpenROAD-flow-scripts
on ASAP7, from the one config `syn/config.mk`. The same SDC serves every
unit. A unit alone has the core clock only, and the link units add their own
link clock, with the crossing limits of the SDC. Every port has separate
minimum and maximum delays. `make pnr UNIT=ngp_tail` does one unit, and
`make pnr` does every unit of `PNR_UNITS` in turn and prints the table below.
The router and the other tools of each step are named in
[tools/README.rst](tools/README.rst).

A unit passes when every net is routed, the router leaves no DRC violation,
setup and hold slack are not negative at the WC and BC corners (2,778 ps for
the core clock, 2,560 ps for the link clocks), the equivalence checker proves
the routed netlist equal to the RTL, and the routed netlist passes its gate
level run. That run has two parts in the unit's own bench. A reset check
starts the netlist from X and requires every output but the data buses to be
known after reset. One bit-exact test of the bench then runs with the netlist
started from random values. The beam lane is laid out as lane 0 (antenna 0,
slot 0), the variant that its bench holds first.

The rows of the ingest, the control unit, the branch filter and the tail are
from runs on the final RTL, which stops the old run in the cycle after a
timebase load and keeps staged ticks of an ended epoch on the active
settings. They were made on a shared machine with
`make pnr UNIT=name PNR_CORES=2 PNR_THREADS=2`, which gives the router 2
cores, and the settings of the config were left as they were. The rows of the model engine, the aligner and the link
units are from runs made the same way on the RTL with the 4-bit input, before
those two fixes. The other rows are from runs on the RTL of release 1.0 with
the RAM wrappers' resets, with 3 cores for the router. Slacks are in ps at
the WC and BC corners, and times are wall seconds of synthesis, layout,
equivalence and gate level. With the 4-bit input the beam lane (5,736 um2,
setup +565 ps and +1,267 ps, hold +41 ps and +11 ps) was laid out again and
passes every step too.

The spectral-kurtosis unit (`ngp_sk`) was laid out on its final RTL with
`make pnr UNIT=ngp_sk PNR_CORES=4 PNR_THREADS=4`, at the default utilization
of the config, and passes every step. It holds no memory macro. Its gate-level
test is `test_bound_edges`, whose blocks sit on and next to each bound and the
floor. The flagging also changed the ingest, which now exports its raw read
flags and ORs the SK flags into its read stage D (64 more flops). Its row
below is from a run on that RTL, made the same way, and it passes every step.
Hold at BC came out at +3 ps against +9 ps before, and setup at WC at +274 ps
against +267 ps. The ingest's cell counts and paths in the paragraphs below
are from the run before that change.

Setup at WC came out lower than before the fixes in the ingest (+267 ps
against +364 ps) and the branch filter (+418 ps against +481 ps). Neither
worst path passes through the new guard. The ingest's runs from the
epoch-pending input through the bypass of the active offset and the read
index adders of the coarse delay into a RAM read address register, and about
830 ps of it are 25 hold buffers, 8 behind the input, 2 among the adders and
15 in front of the register. The branch filter's runs from a coefficient
input into a register of tap pair products.

With the 4-bit input the ingest holds 128 register files, twice as many as
before, because each antenna buffer is split into two halves with their own
macros. We kept its settings. At 30 % utilization the core is 391 um wide,
and the 128 macros fit in 12 columns with channels of 48 um, which route
with no violation. On the final RTL it has 136,674 cells (80,427 in release
1.0). Of these, 20,357 are hold buffers (about 8,000 before the 4-bit
input), 21,972 are tap and end cells, and 10,496 are tie cells on the
macros' constant pins, 82 for each macro. Hold at BC is the tightest figure,
+9 ps from a write flag register to a write-data pin of a coarse-delay
macro. The ingest's gate-level test runs in 8-bit mode only, so its 4-bit
test of the split halves was also run on the routed netlist of the final RTL,
and it passes in 529 s
(`make build/pnr/ngp_ingest/gate.done ngp_ingest.gate_test=test_ingest.test_4bit_half_delays`).

| Unit | Cells | Area um2 | Util. | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence | Gate level | Times s |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ngp_adder_tree | 1,922 | 231 | 0.64 | +854 | +84 | +1,396 | +36 | 0 | 0 | proved | pass | 1, 133, 4, 15 |
| ngp_phasor | 11,795 | 1,710 | 0.53 | +710 | +41 | +1,756 | +12 | 0 | 0 | proved | pass | 5, 179, 16, 79 |
| ngp_ctrl | 43,318 | 5,058 | 0.32 | +720 | +60 | +929 | +22 | 0 | 0 | proved | pass | 13, 285, 23, 151 |
| ngp_branch_filter | 56,175 | 7,210 | 0.57 | +418 | +45 | +1,194 | +14 | 0 | 0 | proved | pass | 10, 285, 123, 35 |
| ngp_beam_lane | 46,983 | 5,718 | 0.28 | +575 | +41 | +1,287 | +9 | 0 | 0 | proved | pass | 11, 282, 73, 115 |
| ngp_model_engine | 61,608 | 18,308 | 0.38 | +323 | +5 | +737 | +9 | 0 | 0 | proved | pass | 15, 271, 37, 67 |
| ngp_tail | 60,898 | 9,714 | 0.56 | +485 | +32 | +1,247 | +14 | 0 | 0 | proved | pass | 15, 276, 42, 85 |
| ngp_ingest | 132,878 | 49,941 | 0.33 | +274 | +42 | +760 | +3 | 0 | 0 | proved | pass | 22, 787, 41, 709 |
| ngp_aligner | 110,242 | 85,765 | 0.32 | +365 | +30 | +1,194 | +12 | 0 | 0 | proved | pass | 9, 768, 16, 110 |
| ngp_link_tx | 28,027 | 7,759 | 0.54 | +1,355 | +13 | +1,554 | +10 | 0 | 0 | proved | pass | 4, 157, 16, 66 |
| ngp_link_rx | 33,571 | 9,858 | 0.55 | +1,157 | +41 | +1,445 | +12 | 0 | 0 | proved | pass | 8, 283, 35, 34 |
| ngp_sk | 72,047 | 9,911 | 0.53 | +539 | +35 | +1,019 | +6 | 0 | 0 | proved | pass | 23, 588, 202, 625 |

The gate-level runs take each unit's own bench. The phasor's test reads the
side channel's width from the port, the beam lane's bench holds lane 0 alone,
the model engine's test writes the tables of context 0 only, and the
aligner's bench leaves out one check that looks inside the unit.
`make pnr-gate-synth UNIT=name` makes the same runs on the synthesized netlist
without a layout, and every unit passes it.

`make pnr-gate-top` runs the chip in the top-level bench with every unit at
gate level except the beam lanes. The whole netlist reached 12.8 GB in the
simulator before its first test began, so the top is synthesized again with
`ngp_beam_lane` as a black box. With the 4-bit input that netlist has
1,666,927 cells and 335,427 flops, and it instantiates each of the 64 lane
pairs by name with its own `ANTENNA` and `SLOT`, for which the simulator
builds the RTL lane. The lanes are therefore at RTL in this run, and they are
at gate level only in their own bench, as lane 0. The reset check starts
from X in four states in the simulator. The simulator ran the netlist at
only 30 to 60 core cycles a minute, so the bit-exact test runs on Verilator,
with each cell written as its Liberty function and every flop started from a
random value (see the known issues).

The memory macros are placed by `syn/macro_place.tcl`, which the config
names. It stacks them in columns across the core and turns every pin edge
towards a channel, because a register-file macro has all its 212 pins on M4
along one edge. The transmitter, the model engine, the ingest, the aligner
and the tail guard their pin edges against the router's vias, and pairs of
columns placed back to back are kept apart, as the known issues explain. The
tail needs the guard since the 4-bit input. Without it, its two right-facing
columns kept 34 violations at their pins. Cells count the standard cells
with taps and buffers, without fillers, and the area holds the macros.

Pins take every track on the die edge, so a unit with many port bits needs a
core larger than its cells. The beam lane is placed at 22 % and the control
unit at 25 %. With the 4-bit input the control unit has 10,237 pins, which is
more than the 9,736 pin positions on the edge of a die at its former 30 %.

The aligner is the hardest unit for hold. Its clock tree gives the macros
their clock 200 to 400 ps before the registers, and its 1,474 input bits have
139 ps of hold budget against latencies of up to 740 ps, so the repairs add
about 50,000 hold buffers with the 4-bit input. The stock flow's hold repair
after the clock tree stops at 20 % of the cells in buffers, which left the
aligner at -50 ps. The aligner skips that repair and makes the same one with a
limit of 60 % in `syn/cts_repair.tcl`, which the config names for it alone,
and the repair then completes before and after global routing.

That still left hold at WC 10 ps short after detailed routing, in release 1.0
and again on the first run with the 4-bit input. The misses were on paths from
the read data of the skew buffer's frame-field register file to the read
register of its RAM wrapper. The repair after global routing works on an
estimate of the wires. On the worst of these paths the estimate put the
register's clock 127 ps later but the read data 188 ps later than extraction
of the routed layout did, so it saw +55 ps where sign-off found -10 ps. The
aligner therefore repairs once more right after detailed routing, on extracted
parasitics, and routes the changed nets again (`POST_DETAIL_ROUTE_TCL` in the
config, with the router's own repair named in
[tools/README.rst](tools/README.rst)). On the 4-bit RTL that step found hold
at -10.5 ps and added 1,342 hold buffers. The unit then signed off at +30 ps
at WC and +12 ps at BC, with setup 1 ps lower at WC.
