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
``PNR_UNITS`` in turn and fails if any of them fails. The flow runs with as many cores as
``nproc`` reports unless ``NUM_CORES`` says otherwise. It needs ``FLOW_HOME`` as for
``make synth``, and ``yosys``, ``openroad``, ``klayout`` and ``python3`` on the path. Every
run starts from scratch in ``$(BUILD)/pnr/<unit>``.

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
   * - ``RTLMP_BOUNDARY_WT``
     - 0 for ``bmb_result``
     - The macro placer pulls macros to the die edge by default. The result store's three
       table macros then stood in a column along one edge, in front of thousands of pins
       on every track, and global routing ended with 35 overflows there (GRT-0116). Without
       the pull the same unit routes.
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks``
     - Pins on every track (see above)
   * - ``PRE_IO_PLACEMENT_TCL``
     - ``syn/pnr_pins.tcl``
     - Places ``clk_i`` in the middle of the bottom edge before the other pins and keeps
       them 0.5 µm away on either side. With a neighbour on the next track, detailed
       routing left an M5 spacing violation between the clock pin and that neighbour.
   * - ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/pnr_grt.tcl``
     - Timing is repaired after placement, after clock tree synthesis and again after
       global routing, as the flow does by default. The script sets the hold margin of the
       repair after global routing from ``BMB_GRT_HOLD_MARGIN_<unit>``, 40 ps for
       ``bmb_accum_bank`` and none for the other units. Global routing estimates the clock
       at the bank's macros about 20 ps earlier than the routed tree delivers it, and without
       the margin the input ports into the macros' write data missed hold by up to 21.0 ps
       after routing.

Results
-------

Each unit was laid out with ``make pnr UNIT=<unit>`` under the flow settings and port budgets
of this release, on an eight-core machine shared with the other layouts, so the wall times
are only a guide. Slacks are in ps at the slow (WC) and the fast (BC) corner, with the
extracted parasitics and the built clock tree. Every unit in the table routed with 0
unrouted nets and 0 violations after detailed routing, the SPEF annotates every net that
needs it, and the SDC written back is the project's.

.. list-table::
   :header-rows: 1
   :widths: 24 9 9 9 9 16 14 10

   * - Unit (build)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Cells, µm²
     - Core µm, used
     - Wall time
   * - ``bmb_regs`` (small)
     - 5.6
     - 11.4
     - 114.5
     - 33.4
     - 29,783, 3,263.8
     - 84.3 x 84.2, 46%
     - 1 h 38 min
   * - ``bmb_fine`` (small)
     - 26.6
     - 18.6
     - 206.4
     - 27.6
     - 38,067, 4,908.6
     - 107.2 x 107.2, 43%
     - 2 h 43 min
   * - ``bmb_seq``
     - 15.7
     - 24.2
     - 177.2
     - 14.3
     - 6,666, 859.2
     - 72.3 x 72.1, 17%
     - 1 h 39 min
   * - ``bmb_result`` (small)
     - 5.3
     - 47.4
     - 207.0
     - 12.2
     - 67,338, 8,754.8
     - 150.7 x 150.4, 43%
     - 4 h 40 min
   * - ``bmb_accum_bank``
     - 191.2
     - 26.0
     - 662.6
     - 21.7
     - 9,658, 1,280.4
     - 173.7 x 216.8, 30%
     - 1 h 47 min

The cells are standard cells after routing, without fill, decap and tap cells. The bank also
holds its three ``fakeram7_2048x39`` macros (10,160.9 µm²), and the result store its three
``fakeram7_128x64`` macros. The used share of the core counts cells and macros. Detailed
routing took the most memory, about 3 GB for ``bmb_seq``, 8 GB for ``bmb_regs``, 11 GB for
``bmb_fine`` and the bank and 15 GB for ``bmb_result``.

The flows of ``bmb_regs``, ``bmb_accum_bank`` and ``bmb_fine`` ran before the stricter checks
of this release were added to ``syn/pnr_sta.tcl`` and ``syn/pnr_report.py``, so those two
scripts were run again by hand on their final databases, and they report the figures above
with no finding. The flow of ``bmb_result`` was stopped after global routing, when its
``make pnr`` was ended by mistake, and was finished by the flow's own makefile from the
same folder with the same settings (global routing again, then detailed routing and the
final reports). The two check scripts were then run on it by hand, so its wall time spans
the break. ``bmb_peak`` and ``bmb_ingress`` were not laid out again after the flow change of
this release (the repair after global routing). Their runs under it were stopped in
detailed routing for lack of memory. The last complete runs of both, of the same RTL with the
repair after global routing skipped, passed ``make pnr``.

The worst setup paths at the slow corner are flops driving outputs with large output
delays (``timestamp_o`` of ``bmb_seq`` with 85% of the period outside and ``win_pixel_o``
of ``bmb_fine`` with 80%) and, in ``bmb_regs``, the path from ``paddr_i`` to ``lg_req_o``,
which crosses the unit without a flop in 30% of the period. The fine estimator's stale flag,
which missed setup by 22.1 ps before its age compare became a kept module (see
:doc:`synthesis`, Timing fixes in the RTL), is no longer among its worst paths. The bank's
worst setup path runs from ``scan_row_i`` into a macro's write data. The worst hold paths
are input ports into flops and, in the bank, ``inject_flip_i`` into the macros' write data,
which the hold margin of the repair after global routing now leaves at +26.0 ps (WC). Without
that margin the bank missed hold by 21.0 ps (WC) and 1.4 ps (BC) on the same kind of path.

Gate-level reset check
----------------------

``make gate-reset UNIT=<unit>`` simulates the routed netlist of a unit that ``make pnr`` has
laid out, in Icarus with the platform's cell models, and fails if any output bit is X after
reset. Every input except the clock and the reset is held at zero. The netlist starts from
X, as Icarus leaves every flop. The testbench first runs two cycles with ``rst_ni`` high and
requires that some output is still X, so the check is shown to be able to fail, then holds
``rst_ni`` low for four cycles, releases it between edges and checks every output bit four
cycles later. The testbench is generated by ``syn/gate_reset.py`` from the netlist's ports.

Measured on the layouts of the table above: ``make gate-reset UNIT=bmb_seq`` found 11 of
21 outputs X before reset and all 21 (268 bits) known four cycles after it, ``bmb_regs`` 12
of 15 and all 15 (5,625 bits), ``bmb_fine`` 6 of 7 and all 7 (200 bits),
``bmb_accum_bank`` 16 of 20 and all 20 (242 bits), and ``bmb_result`` 13 of 27 and all 27
(628 bits). The whole block's netlist
from ``make synth`` has its own runs (:doc:`synthesis`, Gate-level runs of the whole block).

What is not covered
-------------------

* The block has never been assembled from the units. A path from one unit into another is
  checked only against the port budgets on its two sides. Logic that sits in no laid-out
  unit is in no budget (the glue of ``bmb_tcspc``, such as the AND of ``scan_valid`` with
  the half bit, and ``bmb_accum`` outside its banks, such as the injection enable from
  ``inject_i`` and the gate of the scan valid by the sequencer's stop flag). It is timed
  only by ``make synth`` on the whole block.
* The budgets of the paths that cross a unit without a flop are set from the logic depth of
  the elaborated units. The two sides of a crossing are met in two separate layouts, never
  in one.
* The slacks include no clock uncertainty and no timing derate, so they hold no margin for
  clock jitter or on-chip variation.
* Parasitics are extracted at one RC corner and used for both timing corners.
* The macros are timed with the placeholder ``fakeram7`` models. The run stops at the final
  database and writes no GDS.
* No antenna, density or KLayout DRC sign-off beyond what the flow does by default, and no
  LVS.
* The gate-level reset check looks at the unit's outputs only. No test runs on a routed
  netlist.
