#!/usr/bin/env python3
import argparse
import ctypes
import math
import os
import re
import sys
import zlib
from pathlib import Path

# Single-threaded BLAS: threaded small matrix-vector products are far slower here.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np
import softfloatpy as sf

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/scripts"))
import omp_model  # noqa: E402
import omp_reference as ref  # noqa: E402

FAILURES = []


def check(name, condition, detail=""):
    if condition:
        print(f"PASS {name}")
    else:
        print(f"FAIL {name} {detail}")
        FAILURES.append(name)


# SOFTFLOAT BINARY32
def sf32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def sf_fma(a, b, c):
    result = bits32(sf.f32_mul_add(sf32(a), sf32(b), sf32(c)))
    return 0x7FC00000 if is_nan(result) else result


def sf_mul(a, b):
    return sf_fma(a, b, 0x80000000)


def sf_lt(a, b):
    return sf.f32_lt(sf32(a), sf32(b))


def sf_le(a, b):
    return sf.f32_le(sf32(a), sf32(b))


def sf_f32(value, exponent):
    # value * 2^exponent is exact in binary64 for the ranges used here
    return bits32(sf.f64_to_f32(sf.Float64.from_float(math.ldexp(float(value), exponent))))


def neg(bits):
    return bits ^ 0x80000000


def as_float(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


# SEED TABLE FROM ITS DEFINITION
def seed_table():
    table = []
    for index in range(64):
        if index < 32:
            mid = 1.0 + (index + 0.5) / 32.0
        else:
            mid = 2.0 + (2 * (index - 32) + 1) / 32.0
        table.append(int(math.floor(256.0 / math.sqrt(mid) + 0.5)))
    return table


def doc_table():
    text = (ROOT / "doc/numerics.rst").read_text()
    values = []
    for row in re.findall(r"^(\d+)-(\d+)\s+((?:\d+\s+){15}\d+)\s*$", text, re.MULTILINE):
        values += [int(v) for v in row[2].split()]
    return values


SEEDS = seed_table()


def sf_rsqrt(s):
    exponent = ((s >> 23) & 0xFF) - 127
    fraction = s & 0x7FFFFF
    odd = exponent % 2 == 1
    mr = ((128 if odd else 127) << 23) | fraction
    half = (exponent - 1) // 2 if odd else exponent // 2
    y = sf_f32(SEEDS[(32 if odd else 0) + (fraction >> 18)], -8)
    for _ in range(2):
        a = sf_mul(y, y)
        b = sf_fma(neg(mr), a, 0x3F800000)
        c = sf_mul(y, 0x3F000000)
        y = sf_fma(c, b, y)
    return sf_mul(y, sf_f32(1, -half))


# INDEPENDENT IMPLEMENTATION OF THE NUMERICS PAGE
def rhu(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def sat(x, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, x))


def crhu(x, s):
    return (rhu(x[0], s), rhu(x[1], s))


def csat(x, width):
    return (sat(x[0], width), sat(x[1], width))


def conj_mul(a, b):
    return (a[0] * b[0] + a[1] * b[1], a[0] * b[1] - a[1] * b[0])


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def csum(values):
    values = list(values)
    return (sum(v[0] for v in values), sum(v[1] for v in values))


def word(w):
    re_part = w & 0xFFFF
    im_part = (w >> 16) & 0xFFFF
    return (re_part - 0x10000 if re_part & 0x8000 else re_part,
            im_part - 0x10000 if im_part & 0x8000 else im_part)


def spec_job(dict_words, pilot_words, k_limit, threshold, pivot, reject_limit, stall):
    rows, atoms = dict_words.shape
    phi = [[word(int(dict_words[m, n])) for m in range(rows)] for n in range(atoms)]
    rm = [word(int(pilot_words[m])) for m in range(rows)]
    er = -15
    state = {"sh": 0, "er": er}

    def energy_mant():
        return sum(conj_mul(v, v)[0] for v in rm)

    def renormalize(emant):
        length = emant.bit_length()
        k = 0 if length == 0 else (34 - length) // 2
        k = min(k, state["er"] + 60)
        for m in range(rows):
            if k >= 0:
                rm[m] = (rm[m][0] << k, rm[m][1] << k)
            else:
                rm[m] = csat(crhu(rm[m], -k), 18)
        state["er"] -= k
        state["sh"] = max(0, -((-(length + 2 * k)) // 2) - 3) if length > 0 else 0

    emant = energy_mant()
    energy = sf_f32(emant, 2 * state["er"])
    mask = [False] * atoms
    q, r_cols, z, rs_list, support_atoms = [], [], [], [], []
    iterations = rejects = 0
    stop = 0
    final = energy
    if sf_le(energy, threshold):
        stop = 2
    else:
        renormalize(emant)
    while stop == 0:
        iterations += 1
        rb = [csat(crhu(v, 2), 16) for v in rm]
        best, best_mag = -1, -1
        for n in range(atoms):
            c = csum(conj_mul(phi[n][m], rb[m]) for m in range(rows))
            cs = csat(crhu(c, state["sh"]), 18)
            mag = cs[0] ** 2 + cs[1] ** 2
            if not mask[n] and mag > best_mag:
                best, best_mag = n, mag
        if best < 0:
            stop = 4
            break
        pos = len(support_atoms)
        xi = [(2 * phi[best][m][0], 2 * phi[best][m][1]) for m in range(rows)]
        c1 = []
        for j in range(pos):
            c1.append(csat(crhu(csum(conj_mul(q[j][m], xi[m]) for m in range(rows)), 15), 18))
            for m in range(rows):
                t = crhu(cmul(c1[j], q[j][m]), 15)
                xi[m] = csat((xi[m][0] - t[0], xi[m][1] - t[1]), 18)
        c2 = [csat(crhu(csum(conj_mul(q[j][m], xi[m]) for m in range(rows)), 15), 18)
              for j in range(pos)]
        if pos:
            for m in range(rows):
                acc = csum(cmul(c2[j], q[j][m]) for j in range(pos))
                t = crhu(acc, 15)
                xi[m] = csat((xi[m][0] - t[0], xi[m][1] - t[1]), 18)
        s = sf_f32(sum(conj_mul(v, v)[0] for v in xi), -32)
        if sf_lt(s, pivot):
            mask[best] = True
            rejects += 1
            if rejects > reject_limit:
                stop = 4
                break
            continue
        rs = sf_rsqrt(s)
        rs_exp = ((rs >> 23) & 0xFF) - 127
        rsm = rhu((rs & 0x7FFFFF) | 0x800000, 7)
        if rsm == 1 << 17:
            rsm, rs_exp = 1 << 16, rs_exp + 1
        t_shift = 17 - rs_exp
        qn = [csat(crhu((v[0] * rsm, v[1] * rsm), t_shift), 16) for v in xi]
        zc = csat(crhu(csum(conj_mul(qn[m], rm[m]) for m in range(rows)), 15), 18)
        for m in range(rows):
            t = crhu(cmul(zc, qn[m]), 15)
            rm[m] = csat((rm[m][0] - t[0], rm[m][1] - t[1]), 18)
        q.append(qn)
        r_cols.append([(sf_f32(c1[j][0] + c2[j][0], -16), sf_f32(c1[j][1] + c2[j][1], -16))
                       for j in range(pos)])
        z.append((sf_f32(zc[0], state["er"]), sf_f32(zc[1], state["er"])))
        rs_list.append(rs)
        emant = energy_mant()
        nxt = sf_f32(emant, 2 * state["er"])
        if sf_lt(energy, nxt):
            stop, final = 3, energy
            break
        support_atoms.append(best)
        mask[best] = True
        final = nxt
        if sf_le(nxt, threshold):
            stop = 2
        elif len(support_atoms) == k_limit:
            stop = 1
        elif sf_le(sf_fma(neg(stall), energy, energy), nxt):
            stop = 3
        else:
            energy = nxt
            renormalize(emant)

    size = len(support_atoms)
    acc = [list(z[k]) for k in range(size)]
    x = [None] * size
    for k in range(size - 1, -1, -1):
        x[k] = (sf_mul(acc[k][0], rs_list[k]), sf_mul(acc[k][1], rs_list[k]))
        for i in range(k):
            r_re, r_im = r_cols[k][i]
            acc[i][0] = sf_fma(neg(r_re), x[k][0], acc[i][0])
            acc[i][0] = sf_fma(r_im, x[k][1], acc[i][0])
            acc[i][1] = sf_fma(neg(r_re), x[k][1], acc[i][1])
            acc[i][1] = sf_fma(neg(r_im), x[k][0], acc[i][1])
    return dict(stop=stop, support=size, iterations=iterations, rejects=rejects,
                energy_bits=final, atoms=support_atoms, coef=x, q=q)


def same_job(model, spec):
    if (model["stop"], model["support"], model["iterations"], model["rejects"],
            model["energy_bits"], model["atoms"]) != (
            spec["stop"], spec["support"], spec["iterations"], spec["rejects"],
            spec["energy_bits"], spec["atoms"]):
        return False
    coef = [tuple(int(b) for b in pair) for pair in model["coef_bits"]]
    if coef != [tuple(pair) for pair in spec["coef"]]:
        return False
    for j in range(spec["support"]):
        model_q = [(int(v.real), int(v.imag)) for v in model["q"][j]]
        if model_q != spec["q"][j]:
            return False
    return True


# CHECKS
def check_binary32(rng, count):
    table_ok = doc_table() == SEEDS
    check("seed table of the numerics page equals 256/sqrt(mid) rounded", table_ok,
          f"{doc_table()} vs {SEEDS}")

    special = [0, 0x80000000, 1, 0x80000001, 0x007FFFFF, 0x00800000, 0x3F800000, 0xBF800000,
               0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
               0xFFC00001, 0x33800000, 0x0C000000]
    bad = []
    for index in range(count):
        operands = []
        for _ in range(3):
            pick = rng.integers(4)
            if pick == 0:
                operands.append(int(special[rng.integers(len(special))]))
            elif pick == 1:
                operands.append(int(rng.integers(0, 1 << 32)))
            else:
                exponent = int(rng.integers(-30, 30)) + 127
                operands.append(int(rng.integers(0, 2)) << 31 | exponent << 23
                                | int(rng.integers(0, 1 << 23)))
        expected = sf_fma(*operands)
        got = omp_model.fma(*operands)
        if got != expected:
            bad.append((operands, hex(got), hex(expected)))
    check(f"fma32 equals softfloat f32_mul_add on {count} operand triples", not bad, bad[:3])

    bad = []
    for index in range(count):
        value = int(rng.integers(-(1 << 47), 1 << 47)) >> int(rng.integers(0, 47))
        exponent = int(rng.integers(-200, 120))
        expected = sf_f32(value, exponent)
        got = omp_model.f32(value, exponent)
        if got != expected:
            bad.append((value, exponent, hex(got), hex(expected)))
    check(f"f32(v, e) equals softfloat f64_to_f32 on {count} values incl. subnormal and overflow",
          not bad, bad[:3])

    bad = []
    worst = 0.0
    for index in range(count):
        s = int(rng.integers(0x2F800000, 0x45000000))
        expected = sf_rsqrt(s)
        got = omp_model.rsqrt(s)
        if got != expected:
            bad.append((hex(s), hex(got), hex(expected)))
        worst = max(worst, abs(as_float(got) * math.sqrt(as_float(s)) - 1.0))
    check(f"rsqrt equals the softfloat Newton steps on {count} values", not bad, bad[:3])
    print(f"     worst relative error of the reciprocal square root: {worst:.3g} "
          f"(2^{math.log2(worst):.1f})" if worst else "     exact")
    check("reciprocal square root within 2^-21 relative", worst < 2.0 ** -21, worst)


def check_against_spec(rng, count):
    bad = []
    stops = [0] * 5
    rejected = dropped = saturated = 0
    for index in range(count):
        rows = int(rng.integers(1, 24))
        atoms = int(rng.integers(1, 40))
        kind = rng.integers(4)
        if kind == 0:
            phi = ref.gaussian_dictionary(rng, rows, atoms)
        else:
            phi = (rng.integers(-32768, 32768, (rows, atoms))
                   + 1j * rng.integers(-32768, 32768, (rows, atoms)))
            if kind == 2:
                phi = np.round(phi / 2 ** rng.integers(0, 12))
        if atoms > 2 and rng.integers(2):
            phi[:, int(rng.integers(atoms))] = phi[:, int(rng.integers(atoms))]
        if atoms > 2 and rng.integers(3) == 0:
            phi[:, int(rng.integers(atoms))] = 0
        level = 2.0 ** -int(rng.integers(0, 15))
        pilots = ref.quantize(level * (rng.uniform(-1, 1, rows) + 1j * rng.uniform(-1, 1, rows)))
        words = ref.pack(phi).reshape(rows, atoms)
        pilot_words = ref.pack(pilots)
        k = int(rng.integers(1, min(rows, atoms) + 1))
        threshold = ref.f32_bits(float(rng.choice([0.0, 1e-9, 1e-5, 1e-3, 0.1])))
        pivot = ref.f32_bits(float(rng.choice([2.0 ** -12, 2.0 ** -20, 0.5, 1.5])))
        reject_limit = int(rng.integers(0, 5))
        stall = ref.f32_bits(float(rng.choice([0.0, 0.01, 0.5])))
        model = omp_model.run(words, pilot_words, k, threshold, pivot, reject_limit, stall)
        spec = spec_job(words, pilot_words, k, threshold, pivot, reject_limit, stall)
        stops[model["stop"]] += 1
        rejected += model["rejects"] > 0
        dropped += model["iterations"] > model["support"] + model["rejects"]
        saturated += int(model["range_events"].sum() > 0)
        if not same_job(model, spec):
            bad.append((index, rows, atoms, model["atoms"], spec["atoms"], model["stop"],
                        spec["stop"]))
    check(f"C++ model equals the Python softfloat implementation on {count} random jobs",
          not bad, bad[:3])
    print(f"     stop reasons K_REACHED {stops[1]}, ENERGY {stops[2]}, STALLED {stops[3]}, "
          f"PIVOT_LIMIT {stops[4]}; jobs with rejections {rejected}, with a dropped or "
          f"all-masked search {dropped}, with a saturation {saturated}")


def run_case(phi, pilots, k, threshold=0, pivot=ref.PIVOT_RESET, reject_limit=4, stall=0):
    words = ref.pack(phi).reshape(phi.shape)
    return omp_model.run(words, ref.pack(pilots), k, threshold, pivot, reject_limit, stall)


def check_corners(rng):
    phi = ref.corner_dictionary()
    words = ref.pack(phi)
    results = {}
    for name, pilots, k, threshold, pivot, reject_limit in ref.corner_jobs():
        results[name] = omp_model.run(words, ref.pack(pilots), k, threshold, pivot, reject_limit)
        results[name]["e0"] = sf_f32(int(np.sum(np.abs(pilots) ** 2)), -30)

    def fields(name):
        r = results[name]
        return (r["stop"], r["support"], r["iterations"], r["rejects"])

    r = results["all_zero"]
    check("all-zero pilots: ENERGY, no atoms, no iterations, energy +0",
          fields("all_zero") == (2, 0, 0, 0) and r["energy_bits"] == 0, r)
    r = results["tied_atoms"]
    check("tied atoms 2 and 5: the lower index is selected first",
          r["atoms"] == [2, 5] and r["stop"] == 1, r)
    r = results["duplicate_column"]
    check("duplicated column: the copy is chosen, rejected, and the job stalls on atom 2",
          r["atoms"] == [0, 2] and fields("duplicate_column") == (3, 2, 3, 1), r)
    r = results["k_reached"]
    check("K reached: K = 2 on a 3-path job stops K_REACHED after 2 searches",
          fields("k_reached") == (1, 2, 2, 0), r)
    r = results["reject_limit"]
    check("rejection past the limit: limit 2, third rejection stops with PIVOT_LIMIT, E(0) kept",
          fields("reject_limit") == (4, 0, 3, 3) and r["energy_bits"] == r["e0"], r)
    r = results["energy_one_atom"]
    check("energy stop after one atom of a 1-path job", r["atoms"] == [4] and r["stop"] == 2, r)
    r = results["energy_at_start"]
    check("E(0) at or below threshold stops before the first search",
          fields("energy_at_start") == (2, 0, 0, 0) and r["energy_bits"] == r["e0"], r)
    r = results["every_atom_masked"]
    check("every atom masked: 6 taken, copy and zero column rejected, 9 searches, PIVOT_LIMIT",
          fields("every_atom_masked") == (4, 6, 9, 2) and 3 not in r["atoms"]
          and len({0, 1} & set(r["atoms"])) == 1, r)

    gauss = ref.gaussian_dictionary(rng, 32, 64)
    broken = []
    for trial in range(20):
        pilots, _, _ = ref.sparse_pilots(rng, gauss, 12)
        result = omp_model.run(ref.pack(gauss), ref.pack(pilots), 16, 0)
        energies = result["energies"][:result["support"] + 1]
        if np.any(np.diff(energies) > 0) or len(set(result["atoms"])) != result["support"]:
            broken.append(trial)
    check("energies of kept atoms never rise and atoms are distinct (20 jobs)", not broken,
          broken)


def check_descriptors():
    lib = omp_model.lib()
    u = ctypes.c_uint32

    def status(words, slot=(2, 128, 512, 0xABCD), limits=(128, 32, 256, 1024)):
        args = [ctypes.c_int(v) for v in limits] + [ctypes.c_int(slot[0]), ctypes.c_int(slot[1]),
                                                    ctypes.c_int(slot[2]), u(slot[3])]
        return lib.omp_model_check(*args, *[u(w) for w in words])

    good = [0x1234, (512 << 16) | 128, 16, 0xABCD, 0x1000, 0, 0x2000, 0, 0x3A000000]
    cases = [
        ("legal descriptor", good, 0),
        ("M = 0", {1: 512 << 16}, 1),
        ("M above M_MAX", {1: (512 << 16) | 257}, 1),
        ("N above N_MAX", {1: (1025 << 16) | 128}, 1),
        ("M*N above 131072", {1: (1024 << 16) | 129}, 1),
        ("K = 0", {2: 0}, 1),
        ("K above K_MAX", {2: 33}, 1),
        ("K above M", {1: (512 << 16) | 8, 2: 9}, 1),
        ("K above N", {1: (4 << 16) | 128, 2: 5}, 1),
        ("reserved bit 9", {2: 16 | 1 << 9}, 1),
        ("reserved bit 31", {2: 16 | 1 << 31}, 1),
        ("pilot address misaligned", {4: 0x1008}, 1),
        ("pilot address at 2^48", {5: 0x10000}, 1),
        ("result address misaligned", {6: 0x2004}, 1),
        ("result address above 2^48", {7: 0x80000000}, 1),
        ("threshold NaN", {8: 0x7FC00000}, 1),
        ("threshold infinite", {8: 0x7F800000}, 1),
        ("threshold negative", {8: 0xBF800000}, 1),
        ("threshold negative subnormal", {8: 0x80000001}, 1),
        ("threshold -0 is not below zero", {8: 0x80000000}, 0),
        ("threshold +0", {8: 0}, 0),
        ("address just below 2^48", {5: 0xFFFF, 7: 0xFFFF}, 0),
        ("slot bit selects nothing in the check", {2: 16 | 1 << 8}, 0),
    ]
    for name, change, expected in cases:
        words = list(good) if isinstance(change, list) else [change.get(i, good[i])
                                                             for i in range(9)]
        got = status(words)
        check(f"descriptor: {name} gives {expected}", got == expected, f"got {got}")
    for state, expected in ((0, 2), (1, 2), (3, 2), (2, 0)):
        got = status(good, slot=(state, 128, 512, 0xABCD))
        check(f"descriptor: slot state {state} gives {expected}", got == expected, f"got {got}")
    got = status(good, slot=(2, 64, 512, 0xABCD))
    check("descriptor: slot M differs gives DICT_MISMATCH", got == 3, got)
    got = status(good, slot=(2, 128, 256, 0xABCD))
    check("descriptor: slot N differs gives DICT_MISMATCH", got == 3, got)
    got = status(good, slot=(2, 128, 512, 0xABCE))
    check("descriptor: dictionary ID differs gives DICT_MISMATCH", got == 3, got)
    got = status([good[0], (512 << 16) | 128, 0, 1, 0x1000, 0, 0x2000, 0, 0], slot=(0, 0, 0, 0))
    check("descriptor: DESC_INVALID wins over DICT_NOT_READY", got == 1, got)
    got = status(good, slot=(0, 64, 64, 1))
    check("descriptor: DICT_NOT_READY wins over DICT_MISMATCH", got == 2, got)
    got = status([0, (64 << 16) | 64, 8, 0xABCD, 0, 0, 0, 0, 0], slot=(2, 64, 64, 0xABCD),
                 limits=(128, 32, 64, 1024))
    check("descriptor: M_MAX 64 build accepts M = 64", got == 0, got)
    got = status([0, (64 << 16) | 65, 8, 0xABCD, 0, 0, 0, 0, 0], slot=(2, 65, 64, 0xABCD),
                 limits=(128, 32, 64, 1024))
    check("descriptor: M_MAX 64 build refuses M = 65", got == 1, got)


def check_dpi(rng):
    lib = omp_model.lib()
    u = ctypes.c_uint32
    rows, atoms = 24, 40
    phi = ref.gaussian_dictionary(rng, rows, atoms)
    words = ref.pack(phi).reshape(rows, atoms)
    pilots, _, _ = ref.sparse_pilots(rng, phi, 4)
    pilot_words = ref.pack(pilots)

    lib.omp_model_reset()
    lib.omp_model_dict_shape(1, rows, atoms)
    host_order = words.T.reshape(-1)
    for index, value in enumerate(host_order):
        lib.omp_model_dict_word(1, index, u(int(value)))
    for index, value in enumerate(pilot_words):
        lib.omp_model_pilot_word(index, u(int(value)))
    crc = lib.omp_model_dict_crc(1)
    expected_crc = zlib.crc32(host_order.astype("<u4").tobytes())
    check("dictionary CRC equals zlib.crc32 of the little-endian words", crc == expected_crc,
          f"{crc:08x} vs {expected_crc:08x}")
    check("CRC of a known string of words", omp_model.crc(np.array([0x64636261], np.uint32))
          == zlib.crc32(b"abcd"))

    lib.omp_model_tune(u(ref.PIVOT_RESET), 4, u(0))
    lib.omp_model_run(1, rows, atoms, 6, u(ref.f32_bits(1e-6)))
    direct = omp_model.run(words, pilot_words, 6, ref.f32_bits(1e-6))
    fields = [lib.omp_model_result(f) & 0xFFFFFFFF for f in range(5)]
    same = fields == [direct["stop"], direct["support"], direct["iterations"], direct["rejects"],
                      direct["energy_bits"]]
    same &= [lib.omp_model_atom(k) for k in range(direct["support"])] == direct["atoms"]
    same &= all(lib.omp_model_coef(k, p) == int(direct["coef_bits"][k, p])
                for k in range(direct["support"]) for p in range(2))
    same &= all(lib.omp_model_q(j, m, 0) == int(direct["q"][j, m].real)
                and lib.omp_model_q(j, m, 1) == int(direct["q"][j, m].imag)
                for j in range(direct["support"]) for m in range(rows))
    check("DPI entry points give the same job as the C API", same, fields)


def check_vector_files():
    cases = ROOT / "dv/tests/cases"
    for jobs_file in sorted(cases.glob("*.jobs")):
        # Target case files carry no expected results, since their testbench asks the model.
        if "omp_reference.py" not in jobs_file.read_text().splitlines()[0]:
            continue
        tokens = [line for line in jobs_file.read_text().splitlines() if not line.startswith("#")]
        tokens = " ".join(tokens).split()
        dict_lines = (cases / tokens[1]).read_text().splitlines()
        shape = [line for line in dict_lines if line.startswith("shape")][0].split()
        rows, atoms = int(shape[1]), int(shape[2])
        host = np.array([int(w, 16) for w in dict_lines if len(w) == 8], dtype=np.uint32)
        words = host.reshape(atoms, rows).T
        position, bad, count = 2, [], 0
        while position < len(tokens):
            name = tokens[position + 1]
            k, threshold, pivot, reject_limit, stall = (int(tokens[position + 4]),
                                                        int(tokens[position + 5], 16),
                                                        int(tokens[position + 6], 16),
                                                        int(tokens[position + 7]),
                                                        int(tokens[position + 8], 16))
            position += 10
            pilots = np.array([int(w, 16) for w in tokens[position:position + rows]], np.uint32)
            position += rows + 1
            expect = tokens[position:position + 5]
            support = int(expect[1])
            position += 6
            atoms_listed = [int(a) for a in tokens[position:position + support]]
            position += support + 1
            coef = [int(w, 16) for w in tokens[position:position + 2 * support]]
            position = tokens.index("end", position) + 1
            model = omp_model.run(words, pilots, k, threshold, pivot, reject_limit, stall)
            got = [model["stop"], model["support"], model["iterations"], model["rejects"],
                   model["energy_bits"]]
            if (got != [int(expect[0]), support, int(expect[2]), int(expect[3]),
                        int(expect[4], 16)] or model["atoms"] != atoms_listed
                    or [int(b) for b in model["coef_bits"].reshape(-1)] != coef):
                bad.append(name)
            count += 1
        check(f"{jobs_file.name}: {count} committed jobs match the model", not bad, bad)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=300, help="random jobs against the spec")
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    check_binary32(rng, 20000)
    check_corners(rng)
    check_descriptors()
    check_dpi(rng)
    check_vector_files()
    check_against_spec(rng, args.count)
    if FAILURES:
        print(f"{len(FAILURES)} checks failed")
        return 1
    print("all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
