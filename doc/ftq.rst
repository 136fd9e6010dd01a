Fetch target queue and recovery
===============================

The fetch target queue (``cu_ftq``) holds every predicted block from the
moment P2 enqueues it until its commit has been handed to training. It has
48 entries in flops, because the steer stage, the redirect read port and the
training walk each read a different entry in the same cycle. The back end
names blocks by FTQ pointer in every redirect and commit, so an entry also
collects what the pipeline learns about its block after prediction.
Redirects from all sources are arbitrated by ``cu_recovery``, which reads the
named entry, squashes younger work and restarts the predictor in the same
cycle.

Entry contents
--------------

=============================  ===========  ======================================
Field                          Written by   Content
=============================  ===========  ======================================
``start``                      enqueue      first byte of the block
``len``, ``slots``             enqueue,     range in parcels and the two branch
                               final        slots
``taken``, ``taken_slot``,     enqueue,     predicted exit and next block start
``target``                     final
``trans``                      enqueue      physical page numbers and fault status
                                            of the start page and, when the block
                                            crosses, of the next page
``hist``                       enqueue      history checkpoint before the block
``meta``                       final        micro-BTB and BTB hit, BTB way,
                                            bimodal counters, directions and
                                            the TAGE state read (``tage``)
``ras``                        final        return-stack checkpoint before the
                                            block
``resolve``                    enqueue      resolved outcome from the last redirect
                               (cleared),   naming the block
                               redirect
=============================  ===========  ======================================

The P2 record carries the micro-BTB's guess of the range. The P3 final
record arrives for every block in a later cycle (normally the next one) and
overwrites the range fields whether or not P3 overrode the guess. A per-entry
bit records that the final record has been written. A final record that names
an entry which is no longer live is dropped, so a record that outlives a
squash cannot land in a slot the tail has handed out again.

Pointers
--------

==================  ==============================================================
Pointer             Meaning
==================  ==============================================================
``train_ptr_q``     oldest live entry, the next one to be handed to training
``commit_ptr_q``    first entry that is not committed yet
``steer_ptr_q``     next entry for the steer stage
``tail_ptr_q``      entry that the next enqueue receives (``enq_ptr_o``)
==================  ==============================================================

The pointers always lie in this order from oldest to youngest. The live
entries run from ``train_ptr_q`` up to, but not including, the tail. Every
pointer is a 6-bit index and a wrap bit. With all 48 entries live the tail and
the train pointer share an index and differ in the wrap bit, which
``ftq_younger`` reads as "not younger". For that reason the queue measures
every pointer by its age from the train pointer (0 to 95) and compares ages.
``enq_ready_o`` is low while 48 entries are live. It comes from a flop
(``full_q``), which is loaded from the next tail and train pointers, because
the predictor reads the ready late in its cycle to move P1 and the ITLB
request.

Steer stage
-----------

The steer stage sends one block a cycle in order, to the fast path
(``fast_valid_o``) or to the slow path (``sp_valid_o``), with the same record
``sp_block_o`` for both. The offered block always comes from registers, so no
entry select lies in front of the micro-op cache's tag compare. While entries
are queued it is the steer head, a copy of the entry at the steer pointer.
When the steer pointer has caught up with the tail, it is the block in P2
(``enq_i``, driven from P2's registers), which is offered in its own cycle
with ``provisional`` and ``p2_offer`` set, so that the instruction cache read
starts at P2 (see "P2 offer" below).

==================  ==============================================================
Register            Content
==================  ==============================================================
``head_q``          the entry at the steer pointer as a ``fetch_block_t``, with
                    ``provisional`` set until its final record is registered
``head_valid_q``    an entry is queued at the steer pointer (steer pointer and
                    tail differ)
``late_q``,         final record of a head that left in the cycle the record
``late_valid_q``    arrived, for the paths in the next cycle
==================  ==============================================================

The head is loaded in the cycle the block before it leaves, from the entry
after it with a final record of that cycle merged, or from ``enq_i`` when that
entry is the one being enqueued. While the head waits, a final record for its
own pointer is written into it. The select of the entry after the head is a
48-to-1 mux, but it runs beside the tag compare and only the steer handshake
picks its result at the end of the cycle. A squash cannot leave a stale head,
because it either keeps the head's entry or moves the steer pointer back to
the new tail.

A head whose final record has not been registered goes out as provisional,
exactly like a block from P2. That happens when P2's block could not be taken
in its own cycle (a path was not ready) and its P3 record arrives while it is
the head, and when the return stack stalls P3. We never hold such a head for
a cycle to wait for its record, because that would cost a second bubble at a
path switch. For a head, ``sp_valid_o`` never depends on ``sp_ready_i``.
While a head waits, its pointer and start are held. A final head is held
whole, while a provisional one may change its range to the final one.

No head is offered in a squash cycle (``sp_valid_o`` and ``fast_valid_o``
are low). The block at the steer pointer then is nearly always one that the
squash drops, and a path that took it would keep it past the squash and wait
for an allocation that never comes. A head that the squash keeps is offered
again in the next cycle. A P2 offer does not look at the squash and is
cancelled in the next cycle instead.

Final records for the paths
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The paths take final records from the queue (``path_final_valid_o``,
``path_final_o``) rather than from P3, so that a path never sees the record
of a block in the cycle it takes that block. A record for the queued head is
written into the head and held back in its own cycle, since a path may take
the head with its guessed range in that cycle. If the head does leave then,
the record goes out in the next cycle from ``late_q``. Every other record
passes straight through, like the record of a block dispatched at P2, which
arrives a cycle after its dispatch. A cycle that sends a late record never
has another record for a block that has already been steered, because
records arrive in FTQ order and the record of that cycle belongs to the new
head.

For example, P2 enqueues block B into entry 9 in cycle t while the fast path
is full, so B is not offered. In cycle t+1 B is the head, still provisional,
and P3 shortens its range from ``[0x1000, 0x1020)`` to ``[0x1000, 0x1010)``.
If B is taken in t+1 (by both paths when its first instruction is cached),
the paths hold it with the guessed range and its record reaches them in t+2,
where F1 keeps or drops B as it would a P2 dispatch. If B waits instead, the head takes the final range and B goes out
in t+2 as a final block.

The micro-op cache's copy
~~~~~~~~~~~~~~~~~~~~~~~~~

The micro-op cache compares its tags against its own copy of the offered
block's compare fields, so both operands of the compare are registers of
one unit and only the results cross back to the queue. The queue exports the
value its head will take (``steer_next_o``) and the head's load enable
(``steer_load_o``), and the cache loads its copy at the same edge. The copy's
fields (``steer_cmp_t``) are:

=============  =================================================================
Field          Content
=============  =================================================================
``queued``     the next block is the head, otherwise the P2 enqueue
``offset``     page offset of the block's start (bits 11:1)
``len``        range in parcels, the guess until the final record
``ppn0``,      translation of the start page and of the next page
``crosses``,
``ppn1``
``fault``      any page fault or PMP deny
=============  =================================================================

With ``queued`` low the cache ignores the other fields. It keeps its own
copy of P2's start, which follows P2's start register on ``p1_fire_i``, and
takes the range and translation from P2 in the steer cycle. The final bit
stays in the queue, because only the path choice reads it.

Path choice
~~~~~~~~~~~

In every cycle the queue names the block whose tags the micro-op cache should
hold in the next cycle (``uc_lookup_valid_o``, ``uc_lookup_start_o``). The
choice comes from the pointers, ``p2_offer_valid_i``, P1 and ``uc_tags_ready_i``,
and never from ``sp_ready_i``, ``fast_ready_i`` or whether a block is steered
in this cycle. A lookup that followed the steer handshake would close a loop
within one cycle from the steer pointer through the tag compare, the path
choice and the lookup address into the tag arrays and the fill unit's grants.

When a block is offered and either its tags are ready or it is forced to the
slow path, the lookup moves on to the block after it:

=====================================  =========================================
Offered block                          Lookup names
=====================================  =========================================
the P2 block with room (steer          the block in P1 (``p1_valid_i``,
pointer equals the tail)               ``p1_start_i``)
the youngest queued entry (steer       the block in P2 (``enq_i.start``) when
pointer plus one equals the tail)      ``p2_offer_valid_i`` is high, otherwise
                                       the block in P1
any other queued entry                 the entry at the steer pointer plus one
=====================================  =========================================

Otherwise the lookup names the block that the steer stage will offer next if
nothing fires. That is the offered block itself, or, when nothing is offered
(the steer pointer equals the tail and P2 is empty or has no room), the block
in P2 when ``p2_offer_valid_i`` is high and the block in P1 otherwise. The rule is the
same in a squash cycle. The named block may then be one that the squash
drops, which costs nothing because the rows are read again later.

The lookup is built for the order in which its inputs arrive. The P2
valid comes from the predictor, and ``uc_tags_ready_i`` comes back from the
cache after that valid has reached it. So the queue forms two names from its
registers and P1, one for "move on" and one for "wait", where
``p2_offer_valid_i`` only chooses between P2's start and P1's start, and
``uc_tags_ready_i`` (with the force bits) picks between the two names in the
last mux. Because the registered P2 valid is used, a block that P2 then fails
to enqueue may be named, which only wastes that read. A P2 block that a full queue refuses is named whatever the
tags say, since nothing is offered then.

For example, while block A waits in the steer stage with its tags ready
because the slow path is busy, the lookup already reads the rows of the block
B behind it. B then has its tags in the cycle after A is taken. A block whose
rows were lost waits with ``uc_tags_ready_i`` low and is named again.

The micro-op cache answers in the steer cycle with ``uc_hit_first_i`` (the
first instruction is cached) and ``uc_hit_full_i`` (the whole range is). The
paths' readies and the force bits below join these in the last few gates of
the choice. A head goes to the fast path when

* it is provisional and ``uc_hit_first_i`` is set, or it is final and
  ``uc_hit_full_i`` is set, and
* it is not forced to the slow path.

A block is forced to the slow path when the micro-op queue's continuity check
refused it (the next block steered with that pointer is the refetch), and once
it has been offered to the slow path alone without being taken, so the slow
path's handshake stays stable. A block with any fault status never hits.

A provisional head that goes fast is handed to both paths in one cycle:
``sp_valid_o`` is raised with ``fast_ready_i`` and ``fast_valid_o`` with
``sp_ready_i``, so both take it or neither does. The micro-op cache keeps it
or cancels the slow path's copy in the cycle after the P3 record, once that
record shows whether its final range is covered (see :doc:`uop_cache`).

A head that is not forced to the slow path waits while ``uc_tags_ready_i``
is low, which means the micro-op cache does not hold the tags of its rows (the
read was lost to a fill access, or the lookup named another block). It is then
offered to neither path, and the lookup reads its rows again for the next
cycle. Without the wait the block would take the slow path and start a fill
of lines that are already there.

``sp_may_valid_o`` is the offer before the path choice. It is high when a
head is queued, no squash comes and the head does not wait for its tags, or
when P2 holds a block with room and nothing is queued. It is high whenever
``sp_valid_o`` or ``fast_valid_o`` is, and it never depends on
``uc_hit_first_i``, ``uc_hit_full_i``, ``sp_ready_i`` or ``fast_ready_i``.
The slow path passes it on to the instruction cache, which times its fills on
it (see :doc:`icache`, Fill choice). The tag compare and
hit therefore reach only the two offers, the steer handshake and what
follows them in the two paths.

P2 offer
~~~~~~~~

A block offered in its P2 cycle is not steered by its own compare. Its
translation, P3's override and the restart come from other units in that
cycle and would otherwise reach the compare and the path choice. The offer is
therefore formed through a few gates from ``p2_offer_valid_i``, ``full_q``,
the paths' readies, ``uc_enable_i``, the force bit of a refetch for
``tail_ptr_q`` and the fault bits of ``enq_i.trans``. It never reads
``uc_hit_first_i``, ``uc_hit_full_i`` or ``uc_tags_ready_i``, and it is made
only while nothing is queued (``head_valid_q`` low).

====================  =====  ==================================================
Port                  Dir    Content
====================  =====  ==================================================
``p2_offer_valid_i``  in     P2 holds a translated block that the return stack
                             does not hold back (P2's valid register, the ITLB's
                             registered answer and the registered stall). It
                             leaves out the restart and P3's override, and it is
                             high whenever ``enq_valid_i`` is.
``uc_enable_i``       in     the micro-op cache is present and enabled, from the
                             register unit's control flop
``offer_cancel_o``    out    cancel of the last cycle's offer, from
                             ``offer_cancel_q`` (see "Offer cancel")
====================  =====  ==================================================

======================================================  ==============================
P2 block                                                Offered to
======================================================  ==============================
both paths ready, room, cache enabled, no refetch,      both paths (``sp_valid_o``
no fault                                                and ``fast_valid_o``)
cache disabled or absent, or a refetch after a          the slow path alone, when
continuity refusal, or a page fault or PMP deny         ``sp_ready_i`` is high
a needed path not ready, or ``full_q``                  nobody in this cycle
======================================================  ==============================

A P2 block that is not offered is enqueued as usual, becomes the head in the
next cycle and is steered by its compare like any other head. We send a
refetch and a faulting block to the slow path alone because neither may go
fast. Without the slow-only case, a build without the micro-op cache (whose
fast ready is low) would hold every P2 block for a cycle as a head, and a
disabled cache would take every block into F1 only to drop it.

A held P2 block costs a cycle whichever path it then takes, so at a
fast-to-slow switch it shows two bubbles, one for the switch and one for the
hold. For example, in ``uc_switch_redirect`` a fill tag read that has waited
its limit takes the arrays in the cycle the lookup should read the rows of
block B, while the fast block A ahead of it is offered. In the P2 cycle of B
the micro-op cache lowers its ready because the rows of B are not held, so B
becomes the head. The rows are read in that cycle, and in the next one B
misses and goes to the slow path alone. Had B hit, it would have lost the
same cycle behind A on the fast path.

A P2 offer is made only when every path that gets it is ready, so it is always
taken and nothing is held. ``sp_valid_o`` then depends on ``sp_ready_i`` and
``fast_ready_i``, which is safe because neither ready depends on its valid.
The micro-op cache drops the block from F1 in the next cycle when its
registered compare shows that the first instruction missed, and the slow
path keeps its copy (see :doc:`uop_cache`). Both readies come from their
path's registers. The slow path's ready is the occupancy of S1's two entries
(see :doc:`slow_path`), and the micro-op cache's ready is the occupancy of
F1 and its skid entry. The micro-op cache also lowers its ready while the
P2 block's rows are not held in its tag registers, so such a block becomes
the head and waits for its tags like any other head.

``steer_valid_o`` is high for the P2 block whenever it has room, offered or
not, so the micro-op cache keeps its rows for the next cycle, when the block
may be the head. ``steer_fire_o`` and the steer pointer count a P2 offer only
when P2 enqueued the block in the same cycle.

Offer cancel
~~~~~~~~~~~~

The enqueue (``enq_valid_i``) keeps the late terms: a redirect or restart,
and P3's override of the block ahead. When an offered P2 block is not
enqueued, the queue holds no entry for it, the tail stays and the steer
pointer does not pass it. In the next cycle the queue drives
``offer_cancel_o`` (``offer_cancel_t``) from a register, and every path drops
its copy of the named block.

=========  =================================================================
Field      Content
=========  =================================================================
``valid``  a P2 offer of the last cycle was not enqueued, or was enqueued in
           a squash cycle and dropped with it
``ptr``    the block's pointer, which was the tail in the offer cycle
=========  =================================================================

We chose this over enqueuing the block anyway and squashing it a cycle later
by naming the older block. That squash would also clear the prefetcher's
queue after the named entry and restart the predictor, and the block would
sit in an entry for a cycle. With the cancel, the block never enters the
queue and never reaches P3, so it has no final record and is never trained.
The prefetcher reads only the steer pointer and the tail, neither of which
moved.

The next block that P2 enqueues may take the same pointer. It cannot reach a
path before the cancel, because a restart or an override empties P2 and the
next block is in P2 two cycles later. A path that loads a block in the cancel
cycle keeps it even if it carries the cancelled pointer, since the cancel
names only what the path held before the edge.

For example, nothing is queued in cycle t and both paths are ready, so block
B in P2 is offered to both with pointer 12. In the same cycle P3 overrides
block 11, so P2 does not enqueue B and the tail stays at 12. In t+1
``offer_cancel_o`` names 12, S1 drops B and flushes its cache demand if the
response has not come, and F1 drops B. The block at the override target is in
P1 in t+1 and in P2 in t+2, where it is offered with pointer 12.

Prefetcher read port
--------------------

The prefetcher walks the queue ahead of the steer stage and reads one entry a
cycle by index, on a port of its own.

=====================  =========================================================
Port                   Content
=====================  =========================================================
``pf_idx_i``           index of the entry, from the prefetcher's pointer
``pf_offset_o``        page offset of the block's start
``pf_len_o``           length in parcels
``pf_trans_o``         translation
``pf_final_seen_o``    the final record has been written to the entry
``steer_ptr_o``        steer pointer
=====================  =========================================================

``pf_final_seen_o`` is the same per-entry bit that the head copies into
``provisional``. Unlike at the steer stage, a final record written to the
entry in this cycle counts as seen here, and its length then comes out on
``pf_len_o``. A record that names an
entry which is no longer live is dropped here too. We merge the record into
every entry before the read mux rather than after it, so the index still
passes a single 48-to-1 mux. The index comes late in the cycle from the
prefetcher's pointer select, and the data must be back in time for the walk
to form its line addresses and step the pointer in the same cycle.

The port means nothing for the tail or an entry that is not live, which the
prefetcher never walks. For example, if P2 enqueues block B into entry 9 in
cycle t, the prefetcher reading entry 9 in cycle t+1 sees
``pf_final_seen_o`` high together with P3's length when B's record arrives
in that cycle, and low with the micro-BTB's length otherwise.

Squash
------

A squash keeps entries up to ``keep_ptr`` and drops the younger ones. The
tail moves to ``keep_ptr + 1`` and the steer pointer moves there too if it was
younger. A block enqueued in the squash cycle belongs to the old path and is
dropped with the rest. ``all`` only matters to the slow path and the micro-op
queue, so the FTQ keeps the same entries with or without it. Committed
entries are never squashed.

Commit and training
-------------------

``commit_i.ptr`` names the youngest committed block and may repeat, so the
commit pointer becomes the entry after it. The training walk hands the entry
at the train pointer to ``cu_pred`` (``train_valid_o``, ``train_o``) while
the train pointer is older than the commit pointer. The entry is freed when
``train_ready_i`` takes it, which is one entry a cycle at most.

In the cycle of that handshake the return stack's commit port gets the
block's exit. If the entry holds a resolve record, the record decides: a
taken ``BrCall`` or ``BrIndCall`` pushes ``start + 2 * offset`` plus 2 or 4
(``rvc``), and a ``BrRet`` pops. Without one, the predicted taken slot
decides in the same way. ``ras_commit_valid_o`` is raised only for a push or
a pop.

The operation comes from a flop (``train_op_q``) rather than from the entry
select, so ``ras_commit_valid_o`` is the training handshake and one compare.
In every cycle the flop is loaded with the operation of the entry that the
train pointer names next. Both candidates (the entry at the pointer and the
one after it) are read, an enqueue, final record or resolve record written
to them in that cycle is merged in, and ``train_ready_i`` picks between them
at the end. The merge is needed because the entry after the pointer may be
the tail, and because a squash may keep exactly the youngest committed block,
whose redirect then writes its resolve record. The return address is data and still comes from the entry
select and the add in the commit cycle. The assertion ``TrainOpIsEntry``
checks the flop against the entry whenever the training walk is valid.

Recovery
--------

Three sources can redirect, in age order, which is also their priority. The
early redirects of predecode and of the fast path's F2 stage come through
``cu_early_arb``, which registers each of them in its own flops and passes
the one with the older FTQ pointer in the next cycle. Both sources raise only
for the block that the micro-op queue will take next, so at most one of them
raises in a cycle and they raise in FTQ order. A source keeps raising
its redirect until a squash keeps its block, so a raise is not registered when
the cycle's squash drops its block or keeps exactly that block, which is the
registered redirect taking effect. A redirect therefore sits in the arbiter
for one cycle only, and its data flops load every cycle without an enable,
which keeps the late valid of the F2 check off the wide data path. Only
the oldest valid redirect takes effect, and the others are dropped for the
cycle. Everything else happens in the redirect cycle: ``cu_recovery`` drives
``ftq_rd_ptr_o`` with the named pointer, reads the entry combinationally,
forms ``restart_o`` for P0 and drives ``squash_o``, which every unit applies
at the end of the cycle.

==================  ===========  =====  ===============================  ==============
Source              keep_ptr     all    Restart PC                       Resolve write
==================  ===========  =====  ===============================  ==============
back end            named        1      ``target[47:0]``                 yes
continuity check    named - 1    0      start of the named entry         no
predecode           named        0      ``early_i.target``               yes, with
                                                                         ``false_slot``
==================  ===========  =====  ===============================  ==============

For the back end and predecode, the restart carries the named entry's history
and return-stack checkpoints plus the outcome of the block up to the
resolving instruction at parcel offset ``k``:

* one 0 bit for each valid ``BrCond`` slot with offset below ``k``, leaving
  out slots that the early record marks false, then the resolved direction
  when the resolving instruction is a ``BrCond`` (``hist_upd.bits[0]`` is
  shifted in first)
* a path update at ``start + 2k`` when the transfer is taken and its type is
  not ``BrNone``
* a push of ``start + 2k`` plus 2 or 4 for ``BrCall`` and ``BrIndCall``, a pop
  for ``BrRet``, and ``RasNop`` otherwise

The continuity check restarts at the named block's start with its checkpoints
unchanged (no history bits and ``RasNop``). ``noncanonical`` is set when the
back end's target bits 63 to 47 are not all equal. A back-end redirect also
raises ``fencei_o`` for ``CauseFenceI``, ``sfence_valid_o`` with the operands
for ``CauseSfenceVma``, and ``priv_valid_o`` when the record carries a new
privilege. ``ev_redirect_o`` counts every redirect taken and ``ev_early_o``
the early ones, of predecode and of the fast path.

The history update has room for two bits. This is enough because a block
ends after its second branch, so at most one conditional slot lies before a
resolving conditional branch. An assertion checks it.

Example
~~~~~~~

Entry 17 holds a block at ``0x4000_0100`` with a conditional branch at parcel
2 predicted not taken and a ``jalr ra`` (``BrIndCall``, 4 bytes) at parcel 6
predicted taken to ``0x4000_2000``. The back end finds that the call went to
``0x4000_3000`` and presents a redirect with ``ptr`` 17, ``offset`` 6,
``CauseMispredict``, ``BrIndCall``, ``taken`` and ``target`` ``0x4000_3000``.
In that cycle:

* ``squash_o`` keeps entries up to 17 with ``all`` set, so the tail becomes 18
  and the steer pointer returns to 18 if it had passed it.
* ``restart_o.pc`` is ``0x4000_3000``. The history gains one 0 bit for the
  branch at parcel 2, the path is updated at ``0x4000_010C``, and the return
  stack pushes ``0x4000_0110``, all on top of entry 17's checkpoints.
* The resolve record (offset 6, ``BrIndCall``, taken, ``0x4000_3000``) is
  written into entry 17.

When entry 17 is later trained, its resolve record makes the return stack's
commit port push ``0x4000_0110``.

Assertions
----------

The queue checks its occupancy, the order of its pointers, that no block is
enqueued while full, that resolve and redirect read pointers name live
entries, that no final record names the block being enqueued, that a squash
keeps every committed entry, that commits move forward and only past steered
blocks, and that the steer and training outputs hold while they wait. It also
checks that a block waiting without its tags is the block the lookup names,
and that ``full_q`` and ``train_op_q`` agree with the pointers and the entry
they stand for.

The head must equal the entry at the steer pointer whenever one is queued,
and its valid bit may change only with its load enable. A block that a path
takes without ``provisional`` must carry the entry's final range. The record
of a head taken in its arrival cycle must reach the paths in the next cycle,
a record for any block already steered must pass in its own cycle, and no
record on the path stream may name the block offered in that cycle. A P2
offer must have room, must be taken by every path it goes to and must come
only while nothing is queued, and a cancelled block must not be a live entry
in the cancel cycle. Recovery checks that one source wins per cycle and that
the resolving offset lies inside the block.
