Synthesis
=========

We synthesize ``cu_ifu`` with the OpenROAD flow scripts (ORFS) on the ASAP7
platform, using one design configuration (``syn/config.mk``) and one
constraint file (``syn/constraint.sdc``) for the whole unit. ``make synth``
runs ``scripts/synth.sh``, which calls the ORFS ``synth`` step and then
``syn/timing.tcl`` in OpenROAD on the synthesized database. Every output goes
to ``build/syn``, and ``$FLOW_HOME`` must point at the ORFS ``flow`` folder.

The sources are read from ``rtl/cu_ifu.f`` with the slang front end, the
parameters from ``rtl/builds/default.f`` (another build is picked with
``CU_BUILD``), and two defines are set. ``CU_SYNTHESIS`` removes the
concurrent assertions and ``CU_ASAP7_MACROS`` makes the RAM wrapper use the
PDK's macros. The script sets ``TMPDIR=/tmp`` and a usable ``TERM`` because
Yosys's abc otherwise hangs, and ``NUM_CORES`` from ``nproc``.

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

================  =========  ============  ===================  ====  ======
Array             Instances  Words x bits  Macro                Rows  Macros
================  =========  ============  ===================  ====  ======
icache data       16         64 x 256      ``fakeram7_64x256``  1     16
BTB ways          4          1,024 x 104   ``fakeram_256x128``  4     16
bimodal counters  1          2,048 x 4     ``fakeram_512x8``    4     4
================  =========  ============  ===================  ====  ======

Each tiling is one macro wide. The 36 macros have a Liberty area of
46,982 um² in total.

Yosys also infers seven arrays over 4,096 bits outside the wrapper (the FTQ
entries at 35,648 bits, the micro-op queue, the MSHR line buffers and the
even and odd arrays of both tag copies). They are flops by design because
they are read and written in the same cycle, so the configuration raises
``SYNTH_MEMORY_MAX_BITS`` to 36,864. With the default of 4,096 the flow
stops at the memory check.

For netlist simulation, ``syn/models`` contains a model of each macro,
written from its pin list, on top of one shared behavioural array
(``cu_fakeram_model``). Like the wrapper's own model, its output holds the
last read and is unknown after a write. A random testbench that
compared the tiled wrapper against a reference array for the three shapes
above, a 1,000-word BTB variant and a flop-sized array found no mismatch.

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

Results
-------

The flattened run (``make synth``) passes parsing, elaboration, coarse
synthesis and the memory check, but its final abc mapping of about 525,000
generic gates had not finished after 60 minutes with the default script and
38 minutes with ``ABC_AREA=1``, and both were stopped. The hierarchical run,
which maps one module at a time, completed in about an hour on three cores::

   scripts/synth.sh SYNTH_HIERARCHICAL=1

==========================================  =====================================
Figure (hierarchical run, default build)    Value
==========================================  =====================================
cells                                       1,084,162, of which 119,142 flops
                                            and the 36 macros
area                                        181,704 um² (46,982 um² in macros)
worst setup slack, ideal clock, no wires    -1,097 ps (WC and BC corners)
total negative setup slack                  -6,890,504 ps
worst hold slack                            15 ps
==========================================  =====================================

The design does not meet 360 MHz yet. A report of the 3,000 worst endpoints
(``report_checks -group_path_count 3000 -endpoint_path_count 1``) groups as
follows.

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

The endpoints beyond the worst 3,000 were not listed. The first path is the
one the slow-path and return-stack designs named as their tightest: it runs
from the S2 register through the early redirect, the arbitration and the
FTQ read into the restart of the return stack in one cycle. The usual fix is
to register the early redirect and restart a cycle later, which costs one
cycle on every early redirect but not on back-end redirects. These paths must
be fixed in the RTL before a release.

The figures above are for the design before the micro-op cache, the tagged
TAGE tables, the indirect table, the prefetcher and PMP were added, and before
the redirect paths were registered.

Current design
--------------

The back-end ports, the predecode early redirect and the continuity redirect
now reach recovery from registers, and recovery forms the return offset and
the history pattern from the registered redirect, so the first path above
starts from flops. The decode path was not restructured.

No synthesis of the current design has finished. A hierarchical run of the
design before the new units was started and stopped when the machine's other
builds needed its cores. Three hierarchical runs of the integrated design
(with the micro-op cache, fill unit, TAGE tables, indirect table, prefetcher
and PMP) were started:

* The first stopped at the memory check: with the TAGE and indirect metadata
  the FTQ's entry array had grown to 37,952 bits. The FTQ now keeps its
  prediction metadata in an array of its own, and the limit stays at 36,864.
* The second stopped in elaboration, because the fill unit's placement checks
  unroll past slang's default limit of 4,000 loop iterations. The
  configuration now sets ``--unroll-limit=65536`` (``SYNTH_SLANG_ARGS``), and
  ``make elab`` does the same.
* The third passed elaboration and the memory check and was stopped in
  coarse synthesis before the end of the working session.

The decoders were synthesized alone (inputs at 250 ps, outputs at 833 ps),
which gave a worst setup slack of +119 ps, and -163 ps when the squash and
the predecode outputs were given their arrival times in the full design
(1,100 ps and 1,300 ps). Recovery and predecode alone did not finish. The
new arrays (micro-op cache tags and data, TAGE tables, indirect table) go
through ``cu_ram_1p``, and their macro tiling was not checked in a run.

Unit runs
---------

A unit run synthesizes one module with ORFS on ASAP7, using the settings of
``syn/config.mk`` and a constraint file like ``syn/constraint.sdc`` with the
input and output delays of the row, and reports timing with OpenROAD at the
WC corner (ideal clock, no wires). Its configuration lives in the build
folder, not in the repository.

==================  =========================  ============================  ===========================
Module              Delays                     Result                        Size
==================  =========================  ============================  ===========================
``cu_pmp``          inputs at 0 ps, output     line to ``deny_o`` 755 ps     4,820 cells, 520 um²
                    due at the clock edge
``cu_itlb`` with    inputs at 250 ps, outputs  ``ppn0`` at 1,171 ps,         48,013 cells, 6,517 um²
both ``cu_pmp``     due at the clock edge      ``pmp_deny0`` at 1,650 ps,
                                               ``pmp_deny1`` at 1,662 ps,
                                               worst slack +1,065 ps
==================  =========================  ============================  ===========================

The longest ITLB path starts at the ASID of ``satp_i``, goes through the
entry compare, the PPN mux and the PMP check of the next line and ends at
``resp_o`` or at the held answer. The PMP check adds about 500 ps to the PPN.
Note that at a provisional dispatch the answer runs on in the same cycle
through the P2 mux of the predictor, the FTQ's steer bypass and the aligner's
request into the cache's bank enables and tag compare, which leaves
1,066 ps for those units and the cache together.

Not run
-------

Floorplan, placement, clock tree and routing were not run. The netlist has
not been simulated with the macro models, and only the default build was
synthesized.
