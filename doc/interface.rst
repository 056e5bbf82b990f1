Interface specification
=======================

Bamberg-TCSPC is seen from outside through five ports: two TDC event lanes, a shot-marker
input, a 128-bit AXI4 write master into a host-owned result ring, a 32-bit APB4 register
slave and one interrupt line. This document gives everything needed to drive and check the
block from those ports, including the complete register map. How the registers behave is
described in :doc:`registers`, the ring in :doc:`result_store`, and the algorithms that turn
histograms into records in :doc:`peak` and :doc:`fine`.

Clock and reset
---------------

The whole block runs on ``clk_i`` (450 MHz, 2.222 ns). All ports are sampled and driven on
its rising edge. There is no other clock and no clock-domain crossing.

``rst_ni`` is active low and asynchronous. Its assertion resets the block at once. Its
release is synchronized inside the block by two flops, so the logic leaves reset on the
second rising edge of ``clk_i`` after ``rst_ni`` goes high. The internal reset is asserted
at once when ``rst_ni`` falls. When ``rst_ni`` is already low at power-up, the flops are
forced by its level, which a simulator without an edge on ``rst_ni`` applies only at the
first rising edge of ``clk_i``, so the outputs below are defined from the first clock edge
on. While the internal reset is asserted:

* event lanes and markers are ignored and nothing is counted;
* ``pready_o`` is low, so an APB transfer waits and is not taken;
* ``m_axi_awvalid_o`` and ``m_axi_wvalid_o`` are low and ``m_axi_bready_o`` is low;
* ``irq_o`` is low.

Reset clears every counter, the interrupt queue, the window and context tables, the
per-pixel loss counters and every register to its reset value. The histogram SRAM is not
reset. After reset the sequencer clears both histogram halves (2,048 cycles in the default
build) and only then reports ``STATUS.CLEARED``. A frame can start only after that. Nothing
relies on the SRAM's power-up contents. The first cycle after reset is an ordinary cycle:
an APB access in it completes normally (with one more wait state when its setup phase fell
inside reset, because the address is then decoded again) and an event in it is checked and
counted (it is rejected as outside a phase, because no frame is running).

An outstanding AXI burst is abandoned by reset. The interconnect must be reset together
with the block.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``ev_valid_i[l]``
     - in
     - 2 x 1
     - Lane ``l`` carries an event this cycle
   * - ``ev_pixel_i[l]``
     - in
     - 2 x 7
     - Pixel index
   * - ``ev_time_i[l]``
     - in
     - 2 x 14
     - Arrival time in 125 ps ticks after the shot start
   * - ``ev_parity_i[l]``
     - in
     - 2 x 1
     - Even parity: the XOR of pixel, time and parity is 0
   * - ``mk_valid_i``
     - in
     - 1
     - A shot marker this cycle
   * - ``mk_seq_i``
     - in
     - 16
     - Shot sequence number
   * - ``mk_parity_i``
     - in
     - 1
     - Even parity over ``mk_seq_i`` and itself
   * - ``m_axi_aw*``
     - out
     - AXI4
     - Write address: ID 4 bits (always 0), address 32 bits, LEN 8, SIZE 3 (always 4),
       BURST 2 (always INCR), LOCK 0, CACHE 4'b0010, PROT 0, QOS 0
   * - ``m_axi_w*``
     - out
     - AXI4
     - Write data 128 bits, STRB 16 bits (all ones), LAST
   * - ``m_axi_b*``
     - in
     - AXI4
     - Write response (ID, RESP), BREADY out
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - Byte address, bits 1:0 ignored
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - Write data, strobes (must be 4'hF on writes), protection (ignored)
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - Read data, ready, error, each driven by a flop
   * - ``irq_o``
     - out
     - 1
     - High while the interrupt queue is not empty, driven by a flop

The event lanes have no ready. The TDC readout cannot wait, so the block takes two events
every cycle. There is no AXI read channel.

Events
------

An event on a lane is checked in the order below. The first check that fails rejects it and
increments that cause's counter. An event that passes every check is accepted and counted
in ``ACCEPTED``.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Check
     - Rejected when
     - Counter
   * - Parity
     - XOR of pixel, time and parity is 1
     - ``REJ_PARITY`` (event ``LANE_PARITY``)
   * - Pixel
     - pixel at or above the build's pixel count
     - ``REJ_PIXEL``
   * - Window
     - time at or above ``WINDOW_TICKS``
     - ``REJ_WINDOW``
   * - Phase
     - no coarse or fine phase is running, or the phase's half is still being cleared
     - ``REJ_PHASE``
   * - Fine window
     - in the fine phase, the time is in neither window of its pixel for this frame
     - ``REJ_FINE``

An accepted event becomes one increment of one histogram counter. In the coarse phase the
counter is coarse bin ``time >> (14 - log2(coarse bins))`` of the pixel (8 ns bins in the
default build). In the fine phase it is fine bin ``(time - base) >> log2(fine bin ticks)`` of
the window that holds the time, where window 0 is tested first. A fine bin is one tick
(125 ps) in the default and wide builds and four ticks (500 ps) in the small build, and a
window spans two coarse bins in every build. The two lanes are independent. Two
events of one cycle on the same counter both count, and their order is free.

An accepted event can still be lost inside the block when a lane's queue is full. Such a
loss is counted in ``DROPPED`` and in the pixel's ``LOSS`` counter, and raises the
``LANE_DROP`` event. Increments that a saturated counter cannot hold are also added to the
pixel's ``LOSS`` counter, once per frame and half, when the histogram is read out. The limit
is stated under `Bank conflicts`_.

Every word of a half is read out, or discarded, exactly once before the half takes events
again. A word that a readout cut short by a deadline or an abort does not deliver, and every
word of a half that an abort or a frame ended out of its coarse phase leaves unread, adds its
four counters and its clip count to its pixel's ``LOSS``. So for every pixel, accepted
events equal the delivered histogram counts plus ``LOSS``. For example, a fine bin of the
default build that took 8,998 events holds 4,095 of them and has clipped 4,903. When the
estimation is cut before that word is delivered, that bin adds 8,998 to ``LOSS`` (the word
adds its four counters and its clip count). When the word was delivered before the cut,
only its 4,903 clipped increments are added. ``LOSS`` saturates at 2^24 - 1, and the rule
holds only below that.

``LOSS`` counts only trusted values. A histogram word that is found uncorrectable, or with
an address error, while an increment is applied starts again from zero, counters and clip
count, before the increment is added. A word that the readout finds with such an error is
read out with its counters as read, but its clip count is not added to ``LOSS``, and a
discarded word with such an error adds nothing. A pixel whose readout meets such a word has
its record flagged with cause ECC. For a discarded word only the ECC event shows it. The rule
above holds for the pixel only with that word left out.

Shot markers
------------

A marker with bad parity is ignored and counted in ``MARKER_PARITY`` (event
``MARKER_PARITY``). A good marker starts a new shot. Events presented in the same cycle as
a marker belong to the new shot.

For each good marker the block computes ``d = (seq - previous good seq) mod 2^16``:

* ``d = 1`` is normal;
* ``2 <= d <= SEQ_LIMIT`` means ``d - 1`` shots were lost: they are added to
  ``SHOTS_LOST``, the frame is marked degraded and the ``SEQ_GAP`` event is raised;
* ``d = 0`` or ``d > SEQ_LIMIT`` (a backward jump or a forward jump beyond the limit) aborts
  the running frame.

The first good marker after reset has nothing to compare with and counts as normal.

Frames and phases
-----------------

A frame is ``COARSE_SHOTS`` coarse shots, ``GAP_SHOTS`` gap shots and ``FINE_SHOTS`` fine
shots (C, G and F, defaults 400, 20 and 1,200). When ``CTRL.ENABLE`` is set, the block is
cleared and no frame is running, the next good marker starts frame 0 after reset (frame
numbers count up by one per started frame and wrap at 12 bits). Its sequence number is the
frame's first sequence ``s0``. Every later marker has the index ``i = (seq - s0) mod 2^16``:

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Index
     - Phase
     - Events go to
   * - ``0 <= i < C``
     - coarse
     - coarse bins of half 0
   * - ``C <= i < C+G``
     - gap
     - rejected (``REJ_PHASE``); the coarse histograms are searched
   * - ``C+G <= i < C+G+F``
     - fine
     - fine bins of half 1, inside the pixel's two windows
   * - ``i >= C+G+F``
     - next frame
     - the next frame starts with ``s0 + C + G + F`` as its first sequence

Because boundaries are computed from ``s0``, a lost marker never moves a boundary. It only
marks the frame degraded. The peak search must finish before the first fine shot, and the
fine estimation of frame N runs during the coarse phase of frame N+1 and must finish before
its gap. A pixel that misses a deadline gets a record with cause ``DEADLINE``. The
sequencing rules in full, including disable, abort and the marker timeout, are in
:doc:`sequencer`.

Records
-------

Every pixel gets exactly one record per estimated frame, in pixel order, including pixels
with no target or an error. A record is 128 bits, written as one AXI beat, little-endian
(bit 0 of the record is bit 0 of the beat).

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 127:120
     - CHECK
     - Check code over bits 119:0
   * - 119:113
     - PIXEL
     - Pixel index
   * - 112:101
     - FRAME
     - Frame number (12 bits, wraps)
   * - 100:85
     - TIMESTAMP
     - Timestamp at the frame's first marker
   * - 84
     - DEGRADED
     - A shot of the frame was lost
   * - 83
     - SATURATED
     - A coarse or fine bin of the pixel reached the counter's maximum
   * - 82:80
     - CAUSE
     - 0 good, 1 ECC, 2 deadline, 3 sequence (frame aborted), 4 watchdog. Any non-zero cause
       marks the pixel invalid, and both returns are then zero
   * - 79:40
     - RETURN1
     - Second return, same layout as RETURN0
   * - 39:0
     - RETURN0
     - Strongest return

A return is 40 bits:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 39
     - VALID
     - A return is present
   * - 38
     - MERGED
     - Two peaks closer than the centroid span were reported as one
   * - 37:19
     - RANGE
     - Range in millimeters (saturates at 524,287)
   * - 18:6
     - INTENSITY
     - Background-subtracted counts under the peak (saturates at 8,191)
   * - 5:0
     - CONFIDENCE
     - Signal-to-noise in eighths of an octave (0 to 63)

The check code is a CRC-8 with polynomial 0x2F, initial value 0xFF and final XOR 0xFF,
computed over bits 119 down to 0 one bit at a time, most significant first (the AUTOSAR
CRC-8H2F parameters applied to a 120-bit message). For example, a record whose bits 119:0
are all zero has the check code 0x05.

The internal channel structs (``bmb_pkg``) are the same fields: ``rec_body_t`` is bits
119:0 and ``record_t`` the whole record.

Result ring
-----------

Records are written into a host ring of ``2^RING_SIZE`` slots of 16 bytes at
``RING_BASE``, which must be aligned to the ring's size in bytes. Record slots are filled
in order. ``RING_WPTR`` counts records whose every beat has an OKAY response, and the host
advances ``RING_RPTR`` as it consumes them. Both are 21-bit counters that wrap at 2^21, and
slot ``p mod 2^RING_SIZE`` holds record ``p``. A burst holds the records committed into one
aligned group of 16 slots, and its AW transfer is offered at most 32 cycles after its first
record was committed (see `Record age`_). So a burst never crosses a 4 KB boundary or the
ring's end. Up to four bursts are outstanding. Details,
including the full ring and error responses, are in :doc:`result_store`.

Interrupts
----------

Each interrupt source has a sticky bit in ``EVENT_STATUS``. An event of a source sets its
bit. When the bit was clear before, or is being cleared by a write in the same cycle, a
vector is pushed into the 16-entry interrupt queue, unless the source is disabled in
``EVENT_ENABLE``. A storm of events therefore costs one queue entry, and an event that
meets its own clear is never lost. ``irq_o`` is high while the queue is not empty, and a
read of ``IRQ_VECTOR`` pops the head.

.. list-table::
   :header-rows: 1
   :widths: 10 30 15 45

   * - Source
     - Name
     - Class
     - Raised when
   * - 0
     - RING_THRESHOLD
     - threshold
     - unread records reach ``RING_LEVEL`` (rising edge)
   * - 1
     - RING_OVERFLOW
     - overflow
     - a record is dropped because the ring is full
   * - 2
     - RESULT_OVERFLOW
     - overflow
     - a record is dropped because the record queue is full (AXI stalled) and the frames
       cannot wait for it
   * - 3
     - LANE_DROP
     - overflow
     - an accepted event is dropped at a full lane queue
   * - 4
     - RING_ERROR
     - error
     - an AXI response is SLVERR or DECERR, or a response has not come within ``WATCHDOG``
       cycles
   * - 5
     - LANE_PARITY
     - error
     - an event with bad parity
   * - 6
     - MARKER_PARITY
     - error
     - a marker with bad parity
   * - 7
     - SEQ_GAP
     - error
     - shots lost between two markers
   * - 8
     - FRAME_ABORT
     - error
     - a sequence jump aborted the frame
   * - 9
     - ECC_UNCORRECTABLE
     - error
     - a double-bit or address error in the histogram SRAM
   * - 10
     - DEADLINE
     - error
     - the peak search or the fine estimation missed its deadline
   * - 11
     - WATCHDOG
     - error
     - the watchdog of the peak search or the fine estimator expired, or a host maintenance
       request passed its bound
   * - 12
     - MARKER_TIMEOUT
     - error
     - no marker within ``MARKER_TIMEOUT`` cycles during a frame
   * - 13
     - ECC_CORRECTED
     - error
     - a single-bit error was corrected in the histogram SRAM or the last-good table
   * - 14
     - TABLE_ERROR
     - error
     - an uncorrectable or address error in the last-good table, found by a read or the sweep,
       or a wrong record check code found by a word-0 read
   * - 15
     - SELF_TEST
     - self-test
     - the self-test completed

The class codes are 0 threshold, 1 overflow, 2 error and 3 self-test. Several events in one
cycle are queued in source order over the following cycles. A vector that meets a full
queue is dropped and sets ``IRQ_STATUS.LOST``, except that a push and a pop in the same
cycle both take place.

Register map
------------

Every register is 32 bits wide at a word-aligned byte offset on the APB slave. Access: RW
read/write, RO read-only, W1C write one to clear. "Idle" means the register can only be
written while ``STATUS.IDLE`` is high, and "ring off" means only while
``RING_CTRL.ENABLE`` is low. A write takes effect in the cycle after its access phase ("next
cycle" in the last column), and the column also says what the write starts. Fields are
given as bits, name and reset value. Bits outside the listed fields read as zero and are
ignored on writes. The bus timing, the PSLVERR rules and the behaviour behind the registers
are described in :doc:`registers`.

.. list-table::
   :header-rows: 1
   :widths: 11 18 10 41 20

   * - Address
     - Name
     - Access
     - Fields (reset value)
     - Write takes effect
   * - 0x000
     - ``ID``
     - RO
     - [31:0] 0x424D5443
     - not writable
   * - 0x004
     - ``BUILD``
     - RO
     - [7:0] ``Cfg.Pixels``, [11:8] log2 ``Cfg.CoarseBins``, [15:12] log2 ``Cfg.FineBins``,
       [20:16] ``Cfg.CounterBits``, [27:24] FINE_TICKS_LOG2, log2 ``Cfg.FineBinTicks``
     - not writable
   * - 0x008
     - ``CTRL``
     - RW
     - [0] ENABLE (0)
     - next cycle. Setting ENABLE is refused while the self-test runs
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] IDLE, [1] CLEARED, [3:2] PHASE (0 idle, 1 coarse, 2 gap, 3 fine), [4]
       RING_HALTED, [5] SELFTEST_BUSY, [6] RING_REARM, [27:16] FRAME. All zero in reset,
       IDLE and CLEARED set after the power-up clear
     - not writable
   * - 0x010
     - ``COARSE_SHOTS``
     - RW idle
     - [15:0] (400)
     - next cycle
   * - 0x014
     - ``GAP_SHOTS``
     - RW idle
     - [15:0] (20)
     - next cycle
   * - 0x018
     - ``FINE_SHOTS``
     - RW idle
     - [15:0] (1200)
     - next cycle
   * - 0x01C
     - ``WINDOW_TICKS``
     - RW idle
     - [14:0] (16384)
     - next cycle
   * - 0x020
     - ``SEQ_LIMIT``
     - RW
     - [15:0] (64)
     - next cycle
   * - 0x024
     - ``MARKER_TIMEOUT``
     - RW
     - [23:0] cycles, 0 turns the timeout off (0)
     - next cycle
   * - 0x028
     - ``TS_PRESCALE``
     - RW
     - [15:0] (4499)
     - next cycle
   * - 0x02C
     - ``TIMESTAMP``
     - RO
     - [15:0] (0, then counting)
     - not writable
   * - 0x030
     - ``WATCHDOG``
     - RW
     - [23:0] cycles, 0 turns the engine watchdogs and the ring response watchdog off
       (1000000)
     - next cycle
   * - 0x040
     - ``PEAK_K``
     - RW idle
     - [7:0] Q4.4 (0x50)
     - next cycle
   * - 0x044
     - ``PULSE_TAPS``
     - RW idle
     - [7:0] tap 0 (1), [15:8] tap 1 (2), [23:16] tap 2 (1), [31:24] tap 3 (0)
     - next cycle
   * - 0x048
     - ``FINE_K``
     - RW idle
     - [7:0] Q4.4 (0x30)
     - next cycle
   * - 0x04C
     - ``FINE_SCALE``
     - RW idle
     - [15:0] Q0.16 (set by the build, see :doc:`registers`, Build values). Fine shots
       times fine bin width over coarse shots times coarse bin width, which scales the
       coarse ambient to one fine bin
     - next cycle
   * - 0x050
     - ``FINE_SPAN``
     - RW idle
     - [3:0] bins (4)
     - next cycle
   * - 0x060
     - ``IRQ_VECTOR``
     - RO, read pops
     - [3:0] SOURCE, [5:4] CLASS, [31] VALID (0). An empty queue reads 0 and pops nothing
     - not writable
   * - 0x064
     - ``IRQ_STATUS``
     - RO, [8] W1C
     - [4:0] COUNT (0 to 16), [8] LOST (sticky) (0)
     - next cycle
   * - 0x068
     - ``EVENT_STATUS``
     - W1C
     - [15:0] one sticky bit per source (0)
     - next cycle. An event in the same cycle wins
   * - 0x06C
     - ``EVENT_ENABLE``
     - RW
     - [15:0] one bit per source (0xFFFF)
     - next cycle
   * - 0x080
     - ``RING_BASE``
     - RW ring off
     - [31:0] byte address (0)
     - next cycle
   * - 0x084
     - ``RING_SIZE``
     - RW ring off
     - [4:0] log2 of the number of records (4)
     - next cycle
   * - 0x088
     - ``RING_CTRL``
     - RW
     - [0] ENABLE (0)
     - next cycle. Enabling also sets ``RING_RPTR`` and ``RING_WPTR`` to 0
   * - 0x08C
     - ``RING_WPTR``
     - RO
     - [20:0] (0)
     - not writable
   * - 0x090
     - ``RING_RPTR``
     - RW
     - [20:0] (0)
     - next cycle
   * - 0x094
     - ``RING_LEVEL``
     - RW
     - [20:0], 0 turns the threshold off (0)
     - next cycle
   * - 0x098
     - ``RING_SENT``
     - RO
     - [31:0] (0)
     - not writable
   * - 0x09C
     - ``RING_DROP_FULL``
     - RO
     - [31:0] (0)
     - not writable
   * - 0x0A0
     - ``RING_DROP_FIFO``
     - RO
     - [31:0] records dropped because the record queue was full when the frames could not
       wait for them (0)
     - not writable
   * - 0x0A4
     - ``RING_DROP_AGE``
     - RO
     - [31:0] records dropped at commit for their age or a stale mark (0)
     - not writable
   * - 0x0A8
     - ``RING_ERR_ADDR``
     - RO
     - [31:0] AWADDR of the burst that halted the ring (0)
     - not writable
   * - 0x0AC
     - ``RING_ERR_CAUSE``
     - RO
     - [1:0] 0 none, 1 response timeout, 2 SLVERR, 3 DECERR (0). Cleared with
       ``RING_ERR_ADDR`` when the ring is enabled
     - not writable
   * - 0x100 to 0x120
     - ``REJ_PARITY``, ``REJ_PIXEL``, ``REJ_WINDOW``, ``REJ_PHASE``, ``REJ_FINE``,
       ``ACCEPTED``, ``DROPPED``, ``MARKER_PARITY``, ``SHOTS_LOST``
     - RO
     - [31:0] ingress counters, in this order, 4 bytes apart (0)
     - not writable
   * - 0x124 to 0x138
     - ``FRAMES``, ``DEGRADED_FRAMES``, ``TURNAROUND``, ``DEADLINE_MISSES``,
       ``ECC_CORRECTED``, ``ECC_UNCORRECTABLE``
     - RO
     - [31:0] sequencer and accumulator counters, in this order, 4 bytes apart (0)
     - not writable
   * - 0x13C to 0x150
     - ``WATCHDOGS``, ``TABLE_UPDATES``, ``TABLE_CORRECTED``, ``TABLE_UNCORRECTABLE``,
       ``SWEEPS``, ``SWEEP_MARKED``
     - RO
     - [31:0] engine watchdog expiries, last-good table writes, corrected and uncorrectable
       table reads, wrap sweeps started, entries and records marked stale by the sweep, in
       this order, 4 bytes apart (0)
     - not writable
   * - 0x154
     - ``TABLE_CHECK_ERRORS``
     - RO
     - [31:0] word-0 reads that found a wrong record check code after correction (0)
     - not writable
   * - 0x180
     - ``ERRLOG_KIND``
     - RW, any write clears the log, a read takes the snapshot
     - [1:0] KIND (0 empty, 1 corrected, 2 double, 3 address), [3:2] SLICE, [4] HALF (0)
     - next cycle. Clears the log and the snapshot
   * - 0x184
     - ``ERRLOG_BANK``
     - RO, from the snapshot
     - [2:0] (NO-SNAPSHOT, 0x80000004)
     - not writable
   * - 0x188
     - ``ERRLOG_ROW``
     - RO, from the snapshot
     - [10:0] (NO-SNAPSHOT)
     - not writable
   * - 0x18C
     - ``ERRLOG_SYNDROME``
     - RO, from the snapshot
     - [7:0] (NO-SNAPSHOT)
     - not writable
   * - 0x190
     - ``ERRLOG_PIXEL``
     - RO, from the snapshot
     - [6:0] (NO-SNAPSHOT)
     - not writable
   * - 0x194
     - ``ERRLOG_FRAME``
     - RO, from the snapshot
     - [11:0] ``STATUS.FRAME`` when the event was logged (NO-SNAPSHOT)
     - not writable
   * - 0x1C0
     - ``MAINT_CTRL``
     - RW, idle with GO and WRITE
     - [0] GO (write 1 to start, reads 0), [1] WRITE, [2] RAW (0)
     - next cycle. GO starts a request. A write with GO and WRITE set is idle-only and is
       refused while ``CTRL.ENABLE`` is set, because every histogram row is live while frames
       run
   * - 0x1C4
     - ``MAINT_ADDR``
     - RW
     - [10:0] ROW, [18:16] BANK (0)
     - next cycle
   * - 0x1C8
     - ``MAINT_DATA0``
     - RW
     - [31:0] data bits 31:0 (0)
     - next cycle
   * - 0x1CC
     - ``MAINT_DATA1``
     - RW
     - [31:0] data bits 63:32 (0)
     - next cycle
   * - 0x1D0
     - ``MAINT_DATA2``
     - RW
     - [15:0] data bits 79:64 (0)
     - next cycle
   * - 0x1D4
     - ``MAINT_CHECK``
     - RW
     - [7:0] slice 0, [15:8] slice 1, [23:16] slice 2 check bits (0)
     - next cycle
   * - 0x1D8
     - ``MAINT_STATUS``
     - RO
     - [0] BUSY, [1] DONE, [2] TIMEOUT, [3] PENDING, [6:4] CORRECTED, [10:8]
       UNCORRECTABLE, [14:12] ADDRESS, one bit per slice (0). TIMEOUT says that the request
       was abandoned after 8,192 cycles, PENDING that it is still open at the accumulator
     - not writable
   * - 0x1DC
     - ``MAINT_SYNDROME``
     - RO
     - [7:0] slice 0, [15:8] slice 1, [23:16] slice 2 (0)
     - not writable
   * - 0x1E0
     - ``INJECT_CTRL``
     - RW
     - [0] ARM, [5:4] SLICE (0)
     - next cycle. An ARM write that meets the clear of ARM reads 1 from the next cycle
       and reaches the unit one cycle later
   * - 0x1E4
     - ``INJECT_ADDR``
     - RW
     - [10:0] ROW, [18:16] BANK (0)
     - next cycle
   * - 0x1E8
     - ``INJECT_FLIP``
     - RW
     - [31:0] flip bits 31:0 of the 39-bit macro word (0)
     - next cycle
   * - 0x1EC
     - ``INJECT_FLIP_HIGH``
     - RW
     - [6:0] flip bits 38:32 (0)
     - next cycle
   * - 0x1F0
     - ``INJECT_FOLD``
     - RW
     - [13:0] flip of the folded address ``{bank, row}`` (0)
     - next cycle
   * - 0x200
     - ``SELFTEST_CTRL``
     - RW idle
     - [0] GO (write 1 to start, reads 0) (0)
     - next cycle. GO starts the self-test
   * - 0x204
     - ``SELFTEST_STATUS``
     - RO
     - [0] BUSY, [1] DONE, [2] TIMEOUT, [3] PENDING, pass bits [8] CORRECTED, [9] DOUBLE,
       [10] ADDRESS, [11] TABLE_CORRUPT, [12] TABLE_STALE, [13] CLEARED, [20:16] STEP (0).
       TIMEOUT and STEP give the step abandoned after 8,192 cycles, PENDING that its request
       is still open
     - not writable
   * - 0x210
     - ``LG_INJECT_CTRL``
     - RW
     - [0] ARM, [5:4] SLICE, [14:8] PIXEL (0)
     - next cycle. An ARM write that meets the clear of ARM reads 1 from the next cycle
       and reaches the unit one cycle later
   * - 0x214
     - ``LG_INJECT_FLIP``
     - RW
     - [31:0] flip bits 31:0 of the 64-bit table macro word (0)
     - next cycle
   * - 0x218
     - ``LG_INJECT_FLIP_HIGH``
     - RW
     - [31:0] flip bits 63:32 (0)
     - next cycle
   * - 0x21C
     - ``LG_INJECT_FOLD``
     - RW
     - [6:0] flip of the folded pixel index (0)
     - next cycle
   * - 0x1000 + 4p
     - ``LOSS[p]``
     - RO, one wait state
     - [23:0] loss counter of pixel p (0)
     - not writable
   * - 0x1400 + 8p
     - ``WINDOW[p]`` word 0
     - RO
     - [13:0] BASE0, [14] VALID0, [17:16] TAG (0)
     - not writable
   * - 0x1404 + 8p
     - ``WINDOW[p]`` word 1
     - RO
     - [13:0] BASE1, [14] VALID1 (0)
     - not writable
   * - 0x1800 + 4p
     - ``OFFSET[p]``
     - RW idle
     - [15:0] signed Q8.8 ticks (0)
     - next cycle
   * - 0x1C00 + 4i
     - ``WALK[i]``
     - RW idle
     - [15:0] signed Q8.8 ticks (0), i < 64
     - next cycle
   * - 0x2000 + 16p + 4w
     - ``LG[p]`` word w
     - RO, word 0 waits
     - last-good entry of pixel p, see `Last-good table`_. After reset word 0 reads EMPTY
       and words 1 to 3 read NO-SNAPSHOT
     - not writable
   * - 0x2800 + 4p
     - ``MAX_AGE[p]``
     - RW
     - [13:0] ticks (16383)
     - next cycle, for every age check from then on
   * - 0x3000 + 8p
     - ``CONTEXT[p]`` word 0
     - RO, one wait state
     - [23:0] AMBIENT of the pixel's last peak search
     - not writable
   * - 0x3004 + 8p
     - ``CONTEXT[p]`` word 1
     - RO, one wait state
     - [1:0] WIN_VALID, [3:2] TAG, [6:4] CAUSE, [7] SATURATED
     - not writable

The per-pixel tables hold ``Cfg.Pixels`` entries (p below the build's pixel count). After
reset the context table is invalid, so ``CONTEXT`` has no defined value until the first peak
search has written the pixel's entry.

Aborted frames and watchdogs
----------------------------

Every pixel of an aborted frame gets exactly one record with CAUSE 3 (sequence), in pixel
order, with both returns zero. The records carry the aborted frame's number and timestamp
and its degraded flag. They follow the records of any estimation that was under way when
the frame was aborted.

The peak search and the fine estimator each have a watchdog. While the engine is busy, a
counter counts the cycles since the engine last made progress (took a scan word or put out
a context entry or a record). When it reaches ``WATCHDOG`` (0 turns the watchdogs off), the
pixel in progress is given up. Its record says CAUSE 4 (watchdog), or for the peak search
its context entry has no windows and cause watchdog, so that the pixel's record of the next
estimation says CAUSE 4. The engine drops the rest of that pixel's scan words and goes on
with the next pixel. ``WATCHDOGS`` counts each expiry and the WATCHDOG event fires. Every
pixel still gets exactly one record.

Record age
----------

The block's timestamp is a 16-bit counter, 0 after reset, that advances once every
``TS_PRESCALE + 1`` cycles and wraps. It can be read in ``TIMESTAMP``. The age of a record
or table entry is ``(TIMESTAMP - its timestamp) mod 2^16``. Each pixel has a maximum age
``MAX_AGE[p]`` of 14 bits (reset value 16,383).

The wrap sweep starts each time the timestamp crosses a multiple of 32,768 ticks. It marks
as stale every table entry, every record waiting in the result store and every frame
timestamp held for a frame still being processed whose age is 16,384 ticks or more. A
marked item stays marked, so an age can never wrap back to a small value unnoticed. A
record of a marked frame, or a marked record, is never sent and never enters the last-good
table.

A record is committed when the ring writer moves it into a burst. Ring slots are given out
at commit, and a record's AW transfer is offered at most 32 cycles after its commit. At
commit a record whose age is above its pixel's ``MAX_AGE``, or that is marked stale, is
dropped, takes no slot and is counted in ``RING_DROP_AGE``. So no record leaves the block
older than its maximum age at commit.

Last-good table
---------------

The last-good table holds, for each pixel, the newest record with CAUSE 0 that the block
produced and that was not marked stale. Reset empties every entry. The host reads an entry
through four APB words at ``LG[p]``. A read of word 0 reads the entry from the table,
corrects it, checks it and captures the result in a snapshot tagged with the pixel. Words 1
to 3 of the same pixel then come from that snapshot, so the four words always belong to one
entry even when the table is updated between the reads.

Data words carry the record without its PIXEL field, 31 bits per word, with bit 31 clear.
With ``P = {record[127:120], record[112:0]}`` (121 bits), word ``w`` holds
``P[31w+30 : 31w]`` in bits 30:0 (word 3 holds ``P[120:93]`` in bits 27:0 and zero above).
An error word has bit 31 set, which no data word has:

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Word
     - Value
     - Returned when
   * - EMPTY
     - 0x8000_0001
     - the entry has not been written since reset, or was emptied by the self-test
   * - STALE
     - 0x8000_0002
     - the entry is marked stale by the sweep, or its age is above ``MAX_AGE[p]``
   * - CORRUPT
     - 0x8000_0003
     - the entry has an uncorrectable or address error, or its record check code is wrong
   * - NO-SNAPSHOT
     - 0x8000_0004
     - a read of word 1 to 3 when the snapshot is not valid or belongs to another pixel

The checks are made in the order of the table, and the first that holds decides, except
that an entry with an uncorrectable or address error reads CORRUPT even when its garbled
timestamp would make it look too old, because its age cannot be known. An entry marked stale
by the sweep reads STALE in every case. An entry
that reads EMPTY, STALE or CORRUPT on word 0 returns the same error word on words 1 to 3 of
the same pixel. Reset clears the snapshot's valid bit, so after reset words 1 to 3 of every
pixel read NO-SNAPSHOT. A read of word 0 of another pixel replaces the snapshot. A read of
word 0 keeps ``PREADY`` low until the cycle after the entry has been read, at most 300
cycles, because the sweep has priority on the table port. Words 1 to 3 take no wait state,
except while a self-test request holds the table port (:doc:`registers`, Bus behaviour).

A word-0 read that returns CORRUPT counts in ``TABLE_UNCORRECTABLE`` when a slice is
uncorrectable or has an address error, and otherwise, because the record check code is wrong
after correction, in ``TABLE_CHECK_ERRORS``. Either raises TABLE_ERROR. So every CORRUPT
answer of a word-0 read is counted exactly once, and a read with a corrected slice and a
wrong check code also counts in ``TABLE_CORRECTED``.

The error log follows the same rule. A read of ``ERRLOG_KIND`` captures the whole log in a
snapshot, and the other ``ERRLOG_*`` registers read from it. Without a valid snapshot they
read NO-SNAPSHOT. Reset and every write to ``ERRLOG_KIND`` clear the snapshot's valid bit.

Self-test
---------

The host starts the self-test by writing ``SELFTEST_CTRL.GO`` while ``STATUS.IDLE`` is high
and ``CTRL.ENABLE`` is low. Otherwise the write ends with ``PSLVERR``. While it runs,
``STATUS.IDLE`` is low, ``SELFTEST_STATUS.BUSY`` is high and writes that set
``CTRL.ENABLE`` are refused with ``PSLVERR``. The self-test:

1. writes histogram bank 0, rows 0, 1 and 2 of slice 0 with a single-bit, a double-bit and
   a folded-address fault (through the maintenance port and the injection controls), reads
   each back through the decoder and expects corrected, uncorrectable and address results;
2. writes last-good entry 0 with a double-bit fault and expects CORRUPT on its word 0;
3. writes last-good entry 1 with a good record whose timestamp is 16,384 ticks old and
   expects STALE on its word 0;
4. writes zero to the three histogram words and reads them back as zero, and empties the
   two table entries and expects EMPTY.

It then sets one pass bit per check in ``SELFTEST_STATUS``, sets DONE, clears BUSY and
raises the SELF_TEST event. Each step has a bound of 8,192 cycles. A step whose answer has
not come by then ends the self-test early in the same way, with ``SELFTEST_STATUS.TIMEOUT``
set, the step's number in STEP and the pass bits of its check and of every later check
clear. PENDING stays set while the abandoned request is still open. Its late answer is
dropped, and until it has come the maintenance registers refuse writes and a new self-test
waits. A host maintenance request (``MAINT_CTRL.GO``) has the same bound of 8,192 cycles
and ends in the same way, with ``MAINT_STATUS.TIMEOUT`` set and the WATCHDOG event raised.
While ``MAINT_STATUS.PENDING`` is set, the maintenance registers refuse writes and a new
self-test waits as well. The block can be enabled after a timeout, but the host first clears the test rows
as described in :doc:`registers` (Self-test), which also gives the exact timing. The histogram faults are found by maintenance reads, which
report only in their response, so they change neither the error log nor the ECC counters.
The corrupt table entry is counted in ``TABLE_UNCORRECTABLE`` and raises TABLE_ERROR, as a
host read of it would. Entries 0 and 1 of the last-good table are empty after a self-test.

Reset
-----

``rst_ni`` resets every unit at once. The table below says what each part of the block holds
after reset. No port takes a transfer while the logic behind it is in reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - After reset
   * - Event lanes, markers
     - Ignored while in reset. From the first cycle after reset every event is checked and,
       with no frame running, rejected as outside a phase.
   * - APB slave
     - ``PREADY`` low in reset. Every register at its reset value. A transfer that started in
       reset completes after it as described in :doc:`registers`.
   * - AXI master
     - ``AWVALID``, ``WVALID`` and ``BREADY`` low in reset. Outstanding bursts are abandoned,
       so the interconnect must be reset together with the block.
   * - Interrupts
     - Queue empty, ``irq_o`` low, every ``EVENT_STATUS`` bit clear, nothing pending.
   * - Ingress
     - Counters, loss counters and lane queues cleared. The window table is invalid.
   * - Accumulator
     - Queues and pipelines empty. The histogram SRAM is not reset. The sequencer clears
       both halves before the first frame.
   * - Peak search, fine estimator
     - Idle. The context table is invalid. Calibration registers at their reset values.
   * - Sequencer
     - Idle, no frame running, timestamp 0. The power-up clear runs, then
       ``STATUS.CLEARED`` is set. The first frame estimates nothing.
   * - Result store
     - Record queue empty, ring disabled, pointers 0. Every last-good entry EMPTY, the
       snapshot invalid, the table SRAM not reset.
   * - Registers
     - Reset values of the `Register map`_, including 16,383 in every ``MAX_AGE`` entry.
       Error log empty and its snapshot invalid, so ``ERRLOG_BANK`` to ``ERRLOG_FRAME`` read
       NO-SNAPSHOT. Both injections disarmed. Self-test idle with no pass bit set.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting
     - Outcome
   * - Two lanes on one counter in one cycle
     - Both increments count (the counter gets +2). Order is free.
   * - Two lanes on one histogram word, different counters
     - Both count. Order is free.
   * - An event in the same cycle as a marker
     - The event belongs to the shot the marker starts.
   * - Accumulation and scan on one bank
     - Accumulation goes first, but the scan gets at least one slot in every 16 cycles of
       each bank. The scan reads only a drained half, so it always sees final counts.
   * - Accumulation into a half that is being cleared or emptied
     - Cannot happen: events for that half are rejected (``REJ_PHASE``) until the clear or
       empty ends.
   * - APB read of a per-pixel table against a hardware update of the same entry
     - The read returns the value before or after the update, never a mix. For ``LOSS``
       two drop reports and a clip report in one cycle all count.
   * - Interrupt push and pop in one cycle
     - Both happen, also on a full queue.
   * - Event on a source whose ``EVENT_STATUS`` bit is cleared in the same cycle
     - The bit stays set and a vector is queued.
   * - Host ``RING_RPTR`` write against the ring writer placing a record
     - The ring writer uses the read pointer of the cycle it places the record. A record
       placed while the old pointer still showed the ring full is dropped even if the host
       frees a slot in that cycle.
   * - ``RING_CTRL.ENABLE`` cleared with bursts outstanding
     - The outstanding bursts complete and their responses are counted. Records arriving
       afterwards are dropped and counted in ``RING_DROP_FULL``.
   * - ``RING_CTRL.ENABLE`` cleared and set again while the ring writer waits to re-arm
     - The wait goes on until every burst issued before it has its response, and those
       responses move neither ``RING_WPTR`` nor ``RING_SENT`` (:doc:`result_store`,
       Disabling and enabling).
   * - Maintenance read against accumulation, a scan or a clear of the same row
     - The read returns the word before or after the other access, never a mix, and changes
       nothing. It is answered within 24 cycles of being taken.
   * - Maintenance write (``MAINT_CTRL`` GO and WRITE) while frames run or ``CTRL.ENABLE`` is
       set
     - Refused with PSLVERR and no effect (:doc:`registers`, Maintenance).
   * - Register write to an idle-only register while a frame runs
     - Refused with PSLVERR and no effect.
   * - Table read (APB word 0), wrap sweep and table update on the table port
     - The sweep goes first, then updates, then the APB read. The read returns the entry
       before or after an update, never a mix.
   * - Wrap sweep and an update of the same entry
     - The update wins and clears the entry's stale mark.
   * - A record committed in the cycle the sweep marks it
     - The mark counts, and the record is dropped into ``RING_DROP_AGE``.

Bank conflicts
--------------

The histogram is spread over eight one-port SRAM banks so that random traffic at two events
per cycle uses half of the port time. The named structured streams (every event in one bin,
every pixel in one bin, one pixel over all bins, word strides of 1 to 64 within a pixel,
periodic returns, sunlight with pile-up) spread evenly and lose nothing. A stream
constructed to put two distinct words per cycle into the same bank needs four accesses per
cycle from one port. Such a stream loses events, and every loss is counted, so the
per-pixel invariant still holds.
