History and return stack
========================

The direction predictor ``cu_tage`` holds the bimodal base (``cu_bim``) and the
speculative global history with its folded and path forms (``cu_ghist``). The
six tagged TAGE tables are not built yet. Their indices and tags will come from
the folds described here, so adding them adds tables and nothing else. The
return stack ``cu_ras`` is a separate unit driven by the P3 stage, by restarts
and by commit.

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
intact, and restoring ``ptr`` restores the history.

For example, with ``ptr`` = 510 and a block adding ``bits`` = ``2'b10`` with
``count`` = 2, position 510 receives 0, position 511 receives 1, ``ptr`` becomes
0 and ``recent`` shifts left by two with bit 1 = 0 and bit 0 = 1.

Folded histories
~~~~~~~~~~~~~~~~

Table ``t`` uses the newest ``L`` bits (8, 16, 32, 64, 128 and 256) folded into
three registers: the index fold of 10 bits and the tag folds of 11 and 10 bits.
With ``h0`` the newest bit, a fold of width ``W`` equals the XOR of ``hi`` placed
at bit ``i mod W`` for every ``i`` below ``L``. It is kept up to date one bit at
a time: the fold rotates left by one, the new bit is XORed into bit 0, and the
bit that leaves the window (the one at ``ptr - L`` before the shift) is XORed
into bit ``L mod W``. With two new bits the second step reads its leaving bit at
``ptr + 1 - L``.

=====  =====  ==========================  ==========================
Table  L      ``L mod 10`` (idx, tag1)    ``L mod 11`` (tag0)
=====  =====  ==========================  ==========================
0      8      8                           8
1      16     6                           5
2      32     2                           10
3      64     4                           9
4      128    8                           7
5      256    6                           3
=====  =====  ==========================  ==========================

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

==========  ====  =====================================================
Field       Bits  Contents
==========  ====  =====================================================
``ptr``     9     bits since reset, modulo 512
``recent``  16    the newest 16 bits, newest in bit 0
``path``    16    path history
``folds``   186   index fold and two tag folds for each of six tables
==========  ====  =====================================================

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
P2, where it is captured at once. A training write in a later cycle makes the
RAM output unknown, and P2 can stall. The captured word moves to P3 when P2
fires. ``p3_taken_o[i]`` is the upper bit of slot ``i``'s counter. A flush drops
the blocks in P1 and P2. The RAM is not reset because the counters are data.

Training works on a committed FTQ entry. ``chk_change_o`` tells the update
buffer combinationally whether the entry changes any counter, and only such
entries are written. A write takes the RAM port for one cycle, and no
prediction read happens in that cycle. The new word is computed from the
counters read at prediction time (``meta.bim_ctr``), so no read is needed
before the write. A counter is trained when its slot holds a conditional branch
that the block executed, as follows.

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

The return stack has two parts. The committed stack holds 32 return addresses
and is written only by commit. The speculative store holds 32 entries, each
written by one speculative push (at P3 or by a restart) and never changed until
it is freed. Nothing is popped from the store. A pop only moves the speculative
top down.

We number stack positions around the committed stack's 32 entries. The element
at depth ``d`` of a stack with base ``b`` is at position ``b + d`` modulo 32.
A push at depth 32 keeps the depth and moves the base up by one, which drops
the oldest element because its position is reused. The speculative state and
the committed stack follow the same rule, so a position means the same slot in
both.

==================  =====  ===================================================
Register            Bits   Meaning
==================  =====  ===================================================
``alloc_q``         8      store allocations so far (index in bits 4:0)
``free_q``          8      oldest allocation whose push is not committed
``prefreed_q``      6      entries freed ahead of their commit (see below)
``victim_*``        67     the youngest of those entries, and its valid bit
``base_q``          5      base of the speculative stack
``depth_q``         6      speculative depth, 0 to 32
``top_addr_q``      48     address on top of the speculative stack
``commit_base_q``   5      base of the committed stack
``commit_depth_q``  6      committed depth, 0 to 32
==================  =====  ===================================================

Each store entry holds the pushed address, its position and the base after the
push. Entries from ``free_q`` up to ``alloc_q - 1`` are live, and the others
are free and never read. The counts are 8 bits wide so that a pointer that has
fallen behind ``free_q`` can be told from a live one.

Operations
~~~~~~~~~~

A push writes the entry at ``alloc_q`` and advances ``alloc_q``, the depth
(saturating at 32) and the top address. A pop at depth ``d`` above 0 finds the
element at position ``base + d - 1``. That is the youngest live entry written
at this position, if there is one. Otherwise no uncommitted push wrote it and
the committed stack holds it at the same position. The search runs over the
32 flop entries in parallel. At depth 0 a pop does nothing, and the top
address at depth 0 is zero.

Commit applies the committed call or return to the committed stack. A committed
call also advances ``free_q`` by one, since the oldest live entry is always the
one that call allocated.

``full_o`` is high when 32 entries are live. The predictor then holds a pushing
block in P3 until a commit or a restart frees an entry.

Checkpoint and restart
~~~~~~~~~~~~~~~~~~~~~~

The checkpoint ``ras_ckpt_t`` is taken before the P3 block's operation. Its
``top_ptr`` names the youngest allocation (``alloc_q - 1``), not the entry on
top, so a restart knows exactly which entries the squashed blocks allocated.
``depth`` and ``top_addr`` are the speculative depth and top.

A restart sets ``alloc_q`` to ``top_ptr + 1``, which frees every entry
allocated by younger blocks, and takes depth and top address from the
checkpoint. The base comes from the entry that ``top_ptr`` names, or from the
committed stack when that entry is already free, because in that case every
operation between it and the block was a pop and pops do not move the base.
Then ``restart_op_i`` is applied as at P3. A restart in the same cycle as a P3
operation wins, and a commit in that cycle applies as well.

Entries that an older checkpoint can reach are never overwritten, because
allocation only takes free entries and a restart frees only entries younger
than the checkpoint. This is what makes a restart after a deep wrong path
exact. Suppose a block X has its checkpoint taken at depth 6 with allocation 100
youngest and ``free_q`` at 95. A wrong path then pushes until the store is full
(allocations 101 to 126) and on to depth 32, and a further push waits in P3.
A restart to X sets ``alloc_q`` to 101 and the depth to 6. Entries 95 to 100
still hold what they held at the checkpoint, and the committed stack is
unchanged, so every later pop returns the addresses X saw.

The restart cannot wait for a free entry. When it pushes into a full store,
the oldest live entry is freed ahead of its commit and counted in
``prefreed_q``, and the matching committed call then frees nothing. The dropped
entry is copied into a victim register, which a pop reads after the live
entries and before the committed stack, until its call commits or a restart
squashes it. A restart that moves ``alloc_q`` behind ``free_q`` returns the
dropped entries it squashed. Only the youngest dropped entry is kept, so when
two restarts push into a full store before the first dropped call commits, a
pop that reaches the older one reads the committed stack and mispredicts.

Example: forty leaf calls
~~~~~~~~~~~~~~~~~~~~~~~~~

Function ``g`` is entered with return address ``R`` at depth 3, and the call
into ``g`` has committed, so ``R`` sits at position 3 of the committed stack.
``g`` calls a leaf 40 times.

* Each call pushes at P3. The entry taken is the next in allocation order, say
  allocation ``n``, at position 4 and depth 4.
* The leaf's return is predicted from the top address. Its pop looks for the
  youngest live entry at position 3, finds none, and reads ``R`` from the
  committed stack. The depth goes back to 3 with ``R`` on top.
* When the call commits, the committed stack writes the leaf's return address
  at position 4 and ``free_q`` passes allocation ``n``. When the return
  commits, the committed depth goes back to 3.

After 40 calls the store has been allocated 40 times, wrapping its 32 entries,
but every entry written was freed before it was reused, and position 3 of the
committed stack was never written. ``g``'s own return therefore sees ``R`` on
top and is predicted correctly. When some of the leaf calls are still
uncommitted, their entries are live but sit at position 4, so the search at
position 3 still falls through to the committed stack.
