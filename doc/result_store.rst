Result store
============

The result store (``bmb_result``) takes the record bodies of the fine estimator, adds the
check code and writes the records into a ring in host memory over the AXI4 write master. It
never stalls the estimator: ``res_ready_o`` is always high, and a record that cannot be kept
is dropped and counted. The record format and the check code are given in
:doc:`interface`.

Records first enter a 32-record queue. When the queue is full, the new record is dropped,
``RING_DROP_FIFO`` counts it and the RESULT_OVERFLOW event fires. A record leaving the queue
is given a slot in the ring, or is dropped because the ring is full, disabled or halted.
Placed records wait in a 16-record staging buffer until their burst is written. If the
staging buffer is full, records wait in the queue.

Ring layout
-----------

The ring holds ``2^RING_SIZE`` records of 16 bytes (``RING_SIZE`` 4 to 20, so 16 records to
16 MB) at ``RING_BASE``, which is aligned to the ring's size in bytes. Record number ``r``
is stored at

``RING_BASE + 16 * (r mod 2^RING_SIZE)``

Three 21-bit pointers count records and wrap at 2^21:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Pointer
     - Meaning
   * - allocation
     - Records that have been given a slot (internal).
   * - ``RING_WPTR``
     - Records whose every beat, and every beat before them, has an OKAY response.
   * - ``RING_RPTR``
     - Records the host has consumed. Only the host writes it.

The host may read every record below ``RING_WPTR``. The number of unread records is
``(RING_WPTR - RING_RPTR) mod 2^21``.

Placing records
---------------

A record leaving the queue while the ring is enabled and not halted is placed when
``(allocation - RING_RPTR) mod 2^21`` is below the ring size. It gets slot ``allocation``, and
the allocation pointer advances. Otherwise the ring is full, the record is dropped,
``RING_DROP_FULL`` counts it and the RING_OVERFLOW event fires. The full check is a flop, so
it compares with ``RING_RPTR`` as it stood one cycle earlier. A slot freed by a
``RING_RPTR`` write can therefore take a record from the second cycle after that write. A
record placed while the old pointer still showed the ring full is dropped.

Records that leave the queue while the ring is disabled or halted are dropped and counted in
``RING_DROP_FULL`` too, but fire no event.

Bursts
------

The records placed in one aligned group of 16 slots form one INCR burst of 128-bit beats
(AWSIZE 4, AWLEN the number of records minus one). The burst is issued as soon as one of
these holds:

* the group is complete (the record in the group's last slot has been placed);
* the record of the frame's last pixel (``pixel == Cfg.Pixels - 1``) has been placed;
* the oldest placed record of the burst has waited 4,096 cycles;
* the ring has been disabled or has halted.

The ring base is aligned to the ring size and the ring holds at least 16 records, so a burst
never crosses a 4 KB boundary or the end of the ring. Records placed after a burst was issued
early start a new burst in the rest of the same group.

The other AW fields are fixed: ID 0, BURST INCR, CACHE 4'b0010, PROT 0, LOCK 0, QOS 0, and
WSTRB is all ones. Up to four bursts are outstanding, counted from AW issue to B. Each burst's
W beats follow its AW handshake, and bursts are written in AW order. AW may run up to four
bursts ahead of W. ``BREADY`` is high whenever the block is out of reset.

Example
-------

Take a 64-record ring (``RING_SIZE`` = 6, 1 KB) at ``RING_BASE`` = 0x8000_0000 in the
default build with 128 pixels. The previous frame's last record was record 59, so its burst
ended there. The next frame's 128 records are numbers 60 to 187. They go out as these bursts,
assuming the host keeps up:

.. list-table::
   :header-rows: 1
   :widths: 20 20 15 45

   * - Records
     - AWADDR
     - AWLEN
     - Issued when
   * - 60 to 63
     - 0x8000_03C0
     - 3
     - slot 63 completes its group
   * - 64 to 79
     - 0x8000_0000
     - 15
     - slot 15 (record 79) completes its group
   * - ...
     - ...
     - ...
     - ...
   * - 160 to 175
     - 0x8000_0200
     - 15
     - group complete
   * - 176 to 187
     - 0x8000_0300
     - 11
     - record 187 is pixel 127

When every response is OKAY, ``RING_WPTR`` then reads 188.

Responses and errors
--------------------

Responses come back in order on ID 0. An OKAY response adds the burst's length to
``RING_SENT`` and to ``RING_WPTR``. The first SLVERR or DECERR halts the ring:
``STATUS.RING_HALTED`` is set, the RING_ERROR event fires once, and ``RING_WPTR`` stops
where it is, so the host never reads past the failed burst. The burst's records are not
counted as sent or dropped. Bursts already placed are still written, because their slots are
taken, and their OKAY responses count in ``RING_SENT`` only. Every record that arrives while
the ring is halted is dropped into ``RING_DROP_FULL``.

The host restarts the ring by writing ``RING_CTRL.ENABLE`` to 0 and then to 1.

Disabling and enabling
----------------------

When ``RING_CTRL.ENABLE`` goes to 0, placing stops and the open burst is issued at once.
Bursts already placed complete, and their responses still move ``RING_WPTR``, so the host
can read the last records of the stopped ring.

When ``RING_CTRL.ENABLE`` goes from 0 to 1, ``RING_WPTR`` reads 0 and ``RING_HALTED`` is
cleared in that same cycle, and the register unit sets ``RING_RPTR`` to 0. If bursts of the
previous ring are still outstanding, new records wait in the queue until the last of those
responses has arrived, and those responses move neither ``RING_WPTR`` nor the halt. Then
``RING_BASE`` and ``RING_SIZE`` are taken, the allocation pointer starts at 0 and placing
begins. With a slow interconnect the queue can fill during this wait, and its drops are
counted in ``RING_DROP_FIFO``.

Threshold
---------

When ``RING_LEVEL`` is not 0 and the unread count is at least ``RING_LEVEL``, the threshold
condition holds. The RING_THRESHOLD event fires on its rising edge, two cycles after the
pointer change that caused it. The event fires again only after the condition has gone
away, for example after the host has advanced ``RING_RPTR``.

Counters and events
-------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Counter or event
     - Counts or fires on
   * - ``RING_SENT``
     - records acknowledged OKAY, including those after a halt and those of a previous ring
       that complete after re-enabling
   * - ``RING_DROP_FULL``
     - records dropped because the ring was full, disabled or halted
   * - ``RING_DROP_FIFO``
     - records dropped at the full record queue
   * - RING_OVERFLOW
     - each record dropped because the ring was full
   * - RESULT_OVERFLOW
     - each record dropped at the full queue
   * - RING_ERROR
     - the response that halts the ring
   * - RING_THRESHOLD
     - the rising edge of the threshold condition

The counters are 32 bits, wrap, and are cleared only by reset. Once the AXI side is quiet,
every record is accounted for: the records delivered by the estimator equal
``RING_SENT + RING_DROP_FULL + RING_DROP_FIFO`` plus the records of bursts that got an error
response.

The timestamp input is reserved for the record age check and is not used yet.

Last-good table
---------------

The last-good table, its freshness check and the wrap sweep are specified here but are not
built yet. The table holds each pixel's newest record whose status is good, in one-port SRAM
behind ``bmb_sram_sp``. Each macro column of an entry carries its own SECDED code with the
pixel index folded in, as in the histogram banks, so a single-bit error is corrected on every
read and an entry read from the wrong row is reported as corrupt.

Beside the SRAM, every entry has two flip-flops, valid and stale, both cleared by reset. A
table update of a pixel sets its valid bit and clears its stale bit. The wrap sweep starts
each time the timestamp crosses a multiple of 32,768 ticks. For every valid entry it reads the
entry, corrects it, and sets the stale bit when the corrected timestamp is 16,384 ticks old or
more. The sweep writes nothing into the SRAM, so a bit error can never remove or forge a stale
mark. An entry whose code the sweep cannot correct is marked stale as well, because its age
cannot be known. A read of a stale entry returns the STALE error word and never data, and a
read of an uncorrectable entry that is not yet stale returns the CORRUPT word. An update of the same pixel in the cycle the
sweep reads it wins, and the sweep rereads the entry.
