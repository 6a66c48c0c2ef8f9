# Nagpur-BF

Nagpur-BF is a 16-antenna, dual-polarization, true-time-delay beamformer with
in-network reduction. It forms 4 to 32 beams per polarization from 8-bit
complex samples, adds them to the partial beams of the chip upstream, and
passes the sums on over a four-lane backplane link, so that a chain of up to
16 chips beams a 256-antenna station. With 4-bit input one chip takes 32
antennas and forms 2 to 16 beams per polarization, so 8 chips beam the same
station. The core runs at 360 MHz and the link at 390.625 MHz on ASAP7.

This is release 1.2. It adds spectral-kurtosis flagging (`ngp_sk`) to the
4-bit input mode and every unit of release 1.1, and restarts the two
clock-crossing FIFOs of the link through a new handshake that holds when a
synchronizer takes a changing bit a cycle late. The targets that are still
missed, the tests that still fail and the checks still to be done are listed
with their best figures in [doc/known_issues.rst](doc/known_issues.rst).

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

runs `make lint`, `make elab`, the model's own tests (`make model-test`),
`make test`, `make coverage` and every row of the mutant table
(`make mutants-ci`) in turn, with `make formal` beside them from the start. In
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
  by verdict. While searching, a lane skips to its next ALIGN word in one
  link cycle, so one word fault delays no later frame by more than
  `RX_FAULT_LAG` (12 link cycles).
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
- Spectral-kurtosis flagging (`SK_CTRL`). For each AP the SK unit sums the
  power and its square exactly over blocks of 256 to 65,536 samples of the
  schedule, compares the generalized estimator of Nita and Gary with two
  programmed bounds and a mean-power floor without a divide, one AP per cycle,
  and flags an antenna out of band from 128 ticks after the block's end, so
  its samples enter the filters flagged and drop out of the beams. Bounds and
  floor are written while running, enable and block size are staged, and a
  capture gives software the sums of one AP in one block. With the flagging
  off every output and latency is as in release 1.1.
- Clock-crossing FIFOs that restart after a reset of either side through a
  handshake of tags that only step forward. Their proofs, with late
  synchronizer captures, cover clock ratios from 1:2 to 2:1. The range of
  link clock frequencies that the chip is rated for is given in the interface
  specification, section Clocks, resets and ports.

The design review and the tests that cover each of its cases are in
[doc/design_review.rst](doc/design_review.rst).

## Measured results

Each figure names the make target that measured it. The CI figures come from
one run of `.ci/run` on a clean clone of commit c84bd19 with an empty home
folder, held to two of the machine's eight cores. The commits after it change
only documents. The regression figures are in Regression below.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Tests: every unit bench in both simulators, the top-level and chain benches on Verilator with one test each in the simulator | 660 passed, 0 failed, and 6 known failures in both simulators (the SK unit bench's `test_capture_timing`, the control unit bench's `test_epoch_arm_after_load` and the aligner bench's `test_role_change_after_stop_in_add`, see the known issues) | all pass | `make test` |
| The model's own tests, against float64 statistics and the specification's cases | 132 passed | all pass | `make model-test` |
| Throughput and exactness, single role, modes 0 to 3, 20,000 cycles | every frame bit-exact, input ready never low | bit-exact, nothing lost | `make test`, top-level `test_full_rate_bitexact` and `test_full_rate_mode1` to `test_full_rate_mode3` |
| Throughput and exactness, chain of three (head, middle, tail) at positions 0 to 2, 20,000 cycles, random lane skew and jitter | every frame summed and bit-exact in modes 0 to 3, input ready never low on any chip | bit-exact, nothing lost | `make test`, chain `test_full_rate_mode0` and `test_full_rate_mode3`; `make regress`, chain `test_full_rate_mode1` and `test_full_rate_mode2` |
| The same at positions 13 to 15 | modes 0 and 3, every frame bit-exact | bit-exact, nothing lost | `make test`, chain `test_full_rate_far_mode0`, `test_full_rate_far_mode3` |
| Robustness, a CRC error, a slipped word and a lane losing alignment mid-frame | only the frame hit loses its upstream part, no local sample lost | only that frame | `make test`, chain `test_crc_error`, `test_slipped_word`, `test_lane_alignment_loss` |
| Robustness, one ALIGN word failing its form on a link of 58 ticks with lane delays of 29, 21, 3 and 0 link cycles | only the frame hit loses its upstream part, every packet bit-exact | only that frame | `make test`, chain `test_long_cable_align_fault` |
| Delay of later frames after one word fault (ALIGN word failing its form on the middle, latest and earliest lane, dropped ALIGN word, dropped, inserted and repeated data word), lane delays 29, 21, 3 and 0 | at most 0.9 link cycles later than on a clean link | `RX_FAULT_LAG`, 12 link cycles | `make test`, unit `link_rx` `test_lag_*` |
| A quick restart (30 cycles) or a timebase load while running, with upstream frames | the new run's first two frames added at the middle and the tail, counters equal to the model | no frame of the new run lost | `make test`, chain `test_quick_restart_every_chip`, `test_timebase_load_while_running`; top-level `test_quick_restart_adds_upstream`, `test_timebase_load_adds_upstream` |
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
| SK false-flag rate on Gaussian noise, `m = 8`, bounds two standard deviations either side (4-bit bounds centred on the quantized input's `R`) | 8-bit at 4, 10 and 24 steps RMS: 88 of 1,184 antenna blocks, 100.3 expected (band 51 to 149); 4-bit at 2.5 steps RMS: 93 of 2,368, 92.6 expected (band 42 to 143); every packet and SK read equal to the model | within five standard deviations of the rate the bounds give | `make test`, top-level `test_sk_noise_rate`, `test_sk_noise_rate_width4` |
| SK faults on chosen antennas: a tone, bursts, a stuck value and zeros, both widths | each flagged from exactly its block's end tick plus 128, `SK_FLAGGED` and `SK_CNT` changing in the report cycle, every packet bit-exact | flagged from the specification's tick | `make test`, top-level `test_sk_faults`, `test_sk_width4_faults` |
| A block at full scale at `m = 16` | `S1 = 2^31`, `S2 = 2^46`, tested and low | exact sums | `make test`, top-level `test_sk_full_scale_m16`; unit `sk` `test_every_m_at_full_scale` |
| Throughput and exactness with SK flags changing, modes 0 to 3, both widths | every packet bit-exact, input ready never low | bit-exact, nothing lost | `make test`, top-level `test_sk_full_rate_mode0` to `test_sk_width4_full_rate_mode3` |
| Accuracy with SK enabled and bounds that flag nothing | the figures of the accuracy rows above, both widths | within 1 dB and 0.1 dB | `make test`, top-level `test_sk_fractional_delay_accuracy`, `test_sk_beam_snr` and their 4-bit twins |
| Chain of three with SK on and different antennas flagged on each chip, both widths | flags land on the same tick in every chip, the chain's output equals the sum of each chip alone | bit-exact | `make test`, chain `test_sk_chain_flags`, `test_sk_width4_chain_flags` |
| Resets of one to four edges of each clock domain alone, in traffic and after a stop, in every unit bench, every role at the top level and every chip of the chain | no assertion fires, and every packet, link frame and counter after each reset is as the model gives | no assertion fires, outputs as specified | `make test`, top-level and chain `test_reset_edges.py`, and the short-reset tests of each unit bench (see the test plan) |
| Crossing FIFO reset stress with synchronizer jitter, flops and RAM forms, at the chip's clock ratio and 2:1 both ways | about 3,250 resets a test on Verilator and 1,300 in the simulator, every word in order with none lost, repeated or unwritten | no word lost, repeated, reordered or taken in reset | `make test`, unit `wrappers` `test_cdc_flops_reset_stress`, `test_cdc_ram_reset_stress` |
| Line coverage of the shipped RTL, every bench but the chain | 99.8% of 3,320 lines with the exclusions, 96.8% of 3,660 without | 90% in every file | `make coverage` |
| Branch coverage of the shipped RTL, every bench but the chain | 99.9% of 1,029 branches with the exclusions, 99.0% of 1,116 without | 90% in every file | `make coverage` |
| Functional cover points of the test plan | 225 of 225 bins hit | every bin hit | `make coverage` |
| Proofs | 25 of 25 proved, 14 unbounded and 11 bounded (the crossing FIFO at 40 to 100 steps, see the test plan, and 12, 14 and 25 steps), 1,151 s of CPU on two cores | every property of the test plan | `make formal` |
| Deliberate test bugs (mutants), the whole table of 66 rows | 62 killed, 2 proved equal to the product (rows 42 and 43), 2 surviving with waivers (cdc3 and cdc4) | every survivor killed by a test or proved equivalent, at most two waived, each with a reason | `make mutants-ci` |
| Murphi states: aligner messages, aligner readout, receiver search | 1,877 and 698,121 (last run before this release, the aligner models are unchanged), and 722,219 for the receiver search with skipping lanes in 28 s | under five minutes | `make model`, receiver search `make build/model/link_rx_search.ok` |
| Core clock at the slow corner, layout estimate by unit | meets 2,778 ps with 132 ps to spare in every unit, paths across unit borders not timed | met (routed slack by unit is the sign-off measure, see Layout) | `make synth` |
| Spectral-kurtosis unit alone at the slow corner | 64,284 cells, 12,981 flops, 9,371 um2, core clock met with 92 ps to spare on the netlist and 315 ps by the layout estimate | met | `make synth SYNTH_TOP=ngp_sk` |
| SK flagging disabled (reset value of `SK_CTRL`), single role, both input widths | `test_full_rate_bitexact` and `test_width4_full_rate_mode0` pass with the SK unit in the chip | every latency and output as without the unit | `make test BENCH=top SIM=verilator COCOTB_TEST_FILTER='test_full_rate_bitexact\|test_width4_full_rate_mode0'` |
| Link clocks at the slow corner, netlist before buffering, every crossing bounded by 2,560 ps | receive +109 ps (lane FIFO write pointer to its word count, through the skip's ALIGN search), transmit +792 ps | met | `make synth` |
| Cells, flops, area of the whole chip | 3,677,287 cells, 695,172 flops, 687,824 um2 with 272 macros, of which the SK unit has 64,846 cells, 12,981 flops and 9,441 um2 and the receiver 27,361 cells | | `make synth` |
| Layout by unit | every unit routes with no violation, has no negative slack at WC and BC, is proved equal to its RTL and passes gate level; every unit but the adder tree and the phasor was laid out on the RTL of this release with every crossing bounded by 2,560 ps (see Layout) | every unit routed, no DRC, no negative slack at WC and BC | `make pnr` |
| Gate level of the chip with the 64 lane pairs at RTL, with the 4-bit input, on the RTL before this release's stop and epoch fixes: netlist of 1,666,927 cells and 335,427 flops | reset check from X in the simulator: all 23 control outputs known, 150 s, peak 12.8 GB | every control output known after reset from X | `make pnr-gate-top PNR_TOP_GATE_SECONDS=1200` |
| Gate level of the chip with the 64 lane pairs at RTL, on commit 0b7e646: netlist of 1,697,911 cells and 335,278 flops, on Verilator with the cells as their Liberty functions | `test_full_rate_bitexact` passes, 314 frames bit-exact with the model, 1,404 s at 16 core cycles a second, peak 0.40 GB; model built in 51.7 minutes, largest process 4.97 GB | one bit-exact top-level test passes | `make pnr-gate-top` |
| `make ci` on 8 cores | exit 0 in 2,154 s (35.9 minutes) on commit 757e37f, clean clone, empty home folder, with a simulator regression on four of the cores; not run again with the tests added since | about half an hour on 8 cores | `.ci/run` |
| `make ci` on 2 cores, clean clone, empty home folder | exit 0 in 2,997 s (50.0 minutes) on commit c84bd19, held to two cores while other work used the other six; 660 tests passed, 25 proofs, 66 mutant rows | 60 minutes | `.ci/run` under `taskset` on two cores |

The synthesis figures are by unit in the output of `make synth`, and the
excerpts of the last full run, made with the SK unit, are kept with the
tools.

## Regression

`make regress` was not run to its end on this release. Its parts were run
as the table shows, and the chain bench in the simulator stops at the limit
of 3,600 s that a run of a bench has, so with two or three parts it cannot
finish the bench's tests. The top-level and chain parts ran on commit
6054052, whose RTL differs from this release's only in assertions. The
later commits change assertions, bound checkers and tests, and the tests
that they add ran in the simulator as two rows below show.

| Part | Result | Measured by |
|---|---|---|
| Every unit bench in both simulators, the top-level and chain benches on Verilator, one test each in the simulator | see Measured results | `make test` (in `.ci/run`) |
| The chain's full-rate runs held back from CI, modes 1 and 2 of both input widths, on Verilator | 4 passed, 398 s | `make test REGRESS=1 BENCH=chain SIM=verilator` with those four tests |
| The top-level bench whole in the simulator, in four parts | 118 of the bench's 120 tests passed, 0 failed, `test_sk_largest_m_mode3` included. The fourth part reached the limit of 3,600 s before its last two tests (see the known issues), and those two, run apart, passed (48 s), so all 120 passed | `make test REGRESS=1 BENCH=top` with `SIM` set to the simulator, and the two tests with `COCOTB_TEST_FILTER` |
| The SK unit bench whole in the simulator, with `test_random_long` | 9 passed, `test_random_long` included, and `test_capture_timing` failing as in CI (a known failure), 192 s of CPU | `make test REGRESS=1 BENCH=sk` with `SIM` set to the simulator |
| The top-level tests of resets of one to four edges (`test_reset_edges.py`, 15 tests) in the simulator, on commit 72d35fe | 15 passed, 502 s of CPU | `make test BENCH=top` with `SIM` set to the simulator and those tests in `COCOTB_TEST_FILTER` |
| The chain tests of resets of one to three edges (`test_reset_edges.py`, 5 tests) in the simulator, on commit c84bd19 | 5 passed, 606 s of CPU | `make test BENCH=chain` with `SIM` set to the simulator and those tests in `COCOTB_TEST_FILTER` |
| The chain bench whole in the simulator | not run on this RTL; the last run, on the RTL before this round's mends, passed 16 of 36 tests and failed none before each of its three parts reached the limit of 3,600 s | `make test REGRESS=1 BENCH=chain` with `SIM` set to the simulator |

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

Every row but the adder tree's and the phasor's is from a run on the RTL of
this release, with every clock crossing bounded by 2,560 ps, made with
`make pnr UNIT=name PNR_CORES=4 PNR_THREADS=4` on an eight-core machine,
with the settings of the config left as they were. The aligner, the receiver
and the transmitter were laid out at commit 2e93dc1, three at once with
`PNR_CORES=2 PNR_THREADS=2`, and the other units at 1db9162. The RTL of the
release differs from those commits only in assertions, which are not
synthesized. `make synth` wrote the same netlist of the whole chip, byte for
byte, from the RTL of this release (commit 72d35fe) as from commit 9901327,
the last before the latest assertion changes. Every row is a full run of `make pnr`, and no ECO or metal
change was applied to any layout. The adder tree and the phasor keep their runs on the RTL of
release 1.0, whose logic is unchanged. Slacks are in ps at the WC and BC
corners, and times are wall seconds of synthesis, layout, equivalence and
gate level.

The SK unit holds no memory macro, and its gate-level test is
`test_bound_edges`, whose blocks sit on and next to each bound and the floor.

The receiver's lanes find their next ALIGN word with a masked priority
encoder over one mark per lane FIFO entry. Its setup slack on the link clock
is +906 ps at WC, and the worst link path of the synthesized netlist runs
from a lane FIFO's write pointer through that search into its word count
(+109 ps before buffering). The aligner's worst setup path at WC (+56 ps)
runs from its row tag input into the skew buffer's tick register, under the
input delay that the SDC gives every port.

The ingest holds 128 register files, because each antenna buffer is split
into two halves with their own macros for the 4-bit input. At 30 %
utilization the core is 391 um wide, and the 128 macros fit in 12 columns
with channels of 48 um, which route with no violation. Hold at BC is the
tightest figure (+8 ps). The ingest's gate-level test runs in 8-bit mode
only, so its 4-bit test of the split halves was also run on the routed
netlist, and it passes in 339 s
(`make build/pnr/ngp_ingest/gate.done ngp_ingest.gate_test=test_ingest.test_4bit_half_delays`).

| Unit | Cells | Area um2 | Util. | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence | Gate level | Times s |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ngp_adder_tree | 1,922 | 231 | 0.64 | +854 | +84 | +1,396 | +36 | 0 | 0 | proved | pass | 1, 133, 4, 15 |
| ngp_phasor | 11,795 | 1,710 | 0.53 | +710 | +41 | +1,756 | +12 | 0 | 0 | proved | pass | 5, 179, 16, 79 |
| ngp_ctrl | 51,034 | 6,012 | 0.32 | +678 | +45 | +918 | +16 | 0 | 0 | proved | pass | 5, 122, 11, 113 |
| ngp_branch_filter | 56,175 | 7,210 | 0.57 | +418 | +45 | +1,194 | +14 | 0 | 0 | proved | pass | 3, 98, 23, 13 |
| ngp_beam_lane | 47,102 | 5,736 | 0.27 | +565 | +41 | +1,267 | +11 | 0 | 0 | proved | pass | 3, 99, 15, 37 |
| ngp_model_engine | 61,608 | 18,308 | 0.38 | +323 | +5 | +737 | +9 | 0 | 0 | proved | pass | 10, 122, 15, 26 |
| ngp_tail | 60,590 | 9,698 | 0.56 | +458 | +41 | +1,229 | +11 | 0 | 0 | proved | pass | 6, 127, 14, 34 |
| ngp_ingest | 142,826 | 50,707 | 0.33 | +408 | +19 | +788 | +8 | 0 | 0 | proved | pass | 7, 265, 19, 507 |
| ngp_aligner | 101,285 | 85,149 | 0.32 | +56 | +33 | +1,032 | +15 | 0 | 0 | proved | pass | 5, 472, 9, 122 |
| ngp_link_tx | 27,945 | 7,777 | 0.54 | +1,302 | +22 | +1,525 | +9 | 0 | 0 | proved | pass | 5, 206, 11, 49 |
| ngp_link_rx | 40,219 | 10,630 | 0.54 | +906 | +31 | +1,023 | +10 | 0 | 0 | proved | pass | 9, 256, 17, 24 |
| ngp_sk | 72,047 | 9,911 | 0.53 | +539 | +35 | +1,019 | +6 | 0 | 0 | proved | pass | 9, 138, 23, 109 |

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
