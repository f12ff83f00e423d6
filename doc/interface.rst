Kennet-FMI interface specification
==================================

Kennet-FMI searches reads in a bidirectional FM-index held in board DRAM. The
host posts batches of reads on 16 descriptor rings, the engine runs count, SMEM
or locate jobs on them, and writes a result area and a completion record for
every batch. This document fixes everything seen at the ports and registers:
the index format and its arithmetic, the host data structures, the registers,
the job semantics, the status codes, and the rules for errors, abort and reset.
All multi-byte fields in memory are little-endian, and byte 0 of a bus beat is
bits 7:0.

Ports
-----

The engine has one clock and one synchronous active-low reset. ``rst_n`` is the
ARESETn of all five AXI interfaces.

=================== ====== ======= ==============================================
Port                Dir    Width   Description
=================== ====== ======= ==============================================
clk                 in     1       Engine clock, 480 MHz
rst_n               in     1       Synchronous reset, active low
s_axil_*            slave  32      AXI4-Lite registers, 16-bit byte address
m_axi_host_*        master 256     AXI4 to host memory, 64-bit address, 8-bit IDs
m_axi_mem0..3_*     master 512     AXI4 read-only to board DRAM, 40-bit address
irq                 out    1       Level interrupt
=================== ====== ======= ==============================================

AXI4-Lite slave (``s_axil_``): ``awvalid``, ``awready``, ``awaddr[15:0]``,
``awprot[2:0]``, ``wvalid``, ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``,
``bvalid``, ``bready``, ``bresp[1:0]``, ``arvalid``, ``arready``,
``araddr[15:0]``, ``arprot[2:0]``, ``rvalid``, ``rready``, ``rdata[31:0]``,
``rresp[1:0]``. Accesses are 32-bit and aligned; the protection bits are
ignored. A write with a partial strobe updates only the enabled bytes.

Host master (``m_axi_host_``): the full AXI4 write and read channels with
``awid``/``arid``/``bid``/``rid`` of 8 bits, ``awlen``/``arlen``, ``awsize`` and
``arsize`` (always 5, 32 bytes a beat), ``awburst``/``arburst`` (always INCR),
``awcache``/``arcache`` (0011) and ``awprot``/``arprot`` (000). Writes are single
beats. Reads are bursts of 1 to 16 beats that never cross a 4 KB boundary.

DRAM masters (``m_axi_memN_``): ``arvalid``, ``arready``, ``araddr[39:0]``,
``arid[7:0]``, ``arlen[7:0]``, ``arsize[2:0]``, ``arburst[1:0]``, ``rvalid``,
``rready``, ``rdata[511:0]``, ``rid[7:0]``, ``rresp[1:0]``, ``rlast``. Every read
is one 64-byte beat (ARLEN 0, ARSIZE 6, INCR) at a 64-byte aligned address,
so no burst crosses 4 KB. Up to 512 reads may be outstanding per port, at
most two per ARID. The slave may return different IDs in any order and must
return reads of one ID in order, as AXI requires. The engine reads the whole
index through any port; the port used for a line is chosen by the engine.

Index
-----

The text is the forward reference (all contigs concatenated, L bases), its
reverse complement, and one sentinel, so it has n = 2L real symbols and n + 1
rows; n may be up to 2^33. Symbols are coded A=0, C=1, G=2, T=3, and the
complement of c is 3 - c. Host software replaces each N in the reference by a
base before building; the engine does not see reference Ns. Row, count and
interval fields are 40 bits.

C registers
~~~~~~~~~~~

``C(c)`` is the number of real symbols smaller than c in the text, for c = 0
to 3, and ``C(4)`` = n. The host writes ``C(0)`` to ``C(3)`` and n.

Buckets
~~~~~~~

The BWT is stored in 64-byte buckets at ``BUCKET_BASE + 64 * b``. Bucket b covers
rows 128b to 128b + 127.

============ =========================================================
Bits         Field
============ =========================================================
39:0         Count of A in rows below 128b (real symbols only)
79:40        Count of C in rows below 128b
119:80       Count of G in rows below 128b
159:120      Count of T in rows below 128b
415:160      Symbols: row 128b + j in bits 160 + 2j + 1 : 160 + 2j
511:416      Reserved, zero
============ =========================================================

The sentinel row (register ``PRIMARY``) holds code 0 as a placeholder. Rows past
n in the last bucket hold 0 and are never counted. A line whose reserved bits
are not zero is a format error.

occ and the bidirectional update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``occ(c, i)`` is the number of real symbols c in rows 0 to i:

.. code-block:: text

   occ(c, i) = count_c(bucket i>>7) + popcount of c in offsets 0 .. (i & 127)
               - 1 if c = 0 and PRIMARY lies in rows 128(i>>7) .. i
   occ(c, -1) = 0, with no access

A bi-interval ``(k, l, s)`` names the rows ``k .. k+s-1`` of pattern P and the
rows ``l .. l+s-1`` of its reverse complement. The backward extension by symbol
c (pattern cP) is:

.. code-block:: text

   tk[a] = occ(a, k - 1),  tl[a] = occ(a, k + s - 1)     for a = 0..3
   size[a] = tl[a] - tk[a]
   k' = C(c) + 1 + tk[c]
   s' = size[c]
   l' = l + sent + sum of size[a] for a = c+1 .. 3
   sent = 1 if k <= PRIMARY <= k + s - 1, else 0

The sum runs in complement order: the new opposite start for c = 3 is
``l + sent``, for c = 2 it adds ``size[3]``, and so on. A forward extension by c
(pattern Pc) is the backward extension of the swapped interval ``(l, k, s)`` by
``3 - c``, swapped back. The one-base interval of c is
``(C(c) + 1, C(3 - c) + 1, C(c + 1) - C(c))``. This is the arithmetic of BWA's
``bwt_extend`` and ``bwt_set_intv``.

LF and sampling
~~~~~~~~~~~~~~~

For a row r other than PRIMARY with symbol c, ``LF(r) = C(c) + occ(c, r)``.
The suffix array is sampled at every row that is a multiple of 2^s (register
``SAMPLE_SHIFT``, s = 0 to 7). Sample j = SA(j * 2^s) is a 40-bit entry at byte
``SAMPLE_BASE + 5j``; entries are packed and may straddle a 64-byte line, in
which case the engine reads both lines. SA(r) of a row is found by walking
``r <- LF(r)`` t times until r is sampled (SA = sample + t) or r = PRIMARY
(SA = t); a sampled row ends the walk first. On a valid index every walk ends
within n steps. A walk that has taken n steps without ending (a corrupt
index) ends with FORMAT_ERROR, so a damaged table never holds a walk slot
for good.

12-mer table
~~~~~~~~~~~~

The table has 4^12 entries of 16 bytes at ``KMER_BASE + 16 * v``, where v is
the value of the twelve bases with the first base most significant. An entry
holds k (bits 39:0), l (79:40) and s (119:80) of the 12-mer's bi-interval, and
a reserved byte (127:120) that must be zero. An absent 12-mer has s = 0, and
its k and l are ignored.

Contigs and strands
~~~~~~~~~~~~~~~~~~~

A text position p below L is on the forward strand. A seed of length m at
p >= L is on the reverse strand and maps to forward position 2L - p - m. The
host writes up to CONTIGS contig starts (16,384 at the default size) in
increasing order (start 0 = 0) and the contig count. A position x belongs to the contig with the largest start
at or below x; entries at or above the count are treated as greater than any
position. A seed that crosses the start of the next contig, or the end of
the forward strand (p < L < p + m), is flagged BOUNDARY and carries no
coordinate. A suffix-array value that puts the
seed past the end of the text (p + m > 2L, which only a damaged sample can
give) is flagged BOUNDARY too.

Host data structures
--------------------

Descriptor ring
~~~~~~~~~~~~~~~

Each ring is an array of 2^RING_SIZE descriptors of 64 bytes at ``RING_BASE``.
Producer and consumer indices are 16-bit free-running counters; descriptor i
is at slot ``i mod 2^RING_SIZE``. The host writes descriptors, then the new
producer index to ``RING_PROD`` (the doorbell). The engine fetches descriptors
in order and advances ``RING_CONS`` as it fetches each one. A write to
``RING_PROD`` that enables byte 0 or 1 is a doorbell, including one that
writes the index it already holds. Every doorbell that leaves ``PROD - CONS``
(mod 2^16) above the ring size is a ring fault, also when the count was
already above it. The count is checked only while the ring is enabled, so
doorbells written while it is disabled are checked together when ENABLE is
set, and a count above the size then is one ring fault.
Clearing ENABLE stops the ring's descriptor fetch, and its open batches
complete normally.

Descriptor
~~~~~~~~~~

======= ====== ===================================================================
Offset  Size   Field
======= ====== ===================================================================
0x00    1      Job type: 0 count, 1 SMEM, 2 locate
0x01    1      Reserved, zero
0x02    2      Minimum SMEM length, 1 to 320 (SMEM and locate; zero for count)
0x04    2      Read count, 1 to 4,096
0x06    2      Locate cap, 1 to 1,023 (locate; zero otherwise)
0x08    8      Read data address, 32-byte aligned
0x10    8      Length table address, 32-byte aligned
0x18    8      Result area address, 32-byte aligned
0x20    4      Result area size in bytes, a multiple of 32
0x24    2      Re-seed length: 0 (off) or 1 to 320 (SMEM and locate; zero for count)
0x26    2      Re-seed width: 1 to 65,535 when the re-seed length is not zero,
               zero otherwise
0x28    8      Tag, returned in the completion record
0x30    16     Reserved, zero
======= ====== ===================================================================

Read i occupies 320 bytes at ``read address + 320 * i``, one byte per base; the
bytes past its length are not read. A, C, G and T are accepted in either case;
any other byte is N. The length table holds one 16-bit length per read.

Descriptor checks
~~~~~~~~~~~~~~~~~

A descriptor is faulty, and its batch completes with DESC_FAULT and
dispatches nothing, when any of these holds: a reserved field is not zero, the
job type is above 2, the read count is 0 or above 4,096, the minimum length of
an SMEM or locate job is outside 1 to 320, the cap of a locate job is outside
1 to 1,023, a count job has a nonzero minimum length, cap, re-seed length or
re-seed width, an SMEM job has a nonzero cap, the re-seed length of an SMEM
or locate job is above 320, exactly one of the re-seed length and the
re-seed width is zero, an address is not 32-byte aligned, the result size is not a
multiple of 32 or is smaller than the summary table, or the result area
``[address, address + size)`` is not inside the ring's result window
``[WIN_BASE, WIN_LIMIT)``.

Result area
~~~~~~~~~~~

The result area begins with the summary table, 16 bytes per read at
``result address + 16 * i``. The record stream follows at
``result address + align32(16 * count)`` and holds 32-byte records up to the
end of the area. Records are appended in the order the engine produces them.

Summary entry (count job):

======= ====== ============================================================
Offset  Size   Field
======= ====== ============================================================
0x00    5      k
0x05    5      l
0x0A    5      s (zero when the pattern does not occur; k and l are then 0)
0x0F    1      Status
======= ====== ============================================================

Summary entry (SMEM and locate jobs):

======= ====== ============================================================
Offset  Size   Field
======= ====== ============================================================
0x00    2      Number of SMEM records written for the read
0x02    4      Number of position records reserved for the read
0x06    8      Reserved, zero
0x0E    1      Flags: bit 0 LIST_OVERFLOW, bit 1 RESULT_OVERFLOW, bit 2 CAPPED,
               bit 3 RESEED_OVERFLOW
0x0F    1      Status
======= ====== ============================================================

Every byte not named is zero, and byte 0x0E of a count summary is zero.

SMEM record:

======= ====== ============================================================
Offset  Size   Field
======= ====== ============================================================
0x00    5      k
0x05    5      l
0x0A    5      s
0x0F    1      Record type 1
0x10    2      Read index
0x12    2      Match start in the read (first base)
0x14    2      Match end in the read (one past the last base)
0x16    2      Number of position records that follow (locate; 0 for SMEM)
0x18    1      Flags: bit 2 CAPPED, bit 3 RESEED (found by a re-seed search)
0x19    7      Reserved, zero
======= ====== ============================================================

Position record (locate):

======= ====== ============================================================
Offset  Size   Field
======= ====== ============================================================
0x00    5      Offset within the contig (forward coordinate)
0x05    3      Reserved, zero
0x08    2      Contig index
0x0A    1      Strand: 0 forward, 1 reverse
0x0B    1      Flags: bit 0 BOUNDARY
0x0C    1      Status of this position
0x0D    2      Occurrence number j within its SMEM
0x0F    1      Record type 2
0x10    2      Read index
0x12    5      Suffix-array value (text position p)
0x17    9      Reserved, zero
======= ====== ============================================================

Completion ring and record
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ring has a completion ring of 2^CPL_SIZE records of 32 bytes at
``CPL_BASE``. The engine writes record i at slot ``i mod 2^CPL_SIZE``, waits
for its write response, then advances ``CPL_PROD`` and raises the ring's
completion interrupt. The host reads records up to ``CPL_PROD`` and writes its
own ``CPL_CONS``. Completions of one ring are in descriptor order, and a
ring's next completion record is written only after the response to the
previous one.

======= ====== ============================================================
Offset  Size   Field
======= ====== ============================================================
0x00    8      Tag from the descriptor
0x08    2      Descriptor sequence number (the ring index it was fetched at)
0x0A    1      Batch status
0x0B    1      Job type
0x0C    4      Record slots used in the record stream
0x10    2      Reads finished with status OK
0x12    2      Reads finished with another status
0x14    12     Reserved, zero
======= ====== ============================================================

The batch status is OK, DESC_FAULT, RING_FAULT (descriptor fetch error),
WRITE_ERROR (a result write failed), or ABORTED. A batch that completes with
DESC_FAULT or RING_FAULT has zero in both read counts and in the record
count. The tag and job type of a RING_FAULT completion are not defined,
because its descriptor may never have been read; the sequence number
identifies it.

The record count is the number of record slots the batch placed: every SMEM
record written and, for a locate job, the position slots reserved with it.
In a batch that completes with status OK every one of these slots is
written before the completion record. In a batch that completes with
ABORTED or WRITE_ERROR a slot may be left unwritten, because the positions
of an aborted ring and the records after a failed write are dropped.

Completion credit
~~~~~~~~~~~~~~~~~

A ring takes an epoch, and so fetches a descriptor, only while its open
epochs plus its unread completions (``CPL_PROD - CPL_CONS``) are fewer than
its completion ring size. Every batch therefore has a completion slot waiting
for it, and a ring whose host does not read completions stops only itself.

Registers
---------

Registers are 32 bits. Unlisted addresses read zero and ignore writes with
OKAY. 40-bit and 64-bit values are split into LO (bits 31:0) and HI words.
Bits outside a register's field read zero and ignore writes. A write to an
RO register is ignored and answered OKAY, except a write of 1 to a ring's
CLEAR bit.

Global registers
~~~~~~~~~~~~~~~~

======= =============== ==== ===================================================
Address Name            Type Description
======= =============== ==== ===================================================
0x0000  ID              RO   0x4B464D49
0x0004  VERSION         RO   0x00010100 (release 1.1, with re-seeding)
0x0008  CONTROL         RW   Bit 0 COUNTER_CLEAR: writing 1 clears every
                             counter; reads 0
0x000C  STATUS          RO   Bit 0 ENGINE_IDLE
0x0010  IRQ_STATUS      W1C  Bits 15:0 completion of ring q, bits 31:16 error or
                             abort done of ring q
0x0014  IRQ_ENABLE      RW   Same bits; ``irq`` = OR of status AND enable
0x0018  PARAM0          RO   log2 CONTEXTS [3:0], log2 LIST_DEPTH [7:4],
                             log2 MSHRS [11:8], log2 PORT_IDS [15:12],
                             log2 WALKS [19:16], log2 EPOCHS [23:20],
                             CLUSTERS [27:24]
0x001C  PARAM1          RO   log2 LINES [3:0], log2 CONTIGS [7:4]
======= =============== ==== ===================================================

ENGINE_IDLE is 1 when no epoch is open and no context, walk, DRAM read or host
transfer is busy.

Index registers
~~~~~~~~~~~~~~~

These accept writes only while ENGINE_IDLE is 1; otherwise the write is
answered SLVERR and has no effect. Every accepted write to one of them
invalidates the whole bucket cache. They read back their values.

======= ================== ===================================================
Address Name               Description
======= ================== ===================================================
0x0100  BUCKET_BASE_LO/HI  Byte address of bucket 0, 64-byte aligned (40 bits)
0x0108  SAMPLE_BASE_LO/HI  Byte address of sample 0 (40 bits)
0x0110  KMER_BASE_LO/HI    Byte address of 12-mer entry 0, 64-byte aligned
0x0118  PRIMARY_LO/HI      Sentinel row (40 bits)
0x0120  COUNT_A_LO/HI      C(0)
0x0128  COUNT_C_LO/HI      C(1)
0x0130  COUNT_G_LO/HI      C(2)
0x0138  COUNT_T_LO/HI      C(3)
0x0140  TEXT_LEN_LO/HI     n, the number of real symbols
0x0148  FWD_LEN_LO/HI      L, the forward length
0x0150  SAMPLE_SHIFT       s, 0 to 7 (bits 2:0)
0x0154  CONTIG_COUNT       Number of contigs, 1 to CONTIGS
0x0158  CONTIG_INDEX       Index of the next contig start to write (log2
                           CONTIGS bits, 13:0 at the default size)
0x015C  CONTIG_START_LO    Start bits 31:0, held until the HI write
0x0160  CONTIG_START_HI    Start bits 39:32; the write stores the start at
                           CONTIG_INDEX and increments CONTIG_INDEX
======= ================== ===================================================

Counters
~~~~~~~~

Counters at 0x0200 + 8i are 64-bit (LO, HI), read-only, and count from reset
or COUNTER_CLEAR. Reading LO latches HI, so LO then HI gives one consistent
value. Several units may count in the same cycle and every event is counted.

=== ================== ========================================================
i   Counter            Event counted
=== ================== ========================================================
0   Descriptors        A descriptor fetched without error and passed to
                       decoding, whether or not it passes its checks
1   Reads finished     A read's summary entry taken for writing (one per read
                       of every batch that dispatches reads)
2   Extension steps    A bidirectional extension step by one base, one per
                       step whatever its number of bucket reads; 12-mer
                       lookups and LF steps are not counted
3   Bucket lookups     A bucket lookup in a cluster's cache, for an extension
                       step (one or two) or an LF step (one; two LF steps of
                       one bucket taken in one cycle make one lookup)
4   Cache hits         A bucket lookup that found its line in the cache
5   DRAM reads         An AR handshake on any of the four DRAM ports
6   Direct reads       A bucket read sent without an MSHR (none free that the
                       lookup may take; see below)
7   Positions located  A position record with status OK taken for writing,
                       BOUNDARY or not
=== ================== ========================================================

An event counts when it happens, not when its batch completes; an event
in the same cycle as COUNTER_CLEAR is not counted.

A search lookup leaves the last ``MSHRS/8`` free MSHRs of its cache bank to
locate walks, so direct reads can happen with MSHRs free. The engine's own
choice of MSHR or direct read is not otherwise visible at the ports.

Ring registers
~~~~~~~~~~~~~~

Ring q's registers are at ``0x1000 + 0x40 * q``. BASE, SIZE, CPL_BASE, CPL_SIZE
and the window accept writes only while the ring is disabled and has no open
epoch; otherwise SLVERR.

====== =============== ==== =====================================================
Offset Name            Type Description
====== =============== ==== =====================================================
0x00   BASE_LO/HI      RW   Descriptor ring base, 64-byte aligned
0x08   SIZE            RW   log2 of the entry count, 0 to 15
0x0C   PROD            RW   Producer index (doorbell), 16 bits
0x10   CONS            RO   Consumer index, 16 bits
0x14   CPL_BASE_LO/HI  RW   Completion ring base, 32-byte aligned
0x1C   CPL_SIZE        RW   log2 of the completion entry count, 0 to 15
0x20   CPL_PROD        RO   Completion index, 16 bits
0x24   CPL_CONS        RW   Host's completion consumer index, 16 bits
0x28   WIN_BASE_LO/HI  RW   Result window base
0x30   WIN_LIMIT_LO/HI RW   Result window limit (exclusive)
0x38   CONTROL         RW   Bit 0 ENABLE; bit 1 ABORT (write 1 to start an
                            abort, reads 1 while it runs)
0x3C   STATUS          RO   Bit 0 ABORT_DONE, bit 1 FAULT, bit 2 BUSY,
                            bits 15:8 first error code; bit 31 CLEAR (write)
====== =============== ==== =====================================================

BUSY is 1 while the ring has an open epoch or a descriptor fetch in flight.
Writing 1 to CLEAR while the ring is disabled and not busy clears ABORT_DONE,
FAULT and the error code and sets PROD, CONS, CPL_PROD and CPL_CONS to zero;
otherwise the write is answered SLVERR. CLEAR leaves IRQ_STATUS unchanged.
A ring must be cleared after a fault or an abort before it is enabled again.
After reset every ring is disabled with all indices zero.

Jobs
----

Every read of a batch finishes with exactly one summary entry and a status.

Count
~~~~~

The result is the bi-interval of the whole pattern. For a pattern of length m
at least 12, the engine looks up the 12-mer of the last twelve bases, then
extends backward by bases m-13 down to 0, stopping as soon as the size is 0.
A shorter pattern starts from the one-base interval of its last base. A
pattern with an N finishes with N_IN_PATTERN and size 0 without a search. The
summary holds k, l and s, with k = l = s = 0 when the pattern does not occur.

SMEM
~~~~

Each read is searched as BWA-MEM's first round: the anchor loop of
``mem_collect_intv`` with ``bwt_smem1a``, a minimum interval size of 1 and no
maximum, keeping SMEMs of length at least the minimum length. Ns split the
read into fragments and an anchor is never an N. A fragment shorter than the
minimum length can hold no record, so whether it is searched is free; if it
is, a DRAM or format error in that search still ends the read with its
status. From anchor x the forward
pass extends right, pushing the interval onto the list whenever its size
changes, up to the fragment's end; the backward pass then extends the list
leftward, longest first, compacting survivors, and emits a match when the
first candidate dies and its start is below the last emitted start. The next
anchor is the end of the longest forward match.

The forward pass from anchor x starts at length twelve from the 12-mer table
only when the bases x to x+11 lie in the fragment, the 12-mer occurs, and
``x + 11 - fragment start`` is below the minimum length; otherwise it starts
from the one-base interval. The dropped candidates end within eleven bases of
x and cannot reach the minimum length, so the output is unchanged.

The list holds 64 intervals. A forward pass that would push a 65th stops at
that length: the 65th interval is dropped, the backward pass runs on the 64
listed, and the next anchor is the end of the longest of them. The read's
summary carries LIST_OVERFLOW. The equivalence with one-base seeding above
holds only for reads whose list does not overflow; on a read that overflows,
the output is that of the search as described here, with the table start.

Each step of a context depends on the one before, so the search time of a
read grows with its list. The backward pass from anchor x makes at most
64 x steps, and a 320-base read at most about 41,000 steps in all. A read of
a long homopolymer that matches the reference, such as 320 A against a
300-base run of A, reaches that bound; when its buckets stay in the cache it
runs for up to about a million cycles without a DRAM or host transfer, and
its batch completes only after it.

Records of one read come in search order: anchors in increasing position,
and within an anchor in the order the backward pass emits them (decreasing
start). With re-seeding on, the records of an anchor's re-seed searches
follow that anchor's records (see below). The order of records between reads
is free.

Re-seeding
~~~~~~~~~~

A descriptor with a nonzero re-seed length turns on BWA-MEM's second round
for its batch. Every long and rare SMEM of the first round is searched again
from its middle, asking for matches that occur more often than it does. With
both fields zero the batch runs exactly as without re-seeding. BWA-MEM's
defaults for a minimum length of 19 are a re-seed length of 28 and a width
of 10.

Every search takes a minimum interval size m. The first round uses m = 1,
which is the search described above. With m above 1 three rules change:

- the forward pass pushes the interval whenever its size changes, as before,
  and stops after that push at the first extension whose size is below m;
- a backward candidate dies when its extended size is below m;
- the 12-mer start also needs the 12-mer's size to be at least m.

A search whose one-base start interval is already below m (a base that
occurs no more often than the source SMEM) pushes that interval at the first
size change and reports it, as ``bwt_smem1a`` does. A re-seed search can
therefore report a match whose size is not above its source's. This needs
the middle base of a qualifying SMEM to occur exactly s times in the text, so
at most 65,535 times, which happens only on a tiny or skewed reference,
because every base of a genome of a few megabases occurs far more often.

A base that does not occur in the text at all starts an interval of size 0,
which is below m in either round. The search then goes on to the end of the
fragment, since the size cannot change, and reports a match of size 0 when it
is at least the minimum length. A locate job writes no position for it, and
in the first round such a match qualifies for a re-seed with m = 1. This
too is what ``bwt_smem1a`` does, and it can only happen on a reference that
lacks one of the four bases.

The containment test (a match is emitted only if its start is below the last
emitted start) looks at the outputs of the same search only. It is cleared
at the start of every first-round anchor and of every re-seed search, as
BWA-MEM clears its output at each call of ``bwt_smem1a``.

A first-round SMEM ``[b, e)`` with size s qualifies when it is reported (e - b
is at least the minimum length), e - b is at least the re-seed length, and
s is at most the re-seed width. Each qualifying SMEM gets one re-seed search
from anchor ``floor((b + e) / 2)`` with m = s + 1, over the fragment of its
source. The re-seed search is one anchor's forward and backward pass; its
outputs are kept when they reach the minimum length, their SMEM records
carry the RESEED flag, and they are never re-seeded themselves. A re-seed
search whose list overflows sets LIST_OVERFLOW as in the first round.

The context records each qualifying SMEM (its middle and its size) as the
backward pass emits it, in a pending store of four entries. When the
first-round anchor's backward pass ends, the context runs one re-seed search
for each pending entry in the order they were recorded, and then goes on
with the next first-round anchor. A qualifying SMEM that finds the store
full (the fifth of one anchor) is still written, but not re-seeded, and the
read's summary carries RESEED_OVERFLOW. A qualifying SMEM is re-seeded
whether or not its record fits in the result area; on a locate job the
records of re-seed searches are placed and located like every other SMEM
record, under the same reservation and RESULT_OVERFLOW rules.

As a multiset, the SMEM records of a read with none of LIST_OVERFLOW,
RESULT_OVERFLOW and RESEED_OVERFLOW equal the output of BWA-MEM's first two
rounds in ``mem_collect_intv`` with ``min_seed_len`` the minimum length,
``split_len`` the re-seed length and ``split_width`` the re-seed width,
filtered by the minimum length. BWA-MEM's third round (``max_mem_intv``) is
not run. For example, take a 150-base read that matches the reference once,
whose bases 60 to 89 also occur twice elsewhere, with minimum length 19,
re-seed length 28 and width 10. The first round reports ``[0, 150)`` with
size 1, which qualifies; its re-seed search from anchor 75 with m = 2
reports ``[60, 90)`` with size 3, flagged RESEED, right after ``[0, 150)``.

An error, an abort or a ring fault in a re-seed search ends the read exactly
as in the first round, and the pending entries end with the context.

A re-seed search from anchor x makes at most ``fragment end - x`` forward
steps and 64 steps per base of its backward pass, like a first-round anchor,
so at most about 20,800 steps for a 320-base read. A read has at most one
re-seed search per first-round SMEM record, and first-round SMEMs have
distinct starts, so a 320-base read makes at most about
41,000 + 320 x 20,800, about 6.7 million, steps in all. In practice a re-seed
search costs about as much as one first-round anchor, but it usually starts
from the one-base interval and its early steps read two buckets.

Locate
~~~~~~

The SMEM search runs as above. Each SMEM with interval ``(k, l, s)`` is located
at ``min(s, cap)`` rows: ``k .. k+s-1`` when s is at most the cap, and otherwise
``k + j * floor(s / cap)`` for j = 0 to cap - 1. The SMEM record then flags
CAPPED, and so does the summary; s equal to the cap is not capped. The engine
reserves the SMEM record and its position records together, before the
read's summary, and writes occurrence j into the slot j + 1 places after
the SMEM record. Only the slots are fixed: positions are written in any
order, within an SMEM and between SMEMs, also of one read. An SMEM whose
records do not all fit in the result area is not written or walked, nor is
any later SMEM of the same read, and the summary carries RESULT_OVERFLOW.
The summary's CAPPED flag is set when any SMEM of at least the minimum
length has s above the cap, written or not. A position with the BOUNDARY
flag has zero offset and contig index and keeps its strand, suffix-array
value and occurrence number. A position whose walk reads a failing
line has status MEM_ERROR (FORMAT_ERROR for a bucket line with nonzero
reserved bits, or for a walk that runs past n steps), its read index,
occurrence number and record type, and zero elsewhere. A failed walk does
not change its read's status, and the ring records the error as it does for
a read.

Status codes
------------

==== ================ =========================================================
Code Name             Raised by
==== ================ =========================================================
0x00 OK               The read finished normally
0x01 N_IN_PATTERN     A count pattern contains an N
0x02 LENGTH_ERROR     The read's length is outside 1 to 320; no search
0x03 MEM_ERROR        SLVERR or DECERR on a bucket, 12-mer or sample read
0x04 FORMAT_ERROR     Nonzero reserved bits in a bucket or 12-mer entry
0x05 HOST_ERROR       SLVERR or DECERR reading the read's length or bases
0x06 ABORTED          The ring was aborted before the read finished
0x07 DESC_FAULT       Batch: the descriptor failed its checks
0x08 WRITE_ERROR      Batch: a result write failed
0x09 RING_FAULT       Batch and ring: descriptor fetch error, doorbell overflow,
                      completion write error
==== ================ =========================================================

A read with a MEM_ERROR or FORMAT_ERROR ends at the failing step and writes
an empty interval (count) or the records written so far (SMEM). Its summary
carries the flags raised before the failure. A HOST_ERROR on the length
table ends every read whose length came in the failing burst; on the read
data it ends that read. A read that ends N_IN_PATTERN, LENGTH_ERROR or
HOST_ERROR has a summary of zeros apart from its status. Every status from
LENGTH_ERROR to RING_FAULT also records the ring's first error code and
raises its error interrupt. N_IN_PATTERN and ABORTED describe the read, not
a fault, and do neither.

The error interrupt is raised when the engine finds the error, at every
error of the ring, whether or not the host has cleared the bit since the
ring's first error. For a batch this can be before its completion record is
written: a DESC_FAULT or RING_FAULT batch raises it as its descriptor
reaches decoding, and a WRITE_ERROR batch at the response of its first
failed write. A failed descriptor fetch and a doorbell overflow raise it as
they happen, on a ring that has already faulted too. Errors found close together can raise
it once for all of them.

Errors, abort and reset
-----------------------

Write errors
~~~~~~~~~~~~

A result write that fails sets the batch status WRITE_ERROR; later records
of the batch are dropped and its summaries are still counted. The record
counts and flags of the batch's summaries are then not defined. A completion
record write that fails is not followed by a CPL_PROD update: the ring
faults (FAULT set, error interrupt, and RING_FAULT as first error code if the
ring had none), stops fetching, and its remaining epochs drain and are freed
without completion records. The
host recovers by disabling the ring, clearing it and reprogramming it.

Abort
~~~~~

Writing ABORT to a ring stops its descriptor fetch; reads not yet dispatched
finish with ABORTED, contexts and walks of the ring stop at their next event
once their outstanding reads have returned, and the ring's epochs complete in
order with batch status ABORTED, each with its completion record. ABORT_DONE
is set, and the error interrupt raised, when the ring has no open epoch and
no fetch in flight. A ring fault stops the ring the same way, with one
difference: a descriptor that has not yet been passed to decoding when its
ring faults (its fetch is still in flight, or it was fetched and waits behind
the failed one, since descriptors of a ring are decoded in ring order) is not
decoded, and its batch completes with RING_FAULT and no reads, like the one
whose fetch failed. Batches whose descriptors were already decoded complete
with ABORTED. ABORT_DONE is set only by an abort that the host asked for;
after a fault the ring shows FAULT, and BUSY falls once its epochs have
drained. The summary of a read that finishes with ABORTED defines only its
status byte.

Reset
~~~~~

Reset clears all control state, every register and every queue. While
``rst_n`` is low every VALID and READY output of the five interfaces is low,
so no port accepts a transfer in reset. Because ``rst_n`` is the ARESETn of
all five interfaces, the far ends reset with the engine and no response from
before a reset arrives after it. A register access in the first cycle after
reset completes normally. An orderly stop disables the rings and waits for
ENGINE_IDLE before reset.

The VALID and READY outputs must be low in the cycle in which ``rst_n``
falls, so ``rst_n`` reaches them through gates rather than a register. The
engine's constraints take ``rst_n`` at the engine's pin at most 208 ps (10 %
of the 2,083 ps period) after the clock edge, from a reset register next to
the engine, and the engine then takes at most another 625 ps (30 %) to each
VALID and READY output. These outputs therefore settle within 40 % of the
period like every other output, which leaves the far end of each interface
60 % for the wire and its own input.

Held DRAM port
--------------

A DRAM port whose ``arready`` stays low, for thousands of cycles if need be,
stops only the work that needs it. Every context and every walk has at most
one request waiting for issue, and requests wait per port, so reads for the
other ports go on. Because reads spread evenly over the ports, each context
and walk comes to wait on the held port within a few of its own steps, and
the engine's read rate on the other ports falls as that happens. Nothing is
lost, and every result is exact after the port takes reads again.

Inside a cluster, a request that is ready at the head of its port's list is
picked within the bounds below, counted over the cycles in which every port
it needs has room for picks and every cache bank it needs takes lookups. The
count starts again when one of its ports has no room. A search step that has
waited 32 to 40 cycles may leave its list for the cluster's one aged-step
slot, which takes the places the step needs as each port has room.

=========================================== ==========
Head                                        Bound
=========================================== ==========
LF step, or search step of one bucket       24 cycles
Search step of two buckets                  120 cycles
Each half of the aged step, once it holds   6 cycles
its places
=========================================== ==========

A port that both lookups and 12-mer or sample reads of one cluster wait for
is shared between them. The bounds count the reads that the DRAM port takes
from that cluster's queue for it: while lookups wait, the port opens to them
within 27 of those reads, and a waiting 12-mer or sample read enters the
queue within 30 of them. The DRAM port serves the clusters in turn, so when
every cluster has reads waiting for it these are up to 4 x 27 and 4 x 30 of
the port's own reads.

Shared resources
----------------

=============================================== ===============================
Requests that meet                              Outcome
=============================================== ===============================
Two reads of a batch finish at once             Summaries are written in any
                                                order; each at its own index
Records of two reads in one result area         Appended in arrival order;
                                                order between reads is free
Positions of two SMEMs                          Written in any order, each
                                                into its reserved slot
Two batches of one ring                         Completions in descriptor order
Batches of different rings                      Completion order is free
Two steps on one bucket line                    Both served; merged in one MSHR
                                                while the line is in flight
                                                in one, else each read alone
An index write while a job runs                 Refused with SLVERR
A register write and a doorbell in one cycle    AXI4-Lite serializes them
Two reads of one ARID                           Returned in issue order
=============================================== ===============================
