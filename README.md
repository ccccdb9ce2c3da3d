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
  minimums and maximums, and least-loaded lane dispatch.
- 16 lanes walking bitmap nodes and path-compressed nodes of up to 42 states,
  with match lists, dictionary-suffix links and image checks of every field.
- Rule memory of 16 banks with a two-iteration crossbar, the region check on
  every read, and a bounded wait for a lane's oldest read.
- Report path with per-tenant queues, report collection weighted by tenant,
  stall or truncate mode per tenant, and exact dropped counts.
- Tenant reset without waiting for the tenant's segments in flight.
- AXI4 DMA, completion records in per-tenant order, and the APB register
  block with 21 per-tenant 64-bit counters and the interrupt causes.

## Measured results

Every figure comes from the make target in its row, at full size unless the
row says otherwise. Timing is at the slow corner, 2.222 ns, data pins only,
before placement. The set column names the test set of the figure (see Test
sets), and the last column the commit of the tree it was measured on.

| Figure | Target | Measured | Make target | Set | Commit |
| --- | --- | --- | --- | --- | --- |
| node reads per cycle, rule-memory bench, uniform random lines, 192 contexts busy | 14 | 14.74 and 14.73 in its two phases | `make test-rulemem_full` | CI | e3e55f8 |
| node reads per cycle, 16 lanes, random text, 2,000 patterns of 2 to 64 bytes | 14 | 14.64 | `make test-matcher_throughput_min2` | long | 911c87e |
| the same with 2,000 patterns of 1 to 64 bytes | 14 | 7.25 (Known issues) | `make test-matcher_throughput` | long | 911c87e |
| node reads per cycle, whole block, 16 tenants on one 2,000-pattern image, segments of 256 to 1,500 bytes | 14 | 14.36 (12.77 bytes per cycle) | `make test-top_throughput` | CI | e3e55f8 |
| the same with segments of 64 to 256 bytes | 14 | 14.53 (15.07 bytes per cycle) | `make test-top_throughput_short` | long | 911c87e |
| lowest share of weighted node reads beside a reads adversary, 20,000 cycles | 90% | 97.7% | `make test-top_isolation_reads` | CI | e3e55f8 |
| the same with unequal weights | 90% | 98.6% | `make test-top_isolation_reads_unequal` | long | 911c87e |
| the same over 100,000 cycles, equal and unequal weights | 90% | 99.1% and 99.5% | `make test-top_isolation_reads_long`, `make test-top_isolation_reads_unequal_long` | long | 911c87e |
| the same with every tenant on its own 300-pattern image | 90% | 94.3% | `make test-top_isolation_reads_own` | long | 911c87e |
| the same beside a matches adversary, equal and unequal weights | 90% | 109.2% and 105.8% | `make test-top_isolation_matches`, `make test-top_isolation_matches_unequal` | long | 911c87e |
| 99th percentile completion after the last beat, 1,500-byte segments, 70% load | 8,000 cycles | 5,029 | `make test-top_latency` | CI | e3e55f8 |
| the same beside the reads adversary | 8,000 cycles | 6,100 | `make test-top_latency_adversary` | long | 911c87e |
| the same beside a tenant whose ring has failed and whose text matches on every byte | 8,000 cycles | 5,844 | `make test-top_latency_ring_fail` | long | 911c87e |
| reports dropped by a failed and a disabled ring | exact counts | 5.62 drops per cycle, every count exact | `make test-top_ring_fail` | CI | e3e55f8 |
| read shares of the scheduler alone, four phases of weights | 90% | at least 90.5% | `make test-sched_share` | CI | e3e55f8 |
| ingress rate, segments of 64 bytes and more | 16 bytes per cycle | 16.0 (15.96 for 1,500 bytes) | `make test-ingress_full` | CI | e3e55f8 |
| flow-store rate | one segment per 4 cycles | 3.99 cycles per segment | `make test-flowctx_rate` | CI | e3e55f8 |
| reports collected per tenant, phases of weights and rates | 90% of the weighted share | at least 94.8% | `make test-report_unit`, `make test-report_unit_full` | CI | e3e55f8 |
| wait of a lane's oldest read, 4 and 16 lanes, against 8 x NumLanes + 3 | 35 and 131 cycles | 24 and 120 cycles | `make test-rulemem_starve`, `make test-rulemem_starve_full` | CI | e3e55f8 |
| image of 2,000 random patterns of 1 to 64 bytes | 200 KiB (3,200 lines) | 194,624 bytes (3,041 lines) | `make test-image_budget` | CI | e3e55f8 |
| node reads of one byte (`c` after 64 bytes of `a`) | at most 64 before the output | 64 | `make test-top_byte_reads` | CI | e3e55f8 |
| line and branch coverage of `rtl/` over `make test`, cover points of the test plan | 90% | 98.5% and 97.8%, every cover point hit | `make coverage` | CI | bb54181 |
| planted faults | killed, proved equivalent or at most two waived | 55 rows, 46 killed, 7 equivalent, 2 waived | `make mutants` | CI | bb54181 |
| CI run on 8 cores | 30 minutes (aim) | 23 minutes 46 seconds | `.ci/run` | | bb54181 |
| worst setup slack, whole block, unit netlists linked | 0 | +162.1 ps | `make synth` | | e32bb55 |
| worst setup slack of a unit against its port budgets | 0 | -33.7 ps (`imd_segbuf`), three units below zero (Known issues) | `make synth` | | e3e55f8 |
| worst setup slack, rule memory with crossbar and one lane | 0 | +359.1 ps | `make synth-core` | | 5bcb15f or earlier |
| reduced netlist, `top_single` and reset from X | pass | pass, 486,299 cells | `make gls` | | e3e55f8 |

The methods of synthesis, port budgets and gate-level simulation, with the
figures of each unit, are in `doc/implementation.rst`. The stages of CI are
in `doc/ci.rst`, and the measurement of each performance figure is in
`dv/top/tests.rst`.

## Known issues

| Issue | Reason |
| --- | --- |
| twelve contexts per lane (deviation) | the requirements allow at most eight, but the loop model gives 13.4 reads per cycle with eight in the eight-stage loop against the target of 14, and with twelve the block measures 14.36 (design review R1 and F12) |
| `matcher_throughput` at 7.25 reads per cycle | about 31 one-byte patterns match one byte in eight, more reports than the report path takes at one per cycle, which is sized to the AXI write bandwidth |
| `top_tenant_reset_straddle_flow` fails | a segment straddling a tenant reset on a flow that an earlier segment opened is refused with `StNotOpen`, because the flow store meets its header after the reset has closed the flow, where the interface counts it as of before the reset |
| unit port budgets | `imd_segbuf`, `imd_sched` and `imd_dma` miss their budgets in their own runs by up to 33.7 ps, because the budget rule leaves no margin on a path straight through a unit, while the linked block meets |
| layouts | the units missing from the Layout table have no layout that passes `syn/pnr/check.sh`, and `imd_top` is far past what the flow can route here as a whole |
| report share of a lone lane | a lane can be taken at most every second cycle, so a tenant whose reports all come from one lane gets 94.8% of its weighted share beside a tenant on every other lane |
| report weighting | a refill of the collection deficits takes effect two cycles after it starts, so report shares are close to the weights but not exact |
| drop cost | reports dropped for a hold, a failed ring or a tenant reset still cost the node reads of their list lines |
| issued bursts across a tenant reset | a burst counts as issued when the report path commits it, so a burst of before a reset can raise AWVALID after it, and the interface gives no bound on that delay in port cycles |
| records beside a held tenant | the specification bounds no wait of a free tenant's records beside a tenant held on the same lanes, so `top_stall_shared` checks a bound of its own |
| stale entries at the reset pulse | the voided take of an entry chosen in its tenant's reset pulse cycle is checked in `report_unit`, `lanesmoke_small` and the `report_take` proof, but at the top level only at the lanes' ports, and no case dispatches a new piece during the hold after a reset |
| crossbar bound per context | the wait bound of every waiting context is proved at 3 and 4 lanes only and counts from the context's first offer, so the wait of a ready context not yet offered is not covered (`dv/formal/README.rst`) |
| scheduler proofs | `sched_bounded` proves the start of a dispatch and the context release to depth 13 only, because PDR did not decide them in 15 minutes, and the proofs cut the deficit arithmetic to free inputs |
| planted faults M34 and M35 | waived as equivalent by argument (a zero update of row 0 after reset), because their tool proofs cover only some banks and configurations |
| seeds with and without coverage | Verilator draws the random initial state and the benches' `$urandom` from one generator, so a build with coverage runs other stimulus from the same seed |
| performance backlogs | the performance tests count the blocks and piece records that the design returns 8 cycles late, a margin of the testbench and not a bound of the specification |
| RAM macro models | the models in `dv/macros/` hold the read data until the next read and leave it on a write, which the Liberty files do not specify |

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
size. `make test-long` runs the long set outside CI: the extra seeds, the
100,000-cycle isolation runs, the further forms of the performance
measurements, the full-size matcher bench, `top_two_images`,
`top_epoch_random` and the top-level runs of path-node faults. The
`LONG_TESTS` lines of each `.mk` fragment name the long set, and
`dv/top/tests.rst` lists every top-level test with its set. `make test-NAME`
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
the reduced configuration through its wrapper in `syn/pnr/`. The ports of a
layout are timed against a virtual clock whose source latency is the
insertion delay expected at the unit's flops (`IMD_CLOCK_LATENCY` in
`syn/pnr/config.mk`). Both rows below were laid out before that clock was
added to the SDC. The layout method and results are in `doc/layout.rst`.

| Unit | Size | RTL commit | Cells | Setup slack WC / BC | Hold slack WC / BC | Router DRC | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `imd_dma` | full | 9b607f6 | 3,489 | +6.7 / +33.0 ps | +10.7 / +2.6 ps | 0 | `make pnr PNR_UNITS=imd_dma` |
| `imd_image` | reduced (`imd_image_small`) | 04c6b02 | 25,103 | +58.6 / +247.3 ps | +41.0 / +32.2 ps | 0 | `make pnr PNR_UNITS=imd_image_small` |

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
