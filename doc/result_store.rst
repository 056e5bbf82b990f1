Result store
============

The result store (``bmb_result``) takes the record bodies of the fine estimator, adds the
check code, writes the records into a ring in host memory over the AXI4 write master and keeps
each pixel's newest good record in the last-good table. The estimator waits while the record
queue is full, so a slow interconnect holds records back instead of losing them, but a record
whose frame has passed its deadline is never held. The record format and the check code are
given in :doc:`interface`.

The unit is split into five modules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``bmb_result``
     - Input stage with the check code, the record and update queues, counters, wiring
   * - ``bmb_result_queue``
     - ``bmb_fifo`` of records with a stale mark per slot beside it, set by the wrap sweep
   * - ``bmb_result_ring``
     - Commit point, staging buffer, AXI channels, response watchdog, ring counters
   * - ``bmb_result_table``
     - Last-good table SRAM, entry flags, port arbitration, read pipeline, snapshot
   * - ``bmb_result_sweep``
     - Wrap sweep sequencer

Record path
-----------

A record taken from the estimator spends one cycle in the input stage, where its check code
is computed, and then enters the 32-record queue. The head of the queue moves to the commit
point of the ring writer, which commits it into a burst or drops it. A record with CAUSE 0
that is not marked stale also goes from the input stage into a four-record update queue that
feeds the last-good table.

The estimator offers one record at a time on ``res_valid_i``, ``res_i`` and holds it until
``res_ready_o``. We count the record in the input stage against both queues, so a record is
taken only when the record queue has room for it and the one in the input stage, and the
update queue has room for the same two. The pop of the current cycle is not counted, which
costs one place in each queue but keeps the ring writer's commit decision off the ready path.

``res_i.late`` is set by the estimator once the processing deadline of the record's run has
passed, that is, once the frames would otherwise have to wait for the estimator
(:doc:`sequencer`, Processing deadline). A late record is always taken in the cycle it is
offered. When either queue has no room for it, it is dropped in the input stage,
``RING_DROP_FIFO`` counts it and the RESULT_OVERFLOW event fires in the next cycle. A record
that is not late is never dropped here. Deadline records are not late by themselves, so
the deadline records of an estimation cut short behind a slow interconnect all wait for
room and reach the ring.

For example, let AWREADY stay low from the middle of frame 5's estimation. Its records fill
the queue and ``res_ready_o`` falls. At the gap start of frame 6 the estimation gets its
deadline, and its remaining pixels get deadline records, which wait as well. Frame 6 ends
and its fine job waits for the estimator. At the gap start of frame 7 that job's deadline
is due, which is the processing deadline of frame 5's run. The record the estimator holds
becomes late and is dropped, the rest of frame 5's records follow at one per cycle, each
dropped while the queue stays full, and frame 6's estimation starts with its deadline
already due, so all its pixels get deadline records.

``res_ready_o`` falls for one of two reasons:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - Longest wait
   * - update queue full
     - The update queue drains at one record per cycle whenever the table port is free, so it
       fills only while the wrap sweep holds the port. The wait is at most ``Cfg.Pixels + 8``
       cycles once per sweep (136 cycles in the default build).
   * - record queue full
     - The queue drains as fast as the commit point takes records, which depends on the
       interconnect (see `Waiting for the record queue`_).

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
     - Records that have been committed, each with its slot (internal).
   * - ``RING_WPTR``
     - Records whose every beat, and every beat before them, has an OKAY response.
   * - ``RING_RPTR``
     - Records the host has consumed. Only the host writes it.

The host may read every record below ``RING_WPTR``. The number of unread records is
``(RING_WPTR - RING_RPTR) mod 2^21``.

Committing records
------------------

The commit point holds one record. In every cycle the record there is handled by the first
of these rules that applies:

#. The ring is being re-armed after an enable: the record waits.
#. The ring is disabled, halted or has never been enabled: the record is dropped and counted
   in ``RING_DROP_FULL``, with no event.
#. The record is marked stale, or its age is above ``MAX_AGE`` of its pixel: the record is
   dropped and counted in ``RING_DROP_AGE``.
#. The ring is full: the record is dropped, ``RING_DROP_FULL`` counts it and the
   RING_OVERFLOW event fires.
#. The record is committed if the staging buffer has room and either a burst is open or a
   new burst may be opened. Otherwise it waits and the rules are applied again in the next
   cycle.

The age is ``(timestamp_i - record timestamp) mod 2^16`` in the cycle of the decision, so a
record that waits is judged by its age when it leaves. The ``MAX_AGE`` value of a pixel is
looked up in the cycle before the decision, so a register write reaches the commit point one
cycle after the register unit applies it. A dropped record takes no slot.

A committed record gets slot ``allocation``, the allocation pointer advances and the record
is copied into the 16-record staging buffer, from which its W beat is sent. The ring is full
when ``(allocation - RING_RPTR) mod 2^21`` has reached the ring size. The full check is a flop,
so it compares with ``RING_RPTR`` as it stood one cycle earlier. A slot freed by a
``RING_RPTR`` write can therefore take a record from the second cycle after that write, and a
record decided while the old pointer still showed the ring full is dropped.

A new burst may be opened only when no AW is waiting for ``AWREADY`` (or it is taken in this
cycle), every closed burst has had its AW offered, and fewer than four bursts are closed and
still waiting for their response. The AW of the new burst can then be offered as soon as it
closes. A record that finds no burst open and these conditions unmet waits at the commit
point, and the records behind it wait in the queue, where the wrap sweep can still mark
them.

Bursts
------

The records committed into one aligned group of 16 slots form one INCR burst of 128-bit
beats (AWSIZE 4, AWLEN the number of records minus one). The open burst closes as soon as
one of these holds:

* the group is complete (the record in the group's last slot has been committed);
* the record of the frame's last pixel (``pixel == Cfg.Pixels - 1``) has been committed;
* 29 cycles have passed since the burst's first record was committed;
* the ring has been disabled or has halted.

The AW of a closed burst is offered two cycles after it closes, so a burst's AW is offered at
most 32 cycles after its first commit. The ring base is aligned to the ring size and the ring
holds at least 16 records, so a burst never crosses a 4 KB boundary or the end of the ring.
Records committed after a burst closed early start a new burst in the rest of the same group.

The other AW fields are fixed: ID 0, BURST INCR, CACHE 4'b0010, PROT 0, LOCK 0, QOS 0, and
WSTRB is all ones. Up to four bursts are outstanding, counted from AW issue to B. Bursts are
written in AW order. A burst's first W beat is offered in the cycle after its AW is offered,
or once the previous burst's last beat has been taken if that is later, and the W beats
never wait for the AW handshake. AXI4 allows a slave to hold ``AWREADY`` low until it sees
``WVALID``, and such a slave would otherwise never take the AW. ``AWVALID`` and ``WVALID``
are never withdrawn before their handshake. ``BREADY`` is high whenever the block is out of
reset.

The writer commits at most one record per cycle and pauses for at least a cycle between
bursts, so a long stream of records arriving at one per cycle fills the queue, and the
estimator then waits for room.

Example
-------

Take a 64-record ring (``RING_SIZE`` = 6, 1 KB) at ``RING_BASE`` = 0x8000_0000 in the
default build with 128 pixels. The previous frame's last record was record 59, so its burst
ended there. The next frame's 128 records are numbers 60 to 187. They go out as these bursts,
assuming the host keeps up and no record is too old:

.. list-table::
   :header-rows: 1
   :widths: 20 20 15 45

   * - Records
     - AWADDR
     - AWLEN
     - Closed when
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

When every response is OKAY, ``RING_WPTR`` then reads 188. Had the record of pixel 70 been
dropped for its age, pixel 71 would have taken slot 74 and every later record one slot
earlier.

Responses and errors
--------------------

Responses come back in order on ID 0. An OKAY response adds the burst's length to
``RING_SENT`` and to ``RING_WPTR``. The first SLVERR or DECERR halts the ring:
``STATUS.RING_HALTED`` is set, ``RING_ERR_ADDR`` takes the burst's AWADDR, ``RING_ERR_CAUSE``
takes 2 (SLVERR) or 3 (DECERR), and the RING_ERROR event fires once. ``RING_WPTR`` stops where
it is, so the host never reads past the failed burst. The burst's records are counted neither
as sent nor as dropped. Bursts already closed are still written, because their slots are
taken, and their OKAY responses count in ``RING_SENT`` only. Every record that reaches the
commit point while the ring is halted is dropped into ``RING_DROP_FULL``.

Response watchdog
-----------------

When ``WATCHDOG`` is not 0, every burst must get its response within ``WATCHDOG`` cycles of
the later of its AW handshake and the acceptance of its last W beat. Take that cycle as t. A
response accepted in cycle t + ``WATCHDOG`` is still on time. If it has not come by then, the
ring halts with cause 1 (timeout): from cycle t + ``WATCHDOG`` + 1 ``STATUS.RING_HALTED`` is
set, ``RING_ERR_ADDR`` holds the burst's AWADDR, ``RING_ERR_CAUSE`` reads 1 and RING_ERROR
fires.

The wait is counted from t whatever ``WATCHDOG`` holds, and the limit is compared in every
cycle, so a new ``WATCHDOG`` value applies at once to the bursts already waiting. For example,
a burst that has waited 5,000 cycles while ``WATCHDOG`` was 0 times out in the first cycle in
which the ring writer sees ``WATCHDOG`` = 1,000.

Each of the four response slots counts its own wait and stops at 2^24 - 1, the largest
``WATCHDOG``, so a wait never wraps. Each count is compared with ``WATCHDOG`` separately and
the response pointer only selects a finished compare. Taken as the difference of two cycle
stamps behind the pointer's multiplexer, the compare left the result store with 12.8 ps of
slack in ``make synth``.

A timed-out burst keeps its place. The writer still expects its response, and because
responses come in order, every later response is matched with its own burst. The halted ring
takes the late response and every one after it without moving ``RING_WPTR`` (see
`Responses and errors`_). A burst whose response never comes holds the writer's response
pointer for good, so the next enable waits for it until reset (see
`Disabling and enabling`_).

Disabling and enabling
----------------------

When ``RING_CTRL.ENABLE`` goes to 0, committing stops and the open burst closes at once.
Closed bursts complete, and their responses still move ``RING_WPTR``, so the host can read the
last records of the stopped ring.

When ``RING_CTRL.ENABLE`` goes from 0 to 1, ``RING_WPTR`` reads 0 and ``RING_HALTED``,
``RING_ERR_ADDR`` and ``RING_ERR_CAUSE`` are cleared in that same cycle, and the register unit
sets ``RING_RPTR`` to 0. The writer then waits until every burst it has issued has had its
response, timed-out bursts included, and has sent all its W beats. Then ``RING_BASE`` and
``RING_SIZE`` are taken, the allocation pointer starts at 0 and committing begins. While
``ENABLE`` stays set, records that reach the commit point wait there, and with a slow
interconnect the queue fills and the estimator waits as well. A response of an earlier ring can therefore
never be taken for a burst of the new ring.

Responses during the wait move nothing. An OKAY adds to neither ``RING_WPTR`` nor
``RING_SENT``, and a SLVERR, a DECERR or a timeout of an earlier ring's burst neither halts
the ring nor writes the error log nor fires RING_ERROR. This holds whatever ``ENABLE`` does
during the wait. The host may clear it again before the wait is over, and the records that
then reach the commit point are dropped into ``RING_DROP_FULL`` as for any disabled ring,
but the earlier bursts still count as the previous ring's until their responses are in. A
later enable does not restart the wait.

For example, let three bursts of ring A wait for a slow interconnect. The host clears
``ENABLE``, sets it for ring B and clears it again 10 cycles later. The three OKAY responses
arrive while ``ENABLE`` is 0 and leave ``RING_WPTR`` at 0 and ``RING_SENT`` as it was. When
the host then sets ``ENABLE`` for ring C, the writer is armed at once and C starts at slot 0.
Had C been enabled before the responses came, it would have waited for them.

A response that never comes keeps the writer waiting until reset. The records behind the
commit point then wait until their run's processing deadline and are dropped and counted in
``RING_DROP_FIFO`` from then on (see `Waiting for the record queue`_). The host sees
``RING_WPTR`` stay at 0 and ``RING_SENT`` stand still while frames run.

Waiting for the record queue
----------------------------

The ring writer never waits for the estimator, the sequencer or the table. What it does in a
cycle depends only on the AXI channels, ``RING_RPTR`` and ``RING_CTRL``. The estimator waits
for the record queue, the queue for the commit point and the commit point for the AXI side,
and nothing on that chain waits back for the estimator, so a deadlock cannot form. How long
the estimator waits depends on what holds the commit point:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Ring state
     - Estimator's wait
   * - full, halted, disabled
     - The commit point drops one record per cycle into ``RING_DROP_FULL``, so the queue
       drains at the rate the estimator fills it and the wait ends within a few cycles.
   * - re-arming after an enable
     - Until every burst of the earlier rings has had its response, which the block does
       not bound. A response that never comes holds the ring until reset.
   * - AWREADY or WREADY held low
     - As long as the interconnect holds them. The block itself sets no limit here, because
       the response watchdog starts only after the last W beat.

A stalled interconnect still never stops the frames. The sequencer starts the next frame
without the estimator, and a run of the estimator holds up nothing until the next fine job's
deadline is due or the abort queue is full. That is the run's processing deadline. From then
on every record of the run is late and is taken at once. A run with no estimation left (its
deadline has come, or its frame was aborted) then sends its remaining records at one per
cycle and is idle at most ``Cfg.Pixels + 2`` cycles after the first ``late_i``, which the top
level asserts. The next fine job then starts and gets its own deadline at once, as after any
long run, and the scan of its half is stopped as usual.

So a record waits at most until the processing deadline of its run. When frames follow
back to back, that is one frame period after the run's own deadline, and nothing is lost as
long as the interconnect lets the run finish by then. With AWREADY held low through more than
a frame, the records that did not fit into the open burst, the commit point, the
input stage and the queue (about 40, depending on when the burst closed) are taken before
the processing deadline and written once AWREADY rises, and the rest of the run is dropped
into ``RING_DROP_FIFO``.

Threshold
---------

When ``RING_LEVEL`` is not 0 and the unread count is at least ``RING_LEVEL``, the threshold
condition holds. The RING_THRESHOLD event fires on its rising edge, two cycles after the
pointer change that caused it. A ``RING_LEVEL`` write that makes the condition true is a
rising edge too. The event fires again only after the condition has gone away, for example
after the host has advanced ``RING_RPTR``.

Last-good table
---------------

The table holds, for each pixel, the newest record with CAUSE 0 that entered the result
store without a stale mark. It is a one-port SRAM of ``Cfg.Pixels`` rows behind
``bmb_sram_sp``, one row per pixel, made of three ``fakeram7_128x64`` columns. The record is
stored without its PIXEL field as ``P = {record[127:120], record[112:0]}`` (121 bits), cut
into three slices of 41 bits. Each slice has its own Hsiao SECDED code of 7 check bits over
the slice and the 7-bit pixel index, which is folded in and not stored, as in the histogram
banks (:doc:`accumulator`).

.. list-table::
   :header-rows: 1
   :widths: 20 30 25 25

   * - Column
     - Bits 40:0
     - Bits 47:41
     - Bits 63:48
   * - 0
     - ``P[40:0]``
     - check
     - zero
   * - 1
     - ``P[81:41]``
     - check
     - zero
   * - 2
     - ``P[120:82]``, bits 40:39 zero
     - check
     - zero

Each slice is decoded on every read. A single-bit error is corrected, a double-bit error is
uncorrectable, and a word read from another pixel's row (a stuck address bit in one column)
shows a syndrome equal to a pixel-index column and is an address error.

Beside the SRAM, every entry has a valid and a stale flop, both cleared by reset, so every
entry is EMPTY after reset while the SRAM itself is not reset. A write sets valid and clears
stale. An invalidate clears both. Only the wrap sweep sets stale.

The port serves one request per cycle in this order: the sweep, which holds the port for its
whole walk, then the update queue, then the register unit. A register unit request that has
waited 32 cycles goes ahead of the update queue for one access, so updates can never starve
it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Request
     - Action
   * - Update
     - Writes the record's payload to its pixel's row, sets valid, clears stale.
   * - ``LgWrite``
     - Writes ``lg_req.record`` (the pixel field is ignored) to the row of ``lg_req.pixel``,
       sets valid, clears stale. Answered in the cycle after its port access.
   * - ``LgInvalidate``
     - Clears valid and stale of ``lg_req.pixel``, without an SRAM access. Answered in the
       cycle after its turn on the port.
   * - ``LgRead`` word 0
     - Reads, corrects and checks the entry. Answered three cycles after its port access.
   * - ``LgRead`` words 1 to 3
     - Answered from the snapshot in the cycle the request is taken, without the port.

The register unit's requests are taken one at a time. After a word-0 read, a write or an
invalidate is taken, ``lg_req_ready_o`` stays low up to and including the cycle of its
response. Words 1 to 3 keep it high. A word-0 read takes at most
``1 + (Cfg.Pixels + 3) + 32 + 4`` cycles from request to response (168 in the default build),
well inside the 300 cycles of :doc:`interface`, and an assertion checks the 300-cycle bound.
The longest word-0 read seen by the unit testbench is 134 cycles in the default build
(``make test-result``).

Word-0 checks
~~~~~~~~~~~~~

A word-0 read samples the valid and stale flops in the cycle of its SRAM access, so it sees
the entry before or after any write, never a mix. It then answers with the first of these
that holds:

#. EMPTY when valid is clear;
#. STALE when the stale flop is set;
#. CORRUPT when any slice is uncorrectable or has an address error;
#. STALE when the age of the corrected timestamp is above ``MAX_AGE`` of the pixel;
#. CORRUPT when the check code of the corrected record is wrong;
#. otherwise data word 0.

The age is taken against ``timestamp_i`` two cycles after the port access, and ``MAX_AGE``
is the value in the cycle of the access. An entry with an uncorrectable slice has no known
age, so it reads CORRUPT rather than STALE unless the sweep has already marked it.

The result goes into the snapshot together with the pixel, the corrected payload and a valid
bit. Words 1 to 3 of the same pixel then return the same error word, or the data words of
the snapshot. Words 1 to 3 of another pixel, or with no valid snapshot, return NO-SNAPSHOT.
Reset clears the snapshot's valid bit. A write or an invalidate of the snapshot's pixel
leaves the snapshot as it is.

Error injection
~~~~~~~~~~~~~~~

While ``lg_inject_i.arm`` is set, the next write (update or ``LgWrite``) to
``lg_inject_i.pixel`` is altered in column ``lg_inject_i.slice``: its check bits are computed
with the pixel index XOR ``lg_inject_i.fold_flip``, and its 64 physical bits are XORed with
``lg_inject_i.flip``. ``lg_inject_done_o`` pulses in the next cycle, and the register unit
clears ``ARM`` on it. One arming alters one write only: a write in the cycle before ``ARM``
falls is left alone. A flip of bits 63:48 lands on unused bits and is never seen.

Table counters and events
~~~~~~~~~~~~~~~~~~~~~~~~~

``TABLE_UPDATES`` counts every write into the table, updates and ``LgWrite`` alike. Every read
of an entry that is valid and not stale, by the sweep or a word-0 read, counts in
``TABLE_CORRECTED`` and pulses ``evt_table_corrected_o`` (ECC_CORRECTED) when a slice was
corrected and none is uncorrectable. It counts in ``TABLE_UNCORRECTABLE`` and pulses
``evt_table_error_o`` (TABLE_ERROR) when any slice is uncorrectable or has an address error.
Reads of EMPTY or stale entries are not decoded for these counters.

A word-0 read whose answer is CORRUPT only because the check code of the corrected record is
wrong (check 5 of `Word-0 checks`_) counts in ``TABLE_CHECK_ERRORS`` and also pulses
``evt_table_error_o``, in the cycle after its answer. It is kept apart from
``TABLE_UNCORRECTABLE`` because it is not a SECDED error: it points at a fault the code
cannot see, such as an error that aliased to a valid code word or a record that was wrong
before it was written. The sweep does not compute the check code, so only word-0 reads count
here. When a sweep read and a word-0 read raise TABLE_ERROR in the same cycle, the two give
one pulse, while both counters count.

Wrap sweep
----------

The sequencer pulses ``ts_sweep_i`` each time the timestamp crosses a multiple of 32,768
ticks, in the first cycle of the new timestamp. The sweep takes ``timestamp_i`` of that
cycle, the multiple of 32,768 just reached, as its sweep time and counts in ``SWEEPS``. Two
cycles later it marks, at once, every record waiting in the input stage, the record queue,
the commit point and the update queue whose age at the sweep time,
``(sweep time - record timestamp) mod 2^16``, is 16,384 ticks or more. A marked record keeps
its mark. At the commit point it is dropped into ``RING_DROP_AGE``, also when the mark is set
in the cycle of the decision. In the update queue it is discarded and never enters the table.
Records already committed are not marked, because their age at commit was at most
``MAX_AGE`` and their slots are taken. Every holder registers its record's age against the
sweep time in the cycle before the mark, computed from the record it will hold in the mark
cycle, so the mark pulse only gates flops. Without that register the subtract ran through
the queue's head mux into the table port and missed 450 MHz by 645 ps.

From the same cycle the sweep walks the table, pixel 0 to ``Cfg.Pixels - 1``, one per cycle.
It reads every entry that is valid and not stale, corrects it, and sets its stale flop when
the corrected timestamp is 16,384 ticks or more older than the sweep time, or when a slice is
uncorrectable or has an address error. Its reads count in the table counters like any other.
It passes over entries 0 and 1 while the self-test holds them (``lg_hold_i``, from step 6 to
the end of the self-test), so the self-test reads back its records as it wrote them.
The sweep writes nothing into the SRAM, so a bit error can never remove or forge a stale
mark. It keeps the port for three more cycles after the last pixel, so that the marks of its
last reads land before any write, and the whole walk takes ``Cfg.Pixels + 3`` cycles.

Updates, ``LgWrite`` and ``LgInvalidate`` wait while the sweep holds the port. An update of an
entry that the sweep has just marked is written after the walk, so the update wins and clears
the mark. Because no write reaches the table during the walk, the sweep never has to read an
entry a second time.

``SWEEP_MARKED`` counts the table entries and the records marked by the sweep. Records in the
update queue are copies of records that are also counted in the ring path, so their marks are
not counted.

Counters and events
-------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Counter or event
     - Counts or fires on
   * - ``RING_SENT``
     - records acknowledged OKAY, including those after a halt but not those answered while
       the ring re-arms
   * - ``RING_DROP_FULL``
     - records dropped at the commit point because the ring was full, disabled or halted
   * - ``RING_DROP_FIFO``
     - late records dropped in the input stage because a queue had no room
   * - ``RING_DROP_AGE``
     - records dropped at the commit point for their age or a stale mark
   * - ``RING_ERR_ADDR``, ``RING_ERR_CAUSE``
     - AWADDR and cause of the burst that halted the ring, cleared when the ring is enabled
   * - ``TABLE_UPDATES``, ``TABLE_CORRECTED``, ``TABLE_UNCORRECTABLE``
     - table writes, corrected and uncorrectable table reads
   * - ``TABLE_CHECK_ERRORS``
     - word-0 reads that answered CORRUPT for a wrong record check code
   * - ``SWEEPS``, ``SWEEP_MARKED``
     - sweeps started, entries and records marked
   * - RING_OVERFLOW
     - each record dropped because the ring was full
   * - RESULT_OVERFLOW
     - each record counted in ``RING_DROP_FIFO``
   * - RING_ERROR
     - the response or the timeout that halts the ring
   * - RING_THRESHOLD
     - the rising edge of the threshold condition
   * - ECC_CORRECTED, TABLE_ERROR
     - each corrected or uncorrectable table read, and for TABLE_ERROR also each wrong check
       code found by a word-0 read

The counters are 32 bits, wrap, and are cleared only by reset. Once the AXI side is quiet,
every record is accounted for: the records delivered by the estimator equal
``RING_SENT + RING_DROP_FULL + RING_DROP_FIFO + RING_DROP_AGE`` plus the records of bursts that
got an error response, timed out, or were answered while the ring re-armed.

Assertions
----------

Each module ends with concurrent assertions. They cover the AW and W handshakes, the 4 KB and
ring-end limits, the AW within 32 cycles of a burst's first commit, one outcome per record at
the commit point and no slot for a dropped record, the staging and outstanding bounds, the
queue overflow and underflow, the sweep never writing the table and never overlapping a
second sweep, one table grant per cycle, the 300-cycle word-0 bound, the snapshot pixel rule,
a stale or empty entry never returning data, a held record keeping its body with only its
stale and late flags able to rise, the record queue never refusing a record that was taken,
only late records dropped in the input stage, the ``Cfg.Pixels + 8`` cycle bound on the
wait for the update queue, a zero write pointer, no halt and no arming while bursts of an
earlier ring are open, W beats only for an offered AW, and equal copies of the sweep time.

Testbench
---------

``dv/unit/result/tb_result.sv`` drives ``bmb_result`` alone, with its own AXI slave and its own
model of the record check code, the readout words and the table. ``make test-result`` runs it
in the default and small builds. It checks the reset state and the snapshot rules, 384 random
records with table contents and ring contents compared record by record, the age limit at
the table and at commit, single-bit, double-bit and pixel-index faults injected in every
column, a wrong check code, a stuck address bit in one macro, a sweep with ages on both sides
of 16,384 and an uncorrectable entry, the marks on records waiting behind a stalled AW, an
SLVERR with its error log, the response watchdog with a late response after re-enabling, and
backpressure. In the backpressure case AWREADY is held low while a record is offered in
every cycle. The store must hold the estimator before it has taken 200 records and then
refuse it for 300 cycles with nothing counted in ``RING_DROP_FIFO``. The held record is then
marked late, and it must be taken in the same cycle, counted once in ``RING_DROP_FIFO`` with
one RESULT_OVERFLOW pulse. Once AWREADY rises, every record taken must be written in order,
and a late record offered with room must be kept. The store took 34 records before it held
the estimator in the default build and 48 in the small build (``make test-result``).
A burst then waits 2^25 + 100 cycles with ``WATCHDOG`` at 0, longer than a 25-bit cycle count
holds, and must time out in the cycle after ``WATCHDOG`` is set to 1,000. The long wait costs
about 100 s of run time per build in ``make test-result``.

Cases for the re-arm and the AXI channels follow. In the first, three one-record bursts wait
for held responses while ``ENABLE`` falls, rises, falls, rises and falls again 10 cycles
later. When the responses come, ``RING_WPTR`` must stay 0 in every cycle and ``RING_SENT``
must not move, and the next enable must write its first record to slot 0. In the second, a
burst times out with ``WATCHDOG`` at 20 and its response is withheld through two enables.
For 300 cycles after the second, no AW may go out, ``RING_WPTR`` must stay 0 and nothing may
halt. Once the response is released, the waiting record must be written to slot 0 with
``RING_WPTR`` at 1, ``RING_SENT`` up by 1 and nothing dropped. In the third, a SLVERR of the
previous ring's burst arrives during the re-arm and must leave the ring running with an
empty error log, and a SLVERR of the new ring's first burst must halt it with cause 2 and
that burst's AWADDR. The last case sends 40 records each to a slave that raises ``AWREADY``
only while ``WVALID`` is high, to one that holds ``WREADY`` low until an AW is offered, and
to one that does both, and every record must reach the ring in order.
