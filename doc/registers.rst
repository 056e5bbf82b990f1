Registers and interrupts
========================

The register unit (``bmb_regs``) is a 32-bit APB4 slave. It holds the runtime
configuration, which goes to the other units as one struct (``ctrl_t``), shows their
counters and status, gives windows onto the per-pixel tables, keeps the ECC error log and
drives the accumulator's maintenance port and error injection. It also owns the interrupt
queue behind ``irq_o``. The error log, maintenance and injection registers sit in
``bmb_regs_maint`` and the queue in ``bmb_irq_queue``.

Every transfer is decoded in its setup phase. The read data, the error flag and the write
target are registered there, so the access phase only drives flops. A read returns the
value the register had in the setup phase.

Bus behaviour
-------------

``PREADY`` is high in the access phase, so a transfer takes two cycles. The one exception is
a read of ``LOSS``, which takes one wait state: the pixel index goes to the ingress from the
setup phase on, and its count arrives one cycle later. While the block is in reset
``PREADY`` is low.

A transfer whose setup phase falls while the internal reset is asserted waits through the
reset. Because the unit did not decode that setup phase, its first access cycle after the
reset is used as a wait state in which the address is decoded again, and the transfer ends
in the cycle after it. It then behaves as any other transfer. A read returns the register's
value in the wait state (400 for ``COARSE_SHOTS`` straight after reset), ``PSLVERR`` follows
the rules below, and a write takes effect once. A ``LOSS`` read in this situation takes two
wait states. The same holds for a transfer whose access phase is cut by a reset.

A write takes effect in the cycle after its access phase. So a read that directly follows a
write sees the new value. Reads have no side effects, except that a read of ``IRQ_VECTOR``
pops the interrupt queue. ``PPROT`` is ignored, and so are address bits 1:0. Bits outside
the fields listed below are ignored on writes and read as zero.

A transfer ends with ``PSLVERR`` high, and a write then has no effect, when any of these
holds:

* the address is not in the map below;
* a table index is at or above the table's size (``LOSS``, ``WINDOW`` and ``OFFSET`` hold
  ``Cfg.Pixels`` entries, ``WALK`` holds 64);
* a write goes to a read-only register;
* a write has ``PSTRB`` other than ``4'hF``;
* a write goes to an idle-only register while ``STATUS.IDLE`` is low (sampled in the access
  phase);
* a written value is out of range (see `Range checks`_).

Register map
------------

Access: RW read/write, RO read-only, W1C write one to clear. "Idle" means the register can
only be written while ``STATUS.IDLE`` is high. "Ring off" means it can only be written while
``RING_CTRL.ENABLE`` is low.

.. list-table::
   :header-rows: 1
   :widths: 11 20 12 57

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ``ID``
     - RO
     - [31:0] 0x424D5443
   * - 0x004
     - ``BUILD``
     - RO
     - [7:0] ``Cfg.Pixels``, [11:8] log2 ``Cfg.CoarseBins``, [15:12] log2 ``Cfg.FineBins``,
       [20:16] ``Cfg.CounterBits``
   * - 0x008
     - ``CTRL``
     - RW
     - [0] ENABLE (0)
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] IDLE, [1] CLEARED, [3:2] PHASE (0 idle, 1 coarse, 2 gap, 3 fine), [4]
       RING_HALTED, [5] SELFTEST_BUSY, [27:16] FRAME
   * - 0x010
     - ``COARSE_SHOTS``
     - RW idle
     - [15:0] (400)
   * - 0x014
     - ``GAP_SHOTS``
     - RW idle
     - [15:0] (20)
   * - 0x018
     - ``FINE_SHOTS``
     - RW idle
     - [15:0] (1200)
   * - 0x01C
     - ``WINDOW_TICKS``
     - RW idle
     - [14:0] (16384)
   * - 0x020
     - ``SEQ_LIMIT``
     - RW
     - [15:0] (64)
   * - 0x024
     - ``MARKER_TIMEOUT``
     - RW
     - [23:0] cycles, 0 turns the timeout off (0)
   * - 0x028
     - ``TS_PRESCALE``
     - RW
     - [15:0] (4499)
   * - 0x02C
     - ``TIMESTAMP``
     - RO
     - [15:0]
   * - 0x030
     - ``WATCHDOG``
     - RW
     - [23:0] cycles, 0 turns the engine watchdogs and the ring response watchdog off
       (1000000)
   * - 0x040
     - ``PEAK_K``
     - RW idle
     - [7:0] Q4.4 (0x50)
   * - 0x044
     - ``PULSE_TAPS``
     - RW idle
     - [7:0] tap 0 (1), [15:8] tap 1 (2), [23:16] tap 2 (1), [31:24] tap 3 (0)
   * - 0x048
     - ``FINE_K``
     - RW idle
     - [7:0] Q4.4 (0x30)
   * - 0x04C
     - ``FINE_SCALE``
     - RW idle
     - [15:0] Q0.16 (3072)
   * - 0x050
     - ``FINE_SPAN``
     - RW idle
     - [3:0] bins (4)
   * - 0x060
     - ``IRQ_VECTOR``
     - RO, read pops
     - [3:0] SOURCE, [5:4] CLASS, [31] VALID. An empty queue reads 0 and pops nothing
   * - 0x064
     - ``IRQ_STATUS``
     - RO, [8] W1C
     - [4:0] COUNT (0 to 16), [8] LOST (sticky)
   * - 0x068
     - ``EVENT_STATUS``
     - W1C
     - [15:0] one sticky bit per source (0)
   * - 0x06C
     - ``EVENT_ENABLE``
     - RW
     - [15:0] one bit per source (0xFFFF)
   * - 0x080
     - ``RING_BASE``
     - RW ring off
     - [31:0] byte address (0)
   * - 0x084
     - ``RING_SIZE``
     - RW ring off
     - [4:0] log2 of the number of records (4)
   * - 0x088
     - ``RING_CTRL``
     - RW
     - [0] ENABLE (0)
   * - 0x08C
     - ``RING_WPTR``
     - RO
     - [20:0]
   * - 0x090
     - ``RING_RPTR``
     - RW
     - [20:0] (0)
   * - 0x094
     - ``RING_LEVEL``
     - RW
     - [20:0], 0 turns the threshold off (0)
   * - 0x098
     - ``RING_SENT``
     - RO
     - [31:0]
   * - 0x09C
     - ``RING_DROP_FULL``
     - RO
     - [31:0]
   * - 0x0A0
     - ``RING_DROP_FIFO``
     - RO
     - [31:0]
   * - 0x0A4
     - ``RING_DROP_AGE``
     - RO
     - [31:0] records dropped at commit for their age or a stale mark
   * - 0x0A8
     - ``RING_ERR_ADDR``
     - RO
     - [31:0] AWADDR of the burst that halted the ring
   * - 0x0AC
     - ``RING_ERR_CAUSE``
     - RO
     - [1:0] 0 none, 1 response timeout, 2 SLVERR, 3 DECERR. Cleared with ``RING_ERR_ADDR``
       when the ring is enabled
   * - 0x100 to 0x120
     - ``REJ_PARITY``, ``REJ_PIXEL``, ``REJ_WINDOW``, ``REJ_PHASE``, ``REJ_FINE``,
       ``ACCEPTED``, ``DROPPED``, ``MARKER_PARITY``, ``SHOTS_LOST``
     - RO
     - [31:0] ingress counters, in this order, 4 bytes apart
   * - 0x124 to 0x138
     - ``FRAMES``, ``DEGRADED_FRAMES``, ``TURNAROUND``, ``DEADLINE_MISSES``,
       ``ECC_CORRECTED``, ``ECC_UNCORRECTABLE``
     - RO
     - [31:0] sequencer and accumulator counters, in this order, 4 bytes apart
   * - 0x13C to 0x150
     - ``WATCHDOGS``, ``TABLE_UPDATES``, ``TABLE_CORRECTED``, ``TABLE_UNCORRECTABLE``,
       ``SWEEPS``, ``SWEEP_MARKED``
     - RO
     - [31:0] engine watchdog expiries, last-good table writes, corrected and uncorrectable
       table reads, wrap sweeps started, entries and records marked stale by the sweep
   * - 0x180
     - ``ERRLOG_KIND``
     - RW, any write clears the log
     - [1:0] KIND (0 empty, 1 corrected, 2 double, 3 address), [3:2] SLICE, [4] HALF
   * - 0x184
     - ``ERRLOG_BANK``
     - RO
     - [2:0]
   * - 0x188
     - ``ERRLOG_ROW``
     - RO
     - [10:0]
   * - 0x18C
     - ``ERRLOG_SYNDROME``
     - RO
     - [7:0]
   * - 0x190
     - ``ERRLOG_PIXEL``
     - RO
     - [6:0]
   * - 0x194
     - ``ERRLOG_FRAME``
     - RO
     - [11:0] ``STATUS.FRAME`` when the event was logged
   * - 0x1C0
     - ``MAINT_CTRL``
     - RW idle
     - [0] GO (write 1 to start, reads 0), [1] WRITE, [2] RAW (0)
   * - 0x1C4
     - ``MAINT_ADDR``
     - RW idle
     - [10:0] ROW, [18:16] BANK (0)
   * - 0x1C8
     - ``MAINT_DATA0``
     - RW idle
     - [31:0] data bits 31:0 (0)
   * - 0x1CC
     - ``MAINT_DATA1``
     - RW idle
     - [31:0] data bits 63:32 (0)
   * - 0x1D0
     - ``MAINT_DATA2``
     - RW idle
     - [15:0] data bits 79:64 (0)
   * - 0x1D4
     - ``MAINT_CHECK``
     - RW idle
     - [7:0] slice 0, [15:8] slice 1, [23:16] slice 2 check bits (0)
   * - 0x1D8
     - ``MAINT_STATUS``
     - RO
     - [0] BUSY, [1] DONE, [6:4] CORRECTED, [10:8] UNCORRECTABLE, [14:12] ADDRESS, one bit
       per slice
   * - 0x1DC
     - ``MAINT_SYNDROME``
     - RO
     - [7:0] slice 0, [15:8] slice 1, [23:16] slice 2
   * - 0x1E0
     - ``INJECT_CTRL``
     - RW
     - [0] ARM, [5:4] SLICE (0)
   * - 0x1E4
     - ``INJECT_ADDR``
     - RW
     - [10:0] ROW, [18:16] BANK (0)
   * - 0x1E8
     - ``INJECT_FLIP``
     - RW
     - [31:0] flip bits 31:0 of the 39-bit macro word (0)
   * - 0x1EC
     - ``INJECT_FLIP_HIGH``
     - RW
     - [6:0] flip bits 38:32 (0)
   * - 0x1F0
     - ``INJECT_FOLD``
     - RW
     - [13:0] flip of the folded address ``{bank, row}`` (0)
   * - 0x200
     - ``SELFTEST_CTRL``
     - RW idle
     - [0] GO (write 1 to start, reads 0)
   * - 0x204
     - ``SELFTEST_STATUS``
     - RO
     - [0] BUSY, [1] DONE, pass bits [8] CORRECTED, [9] DOUBLE, [10] ADDRESS, [11]
       TABLE_CORRUPT, [12] TABLE_STALE, [13] CLEARED (0)
   * - 0x210
     - ``LG_INJECT_CTRL``
     - RW
     - [0] ARM, [5:4] SLICE, [14:8] PIXEL (0)
   * - 0x214
     - ``LG_INJECT_FLIP``
     - RW
     - [31:0] flip bits 31:0 of the 64-bit table macro word (0)
   * - 0x218
     - ``LG_INJECT_FLIP_HIGH``
     - RW
     - [31:0] flip bits 63:32 (0)
   * - 0x21C
     - ``LG_INJECT_FOLD``
     - RW
     - [6:0] flip of the folded pixel index (0)
   * - 0x1000 + 4p
     - ``LOSS[p]``
     - RO, one wait state
     - [23:0] loss counter of pixel p
   * - 0x1400 + 8p
     - ``WINDOW[p]`` word 0
     - RO
     - [13:0] BASE0, [14] VALID0, [17:16] TAG
   * - 0x1404 + 8p
     - ``WINDOW[p]`` word 1
     - RO
     - [13:0] BASE1, [14] VALID1
   * - 0x1800 + 4p
     - ``OFFSET[p]``
     - RW idle
     - [15:0] signed Q8.8 ticks (0)
   * - 0x1C00 + 4i
     - ``WALK[i]``
     - RW idle
     - [15:0] signed Q8.8 ticks (0), i < 64
   * - 0x2000 + 16p + 4w
     - ``LG[p]`` word w
     - RO, word 0 waits
     - last-good entry of pixel p, see :doc:`interface` (Last-good table)
   * - 0x2800 + 4p
     - ``MAX_AGE[p]``
     - RW
     - [13:0] ticks (16383), used from the cycle after the write
   * - 0x3000 + 8p
     - ``CONTEXT[p]`` word 0
     - RO, one wait state
     - [23:0] AMBIENT of the pixel's last peak search
   * - 0x3004 + 8p
     - ``CONTEXT[p]`` word 1
     - RO, one wait state
     - [1:0] WIN_VALID, [3:2] TAG, [6:4] CAUSE, [7] SATURATED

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
     - ``MAINT_STATUS.BUSY`` is set

Because both ring registers are checked against each other, ``RING_BASE`` is always aligned
to the ring's size. To move a small ring to a larger size at an address that is only aligned
for the small one, write the new base first (for example 0 or a suitably aligned address),
then the size.

Ring control
------------

``RING_CTRL.ENABLE`` starts and stops the result ring, which is described in
:doc:`result_store`. A write that changes ENABLE from 0 to 1 also sets ``RING_RPTR`` to 0 in
the same cycle, and the result store restarts its own pointers, so ``RING_WPTR`` reads 0
from that cycle on. A write of 1 while the ring is already enabled changes nothing. The host
writes ``RING_RPTR`` after it has consumed records. ``RING_LEVEL`` sets the threshold on
unread records.

Interrupts
----------

Each interrupt source ``s`` (the table in :doc:`interface`) has a one-cycle event input and
a sticky bit ``EVENT_STATUS[s]``, which every event sets. A vector ``{class, source}`` is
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

Maintenance
-----------

The maintenance registers give raw access to one accumulator word, through the port
described in :doc:`accumulator`. They can be written only while ``STATUS.IDLE`` is high and
``MAINT_STATUS.BUSY`` is low. A request is started by writing ``MAINT_CTRL`` with GO set,
and WRITE and RAW select the operation. The request is held until the accumulator takes it,
and ``MAINT_STATUS.BUSY`` stays set until its response arrives. Then DONE is set and the
response's syndromes and flags are stored. A read also loads the response's data and check
bits into ``MAINT_DATA0`` to ``2`` and ``MAINT_CHECK``. A write leaves them as written.

For example, to store a word with a wrong check byte and read it back through the decoder:

1. write ``MAINT_ADDR`` with the bank and row, ``MAINT_DATA0`` to ``2`` with the data and
   ``MAINT_CHECK`` with the check bits;
2. write ``MAINT_CTRL`` = 0x7 (GO, WRITE, RAW) and poll ``MAINT_STATUS`` until DONE;
3. write ``MAINT_CTRL`` = 0x1 (GO, read) and poll until DONE;
4. read ``MAINT_STATUS``, ``MAINT_SYNDROME`` and the data registers.

Injection
---------

The injection registers can be written at any time. Setting ``INJECT_CTRL.ARM`` makes the
accumulator alter the next write to the bank and row in ``INJECT_ADDR``, in the slice given
by ``INJECT_CTRL.SLICE``: the 39 bits of the macro word are XORed with ``INJECT_FLIP`` and
``INJECT_FLIP_HIGH``, and the check bits are computed over the address XORed with
``INJECT_FOLD``. When that write has happened, the accumulator reports it and ARM is
cleared. The accumulator needs ARM low between two injections, so an ARM write in the cycle
that clears ARM takes effect one cycle later.

Per-pixel tables
----------------

``LOSS`` and ``WINDOW`` read the ingress tables of :doc:`ingress`. A table read returns the
entry before or after a hardware update of the same cycle, never a mix. ``OFFSET`` and
``WALK`` are the fine estimator's calibration tables, held here as flops and passed on in
``ctrl_t``.
