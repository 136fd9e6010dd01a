Next-fetch predictor
====================

The predictor (``cu_pred``) names one fetch block a cycle. A fast guess from
the micro-BTB keeps the pipeline running without bubbles, and two cycles later
the main BTB, the direction predictor and the return stack give the final
prediction. When the two disagree we override: the FTQ entry is corrected,
the two younger blocks are dropped and fetch restarts at the final target.
Training runs off committed blocks and shares the array ports with
prediction.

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
       The BTB RAMs, the direction predictor and the ITLB are read, and the
       history is advanced with the guess (``tage_spec_o``).
P2     BTB tags are compared, the translation arrives, and the block is
       enqueued with the guess, its translation and the history checkpoint
       taken at P1.
P3     Final prediction, FTQ final record, trace, return-stack push or pop,
       micro-BTB training and, when needed, the override.
=====  ======================================================================

P1 moves on when P2 is free or leaving, no override or restart is raised and
no training write holds the arrays. P2 leaves when the ITLB has answered and
the FTQ has room. P3 takes one cycle unless the block pushes onto a full
return stack, in which case it waits. A restart from recovery loads P0 in its
own cycle and empties P1 to P3, so the new block is in P1 one cycle later and
is enqueued the cycle after. The block dropped from P3 gets no final record
and no trace, because it is younger than the entry the restart names and the
FTQ squashes it in the same cycle.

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

============  ==================  ===========================================
Slot type     Taken when          Target
============  ==================  ===========================================
BrCond        direction says so   BTB target
BrJump,       always              BTB target
BrCall,
BrInd,
BrIndCall
BrRet         always              ``ras_top_addr_i``
============  ==================  ===========================================

A slot whose target the BTB could not store (carry code 3) never counts as
taken. A taken slot sets the length to its offset plus its size in parcels,
capped at 16, and drops any later slot. Without a taken slot the block runs to
the recorded fallthrough. On a miss it is 16 parcels with no slots. A call
pushes the address after it, and a return pops.

The override is raised when the final block differs from the guess in length,
slots, taken flag, taken slot or successor. The block's start never changes.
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

Training
--------

The FTQ hands over committed blocks one at a time. For each we build the new
BTB entry from the data the block read at prediction, which we keep per FTQ
entry (67 bits each) because the entry holds only the slots up to the taken
one. The rules are applied in order:

#. A slot flagged in ``false_slot``, or a slot at the offset of a resolved
   instruction that is not a control transfer, is removed.
#. The slot at the resolved offset is fixed, or added in offset order. An
   added not-taken conditional branch has no target yet (carry 3). With two
   slots already present, the later one is pushed out.
#. The fallthrough is the end of the second slot, capped at 16, or 16 with
   fewer than two slots.

The entry is written only if it changed, and cleared if no slot is left.
Blocks that missed take a free way, else a round-robin way that no waiting
record is about to fill. ``cu_tage`` is asked through ``tage_chk_o`` whether
its counters change. Records that change anything enter an eight-entry
buffer. A record takes the BTB way and the ``cu_tage`` port for one cycle,
granted when P1 would not move anyway, and it holds P1 for a cycle only when
more than six records wait. Written records stay in the buffer as history,
so a block trained soon after another with the same start builds on that
update rather than on what it read at prediction. Duplicates that still get
through are cleared when a lookup finds two ways with one tag.

Known limits
------------

Each committed block that changes the direction counters costs one write
cycle. When nearly every block does, the buffer stays above six records and
prediction runs at about one block every two cycles. ``tage_wr_o`` carries
the block without its translation and return-stack checkpoint, which the
buffer does not keep.
