Netlist simulation
==================

We simulate the gate-level netlists of the bottom-up synthesis run
(``make synth-units``, see :doc:`synthesis`, "Bottom-up run") in two ways.
The reset check starts the whole netlist from an unknown state in Icarus
and checks that it leaves reset with its control outputs known. The netlist
test runs one top-level test of the testbench in Verilator with the netlist
in place of the RTL. Both are started from ``scripts/netlist_sim.sh``,
which also checks our flop cell models on their own:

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
them is missing or a module is defined twice. The netlist test is the
exception, because a unit whose RTL it takes (see Netlist test) needs no
netlist. ``CU_BUILD`` selects the build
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
libraries. ``NETLIST_JOBS`` libraries are built side by side (1 by
default), the largest netlist first. The memory cap holds for each of them,
so the machine needs ``NETLIST_JOBS`` times the cap. Note that each library
is evaluated as a whole through its wrapper, so a path that runs from one
unit through another and back is settled by Verilator's scheduler rather
than cell by cell.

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

The checks ran on netlists of earlier RTL, which are named below for each
check.

Netlist test
~~~~~~~~~~~~

The netlist test passes on the reduced build with the RTL of ``cu_uc`` alone
and our flop models. Its netlists were mapped with ``CU_BUILD=reduced
SYNTH_JOBS=3 make synth-units`` from the RTL of the commit "Move the mutant
rows after the predictor's new port", with the reduced counts of that RTL
(16 FTQ entries and 8 MSHRs, against the present counts in :doc:`layout`,
"Reduced parameter set"). The top and 14 of the 15 units were mapped. The
synthesis of ``cu_uc`` did not finish, so the test takes its RTL. Each
unit's library was built with the Verilator flags of ``netlist_sim.sh`` and
a cap of 7,000,000 KB.

================  =========  ========  ===========
Netlist           Cells      Library   Peak memory
                             (s)       (MiB)
================  =========  ========  ===========
``cu_uopq``       350,102    3,478     6,377
``cu_uc_fill``    143,648    414       2,438
``cu_icache``     116,861    538       2,143
``cu_ftq``        80,817     351       1,375
``cu_pred``       72,268     276       1,274
``cu_predecode``  61,805     158       1,165
``cu_tage``       52,070     195       1,066
``cu_decode``     51,237     266       988
``cu_itlb``       28,112     87        571
``cu_ras``        23,816     52        438
``cu_csr``        12,876     44        311
``cu_prefetch``   10,362     37        564
``cu_recovery``   1,162      18        291
``cu_early_arb``  370        10        291
top               689        none      none
``cu_uc``         not done   none      none
================  =========  ========  ===========

The netlists hold 66,842 ``DFFHQx4`` and 11,864 ``DFFASRHQNx1`` without
``cu_uc`` and no other sequential cell. We then ran ``CU_BUILD=reduced
NETLIST_RTL_UNITS="..." make netlist-test`` three times, taking fewer units
as RTL each time:

=============================  ==============  =====  ======
``NETLIST_RTL_UNITS``          Build           Run    Result
=============================  ==============  =====  ======
``cu_uopq cu_uc cu_uc_fill``   147 s, 462 MiB  5.2 s  passed
``cu_uopq cu_uc``              138 s, 459 MiB  6.2 s  passed
``cu_uc``                      117 s, 466 MiB  8.1 s  passed
=============================  ==============  =====  ======

All three runs took 872 cycles with 4 redirects, 1,745 instructions and
1,886 micro-ops delivered, and both exact counter reads matched, so
``cuuops`` read 1,886. The model with only ``cu_uc`` as RTL also passed
``reduced_alu_straight`` on the testbench seeds 1 to 20 (``+seed=N``).

Reset check
~~~~~~~~~~~

The reset check passed on two netlists. The full-size one is the joined
netlist of the bottom-up run of the RTL before the steer restructuring
(1,975,256 cells, see :doc:`synthesis`, "Run record"). The reduced one
(1,308,819 cells) was mapped from the RTL before the micro-op queue's
slow-path ready change. Both ran on the machine alone, with ``SYN_DIR`` at
the run's folder. The check was not run on the reduced netlists of the
netlist test above or on later netlists (see Not run).

====================  ===========================================  ========================  ======================
Netlist               Run                                          Compile (Icarus)          Run (``vvp``, 200
                                                                                             cycles after reset)
====================  ===========================================  ========================  ======================
full size, before     ``NETLIST_MEM_KB=21500000 make netlist-x``   177 s, 19,579 MiB         212 s, 7,104 MiB,
steer restructuring                                                                          passed
reduced build         ``CU_BUILD=reduced NETLIST_MEM_KB=18000000   95 s, 12,720 MiB          109 s, 4,546 MiB,
                      make netlist-x``                                                       passed
====================  ===========================================  ========================  ======================

In both runs every control output was low in reset and known on every cycle
after it, and every payload was known whenever its valid was high. The
full-size netlist sent a request, a delivery or a trace on 48 of the 200
cycles, the reduced one on 16.

Icarus needs about 9.6 KB per cell to compile a netlist with these cell
models (3.4 GB for ``cu_uopq`` alone and 1.3 GB for ``cu_uc_fill`` alone,
measured by hand with ``iverilog``), so a reduced netlist needs about
12.5 GB and a full-size one about 20 GB, and ``NETLIST_MEM_KB`` must be
raised above its default. The runtime, ``vvp``, needed 1.2 GB for
``cu_uopq`` alone. With lower caps the compile ran out of memory, after
34 s at 7,809 MiB on the reduced netlist (8,000,000 KB) and after 43 s at
9,762 MiB on a full-size netlist of slightly older RTL (10,000,000 KB).

Counter mismatch
----------------

The netlist run of ``reduced_alu_straight`` on the reduced netlists of the
reset check, with the RTL of ``cu_uopq``, ``cu_uc`` and ``cu_uc_fill``, read
1,819 from ``cuuops`` where 1,843 micro-ops had been delivered. The
platform's flop models caused it, and the netlist counts correctly.

The count reaches the counter through the top. ``event_inc`` of ``cu_ifu``
adds the queue's micro-ops of a cycle unless ``be_q_valid`` is set, and
``be_q_valid`` is a ``DFFASRHQNx1`` in the top netlist. With the platform's
primitive, Verilator updates ``be_q_valid`` at the edge before the
``cu_csr`` library samples ``event_inc``. The counter then drops the
micro-ops of every cycle that hands over a back-end redirect
(``be_redirect_valid_i`` high), which the back end has taken.

To show this on the reduced netlists of the netlist test, we built the test
model of its first row twice by hand, once as the script builds it and once
with the platform's cell files for the top netlist. The libraries kept our
models in both. A probe bound into ``cu_ifu`` and ``cu_csr`` printed the
delivery handshake, ``be_redirect_valid_i`` and the settled ``event_inc``
between the edges of every cycle, after the testbench had driven its inputs.
With the platform's models in the top, the row failed as before: ``cuuops``
read 1,808 where 1,824 micro-ops were delivered. Two of its four handover
cycles delivered 8 micro-ops each, which are exactly the 16 missing. The
settled ``event_inc`` added up to 1,824, so the loss is in the sampling at
the edge and not in the logic.

Note that with our models the same row delivers nothing in its four handover
cycles, so that run alone would pass with the race too. We therefore ran
both models on the testbench seeds 1 to 40 (``+seed=N``, Verilator seed 7):

==============  ======  =============  ============================
Top cell        Passed  ``cuuops``     Other failures
models                  short
==============  ======  =============  ============================
ours            40      0              none
platform        0       35             5 (``AllocStable``, 4 times,
                                       and ``SkidHeld`` in
                                       ``cu_uc_read``)
==============  ======  =============  ============================

With our models, 37 of the 40 runs delivered micro-ops in a handover cycle
(665 micro-ops over the 160 handover cycles of the 40 runs), and every count
matched. With the
platform's, each of the 35 short counts was short by exactly the micro-ops
delivered in handover cycles. The 5 assertion failures are in the RTL of
``cu_uc``, which takes inputs from flops of the top, and were not looked
into further.

On the RTL, 500 runs under other seeds and initial array states (the six
``reduced_*`` rows on seeds 1 to 50, and ``reduced_alu_straight`` on
Verilator seeds 1 to 200) never showed the mismatch, and all 1,173 exact
counter reads matched.

Not run
-------

The netlists of :doc:`synthesis`, "Results", were not checked from X and not
simulated. The reset check needs about
13 GB for the reduced build and 20 GB at full size, so the machine must be
free. The netlist test has not run on a whole netlist, because the reduced
netlists of the netlist test have no ``cu_uc`` and no library of ``cu_uc``
has been built. The library of ``cu_uopq`` took 58 minutes and 6.4 GB, and
``cu_uc`` has a similar cell count (317,011 in the reduced netlist of the
reset check). Verilator was not tried on a full-size netlist. Every figure
is for zero-delay cells, and no timing annotation (SDF) was simulated.
