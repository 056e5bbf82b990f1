Fine estimator
==============

The fine estimator (``bmb_fine``) turns each pixel's two fine windows into a
record with up to two returns. It reads half 1 of the accumulator through the
scan, one pixel after the other, while the next frame's coarse phase runs. For
every window it removes the background, looks for one or two peaks, takes the
centroid of each peak and converts the corrected time into a range in
millimeters. The two strongest returns of the pixel go into its record.

Everything below is exact integer arithmetic unless it says otherwise. Shifts
are arithmetic shifts of non-negative values, so ``>>`` is a floor division by
a power of two.

Inputs
------

For each pixel the estimator uses these values.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Source
     - Format
   * - ``A``
     - context table, ``ambient`` of ``ctx_i`` written by the peak search
     - unsigned, 24 bits, Q.8 counts per coarse bin
   * - ``cause_ctx``, ``sat_ctx``
     - context table, ``cause`` and ``saturated`` of ``ctx_i``
     - ``cause_e``, 1 bit
   * - ``valid[k]``, ``base[k]``
     - window table through ``win_pixel_o`` and ``win_i``, window ``k`` of 0 and 1
     - 1 bit, 14 bits in ticks
   * - ``f[k][i]``
     - fine counts of window ``k``, bin ``i`` of 0 to ``M - 1``
     - unsigned, ``CounterBits``
   * - ``K``
     - ``ctrl_i.fine_k``
     - unsigned Q4.4, 8 bits raw
   * - ``S``
     - ``ctrl_i.fine_scale``
     - unsigned Q0.16, 16 bits raw
   * - ``H``
     - ``ctrl_i.fine_span``, centroid half-span in bins
     - 1 to 8
   * - ``offset``
     - ``ctrl_i.offset[pixel]``
     - signed Q8.8 ticks, 16 bits
   * - ``walk[j]``
     - ``ctrl_i.walk[j]``, ``j`` of 0 to 63
     - signed Q8.8 ticks, 16 bits

``M`` is the build's ``FineBins`` and ``T`` its ``FineBinTicks``, the width of a
fine bin in ticks. A ``fine_span`` of 0 is used as 1 and a value above 8 as 8.

The scan delivers ``2 * M / 4`` words per pixel. Word ``w`` belongs to window
``k = w / (M / 4)``, and its counter ``c`` holds bin
``i = 4 * (w mod (M / 4)) + c`` of that window. Only the low ``CounterBits``
bits of each counter field are used. The context table holds ``A``, the cause,
the saturation flag, the window valid bits and the tag of every pixel in flip-flops. It is
written whenever ``ctx_valid_i`` is asserted and is cleared by reset.

Window geometry
---------------

A fine window spans two coarse bins and is centred on the coarse bin that the
peak search chose (:doc:`peak`, Window bases). The window holds ``M`` bins of
``T`` ticks each, and ``M * T`` is twice the coarse bin width in every build:

.. list-table::
   :header-rows: 1

   * - Build
     - Coarse bin
     - ``M``
     - ``T``
     - Window
   * - default, wide
     - 64 ticks
     - 128
     - 1 tick
     - 128 ticks
   * - small
     - 128 ticks
     - 64
     - 4 ticks
     - 256 ticks

Fine bin ``i`` of window ``k`` holds the events at ticks ``base[k] + T * i`` to
``base[k] + T * i + T - 1`` (:doc:`ingress`, Bin and word mapping). A tick
``n`` stands for the time from ``n`` to ``n + 1`` ticks, so the bin's centre is
at ``base[k] + T * i + T / 2`` ticks. In the small build, for example, bin 10
of a window at base 4032 holds ticks 4072 to 4075 and stands for 4074.0 ticks.

The peak rules, the centroid half-span ``H`` and the centroid itself count
bins, so in the small build ``H = 2`` reaches 8 ticks to either side of the
peak. Only the position below converts bins to ticks.

Algorithm
---------

Background
~~~~~~~~~~

The background per fine bin is ``b = (A * S) >> 16`` in Q.8 counts. It is the
same for both windows of the pixel. The host sets ``S`` to the fine shots times
the fine bin width over the coarse shots times the coarse bin width. With the
default 1,200 fine and 400 coarse shots that is 3,072 (3/64) in the default and
wide builds and 6,144 (3/32) in the small build, whose fine bins are four ticks
wide.

Net counts and significance
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a valid window the net count of bin ``i`` in Q.8 is

``n[i] = max(256 * f[i] - b, 0)``.

Bin ``i`` is significant when ``D = 256 * f[i] - b`` is positive and
``D * D > K * K * b``. With ``K`` read as ``K / 16`` this is the Poisson test
``f - bg > k * sqrt(bg)`` on counts, scaled by 256 on both sides, so the
integer form needs no square root.

Peaks of a window
~~~~~~~~~~~~~~~~~

The first peak ``p1`` is the bin with the largest ``f``, the lowest index on
ties. If ``p1`` is not significant the window yields no return and the second
peak is not searched.

The second peak ``p2`` is the bin with the largest ``f`` (lowest index on
ties) among the bins that satisfy all of these:

* ``|i - p1| > H``,
* ``f[i] >= f[i - 1]`` and ``f[i] >= f[i + 1]``, where a neighbour outside the
  window always passes,
* bin ``i`` is significant.

The window then yields:

* no ``p2``: one return at ``p1``, not merged,
* ``|p2 - p1| <= 2 * H``: one return at ``p1``, flagged merged,
* ``|p2 - p1| > 2 * H``: two returns, at ``p1`` and at ``p2``, neither merged.

Centroid
~~~~~~~~

A return at bin ``p`` uses the bins ``lo = max(p - H, 0)`` to
``hi = min(p + H, M - 1)``.

* ``Ssum = sum of n[i]`` for ``i`` from ``lo`` to ``hi`` (Q.8 counts)
* ``Msum = sum of (i - lo) * n[i]`` over the same bins
* ``q = floor(Msum * 256 / Ssum)``, the centroid in Q.8 bins above ``lo``

``Ssum`` is positive because ``p`` is significant. The position in Q.8 ticks is

``t = 256 * base[k] + 256 * T * lo + T * q + 128 * T``.

The last term moves the result from the start of a bin to its centre, half a
tick in the default build and two ticks in the small build. ``T`` is a power
of two, so the products are shifts. The centroid keeps its eight fraction bits
of a bin, which is 1/64 tick (0.29 mm) in the small build, well inside the
2 mm accuracy target of 0.107 tick. In the default and wide builds ``T = 1``,
so ``t = 256 * base[k] + 256 * lo + q + 128`` there.

Intensity and walk correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The intensity is ``I = min(Ssum >> 8, 8191)``. The log index of a
non-negative integer is ``L(0) = 0`` and otherwise ``L(x) = 4 * e + m``, where
``e`` is the position of the leading one of ``x`` and ``m`` the two bits just
below it, with zeros shifted in when ``e < 2``. So ``L(1) = 0``,
``L(2) = 4``, ``L(3) = 6``, ``L(5) = 9`` and ``L(8191) = 51``. In closed form
``m = ((4 * x) >> e) mod 4``.

The walk index is ``j = min(L(I), 63)`` and the corrected time in signed Q.8
ticks is

``tc = t + walk[j] + offset``.

Range
~~~~~

``range_mm = min((max(tc, 0) * 1227950 + 2^23) >> 24, 2^19 - 1)``

The constant 1227950 is 18.73702863 mm per tick (the speed of light times
125 ps over two) in Q16. The sum with ``2^23`` rounds half up.

Confidence
~~~~~~~~~~

The background under the peak in counts is
``B = (b * (hi - lo + 1)) >> 8``, and the confidence is

``confidence = min(max(2 * L(I) - L(I + B), 0), 63)``.

Because ``L`` counts quarter octaves, this is about ``8 * log2(I / sqrt(I + B))``,
the signal over its shot noise in eighths of an octave.

Returns of a pixel
~~~~~~~~~~~~~~~~~~

The returns of both windows are sorted by ``Ssum``, largest first. Equal
``Ssum`` puts window 0 first and then the lower peak bin. ``ret[0]`` and
``ret[1]`` of the record are the first two. A missing return is all zero,
including ``valid``. Each present return has ``valid = 1``, ``merged`` as
above, ``range_mm``, ``intensity = I`` and ``confidence``.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``cause``
     - ``cause_ctx`` if it is not ``CauseNone``, else ``CauseEcc`` if any fine
       word of the pixel had ``error`` set, else ``CauseNone``
   * - ``saturated``
     - ``sat_ctx``, or any of the pixel's ``2 * M`` counts equal to
       ``2^CounterBits - 1`` (both windows, valid or not)
   * - ``degraded``
     - ``frame_i.degraded``
   * - ``pixel``
     - the pixel index
   * - ``frame``, ``timestamp``
     - ``frame_i.frame``, ``frame_i.timestamp``

``frame_i`` is latched at ``start_i``. When the cause is not ``CauseNone``
both returns are zero. A pixel with no valid window gets a record with cause
``CauseNone`` (unless the context or an ECC error sets one) and no returns.

Worked example
~~~~~~~~~~~~~~

Take the default build, ``K = 64`` (4.0), ``S = 4096`` (1/16), ``H = 2``,
``A = 8192`` (32 counts per coarse bin) and window 0 valid with
``base[0] = 1000``. Window 1 is not valid. Every bin of window 0 holds 2
counts except bins 40 to 44, which hold 5, 20, 40, 30 and 6. The walk entry
25 is -128 (half a tick), the pixel's offset is 256 (one tick) and the other walk
entries are 0.

* ``b = (8192 * 4096) >> 16 = 512``, two counts per bin.
* ``p1 = 42``. ``D = 10240 - 512 = 9728`` and
  ``D^2 = 94633984 > 64 * 64 * 512 = 2097152``, so it is significant.
* Bins 40 to 44 are within ``H`` or fail the local-maximum test, and the
  background bins have ``D = 0``, so there is no ``p2``.
* ``lo = 40``, ``hi = 44``, ``n = 768, 4608, 9728, 7168, 1024``.
  ``Ssum = 23296`` and ``Msum = 4608 + 19456 + 21504 + 4096 = 49664``.
* ``q = floor(49664 * 256 / 23296) = 545``, so
  ``t = 256000 + 10240 + 545 + 128 = 266913``.
* ``I = 91``, ``e = 6``, ``m = 1``, ``L(I) = 25``, so ``j = 25`` and
  ``tc = 266913 - 128 + 256 = 267041``.
* ``range_mm = (267041 * 1227950 + 8388608) >> 24 = 19545``.
* ``B = (512 * 5) >> 8 = 10``, ``L(101) = 26``, confidence
  ``= 2 * 25 - 26 = 24``.

The record has ``ret[0] = {valid 1, merged 0, range_mm 19545, intensity 91,
confidence 24}``, ``ret[1]`` zero and cause ``CauseNone``.

Operation
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``ctx_valid_i``, ``ctx_i``
     - in
     - context entry of ``ctx_i.pixel`` from the peak search
   * - ``win_pixel_o``, ``win_i``
     - out, in
     - combinational read of the ingress window table
   * - ``start_i``, ``frame_i``
     - in
     - start estimation of a frame, ``frame_i`` valid with the pulse
   * - ``deadline_i``
     - in
     - pulse, stop the frame
   * - ``late_i``
     - in
     - the run's processing deadline has passed, mark its records late
   * - ``watchdog_i``
     - in
     - pulse, give up the pixel in progress
   * - ``busy_o``
     - out
     - from ``start_i`` until the last record has been accepted
   * - ``progress_o``
     - out
     - a scan word is taken or a record is accepted in this cycle
   * - ``timestamp_i``, ``ts_sweep_i``
     - in
     - block timestamp and the wrap sweep pulse
   * - ``ctx_rd_pixel_i``, ``ctx_rd_o``
     - in, out
     - context window: the entry of a pixel, one cycle after the pixel is presented
   * - ``scan_valid_i``, ``scan_i``, ``scan_ready_o``
     - in, in, out
     - fine words of half 1 in pixel order
   * - ``res_valid_o``, ``res_o``, ``res_ready_i``
     - out, out, in
     - one record body per pixel, in pixel order, with the frame's stale mark and late flag

After ``start_i`` the scan delivers every word of half 1 in pixel order and
the estimator sends one record for every pixel of the build, pixel 0 first.
``start_i`` must not be asserted while ``busy_o`` is high. ``deadline_i``
while busy drops the words still arriving (``scan_ready_o`` stays high) and
sends a record with cause ``CauseDeadline`` for every pixel whose record has
not yet been offered on ``res_valid_o``. These records have no returns,
``saturated = 0`` and the frame's ``degraded``. A record already offered is
held until it is accepted, as the handshake requires. ``deadline_i`` while not
busy is ignored.

Record output
~~~~~~~~~~~~~

Records leave through a one-entry output register. A loaded record stays on
``res_o`` with ``res_valid_o`` high until ``res_ready_i``, and the next pixel's
record is loaded in the cycle it is accepted, so the estimator can send one
record per cycle. The result store lowers ``res_ready_i`` while its record queue
is full (:doc:`result_store`, Record path), and the estimator then simply waits.
The engine finishes the pixel in progress and the scan fills the second buffer,
and after that the scan waits too.

``res_o.late`` is 0 from ``start_i`` until the first cycle in which
``late_i`` is high while busy, and 1 from the cycle after it until the next
``start_i``. A record held in the output register at that point is therefore
offered as late from the next cycle. The sequencer raises ``late_i`` when the
frames would otherwise wait for this run (:doc:`sequencer`, Processing
deadline). The result store takes every late record at once and drops it when
it has no room. A run that has had its deadline, or an aborted frame, then
sends its remaining records at one per cycle and is idle at most
``Cfg.Pixels + 2`` cycles after ``late_i``, which the top level asserts. Only
``res_o.stale`` and ``res_o.late`` can change while a record is held, and both
can only rise.

There is one record source into the result store, this output register, so
no arbitration is needed. Sequence records of aborted frames leave through the
same register.

Aborted frames
~~~~~~~~~~~~~~

A start with ``frame_i.aborted`` set begins a frame that was aborted before it could be
estimated. The estimator reads no scan word (``scan_ready_o`` stays low) and sends one
record per pixel in pixel order with cause ``CauseSequence``, no returns,
``saturated = 0`` and the frame's number, timestamp and ``degraded``. They leave at one per
cycle whenever the result store takes them. ``deadline_i`` and ``watchdog_i`` have no effect
on such a frame, while ``late_i`` marks its remaining records late as in any other run.

Watchdog
~~~~~~~~

``watchdog_i`` gives up the pixel in progress, which is the lowest pixel whose record has
not yet been loaded into the output register. The engine is stopped at once. The pixel's
record gets cause ``CauseWatchdog``, no returns and ``saturated = 0``, and it is loaded as
soon as the output register is free. Every word of the pixel that has not yet arrived is
taken and dropped when it comes, even while the scan is still on an earlier pixel or after
the last record has left. If its buffer is already full, the buffer is released. The record
waits while words of that pixel are still being written into its buffer, so that the
buffer is never left marked full. With a word in every cycle that lasts until the pixel's
last word, and the buffer is then released. Estimation then goes on with the next pixel,
and every pixel still gets exactly one record.

A pulse that comes while a given-up pixel's record is still waiting is merged with it. A
pulse in the cycle in which the given-up record is loaded applies to the next pixel, and a
pulse in the cycle in which an estimated record is loaded gives up the pixel after it. A
pulse while idle, after a deadline, in an aborted frame or when every record has been
loaded is ignored. Note that a pixel that waits only because the result store is slow to
accept is given up as well, because records that leave count as progress and nothing
else does. Behind a stalled interconnect a ``WATCHDOG`` limit below the stall therefore
turns estimated pixels into watchdog records. The longest busy stretch without progress in ``make test-fine`` was 550 cycles
(``fine-random-default``), so a ``WATCHDOG`` limit below that gives up pixels that would have
been estimated.

Stale marks
~~~~~~~~~~~

The estimator keeps its own copy of ``frame_i``. On ``ts_sweep_i`` it marks the copy stale
when ``(timestamp_i - timestamp) mod 2^16`` is 16,384 or more, and a mark never goes away
until the next start. A frame that arrives with the sweep pulse is checked at ``start_i``.
``res_o.stale`` is the mark of the frame and already shows a mark set in the current cycle,
so a record accepted in the sweep cycle carries it. The record body stays unchanged while
it is held, and only ``stale`` can rise.

Context window
~~~~~~~~~~~~~~

The context table holds, for every pixel, the ambient, cause, saturation flag, window valid
bits and tag of the entry from the pixel's last peak search. ``ctx_rd_o`` returns the entry
of ``ctx_rd_pixel_i`` from a register, one cycle after the pixel is presented. Its
``pixel`` field echoes the request, and the bases read as zero because they are kept in
the ingress window table. A pixel at or above the build's pixel count reads as zero.

Microarchitecture
-----------------

Two pixel buffers of ``2 * M`` counts each sit behind ``bmb_sram_sp`` (one word
of four counts per scan word, 3,072 bits each in the default build and 3,584 in
the wide build, so both map to flip-flops). The scan fills one while
the engine works on the other, so during a frame ``scan_ready_o`` is low only
while both are full. Outside a frame it is low, except after a deadline or a
run that ended before the words of its given-up pixels arrived, when words are
taken and dropped until the next ``start_i``. During the fill we keep each window's arg-max, the saturation flag and
the error flag, so the engine starts with ``p1`` known.

The engine is a sequencer over a small datapath. It first computes ``b``,
``K * K * b`` and the smallest significant count ``fsig`` with one shared
multiplier (24 by 24 bits, two pipeline stages of 12-bit partial products).
Significance is monotonic in ``f``, so ``fsig`` follows from a bitwise search
of ``CounterBits`` steps, and afterwards a bin is significant exactly when
``f >= fsig``. The ``p2`` pass then reads one bin a cycle with its two
neighbours in a shift register. Each return accumulates ``Ssum`` and ``Msum``
from ``hi`` down to ``lo``, where ``Msum`` is the sum of the running partial
sums, so no multiplier is needed there. One ``bmb_divider`` computes ``q``,
and the shared multiplier computes the range and ``B``. Each finished return
is inserted into a sorted list of two. The record leaves through a one-entry
output register.

A pixel takes about 300 to 700 cycles, depending on its valid windows and
returns. In ``fine-random-default`` (``make test-fine``) the longest frame of
128 pixels took 37,252 cycles against the budget of about 450,000, and the
scan waited at most 485 cycles for a free buffer.

Testbench files
---------------

The unit testbench ``tb_fine`` and the double-precision model share two text
files. All numbers are decimal integers separated by single spaces, one record
or pixel per line.

Case file
~~~~~~~~~

``dv/unit/fine/gen_cases.py`` writes it. The first line holds the global
parameters:

``counter_bits fine_bins fine_k fine_scale fine_span walk[0] ... walk[63]
fine_bin_ticks``

``fine_bin_ticks`` is ``T`` of the build. The top-level testbench writes the
same line, with a leading ``P``, into its case file.

Every further line is one pixel:

``pixel ambient_q8 cause saturated win_valid0 win_valid1 base0 base1 offset
f[0][0] ... f[0][M-1] f[1][0] ... f[1][M-1]``

``cause`` is the numeric ``cause_e`` of the context, ``offset`` and the walk
entries are signed Q8.8. Lines come in frames of ``Pixels`` lines, pixel 0 to
``Pixels - 1``, so the file holds a whole number of frames. Line ``n``
(counting pixel lines from 0) belongs to frame ``n / Pixels``.

Record file
~~~~~~~~~~~

``tb_fine`` writes one line per record in the order they leave:

``pixel frame timestamp degraded saturated cause valid0 merged0 range0
intensity0 confidence0 valid1 merged1 range1 intensity1 confidence1``

The testbench drives frame ``n`` with ``frame = n mod 4096``,
``timestamp = (n * 40503) mod 65536`` and ``degraded = 1`` when ``n mod 5``
is 3.

Model interface
~~~~~~~~~~~~~~~

``dv/model/bmb_fine_model.py`` provides ``estimate_pixel(params,
pixel_line)``. ``params`` is a dictionary with the keys ``counter_bits``,
``fine_bins``, ``fine_bin_ticks``, ``fine_k``, ``fine_scale``, ``fine_span`` and
``walk`` (a list of 64 integers). ``pixel_line`` is the list of integers of one pixel line. The
function returns the pixel's returns in record order, at most two, as
dictionaries:

.. list-table::
   :header-rows: 1

   * - Key
     - Value
   * - ``merged``
     - bool
   * - ``range_mm``
     - float, before rounding, clamped to 0 and ``2^19 - 1``
   * - ``intensity``
     - float, ``Ssum`` in counts clamped to 8191, not floored
   * - ``confidence``
     - int, from ``L`` of the floored ``I`` and ``B``
   * - ``signal``
     - float, ``Ssum`` in counts (the sort key)

The model uses the real background ``A * S / 2^24`` counts per bin, the
significance test with it, the true centroid ``Msum / Ssum`` converted to ticks
as under Centroid, and 18.73702863 mm per tick. The peak rules, the walk index (from the floored
``I``) and the confidence (from the floored ``I`` and ``B``) follow the
integer rules above. A pixel whose context cause is not ``CauseNone`` has no
returns. The model does not see ECC errors or deadlines, which are not in the
case file.

Comparison
~~~~~~~~~~

``dv/unit/fine/compare.py`` checks each record against the model. The
pixel, frame, timestamp, degraded, cause and saturated fields are checked
exactly, with the expected cause and saturation taken from the case line and
the rules under Status. The returns are compared field by field: ``valid``,
``merged`` and ``confidence`` exactly, ``intensity`` within 1 and
``range_mm`` within 2 mm.

The estimator floors the background to 1/256 count, so a pixel near a
decision boundary of the model (significance, peak order, a floor or the walk
index) may fall the other way. For such a pixel compare.py runs the model
again with ``ambient_q8`` moved by ``ceil(65536 / S)`` down and up, which
moves the background by at least one step. The record passes when it matches
one of the three model results in every field, the range within 2 mm
included. The confidence can also differ where the estimator's ``Ssum`` or
``B`` is an exact integer that the model's real values only approach, so a
confidence that differs is accepted when it equals the clamped
``2 * L(I) - L(I + B)`` for some ``I`` and ``B`` floored from the model's
``signal`` and background moved by up to ``(2H + 1) / 256`` count, and that
set holds more than one value. The script prints the number
of compared returns, the number of pixels and confidences passed by these two
rules, the worst range error and a final PASS or FAIL line, and exits nonzero
on a failure or when the model cannot be loaded.

The moved ambient is there to let a decision fall the other way, and we make
sure it cannot hide a range error. A pixel's decisions agree with the unmoved
model when its returns match in every field but the range (a confidence taken
at a floor counts as a match) and each return's walk index, ``L`` of the
record's intensity, equals the model's. For every such pixel compare.py takes
the range error against the unmoved model, also when the pixel then passes
only with the moved ambient, and it fails when that error is above 2 mm. It
prints the number of pixels and returns that pass only with the moved ambient
and their worst range error against the moved model, and the number of pixels
whose decisions agree with the unmoved model and their worst range error
against it.

In ``fine-random-default`` (``make test-fine``) the figures are:

.. list-table::
   :header-rows: 1

   * - Pixels
     - Count
     - Worst range error
     - Target
   * - decisions as the unmoved model
     - 9,974
     - 0.573 mm against the unmoved model
     - 2 mm
   * - passed only with the moved ambient
     - 33, with 64 returns
     - 0.524 mm against the moved model
     - 2 mm

The other 105 pixels carry a context cause and have no returns to compare.
Each of the 33 pixels passed only with the moved ambient differs from the
unmoved model in a decision, six of them in the walk index alone, which puts
their range 17 to 46 mm away from the unmoved model's.

Tests
~~~~~

``make test-fine`` builds ``tb_fine`` for the default, small and wide builds
and runs these cases, each checked by compare.py:

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - Case
   * - ``fine-random-default``
     - default
     - 10,112 random single-target pixels (10,000 rounded up to whole frames)
   * - ``fine-random-small``, ``fine-random-wide``
     - small, wide
     - 1,024 random single-target pixels
   * - ``fine-directed-*``
     - all three
     - one frame of corner cases, pixel 3 with an ECC error flag on word 5
   * - ``fine-deadline``
     - default
     - the directed frame with ``deadline_i`` after 40 records
   * - ``fine-abort``
     - default
     - an aborted frame, then the directed frame
   * - ``fine-watchdog``
     - default
     - two frames of random pixels, ``watchdog_i`` after 20 and 21 records of the first
   * - ``fine-burst``
     - default
     - two frames of random pixels, watchdog bursts and give-ups on a multiplier result in
       the first
   * - ``fine-sweep``
     - default
     - three frames of random pixels, sweeps at ages 16,383 and 16,384 in the second

Every case also reads the context window of every pixel after the context is loaded and
compares it with the loaded entry. Every case checks ``res_o.late`` of every accepted record, which
must be 1 exactly when the record is accepted after the edge that took ``late_i``.
``fine-deadline`` pulses ``late_i`` 20 records after the deadline and ``fine-abort`` half
way through the aborted frame. In ``fine-abort`` the testbench itself checks the 128
sequence records against the rules under Aborted frames and checks that ``scan_ready_o``
stays low. In ``fine-watchdog`` it checks that each watchdog record belongs to the pixel
whose record was next when the pulse came, and compare.py checks that there are exactly two
such records with no returns and that every other record matches the model. The first
pulse gives up a pixel with a full buffer and the second one whose words are still
arriving, and the testbench prints how many took each way.

``fine-burst`` gives up pixels in bursts after 10 and 124 records. Each pulse waits until
the record of the pixel given up before it is loaded, and a burst stops after three pulses
that came while the scan was still on an earlier pixel, or at the last pixel, so the second
burst ends the frame before the scan does. It also pulses three times, after 30, 50 and 70
records, in a cycle in which a product leaves the multiplier while the next pixel's buffer
is full, a moment that the testbench takes from the design's state. From the record
register's port the testbench works out the pixel that each pulse gives up, by the rules
under Watchdog, and writes these case lines to a file. compare.py checks that exactly those
records have cause ``CauseWatchdog`` and no returns and that every other record matches the
model. The run fails when no burst had two such pulses or a multiplier pulse found no
moment. In
``fine-sweep`` the testbench checks ``res_o.stale`` of every record against its own mark,
set by a sweep at an age of 16,384 or more. It also prints the longest busy stretch without
a progress pulse.

The pixels of the directed frame are: 0, two targets in one coarse bin closer
than ``2H`` (one merged return); 1, two targets in one coarse bin farther
than ``2H`` (two returns); 2, a saturated bin; 3, the ECC pixel; 4, no valid
window; 5 and 6, targets at the first and last bin of a window; 7, a context
cause of ``CauseSequence``; 8, one target in each window. The rest are random
single targets. compare.py checks the merged flag of pixel 0, the two returns
of pixel 1, the saturation of pixel 2 and the records of pixels 3 and 4 in
addition to the model.

The random pixels carry a Gaussian or a laser-shaped pulse (fast rise,
exponential tail) of 40 to 4,000 photons at a uniformly random position in
one window, Poisson background from an ambient of 0.5 to 1,500 counts per
coarse bin, walk entries within 2 ticks and offsets within 4 ticks. The
second window is valid and holds background only in 60 % of the pixels. One
pixel in a hundred carries a context cause and one in a hundred has no valid
window. The testbench inserts random gaps in the scan (20 % of cycles) and
drops ``res_ready_i`` in 30 % of cycles. It fails when a frame takes longer
than 450,000 cycles (scaled by the pixel count) or its cycle watchdog of
2,000,000 cycles expires.
