#!/usr/bin/env python3
"""Table image checks"""

import math
import sys
import tempfile
from pathlib import Path

import numpy as np

TABLES_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(TABLES_DIR))
sys.path.insert(0, str(TABLES_DIR.parent / "dv" / "gen"))

import cb_frames as frames  # noqa: E402
import gen_tables  # noqa: E402
import image  # noqa: E402

IMAGES = TABLES_DIR / "images"
KINDS = ("uniform4", "uniform3", "ib4", "ib3")

results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
        print(f"PASS {name}")
    else:
        results["failed"] += 1
        print(f"FAIL {name} {detail}")


def bit(data, beat, position):
    return (data[16 * beat + position // 8] >> (position % 8)) & 1


def test_layout():
    # Place single fields and find them at their documented bits
    table_set = image.TableSet(three_bit=True)
    table_set.thresholds = [0, 0, 0x3FF, 0, 0, 0, 0]
    table_set.metric = np.zeros((9, 8), dtype=np.int64)
    table_set.metric[5, 7] = 0x21
    table_set.termination = np.zeros((9, 3), dtype=np.int64)
    table_set.termination[4, 1] = 0x8001
    table_set.f[4, 2, 5] = 0b101
    table_set.g[8, 1, 7, 3] = 0b1001
    table_set.stop[3, 16] = 1
    data = image.pack(table_set)

    ok = bit(data, 0, 0) == 1
    ok &= all(bit(data, 0, 36 + i) == 1 for i in range(10))
    ok &= bit(data, 0, 35) == 0 and bit(data, 0, 46) == 0
    ok &= bit(data, 1, 20 * 3 + 16) == 1
    f_bit = 3 * (8 * 2 + 5)
    ok &= [bit(data, 2 + 6 * 4 + f_bit // 128, f_bit % 128 + i) for i in range(3)] == [1, 0, 1]
    g_bit = 192 + 4 * (64 + 8 * 7 + 3)
    beat = 2 + 6 * 8 + g_bit // 128
    ok &= [bit(data, beat, g_bit % 128 + i) for i in range(4)] == [1, 0, 0, 1]
    metric_bit = 48 * 5 + 6 * 7
    ok &= [bit(data, 56 + metric_bit // 128, metric_bit % 128 + i) for i in range(6)] == \
        [1, 0, 0, 0, 0, 1]
    termination_bit = 432 + 48 * 4 + 16
    ok &= [bit(data, 56 + termination_bit // 128, termination_bit % 128 + i)
           for i in range(16)] == [1] + [0] * 14 + [1]
    ones = sum(bin(byte).count("1") for byte in data[: image.CRC_BYTE])
    check("fields sit at their documented bits", ok and ones == 1 + 10 + 1 + 2 + 2 + 2 + 2)

    # Every stop bit on its own, by level index and K bucket
    misplaced = []
    for level_index in range(image.STOP_LEVELS):
        for bucket in range(image.STOP_BUCKETS):
            table_set = image.TableSet()
            table_set.termination = np.zeros((9, 3), dtype=np.int64)
            table_set.stop[level_index, bucket] = 1
            data = image.pack(table_set)
            position = 128 + 20 * level_index + bucket
            lone = (data[position // 8] == 1 << (position % 8)
                    and sum(bin(byte).count("1") for byte in data[: image.CRC_BYTE]) == 1)
            parsed = image.parse(data)
            if not lone or not np.array_equal(parsed.stop, table_set.stop):
                misplaced.append((level_index, bucket))
    check("stop bit S[l][b] sits at beat 1 bit 20l + b", not misplaced, str(misplaced[:4]))
    levels = [image.stop_level(level) for level in (1, 2, 4, 8, 16)] + [image.stop_level(8, True)]
    buckets = [image.stop_bucket(k) for k in (36, 43, 44, 56, 163, 164)]
    refused = 0
    for k in (35, 165):
        try:
            image.stop_bucket(k)
        except ValueError:
            refused += 1
    check("level indices and K buckets follow the interface",
          levels == [0, 1, 2, 3, 4, 5] and buckets == [0, 0, 1, 2, 15, 16] and refused == 2,
          f"{levels} {buckets}")

    # Metric and thresholds of neighbouring depths and classes must not overlap
    table_set = image.TableSet()
    table_set.metric = np.arange(72).reshape(9, 8) % 64
    table_set.termination = np.arange(27).reshape(9, 3) * 2021 + 3
    parsed = image.parse(image.pack(table_set))
    check("metric and termination tables keep their depth and class order",
          np.array_equal(parsed.metric, table_set.metric)
          and np.array_equal(parsed.termination, table_set.termination))
    check("code classes follow log2 N and K",
          [image.code_class(n, k) for n, k in ((7, 36), (7, 57), (8, 100), (8, 101), (9, 56),
                                               (9, 164))] == [0, 1, 4, 5, 6, 8])


def test_round_trip(rng):
    table_set = image.TableSet(three_bit=False)
    table_set.thresholds = sorted(int(x) for x in rng.integers(0, 1024, 7))
    table_set.metric = rng.integers(0, 64, (9, 8))
    table_set.termination = rng.integers(0, 1 << 16, (9, 3))
    table_set.f = rng.integers(0, 8, (9, 8, 8))
    table_set.g = rng.integers(0, 16, (9, 2, 8, 8))
    table_set.stop = rng.integers(0, 2, (image.STOP_LEVELS, image.STOP_BUCKETS))
    parsed = image.parse(image.pack(table_set))
    same = (parsed.thresholds == table_set.thresholds
            and np.array_equal(parsed.stop, table_set.stop)
            and np.array_equal(parsed.metric, table_set.metric)
            and np.array_equal(parsed.termination, table_set.termination)
            and np.array_equal(parsed.f, table_set.f) and np.array_equal(parsed.g, table_set.g)
            and not parsed.three_bit)
    check("pack and parse round trip", same)


def test_crc(rng):
    data = bytearray(image.pack(image.TableSet()))
    check("fresh image passes its CRC", image.crc_ok(bytes(data)))
    caught = 0
    for position in rng.integers(0, 1024 * 8, 200):
        corrupt = bytearray(data)
        corrupt[position // 8] ^= 1 << (position % 8)
        inside = position // 8 < image.CRC_BYTE + 4
        caught += int(image.crc_ok(bytes(corrupt)) != inside)
    check("single-bit errors in CRC-covered bytes are caught", caught == 200)
    data[100] ^= 1
    try:
        image.parse(bytes(data))
    except ValueError:
        check("parse rejects a bad CRC", True)
    else:
        check("parse rejects a bad CRC", False)


def reserved_bits_clear(data):
    word = int.from_bytes(data, "little")
    mask = ((1 << 16) - 2) | (((1 << 128) - 1) ^ ((1 << 86) - 1))
    stop_bits = sum(((1 << image.STOP_BUCKETS) - 1) << (20 * level)
                    for level in range(image.STOP_LEVELS))
    mask |= (((1 << 128) - 1) ^ stop_bits) << 128
    for depth in range(image.DEPTHS):
        mask |= (((1 << 64) - 1) << 704) << (256 + 768 * depth)
    mask |= ((1 << 32) - 1) << (56 * 128 + 864)
    mask |= (((1 << 128) - 1) ^ ((1 << 32) - 1)) << (63 * 128)
    return word & mask == 0


def test_termination_file():
    # The loader reads the documented lines and refuses anything else
    with tempfile.TemporaryDirectory() as scratch:
        path = Path(scratch) / "termination.txt"
        path.write_text("# comment\nib4 3 6 100 200 300\nuniform3 15 0 1 2 65535\n"
                        "stop ib3 7 5 0x1ffff  # PBCH\nstop ib3 7 0 0x00005\n"
                        "stop uniform4 0 3 0x0\n")
        thresholds, stops = gen_tables.load_termination(path)
        ok = (thresholds[("ib4", 3)][6].tolist() == [100, 200, 300]
              and thresholds[("uniform3", 15)][0].tolist() == [1, 2, 65535]
              and int(thresholds[("ib4", 3)][5].min()) == image.DISABLED_TERMINATION
              and int(thresholds[("ib3", 0)].min()) == image.DISABLED_TERMINATION)
        stop_ok = (stops[("ib3", 7)][5].tolist() == [1] * 17
                   and stops[("ib3", 7)][0].tolist() == [1, 0, 1] + [0] * 14
                   and int(stops[("ib3", 7)][1:5].sum()) == 0
                   and sum(int(table.sum()) for table in stops.values()) == 19)
        refused = 0
        bad_lines = ("ib4 3 6 100 200", "ib5 3 6 1 2 3", "ib4 16 0 1 2 3", "ib4 0 9 1 2 3",
                     "ib4 0 0 1 2 65536", "ib4 0 0 1 2 x", "ib4 0 0 1 2 3\nib4 0 0 1 2 3",
                     "ib4 0 0 1 2 1_0", "ib4 0 0 -1 2 3")
        for line in bad_lines:
            path.write_text(line + "\n")
            try:
                gen_tables.load_termination(path)
            except ValueError:
                refused += 1
        stop_refused = 0
        bad_stops = ("stop ib4 0 0", "stop ib4 0 0 0x1 2", "stop ib5 0 0 0x1",
                     "stop ib4 16 0 0x1", "stop ib4 0 6 0x1", "stop ib4 0 -1 0x1",
                     "stop ib4 0 0 0x20000", "stop ib4 0 0 1", "stop ib4 0 0 0x",
                     "stop ib4 0 0 0xg", "stop ib4 0 0 0x1_0", "stop ib4 0 0 17",
                     "stop ib4 0 0 0x1\nstop ib4 0 0 0x2")
        for line in bad_stops:
            path.write_text(line + "\n")
            try:
                gen_tables.load_termination(path)
            except ValueError:
                stop_refused += 1
    check("termination file lines are read by family, set and class", ok)
    check("stop lines are read by family, set and level", stop_ok)
    check("malformed termination lines are refused", refused == len(bad_lines),
          f"{refused} of {len(bad_lines)}")
    check("malformed stop lines are refused", stop_refused == len(bad_stops),
          f"{stop_refused} of {len(bad_stops)}")

    # Boundaries line, and the design boundaries without one
    with tempfile.TemporaryDirectory() as scratch:
        path = Path(scratch) / "termination.txt"
        listed = list(range(70, 85))
        path.write_text("boundaries " + " ".join(map(str, listed)) + "\nib4 3 6 1 2 3\n")
        read_ok = (gen_tables.load_boundaries(path) == listed
                   and gen_tables.load_termination(path)[0][("ib4", 3)][6].tolist() == [1, 2, 3])
        path.write_text("ib4 3 6 1 2 3\n")
        design_ok = gen_tables.load_boundaries(path) == gen_tables.design_boundaries()
        bad_boundaries = ("boundaries " + " ".join(map(str, listed[:14])),
                          "boundaries " + " ".join(map(str, listed[::-1])),
                          "boundaries " + " ".join(map(str, [70] * 15)),
                          "boundaries " + " ".join(map(str, listed[:14] + [4096])),
                          "boundaries " + " ".join(map(str, listed[:14] + ["0x60"])),
                          "boundaries " + " ".join(map(str, listed)) + "\nboundaries "
                          + " ".join(map(str, listed)))
        boundary_refused = 0
        for line in bad_boundaries:
            path.write_text(line + "\n")
            try:
                gen_tables.load_boundaries(path)
            except ValueError:
                boundary_refused += 1
    check("a boundaries line is read, and the design boundaries stand without one",
          read_ok and design_ok)
    check("malformed boundaries lines are refused", boundary_refused == len(bad_boundaries),
          f"{boundary_refused} of {len(bad_boundaries)}")


def test_fixed_point():
    # The integer log2 against the float one, and the rounding guard
    values = np.unique(np.concatenate([np.arange(1, 5000), (np.int64(1) << np.arange(62)) + 12345,
                                       np.int64(3) ** np.arange(1, 39)]))
    fixed = gen_tables.log2_fixed(values) / float(1 << gen_tables.LOG_BITS)
    error = max(abs(f - math.log2(int(v))) for f, v in zip(fixed, values))
    check("fixed-point log2 within 2^-20 of log2", error < 2.0 ** -20, f"error {error:.3g}")
    try:
        gen_tables.to_grid(3.5 + 2.0 ** -40, 0, 20, "test value")
    except RuntimeError:
        refused = True
    else:
        refused = False
    check("a value next to a rounding edge stops the generator",
          refused and gen_tables.to_grid(3.25, 2, 20, "test value") == 13)
    gen_tables.margins.pop("test value", None)


def test_committed_images():
    # Regenerate and compare byte for byte
    with tempfile.TemporaryDirectory() as scratch:
        gen_tables.generate(scratch, report=lambda text: None)
        fresh = Path(scratch)
        names = sorted(path.name for path in fresh.iterdir())
        stale = [name for name in names
                 if not (IMAGES / name).exists()
                 or (IMAGES / name).read_bytes() != (fresh / name).read_bytes()]
    check("committed images equal the generator output", not stale, f"stale={stale[:4]}")

    problems = []
    termination, stops = gen_tables.load_termination()
    for kind in KINDS:
        for index in range(gen_tables.SET_COUNT):
            path = IMAGES / f"{kind}_{index:02d}.bin"
            data = path.read_bytes()
            table_set = image.parse(data)
            three_bit = kind.endswith("3")
            used = table_set.thresholds[: 3 if three_bit else 7]
            if table_set.three_bit != three_bit:
                problems.append(f"{path.name} mode")
            if any(later < earlier for earlier, later in zip(used, used[1:])) or used[0] < 1:
                problems.append(f"{path.name} thresholds")
            if not np.array_equal(table_set.termination, termination[(kind, index)]):
                problems.append(f"{path.name} termination")
            if not np.array_equal(table_set.stop, stops[(kind, index)]):
                problems.append(f"{path.name} stop bits")
            if not reserved_bits_clear(data):
                problems.append(f"{path.name} reserved bits")
    check("every image parses with sane fields", not problems, str(problems[:4]))

    codes = [int(line) for line in (IMAGES / "boundaries.txt").read_text().split()]
    check("15 ascending 12-bit boundaries", len(codes) == 15 and codes == sorted(codes)
          and 0 < codes[0] and codes[-1] < 4096)
    means = [16 * mean for mean in gen_tables.set_means()]
    design = gen_tables.design_boundaries()
    check("every boundary lies above the design mean of the set below it and at or below "
          "its design value",
          len(codes) == 15 and all(means[b] < codes[b] <= design[b] for b in range(15)),
          f"boundaries {codes}")


def reachable_entries(table_set):
    """Entries a decode can look up, found by following the magnitude sets from the channel"""
    entries = {"f": np.zeros((9, 8, 8), dtype=bool), "g": np.zeros((9, 2, 8, 8), dtype=bool),
               "metric": np.zeros((9, 8), dtype=bool)}
    inputs = np.zeros(8, dtype=bool)
    inputs[: 4 if table_set.three_bit else 8] = True
    inputs[7] = True
    for depth in range(9):
        pair = inputs[:, None] & inputs[None, :]
        entries["f"][depth] = pair
        entries["g"][depth] = pair[None].repeat(2, axis=0)
        outputs = np.zeros(8, dtype=bool)
        outputs[table_set.f[depth][pair]] = True
        outputs[table_set.g[depth][entries["g"][depth]] & 7] = True
        entries["metric"][depth] = outputs
        inputs = outputs
    return entries


def test_reachability():
    # The generator's check against this one, and its refusal of an entry left undesigned
    same = True
    for kind in KINDS:
        for index in (0, 7, 15):
            table_set = image.load(IMAGES / f"{kind}_{index:02d}.bin")
            theirs = gen_tables.reachable(table_set)
            ours = reachable_entries(table_set)
            same &= all(np.array_equal(theirs[key], ours[key]) for key in ours)
    check("reachable entries follow the channel magnitudes of the mode", same)

    table_set = image.load(IMAGES / "ib3_05.bin")
    entries = reachable_entries(table_set)
    full = {key: np.ones_like(value) for key, value in entries.items()}
    refused = 0
    holes = (("f", (0, 7, 2)), ("g", (0, 0, 7, 7)), ("metric", (2, int(table_set.f[2, 7, 7]))))
    for kind, cell in holes:
        placed = {key: value.copy() for key, value in full.items()}
        placed[kind][cell] = False
        try:
            gen_tables.check_reachable("test", table_set, placed)
        except RuntimeError:
            refused += 1
    unreachable = {key: value.copy() for key, value in full.items()}
    unreachable["f"][0, 5, 5] = unreachable["g"][0, 1, 4, 6] = False
    try:
        gen_tables.check_reachable("test", table_set, unreachable)
        passed = True
    except RuntimeError:
        passed = False
    check("an undesigned reachable entry stops the generator, an unreachable one does not",
          refused == len(holes) and passed, f"{refused} of {len(holes)} refused")


def falling_lines(table, entries):
    """Neighbouring reachable cells of an 8x8 table, along a row or a column, whose
    value falls as the magnitude grows"""
    falls = []
    for first in range(8):
        for line in ([(first, b) for b in range(8)], [(a, first) for a in range(8)]):
            cells = [cell for cell in line if entries[cell]]
            falls += [(low, high) for low, high in zip(cells, cells[1:])
                      if table[high] < table[low]]
    return falls


def test_design():
    # Check the properties that every information-bottleneck set must have
    problems = []
    for kind in ("ib4", "ib3"):
        for index in range(gen_tables.SET_COUNT):
            table_set = image.load(IMAGES / f"{kind}_{index:02d}.bin")
            entries = reachable_entries(table_set)
            metric = table_set.metric
            if (np.any(np.diff(metric, axis=1) < 0) or metric.max() != gen_tables.METRIC_MAX
                    or metric.min() < 1):
                problems.append(f"{kind}_{index:02d} metric {metric.tolist()}")
            agree = table_set.g[:, 1]
            if np.any((agree >> 3) & entries["g"][:, 1]):
                problems.append(f"{kind}_{index:02d} agreeing g cell flips the sign")
            for depth in range(9):
                if falling_lines(agree[depth] & 7, entries["g"][depth, 1]):
                    problems.append(f"{kind}_{index:02d} depth {depth + 1} agreeing g falls")
                if falling_lines(table_set.f[depth], entries["f"][depth]):
                    problems.append(f"{kind}_{index:02d} depth {depth + 1} f falls")
    check("information-bottleneck sets have sane metrics, and f and agreeing g never fall "
          "as a reachable magnitude grows", not problems, str(problems[:4]))

    # Both modes carry eight magnitudes after the channel, and 3-bit sets quantize with
    # three thresholds
    problems = []
    for kind in KINDS:
        for index in range(gen_tables.SET_COUNT):
            table_set = image.load(IMAGES / f"{kind}_{index:02d}.bin")
            entries = reachable_entries(table_set)
            if kind.endswith("3") and table_set.thresholds[3:] != [1023] * 4:
                problems.append(f"{kind}_{index:02d} thresholds T4 to T7")
            depth_one = [int(m) for m in np.flatnonzero(entries["metric"][0])]
            if kind.startswith("ib") and depth_one != list(range(8)):
                problems.append(f"{kind}_{index:02d} depth-1 outputs {depth_one}")
    check("3-bit sets use T1 to T3 and every set reaches eight magnitudes after the channel",
          not problems, str(problems[:4]))

    # Uniform sets repeat one table, information-bottleneck sets differ by depth
    same, differ = True, True
    for index in range(gen_tables.SET_COUNT):
        for kind in ("uniform4", "uniform3"):
            table_set = image.load(IMAGES / f"{kind}_{index:02d}.bin")
            same &= all(np.array_equal(table[0], table[d]) for table in
                        (table_set.f, table_set.g, table_set.metric) for d in range(1, 9))
        for kind in ("ib4", "ib3"):
            table_set = image.load(IMAGES / f"{kind}_{index:02d}.bin")
            differ &= len({table_set.f[d].tobytes() + table_set.g[d].tobytes()
                           for d in range(7)}) > 1
    check("uniform sets repeat their tables at every depth", same)
    check("information-bottleneck sets have tables of their own by depth", differ)

    # Place the six codes of the accuracy table near their float 1% points
    codes = {code.name: code for code in gen_tables.mix_codes()}
    float_points = {"DCI A=12 AL=2": -3.32, "DCI A=140 AL=2": 4.75, "DCI A=12 AL=4": -6.68,
                    "DCI A=140 AL=4": 0.62, "DCI A=12 AL=8": -9.62, "DCI A=140 AL=8": -2.74}
    offsets = {name: round(codes[name].operating_snr - point, 2)
               for name, point in float_points.items()}
    print(f"  operating point less float 1% point, dB: {offsets}")
    check("operating points within 0.3 dB of the float 1% points",
          all(abs(offset) <= 0.3 for offset in offsets.values()), str(offsets))


def quantize(table_set, values):
    count = 3 if table_set.three_bit else 7
    thresholds = np.asarray(table_set.thresholds[:count])
    magnitude = (np.abs(values)[:, None] >= thresholds[None, :]).sum(1)
    magnitude = np.where(values == 511, 7, magnitude)
    return np.where(values < 0, 8, 0) | magnitude


def lut_sc_decode(table_set, values, params):
    """Successive cancellation on 4-bit indices through the image tables"""
    u = np.zeros(params.N, dtype=np.int64)

    def node(level, base, indices):
        if level == 0:
            u[base] = 0 if params.frozen[base] else int(indices[0] >> 3)
            return u[base : base + 1].copy()
        depth = params.n - level + 1
        half = 1 << (level - 1)
        a, b = indices[:half], indices[half:]
        left_in = ((a ^ b) & 8) | table_set.f[depth - 1][a & 7, b & 7]
        left = node(level - 1, base, left_in)
        agree = (((a >> 3) ^ left) == (b >> 3)).astype(np.int64)
        entry = table_set.g[depth - 1][agree, a & 7, b & 7]
        right_in = (((b >> 3) ^ (entry >> 3)) << 3) | (entry & 7)
        right = node(level - 1, base + half, right_in)
        return np.concatenate([left ^ right, right])

    node(params.n, 0, quantize(table_set, values))
    c = np.zeros(params.K, dtype=np.int64)
    c[params.interleaver] = u[params.info_positions]
    return c


def choose_set(llrs, codes):
    mean_sum = int(np.abs(llrs).sum())
    return sum(1 for code in codes if 16 * mean_sum >= code * llrs.size)


def test_decoding(rng):
    # Noiseless frames through every image
    failures = []
    for size, level in ((40, 1), (12, 2), (140, 8)):
        params = frames.code_params(size, level)
        payload = rng.integers(0, 2, size)
        values = frames.rate_recover(127 * (1 - 2 * frames.encode(payload, 0x2222, level)), params)
        for kind in KINDS:
            for index in range(gen_tables.SET_COUNT):
                table_set = image.load(IMAGES / f"{kind}_{index:02d}.bin")
                if not np.array_equal(lut_sc_decode(table_set, values, params)[:size], payload):
                    failures.append(f"{kind}_{index:02d} {params.mode}")
    check("noiseless frames decode through every image", not failures, str(failures[:4]))

    # Noisy frames with the set picked from the mean magnitude
    codes = [int(line) for line in (IMAGES / "boundaries.txt").read_text().split()]
    params = frames.code_params(40, 4)
    errors = {kind: 0 for kind in KINDS}
    for _ in range(60):
        payload = rng.integers(0, 2, 40)
        bits = frames.encode(payload, 0x3333, 4)
        llrs = frames.to_int8(frames.qpsk_awgn_llrs(bits, -1.0, rng), 8.0)
        values = frames.rate_recover(llrs, params)
        index = choose_set(llrs, codes)
        for kind in KINDS:
            table_set = image.load(IMAGES / f"{kind}_{index:02d}.bin")
            errors[kind] += int(not np.array_equal(lut_sc_decode(table_set, values, params)[:40],
                                                   payload))
    print(f"  SC block errors over 60 frames at Es/N0 = -1 dB: {errors}")
    check("4-bit sets decode at -1 dB", errors["uniform4"] <= 2 and errors["ib4"] <= 2,
          str(errors))
    check("3-bit sets decode at -1 dB", errors["uniform3"] <= 8 and errors["ib3"] <= 4,
          str(errors))


def main():
    rng = np.random.default_rng(31)
    print("Checking table images")
    test_layout()
    test_round_trip(rng)
    test_crc(rng)
    test_termination_file()
    test_fixed_point()
    test_committed_images()
    test_reachability()
    test_design()
    test_decoding(rng)
    print(f"{results['passed']} passed, {results['failed']} failed")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
