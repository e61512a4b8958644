#!/usr/bin/env python3
"""Self-test of the bit-exact model against the frame generator"""

import argparse
import copy
import sys
import zlib
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(REPO / "dv" / "gen"))

import cb_frames  # noqa: E402
import cbm  # noqa: E402
import cbm_image  # noqa: E402
import ref_decoder  # noqa: E402

DCI_SIZES = (1, 12, 20, 23, 24, 39, 40, 57, 64, 70, 84, 100, 120, 140)
LEVELS = (1, 2, 4, 8, 16)


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, text):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL:", text, flush=True)
        return condition


def uniform_image(step, three_bit=False, termination=None):
    """Min-sum tables on a uniform quantizer, thresholds of every class as given"""
    tables = cbm_image.min_sum(step, three_bit)
    if termination is not None:
        tables.termination[:] = termination
    return cbm_image.pack(tables)


def quantize(thresholds, three_bit, value):
    if value == 511:
        return 7
    count = 3 if three_bit else 7
    magnitude = sum(1 for t in range(count) if abs(value) >= thresholds[t])
    return (8 if value < 0 else 0) | magnitude


def check_images(checker):
    print("images: CRC-32 and quantizer", flush=True)
    rng = np.random.default_rng(3)
    good = uniform_image(32)
    checker.check(cbm.image_check(good), "CRC-32 of a packed image")
    for _ in range(20):
        bad = bytearray(good)
        position = int(rng.integers(0, 1008 * 8))
        bad[position // 8] ^= 1 << (position % 8)
        checker.check(not cbm.image_check(bad), f"CRC-32 misses flipped bit {position}")
    checker.check(zlib.crc32(good[:1008]) == int.from_bytes(good[1008:1012], "little"),
                  "CRC-32 field layout")

    for three_bit in (False, True):
        tables = cbm_image.Tables(three_bit=three_bit)
        tables.thresholds = sorted(int(v) for v in rng.integers(0, 1024, 7))
        data = cbm_image.pack(tables)
        values = list(range(-512, 512, 7)) + [-512, -511, 0, 511] + list(tables.thresholds)
        mismatches = [v for v in values
                      if cbm.quantize(data, v) != quantize(tables.thresholds, three_bit, v)]
        checker.check(not mismatches, f"quantizer three_bit={three_bit} at {mismatches[:4]}")

        # The shortened value is magnitude 7 even where it reaches no threshold
        tables.thresholds = [600] * 7
        data = cbm_image.pack(tables)
        got = [cbm.quantize(data, v) for v in (511, 510, -511, 600)]
        want = [7, 0, 8, 3 if three_bit else 7]
        checker.check(got == want, f"+511 and neighbours three_bit={three_bit}: {got}, "
                                   f"expected {want}")


def check_code_params(checker):
    print("code construction against the frame generator", flush=True)
    cases = [(a, level, False) for a in range(1, 141) for level in LEVELS] + [(32, 8, True)]
    modes_seen = set()
    for a, level, pbch in cases:
        padded = 32 if pbch else max(a, 12)
        expected_valid = padded + 24 <= 108 * level
        got = cbm.code_params(a, level, pbch)
        if not expected_valid:
            checker.check(got is None, f"A={a} AL={level} should be invalid")
            continue
        params = cb_frames.code_params(a, level, pbch=pbch)
        ok = (got is not None and got["N"] == params.N and got["mode"] == params.mode
              and np.array_equal(got["frozen"], params.frozen))
        checker.check(ok, f"code of A={a} AL={level} pbch={pbch}")
        rate = 0 if params.K <= 56 else (1 if params.K <= 100 else 2)
        expected_class = 3 * (params.n - 7) + rate
        checker.check(params.N in (128, 256, 512) and got is not None
                      and got["class"] == expected_class,
                      f"class of A={a} AL={level} pbch={pbch}: {got and got['class']}, "
                      f"expected {expected_class}")
        modes_seen.add((params.N, params.mode))
    print("  N and modes covered:", sorted(modes_seen), flush=True)
    checker.check(cbm.code_class(32, 8, True) == 6, "PBCH is class 6")
    checker.check(cbm.code_params(32, 4, True) is None, "PBCH below level 8 is invalid")


def check_rate_recovery(checker):
    print("rate recovery against the frame generator", flush=True)
    rng = np.random.default_rng(4)
    for a, level, pbch in [(20, 1, False), (64, 1, False), (40, 2, False), (100, 2, False),
                           (57, 4, False), (140, 8, False), (12, 16, False), (32, 8, True)]:
        params = cb_frames.code_params(a, level, pbch=pbch)
        llrs = rng.integers(-128, 128, params.E)
        llrs[:4] = -128
        expected = cb_frames.rate_recover(llrs, params)
        got = cbm.rate_recover(llrs, a, level, pbch)
        checker.check(np.array_equal(got, expected), f"recovered values A={a} AL={level}")


def check_set_choice(checker):
    print("set choice", flush=True)
    rng = np.random.default_rng(5)
    for trial in range(50):
        e = 108 * int(rng.choice(LEVELS))
        llrs = rng.integers(-128, 128, e) // int(rng.integers(1, 16))
        bounds = np.sort(rng.integers(0, 4096, 15))
        total = int(np.sum(np.minimum(np.abs(llrs), 127)))
        expected = int(np.sum(16 * total >= bounds.astype(np.int64) * e))
        checker.check(cbm.choose_set(llrs, bounds) == expected, f"set choice trial {trial}")
        checker.check(cbm.choose_set(llrs, bounds, True, 11) == 11, "forced set")


def frame(rng, a, level, rnti, es_n0, scale=8.0):
    payload = rng.integers(0, 2, a)
    bits = cb_frames.encode(payload, rnti, level)
    llrs = cb_frames.to_int8(cb_frames.qpsk_awgn_llrs(bits, es_n0, rng), scale)
    return payload, bits, llrs


def rnti_list(rng, rnti):
    count = int(rng.integers(1, 9))
    others = [int(v) for v in rng.choice(0x10000, 16, replace=False) if v != rnti][: count - 1]
    position = int(rng.integers(0, count))
    others.insert(position, rnti)
    return others, position


def check_decoding(checker, frames, es_n0):
    print(f"high-SNR decoding of {frames} frames at Es/N0 {es_n0} dB", flush=True)
    rng = np.random.default_rng(6)
    images = {False: uniform_image(32), True: uniform_image(48, three_bit=True)}
    cases = [(a, level) for a in DCI_SIZES for level in LEVELS if max(a, 12) + 24 <= 108 * level]
    counts = {}
    for index in range(frames):
        three_bit = bool(index % 2)
        list_size = (2, 4, 8)[index % 3]
        if index % 10 == 9:
            a, level, pbch, rnti = 32, 8, True, None
            rntis, position = [], 0xF
        else:
            a, level = cases[int(rng.integers(0, len(cases)))]
            pbch, rnti = False, int(rng.integers(0, 0x10000))
            rntis, position = rnti_list(rng, rnti)
        payload, _, llrs = frame(rng, a, level, rnti, es_n0)
        result = cbm.decode(llrs, a, level, images[three_bit], list_size, rntis, pbch)
        padded = 32 if pbch else max(a, 12)
        ok = (result.status == 0 and result.rnti_index == position
              and np.array_equal(result.payload[:a], payload)
              and not result.payload[a:].any())
        key = (cb_frames.code_params(a, level, pbch=pbch).mode, three_bit)
        counts[key] = counts.get(key, 0) + 1
        checker.check(ok, f"frame {index}: A={a} AL={level} L={list_size} 3bit={three_bit} "
                          f"-> {result.status_name} rnti {result.rnti_index}/{position} "
                          f"padded {padded}")
    print("  frames per mode and index width:", dict(sorted(counts.items())), flush=True)


def check_extremes(checker):
    print("all-zero, saturated and noise-only candidates", flush=True)
    rng = np.random.default_rng(7)
    image = uniform_image(32)
    for a, level in [(40, 1), (40, 2), (140, 4), (140, 8), (57, 16)]:
        rnti = 0x1234
        payload = rng.integers(0, 2, a)
        bits = cb_frames.encode(payload, rnti, level)
        saturated = np.where(bits == 0, 127, -128)
        result = cbm.decode(saturated, a, level, image, 8, [rnti])
        checker.check(result.status == 0 and np.array_equal(result.payload[:a], payload),
                      f"saturated codeword A={a} AL={level}")
        zero = cbm.decode(np.zeros(108 * level), a, level, image, 8, [rnti])
        again = cbm.decode(np.zeros(108 * level), a, level, image, 8, [rnti])
        same = (zero.status, zero.metric) == (again.status, again.metric) and \
            np.array_equal(zero.payload, again.payload)
        checker.check(zero.status in (0, 1, 2) and same,
                      f"all-zero LLRs A={a} AL={level} repeatable")

    # Noise only, with a false-alarm budget far above the expected rate
    statuses = np.zeros(3, dtype=int)
    leaves = []
    frames = 300
    for index in range(frames):
        a, level = [(40, 2), (140, 8), (24, 4)][index % 3]
        llrs = cb_frames.to_int8(cb_frames.noise_llrs(108 * level, 0.0, rng), 8.0)
        rntis = [int(v) for v in rng.integers(0, 0x10000, 4)]
        result = cbm.decode(llrs, a, level, image, 8, rntis)
        statuses[result.status] += 1
        n = cbm.code_params(a, level)["N"]
        leaves.append(result.leaves / n)
    print(f"  noise only: ok {statuses[0]} crc-fail {statuses[1]} early-term {statuses[2]}, "
          f"mean leaves decoded {np.mean(leaves):.2f}", flush=True)
    checker.check(statuses[0] <= 1, f"noise-only false alarms {statuses[0]} of {frames}")
    checker.check(statuses[2] > frames // 2, "CRC test ends most noise-only decodes")


def check_termination(checker):
    print("checkpoint thresholds by code class", flush=True)
    rng = np.random.default_rng(8)
    for a, level in [(40, 2), (140, 8), (12, 1), (64, 4)]:
        code_class = cbm.code_class(a, level)
        n = cbm.code_params(a, level)["N"]
        _, _, llrs = frame(rng, a, level, 0x55, 1.0)

        # Only the pair's own class may stop it
        own = np.full((9, 3), 0xFFFF)
        own[code_class] = 0
        others = np.zeros((9, 3), dtype=np.int64)
        others[code_class] = 0xFFFF
        stopped = cbm.decode(llrs, a, level, uniform_image(32, termination=own), 8, [0x55])
        free = cbm.decode(llrs, a, level, uniform_image(32, termination=others), 8, [0x55])
        reference = cbm.decode(llrs, a, level, uniform_image(32), 8, [0x55])
        print(f"  A={a} AL={level} class {code_class}: {stopped.status_name} after "
              f"{stopped.leaves} of {n} leaves, metric {stopped.metric}", flush=True)
        checker.check(stopped.status == 2 and stopped.metric > 0 and stopped.leaves <= 3 * n // 4,
                      f"threshold 0 of class {code_class} stops at a checkpoint A={a} AL={level}")
        checker.check(not stopped.payload.any() and stopped.rnti_index == 0xF,
                      "early-terminated result carries no payload")
        same = (free.status, free.metric, free.leaves) == \
            (reference.status, reference.metric, reference.leaves)
        checker.check(same and np.array_equal(free.payload, reference.payload),
                      f"thresholds of other classes leave A={a} AL={level} alone")


def check_depths(checker):
    print("f and g tables by depth", flush=True)
    rng = np.random.default_rng(11)
    clean = cbm_image.min_sum(32)

    # Inverted depth-1 g tables break the first operation of every length
    broken = cbm_image.min_sum(32)
    broken.g[0] ^= 8
    broken.f[0] = 0
    broken_image = cbm_image.pack(broken)
    for a, level in [(40, 1), (40, 2), (140, 8)]:
        payload, _, llrs = frame(rng, a, level, 0x77, 12.0)
        good = cbm.decode(llrs, a, level, cbm_image.pack(clean), 8, [0x77])
        bad = cbm.decode(llrs, a, level, broken_image, 8, [0x77])
        n = cbm.code_params(a, level)["N"]
        checker.check(good.status == 0 and np.array_equal(good.payload[:a], payload),
                      f"clean tables decode N={n}")
        checker.check(bad.status != 0, f"depth-1 tables are used first at N={n}")

    # Depths 8 and 9 lie below the leaves of N = 128
    deep = cbm_image.min_sum(32)
    deep.g[7:] ^= 8
    deep.metric[7:] = 63
    deep_image = cbm_image.pack(deep)
    differs = 0
    for index in range(20):
        a = (12, 40, 60)[index % 3]
        _, _, llrs = frame(rng, a, 1, 0x77, 2.0)
        one = cbm.decode(llrs, a, 1, cbm_image.pack(clean), 8, [0x77])
        two = cbm.decode(llrs, a, 1, deep_image, 8, [0x77])
        differs += int((one.status, one.metric, one.leaves) != (two.status, two.metric, two.leaves)
                       or not np.array_equal(one.payload, two.payload))
    checker.check(differs == 0, f"depth 8 and 9 tables change {differs} of 20 decodes at N=128")


def reference_cases():
    """Codes of every class at every list size and both index widths"""
    cases = [(12, 1), (40, 1), (64, 1), (80, 1), (12, 2), (60, 2), (100, 2), (140, 2),
             (20, 4), (57, 4), (120, 4), (12, 8), (70, 16), (140, 16)]
    return [(a, level, False) for a, level in cases] + [(32, 8, True)]


def check_reference(checker, frames):
    print(f"model against the reference decoder on {frames} index frames", flush=True)
    rng = np.random.default_rng(12)
    cases = reference_cases()
    classes = set()
    statuses = np.zeros(3, dtype=int)
    for index in range(frames):
        a, level, pbch = cases[index % len(cases)]
        three_bit = bool(rng.integers(0, 2))
        list_size = int(rng.choice((2, 4, 8)))
        tables = cbm_image.random_tables(rng, three_bit)
        params = cb_frames.code_params(a, level, pbch=pbch)
        code_class = ref_decoder.code_class(params.n, params.K)
        classes.add(code_class)

        # Loose thresholds, sometimes tight enough to stop
        tables.termination[:] = 0xFFFF
        if index % 3:
            tables.termination[code_class] = sorted(int(v) for v in rng.integers(0, 400, 3))
        image = cbm_image.pack(tables)

        # Codeword signs with flips, random magnitudes
        rntis = [] if pbch else [int(v) for v in rng.integers(0, 0x10000, int(rng.integers(1, 9)))]
        rnti = None if pbch else rntis[int(rng.integers(0, len(rntis)))]
        payload = rng.integers(0, 2, a)
        c = cb_frames.crc_attach(cb_frames.pad_payload(payload, params), rnti)
        d = cb_frames.polar_encode(c, params)
        flips = rng.random(params.N) < float(rng.choice((0.0, 0.03, 0.1, 0.5)))
        top = 4 if three_bit else 8
        indices = ((d ^ flips) << 3) | rng.integers(0, top, params.N)

        got = cbm.decode_indices(indices, a, level, image, list_size, rntis, pbch)
        want = ref_decoder.Decoder(params, tables, list_size, rntis).run(indices)
        statuses[want[0]] += 1
        ok = (got.status, got.rnti_index, got.metric, got.leaves, got.checkpoint_metric) == \
            (want[0], want[1], want[2], want[4], want[5]) \
            and list(got.payload[:params.padded_size]) == want[3]
        checker.check(ok, f"frame {index}: A={a} AL={level} pbch={pbch} L={list_size} "
                          f"3bit={three_bit}: model {got.status_name} rnti {got.rnti_index} "
                          f"metric {got.metric} leaves {got.leaves} {got.checkpoint_metric}, "
                          f"reference {want[0]} rnti {want[1]} metric {want[2]} leaves {want[4]} "
                          f"{want[5]}")
    print(f"  classes {sorted(classes)}, reference outcomes ok {statuses[0]} "
          f"crc-fail {statuses[1]} early-term {statuses[2]}", flush=True)
    checker.check(classes == set(range(9)), f"reference cases cover classes {sorted(classes)}")
    checker.check(all(statuses > 0), "reference cases reach every outcome")


def clamped(tables):
    """Copy of 3-bit tables as the old clamped mode read them, for contrast only"""
    other = copy.deepcopy(tables)
    other.f = np.minimum(other.f, 3)
    other.g = (other.g & 8) | np.minimum(other.g & 7, 3)
    other.metric[:, 4:] = other.metric[:, 3:4]
    return other


def check_three_bit(checker, frames):
    print(f"3-bit mode without clamps on {frames} index frames", flush=True)
    rng = np.random.default_rng(13)

    # Metric entries above magnitude 3 that differ from magnitude 3
    tables = cbm_image.min_sum(32, three_bit=True)
    for d in range(cbm_image.DEPTHS):
        tables.metric[d] = [0, 2, 4, 6, 11, 17, 23, 29]
    image = cbm_image.pack(tables)
    old = clamped(tables)
    differ = 0
    for index in range(frames):
        a, level, pbch = reference_cases()[index % len(reference_cases())]
        params = cb_frames.code_params(a, level, pbch=pbch)
        rntis = [] if pbch else [0x3A5C, 0x0101]
        payload = rng.integers(0, 2, a)
        c = cb_frames.crc_attach(cb_frames.pad_payload(payload, params),
                                 None if pbch else rntis[index % 2])
        d = cb_frames.polar_encode(c, params)
        flips = rng.random(params.N) < 0.08
        indices = ((d ^ flips) << 3) | rng.integers(0, 4, params.N)
        got = cbm.decode_indices(indices, a, level, image, 8, rntis, pbch)
        want = ref_decoder.Decoder(params, tables, 8, rntis).run(indices)
        before = ref_decoder.Decoder(params, old, 8, rntis).run(indices)
        differ += int(before[2] != want[2] or before[0] != want[0])
        ok = (got.status, got.rnti_index, got.metric, got.leaves) == \
            (want[0], want[1], want[2], want[4]) \
            and list(got.payload[:params.padded_size]) == want[3]
        checker.check(ok, f"3-bit frame {index}: A={a} AL={level}: model {got.status_name} "
                          f"metric {got.metric}, reference {want[0]} metric {want[2]}")
    print(f"  {differ} of {frames} decodes differ from a clamped decode", flush=True)
    checker.check(differ > frames // 4, f"magnitudes 4 to 7 after depth 1 change only {differ} "
                                        f"of {frames} decodes")

    # Shortened code: positions from E up are known bits of magnitude 7
    a, level = 24, 1
    params = cb_frames.code_params(a, level)
    checker.check(params.mode == "shortening", f"A={a} AL={level} is {params.mode}")
    sevens = 0
    tables = cbm_image.min_sum(48, three_bit=True)
    tables.metric[:, 7] = 63
    image = cbm_image.pack(tables)
    for index in range(frames):
        payload, _, llrs = frame(rng, a, level, 0x2222, 6.0)
        values = cb_frames.rate_recover(llrs, params)
        indices = [quantize(tables.thresholds, True, int(v)) for v in values]
        sevens += sum(1 for v in indices if v & 7 == 7)
        got = cbm.decode(llrs, a, level, image, 8, [0x2222])
        want = ref_decoder.Decoder(params, tables, 8, [0x2222]).run(indices)
        ok = (got.status, got.rnti_index, got.metric, got.leaves) == \
            (want[0], want[1], want[2], want[4]) \
            and list(got.payload[:params.padded_size]) == want[3]
        checker.check(ok, f"shortened 3-bit frame {index}: model {got.status_name} metric "
                          f"{got.metric}, reference {want[0]} metric {want[2]}")
        checker.check(want[0] == 0 and list(want[3][:a]) == list(payload),
                      f"shortened 3-bit frame {index} decodes")
    checker.check(sevens == frames * (params.N - params.E),
                  f"{sevens} channel indices of magnitude 7, expected "
                  f"{frames * (params.N - params.E)}")


def stop_position(a, level, pbch=False):
    """Level index and K bucket of a pair, as the interface specification numbers them"""
    k = 56 if pbch else max(a, 12) + 24
    return (5 if pbch else [1, 2, 4, 8, 16].index(level)), (k - 36) // 8


def stop_image(bits, step=32):
    tables = cbm_image.min_sum(step)
    for level, bucket in bits:
        tables.stop[level, bucket] = 1
    return cbm_image.pack(tables)


def check_stop(checker):
    print("stop bits by level and K bucket", flush=True)
    rng = np.random.default_rng(14)
    plain = stop_image([])

    # Bucket edges at every level
    cases = [(a, level, False) for level in LEVELS for a in (1, 12, 19, 20, 27, 28, 100, 140)
             if max(a, 12) + 24 <= 108 * level] + [(32, 8, True)]
    for a, level, pbch in cases:
        position = stop_position(a, level, pbch)
        level_index, bucket = position
        near = [(level_index, bucket - 1), (level_index, bucket + 1),
                ((level_index + 1) % 6, bucket)]
        near = [(l, b) for l, b in near if 0 <= b < 17]
        checker.check(cbm.stop_bit(stop_image([position]), a, level, pbch) is True,
                      f"stop bit {position} of A={a} AL={level} pbch={pbch}")
        checker.check(cbm.stop_bit(stop_image(near), a, level, pbch) is False,
                      f"neighbours {near} leave A={a} AL={level} pbch={pbch} alone")
    everything = cbm_image.Tables()
    everything.stop[:] = 1
    everything = cbm_image.pack(everything)
    field = int.from_bytes(everything[16:32], "little")
    expected = sum(((1 << 17) - 1) << (20 * level) for level in range(6))
    checker.check(field == expected, f"stop bits in beat 1: {field:032x}")

    # Snapshots: the chosen set stops, others and forced sets do not
    bounds = [16 * 8 * m for m in range(1, 16)]
    rnti = 0x4321
    for a, level in [(40, 2), (140, 8), (12, 1), (57, 16)]:
        payload, _, llrs = frame(rng, a, level, rnti, 6.0)
        total = int(np.sum(np.abs(np.maximum(llrs, -127))))
        chosen = sum(1 for b in bounds if 16 * total >= b * 108 * level)
        position = stop_position(a, level)
        images = {s: plain for s in range(16)}
        reference = cbm.decode_snapshot(llrs, a, level, images, 0xFFFF, bounds, 8, [rnti])
        checker.check(reference.status == 0 and reference.set == chosen
                      and np.array_equal(reference.payload[:a], payload),
                      f"A={a} AL={level} decodes with set {reference.set} (expected {chosen})")

        images[chosen] = stop_image([position])
        stopped = cbm.decode_snapshot(llrs, a, level, images, 0xFFFF, bounds, 8, [rnti])
        checker.check((stopped.status, stopped.metric, stopped.rnti_index, stopped.set,
                       stopped.leaves) == (2, 0, 0xF, chosen, 0)
                      and not stopped.payload.any(),
                      f"A={a} AL={level} stopped in set {chosen}: {stopped.status_name} metric "
                      f"{stopped.metric} rnti {stopped.rnti_index} set {stopped.set} "
                      f"leaves {stopped.leaves}")

        forced = cbm.decode_snapshot(llrs, a, level, images, 0xFFFF, bounds, 8, [rnti],
                                     force=True, forced_set=chosen)
        direct = cbm.decode(llrs, a, level, images[chosen], 8, [rnti])
        checker.check(forced.status == 0 and forced.set == chosen
                      and (forced.metric, forced.leaves) == (direct.metric, direct.leaves)
                      and np.array_equal(forced.payload[:a], payload),
                      f"forced set {chosen} with its stop bit decodes A={a} AL={level}: "
                      f"{forced.status_name}")

        images = {s: stop_image([position]) for s in range(16) if s != chosen}
        images[chosen] = plain
        other = cbm.decode_snapshot(llrs, a, level, images, 0xFFFF, bounds, 8, [rnti])
        checker.check((other.status, other.metric, other.leaves) ==
                      (reference.status, reference.metric, reference.leaves),
                      f"stop bits of other sets leave A={a} AL={level} alone")

        unmapped = cbm.decode_snapshot(llrs, a, level, images, 0xFFFF & ~(1 << chosen), bounds,
                                       8, [rnti])
        checker.check(unmapped.status == 4 and unmapped.set == chosen,
                      f"an unmapped set gives no-table before any stop: {unmapped.status_name}")

    # Record of a stopped pair
    units = 16
    fill = rng.integers(-30, 31, 108 * units)
    job = cbm.Job()
    job.header0 = 0x0A0B | (3 << 24)
    job.header1 = 2 | (1 << 16)
    job.size[0] = (1 << 31) | 40
    job.rnti[0] = rnti
    job.cand[0] = 4 | (2 << 8) | (1 << 16)
    job.cand[1] = 8 | (4 << 8) | (1 << 16)
    total = int(np.sum(np.abs(np.maximum(fill[108 * 4:108 * 6], -127))))
    chosen = sum(1 for b in bounds if 16 * total >= b * 216)
    images = {s: plain for s in range(16)}
    images[chosen] = stop_image([stop_position(40, 2)])
    records = cbm.job_records(job, fill, units, 0x1F2E, 0xFFFF, bounds, images)
    value = int.from_bytes(records[0], "little")
    fields = {"status": (value >> 32) & 0xF, "set": (value >> 40) & 0xF,
              "rnti index": (value >> 44) & 0xF, "rnti": (value >> 48) & 0xFFFF,
              "metric": (value >> 64) & 0xFFFF, "generation": (value >> 80) & 0xFFFF,
              "cycles": (value >> 96) & 0xFFF, "A'": (value >> 108) & 0xFF,
              "payload": value >> 116}
    want = {"status": 2, "set": chosen, "rnti index": 0xF, "rnti": 0, "metric": 0,
            "generation": 0x1F2E, "cycles": 0, "A'": 40, "payload": 0}
    checker.check(fields == want, f"stopped record {fields}, expected {want}")
    second = int.from_bytes(records[1], "little")
    checker.check((second >> 32) & 0xF != 2 or (second >> 64) & 0xFFFF != 0,
                  "the level 4 pair of the same job is decoded")


def check_jobs(checker):
    print("job records", flush=True)
    rng = np.random.default_rng(9)
    units = 40
    fill = rng.integers(-20, 21, 108 * units)
    rnti = 0xBEEF
    payload_40 = rng.integers(0, 2, 40)
    fill[108 * 8:108 * 12] = np.where(cb_frames.encode(payload_40, rnti, 4) == 0, 100, -100)
    payload_pbch = rng.integers(0, 2, 32)
    fill[108 * 16:108 * 24] = np.where(cb_frames.encode(payload_pbch, None, 8) == 0, 90, -90)

    job = cbm.Job()
    job.header0 = 0x1234 | (7 << 16) | (3 << 24)
    job.header1 = 5 | (2 << 16)
    job.size[0] = (1 << 31) | 40
    job.size[1] = (1 << 31) | (1 << 8) | 32
    job.size[2] = 60
    job.size[3] = (1 << 31) | 140
    job.rnti[0] = 0x0001
    job.rnti[1] = rnti
    job.cand[0] = 8 | (4 << 8) | (0b1011 << 16)
    job.cand[1] = 16 | (8 << 8) | (0b0010 << 16)
    job.cand[2] = 38 | (4 << 8) | (0b0001 << 16)
    job.cand[3] = 0 | (1 << 8) | (0b1000 << 16)
    job.cand[4] = 4 | (3 << 8) | (0b0100 << 16)

    images = {0: uniform_image(32), 1: uniform_image(32)}
    bounds = [16 * 40] + [4095] * 14
    records = cbm.job_records(job, fill, units, 9, 0b11, bounds, images)
    fields = [int.from_bytes(record, "little") for record in records]
    status = [(value >> 32) & 0xF for value in fields]
    # The A = 140 pair on the A = 40 frame cannot pass its CRC
    expected = [0, 3, status[2] if status[2] in (1, 2) else 1, 0, 3, 3, 3]
    checker.check(len(records) == 7, f"pair count {len(records)}")
    checker.check(status == expected, f"statuses {status}, expected {expected}")
    checker.check([(value >> 16) & 0xFF for value in fields] == list(range(7)), "pair numbers")
    checker.check([(value >> 24) & 0xFF for value in fields] == [0, 0, 0, 1, 2, 3, 4],
                  "candidate indices")
    checker.check([(value >> 36) & 3 for value in fields] == [0, 1, 3, 1, 0, 3, 2], "size indices")
    first = fields[0]
    checker.check(first & 0xFFFF == 0x1234 and (first >> 38) & 3 == 3, "job tag and list code")
    checker.check((first >> 44) & 0xF == 1 and (first >> 48) & 0xFFFF == rnti, "matched RNTI")
    checker.check((first >> 80) & 0xFFFF == 9 and (first >> 108) & 0xFF == 40, "generation and A'")
    got = [(first >> (116 + j)) & 1 for j in range(40)]
    checker.check(got == list(payload_40), "DCI payload in the record")
    pbch = fields[3]
    got = [(pbch >> (116 + j)) & 1 for j in range(32)]
    checker.check(got == list(payload_pbch) and (pbch >> 44) & 0xF == 0xF, "PBCH record")
    checker.check(all((value >> 44) & 0xF == 0xF and value >> 64 == 0
                      for value, s in zip(fields, status) if s == 3), "invalid records are empty")

    # The word interface for DPI-C gives the same records
    words = np.array([job.header0, job.header1] + list(job.size) + list(job.rnti)
                     + list(job.cand), dtype=np.uint32).view(np.int32)
    store = bytearray(16 * 1024)
    for number, data in images.items():
        store[1024 * number:1024 * (number + 1)] = data
    image_words = np.frombuffer(bytes(store), dtype="<i4").copy()
    fill_words = np.ascontiguousarray(fill, dtype=np.int32)
    bound_words = np.array(bounds, dtype=np.int32)
    for pair, record in enumerate(records):
        out = np.zeros(8, dtype=np.int32)
        cbm.library().cbm_dpi_pair_record(
            words.ctypes.data, pair, fill_words.ctypes.data, units, 9, 0b11,
            bound_words.ctypes.data, image_words.ctypes.data, out.ctypes.data)
        checker.check(out.astype("<i4").tobytes() == record, f"word interface, pair {pair}")

    # An unmapped chosen set reports no-table with the set and generation
    records = cbm.job_records(job, fill, units, 9, 0b01, bounds, images)
    value = int.from_bytes(records[0], "little")
    checker.check((value >> 32) & 0xF == 4 and (value >> 40) & 0xF == 1
                  and (value >> 80) & 0xFFFF == 9, "no-table record")


def check_committed_sets(checker):
    print("committed table sets", flush=True)
    folder = REPO / "tables" / "images"
    bounds = [int(line.split()[0]) for line in (folder / "boundaries.txt").read_text().splitlines()
              if line.strip()]
    checker.check(len(bounds) == 15, f"{len(bounds)} boundaries in boundaries.txt")
    rng = np.random.default_rng(10)
    for family in ("uniform4", "uniform3", "ib4", "ib3"):
        images = {s: (folder / f"{family}_{s:02d}.bin").read_bytes() for s in range(16)}
        checker.check(all(cbm.image_check(data) for data in images.values()),
                      f"{family} images pass their CRC-32")
        reserved = sum(((1 << 3) - 1) << (20 * level + 17) for level in range(6)) | (0xFF << 120)
        old_layout = [s for s, data in images.items()
                      if int.from_bytes(data[16:32], "little") & reserved
                      or not any(data[56 * 16:63 * 16])]
        if not checker.check(not old_layout, f"{family} sets {old_layout} use reserved bits of "
                                             "beat 1 or have no tail block (an older image "
                                             "layout)"):
            continue
        errors = 0
        for index in range(24):
            a, level = [(40, 2), (64, 4), (140, 8)][index % 3]
            payload, _, llrs = frame(rng, a, level, 0x4601, 3.0 + index % 4)
            result = cbm.decode_snapshot(llrs, a, level, images, 0xFFFF, bounds, 8, [0x4601])
            errors += int(result.status != 0 or not np.array_equal(result.payload[:a], payload))
        checker.check(errors == 0, f"{family} sets fail {errors} of 24 clean frames")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=1000)
    parser.add_argument("--es-n0", type=float, default=10.0)
    parser.add_argument("--reference-frames", type=int, default=140)
    args = parser.parse_args(argv)

    checker = Checker()
    cbm.library()
    check_images(checker)
    check_code_params(checker)
    check_rate_recovery(checker)
    check_set_choice(checker)
    check_decoding(checker, args.frames, args.es_n0)
    check_extremes(checker)
    check_termination(checker)
    check_depths(checker)
    check_reference(checker, args.reference_frames)
    check_three_bit(checker, 30)
    check_stop(checker)
    check_jobs(checker)
    check_committed_sets(checker)
    print(f"{checker.passed} passed, {checker.failed} failed")
    return 1 if checker.failed else 0


if __name__ == "__main__":
    sys.exit(main())
