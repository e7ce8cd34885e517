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
corners' trees serves both corners. The hold repair before global routing
pads the outputs by 60 ps more than the other ends, because at the fast
corner each output carries the routed tree's difference from the placement
estimate against that latency.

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

HDR merge and temporal denoiser
-------------------------------

The HDR merge and temporal denoiser (``dpl_hdr_top``) must pass the same
release checks as the other two blocks, with its own targets. Run them in
this order:

.. list-table::
   :header-rows: 1

   * - Step
     - What it checks
   * - ``make hdr-pnr``
     - synthesizes the block with ``make hdr-synth``, places and routes it
       whole in ``build/hdr/pnr/dpl_hdr_top``, and reads the flow's reports
       with the criteria of ``make pnr``.
   * - ``make hdr-equiv``
     - proves the synthesized netlist equal to the RTL of ``dpl_hdr_top``,
       from one cycle of reset, with the memory macros compared at their
       pins.
   * - ``make hdr-equiv EQ_NETLIST=build/hdr/pnr/dpl_hdr_top/results/asap7/dpl_hdr_top/base/6_final.v``
     - proves the routed netlist equal to the RTL.
   * - ``make hdr-gl-reset``
     - starts the synthesized netlist from unknown state in four-state
       simulation. ``s_axis_video_tready``, ``s_axil_awready``,
       ``s_axil_wready``, ``s_axil_arready``, ``m_axi_rready`` and
       ``m_axi_bready`` must be low in reset and high in the first cycle
       after it. ``m_axis_video_tvalid``, ``m_axi_arvalid``,
       ``m_axi_awvalid``, ``m_axi_wvalid``, ``s_axil_bvalid``,
       ``s_axil_rvalid`` and ``irq`` must be low from the first edge and stay
       low while the block is idle. Every control output must stay known
       after reset. ``ID`` is read in the first cycle after reset, and then
       every register of the register table must read its reset value
       (``STATUS`` reads 0x31). Four unmapped addresses and one address
       that is not word-aligned must read 0 with ``OKAY``.
   * - ``make hdr-gl-test``
     - runs one case on the synthesized netlist with the C++ testbench and
       the reference model: a moving scene of 68 × 9 pixels with the grid
       phase at (1, 1), two counted exposures, no horizontal blanking and
       memory accepting on a random 60 % of cycles with 1 to 40 cycles of
       latency, over four frames. Every output beat and every state word
       written is compared.

The block uses the constraints (``syn/dpl_top.sdc``), layout settings
(``syn/pnr/config.mk``) and hooks of the other two blocks unchanged, because
its ports have the same clock, reset and half-cycle interface budgets. None
of these files was changed for it, so the layouts of the other blocks are
not affected.

Synthesis gives 48,869 cells, which is past the 40,000 cells above which a
block may be laid out at a reduced size or unit by unit. The block is still
laid out whole, with its 113 memory macros (99 single-port 128 × 64 macros
in the motion unit's row buffers, 8 register-file 128 × 64 macros in the
read unit and 6 register-file 64 × 64 macros in the write and output units),
because the flow completes in 4 to 9 minutes on 4 cores. Release 1.2 meets
every criterion laid out whole, so no unit was laid out alone.

Hold repair adds about 31,800 buffers: 98 in the floorplan, 14,233 after
the clock tree, where the flow's own cap stops it, 16,197 in the hook before
global routing and 1,302 after global routing. The worst hold path at the
fast corner runs from a motion-unit register to a data pin of a row-buffer
macro.

The testbench learns of each start of frame that the front end handles from
the cover module, which is left out of the netlist build with the other
checkers. The netlist build binds ``dv/hdr/gl/dpl_hdr_gl_sof.sv`` to the
front end (``dpl_hdr_fe``) instead, which works because synthesis keeps each
unit's module and port names. The routed netlist is flat, so
``make hdr-gl-test`` runs on the synthesized netlist only.
``make hdr-gl-reset`` needs no such report and also passes on the routed
netlist (``GL_NETLIST=``). What was not run is otherwise the same as for the
mono block (see "What the layout covers").
