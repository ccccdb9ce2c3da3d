# Imaichi-DPI

Imaichi-DPI is a multi-tenant, exact multi-pattern scan engine for a 200 Gb/s
data-processing unit, written in SystemVerilog. One instance serves one
50 Gb/s port pair: 64 tenants, 16,384 flows, 16 Aho-Corasick matcher lanes of
twelve contexts each, 512 KiB of rule memory and 16 payload bytes per cycle at
a 450 MHz target clock. Every match is reported at its exact flow offset into
the tenant's ring in host memory, and every segment leaves as a completion
record.

This is version 0.9. Every feature of the requirements is built and tested
at the top level, with the deviations and failures that Known issues lists,
and release 1.0 waits for the layouts that it lists as missing.

```
 s_seg (AXI4-Stream 128) ──► ingress ──► flow store ──► scheduler
                               │  ▲                        │ pieces
                        blocks ▼  │ fetch, release         ▼
                          segment buffer ◄──────── 16 matcher lanes
                                                   │   ▲        │ reports
                                         requests  ▼   │        ▼
                                          rule memory (16 banks)  report path ──► DMA ──► m_axi (AXI4 128)
                                                   ▲                  │            ▲
                                                   └── image update ◄─┼────────────┘
                                                                      ▼
                                                completion unit ──► m_cpl (AXI4-Stream 64)
                          registers (APB) ──► configuration, commands, counters, irq_o
```

## What works today

Every unit is in the top level and a segment runs end to end: it enters on
the stream, is cut into pieces, scanned by the lanes, its reports reach the
tenant's ring in host memory, and its completion record leaves in per-tenant
order.

- Ingress with per-tenant admission of blocks, records and pieces (floor,
  shared pool, cap), refusal midway, refusal without a record, and cutting of
  segments up to 9,216 bytes into scan pieces with the 63-byte overlap and
  a state piece above 1,024 bytes.
- Flow context store with the per-flow chain (state hand-off, gaps, close and
  re-open, ownership, flow quota, offsets modulo 2^32), tenant generations
  and image epochs in every context, retired by a background sweep.
- Hitless image update: load with the overlap check, activate, attach of
  another tenant's ready or active image, drain, and migration of a flow at
  its next segment of 64 bytes or more through a bridge piece on the old
  image, which the flow store makes only for a migrating segment. A slot
  counts its pinned flows and unretired segments and is freed
  at zero.
- Scheduler with per-tenant queues, parked dependent pieces, deficit-weighted
  round robin charged in node reads, context minimum and maximum with
  reservations of unmet minimums, and least-loaded lane dispatch.
- 16 lanes of twelve contexts: bitmap nodes with the cached root,
  path-compressed nodes of up to 42 states with a chained compare of four
  bytes per pass, tagged slots that hold failure pointers, list pointers or
  inline rule IDs, chains that end on a leaf with its IDs inline, implicit
  failure and output links through the depth-1 node of a state's last byte,
  match lists with dictionary-suffix links, image checks of every field,
  stall mode and truncation per report.
- Rule memory of 16 banks in 32 halves with the two-iteration crossbar, the
  region check on every read, and a priority lane that rotates every eight
  cycles, so that a lane's oldest waiting read is granted within
  8 x NumLanes + 3 cycles (proved at 2, 3 and 4 lanes, checked in simulation
  at 4 and 16). The lanes' requests reach
  the crossbar from a register, and the node-read loop keeps eight stages.
- Report path with collection from the lanes weighted by tenant (a deficit
  in reports), through a register in each direction: every lane offers from
  a register, the take is registered and seen by the lane a cycle later, so
  two or more lanes give one report per cycle and a lone lane one every two
  cycles. Per-tenant queues hold a tenant while more than 27 of its 32
  entries are used, and ring bursts of up to 16 entries are issued once a
  tenant has a full quantum queued or its oldest entry has waited 32
  cycles. Reports of a tenant whose ring has failed or is disabled are
  dropped and counted in the lanes, and reports already queued or in a
  failed burst are counted per record in bulk, so no drop costs a message
  on the piece-end channel.
- Tenant reset without waiting for the tenant's segments in flight: every
  segment carries its tenant's reset generation from its first beat, the
  lanes drop and count the reports of pieces of before the reset, and their
  records leave with ``FlagReset`` and head 0, so software tells them from
  the records of after the reset, whose sequence numbers start again at 0.
  Ingress counts each tenant's segments in flight per half of the 8-bit
  generation range, and a reset that would bring back a generation still in
  flight is refused with ``CmdResetBusy``. A reset holds the tenant's ring
  until software next writes its tail, so no entry of before the reset is
  overwritten before software gives the ring back.
- AXI4 DMA, completion unit, and the APB register block with 21 per-tenant
  64-bit counters in RAM and the interrupt causes.

## Measured results

Every figure comes from the make target in its row. Timing is at the slow
corner, 2.222 ns, data pins only, before placement. The figures of `make
test` come from a CI run of commit e3e55f8 (`.ci/run` on a clean clone, with
coverage), whose RTL and tests equal this tree's except that the
simulation assertions of `imd_report` kept a second register of the tenant
reset pulse. A CI run of this tree (commit bb54181) passed in 23 minutes 46
seconds with the same coverage percentages and planted-fault counts. The
figures of the long set
come from runs without coverage on commit 911c87e, whose RTL differs from
this tree's in how `imd_report` counts a ring response taken in its tenant's
reset cycle, in the refusal of a tenant reset that would bring back a
generation in flight, and in the ring hold after a tenant reset. The last
column names the set.

| Figure | Target | Measured | Make target | Set |
| --- | --- | --- | --- | --- |
| node reads per cycle, uniform random lines, 192 contexts busy, the bench's lane loop of eight stages with denied contexts offered again after three cycles | 14 | 14.74 and 14.73 in its two uniform phases | `make test-rulemem_full` | CI |
| node reads per cycle, 16 lanes on random text, 2,000 patterns of 2 to 64 bytes with path nodes | 14 | 14.64 | `make test-matcher_throughput_min2` | long |
| the same with 2,000 patterns of 1 to 64 bytes | 14 | 7.25, bound by the report path (Known issues) | `make test-matcher_throughput` | long |
| node reads per cycle, whole block, 16 tenants on one 2,000-pattern image of 1 to 64 bytes by attach, segments of 256 to 1,500 bytes, on the RAM macro models | 14 | 14.36 (12.77 bytes per cycle) | `make test-top_throughput` | CI |
| the same with segments of 64 to 256 bytes | 14 | 14.53 (15.07 bytes per cycle) | `make test-top_throughput_short` | long |
| lowest share of weighted node reads beside a reads adversary, 20,000 cycles, by the design's read counters, on the RAM macro models | 90% | 97.7% (97.7% by the granted reads), at 14.43 reads per cycle | `make test-top_isolation_reads` | CI |
| the same with unequal weights | 90% | 98.6% (98.8% by the granted reads), at 14.43 reads per cycle | `make test-top_isolation_reads_unequal` | long |
| the same over 100,000 cycles, equal and unequal weights | 90% | 99.1% and 99.5% | `make test-top_isolation_reads_long`, `test-top_isolation_reads_unequal_long` | long |
| the same with every tenant on its own 300-pattern image | 90% | 94.3% (94.4% by the granted reads), at 11.21 reads per cycle | `make test-top_isolation_reads_own` | long |
| the same beside a matches adversary, equal and unequal weights | 90% | 109.2% and 105.8% | `make test-top_isolation_matches`, `test-top_isolation_matches_unequal` | long |
| 99th percentile completion after the last beat, 1,500-byte segments, 70% load | 8,000 cycles | 5,029 at 70.0% load, 11 samples above the percentile | `make test-top_latency` | CI |
| the same beside the reads adversary | 8,000 cycles | 6,100 at 70.0% load, 11 samples above the percentile | `make test-top_latency_adversary` | long |
| the same beside a tenant whose ring has failed and whose text matches on every byte | 8,000 cycles | 5,844, with 2.18 reports per cycle of the failed tenant dropped in the lanes | `make test-top_latency_ring_fail` | long |
| reports dropped by a failed and a disabled ring, with the report path's one entry per cycle | exact counts | 5.62 drops per cycle, every record's count exact | `make test-top_ring_fail` | CI |
| read shares of the scheduler alone, four phases of weights | 90% | at least 90.5% (a tenant of ten-times-longer pieces when idle tenants return), 93.3% for every other tenant | `make test-sched_share` | CI |
| ingress rate, segments of 64 bytes and more | 16 bytes per cycle | 16.0 (64 and 512 bytes), 15.96 (1,500 bytes) | `make test-ingress_full` | CI |
| flow-store rate | one segment per 4 cycles | 3.99 cycles per segment | `make test-flowctx_rate` | CI |
| reports collected per tenant beside tenants that offer a report every cycle on most lanes, phases of weights and rates, and one lane against all the others | 90% of the weighted share | at least 94.8% | `make test-report_unit`, `make test-report_unit_full` | CI |
| reports collected from one lane alone, and from two lanes | one per cycle from two or more lanes | 0.500 and 1.000 per cycle | `make test-report_unit`, `make test-report_unit_full` | CI |
| wait of a lane's oldest read for a bank half wanted by every other lane for ever, against the bound of 8 x NumLanes + 3 | 35 and 131 cycles | 24 and 120 cycles | `make test-rulemem_starve`, `make test-rulemem_starve_full` | CI |
| line and branch coverage of `rtl/` over the runs of `make test`, every cover point of the test plan | 90% | 98.5% and 97.8%, every cover point hit | `make coverage` | CI |
| image of 2,000 random patterns of 1 to 64 bytes | 200 KiB (3,200 lines) | 194,624 bytes (3,041 lines) | `make test-image_budget` | CI |
| node reads of one byte, `c` after 64 bytes of `a` on a bitmap image, and the bound of the specification | at most 64 before the output | 64 | `make test-top_byte_reads` | CI |
| worst setup slack, whole block, unit netlists linked | 0 | +162.1 ps | `make synth` | this tree |
| worst setup slack, rule memory with crossbar and one lane | 0 | +359.1 ps | `make synth-core` | an earlier RTL, not measured again |

The isolation runs on the shared 2,000-pattern image load the rule memory to
about 15 node reads per cycle. With every tenant on its own 300-pattern image
about a third of the bytes are root steps without a read, and the nearly
full context pool limits the other tenants at about 11 reads per cycle. The
reads adversary takes more than an equal split of the reads, because each
context it holds reads about 1.6 times as often as another tenant's, while
every other tenant keeps at least 94.3% (traced on an earlier RTL in the
architecture's Scheduler section).

`make synth` synthesizes each unit alone with the stock OpenROAD flow on
ASAP7 and times it with OpenSTA, because the whole `imd_top` did not reach
technology mapping within 27 minutes and 9 GB. The arrays over 4,096 bits are
built from the platform's fakeram and fakeregfile macros, and
`syn/synth/summary.sh` gives each unit's figures. `imd_rulemem` is mapped with
ABC's area script, because the speed script did not finish it in 45 minutes.

`make synth` then times `imd_top` as one design. A netlist of `imd_top`
holds its glue logic and one cell for each unit instance, and OpenSTA links
the unit netlists under it without flattening, with the lane netlist serving
all 16 lanes. Every unit's port list is checked bit by bit against its
netlist before the link. Paths between units are taken as every path through
a unit input pin that starts in a unit. `syn/synth/top_summary.sh`
summarizes `build/synth/imd_top/timing.rpt`.

The unit rows below come from the unit runs of `make synth`. The last
column was measured on this tree's RTL (commit e3e55f8) against the
committed port budgets, with the units synthesized one to four at a time
beside other jobs, from 4 minutes (`imd_flowctx` alone) to 20 minutes
(`imd_ingress`, `imd_cpl` and `imd_image` together) for a group. The cell
counts and areas are those of that run. The column
before it comes from earlier runs with every port constrained to a fifth of
the period: `imd_sched` and `imd_report` on commit 911c87e and the other
units on commit 3fee777. The RTL of `imd_ingress`, `imd_cpl`, `imd_image`,
`imd_report` and `imd_regs` has changed since those runs (the tenant reset
generation guard and the ring hold), and the other units' RTL equals this
tree's.

| Unit | Cells | Area (um2, with macros) | Worst slack, a fifth of the period on each port | Worst slack against the budgets |
| --- | --- | --- | --- | --- |
| `imd_sched` | 104,183 | 32,671 | +173.8 ps | -15.5 ps (1 endpoint) |
| `imd_cpl` | 36,363 | 16,123 | +461.4 ps (earlier RTL) | +54.1 ps |
| `imd_ingress` | 78,152 | 12,945 | +46.1 ps (earlier RTL) | +4.2 ps |
| `imd_report` | 155,381 | 28,180 | +148.1 ps (commit 911c87e, earlier RTL) | +35.6 ps |
| `imd_flowctx` | 46,452 | 88,544 | +703.9 ps | +294.4 ps |
| `imd_lane` (one of 16) | 109,549 | 15,766 | +418.7 ps | +87.9 ps |
| `imd_regs` with the counters | 281,425 | 42,479 | +808.3 ps (earlier RTL) | +109.9 ps |
| `imd_segbuf` | 86,702 | 36,453 | +645.2 ps | -33.7 ps (17 endpoints) |
| `imd_dma` | 2,636 | 376 | +1,159.2 ps | -14.1 ps (3 endpoints) |
| `imd_rulemem` | 302,255 | 214,737 | +680.9 ps | +405.6 ps |
| `imd_image` | 115,296 | 14,849 | +655.8 ps (earlier RTL) | +69.1 ps |

Every failing path against the budgets runs straight through its unit from
an input port to an output port, mostly a ready signal of a handshake that
crosses several units in one cycle (`sgo_i` to `sgo_ready_o` in the
scheduler, `fetch_req_i` to
`fetch_ready_o` in the segment buffer, and the block's AXI ready and
response inputs to `m_axi_req_o` and the write ready outputs in the DMA).
No path that starts or ends at a register inside a unit fails.

`make synth` (its link step) then linked the eleven netlists of this tree's
RTL (commit e32bb55): 2,961,632 leaf cells, 13 minutes for the unit timing
runs and the link together, and 13.4 GB. The whole block meets 2.222 ns with
a worst setup slack of +162.1 ps and no failing endpoint. The worst path
between units is the image unit's tenant reset output into the credit
registers of the report path, with +162.1 ps, followed by the scheduler's
piece RAM into the pool registers of the ingress piece admission (+181.1 ps)
and a lane's context phase into the scheduler's lane choice (+188.2 ps). The
new paths of this tree meet with margin: the completion unit's record
release into the in-flight counts of ingress with +1,423.0 ps, and the
image unit's tenant reset into ingress's alias registers with +1,055.6 ps. The
table below comes from the earlier link of commit 911c87e with
`SYNTH_PATHS=100000` (2,949,701 leaf cells, a worst slack of +134.7 ps and
+141.4 ps on the tenant reset path), whose RTL differs from this tree's in
`imd_report`'s count of a ring response taken in its tenant's reset cycle,
the tenant reset generation guard and the ring hold.

| Path between units | Linked block, commit 911c87e | Linked block of the previous round's RTL |
| --- | --- | --- |
| report collection: take register of `imd_report_take` to the output walkers of every lane | +695.4 ps (into the walkers' report outputs), +971.9 ps (into their other registers) | -670.5 ps (one loop, offer to take to walker) |
| report collection: lane offer registers to `imd_report_take` | not among the 100,000 worst endpoints of paths between units | the same loop |
| lane requests to the crossbar's accept and lane-done registers | +1,165.8 ps and +1,240.8 ps | -228.2 ps |
| rule memory to the lanes | +817.0 ps | not listed |
| flow store to ingress, and ingress to the flow store | +1,285.5 ps and +635.3 ps, no path from the flow store through ingress back into it | -25.8 ps (flow store, piece admission, flow store) |
| `bridge_ask` to `bridge_grant` in ingress | registered; `bridge_grant_o` meets with +576.9 ps | not listed |
| scheduler to ingress | +148.7 ps | not listed |
| scheduler's dispatch registers (one per lane, stale bit computed before them) to every lane's output walker | +1,305.7 ps | not present |
| scheduler's dispatch registers to the lanes' context phase, position and line registers | +1,476 ps | not present |
| lane charge through the scheduler to the lanes' context phase | +984.5 ps | not listed |
| tenant reset pulse of the image unit to the take's void register in `imd_report_take` | +1,058.2 ps | not present |
| tenant reset pulse of the image unit to the credit registers of the report path | +141.4 ps (the worst path between units) | not listed |

The first link of this round's RTL missed by 954.3 ps, because one dispatch
register of the scheduler drove all 16 lanes through an unbuffered stage and
`imd_top` compared the piece's reset generation after it in the same cycle.
The scheduler now computes the stale bit in the stage before the dispatch
register and keeps one copy of that register per lane, and the take
registers the tenant reset pulse and voids a take chosen in the cycle of
the pulse (doc/architecture.rst, Report path).

Port budgets compose by one rule. `make synth-budget` budgets every port bit
between units from the full link at its latest arrival plus half the worst
slack through it (a negative slack counts as zero), inputs rounded up and
outputs down to 10 ps, with the transition at an input's loads and the load
outside the unit of an output. A driver within its output budget then reaches
every load no later than the load's input budget, because the driver's slack
is at most that of any path through it, so a unit that meets its budget in
its own run and in its layout also meets in the block while the glue of
`imd_top` is unchanged. The budget files in `syn/synth/budget/` were written
by `make synth-budget` from the link of commit 911c87e, and the unit runs of
`make synth` and the layout SDC read a unit's file where one exists. The
linked run stays the judge, because wires and buffering after placement are
not in the budgets.

The rule does not yet hold for a path that runs through a unit from an
input port to an output port and is the worst path through both. Half of
its slack goes to each port, which leaves it no margin in the unit's own
run, and the rounding to 10 ps (up to 20 ps against it), the single figure
per port for the rising and the falling edge (the two edges of one path
differ by up to 85 ps in the unit runs) and the worst transition at the
input then make it fail by up to 33.7 ps, although the linked block meets.
The block's own ports are budgeted from the link too, which is stricter
than the fifth of the period that the block's SDC gives them. Both are in
Known issues.

## Gate-level simulation

`make gls` maps the units of the reduced `imd_top` to ASAP7 cells one by
one with undefined constants tied low, as the synthesis flow does, keeps the
RAM wrappers as black boxes over the macro models of `dv/macros/`, and joins
the units under a netlist of `imd_top`'s own logic. It runs `top_single` on
the netlist in Verilator, built without coverage from the cells' Liberty
functions, and a reset check from X in Icarus. Both pass on this tree's
RTL. The run is outside CI. The table gives the first full run, on commit
911c87e, taken at the lowest priority on six cores beside other jobs (load
average 13 to 28 on 8 cores), with `COVERAGE=0`. `make gls` ran again on
commit 6a0e3d4 on the otherwise idle machine in 11 minutes 33 seconds
(1,683 CPU seconds, 8.7 GB at most), and on this tree's RTL (commit e3e55f8)
with three jobs beside the whole-block link in 29 minutes 42 seconds (8.8 GB
at most): 486,299 cells, and both runs passed with the same checks and
counts as in the table.

| Step | Result | Wall time | CPU time | Peak memory |
| --- | --- | --- | --- | --- |
| netlist of the reduced `imd_top` (`make gls-netlist`) | 486,360 cells, 55 RAM wrappers kept, 14 unit instances | 20 min | 261 s | 1.5 GB |
| cell-function netlist for Verilator | every cell used has a Liberty function | 6 min | 119 s | 3.1 GB |
| `gls_reset`, Icarus from X: every control output known after reset, no port accepting in reset, a segment beat, a B beat and an R beat offered at release each served | pass, 1,691 checks, 0 errors | 7 min build, 23 min run | 130 s build, 661 s run | 6.5 GB |
| `gls_single`, `top_single` on the netlist in Verilator, with the rule-memory region check on the netlist's ports | pass, 13 records, 413 ring entries, 1,595 rule-memory grants checked | 23 min build, 13 s run | 1,083 s build, 12.5 s run | 8.7 GB |

The segment beat offered at release is taken at the 1,026th rising edge,
when the initialization sweeps end, as the interface specifies. The B and R
beats are taken at the second rising edge after release, because `imd_dma`
holds its ready outputs low until the first edge, and the first APB access
is served in its access phase. In a copy of the netlist with the register
block's PREADY tied high, the reset check failed at each of the 8 reset
cycles, so it can see a port that accepts in reset. Only the block reset is
checked at gate level, not tenant resets, and the scheduler's context
monitor is not bound to the netlist. The full-size configuration has not
been simulated at gate level. Each run is limited to `GLS_RUN_LIMIT`
(3,600) CPU seconds, with a wall-clock limit of four times as much, like the
test runs.

## Layout results

`make pnr` places and routes the block unit by unit with the stock OpenROAD
flow on ASAP7 (`syn/pnr/config.mk`, `syn/pnr/constraint.sdc`), because the
whole block is far past what the flow can route on these machines. The RAM
wrappers over 4,096 bits become fakeram and fakeregfile macros with a 2 um
halo, as in `make synth`. A unit that is too large at full size is built at
the reduced configuration (`ImdCfgSmall`) through a wrapper in `syn/pnr/`
that sets its `Cfg` parameter. Every port starts at a maximum delay of a
fifth of the period (444 ps) on both sides, a minimum input delay of 100 ps
and a minimum output delay of -100 ps, and the unit's budget file of
`syn/synth/budget/` then sets the maximum delay of every port bit between
units, a reduced wrapper taking the budget of its unit. The reset is timed
like any other input. The 100 ps stand for the insertion delay and
clock-to-output of a neighbouring unit's flop. `PNR_RESUME=1` restarts a
stopped layout at its last finished stage, and refuses when an input of the
layout (sources, settings, constraints or budget) changed since it stopped.

After the flow's final stage, `syn/pnr/corners.tcl` reads the extracted
parasitics again and writes the worst setup and hold slack of each corner
alone, since the flow folds both into one figure. It also writes the max
slew, max capacitance and max fanout violations of each corner and of both
together, and counts the signal nets that have no wire (unrouted) and those
whose wire does not join all their pins (open). For the open count each
net's wire is read from the final database, and its segments, vias and pin
shapes are joined where they share a point. `syn/pnr/check.sh` then fails a
unit on a missing report or line, an unrouted or open net, a router DRC
violation, a slew, capacitance or fanout violation, a corner without a timed
path, or a negative setup or hold slack at the slow (WC) or the fast (BC)
corner. The DRC count is the router's own, and one parasitics file serves
both corners. Neither the ASAP7 libraries nor `constraint.sdc` set a maximum
fanout, so the fanout count is reported but cannot rise above zero. `make
pnr` lays out and checks the units of `PNR_UNITS` one after the other,
carries on after a unit fails, and at the end fails naming the units that
did.

| Unit | Size | RTL commit | Cells | Setup slack WC / BC | Hold slack WC / BC | Router DRC | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `imd_dma` | full | 9b607f6 | 3,489 | +6.7 / +33.0 ps | +10.7 / +2.6 ps | 0 | `make pnr PNR_UNITS=imd_dma` |
| `imd_image` | 115,296 | 14,849 | +655.8 ps (earlier RTL) | +69.1 ps |

Cells are counted after routing with the clock tree, buffers and hold cells,
and without fillers and tap cells (2,636 and 21,827 after synthesis). Every
signal net of both rows is routed. The `imd_dma` layout was checked again
with the open-net and limit checks: every net joins all its pins, and there
is no slew or capacitance violation at either corner. The `imd_image_small`
row was checked before those checks existed. The RTL of `imd_dma` and `imd_pkg` at
commit 9b607f6 equals this tree's. Its ports are left without placement
buffers (`DONT_BUFFER_PORTS` in `syn/pnr/config.mk`), because its paths from
a handshake input straight to an output have 60 to 70 ps between their two
budgets and the port buffers took about 50 ps of it: with them the first
attempt missed setup at WC by 46.9 ps on `rd_data_ready_i` to
`m_axi_req_o`. The second attempt took 12 minutes with 3 threads at the
lowest priority beside other jobs, with a peak of 2.2 GB. `imd_image_small`
was laid out on the constraints and budget of this tree, in 1 hour 41
minutes with 4 threads beside other jobs, 57 minutes of them in detailed
routing (its violations went from 4,071 to 0 over five passes), with a peak
of 8.4 GB. `imd_image` has since gained the alias input of the tenant reset
guard, so that layout is of an earlier RTL.

Two units missed on both attempts, and their best figures are in Known
issues. The scheduler at the reduced configuration (`make pnr
PNR_UNITS=imd_sched_small`, 53,345 cells and twelve fakeregfile_128x64
macros after synthesis) was at -47.6 ps of setup slack after clock-tree
synthesis and +1.8 ps after global routing on its first attempt (the two
corners folded), and at -40.8 ps and -10.2 ps at WC on its second, with a
repair margin of 40 ps. Both were stopped in detailed routing, the second
after its first pass left 14,828 violations at 17.8 GB. The rule memory at
the reduced configuration (`imd_rulemem_small`, 22,397 cells and 16
fakeram7_256x256 macros) failed in clock-tree synthesis on both attempts,
at best -339.3 ps of setup and -452.6 ps of hold slack, with a denser
floorplan and the clock pin in the middle of an edge on the second. Both
misses have one cause: the port delays of `syn/pnr/constraint.sdc` count
from the ideal clock edge and assume about 100 ps of clock insertion delay,
while the clock trees of these units reached 421 ps (scheduler) and 724 to
882 ps (rule memory). A flop-to-output path loses that delay from its
budget, and every input needs hold delay of about the tree delay less
100 ps, which took 7,386 hold buffers in the scheduler and ran the rule
memory into the flow's buffer limit. Modelling the insertion delay in the
constraints (for example as clock source latency) would address it and is
not built.

The lane does not fit: the reduced configuration keeps its twelve contexts,
so it synthesizes to 102,815 cells and 18 fakeregfile_32x46 macros, far past
the about 18 GB that 60,000 cells need. The completion unit at the reduced
configuration (`imd_cpl_small`) synthesized to 41,562 cells and six
fakeregfile_128x64 macros, and an earlier run was stopped in macro placement
for memory. At the reduced configuration the flow store, ingress and the
segment buffer map to about 35,000, 41,000 and 59,000 cells in the reduced
netlists of `make gls`, and `syn/pnr/imd_segbuf_small.sv` elaborates but
was not laid out. The report path and the register block were not
synthesized at that size. No layout of these units was started.

A slack that `syn/pnr/corners.tcl` wrote as -0.0 once passed the check, and
slacks are now rounded down and any minus sign fails. The open-net check was
tried on the `imd_dma` layout and on copies of it with a moved cell, a cut
wire and 1,850 single wire pieces removed, each of which it reported open.

## Known issues

| Item | Reason |
| --- | --- |
| port budgets | three units miss their committed budgets in their own runs of `make synth`, on paths straight from an input port to an output port: `imd_segbuf` -33.7 ps (17 endpoints), `imd_sched` -15.5 ps, `imd_dma` -14.1 ps (3 endpoints). `imd_ingress` missed by 8.5 ps before the generation guard and meets with +4.2 ps on this tree. The linked block, which is the judge, meets with +162.1 ps. Per-edge budgets without outward rounding, or registered ready outputs, would give those paths their share; neither is built. The block's own ports take budgets from the link that are stricter than the block's SDC. 616 port bits with timed paths inside their unit keep the default fifth of the period, each driven by a constant or unused on the other side |
| throughput with one-byte patterns | about 31 one-byte patterns match one byte in eight, which is more reports than the one report per cycle of the report path, so `matcher_throughput` stays near 7.3 reads per cycle with the report path full; the report path is sized to the AXI write bandwidth, and the test with patterns of 2 to 64 bytes meets the target |
| report share of a lone lane | a lane can be taken at most every second cycle, so a tenant whose reports all come from one lane gets at most one report every two cycles, and beside a tenant on every other lane it gets 94.8% of its weighted share (`report_unit`, `report_unit_full`), not all of it |
| performance backlogs | the performance tests hold a tenant's next segment on the blocks and piece records the design has returned, credited 8 cycles late; the 8 cycles are a margin, not a bound from the specification, and a shorter margin would show as a refusal that fails the run |
| RAM macro models | the models in `dv/macros/` hold the read data until the next read and leave it on a write, which the Liberty files do not specify |
| layout | `imd_dma` at full size passes `syn/pnr/check.sh` on this tree's RTL, and `imd_image_small` on an earlier RTL of `imd_image`. `imd_sched_small` missed on two attempts (best -10.2 ps of setup at WC after global routing, stopped in detailed routing) and `imd_rulemem_small` on two (best -339.3 ps of setup and -452.6 ps of hold after clock-tree synthesis), both because the layout SDC does not model the clock insertion delay of 421 to 882 ps (see Layout results). The lane does not fit in memory at either configuration, and the completion unit, the flow store, ingress, the segment buffer, the report path and the register block have no layout. No layout of `imd_top` as a whole exists. A reduced wrapper takes the budget of its full-size unit bit by bit, so in a port of structs whose fields move with the configuration (for example `slot_info_o`) a budget lands on another field. No maximum fanout is set, so the fanout check cannot fail, and `imd_image_small` has not been checked for open nets or limit violations |
| report weighting | a refill of the collection deficits takes effect two cycles after it starts, and the reports taken meanwhile are shared round robin, so the shares are close to the weights but not exact |
| drop cost | reports dropped for a hold, a failed ring or a tenant reset still cost the reads of their list lines |
| stale entries at the reset pulse | an entry of a stale piece chosen in the cycle of its tenant's reset pulse is voided in the take register, neither queued nor charged, and its lane drops and counts it. `lanesmoke_small` (`reset_pulse`) and `report_unit` drive a take and an offer standing in the pulse cycle, and `top_tenant_reset_offers` sweeps 40 resets across the cycles in which the tenant's reports are offered (13 of them with an offer of the tenant standing in the pulse cycle) with every record checked against the model. That test sees the offers and takes at the lanes' ports, so it shows the case happens but cannot see the voided take itself. The lane bench's own take does not refuse a held tenant's entries as the report path does, and no case dispatches a new piece during the hold after a reset |
| segment straddling a tenant reset on an open flow | a segment whose first beat is taken before a tenant reset and its last after it, on a flow that an earlier segment opened, is refused with `StNotOpen` (its record has `FlagReset`, no report written and none dropped), because the flow store meets its header after the reset has closed the flow. The interface has such a segment count as one of before the reset in every respect, so the model expects status OK with every report dropped. `top_tenant_reset_straddle_flow` fails on it and is listed in `dv/known_failures.txt`. No report is written, and the record carries `FlagReset`. A fix that checks such a header against the flows of its own generation was built and passed the flow-store bench and 23 top-level tests at the reduced configuration, but it was not taken: it grew `imd_flowctx` from 46,452 to 66,315 cells at full size, kept retired generations one sweep pass longer, needed a time window in the interface, and moved the flow store's generation by one at every reset, where it had waited for the sweep, so by reasoning (not run) 256 resets of one tenant within one sweep pass could bring back a generation that flow contexts still hold |
| issued bursts across a tenant reset | a ring burst counts as issued before a reset when the report path fires it, before its AW handshake, so a burst of reports of before the reset can raise AWVALID after the reset; the interface gives no bound on that delay in port cycles, and `top_tenant_reset` accepts such a burst only at the old ring's next position |
| records beside a held tenant | the specification gives no bound on how long a free tenant's records wait beside a tenant held on the same lanes; `top_stall_shared` checks its own bound (twice the slowest record of the same segments sent alone, plus 1,000 cycles) |
| crossbar bound | the bound of 8 x NumLanes + 3 cycles on the oldest waiting read of a lane is proved (`xbar_grant2` to `xbar_grant4`). For every waiting context the proved bound is (k + 1) x (8 x NumLanes + 7) cycles from its first offer with k older contexts waiting, at 3 and 4 lanes with three contexts a lane (`xbar_ctx3`, `xbar_ctx4`, k-induction at depth 10), looser than the (k + 1) x (8 x NumLanes + 3) argued before; the tighter form was neither proved nor refuted in 3,000 s. The proofs and the assertion `ctx_grant_wait_bounded` see a context only from its first offer, so the wait of a ready context not yet offered (behind an older one on its bank half, or past the four request slots) is not covered, runs that a lane offers out of age order are not checked, twelve contexts are checked only in the rule-memory bench (the only simulation that builds the run monitor), and the effect of the rotating priority lane on the read shares beside an adversary has not been measured separately from the isolation tests |
| seed-dependent faults | in Verilator the random initial state, `--x-assign unique` and the benches' `$urandom` share one generator, so a build with coverage draws other stimulus from the same seed. Two failures that showed only without coverage were faults of the benches: the flow-store bench expected a flow unpinned by the sweep of a drained slot to keep its chain when the slot became active again (fixed, with a directed case), and `top_counters` let a segment of the tenant it stops enter before a lane had found the damaged line (it now waits for the tenant to stop, so no test checks a segment admitted while a lane finds the damage). `top_ring_fail` and `top_ring_fail_mid` pass without coverage on this tree. A third failure, seen only in builds that draw in another order (seed 10 of `top_tenant_reset` with coverage), was a fault of the design: a ring response taken on the bus in its tenant's reset cycle after the ring had failed was counted as written, because `imd_dma` registers the response and the report path saw it after the reset. It is fixed, the assertion `failed_ring_at_reset` (checked in simulation only) and `report_unit` cover it, `top_tenant_reset` now aims a response at that cycle, and `top_tenant_reset_2` keeps the seed that showed it |
| formal | `sched_bounded` proves the start state of a dispatch and the context release only to depth 13, because PDR did not decide them in 15 minutes; report collection is bounded in entries taken, not in cycles, because a lane may present piece-end markers without limit; the scheduler proofs cut the deficit credit and lending to free inputs, so they say nothing of the deficit arithmetic |
| planted faults | 55 rows in `dv/mutants/table.tsv` (these are deliberate test bugs, planted only in copies): 46 killed, seven proved equivalent (M07, M33, M48, M69, M70 and M71 with eqy, M15 with ABC's cec), and two waived with their reasons (M34, M35). M34 and M35 are equivalent by argument, a zero update of row 0 after reset, and their tool proofs cover only some banks and configurations: PDR from reset and k-induction at the reduced configuration's real widths and on the full configuration's single-field banks, not on the record banks or the full load bank. M69, M70 and M71 bring back the faults of the retired rows M45, M49 and M52, which slang rejects and Verilator builds; their proofs read the past-the-end access with slang's index and range errors demoted in the mutated copy only. M01 is killed by the four-state crossbar bench in Icarus (`rulemem_xprop_small`), because Verilator reads the past-the-end bit as zero. Earlier proofs run with `prove.py --small` only defined `IMD_SMALL`, so a module whose `Cfg` defaults to the full configuration (the crossbars) was proved at full size there, and the reduced-configuration claims of those rows were not checked again |
| twelve contexts per lane | the requirements allow at most eight contexts per lane; the architecture keeps twelve on the eight-stage loop, because the loop model gives 13.4 reads per cycle with eight (design review R1 and F12) |

`dv/known_failures.txt` lists every test that fails today with its reason.
Those tests run in `make test` and are reported, but do not fail it.

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file lists `imd.f` (full size) and `imd_small.f` (reduced configuration) |
| `dv/model/` | C reference: image builder, naive matcher, transaction-level model; Murphi model of the flow chain |
| `dv/tb/`, `dv/top/` | top-level testbench classes and tests |
| `dv/unit/` | unit testbenches |
| `dv/macros/` | simulation models of the RAM macros |
| `dv/coverage/` | coverage judge and its exclusion file |
| `dv/formal/` | SymbiYosys proofs, their harnesses and notes |
| `dv/mutants/` | planted one-line RTL faults and their runner |
| `doc/` | `interface.rst` (ports, formats, registers, ordering), `architecture.rst`, `design_review.rst` |
| `include/imd_regs.h` | register header for software |
| `syn/` | elaboration check, per-unit and whole-block synthesis timing (`make synth`), core timing, gate-level simulation (`make gls`) and layout (`make pnr`) scripts |

## Running

The test command is

```
make lint elab test
```

which `.ci/run` runs as its first two stages (`make lint elab`, then `make
test`). `make test` runs the CI set of unit
and top-level tests, which checks every function and measures throughput,
isolation and latency once each at full size. `make test-long` runs the
long and repeated forms outside CI: the extra seeds, the 100,000-cycle
isolation runs, the further forms of the performance measurements (unequal
weights, the matches adversary, every tenant on its own image, latency beside
the adversary and beside a failed ring, short segments), the full-size
matcher bench and `top_two_images`. `dv/top/tests.rst` gives the set of every
top-level test, and the `LONG_TESTS` lines of each `.mk` fragment name the
long set. A test's time limit counts CPU seconds, with a wall-clock limit of
four times as much, so that a loaded machine does not end a run that is
still working.

`.ci/run` then runs `make coverage`, which merges the line, branch and
cover-point data of the runs of `make test` and fails below 90% of the lines
or branches of `rtl/` or on a cover point of the test plan not hit, `make
formal`, which runs the SymbiYosys proofs of `dv/formal/`, and `make
mutants`, which plants the one-line faults of `dv/mutants/table.tsv` in
copies of the tree and runs each against its fastest killing test of `make
test`. `make model` runs the Murphi model of the flow chain and of the flow
store's frame (needs the `rumur` package). `make synth` synthesizes and
times every unit and then the whole block, `make synth-budget` writes the
port budgets of the unit runs from the linked run, `make synth-core` times
the rule memory with its crossbar and one lane at the slow corner, and `make
gls` maps the units of the reduced `imd_top` to ASAP7 cells one by one, joins
them under a netlist of `imd_top`'s own logic and runs `top_single` on the
netlist in Verilator and a reset check from X in Icarus. `make pnr` places
and routes the units in `PNR_UNITS` and checks each layout. These need
OpenROAD-flow-scripts in `$FLOW_HOME`, and none of them is part of CI,
because each takes longer than CI allows (see Known issues).

`.ci/run` installs ccache from the distribution's packages and keeps its
cache in `build/ccache`, so builds share their compiled objects. It sizes its
parallelism from the cores and the available memory it finds (one job per
core, at most one per GB of available memory, at least two). Lint and elaboration run first
and alone. Then `make test` and `make mutants` run side by side to keep
every core busy: `make test` builds the top-level testbenches and starts
the longest runs first, and `make mutants` runs at a lower priority, where
each planted fault starts as soon as `make test` has written a passing
unmutated run of its test, and runs that test itself once `make test` has
ended without it. Every Verilator and compiler run waits until 2 GB of memory are
available (`.ci/memgate`), and Verilator exits before the C++ build of its
output starts. Every stage runs even after an earlier one has failed, the
run prints the start of each stage, and it fails at the end, naming every
failed stage. A missing tool fails the run. The logs of the background
stages are in `build/ci/`.

Two runs of `.ci/run` on clean clones of commit d1989af with an empty HOME
both passed, while other jobs at the lowest priority ran on the machine.
Each stage's time is the wall-clock time printed by `.ci/run`, and the
planted-fault stage runs beside `make test`.

| Stage | 8 cores (load average 18 to 22) | `taskset -c 0,1` (other jobs on cores 2 to 7) |
| --- | --- | --- |
| lint and elaboration | 101 s | 140 s |
| `make test` | 1,030 s (5,640 CPU seconds) | 2,637 s (5,062 CPU seconds) |
| `make coverage` | 4 s | 4 s |
| `make formal` | 70 s | 94 s |
| `make mutants`, from the start of `make test` | 1,167 s (1,401 CPU seconds) | 3,072 s (878 CPU seconds) |
| whole run | 21 min 11 s, 7,406 CPU seconds | 53 min 36 s, 6,304 CPU seconds |

A third run, on commit e6d0b47, on 8 cores beside other jobs, passed in 18
minutes 23 seconds (6,786 CPU seconds). A fourth run, on commit e3e55f8 with
this tree's RTL and tests, passed in 23 minutes 16 seconds (7,990 CPU
seconds) on 8 cores beside two layouts and unit synthesis at the lowest
priority: lint and elaboration 114 s, `make test` 1,208 s, `make coverage` 4
s, `make formal` 67 s and the planted faults 1,116 s beside `make test`. Its
planted-fault stage printed `55 rows, 46 killed, 7 proved equivalent, 2
waived, 0 known survivors, 0 other`. A fifth run, on commit fed5a17 with the
same RTL and tests, passed in 24 minutes 4 seconds (8,556 CPU seconds) on
the otherwise idle 8-core machine: lint and elaboration 95 s, `make test`
1,270 s, `make coverage` 4 s, `make formal` 72 s and the planted faults
1,127 s beside `make test`, with the same counts. The 2-core time was not
measured again on this tree, which adds three top-level tests of about 60
CPU seconds in all.

The 8-core run counted more CPU seconds than the 2-core one for the same
work. It shared every core with the other jobs, which were held to cores 2
to 7 during the 2-core run.
