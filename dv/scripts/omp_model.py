import ctypes
import os
import subprocess
from pathlib import Path

# Single-threaded BLAS: threaded small matrix-vector products are far slower here.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
SOURCES = [ROOT / "dv/model" / name for name in
           ("omp_model.cpp", "omp_model_dpi.cpp", "omp_model_capi.cpp")]
HEADERS = [ROOT / "dv/model/omp_model.h"]
BUILD = Path(os.environ.get("OMP_MODEL_BUILD", ROOT / "build/model"))
LIBRARY = BUILD / "libomp_model.so"

STOP_NAMES = {0: "NONE", 1: "K_REACHED", 2: "ENERGY", 3: "STALLED", 4: "PIVOT_LIMIT"}


def build(force=False):
    """Compile the shared library when a source is newer than it."""
    newest = max(path.stat().st_mtime for path in SOURCES + HEADERS)
    if not force and LIBRARY.exists() and LIBRARY.stat().st_mtime >= newest:
        return LIBRARY
    BUILD.mkdir(parents=True, exist_ok=True)
    command = ["g++", "-std=c++17", "-O2", "-Wall", "-Wextra", "-fPIC", "-shared",
               "-o", str(LIBRARY)] + [str(path) for path in SOURCES] + ["-lz"]
    subprocess.run(command, check=True)
    return LIBRARY


_lib = None


def lib():
    global _lib
    if _lib is None:
        _lib = ctypes.CDLL(str(build()))
        u32 = ctypes.c_uint32
        ptr = np.ctypeslib.ndpointer
        _lib.omp_capi_run.argtypes = [
            ctypes.c_int, ctypes.c_int, ctypes.c_int,
            ptr(np.uint32, flags="C"), ptr(np.uint32, flags="C"),
            u32, u32, ctypes.c_int, u32,
            ptr(np.int64, flags="C"), ptr(np.int32, flags="C"), ptr(np.uint32, flags="C"),
            ptr(np.int16, flags="C"), ptr(np.int64, flags="C"), ptr(np.int64, flags="C"),
            ptr(np.uint32, flags="C"), ctypes.c_int]
        _lib.omp_capi_run.restype = ctypes.c_int
        _lib.omp_capi_quantity_name.restype = ctypes.c_char_p
        _lib.omp_capi_f32.argtypes = [ctypes.c_int64, ctypes.c_int]
        _lib.omp_capi_f32.restype = u32
        _lib.omp_capi_fma.argtypes = [u32, u32, u32]
        _lib.omp_capi_fma.restype = u32
        _lib.omp_capi_rsqrt.argtypes = [u32]
        _lib.omp_capi_rsqrt.restype = u32
        _lib.omp_capi_crc.argtypes = [ptr(np.uint32, flags="C"), ctypes.c_int64]
        _lib.omp_capi_crc.restype = u32
        _lib.omp_model_dict_crc.restype = ctypes.c_uint32
        _lib.omp_model_coef.restype = ctypes.c_uint32
    return _lib


def quantities():
    """Name, stated width and saturation flag of every tracked lane quantity."""
    handle = lib()
    count = handle.omp_capi_quantity_count()
    return [(handle.omp_capi_quantity_name(i).decode(), handle.omp_capi_quantity_width(i),
             bool(handle.omp_capi_quantity_saturated(i))) for i in range(count)]


def f32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def bits_f32(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def run(dict_words, pilot_words, k, threshold, pivot_threshold=0x3A800000, reject_limit=4,
        stall_ratio=0):
    """Run one job. dict_words is M x N (uint32), pilot_words has M words.

    threshold, pivot_threshold and stall_ratio are binary32 bit patterns."""
    handle = lib()
    dict_words = np.asarray(dict_words, dtype=np.uint32)
    m, n = dict_words.shape
    column_major = np.ascontiguousarray(dict_words.T).reshape(-1)
    pilots = np.ascontiguousarray(pilot_words, dtype=np.uint32)
    count = len(quantities())
    info = np.zeros(8, dtype=np.int64)
    atoms = np.zeros(max(k, 1), dtype=np.int32)
    coefs = np.zeros(2 * max(k, 1), dtype=np.uint32)
    q = np.zeros(max(k, 1) * m * 2, dtype=np.int16)
    range_max = np.zeros(count, dtype=np.int64)
    range_events = np.zeros(count, dtype=np.int64)
    energies = np.zeros(k + 1, dtype=np.uint32)
    handle.omp_capi_run(m, n, k, column_major, pilots, threshold, pivot_threshold, reject_limit,
                        stall_ratio, info, atoms, coefs, q, range_max, range_events, energies,
                        k + 1)
    support = int(info[1])
    columns = int(info[6])
    q = q.reshape(max(k, 1), m, 2)[:columns]
    coef_bits = coefs[:2 * support].reshape(support, 2)
    return {
        "stop": int(info[0]),
        "support": support,
        "iterations": int(info[2]),
        "rejects": int(info[3]),
        "energy_bits": int(info[4] & 0xFFFFFFFF),
        "energy": bits_f32(int(info[4] & 0xFFFFFFFF)),
        "flags": int(info[5]),
        "atoms": [int(a) for a in atoms[:support]],
        "coef_bits": coef_bits.copy(),
        "coef": coef_bits.view(np.float32).astype(np.float64) @ np.array([1.0, 1.0j]),
        "q": q[..., 0].astype(np.int64) + 1j * q[..., 1].astype(np.int64),
        "energies": energies[:min(int(info[7]), k + 1)].view(np.float32).astype(np.float64),
        "range_max": range_max,
        "range_events": range_events,
    }


def f32(value, exponent):
    return lib().omp_capi_f32(int(value), int(exponent))


def fma(a, b, c):
    return lib().omp_capi_fma(a, b, c)


def rsqrt(s):
    return lib().omp_capi_rsqrt(s)


def crc(words):
    words = np.ascontiguousarray(words, dtype=np.uint32).reshape(-1)
    return lib().omp_capi_crc(words, len(words))
