#!/usr/bin/env python3
"""Float model checks"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "gen"))

import cb_float  # noqa: E402
import cb_frames as frames  # noqa: E402

results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
        print(f"PASS {name}")
    else:
        results["failed"] += 1
        print(f"FAIL {name} {detail}")


def transmit(rng, params, rnti, es_n0=None):
    payload = rng.integers(0, 2, params.payload_size)
    level = params.aggregation_level
    bits = frames.encode(payload, None if params.pbch else rnti, level)
    if es_n0 is None:
        llrs = 20.0 * (1.0 - 2.0 * bits)
    else:
        llrs = frames.qpsk_awgn_llrs(bits, es_n0, rng)
    return payload, llrs


def test_noiseless(rng):
    # Both sides of the puncture/shorten switch, repetition and PBCH
    cases = [(40, 1, False), (100, 2, False), (12, 2, False), (40, 4, False),
             (140, 8, False), (64, 16, False), (32, 8, True)]
    for size, level, pbch in cases:
        params = frames.code_params(size, level, pbch=pbch)
        for list_size in (1, 2, 8):
            for min_sum in (False, True):
                payload, llrs = transmit(rng, params, 0x4601)
                recovered = frames.rate_recover_float(llrs, params)
                rntis = [] if pbch else [0x0001, 0x4601]
                result = cb_float.decode(recovered, params, rntis, list_size, min_sum)
                ok = (result.passed and np.array_equal(result.payload, payload)
                      and result.rnti_index == (0 if pbch else 1))
                check(f"noiseless {params.mode} A={size} AL={level} L={list_size} "
                      f"{'min-sum' if min_sum else 'exact'}", ok)


def test_wrong_rnti(rng):
    params = frames.code_params(40, 4)
    _, llrs = transmit(rng, params, 0x1234)
    result = cb_float.decode(frames.rate_recover_float(llrs, params), params, [0x1235, 0x4321])
    check("unlisted RNTI fails the CRC", not result.passed and result.rnti_index == -1)


def test_int8_recovery(rng):
    # Shortened positions at 511 as the design recovers them
    params = frames.code_params(100, 2)
    payload, llrs = transmit(rng, params, 0xBEEF, es_n0=4.0)
    values = frames.rate_recover(frames.to_int8(llrs, 8.0), params).astype(np.float64)
    result = cb_float.decode(values / 8.0, params, [0xBEEF], 8)
    check("8-bit recovered values decode", result.passed and np.array_equal(result.payload, payload))


def test_list_gain(rng):
    params = frames.code_params(140, 4)
    failures = {1: 0, 8: 0}
    for _ in range(150):
        payload, llrs = transmit(rng, params, 0x7777, es_n0=-1.0)
        recovered = frames.rate_recover_float(llrs, params)
        for list_size in failures:
            result = cb_float.decode(recovered, params, [0x7777], list_size)
            if not (result.passed and np.array_equal(result.payload, payload)):
                failures[list_size] += 1
    check("L=8 fails less often than L=1", failures[8] < failures[1],
          f"failures {failures}")
    print(f"  block errors over 150 frames: L=1 {failures[1]}, L=8 {failures[8]}")


def test_noise_only(rng):
    params = frames.code_params(40, 4)
    passes = 0
    for _ in range(200):
        llrs = frames.noise_llrs(params.E, 0.0, rng)
        result = cb_float.decode(frames.rate_recover_float(llrs, params), params, [1, 2, 3, 4], 8)
        passes += int(result.passed)
    check("noise-only candidates rarely pass", passes <= 1, f"passes={passes}")


def test_bad_arguments():
    params = frames.code_params(40, 4)
    try:
        cb_float.decode(np.zeros(params.N), params, [1], list_size=9)
    except ValueError:
        check("list size 9 is rejected", True)
    else:
        check("list size 9 is rejected", False)


def main():
    rng = np.random.default_rng(99)
    print("Checking the floating-point CA-SCL model")
    test_noiseless(rng)
    test_wrong_rnti(rng)
    test_int8_recovery(rng)
    test_list_gain(rng)
    test_noise_only(rng)
    test_bad_arguments()
    print(f"{results['passed']} passed, {results['failed']} failed")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
