# Nagpur-BF

Nagpur-BF is a 16-antenna, dual-polarization, true-time-delay beamformer with
in-network reduction. It forms 4 to 32 beams per polarization from 8-bit
complex samples, adds them to the partial beams of the chip upstream, and
passes the sums on over a four-lane backplane link, so that a chain of up to
16 chips beams a 256-antenna station. With 4-bit input one chip takes 32
antennas and forms 2 to 16 beams per polarization, so 8 chips beam the same
station. The core runs at 360 MHz and the link at 390.625 MHz on ASAP7.

This is release 1.0 with the 4-bit input mode of the next release built into
every unit and tested at the top level and in the chain. Release 1.1 is not
signed off yet, because the units that the 4-bit input changed have not all
been laid out again. The targets that are still missed, and the checks still
to be done, are listed with their best figures in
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
             +-------------+   +-------------------+   +---------------------+   +-------+--------+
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

runs `make lint`, `make elab`, `make test`, `make coverage`, the mutants of
`make mutants` for every unit (`make mutants-ci`) and `make formal`. In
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
one run of `.ci/run` on a clean clone with an empty home folder, on the
8-core machine while layout runs used six of its cores.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Tests: every unit bench in both simulators, the top-level and chain benches on Verilator with one test each in the simulator | 444 passed, 0 failed | all pass | `make test` |
| Throughput and exactness, single role, modes 0 to 3, 20,000 cycles | every frame bit-exact, input ready never low | bit-exact, nothing lost | `make test`, top-level `test_full_rate_bitexact` and `test_full_rate_mode1` to `test_full_rate_mode3` |
| Throughput and exactness, chain of three (head, middle, tail) at positions 0 to 2, 20,000 cycles, random lane skew and jitter | modes 0 and 3: every frame summed and bit-exact, input ready never low on any chip. Modes 1 and 2 run in `make regress`, which has not been run on this RTL (they passed in release 1.0) | bit-exact, nothing lost | `make test`, chain `test_full_rate_mode0` and `test_full_rate_mode3`; `make regress`, chain `test_full_rate_mode1` and `test_full_rate_mode2` |
| The same at positions 13 to 15 | modes 0 and 3, every frame bit-exact | bit-exact, nothing lost | `make test`, chain `test_full_rate_far_mode0`, `test_full_rate_far_mode3` |
| Robustness, a CRC error, a slipped word and a lane losing alignment mid-frame | only the frame hit loses its upstream part, no local sample lost | only that frame | `make test`, chain `test_crc_error`, `test_slipped_word`, `test_lane_alignment_loss` |
| Fractional-delay error over 0.9 of Nyquist, SciPy-designed cubic set | chip -24.05 dB, float64 -24.14 dB (the same through the chain) | within 1 dB | `make test`, top-level `test_fractional_delay_accuracy`, chain `test_chain_fractional_delay_accuracy` |
| Beam SNR of a noise-like point source, one chip | chip 12.388 dB, float64 12.418 dB | within 0.1 dB | `make test`, top-level `test_beam_snr` |
| Beam SNR through the chain of three | chips 17.445 dB, float64 17.477 dB | within 0.1 dB | `make test`, chain `test_chain_beam_snr` |
| Throughput and exactness with 4-bit input, single role, modes 0 to 3, 20,000 cycles | every packet bit-exact, input ready never low | bit-exact, nothing lost | `make test`, top-level `test_width4_full_rate_mode0` to `test_width4_full_rate_mode3` |
| The same in the chain of three with 4-bit input, modes 0 and 3 | every frame summed and bit-exact | bit-exact, nothing lost | `make test`, chain `test_width4_full_rate_mode0`, `test_width4_full_rate_mode3` |
| Fractional-delay error with 4-bit input, one chip | chip -23.98 dB, float64 -24.17 dB on the same 4-bit samples | within 1 dB | `make test`, top-level `test_width4_fractional_delay_accuracy` |
| Beam SNR with 4-bit input, one chip of 32 antennas | chip 15.271 dB, float64 15.312 dB | within 0.1 dB | `make test`, top-level `test_width4_beam_snr` |
| Line coverage of the shipped RTL, every bench but the chain | 100.0% of 2,806 lines with the exclusions, 96.4% of 3,086 without | 90% in every file | `make coverage` |
| Branch coverage of the shipped RTL, every bench but the chain | 99.9% of 878 branches with the exclusions, 98.8% of 949 without | 90% in every file | `make coverage` |
| Functional cover points of the test plan | 145 of 145 bins hit | every bin hit | `make coverage` |
| Proofs | 18 of 18 proved, 13 unbounded and 5 bounded (12, 14, 25, 40 and 72 steps), 697 s of CPU | every property of the test plan | `make formal` |
| Deliberate test bugs (mutants) killed | 45 of 47 killed, 2 waived as equivalent | every mutant killed or waived | `make mutants-ci` |
| Faults of the crossing FIFO's reset handshake, run by hand | 4 of 7 killed by the wrappers bench, 1 waived on a miter proof of equality, 1 waived on an argument, 1 surviving (see the known issues) | every fault killed or waived | `dv/mutants/run.py --table dv/mutants/cdc_reset.csv` |
| Murphi states: aligner messages, aligner readout, receiver search | 1,877, 698,121 and 942,274, each under 130 s (last run before this release, the models are unchanged) | under five minutes | `make model` |
| Core clock at the slow corner, layout estimate by unit, with the 4-bit input | meets 2,778 ps with 162 ps to spare in every unit, paths across unit borders not timed (147 ps for the whole chip before the 4-bit input) | met (routed slack by unit is the sign-off measure, see Layout) | `make synth` |
| Link clocks at the slow corner, netlist before buffering | receive +769 ps, transmit +1,247 ps against 2,560 ps | met | `make synth` |
| Cells, flops, area of the whole chip, with the 4-bit input | 3,591,453 cells, 680,003 flops, 676,308 um2 with 272 macros (before it 3,342,601, 661,968 and 624,052 with 208); the branch filters grew by 13.8% in area, the ingest's macros doubled (see the design review) | | `make synth` |
| Layout by unit, on the RTL before the 4-bit input | 10 of 11 units routed with no violation, no negative slack at WC and BC, proved equal to their RTL and passing gate level. The aligner routes clean, is proved equal and passes gate level, but misses hold at WC by 10 ps (see Layout). With the 4-bit input the branch filter (setup +481 ps, hold +42 ps at WC) and the beam lane (+565 ps, +41 ps) pass every step, and the other units are not laid out yet | every unit routed, no DRC, no negative slack at WC and BC | `make pnr` |
| Gate level of the chip with the 64 lane pairs at RTL, with the 4-bit input: netlist of 1,666,927 cells and 335,427 flops | reset check from X: all 23 control outputs known, 150 s, peak 12.8 GB; `test_full_rate_bitexact` stopped by its limit of 1,200 s at core cycle 500 of about 24,000 with no assertion failed, peak 17.5 GB | every control output known after reset from X, one bit-exact top-level test passes | `make pnr-gate-top PNR_TOP_GATE_SECONDS=1200` |
| `make ci` on 6 of the 8 cores, while a two-core run held the other two | 2,874 s, 11,281 s of user CPU | about half an hour on 8 cores | `.ci/run` under `taskset` on six cores |
| `make ci` on 2 cores | not yet run since the top-level and chain models open only their toplevel's signals; about 50 minutes by the CPU times of its steps (see the known issues) | 60 minutes | `.ci/run` under `taskset` on two cores |

The synthesis figures are by unit in the output of `make synth`, and the
excerpts of the last full run, made with the 4-bit input, are kept with the
tools.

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

The last runs gave these figures, from `make pnr UNIT=name` on a shared
machine with 3 cores for the router, on the RTL of release 1.0 with the RAM
wrappers' resets, before the 4-bit input. The branch
filter keeps the figures of its run made before the RAM wrappers came to
hold their enables in reset, a change that touched none of its sources, and
the other units were laid out again after it. Slacks are
in ps at the WC and BC corners, and times are wall seconds of synthesis,
layout, equivalence and gate level. With the 4-bit input the branch filter
(7,177 um2, setup +481 ps and +1,223 ps, hold +42 ps and +11 ps) and the beam
lane (5,736 um2, +565, +1,267, +41 and +11 ps) were laid out again and pass
every step. The ingest, whose macros doubled, the model engine, the tail,
the control unit, the aligner and the link units have not been laid out with
it yet.

| Unit | Cells | Area um2 | Util. | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence | Gate level | Times s |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ngp_adder_tree | 1,922 | 231 | 0.64 | +854 | +84 | +1,396 | +36 | 0 | 0 | proved | pass | 1, 133, 4, 15 |
| ngp_phasor | 11,795 | 1,710 | 0.53 | +710 | +41 | +1,756 | +12 | 0 | 0 | proved | pass | 5, 179, 16, 79 |
| ngp_ctrl | 37,921 | 4,517 | 0.38 | +582 | +53 | +834 | +20 | 0 | 0 | proved | pass | 9, 246, 19, 167 |
| ngp_branch_filter | 47,798 | 6,358 | 0.57 | +573 | +45 | +1,264 | +12 | 0 | 0 | proved | pass | 19, 523, 52, 62 |
| ngp_beam_lane | 46,983 | 5,718 | 0.28 | +575 | +41 | +1,287 | +9 | 0 | 0 | proved | pass | 11, 282, 73, 115 |
| ngp_model_engine | 52,097 | 16,929 | 0.38 | +360 | +33 | +760 | +9 | 0 | 0 | proved | pass | 15, 293, 26, 57 |
| ngp_tail | 58,602 | 9,399 | 0.57 | +480 | +31 | +1,373 | +12 | 0 | 0 | proved | pass | 15, 322, 48, 93 |
| ngp_ingest | 80,427 | 26,878 | 0.33 | +250 | +29 | +731 | +10 | 0 | 0 | proved | pass | 20, 499, 37, 779 |
| ngp_aligner | 97,167 | 84,836 | 0.32 | +150 | -10 | +1,096 | +4 | 0 | 0 | proved | pass | 11, 987, 26, 116 |
| ngp_link_tx | 28,028 | 7,746 | 0.54 | +1,319 | +23 | +1,516 | +8 | 0 | 0 | proved | pass | 7, 197, 16, 82 |
| ngp_link_rx | 32,670 | 9,802 | 0.54 | +1,160 | +40 | +1,465 | +10 | 0 | 0 | proved | pass | 7, 294, 24, 40 |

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
at gate level only in their own bench, as lane 0. Both runs start from X in
four states, and the bit-exact test starts the cells' flops from random
values. Every control output of the chip is known after reset, but the
bit-exact test does not finish, because the netlist simulates only about 30
to 60 core cycles a minute (see the known issues).

The memory macros are placed by `syn/macro_place.tcl`, which the config
names. It stacks them in columns across the core and turns every pin edge
towards a channel, because a register-file macro has all its 212 pins on M4
along one edge. The transmitter, the model engine, the ingest and the
aligner guard their pin edges against the router's vias, and pairs of columns
placed back to back are kept apart, as the known issues explain. Cells count the standard
cells with taps and buffers, without fillers, and the area holds the macros.

The aligner misses hold at WC by 10 ps, on two paths from the read data of
the skew buffer's frame-field register file to the read register of its RAM
wrapper. Its clock tree gives the macros their clock 200 to 400 ps before
the registers, and its 1,474 input bits have 139 ps of hold budget
against latencies of up to 740 ps, so it needs about 35,000 hold buffers.
The stock flow's hold repair after the clock tree stops at 20 % of the cells
in buffers, which left the aligner at -50 ps. The aligner skips that repair
and makes the same one with a limit of 60 % in `syn/cts_repair.tcl`, which
the config names for it alone, and the repair then completes before and
after global routing. The known issues give the runs and what is left.
