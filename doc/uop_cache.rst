Micro-op cache and fast path
============================

The micro-op cache (``cu_uc``) keeps decoded micro-ops of hot code, so a
block that hits skips the instruction cache, predecode and the decoders and
reaches the micro-op queue two cycles after it is steered. It holds 4,096
micro-ops in 512 lines of eight. A line belongs to one physical 32-byte
window, and a window can own up to three lines. The fill unit
(``cu_uc_fill``, described in its own page) builds the lines from the slow
path's micro-ops. This page covers the lookup, the read stages, the steer
stage's path choice and the rules that keep the cache inclusive of the
instruction cache.

Organization
------------

The cache has 64 sets of 8 ways. The set is physical address bits 10:5, which
lie in the page offset and therefore equal the virtual bits. Bit 5, the
window's parity, selects one of two banks and bits 10:6 select one of 32 rows
in it. The two windows that a block can touch always have different parities,
so both are looked up in the same cycle.

=====================  ===============================  ====================
Array                  Organization                     Implementation
=====================  ===============================  ====================
tags                   2 banks x 8 ways, 32 x 126 bits  ``cu_ram_1p``, flops
data                   2 banks x 8 ways, 32 x 888 bits  ``cu_ram_1p``, SRAM
                                                        macros
valid, owner ways      2 x 32 x 8 entries               flops
tag hold copies        2 banks x 8 ways, 1 x 78 bits    flops
=====================  ===============================  ====================

A tag (``uc_tag_t``) holds the physical address bits 47:11 of the window and
describes what the line holds, so coverage and micro-op counts never need a
data read:

=============  =================================================================
Field          Meaning
=============  =================================================================
``ptag``       physical address bits 47:11 (bit 11 is the top bit of the
               I-cache set)
``first``      window parcel of the line's first instruction
``last_end``   parcel after the line's last instruction, 17 when that
               instruction starts at parcel 15 and straddles into the next
               window
``starts``     one bit per parcel where an instruction of the line starts
``cracks``     one bit per start whose instruction became two micro-ops
``kinds``      per start, the control-transfer type that predecode gives the
               instruction (``BrNone`` elsewhere), written by the fill unit
=============  =================================================================

A line holds ``popcount(starts) + popcount(cracks)`` micro-ops in program
order in slots 0 up. A stored micro-op (``uc_uop_t``, 111 bits) drops the
fields that are rebuilt at read (pc, FTQ index, block offset, prediction bits,
fault fields, and ``funct3`` and ``funct7``, which the decoders always take
from ``insn``) and adds the window parcel of its instruction.

The lines of one window never overlap in parcels. Lines that meet end to start
form a chain, and a window may hold several chains (a loop that jumps over
part of a window enters it twice). The fill unit keeps this rule, and the
lookup checks it with an assertion.

Per line, the valid bit, the I-cache way that holds the window's 64-byte line
and, for a high window whose last instruction straddles into the next line,
that line's way are flops. Bit 11 of the window comes from the tag and is kept
in a flop too. A kill therefore needs no array access.

Lookup
------

In every cycle the FTQ names the block whose tags the cache should hold in
the next cycle (``lookup_start_i``, see :doc:`ftq`, "Path choice"). Its
two rows, one in each bank, are read from the tag arrays one cycle ahead of
the steer cycle. The lookup does not follow the steer handshake. In the steer
cycle the tags are compared with the physical windows of the block, which
come from our copy of the block (see "Copy of the offered block") and its
translation (``ppn0``, and
``ppn1`` for a second window in the next page). A way hits when its valid bit
is set and the tag matches.

A bank can supply the tags of two rows without reading them again:

* the read row, which is the row of the last lookup read. Its tags stay in
  the array's output register and are usable until a fill reads or writes
  that bank's tags.
* the hold copy, a flop copy of the tags of one row. In every cycle in which
  a block is offered (``steer_valid_i``) and the bank's usable read row is
  that block's row in the bank, the copy takes the read data and the row.

A row is held in a bank when it is the usable read row or the usable hold row.
The compare and the coverage take each bank's tags from the read data when
the read row is the block's row, and from the hold copy otherwise. A fill
write into the row that a hold copy holds, or captures in the same cycle,
leaves that copy unusable from the next cycle on. In the write cycle itself
the copy is still correct, because the written way was free and its valid bit
is only set by the write. Valid bits are flops read live, so kills,
invalidations and fence.i act at once whatever copy the tags come from.

``tags_ready_o`` is high when no block is offered, the cache is disabled, the
block has a fault, or the block's rows are held in both banks. Otherwise the
steer stage holds the block for a cycle and the lookup reads its rows again.

We hold the block rather than send it down the slow path because a slow-path
block of a resident window starts a fill, whose tag read would then push the
next block out of the cache too. In a loop kernel this used to repeat every
few blocks.

The hold copy is needed because the FTQ moves the lookup on to the next block
as soon as the offered block has its tags, whether or not that block is taken
in the same cycle. For example, block A is offered with its rows in the output
registers while the slow path is busy. The lookup reads the rows of the next
block B, and A's tags go into the hold copies in the same cycle. A stays
ready while it waits, even when a fill takes a bank, and B is ready in the
cycle after A is taken unless a fill took one of B's banks.

A lookup reads the tag arrays unless both of its rows are held. A hold copy
that captures in the same cycle does not count for the lookup, because it
will hold the offered block's row in the next cycle and not the row it holds
now. Its new row is the read row, which counts anyway. Without this exception
a loop of two blocks A and B with different rows would lose every other
cycle: while A is offered, the lookup finds B's rows in the hold copy and
skips the read, A's capture replaces them, and B waits a cycle to read them
again. Loop kernels such as the one of ``uc_k_copy`` then deliver about half
their rate.

The compare, slot selection and coverage run separately in each bank, once on
the read data and once on the hold copy. The row match then picks one result
per bank and the window parity swaps the two results into window order. We do
it this way because selecting the tags themselves, by row match or by parity,
would drive over a thousand multiplexer inputs early in the steer cycle. For
the same reason each bank's window key is formed when our copy of the block
loads (see below), so the key goes to the bank and never the bank's tags to
the key. The parity and the rows are kept in several copies, one per group of
loads (``parity_slots_q``, ``parity_masks_q``, ``rows_valid_q``,
``rows_data_q`` and so on).

Every way's tag is compared twice, once with the registered key of a head and
once with the key that P2's translation gives a P2 block. The head's compare
feeds ``hit_first_o``, ``hit_full_o`` and ``tags_ready_o`` and nothing of P2
reaches them. It keeps only what those outputs need (the hit ways, the merged
coverage and starts, and the start bits at the entry parcel), and it merges
every hit way rather than selecting slots, which gives the same masks because
a row never holds more than three hit lines. The record for F1 takes the hit
ways of whichever compare belongs to the offered block and selects slots from
them as before. An assertion checks that both agree for every head.

The compare adds no micro-op counts. It only selects up to three hit lines per
window and merges their masks, and F1 places the lines from the registered
result (see "What a hit delivers").

Copy of the offered block
-------------------------

Both operands of the tag compare are our own registers. The FTQ exports the
compare fields of the block it offers in the next cycle (``steer_next_i``)
with its head's load enable (``steer_load_i``), and we load a copy at the
same edge as the FTQ's head. The copy holds the page offset of the start,
the two rows it selects, the range, the translation and a fault summary, so
the compare, the coverage and the slot selection run from registers and only
``tags_ready_o``, ``hit_first_o`` and ``hit_full_o`` go back to the FTQ.

When the next block is the P2 enqueue (``queued`` low), the FTQ cannot name
its fields a cycle early. We then take the start from ``p2_offset_q``, our
copy of P2's start register, which loads from P1's start on ``p1_fire_i``
as P2 does, and the translation from P2 in the steer cycle
(``p2_trans_i``). The P2 translation only picks the page number of each
bank's key in the P2 block's own compare, which ends in F1's registers (see
"Blocks offered in their P2 cycle").

An assertion checks in every steer cycle that the copy, with the P2 fields
where they apply, equals the offered block ``steer_block_i``, which the FTQ
still sends for F1's data registers and the previous-block tracking.

Coverage
--------

The hit lines of the two windows are merged into masks over the block's
32-parcel span, with the first window at parcels 0 to 16 and the second at
16 to 31. A block starting at parcel ``s`` of its first window, of length
``len`` parcels and with entry parcel ``e`` is covered when:

* an instruction of a hit line starts at ``s + e``,
* every parcel from ``s + e`` up to ``s + len - 1`` lies in a hit line, and
* when the block reaches the second window and a line of the first window
  straddles into it, no hit line of the second window starts at its parcel 0.

For example, a window holding a chain of two lines over parcels 0 to 9 and 9
to 16, and nothing in the next window, covers a block ``[s = 2, len = 12)``
and a block ``[2, 14)`` whose last instruction starts at parcel 15 and
straddles. It does not cover ``[2, 16)``, because parcels 16 and 17 belong to
the next window.

The entry parcel ``e`` is one when the previous block fell through (as
predicted) and the cached lines have no instruction at ``s`` but one at
``s + 1``, which is the straddle of the previous block's last instruction.
The guess is checked by the micro-op queue's continuity check at allocation.
After any squash, with or without ``all`` and whichever block it keeps, the
first block steered has ``e = 0``.

The previous block's final record can arrive in the steer cycle of the next
block (a block steered at P2 gets its record a cycle later). We therefore
find the coverage for both values of ``e`` and let the previous block's
taken bit pick one at the end, so the record does not run through the
compare.

Blocks offered in their P2 cycle
--------------------------------

A block offered in its P2 cycle (``p2_offer`` set) is not steered by its own
compare. The FTQ offers it to both paths at once, from registers only, and
we take it into F1 whenever ``fast_ready_o`` is high. In the offer cycle:

* the compare runs as for a head, on the rows of the start window and of the
  next window whatever the guessed range, because P3 may lengthen the block,
* every way of both rows is read, without waiting for the compare, and
* F1's registers take the compare's result: the hit lines of both windows
  with their first parcels and ends, the merged starts, cracks, kinds and
  coverage masks, the entry parcel, whether the first instruction is covered,
  the fault summary and a stale bit.

In the next cycle F1 drops the block when its first instruction missed, its
translation faults or the compare is stale. The slow path took the block too
and delivers it. Otherwise F1 selects the hit ways from the registered result
and keeps the block, exactly like a provisional head, until the final record
decides. The slow path drops its copy on ``cancel_valid_o`` exactly when we
keep it. For example, a redirect in cycle 0 to a resident block A gives its tag
read in cycle 1, its offer, every-way read and compare in cycle 2, F1 and the
final record in cycle 3 and the allocation in cycle 4.

The compare is stale when something changes the block's lines between the tag
read and the data read. Changes before the offer cycle are seen already,
because the valid bits are read live and a fill write leaves the held tags of
its row unusable. In the offer cycle we mark the compare stale when:

* a line write is granted in either bank. It takes a way's port from the
  every-way read. An ordinary write waits while a P2 block is offered and F1
  can take it, so only a write that has waited its limit gets there,
* a hit way loses its valid bit to a kill, an invalidation or a disable, or
* fence.i arrives.

``offer_cancel_i`` names, in the cycle after the offer, a P2 block that the
FTQ did not keep (an override of the block ahead, a redirect or no
translation). F1 drops it, it never reaches F2, and its replacement touch is
withheld, so the fill unit never ages a way for it.

The compare of a P2 block is only worth registering when both of its rows
are held. We therefore lower ``fast_ready_o`` while our copy is a P2 block
whose rows are not both held (``rows_ok`` low), which is a compare of row
registers and so still comes from our registers. The FTQ then does not offer
the block in P2. It becomes the head, and ``tags_ready_o`` is low for it, so
the lookup reads its rows and the head is steered by its compare in the next
cycle. This costs one cycle, as it does for a head whose rows were lost.

Taking the block anyway would be worse. Its first instruction or the next
window would miss, so the block would go down the slow path, and the slow
path's copy of a resident window starts a fill whose tag read can take the
rows of a later block. For example, in a loop of two 48-byte blocks that
never leaves the cache, a fill tag read that waited its limit takes the
lookup of block B in cycle ``t``. Offered in P2 at ``t + 1``, B would miss,
its fill's tag read would wait seven cycles and take the lookup of the next
B, and one block in every 14 cycles would be fetched on the slow path. A
block that P3 lengthens into the next window bounces in the same way when
only the next window's row was lost.

``hit_first_o`` and ``hit_full_o`` only serve heads and are low for a P2
block. The FTQ offers a P2 block to both paths from its own registers and
never reads them then. ``tags_ready_o`` of a P2 block is high when its rows
are held or the cache is disabled, so it is always high for a P2 block that
is offered.

Steer stage and path choice
---------------------------

This section covers heads, which the FTQ steers by their compare. A block
with any fault status (``fault0``, ``fault1``, either PMP deny) always takes
the slow path. Otherwise:

* a block steered from the queue with its final range goes to the fast path
  when its whole range is covered (``hit_full_o``),
* a provisional head, which still carries the micro-BTB's guess of its
  range because its final record is not registered yet, goes to the fast
  path when its first instruction is covered
  (``hit_first_o``), because the guess is often short after a redirect.
  ``hit_first_o`` only asks whether an instruction of a hit line starts at
  ``s + e``, whatever the guessed length, so a one-parcel block whose parcel
  is the second half of the previous block's last instruction still reports
  it (``hit_full_o`` stays low),
* a block that the continuity check refused is fetched again on the slow
  path, and a block offered to the slow path alone stays there until taken.

A provisional fast-path block is handed to both paths in the same cycle, so
its instruction cache read starts with its line read. Each path is offered
the block only while the other can take it too. The block waits in F1 for its
final record, which the FTQ passes on in a later cycle, normally the next
one. A head taken in the cycle its record arrives is such a block too (see
:doc:`ftq`, "Final records for the paths"). The record arrives late in its
cycle, so we only register it and decide in the next cycle, when the block
has moved on to F2 (or the skid entry, or stayed in F1 when the skid entry
was full). If the final range is covered, the cache cancels the slow path's
copy (``cancel_valid_o``, ``cancel_ptr_o``). The copy has then had its
record for one cycle and is either still in S1 or has just entered S2, and
it is dropped before it allocates. If the range is not covered, we drop our
copy (a bounce) and the slow path goes on with the final range, exactly as
for a block steered to it alone.

F1 handshake
------------

F1's ready (``fast_ready_o``) reads nothing but our own registers, because
the FTQ offers a P2 block from registers. F1 is ready when it is empty, when
the skid entry behind it is empty, or when it holds a P2 block that it drops
in this cycle, and only while ``rows_ok`` is high (see "Blocks offered in
their P2 cycle"). A block with a final range then moves on.
A provisional block whose record has not come gives way to the offered block
and is left to the slow path, because the offered block's read replaces its
lines. A line write in that cycle does the same. This only happens when P3
stalls, since a P2 block's record comes in
its F1 cycle and a provisional head's record in the cycle after it was taken.

The skid entry sits between F1 and F2 and holds what F1 hands to F2 (the
block, the entry parcel, the 17 lanes and the rebuilt parcels). A block
leaving F1 goes straight into F2 when F2 empties in that cycle (it was empty,
allocates or is squashed), and into the skid entry otherwise. F2 takes the
skid entry before anything from F1, and F1 does not move while the skid entry
is full. For example, when the queue refuses F2's block in cycle ``c``, the
F1 block moves into the skid entry and F1 takes the next offered block. In
``c + 1`` F1 is not ready. When F2 allocates in ``c + 1``, the skid block
moves into F2, and from ``c + 2`` F1 moves every cycle again. In steady
streaming the skid entry stays empty and F1 moves straight into F2, so the
rate stays at one block a cycle and no cycle is added to a redirect or a
path switch.

F1's data registers (the block, the registered compare and P3's entry for
the block) load from the offered block in every cycle that a block is offered
and F1 is ready, whatever the FTQ chooses. Only ``f1_valid_q`` follows the
dispatch. The data read of a head's hit lines, or of every way for a P2
block, is also enabled by F1's ready rather than by the dispatch.

Fast-path timing
----------------

Counted from the steer cycle ``d`` of a fast-path block:

=========  ====================================================================
Cycle      Work
=========  ====================================================================
``d - 1``  tag read of both windows' rows (P1 for a block steered at P2)
``d``      tag compare, coverage, dispatch, data read of the hit ways (every
           way for a P2 block)
``d + 1``  F1: final record registered, line select, micro-ops into 17
           lanes, parcels rebuilt, count and cut for every end
``d + 2``  F2: keep or bounce, placeholder allocation and write of all
           micro-ops of the block in one cycle, early redirect
``d + 3``  first micro-op can leave the queue
=========  ====================================================================

The slow path delivers a block steered at ``d`` at ``d + 4``. A switch from
the fast path to the slow path therefore costs one bubble (fast block at
``d`` leaves at ``d + 3``, slow block steered at ``d + 1`` leaves at
``d + 5``), and a switch from the slow path to the fast path costs none (the
fast block's micro-ops are written at ``d + 3`` and wait behind the slow
block's). A bounced block has been on the slow path since ``d``, so it
leaves at ``d + 4`` like a plain slow-path dispatch, unless P3 lengthened it
into a half-line that its request at ``d`` did not read. S1 then requests
both halves again in ``d + 1`` and the block leaves at ``d + 5``, as any
provisional slow-path block lengthened that way does (:doc:`slow_path`). In
``offer_final_range`` the block at ``0x8000_0fe8`` does this in every pass,
and a build without the micro-op cache shows the same lag on it.

A bubble is a cycle with ``deliver_ready_i`` high and no valid lane between
the last micro-op of one block and the first micro-op of the next block in
FTQ order, when the two come from different paths (``from_uc`` differs), no
back-end redirect lies between them, and neither waits on an instruction
cache miss or a full queue. These figures hold for blocks that are steered in
consecutive cycles.

Counted from a back-end redirect in cycle 0, with recovery acting on the
registered port in cycle 1, the redirected block is in P1 in cycle 2 and is
steered at P2 in cycle 3. A fast-path hit then leaves the queue in cycle 6,
which is exactly the limit of the requirements, so no cycle may be added to
the fast path. The hit must not depend on the micro-BTB knowing the block,
which is why a provisional block only needs its first instruction cached.

What a hit delivers
-------------------

F1 takes up to three hit lines per window (lowest way first) and gives
every micro-op a lane, counted from the first micro-op at or after the block
start. Lane ``n`` takes slot ``n - base`` of the line whose ``base`` (the
number of cached micro-ops between the block start and the line's first
instruction) places it there. The bases and each line's micro-op count are
summed in F1 from the registered starts and cracks while the lines are read,
so no sum follows the compare. Up to 17 micro-ops (``MaxBlockUops``) are
selected, which covers 15 compressed instructions and an AMO at parcel 15.

F1 also rebuilds the block's parcels from the lanes, each parcel from the low
half of the instruction that starts there or the high half of a 32-bit one
that starts just before it. Lines of one window never share a parcel, but
span parcel 16 can belong to two lines: a line of the first window whose last
instruction straddles into it, and a line of the second window that starts at
its parcel 0 (the same bytes decoded from another entry). Parcel 16 is then
taken from the straddle alone. A block that uses the second window's line is
never covered (see "Coverage"), and that line's parcel can differ from the
straddle's high half, because a compressed instruction is stored expanded and
rebuilt from its class (a ``c.lw`` comes back as ``c.nop``). Merged, the two
would change what F2 reads from the straddling instruction, such as bit 16 of
a ``jal`` target, and with other bytes at parcel 16 the crack bit of an AMO.
For example, with an AMO at parcel 15 of the first window and a line from
parcel 0 in the second, the block ``[2, 14)`` allocates both halves of the
AMO, and the block ``[2, 16)`` is not covered.

Where a block ends comes from the tags alone. F1 cuts the block where
predecode would, at the first instruction with:

* a predicted slot on a parcel whose ``kinds`` entry is not a control
  transfer of the slot's type, or whose size (32-bit when the next parcel of
  its line is no start) differs from the slot's,
* a predicted slot on its second half, or
* a ``jal`` or ``c.j`` (``kinds`` ``BrJump`` or ``BrCall``) that the block
  does not predict taken.

From the cut F1 finds the micro-op count, the exit and end of the block, its
straddle into the next block and each instruction's ``pred_taken`` and
``block_end``. A predicted target that is wrong only redirects, because such a
block ends at its predicted end anyway. F2 still runs ``cu_pdcheck`` on the
rebuilt parcels for the early redirect, whose target needs the instruction
bytes, and an assertion checks that both agree on the count, the PCs and the
cut. The check reads its own copies of F2's start and entry parcel
(``f2_start_check_q``, ``f2_entry_check_q``), loaded with the F2 register.
Without them the start drives the lanes' PCs as well as every PC and target
compare of the check, and synthesis buffers it as one long chain. F2 raises
its early redirect only while the micro-op queue's ``next_ptr_o`` names its
block, as predecode does (see :doc:`slow_path`, "Prediction check"), so an
older slow-path block that has not allocated always raises its own redirect
first. The early redirects of F2 and predecode are merged by
``cu_early_arb`` before recovery.

Ends of a provisional block
---------------------------

A P2 block's final record comes from P3 late in its F1 cycle, too late for a
count and a check behind it. P3 holds that block in the same cycle, and its
BTB entry (``p3_choice_i``, from P3's registers) allows only three ends:
after slot 0, after slot 1 (``slot_end_len`` of the slot), and the recorded
fallthrough, which is 16 parcels on a BTB miss. F1 checks the block for each
of them and for the range it has. The final record only selects one (taken
and ``taken_slot``) and compares its length, and neither the checks nor the
record reach an output in that cycle. All four results go into F2's
registers with the record's pick, and F2 takes the picked one for the
allocation. Beside them we register the coverage of the three ends and, per
end, whether the record selected it with a matching length. In the next
cycle these six bits alone decide between ``cancel_valid_o`` and a bounce. A
record that matches none of the ends drops the block to the slow path, which
an assertion rules out.

A bounce costs no cycle. F2 empties in the bounce cycle and takes the next
block at once, and the slow path's copy has had its final range since the
record's cycle, so it issues a re-read for a longer range and moves on to S2
as before. In ``offer_final_range`` the bounced blocks still show their
first micro-op four cycles after their trace record, as they did when the
cancel was formed in the record's cycle. The copy of a block that we keep,
however, also issues its re-read before the cancel comes. That read can push
the cache request of the next block back by a cycle, which matters only when
that block then goes down the slow path. The tests did not show such a case.

A record that names a block past F1 is ignored, because only final blocks
leave F1.

A provisional head's P3 cycle is its steer cycle, so F1 keeps the entry that
it saw for its block and follows P3 while P3 still holds the block.

For example, a P2 block at parcel 0 guessed as 4 parcels, with a branch slot
at parcel 4 and a ``jal`` slot at parcel 8, is checked for 6 and 10 parcels,
for the fallthrough, and for 4. If P3 takes the branch, the block is
lengthened to 6 parcels and allocated with the micro-ops up to the branch.


Every micro-op written by the fast path has:

==================  ===========================================================
Field               Value
==================  ===========================================================
``pc``              start of the block plus twice the parcel offset,
                    sign-extended from bit 47
``ftq``             the block's FTQ pointer
``offset``          parcel offset from the block start
``pred_taken``,     as predecode sets them, on the last micro-op of an
``block_end``       instruction
``fault``           ``FaultNone``, ``fault_second`` 0
``from_uc``         1 (the decoders write 0)
==================  ===========================================================

All other fields are the decoders' values stored at fill.

Allocation order
----------------

The micro-op queue serves only the path that holds the next block in FTQ
order, so placeholders stay in order whichever path is ahead. A fast-path
block allocates its exact count and writes all its micro-ops in the
allocation cycle. A slow-path block allocates at predecode and its micro-ops
follow from the decoders. When a fast-path block allocates, predecode's record
of the previous block's end is updated, so a slow-path block after it finds
its entry parcel.

``alloc_valid_o`` may stay high in the cycle of a squash that drops the F2
block. The queue ignores it then, and ``end_valid_o`` and ``ev_block_o`` stay
low.

Inclusion, fence.i and the enable bit
-------------------------------------

The instruction cache reports every valid line it loses, up to two per cycle
(``kill_valid_o[0]`` for a fill's eviction, ``kill_valid_o[1]`` for the
invalidation port), with its set and way. A kill of set ``k``, way ``w``
clears:

* the lines of both banks in row ``k[4:0]`` whose window bit 11 equals
  ``k[5]`` and whose owner way is ``w``, and
* the lines of bank 1 in the row of set ``k - 1`` whose last instruction
  straddles into the next line held in way ``w``.

A slow-path block whose lines are killed between its cache read and its
allocation is marked not cacheable, so the fill unit never writes micro-ops
read from a line that has left the cache. Predecode marks the fill record
for kills before the allocation cycle, and the fill unit marks it for the
kills of that cycle (see :doc:`uop_fill`, Inclusion, flushes and squashes).

A block already in F1 or F2 keeps the micro-ops it has read when its lines
are killed, because it was steered before the kill (see :doc:`interface`,
"Line invalidation"). Such a block can wait a long time. A P2 block waits in
F1 for its final record while P3 holds a call at a full return stack, so it
may allocate the old micro-ops many cycles after the kill, and its trace
record comes after the kill too.

fence.i clears every valid bit in the cycle of the back-end redirect. A block
already dispatched to the fast path is squashed by the same redirect. When a
clear or kill meets a fill write of the same line in one cycle, the clear
wins. With ``ctrl.uop_cache_en`` at 0 every valid bit is cleared in each
cycle and nothing hits, so the cache is empty when the bit is set again. The
build without the micro-op cache (``UOP_CACHE_EN = 0``) has no arrays and
sends every block to the slow path.

Fill access
-----------

The fill unit reads the tags of one bank row, invalidates ways (valid bits
only, always accepted) and writes lines (tag with its kinds, eight micro-ops
and owner ways). Until the fill unit writes the kinds itself, the top level
derives them from each line write's micro-ops (``uc_fill_with_kinds``).
Tag reads and line writes are granted in cycles when the lookup does not use
the arrays. The lookup reads the arrays unless both rows it names are already
held (in the output registers or in the hold copies, see "Lookup"), so a fill
may be granted in such a cycle too. The hit outputs of that cycle still come
from the held rows. From the next cycle the bank that the fill used no longer
holds its read row, and a block offered then whose row was only there waits
with ``tags_ready_o`` low while its rows are read again. The hold copies and
the other bank keep their rows. A request that has waited seven cycles is
granted in the next one, and the lookup of that cycle is lost (its block waits
a cycle in the steer stage). In a cycle where a line write has waited its
limit, a head is held too (``tags_ready_o`` low), so no head is read under a
write, while a P2 block is taken and its compare goes stale. A line write
waits while F1 holds a final block that cannot move on (the skid entry is
full), because the write may change the read data. A provisional block in F1
lets the write through and gives way to the slow path if its record has not
come in that cycle. Holding writes for provisional blocks as well would keep
every fill out while P2 blocks stream through F1.

A line write also waits while a head is offered that F1 could take and that
hits in the bank of the write, or a P2 block is offered that F1 could take,
because those lines are read in that cycle whether or not the FTQ dispatches
the block. The dispatch itself does not hold a write back, so a line can be
written into one bank while a head reads the other, and the grant never waits
for the FTQ's path choice. A steal after seven cycles is not held back by an
offered block.

``touch_o`` names the hit ways of each fast dispatch in the cycle after the
dispatch, for the fill unit's replacement ages. The register keeps the steer
handshake out of the age flops, and a touch a cycle late only changes which
other way of the row is least recently used.

The two cycles after a squash with ``all`` are the tag read and the line read
of the redirected block, and its latency has no cycle to spare. In them the
fill unit gets no tag read and no line write, not even after waiting seven
cycles, and the lookup reads its rows even when they are held.

While ``enable_i`` is low the lookup never uses the arrays, so a tag read is
granted in every cycle that is not one of those two and has no write steal.
No line write is granted then. Each wait counter counts the cycles its
request has waited whatever the enable and fence.i do, and clears when the
request is granted or withdrawn.

Events
------

==================  ==========================================================
Event               Counts
==================  ==========================================================
``EvUcBlocks``      blocks allocated by the fast path
``EvPathSwitch``    delivered micro-ops whose path (``from_uc``) differs from
                    that of the micro-op delivered before them, so a block
                    handed to both paths counts for the path that wrote it.
                    The count reaches the counter a cycle after delivery.
==================  ==========================================================

Ports of ``cu_uc``
------------------

=========================  ====  ==============================================
Port                       Dir   Meaning
=========================  ====  ==============================================
``enable_i``               in    ``UOP_CACHE_EN`` and ``ctrl.uop_cache_en``
``lookup_valid_i``,        in    block whose tags are wanted next cycle
``lookup_start_i``
``steer_valid_i``,         in    block offered by the steer stage, either path
``steer_block_i``
``steer_fire_i``           in    the steer stage handed a block to a path
``steer_load_i``,          in    compare fields of the block offered next
``steer_next_i``                 cycle, loaded with the FTQ's head
``p1_fire_i``,             in    P1's start moving into P2, for our copy of
``p1_offset_i``                  P2's start
``p2_trans_i``,            in    translation and range of the P2 enqueue,
``p2_len_i``                     for its own compare when it is offered in
                                 its own cycle (the range is only checked)
``tags_ready_o``           out   the offered head's rows are held and no write
                                 may take the arrays, so the two hit outputs
                                 are meaningful
``hit_first_o``            out   first instruction of the offered block covered
``hit_full_o``             out   whole range of the offered block covered
``fast_valid_i``,          in,   dispatch to the fast path, ready from our
``fast_ready_o``           out   registers only
``cancel_valid_o``,        out   the final range of the block whose record
``cancel_ptr_o``                 came in the last cycle is covered, so the slow
                                 path drops its copy of that block, from
                                 registers
``offer_cancel_i``         in    a P2 offer of the last cycle that the FTQ did
                                 not keep
``p3_choice_valid_i``,     in    block in P3 and its BTB entry, from P3's
``p3_choice_i``                  registers
``final_valid_i``,         in    final records from the FTQ, never one for a
``final_i``                      block in its steer cycle
``squash_i``               in    squash broadcast
``alloc_valid_o``,         out,  allocation of an F2 block, with its micro-ops
``alloc_ready_i``,         in,   in ``alloc_uops_o`` (lanes below
``alloc_o``,               out   ``alloc_o.count`` are valid)
``alloc_uops_o``
``end_valid_o``,           out   end PC and straddle of a block as it allocates
``end_pc_o``,
``end_straddle_o``
``alloc_next_ptr_i``       in    next block the micro-op queue takes, which
                                 gates the early redirect
``early_valid_o``,         out   early redirect of the F2 block
``early_o``
``kill_valid_i``,          in    I-cache kills, two per cycle
``kill_set_i``,
``kill_way_i``
``fencei_i``               in    clear all
``fill_*``, ``touch_o``    both  fill unit access (see the fill unit's page)
``ev_block_o``             out   one fast-path block allocated
=========================  ====  ==============================================

Assertions
----------

The cache checks that its copy equals the offered block, that a data read of
a hit way had no fill write and no kill of that way since its tags were read
(shadow bits per way follow the read register and the hold copy), that a P2
block's hit way written or lost in its read cycle marked the compare stale,
that no block with a fault is dispatched to the fast path, that a fast
dispatch always has its first instruction covered, that a window has at most
three hit lines and that they are disjoint, that the head's own compare
agrees with the record's, that fill grants exclude each
other and the lookup, that a line write granted with a fast dispatch goes to
a bank the dispatch does not read, that a write goes into a free way, that
fill requests hold while they wait, and that fence.i and the enable bit leave
every valid bit clear. The read stages check that only final blocks move to
F2, that F1 empties whenever it is ready, that the skid entry holds a final
block between F2's and F1's in FTQ order and keeps it while F2 waits, that F1
never moves while the skid entry is full, that no final record names the
block in its dispatch cycle, that every lane below the count is filled, and
that an early redirect names the F2 block. For P2 blocks and the ends, the
read stages check that a P2 block stays in F1 past its offer only when its
first instruction hit and its compare was neither stale nor faulty, that a
cancelled offer is in no stage after the cancel cycle, that P3 holds a P2
block in its F1 cycle, that every final record is one of P3's ends with that
end's slots, that the stage named by a registered record still holds its
block, that no block gives way in its record's cycle, that the count, PCs,
prediction bits and cut of a kept F2 block equal ``cu_pdcheck``'s, that the
check's copies equal the F2 register, and that
every start of a line that F1 uses has the kind of its micro-op
(``uc_uop_kind``). The FTQ checks that a block handed
to both paths is taken by both in the same cycle, and the micro-op queue that
allocations follow FTQ order. The aligner checks that a cancel names the
block whose record came in the cycle before, and finds it in an entry or in
S2.

What is not done
----------------

The entry parcel after a slow-path block is guessed from the cached starts
rather than handed over by the steer stage, and a wrong guess costs a
continuity redirect. A provisional fast-path block waits for the slow path to
have room, and a block steered while F1 is full waits for F1.

The translation of a block offered at P2 still reaches its own compare from
outside the unit. Its hit ways go to F1's registers, and through the shared
``bank_hit`` also to the data read enables and, by the bank busy term, to
``fill_wr_ready_o``. Neither reads them for a P2 block, but timing sees the
path. Two short paths run from an input to an output. The previous block's
record picks the entry parcel's coverage for ``hit_first_o`` and
``hit_full_o`` through a pointer compare and a multiplexer (see
"Coverage"), and ``offer_cancel_i`` withholds ``touch_o`` through a pointer
compare. A provisional block whose record is late gives way to the next
offered block, which costs a switch only when P3 stalls.
