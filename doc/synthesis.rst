Synthesis
=========

We synthesize ``cu_ifu`` with the OpenROAD flow scripts (ORFS) on the ASAP7
platform and time the netlist with OpenSTA inside OpenROAD. There are two
ways to run it, and both use the design configuration ``syn/config.mk`` and
the constraint file ``syn/constraint.sdc``:

=====================  ========================================================
Make target            Run
=====================  ========================================================
``make synth``         The whole design is flattened and mapped in one Yosys
                       process, then timed (``SYNTH_MODE=flat``).
``make synth-units``   Every unit instantiated in ``cu_ifu`` is mapped in a
                       run of its own, the top is mapped with the units as
                       black boxes, and the joined netlists are timed as one
                       design (``SYNTH_MODE=units``, the bottom-up run).
=====================  ========================================================

Both call ``scripts/synth.sh``, which runs the ORFS ``synth`` step and then
``syn/timing.tcl`` in OpenROAD on the result. Every output goes to
``build/syn``, and ``$FLOW_HOME`` must point at the ORFS ``flow`` folder.
Synthesis is not part of CI.

The sources are read from ``rtl/cu_ifu.f`` with the slang front end, the
parameters from ``rtl/builds/default.f`` (another build is picked with
``CU_BUILD``), and two defines are set. ``CU_SYNTHESIS`` removes the
concurrent assertions and ``CU_ASAP7_MACROS`` makes the RAM wrapper use the
PDK's macros. The ``+define+`` lines of a build file, which set the sizes of
the ``reduced`` build (see :doc:`layout`), are passed as defines as well. The fill unit's placement checks unroll past slang's default
limit of 4,000 loop iterations, so the configuration sets
``--unroll-limit=65536``. The script sets ``TMPDIR=/tmp`` and a usable
``TERM`` because Yosys's abc otherwise hangs.

Bottom-up run
-------------

The flattened run does not finish on the current design (see Earlier runs),
because abc does not end on the roughly 525,000 generic gates of the whole
unit. The bottom-up run splits the same work into pieces that abc can map.
``syn/units.mk`` includes ``syn/config.mk`` and changes only what differs
per part, which is selected with ``CU_PART``:

============  =================================================================
Part          ORFS settings
============  =================================================================
a unit        ``DESIGN_NAME`` is the unit, flattened inside. The build
              parameters that ``cu_ifu`` passes down are top parameters
              (``INDIRECT_EN`` for ``cu_pred``, ``UOP_CACHE_EN`` and
              ``PREFETCH_EN`` for ``cu_csr``).
``top``       ``cu_ifu`` with every unit in ``SYNTH_BLACKBOXES``. The run
              stops at the netlist, because the black boxes do not link.
``joined``    ``SYNTH_NETLIST_FILES`` lists the top and unit netlists, which
              ORFS loads as one design for timing.
============  =================================================================

The script starts the top and the units, the largest first, with up to
``SYNTH_JOBS`` (4) at a time under ``nice``, and each with ``NUM_CORES=1``
because Yosys and abc use one core. A build without the micro-op cache or
the prefetcher leaves out the units it does not instantiate. The output of
each part goes to ``build/syn/<part>.log`` and the ORFS logs and reports to
the folders of its flow variant (``build/syn/logs/asap7/cu_ifu/<part>``).

slang keeps the black boxes under their own module names, so the instances in
the top netlist name the unit netlists directly. It does copy each unit's
parameters onto its instance, though, and the Verilog reader of OpenSTA takes
no parameter list on an instance. ``syn/top_canonicalize.tcl`` therefore
removes them from the black-box instances before the top is mapped. The
values are the build's, and the unit runs use the same ones.

A unit run is timed alone with its port delays removed, so its figure covers
the paths inside the unit only (register or macro to register or macro).
With ``CU_PORT_DELAYS=1`` in the environment the unit keeps the constraint
file's input and output delays, which is how a layout times it, so every path
from an input or to an output is held to what the port delays leave.
The paths between units are timed in the joined netlist with the full
constraints. Note that abc maps each unit against the clock period alone,
without its neighbours' delays, and nothing is optimized across a unit
boundary.

Memory macros
-------------

``cu_ram_1p`` keeps its one port, its missing write mask and its one-cycle
read latency in every configuration. With ``CU_ASAP7_MACROS`` defined, an
array of more than 4,096 bits is built from a single kind of macro, tiled in
rows (depth) and columns (width). Of the three kinds it knows, the wrapper
takes the one whose tiling covers the least area including the 2 um macro
halo. The low address bits go to every macro, the high bits enable one row,
and a row select registered on each read steers the read data. Unused width
is tied off on write and dropped on read. Arrays of 4,096 bits or fewer stay
behavioural and become flops.

=====================  =========  ============  ===================  ===========  ======
Array                  Instances  Words x bits  Macro                Rows x       Macros
                                                                     columns
=====================  =========  ============  ===================  ===========  ======
I-cache data           16         64 x 256      ``fakeram7_64x256``  1 x 1        16
BTB ways               4          1,024 x 104   ``fakeram_256x128``  4 x 1        16
indirect table ways    4          128 x 58      ``fakeram_256x128``  1 x 1        4
bimodal counters       1          2,048 x 4     ``fakeram_512x8``    4 x 1        4
TAGE tagged tables     6          1,024 x 17    ``fakeram_512x8``    2 x 3        36
micro-op cache data    16         32 x 888      ``fakeram7_64x256``  1 x 4        64
=====================  =========  ============  ===================  ===========  ======

The 140 macros have a Liberty area of 155,791 um² (a LEF footprint of
159,600 um²). The micro-op cache tags (16 arrays of 32 x 78 bits, 2,496 bits
each) stay under the limit and are flops. The micro-op cache data uses only
half the words of its macros, because four 64 x 256 macros with their halos
cover less area than seven 256 x 128 macros. The tiling was read from the
bottom-up run (``make synth-units``), from the unit netlists of
``cu_icache``, ``cu_pred``, ``cu_tage`` and ``cu_uc``.

Yosys also infers arrays over 4,096 bits outside the wrapper (the FTQ
entries, the micro-op queue, the MSHR line buffers and the even and odd
arrays of both tag copies). They are flops by design because they are read
and written in the same cycle, so the configuration raises
``SYNTH_MEMORY_MAX_BITS`` to 36,864. With the default of 4,096 the flow
stops at the memory check. The FTQ keeps its prediction metadata in an array
of its own, so that neither of its arrays passes the limit.

For netlist simulation, ``syn/models`` contains a model of each macro,
written from its pin list, on top of one shared behavioural array
(``cu_fakeram_model``). Like the wrapper's own model, its output holds the
last read and is unknown after a write. A random testbench that compared the
tiled wrapper against a reference array for the BTB, I-cache data and bimodal
shapes, a 1,000-word BTB variant and a flop-sized array found no mismatch.

Constraints
-----------

All times are in ps. The only clock is ``clk_i`` and it is ideal before
placement.

=====================  =====================  ============================
Constraint             Value                  Applies to
=====================  =====================  ============================
clock period           2,778                  ``clk_i`` (360 MHz)
setup uncertainty      50                     ``clk_i``
hold uncertainty       20                     ``clk_i``
input delay, maximum   833                    every input except ``clk_i``
input delay, minimum   100                    every input except ``clk_i``
output delay, maximum  833                    every output
output delay, minimum  0                      every output
input driver           ``BUFx2_ASAP7_75t_R``  every input except ``clk_i``
output load            2 fF                   every output
=====================  =====================  ============================

The only exception is a false path from ``rst_ni``. The reset net reaches
every flop unbuffered until placement builds its tree, so its recovery and
removal checks are left for after placement.

The flow reads a clock period for abc from the text of the constraint file.
It takes the value of the first line ``set clk_period <value>`` or of the
first literal ``-period <value>``, writes it to ``clock_period.txt`` in the
results of the run and passes it to Yosys's ``abc`` command as ``-D``, and
Yosys logs "Setting clock period to 2778" in ``1_2_yosys.log``. The file used
to name its variable ``clock_period`` and pass ``-period $clock_period``,
which matches neither pattern. The period file of every earlier run was
therefore empty, and abc was given no delay target in any run described under
Results of the bottom-up run, Earlier runs and Unit runs. The variable is now
``clk_period``. ``syn/layout.sdc`` sources the constraint file but repeats
the line, because the flow reads only the text of the file it is given.

Note that the period still does not reach abc's commands. Yosys puts its
``-D`` value only into its own built-in abc scripts (in place of ``{D}``),
and the flow hands abc a script file of its own (``abc_speed.script``), whose
buffering and sizing commands (``buffer -c``, ``upsize -c``, ``dnsize -c``)
carry no delay target. The abc script that Yosys wrote for ``cu_uc`` in the
run below reads the netlist, the libraries and the driver and load of
``abc.constr``, sources that file and writes the result, and nothing else.
The units whose RTL had not changed came out of that run with the same cell
count, area and slack as before. The run below was therefore mapped as the
earlier ones were, without a delay target in effect. OpenSTA read the clock
from the constraint file in every run, so the slack figures of all runs hold
for the netlists that abc built.

Units timed with their port delays
----------------------------------

After the steer stage was restructured and the paths between the predictor,
TAGE, the return stack and the early arbiter were cut, the changed units were
mapped again on their own and timed with the constraint file's input and
output delays (``CU_PORT_DELAYS=1 SYNTH_MODE=part NUM_CORES=1 scripts/synth.sh
<unit>``), which is how a layout times a unit. A path from an input to a
register, or from a register to an output, then has about 1,895 ps inside the
unit, and a path straight through it about 1,062 ps. Slack is in ps. Each
unit was run once on a shared machine, and the joined netlist was not timed
again.

================  =======  ======  ========  ========  =======  =======  ===================================================
Unit              Cells    Flops   Setup WC  Setup BC  Hold WC  Hold BC  Worst path (WC)
================  =======  ======  ========  ========  =======  =======  ===================================================
``cu_ftq``        251,641  28,934  +129.8    +622.8    +63.3    +18.3    ``final_i`` through the prefetcher read port's merge
                                                                         to ``pf_len_o``
``cu_pred``       135,911  19,596  +87.5     +598.1    +55.3    +15.1    ``ras_top_addr_i`` to ``tage_p1_valid_o``
``cu_tage``       156,303  20,194  -363.7    +380.7    +55.6    +15.5    ``chk_i`` to ``chk_change_o`` (the training check,
                                                                         about 1,430 ps straight through)
``cu_ras``        22,579   3,643   +910.7    +1,423.9  +70.4    +23.0
``cu_early_arb``  550      144     +1,452.0  +1,687.7  +65.9    +31.1
================  =======  ======  ========  ========  =======  =======  ===================================================

Before the change, ``cu_pred`` timed the same way missed by 291.1 ps (the
TAGE direction through the override into the P1 outputs, 1,353 ps straight
through) and ``cu_tage`` by 320.7 ps on the same training check. The training
check is the one failing path of these runs. In the whole design its input
leaves the training stage's flops early, and a fix needs TAGE to hold its own
copy of the training record (see :doc:`history`). The micro-op cache was
started the same way on the restructured RTL and had not finished when these
figures were recorded. A block offered in its P2 cycle still takes its
translation and range from the predictor's P2 registers into the cache's
compare, so ``cu_uc`` keeps a path from its inputs to its hit outputs.

Joined timing of the restructured steer stage
---------------------------------------------

``make synth-units`` was run once on the RTL of commit ``c636e08``, with
``SYNTH_JOBS=3``, on an otherwise idle machine. It mapped the top and all 15
units again (the micro-op cache took 52 minutes) and timed the joined
netlists with the full constraints. Slack is in ps.

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           1,972,069, of which 187,054 flops and 140
                                macros
area                            395,572 um² (159,600 um² in macros)
worst setup slack, WC           -794.5 (total -722,220.8)
worst setup slack, BC           +1,025.1
worst hold slack, WC and BC     +54.9 and +15.1
==============================  ==========================================

The worst endpoints at WC group as follows.

=========  ===========  ==========================================  ================================================
Endpoints  Worst slack  Units passed                                Path
=========  ===========  ==========================================  ================================================
105        -794.5       ``cu_itlb``, ``cu_pred``, ``cu_uc``,        the ITLB's answer of a block offered in its P2
                        ``cu_ftq``, ``cu_uc``                       cycle through the predictor's P2 multiplexer
                                                                    into the cache's compare, the FTQ's choice and
                                                                    the cache's row copy
219        -558.2       ``cu_itlb``, ``cu_pred``, ``cu_uc``,        the same compare into the steer pointer
                        ``cu_ftq``
36         -490.4       ``cu_itlb``, ``cu_pred``, ``cu_uc``         the same compare into F1's slot bases
523        -463.2       ``cu_early_arb``, ``cu_recovery``,          a registered early redirect through recovery
                        ``cu_uc_fill``                              into the fill unit's window queue
129        -310.5       as the first row, then ``cu_predecode``     the same compare into the instruction cache's
                        and ``cu_icache``                           demand register
976        -240.4       as the first row, then ``cu_predecode``     the same compare into the aligner's entry
                                                                    records
104        -171.5       ``cu_uc``, ``cu_uopq``                      the cache's F2 parcels into the queue's entries
908        -146.0       ``cu_ras``, ``cu_pred``, ``cu_ftq``,        the return stack's top address through the P2
                        ``cu_uc``, ``cu_ftq``, ``cu_uc``            enqueue into the cache's data macro addresses
=========  ===========  ==========================================  ================================================

The worst slack at WC improved from -912 ps before the restructuring to
-794.5 ps, and none of the groups above starts at the FTQ's entry select.
What fails now is mostly the case the head register does not cover: a block
offered in its P2 cycle still brings its translation and range from the ITLB
and the predictor's P2 registers into the cache's compare. That needs the
cache to load its copy of the P2 block's translation and range at the P1
edge, which was not done. The early redirect into the fill unit and the
predecode outputs (the fourth to sixth rows) were not changed either.
The units were not timed alone with their port delays in this run.

Second round of unit timing
---------------------------

After the joined run above, the paths it found were cut in the RTL unit by
unit, and each changed unit was mapped again on its own with its port delays
(``CU_PORT_DELAYS=1 SYNTH_MODE=part NUM_CORES=1 scripts/synth.sh <unit>``).
Each run was made once, on the RTL of its own change before the changes were
merged, on a machine shared with other synthesis runs and simulator builds.
Slack is in ps.

================  =======  ======  ========  ========  =======  =======  ===================================================
Unit              Cells    Flops   Setup WC  Setup BC  Hold WC  Hold BC  Worst path (WC)
================  =======  ======  ========  ========  =======  =======  ===================================================
``cu_tage``       156,461  20,307  +712.8    +1,333.0  +55.6    +15.5    ``chk_i`` into the registered training answer
``cu_pred``       141,787  20,557  +181.6    +653.4    +55.3    +15.1    ``ras_top_addr_i`` to ``tage_p1_fire_o`` (with the
                                                                         TAGE change only)
``cu_pred``       136,289  n/a     +217.5    +668.7    +54.0    +14.2    the update buffer's head into ``tage_wr_o`` (with
                                                                         the return-target change only)
``cu_ftq``        243,848  n/a     +140.4    +617.7    +62.1    +17.7    ``final_i`` to ``steer_next_o``, straight through
``cu_ras``        23,816   n/a     +808.2    +1,373.2  +63.8    +19.0    ``p3_valid_i`` into the full flag
``cu_recovery``   1,181    8       +380.4    +726.6    +97.4    +41.8    ``ftq_rd_entry_i`` to ``restart_o``, straight
                                                                         through (RTL unchanged)
``cu_uc_fill``    150,313  9,885   +105.7    +1,452.9  +66.9    +24.6    collector lanes through the scan into the window
                                                                         queue
``cu_uc_fill``    147,989  9,885   +45.5     +1,394.6  +66.9    +22.6    a collector record through the scan into the window
                                                                         queue (merged, with the ring rule)
``cu_uopq``       371,476  13,261  +639.2    +857.2    +59.0    +16.4    ``fast_i`` to ``fast_ready_o``, straight through
``cu_predecode``  60,843   2,017   +119.8    +655.4    +63.9    +19.5    ``ic_resp_i`` into the check register of S1
``cu_icache``     217,630  n/a     +129.1    +621.9    +60.4    +18.0    ``pf_line_i`` to ``kill_valid_o``, straight through
================  =======  ======  ========  ========  =======  =======  ===================================================

Flops marked n/a were not read from those runs. The changes behind these
figures are the following. TAGE checks a committed block one cycle before
the update buffer decides on it and registers the answer, and the buffer
drives TAGE's write record from a head register (:doc:`pred`). The return
stack compares its next top with both guessed return targets and registers
the answers, so no address compare lies between the stack and the P2
enqueue, and the FTQ's enqueue ready and commit valid come from flops
(:doc:`ftq`). The fill collector applies an early redirect's squash to the
decoder writes as it registers them, the micro-op queue writes the late
flags of a fast block a cycle after its entries, and a skid entry between
F1 and F2 lets F1's ready come from its own registers (:doc:`uop_fill`,
:doc:`uop_cache`). Predecode runs its checks on the aligned block in S1 and
registers the result, and the instruction cache's demand register, its bank
reads and the aligner's entries load on the offer whatever the steer choice
(:doc:`slow_path`, :doc:`icache`). The two ``cu_pred`` runs each hold one of
the two changes to that unit, and the merged unit was not timed alone. The
second ``cu_uc_fill`` row is the merged fill unit, with the placement and
ring fixes of :doc:`uop_fill` on top of the squash change.
Predecode grew from 43,189 to 60,843 cells, because it checks the block for
both possible entry parcels in S1.

A second attempt at the block offered in its P2 cycle registered every term
of the micro-op cache's compare that P1 knows (the rows, the tag bits below
the page, each way's range, micro-op count and order) and let only the PPNs,
the length and the fault enter at the end. ``cu_uc`` alone with its port
delays then missed by 760.0 ps at WC. The worst 203 endpoints were the fast
path's prediction check in F2 into ``alloc_o``, which the change did not
touch (see below). Of the compare, 21 endpoints ran from ``p2_trans_i`` into
F1's slot bases (-504.9 ps, a chain of about 16 adders after the hit), 2,776
from the lookahead's row register into the data macros' enables (-254.9 ps),
and the registered copy of the offset reached the hit outputs
(``hit_full_o`` -646.9 ps, ``hit_first_o`` -487.0 ps), because choosing each
window's tags before the compare drives over a thousand multiplexer inputs
from one register. The change made the paths inside the unit worse, so it
was not merged, and the cache keeps the compare described in
:doc:`uop_cache`.

Joined timing after the cut paths
---------------------------------

``make synth-units`` was run again with ``SYNTH_JOBS=3`` on the RTL of the
second round above, merged, without the fill unit's placement and ring fixes
(whose unit figure is the second ``cu_uc_fill`` row above). The micro-op
cache is the one of :doc:`uop_cache`, not the second attempt. The run took
93 minutes on a machine shared with a ``.ci/run`` and two single-unit
syntheses. Slack is in ps.

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           2,030,126, of which 191,021 flops and 140
                                macros
area                            401,575 um² (159,600 um² in macros)
worst setup slack, WC           -780.5 (total -206,538.2)
worst setup slack, BC           +1,039.2
worst hold slack, WC and BC     +53.7 and +14.2
==============================  ==========================================

The failing endpoints at WC group as follows.

=========  ===========  ==========================================  ================================================
Endpoints  Worst slack  Units passed                                Path
=========  ===========  ==========================================  ================================================
108        -780.5       ``cu_itlb``, ``cu_pred``, ``cu_uc``,        the ITLB's answer of a block offered in its P2
                        ``cu_ftq``, ``cu_uc``                       cycle through the cache's compare and the FTQ's
                                                                    choice into the cache's row copy (-794.5 before)
219        -515.4       ``cu_itlb``, ``cu_pred``, ``cu_uc``,        the same compare into the steer pointer (-558.2)
                        ``cu_ftq``
49         -466.8       ``cu_itlb``, ``cu_pred``, ``cu_uc``         the same compare into F1's slot bases (-490.4)
135        -306.5       ``cu_ras``, ``cu_pred``, ``cu_ftq``,        the return stack's restart flag through the P2
                        ``cu_uc``, ``cu_predecode``, ``cu_icache``  enqueue and the steer choice into the
                                                                    instruction cache's demand register (-310.5)
65         -233.6       ``cu_uc``, ``cu_uopq``                      F2's block into the queue's allocation slot
                                                                    (-171.5 into the entries before)
410        -222.0       as the fourth row, then ``cu_uc_fill``      the same chain into the fill collector's window
                                                                    queue (-463.2 from the early redirect before)
4          -98.3        ``cu_itlb``, ``cu_pred``, ``cu_uc``,        the compare into the aligner's entry valid bits
                        ``cu_ftq``, ``cu_predecode``                (-240.4 into its records before)
2          -85.0        as the row above, then ``cu_icache``        the compare into the demand valid
1,689      -8.9         ``cu_ras``, ``cu_pred``, ``cu_ftq``,        the P2 enqueue into the data macros' enables
                        ``cu_uc``, ``cu_ftq``, ``cu_uc``            (-146.0 into their addresses before)
65         -5.2         as the fourth row, then ``cu_prefetch``     the same chain into the event counters
                        and ``cu_csr``
=========  ===========  ==========================================  ================================================

The cuts did what they were meant to: the early redirect no longer reaches
the fill unit, the aligner's and the demand register's data no longer wait
for the compare, TAGE's training check and the return stack's compare are
gone from the list, and the total negative slack fell from -722,220.8 ps to
-206,538.2 ps. What fails is still the steer choice of a block offered in its
P2 cycle and everything that its valid reaches in the same cycle (the demand
and aligner valid bits, the fill collector's records, the data macro enables
and the event counters), plus F2's block into the queue's allocation.

``cu_uc`` of the same RTL, timed alone with its port delays
(``CU_PORT_DELAYS=1 SYNTH_MODE=part NUM_CORES=1 scripts/synth.sh cu_uc``),
maps to 525,879 cells with 51,149 flops and 64 macros. It misses by 865.8 ps
at WC and meets at BC (+127.6 ps), with hold slack of +53.7 ps and +14.9 ps.
Its failing groups are ``p2_trans_i`` straight through to ``hit_full_o``
(4 endpoints, -865.8 ps), the prediction check of F2 into ``alloc_o`` (198,
-700.3 ps) and ``p2_trans_i`` into F1's slot bases (2,798, -697.8 ps).

Bottom-up run before the steer restructuring
--------------------------------------------

This run follows the bottom-up run below and maps again only the three
units whose RTL changed after it: the micro-op cache (the span parcel 16 fix
of its read stage), the fill unit (its writer's line index) and the micro-op
queue, whose ready no longer waits for a block's micro-op count (see
:doc:`slow_path`, "Micro-op queue"). The top and the other 12 unit netlists
are those of the run below, whose RTL has not changed since at the default
sizes. The reduced parameter set came later and turned sizes into defines
with the same default values, and it widened the micro-op cache's kill check
to keep every I-cache set bit above the row. A Yosys equivalence check of
``cu_uc`` before and after that change proved all 66,041 points equal at the
default sizes, with the RAM wrapper as a black box. The micro-op cache here
was mapped from its RTL before that change.

Each part was run as ``SYNTH_MODE=part NUM_CORES=1 scripts/synth.sh <part>``
on a shared machine, and ``joined`` as ``SYNTH_MODE=part NUM_CORES=2
scripts/synth.sh joined``, as below. The micro-op cache took 1 hour 18
minutes, the fill unit 31 minutes and the queue about 15 minutes.

================  =======  ======  ======  =======  ========  ========  =======  =======  ===============================================
Unit              Cells    Flops   Macros  Area     Setup WC  Setup BC  Hold WC  Hold BC  Worst path inside the unit (WC)
================  =======  ======  ======  =======  ========  ========  =======  =======  ===============================================
``cu_uc``         459,439  48,739  64      157,010  +201      +1,530    +61      +18      tag read register to the read stage's slot base
``cu_uc_fill``    149,233  9,885   0       16,488   +51       +1,445    +74      +24      collector record to the window queue's valid bits
``cu_uopq``       352,267  13,158  0       37,593   +1,711    +2,249    +61      +18      head pointer to the tail
================  =======  ======  ======  =======  ========  ========  =======  =======  ===============================================

The micro-op cache came out with 459,439 cells, against 504,750 in the run
below and 462,561 in the one before. Its flops are the same 48,739 as in the
run below. The cause of the spread was not traced.

The queue was changed in three steps, each timed alone with the micro-op
cache's output times (the count at 2,263 ps, the exit PC at 2,375 ps, the
micro-ops at 2,332 ps and the first PC at 865 ps, read from the cache's unit
netlist of the run below) as input delays. The first step left the count in
the tail adder and the kept-block table and missed by 108 ps. Selecting the
tail by the count from precomputed sums missed by 146 ps, because abc mapped
it back into a carry chain with a buffer tree to the table. With the table
written a cycle late and the filled marks set without the count, only the
tail adder was left, at -3 ps with those input times. The joined run of that
step (the fast path's ready only) gave -912 ps at WC, and its slow-path
allocation chain (predecode's count through the queue's ready into
predecode's S2 advance, the fill unit's records and the decoders) missed by
214 ps. The slow path's ready then lost the count too, which is the queue of
the table above.

Joined netlist before the steer restructuring
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

==============================  ===================================
Figure (joined, default build)  Value
==============================  ===================================
cells                           1,975,256, of which 186,419 flops
                                and 140 macros
area                            397,476 um² (159,600 um² in macros)
worst setup slack, WC           -912 ps
total negative setup slack, WC  -16,535,354 ps
failing endpoints, WC           57,112
worst setup slack, BC           +1,001 ps
worst hold slack, WC and BC     +54 ps and +15 ps
==============================  ===================================

Every failing endpoint was grouped with the grouping of ``syn/timing.tcl``,
run by hand over all 57,112 of them on the same database.

=========  ===========  ==================================================  ===========================================
Endpoints  Worst slack  Units passed                                        Path
=========  ===========  ==================================================  ===========================================
9          -912 ps      ``cu_ftq``, ``cu_uc``, ``cu_ftq``                   the steer chain into the FTQ's steer
                                                                            pointer
31         -764 ps      ``cu_ftq``, ``cu_uc``                               the steer pointer's offered block into the
                                                                            read stage's slot base
129        -648 ps      ``cu_ftq``, ``cu_uc``, ``cu_ftq``,                  the steer chain into the instruction
                        ``cu_predecode``, ``cu_icache``                     cache's demand register
45,472     -639 ps      ``cu_ftq``, ``cu_uc``, ``cu_ftq``, ``cu_uc``        the steer chain into the data macros'
                                                                            enables
976        -553 ps      ``cu_ftq``, ``cu_uc``, ``cu_ftq``,                  the steer chain into the aligner's entry
                        ``cu_predecode``                                    parcels
3,692      -532 ps      ``cu_ftq``, ``cu_uc``, ``cu_ftq``, ``cu_uc``,       the steer chain into the fill unit's
                        ``cu_uc_fill``                                      collector
6,719      -139 ps      ``cu_pred``, ``cu_tage``                            the update buffer's head into the TAGE
                                                                            tables' useful bits
68         -44 ps       ``cu_uc``, ``cu_early_arb``, top                    the cache's F2 early redirect through the
                                                                            early arbiter into the top's register
16         -38 ps       ``cu_ras``, ``cu_pred``, ``cu_uc``,                 the return stack's free list through
                        ``cu_predecode``, ``cu_icache``                     the predictor and the provisional dispatch
                                                                            into the cache's bank address
=========  ===========  ==================================================  ===========================================

The chain through the micro-op count and the queue's ready is gone, and
50,309 of the failing endpoints now lie on the steer chain. It starts at the
FTQ's steer pointer (``sp_block_o.ptr``), which selects the offered block
out of the 48 entries. abc buffers that select as a chain of 12 buffers of
about ten loads each (746 ps), and the block then goes through the cache's
tag compare, the hit and the path choice, which moves the steer pointer,
starts F1 and the slow path's request in the same cycle. The two RTL
attempts on this chain are described in the run below and in the timing
review of :doc:`design_review`, and -912 ps is its best figure. The three
smaller chains are new in this run and no RTL change has been tried on
them. On the TAGE chain a unit output of the predictor (a two-input NAND)
drives 17 loads in the TAGE unit at 531 ps, a load that the predictor's own
run did not see. Floorplan, placement and the flow's buffering and sizing
were not run on the joined netlist, so every figure here is for an ideal
clock, no wires and abc's buffering.

Bottom-up run before the queue's ready change
---------------------------------------------

This run maps the RTL of the default build before the changes above against the specification's
360 MHz (2,778 ps), with the period passed to abc as ``-D``, which the flow's
abc script does not use (see Constraints). The parts were started by hand, as
``SYNTH_MODE=part NUM_CORES=1 scripts/synth.sh <part>`` for the top and each
of the 15 units, at most three at once under ``nice`` on a shared machine, and
the joined netlist was then timed with the ``joined`` part of the same mode
(``SYNTH_MODE=part NUM_CORES=2 scripts/synth.sh joined``). It was not started
as one ``make synth-units``. The Yosys log of the top and of every unit
contains "Setting clock period to 2778", and every ``clock_period.txt`` of the
run holds 2778.

Every unit is timed inside only, as in the earlier runs, with an ideal clock
and no wires. Slack is in ps, and area is the Liberty area of the synthesis
report in um² (the macros included, without their LEF footprint). The last
column names the worst path inside the unit at WC.

================  =======  ======  ======  =======  ========  ========  =======  =======  ===============================================
Unit              Cells    Flops   Macros  Area     Setup WC  Setup BC  Hold WC  Hold BC  Worst path inside the unit (WC)
================  =======  ======  ======  =======  ========  ========  =======  =======  ===============================================
``cu_ftq``        251,207  28,549  0       29,708   +1,435    +2,104    +64      +19      training record to the slow path block register
``cu_uopq``       354,213  13,151  0       37,885   +1,689    +2,226    +59      +17      head pointer to the next pointer
``cu_icache``     216,877  29,067  16      52,782   +1,352    +2,083    +60      +17      MSHR fill select to the demand data
``cu_uc_fill``    155,710  9,885   0       16,829   +168      +1,478    +72      +23      collector record to the window queue
``cu_pred``       137,059  19,615  20      45,313   +569      +1,692    +54      +15      update buffer tail to itself
``cu_tage``       202,219  20,109  40      31,653   +1,286    +2,040    +56      +15      ring of recent records to itself
``cu_decode``     55,061   3,596   0       6,488    +786      +1,803    +88      +33      ring head to ``count_q``
``cu_itlb``       60,320   5,067   0       7,680    +897      +1,862    +59      +17      search valid to the registered answer
``cu_predecode``  43,189   1,532   0       4,873    +781      +1,803    +65      +20      fill register to ``prev_end_q``
``cu_ras``        22,636   3,642   0       3,068    +1,119    +1,955    +82      +27      allocation pointer to ``top_addr_o``
``cu_csr``        12,876   2,071   0       1,774    +2,018    +2,394    +63      +19      event counter carry
``cu_prefetch``   10,565   1,142   0       1,432    +1,886    +2,327    +71      +23      candidate line to the queue valid bits
``cu_recovery``   1,181    8       0       112      +1,972    +2,372    +106     +42      continuity register to itself
``cu_early_arb``  200      0       0       20       none      none      none     none     no register inside
top (``cu_ifu``)  942      239     0       149                                            timed only in the join
``cu_uc``         504,750  48,739  64      157,575  +154      +1,503    +64      +19      tag read register to the read stage's slot base
================  =======  ======  ======  =======  ========  ========  =======  =======  ===============================================

No unit has a negative setup or hold slack inside, and total negative slack is
zero in every one. The worst hold slack of every unit is at BC. The micro-op
cache took 2 hours 36 minutes in Yosys on one core, of which about 17 minutes
were spent stopped while other work on the machine held its memory.

Because no run had a delay target in effect, the figures compare directly with
the earlier unit runs where the source is the same. The micro-op queue, the
instruction cache, the predictor, the fill unit, the decoders, predecode, the
return stack, the register unit, recovery and the early arbiter have the same
RTL as in their last record (for the instruction cache, predecode and the
register unit, the run after the review fixes), and they came out with the
same cells and slack. Against their last records, the FTQ moved from 252,985
to 251,207 cells and from +1,581 to +1,435 ps at WC, and TAGE from 201,120 to
202,219 cells and from +1,538 to +1,286 ps, after the review fixes to the
FTQ's offers and the TAGE training. The ITLB with PMP grew from 59,888 to
60,320 cells and moved from +960 to +897 ps, the prefetcher shrank from 10,915
to 10,565 cells, and the top from 952 to 942. The micro-op cache has had no
change but in comments since the second bottom-up run, yet it came out with
504,750 cells instead of 462,561, 48,739 flops instead of 48,743 and +154 ps
at WC instead of +208. The flops differ before abc, so the netlist of the
second run was not built from the same source or tools as this one. The cause
was not traced, and the two figures are not compared further.

Joined netlist before the queue's ready change
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The ``joined`` part timed the top and the 15 unit netlists above as one
design with the full constraints. The area is that of OpenROAD's design area
report and includes the LEF footprint of the macros, as in the earlier joined
records.

==============================  ===================================
Figure (joined, default build)  Value
==============================  ===================================
cells                           2,028,990, of which 186,412 flops
                                and 140 macros
area                            401,150 um² (159,600 um² in macros)
worst setup slack, WC           -1,140 ps
total negative setup slack, WC  -45,513,975 ps
worst setup slack, BC           +883 ps
worst hold slack, WC and BC     +54 ps and +15 ps
==============================  ===================================

Every one of the 3,000 worst endpoints at WC lies on one chain between the
micro-op cache and the micro-op queue. It starts at the block register of the
cache's F2 stage (``u_read.f2_block_q``), which the F2 check turns into the
block's micro-op count in the allocation request (``alloc_o.count``, 2,257 ps
inside ``cu_uc``). The queue turns the count into its ready for the fast path
(``fast_ready_o``, 333 ps), and back in the cache that ready fires F2, moves
F1 and enables the next read (1,228 ps, of which about 390 ps is a chain of
buffers on the enable).

=========  ===========  ==========================================  =========================================
Endpoints  Worst slack  Units passed                                Path
=========  ===========  ==========================================  =========================================
2,609      -1,140 ps    ``cu_uc``, ``cu_uopq``, ``cu_uc``           F2 block, micro-op count, free-entry
                                                                    check and read advance into the chip
                                                                    enables of the data macros
384        -1,005 ps    as above, ending in ``cu_uc_fill``          the same chain into the fill unit's
                                                                    collector queue
7          -1,006 ps    as above, ending in ``cu_ftq``              the same chain into the FTQ's slow path
                                                                    block register (``sp_block_o``)
=========  ===========  ==========================================  =========================================

The design therefore still misses 360 MHz at WC by 1,140 ps and meets it at
BC. Against the second bottom-up run, whose joined netlist was also mapped
without a delay target, the worst setup slack at WC moved from -2,547 to
-1,140 ps, the total from -61,685,031 to -45,513,975 ps and the BC slack from
+673 to +883 ps. The CSR port path and the chain from the steer decision into
the instruction cache's fill choice, which led that run, are not among the
3,000 worst endpoints of this one.

The failing endpoints beyond the worst 3,000 were grouped once more on the
same database, with the grouping of ``syn/timing.tcl`` run by hand over the
60,000 worst of the 73,992 endpoints that fail at WC. The 13,992 endpoints
left out all have a slack between -268 ps and zero and were not grouped.

=========  ===========  ==================================================  ===========================================
Endpoints  Worst slack  Units passed                                        Path
=========  ===========  ==================================================  ===========================================
47,427     -1,140 ps    ``cu_uc``, ``cu_uopq``, ``cu_uc``                   count, ready and read advance as above
3,692      -1,005 ps    as above, then ``cu_uc_fill``                       into the fill unit's collector queue
9          -1,006 ps    as above, then ``cu_ftq``                           into the FTQ's slow path block register
29         -864 ps      ``cu_ftq``, ``cu_uc``                               the FTQ's offered block into the read
                                                                            stage's slot base
9          -709 ps      ``cu_uc``, ``cu_uopq``, ``cu_uc``, ``cu_ftq``,      the allocation chain through the FTQ into
                        ``cu_uc``                                           the cache's ``prev_ptr_q``
129        -702 ps      ``cu_ftq``, ``cu_uc``, ``cu_ftq``,                  the steer chain: offered block, tag
                        ``cu_predecode``, ``cu_icache``                     compare and hit, path choice and the slow
                                                                            path's request into the cache's demand
                                                                            register
912        -606 ps      ``cu_ftq``, ``cu_uc``, ``cu_ftq``,                  the steer chain into the aligner's entry
                        ``cu_predecode``                                    parcels
247        -600 ps      ``cu_ftq``, ``cu_uc``, ``cu_ftq``, ``cu_uc``        the steer chain into the read stage's F1
                                                                            block
64         -596 ps      ``cu_uc``, ``cu_uopq``, ``cu_uc``, ``cu_ftq``,      the allocation chain into the aligner's
                        ``cu_predecode``                                    entry block
875        -512 ps      ``cu_uc``, ``cu_uopq``, ``cu_predecode``,           the allocation chain through the queue
                        ``cu_uc_fill``                                      and predecode into the fill unit's
                                                                            collector valid bits
6          -458 ps      ``cu_uc``, ``cu_uopq``, ``cu_predecode``,           the same into the decoders' ``count_q``
                        ``cu_decode``
52         -417 ps      ``cu_uc``, ``cu_uopq``, ``cu_uc``, ``cu_csr``       the allocation chain into the event
                                                                            counters
6,549      -268 ps      ``cu_uc``, ``cu_uopq``                              the count into the queue's ``next_ptr_q``
=========  ===========  ==================================================  ===========================================

Two chains remain. The new one runs from the micro-op cache's F2 allocation
through the queue's ready back into the cache and on into the units it
drives. The steer chain, through which a hit chooses the path and the slow
path's request follows in the same cycle, still reaches the instruction
cache's demand register at -702 ps after its second fix. The chain from
predecode through recovery into the FTQ restart does not appear among the
grouped endpoints. Whether any of it is among the 13,992 endpoints left out
was not checked.

Results of the bottom-up run
----------------------------

The latest bottom-up run of the default build maps the design after the
fixes of the first joined timing (see the timing review in
:doc:`design_review`). It mapped again, with ``SYNTH_MODE=part
scripts/synth.sh <part>``, every part whose RTL had changed since the first
run: ``cu_ftq``, ``cu_uc``, ``cu_uc_fill``, ``cu_itlb``, ``cu_predecode``,
``cu_pred``, ``cu_ras``, ``cu_tage``, ``cu_uopq`` and the top. The netlists
of ``cu_icache``, ``cu_decode``, ``cu_prefetch``, ``cu_recovery``, ``cu_csr``
and ``cu_early_arb`` were taken from the first run, because their RTL has
not changed since. The ``joined`` part then timed all of them together. The parts were started by hand, at most five at once on a shared machine, rather
than in one ``make synth-units``, and ``cu_ras`` was mapped in a separate
working copy of the same RTL.

Every unit is timed inside only, with an ideal clock and no wires, at both
corners. Slack is in ps and area in um², including the macros' LEF
footprint. The last column names the worst path inside the unit at WC.

================  =======  ======  ======  =======  ========  ========  =========  ===================================================
Unit              Cells    Flops   Macros  Area     Setup WC  Setup BC  Hold (BC)  Worst path inside the unit (WC)
================  =======  ======  ======  =======  ========  ========  =========  ===================================================
``cu_ftq``        252,985  28,549  0       29,853   +1,581    +2,179    +17        training register to the steer pointer
``cu_uopq``       354,213  13,151  0       37,885   +1,689    +2,226    +17        head pointer to the next pointer
``cu_icache``     216,991  29,067  16      53,251   +1,423    +2,100    +17        MSHR fill select to the demand data (first run)
``cu_uc_fill``    155,710  9,885   0       16,829   +168      +1,478    +23        collector record to the window queue
``cu_pred``       137,059  19,615  20      45,884   +569      +1,692    +15        update buffer tail to itself
``cu_tage``       201,120  19,866  40      31,534   +1,538    +2,158    +15        ring of recent records, tail to valid bits
``cu_decode``     55,061   3,596   0       6,488    +786      +1,803    +33        ring head to ``count_q`` (first run)
``cu_itlb``       59,888   5,067   0       7,621    +960      +1,886    +17        search valid to the registered answer
``cu_predecode``  43,378   1,532   0       4,891    +789      +1,800    +18        fill register to ``prev_end_q``
``cu_ras``        22,636   3,642   0       3,068    +1,119    +1,955    +27        allocation pointer to ``top_addr_o``
``cu_csr``        12,336   2,118   0       1,750    +2,011    +2,395    +19        event counter carry (first run)
``cu_prefetch``   10,915   1,197   0       1,477    +1,868    +2,324    +17        candidate line to the queue (first run)
``cu_recovery``   1,181    8       0       112      +1,972    +2,372    +42        continuity register to itself (first run)
``cu_early_arb``  200      0       0       20       none      none      none       no register inside (first run)
top (``cu_ifu``)  952      239     0       150                                     timed only in a join
``cu_uc``         462,561  48,743  64      157,198  +208      +1,531    +18        line valid bit to the read stage's slot base
================  =======  ======  ======  =======  ========  ========  =========  ===================================================

Rows marked "first run" are units whose RTL has not changed since that run,
and their netlists are the ones the join uses. No unit has a
negative setup or hold slack inside, and total negative slack is zero in
every one. The worst hold slack of every unit is at the BC corner.

The micro-op cache (``cu_uc``), with the hold copies and the per-bank
compare, took the longest to map, about 2 hours 35 minutes on one core of a
loaded machine.

Joined netlist
^^^^^^^^^^^^^^

==============================  ===================================
Figure (joined, default build)  Value
==============================  ===================================
cells                           1,987,171, of which 186,275 flops
                                and 140 macros
area                            398,011 um² (159,600 um² in macros)
worst setup slack, WC           -2,547 ps
total negative setup slack, WC  -61,685,031 ps
worst setup slack, BC           +673 ps
worst hold slack, WC and BC     +54 ps and +15 ps
==============================  ===================================

The loop through the micro-op cache's lookup is gone: no path of the worst
3,000 endpoints runs from the FTQ through the cache back into the FTQ and
the cache again. The worst endpoints at WC group as follows.

=========  ===========  ==========================================  =========================================
Endpoints  Worst slack  Units passed                                Path
=========  ===========  ==========================================  =========================================
396        -2,547 ps    port, ``cu_csr``                            ``csr_valid_i`` to ``csr_resp_o``, through
                                                                    one inverter of 3,481 ps (cause not found)
415        -1,577 ps    ``cu_ftq``, ``cu_uc``, ``cu_ftq``,          steer record, tag compare and hit, path
                        ``cu_predecode``, ``cu_icache``,            choice, the slow path's request and the
                        ``cu_uc_fill``                              cache's fill choice into the fill unit's
                                                                    window queue
512        -1,195 ps    as above, ending in ``cu_uc``               the same chain into the cache's kills of
                                                                    its valid bits
1,677      -1,102 ps    as above, ending in ``cu_icache``           the same chain into the cache's LRU state
=========  ===========  ==========================================  =========================================

The design therefore still misses 360 MHz at WC. What remains is the steer
decision feeding, in the same cycle, the slow path's request and the
instruction cache's fill arbitration and LRU update, and the CSR port path.
These were not changed yet.

Unit runs after the review fixes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The review that followed the second bottom-up run changed the register
unit's ready output, the instruction cache's fill choice, the slow path's
request stage, the FTQ's offers and prefetcher read port, the prefetcher, the
TAGE training and the PMP checker (see the timing review and the review of
the integrated design in :doc:`design_review`). The units below were mapped
again, each with ``SYNTH_MODE=part scripts/synth.sh <unit>`` and timed inside
as above. Slack is in ps, and area is the Liberty area of the synthesis
report in um² (without the LEF footprint of the macros).

================  =======  ======  ========  ========  =========  ===============================================
Unit              Cells    Area    Setup WC  Setup BC  Hold (BC)  Worst path inside the unit (WC)
================  =======  ======  ========  ========  =========  ===============================================
``cu_csr``        12,876   1,774   +2,018    +2,394    +19        event counter carry
``cu_predecode``  43,189   4,873   +781      +1,803    +20        fill register to ``prev_end_q``
``cu_icache``     216,877  52,782  +1,352    +2,083    +17        MSHR fill select to the demand data
================  =======  ======  ========  ========  =========  ===============================================

The other changed units (``cu_ftq``, ``cu_prefetch``, ``cu_tage``,
``cu_itlb`` with ``cu_pmp``, and the top) were not mapped again, and the
joined netlist was not timed after the fixes. Whether the reset net and the
fill choice are off the failing paths between units is therefore not shown
yet.

Bottom-up run of the P2 offer
-----------------------------

``make synth-units`` ran with ``CU_PORT_DELAYS=1`` on the RTL of the P2 offer
as it landed, before the keep-or-drop of a provisional block moved to
registers. With that setting every unit is also timed alone with its port
delays, so one run gives both the unit figures and the joined timing. It
took 106 minutes with ``SYNTH_JOBS=4`` on a machine shared with simulator
runs, and ``cu_uc`` took 93 minutes of it. Slack is in ps.

================  =======  ======  ========  ========  =======  =======  ===================================================
Unit              Cells    Flops   Setup WC  Setup BC  Hold WC  Hold BC  Worst group (WC)
================  =======  ======  ========  ========  =======  =======  ===================================================
``cu_uc``         654,579  77,525  -739.7    +199.9    +53.7    +14.9    ``p2_trans_i`` straight through to ``hit_full_o``
``cu_ftq``        245,504  28,945  +54.0     +576.5    +62.7    +18.0    ``final_i`` to ``pf_len_o``, straight through
``cu_uopq``       221,820  13,276  +627.9    +848.1    +59.0    +16.4    ``fast_i`` to ``cont_valid_o``, straight through
``cu_icache``     217,630  29,067  +129.1    +621.9    +60.4    +18.0    ``pf_line_i`` to ``kill_valid_o``, straight through
``cu_tage``       156,461  20,307  +712.8    +1,333.0  +55.6    +15.5    ``chk_i`` into ``held_alt_up_q``
``cu_uc_fill``    155,488  10,536  +131.3    +1,458.7  +68.1    +22.5    a collector record into the window queue's dead
                                                                         bits
``cu_pred``       142,225  20,558  +212.3    +652.0    +54.0    +14.2    ``tage_p3_taken_i`` to ``tage_p1_fire_o``,
                                                                         straight through
``cu_predecode``  61,834   2,019   +66.5     +580.1    +63.9    +19.5    ``final_i`` to ``ic_req_o``, straight through
``cu_itlb``       60,320   5,067   +153.9    +1,069.4  +59.3    +17.3    ``req_i`` into ``search_trans_q``
``cu_decode``     52,115   3,596   +891.5    +979.6    +87.6    +30.4    ``squash_i`` to ``wr_valid_o``, straight through
``cu_ras``        23,816   3,645   +808.2    +1,373.2  +63.8    +19.0    ``p3_valid_i`` into ``full_o``
``cu_csr``        12,876   2,071   +1,356.4  +1,643.5  +62.7    +18.7    ``event_inc_i`` into a counter
``cu_prefetch``   10,565   1,142   +567.8    +829.4    +71.1    +23.1    ``steer_ptr_i`` to ``ftq_idx_o``, straight through
``cu_recovery``   1,181    8       +380.4    +726.6    +97.4    +41.8    ``ftq_rd_entry_i`` to ``restart_o``, straight through
``cu_early_arb``  550      144     +1,452.0  +1,687.7  +65.9    +31.1    ``slow_q`` to ``early_o``
================  =======  ======  ========  ========  =======  =======  ===================================================

Every unit but ``cu_uc`` meets the clock alone with its port delays. ``cu_uc``
fails in two groups. The first is P2's translation straight through the tag
compare and the coverage into the head's hit outputs (4 endpoints). The FTQ
reads those outputs only for a head, whose key is a register, but the key is
a multiplexer of the registered key and P2's translation, so the timer sees
the path. The second is F2's check into ``early_o`` (63 endpoints,
-238.1 ps), which starts with a chain of five buffers on one F2 register bit.
F1's placement, which reads only registers, has +348.8 ps inside the unit.

The joined netlist:

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           2,017,649, of which 218,073 flops and 140
                                macros
area                            407,249 um² (159,600 um² in macros)
worst setup slack, WC           -801.9 (total -92,687.0)
worst setup slack, BC           +992.0
worst hold slack, WC and BC     +53.7 and +14.2
==============================  ==========================================

=========  ===========  ==========================================  ================================================
Endpoints  Worst slack  Units passed                                Path
=========  ===========  ==========================================  ================================================
108        -801.9       ``cu_itlb``, ``cu_pred``, ``cu_uc``,        the ITLB's answer through the cache's head
                        ``cu_ftq``, ``cu_uc``                       outputs (1,800 ps inside ``cu_uc``) and the
                                                                    FTQ's steer choice into the lookup's key
                                                                    registers
218        -418.1       ``cu_itlb``, ``cu_pred``, ``cu_uc``,        the same into the steer pointer
                        ``cu_ftq``
2,035      -240.4       ``cu_ras``, ``cu_pred``, ``cu_ftq``,        the return stack's hold through the P2 enqueue,
                        ``cu_uc``, ``cu_ftq``, ``cu_uc``            the lookup and the steer choice into the
                                                                    replacement touch
38         -209.1       ``cu_uc``, ``cu_predecode``,                F1's keep-or-drop into the instruction cache's
                        ``cu_icache``                               demand register
11         -85.4        ``cu_itlb``, ``cu_pred``, ``cu_uc``,        the ITLB's answer into the aligner's pending
                        ``cu_ftq``, ``cu_predecode``                index
588        -25.2        as the fourth row, then ``cu_uc_fill``      the same keep-or-drop into the fill collector
=========  ===========  ==========================================  ================================================

Against the run before the P2 offer ("Joined timing after the cut paths"),
the worst slack is about the same and the total negative slack fell from
-206,538.2 ps to -92,687.0 ps. The first two rows are the head outputs'
path of ``cu_uc`` above, which the P2 offer no longer needs. The fourth and
sixth rows are the keep-or-drop that formed the slow path's cancel in F1.
F2's block into the queue's allocation slot, the fill collector's path from
the early redirect and the P2 compare into F1's slot bases are gone.

Second bottom-up run of the P2 offer
------------------------------------

The run above was repeated on the RTL with the fixes of "Review of the P2
offer's RTL" in :doc:`design_review`: the keep-or-drop of a provisional block
from registers, the head's own compare in the lookup, and a copy of the F2
block's start and entry parcel for the F2 check. It is again
``CU_PORT_DELAYS=1 make synth-units``, but it ran in two parts. The parts
whose RTL was final at the time (all but the four below) were mapped first.
``cu_uc``, ``cu_uc_fill``, ``cu_csr``, ``cu_recovery``, ``cu_ras`` and
``cu_early_arb`` were mapped again on the RTL with the F2 check's copies
(``CU_PORT_DELAYS=1 SYNTH_MODE=part scripts/synth.sh <unit>``), because their
first run was stopped by mistake, and then the joined netlist was timed
(``SYNTH_MODE=part scripts/synth.sh joined``). The later RTL changes
``cu_predecode`` only by a port of its check instance that it ties to zero.
``cu_uc`` took 52 minutes. Slack is in ps.

================  =======  ======  ========  ========  =======  =======  ===================================================
Unit              Cells    Flops   Setup WC  Setup BC  Hold WC  Hold BC  Worst group (WC)
================  =======  ======  ========  ========  =======  =======  ===================================================
``cu_uc``         681,823  77,891  -291.9    +632.0    +58.5    +17.2    F2's check into ``early_o`` (63 endpoints)
``cu_uc_fill``    157,341  10,544  +18.2     +1,411.9  +68.1    +25.9    a collector record into the window queue's dead
                                                                         bits
``cu_predecode``  61,829   2,019   +39.9     +570.3    +63.9    +19.5    ``final_i`` to ``ic_req_o``, straight through
================  =======  ======  ========  ========  =======  =======  ===================================================

Every other unit has the figures of the table above, from the same RTL.
``cu_uc`` now fails in one group. P2's translation no longer reaches the hit
outputs (that group has +172.9 ps), and P2's compare into the lookup's
registers has +140.3 ps. F2's check into ``early_o`` got worse (-291.9 ps
against -238.1 ps), although the start bit that began the buffer chain now
drives only the check's copy. The worst path now starts at an upper bit of
the copy and runs through the incrementer of the start's upper bits, the pc
of each parcel, the target adders and compares and the redirect select. A
third attempt registered the incremented upper bits beside the block (see
"Third run of the micro-op cache").

The joined netlist:

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           2,046,741, of which 218,447 flops and 140
                                macros
area                            410,398 um² (159,600 um² in macros)
worst setup slack, WC           -138.6 (total -4,753.9)
worst setup slack, BC           +1,005.5
worst hold slack, WC and BC     +54.0 and +14.2
==============================  ==========================================

=========  ===========  ==========================================  ================================================
Endpoints  Worst slack  Units passed                                Path
=========  ===========  ==========================================  ================================================
2,415      -138.6       ``cu_ras``, ``cu_pred``, ``cu_ftq``,        the return stack's hold through P3's block
                        ``cu_uc``, ``cu_ftq``, ``cu_uc``            flag, the P2 offer, the lookup and the steer
                                                                    choice into the replacement touch (-240.4 in the
                                                                    first run)
581        +18.2        ``cu_uc_fill``                              inside the fill collector
3          +71.2        ``cu_ras``, ``cu_pred``, ``cu_ftq``,        the same hold into the demand register
                        ``cu_predecode``, ``cu_icache``
=========  ===========  ==========================================  ================================================

The ITLB's answer through the head outputs, the keep-or-drop into the
instruction cache and the fill collector, and the ITLB into the aligner are
gone. What fails is the P2 offer's valid itself. It is formed from registers
of ``cu_ras`` and ``cu_pred`` (the hold flag and P3's may-push flag) but
crosses the FTQ into the lookup and back into the FTQ before the micro-op
cache takes the dispatch, which leaves about 1,100 ps for the touch logic in
``cu_uc``. The hold reaches the P2 offer at 689 ps, the FTQ at 771 ps, the
lookup at 851 ps, the FTQ again at 1,082 ps and ``cu_uc`` at 1,395 ps.

Third run of the micro-op cache
-------------------------------

The F2 check now takes the start's upper bits plus one from a register
beside its copy of the start, so that the incrementer sits before the
register. ``cu_uc`` alone on that RTL (``CU_PORT_DELAYS=1 SYNTH_MODE=part
scripts/synth.sh cu_uc``, 57 minutes beside a ``.ci/run``) maps to 675,617
cells with 77,931 flops and 64 macros. It misses by 315.4 ps at WC (total
-14,431.2 ps) in the same group of 63 endpoints into ``early_o``, now from
a low bit of the start's copy, and meets at BC (+583.3 ps), with hold slack
of +58.6 ps and +17.3 ps. Its other groups are the head outputs (+61.0 ps),
P2's compare into the lookup's registers (+75.3 ps) and F1 (+334.7 ps).

Three attempts have now moved the start of the worst path without
shortening it. The check runs from F2's registers through every parcel's pc,
the target adders, the target compares and the redirect select, about
2,100 ps before the output delay, so it cannot meet 1,895 ps by moving a
few terms. The fix we would try next is structural and adds no cycle. The
early arbiter already loads the fast path's redirect data into a register
every cycle (``fast_q``) and its valid into another after the squash
filter. If ``cu_uc`` registered the redirect's data itself and passed the
pointer and valid as now, ``cu_early_arb`` could use the data straight from
its port in the next cycle. That changes the interface of both units and was
not built.

The joined netlist with this ``cu_uc`` was not timed. Its timing step was
killed once for lack of memory and stopped a second time to leave the
memory to a ``.ci/run``, so the joined figures are those of the second run,
whose ``cu_uc`` differs only by the registered incrementer.

Unit timing of the P2 offer
---------------------------

A block offered in its P2 cycle now goes to both paths from registered
terms, and the micro-op cache registers its compare for F1 (:doc:`ftq`,
:doc:`uop_cache`). Every unit that the change touched was mapped again on its
own with its port delays (``CU_PORT_DELAYS=1 SYNTH_MODE=part scripts/synth.sh
<unit>``), once each, on the integrated RTL before the last fixes to the
micro-op cache's read stages, with ``NUM_CORES`` of 1 or 2 on a machine shared
with other synthesis runs and simulator builds. ``cu_uopq`` ran on its banked
storage alone and ``cu_uc_fill`` on the fill unit that writes the line kinds,
before the two were merged with the rest. Slack is in ps.

================  =======  ======  ========  ========  =======  =======  ===================================================
Unit              Cells    Flops   Setup WC  Setup BC  Hold WC  Hold BC  Worst path (WC)
================  =======  ======  ========  ========  =======  =======  ===================================================
``cu_ftq``        245,504  28,945  +54.0     +576.5    +62.7    +18.0    ``final_i`` to ``pf_len_o``, straight through
``cu_pred``       142,225  20,558  +212.3    +652.0    +54.0    +14.2    ``tage_p3_taken_i`` to ``tage_p1_fire_o``,
                                                                         straight through
``cu_predecode``  61,834   2,019   +66.5     +580.1    +63.9    +19.5    ``final_i`` to ``ic_req_o``, straight through
``cu_uopq``       213,267  13,276  +745.8    +908.7    +60.8    +17.4    ``fast_i`` to ``cont_o``, straight through
``cu_uopq``       221,820  13,276  +627.9    +848.1    +59.0    +16.4    ``fast_i`` into ``cont_valid_o``, straight through
                                                                         (with the bank modules)
``cu_uopq_bank``  20,022   1,568   +850.4    +961.6    +89.0    +32.4    ``read_row_i`` to ``read_entry_o``, straight through
``cu_uc_fill``    155,488  10,536  +131.3    +1,458.7  +68.1    +22.5    a collector record into the window queue's dead
                                                                         bits
================  =======  ======  ========  ========  =======  =======  ===================================================

``cu_uc`` has no figure for this change. Its run was started on the
integrated RTL and was lost after about 80 minutes in technology mapping,
when the shell that had started it was restarted, and there was no time to
run it again. Its previous figure (-865.8 ps at WC, "Second round of unit
timing") is of the structure before the P2 offer. The micro-op queue still
maps to more cells than one layout run holds, so it was split into eight
``cu_uopq_bank`` modules, each of which fits (:doc:`slow_path`, "Queue
storage"). The bank figures are from the bank alone, and the whole unit's
from a flattened run of ``cu_uopq`` with its banks.

The joined timing (``make synth-units``) was not run on this RTL, because a
run of the whole design takes about 93 minutes on a free machine and did not
fit after the unit runs. The last joined figures are those of "Joined timing
after the cut paths" above, on the RTL before the P2 offer.

Unit timing of the entry-parcel gate
------------------------------------

Predecode and the fast path's F2 stage now raise an early redirect only while
the micro-op queue's ``next_ptr_o`` names their block (:doc:`slow_path`,
"Instruction starts"). The new path in ``cu_predecode`` and ``cu_uc_read``
is an input, a compare of two FTQ pointers and one more input of the AND
that forms ``early_valid_o``, and ``next_ptr_o`` comes straight from a
register of ``cu_uopq``. ``cu_predecode`` was mapped again on its own with
its port delays (``CU_PORT_DELAYS=1 SYNTH_MODE=part NUM_CORES=1
scripts/synth.sh cu_predecode``) on a machine shared with simulator builds.

================  =======  ======  ========  ========  =======  =======  =================================================
Unit              Cells    Flops   Setup WC  Setup BC  Hold WC  Hold BC  Worst path (WC)
================  =======  ======  ========  ========  =======  =======  =================================================
``cu_predecode``  61,946   2,019   +110.0    +599.4    +63.9    +19.4    ``final_i`` to ``ic_req_o``, straight through
================  =======  ======  ========  ========  =======  =======  =================================================

``cu_uc`` was started in the same way on the same RTL and was stopped in
technology mapping after about 65 minutes, to leave the machine to the test
runs, so it has no figure for this change. ``cu_uopq`` was not mapped again. The narrower second tag fold of
TAGE (:doc:`history`) takes six bits out of every checkpoint, in
``cu_tage``, ``cu_pred``, ``cu_ftq`` and ``cu_recovery``, and adds no logic,
and these units were not mapped again either. The joined timing was not run.

Earlier runs
------------

The flattened run (``make synth``) passes parsing, elaboration, coarse
synthesis and the memory check, but its final abc mapping of about 525,000
generic gates had not finished after 60 minutes with the default script and
38 minutes with ``ABC_AREA=1``, and both were stopped. The hierarchical
variant of the flattened run maps one module at a time in one Yosys process::

   scripts/synth.sh SYNTH_HIERARCHICAL=1

On the design before the micro-op cache, the tagged TAGE tables, the
indirect table, the prefetcher and PMP were added, and before the redirect
paths were registered, it completed in about an hour on three cores.

==========================================  =====================================
Figure (hierarchical run, previous design)  Value
==========================================  =====================================
cells                                       1,084,162, of which 119,142 flops
                                            and the 36 macros
area                                        181,704 um² (46,982 um² in macros)
worst setup slack, ideal clock, no wires    -1,097 ps (WC and BC corners)
total negative setup slack                  -6,890,504 ps
worst hold slack                            15 ps
==========================================  =====================================

Its 3,000 worst endpoints grouped as follows.

======================  =========  ===========  ====================================
Endpoints in            Endpoints  Worst slack  Path
======================  =========  ===========  ====================================
return stack            453        -1,097 ps    predecode early redirect, recovery's
                                                FTQ read and restart record, then the
                                                return stack's restart pop
decoders                7          -833 ps      instruction buffer through the
                                                decoders and the squash
global history          523        -263 ps      restart record into the history fold
                                                update
tag arrays (both)       2,017      -183 ps      tag write and compare
======================  =========  ===========  ====================================

The first path ran from the S2 register through the early redirect, the
arbitration and the FTQ read into the restart of the return stack in one
cycle. Since then the back-end ports, the predecode early redirect and the
continuity redirect reach recovery from registers, and recovery forms the
return offset and the history pattern from the registered redirect, so that
path starts from flops. The decode path has also been restructured (see Unit
runs below).

Hierarchical runs of the integrated design did not finish:

* The first stopped at the memory check, because with the TAGE and indirect
  metadata the FTQ's entry array had grown to 37,952 bits. The metadata has
  moved to an array of its own since.
* The second stopped in elaboration at slang's loop limit, which the
  configuration now raises.
* The third passed elaboration and the memory check and was stopped in
  coarse synthesis.
* The fourth ran for 73 minutes, into the per-module mapping, and was
  killed by the kernel when the machine ran out of memory under other
  builds.
* The fifth had mapped 18 modules after two and a half hours on three cores
  of a loaded machine, and the sixth 21 modules after three hours and
  20 minutes. Neither finished. A seventh, started beside the bottom-up run,
  was stopped after an hour to give its cores to the bottom-up run.

First bottom-up run
^^^^^^^^^^^^^^^^^^^

The first bottom-up run mapped the top and all 15 units of the tree before
the training change of ``cu_tage`` and ``cu_pred_update`` and timed the
joined netlist: 1,980,047 cells, of which 184,331 flops and 140 macros, and
395,484 um² (159,600 um² in macros). The worst setup slack was -2,991 ps at
WC (total -165,278,253 ps) and -26 ps at BC, and the worst hold slack +52 ps
(WC) and +13 ps (BC). No unit failed inside. The 3,000 worst endpoints all
lay on one loop between units in one cycle: from the FTQ's steer pointer
through the steer record into the micro-op cache's tag compare and coverage,
back into the FTQ's path choice and steer handshake, on into the lookup
address and the cache's tag registers (2,423 endpoints, -2,956 ps) and into
the fill unit's collector (577 endpoints, -2,991 ps). About 1.8 ns of that
path was a chain of 36 buffers that abc built on the window-parity bit of
the steer record, which drove about 1,250 multiplexer selects in the
compare. A partial join without the micro-op cache also failed on the
provisional dispatch from ``satp_o`` through the ITLB, the FTQ and the
instruction cache into the fill unit (-361 ps), on predecode's fill record
into the decoders' buffer (-241 ps) and on the update buffer into the return
stack's commit address (-147 ps). It also showed a path from the input
``csr_valid_i`` to ``csr_resp_o`` at -2,469 ps through an inverter of 3,416
ps, a cell that took 263 ps in the unit run. Its cause was not found. The
delay points to a much heavier load on the inverter's output in the joined
netlist than in the unit run, but this was not checked. The path was not
among the worst 3,000 of the full join. The timing review in :doc:`design_review` gives the
fixes, and the results above are the run after them.

A run of ``remove_buffers`` and ``repair_design`` on the joined netlist of
the first run, as the floorplan step of the flow would do, was stopped after
50 minutes without a result, so every figure here keeps the buffers that abc
inserted.

Unit runs
---------

Before the bottom-up run, single units were synthesized with the flow and
settings of ``make synth`` and timed in the same way, but with port delays
that model the unit's neighbours. The clock, uncertainty, driver and load
were those of ``syn/constraint.sdc``. A port fed by a register of another
unit arrived at 250 ps and an output had 833 ps, except for the ports listed
in the table. These configurations are not kept in the repository. A netlist
was timed again with other port delays without a new synthesis, because abc
mapped without a delay target and never saw the port delays.

Note that abc buffers a net of high fanout as a chain of buffers of about ten
loads each, about 50 ps per buffer, so a select that drives a few hundred
loads costs about 1 ns before placement. The decoders' ring read was slow for
that reason.

==================  ==============================  ==========  ==========  ===============================
Unit                Port delays (ps)                Before      After       Worst path
==================  ==============================  ==========  ==========  ===============================
``cu_decode``       all at 250 and 833              +119        +643        ring count to the write ports
``cu_decode``       ``squash_i`` 1,100,             -163        -178        squash through the count of
                    ``insn_i`` and                                          surviving ring entries into
                    ``insn_valid_i`` 1,300 (after                           ``count_q`` and ``ready_q``
                    the change, lane 0's FTQ
                    pointer at 150)
``cu_decode``       as above, ``squash_i`` 600      +68         +322        the same path as above
``cu_decode``       as above, predecode at 1,500    (not run)   +322        the same squash path
``cu_ind``          ``rd_fire_i`` 1,200,            +1,057      unchanged   training check: set read of the
                    ``rd_set_i`` and                                        valid bits and counters, victim
                    ``cmp_tag_i`` 400, ``chk_i``                            choice, ``chk_write_o``
                    500, hit outputs 400,
                    ``chk_*_o`` 500
``cu_tage_table``   ``rd_fire_i`` 1,200,            +948        unchanged   ``wr_idx_i`` through the
                    ``rd_idx_i`` 400, training                              1,024-entry decode into the
                    1,000, P2 outputs 600                                   useful counters
``cu_prefetch``     FTQ read data 1,200, read       -18         unchanged   steer pointer compare and read
                    index due by 700 (output                                pointer select into
                    2,028), ``squash_i`` 1,100,                             ``ftq_idx_o`` (at least +514
                    probe handshake 600                                     from the FTQ data and squash)
==================  ==============================  ==========  ==========  ===============================

The figures are slack in ps at the WC corner. For the decoders, the Before
column is the netlist of the old decode RTL, timed again with each set of
port delays, and the After column is the restructured RTL. The ``squash_i``
time of 1,100 ps and the predecode time of 1,300 ps were measured in the
hierarchical run of the previous design, when recovery still arbitrated the
unregistered redirect ports. The indirect table and the TAGE table passed
with margin and were not changed. The prefetcher missed only the assumed
budget of its FTQ read loop, by 18 ps, and was not changed.

The ITLB and its PMP checks were run with the inputs at 250 ps (0 ps for
``cu_pmp`` alone) and the outputs due at the clock edge, at the WC corner.

==================  ============================  ===========================
Unit                Result                        Size
==================  ============================  ===========================
``cu_pmp``          line to ``deny_o`` 755 ps     4,820 cells, 520 um²
``cu_itlb`` with    ``ppn0`` at 1,171 ps,         48,013 cells, 6,517 um²
both ``cu_pmp``     ``pmp_deny0`` at 1,650 ps,
                    ``pmp_deny1`` at 1,662 ps,
                    worst slack +1,065 ps
==================  ============================  ===========================

The longest ITLB path starts at the ASID of ``satp_i``, goes through the
entry compare, the PPN mux and the PMP check of the next line and ends at
``resp_o`` or at the held answer. The PMP check adds about 500 ps to the PPN.
Note that at a provisional dispatch the answer runs on in the same cycle
through the P2 mux of the predictor, the FTQ's steer bypass and the aligner's
request into the cache's bank enables and tag compare, which leaves
1,066 ps for those units and the cache together.

The fill unit's writer (``cu_uc_fill_write``) was also timed alone with
Yosys and OpenSTA at the WC corner, without wires. Its placement logic
missed 2,778 ps by 11,461 ps in one cycle, by 334 ps after a first split
into stages and met it with +903 ps after a second.

Not run
-------

Floorplan, placement, clock tree and routing were not run, so every figure
above is for an ideal clock and no wires. The bottom-up run of the reduced
build and the simulations of its netlist are described in :doc:`netlist`.
