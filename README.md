# Imaichi-DPI

Imaichi-DPI is a multi-tenant, exact multi-pattern scan engine for a 200 Gb/s
data-processing unit, written in SystemVerilog. One instance serves one
50 Gb/s port pair: 64 tenants, 16,384 flows, 16 Aho-Corasick matcher lanes of
twelve contexts each, 512 KiB of rule memory and 16 payload bytes per cycle at
a 450 MHz target clock. Every match is reported at its exact flow offset into
the tenant's ring in host memory, and every segment leaves as a completion
record.

This is version 0.9. Every feature of the requirements is built and tested
at the top level, with the deviation and failures that Known issues lists,
and release 1.0 waits for the layouts.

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

The ports, formats, registers and ordering rules are specified in
`doc/interface.rst`, and the units in `doc/architecture.rst`.

## Features

- Ingress with per-tenant admission of blocks, records and pieces (floor,
  shared pool, cap), and cutting of segments of up to 9,216 bytes into scan
  pieces with the 63-byte overlap.
- Flow context store with the per-flow chain of state hand-offs, ownership,
  flow quotas, tenant generations and image epochs.
- Hitless image update with two live images per tenant, attach of another
  tenant's image, and migration of a flow at its next segment of 64 bytes or
  more.
- Scheduler with deficit-weighted round robin charged in node reads, context
  minimums and maximums, least-loaded lane dispatch, and a hold on the node
  reads of a tenant far in debt.
- 16 lanes walking bitmap nodes and path-compressed nodes of up to 42 states,
  with match lists, dictionary-suffix links and image checks of every field.
- Rule memory of 16 banks with a two-iteration crossbar, the region check on
  every read, and a bounded wait for a lane's oldest read.
- Report path with per-tenant queues, report collection weighted by tenant
  also when tenants share lanes, stall or truncate mode per tenant, and exact
  32-bit written and dropped counts in every completion record.
- Tenant reset without waiting for the tenant's segments in flight.
- AXI4 DMA, completion records in per-tenant order, and the APB register
  block with 21 per-tenant 64-bit counters and the interrupt causes.

## Measured results

Every figure below was measured on this tree's RTL, by a run of `.ci/run`
on commit bc1b518 (`make test` runs each test named), except where a row
names another commit. Each top-level performance test and its
settings (tenants, weights, limits, text and windows) are described in
`dv/top/tests.rst`. Timing is at the slow corner, 2.222 ns.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| node reads per cycle, rule-memory bench, uniform random lines, 192 contexts busy | 14 | 14.73 | `make test-rulemem_full` |
| node reads per cycle, whole block, 16 tenants on one 2,000-pattern image, random text without the byte values of its one-byte patterns | 14 | 14.38 (12.71 bytes per cycle) | `make test-top_throughput` |
| lowest share of weighted node reads beside a reads adversary, 20,000 cycles | 90% | 94.4% | `make test-top_isolation_reads` |
| the same beside an adversary whose pieces read about 10,000 lines each | 90% | 100.4% | `make test-top_isolation_long_pieces` |
| the same beside that adversary, all tenants fed at the stream with at most three segments waiting | 90% | 99.1% | `make test-top_isolation_long_feed` |
| the same beside that adversary, fed in fixed turns with tenant 0 on every fourth | 90% | 95.9% | `make test-top_isolation_long_turns` |
| 99th percentile completion after the last beat, 1,500-byte segments, 70% load | 8,000 cycles | 5,025 | `make test-top_latency` |
| reports dropped by a failed and a disabled ring | exact counts | every count exact, 2.76 drops per cycle | `make test-top_ring_fail` |
| written and dropped counts of a segment of 73,728 reports, stall and truncate mode | exact | 73,728 dropped in the record and in `RegCntDropped` | `make test-top_count_exact`, `make test-top_count_exact_trunc` |
| record length and flow offset of members of 18,955 and 65,600 bytes | exact, 65,535 when larger | 18,955 and 65,535, next members at offsets 19,218 and 85,138 | `make test-top_long_member` |
| stream rate, TVALID high, 64-byte and one-beat segments, reduced and full size | one segment per 4 cycles | 4.00 per 64-byte segment with TREADY never low, 3.79 and 3.86 per one-beat segment | `make test-top_stream_rate`, `make test-top_stream_rate_full` |
| stream rate of a tenant whose old image drains, 64-byte segments, TVALID high | 6 cycles per segment | 4.97, reduced and full size | `make test-top_stream_drain`, `make test-top_stream_drain_full` |
| TREADY low, whole-beat segments of 64 to 1,536 bytes at full rate | the bound of the interface's cut rule | 48 cycles of 659, bound 48 (14.83 bytes per cycle) | `make test-top_stream_mixed` |
| read shares of the scheduler alone, four phases of weights | 90% | at least 95.0% | `make test-sched_share` |
| ingress rate, segments of 512 and 1,500 bytes | 16 bytes per cycle | 16.0 and 15.96 | `make test-ingress_full` |
| flow-store rate | one segment per 4 cycles | 3.99 cycles per segment | `make test-flowctx_rate` |
| reports collected per tenant, three tenants of quanta 32, 16 and 8 on every lane | 90% of the weighted share | at least 98.9% | `make test-top_report_share_lanes` |
| the same, report unit bench, shared lanes | 90% of the weighted share | at least 99.4% | `make test-report_unit` |
| wait of a lane's oldest read, 4 and 16 lanes, against 8 x NumLanes + 3 | 35 and 131 cycles | 24 and 120 cycles | `make test-rulemem_starve`, `make test-rulemem_starve_full` |
| image of 2,000 random patterns of 1 to 64 bytes | 200 KiB (3,200 lines) | 194,624 bytes (3,041 lines) | `make test-image_budget` |
| node reads of one byte (`c` after 64 bytes of `a`) | at most 64 before the output | 64 | `make test-top_byte_reads` |
| line and branch coverage of `rtl/` over `make test`, cover points of the test plan | 90% | 98.6% and 97.6%, every cover point hit | `make coverage` |
| planted faults (deliberate test bugs) | killed, proved equivalent or at most two waived | 56 rows, 47 killed, 7 proved equivalent, 2 waived | `make mutants` |
| worst setup slack, whole block, unit netlists linked | 0 | +43.4 ps, no failing endpoint (3,127,444 leaf cells) | `make synth` |
| worst setup slack of a unit against its port budgets | 0 | +10.6 ps (`imd_ingress`), every unit meets, against the budgets of commit 72ffba1 (`imd_sched` +13.4 ps); not yet timed against this tree's budgets | `make synth` |
| worst setup slack, rule memory with crossbars and one lane | 0 | +181.8 ps on commit e472e45, whose rule-memory, crossbar and lane RTL equal this tree's | `make synth-core` |
| gate-level simulation of the reduced block, `top_single` and reset from X | pass | both pass on commit e472e45, not run on this tree's RTL | `make gls` |
| port budgets | every unit port bit | 136,701 bits of 11 units | `make synth-budget` |

The synthesis figures of every unit, the paths from an input port straight
to an output port (six, all in `imd_ingress` and `imd_cpl`), the budget
rule and the gate-level checks are in `doc/implementation.rst`. The stages
of CI are in `doc/ci.rst`.

## Known issues

| Issue | Reason |
| --- | --- |
| twelve contexts per lane (deviation) | the requirements allow at most eight, but the loop model gives 13.4 reads per cycle with eight in the eight-stage loop against the target of 14 (design review R1 and F12) |
| throughput on random text | the block gives 7.90 node reads per cycle against the target of 14 with 16 tenants on uniformly random text (`make test-top_throughput_random`, long set), with 0.98 reports per cycle, and `matcher_throughput` fails the same way: random patterns of 1 to 64 bytes hold about 30 one-byte patterns that match about one byte in seven or eight, more reports than the report path takes at one per cycle, so the contexts wait on it. The target is met only on text without those byte values |
| stream of mixed lengths at full size | `top_stream_mixed_full` (long set, not run on this tree's RTL) saw TREADY low in a few more cycles than the cut rule of the interface gives, which does not bound the cycles in which the piece channel is busy |
| layouts | `imd_dma`, `imd_image`, `imd_cpl`, `imd_ingress` and `imd_lane` have layouts that pass, on their own RTL of this tree, but those of `imd_image`, `imd_ingress` and `imd_lane` with the budgets of an earlier tree, which differ from this tree's. `imd_report` was laid out twice and misses hold at BC by 3.7 ps on this tree (16.2 ps on an earlier RTL), on the write data of one report-queue macro. `imd_rulemem` reached detailed routing twice and never finished it: on this tree its first iteration left 22,728 violations at a peak of 22.4 GB of the machine's 24 GB, after global routing without overflow at +10.6 ps setup. `imd_flowctx`, `imd_sched`, `imd_regs` and `imd_segbuf` have no layout of this tree (`doc/layout.rst`). `imd_top` is far past what the flow can route here as a whole |
| long set | `make test-long` was not run on this tree's RTL |
| segments across a tenant reset | for a segment whose first beat comes before a tenant reset and whose header is taken after it, the interface does not settle the other refusals, a stop cleared by the reset, `open` with `close`, or the flow's offset and state after it, and the model and `top_tenant_reset_offers` read these cases their own way |
| report share of a lone lane | a lane can be taken at most every second cycle, so a tenant whose reports all come from one lane gets 94.8% of its weighted share beside a tenant on every other lane (`make test-report_unit`) |
| turn feed at another seed | `top_isolation_long_turns_unequal` run at seed 84, outside the make targets, gives 93.9% but ends with tenant 3's members on flow 15 refused with `StNotOpen` where the model expects them accepted. The feed opens a flow only with its first segment there, and whether that segment was refused, and so which of model and RTL is right, has not been traced |
| round wait | a round waits for a tenant that reads with more than seven quanta of credit, so a tenant that reads slower than one line per two cycles with that credit delays every round by up to two cycles per read of its quantum, and the tenants in debt wait for it while reads go unused |
| read hold | a tenant more than eight quanta in debt stops reading while another tenant is active, but keeps its contexts, so a tenant at its maximum still narrows the pool, and reads go unused while the active tenants cannot fill the lanes |
| drop cost | reports dropped for a hold, a failed ring or a tenant reset still cost the node reads of their list lines |
| issued bursts across a tenant reset | a burst counts as issued when the report path commits it, so a burst of before a reset can raise AWVALID after it, and the interface gives no bound on that delay in port cycles |
| records beside a held tenant | the specification bounds no wait of a free tenant's records beside a tenant held on the same lanes, so `top_stall_shared` checks a bound of its own |
| stale entries at the reset pulse | the voided take of an entry chosen in its tenant's reset pulse cycle is checked in `report_unit`, `lanesmoke_small` and the `report_take` proof, but at the top level only at the lanes' ports |
| crossbar bound per context | the wait bound of every waiting context is proved at 3 and 4 lanes only and counts from the context's first offer (`dv/formal/README.rst`) |
| scheduler proofs | `sched_bounded` proves the start of a dispatch and the context release to depth 13 only, and the proofs cut the deficit arithmetic to free inputs |
| planted faults M34 and M35 | waived as equivalent by argument (a zero update of row 0 after reset), because their tool proofs cover only some banks and configurations |
| seeds with and without coverage | Verilator draws the random initial state and the benches' `$urandom` from one generator, so a build with coverage runs other stimulus from the same seed |
| performance backlogs | the performance tests count the blocks and piece records that the design returns 8 cycles late, a margin of the testbench and not a bound of the specification |
| RAM macro models | the models in `dv/macros/` hold the read data until the next read and leave it on a write, which the Liberty files do not specify |
| write responses before WLAST | the DMA keeps the length of each write burst in a queue whose room it asserts rather than checks, so a slave that answered B before the last W beat, which AXI4 forbids, would lose the framing of W |
| lane at two contexts | the layout wrapper `imd_lane_small` sets two contexts, which no bench runs (`lanesmoke_ctx4` runs four), and indexes two-entry arrays with the four-bit context number, which Verilator reports as 62 width warnings that `make lint` does not see |

`dv/known_failures.txt` lists every test that fails today with its reason.
Those tests run in their set and are reported, but do not fail it.

## Building and testing

Simulation, lint and elaboration need Verilator 5, slang, Yosys with
`read_slang`, SymbiYosys with its solvers, Icarus Verilog, GNU make, gcc and
python3, and use ccache when it is installed. Synthesis, gate-level
simulation and layout need OpenROAD-flow-scripts with the ASAP7 platform in
`$FLOW_HOME`, and `make model` needs the `rumur` package.

The test command is

```
make lint elab test
```

`.ci/run` runs it as its first two stages (`make lint elab`, then `make
test`), followed by `make coverage`, `make formal` and `make mutants`
(`doc/ci.rst`).

### Test sets

`make test` runs the CI set of unit and top-level tests, which checks every
function and measures throughput, isolation and latency once each at full
size. `make test-long` runs the long set outside CI: two more seeds of
`top_random_1` and further seeds of three unit benches, the
100,000-cycle isolation runs, the further forms of the performance
measurements, the full-size matcher bench, `top_two_images`,
`top_epoch_random` and the top-level runs of path-node faults. The
`LONG_TESTS` lines of each `.mk` fragment name the long set, and
`dv/top/tests.rst` and `dv/unit/tests.rst` list every top-level and unit
test with its set. `make test-NAME`
runs one test. A test's time limit counts CPU seconds, with a wall-clock
limit of four times as much.

### Other targets

| Target | Work |
| --- | --- |
| `make coverage` | judges the line, branch and cover-point data of the runs of `make test` |
| `make formal` | runs the SymbiYosys proofs of `dv/formal/` |
| `make mutants` | plants the faults of `dv/mutants/table.tsv` in copies of the tree and runs each against its test |
| `make model` | runs the Murphi models of the flow chain and of the flow store's frame |
| `make synth` | synthesizes and times every unit, then links and times the whole block |
| `make synth-budget` | writes the port budgets of the unit runs from the linked run |
| `make synth-core` | times the rule memory with its crossbars and one lane |
| `make gls` | runs `top_single` and a reset check from X on the netlist of the reduced block |
| `make pnr PNR_UNITS=...` | lays out and checks the named units |

## Layout

`make pnr` places and routes the block unit by unit with the stock OpenROAD
flow on ASAP7, from one configuration and SDC (`syn/pnr/config.mk`,
`syn/pnr/constraint.sdc`). A unit that is too large at full size is built at
the reduced configuration through its wrapper in `syn/pnr/`. Each port delay
comes from the unit's budget file and, after clock-tree synthesis, counts
from the clock pin of the unit's flop at the median insertion delay
(`syn/pnr/cts_ports.tcl`), so a port is charged for the skew of the unit's
tree and not for the tree itself. The method, the floorplans and the units
without a layout are in `doc/layout.rst`. Every row passes
`syn/pnr/check.sh` at both corners. The rows were laid out on the RTL of
this tree's units, with the budgets of the linked run of commit 72ffba1.
This tree's budgets equal those for `imd_dma` and `imd_cpl` and differ for
`imd_image`, `imd_ingress` and `imd_lane`, whose layouts are not yet of
this tree's budgets.

| Unit | Size | Cells | Setup slack WC / BC | Hold slack WC / BC | Router DRC | Make target |
| --- | --- | --- | --- | --- | --- | --- |
| `imd_dma` | full | 6,049 | +190.2 / +272.8 ps | +32.3 / +18.9 ps | 0 | `make pnr PNR_UNITS=imd_dma` |
| `imd_image` | reduced | 24,178 | +279.1 / +391.7 ps | +15.8 / +15.1 ps | 0 | `make pnr PNR_UNITS=imd_image_small` |
| `imd_cpl` | reduced | 24,657 | +71.8 / +349.5 ps | +36.0 / +12.8 ps | 0 | `make pnr PNR_UNITS=imd_cpl_small` |
| `imd_ingress` | reduced | 44,202 | +39.4 / +299.7 ps | +22.3 / +3.8 ps | 0 | `make pnr PNR_UNITS=imd_ingress_small` |
| `imd_lane` | reduced, two contexts | 54,687 | +43.5 / +332.0 ps | +33.9 / +20.1 ps | 0 | `make pnr PNR_UNITS=imd_lane_small` |

## Repository contents

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file lists `imd.f` (full size) and `imd_small.f` (reduced configuration) |
| `dv/model/` | C reference (image builder, naive matcher, transaction-level model) and the Murphi models |
| `dv/tb/`, `dv/top/` | top-level testbench and tests |
| `dv/unit/` | unit testbenches |
| `dv/macros/` | simulation models of the RAM macros |
| `dv/coverage/`, `dv/formal/`, `dv/mutants/` | coverage judge, SymbiYosys proofs, planted faults |
| `doc/` | `interface.rst`, `architecture.rst`, `design_review.rst`, `implementation.rst`, `ci.rst`, `layout.rst` |
| `include/imd_regs.h` | register header for software |
| `syn/` | elaboration check, synthesis, core timing, gate-level simulation and layout scripts |
