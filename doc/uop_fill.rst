Micro-op cache fill unit
========================

The fill unit (``cu_uc_fill``) turns the slow path's micro-ops into lines of
the micro-op cache. It watches two streams: predecode's fill record, one per
slow-path block in the cycle the block allocates its placeholders, and the
decoders' writes into the micro-op queue. From these it builds windows, runs
of contiguous instructions inside one physical 32-byte window, and merges each
window into the lines that the window already holds in the cache. The unit
has three parts:

=========================  ====================================================
Module                     Job
=========================  ====================================================
``cu_uc_fill_collect``     block records, the window scan, the micro-op ring
                           and the queue of closed windows
``cu_uc_fill_write``       tag read, placement, way choice and line writes
``cu_uc_fill_lru``         replacement state of every bank row
=========================  ====================================================

The micro-op cache itself, its tags and the coverage check are described in
:doc:`uop_cache`. The fill unit is the only writer of the cache. Everyone else
only clears valid bits (kills, fence.i, the enable bit), which is what makes
the placement below safe without locking the row.

Collecting windows
------------------

Block records
~~~~~~~~~~~~~

A fill record (``pd_fill_t``) is kept when the block is cacheable and owns at
least one micro-op. We store its FTQ pointer, its micro-op count, the
physical addresses of its two windows and the I-cache ways of their lines
(``way_lo`` for the window of the block start, ``way_hi`` for the next one).
The second window lies on the page ``ppn_next`` when the first one is the
last window of its page, otherwise on the same page. Records wait in an
eight-entry queue until all their micro-ops went by, or until a micro-op of a
younger block shows up. A record that finds the queue full is dropped, and
its micro-ops later find no record.

The scan
~~~~~~~~

The decoders' writes are registered, and in the next cycle every lane looks
for its record by FTQ pointer among the four oldest records. The record gives
the lane's physical window (the block's first window when the micro-op's
address bit 5 equals the block start's, else the second) and the owner way.
A lane is usable when it has a record, the record is still cacheable, the
micro-op has no fault, and the ring has room. The lanes
are then scanned in order. A usable lane continues the open window when:

* it is the second half of a cracked AMO whose first half was the previous
  micro-op, or
* it starts an instruction in the same physical window and owner way at the
  parcel where the previous instruction ended.

Any other usable lane that starts an instruction opens a new window, up to two
new windows a cycle. A lane that can do neither is dropped, and the open
window ends before it. For example, blocks ``[0x1004, 0x1010)`` and
``[0x1010, 0x1030)`` that fall through give one window for 0x1000 covering
parcels 2 to 16 (or 17 when an instruction at 0x101E straddles) and one for
0x1020. A taken branch from 0x1008 back to 0x1004 ends the window at the
branch, and the loop's next pass starts a new window at parcel 2.

A window records its first parcel, the end of its last instruction, the start
and crack masks, the control-transfer kind of each start, the owner way and,
when its last instruction straddles from a high window (address bit 5 set)
into the next line, that line's way (``way_hi``). Only complete instructions
count, so a first half whose second half never arrives is left out.

Control-transfer kinds
~~~~~~~~~~~~~~~~~~~~~~

The fast path cuts a block where predecode would, at a predicted slot that is
not a control transfer or at a direct jump that was not predicted taken, and
it finds those places from the line tags alone (``uc_cti_mask`` and
``uc_jump_mask``). We therefore write, for every instruction start of a line,
the ``br_type_e`` that predecode gives the same bytes, and ``BrNone`` on every
other parcel. Predecode and the fill unit call the same function for this
(``insn_br_type`` in ``cu_insn_pkg``). Predecode gives it the raw parcels,
and we give it the micro-op's instruction word as the decoder write is
registered, which keeps the typing out of the scan's cycle:

======================================  =============
Instruction                             Kind
======================================  =============
branch (not funct3 010 or 011)          ``BrCond``
``jal`` with rd x1 or x5                ``BrCall``
``jal`` with any other rd               ``BrJump``
``jalr`` (funct3 000) with rd x1 or x5  ``BrIndCall``
other ``jalr`` with rs1 x1 or x5        ``BrRet``
the remaining ``jalr``                   ``BrInd``
anything else, and a cracked AMO        ``BrNone``
======================================  =============

Predecode tells the function which parcels start a compressed instruction. We
always give it the decoder's word as a 32-bit instruction, because the
decoders write a compressed instruction as its expansion, so ``c.j`` arrives
as ``jal x0``, ``c.jr`` as ``jalr x0`` and ``c.jalr`` as ``jalr x1``, and
``c.beqz`` and ``c.bnez`` as ``beq`` and ``bne``. Each expansion gets the kind
that predecode gives the parcel. An illegal compressed instruction keeps its
raw parcel, which is not a control transfer in either form. The writer copies
a window's kinds into each line under the line's own starts, so a line never
carries the kind of an instruction outside ``[first, last_end)``.

Closing
~~~~~~~

The window of the last usable lane stays open. Every other window touched in
a cycle is closed. The open window is also closed when its last instruction
ends at parcel 16 or 17, when four cycles pass without any decoder write, and
when a kill, fence.i or the enable bit drops it. A closed
window joins a four-entry queue for the writer, or is dropped when the queue
is full. The idle close matters for a loop whose other blocks hit in the
cache: without it, the only slow-path window of the loop would wait for the
next slow-path block.

The micro-ops of usable lanes go into a 32-entry ring in order, and a window
keeps the ring position of its first micro-op. A cycle's writes are taken
only when all eight fit. Ring entries are freed when the oldest window that
still needs them has been written or dropped.

When a cycle's writes are refused for room, the records of their blocks are
marked not cacheable, so the rest of their micro-ops starts no window. What
happens to the open window depends on the first refused write. When it starts
a new block, the window ends at a block boundary and holds whole blocks, so it
is closed and written. For example, a block ``[0x1000, 0x1008)`` leaves its
window open and the writes of the block that falls through from 0x1008 are
refused. The window ``[0, 4)`` is good and covers the first block.

When the first refused write would have continued the open window inside a
block, we drop the window instead. A window cut short this way would never be
read, because a block only hits when the lines cover its whole range, but its
lines would still evict those of other windows. For example, take a window of
16 micro-ops that is decoded in two cycles of writes, in a busy ring that
takes only the first cycle. Closing it would write lines for its first eight
micro-ops, and the second cycle would open a window in the middle of the
block. Neither is ever read, and in a loop with several such windows in one
set they push each other's lines out on every pass, so the loop stays on the
slow path. Dropped, the window costs nothing and is collected again on a
later pass once the ring has drained.

A refused write of a block that the same cycle's squash names also counts as
a cut at a block boundary, because the rest of that block never comes. The
squash arrives too late for the scan, so every cut window is held for one
more cycle. It is then closed when the refused write started a block or the
registered squash named its block, and dropped otherwise.

Placement
---------

The writer takes one closed window at a time from the queue. It reads the
tags and valid bits of the window's bank row, works out the lines to write in
five registered steps and then writes them. The rules follow.

Lines of the window
~~~~~~~~~~~~~~~~~~~

The window's lines are the valid ways of the row whose tag matches. Lines
whose ranges meet end to start form a chain. A line clashes with the fill
when their parcel ranges overlap and their instruction starts differ anywhere
in the overlap. Because both decoded the same bytes, a line that overlaps
without a clash holds exactly the micro-ops the fill would write there.

1. Every chain with a clashing line is removed.
2. The kept lines cut the fill from both ends. While a kept line holds the
   fill's first parcel, the fill starts at that line's end instead. While a
   kept line holds the fill's last parcel, the fill ends at that line's first
   parcel instead.
3. If nothing is left, nothing is written, and removed chains stay. A kept
   chain that still lies inside what is left is removed too and written again
   as part of the fill. It agrees with the fill on every start, so nothing is
   lost. Dropping the fill instead would keep a window whose block always
   fetches the whole range out of the cache for good.
4. What is left is cut into lines of at most eight micro-ops. A line ends
   before the first instruction that would take it past eight, so the two
   halves of a cracked AMO are never split and a line may hold seven.
5. While the kept lines and the new lines come to more than three, the kept
   chain whose newest line is least recently used is evicted.

Example, with 32-bit instructions at every even parcel: the window holds a
chain ``[0, 6)``. A fill ``[0, 16)`` is cut to ``[6, 16)``, which is written as
one line of five micro-ops and joins the chain. A later fill ``[2, 10)``
overlaps without a clash and is covered, so nothing is written. A fill
entering at parcel 1 (``[1, 9)``, starts 1, 3, 5, 7) clashes, so the whole
chain goes and ``[1, 9)`` is written alone.

A window can also be left with a gap, for example compressed instructions in
the lines ``[0, 4)`` and ``[6, 14)``. A fill ``[0, 16)`` is cut to
``[4, 16)``, the line ``[6, 14)`` inside it is removed, and ``[4, 16)`` is
written as the lines ``[4, 12)`` and ``[12, 16)``, which join ``[0, 4)`` into
one chain over the whole window.

The five registered steps do not follow the rules one for one. The trims
follow the kept chain through two adjacency steps instead of searching it,
the running micro-op count is made with the window's lines, the cut after
each parcel is found beside the trim, and eviction and way choice are
separate steps.

The largest window, 15 compressed instructions and an AMO at parcel 15, has
17 micro-ops and becomes three lines of 8, 7 and 2. Its last line ends at
parcel 17 and carries the next line's way when the window is a high one.

Ways
~~~~

Each new line takes, in order of preference, the lowest-numbered way that is
invalid or was freed in step 1 or 5, and otherwise the least recently used
way that holds no kept line of the window. A line of another window chosen
this way is evicted. All ways to clear are sent on ``inv_o`` in the first
cycle of the window's writes, together with its first line write. Way
choice uses the ages read for the eviction a cycle earlier.

Replacement state
~~~~~~~~~~~~~~~~~

``cu_uc_fill_lru`` keeps one 8-way age matrix (28 bits) per bank row, 64 rows
in all. A fast-path read (``touch_i``, up to two rows a cycle) and a line
write make their ways newer than every other way of the row. Several ways
touched in one cycle keep their order among themselves. After reset lower
ways count as newer, which only matters for ways that were never written.

Inclusion, flushes and squashes
-------------------------------

A kill of I-cache set ``s``, way ``w`` (two per cycle) drops every record,
open window, queued window and window in the writer whose owner line is
``(s, w)``, or whose straddle line is ``(s, w)``. A window being written
stops at once, and the lines it already wrote are cleared by the cache's own
handling of the same kill. A write granted in the cycle of the kill is
beaten by the kill in the cache.

A kill that hits a block's lines between its cache read and the cycle
before its record is handled by predecode, which then marks the record not
cacheable. The kills of the record's own cycle are registered here and
checked against every record in the next cycle, together with that cycle's
kills. We take the record without them because the eviction kill comes
from the cache's fill arbitration, which waits for the slow path's request
of the same cycle. The block's first micro-op reaches the registered lanes
two cycles after its record at the earliest (allocation in cycle ``r``,
ring write at the end of ``r``, decode in ``r + 1``, registered lane in
``r + 2``), so no lane uses the record before the late check, and an
assertion (``MicroOpsAfterRecordCheck``) holds the unit to it.

Fence.i and ``enable_i`` at 0 drop every record, the open window, the queue
and the writer's windows. A write already requested is withdrawn in the next
cycle, and one granted in the same cycle is cleared by the cache with
everything else. The lanes of the flush cycle are still scanned, but the
flush clears the open window, the queue and the records after the scan, so
nothing they built survives, and the decoder writes of that cycle are not
registered.

Any other squash drops the records of blocks younger than ``keep_ptr``, and
the decoder writes of those blocks in the squash cycle are not registered. A
back-end redirect (``squash_i.all``) also drops the records of older blocks,
because the decoders are emptied and those records will never see another
micro-op. Windows already collected stay, and so does the open window, since
every instruction in them is a correct decode of bytes that are still in the
instruction cache (a kill drops them otherwise). This is what lets a loop
whose back edge mispredicts on every pass become resident: a window is
collected a few cycles before the redirect of its pass, and the write takes
longer than that. For example, the 17-micro-op block of 15 compressed
instructions and an AMO is decoded about three cycles before the back-end
redirect of its loop, and its three lines are written while the next pass
runs.

The lanes registered before the squash are scanned as usual, even when they
belong to squashed blocks. The squash comes late in the cycle from
recovery's arbitration and the scan behind the lanes takes the whole cycle,
so we apply it to the decoder writes as they are registered instead. The
lanes of the squash cycle were decoded before the squash took effect and
their records are still there, so they too are correct decodes of cached
bytes.

A tag read that has been requested is never withdrawn. When its window was
dropped meanwhile, the response is ignored.

Timing
------

==========  ================================================================
Cycle       Work
==========  ================================================================
``t``       decoder writes arrive (the block's record came at least a cycle
            earlier, and its late kill check is done in this cycle)
``t + 1``   registered lanes: record match, scan, ring write, window close
            (writes squashed in ``t`` are not registered)
``t + 2``   window at the head of the queue moves into the request register
``t + 3``   tag read requested
``g``       tag read granted
``g + 1``   tags and valid bits of the row return
``g + 2``   lines of the window, clashes, chain links and the window's
            running micro-op count
``g + 3``   removal and trimming, and for every parcel where a line that
            starts there must end
``g + 4``   packing into lines
``g + 5``   eviction of least recently used chains
``g + 6``   way choice
``g + 7``   invalidation and first line write requested
==========  ================================================================

A request waits for a cycle in which the lookup does not use the arrays, at
most seven cycles. Each line takes its own write grant. Stages after the
grant each hold one window, so a new tag read is requested while earlier
windows are still being planned or written, up to three windows after the
grant. A window's tag read waits while any window of the same bank row is
between its own tag read and its last write, so each plan sees the row as the
previous write left it.

Throughput and losses
---------------------

The unit keeps up with a block a cycle and eight micro-ops a cycle in the
usual case. It drops windows rather than stall anything, which costs hit rate
but never correctness. A window is lost when:

* its block's record found the record queue (8) full, or its micro-ops arrive
  in a cycle whose lanes reach more than the four oldest records,
* it would be the third window started in one cycle of decoder writes,
* the ring (32 micro-ops) has no room for a cycle's eight lanes. The window
  those lanes would have continued is lost as well, unless the first of them
  starts a block or belongs to a block squashed in that cycle, and so is the
  rest of each of their blocks,
* the closed-window queue (4) is full when it closes.

Ports
-----

==========================  ====  ===============================================
Port                        Dir   Meaning
==========================  ====  ===============================================
``enable_i``                in    cache enabled (build parameter and control bit)
``pd_fill_valid_i``,        in    predecode's record of a slow-path block
``pd_fill_i``
``uop_wr_valid_i``,         in    the decoders' eight micro-op queue writes
``uop_wr_i``
``kill_valid_i``,           in    I-cache kills, [0] eviction, [1] invalidation
``kill_set_i``,
``kill_way_i``
``fencei_i``                in    drop everything pending
``squash_i``                in    squash broadcast
``tag_req_valid_o``,        out,  tag read of one bank row, held until granted
``tag_req_o``,              out,
``tag_req_ready_i``         in
``tag_rsp_valid_i``,        in    tags and valid bits, the cycle after the grant
``tag_rsp_i``
``inv_valid_o``,            out   ways of one row to clear, always accepted
``inv_o``
``wr_valid_o``, ``wr_o``,   out,  one line write, granted in a free cycle
``wr_ready_i``              in
``touch_i``                 in    ways read by the fast path
==========================  ====  ===============================================

Sizes
-----

=======================  =====  ==============================================
Parameter                Value  Meaning
=======================  =====  ==============================================
``FillRecords``          8      block records waiting for their micro-ops
``FillRecReach``         4      records one cycle of writes can reach
``FillNewWindows``       2      windows started per cycle of writes
``FillRingDepth``        32     micro-ops held for open and closed windows
``FillQueueDepth``       4      closed windows waiting for the writer
``FillIdleClose``        4      idle cycles before the open window closes
``FillInFlight``         3      windows after the grant before a new request
=======================  =====  ==============================================

Verification
------------

The unit testbench (``unit_uc_fill``, in ``dv/unit/uc_fill``) plays
predecode, the decoders, the instruction cache and the micro-op cache arrays.
Its memory gives every physical parcel an instruction size, a crack bit and
micro-op contents, derived from the parcel address and a version of its
64-byte line. A line that leaves the I-cache model gets a new version, which
stands for new bytes. Blocks start at random hot addresses or continue the
previous one, run across windows, lines and pages (with scattered physical
pages) and sometimes fault. Records arrive up to two cycles after the read,
and the decoders write up to eight micro-ops and six instructions a cycle
with random stalls. Grants come at random with the seven-cycle limit, and
kills, fence.i, redirects, squashes, enable drops and a mid-run reset are
mixed in.

Every line write is checked against the memory at the time of the write:

* the starts follow the instruction sizes from ``first`` and end exactly at
  ``last_end``, the cracks and all micro-ops match, and at most eight are used,
* the kinds match the testbench's own typing of the instruction at each start
  and are ``BrNone`` elsewhere,
* the owner way still holds the window's line, and a last instruction that
  straddles into the next line carries that line's way (and only then),
* every instruction came from a cacheable block recorded since the last
  fence.i or disable (a back-end redirect restarts the block stream but
  keeps what was collected), and the target way is free after the same cycle's invalidation,
* afterwards no window holds more than three lines or two that overlap.

The testbench picks instruction words so that about a third of them are
control transfers, with rd and rs1 often x0, x1 or x5. A compressed
instruction is chosen as a 16-bit parcel (``c.j``, ``c.beqz``, ``c.bnez``,
``c.jr``, ``c.jalr``, ``c.ebreak``, the reserved ``c.jr x0`` or ``c.add``),
typed from that parcel and sent as the testbench's own expansion. A cracked
instruction carries an AMO word. The run fails unless at least 100 written
lines hold a control transfer and every kind from ``BrCond`` to ``BrIndCall``
was written.

Directed cases, one block at a time, check the whole row after each fill
against the testbench's own model of the placement rules (chains, clashes,
trimming, packing, least recently used chains and ways): a new chain, an
append, a covered fill, trims at the head and the tail, separate chains, a
covered middle, a clash, an eviction after a fast-path read, the 17-micro-op
window and ten windows in one row. Four more cases hold the writer's grants
until the ring holds 24 micro-ops and then have a cycle of writes refused
that would continue an open window. In two of them a block of four compressed
instructions leaves its window open and the block that falls through from it
is refused. In the other two a block of eight compressed instructions is
written as six and two, and the two are refused. Each pair runs without a
squash and with a squash in the cycle of the refusal that keeps the first
block (or the block before the eight). The testbench's own statement of the
rule gives the expected row: the window ``[0, p)``, where ``p`` is the
parcel of the first refused micro-op, is written as one line when that
micro-op starts its block or its block was squashed, and the window holds no
line otherwise. The case at a block boundary without a squash failed before
the boundary rule was added, and the other three passed before and after.
With the rule, the delivery and hit-rate figures of ``uc_k_*``,
``uc_norvc*``, ``uc_two_entry``, ``steer_set_fill*`` and ``random_mixed_1``
did not change.

Run with ``TESTS='unit_uc_fill' dv/run_tests.sh``. It passes with seed 1 and
with seeds 1000 to 1003 (``SEEDS=4 SEED_BASE=1000``). Other seeds have not
been run.

When predecode and the fill unit were given the shared function, it was
compared once, outside the regression, with the two functions it replaced:
on every compressed parcel (raw for predecode, and as the decoders write it
for the fill unit), on 32-bit words covering every opcode, ``funct3``, rd and
rs1, and on four million random words. No result differed.

The writer asserts ``KindsOnStarts`` (a written line has ``BrNone`` wherever
its starts are 0) and covers ``KindsWritten`` (a line with a control transfer
is written). The collector asserts ``QueuedKindsOnStarts`` for every queued
window. It covers ``RefusedBoundaryKeepsWindow`` (a window cut where the
refused micro-op starts a block is closed), which the random traffic reaches
often, and ``RefusedSquashKeepsWindow`` (a window cut inside a block that
the squash named is closed), which only the directed case reaches.

Four assertions hold the collector to the rule for a window cut by the ring:
``CutWindowHeld`` (in the cycle of the cut the window is neither queued nor
continued), ``CutWindowKept`` (a window cut where a block starts, or where
the squash named the refused block, is closed in the next cycle unless a
kill or a flush drops it), ``CutWindowDropped`` (any other cut window is
neither queued nor kept open in the next cycle) and
``RefusedBlockStaysOut`` (no micro-op of a refused block goes into the ring
in the next cycle). The random part of this testbench fills the ring often
enough to reach the rule with seed 1, and so does the top-level test
``steer_set_fill`` on its own seed.

The unit's timing alone with its port delays is given in :doc:`synthesis`,
"Results".
