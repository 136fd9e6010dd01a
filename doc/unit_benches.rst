Unit testbenches
================

Thirteen units are verified on their own, because their corner cases are hard
to reach from the top level: the return stack, the micro-op queue, the fetch
target queue, the instruction cache, the ITLB, the direction predictor, one
of its tagged tables, the indirect target table, the predecode stages of the
slow path, the micro-op cache, its fill unit, the predictor's training
path and the early redirect arbiter. Each bench sits in
``dv/unit/<unit>/cu_tb_<unit>.sv`` with top module ``cu_tb_<unit>``. It drives the unit's ports from the specification alone and
compares every output with its own model of the unit, cycle by cycle. Every
bench starts with directed cases, then runs random traffic with random
back-pressure, resets in the middle of that traffic and sends an access in
the first cycle after the reset. The random choices are seeded from
``+seed``, and a bench run without it takes the seed of its row in the test
list. A cycle watchdog ends a bench that hangs. A bench prints ``TEST PASSED`` at the end and stops with ``$fatal`` at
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
entries are the uncommitted pushes on the path, plus a committed push for the
cycle after its commit, which gives the expected ``full_o``.

A restart is applied in the cycle after it is driven, so the model marks it
pending and expects ``hold_o`` high from then on. A pending push waits while
the live entries before its block number 32, and each commit of one of them
counts down one cycle after it is driven. The model clears the restart in the first cycle that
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
is checked. A further case pops the entry of a call whose commit is still
registered, and restarts in the same cycle as a commit and in the cycle
after one. The bench holds a pushing P3 block while ``full_o`` is high, as
the predictor does.

Micro-op queue
--------------

The model holds the head, the tail, a filled bit and the micro-op of every
entry, and the blocks allocated with their first slot and count. Delivery is
checked lane by lane, so any early or late lane fails. Writes fill random
unfilled entries in any order, with ``ftq`` and ``offset`` following program
order as the decoders produce them. A squash without ``all`` always keeps the
block holding the head, since recovery never drops delivered micro-ops.
Outside squash cycles ``next_ptr_o`` must name the block after the last one
allocated, or the block after the one a squash kept.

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

The bench never reports a hit, so every block goes to the slow path. It
drops ``uc_tags_ready_i`` in a random share of the cycles (20 % in the
directed part and 0 to 49 % per random phase). A block then waits and is
offered to neither path, unless it was offered to the slow path before and
not taken, or it is the refetch of a block that the continuity check
refused, in which case it is offered all the same. A squash that keeps the
entry before the oldest uncommitted one, when that one was steered, comes
with such a refusal (``cont_valid_i``) half of the time. ``p1_valid_i`` and
``p1_start_i`` are random in every cycle. In every cycle, squash cycles
included, the bench checks ``uc_lookup_valid_o`` and ``uc_lookup_start_o``
against the lookup rule of :doc:`ftq` ("Path choice"). It counts the blocks
that wait for their tags, the stuck and the refetched blocks offered while
the tags are low, the ready blocks that wait for the slow path and each case
of the rule (the next queued entry, the P2 block, the P1 block, the waiting
block, an empty steer stage and a squash cycle), and fails unless every
count is above zero. Since nothing hits, ``sp_may_valid_o`` must equal the
slow offer in every cycle. Predictor stage P2 never offers a block while the
queue is full, so the bench never drives ``enq_valid_i`` against a full
queue, and the rule's case of a P2 block named while nothing is offered is
left to the proof.

Instruction cache
-----------------

The AXI4 slave serves lines whose contents encode the line address, the half
and a version. The version of a line goes up when the bench invalidates it,
and the version of every line goes up at fence.i, as if the code had been
rewritten. A half in a response must carry a version no older than the one at
the request handshake and no newer than the current one, and its other bytes
must match that version. A fill that was installed although an invalidation or
fence.i should have stopped it is therefore caught by a later fetch. A half
whose version is older than the line's version before the response cycle,
with no fence.i since the request, must come with a kill of its set and
reported way in the response cycle, and ``inval_ready_o`` may only be low in
a response cycle. Two pool lines answer with an AXI error, and their halves
must come back with the error flag.

Lines come from a pool of eight tags in each of the 64 sets, so nothing is
evicted while the pool is in use. A request or FTQ block that crosses a page
continues on a page of the pool. A request whose lines the bench saw
delivered, with no invalidation or fence.i since, must be answered in the next
cycle. The last phase uses more tags than ways and drops this check.

The prefetcher is connected to the probe port and reads blocks from a model
of the FTQ that the bench fills one block a cycle, steers and squashes. P3's
final length follows each block after a random delay and may differ from the
length first written. The model answers the read port as the FTQ
specification gives it, with the final-seen bit and, for a record of the same
cycle, that record's length. The bench checks every
probe and prefetch read against its own view: no read for a line it knows to
be resident or outstanding, no probe of a line that a faulting page or a PMP
bit excludes, no probe in an invalidation cycle, and no line probed twice
within eight probes unless a squash with ``all``, a disable, fence.i or an
invalidation of that line came between. An invalidated line still counts as
one of the eight.
Directed cases count the reads: none for present, in-flight or recently
probed lines, two for a block over two lines, twelve and no more while
responses are held, after which four demand misses still go out. An
invalidation is aimed at a prefetch in flight at each point up to its fill,
and the next demand must read the new version. A chased line is invalidated
once during every one of its fills, and the demand must still be answered
after exactly one read, or after two when a flushed request left a stale
MSHR. When fence.i lands while a demand waits, the line must be read again
and the answer must carry the version after the fence. A block that P3 makes
longer reads both of its lines and one that P3 makes shorter reads one.
After fence.i alone, without a squash, the recently probed lines are read
again, and after an invalidation exactly the invalidated one is.

``fetch_may_valid_i`` is high with every request and, in a random share of
the other cycles, for blocks that go to the fast path. Outside reset,
``fetch_req_ready_o`` may be low only while a request waits or in a cycle
that follows four cycles in which a request could have been accepted (or a
response was given), which is when a waiting fill takes the port. In a
directed case the bench raises ``fetch_may_valid_i`` in every cycle while
eight prefetched lines come in. Each fill must take the port from fetch
after offers alone, and all eight lines must then hit.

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
registers through its port, waiting for ``csr_ready_o``, and keeps its own
shadows with the lock rules. An NA4 write is kept as OFF, and a pmpaddr read
gives bits 2:0 as ones in NAPOT and bits 3:0 as zeros otherwise. The line
check is written from the privileged architecture as byte ranges on these
read values, apart from the RTL's masks and comparators, and every answer's
``pmp_deny0`` and ``pmp_deny1`` are compared with it. The next line is
checked only when a 32-byte block and a straddling parcel from the start
reach it, and the line probes start at offsets 0, 30, 32 and 62. Directed
cases cover each address mode in S, U and M mode, TOR from entry 0 and with
an unaligned top, an NA4 write and an eight-byte NAPOT region, NAPOT
addresses with none to four trailing ones and bit 3 clear and set (1011
reads as 1111 and covers 128 bytes), a TOR entry above a NAPOT entry, one
address read through every mode, two overlapping entries in both orders, a
block into the next page, locked entries (one written as NA4) and the
address below a locked TOR entry ignoring writes and holding M mode, and
reset clearing the locks. The random phases draw a new configuration at
every mode change, with NAPOT addresses that are often not a region size.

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
change nothing, as a steady loop requires. A write always takes the oldest
record that the bench has taken and not yet written, as the update buffer
does, with at most eight waiting, so writes only carry entries that change
something. They never come in a cycle where P1 fires.

The bench keeps its own copy of the ring of recent records. It loads a
record into the check in every cycle (``chk_load_i``) and takes the answer
and decides the push in the next, as the training stages do, so the record
pushed in a cycle takes part in the check of the one loaded with it.
``chk_push_i`` is driven at random, ``chk_meta_o`` is compared in every cycle
with the record brought up to date from the youngest matching records the
bench has seen taken, and ``chk_change_o`` is judged on that record and on
whether its provider entry was taken by another tag since the read (see
:doc:`history`, section "Entries taken since the read"). A directed case
sends twelve copies of one predicted block back to back, as a loop in flight
does. Only the first seven may change anything, and once their records are
written the block must be predicted the same way and change nothing. The
bench ends with a failure unless it saw at least 1,000 P3 blocks with a
tagged provider, allocations, failed allocations, an aging, a slot taken from
the alternate, a move of the use-alternate counter, a check brought up to
date from the ring, a stale record taken and its write dropped, and a record
trained from an allocation.

The reset case uses the fact that the history right after reset is all
zeros. Training writes with the read port idle allocate entries for four
starts on that history in all six tables, and each start must then find its
provider in T5. The bench then resets in the middle of a cycle in which P2
holds one of these hits, P1 waits and an allocation has the write port.
While reset is held it drives lookups, history updates and the same
allocations again, which must all be ignored. A lookup in the first cycle
after reset must miss in every table and report every table free, although
the RAMs still hold the matching tags, and P3 must keep that result through
20 idle cycles. After a second reset and 30 cycles with the read port idle,
two of the starts are allocated again in three tables, and only those two
may hit. The RAM words written during reset are the ones already stored, so
the model stays exact whether the RAM took them or not. P3 outputs are not
checked between a reset and the first P2 fire after it, because the
specification defines them only from a P2 fire on.

The taken-entry case uses the same zero history, on which every table indexes
a start by bits 10:1 XOR 20:11 and tags it by bits 11:1. Start A is allocated
in one table and looked up, so its record holds a hit there, and then the
allocation record of a start B is taken ahead of A's record. Flipping start
bits 1 and 11 gives B the same index with another tag. B then takes A's entry,
A's counter and useful writes must be dropped, and lookups must find B's
entry with its allocation counters and useful 0 and find nothing for A. The
case is repeated with a record of A that changes only the useful counter. When
B allocates the same index in another table, or another index of A's table
(start bit 1 alone flipped), both writes must apply and A must find its
entry trained. When B is A's own block, read before the entry existed and
allocating it again, A must be trained from B's new counters. Each kind is run
for every table, and the expected entries come from the model.

Tagged table
------------

The bench drives one ``cu_tage_table`` as P1 and the training write of
``cu_tage`` would. A read fires with its request, and some cycles request a
read without firing, as P1 does while it waits. RAM writes come in cycles
without a read request. State writes (``StateWrite``, ``StateDec``) and
aging come in any cycle, also in the cycle of a read of the same entry.
Three quarters of the indices come from twelve hot entries, so reads, holds
and writes meet on one entry often.

The model holds the valid bit and useful counter of every entry, the RAM
word of every entry once it has been written, and the registered read state.
The valid bits and counters are cleared by reset and the words are kept. A
read takes the flops as they are in its cycle. Aging halves every counter, a
state write in the same cycle replaces the halved value, and a decrement in
that cycle starts from the value before halving (both as "Aging" in
:doc:`history` states). ``p2_valid_o`` and ``p2_useful_o`` are compared in
every cycle, in reset as well, and again 0.5 ns after reset falls in the
middle of a cycle. ``p2_entry_o`` is compared in every cycle from a read of
an entry whose word is known, so a word that is not captured at P2 shows up
as soon as a RAM write or another read request changes the RAM output.

Directed cases cover 30 cycles after reset with allocations, an aging, a
decrement and read requests that do not fire, in which the read state must
stay invalid with a useful counter of 0. Then a written entry is read and
held over idle cycles, reads of another entry, RAM and state writes of
itself and a RAM write in the cycle right after the fire. A write followed by
a read of the entry in the next cycle, back-to-back reads and a read of an
entry never written follow. The useful counter is written, decremented to 0
and once more, and a decrement of an invalid entry leaves it invalid. Aging
meets a write and a decrement of one entry, a read of that entry, and a
second aging in the next cycle, and a sweep of all 1,024 entries checks every
counter after it. In the reset case, P2 holds a valid entry when reset falls
in a cycle with an allocation and an aging. While reset is held, the entry
is rewritten, decremented, read and aged, and a read in the first cycle after
reset must find it invalid with useful 0 and its old RAM word.

Random traffic runs in three phases of 12,000 cycles on the seeds 101, 102
and 103 (``+seed=1`` times 100 plus the phase number). Each phase resets four
times at a random point of a busy cycle, before or after its rising edge,
drives random reads, writes and agings for one to four cycles while reset is
held, and reads an entry that was valid before the reset in the first cycle
after it. A final reset is followed by 30 cycles without a read and 1,000
random cycles. The bench fails unless it saw at least 100 valid reads with
each useful value, 20 reads of unwritten entries, 100 held cycles over a RAM
write of the held entry and 100 over other read requests, 50 state writes
meeting a read of their entry, 100 decrements at 0, 100 agings (20 with a
write and 5 with a decrement of a counter above 1), 12 resets in traffic and
12 first reads of an entry that was valid before its reset.

The RAM is not reset and its port is not gated by reset, and the
predictor drives no RAM write while reset is held, so the random phases
drive none either. The last case writes a RAM word before a reset and
another word in the first cycle after it, and the reads after reset must
show each word with the entry invalid. Where the specification is silent, the bench assumes that
a read request without a fire changes no output, that ``p2_entry_o`` is
undefined from reset until a read of a written entry, and that a state write
or aging in the cycle of a read leaves the read with the values before it.

Indirect target table
---------------------

The bench stands in for P1, P2 and the training stage of ``cu_pred`` around
``cu_ind``. Set and tag come from a block start and a path history as the
next-fetch predictor document gives them, written bit by bit. The bench
first compares ``ind_set`` and ``ind_tag`` of the package with them on
20,000 random values, and checks that for one start all 65,536 paths give
different pairs of set and tag. Contexts (a start and a path) are drawn
from six sets that hold seven contexts each, so that ways are replaced all
the time, and from 24 contexts anywhere.

The model holds the valid bit, confidence counter and RAM word of every way.
A lookup is decided from the model in the cycle P1 fires, because no write
can come in that cycle, and ``hit_o``, ``hit_way_o``, ``hit_fall_o`` and
``hit_target_o`` must show that result in every cycle from the next one until
P2 leaves. While P2 waits, P1 keeps reading its own or other sets without
firing, and training writes land, sometimes on the entry that P2 holds.

A training check is compared in every cycle with ``chk_i.valid`` set:
``chk_write_o`` always, and ``chk_way_o`` when a write is due. Counter
changes reach the model in cycles with ``chk_apply_i``. A write that a
check asks for is queued as the update buffer would queue it, its way is
claimed for later checks of the same set, and it lands in a cycle in which
P1 would not move, or steals a cycle when more than six wait and now and
then before that. One check in
eight also claims a random way, as a record the bench does not model would.
Checks come from recent lookups with the hit and way they saw, from contexts
that were not looked up, and now and then with ``valid`` low, which must
change nothing.

Directed cases cover a lookup in the first cycle after reset, all four ways
of a set written and read back with tags that miss and a ``fall`` entry, a
hit held for eight cycles while P1 reads other sets and the held entry is
rewritten, a write followed by a lookup of the same entry in the next cycle,
a write in the compare cycle of a lookup of the same entry (P2 must show the
entry as read, whether it hit or missed), and the replacement rules: claimed ways skipped, the lowest
way at confidence 0, saturation at 3, a way at 3 that survives three
conflicting misses and goes on the fourth, wrong hits counted down and then
rewritten, and a decrement that stops at 0. Two ways with one tag must give
the lower way, and once that way is replaced the tag must miss, which shows
that the lookup cleared the higher copy.

Random traffic runs in three phases, each seeded again with one, two and
three times the run's seed (101, 202 and 303 in the test list), first with
P2 stalling 30% of the cycles and then 70%. Between the two halves of
each phase the bench resets in the middle of a cycle in which P2 holds a
hit, and for one to three cycles in reset drives writes to way 0 of that
set, counter changes and lookups. ``hit_o`` must stay low in reset. After
it, a lookup in the first cycle must miss, and a miss in that set must
choose way 0, which it would not if the write in reset had been taken. A
plain reset with a lookup in its first cycle follows the last phase. The bench fails unless it saw at least
1,000 hits and 1,000 held hit cycles, new ways, ways replaced at confidence
0 and after a wrong hit, decrements of a whole set, misses with claimed ways
and a cleared duplicate.

Where the specification is silent, the bench assumes that ``hit_o`` is low
from reset until the first compare after it, that a duplicate is cleared by
the end of the cycle after the compare (checks of that set are not compared
until then), that a decrement of a whole set includes claimed ways, and it
never sends a counter change and a write of the same set in one cycle.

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
are compared in every cycle, and every valid lane field by field.
``blk_ready_o`` must be high exactly when S1 has a free entry. The model
keeps the blocks that were taken while the cache port was busy, and
``ic_req_valid_o`` is compared in every cycle with the request it expects: a
re-request first, then the oldest held request, then the offered block. A
request's fields are checked at its handshake.

In one of ten cycles in which the bench has a block to steer, it offers the
block to the fast path alone (``blk_may_valid_i`` without ``blk_valid_i``).
``ic_req_may_valid_o`` is compared in every cycle with the request S1 would
then make: high with every request, and for such a block when S1 has a free
entry and no held request, its start does not fault and no squash or flush
comes.

About one block in seven waits in S2 for one to three cycles behind an
older block that has not allocated. The bench then drives
``alloc_next_ptr_i`` one entry behind the block and ``alloc_ready_i`` low,
and expects no early redirect. In half of these waits the older block is a
fast-path block that allocates in the last cycle of the wait with
``fast_end_valid_i`` and a last instruction that straddles into the S2
block, so the block's outcome is that of entry parcel 1. This is skipped
when the S2 block's start page faults or its start line is denied, because
the straddling instruction would have faulted there.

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

The random traffic also cancels blocks. About one provisional block in twelve
is a P2 offer that the FTQ did not enqueue, so the bench raises
``offer_cancel_i`` for it in the next cycle and offers the same block again
under the same pointer from that cycle on. On one final record in ten the
micro-op cache keeps the block and the bench raises ``cancel_valid_i`` in the
record's cycle. Some blocks are offered a cycle before the record of the
block ahead, so both cancels come in one cycle. A cancelled block leaves the
model at once, and ``ic_flush_o`` is expected when its request is still
outstanding without a response. The entry behind a cancelled head reaches S2
one cycle later, as in S1. In three of ten squash cycles with a free entry,
the bench also offers a P2 block under the next pointer, which S1 must drop
on arrival, and raises ``offer_cancel_i`` for it in the next cycle. The
bench fails unless blocks were taken with the request held behind a busy
cache, a re-request and another held request.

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
block is made, looked up by FTQ index and registered at
``tage_chk_load_o``, as ``cu_tage`` does. The metadata it returns is the record's own with the base counters
changed by the FTQ index, so a direction write must carry the returned
metadata, not the entry's. The indirect table never asks for a new target,
so no record may write it. Its training is left to the top-level tests.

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
soon after it was written. A start whose entry changed in the phase comes
back only while fewer than six records have entered since the record of
that change, so that record is surely still in the eight-entry buffer. Each phase ends with ``p1_idle_i`` held high until
no write comes for 24 cycles, and then every pool start is compared with
the model, including that a start sits in at most one way. Between those
ends ``p1_idle_i`` is low all the time, some of the time or almost never,
and phases of up to 13 records make the buffer steal cycles. ``p1_fresh_i``
is high in a random 15% of cycles, and a steal in such a cycle fails the
bench.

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
instructions and an AMO at parcel 15). The last of them runs after the random
traffic, so it leaves every seed's stimulus as it was. It puts an AMO at
parcel 15 in front of a window that holds its own line from parcel 0, in a
low and a high window of two pages, and offers blocks that end at the straddle
(a hit with both halves of the AMO) and one that reaches past it (a miss).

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
* the early redirect of the F2 block, which must not be raised while the
  bench keeps ``alloc_next_ptr_i`` on an older block (for one to three
  cycles after about one block in seven becomes the oldest),
* the cancel of a provisional block whose final range is covered, in the
  cycle of its P3 record or the next, and no cancel or allocation after a
  bounce,
* every tag read answer (valid bits and tags), that grants exclude each
  other, that a grant over a lookup that needs the arrays comes only after
  seven cycles of waiting, that a request is granted within seven cycles
  and at once in a free cycle, that no request is granted in the two cycles
  after a squash with ``all``, and that ``touch_o`` names the ways a block
  read (a line write may also wait in a cycle where a block without a
  fault is offered, ``fast_ready_o`` is high and a valid way of the write's
  bank matches the block's window in a held row, so that the write grant
  need not wait for the fast-path handshake),
* that every valid output is low during reset (ready outputs are free there,
  as the interface specification allows inside the block).

The arrays hold the rows of the last read, and each bank keeps a hold copy
of one row, so a lookup of held rows needs no read and a fill may be granted
in that cycle. The bench tracks per bank the read row, which a fill access of
the bank ends, and the hold row. A hold copy takes the read row of the
offered block in every cycle with a block offered, and a fill write of its
row ends it from the next cycle, even in the cycle of a capture. A lookup
counts a hold copy as holding its row only when the copy does not capture in
the same cycle, because the capture replaces the copy by the read row, which
counts on its own. The bench expects ``tags_ready_o`` low for a block whose rows are not held in both
banks, and the hits of a ready block are checked against the lines of its
rows whichever copy holds them. Such a block waits in the steer stage and is
looked up again. Where the specification leaves the read open (lookups while
the cache is disabled, or the other bank of a lookup lost to a grant) the
bench keeps, per bank, the set of rows that the read registers may hold, and
likewise for the hold copy after a capture from such a bank. It accepts
either answer for a row in such a set until the bank is read or taken by the
fill port again, and a ready block tells it that both rows are held.

Lookups follow the FTQ's rule (:doc:`ftq`, "Path choice"): while a block
with ready tags waits, the lookup names the block after it. A quarter of the
random phases name the waiting block again instead, a sequence that the
cache must serve too, and a third of them keep the slow path busy (ready in
40 % of the cycles), so that ready blocks wait. Random traffic runs 24,000 cycles on seed 1: provisional blocks with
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
a fill under continuous lookups, and the entry parcel after a squash. Three
directed cases cover the hold copies, with the slow path held busy:

* a provisional block with ready tags waits while the lookup reads the next
  block's rows, then goes to the fast path as a final block from its hold
  copies, and its allocation is checked lane by lane,
* a final block that is only partly cached waits while a fill reads the tags
  of its row and must stay ready, then the fill writes a line into that row,
  and ``tags_ready_o`` must fall, the block is looked up again and must hit
  the new line in full,
* two blocks in a row in the same window pair, where the lookup of the
  second needs no read and a waiting tag read must be granted.

The bench counts mismatches, stops after ten, and fails unless it reached
each of its cover points, among them a ready block and a hit served from a
hold copy, a hold copy kept over a tag read, one lost to a write, a write in
the cycle of a capture and a grant in a lookup of the same window pair. The
bench accepts a write wait for a hit in either window of the offered block,
even one that the block does not reach, so a write held back by such a
window is not caught. The test list runs seed 1, and ``+seed=N`` picks
another. Seeds 2 to 13 were also run by hand with the present RTL and pass.

Early redirect arbiter
----------------------

``unit_early_arb`` drives the arbiter between predecode's and the fast
path's early redirects, which registers each redirect that the cycle's squash
leaves alive and passes the older one a cycle later. Its only state is those
registers, so the bench has no directed or reset cases. It is
a bench of its own because at the top level both paths raise only for the
next block to allocate, so the two redirects never meet in one cycle there,
and ``CoverBoth`` and ``CoverFastOlder`` are reached by this bench alone. The
``early_order`` rows drive the top-level case closest to it, a fast block
that waits while the slow block after it reaches predecode, with heavy
back-end stalls (see :doc:`verification`). The bench drives 20,000 random
pairs of distinct blocks at most 47 entries apart, on either side of a wrap
of the FTQ index, with each port valid three times in four. In one cycle in
three it also drives a squash that keeps one of the two blocks, a random
block of the window or none of them. While a redirect is passed on, it
squashes as recovery does, keeping at most the older raised block. It
expects in the next cycle the older block by FTQ order among those older
than the kept block, with every field passing through. It fails unless each
of both kept with the fast block older, both kept with the slow block older,
slow only, fast only, a raise dropped by the squash, a raise of exactly the
kept block and pairs across a
wrap was reached at least 100 times. The seed is not used.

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
       the prefetcher read port on a random live entry in every cycle,
       including its final-seen bit and a final record of the same cycle;
       resolve writes; cumulative and repeated commits; the training record
       and the return-stack commit port from the resolve record or the
       predicted taken slot, with training back-pressure; blocks that wait
       while ``uc_tags_ready_i`` is low, and blocks kept on the slow path or
       fetched again after a continuity refusal that do not;
       ``uc_lookup_valid_o`` and ``uc_lookup_start_o`` in every cycle
       against the lookup rule, with a random P1 block; the P2 offer to
       both paths or to the slow path alone (cache disabled, refetch,
       fault) with random ``fast_ready_i``, P2 blocks held for a busy path
       or a full queue, P2 blocks that are not enqueued, and
       ``offer_cancel_o`` in every cycle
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
       saturated counters; ``chk_meta_o`` against the ring model, and copies
       of a block in flight that stop changing once their steps are made;
       writes in the order records were taken; provider and useful writes
       dropped when an allocation of another tag took the entry since the
       read, trained from a newer allocation of the same tag, and applied
       beside an allocation of the same index in another table or of another
       index; a reset while P2 holds a tagged hit and a write
       has the port, with lookups, updates and writes ignored in reset, then
       a lookup in the first cycle after it that misses every table, and
       lookups after a stretch with the read port idle that hit only the
       entries written since
   * - ``unit_tage_table``
     - ``p2_valid_o`` and ``p2_useful_o`` in every cycle, in reset and
       from reset until the first read; ``p2_entry_o`` from every read of a
       written entry, held over idle cycles, read requests that do not fire
       and RAM writes; state writes, decrements down to 0 and not below,
       RAM writes, aging of every entry with a write or decrement of one
       entry in the same cycle; resets in mid-traffic with traffic ignored
       in reset; a read of a formerly valid entry in the first cycle after
       reset; RAM writes before and right after a reset
   * - ``unit_ind``
     - ``ind_set`` and ``ind_tag`` against the specification; hit, way,
       ``fall`` and target in every P2 cycle; a hit held while P2 waits, P1
       reads other sets and the entry is rewritten; a write and a lookup of
       one entry in consecutive cycles in both orders; victim order, claimed
       ways, confidence up and down with saturation, set decrements, a wrong
       hit rewritten; a duplicate tag cleared by a lookup; ``chk_write_o``
       and ``chk_way_o`` on every valid check; ``hit_o`` low in reset;
       resets in mid-traffic with writes, counter changes and lookups
       ignored in reset; a lookup in the first cycle after reset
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
       with and without ``all``; offer cancels and micro-op cache cancels,
       alone and in one cycle, with the flush of an outstanding request and
       a copy of the cancelled block taken in the cancel cycle; the ready
       from occupancy alone, requests held in S1 while the port is busy,
       and P2 offers dropped on arrival in a squash cycle
   * - ``unit_uc``
     - hit outputs of every offered block, at every parcel offset, across
       two windows and page ends, with the entry parcel; allocation, all 17
       lanes, end record and event of every fast-path block; cancel and
       bounce of provisional blocks; a straddle from parcel 15 into a
       window whose own line starts at parcel 0; chains, appends, clashes
       and least recently used chains as the fill unit places them; owner
       and straddle kills, fence.i and the enable bit, each against a write
       of the same cycle; tag read answers, grant exclusion, the seven-cycle
       limit and lookups lost to a grant; ``tags_ready_o`` from the read
       rows and the hold copies, with a waiting block ready and hit from its
       hold copies, a hold copy kept over a tag read and lost to a write of
       its row, and no read for a lookup of the same window pair;
       ``touch_o``; reset under traffic with lookups of window 0 and of an
       all-ones tag in the first cycle after it
   * - ``unit_early_arb``
     - the registered winner and its fields against FTQ age for both, either
       and neither redirect valid, on both sides of an index wrap, with raises
       dropped by a squash or by keeping exactly their block
