Mutants
=======

The mutants are deliberate test bugs. Each is a one-line change to the RTL
that is applied to a copy of the repository and run against the test that is
meant to catch it. The product never carries one, and no build option turns
one on.

The table is ``dv/mutants/table.tsv``, one row per mutant: the unit, whether
the line is control or data logic, the file and line, the old and the new
text, the catching test, and whether the row runs in CI. ``scripts/mutants.py
draw`` drew the lines once with ``shuf`` from the units' RTL, half from lines
that handle valid, ready, pointer, state or squash signals and half from the
rest, skipping declarations, loop headers and assertions, and picked each
fault with ``shuf`` from a fixed list of operators (``==`` and ``!=``, ``&&``
and ``||``, ``1'b0`` and ``1'b1``, ``+`` and ``-``, a dropped ``!`` or ``~``,
``'0`` to ``'1``, ``>`` to ``>=`` and ``<`` to ``<=``). The table was
committed before the first run. A row leaves the table only when it no longer
builds or its line is gone, and later draws only add rows. A row whose test
column reads ``proof`` is proved equivalent instead of run against a test.
A line counts as the row's line when it holds the same text apart from
spacing, because Verible realigns statements.

``make mutants`` (``scripts/mutants.py run``) settles every CI row in one run.
A row with a test is applied to its own copy of the repository, and the named
test is run through ``dv/run_tests.sh``. A ``proof`` row is proved instead, by
the same code as ``scripts/mutants.py prove``, in its own folder under
``$BUILD/proofs``. The proofs start first, two at a time, and run beside the
tests, which run four at a time on eight cores. A proof has 40 minutes of
wall-clock time. A time-out, an undecided partition, a tool error or a crash
of the script leaves the row not proved. The cycle watchdog of a test counts
as a kill, a build error does not. A waived row still runs its test and is
reported as killed or as survived (waived).

The run prints one tab-separated line per row with the id, the unit, the
outcome, the test, the seconds taken and the method or reason. Then it prints
the count of each outcome (killed, proved, survived (waived), survived, not
proved, not built, not run, line gone) and the waived rows of the table. It
fails on any outcome other than killed, proved and survived (waived), and when
the table holds more than two waived rows. No row is waived today (see the
end of this page). In the last run (``make mutants`` within ``.ci/run`` on
this landing's RTL) the table's 48 rows ended as 43 killed and 5 proved (M15,
M17, M36, M50 and M61).

Proofs
------

``scripts/mutants.py prove ID`` proves one row in one of three ways. A row
with a harness of its own under ``dv/formal/mutants/<id>`` runs that harness
(M61). The rows named in the script's table of sequential proofs (M15, M17
and M50) get a sequential miter that the script writes. Every other row goes
to Yosys' equivalence passes and then to eqy, as described for M36 below. The
sequential proofs are needed where the copies hold different register values
in reachable states, or agree only under a rule of the module's environment.

For a sequential proof, each copy of the module is elaborated and flattened on
its own, every register is made an output with ``expose -dff``,
``async2sync`` models the asynchronous reset, and ``miter -equiv`` drives both
copies from the same inputs. A harness written by the script asserts reset in
the first cycle and starts the registers without reset at equal values in both
copies. After that the inputs are free. The harness asserts in every cycle
that the copies agree on every output and every register, except for the
registers a row names, for which the row gives an invariant, also as
assertions. A row may assume a rule of the module's environment, and only one
that the specification states. SBY proves all assertions together by
1-induction with bitwuzla, so the invariant is proved with the rest and the
proof holds for every cycle after reset. When the induction fails, a bounded
search of 20 cycles from reset tells a real difference apart from an
invariant that is too weak, and the row is not proved in either case.

===  ===============  =====================================  =====================================  =====
Row  Scope            Rule assumed                           Invariant                              Time
===  ===============  =====================================  =====================================  =====
M15  ``cu_itlb`` and  a walk response comes only for an      the harness's record of an open walk   110 s
     ``cu_pmp``       accepted request not yet answered,     equals ``walk_wait_q``
                      from its handshake cycle on, and
                      never in reset
M17  ``cu_itlb`` and  none                                   ``walk_owned_q`` is equal in both      113 s
     ``cu_pmp``                                              copies, or no walk is requested or
                                                             outstanding
M50  ``cu_prefetch``  no probe is taken in a cycle with an   the mutant's ring of recently probed   38 s
                      invalidation handshake                 lines is the gold ring turned by the
                                                             pointers' distance, which is 0 or 7
                                                             slots
===  ===============  =====================================  =====================================  =====

The times are those of ``scripts/mutants.py prove`` on the shared build
machine with a load of about 15 on eight cores. Inside a mutant run, next to
the M36 proof and a test, M17 took 409 seconds and M36 285 seconds.

M15's rule is the walker's, from the interface specification (Clock, reset and
build options, and Page walker) and from the ITLB's walk (ITLB and register
unit, Lookup and walk), where the walker may answer in the handshake cycle or
later. The walker shares the reset, so it does not answer in reset. Without the
rule the copies differ one cycle after reset, which is the case the earlier
waiver described.

M17 was proved by eqy before. eqy now cuts ``cu_itlb`` into 8,300 partitions,
and with two jobs on the loaded machine it proved them all in 36 minutes,
close to the limit, so the row moved to the sequential proof.

M50's rule is the cache's (Instruction cache, Invalidation and fence.i, and
Conflict rules). An invalidation takes the probe port, and the probe waits a
cycle. The proof needs this rule, and the search finds the copies apart four
cycles after reset without it. After fence.i the gold ring writes its next
probed line into slot 0 and the mutant into slot 7, and an invalidation in
the same cycle is compared with the stale line each copy still holds in that
slot. When it matches in one copy only, that copy forgets the line it has just
probed, and the next walk over the line is dropped at the filter in the other
copy alone (``ev_drop_o``). In ``cu_ifu`` the cache never takes a probe in an
invalidation cycle, so the two rows agree there. The earlier waiver's argument
(a turned ring holds the same lines) was therefore true only under this rule.

M61 changes the test that decides whether anything of a fill is left after
the trim, from ``trm_lo < trm_hi`` to ``trm_lo <= trm_hi``. It is the fault
of M59, whose line also dropped a fill that still surrounded a kept chain
and is gone (see below). The two differ
only when the ends of the trimmed fill meet with no kept line across them,
and the rules on the writer's inputs never allow that. Its harness
(``dv/formal/mutants/m61/run.sh``) applies the row to a copy of
``cu_uc_fill_write`` and runs SymbiYosys on the writer and the copy side by
side with the same inputs, reset in the first cycle and the same power-up
value in every register. Every output must match in every cycle, and the line
write fields whenever a write is requested. The inputs are free except for
five rules. The tag response comes in the cycle after a grant
(``ResponseAfterGrant``). A window has at most three lines
(``AtMostThreeLines``), and they never overlap (``ReadLinesDisjoint``). These
three are the writer's own assertions on its inputs. Every line holds at least
one instruction (the tag fields in Micro-op cache, "Organization"), and every
closed window holds at least one instruction, which follows from the scan in
Micro-op cache fill, "The scan", although no document states the comparison
itself. The proof is by induction over one step with smtbmc and bitwuzla, so
it is unbounded, and it proves as assertions the invariants the induction
needs: both copies hold the same value in every register, and each stage of
the writer keeps these facts about its window and lines. Three covers show
that the rules still let kept chains trim both ends of a fill, cover a fill
whole and let a line write through. It took 92 seconds on the loaded machine.
The proof fails without the rule on windows or the rule on lines, and it also
fails for a copy whose line drops the check for a kept chain inside the fill
(runs by hand, not kept).

Each harness was also run against a change it must reject. Under M50's
harness, the invalidation compare of the recent lines inverted (``==`` to
``!=``) is found five cycles after reset. Under M15's harness, a
``walk_outstanding`` that needs both a waiting walk and the handshake is found
four cycles after reset.

Rows that came back
-------------------

A reading of the table's history against the RTL found that seven rows had
left it while their logic was still in the design. ``relocate`` compared
whole lines then (it now ignores spacing), so a row whose statement had only been realigned (M19, M23) or
rewritten around the same operator (M01, M06, M29, M32, M40) was reported as
gone and dropped. All seven had been killed when they were last run, but
their faults were no longer tested. Each came back as a new row with its
original fault, on the line that now does the same job, and was run against
the test of the row it replaces. Six were killed. M59 survived
``unit_uc_fill`` and is proved equivalent (see Proofs). No row was redrawn,
and the old and new text of every row still in the table is the text it was
drawn with.

===  ===  =======  ============================================================  ==============
New  Was  Unit     Line now                                                      Test
===  ===  =======  ============================================================  ==============
M53  M01  pred     the P3 stall for a push into a full return stack, which has   random_mixed_1
                   gained the hold term in front
M54  M06  hist     the return stack's live count (its free pointer was renamed)  unit_ras
M55  M19  icache   the valid bit of a new MSHR entry (realigned only)            random_mixed_1
M56  M23  icache   the clear of a new MSHR entry (realigned only)                random_mixed_1
M57  M29  decode   the decode buffer write enable, which no longer tests the     random_mixed_1
                   instruction valid
M58  M32  uc       the row compare of the offered block, now in the function     uc_k_rows
                   ``is_row``, which the lookup and the hold copies share
M59  M40  uc_fill  the empty test of the trimmed fill, now written as            proof
                   ``trm_empty``
M60  M42  hist     the decrement of a useful counter, now applied a cycle late   unit_tage
                   from the table's pending change
M61  M59  uc_fill  the empty test of the trimmed fill, which no longer drops a    proof
                   fill around a kept chain
M62  M35  uc       F1's lane test of a hit line, which now reads the line from   uc_k_copy
                   the registered compare of the P2 offer
M63  M24  slow     predecode's instruction valids, which now leave out an S2     random_mixed_1
                   block whose copy the micro-op cache keeps
===  ===  =======  ============================================================  ==============

M62 came back in the same way when the P2 offer rewrote the line of M35,
and ``uc_k_copy`` killed it. M63 came back when the keep-or-drop of a
provisional block moved to the cycle after its final record, which rewrote
the line of M24.

M07 and M08 (the return stack's rewind and its pre-freed operations) and M52
(the NA4 match of ``cu_pmp``) stay out, because their logic is gone: the
return stack holds a restart push until a commit frees an entry instead of
rewinding, and the register unit stores an NA4 write as OFF.

Results
-------

The first run named one broad test per unit and left ten survivors. Each got
a test that checks the behaviour the specification states, or a proof:

===  ======  ===========================================================  ==========================
Row  Unit    What the first run missed                                    Now caught by
===  ======  ===========================================================  ==========================
M03  pred    forwarding of buffered training records                      ``unit_pred_train``
M05  pred    a garbage second slot written into the BTB                   ``random_mixed_1``, after the
                                                                          trace port's block shape
                                                                          checks were added
M09  hist    reset value of the history buffer (the folds go wrong)       ``unit_tage``
M14  ftq     return address pushed on the committed stack                 ``unit_ftq``
M15  itlb    walk response accepted with no walk outstanding              waived, now proved
M16  itlb    sfence.vma removing entries it does not name                 ``unit_itlb``
M17  itlb    reset value of a walk flag that is written before use        proved equivalent
M26  slow    continuity record after a partial squash                     ``unit_uopq``
M27  slow    the second-half flag of a fault micro-op                     ``unit_predecode``
M30  decode  destination of the second half of a cracked AMO              ``amo_17_uops``
===  ======  ===========================================================  ==========================

M17 was then proved equivalent by eqy on the module with and without the
change, with 120 seconds of SAT a partition and abc pdr for the rest, and
again after the ITLB moved its search to P1. CI did not repeat that proof.
It is now a sequential proof that every mutant run repeats (see Proofs).

M15 was waived. The changed line only decides whether a walk response counts
when no walk is outstanding, and the interface forbids the walker to answer
then, so no legal stimulus can tell the two apart. eqy could not prove it,
because it does not know the walker's rule. The sequential proof states that
rule as its one assumption.

M03 was waived until the training-path bench ``unit_pred_train`` existed. That
bench trains one block twice while both records wait in the update buffer and
checks the BTB write against its own model of the buffer, and it kills M03
(``scripts/mutants.py run --all --test unit_pred_train M03``).

Later changes
-------------

When a file changes, ``scripts/mutants.py relocate`` moves a row to the line
that now holds its old text, where that text occurs once, spacing aside.
Where it occurs more than once, the row follows the one line with exactly its
spacing (M26, the restore branch's ``prev_ft_q  <= 1'b0;``, is told from the
reset and squash lines that way). After the
micro-op cache, the TAGE tables, the indirect table, the prefetcher and PMP
were added, the lines of M01, M06, M07, M08, M19 and M23 were gone (the
return stack and the MSHR logic were rewritten), so those rows left the
table. M04's text occurs twice now, and its row was moved by hand to the line
in the same statement as before.

Rows M31 to M52 were then drawn for the new units with ``scripts/mutants.py
draw`` (a unit may now be a file prefix inside a folder): the micro-op cache
(``cu_uc``, ``cu_uc_read``), the fill unit, the TAGE tables, the indirect
table, the prefetcher and PMP, half from control lines where the unit has
enough of them. All 22 were run once against their tests
(``scripts/mutants.py run --all M31 ... M52``): 16 were killed and joined CI.
Six survived at first. Each then got a unit bench written from the
specification, or an argument that it cannot be seen:

===  ========  =======================================================  ======================
Row  Unit      Line                                                     Now
===  ========  =======================================================  ======================
M31  uc        reset value of the line valid bits (all ones)            killed by ``unit_uc``
M33  uc        clear of the fill tag-read wait counter                  killed by ``unit_uc``
M36  uc        width of the start parcel in the lane position           proved equivalent, see
                                                                        below
M41  hist      reset value of a TAGE table's registered valid flag      killed by
                                                                        ``unit_tage_table``
M47  pred      indirect table hold registers with the reset test        killed by ``unit_ind``
               inverted
M50  prefetch  recent-line filter pointer after a full squash           waived, now proved
===  ========  =======================================================  ======================

M36 casts the four start bits of the block to four bits instead of six before
an addition whose result is six bits wide. SystemVerilog widens both operands
of the addition to the six bits of the result with zeros, so the two lines
compute the same value. ``unit_uc`` starts blocks at every parcel of a window
and sees no difference, cycle for cycle. At first ``scripts/mutants.py prove
M36`` ran eqy alone, which split ``cu_uc_read`` into 8,196 partitions. SAT
proved 8,157 of them and abc pdr 17 more of the 39 that SAT could not settle
in 120 seconds. On three partitions of the parcel positions pdr did not get
past its first frame in about 25 minutes, and the run was stopped with 8,174
partitions proved, none failed and 22 undecided.

The script now tries Yosys' equivalence passes before eqy. Each copy of the
module is elaborated on its own (``read_slang``, ``prep``, ``flatten``), the
two are joined with ``equiv_make``, which matches their ports, registers and
named wires by name, and ``equiv_struct -icells``, ``equiv_simple`` and
``equiv_induct`` must leave no ``$equiv`` cell unproven. A proof therefore
covers one cycle's logic with the matched registers assumed equal, which is
enough for a change that touches no register. A row the passes cannot settle
goes on to eqy as before, and the passes stop after 30 minutes of CPU.

For M36 the scope is ``cu_uc_read`` with its ``cu_pdcheck`` flattened in.
The two elaborated netlists are identical apart from their source locations,
so ``equiv_struct`` pairs every cell and ``equiv_simple`` proves all 16,196
matched signals, with none left for ``equiv_induct``. The run took 4 minutes
33 seconds on the loaded machine (4 minutes 23 seconds of CPU). The row
joined CI as proved, and every mutant run now repeats the proof.

M50 was waived, the second of the two waivers allowed. The recent-line filter
is a ring of eight slots that is cleared in the same branch that sets its
insert pointer, and it is only ever searched as a set, so a ring that starts
one slot further on was taken to hold the same lines. eqy proved 128 of the
129 partitions equivalent and could not decide the pointer itself, because
it does not find the rotation as an invariant. The sequential proof found
that the argument holds only under the cache's rule that a probe waits for
an invalidation (see Proofs).

Later, the decoders were restructured for timing and the fill unit's writer
was split into more stages. The lines of M29 (a decode buffer write enable)
and M40 (a fill writer range test) were gone, so both rows left the table,
and the other rows were moved with ``scripts/mutants.py relocate`` or, where
the old text now occurs twice, by hand to the line in the same statement as
before.

In the run of every CI row on the final tree, M46 (a write enable of the
indirect table's way RAMs that ignores the way) was no longer caught by
``ind_path``, whose dispatch loop now trains too few targets to show it. The
new bench ``unit_ind`` kills it and is now its test.

The timing work that followed the first joined synthesis rewrote the
micro-op cache's steer-cycle compare, and the line of M32 (the read-row
compare of the offered block) was gone, so the row left the table. M33's old
text now occurs twice and its row was moved by hand to the same statement as
before. The rows of the changed units (M03, M05, M10, M12, M14, M16, M18,
M24, M27, M31, M33, M34, M35 and M37) were run again on the new RTL, and all
14 were killed.
In the run of every CI row that followed, M11 (the history bits of the
not-taken conditional slots in a restart record, in ``cu_recovery``) was no
longer caught by ``random_mixed_1``, whose traffic had shifted with the new
timing. ``random_branchy_5``, ``tage_hist80``, ``tage_loop24`` and
``uc_redirect_branchy`` each kill it (``scripts/mutants.py run --all --test
<test> M11``), and ``random_branchy_5`` is now its test.

The reset waiver moved from every module into the waiver file, which
shifted the lines of most rows by three to five, and the review fixes
changed the FTQ, the instruction cache, the slow path's request stage, the
prefetcher, the register unit and the TAGE training. ``scripts/mutants.py
relocate`` followed 34 rows. The old text of M04, M33, M47, M49 and M50 now
occurs twice in its file, so these rows were moved by a line map of the file
from its previous version to the line of the same statement. M52 (the NA4
match of ``cu_pmp``) left the table, because its line is gone: the register
unit now stores an NA4 write as OFF, so the checker never sees NA4 and its
NA4 arm was removed.

The registered steer stage took out F1's merge of a final record in the cycle
it takes a block, because a path now never sees a record in that cycle. The
line of M34 (the pointer compare of that merge) is gone, so the row left the
table. M33's old text again occurs twice in ``cu_uc.sv`` and its row was moved
by hand to the same statement, and ``relocate`` followed M10, M12, M14, M31,
M35, M36, M57 and M58.

The predictor's timing work registered the state change of each TAGE table
and applied it a cycle later, so M42's decrement of a useful counter is now
the decrement of the pending useful value. Its line is gone and M42 left the
table. Its fault came back as M60 on the line that now does the same job,
with the same test (``unit_tage``). M04's old text occurs twice in
``cu_pred.sv`` and its row was moved by hand to the same statement.

The timing work on the predictor, the FTQ, the fast path's read stage and
the slow path's front moved the lines of M03, M05, M10, M12, M14, M22, M24,
M25, M26, M27, M35, M36, M37, M43, M44, M53 and M54, and ``relocate``
followed them. No line was rewritten. M04's old text again occurs twice in
``cu_pred.sv`` and its row was moved by hand to the same statement.

The fill writer now writes a kept chain that lies inside the trimmed fill
again with the fill, where it used to drop the whole fill, so the line of M59
(``trm_empty = !(trm_lo < trm_hi) || middle;``) is gone and the row left the
table. Its fault came back as M61 on the line that now makes the same test,
and its harness moved with it.

M58 survived ``uc_k_copy`` in the run after the steer stage was restructured.
Its line, the row compare in ``is_row``, now only decides whether the
lookahead skips a read of a row already held, because the offered block's
own row match compares the cache's registered copy of its rows directly.
``uc_k_copy`` keeps its loop in row 0 of both banks, so the compare always
agrees with the held row and the fault only costs a repeated read. With the
fault, a block that needs a new row in bank 1 while another row is held
never has its tags read, and the FTQ offers it again every cycle.
``uc_k_rows`` was written for this: 16 blocks that each start in the middle
of a window and jump five blocks on, so every block needs new rows in both
banks. Against M58 it stops at the first jump, where the testbench's
watchdog sees nothing delivered for 5,000 cycles
(``python3 scripts/mutants.py run --test uc_k_rows M58``), and the row now
names it and runs in CI. No row of the table is waived today.
