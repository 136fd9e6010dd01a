Layout
======

We lay out the fetch unit one unit at a time with the stock OpenROAD flow
scripts (ORFS) on ASAP7 at 2,778 ps. The joined netlist of the bottom-up
synthesis has about two million cells (see :doc:`synthesis`), which is far
more than one layout run can take on our machines, so a unit is synthesized,
floorplanned, placed, given its clock tree, routed and timed on its own. A
layout is started with::

   make pnr CU_UNIT=cu_prefetch

``$FLOW_HOME`` must point at the ORFS ``flow`` folder, and every output goes
to ``build/pnr`` (the ORFS logs, reports and results of the unit sit in the
folders of its flow variant, ``asap7/cu_ifu/<unit>``). The layout is not part
of CI. ``NUM_CORES`` sets the threads of OpenROAD, and on a shared machine we
run it as ``nice -n 15 make pnr CU_UNIT=<unit> NUM_CORES=2``.

Configuration
-------------

``syn/layout.mk`` selects the unit with ``CU_UNIT`` and includes
``syn/units.mk``, which includes ``syn/config.mk``. The unit is therefore
synthesized exactly as in the bottom-up run, with the same sources, defines,
build parameters, macros and corners. The memory macros are the platform's
fakeram, placed with ``MACRO_PLACE_HALO = 2 2``, and ``GDS_ALLOW_EMPTY``
lets the GDS merge pass without their layouts. Two settings differ from
synthesis:

=====================  ========================================================
Setting                Layout
=====================  ========================================================
``SDC_FILE``           ``syn/layout.sdc``, which reads ``syn/constraint.sdc``
                       and removes its false path from ``rst_ni``. The reset
                       net is buffered at placement, so its recovery and
                       removal checks are timed in the layout.
``CORE_UTILIZATION``   40 % as in synthesis, except for a unit whose pins do
                       not fit around a core of that size. ``cu_recovery``
                       has 1,439 pins on 112 um² of cells and uses 8 %, so
                       that ``place_pins`` finds a position for every pin at
                       its default spacing of two tracks.
=====================  ========================================================

Unlike the unit runs of synthesis, the layout keeps every port delay of the
constraint file, so a path from a unit's input to its output has 2,778 ps
less the 50 ps of setup uncertainty and the 833 ps on each side, which leaves
1,062 ps inside the unit. Every input except ``clk_i`` has a maximum delay of
833 ps and a minimum of 100 ps, and every output a maximum of 833 ps and a
minimum of 0 ps. The check of every layout reads these delays back from the
timer on the routed design (see Checks below).

Note that abc maps every netlist of the flow without a delay target, in the
layout as in synthesis. The flow takes the clock period from the first
``set clk_period`` or ``-period`` argument in the file that ``SDC_FILE``
names and does not follow ``source``, so ``syn/layout.sdc`` repeats the
``set clk_period`` of ``syn/constraint.sdc``. Yosys then receives the period
as ``abc -D``, but the flow's own abc script has no place for it, so the
mapping is the same as without it (see :doc:`synthesis`). The layouts above
ran before the period was named ``clk_period``, with an empty period file.

Checks
------

After the flow's last step, ``syn/layout_timing.tcl`` loads the routed
database (``6_final.odb``) with the parasitics that the final report
extracted, because that report gives the worst slack over both corners
together. It reports whether every net is routed and runs ``check_setup``.
It then reports the arrival time at every input and the required time at
every output, at both corners, which OpenSTA prints as a minimum and a
maximum for the rising and the falling edge, with ``---`` where no delay of
that kind applies. Last come the worst setup and hold slack and the total
negative slack at each corner and the worst path of each path group.
``scripts/pnr_check.py`` then reads the reports of the run and passes it only
if all of the following hold:

=====================================  ========================================
Check                                  Report
=====================================  ========================================
every net routed                       ``6_corners.log``
no warning of ``check_setup`` (an      ``6_corners.log``
unclocked flop, a port without a
delay, a loop)
a minimum and a maximum input delay    ``6_corners.log``
at every input except the clock,
and a minimum and a maximum output
delay at every output, at WC and BC
no STA warning other than the two      ``6_corners.log`` and
below                                  ``6_report.log``
no negative setup or hold slack, at    ``6_corners.log``
WC and at BC, and a timed path in
each case
no DRC violation after detailed        ``5_route_drc.rpt`` and
routing, with both counts equal        ``5_2_route.json``
no setup, hold, maximum slew or        ``6_finish.rpt``
maximum capacitance violation
=====================================  ========================================

A missing report or section, a line that does not parse and a timing log
older than the routed database fail the check as well. The script also
prints the size and utilization of the unit from the final report's cell
type report and design area.

The delays are read from the timer rather than from the constraint file, so
a port is checked with the constraints as OpenSTA applied them. Note that a
required time needs a path, so an output is also flagged when its minimum or
maximum arrival is missing, for example when it is fed only by an input that
lacks that delay. An output tied to a constant has no path and no required
time at all. The script then checks with ``report_constant`` that it is tied
to 0 or 1, lists it as not checked and does not fail on it. ``cu_csr`` has 32
such outputs, the two reserved bits of each of its 16 PMP configuration
fields.

Two STA warnings are known and harmless, and the script accepts exactly
these:

* ``STA-1111`` for the arcs of the XOR, XNOR and half-adder cells
  (``XOR2xp5``, ``XOR2x1``, ``XOR2x2``, ``XNOR2xp5``, ``XNOR2x1``,
  ``XNOR2x2`` and ``HAxp5``) from either input to ``Y`` or ``SN``. The FF
  ``SIMPLE`` library of the platform (release ``250407``, linked under the
  name of release ``211120``) gives these cells an unconditional non-unate
  arc next to the two arcs conditioned on the other input, and the SS library
  has only the conditioned ones. OpenSTA builds its timing graph from the WC
  cells and maps each conditioned arc to the FF arc of the same condition,
  so the unconditional arc is unused. We checked with ``report_dcalc`` on
  every arc of these seven cells that BC takes its delays from the FF
  tables (0.77 V, 0 °C) and WC from the SS tables (0.63 V, 100 °C).
* ``STA-1140`` for the three fakeram libraries, which are read once for each
  corner. Both reads are of the same file, which has one set of tables.

Results
-------

Every unit below was laid out at full size in the default build, one at a
time. The first four ran on a machine shared with a synthesis run and several
simulator builds, with ``NUM_CORES=2`` under ``nice -n 15`` (the first three)
or ``nice -n 10`` (``cu_csr``), and ``cu_ras`` ran alone with
``NUM_CORES=4``. Cells are the final cells without fill and tap cells, so
they include the flow's port, timing and clock buffers. The utilization is
the final one of the final report. Slack is in ps and the run time is the
wall time of ``make pnr``, synthesis included.

================  ======  =====  ======  ===========  ========  ========  =======  =======  ===  ========  ======
Unit              Cells   Flops  Macros  Utilization  Setup WC  Setup BC  Hold WC  Hold BC  DRC  Run time  Result
================  ======  =====  ======  ===========  ========  ========  =======  =======  ===  ========  ======
``cu_early_arb``  392     0      0       74 %         +524      +810      +157     +118     0    9 min     pass
``cu_recovery``   1,222   8      0       9 %          +178      +642      +20      +43      0    64 min    pass
``cu_prefetch``   10,953  1,197  0       42 %         +486      +805      +20      +18      0    49 min    pass
``cu_csr``        15,303  2,071  0       45 %         +1,057    +1,480    +13      +19      0    82 min    pass
``cu_ras``        22,438  3,642  0       42 %         +413      +1,471    +47      +28      0    41 min    pass
================  ======  =====  ======  ===========  ========  ========  =======  =======  ===  ========  ======

Each was run as ``make pnr CU_UNIT=<unit>``. The first three ran on the RTL
as it was before the review fixes of the same landing, so the ``cu_prefetch``
figures are those of the prefetcher that still kept its own copy of the
final-seen bits. Their result is also that of the check as it was then,
without the port delay and STA warning checks. ``cu_csr`` ran on the RTL with
its ready flop and its PMP registers legalized at the 64-byte grain. The
kernel killed its detailed router for lack of memory after 27 minutes, and a
second ``make pnr`` started detailed routing again, so its run time is the sum
of both runs and includes the lost routing. The worst paths are:

================  ===================================  ===================================
Unit              Worst setup path (WC)                Worst hold path
================  ===================================  ===================================
``cu_early_arb``  ``fast_i`` through the choice into   ``fast_i`` to ``early_o`` through
                  ``early_o``                          one gate (WC)
``cu_recovery``   ``be_redirect_valid_i`` into         removal check from ``rst_ni`` at
                  ``restart_o``                        the continuity register (WC)
``cu_prefetch``   ``steer_ptr_i`` into ``ftq_idx_o``   ``ftq_trans_i`` into the candidate
                                                       line register (WC)
``cu_csr``        ``csr_i`` address bit into the read  ``event_inc_i`` into an event
                  data register (``csr_resp_o``)       counter register (WC)
``cu_ras``        a restart register into the          ``p3_push_addr_i`` into an entry
                  ``top_addr_o`` register              address register (WC)
================  ===================================  ===================================

The worst setup path of the first three units runs from an input to an
output, because only those paths carry both port delays. None of them comes
close to the 1,062 ps that the constraints leave for it. ``cu_csr`` registers
its outputs, so its worst path ends at a register, and two thirds of it is
the buffer chain that placement built for an address bit with about 300
loads (five buffers in series, 660 ps at WC).

The small arbiter reaches 74 % because the flow puts a buffer on each of its
217 data ports, which more than doubles its 200 cells of logic. The recovery
unit spent most of its time in detailed routing (46 minutes), while the
machine was short of memory.

``cu_ras`` was run twice on the current RTL beside other work and did not
finish: the kernel killed the first run in synthesis and the second in
detailed routing, both for lack of memory. The third run, the one in the
table, had the machine to itself with ``NUM_CORES=4`` under ``nice -n 5``,
and its router peaked at about 7.9 GB. It ran after ``syn/layout.sdc`` gained
``set clk_period``, which does not change the mapping (see Configuration).

Units not laid out
------------------

The large units (``cu_uc``, ``cu_uopq``, ``cu_ftq``, ``cu_icache``,
``cu_tage``, ``cu_uc_fill`` and ``cu_pred``) have between 137,000 and
463,000 cells each, and we would lay them out with a reduced set of sizes
first. That set does not exist yet. Their sizes are package constants today
(``localparam`` in ``cu_pkg`` and the unit packages, such as ``UcWays``,
``BtbEntries`` and ``TageTableEntries``), and the units take no size
parameters. Only the FTQ and micro-op queue depths can be changed, through
the defines ``CU_FTQ_DEPTH`` and ``CU_UOPQ_DEPTH`` that the formal proofs
use. A reduced build therefore needs the sizes turned into parameters or
overridable defines first.

The mid-sized units (``cu_decode``, ``cu_itlb`` and ``cu_predecode``) were
not part of this round and were not run either.
