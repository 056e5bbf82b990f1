Registers and interrupts
========================

The register unit (``bmb_regs``) is a 32-bit APB4 slave. It holds the runtime
configuration, which goes to the other units as one struct (``ctrl_t``), shows their
counters and status, gives windows onto the per-pixel tables and the last-good table, keeps
the ECC error log and drives the accumulator's maintenance port and both error injections.
It also runs the host self-test and owns the interrupt queue behind ``irq_o``. The address
of every register, its reset value, its access and when a write takes effect are listed in
the register map of :doc:`interface`. This document describes how the registers behave.

The unit is split into modules:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``bmb_regs``
     - APB transfer, address decode, table windows
   * - ``bmb_regs_status``
     - read values of the identification, status, interrupt, ring and counter registers
   * - ``bmb_regs_port``
     - last-good table port, shared by ``LG`` reads and the self-test
   * - ``bmb_regs_config``
     - configuration registers from ``CTRL`` to ``RING_LEVEL`` and their range checks
   * - ``bmb_regs_tables``
     - ``OFFSET``, ``WALK`` and ``MAX_AGE`` flop tables
   * - ``bmb_regs_maint``
     - error log and its snapshot, maintenance requests and their bound, histogram and
       table injection
   * - ``bmb_inject_arm``
     - arm flag of one injection and its re-arm rule, one instance for each injection
   * - ``bmb_selftest``
     - the self-test sequence
   * - ``bmb_irq_queue``
     - event status, pending vectors and the 16-entry queue

Every transfer is decoded in its setup phase, and the read data, the error flag and the
write target are registered there. ``PRDATA``, ``PREADY`` and ``PSLVERR`` are driven by
flops, and so is ``irq_o``, so none of them depends on a port of the block in the same
cycle.
A value that only becomes known in the access phase, such as a table answer, is registered
first, and the transfer ends in the cycle after it. A read returns the value the register
had in the setup phase.

Bus behaviour
-------------

Most transfers take two cycles, the setup phase and one access cycle with ``PREADY`` high.
The others take wait states, as listed below, where ``t`` is the cycle of the setup phase and
``x`` the cycle in which the result store's answer arrives.

.. list-table::
   :header-rows: 1
   :widths: 45 17 38

   * - Transfer
     - Wait states
     - Why
   * - Read or write of any register not named below
     - 0
     -
   * - Read of ``LOSS`` or ``CONTEXT``
     - 1
     - The pixel index goes to the ingress or the fine estimator from the setup phase on,
       and the entry arrives one cycle later.
   * - Write of an idle-only register (``RW idle`` in the map), and a write of
       ``MAINT_CTRL`` with GO and WRITE set
     - 1
     - ``STATUS.IDLE`` is sampled in the first access cycle and decides ``PSLVERR`` in the
       next.
   * - Read of ``LG`` words 1 to 3, table port free
     - 0
     - The request goes to the table port in the setup phase, and the result store answers
       from its snapshot in the same cycle (``x = t``).
   * - Read of ``LG`` words 1 to 3, table port held by a self-test request
     - ``x - t``
     - The request is sent in the cycle after the self-test's request is answered, and the
       snapshot answers it in that cycle.
   * - Read of ``LG`` word 0
     - ``x - t``, at most 300
     - The table SRAM is read after the wrap sweep and any waiting record update, and the
       entry is corrected and checked on the way.

An answer is registered in the cycle it arrives, and ``PREADY`` is high in cycle ``x + 1``.
For example, a word-0 read set up in cycle 100 whose answer arrives in cycle 104 ends in
cycle 105 and takes four wait states.

While the block is in reset ``PREADY`` is low.

A transfer whose setup phase falls while the internal reset is asserted waits through the
reset. Because the unit did not decode that setup phase, its first access cycle after the
reset is used as a wait state in which the address is decoded again, and the transfer ends
in the cycle after it. It then behaves as any other transfer. A read returns the register's
value in the wait state (400 for ``COARSE_SHOTS`` straight after reset), ``PSLVERR`` follows
the rules below, and a write takes effect once. Every transfer in this situation takes one
wait state more than in the table above, so a ``LOSS`` read or an idle-only write takes two.
The same holds for a transfer whose access phase is cut by a reset.

A write takes effect in the cycle after its access phase. So a read that directly follows a
write sees the new value. Reads have no side effects, with three exceptions: a read of
``IRQ_VECTOR`` pops the interrupt queue, a read of ``ERRLOG_KIND`` takes the error log
snapshot, and a read of ``LG`` word 0 replaces the result store's table snapshot.
``PPROT`` is ignored, and so are address bits 1:0. Bits outside the fields of the map are
ignored on writes and read as zero.

A transfer ends with ``PSLVERR`` high, and a write then has no effect, when any of these
holds:

* the address is not in the map;
* a table index is at or above the table's size (``LOSS``, ``WINDOW``, ``OFFSET``, ``LG``,
  ``MAX_AGE`` and ``CONTEXT`` hold ``Cfg.Pixels`` entries, ``WALK`` holds 64);
* a write goes to a read-only register;
* a write has ``PSTRB`` other than ``4'hF``;
* a write goes to an idle-only register, or writes ``MAINT_CTRL`` with GO and WRITE set,
  while ``STATUS.IDLE`` is low (sampled in the first cycle of the access phase);
* a written value is out of range (see `Range checks`_);
* a write sets ``CTRL.ENABLE`` while the self-test runs;
* a write sets ``SELFTEST_CTRL.GO``, or writes ``MAINT_CTRL`` with GO and WRITE set, while
  ``CTRL.ENABLE`` is set.

``STATUS.IDLE`` is low while a frame or its estimation runs, and also while the self-test
runs. So no idle-only register can be written during the self-test. In a 128-pixel build
the index range of ``WINDOW`` and ``LG`` cannot be exceeded, because the address after the
last entry belongs to the next table (``OFFSET[0]`` and ``MAX_AGE[0]``).

Range checks
------------

A write of a value out of range ends with ``PSLVERR`` and changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Refused when
   * - ``COARSE_SHOTS``, ``GAP_SHOTS``, ``FINE_SHOTS``
     - the value is 0, or the new value plus the other two counts is 65,536 or more
   * - ``WINDOW_TICKS``
     - the value is above 16,384
   * - ``FINE_SPAN``
     - the value is 0 or above 8
   * - ``RING_BASE``
     - the ring is enabled, or the address is not a multiple of ``16 << RING_SIZE``
   * - ``RING_SIZE``
     - the ring is enabled, the value is below 4 or above 20, or the current ``RING_BASE``
       is not a multiple of ``16 << value``
   * - ``MAINT_CTRL``, ``MAINT_ADDR``, ``MAINT_DATA0`` to ``2``, ``MAINT_CHECK``
     - ``MAINT_STATUS.BUSY`` or ``MAINT_STATUS.PENDING`` is set, the self-test runs, or
       ``SELFTEST_STATUS.PENDING`` is set

Because both ring registers are checked against each other, ``RING_BASE`` is always aligned
to the ring's size. To move a small ring to a larger size at an address that is only aligned
for the small one, write the new base first (for example 0 or a suitably aligned address),
then the size.

Build values
------------

Software tells the builds apart by ``BUILD``. Next to the pixel count, the two bin counts
and the counter width it holds the fine bin width as a shift, FINE_TICKS_LOG2 in bits
27:24. We give a shift rather than a tick count because that is how a driver uses it. Fine
bin ``i`` of a window that starts at tick ``base`` begins at tick
``base + (i << FINE_TICKS_LOG2)``.

The reset value of ``FINE_SCALE`` is the background scale of :doc:`fine` (Background) at
the reset shot counts of 400 coarse and 1,200 fine shots, floored to Q0.16:

``FINE_SCALE = floor(65536 * 1200 * Cfg.FineBinTicks / (400 * 16384 / Cfg.CoarseBins))``

The value is computed when the RTL is elaborated, and a build whose value does not fit the
16 bits of the field fails to elaborate. The register does not follow later writes of
``COARSE_SHOTS`` or ``FINE_SHOTS``, so a host that changes a shot count writes
``FINE_SCALE`` by the same rule with its own counts.

.. list-table::
   :header-rows: 1
   :widths: 16 20 20 22 22

   * - Build
     - Fine bin (ticks)
     - Coarse bin (ticks)
     - ``BUILD``
     - ``FINE_SCALE`` at reset
   * - default
     - 1
     - 64
     - 0x000C_7880
     - 3,072
   * - small
     - 4
     - 128
     - 0x020A_6720
     - 6,144
   * - wide
     - 1
     - 64
     - 0x000E_7880
     - 3,072

Ring control
------------

``RING_CTRL.ENABLE`` starts and stops the result ring, which is described in
:doc:`result_store`. A write that changes ENABLE from 0 to 1 also sets ``RING_RPTR`` to 0 in
the same cycle, and the result store restarts its own pointers, so ``RING_WPTR`` reads 0
from that cycle on. A write of 1 while the ring is already enabled changes nothing. The host
writes ``RING_RPTR`` after it has consumed records. ``RING_LEVEL`` sets the threshold on
unread records. ``STATUS.RING_REARM`` reads 1 while the ring writer waits after an enable
for the responses of the earlier rings' bursts, as described in :doc:`result_store`
(Disabling and enabling).

Interrupts
----------

Each interrupt source ``s`` (the table in :doc:`interface`) has a one-cycle event input and
a sticky bit ``EVENT_STATUS[s]``, which every event sets. Sources 0 to 14 come from the other
units through the top level, and source 15 (SELF_TEST) from the self-test inside this unit.
The class of a vector follows from its source (``bmb_pkg::irq_class``): source 0 is a
threshold, sources 1 to 3 are overflows, 15 is the self-test and the rest, 4 to 14, are
errors. A vector ``{class, source}`` is
queued for an event when ``EVENT_ENABLE[s]`` is set and the status bit was clear before, or
is being cleared by a write in the same cycle. A storm of events therefore costs one queue
entry until the host clears the bit. An event of a disabled source sets its status bit but
queues nothing, and enabling the source later does not queue a vector for it.

Vectors do not go into the queue directly. Each source has a pending flag, and one pending
vector per cycle is offered to the queue, the lowest source number first. So several
sources that fire in the same cycle are queued in source order over the following cycles,
one cycle apart.

The queue holds 16 vectors, and ``irq_o`` is high while it is not empty. A read of
``IRQ_VECTOR`` returns the head with VALID set and removes it in its access phase.
``IRQ_STATUS.COUNT`` is the number of queued vectors. ``IRQ_STATUS.LOST`` is sticky and stays
set until the host writes 1 to bit 8.

Every vector is either queued or dropped with ``IRQ_STATUS.LOST`` set. The exact rule is:

* An event in cycle t marks its source pending from cycle t+1 on. The vector is offered to
  the queue in cycle t+1, or one cycle later for each lower-numbered pending source offered
  ahead of it. Unless lower sources are raised again in the meantime, that is at most 15
  cycles of waiting.
* The vector is offered once. It enters the queue if the queue holds fewer than 16 vectors
  at that cycle or a read of ``IRQ_VECTOR`` pops the head in that same cycle. Otherwise it is
  dropped and LOST is set. A vector is never held back to wait for room.
* A source holds at most one pending vector. An event that raises a second vector while the
  first is still pending (the host cleared the status bit in between) drops the second one
  and sets LOST.

For example, take a full queue and an event of a lone source in cycle 100, so its vector is
offered in cycle 101. If the access phase of an ``IRQ_VECTOR`` read falls in cycle 101 or
earlier, the vector is queued and ``COUNT`` is back at 16. If it falls in cycle 102 or
later, the vector is dropped, ``COUNT`` reads 15 after the pop and LOST is set.

Collisions are resolved like this:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - In one cycle
     - Outcome
   * - A vector is offered to a full queue and a read of ``IRQ_VECTOR`` pops it
     - Both happen. The pop frees the slot first, so the count stays 16 and nothing is lost.
   * - An event and a W1C write of its ``EVENT_STATUS`` bit
     - The set wins, so the bit stays 1, and a vector is queued. Otherwise a storm that
       meets the clear would silence the source for good.
   * - A vector is lost and the host writes 1 to ``IRQ_STATUS.LOST``
     - LOST stays set.
   * - A read of ``IRQ_VECTOR`` on an empty queue and a vector entering it
     - The read returns 0 (the queue was empty in its setup phase) and pops nothing, and the
       new vector stays queued.

A typical handler reads ``IRQ_VECTOR`` until VALID is 0, handles each source, and then
writes the handled sources' bits to ``EVENT_STATUS``. An event that arrives after the read
of its vector but before the clear is not queued again, so a handler that must not miss a
second occurrence clears the status bit before it services the source.

Error log
---------

The error log keeps the first ECC event of the accumulator since the log was last cleared:
its kind, bank, row, slice, syndrome, half, pixel and the frame number at that time. An
uncorrectable event (double or address) replaces a logged corrected event, and nothing
replaces a logged uncorrectable event. Any write to ``ERRLOG_KIND`` clears the whole log.
An event in the same cycle as the clear is logged.

The log is read through a snapshot, so that the six registers always describe one event. A
read of ``ERRLOG_KIND`` returns the live kind, slice and half and copies the rest of the log
into the snapshot in its setup phase. ``ERRLOG_BANK`` to ``ERRLOG_FRAME`` then read the
snapshot, even when a new event replaces the logged one in between. Reset and every write
to ``ERRLOG_KIND`` clear the snapshot's valid bit, and without a valid snapshot these five
registers read NO-SNAPSHOT (0x8000_0004). A handler therefore reads ``ERRLOG_KIND`` first,
then the other five, and finally writes ``ERRLOG_KIND`` to clear the log.

Maintenance
-----------

The maintenance registers give raw access to one accumulator word, through the port
described in :doc:`accumulator`. A request is started by writing ``MAINT_CTRL`` with GO set,
and WRITE and RAW select the operation. GO clears DONE and TIMEOUT and sets BUSY, and the
request is offered to the accumulator until it is taken. When the response arrives, BUSY
clears, DONE is set and the response's syndromes and flags are stored. A read also loads the
response's data and check bits into ``MAINT_DATA0`` to ``2`` and ``MAINT_CHECK``. A write
leaves them as written.

The ``MAINT`` registers can be written at any time, also while frames run, except while
``MAINT_STATUS.BUSY`` or ``MAINT_STATUS.PENDING`` is set, while the self-test runs, which uses
the same port, and while ``SELFTEST_STATUS.PENDING`` is set after a self-test timeout. A host
request that is still open when the self-test starts is finished first.

A write request, that is a ``MAINT_CTRL`` write with GO and WRITE set (normal or raw), is
also idle-only. While frames run every row of every bank holds a live histogram word, so a
write would change counts under the block. The write is refused with ``PSLVERR`` while
``STATUS.IDLE`` is low, which is sampled in the first cycle of the access phase as for the
other idle-only registers, and then starts nothing and changes no register. Read requests
(GO without WRITE) and writes of the other ``MAINT`` registers are taken while frames run,
and a read is answered within the bound below.

``STATUS.IDLE`` can be high between two frames while ``CTRL.ENABLE`` is set, and a frame
that started before the write reached the SRAM would lose the events it had counted in that
word. So a write request is also refused with ``PSLVERR`` while ``CTRL.ENABLE`` is set, as a
self-test GO is. A word written on an idle, disabled block stays in the SRAM and is part of
the next frame's histogram, so its counters and clip count add to that frame's. The host
waits for DONE before it sets ENABLE.

For example, to store a word with a wrong check byte on an idle block and read it back
through the decoder:

1. write ``MAINT_ADDR`` with the bank and row, ``MAINT_DATA0`` to ``2`` with the data and
   ``MAINT_CHECK`` with the check bits;
2. write ``MAINT_CTRL`` = 0x7 (GO, WRITE, RAW) and poll ``MAINT_STATUS`` until DONE;
3. write ``MAINT_CTRL`` = 0x1 (GO, read) and poll until DONE;
4. read ``MAINT_STATUS``, ``MAINT_SYNDROME`` and the data registers.

BUSY first reads 1 in the cycle after the access phase of the GO write, and the request is
offered from that cycle on. No other request can be open at the accumulator then, so it
takes the request in that first cycle and answers it within 24 cycles, under any traffic
(:doc:`accumulator`, Maintenance port). DONE reads 1 from the cycle after the response. So
DONE reads 1 at the latest 26 cycles after the access phase of the GO write, which is the
bound the host sees. For example, a GO write whose access phase is in cycle 100 is taken
in cycle 101, answered by cycle 125 and reads DONE from cycle 126 at the latest. A write
request has one wait state for its idle check, so its access phase takes two cycles, and
the cycles are counted from the second.

Request bound
~~~~~~~~~~~~~

A host request has the same bound as a self-test step, 8,192 cycles, counted from the first
cycle in which BUSY reads 1 as cycle 1. A request whose response arrives in its first 8,191
cycles completes as above. Otherwise it is abandoned in cycle 8,192, and from the next cycle
on ``MAINT_STATUS`` reads as in the table below. The WATCHDOG event (source 11) is raised in
that same next cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field of ``MAINT_STATUS``
     - After a timeout
   * - BUSY, DONE
     - 0 and 1
   * - TIMEOUT (bit 2)
     - 1, until the next GO
   * - PENDING (bit 3)
     - 1 while the abandoned request is still open at the accumulator
   * - CORRECTED, UNCORRECTABLE, ADDRESS
     - unchanged, as are ``MAINT_SYNDROME`` and the data and check registers

The abandoned request is closed by the same rule as an abandoned self-test step (see
`Late answers`_). A request the accumulator has not taken is withdrawn. A request it has
taken runs to its end there, and PENDING stays set until the first cycle in which
``maint_ready`` is high again. Its response changes no register, and the ``MAINT`` registers
refuse writes and a self-test waits in step 0 until PENDING has cleared. When the
accumulator had already answered, PENDING is set for one cycle at most.

For example, a GO write whose access phase is in cycle 100 makes BUSY read 1 from cycle
101. If no response has come by cycle 8,292 (cycle 8,192 of the bound), ``MAINT_STATUS``
reads 0x0000_0006, or 0x0000_000E while the request is still open, from cycle 8,293 on, and
the WATCHDOG vector is queued if the source is enabled. ``WATCHDOGS`` counts only the
engine watchdogs and does not change.

Injection
---------

The injection registers can be written at any time. Setting ``INJECT_CTRL.ARM`` makes the
accumulator alter the next write to the bank and row in ``INJECT_ADDR``, in the slice given
by ``INJECT_CTRL.SLICE``: the 39 bits of the macro word are XORed with ``INJECT_FLIP`` and
``INJECT_FLIP_HIGH``, and the check bits are computed over the address XORed with
``INJECT_FOLD``. When that write has happened, the accumulator reports it and ARM is
cleared. The accumulator needs its arm input low between two injections, so an ARM write in
the cycle that clears ARM reaches the accumulator one cycle later. ARM reads 1 from the
cycle after that write all the same, because it shows the pending arm, so an ARM that
reads 1 always means that the next write to the word will be altered.

The ``LG_INJECT`` registers do the same for the last-good table. With
``LG_INJECT_CTRL.ARM`` set, the result store alters the next write of the entry of
``LG_INJECT_CTRL.PIXEL`` in slice ``LG_INJECT_CTRL.SLICE``: the 64 bits of the table macro
word are XORed with ``LG_INJECT_FLIP`` and ``LG_INJECT_FLIP_HIGH``, and the check bits are
computed over the pixel index XORed with ``LG_INJECT_FOLD``. ARM is cleared by the result
store's report, with the same rule for an ARM write in that cycle.

While the self-test runs it drives both injections itself. An injection the host has armed
is held back and reaches the accumulator or the result store again when the self-test ends,
or after a timeout when ``SELFTEST_STATUS.PENDING`` has cleared (see `Self-test`_).

Per-pixel tables
----------------

``LOSS`` and ``WINDOW`` read the ingress tables of :doc:`ingress`, and ``CONTEXT`` reads the
fine estimator's context table (:doc:`fine`). A table read returns the entry before or after
a hardware update of the same cycle, never a mix. ``OFFSET`` and ``WALK`` are the fine
estimator's calibration tables, held here as flops and passed on in ``ctrl_t``.

``MAX_AGE`` holds a 14-bit maximum record age per pixel, also as flops (reset value 16,383),
and goes to the result store in ``ctrl_t.max_age``. A write can be made at any time and is
used by every age check from the cycle after it. The result store compares the age of a
record at commit and of a table entry at a word-0 read with it (:doc:`interface`, Record
age).

``LG`` reads the last-good table, which the result store owns together with its snapshot
and the error words (:doc:`interface`, Last-good table). The unit only forwards the pixel
and word of a read as one request on the table port and returns the one answer it gets.

Self-test
---------

A write of ``SELFTEST_CTRL`` with GO set, while ``STATUS.IDLE`` is high and ``CTRL.ENABLE``
is low, starts the self-test. It clears DONE and the pass bits, sets
``SELFTEST_STATUS.BUSY`` and ``STATUS.SELFTEST_BUSY``, and holds ``STATUS.IDLE`` low until it
ends, so the block cannot be enabled and no idle-only register can be written meanwhile.
GO also clears TIMEOUT and STEP. If a host maintenance request is still open, or
``MAINT_STATUS.PENDING`` or ``SELFTEST_STATUS.PENDING`` is set, the self-test waits until all
of them have cleared. It then
runs the 20 steps below, one request at a time. Each step waits for its response, and for a
write with a fault also for the injection report, before the next step starts.

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Step
     - Request
     - Expected answer
     - Pass bit
   * - 0
     - Maintenance write of the test pattern to bank 0 row 0, with one flipped bit (bit 0 of
       slice 0)
     -
     -
   * - 1
     - Maintenance read of bank 0 row 0
     - slice 0 corrected, no other flag, the pattern
     - CORRECTED
   * - 2
     - Write of the pattern to row 1 with bits 0 and 1 of slice 0 flipped
     -
     -
   * - 3
     - Read of row 1
     - slice 0 uncorrectable, no other flag
     - DOUBLE
   * - 4
     - Write of the pattern to row 2 with bit 0 of the folded address flipped
     -
     -
   * - 5
     - Read of row 2
     - slice 0 address error, no other flag
     - ADDRESS
   * - 6
     - Table write of entry 0 with a good record stamped ``TIMESTAMP``, bits 0 and 1 of
       slice 0 flipped
     -
     -
   * - 7
     - Table read of entry 0, word 0
     - CORRUPT
     - TABLE_CORRUPT
   * - 8
     - Table write of entry 1 with a good record stamped ``TIMESTAMP`` minus 16,384
     -
     -
   * - 9
     - Table read of entry 1, word 0
     - STALE
     - TABLE_STALE
   * - 10 to 12
     - Maintenance writes of zero to rows 0, 1 and 2
     -
     -
   * - 13 to 15
     - Reads of rows 0, 1 and 2
     - no flag, zero data
     - CLEARED
   * - 16, 17
     - Table invalidation of entries 0 and 1
     -
     -
   * - 18, 19
     - Table reads of entries 0 and 1, word 0
     - EMPTY
     - CLEARED

The histogram requests use bank 0 and slice 0 through the maintenance port with the
injection controls, and the table requests use the result store's table port and table
injection. The data comparison covers the build's data bits (70 in the default build). The
test pattern is 0xA5C3_5A3C_96E1_0F87_4B2D cut to those bits. The table records carry pixel
0 or 1, frame 0, CAUSE 0, one valid return (range 12,345 mm, intensity 321, confidence 24)
and the check code of ``bmb_pkg::record_check``. CLEARED is set only when all five of its
checks hold.

After the last step the self-test publishes the pass bits, sets DONE, clears BUSY and raises
the SELF_TEST event, all in one cycle. A fully passed self-test reads 0x0000_3F02 in
``SELFTEST_STATUS``. The host polls for DONE or waits for the SELF_TEST vector.

On an idle block the self-test is busy for 176 cycles (``make test-top-selftest``). Each
table request waits while the wrap sweep or a record update holds the table port, a word-0
read up to 300 cycles, so a self-test that meets a sweep takes longer. An ``LG`` read by the
host during the self-test is served between two of its requests.

Side effects:

* Bank 0 rows 0 to 2 of the histogram are zero afterwards, which is their cleared state.
  Each holds one coarse word of pixel 0 (half 0, word groups 0 to 2), and the coarse half is
  cleared after every peak search, so an idle block loses no counts.
* Last-good entries 0 and 1 are empty afterwards, and the result store's table snapshot
  belongs to entry 1. Their previous contents are lost.
* The histogram faults are found by maintenance reads, which report in their response
  only (:doc:`accumulator`, Maintenance port). They change neither ``ECC_CORRECTED``,
  ``ECC_UNCORRECTABLE`` nor the error log, and raise no ECC event.
* The corrupt table entry is counted in ``TABLE_UNCORRECTABLE`` and raises TABLE_ERROR when
  step 7 reads it, as any table read would. The two table writes add 2 to
  ``TABLE_UPDATES``.
* The SELF_TEST event is raised once per run.

Running the self-test twice back to back gives the same result (``make
test-top-selftest``).

Step bound and timeout
~~~~~~~~~~~~~~~~~~~~~~

Each step has a bound of 8,192 cycles. A step begins in the cycle after the previous step's
check, and step 0 in the first cycle in which BUSY reads 1, so the wait for an open host
maintenance request or for either PENDING bit counts against step 0. A step completes when its answer,
and for a write with a fault also the injection report, has arrived within its first 8,191
cycles. Otherwise the step is abandoned in its 8,192nd cycle, and the self-test ends as
after the last step: from the second cycle after the abandoned one, ``SELFTEST_STATUS``
reads as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field of ``SELFTEST_STATUS``
     - After a timeout
   * - BUSY, DONE
     - 0 and 1, set together with the pass bits
   * - TIMEOUT (bit 2)
     - 1
   * - STEP (bits 20:16)
     - the number of the abandoned step, 0 to 19
   * - pass bits
     - set only for a check whose steps all ran before the abandoned one and passed. The
       check the abandoned step belongs to and every later check read 0.
   * - PENDING (bit 3)
     - 1 while the abandoned request is still open at the accumulator or the result store,
       from the cycle after the abandoned step on

The steps belong to the checks as follows: CORRECTED steps 0 and 1, DOUBLE 2 and 3, ADDRESS
4 and 5, TABLE_CORRUPT 6 and 7, TABLE_STALE 8 and 9, CLEARED 10 to 19. The SELF_TEST event is
raised as at a normal end. TIMEOUT and STEP keep their values until the next GO, and read 0
after a self-test that ended normally. For example, a self-test whose step 6 gets no answer
reads 0x0006_0706 once PENDING has cleared (DONE, TIMEOUT, CORRECTED, DOUBLE, ADDRESS, step
6), and one that gets no answer in step 0 reads 0x0000_0006.

We chose the bound with a wide margin over the longest wait a working block can cause. A
table request waits at most 300 cycles behind the wrap sweep and the record updates
(:doc:`interface`, Last-good table). A maintenance request is answered within 24 cycles of
being taken under any traffic, a clear included, because its slot in every 16 cycles ranks
above a clear write (:doc:`accumulator`, Port priority). In step 0 the self-test also waits
for an open host request, which reads DONE within 26 cycles of its GO write. Note that a
host request that is abandoned itself takes the whole of step 0, so a self-test started
behind it times out in step 0 as well.

Late answers
~~~~~~~~~~~~

An abandoned request may still be open, and its answer can arrive after the timeout. The
register unit keeps the port for that request until it is closed, and drops its answer, so
that the answer is never taken for a later self-test step, a host maintenance request or an
``LG`` read:

* A maintenance request that the accumulator has not taken by the end of the abandoned step
  is withdrawn and never reaches it.
* A maintenance request that the accumulator has taken runs to its end there. The port is
  released in the first cycle in which ``maint_ready`` is high again, because the accumulator
  raises it in the cycle of its response (:doc:`accumulator`, Maintenance port). Until then
  PENDING is set and the ``MAINT`` registers refuse writes. The response changes no register.
* A table request stays in the table port until the result store has answered it, whether it
  was taken before the timeout or is taken later, and the answer is dropped. The port is
  also released when ``lg_req_ready`` is high again after the request was taken, because the
  result store holds it low up to and including the cycle of its answer (:doc:`result_store`,
  Last-good table). ``LG`` reads by the host wait behind it as behind any self-test request.

A late write therefore completes as its step would have done it. The self-test keeps its own
injection armed until PENDING clears, so a late write with a fault is stored with that fault,
and the injection report is dropped. A host injection stays held back until PENDING clears,
so it can neither alter the late write nor be cleared by its report. When the abandoned
request had already been answered, PENDING is set for one cycle at most.

A timeout leaves bank 0 rows 0 to 2 and last-good entries 0 and 1 as the steps before it
left them, test patterns and faults included, and the late write, if any, adds its own. Before
the block is enabled, the host waits for PENDING to clear and then runs the self-test again
until it passes, or writes zero to the three rows through ``MAINT``. Entries 0 and 1 keep
their contents (a test record, which may read as data, CORRUPT or STALE) until the block
writes new records for pixels 0 and 1. ``CTRL.ENABLE`` is not refused while PENDING is set,
so a unit that never answers cannot lock the block.

Testing the timeout
~~~~~~~~~~~~~~~~~~~

The timeout cannot be reached on a working block, so a testbench holds answers back by
forcing inputs inside ``u_regs`` that only the self-test or the host's maintenance logic
reads. The result store and the accumulator keep working, and every assertion of the design
stays on. The block has no switch for this.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Input in ``u_regs`` held at 0
     - Outcome
   * - ``u_selftest.maint_rsp_valid_i``, from GO on
     - Step 0 times out and the self-test reads 0x0000_0006. The accumulator has answered,
       so PENDING is set for one cycle.
   * - ``u_selftest.lg_rsp_valid_i``, from GO until after the timeout of step 6
     - Steps 0 to 5 pass, step 6 (a table write) times out, and the self-test reads
       0x0006_0706. The result store answers, the table port closes the request, and
       PENDING is never set.
   * - ``u_maint.maint_rsp_valid_i``, from GO on
     - The host request times out and ``MAINT_STATUS`` reads 0x0000_0006.

To reach a late write, the self-test's ``host_maint_busy_i`` is held at 1 from before GO and
released so that step 0 offers its request in the last cycle of its bound. The accumulator
takes the write in that cycle, the step is abandoned, and the write is done after the
timeout while PENDING is set. Once PENDING has cleared, a maintenance read of bank 0 row 0
must report slice 0 corrected with the syndrome of bit 0, because the self-test keeps its
injection armed for the late write. After each of these cases the block must work as
before: a host maintenance request and an ``LG`` read are answered, and the next self-test
passes.
