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
starts from flops. The decode path has been restructured since (see Unit runs
below).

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
* The fourth ran for 73 minutes, into the per-module mapping, and was
  killed by the kernel when the machine ran out of memory under other
  builds.
* A fifth run, on the design before the decode restructure, the fill
  writer's split and the stale-fill kill, had mapped 18 modules after two
  and a half hours on three cores of a loaded machine and had not finished.

The fill unit's writer (``cu_uc_fill_write``) was also timed alone with
Yosys and OpenSTA at the slow corner, without wires. Its placement logic
missed 2,778 ps by 11,461 ps in one cycle, by 334 ps after a first split
into stages and met it with +903 ps after a second. The whole fill unit was
not synthesized.

Recovery and predecode alone did not finish. The new arrays (micro-op cache tags and data, TAGE tables, indirect table) go
through ``cu_ram_1p``, and their macro tiling was not checked in a run.

Unit runs
---------

A unit is synthesized alone with the flow and settings of ``make synth`` and
the unit as ``DESIGN_NAME``, and timed in the same way (ideal clock, no
wires). The clock, uncertainty, driver and load are those of
``syn/constraint.sdc``. The port delays model the unit's neighbours: a port
fed by a register of another unit arrives at 250 ps and an output has 833 ps,
except for the ports listed in the table. These configurations are not kept
in the repository. A netlist is timed again with other port delays without a
new synthesis, because abc maps with the clock period alone.

Note that abc buffers a net of high fanout as a chain of buffers of about ten
loads each, about 50 ps per buffer, so a select that drives a few hundred
loads costs about 1 ns before placement. The decoders' ring read was slow for
that reason.

==================  ==============================  ==========  ==========  ========================
The ITLB with its two PMP checks was run the same way, with its inputs at
250 ps and its outputs due at the clock edge.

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

The ``squash_i`` time of 1,100 ps and the predecode time of 1,300 ps were
measured in the hierarchical run of the previous design, when recovery still
arbitrated the unregistered redirect ports. Recovery now forms the squash from
registers (a pointer compare and two multiplexer levels), so 600 ps is the
more realistic figure for the current design, and it is the one the decode
path must meet. The full run will show the real arrival.

For the decoders, the Before column is the netlist of the old decode RTL,
timed again with each set of port delays, and the After column is the
restructured RTL. The indirect table and the TAGE table pass
with margin and were not changed. The prefetcher misses only the assumed
budget of its FTQ read loop, by 18 ps, and was not changed.
``cu_tage`` as a whole, ``cu_uc`` with ``cu_uc_read``, ``cu_uc_fill``,
``cu_uopq`` (for the time its write ports need) and ``cu_pdcheck`` (for the
real arrival of its lanes) were started, and stopped unfinished when the
machine ran out of memory. They were not timed.
=======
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
