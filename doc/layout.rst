======
Layout
======

Both builds are laid out whole, from the synthesized netlist of the build to a
routed and extracted layout, by the stock OpenROAD flow on the ASAP7 platform.
``make pnr BUILD=small`` or ``make pnr BUILD=large`` synthesizes the build,
runs the flow on its netlist and prints the routed figures. ``make pnr-report``
prints them again from an existing layout. The tools that run each step are
listed in ``tools/README.rst``.

One configuration (``syn/pnr/config.mk``) and one constraints file
(``syn/pnr/constraints.sdc``) serve both builds. The variable ``BUILD`` selects
the netlist, and every other setting is shared. Every stage of the flow is
redone on each run, in ``build/pnr/BUILD/``. On four cores of a shared
machine a run of the flow took about 5 minutes for the small build and 5 to 20
minutes for the large one, in about 4 GB.

Macros
======

The ring-pair RAMs (``fakeram7_64x256``) and the tiles of the candidate FIFO
and beat buffer (``fakeregfile_64x64``) are placed as macros by the flow's
macro placer with a 2 um halo. Their LEF and Liberty views come from the
platform, and the same macro Liberty file is read at both corners. The
platform has no layout of the macros, so their cells stay empty in the merged
GDS (``GDS_ALLOW_EMPTY``).

.. list-table::
   :header-rows: 1

   * - Build
     - ``fakeram7_64x256``
     - ``fakeregfile_64x64``
   * - large
     - 32
     - 12
   * - small
     - 16
     - 7

Constraints
===========

The layout is timed at the slow (WC, 0.63 V, 100 C) and fast (BC, 0.77 V,
25 C) corners together in every step, at a period of 2222 ps. Every port but
the clock has a maximum delay of 667 ps and a minimum delay of 44 ps, for
inputs and outputs alike, as in synthesis.

The synchronized reset (``rst_sync_n``) is one net that drives every control
flop, and it is unbuffered until the placement's design repair. Its recovery
and removal checks are therefore excluded up to the clock tree by a false path
in the constraints. ``syn/pnr/reset_timing.tcl`` runs before clock tree
synthesis, removes that exception and stops the flow if no path through the
reset is then timed. The clock tree repair, the repair after global routing
and the final timing all include the reset's recovery and removal checks, and
the final SDC of the layout has no exception.

Settings
========

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 45%
     - macros included, which leaves the standard cells about a third of the
       rows
   * - ``PLACE_DENSITY``
     - 0.62
     -
   * - ``MACRO_PLACE_HALO``
     - 2 2 (um)
     -
   * - ``SETUP_SLACK_MARGIN``
     - 20 ps
     - covers the change from placement estimates to extracted wires
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - the same for hold at the fast corner
   * - ``TNS_END_PERCENT``
     - 100
     - every failing endpoint is repaired, not only the worst
   * - ``NUM_CORES``
     - 4 (``LAYOUT_CORES``)
     -

The flow's defaults are kept for the routing layers (M2 to M7, clock from M4)
and the power grid.

Checks
======

``syn/pnr/signoff.tcl`` runs at the end of the flow, on the extracted layout,
and writes ``6_signoff.rpt`` with the worst and total negative setup and hold
slack of each corner, the area and utilization, the cell count and the routed
nets. A check of the routed metal then counts opens, dead ends and loops
(``6_wiring.rpt``). ``syn/pnr/report.py`` reads these two reports, the router's
violation count and its DRC report, and the final SDC. It fails when a report,
a section or a figure is missing, and when the layout does not pass. A layout
passes when every signal net is routed with no wiring fault, the router leaves
no DRC violation, the setup and
hold slack is not negative at either corner and the final SDC holds no reset
exception. A run that takes longer than ``LAYOUT_TIMEOUT`` (3600 s) fails.

Cells are the instances of the netlist after repair, without fillers, taps and
decaps. Area and utilization include the macros.

Results
=======

Figures from ``make pnr BUILD=large`` and ``make pnr BUILD=small``, in ps for
slack.

.. list-table::
   :header-rows: 1

   * - Figure
     - large
     - small
   * - Setup WNS, TNS at WC
     - 465.8, 0.0
     - 437.0, 0.0
   * - Hold WNS, TNS at WC
     - 41.4, 0.0
     - 44.7, 0.0
   * - Setup WNS, TNS at BC
     - 1081.2, 0.0
     - 1059.0, 0.0
   * - Hold WNS, TNS at BC
     - 14.1, 0.0
     - 12.1, 0.0
   * - Area, utilization
     - 93,413 um2, 47%
     - 48,135 um2, 47%
   * - Cells (macros)
     - 275,096 (44)
     - 144,528 (23)
   * - Router DRC violations
     - 0
     - 0
   * - Wiring faults
     - 0
     - 0
   * - Routed nets
     - 290,019 of 290,019
     - 151,992 of 151,992

Outputs
=======

``make pnr`` copies the final files of a build to ``build/pnr/BUILD/``:
``rsy_top.v`` (routed netlist without physical cells), ``rsy_top.sdc``,
``rsy_top.def``, ``rsy_top.spef``, ``rsy_top.gds`` and ``rsy_top.odb``. The
equivalence check and the gate-level tests read the netlist from there.
