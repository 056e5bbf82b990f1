Verification
============

We check the block at two levels. The accumulator and the fine estimator, the two hardest
units, have testbenches of their own (``make test-accum`` and ``make test-fine``, described
in :doc:`accumulator` and :doc:`fine`). Everything else is checked at the top level, where a
SystemVerilog testbench drives ``bmb_tcspc`` through its ports exactly as a sensor, a host
and a DRAM would, and compares what comes out with a transaction-level reference model
written from the specification. The top-level testbench is the subject of this document.

Environment
-----------

The testbench runs under Verilator with ``--timing``, classes and mailboxes, and no UVM.
Every top-level run starts from random initial state. The simulators are compiled with
``--x-assign unique --x-initial unique`` and every run gets ``+verilator+rand+reset+2
+verilator+seed+N``, where N is the test's fixed seed (``TB_TOP_SEED``), so every flop
without a reset and every explicit X starts from a random value that the seed repeats. The
clock is 450 MHz. ``rst_ni`` is pulled low a quarter period before the first clock edge, so
every asynchronous reset with a falling edge behind it fires whatever the random state.

The random state can also start the internal reset (the output of the reset synchronizer)
low. It then has no falling edge, and the flops behind it are reset only by the first rising
edge of the clock, as :doc:`interface` (Clock and reset) allows. At that edge anything
sampled is random, so the testbench switches assertions off at time 0 (``$assertoff``) and
back on once the first rising edge with ``rst_ni`` low has passed (``$asserton``). Its own
checks of the outputs in reset (no AXI valid or BREADY, no PREADY, ``irq_o`` low while
``rst_ni`` is low) and the channel monitor start from the second edge as well.
``test-top-reset_first`` checks the outputs from the first edge, a quarter period after it.
A run with ``+verilator+noassert`` keeps the design's assertions off throughout.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``dv/tb/bmb_tb_top.sv``
     - Clock, reset, the block, the lane and marker drivers, the per-edge acceptance
       bookkeeping, the checks of the outputs in reset and the cycle watchdog
   * - ``dv/tb/bmb_tb_if.sv``
     - Pin bundle of every port
   * - ``dv/tb/bmb_tb_pkg.sv``
     - The classes below (``bmb_tb_stim.svh``, ``bmb_tb_bus.svh``, ``bmb_tb_sb.svh``,
       ``bmb_tb_regmap.svh``)
   * - ``dv/tb/bmb_tb_chan_mon.sv``
     - Monitor bound into ``bmb_tcspc`` on the unit channels (scan, clip, ctx, res)
   * - ``dv/tb/bmb_tb_util.svh``, ``bmb_tb_regs.svh``
     - Register access, frame setup, the end-of-test checks
   * - ``dv/tb/bmb_tb_table.svh``, ``bmb_tb_age_check.svh``
     - Model of the timestamp, the last-good table, its readout words, snapshot and sweep,
       and the checker of the third invariant on every W beat and every table read
   * - ``dv/tb/bmb_tb_table_mon.sv``
     - Monitor bound into ``bmb_tcspc`` that feeds the table model and the age check
   * - ``dv/tb/bmb_tb_ram_hook.sv``
     - Hook bound into every ``fakeram7_128x64`` model, so a test can flip, peek, poke and
       stick address bits of the table's macros without naming their hierarchy
   * - ``dv/tb/bmb_tb_cover.sv``
     - Cover properties of the test plan, bound into ``bmb_tcspc`` (Cover points)
   * - ``dv/tests/top/bmb_top_table.svh``
     - The tests of the last-good table, the sweep, the record age and the self-test
   * - ``dv/tests/top/bmb_top_tests.svh``, ``bmb_top_directed.svh``
     - The tests, and ``run_test``, whose case statement maps each ``+TEST=<name>`` to its
       task
   * - ``dv/tb/bmb_tb_test_processes.py``
     - Writes one process per entry of ``run_test`` into the build folder
   * - ``dv/tb/bmb_top_model_check.py``
     - Comparison of full-block records with the double-precision model
   * - ``dv/tb/run_top.sh``, ``dv/tb/Makefile.inc``
     - Runner and make targets

One simulator is built per build configuration and all tests run on it, so ``make test``
compiles the top level three times and no more. Inside the simulator every entry of
``run_test`` runs in an ``initial`` process of its own, and the main process only starts
the one that ``+TEST`` names and waits for it. We do this because Verilator inlines every
task into the process that calls it, and a process becomes one C++ function that
``--output-split-cfuncs`` cannot split. With every test called from the main process, that
function had about 100,000 lines and GCC compiled it in one job. The build writes the
processes from the case statement of ``run_test`` (``dv/tb/bmb_tb_test_processes.py``, output
``bmb_tb_test_processes.svh`` in the build folder), so a new test needs nothing beyond its
task and its entry in ``run_test``. Each entry must fit on one line
(``"ring": test_ring();``), and the build stops on a line it cannot read or on a name given
twice.

Because every call of a task is inlined, the generated C++ grows with the number of calls.
So the register accesses by name do their work in a class of their own (``bmb_tb_host`` in
``dv/tb/bmb_tb_regmap.svh``), which is compiled once, and ``reg_write``, ``reg_read`` and
``reg_addr`` of the testbench top only call it. A test that runs one long sequence with
several sets of values loops over a table of the values instead of calling the sequence once
per set (the armed cases of ``test_host_inject_arm``). The small and wide builds give a
process only to the tests of their own lists (``TB_TOP_ONLY_1`` and ``TB_TOP_ONLY_2`` in
``dv/tb/Makefile.inc``), and any other test fails there as an unknown test.

Every make target takes its sources from ``$(RTL)`` and writes under ``$(BUILD)``, so a
mutation run can point both at a copy. ``make build-top`` only compiles the three
simulators, and every ``test-top-<name>`` has a ``build-top-<name>`` that only compiles its
own. Every test has a cycle watchdog (4 million cycles, 8 million for the throughput test).
Every test prints its measured figures as ``FIGURE`` lines, its cover counts as ``COVER``
lines, its run time as a ``TIME`` line, and ends with ``PASS <test>`` or ``FAIL <test>`` and
a nonzero exit.

Device models
-------------

SPAD and TDC
~~~~~~~~~~~~

In its physics mode the model draws each shot anew. Every pixel gets Poisson ambient light
at its own rate and Poisson return photons around each of its targets, spread by the laser
pulse shape (a Gaussian of 2.4 ticks, which is 0.3 ns, or a list of taps at one-tick
spacing). The photons of a pixel then pass its dead time (80 ticks by default): a photon
within the dead time after a detection is lost. That gives the first-photon bias of pile-up
without any extra rule. The detections of all pixels are merged in time order and leave on
the two lanes, at most two per cycle and none before its own arrival time. Parity is even.
Events still queued when the next marker comes are discarded and counted by the model.

The structured streams fill both lanes in every cycle, including the marker's cycle:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Stream
     - Events
   * - uniform
     - random pixel and time
   * - one_bin
     - pixel 9, time 4321, every event
   * - every_pixel_one_bin
     - pixels in turn, one time
   * - one_pixel_all_bins
     - pixel 9, the coarse bins in turn
   * - stride
     - pixel 9, coarse words stepping by a stride that moves from 1 to 64 during the phase
   * - periodic
     - pixels in turn, each with its own fixed return bin and jitter inside the bin
   * - sunlight
     - random pixel, times thinning out exponentially over the window (pile-up)
   * - retroreflector
     - 75% into one bin of one pixel, the rest uniform; the bin saturates
   * - one_bank
     - the words of every pixel that the bank hash puts into bank 0, in an order that never
       repeats a word within 64 events

On top of either mode the model can corrupt parity, send pixels beyond the build and times
beyond ``WINDOW_TICKS`` at chosen rates, and add a retroreflector that takes every free lane
slot.

Shot markers
~~~~~~~~~~~~

A marker goes out every 1,125 cycles with its sequence number and even parity. The source
can skip markers (a lost marker still advances the sequence), send one with bad parity, or
jump by any difference, 0 included.

AXI4 memory
~~~~~~~~~~~

The memory slave drives random AWREADY and WREADY (70% by default) and answers each burst
after a random delay of up to 20 cycles, in order, on ID 0. It can answer SLVERR or DECERR
for a chosen address or at random. It takes W beats ahead of their address, as AXI4 allows.
It checks every burst: INCR, 16 bytes a beat, aligned, at most 16 beats, no 4 KB crossing,
WLAST on the last beat only, WSTRB all ones, AWID 0, at most four bursts outstanding,
AWVALID and WVALID held until ready with a stable payload, and no valid or BREADY while
``rst_ni`` is low.

APB4 host
~~~~~~~~~

The host issues reads and writes with zero to three idle cycles between them and random
PPROT, returns PSLVERR to the caller, and fails a transfer that waits more than 64 cycles
for PREADY. A transfer can also be placed so that its setup phase falls on a chosen clock
edge, which the interrupt and reset tests use.

SRAM
~~~~

The histogram macros are the testbench models in ``dv/models``. They start from random
contents. ``test-top-ecc`` flips bits through their ``flip_bit`` hook, reached as
``u_dut.u_accum.g_bank[b].u_bank.u_sram.g_col.u_macro[c]``. A pixel whose scan carries the
error flag is left out of the count invariant, because its counts are not trusted, and
everything else about it is still checked.

Reference models
----------------

Expected values come from ``dv/model/bmb_ref_pkg.sv``, written from the specification by
someone who has not read the RTL. The scoreboard calls ``ref_peak`` for every context entry,
``ref_fine`` for every record, ``ref_check`` for every record in the ring, and the model's
``bmb_ref_ingress`` for the outcome of every event. The testbench also computes the record
check code on its own, so two independent codings of the CRC agree with the block. The
phase that events belong to comes from the testbench's own frame tracker, which follows the
markers it sent through the rules of :doc:`interface` and :doc:`sequencer`. The marker tests
(``dv/tests/top/bmb_top_markers.svh``) also run the reference model's sequencer
(``bmb_ref_seq``) on every marker and fail when its frame, index, phase or degraded flag
differs from the tracker's. Calibration
values come from a shadow of the registers the test wrote, never from the design. The
interrupt source codes, their classes and the ``IRQ_VECTOR`` value (``ref_irq_vector``) are
the model's own, typed in from :doc:`interface` (Interrupts), so a wrong code in ``bmb_pkg``
moves the design's vectors and status bits but not the expected ones.

The double-precision model ``dv/model/bmb_fine_model.py`` bounds the accuracy. The model
test writes every record, with its context and fine counts, in the fine estimator's
case-file format, and ``bmb_top_model_check.py`` compares the single-target pixels with the
model by the rules of :doc:`fine` (Comparison), the retry with the background moved by one
Q.8 step included. As in the fine estimator's own comparison, it counts the pixels and
returns that pass only on that retry, and it takes the range error against the unmoved model
on every pixel whose decisions agree with it (returns, merged flags, confidence, intensity
within 1 and walk index). Above 2 mm that error fails the test, so the retry cannot hide a
range error.

Checkers
--------

Accepted events equal counts plus losses
   For every pixel and half the scoreboard counts the events the reference ingress accepts.
   When the scan delivers the pixel's last word of that half, the accepted count must equal
   the sum of the delivered counts and clip counts plus the events dropped for that pixel
   and half. In a test that allows no loss the drops must be zero, and more counts than
   accepted events always fail. A pixel's clip report comes in the cycle after its last word
   and must equal the clip counts of the words just scanned. A readout stopped by a deadline
   or an abort, and an empty after an abort, send loss reports for the pixels they did not
   deliver in full. The empty engine can report a pixel in the cycle in which the scan hands
   out that pixel's last word of the other half, so the monitor takes each cycle's report
   before its scan word, and that report counts as a loss report. When the half takes events
   again and at the end of the test, the events those readouts left undelivered
   (less the counters delivered for the pixel in progress) are balanced against their
   reports. At the end every pixel's ``LOSS`` counter must equal its clip and loss reports
   plus its drops, and ``ACCEPTED``, ``DROPPED`` and every ``REJ_*`` counter must equal the
   testbench's counts. Every test then checks the invariant as the host sees it: for every
   pixel the accepted events equal the delivered counts plus the pixel's ``LOSS`` register,
   and only the events of a scan flagged with an uncorrectable or address error are left
   out. A monitor in ``bmb_tb_top.sv`` also checks that no ``LOSS`` read returns less than
   the read before it. A drop is a lost event. An increment that a saturated counter cannot hold
   is a clip, which ``LOSS`` counts too, and the figures report the two apart.

   The ECC campaigns (``test-top-inject_single``, ``test-top-inject_double``,
   ``test-top-inject_address_<n>``, ``test-top-ecc_mid_search`` and their small and wide
   forms), ``test-top-ecc`` and the host injection tests (``test-top-host_inject``,
   ``test-top-host_inject_arm``, ``test-top-host_inject_meet``) also check ``LOSS`` of
   every pixel, flagged ones included, against the testbench's own count. The scoreboard
   keeps the accepted events of every counter of every word since its last scan. A word the test spoils with an uncorrectable fault
   starts again from zero at its next increment, as :doc:`interface` (Events)
   states, and a spoiled word that no increment met is read by the scan with the error, so
   it adds nothing. Every other word must be read with the clip count its events give,
   and ``LOSS`` must equal the pixel's drops plus the sum of those clip counts. The clip
   report of a pixel must leave out the clip count of a spoiled word. ``test-top-ecc``
   spoils the word of its double-bit flip when it flips it. A host injection of two bits or
   a folded address bit spoils its word at the altered write, which the testbench sees as
   the first change of the armed macro column after the arm. The mark can land a few
   cycles off the increment that the pipeline reads first, which moves the modelled clip
   count only for a counter at its maximum, and these tests saturate none.
   ``make test-top-ecc_mid_search`` shows the difference: its pixel 93, whose spoiled word
   held a clip count of 524,304 in its flipped bits, had that count in ``LOSS`` before the
   change of :doc:`accumulator` (Scan) and now reads 0, as the scoreboard expects. The
   check found ``LOSS`` exact for every pixel in ``make test-top-inject_single``,
   ``make test-top-inject_double`` (1,395 flagged pixel scans), ``make
   test-top-inject_address_0`` (4,047), the small build's ``ecc_mid_search``,
   ``inject_single`` and ``inject_double`` (1,406), ``make test-top-ecc`` (1),
   ``make test-top-host_inject`` (5, each of the five altered writes seen) and the idle
   ``make test-top-host_inject_arm`` and ``make test-top-host_inject_meet``. The wide
   build's campaigns and ``test-top-inject_address_1`` to ``_7`` were not run with it.

Windows come from the same pixel's coarse histogram of the same frame
   Every entry on the ctx channel must equal ``ref_peak`` on that pixel's coarse words as
   the scan delivered them in the same gap. An entry with no freshly scanned histogram
   behind it fails. Deadline entries are only recorded.

Records
   Every record on the res channel must come in pixel order within its frame, carry the
   frame's timestamp, and equal ``ref_fine`` on the pixel's fine words, the context of its
   frame, the shadow calibration and the frame's degraded flag from the tracker. A record
   with no fine histogram or no context behind it fails. Records with cause deadline are
   counted, and ``test-top-awready_late`` also compares each with the model's record of the
   frame's number, timestamp and degraded flag with no returns. A record with cause
   sequence must belong to an aborted frame and come after every record of the frames
   before it, and one with cause watchdog to a frame
   that ended. Both must equal the model's record of the frame's number, timestamp and
   degraded flag with no returns, and a context entry given up by the watchdog must equal the
   model's empty entry. A frame's timestamp must be the prescaled count of cycles since reset
   at its first marker, within eight cycles. Every record that reaches memory must
   have a valid check code, sit in the next ring slot, not repeat a pixel of its frame, and
   equal the next record the estimator produced, apart from records that the result store
   dropped. The drops must equal ``RING_DROP_FULL`` plus ``RING_DROP_FIFO``.

Ring
   A host process reads ``RING_WPTR`` every 2,000 to 4,000 cycles (150 to 300 in
   ``test-top-ring_wrap``), fails if it is ahead of
   the records whose every beat has an OKAY response, and then writes it to ``RING_RPTR``.
   At the end ``RING_WPTR`` must equal those records up to the first error response, and
   ``RING_SENT`` all OKAY records of the ring since the last enable. The bursts of an
   earlier ring all answer during the re-arm wait, so their responses count in neither,
   and neither does the late response of a burst that timed out.

Record age and the last-good table
   The testbench keeps its own timestamp, which advances every ``TS_PRESCALE + 1`` cycles
   from reset, and its own list of sweeps (every crossing of a multiple of 32,768 ticks).
   The block's prescaler phase is not specified to the cycle, so every check allows two
   ticks plus four cycles. Every record's TIMESTAMP must be the model's timestamp at its
   frame's first marker. For every W beat the check code must be right, the frame must have
   started, the record must not belong to a frame the sweep marked, and its age at the
   earliest cycle it can have been committed (32 cycles before its burst's AWVALID, and not
   before the estimator put it out) must be within ``MAX_AGE`` of its pixel. A W beat may
   come before its AW handshake, but not before its AW is offered. The same age
   check applies to every entry read out of the table as data. The table model keeps, per
   pixel, every good record the estimator produced that was not marked, and accepts a read
   that matches the newest one surely written before the read, or any later one that may
   have been written. A good record goes to the table from the result store's input stage,
   so it counts as surely written ``Cfg.Pixels + 40`` cycles after the estimator put it out
   (the update queue and the sweep's hold of the port included), unless a sweep in that time
   may have marked it. It applies EMPTY, STALE (age above ``MAX_AGE`` or a sweep
   mark), CORRUPT (a fault the test put in) in that order, and follows the snapshot from
   each word-0 read. An uncorrectable entry over its age that the sweep has not marked may
   read STALE or CORRUPT, because :doc:`interface` and :doc:`result_store` order these two
   checks differently.

Tests
-----

Frames are short, set through the count registers: 64 coarse, 16 gap and 24 fine shots at
1,125 cycles a shot unless said otherwise. The gap is 18,000 cycles, above the 16,384-cycle
turnaround. The coarse phase must hold the previous frame's estimation, which takes 300 to
700 cycles a pixel, so we do not go below 64 coarse shots for 128 pixels. Every test runs
with AXI backpressure, random B delays and APB idle gaps. Seeds are fixed
(``TB_TOP_SEED``, default 1). Every target below is in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Target
     - Stimulus and checks
     - Requirement figure
   * - ``test-top-smoke``
     - Three frames of a scene with targets on every fourth pixel, some events with bad
       parity, times beyond a ``WINDOW_TICKS`` of 16,000, one lost marker (frame 1 degraded,
       ``SHOTS_LOST`` and ``DEGRADED_FRAMES`` 1), disable and tail; every checker, every
       record checked
     - one record per pixel and frame
   * - ``test-top-small-smoke``, ``test-top-wide-smoke``
     - The same in the small and wide builds (the small build adds pixels beyond the build)
     -
   * - ``test-top-small-<name>``, ``test-top-wide-<name>`` for ``corners``, ``two_bin``,
       ``clip_fine``, ``ecc_mid_search``, ``model``, ``inject_single``, ``inject_double`` and
       ``throughput``
     - The default build's test of that name in the small build (32 pixels, 128 coarse bins,
       64 fine bins of 4 ticks, 10-bit counters) and the wide build (14-bit counters).
       Pixels, bins, words and macro columns come from the build configuration. The edge
       targets of ``corners`` sit at the same ticks in every build, the close pairs of
       ``corners`` are spaced in fine bins, and the clipped bin of ``clip_fine`` is the
       first bin past the middle of its window. The small build's windows span two of its
       128-tick coarse bins, so those of ``two_bin`` abut at both ends of the range. The
       campaigns take one fault per pixel and frame, so the small build's single-bit
       campaign needs three frames per half and its double-bit campaign 44 frames with every
       pixel faulted. ``test-top-small-model`` runs ten frames, so that far more than
       the check's minimum of 100 single-target pixels reach the model.
     - as in the default build
   * - ``test-top-throughput``
     - One full 400-shot coarse phase per stream at two events every cycle, the streams in
       consecutive frames so the previous frame is estimated under each; drops and clips per
       stream; the one-bank stream with every drop counted and the previous frame's records
       free of cause deadline; clips in the retroreflector stream
     - no drop in any named stream, the retroreflector included
   * - ``test-top-turnaround``
     - One frame of 128 pixels, then ``TURNAROUND``
     - at most 16,384 cycles
   * - ``test-top-corners``
     - Returns in the first and last coarse bin of the range (ticks 20 and 16,372), two
       targets 12 fine bins apart and two 3 fine bins apart in one coarse bin, a saturated
       retroreflector bin on top of the scene with the invariant exact and clips in both
       halves. The pulse is one tick wide here, so each target fills exactly one fine bin
       and the pairs are the cases named. Every record is compared with the reference model
     - two returns above the span, one merged below it
   * - ``test-top-two_bin``
     - Two strong targets in the centres of coarse bins 100 and 102 (804 and 820 ns) of
       pixel 10, of bins 0 and 2 of pixel 20 and of bins 253 and 255 of pixel 30, two frames.
       Both windows valid at the bases of :doc:`peak` (Window bases), computed in the test
       (6368 and 6496, 0 and 128, 16128 and 16256), so they abut; two separate returns,
       each within 4 ticks of its target, and both within 2 mm of the double-precision
       model
     - two returns, range within 2 mm
   * - ``test-top-model``
     - Three frames of single targets on every pixel with random walk and offset tables,
       against the double-precision model
     - range within 2 mm
   * - ``test-top-step``, ``test-top-small-step``, ``test-top-wide-step``
     - One target per pixel, stepped across a coarse bin over the pixels and frames in
       steps of a coarse bin over the number of records (0.25 tick in two frames of 128
       pixels, 0.8 tick in five frames of 32 in the small build). Every third step lies in
       the first coarse bin of the range and every third in the last, the others in inner
       bins. The pulse is Gaussian (2.4 ticks) with no dead time, ``FINE_SPAN`` covers
       8 ticks to either side, and walk and offsets are zero. Every record must hold a
       return within 4 ticks of its target and match the double-precision model, whatever
       the number of its returns, and the mean error over the targets at least 8 ticks
       from the ends of the range must be within a quarter tick
     - range within 2 mm in every build
   * - ``test-top-registers``
     - Every register and table at its reset value (the error log words NO-SNAPSHOT, then
       zero from the snapshot of the empty log), 68 PSLVERR cases with the unchanged value
       read back, both sides of every write limit, ``MAX_AGE`` and ``MAINT_ADDR`` written in
       a frame and read back, the self-test refused while enabled or in a frame, a storm, the full queue and LOST, a
       vector 0 to 3 cycles before a pop on a full queue
     - :doc:`registers`
   * - ``test-top-small-registers``, ``test-top-wide-registers``
     - The same in the small and the wide build. ``BUILD`` and the reset value of
       ``FINE_SCALE`` come from the model's rule of :doc:`registers` (Build values), so
       each build is held to its own values (``BUILD`` 0x020A_6720 and ``FINE_SCALE``
       6,144 in the small build). In the small build the entry after the last of ``LG``
       and ``WINDOW`` is unmapped, so their index range is checked too
     - :doc:`registers`
   * - ``test-top-registers_header``
     - Every register of ``sw/bmb_tcspc_regs.h`` (addresses through ``dv/tb/bmb_tb_header.c``
       and DPI-C) at the same address and stride as the testbench map, read at the header's
       address without PSLVERR and compared with its reset value, tables at entries 0, 1 and
       the last, ``LG`` words 1 to 3 before and after word 0
     - :doc:`interface` (Register map, Last-good table)
   * - ``test-top-selftest``
     - Two self-tests back to back: refusals while it runs, all six pass bits and DONE, the
       SELF_TEST and TABLE_ERROR vectors, ECC counters and log unchanged,
       ``TABLE_UNCORRECTABLE`` once per run, zero histogram rows and EMPTY entries
       afterwards, then two frames
     - :doc:`registers` (Self-test)
   * - ``test-top-irq_clear``
     - A parity event whose ``EVENT_STATUS`` bit is set meets the host's W1C write of that
       bit in the cycle it takes effect, and one cycle before and after
     - :doc:`registers` (Interrupts): bit set and a vector queued at the meeting and after,
       bit clear and no vector before
   * - ``test-top-ring``
     - A 16-record ring with no reader (threshold and overflow vectors, drop counter), then
       SLVERR on the first burst of a fresh ring (halt, the RING_ERROR bit and exactly one
       RING_ERROR vector of class error)
     - :doc:`result_store`
   * - ``test-top-ring_wrap``
     - A 64-record ring read by a fast host through five frames, so both pointers pass the
       ring end four times, then the host stops with ``RING_RPTR`` in the middle of the
       ring and the ring fills
     - :doc:`result_store` (Placing records): no drop while the host keeps up, then
       ``RING_WPTR`` equal to the last ``RING_RPTR`` plus 64 and every later record in
       ``RING_DROP_FULL`` or ``RING_DROP_FIFO``, RING_OVERFLOW set
   * - ``test-top-abort``
     - A backward jump in the coarse phase, a forward jump beyond ``SEQ_LIMIT`` in the gap
       with the search running, a backward jump in the fine phase; markers pause for
       12,000 cycles after each so the clears end before the next frame; ``STATUS`` phase
       and frame against the tracker, invariants 1 to 3 on every frame that was not
       aborted, one record with cause sequence per pixel of each aborted frame
     - :doc:`sequencer` (Abort)
   * - ``test-top-marker_timeout``
     - ``MARKER_TIMEOUT`` of 2,000 cycles, markers stop after coarse shot 5 of the first
       frame while both lanes stay busy. ``EVENT_STATUS`` clear 100 cycles before the
       timeout, events rejected after it, ``irq_o`` and a MARKER_TIMEOUT vector, then
       ``CTRL.ENABLE`` cleared and ``STATUS.IDLE`` within the bound, then two ordinary
       frames with every checker, and one record with cause sequence for every pixel of the
       timed-out frame. Events are held off 16 cycles either side of the timeout, so its
       exact cycle is not judged.
     - ``STATUS.IDLE`` at most 4,664 cycles after the last marker: the timeout, the empty
       of half 0 (at most 2,600 cycles) and 64 cycles for the drain and the read
       (:doc:`sequencer`, Abort)
   * - ``test-top-watchdog``
     - ``WATCHDOG`` of 4 cycles from coarse shot 60 to the fine start, so the peak search
       gives up pixels at the edges of its scan, and 300 cycles otherwise, so the
       estimator gives up pixels that take long. Three frames with every checker, the
       WATCHDOG event
     - at least one context entry and one record of the estimator's own with cause
       watchdog, every other record against the model, one record per pixel and frame
       (:doc:`interface`, Aborted frames and watchdogs)
   * - ``test-top-abort_close``
     - Three frames aborted by backward jumps at coarse shot 2, 3,000 cycles apart, while
       the estimation of the frame before them still runs, then one ordinary frame
     - one record with cause sequence per pixel of each aborted frame, records in the
       ring in the order in which their frames ended or were aborted, the abort queue
       holding at least two frames at once (:doc:`sequencer`, Records of an aborted frame)
   * - ``test-top-sweep``
     - ``TS_PRESCALE`` 3 and frames of 80 shots, so wrap sweeps come every 131,072 cycles
       and frames live through them at different ages. The sweeps are taken from the
       timestamp, and the testbench marks a frame when a sweep since its start found it
       16,384 ticks old or more
     - ``ts_sweep_o`` exactly when the timestamp reaches a multiple of 32,768, and
       ``stale`` of every record leaving the estimator equal to the testbench's mark, with
       both marked and unmarked records in the run (:doc:`interface`, Record age)
   * - ``test-top-ecc``
     - A single-bit flip in a coarse word during accumulation, and a double-bit flip in a
       word of pixel 100 while the peak search of the next frame runs, both through the
       macro model's ``flip_bit``; counts exact everywhere else, ECC counters and events,
       the flagged pixel's context and record with cause ECC and no returns
     - :doc:`accumulator` (ECC)
   * - ``test-top-reset``
     - Reset with both lanes busy while idle and in the coarse, gap and fine phases (the last
       right after a lost marker), an APB read held through the release, a read and events in
       the first cycle after reset, then two frames with every checker
     - :doc:`interface` (Clock and reset)
   * - ``test-top-reset_fine_lost_marker``
     - Reset two cycles after the slot of a lost marker in the fine phase. Both lanes carry
       an event at each of the two edges that end the internal reset and at the first edge
       after it, where a read of ``COARSE_SHOTS`` has its setup phase. Then two frames with
       every checker.
     - :doc:`interface` (Clock and reset): the read returns 400 without PSLVERR,
       ``REJ_PHASE`` 2 and ``ACCEPTED`` 0, records resume, ``SHOTS_LOST`` and
       ``DEGRADED_FRAMES`` 0
   * - ``test-top-reset_first``
     - Power-up from random state with ``rst_ni`` low for 2 to 32 cycles and both lanes
       busy, then a reset of 1 to 31 cycles in mid-traffic while the second frame's
       estimation runs. After each release a read of ``COARSE_SHOTS`` and events on both
       lanes in the first cycle, ``STATUS`` and every counter, ``RING_WPTR`` and
       ``IRQ_STATUS`` read zero, ``STATUS.CLEARED`` still low 1,800 cycles after the
       release, then two frames. The power-up part runs again from the random states of
       seeds 2 to 129 and 1651, 2008, 2344 and 5698
       (``dv/tests/cases/reset_first_power_up_seeds.txt``), because one run draws one
       power-up state.
     - :doc:`interface` (Clock and reset) and :doc:`sequencer` (Power-up): AXI valid,
       BREADY, PREADY, PSLVERR and ``irq_o`` low at every edge with ``rst_ni`` low from the
       first, the read ends one cycle after its setup phase with 400, ``REJ_PHASE`` 2,
       ``STATUS.CLEARED`` within 2,116 cycles, no record and no AXI request during the first
       frame, all 128 records of frame 0 by the gap of the second, ``irq_o`` never high
   * - ``test-top-clip_fine``
     - Two events every cycle into fine bin 65 of pixel 9 through a 1,200-shot fine phase
       (the coarse phase gets the same stream, so the window is placed there)
     - more than 2^20 clipped increments, accepted events equal counts plus ``LOSS``
       exactly, no drop
   * - ``test-top-table_inject``
     - One frame and its tail fill the table. Through the hooks of the table's
       ``fakeram7_128x64`` models: every bit of the stored word of four pixels flipped alone
       in each macro column, every pair of bits of one word in each column, and each of the
       seven row address bits stuck at 0 and at 1 in each column with every pixel read.
       Bits 47:0 of a column word are stored and covered by its code and bits 63:48 are
       unused (:doc:`result_store`, Last-good table).
     - single-bit faults read the exact record and count once in ``TABLE_CORRECTED`` when
       the bit is stored, pairs of stored bits and moved rows read CORRUPT and count in
       ``TABLE_UNCORRECTABLE``, no wrong record reads as good (:doc:`design_review` R6)
   * - ``test-top-sweep_stale``
     - One frame fills the table, then ``TS_PRESCALE`` 0 with the block idle for five
       sweeps. Pixel 37 is read every 300 to 1,500 cycles, one of its stored bits flipped
       before the first sweep and two more once it reads STALE. The self-test runs every
       fifth read and writes entries 0 and 1 against the sweep. Then ``TS_PRESCALE`` 15 with
       frames running through one more sweep, pixel 37 kept from refreshing by a double-bit
       histogram error in every gap and pixel 0 refreshed every frame.
     - pixel 37 reads STALE at every read after its first STALE, pixel 0 never reads STALE
       once refreshed, ``SWEEPS`` equals the model (:doc:`design_review` R2, R11)
   * - ``test-top-age_long``
     - Frames of 64, 16 and 64 shots, ``MAX_AGE`` of pixel p from 9,000 + 40p, three frames
       at ``TS_PRESCALE`` 15 (a frame is about 10,100 ticks, so about a third of the records
       is over age) and three at 3 (40,500 ticks, so the sweep marks every frame), a random
       entry read every 1,000 to 2,000 cycles
     - the age check on every W beat and every table read, records produced equal
       ``RING_SENT`` plus ``RING_DROP_FULL``, ``RING_DROP_FIFO`` and ``RING_DROP_AGE``, every
       marked or surely over-age record in ``RING_DROP_AGE``, ``SWEEP_MARKED`` at least the
       entries the model marks (:doc:`design_review` R3)
   * - ``test-top-snapshot``
     - Every LG word of every pixel and every ``ERRLOG`` register read in the first cycle
       after a reset of its own, the error log snapshot taken and dropped, every LG word after reset, then
       three pairs A and B during frames: word 1 of A, word 0 of A and of B three pixels
       before B's next record, words 1 to 3 of A and of B once B's new record is written
     - EMPTY and NO-SNAPSHOT after reset, words 1 to 3 of A NO-SNAPSHOT, of B the entry as
       of its word-0 read (:doc:`design_review` R5)
   * - ``test-top-selftest_table``
     - ``SELFTEST_CTRL.GO`` while enabled, during a frame and during its tail, then while
       idle and disabled, with a write of ``CTRL.ENABLE`` straight after
     - PSLVERR on the three refused starts and on the enable, ``SELFTEST_STATUS`` DONE with
       every pass bit, the SELF_TEST event and vector, entries 0 and 1 EMPTY and every other
       entry as the model holds it (:doc:`interface`, Self-test)
   * - ``test-top-selftest_timeout``
     - On the idle block after reset, with every assertion of the design on: two self-tests
       with the table answers held back from the self-test (``u_regs.u_selftest.lg_rsp_valid_i``
       forced low from GO on), ``CTRL.ENABLE`` written and cleared after the first, rows 0 to
       2 and entries 0 and 1 read, a third self-test, a host maintenance write and read and
       two frames. Then two self-tests with the maintenance answers held back from the
       self-test (``u_regs.u_selftest.maint_rsp_valid_i``), row 0 read, a host read whose
       answer is held back from the host's maintenance logic (``u_regs.u_maint.maint_rsp_valid_i``)
       with ``MAINT`` writes tried while BUSY and a late answer driven after the timeout, a
       self-test, a host request, step 0's answer given in its cycle 8,191 and in its cycle
       8,192, a self-test, a self-test whose step 0 is held in its wait for the host
       (``u_regs.u_selftest.host_maint_busy_i``) for 100 cycles, which measures the cycles
       from the end of that wait to the take of step 0's request, a self-test held in the
       same wait until that many cycles before its abandoned cycle, so that its request is
       taken in the last cycle of its bound, row 0 read, a self-test and two frames. Of each
       pair of held-back runs, the first reads ``SELFTEST_STATUS`` in the cycle before the
       earliest end and the second in the latest first cycle of the end
     - :doc:`registers` (Request bound, Step bound and timeout, Late answers, Testing the
       timeout): BUSY until the second cycle after the step's 8,192nd, then 0x0006_0706 (step
       6, PENDING never set) and 0x0000_0006 (step 0), held until the next GO,
       ``STATUS.IDLE`` back, one SELF_TEST vector per run and no other; row 0 corrected with
       the pattern, after the table timeout row 1 uncorrectable, row 2 an address error,
       entry 0 CORRUPT and entry 1 EMPTY, ``TABLE_UPDATES`` +1 per table timeout; host
       request: ``MAINT_STATUS`` BUSY in its cycle 8,192, 0x0000_0016 (DONE, TIMEOUT and the
       CORRECTED flag of the read before) from the next cycle with PENDING for one cycle at
       most, ``MAINT`` writes refused while BUSY, the data registers and flags unchanged by
       the timeout and the late answer, one WATCHDOG vector and ``WATCHDOGS`` unchanged,
       TIMEOUT cleared by the next GO; late write: taken by the accumulator in the abandoned
       cycle and answered after it, 0x0000_0006 once PENDING has cleared, row 0 then corrected
       in slice 0 with the pattern and a data-bit syndrome (the fault of step 0,
       ``ref_syndrome_fits``); 0x0000_3F02 after every release, zero rows and EMPTY entries,
       the host's word read back; an answer in cycle 8,191 passes and one in cycle 8,192
       times out; every record exact
   * - ``test-top-table_check_count``
     - Frames of 64, 16 and 24 shots fill the table. For pixels 0, 46 and 127 the testbench
       rewrites column 2 of the entry with one record check code bit flipped and a SECDED
       code of its own, then adds in turn a data bit of column 0, the flipped code bit back,
       check bit 2 of column 2, bits 3 and 9 of column 1, and ``MAX_AGE`` 0, and finally
       restores the entry. Each case reads the four words and word 0 once more
     - :doc:`result_store` (Word-0 checks, Table counters and events): CORRUPT on all four
       words, ``TABLE_CHECK_ERRORS`` +1 per word-0 read and TABLE_ERROR in the cycle after
       the answer, with a corrected bit also ``TABLE_CORRECTED`` and ECC_CORRECTED, with two
       bits ``TABLE_UNCORRECTABLE`` only, STALE and nothing counted at ``MAX_AGE`` 0, the
       record and nothing counted after the restore
   * - ``test-top-maint_stream``
     - On the idle block a pattern is written to a fine-half row of the bank that the stream
       will hit, read back, zeroed and read back, and the same on the next row, because
       writes are refused while frames run. Then frame 0 of 64, 16 and 24 shots with both
       lanes busy in every cycle. From the first marker both lanes hit one word (pixel 9,
       tick 4,321), and six host reads of that word are made 1,500 cycles apart. From coarse
       shot 20 the one-bank stream covers every word of that bank, with four reads of coarse
       words the stream hits. Two more frames of a scene follow. Every GO is set up at a
       known edge and ``MAINT_STATUS`` is polled back to back
     - :doc:`registers` (Maintenance) and :doc:`accumulator` (Response time): DONE within
       26 cycles of the GO write's access phase (checked as 28 cycles from its setup edge,
       because the polls are two cycles apart), each response on ``maint_rsp_valid`` within
       24 cycles of the take;
       no flag in any response; the fine row read back exact; every counter of a read word
       between the events that reached it 200 cycles before GO and those accepted by DONE,
       its clip count between the clips those give (from zero for the one-bank stream, which
       drops events); per pixel, accepted events equal counts plus ``LOSS``
   * - ``test-top-maint_timeout``
     - On the idle block, a host write of bank 2 row 100 with
       ``u_regs.u_maint.maint_rsp_valid_i`` forced low from before GO, then a read of the row.
       Then a write of row 101 whose request is taken, after which ``maint_ready`` between the
       units is forced low as well, so the request stays open at the accumulator; writes of every ``MAINT`` register and a self-test start while PENDING is
       set, both forces released 1,000 cycles into the self-test, the row read, the rows
       cleaned, a self-test and two frames
     - :doc:`registers` (Request bound): BUSY alone 8,189 cycles after the GO setup and
       0x6 (answer lost) or 0xE (request open) in bits 3:0 of ``MAINT_STATUS`` 8,195 cycles
       after it; ``WATCHDOGS`` unchanged, EVENT_STATUS bit 11 and exactly one WATCHDOG
       vector of the error class; every ``MAINT`` write refused while PENDING is set; the
       self-test waits in step 0 and then passes; PENDING clear after the release; the next
       GO answered with DONE alone and the written row; every record exact
   * - ``test-top-awready_stall``
     - Frames of 64, 16 and 24 shots with a target on every pixel. Once the estimator has put
       out a quarter of frame 0's records, AWREADY is held low for 20,000 cycles, then the
       memory goes back to 70% ready
     - :doc:`result_store` (Waiting for the record queue): no burst accepted during the stall,
       not every record of the frame in the ring at its end, ``RING_DROP_FULL`` and
       ``RING_DROP_FIFO`` 0, every pixel of every frame in the ring, every record equal to
       the model's
   * - ``test-top-axi_wfirst``
     - Frames with targets on every fourth pixel under memories that tie one AXI channel to
       the other. Frames 0 and 1 run with WREADY held low until the AW of the burst on W has
       been offered, frames 2 and 3 with AWREADY high only in cycles in which W offers that
       burst's data (or once all of it has been taken), and frame 4 with both. The test ends
       itself when AWVALID or WVALID has been high for 20,000 cycles with no AW or W
       handshake
     - :doc:`result_store` (Bursts): no deadlock, W beats taken ahead of their AW under the
       second memory, every pixel of every frame in the ring, every record equal to the
       model's
   * - ``test-top-maint_write_busy``
     - In the coarse, gap and fine phases of frame 1, with ``STATUS.IDLE`` read 0 first,
       ``MAINT_CTRL`` GO with WRITE and then with WRITE and RAW to bank 0 row 0 and to the
       first row of the fine half (1,024 in the default build), the data registers loaded
       with a pattern, then a timed GO read of the row. One more frame, disable and tail,
       then both rows are read on the idle block
     - :doc:`registers` (Maintenance): PSLVERR on every write with ``MAINT_STATUS``
       unchanged, each read DONE within 26 cycles with no flag, every record equal to the
       model's, per pixel accepted events equal to counts plus ``LOSS``, both rows zero at
       the end
   * - ``test-top-turnaround_late``
     - Frames of 64, 20 and 24 shots. AWREADY is held low from a quarter into frame 0's
       estimation until frame 2's fine phase, so frame 0's run gets its deadline at frame
       1's gap start and its processing deadline at frame 2's gap start. Frame 1's fine job
       then starts with its own deadline due while frame 2's peak search also needs the scan
       engine. ``TURNAROUND`` is read in the fine phases of frames 1 and 2. The events that
       the two stopped readouts do not deliver reach ``LOSS`` through their loss reports,
       and the invariant is checked for every pixel with nothing taken out
     - :doc:`sequencer` (Deadlines, Processing deadline): ``TURNAROUND`` at most 16,384
       after both gaps, every record of frame 1 with cause deadline, 128 records per frame
       and the ring plus the drop counters equal to them, frames 2 and 3 estimated in full
       and equal to the model, per pixel accepted events equal to counts plus ``LOSS``
   * - ``test-top-awready_late``
     - Frames of 64, 16 and 24 shots with a target on every pixel and a ``MAX_AGE`` of 60
       ticks on the odd pixels. Once the estimator has put out a quarter of frame N's
       records, AWREADY is held low until fine shot 12 of frame N + 2, past the run's
       processing deadline at the gap start of N + 2, then the memory goes back to 70% ready
     - :doc:`result_store` (Waiting for the record queue), :doc:`sequencer` (Processing
       deadline): no burst accepted during the stall; one record per pixel of every frame,
       each in the ring or counted, with ``RING_DROP_FULL`` 0 and the missing records equal
       to ``RING_DROP_FIFO`` plus ``RING_DROP_AGE``, both above 0; among frame N's pixels
       without an age limit only a tail missing; RESULT_OVERFLOW set; a deadline record for
       every pixel of frame N + 1; every later frame complete with cause 0; every record
       equal to the model's, deadline records included; every W beat within its pixel's
       age limit; both invariants
   * - ``test-top-ring_rearm_disable``
     - Frames of 64, 16 and 24 shots. B responses are held once a frame's records flow,
       until two closed bursts wait for theirs. ``RING_CTRL.ENABLE`` is then cleared, set
       and cleared again within the re-arm wait, the responses are released, and a fresh
       enable is followed by one more frame
     - :doc:`result_store` (Disabling and enabling): ``RING_WPTR`` 0 straight after the
       enable and still 0 after the old ring's OKAY responses; after the fresh enable every
       record in its slot and ``RING_WPTR`` equal to the records answered OKAY
   * - ``test-top-sweep_queued``
     - Frames of 64, 16 and 24 shots with a target on every pixel and AWREADY held low. The
       timestamp is brought to 16,372 to 16,380 with ``TS_PRESCALE`` 0 and held there with
       ``TS_PRESCALE`` 0xFFFF, and frame 0 starts on it and is the only frame. Once the full
       record queue has held the estimator for 3,000 cycles, ``TS_PRESCALE`` 0 makes the
       records a quarter wrap old 4 to 12 ticks before the sweep at 32,768. AWREADY rises
       once the estimator has sent every record, then every entry is read
     - :doc:`result_store` (Wrap sweep, Committing records) and :doc:`interface` (Record
       age): the records 16,384 to 16,396 ticks old at the sweep; more records taken before
       the sweep and not committed than the commit point can drop for age before the mark;
       no burst taken while AWREADY is low, at most one burst (16 records) of the records
       taken before the sweep sent and none taken after it; ``RING_DROP_AGE`` equal to the records not sent with ``RING_DROP_FULL`` and
       ``RING_DROP_FIFO`` 0; ``SWEEP_MARKED`` at least the entries the model marks plus the
       queued records the commit point cannot have dropped first; ``SWEEPS`` as the model
       has it; every entry STALE or as the model holds it; every record equal to the
       model's and every W beat within its age limit
   * - ``test-top-maint_throughput``
     - The uniform stream in frame 0 and the one-bin stream (pixel 9, tick 4,321) in frame 1,
       each through a full 400-shot coarse phase at two events every cycle as in
       ``test-top-throughput``, with 20 gap and 8 fine shots. Through both coarse phases the
       host reads four coarse words of the one-bin word's bank in turn, the one-bin word
       among them, each read set up as soon as the previous one's data registers are read
     - :doc:`registers` (Maintenance), :doc:`accumulator` (Response time): every read DONE
       within 26 cycles of the GO write's access phase and answered within 24 cycles of the
       take, no flag, every counter between the events its word had received 200 cycles
       before GO and those accepted by DONE and the clip count between the clips those
       give; no event dropped in either stream; per pixel, accepted events equal counts plus
       ``LOSS``
   * - ``test-top-fine_give_up``
     - Frames of 56, 9 and 4 shots, markers every 1,125 cycles, a target in seven pixels of
       eight over an ambient of 12 counts per pixel and shot, and a ring that takes every
       beat at once. Two frames with ``WATCHDOG`` 170, then after a reset two more with 177.
       The busy banks slow the scan of the estimation, so give-ups meet a pixel whose words
       still arrive
     - :doc:`fine` (Watchdog) and :doc:`interface` (Aborted frames and watchdogs): at least
       one pixel given up by the estimator, every cause-4 record in its fixed form, every
       other record equal to the model's from its own words, 256 records in the ring per
       run, ``WATCHDOGS`` at least the pixels given up, no assertion
   * - ``test-top-marker_skip_last_coarse``
     - Frames of 12, 16 and 24 shots, markers every 1,125 cycles, a target in seven pixels
       of eight, ``SEQ_LIMIT`` 255. Three markers jump to index T + C - 1 = 63: from coarse
       shot 5 of frame 0, from gap shot 13 of frame 2 while its search reads half 0, and from
       fine shot 34 of frame 4. The lanes rest in the one coarse shot that follows the first
       two, because the half is still being emptied or cleared then. Frame 6 runs with a
       target in every fourth pixel, then disable and tail
     - :doc:`sequencer` (Frame timeline, Lost markers, Deadlines): phase and ingress
       counters in each shot after a skip, no records for frames 0 and 2, 128 for every
       other frame, each equal to the model's or to the deadline form, deadline records in
       frame 4, ``DEADLINE_MISSES`` equal to the runs that sent deadline outputs,
       ``SHOTS_LOST``, ``DEGRADED_FRAMES`` and ``FRAMES`` as the sequence model has them,
       per pixel accepted events equal to counts plus ``LOSS``, no assertion
   * - ``test-top-abort_after_give_up``
     - Frames of 16, 15 and 8 shots, a target in seven pixels of eight and a ring that
       takes every beat at once. In four frames ``WATCHDOG`` is set in the fine phase (8,
       6, 10 and 8) and the one-bank stream loads the banks in the next coarse phase, so the
       estimator gives pixels up ahead of a slow scan. The next frame is aborted right after
       the last record by turning on ``MARKER_TIMEOUT`` at 1, 100 cycles after it, or by a
       backward jump at the next marker. Markers pause for 12,000 cycles, then one clean
       frame with a target in every fourth pixel
     - :doc:`fine` (Watchdog), :doc:`sequencer` (Abort), :doc:`interface` (Aborted frames
       and watchdogs): at least one abort right after a last record that left while
       scan words of the given-up pixels were still to come, the aborted frame's first sequence record only once that
       scan has ended (:doc:`sequencer`, Records of an aborted frame), records with cause 0
       or 4 only and at
       least one cause 4 in each estimated frame, 128 sequence records per aborted frame
       after them, the clean frame all cause 0, every record in the ring, ``WATCHDOGS`` at
       least the pixels given up, ``STATUS.IDLE`` at the end, per pixel accepted events
       equal to counts plus ``LOSS``, no assertion
   * - ``test-top-marker_timeout_lower``
     - Frames of 64, 16 and 24 shots without events except single ones on lane 0 around the
       expected abort. Markers stop after coarse shot 5 three times: ``MARKER_TIMEOUT`` 9,000
       lowered to 4,000 2,631 cycles after the last marker, 1,900 held through the pause,
       and 9,000 lowered to 1,900 2,631 cycles after the last marker
     - :doc:`sequencer` (Abort): with 4,000 and 1,900 an event 1 cycle before the timeout
       accepted and events from 1 cycle after it rejected. With the lowering below the
       pause an event two cycles before the write's access phase accepted and events from
       the cycle before it rejected. ``ACCEPTED`` and ``REJ_PHASE`` as the testbench has them, ``STATUS`` idle
       and MARKER_TIMEOUT set after each, one record with cause sequence per pixel of the
       three frames
   * - ``test-top-selftest_sweep``
     - ``TS_PRESCALE`` 0 on an idle block, and one self-test per wrap sweep, its GO write's
       first access cycle 70, 69 and so on down to 50 cycles before the cycle in which the
       timestamp reaches a multiple of 32,768 (21 sweeps, 690,000 cycles)
     - :doc:`registers` (Self-test): every run reads 0x0000_3F02 and leaves ``STATUS.IDLE``
       high
   * - ``test-top-inject_single``
     - Frames of 64, 16 and 24 shots. One bit flipped through the macro model in each of the
       39 positions of each of the three columns, one flip per pixel, in the coarse half of
       one frame and the fine half of the next. A flipped word is one that no event has hit
       since its last scan or, in the coarse half, none for 3,000 cycles, so the increment
       pipeline and the scan both meet faults. The error log is cleared before each frame and
       read before the next.
     - every flip in a data or check bit counted once in ``ECC_CORRECTED``, none in the bits
       above them, no pixel flagged, every record exact against the model, the log holding
       one of the open faults with a syndrome of its class, one ECC_CORRECTED vector
   * - ``test-top-inject_double``
     - Every pair of the 31 used bit positions of each column (1,395 double-bit errors), 100
       pixels a frame, the coarse and the fine half in turn
     - ``ECC_UNCORRECTABLE`` one per fault, the faulted pixel's record cause ECC with no
       returns, every other record cause 0 and exact, the log and one
       ECC_UNCORRECTABLE vector per frame
   * - ``test-top-inject_address_0`` to ``_7``
     - Each of the 11 row-address bits stuck at 0 and at 1 on one bank (bank n in test n),
       one per frame, the column turning with the bit. The bit is stuck for four coarse
       shots, in which ambient light writes every group of every pixel, and the half bit
       stuck at 0 for four fine shots. On release every hidden row gets the contents of its
       alias, as a macro with the fault would still show them. Targets on every pixel.
     - at least one event behind the stuck bit and one address error per window, the log
       with kind address, the bank and the column of the fault and a syndrome of an address
       column, the logged pixel's record cause ECC, one vector, no corrected event, every
       pixel that is not flagged exact
   * - ``test-top-ecc_mid_search``
     - A double-bit error in the word with the most counts of the pixel three ahead of the
       scan, early, in the middle and late in the peak search, in three frames
     - the pixel's context cause ECC with no window, its record cause ECC, the log with the
       fault's bank, row, column, half, pixel and frame, one vector, every other record exact
   * - ``test-top-ecc_pair``
     - Default and small builds (pixel 69 in banks 0 and 7, pixel 26 in banks 2 and 3). While
       the block is idle, the two words of one scan group are written through ``MAINT_CTRL``
       with ``INJECT_CTRL.ARM`` set, one with a single-bit and one with a double-bit fault in
       slice 0. One frame follows, whose search reads both words in the same cycle. This is
       run twice, with the double-bit fault in the higher bank and then in the lower one,
       and the pixel gets no photons.
     - :doc:`interface` (Interrupts) and :doc:`registers` (Error log): ``ECC_CORRECTED`` and
       ``ECC_UNCORRECTABLE`` up by one each, both status bits with one vector each, the log
       holding the double-bit event with its bank, row, pixel and frame, the pixel's context
       and record cause ECC, every record exact
   * - ``test-top-loss_cut``
     - Default and small builds. A target on every pixel, frames of 6, 9 and 4 shots (3, 9
       and 4 shots of 500 cycles in the small build). In frame 0's fine phase both lanes
       carry the last pixel in one fine bin of its window 0 in every cycle, and frame 1's gap
       start stops the readout of half 1 before it reaches that pixel
     - :doc:`interface` (Events): ``LOSS`` of the last pixel equals its events of the
       discarded half plus the clips and drops of its delivered halves, and accepted events
       equal delivered counts plus ``LOSS`` for every pixel
   * - ``test-top-marker_reset_edge``
     - A good marker sampled at the rising edge that ends the internal reset, then one frame,
       with every assertion on
     - :doc:`interface` (Reset): the marker ignored, ``SHOTS_LOST`` 0 after a first marker two
       sequence numbers later, no assertion
   * - ``test-top-reset_edge_markers``
     - A good and a bad marker each presented in the last cycle of reset, then a good one in
       the first cycle after it
     - :doc:`interface` (Reset): no shot and no ``MARKER_PARITY`` from the markers at the
       edge, one shot from the marker after it
   * - ``test-top-small-maint_row_high``
     - Small build. A word written to bank 5 row 0x64, then a maintenance read with
       ``MAINT_ADDR`` ROW 0x164
     - :doc:`accumulator` (Maintenance port): row 0x64's word, DONE and a zero syndrome, no
       assertion
   * - ``test-top-peak_watchdog_one``
     - ``WATCHDOG`` 1 from the gap start to the fine start of three frames of 16, 16 and 4
       shots
     - :doc:`peak` (Watchdog): every pixel one context per frame, given up or as the model
       says, one record each, no assertion
   * - ``test-top-peak_give_up_ahead``
     - ``WATCHDOG`` 1 from the gap start, in three frames, the scan held 0, 40 and 400 cycles
       at its start inside the block, so that the search gives up pixels ahead of the scan
       (all of them in the third frame)
     - :doc:`peak` (Watchdog): one entry per pixel, every entry not given up as the model
       says, every record checked
   * - ``test-top-resets``
     - Reset alone while markers and both lanes keep running: in the coarse phase, in the gap
       with the search running, in the fine phase, in the coarse phase with the previous
       frame's estimation running (the reset cuts the access phase of a ``SEQ_LIMIT`` write)
       and in a tail estimation after a disable. A read, a write or a ``LOSS`` read has its
       setup phase in the first cycle after reset, then two frames with every checker.
     - :doc:`interface` (Clock and reset, Reset): the access completes without PSLVERR, the
       cut write takes effect once, the ingress counters equal the testbench's, counters,
       status, error log, self-test and ring error read their reset values, ``irq_o`` low,
       records resume and are exact
   * - ``test-top-abort_phases``
     - A backward jump of 7 and a forward jump of ``SEQ_LIMIT`` + 1 in the coarse phase, in
       the gap with the search running and in the fine phase; markers wait for
       ``STATUS.IDLE`` after each abort
     - :doc:`interface` (Aborted frames and watchdogs): one record with cause sequence per
       pixel of each aborted frame, in pixel order, after the records of the estimation under
       way, with the frame's number, timestamp and degraded flag; both invariants across
       every abort, the next frame at the first marker, ``FRAMES`` and one FRAME_ABORT vector
       per abort
   * - ``test-top-disable_phases``
     - ``CTRL.ENABLE`` cleared in the coarse phase, the gap and the fine phase, markers
       stopped after the end marker; new ``FINE_K``, ``PEAK_K``, ``WALK`` and ``OFFSET``,
       the self-test, then two frames
     - :doc:`sequencer` (Disable and tail): every pixel of the last frame has one record with
       cause 0 within the tail deadline, idle with both halves holding zero data; the
       self-test ends with DONE and every pass bit, its vector, the three words zero and the
       two table entries EMPTY; records with the new calibration exact
   * - ``test-top-single_bank``
     - The one-bank stream through the 64-shot coarse phase of frame 2 while frame 1 is
       estimated
     - drops, every one counted (accepted events equal counts plus ``LOSS``), no record with
       cause deadline, ``DEADLINE_MISSES`` 0, the LANE_DROP bit and one LANE_DROP vector of
       class overflow with LOST clear
   * - ``test-top-ring_errors``
     - SLVERR, DECERR and a withheld response with ``WATCHDOG`` at 3,000 cycles, each on the
       next burst after a gap start. The ring is re-armed a frame later, the third time with
       the withheld burst and the bursts behind it still unanswered, and the withheld
       response is released right after the re-arm
     - :doc:`result_store` (Responses and errors, Response watchdog, Disabling and enabling):
       ``RING_HALTED``, ``RING_ERR_ADDR`` and ``RING_ERR_CAUSE`` of the burst, the timeout
       halt seen within 48 cycles after the last W beat plus ``WATCHDOG``, one RING_ERROR
       vector, a whole frame's records in ``RING_DROP_FULL``, the error registers cleared by
       the re-arm, the responses of the timed-out burst and of the bursts behind it in
       neither ``RING_WPTR`` nor ``RING_SENT``, the next frames' records in the ring
   * - ``test-top-watchdogs``
     - ``WATCHDOG`` of 200 cycles for three frames, 12 cycles through one peak search, then
       0, with AW and W always ready and B within 8 cycles
     - :doc:`interface` (Aborted frames and watchdogs): one record per pixel, causes 0 and 4
       only, some of them 4, given-up contexts and records as :doc:`peak` and :doc:`fine`
       give them, ``WATCHDOGS`` at least the given-up contexts and records (it also counts
       expiries an engine ignores), one WATCHDOG vector, every record exact again with 0
   * - ``test-top-maint_host``
     - On the idle block, one histogram word through the ``MAINT`` registers: a normal write
       and a read, raw writes of the stored code, of one check bit and one data bit flipped
       in each slice, of two data bits in slice 0 and of the code one row bit and one bank
       bit away; a write in the cycle after GO, a write still open when the self-test
       starts, writes during the self-test, writes of five ``MAINT`` registers during a frame
       and their old values written back. Then counts and a clip count
       left by the host in a coarse word of pixel 40 before the first frame, with no events
       of that pixel
     - :doc:`registers` (Maintenance) and :doc:`accumulator` (Maintenance port): DONE with no
       flag and the word read back, the slice's corrected flag and the check bit's unit
       vector as syndrome, corrected data and an odd syndrome for a data bit, uncorrectable
       for two, an address error in every slice for a moved code with the syndrome by which
       the two addresses' codes of a zero word differ, PSLVERR and no change for
       every refused write, each write during the frame taken and read back, the open write
       done before the self-test and
       ``SELFTEST_STATUS`` 0x3F02; the host's counts in the frame's scan, the context the
       model gives for them, the clip count in ``LOSS``, the word zero after its scan, every
       record exact
   * - ``test-top-peak_give_up``
     - ``WATCHDOG`` 64 through the peak search of frame 1, and the scan channel held for 100
       cycles after word 40 of pixel 50 (valid and ready forced low inside the block, as a
       busy bank port would hold the scan, because the gap has no traffic that could)
     - :doc:`peak` (Operation): one context given up, pixel 50's, with 41 of its 64 words
       taken and its record cause 4, ``WATCHDOGS`` +1, one WATCHDOG vector, every other
       record of frames 0 to 2 exact
   * - ``test-top-stale_aborted``
     - A target on every pixel. ``TS_PRESCALE`` 0 from the end of frame 1, which waits until
       the next sweep is 18,200 ticks ahead; frames 2 and 3 aborted one shot into their
       coarse phase while frame 1 is estimated, so the sweep finds frame 2 at least 16,384
       ticks old and frame 3 younger, both still queued; then ``TS_PRESCALE`` 65,535 and
       ``MAX_AGE`` 8,000 on the even pixels
     - :doc:`sequencer` (Timestamp and wrap sweep) and :doc:`result_store` (Committing
       records): every record of frame 2 marked stale and none in the ring, no record of
       frame 3 marked, its odd pixels in the ring and its even pixels dropped for age, every
       record's mark as the sweeps give it, one sweep, ``SWEEP_MARKED`` at least the 128
       entries, every LG entry STALE afterwards
   * - ``test-top-abort_queue_full``
     - A target on every pixel. Frames 1 to 4 aborted one shot into their coarse phase while
       frame 0 is estimated, then three markers (one with a jump of 1,000) with the queue
       full, markers again once frame 1's records are out, frame 5 to its end
     - :doc:`sequencer` (Records of an aborted frame): the three markers start no frame
       (``STATUS`` not idle, phase idle, frame 4, ``FRAMES`` unchanged, their events rejected
       as outside a phase), frame 5 at the first marker afterwards, records in the order of
       frames 0 to 5 with 128 each, the aborted frames' records with cause sequence and exact
       fields, one FRAME_ABORT vector, ``FRAMES`` 6
   * - ``test-top-lost_markers``
     - Eleven frames with lost markers at every boundary: the last coarse shot, the first
       fine shot, the last fine shot, the next frame's first marker, three in a row across
       the gap start, a pair across the frame end, a pair across the fine start, two shots of
       the old frame and one of the new, one of the old and two of the new, and a marker with
       bad parity at a gap start. Frames 3 and 7 lose none. The reference model's sequencer
       (``bmb_ref_seq``) takes every marker beside the tracker, and after each loss
       ``STATUS``, ``ACCEPTED``, ``REJ_PHASE`` and ``REJ_FINE`` are read in the shot of the
       next marker.
     - :doc:`sequencer` (Lost markers and its Example): a lost shot degrades the frame its
       index falls in and moves no boundary; every record of frames 0 to 2, 4 to 6 and 8 to
       10 degraded and none of frames 3 and 7, every record exact, ``SHOTS_LOST`` 18,
       ``DEGRADED_FRAMES`` 9, ``MARKER_PARITY`` 1, ``FRAMES`` 11
   * - ``test-top-marker_wrap``
     - Frame 1 starts at sequence 65,500, so its gap start, fine start and end fall at 28, 44
       and 68, and loses 65,535 and 0 in its coarse phase. After a disable the markers pause
       and come back at 65,328, a jump that starts frame 3 because no frame runs. Frame 5
       starts at 0 and loses 65,535 and 0 across its first marker. ``STATUS`` and the
       counters are read at every boundary behind the wrap.
     - :doc:`interface` (Shot markers, Frames and phases): indices and deltas modulo 2^16,
       frames 1, 4 and 5 degraded, every record exact, ``SHOTS_LOST`` 4,
       ``DEGRADED_FRAMES`` 3, ``FRAMES`` 6
   * - ``test-top-regrid``
     - ``SEQ_LIMIT`` 255, ten frames, each skip a jump of the marker source. Frame 1 skips
       its gap (coarse index 60 or later to fine index 85), frame 2 jumps from fine index 90
       to 168 (``T + C``) across the wrap, frame 3 from fine index 90 to 167, frame 5 from
       coarse index 40 or later to 109 and frame 7 from coarse index 10 or later to 178. A
       skip out of the coarse phase waits for the previous frame's last record, and the lanes
       rest for four shots after it while half 0 is emptied. Frames 3 and 8 lose one more
       marker each (Not covered below).
     - :doc:`sequencer` (Lost markers, Deadlines): frames 3 and 8 start at their jump marker
       and frame 4 at ``s0 + T`` in its last coarse shot, with ``STATUS`` read at indices 63
       and 64 of each; frame 1's 128 context entries and records with cause deadline; no
       context entry and no record for frames 5 and 7; ``DEADLINE_MISSES`` 2 (frame 1's
       search and frame 3's estimation); frames 1 to 8 degraded; every other record exact;
       :doc:`result_store` (Record path): ``RING_DROP_FULL`` and ``RING_DROP_FIFO`` 0 and
       every record of the eight estimated frames in the ring
   * - ``test-top-host_inject``
     - Frames of 64, 16 and 24 shots. Seven pixels get a strong target in the middle of a
       chosen coarse word, and bank and row come from the bank hash and the row layout,
       worked back to half, pixel and word as a check against the reference model. Through
       ``INJECT_*``: a single-bit fault (a data bit armed while idle, a check bit armed at
       coarse shot 6), a double-bit fault (armed at coarse shot 6, and a data and a check
       bit armed while idle), a folded-address fault (a bank bit armed at coarse shot 6, a
       row bit armed while idle) and a double-bit fault in the pixel's fine word holding its
       target, armed at fine shot 2. The code column of every flipped bit is measured first,
       while idle, on the encoder (normal maintenance writes and ``MAINT_CHECK``).
     - :doc:`registers` (Injection, Error log), :doc:`accumulator` (Injection, ECC): ARM
       pending while idle and cleared by the unit's report in the coarse phase or gap (fine
       phase for half 1); the error log with the case's kind, bank, row, slice, half,
       pixel and frame and a syndrome equal to the XOR of the measured columns and of its
       class; ``ECC_CORRECTED`` or ``ECC_UNCORRECTABLE`` once per injection, so every later
       write-back of the word is clean; one vector of the right source; the pixel's context
       and record cause ECC with no window or returns for an uncorrectable fault, every
       other record cause 0 and equal to the model; the log still holding the last case at
       the end
   * - ``test-top-host_inject_arm``
     - On the idle block through maintenance writes to one word: the fields of every
       ``INJECT`` register; writes to another row and another bank with the arm pending; a
       data bit, a check bit, two bits, a folded row bit, a folded bank bit and a bit above
       the check bits, each followed by a second write; an ARM write while the arm is
       pending; ARM written 0; an ARM write set up two edges before the GO of a timed write
       and one at each edge from the end of GO to one edge after ARM falls, one per write;
       an arm pending when the self-test starts (bank 0 row 2) and one written while it
       runs (bank 0 row 1); an arm across a reset
     - :doc:`registers` (Injection, Self-test), :doc:`accumulator` (Injection, Maintenance
       port): no PSLVERR; other words clean and the arm still pending; the altered word in
       the macro equal to the clean word XOR the flip, or with the fold's columns in its
       check bits, the read's flags, syndrome and stored check bits to match, ARM clear
       after it and the second write clean; one altered write for ARM written twice, none
       after ARM written 0 or a reset; every ARM that reads set after a write is consumed
       by the next write and every clear one leaves it clean, re-armed from the meeting
       with the clear on; ``SELFTEST_STATUS`` 0x3F02 both times, ARM still set after it
       and the next write to the word altered; no ECC count or log entry from maintenance
       reads
   * - ``test-top-host_inject_meet``
     - The cycle in which ARM falls after a timed maintenance write, then an ARM write whose
       access phase is in the cycle that clears ARM, with reads of ``INJECT_CTRL`` in the
       next three cycles, and the same for writes up to three edges either side
     - :doc:`registers` (Injection) and :doc:`interface` (Register map, ``INJECT_CTRL``):
       the write reaches the accumulator one cycle later, and ARM reads 1 from the cycle
       after the write because it shows the pending arm; the next write is altered
   * - ``test-top-host_lg_inject``
     - Frames of 64, 16 and 24 shots. Through ``LG_INJECT_*``, each armed ahead of the
       estimator on the pixel's next record: one data bit, two bits, a folded pixel bit, a
       bit above the check bits, and an ARM write while the arm is pending; then armed
       while idle: one check bit, two bits held through a self-test (entry 1), a folded
       pixel bit, and one bit written while a self-test runs (entry 0)
     - :doc:`result_store` (Error injection, Table counters and events) and
       :doc:`registers` (Injection, Self-test): the altered column in the macro equal to
       the record's slice XOR the flip, ARM clear after the write; word 0 to 3 the exact
       record for one bit, CORRUPT for two bits and a fold; two word-0 reads add 2 to
       ``TABLE_CORRECTED`` or ``TABLE_UNCORRECTABLE`` (nothing for a bit above the check
       bits), one ECC_CORRECTED or TABLE_ERROR vector; the next record written clean;
       ``SELFTEST_STATUS`` 0x3F02 with the arm held, ARM still set after it

Results
~~~~~~~

Seed 1, every assertion on. The figures of ``test-top-registers``, ``test-top-ring_wrap``
and ``test-top-reset_first`` were taken with the random-state compile flags of the
Environment section, the others before them. With the flags every top-level target was run
again (through ``dv/tests/run_tests.py``, as ``make test`` does) and passed, apart from
``top-abort``, which fails for its known reason only.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Target
     - Figure
     - Requirement
   * - ``test-top-throughput``
     - drops per 900,000 events: 0 for uniform, one_bin, every_pixel_one_bin,
       one_pixel_all_bins, stride, periodic, sunlight and retroreflector; 675,992 for
       one_bank, all counted, previous frame on time. Clips: 895,905 one_bin, 375,840
       every_pixel_one_bin, 270,000 stride, 375,840 periodic, 670,530 retroreflector, none
       in the others
     - 0 drops for every named stream
   * - ``test-top-turnaround``
     - 8,229 cycles for 128 pixels
     - at most 16,384
   * - ``test-top-two_bin``
     - windows at the specified bases in both frames (6368/6496, 0/128, 16128/16256); ranges
       120,510 and 122,914 mm for targets at 120,517 and 122,915 mm, 596 and 2,994 mm for
       600 and 2,998 mm, 303,984 and 306,384 mm for 303,990 and 306,388 mm (frame 0);
       the 6 two-return records within 0.513 mm of the model; of all 255 pixels compared, 2
       (4 returns) passed only on the retry with the background moved by one step, worst
       0.476 mm against the moved model, and 253 share every decision with the unmoved
       model, worst 0.515 mm against it
     - within 2 mm
   * - ``test-top-model``
     - 290 single-target pixels, worst range error 0.544 mm; 114 pixels (114 returns) passed
       only on the retry with the background moved by one step, all for a confidence one
       step apart, worst 0.541 mm against the moved model; the other 176 share every
       decision with the unmoved model, worst 0.544 mm against it
     - within 2 mm
   * - ``test-top-step``
     - 256 records of two frames (0.25-tick steps), every one with a return within
       2.157 ticks of its target and a mean error of 0.065 tick over the 235 targets at
       least 8 ticks from the range ends; every record within 0.546 mm of the
       double-precision model, 92 of them only on the retry with the background moved by
       one step (all for a confidence one step apart, worst 0.538 mm against the moved
       model)
     - within 2 mm
   * - ``test-top-registers``
     - event to ``irq_o`` 5 cycles, IRQ_VECTOR setup phase to ``irq_o`` low 2 cycles; 56
       PSLVERR cases (59 in ``test-top-small-registers``) and 13 writes at a limit; on a full
       queue a vector three or two cycles before a pop is dropped with LOST set, one cycle
       before or in the pop's cycle it is queued
     -
   * - ``test-top-registers_header``
     - 92 header entries equal to the 92 of the testbench map; 125 reads at header
       addresses, 118 reset values compared; ``LG`` words 1 to 3 without wait states
     -
   * - ``test-top-selftest``
     - ``SELFTEST_STATUS`` 0x00003F02 in both runs, busy for 176 cycles each;
       ``TABLE_UNCORRECTABLE`` +2 and ``TABLE_UPDATES`` +4 over the two runs, ECC counters
       unchanged
     - all six pass bits
   * - ``test-top-irq_clear``
     - event to a read that sees its bit 5 cycles; at the meeting and one cycle later the
       bit stays set and vector 0x80000025 is queued, one cycle earlier the bit is clear and
       the queue empty
     - as specified
   * - ``test-top-marker_timeout``
     - ``irq_o`` high 2,005 cycles and ``STATUS.IDLE`` 4,584 cycles after the last marker,
       ``EVENT_STATUS`` 0x1000 and one MARKER_TIMEOUT vector, 128 records with cause
       sequence for the timed-out frame
     - at most 4,664
   * - ``test-top-clip_fine``
     - pixel 9: 2,844,000 accepted, 8,190 counts, ``LOSS`` 2,835,810, of which 139,905
       clipped in the coarse phase and 2,695,905 in the fine phase, no drop
     - more than 1,048,576 clipped in the fine phase, invariant exact
   * - ``test-top-watchdog``
     - 4 context entries and 6 records with cause watchdog, 506 records checked against
       the model. The peak search gave up 2 pixels before their last word was taken and 2
       after it
     - at least one of each
   * - ``test-top-abort_close``
     - 3 aborted frames with 128 records with cause sequence each, up to 3 waiting in the
       abort queue at once, 768 records in order
     - 128 per aborted frame, at least 2 waiting
   * - ``test-top-sweep``
     - 3 sweeps, 128 records marked stale and 512 not, no wrong mark or pulse
     - no wrong mark or pulse
   * - ``test-top-reset_fine_lost_marker``
     - ``COARSE_SHOTS`` 400 without PSLVERR, ``REJ_PHASE`` 2, ``ACCEPTED`` 0, 256 records
       after reset, ``SHOTS_LOST`` and ``DEGRADED_FRAMES`` 0
     - as specified
   * - ``test-top-ring_wrap``
     - 256 records through the 64-record ring with no drop (``RING_WPTR`` 256); the host
       stopped at ``RING_RPTR`` 272 (slot 16), then ``RING_WPTR`` 336 and 304 of 640
       records in ``RING_DROP_FULL``
     - as specified
   * - ``test-top-reset_first``
     - the read in the first cycle after each release ends at release + 4 with 400 and no
       PSLVERR, ``REJ_PHASE`` 2, ``STATUS.CLEARED`` seen 2,066 and 2,067 cycles after the
       two releases, 128 records of frame 0 by the gap of the second frame, 31 edges with
       ``rst_ni`` low checked; the 132 power-up runs pass
     - as specified
   * - ``test-top-smoke``
     - 384 records, every one equal to the reference model; one lost marker gives
       ``SHOTS_LOST`` 1 and ``DEGRADED_FRAMES`` 1
     -
   * - ``test-top-small-corners``, ``test-top-wide-corners``
     - small: edge targets at ticks 20 and 16,372 (coarse bins 0 and 127) each with a
       return within 8 ticks, both close pairs as specified, the retroreflector pixel with
       10-bit counters clipped 426,628 increments in the coarse half and 158,021 in the fine
       half, ``LOSS`` 584,649, no drop, 96 records exact. Wide: 14-bit counters, 375,169 and 109,940
       clipped, ``LOSS`` 485,109, no drop, 384 records exact. The default build clips
       412,063 and 146,736 (``LOSS`` 558,799)
     - two returns above the span, one merged below it, invariant exact
   * - ``test-top-small-two_bin``, ``test-top-wide-two_bin``
     - small: windows at 12736/12992, 0/256 and 15872/16128 (bins 125 and 127), so both
       edge pairs abut, every range within 25 mm of its target, the 6 two-return records
       within 0.495 mm of the model, all 64 records compared (one background pixel with two
       stray returns in both block and model). Wide: the default build's windows, the 6
       two-return records within 0.468 mm, 255 records compared
     - two returns, range within 2 mm
   * - ``test-top-small-clip_fine``, ``test-top-wide-clip_fine``
     - pixel 9, 2,844,000 accepted in both. Small (tick 4289, fine bin 32 of 64): 2,046
       counts, ``LOSS`` 2,841,954, 142,977 clipped in the coarse phase and 2,698,977 in the
       fine phase. Wide: 32,766 counts, ``LOSS`` 2,811,234, 127,617 and 2,683,617 clipped.
       No drop
     - more than 1,048,576 clipped in the fine phase, invariant exact
   * - ``test-top-small-ecc_mid_search``, ``test-top-wide-ecc_mid_search``
     - three double-bit errors three pixels ahead of the scan, at pixels 5, 15 and 25
       (small) and 13, 53 and 93 (wide), each pixel's context and record cause ECC with no
       window, the log exact, ``ECC_UNCORRECTABLE`` 3
     - as specified
   * - ``test-top-small-model``, ``test-top-wide-model``
     - small: 184 single-target pixels of ten frames (232 with seed 2, run on its own),
       worst range error 0.732 mm, none only on the retry (the 256-tick windows catch more
       stray counts, so only 184 of the 320 records hold at most one return in both). Wide: 289 pixels, worst 0.550 mm, 115 only on the retry. Every retry
       was for a confidence one step apart
     - within 2 mm
   * - ``test-top-small-step``, ``test-top-wide-step``
     - small: 160 records of five frames (0.8-tick steps), every one with a return within
       2.508 ticks of its target, mean error -0.060 tick over 153 inner targets, every
       record within 0.734 mm of the model (2 only on the retry). Wide: 256 records, worst
       1.958 ticks from the target, mean error 0.059 tick over 235, within 0.546 mm of the
       model (83 only on the retry)
     - within 2 mm
   * - ``test-top-small-inject_single``, ``test-top-wide-inject_single``
     - small: 156 flips (2 columns of 39 bits, coarse and fine half, six frames), 152 in the
       38 used bits of a column, ``ECC_CORRECTED`` 152, no pixel flagged, 256 records
       exact. Wide: 234 flips, 198 in the 33 used bits, ``ECC_CORRECTED`` 198, no pixel
       flagged, 512 records exact
     - every single-bit error corrected
   * - ``test-top-small-inject_double``, ``test-top-wide-inject_double``
     - small: 1,406 double-bit errors (703 pairs of 38 used bits in 2 columns) in 44
       frames, ``ECC_UNCORRECTABLE`` 1,406, ``ECC_CORRECTED`` 0, 1,406 pixels flagged, each
       with a record of cause ECC, every other record exact. Wide: 1,584 double-bit errors (528 pairs of 33 used bits in 3
       columns) in 16 frames, ``ECC_UNCORRECTABLE`` 1,584, ``ECC_CORRECTED`` 0, 1,584 pixels
       flagged, each with a record of cause ECC, every other record exact
     - every double-bit error flagged
   * - ``test-top-small-throughput``, ``test-top-wide-throughput``
     - drops per 900,000 events, small: 0 for uniform, one_bin, every_pixel_one_bin,
       one_pixel_all_bins, stride, periodic, sunlight and retroreflector; 675,095 for
       one_bank, all counted, previous frame on time. Clips: 898,977 one_bin, 867,264
       every_pixel_one_bin, 769,056 one_pixel_all_bins, 809,976 stride, 867,264 periodic,
       674,339 retroreflector, 159,413 one_bank, none in uniform and sunlight. Wide: 0 for
       the same eight streams; 675,992 for one_bank, all counted, previous frame on time.
       Clips: 883,617 one_bin, 51,668 stride, 658,152 retroreflector, none in the others
     - 0 drops for every named stream
   * - ``test-top-ecc``
     - ``ECC_CORRECTED`` 1, ``ECC_UNCORRECTABLE`` 1, one pixel flagged
     -
   * - ``test-top-table_inject``
     - three macro columns; 768 single-bit faults, all read exact; 6,048 double-bit faults,
       the 3,384 in stored bits read CORRUPT; 42 stuck row address bits with 5,376 reads,
       the 2,688 of moved rows read CORRUPT; ``TABLE_CORRECTED`` 2,880 and
       ``TABLE_UNCORRECTABLE`` 6,072 as expected; no wrong record read as good
     - no wrong record read as good (R6)
   * - ``test-top-sweep_stale``
     - ``TS_PRESCALE`` 0: five sweeps, the unrefreshed entry read 169 times, STALE from its
       16th read on, three reads at a sweep (word-0 wait up to 137 cycles), 33 self-tests
       against the sweep; ``TS_PRESCALE`` 15: the refreshed entry read 240 times, never
       STALE; ``SWEEPS`` 6 and ``SWEEP_MARKED`` 126 as the model has them
     - STALE at every read after the first (R2, R11)
   * - ``test-top-age_long``
     - 896 records, 185 sent, 711 in ``RING_DROP_AGE`` (401 of them marked by the sweep
       before the estimator put them out), every W beat and every entry read as data within
       its ``MAX_AGE`` (closest 9 ticks), ``SWEEP_MARKED`` 302 for at least 301 marked entries
     - no record beyond its age limit, every record counted (R3)
   * - ``test-top-snapshot``
     - 518 reads in the first cycle after a reset (every LG word of 128 pixels and the six
       ``ERRLOG`` registers), all EMPTY, NO-SNAPSHOT or an empty log; in three pairs B was
       updated 420 to 610 cycles after its word-0 read and its words 1 to 3 still gave the
       old entry; reads of words 1 to 3 with wait states 0 of 1,962 LG reads
     - words 1 to 3 without a wait state (R5)
   * - ``test-top-selftest_table``
     - ``SELFTEST_STATUS`` 0x0000_3F02, ``TABLE_UNCORRECTABLE`` +1, ``ECC_CORRECTED`` and
       ``ECC_UNCORRECTABLE`` unchanged, ``EVENT_STATUS`` 0xC000, entries 0 and 1 EMPTY and
       the other 126 unchanged, GO refused while enabled and during a frame
     - :doc:`interface`, Self-test
   * - ``test-top-selftest_sweep``
     - 21 of 21 runs 0x0000_3F02, ``STATUS.IDLE`` high after each
     - :doc:`registers`, Self-test
   * - ``test-top-inject_single``
     - 234 flips (3 columns of 39 bits, coarse and fine half), 186 in data or check bits:
       ``ECC_CORRECTED`` 186, ``ECC_UNCORRECTABLE`` 0, no pixel flagged, 512 records exact
     - every single-bit error corrected
   * - ``test-top-inject_double``
     - 1,395 double-bit errors in 14 frames: ``ECC_UNCORRECTABLE`` 1,395, ``ECC_CORRECTED`` 0,
       1,395 pixels flagged, each with a record of cause ECC, every other record exact
     - every double-bit error flagged
   * - ``test-top-inject_address_0`` to ``_7``
     - 22 stuck row bits per bank, 176 in all: an address error in every window, the log
       with the bank and the column of the fault in every window, 847 to 1,250 events behind
       the stuck bits per bank, 22,959 to 23,210 uncorrectable events and 4,003 to 4,110
       flagged pixel halves per bank, no corrected event, every unflagged pixel exact
     - every stuck address bit flagged
   * - ``test-top-ecc_mid_search``
     - three double-bit errors three pixels ahead of the scan at pixels 10, 50 and 90, each
       pixel's context and record cause ECC with no window, the log exact
     - as specified
   * - ``test-top-resets``
     - five resets in mid-traffic, each access in the first cycle after reset without
       PSLVERR, the cut ``SEQ_LIMIT`` write read back as 77, 384 exact records after the last
       reset, six frame timestamps within eight cycles of the prescaled count
     - as specified
   * - ``test-top-abort_phases``
     - six aborts, 768 records with cause sequence (128 per aborted frame), 1,152 other
       records exact, 14,470 events of cleared halves, ``FRAMES`` 15
     - one record per pixel of each aborted frame
   * - ``test-top-disable_phases``
     - the tail's last record 17,986, 16,613 and 16,338 cycles after the end marker for a
       disable in the coarse phase, the gap and the fine phase; ``SELFTEST_STATUS`` 0x3F02
       each time; 1,408 records exact
     - within the tail deadline of 90,000 cycles
   * - ``test-top-single_bank``
     - 109,030 of 144,000 coarse events dropped, all counted, no record with cause deadline,
       ``DEADLINE_MISSES`` 0
     - previous frame on time, invariant exact
   * - ``test-top-ring_errors``
     - SLVERR and DECERR: 128 records dropped while halted, the next frame's 128 records in
       the ring after the re-arm; timeout: halt seen by a read set up eight cycles after the
       last W beat plus ``WATCHDOG`` (reads every eight cycles), the timed-out burst's
       record and the 4 records of the bursts behind it answered during the re-arm wait and
       counted nowhere
     - as specified
   * - ``test-top-watchdogs``
     - 384 records in the three frames with the watchdog set, 355 with cause 0 and 29 with
       cause 4 (28 given up by the estimator, 1 by the search at 12 cycles), ``WATCHDOGS``
       29, longest time from a pixel's last scan word to its record 685 cycles and to its
       context 21 cycles
     - one record per pixel, causes 0 and 4
   * - ``test-top-maint_host``
     - bank 3 row 1200 written and read back exact; a flipped check bit gives the corrected
       flag of its slice and its unit vector (0x02, 0x04 and 0x08 in slices 0 to 2); data
       bits 5, 32 and 59 corrected with syndromes 0x15, 0x1A and 0x25; two bits
       uncorrectable; the code moved by row bit 4 and by bank bit 0 gives an address error
       in all three slices with syndromes 0x54 and 0x1F, the differences of the zero words'
       codes; PSLVERR on the write after GO, on 3 writes during the self-test and 6 during a
       frame; ``SELFTEST_STATUS`` 0x3F02 after the open write; the preloaded word of pixel 40
       gives window 0 at base 6432 and ``LOSS`` 5; 256 records exact
     - as specified
   * - ``test-top-peak_give_up``
     - pixel 50 given up 65 cycles into the pause with 41 of its 64 words taken,
       ``WATCHDOGS`` +1, ``CONTEXT`` 0x0 and 0x44, ``WINDOW`` 0x10000 and 0x0, frame 1 with
       127 records of cause 0 and 1 of cause 4, 383 of 384 records exact
     - one pixel given up, every other record exact
   * - ``test-top-stale_aborted``
     - frame 2 started at timestamp 14,675, so 18,093 ticks old at the sweep, which came
       while frame 1 had put out 66 of its 128 records; 128 records of frame 2 all marked
       and none in the ring, frame 3 none marked and its 64 odd pixels in the ring; 62
       records of frame 1 marked; ``SWEEPS`` +1, ``SWEEP_MARKED`` +128,
       ``RING_DROP_AGE`` +291 after the aborts; no wrong mark; every LG word STALE
     - as specified
   * - ``test-top-abort_queue_full``
     - frames 1 to 4 aborted 4,500 cycles apart, the queue full after 65 of frame 0's
       records; after the three markers ``STATUS`` 0x00040002 and ``FRAMES`` 5; records in
       the order of frames 0 to 5, 512 with cause sequence, 256 exact; ``FRAMES`` 6
     - no frame started with the queue full, no record lost
   * - ``test-top-lost_markers``
     - 18 lost shots in ten places and one marker with bad parity over 11 frames;
       ``STATUS`` and the counters as the tracker has them in the shot after every loss;
       1,408 records exact, all 128 records of frames 0 to 2, 4 to 6 and 8 to 10 degraded and
       none of frames 3 and 7; ``SHOTS_LOST`` 18, ``DEGRADED_FRAMES`` 9, ``MARKER_PARITY`` 1,
       ``FRAMES`` 11, the reference model's sequencer the same; 103,370 events accepted,
       all counted
     - each lost shot degrades its own frame (:doc:`sequencer`, Example)
   * - ``test-top-marker_wrap``
     - ``STATUS`` at indices 63, 64, 79 and 80 of frame 1 and 63 and 64 of frame 5, all
       behind the wrap, as the index gives; 768 records exact, frames 1, 4 and 5 degraded
       and frames 0, 2 and 3 not; ``SHOTS_LOST`` 4, ``DEGRADED_FRAMES`` 3, ``FRAMES`` 6
     - as specified
   * - ``test-top-regrid``
     - skips from index 60 to 85, 90 to 168, 90 to 167, 40 to 109 and 15 to 178; frames 3
       and 8 at index 0 and frame 4 at index 63 after their jump markers, their gaps at
       index 64; frame 1 with 128 cut context entries and 128 records with cause deadline;
       frame 3 with 9 records estimated and 119 with cause deadline; ``RING_DROP_FULL`` and
       ``RING_DROP_FIFO`` 0, all 1,024 records in the ring; no context entry and no record
       for frames 5 and 7; 777 records exact and 247 with cause deadline;
       ``DEADLINE_MISSES`` 2, ``SHOTS_LOST`` 409, ``DEGRADED_FRAMES`` 8, ``FRAMES`` 10;
       16,480 events of cleared or cut halves
   * - ``test-top-host_inject``
     - seven cases in frames 0 to 6, each logged with its kind, bank, row, slice, half,
       pixel and frame; syndromes 0x1C (data bit 9 of slice 1), 0x08 (check bit 3), 0x24
       and 0x1D (two bits), 0x1F (bank bit 0), 0x54 (row bit 4) and 0x44 (two bits, half
       1), each the XOR of the measured columns; ARM cleared 406 to 1,615 cycles after an
       arm in a frame, and with the frame's first hits after an arm while idle;
       ``ECC_CORRECTED`` 2, ``ECC_UNCORRECTABLE`` 5, 5 records with cause ECC, 1,024
       records equal to the model
     - as specified
   * - ``test-top-host_inject_arm``
     - ``MAINT_SYNDROME`` 0x1C, 0x10 (check bit 4 of slice 2), 0x21, 0x51, 0x2F and 0 for
       bit 33, each the measured columns, with the altered word in the macro; with GO set
       up at edge T the altered word is in the macro at T+4 and ARM first reads 0 at T+6;
       an ARM write set up at T+3 is merged into the pending arm, from T+4 on it re-arms;
       ``SELFTEST_STATUS`` 0x3F02 with an arm held both times
     - as specified
   * - ``test-top-host_inject_meet``
     - ARM write set up at T+4: ARM reads 1 at T+6, T+7 and T+8, and the next write is
       altered
     - as specified
   * - ``test-top-host_lg_inject``
     - nine cases: one bit (a data bit, a check bit, ARM written twice, written during a
       self-test) reads exact with ``TABLE_CORRECTED`` +2 for two reads, two bits and a fold
       read CORRUPT with ``TABLE_UNCORRECTABLE`` +2, bit 52 reads exact and counts nowhere;
       ``SELFTEST_STATUS`` 0x3F02 with an arm held both times; every next record clean;
       ``TABLE_CORRECTED`` 8 and ``TABLE_UNCORRECTABLE`` 10 at the end
   * - ``test-top-selftest_timeout``
     - table step: BUSY one cycle before the earliest end (8,242 cycles after BUSY rose),
       0x0006_0706 at the latest end (8,248, step 5 answered 49 cycles after BUSY rose and
       step 6 sent its request 6 cycles later), PENDING never set; maintenance step:
       0x0000_0009 (BUSY and PENDING) 8,192 cycles after BUSY rose and 0x0000_0006 one cycle
       later; host request: ``MAINT_STATUS`` 0x0000_0011 (BUSY and the earlier CORRECTED)
       in cycle 8,192 of BUSY, 0x0000_001E (PENDING for one cycle) in cycle 8,193 and
       0x0000_0016 after it, one WATCHDOG vector per run; late write: step 0's request
       taken 3 cycles after the end of its wait in the measuring self-test, then taken by the
       accumulator in the abandoned cycle and answered two cycles later, row 0
       then 0x0000_0012 with syndrome 0x07 in slice 0; an answer in cycle 8,191 gives 0x0000_3F02 and one in cycle 8,192
       0x0000_0006; every self-test after a timeout 0x0000_3F02; 768 records exact
     - as specified
   * - ``test-top-table_check_count``
     - 384 stored slices all agreeing with the testbench's code; 3 pixels with 6 cases each,
       every case read as expected (15 CORRUPT and 3 STALE), 30 TABLE_ERROR pulses, each one
       for a CORRUPT word-0 read, those of a wrong check code one cycle after the answer;
       each restored entry read as its record with no counter moved
     - as specified
   * - ``test-top-maint_stream``
     - 18 host requests, 8 on the idle block and 10 under both lanes busy, worst 24 cycles
       from the GO setup edge to the setup edge of the read that saw DONE, worst 21 cycles
       from the take to the response on ``maint_rsp_valid``; the six reads of the streamed
       word found counter 3 at 4,095 and clip counts from 3,181 to 21,133, each inside the
       events the word had received (for example 7,276 against 6,882 to 7,308); fine rows
       read back exact; 33,718 events dropped by the one-bank stream, all counted, 384
       records exact. Small build, before the writes moved to the idle block (run on the
       small simulator, not in ``make test``): 18 requests, worst 22 and 18 cycles
     - 26 cycles from the GO access phase, 24 from the take
   * - ``test-top-maint_timeout``
     - BUSY alone 8,189 cycles after the GO setup, 0x0000_0006 (answer lost) and
       0x0000_000E (request open) 8,195 cycles after it, one WATCHDOG vector each,
       ``WATCHDOGS`` unchanged; six ``MAINT`` writes refused while PENDING; the self-test
       started while PENDING was set read 0x0000_3F02, and so did the next one; both rows
       read back as written with DONE alone; 384 records exact
     - 8,192 cycles, then DONE and TIMEOUT
   * - ``test-top-awready_stall``
     - frame 0: 32 records out before the stall, 33 during its 20,000 cycles (the queue's
       32 and the one held by the estimator), 31 of them in the ring at its end and all 128
       after; ``RING_DROP_FULL`` and ``RING_DROP_FIFO`` 0, 384 records exact. Small build
       (small simulator): 8 before, 24 during, the rest after, none dropped
     - no record lost
   * - ``test-top-axi_wfirst``
     - passes. Before its fix (Known failures, below) 93 bursts under the first memory, then a deadlock under the
       second one with AWVALID high and WVALID low
     - no deadlock, no record lost
   * - ``test-top-maint_write_busy``
     - passes. Before its fix (Known failures, below) all 12 writes taken, worst GO read 8 cycles
     - PSLVERR on every write
   * - ``test-top-turnaround_late``
     - ``TURNAROUND`` 12,064 cycles after frame 1's gap (frame 0's scan stopped at its
       start) and 8,226 after frame 2's (frame 1's job started with its deadline due),
       DEADLINE_MISSES 2, all 128 records of frame 1 with cause deadline, 62 of frame 0
       with cause deadline and 63 dropped into ``RING_DROP_FIFO``, 450 records exact
     - at most 16,384
   * - ``test-top-awready_late``
     - frame 0: 32 records out and 31 in the ring when AWREADY fell at cycle 129,077, no
       burst accepted until it rose at cycle 340,877 (fine shot 12 of frame 2); frame 0's
       128 records (66 with cause 0, 62 with cause deadline) left 49 in the ring, 63 in
       ``RING_DROP_FIFO`` and 16 in ``RING_DROP_AGE``, the even pixels missing from pixel
       66 on and 48 odd pixels missing; frame 1 with 128 deadline records, all in the ring;
       frames 2 to 4 complete with cause 0; 450 records exact and 190 deadline records equal
       to the model's; 561 W beats, none beyond its age limit; ``RING_DROP_FULL`` 0,
       ``DEADLINE_MISSES`` 2, RESULT_OVERFLOW set; 2,089 events cleared by the two stopped
       scans, the invariant exact for the rest
     - every pixel one record or one count
   * - ``test-top-maint_throughput``
     - 29,124 host reads of bank 7 (pixel 9 word 16, the one-bin word, and pixels 127, 122
       and 117), 14,667 under the uniform stream and 14,457 under the one-bin stream, every
       one inside the bounds of its word; worst 26 cycles from the GO setup edge to the setup
       edge of the read that saw DONE, worst 23 cycles from the take to the response; 0
       drops of 900,000 events in each stream, 895,905 clipped in the one-bin stream;
       invariant exact, 512 records exact
     - no drop in either stream, 26 and 24 cycles
   * - ``test-top-sweep_queued``
     - frame timestamp 16,377, so the records were 16,391 ticks old at the sweep; 34 records
       taken before it, 1 of them committed and sent, 33 held in the store, of which the
       commit point can have dropped 10 for age before the mark; 94 records after it, 92 of
       them marked by the estimator, none sent; ``RING_DROP_AGE`` 127, ``RING_DROP_FULL`` and
       ``RING_DROP_FIFO`` 0; ``SWEEPS`` 1; ``SWEEP_MARKED`` 62 against at least 34 table
       entries and 23 queued records; 128 entries read, none with data;
       ``cover_sweep_queued_record`` hit once (its data file read with ``verilator_coverage``)
     - a marked record is never sent

Run time
~~~~~~~~

The whole top-level set (every target above) was run with ``make test TEST_JOBS=2 NPROC=2``
from an empty build folder, pinned to two cores of the development machine, which other jobs
were sharing at the time. It took 10 min 37 s of wall time and 836 s of CPU time (with four
frames in ``test-top-model``, now three), so on two free cores it needs about 7 min. That is
above the 6 min we aim at, and most of it cannot be cut without dropping a check. The
compile of the default build takes about 150 s of CPU time, and the small and wide builds,
compiled without C++ optimization, about 55 s each. ``test-top-throughput`` simulates 5.3
million cycles at two events a cycle (100 to 110 s alone), because every named stream needs
its own full 400-shot coarse phase. The other tests take 30 s or less each,
``test-top-clip_fine`` (1.46 million cycles) about 25 s.

That run predates the random-state compile flags. With them, ``make build-top-0 NPROC=2``
took 225 s of wall time and 267 s of CPU time on two shared cores.

``test-top-reset_first`` and ``test-top-ring_wrap`` were added after that run and are not in
its figures. Alone, on one core of the shared machine, ``make test-top-reset_first`` took
69 s (11 s for the full run and the rest for the 128 power-up runs) and
``make test-top-ring_wrap`` 30 s.

The integrity and recovery tests (``test-top-inject_single`` to ``test-top-watchdogs`` in the
plan) were added after that run too. Two at a time on the shared machine they took from 19 s
to 150 s each, about 24 min of CPU time together, most of it the eight
``test-top-inject_address`` runs of 24 frames each.

``test-top-maint_host``, ``test-top-peak_give_up``, ``test-top-stale_aborted`` and
``test-top-abort_queue_full`` came last. Two at a time on the shared machine they took 10 s,
16 s, 14 s and 13 s of wall time, for 262,230, 376,914, 292,479 and 312,920 cycles, and
``test-top-smoke`` took 20 s beside them. ``make build-top-0 NPROC=2`` with them took 13 to
17 min of wall time on the busy machine. Seeds 2 and 3 pass as well.

``test-top-lost_markers``, ``test-top-marker_wrap`` and ``test-top-regrid`` were added after
them. On the shared machine they took 110 s, 56 s and 81 s of wall time for 1,312,827,
749,829 and 893,101 cycles, the first and the last side by side, and ``make build-top-0
NPROC=2`` with them took 21 min.

The host injection tests came after those. Four at a time on a busy machine (a load of
about 14 on eight cores) ``test-top-host_inject``, ``test-top-host_inject_arm``,
``test-top-host_inject_meet`` and ``test-top-host_lg_inject`` took 82 s, 3 s, 2 s and 113 s
of wall time, for 1,022,467, 16,587, 9,968 and 1,528,015 cycles. ``make build-top-0
NPROC=6`` with them took 27 min of wall time on that machine, most of it one C++ file of
the main test process. Seeds 2 and 3 give the same results.

``test-top-selftest_timeout`` and ``test-top-table_check_count`` took 55 s and 16 s of wall
time side by side on the shared machine, for 816,989 and 266,922 cycles. The first spends
most of it in its four frames and in the six self-tests that wait about 8,192 cycles each.

The corner, model, campaign and throughput tests of the small and wide builds came after
that. They ran one at a time beside a compile on the shared machine, at a load of 13 to 17
on eight cores, so the times below are about twice those of an idle core.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Test
     - ``test-top-small-<name>``
     - ``test-top-wide-<name>``
   * - ``corners``
     - 24 s
     - 26 s
   * - ``two_bin``
     - 22 s
     - 17 s
   * - ``clip_fine``
     - 103 s
     - 90 s
   * - ``ecc_mid_search``
     - 57 s
     - 40 s
   * - ``model``
     - 60 s
     - 26 s
   * - ``inject_single``
     - 41 s
     - 23 s
   * - ``inject_double``
     - 299 s
     - 133 s
   * - ``throughput``
     - 279 s (5.30 million cycles)
     - 710 s (5.31 million cycles)
   * - ``step``
     - 92 s (597,683 cycles, beside a compile)
     - 19 s

Because of these tests the small and wide builds are now compiled with ``-O1`` like the
default build. Compiled with ``-O0``, the small build's throughput test with 40-shot coarse
phases (``+COARSE=40``, 849,250 cycles) took 355 s, about 2,400 cycles a second, so the full
test would take about 2,200 s, against 279 s with ``-O1``. The compile costs more in
return. ``make build-top-1 NPROC=2`` took 163 s with ``-O0`` (before these tests, on a
quieter machine) and 1,890 s and 1,218 s in two compiles with ``-O1``, and ``make
build-top-2 NPROC=2`` 1,218 s with ``-O1``. Those compiles were made before each test got a
process of its own (Environment), when almost all of the time was GCC on the one large
coroutine function described under Where the time goes. ``make build-top-0 NPROC=1`` took
2,141 s beside them.

Cover points
------------

The cover points of the test plan are cover properties in ``dv/tb/bmb_tb_cover.sv``, which
the testbench binds into ``bmb_tcspc`` as ``u_tb_cover``. They read the design's internal
signals through hierarchical names. Every test simulator of ``make test`` is compiled with
``--coverage-user`` (Coverage below), counts every property and writes the counts to the
test's data file. A simulator compiled without it (a mutation row's) leaves the properties
out. In the database a
point is a ``v_user`` point whose comment is the property's label, so ``verilator_coverage``
shows ``cover_queue_full`` at ``bmb_tb_top.u_dut.u_tb_cover.cover_queue_full``.
``dv/coverage/cover_points.tsv`` lists every label with the builds in which it must be hit,
and ``dv/coverage/exclusions.tsv`` would hold a point that cannot be hit, with its reason.
No point is excluded at present.

The points on the banks are an OR over the eight banks. A forward is split by the lanes
whose events the queue head carries, which the bank does not record. So the module keeps a
tag of its own beside every request of a bank, set from the lane that pushed it, merged as
the queue merges entries and carried down the read, syndrome and correct stages. A
same-word pair, both lanes' events of one cycle on one word, enters as one request and
counts as both lanes, as does an entry that took merges from both lanes. "Clips on both
lanes in one cycle" is an add of the hold stage that carries a same-word pair and adds at
least 2 to the clip count.

An abort by a marker jump is counted as backward when the marker's distance from the
previous marker, modulo 2^16, has its top bit set, and as forward otherwise. A held frame
timestamp is the running frame, an entry of the abort queue, the frame of a half job or the
frame in the fine estimator.

.. list-table::
   :header-rows: 1
   :widths: 30 30 28 12

   * - Point
     - Property
     - Tests that hit it (most hits first)
     - Builds
   * - return in the first coarse bin
     - ``cover_first_coarse_bin``
     - ``test-top-throughput``, ``test-top-wide-throughput``, ``test-top-single_bank`` and
       36 more
     - any
   * - return in the last coarse bin
     - ``cover_last_coarse_bin``
     - ``test-top-inject_double``, ``test-top-host_lg_inject``,
       ``test-top-wide-inject_double`` and 31 more
     - any
   * - two targets in one coarse bin, two returns
     - ``cover_two_returns_one_window``
     - ``test-top-throughput``, ``test-top-wide-throughput``, ``test-top-inject_address_1``
       and 62 more
     - any
   * - two targets in one coarse bin, merged
     - ``cover_merged_return``
     - ``test-top-inject_address_6``, ``test-top-inject_address_5``,
       ``test-top-inject_address_3`` and 61 more
     - any
   * - saturated bin
     - ``cover_saturated_bin``
     - ``test-top-small-inject_double``, ``test-top-wide-inject_double``,
       ``test-top-inject_double`` and 14 more
     - any
   * - ECC error during the peak search
     - ``cover_ecc_in_search``
     - ``test-top-inject_address_6``, ``test-top-inject_address_4``,
       ``test-top-inject_address_7`` and 13 more
     - any
   * - reset in the fine phase with a lost marker
     - ``cover_reset_fine_lost_marker``
     - ``test-top-reset``
     - any
   * - forward from the read stage, lane 0, lane 1, both lanes
     - ``cover_forward_read_lane0``, ``cover_forward_read_lane1``,
       ``cover_forward_read_both``
     - each: ``test-top-small-throughput``, ``test-top-wide-throughput``,
       ``test-top-throughput`` and 3 more
     - any
   * - forward from the syndrome stage, lane 0, lane 1, both lanes
     - ``cover_forward_syndrome_lane0``, ``cover_forward_syndrome_lane1``,
       ``cover_forward_syndrome_both``
     - each: ``test-top-small-throughput``, ``test-top-wide-throughput``,
       ``test-top-throughput`` and 1 more
     - any
   * - forward from the correct stage, lane 0, lane 1, both lanes
     - ``cover_forward_correct_lane0``, ``cover_forward_correct_lane1``,
       ``cover_forward_correct_both``
     - each: ``test-top-small-throughput``, ``test-top-wide-throughput``,
       ``test-top-throughput`` and 1 more
     - any
   * - forward into the hold stage, lane 0, lane 1, both lanes
     - ``cover_forward_hold_lane0``, ``cover_forward_hold_lane1``,
       ``cover_forward_hold_both``
     - each: ``test-top-small-throughput``, ``test-top-throughput``,
       ``test-top-wide-throughput`` and 3 more
     - any
   * - same-row merge in a bank queue
     - ``cover_queue_merge``
     - ``test-top-small-throughput``, ``test-top-wide-throughput``, ``test-top-throughput``
       and 7 more
     - any
   * - full bank queue
     - ``cover_queue_full``
     - ``test-top-throughput``, ``test-top-wide-throughput``, ``test-top-small-throughput``
       and 1 more
     - any
   * - clips on both lanes in one cycle
     - ``cover_clip_both_lanes``
     - ``test-top-small-clip_fine``, ``test-top-clip_fine``, ``test-top-wide-clip_fine``
       and 6 more
     - any
   * - the scan's guaranteed slot under full traffic
     - ``cover_scan_slot_full_traffic``
     - ``test-top-wide-throughput``, ``test-top-throughput``, ``test-top-wide-corners`` and
       31 more
     - any
   * - abort by a backward jump, a forward jump, the marker timeout
     - ``cover_abort_jump_back``, ``cover_abort_jump_forward``,
       ``cover_abort_marker_timeout``
     - ``cover_abort_jump_back`` by ``test-top-abort_phases``; ``cover_abort_jump_forward``
       by ``test-top-abort_queue_full``; ``cover_abort_marker_timeout`` by
       ``test-top-marker_timeout``
     - any
   * - LG error words STALE, CORRUPT, EMPTY, NO-SNAPSHOT
     - ``cover_word_stale``, ``cover_word_corrupt``, ``cover_word_empty``,
       ``cover_word_no_snapshot``
     - ``cover_word_stale`` by ``test-top-age_long``; ``cover_word_corrupt`` by
       ``test-top-table_inject``; ``cover_word_empty`` by ``test-top-snapshot``;
       ``cover_word_no_snapshot`` by ``test-top-snapshot``
     - any
   * - full ring, ring wrap
     - ``cover_ring_full``, ``cover_ring_wrap``
     - each: ``test-top-ring_wrap``, ``test-top-ring``
     - any
   * - SLVERR, DECERR, response timeout
     - ``cover_ring_slverr``, ``cover_ring_decerr``, ``cover_ring_response_timeout``
     - each: ``test-top-ring_errors``
     - any
   * - full interrupt queue with LOST
     - ``cover_irq_full_lost``
     - ``test-top-small-registers``, ``test-top-registers``
     - any
   * - each interrupt class
     - ``cover_irq_threshold``, ``cover_irq_overflow``, ``cover_irq_error``,
       ``cover_irq_self_test``
     - ``cover_irq_threshold`` by ``test-top-ring``; ``cover_irq_overflow`` by
       ``test-top-ring``; ``cover_irq_error`` by ``test-top-small-inject_double``;
       ``cover_irq_self_test`` by ``test-top-selftest_timeout``
     - any
   * - sweep marks a queued record, a table entry, a held frame timestamp
     - ``cover_sweep_queued_record``, ``cover_sweep_table_entry``,
       ``cover_sweep_frame_timestamp``
     - ``cover_sweep_queued_record`` by ``test-top-sweep_queued`` alone (run on its own, after
       that ``.ci/run``); the other two as in that run
     - any
   * - each self-test pass bit
     - ``cover_selftest_pass_0`` to ``cover_selftest_pass_5``
     - each: ``test-top-sweep_stale``, ``test-top-selftest_timeout``,
       ``test-top-disable_phases`` and 5 more
     - any
   * - self-test timeout
     - ``cover_selftest_timeout``
     - ``test-top-selftest_timeout``
     - any
   * - each build
     - ``cover_build_default``, ``cover_build_small``, ``cover_build_wide``
     - ``cover_build_default`` by ``test-top-throughput``; ``cover_build_small`` by
       ``test-top-small-inject_double``; ``cover_build_wide`` by
       ``test-top-wide-throughput``
     - 0, 1, 2

The third column comes from the data files of one ``.ci/run`` of this version: the tests
whose runs hit every property of the row, the most hits first. In that run one point,
``cover_sweep_queued_record``, was hit by no test. ``test-top-sweep_queued`` was written for
it afterwards and hits it once, which its own data file shows.

Known failures
--------------

A test that fails against the current design stays in ``make test`` and is listed in
``TB_TOP_KNOWN_FAIL`` in ``dv/tb/Makefile.inc`` with its reason and, in a table here, with
its stimulus, the expected and the seen result and the section that decides it. Such a test
still runs and prints its figures and its failure, but does not fail the run. A listed test
that passes prints a note that it should be taken off the list.

No test is listed at present.

Three tests were written from the design review of this release before the fixes they
check and failed on the design of that time:
``test-top-axi_wfirst`` (the ring writer offered W only after the AW handshake, so a slave
that waits for WVALID before AWREADY deadlocked it), ``test-top-maint_write_busy`` (a
maintenance write was taken while frames ran and changed a live histogram word) and
``test-top-ring_rearm_disable`` (an OKAY of a burst of the previous ring moved the new
ring's ``RING_WPTR`` when ENABLE was cleared again during the re-arm wait). All three pass on
the design of this release (:doc:`design_review`, R26, R28 and R29).

Earlier, ``test-top-host_inject_meet`` failed at first, because
:doc:`registers` (Injection) said only that an ARM write meeting the clear of ARM "takes
effect one cycle later", which the test read as ARM reading 0 for one more cycle, while the
block shows ARM as 1 from the cycle after the write and delays only the arm that reaches
the accumulator. The document now says so, because a readback of 1 for a pending arm is
what a host needs, and the test checks that rule.

Not covered
-----------

The 10,000-pixel accuracy run belongs to the fine estimator's testbench and is not run at
the top level. The ECC campaign judges the error log by its first event only, because a
frame holds one fault per pixel. The exact cycle at which the marker timeout ends the phase
is judged by ``test-top-marker_timeout_lower``, and only there.

Three of the newer tests reach their case in a way worth knowing. The scan never pauses
inside a pixel during the peak search, because the gap has no traffic on the banks, so
``test-top-peak_give_up`` forces the scan channel's valid and ready low inside the block to
make the pause. The Accumulator document does not give the order of the Hsiao columns over
the data and address bits, so ``test-top-maint_host`` judges the check bits of a normal
write by their effect only: the code read back and written raw reads clean, a flipped check
bit gives its own unit vector, and a code moved to another address gives the difference of
the two addresses' codes of a zero word. The Frame sequencer document says that a full
abort queue frees an entry once the first queued frame "is sent" but not whether that is
when the frame is handed to the estimator or when its last record leaves, so
``test-top-abort_queue_full`` sends markers again only after every record of that frame.

``test-top-awready_late`` does not judge how many of the stalled run's records get into
the result store before its processing deadline (:doc:`result_store` gives about 40), only
that those dropped at the record queue are the run's last ones. It prints
``DEADLINE_MISSES`` without judging it. The testbench does not see the clear of a stopped
readout itself, only its loss reports, so those are balanced when the half takes events
again and not one by one.

The marker tests leave two outcomes open. :doc:`sequencer` (Lost markers) gives the shots
lost at a frame end from index ``T`` on to the new frame, but after a re-grid the new frame
starts at the marker itself, so those shots lie before its first marker, and :doc:`interface`
(Records) defines DEGRADED as a lost shot of the frame. Both models count them for the new
frame. ``test-top-regrid`` loses one more marker inside each re-grid frame, so the flag of a
frame degraded only by shots before its re-grid is not judged. After a skip out of the coarse
phase the next frame takes no event until half 0 is emptied, and the bound of
:doc:`sequencer` (Abort) holds only on an idle port, so the lanes rest for four shots and the
first cycle that accepts is not judged.

The injection tests judge syndromes the same way. The column of a data bit is measured on
the encoder, as the difference of the stored codes of two normal writes that differ in
that bit, and the column of a fold bit as the difference of the codes of a zero word at two
addresses that differ in that bit. ``test-top-host_inject`` and ``test-top-host_inject_arm``
then expect the XOR of those columns (a check bit's unit vector, nothing for a bit above the
check bits) in ``ERRLOG_SYNDROME`` and ``MAINT_SYNDROME``, besides the class of the
syndrome. The table's check bits cannot be measured from the ports, so
``test-top-host_lg_inject`` judges the stored word by its data bits and the unused bits
above the check bits only. These outcomes are left open by :doc:`registers` (Injection) and
are not judged: whether an ARM write that takes effect after the altered write but before
the report clears ARM re-arms (``test-top-host_inject_arm`` only checks that ARM set always
means a pending injection and ARM clear none); which ``INJECT_ADDR``, ``INJECT_FLIP``,
``INJECT_FOLD`` or ``SLICE`` value applies when one is changed while an arm is pending (the
tests rewrite the same values); ``SLICE`` 3; and what ``INJECT_CTRL`` and ``LG_INJECT_CTRL``
read while the self-test runs. The host cannot time a table write, so the meeting of an
``LG_INJECT_CTRL.ARM`` write with its clear is not driven.
The Result store document does not give the order of the Hsiao columns of the table
either. ``test-top-table_check_count`` needs a freshly computed code, so it takes the order
of the unit testbenches (weight 3 first, then weight 5, ascending within a weight, the 41
slice bits ahead of the 7 pixel bits) and first checks it against every stored word of the
filled table. The test fails if a single word disagrees.

``test-top-selftest_timeout`` holds answers back as :doc:`registers` (Testing the timeout)
describes, at inputs inside the register unit that only the self-test or the host's
maintenance logic reads. The result store and the accumulator answer as usual, and every
assertion of the design stays on. Step 6 begins in the cycle after the check of step 5,
which the Registers document does not tie to a cycle of step 5's answer. So the test expects
BUSY up to the cycle before the earliest end that step 5's answer allows, and the final
status from the latest end that the request of step 6 allows, because a step begins no later
than its request. An answer given in the last cycle of the bound is driven by forcing the
self-test's ``maint_rsp_valid_i`` high for that one cycle.

The late write needs a request that the accumulator takes in the abandoned cycle. The
Registers document does not say how many cycles after the wait for the host step 0 sends its
request, so the test measures it first. A self-test is held in that wait for 100 cycles, and
the cycles from the release of ``host_maint_busy_i`` to the take of step 0's request on the
nets between the units are counted. The held self-test is then released that many cycles
before its abandoned cycle, and the test checks on the same nets that the request was taken
no later than the abandoned cycle and answered after it. The test fails if it was not, for
example if the count depended on the phase of the release. The late answer of the host case
is a one-cycle force of the host logic's ``maint_rsp_valid_i``, and the accumulator's
response bus then still holds the answer to the timed-out read, so a late answer that was
taken would change the data registers.

``test-top-maint_timeout`` holds the host's answer back at ``u_regs.u_maint.maint_rsp_valid_i``
as :doc:`registers` (Testing the timeout) prescribes, so every assertion stays on for that
case. No input there keeps a request open at the accumulator, so for the PENDING case the
test also forces ``maint_ready`` between the units low once the accumulator has taken the
request, and turns the design's assertions off from that force to its release. That stands
for an accumulator that has not answered, which a working block never is. The answer of
that request is lost rather than given late, so a late host answer is not driven by this
test. The expiry is judged three cycles either side of the edge that :doc:`registers`
(Request bound) gives. ``test-top-maint_stream`` runs in the default build only, and it
makes its writes on the idle block, so its write requests are not timed under traffic.

The accumulator's unit test judges the maintenance port from the unit's outputs. The phase
counter is not a port, so the testbench takes each grant from its answer, which comes one
cycle after the grant of a write and four cycles after the grant of a read, and it places
the maintenance slot in its own cycle count by the first grant it sees during a clear. On an
idle port a write must be answered 2 cycles and a read 5 cycles after the cycle in which it
was taken, because the bank sees a request one cycle after it is taken and grants it at
once. Normal writes, raw writes and reads go to every bank, each kind taken in all 16
phases. While a clear runs, its engine writes in every cycle and outranks maintenance
outside the slot, so every access, to every bank and to rows of both halves, must be granted
in the first slot after its bank sees it. Each access takes one port cycle from its bank's
clear, and the clear must end that many cycles later than on an idle block, counted in its
busiest bank. The Accumulator document gives the idle time for the default build only (1,025
cycles for one half), and the test takes rows per half plus one in every build (129 cycles
in the small build). Where :doc:`accumulator` leaves the outcome open, the test accepts each
outcome it allows. A request that its bank first sees in phases 5 to 8 may take that slot or
the next one. In ``make test-accum`` all 39, 29 and 25 such requests of the default, small
and wide builds took the first. The order in which the clear visits the rows is not given,
so a row of the half being cleared may read its last value or zero, and a row written during
the clear may keep the write. Every other word of the half must read zero once the clear is
done. While a scan runs, the test sends requests only to rows of the other half and expects
each grant no later than the slot, because the scan outranks maintenance outside it.

The cases of :doc:`design_review` R11 and R12 for the last-good table are in
``test-top-sweep_stale`` (a stored bit flipped before the first sweep, reads after each wrap
of the entry's age, two more flipped bits once it is marked) and ``test-top-table_inject``
(a stuck row address bit in each macro column).

Some codes and layouts that the ports show still reach the testbench from the design's
package rather than from :doc:`interface`, so a one-line fault in their definition there
moves the expected value with it. These are the order of the fields within a record and
within a return (the scoreboard decodes every beat with the design's record struct, and
the check code is taken over the same bits), the ``ERRLOG_KIND`` codes, the
``STATUS.PHASE`` codes other than idle, the record cause of an aborted frame (SEQUENCE),
the contents of the three builds with their ``BUILD`` and ``FINE_SCALE`` values, the
burst length, which is also the testbench's only ``AWLEN`` limit, the width of the ring
pointers, the slices of a histogram word and the bank hash at the top level. No test
checks the field masks and codes of ``sw/bmb_tcspc_regs.h``, only its addresses and
strides.

The table tests leave these gaps. A refreshed entry that never reads STALE cannot be shown
at ``TS_PRESCALE`` 0: ``MAX_AGE`` is at most 16,383 ticks, so an entry reads STALE once its
frame started 16,384 cycles ago, and every top-level frame is longer than that. So
``test-top-sweep_stale`` shows it at ``TS_PRESCALE`` 15. At 0 no frame runs and the table is
written only by the self-test, because the sweep would mark every frame before its records
exist. The word-0
read meets a sweep only as often as the test aims one at it, and the record path is never
marked in the update queue on purpose.

Coverage
--------

Every test simulator of ``make test`` is compiled with Verilator's ``--coverage-line`` and
``--coverage-user``, so the tests collect coverage as they run and no separate coverage
run is needed. A mutation build (``MUTANT=1``) and lint are compiled without it, and
``make test COVERAGE=0`` turns it off. ``dv/coverage/coverage.vlt`` switches off the line
points of the testbench, the models and the generated test processes. It leaves the cover
points alone, because Verilator's ``coverage_off`` does not touch user coverage. Each test
writes ``build/coverage/test-<name>.dat`` through ``+verilator+coverage+file+``. A test of
several runs (``test-accum``, ``test-fine``, ``test-result``, ``test-top-reset_first``) writes
one file per run under ``build/coverage/parts/`` and merges them into its own file at the
end. A run removes its old file before it starts, so a run that ends early leaves nothing
behind that could pass for its data.

``make coverage`` then merges the files of every test in ``TESTS`` with
``verilator_coverage`` and reports the block and each unit. It does not rerun tests.

What is counted
~~~~~~~~~~~~~~~

Verilator 5.052 writes three kinds of point for our flags. Each carries its file, its first
line, the lines it stands for (its line set, ``S`` in ``coverage.dat``), its instance
(``h``) and a comment (``o``).

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Type
     - Comment
     - Written for
   * - ``line``
     - ``block``
     - the straight-line statements of a process or a branch
   * - ``line``
     - ``case``, ``elsif``, ``if``, ``else``
     - each case item, and the arms of an ``if`` with an ``else if`` chain
   * - ``branch``
     - ``if``, ``else``
     - the two arms of any other ``if``, also where the ``else`` is not written
   * - ``branch``
     - ``cond_then``, ``cond_else``
     - the two arms of ``?:``
   * - ``user``
     - the label
     - each ``cover property``; a covergroup bin is of type ``covergroup``, named by its
       group, coverpoint and bin

A branch is one arm of a decision: every point of type ``branch`` and every point of type
``line`` other than ``block``. It is hit when its count is not zero. A line is a source
line in the line set of a line or branch point. It is hit when one of the points that hold
it has a count above zero. So a line with a condition and its one statement is hit only
when that statement ran.

Only files of ``rtl/`` count. Lines between ```ifndef SYNTHESIS`` and its ```endif`` are
left out by rule, because that code holds the assertions and is never taped out. A point
belongs to the unit whose instance holds it, so a shared module such as ``bmb_fifo``
counts to each unit that instantiates it. In the top-level testbench the units are the
instances ``u_ingress``, ``u_accum``, ``u_peak``, ``u_fine``, ``u_seq``, ``u_result`` and
``u_regs`` of ``bmb_tcspc``. The design instance ``dut`` of ``tb_accum``, ``tb_fine`` and
``tb_result`` counts to its unit as well. Several instances of one module inside a unit
(the eight banks, the two ingress lanes) count once, and a line or branch is hit when any of
them hit it. The top module and the modules it holds outside the units (``u_rst_sync``)
count to the block only. The block's figures are those of every unit and the top together,
so a shared module counts once per unit in them too. A point in ``rtl/`` that belongs to no
unit and is not under the top fails the target.

The target is 90% of lines and 90% of branches in the block and in each unit, compared
exactly on the counts.

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with three tab-separated columns:
kind, where and reason.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Kind
     - Where
     - Leaves out
   * - ``line``
     - ``rtl/<file>:<line>``
     - that source line in every unit
   * - ``branch``
     - ``rtl/<file>:<line>``
     - every branch that starts on that line, and the lines that only those branches hold
       (for example the default arm of a full case)
   * - ``point``
     - a name of ``dv/coverage/cover_points.tsv``
     - an unreachable cover point

An exclusion that matches nothing fails the target, so the file cannot keep rows for code
that has moved or gone. Note that a line number that moves onto other code still matches,
so a change to an excluded line needs its row checked by hand.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are cover properties and covergroups of the testbench,
bound into the design (``dv/tb/bmb_tb_cover.sv``), and are listed in
``dv/coverage/cover_points.tsv`` with the columns name, builds and description. The name is
the property's label, or a covergroup's ``group.coverpoint`` or ``group.coverpoint.bin``
(then every bin below it must be hit). Builds is ``any`` or a list of ``0``, ``1`` and
``2``. A point with a list must be hit in each of those builds, counted over the top-level
tests of that build (``top-small-`` is build 1, ``top-wide-`` build 2, every other
``top-`` test build 0). A point of ``any`` may be hit by any test, the unit tests
included. A listed point that is missed, or is missing from the database, fails the
target.

Report
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File under ``build/coverage/``
     - Contents
   * - ``merged.dat``
     - the merged database of every test
   * - ``report.txt``
     - lines and branches hit, total and percentage of the block and each unit, with a
       verdict, the exclusions and the cover points
   * - ``annotated/``
     - the sources with the count of every point (``verilator_coverage --annotate``)
   * - ``holes_<unit>.txt``
     - the missed lines and branches of one unit with their source text, counted by file
       first (``holes_top.txt`` for the top module)

The target fails when a test left no data file, when a test did not pass in the last
``make test`` (``build/logs/results.tsv``), on a data line it cannot parse, on a missing or
unparsed row of ``report.txt``, below 90% and on a missed cover point.

A unit whose shortfall is known and explained can be listed in ``COVERAGE_KNOWN_SHORT`` in
the ``Makefile``, with its reason in ``COVERAGE_REASON_<unit>``, as the test stage does for
known failures. Its row reads ``KNOWN``, and the target prints the shortfall and the reason
but does not fail on it. A listed unit that meets the target prints a note to take it off
the list. No unit is listed at present. Functions of ``bmb_pkg`` are filed by Verilator
under the package, not under the instance that calls them, so they count to the block only.

A cover point that no test reaches yet can be listed in ``COVERAGE_KNOWN_MISSED``, with its
reason in ``COVERAGE_REASON_<point>``, in the same way. The target prints it as
``KNOWN MISSED``. No point is listed at present. ``cover_sweep_queued_record`` (a wrap
sweep marks a record in the result store's queue, its input register or the ring's commit
point) was listed until ``test-top-sweep_queued`` held records there for a quarter wrap.

The figures below come from ``make coverage`` after the ``make test`` of one ``.ci/run`` of
this version, 79 tests over the three builds.

.. list-table::
   :header-rows: 1
   :widths: 20 20 15 20 15

   * - Unit
     - Lines
     - %
     - Branches
     - %
   * - block
     - 3,316 of 3,397
     - 97.6
     - 1,265 of 1,300
     - 97.3
   * - ingress
     - 268 of 268
     - 100.0
     - 76 of 76
     - 100.0
   * - accumulator
     - 477 of 492
     - 97.0
     - 178 of 179
     - 99.4
   * - peak search
     - 344 of 344
     - 100.0
     - 125 of 125
     - 100.0
   * - fine estimator
     - 490 of 509
     - 96.3
     - 180 of 191
     - 94.2
   * - sequencer
     - 393 of 395
     - 99.5
     - 142 of 143
     - 99.3
   * - result store
     - 446 of 460
     - 97.0
     - 197 of 197
     - 100.0
   * - registers
     - 816 of 825
     - 98.9
     - 362 of 372
     - 97.3

52 of the 53 cover points were hit. The exclusion file holds no row, because every unit
meets the target without one.

Mutation testing
----------------

The mutants are deliberate test bugs. Each row of ``dv/mutants/mutants.tsv`` changes one
line of the RTL (a flipped constant, a dropped reset, ``&&`` for ``||`` and so on) and names
the test that catches it. ``make mutants`` applies every row to its own copy of
``rtl/`` under ``build/mutants/<id>/tree/`` and never touches the product RTL. Rows are drawn by
``dv/mutants/draw_mutants.py`` from a committed random source and are only appended. A row
never leaves the table. When its line moves, within its file or into a file split off from
it, the row follows the line that now does the same job and takes that line's text, and its
fault stays the same. With ``--since <commit>`` the script draws only from lines changed since
that commit (whitespace aside), which is how new logic gets rows of its own, for example
M0031 to M0033 on the self-test timeout.

For every row the runner elaborates the copy in slang, compiles it once through the
``build-<name>`` target of the row's target and then runs that target. The target is the
shortest test, or the shortest single run of a test, that has killed the row in a mutation
run: ``accum-run-0`` is the accumulator testbench's run in the default build,
``fine-directed-default`` the fine estimator's corner cases and ``result-run-0`` the result
store's run in the default build. The Makefile gives each such run a ``build-<name>``
target next to ``make mutants``, and ``MUTANT_PART_OF`` names the test it belongs to. A row
may name several targets, separated by spaces, when it needs all of them to be caught. No
row does so today.

Every target named in the table must pass on the unmutated design, so a test that already
fails cannot make its rows look killed. A test that passed in ``make test`` on the same
sources needs nothing more, and neither does a single run of it, because make stops a test
at its first failing run. ``make test`` writes its verdicts to ``build/logs/results.tsv`` with
a hash of ``rtl/``, ``dv/`` and ``sw/``, and the runner trusts only a file whose hash matches
the sources it mutates and only a plain pass, never a known failure. Every other target runs
once on an unmutated copy, all of them sharing one build folder. This happens before the
rows, or after them when the rows run beside ``make test`` (``MUTANT_WAIT``, described under
Continuous integration). Either way no row is counted before the baselines of its targets
are known, and a row whose target fails unmutated gets the verdict ``baseline``.

A mutation run passes ``MUTANT=1``, which compiles the simulators without coverage, and
empties ``TB_TOP_KNOWN_FAIL``, so no known failure hides a kill. It also passes
``+stop_on_error`` to the accumulator's and the result store's testbenches, which then end at
their first error, because a row needs only the verdict. A passing run is the same with or
without it. It compiles with the same C++ optimization as ``make test``, apart from the
accumulator's testbench (below). A top-level row also passes ``TB_TOP_ONLY`` with the tests of
every top-level target in the table, so its simulator has processes for those tests alone and
Verilator drops the tasks of every other test. A row compiled with every test took over 900 s
on one core once the host injection tests were in. All top-level rows name the same tests, so
they compile the same simulator apart from the mutated line and share the rest through
ccache (below). The baseline compiles that same simulator, so it also fills the cache for
the rows. The result store's and the fine estimator's testbenches keep their optimization.
The accumulator's testbench is compiled without it (``-O0``) in a mutation run. Its one
initial process, with every test task inlined, takes GCC 155 s at ``-Os`` and 19 s at
``-O0``, and the accumulator is inlined into the testbench's class, so a mutation changes the
largest files and ccache saves little. A row's run ends at its first error, so the slower
simulation costs little unless that error comes late (Run time).

Each row builds in a tree of its own, ``build/mutants/<id>/tree/``, which holds the mutated
copy as ``rtl/`` and links to the repository's ``Makefile``, ``dv/`` and ``sw/``. make runs in
that tree with ``RTL=rtl`` and ``BUILD=build``, so the generated C++ of every row names the
same relative paths. We do this for ccache. With an absolute path to each row's own copy,
every assertion message in the generated code differed from row to row.

``MUTANT_JOBS`` rows (default ``NPROC``) run side by side with ``NPROC / MUTANT_JOBS`` cores
each, and ``MUTANT_IDS`` picks rows. The rows start longest first, by the CPU seconds per
target in ``dv/mutants/durations.tsv``, so that the last rows to start are short ones and the
pool finishes together. A row whose target has no entry there starts first. The table only
sets the order. ``make mutants MUTANT_RECORD=<file>`` writes a new one from the rows of a run,
taking the largest CPU time of the killed or surviving rows of each target. The runner adds
up the CPU time of every process of a row (slang, Verilator, the C++ compiles and the test)
and prints it with the row's verdict.

When ccache is installed, the rows compile through it (Verilator's ``OBJCACHE``), with the
cache in ``MUTANT_CCACHE`` (default ``build/ccache``). They also pass ``--output-groups 0`` to
Verilator and ``TB_TOP_JOIN=0`` to the top-level build, so every generated file is compiled
on its own instead of joined into one file per compile job, because a joined file that holds
the mutated code misses the cache as a whole. Of the rows that build the same simulators
(the default or small top-level build, or the builds of one unit target), only the first
starts at once. The other rows wait until it is built and find its objects in the cache, and
rows of the other simulators go ahead meanwhile. Without ccache the rows compile as before,
joined files included.

A row starts only while the available memory, less 1.5 GB for every row started within the
last minute, stays above 4 GB (``--reserve-mb`` and ``--row-mb`` of ``run_mutants.py``). When
no row is running the next one starts regardless, so a small machine still makes progress.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - Meaning
   * - killed
     - the test failed: a check, an assertion or the cycle watchdog
   * - survived
     - the test passed with the mutant in place
   * - build-error
     - slang or the ``build-<name>`` target failed; not a kill
   * - timeout
     - a step ran past ``MUTANT_TIMEOUT`` seconds of wall clock (900 by default); not a
       kill. Beside ``make test`` only the time after the test stage counts.
   * - stale
     - the row's old text is no longer in its file
   * - baseline
     - the test fails on the unmutated RTL, so the row proves nothing

A survivor is waived only with a reason in the table's waiver column, which for an
equivalent mutant names its proofs. At most two rows may be waived by argument alone. Every
other survivor must be killed by a test or proved equivalent by a tool. ``make mutant-proofs``
runs every proof in ``dv/mutants/proofs/`` (``<id>.eqy`` for eqy, ``<id>.sby`` for
SymbiYosys, ``<id>.ys`` for a Yosys script of ``sat`` checks, and ``<id>-<build>.<kind>``
for the proof of one build), each on a copy of ``rtl/`` and a copy with the row applied. It
fails unless every proof is decided and reported equivalent, and a time-out, a missing tool
or a proof that a waiver names but the folder lacks counts as a failure. ``MUTANT_IDS`` picks
rows here as well. Every ``sat`` command of a Yosys script must carry ``-verify`` or
``-falsify``, so that a failed check stops the script, and the runner refuses a script in
which one does not.

A survivor that still needs a test or a proof is listed with its reason in
``dv/mutants/known_survivors.tsv`` and in the README's known issues. ``make mutants`` counts
a waived survivor as proved equivalent when ``dv/mutants/proofs/`` holds a proof for its
row and its waiver does not say "by argument", and as waived by argument otherwise. It does
not rerun the proofs, and it fails when more than two rows are waived by argument. The end of
the run counts the rows that were killed, proved equivalent, waived by argument, survived,
ended in a build error and other (time-out, stale or baseline), first over all rows and then
for each table:

.. code-block:: text

   mutants: <rows> rows: <n> killed, <n> proved equivalent, <n> waived by argument, <n> survived (<n> known), <n> build errors, <n> other (time-out, stale or baseline)
   mutants: <rows> rows of mutants.tsv: ...
   mutants: <rows> rows of reported.tsv: ...

The run fails when any row survived without a waiver or a known-survivor entry, or ended in
a build error, a time-out, a stale row or a failing baseline.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Row
     - Waiver
     - Reason
   * - M0008
     - proof, every build
     - ``M0008.eqy``, ``M0008-small.eqy`` and ``M0008-wide.eqy``: eqy on the fine
       estimator's engine with its divider and multiplier, below
   * - M0010
     - argument
     - the peak search samples its tag and parameters every cycle instead of at its start,
       which the block never shows, below
   * - M0029
     - proof, every build
     - ``M0029.ys``, below
   * - M0030
     - proof in the default and wide builds, argument in the small build
     - ``M0030.eqy`` and ``M0030-wide.eqy``: eqy on the window table. In the small build
       the table itself differs, below

Proof of M0008
~~~~~~~~~~~~~~

M0008 turns the engine's ``conf_diff < 0`` into ``conf_diff <= 0``. A difference of zero then
takes the first branch, which stores zero, instead of the last one, which stores the
difference, also zero. The three eqy configurations elaborate the lint top in one build each
(``Build`` 0, 1 and 2), take the engine instance of the fine estimator, flatten it with its
divider and multiplier and compare it with the SAT strategy of depth 5. Each reports
``Successfully proved designs equivalent`` (571 partitions in the default build). To see that
the configuration can fail, it was run by hand on ``conf_diff <= 1`` in place of the row's
change, and eqy could not prove the partition of ``conf_q``.

Rows waived by argument
~~~~~~~~~~~~~~~~~~~~~~~

M0010 makes the peak search copy ``tag_i``, ``PULSE_TAPS`` and ``PEAK_K`` in every cycle
instead of only at ``start_i``. The copies are read only while the search runs. Both
registers are idle-only (Interface specification, Register map), so the host cannot change
them while a frame or its estimation runs, and the sequencer loads the tag register that
drives ``tag_i`` only in the cycle in which it starts the search. So the copies hold the same
values as the original's whenever they are read, and no test can kill the row. A proof
would have to assume the tag behaviour, which :doc:`peak` does not state (``tag_i`` is valid
with ``start_i``), or take in the sequencer, and none was written.

M0030 makes the window table answer all ones instead of zeros for a pixel at or above the
build's pixel count. With 128 pixels no 7-bit pixel is out of range, and eqy proves the two
tables equivalent in the default and wide builds. With 32 pixels (small build) the tables
do differ, which a Yosys ``sat -falsify`` on the ingress confirmed by hand. Every such read
is discarded, though. A lane reads the table for an event whose pixel check has already
failed, so the event is rejected whatever the entry holds. The register port answers a
``WINDOW`` index at or above the pixel count with ``PSLVERR`` and zero read data. The fine
estimator's port is driven by a 5-bit pixel index. So no test can kill the row in the small
build either. A Yosys induction on the ingress instance, with the lanes' stage-3 window
fields left out of the compared state, was tried and failed its check from reset, because
the flops without a reset start from independent values in the two copies. It is not part of
``make mutant-proofs``.

Proof of M0029
~~~~~~~~~~~~~~

M0029 brings the sequencer's frame-end flag ``end_q`` out of reset set. In the first cycle
after reset every use of the flag is gated by state that reset leaves idle: the event phase
is idle, so no half is handed on, the finished frame is not degraded, so no degraded frame
is counted, and ``cleared_q`` is low, so no frame starts. The flag does hold the frame
bounds for that one cycle (``freeze_i`` of ``bmb_seq_bounds``), so the bounds are loaded a
cycle late and the tail length and next-frame start derived from them a cycle after that.
Nothing reads them before a frame starts.

A plain model check of the two copies from reset did not finish (SymbiYosys with abc pdr was
undecided after 600 s), so the proof is split into short bounded checks and one induction
step. ``M0029.ys`` elaborates ``bmb_tcspc`` twice from the file list, once from each copy,
takes the sequencer instance (``u_seq``) with all its submodules and flattens it. A first
miter compares the ports. Then ``expose -dff`` turns every flop of both copies into an
output, and a second miter compares ports and flops. The script asserts that the sequencer
holds no memory or latch and that no flop is left unexposed. ``async2sync`` models the
asynchronous reset, whose release is synchronous to the clock in the block. Reset is low in
cycle 1 and high afterwards. Every flop of each copy starts from its own free, defined value,
and x is modelled, so an undefined bit cannot hide a difference. The checks are:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Check
     - Command
     - Result
   * - outputs equal in cycles 1 to 5
     - ``sat -seq 5 -verify``
     - no model found
   * - the copies differ in cycle 2 (``end_q``)
     - ``sat -seq 2 -falsify``
     - model found, as it must be
   * - outputs and every flop equal in cycle 5
     - ``sat -seq 5 -prove-skip 4 -verify``
     - no model found
   * - with reset high, equal flops in one cycle give equal outputs and flops in the next
     - ``sat -tempinduct -tempinduct-inductonly -verify``
     - induction step proven

The third and fourth checks give equal outputs in every cycle after cycle 5 for as long as
reset stays high. A later reset cycle is cycle 1 again: the first check covers it from any
pair of states, because the initial values are free, and every flop then holds its reset
value, as at the start of cycle 2. So the copies have equal outputs in every cycle of every
run from reset. Moved to cycle 4, the third check fails on the tail length derived from
the late bounds, which is why five cycles are needed.

To see that the script can fail, it was run by hand on three other reset flips in the
sequencer, made in ``bmb_seq.sv`` before its frame logic moved to ``bmb_seq_frame.sv``.
They are not rows of the table:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Flip
     - Result
   * - ``gap_q`` set
     - fails the first check, because ``win_clear_o`` is that flag
   * - ``event_phase_q`` coarse
     - proved, because every use is gated by ``end_q`` or ``abort_q``
   * - ``end_lost_q`` all ones
     - passes the first check and fails the third, because the register keeps its reset
       value until the first frame end

The last one is equivalent as well, because ``end_lost_q`` is read only while ``end_q`` is
set and both are loaded by the same frame end. Its state does not meet the original's within
five cycles, though, so this kind of proof cannot settle it, and an invariant would be
needed.

The sequencer reads nothing of the build configuration (``Cfg`` is unused), so the proof
holds for every build. The script needs about 1.1 GB of memory and runs on one core.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Rows
   * - ``accum-run-0``
     - M0001 to M0005, M0016 to M0018, M0034, M0035
   * - ``fine-directed-default``
     - M0006, M0007, M0019 to M0022, M0038
   * - ``test-fine``
     - M0008
   * - ``result-run-0``
     - M0012, M0026, M0028, M0037
   * - ``test-top-smoke``
     - M0010, M0011, M0013, M0014, M0023, M0030
   * - ``test-top-ring``
     - M0009
   * - ``test-top-registers``
     - M0024, M0025, M0027
   * - ``test-top-reset_first``
     - M0015, M0029
   * - ``test-top-selftest``
     - M0031
   * - ``test-top-selftest_timeout``
     - M0032, M0033, M0036
   * - ``test-top-small-step``
     - M0039

A row that survives, or is proved equivalent, keeps a whole test, so its survival means
something (M0008, M0029). The rows on single runs were each killed by that run in
``make mutants MUTANT_IDS=...`` (Run time). The unit runs replace ``test-accum`` (three
builds, four runs), ``test-fine`` (three builds, ten runs) and a top-level test and compile
one simulator. M0012, M0026 and M0028, in the ring writer, named top-level tests before and
are killed by the result store's unit test, which covers the ring on its own. M0027, the
ring's halted flag out of reset set, survived ``result-run-0`` and keeps
``test-top-registers``, which reads STATUS after reset. M0001, ready shown outside the idle
state, is killed in ``accum-run-0`` at the first maintenance request, where the
accumulator's assertion that a request in the idle state sees ready fails
(``make mutants MUTANT_IDS=M0001``). M0015 keeps its test until a run has shown a shorter
target that kills it (the power-up run of ``reset_first`` at one of the seeds that give its
state is the candidate).

M0031 to M0033 were drawn from the self-test's new lines with ``--since``. M0032 and M0033
first named ``test-top-selftest``, which never reaches a timeout, and now name the timeout
test. M0032 stops the step counter, and the timeout test kills it when DONE never comes.
In a mutation run on a loaded machine that took 965 s, because the test went on after the
missing DONE until its cycle watchdog. It now ends at the first missing DONE. M0033 drops the
self-test's own injection while an abandoned request is pending, and by the same change
leaves it armed after a timeout without PENDING. The timeout test now keeps the design's
assertions on, and ``make mutants MUTANT_IDS=M0033`` kills the row in the first table-step
timeout, where the self-test's assertion that both injections are disarmed once it is
neither busy nor pending fails. The test also reaches a late write of step 0 (PENDING set
for two cycles) and checks that it carries its fault. Whether that check alone would kill
the row was not measured.

M0015 removes the reset of the sequencer's scan tracker. It shows only when the power-up
state leaves the tracker running with no scan seen and the scan engine idle, which the
random state rarely produces, because the engine's busy flag is itself random and usually
set. The tracker then blocks the power-up clear of one half. Which seeds give that state
depends on every variable of the design, so the seeds move when the RTL changes: seed 77
gave it before the empty engine was added, and none of 2 to 129 gives it now. A search of
seeds 2 to 6,000 against the mutated design found four that do (1651, 2008, 2344 and 5698),
and they are part of the power-up list. With the reset in place every seed passes.

History of the table
~~~~~~~~~~~~~~~~~~~~

Every version of ``dv/mutants/mutants.tsv`` on this branch's history was compared with the
present one (``git log -p``, and every commit that touched the file). The table has held 39
rows since M0034 to M0039 were drawn, and no row was ever dropped or redrawn, so none had to
come back. Only line numbers, files, targets and waivers changed:

* M0012, M0026 to M0028 moved from ``bmb_result.sv`` into ``bmb_result_ring.sv``, M0013,
  M0014, M0015 and M0029 from ``bmb_seq.sv`` into the sequencer's frame, job and halves
  files, and M0024 and M0025 from ``bmb_regs.sv`` into ``bmb_regs_config.sv``, each with its
  text.
* M0014 is the one row whose text was rewritten. Its line moved into ``bmb_seq_jobs.sv``,
  where the sequencer's own signals became ports (``drained`` is ``drained_i`` there), and
  the row took the new line's text with the same ``&&`` turned into ``||``.
* The top-level rows first named one combined target, ``test-top-mutant``, and then a test
  each. M0009 went from ``test-top-registers`` to ``test-top-ring``, and M0032 and M0033 from
  ``test-top-selftest`` to ``test-top-selftest_timeout``. The synthesis report's branch
  carried an older copy of the table (the combined target, no waiver on M0030), and its
  merge kept the newer one.
* Seventeen unit rows and three ring writer rows now name the single run that kills them
  (Targets above).

The result store's four rows had fallen three lines behind their text after the ring
writer's re-arm change. The runner found each by its text, which is unique in the file, and
the table now gives the right lines.

Reported faults
~~~~~~~~~~~~~~~

``dv/mutants/reported.tsv`` holds one-line faults found outside the draw, each with the test
that catches it. Its rows have the columns of the drawn table, ids from F0001 and the
operator ``reported``. ``make mutants`` runs them in the same pool as the drawn rows and
gives their counts on a line of their own. The limit of two rows waived by argument counts
the drawn table only.

.. list-table::
   :header-rows: 1
   :widths: 10 30 18 42

   * - Row
     - Fault
     - Target
     - What the fault does, and what catches it
   * - F0001
     - ``SrcRingError`` 3 instead of 4 in ``bmb_pkg.sv``
     - ``test-top-ring``
     - A ring error sets ``EVENT_STATUS`` bit 3 and queues a vector of class overflow, bit 4
       never sets, and a lane drop raises nothing. With the reference model's codes,
       ``test-top-ring`` expects bit 4 and one vector 0x8000_0024 after the SLVERR, and
       ``test-top-single_bank`` expects bit 3 and one vector 0x8000_0013 for its dropped
       events.

Verdicts
~~~~~~~~

The last run of the whole table was ``make mutants`` in ``.ci/run`` with the targets of this
version (see the README's measured results). Its last line read ``39 rows: 35 killed, 2
proved equivalent, 2 waived by argument, 0 survived (0 known), 0 build errors, 0 other``.
M0008 and M0029 are the proved rows, and M0010 and M0030 the waived ones. Before that,
M0001, which named ``test-accum`` then, stopped at the 900 s time-out, which is no verdict.
Its row compiled the three builds of ``test-accum`` on one core, and the three did not fit
in the time-out. It now names ``accum-run-0`` (Targets above).

``make mutant-proofs`` proves all six proofs: M0008 in each build (448, 437 and 420 s),
M0029 (1,560 s), M0030 (680 s) and M0030 in the wide build (592 s). These wall times come
from a machine shared with other jobs; M0029 took 134 s on an idle one. As a check that the
eqy proof of M0030 can fail, its configuration was run on a change of the table's read data
for pixels inside the build, and eqy reported it not equivalent. The check for M0008 is
described above.

Run time
~~~~~~~~

A row costs a slang run, a Verilator run, the C++ compiles that ccache cannot answer and
its target. With ccache every row but the first of its simulator compiles only the files
that hold the mutated code. The targets cut the rest. A row of ``test-accum`` compiled three
builds and ran four times, with a soak of whole coarse phases, and ``accum-run-0`` compiles
one build and runs once. A row of ``test-fine`` compiled three builds and ran ten times, and
``fine-directed-default`` runs the corner cases of the default build. ``test-result`` and a
top-level test are replaced by ``result-run-0`` for the ring writer's rows, and all 128
power-up runs of ``test-top-reset_first`` by its run at one seed for M0015.

The twenty rows killed on single runs took 1,049 s of CPU together: 5 to 8 s for each fine
estimator row, 7 to 130 s for a result store row and 25 to 90 s for an accumulator row,
apart from M0002 (223 s) and M0034 (174 s), which compiled more of their simulator than the
cache held. The run as a whole, with its three baselines, M0027 and M0001, took 1,431 s of
CPU. Before, nineteen of these rows named ``test-accum`` (290 s each in
``dv/mutants/durations.tsv``), ``test-fine`` (102 s), ``test-top-smoke`` (258 s) and
``test-top-ring_wrap`` (319 s), about 4,160 s together by that table, and M0037 named
``test-result``, which had no entry. The whole table took
6,741 s of CPU in the last ``.ci/run`` (README), and the rows on unchanged targets were not
measured again, so no new total for the table is given here.

The 22 unit rows were run together with ``make mutants MUTANT_IDS=<the 22 rows>
MUTANT_RECORD=<file> NPROC=2`` under ``taskset`` on two cores, after ``make test`` of the
three unit tests (so no baseline ran) and with an empty ccache: 783 s of wall time and 1,351 s
of CPU for the rows, 21 killed and M0008 proved equivalent. The accumulator's ten rows took
1,131 s of it: 19 to 129 s for seven rows, and 196, 206 and 355 s for M0016, M0035 and M0034,
whose first error comes late in the run. Their builds took 18 to 95 s without optimization,
where rows at ``-Os`` took 193 s (M0003) to 302 s (M0002) when the cache held only an
earlier row, and a cold ``-Os`` build of the default build took 324 s of GCC on one core. A
late kill costs more at ``-O0``, because the run is about 3.3 times slower (M0016 ran 180 s
to its assertion, against 55 s at ``-Os``). The result store's rows took 8 to 50 s, the fine
estimator's 9 to 12 s and M0008, on the whole of ``test-fine``, 67 s.

Memory is the limit of ``MUTANT_JOBS``. ``make build-top-0 MUTANT=1 NPROC=1``, the compile
of a top-level row, took 166 s and its largest process 2,491 MB, so eight top-level rows
compiling at once can take 20 GB of the machine's 23 GB. Since every test has a process of
its own, its largest process takes 1,485 MB (Where the time goes), so eight rows need about
12 GB.

Continuous integration
----------------------

``.ci/run`` runs seven stages, each a make target. It prints the cores it may use and the
machine's memory first, then each stage's verdict with its wall time and CPU time
(``.ci/run: stage lint passed, <seconds> s wall, <seconds> s CPU``), and at the end a
summary of all stages with the core count and the CPU time of the whole run. The CPU time of
a stage is the user and system time of every process that the stage's make waited for, as
bash's ``times`` reports it in a subshell that runs only that make. Lint runs first. Then
the test stage runs, followed by the coverage merge, the Yosys elaboration, the formal
proofs and the proofs behind waived mutants. The mutant rows start together with the test
stage and run beside it under ``nice -n 19``. They take the cores that the test stage leaves
idle and give them back whenever a test step is ready to run, and after the test stage they
have the machine to themselves. Their log is printed at the end with its own wall time and
CPU time. A failing stage does
not stop the others, and the run fails if any stage failed.

Two things make this work. Every row stays in the session of ``.ci/run``: Linux gives each
session a scheduler group of its own (autogroup) and shares the CPU equally between the
groups whatever their nice values, so rows started in sessions of their own took as much
CPU as the whole test stage and the tests slowed to a fifth of their speed. The proofs do
not run beside the tests, because their time-outs count wall time and a proof at the
lowest priority used up its 1,200 s before it had run for five minutes.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Stage
     - Contents
   * - ``make lint``
     - Verilator ``-Wall`` with the waivers of ``dv/lint/verilator.vlt``, the reset-use
       pass and slang ``-Wextra``, each on the three builds, the nine steps side by side
       (``make -j<cores> --output-sync=target``, so each step's output stays together)
   * - ``make test``
     - every unit and top-level test, ``TEST_JOBS`` at a time
   * - ``make coverage``
     - merges the coverage data that the test simulators wrote during ``make test``
   * - ``make elab``
     - Yosys elaboration of the default build
   * - ``make formal``
     - the SymbiYosys proofs under ``dv/formal`` (:doc:`formal`)
   * - ``make mutants``
     - every row of the mutation table, ``MUTANT_JOBS`` at a time, beside the test stage
   * - ``make mutant-proofs``
     - the equivalence proofs behind the waived rows

The mutation runner starts its rows at once but takes the baselines only when ``make test``
has ended. ``.ci/run`` keeps the file ``build/logs/ci-test.running`` while the test stage
runs and passes it as ``MUTANT_WAIT``. Once the file is gone, the runner reads
``build/logs/results.tsv`` under the rules of Mutation testing, runs the baseline of every
target that did not pass there and only then counts the rows. A row's time-out counts only
the wall time after the test stage, because a row at the lowest priority may hardly run
while every core has a test.

The job counts follow the cores that the run may use, which is the CPU affinity mask of the
process and not the core count of the machine. Under ``taskset -c 0,1`` on an eight-core
machine both ``nproc`` and Python's ``os.sched_getaffinity`` give two, and ``.ci/run``
checks that they agree and passes the count to every stage as ``NPROC``. The count sets the
lint steps side by side, ``TEST_JOBS``, the compile jobs of each build, ``MUTANT_JOBS`` and
``FORMAL_JOBS``. Nothing else depends on it, so a run on two cores runs every test, row and
proof that a run on eight cores runs, at full length.

``.ci/run`` installs ccache with apt-get when it is missing. If that fails, it says so and
the rows compile without the cache, which costs time and changes no verdict. The builds of
``make test`` use ccache as well (``TEST_CCACHE``, by default ``build/ccache``), keyed on
the generated C++ and the compile flags. A run on a fresh clone starts with an empty cache,
so it gains nothing there. The cache pays when the same sources are built again in another
build folder or clone, or after a change that leaves some of the joined C++ files as they
were. Its gain was not measured.

Test parallelism
~~~~~~~~~~~~~~~~

``make test`` keeps ``TEST_JOBS`` steps running (default ``NPROC``, every core). A
simulation is single-threaded and small. Of the seven tests whose size was measured (in the
``make test`` runs of the next section and ``make test TESTS="accum top-registers"``), the
largest process was 56 MB (``test-fine`` with its Python comparison), and no top-level test
went above 15 MB. The other tests were not measured. The compiles need the memory. The six simulators of ``TEST_BUILDS`` start first,
each with ``TEST_BUILD_CORES`` compile jobs (half of ``NPROC``), and every test starts as
soon as its own build has passed (``TEST_BUILD_OF`` maps tests to builds). So the unit tests
and the small and wide builds' tests run while the default build still compiles. Among the
steps that are ready, the longest starts first, by ``dv/tests/durations.tsv``. A test missing
from that table starts first, and ``make test TEST_RECORD=<file>`` writes a new table from a
full run. If a build fails, the tests behind it are not run and count as failed.

Every step prints its wall time, its CPU time and the largest resident size of any of its
processes (``==== test-top-registers: PASS in 3 s, cpu 2 s, peak 15 MB``). The run ends with
the time the builds took, the share of the jobs' wall time that tests were running and the
count of passes, known failures and failures. It also writes the verdicts to
``build/logs/results.tsv`` for the mutation runner (Mutation testing above).

Where the time goes
~~~~~~~~~~~~~~~~~~~

A top-level compile is bound by the CPU time of GCC, not by one long file. We compiled the
small build's simulator with coverage on an otherwise idle eight-core machine, four compile
jobs each time (``make build-top-1 NPROC=4``). With Verilator's default of one joined file per
job (four files) it took 524 s of wall time and 1,593 s of CPU, with part of that run sharing
the machine with two short tests. With ``--output-groups 12`` (``TB_TOP_SPLIT``) it took 507 s
and 1,660 s. Without joining (``--output-groups 0``, 265 files) every file took about 24 s of
CPU, mostly the precompiled header of the flattened testbench class, so we stopped that run
after 81 files. The default stays. Three such compiles, about 4,800 s of CPU, are a third of
what eight cores give in half an hour.

These figures come from ``make test TEST_JOBS=2 NPROC=2`` on the development machine while
it was running about twice as many jobs as it has cores, so the wall times are long. The
CPU times are the better guide.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - Build
     - Wall
     - CPU
     - Largest process
   * - ``build-top-0`` (C++ ``-O1``)
     - 1,632 s
     - 1,031 s
     - 3,026 MB
   * - ``build-top-1`` (C++ ``-O0``)
     - 601 s
     - 229 s
     - 1,789 MB
   * - ``build-top-2`` (C++ ``-O0``)
     - 392 s
     - 213 s
     - 1,788 MB
   * - ``build-accum`` (three builds)
     - 480 s
     - 285 s
     - 455 MB
   * - ``build-result`` (two builds)
     - 197 s
     - 86 s
     - 306 MB
   * - ``build-fine`` (three builds)
     - 71 s
     - 66 s
     - 306 MB

The table above was measured before every test got a process of its own (Environment).
Of a top-level build, Verilator itself took about 95 s of CPU time with two jobs (33 to
40 s with one, in mutation rows), and the C++ compile the rest. Until then the default
build was the longest step of the whole stage, and one file made it so. Verilator inlined
every task of the testbench top, the tests included, into the main initial process, a
coroutine of about 100,000 lines that ``--output-split-cfuncs`` cannot split, and GCC
compiled it at ``-O1`` in a single job however many jobs the build had. With a process per
test, the largest C++ function of the default build holds part of one test (the register
test, about 11,000 lines), and the four joined files of ``-j 4`` hold 84,000 to 92,000 lines
each.

Two ways that leave the tests in the main process do not work in Verilator 5.052. A
``no_inline`` line for a task or function in a ``.vlt`` file stops the compile with
"Unsupported: no_inline for tasks", whatever the name or wildcard. The
``/*verilator no_inline_task*/`` metacomment (tried in ``test_smoke``) and
``-fno-inline-funcs`` stop it with IMPURE, because the tests read the testbench's module
variables.

The processes of the tests that are not run end as soon as the test is picked. A first
version kept them waiting, each on a condition of its own, and every test then took 40 to
57% more CPU time, which ``perf`` on ``test-top-smoke`` put in Verilator's trigger
scheduler and in the waiting processes. ``bmb_top_integrity.svh`` and
``bmb_top_rare_cases.svh`` start no processes of their own. What still waits in every run
is one trigger per inlined call of ``bmb_tb_ram_pkg::access`` (its ``wait`` on ``served``),
38 in the default build, all from ``bmb_top_table.svh``, as the C++ that Verilator writes
for ``make build-top-0`` shows. Each is one comparison per evaluation of the triggers, and
its cost was not measured.

The watcher of ``test-top-reset_first`` (``bmb_top_reset_first.svh``) starts a delay of a
quarter period at every rising edge of every test and only then reads its flag, so every
cycle of every run has a third time step in which Verilator evaluates the triggers. What
that costs was not measured.

The figures below come from empty build folders, one build at a time, the old testbench and
the new one close together in time on the development machine while other jobs were
running (load averages of 9 to 17 on its eight cores), so the wall times are long and
noisy. Each cell gives wall time, CPU time and the largest process.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Target
     - One process for every test
     - A process per test
   * - ``make build-top-0 NPROC=4``
     - 1,219 s, 1,310 s, 3,107 MB
     - 570 s, 685 s, 941 MB
   * - ``make build-top-0 MUTANT=1 NPROC=4``
     - 220 s, 219 s, 1,837 MB
     - 173 s, 202 s, 760 MB
   * - ``make build-top-1 NPROC=4``
     - 218 s, 233 s, 1,838 MB
     - 164 s, 195 s, 749 MB
   * - ``make build-top-2 NPROC=4``
     - 243 s, 258 s, 1,836 MB
     - 138 s, 190 s, 752 MB
   * - ``make build-top-0 MUTANT=1 NPROC=1`` (a mutation row)
     - 208 s, 196 s, 2,665 MB
     - 174 s, 163 s, 1,485 MB

A second pair of ``make build-top-0 NPROC=4`` runs, the new testbench first and at load
averages of 6 to 11, took 291 s (558 s of CPU time) against 1,146 s (1,374 s). The builds
without C++ optimization gain less, 16 to 43% of their wall time, and a mutation row, with
its single compile job, gains mostly in memory. The tests' figures did not change. Five
tests (``make test-top-smoke``, ``test-top-ecc``, ``test-top-corners``,
``test-top-selftest`` and ``test-top-abort_phases``) printed the same ``TEST``, ``FIGURE``,
``COVER`` and ``PASS`` lines from both simulators, and their CPU times were within 3% of
each other, run side by side in pairs.

Note that Verilator joins the generated files into as many files as the build has compile
jobs, as the build folders show (two joined files with ``-j 2``, one with ``-j 1``). A build
with fewer jobs therefore compiles fewer, larger files, and a mutation row with one core
compiles a single file.

The rows of ``make mutants`` are the only builds that can share work, and they do so through
ccache (Mutation testing). Two settings decide the hit rate. The generated C++ carries the
path of the row's copy of ``rtl/`` in every assertion message, and Verilator joins the
generated files into one per compile job. We measured both with
``dv/mutants/run_mutants.py --cores 2 --jobs 1 --no-baseline --ids <row>``, the script
behind ``make mutants``, one row after the other on a machine with a load of 15 to 40 on
its eight cores. M0010 and M0011 both run ``test-top-smoke``. M0010 survives, so its test
runs in full (about 130 s of CPU time), and M0011 is killed at once.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Setting
     - Row
     - Compiles hit
     - Row CPU time
   * - absolute paths, two joined files
     - M0010, cold
     - 0 of 19
     - 234 s
   * - absolute paths, two joined files
     - M0011
     - 15 of 19
     - 68 s
   * - row trees, no joined files
     - M0010, cold
     - 0 of 151
     - 355 s
   * - row trees, no joined files
     - M0011
     - 145 of 151
     - 31 s

A cold row without joined files costs about twice the compile time (about 230 s of CPU
time against 110 s), and a second row of the same target about a quarter. Rows of
different targets share almost nothing, because their simulators hold different tests
(``TB_TOP_ONLY``). M0024 (``test-top-registers``), run after the smoke rows, hit 5 of its
first 128 compiles before it stopped at its time-out on the overloaded machine. So ccache
pays where a target has many rows. For the 19 top-level rows of seven targets we expect
about 2,000 s of compile CPU time either way, so any gain has to come from the
accumulator's eight and the fine estimator's seven rows. ``make mutants MUTANT_IDS="M0006
M0019" NPROC=2 MUTANT_JOBS=1`` from an empty build folder, at a load of about 30, ran the
baseline of ``test-fine`` in 98 s, which filled the cache, and built each row in 37 s with
40 of the rows' 63 compiles hit. Both rows were killed, in 187 s of wall time and 205 s of
CPU time in all. The accumulator's rows were not measured. Other group counts, such as eight joined files, were not measured.
A row compiled with ``-O1`` was tried once and also stopped at its time-out, so that
comparison is open too.

Profile of a simulation
~~~~~~~~~~~~~~~~~~~~~~~

We profiled ``test-top-smoke`` (376,002 cycles) on the simulator of ``make build-top-0``
with ``perf record -e cpu-clock``, because the development machine gives ``perf`` no
hardware counters. The shares of the samples were as follows.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Code
     - Samples
   * - evaluation of the design, the bound monitors and the always blocks of the testbench
       top (``nba`` functions)
     - 64%
   * - Verilator's assertion control (``assertCtlGet`` and ``assertOnMask``)
     - 10%
   * - scheduler of the timing coroutines (triggers, delays, resumption)
     - 7%
   * - other evaluation steps (triggers, input settling)
     - 7%
   * - the C++ library (allocation, containers)
     - 5%
   * - sampled values of the assertions (``eval_sample``)
     - 4%
   * - testbench classes, scoreboard and reference model
     - 1%
   * - the rest
     - 2%

So a top-level test costs what its cycles cost, and a test gets shorter only with fewer
cycles. The assertion-control calls are out of line in Verilator's runtime and are made
once for every assertion at every evaluation. Verilator 5.052 has no option that keeps the
assertions and drops those calls. The coverage counters are part of the evaluation share
(Optimization by file class gives their cost).

Two changes of the testbench follow from the profile. The watcher of
``test-top-reset_first`` used to take its quarter-period delay at every rising edge of every
test, which gave every cycle a third time step, and it now takes the delay only while its
watch is on. The address injection campaigns (``test-top-inject_address_<bank>``) now run
frames of 40 coarse, 16 gap and 12 fine shots instead of 64, 16 and 24. Each frame holds one
stuck row bit, which is over by coarse shot 25 or by the seventh fine shot, and 40 coarse
shots still leave the estimation of each frame its time before the next gap (the frames of
``test-top-sweep`` have 40 coarse shots too). The gap stays at 16 shots of 1,125 cycles,
above the 16,384 cycles of the turnaround. Every row bit is still stuck at both values in
every bank, and every check of the test is unchanged.

The unit tests are built by Verilator's own makefile, which compiled them with ``-Os``. A
profile of the result store's test (``result-run-0``) put 19% of its samples in
``VL_ZERO_W``, the helper that clears a wide value, which GCC left out of line at ``-Os``.
The result store's and the fine estimator's builds now pass ``OPT_FAST=-O1 OPT_GLOBAL=-O1``
to that makefile (``UNIT_OPT`` in ``dv/tests/Makefile.inc``). The accumulator's build keeps
``-Os``, because its test was not run with the new flags.

Optimization by file class
~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator's makefile puts its own optimization flag first on every GCC line (``OPT_FAST``,
``-Os``, for the evaluation code, ``OPT_SLOW``, empty, for code that runs once, and
``OPT_GLOBAL``, ``-Os``, for its runtime library). The ``-CFLAGS -O1`` that the top-level
builds used to pass came later on the same line, so it won, and every file was compiled with
``-O1``, the constructors and the coverage table included. No ``-g`` or other costly flag is
passed.

The generated C++ of the default build with coverage is 68 MB. The processes of the
testbench top, that is every test with the tasks it calls inlined into it, are 49 MB of
that, the evaluation of the design and of the bound testbench modules 15 MB, and the
classes, constructors and coverage table the rest. So the tests, not the design, set the
compile time. We measured every compile command of ``make build-top-0 NPROC=2`` with
``/usr/bin/time`` through Verilator's ``OBJCACHE`` hook, on the development machine at load
averages of 10 to 16 on its eight cores. The wall times are long for that reason, so we
compare CPU times.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Joined file (``-O1``)
     - Contents
     - CPU, coverage
     - CPU, no coverage
   * - ``Vbmb_tb_top_vm_classes_0.cpp``
     - 29 MB of test processes
     - 863 s
     - 836 s
   * - ``Vbmb_tb_top_vm_classes_1.cpp``
     - 20 MB of test processes, 11 MB of evaluation
     - 496 s
     - 510 s
   * - ``Vbmb_tb_top_vm_classes_Slow_0.cpp``
     - constructors, code that runs once
     - 155 s
     - 131 s
   * - ``Vbmb_tb_top_vm_classes_Slow_1.cpp``
     - the same, and with coverage the 2 MB coverage table
     - 158 s
     - 8 s
   * - two precompiled headers, runtime library
     -
     - 58 s
     - 48 s
   * - whole build, Verilator included
     -
     - 1,787 s
     - 1,589 s

Coverage thus cost 198 s of CPU time in the compile, nearly all of it GCC optimizing the
coverage table. Compiled by hand with the build's flags and precompiled header, one file of
test processes (2.2 MB) took GCC 31.6 s of CPU time with ``-O1``, 14.3 s with ``-Og`` and 7.5 s
with ``-O0``, and one evaluation file (270 KB) 3.2 s with ``-O1``, 5.6 s with ``-O2`` and
1.8 s with ``-O0``.

So the build now sorts the files into two classes (``dv/tb/Makefile.inc``). Verilator only
writes the C++, every file on its own (``--output-groups 0``). Every file that defines a
process of the testbench top goes into the slow class, with the constructors and the
coverage table, and is compiled with ``-O0`` (``TB_TOP_OPT_SLOW``). The evaluation, the
testbench classes, the reference model and the runtime library stay in the fast class with
``-O1`` (``TB_TOP_OPT_FAST_<build>``). Each class is joined into ``TB_TOP_JOIN`` files
(default ``NPROC``) of about equal size, and Verilator's own makefile compiles them. A
mutation row passes ``TB_TOP_JOIN=0`` and keeps every file apart for ccache.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Target
     - Before
     - After
   * - ``make build-top-0 NPROC=2 COVERAGE=1``
     - 1,787 s CPU, 2,071 s wall, 2,712 MB
     - 471 s CPU, 303 s wall, 2,191 MB
   * - ``make build-top-1 NPROC=2 COVERAGE=1``
     - not measured
     - 499 s CPU, 359 s wall, 2,256 MB
   * - ``make build-top-2 NPROC=2 COVERAGE=1``
     - not measured
     - 518 s CPU, 553 s wall, 2,207 MB
   * - ``make test-top-inject_double COVERAGE=1``
     - 194 s CPU
     - 204 s CPU
   * - ``make test-top-smoke COVERAGE=1``
     - 38.1 s CPU
     - 40.9 s CPU
   * - ``make test-top-inject_double COVERAGE=0``
     - 143 s CPU
     - not measured
   * - the same with ``+verilator+noassert``
     - 106 s CPU
     - not measured

The memory figure is the largest process. The tests run 5 to 7% slower with their processes
unoptimized (the two ``test-top-smoke`` runs were side by side, the others at different
times). Both tests printed the same ``TEST``, ``FIGURE``, ``COVER`` and ``PASS`` lines from
either simulator. Compiled with ``-Og``, the test processes would cost about twice the
GCC time of ``-O0``, and an ``-O2`` evaluation added 90 s of CPU time to the build with no
faster test (277 s against 262 s, both in a first version of the sorting that also put the
design's assertion sampling into the slow class), so both stay out. The runs before the
change also split the test's own cost. Of its 194 s, 51 s are coverage counting (against the
simulator compiled with ``COVERAGE=0``), and switching the design's assertions off at run
time saved another 38 s.

Inlined calls and the builds' own tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the sorting, the test processes of the default build had grown to 72.0 MB of C++,
about two thirds of its compile time. Two things made them large. The register accesses by
name were inlined at about 5,600 calls, and ``test_host_inject_arm`` alone was 17 MB, of
which 9.4 MB were its seven inlined calls of ``arm_case``. With the accesses in
``bmb_tb_host`` and six of those calls in one loop (Environment), the test processes are
50.8 MB. The small and wide builds now compile only their own tests, and their test
processes, constructors and coverage table together are 13.3 MB in the small build.

The builds below ran with ``NPROC=2`` and ``CCACHE_DISABLE=1`` on the development machine at
load averages of 10 to 13 on its eight cores. The small and wide builds were not measured
before the change, when each compiled every test like the default build.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Before, CPU
     - After, CPU
   * - ``make build-top-0``
     - 573 s
     - 333 s
   * - ``make build-top-1``
     - not measured
     - 143 s
   * - ``make build-top-2``
     - not measured
     - 168 s

The tests print the same ``TEST``, ``FIGURE``, ``COVER`` and ``PASS`` lines from the old and
the new default simulator in ``test-top-host_inject_arm``, ``test-top-registers``,
``test-top-registers_header`` and ``test-top-maint_throughput`` (276 s and 293 s of CPU
time, the second beside another run on the loaded machine).

The run time is set by the design. ``perf record`` on ``test-top-throughput`` put 70% of
the samples in the evaluation of the design and of the bound testbench modules, 11% in
``VerilatedContext::assertCtlGet`` and ``assertOnMask`` (Verilator's check whether an
assertion is on, one call per assertion and evaluation), 6% in Verilator's scheduler, 5% in
its timing runtime, 4% in the C++ library, 1.5% in the testbench classes and 1% in the test
processes. ``test-top-maint_throughput`` gave much the same split. An evaluation at ``-O2``
(fast class and runtime library, 210 s of CPU time for that part of the compile) ran
``test-top-maint_throughput`` in 313 s against 293 s at ``-O1`` side by side, so the
evaluation stays at ``-O1``.

Mutation rows
~~~~~~~~~~~~~

Of the 33 rows, 18 are top-level rows on seven targets, eight are accumulator rows (three
builds each) and seven fine estimator rows. We measured rows on one core with
``dv/mutants/run_mutants.py --cores 1 --jobs 1 --no-baseline --ids <rows>``, one after the
other, with an empty cache, first with each row compiling the tests of its own target and
then with the tests of every target. The times are wall times on the loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Arrangement
     - Row
     - Build
     - Test
   * - own tests per row
     - M0010, cold
     - 446 s
     - 196 s (survives)
   * - own tests per row
     - M0011
     - 52 s
     - killed at once
   * - tests of every target
     - M0010, cold
     - 413 s
     - 158 s (survives)
   * - tests of every target
     - M0011
     - 43 s
     - killed at once
   * - tests of every target
     - M0024 (``test-top-registers``)
     - 39 s
     - 1 s, killed
   * - the same, evaluation at ``-O1``
     - M0010, cold
     - 484 s
     - 25 s (survives)
   * - the same, evaluation at ``-O1``
     - M0011
     - 44 s
     - killed at once
   * - the same, evaluation at ``-O1``
     - M0024
     - 42 s
     - killed at once

Before, the two smoke rows took 438 s of CPU time in all, and after, the three rows 515 s.
Before, a row of a new target compiled cold, as M0010 did. Now every top-level row builds
the same simulator apart from its mutated line (Mutation testing), so after the first one a
row of any target compiles in about 40 s. With seven top-level targets that saves six cold
builds of a run.

Up to here the rows were compiled without C++ optimization, as ``MUTANT=1`` did then. The
same three rows with the flags of ``make test`` (evaluation at ``-O1``, processes at
``-O0``), run as above with ``--make "make TB_TOP_OPT_FAST_0=-O1"``, took 475 s of CPU time in
all. The cold build took 484 s against 413 s, the other two 44 s and 42 s, and the test of
the surviving M0010 25 s against 158 s, with the same verdicts. So a mutation run now keeps
the flags of ``make test``, and a row that survives or is caught late runs its test about six
times faster. A whole ``make mutants`` run was not measured in this arrangement.

The accumulator rows share far less. M0001 built cold in 695 s and M0002 in 376 s, with 15
of its 178 compiles found in the cache, and the two rows took 830 s of CPU time in all. The
testbench flattens the accumulator into one class, so a change in a bank alters most of the
generated C++. The accumulator rows now compile the default build alone, without
optimization (Mutation testing, Run time).

Run time of CI
~~~~~~~~~~~~~~

Measured with ``.ci/run`` on a fresh clone, on an idle eight-core machine with 24 GB, with
an empty ``HOME``. It took 2,574 s (42 min 54 s) from start to end, including about three
minutes to install NumPy and SciPy into the virtual environment.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Stage
     - Wall time
     - Note
   * - ``make lint``
     - 8 s
     - nine steps side by side
   * - ``make test``
     - 1,535 s
     - 79 tests passed. The six builds were done 835 s after the start, the three top-level
       builds at four compile jobs each. The jobs ran tests for 52% of their wall time.
   * - ``make elab``
     - 11 s
     -
   * - ``make mutants``
     - 994 s
     - 33 rows, eight at a time, each top-level row compiled with its own tests alone in
       about 100 s
   * - ``make mutant-proofs``
     - 185 s
     - beside the test stage, so it adds no wall time

That run had the stages in turn, without coverage and formal proofs, and CI missed the half
hour. The three top-level compiles are still the longest steps of the test stage, even with
a process per test (Environment), because the small and wide builds are now compiled with
``-O1`` and the host injection tests add much generated code. Each accumulator row of
``make mutants`` compiles the accumulator's testbench three times, about 360 s a row.

The present arrangement ran once as a whole on a fresh clone with an empty HOME, eight
cores, with the formal proofs and the mutant proofs still beside the tests. It took about
3,100 s: lint 9 s, test 2,047 s, coverage 6 s, elab 19 s, and the mutants ended 3,084 s
after the start (33 rows, 6,625 s of CPU; 28 killed, 2 proved, 2 waived by argument, 1
known survivor). The three top-level compiles took 878 to 945 s each, about 1,800 s of CPU
apiece, and the tests 8,937 s of CPU, against about 6,100 s before they carried coverage
and the new assertions (``test-top-throughput`` 504 s of CPU against 321 s of wall time
before). The formal proofs timed out there at the lowest priority, and the mutant proofs
failed on a fault of their runner that is now fixed. Moved behind the tests, ``make formal``
took 188 s and ``make mutant-proofs`` proved both rows (238 s and 159 s) on their own. So
the test stage is the critical path, and at about 4,800 s of compiles and 8,900 s of tests
it alone needs more than half an hour of eight cores.

The arrangement with the files sorted by class (Optimization by file class) and the
top-level mutation rows sharing one simulator (Mutation rows) then ran as a whole on a fresh
clone with an empty HOME, eight cores, with 85 tests and 39 rows. It took 3,261 s: lint
10 s, test 1,789 s, coverage 7 s, elab 16 s, formal 181 s and mutant-proofs 199 s, and the
mutant rows ended 3,228 s after the start (6,741 s of CPU, 34 killed, 2 proved, 2 waived
by argument, 1 survivor, M0034, then listed as known). The six builds were done after
379 s, each top-level compile at 540 s of CPU, and the tests took 11,329 s of CPU. The test
stage is no longer the critical path. The mutant rows are, and most of their time goes to
the ten accumulator rows, each of which compiles the accumulator's testbench in all three
builds (about 480 s a row at the lowest priority beside the tests).

The requirement is a run of at most 30 minutes on eight cores and at most 90 minutes on two
cores, measured with the whole run under ``taskset -c 0,1``. On two cores a run cannot take
less than half its CPU time, so the whole run has to stay below about 10,800 s of CPU
time. The run above used about 20,000 s (11,329 s of tests, 6,741 s of mutant rows and
about 2,000 s of builds). The changes under Profile of a simulation were
measured one target at a time on the development machine at load averages of 30 to 35. That
machine was too busy for a whole ``make test``, so the test stage was not run with them, and
neither was ``.ci/run``. CPU times there are higher than on an idle machine
(``test-top-smoke`` took about 42 s of CPU time against 24 s of wall time in
``dv/tests/durations.tsv``),
so we compare each pair side by side or at a similar load.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Before
     - After
     - Note
   * - ``test-top-smoke``
     - 44.4 s CPU
     - 41.9 s CPU
     - side by side, the same cycles and the same ``TEST``, ``FIGURE`` and ``COVER`` lines
   * - ``result-run-0`` (``make test-result``, default build)
     - 129.9 s CPU
     - 103.6 s CPU
     - the same result lines, at different times
   * - ``result-run-1`` (``make test-result``, small build)
     - not measured
     - 108.6 s CPU
     - passed
   * - ``make test-top-reset_first``
     - not measured
     - 103.5 s CPU
     - passed, all 128 power-up runs
   * - ``test-top-inject_address_0``
     - more than 258 s CPU
     - 196.9 s CPU
     - before: stopped unfinished. After: passed in 1,878,733 cycles (24 frames, about 2.8
       million cycles with the old frames)
   * - ``make test-top-inject_address_1``, ``_2``
     - not measured
     - 208.6 s and 202.0 s CPU
     - passed in 1,879,112 and 1,878,909 cycles
   * - ``make test-top-inject_address_3``, ``_7``
     - not measured
     - 139.9 s and 137.6 s CPU
     - passed in 1,878,508 and 1,878,532 cycles, at a lower load than the three above
   * - ``make test-top-inject_address_4`` to ``_6``
     - not measured
     - 133.4 s, 138.9 s and 135.3 s CPU
     - passed in 1,878,494 to 1,879,179 cycles, on a nearly idle machine

From these figures we estimate what the changes take from the run above. The eight address
campaigns were about a fifth of its test time, about 2,300 s of CPU, and their frames are
now a third shorter, which saves up to about 750 s. The reset watcher's time step was about
5% of a top-level test, about 500 s over all top-level tests, and the result store's test
saves about 100 s. The tests would then take about 10,000 s of CPU and the builds of the
test stage about 2,000 s (three top-level compiles at 540 s and the unit builds), and with
the mutant rows at 6,741 s the run would need about 18,700 s, about 156 min of wall time on
two cores at best. That is above the 90 minutes we aim at and above the 120 minutes that
fail a run, and the test stage alone would take about 100 min on two cores. The 30 minutes
on eight cores depend on the mutant rows (Mutation rows), which ended 3,228 s after the
start and set the length of that run.

The whole run was last measured on a fresh clone with an empty HOME and eight cores, with
the tests of this release, while a layout run shared the machine. It took 2,915 s and
18,860 s of CPU, so it misses the 30 minutes on eight cores.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Stage
     - Wall
     - CPU
   * - lint
     - 9 s
     - 36 s
   * - test (108 tests, six simulators)
     - 2,251 s
     - 14,494 s
   * - coverage
     - 6 s
     - 6 s
   * - elab
     - 9 s
     - 11 s
   * - formal (ten proofs)
     - 89 s
     - 274 s
   * - mutant-proofs (six proofs)
     - 250 s
     - 673 s
   * - mutants (39 rows, beside the test stage)
     - 2,906 s
     - 3,366 s

The six simulator builds of the test stage took 1,780 s of CPU. The run on two cores was
not measured. At this CPU total its lower bound is 9,430 s (157 min), over the 120-minute
limit.

The ``-Wall`` pass waives SYNCASYNCNET, because every assertion's ``disable iff (!rst_ni)``
reads the reset synchronously. The reset-use pass (``lint-reset-<build>``) defines
``SYNTHESIS``, which removes the assertions from every module, does not read the waiver file
and fails on any SYNCASYNCNET warning, so a synchronous use of ``rst_ni`` or of the internal
reset in logic still fails lint. It needs no change to the RTL.
