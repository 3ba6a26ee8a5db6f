#!/usr/bin/env python3
import argparse
import os
import sys
import time
from pathlib import Path

# Single-threaded BLAS: threaded small matrix-vector products are far slower here.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import omp_model  # noqa: E402
import omp_reference as ref  # noqa: E402

Q_BOUND = 2.0 ** -9
IDENTITY_TARGET = 0.98
CROSSING_TARGET_DB = 1.0


class Tally:
    def __init__(self):
        self.names = omp_model.quantities()
        self.max_abs = np.zeros(len(self.names), dtype=np.int64)
        self.events = np.zeros(len(self.names), dtype=np.int64)
        self.flags = 0
        self.jobs = 0
        self.q_worst = 0.0
        self.q_worst_job = None

    def add(self, label, result):
        self.max_abs = np.maximum(self.max_abs, result["range_max"])
        self.events += result["range_events"]
        self.flags |= result["flags"]
        self.jobs += 1
        support = result["support"]
        if support:
            q = result["q"][:support].T / 32768.0
            error = float(np.abs(q.conj().T @ q - np.eye(support)).max())
            if error > self.q_worst:
                self.q_worst = error
                self.q_worst_job = label

    def report(self, title):
        print(f"  {title}: {self.jobs} jobs")
        for index, (name, width, saturated) in enumerate(self.names):
            value = int(self.max_abs[index])
            if name.endswith("shift sh") or name.endswith("shift t"):
                seen = f"max {value}, stated limit {width}"
            elif name.startswith("magnitude"):
                seen = f"max {value} ({value.bit_length()} bits unsigned), stated {width}"
            else:
                seen = f"max |v| {value} ({value.bit_length() + 1} bits), stated {width}"
            if self.flags & (1 << index):
                state = f"EXCEEDED in {int(self.events[index])} values"
            elif saturated:
                state = f"saturated {int(self.events[index])} times"
            else:
                state = "fits"
            print(f"    {name:28s} {seen:48s} {state}")


# (A) SUPPORT IDENTITY
def support_identity(rng, jobs, rows, atoms, sparsity, tally):
    print(f"(a) support identity: {jobs} noiseless {sparsity}-atom jobs, complex Gaussian "
          f"dictionaries M={rows}, N={atoms} (a new dictionary every job), K={sparsity}, "
          f"threshold 0, stall ratio 0, pivot threshold 2^-10")
    same_list = same_set = truth_model = truth_double = 0
    misses = []
    for job in range(jobs):
        phi = ref.gaussian_dictionary(rng, rows, atoms)
        words = ref.pack(phi)
        pilots, truth, _ = ref.sparse_pilots(rng, phi, sparsity)
        pilot_words = ref.pack(pilots)
        model = omp_model.run(words, pilot_words, sparsity, 0)
        double = ref.omp_double(phi / 32768.0, ref.unpack(pilot_words), sparsity, 0.0,
                                pivot_threshold=2.0 ** -12, reject_limit=4)
        tally.add(f"identity job {job}", model)
        same_list += model["atoms"] == double["support"]
        same_set += sorted(model["atoms"]) == sorted(double["support"])
        truth_model += sorted(model["atoms"]) == sorted(int(a) for a in truth)
        truth_double += sorted(double["support"]) == sorted(int(a) for a in truth)
        if sorted(model["atoms"]) != sorted(double["support"]):
            misses.append((job, model["atoms"], double["support"]))
    fraction = same_set / jobs
    print(f"  identical support (as sets): {same_set}/{jobs} = {100 * fraction:.2f} % "
          f"(target >= {100 * IDENTITY_TARGET:.0f} %)")
    print(f"  identical in selection order: {same_list}/{jobs}")
    print(f"  true support recovered: model {truth_model}/{jobs}, double {truth_double}/{jobs}")
    for job, model_atoms, double_atoms in misses:
        print(f"  miss job {job}: model {model_atoms} double {double_atoms}")
    return fraction >= IDENTITY_TARGET


# (B) LS CROSSING POINT
def crossing(snrs, ls_db, omp_db):
    difference = np.asarray(omp_db) - np.asarray(ls_db)
    for index in range(1, len(snrs)):
        if difference[index - 1] < 0 <= difference[index]:
            fraction = -difference[index - 1] / (difference[index] - difference[index - 1])
            return snrs[index - 1] + fraction * (snrs[index] - snrs[index - 1])
    return None


def ls_crossing(rng, snrs, trials, tally):
    rows, atoms, span, k = 128, 512, 64.0, 16
    paths, max_delay, decay = 6, 16.0, 4.0
    print(f"(b) LS crossing on off-grid delay channels: M={rows} pilot tones, N={atoms} delays "
          f"from 0 to {span:g} taps (8x oversampled), {paths} paths uniform in "
          f"[0, {max_delay:g}) taps, exponential power profile ({decay:g} taps), K={k}, "
          f"threshold = expected noise energy, {trials} channels per SNR, "
          f"MSE normalized to the mean channel energy")
    phi = ref.delay_dictionary(rows, atoms, span)
    words = ref.pack(phi)
    fractions = phi / 32768.0
    curves = {"ls": [], "model": [], "double": []}
    print("    SNR dB   LS dB   model dB  double dB  atoms model/double")
    for snr in snrs:
        sums = {"ls": 0.0, "model": 0.0, "double": 0.0}
        total_power = 0.0
        atoms_model = atoms_double = 0
        for trial in range(trials):
            pilots, channel, noise = ref.delay_channel(rng, rows, paths, max_delay, decay, snr)
            pilot_words = ref.pack(pilots)
            seen = ref.unpack(pilot_words)
            threshold = ref.f32_bits(noise)
            model = omp_model.run(words, pilot_words, k, threshold)
            double = ref.omp_double(fractions, seen, k, float(np.float32(noise)),
                                    pivot_threshold=2.0 ** -12, reject_limit=4)
            tally.add(f"delay SNR {snr} trial {trial}", model)
            # undo the per-job scaling to full range, so all channels count at their own power
            weight = rows * 10.0 ** (-snr / 10.0) / noise
            total_power += float(np.vdot(channel, channel).real) * weight
            estimate_model = fractions[:, model["atoms"]] @ model["coef"]
            estimate_double = fractions[:, double["support"]] @ double["coef"]
            for name, estimate in (("ls", seen), ("model", estimate_model),
                                   ("double", estimate_double)):
                error = estimate - channel
                sums[name] += float(np.vdot(error, error).real) * weight
            atoms_model += model["support"]
            atoms_double += len(double["support"])
        for name in curves:
            curves[name].append(10.0 * np.log10(sums[name] / total_power))
        print(f"    {snr:6.1f} {curves['ls'][-1]:7.2f} {curves['model'][-1]:9.2f} "
              f"{curves['double'][-1]:9.2f}   {atoms_model / trials:5.2f} / "
              f"{atoms_double / trials:5.2f}")
    model_cross = crossing(snrs, curves["ls"], curves["model"])
    double_cross = crossing(snrs, curves["ls"], curves["double"])
    if model_cross is None or double_cross is None:
        print(f"  no crossing found in the sweep (model {model_cross}, double {double_cross})")
        return False
    difference = model_cross - double_cross
    print(f"  LS crossing: model {model_cross:.2f} dB, double {double_cross:.2f} dB, "
          f"difference {difference:+.2f} dB (target within {CROSSING_TARGET_DB:g} dB)")
    return abs(difference) <= CROSSING_TARGET_DB


# (C) Q STRESS: NEAR-COLLINEAR COLUMNS
def collinear_stress(rng, jobs, tally, pivot_exponent):
    pivot = ref.f32_bits(2.0 ** pivot_exponent)
    for job in range(jobs):
        rows = int(rng.choice([16, 64, 128, 256]))
        count = int(rng.integers(2, 17))
        spread = 2.0 ** rng.uniform(-8, -2)
        base = rng.standard_normal(rows) + 1j * rng.standard_normal(rows)
        columns = base[:, None] + spread * np.linalg.norm(base) / np.sqrt(rows) * (
            rng.standard_normal((rows, count)) + 1j * rng.standard_normal((rows, count)))
        columns /= np.linalg.norm(columns, axis=0, keepdims=True)
        phi = ref.quantize(columns)
        gains = rng.standard_normal(count) + 1j * rng.standard_normal(count)
        y = (phi / 32768.0) @ gains
        y *= 0.9 / max(np.abs(y.real).max(), np.abs(y.imag).max())
        model = omp_model.run(ref.pack(phi), ref.pack(ref.quantize(y)), count, 0, pivot, count)
        tally.add(f"collinear job {job} (M={rows}, N=K={count}, spread {spread:.3g})", model)
    return tally.q_worst


# (D) RANGES AT FULL SCALE
def full_scale(rng, jobs, tally, arbitrary):
    for job in range(jobs):
        rows, atoms = 256, 512
        if arbitrary:
            phi = (rng.integers(-32768, 32768, (rows, atoms))
                   + 1j * rng.integers(-32768, 32768, (rows, atoms)))
        else:
            phi = ref.gaussian_dictionary(rng, rows, atoms)
        if job % 2:
            pilots = np.full(rows, -32768 - 32768j)
        else:
            pilots = (rng.integers(-32768, 32768, rows) + 1j * rng.integers(-32768, 32768, rows))
        model = omp_model.run(ref.pack(phi), ref.pack(pilots), 32, 0)
        tally.add(f"full-scale job {job}", model)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="a subset that runs in a minute")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    start = time.time()
    if args.quick:
        identity_jobs, snrs, trials, stress_jobs, full_jobs = 200, list(range(0, 56, 5)), 30, 100, 4
    else:
        identity_jobs, snrs, trials, stress_jobs, full_jobs = (2000, list(range(0, 31, 5))
                                                               + list(range(32, 53, 2)), 200,
                                                               1000, 20)
    print(f"model library {omp_model.build()}, seed {args.seed}, "
          f"{'quick subset' if args.quick else 'full run'}")

    unit_norm = Tally()
    identity_ok = support_identity(rng, identity_jobs, 128, 512, 8, unit_norm)
    q_ordinary = unit_norm.q_worst
    q_ordinary_job = unit_norm.q_worst_job
    crossing_ok = ls_crossing(rng, snrs, trials, unit_norm)
    print(f"  worst |q_i^H q_j - delta_ij| over (a) {q_ordinary:.3g} at {q_ordinary_job}; "
          f"over (a) and (b) {unit_norm.q_worst:.3g} at {unit_norm.q_worst_job}")

    print(f"(c) Q orthonormality stress: {stress_jobs} jobs per pivot threshold whose N = K "
          f"columns all lie near one direction (spread 2^-8 to 2^-2), M from 16 to 256, so "
          f"every column is taken or rejected")
    stress = Tally()
    worst = collinear_stress(rng, stress_jobs, stress, -10)
    print(f"  pivot threshold 2^-10 (reset value): worst |q_i^H q_j - delta_ij| {worst:.3g} = "
          f"2^{np.log2(worst):.2f} (bound 2^-9 = {Q_BOUND:.3g}), at {stress.q_worst_job}")
    for exponent in (-12, -11):
        worst = collinear_stress(rng, stress_jobs, Tally(), exponent)
        print(f"  pivot threshold 2^{exponent} (for information): worst {worst:.3g} = "
              f"2^{np.log2(worst):.2f}")
    q_ok = max(unit_norm.q_worst, stress.q_worst) <= Q_BOUND

    print("(d) lane integer ranges against the widths of the numerics page")
    full_scale(rng, full_jobs, unit_norm, arbitrary=False)
    unit_norm.report("unit-norm dictionaries, (a), (b) and full-scale pilots at M=256")
    stress.report("near-collinear stress jobs of (c)")
    arbitrary = Tally()
    full_scale(rng, full_jobs, arbitrary, arbitrary=True)
    arbitrary.report("arbitrary dictionary words at M=256 (not unit-norm; for information)")
    ranges_ok = unit_norm.flags == 0 and stress.flags == 0

    print(f"summary: support identity {'met' if identity_ok else 'MISSED'}, "
          f"LS crossing {'met' if crossing_ok else 'MISSED'}, "
          f"Q bound {'held' if q_ok else 'EXCEEDED'}, "
          f"lane widths {'held' if ranges_ok else 'EXCEEDED'}; {time.time() - start:.0f} s")
    return 0 if identity_ok and crossing_ok and q_ok and ranges_ok else 1


if __name__ == "__main__":
    sys.exit(main())
