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
row says otherwise, and every one was measured on commit 1bb350a, whose RTL
equals this tree's, except the coverage, planted-fault and 8-core CI
figures, which come from the CI run of commit 3034061 (same RTL, before the
tests of this tree's Known issues were added), and the rows of those new
tests, which were measured on this tree's RTL with those tests. Timing is at the slow corner, 2.222 ns, data pins only,
before placement. The set column names the test set of the figure (see Test
sets).

The throughput, isolation and latency rows of the whole block
(`top_throughput*`, `top_isolation_*` and `top_latency*`) run with these
settings, which `dv/top/tests.rst` gives in full:

- The tenants without traffic stay disabled, with context minimum and maximum
  0 and no floor or cap of blocks, records or pieces.
- An active tenant's weight is its read quantum, 256, or 512 for the
  odd-numbered measured tenants of the unequal runs. Its context minimum is
  96 x weight / sum of weights and its maximum 384 x weight / sum of weights,
  and its floor and cap of blocks, records and pieces are each
  960 x weight / sum of weights, with the rest in the shared pools. It sends
  on 32 flows per weight of 256 in turn, into a ring of 4,096 entries in
  stall mode, and the testbench holds its next segment until that segment
  fits in its floors.
- The patterns are 1 to 64 random bytes, built with path nodes. The tenants
  of the throughput runs and the measured tenants of the isolation runs share
  one 2,000-pattern image, while the latency runs and
  `top_isolation_reads_own` give every measured tenant its own copy of a
  300-pattern image.
- The text is random bytes without the values that are single-byte patterns.
  The reads adversary sends `a` x 63 then `c` on its own patterns `a` x k `b`
  (k from 1 to 63), and the matches adversary sends `a` on four patterns `a`.
- The isolation runs use eight tenants, the adversary among them, with
  segments of 256 to 512 bytes. The throughput and isolation runs measure
  20,000 cycles, unless the row says otherwise, after 4,000 of warm-up. The
  latency runs send 1,250 segments over seven tenants and measure the last
  90%, and the adversary is an eighth tenant with a backlog.
- Host memory is always ready, with B 1 to 4 cycles after the last W beat and
  R 2 to 10 cycles after AR, and the completion stream is always ready.

| Figure | Target | Measured | Make target | Set |
| --- | --- | --- | --- | --- |
| node reads per cycle, rule-memory bench, uniform random lines, 192 contexts busy | 14 | 14.74 and 14.73 in its two phases | `make test-rulemem_full` | CI |
| node reads per cycle, 16 lanes, random text, 2,000 patterns of 2 to 64 bytes | 14 | 14.64 | `make test-matcher_throughput_min2` | long |
| the same with 2,000 patterns of 1 to 64 bytes | 14 | 7.25 (Known issues) | `make test-matcher_throughput` | long |
| node reads per cycle, whole block, 16 tenants on one 2,000-pattern image, segments of 256 to 1,500 bytes, random text without the byte values of the one-byte patterns | 14 | 14.40 (12.81 bytes per cycle) | `make test-top_throughput` | CI |
| the same on unfiltered random text, 16 tenants at context minimum 6 and maximum 24, four flows each | 14 | 7.86 (0.985 reports per cycle, Known issues) | `make test-top_throughput_random` | long |
| the same with segments of 64 to 256 bytes | 14 | 14.51 (15.10 bytes per cycle) | `make test-top_throughput_short` | long |
| lowest share of weighted node reads beside a reads adversary, 20,000 cycles | 90% | 98.4% | `make test-top_isolation_reads` | CI |
| the same with unequal weights | 90% | 99.2% | `make test-top_isolation_reads_unequal` | long |
| the same over 100,000 cycles, equal and unequal weights | 90% | 99.5% and 99.6% | `make test-top_isolation_reads_long`, `make test-top_isolation_reads_unequal_long` | long |
| the same with every tenant on its own 300-pattern image | 90% | 94.4% | `make test-top_isolation_reads_own` | long |
| the same beside a matches adversary, equal and unequal weights | 90% | 110.6% and 106.2% | `make test-top_isolation_matches`, `make test-top_isolation_matches_unequal` | long |
| the same beside an adversary whose pieces read about 10,000 lines each, equal and unequal weights | 90% | 57.1% and 59.8% (Known issues) | `make test-top_isolation_long_pieces`, `make test-top_isolation_long_pieces_unequal` | CI, long |
| 99th percentile completion after the last beat, 1,500-byte segments, 70% load | 8,000 cycles | 5,024 | `make test-top_latency` | CI |
| the same beside the reads adversary | 8,000 cycles | 6,027 | `make test-top_latency_adversary` | long |
| the same beside a tenant whose ring has failed and whose text matches on every byte | 8,000 cycles | 5,768 | `make test-top_latency_ring_fail` | long |
| reports dropped by a failed and a disabled ring | exact counts | 5.58 drops per cycle, every count exact | `make test-top_ring_fail` | CI |
| read shares of the scheduler alone, four phases of weights | 90% | at least 91.8% | `make test-sched_share` | CI |
| ingress rate, segments of 64 bytes and more | 16 bytes per cycle | 16.0 (15.96 for 1,500 bytes) | `make test-ingress_full` | CI |
| flow-store rate | one segment per 4 cycles | 3.99 cycles per segment | `make test-flowctx_rate` | CI |
| stream rate, whole block, TVALID high, segments of 64 bytes and one-beat segments, reduced and full size | one segment per 4 cycles | 7.79 and 7.80 cycles per 64-byte segment, 7.44 and 7.47 per one-beat segment (Known issues) | `make test-top_stream_rate`, `make test-top_stream_rate_full` | CI |
| reports collected from one busy lane and from two | one per cycle from two lanes | 0.500 and 1.000 per cycle | `make test-report_unit_full` | CI |
| reports collected per tenant, phases of weights and rates | 90% of the weighted share | at least 94.8% | `make test-report_unit`, `make test-report_unit_full` | CI |
| reports collected per tenant, whole block, three tenants of quanta 32, 16 and 8 on every lane | 90% of the weighted share | 76.0% (Known issues) | `make test-top_report_share_lanes` | CI |
| wait of a lane's oldest read, 4 and 16 lanes, against 8 x NumLanes + 3 | 35 and 131 cycles | 24 and 120 cycles | `make test-rulemem_starve`, `make test-rulemem_starve_full` | CI |
| image of 2,000 random patterns of 1 to 64 bytes | 200 KiB (3,200 lines) | 194,624 bytes (3,041 lines) | `make test-image_budget` | CI |
| node reads of one byte (`c` after 64 bytes of `a`) | at most 64 before the output | 64 | `make test-top_byte_reads` | CI |
| line and branch coverage of `rtl/` over `make test`, cover points of the test plan | 90% | 98.5% and 97.8%, every cover point hit | `make coverage` | CI |
| planted faults (deliberate test bugs) | killed, proved equivalent or at most two waived | 55 rows, 46 killed, 7 equivalent, 2 waived | `make mutants` | CI |
| long set | pass | on commit 1bb350a, 24 of its 25 tests pass and `matcher_throughput` fails (Known issues), 14 minutes on six cores. The set was not run whole on this tree, whose testbench adds `top_isolation_long_pieces_unequal` and `top_throughput_random` (both fail, Known issues) | `make test-long` | |
| CI run on eight cores | 30 minutes (aim) | 21 minutes 39 seconds (1,299 s) | `.ci/run` | |
| CI run on two cores (`taskset -c 0,1`) | 100 minutes | 69 minutes 7 seconds (4,147 s), on commit 1bb350a with one test fewer, beside a layout and `make test-long` on the other six cores | `.ci/run` | |
| worst setup slack, whole block, unit netlists linked | 0 | +192.6 ps, no failing endpoint | `make synth` | |
| worst path between units | 0 | +192.6 ps, tenant reset output of the image unit to the credit registers of the report path | `make synth` | |
| worst setup slack of a unit against its port budgets | 0 | +4.2 ps (`imd_ingress`), no unit below zero | `make synth` | |
| worst setup slack, rule memory with crossbar and one lane | 0 | +270.6 ps | `make synth-core` | |

Seven paths run from an input port straight to an output port of a unit
without a register, all in `imd_ingress` and `imd_cpl`. The unit runs of
`make synth` time them against the port budgets in `syn/synth/budget/`:

| Unit | Output | Input | Slack |
| --- | --- | --- | --- |
| `imd_ingress` | `hdr_valid_o` | `ref_ready_i` | +4.2 ps |
| `imd_cpl` | `m_cpl_req_o` (16 bits) | `tenant_rgen_i` | +51.2 ps |
| `imd_ingress` | `alloc_take_o` | `tenant_cfg_i` | +166.2 ps |
| `imd_ingress` | `s_seg_rsp_o` | `bridge_ask_next_i` | +215.4 ps |
| `imd_ingress` | `alloc_take_o` | `tenant_stop_i` | +429.5 ps |
| `imd_ingress` | `alloc_take_o` | `global_cfg_i` | +498.8 ps |
| `imd_ingress` | `alloc_take_o` | `alloc_valid_i` | +762.0 ps |

Every other port of a unit is driven from a register or reaches only
registers. Each unit port bit but the clock and the reset is budgeted at its
latest arrival in the linked run plus half the worst slack through it
(`make synth-budget`, files in `syn/synth/budget/`), and the run fails if
any bit is left without a budget. Each file names the checksum of the RTL it
was measured on, and `make pnr` refuses a unit whose budgets come from other
RTL. A unit that meets the budgets of its own tree in its own run and layout
then also meets in the block, and the linked run stays the judge. The
rule, the methods of synthesis and gate-level
simulation and the figures of each unit are in `doc/implementation.rst`.
The stages of CI are in `doc/ci.rst`, and the measurement of each
performance figure is in `dv/top/tests.rst`.

## Known issues

| Issue | Reason |
| --- | --- |
| twelve contexts per lane (deviation) | the requirements allow at most eight, but the loop model gives 13.4 reads per cycle with eight in the eight-stage loop against the target of 14, and with twelve the block measures 14.40 (design review R1 and F12) |
| `matcher_throughput` at 7.25 reads per cycle | about 31 one-byte patterns match one byte in eight, more reports than the report path takes at one per cycle, which is sized to the AXI write bandwidth |
| throughput on random text, 7.86 reads per cycle | the whole block reaches the target of 14 only on text without the byte values of its one-byte patterns (`top_throughput`). On unfiltered random text (`top_throughput_random`) the 36 one-byte patterns of its 2,000-pattern image match about one byte in seven, the report path runs full at one report per cycle, the AXI write bandwidth of one 16-byte entry per cycle, and the contexts wait on it |
| stream rate | `top_stream_rate` and `top_stream_rate_full` fail: ingress offers a segment's header only after the flow store has taken the last piece of the segment before, and the flow store takes a piece only once that segment's stamp is pushed in the frame after its header, so a segment of one piece takes two four-cycle frames |
| segment length past 16,383 bytes | `top_long_member` fails: ingress counts a segment's length in 14 bits and saturates it at 16,383, so a refused segment of more gives a record length of 16,383 and moves its flow's offset by 16,383, and the reports of the flow's later segments come early by the difference |
| report and drop counts past 65,535 | `top_count_exact` and `top_count_exact_trunc` fail: the counts of a piece end, of the completion unit's record word and of the record are 16 bits, so a segment of 73,728 dropped reports gives 8,192 in its record and in `RegCntDropped` |
| report shares when tenants share lanes | `top_report_share_lanes` fails at 76.0%: each lane offers the report of a round robin over its contexts, blind to the tenants' collection deficits, so with every lane holding contexts of several tenants the collected shares follow the offers and not the quanta |
| read isolation beside long pieces | `top_isolation_long_pieces` and its unequal form fail at 57.1% and 59.8%: the deficits decide only which piece is dispatched, and a dispatched context reads until its piece ends, so an adversary whose pieces take about 10,000 reads is bounded only by its context maximum. The adversary's segments of 293 bytes or more also make over 65,535 reports, so these tests meet the 16-bit record counts too |
| layouts | only `imd_dma` has a layout of this tree's RTL that passes `syn/pnr/check.sh`, `imd_report_small` misses hold at BC by 16.2 ps with six slew violations on its first attempt, `imd_rulemem_small` stops in global routing with 22 overflows (`doc/layout.rst`), and `imd_top` is far past what the flow can route here as a whole |
| gate-level simulation | `make gls` was not run on this tree's RTL, so no gate-level result is given |
| ready path through the ingress | `hdr_valid_o` of `imd_ingress` follows `ref_ready_i` of the segment buffer in the same cycle, with +4.2 ps in the unit run, and placed wires can take that margin |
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
| segments across a tenant reset in the model | the model places a segment's header by the idle-path rule of the interface and accepts either outcome when other segments were in flight, and it does not model the flow store's hold of a reset after 255 resets within one sweep pass |
| write responses before WLAST | the DMA keeps the length of each write burst in a queue whose room it asserts rather than checks, so a slave that answered B before the last W beat, which AXI4 forbids, would lose the framing of W |
| lane at four contexts | the layout wrapper `imd_lane_small` indexes four-entry arrays with the four-bit context number, which Verilator reports as 62 width warnings that `make lint` does not see, because it lints only the shipped builds |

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
the reduced configuration through its wrapper in `syn/pnr/`. The reduced
lane (`imd_lane_small`) has four contexts instead of twelve, with the
node-read loop, the 256-bit rank, the chained compare and the output walker
at full width.

The port delays of a layout count from the clock as the unit's neighbours
see it. The block's clock tree balances its units, so a neighbour's flops
receive the clock at about the insertion delay of this unit's own flops.
After clock-tree synthesis, `syn/pnr/cts_ports.tcl` moves every port delay
onto the clock pin of the flop at the median insertion delay of the slow
corner, so a port is charged for the skew of the unit's tree about that
flop and not for the tree itself. In `imd_dma` that flop's clock arrives
after 155.7 ps at WC and 72.4 ps at BC. A maximum fanout of 32 is set, so
that the fanout check of `syn/pnr/check.sh` can fail. The method, the
floorplans and the units without a layout are in `doc/layout.rst`.

| Unit | Size | Cells | Setup slack WC / BC | Hold slack WC / BC | Router DRC | Make target |
| --- | --- | --- | --- | --- | --- | --- |
| `imd_dma` | full | 5,198 | +215.0 / +291.5 ps | +5.2 / +10.1 ps | 0 | `make pnr PNR_UNITS=imd_dma` |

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
