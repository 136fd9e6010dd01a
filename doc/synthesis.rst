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

The flattened run has not finished on this design (see Run record), because
abc did not end on the roughly 525,000 generic gates of the whole unit. The bottom-up run splits the same work into pieces that abc can map.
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
159,600 um²). The micro-op cache tags (16 arrays of 32 x 126 bits, 4,032 bits
each) stay under the limit and are flops. The micro-op cache data uses only
half the words of its macros, because four 64 x 256 macros with their halos
cover less area than seven 256 x 128 macros. The tiling was read from the
unit netlists of ``cu_icache``, ``cu_pred``, ``cu_tage`` and ``cu_uc`` of the
run under Results.

Yosys also infers arrays over 4,096 bits outside the wrapper: the FTQ
entries (64 rows of 555 bits as Yosys counts them, 35,520 bits), the MSHR
line buffers and the even and odd arrays of both tag copies (9,216 bits
each). They are flops by design because they are read and written in the
same cycle, so the configuration raises ``SYNTH_MEMORY_MAX_BITS`` to 36,864.
With the default of 4,096 the flow stops at the memory check. The FTQ keeps
its prediction metadata in an array of its own, so that neither of its
arrays passes the limit.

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
Yosys logs "Setting clock period to 2778" in ``1_2_yosys.log``.
``syn/layout.sdc`` sources the constraint file but repeats the line, because
the flow reads only the text of the file it is given.

Note that the period still does not reach abc's commands. Yosys puts its
``-D`` value only into its own built-in abc scripts (in place of ``{D}``),
and the flow hands abc a script file of its own (``abc_speed.script``), whose
buffering and sizing commands (``buffer -c``, ``upsize -c``, ``dnsize -c``)
carry no delay target. abc therefore maps every unit without a delay target
and without its port delays, and OpenSTA reads the clock and the delays from
the constraint file, so the slack figures hold for the netlists that abc
built. Two habits of the mapping show in the results. abc buffers a net of
high fanout as a chain of buffers of about ten loads each, about 50 ps per
buffer, so a select that drives a few hundred loads costs about 1 ns before
placement. Yosys merges flops of the same type with the same inputs, so
registers that the RTL replicates to share a load reach the netlist as one
flop unless something keeps them apart (:doc:`design_review`, "Review of the
P2 offer's RTL").

Results
-------

The figures below are of the current RTL. They come from one
``CU_PORT_DELAYS=1 make synth-units`` with ``SYNTH_JOBS=4``, on the RTL
before the return stack's own hold flop and the registered stale flag of the
micro-op cache's touch (:doc:`design_review`, "Joined timing after the
entry-parcel gate"). Those two changes touch only ``cu_ras`` and ``cu_uc``, so
these two were then mapped again alone (``CU_PORT_DELAYS=1 SYNTH_MODE=part
scripts/synth.sh <unit>``) and the joined netlist was timed again
(``SYNTH_MODE=part scripts/synth.sh joined``). Every other netlist is of RTL
that has not changed since. With ``CU_PORT_DELAYS=1`` every unit is timed
alone with its port delays, so a path from an input to a register, or from a
register to an output, has about 1,895 ps inside the unit and a path straight
through it about 1,062 ps. The micro-op queue is mapped with its eight banks
flattened inside it, and one bank was also mapped and timed alone
(``CU_PORT_DELAYS=1 SYNTH_MODE=part scripts/synth.sh cu_uopq_bank``). The
whole run took 56 minutes on a machine with no other large job, and the map
of ``cu_uc`` took 49 minutes of it (65 minutes in the second map, beside a
layout and the test runs). Slack is in ps.

Units alone
~~~~~~~~~~~

================  =======  ======  ========  ========  =======  =======  ===================================================
Unit              Cells    Flops   Setup WC  Setup BC  Hold WC  Hold BC  Worst path (WC)
================  =======  ======  ========  ========  =======  =======  ===================================================
``cu_uc``         680,284  77,931  -225.6    +574.5    +53.7    +14.9    F2's check into ``early_o`` (63 endpoints, total
                                                                         -9,171.3)
``cu_ftq``        244,712  28,657  +148.2    +621.2    +62.4    +17.9    ``final_i`` to ``steer_next_o``, straight through
``cu_icache``     217,630  29,067  +129.1    +621.9    +60.4    +18.0    ``pf_line_i`` to ``kill_valid_o``, straight through
``cu_uopq``       212,675  13,276  +676.0    +873.3    +60.7    +17.5    ``fast_i`` to ``fast_ready_o``, straight through
``cu_uopq_bank``  20,022   1,568   +850.4    +961.6    +89.0    +32.4    ``read_row_i`` to ``read_entry_o``, straight through
``cu_uc_fill``    157,341  10,544  +18.2     +1,411.9  +68.1    +25.9    a collector record into the window queue's dead
                                                                         bits
``cu_tage``       156,509  20,301  +772.1    +1,361.1  +55.6    +15.5    ``chk_i`` into the registered training answer
``cu_pred``       142,797  20,480  +219.2    +657.2    +54.0    +14.2    ``tage_p3_taken_i`` to ``tage_p1_valid_o``,
                                                                         straight through
``cu_predecode``  61,946   2,019   +110.0    +599.4    +63.9    +19.4    ``final_i`` to ``ic_req_o``, straight through
``cu_itlb``       60,320   5,067   +153.9    +1,069.4  +59.3    +17.3    ``req_i`` into ``search_trans_q``
``cu_decode``     52,115   3,596   +891.5    +979.6    +87.6    +30.4    ``squash_i`` to ``wr_valid_o``, straight through
``cu_ras``        23,135   3,646   +740.7    +1,341.9  +65.4    +20.1    ``p3_valid_i`` into ``full_o``
``cu_csr``        12,876   2,071   +1,356.4  +1,643.5  +62.7    +18.7    ``event_inc_i`` into an event counter
``cu_prefetch``   10,565   1,142   +567.8    +829.4    +71.1    +23.1    ``steer_ptr_i`` to ``ftq_idx_o``, straight through
``cu_recovery``   1,175    8       +380.4    +726.6    +97.4    +41.8    ``ftq_rd_entry_i`` to ``restart_o``, straight
                                                                         through
``cu_early_arb``  550      144     +1,452.0  +1,687.7  +65.9    +31.1    ``slow_q`` to ``early_o``
================  =======  ======  ========  ========  =======  =======  ===================================================

Every unit meets the clock alone with its port delays except ``cu_uc``. Its
one failing group is the fast path's prediction check in F2 on its way to
the early redirect's data (``early_o``). The check runs from F2's registers
through the pc of every parcel, the target adders, the target compares and
the redirect select, about 2,100 ps of logic where the output delay leaves
1,895 ps. Three changes to the check's inputs moved the start of the path
without shortening it (see Run record), and -225.6 ps is its best figure, so
it is listed as a miss. The fix we would try next is structural and adds no
cycle. ``cu_early_arb`` already loads the fast path's redirect data into a
register every cycle (``fast_q``), so ``cu_uc`` could register the data
itself and the arbiter could use it straight from its port. That changes the
interface of both units and was not built. In the joined netlist the path
has the whole cycle into ``fast_q`` and is not among the 3,000 worst
endpoints below. The compare of the queue's ``next_ptr_o`` enters only the
AND that forms ``early_valid_o``.

Joined netlist
~~~~~~~~~~~~~~

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           2,035,315, of which 218,116 flops and 140
                                macros
area                            409,719 um² (159,600 um² in macros)
worst setup slack, WC           +18.2
worst setup slack, BC           +1,012.9
worst hold slack, WC and BC     +53.7 and +14.2
==============================  ==========================================

The joined netlist meets the clock at both corners, for an ideal clock and
without wires. Its 3,000 worst endpoints at WC group by the units that their
paths pass through as follows.

=========  ===========  ==========================================  ================================================
Endpoints  Worst slack  Units passed                                Path
=========  ===========  ==========================================  ================================================
590        +18.2        ``cu_uc_fill``                              a collector record into the window queue's dead
                                                                    bits
39         +27.8        ``cu_early_arb``, ``cu_recovery``,          the registered slow-path redirect through
                        ``cu_predecode``, ``cu_icache``             recovery and the slow path's squash into the
                                                                    instruction cache's demand register
140        +35.2        input port, ``cu_icache``, ``cu_uc``        the invalidation through the cache's kill into
                                                                    F1's registered compare
39         +218.2       ``cu_uc``, ``cu_ftq``, ``cu_uc``            the lookup's row match through the steer choice
                                                                    into the lookup's key
15         +233.6       input port, ``cu_icache``, ``cu_uc_fill``   the invalidation into the fill collector
1,819      +308.1       ``cu_itlb``, ``cu_pred``, ``cu_ftq``,       the ITLB's answer through the P2 offer and the
                        ``cu_uc``, ``cu_ftq``, ``cu_uc``            steer choice into the tag registers
351        +345.3       ``cu_uc``                                   F1's hit lines into F2's parcels
7          +381.7       ``cu_early_arb`` to ``cu_csr`` through      the registered slow-path redirect into an event
                        the slow path and the prefetcher            counter
=========  ===========  ==========================================  ================================================

The P2 offer's valid starts at the return stack's ``hold_o``, which leaves
a flop of its own rather than the restart valid bit behind its chain of nine
buffers. The stale flag of a P2 block, which an invalidation at the top's
port reaches through the instruction cache's kill, ends in a register of its
own beside the replacement touch. Both paths failed the joined timing
without these registers (:doc:`design_review`, "Joined timing after the
entry-parcel gate").

Not run
-------

Floorplan, placement, clock tree and routing were not run on the joined
netlist, so every figure in Results is for an ideal clock and no wires, with
the buffers that abc inserted. The flattened run (``make synth``) and the
reduced build were not synthesized on the current RTL. The netlist checks of
:doc:`netlist` ran on netlists of earlier RTL, not on the netlists above.

Run record
----------

The runs before the one in Results are listed here, oldest first. Every
figure is for an ideal clock and no wires. A result is the worst setup slack
at WC in ps, of the joined netlist where one was timed and otherwise of the
units that missed.

========================  ====================  ==================================  ==================================
Run                       RTL                   Command                             Result
========================  ====================  ==================================  ==================================
flattened                 before the micro-op   ``make synth``, also with           stopped in abc mapping
                          cache                 ``ABC_AREA=1``
hierarchical, previous    before the micro-op   ``scripts/synth.sh                  -1,097, early redirect into the
                          cache                 SYNTH_HIERARCHICAL=1``              return stack's restart
hierarchical, integrated  integrated design     as above                            seven starts, none finished
units, modelled ports     integrated design     ``make synth`` settings, own port   ``cu_decode`` -178 with
                                                delays per unit                     ``squash_i`` at 1,100,
                                                                                    ``cu_prefetch`` -18
fill writer alone         unsplit and two       Yosys and OpenSTA                   -11,461, then -334, then +903
                          splits
partial join              before the TAGE       ``joined`` part,                    -2,469, ``csr_valid_i`` to
                          training change       ``FLOW_VARIANT=partial``            ``csr_resp_o``
first bottom-up           as above              ``SYNTH_MODE=part scripts/synth.sh  -2,991, FTQ steer loop through the
                                                <part>``                            cache's compare
buffer repair             first bottom-up       ``remove_buffers``,                 stopped
                          netlist               ``repair_design``
second bottom-up          after the first       ``SYNTH_MODE=part scripts/synth.sh  -2,547, ``csr_valid_i`` to
                          join's fixes          <part>``, then ``joined``           ``csr_resp_o``
review fixes, units       after the review      ``SYNTH_MODE=part scripts/synth.sh  three units met, joined not timed
                                                <unit>``
third bottom-up           before the queue's    as above, ``joined`` with           -1,140, the cache's F2 count
                          ready change          ``NUM_CORES=2``                     through the queue's ready
queue ready steps         three versions of     ``cu_uopq`` alone, then ``joined``  alone -108, -146 and -3, joined
                          the ready                                                 -912
after the queue's ready   before the steer      ``SYNTH_MODE=part``, three units    -912, steer chain into the FTQ's
                          restructuring         and ``joined``                      steer pointer
port delays, before       as above              ``CU_PORT_DELAYS=1 SYNTH_MODE=part  ``cu_pred`` -291.1, ``cu_tage``
                                                scripts/synth.sh <unit>``           -320.7 (training check)
port delays, after        steer restructured,   as above                            ``cu_tage`` -363.7 (training
                          predictor paths cut                                       check), ``cu_uc`` unfinished
joined, new steer stage   c636e08               ``SYNTH_JOBS=3 make synth-units``   -794.5, ITLB answer of a P2 offer
                                                                                    through the cache's compare
second round of units     each cut before the   ``CU_PORT_DELAYS=1 SYNTH_MODE=part  every unit met
                          merge                 scripts/synth.sh <unit>``
P2 compare, second try    P1 terms registered,  as above, for ``cu_uc``             -760.0, F2's prediction check into
                          not merged                                                ``alloc_o``
joined after the cuts     second round, merged  ``SYNTH_JOBS=3 make synth-units``   -780.5, the same ITLB answer path
``cu_uc`` after the cuts  second round, merged  ``CU_PORT_DELAYS=1 SYNTH_MODE=part  -865.8, ``p2_trans_i`` to
                                                scripts/synth.sh cu_uc``            ``hit_full_o``
P2 offer, units           P2 offer, before the  as above, for each unit             changed units met, ``cu_uc`` lost,
                          read-stage fixes                                          joined not run
P2 offer, bottom-up       P2 offer as it        ``CU_PORT_DELAYS=1 make             ``cu_uc`` -739.7, joined -801.9,
                          landed                synth-units``                       ITLB answer into the lookup key
P2 offer, second run      P2 offer's review     as above, six units and ``joined``  ``cu_uc`` -291.9, joined -138.6,
                          fixes                 again by part                       return stack's hold into the
                                                                                    replacement touch
``cu_uc``, third run      F2 incrementer        ``CU_PORT_DELAYS=1 SYNTH_MODE=part  -315.4, F2 check into ``early_o``,
                          registered            scripts/synth.sh cu_uc``            joined not timed
entry-parcel gate         entry-parcel gate     as above, for ``cu_predecode``      ``cu_predecode`` +110.0, ``cu_uc``
                                                                                    stopped, joined not run
gate and tag fold         before the hold flop  ``CU_PORT_DELAYS=1 make             ``cu_uc`` -247.2, joined -332.2,
                          and the touch's       synth-units``                       return stack's hold into the
                          stale flag                                                replacement touch
hold flop                 before the touch's    ``cu_ras`` and ``joined`` again by  joined -58.1, invalidation port
                          stale flag            part                                through the cache's kill into the
                                                                                    replacement touch
========================  ====================  ==================================  ==================================
