Formal proofs
=============

Some small units are proved with SymbiYosys rather than simulated alone. ``make formal``
runs every proof folder under ``dv/formal`` (``dv/formal/run_formal.py``, ``FORMAL_JOBS`` at
a time, default ``NPROC``), and ``make formal FORMAL_NAMES="fifo skid"`` runs a few. The
target fails unless every task of every proof ends PASS, so a failed, undecided or
timed-out proof fails it. Each folder holds a harness module and its ``.sby`` file. The
harness instantiates the RTL module at small parameters and states the properties as
immediate assertions. Yosys reads the sources with ``read_slang -D SYNTHESIS``, so the
modules' own concurrent assertions stay out of the proof. The same properties are also
written as concurrent SVA at the end of each module, with the shadow and the counters they
need, and Verilator checks them in every simulation.

Queues
------

The FIFO, the skid buffer, one ingress lane and the interrupt queue are proved by induction
at the sizes below. The interrupt queue has no parameters, so its proof runs at the product
size. Run times are wall times of ``make formal FORMAL_NAMES=<proof>`` on an eight-core
machine that was busy with other builds.

.. list-table::
   :header-rows: 1
   :widths: 16 18 42 10 14

   * - Proof
     - Module, sizes
     - Properties
     - Mode
     - Run time
   * - ``fifo``
     - ``bmb_fifo``, ``Depth`` 1, 3 and 4, 4-bit words
     - order kept, count equals pushes minus pops, never more than ``Depth`` words, valid
       exactly when a word is held
     - induction, depth 10
     - 7 s
   * - ``skid``
     - ``bmb_skid``, 4-bit words
     - order kept, the two entries hold exactly the words taken and not yet given out
     - induction, depth 10
     - 3 s
   * - ``ingress_lane``
     - ``bmb_ingress_lane``, small build, ``FifoDepth`` 2 and 3
     - requests leave in the order they were accepted, a request is dropped exactly when
       the lane holds ``FifoDepth + 2``, accepted equals forwarded plus dropped plus held,
       a held request reaches ``inc_valid_o`` within one cycle
     - induction, depth 12
     - 52 s
   * - ``irq_queue``
     - ``bmb_irq_queue``, 16 sources, 16 entries
     - vectors leave in the order they entered, none lost or duplicated while there is room,
       a vector that meets a full queue sets LOST, LOST follows the rule of
       :doc:`registers` (Interrupts), ``irq_o`` high exactly while a vector is queued
     - induction, depth 10
     - 32 s

Each harness keeps a shadow of the order, a shift register with the oldest entry at index 0.
An entry taken by the module is written behind the last one, and the head moves down on
every pop. Whether the shadow takes an entry is decided by the rule of the specification,
not by the module, so that a word the module takes or refuses against the rule shows as a
count that differs. The properties then compare the module's count and valid flag with the
shadow's count and its output with the shadow's head. For example, a FIFO of depth 3 that
holds ``A, B`` and takes ``C`` while ``A`` leaves must show ``B`` at its output next, with a
count of 2.

The ingress lane's shadow takes the request that stage 3 accepts (``accept`` and
``request`` inside the lane) whenever the lane holds fewer than ``FifoDepth + 2`` requests,
because :doc:`ingress` (Lane queues and drops) drops a request only then. The accepted,
dropped and forwarded requests are counted from ``accepted_o``, ``dropped_o`` and the
handshake on ``inc_valid_o`` and ``inc_ready_i``, and their sum is compared with the
shadow's count. The strobes come one cycle after the decision, so the comparison adds the
strobes of the current cycle to the counts. The interrupt queue's shadow takes the vector
that the pending flags offer (``push_request`` and ``pending_vector``) when the queue holds
fewer than 16 vectors or a read pops the head in the same cycle. A second model of LOST is
set by a vector dropped at a full queue or by a second vector of a source that is still
pending, and cleared by ``lost_clear_i`` otherwise.

Assumptions
~~~~~~~~~~~

The only assumption is that reset is low in the first cycle. Every other input is free in
every cycle, and reset may come again at any time. The producer is not required to hold
its valid or data until ready, the consumer's ready may drop in any cycle, and ``pop_i``
of the interrupt queue may come on an empty queue. The ingress lane's event ports, window
entry, phase and ``window_ticks_i`` are free as well, so the proof covers every outcome of
the checks. None of these modules relies on the channel rules of :doc:`architecture`, so
no assumption of them is needed.

Invariants
~~~~~~~~~~

Induction needs the shadow tied to the module's storage, because an arbitrary starting
state can hold any word in an entry that the outputs do not show yet. Each harness asserts
that every held entry (``mem_q`` of the FIFO at ``rd_ptr + i``, the skid buffer's output
register and second entry, the queue's slot ``head_q + i``) equals the shadow entry of the
same age, and that the pointers differ by the count. These assertions read internal signals
by hierarchical name and stay in the harness, not in the modules. With them every proof
closes within two steps, and the depth in the table sets the length of the base case.

Fault checks
~~~~~~~~~~~~

The faults below are deliberate test bugs. Each was applied to a copy of ``rtl/`` outside
the repository, and the proof was run on the copy with its own ``.sby`` file.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Proof
     - Fault
     - Result
   * - ``fifo``
     - read pointer never wraps at ``Depth - 1``
     - FAIL at depths 1 and 3 (order, step 3). Depth 4 passes, because a 2-bit pointer
       wraps by itself, so the fault is equivalent there.
   * - ``skid``
     - output register always loads from the input and ignores the second entry
     - FAIL, order, step 4
   * - ``ingress_lane``
     - push suppressed for odd pixels, without a drop
     - FAIL at both depths, held count, step 5
   * - ``ingress_lane``
     - FIFO input word flipped for pixel 5
     - FAIL at both depths, order, step 6
   * - ``irq_queue``
     - head pointer skips a slot on a pop with 3 queued vectors and a push
     - FAIL, order and count, step 6
   * - ``irq_queue``
     - LOST not set by a vector dropped at a full queue
     - induction step fails (UNKNOWN, which fails ``make formal``). Filling 16 entries takes
       more steps than the base case of 10, so no trace was found.
