Imaichi-DPI interface specification
===================================

The block scans reassembled L4 payload for exact byte patterns on behalf of up
to 64 tenants. Segments enter on an AXI4-Stream slave, every match is written
as a 16-byte report into its tenant's ring in host memory through an AXI4
master, and every segment then leaves as a completion record on a second
AXI4-Stream. Rule images are read from host memory through the same AXI4
master. Registers sit on APB. Everything runs on one clock, ``clk_i``, with one
active-low asynchronous reset, ``rst_ni``.

This document is what verification works from. The reduced configuration
(``ImdCfgSmall`` in ``imd_pkg``) changes only the counts named in the
configuration table, never a format or a rule.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced
     - Meaning
   * - ``NumLanes``
     - 16
     - 4
     - matcher lanes
   * - ``NumCtx``
     - 12
     - 12
     - contexts per lane
   * - ``NumBanks``
     - 16
     - 4
     - rule-memory banks of 32 KiB, 512 lines each
   * - ``NumTenants``
     - 64
     - 8
     - tenants
   * - ``NumFlows``
     - 16,384
     - 1,024
     - flow contexts
   * - ``NumBlocks``
     - 1,024
     - 256
     - 64-byte segment-buffer blocks
   * - ``NumRecords``
     - 1,024
     - 256
     - segment records
   * - ``NumPieces``
     - 1,024
     - 256
     - piece records
   * - ``RptQueueDepth``
     - 32
     - 32
     - report entries per tenant
   * - ``MaxSegBytes``
     - 9,216
     - 9,216
     - longest accepted segment

Ports
-----

All external buses are packed structs from ``imd_pkg`` passed as type
parameters of ``imd_top``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - clock, 450 MHz target
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low, released synchronously to ``clk_i``
   * - ``s_seg_req_i``
     - in
     - ``seg_req_t``
     - segment stream: TVALID, TDATA (128), TKEEP (16), TLAST, TUSER
   * - ``s_seg_rsp_o``
     - out
     - ``seg_rsp_t``
     - segment stream TREADY
   * - ``m_axi_req_o``
     - out
     - ``axi_req_t``
     - AXI4 master AW, W, AR channels, BREADY, RREADY
   * - ``m_axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - AXI4 master AWREADY, WREADY, B, ARREADY, R channels
   * - ``m_cpl_req_o``
     - out
     - ``cpl_req_t``
     - completion stream: TVALID, TDATA (64), TLAST
   * - ``m_cpl_rsp_i``
     - in
     - ``cpl_rsp_t``
     - completion stream TREADY
   * - ``s_apb_req_i``
     - in
     - ``apb_req_t``
     - APB: PSEL, PENABLE, PWRITE, PADDR (16), PWDATA (32), PSTRB, PPROT
   * - ``s_apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB: PREADY, PRDATA (32), PSLVERR
   * - ``irq_o``
     - out
     - logic
     - level interrupt, high while an enabled cause is pending

Segment stream
~~~~~~~~~~~~~~

The stream follows AXI4-Stream handshake rules. A segment is a packet ending
with TLAST. TUSER is sampled on the first beat of a segment and ignored on
later beats.

.. list-table::
   :header-rows: 1

   * - TUSER field
     - Bits
     - Meaning
   * - ``close``
     - 0
     - the flow closes after this segment
   * - ``open``
     - 1
     - the flow opens (or re-opens) with this segment
   * - ``flow``
     - 15:2
     - flow index
   * - ``tenant``
     - 21:16
     - tenant index

TKEEP must be all ones on every beat but the last. The last beat must be
packed from byte 0, so its TKEEP is ``2**k - 1`` for k from 1 to 16. Byte 0 of
a beat is TDATA[7:0]. A zero-length segment is a single beat with TKEEP zero
and TLAST set; it carries only its flags. Any other TKEEP makes the segment
malformed.

TREADY is low while ``rst_ni`` is low and until the initialization sweeps have
ended (``RegStatus`` bit 0). The flow store takes one segment every four
cycles, so a stream of 64-byte segments runs at 16 bytes per cycle with TREADY
high, and shorter segments run at one every four cycles.

Ingress cuts one segment at a time, in the order the segments ended. A
segment of b blocks with a last beat in cycle L is cut in the cycles after
max(L + 1, E'), where E' is the last cut cycle of the segment before it. The
cut takes b + 2 cycles, one more for a state piece, and r + 2 for each scan
piece k >= 1, where r = min(8k + 8, b) - 8k + 1 blocks are read for its
window. A beat in cycle t is refused while three segments with L <= t - 2 are
still uncut in cycle t, so the segments that follow a long one can see TREADY
low while it is cut. TREADY can also drop when the segment buffer's write port
or the piece channel is busy. For each segment of 64 bytes or more of a tenant
with a draining image, TREADY can be low for two cycles while the flow store
asks for the piece record of a bridge piece. Without the other causes
above, a stream of that tenant's 64-byte segments therefore runs at one
segment every six cycles or faster.
TREADY never waits on one tenant's allotment of blocks or records.

AXI4 master
~~~~~~~~~~~

The master writes report bursts and reads images. Data is 128 bits, addresses
are 64 bits.

.. list-table::
   :header-rows: 1

   * - Use
     - ID
     - Burst
     - Size
     - Length
     - Outstanding
   * - ring writes
     - AWID 0
     - INCR
     - 16 bytes
     - 1 to 16 beats
     - 8 bursts awaiting B
   * - image reads
     - ARID 1
     - INCR
     - 16 bytes
     - 1 to 16 beats
     - 4 bursts awaiting R

Bursts never cross a 4 KiB boundary. WSTRB is all ones. AxCACHE and AxPROT are
zero. The W beats of a burst follow the order of the AW requests and never
precede their own AW. Every valid, ready and payload signal of the master is
driven from registers alone, so no bus input reaches a bus output in the same
cycle. Responses are taken in order per ID, and
the slave may interleave B and R freely because each channel uses one ID. A
response with RESP other than OKAY is an error (see Errors).

Completion stream
~~~~~~~~~~~~~~~~~

Each record is three 64-bit beats, beat 0 first, with TLAST on beat 2. TVALID
stays high until TREADY. There is no TKEEP.

APB
~~~

APB4 with 16-bit addresses and 32-bit data. PREADY is low while ``rst_ni``
is low and high from the first clock edge after release, so every transfer
after reset completes without wait states. Read data is taken in the setup
phase. PSTRB selects the bytes a write changes. PSLVERR is raised, and a
write has no effect, for an address that is not word aligned or lies outside
the register map, a per-tenant register of a tenant at or above
``NumTenants``, a write to a read-only register, a write of a ring size below
4, and a write to ``RegCmd`` while a command is busy. PSLVERR is driven from
registers and is high only in the access phase. Reads of write-only
registers return zero.

Segments and refusals
---------------------

Every segment of an in-range tenant gets the tenant's next 16-bit sequence
number, whether it is accepted or refused. A segment that gets a record
produces exactly one completion record. A refused segment's beats are always
taken and dropped, so a refusal never stalls the stream.

Admission is charged per tenant in three kinds of record. Each tenant has a
floor and a cap for each, and the global registers size the shared pools.

- A segment record is taken at the first beat. A tenant below its floor takes
  from its floor, otherwise it takes from the shared pool while below its cap.
  A tenant with no record left has the segment refused without a record. Its
  count of such segments (12 bits, saturating) goes into the ``unrec`` field of
  its next record and then restarts.
- Buffer blocks are taken as beats arrive, by the same rule. A segment whose
  next block cannot be granted is refused with ``StNoBuffer`` and the rest of
  its beats are dropped. The blocks it already holds stay charged to the
  tenant until they are back in the free list, because the floors and the
  pool promise blocks that must really be free. They are released when the
  refused segment is cut, after every segment ahead of it, one per update of
  the block counts. When no other segment is waiting to be cut, every one of
  the b blocks of a refused segment is back in the tenant's allotment at most
  24 + b x (``NumLanes`` + 1) cycles after the segment's last beat is taken.
  A segment that follows more closely can still find the allotment full. A
  block released by a lane is back at most ``NumLanes`` + 6 cycles after the
  lane raises the release.
- Piece records are taken at the end of the segment, one per scan or state
  piece, by the same rule. A segment whose pieces cannot be granted is refused
  with ``StNoBuffer``. The record of a bridge piece is taken later, by the
  flow store, and only for a segment that migrates (see Flows).

The shared pool of a kind counts, for every tenant, the units it holds above
its current floor. A floor written while the tenant holds units moves them
between its floor and the pool. A raised floor gives pool units back, and a
lowered one charges the units above the new floor to the pool, which can stay
over its size until they return. With cycle A the access phase of the write,
the tenant's own admissions use the new floor from cycle A + 1. The other
tenants' admissions see the moved units one cycle later, so an admission of
another tenant judged in cycle A + 1 (for a beat taken in cycle A) still
counts the written tenant's units above its old floor.

The flow store takes the record of a bridge piece in the first cycle after
it takes the segment's header (see Per-tenant registers), and ingress can run
ahead of the flow store. The piece records of later segments of the same
tenant, and of other tenants, can therefore be taken before the bridge
record, and the order between a bridge record and the piece records of the
segments behind its segment in the stream is free. A segment that would
migrate but finds no piece record for its bridge piece runs on the old
image, and its flow tries again with its next segment of 64 bytes or more
(see Flows).

The checks become known at different points of the segment, and the first
refusal found gives the record's status. At the first beat the checks are
made in the order of the table. After that the beats are checked in stream
order, and on each beat TKEEP comes first, then the length, then the block
the beat starts. Once a beat is refused, the later beats are not checked.
The piece records are checked after the last beat, and the flow store makes
its checks last, in the order of the table. For example, a segment longer
than ``MaxSegBytes`` whose blocks run out before byte ``MaxSegBytes`` is
refused with ``StNoBuffer``, and a stopped tenant's segment with an
unpacked last beat is refused with ``StImageErr``.

.. list-table::
   :header-rows: 1

   * - Where
     - Condition
     - Status
     - Record
   * - first beat
     - tenant index at or above ``NumTenants``
     - none
     - no record, ``RegBadTenant`` counts it
   * - first beat
     - no segment record left
     - none
     - no record, counted into the next record
   * - first beat
     - tenant disabled or global enable off
     - ``StTenantOff`` (4)
     - yes
   * - first beat
     - tenant stopped by a malformed image
     - ``StImageErr`` (8)
     - yes
   * - each beat
     - TKEEP not packed (the last beat, or a middle beat that is not full)
     - ``StBadKeep`` (2)
     - yes
   * - each beat
     - the beat carries a byte at or past ``MaxSegBytes``
     - ``StTooLong`` (3)
     - yes
   * - each beat
     - the beat starts a 64-byte block that cannot be granted
     - ``StNoBuffer`` (1)
     - yes
   * - last beat
     - piece records cannot be granted
     - ``StNoBuffer`` (1)
     - yes
   * - flow store
     - tenant stopped by a malformed image since the first beat
     - ``StImageErr`` (8)
     - yes
   * - flow store
     - tenant has no active image
     - ``StNoImage`` (9)
     - yes
   * - flow store
     - a flow open for another tenant, with or without ``open``
     - ``StNotOwner`` (5)
     - yes
   * - flow store
     - open on a flow that the tenant does not hold open, when it has ``flow_max`` or more open flows
     - ``StFlowQuota`` (7)
     - yes
   * - flow store
     - no open on a flow that is not open, whichever tenant had it last
     - ``StNotOpen`` (6)
     - yes

Flows
-----

A flow context holds its owner tenant, whether it is open, the owner's
generation, the pinned image slot and whether the pin is held, the epoch of
the image its saved state belongs to, the saved automaton state, the next flow
offset and the chain fields. A flow is open from an accepted segment with
``open`` up to and including the next accepted segment with ``close``.

- ``open`` on a closed flow, or on a flow the same tenant holds open, starts a
  new instance: the offset restarts at 0, the state is the root and the flow
  pins the tenant's active slot. Re-opening abandons the old instance, and a
  final state of the old instance that arrives later is discarded.
- A segment's first byte has the flow's next offset. The offset advances by the
  segment's length modulo 2^32, for refused segments too, as long as the flow is
  open and owned by the segment's tenant.
- ``close`` takes effect after the segment that carries it. A later segment
  without ``open`` is refused with ``StNotOpen``.
- A tenant reset closes every flow of the tenant at once.

An open flow stays on the image it was opened on until one of its segments
moves it. The flow store compares the flow's epoch with the epoch of the
tenant's active slot when it accepts a segment (other than an ``open``):

- Same epoch: the segment runs on that image.
- The flow's slot is draining after an activation, the segment has at
  least 64 bytes, and a piece record can be granted to the tenant for the
  bridge piece: the segment migrates. The flow store takes that record by
  the admission rule of Segments and refusals. The bridge piece runs on the
  old image from the saved state, the segment's other pieces run on the
  active image, the flow is pinned to the active slot and the record carries
  ``FlagMigrate``.
- The flow's slot is draining after an activation, and the segment is
  shorter than 64 bytes or no piece record can be granted for a bridge
  piece: the segment runs on the old image and the flow stays there. Its
  next segment of 64 bytes or more tries again.
- The flow's slot was retired by the drain command, or the sweep has unpinned
  the flow: the segment takes a gap. It starts from the root on the active
  image, its record carries ``FlagGap`` unless it has no pieces (see Chain and
  gaps), and the flow is pinned to the active slot.

Chain and gaps
~~~~~~~~~~~~~~

Every segment of an open flow is a member of the flow's chain, in arrival
order. Matches may span segments, so the state at the end of one segment is
the start state of the next.

- The segment's final state comes from its state piece if it has one,
  otherwise from its last scan piece. Scan piece 0 of the next member starts
  from that state. The hand-off happens when the final state is known, so the
  next member's other pieces can run before it.
- A zero-length member passes the state on unchanged after applying its flags.
- A member refused after it was linked (any status other than ``StOk``, or no
  segment record, on an open flow of the same tenant) makes a gap. The next
  member starts from the root and its record carries ``FlagGap``. A final
  state from a member before the gap that arrives after it is discarded, so no
  match is reported that spans the refused bytes.
- A member without pieces never carries ``FlagGap``. A gap that it meets or
  makes passes to the next member with pieces.
- A record whose segment yields a final state is retired only after the flow
  store has consumed that state. A record index therefore never returns to
  use while a state addressed to it is still in flight.

Pieces
------

A piece is a byte range of one segment, scanned on one context from either a
given state or the root, with a range of end offsets that it owns. The end
offset of a match is the segment index of its last byte.

.. list-table::
   :header-rows: 1

   * - Piece
     - Bytes
     - Owns end offsets
     - Starts from
   * - scan piece k (n bytes, k < ceil(n/512))
     - [max(0, 512k-63), min(n, 512k+512))
     - [512k, min(n, 512k+512))
     - the flow's state for k = 0, the root otherwise
   * - state piece (n > 1,024)
     - [n-64, n)
     - none
     - the root
   * - bridge piece (migrating segment, n >= 64)
     - [0, 63)
     - [0, 63)
     - the flow's state on the old image

In a migrating segment scan piece 0 starts from the root on the active image
and owns end offsets from 63, so the bridge piece reports matches that end
on bytes 0 to 62 from the old image and every later match comes from the
active image. Scan piece 0 still scans from byte 0, so a match of the active
image that starts before byte 63 and ends at or after it is reported. A match
that ends below 63 is not owned by scan piece 0, which neither reports it nor
reads its output. The segment's final state comes from the active image, from
its state piece or last scan piece as usual.

Only a migrating segment has a bridge piece. The flow store makes it when it
finds that the segment migrates, takes one piece record for it and hands it
the saved state, so it joins its tenant's queue as a dependent piece does. A
segment that does not migrate has its scan and state pieces only, and takes
no piece record, no dispatch and no context for a bridge piece. A segment of
n bytes that passes the ingress checks therefore takes ``ceil(n/512)`` piece
records, one more when n > 1,024, and one more again when it migrates.

A match is reported only by the piece that owns its end offset. A 64-byte
match that ends on the first owned byte of scan piece k starts on that
piece's first byte. The final state is exact from any start 64 bytes or more
before the end, because no state is deeper than 64.

A segment of at most 1,024 bytes takes its final state from its last scan
piece. A longer segment gets a state piece, which is dispatched ahead of the
segment's other pieces so that the next member waits on 64 bytes of scanning
rather than a whole piece. Zero-length and refused segments have no piece.

Segment data sits in 64-byte blocks from byte 0. Scan piece 0 reads blocks 0
to 7 and scan piece k >= 1 reads blocks 8k-1 to 8k+7, at most nine blocks.
The bridge piece reads block 0. Each block carries a reference count of the
pieces that read it, set when the segment is cut. Block 0 of every segment of
64 bytes or more carries one extra reference from the cut, because only the
flow store knows whether the segment migrates. The bridge piece drops it
after its read, and the flow store drops it for a segment that does not
migrate. Block 0 of such a segment is therefore back in the tenant's
allotment only after the later of the lane's release and the flow store's
drop. The extra reference is a count on a block the segment already holds,
not a piece record, so it never changes admission.

Scheduling
----------

Pieces wait in one queue per tenant in the order they are cut. A dependent
piece (scan piece 0 of a chain member or a bridge piece) is parked until the
flow store hands it its start state and then joins the back of its tenant's
queue, so later pieces of the same tenant may pass it. The scheduler sends
the head piece of one tenant to a lane context at most every second cycle.
A tenant holds a context from that dispatch until the scheduler counts the
lane's charge that releases it.

Context limits
~~~~~~~~~~~~~~

The contexts of all lanes form one pool of ``NumLanes`` x ``NumCtx``. The
reservation is the sum over tenants of the contexts each is short of its
minimum, with a minimum above the pool counted as the pool. A tenant with a negative deficit
reserves nothing, because it could not take the contexts held for it, so its
minimum is met only after its debt is repaid and contexts come free.

- A tenant below its minimum may take any free context, even above its
  maximum.
- A tenant at or above its minimum and below its maximum may take a context
  only while the free contexts exceed the reservation by more than two. The
  reservation is summed over two pipeline cycles, and the two spare contexts
  cover the dispatch and releases made in that time.
- A tenant at its maximum takes no context.
- A stopped tenant ignores its limits and its deficit, so its queue drains
  and the lanes discard its pieces.

Software keeps the sum of the minimums well below the pool. When it is not,
a tenant at or above its minimum gets a context only while the tenants short
of theirs are in debt.

Deficits
~~~~~~~~

Each tenant has a signed deficit in node reads. It is zero after ``rst_ni``
and is kept across a tenant reset.

- A context sends a charge after every 32 node reads and at the end of its
  piece, so the deficit and the read counter of a tenant trail its reads by
  at most 32 per context it holds.
- The scheduler takes each lane's charges into a slot of that lane and
  counts one charge per cycle, chosen round robin among the slots, so a
  charge is counted at most NumLanes cycles after it is taken. A charge
  subtracts its reads from the tenant's deficit one cycle after it is
  counted.
- A tenant whose deficit is negative gets no new context, and the debt is
  repaid before it is served again. The tenant is chosen one cycle before
  its dispatch, so a charge counted in that cycle does not stop the
  dispatch.
- A tenant competes in the round while it is not stopped, has a queued piece
  and is below its maximum or below its minimum, and a context is free on a
  ready lane. A tenant held back only by the reservation still competes.
- A tenant reads while it holds a context and one of its charges was
  counted in the last 512 cycles. A tenant with a deficit of zero or more is
  active while it competes or reads.
- While any tenant is active, a tenant that is not stopped and whose
  deficit is below minus eight quanta is in debt hold. Its contexts keep
  their age and their place but offer no node read, so its pieces pause
  between reads. Steps at the root, which read nothing, go on. The hold
  reaches the lanes two cycles after the deficit, and reads offered before
  it may still be granted. With no tenant active every hold is released,
  so tenants in debt that fill the pool read on until a piece ends and a
  round can follow.
- A tenant waits for its reads while it reads, is not stopped, and its
  deficit plus its quantum is above eight quanta, in the first 2 × quantum
  cycles after the deficits gained the quanta of the last round.
- A round ends in any cycle in which at least one tenant competes, every
  competing tenant has a negative deficit and no tenant waits for its
  reads. In the next cycle every tenant's deficit gains its quantum
  (``RegTReadQuantum``, where 0 acts as 1) and is then clipped. Two rounds
  never end in adjacent cycles.
- The clip is eight quanta for a tenant that reads, two quanta for another
  tenant with a queued piece or a held context, and one quantum for an idle
  tenant. An idle tenant therefore keeps at most one quantum of credit, and
  it keeps its debt, which it repays in later rounds. A tenant whose queue
  runs empty while its contexts read keeps its credit up to the clip. A
  debt stops growing at 2^23 reads.

Over many rounds a tenant that always has work gets node reads in proportion
to its quantum among the tenants that have work. Every tenant gains its
quantum in every round, so over any interval the reads per quantum of two
tenants differ by the change of the difference of their deficits, each in
quanta of its own weight, plus the credit each lost at the clip. A tenant
keeps reading into debt until it is eight quanta behind, plus the reads in
flight and up to 31 uncharged reads per context it holds, and then waits for
the others, whatever the length of its pieces. A tenant that reads loses
no credit at the clip while it spends each quantum within two cycles per
read of it. It loses credit only in a round that ends when its wait has run
out, by the amount above eight quanta. The rounds therefore come at the pace
of the tenants that read, also while a tenant in debt competes alone beside
tenants whose queues are empty. A tenant that reads more slowly than one
line per two cycles with that much credit delays every round by up to
2 × its quantum cycles, and the tenants in debt wait for it. The hold is that deep because the charges trail the reads,
and a shallower hold would pause tenants that are not ahead of their share.
The tenant's contexts stay held while it waits, so a tenant at its maximum
still narrows the pool for the others, and it takes its quantum in every
round although it does not compete. The hold does not fill idle cycles.
While an active tenant cannot use all the reads of the lanes, the tenants in
debt hold still wait and reads go unused. A quantum smaller than the reads
of one piece (about 600 for a 512-byte piece) is legal, but when only
tenants in debt have work the pool then idles for the rounds they need to
repay.

Dispatch order
~~~~~~~~~~~~~~

Among the tenants that may take a context and are stopped or have a deficit
of zero or more, stopped tenants and tenants below their minimum go first.
Within each of the two groups the tenants are served round robin, starting
after the tenant served last. Dispatches start at most every second cycle. A
tenant that stays able to take a context, with credit, is dispatched within
2 × NumTenants + 1 cycles (129 at full size), unless another tenant of the
first group takes the turns while this one is in the second. The piece goes to the ready lane with the
fewest busy contexts one cycle before the dispatch, the lowest lane index on
a tie.

Image format
------------

An image is a sequence of 64-byte lines loaded into a region of rule memory.
Every pointer in an image is a 13-bit line index relative to the region base.
A line that the lane computes, ``child + rank(b)`` of a bitmap node or of the
cached root, is formed in 14 bits, and the region check is made on that sum.
A line's bits are numbered from 0, and bit 8i to 8i+7 of a line is byte i in
host memory. Every line begins with a 4-bit kind and, except the header, a
7-bit depth. Reserved fields are written as zero and never checked, and the
same holds for the positions a path node does not hold and for bits 28:22 of
a slot that holds a line.

A rule ID belongs to exactly one byte string of the rule set, so that each
match is reported once. The image builder refuses a rule set that gives an
ID twice.

.. list-table::
   :header-rows: 1

   * - Kind
     - Line
   * - 0
     - invalid
   * - 1
     - bitmap node
   * - 2
     - path-compressed node
   * - 3
     - match-list line
   * - 4
     - header
   * - 5 to 15
     - invalid

Header line
~~~~~~~~~~~

Relative line 0. The root is always relative line 1.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 3:0
     - kind
     - 4
   * - 39:8
     - magic
     - 0x494D4431
   * - 47:40
     - version
     - 2
   * - 71:56
     - n_lines
     - lines in the image, header included
   * - 119:88
     - n_patterns
     - patterns in the rule set, for software
   * - others
     - reserved
     - zero

Bitmap node
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - kind
     - 1
   * - 10:4
     - depth
     - length of the state's string, 0 for the root
   * - 11
     - out
     - the state has at least one output, its own or by dictionary suffix
   * - 15:12
     - n_inline
     - own rule IDs held inline, 0 to 8
   * - 28:16
     - child
     - child base
   * - 44:32
     - fail
     - failure pointer, ignored at the root
   * - 60:48
     - list
     - first match-list line to read after the inline IDs
   * - 63
     - list_vld
     - ``list`` is valid
   * - 223:64
     - ids
     - inline rule IDs, 20 bits each, ID i at bits 64+20i
   * - 511:256
     - bitmap
     - bit b set when the state has a child on byte b

The child on byte b is the line ``child + rank(b)``, where rank(b) counts the
set bitmap bits below b, so a node's children are consecutive lines in byte
order. A bitmap node with ``out`` clear reports nothing, whatever
``n_inline`` and ``list_vld`` hold. A pattern end without children that is
not held in a path node is a bitmap node with an empty bitmap.

Path-compressed node
~~~~~~~~~~~~~~~~~~~~

A path-compressed node holds a chain of states s_0 to s_(n-1), each with a
single child. State s_i has depth ``depth + i`` and its only goto is on byte
``byte_i`` to s_(i+1). When ``leaf`` is clear, the goto of s_(n-1) leads to
the line ``next``, which has depth ``depth + n``. When ``leaf`` is set, it
leads to the leaf state s_n, which is held in the same line, has depth
``depth + n`` and has no goto. A leaf is a pattern end without children, so
a pattern that ends on a leaf costs no line of its own.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - kind
     - 2
   * - 10:4
     - depth
     - depth of s_0
   * - 16:11
     - n
     - states with a goto, 1 to 42
   * - 17
     - leaf
     - the line holds the leaf state s_n
   * - 18
     - fdepth1
     - a state without a failure slot fails to the depth-1 node of the last
       byte of its string when set and that node exists, and to the root
       otherwise
   * - 31:19
     - next
     - line reached from s_(n-1), reserved when ``leaf`` is set
   * - 39:32
     - lead
     - byte of the goto into s_0, the last byte of the string of s_0
   * - 82:40
     - out
     - bit 40+i set when s_i has an output, i from 0 to 42
   * - 83
     - reserved
     - zero
   * - 170:84
     - slots
     - three 29-bit slots, slot k at bits 84+29k
   * - 175:171
     - reserved
     - zero
   * - 511:176
     - bytes
     - byte_i at bits 176+8i, i from 0 to 41

The last byte of the string of s_i is ``byte_(i-1)`` for i > 0 and ``lead``
for s_0. Out bits, slots and bytes of positions the line does not hold are
reserved.

A slot belongs to the state it names. Its fields are given relative to the
slot's first bit.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - tag
     - what the slot holds, see below
   * - 8:3
     - state
     - index i of the state s_i the slot belongs to, 0 to ``n``
   * - 28:9
     - value
     - a 13-bit line in bits 21:9 (bits 28:22 reserved), or a 20-bit rule ID

.. list-table::
   :header-rows: 1

   * - Tag
     - Slot
   * - 0
     - empty, or the second or third slot of a run of rule IDs
   * - 1
     - failure pointer of the state
   * - 2
     - list pointer, the first match-list line of the state's output after
       its inline IDs
   * - 3
     - one inline rule ID of the state
   * - 4
     - run of two inline rule IDs, this slot's and the next slot's value
   * - 5
     - run of three inline rule IDs, this slot's and the next two slots'
       values
   * - 6, 7
     - undefined

A slot that continues a run of IDs has tag 0, and its state field is
reserved. A state names at most one slot of each of tags 1 and 2 and at
most one run of IDs. Slots are found by the state they name, never by their
order, and empty slots can sit anywhere.

The failure of s_i is its tag-1 slot if it has one. Otherwise it is the
depth-1 node of the last byte of its string when ``fdepth1`` is set and the
root has a child on that byte, and the root otherwise. A failure slot that holds the root line is a
failure to the root.

The output of s_i, when its out bit is set, is taken from its slots if it
has a run of IDs or a tag-2 slot: first the IDs of the run in slot order,
then every ID of the list lines from the tag-2 slot. A state with its out
bit set and neither is an implicit output. Its output is the whole output
of the depth-1 node of the last byte of its string, the inline IDs of that
bitmap node and then its list lines. An implicit output is correct exactly
when the state has no pattern of its own and its longest suffix that is a
pattern is that one byte.

Every pointer (a bitmap node's child base and failure pointer, ``next``, a
failure slot) leads to the first state of a line, so a state that is the
failure target of another state begins a node of its own.

A state inside a chain is written in ``ac_state_t`` as ``line`` = the path
node's line, ``pos`` = i and ``depth`` = ``depth + i`` for s_i, the leaf
s_n included. The state s_0 is written with ``pos`` 0 on the path node's
line, and a state on a bitmap node always has ``pos`` 0. In every state,
``pos`` names the next chain byte to compare, so a piece that starts from
s_i compares its first byte against ``byte_i``. States run from depth 0 to
64, so ``depth`` is 7 bits wide here and in the flow context. The 63-byte
overlap of a piece still covers every match it owns, because a 64-byte match
that ends on the first owned byte starts on the piece's first byte.

Match-list line
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - kind
     - 3
   * - 10:4
     - depth
     - length of the pattern whose IDs the line holds
   * - 15:12
     - n_ids
     - rule IDs in the line, 0 to 8
   * - 28:16
     - next
     - continuation or dictionary-suffix link
   * - 31
     - next_vld
     - ``next`` is valid
   * - 37:32
     - cont
     - further lines of the same pattern's list
   * - 223:64
     - ids
     - rule IDs, 20 bits each, ID i at bits 64+20i
   * - others
     - reserved
     - zero

A pattern's IDs beyond the IDs held inline sit in one or more list lines of
the pattern's depth, chained by ``next`` with ``cont`` falling by one per
line. A list line reports its ``n_ids`` IDs, none when ``n_ids`` is 0, and a
line with ``next_vld`` clear ends the output whatever its ``cont``. The last
line of a pattern's list (``cont`` 0) links by ``next`` to the first list
line of the longest proper suffix that is also a pattern (its dictionary
suffix), or has ``next_vld`` clear. A pattern that is some state's
dictionary suffix therefore has all its IDs in list lines, even where they are
also inline in its own node or leaf.

A byte string has at most 64 list lines of its own, because ``cont`` counts
from 63, so at most 512 of its IDs are in list lines. The output of one state
reads at most 256 list lines. The image builder refuses a rule set that needs
more.

Walk
~~~~

A context walks its piece from its start state, one byte at a time on a
bitmap node and several bytes per pass on a path node. Every pass of the
eight-stage loop either reads one line or runs without a read.

On a bitmap node the lane looks up the byte. A set bitmap bit leads to the
child, which is read. A miss at the root keeps the root and costs no read. A
miss elsewhere follows the failure pointer and looks the same byte up again
there. A failure to the root is resolved on the cached root bitmap in the
same pass.

On a path node the context compares the next bytes of the piece against
``byte_i``, ``byte_(i+1)`` and so on, from the state s_i it stands on. A byte
compared at the leaf s_n never matches. A pass compares at most four bytes,
and only bytes of one 32-byte chunk of the segment, so a pass may compare
fewer. The compare of a pass stops at the first of these events.

- A byte differs from the chain byte at s_j, or is compared at the leaf
  (j = n). The failure of s_j is taken in the same pass. A failure to the
  root looks the byte up on the cached root bitmap as above. A failure to
  the depth-1 node of the last byte of the string of s_j finds that node on
  the cached root bitmap, and a tag-1 slot gives its line. The target line
  is read and must be strictly shallower than s_j, and the byte that
  differed is looked up there again.
- The byte matches ``byte_(n-1)`` with ``leaf`` clear. The goto reads
  ``next``, which must be exactly one deeper than s_(n-1).
- The byte leads to a state with its out bit set at an end offset the piece
  owns, the leaf included. The compare stops on that state, its output
  starts, and the next pass continues from it.
- The piece has no byte left. The context ends on the state reached, inside
  the chain or not.

On arriving at a state with output by a goto, at an end offset the piece
owns, the lane reports the state's output: a bitmap node's inline IDs and then
every ID of the list lines from ``list``, or a path state's output as given
above, one list line or implicit depth-1 node per step of the context. A
context that arrives at s_0 of a path node by a goto and reports its output
compares the chain from its next pass. A state reached by a failure reports
nothing before it consumes a byte. A piece that starts from a state other
than the root reports nothing for that state. A context ends only after the
output of its last state is complete, and the reads of that output are
charged as any other.

Every read of a line is charged to the tenant as one node read. A piece
charges exactly these reads, and a pass without a read charges nothing.

.. list-table::
   :header-rows: 1

   * - Event
     - Node reads
   * - start of a piece
     - 1 for the root, then 1 for the start state's line when that is not the root
   * - goto on a bitmap node, or on ``byte_(n-1)`` of a path node with ``leaf`` clear
     - 1 for the line reached
   * - goto on ``byte_(n-1)`` into the leaf
     - 0
   * - compare along a chain, stop on a state with an owned output
     - 0
   * - failure to the root, by any pointer, slot, ``fdepth1`` clear, or ``fdepth1`` set where the root has no child on the last byte
     - 0, then 1 when the root has a child on the byte
   * - failure to the depth-1 node of the last byte
     - 1 for the depth-1 node, where the byte is looked up again
   * - failure by a bitmap failure pointer or a tag-1 slot, not to the root
     - 1 for the target line
   * - inline IDs of a bitmap node or of a run of ID slots
     - 0
   * - implicit output
     - 1 for the depth-1 node
   * - match-list line
     - 1 per line
   * - end of the piece
     - 0

A piece that starts inside a chain reads the root and the path line in its
first two passes, then compares its first byte against ``byte_pos``.

One byte costs at most 64 node reads before its output. Every failure read
goes to a strictly shallower node other than the root, so a byte that misses
on the leaf of depth 64 reads at most the 63 nodes of depths 63 to 1, fails
to the root without a read and reads the root's child on the byte. A goto
into a leaf reads nothing and a goto by ``next`` ends the byte's transition,
so chains of path nodes add no read to this count. The output of the state
reached reads at most one implicit depth-1 node and 256 list lines, so one
byte costs at most 321 node reads in all, on any image that is not found
malformed. The same bound holds on a malformed image up to the read where
the fault is found.

Malformed images
~~~~~~~~~~~~~~~~

A lane stops its context and reports a malformed image for the tenant when it
finds any of these.

- A line whose kind is not the one expected where it is read: a node (kind 1
  or 2) for a goto, ``next``, a failure target or a start state, a bitmap
  node (kind 1) for the root and for the depth-1 node of an implicit output,
  and a list line (kind 3) for ``list``, a tag-2 slot and a list line's
  ``next``. The root must have depth 0.
- A node of depth 0 other than the root, reached by a failure or as a start
  state.
- A goto that does not lead to a node exactly one deeper, ``next`` included.
- A failure that does not lead to a strictly shallower node, by a bitmap
  failure pointer, a tag-1 slot or a depth-1 failure.
- An implicit output whose byte has no child at the root, or an implicit
  output whose depth-1 line is not a bitmap node of
  depth 1 with ``out`` set.
- A first list line deeper than the state whose output it starts (``depth +
  i`` for s_i of a path node, the leaf included, and 1 for an implicit
  output), a continuation line whose depth differs from the previous line or
  whose ``cont`` is not one less, a dictionary-suffix link to a line that is
  not strictly shallower, or more than 256 list lines read for one output.
- A pointer, absolute or relative, outside the region (the rule-memory region
  check, with no read made), a tag-1 or tag-2 slot's line included.
- ``n_inline`` or ``n_ids`` above 8.
- A path node with any of these, checked on every read of the line over all
  three slots and all n states:

  - ``n`` outside 1 to 42
  - a slot of undefined tag (6 or 7)
  - a run of IDs that passes the last slot (tag 4 in slot 2, or tag 5 in
    slot 1 or 2)
  - a slot inside a run of IDs whose tag is not 0
  - a slot of tag 1 to 5 that names a state the line does not hold, above
    ``n``, or ``n`` with ``leaf`` clear
  - two tag-1 slots, two tag-2 slots or two runs of IDs naming one state
  - a tag-2 slot or a run of IDs naming a state whose out bit is clear

- A bitmap or path node deeper than 64, or a path node whose ``depth + n``
  is above 64.
- A piece whose start state has ``pos`` above ``n``, or equal to ``n`` with
  ``leaf`` clear, on a path node, or a ``pos`` other than 0 on a bitmap node.

Each failure is strictly shallower and each suffix link strictly shorter, so
a loop of either kind is found within 64 steps.

The header is checked when the image is loaded: kind 4, the magic, version 2
and ``n_lines`` from 1 to the region's length. Reserved header fields are not
checked. A load reads exactly the region's length in lines, so the host
buffer must hold that many. Lines past ``n_lines`` are loaded like the others,
and a pointer into them is inside the region. Host bytes 0 to 15 of a line
arrive in the first beat (bits 127:0). A load that fails the check writes no
line and leaves its slot failed. A load that meets a read
error has written the lines before the failing one and also leaves its slot
failed.

Reports
-------

Each report is one 16-byte ring entry. Bytes are little-endian in host memory.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 19:0
     - rule ID
   * - 31:20
     - reserved, zero
   * - 45:32
     - flow
   * - 63:46
     - reserved, zero
   * - 95:64
     - end offset: flow offset of the match's last byte, modulo 2^32
   * - 111:96
     - sequence number of the segment
   * - 127:112
     - reserved, zero

Collection
~~~~~~~~~~

The report path takes at most one report or piece-end marker per cycle from
the lanes, and from one lane at most every second cycle. Reports from two or
more lanes are therefore collected at one per cycle, and a tenant whose
reports all come from one lane gets at most one every two cycles. Each tenant
has a deficit counted in reports. Lanes are taken in three tiers, and lanes
of equal standing are taken round robin:

1. lanes whose offer belongs to a tenant with more than one quantum of
   deficit,
2. lanes whose offer belongs to a tenant with a positive deficit,
3. every other lane that asks.

The first tier spends the larger deficits while the lanes still offer every
tenant, so little credit is left when a refill clips it. Every report taken
costs its tenant one. Markers are weighed like the reports of their tenant
but cost nothing.

The report path gives every lane the set of tenants with a positive deficit.
A lane offers the reports and markers of its contexts round robin, and those
of tenants in this set before all others. The lane chooses on the set of two
cycles before the take, so its offer can belong to a tenant whose deficit has
just run out. With each offer the lane flags whether another of its contexts
with a report or marker belongs to a tenant in the set.

When lanes ask and none of their tenants has a positive deficit, one of them
is taken round robin. A refill starts in that cycle unless one of the
following holds.

- A lane taken in the cycle before offers for a tenant with a positive
  deficit. The lane cannot be taken in that cycle.
- A lane flags another context of a tenant in the set while the tenant of its
  offer has no positive deficit. The lane's next offer can belong to a tenant
  with credit.
- A refill started in one of the three cycles before. The lanes have not yet
  chosen on the deficits that it raised.

A refill adds twice its quantum (``rpt_quantum``, 0 counts as 1) to every
tenant's deficit and clips the sum at two quanta. It takes effect two cycles
after it starts. The refill is twice the quantum because a refill of one
quantum would let a tenant on many lanes take more than its share at small
quanta. A report taken while its tenant has no positive deficit also costs
one, and a deficit never falls below minus two quanta minus 4. Deficits are zero after reset and are not changed by a
tenant reset.

An idle tenant therefore keeps at most two quanta. Tenants whose lanes keep
offering reports share the collected reports in proportion to their quanta,
whatever the number of lanes each one occupies. A tenant that offers fewer
reports than its share has every one of them taken, and the rest of its share
goes to the others in proportion to their quanta. A tenant on one lane counts
as offering one report or marker every two cycles.

A tenant whose ring has failed or is disabled offers only its piece-end
markers. Its lanes drop its reports as they find them and count them in the
piece, so a tenant that matches on every byte takes one turn of the report
path per piece, and its contexts never wait on the report path.

Ring
~~~~

Each tenant has a ring of ``2**ring_log2`` entries (16 to 32,768) at a
64-byte aligned base. The head and the tail are 16-bit counters that wrap. An
entry goes to position ``head mod size``. The hardware advances the head as
entries are written and acknowledged. Software consumes entries up to the head
and writes the tail when it has consumed them. The ring holds ``size - (head -
tail)`` free entries, which is the tenant's write credit.

Reports of one piece enter the tenant's queue in scan order, and the queue is
written in order. The order of entries between different pieces and different
segments is free. A completion record leaves only after every report of its
segment is written or dropped, so software that reads a record may read every
ring entry up to the record's ``head`` field.

A ring burst carries up to 16 entries of one tenant and is cut at the ring end
and at 4 KiB boundaries. Its length is also limited by the tenant's credits
and by ``rpt_quantum`` (0 counts as 1). A tenant's burst is issued once it has
a full quantum queued (at most 16 entries), or once entries have been queued
for 32 cycles without a burst of the tenant. Bursts are therefore long under
load, and a lightly loaded tenant with credits waits at most 32 cycles for
its burst. Tenants with a burst
ready are served round robin, one burst per turn, so each turn moves at most
a quantum of entries. At most eight ring bursts are outstanding.

Stall and truncate
~~~~~~~~~~~~~~~~~~

A tenant is held while fewer than five entries of its report queue
(``RptQueueDepth`` entries) are free. Four of them hold the reports that the
lanes can still offer before they see the hold, and one is a margin, so the
queue never overflows. Each tenant chooses in ``RegTCtrl`` bit 1 what a hold
does to its contexts.

In stall mode (bit 1 clear) a context of a held tenant stops before its next
report, whether or not it is in the middle of an output, and resumes once
ring credits return. No report is lost, and a stopped context does not keep
the lane from offering the reports of other tenants. A tenant whose ring has
failed or is disabled is never stalled, so its stopped contexts resume and
drop their reports (see Collection).

In truncate mode (bit 1 set) a context never waits for ring credits or queue
space. The hold is checked for every report of an output, in list order,
when its lane offers it. When the tenant is held, that report and every
later report of the same output are dropped in the lane and counted in the
piece, and the context goes on with its walk at its own rate. It still reads
every list line of the output, so the node reads of a piece do not depend on
the hold. The next output is checked again from its first report, so it is
written if the hold has ended. Dropped reports never reach the report queue.
The record carries the segment's count of dropped reports and ``FlagTrunc``.

Which reports are dropped depends on when the hold begins and ends, so
verification checks the following, which hold whatever the timing.

- Written and dropped reports of a record add up to the reports of the
  segment.
- The written reports of each output are a prefix of its list in list order
  (the inline IDs, then the IDs of each list line), possibly empty or whole.
- The written reports of one piece enter the ring in scan order.
- ``FlagTrunc`` is set exactly when a lane dropped a report of the segment
  for a hold.
- A tenant in stall mode loses no report, whatever the truncating tenants on
  the same lanes do.
- A truncating tenant whose ring has no credit keeps scanning. Its pieces
  end at their own rate, so its node reads reach the walk's count for every
  segment it has sent, while records wait for the reports already queued.

After a tenant reset the tenant is held as in stall mode, whatever its mode,
from the cycle after the reset until every report that was in its report queue
at the reset has been written or counted as dropped. A report counts as
written once the OKAY response of its ring burst has come back. Contexts of
the tenant's new pieces stop before their first report, and no new report is
dropped for this hold.

A piece of a tenant that is reset while the piece runs, or that was admitted
before the reset and runs after it, drops every report that is not in its
tenant's report queue when the reset comes, in either mode, and counts it as
dropped in its segment's record without ``FlagTrunc``. A context stopped in
stall mode resumes and drops. No report of such a piece is written to the ring
after the reset (see Completion records for how software tells such records
apart).

A ring burst counts as issued before a reset when the report path committed
it, with its ring address and its entries, before the cycle of the reset. Such
a burst is written to the ring even if its address handshake on ``m_axi``
comes after the reset, and its response decides whether its reports count as
written (see Errors). Every report in the queue at the reset that is not in
such a burst is dropped and counted, and never written.

Completion records
------------------

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 15:0
     - sequence number
   * - 0
     - 21:16
     - tenant
   * - 0
     - 37:24
     - flow
   * - 0
     - 43:40
     - status
   * - 0
     - 51:44
     - flags
   * - 0
     - 63:52
     - segments of the tenant refused without a record just before this one, saturating at 4,095
   * - 1
     - 31:0
     - reports written to the ring for the segment
   * - 1
     - 63:32
     - reports dropped (truncate mode, ring error, disabled ring or tenant reset)
   * - 2
     - 15:0
     - segment length, the number of TKEEP bits set over all its beats modulo 2^32, and 65,535 when that is 65,535 or more
   * - 2
     - 31:16
     - ring head after the segment's reports

Reserved bits are zero. Every report of a segment is counted once, either as
written (its burst received OKAY and no earlier burst of the tenant failed,
with the exception for a tenant reset given in Errors) or as dropped. The
written and dropped counts are exact. One byte reports at most the IDs of two nodes and 256 list
lines (see Walk), so a segment of ``MaxSegBytes`` (9,216) bytes makes fewer
than 2^25 reports and neither 32-bit count can wrap. The head of a record with pieces is the tenant's count of
queued reports, modulo 2^16, after the piece end that completed the segment.
The head of a record without pieces is the tenant's count of written and
dropped reports when the record is built. Both count from zero after a tenant
reset and equal the ring head while the ring has no error and stays enabled.
A record with ``FlagReset`` has head 0 (see Records across a tenant reset).

.. list-table::
   :header-rows: 1

   * - Status
     - Name
     - Meaning
   * - 0
     - ``StOk``
     - scanned
   * - 1
     - ``StNoBuffer``
     - refused, no buffer block or piece record
   * - 2
     - ``StBadKeep``
     - refused, TKEEP not packed
   * - 3
     - ``StTooLong``
     - refused, longer than the maximum
   * - 4
     - ``StTenantOff``
     - refused, tenant or block disabled
   * - 5
     - ``StNotOwner``
     - refused, flow owned by another tenant
   * - 6
     - ``StNotOpen``
     - refused, flow not open
   * - 7
     - ``StFlowQuota``
     - refused, flow maximum reached
   * - 8
     - ``StImageErr``
     - refused or its pieces discarded, tenant stopped by a malformed image
   * - 9
     - ``StNoImage``
     - refused, no active image

.. list-table::
   :header-rows: 1

   * - Flag bit
     - Name
     - Meaning
   * - 0
     - ``FlagOpen``
     - TUSER open
   * - 1
     - ``FlagClose``
     - TUSER close
   * - 2
     - ``FlagGap``
     - scanned from the root after a gap
   * - 3
     - ``FlagTrunc``
     - reports dropped by a lane in truncate mode while the tenant was held
   * - 4
     - ``FlagRingErr``
     - the ring was disabled by a write error
   * - 5
     - ``FlagMigrate``
     - the segment migrated, its bridge piece ran on the old image
   * - 6
     - ``FlagReset``
     - the segment came before a tenant reset that took effect before the record was presented

Records of one tenant leave in arrival order, refused ones included. Between
tenants the order is free. A segment's record leaves when every piece has
ended, its final state has been consumed and the tenant's acknowledged report
count has reached the snapshot taken at the piece end that completed the
segment's piece count, whichever piece that was.

Records across a tenant reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tenant reset takes effect at the end of one clock cycle. With cycle A the
access phase (PSEL, PENABLE and PREADY high) of the APB write of the command
to ``RegCmd``, that is cycle A + 3, the third before the first cycle in which
``irq_o`` is high for the end of the command (with ``RegIrqEnable`` bit 0 set
and the cause clear). Ingress numbers a segment in the cycle after its first
beat is taken, so a segment whose first beat is taken in cycle A + 2 or
earlier is a segment of before the reset and keeps its sequence number. One
whose first beat is taken in cycle A + 3 or later is a segment of after the
reset, and its numbers start at 0. Ingress takes the tenant's generation
together with the sequence number, and every piece of the segment, its bridge
piece and its record carry that value.

The flow store meets a segment only once its last beat has been taken, when it
takes the segment's header, and judges it against its flow as the flow stands
in that cycle. A header taken in cycle A + 2 or earlier finds the flows of
before the reset. A header taken in cycle A + 3 or later finds every flow of
the tenant closed, also for a segment of before the reset, because the flow
store keeps one generation per tenant and cannot tell a flow that the reset
has closed from one that was never open.

.. list-table::
   :header-rows: 1

   * - First beat taken
     - Header taken
     - ``open``
     - Outcome
   * - by cycle A + 2
     - by cycle A + 2
     - either
     - judged as without the reset, the record follows the rules below
   * - by cycle A + 2
     - from cycle A + 3
     - no
     - refused with ``StNotOpen``, the record carries ``FlagReset``, no report of the segment is written or dropped (both counts 0, head 0), and the flow stays closed
   * - by cycle A + 2
     - from cycle A + 3
     - yes
     - accepted and scanned from the root, the record carries ``FlagReset`` and counts every report as dropped, and the flow is open after the reset
   * - from cycle A + 3
     - from cycle A + 3
     - either
     - a segment of after the reset, without ``FlagReset``, judged against the flows of after the reset, which are closed unless a segment has opened them since

A segment of before the reset that opens its flow and is judged before the
reset has its flow closed by the reset like any other.

Headers are taken only in frame cycles, the cycles whose number is 3 modulo 4
when the first cycle that ends with a rising edge of ``clk_i`` at which
``rst_ni`` is high is cycle 0. While no other segment is in ingress or in the
lanes (the records of all earlier segments have left), the header of a segment
of b buffer blocks (b = ceil(len / 64)) whose last beat (TLAST) is taken in
cycle T reaches the flow store in cycle T + 3 + b. It is taken in the first
frame cycle from then on, or a frame later when that frame cycle is one of
A + 4 to A + 6. The flow is therefore judged as before the reset exactly when
a frame cycle lies in cycles T + 3 + b to A + 2.

With F the last frame cycle at or before A + 2, a last beat taken in cycle
F - 3 - b or earlier is judged before the reset, and one taken in cycle
F - 2 - b or later after it. Whatever the frame, a last beat taken by cycle
A - b - 4 is judged before the reset and one taken in cycle A - b or later
after it. For a 1,500-byte segment (b = 24) these are cycles A - 28 and
A - 24.

Segments ahead of it in ingress and block releases by the lanes delay the
header, and then a segment whose last beat came earlier can be judged after
the reset too. Where that timing is not known, a record with ``FlagReset`` of
a segment without ``open`` can show either outcome, and the flow is closed
after the reset either way. For a segment with ``open``, whether its flow is
open after the reset then shows only in the outcome of the flow's next
segment.

The flow store holds a reset back while the tenant's next generation number
could still be held by a context (see Commands), that is once 255 resets of
the tenant have taken effect since the start of the last complete pass of its
background sweep. A header taken in cycle A + 3 is then still judged as before
the reset, and no other header is taken until the reset applies.

The record of a segment of before the reset carries ``FlagReset`` when its
beat 0 is first presented (TVALID high) in a cycle after the one in which the
reset takes effect. A record presented earlier leaves unchanged, even if
TREADY holds it longer, and its reports were all written or dropped before the
reset. A record with ``FlagReset`` differs from the others in three fields:

- Its written count holds the reports of its segment that went out in ring
  bursts issued before the reset and counted as written, whether their
  responses came before or after the reset (see Errors). These bursts write
  ring positions of before the reset. Every other report of the segment counts
  as dropped, whether it was still queued at the reset, found by a lane after
  it, or lost in a failed burst. The two counts add up to the segment's
  reports, as for every record.
- Its head is 0, because none of its reports is in the ring from position 0
  on.
- It never carries ``FlagRingErr``. Reports lost to a ring error before the
  reset are in its dropped count, and an error after the reset concerns only
  the ring of after it.

The other fields, ``FlagTrunc`` included, follow the rules above. Records of
one tenant keep arrival order across the reset. The tenant's records of before
the reset that are presented before it took effect come first, then those with
``FlagReset``, then the records of segments of after the reset. Software can
therefore take every record that is presented after the reset took effect and
lacks ``FlagReset`` as a record of after the reset, and only these records
tell it about the ring from position 0 on.

After two resets in a row, records of segments of before either reset that
are presented after the second carry ``FlagReset``. A record of a segment that
came between the two carries it exactly when it is presented after the second
one took effect.

The generation that tells the segments apart is eight bits wide and wraps, so
a number must not come back while a segment that carries it is in flight.
Ingress counts the tenant's segments in flight in each half of the range
(generations 0 to 127 and 128 to 255). A segment counts from the cycle in
which ingress numbers it until the second cycle after the one in which the
last beat of its record is taken on ``m_cpl``. A segment refused without a
record (see Segments and refusals) never counts. A tenant reset that would
move the generation into the other half (from 127 to 128, or from 255 to 0)
while the tenant has a segment of that half in flight in the cycle in which
the reset would take effect ends with ``CmdResetBusy`` and changes nothing:
the generation, the flows, the sequence numbers, the ring and the queued
reports stay as they were. It ends as any other command does, with
``RegCmdStatus`` and ``RegIrqStatus`` bit 0. A reset is refused only at
generation 127 or 255, so a segment can first cause a refusal at the 129th
reset after it was numbered and at the latest at the 256th, for example one
whose remaining beats the source holds back on ``s_seg``. A segment refused
with a record counts like any other. Software retries the command once that
segment's record has left, and must have written ``RegTRingTail`` after the
last reset that ended with ``CmdOk`` before it waits for that record (see
below), because the record can wait for ring credit. Every other tenant reset
is carried out as above, so a segment is taken for one of before the reset
however many times its tenant is reset while it is in flight.

Registers
---------

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``RegId``
     - RO
     - 0x494D4431
     - block identifier
   * - 0x004
     - ``RegCfg0``
     - RO
     - configuration
     - [7:0] lanes, [15:8] banks, [23:16] tenants, [31:24] contexts per lane
   * - 0x008
     - ``RegCfg1``
     - RO
     - configuration
     - [15:0] flows, [31:16] blocks
   * - 0x00C
     - ``RegStatus``
     - RO
     - 0
     - [0] initialization done, [1] command busy
   * - 0x010
     - ``RegCtrl``
     - RW
     - 0
     - [0] global enable
   * - 0x014
     - ``RegIrqStatus``
     - W1C
     - 0
     - [0] command done, [1] tenant stopped, [2] ring error (any tenant's error rising), [3] slot freed
   * - 0x018
     - ``RegIrqEnable``
     - RW
     - 0
     - [3:0] one enable per ``RegIrqStatus`` bit
   * - 0x020
     - ``RegBlkShared``
     - RW
     - NumBlocks/2
     - [10:0] shared block pool
   * - 0x024
     - ``RegRecShared``
     - RW
     - NumRecords/2
     - [10:0] shared record pool
   * - 0x028
     - ``RegPieceShared``
     - RW
     - NumPieces/2
     - [10:0] shared piece-record pool
   * - 0x030
     - ``RegCmd``
     - WO
     - none
     - [2:0] op, [13:8] tenant, [16] slot, [29:24] attach source tenant, [30] attach source slot
   * - 0x034
     - ``RegCmdHostLo``
     - RW
     - 0
     - [31:6] load source address bits 31:6, bits 5:0 read as zero
   * - 0x038
     - ``RegCmdHostHi``
     - RW
     - 0
     - [31:0] load source address bits 63:32
   * - 0x03C
     - ``RegCmdRegion``
     - RW
     - 0
     - [12:0] region base line, [28:16] region length in lines
   * - 0x040
     - ``RegCmdStatus``
     - RO
     - 0
     - [0] busy, [7:4] result of the last command
   * - 0x044
     - ``RegBadTenant``
     - RO
     - 0
     - segments with an out-of-range tenant, wrapping
   * - 0x048
     - ``RegStoppedLo``
     - RO
     - 0
     - stopped tenants 31 to 0
   * - 0x04C
     - ``RegStoppedHi``
     - RO
     - 0
     - stopped tenants 63 to 32
   * - 0x050
     - ``RegRingErrLo``
     - RO
     - 0
     - tenants 31 to 0 with a ring error
   * - 0x054
     - ``RegRingErrHi``
     - RO
     - 0
     - tenants 63 to 32 with a ring error
   * - 0x058
     - ``RegVersion``
     - RO
     - 0x00000202
     - [7:0] image format version, [15:8] register map version
   * - 0x05C
     - ``RegCfg2``
     - RO
     - configuration
     - [15:0] segment records, [31:16] piece records
   * - 0x060
     - ``RegCfg3``
     - RO
     - configuration
     - [15:0] rule-memory lines, [31:16] longest accepted segment in bytes

Per-tenant registers
~~~~~~~~~~~~~~~~~~~~

Tenant t's registers sit at 0x1000 + 0x80 t plus the offset below. Fair share
means the configured total divided by ``NumTenants``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``RegTCtrl``
     - RW
     - 0
     - [0] enable, [1] truncate mode, [2] ring enable
   * - 0x04
     - ``RegTStatus``
     - RO
     - 0
     - [0] stopped, [1] ring error, [2] active image, [3] active slot
   * - 0x08
     - ``RegTReadQuantum``
     - RW
     - 256
     - [15:0] node-read quantum (weight), 0 acts as 1
   * - 0x0C
     - ``RegTRptQuantum``
     - RW
     - 16
     - [7:0] report quantum (weight)
   * - 0x10
     - ``RegTCtxLimits``
     - RW
     - half and twice the fair share, the half rounded down (1 and 6 at full size, 3 and 12 reduced)
     - [7:0] minimum contexts, [15:8] maximum contexts
   * - 0x14
     - ``RegTBlkLimits``
     - RW
     - quarter of the fair share, total
     - [10:0] block floor, [26:16] block cap
   * - 0x18
     - ``RegTRecLimits``
     - RW
     - quarter of the fair share, total
     - [10:0] record floor, [26:16] record cap
   * - 0x1C
     - ``RegTPieceLimits``
     - RW
     - quarter of the fair share, total
     - [10:0] piece floor, [26:16] piece cap
   * - 0x20
     - ``RegTFlowMax``
     - RW
     - NumFlows
     - [14:0] open flows allowed
   * - 0x24
     - ``RegTRingBaseLo``
     - RW
     - 0
     - [31:6] ring base bits 31:6, bits 5:0 read as zero
   * - 0x28
     - ``RegTRingBaseHi``
     - RW
     - 0
     - [31:0] ring base bits 63:32
   * - 0x2C
     - ``RegTRingSize``
     - RW
     - 4
     - [3:0] log2 of the ring entries, 4 to 15
   * - 0x30
     - ``RegTRingTail``
     - RW
     - 0
     - [15:0] tail counter, a write also ends the hold of the ring after a tenant reset
   * - 0x34
     - ``RegTRingHead``
     - RO
     - 0
     - [15:0] head counter
   * - 0x38, 0x3C
     - ``RegTSlot0``, ``RegTSlot1``
     - RO
     - 0
     - [2:0] slot state, [15:8] epoch, [31:16] pinned flows, unretired segments and attached slots
   * - 0x40, 0x44
     - ``RegTSlotRegion0``, ``RegTSlotRegion1``
     - RO
     - 0
     - [12:0] region base, [28:16] region length

Software keeps the floors of all tenants plus the shared pool within the
configured total of each kind, and each cap at or above its floor. Register
values are kept across a tenant reset. Writing the ring base or size while the
ring holds unwritten reports is not supported.

A write takes effect at the end of its access phase, cycle A. Ingress checks
a beat in the cycle after it takes it, so a segment whose first beat is taken
in cycle A or later meets the new enable bits of ``RegCtrl`` and ``RegTCtrl``
at its first-beat checks, and every admission for a beat taken in cycle A or
later uses the new floors, caps and shared pools, apart from the one-cycle
delay of the pool for other tenants given in Segments and refusals. The piece
record of a bridge piece is admitted against the limits of the first cycle
after the flow store takes the segment's header, and ``RegTFlowMax`` is
compared as it stands in the second.

Counters
~~~~~~~~

Every tenant has the 64-bit event counters below in a read-only counter page.
Counter k of tenant t has its low word at 0x4000 + 0x100 t + 8 k and its high
word 4 bytes above. Offsets from 0xA8 to 0xFF of a page are unmapped. A
counter starts at zero on ``rst_ni``, is kept across a tenant reset and
wraps modulo 2^64, which at the full rate of 16 bytes per cycle takes about
80 years.

We chose 64 bits because the byte and node-read counts can grow by 7.2e9 in
a second (450 MHz times 16 bytes or 16 lanes), which would wrap a 32-bit
counter within one read interval. Software that reads a counter at any
interval sees every event as the difference of two reads.

A read of a low word returns bits 31:0 and captures bits 63:32 of the same
value. A read refused with PSLVERR captures nothing. A read of the high word of any counter returns the last capture, so a
low-word read followed by a high-word read gives one consistent 64-bit value
even while the counter runs. The capture is zero after reset.

An event enters the count of every read whose setup phase is at least three
cycles after the event reaches the counter unit. For the record counters
that event is the handshake of beat 2, the last beat of the record, on the
completion stream. Events from
different units in the same cycle, for the same tenant or not, are all
counted. Tenant stops are the exception to the fixed latency. Stops wait in
a pending set and enter one per cycle, lowest tenant first, so a stop is
counted at most ``NumTenants`` + 3 cycles after its rise. A second rise of
the same tenant's stop while its first is still pending is counted once.
That needs a tenant reset command and a new malformed image within those
cycles.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x00
     - ``RegCntSegs``
     - segments taken from the stream with an in-range tenant, recorded or not
   * - 0x08
     - ``RegCntPieces``
     - scan and state pieces cut from the tenant's segments at ingress
   * - 0x10
     - ``RegCntReads``
     - node reads charged to the tenant by the lanes
   * - 0x18
     - ``RegCntReports``
     - reports entered into the tenant's report queue, without those dropped in a lane
   * - 0x20
     - ``RegCntNoRecord``
     - segments refused without a record, added from the ``unrec`` field of each completion record
   * - 0x28
     - ``RegCntBytes``
     - segment length of every completion record with ``StOk``
   * - 0x30
     - ``RegCntWritten``
     - reports written, from beat 1 of every completion record
   * - 0x38
     - ``RegCntDropped``
     - reports dropped, from beat 1 of every completion record
   * - 0x40 + 8 s
     - ``RegCntStatus0`` to ``RegCntStatus9``
     - completion records with status s, for s from 0 (``StOk``) to 9 (``StNoImage``)
   * - 0x90
     - ``RegCntStops``
     - stops of the tenant by a malformed image, counted at the rise of its stopped bit
   * - 0x98
     - ``RegCntLoads``
     - load commands of the tenant that ended with ``CmdOk``
   * - 0xA0
     - ``RegCntLoadErrs``
     - load commands of the tenant that ended with any other result

The record counters (``RegCntNoRecord`` to ``RegCntStatus9``) are updated
when beat 2 of the record is taken on the completion stream. The sum of the
status counters is therefore the number of records sent, and segments refused
without a record reach ``RegCntNoRecord`` only with the tenant's next
record. ``RegCntSegs`` counts them at once.

Interrupts
~~~~~~~~~~

Each cause in ``RegIrqStatus`` is set by its event and stays set until
software writes a one to its bit. ``irq_o`` is the OR of the causes that are
set and enabled in ``RegIrqEnable``. It is taken from a register, so it
follows a change of either register one cycle later.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set by
   * - 0
     - command done
     - the end of every command, whatever its result (``RegCmdStatus`` gives it), so the end of a load whether it succeeded or failed
   * - 1
     - tenant stopped
     - a lane stopping a tenant on a malformed image
   * - 2
     - ring error
     - a tenant's ring error bit rising, for any tenant
   * - 3
     - slot freed
     - a draining slot's count reaching zero

A cause that is raised in the cycle its write-one-to-clear takes effect stays
set, so no event is lost. Writing a zero leaves a bit unchanged, and writes
to ``RegIrqStatus`` bits above 3 have no effect.

Slot states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Value
     - State
   * - 0
     - free
   * - 1
     - loading
   * - 2
     - ready
   * - 3
     - active
   * - 4
     - draining
   * - 5
     - failed

Commands
~~~~~~~~

Software writes ``RegCmdHostLo``, ``RegCmdHostHi`` and ``RegCmdRegion`` as
needed and then ``RegCmd``. One command runs at a time. When it ends,
``RegCmdStatus`` holds the result and ``RegIrqStatus`` bit 0 is set.

.. list-table::
   :header-rows: 1

   * - Op
     - Command
     - Effect
   * - 1
     - load
     - reads ``length`` lines from the host address into the region and makes the slot ready
   * - 2
     - activate
     - makes a ready slot the tenant's active image, the previous active slot drains
   * - 3
     - attach
     - gives a free or failed slot the region of a ready or active slot of any tenant (the attach source of ``RegCmd``), without writing it, and makes it ready
   * - 4
     - drain
     - retires a ready, active or draining slot at once, flows pinned to it take a gap at their next segment
   * - 5
     - tenant reset
     - closes the tenant's flows, clears its stop and ring error, empties its report queue, sets its head to zero, restarts its sequence numbers at 0 and drops every report of its segments in flight that no ring burst has taken yet

.. list-table::
   :header-rows: 1

   * - Result
     - Name
     - Meaning
   * - 0
     - ``CmdOk``
     - done
   * - 1
     - ``CmdSlotBusy``
     - slot not free or failed
   * - 2
     - ``CmdOverlap``
     - region overlaps a loading, ready, active or draining slot of any tenant
   * - 3
     - ``CmdBadRegion``
     - zero length, or the region runs past the rule memory
   * - 4
     - ``CmdDmaErr``
     - an image read returned an error, the slot is failed
   * - 5
     - ``CmdBadHeader``
     - the header check failed, the slot is failed
   * - 6
     - ``CmdNotReady``
     - activate of a slot that is not ready, attach from a slot that is not ready or active, drain of a slot that is not ready, active or draining
   * - 7
     - ``CmdBadOp``
     - unknown op, or tenant or attach source tenant out of range
   * - 8
     - ``CmdResetBusy``
     - tenant reset refused and nothing changed, a segment of the tenant numbered at least 129 resets earlier is still in flight (see Records across a tenant reset)

When several checks fail, the result is the first that applies of
``CmdBadOp``, ``CmdSlotBusy``, ``CmdNotReady``, ``CmdResetBusy``,
``CmdBadRegion`` and ``CmdOverlap``.

A successful load or attach gives the slot the tenant's next epoch number,
counted from 0 after reset and skipping the number of the tenant's other slot
while that slot is not free or failed. A slot counts the flows pinned to it,
its unretired segments and the slots attached to it, and it is freed only at
a count of zero, so an attach source stays in place, and its region cannot be
loaded, while an attached slot is not free. Attached slots share one region,
which is the only case where two live slots overlap. At most one slot is freed
per cycle. A segment is counted before any unpin that it causes reaches the
slot, so a segment that closes the last flow of a draining slot keeps the
slot until its record retires. A draining
slot whose count reaches zero becomes free and sets ``RegIrqStatus`` bit 3. A
migrating segment counts on both its old and its new slot until its record
retires, which follows the end of its bridge piece, so the old image stays in
place while the bridge piece reads it. The flow's pin on the old slot becomes
the segment's count there, so the old slot's count never drops to zero in
between.

The drain command takes effect at once. Segments already accepted on the slot
run to their end, and the flow store's background sweep unpins every idle flow
pinned to the slot, so the slot becomes free after its last segment retires
and one sweep pass, without waiting for traffic on its flows.

A tenant reset does not wait for the tenant's segments in flight. The pieces
of those whose header the flow store took before the reset run to their end,
scan as before and read the same node count. A segment whose header comes
later finds the tenant's flows closed (see Records across a tenant reset).
Every report of a segment of before the reset that is not in a ring burst
issued before the reset is dropped and counted in its record: the queued ones
in bulk (see Errors) and the others in the lanes, including those a lane has
found and not yet handed to the report path. Their records leave with
``FlagReset`` (see Records across a tenant reset). The ring receives no report
of these segments at a position of after the reset.

The reset leaves ``RegTRingTail`` as it is, like every register, but the
tenant has no ring credit from the cycle in which the reset takes effect until
software next writes ``RegTRingTail``. Software reads the entries of before
the reset that it still wants and then restarts the ring by writing the tail,
normally 0. No burst of the tenant is issued in between, so no entry of before
the reset is overwritten before software gives the ring back. From the write
on, the credit is ``size - (head - tail)`` modulo 2^16 as before, and none
when ``head - tail`` is a ring size or more.

Every write access to ``RegTRingTail`` ends the hold, whatever its byte
strobes and even if it leaves the value unchanged, except a write whose APB
access phase falls in the cycle in which the reset takes effect, which sets
the tail and leaves the hold. Software must therefore not write
``RegTRingTail`` between its write of a tenant reset to ``RegCmd`` and the
write that restarts the ring (for example from a ring consumer that runs apart
from the code that issues the command), because such a write would end the
hold with the credit its value gives.

Bursts issued before the reset still complete, at ring positions of before the
reset. Their entries up to the ``head`` of the last record presented before
the reset took effect are complete once that record has left. The entries
counted as written in records with ``FlagReset`` cannot be located, because
their head is 0.

Until the tail is written, the tenant's new reports can wait in stall mode,
or be dropped as held in truncate mode. Records with ``FlagReset`` can wait
too. A record whose segment's last piece ended after the reset takes its
snapshot from the tenant's queued count, which includes the new reports
queued by then, so it leaves only once they are written or dropped. Software
must therefore write the tail after every tenant reset that ends with
``CmdOk``, without waiting for the records of before the reset.

Generation numbers of tenant reset are never reused while a flow context
still holds them. A background sweep of the flow store invalidates contexts of
retired generations, and a number is not reused until a full sweep has passed
since its retirement. An epoch is compared only while the flow holds its pin,
and a pinned slot cannot be freed or loaded again, so a pinned flow's epoch
always names a live slot of its tenant. The sweep retires epochs by unpinning
idle flows of drained slots, and two live slots of a tenant never share an
epoch number. The generation and epoch widths are the ``GenW`` and ``EpochW``
fields of the configuration (8 bits each).

The outcome of each event that can meet a migration:

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - tenant reset while a migrating segment runs
     - the segment's pieces run to their end on both images and drop the reports they find from the reset on, its record leaves with ``FlagReset`` and releases both slot counts, the flow is closed and its next ``open`` pins the active slot
   * - tenant stopped while a bridge piece is parked or running
     - the bridge piece is discarded or ends with ``StImageErr`` like every piece of the tenant, and the record releases both slot counts when it leaves
   * - malformed line of the old image read by a bridge piece
     - the tenant stops as for any malformed image, the segment's record carries ``StImageErr``
   * - drain of the old slot while a bridge piece runs
     - the piece runs to its end, the slot is freed after the record retires

Errors
------

- A malformed image found by a lane stops its tenant. Its queued and in-flight
  pieces end with ``StImageErr``, its new segments are refused with
  ``StImageErr``, its records still leave in order, and ``RegIrqStatus`` bit 1
  is set. The tenant stays stopped until a tenant reset. Other tenants are not
  affected.
- An error response on a ring write disables the tenant's ring. The reports
  of the failed burst and every later report of the tenant are dropped and
  counted in their records, its records carry ``FlagRingErr``, and
  ``RegIrqStatus`` bit 2 is set. Bursts already issued when the error
  response arrives still complete on the bus, but their reports count as
  dropped whatever their own response (until a tenant reset, see below), and
  the head stays at the start of the failed burst, so no report counted as
  written lies beyond the head.
  The ring stays disabled until a tenant reset.
- Reports of a tenant whose ring is disabled by ``ring_en``, and reports still
  queued when the tenant is reset, are dropped and counted in the same way,
  without ``FlagRingErr``. So are the reports that pieces of segments of
  before a tenant reset find after it. After a tenant reset the tenant's new
  reports wait until every report of before the reset is written or dropped.
- A tenant reset clears the ring error. Ring bursts issued before the reset
  still complete, and a response that comes after the reset counts by its
  own result alone: OKAY counts the burst's reports as written and an error
  as dropped, even when an earlier burst failed before the reset. Such a
  response moves neither the new head nor the ring error. A burst's reports
  are counted once either way, because a failed burst's reports are moved
  to the dropped counts only at its own response.
- These drops are counted in bulk. A ring error, a clear of ``ring_en`` or a
  tenant reset moves the entries of the tenant's report queue, and for a ring
  error those of the failed burst and of the later bursts answered before a
  tenant reset, into the dropped counts of their segments once. That costs one step per entry, at
  most ``RptQueueDepth`` entries plus the entries of eight bursts, on a path
  of its own and never on the piece-end channel. After that the lanes drop
  the tenant's reports as they find them and count them per piece (see
  Collection), so no later report costs a step of its own. The lanes treat
  the pieces of segments of before a tenant reset the same way from the
  reset on. A tenant with a failed or disabled ring, or with pieces of
  before a reset still running, therefore takes no more of the report path
  and the completion unit than its piece ends, however many reports it
  drops, and the other tenants keep their report shares and their
  completion latency.
- An error response on an image read fails the load with ``CmdDmaErr``. The
  tenant keeps its active image.

Reset and initialization
------------------------

``rst_ni`` is asserted asynchronously and must be released synchronously to
``clk_i``. A reset clears every register to its reset value, frees every slot,
empties every queue and sets every ring head to zero. Rule memory and ring
contents are not cleared, but no slot refers to them after reset, so images
must be loaded again.

While ``rst_ni`` is low, TREADY, AWVALID, WVALID, ARVALID, BREADY, RREADY and
the completion TVALID are low and PREADY is low. After release, registers
respond at once, and TREADY stays low until the initialization sweeps of the
flow store, the buffer, the scheduler and the completion unit have ended,
which ``RegStatus`` bit 0 shows.

``rst_ni`` is the ARESETn of ``m_axi``. The AXI slave is reset together with
the block, so no response of a transaction issued before the reset reaches
the block after it. The block relies on this. Each channel uses one fixed ID,
so a late response would be taken for one of a new transaction, and a slave
still waiting for the W beats of an accepted burst would take the first new
beats for it. A reset abandons every outstanding transaction. Ring entries
written before the reset and records not yet sent are lost, and software
restarts every ring from head 0.

A tenant reset (see Commands) restarts one tenant and leaves the others
running. Its effect on the tenant's records is given in Records across a
tenant reset.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - Where requests meet
     - Outcome
   * - segments of one flow
     - take effect in stream order: offsets, open, close, gaps and state hand-off follow arrival order
   * - a final state and a later gap, close or re-open of its flow
     - the state is discarded and the next member starts from the root
   * - two final states for one flow
     - each goes to the member that follows its own segment, never to another
   * - reports of one piece
     - enter the ring in scan order
   * - reports of different pieces or segments of one tenant
     - order free, every report before its segment's record
   * - records of one tenant
     - arrival order, refused records included
   * - records of different tenants
     - order free
   * - reports of different tenants
     - each tenant's ring is its own, the interleaving of their bursts is free
   * - software tail write and a hardware ring write
     - credits follow the latest tail written
   * - two commands
     - run one at a time in write order, a write while busy is refused with PSLVERR
   * - a load and live slots of any tenant
     - the overlap check sees slot states at the command's start, a load never writes a region that any non-free slot holds
   * - lane reads and load writes on one bank half
     - reads first, a load write reaches its half at most 18 cycles after it is taken
   * - lanes on one bank half
     - round robin across lanes with a priority lane that changes every 8 cycles, one read per half per cycle, a lane's oldest waiting read granted within 8 x NumLanes + 3 cycles of its first offer
   * - ingress writes and lane fetches on one buffer bank
     - they take turns, a write waits at most 1 cycle and a fetch at most 2 x NumLanes - 1 cycles from the cycle the buffer takes it
   * - record indices
     - an index is reused only after its record has left and its final state was consumed
   * - buffer blocks
     - a block is reused only after every piece that reads it has released it
