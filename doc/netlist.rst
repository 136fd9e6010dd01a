Netlist simulation
==================

We simulate the gate-level netlists of the bottom-up synthesis run
(``make synth-units``, see :doc:`synthesis`) in two ways. The reset check
starts the whole netlist from an unknown state in Icarus and checks that it
leaves reset with its control outputs known. The netlist test runs one
top-level test of the testbench in Verilator with the netlist in place of the
RTL. Both are started from ``scripts/netlist_sim.sh``, which also checks
our flop cell models on their own:

======================  ========================================================
Make target             Run
======================  ========================================================
``make netlist-x``      Reset from X in Icarus (``netlist_sim.sh x``).
``make netlist-test``   One top-level test in Verilator (``netlist_sim.sh
                        test``).
``make netlist-cells``  Chains of flop cells in Verilator and Icarus
                        (``netlist_sim.sh cells``), without a netlist.
``make netlist``        All three.
======================  ========================================================

The netlists are read from ``build/syn`` (``SYN_DIR`` names another run). The
script takes the top netlist (``results/asap7/cu_ifu/top/1_2_yosys.v``) and
the netlist of every unit that the top instantiates, and fails when one of
them is missing or a module is defined twice. ``CU_BUILD`` selects the build
file whose parameters and defines the testbench uses. It must be the build
that was synthesized, because the netlist does not record its build. A port
whose width differs from the build's types stops both checks, which catches
most mix-ups. The cells are simulated with the ASAP7 Verilog models of the
platform (``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the five
``asap7sc7p5t_*_RVT_TT`` files), except the two flop cells of our netlists,
which have models of our own (see Flop cell models). The macros are
simulated with our models in ``syn/models`` too. Outputs go to
``build/netlist/<build>``. Every tool runs
under ``nice`` with its virtual memory capped at ``NETLIST_MEM_KB``
(10,000,000 KB by default), and the script prints its time and peak memory.
Neither check is part of CI.

Reset check
-----------

The testbench ``dv/netlist/cu_netlist_xcheck.sv`` holds the netlist of
``cu_ifu`` and nothing else. Icarus starts every net and every flop of the
cell models at X, and the macro models start with their array and output at
X. The inputs are held at the idle values below from time zero. ``rst_ni`` is
low from time zero with the clock running, is released between two edges
after the fourth rising edge, and the outputs are then sampled between edges
for 200 cycles (``NETLIST_CYCLES``).

=========================  ===============================================
Input                      Value
=========================  ===============================================
``reset_pc_i``             ``0x8000_0000``
``deliver_ready_i``        1
``m_axi_arready_i``        1
``ptw_req_ready_i``        1
every other valid input    0
every payload input        0
=========================  ===============================================

With the back end and both request channels ready, the unit fetches from the
reset address, and its line requests stay outstanding because no read data
comes back. The checks follow the reset rules of :doc:`interface`:

=============================  ==========================================
Check                          When
=============================  ==========================================
every control output low       in reset, from the first rising edge
every control output known     every cycle after reset
``csr_ready_o``,               cycle 1
``inval_ready_o`` and
``m_axi_rready_o`` high
payload known                  every cycle after reset with its valid high
=============================  ==========================================

The control outputs are ``deliver_valid_o`` (all eight lanes),
``m_axi_arvalid_o``, ``m_axi_rready_o``, ``inval_ready_o``,
``ptw_req_valid_o``, ``csr_ready_o``, ``csr_resp_valid_o`` and
``trace_valid_o``. The payloads are ``deliver_uop_o`` (per valid lane),
``m_axi_ar_o``, ``ptw_req_o``, ``csr_resp_o`` and ``trace_o``. The port list
has no redirect output, so the trace port is the only prediction output
checked. A payload may be unknown while its valid is low, and the testbench
only counts those cycles. A failure names the outputs and the cycle, and the
run ends with ``NETLIST X CHECK PASSED`` or fails.

Icarus does not run the concurrent assertions of the macro models
(``-gsupported-assertions`` drops them) and ignores the timing checks of the
cell models, as it does without ``-gspecify``. Our flop models have no
timing checks at all. The clock-to-output and setup checks of the cells are
therefore not exercised, and every cell has zero delay.

Netlist test
------------

The netlist test builds ``cu_tb_top`` as ``dv/run_tests.sh`` does, with the
same testbench files except ``cu_pred_perf.sv``, whose ``bind`` reaches into
the predictor's RTL. The netlists, cell models and macro models replace the
RTL. ``cu_tb_top`` passes the build parameters to ``cu_ifu``, which the
netlist does not have, so those three overrides are let through as warnings.
Any other missing port or parameter fails the build. The test is
``alu_straight`` for the default build and ``<build>_alu_straight`` for
another (``NETLIST_TEST`` names another row of ``dv/tests/testlist.txt`` of
the same build). It passes only with ``TEST PASSED`` from the testbench and a
zero exit.

Verilator simulates two states, so this test says nothing about X. The run
gets ``+verilator+rand+reset+2`` as the RTL tests do, and the libraries are
built with the macro models' assertions.

Verilator needs far more time and memory on a netlist than on RTL. Inlining
the cells into their unit grows with the square of the unit's cells (4.0 s
for the 22,636 cells of ``cu_ras`` and 50.8 s for the 80,892 cells of the
reduced ``cu_ftq``, measured by hand with ``verilator --cc --stats``). A
build that reads every netlist at once ran out of an 8 GB cap after 50 s,
while still reading, also with ``--hierarchical``. The script therefore
builds each unit from its own netlist into a library (``--lib-create``), one
unit at a time, and keeps a library that is newer than its netlist. The
testbench is then built with the top netlist and the wrappers of the
libraries. Note that each library is evaluated as a whole through its
wrapper, so a path that runs from one unit through another and back is
settled by Verilator's scheduler rather than cell by cell.

``NETLIST_RTL_UNITS`` names units whose RTL is built in place of their
netlist. It exists because the two largest units take too long to build as
netlists on a shared machine (see Results), and a run with it is a partial
test. The script says so in its last line, which then reads ``PASSED WITH
THE RTL OF`` and the units.

Flop cell models
----------------

The platform models its flops with user-defined primitives, which Verilator
5.052 compiles into clocked processes that write the flop's state at once.
A flop behind such a cell can then take the value captured at the same
edge, and a pipeline stage disappears (see Counter mismatch). We therefore
simulate the two flop cells of our netlists with models of our own in
``syn/models``. They are written from the cells' Liberty functions as
edge-triggered processes with nonblocking assignments:

============================  ================================  ===============================
Cell                          Pins                              Function
============================  ================================  ===============================
``DFFHQx4_ASAP7_75t_R``       ``CLK``, ``D`` in, ``Q`` out      ``Q`` takes ``D`` at the rising
                                                                edge of ``CLK``.
``DFFASRHQNx1_ASAP7_75t_R``   ``CLK``, ``D``, ``RESETN``,       ``QN`` takes ``!D`` at the
                              ``SETN`` in, ``QN`` out           rising edge of ``CLK``.
                                                                ``RESETN`` low drives ``QN``
                                                                high and ``SETN`` low drives it
                                                                low, both at once.
============================  ================================  ===============================

The Liberty describes the state of ``DFFASRHQNx1`` as ``QN``, so its clear
pin is ``SETN`` and its preset pin is ``RESETN``. A flop that resets to 0
therefore needs ``RESETN`` on the reset and ``SETN`` held high, and one that
resets to 1 the other way round. When both controls are low,
``SETN`` wins and ``QN`` is low, as the Liberty (``clear_preset_var1 : L``)
and the platform's primitive say. If ``SETN`` is then released while
``RESETN`` is still low, ``QN`` goes high at once. In Icarus an unknown
control makes ``QN`` unknown until a clock edge with both controls high.

The script copies the platform's cell files into ``build/netlist/stdcell``
without these two modules and gives the copies and our models to both
Icarus and Verilator. It fails if the platform does not define each of the
two cells exactly once. A copy is only rewritten when it changes, and a
unit's library is rebuilt when it is older than its netlist or than any
cell or macro model, so libraries built with the platform's flops are
rebuilt on the first run.

No other sequential cell should appear in our netlists. The flow's
``DONT_USE_CELLS`` exclude the scan flops (``SDF*``) and the clock gates
(``ICG*``), the RTL has no negative-edge flop and no ``OPENROAD_CLKGATE``,
and a latch, which the platform's latch map would turn into ``DHLx1`` or
``DLLx1``, fails ``make elab``. The choice among the plain flops is left to
Yosys, though. Both netlist checks therefore count the instances of every
cell of the platform's sequential file
(``asap7sc7p5t_SEQ_RVT_TT_220101.v``) in the netlists and fail on a cell
that has no model of ours, or when they find no flop at all.

Cell check
~~~~~~~~~~

``make netlist-cells`` builds the testbench
``dv/netlist/cu_netlist_cells.sv`` four times, in Verilator and in Icarus,
each with our models and with the platform's. Three chains of six stages
sit behind a stimulus flop that runs a 16-bit LFSR:

================  ===================================================
Chain             Stages 1 to 6
================  ===================================================
0                 five ``DFFHQx4``, then an RTL flop
1                 five ``DFFASRHQNx1`` (the fourth with the reset on
                  ``SETN``), then an RTL flop
2                 ``DFFASRHQNx1`` and ``DFFHQx4`` in turn (the fifth
                  with the reset on ``SETN``), then an RTL flop
================  ===================================================

The flops with a reset must hold their reset value during reset. For 200
cycles after it, the stages are sampled between edges, and stage n must show
the stimulus of exactly n cycles before (inverted once for every
``DFFASRHQNx1`` up to it) on each of the last 184 cycles. A second part
drives the controls of one ``DFFASRHQNx1`` directly through the cases above
(each control alone, both low, each released first, a clock edge under each),
and in Icarus also an unknown ``RESETN``. The runs with our models must
pass. The Icarus run with the platform's primitives must pass as well, which
checks the testbench's expectations against the cell. The Verilator run with
the platform's primitives is only reported.

===========  ===========  ===============================================
Models       Simulator    Result (``make netlist-cells``)
===========  ===========  ===============================================
ours         Verilator    passed, every stage n delayed by n cycles
platform     Verilator    failed, see below
ours         Icarus       passed
platform     Icarus       passed
===========  ===========  ===============================================

With the platform's primitives in Verilator, the ``DFFHQx4`` chain kept every
stage, but the two chains with ``DFFASRHQNx1`` did not. From stage 3 on,
every ``DFFASRHQNx1`` and the RTL flop behind it matched no fixed delay (45
or 46 of the 184 cycles were wrong against the closest delay), and the
``DFFHQx4`` at stage 4 of chain 2 lagged by 3 cycles instead of 4. The set
and reset cases passed there. Each Verilator build took about 20 s and
290 MiB.

Results
-------

No netlist of the default build was synthesized for these checks. The
reduced build (``rtl/builds/reduced.f``) was synthesized with
``CU_BUILD=reduced SYNTH_JOBS=3 make synth-units`` in 62 minutes on a
shared machine. Its netlists hold 1,308,819 cells, of which 93,027 are flops,
and 110 macros.

================  =======  ======
Netlist           Cells    Macros
================  =======  ======
``cu_uopq``       353,565  0
``cu_uc``         317,011  64
``cu_uc_fill``    137,712  0
``cu_icache``     115,792  16
``cu_ftq``        80,892   0
``cu_pred``       68,321   8
``cu_tage``       61,529   22
``cu_decode``     53,675   0
``cu_predecode``  44,068   0
``cu_itlb``       28,112   0
``cu_ras``        22,636   0
``cu_csr``        12,876   0
``cu_prefetch``   10,362   0
``cu_recovery``   1,162    0
top               922      0
``cu_early_arb``  184      0
================  =======  ======

The reset check passed on the full-size netlist of the current RTL and on
the reduced netlist, once Icarus had the memory it needs. The full-size
netlist is that of the bottom-up run of the current RTL in :doc:`synthesis`
(1,975,256 cells). The reduced netlist was mapped from the RTL before the
micro-op queue's slow-path ready change. Both ran on the machine alone, with
``SYN_DIR`` at the run's folder.

====================  ===========================================  ========================  ======================
Netlist               Run                                          Compile (Icarus)          Run (``vvp``, 200
                                                                                             cycles after reset)
====================  ===========================================  ========================  ======================
full size, current    ``NETLIST_MEM_KB=21500000 make netlist-x``   177 s, 19,579 MiB         212 s, 7,104 MiB,
RTL                                                                                          passed
reduced build         ``CU_BUILD=reduced NETLIST_MEM_KB=18000000   95 s, 12,720 MiB          109 s, 4,546 MiB,
                      make netlist-x``                                                       passed
====================  ===========================================  ========================  ======================

In both runs every control output was low in reset and known on every cycle
after it, and every payload was known whenever its valid was high. The
full-size netlist sent a request, a delivery or a trace on 48 of the 200
cycles, the reduced one on 16.

The first attempts, with the default cap or less, did not fit. Icarus needs about
9.6 KB per cell to compile a netlist with these cell models (3.4 GB for
``cu_uopq`` alone and 1.3 GB for ``cu_uc_fill`` alone, measured by hand with
``iverilog``), so the reduced netlist would need about 12.5 GB and the
full-size one about 20 GB. The runtime, ``vvp``, needed 1.2 GB for
``cu_uopq`` alone.

====================  ========================================  =================
Netlist               Run                                       Result
====================  ========================================  =================
reduced build         ``CU_BUILD=reduced                        out of memory
                      NETLIST_MEM_KB=8000000 make netlist-x``   after 34 s at
                                                                7,809 MiB
full size             ``make netlist-x`` with ``SYN_DIR`` at    out of memory
                      the earlier run, cap 10,000,000 KB        after 43 s at
                                                                9,762 MiB
====================  ========================================  =================

The full-size netlist is that of an earlier bottom-up run of slightly older
RTL.

The testbench was tried by hand in Icarus on the top netlist of that earlier
run, with seven of its fifteen units replaced by modules that only declare
their ports. The run failed and named the five control outputs that those
modules left unknown, while the outputs of the units that were present were
low in reset and known after it.

The netlist test has not been run on the whole netlist. The libraries of
12 units were built by ``CU_BUILD=reduced NETLIST_RTL_UNITS="cu_uopq cu_uc"
make netlist-test``, one at a time on a loaded machine:

================  ========  ===========
Library           Time (s)  Peak memory
                            (MiB)
================  ========  ===========
``cu_icache``     453       3,737
``cu_pred``       321       3,658
``cu_ftq``        212       2,390
``cu_tage``       162       1,481
``cu_decode``     158       1,474
``cu_predecode``  110       1,220
``cu_itlb``       73        1,120
``cu_ras``        67        917
``cu_csr``        47        589
``cu_prefetch``   35        548
``cu_recovery``   8         291
``cu_early_arb``  7         291
================  ========  ===========

The library of ``cu_uc_fill`` was verilated in about ten minutes, but its
C++ compiler was killed at 4.7 GB, because with one build job Verilator
compiled all 266 of its files as one. The script now puts them in 32 groups,
which has not been tried yet. The library of ``cu_uopq`` was stopped after
28 minutes of Verilator time, and ``cu_uc`` was not started.

A partial test then ran ``reduced_alu_straight`` with those 12 libraries and
the RTL of ``cu_uopq``, ``cu_uc`` and ``cu_uc_fill``
(``CU_BUILD=reduced NETLIST_RTL_UNITS="cu_uopq cu_uc cu_uc_fill" make
netlist-test``). The build took 61 s and 968 MiB, and the run 34 s. The
program ran to its end (888 cycles, 1,745 instructions, 1,843 micro-ops taken
and checked against the reference decoder, 4 redirects and 214 blocks
traced), but the test failed with one error. The micro-op counter ``cuuops``
(``0xFC4``) read 1,819 where 1,843 micro-ops had been delivered, a
difference of three cycles of eight lanes. Two runs built by hand narrowed
it down. With ``cu_csr`` as a netlist compiled directly instead of a
library, and with ``cu_csr`` as RTL, the test failed with the same error, so
neither the ``cu_csr`` netlist nor its wrapper explains it. The same test
passes on the RTL (``TESTS='reduced_alu_straight' dv/run_tests.sh``), but
that run took 1,267 cycles with 5 redirects instead of 888 cycles with 4,
because the predictor arrays are not reset and start from other values. The
next section gives what we found.

Counter mismatch
----------------

The RTL and the counter check are cleared, and the prime suspect is the way
Verilator simulates the flop cells of the netlist.

The testbench checks ``cuuops`` and ``cuidle`` exactly. Before it reads
either one, it holds ``deliver_ready_i`` low for 8 cycles, and it fails the
check if the delivered count moved during them. The counter adds the
micro-ops of a cycle at the edge that ends it, and a read returns the count
at its handshake, so it sees the micro-ops of every cycle before the
handshake. :doc:`interface` does not state this lag of one cycle, but the
8 quiet cycles cover it, and a fixed lag cannot produce a difference while
delivery is quiet.

We ran the six ``reduced_*`` rows on the RTL of commit ``cbf2ccc``, built
with ``-x-initial unique`` as ``dv/run_tests.sh`` builds every model,
so ``+verilator+seed+`` changes the start values of the arrays that are not
reset. The sweep (``TESTS='reduced_.*' SEEDS=50 SEED_BASE=1 JOBS=3
dv/run_tests.sh``) replaces both seeds, so the stall rate and the other
random settings of the testbench change too. A second run kept
``reduced_alu_straight`` at its own ``+seed=301`` and changed only
``+verilator+seed+``.

==============================  ===================  ======  ==============  ===========
Row                             Seeds                Passed  Cycles          Redirects
==============================  ===================  ======  ==============  ===========
``reduced_alu_straight``        1-50                 50      408-2,773       3-5
``reduced_mixed``               1-50                 50      354-887         12-19
``reduced_random_mixed``        1-50                 50      486-3,222       22-52
``reduced_uc_switch_redirect``  1-50                 50      20,511-88,035   1,085-1,209
``reduced_evict_sv39``          1-50                 50      5,563-21,441    2
``reduced_uc_kill_inval``       1-50                 50      11,866-24,221   3-9
``reduced_alu_straight``,       Verilator seeds      200     619-1,565       3-5
``+seed=301``                   1-200
==============================  ===================  ======  ==============  ===========

Five long runs of the sweep (seed 50 of ``reduced_evict_sv39`` and
``reduced_uc_kill_inval``, seeds 45, 46 and 50 of
``reduced_uc_switch_redirect``) hit the runner's limit of 600 s on a loaded
machine, and they passed when run again with a longer limit.

The netlist run's traffic came up often. Of the 250 runs of
``reduced_alu_straight``, 60 took under 900 cycles with at most 5 redirects,
and 13 of them had exactly 4 redirects (505 to 796 cycles). All 500 runs
passed, and all 1,173 exact counter reads matched, so the RTL never showed
the mismatch.

The ASAP7 flop models are user-defined primitives. Verilator 5.052 compiles
a sequential primitive into a clocked process that writes the primitive's
state at once, as a blocking assignment would, so a flop behind it samples
the old or the new output depending on the order in which Verilator places
the two processes. We built a small model with the cell files of the
netlist test and a clock and stimulus like the testbench's. An RTL flop, a
``DFFHQx4`` and a second ``DFFASRHQNx1`` behind a ``DFFASRHQNx1`` all took
the value that the first flop captured at the same edge, so that pipeline
stage disappeared. With the two flop cells of our netlists (``DFFHQx4`` and
``DFFASRHQNx1``) written as edge-triggered processes with nonblocking
assignments, every flop of the model took the old value. Rewriting
``DFFASRHQNx1`` alone is not enough, because a ``DFFHQx4`` in front of the
rewritten cell then raced in the same way. Both netlist checks now take such
models of the two cells (see Flop cell models), and the cell check shows the
race with the platform's primitives and none with ours.

Every flop with a reset is a ``DFFASRHQNx1`` in our netlists. One of them is
``be_q_valid`` in the top, which gates the micro-op count on its way to the
counter as well as the lanes of the delivery port. A counter that samples
``be_q_valid`` after the edge misses the micro-ops of each cycle that hands
over a back-end redirect, which the back end takes and discards. In
``reduced_alu_straight`` most deliveries fill all eight lanes, so a loss of
whole cycles of eight lanes fits this. The reduced netlists are no longer at
hand and were not synthesized again, so ``reduced_alu_straight`` has not run
on a netlist with our flop models. The cause is likely, but it is still not
shown on the failing netlist.

The top netlist of a bottom-up run of the current default build, with the
RTL of every unit and the platform's cell models, passed ``alu_straight``,
``mixed``, ``random_mixed_1``, ``random_mixed_2``, ``random_branchy_5``,
``random_calls_3``, ``amo_17_uops``, ``boundaries`` and
``deliver_backpressure``. The generated code of that model evaluates the
counter before the ``be_q_valid`` cell, so it does not speak against the
race. With edge-triggered models of the two flop cells, the same nine
tests passed in the same number of cycles.

Not run
-------

The reset check needs about 20 GB for the full-size netlist and 13 GB for
the reduced one, so it was run with the machine to itself, and the default
cap of ``NETLIST_MEM_KB`` is too small for either. The netlist test has not
passed on any netlist. On the whole reduced netlist it needs the libraries of
``cu_uopq``, ``cu_uc`` and ``cu_uc_fill``. Verilator was not tried on the
full-size netlist.

The netlist runs of Results and Counter mismatch were taken with the
platform's flop models, except the nine tests said to use edge-triggered
models. Neither check has run on a synthesized netlist with our models,
because no netlist was at hand and none was synthesized for this. The
script's handling of the models (the cut copies of the cell files, the count
of sequential cells and the rebuild of older libraries) was only run on a
small hand-written netlist of one unit. With a ``DFFHQNx1`` added to its two
flops both checks failed on the count, and without it the unit's library was
built with our models and rebuilt after a model changed. That netlist lacks
the unit's ports, so both checks then stopped when the testbench was built.
The next run of the netlist test rebuilds every library. The first thing to
run is ``CU_BUILD=reduced NETLIST_RTL_UNITS="cu_uopq cu_uc cu_uc_fill" make
netlist-test`` on a new synthesis of the reduced build, to see whether the
counter then reads 1,843. Every figure is for zero-delay cells, and no
timing annotation (SDF) was simulated.
