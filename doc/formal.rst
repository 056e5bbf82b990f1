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
need, and Verilator checks them in every simulation. In a ``.ci/run`` on eight cores,
``make formal`` passed all ten proofs in 45 s of wall time and 140 s of CPU, the histogram
bank's (45 s), its lemmas (25 s) and the ring writer's (21 s) the longest, and the bank's
word proof (``bank_word``) in 8 s. An earlier ``make formal NPROC=2`` of the eight proofs
of that time took 554 s on a loaded machine. ``FORMAL_TASKS`` limits the solver processes
of each proof (``sby -j``), where by default every task of a proof starts at once.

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

The interrupt queue's LOST fault needs 16 vectors in the queue before a drop, so the base
case of the induction (10 steps) cannot show it. ``make formal-lost-fault`` applies it to a
copy of ``bmb_irq_queue.sv`` in the build folder and runs bounded model checking of the same
harness to depth 24 with ABC (``bmc3``), in about 12 s. The target passes when the check
fails on the LOST property and prints the step. It is not part of ``make formal`` or CI,
because a fault check is not a proof of the product.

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
     - FAIL at step 19 by bounded model checking to depth 24, on the LOST property
       (``!full_drop_q || lost``) and on LOST against its second model. The induction step
       fails as well.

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
       has left it in place (an error, or a burst that timed out), it does not move again
       until ENABLE rises.
   * - 4 KB page and ring end
     - While ``AWVALID`` is high, the burst lies in one 4 KB page and inside the ring
       (``RING_BASE`` and ``RING_SIZE`` as taken when the ring was armed), AWLEN is at most
       15, and each accepted AW starts at the slot after the previous burst of its ring.
   * - Beat counts
     - ``WVALID`` is high only while an offered AW still has W beats to send, so W may run
       ahead of the AW handshake by the burst whose AW is on offer. The beats of each burst
       are AWLEN + 1, and WLAST is set on the last of them and on no other.
   * - Outstanding bursts
     - Bursts between AW and B, counting an AW that is offered but not yet taken, are at most
       four.
   * - Earlier rings
     - A response to a burst issued before the last rising edge of ENABLE moves neither
       ``RING_WPTR`` nor ``RING_SENT``, also when ENABLE falls and rises again before the ring
       is armed, and nothing halts while such bursts are open.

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
       harness's table of bursts. The writer itself never has more than four outstanding.

The induction closes with invariants that tie the writer's descriptor pointers to the
harness's counts of AW, WLAST and B handshakes, the
descriptors to the AWLEN of the pending bursts, the slot of the next AW to the allocation
pointer and the open burst, and the write pointer to the first slot of the oldest burst of
the armed ring. A cover task shows that each property is reached: a pointer move, a
16-beat burst, four bursts outstanding, a response in the cycle of a timeout, a W beat
ahead of its AW handshake, an OKAY of an earlier ring while ENABLE is low in the re-arm wait
and a pointer held after an error.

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
     - 5, with 7 covers
     - prove (k-induction), cover
     - 4, cover 24
     - 221 s prove, 102 s cover

The same properties sit at the end of ``bmb_result_ring`` as concurrent assertions,
with the burst record kept by counters in that block, so every simulation of the result
store checks them too. The run times were taken with ``make formal FORMAL_NAMES="ring
ring_cover" NPROC=2`` on a shared machine at a load average of about 40 on eight cores.

Disable during the re-arm wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An earlier version of the writer ended the re-arm wait when ENABLE was cleared, and the
proof then held only under an assumption that ENABLE stays set through the wait. With the
assumption taken out, bounded model checking found the case in nine cycles: a burst of the
previous ring still waits for its response when ENABLE rises, ENABLE is cleared again, and
the OKAY response then moves ``RING_WPTR`` from 0 by the burst's length. The writer now
waits for every burst issued before the enable whatever ENABLE does (:doc:`result_store`,
Disabling and enabling), the assumption is gone, and the earlier-ring property above is
proved. Put back into a copy of the writer, the old behaviour fails that property at step 9.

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
   * - Bursts of 16 records regardless of the 16-slot group (``group_end`` on the sixteenth
       record of the burst), so a burst can cross a 4 KB page or the ring's end
     - not decided: bounded model checking ran past 1,200 s before reaching the step of the
       first crossing

Record check code
-----------------

``bmb_pkg::record_check`` computes each check bit as the parity of the record body under a
constant mask, and the masks are derived at elaboration from the CRC-8 of :doc:`interface`
(Records). ``dv/formal/record_check`` proves that this equals the bit-serial CRC
for every 120-bit body. The harness instantiates both forms side by side and asserts that
they agree. ABC first collapses the miter to its BDD, and ``sat -prove`` then closes it in a
few seconds, where ``sat -prove`` on the plain miter had not finished after ten minutes. With
one mask bit flipped in a copy, the proof fails with a counterexample.

Histogram bank
--------------

One accumulator bank (``bmb_accum_bank`` with its queue, the read-modify-write stages,
forwarding, in-flight merge, write-back hold, the scan slot and the maintenance slot) is
proved in three folders. ``dv/formal/bank`` holds the harness and the control and ecc
tasks, ``dv/formal/bank_word`` the word properties and ``dv/formal/bank_lemma`` the lemmas
of the word model. The harness ``bmb_bank_formal`` drives the bank as ``bmb_accum`` does
and follows one row, chosen freely by the solver in the first cycle and held from then on.
The word model it compares against (saturating counters, their overflow into a saturating
clip count) is in ``bmb_bank_model_pkg``. ``make formal FORMAL_NAMES="bank bank_word
bank_lemma"`` runs all of it.

The bank is built with 2 pixels, 32 coarse bins, 16 fine bins and 6-bit counters, so it has
four rows of 46-bit words, each stored as two slices of 23 data bits and 7 check bits. The
queue has 4 entries. The clip count keeps its 22 bits, and the 4-bit phase counter, the slot
phases and the read blocks are those of ``bmb_accum``. This is the smallest bank the RTL
builds. The saturating add compares the counter bits above its 5-bit delta field
(``headroom[CounterBits-1:DeltaBits]``), so a counter needs at least 6 bits, and the clip
width and the 16-cycle port schedule are constants of ``bmb_pkg`` and ``bmb_accum``. No
parameter was added for the proof. The SRAM model is a flop array, and the script maps it to flops (``memory_map``),
because the solver handles the array far worse. The bank's tasks run on bitwuzla, because
yices did not decide the ecc group in five minutes (it has to see that two copies of the
code's XOR trees agree).

Properties
~~~~~~~~~~

The invariants fall into seven groups. Each task asserts one group and assumes the groups
proved before it that its step needs. That is sound because those groups hold in every
reachable state of the same harness, and no group assumes one proved after it.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Group
     - Assumes
     - What is asserted
   * - control
     - none
     - A scan request in phase 0 is granted, and no scan request waits 15 cycles. A
       maintenance request that has waited since phase 4 is granted in phase 8, and no
       maintenance request waits 19 cycles. For the tracked row, the increments held in the
       push stage, the queue entries and the read, syndrome and correct stages always add up,
       counter by counter, to the increments pushed minus those already added into the word,
       so none is lost or counted twice on the way. A word is in at most one stage, and the
       invariants of the queue (count, pointers, head register, registered compares, one
       open entry per row) and of the read blocks hold.
   * - ecc
     - control
     - The tracked row's stored code is valid. While the row is read by the pipeline, the
       read, syndrome and correct stages carry exactly the stored word with a zero syndrome
       and no error flag. A scan read of the row returns the word stored at its grant,
       without error.
   * - base
     - control, ecc
     - The harness's copy of the row (``base_q``) equals the stored or held word. It takes
       the bank's own add result when the row's increments are added, zero on a clear or
       scan write and the data of a maintenance write. In every cycle without such a write,
       its next value is the model add of the increments the bank adds in this cycle, and a
       zeroing write finds no increment of the row on its way. ``target_q``, the model add
       of the next word and the next increments on their way, equals the model add of the
       word and the increments on their way one cycle later.
   * - step
     - base
     - In every cycle without a clear, scan or maintenance write of the row, the model add
       of this cycle's push to ``target_q`` equals the model add of the increments on their
       way in the next cycle to the next word.
   * - word
     - base, step
     - The shadow, a copy of the row that takes every push through the word model, equals
       ``target_q``, so the stored or held word plus the increments on their way equals the
       shadow.
   * - total
     - none
     - The shadow's counters plus clip count equal the increments pushed since the row was
       zeroed, unless the clip count is saturated.
   * - scan
     - all
     - A scan read of the row returns the shadow of its grant (a scan read sees every
       increment pushed before its grant), and its counters plus clip count equal the
       increments pushed since the row was zeroed, unless the clip count is saturated.

An earlier form of the harness compared the shadow with the model add of the stored word
and the increments on their way directly, with the word lemmas assumed on the stored word.
k-induction of it at depth 3 stayed at step 2 past 300 s, and bounded model checking from
reset reached step 5 of the 41 that the push stage, the queue, the pipeline and two slot
periods need. The solver had to see that the model add of the next cycle's registers equals
the model adds of this cycle's terms, which are different circuits of the same values. We
now give it each such step in a form it can match term for term. ``target_q`` registers the
model add of this cycle's terms, and the base group ties it to the next cycle's registers
once, with no lemma in the way. The lemma instances take the harness's own terms as
operands, with the word after the first add and the sum of the increments passed in, and
the step group states the add of this cycle's push as an invariant of its own. With that,
each of the five word tasks closes by induction at depth 1.

Lemmas
~~~~~~

Comparing two applications of the word model with one application of their sum is hard for
the solver as a whole and easy in parts. ``dv/formal/bank_lemma`` proves the parts on their
own, and the bank harness assumes them for the operands of each step. The step, narrow and
total tasks assume the lemmas of the model and narrow tasks, which hold for every operand.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Task
     - Lemma
   * - add
     - The bank's saturating add (``added``) equals the word model of its word and
       increments in every reachable state, with every input of the bank free.
   * - model
     - For any word and any two increments of at most 63 per counter, the counters of two
       model adds equal those of one add of the sum, and the two overflows add up to the
       overflow of the sum. For any clip count and three overflows, where the first two add
       up to the third, two saturating adds of the first two equal one of the third.
   * - step
     - For any word, two increments of at most 63 per counter, a middle word equal to the
       model add of the first and a joint increment equal to their sum, the model add of the
       second to the middle word equals the model add of the joint increment to the word. A
       model add of zero leaves a word as it is.
   * - narrow
     - For any word and increments of at most 2 per counter, the counter sum after a model
       add plus its overflow equals the counter sum before plus the increments.
   * - total
     - For the same operands, a full clip count stays full, and an add that leaves the clip
       count below full raises the word's total (clip count plus counters) by the
       increments.

The narrow and total lemmas are stated for at most 2 per counter, one lane's request,
because the shadow never takes more in a cycle. For increments of up to 63, the narrow
lemma was still open after two minutes with each of yices, boolector and bitwuzla.

Two assumptions of the harness are not instances of a lemma task but follow from one by
putting equal operands in. The add lemma is also stated with ``base_q`` in place of the
bank's operand, under the condition that the two are equal, and the word task assumes that
the model adds of a push to ``shadow_q`` and to ``target_q`` are equal when the two words
are. The first follows from the add lemma and the second holds for any function, so
neither adds a fact about the model. They only spare the solver from proving two copies of
the same adder equal.

Assumptions
~~~~~~~~~~~

Every input is free in every cycle unless a rule below binds it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Source
     - Rule
   * - Reset
     - ``rst_ni`` is low in the first cycle only. Like the bank in reset, the shadow takes
       no push in that cycle.
   * - Lanes
     - At most 2 per counter in a request, as the lane merge makes them. Two requests of a
       cycle name different rows. No more requests than ``queue_count_o`` leaves room for,
       and none into a half that the sequencer has closed.
   * - Scan and clear
     - Only on a half that is closed and was reported idle (``busy_o`` low). A scan becomes
       active only in phases 1 to 13, as ``bmb_accum_scan`` launches it. Scan and
       maintenance requests hold their fields until granted.
   * - Memory
     - The tracked row starts with any data under a valid code, and every other row with
       any contents. There is no injection and no raw maintenance write, so the tracked
       row's code stays valid (raw writes and injection are covered by the unit tests).

Results
~~~~~~~

Control and ecc are proved by k-induction at depth 3, the word tasks and the lemmas at depth
1, so each property holds in every reachable state, not only up to a bounded depth. The
figures are wall times of ``make formal FORMAL_NAMES="bank_word bank_lemma bank"
FORMAL_JOBS=1 FORMAL_TASKS=2 NPROC=2``, one proof at a time and two solver processes each,
on a machine shared with other builds at a load average of about 40 on eight cores. With
``FORMAL_TASKS=2`` the tasks of a folder queue behind each other, so a task's time includes
its wait. Yosys and the start of each solver took minutes at that load. The run time on one
free core was not measured, so the limit of five minutes per proof on one core is not shown
to be met.

.. list-table::
   :header-rows: 1
   :widths: 24 16 14 46

   * - Proof and tasks
     - Mode, depth
     - Result
     - Run time
   * - ``bank`` control, ecc
     - induction, 3
     - PASS
     - 361 s for the folder, control 358 s and ecc 110 s of it
   * - ``bank_word`` base, step, word, total, scan
     - induction, 1
     - PASS
     - 1,085 s for the folder
   * - ``bank_lemma`` add, model, step, narrow, total
     - induction, 1
     - PASS
     - 829 s for the folder, the model task 330 s of it

The bank's concurrent assertions state the same word properties on a row that each bank
picks per run, so ``make test-accum`` and every top-level test check them. They read "a scan
read of the row returns the shadow of its grant" and "its counters plus clip count equal the
increments pushed since the row was zeroed, unless the clip count is saturated", as the
scan group does. Two differences follow from what simulation does. The assertions skip a
read that returns an error, because the tests inject errors, and the harness proves instead
that the tracked row's reads have none. The simulation's shadow starts at the first clear or
scan write of the row, and the harness's at reset from the row's first contents. Beside
them, the bank asserts that its shadow equals the model add of the stored or held word and
the increments on their way (the word group, with the stored word taken from the bank's own
last write of the row), and that the shadow's counters plus clip count equal the increments
pushed (the total group). These two were added with the word proof. They are clean in
``make lint`` and pass in every run of ``make test-accum`` (``accum-run-0`` to
``accum-run-2`` and ``soak-accum``, run one by one). The top-level tests have not run them
yet. The scan and maintenance slot properties, the queue bookkeeping of
the tracked row and the add lemma are concurrent assertions there too. The ECC path of the
ecc group is stated only in the harness, because simulation injects errors into the rows it
reads.

Deliberate faults
~~~~~~~~~~~~~~~~~

To show that the proof can fail, these deliberate test bugs were applied by hand to a copy
of the RTL outside the repository and checked with the task named. Each failed, but only in
the induction step, so the counterexample is a trace from a state the solver chose, not
from reset. Bounded model checking from reset was too slow to reach the slots in the time
we had. The faults are not part of the product or of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Fault
     - Result
   * - Queue reads ignore ``read_block_i``, so an eviction can take the scan or
       maintenance slot
     - control fails in 10 s
   * - The maintenance row is read during the guard (``maint_row_block`` tied low)
     - control fails in 13 s, among others on the grant in phase 8
   * - A staged request may merge into the queue head (the head is no longer left out of
       ``mergeable``), so its increments are lost when the head leaves
     - control fails in 12 s
   * - The syndrome folds the wrong row in (``read_row_i`` taken from the port's row of
       this cycle)
     - ecc fails in 14 s
   * - The hold stage keeps its word when it absorbs a request (``hold_word_q`` loads only
       from the correct stage), so the absorbed increments are lost
     - base fails in 35 s, on the harness's copy of the row against the held word
   * - The clip count's upper bits miss the carry of its lower bits (``clip_high`` not
       incremented in ``add_saturating``)
     - ``bank_lemma`` add fails in 7 s
