Instruction cache
=================

``cu_icache`` is the 32 KiB, 8-way instruction cache of the slow path, with
64-byte lines in 64 sets. The set index (address bits 11:6) lies inside the
page offset, and since the fetch port receives physical addresses, we take
both the index and the tag (bits 47:12) from the physical address. Misses go
to sixteen MSHRs, which are also the ids of the AXI4 read master. The cache
is non-blocking on the AXI side, while the fetch port answers its requests
one at a time and in order, which is all an in-order slow path needs. The
fetch-directed prefetcher (``cu_prefetch``) walks the FTQ ahead of the slow
path and sends the lines it finds through a probe port, which filters them
against the tags and the MSHRs and reads the missing ones into the cache.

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
and the probe copy by the invalidation port and the prefetcher.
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

The accepted request sits in the demand register (see Fill choice for the
cycles in which it loads). Every half has a ``done`` bit, set at the
handshake when the half hit or is not needed. In t+1 we copy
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

Demand-miss events
------------------

``ev_miss_o`` counts the lines a request misses on, in cycle t+1, the cycle
in which a hit would have been answered. It is 2 when both halves miss on
different lines and 1 when they miss on one line. It is formed from the
demand register alone, so the count does not depend on what the MSHRs hold:
a miss that merges into an MSHR counts, and a line sent again after its fill
went stale does not count again. A request flushed in t+1 has still missed.

``ev_stall_o`` is high in every demand-miss stall cycle. We define a
demand-miss stall cycle as a cycle in which the cache holds an accepted fetch
request that is not answered because a needed half-line has not arrived. For
a miss accepted in cycle t whose line is written in cycle k, the cycles t+1
to k are stall cycles, and the response follows in k+1. A hit never stalls,
and a request that waits on a line already in flight for a prefetch stalls
only until that fill. The counter ``cuicstall`` adds these cycles, and the
prefetch benefit is measured on it.

MSHRs and the AXI side
----------------------

============  ==============================================================
Field         Meaning
============  ==============================================================
``valid``     the entry holds a line request
``line``      line address (physical address bits 47:6)
``demand``    allocated by a demand miss
``prefetch``  allocated by the prefetcher
``stale``     an invalidation or fence.i hit the line, so do not install
``fenced``    fence.i hit the line, so no demand may take it either
``sent``      the AR has been loaded into the AR register
``beats``     which of the two beats have arrived
``err``       a beat came back with ``resp`` not OKAY
============  ==============================================================

One MSHR is allocated a cycle, by a demand half when one wants an MSHR,
otherwise by the prefetcher. A prefetch takes an MSHR only while more than
four are free (``DemandReserve``), so the last four always go to demand
misses. No two MSHRs ever hold one line, stale or not.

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
can go only in a cycle in which no request can be accepted (see Fill
choice). A fill that is stale or in error installs nothing and goes at once.
An entry in error therefore leaves in the first cycle it is offered, two
cycles after its last beat at the earliest, and a request accepted before
that cycle merges with it and takes the error (see AXI4 read master in
:doc:`interface`). A prefetch fill is installed like any other and touches
the replacement state of its way.

Fill choice
-----------

An installing fill does not look at the fetch handshake. It waits while
``fetch_may_valid_i`` and ``fetch_req_ready_o`` are both high, whether or
not a request comes, and in a response cycle that repeats a kill (see Kills
and old bytes). It goes in any other cycle. The slow path raises
``fetch_may_valid_i`` whenever it may raise ``fetch_req_valid_i`` in that
cycle: for a re-request, and for every block that the steer stage offers,
before the FTQ has chosen its path (see :doc:`slow_path` and :doc:`ftq`).
``fetch_req_valid_i`` must imply ``fetch_may_valid_i``.

We do it this way for timing. The request of a block waits on the micro-op
cache's tag compare and hit, because only a block that misses there is
offered to the slow path. If the fill watched the handshake, that hit would
reach the fill, the kills, the LRU state, the valid bits and the MSHR's
release in the cycle of the hit, which leaves them too little time. None of
these depends on the hit.

The data banks and the demand register follow the same rule. The banks are
read, and the register's fields (line, hit ways, ``done`` and the other
per-half bits) load, in every cycle in which ``fetch_may_valid_i`` and
``fetch_req_ready_o`` are both high. Only ``demand_valid_q`` and
``demand_first_q`` wait for ``fetch_req_valid_i``. The register is free
whenever the cache is ready, so a load for a block that goes to the fast
path overwrites nothing that is still needed, and every use of the fields is
gated by one of the two valid bits. The cost is a bank read for blocks that
go to the fast path. The hit then reaches only the two valid bits and not
the wide demand register.

The unit's timing alone with its port delays is given in :doc:`synthesis`,
"Results". Those figures hold the unit's inputs at the port delay, so they
do not show the path from the micro-op cache's compare. That path is timed
only in the joined netlist.

Two other cuts were looked at and not taken. Issuing the read of every
steered block whatever its path, and cancelling it for fast blocks, frees the
request from the hit too. But at a fast-to-slow switch the slow block would
then wait behind a cancel, which flushes S1 and costs a cycle, and a switch
may cost at most one bubble. Touching the LRU from a registered hit a cycle
later would not help either, because the touch of a demand hit already comes
from the demand register, and the hit reached the LRU through the fill.

The cost is that fills also wait on blocks that go to the fast path. While
the micro-op cache streams, a block is offered in nearly every cycle, so an
installing fill waits its four cycles and then takes the port from fetch, as
it does under slow-path traffic. In that cycle ``fetch_req_ready_o`` is low,
and a provisional block that goes to both paths waits a cycle, because its
slow copy needs the port. A demand miss is not delayed, because
``fetch_req_ready_o`` is low while a demand waits, so its fill goes at once.

Victim choice
-------------

The victim is the lowest-numbered invalid way of the set. When all eight are
valid we follow the pseudo-LRU tree. Node ``n`` has children ``2n+1`` and
``2n+2``, and a set bit means the less recently used side is the upper half
of the ways. The tree is touched (made to point away from the way) by every
hit in t+1 and by every install. For example, with node bits 0 and 5 set and
the others clear, the walk goes upper at the root, lower at node 2 and upper
at node 5, which gives way 5.

Prefetcher
----------

``cu_prefetch`` keeps its own FTQ pointer, which runs between the steer
pointer and the tail. It takes every block at the pointer whatever its path,
because a block ahead of steer has no path yet, and a block resident in the
micro-op cache simply hits in the probe, since that cache is inclusive. The
pipeline has three steps.

==========  ================================================================
Step        Work
==========  ================================================================
walk        read the FTQ entry at the pointer (page offset of the start,
            final length, translation, whether the final record is in) and
            form the physical addresses of its one or two lines, registered
            as candidates
filter      drop a candidate already in the queue or among the recently
            probed lines, and enqueue the others into the 16-entry queue
probe       present the head line at the probe port every cycle
==========  ================================================================

The walk reads one block a cycle. The block's first line is the line of its
start. Its second line is taken when the start offset in the line plus twice
the length in parcels plus two bytes passes 64, which covers a last
instruction that straddles the block end. When the start line is the last of
the page, the second line is the first line of the second physical page, and
only when the translation says the block crosses. A line in a faulting page,
and a line whose ``pmp_deny`` bit is set, is never a candidate.

The length is the final one from P3. The entry holds the micro-BTB's guess
until P3's record arrives, and that guess can be shorter than the block, so
the walk stops at an entry until its record has been written or arrives in
the same cycle. The prefetcher keeps no state of its own for this. It reads
the FTQ's final-seen bit of the entry through its read port, where a record
of the same cycle already counts and already supplies the length (see
:doc:`ftq`). Only the youngest entry can be without its record, because P2
enqueues nothing while P3 is held, so the walk loses at most the cycle in
which it catches up with the predictor.

A block is enqueued only when the queue has room for two lines (14 or fewer
held), so a block is never split. While the queue has no room, the candidate
waits and the pointer stops. The recently probed lines are the last eight
lines that left the queue through the probe. They are kept so that a loop
does not probe its lines again on every pass. Because a recently probed line
is assumed present or in flight, fence.i clears all of them and an
invalidation handshake clears the one it names, so that such a line is
prefetched again when a block needs it.

In the probe cycle the cache reads the probe copy of the tags for the head
line and looks it up in the MSHRs, stale ones included. A line that is
present or has an MSHR is dropped. Otherwise the line takes an MSHR and its
read goes out like a demand miss, provided that no demand half wants an MSHR
in the same cycle and more than four MSHRs are free. Otherwise the head
waits and is probed again in the next cycle. An invalidation takes the probe
port and the head then waits as well. A dropped or issued line leaves the
queue and enters the recently probed lines.

The prefetcher never holds the FTQ. When steer passes the pointer, the
pointer jumps to steer. Any squash, whether from the back end, the
continuity check or predecode, clears the queue and the candidates, and in
the next cycle the pointer restarts at steer. A squash with ``all`` set also
clears the recently probed lines. Clearing ``cuctrl.prefetch_en`` clears all
of it and stops the walk. With ``PREFETCH_EN`` 0 the unit is not built, the
probe port is tied off and all sixteen MSHRs serve demand misses.

============  ===============================================================
Event         Meaning
============  ===============================================================
``cupfreq``   prefetch reads issued, one per MSHR allocated by the probe
``cupfdrop``  candidates dropped, at the filter (queued or recently probed)
              and at the probe (present or in an MSHR), up to three a cycle
============  ===============================================================

For example, take a loop of blocks A, B and C, where B ends in line L and C
starts in L. The walk of B enqueues L, and the walk of C finds L in the queue
and drops it. On the next pass the three blocks are walked again, and L is
among the recently probed lines unless eight other lines were probed since
or L was invalidated, so it is dropped again without a probe.

Invalidation and fence.i
------------------------

At the invalidation handshake we read the probe tags of the line's set and
clear the valid bit of the matching way. Every MSHR holding the line is
marked stale in the same cycle. A stale line is not installed. An
invalidation takes the probe port from the prefetcher, which waits a cycle.

``fencei_i`` is high for one cycle. It clears every valid bit and marks
every MSHR stale and fenced. Fills already selected in that cycle see both
flags at once and are not installed.

The order of fetches and invalidations is specified in the interface
specification (Line invalidation). A fetch accepted in the handshake cycle
still hits on the line, and a demand half that was already waiting still
takes the stale fill. For the latter we keep a ``bound`` bit in each demand
half. It is set in every cycle after the handshake in which the half waits on
a live MSHR of its line or allocates one, so a half accepted in the
invalidation cycle or later is never bound to the stale MSHR. It waits for
that MSHR to drain and then allocates a new one. A fill made stale by fence.i
serves nobody, bound or not. For example, a demand for line L allocates
MSHR 3 in t+1. An invalidation of L in t+5 makes MSHR 3 stale. Its fill in
t+25 is not installed, but the demand takes the bytes and is answered in
t+26. A fetch of L accepted in t+5 or later finds MSHR 3 stale and reads L
again.

Kills and old bytes
~~~~~~~~~~~~~~~~~~~

The micro-op cache is kept inclusive through two kill outputs, each naming a
set and a way. Port 0 reports a valid line evicted by a fill and port 1 a
line removed by the invalidation port, both in the cycle of the change. The
slow path keeps the way of each half it was given and drops a block from the
fill unit when a kill names one of its ways in the response cycle or later.

Bytes that a demand half holds can therefore outlive their line: a hit whose
line is invalidated in the handshake cycle, a half that is done while the
other half waits and whose line is evicted or invalidated meanwhile, and a
half served by a stale fill, whose line was never installed. Each of these
sets the half's ``stale`` bit. In the response cycle of a demand with a stale
half, the cache repeats the kill for it (port 0 for the low half, port 1 for
the high half) with the half's set and the way it reports, which for a stale
fill is the victim way that was not written. No fill is installed and
``inval_ready_o`` is low in that cycle, so neither port has another user. A
fill that has taken a cycle from fetch after four refusals may not wait any
longer, so a response with a stale half that falls into that cycle is held
back by one cycle instead.
The repeated kill may also remove the micro-op cache windows of an unrelated
line in that way, which costs only a refill.

Conflict rules
--------------

===========================================  ================================
Meeting in one cycle                         Outcome
===========================================  ================================
fill and a possible request                  the fill waits, whether or not
(``fetch_may_valid_i`` and ready high)       the request comes
fill refused in 4 cycles in a row            ``fetch_req_ready_o`` is held low
                                             in the next cycle and the fill
                                             goes
invalidation and fill of the same line       the fill is stale, nothing is
                                             installed
invalidation of the victim way being filled  the clear wins, the way is
                                             invalid afterwards
fence.i and any fill                         the fill is stale and fenced,
                                             nothing is installed and no
                                             demand takes it
invalidation and a stale fill for a bound    the half takes the bytes, nothing
demand half                                  is installed, and the response
                                             repeats the kill
response with a stale half and a waiting     the fill waits a cycle, unless it
fill                                         has taken the cycle from fetch,
                                             and then the response waits
invalidation and a prefetch probe            the invalidation uses the probe
                                             port, the probe waits
demand and prefetch allocation in one cycle  demand allocates, the prefetch
                                             probes again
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
       allocates MSHR 0, and ``fetch_req_ready_o`` stays low. ``ev_miss_o``
       is 1 and ``ev_stall_o`` rises
2      the AR register is loaded with id 0 and address ``0x8000_1240``
3      ``m_axi_arvalid_o`` high, handshake when the L2 is ready
k      first beat of id 0 arrives (bytes 0 to 31)
k+1    second beat arrives with ``last``, and the entry is full
k+2    MSHR 0 is selected as the fill
k+3    fill goes: set 9 has no invalid way, so pseudo-LRU picks way 6. Banks
       ``(6, 0)`` and ``(6, 1)``, both tag copies, the valid bit and the tree
       are written. The high half copies bytes 0 to 31 of the line and is
       done. MSHR 0 is freed. This is the last stall cycle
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
every request is covered by ``fetch_may_valid_i``, that no fill writes in a
fetch handshake cycle, and that a clear wins over a write of the same valid
bit. For the prefetcher it checks that a prefetch never takes one of the
last four free MSHRs, that no read goes out for a line that the cache holds
or that an MSHR holds, that a probe never meets an invalidation, that a
fenced fill serves no demand, and that the prefetch queue never holds more
than 16 lines, never writes a full slot and keeps its head stable while the
probe waits. A response that repeats a kill installs no fill and takes no
invalidation in its cycle.
