Frame sequencer
===============

The sequencer (``bmb_seq``) turns the stream of shot markers into frames. It places every
marker in its frame by sequence number, tells the ingress which phase the events of that
shot belong to, and hands each histogram half to the peak search, the fine estimator or the
clear engine when the phase that wrote it is over. It also keeps the deadlines of both
consumers, recovers from sequence jumps, and runs the block's timestamp.

Frame timeline
--------------

A frame is ``C`` coarse shots, ``G`` gap shots and ``F`` fine shots (registers
``COARSE_SHOTS``, ``GAP_SHOTS`` and ``FINE_SHOTS``), so ``T = C + G + F`` shots in all.
Every count must be at least 1 and ``T`` must stay below 2^16. The sequencer copies the
three counts and the sums ``C + G``, ``T`` and ``T + C`` into its own registers while no
frame runs, and keeps them frozen during a frame. A count written while a frame runs
therefore takes effect at the next frame start from idle.

The first marker of a frame has sequence number ``s0``. Every later marker gets the index
``i = (seq - s0) mod 2^16``, and the index alone decides the phase. An index that passes
2^16 within a frame (possible only with ``SEQ_LIMIT`` above 65,536 - ``T``) leaves the phase
unchanged. The phase never moves back. Lost markers never move a boundary, they only mark
the frame degraded. The ingress sees the new phase in the cycle after the marker, which is
when it checks the events that arrived with that marker.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - When
     - What the sequencer does
   * - first marker, ``i = 0``
     - Frame N starts in the coarse phase. Its tag is ``N mod 4`` and its timestamp is the
       timestamp in that cycle. Events are accepted into half 0 once that half is free.
   * - ``i = C`` (gap start)
     - Phase gap, events rejected. ``win_clear_o`` pulses. Half 0 is drained, then scanned
       into the peak search (``scan_cmd_o`` start with half 0 and ``peak_start_o`` with
       the frame tag). The turnaround count starts. If the fine estimation of frame N-1 is
       still running, it gets its deadline.
   * - ``i = C + G`` (fine start)
     - Phase fine, events accepted into half 1 once it is free. If the peak search of frame
       N is still busy, it gets its deadline.
   * - ``i >= T`` (frame end)
     - Frame N+1 starts with ``s0 + T`` as its first sequence and ``i - T`` as the index of
       this marker. Half 1 is drained, then scanned into the fine estimator
       (``fine_start_o`` with frame N's number, timestamp and degraded flag).
   * - ``scan_busy_i`` falls
     - The scanned half is free again, because the scan writes zero behind every word.
   * - ``clear_busy_i`` falls
     - The cleared halves are free. The first fall after reset sets ``cleared``.
   * - ``peak_busy_i`` falls
     - The turnaround count of that gap is published.
   * - ``fine_busy_i`` falls
     - Nothing by itself. It matters for the tail and for ``idle``.

Example
~~~~~~~

The top-level tests use short frames with ``C = 8``, ``G = 16`` and ``F = 24``. Markers come
every 1,125 cycles, so a frame is 48 shots or 54,000 cycles. Suppose the first marker after
enable carries sequence 1000. Then:

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Marker
     - Index
     - Effect
   * - 1000
     - 0
     - frame 0 starts, coarse, tag 0
   * - 1008
     - 8
     - gap, drain and scan half 0, peak search for tag 0
   * - 1024
     - 24
     - fine, the peak search had 16 shots (18,000 cycles)
   * - 1048
     - 48
     - frame 1 starts (``s0`` = 1048), frame 0 goes to the fine estimator
   * - 1056
     - 8 of frame 1
     - gap of frame 1, the estimation of frame 0 must be done

If marker 1048 is lost and 1049 arrives with one lost shot, frame 1 still starts at the
1048 boundary. Marker 1049 gets index 1, frame 1 is degraded and frame 0 is not, because
the lost shot belongs to frame 1. If 1047 and 1048 are both lost, both frames are degraded.

The estimation of frame N has the coarse phase of frame N+1, here 8 shots (9,000 cycles).

Halves and drain
----------------

The coarse phase always writes half 0 and the fine phase half 1. We track each half with a
small job: when the phase that wrote a half ends, the job raises ``drain_o`` for that half
and waits until ``ingress_busy_i`` and ``accum_busy_i`` of that half have been low for four
cycles in a row. An event checked against the old phase can still be between the ingress
check and its busy flag for one or two cycles, so one quiet cycle is not enough. Then the
job starts the scan and its consumer in the same cycle, or the clear engine when nobody will
read the half. ``drain_o`` stays high until that start.

After the power-up clear every clear command is sent with ``clear_cmd_o.empty`` set. The
accumulator then empties the halves instead of only writing zeros. It reads every word and
sends the counters and clip counts of the clean ones to ``LOSS`` (:doc:`accumulator`, Empty
engine), so the events of a half that nobody reads are counted as lost rather than wiped.

A half is free when it has no job and no scan or clear is running on it. ``phase_o.accept``
is high only in the coarse and fine phases and only while the phase's half is free. Events
that arrive while it is low are rejected and counted as outside a phase.

There is one scan engine, and scans run one at a time. A job takes it once its half is
drained, no clear or empty of that half runs and its consumer is free, and only when both
jobs are ready in the same cycle does the older one go first. A job whose consumer is still
busy does not hold the engine. For example, at a gap start the fine job of the previous
frame may still wait for a late run of the fine estimator, and the peak job of the new gap
then takes the engine as soon as half 0 is drained. The clear engine is separate and can
run on one half while the other is scanned, never on a half that is being scanned. The
clear is followed from its start until ``clear_busy_i`` has risen and fallen, and that flag
covers the empty engine as well, so a scan never meets an empty of its own half. For
example, a marker that ends a frame out of its coarse phase at index ``T + C - 1`` starts
the next frame one shot before its gap, while half 0 is still being emptied, and the peak
scan then waits at the gap until the empty ends. An empty shares the banks' scan ports with
the scan, which goes first, so an estimation that is under way does not hold it back.

A fine job can still take the engine first at a gap start, when the estimator becomes free
before half 0 is drained. Its deadline is then already due (see `Processing deadline`_) and
its scan is stopped at once. A fine scan that is still running at the gap start is stopped
there as well. In both cases the stopped scan clears the rest of half 1 at close to port
speed (:doc:`accumulator`, Scan) before the peak scan starts, so the turnaround stays below
its limit of 16,384 cycles.

Deadlines
---------

The peak search of frame N must finish by the fine start of frame N. The fine estimation of
frame N must finish by the gap start of frame N+1. At a missed deadline the sequencer pulses
``peak_deadline_o`` or ``fine_deadline_o``, stops the scan with ``scan_cmd_o.stop`` if it is
still reading that consumer's half, counts the miss in ``deadline_misses`` and pulses
``evt_deadline_o``. The consumer then sends its remaining pixels with cause deadline. The
stopped scan keeps clearing its half, so the half is free once ``scan_busy_i`` falls.

A job can still be waiting for the scan engine when its deadline passes, for example when
lost markers skip the whole gap. The deadline then fires as soon as the consumer has started
and raised its busy flag, so every pixel still gets its record. A job whose consumer
finished on its own before that is not counted as a miss.

Processing deadline
~~~~~~~~~~~~~~~~~~~

The fine estimator holds each record until the result store takes it, so behind a stalled
interconnect a run of the estimator can last past its deadline. A run gets one deadline
pulse at most. Once it has had it, the fine tracker treats the run as exempt, as it treats a
sequence run, so a later deadline request is kept for the job behind the run and is neither
fired nor counted twice.

The run's processing deadline passes when the frames would otherwise have to wait for it:

* a deadline request is held while the run goes on, which means the next fine job is
  pending and its own deadline is due (or the tail deadline has come);
* the abort queue is full, so no frame can start.

From the cycle after either holds, and for as long as it holds while the run is busy, the
sequencer raises ``fine_late_o``. The estimator then marks the rest of the run's records
late, and the result store takes them at once and drops those it has no room for
(:doc:`result_store`, Waiting for the record queue). A run with no estimation left ends
within ``Cfg.Pixels + 2`` cycles, and the pending fine job then starts and gets its deadline
at once. The deadline records of a run cut by its own deadline are not late, so behind a slow
interconnect they wait and none is lost.

Lost markers
------------

``shot_i.lost`` marks the running frame degraded. A marker that starts a frame from idle does
not mark the frame degraded, and its lost shots count in ``SHOTS_LOST``. At the marker that
ends a frame, the lost shots are split by index: those before index ``T`` degrade the old
frame and those from index ``T`` on degrade the new one. ``degraded_frames`` counts each
degraded frame at its end.

A marker can skip more than one boundary. Skipping the gap starts the peak search late and
cuts it at once. A frame that ends straight out of its gap has no fine data, so its search
is cut and nothing is estimated. A frame that ends straight out of its coarse phase has no
search either, and half 0 is emptied before the next frame accepts events. If a marker lands
at or beyond index ``T + C``, it would fall outside the next frame's coarse phase. The old
grid is then given up, and the next frame starts at this marker with ``s0 = seq``.

Disable and tail
----------------

Clearing ``CTRL.ENABLE`` lets the running frame finish and starts no new one. At its end
marker the phase goes idle and the frame's half 1 is drained and scanned into the fine
estimator as usual. Markers may have stopped by then, so the tail deadline is a cycle count,
not a marker: ``(C + G) * 1,125`` cycles after the end marker (27,000 cycles in the example).
That is longer than the ``C`` shots an ordinary frame's estimation gets. The block is idle
once the estimation and its scan are done and both halves are free. Setting the enable bit
again starts frame N+1 at the next marker, even while the tail estimation still runs, and
this frame's gap start is then also a deadline for it.

Only the first frame after reset, after enable or after an abort has no fine data before
it, so no estimation runs during its coarse phase.

Abort
-----

A frame is aborted by a marker with ``shot_i.jump`` set (a backward jump, or a forward jump
beyond the sequence limit), or by ``MARKER_TIMEOUT`` cycles without a marker while a frame
runs (0 disables the timeout). The phase goes idle at once, so events are rejected,
and ``evt_frame_abort_o`` or ``evt_marker_timeout_o`` pulses.

The silence count runs while a frame runs and the timeout is on, and every marker sets it
back to 0. The frame is aborted when the count reaches or passes ``MARKER_TIMEOUT``, also
after a write that lowers the limit below the count. For example, a limit of 9,000 lowered
to 1,900 when the last marker is 2,631 cycles old aborts the frame in the cycle after the
write takes effect. While the limit is 0 the count is held at 0, so a timeout turned on from
0 counts from the write. Events presented from ``MARKER_TIMEOUT`` + 1 cycles after the last
good marker are rejected. After a write that lowers the limit below the count, events are
rejected from the cycle before the write's access phase on.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Aborted in
     - Recovery
   * - coarse
     - Half 0 is drained and cleared.
   * - gap or fine
     - A search still waiting for the scan is dropped. Half 0 is drained and cleared, unless
       the search's scan has already read all of it, which leaves it zero. A running search
       gets its deadline. If its scan is still reading half 0, the scan is stopped and half
       0 is cleared once the scan has wound down. No miss is counted.
   * - fine
     - In addition, half 1 is drained and cleared.

A clear after the power-up clear empties its half as described under `Halves and drain`_.
On an idle port a half that an abort in the coarse phase leaves is free again at most 2,600
cycles after the drain (2,571 measured, :doc:`accumulator`, Empty engine). Beside a running
scan the empty takes longer. The next frame starts at the first marker after all
these clears have finished, if the block is enabled. An estimation of the previous frame that is already under way continues.
Its deadline is the gap start of the next frame. If none follows, it ends on its own. A
marker that arrives while no frame runs has its ``jump`` flag ignored and can start a frame.

Records of an aborted frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every pixel of an aborted frame gets one record with cause sequence. In the cycle after the
abort the sequencer puts the frame's number, timestamp, degraded flag and stale mark into a
four-entry abort queue (``bmb_seq_abort_queue``). When the fine estimator is free and no
scan of half 1 runs, the oldest entry is handed to it with ``fine_start_o`` and
``fine_frame_o.aborted`` set, and no scan is started. The estimator can finish a run whose
pixels it has given up while the scan still delivers their words, and it drops those words
only until its next start. Starting the sequence records earlier would stall that scan. The
estimator then sends one record per pixel in pixel order, with both returns zero,
saturation clear and the queued frame's fields, without reading a scan word. These runs
take no deadline and count no miss, and the tail deadline does not cut them. Their records
wait for the result store like any other, until the run's processing deadline (`Processing
deadline`_) marks them late.

The queue keeps the order in which frames ended or were aborted. An estimation that is
running or still waiting for the scan engine when a frame is aborted sends its records
first. The queue counts how many of its entries are older than the pending fine job, and
that job starts only once they have gone. For example, when frame 6 ends and frame 7 is
aborted in its coarse phase while frame 6 is still being estimated, the records of frame 6
come first and then the 128 sequence records of frame 7.

A frame starts only while the queue has a free entry, so an abort always finds room. The
queue can only fill when four frames in a row are aborted while one long estimation runs.
The next frame then waits for the first queued frame to be sent. Two aborts close together,
a marker timeout and an abort after ``CTRL.ENABLE`` was cleared are queued in the same way,
and ``STATUS.IDLE`` stays low until the queue is empty.

Timestamp and wrap sweep
------------------------

``timestamp_o`` is a 16-bit counter, 0 after reset, that advances once every
``TS_PRESCALE + 1`` cycles and wraps. A frame's timestamp is the counter value in the cycle
of the frame's first marker.

``ts_sweep_o`` is high for one cycle whenever the timestamp has just advanced onto a
multiple of 32,768 (to 0 or to 32,768), in the first cycle that ``timestamp_o`` shows the
new value. In that cycle the sequencer marks stale every frame timestamp it holds whose age
``(timestamp - frame timestamp) mod 2^16`` is 16,384 ticks or more: the running frame, the
frame that has ended and waits for its estimation, and every entry of the abort queue. The
mark is passed on in ``fine_frame_o.stale`` and never goes away. A copy made in the sweep
cycle already carries the mark, so a frame handed to the fine estimator in that cycle
cannot miss it. Between two sweeps a held timestamp ages by at most 32,768 ticks, so a
frame that reaches an age of 16,384 is marked before its age can wrap.

Watchdogs
---------

The sequencer runs one watchdog per engine, in the engine's tracker (``bmb_seq_tracker``).
While the engine's busy flag is high, it counts the cycles since the engine's last progress
pulse (``peak_progress_i``, ``fine_progress_i``). When the count reaches
``ctrl_i.watchdog_cycles``, the tracker pulses ``peak_watchdog_o`` or ``fine_watchdog_o``,
the expiry is counted in ``watchdogs`` and ``evt_watchdog_o`` pulses, and the count starts
again from zero. A limit of 0 turns both watchdogs off. The engines' handling of the pulse
is described in :doc:`peak` and :doc:`fine`.

Power-up
--------

After reset the sequencer drains both halves for four cycles and then starts the clear
engine on both (``clear_cmd_o.halves = 2'b11``). ``cleared`` is set when that clear ends.
No frame starts before that, and the phase stays idle with ``accept`` low.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - ``phase``
     - Phase of the running frame, idle when none runs
   * - ``idle``
     - No frame, tail, job, queued abort, scan, clear, peak search or estimation, both
       halves free and the power-up clear done
   * - ``cleared``
     - The power-up clear has finished
   * - ``frame``
     - Number of the running frame, or of the last one
   * - ``timestamp``
     - Current timestamp
   * - ``frames``
     - Frames started since reset (32 bits, wraps), aborted frames included
   * - ``degraded_frames``
     - Frames that ended degraded, aborted frames not included (32 bits, wraps)
   * - ``turnaround``
     - Cycles from the last completed gap-start marker until its peak search went idle,
       including searches cut by their deadline
   * - ``deadline_misses``
     - Peak search and fine estimation deadlines missed (32 bits, wraps)
   * - ``watchdogs``
     - Watchdog expiries of both engines (32 bits, wraps)

Neighbour rules
---------------

The sequencer relies on these rules, and its assertions check them in simulation:

* ``scan_busy_i``, ``clear_busy_i``, ``peak_busy_i`` and ``fine_busy_i`` rise in the cycle
  after their start pulse and stay high until the work is done;
* a scan stopped by ``scan_cmd_o.stop`` keeps clearing its half, and ``scan_busy_i`` falls
  only when the whole half is zero;
* ``clear_busy_i`` falls only when every half named in ``clear_cmd_o.halves`` is zero.

The sequencer itself never starts a scan or a clear while the engine is busy, never starts
the peak search and the fine estimator in the same cycle, never clears a half that is
being scanned and never scans a half that is being cleared or emptied.

Structure
---------

``bmb_seq`` connects its submodules and keeps what lies between them: the start rule of a
frame, the tail deadline, the scan stop at a missed deadline, the ``idle`` status and the
registers that drive every command and event output. The rest is in the submodules.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``bmb_seq_timestamp``
     - Prescaler, timestamp and sweep pulse
   * - ``bmb_seq_frame``
     - Frame state, marker timeout and the marker decision, registered for the next cycle,
       with the ended frame held for its estimation
   * - ``bmb_seq_bounds``
     - Frozen frame bounds and the index and phase of a marker, inside ``bmb_seq_frame``
   * - ``bmb_seq_jobs``
     - The job of each half and the launch of the peak search, the fine estimator, the
       sequence records and the clear engine
   * - ``bmb_seq_halves``
     - Drain counters of both halves and the scan and clear trackers
   * - ``bmb_seq_tracker``
     - One per engine: the run from start to busy falling, the deadline request and the
       watchdog
   * - ``bmb_seq_abort_queue``
     - Aborted frames waiting for their sequence records
   * - ``bmb_seq_stats``
     - Turnaround and the status counters

Limitations
-----------

If half 0 still has a clear waiting at a gap start, or half 1 still has an unstarted job at
a frame end, that frame gets no peak search or no estimation. This needs a clear or a scan
that outlasts a whole phase and is not expected with the specified phase lengths.
