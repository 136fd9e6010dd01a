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
builds or its line is gone, and later draws only add rows.

``make mutants`` (``scripts/mutants.py run``) applies every CI row to its own
copy, runs the named test through ``dv/run_tests.sh`` and reports each row as
killed, survived or not built. The cycle watchdog of a test counts as a kill,
a build error or a wall-clock time-out does not. It fails when any row that is
not waived survives.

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
M15  itlb    walk response accepted with no walk outstanding              waived (see below)
M16  itlb    sfence.vma removing entries it does not name                 ``unit_itlb``
M17  itlb    reset value of a walk flag that is written before use        proved equivalent (eqy)
M26  slow    continuity record after a partial squash                     ``unit_uopq``
M27  slow    the second-half flag of a fault micro-op                     ``unit_predecode``
M30  decode  destination of the second half of a cracked AMO              ``amo_17_uops``
===  ======  ===========================================================  ==========================

M17 was proved equivalent with ``scripts/mutants.py prove M17``, which runs
eqy on the module with and without the change. The script gives the SAT pass
120 seconds a partition and hands what it cannot settle to abc pdr, an
unbounded proof. After the ITLB moved its search to P1, the proof was run
again on the new ``cu_itlb`` and proved the row equivalent. It takes about
five minutes on eight cores and longer on a loaded machine, so CI does not
repeat it.

One row is waived.

* M15. The changed line only decides whether a walk response counts when no
  walk is outstanding, and the interface forbids the walker to answer then,
  so no legal stimulus can tell the two apart. eqy cannot prove it either,
  because it does not know the walker's rule.

M03 was waived until the training-path bench ``unit_pred_train`` existed. That
bench trains one block twice while both records wait in the update buffer and
checks the BTB write against its own model of the buffer, and it kills M03
(``scripts/mutants.py run --all --test unit_pred_train M03``).

Later changes
-------------

When a file changes, ``scripts/mutants.py relocate`` moves a row to the line
that now holds its old text, where that text occurs once. After the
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
M50  prefetch  recent-line filter pointer after a full squash           waived, see below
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
33 seconds on the loaded machine (4 minutes 23 seconds of CPU). The row's
test column now reads ``eqy``, the mark that ``scripts/mutants.py run``
takes for a row settled by ``prove``, although the deciding tool is Yosys
rather than eqy, and the row is in CI. As for M17, CI does not repeat the
proof. M17 and M50 were not proved again with the new script.

M50 is waived, the second of the two waivers allowed. The recent-line filter
is a ring of eight slots that is cleared in the same branch that sets its
insert pointer, and it is only ever searched as a set. A ring that starts
one slot further on holds the same lines, so no port can tell the two apart.
``scripts/mutants.py prove M50`` proved 128 of the 129 partitions equivalent
and could not decide the pointer itself, because eqy does not find the
rotation as an invariant, so the row stays waived and is not counted as
proved.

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
