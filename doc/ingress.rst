Ingress
=======

The ingress (``bmb_ingress``) is where events and shot markers enter the block. It checks
both event lanes every cycle, decodes the shot markers for the sequencer, and turns every
accepted event into one increment request (``inc_req_t``) for the accumulator. It also holds
the fine window table that the peak search fills, and the per-pixel loss counters.

The TDC cannot wait, so nothing on the event side has a ready. An event is either accepted or
rejected by the checks, and an accepted event is either queued for the accumulator or, when
its lane's queue is full, dropped and counted against its pixel.

The unit is split into four files:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``bmb_ingress``
     - Marker decode, status counters, event pulses, ``busy_o``
   * - ``bmb_ingress_lane``
     - One lane: port register, checks, skid buffer, FIFO, occupancy per half
   * - ``bmb_window_table``
     - Window table in flops, four read ports
   * - ``bmb_loss_counters``
     - Per-pixel loss counters with three update ports and a register read port

Stages and marker timing
------------------------

We number the cycles from the one in which an event or marker is on the ports (cycle 0). Stage
``n`` is the cycle ``n`` cycles later.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Stage
     - Marker
     - Events
   * - 1
     - Port register, parity check, sequence delta
     - Port register, parity, pixel and window-length checks
   * - 2
     - ``shot_valid_o`` and ``shot_o`` (from flops)
     - Window table read, time compared with both windows
   * - 3
     - Sequencer drives the new phase on ``phase_i``
     - ``phase_i`` applied, increment built and pushed into the skid buffer
   * - 4
     -
     - Outcome strobes, ``evt_lane_parity_o`` and ``evt_lane_drop_o``
   * - 5
     -
     - ``stat_o`` updated, earliest ``inc_valid_o``

The sequencer changes ``phase_i`` in the cycle after ``shot_valid_o``. Events meet
``phase_i`` in stage 3, one cycle after their marker was presented in stage 2, so events that
arrive in the same cycle as a marker are judged under the phase of the shot that marker
starts. An event one cycle earlier is judged under the old phase. For example, with a marker
on the port in cycle 10 that starts the first coarse shot:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event on the port
     - Judged in cycle, under
   * - cycle 9
     - 12, gap phase (rejected)
   * - cycle 10 (with the marker)
     - 13, coarse phase (accepted)

The two stage numbers are written down as ``ShotStage = 2`` in ``bmb_ingress`` and
``CheckStage = 3`` in ``bmb_ingress_lane``. Each has an assertion that ties it to the ports,
so a change to the pipeline depth that breaks the rule fails in simulation.

Shot markers
------------

A marker with bad parity (the XOR of sequence and parity is 1) is ignored. It increments
``marker_parity`` and pulses ``evt_marker_parity_o`` in stage 2. Every good marker is passed
on with ``shot_o.seq`` and becomes the new reference sequence. The delta
``d = (seq - last good seq) mod 2^16`` decides the other two fields:

.. list-table::
   :header-rows: 1
   :widths: 35 20 15 30

   * - Delta
     - ``shot_o.lost``
     - ``shot_o.jump``
     - Also
   * - first good marker after reset
     - 0
     - 0
     -
   * - ``d = 1``
     - 0
     - 0
     -
   * - ``2 <= d <= seq_limit``
     - ``d - 1``
     - 0
     - ``shots_lost += d - 1``, ``evt_seq_gap_o``
   * - ``d = 0`` or ``d > seq_limit``
     - 0
     - 1
     -

Note that ``d = 1`` is normal even when ``seq_limit`` is 0 or 1. The value ``d - 1`` is formed
as ``seq + ~last`` beside the delta, to avoid a second subtraction in series.

Event checks and counters
-------------------------

The checks run in the order below and the first one that fails is the one counted. Every
counter is 32 bits wide, wraps, and is reset to zero. A counter can step by 2 in a cycle
because the lanes are independent.

.. list-table::
   :header-rows: 1
   :widths: 15 55 30

   * - Check
     - Rejected when
     - Counter (event)
   * - Parity
     - XOR of pixel, time and parity is 1
     - ``rej_parity`` (``evt_lane_parity_o``)
   * - Pixel
     - ``pixel >= Cfg.Pixels``
     - ``rej_pixel``
   * - Window
     - ``time >= window_ticks``
     - ``rej_window``
   * - Phase
     - ``phase_i.accept`` low, or the phase is neither coarse nor fine
     - ``rej_phase``
   * - Fine
     - fine phase and the time is in neither window of its pixel
     - ``rej_fine``

An event that passes is counted in ``accepted``, also when it is dropped later at a full
queue. Drops are counted in ``dropped``, so the events that reach the accumulator are
``accepted - dropped``. The first three checks use ``ctrl_i.window_ticks`` as it is in
stage 1.

Bin and word mapping
--------------------

In the coarse phase the request goes to half 0 and the time is cut to a coarse bin:

.. code-block:: text

   bin     = time >> (14 - log2(CoarseBins))
   word    = bin >> 2
   counter = bin & 3

In the fine phase the request goes to half 1. A fine bin is ``FineBinTicks`` ticks wide (1 in
the default and wide builds, 4 in the small build), so a window spans
``FineBins * FineBinTicks`` ticks, which is two coarse bins in every build. Window ``k`` of the
pixel's entry matches when ``win_valid[k]`` is set, the entry's tag equals ``phase_i.tag`` and
``base[k] <= time < base[k] + FineBins * FineBinTicks``. Window 0 is tested first, which
matters only if the windows overlap. With ``offset = time - base[k]``:

.. code-block:: text

   bin     = offset >> log2(FineBinTicks)
   word    = k * (FineBins / 4) + (bin >> 2)
   counter = bin & 3

Every request carries ``phase_i.tag``. Some examples:

.. list-table::
   :header-rows: 1
   :widths: 16 44 14 13 13

   * - Build
     - Event
     - Half
     - Word
     - Counter
   * - default
     - coarse, time 11999 (bin 187)
     - 0
     - 46
     - 3
   * - default
     - fine, bases 1000 and 3000, time 1077
     - 1
     - 19
     - 1
   * - default
     - fine, bases 1000 and 3000, time 3005
     - 1
     - 33
     - 1
   * - default
     - fine, bases 1000 and 3000, time 1128
     - rejected
     -
     -
   * - small
     - coarse, time 11999 (bin 93)
     - 0
     - 23
     - 1
   * - small
     - fine, bases 1000 and 3000, time 1077 (bin 19)
     - 1
     - 4
     - 3
   * - small
     - fine, bases 1000 and 3000, time 3255 (bin 63)
     - 1
     - 31
     - 3
   * - small
     - fine, bases 1000 and 3000, time 1256
     - rejected
     -
     -

The window compare takes ``time - base[k]`` with a borrow bit on top and checks that every
bit from ``log2(FineBins * FineBinTicks)`` up is zero. A time below the base then fails by its
borrow, and a base near the top of the range needs no wider adder. The bin is the offset
with its low ``log2(FineBinTicks)`` bits dropped, so no divider is needed.

Window table
------------

The table holds one ``win_entry_t`` (tag, two valid bits, two bases) per pixel in flops, 4,096
bits in the default build. A context from the peak search (``ctx_valid_i``) overwrites the
entry of ``ctx_i.pixel`` with its tag, valid bits and bases. ``win_clear_i`` clears the valid
bits of every entry and leaves tags and bases alone. A context written in the same cycle as a
clear keeps its own valid bits. Reset clears the whole table.

The table has four combinational read ports: one per lane (stage 2), ``fine_win_pixel_i`` to
``fine_win_o`` and ``reg_win_pixel_i`` to ``reg_win_o``. A pixel at or above ``Cfg.Pixels``
reads as zero. A write becomes visible to the read ports in the next cycle.

Lane queues and drops
---------------------

Each lane pushes its accepted request into a two-entry skid buffer (``bmb_skid``), which feeds
an eight-entry FIFO (``bmb_fifo``) in front of ``inc_valid_o``/``inc_ready_i``. The skid
buffer's ready comes from a flop, so the drop decision does not depend on ``inc_ready_i`` in
the same cycle. The skid buffer's second entry fills only behind a full FIFO, so a lane holds
up to 10 requests and the next accepted request is dropped. The request is offered only
when the skid buffer is ready, so the channel never withdraws a transfer.

A drop pulses ``evt_lane_drop_o`` in stage 4, counts in ``dropped`` and sends a drop report
with the pixel to the loss counters.

Each lane counts the requests of each half between the skid input and the FIFO output.
``busy_o[h]`` is high while any of those counts for half ``h`` is non-zero. A request that is
still in stage 3 is not counted, but it was judged under the ``phase_i`` of that cycle, so
from the first cycle in which ``phase_i`` shows a new phase every request accepted under the
old phase is already included in ``busy_o``.

Loss counters
-------------

There is one 24-bit counter per pixel in flops. Each counter saturates at ``2^24 - 1`` and is
reset to zero. Every cycle the counters take two drop reports (one per lane, each adding 1)
and one clip report from the accumulator (``clip_valid_i``, adding ``clip_i.count``, 29 bits).

The reports are registered first. Reports that name the same pixel are then folded into
one update, so a clip report and two drops on one pixel become a single addition of
``count + 2``. The up to three updates, now for distinct pixels, are registered again and
applied in one read-modify-write stage. An update of ``2^24`` or more saturates directly,
so the adder is only 25 bits wide. A report changes its counter three cycles after it reaches
the unit (a drop in stage 7, counted from the event's cycle on the port).

``loss_rd_pixel_i`` selects a counter and ``loss_rd_count_o`` returns it one cycle later. A
pixel at or above ``Cfg.Pixels`` reads as zero. A read in the cycle of an update returns
the value before it.

Assertions
----------

Every module ends with its assertions. Beyond the two stage assertions above they check that
outcome strobes are one-hot per lane, that a drop is always an accepted event, that a held
request stays stable, that the per-half occupancy never exceeds the lane's 10 entries and
never underflows, that every valid request is covered by ``busy_o``, that the three loss
updates of a cycle name distinct pixels and never decrease a counter, and that a jump never
reports lost shots.
