Interface specification
=======================

Bamberg-TCSPC is seen from outside through five ports: two TDC event lanes, a shot-marker
input, a 128-bit AXI4 write master into a host-owned result ring, a 32-bit APB4 register
slave and one interrupt line. This document gives everything needed to drive and check the
block from those ports. The register map itself is in :doc:`registers`, the ring in
:doc:`result_store`, and the algorithms that turn histograms into records in :doc:`peak`
and :doc:`fine`.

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
an APB access in it completes normally (with one wait state when its setup phase fell
inside reset, because the address is then decoded again) and an event in it is checked and
counted (it is
rejected as outside a phase, because no frame is running).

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
     - Read data, ready, error
   * - ``irq_o``
     - out
     - 1
     - High while the interrupt queue is not empty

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
default build). In the fine phase it is fine bin ``time - base`` of the window that holds
the time (125 ps bins), where window 0 is tested first. The two lanes are independent. Two
events of one cycle on the same counter both count, and their order is free.

An accepted event can still be lost inside the block when a lane's queue is full. Such a
loss is counted in ``DROPPED`` and in the pixel's ``LOSS`` counter, and raises the
``LANE_DROP`` event. Increments that a saturated counter cannot hold are also added to the
pixel's ``LOSS`` counter, once per frame and half, when the histogram is read out. So for
every pixel, accepted events equal histogram counts plus ``LOSS``. The limit is stated
under `Bank conflicts`_.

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
slot ``p mod 2^RING_SIZE`` holds record ``p``. A burst holds the records of one aligned
group of 16 slots and is issued when the group is complete, when the last pixel's record of
a frame has been placed, or when a placed record has waited 4,096 cycles. So a burst never
crosses a 4 KB boundary or the ring's end. Up to four bursts are outstanding. Details,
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
     - a record is dropped because the record queue is full (AXI stalled)
   * - 3
     - LANE_DROP
     - overflow
     - an accepted event is dropped at a full lane queue
   * - 4
     - RING_ERROR
     - error
     - an AXI response is SLVERR or DECERR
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
     - an engine watchdog expired
   * - 12
     - MARKER_TIMEOUT
     - error
     - no marker within ``MARKER_TIMEOUT`` cycles during a frame
   * - 13
     - ECC_CORRECTED
     - error
     - a single-bit error was corrected
   * - 15
     - SELF_TEST
     - self-test
     - the self-test completed

The class codes are 0 threshold, 1 overflow, 2 error and 3 self-test. Several events in one
cycle are queued in source order over the following cycles. A vector that meets a full
queue is dropped and sets ``IRQ_STATUS.LOST``, except that a push and a pop in the same
cycle both take place.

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
   * - Accumulation into a half that is being cleared
     - Cannot happen: events for that half are rejected (``REJ_PHASE``) until the clear
       ends.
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
   * - Register write to an idle-only register while a frame runs
     - Refused with PSLVERR and no effect.

Bank conflicts
--------------

The histogram is spread over eight one-port SRAM banks so that random traffic at two events
per cycle uses half of the port time. The named structured streams (every event in one bin,
every pixel in one bin, one pixel over all bins, word strides of 1 to 64 within a pixel,
periodic returns, sunlight with pile-up) spread evenly and lose nothing. A stream
constructed to put two distinct words per cycle into the same bank needs four accesses per
cycle from one port. Such a stream loses events, and every loss is counted, so the
per-pixel invariant still holds.
