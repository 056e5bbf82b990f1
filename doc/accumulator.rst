Accumulator
===========

The accumulator (``bmb_accum``) holds the histograms of both halves, half 0 for the coarse
phase and half 1 for the fine phase, in eight one-port SRAM banks. It takes up to two
increments per cycle from the ingress, applies each one exactly once to the newest value of
its word, and later reads a whole half out in pixel order through the scan, writing every
word back to zero behind it. The accumulator knows nothing about modes. A pixel simply owns
``words_per_pixel`` words of four counters (64 in the default and wide builds, 32 in the
small build), and the ingress decides which counter an event goes to.

The unit is split over seven files:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``rtl/bmb_accum.sv``
     - Lane merge and bank steering, the port schedule, maintenance, injection, the ECC log
       and counters, the pixel error bits
   * - ``rtl/bmb_accum_bank.sv``
     - One bank: read-modify-write pipeline with forwarding and hold stage, port arbiter, SRAM
   * - ``rtl/bmb_accum_ecc.sv``
     - SECDED of a bank's port: encoder with injection, syndrome and correct stages of the
       read word, the word's ECC event
   * - ``rtl/bmb_accum_queue.sv``
     - The request queue of a bank with its push stage, merge and head register
   * - ``rtl/bmb_accum_scan.sv``
     - Scan engine with its two-group buffer, the clip reports and the loss reports of a
       stopped scan
   * - ``rtl/bmb_accum_empty.sv``
     - Empty engine: a second scan engine that starts stopped, its share of the banks' scan
       ports and of the clip output
   * - ``rtl/bmb_accum_clear.sv``
     - Clear engine

Word format
-----------

A logical word holds four saturating counters and a clip count. The clip count adds up
every increment that a saturated counter had to throw away, so the ingress can add it to
the pixel's loss counter when the word is scanned.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Bits
     - Field
     - Meaning
   * - ``[c*N +: N]``, c = 0..3
     - counter c
     - Saturates at 2^N-1, N is ``CounterBits`` (12, 10, 14)
   * - ``[4*N +: 22]``
     - clip
     - Increments lost to saturation in this word, saturates at 2^22-1

The word is padded with zeros to a whole number of slices and cut into slices. Slice s goes
into macro column s of the bank (``fakeram7_2048x39``, 39 bits wide). Each slice has its own
Hsiao code over its data bits and the full physical address ``{bank, row}``, which is not
stored. A slice read from the wrong row therefore shows a syndrome equal to an address
column, which we report as an address error. Because every macro has its own code, a stuck
address bit in any single macro is caught.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 16 18 18

   * - Build
     - Data bits
     - Slices
     - Data per slice
     - Check per slice
     - Address bits
   * - default
     - 70
     - 3
     - 24
     - 7
     - 14
   * - small
     - 62
     - 2
     - 31
     - 7
     - 11
   * - wide
     - 78
     - 3
     - 26
     - 7
     - 14

Within macro column s the slice data sits at bits ``[0 +: data per slice]`` and its check
bits directly above. The remaining bits of the column are written as zero and ignored on
read.

Banks and rows
--------------

Word w of pixel p in half h lives at:

* group ``g = w >> 3``
* bank ``w[2:0] ^ bank_hash(p, g)``
* row ``{h, p, g}`` (11 bits in the default build, 8 in the small build)

The row is the same for all eight words of an aligned group, and the hash is an XOR with a
value that depends only on the pixel and the group, so the eight words of a group always
land in eight different banks. The scan relies on this to read a group in parallel.

Both halves share all eight banks. Random traffic at two events per cycle needs about four
accesses per cycle (a read and a write per event), which is half the port time of eight
banks. The hash has to spread the structured streams too. A plain XOR of the pixel and the
group bits puts a word stride of 9 of one pixel into a single bank, so ``bank_hash`` runs
the low group bits through a 3-bit S-box first (see ``bmb_pkg``).

Lane stage
----------

Each lane's request is turned into a bank and a row. When both lanes carry the same word
in one cycle (same half, pixel and word), they become one request whose counter increments
add up, so the same counter gets +2. Each bank has a 16-entry queue that takes up to two
requests per cycle, so two lanes on different words of one bank do not block each other
while there is room.

A lane's ``inc_ready_o`` depends only on the fill level of its bank's queue, which counts
the queue entries and the requests in the bank's push stage (see below). Both are flops.
Lane 0 needs one free place. Lane 1 needs one free place, or two when lane 0 targets the
same bank with a different word. A merged pair needs one place and is taken or refused as a
whole. A request in the push stage enters the queue in the next cycle, and the fill level
already counted it, so it always finds room.

Push stage
~~~~~~~~~~

A request taken from the lanes goes into the bank's push stage, one register per lane, and
enters the queue one cycle later. The queue merge below compares the staged requests
against the queue, so it starts from flops. We added the stage for timing. Without it, the
path ran from the read pointer of an ingress lane FIFO through the lane merge and the bank
hash, the row compare against all 16 entries, the merged increment and the fresh or merge
decision into the head register in one cycle, and missed 450 MHz by 581 ps. Now the lanes
only reach the stage registers, and the queue side starts at the stage. Every path into the
queue has at least 830 ps of slack, and the accumulator's worst path is the hold stage's
add with 307 ps (``make synth``, before placement).

The stage empties every cycle, so it never holds two requests for one word. The next
request of a hot word waits in the stage while the one before it merges into the word's
entry, and a hot word still takes one entry. An empty queue, or one that holds only its
head, has no entry a staged request could merge into, so there the new head comes directly
from the stage without waiting for the compares. Every request spends one more cycle on
its way to the queue, and the up to two places held in the stage count against the 16
entries.

Queue merge
~~~~~~~~~~~

A staged request whose row already waits in the queue behind the head is added to that
entry and takes no new one. The head is left out because it may be issued in the same
cycle. Each counter of an entry has 3 bits, and an entry takes further requests only while
every one of its counters is at most 5, so no counter of an entry goes above 7. A full entry
makes the next request for its word open a new entry. Behind the head, a row therefore has
at most one entry that still takes requests, and a request matches at most one entry.

This matters for a hot word whose bank also sees other words. Each other word pushes the
hot word out of the hold stage, so the hot word has to be read again while its requests keep
arriving at almost one per cycle. Without the merge every such request took an entry of its
own, the queue filled and ``inc_ready_o`` went low. With the merge, the hot word of the
retroreflector case holds at most two queue entries, and three while the other half is
scanned (``make test-accum``).

A word collects at most four entries in the pipeline (the one that reads it and one merged
in each of the read, syndrome and correct stages), so its pending increment per counter is
at most 28 and fits the 5-bit field of the stages. The bank asserts both bounds.

Read-modify-write pipeline
--------------------------

Each bank pops at most one request per cycle from its queue. A request whose word is not in
flight reads the SRAM and then walks through four stages.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - read
     - The SRAM read is issued. The request's row and increments are registered.
   * - syndrome
     - The macro output arrives. Each slice's syndrome is computed with the bank and row
       folded in.
   * - correct
     - A single-bit error is corrected, and the slice flags (corrected, uncorrectable,
       address) are registered.
   * - hold
     - The counters are incremented with saturation, and the overflow goes to the clip
       count. The result stays here as the newest value of the word.

The check bits are computed when the hold stage writes its word back, in the cycle of the
write, so there are three register stages between the read and the write in addition to
the macro's own output register.

The SECDED side of a bank is in ``bmb_accum_ecc``. It encodes the write word, applies an
armed injection, and holds the data registers of the syndrome and correct stages, from the
read slices to the corrected word and its ECC event. The bank keeps the valid, kind, row and
pending increments of those stages, the hold stage and the saturating add. So every late
input of the hold stage's add is made in the bank, and the corrected word comes straight
from a register of ``bmb_accum_ecc``.

Forwarding, merge and hold
~~~~~~~~~~~~~~~~~~~~~~~~~~

The head of the queue is compared with the row of every stage. If the word is in the read,
syndrome or correct stage, the head's increments are added to that stage's pending
increments and the head is popped without a read. If the word is in the hold stage, the
head's increments are added to the held value directly. So a word is in at most one stage
at a time, and it is read only once while it keeps being hit.

The compares with the syndrome, correct and hold stages are made a cycle ahead. While the
queue loads its head register, it also compares the new head's row with the rows those
stages take at the same edge and registers the results. The hold stage's same-cycle add
therefore starts from flops and does not wait for a row compare. The compare with the read
stage stays direct, because the row that the read stage takes is only known late in the
cycle, and it feeds nothing but the pop and a 5-bit pending increment.

The hold stage writes its word back only when another word arrives from the correct stage,
when ``drain_i`` is set for the word's half, or when a waiting maintenance access targets
that row.
A stream in which every event hits one bin therefore costs one read in total. The unit test
measures exactly one SRAM read for 6,000 events of one bin (``make test-accum``).

A head request for the word that the hold stage is writing back in the same cycle waits one
cycle and then reads the SRAM, which by then holds the written value.

``busy_o[h]`` is high while any request of half h is in a queue, in a pipeline stage or in
a hold stage. The sequencer keeps ``drain_i[h]`` high until both the ingress and the
accumulator report half h idle, and starts the scan only after that.

Port priority
-------------

Each bank's single port serves one access per cycle, in this order:

1. write-back of the hold stage when a new word pushes it out
2. the scan slot (phase 0)
3. the maintenance slot (phase 8)
4. write-back for a drain or for maintenance
5. a read for the head of the queue
6. a clear write
7. a scan read or scan write
8. a maintenance access

A free-running 4-bit phase counter is common to all banks. In phase 0 a pending scan access
wins the port, and in phase 8 a pending maintenance access does. Outside its slot each of
them takes the port only when nothing above it wants it.

A read issued three cycles before a slot would push a word out of the hold stage exactly in
that slot. So no queue read is issued in phase 13 while a scan is running, nor in phase 5
while a maintenance request waits for the bank. A scan started in phase 13, 14 or 15 would
meet a phase 0 whose read was not blocked, so we hold its start back until phase 0 has
passed, and its banks first request in phase 1. Starting in phases 0 to 12 costs nothing,
and the later phases cost at most three cycles. With this rule every scan access, the first
one of a scan included, is granted within 16 cycles, and the bank asserts that. Under a
stream that keeps one bank's port busy all the time, with scans started in each of the 16
phases, the unit test sees no scan access wait more than 15 cycles (``make test-accum``).
The scan costs the queue at most two port cycles in 16. A stopped scan keeps the same slot
and otherwise takes only free port cycles, so it costs the queue no more than a delivering
one.

The maintenance slot is described under `Maintenance port`_.

ECC
---

Every word read by the pipeline or the scan is checked slice by slice. The worst slice
decides the event for the word: an address error over a double-bit (or other
uncorrectable) error over a corrected error. When two slices of a word have the same worst
kind, the lowest of them is logged.

* A corrected word continues with the corrected data and is written back under a fresh code,
  either by the hold stage or as a zero word by the scan. The event is ``EccCorrected``.
* An uncorrectable or address error read by the pipeline sets the pixel's error bit for that
  half and raises ``EccDouble`` or ``EccAddress``. Neither the counters nor the clip count of
  such a word can be trusted, so the word starts again from zero. Its counters and clip count
  are replaced by zero before the increment is added, and the result is written back under
  a fresh code, so the error is reported once.
* The same errors read by the scan raise the same events. They do not set the error bit, but
  the scan flags the word and the rest of the pixel, and leaves the word out of the pixel's
  clip or loss report (see below).

The events leave the unit registered, one cycle after the correct stage. When several banks
report in the same cycle, ``ecc_valid_o`` and ``ecc_o`` carry one of them for the error log,
the lowest bank with an uncorrectable or address error or, if there is none, the lowest bank
with a corrected one. That is the event the log would keep had the banks reported one after
the other. ``ecc_corrected_o`` and ``ecc_uncorrectable_o`` are asserted with it whenever any
bank reported a corrected or an uncorrectable event, and they raise the interrupt sources
ECC_CORRECTED and ECC_UNCORRECTABLE. ``stat_o.corrected`` and ``stat_o.uncorrectable`` count
every event of every bank (32 bits, wrapping). Maintenance reads report their flags in the
response only and raise no event.

The error bits (two halves by the build's pixel count) are cleared by reset, by the clear
engine for the halves it clears, and by the scan when it has handed out or dropped a pixel's
last word.

Scan
----

A pulse on ``scan_cmd_i.start`` starts a scan of ``scan_cmd_i.half``. Every bank works
through the groups ``{pixel, group}`` of the half in order, on its own. For each group it
reads its word and then writes a zero word under a valid code to the same row. The corrected
word goes into a buffer of two groups, eight words each. A bank may read the next group only
when the buffer slot for that group is free, so a slow bank holds back only itself. The
delivery side hands out the words of the oldest group in word order, one per cycle, each
taken from the bank ``w[2:0] ^ bank_hash(p, g)``. With an idle port and a consumer that is
always ready, a half of 8,192 words takes 8,198 cycles in the default build, plus the up to
three cycles a start in phases 13 to 15 waits (see `Port priority`_). The unit test measures
8,198 and 8,199 cycles (``make test-accum``).

A delivered word (``scan_word_t``) carries the half, pixel and word, ``last`` on the pixel's
last word, the four counters zero-extended to 16 bits and the clip count. Its ``error`` bit is
the pixel's error bit OR any uncorrectable or address error on a word of this pixel read so
far in this scan, in delivery order. After the last word of a pixel is taken, ``clip_valid_o``
reports the sum of the pixel's clip counts (29 bits) in the next cycle.

Only words read clean, or with a corrected error, add to the clip report. A word that the
scan reads with an uncorrectable or address error is delivered with its counters and clip
count as read and its ``error`` bit set, but its clip count is left out of the sum, because
the ingress adds the report to the pixel's loss counter. For example, a pixel whose word 26
reads clean with a clip count of 700,000 and whose word 9 reads with a double-bit error and
a clip count of 1,500,000 is reported with 700,000. Together with the restart in the
pipeline (see `ECC`_), a pixel's clip report never holds a count that an uncorrectable word
supplied.

Stopped scan
~~~~~~~~~~~~

A pulse on ``scan_cmd_i.stop`` ends delivery. ``scan_valid_o`` is low from the cycle of the
pulse on, so a word waiting at the output is not taken and counts as dropped. The banks keep
reading and clearing until the whole half is zero. From then on the delivery side drops the
rest of the oldest group in one cycle as soon as all eight of its words are in the buffer, so
the half is cleared at close to port speed. Each bank needs a read and a zero write per group,
and waiting for a free buffer slot adds about half a cycle to that.

A dropped word is not lost to ``LOSS``. Each dropped group goes into an adder tree that sums
the four counters and the clip count of every clean word of the group (a word read with an
uncorrectable or address error adds nothing). The tree has one add per stage and six stages,
from 32 counters and eight clip counts down to one group sum of 26 bits, and takes a group
every cycle. Its last stage adds the group sum to the pixel sum, and after the pixel's last
group ``clip_valid_o`` sends the pixel sum as the pixel's loss report, one per pixel.

The pixel in progress at the stop starts from the clip sum of its clean words handed out so
far, so it still gets exactly one report. Words of that pixel that were handed out count as
delivered and add only their clip counts, and every word from the first one not taken adds its
counters as well. The word left at the output goes into the tree on its own in the cycle of
the stop, and a group that was partly handed out adds only its words from ``deliver_word_q``
on. For example, with the stop while word 5 of pixel 7 waits at the output, pixel 7 is
reported with the clip counts of its words 0 to 4 plus counters and clip counts of its words 5
to 63, and every later pixel with counters and clip counts of all 64 words.

A pixel can lose at most 64 words of four 14-bit counters and a 22-bit clip count (the wide
build), 272,629,440, which fits the 29 bits of the report, so the sums never saturate. The
scan checks this bound for its build when it is elaborated.

A pulse on ``scan_cmd_i.start`` together with ``scan_cmd_i.stop`` starts a scan that is
stopped from the beginning. It reads and clears the whole half and reports every pixel as
lost. The empty engine (see below) is built from such a scan.

.. list-table::
   :header-rows: 1
   :widths: 55 20 25

   * - Scan on an idle port, 128 pixels of 64 words (default and wide builds)
     - Cycles
     - Make target
   * - Scan stopped at its first word
     - 2,569
     - ``make test-accum``
   * - Scan started stopped (a half emptied after an abort), started in each of the 16 slot
       phases (wide build) and in two cases of the default build
     - 2,569 to 2,572
     - ``make test-accum``

The error bits of the remaining pixels are cleared as their last groups are dropped.
``scan_busy_o`` is high from the start until the half is cleared, the last word has left the
output register and the last group has left the adder tree. The last loss report is sent in
the cycle in which ``scan_busy_o`` falls. Under traffic every scan access is granted within 16
cycles, so a stopped scan ends within two slot periods per group of the half plus 128 cycles
(32,896 cycles in the default build), and the scan asserts this bound.

The scan must only be started on a half that is drained and receives no increments. The bank
asserts this.

Empty engine
------------

A half that nobody will read, after an abort or a frame that ended straight out of its
coarse phase, must still send its events to ``LOSS``. So after the power-up clear the
sequencer sets ``clear_cmd_i.empty`` on every clear command, and the accumulator hands such
a command to the empty engine (``bmb_accum_empty``) instead of the clear engine. The empty
engine is a second scan engine that is started stopped on each half of the command in turn,
half 0 first. It reads and clears every word and sends one loss report per pixel, with the
counters and clip counts of its clean words (see `Scan`_ for the adder tree).

The empty engine and the scan share each bank's scan port. The scan goes first, and a bank
grant goes to the empty engine only in a cycle in which the scan does not request that bank.
A bank returns a read three cycles after its grant, so the engine keeps a three-stage record
per bank of whose read it granted and routes each return by it. The scan requests a bank
only while its two-group buffer has room, so behind a slow consumer (the fine estimator,
say) the empty engine gets nearly every slot. The read block ahead of the scan slot is
raised while either engine is active.

The two engines share ``clip_valid_o`` as well. A report of the scan goes out at once, and a
report of the empty engine that meets one waits in a one-report hold until the next free
cycle. Each engine reports a pixel at most every eighth cycle, so the hold is always free
in time, and the engine asserts this.

.. list-table::
   :header-rows: 1
   :widths: 55 20 25

   * - Empty of random traffic, default build
     - Cycles
     - Make target
   * - One half on an idle port
     - 2,571
     - ``make test-accum``
   * - One half while the other half is scanned with backpressure
     - 2,820
     - ``make test-accum``
   * - Both halves in one command
     - 5,141
     - ``make test-accum``

``clear_busy_o`` is high from the cycle after the command until the last half is empty and
its last report has been sent.

Clear engine
------------

The clear engine writes zero words without reading them, so it runs only for the power-up
clear, before any event has been accepted (``clear_cmd_i.empty`` low). A pulse on
``clear_cmd_i.start`` clears the halves set in ``clear_cmd_i.halves``. Each bank steps
through every row of those halves on its own and writes a zero word under its valid code, one
row per cycle when the port is free of write-backs and reads. An idle block clears one half
in 1,025 cycles and both in 2,049 cycles in the default build (``make test-accum``).
``clear_busy_o`` is high until every bank is done. Starting a clear or an empty also clears
the error bits of those halves. As with the scan, the sequencer never lets increments into a
half while it is being cleared or emptied.

Maintenance port
----------------

The maintenance port takes one request at a time and answers each with one response.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Request
     - Effect and response
   * - normal write
     - ``data`` (low logical bits) is encoded with the address and stored. The response is
       all zero.
   * - raw write
     - ``data`` and ``check[s]`` (low check bits of each slice) are stored as given. The
       response is all zero.
   * - read
     - The response holds the corrected logical data, and for each slice the stored check
       bits, the syndrome and the corrected, uncorrectable and address flags.

Only the low ``row_bits`` bits of ``row`` are used. Slices beyond the build's slice count read
as zero in the response.

Response time
~~~~~~~~~~~~~

A maintenance access has to wait while its row is in the pipeline or the hold stage,
because the hold stage would later write an older value over a maintenance write, and a
maintenance read would miss the increments in flight. Under a stream into that word the row
is almost never out of the stages, so each bank clears the way for its slot in phase 8:

* in phases 4 to 7 a queue head for the maintenance row is not read and waits,
* in phase 5 no queue read is issued at all, so no eviction claims phase 8,
* a hold stage that holds the row writes it back first, at the latest in phase 7.

In phase 8 the row is then in no stage and the access wins the port. This needs the request
to wait at the bank from phase 4 on. The worst case is a request taken in cycle 0 whose
bank sees it first in cycle 1 in phase 5. It misses that slot and wins the next one in cycle
20. A write is answered in the cycle after its grant and a read four cycles after it, so
every response comes at most 24 cycles after the cycle in which the request was taken,
under any traffic, a continuous two-lane stream into the same bank or into the same word
included. ``bmb_accum`` asserts this bound. Each bank asserts that a request waiting through
phases 4 to 7 wins phase 8 and that no request waits 19 cycles for the port. On an idle
port a request is granted in the cycle its bank sees it.

A waiting request costs the queue of its bank the read in phase 5 and the slot, and stalls a
head for its row for up to five cycles. In the unit test of the default build the longest
response was 18 cycles under a stream of two distinct words per cycle into the same bank
and 21 cycles under both lanes on the very word that maintenance reads, and 15 and 16
cycles in the small and wide builds (``make test-accum``).

Injection
---------

While ``inject_i.arm`` is high, the next write of any kind (write-back, clear, scan zero,
maintenance) to ``inject_i.bank`` and ``inject_i.row`` is altered in slice ``inject_i.slice``.
Its check bits are computed over the address XOR ``inject_i.fold_flip`` (aligned at bit 0 of
the fold ``{bank, row}``), and its 39 physical bits are XORed with ``inject_i.flip``.
``inject_done_o`` pulses for one cycle, in the cycle after that write. No further write is
altered until ``arm`` has been low.

Bank conflicts
--------------

A one-port bank serves at most half an event per cycle when every event needs a read and a
write. A stream built to put two distinct words into the same bank every cycle, such as the
bank-0 words of many pixels in turn, needs four accesses per cycle from one port. The bank's
queue fills, ``inc_ready_o`` goes low, and the ingress drops and counts what its lane FIFOs
cannot hold, so the per-pixel invariant (accepted events equal counts plus losses) still
holds. The named structured streams do not do this. In the unit test none of them ever sees
``inc_ready_o`` low. Lifting the limit would need a private one-read-one-write copy per lane,
four times the SRAM, which the event statistics do not justify.

Note that at a sustained two events per cycle a lane FIFO of the ingress never empties
again, because each lane gets a new event every cycle and hands on at most one. Every cycle
with ``inc_ready_o`` low adds one request to that lane's FIFO for the rest of the phase, and
the eleventh such cycle drops an event. So what matters for the named streams is not how
long ``inc_ready_o`` stays low at a time but whether it goes low at all.

A hot word in a bank that also sees random words is served by the queue merge (see above).
The retroreflector case of the unit test (three events in four into one bin, the rest
uniform, two events per cycle for 900,000 events) never sees ``inc_ready_o`` low, alone or
while the other half is scanned.

Random traffic at two events per cycle into one half while the other half is scanned at full
speed uses about three quarters of the port time. Random words rarely meet in a queue, so
the merge does not help here, and the queue depth has to absorb the bursts. Eight entries
filled often enough to drop events over a whole phase, which is why the queue has 16. Over a
whole coarse phase of this traffic, with one scan of the other half or with scans back to
back, the queue and push stage hold at most 11 requests and ``inc_ready_o`` never goes low
(``make soak-accum``).

Verification
------------

``make test-accum`` builds ``dv/unit/accum/tb_accum.sv`` in the default, small and wide builds
and runs it on the macro models. The testbench keeps its own scoreboard of expected counts,
with saturation and clip applied as specified, and checks every scanned word, every clip
report, the ECC events and the counters. Each case prints one line, and any mismatch, assertion
or cycle watchdog makes the run fail.

The stimulus reaches the accumulator through a model of the ingress lane queues, which hold
10 requests each. An event that finds its lane queue full is counted as dropped and never
sent. Every case must drop nothing, except the one-bank stream, which asks more of one port
than it can give (see Bank conflicts). A case line shows the worst lane backlog and the drops.
``make test-accum`` also runs ``make soak-accum``, three whole coarse phases in the default
build (last row of the table).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - What it drives and checks
   * - clear after reset
     - Both halves cleared from random contents, clear and scan time, no ECC events
   * - random traffic
     - Both lanes every cycle, random half, pixel, word and counter, scans with and without
       random ``scan_ready``
   * - structured streams
     - Every event in one bin, every pixel in one bin, one pixel over all bins, word strides 1
       to 64, the same word on both lanes, with the worst queue fill, ``inc_ready_o`` never
       low and the SRAM reads
   * - saturation and clip
     - Counters driven past saturation, two counters of one word, a clip count driven to its
       maximum
   * - retroreflector
     - 450,000 cycles of two events, three in four into one bin of one pixel and the rest
       uniform over the half, then the same stream while the other half is scanned, with the
       worst queue fill, the longest run of ``inc_ready_o`` low, the reads of the hot word
       and the most queue entries it held
   * - scan under traffic
     - Random traffic into half 0 while half 1 is scanned at full speed, with the longest run
       of ``inc_ready_o`` low, then a one-bank stream while half 1 is scanned with
       backpressure, and the longest wait for a scan slot
   * - scan stop
     - Random traffic, a stop in the middle of pixel 3 under backpressure, nothing delivered
       afterwards, the half cleared. Then the same traffic emptied by a scan started stopped.
       Every loss report is checked against the testbench's record of the increments it
       pushed
   * - clear engine
     - One half cleared, the other kept
   * - single-bit
     - One macro-model bit flip in every physical bit position of a word, met by an increment
       and met by the scan, with exact counts and every event counted
   * - double-bit
     - Met by an increment (the word starts again from zero, pixel flagged for the whole scan)
       and met by the scan (flagged from that word on), reported once
   * - stuck address bits
     - Every row address bit stuck in every macro column (one bank for each pair), reported
       as an address error with bank, row and slice
   * - maintenance
     - Normal and raw writes, check-bit, data-bit, double-bit and address faults read back with
       their flags and syndromes, a read of a word in the hold stage
   * - injection
     - A data-bit flip on a write-back, a folded-address flip on a maintenance write
   * - maintenance under traffic
     - Writes and reads of other rows of the bank under a stream of two distinct words per
       cycle into that bank, then reads of the very word that both lanes hit every cycle,
       each read between the last read and the model; every response within 24 cycles,
       every word exact in the scans that follow
   * - trusted clip counts
     - Words with clip counts of 1,000,000 to 3,000,000, a double-bit and an address error
       injected through ``inject_i`` and met by increments (the words start from zero) or
       only by the scan (counters and clip as read, clip left out); both pixels' clip reports
       exact against the model
   * - scan start phases
     - A scan of half 1 started in each of the 16 phases of the slot counter under the
       one-bank stream into half 0, no scan access waiting 16 cycles
   * - ECC event pair
     - A single-bit and a double-bit fault in two words of one scan group, read by the scan
       in the same cycle, in both bank orders: one event on the port with both kind flags,
       the double-bit event forwarded, each counter up by one
   * - stopped scan
     - A stop in the middle of pixel 7 with its word 5 waiting at the output and a stop with
       the last word of pixel 2 waiting, a double-bit and an address error among the dropped
       words (they add nothing), a stop at the first word, and a half started stopped with one
       pixel of 64 words at their largest counters and clip counts. Every loss report exact,
       with the wind-down times
   * - empty engine
     - Random traffic in both halves, then half 0 emptied on an idle port, half 0 emptied
       while half 1 is scanned with backpressure, and both halves emptied by one command.
       Every loss report against the testbench's record of the increments, and both halves
       scanned back as zero
   * - whole phases
     - 450,000 cycles of two events into half 0 while half 1 is scanned: random traffic with
       one scan, random traffic with scans back to back, the retroreflector with scans back
       to back, each checked by a scan of half 0 (``make soak-accum``)
