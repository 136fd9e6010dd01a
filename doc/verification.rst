Verification
============

We verify the fetch unit at its top level with a class-based SystemVerilog
testbench in Verilator. Each test runs one of our RV64GC programs. The
program is assembled with ``gcc-riscv64-unknown-elf`` and run under QEMU user
mode, which stands in for Spike and gives the committed PC sequence. The
testbench plays L2, page walker and back end around ``cu_ifu``, redirects the
unit whenever it leaves that sequence, and checks every delivered micro-op
against a reference decoder.

Testbench
---------

``cu_tb_top`` holds the unit, the interface ``cu_tb_if``, the property module
``cu_tb_props`` and one ``cu_env``. The classes live in ``cu_tb_pkg``, one per
file.

=====================  ==============================================================
Class                  Job
=====================  ==============================================================
``cu_env``             builds the agents, holds reset, runs the cycle loop, reports
``cu_backend``         delivery, scoreboard, redirects, commits, fault handling
``cu_l2_model``        AXI4 read slave over the program image, line invalidations
``cu_ptw_model``       page walker with one leaf size, lazily mapped pages
``cu_csr_agent``       register port traffic and a model of the shadows
``cu_trace_checker``   block shape, history and return-stack checks on the trace port
``cu_ref_model``       reference decoder: the micro-ops of the bytes at an address,
                       and the prediction check of a block over them
``cu_mem_image``       program bytes read from the ``objcopy -O verilog`` file
``cu_commit_log``      committed PCs from the QEMU run
``cu_tb_cfg``          test knobs, drawn once by ``randomize()``, then plusargs
``cu_rng``             one xorshift stream per agent, seeded from ``+seed``
``cu_fast_monitor``    fast-path figures and checks, see "Fast path and prediction"
``cu_offer_monitor``   the fast monitor with the P2 offer estimates and checks, see
                       "Blocks offered at P2"
``cu_addr_spaces``     two address spaces that show different code at one page
``cu_line_checker``    line request rules at the AXI, invalidation and delivery ports
``cu_pmp_agent``       PMP register writes and a model of the lines they deny
``cu_cut_checker``     where each delivered block ends, against the model's check
``cu_row_race``        fills, kills and ``fence.i`` in the rows of a hot block
=====================  ==============================================================

All agents run in one thread. At every falling edge each agent drives its
inputs, and 1 ns later each samples the handshakes that the next rising edge
completes. So there is no race with the unit's flops, and a seed replays
exactly. Per-cycle decisions use ``cu_rng`` rather than ``randomize()``,
because a call of ``randomize()`` costs far more than a cycle of the model.

Programs and the commit log
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/scripts/build_prog.sh`` links a case of ``dv/tests/cases`` at
``0x8000_0000`` (``-march=rv64gc -mabi=lp64d -nostdlib -static``), writes the
``.text`` image with ``objcopy -O verilog`` and runs the program with
``qemu-riscv64 -one-insn-per-tb -d exec,nochain``. With one instruction per
translation block every executed PC is logged, for example::

  Trace 0: 0x7faef0000200 [00000000/0000000080000002/0202c078/00000201]

The second field becomes one line of the trace (``0000000080000002``). The
script fails when the number of converted lines differs from the number of
``Trace`` lines. A run of 64 KiB or more of zero bytes, which an ``.org``
far ahead leaves behind, is dropped from the image, which reads 0 wherever it
holds no byte. Every program starts with an instruction that is not a
control transfer and ends with the ``exit`` system call (``a7`` = 93), whose
``ecall`` is the last entry of the log.

Back end and scoreboard
~~~~~~~~~~~~~~~~~~~~~~~

The back end keeps its position in the log. A micro-op whose ``pc`` is the
next logged PC is on the correct path. We decode the image at that address
with ``cu_ref_model`` and compare every field of :doc:`uop_format` that does
not depend on the prediction (``pc`` with its sign extension, ``rvc``,
``insn``, ``uclass``, ``fn``, ``funct3``, ``funct7``, ``word``, the four
register references, ``imm``, ``crack_idx``, ``crack_last``, ``fault`` and
``fault_second``). The first half of a cracked AMO must carry ``pred_taken``
and ``block_end`` low. ``offset`` is checked against the block start from the
trace port.

After the last micro-op of a correct instruction the back end knows the real
next PC from the log and resolves the instruction.

* A control transfer whose ``pred_taken`` differs from the logged direction,
  or any other instruction with ``pred_taken`` set, is redirected at once.
* Otherwise the next micro-op decides. If its ``pc`` is not the next logged
  PC, the instruction is redirected with the logged outcome and target. This
  only happens after a transfer predicted taken, whose target may be wrong.
  After any other instruction the predicted path runs on to the next
  instruction, so a micro-op at another ``pc`` is a repeat or a gap and fails
  the test.
* With ``+replay_permille`` a control transfer whose direction was
  predicted right is redirected anyway, with its own type, outcome and
  target, as a back end does when it replays younger work. This is the only
  way a direct ``jal`` reaches the redirect port, because the front end
  resolves every direct jump itself.
* ``fence.i`` is redirected with ``CauseFenceI`` to the next instruction.
  With ``+inject_permille`` an ordinary instruction is turned into a
  ``fence.i``, an ``sfence.vma`` with random operands, a ``satp`` write
  through the register port followed by a ``CauseCsrWrite`` redirect, or an
  interrupt after it (``CauseException`` or ``CauseTrapReturn`` to the next
  instruction, the handler left out).

A redirect is presented after a random delay (``+redirect_delay_max``) and
names the ``ftq`` and ``offset`` of the resolving instruction. From the moment
the back end decides to redirect until the end of the redirect cycle, it takes
and discards whatever is delivered. The first micro-op after the redirect
cycle must have ``pc`` equal to the target.

A block is finished when a correct-path micro-op of a younger block arrives or
a redirect naming it has been presented. Finished blocks are committed in
order after a random delay (``+commit_delay_max``), cumulatively, and never
the block that a pending redirect names.

A fault micro-op on the correct path must match a lazily mapped page of the
walker or an error line of the L2. The back end works out which half faults.
When the first parcel lies in a faulting part, ``fault_second`` must be 0 and
``rvc`` 1, because those bytes are never fetched. When only the second half
of a 32-bit instruction does, ``fault_second`` must be 1 and ``rvc`` 0, and
the trap value is ``pc + 2``. The back end then maps the page or clears the
line, checks the fault kind, and redirects with ``CauseException`` to the
faulting PC. A response that was already on its way when the page was mapped
may fault once more, so a repeat is accepted up to four times in a row. For
such a repeat the half that faulted before is expected, and either half when
both did. Nothing may be delivered after a fault micro-op until the next
redirect. ``+expect_second_fault=<pc>`` fails the test unless a fault
micro-op at that ``pc`` arrives with ``fault_second`` set.

A watchdog fails the test when nothing is delivered for 5,000 cycles
(``+watchdog``), and the run fails at ``+max_cycles`` (200,000).

Invariant checks
~~~~~~~~~~~~~~~~

Order, with nothing lost or duplicated
  Between redirects every correct-path instruction of the log must be
  delivered once, in log order. Consecutive correct-path micro-ops must stay
  in one FTQ entry with rising offsets, or move to the next entry after a
  micro-op with ``block_end``. After a redirect the next entry must follow
  the named one. An entry may be skipped only when its traced start lies
  inside the previous instruction, because such a block owns nothing (a
  false slot on its first parcel, see :doc:`slow_path`). At most two entries
  are skipped in a row.

Redirect squash and PC
  Nothing from the named block may arrive after the redirect cycle, and the
  first micro-op must carry the target.

Final range
  Both paths must deliver a block on its final range and exit, never on the
  micro-BTB's guess. So the ``offset`` of every correct-path micro-op must be
  below the length of its block's trace record, and a conditional branch or
  ``jalr`` with ``pred_taken`` set must sit at the record's taken slot. For
  example, a block guessed as ``[0x1000, 0x1020)`` and cut to
  ``[0x1000, 0x1010)`` at P3 fails the first rule with any micro-op from
  ``0x1010`` on, and a branch guessed taken that P3 predicts not taken fails
  the second.

Predictor state after a redirect
  The trace checker keeps the last record of every FTQ entry. After a
  back-end redirect naming entry ``p`` at offset ``k``, the first record
  traced must equal ``p``'s state plus the resolved outcome, as
  :doc:`interface` defines it. ``ras_top`` is compared after a push and when
  the stack is unchanged. Every other record is compared with its FTQ
  predecessor's record plus that block's effect. A predecode early redirect
  is not visible at the ports and cuts the predecessor short, so such a
  mismatch is counted as a chain break and only fails when the history moved
  by more bits than the predecessor has conditional slots or the stack depth
  by more than one.

Return-stack contents
  The trace checker also keeps the return addresses along the predicted
  path. Each traced call block pushes its return address and each return
  block pops, and the stack before every block is stored with its FTQ entry.
  A back-end redirect restores the stack stored at the named entry and
  applies the resolved call or return. After a chain break the predecessor's
  stack is taken with one push of an unknown address or one pop, whichever
  the depth shows. ``ras_top`` of every traced block is compared with the
  model's top when the model knows that entry. Entries the model never saw
  pushed are unknown, and so is every entry below the top after a restart
  pushes while 30 or more pushes are uncommitted, because a full speculative
  store then drops old entries (:doc:`pred`, "Checkpoint and restart").
  The run line ``return-stack tops checked`` gives the count of checked and
  unknown tops.

Block shape
  Every trace record must describe a legal fetch block. The length is 1 to
  16 parcels, every valid slot has one of the six branch types and an offset
  below the length, and valid slots fill from slot 0 with rising offsets. A
  taken block ends right after its taken slot's branch (capped at 16), a
  block with two slots ends no later than the second branch, and a block
  that falls through has ``target`` equal to ``start + 2 * len``. The run
  line ``block shapes checked`` counts the records.

Wrong-path decode
  Micro-ops delivered on the wrong path are decoded from the image too and
  compared field by field (Bare mode only, because with paging the bytes
  behind a wrong-path address are not the image's). ``decode_wrong_path``
  uses this to decode thousands of random words.

``cu_tb_props`` holds the concurrent assertions on the ports:

==========================  ==================================================
Property                    Rule
==========================  ==================================================
``DeliverContiguous``       valid lanes are contiguous from lane 0
``DeliverHold``             lanes not taken stay valid unless a redirect comes
``DeliverLaneStable``       a lane not taken keeps its micro-op
``ArStable``                AR payload stable while ``arvalid`` waits
``PtwReqStable``            walk request stable while it waits
``CsrResponds``             one response in the cycle after each access
``CsrNoStrayResponse``      no response without an access
``TraceIndexInRange``       trace pointer index below 48
``*Known``                  valids, readies and valid lanes are never X
==========================  ==================================================

The L2 model checks each AR against the interface rules: ``len`` 1, ``size``
5, INCR, ``prot`` 3'b100, a line address, at most 16 outstanding, and no id
or line address twice among them.

Line requests
~~~~~~~~~~~~~

``cu_line_checker`` watches the AXI, invalidation, redirect and delivery
ports and follows each line from its request to its fill. It works on what
the ports show, so it needs no knowledge of which request is a prefetch.

No read of a resident line
  A line whose last beat came back without an error is installed, and only
  a fill to the same set can evict it. When no other line of that set was
  requested since the line's own request, or returned up to 32 cycles
  before it, and no invalidation, ``fence.i`` or reset came since, the line
  is still resident, and a new AR for it fails the test. This catches a
  prefetch that escapes the probe or MSHR filter, and a demand miss on a
  resident line. The second read of a line still in flight is already
  refused by the L2 model.

Refetch after ``fence.i`` and reset
  In Bare mode, every micro-op delivered after a reset or after the cycle of
  a ``fence.i`` redirect must come from lines requested on AXI since then
  (both lines for a straddling instruction). Fault micro-ops are exempt. A
  stale fill installed by mistake, or a micro-op cache that kept a window,
  shows up here.

The response behind each block
  In Bare mode every delivered block is matched, for each of its lines, to a
  line response that could have served it under :doc:`interface` ("Line
  invalidation"). A response is stale when an invalidation of its line comes
  between its AR and its last beat, both cycles included, and is installed
  otherwise, up to the next invalidation of the line. A block reads the
  cache, or is steered to the micro-op cache, no earlier than the trace
  record before its own (see "Inclusion" below), and only a response that
  returned before the block's first delivery can serve it. An installed
  response serves a read up to the invalidation cycle and a micro-op cache
  hit steered up to it. A stale response serves one slow-path block whose
  read came before the invalidation. A ``fence.i`` ends every response
  requested up to the cycle after its redirect. A block left without a
  response fails the test, and so does a second block for a stale response.
  Blocks are matched in order of delivery and take the oldest free stale
  response only when no installed one fits, so a match is found whenever one
  exists. The checker counts the blocks that only a read before the cycle
  ahead of their own trace record can explain, and ``+expect_early_uc``
  gives a minimum for those delivered from the micro-op cache.

Prefetch behind a demand miss
  With ``+check_behind_miss=1`` the line of the reset address is the first
  demand miss after each reset. When its last beat arrives, the first eight
  lines past it that belong to blocks traced at least 8 cycles earlier must
  already have been requested. This is the design review's case of blocks
  queued behind a demand miss. The test fails if no reset gives at least two
  such lines.

The run line ``lines:`` gives the number of requests checked against
residency, delivered lines checked, blocks matched to a response (and how
many of them to a stale one) and misses checked for the lines behind them.

Randomized traffic
~~~~~~~~~~~~~~~~~~

``cu_tb_cfg`` draws the knobs below once per test under constraints. A
plusarg of the same name overrides any of them.

========================  ==================================================
Knob                      Effect
========================  ==================================================
``l2_lat_min/max``        latency of a line, plus a long tail on 3 %
``l2_fixed``              every line takes exactly 20 cycles, in order
``l2_ooo``                responses of different ids in any order
``l2_interleave``         beats of different ids interleaved
``l2_ar_ready_pct``       ``arready`` probability
``l2_r_gap_pct``          cycles without a beat while beats are due
``l2_err_lines``          random lines that answer SLVERR on one beat
``inval_pct``             invalidation rate
``inval_race_pct``        share aimed at the oldest pending request
``ptw_lat_max``           walk latency
``lazy_pages``            random pages that fault until the back end sees it
``stall_pct``             cycles with ``deliver_ready_i`` low
``stall_burst``           with a value above 0, a stall starts with the
                          probability of ``stall_pct`` and lasts 1 to
                          ``stall_burst`` cycles
``redirect_delay_max``    cycles from a decision to the redirect
``commit_delay_max``      cycles from a finished block to its commit
``inject_permille``       injected ``fence.i``, ``sfence.vma``, ``satp`` writes
``replay_permille``       redirects at control transfers predicted right
``csr_pct``               random register accesses
``inval_race_young``      share of racing invalidations aimed at the youngest
                          pending request, which is most often a prefetch
``inval_every_fill``      every pending request is invalidated once during
                          each of its fills, at a random cycle before its
                          last beat
``inval_ahead``           the same, only for lines at least this many lines
                          past the next correct-path instruction (prefetches
                          in straight code)
``check_behind_miss``     the prefetch check behind the first miss after reset
========================  ==================================================

A random invalidation aims at a pending request only once per fill of that
line, and otherwise at a resident line that is not pending. The two fill
modes above go further and make every fill (or every prefetch fill) stale.
A stale fill still serves its waiting demand once, so the fetch must go on,
and the tests that use these modes lower the watchdog to 1,000 cycles, which
is the bound they enforce on each fetch.

Paging runs with ``+paging_mode`` (8 Sv39, 9 Sv48), ``+leaf_level`` (0 to 3
for 4 KiB to 512 GiB) and ``+phys_offset``. The unit leaves reset in M mode,
so the first instruction runs untranslated. The back end then writes
``satp`` and redirects to the second instruction with ``priv`` S (U with
``+user_mode=1``). For that first instruction the L2 also serves its line at
its own address.

``+leaf_switch_at=N`` with ``+leaf_level_after`` changes the walker's leaf
size when the log reaches position ``N``, as if the tables had been rebuilt
with larger pages. The back end then fences only the page of the next
instruction (``sfence.vma`` with that address) and redirects to it. The walk
that follows installs a larger leaf while the ITLB still holds small entries
of the same region, which :doc:`itlb` drops at install. ``+phys_offset`` must
be aligned to the larger leaf, so both sizes map every page alike.

Register port
~~~~~~~~~~~~~

The agent models ``satp`` (a MODE other than Bare, Sv39 or Sv48 is ignored),
``cuctrl`` (bits of units not in the build read 0) and the error answer for
an unlisted address, for neighbours of the listed addresses too, and for a
write to any counter. Random traffic writes the counters with zero or a
random value, and the reads that follow show whether anything changed.

Before a read of ``cuuops`` or ``cuidle`` the agent holds ``deliver_ready_i``
low for 8 cycles and keeps it low until the response. Both counters are then
still, so each must equal the back end's own count exactly. The other
counters are compared with bounds counted since the last reset.

=================  ============================================================
Counter            Check at the response
=================  ============================================================
``cuuops``         micro-ops taken by the back end
``cuidle``         cycles with ``deliver_ready_i`` high and no valid lane
``cublocks``       at least the blocks on the trace port 8 cycles earlier
``curedirects``    at least the back-end redirects 8 cycles earlier
``cuicmiss``       at least the AXI read requests 8 cycles earlier
every counter      at least its previous read, at most 8 per cycle since reset
=================  ============================================================

Every run reads all eight counters once the program has finished.

PMP
~~~

With ``+pmp_setup`` the back end writes PMP entries through the register port
after the first instruction and redirects to the second one with the
privilege of ``+pmp_priv`` (0 U, 1 S, 3 M), so every block is translated
under the new entries. The tests run in Bare mode, where fetch addresses are
physical. ``cu_pmp_agent`` keeps its own copy of the sixteen entries and
decides each line from the privileged architecture's rules at a 64-byte
grain: the lowest-numbered entry that covers the line decides, in M mode an
unlocked entry allows, in S and U mode a line that no entry covers is
denied. A configuration byte written with NA4 is kept as OFF. A pmpaddr
register keeps every written bit, and the model matches on its read value,
with bits 2:0 as ones in NAPOT and bits 3:0 as zeros otherwise. A NAPOT
region is therefore at least one line, and a TOR bound is a line address.
A locked entry ignores writes, and so does the address below a locked TOR
entry. ``cu_csr_agent`` predicts the read data of every PMP register from
the same rules.

The program ``pmp`` is nine lines of straight code run twelve times. A
32-bit instruction at ``0x8000_013e`` straddles from the fifth line into the
sixth, and the ninth holds the loop branch and the exit.

==============  ===========================================================
``pmp_setup``   Entries
==============  ===========================================================
1               0: NAPOT over the sixth line, no X. 1: written as NA4 inside
                the seventh line, so OFF. 2: TOR from entry 1's address,
                read as the start of the seventh line, to ``0x8000_0214``,
                read as the end of the eighth line, no X. 3: NAPOT over the
                first 512 bytes with X. Nothing covers the ninth line.
2               for M mode: entry 0 as above but unlocked, entry 1 written
                as NA4 with L set, entry 2 locked TOR without X. Then a
                write that would give entry 1 NAPOT with X and a new
                address, which the locks must ignore.
3               for M mode: a read-back of every register in a region the
                program never fetches from. Each mode is written and read:
                OFF, TOR, an NA4 write, NAPOT with none to three and six
                trailing ones and bit 3 clear and set, one address read
                through every mode, locked NAPOT and NA4 entries, and an
                address below a locked TOR entry whose own mode changes.
                Entry 15 then covers all of memory.
==============  ===========================================================

With ``pmp_setup`` 1 the back end sees three faults: at the straddle into
the sixth line, at the start of the seventh, after which entry 2 gains X for
the seventh and eighth lines, and at the start of the ninth.

A fault micro-op on the correct path must match the model, with
``fault_second`` when only the second half lies in a denied line, and any
other correct-path micro-op with a byte in a denied line fails the test.
The back end then plays the handler: it gives X to the entry that denies
the line, or adds a NAPOT entry for a line that no entry covers, and
redirects to the faulting instruction once the writes are answered. With ``+pmp_stop_at`` a
fault at that address, which a locked entry causes, ends the program
instead. Injections (``+inject_permille``) add PMP writes to entries 8 to 14
and take X away from entry 3 now and then, each followed by a redirect to
the next instruction. At the end ``EvPmpDeny`` must be at least the number
of denied fetches the back end saw.

Resets
~~~~~~

Every test starts in reset and releases it at a falling clock edge. While
``rst_ni`` is low every valid and ready output must be low. We check them
1 ns after the assertion and after every clock edge until the release. The
inputs are idle in reset, so the outputs cannot change in between. With
``rst_ni`` low from time zero the check starts at the first rising edge,
because nothing is asserted before it. ``+resets_mid=N`` asserts reset
between clock edges N times in mid-traffic, each at a random point of the
program. All agents restart, and the program runs again from
``reset_pc_i``. A test that asks for resets fails if fewer happen.

After every reset, with the cycles numbered as in :doc:`interface` (Clock,
reset and build options), ``csr_ready_o``, ``inval_ready_o`` and
``m_axi_rready_o`` must be low in cycle 0 and high in cycle 1. Every valid
output must be low in cycle 0, and ``csr_resp_valid_o`` in cycle 1 as well.
With ``+reset_first_access=1`` cycle 1 carries a register read of
``cuctrl`` and an invalidation, and both must be taken there, while
``deliver_ready_i`` is high from cycle 0. The L2 then answers the first line
request after reset in the cycle after its AR handshake, the first cycle in
which an R beat is legal, and that beat must be taken. The Verilator model
is built with ``-x-initial unique`` and run with ``+verilator+rand+reset+2``,
so storage without reset starts random.

Tests
-----

``dv/tests/testlist.txt`` lists one test a line: name, build, plusargs. The
build selects ``rtl/builds/<build>.f``. ``+prog`` names a program of
``dv/tests/cases``.

================================  ==============================================================
Test                              What it checks
================================  ==============================================================
``alu_straight``                  straight integer code, compressed and 32-bit, in a loop
``loops``                         nested loops, taken and not-taken branches of every kind
``calls``                         ``jal``, ``jalr``, ``c.jr``, ``c.jalr``, tail call, call chain
``indirect``                      jump table and indirect calls
``indirect_no_table``             the same in the ``no_indirect`` build
``boundaries``                    32-bit instructions straddling a window, a line and a page
``amo_17_uops``                   15 compressed instructions then an AMO in one block, lr/sc
``mixed``                         M, F, D, CSR, fence, loads and stores, compressed FP
``ras_calls40``                   40 calls from one function, then its return
``ras_overflow``                  recursion 40 deep, past the 32 entries, with stalls
``random_*``                      random traffic and injections on several programs and builds
``l2_fixed20``                    fixed 20-cycle L2
``l2_ooo_interleave``             out-of-order, interleaved beats with gaps and long latency
``l2_error_lines``                access fault from an L2 error line, then refetch
``inval_race_fill``               invalidations aimed at pending fills
``fencei_traffic``                ``fence.i`` in the program and injected, under invalidations
``paging_sv39_4k`` and on         Sv39 and Sv48 with 4 KiB, 2 MiB, 1 GiB and 512 GiB leaves
``paging_user``                   U mode with user pages
``paging_lazy``                   random pages that fault first
``satp_write``                    injected ``satp`` writes under Sv39
``fault_straddle_second_half``    a 32-bit instruction at ``0x8000_1ffe`` whose second half
                                  page-faults (``fault_second`` set)
``fault_page_end``                code ending at a page boundary, the next page faults
``fault_unreached_page``          a faulting page that only the wrong path reaches
``fault_walker_access``           access fault from the walker on the straddling instruction
``icache_evict``                  48 KiB of straight code run twice, past the 32 KiB cache
``ftq_full``                      commits held back up to 300 cycles, so the FTQ fills
``deliver_backpressure``          ``deliver_ready_i`` low 85 % of the cycles
``ptw_slow``                      Sv48 with a walker that is rarely ready and slow to answer
``reset_alone``                   300 cycles of reset, then the program
``reset_from_time_zero``          ``rst_ni`` low from time zero without a falling edge
``reset_mid_traffic``             three resets while the program runs
``reset_first_access``            an access on each port in cycle 1 after reset
``csr_regs``                      random register reads and writes
``decode_wrong_path``             random words on the wrong path, decoded and compared
``steady_loop``                   no override or redirect in a trained loop, see below
``steady_loop_no_indirect``       the same in the ``no_indirect`` build
``unit_*``                         unit benches of single units, see their folders
``perf_decode``                   decode figure, see below
``perf_redirect``                 redirect latency figure, see below
``uc_*``                          micro-op cache and path switch, see "Fast path and
                                  prediction"
``ras_wrong_path_overflow``       return-stack overflow on a wrong path, then repair
``ras_full_skip``                 32 calls deep with commits held up to 200 cycles and
                                  stalls of 1 to 20 cycles, so blocks that skip their call
                                  slot at a taken branch reach P3 while the speculative
                                  return stack is full (``RasBlockWithoutStall``)
``tage_*``, ``ind_path*``         prediction accuracy kernels, see "Fast path and
                                  prediction"
``perf_prefetch``                 stall cycles on ``footprint`` with the prefetcher, see below
``perf_prefetch_off``             the same in the ``no_prefetch`` build
``inval_every_fill``              ``loops`` with every fill invalidated while pending,
                                  watchdog 1,000 cycles
``inval_every_fill_demand``       the same on ``boundaries`` in the ``no_prefetch`` build,
                                  out-of-order interleaved responses
``inval_prefetch_race``           ``footprint`` with every line six or more lines ahead
                                  of the back end invalidated during its fill
``random_inval_prefetch``         random traffic, 70 % of racing invalidations aimed at
                                  the youngest pending request
``prefetch_behind_miss``          lines behind the first miss after each of three
                                  resets requested before it returns (60-cycle L2)
``pmp_modes_s``                   ``pmp_setup`` 1 in S mode: NAPOT, an NA4 write kept as OFF,
                                  TOR read at a line, no match, a straddle whose second
                                  half is denied
``pmp_modes_u``                   the same in U mode
``pmp_locked_m``                  ``pmp_setup`` 2 in M mode: the unlocked entry is not
                                  checked, the locked one ends the program at
                                  ``0x8000_0180`` after every instruction before it
``pmp_write_traffic``             PMP writes with their redirects under random traffic
``pmp_no_prefetch``               the same in U mode in the ``no_prefetch`` build
``pmp_readback``                  ``pmp_setup`` 3 in M mode, with a reset in mid-traffic
                                  that must clear the locks
``overlap_streams``               two instruction streams through one ``lui`` that straddles
                                  the page at ``0x8000_1000``, whose upper half is a ``c.j``
                                  that the other stream enters directly. The wrong entry
                                  parcel and the stale taken slot give continuity redirects
                                  next to predecode early redirects, and blocks that own
                                  nothing.
``replay_direct_calls``           direct calls through ``ra`` and ``t0`` and a direct jump,
                                  with redirects at transfers predicted right
                                  (``+replay_permille``)
``paging_leaf_switch``            ``evict`` under Sv39 with 4 KiB leaves that become 2 MiB
                                  leaves in the second pass, so the ITLB installs a leaf that
                                  overlaps the entries it holds
``inval_fetch_stream``            ``fetch_hits`` in the ``no_uop_cache`` build, a ring of 32
                                  short blocks over 16 lines, with back-end stalls and
                                  invalidations of its lines, so that a fetch hit whose line
                                  is invalidated in its handshake cycle meets a fill that has
                                  taken the fetch cycle (:doc:`icache`, "Kills and old bytes")
``pred_train_burst``              160 short blocks with a taken branch each, commits held up
                                  to 300 cycles, so bursts of committed blocks change the
                                  predictor while it runs
``reduced_*``                     the ``reduced`` build (:doc:`layout`, "Reduced parameter
                                  set"): straight code, ``mixed`` alone and under random
                                  traffic, path switches under redirects and ``uc_kill``
                                  with the inclusion check, and ``evict`` under Sv39. Tests
                                  whose figures assume the full sizes (performance and
                                  accuracy) are not run on it.
================================  ==============================================================

A test passes when the simulation exits with 0 and prints ``TEST PASSED``.

Seed sweep
----------

Every test of the list runs on one fixed seed in CI. The seed sweep runs the
tests again on other seeds, outside CI, with one command::

   SEEDS=40 SEED_BASE=2000 JOBS=4 make sweep

``make sweep`` calls ``dv/scripts/sweep.sh``, which takes the rows from
``dv/tests/sweep.txt`` and hands them to the runner one group at a time, in
the order of that file. ``SEEDS`` and ``SEED_BASE`` default to 40 and 2000,
and ``JOBS`` and ``BUILD`` mean what they mean to the runner.
``SWEEP_GROUPS``, a regular expression on the group names, runs only some
groups. Each run replaces ``+seed`` and ``+verilator+seed+`` with the sweep's
seed and logs to ``build/tb/sweep/<test>/<seed>.log``, which ends with the
run time and the exit code. Inside a group the runner takes every row on one
seed before it goes to the next, so a sweep that is stopped early has run
all rows of its group a similar number of times. The runner prints, for each
row, the runs passed and failed and the first error of each failing seed.

Rows
~~~~

The sweep covers every row of the test list with three exceptions, in four
groups:

======================================  ====  =================================
Group                                   Rows  Builds
======================================  ====  =================================
default build, injected traffic         16    ``default``
default build                           116   ``default``
other builds                            24    ``no_indirect``, ``no_prefetch``,
                                              ``no_uop_cache``, ``reduced``
unit benches                            13    one model per bench
======================================  ====  =================================

The first group holds the 16 default-build rows of the earlier sweeps of the
random tests, with injected events (redirects, CSR, ``satp`` and PMP writes,
``fence.i``, replays) or heavy stalls. ``random_mixed_2`` is left out
because its plusargs are those of ``random_mixed_1`` apart from the seed, so
on a sweep seed the two rows run the same stimulus. The ``_init<N>`` rows of
``tage_loop29`` and ``tage_loop29_no_uop_cache`` are left out for the same
reason, because they differ from their base row only in the Verilator seed.
A row ``<test>_s<seed>`` is left out because it pins one seed of a row that
is swept. The script stops when a row of the test list is neither in
``dv/tests/sweep.txt`` nor a pinned seed, so a new test must be placed in a
group, or named under ``[not swept]`` with its reason.

No top-level row can be left out as seed-independent. The testbench draws the
L2 latencies, readiness and ordering, the invalidation rates, the walker's
latency and readiness and the back end's stall rate, redirect delay and
commit delay from ``+seed``, and a plusarg replaces only the knob it names.
No row names all of them. Each agent also seeds its own random stream from
``+seed``, and the address-space IDs are taken from it. Twelve unit benches
seed their random numbers from ``+seed``. ``unit_early_arb`` reads no
``+seed`` but draws from Verilator's seed, which the sweep replaces as well.
We checked this on the two seeds of the timing trial below (1998 and 1999).
For each of the 151 rows then in the list the two logs differ in more than
the lines that print the seed and the drawn configuration. The rows added
since (``ras_full_skip``, five ``reduced_*`` rows and the ``straddle_jump``,
``early_order`` and far ``tage_loop*`` rows) were placed in their groups
without that check.

Run time
~~~~~~~~

In a timing trial each row ran on seeds 1998 and 1999 with ``JOBS=2`` on
the eight-core machine, beside a synthesis run and other simulations (load
average 10 to 20). The times are sums over the runs of one seed.

======================================  ============  ============
Group                                   Wall time     CPU time
======================================  ============  ============
default build, injected traffic         74 s          66 s
default build                           1,088 s       747 s
other builds                            265 s         226 s
unit benches                            116 s         101 s
all                                     1,545 s       1,140 s
======================================  ============  ============

The longest runs are ``inval_prefetch_race`` (143 s), ``perf_prefetch_off``
(98 s) and ``inval_fetch_stream`` (67 s). The sweep also builds its models,
two at a time, which took 19 minutes in the trial, 13 of them for the unit
benches. From
these figures, 40 seeds take about 8.9 hours with ``JOBS=2`` and 3.5 to 4.6
hours with ``JOBS=4`` on four free cores (from the CPU and from the wall
times). With ``JOBS=8`` they take about 2 hours, but only on a machine with
no other load. A trial with eight jobs beside the synthesis ran the first
group more slowly than two jobs did. Every run is killed after 600 s, and in
that trial one run of ``uc_switch_redirect`` took 385 s of wall time for
64 s of CPU time, so a loaded machine also risks false timeouts.

Failing seeds
~~~~~~~~~~~~~

A failing seed is run a second time to confirm it, and is then kept as a row
``<test>_s<seed>`` of the list, with the plusargs of its test and the seed in
both ``+seed`` and ``+verilator+seed+``. Until its cause is fixed the row is
listed in ``dv/tests/known_issues.txt`` ("fails on seed N" and the check). A
row ``unit_<bench>_s<seed>`` runs the bench ``unit_<bench>``.

Results
~~~~~~~

The sweep below ran on the RTL of commit ``4ee4fdf`` with ``SEEDS=40
SEED_BASE=2000 JOBS=2``, beside other work, and was stopped in its second
group after three seeds. Its first group ran with the testbench of that commit, and
the later groups with the probe change described below. The table gives only
the rows whose 40 runs had all finished, which are those of the first group
(640 runs, all passed, with no assertion message in their logs). The timing
trial on seeds 1998 and 1999 ran on the same RTL.

======================================  ==========  ===========  ======
Test                                    Seeds       Runs passed  Failed
======================================  ==========  ===========  ======
``random_mixed_1``                      2000-2039   40 of 40     0
``random_calls_3``                      2000-2039   40 of 40     0
``random_loops_4``                      2000-2039   40 of 40     0
``random_branchy_5``                    2000-2039   40 of 40     0
``random_ras_6``                        2000-2039   40 of 40     0
``random_inval_prefetch``               2000-2039   40 of 40     0
``uc_switch_redirect``                  2000-2039   40 of 40     0
``uc_fencei``                           2000-2039   40 of 40     0
``replay_direct_calls``                 2000-2039   40 of 40     0
``overlap_streams``                     2000-2039   40 of 40     0
``fencei_traffic``                      2000-2039   40 of 40     0
``paging_lazy``                         2000-2039   40 of 40     0
``satp_write``                          2000-2039   40 of 40     0
``ptw_slow``                            2000-2039   40 of 40     0
``pmp_write_traffic``                   2000-2039   40 of 40     0
``deliver_backpressure``                2000-2039   40 of 40     0
every swept row, timing trial           1998-1999   301 of 302   1
======================================  ==========  ===========  ======

A second sweep ran on the RTL of commit ``a71caff``, which differs from
the final RTL only by the registered incrementer of the fast path's F2
check, with ``SEEDS=40 SEED_BASE=2000 JOBS=5 SWEEP_GROUPS='injected|other|unit'
make sweep``. The first group passed all 640 runs. The 21 rows of the other
builds passed every seed that ran, 31 to 34 seeds each (690 runs), when the
sweep was stopped to free the machine. The unit benches and the second group
did not run on that RTL.

``uc_inclusion_probe`` failed on seed 1999 of the trial, and again when it
was run a second time: ``inclusion probe hits read after the kill: 0, expected
at least 30`` at cycle 20818, with no hit passed over either. The probe had
taken the line at ``0x8000_0080`` at cycle 118. That line holds the end of
``uc_kill`` behind its loop, so the program reaches it only on a wrong path
until the loop ends, and an invalidation removed it by cycle 422. The probe
then waited on a line that the micro-op cache never delivered again. This
was a fault of the testbench, not of the design, so the probe now takes a
line only from a correct-path hit. Seed 1999 is kept as the row
``uc_inclusion_probe_s1999``. With the change, seeds 1998 to 2009 and the
row's own seed (243) pass with 57 to 75 hits caught (64 on seed 1999), and
the logs of seeds 1998 and 243 are the same as before the change. The
sweep's runs of ``uc_inclusion_probe`` use the fixed probe.

Earlier sweeps
~~~~~~~~~~~~~~

The sweeps of this part ran on earlier RTL and were not repeated on the
present RTL except as part of the sweep above.

The last sweeps ran on the RTL of commit ``314aa9b``, which has the review
fixes of this landing (the reset ready, the fill choice, the PMP
legalization, the TAGE training and the prefetcher read port). Every unit
bench of the table reads ``+seed``, and ``uc_fencei`` runs the program
given in the tests of "Fast path and prediction".

=====================  ==========  ===========  ======
Test                   Seeds       Runs passed  Failed
=====================  ==========  ===========  ======
``unit_ras``           1000-1099   100 of 100   0
``unit_uopq``          1000-1099   100 of 100   0
``unit_ftq``           1000-1099   100 of 100   0
``unit_itlb``          1000-1099   100 of 100   0
``unit_tage``          1000-1099   100 of 100   0
``unit_ind``           1000-1099   100 of 100   0
``unit_pred_train``    1000-1099   100 of 100   0
``unit_icache``        1000-1099   100 of 100   0
``uc_fencei``          1000-1099   100 of 100   0
=====================  ==========  ===========  ======

The 100 logs of each of the eight benches all differ once the line that
names the seed is left out. On the seed of its row a bench draws the random values it drew
before it read ``+seed``. For ``unit_ras``, ``unit_uopq`` and ``unit_ftq``
the log of that seed was compared with the old bench's and is the same apart
from that line. The fixes to ``unit_icache`` and ``unit_tage`` described
next came before the runs of the table.

``unit_icache`` first failed on 29 of the seeds 1000 to 1080, where that
sweep was stopped, 22 times on the probe check and seven times on residency.
Two of the bench's models were at fault. A prefetched block that crossed a
page went on to the next page up, outside the pool, so set 0 could evict a
pool line that the bench still held resident. And an invalidated line was
dropped from the bench's list of the last eight probes, which then reached
back past eight probes. With both fixed, seeds 1008 and 1074 still failed:
the prefetcher probed a line again while the bench held it as one of the
last eight probed lines. A read of the RTL and a trace of the ring found a
third fault of the bench. It counted the probe handshake before it drew the
cycle's fetch flush, and a flush lets a probe that waits on a demand
allocation go in the same cycle, as :doc:`icache` states, so that probe was
never counted. The bench now counts the probe after the last input change of
the cycle, and both seeds pass. The table gives the sweep after this fix. Their rows set ``+verilator+seed+`` as well,
because the bench's log also depended on Verilator's seed: the request of
its first directed case was built by an initializer that ran at time zero,
before the bench seeded its random numbers and filled its page pool. It is
now assigned after seeding. No control register of the instruction cache or
the prefetcher was found without a reset. Because a crossing block now stays
in the pool, the row of
``unit_icache`` sends other prefetch traffic than before on its own seed.

``unit_tage`` first failed on seed 1081 in its directed reset case. The case
took the first four starts of its pool, two of which shared an index on the
reset history, so one took the other's entries and the expected hit in the
longest table could not happen. The case now takes the first four starts
with distinct indexes. The other 99 seeds give the same logs as before that
change.

``uc_fencei`` met a fence.i with hits in flight 11 to 38 times a run (28 in
the median run).

The random top-level tests were swept again after the micro-op queue's ready
changes (see :doc:`slow_path`, "Micro-op queue"), first on the RTL with the
fast path's change alone and then on the final queue. Each run passed with
``TEST PASSED`` and no assertion message.

=================================================  ============  ===========  ======
Tests and RTL                                      Seeds         Runs passed  Failed
=================================================  ============  ===========  ======
the default-build tests, fast path's change only   3000-3039     680 of 680   0
``random_mixed_2``, the same RTL                   3040-3079     40 of 40     0
six rows of the other builds, the same RTL         3000-3039     240 of 240   0
the default-build tests, queue before the slow     4000-4039     640 of 640   0
path's change
``random_mixed_2``, the same RTL                   4040-4079     40 of 40     0
the default-build tests, final queue               5000-5039     640 of 640   0
``random_mixed_2``, final queue                    5040-5079     40 of 40     0
the six ``reduced_*`` rows, final queue            5000-5039     240 of 240   0
five rows of the other builds, final queue         5000-5039     200 of 200   0
the six ``reduced_*`` rows, commit ``cbf2ccc``     1-50          300 of 300   0
``reduced_alu_straight`` on ``+seed=301``, the     1-200         200 of 200   0
same RTL, Verilator's seed only
six random rows, decoders' squash change           7000-7019     120 of 120   0
=================================================  ============  ===========  ======

The 16 default-build tests are ``random_mixed_1``, ``random_calls_3``,
``random_loops_4``, ``random_branchy_5``, ``random_ras_6``,
``random_inval_prefetch``, ``uc_switch_redirect``, ``uc_fencei``,
``replay_direct_calls``, ``overlap_streams``, ``fencei_traffic``,
``paging_lazy``, ``satp_write``, ``ptw_slow``, ``pmp_write_traffic`` and
``deliver_backpressure``, whose back end stalls 85% of cycles and keeps the
queue full. The other builds' rows are ``random_no_uop_cache``,
``uc_no_uop_cache_switch``, ``inval_fetch_stream``, ``random_no_prefetch``,
``pmp_no_prefetch`` and ``indirect_no_table`` (all but the last on the final
queue). The final queue is that of commit ``b7d0172``, on which
``unit_uopq`` also passed 100 of 100 seeds (6000 to 6099). ``random_mixed_2`` gets seeds
of its own, because its plusargs differ from ``random_mixed_1``'s only in the
seed that a sweep replaces, so on the same sweep seed the two runs are the
same. The first sweep also ran it on seeds 3000 to 3039, and those 40 runs
(counted in its 680) repeat ``random_mixed_1``'s. The earlier sweep below
counted such duplicates too. The two runs on commit ``cbf2ccc`` looked
for the micro-op counter mismatch of the netlist test (:doc:`netlist`,
"Counter mismatch") and came before the decoders' squash change. The six
random rows after that change are ``random_mixed_1``, ``random_branchy_5``,
``random_calls_3``, ``uc_switch_redirect``, ``reduced_random_mixed`` and
``reduced_mixed``, and no run hit ``PartialSquashKeepsRing``. How often
these runs meet a squash without ``all`` was not counted.

The rows of the prediction check, the 17 micro-op block and the P2 races ran
on the RTL of commit ``67ecdf1``, which still has the fast path's check on the
micro-ops and reads only the hit ways of a P2 block. Each passed on its own
seed and on seeds 3000 to 3004.

============================================  ===========  ======
Tests                                         Runs passed  Failed
============================================  ===========  ======
the three ``fastcheck`` rows                  15 of 15     0
``uc_amo_17`` and the ``uc_amo_17_*`` rows    20 of 20     0
the eight ``race_p2_*`` rows                  40 of 40     0
============================================  ===========  ======

The first sweep of ``race_p2_evict`` and ``race_p2_inval`` missed their
``race_*`` counts on one seed each, with the fixed 20-cycle L2 and with
invalidations that mostly fell on other lines. ``race_p2_evict`` now turns the
fixed L2 off and ``race_p2_inval`` runs its own program at 10 %, and both
pairs of rows were swept again. Over the sweep each ``fastcheck`` run cut at
least 87 blocks from the micro-op cache by a false slot, 29 by a slot inside
an instruction, 116 by a slot of another type, 29 by a ``jal``, 28 by a
``c.j`` and 77 by a wrong target. ``uc_amo_17_redirect`` delivered the
17 micro-op block from the micro-op cache at least 395 times a run, with a
worst redirect latency of 6 cycles.

An earlier sweep ran on the RTL before the review fixes and was not repeated
on the present RTL:

==========================================  ==========  ===========  ======
Tests                                       Seeds       Runs passed  Failed
==========================================  ==========  ===========  ======
the nine ``random_*`` tests                 1000-1099   900 of 900   0
four unit benches, listed below             1000-1099   400 of 400   0
``unit_uc``                                 1000-1099   97 of 100    3
``uc_fencei``, the old program              1000-1099   74 of 100    26
14 other tests with random traffic          1000-1027   392 of 392   0
==========================================  ==========  ===========  ======

The four benches are ``unit_predecode``, ``unit_uc_fill``,
``unit_tage_table`` and ``unit_early_arb``. The three ``unit_uc`` seeds
(1059, 1065 and 1084) fail on the same check: the fast path allocates one
micro-op fewer than the bench's model for a block whose last instruction
straddles into the next window. The cause was in the fast path: its parcel
rebuild merged the next window's line at parcel 16 into the high half of an
AMO straddling from parcel 15, which lost the crack (:doc:`design_review`,
"Review of the integrated design"). After the fix the three rows pass, and
``unit_uc`` passed all 100 seeds 1000 to 1099 again (``SEEDS=100
SEED_BASE=1000 JOBS=1 TESTS='unit_uc' dv/run_tests.sh``). On the 26 seeds of ``uc_fencei`` no
fence.i met micro-op cache hits in flight. A trace of seed 1000 with the old
program on the present RTL shows why. The fetch behind the program's fence.i
fell through into code that the micro-op cache did not hold, because the
fence.i redirect always ends its block there and the predictor never learns
the branch after it. The eight benches of the first table ran in that sweep
too, but they ignored ``+seed`` then, so those runs repeated one or two
stimuli and are not counted.

Coverage
--------

``make test`` builds every model with ``--coverage-line --coverage-user``, and
each test writes its counts to ``build/tb/coverage/<test>.dat``
(``COVERAGE=1 dv/run_tests.sh`` does the same for a subset). ``make coverage``
runs the tests and then ``dv/scripts/coverage.py``. The script merges the
data of the passing tests with ``verilator_coverage --write``, writes
annotated sources to ``build/coverage/annotated`` and the uncovered lines and
branches to ``build/coverage/files.txt``, and sums the merged records of the
files under ``rtl/``. The testbench gets no line coverage
(``dv/coverage/testbench_off.vlt``), but its cover properties and covergroups
are kept.

We count as follows.

* A line is a source line inside the span of a line or branch record. It is
  covered when any record over it counted at least once.
* A branch is a branch record: each arm of an ``if`` (also the missing
  ``else``) and each result of a ``?:``. Verilator records ``case`` items as
  line blocks, so an unreached item shows up in line coverage.
* The instances and builds of one source record are merged. The tests of all
  four builds and the unit benches count together, and a failed test counts
  nothing.
* A cover point is a ``CU_COVER`` of the RTL or of ``cu_tb_props``, or a bin
  of a covergroup of ``cu_coverage``, and it is hit when it counted at least
  once. A ``CU_COVER`` of the sources that is missing from the data is not
  hit.

The target is 90 % of the lines and of the branches of ``rtl/`` in all, and
every cover point hit. The script prints each miss. A miss listed in
``dv/tests/known_issues.txt`` (as ``coverage_lines``, ``coverage_branches`` or
``cover_<module>.<name>``) is printed as a known issue, and any other miss
fails the target. It also fails when it cannot run: a missing log, or missing
data of a passing test, an error of ``verilator_coverage``, a record it cannot
read, or an exclusion that excludes nothing.

Each line of ``dv/coverage/exclusions.txt`` names a file, a line, a range or
a covergroup bin, and the reason. Only code or bins that cannot be reached by
design are excluded. Today these are the bins that Verilator makes although
the covergroup rules them out (``binsof`` is ignored and automatic bins span
all values of the 3-bit type). No RTL line is excluded.

Figures
~~~~~~~

The figures below were measured by ``dv/scripts/coverage.py`` (the script of
``make coverage``) on the data of one ``make test`` run of the whole list,
from ``.ci/run`` on an eight-core machine, on this landing's tree. All 109
tests with coverage data passed and are counted.

===========  ===================  ===================  ============
Unit         Lines                Branches             Cover points
===========  ===================  ===================  ============
``decode``   96.0 % (474/494)     96.0 % (48/50)       4 of 5
``ftq``      100 % (257/257)      100 % (68/68)        19 of 19
``hist``     99.4 % (486/489)     99.4 % (171/172)     22 of 22
``icache``   100 % (356/356)      100 % (122/122)      13 of 13
``itlb``     100 % (349/349)      100 % (120/120)      18 of 18
``mem``      100 % (8/8)          100 % (4/4)          none
``pred``     98.7 % (551/558)     98.3 % (177/180)     15 of 15
``slow``     99.6 % (493/495)     98.7 % (148/150)     19 of 19
``uc``       99.7 % (1019/1022)   98.0 % (292/298)     15 of 15
top          100 % (48/48)        100 % (22/22)        2 of 2
testbench                                              84 of 84
all          99.1 % (4041/4076)   98.8 % (1172/1186)   211 of 212
===========  ===================  ===================  ============

Line and branch coverage meet the target. The one cover point missed was
``PartialSquash`` of the decoders, a squash without ``all`` that drops ring
entries. That cannot happen (:doc:`slow_path`, "Decoders"), so the cover
point is now the assertion ``PartialSquashKeepsRing``, and the decoder logic
that only such a squash used was removed. The figures above were measured
before that change. The largest
uncovered areas are the decoder's rarely used encodings (``cu_decoder``,
``cu_rvc_expand``), the register unit's writes to locked PMP entries, and a
target carry down into the next 1 MiB region in ``cu_pred``. No test was
added for them yet.

Instrumentation does not change the simulated cycles. Every figure of
"Measurements" and "Fast path and prediction" was the same with and without
it. On seven top-level tests the simulation CPU time grew by about 10 % and
the C++ build of the default model by about 34 % (246 s against 184 s of CPU
time). Without ``testbench_off.vlt`` the simulations grew by about 36 %. So
``make test`` collects the data itself, and ``make coverage`` adds only the
merge, which takes a few seconds.

Cover points
~~~~~~~~~~~~

The plan's cover points are the ``CU_COVER`` points of each module and the
bins below. ``make coverage`` prints each with its count.

==================  ==========================================================
Covergroup          Bins
==================  ==========================================================
``uop_cg``          class of every correct-path micro-op (16 bins), ``rvc``,
                    cracked half
``deliver_cg``      lanes delivered (0, 1 to 7 each, 8) crossed with back-end
                    ready
``redirect_cg``     cause (6 bins), control-transfer type (7 bins) crossed
                    with ``taken``
``fault_cg``        page or access fault, ``fault_second``
``ras_cg``          traced return-stack depth: 0, 1 to 31, 32
==================  ==========================================================

The ``cover property`` points of ``cu_tb_props`` are ``DeliverEightLanes``,
``DeliverStalledFull``, ``RedirectWhileDelivering``, ``ArBackpressure`` and
``RStalled``. The ``coverage:`` line of each test calls
``get_inst_coverage()``, which reads 0 in Verilator, so only the merged data
counts. The ``+expect_<name>`` points of "Fast path and prediction" are not in
the data. Each is checked by the test that names it.

Measurements
------------

``perf_decode`` runs ``perf_straight``, a loop of 512 32-bit ALU instructions,
with the back end always ready, no injections and the micro-op cache off.
With the cache on, the loop is delivered from it after the first pass and the
rate is the cache's, not the six decoders'. After 2,100 instructions the
lines are resident and the loop branch is learned. From there to the end the
testbench divides the correct-path instructions by the cycles. It also counts
the micro-ops delivered in that window and fails the test if any of them has
``from_uc`` set. It prints ``decode path: X.XX instructions per cycle, I
instructions in C cycles, U micro-ops delivered, F from the micro-op cache
(target 4.5)``.

``perf_redirect`` runs ``branchy``, whose branches follow a pseudo-random
sequence, with the back end always ready. Its figure is the latency of a
redirect that the slow path serves from the instruction cache, and the
specification limits it to 9 cycles. A redirect counts when it comes after
the first 500 instructions, its target line was filled and not invalidated or
cleared by ``fence.i`` since, and the first micro-op delivered after it has
``from_uc`` clear. Redirects served by the micro-op cache are checked against
their own limit of 6 cycles by the ``uc_redirect_*`` rows. Once ``branchy``
is warm, the cache serves nearly all of its redirects, so this row runs with
the cache off as well. The latency is the cycle of the first delivered
micro-op minus the redirect cycle. The test fails when the worst latency is
above 9 cycles or when fewer redirects count than ``+perf_redirect_min``
asks for (100 in the row, 1 by default, so an empty sample fails). It prints
``redirect latency, slow path: worst W mean M cycles over N redirects, H
micro-op cache hits left out (limit 9)``.

Both rows turn the cache off with ``+uop_cache_off=1``, which writes
``cuctrl`` bit 0 to 0 in cycle 1 after every reset and reads the register
back. We chose the register over the ``no_uop_cache`` build so that the
figures are those of the build that ships. On the rows' seeds the
``no_uop_cache`` build gives the same figures.

``steady_loop`` runs ``steady_loop``, 2,000 iterations of a loop with a
direct call and its return, a conditional branch that is always taken, one
that is never taken, and mixed 16- and 32-bit code. Its blocks fit in the
micro-BTB, so after the warm-up :doc:`microarchitecture` ("Training") expects
no override, early redirect or back-end redirect. The testbench reads all
counters at log position 2,800 (``+steady_start``) and again at 25,200
(``+steady_end``) and fails if ``cuoverrides``, ``cuearly`` or
``curedirects`` differ between the two reads. It prints a ``steady window:``
line for each.

``perf_prefetch`` and ``perf_prefetch_off`` run ``footprint``, 256 KiB of
straight 32-bit code executed once, with the fixed 20-cycle L2 and a quiet
back end, in the default and the ``no_prefetch`` builds. Each reads the
counters at the end and prints ``icache stall: N cycles`` from
``EvIcacheStall`` (demand-miss stall cycles) with the prefetch request and
drop counts. ``dv/run_tests.sh`` then compares the two and prints
``prefetch benefit: A stall cycles with the prefetcher, B without, reduction
R% (target 40%)`` as the pseudo-test ``prefetch_benefit``. It fails when
either figure is missing, either test failed, ``B`` is zero or the reduction
is below 40 %.

A figure below its target fails the test. In ``make test``, ``perf_decode``
measures 5.97 instructions a cycle (18,465 instructions in 3,091 cycles,
18,507 micro-ops delivered, none from the micro-op cache) and
``perf_redirect`` a worst slow-path latency of 8 cycles, mean 7.01, over 179
redirects.

Fast path and prediction
------------------------

``cu_fast_monitor`` watches the delivery, redirect, AXI, invalidation and
trace ports after the back end has taken each cycle's lanes. It uses
``from_uc`` to tell the two paths apart and the back end's verdict on each
lane (``lane_correct``) to tell the correct path from the wrong one. Its
knobs are plusargs, and every run prints a ``fast path:`` line with its
counts. Windows are given as positions in the commit log, so a figure is
taken after warm-up and before the loop exit.

Checks
~~~~~~

Paths
  Every micro-op of one block must come from the same path. In a build
  without the micro-op cache ``from_uc`` must be 0.

Inclusion (``+uc_inclusion=1``, Bare mode)
  We keep our own view of which lines the instruction cache can hold. A line
  leaves it at an invalidation handshake, at a ``fence.i`` redirect and when
  the unit requests it on AR (a request proves the line was absent). It comes
  back with its last beat, unless an invalidation or ``fence.i`` made the
  request stale. With ``+uc_evict_known=1`` it also leaves once 16 other lines
  of its set have been installed since the slow path last delivered from it
  and no invalidation freed a way of the set meanwhile. The pseudo-LRU tree
  has then chosen it, provided nothing else of the set was read between the
  installs, so only ``uc_kill_evict``, whose sweep reads each line once, uses
  this rule. A ``from_uc`` micro-op whose first or last byte lies in a line
  that has left is a failure once a back-end redirect came after the line
  left, or when the trace record before its block's own came after the line
  left. P2 hands a block to the FTQ only in a cycle in which P3 is empty or
  finishes its block, so no block is steered before the record ahead of its
  own. Its own record can come much later, because P3 holds a call while the
  return stack is full, and a block offered in its P2 cycle waits in F1
  meanwhile with the micro-ops it has read. For example, in
  ``reduced_ras_inval`` the block of FTQ entry 3 at ``0x8000_001e`` is offered
  and read in cycle 147, P3 holds it from 148 on, its line is invalidated in
  159, and the block is traced in 166 and delivers the old micro-ops in 168.
  The row must show at least three such micro-op cache blocks
  (``+expect_early_uc=3``). A block that entered before the kill may wait in
  the queue for any time (see :doc:`interface`, "Line invalidation"). Note
  that the trace records are the only bound on the steer time at the ports, so
  a block that entered before the kill but was steered after it is not caught.
  A lost kill is still caught once blocks that entered after it reach the
  cache. ``+uc_inclusion_probe=1`` treats a hot line as killed without telling
  the design and counts the hits the rule would fail
  (``+expect_probe_caught``), which shows that the rule still catches a read
  after a kill.

Resident loops (``+resident_from``, ``+resident_to``)
  Inside the window every correct-path micro-op must have ``from_uc`` set.

Delivery rate (``+rate_from``, ``+rate_to``, ``+rate_min``)
  Correct-path micro-ops divided by the cycles of the window, against
  ``+rate_min`` (6.0 unless given). Both ends lie on the loop head, so the
  window holds whole iterations. The line is ``uop cache delivery: <kernel>
  X.XX micro-ops per cycle``.

Redirect latency (``+uc_latency_from``)
  For every back-end redirect after that position, the latency is the cycle
  of the first micro-op delivered after the redirect cycle minus the
  redirect cycle. It counts as a micro-op cache hit when that micro-op has
  ``from_uc`` set (limit 6), and as an instruction cache hit when it does not
  and the target line is held (limit 9). The worst case fails the test.

Path switch (``+switch_from``)
  A switch is a correct-path block whose FTQ entry follows the previous
  block's, with no back-end redirect between them, and whose ``from_uc``
  differs. Its bubbles are the cycles with ``deliver_ready_i`` high and no
  valid lane between the last micro-op of the first block and the first of
  the second. More than one bubble fails the test, and so does a run with no
  switch in either direction. We hold a switch to the limit when its two
  blocks were traced on consecutive cycles, and count the others apart,
  because a gap between the traces comes from the predictor (an override
  costs two cycles) and not from the switch. A switch within 16 cycles of an
  AR handshake is counted apart too, because the slow block may be waiting on
  a miss.

  A block traced right after its predecessor can still be steered or read a
  cycle late, and the switch then shows two bubbles. That happens when a fill
  that had waited its limit took the lookup of its micro-op cache rows, so it
  was held in its P2 cycle, and when P3 lengthened it into a half-line that
  its first cache request did not read. Neither delay depends on the path of
  the block before, so neither is a switch cost, but the ports cannot tell
  them from one, so the monitor counts them and a failure must be checked
  with ``+offer_trace=1`` (see "Blocks offered at P2").

Stale slots (``+no_false_taken=1``)
  No micro-op that is not a branch or jump may carry ``pred_taken``. A
  predicted slot that holds an ordinary instruction must end the block with
  the front end's own early redirect on either path.

Prediction check (``+cut_check=1``)
  ``cu_cut_checker`` runs the check of :doc:`slow_path` ("Prediction check")
  on every correct-path block, in ``cu_ref_model``, from the block's trace
  record and the bytes of the image. The entry parcel is the offset of the
  block's first micro-op. Each instruction must arrive at the model's offset
  with the model's ``pred_taken``, ``block_end`` must sit on the last
  instruction that survives the cut, and the block must hold the model's
  count of micro-ops. After a cut the next block must start at the model's
  redirect target unless a back-end redirect comes first. A back-end
  redirect at a direct jump fails too, and so does one at a direct branch
  that was predicted taken and taken, because the front end resolves both.
  A block with a fault micro-op or without a trace record is not checked,
  and one that a back-end redirect cuts is not counted. The ``cut check:``
  lines give the blocks checked and the cuts of each kind by path.

Rows of a hot block (``+race_pc``)
  ``cu_row_race`` takes the micro-op cache sets of the window at
  ``+race_pc`` and of the window after it, which a block offered in its P2
  cycle reads in every way. The ports show neither that read nor a fill
  write, so the ``race_*`` points below count events in these rows with
  fast-path micro-ops of the hot block delivered around them. The
  ``row race:`` line gives each count with and without that condition.

Prediction accuracy (``+mpki_from``, ``+mpki_to``, ``+mpki_max``)
  Back-end mispredictions per 1,000 correct-path instructions in the window.
  A run without ``+mpki_max`` fails, unless ``+mpki_info=1`` asks only for
  the figure.

Cover points
~~~~~~~~~~~~

A test that names a cover point with ``+expect_<name>=N`` fails when it is
hit fewer than N times.

==========================  ================================================
Cover point                 Hit when
==========================  ================================================
``switch_redirect``         a back-end redirect is presented in a cycle in
                            which, or one cycle after, consecutive delivered
                            micro-ops change path
``fencei_in_flight``        a ``fence.i`` redirect is presented while
                            ``from_uc`` micro-ops were delivered in that cycle
                            or the one before
``kill_both``               a line with both windows cached is killed, and
                            each window next comes from the slow path (see
                            below)
``wrong_overflow``          a traced block pushes at return-stack depth 32 and
                            a later back-end redirect squashes it
``fast_early_end``          a fast-path block ends at an ordinary instruction
                            before its sixteenth parcel
``uc_blocks``               a block starting at ``+uc_block_pc`` is delivered
                            whole from the micro-op cache with
                            ``+uc_block_uops`` micro-ops
``override_stall``          a block overridden right after an override, with
                            delivery held in its P2 cycle, delivered from the
                            micro-op cache (see below)
``kill_stalled``            a ``kill_both`` line whose kill came while the
                            back end held micro-op cache hits of the line
``install_held``            a line installed into the instruction cache set
                            of another line whose micro-op cache hits the
                            back end holds
``fencei_stalled``          a ``fence.i`` redirect presented while delivery is
                            held with a micro-op cache hit on lane 0
``uc_replaced``             a block start delivered whole from the micro-op
                            cache earlier comes from the slow path, while its
                            line stayed in the instruction cache
``ftq_full``                a block is traced with 48 uncommitted blocks
``ftq_from_empty``          a block is traced that was enqueued into an empty
                            FTQ
``continuity``              an FTQ entry is traced again with its old start
``fast_false_slot``         a block delivered whole from the micro-op cache
                            that the model cuts at a slot on an ordinary
                            instruction
``fast_mid_insn``           the same at a slot on the second parcel of a
                            32-bit instruction
``fast_type``               the same at a slot on a control transfer of
                            another type or size
``fast_jal``, ``fast_cj``   the same at an unpredicted ``jal`` or ``c.j``
``fast_target``             the same at a direct transfer in its taken slot
                            whose target differs from the predicted one
``fast_real``               a block delivered whole from the micro-op cache
                            that ends at its taken slot with no cut
``race_fill``               a block of another window in the hot rows
                            delivered from the slow path, with the hot block
                            delivered from the micro-op cache in the 24
                            cycles before and in the 24 after
``race_evict``              a line of the hot rows installed, with the hot
                            block delivered from the micro-op cache in the 4
                            cycles before and in the 6 after
``race_inval``              the same for an invalidation of such a line
``race_fencei``             a ``fence.i`` redirect with the hot block
                            delivered from the micro-op cache in that cycle
                            or one of the two before
==========================  ================================================

The last eight points estimate from the ports what happens at the steer
stage, and each run prints them on its two ``steer:`` lines. An override
costs two bubbles on the trace port, so a block traced three cycles after its
predecessor, with consecutive pointers and no back-end redirect between, is
taken to follow an override. ``override_stall`` counts such a block that is
followed by its successor in the same way, whose P2 cycle (the cycle before
its trace) had ``deliver_ready_i`` low with eight lanes waiting, and whose
first micro-op has ``from_uc`` set. The FTQ occupancy is counted from the
youngest commit to the traced pointer, which is never more than the queue
holds, so 48 means full. For an empty queue every older block must be
committed, and training is assumed to free one entry a cycle from the cycle
after the commit acts. A continuity refetch re-enqueues the refused entry at
its old start, so ``continuity`` counts a pointer traced again with the same
start after a younger pointer, with no back-end redirect between. A
predecode early redirect whose target is that start would count too.

``kill_both`` follows each line through three steps, using the view of the
instruction cache from "Inclusion".

#. Correct-path micro-ops of both windows of the line are delivered with
   ``from_uc`` set while the line is held. A request of the line on AR,
   ``fence.i`` or a reset forgets the windows seen so far.
#. The line is killed while held: an invalidation handshake names it, or,
   with ``+uc_evict_known=1``, the eviction rule removes it.
#. For each of the two windows, the next correct-path micro-op delivered
   from it has ``from_uc`` clear. A ``from_uc`` micro-op of the window that
   comes before it ends the record without a count, unless it was still in
   flight at the kill (no back-end redirect since the kill, and the trace
   record before its block's own at or before the kill).

The point counts once for each line that completes the third step for both
windows. A ``fence.i`` redirect drops the records open at that moment,
because the refetch that follows it says nothing about the kill of one line.
A window is the 32-byte half of the line that holds the first parcel of the
micro-op. The ``fast path:`` line gives the windows refetched after a kill,
the lines counted and the records ended by a hit.

For example, in ``uc_kill_inval`` the loop at ``0x8000_0040`` fills both
windows of its line. After an invalidation of that line, micro-ops read
before it may still arrive from the micro-op cache. The first iteration read
after it comes from the slow path and counts the line once.

Two address spaces
~~~~~~~~~~~~~~~~~~

With ``+alias_page=80002000 +alias_source=80003000`` and Sv39 4 KiB pages,
``cu_addr_spaces`` rewrites the commit log so that the code of page
``0x8000_3000`` appears at ``0x8000_2000``. Before the jump into either
piece the back end writes ``satp`` with that piece's ASID (the seed for the
first, the seed plus one for the second) and redirects to the jump. The
walker maps the page to the second piece only under the second ASID and never
as a global page, and the reference model reads the second piece there while
that ASID is current. The BTB, the micro-BTB and the micro-op cache are then
stale in both directions.

Blocks offered at P2
~~~~~~~~~~~~~~~~~~~~

The environment's fast monitor is a ``cu_offer_monitor``, which extends
``cu_fast_monitor`` with what the ports tell about blocks offered in their P2
cycle. The steer stage is not visible, so we judge it by the time from a
block's trace record to the first cycle in which one of its micro-ops is on a
valid lane, taken or not. A block steered in its P2 cycle shows its first
micro-op two cycles after its trace on the fast path and three on the slow
path (see :doc:`uop_cache`, "Fast-path timing"). A block that waited as the
head shows it later, and so does one queued behind older micro-ops. The first
``offer:`` line gives these lags by path. With ``+offer_trace=1`` the
monitor also prints a line for each correct-path block once it is classified
(its entry, trace cycle, start, guessed and final range, path, lag and the gap
to its successor) and one for each path switch between consecutive entries,
with its bubbles.

Each correct-path block is classified once its successor is traced. A
successor one cycle after it means that P3 kept the micro-BTB's block, three
cycles an override. For an override we take the micro-BTB's range to be the
last final range traced for the same start, because that is what the
micro-BTB learned, or 16 parcels for a new start.

With ``+offer_check=1`` two checks run on every micro-op and trace record.

Cancelled blocks
  Every micro-op taken from the delivery port, on the correct path or not,
  must have ``pc`` equal to the start of the record last traced for its FTQ
  entry plus twice its ``offset``, and an ``offset`` below that record's
  length. A cancelled block is never traced and its entry goes to the block
  that replaces it, so a micro-op of it fails here even on the wrong path,
  where the scoreboard only decodes.

Trace pointers
  A traced FTQ pointer must follow the previous one or lie at or before it,
  as after a squash. A pointer further ahead means that the entries between
  were never traced, which is what a tail that kept a cancelled block shows.

``+offer_chain_from`` and ``+offer_chain_to`` give a window of log positions
in which no early redirect is due. The trace checker's chain breaks must not
rise inside it, so history left behind by a cancelled block fails there even
when it lies within the tolerance kept for early redirects.

The counts below take ``+expect_<name>=N`` like the cover points above.

========================  ======================================================
Count                     Hit when
========================  ======================================================
``offer_p2``              a block is steered in its P2 cycle, on either path
``first_miss``            from log position ``+first_miss_from`` on, a
                          slow-path block whose start never came from the
                          fast path follows a fast-path block of the entry
                          before it, traced one cycle later, within four
                          blocks after a back-end redirect, with no stall
                          since the fast block's trace and no line request
                          within 16 cycles. More than one bubble between the
                          two fails the test.
``offer_kept``            a fast-path block steered in its P2 cycle is not
                          overridden
``offer_shortened``       such a block is overridden to a shorter range
``offer_lengthened``      or to a longer one
``offer_lengthen_next``   a lengthened one whose guessed range ended in its
                          first window and whose final range ends in the next
``offer_bounced``         a slow-path block is lengthened by an override and
                          its start came from the fast path before. It was
                          steered in its P2 cycle, or it follows an override
                          and shows its first micro-op four cycles after its
                          trace (see below).
``cancel_override``       a block steered in its P2 cycle is overridden, so the
                          block behind it was in P2 at the override
``cancel_redirect``       a back-end redirect comes while blocks are traced in
                          its cycle or the one before, and the last block was
                          steered in its P2 cycle
``held_full``             a block is steered later than its P2 cycle and was
                          traced within two cycles of a stall with eight lanes
                          waiting
``held_miss``             a block is steered later than its P2 cycle and a line
                          request was outstanding at its trace
``offer_after_full``      a block steered in its P2 cycle was traced more than
                          a cycle after its predecessor, which was traced with
                          48 uncommitted blocks
========================  ======================================================

Tests
~~~~~

Kernels are RV64GC programs assembled with compressed instructions, as the
compiler emits them, except the two ``norvc`` loops. Each runs with the back
end always ready.

==============================  ==================================================
Test                            Checks
==============================  ==================================================
``uc_k_sum``                    14 instructions in one 32-byte block: loads, adds
``uc_k_copy``                   14 instructions in two blocks: loads, stores
``uc_k_hash``                   12 instructions in one block with ``mul``, ``mulw``
``uc_k_fp``                     12 instructions in two blocks, ``fmadd.d``, ``fsd``
``uc_k_mixed``                  24 instructions, one forward branch never taken
``uc_norvc12``                  twelve 32-bit instructions, 48 bytes, exactly 6.0
``uc_norvc17``                  seventeen 32-bit instructions, 68 bytes, three
                                blocks, bounded at 5.67 (``+rate_min=5.66``)
``uc_k_rows``                   16 blocks of 16 instructions, each starting at
                                parcel 8 of a window and ending in a jump five
                                blocks on, so every block needs new rows in both
                                banks (rows 1 to 9); 6.0 and resident from pass
                                100 of 130
``uc_k_long``                   2 KiB of straight compressed code over every row
                                of both banks; 6.0 and resident from pass 100 of
                                110
``uc_redirect_latency``         20 random branches over more blocks than the
                                micro-BTB holds, so redirects meet micro-BTB
                                misses; latency by path
``uc_redirect_branchy``         the same on ``branchy``
``uc_switch``                   a loop whose block at ``0x8000_0fe0`` owns an
                                instruction across the page at ``0x8000_1000``
                                and is never cached, behind a random branch that
                                often empties the queue; switch bubbles
``uc_switch_redirect``          the same loop with injected redirects, stalls and
                                short redirect delays; ``switch_redirect``
``uc_no_uop_cache_switch``      the same loop in the ``no_uop_cache`` build
``uc_fencei``                   ``fence.i`` as the last instruction of a block
                                whose next block is a loop of one window held in
                                the micro-op cache, and injected ``fence.i``;
                                inclusion, ``fencei_in_flight``
``uc_kill_inval``               invalidations of the line that holds both windows
                                of a resident loop; inclusion, ``kill_both``
``uc_kill_evict``               a resident loop, then 20 lines of its set, so the
                                instruction cache evicts its line; inclusion,
                                ``kill_both``
``uc_two_entry``                a loop that enters one window at parcel 0 and at
                                parcel 8; resident after warm-up
``uc_amo_17``                   ``amo`` with its block of 15 compressed
                                instructions and an AMO delivered whole from the
                                micro-op cache, 17 micro-ops; ``uc_blocks``
``uc_two_spaces``               two address spaces at one virtual page; no
                                ``pred_taken`` on an ordinary instruction,
                                ``fast_early_end``
``fastcheck``                   ``fast_check``, two address spaces at one page
                                whose eight windows train BTB entries that are
                                wrong in the other space (a taken slot on an
                                ordinary instruction, inside an ``addi``, on a
                                call where a plain ``jal`` is, on a ``c.bnez``
                                where a ``c.j`` is and back, with another
                                target, and no slot over a ``jal`` or ``c.j``);
                                prediction check, each ``fast_*`` kind
``fastcheck_stall``             the same with 30 % stalls
``fastcheck_burst``             the same with stalls of 1 to 6 cycles
``uc_amo_17_burst``             ``uc_amo_17`` with stalls of 1 to 6 cycles and
                                the prediction check
``uc_amo_17_redirect``          the block of ``amo`` behind a branch that follows
                                a xorshift sequence, so it is often the first
                                block after a redirect; ``uc_blocks``, redirect
                                latency
``uc_amo_17_redirect_burst``    the same with stalls of 1 to 6 cycles
``race_p2_fill``                a hot loop of one window at ``0x8000_1400``
                                called between ten cold lines of its two rows,
                                each 2 KiB above the last, which stay in the
                                instruction cache, so every pass writes fills
                                into the rows the loop reads; ``race_fill``,
                                inclusion, prediction check
``race_p2_evict``               the same with 24 cold lines, twelve in each of
                                two instruction cache sets, so every install
                                evicts a line of the hot rows. The cold lines
                                start at different parcels, so their BTB
                                entries stay and the prefetches of the next
                                lines land in later passes; ``race_evict``
``race_p2_inval``               ``race_p2_fill`` with its cold lines at different
                                parcels, as in ``race_p2_evict``, so that few
                                other lines are fetched, and invalidations in
                                10 % of cycles, most of them of lines of the
                                hot rows; ``race_inval``
``race_p2_fencei``              ``race_p2_fill`` with a ``fence.i`` ahead of
                                every pass and injected ones;
                                ``race_fencei``, ``fencei_in_flight``
``race_p2_*_burst``             each of the four with stalls of 1 to 6 cycles
``steer_shorten``               48 blocks that end after two branches, more
                                starts than the micro-BTB holds, so P3 cuts
                                each 16-parcel guess to 12 parcels, with the
                                back end stalled 60 % of cycles; final range,
                                ``override_stall``
``steer_shorten_burst``         the same with stalls of 1 to 6 cycles
``steer_alternate``             six windows whose branches flip every pass, so
                                P3 overrides every block, taken to not taken or
                                back, with 55 % stalls; final range and taken
                                slot, ``override_stall``
``steer_alternate_burst``       the same with stalls of 1 to 6 cycles
``steer_set_fill``              eight hot windows of one micro-op cache set
                                behind a ninth that runs from the slow path, so
                                its fill replaces a hot way close to the cycle
                                that window is due; ``uc_replaced``
``steer_set_fill_burst``        the same with stalls of 1 to 8 cycles
``steer_kill_inval_held``       ``uc_kill`` with invalidations and 50 % stalls;
                                inclusion, ``kill_both``, ``kill_stalled``
``uc_inclusion_probe``          ``uc_kill`` with 50 % stalls and a kill that
                                the design never saw; hits caught,
                                ``probe_caught``
``steer_evict_held``            a resident loop with a learned exit, then 17
                                lines of its instruction cache set, prefetched
                                while its last passes wait behind 60 % stalls;
                                inclusion, ``kill_both``, ``install_held``
``steer_fencei_held``           ``uc_fencei`` with 70 % stalls;
                                ``fencei_stalled``
``steer_redirect_head``         ``uc_redirect`` with redirects 0 to 2 cycles
                                after the decision, 20 % stalls and commits
                                without delay
``steer_continuity``            ``overlap_streams`` with 30 % stalls and short
                                redirect delays; ``continuity``
``steer_ftq_full``              ``steer_alternate`` with commits held up to 300
                                cycles; ``ftq_full``
``steer_ftq_empty``             ``calls`` under Sv48 with a slow walker that is
                                rarely ready, injections, commits without delay
                                and two resets; ``ftq_from_empty``
``offer_first_miss``            ``offer_first_miss``: a random branch sends each
                                pass into one or two cached blocks and on into
                                a window that is never cached, because its block
                                owns an instruction across a page; switch
                                bubbles, redirect latency, ``first_miss``
``offer_final_range``           ``offer_final_range``: four windows whose branch
                                flips every pass, a straight block and a tail,
                                all resident, then a block at ``0x8000_0fe8``
                                whose long range owns the instruction across the
                                page at ``0x8000_1000``, behind a block that
                                flips too; ``offer_kept``, ``offer_shortened``,
                                ``offer_lengthened``, ``offer_bounced``
``offer_cancel``                ``offer_cancel``: a random branch ahead of four
                                windows that P3 overrides every pass, with
                                redirects 0 to 2 cycles after the decision and
                                replays; ``cancel_override``,
                                ``cancel_redirect``
``offer_not_ready``             ``offer_not_ready``: eight short blocks over four
                                lines with 30 % stalls, invalidations and a 30 to
                                60 cycle L2; ``held_full``, ``held_miss``
``offer_ftq_full``              the same with commits held up to 300 cycles;
                                ``ftq_full``, ``offer_after_full``
``offer_lengthen``              ``offer_lengthen``: six blocks that start at
                                parcel 10 and flip between ending two parcels on
                                and running ten parcels into the next window,
                                all resident; ``offer_lengthen_next``
``offer_*_burst``               each of the above with stalls of 1 to 6 cycles
``ras_wrong_path_overflow``     recursion 20 deep whose base case is predicted to
                                recurse on past 32 entries; ``wrong_overflow``,
                                return-stack tops after every redirect
``tage_corr``                   a random branch and two that repeat its direction
``tage_loop24``                 an inner loop of 24 iterations
``tage_hist80``                 a branch not taken every 40th iteration, with two
                                history bits an iteration (80 bits)
``ind_path``                    a dispatch ``jr`` whose target follows the two
                                jumps before it (period 8, four handlers)
``ind_path_no_indirect``        the same in the ``no_indirect`` build, correctness
                                and the figure only
``tage_loop29``                 the loop exit kernel with 29 trips of four 32-bit
                                instructions, the outer loop at ``0x80b0_0022``
                                and the inner ``bne`` at ``0x80b0_0036``, from
                                the RAM contents of Verilator seed 7; bound 1
                                MPKI over 19,000 instructions after 4,000
``tage_loop29_init*``           the same from the RAM contents of seeds 8, 9, 19
                                and 23
``tage_loop29_no_uop_cache``    the five rows above in the ``no_uop_cache`` build
                                (also ``_init*``)
``tage_loop26``                 the same kernel with 26 trips, in both builds
                                (also ``_no_uop_cache``)
``tage_loop21``                 the same with 21 trips
``straddle_jump``               three loops of a cached block that ends in a
                                ``lui`` across its end and a block that owns an
                                instruction across a page and so runs on the slow
                                path. The upper half of the ``lui`` reads as a
                                ``c.j`` on its own, or as a ``jal`` with the next
                                parcel. The slow block reaches S2 while the
                                cached one waits in F2; prediction check,
                                inclusion
``straddle_jump_*``             the same with 30 % stalls (``_stall``), stalls of
                                1 to 6 cycles (``_burst``) and a 60 to 120 cycle
                                L2 (``_slow_l2``)
``early_order_stall``           eight cached blocks of 32-bit code whose starts
                                share a BTB set, each ending in a ``jal`` that F2
                                cuts when the BTB has lost it, and behind four of
                                them a fallthrough across a page whose ``jal``
                                only the wrong path fetches, so predecode cuts it
                                too, with 85 % stalls; the two early redirects
                                must take effect in FTQ order (the arbiter's
                                assertions), prediction check, inclusion
``early_order_burst``           the same with stalls of 1 to 20 cycles at 50 %
==============================  ==================================================

The ``straddle_jump`` rows check the entry parcel of :doc:`slow_path`
("Instruction starts") when the block before comes from the fast path. The
block after the ``lui`` has entry parcel 1, so its parcel 0 must never be
read as an instruction. When it is, S2 raises an early redirect to the false
jump's target, but the block is checked again after the squash and still
delivers up to its ``c.bnez``. The scoreboard then takes the micro-ops at
the jump's target for a wrong predicted target and redirects at the branch,
which only the prediction check fails ("back-end redirect at a branch
predicted taken to another target"). Without ``+cut_check=1`` the same run
passes with a few hundred chain breaks. The ``early_order`` rows need their
stalls, which keep the cached blocks waiting in F2 for room in the queue.
With the back end always ready the same program passes on the present RTL.

On the present RTL every ``straddle_jump`` row fails at the first such
redirect, at cycle 351 (``straddle_jump``), 367, 215 and 474, always the
block at ``0x8000_0fe8`` at offset 13. Both ``early_order`` rows stop on the
assertion ``RegisteredOnce`` of ``cu_early_arb``, after about 1,300 and
1,450 cycles. The ``tage_loop29`` rows from seeds 7, 8, 19 and 23 give
8.37 MPKI in both builds, one misprediction per outer iteration of 120
instructions, and those from seed 9 give 0. The 26 and 21 trip kernels gave
0 in every run we made, on 18 RAM states in the default build and 8 in the
``no_uop_cache`` build. The rows that fail are listed in
``dv/tests/known_issues.txt``.

The review cases of :doc:`design_review` that name the fast path are covered
as follows: override after steer and the failed provisional dispatch by
``uc_redirect_latency`` (redirects to blocks whose micro-BTB guess is wrong,
checked on the delivered stream), steer on the micro-BTB guess by the same
test's latency on micro-op cache hits, the fast-to-slow switch by
``uc_switch``, window ranges that replace each other by ``uc_two_entry``, the
fill unit after ``fence.i`` by ``uc_fencei``, the uncompressed 17-instruction
loop by ``uc_norvc17``, the false taken slot by ``uc_two_spaces`` and the
seventeen micro-ops by ``uc_amo_17``.

The ``steer_*`` tests drive the hazards of the steer stage: a block
overridden at P3 after the fast path refused it at P2, a fill or kill of the
lines that the next block hits, ``fence.i`` while hits wait, and redirects
and refetches while the queue is full, empty or refilling. The ports show
none of these cycles directly. The tests check the delivered stream (final
range, order, inclusion), and their cover points count the nearest port
events, so a count shows that the situation was around and not that the
exact cycle was hit.

The ``offer_*`` tests drive a block offered in its P2 cycle to both paths. Their
counts come from the lags above and say the same about exactness as the
``steer_*`` points. The cover points of ``cu_ftq`` and ``cu_uc`` that name the
P2 offer are meant to be hit by these rows:

=====================================  ==============================================
Cover point                            Rows
=====================================  ==============================================
``cu_ftq.P2OfferBoth``                 every ``offer_*`` row
``cu_ftq.P2OfferCancelOverride``       ``offer_cancel``, ``offer_final_range``,
                                       ``offer_lengthen`` and their burst rows
``cu_ftq.P2OfferCancelRedirect``       ``offer_cancel``, ``offer_first_miss``
``cu_ftq.P2HeldFastBusy``              ``offer_not_ready`` and every burst row
``cu_ftq.P2HeldSlowBusy``              ``offer_not_ready``, ``offer_ftq_full``
``cu_ftq.P2HeldFull``                  ``offer_ftq_full``, ``offer_ftq_full_burst``
``cu_uc_read.P2FirstMiss``             ``offer_first_miss``, ``offer_first_miss_burst``
``cu_uc_read.P2HitKept``               ``offer_final_range``, ``offer_lengthen``
``cu_uc_read.P2HitShortened``          ``offer_final_range``, ``offer_lengthen``
``cu_uc_read.P2HitLengthened``         ``offer_final_range``, ``offer_lengthen``
``cu_uc_read.P2LengthenNextWindow``    ``offer_lengthen``
``cu_uc_read.P2OfferCancelled``        ``offer_cancel``, ``offer_cancel_burst``
=====================================  ==============================================

No row is built to offer a P2 block to the slow path alone, so
``cu_ftq.P2OfferSlowOnly`` is left to the other tests.

We ran the twelve rows on the RTL of commit ``67ecdf1``, where late
conditions still gate the P2 enqueue, on their own seeds and on seeds 3000 to
3004 (``SEEDS=5 SEED_BASE=3000 JOBS=2``). All 72 runs passed, the longest
(``offer_ftq_full``) in about 30 s. The cover points of the RTL above were not in that tree, so their
counts were not seen. The table gives the lowest count of the five sweep runs
next to the bound of the row.

===========================  =======================================  =========
Row                          Lowest count in the sweep                Bound
===========================  =======================================  =========
``offer_first_miss``         ``first_miss`` 475, worst 1 bubble       150
``offer_final_range``        kept 1143, shortened 1251, lengthened    300, 300,
                             1112, bounced 138                        250, 50
``offer_cancel``             ``cancel_override`` 2759,                700, 100
                             ``cancel_redirect`` 425
``offer_not_ready``          ``held_full`` 650, ``held_miss`` 800     150, 400
``offer_ftq_full``           ``ftq_full`` 793, ``offer_after_full``   200, 100
                             419
``offer_lengthen``           ``offer_lengthen_next`` 1312             450
===========================  =======================================  =========

The burst rows have bounds of their own, set the same way.

A bounce in ``offer_final_range`` reaches the queue a cycle later than a
block sent to the slow path alone, and the cause is the cache request, not
the bounce. We traced it with ``+offer_trace=1`` on the RTL of commit
``4ee4fdf`` (seed 262). The block at ``0x8000_0fe8`` hits on its first
instruction and is guessed at three parcels, so S1 reads only the half-line
at ``0x8000_0fe0``. P3 lengthens it to 16 parcels, which reach the half-line
at ``0x8000_1000`` in the next page, so the fast path drops it and S1 sends
both halves again in the record cycle. The block then leaves S1 a cycle late
(see :doc:`slow_path`, "Cache request") and shows its first micro-op four
cycles after its trace. The same program and seed in the ``no_uop_cache``
build show the same four cycles for every block that P3 lengthens from 3 to
16 parcels. The block always follows an override of the block at
``0x8000_0fc8``, so the switch budget counts it apart, and ``first_miss``
leaves out starts that came from the fast path before.

Measured figures
~~~~~~~~~~~~~~~~

All figures come from ``make test`` and are printed on the summary lines
that the runner collects. The fast-path figures below are from a run
without the micro-op cache in the unit:

==============================  =================  ========================  ==================
Figure                          Test               Measured                  Bound
==============================  =================  ========================  ==================
Delivery, ``uc_k_sum``          ``uc_k_sum``       6.00, none from the       6.0 and resident
                                                   micro-op cache
Delivery, ``uc_k_copy``         ``uc_k_copy``      6.00, none cached         6.0 and resident
Delivery, ``uc_k_hash``         ``uc_k_hash``      6.00, none cached         6.0 and resident
Delivery, ``uc_k_fp``           ``uc_k_fp``        6.00, none cached         6.0 and resident
Delivery, ``uc_k_mixed``        ``uc_k_mixed``     6.00, none cached         6.0 and resident
Delivery, 12 x 32-bit           ``uc_norvc12``     6.00, none cached         6.0 and resident
Delivery, 17 x 32-bit           ``uc_norvc17``     5.67, none cached         5.67 (known miss
                                                                             of 6.0)
Redirect, micro-op cache hit    ``uc_redirect_*``  no hit                    6 cycles, worst
Redirect, I-cache hit           ``uc_redirect_     worst 8, mean 6.03 over   9 cycles, worst
                                latency``          2,024 redirects
Path switch                     ``uc_switch``      no switch                 1 bubble, worst
==============================  =================  ========================  ==================

The slow path alone reaches 6.00 on every compressed kernel because its six
decoders are the limit, which is why the kernels also require every
micro-op of the window to come from the micro-op cache.

The accuracy kernels were run with the tagged tables and the indirect table,
and once more on the bimodal base alone, without an indirect table, to show
that the base misses each bound. Both runs use the same seeds.

========================  ===============  ============  ===============
Test                      With TAGE and    Base alone    Bound
                          indirect table
========================  ===============  ============  ===============
``tage_corr``             37.22            76.77         46.1 (600 / 13)
``tage_loop24``           0.00             13.94         1
``tage_hist80``           0.00             5.00          1
``ind_path``              0.00             48.52         1
``ind_path_no_indirect``  67.78            not run       report only
========================  ===============  ============  ===============

The figures are mispredictions per 1,000 instructions. The first column is
from the ``make test`` run of ``.ci/run`` on this landing's tree, the base
alone from an earlier run on the same seeds. ``tage_corr`` runs 13
instructions an iteration on average, and its first branch comes from a
pseudo-random generator, so a fair coin would give about 38.5 there. The run
measures 37.22, so the generator's sequence is not fully unpredictable over
the 18,002 instructions of the run, which we have not examined further.

The prefetch figure comes from ``make test`` (pseudo-test
``prefetch_benefit``). Its last run, of the prefetch and invalidation tests
alone rather than the full list, measured 2,829 demand-miss stall cycles
with the prefetcher against 106,550 without, a reduction of 97.3 % against
the target of 40 %.

Formal
------

``make formal`` runs SymbiYosys on the micro-op queue and the fetch target
queue at small sizes, where the solver tries every input sequence. Each harness
in ``dv/formal`` instantiates the unit and a property module, which holds a
model of the queue written from the specification (:doc:`slow_path`,
:doc:`ftq`, :doc:`uop_cache`) and the properties. The harness adds the
interface rules as assumptions and leaves every other input free. The same
property modules are bound into the unit benches (``unit_uopq``,
``unit_ftq``), where every property is a concurrent assertion. Yosys accepts
only immediate assertions through ``read_slang``, so each property is written
once as a Boolean expression that holds in every cycle out of reset, and a
macro makes it an immediate assertion under ``FORMAL`` and an ``assert
property`` otherwise.

Each harness has a proof task and a cover task. The FTQ's ``prove`` task
runs ``abc pdr``, so a passing property holds at every depth. The micro-op
queue's two proof tasks are bounded. ``abc bmc3`` searches every input
sequence of up to 4 cycles from reset at 32 entries (``bmc``) and of up to 5
cycles (steps 0 to 4) at 8 entries (``bmc8``). Within 4 cycles the queue
fills, eight micro-ops leave at once, the fast path allocates behind an
unfilled slow-path block and a squash drops allocated blocks, as the cover
tasks show. The head wraps past the end of the ring with entries behind it
at step 6 at 32 entries, beyond that bound, and at step 4 at 8 entries,
inside it. Each further cycle of depth costs several times the one before.
At 16 entries a depth of 5 took 469 s in one run and ran into the time-out
in the next, so the wrap is checked at 8 entries.

The queue has no unbounded proof. We tried k-induction (``smtbmc`` with
yices and bitwuzla, k of 1) with strengthening lemmas in the harness: the
queue's registers equal the model's, every filled slot holds the model's
tag, owner and class, owners lie in the live FTQ window, and the noted end
of every block allocated since the last flush splits the queue by owner. The
induction step did not finish in 10 to 15 minutes at 32, 16 or 8 entries,
not even with the queue removed and the model's lemmas alone. ``abc pdr``
did not finish at 16 entries in 17 minutes either. The lemmas are therefore
not part of the harness, but they showed two gaps in the interface rules,
which are now closed (see Results).

The ``cover`` tasks run ``smtbmc`` and must reach every cover point of the
harness within their depth, which shows that the assumptions leave full
queues, squashes and both paths reachable. A property that fails, a property
left undecided, a cover point not reached, a missing tool, a crash and a
time-out (540 s per task, and ``FORMAL_TIMEOUT`` of 600 s around each) all
fail the target, unless ``dv/tests/known_issues.txt`` lists the property as
``formal_<harness>.<property>``. The script prints one line per property
with its result and depth, and the tasks run side by side.

Sizes
~~~~~

The depths come from the ``CU_UOPQ_DEPTH`` and ``CU_FTQ_DEPTH`` macros of
``cu_pkg``, and the index widths follow them. Without the macros the
package gives the shipped 64 and 48.

=====================  ==================================================
Harness                Size
=====================  ==================================================
``cu_uopq_formal``     32 micro-op queue entries (``bmc``, ``cover``) and 8
                       (``bmc8``, ``cover8``), each with a window of four FTQ
                       entries. At 8 entries a block holds at most 8
                       micro-ops.
``cu_ftq_formal``      three FTQ entries, which like 48 is not a power of
                       two, so the wrap and age arithmetic is the shipped
                       one.
=====================  ==================================================

The queue's lane select and room check are sized for a block of 17
micro-ops in any queue depth, so the 8-entry tasks read the shipped RTL as it
is. A block larger than the queue can never be allocated there, so the harness
offers blocks of at most 8 micro-ops at that size. Lanes 8 to 16 of
``fast_uops_i`` are therefore written only in the 32-entry tasks, and at 8
entries a block of either path waits for an empty queue, as the specification gives
for a queue smaller than a block.

Micro-op queue
~~~~~~~~~~~~~~

The model keeps the head and tail as positions and, per position, a filled
bit, a fault bit, the FTQ pointer of the allocating block and a tag, the low
bits of ``imm`` of the micro-op written there. Per FTQ entry it notes the
tail after the block's allocation, and a squash without ``all`` that drops
blocks moves the tail back there. Two tag bits are enough
in the proof, because the solver chooses the tags and any exchange of two
entries shows. The bench compares all 32 bits of ``imm``.

=====================  ============================================================
Property               Rule
=====================  ============================================================
``AllocInOrder``       a slow-path allocation that the squash of its cycle does not
                       drop names the next block in FTQ order
``FastInOrder``        the same for the fast path
``OnePathAtOnce``      the two paths never allocate in one cycle
``AllocFits``          an allocation is accepted only when its count fits
``AllocProgress``      ``alloc_ready_o`` is high exactly when the slow path offers
                       the next block, it fits and passes the continuity check
``FastProgress``       the same for ``fast_ready_o``
``AllocSlot``          ``alloc_slot_o`` is the tail of the model, also after a
                       squash
``ContinuityRefusal``  ``cont_valid_o`` exactly when the next block offered does
                       not start at the exit of a block that fell through
``ContinuityPointer``  ``cont_o.ptr`` names that block
``DeliverLanes``       lanes are valid exactly for the filled run from the head,
                       up to eight, ending after a fault micro-op, and none after
                       a fault micro-op left until a squash with ``all``
``DeliverProgress``    a filled head entry is on lane 0, so with
                       ``deliver_ready_i`` it leaves in the same cycle
``DeliverCount``       ``ev_uops_o`` counts the lanes taken
``DeliverEntry``       every valid lane carries the tag written at its position
``DeliverOwner``       every valid lane carries the FTQ pointer of its block
``ModelOwnerOrder``    check of the model: owners never fall from the head
``ModelSquashSplit``   check of the model: a squash that drops blocks returns to
                       a position with only older owners before it and only
                       younger ones from it on
=====================  ============================================================

Together these give the queue's invariant. ``DeliverLanes`` and
``DeliverEntry`` make every allocated position leave exactly once, in
allocation order, unless a squash removes it. ``AllocSlot`` after a squash,
with the two checks of the model, shows that exactly the younger blocks
went.

The interface rules are these. A block is offered from the live FTQ window
at or after the next block to allocate, with at most 17 micro-ops and never
more than the queue holds, and never on both paths at once. The fast path's
micro-ops carry the block's pointer. The decoders write distinct, allocated,
unfilled positions with the pointer of the position's block. A squash with
``all`` names an allocated block that is not committed. A squash without it
names a live block and never one older than a micro-op already delivered or
delivered in its cycle, and when it drops allocated blocks it keeps one
allocated since the last squash with ``all`` or reset, because only such a
block has its end noted. The harness compares these pointers by their
distance from the youngest committed block, because the next block to
allocate can lie a whole FTQ ahead of it, where ``ftq_younger`` cannot tell.
A block commits only after all its micro-ops left, and not in the cycle of a
squash that drops it. ``first_pc`` and ``exit_pc`` vary only in their low
four bits, which is enough for the continuity check to match or not.

Fetch target queue
~~~~~~~~~~~~~~~~~~

The model counts the train, commit, steer and tail pointers from the
handshakes and keeps, per entry, a tag of the start address (the low four
bits in the proof, all 48 in the bench), whether its final record came and
its final length.

=====================  ============================================================
Property               Rule
=====================  ============================================================
``PointerOrder``       commit, steer and tail never pass each other, and at most
                       a full queue lies between the train pointer and the tail
``TailPointer``        ``enq_ptr_o`` is the tail, which a squash sets to
                       ``keep_ptr + 1``
``SteerPointer``       ``steer_ptr_o`` is the steer pointer, which a squash sets
                       back to ``keep_ptr + 1`` when it was younger
``EnqReady``           ``enq_ready_o`` is low exactly while the queue is full
``SteerInOrder``       a block offered to either path is the one at the steer
                       pointer
``SteerBypass``        with nothing older to steer, the block offered is the one
                       being enqueued, marked provisional
``SteerEntry``         a block steered from the queue carries the start that was
                       enqueued at its entry, never one squashed before
``SteerProvisional``   such a block is provisional exactly when its final record
                       has not come, except that a provisional block that waits
                       may keep the flag
``SteerFinalRange``    a block that is not provisional carries its final length
``OnePathOrBoth``      a steered block is taken by the one path that was offered
                       it, or by both in one cycle when it is provisional
``FastOnHit``          the fast path is offered a block only on a hit of its first
                       instruction (provisional) or of its whole range (final)
``RefetchSlow``        a block that the continuity check refused goes to the slow
                       path when it is steered again
``SlowHold``           a block offered to the slow path alone and not taken is
                       offered again in the next cycle, unless a squash comes
                       (a provisional block with its first instruction cached
                       and ``fast_ready_i`` high is offered to both paths, and
                       its slow offer may fall with ``fast_ready_i``)
``SlowStaysSlow``      and it is not offered to the fast path then
``FinalHold``          a final block that waits keeps its pointer and range and
                       is offered again, unless a squash comes or its tag read
                       is lost
``SteerProgress``      with an entry to steer, no squash, both paths ready and
                       the tags read (or the block forced to the slow path), a
                       block is steered in that cycle
``TagsWait``           while ``uc_tags_ready_i`` is low, a block that is not
                       forced to the slow path is offered to neither path
``TagsHold``           in the next cycle, unless a squash comes, the same block
                       is at the steer stage, now from the queue, with the same
                       start and, when it was final, the same range
``MayValid``           ``sp_may_valid_o`` is high exactly when a block is at the
                       steer stage, no squash comes and the block does not wait
                       for its tags, whatever the hit inputs say
``OfferMayValid``      a block offered to either path has ``sp_may_valid_o``
                       high
``LookupAfter``        when a block is offered and its tags are ready or it is
                       forced to the slow path, the lookup names the block after
                       it: the P1 block when it was enqueued in this cycle, the
                       P2 block (or the P1 block without ``enq_valid_i``) when it
                       is the youngest entry, and the next entry otherwise
``LookupNext``         otherwise the lookup names the offered block, or with
                       nothing offered the P2 block, or the P1 block without
                       ``enq_valid_i``
``TrainValid``         ``train_valid_o`` exactly while committed entries wait
``TrainInOrder``       training takes the entries in order
``PrefetchFinal``      the prefetcher read port shows a live entry's final-seen
                       bit, set when its final record came or comes in this
                       cycle
``PrefetchLength``     and for such an entry ``pf_len_o`` is the final length
=====================  ============================================================

The interface rules are these. P2 enqueues a block only after the final
record of the previous one has come or comes in the same cycle, and not in
the cycle after a squash. The final record names the block that waits for
it. A commit names a steered block whose final record is in, never one older
than the last commit, nor one younger than a squash of the same cycle. A
squash keeps every committed entry. Resolve and continuity pointers name
live entries, the continuity one a steered entry. The micro-op cache reports
no hit for a block with a fault status. ``uc_tags_ready_i`` is free, and
the model follows which block is forced to the slow path, by the continuity
check or by an earlier offer to the slow path alone, because only such a
block ignores the tags. ``p1_valid_i`` and ``p1_start_i`` are free.

The two lookup properties compare ``uc_lookup_valid_o`` and, when it is set,
the start tag, in every cycle including squash cycles. A block counts as
offered when it is queued at the steer pointer or, with the steer pointer at
the tail, when it is enqueued in this cycle (``enq_valid_i`` with
``enq_ready_o``). ``enq_valid_i`` is free in the proof, so it may also be
high against a full queue, which P2 never does.

Cover points
~~~~~~~~~~~~

==========================  ========================================================
Cover point                 Reached when
==========================  ========================================================
``QueueFull`` (queue)       all entries are allocated
``DeliverEight``            eight micro-ops leave in one cycle
``FastAfterSlow``           the fast path allocates behind an unfilled head entry
                            (32 entries only)
``FastIntoEmpty``           the fast path allocates (8 entries only, where it can
                            only fill an empty queue)
``PartialSquash``           a squash without ``all`` drops allocated entries
``ContinuityRefused``       the continuity check refuses a block
``HeadWraps``               the head has wrapped and the queue holds entries
``QueueFull`` (FTQ)         all FTQ entries are live
``BothPaths``               a provisional block is taken by both paths
``FastAloneMayValid``       a block is offered to the fast path alone, with
                            ``sp_may_valid_o`` high
``SquashSteered``           a squash drops blocks that were already steered
``TrainFull``               an entry is trained while the queue is full
``TailWraps``               train and tail pointers have wrapped with a commit
                            waiting
``TagsLostThenFast``        a block whose tag read was lost is taken by the fast
                            path in the next cycle
``TagsLostThenSlow``        the same, taken by the slow path alone
``ReadyBlockWaits``         a block with ready tags waits for the slow path while
                            the lookup names another block
``LookupOfP2``              the youngest entry is offered and the lookup names the
                            P2 block
``PrefetchReadsRecord``     the prefetcher reads the entry whose final record
                            comes in this cycle
==========================  ========================================================

Results
~~~~~~~

The figures below are from one ``make formal`` run on an eight-core machine
with a load of about 17 from other jobs, 221 s in all. Each task
ran on one core, all six side by side. The two ``ftq`` rows are from a later
run of the FTQ harness alone (``scripts/formal.sh ftq``), after
``sp_may_valid_o`` and its two properties were added, on the same machine
under other jobs.

=======================  ==================================================  ==========
Task                     Result                                              Time
=======================  ==================================================  ==========
``ftq`` ``prove``        all 24 properties proved, unbounded                 46 s
``ftq`` ``cover``        all ten cover points reached, the deepest           23 s
                         (``TailWraps``) at depth 8
``uopq`` ``bmc``         no counterexample to depth 4 at 32 entries for      142 s
                         any of the 16 properties
``uopq`` ``cover``       all six cover points reached at 32 entries, the     151 s
                         deepest (``HeadWraps``) at depth 6
``uopq`` ``bmc8``        no counterexample to depth 5 at 8 entries for any   218 s
                         of the 16 properties
``uopq`` ``cover8``      all six cover points reached at 8 entries, the      27 s
                         deepest (``HeadWraps``) at depth 4
=======================  ==================================================  ==========

When the prefetcher read port gained its final-seen bit, only the ``ftq``
tasks were run again (``scripts/formal.sh ftq``, 64 s on the loaded
machine): all 24 properties proved, unbounded, and all ten cover points
reached. Two planted faults in a copy of ``cu_ftq`` showed that the new
properties bite. A port that leaves out a final record of the same cycle
fails ``PrefetchFinal`` at depth 2 and leaves ``PrefetchReadsRecord``
unreached, and one that returns the entry's old length fails
``PrefetchLength`` at depth 2. ``unit_ftq`` fails on both.

The first runs of the FTQ proof found two counterexamples. A provisional
block whose first instruction is cached is offered to both paths, and with
``sp_ready_i`` low its slow offer shows ``sp_valid_o`` high and
``fast_valid_o`` low, the same as an offer to the slow path alone. The
properties took it for one, so ``SlowHold`` and ``SlowStaysSlow`` failed
when the slow offer fell with ``fast_ready_i``. :doc:`ftq` ("Path choice")
allows that, so the properties now leave such a block out. After the steer
stage learned to hold a block whose tags were lost, ``FinalHold`` and
``SteerProgress`` failed on a free ``uc_tags_ready_i``, as they still
expected an offer in the wait cycle. Both now allow the wait, which
``TagsWait`` and ``TagsHold`` describe, and the input is free. Two planted
faults in a copy of ``cu_ftq`` showed that the new properties bite: a steer
stage that ignores the tags fails ``TagsWait`` at depth 1, and one that
skips a waiting block fails ``TagsHold`` and ``SteerPointer`` (and the
lookup property of that time, which the two of the lookup rule replaced).
Against the queue from before the lookup rule, which named a block that
waited with its tags ready again, ``LookupAfter`` and ``LookupNext`` fail
at depth 1 and ``ReadyBlockWaits`` is not reached. A copy of ``cu_ftq`` whose
``sp_may_valid_o`` also waited for a miss fails ``MayValid`` and
``SteerProgress`` at depth 2, and ``FastAloneMayValid`` is not reached.

Two checks showed that the proofs are not vacuous. An early version of the
queue harness truncated ``FtqDepth`` to a zero-width comparison, so no block
could ever be offered, and every property "passed". The cover task exposed
it (no cover point reached), and a planted fault in ``cu_uopq`` (lane 3
valid without its filled bit) passed the proof of that version. Since then
the cover tasks are part of the target. The bounded check of the queue also
found a counterexample at depth 3 in a squash that dropped allocated blocks
while keeping the block before the first one allocated after reset, whose
end the queue never noted. Recovery never issues such a squash, so it is now
an interface rule of the harness. The lemmas of the induction attempt found
two more gaps in the rules. The rule above compared the kept block with the
first fresh one by ``ftq_younger``, which cannot order two pointers a whole
FTQ apart, so a squash could move the next block back before the fresh one
after a flush. A commit could also take a block that a squash of the same
cycle dropped, which happens only to blocks without micro-ops. Both rules
now use distances and exclude that commit. The planted fault (lane 3 valid
without its filled bit) was run against the harness at 16 entries: it is
found at depth 4 (``DeliverLanes`` and ``DeliverCount``) and not at depth 3,
where no slot behind three filled ones can still be unfilled.

The unit benches ``unit_uopq`` and ``unit_ftq`` pass with the property
modules bound (``make test``).

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* Only the pointer and order state is proved. Payload fields other than the
  tag, the FTQ pointer and the class of a micro-op, and FTQ fields other than
  the start tag, the length and the flags above, are left out.
* The queue's properties are bounded, at 4 cycles at 32 entries and at 5
  cycles at 8 entries, and neither ``abc pdr`` nor k-induction decided them.
  A wrapped head is inside the bound only at 8 entries, where blocks hold at
  most 8 micro-ops.
* The unit benches never drive the fast path of ``cu_uopq`` or a hit into
  ``cu_ftq``, so ``FastInOrder``, ``FastProgress`` and the hold properties
  of the steer stage run in simulation only on the slow path. ``unit_ftq``
  drops ``uc_tags_ready_i`` at random, so ``TagsWait``, ``TagsHold`` and
  both lookup properties see lost tag reads there, but only for blocks
  without a hit and never with ``enq_valid_i`` against a full queue. The
  top-level testbench does not bind the property modules.
* The recovery arbitration, the slow path and the micro-op cache are not
  proved.

Running
-------

``make test`` runs ``dv/run_tests.sh``. It builds one Verilator model per
build named in the list, side by side, builds the programs, and runs the
tests with ``nproc`` jobs, each with its fixed seed. It prints a line per
test, the two figures and ``N passed, N failed``. A failing test listed in
``dv/tests/known_issues.txt`` (name and reason) is printed as a known issue
and does not fail the run. A missing tool, a failed build or a missing
program fails the tests that need it.

``TESTS="calls|perf_decode" dv/run_tests.sh`` runs a subset. Logs are in
``build/tb/tests/<name>.log``. A test named ``unit_<unit>`` builds the bench
``cu_tb_<unit>`` from ``dv/unit/<unit>`` with all RTL sources.

The models are compiled with ``-O0`` because the C++ build dominates the
run time, and the tests are short. On two cores the whole list, with the four
builds and the unit benches, took 6 minutes 2 seconds in the last run.

Not covered yet
---------------

* Self-modifying code is not modelled, because the L2 serves the program
  image and QEMU's log does not show stores. ``uc_fencei`` therefore checks
  the fill unit after ``fence.i`` through inclusion, not through changed
  code. Stale BTB entries are reached with two address spaces
  (``uc_two_spaces``).
* The ``uc_*`` tests that fail are listed with their reasons in
  ``dv/tests/known_issues.txt``. An invalidation racing a pending prefetch
  fill is tested by ``inval_prefetch_race`` and ``random_inval_prefetch``.
* The accuracy bounds are those of :doc:`history` ("Direction-accuracy
  bounds") and :doc:`pred` ("Dispatch loop bound"). A jump to the next
  instruction looks not taken in the commit log, so the kernels never use
  one.
* A unit bench of the micro-op cache is not written.
* The ``race_*`` points estimate from the ports that a fill, kill,
  invalidation or ``fence.i`` came while the hot block was read. Whether one
  came in the very cycle a P2 block's read started is seen only in the
  micro-op cache's own cover points.
* A block cut at a slot inside an instruction has the same ``pred_taken`` and
  ``block_end`` as one that falls through there. ``cu_cut_checker`` counts it
  by the model's kind, and a front end that went on to the predicted target
  instead fails the scoreboard's order check.
* ``cuoverrides``, ``cuitlbmiss`` and ``cuearly`` are only bounded, and
  ``cublocks`` and ``cuicmiss`` only from below.
* The prefetch figure is measured on straight code only, where the
  predictor's fallthrough guess is always right. Code whose branches the
  BTB has not learned is not measured.
* The PMP tests run in Bare mode. With paging only the single NAPOT entry
  that the back end sets up before leaving M mode is exercised. An unlocked
  entry that covers a line ahead of a locked one is not tested in M mode.
* ``cu_line_checker`` does not trust a request to install for 200 cycles
  after an invalidation of its line or a ``fence.i``, because an MSHR whose
  AR has not gone out yet is made stale too. A re-read inside that window
  is not caught. For the same reason the match of blocks to responses takes
  a response whose AR follows the invalidation as installed, so a second
  block served by such a stale response is not caught. The match runs in
  Bare mode only.
