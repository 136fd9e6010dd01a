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
                       has 1,427 pins on 111 um² of cells and uses 8 %, so
                       that ``place_pins`` finds a position for every pin at
                       its default spacing of two tracks.
hold buffer cap        The repair after clock tree synthesis inserts at most
                       20 % of the instances as buffers. ``cu_early_arb``
                       loads about 140 input bits straight into flops, which
                       all need hold buffers, so for it ``syn/layout.mk``
                       skips the flow's repair in that step and
                       ``syn/cts_repair.tcl`` runs the same repair with a cap
                       of 100 %.
=====================  ========================================================

The layout keeps every port delay of the constraint file, as a unit run of
synthesis does only with ``CU_PORT_DELAYS=1``. A path from a unit's input to
its output therefore has 2,778 ps less the 50 ps of setup uncertainty and the
833 ps on each side, which leaves 1,062 ps inside the unit. Every input except ``clk_i`` has a maximum delay of
833 ps and a minimum of 100 ps, and every output a maximum of 833 ps and a
minimum of 0 ps. The check of every layout reads these delays back from the
timer on the routed design (see Checks below).

Note that abc maps every netlist of the flow without a delay target, in the
layout as in synthesis. The flow takes the clock period from the first
``set clk_period`` or ``-period`` argument in the file that ``SDC_FILE``
names and does not follow ``source``, so ``syn/layout.sdc`` repeats the
``set clk_period`` of ``syn/constraint.sdc``. Yosys then receives the period
as ``abc -D``, but the flow's own abc script has no place for it, so the
mapping is the same as without it (see :doc:`synthesis`). Of the layouts
in Results, only that of ``cu_csr`` ran before the period was named
``clk_period``, with an empty period file.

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

Every unit below was laid out one at a time with ``make pnr
CU_UNIT=<unit>``, at full size in the default build except the rows marked
(r), which ran in the reduced build. ``cu_itlb`` (r) ran alone on the
machine with ``NUM_CORES=4`` and ``cu_recovery`` with ``NUM_CORES=8``.
``cu_ras`` ran with ``NUM_CORES=6`` beside one single-core synthesis run.
The others ran with ``NUM_CORES=2`` beside synthesis runs or simulator
builds, under ``nice -n 15`` (``cu_early_arb``) or ``nice -n 10``. Cells are
the final cells without fill and tap cells, so they include the flow's port,
timing and clock buffers. The utilization is the final one of the final
report. Slack is in ps and the run time is the wall time of ``make pnr``,
synthesis included. The peak memory is that of the largest step, which was
detailed routing wherever it was kept.

================  ======  =====  ======  ===========  ========  ========  =======  =======  ===  ========  ========  ======
Unit              Cells   Flops  Macros  Utilization  Setup WC  Setup BC  Hold WC  Hold BC  DRC  Run time  Memory    Result
================  ======  =====  ======  ===========  ========  ========  =======  =======  ===  ========  ========  ======
``cu_early_arb``  1,072   144    0       61 %         +1,130    +1,557    +8       +46      0    14 min    1.3 GB    pass
``cu_early_arb``  860     138    0       67 %         +1,207    +1,582    +5       +45      0    5 min     1.2 GB    pass
(r)
``cu_recovery``   1,222   8      0       9 %          +179      +633      +25      +44      0    4 min     2.9 GB    pass
``cu_prefetch``   10,481  1,142  0       41 %         +534      +824      +20      +26      0    29 min    4.2 GB    pass
``cu_csr``        15,303  2,071  0       45 %         +1,057    +1,480    +13      +19      0    82 min    not kept  pass
``cu_ras``        23,091  3,646  0       42 %         +124      +1,294    +37      +21      0    32 min    9.2 GB    pass
``cu_itlb`` (r)   29,793  1,899  0       43 %         +35       +1,054    +52      +18      0    51 min    10.0 GB   pass
================  ======  =====  ======  ===========  ========  ========  =======  =======  ===  ========  ========  ======

``cu_early_arb``, ``cu_recovery``, ``cu_ras``, ``cu_prefetch`` and
``cu_csr`` ran on the current RTL. ``cu_early_arb`` ran with its registered redirects and the
hold buffer cap of Configuration, at full size and in the reduced build
(``CU_BUILD=reduced make pnr CU_UNIT=cu_early_arb``), whose smaller FTQ
pointer removes six flops. Its full-size run time includes a clock tree step
that stopped at the default cap (see Run record). The restart of
``cu_recovery`` carries the 180 fold bits of the history checkpoint, and its
only output tied to a constant is the valid bit of ``resolve_o``. The
synthesis step of the ``cu_prefetch`` layout mapped 10,565 cells. The run
time of ``cu_csr`` is the sum of its two ``make pnr`` runs and includes the
detailed routing that the first one lost (see Run record).

The ``hold_o`` of ``cu_ras`` leaves a flop of its own (:doc:`pred`,
"Checkpoint and restart"). ``cu_itlb`` (r) ran with ``CU_BUILD=reduced make pnr
CU_UNIT=cu_itlb`` on the earlier reduced set (see Reduced parameter set), and
its flops are those that the Yosys read of the reduced build counts. Its RTL
has not changed since.

The worst paths are:

================  ===================================  ===================================
Unit              Worst setup path (WC)                Worst hold path
================  ===================================  ===================================
``cu_early_arb``  ``fast_q`` into ``early_o`` through  ``slow_valid_i`` into
                  the choice                           ``slow_valid_q`` (WC)
``cu_recovery``   ``be_redirect_valid_i`` into         removal check from ``rst_ni`` at
                  ``restart_o[42]``                    ``cont_q_valid`` (WC)
``cu_prefetch``   ``steer_ptr_i`` into ``ftq_idx_o``   ``ftq_trans_i`` into the candidate
                                                       line register (WC)
``cu_csr``        ``csr_i`` address bit into the read  ``event_inc_i`` into an event
                  data register (``csr_resp_o``)       counter register (WC)
``cu_ras``        the restart's top pointer into       ``restart_ckpt_i`` into the restart
                  ``top_differs_held_o``               register (WC)
``cu_itlb`` (r)   ``req_i`` into the search            ``walk_killed_q`` onto itself (BC)
                  register (``search_trans_q``)
================  ===================================  ===================================

The worst setup path of ``cu_recovery`` and ``cu_prefetch`` runs from an
input to an output, because only those paths carry both port delays, which
leave 1,062 ps inside the unit. The arbiter's runs from a data register
through the older-first choice to ``early_o``. ``cu_csr`` registers its
outputs, so its worst path ends at a register, and two thirds of it is the
buffer chain that placement built for an address bit with about 300 loads
(five buffers in series, 660 ps at WC). The worst hold path of
``cu_recovery`` at BC is ``cont_q[2]`` onto itself.

The small arbiter reaches 61 % because the flow puts a buffer on each of its
217 data ports and the hold repair after clock tree synthesis adds 287 hold
buffers (two more after global routing) in front of its 144 flops.

Reduced parameter set
---------------------

The large units are laid out from the ``reduced`` build
(``rtl/builds/reduced.f``), which is the default build with smaller entry and
row counts. Every structure, port, way, lane, decoder and pipeline stage is
kept. Each count that shrinks is a define at the top of the package that owns
it, with the full size as default, and the widths follow from it through
``$clog2``. The build file holds the three parameters of the default build and
one ``+define+`` line per count. Verilator and slang read it with ``-f``, and
``syn/config.mk`` passes its ``+define+`` lines to slang as ``-D`` next to the
``-G`` parameters, so synthesis and layout take the same sizes::

   make pnr CU_UNIT=cu_tage CU_BUILD=reduced

The flow stops on a build file line that is not a comment, a ``-G`` parameter
or a ``+define+``, so a size is never dropped silently.

=========================  ===================================  =====  =======
Define                     Count                                Full   Reduced
=========================  ===================================  =====  =======
``CU_FTQ_DEPTH``           FTQ entries                          48     8
``CU_TAGE_ROWS``           rows of each TAGE tagged table       1,024  256
``CU_BTB_ENTRIES``         BTB entries (4 ways)                 4,096  256
``CU_UBTB_ENTRIES``        micro-BTB entries                    32     8
``CU_ICACHE_SETS``         I-cache sets (8 ways)                64     32
``CU_UC_ROWS``             micro-op cache rows per bank         32     8
                           (8 ways)
``CU_MSHRS``               MSHRs                                16     4
``CU_ITLB_ENTRIES``        ITLB entries                         48     16
``CU_RAS_ENTRIES``         committed return-stack entries       32     2
``CU_RAS_SPEC_ENTRIES``    speculative return-stack entries     32     2
``CU_PF_QUEUE_DEPTH``      prefetch queue lines                 16     4
``CU_PF_RECENT_LINES``     lines the prefetcher remembers as    8      2
                           probed
``CU_UPD_ENTRIES``         predictor update buffer entries      8      2
                           (and TAGE's ring of recent records)
``CU_FILL_RECORDS``        fill unit block records              8      4
``CU_FILL_QUEUE_DEPTH``    closed windows waiting for the fill  4      2
                           writer
=========================  ===================================  =====  =======

The update buffer's defines sit in ``cu_pred_pkg``, the fill unit's in
``cu_uc_fill_pkg``, the micro-op cache rows in ``cu_uc_pkg`` and the others
in ``cu_pkg``. Each count is the smallest that its structure allows, except
the FTQ (see below), and the micro-BTB and ITLB, which
were not examined beyond the sizes above. The limits are these:

* Every array behind ``cu_ram_1p`` that is a macro at full size must stay
  over 4,096 bits, so it is still built from macros, with fewer rows. The
  TAGE tables are 256 x 17 bits, the BTB ways 64 x 104 bits, the I-cache
  data arrays 32 x 256 bits (a 16 KiB cache) and the micro-op cache data
  arrays 8 x 888 bits. Halving any of them gives 4,096 bits or fewer
  (128 x 17, 32 x 104, 16 x 256 and 4 x 888), which the wrapper builds
  from flops, so these four counts are at their floor. The micro-op cache
  tags (126 bits a way) are flops in both builds.
* A count whose pointers wrap by overflow must be a power of two. This
  holds for the return stack, the prefetch queue and its recent lines, and
  the update buffer.
* The prefetch queue takes both lines of a block in one cycle and adds them
  up in an index-wide count, so it needs more than two entries. At two, the
  count of two lines wraps to zero and ``QueueCountMatches`` fails in every
  reduced test.
* The update buffer steals a P1 cycle for a write once more than its size
  less two records wait (``UpdStealAbove``, 6 at full size), so at two
  entries every waiting record steals one. TAGE's ring of recent records has
  the same size.
* One cycle of decoder writes can finish up to four fill records, so the
  fill unit keeps four. Its window queue keeps two entries, because the
  order check of the queue reads the second one (slang stops on the index at
  one entry). A record or window that finds no room is dropped, so the
  micro-op cache misses a block it could have held, and nothing else
  changes.
* Prefetches leave a quarter of the MSHRs to demand misses
  (``DemandReserve``), four at full size and one with four MSHRs, so the
  prefetcher still issues.

We keep the FTQ at 8 entries, which leaves the prefetcher several blocks
ahead of the steer pointer. The queue itself works at any size from three
(its formal proof runs at three). The return stack has two entries. At
two, ``reduced_ras_deep`` once failed in the line checker, which took a
block held in P3 at a full stack for one steered after an invalidation of
its line. The block had been read before the invalidation, which the
interface allows, and the checker now takes the trace record before the
block's own as the earliest steer (see :doc:`verification`, "Inclusion").
With that checker every ``reduced_*`` row passes at two entries
(``TESTS='reduced_.*' dv/run_tests.sh``, 11 rows).

An earlier reduced set had 16 FTQ entries and 8 MSHRs, and kept the return
stack, the prefetcher, the update buffer and the fill unit at full size. The
reduced layout of ``cu_itlb`` (see Results) and the reduced netlists of
:doc:`netlist` are of that set.

Some counts keep their full size:

* The micro-op queue stays at 64 entries. Its slot indices wrap by overflow,
  here and in the decoders' cracked halves, so the depth must be a power of
  two (``cu_uopq`` stops elaboration otherwise). We also keep room for two
  blocks of 17 micro-ops, which rules out 32.
* The decode buffer stays at 32 entries. Predecode writes the half of the
  ring behind the tail, which must take a whole block of 16 instructions, so
  the ring holds exactly two blocks. At 16 entries only eight arrivals are
  written, and the decoders' ``CompressedNeverCracks`` check fails.
* The fill unit's micro-op ring stays at 32 entries. An open window holds up
  to 24 micro-ops (three lines of eight), a cycle's eight writes are taken
  only when all of them fit, and the pointers wrap by overflow. A 16-entry
  ring would never cache a window of more than 16 micro-ops.
* The bimodal table (2,048 x 4 bits) and the indirect table ways (128 x 58
  bits) are already at the smallest size that stays over 4,096 bits.

The wrapper picks ``fakeram_256x128`` for the BTB ways (one macro each
instead of four) and three ``fakeram_512x8`` for each TAGE table instead of
six. The I-cache and micro-op cache keep their ``fakeram7_64x256`` macros
and use fewer of their words. A Yosys read of ``cu_ifu`` with
``CU_ASAP7_MACROS`` (slang, flattened, macros as black boxes, not
synthesized) counts 110 macros in the reduced build and 140 in the default
one.

Two derived widths change. With fewer I-cache sets the tag takes the address
bits that the set no longer covers (37 bits at 32 sets). The micro-op cache
keeps with each line the I-cache set bits above its row, which a kill is
compared against. That is one bit at full size and two in the reduced build,
and ``cu_uc`` stops elaboration when its rows would cover the whole I-cache
set.

The flop bits below come from a Yosys read of each unit alone. Slang reads
it with ``CU_SYNTHESIS`` and ``CU_ASAP7_MACROS``, and ``proc``, ``flatten``
and ``memory_collect`` follow, with the macros as black boxes. We count the
bits of every flop cell and of every flop array. This is a read, not a
mapping, and gives an idea of the gain before synthesis. The I-cache read,
for example, counts more bits than its mapped netlist has flops (see
:doc:`synthesis`, "Results"). The read of the whole ``cu_ifu`` gives 240,449
bits in the default build and 102,472 in the reduced one. Every figure was
read on the RTL of the commit "Shrink the reduced build to the smallest
counts its structures allow", in whose reduced build the return stack still
had four entries. The entry-parcel gate, the 9-bit second tag fold and other
changes have since altered ``cu_uc``, ``cu_predecode``, ``cu_uopq``,
``cu_tage``, ``cu_pred`` and ``cu_ftq``, and no unit was read again.

================  =======  =======
Unit              Default  Reduced
================  =======  =======
``cu_uc``         78,980   27,548
``cu_icache``     47,539   22,381
``cu_ftq``        28,946   5,039
``cu_pred``       21,160   7,722
``cu_tage``       20,308   5,952
``cu_uopq``       13,276   12,795
``cu_uc_fill``    11,487   9,362
``cu_itlb``       5,067    1,899
``cu_decode``     4,300    4,204
``cu_ras``        3,645    638
``cu_predecode``  2,129    2,120
``cu_prefetch``   1,142    357
================  =======  =======

Units without a count of their own still shrink a little, because the FTQ
index and the return-stack checkpoint they carry get narrower. The
``reduced_*`` rows of the test list run the build in simulation (see
:doc:`verification`). Among them, ``reduced_prefetch_ftq_full`` keeps the
prefetcher busy behind a full FTQ, and ``reduced_ras_deep`` and
``reduced_ras_wrong_path`` overflow the return stack.

Units not laid out
------------------

We lay out a unit only when it maps to fewer than about 45,000 cells. The
memory of a layout grows with its size, and the detailed router needed
9.2 GB for ``cu_ras`` and 10.0 GB for the reduced ``cu_itlb`` (see Results).
A 60,000-cell layout needs about 18 GB, which one run cannot have on our
24 GiB machines beside other work.

``cu_tage``, ``cu_pred``, ``cu_ftq``, ``cu_icache``, ``cu_uc_fill``,
``cu_uopq``, ``cu_uc``, ``cu_decode`` and ``cu_predecode`` map to more than
that at full size, and so does ``cu_itlb`` (see :doc:`synthesis`, "Results",
for their cell counts). None of them was laid out at full size.

In the reduced build only ``cu_itlb`` comes below the limit. The reduced
sizes are those of the netlists in (:doc:`netlist`, "Netlist test"), which
were mapped on the earlier reduced set (see Reduced parameter set). Every
other unit of the list above stays over 45,000 cells there, and the reduced
synthesis of ``cu_uc`` did not finish in that run. An earlier reduced synthesis mapped
``cu_uc`` far above the limit (:doc:`netlist`, "Not run"). These units were
not synthesized in the current reduced set, so its gain on them is known only
from the Yosys read (see Reduced parameter set).

``cu_predecode`` runs its checks in S1 and registers their result beside the
block that S2 loads (:doc:`slow_path`, "Check ahead of S2"). With the checks
in S2, every output was driven through them and also carried the 833 ps
output delay, and the layout missed the clock (see Run record). The added
flops and logic put the unit over the limit, and the reduced build does not
bring it under, because none of the reduced counts is its own.

Run record
----------

The layouts that Results does not show are listed here, oldest first. They
did not finish, or their unit was laid out again. The first three passed the
check as it was then, which did not yet read the port delays or the STA
warnings. Slack is the worst setup slack at WC.

================  ======================  ===============================  ========================================
Unit              RTL                     Command                          Result
================  ======================  ===============================  ========================================
``cu_early_arb``  before its redirects    ``make pnr                       pass, 392 cells, +524 ps
                  were registered         CU_UNIT=cu_early_arb``
``cu_recovery``   before the review       ``make pnr                       pass, +178 ps, 64 min beside other
                  fixes of its landing    CU_UNIT=cu_recovery``            work
``cu_prefetch``   with its own copy of    ``make pnr                       pass, 10,953 cells, +486 ps
                  the final-seen bits     CU_UNIT=cu_prefetch``
``cu_csr``        current                 ``make pnr CU_UNIT=cu_csr``      detailed router killed for lack of
                                                                           memory after 27 min, then routed again
                                                                           by a second ``make pnr`` (Results)
``cu_ras``        before its outputs      ``make pnr CU_UNIT=cu_ras``,     killed for lack of memory in synthesis,
                  were registered         twice beside other work          then in detailed routing
``cu_ras``        as above                ``make pnr CU_UNIT=cu_ras``,     pass, 22,438 cells, +413 ps
                                          alone
``cu_predecode``  checks in S2            ``make pnr                       stopped in the repair after clock tree
                                          CU_UNIT=cu_predecode``           synthesis at -514 ps on 275 endpoints
                                                                           (-34 ps after the floorplan, -341 ps
                                                                           after placement), on the paths from
                                                                           the S2 register to the outputs,
                                                                           43,189 cells mapped
``cu_itlb`` (r)   earlier reduced set     ``CU_BUILD=reduced make pnr      detailed router killed twice for lack
                                          CU_UNIT=cu_itlb``, beside        of memory at 9.3 GB, after 48 and
                                          other work                       23 min of routing
``cu_early_arb``  registered redirects    ``make pnr                       hold repair after clock tree synthesis
                                          CU_UNIT=cu_early_arb`` with      stopped at the cap with -36 ps left
                                          the default hold buffer cap
================  ======================  ===============================  ========================================
