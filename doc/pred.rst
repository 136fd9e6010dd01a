Next-fetch predictor
====================

The predictor (``cu_pred``) names one fetch block a cycle. A fast guess from
the micro-BTB keeps the pipeline running without bubbles, and two cycles later
the main BTB, the direction predictor, the indirect target table (``cu_ind``)
and the return stack (``cu_ras``) give the final prediction. When the two
disagree we override: the FTQ entry is corrected, the two younger blocks are
dropped and fetch restarts at the final target. Training runs off committed
blocks and shares the array ports with prediction.

Pipeline
--------

Each stage holds one block and none of them loops on itself, so a block spends
exactly one cycle in a stage unless the stage ahead is full.

=====  ======================================================================
Stage  Work
=====  ======================================================================
P0     Next-PC mux, in priority order: recovery restart, override target,
       reset PC (first cycle after reset), micro-BTB successor. It is not a
       register stage, since it loads P1 in the cycle it decides.
P1     Micro-BTB lookup on the block start. A hit gives the length, slots,
       taken slot and successor, a miss gives 16 parcels falling through.
       The BTB and indirect table RAMs, the direction predictor and the ITLB
       are read, and the history is advanced with the guess
       (``tage_spec_o``).
P2     BTB and indirect table tags are compared, the translation arrives,
       and the block is enqueued with the guess, its translation and the
       history checkpoint taken at P1.
P3     Final prediction, FTQ final record, trace, return-stack push or pop,
       micro-BTB training and, when needed, the override.
=====  ======================================================================

P1 moves on when P2 is free or leaving, no override or restart is raised and
no training write holds the arrays. P2 leaves when the ITLB has answered and
the FTQ has room. P3 takes one cycle unless the return stack holds it
(``ras_hold_i``, see below) or the block pushes onto a full speculative store
(``ras_full_i``). P2 does not wait for that final decision. It is held while
the return stack holds P3, or while the store is full and the P3 block has a
call slot (``p3_may_push_q``, registered when the block enters P3), whether
or not the call turns out taken. The return stack's part of the enqueue valid
thus comes straight from flops. The cost is one bubble for a block behind a
call that is not taken while the store is full. A restart from recovery loads
P0 in its own cycle and empties P1 to P3, so the new block is in P1 one cycle
later and is enqueued the cycle after. The block dropped from P3 gets no final
record and no trace, because it is younger than the entry the restart names
and the FTQ squashes it in the same cycle.

The enqueue valid (``ftq_enq_valid_o``) waits for the restart and P3's
override, which come late. The FTQ offers the P2 block to the paths before
those are known, on ``p2_offer_valid_o``. It is P2's valid register with the
ITLB's answer and the return stack's registered stall, and it is high
whenever the enqueue valid is. A block offered but not enqueued is cancelled
by the FTQ in the next cycle (see :doc:`ftq`, Offer cancel).

P3 also exports the end choice of its block from its registers
(``p3_choice_valid_o``, ``p3_choice_o``). It holds P3's FTQ pointer, the
slot views of P3's BTB entry and its ``fall_len``, which is 16 parcels on a
BTB miss. The micro-op cache forms from it every end that the final
prediction can choose.

The ITLB is asked once per block, when it leaves P1. P2 holds the block until
the response and keeps the translation in flops if the FTQ is full. If P2 is
dropped while the ITLB has not answered, ``itlb_flush_o`` cancels the request.
The request is flagged as crossing when the start's page offset plus 34 bytes
lies past the page.

The BTB RAM answers one cycle after the P1 read. We register the compare
result in that cycle because P2 may wait, and a training write in a waiting
cycle leaves the RAM output unknown.

Final prediction
----------------

On a BTB hit the slots are walked in offset order and the first taken one ends
the block.

============  ====================  =========================================
Slot type     Taken when            Target
============  ====================  =========================================
BrCond        direction says so     BTB target
BrJump,       always                BTB target
BrCall
BrInd,        always                indirect table target on a hit, else BTB
BrIndCall                           target
BrRet         always                ``ras_top_addr_i``
============  ====================  =========================================

A slot whose target the BTB could not store (carry code 3) never counts as
taken, except an indirect slot that hits in the indirect table. A taken slot sets the length to its offset plus its size in parcels,
capped at 16, and drops any later slot. Without a taken slot the block runs to
the recorded fallthrough. On a miss it is 16 parcels with no slots. A call
pushes the address after it, and a return pops.

The override is raised when the final block differs from the guess in length,
slots, taken flag, taken slot or successor. Only the directions and the return
stack's top arrive at P3, so P2 already compares the guess with the block that
each outcome would give (slot 0 taken, slot 1 taken, none taken) and registers
the three results. P3 picks one of them with the directions. When the taken
slot is a return, the guessed successor must also equal the return stack's
top, and that compare is registered too (see "Return target compare" below).
P3 forms the override and the return-stack operation from its flops for each
of the four pairs of directions, and the directions from TAGE pick one of
them in the last mux. The override and the enqueue valid therefore never
wait for an address compare. The block's start never changes.
Its final record carries ``override`` and is written into the entry it
already holds, the blocks in P1 and P2 are dropped (the P2 block is not
enqueued in that cycle), the history is repaired to the block's checkpoint
plus its final bits, and P0 restarts at the final target. The micro-BTB then
learns the final block, or forgets it when the final block has no slots.
Because every write of the micro-BTB comes with an override, and the override
flushes the lookups behind it, no start is ever held twice.

For example, a loop block at ``0x1000`` that ends in a taken ``jal`` at
parcel 3 back to ``0x1000`` is first guessed as 16 parcels falling through to
``0x1020``. Once the BTB knows the jump, P3 finds length 5 and target
``0x1000``, overrides, and writes the micro-BTB. From then on the block
follows itself every cycle.

BTB entry
---------

The BTB has 1,024 sets of four ways, one ``cu_ram_1p`` per way. The set is
PC bits 10 to 1 and the tag is bits 47 to 11. Valid bits are held in flops so
that reset empties the BTB at once.

=================  =====  ==================================================
Field              Bits   Meaning
=================  =====  ==================================================
tag                37     start bits 47 to 11
fall_len           5      length when nothing is taken, 1 to 16 parcels
slot valid         1      per slot, two slots in offset order
slot offset        4      parcel offset of the branch
slot type          3      ``br_type_e``
slot rvc           1      16-bit instruction
slot target_low    20     target bits 20 to 1
slot carry         2      target bits 47 to 21: 0 same as the start, 1 plus
                          one, 2 minus one, 3 not stored
=================  =====  ==================================================

Any conditional branch or ``jal`` target fits. An indirect target outside the
range is stored as carry 3 and predicts fallthrough. Returns ignore the
target.

Indirect target table
---------------------

Indirect jumps and calls that are not returns (``BrInd`` and ``BrIndCall``
slots) often change target with the path that led to them, which a BTB that
remembers the last target cannot follow. The indirect table keys a target on
the block start and the 16-bit path history before the block. It has 512
entries in 128 sets of four ways, one ``cu_ram_1p`` of 128 x 58 bits per way
(a PDK macro in synthesis). Valid bits and the confidence counters are flops,
so reset empties the table at once and training changes a counter without a
RAM write.

=============  =====  ===================================================
Field          Bits   Meaning
=============  =====  ===================================================
tag            10     ``start[17:8] ^ path[15:6]`` (RAM)
fall           1      the jump went to the instruction after it (RAM)
target         47     target bits 47 to 1 (RAM)
valid          1      entry written since reset (flop)
confidence     2      saturating counter, 0 to 3 (flop)
=============  =====  ===================================================

The set is ``start[7:1] ^ path[6:0] ^ path[13:7]``. The tag carries the upper
ten path bits, so for one block start two different paths never share both
set and tag. ``path`` is the history checkpoint of the block
(``hist_ckpt_t.path``), the same value at P1, in the FTQ entry and at
training.

The RAMs are read in the cycle P1 asks for the BTB and compared in P2, where
the result is held in flops while P2 waits. On a hit, every indirect slot of
the BTB entry takes the table's target, and at P3 the block ends at the first
taken slot as usual. An entry with ``fall`` set makes its slot fall through
instead, because the back end reports a jump to the next instruction as not
taken. The lowest matching way wins. A lookup that finds the same tag in two
ways clears the higher one, which can only come from two records trained
before either write landed. The P3 record carries ``meta.ind``: ``hit`` when
the table supplied the target of an indirect slot of the block, and the way.

With ``INDIRECT_EN`` = 0 (build ``no_indirect``) the table is not built,
``meta.ind`` is zero and indirect slots use the BTB target.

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
``base_q``          5      base of the speculative stack
``depth_q``         6      speculative depth, 0 to 32
``top_addr_q``      48     address on top of the speculative stack
``commit_base_q``   5      base of the committed stack
``commit_depth_q``  6      committed depth, 0 to 32
``full_q``          1      32 entries are live
``differs_new_q``,  2      the top differs from the guessed successor of the
``differs_held_q``         block that entered P3 at the last edge, or of the
                           block that stayed there
``commit_*_q``      51     registered commit record (valid, operation, return
                           address)
``restart_*_q``     113    registered restart record and its valid bit
==================  =====  ===================================================

Each store entry holds the pushed address, its position and the base after the
push. Entries from ``free_q`` up to ``alloc_q - 1`` are live, and the others
are free and never read. The counts are 8 bits wide so that a pointer that has
fallen behind ``free_q`` can be told from a live one.

A push writes the entry at ``alloc_q`` and advances ``alloc_q``, the depth
(saturating at 32) and the top address. A pop at depth ``d`` above 0 finds the
element at position ``base + d - 1``. That is the youngest live entry written
at this position, if there is one. Otherwise no uncommitted push wrote it and
the committed stack holds it at the same position. The search runs over the
32 flop entries in parallel. At depth 0 a pop does nothing, and the top
address at depth 0 is zero.

Commit applies the committed call or return to the committed stack. A committed
call also advances ``free_q`` by one, since the oldest live entry is always the
one that call allocated. The commit record is registered on arrival and applied
in the next cycle, because the FTQ forms the return address late in its
cycle from the entry read and a 48-bit add (the valid and the operation leave
the FTQ from a flop through the training handshake). A call whose record
arrives in cycle ``C`` therefore still counts as live in ``C + 1``, and its
entry is free from ``C + 2``. ``full_o`` is high when 32 entries are live, and the predictor
then holds a pushing block in P3. It comes straight from a flop (``full_q``),
which is loaded from the next values of ``alloc_q`` and ``free_q``, because
the predictor's P2 enqueue waits on it.

The delay changes nothing that P3 or a restart can see, so the repair below
stays exact:

* While a committed call waits in the register, its entry is still the oldest
  live one, at the position where the committed stack will write the same
  address. A pop at that position finds the address in the store until the
  clock edge that applies the commit, and in the committed stack after it.
  Both change at that one edge.
* A committed return changes only the committed depth, which no lookup or
  restart reads.
* A restart takes the committed base only when the entry its checkpoint names
  is already free. A waiting call is older than the restarted block, so its
  entry is still live and at or below the named one, which is then live too.
  The committed base is therefore never read while a call waits.

So a restart in the cycle of a commit record or in the cycle after it, and a
pop below the uncommitted pushes in either cycle, see the same stack as if
the commit had been applied at once. The assertions ``CommitWaitsInStore``
and ``RestartBaseSettled`` check the first and third points.

Return target compare
~~~~~~~~~~~~~~~~~~~~~

P3 needs to know whether a return's guessed successor equals the top of the
stack. Comparing 48 bits of ``top_addr_o`` in P3 would put the compare in
front of the override and of the P2 enqueue valid, and from there into the
FTQ's steer stage and the micro-op cache's tag read. The stack therefore
compares its next top (``top_addr_d``) with two addresses in every cycle and
registers both answers:

=======================  ==========================  =============================
Input                    Driven by the predictor     Answer, after the edge
=======================  ==========================  =============================
``cmp_new_addr_i``       ``p2_guess_q.target``       ``top_differs_new_o``
``cmp_held_addr_i``      ``p3_guess_q.target``       ``top_differs_held_o``
=======================  ==========================  =============================

After the edge P3 holds either the block that P2 handed over or the block it
already had, so one of the two answers is the compare of the block P3 now
holds. The predictor keeps ``p3_new_q``, set when P2 fired at the last edge,
and picks with it. Because the stack's top changes only at an edge and the
answers are taken from the value loaded at that edge, this is exact in every
cycle, including a P3 stall and the cycle after a restart was applied. The
assertions ``DiffersNewExact``, ``DiffersHeldExact`` and ``RetDiffersExact``
check it.

For example, block A in P3 calls with return address ``0x2008`` while block B,
a return guessed to go to ``0x2008``, waits in P2. In that cycle ``top_addr_d``
is ``0x2008`` and ``cmp_new_addr_i`` is ``0x2008``, so ``top_differs_new_o`` is
low in the next cycle. B moves to P3 at the same edge, ``p3_new_q`` is set, and
B is not overridden.

Checkpoint and restart
~~~~~~~~~~~~~~~~~~~~~~

The checkpoint ``ras_ckpt_t`` is taken before the P3 block's operation. Its
``top_ptr`` names the youngest allocation (``alloc_q - 1``), not the entry on
top, so a restart knows exactly which entries the squashed blocks allocated.
``depth`` and ``top_addr`` are the speculative depth and top.

The restart record reaches the stack late in its cycle, so it is only
registered there, and ``hold_o`` is high from the next cycle until the record
has been applied. ``hold_o`` leaves a flop of its own, a copy of the
record's valid bit, so that the many loads of that bit inside the stack are
not buffered in front of the port, which the P2 offer reads in the predictor
and the FTQ. P3 completes nothing while ``hold_o`` is high. A restart
empties P1 to P3, and its own block cannot reach P3 before the third cycle
after the restart, so applying the record one cycle late changes nothing that
P3 sees. A P3 operation in the restart cycle itself still reaches the stack.
It belongs to a squashed block and is undone by the restart.

Applying the record sets ``alloc_q`` to ``top_ptr + 1``, which frees every
entry allocated by younger blocks, and takes depth and top address from the
checkpoint. The base comes from the entry that ``top_ptr`` names, or from the
committed stack when that entry is already free, because in that case every
operation between it and the block was a pop and pops do not move the base.
Then the restart's own push or pop is applied as at P3. A newer restart
replaces a record that has not been applied, because it names the same block
or an older one. Commits apply in every cycle.

The repair is exact. After any restart the stack equals the checkpoint of the
named block plus its resolved operation, and every later pop returns what the
same pops would return on a stack that had only ever seen the correct path,
down to the committed stack. Two rules make this hold:

#. Entries that an older checkpoint can reach are never overwritten, because
   allocation only takes free entries and a restart frees only entries
   younger than its checkpoint.
#. A restart that pushes while the 32 entries live before its block fill the
   store waits. The record stays registered, ``hold_o`` stays high and the
   stack does not change until a commit frees the oldest entry. The push is
   applied in the cycle after ``free_q`` moves, and ``hold_o`` falls in the
   cycle after that. Since P3 is held, nothing younger can allocate in the
   meantime. The 32 live entries belong to blocks older than the restarted
   one, and those blocks commit whatever the predictor does, so the wait
   always ends.

============================================  ==================================
Restart in cycle ``R``                        Stack state visible to P3
============================================  ==================================
no push, or a push with a free entry          from ``R + 2`` (``hold_o`` high
                                              in ``R + 1``)
push into a full store, first commit of a     from ``C + 3`` (``hold_o`` high
call older than the block in cycle ``C``      from ``R + 1`` to ``C + 2``)
============================================  ==================================

For example, a block X has its checkpoint taken at depth 6 with allocation 100
youngest and ``free_q`` at 95. A wrong path then pushes until the store is full
(allocations 101 to 126) and on to depth 32, and a further push waits in P3.
A restart to X sets ``alloc_q`` to 101 and the depth to 6. Entries 95 to 100
still hold what they held at the checkpoint, and the committed stack is
unchanged, so every later pop returns the addresses X saw. If X itself
resolves as a call while the 32 calls before it are all uncommitted (at most
47 blocks can be in flight), the restart push waits until the oldest of those
calls commits, then takes the entry that call freed.

Forty leaf calls
~~~~~~~~~~~~~~~~

Function ``g`` is entered with return address ``R`` at depth 3, and the call
into ``g`` has committed, so ``R`` sits at position 3 of the committed stack.
``g`` calls a leaf 40 times.

* Each call pushes at P3. The entry taken is the next in allocation order, say
  allocation ``n``, at position 4 and depth 4.
* The leaf's return is predicted from the top address. Its pop looks for the
  youngest live entry at position 3, finds none, and reads ``R`` from the
  committed stack. The depth goes back to 3 with ``R`` on top.
* A cycle after the call commits, the committed stack writes the leaf's
  return address at position 4 and ``free_q`` passes allocation ``n``. A
  cycle after the return commits, the committed depth goes back to 3.

After 40 calls the store has been allocated 40 times, wrapping its 32 entries,
but every entry written was freed before it was reused, and position 3 of the
committed stack was never written. ``g``'s own return therefore sees ``R`` on
top and is predicted correctly.

Training
--------

The FTQ hands over committed blocks one at a time. For each we build the new
BTB entry from the data the block read at prediction, which we keep per FTQ
entry (67 bits each) because the entry holds only the slots up to the taken
one. The rules are applied in order:

#. A slot flagged in ``false_slot``, or a slot at the offset of a resolved
   instruction that is not a control transfer, is removed.
#. The slot at the resolved offset is fixed, or added in offset order. An
   added not-taken conditional branch has no target yet (carry 3). The two
   lowest offsets are kept. With two slots already present, an added slot
   below the second one pushes the second out, and an added slot past both
   is dropped, because the block now ends after its second slot and that
   branch belongs to the next block.
#. The fallthrough is the end of the second slot, capped at 16, or 16 with
   fewer than two slots.

The entry is written only if it changed, and cleared if no slot is left.
Blocks that missed take a free way, else a round-robin way that no waiting
record is about to fill. A block whose start was cleared by a buffered
record counts as a miss, because its old way may already be promised to
another start. ``cu_tage`` tells whether its counters change, and returns
in ``tage_chk_meta_i`` the counters the record is to be trained from, brought
up to date from the records already buffered (see the direction predictor
document, section "Training"). Records that change anything enter an
eight-entry buffer, which stores that returned metadata in place of the
entry's own. Written records stay in the buffer as history, so a block
trained soon after another with the same start builds on that update rather
than on what it read at prediction. Duplicates that still get through are
cleared when a lookup finds two ways with one tag.

Training stages
~~~~~~~~~~~~~~~

Training runs in two stages of one block each. T0 only registers the block
from the FTQ, together with the BTB data the block read at prediction. While
the block sits in T0, ``cu_tage`` checks it and registers its answer at the
edge that moves the block into T1. In T1 the new BTB entry is built, the
indirect table is checked, and the block leaves at the end of the cycle,
pushing the record if any part of it changes something. We split the stages
this way because the direction check is too deep to cross from one unit into
the other and back in one cycle, so its answer must come from ``cu_tage``'s
registers.

=====================  =========  =============================================
Signal                 Direction  Meaning
=====================  =========  =============================================
``tage_chk_o``         out        the record in T0 (a register)
``tage_chk_load_o``    out        the T0 record moves into T1 at the next
                                  edge, and ``cu_tage`` registers its answer
``tage_chk_change_i``  in         the T1 record changes ``cu_tage``'s state
``tage_chk_meta_i``    in         metadata the T1 record is trained from
``tage_chk_push_o``    out        the T1 record leaves the stage in this cycle
=====================  =========  =============================================

``cu_tage`` keeps the record in its ring only when its own counters change,
and such a record always enters the buffer when it leaves, so the push
signal needs no more than T1's valid and the buffer's count. Because the
record leaving T1 reaches the ring only at the clock edge, the check of the
block behind it in T0 counts the leaving record as the youngest ring entry.
Every record is therefore judged against the same records as if the check
ran in T1.

For example, two copies A and B of a loop block arrive back to back. In
cycle 1 A is in T0 and is checked. In cycle 2 A is in T1 and pushed, and B
is checked in T0 with A's result already taken into account. In cycle 3 B is
in T1 and is pushed only if it still changes something after A.

T1 takes the next block when it is empty or its block leaves, and T0 takes
one when it is empty or its block moves into T1. While the buffer is full the
T1 block waits, even when its record would change nothing. ``train_ready_o``
is therefore low only when both stages hold a block and the buffer is full,
and it comes straight from flops. This matters for timing, because the FTQ moves its train pointer
and forms the return stack's commit record from the handshake in the same
cycle. The wait is short, because a full buffer steals a prediction cycle
(see the next section). T0 costs one cycle of training latency but no
throughput, since both stages move every cycle while the buffer has room.

Write arbitration
~~~~~~~~~~~~~~~~~

A record takes the BTB way, the indirect table way and the ``cu_tage`` port
for one cycle. The oldest waiting record is granted (``grant_o``) by these
rules, in order:

=========================================  ====================================
Condition in the cycle                     Grant
=========================================  ====================================
P1 would not move anyway (``p1_idle_i``:   yes, no prediction cycle is lost
no block in P1, P2 held, a restart or an
override)
P1 holds the first block after a restart   no
or an override (``p1_fresh_i``)
more than six records wait                 yes, P1 is held (a steal)
the oldest record has waited 15 cycles     yes, P1 is held (a steal)
otherwise                                  no
=========================================  ====================================

The first block after a restart sets the redirect latency, which has no
cycle to spare on a micro-op cache hit, so it is never held. The restart
cycle itself has already granted a write, so this costs the buffer at most
one cycle. The wait counter stops at 15, so a record that reaches the limit
in that cycle steals the next one.

The wait limit is needed because a block that builds on a waiting record
changes nothing and is not buffered, so the waiting record could otherwise
sit in the buffer for as long as the predictor never stalls. It is short on
purpose. In a loop it only meets records pushed during warm-up, and a short
limit writes them before the loop settles. In a trial with the limit raised
to 255 cycles (``UpdWaitMax``), ``uc_norvc12`` measured 5.99 micro-ops a
cycle, because its warm-up records were then written inside its window.

A steady loop has no training write. Once every block of a loop repeats its
outcome, its BTB entry, its base or provider counters and its useful counter
stop changing, and each later copy of a block is checked against what the
buffered records leave behind, not against the values it read at
prediction. No record enters the buffer, nothing is granted and P1 moves
every cycle. The delivery kernels (``uc_k_*``, ``uc_norvc12``) check this,
because one steal in their window takes them below 6.0.

The direction half of the oldest record is also kept in a register beside
the buffer (``tage_head_q``), and ``tage_wr_o`` is driven from it. A write
loads the register with the next buffered record, and a push loads it with
the pushed record when that record becomes the oldest, because the buffer
was empty or its last record is written in the same cycle. The record thus
reaches the six tables of ``cu_tage`` straight from flops, and only its valid
(``tage_wr_valid_o``, the grant and the record's write bit) waits for the
grant.

Indirect table training
~~~~~~~~~~~~~~~~~~~~~~~

A committed block trains the indirect table when it leaves through a
``BrInd`` or ``BrIndCall``. With a resolve record at that jump the target was
wrong and the resolved target is the new one, with ``fall`` set when the
record says not taken. Without a resolve record the
predicted target was right. Set and tag are recomputed from the entry's start
and path. Counter changes are written into the flops when the block leaves
the training stage. Only a new target takes the RAM, through the update
buffer, and that write sets the way valid with confidence 0.

==================================  ==========================================
Case                                Update
==================================  ==========================================
``meta.ind.hit``, right             confidence of that way plus one (up to 3)
``meta.ind.hit``, wrong,            confidence minus one
confidence above 0
``meta.ind.hit``, wrong,            new target written into that way
confidence 0
no hit, right                       none (the BTB target served)
no hit, wrong, a victim exists      new entry written into the victim
no hit, wrong, no victim            confidence of every way of the set minus
                                    one (down to 0)
==================================  ==========================================

The victim is the lowest invalid way, else the lowest way with confidence 0,
skipping ways that a waiting record of the same set is about to write. So the
table only takes jumps whose target the BTB got wrong, and an entry that keeps
predicting right survives three conflicting misses.

Port timing
~~~~~~~~~~~

``cu_ind`` has one read, one compare, one training check and one write port.
Their timing and what happens where two of them meet:

=================================  =============================================
Event                              Behaviour
=================================  =============================================
``rd_fire_i`` in cycle t           the four ways are read; ``rd_req_i`` is high
                                   with it and ``wr_valid_i`` is low
compare in t + 1                   ``hit_o``, ``hit_way_o``, ``hit_fall_o`` and
                                   ``hit_target_o`` from the RAM words and
                                   ``cmp_tag_i``; the lowest matching way wins
P2 waits after t + 1               the outputs keep the compare's result,
                                   whatever is read or written meanwhile
reset and until the first compare  ``hit_o`` is low
duplicate tag at the compare       every matching way other than the winner is
                                   cleared at the end of the compare cycle
training check                     ``chk_write_o`` and ``chk_way_o`` follow
                                   ``chk_i`` and the current flops in the same
                                   cycle; counters change at the clock edge of
                                   a cycle with ``chk_apply_i``
write and counter change of one    the write wins: the way becomes valid with
way in one cycle                   confidence 0; other ways of the set take
                                   their counter change
write and duplicate clear of one   the write wins and the way stays valid
way in one cycle
=================================  =============================================

Dispatch loop bound
~~~~~~~~~~~~~~~~~~~

The table is specified by the misprediction rate of an indirect dispatch
loop whose target follows the path. The loop is:

* one dispatch block with a ``jr`` or ``jalr`` (not a return) at a fixed
  address, which jumps to one of at most four handlers,
* handler ``i`` starting at ``H + 64 * i`` with ``H`` 256-byte aligned, each
  handler ending in a ``j`` back to the dispatch block at the same offset
  within its handler,
* a next handler that depends only on the previous five handlers, with no
  handler appearing more than four times in one period of the sequence (for
  example the period-8 sequence 0, 1, 2, 3, 1, 0, 3, 2, where the previous
  two handlers decide the next), and
* no other taken branch in the loop, and conditional branches whose outcome
  never changes inside the window.

With ``INDIRECT_EN`` = 1, after the first 200 dispatches the loop must show at
most 1 back-end misprediction per 1,000 committed instructions, over a window
of at least 4,000 instructions that ends before the loop exits.

This follows from the design. Each iteration adds two path updates, the
handler's ``j`` and the dispatch jump. With the handlers placed as above, bits
16 to 1 of the ``j`` addresses differ only in bits 6 and 5, which hold the
handler number. The dispatch jump is the same every time. So the handler
``k`` iterations back sits alone in path bits ``2k + 6`` and ``2k + 5``, for
the newest five handlers, and the path at the dispatch block is a function of
those handlers. Different contexts therefore give different paths, and for
one start two paths never share set and tag, so each context keeps its own
way. Set bits 1 and 0 are path bits 8 and 7 (the handler two back) XOR a
constant, so contexts that share a set share that handler. No handler appears
more than four times in a period, so at most four contexts meet in a set, and
four ways hold them. Each context misses in its first few dispatches, while
its first allocation is still in the update buffer, and after that it hits
and is right every time, so no dispatch mispredicts after warm-up. The BTB,
the micro-BTB and the direction predictor see one fixed block sequence per
context, so they settle too. The allowance of 1 per 1,000 covers nothing in
the design. It leaves room for one stray misprediction of the test's own
code in the window.

The micro-BTB keeps one successor per block, so the dispatch block is
overridden at P3 whenever the handler changes, at two bubbles each. That is
not a misprediction and is not counted.

With ``INDIRECT_EN`` = 0 the same loop must deliver exactly the reference
model's instruction stream. Its dispatches mispredict whenever the handler
differs from the last one, and no rate is specified.

Known limits
------------

Each committed block that changes the direction counters costs one write
cycle. When nearly every block does, the buffer stays above six records and
prediction runs at about one block every two cycles. ``tage_wr_o`` carries
the block without its translation and return-stack checkpoint, which the
buffer does not keep.

The path keeps about five iterations of a dispatch loop. Paths that alias in
16 bits, or more than four live paths in one set, can keep missing, and no
bound is given for such loops. The table's hit at training is the one seen
at prediction, so a way replaced in between still has its counter changed.

The restart valid reaches the arrays' read requests and write enables
through the write grant, because restart cycles are where most training
writes go. Leaving them out would move those writes into steals right after
redirects, which lengthens the redirect latency.

A restart push into a full store holds P3 until the oldest uncommitted call
commits, which can take as long as the back end needs for that block. This
needs 32 uncommitted calls before the restarted block, which only deep
recursion with a slow back end produces.
