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
M03  pred    forwarding of buffered training records                      waived (see below)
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
eqy (a SAT pass, then SymbiYosys with yices to depth 20) on the module with
and without the change. The proof takes about five minutes on eight cores,
so CI does not repeat it.

Two rows are waived, the most the rules allow.

* M15. The changed line only decides whether a walk response counts when no
  walk is outstanding, and the interface forbids the walker to answer then,
  so no legal stimulus can tell the two apart. eqy cannot prove it either,
  because it does not know the walker's rule.
* M03. Without forwarding, a block trained twice while both records wait in
  the update buffer is rebuilt from what it read at prediction, so the first
  record's slot can be lost and is learned again on a later mispredict. The
  delivered stream and every port-level invariant stay the same. Only the
  buffer's timing decides whether two records for one block meet, and no
  port shows it, so ``steady_loop`` (a trained loop runs with no override or
  redirect) does not catch it. A test would need a unit bench of the
  predictor's training path, which does not exist yet.
