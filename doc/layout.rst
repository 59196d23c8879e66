======
Layout
======

Both builds of Rousay-HSU (``rsy_top``) and of the dedispersion engine
(``rsy_dd_top``) are laid out whole, from the synthesized netlist of the build
to a routed and extracted layout, by the stock OpenROAD flow on the ASAP7
platform. ``make pnr BUILD=small`` or ``make pnr BUILD=large`` synthesizes a
build of Rousay-HSU, runs the flow on its netlist and prints the routed
figures. ``BLOCK=dd`` on the same command does the same for the dedispersion
engine. ``make pnr-report`` prints the figures again from an existing layout.
The tools that run each step are listed in ``tools/README.rst``.

One configuration (``syn/pnr/config.mk``) and one constraints file
(``syn/pnr/constraints.sdc``) serve both blocks and both builds. The variables
``BLOCK`` and ``BUILD`` select the design name and the netlist, and every other
setting is shared. Every stage of the flow is redone on each run, in
``build/pnr/BUILD/`` for Rousay-HSU and ``build/pnr/dd-BUILD/`` for the
engine. On four cores of a shared machine a run of the flow took about 5
minutes for the small build of either block, 5 to 20 minutes for the large
Rousay-HSU build and about 16 minutes for the large engine build, in at most
5 GB.

Macros
======

The RAMs of both blocks are placed as macros by the flow's macro placer with a
2 um halo. In Rousay-HSU they are the ring-pair RAMs (``fakeram7_64x256``) and
the tiles of the candidate FIFO and beat buffer (``fakeregfile_64x64``). Their LEF and Liberty views come from the
platform, and the same macro Liberty file is read at both corners. The
platform has no layout of the macros, so their cells stay empty in the merged
GDS (``GDS_ALLOW_EMPTY``).

.. list-table::
   :header-rows: 1

   * - Block and build
     - ``fakeram7_64x256``
     - ``fakeregfile_64x64``
   * - Rousay-HSU large
     - 32
     - 12
   * - Rousay-HSU small
     - 16
     - 7
   * - Engine large
     - 42
     - 0
   * - Engine small
     - 21
     - 0

The engine's ``fakeram7_64x256`` macros are the row rings of the return unit
(32 large, 16 small), the banks of the output writer's buffer (8 large, 4
small) and the offset table of the fetch unit (2 large, 1 small). The tree's
output buffer holds 8 words of 2R samples (4096 bits in the large build),
which ``rsy_ram_rf`` keeps in flops, so the engine has no
``fakeregfile_64x64``. In both engine layouts the macro placer groups the row
rings in one region of the core, puts the output buffer banks together near
one edge and the offset table beside the rings. No two macros overlap, and
every macro lies inside the core (read from the final DEF of each build).

Constraints
===========

The layout is timed at the slow (WC, 0.63 V, 100 C) and fast (BC, 0.77 V,
25 C) corners together in every step, at a period of 2222 ps. Every port but
the clock has a maximum delay of 667 ps and a minimum delay of 44 ps, for
inputs and outputs alike, as in synthesis. Both blocks have the same clock
and reset ports and name their synchronized reset alike, so the one file
serves both.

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
and the power grid. The large engine build, with 42 macros and about 300,000
cells, fits and routes at these settings, so no setting depends on the block.

Checks
======

``syn/pnr/signoff.tcl`` runs at the end of the flow, on the extracted layout,
and writes ``6_signoff.rpt`` with the worst and total negative setup and hold
slack of each corner, the area and utilization, the cell count and the routed
nets. A check of the routed metal then counts opens, dead ends and loops
(``6_wiring.rpt``). ``syn/pnr/report.py`` reads these two reports, the router's
violation count and its DRC report, the final SDC and the routed netlist. It
fails when a report, a section or a figure is missing, and when the layout
does not pass. A layout passes when every signal net is routed with no wiring
fault, the router leaves no DRC violation, the setup and hold slack is not
negative at either corner, every port bit of the routed netlist but the clock
has both a minimum and a maximum delay in the final SDC, and the final SDC
holds no reset exception. A run that takes longer than ``LAYOUT_TIMEOUT``
(3600 s) fails.

Cells are the instances of the netlist after repair, without fillers, taps and
decaps. Area and utilization include the macros.

Results
=======

Rousay-HSU
----------

Figures from ``make pnr BUILD=large`` and ``make pnr BUILD=small``, in ps for
slack. Both runs were made on one exported copy of commit c1a3ddb, the last
change of Rousay-HSU's RTL, so that synthesis, the layout and the netlist
checks read the same RTL. The run time is that of the flow's stages, on four
cores of a shared machine, and the memory is the flow's peak.

.. list-table::
   :header-rows: 1

   * - Figure
     - large
     - small
   * - Setup WNS, TNS at WC
     - 408.1, 0.0
     - 423.9, 0.0
   * - Hold WNS, TNS at WC
     - 41.9, 0.0
     - 44.4, 0.0
   * - Setup WNS, TNS at BC
     - 1047.8, 0.0
     - 1055.8, 0.0
   * - Hold WNS, TNS at BC
     - 13.7, 0.0
     - 12.1, 0.0
   * - Area, utilization
     - 93,014 um2, 47%
     - 48,174 um2, 47%
   * - Cells (macros)
     - 271,058 (44)
     - 143,891 (23)
   * - Router DRC violations
     - 0
     - 0
   * - Wiring faults
     - 0
     - 0
   * - Routed nets
     - 285,973 of 285,973
     - 151,354 of 151,354
   * - Port bits with a minimum and a maximum delay
     - 1,339 of 1,339
     - 791 of 791
   * - Flow run time, peak memory
     - 9.4 min, 3.7 GB
     - 5.2 min, 2.6 GB

Synthesis of the same copy gave +250.0 ps of setup slack at WC and 234,256
cells (58,758 registers) for the large build, and +122.0 ps and 124,063 cells
(31,715 registers) for the small one (``make synth``, ``make synth-small``).

Dedispersion engine
-------------------

Figures from ``make pnr BLOCK=dd BUILD=large`` and ``make pnr BLOCK=dd
BUILD=small``, in ps for slack. Both runs were made on exported copies of
commit 6205935, whose RTL was last changed in e0ab386, so that synthesis, the
layout and the netlist checks below read the same RTL. The run time is the
wall-clock time of the make command, synthesis included, on a machine of eight
cores that ran both layouts, coverage and regressions at once, and the memory
is the flow's peak.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - large
     - small
   * - Setup WNS, TNS at WC
     - 0 or more
     - 204.9, 0.0
     - 542.8, 0.0
   * - Hold WNS, TNS at WC
     - 0 or more
     - 58.8, 0.0
     - 58.3, 0.0
   * - Setup WNS, TNS at BC
     - 0 or more
     - 948.0, 0.0
     - 1095.5, 0.0
   * - Hold WNS, TNS at BC
     - 0 or more
     - 18.8, 0.0
     - 19.3, 0.0
   * - Area, utilization
     -
     - 115,304 um2, 47%
     - 52,756 um2, 47%
   * - Cells (macros)
     -
     - 351,464 (42)
     - 139,474 (21)
   * - Routed nets
     - every net
     - 365,516 of 365,516
     - 146,458 of 146,458
   * - Router DRC violations
     - 0
     - 0
     - 0
   * - Wiring faults
     - 0
     - 0
     - 0
   * - Port bits with a minimum and a maximum delay
     - every port but the clock
     - 1,332 of 1,332
     - 788 of 788
   * - Run time, peak memory
     -
     - 56.3 min, 4.9 GB
     - 33.6 min, 2.6 GB

Synthesis of the same copies gave +141.8 ps of setup slack at WC and 303,027
cells (80,064 registers) for the large build, and +198.2 ps and 122,519 cells
(31,048 registers) for the small one (``make synth BLOCK=dd``, ``make
synth-small BLOCK=dd``).

Netlist checks
==============

``make equiv``, ``make gate-test`` and ``make gate-reset`` with ``BLOCK=dd``
check the engine's synthesized netlist (``build/synth-dd/`` or
``build/synth-dd-small/``) or, with ``NETLIST=build/pnr/dd-BUILD/rsy_dd_top.v``,
its routed netlist. The equivalence check compares the netlist with the RTL of
the build, with the RAM macros compared at their pins. ``gate-test`` runs the
top-level tests ``shapes`` and ``random`` on the netlist with the ASAP7 cell
models and checks every output against the model, as the RTL runs do. The
netlist build of the testbench (``dv/gate/dd_tb.f``) leaves out the bound
checkers and the error and register tests, which read nets inside the block.
``gate-reset`` (``dv/gate/rsy_dd_reset_tb.sv``) starts the netlist with every
register at x, holds ``rst_n`` low for 6 cycles and then idles for 400 cycles
with the bus ready and the host quiet. It requires every control output to be
known in every cycle, the handshakes, ``apb_pready`` and ``irq`` to be low in
reset, and ``axi_rready`` to be high with no request offered from the second
cycle after the synchronized reset is released.

The equivalence check reads the RTL when it runs. It must therefore run on the
RTL that the netlist was synthesized from. On a working copy whose RTL had
been edited after synthesis, the check of the small build ended after 27
minutes with no answer (exit 2), where the same check on an exported commit
proved equivalence in under a minute.

Results on the netlists of commit 6205935 (RTL e0ab386), each from the make
command in the first column with ``BLOCK=dd BUILD=large`` or ``BUILD=small``.

.. list-table::
   :header-rows: 1

   * - Check
     - large, synthesized
     - large, routed
     - small, synthesized
     - small, routed
   * - ``make equiv``
     - equivalent, 4.0 min
     - equivalent, 6.1 min
     - equivalent, 2.3 min
     - equivalent, 2.1 min
   * - ``make gate-test``
     - ``shapes``, ``random`` pass
     - ``shapes``, ``random`` pass
     - ``shapes``, ``random`` pass
     - ``shapes``, ``random`` pass
   * - ``make gate-reset``
     - pass, 408 cycles
     - pass, 408 cycles
     - pass, 408 cycles
     - pass, 408 cycles

The equivalence times are wall-clock times with two threads, on the machine and
under the load of the layout runs above. The equivalence check runs with the
same job as for Rousay-HSU, so glitches on the clock and reset nets are not
checked and registers are matched freely (``tools/README.rst``). The gate-level
runs use no cell timing.

Each check was also run once on a faulty copy of a small netlist. With one bit
of ``axi_wdata`` left undriven, ``shapes`` failed with 639 errors. With
``rst_n`` never asserted, ``gate-reset`` reported an unknown control output in
all 408 cycles. With the same ``axi_wdata`` bit tied to 0, the equivalence
check had given no verdict after 23 minutes and was stopped, so a fault that
only a long sequence of inputs reaches may take the whole budget (3600 s)
before the check fails.

Outputs
=======

``make pnr`` copies the final files of a build to ``build/pnr/BUILD/``:
``rsy_top.v`` (routed netlist without physical cells), ``rsy_top.sdc``,
``rsy_top.def``, ``rsy_top.spef``, ``rsy_top.gds`` and ``rsy_top.odb``. With
``BLOCK=dd`` the same files are named ``rsy_dd_top.*`` and go to
``build/pnr/dd-BUILD/``. The equivalence check and the gate-level tests read
the routed netlist from there.
