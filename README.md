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

## Documents

- `doc/interface.rst`: ports, registers, memory layouts, statuses, ordering.
- `doc/numerics.rst`: the bit-exact arithmetic.
- `doc/microarchitecture.rst`: the contracts between the units.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `sw/omp_regs.h`: register header for software.

## Building and testing

The test command is:

```
make lint test coverage elab formal mutants-ci
```

`.ci/run` installs what the flow needs (zlib1g-dev with apt, NumPy and
softfloatpy with pip, for the user only, so an empty HOME works), runs
these six targets one after another and prints the wall time of each.

- `make lint` reads `rtl/omp.f` through `dv/lint/omp_lint_top.sv` and runs
  Verilator `--lint-only -Wall` (waivers with their reasons in
  `dv/lint/waivers.vlt`) and slang on all six builds.
- `make test` compiles the testbench (`dv/tb`, with the reference model of
  `dv/model` behind DPI) once per build. It runs every directed test, the
  random test on two seeds and the random fault test on two seeds on the
  default build, smoke and random on the other five builds, `capacity` and
  one random fault seed on the 32-lane build, and the unit testbenches of
  `dv/unit`. Every test checks each job against the model bit for bit,
  including its Q columns and the orthonormality bound, and a bank monitor
  fails any read of a dictionary word that no load has written since
  reset. A run passes when it exits with zero and reports no failed
  check. A run listed in `dv/known_failures.txt` is reported but does not
  fail the target.
- `make elab` reads each build into Yosys with read_slang, flattened, with
  the RAM macros as black boxes, and fails on a process left unlowered, a
  latch, a combinational loop, or an undriven or multiply driven net
  (`check -assert`).
- `make formal` runs the SymbiYosys proofs of `dv/formal` (what each one
  proves, its depth and why, are in `doc/microarchitecture.rst`). Every
  proof must end in PASS within its time limit.
- `make mutants-ci` applies every row of `dv/mutants/mutants.tsv` to a copy
  of the tree and runs its test. These are deliberate test bugs, never
  switches in the product. The rows of one testbench are compiled into one
  copy behind a run-time selector that exists only there, the copy must
  also pass unmutated, and a mutant run ends at its first failed check. A
  row that survives fails the target unless its eqy proof of equivalence
  (`dv/mutants/eqy/<id>.eqy`) passes or `dv/mutants/waivers.tsv` waives it.
  Row M23 left the table because its line went with the whole-slot fill,
  and M31 was drawn in its place. Row M21 left it because its line went
  with the lane squarers, and M32 was drawn in its place.

Outside CI:

- `make coverage` builds the default build again in `build/cov`,
  instrumented with `--coverage-line --coverage-user` and with the cover
  points of `dv/tb/omp_tb_cover.sv`, runs the default build's tests of
  `make test` on it, and prints line and branch coverage of the RTL per
  module and in total and every cover bin without a hit. It fails below
  90 % of lines or branches over `rtl/`, on an empty bin, on a missing data
  file, and on an exclusion in `dv/coverage/exclusions.txt` without a
  reason or without effect.
- `make fuzz-seeds` runs the random fault test and the random test of
  every build on 32 seeds (`FUZZ_SEEDS`, `FUZZ_FIRST_SEED`) and prints seeds
  run, jobs checked and failures per build.
- `make support` runs the 2,000-job support set on the RTL, `make crossing`
  the LS crossing sweep, `make load-beside-jobs` a load beside 64 target
  jobs, and `make study` the numerics study on the model.
- `make synth` synthesizes and times the default build, and
  `make -C syn synth-unit UNIT=<module> BUILD=<n>` one module.
- `make -C syn pnr UNIT=<module> BUILD=<n>` lays out one unit with the stock
  OpenROAD flow and checks the flow's reports (`syn/pnr_check.py`), and
  `make -C syn pnr` runs the unit list of `syn/Makefile`.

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
| random fault test and random test, seeds run | 29 runs: builds 0 to 2 on seeds 1 to 4 or 5, builds 3 and 4 on seed 1; 956 jobs checked; 2 failed (see known issues) | 32 seeds on every build | `make fuzz-seeds` |
| SymbiYosys proofs | 4 of 4 pass (SECDED exhaustive, completer unbounded, ring fetch to depth 24, DMA read side to depth 14) | every proof passes | `make formal` |

The RTL matched the reference model bit for bit (support, stop reason,
counts, energy, every coefficient and every Q column) in every job that
`make test` ran. The cycle figure rose from 11,397 to 11,445 cycles a job
when the lanes took over the correlation square: the last pass of each
search now waits three cycles for its SQUARE, 48 cycles a job at K=16.
The load-beside-jobs, 2,000-job support and crossing figures were measured
before that change and have not been rerun.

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

`make -C syn pnr UNIT=<module> BUILD=<n>` runs the stock flow to the end on
one unit, from `syn/config.mk` and `syn/constraint.sdc`, and
`syn/pnr_check.py` fails the run on a missing report, an unrouted net, a
router DRC violation, or negative setup or hold slack. Units past about
40,000 cells run at a smaller build: the adder and argmax trees and the
dictionary store at LANES=32 (build 1), the LS unit at K_MAX=8 (build 3).
No unit has finished layout yet (see the known issues).

## CI time

The last whole run of `.ci/run` on 8 cores, before `make formal`, the
random fault test and the burst tests joined CI, took 2,330 s (lint 41 s,
test 810 s, elab 606 s, mutants-ci 873 s). Since then a 128-lane build's
`make elab` fell from about 4.5 minutes to about 1 minute of Yosys, mutant
runs stop at their first failed check, and the eqy proofs of M03 and M31
use one partition per signal.

One run of `.ci/run` on a clean clone pinned to two cores
(`taskset -c 0,1`, so `nproc` gives 2), with other work on the remaining
six cores, took 130 s for `make lint`, 3,041 s for `make test`, about
220 s for `make elab` and 43 s for `make formal`. It was stopped in
`make mutants-ci`, which took 1,699 s pinned to two cores on an earlier
tree (before the lane and orthogonalizer changes). Added up, the run on
two cores comes to about 86 minutes, under the 120-minute limit but well
above the half-hour aim, which is for 8 cores, where the whole run has
not been timed.

## Known issues

- `make synth` has not finished on the default build in two attempts. In the first, Yosys took `omp_orth_lanes` past 8 GB and the kernel stopped it, and the rest of the block had mapped one module in 41 minutes on a machine loaded with simulations. After an RTL change that keeps each fold select inside one lane's own registers, the second attempt synthesized the rest of the block with both repeated modules as black boxes, but `omp_orth_lanes` was still in ABC after 60 minutes, beside other runs, when the run was stopped. The only whole-module figures are those of `omp_lane` above (12,889 cells, +803.7 ps worst setup slack at WC), so the block's cell count, area, macro count and worst slacks are not known, and no failing path of the whole block is known either.
- `omp_adder_tree` and `omp_argmax_tree` were last timed alone with 1,000 ps of input delay on ports that the lanes' flops drive. The SDC now gives them 100 ps, and they have not been rerun.
- `make pnr` has not completed on any unit. The DMA (build 0) and the 32-lane argmax tree reached detailed routing with +386.3 ps and +131.6 ps worst setup slack and +3.9 ps and +27.9 ps worst hold slack after global routing, but on a trial SDC that took port delays from a flop's clock arrival, as the committed SDC now does. The job manager reached placement only, and the sequencer, orthogonalizer, dictionary store, LS unit, lane and adder tree were not laid out. The machine was shared with simulations and syntheses, and the port-delay rule that clock tree synthesis needs came late.
- The check of `make pnr` reports the worst slack over both corners, because the flow's reports hold the worst path of all corners, not setup at WC and hold at BC apart.
- `make netlist-sim` is not written. There is no whole-top netlist yet, and the testbench (classes, DPI model) cannot run on ASAP7's UDP cell models in Verilator, so a smoke test on the netlist needs Verilator-readable cell models or a separate Icarus testbench.
- `make coverage` has produced no figures yet. The instrumented default build had not finished compiling after 147 minutes on a loaded machine with the testbench instrumented too, nor after 50 minutes on six cores with only the RTL and the cover module instrumented (`dv/coverage/tb_off.vlt`), so the line, branch and cover-bin figures are not known, no exclusion is written, and the target is not in CI. The cover points of `dv/tb/omp_tb_cover.sv` and the tests `full_ring`, `lone_write_errors`, `watchdog_prefetched` and `slot_events` were written for it.
- The whole CI run has not been timed on 8 cores since `make formal` and the new tests joined it, and the two-core run above was stopped before `make mutants-ci`, so the two-core figure is a sum of parts. `make test` alone takes about 51 minutes on two cores. The eqy proof of M15 (8,062 partitions) took about 28 minutes on one core of a loaded machine, and is the longest single step of `make mutants-ci` (its time-out is an hour).
- The random fault test was run on 29 of the 192 seed runs that `make fuzz-seeds` asks for, because compiles and runs were slow on the shared machine. Build 3 seed 1 (an unoptimized 128-lane build) hit the 1,200 s wall-clock limit there. Build 1 seed 4 tripped the orthogonalizer assertion `a_prod_with_write_back`, because a kill let the orthogonalizer write back a product of a squashed lane op. That fault is fixed, the seed passes, and `abort_sweep` in `make test` fails on the design without the fix and passes with it.
- A double-bit dictionary word that lies below another flagged bank of its row is read twice in one scrub step and counted once in CNT_ECC_FATAL, where `doc/interface.rst` counts every row read. The random fault test therefore only bounds the dictionary ECC counters in rounds where the scrubber runs.
- `make formal` proves the ring fetch only to 24 cycles and the DMA read side only to 14 (the depths and why are in `doc/microarchitecture.rst`). Interleavings with two accepted jobs in the ring fetch, a full load buffer and loads of more than two bursts are checked in simulation only, and the load buffer's data is not proved because the proof treats its RAM macro as a black box.
- M04 is shown unobservable only to 24 cycles, by the ring fetch proof, and beyond that rests on the assertion `a_done_after_pilots_freed` in simulation. M10 is waived as equivalent by reasoning only (`dv/mutants/waivers.tsv`). M03, M15, M18 and M31 are proved equivalent by eqy (`dv/mutants/proofs.tsv`).
- The slot-ownership property is proved in the form the specification allows: no job offered or running uses a slot that a load has begun to write. A slot that a job uses still moves to LOADING at a load start, as `doc/interface.rst` requires.
- read_slang ties an undriven variable to x, so the `check -assert` of `make elab` cannot report one. Verilator's UNDRIVEN lint in `make lint` does.
- A job's result write starts only after the previous job's completion entry has its B response, so the writes of consecutive jobs never overlap on AXI, which `doc/interface.rst` allows. A slow completion response therefore delays the next result.
- Top-level directed tests run on one seed each. Smoke and random passed on simulator seeds 1 to 4 of every build in one earlier run outside CI, before the latest RTL changes.
- The cycle figure moved from 11,394 to 11,397 cycles a job with earlier RTL changes, and the three cycles have not been traced to a change.
- `omp_seq_fsm.sv` and `omp_ring_fetch.sv` are a little over 600 lines in all, with under 600 lines of logic each.
