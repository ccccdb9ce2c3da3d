# Imaichi-DPI

Imaichi-DPI is a multi-tenant, exact multi-pattern scan engine for a 200 Gb/s
data-processing unit, written in SystemVerilog. One instance serves one
50 Gb/s port pair: 64 tenants, 16,384 flows, 16 Aho-Corasick matcher lanes of
twelve contexts each, 512 KiB of rule memory and 16 payload bytes per cycle at
a 450 MHz target clock. Every match is reported at its exact flow offset into
the tenant's ring in host memory, and every segment leaves as a completion
record.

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
- Rule memory of 16 banks in 32 halves with the two-iteration crossbar and
  the region check on every read.
- Report path with collection from the lanes weighted by tenant (a deficit
  in reports), per-tenant queues and ring bursts of up to 16 entries,
  issued once a tenant has a full quantum queued or its oldest entry has
  waited 32 cycles. Reports of a tenant whose ring has failed or is
  disabled are dropped and counted in the lanes, and reports already queued
  or in a failed burst are counted per record in bulk, so no drop costs a
  message on the piece-end channel.
- AXI4 DMA, completion unit, and the APB register block with 21 per-tenant
  64-bit counters in RAM and the interrupt causes.

## Measured results

Every figure comes from the make target in its row. Timing is at the slow
corner, 2.222 ns, data pins only, before placement.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| node reads per cycle, uniform random lines, 192 contexts busy | 14 | 15.30 | `make test-rulemem_full` |
| node reads per cycle, 16 lanes on random text, 2,000 patterns of 2 to 64 bytes with path nodes | 14 | 15.27 (0.008 reports per cycle) | `make test-matcher_throughput_min2` |
| the same with 2,000 patterns of 1 to 64 bytes | 14 | 7.24, bound by the report path at 0.99 reports per cycle | `make test-matcher_throughput` |
| node reads per cycle, whole block, 16 tenants on one 2,000-pattern image of 1 to 64 bytes by attach, segments of 256 to 1,500 bytes | 14 | 15.03 (13.44 bytes per cycle) | `make test-top_throughput` |
| the same with segments of 64 to 256 bytes | 14 | 15.14 (15.04 bytes per cycle) | `make test-top_throughput_short` |
| lowest share of weighted node reads beside a reads adversary, equal and unequal weights, 20,000 cycles, by the design's read counters | 90% | 97.4% and 96.9% (97.6% and 97.1% by the granted reads), at 15.0 reads per cycle | `make test-top_isolation_reads`, `test-top_isolation_reads_unequal` |
| the same over 100,000 cycles | 90% | 99.3% and 99.4% | `make test-top_isolation_reads_long`, `test-top_isolation_reads_unequal_long` |
| the same with every tenant on its own 300-pattern image | 90% | 93.5% (93.9% by the granted reads), at 11.3 reads per cycle | `make test-top_isolation_reads_own` |
| the same beside a matches adversary, equal and unequal weights | 90% | 111.4% and 105.6% | `make test-top_isolation_matches`, `test-top_isolation_matches_unequal` |
| 99th percentile completion after the last beat, 1,500-byte segments, 70% load | 8,000 cycles | 4,866, and 5,578 with the reads adversary, both at 70.0% load with 11 samples above the percentile | `make test-top_latency`, `test-top_latency_adversary` |
| the same beside a tenant whose ring has failed and whose text matches on every byte | 8,000 cycles | 5,478, with 2.30 reports per cycle of the failed tenant dropped in the lanes | `make test-top_latency_ring_fail` |
| reports dropped by a failed and a disabled ring, with the report path's one entry per cycle | exact counts | 5.85 drops per cycle, every record's count exact | `make test-top_ring_fail` |
| read shares of the scheduler alone, four phases of weights | 90% | at least 93.5% | `make test-sched_share` |
| hot-line tenant beside others, their share of their all-random rate | 90% | 101% (2 tenants), 102% to 103% (4 tenants) | `make test-rulemem_full` |
| ingress rate, segments of 64 bytes and more | 16 bytes per cycle | 16.0 (64 and 512 bytes), 15.96 (1,500 bytes) | `make test-ingress_full` |
| flow-store rate | one segment per 4 cycles | 3.99 cycles per segment | `make test-flowctx_rate` |
| reports collected per tenant beside a tenant that offers a report every cycle on most lanes, three phases of weights and rates | 90% of the weighted share | at least 99.9% (reduced) and 99.1% (full size) | `make test-report_unit`, `make test-report_unit_full` |
| ring bursts of one tenant on every lane, full load | up to 16 entries | 150 of 155 bursts carry 16 entries; 147 of 154 at full size | `make test-report_unit`, `make test-report_unit_full` |
| image of 2,000 random patterns of 1 to 64 bytes | 200 KiB (3,200 lines) | 194,624 bytes (3,041 lines) | `make test-image_budget` |
| node reads of one byte, `c` after 64 bytes of `a` on a bitmap image, and the bound of the specification | at most 64 before the output | 64 | `make test-top_byte_reads` |
| lowest share of weighted node reads beside a reads adversary, full size on the RAM macro models | 90% | 97.4% (97.6% by the granted reads), at 15.04 reads per cycle | `make test-top_isolation_reads_macros` |
| line and branch coverage of `rtl/` over the runs of `make test` | 90% | 98.4% and 97.7%, every cover point of the test plan hit | `make coverage` |
| worst setup slack, rule memory with crossbar and one lane | 0 | +359.1 ps | `make synth-core` |

The isolation runs on the shared 2,000-pattern image load the rule memory to
about 15 node reads per cycle. With every tenant on its own 300-pattern image
about a third of the bytes are root steps without a read, and the nearly
full context pool limits the other tenants at about 11 reads per cycle. The
reads adversary takes about 134% of an equal split of the reads, because each
context it holds reads about 1.6 times as often as another tenant's, while
every other tenant keeps at least 93.5% (traced in the architecture's
Scheduler section). The figures of the rows above come from one run of
`.ci/run` on a clean clone of the current tree, except the `make synth-core`
row, which was measured on an earlier RTL.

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

Every row below and the whole-block figures come from one run of `make synth`
on the current RTL (the changes since that run are in assertion and trace
code that synthesis does not read). It took about 2 hours 40 minutes with
four units at a time on a machine loaded by other builds, and the link of
2,865,474 leaf cells took about 13 minutes and 11.3 GB.

| Unit | Cells | Area (um2, with macros) | Worst slack, unit alone |
| --- | --- | --- | --- |
| `imd_sched` | 86,403 | 27,690 | +137.1 ps |
| `imd_cpl` | 35,888 | 16,137 | +454.3 ps |
| `imd_ingress` | 60,418 | 10,629 | -145.7 ps |
| `imd_report` | 147,275 | 27,273 | +67.5 ps |
| `imd_flowctx` | 46,063 | 88,495 | +655.7 ps |
| `imd_lane` (one of 16) | 106,112 | 15,284 | +204.6 ps |
| `imd_regs` with the counters | 281,616 | 42,474 | +808.3 ps |
| `imd_segbuf` | 86,702 | 36,453 | +645.2 ps |
| `imd_dma` | 2,636 | 376 | +1,159.2 ps |
| `imd_rulemem` | 305,619 | 214,807 | +693.9 ps |
| `imd_image` | 115,059 | 14,906 | +655.8 ps |
| `imd_top`, units linked | 2,865,474 | | -670.5 ps |

The unit runs constrain each port to a fifth of the period outside the
unit, so the one failing path of `imd_ingress` alone (`bridge_ask_i` to
`bridge_grant_o`, 34 cells) is judged against 60% of the period. Linked, the
paths from the flow store through the ingress piece admission back into the
flow store miss by 25.8 ps at the flow store's RAM write data. The whole
block fails at 4,707 endpoints in 12 groups of registers,
all on paths between units:

| Path between units | Worst slack | Endpoints |
| --- | --- | --- |
| output walker of one lane, report collection (`imd_report_take`), output walkers of every lane | -670.5 ps | 3,072 report counts, 432 phases, 768 list indices, 192 marker flags |
| output walker, report collection registers (take, charge, mask, refill) | -665.6 ps | 154 |
| lane context, crossbar accept and lane-done registers of the rule memory | -228.2 ps | 80 |
| flow store, ingress piece admission, flow store RAM write data | -25.8 ps | 9 |

The report collection loop is the main fault: a lane's offer, the choice
among the 16 lanes and the take back to every lane's output walker are one
combinational path through two units. No RTL fix has been made yet (see
Known issues).

## Layout results

`make pnr` places and routes the block unit by unit with the stock OpenROAD
flow on ASAP7 (`syn/pnr/config.mk`, `syn/pnr/constraint.sdc`), because the
whole block is far past what the flow can route on these machines. The RAM
wrappers over 4,096 bits become fakeram and fakeregfile macros with a 2 um
halo, as in `make synth`. A unit that is too large at full size is built at
the reduced configuration (`ImdCfgSmall`) through a wrapper in `syn/pnr/`
that sets its `Cfg` parameter. Every port has a maximum delay of a fifth of
the period (444 ps) on both sides, a minimum input delay of 100 ps and a
minimum output delay of -20 ps, and the reset is timed like any other input.
The 100 ps stand for the insertion delay and clock-to-output of a
neighbouring unit's flop. A first run of `imd_dma` with inputs changing at
the ideal edge (0 ps) stopped in clock-tree synthesis, because the hold
repair of every input-to-flop path reached the flow's buffer limit.

After the flow's final stage, `syn/pnr/corners.tcl` reads the extracted
parasitics again and writes the worst setup and hold slack of each corner
alone, since the flow folds both into one figure, together with the count
of signal nets left without a wire. `syn/pnr/check.sh` then fails a unit on
a missing report or line, an unrouted net, a router DRC violation, or a
negative setup or hold slack at the slow (WC) or the fast (BC) corner.

| Unit | Size | RTL commit | Cells | Setup slack WC / BC | Hold slack WC / BC | Router DRC | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `imd_dma` | full | 9874671 | 3,925 | +1,111.6 / +1,230.2 ps | +11.5 / +36.7 ps | 0 | `make pnr PNR_UNITS=imd_dma` |

Cells are counted after routing with the clock tree, buffers and hold cells,
and without fillers and tap cells (2,636 after synthesis). Every signal net
of the row above is routed. The run took 41 minutes with 4 threads on a
loaded machine, 28 of them in detailed routing.

We did not lay out the other units. The completion unit at the reduced
configuration (`imd_cpl_small`) synthesized to 41,562 cells and six
fakeregfile_128x64 macros, and its run was stopped in macro placement when
the shared machine had about 1 GB of memory left, because its routing would
need about 12 GB and several hours beside the other jobs. At the reduced
configuration the flow store, ingress, the scheduler and the segment buffer
map to about 35,000, 41,000, 58,000 and 59,000 cells in the reduced netlists
of `make gls`, and the report path, the lanes, the rule memory, the image
unit and the register block were not synthesized at that size. No layout of
these units was started.

## Known issues

| Item | Reason |
| --- | --- |
| timing | the whole block misses 2.222 ns by 670.5 ps before placement (`make synth`, 4,707 failing endpoints, all on paths between units): the report collection loop from a lane's output walker through `imd_report_take` back to every lane (-670.5 ps), the lane contexts into the crossbar's accept registers (-228.2 ps) and the flow store through the ingress piece admission back into the flow store (-25.8 ps). Each needs a register on the crossing and a change of the handshake, which has not been made. `imd_ingress` alone misses by 145.7 ps on `bridge_ask_i` to `bridge_grant_o` under the flat port budget of the unit runs. Address nets of up to 48 macro pins are unbuffered before placement |
| throughput with one-byte patterns | about 31 one-byte patterns match one byte in eight, which is more reports than the one report per cycle of the report path, so `matcher_throughput` stays at 7.34 reads per cycle with the report path full; the report path is sized to the AXI write bandwidth, and the test with patterns of 2 to 64 bytes meets the target |
| performance backlogs | the performance tests hold a tenant's next segment on the blocks and piece records the design has returned, credited 8 cycles late; the 8 cycles are a margin, not a bound from the specification, and a shorter margin would show as a refusal that fails the run |
| RAM macro models | the models in `dv/macros/` hold the read data until the next read and leave it on a write, which the Liberty files do not specify |
| layout | only `imd_dma` has been laid out (full size, every net routed, no router DRC violation, no negative slack at either corner); the run of `imd_cpl_small` was stopped for lack of memory before placement, every other unit is still without a layout, and no layout of `imd_top` as a whole exists |
| gate-level simulation | `make gls` maps the eleven units of the reduced `imd_top` (2,319 to 84,695 cells each, under 0.9 GB and 7 minutes each) and joins them into a netlist of 600,399 cells with every unit port width checked, in about 12 minutes on a loaded machine. The Verilator build of `gls_single` and the Icarus build of `gls_reset` on that netlist were stopped after 17 and 19 minutes unfinished, at 4.2 GB and 7.4 GB, because the machine ran out of memory, so neither test has run. Both are outside CI |
| report weighting | a refill of the collection deficits takes effect two cycles after it starts, and the reports taken meanwhile are shared round robin, so the shares are close to the weights but not exact |
| stall mode | a context stops at the start of an output only; an unroll in progress finishes its list |
| drop cost | reports dropped for a hold or a failed ring still cost the reads of their list lines |
| formal | `sched_bounded` proves the start state of a dispatch and the context release only to depth 13, because PDR did not decide them in 15 minutes; report collection is bounded in entries taken, not in cycles, because a lane may present piece-end markers without limit; the scheduler proofs cut the deficit credit and lending to free inputs, so they say nothing of the deficit arithmetic |
| planted faults | 52 rows in `dv/mutants/table.tsv` (these are deliberate test bugs, planted only in copies): 44 killed, four proved equivalent (M07, M33 and M48 with eqy, M34 from reset with PDR at reduced widths), two waived with their reasons (M01, M15), and two survive without a killing test or a finished proof (M35, M60, each argued in `dv/known_failures.txt`) |
| CI time | `.ci/run` on a clean clone of the current tree with an empty HOME took 3,746 s on this 8-core machine, against the half hour it aims at: lint and elaboration 225 s, `make test` 2,815 s (the three top-level builds with coverage about 24 minutes of it, then the full-size runs of up to 443 s each), `make coverage` 6 s, `make formal` 105 s, and the planted faults, which wait beside `make test` for their unmutated results, finished their first rows at about 2,950 s and their last 595 s after the formal stage. A synthesis link and one proof ran beside it for its first half hour. Before the build changes (ccache, split C++ files compiled alone, run-once code unoptimized, planted faults beside the tests) the same run took 3,661 s on a smaller suite. The critical path is lint and elaboration, the build of `top_build_full`, the full-size runs on it and the planted faults that wait for their unmutated results |
| crossbar starvation | with three or more lanes a lane can wait for a bank half without bound: a half's pointer moves only when its first-iteration grant is accepted, and a lane accepts its oldest winning candidate, so a lane that wins a half but takes an older candidate elsewhere leaves the pointer in place and the second iteration serves the same other lane every cycle. `xbar_starve3` and `xbar_starve4` in `make formal` prove such a schedule at 3 and 4 lanes. No simulation has shown it (the `grant_wait_bounded` watchdog of `imd_xbar`, 1,922 cycles at full size, never fired), but it is a possible hang of a context; a fix needs a change of the accept or pointer rule |
| reports across a tenant reset | the reports of pieces still running when their tenant is reset are written to the ring after the reset with the sequence numbers of before it, which restart at 0, so a report can carry the sequence number of a new segment; the specification does not say how software tells them apart, and `top_tenant_reset` sends 16 segments before the reset so that the numbers do not meet |
| twelve contexts per lane | the requirements allow at most eight contexts per lane; the architecture keeps twelve, because the loop model gives 13.4 reads per cycle at eight (design review R1 and F12) |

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

which is what `.ci/run` calls first. It then runs `make coverage`, which
merges the line, branch and cover-point data that every run of `make test`
writes and fails below 90% of the lines or branches of `rtl/` or on a cover
point of the test plan not hit, `make formal`, which runs the SymbiYosys
proofs of `dv/formal/`, and `make mutants`, which plants the one-line faults
of `dv/mutants/table.tsv` in copies of the tree and runs each against its
test. `make model` runs the Murphi model of the flow chain and of the flow
store's frame (needs the `rumur` package). `make synth` synthesizes and
times every unit and then the whole block, `make synth-core` times the rule
memory with its crossbar and one lane at the slow corner, and `make gls`
maps the units of the reduced `imd_top` to ASAP7 cells one by one, joins them
under a netlist of `imd_top`'s own logic and runs `top_single` on the netlist
in Verilator and a reset check from X in Icarus. `make pnr` places and
routes the units in `PNR_UNITS` and checks each layout. All four need
OpenROAD-flow-scripts in `$FLOW_HOME`, and none of these five is part of CI,
because each takes longer than CI allows (see Known issues).

`.ci/run` installs ccache from the distribution's packages and keeps its
cache in `build/ccache`, so builds share their compiled objects. Lint and
elaboration run first and alone. Then `make test` and `make mutants` run
side by side to keep every core busy: `make test` starts the longest runs
and the builds they need first and compiles the top-level builds on three
cores each, and `make mutants` runs at a lower priority, where each planted
fault starts as soon as the unmutated run of its test has passed. Every
Verilator and compiler run waits until 2 GB of memory are available
(`.ci/memgate`), because the machine is shared, and Verilator exits before
the C++ build of its output starts. The results are judged in the order
lint and elaboration, test, coverage, formal and mutants, and the
first stage that fails ends the run. The logs of the background stages are
in `build/ci/`.
