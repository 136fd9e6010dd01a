Direction predictor and history
===============================

The direction predictor ``cu_tage`` is a TAGE predictor. It holds the bimodal
base (``cu_bim``), six tagged tables (``cu_tage_table``) and the speculative
global history with its folded and path forms (``cu_ghist``). Every block
start reads all seven tables when P1 fires. At P2 the tags are compared, the
longest hit gives the prediction and the next longest hit, or the base, is the
alternate. The result is registered and handed to P3 with the metadata that
training needs at commit. The return stack ``cu_ras`` is a separate unit driven
by the P3 stage, by restarts and by commit, and is described with the
next-fetch predictor.

Tagged tables
-------------

Each table has 1,024 entries and uses a geometric history length.

=====  =======  ==============  =====================================
Table  History  Provider value  Storage
=====  =======  ==============  =====================================
T0     8        1               RAM 1,024 x 17, valid and useful flops
T1     16       2               same
T2     32       3               same
T3     64       4               same
T4     128      5               same
T5     256      6               same
=====  =======  ==============  =====================================

The tag and counters of an entry sit in one ``cu_ram_1p`` per table, which the
synthesis flow builds from six ``fakeram_512x8`` macros. The valid bit and the
useful counter are flops (3,072 bits per table), so reset empties the tables,
aging reaches every entry in one cycle and the P1 read of the allocation state
needs no RAM port. The RAMs are not reset, and their write ports are not
gated by reset, because the update buffer that drives them is reset and
writes nothing while reset is held.

==========  ====  =====  =========================================================
Field       Bits  Where  Meaning
==========  ====  =====  =========================================================
``tag``     11    RAM    partial tag of the block start and history
``ctr[0]``  3     RAM    direction counter of slot 0, taken when 4 or more
``ctr[1]``  3     RAM    direction counter of slot 1
valid       1     flops  entry was allocated since reset
useful      2     flops  usefulness, 0 to 3
==========  ====  =====  =========================================================

A state change (a valid bit set, a useful counter written or decremented, or
aging) is registered at the table's port and reaches the flops one cycle
later. The change comes late in its cycle from the update buffer, and its
index selects one of 1,024 entries, so the decode and its fanout start from
that register instead. A P1 read in the cycle between takes the entry through
a bypass that applies the registered change, so every read returns what it
would have returned had the change landed at once. For example, a record that
allocates entry 0x13f of T2 in cycle ``t`` leaves the flops unchanged until the
end of ``t + 1``, and a P1 read of that entry in ``t + 1`` still sees it valid
with useful 0. The RAM write of the record is not delayed.

==================  ====  ====================================================
Register            Bits  Meaning
==================  ====  ====================================================
``pend_op_q``       2     registered state operation (keep, write, decrement)
``pend_idx_q``      10    its entry
``pend_useful_q``   2     useful value of a write
``pend_age_q``      1     aging of every entry in the same cycle
==================  ====  ====================================================

Index and tag
~~~~~~~~~~~~~

Table ``t`` is indexed and tagged with the block start ``pc`` and the
checkpoint ``h`` of the history before the block::

   index(t) = pc[10:1] ^ pc[20:11] ^ h.folds[t].idx ^ rotl(h.path[9:0], t)
   tag(t)   = pc[11:1] ^ h.folds[t].tag0 ^ {1'b0, h.folds[t].tag1, 1'b0}

``rotl(x, t)`` rotates the 10-bit value left by ``t`` places, so table 0 uses
the path bits as they are. The folds are those of the history section below.
A committed block carries its checkpoint, so training recomputes the same
index and tag from the FTQ entry and needs no stored index.

Two branch slots
~~~~~~~~~~~~~~~~

A block's two conditional slots share one entry per table: one tag for the
block, one counter per slot, and one valid bit and useful counter. Slot 1 runs
only when slot 0 falls through, so its real history is always the block's
history plus a 0, and indexing both slots by the block's history loses
nothing. Provider and alternate are chosen per block, and each slot then takes
its own counter in those entries. When one slot's misprediction allocates an
entry, the other slot's counter starts weak in the direction it was predicted,
so it keeps following its alternate through the use-alternate policy until its
own training moves it.

Prediction
----------

The RAMs are read in the cycle P1 fires and return at P2, where the output is
used at once and also captured, because P2 may wait over a training write that
leaves the RAM output unknown. The valid bits and useful counters are read from
the flops at P1 and registered. These registers (a table's ``p2_valid_o`` and
``p2_useful_o``) are control state and reset to zero, so a table shows an
invalid entry with a useful counter of 0 from reset until its first read, and
a read keeps them until the next one. The tags for P2 are computed at P1 and
registered. At P2:

#. A table hits when its entry is valid and its tag equals the block's tag.
#. The provider is the hitting table with the longest history, and the
   alternate is the next longest hit. Without a hit the bimodal base provides,
   and without a second hit the base is the alternate.
#. For each slot, the provider's counter is *new* when it is weak (3 or 4) and
   the entry's useful counter is 0. A new provider gives way to the alternate
   while the use-alternate counter is 8 or more. Otherwise the provider's
   upper counter bit is the prediction.

The use-alternate counter is one 4-bit saturating counter for the whole
predictor, reset to 8. The prediction (``p3_taken_o``), the base counters
(``p3_ctr_o``) and the metadata (``p3_meta_o``) are registered when P2 fires
and stay until the next block fires from P2. ``cu_pred`` writes them into the
FTQ final record as ``meta.cond_pred``, ``meta.bim_ctr`` and ``meta.tage``.

=====================  ====  =========================================================
``tage_meta_t`` field  Bits  Value at prediction
=====================  ====  =========================================================
``provider``           3     0 for the base, ``t + 1`` for table ``t``
``provider_ctr``       6     the provider's counters for both slots, 0 for the base
``provider_useful``    2     the provider's useful counter, 0 for the base
``alt_taken``          2     the alternate's direction for each slot
``free``               6     per table, the indexed entry was invalid or had useful 0
=====================  ====  =========================================================

Training
--------

Training works on a committed FTQ entry, the same way for the check and the
write. The new words are computed from the counters the block read at
prediction, brought up to date from the recent records (below), so no RAM read
is needed before a write. The check runs on the record in the update
buffer's first training stage (``chk_i``), and its result is registered when
the record moves into the second stage (``chk_load_i``). In that stage
``chk_change_o`` tells the update buffer whether the entry changes anything,
and only such entries are buffered. ``chk_meta_o`` is the entry's metadata
with the updated counters. The buffer stores it in place of the entry's own,
so the write computes exactly what the check did. A granted record takes the
port of each RAM it changes for one cycle. Only the use-alternate counter and
the decrement after a failed allocation start from the current flop values.
The use-alternate moves of the record are therefore registered with the
answer, and ``chk_change_o`` compares the counter they give with the current
one in the cycle the record leaves. Both outputs come from registers through
that 4-bit compare.

=====================  ====  ====================================================
Register               Bits  Meaning
=====================  ====  ====================================================
``held_valid_q``       1     the second stage holds a checked record
``held_change_q``      1     the record changes a RAM word, a useful counter or
                             attempts an allocation
``held_alt_move_q``    2     per slot, the record moves the use-alternate counter
``held_alt_up_q``      2     per slot, the direction of that move
``held_meta_q``        32    ``chk_meta_o``
``held_recent_q``      80    the ring entry the record leaves if it is pushed
=====================  ====  ====================================================

A slot is *trained* when it holds a conditional branch that the block executed,
and its direction is the resolved one at the resolve record's offset and the
predicted one elsewhere (see the table of the bimodal base below). A trained
slot is *mispredicted* when its direction differs from ``meta.cond_pred``. At
most one slot of a block is mispredicted, because the resolve record ends the
block there. A committed block is trained as follows:

======================================================  ==============================================
Condition                                               Update
======================================================  ==============================================
provider is the base                                    bimodal counter of each trained slot moves
                                                        towards its direction
provider is a table                                     provider counter of each trained slot moves
                                                        towards its direction (saturating at 0 and 7)
provider and alternate differ on a trained slot         provider useful counter: minus 1 if the
                                                        provider was wrong on such a slot, else plus 1
                                                        (saturating at 0 and 3)
provider new and differing from the alternate on a      use-alternate counter plus 1 if the alternate
trained slot                                            was right, minus 1 if not, for each such slot
                                                        in slot order (saturating at 0 and 15)
a slot mispredicted, the provider (or the base) wrong   allocation attempt
on it, and the provider below T5
======================================================  ==============================================

An allocation attempt takes the shortest table ``t`` at or above the provider
value (so above the provider table) whose ``free`` bit is set. It writes the
entry at ``index(t)`` with ``tag(t)``, sets its valid bit and clears its
useful counter. The mispredicted slot's counter becomes weak towards its
direction (4 for taken, 3 for not taken), and the other slot's counter weak
towards its direction if it was trained and towards its prediction if not. When
no table is free, the useful counter of the indexed entry in every table above
the provider is decremented from its current value instead.

The provider entry is written back to the RAM only when a counter changed, with
the recomputed tag. That tag equals the stored one because the entry hit,
unless another block has allocated the entry since the read, in which case the
write is dropped (see "Entries taken since the read" below). The useful counter
is written only when it changed, and the bimodal word likewise.
A record whose only change is a useful counter or the use-alternate counter
still takes a write cycle in the buffer, but no RAM port.

Recent records
~~~~~~~~~~~~~~

Between prediction and commit a loop has many copies of one block in flight.
In ``uc_k_fp`` (two blocks an iteration, commit about 30 cycles behind
prediction) some twenty copies of the branch block read a counter before the
first of them is trained. Trained from their own reads, all twenty would make
the same step and write the same value, and each write would take a
prediction cycle.

``cu_tage`` therefore keeps one ring entry for each of the last eight records
that entered the update buffer with a change (``chk_push_i`` with
``chk_change_o``). The entry holds what the record leaves in the arrays.

===================  ==========================================================
Field                Value
===================  ==========================================================
``bim_valid``        the record had no tagged provider, so it trains the base
``bim_idx``          bimodal index, block start bits 11 to 1
``bim_ctr``          the bimodal word after the record
``provider``         provider value of the record, 0 for the base
``dropped``          the record's provider and useful writes were dropped
``idx``, ``tag``     index and tag of the provider entry
``ctr``              the provider's counters after the record
``useful``           the provider's useful counter after the record
``alloc``            the record allocates an entry
``alloc_table``      table of the allocated entry
``alloc_idx``        index of the allocated entry
``alloc_entry``      tag and counters written by the allocation
===================  ==========================================================

A checked entry takes its bimodal word from the youngest ring entry with
``bim_valid`` and the same index. Its provider entry is looked up in the
youngest ring entry that wrote the same table and index, either as a provider
with ``dropped`` clear or as an allocation, and the next section says how that
entry's tag decides. The ring is as deep as the update buffer, so every record
still waiting for its write is in it. The record leaving the second stage in
the check's cycle reaches the ring only at the clock edge. It takes part in
the check as the youngest entry (``held_recent_q``), and the ring entry that
its push will overwrite is left out, so the check sees exactly the ring of
the next cycle. The buffer writes its records in the order they entered the
ring, so a second pointer follows the writes and always names the ring entry
of the record being written. Valid bits and both pointers are reset, the
contents are not.

For example, ten copies of a taken branch whose provider counter read 4 at
prediction reach training back to back. The first is trained from 4 and
leaves 5, the second from 5 and leaves 6, the third from 6 and leaves 7, and
the remaining seven find 7 and change nothing. Training at commit with a read
of the table would do the same.

A word or entry whose last write has left the ring (eight younger records
with a change were taken since) is trained from the block's own read again.
If that read came before the write landed, the record repeats or undoes a
step. This costs a write cycle or a counter step, not correctness.

Entries taken since the read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A block reads its provider entry at prediction and writes it after commit. In
between, a block that committed before it can allocate the same entry for
another tag. A provider write built from the old read would then put the old
tag back with updated counters and undo the allocation. The same holds for
the useful counter, which would be written into the new owner's entry.

The youngest ring entry that wrote the block's provider entry decides, because
every later write to that entry passes through the buffer after it and would
be younger in the ring. We compare its tag with the block's tag:

* With the same tag, the block is trained from the counters and useful
  counter that the ring entry left, which are 0 for the useful counter after
  an allocation. This is the merge used for the loop copies above.
* With another tag, the entry was taken after the block read it, and the
  block's provider counter write and useful write are dropped. Its other
  effects stay, namely the base word, the use-alternate counter and an
  allocation attempt in the tables above the provider.
* Without such a ring entry, the block is trained from its own read.

A record whose only change was dropped is not buffered. A dropped record that
is buffered for another change sets ``dropped`` in its ring entry, so it never
counts as a write of the entry, and the write takes the drop from that ring
entry. Only the block's provider entry is compared. An allocation of the same
index in another table, or of another index in the provider's table, leaves
the block's write alone, and both writes apply.

For example, block A (tag 0x1c0) hits entry 0x13f of T2 at prediction with
counter 4 and useful 0. Block B committed before A, mispredicted, and
allocates T2 entry 0x13f for tag 0x2a5 after A's read. B's record enters the
buffer first. When A is checked, the youngest ring entry that wrote T2 entry
0x13f is B's allocation, and its tag is not A's. A's counter write (5) and its
useful write are dropped, and the entry keeps B's tag, counters and useful 0.
Had B been another copy of A's block, A would have been trained from B's new
counters instead.

An allocation whose ring entry has left the ring before the block is checked
(eight younger records with a change were taken since) is not seen, and the
block's write still puts the old tag back. A block can be checked well over
eight records after its read, because up to 48 blocks sit in the FTQ between
prediction and commit, so this remains possible and costs one allocation.

Aging
~~~~~

Every allocation attempt counts in a 13-bit counter, and the attempt that wraps
it (every 8,192 attempts) halves the useful counter of every entry of every
table, through the same registered state change as the record's own writes.
An entry that the same record writes takes the written value, and a
decremented one is decremented from its value before halving.
Because attempts come only from mispredictions, a program that predicts
correctly never ages its entries.

Steady loops
~~~~~~~~~~~~

After warm-up a loop whose outcomes repeat exactly causes no training write.
Its provider counters saturate in the direction they predict, its useful
counters stop changing once provider and alternate agree or the counter has
reached 3, nothing mispredicts, so nothing is allocated and nothing ages, and
a new provider is never met once its counter has left the weak values. The
copies still in flight read their counters before they saturated, but they
are checked against the recent records and change nothing. The micro-op
cache delivery figure therefore does not lose cycles to training.

The history indices of the longer tables keep moving until the history holds
256 bits of the loop, which takes 256 iterations in ``uc_k_fp``. This does not
disturb the steady state. Entries are only allocated on a misprediction, and
those allocated during warm-up were indexed and tagged with other histories,
so short of a chance match of index and tag the moving indices find none of
them and the provider stays the same table.

Prediction bandwidth under training
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A granted record holds P1 for its cycle. The update buffer takes such a
cycle only in the two cases given in the next-fetch predictor document,
section "Write arbitration". We measured the cost on
``branchy.S``, in which three branches of each loop iteration follow an LFSR,
with the test ``perf_train`` (``make test``). A monitor bound into ``cu_pred``
counts the cycles in which P1 holds a block and nothing but the buffer could
stop it, and of those the cycles a training write took.

=============================================  ========================
Figure (``perf_train``, seed 41)               Value
=============================================  ========================
instructions, cycles                           4,366 in 3,724
back-end mispredictions                        243 (56 MPKI)
committed blocks                               749
records written (with a direction change)      503 (490)
cycles with P1 free to move                    2,929
of which taken by a training write             4 (0.14%)
blocks predicted per free cycle                0.999
=============================================  ========================

Most records are written in the cycles after a misprediction, when the front
end waits for the restart anyway, so even a kernel that changes the tables on
67% of its blocks loses almost no prediction cycles.

Timing
~~~~~~

At P1 the index is three XORs of registered values, the block start, the
folds and the path, so the RAM address is early. At P2 the registered RAM
output (about 220 ps after the clock) goes through an 11-bit compare, a
six-way priority select, a counter multiplexer and the use-alternate choice
into the P3 registers. The checkpoint's folds are restored on a restart with
only the source multiplexer and at most two fold steps whose leaving bits come
from the checkpoint itself (see the history section). The training check
starts from the update buffer's first training stage, a register in
``cu_pred``, and compares the bimodal index and the provider's table, index
and tag with the provider and allocation fields of the eight ring entries and
the leaving record at once. The order of these nine entries by age depends
only on the tail pointer, so the mask that keeps the youngest match is ready
before the compares settle, and the pick is a flat AND-OR in front of the
counter step. The check ends in the answer registers. ``chk_change_o`` leaves
them through the use-alternate compare and an OR, so the update buffer's push
decision and the ring's push start early in their cycle. The training
handshake with the FTQ does not wait for either (see the next-fetch predictor
document, section "Training stages"). The write record comes from the update
buffer's head register, and its drop bit comes from the ring entry named by
the write pointer, a register select that is ready before the write's own
counter step. The grant that validates the write is late, because it depends
on whether P1 moves, so in its cycle it only reaches the RAM ports and each
table's state register. The ring holds 656 flops (eight entries of 80 bits,
their valid bits and two 4-bit pointers whose upper bits only the assertions
read), and the answer registers 118. We register the answer because a check
from ``chk_i`` straight to ``chk_change_o`` would run through the whole unit,
where the port delays leave only about 1,062 ps of the cycle. The unit's
timing alone with its port delays is given in :doc:`synthesis`, "Results".

Direction-accuracy bounds
-------------------------

Verification checks the tagged tables with three kinds of kernel on which the
bimodal base alone cannot reach the bound. The bound is in mispredictions per
thousand committed instructions (MPKI), counted by the back-end model after a
warm-up of at least 4,000 instructions, over at least 15,000 instructions, with
no injected redirects, invalidations or resets. The figures come from counting
mispredictions per iteration in each kernel, not from measurements.

Note that the base is indexed by block start and slot, so a branch whose block
starts at an address that depends on an earlier branch is already told apart
by the base. Each kernel must therefore place the branch under test in a block
whose start does not depend on the branches it correlates with, for example
behind an unconditional ``j`` that every path passes through, or in a loop
whose iterations all start at the same address.

Correlated branch
~~~~~~~~~~~~~~~~~

Each iteration steps a 16-bit LFSR (as in ``branchy.S``) and branches with
``X`` on one of its bits over one instruction. Every path then passes through
an unconditional ``j`` over at least one instruction, after which one or more
branches ``Y`` test the same bit again, either way round. (The back-end model
tells a taken jump by its target, so a ``j`` to the next instruction would be
counted as mispredicted.) ``X`` is random, so every predictor mispredicts
it half the time. The base holds one counter per ``Y`` and mispredicts each one
half the time too. TAGE finds ``X``'s direction among the newest history bits of
each ``Y``'s block and, after warm-up, mispredicts only ``X``. With ``I``
instructions per iteration and one ``Y``:

* base: 0.5 + 0.5 mispredictions per iteration, ``1000 / I`` MPKI
* TAGE expected: 0.5 per iteration, ``500 / I`` MPKI
* bound: at most 0.6 per iteration, ``600 / I`` MPKI (37.5 MPKI for ``I`` = 16)

Each further ``Y`` adds 0.5 per iteration to the base and nothing to TAGE, so
the bound stays at 0.6 per iteration.

Loop exit
~~~~~~~~~

An inner loop of at most 8 instructions runs ``N`` times, with ``N`` from 20
to 30, inside an outer loop of a few instructions and one conditional branch.
The base predicts the inner branch taken and mispredicts every exit, once per
outer iteration. At the exit the newest ``N`` history bits are ones and the
previous exit's 0 lies within 32 bits, so table T2 tells the exit apart from
every other trip. For example, with 3 instructions in the inner loop, ``N`` =
24 and 3 in the outer loop (75 instructions an outer iteration), the base
gives about 13 MPKI.

* base: one misprediction per outer iteration, at least 4 MPKI for the largest
  loop allowed (30 trips of 8 instructions)
* TAGE expected: near 0
* bound: at most 1 MPKI

Long history
~~~~~~~~~~~~

A loop of about 5 instructions adds two history bits an iteration (a branch
``A`` and the loop branch) and ``A`` is not taken once every 40 iterations.
Between two turns of ``A`` the history holds 78 ones, so only a history of
at least 80 bits (tables T4 and T5) tells the turn from the other iterations.
The path history cannot help, because the same taken branches repeat every
iteration.

* base: one misprediction per 40 iterations, about 5 MPKI with 201
  instructions per turn
* TAGE expected: near 0
* bound: at most 1 MPKI

=====================  ======================  ===============  ===============
Kernel                 Bound (TAGE must meet)  TAGE expected    Base expected
=====================  ======================  ===============  ===============
correlated branch      ``600 / I`` MPKI        ``500 / I``      ``1000 / I``
loop exit, 20 to 30    at most 1 MPKI          near 0           at least 4
long history, 80 bits  at most 1 MPKI          near 0           about 5
=====================  ======================  ===============  ===============

Global history
--------------

The history holds one bit per conditional branch slot that a block executes, up
to and including its taken branch: 1 for the taken slot and 0 for the others. A
block therefore adds 0, 1 or 2 bits (``hist_upd_t.count``), ``bits[0]`` first.

The last 512 bits are kept in a circular buffer of flops. ``ptr`` is the number
of bits since reset modulo 512 and is also the buffer position of the next bit,
so the newest bit sits at ``ptr - 1``. Nothing is ever copied out of the buffer
for a checkpoint. A block that follows a wrong path writes at positions from
``ptr`` upwards, and the FTQ bounds that path to 96 bits. The 256 bits behind
any live checkpoint's ``ptr``, which are all that the folds read, are therefore
intact, and restoring ``ptr`` restores the history. The buffer write of a
cycle's new bits is registered and lands one cycle later, which is safe because
every buffer read lies at least seven bits behind ``ptr`` and the bits still
waiting are the newest two.

For example, with ``ptr`` = 510 and a block adding ``bits`` = ``2'b10`` with
``count`` = 2, position 510 receives 0, position 511 receives 1, ``ptr`` becomes
0 and ``recent`` shifts left by two with bit 1 = 0 and bit 0 = 1.

Folded histories
~~~~~~~~~~~~~~~~

Table ``t`` uses the newest ``L`` bits (8, 16, 32, 64, 128 and 256) folded into
three registers: the index fold of 10 bits (``idx``) and the tag folds of 11
and 9 bits (``tag0`` and ``tag1``). With ``h0`` the newest bit, a fold of width
``W`` equals the XOR of ``hi`` placed at bit ``i mod W`` for every ``i`` below
``L``. It is kept up to date one bit at a time: the fold rotates left by one,
the new bit is XORed into bit 0, and the bit that leaves the window (the one at
``ptr - L`` before the shift) is XORed into bit ``L mod W``. With two new bits
the second step takes its leaving bit from ``ptr + 1 - L``.

The two leaving bits of each table travel in the checkpoint (``leaving``), so
an update never reads the buffer behind a late count. The current state's
leaving bits are read from the buffer at the registered ``ptr`` and put into
``ckpt_o``, and a restart or repair uses the ones in its checkpoint. The path
from a restart record into the folds is then the source multiplexer, at most
two XOR steps per fold bit and the multiplexer on ``count``.

=====  =====  ======================  =======================  ======================
Table  L      ``L mod 10`` (``idx``)  ``L mod 11`` (``tag0``)  ``L mod 9`` (``tag1``)
=====  =====  ======================  =======================  ======================
0      8      8                       8                        8
1      16     6                       5                        7
2      32     2                       10                       5
3      64     4                       9                        1
4      128    8                       7                        2
5      256    6                       3                        4
=====  =====  ======================  =======================  ======================

The three widths must differ. Two folds of one width over the same bits are
equal, so a tag fold as wide as the index fold would tell apart only the
histories that the index already tells apart. Loops show why this matters,
because their history is periodic. For example, in a loop exit kernel with 29
trips the history repeats every 30 bits, a multiple of 10, and the whole
periods in a window cancel in pairs in the index fold. The exit and the 18th
trip of the inner block then have the same index fold in T3, T4 and T5, and the
same 11-bit fold as well, because the exit comes exactly 11 history bits after
that trip. Only the 9-bit fold differs, and it gives the exit a tag of its own.
``cu_ghist`` refuses to elaborate when the index width, which follows from
``CU_TAGE_ROWS``, equals the width of a tag fold, as it would for 512 or 2,048
rows. The reduced build has 256 rows and an index fold of 8 bits.

The buffer and all folds are reset to zero, which is consistent: an empty
history folds to zero and the bits leaving the window are zero too.

Path history
~~~~~~~~~~~~

A block that ends in a taken control transfer at address ``pc`` updates the
16-bit path history as ``path = {path[14:0], 1'b0} ^ pc[16:1]``. Other blocks
leave it alone.

Checkpoint
~~~~~~~~~~

``ckpt_o`` is the state before the block in P1. The predictor stores it with
the block in the FTQ, and recovery hands it back on a restart.

============  ====  =====================================================
Field         Bits  Contents
============  ====  =====================================================
``ptr``       9     bits since reset, modulo 512
``recent``    16    the newest 16 bits, newest in bit 0
``path``      16    path history
``folds``     180   index fold and two tag folds for each of six tables
``leaving``   12    per table, the bits at ``ptr - L`` (bit 0) and
                    ``ptr + 1 - L`` (bit 1)
============  ====  =====================================================

Updates and restart rule
~~~~~~~~~~~~~~~~~~~~~~~~

Exactly one update applies in a cycle, in this order of priority:

1. Restart (``restart_valid_i``). The state becomes the restart checkpoint, and
   then ``restart_upd_i`` is applied. Recovery forms that update from the
   resolved part of the named block: a 0 for each conditional slot before the
   resolving instruction and its direction when it is a conditional branch.
2. Repair at a P3 override (``repair_valid_i``). The state becomes
   ``repair_ckpt_i`` (the P3 block's checkpoint), and then its final bits
   ``repair_upd_i`` are applied.
3. Speculative update (``spec_valid_i``). The P1 block's bits, from the
   micro-BTB's guess, are applied to the current state as P1 fires.

In each case the update is applied to the chosen base in the same cycle, so the
block that follows sees the new state in P1 the next cycle.

Bimodal base
------------

The bimodal table has 2,048 words of two 2-bit counters, one for each branch
slot of a block, in one ``cu_ram_1p`` of 2,048 x 4 bits. It is indexed by bits
11:1 of the block start. The read is issued in the cycle P1 fires and returns in
P2, where it is captured at once, as for the tagged tables. The upper bit of
slot ``i``'s counter is the base prediction and the base alternate. The RAM is
not reset because the counters are data.

The base is trained only by blocks that no tagged entry predicted
(``meta.tage.provider`` 0), and written only when a counter changes. The new
word is computed from the counters read at prediction time (``meta.bim_ctr``).
A slot is trained when it holds a conditional branch that the block executed,
as follows, and the same rule decides which slots train the tagged tables.

==============================================  ====================================
Case                                            Update
==============================================  ====================================
resolve record at the slot's offset, BrCond     towards the resolved direction
resolve record at the slot's offset, other      none (a trap or no branch there)
resolve record at a smaller offset              none (slot not executed)
slot after the predicted-taken slot             none (slot not executed)
slot marked in ``resolve.false_slot``           none
otherwise                                       towards the predicted direction
==============================================  ====================================

Counters saturate at 0 and 3.

Return stack
------------

The return stack and its exact repair from checkpoints are described in
:doc:`pred`, section "Return stack".
