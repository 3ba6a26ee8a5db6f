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

`make lint` runs Verilator `-Wall` and slang on every build, `make test`
compiles the testbench once per build and runs the directed and random
tests against the reference model, and `make elab` reads the design into
Yosys and checks for latches, loops and undriven or multiply driven nets.
`make mutants-ci` applies the rows of `dv/mutants/mutants.tsv` (deliberate
test bugs, each applied to a copy of the tree) for the units whose own
testbenches pass, and fails if one survives unwaived. A survivor with an
eqy configuration in `dv/mutants/eqy/<id>.eqy` is compared against the
unmutated module and passes as proved equivalent only when eqy reports the
designs equivalent. The reasons are in `dv/mutants/proofs.tsv`.
`make mutants-eqy` runs those proofs alone. `make mutants` runs every row,
`make study` the numerics study and `make synth` the synthesis of the
default build.

## Measured results

Every figure below names the make target that measured it. Targets are the
requirements' figures.

| quantity | measured | target | make target |
|---|---|---|---|
| cycles per job, M=128 N=512 K=16, 64 back-to-back jobs, read latency 100 to 300, ready withheld a quarter of cycles, LANES=128 | 11,394 | at most 12,500 | `make test` (`cycle_target`, build 0) |
| support identical to double-precision OMP, 2,000 noiseless 8-atom jobs, M=128 N=512, Gaussian dictionaries | 2,000 of 2,000 (100 %) on the reference model | at least 98 % | `make study` |
| LS crossing point, off-grid delay channels, M=128 N=512, 6 paths, K=16 | 38.47 dB, double precision 38.47 dB | within 1 dB | `make study` |
| worst Q orthonormality error, near-parallel stress columns at the reset pivot threshold | 1.21e-3 | 2^-9 (1.95e-3), from `doc/numerics.rst` | `make study` |

The RTL matched the reference model bit for bit (support, stop reason,
counts, energy and every coefficient) in every job that `make test` ran.
The support and crossing figures come from the model, and the 2,000-job
set has not yet been run on the RTL.

Synthesis has been run unit by unit only (`make -C syn synth-unit`, slow
corner before placement, 400 MHz): every unit that finished met timing,
the tightest being the LS unit at +58.8 ps (build with K_MAX=8). The full
default build has not finished synthesis, see the known issues.

## Known issues

- The full default build has not been synthesized: one `make synth` attempt ran out of memory in Yosys (9.4 GB at 39 minutes) while other builds shared the machine, so cell count, macro count and worst slack of the whole block are not known.
- The 2,000-job support check and the LS crossing point have been measured on the reference model only, not on the RTL.
- Of the 30 mutant rows, only those of the correlation array and the LS unit run (in `make mutants-ci`); the rows of the other five units wait for their own testbenches or a top-level run per mutant. Rows M03, M15, M18 and M31 survive their tests and are proved equivalent by eqy (`make mutants-eqy`, about 16 minutes on eight cores), so no row is waived. M15 is proved in build 3 and M31 in build 1, the builds of their tests. M04 and M10 survive with no proof.
- With the simulator seed at 3 or 4 (`make test SEED=3`), the reset assertions of the testbench fire at the first clock edge: flops that start random see no reset edge when reset is already low at time zero, so outputs are briefly high before the first edge. Seed 1, which `make test` uses, passes.
- Coverage and formal targets are not written yet, although every unit now runs at the top level.
- Abort, watchdog, ECC injection at the top level, completion-write errors, the second slot, loads beside jobs, the scrubber and the largest dictionaries (M=255 N=514, M=200 N=650) are built in the RTL in part but have no top-level test yet; the rows marked planned in `doc/design_review.rst` wait on them.
- The testbench does not yet read Q back to check the orthonormality bound on every job.
- The watchdog does not pause while a job waits for the LS unit behind an earlier job's back substitution, because the job manager sees no such signal; it does pause while the job waits for an earlier completion.
- Single-bit corrections in the Q store and the pilot buffer are corrected but not counted, because the orthogonalizer has no port to report them.
- A load's zero fill gets one free bank cycle per atom-search pass, so a load beside running jobs at M=128 needs about 132,000 cycles before its first column write.
- The LS pivot path takes 35 cycles against about 40 for the whole norm-to-residual-update row of the cycle budget; the cycle target is still met.
- The error-log entry of a failed completion write carries the job's status code, so only its place in the log tells it from the job's own fault entry.
- `omp_seq.sv` (about 1,000 lines), `omp_ring_fetch.sv` and `omp_regs.sv` are longer than the 600-line guide and are to be split.
- `.ci/run` takes about 45 minutes on 8 cores, against the ten-minute aim: the six testbench builds take about 5 minutes, `make elab` about 8, and the eight mutant runs, each of which rebuilds a unit testbench, most of the rest.
- Top-level tests run on one seed each, and the APB manager always leaves an idle cycle between transfers, so back-to-back APB transfers are not exercised.
