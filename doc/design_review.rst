Design review
=============

The plan was reviewed before any design work by reviewers who had only the requirements
and the plan. They worked concrete cases through it and reported the faults they could
show. A second reading of the plan against the requirements found six more cases (R11 to
R16). Building the integrity layer and the last-good table changed the architecture again,
and the cases that forced those changes are R17 to R23. Bounding the self-test's steps
raised two more, R24 and R25. The maintenance slot, the record sources that wait for the
result store, the trusted-only loss count and the fine window geometry were then reviewed in
the same way, by a reviewer who had only the requirements and the specification, and its
faults are R26 to R32. The empty engine, which empties an unread half through a second scan
engine so that its counts reach ``LOSS``, was reviewed in the same way from the requirements
and the specification alone, and its faults are R33 to R37. Each row gives the failing case, its severity, the fix now in
the design (or the reason for none) and the test that covers it. A test named here has been run on the
current design. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A marker jumps backward mid-frame. The restarted frame accumulates into a half that
       still holds the old frame's counts, or a later clear erases new increments.
     - critical
     - An abort rejects events, drains, clears the half with the clear engine, and starts
       the next frame at the first marker after the clear.
     - ``make test-top-abort`` and ``make test-top-abort_phases`` (a backward jump and a
       forward jump beyond ``SEQ_LIMIT`` in the coarse phase, the gap with the search running
       and the fine phase): both invariants hold across every abort, every pixel of each
       aborted frame gets one record with cause sequence after the records under way, and
       the next frame starts at the first marker after the clears with exact records. Both
       pass.
   * - R2
     - The wrap sweep undoes its own stale mark two sweeps later, and marking at exactly
       half the wrap leaves no margin for the sweep's duration.
     - critical
     - The sweep marks at a quarter wrap (16,384 ticks) and marks by setting a stale
       flip-flop (R11), which only an update of the entry clears, so a mark is never undone.
     - ``make test-top-sweep_stale``, passes: an unrefreshed entry read STALE at every read
       after its first STALE through five sweeps at ``TS_PRESCALE`` 0 and one more at 15, an
       entry refreshed every frame never read STALE, ``SWEEPS`` and ``SWEEP_MARKED`` as the
       model has them
   * - R3
     - With a short prescaler a frame's last record is built more than a wrap after its
       frame timestamp, so a 7 ms old record passes a 1 ms age check.
     - critical
     - The sweep also marks queued records and the sequencer's frame timestamps, and a
       marked record is never sent.
     - ``make test-top-age_long``, passes: the age check on every W beat and table read,
       every record of a marked frame or over its ``MAX_AGE`` dropped into
       ``RING_DROP_AGE``, every record sent or counted
   * - R4
     - Enable is cleared in the fine phase. The last frame is never estimated, and on
       re-enable the next coarse phase estimates the stale half with new calibration.
     - critical
     - A tail estimates the last frame before the block is idle with both halves clear.
       The first frame after reset, enable or abort estimates nothing. Calibration writes
       wait for idle.
     - ``make test-top-disable_phases`` passes: a disable in the coarse phase, the gap and
       the fine phase, the tail records of every pixel within the tail deadline, idle with
       both halves zero, new calibration and the self-test while idle, then exact records
       with the new calibration
   * - R5
     - The host reads word 0 of pixel 5, an interrupt handler reads pixel 9, and words 1 to
       3 then come from pixel 9's snapshot with no error.
     - critical
     - The snapshot is tagged with its pixel and a valid bit. A mismatch returns the
       NO-SNAPSHOT word.
     - ``make test-top-snapshot``, passes: the snapshot rules hold for three interleaved
       pairs and after reset, and words 1 to 3 take no wait state
   * - R6
     - A stuck row bit in the last-good table returns pixel 4's record for pixel 5 as good,
       and a single flipped bit reads CORRUPT.
     - critical
     - Each macro column of a table entry carries a SECDED code with the pixel index folded
       in, as in the histogram banks (R12).
     - ``make test-top-table_inject``, passes: every single-bit fault corrected, every
       pair of stored bits and every stuck row address bit in each of the three macro columns
       read CORRUPT, no wrong record read as good
   * - R7
     - Two targets 3 ns apart share a coarse bin. One window is placed, the estimator takes
       one peak per window, and the second target is lost.
     - major
     - The fine estimator finds up to two peaks per window and flags peaks closer than the
       centroid span as merged.
     - ``make test-fine`` (merged and separated pairs) and ``make test-top-corners``, both
       pass, the latter in the small and wide builds too
   * - R8
     - A stream cycles through the bank-0 words of eight pixels. Bank 0 serves half an
       event per cycle and the low-priority scan starves there.
     - critical, fixed in part
     - The scan has a guaranteed slot in every 16 cycles of each bank, and the bank hash
       spreads the named structured streams. A stream built for one bank still loses
       events, all counted. This limit is in the known-issues list.
     - ``make test-top-throughput`` (zero drops for every named stream, the one-bank stream
       with every loss counted), ``make test-top-single_bank`` (the one-bank stream through a
       short coarse phase, every loss counted, the previous frame's estimation on time with
       ``DEADLINE_MISSES`` 0, which passes on the current design) and ``make test-accum``
   * - R9
     - Every pixel hits one bin, and eight bank pipelines report saturation losses in one
       cycle to a two-port loss counter.
     - major
     - Each word carries its own clip count, and the scan reports one sum per pixel.
     - ``make test-top-throughput`` (retroreflector) and ``make test-top-corners``, with the
       per-pixel invariant exact
   * - R10
     - 10,000 pixels at full frame counts take about 146 million cycles.
     - minor
     - Top-level tests use short frames through the count registers. The 10,000-pixel
       accuracy run uses the fine estimator's own testbench.
     - every top-level test uses short frames; the test stage of ``.ci/run`` (the README
       gives its time) runs every unit and top-level test of the three builds
   * - R11
     - A table entry is written at tick 0 and a bit flips before the sweep, so the sweep
       does not mark it, and at tick 65,636 its age reads 100. Or a marked entry gets two
       flipped bits and its syndrome matches a data column.
     - critical
     - A stale flip-flop per entry beside its valid bit. The sweep sets it from the
       corrected timestamp, an update clears it, and a stale entry never returns data.
       This is the rule for the last-good table when it is built.
     - ``make test-top-sweep_stale``, passes: one stored bit of the entry flipped before the
       first sweep and two more after its mark, and reads within 1,500 ticks after each
       wrap of its age, all STALE
   * - R12
     - A stuck address bit in one macro of a wide word mixes slices of two rows under one
       code, and three differing bits can look like a correctable error.
     - critical
     - Each macro column carries its own SECDED code with the full address folded in (three
       slices per histogram word in the default build).
     - ``make test-accum`` (stuck address bits per macro column), passes
   * - R13
     - The laser stops after coarse shot 200. No later marker comes, the frame never ends
       and the block never becomes idle.
     - major
     - A programmable marker timeout aborts the frame and raises ``MARKER_TIMEOUT``.
     - ``make test-top-marker_timeout``, passes
   * - R14
     - Two strong targets sit in coarse bins 100 and 102. The three-bin rule drops the
       weaker one and its window never opens.
     - major
     - Local maxima need only be two bins apart (which every pair of local maxima is), and
       their 16 ns windows then abut. Where clamping at an edge makes them overlap, the
       other window is moved to abut the clamped one.
     - ``make test-top-two_bin``, passes in all three builds
   * - R15
     - Two events per cycle into one fine bin for a 1,200-shot fine phase clip 2.7 million
       increments, beyond a 20-bit clip count.
     - major
     - The clip count is 22 bits.
     - ``make test-top-clip_fine``, passes in all three builds
   * - R16
     - An error event arrives in the cycle the host clears its status bit. With the set
       winning there is no rising edge, so no vector, and the source stays silent.
     - major
     - An event queues a vector when its bit is clear or is being cleared in that cycle.
     - ``make test-top-irq_clear``, passes
   * - R17
     - The host reads a last-good entry as four 32-bit words. A record's bits can take every
       32-bit value, so no STALE, CORRUPT or EMPTY word can be told apart from data.
     - critical
     - A readout word carries 31 data bits with bit 31 clear, and an error word has bit 31
       set. The four words hold the record without its PIXEL field (121 bits), which the
       address already gives.
     - ``make test-top-snapshot`` and ``make test-top-table_inject``, both pass
   * - R18
     - Ring slots are given out when a record leaves the queue, and a record waits up to
       4,096 cycles in the staging buffer. A record that ages past its limit there cannot be
       dropped without leaving a hole in the ring, so it is sent.
     - critical
     - Slots are given out at commit, when a record moves into a burst. The age check is made
       there, a dropped record takes no slot, and the burst's AW follows within 32 cycles.
     - ``make test-top-age_long`` (age checked on every W beat) and ``make test-result``, both
       pass
   * - R19
     - A burst's write response never comes. The ring writer waits for it forever, and
       re-enabling the ring waits for the outstanding bursts too, so the ring stays dead.
     - major
     - A response watchdog (``WATCHDOG`` cycles after the burst's last W beat) halts the
       ring with cause timeout and logs the burst's address. The re-arm after the next enable
       waits for that response (R29), so a late response lets the ring start again, and one
       that never comes keeps it re-arming until reset, with ``STATUS.RING_REARM`` set and
       every record dropped and counted. No response is ever taken for another burst's.
     - ``make test-result`` and ``make test-top-ring_errors`` (a withheld response halts the
       ring, re-arming works once it comes and later frames arrive), both pass
   * - R20
     - A frame aborts while the fine estimator still works on the frame before it, and a
       second abort follows before the first aborted frame's records are out. There is
       nowhere to keep the aborted frames, so their records are lost.
     - major
     - The sequencer keeps aborted frames in a four-entry queue and hands each to the fine
       estimator when it is free. A new frame starts only while the queue has room.
     - ``make test-top-abort_close`` (three aborted frames queued at once), passes
   * - R21
     - The wrap sweep holds the table port for about 130 cycles while the estimator puts out
       deadline records at one per cycle. Table updates have nowhere to wait.
     - major
     - A four-record update queue, which holds the estimator for at most ``Cfg.Pixels + 8``
       cycles once per sweep. A late record is taken at once and dropped when there is no
       room.
     - ``make test-result`` (asserted bound) and ``make test-top-sweep_stale``, both pass
   * - R22
     - The same-row merge of a bank queue compares two new requests against all 16 entries
       in the cycle they arrive, behind the lane FIFO and the bank hash. The path misses
       450 MHz by 581 ps.
     - major
     - Each bank registers its two pushes in a push stage and compares them with the queue
       one cycle later. The fill level counts the stage, so ``inc_ready_o`` stays a function
       of flops and nothing is lost.
     - ``make synth`` (every path into the queue +830 ps), ``make test-top-throughput``
       (zero losses for every named stream) and ``make test-accum``
   * - R23
     - An APB read of ``LG`` words 1 to 3 is answered from the snapshot in its setup phase,
       and a word-0 answer went to ``prdata_o`` without a flop in the cycle it arrived.
       Together they make a path from ``paddr_i`` to ``prdata_o``, and PREADY and PSLVERR
       also depended on inputs. The block missed 450 MHz at the ports by 313 ps.
     - major
     - PRDATA, PREADY, PSLVERR and ``irq_o`` come from flops. An answer in the access
       phase is registered and the read ends a cycle later, and a write to an idle-only
       register samples ``STATUS.IDLE`` in its first access cycle and ends in the next
       (Registers document, Bus behaviour).
     - ``make synth`` (met, every output from a flop), ``make test-top-registers``,
       ``make test-top-snapshot`` and ``make test-top-registers_header``. The number of
       wait states is not checked by a test.
   * - R24
     - The accumulator or the result store never answers a self-test request.
       ``SELFTEST_STATUS.BUSY`` stays set, ``STATUS.IDLE`` stays low, and the block cannot
       be enabled until reset.
     - major
     - Every step is bounded to 8,192 cycles. A timeout ends the self-test with DONE, the
       pass bit of that step's check clear, TIMEOUT and STEP set and the SELF_TEST event
       (Registers document, Self-test).
     - ``make test-top-selftest_timeout``, passes: an answer held back in a maintenance step
       and in a table step, an answer in the last cycle of the bound and one a cycle later
   * - R25
     - After a timeout the abandoned request is answered late, and the answer is taken for a
       step of the next self-test or for a host maintenance request, so a broken unit passes
       a later self-test.
     - major
     - The abandoned request keeps its port until it is closed, its answer is dropped, and
       ``SELFTEST_STATUS.PENDING`` is set meanwhile. A new self-test waits for PENDING to
       clear, and ``MAINT`` writes are refused.
     - ``make test-top-selftest_timeout``, passes: a self-test started while PENDING was set
       passes in full after the release, and a later host maintenance request reads back its
       own data
   * - R26
     - The host writes a histogram word through ``MAINT`` while frames run. Every row of
       every bank is a live histogram word in every build, so the pattern lands in a pixel's
       histogram under a valid code. Pixel 0 then gets a range 1.1 m short with cause NONE,
       and ``LOSS`` gains clips that never happened.
     - critical
     - A ``MAINT_CTRL`` write with GO and WRITE set is refused with ``PSLVERR`` while
       ``STATUS.IDLE`` is low or ``CTRL.ENABLE`` is set (Registers document, Maintenance).
       Reads stay allowed while frames run.
     - ``make test-top-maint_write_busy`` (writes to bank 0 rows 0 and 1,024 in every phase,
       every record exact) and ``make test-top-maint_stream`` (writes on the idle block)
   * - R27
     - A maintenance request meets a running clear, for example a GO in the first cycle after
       reset during the power-up clear. The Accumulator document bounds every answer to 24
       cycles, while the Registers document had the request wait behind the clear for up to
       2,049 cycles, so a testbench cannot tell which to expect.
     - major
     - One rule, in both documents: the maintenance slot ranks above a clear write, so the
       24-cycle and 26-cycle bounds hold during a clear, and each access makes the clear one
       cycle longer in its bank.
     - ``make test-accum`` (maintenance during clears of each half, every grant in the first
       slot, the clear's length and result exact, idle-port latency exact), which also kills
       M0034
   * - R28
     - The ring writer sent a burst's W beats only after its AW handshake. AXI4 lets a slave
       wait for WVALID before it raises AWREADY, so such a slave and the block deadlock, the
       response watchdog never starts and every later record is dropped.
     - critical
     - A closed burst's W beats are offered from the cycle after its AW is offered, in AW
       order and never withdrawn (Result store document, Bursts). The response watchdog counts
       from the later of the AW handshake and the last W beat.
     - ``make test-top-axi_wfirst`` (a slave that waits for W before AWREADY, one that waits
       for AW before WREADY, and both), ``make test-result`` and the ring proof
       (``make formal``)
   * - R29
     - A burst's response never comes, or comes after a re-arm. The writer took the next
       responses up to a count of owed ones as the forgotten bursts', so one lost response
       left every later ring one response behind, and an SLVERR could be charged to the wrong
       burst while ``RING_WPTR`` moved over a slot the slave refused. Clearing ``ENABLE`` during
       the re-arm wait also let an old OKAY move the new ring's ``RING_WPTR``. The owed count
       could wrap after 32 re-arms.
     - critical
     - After an enable the writer waits until every burst it has issued has its response,
       timed-out bursts included, whatever ``ENABLE`` does meanwhile, and responses during the
       wait move nothing (Result store document, Disabling and enabling). The owed count is
       gone. ``STATUS.RING_REARM`` shows the wait.
     - ``make test-top-ring_rearm_disable``, ``make test-top-ring_errors``, ``make test-result``
       (a response withheld through two re-arms, SLVERRs during and after a re-arm) and the
       ring proof without its former assumption on ``ENABLE`` (``make formal``)
   * - R30
     - A scan stopped at a deadline or an abort sends no clip reports, so the clips of the
       words it drops never reach ``LOSS``, and the per-pixel invariant fails for that pixel.
       Under a slow interconnect a fine job can start with its deadline due and be stopped at
       once.
     - critical
     - Fixed. A stopped scan sums the counters and clip counts of the clean words it drops in
       an adder tree and sends one loss report per pixel, and the pixel in progress starts
       from the clip sum of its delivered words. A half that an abort leaves unread is
       emptied by a second scan engine that starts stopped (:doc:`accumulator`, Stopped scan
       and Empty engine). The Interface document (Events) states the rule without exception
       apart from ECC.
     - ``make test-accum`` (stopped scan, empty phases and empty engine, every loss report
       against the testbench's record of the increments). ``make test-top-turnaround_late``,
       ``make test-top-awready_late``, ``make test-top-abort``, ``make test-top-abort_phases``
       and ``make test-top-abort_close`` check for every pixel that accepted events equal
       delivered counts plus ``LOSS``
   * - R31
     - After a processing deadline the gap can hold two jobs for the scan engine, a fine job
       whose scan is stopped at once and the peak search of the frame that just ended. A
       stopped scan wound down at delivery speed (8,198 cycles), so the turnaround could reach
       about 16,560 cycles, over the 16,384 target.
     - major
     - A job takes the scan engine only once its half is drained and its consumer is free,
       and the older job goes first only when both are ready in the same cycle (Sequencer
       document). A stopped scan drops whole groups of eight words once they are in, so it
       clears its half in 2,564 cycles in the default build (Accumulator document, Scan).
     - ``make test-top-turnaround_late`` (``TURNAROUND`` after both gaps against 16,384) and
       ``make test-accum`` (a scan stopped at its first word and in mid-pixel)
   * - R32
     - ``LOSS`` is a saturating 24-bit count per pixel that only reset clears. The one-bin
       stream of the throughput target clips about 3.6 million increments a frame, so a pixel
       saturates in its fifth frame and later losses go uncounted.
     - minor
     - None in the RTL. The Ingress document states the saturation, and the known-issues list
       carries it. The host must read ``LOSS`` often enough and keep its own differences.
     - No test runs five frames of full-length saturation
   * - R33
     - A loss report carries counters as well as clip counts, up to 64 x (4 x 4,095 +
       4,194,303) for one pixel of the default build, but the Ingress document gave the
       report as 28 bits, which that sum exceeds.
     - minor
     - The RTL carries 29 bits from the report into the loss counter, which saturates. The
       Ingress document (Loss counters) now says 29 bits.
     - None beyond ``make test-accum``, whose reports stay far below 2^28
   * - R34
     - The Interface document stated the per-pixel rule with no limit, while ``LOSS``
       saturates at 2^24 - 1. An aborted coarse phase of the one-bin stream adds 900,000.
     - minor
     - The Interface document (Events) states that the rule holds only below saturation.
     - None
   * - R35
     - A discarded word with an uncorrectable error adds nothing to ``LOSS``, but the pixel's
       record has cause sequence or deadline, not ECC, so the record does not show which
       pixel is exempt.
     - minor
     - The Interface document (Events) says that for a discarded word only the ECC event
       shows it.
     - None
   * - R36
     - A marker that ends frame N at index T + C - 1 starts frame N+1 one shot before its
       gap. Half 0's empty (about 2,571 cycles) then outlasts the shot, and the peak search's
       scan can start on half 0 while the empty is still running, because the drain check
       does not cover the empty engine. By the reviewer's timing the empty stays ahead of the
       scan, so the words come out right, but the outcome is not specified.
     - minor
     - None needed, because the RTL already holds the scan back. ``bmb_seq_jobs`` launches the
       peak scan only while ``clear_halves_q`` of ``bmb_seq_halves`` does not name half 0, and
       that tracker stays set from the clear command until ``clear_busy_i`` has risen and
       fallen. The accumulator raises ``clear_busy_i`` for the empty engine too (its pending
       halves, its start and its scan), so the peak scan waits at the gap until the empty
       ends. The review read only the drain check, which does not cover the empty.
       Assertions of ``bmb_seq`` state the rule both ways, and the Sequencer document (Halves
       and drain) states it.
     - ``make test-top-seq_empty_gap`` (frame 1 jumps from its coarse phase to index
       T + C - 1, the gap of frame 2 finds half 0 still being emptied, and its peak scan
       starts two cycles after the empty has ended, 1,457 cycles after the gap marker),
       ``make test-top-marker_skip_last_coarse`` (skips to index T + C - 1 out of each
       phase, every record and per-pixel total exact)
   * - R37
     - Two outcomes are left open: how long after ``STATUS.IDLE`` the last loss report is in
       ``LOSS`` (the busy flags fall when the report is sent, and the counter takes it three
       cycles later), and how long an empty takes beside a readout scan that asks for its
       banks in almost every cycle (estimated 4,500 to 5,150 cycles, one case of 2,820
       measured). The Interface document's Where requests meet has no row for the readout
       scan and the empty engine on one bank port.
     - minor
     - Not specified in this release. The known-issues list carries them.
     - ``make test-accum`` (one empty beside a scan with backpressure)

The same review worked these cases through and found no fault in them: the maintenance
slot's guard phases and its 24-cycle bound from take to answer, GO to DONE within 26 cycles,
the maintenance timeout with TIMEOUT and PENDING, the chain of waits from the fine
estimator to the AXI channels (apart from R28), the ``Cfg.Pixels + 2`` bound after a
processing deadline, the rule that ``LOSS`` counts only trusted values (a double-bit word, a
scan error and a stuck address bit), the window bases of the three builds and the 1/64-tick
resolution of the small build. It did not measure the bank queue with back-to-back host
maintenance reads to one bank. That was measured later with the uniform and one-bin streams
through a full coarse phase each, with no event dropped (``make test-top-maint_throughput``).
