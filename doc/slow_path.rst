Slow path and micro-op queue
============================

The slow path turns fetch blocks into instructions for the decoders. It has two
stages after the steer stage. S1 (``cu_align``) issues the instruction cache
request and aligns the returned bytes. On its way from S1 into S2 the block
is predecoded and checked against its prediction (``cu_pdcheck`` inside
``cu_predecode``), and S2 allocates its placeholders in the micro-op queue
(``cu_uopq``) and hands its instructions to the decoders. Blocks move
through both stages in FTQ order, one per cycle.

Timing
------

The block is dispatched in cycle d (P2 of a provisional block).

=====  ========  ===========================================================
Cycle  Stage     Work
=====  ========  ===========================================================
d      dispatch  block handshake, cache request issued combinationally
d+1    S1        cache response, rotation, final record of a provisional
                 block, instruction starts, micro-op count and prediction
                 check for both entry parcels
d+2    S2        entry parcel, early redirect, allocation, instruction
                 buffer write
d+3    decode    buffer read, decoders write micro-ops into their
                 placeholders
d+4    deliver   first micro-op leaves the queue
=====  ========  ===========================================================

The fast path delivers three cycles after dispatch, so this stage count is
fixed. Work that does not fit a stage is moved ahead, never into a new stage.

A block is accepted whenever S1 has a free entry, so ``blk_ready_o`` is the
inverse of "both entries valid" and comes straight from S1's flops. The FTQ
builds the valid of a P2 offer from this ready (see :doc:`ftq`, P2 offer), so
the ready must not depend on anything that arrives late in the cycle, such as
a squash, a cancel, a final record, the cache's ready or a field of the
offered block. At
one block per cycle S1 holds one block, and the second entry absorbs a stall
of S2 while the next response arrives. The cache answers one request at a
time, and its response is written into the entry that issued it.

Normally the accepted block issues its request in the same cycle. When the
port is not free, the block is held in its entry with its request marked
unsent (``ent_unsent_q``), and the request goes out later from the entry's
own registers. The port is not free when

* the cache is not ready (``ic_req_ready_i`` low),
* a re-request or an older unsent request uses it,
* a cancel flushes the outstanding request (see Cancel), or
* a squash comes in the same cycle.

The port serves a re-request first, then the oldest unsent request, then the
offered block. A block whose start page faults needs no request and holds
only its fault status. An accepted block therefore waits in S1 for exactly
the cycles it would wait at the steer stage if the ready looked at the port,
and the cache takes its request in the same cycle as it would then. For
example, block A misses at t and block B is offered at t+1. B is accepted
into the second entry with its request unsent, and the cache takes that
request at t+k, in the cycle A's response arrives.

The free entry loads the offered block in every cycle in which
``blk_may_valid_i`` and ``blk_ready_o`` are both high, whether or not the
block comes to the slow path. Only the entry's valid bit and the pending
request wait for ``blk_valid_i``, which follows the micro-op cache's hit.
This keeps the hit, which comes late from the micro-op cache's tag compare,
off the wide path into the entry records.

S2 fires when the queue takes the block (``alloc_ready_i``, see "Micro-op
queue") and the decoders are ready (``insn_ready_i``). Allocation and the
hand-off of every instruction happen in that one cycle.

Cache request
-------------

The request names the half-line that holds the block start and, when the
block reaches the next half-line, that one too. With ``p`` the parcel index
of the start inside its half-line, ``need_hi`` is set when ``p + len >= 16``.
The equality case is included because a 32-bit instruction in the last
parcel straddles into the next half-line. The second half-line takes
``trans.ppn1`` when it lies across a page boundary (start bits 11:5 all
ones). A half in a faulting page is not requested.

A half-line in a line that PMP denies (``trans.pmp_deny0`` for the line that
holds the start, ``pmp_deny1`` for the line after it) is not requested
either. The half-line after the start lies in the line after it when the
start is in the upper half of its line.

For a provisional block the length is the micro-BTB's guess. S1 watches
``final_valid_i`` for the block's pointer, replaces the length, slots, taken
slot and target, and keeps the block until that record has arrived. If the
final length needs the second half-line and it was not requested, the block
requests both halves again and ignores the first response. For a block whose
request is still unsent, this re-request is simply its first request. The re-request is
raised in the cycle the final record arrives and goes ahead of any new block.
On a hit the first response also comes in that cycle, so the cache takes the
re-request at once and the block reaches S2 one cycle late. When the cache is
still busy the re-request is held until it is taken.

When a squash drops the S1 block whose request is outstanding,
``ic_flush_o`` is raised in that cycle, unless the response arrives in the
same cycle. No response is expected for a flushed request.

Next to the request, S1 raises ``ic_req_may_valid_o`` in every cycle in
which it would request if the block that the steer stage offers came to the
slow path. It is formed like ``ic_req_valid_o``, with ``blk_may_valid_i`` in
place of ``blk_valid_i``. ``blk_may_valid_i`` is the FTQ's offer before the
path choice (``sp_may_valid_o``), so it is high for blocks that go to the
fast path too, and it must be high whenever ``blk_valid_i`` is. A re-request
and an unsent request raise both outputs. The cache holds its fills back on
``ic_req_may_valid_o``, which does not wait on the micro-op cache's hit (see
:doc:`icache`, Fill choice). For example, a block that hits in the micro-op
cache and is final goes to the fast path alone. S1 sees ``blk_valid_i`` low
and ``blk_may_valid_i`` high, raises no request but raises
``ic_req_may_valid_o`` when it has a free entry and the block's start does
not fault, and a fill that waits in the cache stays back in that cycle.

Cancel
------

A provisional block that the steer stage hands to both paths waits in S1 for
its final record, and the micro-op cache path waits for the same record. When
the final range is covered, the fast path keeps the block and raises
``cancel_valid_i`` with the block's pointer in the cycle after the record
arrives, because the micro-op cache decides from registers. A cancel is
exactly one cycle long. It names an entry that is still waiting, and S1 then
drops that entry as if a squash had named it alone, or a block that left S1
in the record's cycle and is now in S2. S2 then drops it before it allocates
or raises an early redirect, and takes the next block in the same cycle. When
the range is not covered, the fast path drops its copy instead and the slow
path carries on as for any provisional block.

A cancel never raises a re-request, and it holds back new requests only in
the cycle it flushes one or drops the oldest unsent request. The table gives
what S1 does in each case.

=========================================  ==========================================
Case in the cancel cycle                   What S1 does
=========================================  ==========================================
request of the cancelled entry             entry dropped, ``ic_flush_o`` raised, no
outstanding, no response                   request of any kind issued in this cycle
response of the cancelled entry arrives    response discarded with the entry, no
                                           flush, other requests may go out
cancelled entry already holds its data     entry dropped, no flush
cancelled entry's request is unsent        entry dropped, no flush, and only a
                                           re-request may be issued in this cycle
                                           when it was the oldest unsent request
final length needs the upper half-line     no re-request, the entry is dropped
that was not read
the other entry has a re-request waiting   re-request issued unless the cancel
                                           flushes, in which case it goes next cycle
cancelled entry is the head                the other entry, if valid, becomes head
cancelled entry is the younger one         head stays, the freed entry takes the
                                           next block
block offered by the steer stage           accepted when an entry is free, with
                                           its request unsent if a flush is raised
squash drops the block                     the fast path raises no cancel, the
                                           squash drops the entry
squash keeps the block                     cancel and squash both apply, nothing is
                                           issued because of the squash
reset                                      no cancel, S1 is empty
=========================================  ==========================================

An early redirect or a continuity refusal reaches S1 as a squash without
``all`` and falls under the two squash rows.

The FTQ offers no head in a squash cycle, but it does not hold back a P2
offer for the squash (see :doc:`ftq`, P2 offer), and the ready does not look
at the squash either. Such a block carries the FTQ's tail pointer, which is
always younger than the block that any squash keeps. S1 takes it into the
free entry and applies the squash to it in the same cycle, so the entry stays
invalid. The offer cancel that names it in the next cycle finds nothing.

The FTQ cancels a P2 offer that it did not enqueue in the cycle after the
offer (``offer_cancel_i``, see :doc:`ftq`, Offer cancel). S1 treats it like
the cancel above, and the two may arrive in one cycle for different blocks. The cancelled block is provisional and gets no final
record, so it is always still waiting in S1 and never reaches S2. A copy of
the same block that S1 takes in the cancel cycle goes into the free entry and
stays, because a cancel names only the entries held before the edge. For
example, block B with pointer 12 is taken at t, its request is outstanding at
t+1 when the cancel for 12 arrives, so S1 drops B and raises ``ic_flush_o``.
A block offered at t+1 is accepted with its request unsent, and the request
goes out at t+2.

Alignment
---------

S1 rotates the two half-lines so that the block start is parcel 0 and keeps
17 parcels, the block plus the second half of a straddling last
instruction. Halves that were not read or came back with ``err_lo`` or
``err_hi`` are zeroed. With each block S2 receives one fault status per
half: the page fault of that half's page, otherwise an access fault when PMP
denies that half's line or its error bit was set.

Instruction starts
------------------

An instruction belongs to the block that holds its first parcel. The entry
parcel is 1 when the previous block fell through, its last instruction
straddled its end, and this block starts at that end. Otherwise it is 0. S2
keeps the end address and the straddle flag of the last block that allocated
on either path for this comparison, and clears the flag on a squash with
``all``. The comparison is made in S2, but the block is checked in S1 (see
Check ahead of S2), so the check runs for both entry parcels and S2 picks one.

The entry parcel is therefore final only once the block before has
allocated. The micro-op queue shows this with ``next_ptr_o``, the FTQ
pointer of the next block it will take. Nothing that depends on the entry
parcel is accepted or raised until that pointer names the S2 block. The
allocation and the hand-off to the decoders are accepted only then anyway,
because the queue takes only the next block, and the early redirect is not
raised before then. For example, a fast-path block whose
last 32-bit instruction straddles into the S2 block may allocate in the same
cycle as the S2 block is checked. In that cycle S2 still holds the end of an
older block, so the check for entry parcel 0 would read the upper half of the
straddling instruction as an instruction start. S2 raises nothing until the
next cycle, when its entry parcel is 1.

From the entry parcel, parcel ``k + 1`` starts an instruction when parcel
``k`` starts a 16-bit one, and parcel ``k + 2`` does when parcel ``k``
starts a 32-bit one. Every start below ``len`` is owned by the block. A
32-bit instruction that starts in the last parcel straddles the block end, so
the block's exit is then two bytes past its end.

The examples below use 32-byte blocks. A block ``[0x101E, 0x103E)`` whose
last parcel holds a 32-bit ``addi`` owns it, and its exit is ``0x1040``. The
next block ``[0x103E, ...)`` starts with entry parcel 1, so its first
instruction is at ``0x1040``. The same rule covers a straddle across a line
and across a page, since the second parcel is read from the next half-line.

A block may own no instruction at all, for example ``[0x1020, 0x1022)``
after a straddle at ``0x101E``. It allocates zero micro-ops, passes through
S2 and still takes part in the continuity check.

Faults
------

An instruction faults when one of its parcels lies in a faulting half. A
half faults with the page fault of its page, or with an access fault when PMP
denies its line or the cache answered with an error. The
first faulting instruction ends the block and is handed to the decoders as
one fault instruction (``fault`` set). When only its second half faults,
``fault_second`` is set and the trap value is ``pc + 2``. The instructions
after it are dropped. The block ends there and is marked as not falling
through.

==================================  =========================================
Case                                Result
==================================  =========================================
32-bit at ``0x2FFE``, page 0x3000   instructions up to ``0x2FFC``, then a
faulting                            fault at ``0x2FFE`` with ``fault_second``
block ``[0x3FE0, 0x4000)``, page    the whole block. The next half-line is
0x4000 faulting, 16-bit at          not requested. The next block faults at
``0x3FFE``                          ``0x4000`` with ``fault_second`` clear.
block ``[0x1FF0, 0x2010)``, page    instructions up to the jump, then an
0x2000 faulting, ``c.j`` back at    early redirect. The fault lies past the
``0x1FFC``                          first point and is not delivered.
block ``[0x7030, 0x7050)``, line    instructions up to ``0x703E``, then an
0x7040 denied                       access fault at ``0x7040``. The upper
                                    half-line is not requested.
32-bit at ``0x707E``, line 0x7080   instructions up to ``0x707C``, then an
denied                              access fault at ``0x707E`` with
                                    ``fault_second``
block ``[0x70E0, 0x7100)``, line    the whole block, with no fault. The next
0x7100 denied                       block faults at ``0x7100``.
==================================  =========================================

Prediction check
----------------

Every owned start is decoded in parallel for its size, control-transfer type
and direct target. Types follow the BTB's rules: ``jal`` with ``rd`` equal to
``x1`` or ``x5`` is ``BrCall``, ``c.j`` and other ``jal`` are ``BrJump``, and
``jalr``, ``c.jr`` and ``c.jalr`` give ``BrRet``, ``BrInd`` or
``BrIndCall``. A slot matches an instruction when it starts there and has the
same type and size.

The block is cut at the first instruction with a point of any of these kinds.
Within one instruction a fault wins, then a missed jump, then a wrong target,
then a false slot.

=============  ==================================  =====================================
Kind           Condition                           Early redirect
=============  ==================================  =====================================
missed jump    ``jal`` or ``c.j`` that is not the  to its target, its type, taken
               block's matching taken slot
wrong target   matching taken slot on a direct     to the real target, its type, taken
               branch or jump whose target is not
               the block's target
false slot     a slot on a start that holds no     to the next instruction, ``BrNone``,
               control transfer of its type, or a  not taken, ``false_slot`` bits set
               slot on the second half of an
               instruction
fault          see Faults                          none
=============  ==================================  =====================================

S2 raises the redirect only while the queue names its block as the next to
allocate (see Instruction starts), so early redirects reach recovery in FTQ
order whichever path raises them. The redirect carries the resolving
instruction's parcel offset, the new length (offset plus size, at most 16),
its type, size and target.
``false_slot`` marks every false slot that lies at or before the end of the
resolving instruction. A slot on parcel 0 of a block with entry parcel 1 lies
in the previous block's instruction. It raises a false-slot redirect with
offset 0 and length 1 to ``start + 2``, and the block owns nothing.

Examples:

* A block ``[0x1FF0, 0x2010)`` with no slots holds ``c.j -12`` at
  ``0x1FFC``. The block is cut after the jump (length 7) and redirected to
  ``0x1FF0`` as ``BrJump``.
* A block ``[0x5000, 0x5020)`` has a taken ``BrCond`` slot at offset 2 where
  ``0x5004`` holds ``c.nop``. The block ends after the ``c.nop`` (length 3)
  and restarts at ``0x5006`` with ``false_slot`` = ``01``.
* A block ``[0x6000, 0x6008)`` predicts the ``beq`` at ``0x6004`` taken to
  ``0x6100``, but its offset gives ``0x6044``. The redirect goes to
  ``0x6044``, ``BrCond``, taken, offset 2, length 4.

S2 raises ``early_valid_o`` from the first cycle in which ``next_ptr_o``
names the block until recovery takes it. The redirect is registered on its way to recovery, so the squash
that answers it comes one cycle later, and by then the block has usually
allocated and left S2. The register does not take the repeat raised while the
block waits in S2, nor a raise for a block that the squash of the same cycle
drops. Recovery answers with a squash that keeps the named block, and that is
the only squash that keeps the S2 block, so we stop raising it then. The
block stays cut at the same point because the check sees the same bytes. The
blocks in S1 and S2 behind it are dropped by the same squash before they
allocate.

Instruction hand-off
--------------------

Instructions that survive the cut are packed into ``insn_o`` from lane 0 in
address order. Each carries its first placeholder (``slot``), which is
``alloc_slot_i`` plus the micro-ops of the instructions before it.

We pick each lane's data by the rank of its instruction among the owned
starts, and not among the surviving ones. The surviving instructions are
always the first owned ones, so both ranks agree wherever a lane is valid,
and ``insn_valid_o`` alone says where the cut is. A lane past the cut may
therefore carry the data of an owned instruction that was cut off, and a
lane past the last owned instruction carries that of parcel 0. For example, a block
whose third instruction is a ``jal`` that was not predicted taken has its
first three owned instructions in lanes 0 to 2 with valid bits set, and its
fourth owned instruction in lane 3 with the valid bit clear. An AMO
other than ``lr`` and ``sc`` (``funct3`` W or D and a defined ``funct5``)
takes two placeholders, and every other instruction takes one. The count is
at most 17 (15 compressed instructions and an AMO in the last parcel).

``pred_taken`` is set on the instruction in the block's taken slot. For the
instruction that raised the redirect it follows the redirect, so a missed
jump is marked taken and a false slot is marked not taken. ``block_end`` is
set on the last instruction the block owns after the cut.

========================  ====================================================
Allocation field          Value
========================  ====================================================
``count``                 micro-ops of the surviving instructions
``first_pc``              ``start + 2 * entry``
``exit_pc``               address after the last surviving instruction
``fell_through``          no cut and not predicted taken, or cut by a false
                          slot
``from_fast``             0
========================  ====================================================

Check ahead of S2
-----------------

We run ``cu_pdcheck`` with ``CheckInS1`` set on the aligned block that S2
loads (``s2_load``), from the cache response, and register the result
(``pd_check_t``) beside ``s2_blk_q``. The allocation, the lanes, the early
redirect and the fill record all leave the unit with the 833 ps output delay,
so the predecode and the check cannot sit between S2's registers and those
outputs. No stage is added, because the check fills the second half of S1,
where otherwise only the rotation runs.

The entry parcel of a block depends on the block ahead of it, which may
still be in S2 or in the fast path's F2 in the same cycle. We therefore
check every block for both entry parcels, and the record holds one outcome
(``pd_outcome_t``) for each. The per-parcel decode is shared, and only the
starts, the cut, the count and the lane ranks are built twice.

==================  ==========================================================
Outcome field       Meaning
==================  ==========================================================
``count``           micro-ops up to and including the cut point
``exit_len``        exit in parcels from the start
``end_len``         length after the cut, used for the early redirect and the
                    end that the next block compares with
``fell_through``    as in the allocation record
``straddle``        the last surviving instruction straddles the end
``early``           a point other than a fault was found
``point_*``         offset, type, size, taken and target of the redirect
``false_slot``      false slots at or before the point
``lane_valid``      the lane's instruction survives the cut
``lane_taken``      ``pred_taken`` of the lane
``lane_end``        ``block_end`` of the lane
``lane_offset``     parcel of the lane's instruction
``lane_uops``       micro-ops before the lane's instruction
==================  ==========================================================

The fault and the second-half flag of an instruction at each parcel do not
depend on the entry parcel and are held once. S2 compares the entry, picks
the outcome, forms the addresses from ``s2_blk_q.start`` and selects the
lane bits from ``s2_parcels_q`` by ``lane_offset``. Apart from the
handshake gates, the only inputs that reach an S2 output are
``alloc_slot_i``, through one add into ``insn_o.slot``, and
``alloc_next_ptr_i``, through one compare into ``early_valid_o``. The block's count
is the count before the cut point plus the point itself, and each parcel's
count before it is summed on its own, so nothing adds up the delivered
instructions one after another behind the cut. The micro-op cache's F2
instantiates ``cu_pdcheck`` without ``CheckInS1``, and there the check and
the pick still run in one cycle.

The per-parcel target compare is made against the predicted target minus
the parcel's pc, which is ready long before the bytes arrive, so the 48-bit
target adders only feed the redirect target and stay off the path into the
cut.

The unit's timing alone with its port delays is given in :doc:`synthesis`,
"Results". It maps to more cells than we lay out in one run, so it has no
layout (see :doc:`layout`, "Units not laid out").

Decoders
--------

``cu_decode`` keeps a 32-entry ring of instructions between predecode and the
six decoders. Predecode hands over a whole block in one cycle, so the ring
takes a block only while it holds at most 16 entries (``insn_ready_o`` is a
register computed from that count). Every instruction of the hand-off
carries its first placeholder (``slot``), so the decode stage only has to
pack micro-ops into its eight write ports.

The work is split over S2 and the decode cycle as follows.

=====  ==============================================================
Cycle  Work
=====  ==============================================================
d+2    Predecode packs the block's instructions into lanes late in
       the cycle. The ring writes all 16 entries behind its tail,
       whether or not the lane is valid, so its write enables come
       from registers. Each entry is prepared on the way in: a
       compressed instruction is expanded (an illegal one keeps its
       raw parcel and a flag), and an AMO other than ``lr`` and
       ``sc`` is marked as cracking. The new count adds the arrivals
       last, and the six one-hot lane selects for the next cycle are
       registered from the new head.
d+3    Each lane reads its entry through its registered select. The
       six decoders decode 32-bit instructions only. The crack bits
       of the lanes give each lane its first write port (its lane
       number plus the cracks before it), and lanes that do not fit
       the eight ports stay for the next cycle. Nothing is written
       in the cycle of a squash with ``all``. The queue writes every
       micro-op into its placeholder and sets its filled bit.
d+4    The first micro-op can leave the queue.
=====  ==============================================================

With six instructions and no AMO, six ports are used. Two cracking AMOs in
lanes 1 and 3 put lane 0 on port 0, lane 1 on ports 1 and 2, lane 2 on port
3, lane 3 on ports 4 and 5, lane 4 on port 6 and lane 5 on port 7. A third AMO
in lane 4 would need ports 6 and 7, so lane 4 fits and lane 5 waits.

A squash with ``all`` empties the ring, and only a back-end redirect sets
``all``. A squash without it never drops a ring entry, because the ring holds
only blocks that have allocated and such a squash keeps every one of them.
The early redirects of predecode and of the fast path name the block that S2
or F2 still holds, and blocks allocate in FTQ order, so every block that
allocated before that cycle is older. The squash that answers comes one cycle
later and keeps the named block. A continuity refusal keeps everything older
than the refused block, which has not allocated.

For example, predecode raises an early redirect for block 12 in cycle t, and
block 12 allocates in that cycle. The squash comes in cycle t+1 and keeps
block 12. Block 13 can be handed over in cycle t+1 at the earliest, so it is
dropped on arrival. The ring therefore loses only this cycle's arrivals, and
only when the squash drops their block. Every lane of the hand-off carries the
block's FTQ pointer straight from the S2 register, and lane 0's pointer
decides whether they are dropped.

In simulation the assertion ``PartialSquashKeepsRing`` checks that no squash
without ``all`` finds a ring entry younger than the block it keeps. The cover
point ``SquashKeepsRingBlock`` counts the squashes without ``all`` that keep a
block still in the ring, which is as close as a squash comes to the case the
assertion rules out.

Micro-op queue
--------------

The queue holds 64 entries in flops between a head and a tail pointer, each
with a wrap bit (see Queue storage). Allocation reserves ``count`` entries at the tail. A decoder write stores the micro-op and sets the entry's
filled bit, so entries can be filled in any order.

Only the path that holds the next block in FTQ order is served. A block is
taken when the queue has 17 free entries (``MaxBlockUops``), whatever its
count. Both paths find the count with the prediction check late in the
cycle, and the ready goes back into the same path's stage advance in that
cycle (predecode's S2 and the micro-op cache's F2), so the ready never waits
for the count. Every allocation marks the 17 entries after the tail: a fast
block writes its lanes there and marks them filled, a slow block clears
their marks. Only the first ``count`` of them join the queue, and the marks
past the new tail are never read. A queue of fewer than 17 entries (the
formal harness's) waits for all of its entries and for the count. Note that
a block therefore waits while fewer than 17 entries are free, even when it
would fit.

Delivery reads up to eight entries from the head. Lane ``n`` is valid when
entry ``head + n`` is allocated and filled, lane ``n - 1`` is valid, and lane
``n - 1`` is not a fault micro-op. With ``deliver_ready_i`` high every valid
lane leaves. After a ``UcFault`` micro-op leaves, nothing is delivered until a
squash with ``all``. Lanes also leave in a squash cycle, because the back end
discards what it takes then.

A squash with ``all`` empties the queue. A squash without it that drops
allocated blocks moves the tail back to the end of the kept block, which is
recorded per FTQ index from the tail in the cycle after the allocation. That
is in time, because a restore never keeps the block that was allocated last.
In the whole design no squash without ``all`` drops an allocated block (see
"Decoders"), so the restore is exercised only by ``unit_uopq`` and the formal
harness, which drive the squash freely.

Queue storage
-------------

The entries are interleaved over eight banks by index, so entry ``i`` sits in
bank ``i mod 8`` at row ``i / 8``. Any eight consecutive entries then lie in
eight different banks. For delivery, bank ``b`` reads the row that holds
entry ``head + ((b - head) mod 8)``, and the eight bank outputs are rotated
by the low three bits of the head into lane order. With the head at 13, for
example, lanes 0 to 2 come from row 1 of banks 5 to 7 and lanes 3 to 7 from
row 2 of banks 0 to 4. A lane therefore picks one of eight banks, each of
which has picked one of eight rows, instead of one of 64 entries.

A fast block puts lane ``l`` into entry ``tail + l``. We split its 17 lanes
into groups of eight, and bank ``b`` takes lane ``(b - tail) mod 8`` of each
group, which is that lane, the lane eight after it and, in the bank of the
tail, lane 16. Each bank picks these lanes itself with a one-hot offset
decoded from the low three bits of the tail, and each entry then takes the
group given by its distance from the tail, divided by eight. With the tail at
13, for example, bank 5 takes lanes 0 and 8 (and lane 16, which only its row
of entry 29 uses), and bank 4 takes lanes 7 and 15.

The decoder ports are not sorted by bank. Their writes of one cycle can hold
instructions of several slow blocks, and a fast block may have been allocated
between any two of them. Take six one-instruction slow blocks, each followed
by a fast block of seven micro-ops. Their slots lie eight apart, so all six
writes land in one bank, one per row. We have not bounded how many short
blocks the decoders' ring can hold at once at the slow path's real rate. The
interface rules only ask for distinct, allocated and unfilled entries, which
allows a write to every row of a bank at once, and ``unit_uopq`` drives such
patterns. Routing the decoder ports to banks by slot would therefore still
need eight ports per bank, so every entry keeps all eight decoder ports as
sources, and it chooses among eleven sources in all. The two paths never
write the same entry in one cycle (a fast block takes only free entries), so
the sources are merged without priority.

Each bank is an instance of ``cu_uopq_bank``, which holds the bank's eight
entries, their write select and the read mux, so a bank can be laid out on
its own. ``cu_uopq`` decodes the slots, the fast groups, the tail and the
head into one-hot selects for every bank from its own registers and inputs.
Inside the bank the write inputs pass only the lane and row selects on their
way to the entry flops, and the read output comes from the flops through the
row mux alone. The flag array, the filled bits and the late flags stay in
``cu_uopq``, which selects the fast flags by bank the same way.

==================  =========  ==================================================
Port                Width      Use
==================  =========  ==================================================
``slow_entry_i``    8 x 196    micro-op of each decoder port
``slow_row_i``      8 x 8      decoder port that writes each row, if any
``fast_entry_i``    17 x 196   micro-op of each fast lane
``fast_offset_i``   8          lane of each group that the bank takes, one-hot
``fast_row_i``      8 x 3      fast group that writes each row, if any
``read_row_i``      8          row that delivery reads, one-hot
``read_entry_o``    196        micro-op of that row
==================  =========  ==================================================

The row count is the queue depth divided by eight, so the formal harness's
queues of 32 and 8 entries have banks of four rows and of one row. The
assertions ``ReadOneRow``, ``FastOneOffset`` and ``OneWriterPerRow`` check
the selects in every bank.

The entries do not hold ``pred_taken`` and ``block_end``. Both flags live in
a flag array of their own, because a fast block's flags come out of its
prediction check too late to be written with its micro-ops. They are
registered and written one cycle later, and delivery merges the flags back
into each micro-op.

==================  ===========================  ====================================
Register            Size                         Contents
==================  ===========================  ====================================
``mem_q``           8 x 196 bits in each bank    micro-op without the two flags
                                                 (``uopq_entry_t``)
``flags_q``         64 x 2 bits                  ``pred_taken`` and ``block_end``
``filled_q``        64 bits                      entry written
``late_flags_q``    8 banks x 3 groups x 2 bits  flags of the fast block allocated
                                                 in the previous cycle, selected by
                                                 bank
``late_mask_q``     64 bits                      entries of that fast block
``tail_after_q``    one pointer per FTQ entry    tail after the block's allocation
==================  ===========================  ====================================

The queue alone maps to more cells than one layout run holds, so its entries
sit in eight ``cu_uopq_bank`` modules that can be laid out on their own. No
layout has been run. The only path straight through a bank is its read
(``read_row_i`` to ``read_entry_o``), an AND-OR of the eight rows under the
one-hot select from ``cu_uopq``, and it must fit in the about 1,062 ps that
the port delays leave of the cycle. The timing of ``cu_uopq`` with its banks
is given in :doc:`synthesis`, "Results".

Continuity check
----------------

When the previously allocated block fell through, the next block's
``first_pc`` must equal that block's ``exit_pc``. A mismatch holds
``alloc_ready_o`` low and raises ``cont_valid_o`` with the refused block's
pointer. Recovery then drops that block and everything younger. A squash that
drops the last allocated block clears the record, so the block after it is
not checked.

======================  =====================================================
Event                   Value
======================  =====================================================
``ev_uops_o``           micro-ops delivered this cycle
``ev_idle_o``           back end ready and no lane valid
======================  =====================================================

Assumptions at the boundaries
-----------------------------

* The translation of page 1 (``trans.ppn1`` and ``fault1``) must be valid
  whenever the block's bytes, or the straddling parcel after them, reach the
  next page. S2 reads it without looking at ``crosses``.
* A block with entry parcel 1 never starts in a faulting page or in a line
  that PMP denies. Its parcel 0 holds the second half of the last instruction
  of the block before, which would have faulted there and ended that block
  without a straddle. S1 relies on this, because it sends no request at all
  when the start's page faults or its line is denied. A block that starts in
  the last parcel of its page would then have no bytes for its first
  instruction on the next page.
* The decoders' ``insn_ready_i`` and the queue's ``alloc_ready_o`` must not
  depend on the matching valid, because S2 gates each valid with the other
  side's ready.
* The decoders must crack exactly the AMOs listed above into two micro-ops,
  or placeholders are left unfilled.
