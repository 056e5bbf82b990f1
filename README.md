# Bamberg-TCSPC

Bamberg-TCSPC is a direct time-of-flight histogramming and ranging processor for a 128-pixel
SPAD lidar receiver, written in SystemVerilog for ASAP7 at 450 MHz. It takes two photon
timestamps per cycle, builds a coarse and then a zoomed fine histogram per pixel in eight
SECDED-protected SRAM banks, finds two returns per pixel and writes checked, time-stamped
128-bit records into a host ring over an AXI4 write master. Registers, counters and the
interrupt queue sit behind a 32-bit APB4 slave.

```
   ev lanes x2 ──► ┌─────────┐ inc x2 ┌──────────────┐ scan words ┌───────────┐
   markers ──────► │ ingress │ ─────► │ accumulator  │ ─(half 0)─►│ peak      │
                   │         │ ◄───── │ 8 banks,     │            │ search    │
                   │ windows │  clip  │ SECDED,      │            └─────┬─────┘
                   └──┬───▲──┘        │ scan, clear  │                  │ ctx
              shots   │   │ phase     └──────────────┘ ─(half 1)─► ┌────▼─────┐
                   ┌──▼───┴──┐  drain, scan, clear                 │ fine     │
                   │sequencer│ ──────────────────────────────────► │ estimator│
                   └─────────┘                                     └────┬─────┘
                                                                        │ records
   APB4 ◄────────► ┌─────────┐  ctrl, status, events               ┌────▼─────┐
   irq_o ◄──────── │registers│ ◄─────────────────────────────────► │ result   │ ──► AXI4
                   │self-test│  last-good table reads, injection   │ store,   │
                   └─────────┘ ◄─────────────────────────────────► │ last-good│
                                                                   │ table    │
                                                                   └──────────┘
```

## Features

- Two event lanes per cycle (7-bit pixel, 14-bit time at 125 ps, even parity), no
  backpressure. Parity, pixel, window, phase and fine-window checks, each with a counter.
- Shot markers with sequence numbers. Lost markers mark the frame degraded and never move a
  phase boundary.
- Frames of coarse, gap and fine shots set by registers (400, 20 and 1,200 by default).
- Eight one-port histogram banks holding both halves, four saturating counters and a 22-bit
  clip count per word, a read-modify-write pipeline per bank with forwarding, in-flight
  merge and write-back hold, and a scan that delivers and clears a half at one word per
  cycle with a guaranteed slot in every 16 cycles.
- SECDED per macro column, with the physical address folded into the code, so a stuck
  address bit in any macro is reported as an address error.
- Coarse peak search: ambient estimate, four-tap matched filter, Poisson threshold of mean
  plus k standard deviations (k in Q4.4, compared on squares) and two windows per pixel.
- Fine estimator: background subtraction, up to two peaks per window with a merged flag,
  centroid interpolation with a sequential divider, walk correction from a 64-entry LUT,
  per-pixel offset, range in millimeters, intensity and confidence.
- Records of 128 bits with a CRC-8 check code, frame number and frame timestamp, written in
  16-beat INCR bursts with up to four outstanding, a write pointer that moves only after
  OKAY responses, threshold and overflow interrupts.
- A record age check at commit against a 14-bit maximum age per pixel, so no record leaves
  older than its limit, and a ring that halts on SLVERR, DECERR or a response that never
  comes, with the burst's address and the cause logged, until the host re-arms it.
- A last-good table of each pixel's newest good record in SRAM, every macro column under
  SECDED with the pixel index folded in, read over APB through a snapshot tagged with the
  pixel. Stale, corrupt, empty and mismatched reads return error words that no data word
  can equal, and every corrupt read is counted, a wrong record check code in a counter of
  its own.
- A wrap sweep at every half wrap of the 16-bit timestamp that marks table entries, queued
  records and held frame timestamps once they are a quarter wrap old, so an age never
  aliases.
- Recovery that loses a pixel, never the frame: ECC errors mark their pixel invalid,
  watchdogs on the peak search and the fine estimator give up only the pixel in progress,
  and every pixel of an aborted frame gets a record with cause sequence.
- Per-pixel 24-bit loss counters, so accepted events equal histogram counts plus counted
  losses for every pixel.
- A 16-deep interrupt queue with threshold, overflow, error and self-test classes, an error
  log read through a snapshot, and ECC injection on the histogram banks and the table.
- A host-started self-test that injects single-bit, double-bit, address, corrupt-entry and
  aged-entry faults and reports one pass bit per check. Every step is bounded to 8,192
  cycles, so a unit that never answers ends the self-test with a timeout and the step
  number, and its late answer is never taken for a later request.
- A C register header (`sw/bmb_tcspc_regs.h`), checked against the RTL by a test that reads
  every register at the header's addresses.
- Builds: default (128 pixels, 256 coarse bins, 128 fine bins, 12-bit counters), small
  (32, 128, 64, 10) and wide (128, 256, 128, 14).

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, file list `rtl/bmb_tcspc.f`, top `bmb_tcspc` |
| `dv/` | testbenches, models, tests, lint top, mutation scripts |
| `doc/` | specification and design documents (reStructuredText), start at `doc/index.rst` |
| `syn/` | elaboration, synthesis, layout and timing scripts |
| `sw/` | C register header `bmb_tcspc_regs.h` |

## Running

The test command, which CI runs on a clean clone, is

```
.ci/run
```

It installs NumPy and SciPy into a virtual environment under `build/`, and ccache with
apt-get when it is missing. It runs `make lint` first, then `make test`, `make coverage`,
`make elab`, `make formal` and `make mutant-proofs` in turn. `make mutants` starts together
with `make test` and runs beside it at the lowest priority (`nice -n 19`), so it takes only
the cores that the tests leave idle. Each stage prints its wall time as a line
`.ci/run: stage <name> passed in <seconds> s`, and a summary follows at the end. A failing
stage does not stop the others, and the run fails if any stage failed. `make test` runs one
test per core, each as soon as its own simulator is built, the longest first by
`dv/tests/durations.tsv`. `make mutants` runs one row per core, the longest first by
`dv/mutants/durations.tsv`, with the rows' C++ objects shared through ccache under
`build/ccache`. It counts a row as killed only once its test has passed unmutated, in
`make test` on the same sources or in a baseline run of its own (`doc/verification.rst`,
Mutation testing and Continuous integration). Verilator 5.052, slang, Yosys 0.69 with
read_slang and Python 3.11 must be on the path, and `make formal` and `make mutant-proofs`
need eqy and SymbiYosys.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall`, a Verilator pass with `SYNTHESIS` defined that fails on any synchronous use of an asynchronous reset, and slang, on each of the three builds (waivers in `dv/lint/verilator.vlt`, each with its reason) |
| `make test` | every unit and top-level test (list in `dv/tests/Makefile.inc`) |
| `make coverage` | line and branch coverage of the block and each unit, merged from the data files of the last `make test`, and the test plan's cover points; fails below 90% (exclusions in `dv/coverage/exclusions.tsv`, `doc/verification.rst`, Coverage) |
| `make formal` | the SymbiYosys proofs under `dv/formal/`, `FORMAL_JOBS` at a time |
| `make elab` | Yosys reads the default build and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each compiled once and run against its own test, `MUTANT_JOBS` at a time (`doc/verification.rst`, Mutation testing) |
| `make mutant-proofs` | the equivalence proofs behind waived test bugs, `dv/mutants/proofs/`, side by side |
| `make synth` | ASAP7 synthesis and OpenSTA timing at 450 MHz (outside CI) |
| `make pnr` | layout of each unit through routing, checked at the slow and the fast corner (`UNIT=<module>` for one, outside CI) |
| `make gate-reset` | the routed netlist of a laid-out unit in Icarus from all-X state through reset (outside CI) |

## Measured results

All figures are from the default build unless a build is named. Each names the make
target that measured it.

| Target (requirement) | Measured | Make target |
|---|---|---|
| No event lost at two events every cycle through a full 400-shot coarse phase | 0 dropped of 900,000 for uniform, one bin, every pixel in one bin, one pixel over all bins, strides 1 to 64, periodic, sunlight and retroreflector (670,498 counted clips); the same zero drops in the small build (retroreflector 674,339 clips) and the wide build (658,152 clips) | `make test-top-throughput`, `make test-top-small-throughput`, `make test-top-wide-throughput` |
| Coarse-to-fine turnaround for 128 pixels at most 16,384 cycles | 8,226 cycles | `make test-top-turnaround` |
| Range within 2 mm of the NumPy model on 10,000 single-target pixels | worst 0.573 mm over 10,112 pixels (12,635 returns). 9,974 pixels make every decision as the model does, worst 0.573 mm against it; 33 pixels (64 returns) pass only with the ambient moved one background step (see below), worst 0.524 mm against that model | `make test-fine` |
| Range of full-block frames against the NumPy model | worst 0.544 mm over 290 pixels, of which 114 pass only with the moved ambient (worst 0.541 mm) and 176 agree with the unmoved model (worst 0.544 mm); small build worst 0.540 mm over 166 pixels, wide build 0.550 mm over 289 | `make test-top-model`, `make test-top-small-model`, `make test-top-wide-model` |
| Accepted events equal histogram counts plus counted losses, per pixel | exact in every top-level test, including 2,844,000 events into one fine bin (2,695,905 clipped) | `make test-top-clip_fine` and the other top-level tests |
| Histogram scan | 8,198 cycles for 8,192 words; clear of one half 1,025 cycles | `make test-accum` |
| Every single-bit SRAM error corrected, double-bit and stuck address bits flagged, no wrong range delivered as good (histogram banks) | 234 single-bit flips over every bit of the three macro columns, the 186 in used bits corrected with exact records; 1,395 double-bit errors (every pair of used bits) and 176 stuck row address bits (11 bits, stuck at 0 and 1, on each bank) each flag their pixel within the frame with cause ECC; every other record exact. Small build: 156 flips, 152 corrected, 1,406 double-bit errors in 44 frames all flagged. Wide build: 234 flips, 198 corrected, 1,584 double-bit errors all flagged | `make test-top-inject_single`, `make test-top-inject_double`, `make test-top-inject_address_0` to `_7`, the `small-` and `wide-` forms of the first two, `make test-accum` |
| The same faults armed by the host through `INJECT` | a single-bit, a double-bit and a folded-address fault on chosen banks and rows, armed in a frame and while idle: 2 corrected with exact records, 5 flagged with cause ECC within the frame, every other record of 1,024 exact, the error log's kind, bank, row, slice, half, pixel, frame and syndrome as specified; ARM one-shot and held back through a self-test | `make test-top-host_inject`, `make test-top-host_inject_arm`, `make test-top-host_inject_meet` |
| The same for the last-good table | 768 single-bit faults read back exact; 6,048 double-bit faults and 42 stuck row address bits (7 bits, 0 and 1, three columns) read CORRUPT; no wrong record read as good. Through `LG_INJECT`: one bit read back exact, two bits and a folded pixel bit read CORRUPT, counted as specified. A wrong record check code under a clean or corrected code reads CORRUPT and is counted in `TABLE_CHECK_ERRORS` | `make test-top-table_inject`, `make test-top-host_lg_inject`, `make test-top-table_check_count` |
| An unrefreshed table entry reads STALE after its first mark | STALE on every one of 169 reads through five sweeps at `TS_PRESCALE` 0, with reads and self-tests competing | `make test-top-sweep_stale` |
| No record leaves or reads good beyond its age limit | 896 records with a small `MAX_AGE`: 185 sent, 711 dropped for age (401 marked by the sweep first), every W beat and every table read within its limit | `make test-top-age_long` |
| Every pixel of an aborted frame gets one record | 6 aborts (backward and forward jumps in each phase), 768 records with cause sequence, both invariants exact across them | `make test-top-abort_phases` |
| Disable in each phase finishes the last frame | every pixel of the last frame gets one record, the tail ends 16,000 to 18,000 cycles after the end marker; exact records after a calibration change and a self-test | `make test-top-disable_phases` |
| A stream on one bank loses only counted events and the previous estimation meets its deadline | 109,030 of 144,000 events dropped, all counted; no deadline missed | `make test-top-single_bank` |
| Self-test | every pass bit set in 176 cycles on an idle block. An answer held back ends it after 8,192 cycles of its step with TIMEOUT and STEP (0x0000_0006 in a maintenance step, 0x0006_0706 in a table step); the late answer is dropped and the next self-test passes | `make test-top-selftest`, `make test-top-selftest_timeout` |
| Lost markers move no phase boundary | lost markers at every frame boundary, two and three in a row, across the sequence wrap and with re-grids: every record exact with the degraded flag of its frame, both invariants exact, `SHOTS_LOST` and `DEGRADED_FRAMES` as the model has them | `make test-top-lost_markers`, `make test-top-marker_wrap`, `make test-top-regrid` |
| Corner cases in the small and wide builds | a return in the first and the last coarse bin, two targets in one coarse bin, a saturated retroreflector bin with 10-bit and 14-bit counters and its clip count, an ECC error during the peak search: every record exact against the model, both invariants exact | `make test-top-small-corners` and the `small-` and `wide-` forms of `corners`, `two_bin`, `clip_fine`, `ecc_mid_search` |
| 450 MHz in ASAP7 (slow corner, before placement) | met: worst setup slack +56.8 ps (result store, the wrap sweep's time to the table's stale marks), 0 failing endpoints of 47,048; every output from a flop; 362,484 cells, 128,193 um^2 with 27 macros; worst slack and cells of every unit in the report | `make synth` |
| Layout of each unit at 450 MHz: every net routed, no DRC violation, no negative setup or hold slack at the slow and the fast corner | `bmb_seq` of this release clean: 0 unrouted nets, 0 violations, worst setup +446.0 ps (WC) and +1,077.3 ps (BC), worst hold +17.1 ps (WC) and +18.8 ps (BC), 6,515 cells, 843 um^2. `bmb_peak` clean: 0 unrouted nets, 0 violations, worst setup +319.6 ps (WC) and +792.4 ps (BC), worst hold +34.3 ps (WC) and +29.1 ps (BC), 31,963 cells, 4,287 um^2. `bmb_regs` as it stood before the register changes of the last two releases clean: worst setup +564.4 ps (WC), worst hold +37.0 ps (BC), 32,872 cells. Other units not laid out | `make pnr UNIT=bmb_seq`, `make pnr UNIT=bmb_peak`, `make pnr UNIT=bmb_regs` |
| Every output of a laid-out unit known after reset from an all-X start, gate level | `bmb_seq`: all 20 outputs (266 bits) known; `bmb_peak`: all 5 outputs (71 bits) known; `bmb_regs`: all 10 outputs (3,604 bits) known | `make gate-reset UNIT=bmb_seq`, `make gate-reset UNIT=bmb_peak`, `make gate-reset UNIT=bmb_regs` |
| Every deliberate test bug killed or proved equivalent, at most two waived by argument | 33 rows: 28 killed, 2 proved equivalent (M0029, M0030), 2 waived by argument (M0008, M0010), 1 known survivor (M0033) | `make mutants`, `make mutant-proofs` |
| 90% of lines and branches of the RTL, block and each unit, and every cover point of the test plan | block 97.6% of lines and 97.3% of branches; ingress 100.0/100.0, accumulator 97.0/99.4, peak search 100.0/100.0, fine estimator 96.3/94.2, sequencer 99.5/99.3, result store 97.0/100.0, registers 98.9/97.3 (lines/branches %, 79 tests over the three builds, no exclusion); 52 of 53 cover points hit, `cover_sweep_queued_record` missed (known issues) | `make coverage` after `make test` |
| Formal proofs at small sizes: order, nothing lost or duplicated, progress | proved by induction: `bmb_fifo` (depths 1, 3 and 4), `bmb_skid`, one ingress lane (accepted equal forwarded plus dropped), the interrupt queue (order, no loss with room, LOST at a full queue) and the ring writer (pointer moves only on OKAY, no burst across 4 KB or the ring's end, AW and W beat counts agree, at most four outstanding, with one assumption beyond the specification, see known issues); no proof of the histogram bank | `make formal` |
| CI within half an hour on eight cores | not met: about 3,100 s (52 min) on a fresh clone with an empty HOME, with the mutant rows beside the tests: lint 9 s, test 2,047 s (79 tests; three top-level compiles of about 900 s and 1,800 s of CPU each; the tests take about half as long again as before with coverage and the new assertions, 520 s against 321 s for `test-top-throughput`), coverage 6 s, elab 19 s, mutants done 3,084 s after the start (33 rows, 6,625 s of CPU). In that run `make formal` and `make mutant-proofs` failed, the first by time-out at the lowest priority and the second on a runner fault; both now run after the tests and passed on their own (188 s, and 238 s and 159 s) | `.ci/run`, `make formal`, `make mutant-proofs` |

The accuracy comparison accepts a record that matches the model with the ambient moved by
one background step where the floored fixed-point background falls on the other side of a
decision (see the fine estimator's Testbench files section). The range must still be within
2 mm.

## Known issues

- A stream constructed to put two distinct words per cycle into one histogram bank loses
  events, because a one-port bank cannot serve four accesses per cycle. Every loss is
  counted, so the per-pixel invariant holds (675,993 of 900,000 dropped in
  `make test-top-throughput`, 675,095 and 675,992 in the small and wide builds). Lifting it
  would need a private one-read-one-write copy per lane, four times the SRAM.
- `make synth` was last run before the accumulator bank's SECDED logic and the sequencer's
  frame and job logic moved into modules of their own, and before the self-test step bound
  and the table check-code counter of this release. Its +56.8 ps margin is thin for the
  wire delay placement will add: the wrap sweep's time register in the result store drives
  42 loads on one net without buffers before placement. `make synth` is synthesis and
  static timing before placement, with an ideal clock and no wire parasitics, at the slow
  corner only.
- The record check code (`bmb_pkg::record_check`) maps to a long serial XOR chain in some
  synthesis runs. A timing estimate of the result store alone gave it +57 ps, which
  `make synth` of the whole block did not show. It could be written as XOR reductions over
  constant masks.
- The histogram bank has no formal proof. k-induction gave counterexamples from
  unreachable states and then stalled, and PDR ran for 15 minutes without a verdict (Formal
  proofs document, Histogram bank). Its properties (nothing lost or counted twice on a
  tracked row, the scan slot) run as assertions in every simulation of the accumulator.
- Clearing `ENABLE` again while the ring writer waits to re-arm lets an OKAY response of a
  burst of the previous ring move `RING_WPTR` of the new ring, although none of its records
  has been written. The ring proof found it, and it assumes `ENABLE` stays set through that
  wait. The Result store document does not say what a cut-short wait does.
- By reading the code, a queue read issued just before a scan starts is not blocked and
  evicts the hold stage into the next scan slot, so the first request of that scan can wait
  about 18 cycles, over the 16 that the Accumulator document states. No test has shown it,
  and the bank's slot assertion leaves out exactly that slot.
- Two deliberate faults of the proofs were not shown to fail: a burst that ignores its
  16-slot group (bounded model checking past 1,200 s without reaching the crossing) and a
  LOST bit not set at a full interrupt queue (only the induction step fails, because 16
  entries take more steps than the base case).
- The cover point `cover_sweep_queued_record` (a wrap sweep marking a record that waits in
  the result store) is hit by no test, because no test holds a record there for a quarter
  wrap. `make coverage` lists it in `COVERAGE_KNOWN_MISSED`.
- Layout (`make pnr`, unit by unit, see the Layout document): `bmb_seq` and `bmb_peak` of this release and `bmb_regs` as it stood two releases ago have a clean layout, and no other unit has been laid out. The block has
  not been assembled from units, and no functional test runs on a gate-level netlist;
  `make gate-reset` only checks that a laid-out unit's outputs are known after reset.
- The ingress is large (about 88,000 cells), mostly the window table with four read ports
  and the loss counters with three update ports.
- The maintenance port waits behind accumulation, clear and scan, so under continuous
  traffic to one word it can wait without bound. It is meant for an idle block. A host
  maintenance request has no bound of its own, so one whose response never came would keep
  `MAINT_STATUS.BUSY` set until reset, and every later self-test would time out in step 0.
- The ring response watchdog forgets timed-out bursts and keeps a 7-bit count of the
  responses still owed. If such a response never comes, the response of a later burst is
  taken for it.
- The ring writer commits one record per cycle with an idle cycle between bursts, so a
  stream of one record every cycle fills the record queue, and its drops are counted in
  `RING_DROP_FIFO`. Deadline records leave the fine estimator at one per cycle and can do
  this behind a slow interconnect (12 of 119 deadline records of one frame in
  `make test-top-regrid`). Sequence records of aborted frames are paced at one in four
  cycles for this reason.
- A pixel with an uncorrectable histogram word adds that word's clip count, which is not
  trusted, to its `LOSS` counter (524,304 in `make test-top-ecc_mid_search`, 155 million in
  `make test-top-small-inject_double`). The pixel is flagged and its record carries cause
  ECC, so no range is wrong, but its `LOSS` value is meaningless for that frame. The
  specification does not say what the scan reports for such a word.
- In the small build a 64-tick fine window covers only the middle half of a 128-tick coarse
  bin, so a return in the outer quarter of a coarse bin near either end of the range gets
  no fine measurement. The small build's tests place their targets inside the windows.
- Reads that wait for another unit (LOSS, CONTEXT, `LG` word 0) and writes to idle-only
  registers end a cycle after their answer or check, because every APB output comes from a
  flop (Registers document, Bus behaviour). The tests check the values and PSLVERR of these
  transfers but not their number of wait states.
- `make test-top-selftest_timeout` holds a table answer back by forcing a signal inside the
  block, as the Registers document (Self-test, Testing the timeout) describes. In
  Verilator the force also holds the result store, whose own read-bound assertion then
  fires, so the test turns every assertion of the design off from the force to its release.
  A maintenance request still open at the accumulator after a timeout is not reached by the
  test, and `make test-top-peak_give_up` also forces internal signals.
- Four of the 33 deliberate test bugs survive every test and are waived as equivalent. Two
  are waived by argument (M0008, M0010). Two are proved equivalent by `make mutant-proofs`:
  M0029, a flipped reset value of the sequencer's frame-end flag, by a Yosys `sat` miter of
  both copies of the sequencer from reset (every build), and M0030 by eqy in the default
  build only, so the small build is not covered. M0015 is caught only from one random
  power-up state among the 128 extra seeds of `make test-top-reset_first`.
- M0033, which drops the self-test's own injection while an abandoned request is pending,
  survives and is listed in `dv/mutants/known_survivors.tsv`: the timeout test runs with
  the design's assertions off while it holds the answer, and it does not judge whether the
  late write carries its fault.
- Some outcomes are left open by the specification and not judged by the tests: which
  `INJECT` value applies when one is changed while an arm is pending, an ARM write that lands
  after the altered write but before the report, `INJECT_CTRL.SLICE` 3, and the degraded
  flag of a frame degraded only by shots lost before its re-grid (Verification document,
  Not covered).
- `rtl/bmb_regs.sv` has 620 lines of logic before its assertions, over the 600 at which the
  other files were split.
- `.ci/run` takes about 52 minutes on an eight-core machine, over the half hour. The
  three top-level compiles take about 1,800 s of CPU each and the 79 tests about 8,900 s,
  half as long again as before they were compiled with coverage and the new assertions;
  which of the two costs more was not measured. The mutant rows now run beside the tests at
  the lowest priority with their C++ shared through ccache, and they end about 17 minutes
  after the tests. The last full `.ci/run` used the earlier stage order, in which
  `make formal` and `make mutant-proofs` ran beside the tests and failed. Both passed on
  their own after they were moved behind the tests (Verification document, Continuous
  integration).