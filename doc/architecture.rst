Imaichi-DPI architecture
========================

One instance scans the payload of one 50 Gb/s port pair. It runs on a single
450 MHz clock (2.222 ns) with one active-low asynchronous reset. Segments are
stored in a 64 KiB segment buffer and cut into pieces, and each piece is
scanned by one context of one of 16 matcher lanes. The lanes walk an
Aho-Corasick automaton held in 512 KiB of rule memory. Reports go to
per-tenant rings in host memory through a 128-bit AXI4 master, and each
segment then leaves as a completion record.

::

   s_seg ──► imd_ingress ──► imd_flowctx ──► imd_sched
               │  ▲                ▲             │ dispatch
               ▼  │ release        │ final state ▼
            imd_segbuf ◄─ fetch ─ imd_lane x16 (imd_outwalk inside)
                                   │  ▲      │ reports, markers
                          requests ▼  │      ▼
                              imd_rulemem   imd_report ──► imd_dma ◄── imd_image
                              (imd_xbar,        │            │  AXI4      │ load writes
                               imd_bank x16)    ▼            ▼            ▼
                                             imd_cpl ──► m_cpl      imd_rulemem
                              imd_regs (APB): configuration, commands, counters, irq

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``imd_ingress``
     - stream slave, admission of records, blocks and pieces (``imd_ingress_admit``, one per kind), write combining, cutting into pieces (``imd_ingress_cut``)
   * - ``imd_segbuf``
     - eight single-port banks interleaved by 32-byte chunk, free-block list (``imd_segbuf_freelist``), reference counts, lane fetch and release ports
   * - ``imd_flowctx``
     - flow contexts in single-port RAM, one read-modify-write pipeline, the per-flow chain, ownership, offsets, pinning, epochs and migration (header op in ``imd_flowctx_hdr``, generations and flow counts in ``imd_flowctx_gen``, pin events in ``imd_flowctx_pins``, piece stamping and bridge pieces in ``imd_flowctx_stamp``)
   * - ``imd_sched``
     - per-tenant piece queues, parked dependent pieces, context minimum and maximum, deficit-weighted round robin in node reads, least-loaded dispatch (tenant and lane trees in ``imd_sched_pick``)
   * - ``imd_lane``
     - twelve contexts, byte windows, the node-read loop, cached root and path lines, image checks, ownership, piece end
   * - ``imd_outwalk``
     - per-context match-list unrolling and report slots inside each lane
   * - ``imd_rulemem``, ``imd_xbar``, ``imd_xbar_rsp``, ``imd_bank``
     - 16 banks of two halves, the request crossbar with the region check, the response crossbar, load writes
   * - ``imd_report``
     - report collection (``imd_report_take``), per-tenant queues in one RAM, hold signals, ring credits, bursts, ring responses and queued drops (``imd_report_drop``)
   * - ``imd_dma``
     - AXI4 master for ring bursts and image reads
   * - ``imd_image``
     - image slots, load (``imd_image_load``), activate, attach, drain, slot counts, tenant stop and reset
   * - ``imd_cpl``
     - segment records in per-tenant arrival order, completion stream (head choice in ``imd_cpl_pick``, drop table in ``imd_cpl_drop``)
   * - ``imd_regs``
     - APB register block, commands, interrupt, counters (``imd_counters`` with ``imd_counter_bank``)

Every unit takes the one configuration struct ``imd_cfg_t``. Messages between
units are packed structs of ``imd_pkg`` on valid/ready handshakes, with
full-size field widths in every configuration.

What passes between units
-------------------------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Message
   * - ingress
     - flow store
     - segment header (``seg_hdr_t``), then its pieces (``piece_t``) with block lists
   * - flow store
     - scheduler
     - pieces with slot, flow offset and start state, or parked until the state arrives (``sched_piece_t``), state hand-off (``state_go_t``)
   * - flow store
     - completion unit
     - record creation (``rec_create_t``) in arrival order, final state consumed (``sdone``)
   * - scheduler
     - lane
     - dispatch (``dispatch_t``) with the region base and limit
   * - lane
     - rule memory
     - up to four read requests per cycle (``rm_req_t``), grant two cycles later, data five cycles later
   * - lane
     - segment buffer
     - 32-byte fetches and block releases
   * - lane
     - report path
     - reports and piece-end markers (``lane_rpt_t``)
   * - lane
     - flow store, scheduler, image update
     - final state (``fstate_t``), read charges and context release (``charge_t``), malformed image
   * - report path
     - DMA, completion unit
     - ring bursts, piece ends with the snapshot (``piece_end_t``), record indexes of dropped queued reports, acknowledged counts
   * - report path
     - lanes
     - hold and drop bit per tenant
   * - completion unit
     - ingress, image update
     - record release with the generation half of its segment, segment count release per slot, old-slot hold release of a migrated segment
   * - ingress
     - image update
     - alias bit per tenant, set when a tenant reset would bring back a generation still in flight
   * - register block
     - report path
     - tail write per tenant, which ends the ring hold after a tenant reset
   * - flow store
     - image update
     - pin events, segment counts per slot
   * - flow store
     - ingress
     - bridge piece record request and take, block 0 of a segment that does not migrate (``bridge_rel_t``)

Scan loop
---------

Each lane holds twelve contexts, and a piece dispatched to the lane takes its
lowest-numbered free context. A context makes at most one rule-memory read
per pass of an eight-stage loop.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - t
     - REQ
     - first request-grant-accept iteration on the lane's registered requests
   * - t+1
     - ARB
     - second iteration, grants, region check, macro address registered
   * - t+2
     - MEM
     - macro read
   * - t+3, t+4
     - RSP1, RSP2
     - response crossbar back to the lane
   * - t+5
     - RANK1
     - node decode, partial popcounts of the node bitmap and the cached root bitmap, chain-byte compare
   * - t+6
     - RANK2
     - rank sums, child address, first stop on a chain, failure handling, depth checks, output detection
   * - t+7
     - NEXT
     - next address, and the lane's choice of candidates for the next REQ

A context is never in two stages at once, so the loop needs no hazard logic
between contexts and never stalls. The root of the image is cached per
context, so a failure to the root costs no second read and a step at the
root costs no read.

The lane chooses its candidates one cycle ahead of REQ and registers them,
and the crossbar starts from that register. The choice and the first
iteration do not fit in one 2.222 ns cycle together, because the path runs
from the context state through the choice to the crossbar's accept and
lane-done registers. Each cycle the lane picks up to four contexts, oldest
first and at most one per bank half, from those that are ready and the one
in NEXT. A pass whose result is a read offers that read from NEXT, which
keeps the loop at eight stages. The rule memory sees an offer, its grant
two cycles later and its data five cycles later at its ports.

The request register makes some reads wait one cycle longer.

- A denied context is offered again in the REQ three cycles after its last
  one, because its grant reaches the lane at the end of ARB and the next
  choice is registered.
- A pass that moves into the next 32-byte chunk does not offer from NEXT,
  because the window only knows that the chunk of the context's current
  byte is present. Such a context, and one that gets a read from the output
  walker or from a dispatch, is offered one cycle after it becomes ready.

The rule-memory bench models the lane with this loop (a granted context
offered again eight cycles later, a denied one three cycles later). On
uniform random lines with 192 contexts it gives 14.74 and 14.73 node reads
per cycle in its two phases (``make test-rulemem_full``, on a tree whose
rule-memory RTL equals this one).

A context on a path-compressed node keeps the path line in a per-lane cache
of one line per context, written in RANK1 of the pass that read it and read
in RSP2. Its passes along the chain make no read and take the RANK1 slot of
a cycle whose offers won no grant, as root steps do. A context that has
waited three cycles for such a slot holds back the lane's choice of
candidates for one cycle, which leaves free the RANK1 slot of the grant
those candidates would have had. Waiting contexts take the slot oldest
first, so a chain walk cannot be starved by the contexts that read. Offers
are held back at most once in four cycles.

We compare four chain bytes per pass. RANK1 selects the chain byte at each
compared position out of 42, compares it and starts one root-bitmap rank per
compared byte beside the node-bitmap rank, because a mismatch at any of them
may fail to the root or to a depth-1 node in the same pass. RANK2 then finds
the first stop and selects among those ranks. Every further byte adds a
256-bit rank unit to RANK1 and a level to the stop priority and the rank
selection in RANK2, while random text leaves most chains at their first
byte. Four bytes keep both stages within the 2.222 ns period (see Budgets)
and walk a 42-state chain in eleven passes. The window RAM returns one
32-byte chunk per read, so a pass never compares across a chunk boundary.

RANK1 also decodes the three slots of the path line. Each slot's state field
is compared against the five states the pass can stop on (s_pos to
s_pos+4), which gives for each of them its failure slot, its list slot and
its run of IDs, and RANK2 picks the one of the stop. A state without a
failure slot fails by ``fdepth1`` to the depth-1 node of its last byte or to
the root, both found on the cached root rank the pass already starts, and a
failure slot holding the root line fails to the root without a read. The
whole-line checks of the slots (undefined tag, a run past the last slot, a
slot past the chain, two slots of one kind for a state, a list or run on a
state without output) are three small compares per slot and run on every
read of the line, whatever state the context is on.

RANK2 also stops a context on a bitmap node deeper than 64, as on any other
malformed line. A goto from a node of depth 64 passes the check of exactly
one deeper, and a path node is held to the same limit by its ``depth + n``
check, so no context ever stands on a state deeper than 64. The final state
of a piece relies on that limit, because pieces overlap by 63 bytes.

A leaf is compared like any chain state, except that no byte matches it. An
output of a path state goes to the output walker as a bitmap node's does,
with the run's IDs inline and the list slot as its list. An implicit output
hands the walker the depth-1 line as its first line to read. The walker
reads it through the context's list-read path, checks that it is a bitmap
node of depth 1 with ``out`` set, and then unrolls its inline IDs and list.
It is charged as one node read and does not count towards the 256 list
lines. A child base plus a rank is formed in 14 bits, and a carry into the
14th bit is a pointer out of region, so it stops the tenant without a read.

The 16-lane matcher bench gives 14.64 node reads per cycle on random text
with 2,000 patterns of 2 to 64 bytes (``make
test-matcher_throughput_min2``). Its reads per cycle follow how many
contexts its feed keeps busy. The bench samples ``disp_ready`` before the
clock edge, so a lane that has just taken its last free context still looks
ready, and a piece offered to it would wait for a whole piece of about
7,000 cycles while other lanes run empty. The bench therefore skips a lane
whose pieces fill its twelve contexts by its own count.

Read-only probes of every lane show where the reads go on that text, with
all 192 contexts held through the window. Nearly every byte is one read of a
depth-1 node (97% of the reads), path lines take 3.8%, and no list line is
read. The bank halves are evenly loaded (0.43 to 0.48 reads per cycle each),
the output walker holds 0.04 contexts on average, and each lane issues 0.91
to 0.92 reads per cycle.

The lane is split by function into these modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``imd_lane``
     - dispatch, RSP1 and RSP2, path-line cache, malformed-image output
   * - ``imd_lane_ctx``
     - context state and its update from dispatch, pass results and the output walker, offers from NEXT
   * - ``imd_lane_issue``
     - candidate choice, request register, age order, grants and denials, passes without a read
   * - ``imd_lane_window``
     - byte windows, chunk fetches, block releases
   * - ``imd_lane_step``
     - RANK1 line selection, RANK2 image checks and next step, NEXT register
   * - ``imd_lane_rank``
     - node and root bitmap ranks
   * - ``imd_lane_path``
     - chained compare, slot decode and path-line checks
   * - ``imd_lane_end``
     - final states, read charges, context release
   * - ``imd_outwalk``
     - output unrolling and report slots, the depth-1 line of an implicit output

Image layout
------------

Most states of a large random rule set sit on chains. With 2,000 random
patterns of 1 to 64 bytes, the root and the depth-1 nodes are the only
states with several children, and almost every pattern is a chain from
depth 2 to a pattern end without children. A line per chain and a line per
pattern end would be about two lines per pattern, so a path node holds the
pattern end of its chain as a leaf, with up to three rule IDs inline.

A path node holds 42 states and three tagged slots. A slot names the state
it belongs to and holds its failure pointer, its list pointer or its inline
IDs, so slots go where the chain needs them and the lane finds them by
comparing the state field, never by counting. Two kinds of link need no
slot, because the lane can form them from the cached root bitmap.

- A failure to the depth-1 node of the last byte, or to the root, as the
  line's ``fdepth1`` bit chooses. With ``fdepth1`` set, a state whose last
  byte has no child at the root fails to the root. Without that rule a
  sparse set, where about a third of the bytes have no depth-1 node, mixes
  both kinds on every chain and splits its chains at the slot limit. A
  300-pattern image takes 492 lines with the rule and 1,238 without it, and
  eight images of 1,238 lines would not fit the rule memory of the
  own-image isolation and latency tests.
- An output that is exactly the output of the depth-1 node of the last
  byte, which one-byte patterns give to many states.

In the image of ``make test-image_budget`` (63,272 states) only 1,912
failures need a slot, while 5,883 states have an implicit output and would
otherwise take a slot each. The image builder also counts the other
layouts below on that set, and the test prints them.

.. list-table::
   :header-rows: 1

   * - Layout
     - Lines
   * - tagged slots, implicit failures, no leaves and no implicit outputs
     - 5,814
   * - tagged slots, leaves, implicit failures, no implicit outputs
     - 4,414
   * - tagged slots, leaves, implicit failures and outputs (chosen)
     - 3,041
   * - two chains of 17 states per line, leaves held, no slot limit
     - at least 2,684

The chosen layout is 3,041 lines (194,624 bytes) against the 3,200 of the
budget. The 2,000 patterns of 2 to 64 bytes of ``make
test-matcher_throughput_min2`` take 2,814 lines. Two chains per line could
be smaller, but a chain that does not start its line can only be reached by
a pointer that also names the half, so ``next`` and every failure target
would grow a position, and every pass would select one of two chain headers
before its compare. We kept one chain per line and the compare of four
positions out of 42. The implicit outputs carry much of the saving, and
without them the layout misses the budget by 1,214 lines.

The worst case of a byte does not grow. A failure read always goes to a
strictly shallower node, a goto into a leaf reads nothing and ``next`` ends
the transition, so one byte reads at most 64 nodes before its output, and
at most one implicit depth-1 node and 256 list lines for its output.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organisation
     - Macros
   * - rule memory
     - 16 banks x 2 halves x 256 rows x 512 bits
     - 64 fakeram7_256x256
   * - segment buffer
     - 8 banks x 256 rows x 256 bits
     - 8 fakeram7_256x256
   * - flow contexts
     - 16,384 x 96 bits
     - single-port wrapper
   * - report queues
     - NumTenants x 32 entries x 92 bits
     - 32 fakeregfile_128x64, one write and one read port
   * - piece records, segment records
     - 1,024 entries each
     - wrappers

The rule memory is read through a request crossbar with two
request-grant-accept iterations over its 32 bank halves, the first in REQ
and the second in ARB. Each half keeps a round-robin pointer over the lanes.

- In each iteration a half grants the first lane at or after its pointer
  that offers a candidate on it. The second iteration is left to the halves
  and lanes that the first did not match.
- A lane takes its oldest granted candidate.
- A half's pointer moves one past its first-iteration grantee when that lane
  takes the grant. The update is made from ARB, one offer late, to keep it
  off the REQ path.
- One lane at a time is the priority lane, and the priority passes to the
  next lane every eight cycles. In the first iteration the half of the
  priority lane's candidate 0 (its oldest) grants that lane ahead of its
  pointer, and the lane takes the grant because it is its oldest. A load
  write hold still keeps the half from granting.

The priority lane is there because the pointer rule alone has no bound with
three or more lanes. When lane A offers half 1 as its oldest candidate and
half 0 as its second, and lanes B and C offer half 0, both halves grant A in
the first iteration and A takes half 1. The pointer of half 0 stays on A,
and the second iteration gives half 0 to B in every cycle, so C waits for
ever.

The bound comes from the lane's offers and from the load writes.

- A lane makes its oldest waiting context candidate 0 in every choice in
  which the context has no open offer, except in a cycle whose offers are
  held back for a root pass. A denied context is offered again three cycles
  after its last offer, and offers are held back at most once in four
  cycles, so the context is offered at least once in every four cycles
  until granted.
- A load write holds its half for one cycle, and two holds are at least 20
  cycles apart, so two offers at most four cycles apart never both meet
  one.
- A priority period of the lane that begins after the first offer therefore
  holds at least two offers of the context. At most one of them meets a
  hold, and the other is granted.
- The period that contains the first offer can miss it. When the first offer
  falls in the last four cycles of the period and meets a hold, the next
  offer comes after the period ends. The lane's next period then begins at
  most 8 x NumLanes - 4 cycles after the first offer. A first offer outside
  the lane's periods is followed by a period within 8 x (NumLanes - 1)
  cycles. The grant comes at most seven cycles into that period.

We measure the wait from the REQ cycle of the first offer to the REQ cycle of
the offer that is granted, and the grant reaches the lane two cycles later. A
context offered as candidate 0 at least once in every four cycles is
therefore granted within 8 x NumLanes + 3 cycles of the first of those
offers: 131 cycles at 16 lanes, 35 at the four lanes of the reduced
configuration and 27 at three. The lane's oldest waiting context always
meets that condition. Waiting contexts become the oldest in turn, because
the age order is the order in which they became ready. While a lane offers
its waiting contexts oldest first from slot 0, a context with k older
waiting contexts at its first offer in any slot is granted within (k + 1) x
(8 x NumLanes + 7) cycles of that offer, at most 1,620 cycles at full size.
The step is four cycles longer than the first bound, because a context that
becomes the oldest may wait that long for its next offer as candidate 0.
``grant_wait_bounded`` and ``ctx_grant_wait_bounded`` in ``imd_xbar`` check
the two bounds for every lane and context. ``make formal`` proves the first
at 2, 3 and 4 lanes (``xbar_grant2`` to ``xbar_grant4``) and the second at 3
and 4 lanes with three contexts a lane (``xbar_ctx3``, ``xbar_ctx4``), both
by k-induction. The schedule above runs as the
directed test ``rulemem_starve`` (``rulemem_starve_full`` at 16 lanes),
whose own watchdog fails a context that waits past the bound.

The priority lane changes at most one first-iteration grant per cycle, and
only into a grant that is taken.

Flow control
------------

- The segment stream is back-pressured only by the buffer write port, the
  piece channel and the flow store, never by one tenant's allotment.
- A lane offers a context to the rule memory only when the context is ready,
  and the loop never waits on a grant.
- A lane's report port is offered every cycle and may change its offer, so a
  held tenant's report never blocks another tenant's report in the same lane.
- The report path holds a tenant early enough that reports already in lanes
  still fit in its queue.
- A context of a truncating tenant never waits for queue space or ring
  credits. It waits only for its turn on the lane's report port.

Front end
---------

- Ingress takes one beat per cycle and write-combines two beats into a
  32-byte chunk. A chunk write and a lane fetch that meet on a buffer bank
  take turns, and lanes are served round robin per bank, so a write waits at
  most one cycle and a fetch at most 2 x NumLanes - 1 cycles. The write wins
  the first meeting on a bank after reset, and an access alone on its bank
  leaves the turn as it is. Fetch data
  returns three cycles after the fetch wins its bank.
- The buffer's write port and each lane's fetch port take a request whenever
  the port's skid is empty, and their ready outputs come straight from flops,
  so no path runs from one lane through the bank arbitration into another
  lane or into ingress. A request competes for its bank in the cycle it is
  taken, and one that loses waits in the skid and competes from there while
  the port's ready is low. The skid therefore adds no cycle to a request, and
  the waits above count from the cycle a request is taken.
- A held write always wins in the next cycle, because it has just lost a
  meeting. Its data is registered for the bank when the write is taken, and
  no other write is taken until it has won, so the skid keeps only the chunk
  number. A chunk taken by the write port reaches its bank at most one cycle
  later, long before a lane can fetch it, because the segment's pieces pass
  the flow store's four-cycle frame and the scheduler's dispatch first.
- Block releases from the lanes and the count port of ingress share one
  count update per cycle, round robin, so a release waits at most NumLanes
  cycles. Ingress sets the reference counts of new blocks on that port and
  releases the block-0 reference of a segment that does not migrate.
- Each lane's release is taken into a slot of its own, and the round robin
  chooses among the slots and the count port. The count port takes its turn
  whether ingress offers a count or not, so the choice and the ready outputs
  of both kinds of port depend on registers alone, and no path runs from a
  lane's release through the header valid of ingress into the flow store. A
  chosen slot takes the lane's next release in the same cycle. The bound
  above counts from the cycle after a release is taken, and the lanes'
  releases together get at most NumLanes of every NumLanes + 1 cycles,
  because an unused turn of the count port is lost. The count port's ready
  is its turn, so a count enters the update in the cycle ingress sees it
  taken. No port of the buffer takes a transfer in the first cycle after
  reset.
- Each admission unit keeps per tenant the units held and the units it
  counts in the shared pool, and the pool as the sum of the latter. A grant,
  a return or a limits write of a tenant replaces the tenant's term with its
  units above the floor in force, the grant before the write before the
  return when they meet. The register block sends the tenant of a limits
  write in the cycle after the write, which is the first cycle with the new
  floor. A grant is judged against the pool less the tenant's own term, so
  the tenant's own floor counts at once and only the other tenants see the
  move a cycle late. The terms add 3 x 64 x 11 = 2,112 flops at full size.
- A segment's pieces leave ingress only after all its chunks are written and
  its block counts set, because a lane may release a block as soon as it has
  a piece. The header leaves at the earliest with the last count, and the
  cutter reads block 0 of the next segment ahead, so a one-block segment takes
  three cycles.
- Ingress counts each tenant's segments in flight in the two halves of the
  reset generation range, the half being the generation's top bit. A count
  goes up at the end of the cycle after the one in which a segment is numbered
  with a record, to keep the counters off the admission path, and down at the
  end of the cycle in which the completion unit reports that record gone,
  which is the cycle after its last beat is taken. A tenant holds at most
  NumRecords records, so a count is clog2(NumRecords + 1) bits wide (11 bits
  at full size, 9 at reduced size), 1,408 flops in all at full size. A
  tenant's alias bit is set when the low seven bits of its generation are all
  ones and the other half's count is not zero. It is registered from the next
  cycle's counts and generation, so it always agrees with them.
- The image unit reads the alias bit in the cycle in which it decodes a
  tenant reset and, when the bit is set, ends the command with
  ``CmdResetBusy`` and sends no pulse. The reset would take effect at the
  end of the next cycle. Segments numbered in between take the current
  half, and the half that is checked can only lose segments, so the early
  look never lets an alias through. The decision lags the record returns
  instead. A segment still counts against a reset when the last beat of its
  record is taken in either of the two cycles before the one in which the
  reset would take effect, so it counts until the second cycle after that
  beat.
- The flow store works in four-cycle frames. Each frame takes one segment
  header and one final state or one step of the background sweep, with
  forwarding between the two, so frames never overlap. The sweep closes and
  unpins contexts of retired generations, and a tenant reset waits while the
  next generation number could still be held by a context.
- Every access to the context RAM is set up in flops one cycle ahead,
  because its address and enable nets load every macro of the array. The
  header is therefore taken in the last cycle of the frame before the one
  that reads its context, and the final state is chosen among the lanes in
  the frame's first cycle and taken in its second. A lane holds its final
  state until it is taken, so the choice cannot go stale.
- The flow store counts every accepted segment on its image slot in the
  cycle of its frame's first pin event, ahead of any unpin the segment makes.
  The completion unit only releases the count at retirement. A count taken
  at record creation instead would arrive behind a closing segment's unpin,
  and a draining slot whose last flow closes would be freed under that
  segment's own pieces.
- Image update keeps two slots per tenant. A flow records the epoch of the
  image its saved state belongs to. When the tenant has activated a new image,
  the flow's next segment of 64 bytes or more migrates. The flow store then
  gives scan piece 0 the new slot and the root as its start, and moves the
  flow's pin to the new slot. The old pin stays in place as the segment's
  count on the old slot and is released by the completion unit when the record
  retires, so the old image can never be freed under the bridge piece.
- Only the flow store knows whether a segment migrates, so the flow store
  makes the bridge piece and ingress cuts only the scan and state pieces. The
  stamping stage sends the bridge piece ahead of the segment's first piece
  and holds its input for that cycle, so the piece is parked before any
  hand-off of its start state can reach the scheduler. The piece covers bytes
  0 to 62 and owns their end offsets, runs on the old slot from the saved
  state, and is parked on the record like scan piece 0 of a chain member. The
  record counts it as one more piece than ingress cut.
- The bridge piece takes its piece record from the tenant's allotment, and
  only when the segment migrates. The header op of a segment of 64 bytes or
  more whose tenant has a draining image asks ingress in its read cycle, and
  ingress registers the answer for the compute cycle (see the table below).
  The answer judges one record on the piece admission counts as they stand
  after the read cycle's own take, on a probe beside the admission port, so
  the ask needs no free port. Returns of the read cycle are not counted,
  which can refuse a record a cycle early but never grants one that is not
  free. The record is taken in the write cycle on the admission port.
  Ingress takes no beat in the read and compute cycles, so the processing
  stage makes no request in the compute and write cycles. Nothing is then
  taken from the admission between the grant and the take, and returns only
  add room, so the grant still holds at the take. Without a record the
  segment runs on the old image, and its flow tries again with its next
  segment. Each such header costs the stream two cycles, and only while its
  tenant has a draining image.
- The bridge record does not keep its segment's place in the stream.
  Ingress takes a segment's piece records at its last beat and can run
  ahead of the flow store, so later segments of the same tenant or of
  others can take the last piece records before the bridge record is asked
  for. The segment then runs on the old image as above. Holding the stream
  to keep the order would cost a draining tenant's segments more than the
  two cycles above.
- Every signal from the flow store to ingress leaves a flop, or a decode of
  flops, and so does every signal from ingress to the flow store except the
  header valid (see below). No path therefore runs from one unit through the
  other and back within a cycle. The flow store's header ready looks at the
  frame phase, the reset wait and its queue space, never at the header
  valid. The grant register adds no cycle to the frame, because the ask
  moves from the compute cycle to the read cycle, where the header op
  already holds its tenant. The store still takes one segment every four
  cycles, and the stream still loses only the two cycles above, so ingress
  keeps 16 bytes per cycle whenever no tenant has a draining image.

  .. list-table::
     :header-rows: 1

     * - Frame cycle
       - Flow store
       - Ingress
     * - header read
       - ``bridge_ask`` and ``bridge_ask_next`` from flops, ``bridge_ask_tenant`` held through the frame
       - judges one record on the probe and registers it, takes no beat
     * - compute
       - ``bridge_ask_next`` from a flop, migrates only on ``bridge_grant``
       - ``bridge_grant`` from the flop, takes no beat
     * - header write
       - ``bridge_take`` from a flop when the segment migrates
       - takes the record for the tenant held since the ask
     * - side write
       - ``hdr_ready`` from the phase and queue space
       - offers the next header

- A few paths still run from an input of ingress to one of its outputs, and
  none of them returns to the unit it came from within the cycle:

  - The hold (``bridge_ask_next``) reaches TREADY through one gate. Taking
    it from a flop of ingress would need the flow store to know one cycle
    earlier that a header asks for a bridge record.
  - The beat checks reach ``alloc_take`` from the tenant configuration, the
    stop bits and the free list's ``alloc_valid``. A block taken ahead into
    a register of ingress would be charged to no tenant while it waits, so
    the take stays in the cycle of the beat.
- Ingress takes one extra reference on block 0 of every segment of 64 bytes
  or more when it cuts the segment. A reference taken by the flow store would
  be too late, because scan piece 0 may end and release block 0 before it
  lands (for example when the tenant is stopped), and block 0 would be freed
  and reused under the bridge piece. For every other segment of 64 bytes or
  more with pieces, including one that the store refuses, the flow store
  sends block 0 back to ingress on the bridge release channel. Ingress
  releases it on the segment buffer's count port in a cycle its cutter does
  not ask for the port, because a count that waits slows the cutter on
  64-byte segments. The cutter asks at most once per block, so a release
  waits a few cycles. A segment whose flow is on
  its tenant's current epoch therefore takes no piece record and no dispatch
  for a bridge piece, only one count update. The channel has two entries in
  the flow store and four in ingress, and the header op waits while the first
  is full. Its drain depends only on the count port and the cutter's gaps,
  never on the flow store, so the wait cannot close a loop.
- The drain command marks a slot retired. The sweep clears the pin of every
  idle flow on a retired slot, so the slot is freed one sweep pass after its
  last segment retires, and the flow's next segment takes a gap on the active
  image. Epochs are compared only while a flow holds its pin, and a new image
  never takes the epoch of the tenant's other live slot, so narrow epoch
  fields cannot alias. Attach copies another slot's region and counts on the
  source slot, which cannot be freed or loaded over until every slot attached
  to it is free.
- The store's frame is modelled cycle by cycle in Murphi
  (``dv/model/murphi/frame.m``, ``make model``), with one flow, two records
  and two slots. It has the context RAM with its registered read, the header
  op and side op of each frame with the forwarding between them, the
  successor table with its bypass, pinning, activation, drain, migration with
  the old slot held by the segment, and the sweep's unpinning of idle flows on
  a retired slot. It leaves out tenant resets and generations (the
  message-level model ``chain.m`` has them), epoch numbers (a slot index
  stands for the epoch), several flows and tenants, FIFO back-pressure, the
  delay of pin events in their staging entries, piece stamping and buffer
  blocks. The ``late`` run moves the segment count to the completion unit and
  must find a slot freed under a piece.

Scheduler
---------

The scheduler keeps the pieces of each tenant as a linked list in the piece
store, with head, tail and count registers per tenant. A dependent piece is
written to the store on arrival and parked by record index. Its state
hand-off reads the parked entry in one cycle and links it to the tail in the
next, which has priority over a new piece.

The hand-off port has a skid, and ``sgo_ready_o`` comes straight from a flop,
so no path runs from the flow store through the parked lookup and back. The
port takes a hand-off whenever the skid is empty. A hand-off is taken on in
the cycle it arrives when its piece is parked and no hand-off was taken on in
the cycle before. Otherwise it waits in the skid and is taken on from there,
and the port's ready is low while it waits. The skid adds no cycle to a
hand-off, and at most one is taken on every second cycle. A hand-off can
enter the skid ahead of its piece, and it then holds the port until the piece
is parked, while the later ones wait in the flow store's queue of hand-offs.
The piece port's ready looks only at the free entries and the hand-off stage,
never at ``sp_valid_i``. No port of the scheduler takes a transfer in the
first cycle after reset.

A dispatch takes three cycles and a new one starts at most every second
cycle. The tenant is chosen in the cycle ahead of the first one, from the
eligibility of that cycle, and the choice is registered together with the
winner's head entry. A head that moves on at the same edge is taken from the
next pointer instead.

- In the first cycle the head entry is read at the registered address.
  Because of the spacing, the choice already counts the previous dispatch,
  so no limit can be overrun by a stale view.
- In the second cycle the piece, its start state and its next pointer come
  back, the head moves on and the slot base and limit are merged in. The
  piece's reset generation is compared with its tenant's current one, and a
  reset pulse of the tenant in this cycle also makes the piece stale. The
  lane is chosen in the same cycle from the lanes' busy counts and
  registered.
- In the third cycle the piece is offered to that lane. Only a dispatch can
  fill a lane, so the lane is still ready.

The dispatch register and its stale bit are kept once per lane, and every
copy loads the merged piece. One register driving the dispatch inputs of all
16 lanes missed 2.222 ns by 954.3 ps in the linked block, most of it in its
first, unbuffered stage. Synthesis merges registers with equal inputs, so
each copy also loads in one cycle of its own after reset, taken from a chain
of boot bits. Only the copy of the lane with ``disp_valid_o`` high matters.
The freed entry goes to the free list from a copy of the registered head
address as well, because the address itself drives every macro of the three
stores.

The tenant choice and the lane choice are balanced trees of compare and
select nodes, six levels for 64 tenants with a two-bit key (below the
minimum, after the round-robin pointer) and four levels for 16 lanes with the
busy count as key. The tenant tree carries each tenant's head entry with its
index, so the read address needs no multiplexer after the tree. The read
address and the writes of the piece and start stores come from registers,
because each address bit drives every macro of the three stores. A write
therefore lands one cycle after the piece is taken, one cycle before the
earliest read of its entry. The eligibility of each tenant compares its held contexts
with its limits and the registered reservation, and reads the sign of its
deficit.

Deficits are 24-bit registers per tenant. Each lane's charge is taken into a
slot of its own, and the slots are arbitrated round robin. A charge is counted
and its context released in the cycle its slot is chosen, and subtracted from
the deficit one cycle later. The lane frees its context when the charge is
taken into the slot, so the scheduler's count of free contexts lags the lanes'
and never runs ahead of them. ``charge_ready_o`` is high while the lane's slot
is empty or chosen, so it depends on registers alone, and a lane alone gives
one charge per cycle. A charge is counted at most NumLanes cycles after it is
taken into its slot. A round is detected from the eligibility inputs
and applied in the next cycle to all tenants at once, each with its own adder
and clip. The reservation is summed in eight interleaved partial sums and one
final sum, so it is two cycles old when it is used, and lending keeps two
contexts in hand for that delay.

The deficits decide which queued piece goes next, and they also pace the
contexts already dispatched. The scheduler keeps a nine-bit idle timer per
tenant, loaded by each charge it counts, and registers one debt bit per
tenant (``tenant_debt_o``). A bit is set for a tenant more than eight
quanta in debt while another tenant in credit still competes or has charged
in the last 512 cycles. The bits go to every lane, where the issue stage registers
its own copy per context from the context's tenant, so the 64-to-1 select
stays off the offer path. A context in debt hold stays ready and keeps its
age, but it is masked from the offers, and so is not counted when older
contexts block younger ones on the same bank half. The round rule is
unchanged by the hold.

A refill clips the credit of a tenant whose held contexts have charged in
the last 512 cycles at eight quanta instead of two. A tenant whose queue runs
empty while its contexts read therefore keeps the credit it could not use.
It ends no round while it has credit and competes, and a round also waits
while a reading tenant's quantum would take it past its clip. That wait is
bounded by a 17-bit count of the cycles since the last round, compared per
tenant with twice its quantum. The rounds, which each add a quantum to every
tenant, therefore come at the pace of the reads of the tenants that read, and not
of a tenant in debt that competes alone while the queues of the others are
empty. A tenant that waits at its maximum with long pieces takes a
quantum in every round without competing, and the hold keeps its reads
within eight quanta of those quanta, plus the reads not yet charged.

A tenant with long pieces therefore cannot read past its share by holding
contexts. Its contexts stay held while they wait, so it can still take up
to its maximum of the pool, and the other tenants get the reads their own
contexts can make. The hold does not fill idle cycles, so the lanes can
idle beside a tenant in hold.

``+SCHED_TRACE=N`` prints, every N cycles and per tenant, the cycles it was
backlogged (a piece queued, its contexts below its maximum) and ready (also
in credit, with a context free in the pool and a ready lane), the
dispatches to other tenants while it was ready, its dispatches in debt, and
its reads charged while its deficit was negative or while another tenant
was backlogged, the cycles its reads were held and the credit it lost at the
clip, for example ``make test-top_isolation_reads_own
VRUN_FLAGS='+verilator+rand+reset+2 +SCHED_TRACE=2000 +TRACE=2000'``.

Back end
--------

Reports and piece-end markers cross from the lanes to the report path
through a register in each direction, so no path runs from one lane through
the choice among lanes and back into a lane.

- Every cycle, a lane's output walker chooses one of its contexts, those of
  tenants with report credit first, and registers that context's next
  report or marker as the lane's offer.
  ``imd_report_take`` chooses one lane from the registered offers of all
  lanes and registers the take, together with the taken report. The lane
  sees the take one cycle later and applies it to the context of the offer
  it made a cycle before, which it keeps for that purpose. The lane's offer
  may change in every cycle, and a report is never withdrawn, because an
  offer that is not taken simply gives way to the next choice.
- The offer that a lane registers in the cycle of a take was chosen before
  the lane knew of the take, so it may repeat the report just taken. The
  take therefore never takes a lane in the cycle after taking it. In the
  cycle a take reaches the lane, the walker chooses as if the taken report
  were gone, so a lane can be taken every second cycle. Two or more lanes
  with reports or markers give one take per cycle, and a lone lane gives one
  take every two cycles. ``make test-report_unit`` and ``make
  test-report_unit_full`` measure 0.500 takes per cycle for one busy lane and
  1.000 for two, over 2,000 cycles each with bench lanes that offer whenever
  they may.
- The walker's choice among its contexts is round robin and moves past
  every context it offers, so a context whose offer is refused never hides
  another context's. An offer made in the cycle after a take does not count
  as a turn, because it cannot be taken. Without that exception two busy
  contexts would alternate in step with the take and one of them would only
  ever be offered in the cycles the lane cannot be taken.
- A context does not drop reports in a cycle its report is on offer, because
  that offer may be taken in the same cycle. The walker leaves a context
  that is to drop out of its next choice, and the context drops one cycle
  later, after the take of its last offer is known, so no report is both
  taken and dropped. A marker is offered only once every report of its
  context has been taken or dropped.
- The walker registers each context's view of the hold, the post-reset hold,
  the ring-off bit and the tenant reset, off the path from the report path
  to the lane's offer. A context of a held tenant makes no offer. In stall
  mode it waits with its report, and in truncate mode it drops the rest of
  its output. During the post-reset hold it waits in either mode. The take
  never has to refuse an entry for lack of room, because of the hold level
  below.
- An entry taken in cycle y is in the take register in cycle y+1 and counts
  in the occupancy register from cycle y+2. The held register is loaded from
  the occupancy's next value, so it too reflects the takes up to cycle y
  from cycle y+2 on. The walker registers the held bit per context, which it
  sees from cycle y+3, and chooses its offer from that register into the
  offer register, which the take sees from cycle y+4. Turned around, an
  entry taken in cycle y was offered on the takes up to cycle y-4, so four
  entries of a tenant (taken in cycles y-3 to y) can be added to an
  occupancy at the hold level. A tenant is held while more than
  RptQueueDepth - 5 entries are used (27 of 32), so at most 31 entries are
  ever used and one entry is a margin. The take does not check for room. The
  ``enq_with_room`` and ``entry_kept_until_read`` assertions of
  ``imd_report`` check that no entry is written over an unread one, and
  ``make formal`` proves them in ``report_queue`` with lanes that offer on a
  hold two cycles old.
- Markers take the tenant's enqueued count as their snapshot.
- In truncate mode the walker reads the hold again for every report. While
  the tenant is held, a truncating context counts the IDs left in its current
  list line as dropped and reads the rest of the match list only to count its
  IDs, which drops the rest of that list in the lane. Its next output is
  decided afresh at its start. The rest of the list still costs its list-line
  reads, because the count must be exact and a list line does not give the
  number of IDs after it.
- A tenant whose ring has failed or is disabled has its reports dropped in
  the lanes. The report path gives every lane a drop bit per tenant, taken
  from the same registers as the ring state of the take, and a context of
  such a tenant drops and counts its reports as a held truncating context
  does, in either mode, so the bit also releases contexts stopped by a stall
  hold. Its markers still go to the report path, so the tenant takes one turn
  of the report path and one of the completion unit per piece. The take
  refuses every entry of a tenant whose ring is off, and also waits in the
  cycle before a ring change, so no entry is taken that the lanes should
  have dropped.
- A piece is stale when its tenant has been reset since the piece was
  admitted. Ingress stamps every piece with its tenant's reset generation
  and moves the generation on in the cycle after each reset pulse. The
  scheduler compares the piece's generation with the tenant's in the cycle
  before the dispatch, adds a reset pulse of that cycle, and registers the
  result beside the dispatch (``disp_stale``). The lane adds a pulse in the
  cycle of the dispatch itself, and the walker keeps a stale bit per
  context, set at dispatch from these and set when the tenant's reset pulse
  comes while the piece runs. A pulse in any cycle up to the dispatch
  therefore makes the piece stale, as a comparison in the dispatch cycle
  would. A stale context drops and counts its reports as a context of a
  ring-off tenant does, in either mode and without ``FlagTrunc``, and its
  marker still goes to the report path, so the record can leave.
- No report of a stale piece reaches the report queue. The offers of the
  cycle of a tenant's reset pulse and of the cycle after it were chosen
  before the lanes saw the pulse, so no entry of the tenant chosen in those
  two cycles is kept. The take registers the pulse per lane, and an entry
  chosen in the pulse cycle has its take held back in the next cycle. The
  report path neither queues it nor charges it, and its lane, which sees no
  take, treats it as a refused offer and drops and counts it with the rest
  of its stale output. The take is voided rather than refused in the lane
  choice, because a path from the pulse through the choice does not meet
  2.222 ns in the linked block. The second cycle is covered by the
  post-reset hold, which starts in the cycle after the pulse in every case
  and refuses the tenant's entries while it lasts. An entry taken in the
  cycle before the pulse is still in the take register during the pulse. The
  report path does not enqueue it, and its lane, which sees the take and the
  pulse in the same cycle, counts it as dropped.
- The post-reset hold (``rebase_q``) lasts until the tenant's acknowledged
  count reaches its enqueued count at the pulse, that is until every entry
  queued before the reset has been written with an OKAY response or counted
  as dropped by the completion unit. The lanes see it in the hold bit and
  also in a bit of its own (``tenant_wait``). While that bit is set a
  truncating context waits instead of dropping, so a truncating tenant drops
  no new report because of this hold. The ring hold below is a full ring to
  the lanes, so a truncating tenant does drop its new reports as held while
  software has not written the tail.
- A ring burst is issued when stage 2 of the burst schedule fires it. Its
  ring address, its length and its queue entries are fixed then, and the
  tenant's read pointer moves past them, even though the address handshake
  on the AXI master may come later. A reset pulse kills a burst of the
  tenant in stage 2 that has not fired. The flush at the reset then covers
  exactly the entries from the read pointer to the write pointer, so an
  entry is either in an issued burst, written to the old ring position and
  resolved by its response, or walked as a drop, never both.
- A tenant reset also holds the tenant's ring (``ring_hold_q``) until
  software next writes ``RegTRingTail``, because the tail of before the
  reset can give the new ring credit over entries that software has not yet
  read. The hold masks the credit bit where the burst pick reads it, which
  keeps it off the path from the reset pulse to the credit register. The
  register block registers its tail write strobe, so a strobe in the cycle
  after the pulse comes from a write in the pulse cycle and does not end
  the hold. A held ring fills the report queue as a full ring does, and the
  tenant is then held as usual in either mode.
- A marker carries the reports the piece wrote to the queue, those it
  dropped, and whether it dropped one for a hold, which sets ``FlagTrunc``.
- Once a ring burst of a tenant fails, the later responses of its bursts
  are treated as failed too, until a tenant reset. Their reports are dropped
  and the head stays at the start of the failed burst, so no report is
  counted as written behind a head that will not move.
- The DMA registers each B response, so the report path sees a response one
  cycle after its handshake. A response seen in the cycle after a tenant's
  reset pulse was taken on the bus in the pulse cycle, before the reset took
  effect. It counts as failed when the ring had failed before the reset
  (``err_at_reset_q``), and only later responses count by their own result.
  It moves neither the new head nor the ring error.
- Reports already queued when the ring goes off or the tenant is reset, and
  the reports of failed bursts, are resolved in the completion unit's drop
  table (``imd_cpl_drop``) rather than by messages on the piece-end channel.
  The report path reads them out one per cycle and sends each record index on
  the drop port, and the completion unit adds one to that record's entry.
  The entry is cleared when the record is created, and the emission of the
  record reads and clears it in the cycle it reads the record, moving that
  many reports from written to dropped. The completion unit returns every
  counted drop to the report path, which only then advances the tenant's
  acknowledged count, so a record whose snapshot is acknowledged has every
  drop in the table. The table is a read-modify-write pipeline of two stages
  with one forwarding register, and a clear or an emission goes ahead of an
  increment in the same cycle. The cost is one transfer per such report,
  once per ring error, ring disable or tenant reset, at most RptQueueDepth
  plus the entries of eight bursts.
- The lane choice is weighted by a deficit per tenant in reports, kept in
  its own unit (``imd_report_take``), in the three tiers and with the refill
  holds of the interface's Collection section. A per-tenant credit bit is registered,
  so each lane looks up one bit of its offer's tenant, and the choice falls
  back to all asking lanes when no lane has credit. Every take is charged,
  also a fallback take, and a deficit is clipped at minus two quanta minus 4
  only. A fallback take happens while a credited lane is passed over in the
  cycle after its take, and charging it lets a tenant alone on one lane
  reach its share against a tenant on many lanes, which would otherwise take
  every other cycle for free. With equal quanta, a tenant on one lane
  against a tenant on the other 15 lanes collects 93.8% of its share of the
  reports (``make test-report_unit_full``, 4,000 cycles), where its share is
  one take every two cycles less its markers. For the same reason a lane
  passed over in the cycle after its take counts as asking when the take
  decides whether a refill starts. The charge and the refill are applied one
  cycle late, which is another reason a deficit can fall below zero.
- The queue RAM is written one cycle after the take, so the write pointer
  select ends in flops and not at the macro's address pins. A queue read
  leaves the occupancy one cycle after its issue, which keeps the burst FIFO
  out of the hold decision. Both only make the hold later to release, never
  earlier.
- The DMA keeps at most eight ring bursts and four image reads outstanding,
  and ignores any response for which it has nothing outstanding.
- Each channel through the DMA (AW, W, AR and R) has an output register and
  a skid slot behind it. The DMA's ready on that channel is the slot's empty
  flag, and on AW and AR it also needs room among the outstanding bursts and
  on W a burst length in the W length queue, both kept in flops. No ready of
  the DMA and no signal of its bus therefore depends on an input in the same
  cycle, and no port of the DMA takes a transfer in the first cycle after
  reset. The slot fills only when the output register is held, so W carries
  one beat per cycle and AW one burst per cycle while the bus takes them.
- A ring burst's length enters the W length queue when its AW reaches the
  output register, not when the report path hands it over. A burst may wait
  in the AW slot while the W beats of the burst before it leave, and its own
  beats are taken only once its AW is on the bus.
- The completion unit keeps each tenant's records as a linked list in arrival
  order, so only the head of each tenant is examined. Record creation, piece
  ends, final-state notices (``sdone``), head loads and emissions share one
  read of the record table per cycle, and creation goes first.
- Piece ends and final-state notices wait in slots of two entries before they
  compete for the table read, so their ready outputs are registered counts
  and do not follow the arbitration. Each slot adds one cycle to its
  message. A record's creation is taken at once, without a slot, and its
  pieces end much later, so the creation comes first.
- The next head to load and the next head to emit are each chosen round
  robin over the tenants one cycle ahead and held in a register until the
  table read takes them, so that search stays off the table address. A held
  head cannot move, because only its own load or emission moves it. The
  hold adds one cycle to every record's latency and costs no throughput,
  because a new head is chosen in the cycle the held one is taken.
- Each record keeps its segment's reset generation up to the output FIFO.
  In the first cycle its beat 0 is presented, the completion unit compares
  that generation with the tenant's current one from ingress and holds the
  outcome in a flop until beat 2 is taken, so the record stays stable while
  TREADY is low. On a mismatch the record leaves with ``FlagReset``, head 0
  and ``FlagRingErr`` clear. The compare is a 64-way select of eight bits
  between the FIFO and the port, within the port's budget. It is the one path
  from an input of the completion unit to an output, and it starts at the
  generation flops of ingress. It stays in the cycle of presentation,
  because the interface decides ``FlagReset`` by that cycle.
- A record of before a reset needs nothing else in the completion unit. Its
  reports that the lanes meet after the reset arrive as drops in its piece
  ends and the queued ones through the drop table. A snapshot taken before
  the reset is reached once the record's own queued reports are resolved,
  as for any record. One taken after the reset is reached only after every
  report of before the reset is resolved, because the report path keeps the
  acknowledged count it shows below the new numbering until then. Such a
  snapshot also counts the new reports queued before it, so the record can
  wait for the ring credit of after the reset (``top_reset_old_tail``).

Budgets
-------

Each budget is measured by the make target beside it, and the README gives
the figures measured on the current tree.

.. list-table::
   :header-rows: 1

   * - Item
     - Budget
     - Measured by
   * - clock, rule memory with crossbar and one lane
     - 450 MHz, 2.222 ns
     - ``make synth-core``
   * - node reads on uniform random lines, 192 contexts busy
     - at least 14 per cycle
     - ``make test-rulemem_full``
   * - node reads on random text, 16 lanes, 2,000 patterns of 2 to 64 bytes
     - at least 14 per cycle
     - ``make test-matcher_throughput_min2``
   * - node reads on 16 tenants, 2,000 patterns of 1 to 64 bytes, uniformly random text
     - at least 14 per cycle
     - ``make test-top_throughput_random``
   * - the same on random text without the byte values of the one-byte patterns
     - at least 14 per cycle
     - ``make test-top_throughput``
   * - ingress
     - 16 bytes per cycle for segments of 64 bytes and more
     - ``make test-ingress_full``
   * - flow store
     - one segment every four cycles
     - ``make test-flowctx_rate``
   * - image size
     - 2,000 random patterns of 1 to 64 bytes within 200 KiB
     - ``make test-image_budget``
   * - segment latency
     - 8,000 cycles from the last beat at the 99th percentile, 70% load
     - ``make test-top_latency``, ``make test-top_latency_adversary``
   * - isolation
     - every other tenant at least 90% of its weighted read share
     - ``make test-top_isolation_reads``, ``make test-top_isolation_long_pieces``
