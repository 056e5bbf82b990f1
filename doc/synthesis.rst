Synthesis and timing
====================

The default build of ``bmb_tcspc`` is synthesized for the ASAP7 PDK with the OpenROAD flow
(Yosys with the slang front end) and then timed in OpenSTA at the slow corner. We use it to
check that the RTL closes 450 MHz before any physical design is done, and to keep track of
cell count and area. ``make synth`` runs both steps and writes a short report.

Running it
----------

``make synth`` needs the OpenROAD flow, with ``FLOW_HOME`` set to its ``flow`` folder, and
``yosys``, ``openroad``, ``sta`` and ``python3`` on the path. Every run synthesizes from
scratch into ``$(BUILD)/synth``. ``RTL`` can point at another RTL folder, as for the other
targets. The flat synthesis alone takes about 24 minutes, 70% of its CPU time in ABC, and
needs 1.8 GB of memory. With the hierarchical run beside it (see below), the whole target
took 25 minutes on an eight-core machine. The timing run takes under a minute.

``make synth SYNTH_BUILD=small`` runs the same flow on the small build (``Cfg`` set to
``bmb_pkg::CfgSmall`` through the flow's ``VERILOG_TOP_PARAMS``) into
``$(BUILD)/synth_small``. It exists for the gate-level runs below, whose netlist it keeps
smaller. Its timing report is written but is not a figure of the release.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - File in ``$(BUILD)/synth``
     - Contents
   * - ``synth_report.txt``
     - Summary: slack, cells and area, cells and area by unit, slack by unit, the worst
       paths
   * - ``sta/sta_worst10.txt``
     - The ten worst paths in full, with fanout, load and slew
   * - ``sta/sta_summary.txt``
     - Start point, end point and slack of the worst path to every endpoint
   * - ``flow/results/asap7/bmb_tcspc/base/1_2_yosys.v``
     - Netlist
   * - ``flow_hier/reports/asap7/bmb_tcspc/base/synth_stat.txt``
     - Cells and area of every module from the run that keeps the hierarchy
   * - ``flow.log``, ``flow_hier.log``, ``sta/sta.log``
     - Logs of the two flow runs and of OpenSTA

``make synth`` runs the flow twice, side by side. The first run flattens the design as
usual, and its netlist is the one that is timed and whose totals are reported. A flat
netlist no longer tells which unit a gate came from, so the second run sets
``SYNTH_HIERARCHICAL=1`` and keeps the hierarchy, and its own ``stat`` gives the cells and
area of each module. The yosys-slang front end names every elaborated module after its one
instance (``bmb_accum_bank$bmb_tcspc.u_accum.g_bank[0].u_bank``), so the report adds up the
modules at and below each unit's instance path. The flow's ``SYNTH_MINIMUM_KEEP_SIZE`` of
1,000 NAND2 equivalents flattens small modules into their parents, which keeps their cells
inside the same unit. The second run is only counted and never timed. Because no logic is
optimized across the kept boundaries, its totals differ slightly from the flat run, and the
report prints both. The two runs take two cores.

The target fails when the flow fails, when OpenSTA reports an error or a warning or stops
early, when a report section is missing or has a line that cannot be parsed, and when the
period of ``clk_i`` in the clock report is not ``clk_period`` of ``syn/bmb_tcspc.sdc``.
The cells by unit must account for every cell of the hierarchical run, every unit and each
of the eight banks must have cells, and both runs must hold the same macros. Negative slack does
not fail it. The report then says ``VIOLATED`` and lists the failing paths, so a
timing miss is a result to read and not a broken build.

The pieces are ``syn/config.mk`` (flow settings), ``syn/bmb_tcspc.sdc`` (constraints),
``syn/synth.sh`` (the run), ``syn/sta.tcl`` (the OpenSTA script) and ``syn/synth_report.py``
(the summary).

Flow settings
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The RTL needs a full SystemVerilog front end (type parameters, packed structs in a
       package)
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Yosys's own synthesis script skips ABC. The flow then maps the netlist once with
       its own ABC run against the cell libraries, with the clock period as the target.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeram7_2048x39``, ``fakeram7_128x64``
     - The SRAM macros behind ``bmb_sram_sp``. The flow refuses an inferred memory of more
       than 4,096 bits, so every larger array must be a macro. The default build uses 24
       ``fakeram7_2048x39`` (eight banks of three columns).
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The macros have no layout. This only matters past synthesis.
   * - ``CORNER``
     - ``WC``
     - Slow corner: SS RVT libraries at 0.63 V and 100 C

The macro Liberty files are in ns and pF, the cell libraries in ps and fF. OpenSTA converts
each library in its own units. The SDC is written in ps and fF because the cell libraries
are read first.

Constraints
-----------

All times below are for the one clock ``clk_i`` with a period of 2222 ps (450 MHz). The
clock is ideal. The port delays go on every input except ``clk_i`` and ``rst_ni`` and on
every output, so the same file also constrains a unit laid out on its own (see
:doc:`layout`).

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Ports
     - Delay
     - Reason
   * - Inputs: TDC lanes, shot markers, AXI4 responses, APB4
     - max 667 ps, min 111 ps
     - The sender may use 30% of the period, and its output does not change until 5% of
       the period after the edge.
   * - Outputs: AXI4 write master, APB4 read data and response, ``irq_o``
     - max 667 ps, min −111 ps
     - The receiver needs 30% of the period for its own logic and setup, and a hold time of
       5% of the period.
   * - Inputs and outputs of a unit laid out on its own
     - max 1111 ps, min 111 ps (−111 ps at outputs)
     - The sender and the receiver of a path between two units share the period. The ports
       of a path through a unit without a flop have budgets of their own (see
       :doc:`layout`, Units as flow tops).
   * - Inputs and ``rst_ni``
     - driven by ``BUFx2_ASAP7_75t_R``
     - A realistic input slew
   * - Outputs
     - 4 fF load
     - About the load the flow assumes inside ABC

There are two timing exceptions, both about the reset:

* ``rst_ni`` of ``bmb_tcspc`` is a false path. It is asynchronous to ``clk_i`` and only
  reaches the two flops of ``bmb_rst_sync``. In a unit, ``rst_ni`` is the output of that
  synchronizer and gets the input delays of the table.
* Recovery and removal checks on every asynchronous reset pin are false paths in
  ``syn/sta.tcl``, not in the SDC. Until placement the synchronized reset is a single
  unbuffered net into every flop, so a delay computed for it now would mean nothing. The
  layout times these checks after placement has built the reset buffer tree.

Results
-------

Measured with ``make synth`` on the default build, slow corner, on commit 59b7bbf. The flow
ran on an eight-core machine shared with four layouts.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Unit
   * - Worst setup slack
     - 110.1
     - ps
   * - Total negative slack
     - 0.0
     - ps
   * - Failing endpoints
     - 0 of 50,216
     -
   * - Standard cells
     - 378,770
     -
   * - Standard cell area
     - 49,212.3
     - µm²
   * - SRAM macros
     - 24 ``fakeram7_2048x39`` and 3 ``fakeram7_128x64``
     -
   * - Macro area
     - 81,524.5
     - µm²
   * - Total area
     - 130,736.8
     - µm²

450 MHz is met before placement, at the ports and in every unit, with at least 110 ps to
spare. The worst path into each unit:

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Unit
     - Slack (ps)
     - Worst path
   * - ``bmb_accum``
     - 110.1
     - a bank's correct-stage valid (``fix_valid_q``) through the merge of pending
       increments and the saturating add into the hold word (``hold_word_q``)
   * - ``bmb_result``
     - 242.9
     - the sequencer's timestamp through the commit point's age check to the record
       queue's count
   * - ``bmb_regs``
     - 299.0
     - ``paddr_i`` to ``pslverr_o``'s flop
   * - ``bmb_peak``
     - 331.9
     - matched filter taps to the sum of squared taps
   * - ``bmb_fine``
     - 437.4
     - peak bookkeeping of the estimator (``st_count_q`` to ``buf_peak_bin_q``)
   * - ``bmb_seq``
     - 592.3
     - the frame end index to the degraded frame count
   * - ``bmb_ingress``
     - 710.4
     - loss counter update
   * - Top-level ports
     - 1,385.2
     - ``m_axi_awvalid_o`` from its flop

The same RTL in the bank gave 307.1 ps in the run of commit 49cef2a, before the fine
estimator's age compare became a kept module. ABC maps the whole flat netlist at once, so a
change anywhere can move slack elsewhere by this much. The accumulator's logic outside its
banks belongs to no unit that is laid out alone (see :doc:`layout`), so ``make synth`` is
its only timing. The report does not separate it from the banks. In the run of commit
49cef2a its worst path had 338.0 ps, from a bank's address error flag into the error
counters.

Cells and area of each unit come from the run that keeps the hierarchy (see Running it).
The area includes the macros, so the accumulator and its banks carry the 24 histogram
macros and the result store the three table macros. That run has 421,681 standard cells in
total against 378,770 in the flat run, because no logic is optimized across the kept
module boundaries.

.. list-table::
   :header-rows: 1
   :widths: 40 20 15 25

   * - Instance
     - Standard cells
     - Macros
     - Area (µm²)
   * - ``u_ingress``
     - 88,361
     - 0
     - 10,537.4
   * - ``u_accum``
     - 110,763
     - 24
     - 95,338.0
   * - ``u_accum.g_bank[0..7].u_bank``, each
     - 8,354 to 9,181
     - 3
     - 11,225.1 to 11,320.5
   * - ``u_peak``
     - 32,113
     - 0
     - 3,755.2
   * - ``u_fine``
     - 78,149
     - 0
     - 10,235.9
   * - ``u_seq``
     - 5,774
     - 0
     - 769.5
   * - ``u_result``
     - 62,680
     - 3
     - 9,326.1
   * - ``u_regs``
     - 43,829
     - 0
     - 5,423.0
   * - ``bmb_tcspc`` (ports, reset synchronizer)
     - 12
     - 0
     - 1.4

Timing fixes in the RTL
~~~~~~~~~~~~~~~~~~~~~~~

Nine paths are shaped for 450 MHz. In their plain form they miss it or leave too little
for the wire delay of placement. The structure below leaves everything seen at the ports as
it is, except that the register unit's reads described last take a wait state more.

The accumulator's bank queue merges a request into a waiting entry of the same row. Done in
the cycle the request arrives, the path ran from the read pointer of an ingress lane FIFO
through the lane merge, the bank hash, the row compare against all 16 entries and the merged
increment into the queue head register, and missed 450 MHz by 581 ps. Each bank now
registers its two requests in a push stage and compares the staged requests with the queue
in the next cycle. The fill level that ``inc_ready_o`` is made from counts the staged
requests, so it is still a function of flops. See the Push stage section of the accumulator
document.

The accumulator's hold stage must add an increment to its word in the cycle the increment
arrives, because it absorbs back-to-back requests for the same word. The path goes from the
queue head through the merge of pending increments and the saturating add. Each bank keeps
its queue head in a register, loaded with the entry that will be at the read pointer after
this cycle's pop, merges and pushes, and registers the row compares of that entry against
the syndrome, correct and hold stages along with it, so neither the compares nor the queue
are in this path. The saturating add finds a counter's overflow from its headroom (the
inverted count) and the short delta, and adds the overflow to the clip count with a carry
select. So the late delta never runs through a counter's carry chain and the 22-bit clip
adder in series.

The register unit checks a write to a shot count against the sum of all three counts. Each
of the three sums is formed with the written value in its place, and the address decode
only selects a finished compare, so the decode and the adder are not in series.

The wrap sweep marks every record waiting in the result store at once. Computed in the
mark cycle, the age compare against the sweep time ran through the record queue's head
multiplexer, the table port's arbitration and the SECDED encoder into the table macros,
and missed 450 MHz by 645 ps. Every holder now registers its compare a cycle before the
mark, from both the record it holds and the record it may take in that cycle, so the mark
pulse only gates flops.

The register unit answers an APB read from flops only. A table answer that arrives in the
access phase is registered and the transfer ends a cycle later, PREADY is a flop set in the
cycle before the transfer ends, and PSLVERR of a write to an idle-only register waits a
cycle for its sample of ``STATUS.IDLE``. So no path runs from a port to a port, and the
setup-phase answer of ``LG`` words 1 to 3 ends at ``prdata_q`` (see the Registers document,
Bus behaviour).

The fine estimator's stale mark compares the block timestamp, which arrives 15% into the
cycle, with the frame's timestamp and must leave the unit in ``res_o`` 35% later. In the
flat netlist the flow's ABC run maps that 16-bit age compare as a ripple borrow of 14
majority cells, because ABC takes every input to arrive at the clock edge and so sees no
need for speed, and the layout missed setup by 22.1 ps. The compare is therefore the module
``bmb_ts_age`` with the ``keep_hierarchy`` attribute. Mapped on its own, its one path is
critical and ABC balances it. In ``make pnr UNIT=bmb_fine`` the path is no longer among the
unit's worst, which start at +26.6 ps (see the Layout document, Results). Both ``make synth``
and ``make pnr`` keep the module, and ``syn/synth_report.py`` adds its cells to the flat
total.

The ring writer's response watchdog used to subtract a 25-bit cycle stamp, chosen by the
response pointer, from a free-running cycle count and compare the difference with
``WATCHDOG`` in the cycle of the timeout, and had 12.8 ps left. Each of the four response
slots now counts its own wait, stopping at the largest ``WATCHDOG`` value, and compares it
on its own, so the pointer only picks a finished compare. Both counts of owed responses are
formed before the timeout picks one.

A single sweep time register would feed every age compare of the result store, 42 loads on
one net, and that net alone made up 1.1 ns of the path to the table's stale marks. The
sweep therefore loads eight copies of the register in the same cycle, one each for the
input stage, the update queue, the table and the commit point and four for the record
queue, eight slots each. No copy feeds more than nine compares.
Yosys would merge identical flops again (``opt_merge``), so every copy's process carries a
``keep`` attribute. ``make check-result-copies`` synthesizes ``bmb_result`` alone in Yosys
(``synth -flatten -noabc``, ``opt -full``, ``opt -purge``) and fails unless all 128 flops of
the copies are kept and no copy bit has more than 18 gate inputs. It finds 1 to 18 inputs
per copy bit, where the single register had 41 to 82.

The record check code (``bmb_pkg::record_check``) was written as the bit-serial CRC-8 and
mapped to a long XOR chain in some runs. It is now one parity per check bit over a constant
mask of the 120 body bits. The masks are computed at elaboration by a constant function from
the CRC definition in the Interface document, and a constant input bit carries the initial
value and the final XOR. The proof ``dv/formal/record_check`` shows the new form equal to
the bit-serial one for every body (``make formal``).

Gate-level runs of the whole block
----------------------------------

The flat netlist that ``make synth`` leaves in
``$(BUILD)/synth/flow/results/asap7/bmb_tcspc/base/1_2_yosys.v`` can be simulated with the
platform's RVT cell models and the testbench's SRAM models (``dv/models``). We use it to
check that synthesis kept the function of the RTL and that the block comes out of reset
cleanly when every flop and macro word starts unknown. The targets run outside CI, read
the netlist from ``GATE_NETLIST`` (by default the path above) and fail when it is missing.
With ``SYNTH_BUILD=small`` they take the netlist of ``make synth SYNTH_BUILD=small`` from
``$(BUILD)/synth_small`` instead, and the testbench is built for the small build
(``Build=1``), so both runs below can be made on the same, smaller netlist.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - What it does
   * - ``make gate-sim``
     - Compiles the netlist with the top-level testbench in Verilator and runs the tests
       in ``GATE_TESTS`` (``smoke`` by default), each judged by its PASS line
   * - ``make gate-sim-rtl``
     - The same gate build of the testbench with the RTL in place of the netlist
   * - ``make gate-reset-top``
     - Runs the netlist in Icarus from an all-X state through reset and fails if a
       control output is X afterwards

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Variable
     - Default
     - Use
   * - ``SYNTH_BUILD``
     - ``default``
     - ``small`` for the netlist and testbench of the small build
   * - ``GATE_TESTS``
     - ``smoke``
     - Top-level tests to run
   * - ``GATE_JOBS``
     - ``2``
     - Verilator and C++ compile jobs
   * - ``GATE_OPT``
     - ``-O1``
     - C++ optimization of the design
   * - ``GATE_FLAGS``
     - empty
     - Further Verilator options, for example ``--output-split 20000``

Top-level test on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-sim`` builds the testbench with ``BMB_GATE`` defined around the netlist
(``syn/gate_sim.sh``). The four combinational cell files of the platform are used as they
are. The platform's flop models are UDP tables clocked by the delayed signals of
``$setuphold``, and Verilator ignores specify blocks, so those signals are never driven.
``syn/gate_cells.v`` therefore holds models of the ASAP7 flops with the same function, and
the script fails if the netlist uses a sequential cell that has no model there. Flops and
macro contents start random (``--x-initial unique``, ``+verilator+rand+reset+2``), as in
the RTL tests. A netlist has its build fixed by synthesis, so the testbench instantiates it
without parameters (``BMB_GATE_NETLIST``), while ``make gate-sim-rtl`` passes the build's
``Cfg`` to the RTL.

The RTL testbench watches the unit channels inside the block and binds cover points and
macro fault hooks into it. A netlist has none of those signals, so the gate build leaves
out the bound modules (``u_tb_chan_mon``, ``u_tb_table_mon``, ``u_tb_ram_hook`` and
``u_tb_cover``) and compiles only the named tests with the tasks and declarations they
use, which ``dv/tb/bmb_tb_gate_tests.py`` takes from ``dv/tests/top/bmb_top_tests.svh``. A
test that reaches into the design is refused. Without a scan channel, the scoreboard takes
each half's histogram from the events that the reference ingress accepted into it, with
counters that saturate as the design's do, when the half's phase ends. The model's peak
search then places the windows that the reference ingress and the fine estimator model
use. Every record is judged against the model when it reaches the ring. A design that
loses an event or places a window elsewhere is seen through other records, other
``REJ_FINE`` and ``LOSS`` values, or not at all if the difference never reaches a record
(for example an ambient estimate one step off).

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Check of ``test-top-smoke``
     - RTL
     - Netlist
   * - Every record in the ring equal to the reference model, pixel order within a frame,
       one timestamp per frame and its value against the cycle count, no cause set,
       degraded flag of the frame with the lost marker
     - yes
     - yes, on the histograms taken from the events
   * - Ring slot addresses, record check code (testbench CRC-8 and the model), one record
       per pixel of each finished frame
     - yes
     - yes
   * - ``RING_WPTR`` against the OKAY responses while running and at the end,
       ``RING_SENT``, the three ``RING_DROP_*`` counters against the records not in the
       ring
     - yes
     - yes, no record may be missing
   * - ``ACCEPTED``, ``DROPPED`` and every ``REJ_*`` counter against the reference ingress
     - yes
     - yes
   * - ``LOSS`` of every pixel equal to its clips plus its drops, no drop
     - yes
     - yes, clips of the histograms taken from the events
   * - ``SHOTS_LOST`` and ``DEGRADED_FRAMES`` after one lost marker
     - yes
     - yes
   * - AXI4 and APB4 protocol checks, outputs idle while ``rst_ni`` is low, the waits for
       ``STATUS.CLEARED`` and ``STATUS.IDLE``, the cycle watchdog
     - yes
     - yes
   * - Scan channel: word order, last flag, each word's clip count, accepted events equal
       counts plus clips plus drops per pixel and half, clip reports
     - yes
     - no
   * - Every context entry equal to the model's peak search
     - yes
     - no
   * - Every record at the estimator output, before the ring
     - yes
     - no
   * - Design assertions, cover points and the ``COVER`` counts of the internal channels
     - yes
     - no, synthesis removes the assertions

Reset of the netlist
~~~~~~~~~~~~~~~~~~~~

``make gate-reset-top`` uses the check of a laid-out unit (Layout document, Gate-level reset
check) on the whole block, with the two SRAM models added. Icarus starts every flop at X,
and the testbench sets every word of the 27 macro models to X one step after time 0, since
the models fill their arrays with random words. Every input except the clock and the reset
is held at zero. After two cycles with ``rst_ni`` high, at least one of the six control
outputs below must still be X, so the check is shown to be able to fail. Then ``rst_ni`` is
held low for four cycles and released between edges, and four cycles later each control
output must be known. The other outputs are only reported. The macros must all sit in the
top module, as in the flat netlist, or the target fails, because a macro in a submodule
would not be set to X. Note that a macro model gives
random known words in a cycle without a read, so X from the arrays reaches the logic only
through a read.

Results
~~~~~~~

The runs below were made on an eight-core machine with up to three runs side by side, on
the netlists that ``make synth`` and ``make synth SYNTH_BUILD=small`` made from the RTL of
commit 49cef2a. Memory is the peak resident size of the largest process.

.. list-table::
   :header-rows: 1
   :widths: 26 20 14 14 26

   * - Target
     - Netlist
     - Time
     - Memory
     - Result
   * - ``make synth SYNTH_BUILD=small``
     - small build, 245,039 cells
     - 15 min (29 min CPU)
     - 1.4 GB
     - Netlist written, +176.8 ps worst slack
   * - ``make gate-reset-top SYNTH_BUILD=small``
     - small build
     - 53 s compile, 34 s run
     - 3.0 GB
     - Pass
   * - ``make gate-sim-rtl SYNTH_BUILD=small``
     - RTL, small build
     - 80 s compile, 17 s run
     - 0.5 GB
     - Pass
   * - ``make gate-sim SYNTH_BUILD=small``
     - small build
     - 2,541 s compile, 546 s run
     - 4.7 GB
     - Pass
   * - ``make gate-reset-top``
     - default build, 381,096 cells
     - 83 s compile, 44 s run
     - 4.7 GB
     - Pass
   * - ``make gate-sim-rtl``
     - RTL, default build
     - 75 s compile, 22 s run
     - 0.5 GB
     - Pass
   * - ``make gate-sim``
     - default build
     - 4,349 s compile, 258 s run
     - 7.3 GB
     - Pass

The small build's netlist has 245,039 standard cells and 19 macros (16
``fakeram7_2048x39`` and 3 ``fakeram7_128x64``), with 32,367 flops of which 11,268 have an
asynchronous reset. The default build's netlist has 24 ``fakeram7_2048x39`` and 3
``fakeram7_128x64`` macros and 48,548 flops, of which 22,131 have an asynchronous reset.

``make gate-reset-top`` passes on both netlists with the same counts. All six control
outputs are X before reset, 11 of the 19 outputs in all, and every one of the 19 outputs is
known four cycles after reset.

``make gate-sim-rtl`` passes ``test-top-smoke`` on the RTL of both builds. At the small
build the test runs 360,511 cycles and leaves 96 records in the ring, every one equal to the
model, with 3,846 accepted events and no drop or clip. At the default build it runs 376,003
cycles with 384 records and 15,712 accepted events. So the histograms taken from the events
give the same records as the scanned ones, and the port checks hold without the monitors.

``make gate-sim`` (two jobs, ``GATE_OPT=-O1``) passes ``test-top-smoke`` on the netlists of
both builds. On the small build the test runs 360,388 cycles and leaves 96 records in the
ring, every one equal to the model, with 3,848 accepted events and no drop or clip. On the
default build it runs 376,042 cycles with 384 records, every one equal to the model, and
15,849 accepted events. The counts differ slightly from the RTL runs. The netlist starts
from other random states, so we expect the test's waits for the block to end in other
cycles and its random stream to be drawn at other times, but the difference was not
traced. Of the compile, Verilator takes 1,609 s to convert the small build's netlist and
885 s to build the C++, and 3,643 s and 611 s for the default build. Profiles of an
earlier run put more than 99% of the conversion's samples on one loop that counts the
length of a linked list, and its cost grows faster than the cell count (a chain of
``AO21x1_ASAP7_75t_R`` cells alone took 21 s for 5,000 cells, 46 s for 10,000 and 141 s
for 20,000).

What is not covered
-------------------

* No floorplan, placement, clock tree or routing, so there are no wire parasitics. Net
  delays come only from pin loads and the buffering ABC adds. High-fanout nets, such as the
  synchronized reset and wide enables, are not buffered yet.
* The clock is ideal, with no uncertainty for skew or jitter.
* No hold analysis. Without a clock tree, hold slack means little. The minimum port delays
  are in the SDC for the stages after placement.
* Reset recovery and removal are not timed (see Constraints).
* Only the slow corner is run. The small build is synthesized only for the gate-level runs,
  and the wide build is not synthesized.
* The macros are timed with the placeholder ``fakeram7`` models, which have a fixed 218 ps
  clock-to-output delay and a 50 ps setup time.
* The netlist is not checked for logical equivalence against the RTL, and only
  ``test-top-smoke`` runs on it.
* The platform's adder map puts half adders of the weakest drive (``HAxp5``) into the
  netlist although the platform lists ``xp`` cells as not to be used. They sit on some of
  the worst paths.
