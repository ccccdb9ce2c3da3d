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

Every unit is in the top level and the main path runs end to end: a segment
enters on the stream, is cut into pieces, scanned by the lanes, its reports
reach the tenant's ring in host memory, and its completion record leaves in
per-tenant order.

- Ingress with per-tenant admission of blocks, records and pieces (floor,
  shared pool, cap), refusal midway, refusal without a record, and cutting of
  segments up to 9,216 bytes into scan pieces with the 63-byte overlap and a
  state piece above 1,024 bytes.
- Flow context store with the per-flow chain (state hand-off, gaps, close and
  re-open, ownership, flow quota, offsets modulo 2^32), tenant generations
  with a background sweep.
- Scheduler with per-tenant queues, parked dependent pieces, context minimum
  and maximum with reservations, least-loaded lane dispatch. Tenants are
  served in plain round robin.
- 16 lanes of twelve contexts, bitmap nodes with the cached root, match lists
  with dictionary-suffix links and inline IDs, image checks, stall and
  truncate modes.
- Rule memory of 16 banks in 32 halves with the two-iteration crossbar and
  the region check on every read.
- Report path with per-tenant queues and ring bursts of up to 16 entries,
  issued once a tenant has a full quantum queued or its oldest entry has
  waited 32 cycles. Reports lost to a ring error, a disabled ring or a
  tenant reset are counted as dropped in their own records.
- AXI4 DMA, image load and activate with the overlap check,
  completion unit and the APB register block.

Not built yet: path-compressed nodes and their walker, attach, drain,
migration with the bridge piece, the deficit-weighted scheduler, and the
throughput, isolation and latency measurements at the top level.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| node reads per cycle, uniform random lines, 192 contexts busy | 14 | 15.30 | `make test-rulemem_full` |
| node reads per cycle, 16 lanes on random text, 2,000 patterns of 2 to 4 bytes | 14 | 15.18 | `make test-matcher_throughput` |
| hot-line tenant beside others, their share of their all-random rate | 90% | 101% (2 tenants), 102% to 103% (4 tenants) | `make test-rulemem_full` |
| ingress rate, segments of 64 bytes and more | 16 bytes per cycle | 16.0 (64 and 512 bytes), 15.96 (1,500 bytes) | `make test-ingress_small` |
| flow-store rate | one segment per 4 cycles | 3.99 cycles per segment | `make test-flowctx_rate` |
| ring bursts of one tenant on every lane, full load | up to 16 entries | 148 of 152 bursts carry 16 entries (15.8 on average); 146 of 152 at full size (15.7) | `make test-report_unit`, `make test-report_unit_full` |
| worst setup slack, rule memory with crossbar and one lane, slow corner, 2.222 ns, data pins only | 0 | +188.6 ps | `make synth-core` |
| image of 2,000 random patterns of 1 to 64 bytes | 200 KiB | 3,958 KiB (bitmap nodes only) | `make test-image_budget` |

The throughput test on random text uses 2,000 patterns of 2 to 4 bytes
shared by all 16 tenants, because a bitmap-only image of longer patterns does
not fit the rule memory. The throughput target on 2,000-pattern sets of 1 to
64 bytes, the isolation and the latency targets are not measured yet.

## Known issues

| Item | Reason |
| --- | --- |
| timing | only rule memory with one lane is synthesized and timed, before placement; the full block has not been through `make synth` or layout |
| image size | path-compressed nodes are not built, so a 2,000-pattern image of 1 to 64 bytes is about 19 times the budget (`image_budget` fails) |
| tenant order | plain round robin, not deficit-weighted in node reads |
| report collection | lanes are taken round robin, not weighted by tenant; a tenant that floods the report path is limited by its hold and by the round robin of bursts, which is not measured at the top level |
| drop messages | each report lost to a ring error, a disabled ring or a tenant reset costs one message on the piece-end channel to the completion unit, shared with every tenant's piece ends |
| stall mode | a context stops at the start of an output only; an unroll in progress finishes its list |
| buffer release | blocks of a segment refused midway return to the allotment a few cycles after the refusal, and `top_gap` expects them at once |
| planted faults | 27 of 30 killed, one proved equivalent with eqy, two waived with their reasons in `dv/mutants/table.tsv` |

`dv/known_failures.txt` lists every test that fails today with its reason.
Those tests run in `make test` and are reported, but do not fail it.

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file lists `imd.f` (full size) and `imd_small.f` (reduced configuration) |
| `dv/model/` | C reference: image builder, naive matcher, transaction-level model; Murphi model of the flow chain |
| `dv/tb/`, `dv/top/` | top-level testbench classes and tests |
| `dv/unit/` | unit testbenches |
| `dv/mutants/` | planted one-line RTL faults and their runner |
| `doc/` | `interface.rst` (ports, formats, registers, ordering), `architecture.rst`, `design_review.rst` |
| `include/imd_regs.h` | register header for software |
| `syn/` | elaboration check and core timing scripts |

## Running

The test command is

```
make lint elab test
```

which is what `.ci/run` calls, followed by `make mutants`, which plants 30
one-line faults in copies of the tree and runs each against the unit test
named in `dv/mutants/table.tsv`. `make model` runs the Murphi model of the
flow chain (needs the `rumur` package) and `make synth-core` times the rule
memory with its crossbar and one lane at the slow corner (needs
OpenROAD-flow-scripts in `$FLOW_HOME`). Neither is part of CI.
