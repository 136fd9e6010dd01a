Microarchitecture
=================

Culiacan-IFU is a decoupled front end. The predictor runs ahead of fetch and
writes one fetch block a cycle into the 48-entry fetch target queue (FTQ). The
steer stage hands queued blocks, in order, to the micro-op cache (the fast
path) when their micro-ops are cached, and otherwise to the slow path, which
reads the instruction cache, predecodes, aligns and decodes. The micro-op queue gives
every block its placeholders in FTQ order and delivers up to eight micro-ops a
cycle in order. Recovery arbitrates every redirect, squashes younger work in
all units and restores the predictor from the checkpoint of the named block.

This page describes the units, their timing and the contracts between them.
What is seen at the top-level ports is specified in :doc:`interface`, and the
fast path in :doc:`uop_cache`.

Terms
-----

=============  =================================================================
Term           Meaning
=============  =================================================================
parcel         16 bits. PCs are parcel aligned.
window         a 32-byte aligned region, the micro-op cache's unit
line           a 64-byte aligned region, the instruction cache's unit
half-line      a 32-byte aligned half of a line, one data bank word
fetch block    a byte range of 1 to 16 parcels starting at ``start`` with at
               most two branch slots. It ends after a predicted-taken branch,
               after its second branch, at the fallthrough the BTB recorded,
               or 16 parcels after its start on a BTB miss. It may cross a
               window, line or page boundary.
owner          an instruction belongs to the block that holds its first parcel
exit           the address after the last instruction a block owns. It is the
               block end, or two bytes past it when the last instruction
               straddles the end.
=============  =================================================================

Virtual addresses are held as 48 bits and sign-extended to 64 where a port
shows them. Physical addresses are 48 bits. An FTQ pointer is a 6-bit index
(0 to 47) and a wrap bit that toggles when the index passes 47. Pointer ``a``
is younger than ``b`` when ``a.wrap == b.wrap`` and ``a.idx > b.idx``, or the
wrap bits differ and ``a.idx < b.idx`` (``cu_pkg::ftq_younger``).

Units
-----

================  ==============================================================
Module            Job
================  ==============================================================
``cu_pred``       P0 to P3 pipeline, PC register, micro-BTB, main BTB, next-PC
                  mux, override, training update buffer and arbitration
``cu_ubtb``       32-entry fully associative micro-BTB in flops
``cu_btb``        4,096-entry 4-way main BTB in four one-port RAMs
``cu_tage``       TAGE: bimodal base, six tagged tables, speculative global
                  history, folded and path histories, checkpoint and restore
``cu_ras``        32-entry committed return stack and 32-entry speculative store
``cu_ftq``        48 entries, enqueue, final write, steer stage with
                  provisional dispatch, redirect read port, resolve write,
                  commit and training walk
``cu_uc``         micro-op cache tags and data, valid and owner flops, lookup
                  and coverage in the steer cycle, kills, fill arbitration
``cu_uc_read``    fast-path stages F1 (line select, lanes, P3 confirm) and F2
                  (prediction check, allocation and write)
``cu_uc_fill``    fill unit: collects slow-path micro-ops by window and writes
                  lines
``cu_early_arb``  merges the early redirects of predecode and F2, older first
``cu_recovery``   arbitration of back-end, continuity and early redirects,
                  squash broadcast, predictor restart, fence.i, sfence.vma and
                  privilege updates
``cu_itlb``       48-entry fully associative ITLB, walker port, permission and
                  canonical checks
``cu_pmp``        PMP check of one line against the 16 entries
``cu_csr``        satp and PMP shadows, privilege, control register and event
                  counters
``cu_icache``     32 KiB 8-way cache, 16 MSHRs, AXI4 read master,
                  invalidation port, prefetch probe port
``cu_prefetch``   FTQ walker, recent-line filter and 16-entry prefetch queue
``cu_predecode``  slow-path stages S1 (cache access and align) and S2
                  (predecode, prediction check, allocation)
``cu_decode``     instruction buffer and six decoders writing up to eight
                  micro-ops a cycle
``cu_uopq``       64-entry micro-op queue, allocation in FTQ order from both
                  paths, 17-wide fast-path write, continuity check, in-order
                  delivery
``cu_ram_1p``     one-port RAM wrapper (no write mask, read data one cycle
                  after the request)
================  ==============================================================

Pipeline timing
---------------

Cycle A is the cycle in which a back-end redirect is presented. The top level
registers the redirect port and the commit port, so recovery acts on the
redirect in cycle A+1 exactly as it would have acted on the port. The restart
drives the next-PC mux in A+1, and the redirected block is in P1 in A+2.

=====  ==============  ==========================================================
Cycle  Stage           Work
=====  ==============  ==========================================================
A      port register   redirect and commit registered
A+1    recovery, P0    arbitration, FTQ read, squash, next-PC mux: restart,
                       override, micro-BTB target, sequential
A+2    P1              micro-BTB lookup, BTB, TAGE and indirect RAM read, ITLB search
                       and PMP check into the ITLB's answer registers,
                       speculative history update from the micro-BTB's guess
A+3    P2              BTB data, registered translation, FTQ enqueue, provisional dispatch
                       to the slow path and instruction cache RAM read issued
A+4    P3 and S1       final prediction and override; cache tag compare, way
                       select and align
A+5    S2              predecode, prediction check, early redirect, placeholder
                       allocation, instruction buffer write with RVC expansion
A+6    decode          buffer read, six decoders, micro-op queue write
A+7    deliver         first micro-op leaves the queue
=====  ==============  ==========================================================

A redirect to an instruction-cache hit therefore delivers its first micro-op
seven cycles after the redirect cycle (limit 9). The fast path also
dispatches at P2 (cycle d), reads the micro-op lines in d+1, writes the queue
in d+2 and delivers in d+3, so a redirect to a micro-op cache hit delivers in
A+6 (limit 6). From dispatch the slow path takes four cycles and the fast path
three, so a switch between the paths costs at most one bubble. No stage may be
added to the slow path without a matching change to the fast path.

In A+1 the micro-op queue still holds the old path, so delivery is held off
for that cycle with the registered redirect valid. An override costs two
bubbles. A provisional block whose final range needs the second half-line
requests it again from S1 in the cycle the final record arrives, which costs
one cycle on a hit.

Prediction
----------

``cu_pred`` holds one block per stage. P1 fires (moves to P2) when P2 is empty
or fires in the same cycle, no training write uses the arrays this cycle, and
no restart or override is raised. P2 fires when the translation is ready
(``itlb_resp_valid_i``) and the FTQ has room (``ftq_enq_ready_i``). P3 always
completes in one cycle unless the return stack's speculative store is full
and the block pushes.

The micro-BTB gives, at P1, the block's length, slots, taken slot and target.
On a micro-BTB miss the block is 16 parcels long with no slots and falls
through. The history is updated at P1 from this guess (``tage_spec_o``). At
P3 the final prediction is formed from the BTB entry, the TAGE directions
and the return stack. The BTB's block length is its recorded fallthrough; a
taken slot cuts the block after the branch. If the final block differs from
the guess in length, slots, taken slot or target, the FTQ entry is corrected
through ``ftq_final_o`` with ``override`` set, the P1 and P2 blocks are
dropped, the history is repaired to the block's checkpoint plus its final
bits (``tage_repair_*``) and P0 restarts at the final target. ``ftq_final_o``
is written for every block, override or not, and carries the return-stack
checkpoint and the prediction metadata. A restart from recovery in the same
cycle wins over an override.

Branch slot types are ``BrCond``, ``BrJump`` (``jal`` with ``rd`` not a link
register), ``BrCall`` (``jal`` with ``rd`` = ``x1`` or ``x5``), ``BrRet``
(``jalr`` with ``rs1`` = ``x1`` or ``x5`` and ``rd`` not a link register),
``BrInd`` and ``BrIndCall`` (``jalr`` with a link ``rd``). A return's target
comes from the return stack. Without the indirect table, indirect targets come
from the BTB target field.

The BTB stores per entry a tag, the recorded fallthrough length, and per slot
its offset, type and a 20-bit low target with a 2-bit carry (0: same upper
bits, 1: upper bits plus one, 2: upper bits minus one). A target that the
carry cannot express is not stored, and the slot predicts fallthrough.

Training
~~~~~~~~

The FTQ walks committed entries in order, one a cycle, and hands each to
``cu_pred`` (``train_i``) and, for a committed call or return, to the return
stack's commit port. ``cu_pred`` computes the new BTB entry and asks
``cu_tage`` whether its counters change (``tage_chk_o``). Both compare with
what the records already in the update buffer leave in the arrays, not with
the values the block read at prediction, which many copies of a loop block
share. Records that change an array wait in an eight-entry update buffer, and
a write takes the arrays' ports for one cycle. The buffer writes in cycles
where P1 would not move anyway and steals a prediction cycle only in the two
cases given in the next-fetch predictor document, section "Write
arbitration". The micro-BTB is trained at P3 from the final prediction.

Training settles a steady loop. Once a loop whose blocks all fit in the
micro-BTB has run a few iterations with the same branch outcomes, the
micro-BTB, the BTB and the direction counters agree with the code. From then
on every block is predicted without an override, an early redirect or a
back-end redirect, so ``cuoverrides``, ``cuearly`` and ``curedirects`` stay
where they are. No record enters the update buffer either, so the loop is
predicted at one block every cycle.

History
~~~~~~~

The global history holds one bit per conditional branch slot that a block
executes, ending at the taken branch. A block adds ``count`` bits
(``hist_upd_t``). The path history changes once per block that ends in a
taken control transfer at address ``pc``::

  path = {path[14:0], 1'b0} ^ pc[16:1]

``recent`` is the newest 16 history bits, newest in bit 0, and ``ptr`` counts
history bits modulo 512. The folded histories follow the usual TAGE folding
of the newest 8, 16, 32, 64, 128 and 256 bits into the index and tag widths.

The return stack's checkpoint is the top pointer, the depth (0 to 32) and
the top address. A push sets depth to ``min(depth + 1, 32)`` and a pop to
``max(depth - 1, 0)``.

Restart after a redirect
~~~~~~~~~~~~~~~~~~~~~~~~

Recovery reads the named entry and forms ``restart_t``: the entry's history
and return-stack checkpoints, plus the outcome of the block up to the
resolving instruction at parcel offset ``k``. One 0 bit is added for each
conditional slot of the entry with offset below ``k``, and one bit, the
resolved direction, when the resolving instruction is a conditional branch.
The path history is updated when the resolving instruction is a taken control
transfer. A call pushes its return address (block start plus ``2 * k`` plus
the instruction size), and a return pops. Anything else leaves the stack at
the checkpoint.

Fetch target queue
------------------

Pointers run from oldest to youngest: commit, steer, tail. The tail is the
index the P2 block receives (``ftq_enq_ptr_i``). The queue is full at 48
entries. The P3 final record is written into the entry enqueued in the
previous cycle. A resolve record (from a back-end or predecode redirect) is
written into the named entry and kept for training.

The steer stage hands one block a cycle to the fast path or the slow path
(see :doc:`ftq` for the choice). When the steer
pointer equals the tail and a block is being enqueued, that block is
dispatched in the same cycle with ``provisional`` set, so the instruction
cache read starts at P2. The slow path then takes the final range from the
P3 final record in the next cycle. Otherwise the steer head register, a copy
of the entry at the steer pointer, is dispatched. A head whose final record has
not been registered goes out as provisional, and a record that arrives in its
dispatch cycle reaches the paths a cycle later from the FTQ.

A squash keeps entries up to ``keep_ptr`` and drops younger ones: the tail
moves to the entry after ``keep_ptr``, and the steer pointer too if it was
younger.

The prefetcher has a read port of its own, which gives the page offset of
the start, the length, the translation and the final-seen bit of the entry
at its pointer, together with the steer pointer. It takes every block
whatever its path and never holds the queue (see :doc:`icache`).

Commit names the youngest committed entry. The queue trains committed
entries one a cycle, while ``train_ready_i`` is high, and frees each after it
is trained.

Recovery
--------

Every source reaches recovery from a register, so the arbitration, the squash
and the FTQ read address come from flops. The back-end port is registered at
the top level, the early redirect of predecode is registered between
predecode and recovery, and recovery registers the continuity redirect of the
micro-op queue itself. The oldest source wins and only one redirect takes
effect per cycle. A source that loses always names a block that the winner
drops, so it is simply forgotten. The early redirects of predecode and of the fast path meet in ``cu_early_arb``,
which passes the older one into that register. An override is handled inside
``cu_pred``.

==================  ========  ============  ========================================
Source              keep_ptr  ``all``       Restart PC
==================  ========  ============  ========================================
back end            named     1             ``target``
continuity check    named-1   0             the named block's start, checkpoints
                                            unchanged
predecode           named     0             the corrected target or fallthrough
fast path (F2)      named     0             the corrected target or fallthrough, as
                                            for predecode
==================  ========  ============  ========================================

A back-end redirect names a delivered micro-op, so it is older than any block
that is still in predecode or waiting to allocate. Between the two internal
sources the one naming the older block wins, and on the same block the
continuity redirect wins because it drops that block.

An early redirect takes effect one cycle after predecode raises it.
Predecode and F2 raise it only for the next block to allocate, whose entry
parcel is final and whose older blocks have all allocated, so early redirects
take effect in FTQ order. Predecode keeps raising it until a squash keeps its
block, so the register takes a raise
only when the squash of that cycle neither drops the block nor keeps exactly
that block. A block younger than the one named can reach S2 in the cycle the
redirect takes effect, but it is dropped there before it allocates, so no
younger micro-op is delivered. The continuity redirect is handled the same way
and also takes effect one cycle later. The queue refuses the block for as long
as the mismatch lasts, so nothing younger is allocated meanwhile.

With ``all`` set, the slow path, the decoders and the micro-op queue drop
everything they hold. Without it they drop what belongs to blocks younger
than ``keep_ptr``. A back-end redirect also writes the resolve record, and
applies fence.i (instruction cache cleared), sfence.vma (ITLB entries removed
as the redirect names) and a new privilege. All of these take effect at the
end of the cycle in which recovery acts.

The restart record is described under Restart after a redirect. The return
offset (``2 * k`` plus the size), the stack operation and the history pattern
come from the registered redirect alone. After the FTQ read only two six-bit
adds on the low bits of the start remain, with the upper bits incremented in
parallel, so the record is ready shortly after the read.

Slow path
---------

S1 issues the cache request in the dispatch cycle. The request names the
half-line that holds the block start and, when the block or a straddling last
instruction reaches it, the next half-line, with its physical address taken
from the second page of the translation when it lies across a page boundary.
A half-line in a faulting page is not requested. The cache answers in the
next cycle on a hit and later on a miss, and holds ``fetch_req_ready_o`` low
until it answers. S1 rotates the two half-lines so that the block start is at
parcel 0 and registers the result into S2.

S2 finds instruction starts from the entry parcel (1 after a block whose last
instruction straddled into this one, otherwise 0). It counts micro-ops (AMO
instructions other than ``lr`` and ``sc`` are two, everything else one),
checks the prediction, allocates the block's placeholders and hands its
instructions to the decoders in one cycle. A ``jal`` the block did not predict
taken, or a predicted slot that holds no branch at an instruction start, ends
the block there and raises an early redirect. A fault on a page or on the
cache access ends the block at the first instruction with a byte in the
faulting part, which becomes one fault micro-op. Its trap value is the
address of the faulting part (``fault_second`` set when that is the second
half of a straddling instruction).

Decode and the micro-op queue
-----------------------------

The decoders take up to six instructions a cycle from the instruction buffer
in order, across block boundaries, and write up to eight micro-ops a cycle
into the placeholders named in each instruction. The queue's entries each
have a filled bit. Delivery takes up to eight filled entries from the head in
order and stops at the first unfilled one. After a fault micro-op nothing is
delivered until the next squash with ``all`` set.

A fast block writes all its micro-ops at allocation, except the
``pred_taken`` and ``block_end`` flags, which come out of the fast path's
prediction check too late in the cycle. The queue registers the 17 flag pairs
with the block's placeholders and writes them into its flag array one cycle
later. In that cycle delivery reads the flags of those entries from the
register, so the block can still leave in the cycle after its allocation.

At allocation the queue compares the block's first instruction address with
the exit of the previously allocated block, when that block fell through.
A mismatch refuses the allocation and raises the continuity redirect.

Fast path
---------

The micro-op cache is looked up for the block that the steer stage hands out
next, and a hit reads all micro-ops of the block, up to 17, in one cycle and
writes them into the queue in the cycle after. The fast path runs the same
prediction check as predecode on the cached instructions, so a predicted slot
that holds no control transfer of its type at an instruction start, or an
unpredicted ``jal``, ends the block there with the same early redirect. Every
micro-op it writes has ``from_uc`` set. The fill unit builds lines from the
slow path's micro-ops, and the cache stays inclusive of the instruction cache
through the kills that the cache sends for every valid line it loses.
:doc:`uop_cache` gives the timing, the coverage rule and the kill rules.

