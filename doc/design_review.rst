Design review
=============

The architecture was reviewed before design work by reading it against the
requirements. Each finding below was worked through as a concrete case. The
table gives the case, its severity, the fix now in the design (or the reason
for none) and the test or run that covers it. A second review of the plan
added the cases marked "second review". Tests are named as in
``dv/tests/testlist.txt``. A test named here passes unless the row says it
is in the known issues (``dv/tests/known_issues.txt``).

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Override after steer. Block A is steered at P2 on the micro-BTB's range
       [X, X+8). At P3 the final prediction widens it to [X, X+32), but the
       fast path still holds [X, X+8), so X+8 to X+28 are lost or refetched
       forever.
     - high
     - The path is decided on the final range. Dispatch at P2 is provisional
       and P3 confirms it. The slow path takes the final range from the P3
       record in the next cycle. A provisional fast-path block is also on the
       slow path, which keeps it when its final range is not covered.
     - Slow path: the random top-level tests, which override in both
       directions, and ``unit_predecode`` (provisional blocks whose final
       range needs another half-line). Fast path: assertions in ``cu_uc_read``
       (only final blocks leave F1) and ``uc_switch``, whose overrides meet
       provisional fast-path blocks.
   * - Steer on the micro-BTB guess. After a redirect to X, which the micro-BTB
       does not hold, P1 guesses [X, X+32). A cached chain ends at the real
       branch at X+12, so coverage fails and a micro-op cache hit takes the
       slow path, against the limit of 6 cycles.
     - high
     - Provisional dispatch goes to the fast path whenever the cached lines
       cover the block's first instruction. P3 decides on the final range.
     - Built (``hit_first_o``). The redirect-latency measurement on micro-op
       cache hits is not run yet.
   * - Fast-to-slow switch. A fast block dispatched at t leaves at t+3 and a
       slow block dispatched at t+1 leaves at t+7, three bubbles against one.
     - medium
     - The slow path from dispatch to delivery is four cycles: cache read, way
       select and align; predecode and allocate; decode and write; deliver.
     - ``perf_redirect`` measures a redirect to the first micro-op on cache
       hits. ``uc_switch`` counts the bubbles of every switch in both
       directions and fails above one.
   * - Uncompressed 17-instruction loop. Seventeen 4-byte instructions need
       three 32-byte blocks, 5.67 micro-ops a cycle.
     - medium
     - None. The 32-byte block and one prediction a cycle are the
       requirements'. The kernel suite runs compressed and uncompressed
       loops and reports every figure; a figure below 6.0 is a listed miss.
     - ``uc_norvc17`` (5.67 micro-ops a cycle, bounded as the row says) and
       ``uc_norvc12`` (6.00, passing).
   * - Window ranges replace each other. A loop branches over part of window
       W; two fills of W replace each other's chain, so neither stays
       resident.
     - medium
     - A window may hold several chains in its three lines. Only a chain that
       overlaps a fill with different instruction starts is replaced.
     - Lookup built (several chains per window, lines checked disjoint by
       assertion). ``uc_two_entry`` checks that such a loop becomes fully
       resident after warm-up.
   * - Return-stack slot reuse. Function g calls a leaf 40 times; commits free
       every speculative slot and the 32nd call overwrites g's return.
     - medium
     - Speculative entries older than the oldest uncommitted push are never
       read. A pop below them continues in the committed stack at the
       checkpointed depth.
     - ``ras_calls40``, ``ras_overflow`` and the unit bench of the return
       stack.
   * - Tag fill without write mask. Two fills to one set, ways 2 and 6, with
       8-way tag words: the second write restores way 2's old tag.
     - high
     - Tags are stored one way per word and split by set parity, so a fill is
       one write per copy.
     - ``unit_icache`` back-to-back fill case; random top-level tests with
       out-of-order AXI responses.
   * - Prefetch on an unknown path. Blocks ahead of steer have no path yet, so
       a prefetcher that takes only slow-path blocks prefetches nothing
       behind a demand miss.
     - high
     - The prefetcher takes every block at its pointer and filters resident
       lines through the probe port.
     - ``unit_icache`` prefetch cases (blocks from the FTQ model filtered
       and read while demand misses wait) and ``prefetch_behind_miss``
       (lines of blocks queued behind a demand miss are requested before that
       miss returns).
   * - Fault on an unreached page. Block [0x1FF0, 0x2010) with page 0x2000
       unmapped; the code at 0x1FF0 ends with ``j back``, but the whole block
       became one fault.
     - high
     - Fault status per page (and per line for PMP). The slow path delivers
       instructions up to the first one with a byte in a faulting part, then
       its fault micro-op.
     - ``fault_unreached_page``, ``fault_straddle_second_half``,
       ``fault_page_end`` and the same cases in ``unit_predecode``.
   * - Fill unit after fence.i. ``L: I; sw over I; fence.i; j L`` leaves the
       old I pending in the fill unit, which writes it after fence.i.
     - high
     - Fence.i drops the fill unit's pending windows, and a clear wins over
       a write in the same cycle. The plan also dropped them on every
       back-end redirect. That was removed, because a loop whose back edge
       mispredicts on every pass then never filled its last window, and a
       pending window holds correct decodes of bytes that kills still
       guard.
     - ``uc_fencei`` (fence.i with micro-op cache hits in flight, checked
       through inclusion, because the testbench does not model code that
       rewrites itself) and ``unit_uc_fill`` (fence.i against pending
       windows).
   * - satp write without retranslation. Blocks translated under Bare before
       the write keep the old physical address and the expected page fault
       never comes.
     - high
     - The back end redirects to the next instruction after a write to satp
       or a PMP register, so younger blocks are translated again. The
       interface specification states the rule.
     - ``satp_write``.
   * - Second review, case 1. The fast path never checks that a
       predicted-taken slot holds a branch, so a stale BTB entry from another
       process makes an add end the block and code is skipped.
     - high
     - When micro-ops are selected on the fast path, a predicted slot must be
       a control transfer of its type at an instruction start; otherwise the
       block ends there with the same early redirect as predecode. The slow
       path already checks this.
     - Slow path: ``unit_predecode`` (false slot, slot at a parcel that is
       not an instruction start, slot of the wrong kind). The fast path runs
       the same check (``cu_pdcheck`` in F2), and ``uc_two_spaces`` runs two
       address spaces at one virtual address.
   * - Second review, case 2. A block of 15 compressed instructions whose
       last parcel starts an AMO holds 17 micro-ops, but the fast path and
       queue write were sized for 16.
     - high
     - Blocks and windows are sized for 17 micro-ops (``MaxBlockUops``).
     - ``amo_17_uops`` and ``unit_predecode`` (the 17-micro-op block),
       ``unit_uopq``. The fast path reads and writes 17 lanes, and
       ``uc_amo_17`` hits that block in the cache.
   * - Second review, case 3. An Sv48 512 GiB leaf installed as two 1 GiB
       entries; sfence.vma by the address of one leaves the other.
     - high
     - Entries made from a 512 GiB leaf are marked, and an address-based
       fence compares only address bits 47:39 for them.
     - ``unit_itlb`` (512 GiB leaf removed whole by a fence naming one
       piece, and what every kind of fence must leave).
   * - Second review, case 4. A provisional fast-path dispatch whose final
       range is not covered restarts on the slow path two cycles late, two
       bubbles against one.
     - medium
     - A provisional fast-path dispatch also starts the instruction cache
       read, and P3 keeps the path that the final range selects.
     - Built: the block goes to both paths and the cache cancels the slow
       path's copy when P3 confirms coverage. ``uc_switch`` measures the
       switch and ``uc_redirect_latency`` the latency after redirects to such
       blocks.

Timing review
-------------

The first joined timing of the whole design (``make synth-units``, see
:doc:`synthesis`, "Run record") was read in the same way, as cases that
break the clock rather than the function. The fixes changed no budget of the
plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The lookup of the next block's micro-op cache tags followed the steer
       handshake. The offered block's tag compare and coverage chose its
       path, the choice fired the steer stage, and the fired pointer chose
       the rows that the tag arrays read for the next cycle, all in one cycle
       through the FTQ, the micro-op cache and the fill unit. The joined
       netlist missed 2,778 ps by 2,991 ps on this loop.
     - high
     - The FTQ names the next lookup before any handshake: the block after
       the offered one once the offered block has its tags (or is forced to
       the slow path), and otherwise the offered block again. Each bank of
       the cache keeps a hold copy of the offered block's tags, so a waiting
       block stays ready while the next one is read. The compare runs per
       bank and only its results are put in window order. A line write waits
       on an offered block's hit in its bank instead of on the fast dispatch.
     - ``unit_ftq`` and ``unit_uc`` (lookup choice, hold copies, write wait),
       the FTQ properties ``LookupAfter`` and ``LookupNext`` in
       ``make formal``, the ``uc_*`` delivery and latency tests, and the
       joined timing (:doc:`synthesis`, "Results").
   * - The ITLB translated the block at P2 from ``satp`` and the PMP
       registers, and a provisional dispatch carried the answer on through
       the steer bypass, the slow path's request and the cache's fill choice
       into the fill unit's record in the same cycle (-361 ps).
     - medium
     - The ITLB searches and checks PMP at P1, as the plan's stage table
       has it, and answers P2 from registers. The fill unit checks a record
       against the kills of its allocation cycle one cycle later. An ITLB
       miss now costs one cycle more.
     - ``unit_itlb``, ``unit_uc_fill``, ``satp_write``, the ``paging_*`` and
       ``pmp_*`` tests, and the joined timing (:doc:`synthesis`,
       "Results").
   * - The register unit drove ``csr_ready_o`` from ``rst_ni``, and the top
       gated eight valid and ready outputs with ``rst_ni``. Before placement
       the reset net reached about 186,000 flops unbuffered, so it sat in
       port-to-register paths. The joined netlist showed ``csr_valid_i`` to
       ``csr_resp_o`` at -2,547 ps through one inverter of 3,481 ps.
     - high
     - Every ready output comes from a flop that reset clears and that the
       first rising edge with ``rst_ni`` high sets, every valid output from
       flops that reset clears, and no output is gated with ``rst_ni``. The
       first cycle of each port after reset is given in
       :doc:`interface` ("Clock, reset and build options").
     - ``reset_alone``, ``reset_from_time_zero``, ``reset_mid_traffic``,
       ``reset_first_access``, the top's ``QuietInReset`` property and the
       joined timing (:doc:`synthesis`, "Results").
   * - The micro-op cache's hit chose the steered block's path, the slow
       path's request followed the choice, and the instruction cache's fill
       yielded to that request's handshake. In one cycle the hit reached the
       fill choice and from there the LRU state, the valid bits, the kills
       into the micro-op cache's valid bits and the fill unit's window queue,
       and the MSHR's completion (-1,577 ps).
     - high
     - The FTQ raises a second offer before the path choice, which the slow
       path's request stage turns into a possible request. An installing
       fill waits while a request is possible, whether or not it comes, and
       still takes the port after four refused cycles. The offer is an
       over-approximation of the real request, and assertions check it. The
       review's suggestion (send every block down the slow path and cancel
       it) was not taken, because the cancel flushes the request stage and a
       fast-to-slow switch would cost a second bubble. The data banks and the
       demand register's fields follow the possible request as well, so only
       the register's two valid bits wait for the real one (:doc:`icache`,
       "Fill choice").
     - ``unit_icache`` (a fill waits on offers alone), ``unit_ftq``,
       ``unit_predecode``, the FTQ properties ``MayValid`` and
       ``OfferMayValid`` in ``make formal``, ``uc_switch``, ``perf_redirect``,
       the ``uc_redirect_*`` and ``inval_*`` tests, and the joined timing
       (:doc:`synthesis`, "Results").
   * - The micro-op cache's F2 micro-op count fed the queue's fast-path ready,
       which fed back into the cache's read advance and the data macros'
       enables in the same cycle (-1,140 ps in the joined netlist).
     - high
     - The fast path's ready waits for room for 17 micro-ops and never reads
       the count. A fast block's lanes are written and marked filled
       without the count, and the kept-block table is written a cycle late,
       so the count only feeds the tail.
     - ``unit_uopq``, the queue's formal properties (``FastProgress``) and
       every top-level test with the micro-op cache.
   * - With the fast path's ready fixed, predecode's micro-op count ran
       through the queue's slow-path ready into predecode's S2 advance, the
       fill unit's block records and the decoders' count (-214 ps in the
       joined netlist).
     - high
     - The slow path's ready also waits for room for 17 micro-ops, and a
       slow block clears the filled marks of the same 17 entries.
     - ``unit_uopq``, the queue's formal properties (``AllocProgress``) and
       every top-level test.
   * - Laid out alone (``make pnr CU_UNIT=cu_predecode``), predecode's S2
       drove the allocation record, the decoder lanes, the early redirect
       and the fill record from one cycle of logic without a register, and
       with the 833 ps output delay it missed by 514 ps at WC after clock
       tree synthesis. The micro-op count added up the instructions parcel
       by parcel behind the chain that finds the cut.
     - high
     - Predecode runs its checks in the second half of S1, for both entry
       parcels, and registers the outcomes beside the S2 block, so S2 only
       picks one (:doc:`slow_path`, "Check ahead of S2"). No stage is
       added.
     - ``unit_predecode``, and the unit timing of ``cu_predecode``
       (:doc:`synthesis`, "Results"), in which it meets its port delays
       alone. The unit is above the cell limit of a layout (:doc:`layout`,
       "Units not laid out"), so it is not laid out.
   * - The steer chain. The FTQ's steer pointer selected the offered block
       out of the 48 entries, the micro-op cache compared its tags with that
       block, and the hit chose the path and moved the steer pointer, F1,
       the slow path's request, the aligner and the fill unit's collector in
       the same cycle. The joined netlist missed 2,778 ps by 912 ps on this
       chain after two RTL attempts (best figures -912 ps into the steer
       pointer, -764 ps into F1's slot bases, -648 ps into the instruction
       cache's demand register).
     - high (clock)
     - The steer stage is restructured. The FTQ keeps the entry at the steer
       pointer in a steer head register with a final bit, and the micro-op
       cache compares its tags against its own copy of the offered block's
       compare fields, loaded at the same edge. F1's data registers load
       whenever F1 can take a block, and only its valid bit follows the
       handshake.
     - ``unit_ftq``, ``unit_uc``, the ``steer_*`` rows and every top-level
       test with the micro-op cache, and the joined timing
       (:doc:`synthesis`, "Results").
   * - Head steered on a guessed range. A P2 block is not taken for one cycle
       because the fast path's ready is low and becomes the head. In its P3
       cycle the main BTB shortens it from [0x1000, 0x1020) to
       [0x1000, 0x1010), but the head register still holds the guess and
       sends it fast, so 0x1010 to 0x101E are delivered twice, or the
       continuity check refetches the next block forever.
     - high
     - The head register carries a final bit. A head without its registered
       final record is dispatched as provisional, and the record reaches the
       paths in the cycle after the dispatch (the FTQ registers a record that
       arrives in the dispatch cycle). No path merges a record in the cycle
       it takes a block.
     - ``steer_shorten``, ``steer_shorten_burst``, ``steer_alternate`` and
       ``steer_alternate_burst`` (overrides under back-end stalls, with the
       testbench's final-range check), and the FTQ assertions
       ``SteerFinalRange``, ``NoFinalInSteerCycle`` and ``LateFinalFollows``.
   * - Tags held across a fill. The lookahead reads the next block's row in
       bank 0 while the fill unit writes way 5 of that row with another
       window. The next cycle's compare hits way 5 on the stale tag and reads
       the new window's micro-ops under the old block's PCs.
     - high
     - Valid bits are read live in the compare cycle, and a fill write to a
       row whose tags are held invalidates the held copy, so the row is read
       again. Fills are held off only by a read of the same macro or row,
       with the wait limit.
     - ``steer_set_fill``, ``steer_set_fill_burst``, ``steer_kill_inval_held``,
       ``steer_evict_held`` and ``steer_fencei_held``, and ``unit_uc``.
   * - Compare split across two units. The head register sits in the FTQ and
       the tags in the micro-op cache, so the compare and coverage (about 1.3
       to 1.6 ns) lie on a path straight through one unit, which the port
       delays leave about 1,062 ps.
     - high (clock)
     - Both operands are registers of the micro-op cache for a queued head.
       A block offered in its P2 cycle took its translation and range from
       the predictor's P2 registers, which left a path from the cache's
       inputs through the compare to its hit outputs until the head's
       outputs got a compare of their own (see Review of the P2 offer's
       RTL).
     - ``cu_uc`` timed alone with the port delays (:doc:`synthesis`,
       "Results").

Review of the P2 offer
----------------------

The joined timing still missed the clock on a block offered in its P2
cycle after two attempts on the steer head structure, so such a block is now
offered to both paths from registers and steered by its registered compare
in the next cycle. The change was read against the requirements and the plan
in the same way before it was built.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Final range late in F1. A redirect at cycle 0 goes to resident block
       A, which is offered at 2 and sits in F1 at 3 while P3 forms its final
       range late in that cycle. A count and prediction check that need the
       final range before F2 are registered at 4, F2 allocates at 5 and the
       first micro-op leaves at 6, on every fast P2 block, with no margin.
     - high (target)
     - F1 forms the coverage, count and check for every end that P3 can
       choose (after either slot, the fallthrough, start + 32) from the BTB
       entry that P2 returned, and F2 and the slow path select among them
       with the registered final choice.
     - ``uc_redirect_latency`` and ``uc_redirect_branchy`` at the limit of 6,
       ``offer_final_range`` and ``offer_lengthen`` (P3 shortens, keeps and
       lengthens P2 blocks), and ``unit_uc``.
   * - Fill over a registered compare. P2 block X registers a hit in way 5
       of row R at cycle 2. A fill that has waited its limit takes the arrays
       at the P2 edge and writes way 5, so X's data read of that macro does
       not happen, and at 3 F1 selects way 5 and delivers another window's
       micro-ops under X's PCs.
     - high
     - A fill write to either row between a P2 block's tag read and its data
       read marks the registered compare stale. F1 drops the block and the
       slow path keeps its copy.
     - ``race_p2_fill``, ``race_p2_evict``, ``race_p2_inval`` and
       ``race_p2_fencei`` with their ``_burst`` rows, the assertions
       ``ReadSinceTags`` and ``P2ReadUnchanged``, and ``unit_uc``.
   * - Guessed range limits the rows. A redirect goes to byte 20 of a window,
       the micro-BTB guesses an end at byte 28, and P3 lengthens the block
       into the next window, which is resident. Only the first window was
       compared and read, so the block goes down the slow path and adds a
       switch.
     - medium (target)
     - A P2 block compares and reads the rows of its start window and of the
       next window whatever its guessed range. The two rows lie in different
       banks.
     - ``offer_lengthen`` and ``offer_lengthen_burst`` (every block from the
       micro-op cache), and the path-switch measurement of ``uc_switch``.
   * - Seventeen micro-ops on the fast path. The plan's micro-op cache
       section selected up to 16 micro-ops while a block holds up to 17, so a
       cached block of 17 would lose the AMO's second micro-op.
     - medium
     - The fast-path selection, F1's placement and the queue write are sized
       for 17.
     - ``uc_amo_17``, ``uc_amo_17_burst``, ``uc_amo_17_redirect`` and
       ``uc_amo_17_redirect_burst`` (the 17-micro-op block hit on the fast
       path).
   * - P2 offer without FTQ room. 30 blocks in the back end and 18 queued
       fill the FTQ while both paths are idle. A valid P2 block would be
       dispatched with no entry, under the oldest entry's index.
     - medium
     - The P2 offer valid includes the FTQ's registered room.
     - ``steer_ftq_full``, ``offer_ftq_full`` and ``offer_ftq_full_burst``, and
       the FTQ property ``P2OfferRoom`` proved unbounded in ``make formal``.

Review of the integrated design
-------------------------------

A read of the integrated RTL against the specification found the faults
below. They concern function rather than the clock.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An NA4 region, or a NAPOT region smaller than a line, was widened by
       the checker to the whole 64-byte line, so S and U mode could execute
       up to 60 bytes that software did not name, and a read of the
       registers did not show the region that was checked.
     - high
     - The register unit legalizes PMP writes for a grain of 64 bytes. A
       configuration byte written with NA4 stores OFF, and pmpaddr reads
       back with bits 2:0 set in NAPOT mode and bits 3:0 clear in OFF and
       TOR mode. The checker sees exactly the value that is read back.
     - ``csr_regs`` and the ``pmp_*`` tests, ``unit_itlb``.
   * - The specification said which micro-ops a micro-op cache hit steered
       before and after an invalidation's handshake cycle delivers, but not
       one steered in it. The stricter line checker took the gap as "new
       micro-ops only" and ``random_calls_3`` failed: entry 18 was steered
       in the handshake cycle of its line and delivered the old micro-ops.
     - low
     - The gap is closed in the specification, in line with the instruction
       cache, whose read accepted in the handshake cycle may deliver the old
       bytes. The kill clears the window's valid bits at the end of that
       cycle, and the tag compare of the same cycle reads them before.
     - ``random_calls_3`` and the line checker, which now allows exactly
       that cycle for micro-op cache hits.
   * - A block reads its TAGE provider entry at prediction and writes it at
       commit. When an older committed block allocates that entry for
       another tag in between, the provider or useful write puts the old tag
       back and undoes the allocation.
     - medium
     - The ring of recent records in ``cu_tage`` now holds allocations and
       drops as well. The youngest record that wrote the same table and
       index decides: another tag drops the block's counter and useful
       writes, and the same tag makes the block train from the values that
       record left. An allocation that has already left the eight-record
       ring is still undone, which costs an allocation and nothing else.
     - ``unit_tage`` (an allocation and a stale provider write on one entry,
       and on other tables and indices), the assertions
       ``KeptWriteFollowsRing`` and ``DroppedWriteLeavesEntry``, and the
       ``tage_*`` accuracy tests.
   * - The prefetcher kept its own copy of the FTQ's final-seen bits with its
       own tail tracking. The copy was set by every P3 record, also one that
       the FTQ drops for an entry that is no longer live, and relied on the
       tail moving one entry per enqueue, so it could drift from the FTQ's
       bit. No failure was seen.
     - low
     - The FTQ's prefetcher read port returns the entry's own bit and the
       final length, with a record of the same cycle merged before the read
       mux. The copy, its tail register and the prefetcher's final-record
       ports are gone.
     - ``unit_ftq`` (the port is checked every cycle), the FTQ properties
       ``PrefetchFinal`` and ``PrefetchLength`` in ``make formal``,
       ``perf_prefetch`` and ``prefetch_behind_miss``.
   * - A block ended with an AMO at parcel 15 that straddled into the next
       window, and that window held a line of its own from its parcel 0. The
       fast path's parcel rebuild merged that line's first parcel into the
       AMO's high half, the crack bit was lost, and the block allocated one
       micro-op too few (seeds 1059, 1065 and 1084 of ``unit_uc``). With
       real bytes the crack cannot flip, but a compressed instruction is
       stored expanded, so the merge could still change a ``jal`` target
       bit or the return hint of a ``jalr``.
     - high
     - When a line of the first window straddles, span parcel 16 is rebuilt
       from the straddle's high half alone. No covered block uses the other
       line. The choice uses F1 registers only, so the steer cycle is
       unchanged.
     - ``unit_uc`` (a directed straddle into a line at parcel 0, in a low
       and a high window), ``unit_uc_s1059``, ``unit_uc_s1065`` and
       ``unit_uc_s1084``.
   * - The prefetcher's recent-line filter agrees with a copy whose ring is
       turned by a slot only because the cache never takes a probe in the
       cycle of an invalidation handshake. Found by the sequential proof of
       mutant M50. Without the rule, a line just invalidated could be
       remembered as probed, and one prefetch would be skipped.
     - low
     - None needed inside ``cu_ifu``, where the cache's conflict rule holds
       and its assertion ``PrefetchYieldsToInval`` checks it.
     - ``unit_icache`` and the assertion above.
   * - After a fill of three lines the fill writer's line index moved one
       past the last line, so its idle read of the line array (the write
       port's line fields and ``read_ptr_o``) left the array while
       ``wr_valid_o`` was low. Nothing used those fields then. Found by the
       proof of mutant M59.
     - low
     - The index stays on the last line after the last grant.
     - ``unit_uc_fill`` and the M59 proof, which compares the write fields
       whenever a write is requested.
   * - The top-level bench's assertion ``TraceIndexInRange`` compared the
       trace's FTQ index with the depth cut to the index width, which is
       zero when the depth is a power of two, so it would fail on every
       trace at such a depth. Found when the reduced build (16 FTQ
       entries) was first run.
     - low
     - The comparison is made in 32 bits. The default depth of 48 was never
       affected.
     - The ``reduced_*`` rows of the test list.
   * - On the reduced build's netlist, with ``cu_uopq``, ``cu_uc`` and
       ``cu_uc_fill`` as RTL and the other units as Verilator libraries of
       their netlists, ``reduced_alu_straight`` ran to its end but the
       micro-op counter (``0xFC4``) read 1,819 where 1,843 micro-ops were
       delivered. The RTL passes the same test. ``cu_csr`` as RTL or as a
       directly compiled netlist gave the same count.
     - medium
     - None needed in the design. The platform's flop models lose the
       micro-ops of redirect handover cycles in Verilator, and the netlist
       checks now simulate our flops with models of our own, with which the
       counter agrees with the delivered stream.
     - ``CU_BUILD=reduced NETLIST_RTL_UNITS=cu_uc make netlist-test``, seeds
       1 to 20, and with ``cu_uopq`` and ``cu_uc_fill`` as RTL too, seeds 1
       to 40 (:doc:`netlist`, "Counter mismatch").

Review of the P2 offer's RTL
----------------------------

The RTL of the P2 offer was read as it landed, as a reviewer reads a change,
against the plan's rules for timing between units. No functional fault was
found or confirmed by a test. The findings below are paths, assertions and
one flow effect, with what was done about each. The timing figures are those
of the first bottom-up run on the P2 offer, before these actions
(:doc:`synthesis`, "Run record").

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Finding
     - Severity
     - Action
     - Checked by
   * - The keep-or-drop of a provisional block was formed in F1 from the
       final record and P3's entry, both late inputs, and left the micro-op
       cache as the cancel of the slow path's copy in the same cycle, into
       the aligner's drop and the instruction cache's demand register.
     - high (timing)
     - The coverage of every end and the record's pick are registered at the
       end of F1, and the cancel and the bounce follow in the next cycle
       from those registers. The slow path drops a cancelled copy in S1 or
       in S2 before it allocates.
     - ``offer_*``, ``uc_switch``, ``uc_redirect_*`` and ``perf_redirect``
       keep their figures, ``unit_uc`` and ``unit_predecode`` (cover point
       ``CancelS2``), and the unit timing of ``cu_predecode``.
   * - The window key of the lookup selected between the registered key of
       a head and one formed from P2's translation, so the timer saw the
       ITLB's answer through the compare and the coverage into the head's
       hit outputs (-739.7 ps in ``cu_uc`` alone, -801.9 ps joined). The
       FTQ reads those outputs only for a head.
     - high (timing)
     - The head's outputs have a compare of their own, keyed by the
       registered key and the copy's fault. P2's compare feeds only the
       record for F1, and the hit outputs are low for a P2 block.
     - Assertions ``HeadAsRecord`` and ``HeadIsQueued``, a Yosys cone check
       of the unit (no path from ``p2_trans_i`` to the hit outputs), the
       ``uc_*``, ``offer_*`` and ``steer_*`` rows.
   * - F2's prediction check into ``early_o`` began with a chain of five
       buffers on one bit of the F2 block's start (-238.1 ps in ``cu_uc``
       alone).
     - medium (timing)
     - The check reads its own copy of the start and the entry parcel.
     - Assertion ``CheckCopies``, and the unit timing of ``cu_uc``
       (:doc:`synthesis`, "Results").
   * - Yosys merges flops of the same type whose inputs are the same. The
       lookup's replicated registers (the parity copies, the row copies and
       the per-bank start) each came out of synthesis as one flop, so the
       replication that the plan asks for did not reach the netlist.
     - medium (timing)
     - The F2 check's copies are reset and their originals are not, which
       keeps them apart. The lookup's copies were left as they are, because
       their paths meet the clock. A kept wrapper module would be the
       general fix, and it was not tried.
     - The netlist of ``cu_uc``, which has one ``parity_slots_q`` and no
       other parity copy.
   * - F1 places each lane from a 32-step count per line, and the F2 and
       skid data registers load on enables that carry the final record and
       the queue's ready.
     - low (timing)
     - None yet. The slack of F1's internal paths is in the unit timing of
       ``cu_uc`` (:doc:`synthesis`, "Results"). A prefix-count version
       with replicated selects passed every test, but mapping its lane
       compares took Yosys's abc far longer than the old form on a small
       wrapper, so it was not merged.
     - Not applicable.
   * - ``P3HoldsP2Block`` had P3's valid in its antecedent and passed when
       P3 held nothing. ``f1_choice_ok_q`` had no reset. The end choice and
       the verdict were typed in the module.
     - low
     - The valid moved to the consequent, the flag is reset, and the types
       are in ``cu_uc_pkg``.
     - ``unit_uc`` and the ``offer_*`` rows.
   * - Three FTQ assertions (``P2OfferRoom``, ``P2OfferTaken``,
       ``P2OfferNoFinal``) restate the expressions that define the offer,
       two cover points (``OfferCancelReload`` in the aligner,
       ``OfferCancelWithUcCancel`` in predecode) are reached only by the unit
       bench, and the micro-op queue still keeps its late-flag registers,
       which the fast path no longer needs.
     - low
     - Left as they are.
     - Not applicable.
   * - The line checker and the inclusion rule took the cycle before a
       block's own trace record as its earliest steer. With a return stack
       of two entries in the reduced build, a block held in F1 while P3
       waited on the full stack was read before an invalidation and
       delivered after it, which the interface allows, and the checker
       reported it.
     - low (testbench)
     - The checker takes the trace record before the block's own as the
       earliest steer.
     - ``reduced_ras_inval`` (fails with the old checker) and
       ``reduced_ras_deep`` with the stack at two entries.

Review of the entry parcel and the loop-exit hash
-------------------------------------------------

Two faults of the design were found in simulation, and the change that mends
the first was read by a reviewer who had no part in it, against the
specification and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A cached block whose last 32-bit instruction straddles its end
       allocates from F2 in the cycle its successor sits in S2. S2 still
       holds the end of the block before, checks its block for entry parcel
       0, reads the upper half of the straddling instruction as a jump and
       raises an early redirect to a wrong target. The stream leaves the
       program's path, or the continuity check refuses and restarts the same
       wrong block forever.
     - high
     - The micro-op queue gives the pointer of the next block it takes
       (``next_ptr_o``). Predecode and F2 raise an early redirect only while
       it names their block, so the entry parcel is final.
     - ``straddle_jump`` and its three variants, ``unit_predecode`` (a
       straddling fast-path end during the wait), ``unit_uc``,
       ``unit_uopq`` (the pointer against the bench's model).
   * - A slow block raises its early redirect while the older fast block in
       F2 has not raised its own, so the younger redirect takes effect
       first and ``RegisteredOnce`` fires.
     - medium
     - The same gate. Both paths raise only for the next block, in FTQ
       order, and ``RegisteredOnce`` holds in every build.
     - ``early_order_stall``, ``early_order_burst``.
   * - The second tag fold of TAGE had the index fold's width and length, so
       it repeated the index. A loop exit of 29 trips shared its entry of the
       longest tables with the 18th trip, and with the exit's entry in the
       longest table it missed once per outer iteration (8.33 misses per
       1,000 instructions against 1).
     - medium (target)
     - The second tag fold is 9 bits wide, so the index and both tag folds
       differ in width, and elaboration stops when they do not. A model of
       the hash found no trip of the documented loop-exit kernels (20 to 30
       trips) that shares the exit's entry.
     - ``tage_loop29`` on five RAM states in the default and
       ``no_uop_cache`` builds, ``tage_loop21``, ``tage_loop26``.
   * - The registered early-redirect arbiter was never laid out, and its
       hold repair after clock tree synthesis stopped at the flow's cap of
       20 % of the instances.
     - low (layout)
     - The arbiter's layout runs that repair with a cap of 100 %.
     - ``make pnr CU_UNIT=cu_early_arb``, full size and reduced
       (:doc:`layout`).
   * - The predecode bench tied the fast path's end to 0 and the queue's
       bench did not check ``next_ptr_o``, so exporting the
       next-cycle pointer instead would have passed every unit bench and
       brought the fault back.
     - medium (verification)
     - Both benches now check it, as in the first row.
     - ``unit_predecode``, ``unit_uopq``.

Joined timing after the entry-parcel gate
-----------------------------------------

The bottom-up run on the RTL with the entry-parcel gate and the 9-bit tag fold
timed every unit alone and the joined netlist (:doc:`synthesis`, "Results").
Two paths between units failed, although every unit on them but the
micro-op cache meets its port delays alone, and the cache's own miss is a
different path.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The return stack's ``hold_o`` was its restart valid bit, which also
       selects every source of the stack's next state. abc buffered that
       bit as a chain of nine buffers, so the hold left the stack at about
       660 ps, and the P2 offer formed from it crossed the FTQ, the lookup
       and the FTQ again into the micro-op cache's replacement touch and the
       fill collector (-332.2 ps at WC on more than 8,000 endpoints).
     - high (clock)
     - ``hold_o`` leaves a flop of its own that follows the restart valid
       bit. It is stored inverted, with a reset to one, so that Yosys does
       not merge the two flops.
     - Assertion ``HoldCopyMatches``, ``unit_ras``, the ``ras_*`` tests,
       and the joined timing.
   * - With the hold mended, an invalidation at the top's port reached the
       replacement touch through the instruction cache's kill, the
       micro-op cache's valid bits and a P2 block's stale flag in one cycle
       (-58.1 ps at WC on two endpoints). Each unit alone meets its port
       delays on this path, because the kill leaves the instruction cache
       straight from an input.
     - medium (clock)
     - The stale flag of a P2 block is registered beside the touch and
       clears the touch's valid bit after the register. The touch that
       leaves the unit is the same in every cycle.
     - ``unit_uc``, the ``uc_*`` and ``inval_*`` tests, and the joined
       timing.
