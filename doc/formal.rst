Formal proofs
=============

Ring writer
-----------

The ring writer (``bmb_result_ring``, :doc:`result_store`) is proved in ``dv/formal/ring``.
The harness ``bmb_formal_ring`` instantiates the writer, plays the AXI4 slave and the register
unit through assumptions, and states the properties as immediate assertions. Yosys reads the
RTL through ``read_slang`` with ``SYNTHESIS`` defined, so the module's own assertion block is
left out. ``make formal FORMAL_NAMES=ring`` runs it.

``make formal`` runs one task per folder, so the covers of the same harness are kept in
``dv/formal/ring_cover`` (``make formal FORMAL_NAMES="ring ring_cover"``).

The proof is made at small sizes where the parameters allow it. The writer gets four pixels
and a record type with only the two fields it reads (pixel and timestamp, 23 bits), so the
staging buffer holds 16 x 23 bits. The pointer widths, the 16-slot groups, the four response
slots and the 32-bit address are package constants and stay as in the product. The ring size
is any value the registers accept (``RING_SIZE`` 4 to 20) at any base aligned to it, so rings
smaller and larger than a 4 KB page are both covered.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Statement
   * - Write pointer
     - ``RING_WPTR`` reads 0 in the cycle ENABLE rises. Otherwise it changes only in the cycle
       after a response to a burst of the armed ring came back OKAY, and then from that
       burst's first slot to the slot after its last beat. Once a response of the armed ring
       has left it in place (an error, or a burst forgotten after a timeout), it does not
       move again until ENABLE rises.
   * - 4 KB page and ring end
     - While ``AWVALID`` is high, the burst lies in one 4 KB page and inside the ring
       (``RING_BASE`` and ``RING_SIZE`` as taken when the ring was armed), AWLEN is at most
       15, and each accepted AW starts at the slot after the previous burst of its ring.
   * - Beat counts
     - ``WVALID`` is high only while an accepted AW still has W beats to send. The beats of
       each burst are AWLEN + 1, and WLAST is set on the last of them and on no other.
   * - Outstanding bursts
     - Bursts between AW and B, counting an AW that is offered but not yet taken, are at most
       four plus the responses still owed to bursts forgotten after a timeout. Until
       ``WATCHDOG`` has been nonzero, no burst can be forgotten, and the plain count is at
       most four.

The harness keeps its own record of the bursts as the slave sees them: the first slot and
AWLEN of each accepted AW, whether the armed ring issued it, and the W beats of the oldest
burst still being written. The first slot comes from the harness's own count of AWLEN + 1
from arming on, and each AWADDR is checked against it, so the write pointer is judged
against slots that never came from the writer's pointers. The one internal event the harness
reads is the cycle in which the writer arms the ring (``arm_now``), because the ring's base
and size are taken there and no port shows it.

Assumptions
~~~~~~~~~~~

Every input is free in every cycle unless a rule below binds it. That includes AWREADY,
WREADY, BRESP, the records and their stale marks, the timestamp, the sweep marks,
``MAX_AGE``, ``WATCHDOG``, ``RING_LEVEL`` and ``RING_RPTR`` outside the enable edge.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Source
     - Rule
   * - Reset
     - ``rst_ni`` is low in the first cycle and may fall again at any time. The harness's
       own state is reset with the block, as :doc:`interface` (Clock and reset) requires of
       the interconnect.
   * - Registers
     - ``RING_SIZE`` is 4 to 20 and ``RING_BASE`` is a multiple of ``16 << RING_SIZE``, as the
       register unit enforces. ``RING_RPTR`` is 0 in the cycle ENABLE rises.
   * - AXI4 slave
     - No BVALID in reset. BID is 0 and BRESP is never EXOKAY, because AWLOCK is 0. A
       response is given only for a burst whose AW and every W beat have been accepted, in
       AW order. BVALID, BRESP and BID hold until BREADY.
   * - Slave capacity
     - The slave takes at most eight bursts ahead of their responses. This bounds the
       harness's table of bursts. The writer itself never has more than four outstanding,
       so the bound only limits how many forgotten bursts can still be waiting.
   * - Re-arm
     - ENABLE stays set while the writer waits to re-arm after a rising edge. This rule is
       not in the specification and hides the case described below.

The induction closes with invariants that tie the writer's descriptor pointers to the
harness's counts of AW, WLAST and B handshakes and to the responses still owed, the
descriptors to the AWLEN of the pending bursts, the slot of the next AW to the allocation
pointer and the open burst, and the write pointer to the first slot of the oldest burst of
the armed ring. A cover task shows that each property is reached: a pointer move, a
16-beat burst, four bursts outstanding, a late response to a forgotten burst and a pointer
held after an error.

.. list-table::
   :header-rows: 1
   :widths: 16 26 14 16 10 18

   * - Module
     - Sizes
     - Properties
     - Mode
     - Depth
     - Run time
   * - ``bmb_result_ring``
     - 4 pixels, 23-bit record, ring of 16 to 2^20 records, slave capacity 8 bursts
     - 4, with 5 covers
     - prove (k-induction), cover
     - 4, cover 24
     - 324 s prove, 180 s cover

The same four properties sit at the end of ``bmb_result_ring`` as concurrent assertions,
with the burst record kept by counters in that block, so every simulation of the result
store checks them too. The run times were taken with ``make formal FORMAL_NAMES="ring
ring_cover" NPROC=2`` on a shared machine at a load average of about 40 on eight cores.

Disable during the re-arm wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without the re-arm rule the write pointer property fails. Bounded model checking finds the
case in nine cycles: a burst of the previous ring is still waiting for its response when
ENABLE rises, ENABLE is cleared again before the writer has armed, and the OKAY response
then arrives. Clearing ENABLE ends the re-arm wait, so the response is counted and
``RING_WPTR`` moves from 0 by the burst's length, although no record of the new ring has
been written. :doc:`result_store` (Disabling and enabling) says that responses during the
wait move neither ``RING_WPTR`` nor the halt, but not what happens when the wait is cut
short. Until that is decided, a host should not clear ENABLE before ``RING_WPTR`` could
have moved in the new ring.

Deliberate faults
~~~~~~~~~~~~~~~~~

To show that the proof can fail, these deliberate test bugs were applied by hand to a copy of
``bmb_result_ring.sv`` outside the repository and checked by bounded model checking of the
same harness at depth 30. Where an invariant failed first, the fault was run again with the
invariants taken out of the harness (depth 12 and 16), so that the property itself is seen to fail. The faults
are not part of the product or of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Fault
     - Result
   * - The write pointer also moves on SLVERR or DECERR (``b_okay`` dropped from its
       condition)
     - FAIL at step 9 on the write pointer property
   * - WLAST on the wrong beat (``w_burst_end`` compares the beat with AWLEN - 1)
     - FAIL at step 7 on the invariant of the W beat count, and at step 7 on the beat count
       property without the invariants
   * - A fifth burst may be opened and offered (``<`` made ``<=`` in ``new_burst_ok`` and
       ``aw_load``)
     - FAIL at step 12 on the invariant of closed bursts against the response pointer, and at
       step 13 on the outstanding bursts property without the invariants
   * - Every response is taken as tracked, the count of responses owed to forgotten bursts
       is ignored (``b_late`` 0, ``b_tracked`` on every response)
     - FAIL at step 10 on the invariants of the owed responses
   * - Bursts of 16 records regardless of the 16-slot group (``group_end`` on the sixteenth
       record of the burst), so a burst can cross a 4 KB page or the ring's end
     - not decided: bounded model checking ran past 1,200 s before reaching the step of the
       first crossing
