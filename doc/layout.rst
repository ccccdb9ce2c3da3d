Layout
======

We place and route the block unit by unit with the stock OpenROAD flow on
ASAP7, from one configuration (``syn/pnr/config.mk``) and one SDC
(``syn/pnr/constraint.sdc``), because the whole block is far past what the
flow can route on these machines. ``make pnr PNR_UNITS="..."`` lays out the
listed units one after the other and checks each with ``syn/pnr/check.sh``.
A unit that is too large at full size is built at the reduced configuration
(``ImdCfgSmall``) through its wrapper ``syn/pnr/imd_<unit>_small.sv``, which
sets ``Cfg`` and keeps every port of the unit, so that the unit's budget
file applies whole. RAM wrappers over 4,096 bits become fakeram and
fakeregfile macros with a 2 um halo, as in ``make synth``. About 60,000 cells
take 18 GB in the flow, so a unit over about 45,000 cells at full size is
laid out reduced. Two wrappers leave out more than the configuration does:

- The lane's wrapper sets two contexts, the fewest its index widths allow,
  because with four it has 73,462 cells in the flow. The request slots past
  the second are then never filled and synthesize to constants. The layout
  leaves out those two slots, the other ten contexts, and the 18 register
  file macros of the full lane, whose two RAMs are flops at this size.
- The register block's wrapper holds the segment, piece and report count
  events low, so synthesis leaves out those three counter banks, about half
  of the unit's cells in their eight-row flop copies. The node-read counter,
  whose bank has the same parameters, is laid out.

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
     - 30 um, 60 um for the crossbar
     - 430 by 260 um
   * - ``imd_cpl_small``
     - 8 fakeregfile_128x64
     - 4 by 2
     - 10 um, 10 um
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
   * - ``imd_ingress_small``
     - 4 fakeregfile_128x64
     - 4 by 1
     - 10 um
     - 40% utilization
   * - ``imd_regs_small``
     - 40 fakeregfile_32x46
     - 10 by 4
     - 12 um, 10 um
     - 30% utilization

The rule memory has a die of its own. Its array is 398 by 228 um, the core
leaves 11 um around it for the port logic, and the die a further 5 um for pin
access, because the macros block M1 to M4. M6 is then the only horizontal
layer over the macros, and much of the bank read data that the crossbar
joins crosses the lower row between the two middle channels on it. The strip
is therefore wider than the crossbar's cells need, and the unit has its own
global-routing script (``syn/pnr/imd_rulemem_small_fastroute.tcl``), which
keeps a reserve of 0.15 on M4 and 0.10 on M6 and the platform's 0.25 on the
other layers. The platform sets its layer adjustment in its own
``FASTROUTE_TCL``, which the flow reads instead of
``ROUTING_LAYER_ADJUSTMENT``.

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

Every row below was laid out from the RTL and port budgets of the commit
given, with the layout scripts and constraints of that commit, and passes
``syn/pnr/check.sh``. Commits 7d52da8, d135788 and 25080b6 have the RTL of
every unit below, and the scripts and constraints, of this tree. Their
budgets are those of the linked run of 72ffba1. This tree's budgets equal
those for ``imd_dma`` and ``imd_cpl`` and differ for ``imd_image``,
``imd_ingress`` and ``imd_lane``, whose rows are therefore not yet of this
tree's budgets. Cells are counted after routing, with the clock tree,
buffers and hold cells, and without fillers and tap cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Commit
     - Cells
     - Setup slack WC / BC
     - Hold slack WC / BC
     - Router DRC
     - Flop insertion delay, median WC / BC
     - Make target
   * - ``imd_dma``
     - full
     - 7d52da8
     - 6,049
     - +190.2 / +272.8 ps
     - +32.3 / +18.9 ps
     - 0
     - 155.8 / 72.5 ps
     - ``make pnr PNR_UNITS=imd_dma``
   * - ``imd_image``
     - reduced
     - 7d52da8
     - 24,178
     - +279.1 / +391.7 ps
     - +15.8 / +15.1 ps
     - 0
     - 190.5 / 104.8 ps
     - ``make pnr PNR_UNITS=imd_image_small``
   * - ``imd_cpl``
     - reduced
     - d135788
     - 24,657
     - +71.8 / +349.5 ps
     - +36.0 / +12.8 ps
     - 0
     - 259.9 / 141.9 ps
     - ``make pnr PNR_UNITS=imd_cpl_small``
   * - ``imd_ingress``
     - reduced
     - d135788
     - 44,202
     - +39.4 / +299.7 ps
     - +22.3 / +3.8 ps
     - 0
     - 260.7 / 143.0 ps
     - ``make pnr PNR_UNITS=imd_ingress_small``
   * - ``imd_lane``
     - reduced, two contexts
     - 25080b6
     - 54,687
     - +43.5 / +332.0 ps
     - +33.9 / +20.1 ps
     - 0
     - 250.5 / 142.8 ps
     - ``make pnr PNR_UNITS=imd_lane_small``

In every row, every signal net is routed and joins all its pins, no slew,
capacitance or fanout limit is violated at either corner, and every port
delay refers to one flop (1,790 in ``imd_dma``, 3,608 in ``imd_image``,
1,392 in ``imd_cpl``, 5,496 in ``imd_ingress``, 3,280 in ``imd_lane``). The image unit has no
macros and 21,836 cells after the flow's synthesis. Its tree reaches 181.5 to 201.5 ps at WC and 100.7 to
112.1 ps at BC. The completion unit's tree reaches 245.4 to 279.4 ps at WC
and 134.2 to 156.0 ps at BC. The DMA took 10 minutes on two threads, the
image unit 25 minutes on seven and the completion unit 40 minutes on three,
of which detailed routing took 25 minutes with a peak of 8.6 GB. The
ingress unit's tree reaches 248.6 to 271.7 ps at WC and 135.9 to 170.5 ps
at BC. Its run was stopped for memory in detailed routing and resumed from
global routing (``PNR_RESUME=1``) on six threads, where detailed routing
took 25 minutes with a peak of 14.5 GB. The lane has no macros, because
its two RAMs are flops at two contexts, and its tree reaches 235.4 to
267.0 ps at WC and 133.7 to 151.7 ps at BC. It took two and a half hours on
four threads, of which detailed routing took 1 hour 43 minutes with a peak
of 16.6 GB.

Units without a layout
----------------------

Two units were laid out twice without a layout that passes the check, and
four have no layout of this tree's RTL. Cell counts below are those of the
flow's own synthesis unless a run gives its own.

- ``imd_rulemem_small`` (16 macros) reached detailed routing twice and never
  finished it. On this tree (commit d135788, four threads, beside the
  completion unit's layout until that one ended) global routing ended
  without overflow, at +10.6 ps setup and +0.2 ps hold slack at WC, 30 minutes after the start. The first iteration
  of detailed routing took 32 minutes, peaked at 22.4 GB of the machine's
  24 GB and left 22,728 violations, and the run was then stopped, so it has
  no check. The run on commit a864f4e was stopped for memory at 12.4 GB
  early in the same iteration. On commit 9eb0038 the 5,249 flops saw the
  clock at 401.8 to 531.7 ps at WC and 261.8 to 345.4 ps at BC.
- ``imd_report_small`` was laid out on this tree (commit d135788, three
  threads, 58 minutes) with 36,954 cells and 4 macros, 0 router DRC, no
  limit violation, setup slack +40.8 / +355.2 ps and hold slack +28.4 ps at
  WC, but -3.7 ps at BC (total -34.9 ps), so it fails the check. The
  twelve worst endpoints at BC are write-data pins of one register-file
  macro of the report queue (``u_queue_ram``, row 0, column 1), each driven
  straight from a flop of ``ram_wdata_q``. Hold slack after global routing
  was +18.2 ps, with the hold repair margin of 20 ps in force. Its earlier
  layout, on the RTL of commit 1bb350a, missed hold at BC by 16.2 ps.
- ``imd_flowctx_small`` (29,753 cells and 3 macros) was laid out on commit
  c17b4de, with the RTL and budgets of commit e472e45. Its tree reached 379 to 516 ps
  at WC, with its ports on a flop at 411 ps. The clock-tree stage found no
  setup violation and fixed 181 hold endpoints with 255 buffers. Global
  routing ended without overflow at 6.2% of the routing resource, with
  +60.4 ps of setup and +1.6 ps of hold slack at WC. The detailed router
  left 7,010 violations after its first pass of 21 minutes, with a peak of
  13.7 GB, and the run was stopped for memory in its second pass, so it has
  no check. It has not been run on this tree.
- ``imd_sched_small`` (about 53,000 cells and 12 macros) and
  ``imd_regs_small`` (47,529 cells and 40 macros) have not been laid out,
  because a run of their size needs the machine to itself for longer than
  the other layouts left.
- ``imd_segbuf_small`` (41,166 cells and 8 macros) has its floorplan but
  has not been laid out on these constraints.

Detailed routing takes the most memory of the flow, and it grows with the
die: 2.3 GB for ``imd_dma`` on two threads, 8.6 GB for ``imd_cpl_small`` on
three, 12.1 GB for ``imd_report_small`` on three, 14.5 GB for
``imd_ingress_small`` on six, 13.7 GB for ``imd_flowctx_small``, 16.6 GB
for ``imd_lane_small`` on four and 22.4 GB in the rule memory's first
iteration on four. Two layouts fit beside each other until both reach detailed routing.
