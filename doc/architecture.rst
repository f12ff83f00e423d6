Kennet-FMI architecture
=======================

Kennet-FMI takes batches of reads from 16 host rings, searches each read in a
bidirectional FM-index held in board DRAM, and writes intervals, SMEMs and
located reference positions back to host memory. The engine runs in one clock
domain (480 MHz, 2.083 ns) with one synchronous active-low reset. What the host
and the DRAM see is fixed in the Kennet-FMI interface specification; this
document describes how the units divide the work and the contracts between
them. The port lists in ``rtl/`` are the definitive form of each contract.

Units
-----

.. code-block:: text

                 s_axil                         m_axi_host (256-bit)
                   |                                  |
               +--------+   rings, index   +-----------------------+
               | kn_host|----------------->|        kn_dma         |
               +--------+                  +-----------------------+
                   ^  irq                    | descriptors  ^ writes
                   |                         v   reads      |
               +--------+  errors    +---------+  summaries +--------+
               | kn_err |<-----------| kn_rdec |----------->| kn_ret |
               +--------+            +---------+            +--------+
                                          | start streams        ^
                       +------------------+-----------------+    | summaries
                       v                  v                 v    | records
                 +------------+    +------------+    +------------+
                 | kn_cluster | .. | kn_cluster | .. | kn_cluster |  (4)
                 |  kn_ctx    |    |            |    |            |
                 |  kn_kmer   |    |            |    |            |
                 |  kn_occ    |    |            |    |            |
                 |  kn_ocache |    |            |    |            |
                 +------------+    +------------+    +------------+
                       |  line reads (port = XOR fold of line address)
                 +----------+ +----------+ +----------+ +----------+
                 | kn_mport | | kn_mport | | kn_mport | | kn_mport |
                 +----------+ +----------+ +----------+ +----------+
                   m_axi_mem0   m_axi_mem1   m_axi_mem2   m_axi_mem3

=========== ===== ================================================================
Unit        Count Job
=========== ===== ================================================================
kn_host     1     AXI4-Lite registers, doorbells, interrupt, counters, contig writes
kn_dma      1     Host AXI4 master: descriptor fetch, read fetch, result writes
kn_rdec     1     Descriptor checks, base decoding, context dispatch
kn_cluster  4     Wrapper: kn_ctx, kn_kmer, kn_occ, kn_ocache, response routing
kn_ctx      4     512 search contexts, event pipeline, count and SMEM algorithms
kn_kmer     4     12-mer table lookups
kn_occ      4     Bucket requests, popcount, bidirectional update, LF step
kn_ocache   4     64 KB bucket cache, two banks, 64 MSHRs
kn_mport    4     DRAM port: request arbitration, 256 ARIDs, return routing
kn_ret      1     Epoch table, result placement, write accounting, completions
kn_err      1     Error capture, ring faults, abort sequencing
=========== ===== ================================================================

Every size is a parameter of ``kn_top``: ``CLUSTERS`` (4), ``CONTEXTS`` (512),
``LIST_DEPTH`` (64), ``RESEED_DEPTH`` (4 pending re-seed searches per context),
``LINES`` (1024 cache lines of 64 bytes), ``MSHRS`` (64), ``PORT_IDS`` (256),
``WALKS`` (512), ``EPOCHS`` (128) and ``CONTIGS`` (16384).
The tests also run small sizes (four contexts, eight IDs, two MSHRs) to reach
full queues and exhaustion quickly.

Handshakes and flow control
---------------------------

Every ``valid``/``ready`` pair follows the AXI rule: once ``valid`` is high,
it and the payload hold until ``ready``; ``ready`` may depend on ``valid``.
Ports documented as *never stalled* have no ``ready``: the receiver accepts one
item per cycle per lane.

Requests may wait, responses never wait on requests. A request is issued only
when its response has space reserved for it: a context's step result lands in
its own entry, a 12-mer return in a credit-limited queue, a fill in the
cluster's fill queue. RREADY on a DRAM port falls only when the destination
cluster's fill queue for that port is full, and that queue drains without
waiting for any request. A context that cannot issue is parked and retried.

Busy and idle
-------------

Every unit that can hold work has a ``busy`` output, and ``kn_top`` gathers
them into ENGINE_IDLE (register STATUS). A unit's ``busy`` comes from a
register that is loaded every cycle with what the unit holds in that cycle
(queue counts, pipeline valids, open reads and slots), so it is exactly one
cycle late. A wrapper (kn_cluster, kn_rdec, kn_ret, the walk engine) only ORs
the registered ``busy`` of its parts with its own glue terms, and registers
the glue terms the same way, so no path has two registers. ``kn_top`` does
the same for the streams it carries between units (line requests, summaries,
records and finished walks). Every term then describes one and the same
cycle. ENGINE_IDLE itself is registered once more, because it gathers from
the whole die, so it is high in cycle c + 2 exactly when every term was low
in cycle c.

Because every term has the same age, a transfer between two units cannot
show a false idle. In the cycle of the transfer the sender still holds the
item, and its ``busy`` (or ``kn_top``'s stream term) covers it; in the next
cycle the receiver holds it. Had the terms different ages, a sender with no
lag and a receiver one cycle late would both read low in the cycle after the
transfer. For example, when ``kn_rdec`` hands the last beat of a read to
``kn_ctx`` in cycle 10, ``kn_ctx`` counts the beat in cycle 10 and the
context it takes from cycle 11 on. Both are read two cycles later, so
ENGINE_IDLE stays low in cycles 12 and 13.

Work only starts with a register write. A ring with a descriptor to fetch
counts in ``kn_dma``'s ``busy`` from the cycle after its doorbell is
written (the cycle in which the new producer index shows), so ENGINE_IDLE
falls three cycles after the doorbell. The host interface can decide the
next write two cycles after the doorbell, so an index write there is still
accepted. It takes effect a cycle before the
fetch can open its epoch, and nothing reads the index before the descriptor
has come back from host memory. When the engine empties, ENGINE_IDLE rises
two cycles later.

``kn_mport`` and the walk banks also count the request or walk they accept
in that cycle, so that a low ``busy`` still means that the unit is empty in
the same cycle, which their checkers and proofs assert. The result writer's
glue and ``kn_ctx`` do the same for their inputs.

Each cluster takes the index fields (bucket, 12-mer and sample bases, sample
shift, PRIMARY, the C counts and the text length) from a register copy of its
own in ``kn_top``. The copy is a cycle behind the host's register, which no
job sees, because index registers change only while the engine is idle.

Memory request tags
-------------------

Each line read carries a 13-bit tag that the port returns with the data.
Bits 12:11 name the kind, bits 10:0 the index.

=========== ======= =============================================================
Kind        Code    Index
=========== ======= =============================================================
MSHR        0       MSHR number in the cluster's cache (fills the cache)
DIRECT      1       Requester slot of a direct bucket read (never fills)
KMER        2       ``{context, entry}``: entry is the 16-byte slot in the line
SAMPLE      3       Walk slot and half of a sample read (locate)
=========== ======= =============================================================

A requester slot is ``{walk, id, half}``: ``walk`` is 1 for a walk slot and 0
for a context, ``id`` is the context or walk number, and ``half`` tells the two
bucket reads of one extension step apart (0 for the bucket of x-1, 1 for the
bucket of x+s-1; a step that needs one bucket uses half 1). Its width is
``$clog2(CONTEXTS) + 2``. Responses leave the cache on lane ``id[0]``.

Cluster
-------

A cluster takes a read start stream from ``kn_rdec``, sends summaries and
records to ``kn_ret``, and sends its line reads to the four ports on one
stream per port. The port of a line is the XOR of the line address's 2-bit
groups (``KN_PORT_FOLD``), so buckets spread evenly over the ports. The
cluster queues its reads by port itself, and each port takes round-robin
from the four clusters' streams for it, so a read already queued for a busy
port never holds up the cluster's queued reads for the other ports. Ahead
of the queues the same holds: every requester (a context or a walk) has at
most one step, LF step or side read waiting for issue, and every structure
that holds such work keeps a place for each requester it serves and is
picked per port, so a port that stops taking reads stops only the work that
needs it. The occurrence unit reserves a place in a port queue for every
lookup it picks, while the request path's ``port_open`` says the port has
room, so a lookup never waits for a port once it is picked.
Summaries, records and finished walks pass
register slices at the top, and a summary is held while
a record of its context is still in the record slice, so the result writer
never sees a summary ahead of its records. The top level tells the cluster
a cycle after the result writer has taken a summary, and only then is its
context freed. A record of the context's next read therefore never meets
the summary in the slices, where it would pass for one of the summary's own
records. Returns come back on one input per port into a fill queue of its own.

Each unit inside the cluster drives ``busy`` from a register that it loads
every cycle with its own busy term, so ``busy`` follows the unit's state one
cycle late. The cluster ORs those outputs with one register of its own terms
(the direct-read event backlog), so the cluster's ``busy`` also lags by
exactly one cycle and no path carries two such registers. Because every
unit lags by the same cycle, a hand-off from one unit to the next never
shows a cycle in which both look idle.

Request path (kn_cluster_req)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The request path keeps one queue per port (``PORT_QUEUE_DEPTH``, default 20)
and takes up to two reads a cycle on two paths. Path 0 carries the reads of
cache bank 0 and path 1 those of bank 1. The 12-mer and sample reads share
both paths. A side read takes a path that has no bank read, or one whose
bank read went while a side read waited, and the turn comes back to the bank
once a side read has taken the path, so a bank read waits at most one cycle
in two.

Each port counts its places as queue entries plus reservations. The
occurrence unit reports the places of each cycle's picks in ``rsv_count`` a
cycle later (0 to ``KN_PICK_PLACES``, 6), and they join the count in the
next cycle. ``port_open`` is a register per port, set for the next cycle
while that cycle's count plus 2 x ``KN_PICK_PLACES`` stays within
``DEPTH - 1``. The two cycles cover the picks of the cycle that reads the
bit and those of the cycle before, which are not counted yet. With 20 places
a port is open up to a count of 7, and picks never take the last place. The
read that a lookup may make later (MSHR or DIRECT) then always lands in a
place of its own, and a lookup that ends without a read (a hit or a merge)
gives its place back through its bank's ``rel_valid``.

A side read enters port ``p`` only while the count plus ``rsv_count``
stays within ``DEPTH - 1``, which always holds while the port is open, and
at most one side read enters a port in a cycle. For example, a port that
counts 7 places is open. The occurrence unit picks 6 places in each of two
cycles, and a 12-mer read enters in the second cycle, when ``rsv_count``
shows 6. The count is then 14 and then 20, and the port is closed from the
second cycle on.

The 12-mer unit and the walk engine drive one stream per port. Each stream
ends in a hold register of its own, whose ready is a register, so a stream
takes at most one read every two cycles. Ports with a held read that fits
are served round robin, and on each port the two sources take turns. How
many side reads go depends only on how many ports have one, so a bank's
ready depends only on registers, ``rsv_count`` and its own valid. A side
read for a port that takes no reads waits alone (``test-rsv-side-held``).

A slow port is shared between the two kinds. Without a rule, side reads
that alone keep a port busy would take every place above the open limit,
and the port would never open to picks. The occurrence unit therefore
reports ``picks_waiting``, a register per port that is set when a list head
or the aged slot needed the port in the cycle before while it was closed.
The request path holds the bit until the port opens. While it is held, a
side read enters only where the port stays open after it (the count plus
``rsv_count`` plus one within the open limit), unless the port has credit.
The credit counts the places that picks took while a side read waited or
was offered, at most 2 x ``KN_PICK_PLACES``, and each side read that enters
spends one. For example, a port at 19 places with picks and 12-mer reads
waiting drains to 7 with no side read entering, opens, and takes 12 places
of picks in two cycles. Those 12 places become credit, so the next 12 side
reads enter as places free up, and the port then drains again for the
picks.

Both waits are bounded in reads that the port takes from this cluster's
queue, because a port that takes nothing holds both kinds (the interface
specification, "Held DRAM port", gives the bounds). The DRAM port serves
the four clusters in turn, so at the port itself a bound can stretch to four
times as many reads. A port whose picks wait opens within
4 x ``KN_PICK_PLACES`` + 3 of its reads, which covers the drain from a full
queue to the open limit and the side reads of a full credit. A held side
read enters within 4 x ``KN_PICK_PLACES`` + 6 of its port's reads, two
drains with the other source's turn between them. The request
path's checker asserts both bounds, beside the 16-cycle bound of a side read
with room. On a port that takes a read in three cycles and gives every
fourth to this cluster, this is about 300 cycles, far longer than before,
which is the price of the picks' share.
With every port ready on 15% of cycles, picks take 519 to 588 places of a
port and side reads 627 to 684 while both wait (``test-creq-full``).

A read is written into its port queue a cycle after its handshake, from a
register, while its place counts from the handshake on. Every port queue
leaves through a skid buffer, so ``m_port_valid``, ``m_port_line``,
``m_port_tag`` and the ready seen inside the cluster are registers, and
``kn_mport``'s arbiter never reaches the queue pointers. Two direct reads can
leave in one cycle while the direct-read counter takes one event a cycle
from a cluster, so a second event waits in a backlog count that drains one
a cycle.

====================== ===== ==================================================
Port                   Dir   Meaning
====================== ===== ==================================================
port_open              out   per port: this cycle's picks may take up to
                             ``KN_PICK_PLACES`` places
rsv_count              in    per port, 3 bits: places picked the cycle before
picks_waiting          in    per port: a lookup waited for the closed port the
                             cycle before
rel_valid/port         in    per bank: a held place is given back without a
                             read
s_cache_*              in    per bank: a line read, always into a held place
s_kmer_*, s_sample_*   in    per port: side reads of lines of that port
m_port_*               out   per port: the line-read stream to ``kn_mport``
====================== ===== ==================================================

Fill path (kn_cluster_fill)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port's returns land in a four-entry fill queue, and the queue heads
are steered by tag to one of the cache's two fill inputs, to the 12-mer
unit (KMER) or to the walk engine (SAMPLE). Cache input ``b`` takes the
MSHR returns of bank ``b`` (bit 0 of the MSHR number) and the direct
returns of lane ``b`` (bit 1 of the slot). A direct return never enters a
bank, so it is steered by the lane that will answer it rather than by the
bank that read it, and each lane's direct buffer then has one writer. Each
cache input and the 12-mer unit take their lines from a register slice,
and the queue that feeds each slice is picked a cycle ahead into a
register, so the 512-bit select comes from a flop. Two lines from two
different queues can enter the cache in one cycle. A queue whose head
leaves in a cycle is not picked for the next one, because its new head is
not known yet, so one queue alone gives a line every other cycle. The walk
engine never stalls a sample line, so its round-robin choice goes straight
into an output register.

Read start stream
~~~~~~~~~~~~~~~~~

A read arrives as one beat per word of 32 bases. Word ``w`` carries bases
``32w`` to ``32w+31``; base ``j`` of the word is in bits ``2j+1:2j`` with the
codes A=0, C=1, G=2, T=3, and bit ``j`` of ``nmask`` is 1 when that base is N
(its code is then 0). Beats are sent for words 0 to ``ceil(len/32)-1`` in
order, with ``last`` on the final one. The job, epoch, ring, read index,
length, minimum length, cap, re-seed length and re-seed width hold for all
beats of a read. The cluster
allocates a context on the first beat and holds ``ready`` low while it has
none free; ``free_count`` reports its free contexts so that ``kn_rdec`` can
balance the clusters. Bases past the length in the last word are zero.

Contexts (kn_ctx)
~~~~~~~~~~~~~~~~~

Contexts live in RAMs: state (1R1W), the read with its N mask, a step-result
array that only the response path writes (banked by context parity), and the
interval list in two one-port banks by context parity. An event names one
context: start, 12-mer return, step return or retry. Each cycle the pipeline
takes one event, reads that context's state, result and one list entry,
decides the next action, writes back, and issues at most one request. A
context has at most one event in the pipeline and at most one request
outstanding, so the pipeline needs no forwarding between events.

Count jobs take the 12-mer seed of the last twelve bases from ``kn_kmer``,
then run backward steps to the first base, stopping early when the size
reaches zero. A pattern shorter than twelve starts from the one-base interval
of its last base, which the C registers give without an access. The summary
payload is ``{s, l, k}`` (bits 119:80, 79:40, 39:0), all zero when the size
reaches zero.

The unit is split into ``kn_ctx`` (allocation, the 12-mer return queues, the
result and list banks, the state RAM and the stages), ``kn_ctx_event`` (the
step-return and retry queues and the registered pick), ``kn_ctx_read`` (the
read store), ``kn_ctx_prep`` (the decision's inputs and the one-base
intervals), ``kn_ctx_decide`` (the decision) and ``kn_ctx_issue`` (the
request queues, with ``kn_ctx_payload`` inside it unpacking each request's
payload from the registered new state). The 12-mer request queue is a two-entry skid buffer, so its
port comes from a register with the latency of a FIFO. The pipeline has six stages. S0 picks an event, one arbiter per parity,
and registers the pick. A read stage addresses the state and result RAMs. S1
finds the read word and list entry the event needs and S2 reads them. S3
prepares what the decision needs (window bases, N flags, the 12-mer value,
length, count and index arithmetic) and merges a start event's fields into
the state, and S4 decides. The state, list and request writes are registered
after S4. A list bank is read at S2 and written after S4, three cycles
later, and events alternate parity, so a bank never sees a read and a write
in one cycle. A step goes to ``kn_occ`` straight from the registered new
state when no older request waits. The 12-mer return queue is split by
context parity.
The read store keeps even and odd words in separate RAMs, so every event sees
a 64-base window with its N mask. A request whose queue is full is kept in
the context's state and retried through the retry queue, which also carries
the SMEM passes' internal continuation steps. SMEM and locate records go out
before the read's summary, and the summary waits until every record of the
read has been accepted, so the result writer always sees a read's records
first. The SMEM and locate summary payload carries the number of SMEM
records in bits 15:0.

An event of a dropped ring (an aborted or faulted ring), looked up by the
read's ring at S1, reaches S3 as a retry of a parked ABORTED summary with a
zero payload, so the context issues nothing more and is freed when that
summary is accepted. Every event kind takes this path, so a context stops at
its next event, after its one outstanding request has answered.

A context is freed a cycle after the result writer has taken its read's
summary. The result writer counts each read's records per context until the
summary comes, and a summary can wait there for thousands of cycles behind
locate records when the walk queues are full. Freeing the context earlier
let its next read send a record that reached the result writer first and was
counted in the previous read's summary.

Re-seeding
^^^^^^^^^^

Re-seeding lives entirely in the context state, so the pipeline, the
queues and the step path are the same as for the first round. A context
keeps the read's re-seed length and width with its other read fields, and
adds the search's minimum interval size m, a round bit (first round or
re-seed), the anchor at which the first round resumes, the flag of the
record being emitted, the RESEED_OVERFLOW flag and the pending store. The
store is a shift queue of ``RESEED_DEPTH`` entries (4 by default) with a
count, and each entry holds the middle of a qualifying SMEM (9 bits) and its
size (16 bits). A start event clears all of it and sets m to 1. These fields
take the state word from 492 to 649 bits a context.

Every stop and death test of the SMEM passes and of the count job is one
comparison of the response size with m. S3 forms it and registers it in place
of the old zero test, so S4 sees one bit as before. The size has 40 bits and
m at most 65,536, so S3 tests the upper 23 bits for zero and compares the low
17. With m = 1 it is the zero test, which is why the count job and the first
round behave exactly as in release 1.0. A 12-mer return below m sends the
anchor back to a one-base start, as an absent 12-mer does.

S3 also prepares the re-seed test of the SMEM that the event may emit: the
list entry when the backward pass reaches the read start or an N, the
candidate otherwise. The SMEM qualifies when the read has re-seeding on, the
round is the first, its length reaches the re-seed length and its size is at
most the width. S3 passes the qualifying bit, the middle ``(start + end) / 2``,
the size, the size plus one, and the head entry's size plus one. When S4
emits a reported SMEM with the qualifying bit set, it appends the entry to the
store, or sets RESEED_OVERFLOW when the store is full.

When a backward pass ends, S4 takes the head of the store, if there is one.
The anchor becomes the entry's middle, m its size plus one and the round
re-seed; on the first entry after a first-round anchor the next first-round
anchor is saved. The context then goes through the anchor phase as every
anchor does, which also clears the containment test. When the store is empty
at the end of a re-seed search, the first round resumes at the saved anchor
with m = 1. A re-seed anchor lies inside its SMEM, so it is never an N and the
fragment start stays as it is. An emission and the end of the pass can fall
in one event, and the entry is then appended and taken at once. The read ends only from the anchor phase of the first round,
which is reached only with an empty store.

Records carry RESEED from the record flag, which S4 sets with the record
from the round bit, since the round may change in the same event. The
summary carries RESEED_OVERFLOW in flag bit 3 for SMEM and locate jobs. An
error, an abort or a reset drops the store with the context. The bound
checker follows the store through the state writes: the count never exceeds
``RESEED_DEPTH``, every entry that leaves starts a re-seed search at its
middle with its size plus one, and a summary with status OK finds the store
empty and the first round current.

12-mer unit (kn_kmer)
~~~~~~~~~~~~~~~~~~~~~

A request names a context and the 24-bit value of twelve bases, first base
most significant. The entry lies at ``cfg_kmer_base + 16 * value``, so the
line address is that byte address divided by 64 and the entry is slot
``value[1:0]`` of the line.

The unit takes one lookup a cycle. Its ready is a register, because a
context has at most one lookup in the unit and the store always has its
place. Two stages work out the line and its port, and the read then waits
in a ready store of ``CONTEXTS`` entries, indexed by context, on the list of
its line's port. Each list head leaves through a skid buffer of its own onto
that port's stream, so a port that takes nothing holds up only the lookups
that need it. The return queue has ``CREDITS`` entries (32), and each port
owns a quarter of them: a read takes one of its port's credits when it
leaves the store, and the credit comes back when the context takes the
interval. A line return therefore never waits, and a port whose reads never
come back can fill only its own quarter. ``CREDITS`` must be a multiple of
four. Because this ready never falls, the 12-mer queue in ``kn_ctx_issue``
drains every cycle and never holds a request for one port ahead of another.
A return carries ``{s, l, k}`` and a status: MEM_ERROR on SLVERR or DECERR,
FORMAT_ERROR when the entry's reserved byte is not zero, OK otherwise.

Occurrence unit (kn_occ)
~~~~~~~~~~~~~~~~~~~~~~~~

A step request names a context, a direction (0 backward, 1 forward), a symbol
``c`` and the bi-interval ``(k, l, s)``. A forward step is a backward step on
the swapped interval ``(l, k, s)`` with the complement symbol ``3 - c``, and the
result is swapped back. The unit needs all four counts at ``x - 1`` and
``x + s - 1`` with ``x = k`` after the swap. Row ``r`` lies in bucket
``r >> 7`` at offset ``r & 127``; its line address is
``(cfg_bucket_base >> 6) + (r >> 7)``. Position ``-1`` has zero counts and
reads no bucket. When both positions fall in one bucket the step makes one
lookup (half 1); otherwise two (half 0 and half 1). Lookups go to the cache
port of their bank (line bit 0); the two lookups of a step may go in either
order or cycle.

The cache returns each line on lane ``id[0]`` of the slot, so both halves of
a two-bucket step reach the same lane, one after the other or in the same
cycle's order of arrival. The first half waits in that lane's partial buffer
(four 40-bit counts per context) with a write-to-read bypass; the second
combines. A lane counts the positions of one bucket per cycle and finishes
at most one step per cycle. Its result goes to the context on the same lane,
never stalled: ``{s, l, k}`` of the extension by the requested symbol, and a
status (OK, MEM_ERROR on SLVERR or DECERR in either half, FORMAT_ERROR on a
line whose reserved bits are not zero). The arithmetic is in the
specification's "Index" section, "occ and the bidirectional update".

An LF request names a walk and a row ``r`` (never PRIMARY, because the walk
engine ends the walk there). The unit reads the bucket of ``r`` and returns
``LF(r) = C(c) + occ(c, r)`` with ``c`` the symbol at ``r``, on lane
``walk[0]``.

Steps and LF requests enter through separate request paths, and every stage
behind them runs without stalls. A step (``kn_occ_step``) takes three stages
to find both rows, their lines and the sentinel term, writes the step table
of its lane and then waits in a ready store (``kn_ready_lists``) with one
list per port. A context has at most one step in the unit and the store has
an entry for each context, so the step ready is a register that never looks
at a port. A one-bucket step joins the list of its line's port. A two-bucket
step joins the list of a port that is closed while its other port is open,
or else its high line's port. LF requests arrive on two lanes, lane ``b``
from walk bank ``b``, and each lane (``kn_occ_lf``) takes one a cycle. An LF
request takes three lighter stages to find its line, writes the LF table of
response lane ``b`` and joins the lane's own store, which has one list per
cache bank and port. Its ready is a register too.

Each cache bank takes one lookup a cycle (``kn_occ_pick``). A bank picks
round robin among the four step heads whose high line lies in the bank and
the eight LF heads of both lanes for the bank, and it offers a head only
while every port that the head needs places on is open. The request path
drives ``port_open`` from a register: a port is open while its count leaves
room for two cycles of picks at ``KN_PICK_PLACES`` (6) each, the picks of
this cycle and those of the last cycle, which the count has not reached yet.
Six covers the worst cycle on one port: a two-bucket step with both lines
on that port from each bank, and the aged slot below. The pick takes its
places at once and reports them a cycle later on ``rsv_count`` (three bits a
port). The banks therefore never look at each other, and no decision of one
bank waits for the other's.

A two-bucket step is picked whole by its high line's bank, which takes the
places of both halves. Its low half then waits in that bank's pending
register for the low line's bank, which sends it without looking at room.
Sends that need no place (pending halves and the aged slot's halves) go in
turn ahead of the heads, but the cycle after such a send goes to the heads,
and two-bucket heads take each pending register in turn. A two-port head
whose own port is open while its other port is closed moves to the other
port's list, so a split step always waits in the list of a port that cannot
take it and holds up nothing behind it.

A step that has waited ``AGE`` cycles (32 to 40, counted in ticks of eight)
leaves its list for the cluster's one aged slot when the slot is free. The
slot takes each of its step's places as that port opens, ahead of the picks
(the headroom covers both), holds them, and sends the step once it holds
them all. Its places are the only ones not taken by a pick, and they are
consumed by the step's reads. While the slot is taken, other old steps wait
in their lists. For example, with port 0 held, steps split between ports 0
and 2 wait in port 0's list without holding places. Only the slot may hold
a place on port 2, and the lookups for port 2 go on.

Every place ends in exactly one release (``rel_valid`` after a hit or a
merge) or one consumption (its read enters the port queue). Nothing in the
unit is in order across ports and no credit is shared between ports, so a
port that takes no reads stops only the lookups that need it. The head of a
list is picked within a bound while its ports stay open and its banks take
lookups (the interface specification, "Held DRAM port"), and the unit's
checker asserts it in every test that binds it.

A pick goes in only while the bank's two-entry skid buffer can take it, and
the skid buffer's output is the lookup port of the cache bank, which takes a
lookup whenever its own credits allow.

================================ ==============================================
Register                         Contents
================================ ==============================================
``above_reg`` (per bank)         round-robin pointer of the bank's heads
``valid_reg``, ``id_reg``,       pending low half picked by one bank, to be
``line_reg`` (per bank pair)     sent in the other or the same bank
``priority_last_reg``            the bank's last cycle was a send without
                                 places
``slot_*_reg``                   aged slot: step, places held, halves sent
``tick_reg``                     age ticks of eight cycles
``rsv_count_reg``                places picked per port, driving ``rsv_count``
``picks_waiting_reg``            ports that a list head or the aged slot
                                 needed while closed, driving
                                 ``picks_waiting``
================================ ==============================================

For example, with ``DEPTH`` 20, port 1 counts 6 places and port 3 counts 9.
Port 1 is open (6 + 12 is at most 19) and port 3 is closed. The step head of
port 1's list needs line 40 (bank 0, port 1) and line 45 (bank 1, port 3),
so it is not offered and moves to port 3's list, where it waits behind
nothing that port 1 could take. LF heads for port 1 go on in both banks. When
port 3's count falls to 7 it opens, and the step is picked with both places
in one cycle if port 1 is still open, or goes through the aged slot after
32 to 40 cycles if the two ports keep missing each other.

Paired LF requests
^^^^^^^^^^^^^^^^^^

Walks woken by one fill often ask for rows of one bucket in the same cycle.
When both lanes take an LF request in one cycle and both rows lie in one
bucket, the two become one lookup, as the two positions of a search step do.
The carrying lane's request takes both offsets, and the other request makes
no lookup, so the cache sees one lookup with the carrier's slot. The
carrier's response lane counts both positions and answers the carrier on its
own lane. The partner's answer crosses to the other lane through a crossing
queue of ``CROSS_DEPTH`` places (16), and leaves in the first cycle in which
that lane has no answer of its own, because answers are never stalled. A
pair is formed only while the crossing queue has a place for it, and the
two requests otherwise go as separate lookups. A turn bit names the carrier
and flips after each pair, so both response lanes carry about as many.
The pair is one entry of the carrier's store, with one place and one
release or consumption, and the partner needs no place of its own.

For example, walks 6 and 9 offer rows 1,000 and 1,010 in one cycle. Both lie
in bucket 7, at offsets 104 and 114. If the turn bit names lane 0, the
lookup carries slot ``{1, 6, 1}`` and both offsets. Lane 0 answers walk 6
with ``LF(1000)``, and ``LF(1010)`` for walk 9 crosses to lane 1.

=================================================== ======== ====== =====================
Figure                                              Measured Target Make target
=================================================== ======== ====== =====================
LF requests taken a cycle, two offered, banks ready 2.000    1.4    ``test-occ-lf-rate``
=================================================== ======== ====== =====================

Bucket cache (kn_ocache)
~~~~~~~~~~~~~~~~~~~~~~~~

Two banks interleaved on line bit 0, each taking one lookup a cycle, each a
single in-order pipeline: a fill enters at the tag stage like a lookup, writes
its tag there and its data one stage later, so a hit that passed the tag stage
before the fill reads the old data and one after it sees the new tag. A slot
of the pipeline carries a fill, a lookup or both, the fill first, and the
fill reads its set's row from a second copy of the tag file, so a fill costs
no lookup its cycle. A fill's line write waits in a four-entry queue while
hits hold the single data port, and a hit of a way with a write pending
takes the line from the fill buffer. Tags are four-way set associative
in 1R1W files; valid bits are flops that ``invalidate`` clears in one cycle.
The data array of a bank is single-port (256x256 macros).

A miss merges into the MSHR that holds its line, or else allocates one of the
``MSHRS``. Targets are chained through a next pointer per requester slot, so a
merge never fails while the line is in flight. A miss that finds no MSHR for
its line goes as a direct read (tag DIRECT) when no MSHR of its bank is free
that it may take: a walk lookup may take any free MSHR, while a search
lookup allocates only while more than ``RESERVE`` (default ``MSHRS/8``, 8 of
a bank's 32) are free, so the last ones stay for walks, whose groups share
lines. Merges are always allowed. A walk miss that finds no MSHR free is read
directly too. Letting it wait for an MSHR instead, holding only its walk slot
and no place, was measured again on the build with shared fill slots
(``make test-top-target-locate``): 0.1299 positions a cycle and 21.4 DRAM
reads a position, against 0.1365 and 23.7 for direct reads, so direct reads
stay. The bucket cache document gives merges and direct reads of both. Direct reads never fill, so a line in flight has at most one MSHR and a
fill never meets its own tag in the set. A line whose reserved bits are not
zero, or whose read ended in SLVERR or DECERR, is never filled, and every
target gets an error response.

Each bank sends its own line reads (``m_mem[0]`` and ``m_mem[1]``), so the
cache issues up to two a cycle, one per bank. Every lookup arrives with a
place that ``kn_occ`` reserved in the cluster's request queue for the port
of its line. The place is used by the lookup's line read, or given back
(``rel_valid``) after a hit or a merge, exactly once, so a bank never waits
on a port queue. A lookup waits in its bank's input register only for a
fill that takes the tag stage or for the bank's hit-queue and read-queue
credits.

Responses pass a 2x2 switch that steers them by ``id[0]`` of the slot onto the
two lanes to ``kn_occ``; the lanes are never stalled.

As built, each bank owns half of the MSHRs (bit 0 of an MSHR number is the
bank), so targets, fills and walkers never cross banks. The bank pipeline has
four stages (tag, compare, data, output); the tag macros have no write mask,
so a fill rewrites its set's tag row in the compare stage and the compare
stage forwards that row to the operation behind it. The targets of a
returned line are answered by a walker beside the pipeline, one a cycle, from
an eight-entry fill buffer per bank, whose entry is freed once its line is
written and its last target has answered, so they never take lookup slots, and hits wait in a hit
queue per lane that a lookup reserves before it enters. The lane switch
therefore never has to stall a bank: it chooses round-robin among the hit
queues, the walkers and the lane's own direct buffer. The cache takes up to
two line returns a cycle, one on each fill input: input ``b`` carries the
MSHR returns of bank ``b`` and the direct returns of lane ``b``, and each
lane's direct buffer holds four returns. A lookup in the same cycle as
``invalidate`` misses. The bucket cache document gives the details, and the miss-path models document
records the models this design was checked with.

DRAM port (kn_mport)
~~~~~~~~~~~~~~~~~~~~

Each port takes requests from the four clusters round-robin and allocates an
ARID from a free list of ``PORT_IDS`` identifiers. An ID may carry two reads at
once; AXI returns reads of one ID in order, so each ID has a two-deep queue of
destinations ``{cluster, tag}``. AR issues at up to one per cycle, every read is
a single 64-byte beat (ARLEN 0, ARSIZE 6, INCR), and each R beat goes to the
destination at the head of its ID's queue. An ID goes back to the free list
after its beat.

The free list holds tokens ``{id, slot}``, two per ID, and a token is also the
address of its destination entry. Tokens of one ID are handed out as slot 0,
1, 0, 1, so a single read pointer per ID finds the oldest read. Each accepted
R beat first reserves a place in a four-entry response queue, so RREADY falls
only while that queue is full, which happens only while a cluster refuses a
response. RREADY comes from a register: a count of the queue places taken
gives the next cycle's RREADY a cycle ahead, with the same result. The port accepts requests from the second cycle after reset. Its
``busy`` covers every token out of the free list, every beat inside the
port and the request it accepts, one cycle late.

Host side
---------

Descriptor fetch (kn_dma)
~~~~~~~~~~~~~~~~~~~~~~~~~

The DMA serves rings round-robin among those that are enabled, not stopped,
hold a posted descriptor (producer index differs from consumer index), and
have completion credit (``ring_credit`` from ``kn_ret``). Before each fetch it
allocates an epoch from ``kn_ret`` for that ring, then reads the 64-byte
descriptor and passes it with its ring, sequence number (the consumer index
before the fetch) and epoch to ``kn_rdec``. A fetch error passes the
descriptor on with ``error`` set and reports RING_FAULT for the ring.

Reads for ``kn_rdec`` are bursts of 1 to 16 beats that never cross 4 KB; the
data returns in request order with ``last`` on the final beat and ``error`` on
each beat whose response was SLVERR or DECERR (the decoder combines them over
a length burst or a read). The consumer index advances when a descriptor is
handed on, after its data has been read, so the host never reuses a slot the
engine has not read. Descriptors of one ring are handed on in ring order; one
still in flight when its ring faults is passed on as failed, so its epoch
completes with RING_FAULT and no reads. The doorbell check runs only while
the ring is enabled. ``kn_host`` gives ``kn_dma`` a one-cycle ``ring_doorbell``
pulse for every doorbell, in the cycle in which the new producer index shows.
The DMA reports RING_FAULT to ``kn_err`` when the posted count first passes
the ring size (at a doorbell or an enable) and at every later doorbell that
leaves it past, so each such doorbell raises the error
interrupt even though the ring faults only once. Writes for ``kn_ret`` are
single 32-byte beats with a strobe; AWID is the epoch, and each B response
returns as ``ack`` with its epoch and an error flag (never stalled).

Read decoder (kn_rdec)
~~~~~~~~~~~~~~~~~~~~~~

The decoder checks a descriptor (specification, "Descriptor checks"), sets
up its epoch in ``kn_ret`` with the batch fields or a fault status, fetches
the length table, then each read's bases, decodes them and dispatches each
read to the cluster with the most free contexts. The length buffer holds
512 lengths (32 beats) while a table can hold 4,096, so a batch's length
walk starts with its first length burst and the table streams through the
buffer as the walk frees beats. A read that ends without a
context (LENGTH_ERROR, N_IN_PATTERN, HOST_ERROR, ABORTED) sends its summary
straight to ``kn_ret``. When a length arrives, ABORTED takes precedence over
HOST_ERROR, and HOST_ERROR over LENGTH_ERROR; at dispatch HOST_ERROR comes
before ABORTED and ABORTED before N_IN_PATTERN. The decoder reports DESC_FAULT
once per faulty descriptor and one event per LENGTH_ERROR or HOST_ERROR read;
the result writer reports MEM_ERROR and FORMAT_ERROR reads as their summaries
pass.

The batch fields that a context needs (job, minimum length, cap, re-seed
length and re-seed width) travel with every read, through the batch, walk,
burst and read queues of the decoder, and reach the cluster on the start
stream. A context keeps them in its own state RAM. We chose this over a table
per epoch in the clusters, which would need flops for 128 epochs, a write
port in every cluster and one more read in the context pipeline. The
re-seed length is carried in 9 bits, which is enough only because the
descriptor check has refused every length above 320. With re-seeding off,
both re-seed fields are zero on the start stream.

Result writer (kn_ret)
~~~~~~~~~~~~~~~~~~~~~~

The result writer is split into these modules:

=============== ==========================================================
Module          Contents
=============== ==========================================================
kn_ret          Epoch setup, write responses, and the wiring of the rest
kn_ret_epoch    Epoch table: ownership, ring, write errors, OK reads, the
                response count and the settled bits
kn_ret_cpl      Epoch allocation, each ring's list of epochs, completion
                records
kn_ret_place    Input slots and the placement pipeline for summaries and
                records, and the context table
kn_ret_room     Per-epoch room rows (reads, room, slots taken) and job
kn_ret_loc      Locate work: the shared queue, the walk counts and the
                cluster queues
kn_ret_pos      Positions into their reserved slots
kn_ret_report   Error reports for failed writes, reads and positions
kn_ret_out      Host write queues
=============== ==========================================================

The epoch table has ``EPOCHS`` entries. An epoch is allocated before the
descriptor fetch and counts toward its ring's completion credit from then on
(specification, "Completion credit"). Every read of a batch produces exactly
one summary; the writer places it at the read's index and writes it.
Summaries and records wait in one input slot per source and share one
placement pipeline, one item a cycle: a selection stage, then stage A
(epoch lookups, and whether the record fits for both outcomes of the record
ahead), stage B (the reservation) and stage C (the context table write and
the output). The context table keeps its counts in a RAM and its written
and failed bits in flops, so it needs no clearing pass after reset. A
cluster's record and summary slots are taken in the order they arrived, so
a summary never passes its read's records.

An epoch is drained when every read has a placed summary, every write has
its response and every reserved record slot is filled. We do not count
those three apart. Their sum is the batch's reads plus its reserved slots,
less its data responses and dropped positions, because a placed summary
and a written position each finish one thing and start a write. None of
the three parts can be negative, so the epoch has settled exactly when the
responses and dropped positions reach the reads plus the reserved slots.
For example, a locate batch of two reads with one written record of three
positions owes 2 + 4 = 6: two summary responses, one record response and
three position responses (or dropped positions).

The wide per-epoch values are read one entry a cycle, and the settled test
keeps only a bit per epoch in flops. ``kn_ret_room`` holds one row per epoch with the batch's reads,
the record room left and the slots taken. The row is written at setup and
by each record written in stage C, and three copies of it serve the
placement, the completion records and the settled test, one read each a
cycle. ``kn_ret_epoch`` counts the responses and dropped positions in a RAM
of its own, one update a cycle. An update reads the count and the epoch's
room row, adds one or two a cycle later, and a cycle after that writes the
count back and sets the settled bit if the count equals the reads plus the
slots taken. The two updates still on their way to the RAM are taken from
their registers. A data response takes the update in its cycle. A dropped
position waits in a queue of eight when a response of another epoch has
the cycle, and the position port counts that queue as part of its own, so
the queue never overflows. Another ring that writes a beat every cycle
could hold a dropped position, and with a full queue every ring's
positions, for as long as it writes. So a dropped position that has waited
15 cycles stops the write port until the response stream pauses and the
position is counted.

Only an update of the count can make the sum zero, because reads and
reserved slots never go down, so no scan of the epochs is needed. The row
read in the update's cycle misses a record written in stage C in that same
cycle. That cannot end the wait early, because such a record's read still
owes its summary and the response being counted still owes itself, so the
sum is at least two before the update. A batch without reads settles when
its room row is written.

An epoch number is set up again at the earliest six cycles after the last
update of its previous batch. That happens on a ring whose completion write
failed, which frees a settled epoch without a record. An update takes three
cycles and the epoch's dropped positions are all counted before it settles,
so a setup never meets an update of the previous batch, and it clears the
epoch's counted bit so that the old count in the RAM is ignored.

The room row is written four cycles after the setup, and selection is held
for four cycles after each setup. No record selected before the hold can
reach stage C in the cycle of that write, so the row RAM needs one write
port, and the first read of the new row comes after the write. The batch
status of the completion record is the setup status, kept with the other
batch fields, or WRITE_ERROR after a failed data write of a batch set up
OK. The write error bit and the OK read count are looked up as the record
is issued, when the epoch has settled and both are final.

The response count (3,584 bits) and the OK read counts (1,664 bits) stay
in flops, because each table is under the 4,096 bits at which the RAM
wrapper uses macros. Each is updated one entry a cycle through a single
adder, with no adder or compare per epoch.

An epoch is released when it is drained and every older epoch of its ring
has been released: the writer writes the completion record, waits for its
response, advances the completion index and raises the interrupt. Each
ring has at most one completion record in flight; other rings go on
meanwhile. Locate work and its queues are described below.

Errors and abort (kn_err)
~~~~~~~~~~~~~~~~~~~~~~~~~

Error events carry a ring and a status code. The unit keeps each ring's first
error code, raises the ring's error interrupt at every event (the first and
each later one, until the host clears the ring), stops descriptor fetch on a
ring fault, and sequences an abort (specification, "Abort").

Locate path
-----------

A locate job runs the SMEM search in the contexts exactly as an SMEM job
does. Each SMEM record goes to the result writer, which reserves the record
and the slots of its positions together, then hands the locate work to the
walk engine of the cluster with the fewest walks outstanding. The walk engine resolves
each row to a suffix-array value, the shared contig stage turns the value
into a contig, offset and strand, and the result writer writes the position
record into its reserved slot.

Record and summary ownership
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The clusters give the context number with every record (``m_rec_ctx``) and
every summary (``m_sum_ctx``). The result writer keeps a small table per
context of every cluster: SMEM records written, positions reserved and
whether a reservation failed. A record is written only when it and its
positions fit in the room left in the area and no earlier record of the same
read failed. The table entry is merged into the read's summary (bits 15:0
SMEM records written, bits 47:16 positions reserved, RESULT_OVERFLOW) and
cleared as the summary passes. The context sends its summary only after its
last record was accepted, and a cluster's record and summary slots are taken
in arrival order. The reservation stage takes a matching entry from the item
one stage ahead and from the last table write, for summaries as for records,
so a summary right behind a record of its context counts it and its failed
bit, and a summary right behind the previous read's summary finds the entry
cleared.
SMEM jobs use the same table with no positions.

Locate work (result writer to cluster)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One stream per cluster, ``valid``/``ready``, one item per written SMEM record
of a locate job:

============ ====================== =============================================
Field        Width                  Meaning
============ ====================== =============================================
epoch        ``KN_EPOCH_W``         Batch epoch
ring         ``KN_RING_W``          Ring of the batch, for the drop check
read         ``KN_READ_IDX_W``      Read index
k            ``KN_ROW_W``           Interval start
s            ``KN_ROW_W``           Interval size
count        ``KN_LOC_COUNT_W``     Positions to locate, ``min(s, cap)``, 1 or more
capped       1                      s is above the cap; the rows are
                                    ``k + j * floor(s / count)``, else ``k + j``
len          ``KN_LEN_W``           Seed length (match end minus match start)
slot         ``KN_REC_IDX_W``       Record stream index of position j = 0;
                                    position j goes to ``slot + j``
============ ====================== =============================================

Each item goes to the cluster with the fewest walks outstanding, as the
result writer counts them itself: an item's ``count`` is added when the item
enters the cluster's queue, and every finished walk accepted from that
cluster at the top (``walk_done``, one pulse per ``m_walk`` handshake) takes
one off. All walks of an SMEM therefore go to one cluster. Clusters tied at
the fewest take turns, starting after the last cluster chosen. A cluster
whose walk slots are all busy keeps its count high, so new work goes
elsewhere as soon as another cluster has finished more walks.

================ ========== =============================================
Port             Width      Meaning
================ ========== =============================================
``walk_done``    CLUSTERS   Bit c pulses for each finished walk accepted
                            from cluster c
================ ========== =============================================

Written locate records leave stage C in order into a shared queue of eight
items. The item at its head is handed to the chosen cluster's queue (two
entries and an output register) when that queue has room, and otherwise
waits there and is chosen again. The choice is registered from the counts of
the cycle before, and the handed count reaches the counts a cycle after the
handoff, so two cycles without a handoff follow each one. A choice thus
sees every earlier handoff, and finished walks reach it three cycles after
their pulse. Locate records are rare (30.6 positions an SMEM on the mix of
``make test-top-perf-locate``), so one handoff every third cycle is far more
than needed.

A locate record with positions is selected only while the shared queue has
room for it and for every such record in the later placement stages;
whether a record is one was found when its input slot was loaded. Such a
record waits in its input slot while the others go on, so a full cluster
queue never stalls the placement pipeline, nor the position channel below,
because a walk engine whose queue is full drains only by finishing walks.
Summaries, SMEM records and records of other jobs never wait for locate
work. The unit test ``test-hostret-ret`` holds one cluster's queue full
while it is still the chosen cluster, and checks that one item a cycle
keeps being placed and that work goes to the other clusters once their
walks finish and their counts fall below it.

Walk engine (in each cluster)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``kn_loc_walk`` sits in each cluster beside the contexts. A work item first
passes a divider of 20 stages that finds ``floor(s / count)`` two quotient
bits a stage by shift and subtract. The divider never stalls and takes an
item only while the queue behind it has room for every item inside it, so
one item a cycle can enter. The expander (``kn_loc_walk_expand``) then sends
the item's rows one a cycle, each with its occurrence number and record
slot.

The ``WALKS`` slots (a power of two from 4 to 1,024, at most ``CONTEXTS``,
because the walk number shares the requester-slot field of the cache) are
split into two banks by walk bit 0. Elaboration fails on any other value.
Bank ``b`` owns LF lane ``b`` both ways: it issues its LF steps on lane ``b``
straight from its LF queue, one a cycle, and takes the answers that
``kn_occ`` returns on lane ``b``. Each bank (``kn_loc_walk_bank``) takes one
event a cycle: the LF answer of its lane, which never waits, else a finished
sample read, else a new walk. The event reads the slot, decides whether the walk reads its
sample, takes another LF step or ends, and writes the slot back three
cycles later. A walk has one event in flight, so no forwarding is needed,
and every queue of a bank holds at most one entry per slot, so none can
overflow. A freed slot goes straight back to the start of a new walk, ahead
of the free list.

A sampled row reads its sample through ``kn_loc_walk_sample``, which turns
the entry's byte address into one or two line reads (two when the five
bytes straddle a line) and joins the halves per walk. The sample unit takes
one request a cycle, the banks taking turns by a register. An entry that
straddles a line holds the address stages for one cycle, so that its two
line reads (``L`` and ``L + 1``, which may fold to different ports) enter a
ready store of 2 x ``WALKS`` entries (id ``{walk, half}``) one after the
other. Each port's list head leaves on that port's own sample stream, so a
held port holds up only the samples that need it. The halves may come back
in either order: the first is kept and the second joins it. A walk at ``PRIMARY``
ends with SA equal to its step count, and any other row asks ``kn_occ`` for
an LF step. A walk that has taken ``TEXT_LEN`` steps without ending can only
be on a corrupt index and ends with FORMAT_ERROR. A walk of a dropped ring
ends ABORTED at its next event, after the read it had outstanding has
answered. Finished walks leave through one output buffer, at which the two
banks' done queues take turns by a register, so the queue pops never wait on
a pick. A bank with nothing to send passes its turn on the next cycle, which
leaves half a walk a cycle to each bank, far above the rate at which walks
finish. Each bank sends its finished walks straight from the head of its
done queue. An output register there took the head select off a
synthesis path of +2.3 ps, but it kept every slot one cycle longer, and the
locate target run fell from 0.1213 to 0.1189 positions a cycle
(``make test-top-target-locate``), so the register was taken out again.

Because each bank issues one LF step a cycle whenever it holds one, the
engine issues two a cycle while both banks hold steps. Its rate is limited
by the bank's one event a cycle, which LF answers share with sample returns
and new walks.

======================================================== ======== ====== =====================
Figure                                                   Measured Target Make target
======================================================== ======== ====== =====================
LF steps a cycle while both banks hold steps             2.000    1.4    ``test-walk-lf-rate``
LF steps a busy cycle, answers within 24 cycles, s = 5   1.77     1.4    ``test-walk-lf-rate``
======================================================== ======== ====== =====================

Finished walks (cluster to contig stage)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One stream per cluster, ``valid``/``ready``:

============ ====================== =============================================
Field        Width                  Meaning
============ ====================== =============================================
epoch        ``KN_EPOCH_W``         Batch epoch
read         ``KN_READ_IDX_W``      Read index
slot         ``KN_REC_IDX_W``       Record stream index of this position
occ          ``KN_LOC_COUNT_W``     Occurrence number j
len          ``KN_LEN_W``           Seed length m
sa           ``KN_ROW_W``           Suffix-array value p (text position)
status       ``KN_STATUS_W``        OK, MEM_ERROR, FORMAT_ERROR or ABORTED
============ ====================== =============================================

Contig stage (shared)
~~~~~~~~~~~~~~~~~~~~~

``kn_loc_contig`` takes a finished walk from the clusters every other cycle,
round-robin, and only when a place in its 32-entry output queue is free, so
its search never stalls. It converts the strand (specification, "Contigs
and strands") with every 40-bit add and compare split into 20-bit halves,
then looks up the seed's first and last base back to back in a binary
search of the contig starts. The search has 14 levels, each in its own RAM
(``kn_loc_contig_level``) holding the 2^b starts that level b reads, and
takes two stages a level, three for the levels held in macros. Entries at or
above ``CONTIG_COUNT`` compare greater than any position. Entry 0 is not
stored, because the specification fixes the first start at zero. The seed
crosses a contig start when the two lookups disagree. A walk that did not
end OK gives a record with its status, read, occurrence number and record
type, and zero elsewhere. ``CONTIGS`` must be a power of two from 2 to
16,384; any other value instantiates a module that does not exist, so
``make lint`` and ``make elab`` stop on it. The stage takes
0.5 walks a cycle (``make test-contig-rate``), four times the locate target.

Positions (contig stage to result writer)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One stream, ``valid``/``ready``: ``epoch`` (``KN_EPOCH_W``), ``slot``
(``KN_REC_IDX_W``) and ``data`` (``KN_RECORD_W``, the record as written). The
result writer counts walks reserved and walks finished per epoch, and an
epoch drains only when the two are equal. A position of a dropped ring or of
an epoch with a write error is counted and not written. MEM_ERROR and
FORMAT_ERROR positions report to the ring's error state.

Counters
--------

Each unit gives its events as pulses. ``kn_count_sum`` passes them through
two registers, so a pulse from the far side of the die has a cycle of wire
to itself, adds them in groups of four and then into one increment of
``KN_CNT_INC_W`` bits per counter, four cycles after the event. ``kn_host``
registers the increment, adds it to the 32-bit low word and carries into
the high word a cycle later, so no add is wider than 32 bits. A read of LO
returns the low word and latches the high word plus any carry in flight.
A counter clear empties the adder tree, which drops the events still in
it, as the counters themselves are cleared. The events are: a descriptor
handed to decoding without a fetch error (0), a summary accepted by the
result writer (1), a bidirectional extension step answered by ``kn_occ`` (2,
``m_res_valid``, one per lane), a lookup accepted by the cache (3, search
and LF lookups), a lookup that hit a valid line (4, ``kn_ocache``'s
``event_hit``, one per bank), an AR handshake on a DRAM port (5), a direct
read sent by a cache (6), and a position record accepted by the result
writer with status OK (7).

Miss-path rules
---------------

The miss-path models fixed these rules, and the RTL keeps them:

- A step ends, and its requester slots are reused, only when every read it
  issued has answered, also after an error on one half. An aborted context or
  walk issues nothing more and is freed at its first event after its
  outstanding reads have answered.
- The partial buffer of an occ lane forwards the write of a cycle (a stored
  first half, or the clear after a combine) to a read of the same context, and
  a stored half carries its half number.
- Direct reads never fill. A failed line (SLVERR, DECERR or nonzero reserved
  bits) is never filled, every target gets the error, and a later miss on the
  line allocates a new MSHR and reads it again.
- In the tag stage, a lookup's compare and its MSHR merge or allocation happen
  in pipeline order with a fill's tag write and the taking of its chain, so a
  miss either joins the chain before it is taken or hits the new tag after.
  A fill writes its data one stage after its tag.
- A port may give any free ID to a read; each ID keeps its destinations in
  issue order and routes a beat by the oldest. RREADY falls only while the
  destination fill queue is full, and fill queues drain without waiting for
  any lookup or request.

The models follow the plan's bank, in which target answers and direct
returns pass through the bank pipeline and the lane switch stalls a whole
bank. The cache as built answers targets from a walker beside the pipeline,
returns direct reads from their own buffer and reserves hit-queue space
before a lookup enters, so the switch never stalls a bank. A third model of
the bank as built was checked for that design.

Budgets
-------

The targets are set with a DRAM latency of 300 cycles and random bucket
reads. Each port issues at most one single-beat read a cycle, so the engine
can issue at most four reads a cycle. A port at 0.75 reads per cycle keeps
225 reads in flight, and each port can hold 512 (256 IDs, two reads each),
so the IDs never bind: the AR channel does.

An extension step costs 1 to 2 bucket reads, about 1.03 on a large index
because most SMEM intervals are small. Reaching 0.75 reads per port per cycle
takes about 2.9 steps per cycle across the engine, 0.73 per cluster, against a
design rate of one event per cluster per cycle; the 1.5 steps per cycle target
needs half of that.

We measured where the SMEM workload waits with a testbench probe
(``dv/tb/tb_probe.sv``, ``+define+KN_PROBE``) on the run of
``make test-top-perf-smem`` (4 Mb genome), over cycles 40,000 to 70,000,
per cluster unless stated:

======================================== ==================== ==================
Item                                     One stream a cluster Per-port queues
======================================== ==================== ==================
Bucket reads per cycle per port          0.647 to 0.658       0.835 to 0.852
Extension steps per cycle (engine)       2.46                 3.13
Contexts holding a read                  511 of 512           511
Contexts with a step outstanding         194                  252
Event slots: steps, retries              0.61, 0.38           0.78, 0.21
Events per step                          1.63                 1.27
kn_occ refusing steps                    0.37 of cycles       0.21
Cache refusing lookups                   0.34 of cycles       0.16
Cluster request stuck at a port          0.34 of cycles       0.03
MSHRs busy, direct reads in flight       63 of 64, 140        63, 202
ARID tokens in flight per port           about 200 of 512     about 257
======================================== ==================== ==================

With one line-read stream per cluster, two clusters whose head reads wanted
one port made one of them wait, and its reads for the other ports waited
behind it. The backlog filled the cache's request queues, the cache refused
lookups, ``kn_occ`` refused steps, and 36% of event slots went to retrying
parked requests. The read decoder was not the limit: every context held a
read. With a queue per port the engine runs 3.13 steps a cycle (0.78 a
cluster, above the plan's 0.73) at 1.07 reads a step. What limited it then
was the miss path: the 64 MSHRs of a cluster were full, so about 80% of
misses went as direct reads, and each cluster issued one line read a cycle.
With the two-wide request path the SMEM run gives 0.856 to 0.878 bucket
reads per cycle per port and 3.13 steps a cycle
(``make test-top-perf-smem``).

A located position at s = 5 costs on average 31 LF reads and about 1.06
sample reads, plus its share of the SMEM search that found its seed, about
3 reads on the locate-heavy mix. That is about 35 reads a position, so at the
ceiling of four reads a cycle and with no read shared, the engine could
locate at most 0.114 positions a cycle, below the 0.12 target, and at 0.75
reads per port only 0.086. The target therefore rests on walks sharing
lines: walks of a repeat-derived seed stay on adjacent rows under LF, so at
0.75 reads per port at least 29% of locate reads must be served by cache
hits or MSHR merges. The LF steps themselves need 3.7 a cycle, 0.93 a
cluster, which is close to the one LF step a cycle each walk engine issues,
and ``kn_occ`` must take them beside the cluster's search steps. The 2,048
walk slots carry 2,048 / (32 x 320) = 0.2 positions per cycle. The measured
figures are in the verification document, "Status".

Where a walk step waits
~~~~~~~~~~~~~~~~~~~~~~~

The locate probe (``make probe-locate``, the run of
``make test-top-perf-locate`` with ``+define+KN_PROBE``) stamps every LF step
of every walk as it enters each stage: by walk number up to the cache
lookup, and by read tag along the miss path. It averages over the steps
answered in cycles 120,000 to 170,000, which is the test's own window. The
table gives two runs: with one line-read stream per cluster and a
four-entry queue per port at the top (before), and with the two-wide
request path of ``kn_cluster_req``, the cache's reservations and its walk
miss wait list (after). Each cell gives the range over the four clusters.

All 512 walk slots of every cluster stay busy in both runs, and a cluster
answers 0.67 to 0.73 LF steps a cycle, so by Little's law a step takes 700
to 770 cycles, which the probe's stage sums match. Against 300 cycles of
DRAM latency, the time goes as follows (cycles per LF step, averaged over
all steps, so the hit, merge and miss rows are weighted by how often each
happens):

======================================== ============ ============ ====================
Stage of an LF step                      Before       After        Full or stalled
                                                                   (after)
======================================== ============ ============ ====================
Walk bank LF queue and LF skid           211 to 256   145 to 207   skid full 0.29-0.30
``kn_occ`` accept to lookup offer        10 to 11     10           LF queue 7.1-7.3 of 8
Lookup offered, refused by the cache     0.1          0.1          0.06-0.08 a bank
Walk miss waiting for an MSHR            none         47 to 202    MSHRs full 0.24-0.60
Hit, lookup to answer                    0.8 to 1.4   1.0 to 1.9
Merge, waiting on another step's MSHR    318 to 354   287 to 367
Cache request queue                      0.7 to 1.3   0.4 to 0.5   full 0
Cluster request path and port queue      0.6 to 1.0   0.6 to 0.8   all places taken 0.002
Port token and AR                        0.1 to 0.2   0.1 to 0.2   stream stalled 0.09-0.13
AR to R beat in the fill queue           75 to 128    75 to 90     R stalled 0.31-0.33
Fill queue                               1.1 to 2.2   1.6 to 1.8   full 0.12-0.18
Fill return (cache, lanes, kn_occ)       4.2 to 4.5   4.2 to 4.3   refused 0.17-0.20
Walk bank event, answer to next LF push  22 to 23     22 to 23
======================================== ============ ============ ====================

After the change a walk lookup merges into an MSHR in 63% to 75% of steps,
hits in 10% to 19% and allocates in 15% to 18%, and no walk miss goes
direct. A cluster sends 0.63 to 0.67 line reads a cycle, 0.49 to 0.53 of
them direct (search misses, which find no MSHR above the reserve) and about
0.025 sample reads, and holds about 270 direct reads in flight. The locate
run gives 0.0926 positions a cycle, against 0.0919 before.

Three things follow. First, the cluster's request path and port queues were
never the limit: they cost about one cycle of a step before the change and
after it, a cluster issues well under one read a cycle, and a port queue
has all its places taken in 0.2% of cycles. The two-wide path is still
needed once the LF rate doubles. Second, ``kn_occ`` takes LF steps only 0.7
times a cycle, because its one LF issue queue is nearly always full behind
a head that shares the two banks with the search steps. With every walk
slot busy, that admission rate sets the step time by itself (512 / 0.7 is
about 730 cycles), so shorter memory waits would only move time into the
LF queue. Third, a missed line takes about 520 cycles from its AR to its
beat in the fill queue, not 300. Every port's R channel is stalled about
31% of cycles: a port's responses leave in order, and the head waits while
its cluster's fill queue for that port is full, 12% to 18% of cycles. The
fill queues back up because the cluster's single fill stream into the cache
is refused 17% to 20% of cycles, mostly while the cache's two-entry
direct-read buffer is full. A merged step waits on that same long read,
about 500 cycles. So the walk step needs the two-wide LF path first, and
then a wider fill return into the cache (two fills a cycle, or a deeper
direct-read buffer); widening the request path alone moves nothing. The
limit is the cache's fill input rather than the cluster's fill queues.

Two fill inputs
^^^^^^^^^^^^^^^

With the two-wide LF path in place, the same probe gave the figures below,
with one fill input into the cache (before) and with the two fill inputs
and the per-lane direct buffers described in "Fill path" (after). Each cell
gives the range over the four clusters.

======================================== ============== ==============
Figure                                   Before         After
======================================== ============== ==============
Positions a cycle (engine)               0.1022         0.1212
DRAM reads a position                    27.0           25.5
Cache hit rate (counters 4 and 3)        0.064          0.069
Direct reads in the window (counter 6)   114,946        126,713
DRAM reads a cycle, per port             0.68 to 0.70   0.77 to 0.78
R channel stalled, per port              0.30 to 0.32   0.21 to 0.23
Fill queues full                         0.11 to 0.19   0.07 to 0.10
Cache returns refused (sum of inputs)    0.14 to 0.17   0.17 to 0.23
Direct buffers full (sum of buffers)     0.14 to 0.17   0.06 to 0.11
Bank fill buffer full, per bank          0.03 to 0.05   0.11 to 0.16
Cycles of an LF step                     about 630      about 530
======================================== ============== ==============

Positions, reads, hits and ports come from ``make test-top-perf-locate``,
and the rest from ``make probe-locate`` (the same run with the probe
bound in, which gives the same counters). The cycles of an LF step follow
from the positions, because every walk slot stays busy: 2,048 / (32 x
0.1022) is about 630 and 2,048 / (32 x 0.1212) about 530. After the change
the probe's own stage sums, over the steps it could stamp, give 544 to 579
cycles, of which the wait of a merged step on another step's MSHR read is
274 to 376 and the miss path from AR to beat 119 to 176 (both averaged over
all steps), and the walk bank and ``kn_occ`` queues about 30 to 55.

The two inputs and the per-lane direct buffers cut the cycles in which a
port's R channel is stalled by about a third, so lines come back sooner and
every port reads about 0.77 lines a cycle. What now refuses returns most is
the bank's fill buffer, full in 11% to 16% of cycles. It has four entries,
each held from its return until the last target of its chain has left, and
53% to 70% of walk lookups merge, so chains are long. A deeper fill buffer,
or a walker that answers two targets a cycle, would be the next step on
this path. Beside it, ``kn_occ`` refuses LF steps in 45% to 60% of cycles,
so its admission rate is the other limit.

The released design also has ``kn_occ``'s port-room pick (see "Occurrence
unit"), which adds a register stage to each lookup. On it the same run gives
0.1189 positions a cycle, 24.5 DRAM reads a position and 0.72 to 0.74 DRAM
reads a cycle per port, so a walk step takes about 540 cycles, just above
the 533 that the 0.12 target allows. With the walk engine's output valid
copy and the result writer's RAM tables added, the run gives 0.1206
positions a cycle and 23.9 DRAM reads a position, so the target is met with
a thin margin.

The pick-time reservations (see "Occurrence unit") replaced that pick and
removed the output register and parking place behind it. In its measurement
window the same run then gives 0.1221 positions a cycle, 24.8 DRAM reads a
position, 0.74 to 0.77 DRAM reads a cycle per port and 1.61 steps a cycle.
That run reached the test's wall-clock limit of 2,400 s while it drained
the batch after the window, so its result checks did not finish. With the
step age limit and the turn rule added, the window gives 0.1213 positions a
cycle, 25.2 DRAM reads a position, 0.72 to 0.75 bucket reads a cycle per
port and 1.65 steps a cycle (``test-top-perf-locate``), and the run drains
the batch and passes its result checks in about 600 s.

Library
-------

The library document describes the FIFO, skid buffer, round-robin arbiter
and RAM wrappers. Arrays over 4,096 bits map to ASAP7 macros in synthesis.
