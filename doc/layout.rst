Layout
======

We place and route the block unit by unit with the stock OpenROAD flow on
ASAP7, from one configuration (``syn/pnr/config.mk``) and one SDC
(``syn/pnr/constraint.sdc``), because the whole block is far past what the
flow can route on these machines. ``make pnr PNR_UNITS="..."`` lays out the
listed units one after the other and checks each with ``syn/pnr/check.sh``.
A unit that is too large at full size is built at the reduced configuration
(``ImdCfgSmall``) through its wrapper ``syn/pnr/imd_<unit>_small.sv``, which
sets nothing but ``Cfg``. RAM wrappers over 4,096 bits become fakeram and
fakeregfile macros with a 2 um halo, as in ``make synth``. About 60,000 cells
take 18 GB in the flow, so a unit over about 45,000 cells at full size is
laid out reduced.

Constraints
-----------

The clock is 2.222 ns at both corners. Every port has separate maximum and
minimum delays:

- The maximum delay of every port bit but the clock and the reset comes from
  the unit's budget file in ``syn/synth/budget/``, and the reset gets a fifth
  of the period. A reduced wrapper takes the budget of its unit.
- The budget file must be measured on the RTL that is laid out. Each file
  names the checksum of the RTL of its linked run (``syn/synth/rtl_sum.sh``),
  and ``make pnr`` refuses a unit whose file names another. The budgets are
  therefore written with ``make synth-budget`` after every change to
  ``rtl/`` and before any layout.
- The minimum input delay is 20 ps and the minimum output delay -20 ps, the
  clock-to-output of a neighbour's flop at the fast corner, so that the hold
  requirements of the two sides of a port add up.
- The reset is timed like any other input, because it is buffered from
  placement on.

Port delays count from the clock as the unit's neighbours see it. The
block's clock tree balances the insertion delays of its units, so a
neighbour's flops receive the clock when this unit's flops do. Until the
tree is built the clock is ideal on both sides of every port. After
clock-tree synthesis, ``syn/pnr/cts_ports.tcl`` picks the flop whose clock
arrives at the median insertion delay at the slow corner and moves every
port delay onto its clock pin (``-reference_pin``). The timing repair of the
clock-tree stage runs after the move (``SKIP_CTS_REPAIR_TIMING`` and
``POST_CTS_TCL`` in ``config.mk``). A port is then charged for the skew of
the unit's tree about that flop, and not for the tree itself, at each corner
on its own.

A virtual clock with a fixed source latency does not serve, because a tree
at the fast corner is about half as long as at the slow corner, and one
latency figure fits only one of them. We timed two clock-tree databases of
this flow against such a clock:

.. list-table::
   :header-rows: 1

   * - Unit
     - Flop insertion delay, WC
     - Virtual clock latency
     - Worst output hold, WC / BC
   * - ``imd_dma``
     - 141 to 149 ps
     - 400 ps
     - -198.3 / -304.7 ps
   * - ``imd_rulemem_small``
     - 528 to 669 ps
     - 800 ps
     - -167.6 / -409.7 ps

Every output would need that hold delay at BC, which the same delay then
takes from its setup at WC.

A maximum fanout of 32 is set on the design. Placement buffering keeps
signal nets within it, and a net left past it fails the check.

Floorplans
----------

Every RAM macro of the platform has all its pins on its left edge.
``syn/pnr/macros.tcl`` places a unit's macros in pairs of columns whose pin
edges face each other across a routing channel, the left column mirrored,
and centres the array in the core. The rows split into a lower and an upper
group with a strip for logic between them. Macros are taken in name order,
so that the macros of one RAM share a channel. The clock pin sits at the
middle of the bottom edge (``syn/pnr/clock_pin.tcl``), the point of an edge
nearest the centre of the tree. The placement takes seconds, where the
automatic macro placer took over 20 minutes on the rule memory.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
     - Columns by rows
     - Channel, strip
     - Die
   * - ``imd_rulemem_small``
     - 16 fakeram7_256x256, four per bank
     - 8 by 2, one channel per bank
     - 30 um, 40 um for the crossbar
     - 430 by 240 um
   * - ``imd_cpl_small``
     - 8 fakeregfile_128x64
     - 8 by 1
     - 10 um
     - 40% utilization
   * - ``imd_flowctx_small``
     - 3 fakeram7_2048x39
     - 4 by 1, one column empty
     - 15 um
     - 40% utilization
   * - ``imd_segbuf_small``
     - 8 fakeram7_64x256
     - 4 by 2
     - 20 um, 30 um for the fetch ports
     - 40% utilization
   * - ``imd_sched_small``
     - 12 fakeregfile_128x64
     - 6 by 2
     - 10 um, 20 um for dispatch
     - 40% utilization
   * - ``imd_regs_small``
     - 40 fakeregfile_32x46
     - 10 by 4
     - 8 um, 10 um
     - 40% utilization

The rule memory has a die of its own. Its array is 398 by 208 um, the core
leaves 11 um around it for the port logic, and the die a further 5 um for pin
access, because the macros block M1 to M4.

Checks
------

After the final stage, ``syn/pnr/corners.tcl`` reads the extracted
parasitics again and writes a report with:

- the worst setup and hold slack of each corner alone, rounded down to
  0.1 ps;
- the insertion delays of the flops (least, median and greatest) at the
  slow and the fast corner, and the reference flop with its own delays;
- the number of port delays in the final SDC and how many of them do not
  name the reference flop;
- the max slew, max capacitance and max fanout violations of each corner
  and the limits in force;
- the signal nets without wire (unrouted) and those whose wire does not join
  all their pins (open);
- the logic cells, without fillers, tap cells and decaps, and the macros.

``syn/pnr/check.sh`` fails a unit on a missing report or line, an unrouted
or open net, a router DRC violation, a port delay not taken from one
reference flop, a slew, capacitance or fanout violation or a missing limit,
a corner without a timed path, or a negative setup or hold slack at WC or
BC. The fanout check was tried on a report with three fanout violations at
BC and on one without the limit, and failed on both.

Results
-------

Every row below was laid out from the RTL of the commit given, with the
layout scripts and constraints described here, and passes
``syn/pnr/check.sh``. Cells are
counted after routing, with the clock tree, buffers and hold cells, and
without fillers and tap cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - RTL commit
     - Cells
     - Setup slack WC / BC
     - Hold slack WC / BC
     - Router DRC
     - Flop insertion delay, median WC / BC
     - Make target
   * - ``imd_dma``
     - full
     - b9fa941
     - 6,049
     - +190.2 / +272.8 ps
     - +32.3 / +18.9 ps
     - 0
     - 155.8 / 72.5 ps
     - ``make pnr PNR_UNITS=imd_dma``

Every signal net of ``imd_dma`` is routed and joins all its pins, and no
slew, capacitance or fanout limit is violated at either corner. All 1,790
port delays refer to one flop. The run took 12 minutes on three threads
beside other jobs, with a peak of 2.6 GB.

The rule memory at the reduced configuration (22,397 cells with its 16
macros after synthesis) reached a clock tree of 528 to 669 ps at WC, with its
ports on a flop at 569 ps. The clock-tree stage found no setup violation and
fixed 612 hold endpoints with 1,123 buffers, the worst of them on paths from
the RAM outputs into the response registers of the crossbar. These figures
come from a run on commit dcb76ab, whose RTL of the rule memory equals this
tree's, with the layout scripts of their development. Its global routing reported overflow from the bank read data over
the lower macro row, and the run was not completed, so it has no row.

A second run on commit fb874ad, whose rule-memory RTL equals this tree's,
with the earlier budgets, stopped in global routing with 22 overflows left after the
30 congestion iterations (6 on M4 and 14 on M6, the rest on M2), at 29.5% of
the routing resource. Global routing took 84 minutes on four threads, with a
peak of 2.0 GB. Resumed from the same clock tree with 10 congestion
iterations and the overflow allowed (``-allow_congestion``), global routing
ended with 547 overflows, too many for the detailed router, and the run was
stopped.

A third run on commit 825e305, whose rule-memory RTL and layout scripts
equal this tree's and whose budgets are the earlier ones, set
``ROUTING_LAYER_ADJUSTMENT`` to 0.40 in a copy of ``config.mk``. The asap7
platform sets its layer adjustment (0.25) in its own ``FASTROUTE_TCL``,
which the flow reads instead of that variable, so the run repeated the
second one: 22 overflows after the 30 congestion iterations, in 124 minutes
on three threads with a peak of 2.0 GB. A change of the adjustment needs a
``FASTROUTE_TCL`` of the project's own, which has not been tried.

The report path at the reduced configuration (``imd_report_small``, 34,876
cells and 4 macros after routing) was laid out once, on the RTL of commit
1bb350a, before the collection tiers, and fails the check. Every net is routed with no router DRC violation, and setup
meets at both corners (+54.7 ps WC, +363.4 ps BC), as does hold at WC
(+23.9 ps). Hold at BC misses by 16.2 ps (total -823.2 ps), and six nets
exceed the 320 ps slew limit at both corners. Its tree reached 246 to 269 ps
at WC and 137 to 169 ps at BC, with the port reference at 253.0 and
138.8 ps. The run took 76 minutes on two threads beside other jobs, with a
peak of 11.1 GB. The paths that miss hold were not examined.

Units without a layout
----------------------

The other units have no layout that passes the check on the constraints
above:

- ``imd_sched`` and ``imd_segbuf`` have not been laid out with their
  registered ready inputs.
- ``imd_lane`` at its reduced configuration of four contexts
  (``syn/pnr/imd_lane_small.sv``) synthesizes to 72,394 cells, past the
  about 60,000 cells that take 18 GB, so it was not started.
- ``imd_regs`` with the counters synthesizes to 62,179 cells and 40 macros
  even at the reduced configuration, and was not started.
- ``imd_cpl_small`` (41,995 cells), ``imd_flowctx_small`` (29,120 cells),
  ``imd_ingress_small`` (34,402 cells)
  and ``imd_image_small`` have wrappers, and the first two their floorplans,
  but were not laid out on these constraints.

The cell counts in this list are those of the flow's own synthesis.
