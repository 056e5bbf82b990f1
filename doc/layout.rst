Layout
======

The whole block synthesizes to about 381,000 cells and 27 SRAM macros, which is more than one
run of the OpenROAD flow can place and route on our machines. We therefore lay out the block
one unit at a time. Each unit (``bmb_regs``, ``bmb_peak`` and so on) is the top of its own
flow run, from synthesis through detailed routing, with the same flow configuration and the
same SDC as ``make synth``. A unit is clean when every net is routed, detailed routing leaves
no DRC violation, and setup and hold slack are positive at the slow and the fast corner with
the extracted parasitics and the built clock tree.

Running it
----------

``make pnr UNIT=bmb_regs`` lays out one unit. ``make pnr`` lays out every unit of
``PNR_UNITS`` in turn and fails if any of them fails. The flow runs with ``NUM_CORES=2``
unless told otherwise. It needs ``FLOW_HOME`` as for ``make synth``, and ``yosys``,
``openroad``, ``klayout`` and ``python3`` on the path. Every run starts from scratch in
``$(BUILD)/pnr/<unit>``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - File in ``$(BUILD)/pnr/<unit>``
     - Contents
   * - ``pnr_report.txt``
     - Summary: routing, DRC count, slack at both corners, cells and area, worst paths
   * - ``sta/``
     - The OpenROAD reports behind the summary, with the five worst paths of each corner
       and check in full
   * - ``flow/results/asap7/<unit>/base/6_final.odb``, ``6_final.v``, ``6_final.spef``
     - Layout database, netlist and extracted parasitics
   * - ``flow/reports/asap7/<unit>/base/5_route_drc.rpt``
     - Violations left by detailed routing
   * - ``flow.log``, ``sta/sta.log``
     - Logs of the flow and of the checks

The pieces are ``syn/pnr.sh`` (the run of one unit), ``syn/pnr_sta.tcl`` (the checks in
OpenROAD) and ``syn/pnr_report.py`` (the summary). After the flow, ``syn/pnr_sta.tcl`` loads
the final database with both corners, the flow's final SDC and the extracted parasitics, and
``syn/pnr_report.py`` reads what it wrote. The target fails on any of these:

* there is no unit to lay out (``UNIT`` and ``PNR_UNITS`` both empty)
* the flow stops with an error, or a file it must leave is missing
* OpenROAD reports an error during the checks, or stops before the end
* a report is missing or has a line that cannot be parsed
* a signal net with two or more pins has no wire
* the SPEF leaves out such a net or some of its loads (tie nets included, because they are
  routed and extracted like any other net). A driver on a net with one pin, on a supply
  net or with no net at all needs no parasitics and is only counted.
* the last detailed routing iteration leaves a violation (its count in the log must agree
  with the DRC report)
* the worst setup or hold slack is negative at either corner, by any amount, reset
  recovery and removal included (the totals are written to six decimals of a ps, and a
  slack printed as -0.0 counts as negative)
* ``check_setup`` finds an unclocked register, an unconstrained endpoint or a loop
* an input other than ``clk_i`` or an output lacks a minimum or a maximum delay in the SDC
  written back by OpenROAD
* that SDC or the clock report gives ``clk_i`` a period other than ``clk_period`` of
  ``syn/bmb_tcspc.sdc``, or the SDC holds a command other than ``current_design``,
  ``create_clock`` (``clk_i`` only, default waveform), ``set_propagated_clock``,
  ``set_input_delay``, ``set_output_delay``, ``set_load`` and ``set_driving_cell``. A timing
  exception, a clock uncertainty or latency, a derate or any command not on this list
  therefore fails. The one exception in the project SDC, the false path from ``rst_ni``,
  is set only for the top ``bmb_tcspc``, which is not laid out.

A negative slack therefore fails ``make pnr``, while it only shows as ``VIOLATED`` in
``make synth``.

Units as flow tops
------------------

Every unit takes its configuration struct and type parameters with the defaults of the
default build, so each can be the flow's top as it stands and no wrapper is needed. A unit
of more than 40,000 cells in ``make synth`` is laid out at the small build instead
(``bmb_ingress``, ``bmb_fine``, ``bmb_result`` and ``bmb_regs``, listed in
``BMB_SMALL_UNITS`` of ``syn/config.mk``), which the flow passes to the top as
``Cfg = bmb_pkg::CfgSmall`` through ``VERILOG_TOP_PARAMS``. The accumulator (about 112,000
cells and 24 macros) is laid out as one of its eight banks, ``bmb_accum_bank`` with its three
``fakeram7_2048x39`` macros, at the default build. The macros are 170 µm tall, so the bank's
core is 1.25 times as tall as it is wide (``CORE_ASPECT_RATIO``); with a square core of 40%
utilization the macro placer found no room for them. Its
struct ports become flat bit vectors in the netlist (``ctrl_o[3363:0]`` of ``bmb_regs``, for
example). Units exchange whole register and status structs, so they have thousands of port
bits, and ``bmb_regs`` has 4,541 pins. At the default spacing of two tracks these do not
fit along the edge of a die of 40% utilization, so pins may sit on every track
(``PLACE_PINS_ARGS``).

The SDC is ``syn/bmb_tcspc.sdc`` (see :doc:`synthesis`, Constraints). A unit leaves half
of the period outside each of its ports, as the input or the output delay, so the sender
and the receiver of a path between two units together get exactly one period. The earliest
change is 5% of the period on every port. A path through a unit without a flop would have
no time left in that unit, so its ports get budgets of their own from a short table in the
SDC, and the ports at the other ends of those crossings get matching ones. Every crossing
between units still adds up to at least the period. ``make port-paths`` finds these paths.
It elaborates each unit of ``PNR_UNITS`` at the build it is laid out at, in Yosys down to
generic gates, and lists every input that reaches an output without a flop, with the depth
in gates (``syn/port_paths.sh``, ``syn/port_paths.py``, lists in
``$(BUILD)/port_paths/<unit>.txt``).

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Unit
     - Path without a flop
     - Share of the period inside
   * - ``bmb_accum_bank``
     - Requests, slot marks and ``maint_row_i`` to the three grants
     - 50%
   * - ``bmb_fine``
     - ``timestamp_i``, ``ts_sweep_i`` to the stale flag of ``res_o``
     - 35%
   * - ``bmb_fine``
     - ``res_ready_i``, ``scan_valid_i`` to ``progress_o``
     - 15%
   * - ``bmb_peak``
     - ``deadline_i`` to ``progress_o``
     - 65%
   * - ``bmb_peak``
     - ``scan_valid_i`` to ``progress_o``
     - 15%
   * - ``bmb_result``
     - ``res_i`` (late flag) to ``res_ready_o``
     - 15%
   * - ``bmb_result``
     - ``lg_req_valid_i``, ``lg_req_i`` to ``lg_rsp_valid_o``, ``lg_rsp_o``
     - 25%
   * - ``bmb_result``
     - ``ctrl_i`` (ring enable) to ``stat_o``
     - 20%
   * - ``bmb_ingress``
     - ``fine_win_pixel_i`` to ``fine_win_o``
     - 50%
   * - ``bmb_ingress``
     - ``reg_win_pixel_i`` to ``reg_win_o``
     - 35%
   * - ``bmb_regs``
     - APB4 inputs to ``lg_req_valid_o``, ``lg_req_o``
     - 30%
   * - ``bmb_regs``
     - ``paddr_i`` to ``win_pixel_o``, ``loss_rd_pixel_o``, ``ctx_rd_pixel_o`` (wires)
     - 10%

``bmb_seq`` has no such path, since its ``evt_watchdog_o`` is the OR of two of its flops.
The APB4 inputs of ``bmb_regs`` keep the block's budget of 30% outside, because their
sender is outside the block. In a unit, ``rst_ni`` comes from the reset synchronizer of
``bmb_tcspc``, so it is timed as a synchronous input, and recovery and removal into every
flop are checked once the flow has buffered the reset net.

Flow settings
-------------

The settings of ``make synth`` apply (see :doc:`synthesis`, Flow settings). ``syn/pnr.sh``
adds the following through ``BMB_LAYOUT=1`` in ``syn/config.mk``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Setting
     - Value
     - Reason
   * - ``CORNERS``
     - ``WC BC``
     - Timing repair and the checks at the slow corner (SS, 0.63 V, 100 C) and the fast
       corner (FF, 0.77 V, 25 C). Each corner's libraries are its cell libraries and the
       macro libraries. Synthesis still maps at the slow corner.
   * - ``ADDER_MAP_FILE``
     - empty
     - The platform's adder map brings in ``HAxp5``, which the platform lists as not to be
       used. Adders are left to ABC.
   * - ``CORE_UTILIZATION``
     - 40, 15 for ``bmb_seq``, 30 for ``bmb_accum_bank``
     - Room for the hold buffers and for the pins of a unit. ``bmb_seq`` has few cells for
       its 5,467 pins, so its die is sized by the pins. At 25% the pin placer found only
       4,596 places on the die edge. The bank's first run at 40% left 1,406 routing
       violations after 68 minutes of detailed routing, so it gets more room.
   * - ``PLACE_DENSITY``
     - 0.60
     - The platform's value
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - In µm, for the units with SRAM macros
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks``
     - Pins on every track (see above)
   * - ``PRE_IO_PLACEMENT_TCL``
     - ``syn/pnr_pins.tcl``
     - Places ``clk_i`` in the middle of the bottom edge before the other pins and keeps
       them 0.5 µm away on either side. With a neighbour on the next track, detailed
       routing left an M5 spacing violation between the clock pin and that neighbour.
   * - ``SKIP_INCREMENTAL_REPAIR``
     - 1
     - Detailed routing stops with DRT-9419 after global routing has repaired a clock that
       is missed by far, so that repair is skipped. Timing is repaired after placement and
       after clock tree synthesis.

Results
-------

Measured with ``make pnr UNIT=bmb_regs`` on the register unit as it stood before the
register changes of this release (the new status, counter and table registers, the error
log snapshot, the self-test and the table port, which brought it from about 24,600 to about
43,800 cells in ``make synth``). The unit of this release has not been laid out. The flow ran with
``NUM_CORES=2`` on a shared machine, so the wall time is only a guide.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - ``bmb_regs``
     - Unit
   * - Unrouted signal nets
     - 0 of 33,606
     -
   * - Violations after detailed routing
     - 0
     -
   * - Worst setup slack, slow corner (WC)
     - 564.4
     - ps
   * - Worst hold slack, slow corner (WC)
     - 45.1
     - ps
   * - Worst setup slack, fast corner (BC)
     - 710.0
     - ps
   * - Worst hold slack, fast corner (BC)
     - 37.0
     - ps
   * - Total negative slack, both checks, both corners
     - 0.0
     - ps
   * - Endpoints
     - 11,242
     -
   * - Cells after synthesis
     - 24,673
     -
   * - Standard cells after routing (without fill, decap and tap cells)
     - 32,872
     -
   * - Standard cell area after routing
     - 3,796.3
     - µm²
   * - Core
     - 89.3 × 89.1 (47.7% used)
     - µm
   * - Pins with a minimum and a maximum delay
     - 4,540 of 4,540 (``clk_i`` aside)
     -
   * - Wall time of the flow
     - 2 h 23 min
     -

The cell count grows by a third from synthesis to routing. Most of that is 3,771 tie cells
on the unused set pins of the reset flops, 4,535 port buffers and 1,013 hold buffers added
after clock tree synthesis.

The worst setup path at the slow corner runs from ``paddr_i`` to the read data register
``prdata_o``. The worst hold paths are a port into the maintenance data register, reset
removal, and flops that feed themselves.

The sequencer
~~~~~~~~~~~~~

Measured with ``make pnr UNIT=bmb_seq NUM_CORES=2`` on the sequencer of this release under
the present port budgets, on a machine shared with other builds and a second layout, so the
wall time is only a guide. The clock pin is placed first and kept clear of the other pins
(``syn/pnr_pins.tcl``) and the die is sized by the pins, as described under Flow settings.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - ``bmb_seq``
     - Unit
   * - Unrouted signal nets
     - 0 of 6,788
     -
   * - Violations after detailed routing
     - 0
     -
   * - Worst setup slack, slow corner (WC)
     - 17.4
     - ps
   * - Worst hold slack, slow corner (WC)
     - 23.7
     - ps
   * - Worst setup slack, fast corner (BC)
     - 177.3
     - ps
   * - Worst hold slack, fast corner (BC)
     - 14.8
     - ps
   * - Total negative slack, both checks, both corners
     - 0.0
     - ps
   * - Endpoints
     - 1,852
     -
   * - Standard cells after routing (without fill, decap and tap cells)
     - 6,664
     -
   * - Standard cell area after routing
     - 859.1
     - µm²
   * - Core
     - 72.3 × 72.1 (16.5% used)
     - µm
   * - Pins with a minimum and a maximum delay
     - 5,469 of 5,469 (``clk_i`` aside)
     -
   * - Wall time of the flow
     - 0 h 55 min
     -

The worst setup paths run from the timestamp flops to ``timestamp_o``, whose output delay is
85% of the period because the fine estimator compares it without a flop. The worst hold
paths are the reset input into the peak tracker's counter at the slow corner and output
flops driving their ports directly at the fast corner.

The peak search
~~~~~~~~~~~~~~~

Measured with ``make pnr UNIT=bmb_peak`` on the peak search of this release under the
present port budgets. The run was made with ``NUM_CORES=2`` on a machine shared with another
layout and simulator builds, so the wall time is only a guide. Detailed routing started from
5,644 violations and ended with none.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - ``bmb_peak``
     - Unit
   * - Unrouted signal nets
     - 0 of 31,749
     -
   * - Violations after detailed routing
     - 0
     -
   * - Worst setup slack, slow corner (WC)
     - 134.3
     - ps
   * - Worst hold slack, slow corner (WC)
     - 17.0
     - ps
   * - Worst setup slack, fast corner (BC)
     - 243.8
     - ps
   * - Worst hold slack, fast corner (BC)
     - 24.4
     - ps
   * - Total negative slack, both checks, both corners
     - 0.0
     - ps
   * - Endpoints
     - 2,777
     -
   * - Standard cells after routing (without fill, decap and tap cells)
     - 31,787
     -
   * - Standard cell area after routing
     - 4,270.5
     - µm²
   * - Core
     - 102.7 × 102.6 (40.5% used)
     - µm
   * - Pins with a minimum and a maximum delay
     - 5,336 of 5,336 (``clk_i`` aside)
     -
   * - Wall time of the flow
     - 2 h 14 min
     -

The worst setup path at both corners runs from ``scan_valid_i`` to ``progress_o``, which
crosses the unit without a flop and has its own port budgets. Next come the step counter of
``bmb_peak_finish`` into the partial products of its squaring multiplier (+336.7 ps at the
slow corner). The worst hold paths are control and scan word inputs into their registers at
the slow corner and flop-to-flop stages of the multipliers at the fast corner.

The accumulator bank
~~~~~~~~~~~~~~~~~~~~

Measured with ``make pnr UNIT=bmb_accum_bank NUM_CORES=4`` on the bank of this release,
with its injection hit registered and under the present port budgets, at 30% utilization.
The machine was shared with simulator builds, so the wall time is only a guide. Detailed
routing started from 2,309 violations and ended with none. The layout is not clean,
because hold is missed at both corners.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - ``bmb_accum_bank``
     - Unit
   * - Unrouted signal nets
     - 0 of 9,590
     -
   * - Violations after detailed routing
     - 0
     -
   * - Worst setup slack, slow corner (WC)
     - 236.8
     - ps
   * - Worst hold slack, slow corner (WC)
     - −21.0 (12 endpoints, total −114.7)
     - ps
   * - Worst setup slack, fast corner (BC)
     - 656.4
     - ps
   * - Worst hold slack, fast corner (BC)
     - −1.4 (1 endpoint)
     - ps
   * - Endpoints
     - 1,305
     -
   * - Cells after synthesis
     - 8,421
     -
   * - Standard cells after routing (without fill, decap and tap cells)
     - 9,304
     -
   * - Standard cell area after routing
     - 1,254.6
     - µm²
   * - SRAM macros
     - 3 (``fakeram7_2048x39``)
     -
   * - Core
     - 173.7 × 216.8 (30.3% used)
     - µm
   * - Pins with a minimum and a maximum delay
     - 487 of 487 (``clk_i`` aside)
     -
   * - Peak memory (detailed routing)
     - 12.1
     - GB
   * - Wall time of the flow
     - 1 h 09 min
     -

The worst setup paths at the slow corner run from output flops to ``busy_o`` and ``ecc_o``.
The grants from ``maint_row_i`` are no longer among them. The hold misses are inputs
(``maint_check_i``, ``maint_data_i`` and ``inject_flip_i``) into the write data pins
``wd_in`` of the macros. Hold was repaired after clock tree synthesis, and the repair after
global routing is skipped (``SKIP_INCREMENTAL_REPAIR``), so these paths lost their last
picoseconds in routing.

A second run aimed the bank's hold repair at 40 ps above zero (``HOLD_SLACK_MARGIN`` = 40,
set for that run only). After global routing its worst setup slack at the slow corner was
−78.7 ps, on the reset input into a queue flop, because the hold buffers that the margin
put on the reset net delay its recovery check. The kernel stopped the run for lack of memory
at 10.6 GB in the first detailed routing pass, while the CI run shared the machine. The
figures above are the best of the two runs, so the bank has no clean layout of this
release.

Units not laid out
~~~~~~~~~~~~~~~~~~

The other units have no clean layout of this release, and the accumulator bank's layout
above misses hold. Each run takes hours on a shared machine, and at most two run at once. They are in ``PNR_UNITS`` and run with
``make pnr UNIT=<unit>`` as they stand.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - State
   * - ``bmb_fine`` (small build)
     - ``make pnr UNIT=bmb_fine`` on this release under the present budgets, at two cores:
       every net routed (39,450), 0 violations, hold +15.0 ps (WC) and +32.4 ps (BC), setup
       +221.7 ps at the fast corner, but setup −22.1 ps at the slow corner on one endpoint,
       from ``timestamp_i[0]`` to the stale flag of ``res_o`` (bit 120). That path crosses
       the unit without a flop and gets 35% of the period inside it. The next worst setup
       slack is +30.1 ps. 37,952 cells, 4,894.1 µm², 11.3 GB in detailed routing, 2 h 54 min.
       ``make gate-reset UNIT=bmb_fine`` found 6 of 7 outputs X before reset and all 7
       (200 bits) known after it. An earlier run under the former budget was killed for
       lack of memory at 8.2 GB.
   * - ``bmb_result`` (small build)
     - One run at two cores, stopped at 13.2 GB, 30% into the first detailed routing
       pass with 2,792 violations, to leave memory for other jobs. Placement had ended
       with no setup violation at the slow corner and 1,482 hold endpoints to repair.
   * - ``bmb_regs`` (small build)
     - Not run in this release. ``bmb_regs`` has an older clean layout at the default build
       (above).

Gate-level reset check
----------------------

``make gate-reset UNIT=<unit>`` simulates the routed netlist of a unit that ``make pnr`` has
laid out, in Icarus with the platform's cell models, and fails if any output bit is X after
reset. Every input except the clock and the reset is held at zero. The netlist starts from
X, as Icarus leaves every flop. The testbench first runs two cycles with ``rst_ni`` high and
requires that some output is still X, so the check is shown to be able to fail, then holds
``rst_ni`` low for four cycles, releases it between edges and checks every output bit four
cycles later. The testbench is generated by ``syn/gate_reset.py`` from the netlist's ports.

Measured with ``make gate-reset UNIT=bmb_seq`` on the sequencer's layout of this release: 11
of the 21 outputs are X before reset, and all 21 (268 bits) are known four cycles after
reset. On the bank's layout of this release, ``make gate-reset UNIT=bmb_accum_bank`` found
16 of 20 outputs X before reset and all 20 (242 bits) known after it. On the peak search's layout of
this release, ``make gate-reset UNIT=bmb_peak`` found 4 of 5 outputs X before reset and all 5
(71 bits) known after it. On the older register layout above, ``make gate-reset
UNIT=bmb_regs`` found 8 of the 10 outputs X before reset and all 10 (3,604 bits) known after
it. The whole block's netlist
from ``make synth`` has its own runs (:doc:`synthesis`, Gate-level runs of the whole block).

What is not covered
-------------------

* The block has never been assembled from the units. A path from one unit into another is
  checked only against the port budgets on its two sides. Logic that sits in no laid-out
  unit is in no budget (the glue of ``bmb_tcspc``, such as the AND of ``scan_valid`` with
  the half bit, and ``bmb_accum`` outside its banks, such as the injection enable from
  ``inject_i`` and the gate of the scan valid by the sequencer's stop flag). It is timed
  only by ``make synth`` on the whole block.
* The layout of ``bmb_regs`` above was made under an earlier budget of 30% of the period
  outside every unit port and has not been repeated under the present one. The budgets of
  the paths through ``bmb_fine``, ``bmb_result``, ``bmb_ingress`` and ``bmb_regs`` are set
  from the logic depth of the elaborated units and have not been met in a layout yet.
* The slacks include no clock uncertainty and no timing derate, so they hold no margin for
  clock jitter or on-chip variation.
* Parasitics are extracted at one RC corner and used for both timing corners.
* The macros are timed with the placeholder ``fakeram7`` models. The run stops at the final
  database and writes no GDS.
* No antenna, density or KLayout DRC sign-off beyond what the flow does by default, and no
  LVS.
* The gate-level reset check looks at the unit's outputs only. No test runs on a routed
  netlist.
