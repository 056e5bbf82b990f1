# Bamberg-TCSPC

Bamberg-TCSPC is a direct time-of-flight histogramming and ranging processor for a 128-pixel
SPAD lidar receiver, written in SystemVerilog for ASAP7 at 450 MHz. It takes two photon
timestamps per cycle, builds a coarse and then a zoomed fine histogram per pixel in eight
SECDED-protected SRAM banks, finds two returns per pixel and writes checked, time-stamped
128-bit records into a host ring over an AXI4 write master. Registers, counters and the
interrupt queue sit behind a 32-bit APB4 slave.

Version: 1.0 release candidate. Every feature is built and no hang is known. Release 1.0
waits for a fix of the loss count (`LOSS` is cleared only by reset) and new layouts of the peak search and the ingress under the flow settings of this release, see
Known issues.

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
  cycle. The scan and the maintenance port each own one slot in every 16 cycles of every
  bank, so a maintenance read is answered within 24 cycles under any traffic, a running
  clear included. Maintenance writes are taken only on an idle, disabled block, because
  every histogram row is live while frames run.
- SECDED per macro column, with the physical address folded into the code, so a stuck
  address bit in any macro is reported as an address error.
- Coarse peak search: ambient estimate, four-tap matched filter, Poisson threshold of mean
  plus k standard deviations (k in Q4.4, compared on squares) and two windows per pixel.
- Fine estimator: background subtraction, up to two peaks per window with a merged flag,
  centroid interpolation with a sequential divider, walk correction from a 64-entry LUT,
  per-pixel offset, range in millimeters, intensity and confidence.
- Records of 128 bits with a CRC-8 check code, frame number and frame timestamp, written in
  16-beat INCR bursts with up to four outstanding, a write pointer that moves only after
  OKAY responses, threshold and overflow interrupts. The fine estimator holds each record
  until the result store has room, so a slow interconnect delays records and drops none
  until the run's processing deadline.
- A record age check at commit against a 14-bit maximum age per pixel, so no record leaves
  older than its limit, and a ring that halts on SLVERR, DECERR or a response that never
  comes, with the burst's address and the cause logged, until the host re-arms it. W beats
  are offered with their AW, so a slave may wait for either channel. A re-armed ring waits
  for the response of every earlier burst (`STATUS.RING_REARM`), so no response is ever taken
  for a burst of another ring.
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
  number, and its late answer is never taken for a later request. A host maintenance
  request has the same bound and ends with `MAINT_STATUS.TIMEOUT` and a WATCHDOG event.
- A C register header (`sw/bmb_tcspc_regs.h`), checked against the RTL by a test that reads
  every register at the header's addresses.
- Builds, each reported in `BUILD` with its fine bin width and with its own `FINE_SCALE`
  reset value: default (128 pixels, 256 coarse bins, 128 fine bins of 1 tick, 12-bit counters),
  small (32, 128, 64 of 4 ticks, 10) and wide (128, 256, 128 of 1 tick, 14). In every build
  a fine window spans two coarse bins and is centred on its coarse bin.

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
the cores that the tests leave idle. The job counts come from the cores that the run may
use (its affinity mask, so `taskset -c 0,1 .ci/run` runs two jobs at a time). Each stage
prints its wall and CPU seconds as a line `.ci/run: stage <name> passed, <s> s wall, <s> s
CPU`, and a summary with the core count follows at the end. A failing stage does not stop
the others, and the run fails if any stage failed. `make test` runs one test per core, each as soon as its own simulator is built, the longest first by
`dv/tests/durations.tsv`. `make mutants` runs every row of the table, one per core, the
longest first by `dv/mutants/durations.tsv`, each against the shortest run that kills it
(a whole test or one run of a unit test), with the rows' C++ objects shared through ccache
under `build/ccache`, and ends with the counts of killed, proved, argued and surviving
rows. It counts a row as killed only once its test has passed unmutated, in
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
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` and the reported faults of `dv/mutants/reported.tsv`, each compiled once and run against its own test, `MUTANT_JOBS` at a time (`doc/verification.rst`, Mutation testing) |
| `make mutant-proofs` | the equivalence proofs behind waived test bugs, `dv/mutants/proofs/`, side by side |
| `make synth` | ASAP7 synthesis and OpenSTA timing at 450 MHz (outside CI) |
| `make pnr` | layout of each unit through routing, checked at the slow and the fast corner (`UNIT=<module>` for one, outside CI). The block is laid out unit by unit: `bmb_ingress`, `bmb_fine`, `bmb_result` and `bmb_regs`, each over 40,000 cells in `make synth`, at the small build, the accumulator as one of its eight banks (`bmb_accum_bank`), and `bmb_peak` and `bmb_seq` whole at the default build (Layout document) |
| `make port-paths` | each unit's paths from an input port to an output port that pass no flop, which get port budgets of their own in `syn/bmb_tcspc.sdc` (`UNIT=<module>` for one, outside CI) |
| `make gate-reset` | the routed netlist of a laid-out unit in Icarus from all-X state through reset (outside CI) |
| `make gate-sim` | the netlist of `make synth` runs `test-top-smoke` in Verilator with the ASAP7 cell models and the testbench's SRAM models (`make gate-sim-rtl`: the same gate testbench on the RTL; outside CI) |
| `make gate-reset-top` | the netlist of `make synth` in Icarus from all-X state through reset, every control output known afterwards (outside CI) |
| `make check-result-copies` | Yosys synthesis of the result store alone, failing unless every copy of the wrap sweep's time register is kept (outside CI) |

## Measured results

All figures are from the default build unless a build is named. Each names the make
target that measured it.

| Target (requirement) | Measured | Make target |
|---|---|---|
| No event lost at two events every cycle through a full 400-shot coarse phase | 0 dropped of 900,000 for uniform, one bin, every pixel in one bin, one pixel over all bins, strides 1 to 64, periodic, sunlight and retroreflector (670,681 counted clips); the same zero drops in the small build (retroreflector 674,037 clips) and the wide build (658,170 clips) | `make test-top-throughput`, `make test-top-small-throughput`, `make test-top-wide-throughput` |
| Coarse-to-fine turnaround for 128 pixels at most 16,384 cycles | 8,229 cycles (a scan started in the last three phases of the port schedule waits for its first slot); after a processing deadline, with the previous frame's fine job starting with its scan stopped: 9,423 and 8,226 cycles | `make test-top-turnaround`, `make test-top-turnaround_late` |
| Range within 2 mm of the NumPy model on 10,000 single-target pixels | worst 0.573 mm over 10,112 pixels (12,635 returns). 9,974 pixels make every decision as the model does, worst 0.573 mm against it; 33 pixels (64 returns) pass only with the ambient moved one background step (see below), worst 0.524 mm against that model | `make test-fine` |
| Range of full-block frames against the NumPy model | worst 0.544 mm over 290 pixels, of which 114 pass only with the moved ambient (worst 0.541 mm) and 176 agree with the unmoved model (worst 0.544 mm); small build (4-tick fine bins) worst 0.732 mm over 184 pixels, wide build 0.550 mm over 289. The fine estimator's own small-build cases: worst 0.777 mm | `make test-top-model`, `make test-top-small-model`, `make test-top-wide-model`, `make test-fine` |
| A target anywhere in a coarse bin gets its fine record | one target per pixel stepped across a coarse bin in sub-tick steps, the first and last coarse bin of the window included, every record within 2 mm of the NumPy model: 256 records, worst 0.546 mm; small build 160 records, 0.734 mm; wide build 256 records, 0.546 mm | `make test-top-step`, `make test-top-small-step`, `make test-top-wide-step` |
| Accepted events equal histogram counts plus counted losses, per pixel | exact in every top-level test, including 2,844,000 events into one fine bin (2,695,905 clipped) | `make test-top-clip_fine` and the other top-level tests |
| Histogram scan | 8,198 cycles for 8,192 words (up to 3 more for a start in phases 13 to 15 of the port schedule); clear of one half 1,025 cycles | `make test-accum` |
| Maintenance under a two-lane stream into its bank, answered within 24 cycles of being taken (26 from GO to DONE), a running clear included | longest 18 cycles (one-bank stream) and 21 (one-word stream) in the unit test; on an idle port every write answered 2 cycles and every read 5 cycles after the take (512 accesses per build, every bank, all 16 phases); during a clear every grant in the first maintenance slot, the clear one cycle longer per slot taken; at the top level 18 reads under traffic, longest 21 cycles from take to answer and 24 from GO to DONE, every read right and the per-pixel invariant exact | `make test-accum`, `make test-top-maint_stream` |
| No event lost under back-to-back host maintenance reads to one bank | uniform and one-bin streams, each through a full 400-shot coarse phase at two events every cycle, with 14,667 and 14,457 host reads of four words of the one-bin word's bank: 0 dropped of 900,000 in each, every read inside its word's events, longest 23 cycles from take to answer and 26 from the GO setup to the poll that saw DONE | `make test-top-maint_throughput` |
| A host maintenance request whose answer never comes | ends after 8,192 cycles of BUSY with DONE and TIMEOUT and one WATCHDOG vector, writes refused while PENDING, a later self-test passes | `make test-top-maint_timeout`, `make test-top-selftest_timeout` |
| Maintenance writes refused while frames run | `MAINT_CTRL` GO with WRITE (normal and raw) to bank 0 rows 0 and 1,024 in the coarse, gap and fine phases: PSLVERR every time, every record exact against the model, reads in each phase DONE within the bound | `make test-top-maint_write_busy` |
| No record lost to a slow interconnect | re-grid stream behind the slow interconnect: 1,024 records in the ring, `RING_DROP_FIFO` 0 (12 lost before the record sources waited); AWREADY held low for 20,000 cycles in the fine estimation: 384 records, none lost, each as the model has it | `make test-top-regrid`, `make test-top-awready_stall` |
| A stall past the run's processing deadline drops only the run's last records, each counted | AWREADY held low from a quarter of frame 0's records to fine shot 12 of frame 2: frame 0 leaves 49 records in the ring, 63 in `RING_DROP_FIFO` (its last ones) and 16 in `RING_DROP_AGE`; frame 1 128 deadline records in the ring; frames 2 to 4 complete with cause 0; 450 records and 190 deadline records equal to the model, no W beat beyond its age limit | `make test-top-awready_late` |
| No deadlock with an AXI4 slave that waits for one write channel before the other | AWREADY only with WVALID, WREADY only after AWVALID, and both: 93, 191 and 94 bursts, 768 records in the ring, every one exact, none dropped | `make test-top-axi_wfirst` |
| No response of an earlier ring moves the new ring's pointer | two bursts answered OKAY after ENABLE was cleared, set and cleared again during the re-arm wait: `RING_WPTR` stays 0, later frames exact | `make test-top-ring_rearm_disable`, `make test-result` |
| `LOSS` counts only trusted values | `LOSS` of every pixel, flagged ones included, equal to the testbench's drops plus the clips of words read clean in the ECC campaigns of all three builds | `make test-top-ecc_mid_search`, `make test-top-inject_double`, `make test-top-inject_single` and their `small-` and `wide-` forms |
| Every single-bit SRAM error corrected, double-bit and stuck address bits flagged, no wrong range delivered as good (histogram banks) | 234 single-bit flips over every bit of the three macro columns, the 186 in used bits corrected with exact records; 1,395 double-bit errors (every pair of used bits) and 176 stuck row address bits (11 bits, stuck at 0 and 1, on each bank) each flag their pixel within the frame with cause ECC; every other record exact. Small build: 156 flips, 152 corrected, 1,406 double-bit errors in 44 frames all flagged. Wide build: 234 flips, 198 corrected, 1,584 double-bit errors all flagged | `make test-top-inject_single`, `make test-top-inject_double`, `make test-top-inject_address_0` to `_7`, the `small-` and `wide-` forms of the first two, `make test-accum` |
| The same faults armed by the host through `INJECT` | a single-bit, a double-bit and a folded-address fault on chosen banks and rows, armed in a frame and while idle: 2 corrected with exact records, 5 flagged with cause ECC within the frame, every other record of 1,024 exact, the error log's kind, bank, row, slice, half, pixel, frame and syndrome as specified; ARM one-shot and held back through a self-test | `make test-top-host_inject`, `make test-top-host_inject_arm`, `make test-top-host_inject_meet` |
| The same for the last-good table | 768 single-bit faults read back exact; 6,048 double-bit faults and 42 stuck row address bits (7 bits, 0 and 1, three columns) read CORRUPT; no wrong record read as good. Through `LG_INJECT`: one bit read back exact, two bits and a folded pixel bit read CORRUPT, counted as specified. A wrong record check code under a clean or corrected code reads CORRUPT and is counted in `TABLE_CHECK_ERRORS` | `make test-top-table_inject`, `make test-top-host_lg_inject`, `make test-top-table_check_count` |
| An unrefreshed table entry reads STALE after its first mark | STALE on every one of 169 reads through five sweeps at `TS_PRESCALE` 0, with reads and self-tests competing | `make test-top-sweep_stale` |
| No record leaves or reads good beyond its age limit | 896 records with a small `MAX_AGE`: 185 sent, 711 dropped for age (401 marked by the sweep first), every W beat and every table read within its limit | `make test-top-age_long` |
| A record that waits a quarter wrap in the result store is marked and never sent | AWREADY held low and the records 16,391 ticks old at the sweep: 33 records waited in the queue, of which the commit point can have dropped 10 for age before the mark; `SWEEP_MARKED` 62, at least the 34 table entries and 23 queued records that must have been marked; none of the 127 records behind the one committed burst sent, all 127 in `RING_DROP_AGE` | `make test-top-sweep_queued` |
| Every pixel of an aborted frame gets one record | 6 aborts (backward and forward jumps in each phase), 768 records with cause sequence, both invariants exact across them | `make test-top-abort_phases` |
| Disable in each phase finishes the last frame | every pixel of the last frame gets one record, the tail ends 16,000 to 18,000 cycles after the end marker; exact records after a calibration change and a self-test | `make test-top-disable_phases` |
| A stream on one bank loses only counted events and the previous estimation meets its deadline | 109,030 of 144,000 events dropped, all counted; no deadline missed | `make test-top-single_bank` |
| Self-test | every pass bit set in 176 cycles on an idle block. An answer held back ends it after 8,192 cycles of its step with TIMEOUT and STEP (0x0000_0006 in a maintenance step, 0x0006_0706 in a table step); the late answer is dropped, a late write of a maintenance step keeps its fault, and the next self-test passes, with every design assertion on. Started at each of the 21 cycles from 70 to 50 before a wrap sweep at `TS_PRESCALE` 0, it reads 0x0000_3F02 every time | `make test-top-selftest`, `make test-top-selftest_timeout`, `make test-top-selftest_sweep` |
| Lost markers move no phase boundary | lost markers at every frame boundary, two and three in a row, across the sequence wrap and with re-grids: every record exact with the degraded flag of its frame, both invariants exact, `SHOTS_LOST` and `DEGRADED_FRAMES` as the model has them | `make test-top-lost_markers`, `make test-top-marker_wrap`, `make test-top-regrid` |
| Corner cases in the small and wide builds | a return in the first and the last coarse bin, two targets in one coarse bin, a saturated retroreflector bin with 10-bit and 14-bit counters and its clip count, an ECC error during the peak search: every record exact against the model, both invariants exact | `make test-top-small-corners` and the `small-` and `wide-` forms of `corners`, `two_bin`, `clip_fine`, `ecc_mid_search` |
| 450 MHz in ASAP7 (slow corner, before placement) | met on commit 59b7bbf: worst setup slack +110.1 ps (a bank's hold stage, from the correct stage's valid through the saturating add into the hold word), 0 failing endpoints of 50,216; worst slack into each unit: accumulator +110.1 ps, result store +242.9, registers +299.0, peak search +331.9, fine estimator +437.4, sequencer +592.3, ingress +710.4, top-level ports +1,385.2; 378,770 cells, 130,736.8 um^2 with 27 macros; the worst path and cells of every unit in the report and the Synthesis document (Results) | `make synth` |
| Layout of each unit at 450 MHz: every net routed, no DRC violation, no negative setup or hold slack at the slow and the fast corner | under unit port budgets that add up to the period on every crossing, 0 unrouted nets and 0 violations in each of: `bmb_regs` (small build) setup +5.6 ps (WC) and +114.5 ps (BC), hold +11.4 and +33.4; `bmb_fine` (small build) setup +26.6 and +206.4, hold +18.6 and +27.6; `bmb_seq` setup +15.7 and +177.2, hold +24.2 and +14.3; `bmb_accum_bank` with its three macros setup +191.2 and +662.6, hold +26.0 and +21.7; `bmb_result` (small build) with its three macros setup +5.3 and +207.0, hold +47.4 and +12.2; `bmb_peak` and `bmb_ingress` not laid out again under the flow settings of this release (known issues). No clock uncertainty or derate in these slacks (Layout document, Results) | `make pnr UNIT=<unit>` |
| The synthesized netlist passes a top-level test | `test-top-smoke` on the netlist of `make synth` (RTL of commit 49cef2a): 384 records in the ring, every one equal to the model, 15,849 accepted events, no drop or clip, 376,042 cycles; on the small build's netlist 96 records, every one equal to the model, 3,848 accepted events; the records are judged at the ring, the channels inside the block are not watched | `make gate-sim`, `make gate-sim SYNTH_BUILD=small` |
| Every output known after reset from an all-X start, gate level | whole block, netlist of `make synth` (RTL of commit 49cef2a): all 6 control outputs (AXI valids and ready, `pready_o`, `pslverr_o`, `irq_o`) and all 19 outputs known 4 cycles after reset, 11 of 19 X before it, and the same on the small build's netlist; on the layouts of this release, all outputs known after reset: `bmb_seq` 21 (268 bits), `bmb_regs` 15 (5,625 bits), `bmb_fine` 7 (200 bits), `bmb_accum_bank` 20 (242 bits), `bmb_result` 27 (628 bits) | `make gate-reset-top`, `make gate-reset UNIT=<unit>` |
| Every deliberate test bug killed or proved equivalent, at most two waived by argument | the whole table of 39 rows in `.ci/run`: 35 killed, 2 proved equivalent in every build (M0008 by eqy, M0029 by a Yosys `sat` miter, both proved again by `make mutant-proofs`), 2 waived by argument (M0010, and M0030 in the small build only; M0030 is proved by eqy in the default and wide builds), 0 survived, 0 build errors, 0 time-outs, 2,118 s of CPU with the reported fault below. The one reported fault (`dv/mutants/reported.tsv`) is killed by `test-top-ring` | `make mutants`, `make mutant-proofs` |
| 90% of lines and branches of the RTL, block and each unit, and every cover point of the test plan | block 97.0% of lines and 97.5% of branches; ingress 100.0/100.0, accumulator 97.7/99.6, peak search 100.0/100.0, fine estimator 96.3/94.2, sequencer 99.5/99.3, result store 97.0/100.0, registers 98.3/97.4 (lines/branches %, no exclusion), over all 108 tests; every cover point of the test plan hit, `cover_sweep_queued_record` once (`make test-top-sweep_queued`) | `make coverage` after `make test`, in `.ci/run` |
| Formal proofs at small sizes: order, nothing lost or duplicated, progress | proved by induction: `bmb_fifo` (depths 1, 3 and 4), `bmb_skid`, one ingress lane (accepted equal forwarded plus dropped), the interrupt queue (order, no loss with room, LOST at a full queue) and the ring writer (pointer moves only on OKAY, no burst across 4 KB or the ring's end, AW and W beat counts agree with W allowed ahead of the AW handshake, at most four outstanding, and no response of an earlier ring moves the pointer or the sent count, with no assumption on ENABLE); the record check code as masked parities equal to the bit-serial CRC-8 for every body; the histogram bank at its smallest build (four rows, a queue of 4, 6-bit counters): the scan slot (granted in its phase, no wait of 16 cycles), the maintenance slot (the bank's share of the 24-cycle bound), the queue bookkeeping of a tracked row, the ECC path of that row, the word lemmas of the saturating add and the word properties (a scan read of the row returns every increment pushed before its grant, and counters plus clip count equal the increments pushed), by induction | `make formal` in `.ci/run`: 10 of 10 proofs passed in 78 s on eight cores (`bank` 78 s, `bank_lemma` 45 s, `bank_word` 18 s) |
| CI within half an hour on eight cores and 90 minutes on two | not met: on four of eight cores (`taskset`), on a fresh clone with an empty HOME and a layout sharing the machine, passed in 3,875 s (64.6 min) and 12,561 s of CPU: lint 12 s, test 2,319 s wall and 9,109 s CPU, coverage 5 s, elab 9 s, formal 74 s, mutant-proofs 238 s, and the mutant rows beside the tests ended 3,863 s after their start (2,626 s CPU). Two cores: not measured; at least 6,280 s (105 min) from that CPU total, over the limit (known issues) | `.ci/run` |

The accuracy comparison accepts a record that matches the model with the ambient moved by
one background step where the floored fixed-point background falls on the other side of a
decision (see the fine estimator's Testbench files section). The range must still be within
2 mm.

## Known issues

- A stream constructed to put two distinct words per cycle into one histogram bank loses
  events, because a one-port bank cannot serve four accesses per cycle. Every loss is
  counted, so the per-pixel invariant holds (675,991 of 900,000 dropped in
  `make test-top-throughput`, 675,096 and 675,992 in the small and wide builds). Lifting it
  would need a private one-read-one-write copy per lane, four times the SRAM.
- A half that an abort leaves unread is emptied by reading every word, so that its events
  reach `LOSS` (Interface document, Events). That takes 2,571 cycles per half on an idle
  port against 1,025 for a plain clear (`make test-accum`), so after an abort the next frame
  can start only about 2,600 cycles later.
- `LOSS` is a saturating 24-bit count per pixel that only reset clears. The one-bin stream
  of the throughput target clips about 3.6 million increments a frame, so such a pixel
  saturates in its fifth frame (design review R32). The host must read it often enough.
- A write response that never comes halts the ring with cause timeout, and the ring then
  waits for that response at every re-arm (`STATUS.RING_REARM`), so only a reset of the
  block and the interconnect brings it back. Records meanwhile are dropped and counted.
- An emptied half is free again within 2,600 cycles on an idle port (2,571 measured for one
  phase of the port schedule, `make test-accum`). The other 15 phases were not measured.
- Not specified: how long after `STATUS.IDLE` the last loss report is in `LOSS` (about three
  cycles), and how long an empty takes beside a readout scan that uses its bank ports in
  almost every cycle (Design review, R37).
- The scoreboard cannot tell the drops inside a stopped readout from its discarded counts,
  so in the tests that allow drops a shortfall of a stopped readout's loss reports would be
  taken as drops. Where a test compares the host's view (accepted events equal delivered
  counts plus `LOSS` as read over APB), as `make test-top-abort_phases`, `make test-top-loss_cut`
  and the other tests of the per-pixel totals do, the check is exact.
- With a `WATCHDOG` limit shorter than an interconnect stall, a pixel whose record only
  waits for the record queue counts as making no progress and is given up with a watchdog
  record (Fine estimator document, Watchdog).
- `make synth` is synthesis and static timing before placement, with an ideal clock and no
  wire parasitics, at the slow corner only. Its +110.1 ps is the only timing figure of the
  whole block, and the only timing of the accumulator's logic outside its banks and of the
  glue of `bmb_tcspc`.
- Layout (`make pnr`, unit by unit, see the Layout document). A unit laid out alone leaves
  half the period outside each port, so the two sides of every crossing between units add
  up to the period, and the paths that cross a unit without a flop have port budgets of
  their own in `syn/bmb_tcspc.sdc` (`make port-paths` lists them). The slacks include no
  clock uncertainty and no timing derate, so they hold no margin for clock jitter or
  on-chip variation. The block has not been assembled from units, and the glue of
  `bmb_tcspc` and the logic of `bmb_accum` outside its banks (about 41,000 cells in
  `make synth`) belong to no laid-out unit, so no budget covers them. Bank 0 stands for all
  eight banks, which differ only in the bank number folded into their codes.
- `bmb_regs` meets setup after routing by only 5.6 ps (WC), on `paddr_i` to `lg_req_o`, a
  path that crosses the unit without a flop in 30% of the period.
- `bmb_peak` and `bmb_ingress` were not laid out again after the flow change of this release
  (timing repair after global routing). Both runs were stopped in detailed routing for lack
  of memory while other layouts ran. Their last complete runs, of the same RTL with that
  repair skipped, passed `make pnr`, so a clean `make pnr` of all seven units in one go has
  not been shown.
- The layout of `bmb_result` meets setup by 5.3 ps (WC), on `lg_req_i` to `lg_rsp_o`, a path
  that crosses the unit without a flop in 25% of the period. Its flow was finished by the
  flow's own makefile after its `make pnr` was ended at global routing, and the checks were
  then run by hand (Layout document, Results).
- Only `test-top-smoke` has run on the gate-level netlists. Verilator 5.052 takes 72
  minutes and 7.3 GB to compile the default build's netlist (`make gate-sim`) and 42
  minutes for the small build's. A profile of an earlier run put most of that in one list
  walk whose cost grows faster than the cell count (Synthesis document, Gate-level runs of
  the whole block). The gate build judges every record against the model at the ring but
  does not watch the channels inside the block.
- Some codes and layouts seen at the ports reach the testbench from the design's package
  instead of the Interface document, so a one-line fault in their definition there could
  pass every test. Among them are the order of the record's fields, the `ERRLOG_KIND` and
  `STATUS.PHASE` codes, the cause code of an aborted frame and the contents of the three
  builds (Verification document, Not covered). The interrupt source and class codes come
  from the reference model.
- The histogram bank's proofs hold for the smallest bank the RTL builds (four rows, a queue
  of 4 entries, 6-bit counters) and without ECC injection or raw maintenance writes, which
  only the unit tests cover. The lemmas on the word's total are proved for at most 2 per
  counter in a cycle, which is all the shadow takes (Formal proofs document, Histogram
  bank).
- The bank proofs use the bitwuzla solver. `.ci/run` installs nothing for it and relies on
  the copy that comes with the tools; a machine without it fails `make formal`.
- One deliberate fault of the proofs was not shown to fail: a burst that ignores its 16-slot
  group (bounded model checking past 1,200 s without reaching the crossing).
- The ingress is large (about 88,500 cells in `make synth`), mostly the window table with
  four read ports and the loss counters with three update ports.
- Reads that wait for another unit (LOSS, CONTEXT, `LG` word 0) and writes to idle-only
  registers end a cycle after their answer or check, because every APB output comes from a
  flop (Registers document, Bus behaviour). The tests check the values and PSLVERR of these
  transfers but not their number of wait states.
- Four of the 39 deliberate test bugs survive every test and are waived as equivalent. Two
  are proved equivalent in every build by `make mutant-proofs`: M0008, a comparison of the
  fine estimator's confidence, by eqy on the estimator's engine, and M0029, a flipped reset
  value of the sequencer's frame-end flag, by a Yosys `sat` miter of both copies of the
  sequencer from reset. Two are waived by argument: M0010 of the peak search, and M0030 of
  the window table in the small build only, where no out-of-range read is ever used. M0030
  is proved by eqy in the default and wide builds. M0015 is caught only from rare random
  power-up states. Which seeds give them moves with every RTL change, so the four seeds of
  `make test-top-reset_first` that kill it now (found by a search of 6,000 seeds against the
  mutated design) may stop doing so after the next change.
- Some outcomes are left open by the specification and not judged by the tests: which
  `INJECT` value applies when one is changed while an arm is pending, an ARM write that lands
  after the altered write but before the report, `INJECT_CTRL.SLICE` 3, the degraded flag of
  a frame degraded only by shots lost before its re-grid, whether a maintenance request
  first seen in phases 5 to 8 takes that slot or the next, and the order in which the clear
  engine visits rows (Verification document, Not covered).
- `make test-top-maint_timeout` reaches the case of a request still open at the
  accumulator by forcing `maint_ready` low between the units, which a working accumulator
  never does, so it turns the design's assertions off for that part. The late host answer
  itself is never driven, and the expiry is checked within three cycles of the edge that
  the Registers document gives.
- `make test-top-host_inject` no longer checks that a host `LG_INJECT` is held back while
  `SELFTEST_STATUS.PENDING` is set, because the self-test timeout no longer leaves a long
  PENDING.
- `.ci/run` on two cores has not been measured, and the half-hour aim is not met. The last
  run took 3,875 s and 12,561 s of CPU on four cores while a layout shared the machine. At
  that total two cores need at least 6,280 s (105 min), close to the 120-minute limit. A profile of `make test-top-throughput` puts about 70% of the time in
  evaluating the design and the testbench's always blocks, about 11% in Verilator's
  assertion control and about a quarter in coverage counters (Verification document,
  Continuous integration).
