Unit testbenches
================

Nine units are verified on their own, because their corner cases are hard
to reach from the top level: the return stack, the micro-op queue, the fetch
target queue, the instruction cache, the ITLB, the direction predictor base,
the predecode stages of the slow path, the predictor's training path and the
micro-op cache. Each bench sits in ``dv/unit/<unit>/cu_tb_<unit>.sv`` with top module
``cu_tb_<unit>``. It drives the unit's ports from the specification alone and
compares every output with its own model of the unit, cycle by cycle. Every
bench starts with directed cases, then runs random traffic on a fixed seed
with random back-pressure, resets in the middle of that traffic and sends an
access in the first cycle after the reset. A cycle watchdog ends a bench that
hangs. A bench prints ``TEST PASSED`` at the end and stops with ``$fatal`` at
the first mismatch.

The runner builds them as tests named ``unit_<unit>``. To run one on its own::

  BUILD=build/unit TESTS=unit_ras dv/run_tests.sh

All inputs are driven at the falling edge. The bench then waits 1 ns, checks
the outputs of the cycle (including those that depend on this cycle's
inputs) and applies the handshakes to its model at the rising edge. Random
choices use ``$urandom`` seeded once, since ``randomize()`` is too slow for
per-cycle decisions.

Return stack
------------

The model keeps the speculative stack as a list of addresses and, for every
uncommitted block on the current path, its operation, the checkpoint that
``ckpt_o`` gave for it and a copy of the stack before it. A restart truncates
the path after the named block, restores that copy and applies the restart's
operation, so the expected stack after any restart is exact. Live store
entries are the uncommitted pushes on the path, which gives the expected
``full_o``.

A restart is applied in the cycle after it is driven, so the model marks it
pending and expects ``hold_o`` high from then on. A pending push waits while
the uncommitted pushes before its block number 32, and each commit of one of
them counts down. The model clears the restart in the first cycle that
starts with room, and ``hold_o`` must fall in the cycle after. Outputs other
than ``hold_o`` are compared only while no restart is pending.

Random traffic mixes P3 operations, restarts to any uncommitted block and
commits that trail the path by 0 to 80 blocks. P3 never pushes while
``full_o`` is high and drives nothing while ``hold_o`` is high, as the
predictor holds such a block. In a restart cycle a squashed P3 operation is
often driven as well. When the store is full, half of the restarts name the
youngest block and push into it, and the bench fails unless some restart
pushed into a full store. Directed cases cover a restart push into a full
store that waits five cycles for a commit, and a wrong path that overflows
past depth 32, pushes from a restart into the full store and is then
repaired to an older block, after which every pop down to the committed stack
is checked.

Micro-op queue
--------------

The model holds the head, the tail, a filled bit and the micro-op of every
entry, and the blocks allocated with their first slot and count. Delivery is
checked lane by lane, so any early or late lane fails. Writes fill random
unfilled entries in any order, with ``ftq`` and ``offset`` following program
order as the decoders produce them. A squash without ``all`` always keeps the
block holding the head, since recovery never drops delivered micro-ops.

Fetch target queue
------------------

The model keeps the four pointers as block counts since reset and a copy of
every entry. Final records normally come one cycle after their block and are
sometimes held back for a few cycles, during which nothing is enqueued, as
when the return stack stalls P3. No block is enqueued in the cycle after a
squash, because the predictor restarts then. In a squash cycle the read
pointer names the redirected entry, which for the continuity case is the
block after ``keep_ptr``. Commits name any steered block whose final record
is in and often repeat the last one after it has been trained.

Instruction cache
-----------------

The AXI4 slave serves lines whose contents encode the line address, the half
and a version. The version of a line goes up when the bench invalidates it,
and the version of every line goes up at fence.i, as if the code had been
rewritten. A half in a response must carry a version no older than the one at
the request handshake and no newer than the current one, and its other bytes
must match that version. A fill that was installed although an invalidation or
fence.i should have stopped it is therefore caught by a later fetch. Two pool
lines answer with an AXI error, and their halves must come back with the error
flag.

Lines come from a pool of eight tags in each of the 64 sets, so nothing is
evicted while the pool is in use. A request whose lines the bench saw
delivered, with no invalidation or fence.i since, must be answered in the next
cycle. The last phase uses more tags than ways and drops this check.

The prefetcher is connected to the probe port and reads blocks from a model
of the FTQ that the bench fills, steers and squashes. The bench checks every
probe and prefetch read against its own view: no read for a line it knows to
be resident or outstanding, no probe of a line that a faulting page or a PMP
bit excludes, no probe in an invalidation cycle, and no line probed twice
within eight probes unless a squash with ``all`` or a disable came between.
Directed cases count the reads: none for present, in-flight or recently
probed lines, two for a block over two lines, twelve and no more while
responses are held, after which four demand misses still go out. An
invalidation is aimed at a prefetch in flight at each point up to its fill,
and the next demand must read the new version. A chased line is invalidated
once during every one of its fills, and the demand must still be answered
after exactly one read, or after two when a flushed request left a stale
MSHR. When fence.i lands while a demand waits, the line must be read again
and the answer must carry the version after the fence.

ITLB
----

The page tables are a hash of the address, the ASID key and a generation.
Each choice of level, global bit and 512 GiB region reads only address bits
above the level it decides, so the leaves are consistent. A fence bumps the
generation of exactly what it should remove, which changes the tables there.
An entry that survives a fence it should not survive then answers with the old
page and fails the check. The walker answers from the tables as they were at
its handshake, so a walk that overlaps a fence returns stale data, which must
not be installed. While a request is open, its answer may match the tables
before or after a fence of that time. A request repeated right after a clean
answer, with the same ``satp`` and privilege, must hit in the next cycle.

PMP is checked through a real ``cu_csr``: the bench writes and reads the PMP
registers through its port and keeps its own shadows with the lock rules. Its
line check is written from the privileged architecture as byte ranges
rounded to 64 bytes, apart from the RTL's masks and comparators, and every
answer's ``pmp_deny0`` and ``pmp_deny1`` are compared with it. Directed cases
cover each address mode in S, U and M mode, TOR from entry 0 and with an
unaligned top, NA4 and small NAPOT regions, two overlapping entries in both
orders, a block into the next page, locked entries and the address below a
locked TOR entry ignoring writes and holding M mode, and reset clearing the
locks. The random phases draw a new configuration at every mode change.

A second set of fence checks looks at what a fence leaves behind. We fill the
TLB with 4 KiB, 2 MiB and 1 GiB pages of two ASIDs and with global pages, each
address looked up under both ASIDs, so that one address is often held by
entries of both. Then one fence is sent: all, by ASID (global entries
present), by an ASID that owns nothing, and for every page a fence by an
address inside it, alone and with each ASID. The bench decides from the
privileged architecture's rule which entries the fence names. Every other
entry is looked up again and must answer in the next cycle while
``ptw_req_valid_o`` stays low, and every named entry must send a walk for its
page. Pages whose walk faulted are left out, since a walker fault installs
nothing.

Direction predictor
-------------------

The history model keeps the whole bit string of the current path since reset
and every state along it, so a restart or repair truncates the string back to
the named state and appends the new bits. The expected checkpoint is computed
from scratch each time: ``recent`` from the newest 16 bits, ``ptr`` from the
length, each fold as the XOR of the newest ``L`` bits, bit ``i`` placed at
``i mod W``, and the leaving bits as the bits ``L`` and ``L - 1`` places behind
the newest one. It is therefore independent of the incremental update that the
design uses, and a wrong leaving bit or a stale buffer position shows up as a
fold mismatch. ``ckpt_o`` is compared in every cycle from the first one after
reset.

Speculative updates come only with ``p1_fire_i``. Repairs name one of the
last four states and restarts one of the last few or, now and then, one up
to 96 bits back, never further than 96 bits behind the longest path written
since, as the FTQ guarantees. Restart, repair and speculative update are
often driven in the same cycle to check their priority. The history wraps
the 512-bit buffer about a dozen times during the run.

The predictor model holds the bimodal words and, for each of the six tables,
every entry's tag, counters, valid bit and useful counter, plus the
use-alternate and aging counters. It computes indices and tags, provider,
alternate, the use-alternate choice and every training rule from the
specification, independently of the design's package. RAM words are known only
once training wrote them, and the valid bits are reset, so the tagged part of
every P3 block is checked, and the base part wherever its word is known. A
table read is taken when ``p1_fire_i`` is driven and decided when ``p2_fire_i``
is, with the use-alternate counter of that cycle. A directed case writes a
base word, reads it back through a start with other upper address bits, and
then stalls P2 over two writes to the same word, after which P3 must show the
word as it was read.

Training records follow the FTQ's rules (slot offsets in order, a resolve
record no later than the predicted taken slot, ``false_slot`` never at the
resolving offset), and most of the counters are already saturated or weak, so
``chk_change_o`` is checked both ways. Random records carry random metadata,
with a provider only where the model knows the entry was written. In the
focused phases the history moves slowly over four starts, and most records are
blocks that P3 actually predicted, resolved at random, so entries are
allocated, hit, trained, replaced and decremented. A directed case sends
allocation attempts back to back until the useful counters age once. Another
predicts 16 blocks 24 times each on an unchanging history and commits each
prediction with its own outcome, and the last 8 rounds of every block must
change nothing, as a steady loop requires. Writes
only carry entries that change something and never come in a cycle where P1
fires. The bench ends with a failure unless it saw at least 1,000 P3 blocks
with a tagged provider, allocations, failed allocations, an aging, a slot
taken from the alternate and a move of the use-alternate counter.

Slow-path predecode
-------------------

The bench stands in for the steer stage, the instruction cache, the queue's
allocator, the decoders and recovery around ``cu_predecode``. Code sits in an
image of physical parcels. Virtual pages map to physical ones through a fixed
hash, so ``ppn1`` is never ``ppn0 + 1`` and a request to the wrong page reads
other bytes. Parcels that were never written read as a hash of their address.
Eight pool pages hold random code with both sizes, branches, jumps, indirect
jumps, AMOs (cracked, ``lr`` and ``sc``, and illegal ones) and illegal
``jalr`` and branch encodings. Two pool pages fault, one with a page fault and
one with an access fault, and a dozen pool half-lines answer with an error.

The model follows each block from its handshake. A block enters S2 in the
cycle after its final record and a response covering its final range have
both arrived, once the older block has left S2. The model then takes the
entry parcel from the last allocated block and computes the instructions with
all their fields, the count, ``first_pc``, ``exit_pc``, ``fell_through`` and
the early redirect. ``alloc_valid_o``, ``early_valid_o`` and ``ic_flush_o``
are compared in every cycle, and every valid lane field by field. A request
is checked at its handshake. A block must be accepted when S1 has a free
entry, the cache is ready and no re-request waits.

Recovery answers an early redirect in the cycle it appears, or up to four
cycles later while the bench holds ``alloc_ready_i`` low. To answer in the
same cycle, the bench drives the squash 1 ns after the other inputs and
checks the outputs 1 ns after that. Random traffic follows the predicted path
through the pool with blocks from a BTB-like scan of the code, and 40% of
them are made wrong on purpose: a slot dropped, moved, retyped or added, a
target changed or a length changed. It also mixes provisional dispatches
(some refused and then sent from the queue with the final record bypassed),
late final records, cache misses of up to 13 cycles, back-end squashes with
``all``, continuity refusals that drop the S2 block and send it again, and
three resets.

Where the specification is silent, the bench assumes that a slot of the right
type but the wrong size on an instruction start is a false slot, and that
``jalr`` with ``funct3`` not zero and branches with ``funct3`` 2 or 3 are not
control transfers. It does not check bits 31:16 of a compressed instruction,
the bits and size of an instruction whose first parcel faults, the exit of a
block ending in one, or ``pred_taken`` of a fault instruction that holds a
slot.

Predictor training
------------------

The bench drives ``cu_pred_update`` as ``cu_pred`` and the FTQ would. It
holds the BTB's valid bits and entries itself, answers ``vld_set_o`` from
them and applies each BTB write after the rising edge, as the valid flops
would. The direction predictor's answer on ``tage_chk_o`` is drawn when a
block is made and looked up by FTQ index, so it holds whenever the unit
asks. The indirect table never asks for a new target, so no record may
write it. Its training is left to the top-level tests.

Block starts come from a pool of 24, three in each of eight BTB sets, so a
set always has a free way and a new entry never has to evict. Behind each
start sits a fixed piece of code (instruction sizes, branch types and
targets, some of them across a 2 MiB boundary and some indirect targets out
of reach). A block's prediction is what the bench's BTB holds for its start,
and its resolve record is one the code allows: a branch the prediction got
wrong, a trap on an ordinary instruction, or an early redirect on a slot
that the code does not back. Right after each reset the bench plants such
slots, of the wrong kind or on ordinary instructions.

The model applies the rules of :doc:`pred` ("Training") in order, always on
the newest result for the start, because a record built soon after another
of the same start must build on it. Each change it finds is an expected BTB
write, in record order, and each record with a counter change is an
expected direction write. Every write is compared when it appears: set,
tag, valid, fallthrough and every slot field the rules define (not the
target of a return, nor the low target of a slot that stores none). A write
to an entry that already has a way must use that way, and a new entry must
take a free one.

Traffic comes in phases. All blocks of a phase are made from one view of
the BTB, so a start that appears twice in a phase has a second record built
from a stale read, and handed over while the first waits in the buffer or
soon after it was written. A start comes back only while fewer than six
records have entered since its last one, so that record is surely still in
the eight-entry buffer. Each phase ends with ``p1_idle_i`` held high until
no write comes for 24 cycles, and then every pool start is compared with
the model, including that a start sits in at most one way. Between those
ends ``p1_idle_i`` is low all the time, some of the time or almost never,
and phases of up to 13 records make the buffer steal cycles.

Micro-op cache
--------------

The bench plays every neighbour of ``cu_uc``: the steer stage and P3, the
fill unit, the instruction cache's kills, recovery and the micro-op queue.
Its memory gives every physical parcel the instruction that would start
there (size, cracking and micro-ops, with real encodings of ``c.addi``,
``c.slli``, ``addi``, ``add`` and AMOs, so the fast path's prediction check
sees plain code), derived from the address and a version of its 64-byte
line. A line that leaves the I-cache model gets a new version. Virtual pages
map to scattered physical pages, among them page 0 and pages whose tags are
all ones, and half of them have bit 47 set. Directed cases may fix the
layout of a window (all compressed, all 32-bit, or 15 compressed
instructions and an AMO at parcel 15).

The bench's fill unit reads the row through the fill port, places the window
by the rules of :doc:`uop_fill` (chains, clashes, trimming, packing, least
recently used chains and ways, with ages taken from ``touch_o``) and writes
the lines, with the invalidation in the cycle of the first write. The model
keeps every line of both banks with its owner flops, applies invalidations,
then writes, then kills, fence.i and the enable bit, so a clear wins over a
write of the same cycle. It checks:

* ``tags_ready_o`` of every offered block, and ``hit_first_o`` and
  ``hit_full_o`` against the coverage rule when it is high, with the entry
  parcel guessed after a block that fell through and cleared by a squash,
* for every fast-path block, the allocation record, every lane of
  ``alloc_uops_o``, ``end_pc_o``, ``end_straddle_o``, ``ev_block_o``, the
  order of allocations and that each block allocates within 12 cycles of
  ready,
* the cancel of a provisional block whose final range is covered, in the
  cycle of its P3 record or the next, and no cancel or allocation after a
  bounce,
* every tag read answer (valid bits and tags), that grants exclude each
  other, that a grant over a lookup that needs the arrays comes only after
  seven cycles of waiting, that a request is granted within seven cycles
  and at once in a free cycle, that no request is granted in the two cycles
  after a squash with ``all``, and that ``touch_o`` names the ways a block
  read,
* that every valid and ready output is low during reset.

The arrays hold the rows of the last read, so a lookup of the same rows
needs no read and a fill may be granted in that cycle. The bench tracks the
rows each bank holds and expects ``tags_ready_o`` low for a block whose rows
are not both held. Such a block waits in the steer stage and is looked up
again. Where the specification leaves the read open (lookups while the cache
is disabled) the bench accepts either answer. Random traffic runs 24,000 cycles on seed 1: provisional blocks with
late or overriding P3 records, lookups of other rows, faults, kills aimed at
owner and straddle lines, fence.i and squashes with and without ``all``,
enable drops, clears in the cycle of a write grant, back-pressure phases and
two resets in the middle of traffic. After each reset, the first cycle looks
up physical window 0 and a window whose tag bits are all ones and requests
a tag read while lookups keep the arrays busy. Directed cases cover blocks
at every parcel offset of a window with and without a second window, the
17-micro-op window, an appended line, a covered fill, a clash, two chains
and the gap between them, the least recently used chain evicted for a
fourth line, owner and straddle kills, each kind of clear meeting a write,
a fill under continuous lookups, and the entry parcel after a squash. The
bench counts mismatches, stops after ten, and fails unless it reached each
of its cover points.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Bench
     - What it checks
   * - ``unit_ras``
     - hold flag every cycle, and top address, depth, full flag and the
       checkpoint's ``top_ptr`` against the model in every cycle without a
       pending restart; push in the first cycle after reset; depth
       rules (40 committed pushes stay at depth 32, pops stop at 0 with top
       0); function ``g`` calling a leaf 40 times with commits trailing by 0
       to 4 blocks, then ``g``'s return predicted from the committed stack; a
       wrong path that fills the store and saturates the depth, then a
       restart to an older block and pops down through the committed part;
       restarts with push, pop and no operation; a restart push into a full
       store that waits for a commit; overflow past depth 32 on a wrong path,
       a restart push into the full store and a repair to an older block
   * - ``unit_uopq``
     - allocation slot and order; overflow and refusal of a block that fits;
       out-of-order fills with delivery stopping at the first unfilled
       entry; a block of 17 micro-ops delivered as 8, 8 and 1; a full queue;
       continuity mismatch refused with ``cont_o.ptr`` of the refused block,
       no check after a block that did not fall through, an empty block that
       still takes part; delivery stopped after a fault micro-op until a
       squash with ``all``; squash with and without ``all``; ``ev_uops_o``
       and ``ev_idle_o``
   * - ``unit_ftq``
     - ``enq_ready_o`` and ``enq_ptr_o``; enqueue to full; the steered block
       whole, provisional from ``enq_i`` when steer equals tail, bypass of a
       final record written in the steer cycle, provisional from the queue
       when the final record is late; squash keeping every position from the
       entry before the oldest uncommitted one to the tail, around the wrap;
       stale final records dropped; the read port against the model entry;
       resolve writes; cumulative and repeated commits; the training record
       and the return-stack commit port from the resolve record or the
       predicted taken slot, with training back-pressure
   * - ``unit_icache``
     - AR format, unique ids and lines, at most 16 outstanding; ``rready``
       and ``inval_ready_o`` high after reset; response data and error flags;
       a one-cycle answer for resident lines; ready low while a request
       waits; hits, misses, merges with misses left by flushed requests,
       requests over two half-lines of one line, of two sets and across a
       page; out-of-order and interleaved beats; the review case of eight
       back-to-back fills to one set from out-of-order responses followed by
       two passes over the eight lines; invalidations aimed at lines in
       flight; fence.i with misses outstanding; flushes during misses;
       prefetch filtering, the four MSHRs kept for demand, invalidations
       racing prefetch fills, a line invalidated during each of its fills,
       fence.i with a demand waiting
   * - ``unit_itlb``
     - every answer against the model; walk request mode and ASID; 4 KiB,
       2 MiB, 1 GiB and 512 GiB leaves; a 512 GiB leaf held as two 1 GiB
       pieces and removed by a fence naming a third address in the leaf;
       fences by address, ASID, both and all, with another ASID and global
       entries present; fences while a walk waits for its handshake or its
       answer; walker faults and every permission fault in S and U mode;
       Bare and M mode with bit 47 and non-canonical access faults; crossing
       requests with a fault on either page; flushes of an open request;
       PMP modes, priority, locking and the M, S and U rules;
       after every kind of fence, each entry it does not name hits in the
       next cycle with no walk request, and each entry it names walks again
   * - ``unit_tage``
     - ``ckpt_o`` (``ptr``, ``recent``, ``path``, all 18 folds and the leaving bits) against
       the bit-string model in every cycle, from the first cycle after reset;
       speculative updates, repairs and restarts to earlier states with 0 to
       2 new bits and a path update; restart over repair over speculative
       update in one cycle; back-to-back restarts and repairs; the wrap from
       ``ptr`` 510; a reset in the middle of traffic; ``p3_taken_o``,
       ``p3_ctr_o`` and ``p3_meta_o`` against the table model, with aliasing
       starts, flushes and P2 stalls over writes; allocation, failed
       allocation with decrements, aging; blocks trained with their own
       outcome settle; ``chk_change_o`` for every training rule and for
       saturated counters
       update in one cycle; the wrap from ``ptr`` 510; a reset in the middle
       of traffic; ``p3_ctr_o`` and ``p3_taken_o`` for words written by
       training, with aliasing starts, flushes and P2 stalls over writes;
       ``chk_change_o`` for every training rule and for saturated counters
   * - ``unit_pred_train``
     - a block that missed trained twice while both records wait (the
       second adds a slot before the first's and both stay, in one way); a
       block that hit trained twice from one read (the second retargets the
       old slot and keeps the slot the first added); removal of false slots
       and of slots on ordinary instructions, clearing an entry with no slot
       left, fixing a slot's kind, a slot added below the second of two that
       pushes it out and one added past both that is dropped, not-taken
       conditional branches without a target, carry codes
       and unreachable targets; the fallthrough after every change; no
       write when nothing changes; BTB and direction writes in record
       order; no grant with ``p1_idle_i`` low while fewer than six records
       wait; a reset with records waiting, then a snapshot in the first
       cycle after it
   * - ``unit_predecode``
     - the cache request's halves and page numbers, and the re-request when
       the final range needs the second half-line; S2 timing against the
       response and the final record; entry parcels after a straddle over a
       block end, a line and a page; an empty block; every field of every
       lane, with placeholder slots up to the 17 micro-op block; a
       straddle into a faulting page with ``fault_second``, a block ending at
       a faulting page, a fault past a missed ``c.j``, access errors on
       either half-line; missed jumps, wrong targets, false slots on a start,
       on a second half, of the wrong kind and on the entry parcel; early
       redirects held until recovery takes them; ``ic_flush_o`` for dropped
       requests; back-pressure from the queue and the decoders; squashes
       with and without ``all``
   * - ``unit_uc``
     - hit outputs of every offered block, at every parcel offset, across
       two windows and page ends, with the entry parcel; allocation, all 17
       lanes, end record and event of every fast-path block; cancel and
       bounce of provisional blocks; chains, appends, clashes and least
       recently used chains as the fill unit places them; owner and straddle
       kills, fence.i and the enable bit, each against a write of the same
       cycle; tag read answers, grant exclusion, the seven-cycle limit and
       lookups lost to a grant; ``touch_o``; reset under traffic with
       lookups of window 0 and of an all-ones tag in the first cycle after it
