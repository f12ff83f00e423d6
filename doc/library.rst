Library modules
===============

Every unit builds its queues, arbiters and memories from six library modules
in ``rtl/lib/``. They share one clock ``clk`` and, where they hold control
state, the synchronous active-low reset ``rst_n``. While ``rst_n`` is low every
valid and ready output of the library is low. The RAM wrappers have no reset,
because their contents are never reset.

kn_fifo
-------

``kn_fifo #(WIDTH, DEPTH)`` is a first-word-fall-through FIFO. ``m_valid`` is
high whenever the FIFO holds an entry, and ``m_data`` is the oldest entry
then. ``s_ready`` is a register output that is high when the FIFO is not full,
so a push into a full FIFO is never accepted, even in a cycle with a pop.
Below the full level a push and a pop can both happen in every cycle. A push
into an empty FIFO shows up on ``m_valid`` in the next cycle. ``DEPTH`` can be
any integer from 1 up. Note that ``s_ready`` is low in the first cycle after
reset.

==========  =========  ================  =====================================
Port        Direction  Width             Meaning
==========  =========  ================  =====================================
s_valid     in         1                 Push request
s_ready     out        1                 Not full (register)
s_data      in         WIDTH             Entry to push
m_valid     out        1                 An entry is held
m_ready     in         1                 Pop
m_data      out        WIDTH             Oldest entry
count       out        clog2(DEPTH+1)    Entries held, including any that the
                                         RAM-backed form is still fetching
==========  =========  ================  =====================================

Up to 4,096 bits (``WIDTH * DEPTH``) the entries are flops. Above that they go
to a ``kn_ram_1r1w`` and a two-entry head buffer of flops sits in front of the
output, so ``m_data`` still comes from flops and the RAM's read latency is
hidden. In that form ``count`` also includes an entry that is on its way from
the RAM to the head buffer. A push goes straight into the head buffer while
the RAM holds nothing and the head has room after the entry in flight, even in
the cycle that entry arrives, when both are written. Without that, a pop
could empty the head while the RAM read of the next entry was still in flight,
and ``m_valid`` would be low for a cycle with an entry held (for example
``DEPTH`` 3 with the head holding one entry and the RAM one, and a pop).

kn_skid
-------

``kn_skid #(WIDTH)`` is a two-entry skid buffer that cuts the timing path in
both directions. ``s_ready``, ``m_valid`` and ``m_data`` are register outputs.
It moves one transfer per cycle while the output is not stalled, and it has the
same ports as the FIFO without ``count``.

kn_rr_arb
---------

``kn_rr_arb #(N)`` grants one of ``N`` requests in round-robin order. The
grant is combinational from ``req`` and an internal pointer. The pointer moves
past the granted requester only in a cycle where ``advance`` is high, which
the user drives when the granted request was actually taken. A request that is
held is therefore granted within ``N`` taken grants.

============  =========  =================  ===================================
Port          Direction  Width              Meaning
============  =========  =================  ===================================
req           in         N                  Requests
grant         out        N                  One-hot grant, zero when ``req`` is
                                            zero
grant_index   out        max(1, clog2(N))   Index of the grant
advance       in         1                  The granted request was taken
============  =========  =================  ===================================

After reset requester 0 has the highest priority.

RAM wrappers
------------

``kn_ram_1rw #(WIDTH, DEPTH)`` has one port (``en``, ``we``, ``addr``,
``wdata``, ``rdata``). ``kn_ram_1r1w #(WIDTH, DEPTH)`` has a write port
(``wen``, ``waddr``, ``wdata``) and a read port (``ren``, ``raddr``,
``rdata``). Addresses are ``max(1, clog2(DEPTH))`` bits wide. Both follow
these rules:

- The read latency is one cycle. ``rdata`` is valid in the cycle after the
  read and holds its value until the next read.
- In ``kn_ram_1rw`` a write cycle does not change ``rdata``.
- In ``kn_ram_1r1w`` a read and a write of the same address in one cycle
  return the old data. A user that needs the new data must bypass it.
- An address at or above ``DEPTH`` must not be used.

In simulation both wrappers are plain register arrays. With ``KN_MACROS``
defined, which synthesis and the elaboration check do, an array of more than
4,096 bits is built from PDK macros, and a smaller one stays in flops.
``kn_ram_1rw`` uses the one-port fakeram tiles and ``kn_ram_1r1w`` the 1R1W
fakeregfile tiles:

=============  ===================================================
Wrapper        Tile shapes (words x bits)
=============  ===================================================
kn_ram_1rw     2048x39, 256x256, 64x256, 128x64, 256x32, 256x34
kn_ram_1r1w    128x64, 64x64, 32x46
=============  ===================================================

The wrapper picks the one shape that gives the least macro area, by the areas
in the PDK's Liberty files, when the array is tiled in depth and in width (a
512x512 array becomes four 256x256 tiles, 512 words of 160 bits twelve 128x64
fakeregfile tiles). The upper address bits select the row of tiles. The macros do not hold their
output between reads, so the wrapper keeps the last word read in a register
of ``WIDTH`` flops and selects it when the previous cycle had no read. Users
that care about area should therefore pick a ``WIDTH`` close to a multiple of
a tile width.

The simulation models of the macros are in ``rtl/lib/macros/``. They are
stricter than the macros' own views: the output is unknown after any cycle
without a read. ``make test`` runs the library tests with these models too.

kn_ready_lists
--------------

``kn_ready_lists #(ENTRIES, LISTS, WIDTH, ID_W, LIST_W, READS)`` holds one
entry per requester and keeps every entry on one of ``LISTS`` ready lists,
one per port or per bank and port. A unit pushes an entry with its data
(``push_valid``, ``push_id``, ``push_list``, ``push_data``), each port takes
the head of its own list (``head_take``), and a head can move to another
list with its data kept (``head_move``, ``head_move_to``). A list whose port
stops taking reads keeps its entries while the other lists go on at their
own rate. The heads (``head_valid``, ``head_id``, ``head_data``), ``count``
and ``busy`` are registers.

Each list holds its waiting entries in a bitmap of ``ENTRIES`` bits and
picks them round robin by id, with a two-level find-first in groups of 32
that starts above the id it picked last. A picked id is read from a
``kn_ram_1r1w``, one read a cycle for each RAM copy (``READS``, 1 or 2), and
lists without a head are served first. The data lands in three places of
flops per list, the first of which is the head, so a list can lose its head
every cycle while its reads keep up. A list with a free place and entries
left asks for a read ahead whenever the RAM has no urgent read, so a quiet
list fills all three places. A push always writes the RAM, while a
move only sets a bit in its new list.

=========================================== =================================
Event                                       Result
=========================================== =================================
A push or move into a list that is empty    Head in the next cycle; the push
once this cycle's head leaves               goes first, then the move from
                                            the lowest-numbered list
A head leaves and entries remain            New head within 3 cycles while no
                                            other list lacks a head, within
                                            ``LISTS + 2`` otherwise
Several lists waiting                       ``READS`` heads refilled a cycle
An entry waits                              Head after at most
                                            ``ENTRIES + 3`` departures of its
                                            list
A list holds three or more entries and has  All three places hold entries,
given no head for ``3 * LISTS`` cycles      so three heads can leave in the
                                            next three cycles
=========================================== =================================

A push must not name an id that is held, except one taken in the same
cycle. ``head_take`` and ``head_move`` come only with ``head_valid``, and
never both for one list.

Checkers
--------

Every instance of a library module carries a bound checker
(``rtl/chk/kn_lib_bind.sv``):

==================  ===========================================================
Checker             What it asserts
==================  ===========================================================
kn_fifo_chk         ``count`` never exceeds ``DEPTH`` and follows pushes and
                    pops, no ready while full, no valid while empty, the output
                    holds its offer, and entries leave in the order they came
kn_skid_chk         Both sides hold valid and data stable until ready
kn_rr_arb_chk       The grant is one-hot, within ``req``, nonzero when ``req``
                    is nonzero, and matches ``grant_index``
kn_ram_chk          No unknown address with an enable high
kn_ready_lists_chk  Pushes only of ids not held, departures only of heads, every
                    head held on its own list with its pushed data and on no
                    other, ``count`` equal to the entries held, and the refill
                    and order bounds above
==================  ===========================================================

``kn_hs_chk #(WIDTH)`` (ports ``clk``, ``rst_n``, ``valid``, ``ready``,
``data``) checks the same handshake rule on any interface, and units bind it
to their own.
