Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who got only the requirements and the plan. They worked concrete cases
through it, recomputed its budgets and reported faults they could show. A
second reading of the plan against the requirements added cases S1 to S5.
The table keeps each finding with its case, severity, the fix taken and the
test or run that covers it. Where no test covers a case, the last column
says so after "Open".

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - With eight contexts per lane and the two arbitration iterations in their own stages, a denied context waits two cycles. A loop model gave 14.6 reads per cycle at six stages and 13.4 at eight, under the 14-read target. Two iterations in one stage need about 2.1 ns before crossbar wires.
     - target miss, timing
     - Twelve contexts per lane, one iteration per stage, at most eight stages, 32 bank halves
     - ``rulemem_full`` (uniform random lines), ``matcher_throughput_min2`` (random text), and at the top level ``top_throughput`` (segments of 256 to 1,500 bytes) and ``top_throughput_short`` (64 to 256 bytes). The README gives the measured figures.
   * - R2
     - Flow F has S1 (1,500 B) scanning when S2 arrives refused or zero-length. If S2 joins the chain it never yields a final state and S3 hangs. If S2 skips the chain, S1's late state crosses the gap and a match split across S2 is reported.
     - hang, spurious match
     - Every segment is a chain member. Pieceless members pass the state on, a gap restarts from the root and a late state from before a gap, close or re-open is discarded. Murphi model of the chain.
     - ``make model`` (chain run), ``flowctx_directed``, ``flowctx_random``, ``top_gap_settled``, ``top_zero_len``, ``top_reopen``
   * - R3
     - The last flow pinned to a draining slot sends a 1,500 B close segment. The slot is reported free at the close while the segment's pieces still read it. A flow that never closes keeps the slot draining for ever.
     - data corruption, update hang
     - The slot count holds pinned flows and unretired segments. Flows migrate at their next segment of 64 bytes or more through a bridge piece. A drain command retires an epoch.
     - Slot counts in ``image_small``, the migration rule in the ``make model`` slots run. Migration and drain: ``flowctx_migrate``, ``image_small``, ``top_swap``, ``top_drain``, ``top_bridge_slot``.
   * - R4
     - One tenant sends zero-length, refused or match-free segments behind a segment held by a full ring. Its records queue behind the stuck one, the shared records run out and ingress stalls every tenant.
     - isolation breach, hang
     - Records are charged per tenant with a floor and a cap. Over the cap, segments are refused without a record and counted on the next record.
     - ``ingress_small``, ``top_rec_cap``. On the report path, ``report_unit`` holds one tenant with a stuck ring and checks that the others keep writing, and ``top_stall`` runs a full ring at the top level. ``top_stall_many`` runs a full ring beside running tenants and ``top_overload`` one tenant over its caps. ``top_stall_flood`` holds one tenant on a full ring in stall mode, floods it with zero-length and match-free segments past its record cap among the other tenants' traffic, and checks that the others complete and the held tenant's refusals without a record are counted on its next records.
   * - R5
     - Tenants 1 and 2 share region R. Tenant 2 drains its slot on R and loads a new image into it while tenant 1 walks it.
     - isolation breach, data corruption
     - A load is refused when its region overlaps any slot that is not free. Sharing goes through an attach command that writes nothing.
     - ``image_small``, ``top_overlap`` (load overlaps refused), ``top_attach`` (a region shared by attach, and a load over it refused while it is live)
   * - R6
     - A corrupt image has a match-list line whose suffix link points to itself. The walker emits the same IDs for ever.
     - duplicate reports, hang
     - Depth in match-list lines, suffix links strictly shorter, continuation lines with a falling count, a cap of 256 lines per output, unroll state per context
     - ``matcher_suffixloop``, ``matcher_failloop``, ``lanesmoke_small``, ``top_loops``
   * - R7
     - S1 has three pieces. Piece 2 ends first and the acknowledgement snapshot is taken then. Piece 0 ends later with three more reports and the record leaves before they are acknowledged.
     - completion before its reports
     - The snapshot is taken at the piece end that completes the segment's piece count. A tenant's reports are written or dropped in queue order, so the acknowledged count covers a prefix of the queue, and a dropped report counts only once its drop message has reached the record.
     - ``cpl_unit`` (pieces ending out of order under slow acknowledgements, drop messages ahead of and behind piece ends), ``report_unit`` (every report written or dropped exactly once per record under write errors, a disabled ring and tenant resets), ``top_slow_b``, ``top_axi_err``
   * - R8
     - Two 1,500 B segments of one flow arrive back to back. S2's piece 0 waits for S1's last piece, so two full pieces run in series.
     - latency target miss
     - A state piece over the last 64 bytes, started from the root and dispatched first
     - The state piece is cut by ingress and checked in ``ingress_small`` and ``top_long``. ``top_latency`` measures 1,500-byte segments at the 99th percentile at 70% load (figure in the README).
   * - R9
     - A 1,500 B segment costs about 1.12 reads per payload byte, so 14 reads per cycle is about 45 Gb/s. Patterns of 1 to 64 bytes match about 11% of random bytes, more reports than one per cycle.
     - overstated capacity, report-bound test
     - Capacity restated. The throughput test states its pattern lengths and keeps the match rate under one report per cycle. The report path takes one report per cycle and issues a tenant's burst once a full quantum is queued or its oldest entry has waited 32 cycles.
     - ``report_unit`` and ``report_unit_full`` (one tenant on every lane: 146 of 151 and 147 of 151 bursts carry 16 entries, and every shorter burst is checked against the ring end, the 4 KiB boundary, the credits and the 32-cycle age). In both runs every shorter burst met the ring end, a 4 KiB boundary or low credits, so the age check found none to judge. The top-level throughput tests use text that avoids the byte values of the one-byte patterns.
   * - R10
     - One line per node with a 17-bit failure pointer per chain byte puts a 2,000-pattern image at 447 to 472 KiB.
     - capacity shortfall
     - Two-bit failure codes, explicit pointers only for the rest, leaf IDs inline, budget 200 KiB
     - ``image_budget`` (a 2,000-pattern image of 1 to 64 bytes within 3,200 lines; figure in the README)
   * - R11
     - A tenant at 70% load keeps about six contexts busy. With its maximum at the fair share, the wait for a context puts the 99th percentile near 16,000 cycles.
     - latency target miss
     - Minimum at part of the fair share, maximum about twice it, least-loaded placement
     - ``sched_reserve`` (idle tenants get their minimum behind held maximums), ``sched_random`` and ``sched_limits`` (every dispatch and lane choice compared with a cycle model of the scheduler). ``top_latency`` and ``top_latency_adversary`` set each tenant's minimum at half its share and its maximum at twice its share (figures in the README).

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - S1
     - Block 0 of a migrating segment is read by the bridge piece, but its reference count covers only the scan piece. Scan piece 0 runs at once on the new image, frees the block, and the block is reused by another tenant before the bridge piece reads it.
     - data corruption
     - Every segment of 64 bytes or more takes one extra reference on block 0 at cutting, dropped by the flow store when the segment does not migrate
     - Built: ``imd_ingress_cut`` takes the reference, ``imd_flowctx_stamp`` makes the bridge piece for a migrating segment, and the flow store gives the reference back for every other one (C1, C2). ``flowctx_migrate`` and ``flowctx_random`` check that a bridge piece comes only for a migrating segment, over block 0 on the old slot and ahead of the segment's pieces, and that block 0 of every other segment of 64 bytes or more is given back once, in order. ``top_bridge_block`` sends a 1,500-byte segment right after activation while the flow's previous segment is still scanning, beside another tenant's traffic.
   * - S2
     - One tenant reads a single hot line from many contexts of each lane. With four candidates per lane taken oldest first, its contexts fill the candidate slots and another tenant gets 2 to 3 reads per cycle against a share of 7.
     - isolation breach
     - A lane offers at most one candidate per bank half, and each half grants round robin across lanes
     - ``rulemem_full`` and ``rulemem_small`` hot-line cases, other tenants at 101% to 103% of their all-random rate. At the top level the reads adversary of the isolation runs (row S3) sends the payload with the most reads per byte on its rule set.
   * - S3
     - Context minimums at the full fair share add up to all 192 contexts, so no tenant can exceed its share and the latency target is out of reach. Lending reserved contexts instead breaks the guarantee.
     - latency target miss, isolation breach
     - Minimums are set at part of the share, only unreserved contexts are lent, up to the maximum. Tenants are then served by deficit-weighted round robin in node reads, those below their minimum first.
     - ``sched_reserve``, ``sched_limits`` (minimums above the pool and above the maximum, maximum 0, quanta 0 and 65,535, the debt limit), ``sched_share`` (read shares by weight with long pieces on one tenant, tenants leaving and coming back). At the top level the other tenants' shares beside a reads adversary are measured over 20,000 cycles (``top_isolation_reads``, ``top_isolation_reads_unequal``), over 100,000 cycles (``top_isolation_reads_long``, ``top_isolation_reads_unequal_long``) and with every tenant on its own image (``top_isolation_reads_own``); the README gives the figures and the architecture's Scheduler section the reason for the adversary's larger share on own images.
   * - S4
     - After migration the old slot's count drops to zero while the bridge piece still has to read it. The slot is freed and a load overwrites it under the bridge piece.
     - data corruption
     - A migrating segment counts on both slots until its bridge piece ends or is discarded
     - Built: the flow's pin on the old slot becomes the segment's count there and the completion unit releases it at retirement. ``make model`` slots and frame runs, ``flowctx_migrate`` and ``flowctx_random`` (every waiting or running piece is on a slot that holds a count, checked each cycle), ``image_small`` and ``image_full`` (hold releases, no slot freed with a count). The frame run's ``late`` variant found the same hazard without migration (a closing segment's count reached the slot behind its unpin), now fixed and checked by ``flowctx_directed``. ``top_bridge_slot`` attempts a load into the old region while the last pinned flow of a draining slot migrates.
   * - S5
     - A generation or epoch number wraps after 256 tenant resets or drains and brings an idle stale flow context back to life.
     - isolation breach, stale state
     - A background sweep invalidates contexts of retired numbers, and no number is reused before a full sweep
     - ``flowctx_gen2``, ``flowctx_gen2_directed`` with a 2-bit generation set through the configuration struct, ``make model`` gen and nowindow runs. Epochs: ``flowctx_epoch1``, ``flowctx_epoch1_directed`` and ``flowctx_epoch1_migrate`` with a 1-bit epoch, and the epoch checks of ``image_small`` and ``image_full``. An epoch is compared only while the flow holds its pin, and a new image skips the number of the tenant's other live slot. At the top level ``top_epoch_wrap`` runs a reduced build with a 2-bit generation and a 2-bit epoch.

Report path and migration
-------------------------

The change that lets the flow store make the bridge piece, truncates per
report and counts ring drops in bulk was reviewed before its RTL, by a
reviewer who got the requirements, the changed architecture paragraphs and
the changed interface sections.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - C1
     - A tenant whose piece cap equals the piece count of its segments sends 100-byte segments on a flow of its current epoch. With a bridge record reserved at ingress for every segment of 64 bytes or more, each segment needs one record more than the specification charges and is refused. Back-to-back segments at the cap see the same while a reservation waits for its return.
     - specification contradiction, lost segments
     - No record is reserved at ingress. The flow store asks the piece admission for one record only for a segment of 64 bytes or more of a tenant with a draining image, and takes it only when the segment migrates. Ingress takes no beat in the flow store's read and compute cycles of the request, so the admission has no other request then, and it answers from a flop. Without a record the segment stays on the old image.
     - ``ingress_small`` and ``ingress_small_seed2`` (every request checked against the admission model, grants and refusals), ``flowctx_migrate`` (a tenant without a record stays, its next segment migrates), ``flowctx_random`` (one tenant never granted)
   * - C2
     - A migrating 9,000-byte segment whose tenant is stopped. Scan piece 0 ends at once and releases block 0, which is freed and handed to another tenant before a reference added by the flow store for the bridge piece lands. The block is then released twice.
     - data corruption
     - The extra reference on block 0 is taken at cutting for every segment of 64 bytes or more and given back by the flow store through ingress's count port when the segment does not migrate
     - ``ingress_small`` (counts and releases against the model), ``flowctx_random`` and ``flowctx_migrate`` (block 0 of every other segment of 64 bytes or more given back once, in order), ``top_bridge_block``
   * - C3
     - A stall-mode tenant's ring fails with 20 entries queued. Without the ring state in the lanes its contexts stay stopped, or, once its queue is emptied, a tenant matching on every byte takes half of the collection port for reports that are thrown away.
     - hang, isolation breach
     - The report path sends a drop bit per tenant whose ring is off. The output walker drops and counts in either mode and overrides a stall hold, and the take never takes such an entry. Drops for a hold carry their own marker bit for ``FlagTrunc``.
     - ``report_unit`` (lanes drop the reports of ring-off tenants, no entry of them is taken), ``top_axi_err``
   * - C4
     - Segments A and B of one tenant have queued reports a1, b1, a2. Burst {a1} succeeds, burst {b1} fails and a2 is dropped. Tenant-level counts cannot split the two drops between A and B.
     - wrong counts
     - The completion unit keeps a drop count per record (``imd_cpl_drop``). Every queued or failed-burst report sends its record index on a port of its own, and a record's emission reads and clears its count.
     - ``cpl_unit``, ``cpl_unit_seed2`` (drops counted per record, in queue order), ``report_unit`` (written plus dropped equals taken for every record)
   * - C5
     - The bridge piece, made after the last of 19 pieces, reaches the scheduler after the hand-off of its start state.
     - hang (claimed)
     - No hang: the scheduler holds a hand-off until its record's piece is parked. The bridge piece is still sent ahead of the segment's first piece, so the hand-off never waits for it.
     - ``flowctx_migrate`` and ``flowctx_random`` (bridge piece ahead of every piece of its segment)
   * - C6
     - Burst 1 of a tenant fails and bursts 2 to 8 return OKAY. Their reports count as written although the head stays before them, so software never reads them.
     - lost reports counted as written
     - After a failed burst the later responses of the tenant count as failed until a tenant reset, and their reports are dropped
     - ``report_unit`` (the model counts them as dropped, the head is checked every cycle)
   * - C7
     - Quantum 1 for tenants on 15 lanes and on 1 lane. A refill lands at most every third cycle, so a single quantum gives shares of 2/3 and 1/3, and the deficit of the first tenant sits at its floor.
     - isolation breach
     - A refill adds twice the quantum and clips at twice the quantum
     - ``report_unit`` fairness phases at quanta 4 to 16. Open: quantum 1 is not covered, because the quantum also sets the burst length, so at quantum 1 the ring writes and not the collection port limit the takes in that bench.

Review of the image format with tagged slots
--------------------------------------------

Before the lane was changed for path nodes that hold leaves, tagged slots and
implicit depth-1 links, one reviewer who got only the requirements, the
architecture and the format section worked cases through the format. Its
findings F1 to F12 follow.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - F1
     - A 43-byte pattern on one path node of 42 states. The scan loop selected the compared byte out of 36 positions, so bytes 36 to 41 of the chain could not be compared.
     - missed match
     - The lane selects the compared chain bytes out of 42 positions and walks a 42-state chain in eleven passes.
     - ``matcher_path_random``, ``top_path``, ``top_long_path``, ``top_random_path`` on images built with 42-state chains
   * - F2
     - A leaf s_3 with a run of two IDs and a list pointer to a list line of depth 4, on a node whose ``depth`` field is 1. "A first list line deeper than the node" stops the tenant if read as the line's depth.
     - false stop, missed matches
     - The first list line is compared with the depth of the state whose output it starts (``depth + i``, and 1 for an implicit output).
     - ``image_walk`` (60 random sets with leaves and list pointers on states past s_0, in the model's walk), ``matcher_path_random`` (images with long match lists compared with the model), ``top_path`` and ``top_random_path``
   * - F3
     - A failure slot pointing at the header, a ``next`` pointing at a list line, a list pointer at a bitmap node, and a failure to a second node of depth 0. Kinds 3 and 4 were not invalid, so none of these was a malformed image.
     - malformed image not found
     - Each use names the kind it expects (a node for gotos, ``next``, failures and start states, a bitmap node for the root and an implicit output, a list line for list pointers), and a node of depth 0 other than the root is malformed.
     - ``matcher_slotkind`` and ``top_bad_slot_kind`` (a failure slot to the header line), ``image_walk``. Open: a ``next`` pointing at a list line, a list pointer at a bitmap node and a failure to a second node of depth 0 are checked only in the model's walk. The image builder has no corruption for them, so no test drives the lane with them.
   * - F4
     - 600 IDs on one byte string need 74 list lines, past the 6-bit ``cont``. Patterns a^k with 33 IDs each make the output of a^52 read 259 list lines, past the cap of 256.
     - unencodable rule set, false stop
     - Both are limits of the format: at most 64 list lines per byte string and 256 per output. The image builder refuses a rule set that needs more, and the bound of 321 reads per byte holds under them.
     - The builder's check (``IMD_ERR_LIST``). ``image_limits`` builds a byte string with 512 and 513 listed IDs and the suffix chains a^1 to a^50 and a^1 to a^53 with 33 IDs each, with and without path nodes, and expects the refusals.
   * - F5
     - One rule ID on "ab" and "b" is reported twice at the end of "ab", against one report per rule and end offset.
     - duplicate report
     - A rule ID belongs to exactly one byte string. The image builder refuses an ID given twice.
     - The builder's check in ``imd_image_add``. ``image_limits`` gives one ID to two byte strings and twice to one.
   * - F6
     - A piece that ends on a leaf whose output continues in a list line could end before reading it, and the next piece reports nothing for its start state.
     - missed matches
     - A context ends only after the output of its last state is complete.
     - The model's walk. ``top_span_image`` ends segments inside and on leaves.
   * - F7
     - A child base of 8,190 and a rank of 5 give line 8,195. Formed in 13 bits it wraps to line 3 inside the region.
     - malformed image not found
     - ``child + rank(b)`` is formed in 14 bits and the region check is made on the sum.
     - ``matcher_badrange`` (a child base at the first line past the image). Open: no test gives a child base whose sum with the rank passes line 8,191, so the 14-bit sum is checked only in the model's walk.
   * - F8
     - A 64-byte pattern ends on a state of depth 64, while the requirements say no state is deeper than 63. A 6-bit depth in the saved state would break the next segment of the flow.
     - false stop
     - States run from depth 0 to 64 and ``depth`` is 7 bits in the state and the flow context. The 63-byte overlap still covers every owned match.
     - ``top_deep``, ``top_deep_image``, ``top_path``. A depth-64 bitmap node given a child of depth 65 is malformed, which ``matcher_toodeep`` checks on the lanes against the model's walk and ``top_bad_deep_bitmap`` at the top level (records with ``StImageErr``).
   * - F9
     - A load reads the region's length from the host, past the end of an image in a buffer of exactly ``n_lines`` lines.
     - valid image refused
     - The host buffer must hold the region's length in lines. Lines past ``n_lines`` are loaded and lie inside the region. The load check is unchanged, because a one-line image fails the root check of its first piece.
     - ``image_small``
   * - F10
     - High bits of a line slot, an out bit past the states of the line, a bitmap node with ``out`` clear and inline IDs, a list line with ``n_ids`` 0 or with ``cont`` above 0 and ``next_vld`` clear had no stated outcome.
     - model and design may differ
     - Reserved fields and unused positions are ignored. A bitmap node with ``out`` clear reports nothing. A list line may hold 0 to 8 IDs, and ``next_vld`` clear ends the output.
     - ``top_image_odd_fields``, which gives each of five tenants an image with one of these encodings at every site of its kind: bits 28:22 set in every slot that holds a line, out bits and chain bytes past the states of every path line, inline IDs and a list pointer on every bitmap node with ``out`` clear, an empty list line at the end of every pattern's list, and ``cont`` above 0 on every lone list line with ``next_vld`` clear. Text that passes through them is checked against the model's walk and the naive matcher.
   * - F11
     - Eleven reading contexts fill every cycle with a granted offer, so a twelfth context walking a chain without reads finds no free RANK1 slot.
     - starvation, latency
     - None needed in the RTL. A context waiting for a pass without a read holds back the lane's offers for one cycle after three cycles of waiting, and such contexts are served oldest first, so the wait is bounded. The architecture's scan loop section now states this.
     - ``matcher_throughput_min2`` and ``top_throughput`` (every piece ends), ``top_long_path``
   * - F12
     - The requirements ask for at most as many contexts per lane as loop stages (eight), and the lane holds twelve.
     - deviation from the requirements
     - No change. Twelve contexts per lane are kept on purpose, because the loop model gives 13.4 reads per cycle with eight contexts in eight stages (R1). The requirements' eight is listed as a known deviation in the README.
     - ``make test-rulemem_full``, ``make test-matcher_throughput_min2``

Registered crossings and the tenant reset
-----------------------------------------

Three changes were reviewed before their RTL by a reviewer who got only the
requirements, the architecture and the changed interface sections: report
collection with a register in each direction between the lanes and the
report path, the register on the lanes' rule-memory requests with a bound on
every grant, and the records and reports of segments of before a tenant
reset. The reviewer also modelled the crossbar arbitration as described,
which reproduced the architecture's bench figures for the eight- and the
nine-stage loop.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - X1
     - A tenant on two lanes with no ring credit is taken once per cycle. The hold passes through the occupancy, the hold register, the walker's view and the offer register, so five takes are unseen when the hold comes, and 33 entries reach a 32-entry queue.
     - queue overflow
     - The hold register loads the occupancy's next value and every stage is counted in the architecture. A tenant is held while more than ``RptQueueDepth`` - 5 entries are used, which leaves one entry of margin. The take no longer checks for room.
     - ``report_queue`` in ``make formal`` (``enq_with_room``, ``entry_kept_until_read`` with lanes that see the hold two cycles late), ``queue_no_overflow`` in ``report_unit`` and ``report_unit_full``. At the proof's four entries a tenant the hold level is 0 with the built room of five, so the proof covers the four entries in flight but not the margin. With the room cut to three in a copy of ``imd_report``, a bounded run of the ``report_queue`` harness to depth 14 fails both assertions at step 8.
   * - X2
     - A tenant with nothing pending is reset while a lane's offer of a report of before the reset is refused. The lane offers it again in the next cycle, before it sees the reset, and the refusal has already ended, so the report is written at position 0 of the new ring.
     - report of before a reset written after it
     - No entry of a reset tenant chosen in the cycle of the pulse or the next is kept, whatever is pending. The take of an entry chosen in the pulse cycle is voided, so it is neither queued nor charged, and its lane drops and counts it with the rest of its stale output. The post-reset hold refuses the tenant's entries from the cycle after the pulse. An entry in the take register during the pulse is not queued, and its lane counts it as dropped.
     - ``report_take`` in ``make formal`` (``void_at_reset``), ``report_unit`` (``reset_with_offer``, an offer standing 0, 1 and 2 cycles before the reset, failing when no take meets the pulse), ``lanesmoke_small`` (stale pieces, and takes and standing offers in the pulse cycle), ``top_tenant_reset``
   * - X3
     - Three lanes on one bank half. The first offer of a context falls in the fifth cycle of its lane's priority period and meets a load write, so that period holds one offer. A second load write 23 cycles later gives a grant 27 cycles after the first offer against a stated 24.
     - wrong bound, assertion and model differ
     - The bound is 8 x ``NumLanes`` + 3 cycles from the REQ cycle of the first offer as candidate 0 to that of the granted one. ``grant_wait_bounded``, the interface's Ordering table and the bench watchdog use it. A context with k older waiting contexts is granted within (k + 1) x (8 x ``NumLanes`` + 7) cycles of its first offer, 1,620 cycles at full size with eleven older ones, checked by ``ctx_grant_wait_bounded``.
     - ``xbar_grant2``, ``xbar_grant3`` and ``xbar_grant4`` in ``make formal`` (``grant_wait_bounded`` at 2, 3 and 4 lanes), ``xbar_ctx3`` and ``xbar_ctx4`` (``ctx_grant_wait_bounded`` at 3 and 4 lanes with three contexts a lane), ``rulemem_starve`` and ``rulemem_starve_full`` (the starvation schedule of the old rule), ``rulemem_small``, ``rulemem_full``. Open: the wait of a ready context before its first offer is not covered by the proofs or the assertions.
   * - X4
     - Tenant A offers on 15 lanes and tenant B on one, with equal quanta. While both have credit the round robin over lanes gives A 15 takes of 16, and A's takes past its credit cost nothing below a floor of -4, so B gets about 34% of the reports instead of half.
     - isolation of report bandwidth
     - Every take is charged, down to a floor of two quanta and four below zero, and a lane passed over after its take still counts as asking, so it starts no refill. The refill spacing is stated as it is built.
     - ``report_unit`` and ``report_unit_full`` (one lane against the rest, equal and unequal quanta, at least 94.8% of the weighted share)
   * - X5
     - A burst fails, the ring error moves the next outstanding burst into the drop table, the tenant is reset, and that burst's OKAY comes after the reset. One rule counts its reports as written and another as dropped.
     - double count
     - A response that comes after a tenant reset counts by its own result, even after an earlier failure, and a failed burst's reports move to the dropped counts only at its own response, so a burst is counted once.
     - ``report_unit`` (write errors followed by resets with bursts outstanding, and an OKAY response in the cycle after the pulse that follows a ring error, which the report path sees a cycle after the bus), ``top_tenant_reset`` (a ring error and then a reset with bursts out)
   * - X6
     - A truncating tenant is held after its reset until its old reports are resolved. Its new reports found in that time are dropped with ``FlagTrunc``, while the interface says they wait, and the end of the hold could be read as the end of the last stale piece.
     - lost reports, ambiguity
     - The hold after a reset is a stall-type hold in either mode (``tenant_wait``), and it ends when the acknowledged count reaches the count enqueued at the pulse.
     - ``lanesmoke_small`` (a truncating tenant under the hold waits and drops nothing), ``report_unit``, ``top_tenant_reset`` (truncate mode on a full ring, the next segment loses none)
   * - X7
     - The register on the lane's requests makes the loop nine stages long, one more than the requirements allow.
     - deviation from the requirements
     - The loop keeps eight stages. The lane chooses its candidates a cycle ahead of REQ into its request register, and a pass whose result is a read is offered from NEXT.
     - ``matcher_random`` and ``matcher_path_random`` (scan results against the model), ``matcher_throughput_min2`` and ``top_throughput`` (reads per cycle of the lanes), ``rulemem_full`` (the bench's own lane loop of eight cycles)
   * - X8
     - The nine-stage loop gives 14.36 node reads per cycle on uniform lines, a thin margin over 14, and the budget table still gave the eight-stage figures.
     - target at risk
     - The loop stays at eight stages (X7), and the read rows of the budget table are measured again on the final loop.
     - ``rulemem_full``, ``matcher_throughput_min2``, ``top_throughput`` (figures in the README). Open: the clock row of the budget table (``make synth-core``) was measured before the lane's request register and has not been run again.
   * - X9
     - A 1,500-byte segment has its first beat before the reset and its last after it. If its pieces took the generation when they are cut, its reports would reach the new ring while its record is flagged.
     - report of before a reset written after it
     - Ingress takes the generation with the sequence number at the first beat, and every piece, the bridge piece and the record carry it. The interface gives the reset edge in port cycles.
     - ``top_tenant_reset`` (a segment straddling the reset), ``top_tenant_reset_straddle_flow`` (1,500-byte segments whose last beat comes long after the reset, 64-byte segments whose last beat is taken in each cycle around the flow store's boundary, every record against the model, and the reports of the next segments from ring position 0)
   * - X10
     - The reset sets the head to 0 and says nothing of the tail. With head and tail at 1,000 before the reset, the credit is either too large, overwriting unread entries, or none, stalling the tenant.
     - data loss or hang
     - The reset keeps the tail register, and software writes the tail to 0 after the command ends. While head - tail is a ring size or more the tenant has no credit, so an old tail never gives more credit than the new ring has.
     - ``top_reset_old_tail`` (a stalling and a truncating tenant reset with the tail of before the reset left in place, no entry of the new ring written before the tail write, exact counts). The test showed that records of before the reset can wait for the tail write, and the credit rule lets an old tail give credit. The interface now states both. An old tail that gave the new ring credit (a tail of 0 with unread entries) let new reports overwrite unread entries. A reset now holds the ring until software writes the tail (G1 to G8), which ``top_reset_tail_hold`` and ``report_unit`` cover.
   * - X11
     - Entries already read from the queue for a burst whose AW has not been issued at a reset are missed by the reset's walk of the queue, and the interface counts them as dropped.
     - count mismatch
     - A burst is issued when the burst schedule fires it, before the AW handshake. A reset kills a burst not yet fired, and the walk covers the queue from the read pointer to the write pointer, so an entry is written by an issued burst or walked as a drop, never both.
     - ``report_unit`` (every entry written or flushed once across random resets with bursts outstanding)

Generation guard and ring hold after a tenant reset
---------------------------------------------------

Two changes that remove data corruption across a tenant reset were reviewed
before their RTL by a reviewer who got only the requirements, the
architecture and the changed interface sections: a tenant reset is refused
with ``CmdResetBusy`` when it would bring back a reset generation that a
segment in flight still carries, and a reset holds the tenant's ring until
software next writes ``RegTRingTail``. The findings G1 to G8 follow.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - G1
     - A segment of a stall-mode tenant is held back at generation 127 while software resets the tenant 128 times without writing the tail, and the 129th reset is refused. Software waits for the segment's record before it retries, the record's snapshot includes a new segment's queued reports, and those wait for ring credit that only a tail write gives.
     - hang
     - Software must write the tail after every reset that ends with ``CmdOk`` and before it waits for a record of before the reset. The interface says so in both paragraphs.
     - ``top_reset_gen_wrap`` and ``top_reset_gen_wrap_0`` run the refusal and the retry in that order (the testbench writes the tail after every accepted reset). Open: the order that hangs is a software fault and is not run.
   * - G2
     - The cycle in which a reset is judged against the counts, and how long a record that has left still counts, were not given, so the result of a reset near a record's last beat could not be predicted.
     - untestable rule
     - A segment counts until the second cycle after its record's last beat is taken, and the counts are those of the cycle in which the reset would take effect. The image unit reads a registered alias bit when it decodes the command. A refused reset ends as any other command.
     - ``image_small`` (alias bit set only at the decode cycle, and only at the take, on both sides), ``ingress_small`` (counts and alias bit checked every cycle against the bench's own count, resets in the last traffic round, a walk through 128, 255, 0 and 127 with records held), ``cpl_unit`` (the release carries the half one cycle after the last beat). Open: no top-level test aims a record's last beat at the decision cycle.
   * - G3
     - A burst committed before the reset has its AW handshake after it, while the new text said no report is written to the ring until the tail write.
     - contradiction
     - No burst of the tenant is issued between the reset and the tail write. Bursts issued before the reset still complete at ring positions of before it.
     - ``report_unit`` (``no_burst_ring_held``, and the directed ring-hold cases), ``top_reset_tail_hold`` (no AW into the held ring before the tail write), ``top_tenant_reset`` (bursts issued before the reset whose AW comes after it)
   * - G4
     - Software cannot tell which entries of before the reset it may still read, because records with ``FlagReset`` have head 0 and the head register restarts at 0.
     - question
     - The interface states that the entries up to the head of the last record presented before the reset are complete once that record has left, and that entries counted in records with ``FlagReset`` cannot be located.
     - ``top_reset_tail_hold`` (no entry of before the reset overwritten before the tail write, stall and truncate mode)
   * - G5
     - A ring consumer that runs apart from the code issuing the reset writes the tail during the hold as it always does, which ends the hold with credit over unread entries.
     - question
     - Kept as built: every write ends the hold. The interface forbids a tail write between the reset command and the write that restarts the ring, and says why. A restart bit apart from the tail was not added.
     - ``report_unit`` (a tail write during the hold ends it). Open: the software fault itself is not run.
   * - G6
     - An APB write has a setup and an access cycle, and the text did not say which is compared with the cycle in which the reset takes effect. No register shows that the ring is held.
     - question
     - The access phase decides: a write whose access phase is in that cycle sets the tail and leaves the hold. No held bit was added, so software knows of the hold only from its own reset.
     - ``report_unit`` (tail writes in the cycle before the pulse, in the pulse cycle and in the cycle after), ``regs_small`` (the tail write strobe on every write access, with no strobes and with unchanged values). Open: the top-level testbench places a tail write against the reset edge only to about one cycle.
   * - G7
     - "At least 129 resets earlier" was inexact: a segment numbered at generation 0 first causes a refusal at the 256th reset, and a segment refused with a record was never admitted.
     - unclear rule
     - The interface gives the rule by generation (refused only at 127 and 255), the 129th and the 256th reset as the bounds, and counts every segment numbered with a record.
     - ``top_reset_gen_wrap`` (the 129th reset refused, every earlier one accepted), ``top_reset_gen_wrap_0`` (the 256th refused, which would give the segment its own generation back)
   * - G8
     - The architecture did not describe the counts, the message back to ingress or the hold bit, and still said a truncating tenant drops no new report because of a reset.
     - stale document
     - The architecture's front end gives the counts, their width and the image unit's decision, the back end the hold bit, and the table of messages the record release with its half, the alias bit and the tail write. The truncating sentence now applies to the post-reset hold only.
     - the changed lines of ``imd_ingress``, ``imd_image``, ``imd_cpl``, ``imd_regs`` and ``imd_report`` read against the architecture text
