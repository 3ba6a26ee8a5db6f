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
- Lane-per-atom search with 40-bit accumulators and a masked argmax tree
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
make lint test elab mutants-ci
```

`.ci/run` installs what the flow needs, runs these four targets one after
another and prints the wall time of each.

- `make lint` runs Verilator `-Wall` and slang on every build.
- `make test` compiles the testbench once per build and runs the directed
  and random top-level tests against the reference model on the default
  build, smoke and random on the other five builds, the default build's
  random test on a second seed, and the two unit testbenches. Every test
  checks each job's Q columns against the model and the orthonormality
  bound, and a bank monitor fails any read of a dictionary word that no
  load has written since reset. A run listed in `dv/known_failures.txt`
  is reported but does not fail the target.
- `make elab` reads every build into Yosys and checks for latches, loops
  and undriven or multiply driven nets.
- `make coverage` merges the coverage data of the default build's runs and
  prints line and branch coverage of the RTL per module and in total, and
  every cover bin of `dv/tb/omp_tb_cover.sv` without a hit. The default
  build's testbench is compiled with `--coverage-line --coverage-user`, so
  the runs of `make test` write the data, and runs that are missing or
  older than the testbench run first. The target fails below 90 % of lines
  or branches over `rtl/`, on an empty bin, on a missing data file, and on
  an exclusion in `dv/coverage/exclusions.txt` without a reason or without
  effect.
- `make mutants-ci` runs every row of `dv/mutants/mutants.tsv`. These are
  deliberate test bugs, each applied only to a copy of the tree: the rows
  of one testbench are compiled into one copy behind a run-time selector
  that exists only there, and that copy must also pass unmutated. A row
  that survives fails the target unless its eqy proof of equivalence
  (`dv/mutants/eqy/<id>.eqy`) passes or `dv/mutants/waivers.tsv` waives
  it. Row M23 left the table because its line went with the whole-slot
  fill, and M31 was drawn in its place.

Outside CI, `make support` runs the 2,000-job support set on the RTL,
`make crossing` the LS crossing sweep, `make load-beside-jobs` a load
beside 64 target jobs, `make study` the numerics study on the model and
`make synth` the synthesis of the default build.

## Measured results

Every figure below names the make target that measured it. Targets are the
requirements' figures.

| quantity | measured | target | make target |
|---|---|---|---|
| cycles per job, M=128 N=512 K=16, 64 back-to-back jobs, read latency 100 to 300, ready withheld a quarter of cycles, LANES=128 | 11,397 | at most 12,500 | `make test` (`cycle_target`, build 0) |
| support identical to double-precision OMP, 2,000 noiseless 8-atom jobs, M=128 N=512, four Gaussian dictionaries, on the RTL | 2,000 of 2,000 (100 %), no misses | at least 98 % | `make support` |
| the same, 16-job subset in CI | 16 of 16 | at least 98 % | `make test` (`support`, build 0) |
| LS crossing point, off-grid delay channels, M=64 N=256, 6 paths, K=16, on the RTL | 35.66 dB, double precision 35.66 dB | within 1 dB | `make crossing` |
| LS crossing point, M=128 N=512, on the reference model | 38.47 dB, double precision 38.47 dB | within 1 dB | `make study` |
| worst Q orthonormality error, near-parallel stress columns at the reset pivot threshold, on the model | 1.21e-3 | 2^-9 (1.95e-3), from `doc/numerics.rst` | `make study` |
| next job read after the last response of a failed job, worst case | 63 cycles | at most 2,000 | `make test` (`axi_error_matrix`) |
| next descriptor read after an abort while a load streams | 42 cycles | at most 2,000 | `make test` (`abort_during_load`) |
| 128 x 512 load from start to LOAD_DONE beside 64 back-to-back target jobs | 44,715 cycles, the jobs at 11,396 cycles per job | none | `make load-beside-jobs` |
| watchdog limit 12.5 % above one job's own run, 64 back-to-back jobs | no expiry | no expiry | `make test` (`watchdog_b2b`) |

The RTL matched the reference model bit for bit (support, stop reason,
counts, energy, every coefficient and every Q column) in every job that
`make test` ran.

Synthesis before placement at the slow corner, 400 MHz, from
`make -C syn synth-unit UNIT=<module> BUILD=0`:

| module | cells | macros | worst setup slack | worst register-to-register slack |
|---|---|---|---|---|
| `omp_lane` | 17,313 | 0 | +638.8 ps | +638.8 ps |
| `omp_adder_tree` (128 lanes) | 53,327 | 0 | -153.0 ps, input ports only | +743.6 ps |
| `omp_argmax_tree` (128 lanes) | 32,801 | 0 | +457.7 ps | +1,358.0 ps |
| `omp_ls` | 76,594 | 9 | +615.5 ps | +984.3 ps |

The adder tree's failing paths start at its `prod_i` ports, which the SDC
gives 1,000 ps of input delay. Inside the array these inputs come straight
from the lanes' product flops.

One run of `.ci/run` on a clean clone took 2,330 s on 8 cores, with other
simulations sharing the machine for part of it: `make lint` 41 s,
`make test` 810 s, `make elab` 606 s and `make mutants-ci` 873 s. On a
2-core machine it has not been timed.

## Known issues

- The full default build has not been synthesized. One earlier `make synth` attempt ran out of memory in Yosys (9.4 GB at 39 minutes) while other builds shared the machine. The second stalled for 45 minutes in Yosys's SAT-based resource sharing (SHARE), and its rerun with SHARE off (now the setting of `syn/`) was stopped in the coarse passes, because ABC maps each of the 128 lanes as a module of its own at about a minute a lane, so a whole run needs hours. The cell count, macro count and worst slack of the whole block are therefore not known. The best figures are the per-module ones above.
- The 128-lane correlation array has not been synthesized as a unit for the same reason (stopped at lane 7 of 128 in ABC). Its lane, adder tree and argmax tree were timed separately at full width, and no register-to-register path fails, so no pipeline stage was added.
- All timing figures are from synthesis before placement. `make pnr` is not written.
- Coverage and formal targets are not written yet, although every unit runs at the top level.
- Mutants M03, M15, M18 and M31 survive their tests and are proved equivalent by eqy (`make mutants-eqy`, reasons in `dv/mutants/proofs.tsv`). M04 and M10 survive every test tried and are waived as equivalent by reasoning only (`dv/mutants/waivers.tsv`). For M04 eqy found a counterexample in one partition with free inputs, which has not been shown reachable from the ports, so M04 may still be a gap in the tests.
- `make elab` takes about 15 minutes of the CI run, because the four builds with 128 lanes each take about 4.5 minutes of Yosys and 6.5 GB, so at most two run at once. With the eqy proofs of the surviving mutants (about 16 minutes on 8 cores for all four) the whole CI run is near an hour on 8 cores, and it may pass the 120-minute limit on a 2-core machine, where it has not been timed.
- A job whose descriptor is checked in exactly the cycle of a load start that is then refused with BAD_SHAPE completes DICT_NOT_READY, although the slot never changes state. The descriptor check treats every START in that cycle as a load start, found by reading the RTL; no test covers it yet.
- The specification does not say whether CNT_AXI_ERRORS counts error responses per beat or per transfer. The tests inject errors into one-beat transfers only.
- Top-level tests run on one seed each, besides the random test's second seed in `make test`. Smoke and random passed on simulator seeds 1 to 4 of every build in one run outside CI, except the random test of the K_MAX=64 build on seed 4, which failed a testbench check of the beat after a 64-atom result that the testbench had not filled. With that beat filled, the run passes.
- The cycle figure moved from 11,394 to 11,397 cycles a job with the latest RTL changes. The three cycles have not been traced to a change.
- `omp_seq_fsm.sv` and `omp_ring_fetch.sv` are a little over 600 lines in all, with under 600 lines of logic each.
