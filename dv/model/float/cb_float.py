"""Python binding of the floating-point CA-SCL decoder"""

import ctypes
import os
import subprocess
from dataclasses import dataclass
from pathlib import Path

import numpy as np

MODEL_DIR = Path(__file__).resolve().parent
REPO_ROOT = MODEL_DIR.parents[2]
SOURCES = [MODEL_DIR / "cb_float_model.cpp", MODEL_DIR / "cb_float_model.h"]
DEFAULT_LIBRARY = REPO_ROOT / "build" / "gen" / "libcb_float.so"


class _Code(ctypes.Structure):
    _fields_ = [
        ("n_log2", ctypes.c_int),
        ("k", ctypes.c_int),
        ("padded_size", ctypes.c_int),
        ("pbch", ctypes.c_int),
        ("frozen", ctypes.POINTER(ctypes.c_uint8)),
        ("interleaver", ctypes.POINTER(ctypes.c_int32)),
    ]


class _Options(ctypes.Structure):
    _fields_ = [("list_size", ctypes.c_int), ("min_sum", ctypes.c_int)]


class _Result(ctypes.Structure):
    _fields_ = [
        ("status", ctypes.c_int),
        ("rnti_index", ctypes.c_int),
        ("metric", ctypes.c_double),
        ("bits", ctypes.c_uint8 * 164),
    ]


@dataclass
class Decoded:
    passed: bool
    rnti_index: int
    metric: float
    bits: np.ndarray
    payload: np.ndarray


def build_library(path=DEFAULT_LIBRARY):
    """Compile the model into a shared library when it is missing or stale"""
    path = Path(path)
    newest_source = max(source.stat().st_mtime for source in SOURCES)
    if path.exists() and path.stat().st_mtime >= newest_source:
        return path
    path.parent.mkdir(parents=True, exist_ok=True)
    command = ["g++", "-O2", "-std=c++17", "-Wall", "-Wextra", "-fPIC", "-shared",
               "-o", str(path), str(SOURCES[0])]
    print("building", path.name, flush=True)
    subprocess.run(command, check=True)
    return path


def _load():
    path = os.environ.get("CB_FLOAT_LIB") or build_library()
    library = ctypes.CDLL(str(path))
    library.cb_float_decode.restype = ctypes.c_int
    library.cb_float_decode.argtypes = [
        ctypes.POINTER(_Code),
        ctypes.POINTER(_Options),
        ctypes.POINTER(ctypes.c_double),
        ctypes.POINTER(ctypes.c_uint16),
        ctypes.c_int,
        ctypes.POINTER(_Result),
    ]
    return library


_library = None


def decode(llrs, params, rntis=(), list_size=8, min_sum=False):
    """Decode N d-domain LLRs of the code described by cb_frames.CodeParams"""
    global _library
    if _library is None:
        _library = _load()

    llrs = np.ascontiguousarray(llrs, dtype=np.float64)
    if llrs.size != params.N:
        raise ValueError(f"{llrs.size} LLRs, expected N = {params.N}")
    frozen = np.ascontiguousarray(params.frozen, dtype=np.uint8)
    interleaver = np.ascontiguousarray(params.interleaver, dtype=np.int32)
    rnti_array = np.ascontiguousarray(list(rntis) or [0], dtype=np.uint16)

    code = _Code(
        params.n, params.K, params.padded_size, int(params.pbch),
        frozen.ctypes.data_as(ctypes.POINTER(ctypes.c_uint8)),
        interleaver.ctypes.data_as(ctypes.POINTER(ctypes.c_int32)),
    )
    options = _Options(list_size, int(min_sum))
    result = _Result()
    status = _library.cb_float_decode(
        ctypes.byref(code), ctypes.byref(options),
        llrs.ctypes.data_as(ctypes.POINTER(ctypes.c_double)),
        rnti_array.ctypes.data_as(ctypes.POINTER(ctypes.c_uint16)),
        len(rntis), ctypes.byref(result),
    )
    if status < 0:
        raise ValueError("decoder rejected its arguments")
    bits = np.frombuffer(bytes(result.bits), dtype=np.uint8)[: params.K].astype(np.int64)
    return Decoded(
        passed=status == 1,
        rnti_index=result.rnti_index,
        metric=result.metric,
        bits=bits,
        payload=bits[: params.payload_size].copy(),
    )
