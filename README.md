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

## Release status

The RTL and its testbench hold every feature above, in the default build
and in the five other builds that the tests run (LANES 32 and 64, K_MAX 8
and 64, M_MAX 64), and every run of `make test` passes. We know of no case
that corrupts a result, a completion or a register, and none that hangs
the block: every fault that the tests inject is reported against the job
that hit it, and the next job is read within the 2,000-cycle bound. The
figures below each name the make target that measured them.

On this RTL:

- `omp_job_mgr` and `omp_seq` pass `make pnr` (see Layout).
- The ring pointer rules (`doc/interface.rst`, PSLVERR and same-cycle
  rules) are exercised by `tail_behind_read` (`make test`, build 1), which
  sweeps SQ_TAIL and CQ_HEAD writes cycle by cycle over the start and the
  end of a descriptor read, and proved by the ring fetch proof
  (`make formal`), whose host writes SQ_TAIL and CQ_HEAD in either
  direction.
- A kill's drain, which waits for a pivot result still owed
  (`doc/microarchitecture.rst`, Kills), is exercised by `kill_in_pivot`
  (`make test`, build 1), which sweeps an ABORT and the watchdog limit
  cycle by cycle over a small job's pivot tests, alone and behind a long
  back substitution.

Every directed test runs in `make test`, on one build and one seed each,
under the job rules' AXI port monitor, including the tests that found the
faults of the last two releases.

Release 1.0 still waits on its physical view and on two checks of this
RTL:

- `make pnr` has not routed the orthogonalizer at LANES=32 on the RTL
  with the pipelined broadcast row, the argmax tree at the default build
  (stopped by hand in detailed routing, so not one of its two attempts),
  `omp_ls` without its binary32 units, the store's load writer or the
  rest of the store.
- `make fuzz-seeds` last ran on the RTL before the broadcast change and
  the fixes of the last two releases.

`make synth` last ran on an earlier RTL, which differs from this one only
in the job manager and the sequencer; both pass `make pnr` on this RTL.
`make netlist-sim` has passed both its checks, reset from X and the smoke
job, on the 32-lane netlist of the whole top of the RTL before the
broadcast change. These items, and every other open item, are in the
known issues with their reasons.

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

`.ci/run` checks that the tools are on PATH (Verilator, slang, Yosys with
yosys-abc and yosys-smtbmc, SymbiYosys, eqy, their solvers and timeout),
installs what the targets need (zlib1g-dev, and python3-pip where Python
has none, with apt, NumPy and softfloatpy 1.2.3.post1 with pip for the
user only, so an empty HOME works), runs these six targets one after
another with
`JOBS` set to the cores it is given, and prints the cores and the wall
time of each target. A plain `make test` or `make model-test` needs
softfloatpy installed first, because the LS unit's test and the model test
check against it.

| target | reads | runs |
|---|---|---|
| `make lint` | `rtl/omp.f` through `dv/lint/omp_lint_top.sv`, `dv/lint/waivers.vlt`, `dv/lint/slang.f` | Verilator `--lint-only -Wall` and slang `-Wextra -Werror` on each of the six builds, so any warning fails |
| `make test` | `rtl/omp.f`, `dv/tb`, `dv/model`, `dv/unit`, `dv/tests/cases`, `dv/known_failures.txt` | one testbench per build, 145 top-level runs, and the unit testbenches (correlation array on builds 0 to 2, LS unit on builds 0, 3 and 4, and the binary32 units) |
| `make coverage` | the coverage data that the default build's runs of `make test` leave beside their logs, `dv/coverage/exclusions.txt` | a merge and the report, after running any default-build run that is missing or older than its testbench |
| `make elab` | `rtl/omp.f`, `dv/lint/omp_lint_top.sv` for builds 1 to 5, `syn/models/fake*.v` | Yosys `read_slang` of each build, flattened, then `check -assert` and a latch count, two builds at a time |
| `make formal` | `dv/formal/*.sby` | the five SymbiYosys proofs, two at a time, 600 s each at most |
| `make mutants-ci` | `dv/mutants/mutants.tsv`, `waivers.tsv`, `proofs.tsv`, `eqy/*.eqy` | one copy of the tree per testbench with its rows behind a selector, their runs, and the eqy proofs of M03, M15, M18, M31 and M39 |

- `make test` runs every directed test, the random test on two seeds and
  the random fault test on two seeds on the default build (74 runs), smoke
  and random on the other five builds, and on the 32-lane build
  `capacity`, one random fault seed, the host-rule tests (17, registers,
  loads, the error log, the interrupt and the scrubber), the job-rule
  tests (24, jobs, rings, DMA and AXI), the sweep, lane-square,
  renormalization, Q scale shift, hand-off and pivot-kill tests, and the
  probes `load_stream_trickle`, `slow_completion_watchdog`,
  `scrub_count_beside_jobs` and `full_scale_search` (62 runs). Each probe
  runs on the one of seeds 1 to 3 that kept its case in the fewest
  cycles: seed 2 for the four on the 32-lane build and seed 3 for
  `result_write_splits`. The probe
  `result_write_splits` runs on the 64-atom build (build 4), because only
  its results reach the 64-beat burst split. The default, 32-lane and
  64-atom builds are compiled with the optimizer. Every test checks each job against the model bit for
  bit, including its Q columns and the orthonormality bound, a bank
  monitor fails any read of a dictionary word that no load has written
  since reset, and the job rules' AXI port monitor checks the manager
  port in every run and, at the end of each test, that every ring index
  was read once for each time it was submitted. A run passes when it exits with zero and reports no
  failed check. A run listed in `dv/known_failures.txt` is reported but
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
  loop, or an undriven or multiply driven net. Undriven variables are left
  to `make lint` (see the known issues).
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
  went with the lane squarers, and M32 was drawn in its place. Rows whose
  lines moved follow them, with the old and new text unchanged. M33 to M37
  were drawn later from the lines written since the table in the store's
  per-bank controls, the scrubber's interval, the load registers and the
  error interrupt (`draw.py --lines` with `--since`), and
  `dv/mutants/draws.tsv` keeps each such draw's commit, seed, options and
  candidate lines. M38 to M42 were drawn the same way from the
  orthogonalizer's lines written since the table: the slice's fold
  write-back and renormalization, the lanes' group copies and
  renormalization sweep, and the per-group broadcast row select (M42,
  caught by `broadcast_row`). The slice's operand select has no line that
  an operator of `draw.py` can change, so its draw is recorded with no row.
  M40 and M41 fall on the shared sweep, which only the assertions read, so
  only the assertions that compare it with the group copies catch them.

Outside CI:

- `make fuzz-seeds` runs the random fault test and the random test of
  every build on 32 seeds (`FUZZ_SEEDS`, `FUZZ_FIRST_SEED`, `FUZZ_BUILDS`)
  and prints seeds run, jobs checked, failures and the longest run per
  build. It compiles plain optimized testbenches of its own in
  `build/tb_fuzz`, and counts a run that passes its wall-clock limit as
  failed.
- `make support` runs the 2,000-job support set on the RTL, `make crossing`
  the LS crossing sweep, `make load-beside-jobs` a load beside 64 target
  jobs, `make study` the numerics study on the model, and `make model-test`
  checks the C++ model against SoftFloat, against a Python version of
  `doc/numerics.rst` on 300 random jobs, and against the committed corner,
  gauss and delay case files. The first
  three take `COV_FLAGS= TB_DIR=build/tb_plain` to run on a plain build.
- `make synth` synthesizes and times the default build,
  `make -C syn synth-linked BUILD=1` writes the 32-lane netlist of the whole
  top, and `make -C syn synth-unit UNIT=<module> BUILD=<n>` synthesizes one
  module.
- `make -C syn pnr UNIT=<module> BUILD=<n>` lays out one unit with the stock
  OpenROAD flow and checks the flow's reports (`syn/pnr_check.py`), and
  `make pnr` runs the unit list of `syn/Makefile`.
- `make netlist-sim` runs the netlist checks described below, and
  `make -C syn ram-check` runs the RAM wrappers in their synthesis view on
  the macro models against a plain array in Icarus.
- `make host-rules` and `make job-rules` run the rule tests of `make test`
  one after another and print PASS, KNOWN or FAIL for each, and
  `make job-rules-monitored` reruns `random`, `backpressure`,
  `axi_error_matrix` and `fuzz` on the 32-lane build. `make run-<build>-<test>`
  runs one test of `make test`.
- `make kill-in-pivot-full` runs `kill_in_pivot` with its sweep behind a
  long back substitution over the whole of the killed job's run, where
  `make test` sweeps only 32 cycles around the earlier job's result write
  (about 40 minutes, on the plain optimized 32-lane testbench of
  `make fuzz-seeds`).
- The flow runs from `FLOW_HOME` (`/opt/orfs/flow` unless set), with
  OpenROAD, OpenSTA (`sta`), Yosys and Icarus on PATH.
- The case files of `dv/tests/cases/fp32` and `dv/tests/cases/ls` are
  written by `dv/unit/ls/gen_fp32_vectors.py`, and the `.dict` and `.jobs`
  files by the scripts of `dv/scripts` that each one names on its first
  line. The LS unit's test checks that the first two still match
  their script. `rtl/omp_rsqrt_table.sv` is written by
  `rtl/gen/gen_rsqrt_table.py`, and the LS unit's test checks that it
  still matches.

## Measured results

Every figure below names the make target that measured it. Targets are the
requirements' figures.

| quantity | measured | target | make target |
|---|---|---|---|
| cycles per job, M=128 N=512 K=16, 64 back-to-back jobs, read latency 100 to 300, ready withheld a quarter of cycles, LANES=128 | 11,461 | at most 12,500 | `make test` (`cycle_target`, build 0) |
| support identical to double-precision OMP, 2,000 noiseless 8-atom jobs, M=128 N=512, four Gaussian dictionaries, on the RTL before the broadcast change | 2,000 of 2,000 (100 %), no misses | at least 98 % | `make support` |
| the same, 16-job subset in CI | 16 of 16 | at least 98 % | `make test` (`support`, build 0) |
| LS crossing point, off-grid delay channels, M=64 N=256, 6 paths, K=16, on the RTL before the broadcast change | 35.66 dB, double precision 35.66 dB | within 1 dB | `make crossing` |
| LS crossing point, M=128 N=512, on the reference model | 38.47 dB, double precision 38.47 dB | within 1 dB | `make study` |
| worst Q orthonormality error, near-parallel stress columns at the reset pivot threshold, on the model | 1.23e-3 | 2^-9 (1.95e-3), from `doc/numerics.rst` | `make study` |
| next job read after the last response of a failed job, worst case | 52 cycles | at most 2,000 | `make test` (`axi_error_matrix`) |
| next descriptor read after an abort while a load streams | 41 cycles | at most 2,000 | `make test` (`abort_during_load`) |
| next job read after an AXI error inside a pilot or result burst, worst case | 37 cycles | at most 2,000 | `make test` (`burst_pilot_errors`, `burst_write_errors`) |
| 128 x 512 load from start to LOAD_DONE beside 64 back-to-back target jobs, on the RTL before the broadcast change | 45,819 cycles, the jobs at 11,444 cycles per job | none | `make load-beside-jobs` |
| watchdog limit 12.5 % above one job's own run, 64 back-to-back jobs of M=64 N=256 K=8, and of M=128 N=512 K=16 | no expiry in either | no expiry | `make test` (`watchdog_b2b`, `watchdog_b2b_target`) |
| line coverage of `rtl/`, default build | 98.7 % (3,455 of 3,500) | at least 90 % | `make coverage` |
| branch coverage of `rtl/`, default build | 97.3 % (1,421 of 1,460) | at least 90 % | `make coverage` |
| cover bins of `dv/tb/omp_tb_cover.sv` | 90 of 90 hit | every bin | `make coverage` |
| SymbiYosys proofs | 5 of 5 pass (SECDED exhaustive, completer unbounded, DMA write side unbounded for requests of up to 8 beats, ring fetch to depth 28, DMA read side to depth 14) | every proof passes | `make formal` |
| mutants | 40 rows: 33 killed, 5 proved equivalent by eqy, 2 waived | every row killed, proved or waived, at most two waived | `make mutants-ci` |
| random fault test and random test, 32 seeds each on every build | 384 runs on the RTL before the broadcast change and the fixes of the last two releases, 13,973 jobs checked, 0 failed, longest run 173 s (build 4) against the 1,200 s limit | 32 seeds on every build | `make fuzz-seeds` |

The RTL matched the reference model bit for bit (support, stop reason,
counts, energy, every coefficient and every Q column) in every job that
`make test` ran. The broadcast change added one cycle after E0 and one
after each update program that a search follows, 16 cycles a job at the
target point. The support, crossing and load-beside-jobs figures were
measured on the previous release's RTL with a plain default build and
have not been rerun on this one, and the study runs on the model alone.

The coverage and mutant figures come from the two-core CI runs below. Ten
rules of `dv/coverage/exclusions.txt` take out 19 points, each with its reason
(elaboration-time functions, state defaults that no reachable state takes,
arms that need more folds than the default build has, and a flag that only
feeds assertions). The missed lines and branches are listed in
`build/tb/coverage/missed.txt` after each run.

## Synthesis

`make synth` synthesizes the default build (LANES=128, K_MAX=32,
M_MAX=256, N_MAX=1,024) with the stock OpenROAD flow on ASAP7 at 400 MHz
and times it before placement at the slow (WC) and fast (BC) corners. The
two modules that repeat once per lane, `omp_lane` and `omp_orth_slice`,
are synthesized once each and timed alone against the unit delays of
`syn/constraint.sdc`, and OpenSTA's `write_timing_model` extracts a
Liberty model of each per corner. The rest of the block, the shell, is
synthesized with both as black boxes and timed in OpenSTA with the models
in their place. Every instance of a repeated module must take the build's
`Cfg` or no parameter, and `syn/netlist.py` checks this on the shell's
black boxes before the run goes on.

The report gives the whole block's cells, area and macros as the shell's
own figures plus each repeated module's figures times its instances, the
worst setup slack at WC and hold slack at BC for register-to-register,
input-to-register and register-to-output paths, and the worst paths. A
path inside a repeated module is timed only in that module's own run, so
the block's register-to-register slack is the worst of the block run and
those runs. The models do not follow changes of slew or load as a linked
netlist would. Only data pins are timed, because the synchronized reset is
one unbuffered net before placement, and no net is buffered before
placement.

Each report, unit or block, also lists the worst register-to-register
path of each start point at WC for setup and at BC for hold, with its end
point, slack and number of failing endpoints, giving every failing start
point or the 20 worst where fewer fail. OpenSTA times each register, macro
or module model alone with `find_timing_paths -from`, in the order of the
slack on its output pins, which bounds every path from it, and a section's
worst slack and failing endpoints must agree with those of the whole
register-to-register group. The block's list merges the block run's with
each repeated module's own, where a module's start point stands for all
its instances. A missing report section, a start point section without a
row where register-to-register paths exist, one that disagrees with its
group, or one whose search stopped at 5,000 registers fails the target,
and `make -C syn check-report REPORT=<report> [BLOCK_REPORT=1]` runs the
same checks on a report by hand.

| module | cells | area | worst setup slack, WC (reg-to-reg / in-to-reg / reg-to-out) | worst hold slack, BC (same order) | make target |
|---|---|---|---|---|---|
| `omp_lane` | 12,889 | 1,520.3 um^2 | +803.7 / +1,925.6 / +863.8 ps | +30.8 / +10.0 / +18.5 ps | `make -C syn synth-repeated-omp_lane` |
| `omp_orth_slice` | 7,381 | 827.1 um^2 | +1,465.3 / +932.2 / +1,803.6 ps | +49.0 / +23.2 / +23.2 ps | `make -C syn synth-repeated-omp_orth_slice` |
| whole block: shell, 128 lanes, 128 slices | 3,120,675 | 371,610.9 um^2 of standard cells, 465,080.7 um^2 in 161 macros | +667.1 / +685.1 / +1,201.1 ps | -2.3 / +22.9 / +18.5 ps | `make synth` |

The shell holds 526,115 cells (71,143.7 um^2) and the 161 macros: the
128 dictionary banks (`fakeram7_2048x39`), 21 of `fakeram7_64x256`, 9 of
`fakeram7_256x32` and 3 of `fakeregfile_128x64`, 7,863 cells more than
in the run before the group copies. `make synth` took 56 minutes
(the shell's synthesis 46 of them, in at most 1.7 GB), beside
simulations of other work and, for its last 23 minutes, a `.ci/run` on six
of the eight cores, so that time is not a figure of record. Its reports
were then made again with the start point sections (12 minutes, the
netlists unchanged).

No register-to-register path fails at WC. The worst, +667.1 ps, runs from
the Q write flag in `omp_orth_lanes` to the address pins of the Q store's
21 macros, and the 20 worst start points that follow lie in the lanes'
products into the adder tree, the adder tree itself and the sequencer's
lane op register. The renormalization shift and every other broadcast
into the slices now come from one flop per group of eight slices, and none
is among the 20. The run before the group copies failed at -1,898.4 ps on
661 endpoints, all on the shift's broadcast to the 128 slices.

The hold slack of -2.3 ps at BC lies on 1,280 paths, one from each
per-bank address register of the dictionary store straight into its bank
macro's address pin, and these are the only failing start points. A
placed and routed bank (`make -C syn pnr UNIT=omp_ram_sp BUILD=1`) has
+7.6 ps of hold slack at BC after its hold repair, and the split store's
placement +35.4 ps on the store's side of the bank address ports with an
ideal clock. The whole store has not been routed, so the figure across
the two after clock tree synthesis is not known (see the known issues).

## Layout

The block is laid out unit by unit with the stock flow, from one
`syn/config.mk` and one `syn/constraint.sdc`, with a unit's own floorplan
and settings in `syn/units/<module>.mk`. `make pnr` runs every unit of the
list in `syn/Makefile`, and `make -C syn pnr UNIT=<module> BUILD=<n>` runs
one. `syn/pnr_check.py` reads the flow's reports and fails the run on a
missing report, an unrouted net, a router DRC violation, or negative setup
or hold slack. The clock is 400 MHz at the slow (WC) and fast (BC)
corners, and every port has its own minimum and maximum delay, each with
its reason in the SDC.

Units past about 40,000 cells run at the smallest build that keeps their
structure, or in pieces:

- The adder tree runs at LANES=32 (build 1). The job manager, DMA, lane,
  argmax tree (32,801 cells) and sequencer run at the default build. The
  argmax tree's 4,782 pins do not fit the edge of a die at 40 %
  utilization, so `syn/units/omp_argmax_tree.mk` draws its default-build
  die at 28 %.
- The orthogonalizer runs at LANES=32 with its 32 slices as hard macros.
  Its shared logic is 37,822 cells there, and was 88,749 at the default
  build before the group copies (`make -C syn synth-unit UNIT=omp_orth
  BUILD=<n>` with the slice as a black box).
  `make -C syn pnr UNIT=omp_orth BUILD=1` first lays out and checks
  `omp_orth_slice` at the same build, with its routes on M2 to M5
  and its power grid ending in M5 pins (`syn/units/omp_orth_slice.mk`), so
  the orthogonalizer's M6 straps reach it and its routes pass over it. The
  flow's `generate_abstract` then gives the slice's LEF and one Liberty
  model per corner, and `syn/units/omp_orth_macros.tcl` places the slices
  in rows of 8, half below and half above a band that holds the Q store
  and pilot RAMs.
- The dictionary store runs at LANES=32 in three pieces, because whole
  (65,354 cells at synthesis, 128 bank macros on a 925 x 737 um die, and
  94,428 tap and end cells after placement) its routing would need more
  memory than the machine's 24 GB. A bank (`omp_ram_sp` at the build's
  bank depth, four `fakeram7_2048x39`) and the load writer
  (`omp_dict_loader`) are laid out alone. The rest of the store is
  synthesized under the variant `build1_split` with both as black boxes,
  whose pins become ports named `<instance>__<pin>`, and its 6,383 pins
  take a die drawn at 18 %. The SDC allows 500 ps for the route between a
  bank and the store's middle channel: the store delivers a bank's inputs
  by 900 ps and takes its read data, which the bank has out by 700 ps, at
  1,200 ps. The load writer takes its inputs at 700 ps (its write grant at
  900 ps) and hands its outputs over by 400 ps, its DMA outputs by
  1,000 ps. `VARIANT=build1` still lays out the whole store around
  `syn/units/omp_dict_store_floorplan.tcl`.
- The LS unit still has 54,887 cells at K_MAX=8, so it is laid out in four
  pieces. Its converter (`omp_fp32_from_int`), FMA (`omp_fp32_fma`) and
  reciprocal square root (`omp_fp32_rsqrt`) are laid out alone, once for
  all their instances. The rest, `omp_ls` at K_MAX=8 (build 3), is
  synthesized under the variant `build3_split` with the three as black
  boxes, and every pin of theirs becomes a port named `<instance>__<pin>`.
  The SDC splits the period on each such pin: the LS unit drives an FMA
  input by 600 ps, a converter input by 1,000 ps and a square-root input
  by 1,300 ps, and each unit hands its flop outputs over by 500 ps.

| unit | build | cells | area | macros | utilization | worst setup slack, WC | worst hold slack, BC | DRC | make target |
|---|---|---|---|---|---|---|---|---|---|
| `omp_dma` | 0 | 14,460 | 2,702.3 um^2 | 3 | 43.1 % | +868.7 ps | at least +4.9 ps | 0 | `make -C syn pnr UNIT=omp_dma BUILD=0` |
| `omp_lane` | 0 | 13,251 | 1,525.1 um^2 | 0 | 40.2 % | +383.8 ps | at least +9.1 ps | 0 | `make -C syn pnr UNIT=omp_lane BUILD=0` |
| `omp_adder_tree` | 1 | 17,486 | 2,235.1 um^2 | 0 | 44.9 % | +1,141.2 ps | at least +7.4 ps | 0 | `make -C syn pnr UNIT=omp_adder_tree BUILD=1` |
| `omp_argmax_tree` | 1 | 10,085 | 1,119.0 um^2 | 0 | 44.2 % | +1,033.3 ps | +12.8 ps | 0 | `make -C syn pnr UNIT=omp_argmax_tree BUILD=1` |
| `omp_job_mgr` | 0 | 34,790 | 4,394.5 um^2 | 0 | 43.2 % | +272.1 ps | at least +6.9 ps | 0 | `make -C syn pnr UNIT=omp_job_mgr BUILD=0` |
| `omp_seq` | 0 | 27,929 | 3,459.7 um^2 | 0 | 42.2 % | +386.3 ps | at least +0.0 ps | 0 | `make -C syn pnr UNIT=omp_seq BUILD=0` |
| `omp_orth_slice` | 0 | 7,819 | 848.3 um^2 | 0 | 41.2 % | +543.2 ps | +33.6 ps | 0 | `make -C syn pnr UNIT=omp_orth_slice BUILD=0` |
| `omp_orth_slice` | 1 | 13,314 | 1,492.6 um^2 | 0 | 40.7 % | +295.3 ps | +31.0 ps | 0 | `make -C syn pnr UNIT=omp_orth_slice BUILD=1` |
| `omp_fp32_from_int` | 0 | 2,318 | 256.9 um^2 | 0 | 41.3 % | +363.5 ps | at least +12.2 ps | 0 | `make -C syn pnr UNIT=omp_fp32_from_int BUILD=0` |
| `omp_fp32_fma` | 0 | 7,744 | 930.1 um^2 | 0 | 41.0 % | +368.6 ps | at least +5.1 ps | 0 | `make -C syn pnr UNIT=omp_fp32_fma BUILD=0` |
| `omp_fp32_rsqrt` | 0 | 8,479 | 1,029.5 um^2 | 0 | 40.8 % | +274.3 ps | at least +9.7 ps | 0 | `make -C syn pnr UNIT=omp_fp32_rsqrt BUILD=0` |
| `omp_ls` without its binary32 units | 3 | 28,243 at synthesis | - | 0 | 40.1 % | +293.0 ps after placement | +0.0 ps after placement | not routed | `make -C syn pnr UNIT=omp_ls BUILD=3` |
| `omp_argmax_tree` | 0 | 32,801 at synthesis | - | 0 | 28 % | +888.9 ps after clock tree synthesis | - | stopped by hand in detailed routing | `make -C syn pnr UNIT=omp_argmax_tree BUILD=0` |
| `omp_orth` with 32 slice macros | 1 | 37,822 at synthesis | 149,000 um^2 with its macros | 38 | 64 % with its macros | -142.7 ps after clock tree synthesis, 34 endpoints | +0.0 ps after hold repair | globally routed only | `make -C syn pnr UNIT=omp_orth BUILD=1` |
| `omp_ram_sp` (store bank) | 1 | 3,269 | 13,692.8 um^2 with its macros | 4 | 40.4 % | +180.6 ps | +7.6 ps | 0 | `make -C syn pnr UNIT=omp_ram_sp BUILD=1` |
| `omp_dict_loader` | 1 | 18,192 at synthesis | 2,745.7 um^2 | 0 | - | +218.7 ps at synthesis | - | not laid out | `make -C syn pnr UNIT=omp_dict_loader BUILD=1` |
| `omp_dict_store` without its banks and load writer | 1 | 37,188 at synthesis, 41,426 after placement | 4,787.8 um^2 at synthesis | 0 | 18.6 % | +103.1 ps after placement | +0.0 ps after placement | not routed | `make -C syn pnr UNIT=omp_dict_store BUILD=1` |

The flow's finish report gives the worst path of each path group over
both corners. Where a unit's worst hold path lies at WC, its BC hold slack
is only known to be at least that figure. Figures after placement come
from runs through detailed placement only, with ideal clocks. The job
manager, the sequencer, the slice at builds 0 and 1 and the reciprocal
square root took 36, 30, 31, 63 and 10 minutes of flow steps, in at most
11.4 GB, 9.2 GB, 4.2 GB, 6.1 GB and 4.9 GB. The slice at build 1 ran
with 7 threads, the others with 6.

- The job manager and the sequencer were laid out on this release's
  RTL, each with the machine to itself apart from small simulations of
  other work. No ECO was needed, and no ECO or metal-change script is
  kept.
- The slice's build-0 row comes from a run with the full metal stack,
  before `syn/units/omp_orth_slice.mk` kept the slice on M2 to M5 for its
  use as a macro. Its build-1 row is the run that the orthogonalizer's
  layout uses, on M2 to M5.
- The orthogonalizer's row comes from a run of the committed floorplan
  (8 columns, slices above and below the band) on the RTL with the group
  copies, stopped by hand after global routing to land this release, so
  it is not one of its two attempts. After detailed placement, with an
  ideal clock, its worst setup slack was -10.4 ps. After clock tree
  synthesis and repair it was -142.7 ps on 34 endpoints. A timing query
  of that database in OpenROAD, without wire parasitics, puts 33 of them
  on the broadcast row register (`row_q`) and one on a slice's `fold_i`
  pin (-0.1 ps). The row path runs from the row select ports through
  every slice's `row_fold_i` to `row_o` arc (599 ps inside the slice) and
  the LANES:1 select. Its worst register-to-register path, from a copy of
  `renorm` into a slice, had +99.2 ps. Hold was repaired with 2,686
  buffers to +0.0 ps. Global routing cleared its overflow in 18 extra
  iterations (441 spots after 5, 55 after 10, 1 after 15) and routed all
  68,208 nets in 43 minutes. The run was stopped in the repair that
  follows global routing, 137 minutes after its start, with 7 threads.
  An earlier run, before the group copies, reached -174.3 ps after clock
  tree synthesis, on the write-back fold broadcast into a far slice, and
  its reports were not kept.
- The orthogonalizer's row comes from the RTL before the pipelined
  broadcast row and the group copies of every slice input. Its next run
  is on this release's RTL.
- The argmax tree at the default build ran on a die drawn at 28 %, with 4
  threads, beside simulations of other work. It was placed in 22 minutes,
  had +888.9 ps of setup slack after clock tree synthesis (27 minutes)
  and finished global routing without overflow (21 minutes). Detailed
  routing left 5,127 violations after its first pass (41 minutes) and had
  9,182 a few minutes into the next, at 11.5 GB with the machine's memory
  exhausted, when it was stopped by hand 2 hours after its start. It is
  not one of its two attempts.
- The store's bank was laid out with 2 threads in 21 minutes of flow
  steps, in at most 4.7 GB. The rest of the store was placed with 2
  threads and an ideal clock in 14 minutes, in 1.1 GB, and global
  placement's congestion mode stopped at 1.17 without reaching its
  target. Its hold figure is on wires from port
  to port (the load writer's DMA request and descriptor), whose two port
  delays share one reference. The bank address ports pass at +593.4 ps
  setup and +35.4 ps hold on the store's side.
- The hold figure of `omp_ls` without its binary32 units after placement,
  +0.0 ps, is on a wire from `op_i` straight to a converter pin. The
  sequencer's +0.0 ps hold path is likewise a wire from one port to
  another (`orth_stat_i` to `qstore_ecc_o`, at WC), whose two port delays
  share one reference. Its worst register-to-register hold path at BC has
  +26.2 ps.

## Netlist simulation

`make netlist-sim` runs two checks, outside CI, on the synthesized netlist
of the 32-lane build (build 1, the smallest datapath that the
specification lists). The netlist is the whole top if
`make -C syn synth-unit UNIT=omp_top BUILD=1` wrote one, and otherwise the
shell linked with the `omp_lane` and `omp_orth_slice` netlists by
`make -C syn synth-linked BUILD=1`, which fails on a module defined twice
or never defined. A missing netlist fails the target.

| check | simulator | passes when |
|---|---|---|
| `netlist-reset` | Icarus with the ASAP7 `*RVT*.v` and `empty.v` cell models and the RAM models of `syn/models` | every flop and RAM word starts at X, the bus inputs stay idle, and for 8 cycles in reset and 200 after its release AWVALID, WVALID, BREADY, ARVALID, RREADY, PREADY, PSLVERR and `irq_o` are 0 or 1 at every falling edge, all but PSLVERR 0 in reset |
| `netlist-smoke` | Verilator, the `dv/tb` testbench built with `OMP_NETLIST` | the smoke job, its dictionary loaded through the DMA, matches the reference model as in RTL simulation |

For Verilator, `dv/netlist/cell_functions.py` writes every standard cell
of the netlist as its Liberty function from the RVT libraries, in place
and with the hierarchy kept, and fails on a cell it cannot write (a clock
gate, for example). `omp_lane` and `omp_orth_slice` are
hierarchical blocks (`dv/netlist/netlist.vlt`), so Verilator compiles each
once for all its instances, and DFG and module inlining are off, because
on a gate netlist they cost the compile most of its time and memory. The
`OMP_NETLIST` build leaves out the bank monitor, the fault injection and
the Q capture, which reach into the design by hierarchical names.

Both checks passed on the 32-lane linked netlist of this release's RTL
(302,059 cells, counting `omp_lane` and `omp_orth_slice` once each). The
smoke job took 5,718 cycles, as many as on the RTL (`make run-1-smoke`).
In an earlier run on the RTL before the five fixes under Release status,
the smoke run failed 21 of its 84 checks with the D input of one operand
flop of `omp_lane` inverted in a copy of the rewritten netlist. The
memory figures are of the largest single process. The three steps ran one
after another beside a layout of the orthogonalizer's slice, which held
7 threads, so their wall times are longer than on an idle machine.

| step | result | wall time | peak memory | make target |
|---|---|---|---|---|
| linked netlist | written | 21.0 minutes | 0.85 GB | `make -C syn synth-linked BUILD=1` |
| reset from X, Icarus | 1,664 checks passed, 0 failed | 241 s with the compile | 10.3 GB | `make netlist-reset` |
| smoke job, Verilator | 84 checks passed, 0 failed, the job 5,718 cycles from doorbell to interrupt | 739 s, of which 635 s compile at `JOBS=2` | 2.3 GB | `make netlist-smoke` |

## CI time

Each figure is the wall time that `.ci/run` printed for a clean clone with
an empty HOME.

| target | 2 cores (`taskset -c 0,1`), this release | 6 cores (`taskset -c 2-7`), the previous release |
|---|---|---|
| `make lint` | 84 s | 52 s |
| `make test` | 2,409 s | 2,427 s |
| `make coverage` | 1 s | 2 s |
| `make elab` | 65 s | 112 s |
| `make formal` | 35 s | 49 s |
| `make mutants-ci` | 572 s | 345 s |
| all | 3,166 s (53 minutes) | 2,987 s (50 minutes) |

The two-core run had the machine to itself but for one simulation of
`make kill-in-pivot-full` on two other cores. It passed lint, test,
coverage, elab and formal, with 145 top-level runs, and `make mutants-ci`
failed there on one row whose line had moved (M02). After the table
followed that line, `make mutants-ci` alone on a new clean clone, pinned
to the same two cores, passed all 40 rows in 572 s, the figure in the
table. The full `.ci/run` was not repeated after that change to the
table.

The runs of `make test` add up to 2,874 s: 2,167 s on the default build
and 306 s on the 32-lane build, which is now compiled with the optimizer
(2,214 s in the previous release without it). Most of the time goes to
compiling the testbenches: the default build's C++ takes about 14
CPU-minutes and the correlation array's unit testbench about 7 per build.
`watchdog_b2b_target` (296 s) and `cycle_target` (283 s) are the longest
runs, and in `make mutants-ci` the copies' builds take most of the time.

## Known issues

- The block's hold slack before placement (`make synth`) is -2.3 ps at BC on 1,280 paths, from the per-bank address registers straight into the bank macros' address pins. A routed bank alone has +7.6 ps after its hold repair, and the split store's placement +35.4 ps on the store's side of the bank address ports with an ideal clock, but the store has not been routed whole or in its pieces together, so the figure across the two after clock tree synthesis is not known.
- `make pnr` has not routed five runs of its list: the orthogonalizer at LANES=32 (not run on this release's RTL), the argmax tree at the default build, `omp_ls` without its binary32 units (placed only), the store's load writer (synthesized only) and the rest of the store (placed only). The argmax tree's first run at the default build stopped at pin placement, before its die was drawn at 28 %, and two later runs were stopped by hand, the last in detailed routing with 5,127 violations after its first pass and the machine's memory exhausted (see Layout). None of these has had two real attempts, so none is listed as a miss.
- The orthogonalizer at LANES=32 failed setup at WC after clock tree synthesis by up to 142.7 ps on its broadcast row register, on the RTL before the row select was pipelined. The row is now selected in three registered stages per group of slices, and `make synth` has no failing register-to-register path, but the orthogonalizer has not been laid out on this RTL, so whether the new stages close after clock tree synthesis is not shown.
- The LS unit is laid out in four pieces, so the paths between them (the FMA operands, the op into the converters, the pivot compare into the square root, and every result, valid and ready coming back) are timed only against the split of the period in `syn/constraint.sdc`, never whole. The wiring between the pieces and the skew between their clock trees are assumed, and the pieces together have 723 cells (1.3 %) more than the whole unit. At the default build, `omp_ls` without its binary32 units has 49,347 cells and the R store's 9 macros, so the R store's macros are laid out at no build.
- The dictionary store is laid out in three pieces (a bank, the load writer, and the rest), so the paths between them (bank address, controls, write and read data, and every pin of the load writer) are timed only against the split of the period in `syn/constraint.sdc`, never whole. The 500 ps route between a bank and the store's middle channel is assumed, not measured. The whole store (81,804 cells after placement besides 94,428 tap and end cells) is not laid out: from the job manager's and the slice's runs, its routing would take about 24 GB and over four hours.
- The orthogonalizer's slice model (the flow's abstract) holds setup and hold at the slice's inputs, clock to output and the `row_fold_i` to `row_o` arcs, but not the slice's own register-to-register paths, which only the slice's run checks, and no arc on `rst_ni`, so the reset into the slices is not timed in the orthogonalizer's run. Laid out alone, the orthogonalizer has every per-lane bus as a port (8,839 pins), so its congestion overstates the whole block's.
- The slice's build-0 layout row comes from a run with the full metal stack, before its macro settings, and has not been rerun.
- `make netlist-sim` simulates only the 32-lane build, and its smoke run is one job, compares no Q columns and runs no bank monitor, because a netlist keeps no hierarchical names.
- `make fuzz-seeds` last ran on the RTL before the broadcast change and the fixes of the last two releases. It was not rerun in this release, because the machine went to the two layouts and the two-core CI timing.
- With the scrubber running, the random fault test bounds CNT_ECC_CORRECTED only for a single-bit dictionary fault, because a scrubber read counts through its write-back and the bank ports do not tell scrubber reads from job reads. CNT_ECC_FATAL is checked exactly. The probe `scrub_count_beside_jobs` (`make test`, build 1) checks the count exactly for one single-bit fault read by a job and by the scrubber in either order, and passes on build 1.
- The dictionary store's per-bank scrub read mask repeats a rule of the scrubber: the full mask is taken when the scrubbed slot stops being valid while its read is in flight, because the scrubber then clears its floor and its reported banks. If the scrubber changes that rule, the assertion `a_bank_ctrl_matches_shared` fails until the store follows.
- Verilator 5.052 never counts an arm of an if inside a function that ends in a return (seen on a small case), so lines and branches of that kind, mostly saturation in rounding functions, show as missed in `make coverage` even where they run. They are left in the figures, not excluded.
- The completer's waits on the result request, the entry request and the entry beat were removed on the strength of the `dma_wr` proof, which closes only for requests of up to 8 beats (at 33 beats, the longest result write, the induction had not finished after six minutes). Longer result writes and the 64-beat burst split are checked by the write side's assertions in simulation only. The probe `result_write_splits` (`make test`, build 4) splits K_MAX-atom results at every beat position across a 4 KiB boundary, and at 64 beats on build 4, under AW, W and B backpressure, and passes on builds 1 and 4.
- `make formal` proves the ring fetch only to 28 cycles and the DMA read side only to 14 (the depths and why are in `doc/microarchitecture.rst`). Two jobs held by the sequencer at once are first reached at step 25, so few of their interleavings are proved. A full load buffer and loads of more than two bursts are checked in simulation only, and the load buffer's data is not proved because the proof treats its RAM macro as a black box. The cover steps that set the depths come from cover runs outside `make formal` and are not rechecked when the RTL changes. The probe `load_stream_trickle` (`make test`, build 1) runs a 74-burst load at the target memory latency beside doorbells of one or two jobs, then uses every atom of the new slot, and passes on build 1.
- M04 is shown unobservable only to 24 cycles, by the ring fetch proof, and beyond that rests on the assertion `a_done_after_pilots_freed` in simulation. M10 is waived as equivalent by reasoning only (`dv/mutants/waivers.tsv`). M03, M15, M18 and M31 are proved equivalent by eqy (`dv/mutants/proofs.tsv`).
- The slot-ownership property is proved in the form the specification allows: no job offered or running uses a slot that a load has begun to write. A slot that a job uses still moves to LOADING at a load start, as `doc/interface.rst` requires.
- read_slang ties an undriven variable to x, so the `check -assert` of `make elab` cannot report one. Verilator's UNDRIVEN lint in `make lint` does.
- A job's result write starts only after the previous job's completion entry has its B response, so the writes of consecutive jobs never overlap on AXI, which `doc/interface.rst` allows. A slow completion response therefore delays the next result, and an error response to a completion write can never arrive while the next job's result is being written. The probe `slow_completion_watchdog` (`make test`, build 1) holds each completion response 30,000 cycles under a 20,000-cycle watchdog limit, and no job expires.
- Top-level directed tests run on one seed each in `make test`. Twenty error, abort, watchdog and load tests also passed on build 1 with seeds 2 and 3, run outside `make test`.
- `make support`, `make crossing` and `make load-beside-jobs` were not rerun on this release's RTL, which adds 16 cycles a job at the target point. Their figures are from the previous release's RTL.
- `broadcast_row` tests the rows of the first and last 16 lanes of every fold in sets whose rows no select off by one lane, 8 or 16 lanes, one fold or one row can carry into each other. A fault that swaps two rows inside one set is not certain to be caught. Planted faults off by one group, one lane and one fold, each on a copy, were caught in every job.
- Mutants M40 and M41 lie on the orthogonalizer's shared renormalization sweep, which only the assertions read since the slices use the group copies, and M12 now lies on the shared `coef_q`, which likewise only feeds the assertions. They are caught only by the assertions that compare the shared values with the copies. The slice's operand select has no mutant row, because no operator of `draw.py` applies to its case arms.
- The group copies of the slice inputs and the broadcast row stages are timed only before placement (`make synth`). The copies' sources each drive 17 flops (16 groups and the shared register) across the orthogonalizer, which placement has not been shown to close at the default build.
- The per-lane orthogonalizer slices changed the architecture without a review independent of their writing, and `doc/design_review.rst` lists the cases worked through for them. The pipelined broadcast row and the group copies had a review of the plan independent of their writing, which found no fault in the design (`doc/design_review.rst`). It could not observe from the ports whether a job's first pilot write can come within three cycles of the previous job's squash while that job's rows are still in the row stages.
- The cycle figure of `cycle_target` (`make test`) moved from 11,394 to 11,397 cycles a job with earlier RTL changes, before the lane square added 48, and those three cycles have not been traced to a change.
- `omp_ring_fetch.sv` (711 lines), `omp_seq_fsm.sv` (667), `omp_dma_rd.sv` (613) and `omp_pkg.sv` (615) pass 600 lines in all, each with under 600 lines that are not blank or comment (594, 589, 503 and 497).
- The slang cleanup of this release is proved equivalent by eqy for every changed module at builds 0 and 1, except `omp_dict_store` (one line, the fill mask), whose build-0 proof did not finish in 15 minutes and which is proved at build 1 only.
- The LS unit's own testbench drives Q scale shifts of at most 18 (its committed pivot vectors), so shifts of 19 to 23 are checked only at the top level, by `wide_column` and `qshift_reach` (23), both in `make test` on build 1.
- `kill_in_pivot` (`make test`, build 1) catches a stale pivot result only through the assertion `a_pivot_expected`, not through its comparison of the jobs' results with the model. Its part behind a long back substitution sweeps only the 32 cycles around the earlier job's result write in `make test`; the whole sweep is `make kill-in-pivot-full`, outside CI, which passed on this RTL with 2,053,170 checks in 2,274 s.
- No test in `make test` kills the job in back substitution while a later killed job's drain waits for a pivot result held behind that solve. The review's runs on build 1 (outside the repository) showed the next job read 53 cycles after the second abort on this RTL (`doc/design_review.rst`).
- On the 64-atom build an abort of the job behind a 64-atom back substitution gives the next job read about 4,530 cycles after the abort write, because both prefetch places are held until the solve ends. `doc/interface.rst` exempts this case only through "when such a read is due", which it does not define. A kill's drain there can last about 4,560 cycles, which moves no job read.
- `tail_behind_read` takes the cycle of the held entry's read start from the doorbell-to-AR delay measured in its first round, so the points where the write is accepted, before that read starts, rest on that measurement.
- No mutant row was drawn on the lines of this release's two fixes, so the mutant table does not measure how well the new tests find faults there.
- `make synth` was not rerun on this release's RTL. The two fixes change only the job manager and the sequencer, whose layouts on this RTL pass.
- The specification leaves two counts open, which the tests therefore do not check: CNT_ECC_CORRECTED for a row with two corrected words, or a scrubber write-back of several words, and whether the address of a SCRUBBER log entry for slot 1 includes the slot's offset. Saturation is tested only for CNT_JOBS, and tuning registers written while a job runs are not tested.
- The `double` lines of the committed corner, gauss and delay case files are read by no check.
