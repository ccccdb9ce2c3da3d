Synthesis and gate-level simulation
===================================

We synthesize the block for ASAP7 with the stock OpenROAD flow
(OpenROAD-flow-scripts in ``$FLOW_HOME``) and time it with OpenSTA at the slow
corner before placement, at the 2.222 ns clock. The whole ``imd_top`` is too
large for one flat yosys run on our machine, so every unit is synthesized
alone and the unit netlists are then linked under a netlist of ``imd_top``
and timed as one design. The linked run decides the block's timing, and
``make synth`` fails on a negative slack there.

Unit synthesis
--------------

``make synth`` runs the flow once for every unit in ``SYNTH_UNITS`` with the
settings of ``syn/synth/config.mk``:

- The RTL is read through slang with ``IMD_FAKERAM`` defined, so every RAM
  wrapper over 4,096 bits becomes one of the platform's fakeram or
  fakeregfile macros.
- The crossbar response slots and the segment read slots stay in flops up to
  8,192 bits (``SYNTH_MEMORY_MAX_BITS``), because they are register files of
  16 entries that every lane reads at once.
- ``imd_rulemem`` is mapped with ABC's area script, because the speed script
  does not map its crossbar in a usable time. Its timing is pessimistic,
  never optimistic.
- Only data pins are timed, because the reset is not buffered before
  placement. The block's own ports take a fifth of the period (444 ps)
  outside the block on both sides, and every port between units takes the
  unit's budget (see Port budgets).

A unit netlist depends only on the unit's own sources and ``imd_pkg``
(``syn/synth/sources.sh``), the flow settings and the clock. It is kept while
they stay byte for byte the same. The port delays do not reach the netlist,
so a new budget retimes a unit without synthesizing it again.
``syn/synth/summary.sh`` prints each unit's cells, area, macros, worst and
total negative slack and failing paths. It also lists the worst path from
every input port to every output port that the input reaches without a
register, with the number of output bits reached. It fails on a missing
report or line.

Linked block
------------

The netlist of ``imd_top`` holds its glue logic, mapped by ABC, and one cell
for each unit instance. OpenSTA links the unit netlists under it without
flattening, and the lane netlist serves all 16 lanes. Before the link, the
port list of every unit as ``imd_top`` connects it is compared bit by bit
with the port list of the unit's netlist, and a difference stops the run.

The link times every path of the block. To report the paths between units
apart, the block's input ports are then set false, so that every timed path
through a unit input pin starts in a unit. The search returns at most
100,000 endpoints, the worst first, so the worst path between units is
exact and the lists below it cover those endpoints only.
``syn/synth/top_summary.sh`` summarizes ``build/synth/imd_top/timing.rpt``:
the failing paths, and the paths between units grouped by endpoint and by
the chain of units they cross (``SYNTH_PATHS`` groups of each, 40 by
default).

``make synth-core`` is a smaller check of the scan loop. It maps the rule
memory with both crossbars and lane 0 (``syn/core/imd_core_syn.sv``) with
yosys and ABC and times it with OpenSTA at the slow corner.
``CORE_TOP=imd_rulemem`` times the rule memory alone.

Port budgets
------------

A unit run sees ideal input edges and drives no load, so it needs a delay at
every port that stands for the rest of the block. ``make synth-budget``
writes these budgets from the linked run into ``syn/synth/budget/``, one
file per unit:

- Every unit port bit gets its latest arrival in the link plus half the worst
  slack through it, a negative slack counting as zero. An input bit is
  measured at its loads inside the unit and an output bit at its driver.
- A unit of several instances (the lanes) takes the latest input figure and
  the earliest output figure of its instances.
- Inputs are rounded up and outputs down to 10 ps.
- An input bit also carries the worst transition at its loads, and an output
  bit the pin capacitance that it drives outside the unit. The linked
  netlist is not buffered, so the transition is capped at 256 ps, the
  library limit of 320 ps less the 20% slew margin that every layout
  repairs to.
- Every unit port bit but the clock and the reset gets a budget. A bit
  without a timed pin inside its unit (an unused input, a constant output, a
  wire straight through) is measured across the net in the link, and a bit
  untimed on both sides gets the fifth of the period of the block's ports.
  So does an output bit whose driver reaches no timed load in the link,
  because nothing outside the unit limits it.
- Each file names the commit of the link that wrote it and a checksum of
  the RTL
  (``syn/synth/rtl_sum.sh``). ``syn/synth/budget_check.sh`` fails the link
  and ``make synth-budget`` if a port bit has no budget line or a line names
  no port, and ``make pnr`` refuses a unit whose file names other RTL.

The rule composes. The slack of a driver is at most that of any path through
it, so a driver that meets its output budget reaches every load no later
than the load's input budget. A unit that meets its budgets in its own run
then meets in the block, as long as the glue of ``imd_top`` is unchanged.
The linked run stays the judge, because the wires and buffers that placement
adds are not in the budgets.

The rule leaves no margin for a path that runs through a unit from an input
port to an output port and is the worst path through both. Half of its slack
goes to each port, so in the unit's own run it meets at best with zero
slack. Three effects can then make it fail by a few tens of ps while the
linked block meets:

- the outward rounding to 10 ps, up to 20 ps against the path
- one figure per port bit for the rising and the falling edge
- the worst transition at the input, applied to every load

The scheduler, the segment buffer, the completion unit and the DMA take
their transfers into skids and slots at the inputs, so their ready outputs
follow no input of the same cycle. Paths of this kind remain only in
``imd_ingress`` and ``imd_cpl``, and they are listed with the results below.

A unit port wired to a port of the block is budgeted from the link as well,
which is stricter than the fifth of the period that the block's SDC gives
the block's ports. A reduced wrapper (``syn/pnr/imd_<unit>_small.sv``)
takes the budget of its full-size unit bit by bit and skips the bits past
its widths, so in a struct port whose fields move with the configuration
(``slot_info_o``, for example) a budget can land on another field.

The unit runs of ``make synth`` and the layout SDC read the unit's file.
The committed files were written by ``make synth-budget`` from the link
below, and the unit results below are against them.

Synthesis results
-----------------

The figures below come from ``make synth`` on this tree's RTL. The unit
netlists were built first, the block was linked, ``make synth-budget`` wrote
the budgets from that link, and ``make synth`` then timed every unit
against them.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - leaf cells of the linked block
     - 3,113,466, of which 596 are macros
   * - worst setup slack, whole block
     - +41.6 ps, no failing endpoint
   * - worst path between units
     - scheduler's next-piece RAM to the piece pool count of ingress, +41.6 ps
   * - next paths between units
     - flow store's bridge ask to the bridge grant of ingress (+186.4 ps), and the register block's limits tenant to the record and block pool counts of ingress (+194.6 and +197.2 ps)

Every unit run meets its budgets. The closest are ``imd_ingress`` at
+10.6 ps and ``imd_sched`` at +11.6 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2, with macros)
     - Worst slack against the budgets
   * - ``imd_sched``
     - 108,602
     - 33,316
     - +11.6 ps
   * - ``imd_report``
     - 162,253
     - 28,997
     - +98.6 ps
   * - ``imd_cpl``
     - 39,072
     - 16,567
     - +59.7 ps
   * - ``imd_regs`` with the counters
     - 282,708
     - 42,600
     - +87.1 ps
   * - ``imd_image``
     - 115,296
     - 14,849
     - +94.9 ps
   * - ``imd_flowctx``
     - 47,258
     - 88,643
     - +91.5 ps
   * - ``imd_segbuf``
     - 89,297
     - 36,727
     - +123.9 ps
   * - ``imd_ingress``
     - 109,799
     - 16,800
     - +10.6 ps
   * - ``imd_dma``
     - 4,443
     - 670
     - +230.0 ps
   * - ``imd_lane`` (one of 16)
     - 115,780
     - 16,568
     - +93.3 ps
   * - ``imd_rulemem``
     - 302,255
     - 214,737
     - +435.5 ps

The unit runs find six pairs of ports joined by a path without a register,
all in ``imd_ingress`` and ``imd_cpl``. The other nine units have no such
path.

.. list-table::
   :header-rows: 1

   * - Unit
     - Output
     - Input
     - Output bits
     - Slack
   * - ``imd_cpl``
     - ``m_cpl_req_o``
     - ``tenant_rgen_i``
     - 18
     - +59.7 ps
   * - ``imd_ingress``
     - ``alloc_take_o``
     - ``tenant_cfg_i``
     - 1
     - +141.1 ps
   * - ``imd_ingress``
     - ``s_seg_rsp_o``
     - ``bridge_ask_next_i``
     - 1
     - +236.5 ps
   * - ``imd_ingress``
     - ``alloc_take_o``
     - ``global_cfg_i``
     - 1
     - +286.5 ps
   * - ``imd_ingress``
     - ``alloc_take_o``
     - ``tenant_stop_i``
     - 1
     - +295.0 ps
   * - ``imd_ingress``
     - ``alloc_take_o``
     - ``alloc_valid_i``
     - 1
     - +603.8 ps

``make synth-core`` on commit e472e45, whose rule-memory, crossbar and lane
RTL equal this tree's, gives a worst setup slack of +181.8 ps for
the rule memory with both crossbars and lane 0, with the lane's report
credit and read hold as ports, and no failing endpoint. It took 17 minutes
beside other jobs.

Gate-level simulation
---------------------

``make gls`` checks the synthesized netlist of the reduced configuration
(``ImdCfgSmall``). The flattened reduced ``imd_top`` does not fit in the
machine's memory, so the netlist is built unit by unit as in ``make synth``:

- Each unit of the reduced ``imd_top`` is mapped to ASAP7 cells alone
  (``syn/gls/unit.tcl``). Undefined constants are tied low, as in the
  synthesis flow, and no unmapped cell or undriven net may remain.
- Every RAM wrapper stays a black box and is simulated by its own RTL over
  the macro models of ``dv/macros/``.
- The unit netlists are joined under a netlist of ``imd_top``'s own logic
  (``make gls-netlist``). A port whose width differs between ``imd_top`` and
  a unit netlist stops the link.

Two checks run on the netlist:

- ``gls_single`` runs the top-level test ``top_single`` in Verilator, with
  every cell replaced by its Liberty function, because Verilator cannot build
  the netlist of cell instances in a usable time. The rule-memory region
  check is bound to the netlist's ports.
- ``gls_reset`` starts the netlist from X in Icarus on the platform's cell
  models. Every input is X for two cycles, then offers a transfer through
  the eight cycles of reset. Every control output must be known and no port
  may accept in reset. At release a segment beat, a B beat, an R beat and an
  APB access are offered, and each must be served.

Both builds run without coverage on ``GLS_JOBS`` cores (2), and start only
once ``GLS_MEMORY_MB`` (8,000) of memory is free. Each run is limited to
``GLS_RUN_LIMIT`` (3,600) CPU seconds and four times as many wall-clock
seconds.

``make -j2 gls`` on commit e472e45 passes both checks (``gls_single`` and
``gls_reset``) in 22 minutes with a peak of 9.2 GB. It has not been run on
this tree's RTL, which differs in ingress, the flow store, the register
block and the scheduler.

The gate-level checks cover the block reset only. Tenant resets are not
run on the netlist, the scheduler's context monitor is not bound to it, and
the full-size configuration has not been simulated at gate level.
