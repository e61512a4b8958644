#!/usr/bin/env python3
"""Frame generator checks against py3gpp"""

import sys

import numpy as np
import py3gpp
from py3gpp.helper import generate_5g_ranking

import cb_frames as frames

results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
        print(f"PASS {name}")
    else:
        results["failed"] += 1
        print(f"FAIL {name} {detail}")


def random_payload(rng, size):
    return rng.integers(0, 2, size)


def test_encoder_matches_py3gpp(rng):
    # Cover every repetition code at N = 512
    cases = [(size, level) for level in (8, 16) for size in (1, 12, 39, 57, 100, 140)]
    cases.append((frames.PBCH_PAYLOAD_SIZE, "pbch"))
    for size, level in cases:
        pbch = level == "pbch"
        level = frames.PBCH_AGGREGATION_LEVEL if pbch else level
        params = frames.code_params(size, level, pbch=pbch)
        mismatches = 0
        for _ in range(20):
            payload = random_payload(rng, size)
            rnti = None if pbch else int(rng.integers(0, 1 << 16))
            c = frames.crc_attach(frames.pad_payload(payload, params), rnti)
            reference = py3gpp.nrRateMatchPolar(
                py3gpp.nrPolarEncode(c, params.E, nmax=9, iil=True), params.K, params.E
            )
            ours = frames.encode(payload, rnti, level)
            mismatches += int(not np.array_equal(ours, reference))
        label = "PBCH" if pbch else f"A={size} AL={level}"
        check(f"encoder equals py3gpp, {label}", params.N == 512 and mismatches == 0,
              f"N={params.N} mismatching frames={mismatches}")


def test_info_set_matches_py3gpp():
    for size in (12, 64, 140):
        params = frames.code_params(size, 16)
        _, info = generate_5g_ranking(params.K, 512)
        check(f"info set equals py3gpp ranking, K={params.K}",
              np.array_equal(params.info_positions, np.sort(info)))


def test_crc(rng):
    for pbch in (False, True):
        mismatches = 0
        for _ in range(50):
            size = frames.PBCH_PAYLOAD_SIZE if pbch else int(rng.integers(12, 141))
            padded = random_payload(rng, size)
            rnti = None if pbch else int(rng.integers(0, 1 << 16))
            c = frames.crc_attach(padded, rnti)
            expected = frames.crc_remainder(padded, pbch)
            if not pbch:
                mask = np.array([(rnti >> (15 - i)) & 1 for i in range(16)])
                expected[8:] ^= mask
            mismatches += int(not np.array_equal(c[size:], expected))
        check(f"CRC equals polynomial division, {'PBCH' if pbch else 'DCI'}", mismatches == 0,
              f"mismatches={mismatches}")


def test_mother_code_length():
    expected = {1: 128, 2: 256, 4: 512, 8: 512, 16: 512}
    for size in (12, 40, 60):
        for level, length in expected.items():
            if size + 24 > 108 * level:
                continue
            params = frames.code_params(size, level)
            check(f"N for A={size} AL={level}", params.N == length, f"N={params.N}")


def test_rate_matching_modes(rng):
    # Walk all sizes and levels so both sides of the switch are covered
    seen = set()
    shortened_nonzero = 0
    punctured_count_bad = 0
    for level in frames.AGGREGATION_LEVELS:
        for size in range(1, 141):
            try:
                params = frames.code_params(size, level)
            except ValueError:
                continue
            seen.add(params.mode)
            check_frozen = int(np.count_nonzero(~params.frozen)) == params.K
            if not check_frozen:
                punctured_count_bad += 1
            if params.mode == "shortening":
                c = frames.crc_attach(frames.pad_payload(random_payload(rng, size), params), 0x1234)
                d = frames.polar_encode(c, params)
                shortened_nonzero += int(d[params.subblock_map[params.E:]].any())
    check("all three rate-matching modes occur", seen == {"repetition", "puncturing", "shortening"},
          str(seen))
    check("every info set has K positions", punctured_count_bad == 0)
    check("shortened coded bits are zero", shortened_nonzero == 0, f"codes={shortened_nonzero}")


def test_rate_recovery(rng):
    for size, level in ((40, 1), (12, 2), (40, 2), (40, 4), (100, 2), (100, 4), (100, 16)):
        params = frames.code_params(size, level)
        payload = random_payload(rng, size)
        c = frames.crc_attach(frames.pad_payload(payload, params), 0xFFFF)
        d = frames.polar_encode(c, params)
        e = frames.rate_match(d, params)
        values = frames.rate_recover(127 * (1 - 2 * e), params)
        y_positions = np.arange(params.N)
        if params.mode == "puncturing":
            sent = y_positions >= params.N - params.E
        elif params.mode == "shortening":
            sent = y_positions < params.E
        else:
            sent = np.ones(params.N, dtype=bool)
        sent_d = np.zeros(params.N, dtype=bool)
        sent_d[params.subblock_map[sent]] = True
        signs_ok = np.array_equal(values[sent_d] < 0, d[sent_d] == 1)
        if params.mode == "puncturing":
            unsent_ok = np.all(values[~sent_d] == 0)
        elif params.mode == "shortening":
            unsent_ok = np.all(values[~sent_d] == frames.SHORTENED_VALUE)
        else:
            unsent_ok = np.abs(values).max() <= 4 * 127
        check(f"rate recovery, A={size} AL={level} {params.mode}", signs_ok and unsent_ok)


def test_float_recovery_matches_py3gpp(rng):
    params = frames.code_params(64, 16)
    llrs = rng.normal(0.0, 3.0, params.E)
    ours = frames.rate_recover_float(llrs, params)
    reference = py3gpp.nrRateRecoverPolar(llrs, params.K, params.N, discardRepetition=False)
    check("float rate recovery equals py3gpp", np.array_equal(ours, reference))


def test_crc_check(rng):
    params = frames.code_params(57, 4)
    c = frames.crc_attach(frames.pad_payload(random_payload(rng, 57), params), 0xC0DE)
    check("CRC check finds the RNTI", frames.check_crc(c, params, [0x1111, 0xC0DE]) == 1)
    check("CRC check rejects other RNTIs", frames.check_crc(c, params, [0x1111, 0xC0DF]) is None)
    c[3] ^= 1
    check("CRC check rejects a bit error", frames.check_crc(c, params, [0xC0DE]) is None)


def test_channel(rng):
    bits = np.zeros(200000, dtype=np.int64)
    llrs = frames.qpsk_awgn_llrs(bits, 0.0, rng)
    mean, variance = llrs.mean(), llrs.var()
    check("AWGN LLRs are consistent", abs(mean - 2.0) < 0.05 and abs(variance - 4.0) < 0.1,
          f"mean={mean:.3f} var={variance:.3f}")
    quantized = frames.to_int8(np.array([-1000.0, -15.9, 0.2, 40.0]), 4.0)
    check("8-bit LLRs saturate at 127", quantized.tolist() == [-127, -64, 1, 127])


def main():
    rng = np.random.default_rng(20240)
    print("Checking the frame generator against py3gpp")
    test_encoder_matches_py3gpp(rng)
    test_info_set_matches_py3gpp()
    test_crc(rng)
    test_mother_code_length()
    test_rate_matching_modes(rng)
    test_rate_recovery(rng)
    test_float_recovery_matches_py3gpp(rng)
    test_crc_check(rng)
    test_channel(rng)
    print(f"{results['passed']} passed, {results['failed']} failed")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
