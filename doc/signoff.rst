Release sign-off
================

A release of the block passes the per-landing checks of ``.ci/run`` (lint,
test, elaboration, coverage, formal and mutants) and then the release flow
below, which runs outside it. The README gives the figures of the latest
run, each with the make target that measured it.

Release flow
------------

Run the steps in this order on a clean checkout:

.. list-table::
   :header-rows: 1

   * - Step
     - What it checks
   * - ``make pnr``
     - synthesizes the whole block at the slow corner, places and routes it
       under the OpenROAD flow scripts for ASAP7 at 1,876 ps, and reads the
       flow's reports. It fails on an unrouted net, a router DRC violation,
       a port without both a minimum and a maximum delay, or negative setup
       or hold slack at the slow (WC) or fast (BC) corner.
   * - ``make equiv``
     - proves the synthesized netlist equal to the RTL, from one cycle of
       reset, with the memory macros compared at their pins.
   * - ``make equiv EQ_NETLIST=build/pnr/dpl_top/results/asap7/dpl_top/base/6_final.v``
     - proves the routed netlist equal to the RTL. Fill, tap and decap cells
       are removed from a copy of the netlist first.
   * - ``make gl-reset``
     - starts the synthesized netlist from unknown state in four-state
       simulation with the kit's cell models, and checks that every ready is
       low in reset, every valid and ``irq`` is low from the first edge, every
       control output is known after reset, and that ``ID`` and ``STATUS``
       read correctly in the first cycles after it.
   * - ``make gl-test``
     - runs one top-level case on the synthesized netlist with the C++
       testbench and the reference model: a 64 × 8 frame twice, with all five
       plane slots and statistics.

The whole block is laid out at once, not unit by unit. ``make pnr
PNR_DESIGN=dpl_cal`` lays out a single unit from the same settings, but a
unit's ports then take the block's half-cycle budgets, so its timing reads
worse than inside the block.

What the layout covers
----------------------

The flow places the block with its 264 memory macros, builds the clock
tree, repairs setup and hold, routes it with the router and checks the
router's own design rules. Timing is analysed at both corners after global
routing and after detailed routing, with the extracted parasitics of the
routed block. The port delays refer to a virtual clock that takes the clock
tree's insertion delay, because the neighbours' registers are clocked by the
same tree. From global routing on, one latency midway between the two
corners' trees serves both corners.

The following were not run, and a tape-out needs them:

* a design rule check with a sign-off deck, because the ASAP7 flow carries
  none beyond the router's own checks, and a layout-versus-schematic check;
* power, IR drop and electromigration analysis;
* crosstalk and on-chip variation derates in the timing analysis;
* simulation of the routed netlist, or any simulation with back-annotated
  delays (the netlist tests run on the synthesized netlist without delays);
* scan insertion and test patterns.

Color-polarization demosaic
---------------------------

The color-polarization demosaic (``dpl_cpd_top``) must pass the same
release checks as the mono block. Its own targets run the same recipes on
its netlist. Run them in this order:

.. list-table::
   :header-rows: 1

   * - Step
     - What it checks
   * - ``make cpd-pnr``
     - synthesizes the block with ``make cpd-synth``, places and routes it
       whole in ``build/cpd/pnr/dpl_cpd_top``, and reads the flow's reports
       with the criteria of ``make pnr``.
   * - ``make cpd-equiv``
     - proves the synthesized netlist equal to the RTL of ``dpl_cpd_top``,
       from one cycle of reset, with the memory macros compared at their
       pins.
   * - ``make cpd-equiv EQ_NETLIST=build/cpd/pnr/dpl_cpd_top/results/asap7/dpl_cpd_top/base/6_final.v``
     - proves the routed netlist equal to the RTL.
   * - ``make cpd-gl-reset``
     - starts the synthesized netlist from unknown state in four-state
       simulation. Every ready must be low in reset and high in the first
       cycle after it, and ``m_axis_stokes_tvalid``, ``s_axil_bvalid``,
       ``s_axil_rvalid`` and ``irq`` must be low from the first edge. Every
       control output must stay known after reset. ``ID`` is read in the
       first cycle after reset, and then every register of the register
       table must read its reset value (``STATUS`` reads 0x1).
   * - ``make cpd-gl-test``
     - runs two cases on the synthesized netlist with the C++ testbench and
       the reference model: a 64 × 8 frame in bilinear mode and a 68 × 9
       frame in superpixel mode, each twice.

The block uses the mono block's constraints (``syn/dpl_top.sdc``) unchanged,
because its ports have the same clock, reset and half-cycle interface
budgets. The layout settings of ``syn/pnr/config.mk`` and the hooks are
shared too. Its 576-bit output stream is padded for hold at the fast
corner, which takes more buffers than the flow's own repair adds, so the
hook before global routing runs one more hold repair with room for them.

The block is laid out whole with its 73 memory macros (63 single-port
256 × 32 macros and 10 register-file 64 × 64 macros). The flow takes about
8 minutes on 4 cores. What was not run is the same as for the mono block
(see "What the layout covers"). The netlist tests run on the synthesized
netlist unless you name the routed one with ``GL_NETLIST``.
