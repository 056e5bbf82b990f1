Coarse peak search
==================

The coarse peak search (``bmb_peak``) reads every pixel's coarse histogram once per frame,
during the gap, and decides where that pixel's two fine windows go in the fine phase. It
estimates the ambient level from the histogram total, runs a four-tap matched filter over the
bins, keeps the two strongest local maxima of the filter output and tests each against a
Poisson threshold of the filtered ambient plus k standard deviations. Every pixel gets one
context entry, which the ingress window table and the fine estimator both take.

All arithmetic is exact integer arithmetic, so the result of a pixel is fully determined by its
counts, the registers sampled at the start of the frame and the build. The rules below are the
reference for the testbench model.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset.
   * - ``ctrl_i``
     - in
     - Register struct. Only ``taps`` and ``peak_k`` are used, sampled at ``start_i``.
   * - ``start_i``
     - in
     - One-cycle pulse that starts the search of a frame.
   * - ``tag_i``
     - in
     - Frame tag, valid with ``start_i``.
   * - ``deadline_i``
     - in
     - One-cycle pulse that ends the search early.
   * - ``watchdog_i``
     - in
     - One-cycle pulse from the sequencer's watchdog that gives up the pixel in progress.
   * - ``busy_o``
     - out
     - High while a frame is being searched.
   * - ``progress_o``
     - out
     - High in every cycle in which a scan word is taken or a context entry is written.
   * - ``scan_valid_i``, ``scan_i``, ``scan_ready_o``
     - in, in, out
     - Coarse words of half 0 from the accumulator scan (``scan_word_t``).
   * - ``ctx_valid_o``, ``ctx_o``
     - out
     - One context entry per pixel (``ctx_t``), valid for one cycle. There is no ready.

Notation
--------

The build gives ``N = Cfg.CoarseBins`` (a power of two, ``n = log2(N)``, at most 256),
``M = Cfg.FineBins``, ``Wf = Cfg.FineBinTicks``, ``CB = Cfg.CounterBits`` and
``P = Cfg.Pixels``. A pixel arrives as
``W = N/4`` scan words. Bin ``4w+c`` of the pixel is ``count[c]`` of word ``w``, so ``h[i]``
for ``i = 0 .. N-1`` are the pixel's counts (only the low ``CB`` bits of each count field are
used). The full range is ``R = 16384`` ticks.

The registers are sampled at ``start_i`` and hold for the whole frame:

* ``t[j] = ctrl_i.taps[j]`` for ``j = 0 .. 3``, 8-bit unsigned.
* ``K = ctrl_i.peak_k``, the raw 8-bit value of k in Q4.4 (k = K/16).

Per frame ``S1 = t[0] + t[1] + t[2] + t[3]`` and ``S2 = t[0]^2 + t[1]^2 + t[2]^2 + t[3]^2``.

Algorithm
---------

The steps below run for every pixel. Nothing is rounded except where a shift says so.

Ambient
~~~~~~~

The total is ``T = h[0] + ... + h[N-1]``. The ambient per bin is kept in Q.8 as
``A = T << (8 - n)``, which is exact because ``N`` is a power of two. The integer ambient is
``a = T >> n`` (rounded down).

Matched filter
~~~~~~~~~~~~~~

For every bin ``i = 0 .. N-1``::

   F[i] = t[0]*h[i-1] + t[1]*h[i] + t[2]*h[i+1] + t[3]*h[i+2]

where a bin outside ``0 .. N-1`` reads as ``a``. So ``F[0]`` uses ``a`` for ``h[-1]``,
``F[N-2]`` uses it for ``h[N]``, and ``F[N-1]`` uses it for ``h[N]`` and ``h[N+1]``. Tap 1 is
aligned with the bin itself, so a pulse shape whose largest tap is ``t[1]`` puts the filter
peak on the bin of the return.

Local maxima
~~~~~~~~~~~~

Bin ``i`` is a local maximum if ``F[i] >= F[i-1]`` and ``F[i] > F[i+1]``, where ``F[-1]``
and ``F[N]`` count as minus infinity. So bin 0 is a maximum if ``F[0] > F[1]`` and bin ``N-1``
if ``F[N-1] >= F[N-2]``. The first and last bins are therefore searched like any other. Note
that two local maxima are always at least two bins apart, and that a plateau yields its
rightmost bin (``F`` = 5, 7, 7, 3 has its maximum at the third value).

Selection
~~~~~~~~~

Of all local maxima, the two with the largest ``F`` are selected. Equal ``F`` goes to the lower
bin. The first (``b0``) is the larger, the second (``b1``) the next. A pixel can have one
maximum or none (for example a histogram that rises all the way has a single maximum at
``N-1``).

Threshold
~~~~~~~~~

A selected maximum at bin ``b`` passes if::

   D = 256*F[b] - A*S1
   D > 0  and  D*D > K*K*A*S2

This is ``F - E > k*sigma`` with the expected filter output ``E = (T/N)*S1`` and its Poisson
variance ``sigma^2 = (T/N)*S2``, multiplied by 256 and squared, so no square root is needed.
The test only gets easier as ``F`` grows, so if ``b0`` fails then ``b1`` fails as well. Testing
only the two selected maxima gives the same result as selecting the two strongest of the
maxima that pass.

Window bases
~~~~~~~~~~~~

A coarse bin spans ``Wc = R/N`` ticks (64 in the default build, 128 in the small build), and a
fine window spans ``Lw = M*Wf = 2*Wc`` ticks in every build. For a selected bin ``b`` the raw
base, in ticks, is::

   raw = b*Wc + Wc/2 - Lw/2

which centres the fine window on the coarse bin, so the window reaches half a coarse bin into
each neighbour. The base is ``raw`` clamped to ``[0, R - Lw]``. Clamping at the bottom happens
when ``raw < 0`` and at the top when ``raw > R - Lw``.

If both windows are valid and overlap after clamping (``|base0 - base1| < Lw``), the window
that was not clamped is moved so that the two abut:

* the lower window was clamped at the bottom. The upper window is moved to start at the lower
  window's end (``base = lower base + Lw``).
* the upper window was clamped at the top. The lower window is moved to end at the upper
  window's start (``base = upper base - Lw``).

Because the maxima are two bins apart and ``Lw = 2*Wc``, windows can only overlap when one of
them was clamped, and never both at one edge. An elaboration error stops a build whose
``M*Wf`` is not ``2*Wc``.

.. list-table::
   :header-rows: 1

   * - Build
     - ``Wc``
     - ``Lw``
     - Bin 0
     - Second peak at bin 2
     - Top bin
     - Second peak two below the top
   * - default, wide
     - 64
     - 128
     - raw -32, base 0
     - raw 96, moved to 128
     - bin 255, raw 16288, base 16256
     - bin 253, raw 16160, moved to 16128
   * - small
     - 128
     - 256
     - raw -64, base 0
     - raw 192, moved to 256
     - bin 127, raw 16192, base 16128
     - bin 125, raw 15936, moved to 15872

Context entry
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``pixel``
     - Pixel index.
   * - ``tag``
     - ``tag_i`` sampled at ``start_i``.
   * - ``win_valid[0]``
     - ``b0`` exists and passes, and the pixel had no ECC error.
   * - ``win_valid[1]``
     - ``b1`` exists and passes, and the pixel had no ECC error.
   * - ``base[0]``, ``base[1]``
     - Base of ``b0`` and ``b1`` after clamping and the overlap rule. Zero when the window is
       not valid.
   * - ``ambient``
     - ``A``, also for a pixel with an ECC error.
   * - ``cause``
     - ``CauseEcc`` if any word of the pixel had ``error`` set, otherwise ``CauseNone``.
   * - ``saturated``
     - Any ``h[i]`` equals ``2^CB - 1``.

A pixel with no passing maximum gets no valid window and cause ``CauseNone``. Window 0 is
always the stronger peak, so ``win_valid`` is ``00``, ``01`` or ``11``.

Worked example
--------------

Default build (``N`` = 256, ``CB`` = 12, ``M`` = 128), taps 2, 8, 5, 1 (``S1`` = 16,
``S2`` = 94), ``peak_k`` = 48 (k = 3.0). Every bin holds 3 counts except:

.. list-table::
   :header-rows: 1

   * - Bin
     - 99
     - 100
     - 101
     - 102
     - 200
     - 201
   * - Count
     - 9
     - 41
     - 26
     - 7
     - 9
     - 4

The total is ``T`` = 846, so ``A`` = 846 and ``a`` = 3. Away from the two returns ``F`` is
``16*3`` = 48, and so are ``F[0]``, ``F[254]`` and ``F[255]``. Around the returns:

.. list-table::
   :header-rows: 1

   * - Bin
     - 98
     - 99
     - 100
     - 101
     - 199
     - 200
     - 201
   * - ``F``
     - 116
     - 309
     - 483
     - 328
     - 79
     - 101
     - 68

The flat stretch after bin 203 runs into the end of the histogram, so bin 255 is a local
maximum with ``F`` = 48. The local maxima are 100, 200 and 255, and the two selected are
``b0`` = 100 and ``b1`` = 200. The
threshold is ``K*K*A*S2`` = 2304 * 846 * 94 = 183,223,296.

* Bin 100: ``D`` = 256*483 - 846*16 = 110,112 and ``D*D`` = 12,124,652,544, so it passes.
* Bin 200: ``D`` = 256*101 - 13,536 = 12,320 and ``D*D`` = 151,782,400, so it fails.

The entry has ``win_valid`` = ``01``, ``base[0]`` = 100*64 + 32 - 64 = 6368, ``base[1]`` = 0,
``ambient`` = 846, ``cause`` = ``CauseNone`` and ``saturated`` = 0. With counts 11 and 5 in
bins 200 and 201 instead, ``F[200]`` = 122, ``D`` = 17,648 and the second window passes too,
with base 12768.

Operation
---------

``start_i`` starts a frame when the search is idle. It samples ``taps``, ``peak_k`` and
``tag_i``. ``busy_o`` rises in the next cycle. The scan then delivers pixels ``0 .. P-1`` in
order, each as words ``0 .. W-1`` with ``last`` on word ``W-1``. ``scan_ready_o`` is low
during reset and high from the first clock edge after reset is released, so the search never
stalls the scan and takes one word per cycle. A word that arrives while no frame is being
searched (including the cycle of ``start_i``), after the deadline or beyond pixel ``P-1`` is
accepted and dropped.

The entry of a pixel appears on ``ctx_valid_o`` exactly 21 cycles after its last word was
accepted. Entries leave in pixel order, one per pixel. ``busy_o`` falls in the cycle after the
entry of pixel ``P-1``. With the scan running at one word per cycle, a frame of the default
build takes 8,192 cycles plus the latency.

``deadline_i`` while busy ends the search. An entry on ``ctx_valid_o`` in the cycle of
``deadline_i`` counts as written. From the next cycle on, every pixel that has no entry yet
gets one, in pixel order and one per cycle, with ``win_valid`` = 0, both bases 0, ``ambient``
= 0, ``saturated`` = 0 and ``cause`` = ``CauseDeadline``. Pixels already in the pipeline get
this entry too. ``busy_o`` falls in the cycle after the last one. A deadline while idle is
ignored.

``watchdog_i`` while busy and before any deadline gives up the pixel in progress, which is
the lowest pixel that has no entry yet. Its entry is written in the next cycle, in pixel
order like every other, with ``win_valid`` = 0, both bases 0, ``ambient`` = 0,
``saturated`` = 0 and ``cause`` = ``CauseWatchdog``, so that its record of the next
estimation says watchdog. The search then goes on with the next pixel:

* when the pixel's last word has not been taken yet, its remaining words are taken and
  dropped, so the scan keeps its order and the filter never sees them;
* when its last word has already been taken, the pixel's finishing steps still run, and
  their result is dropped instead of written.

The watchdog can run ahead of the scan. With ``WATCHDOG`` = 1 and no scan word coming, one
pixel is given up every two cycles, so a scan that starts late can find any number of
pixels, up to the whole frame, with their entries written. All their words are dropped as
in the first case. A finish takes 20 cycles from the pixel's last word and a pixel has at
least 20 words, so at most one result is waiting to be dropped at a time.

Every pixel still gets exactly one entry. A pulse that meets a finished entry in the same
cycle gives up the next pixel one cycle later. A pulse between pixels (the previous entry
written, no word of the next taken yet) gives up the next pixel. A pulse while idle, after a
deadline or once every entry has been written is ignored. ``busy_o`` stays high until a
dropped finish has passed, so the next frame's pixel 0 can never meet it. The sequencer
counts every pulse, also an ignored one. A healthy search makes no progress for up to 20
cycles while it waits for its first word and after its last one, so ``WATCHDOG`` must be
above 20. The figure is derived from the entry latency of 21 cycles after the last word,
the longer of the two waits.

``start_i`` while busy is a protocol error. It is flagged by an assertion and ignored.

Microarchitecture
-----------------

We search in one pass, because the filter only needs the ambient for the three edge outputs
``F[0]``, ``F[N-2]`` and ``F[N-1]``. Everything else streams.

The stream pipeline has six stages. The first holds a seven-bin window (the last three bins of
the previous word and the four of the current one). The second forms the 16 tap products of
four filter outputs, ``F[4w-2] .. F[4w+1]``, and the third adds them and accumulates the
total. The fourth tests the four bins ``4w-3 .. 4w`` for a local maximum, using the last two
outputs of the previous word. At most two of them can be maxima. The fifth orders them, and the
sixth merges them into the running top two of the pixel. Bins 2 to ``N-4`` are decided here.
At word 0 the missing previous word reads as zero and the outputs that need ``a`` are
discarded.

At the last word the pixel's edge bins, edge outputs, total, running top two and flags are
copied to holding registers, and a finishing pipeline of 14 steps (``bmb_peak_finish``) takes
over while the next pixel streams in. It computes ``F[0]``, ``F[N-2]`` and ``F[N-1]`` on one shared four-tap slot
over three cycles, tests bins 0, 1 and ``N-3 .. N-1``, merges them into the top two, and runs
the threshold. The squares are formed by a three-stage multiplier with 16-bit digits
(``bmb_peak_mul``), shared by both maxima. Every top-two merge, in the stream and in the
finishing steps, uses the same comparator (``bmb_peak_merge``). ``K*K*S2`` is computed once per frame after ``start_i``. Because a pixel takes at
least 32 cycles in every build, the finishing pipeline is never asked to start a pixel while
the previous one is still in it.

The widest values in the 14-bit build are ``F`` (24 bits), ``D`` (33 bits signed), ``D*D``
(64 bits) and ``K*K*A*S2`` (56 bits).
