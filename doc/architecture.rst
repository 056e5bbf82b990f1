Architecture
============

Bamberg-TCSPC turns a stream of SPAD photon timestamps into two ranged returns per pixel
and frame. Events enter on two lanes per cycle, are checked by the ingress and are added
into histograms held in eight banks of SECDED-protected SRAM. A frame first builds a coarse
histogram of every pixel over the whole 2.048 us window. During a short gap the coarse
histograms are searched for the two strongest returns, and the result places two narrow
fine windows per pixel, each two coarse bins wide. The fine phase then histograms only
those windows at 125 ps resolution (500 ps in the small build), and during the next frame's coarse phase the fine estimator turns each
window into a range in millimeters. Every result leaves the block as a 128-bit record with
a check code and a timestamp, written into a host ring over AXI4.

The whole block runs on one clock (450 MHz) with one active-low asynchronous reset, whose
release is synchronized inside the block. APB4 and AXI4 run on the same clock.

Block diagram
-------------

::

   ev lanes x2 ──► ┌─────────┐ inc x2 ┌──────────────┐ scan words ┌───────────┐
   markers ──────► │ ingress │ ─────► │ accumulator  │ ─(half 0)─►│ peak      │
                   │         │ ◄───── │ 8 banks,     │            │ search    │
                   │ windows │  clip  │ SECDED,      │            └─────┬─────┘
                   └──┬───▲──┘        │ scan, clear  │                  │ ctx
              shots   │   │ phase     └──────────────┘ ─(half 1)─► ┌────▼─────┐
                   ┌──▼───┴──┐  drain, scan, clear                 │ fine     │
                   │sequencer│ ──────────────────────────────────► │ estimator│
                   └─────────┘                                     └────┬─────┘
                                                                        │ records
   APB4 ◄────────► ┌─────────┐  ctrl, status, events               ┌────▼─────┐
   irq_o ◄──────── │registers│ ◄─────────────────────────────────► │ result   │ ──► AXI4
                   └─────────┘                                     │ store    │
                                                                   └──────────┘

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Module
     - Job
   * - Ingress
     - ``bmb_ingress``
     - lane parity, pixel, window and phase checks, marker parity and gap detection, fine
       window table, lane queues, per-pixel loss counters (:doc:`ingress`)
   * - Accumulator
     - ``bmb_accum``
     - eight banks, lane merge, per-bank read-modify-write pipelines with forwarding and
       write-back hold, clip counts, SECDED with folded address, scan with clear, clear
       engine, maintenance port (:doc:`accumulator`)
   * - Peak search
     - ``bmb_peak``
     - ambient estimate, matched filter, Poisson threshold, top-two selection, window bases
       (:doc:`peak`)
   * - Fine estimator
     - ``bmb_fine``
     - background subtraction, up to two peaks per window, centroid, walk and offset
       correction, range, intensity, confidence (:doc:`fine`)
   * - Sequencer
     - ``bmb_seq``
     - phases, half roles, drain, deadlines, timestamps, power-up clear (:doc:`sequencer`)
   * - Result store
     - ``bmb_result``
     - record check code, record queue, ring writer (:doc:`result_store`)
   * - Registers
     - ``bmb_regs``
     - APB4 slave, configuration, counters, error log, interrupt queue, maintenance and
       injection controls (:doc:`registers`)

Shared pieces sit beside them: the package ``bmb_pkg`` with the one build configuration
struct and the channel structs, the SECDED encoder, syndrome and correction modules, the
SRAM wrapper ``bmb_sram_sp``, a FIFO, a skid buffer, the reset synchronizer and a
sequential divider. Units talk only through valid/ready channels (valid-only where the
receiver can always take the transfer), and their payloads are structs passed to the
modules as type parameters.

Builds
------

Three builds are defined in ``bmb_pkg`` as values of the configuration struct
``bmb_cfg_t``, and the block takes one of them as its parameter ``Cfg``. The test and lint
targets number them 0, 1 and 2 (``build_cfg``).

.. list-table::
   :header-rows: 1

   * - Build
     - Number
     - ``Pixels``
     - ``CoarseBins``
     - ``FineBins``
     - ``FineBinTicks``
     - ``CounterBits``
   * - default
     - 0
     - 128
     - 256
     - 128
     - 1
     - 12
   * - small
     - 1
     - 32
     - 128
     - 64
     - 4
     - 10
   * - wide
     - 2
     - 128
     - 256
     - 128
     - 1
     - 14

A coarse bin is ``16384 / CoarseBins`` ticks wide and a fine bin ``FineBinTicks`` ticks. A
fine window of ``FineBins`` bins always spans two coarse bins (128 ticks in the default and
wide builds, 256 in the small build), and elaboration fails for a configuration where it
does not.

Frame timing
------------

.. list-table::
   :header-rows: 1
   :widths: 18 22 25 35

   * - Phase
     - Ingress
     - Accumulator
     - Scan of the other half
   * - coarse, frame N
     - coarse bins into half 0
     - accumulate half 0
     - fine estimator reads half 1 (frame N-1)
   * - gap, frame N
     - events rejected
     - drain half 0
     - peak search reads half 0 and writes the windows
   * - fine, frame N
     - window bins into half 1
     - accumulate half 1
     - none

The coarse phase always uses half 0 and the fine phase half 1. Each half is read exactly
once per frame by a scan that writes zero behind every word it reads, so that clear is also
the scrub: every word gets a fresh code once per frame.

Histogram memory
----------------

A pixel owns 64 words of four counters in either mode (32 in the small build). A coarse
word ``w`` holds bins ``4w`` to ``4w+3``. A fine word ``w`` holds bins of window ``w/32``.
The accumulator therefore does not know about modes. Each word also carries a 22-bit clip
count that adds up the increments saturation threw away in that word. A fine phase of
1,200 shots at two events per cycle into one bin clips about 2.7 million increments, so
22 bits are needed.

The default build has eight one-port banks of 2,048 rows. Each row holds one word of 70
data bits, cut into three slices of 24 bits. Every slice sits in its own 39-bit
``fakeram7_2048x39`` macro together with its own 7 Hsiao check bits, which cover the slice
and the 14-bit physical address (bank and row). The address is folded into the code but not
stored. A word read from the wrong row, for example through a stuck address bit of one
macro, gives the syndrome of an address column and is reported as an address error. We
give each macro its own code because a stuck address bit in one macro of a wide word mixes
slices of two rows, and a single code over the mixed word can mistake three differing bits
for a correctable one. This is the complementary-address idea of the ARINC 429 Data
Concentrator paper (section 4) applied to a folded code.

.. list-table::
   :header-rows: 1
   :widths: 25 15 15 15 15 15

   * - Build
     - Data bits
     - Slices
     - Slice data
     - Check bits
     - Macros
   * - default (12-bit counters)
     - 70
     - 3
     - 24
     - 7
     - 24
   * - small (10-bit counters)
     - 62
     - 2
     - 31
     - 7
     - 16
   * - wide (14-bit counters)
     - 78
     - 3
     - 26
     - 7
     - 24

The bank of word ``w`` of pixel ``p`` is ``w[2:0] XOR hash(p, w[5:3])``, and its row is
``{half, p, w[5:3]}`` (in the small build the group ``w[4:3]`` is zero-extended to three
bits and the row is ``{half, p[4:0], w[4:3]}``). The hash is

``hash(p, g) = S[g XOR p[2:0]] XOR p[5:3] XOR {p[6], 0, p[6]}``

where ``S`` is the fixed permutation ``S[0..7] = 0, 1, 3, 6, 7, 4, 5, 2``
(``bmb_pkg::bank_hash``). Any aligned group of eight words of one
pixel covers all eight banks, so the scan reads eight words per cycle, and the permutation
breaks the linear patterns that a plain XOR maps onto one bank (a word stride of 9 in one
pixel, for example).

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Memory
     - Default size
     - Implementation
   * - Histogram banks
     - 8 x 2,048 x 117 bits
     - three ``fakeram7_2048x39`` per bank behind ``bmb_sram_sp``
   * - Window table (ingress)
     - 128 x 32 bits
     - flip-flops
   * - Context table (fine estimator)
     - 128 x 28 bits
     - flip-flops
   * - Loss counters (ingress)
     - 128 x 24 bits
     - flip-flops
   * - Offset and walk tables (registers)
     - 128 x 16 and 64 x 16 bits
     - flip-flops
   * - Record queue (result store)
     - 32 x 128 bits
     - flip-flops

Every RAM sits behind ``bmb_sram_sp``. Arrays over 4,096 bits map to ASAP7 macros, smaller
ones to flip-flops. The testbench has its own models of the macros, because the platform's
models OR the write data into the array.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Quantity
     - Figure
   * - Lane capacity
     - 2 events per cycle, 900 M/s
   * - Worst sunlight
     - 409.6 M/s, 0.91 events per cycle
   * - Bank accesses for random traffic
     - 4 of 8 per cycle
   * - Clip count per word
     - 22 bits, one full fine phase at two per cycle into one bin
   * - Coarse turnaround
     - 8,192 words at one per cycle plus latency, target 16,384 cycles
   * - Fine estimation
     - 8,192 words and up to 512 divisions, deadline about 450,000 cycles
   * - Ring traffic
     - 128 records of 16 bytes per 4.05 ms frame
   * - One tick of range
     - 18.737 mm, so 2 mm is 0.107 tick
