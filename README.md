# Culiacan-IFU

Culiacan-IFU is the instruction fetch unit of an eight-wide RV64GC out-of-order
server core, written in SystemVerilog. A decoupled predictor writes one fetch
block a cycle into a 48-entry fetch target queue. The queued blocks are steered
in order either to the micro-op cache (the fast path) or down the decode path
(ITLB and PMP, 32 KiB 8-way instruction cache on AXI4, predecode, six
decoders). Both paths fill a 64-entry micro-op queue out of order, and it
delivers up to eight micro-ops a cycle in order to rename. A fetch-directed
prefetcher walks the queue ahead of the decode path.

```
        back-end redirect, commit (registered)
                     |
  +-------------+  +-v--------+  restart  +------------------+
  | micro-BTB   |->| P0..P3   |<----------| recovery         |<-- early redirects
  | BTB, TAGE,  |  | predictor|           | (squash all      |<-- queue continuity
  | indirect,RAS|  +----+-----+           |  younger work)   |
  +-------------+       | block + translation (ITLB, PMP, walker port)
                  +-----v----------------+      +-------------------+
                  | fetch target queue   |----->| prefetcher        |--+
                  | 48 entries, steer    |      | 16-entry queue    |  | probe
                  +--+----------------+--+      +-------------------+  |
         fast path   |                |  slow path                     |
   +-----------------v---+   +--------v--------------+   +-------------v-------+
   | micro-op cache      |   | S1 cache read, align  |<->| I-cache 32 KiB 8-way|<-> AXI4
   | 4,096 micro-ops     |<--| S2 predecode, alloc   |   | 16 MSHRs, inval     |<-- inval
   | fill unit           |   | six decoders          |   +---------------------+
   +---------+-----------+   +--------+--------------+
             |    up to 17            | up to 8 a cycle
           +-v------------------------v-+
           | micro-op queue, 64 entries |--> 8 micro-ops a cycle
           +----------------------------+
```

## Features on main

- P0 to P3 prediction pipeline, one block a cycle: 32-entry micro-BTB for
  zero-bubble taken branches, 4,096-entry 4-way BTB with two branch slots per
  block, override at P3 with two bubbles.
- TAGE direction predictor: bimodal base and six tagged tables of 1,024
  entries with histories of 8 to 256 bits, speculative global history with
  folded and path histories and per-block checkpoints.
- 512-entry indirect target table tagged with path history.
- 32-entry return stack with a committed stack and a speculative store,
  repaired exactly from checkpoints (a restart push into a full store waits
  for a commit).
- 48-entry fetch target queue. A block with nothing older queued is offered
  to both paths in its P2 cycle from registered terms and cancelled a cycle
  later if the queue does not keep it. Queued blocks are steered from a head
  register by the micro-op cache's compare, provisionally until their final
  range is known. Commit-time training through an update buffer with arbitration into the
  one-port arrays.
- Redirect and recovery control for back-end redirects (mispredict, trap,
  trap return, fence.i, sfence.vma, CSR writes), early redirects from
  predecode and the fast path and the queue's continuity check. The back-end
  ports and every internal redirect reach recovery from registers.
- 48-entry fully associative ITLB (Sv39, Sv48, Bare; 4 KiB, 2 MiB, 1 GiB and
  512 GiB leaves), ASID-aware sfence.vma, one walk at a time on the walker port.
- 16-entry PMP (OFF, TOR, NAPOT, lock bit) checked at M, S and U
  privilege on the start line of every block and the line after it, at a
  64-byte grain. The registers are legalized for that grain (an NA4 write
  stores OFF, pmpaddr reads back the region that is checked). A denied line
  becomes an access-fault micro-op.
- 32 KiB 8-way VIPT instruction cache with 16 MSHRs on a 256-bit AXI4 read
  port, out-of-order and interleaved responses, invalidation port, fence.i.
  A fetch waiting on a line is served even when the line is invalidated
  during each of its fills.
- Fetch-directed prefetcher walking the FTQ ahead of the slow path, with a
  16-entry prefetch queue, a recent-line filter, a dedicated tag-probe port
  and four MSHRs kept for demand misses.
- Micro-op cache of 4,096 micro-ops (64 sets of 8 ways in two banks, lines of
  eight micro-ops, up to three lines per window in chains), PC-indexed by
  physical 32-byte window and inclusive of the instruction cache, with a fill
  unit that builds lines from the slow path's micro-ops. A hit reads up to 17
  micro-ops in one cycle. Each line keeps the control-transfer kind of every
  instruction start, so the fast path finds where the prediction check cuts
  a block, and its micro-op count, from the tags.
- Predecode and align with straddles across block, line and page boundaries,
  per-page and per-line fault status and second-half faults.
- Six RV64GC decoders (RV64IMAFD, C, Zicsr, Zifencei) with RVC expansion and
  AMO cracking into the internal micro-op format.
- 64-entry micro-op queue with in-order placeholders from both paths,
  out-of-order fill and in-order delivery of eight micro-ops a cycle, stored
  in eight banks by entry index.
- Register unit (satp and PMP shadows, control register, sixteen event
  counters) with the C header `sw/cu_ifu_regs.h`.

The build parameters `UOP_CACHE_EN`, `PREFETCH_EN` and `INDIRECT_EN` remove
the micro-op cache, the prefetcher and the indirect table. Each of these
builds lints and runs its own tests. The build `reduced` (`rtl/builds/reduced.f`)
keeps every unit, port and stage and shrinks entry and row counts (FTQ,
BTB, micro-BTB, TAGE rows, instruction cache sets, MSHRs, ITLB, micro-op
cache rows, return stack, prefetch queue, update buffer, fill records) for
layout and netlist checks. It lints and runs eleven top-level tests, and its
sizes are in `doc/layout.rst`, "Reduced parameter set".

## Using it

The checks need Verilator 5.052, slang, Yosys with `read_slang`, Verible,
`gcc-riscv64-unknown-elf` and `qemu-user`. `.ci/run` installs the Debian
packages and runs the test command:

```
make ci          # lint, elab, test, coverage, formal and mutants, as CI runs them
make lint        # Verilator -Wall and slang on each build
make elab        # Yosys: no latch, loop, undriven or multiply driven net
make test        # unit and top-level tests, and the measured figures
make coverage    # line, branch and cover-point figures of the test run
make formal      # SymbiYosys: queue order, squash and hand-off at small sizes
make mutants     # the one-line mutants of dv/mutants/table.tsv
make synth       # ASAP7 synthesis through the OpenROAD flow scripts (not in CI)
make synth-units # the same, unit by unit in parallel, then timed joined (not in CI)
make pnr CU_UNIT=<unit>  # layout of one unit with the OpenROAD flow (not in CI, doc/layout.rst)
make netlist-cells  # our ASAP7 flop models on chains of flops, against the platform's (not in CI)
make netlist-x   # the synthesized netlist from X through reset in Icarus (not in CI, doc/netlist.rst)
make netlist-test  # one top-level test on the synthesized netlist in Verilator (not in CI)
```

The test programs are RV64GC assembly in `dv/tests/cases/`. Spike is not served
by the package registries here, so QEMU in user mode (`qemu-riscv64`), the
nearest served instruction-set simulator, runs each program and its
per-instruction execution log stands in for Spike's commit log.

## Measured results

Each figure comes from one run of `make test` on main, seed as in
`dv/tests/testlist.txt`.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Decode path, straight-line code hitting the I-cache | at least 4.5 instructions a cycle | 5.97 with the micro-op cache off (18,465 instructions in 3,091 cycles, none of the 18,507 micro-ops from the cache) | `make test` (`perf_decode`) |
| Redirect to first micro-op, I-cache hit | at most 9 cycles (the specification's limit) | worst 8, mean 7.01 over 179 redirects served by the slow path, micro-op cache off | `make test` (`perf_redirect`) |
| Redirect to first micro-op, micro-op cache hit | at most 6 cycles (the specification's limit) | worst 6 over 181 redirects (`uc_redirect_branchy`) and over 1,972 (`uc_redirect_latency`) | `make test` (`uc_redirect_*`) |
| Micro-op cache delivery, compressed loop kernels | at least 6.0 micro-ops a cycle | `uc_k_sum` 8.00, `uc_k_copy` 7.00, `uc_k_hash` 8.00, `uc_k_mixed` 8.00, `uc_k_fp` 6.00, `uc_k_rows` 8.00 and `uc_k_long` 8.00, all from the cache | `make test` (`uc_k_*`) |
| Micro-op cache delivery, uncompressed 12 and 17 instructions | at least 6.0 micro-ops a cycle | 6.00 and 5.67 (the 17-instruction loop is bounded at 5.67 by the 32-byte block) | `make test` (`uc_norvc12`, `uc_norvc17`) |
| Path switch, when the other path delivers the next block and no redirect or override came between | at most one bubble (the specification's limit), a bubble being a cycle with `deliver_ready_i` high and no valid lane between the last micro-op of one block and the first micro-op of the next | worst 1 fast to slow over 407 switches, 0 slow to fast over 405 | `make test` (`uc_switch`) |
| Prefetch benefit on a 256 KiB footprint, 20-cycle L2 | demand-miss stall cycles down by at least 40% | 97.8% (2,358 against 106,550 stall cycles) | `make test` (`prefetch_benefit`) |
| Direction accuracy after warm-up (doc/history.rst bounds) | correlated 46.1, loop exit 1, long history 1 misses per 1,000 instructions | 37.50; loop exit 0.00 at 21, 24, 26 and 29 trips, the last on five RAM states in the default and `no_uop_cache` builds; 0.00 | `make test` (`tage_corr`; `tage_loop21`, `tage_loop24`, `tage_loop26`, `tage_loop29*`; `tage_hist80`) |
| Indirect dispatch loop (doc/pred.rst bound) | at most 1 miss per 1,000 instructions | 0.00 | `make test` (`ind_path`) |
| RTL coverage | 90% of lines and branches, every cover point of the plan | 99.3% of lines, 99.0% of branches, 268 of 268 cover points | `make coverage` |

`make test` runs the unit benches, the RV64GC programs at the top level under
random traffic, checked against the reference model, and the assertion-macro
check, with coverage collected in the same run. `make formal` proves the
FTQ's steer, hold and pointer properties unbounded and checks the micro-op
queue's order, squash and delivery properties to a depth of 4 cycles at 32
entries and 5 cycles at 8 entries (`doc/verification.rst`). `make mutants` settles every row of
`dv/mutants/table.tsv` (`doc/mutants.rst`): it runs each row's test on its own
mutated copy, repeats the equivalence proof of each `proof` row, prints one
line per row and the count of each outcome, and fails on any survivor that is not waived. No row is waived. In the last run
(`make mutants` within `.ci/run`) its 48 rows ended as 43 killed and 5
proved.

## Known issues

Every failing test and missed cover point is listed in
`dv/tests/known_issues.txt` with its reason.

- The 40-seed sweep of the release (`make sweep`, `doc/verification.rst`,
  "Seed sweep") has not run in full, and no sweep ran on the
  current RTL. Its row list (`dv/tests/sweep.txt`) lists which rows it
  covers, and a whole sweep takes about 3.5 to 4.6 hours with four jobs.
  The last sweep ran on the RTL of commit `a71caff` and was stopped: the 16
  random rows of the default build passed 40 seeds each (640 runs) and the
  21 rows of the other builds passed every seed that ran (31 to 34 seeds
  each, 690 runs). The 107 other rows of the default build and the unit
  benches were not swept. One seed of `uc_inclusion_probe` (1999) failed on
  a testbench fault, which is fixed, and the seed is kept as a row.

- The uncompressed 17-instruction loop is bounded at 5.67 micro-ops a cycle
  by the 32-byte block, a known miss of the 6.0 target.
- Timing closure at 360 MHz is not reached. Every unit meets the clock
  alone with its port delays except `cu_uc` (`CU_PORT_DELAYS=1 make
  synth-units`, `doc/synthesis.rst`, "Results"). Its F2 prediction check
  misses its output delay on the way to `early_o` by 225.6 ps at WC
  (63 endpoints), its best figure after three attempts on the path
  (`doc/synthesis.rst`, "Run record"). The check is about 2,100 ps of logic
  from F2's registers, so the next step is structural: register the early
  redirect's data in `cu_uc` and drop the data register that `cu_early_arb`
  keeps for it, which adds no cycle. It was not built. The joined netlist
  of the same run meets the clock at both corners (+18.2 ps setup at WC,
  +1,012.9 ps at BC, hold +53.7 ps and +14.2 ps), where that path has the
  whole cycle into the arbiter's register. These figures are for an ideal
  clock and no wires: placement and the flow's buffering were not run on
  the joined netlist, abc maps without a delay target, and Yosys merges
  flops of the same type with the same inputs (`doc/synthesis.rst`,
  "Constraints").
- Layout (`make pnr CU_UNIT=<unit>`, `doc/layout.rst`, "Results") has
  passed at full size for `cu_early_arb`, `cu_recovery`, `cu_ras`,
  `cu_prefetch` and `cu_csr`, all on the current RTL, and in the reduced
  build for `cu_early_arb` and for `cu_itlb` (on the earlier reduced set).
  Every other unit maps to more than the 45,000 cells that one layout run
  can have here and was not laid out (`doc/layout.rst`, "Units not laid
  out"). Of the current reduced set only `cu_early_arb` was synthesized,
  in its layout. No layout needed an ECO or a metal change, so the tree
  holds no such script or patch.
- Netlist checks (`doc/netlist.rst`): the reset check from X in Icarus
  (`make netlist-x`) passed on the full-size joined netlist of the RTL
  before the steer restructuring and on a reduced netlist of older RTL. It
  needs a higher memory cap than the default and the machine to itself. The
  top-level test (`make netlist-test`) has run only on reduced netlists of
  older RTL, with `cu_uc` as RTL because its reduced netlist was not mapped
  with the others, and passes there with our own flop models. The platform's
  flop models miscount the micro-ops of redirect handover cycles in
  Verilator (`doc/netlist.rst`, "Counter mismatch"). Neither check has run
  on netlists of the current RTL.
- The top-level inclusion check allows a micro-op cache hit on a line that
  has left the instruction cache when its block could have been steered
  before the kill. The ports give no steer time, so the checker takes the
  trace record before the block's own as its earliest steer, because a block
  can wait in F1 while P3 holds it at a full return stack. A block traced
  before a kill but steered after it is therefore not caught
  (`doc/verification.rst`, "Inclusion").
- A block that P3 lengthens into a half-line that its first instruction
  cache request did not read leaves the queue a cycle later than a plain
  slow-path block, because S1 requests the line again. When such a block
  follows a fast-path block, or when a fill that waited its limit takes the
  lookup of a P2 block's rows so that it is held for a cycle, the switch
  shows two bubbles at the ports. Neither delay depends on the path of the
  block before, so the switch budget does not count them
  (`doc/verification.rst`, "Path switch"), but the ports alone cannot tell
  them from a switch cost. A fix for the first was outlined (ask for the
  upper half-line of a provisional block whenever it is in the same line)
  and not built.
- The TAGE hash keeps the exit of every loop-exit kernel of the history
  document (20 to 30 trips) apart from its other trips, which a model of the
  hash checked for inner loops of 1 to 8 instructions. Longer loops can still
  share the exit's entry of the longest tables with another trip: the same
  model finds such pairs from 54 trips on.
- The fast path's entry parcel is guessed from the cached instruction starts
  and checked only by the queue's continuity check. After a block that ends
  in a fault the check is skipped, so F2 can raise an early redirect formed
  for the wrong entry parcel. The back-end redirect of the fault drops it, as
  far as a reading of the RTL shows; no test drives the case.
- Predecode relies on a block with entry parcel 1 never starting in a
  faulting page or a denied line (`doc/slow_path.rst`, "Assumptions at the
  boundaries"). No assertion checks it.
- The micro-op queue's formal properties are bounded: 4 cycles at 32
  entries and 5 cycles at 8 entries, where the head wraps. An unbounded
  proof did not finish (`doc/verification.rst`, "Formal").
- The known-value assertions (`CU_ASSERT_KNOWN`) cannot fire in Verilator,
  which simulates two states, and Icarus does not run concurrent assertions,
  so their planted-violation check is reported as not run.
- Mutants M15, M50 and M61 are proved equivalent only under rules of their
  module's environment that the specification states (the walker's response
  rule, the cache's probe rule, and the fill writer's input rules), not for
  any input (`doc/mutants.rst`, "Proofs").

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | design sources, `cu_ifu.f` file list, `builds/` parameter sets |
| `dv/` | testbench, reference model, unit benches, test programs, mutant table |
| `doc/` | specification and design notes (reStructuredText) |
| `syn/` | synthesis configuration |
| `sw/` | register header |
| `scripts/` | lint, elaboration, synthesis and mutant scripts |
