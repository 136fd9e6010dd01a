Instruction cache
=================

``cu_icache`` is the 32 KiB, 8-way instruction cache of the slow path, with
64-byte lines in 64 sets. The set index (address bits 11:6) lies inside the
page offset, and since the fetch port receives physical addresses, we take
both the index and the tag (bits 47:12) from the physical address. Misses go
to sixteen MSHRs, which are also the ids of the AXI4 read master. The cache
is non-blocking on the AXI side, while the fetch port answers its requests
one at a time and in order, which is all an in-order slow path needs.

Organization
------------

==================  =========================  ==============================
Array               Size                       Built from
==================  =========================  ==============================
data banks          16 x 64 x 256 bits         ``cu_ram_1p``, one per way and
                                               half-line
fetch tags          8 ways x 2 parities x      flops (``cu_icache_tags``)
                    32 x 36 bits
probe tags          same as the fetch tags     flops (``cu_icache_tags``)
valid bits          64 x 8                     flops
pseudo-LRU          64 x 7                     flops
MSHRs               16 entries                 flops (``cu_icache_mshr``)
MSHR line buffers   16 x 512 bits              flops
==================  =========================  ==============================

A data bank holds one half-line of one way for every set, so bank ``(w, 0)``
holds bytes 0 to 31 and bank ``(w, 1)`` bytes 32 to 63 of way ``w``. A fetch
needs at most two half-lines, the one holding the block start (low) and the
next one (high). These always have different address bit 5, so they sit in
different banks and one cycle reads both, for all eight ways.

The tags are stored one way per word. A fill therefore writes one tag with
no read first, which matters because the RAM wrapper has no write mask. Even
and odd sets are kept in separate arrays, each with one read port. When the
high half-line lies in the next line, its set has the other parity, so both
tags are read in the same cycle. When it lies in the same line, both halves
use the same tag read. The next line may be on another page, and the
requester then gives its physical address in ``paddr_hi``. Each tag array is
32 x 36 bits, under the size where the RAM wrapper is required, so the tags
are flops.

There are two copies of the tags. The fetch copy is read by the fetch port
and the probe copy by the invalidation port (and later by the prefetcher).
Fills write both copies in the same cycle. Valid bits and the replacement
state are flops shared by both copies, so fence.i can clear the whole cache
in one cycle.

The MSHR line buffers come to 8 Kib, above the size where the RAM wrapper is
normally used. They are flops because an R beat writes one entry in the same
cycle as a fill reads another, and the wrapper has one port.

Fetch timing
------------

============  ==============================================================
Cycle         Work
============  ==============================================================
t             request handshake, data bank read of the needed half-lines,
              tag compare from flops, hit ways registered
t+1           way select from the registered one-hot hit ways, response on
              a hit of every needed half, next request accepted
============  ==============================================================

The tag compare and the data read both start from ``fetch_req_i`` in cycle
t. The registered hit ways drive an AND-OR select over the eight ways in t+1,
so the response path is the SRAM clock-to-output plus that select and the
output mux. A half with ``need_lo`` or ``need_hi`` low is neither read nor
compared, and is treated as hit (its data is zero). A request with nothing
needed is answered in t+1.

``fetch_req_ready_o`` depends only on registers, never on the request valid.
It is low while a request waits for a miss, in the cycle a waiting fill takes
from fetch, and in reset. Hits can therefore be accepted every cycle.

Misses
------

The accepted request sits in the demand register. Every half has a ``done``
bit, set at the handshake when the half hit or is not needed. In t+1 we copy
the hit halves from the banks into the demand's own 512-bit buffer, before a
fill can overwrite the bank's read data. A half that is not done then looks
at the MSHRs every cycle:

* a matching MSHR that is not stale means the line is already on its way (a
  merge), so the half waits,
* a matching stale MSHR means the half must wait until that MSHR drains,
  because the AXI side never carries two requests for one line,
* no match means the half allocates an MSHR for its line.

At most one MSHR is allocated a cycle, the low half first. When the fill of
its line goes (see below) and is not stale, the half copies its 32 bytes
from the MSHR buffer, or takes the error flag when the line came back with
an AXI error. Once both halves are done, the response is given from the
buffer in the next cycle.

``fetch_flush_i`` drops the waiting request, and no response is given for
it. The requester raises it only in a cycle without a response. MSHRs
already allocated are not touched, so their lines still come in and are
installed, and a new request for the same line merges.

``ev_miss_o`` pulses once for each line a request misses on, counted when
the half allocates an MSHR or first finds a live one. When both halves miss
on different lines, the second event is delivered one cycle after the first.

MSHRs and the AXI side
----------------------

============  ==============================================================
Field         Meaning
============  ==============================================================
``valid``     the entry holds a line request
``line``      line address (physical address bits 47:6)
``demand``    allocated by a demand miss (always set for now)
``prefetch``  allocated by the prefetcher (reserved, never set for now)
``stale``     an invalidation or fence.i hit the line, so do not install
``sent``      the AR has been loaded into the AR register
``beats``     which of the two beats have arrived
``err``       a beat came back with ``resp`` not OKAY
============  ==============================================================

The MSHR index is the AXI id. Every request is one AR with ``len`` 1,
``size`` 5, INCR burst, ``prot`` 3'b100 and the line address. The AR
channel is driven from a register, which is loaded with the lowest unsent
entry and held until ``m_axi_arready_i``. ``m_axi_rready_o`` is high in
every cycle after reset, because each entry has room for both of its beats.
The beats of one id arrive in order, so an entry's first beat goes to bytes
0 to 31 and its second to bytes 32 to 63. Beats of different ids may arrive
in any order and interleave.

An entry with both beats is full. One full entry at a time is selected as
the fill, lowest index first, and the selection is registered, so the
buffer read in the fill cycle is a plain 16-to-1 mux. The fill is offered
to the cache until it goes, and the entry is freed in the cycle it goes.

A fill that is neither stale nor in error installs the line. It writes both
data banks of the victim way, both tag copies, the valid bit and the
replacement state in one cycle. Because a fetch reads every way, the fill
can go only in a cycle without a fetch handshake. A fill that is stale or in
error installs nothing and goes at once.

Victim choice
-------------

The victim is the lowest-numbered invalid way of the set. When all eight are
valid we follow the pseudo-LRU tree. Node ``n`` has children ``2n+1`` and
``2n+2``, and a set bit means the less recently used side is the upper half
of the ways. The tree is touched (made to point away from the way) by every
hit in t+1 and by every install. For example, with node bits 0 and 5 set and
the others clear, the walk goes upper at the root, lower at node 2 and upper
at node 5, which gives way 5.

Invalidation and fence.i
------------------------

At the invalidation handshake we read the probe tags of the line's set and
clear the valid bit of the matching way. Every MSHR holding the line is
marked stale in the same cycle. A stale line is not installed, and a demand
waiting on it allocates a new MSHR once the stale one has drained.
``inval_ready_o`` is low only in reset and the first cycle after it.

``fencei_i`` is high for one cycle. It clears every valid bit and marks
every MSHR stale. Fills already selected in that cycle see the stale flag at
once and are not installed.

A fetch that read the line before the handshake still delivers the old
bytes, including a demand whose other half is still waiting for a fill.

Conflict rules
--------------

===========================================  ================================
Meeting in one cycle                         Outcome
===========================================  ================================
fill and fetch handshake                     the fetch goes first, the fill
                                             waits
fill refused in 4 cycles in a row            ``fetch_req_ready_o`` is held low
                                             in the next cycle and the fill
                                             goes
invalidation and fill of the same line       the fill is stale, nothing is
                                             installed
invalidation of the victim way being filled  the clear wins, the way is
                                             invalid afterwards
fence.i and any fill                         the fill is stale, nothing is
                                             installed
invalidation and a fetch hitting the line    the fetch delivers the old bytes
fence.i and a fetch handshake                the fetch may hit on old lines
fill and a demand half waiting on the line   the half takes the data in the
                                             fill cycle
flush and a demand waiting on an MSHR        the demand is dropped, the MSHR
                                             completes and installs
===========================================  ================================

A clear always wins over a set of the same valid bit, and an assertion checks
it (``ClearBeatsWrite``).

Example of a miss
-----------------

Take a block starting at physical address ``0x8000_1230`` whose last
instruction reaches into the next line, with both halves needed. The low
half-line is ``0x8000_1220`` (set 8, bank half 1) and the high half-line is
``0x8000_1240`` (set 9, bank half 0). The low half hits in way 2, and the
high half misses.

=====  ======================================================================
Cycle  Event
=====  ======================================================================
0      request handshake. Banks ``(*, 1)`` read set 8 and banks ``(*, 0)``
       read set 9. Even tags are read at index 4 (set 8), odd tags at index 4
       (set 9). Low half hits way 2, high half misses
1      no response. The low half is copied from bank ``(2, 1)`` into the
       buffer. No MSHR holds line ``0x200_0049``, so the high half
       allocates MSHR 0, and ``fetch_req_ready_o`` stays low
2      ``ev_miss_o`` pulses, and the AR register is loaded with id 0 and
       address ``0x8000_1240``
3      ``m_axi_arvalid_o`` high, handshake when the L2 is ready
k      first beat of id 0 arrives (bytes 0 to 31)
k+1    second beat arrives with ``last``, and the entry is full
k+2    MSHR 0 is selected as the fill
k+3    fill goes: set 9 has no invalid way, so pseudo-LRU picks way 6. Banks
       ``(6, 0)`` and ``(6, 1)``, both tag copies, the valid bit and the tree
       are written. The high half copies bytes 0 to 31 of the line and is
       done. MSHR 0 is freed
k+4    response with the buffer, ``fetch_req_ready_o`` high again
=====  ======================================================================

Note that the response order here depends only on when line ``0x8000_1240``
completes. The beats of other lines may arrive before, after or between its
two beats.

Assertions
----------

The RTL checks that every response answers the one open request, that
``fetch_req_ready_o`` is low while a request waits, that the two requested
half-lines are adjacent, that hit ways and probe matches are one-hot or
zero, that no two MSHRs hold one line, that the AR payload is stable until
its handshake, that every R beat names an outstanding MSHR with a beat still
missing (``last`` on the second), that a stale fill is never written, that
no fill writes in a fetch handshake cycle, and that a clear wins over a
write of the same valid bit.
