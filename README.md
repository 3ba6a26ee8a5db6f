# Egersund-OMP

Egersund-OMP is a sparse-recovery coprocessor for complex orthogonal matching
pursuit. It takes jobs from a submission ring in memory, correlates the
residual with a resident dictionary on a 128-lane complex MAC array,
orthogonalizes each selected atom by modified Gram-Schmidt on the same
lanes, solves the least-squares coefficients in binary32 and writes the
support and the coefficients to a completion ring. Registers sit on APB4 and
memory traffic on one 128-bit AXI4 manager port.

```
             APB4                                   AXI4 (128-bit)
               |                                          ^
        +------v-------+   descriptors, pilots,    +------+------+
        | job manager  |<-------------------------->|     DMA     |<------+
        | regs, rings, |   results, completions     +------+------+       |
        | checks, log  |                                   | pilots       | dictionary
        +--+-------^---+                                   v              | loads
     jobs  |       | done                          +---------------+     |
        +--v-------+---+  micro-ops   +----------->| orthogonalizer|     |
        |  sequencer   |-------------+             | residual, Q,  |     |
        +--+--------+--+             |             | pilot buffer  |     |
           |        |                |             +-------+-------+     |
    LS ops |        | bank reads     | lane ops    operands|  ^ products |
           v        v                v                     v  |          |
     +----------+ +-----------------+  +-----------------------------+   |
     | LS unit  | | dictionary store|->| correlation array: 128 lanes,|   |
     | binary32 | | 2 slots, 128    |  | adder tree, argmax tree      |   |
     | R, z, x  | | SECDED banks    |  +-----------------------------+   |
     +----------+ +--------^--------+                                    |
                           +---------------------------------------------+
```

## Features

- Complex OMP with up to 256 measurements, 1,024 atoms, 131,072 dictionary
  entries and 32 selected atoms per job at the default build.
- Dictionary in two slots over 128 banks with SECDED per 32-bit word, the
  last partial atom group packed so every legal dictionary fits a slot.
- Lane-per-atom search with 40-bit accumulators, each lane squaring its
  correlation on its own MAC multipliers, and a masked argmax tree
  (lowest index on a tie), modified Gram-Schmidt with one
  reorthogonalization pass, block-floating-point residual.
- binary32 least squares: fused multiply-add, reciprocal square root,
  pivot test with a rejection limit, back substitution overlapped with
  the next job.
- 256-entry submission and completion rings, descriptor checks, completion
  sequence numbers, error log and counters, one level interrupt.

## Release 1.0

This is release 1.0 of the RTL and its testbench. Every feature above is
in the default build and in the five other builds that the tests run
(LANES 32 and 64, K_MAX 8 and 64, M_MAX 64), and every test of
`make test` passes. We know of no case that corrupts a result, a
completion or a register, and none that hangs the block: every fault that
the tests inject is reported against the job that hit it, and the next job
is read within the 2,000-cycle bound. The figures below each name the make
target that measured them.

The release does not yet have the whole physical view. `make pnr` passed
on four of the nine units, the whole block has not been synthesized, and
`make netlist-sim` has not run on a netlist of the whole top. These items,
and every other open item, are in the known issues with their reasons.

## Documents

- `doc/interface.rst`: ports, builds, registers, interrupt, memory layouts,
  job flow, dictionary loads, faults and same-cycle rules.
- `doc/numerics.rst`: the bit-exact arithmetic.
- `doc/microarchitecture.rst`: the contracts between the units and the
  formal proofs.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `sw/omp_regs.h`: register header for software.

## Building and testing

The test command is:

```
make lint test coverage elab formal mutants-ci
```

`.ci/run` installs what the flow needs (zlib1g-dev with apt, NumPy and
softfloatpy with pip, for the user only, so an empty HOME works), runs
these six targets one after another with `JOBS` set to the cores it is
given, and prints the cores and the wall time of each target.

| target | reads | runs |
|---|---|---|
| `make lint` | `rtl/omp.f` through `dv/lint/omp_lint_top.sv`, `dv/lint/waivers.vlt`, `dv/lint/slang.f` | Verilator `--lint-only -Wall` and slang on each of the six builds |
| `make test` | `rtl/omp.f`, `dv/tb`, `dv/model`, `dv/unit`, `dv/tests/cases`, `dv/known_failures.txt` | one testbench per build, 81 top-level runs, and the unit testbenches (correlation array on builds 0 to 2, LS unit on builds 0, 3 and 4, and the binary32 units) |
| `make coverage` | the coverage data that the default build's runs of `make test` leave beside their logs, `dv/coverage/exclusions.txt` | a merge and the report, after running any default-build run that is missing or older than its testbench |
| `make elab` | `rtl/omp.f`, `syn/models/fake*.v` | Yosys `read_slang` of each build, flattened, then `check -assert` and a latch count, two builds at a time |
| `make formal` | `dv/formal/*.sby` | the four SymbiYosys proofs, two at a time, 600 s each at most |
| `make mutants-ci` | `dv/mutants/mutants.tsv`, `waivers.tsv`, `proofs.tsv`, `eqy/*.eqy` | one copy of the tree per testbench with its rows behind a selector, their runs, and the eqy proofs of M03, M15, M18 and M31 |

- `make test` runs every directed test, the random test on two seeds and
  the random fault test on two seeds on the default build, smoke and
  random on the other five builds, and `capacity` and one random fault
  seed on the 32-lane build. Every test checks each job against the model
  bit for bit, including its Q columns and the orthonormality bound, and a
  bank monitor fails any read of a dictionary word that no load has
  written since reset. A run passes when it exits with zero and reports
  no failed check. A run listed in `dv/known_failures.txt` is reported but
  does not fail the target (the list is empty). A run waits only for its
  own testbench, the longest runs start first, and each leaves its wall
  time beside its log.
- The default build is compiled with `--coverage-line --coverage-user` and
  the cover points of `dv/tb/omp_tb_cover.sv`, so `make coverage` reuses
  the runs of `make test`. Its report gives line and branch coverage of
  `rtl/` per module and in total and every cover bin without a hit. It
  fails below 90 % of lines or of branches over the whole RTL, on an
  empty bin, on a missing or unreadable data file, and on an exclusion
  without a reason or without effect. A branch is one arm of an if, of an
  else-if chain, of a `?:` or of a case.
- `make elab` fails on a process left unlowered, a latch, a combinational
  loop, or an undriven or multiply driven net.
- `make formal` proofs must each end in PASS. What each proves, its depth
  and why, are in `doc/microarchitecture.rst`.
- `make mutants-ci` applies every row of `dv/mutants/mutants.tsv` to a copy
  of the tree and runs its test. These are deliberate test bugs, never
  switches in the product. The rows of one testbench are compiled into one
  copy behind a run-time selector that exists only there, the copy must
  also pass unmutated, and a mutant run ends at its first failed check. A
  row that survives fails the target unless its eqy proof of equivalence
  (`dv/mutants/eqy/<id>.eqy`) passes or `dv/mutants/waivers.tsv` waives it.
  M15's proof reads the binary32 units and the SECDED coders as black
  boxes, which are the same source on both sides, and proves their inputs
  equal. Row M23 left the table because its line went with the whole-slot
  fill, and M31 was drawn in its place. Row M21 left it because its line
  went with the lane squarers, and M32 was drawn in its place.

Outside CI:

- `make fuzz-seeds` runs the random fault test and the random test of
  every build on 32 seeds (`FUZZ_SEEDS`, `FUZZ_FIRST_SEED`) and prints seeds
  run, jobs checked and failures per build.
- `make support` runs the 2,000-job support set on the RTL, `make crossing`
  the LS crossing sweep, `make load-beside-jobs` a load beside 64 target
  jobs, `make study` the numerics study on the model, and `make model-test`
  checks the C++ model against SoftFloat, the NumPy OMP of
  `dv/scripts/omp_reference.py` and the committed case files.
- `make synth` synthesizes and times the default build, and
  `make -C syn synth-unit UNIT=<module> BUILD=<n>` one module.
- `make -C syn pnr UNIT=<module> BUILD=<n>` lays out one unit with the stock
  OpenROAD flow and checks the flow's reports (`syn/pnr_check.py`), and
  `make -C syn pnr` runs the unit list of `syn/Makefile`.
- `make netlist-sim` runs the netlist checks described below.
- The case files of `dv/tests/cases/fp32` and `dv/tests/cases/ls` are
  written by `dv/unit/ls/gen_fp32_vectors.py`, and the `.dict` and `.jobs`
  files by the scripts of `dv/scripts` that each one names on its first
  line. The LS unit's test checks that the first two still match
  their script.

## Measured results

Every figure below names the make target that measured it. Targets are the
requirements' figures.

| quantity | measured | target | make target |
|---|---|---|---|
| cycles per job, M=128 N=512 K=16, 64 back-to-back jobs, read latency 100 to 300, ready withheld a quarter of cycles, LANES=128 | 11,445 | at most 12,500 | `make test` (`cycle_target`, build 0) |
| support identical to double-precision OMP, 2,000 noiseless 8-atom jobs, M=128 N=512, four Gaussian dictionaries, on the RTL | 2,000 of 2,000 (100 %), no misses | at least 98 % | `make support` |
| the same, 16-job subset in CI | 16 of 16 | at least 98 % | `make test` (`support`, build 0) |
| LS crossing point, off-grid delay channels, M=64 N=256, 6 paths, K=16, on the RTL | 35.66 dB, double precision 35.66 dB | within 1 dB | `make crossing` |
| LS crossing point, M=128 N=512, on the reference model | 38.47 dB, double precision 38.47 dB | within 1 dB | `make study` |
| worst Q orthonormality error, near-parallel stress columns at the reset pivot threshold, on the model | 1.21e-3 | 2^-9 (1.95e-3), from `doc/numerics.rst` | `make study` |
| next job read after the last response of a failed job, worst case | 27 cycles | at most 2,000 | `make test` (`axi_error_matrix`) |
| next descriptor read after an abort while a load streams | 43 cycles | at most 2,000 | `make test` (`abort_during_load`) |
| next job read after an AXI error inside a burst, worst case | 37 cycles | at most 2,000 | `make test` (`burst_pilot_errors`, `burst_load_errors`, `burst_write_errors`) |
| 128 x 512 load from start to LOAD_DONE beside 64 back-to-back target jobs | 44,715 cycles, the jobs at 11,396 cycles per job | none | `make load-beside-jobs` |
| watchdog limit 12.5 % above one job's own run, 64 back-to-back jobs | no expiry | no expiry | `make test` (`watchdog_b2b`) |
| line coverage of `rtl/`, default build | 98.5 % (3,304 of 3,353) | at least 90 % | `make coverage` |
| branch coverage of `rtl/`, default build | 97.1 % (1,358 of 1,399) | at least 90 % | `make coverage` |
| cover bins of the test plan | 89 of 89 hit | every bin | `make coverage` |
| SymbiYosys proofs | 4 of 4 pass (SECDED exhaustive, completer unbounded, ring fetch to depth 24, DMA read side to depth 14) | every proof passes | `make formal` |
| mutants | 30 rows: 24 killed, 4 proved equivalent by eqy, 2 waived | every row killed, proved or waived, at most two waived | `make mutants-ci` |
| random fault test and random test, seeds run | 29 runs: builds 0 to 2 on seeds 1 to 4 or 5, builds 3 and 4 on seed 1; 956 jobs checked; 2 failed (see known issues) | 32 seeds on every build | `make fuzz-seeds` |

The RTL matched the reference model bit for bit (support, stop reason,
counts, energy, every coefficient and every Q column) in every job that
`make test` ran. The cycle figure rose from 11,397 to 11,445 cycles a job
when the lanes took over the correlation square: the last pass of each
search now waits three cycles for its SQUARE, 48 cycles a job at K=16.
The load-beside-jobs, 2,000-job support and crossing figures were measured
before that change and have not been rerun, and the seed runs of
`make fuzz-seeds` before the scrubber change.

The coverage figures come from the two-core CI run below. Eleven rules of
`dv/coverage/exclusions.txt` take out 20 points, each with its reason
(elaboration-time functions, state defaults that no reachable state takes,
arms that need more folds than the default build has, and a flag that only
feeds assertions). The missed lines and branches are listed in
`build/tb/coverage/missed.txt` after each run.

## Synthesis

`make synth` synthesizes the default build (LANES=128, K_MAX=32, M_MAX=256,
N_MAX=1,024) with the stock OpenROAD flow on ASAP7 at 400 MHz and times it
before placement at the slow (WC) and fast (BC) corners. With the hierarchy
kept, the flow's SystemVerilog front end turns every instance into a module
of its own, so 128 lanes would be mapped one by one. We therefore
synthesize `omp_lane` and `omp_orth_lanes` once each and time them alone
against the unit delays of `syn/constraint.sdc`, and OpenSTA's
`write_timing_model` extracts a Liberty model of each per corner. The rest
of the block is synthesized with both as black boxes, and OpenSTA times it
with the models in their place. The models leave out the paths inside a
lane or inside `omp_orth_lanes`, which are timed only in that module's own
run, and do not follow changes of slew or load as the linked netlist would.
We did not time the linked netlist (about 2.3 million cells), because 64
lanes already took 4.0 GB in OpenSTA. Only data pins are timed: the
synchronized reset is one unbuffered net before placement, so no reset
path is reported.

Each repeated module's own run gives its figures before placement
(`make synth`, or `make -C syn synth-repeated-omp_lane` for the lane alone):

| module | cells | area | worst setup slack, WC (reg-to-reg / in-to-reg / reg-to-out) | worst hold slack, BC (same order) |
|---|---|---|---|---|
| `omp_lane` | 12,889 | 1,520.3 um^2 | +803.7 / +1,925.6 / +863.8 ps | +30.8 / +10.0 / +18.5 ps |

The lane's worst path runs from its operand register through the complex
product to its product flop. The lane had 17,313 cells (2,039.5 um^2)
before it took over the correlation square from two squarers of its own.
The whole block has no figures yet (see the known issues).

## Layout

The block is laid out unit by unit with the stock flow, from one
`syn/config.mk` and one `syn/constraint.sdc`. `make pnr` runs every unit
of the list in `syn/Makefile`, and `make -C syn pnr UNIT=<module> BUILD=<n>`
runs one. `syn/pnr_check.py` reads the flow's reports and fails the run on
a missing report, an unrouted net, a router DRC violation, or negative
setup or hold slack. The clock is 400 MHz at the slow (WC) and fast (BC)
corners, and every port has its own minimum and maximum delay, each with
its reason in the SDC.

Units past about 40,000 cells run at the smallest build that keeps their
structure. The adder tree, the orthogonalizer and the dictionary store run
at LANES=32 (build 1), and the LS unit at K_MAX=8 (build 3). The
dictionary store keeps its 128 bank macros at every lane count. The job
manager, DMA, lane, argmax tree (32,801 cells) and sequencer run at the
default build.

| unit | build | cells | area | macros | utilization | worst setup slack, WC | worst hold slack, BC | DRC | make target |
|---|---|---|---|---|---|---|---|---|---|
| `omp_dma` | 0 | 14,460 | 2,702.3 um^2 | 3 | 43.1 % | +868.7 ps | at least +4.9 ps | 0 | `make -C syn pnr UNIT=omp_dma BUILD=0` |
| `omp_lane` | 0 | 13,251 | 1,525.1 um^2 | 0 | 40.2 % | +383.8 ps | at least +9.1 ps | 0 | `make -C syn pnr UNIT=omp_lane BUILD=0` |
| `omp_adder_tree` | 1 | 17,486 | 2,235.1 um^2 | 0 | 44.9 % | +1,141.2 ps | at least +7.4 ps | 0 | `make -C syn pnr UNIT=omp_adder_tree BUILD=1` |
| `omp_argmax_tree` | 1 | 10,085 | 1,119.0 um^2 | 0 | 44.2 % | +1,033.3 ps | +12.8 ps | 0 | `make -C syn pnr UNIT=omp_argmax_tree BUILD=1` |
| `omp_job_mgr` | 0 | 33,941 after global routing | - | 0 | 43.3 % | +270.7 ps after global routing | +7.5 ps after global routing | not routed | `make -C syn pnr UNIT=omp_job_mgr BUILD=0` |
| `omp_seq` | 0 | 27,927 after global routing | - | 0 | 42.3 % | +382.2 ps after global routing | +0.0 ps after global routing | not routed | `make -C syn pnr UNIT=omp_seq BUILD=0` |
| `omp_orth` | 1 | not synthesized | - | - | - | - | - | - | `make -C syn pnr UNIT=omp_orth BUILD=1` |
| `omp_dict_store` | 1 | 64,270 at synthesis | - | 128 | - | - | - | not laid out | `make -C syn pnr UNIT=omp_dict_store BUILD=1` |
| `omp_ls` | 3 | 54,887 at synthesis | - | 0 | - | - | - | not laid out | `make -C syn pnr UNIT=omp_ls BUILD=3` |

The flow's finish report gives the worst path of each path group over
both corners. Where a unit's worst hold path lies at WC, its BC hold slack
is only known to be at least that figure. The sequencer's +0.0 ps hold
path is a wire from one port to another (`orth_stat_i` to `qstore_ecc_o`),
whose two port delays share one reference. The argmax tree is laid out
only at LANES=32 so far.

## Netlist simulation

`make netlist-sim` runs two checks, outside CI, on the synthesized netlist
of the 32-lane build (build 1, the smallest datapath that the
specification lists). The netlist is the whole top if
`make -C syn synth-unit UNIT=omp_top BUILD=1` wrote one, and otherwise the
shell of `make synth` linked with the `omp_lane` and `omp_orth_lanes`
netlists, written by
`make -C syn synth-shell synth-repeated-omp_lane synth-repeated-omp_orth_lanes BUILD=1`.
A missing netlist fails the target.

| check | simulator | passes when |
|---|---|---|
| `netlist-reset` | Icarus with the ASAP7 `*RVT*.v` and `empty.v` cell models and the RAM models of `syn/models` | every flop and RAM word starts at X, the bus inputs stay idle, and for 8 cycles in reset and 200 after its release AWVALID, WVALID, BREADY, ARVALID, RREADY, PREADY, PSLVERR and `irq_o` are 0 or 1 at every falling edge, all but PSLVERR 0 in reset |
| `netlist-smoke` | Verilator, the `dv/tb` testbench built with `OMP_NETLIST` | the smoke job, its dictionary loaded through the DMA, matches the reference model as in RTL simulation |

For Verilator, Yosys gives each cell its Liberty function from the RVT
libraries and flattens the netlist, keeping `omp_lane` as one module. The
`OMP_NETLIST` build leaves out the bank monitor, the fault injection and
the Q capture, which reach into the design by hierarchical names. Neither
check has run on a build-1 netlist yet (see the known issues). Both were
run on stand-ins: the reset check on the DMA's netlist behind an adapter
(464 checks passed, and 50 failed with `irq_o` forced to X), and the smoke
build on the RTL placed behind the netlist shell (84 checks passed).

## CI time

Each figure is the wall time of one run of `.ci/run` on a clean clone
with an empty HOME, as `.ci/run` prints it.

| target | 2 cores (`taskset -c 0,1`) | 8 cores |
|---|---|---|
| `make lint` | 157 s | 54 s |
| `make test` | 2,948 s | 841 s |
| `make coverage` | 3 s | 3 s |
| `make elab` | 176 s | 180 s |
| `make formal` | 37 s | 37 s |
| `make mutants-ci` | 874 s | 268 s |
| all | 4,195 s (70 minutes) | 1,383 s (23 minutes) |

The two-core run was pinned with `taskset -c 0,1`, under which `nproc`
gives 2, while layout and synthesis runs and other builds used the other
six cores. It fits the 120-minute limit with 50 minutes to spare. The
8-core run had the machine to itself and meets the half-hour aim. The
two-core run was made on commit 83975f9 and the 8-core run on c734678,
which adds the netlist build's guards in the testbench, a header line in
the LS unit's case files and make targets outside CI, so both ran the
same checks.

Most of the time goes to compiling the testbenches: the default build's
C++ takes about 14 CPU-minutes and the correlation array's unit testbench
about 7 per build. The instrumented default build costs 1.7 times the
simulator time of a plain one over its 69 runs, and `cycle_target` is the
longest run (385 s on two cores). In `make mutants-ci` the copies' builds
take most of the time, and the four eqy proofs take under ten minutes
on two cores.

## Known issues

- `make synth` has not finished on the default build in two attempts. In the first, Yosys took `omp_orth_lanes` past 8 GB and the kernel stopped it. After an RTL change that keeps each fold select inside one lane's own registers, the second attempt synthesized the rest of the block with both repeated modules as black boxes, but `omp_orth_lanes` was still in ABC after 60 minutes when the run was stopped. At 32 lanes `omp_orth_lanes` took 22 minutes in Yosys and was still in ABC after a further 89 minutes, and the whole top at build 1 was stopped by the kernel at 6.55 GB when the machine ran out of memory. The block's cell count, area, macro count and worst slacks are therefore not known. The lane's own figures above are the best whole-module figures.
- `make netlist-sim` is written but has not run on a netlist of the top, because no build-1 netlist exists (previous item). Its two checks ran only on stand-ins (the DMA's netlist, and the RTL behind the netlist shell), and the compile and run time of the full build-1 netlist in Verilator and Icarus are not known. The netlist smoke run compares no Q columns and runs no bank monitor, because a netlist keeps no hierarchical names.
- `make pnr` passed on four of the nine units (DMA, lane, and the 32-lane adder and argmax trees). The job manager (second attempt) and the sequencer (first) were stopped in their first detailed-routing iteration to free the machine for the CI timing, with positive setup and hold slack after global routing (table above). The orthogonalizer's 32-lane synthesis was stopped after 39 minutes at 4.6 GB to keep memory for the layouts, so its size is not known. The dictionary store (64,270 cells and 128 macros at LANES=32, with -3,407.8 ps at WC before placement from the bank address fan-out that placement buffers) and the LS unit (54,887 cells at K_MAX=8, past 40,000 at every build) were not laid out, because their routers need more memory than the machine had free beside the other work. The argmax tree is laid out at 32 lanes only.
- The random fault test was run on 29 of the 192 seed runs that `make fuzz-seeds` asks for, before the scrubber change, because compiles and runs were slow on the shared machine. Build 3 seed 1 (an unoptimized 128-lane build) hit the 1,200 s wall-clock limit there. Build 1 seed 4 tripped the orthogonalizer assertion `a_prod_with_write_back`, because a kill let the orthogonalizer write back a product of a squashed lane op. That fault is fixed, the seed passes, and `abort_sweep` in `make test` fails on the design without the fix and passes with it.
- A scrub read that returns double-bit words in several banks of one row counts once in CNT_ECC_FATAL and logs one SCRUBBER entry naming the lowest bank, as `doc/interface.rst` states, but no test plants two double-bit words in one row. `scrub_rows` plants one per row beside corrected banks.
- With the scrubber running, the random fault test bounds CNT_ECC_CORRECTED only for a single-bit dictionary fault, because a scrubber read counts through its write-back and the bank ports do not tell scrubber reads from job reads. CNT_ECC_FATAL is checked exactly.
- Verilator 5.052 never counts an arm of an if inside a function that ends in a return (seen on a small case), so 26 lines and 18 branches, mostly saturation in rounding functions, show as missed in `make coverage` even where they run. They are left in the figures, not excluded.
- Three branches look unreachable by reasoning but are not proved so and not removed: the else arms of the completion entry's request and data waits in `omp_completer.sv` (the entry never waits there) and the stop on a rising energy in `omp_seq.sv` (a guard behind the invariant that the residual energy never rises).
- No test aborts a dictionary load while it drains after a read error. `doc/interface.rst` gives ABORTED precedence, and the branch of `omp_dict_loader.sv` that takes it is not reached in `make coverage`.
- `watchdog_b2b` checks the 12.5 % watchdog margin on 64 back-to-back jobs of M=64, N=256, K=8, not on the target shape M=128, N=512, K=16.
- No test reads LOAD_STATUS or the slot state registers in the APB transfer right after a START. `load_refused` reads them 8 cycles later.
- `make formal` proves the ring fetch only to 24 cycles and the DMA read side only to 14 (the depths and why are in `doc/microarchitecture.rst`). Interleavings with two accepted jobs in the ring fetch, a full load buffer and loads of more than two bursts are checked in simulation only, and the load buffer's data is not proved because the proof treats its RAM macro as a black box. The cover steps that set the depths come from cover runs outside `make formal` and are not rechecked when the RTL changes.
- M04 is shown unobservable only to 24 cycles, by the ring fetch proof, and beyond that rests on the assertion `a_done_after_pilots_freed` in simulation. M10 is waived as equivalent by reasoning only (`dv/mutants/waivers.tsv`). M03, M15, M18 and M31 are proved equivalent by eqy (`dv/mutants/proofs.tsv`).
- The slot-ownership property is proved in the form the specification allows: no job offered or running uses a slot that a load has begun to write. A slot that a job uses still moves to LOADING at a load start, as `doc/interface.rst` requires.
- read_slang ties an undriven variable to x, so the `check -assert` of `make elab` cannot report one. Verilator's UNDRIVEN lint in `make lint` does.
- A job's result write starts only after the previous job's completion entry has its B response, so the writes of consecutive jobs never overlap on AXI, which `doc/interface.rst` allows. A slow completion response therefore delays the next result, and an error response to a completion write can never arrive while the next job's result is being written.
- Top-level directed tests run on one seed each. Smoke and random passed on simulator seeds 1 to 4 of every build in one earlier run outside CI, before the latest RTL changes.
- The cycle figure moved from 11,394 to 11,397 cycles a job with earlier RTL changes, and the three cycles have not been traced to a change.
- `omp_seq_fsm.sv` and `omp_ring_fetch.sv` are a little over 600 lines in all, with under 600 lines of logic each.
