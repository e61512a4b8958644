#!/usr/bin/env python3
"""Table-set generator"""

import argparse
import math
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

import image

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv" / "gen"))
import cb_frames as frames  # noqa: E402

SCALE = 8.0
SET_COUNT = 16
MEAN_LOW = 4.0
MEAN_HIGH = 100.0
OFFSET_LLR = 0.5
METRIC_MAX = 63
MAX_VALUE = 127
THRESHOLD_MAX = 1023
BOUNDARY_FRACTION_BITS = 4
LLR_LIMIT = 60.0
TERMINATION_FILE = Path(__file__).resolve().parent / "termination.txt"


def set_means():
    """Mean |LLR| (8-bit units) that each set is designed for"""
    return np.geomspace(MEAN_LOW, MEAN_HIGH, SET_COUNT)


def boundary_codes(means):
    edges = np.sqrt(means[:-1] * means[1:])
    return [int(round(edge * (1 << BOUNDARY_FRACTION_BITS))) for edge in edges]


# Channel model

def value_pmf(llr_mean):
    """P(v | x = 0) for v = -127..127, with LLR ~ N(m, 2m) scaled and saturated"""
    sigma = math.sqrt(2.0 * llr_mean)
    edges = (np.arange(-MAX_VALUE, MAX_VALUE + 1) + 0.5) / SCALE
    cdf = np.array([0.5 * (1.0 + math.erf((edge - llr_mean) / (sigma * math.sqrt(2.0))))
                    for edge in edges[:-1]])
    cdf = np.concatenate([[0.0], cdf, [1.0]])
    return np.diff(cdf)


def llr_mean_for(mean_magnitude):
    values = np.arange(-MAX_VALUE, MAX_VALUE + 1)
    low, high = 1e-4, 200.0
    for _ in range(60):
        middle = math.sqrt(low * high)
        if (value_pmf(middle) * np.abs(values)).sum() < mean_magnitude:
            low = middle
        else:
            high = middle
    return math.sqrt(low * high)


def folded_channel(mean_magnitude):
    """Correct-sign and wrong-sign probability of every |v| = 0..127"""
    pmf = value_pmf(llr_mean_for(mean_magnitude))
    correct = pmf[MAX_VALUE:].copy()
    wrong = pmf[MAX_VALUE::-1].copy()
    correct[0] = wrong[0] = pmf[MAX_VALUE] / 2.0
    return correct, wrong


# Information measures

def mutual_information(correct, wrong):
    correct = np.asarray(correct, dtype=np.float64)
    wrong = np.asarray(wrong, dtype=np.float64)
    total = correct + wrong
    with np.errstate(divide="ignore", invalid="ignore"):
        terms = (np.where(correct > 0, correct * np.log2(2 * correct / total), 0.0)
                 + np.where(wrong > 0, wrong * np.log2(2 * wrong / total), 0.0))
    return np.nan_to_num(terms)


def cluster(correct, wrong, classes):
    """Contiguous split of ordered atoms into classes with the most information, as start indices"""
    count = len(correct)
    classes = min(classes, count)
    correct_sum = np.concatenate([[0.0], np.cumsum(correct)])
    wrong_sum = np.concatenate([[0.0], np.cumsum(wrong)])
    merged = mutual_information(correct_sum[None, :] - correct_sum[:, None],
                                wrong_sum[None, :] - wrong_sum[:, None])
    start, stop = np.meshgrid(np.arange(count + 1), np.arange(count + 1), indexing="ij")
    merged = np.where(stop > start, merged, -np.inf)

    best = np.full((classes + 1, count + 1), -np.inf)
    best[0, 0] = 0.0
    choice = np.zeros((classes + 1, count + 1), dtype=np.int64)
    for c in range(1, classes + 1):
        total = best[c - 1][:, None] + merged
        choice[c] = np.argmax(total, axis=0)
        best[c] = np.max(total, axis=0)

    starts = []
    position = count
    for c in range(classes, 0, -1):
        position = choice[c, position]
        starts.append(int(position))
    return starts[::-1]


def llr_of(correct, wrong):
    with np.errstate(divide="ignore"):
        value = np.log(np.maximum(correct, 1e-300)) - np.log(np.maximum(wrong, 1e-300))
    return np.clip(value, -LLR_LIMIT, LLR_LIMIT)


def boxplus(a, b):
    return (np.minimum(a, b) - np.log1p(np.exp(-(a + b)))
            + np.log1p(np.exp(-np.abs(a - b))))


def expand(table, classes):
    """8x8 table from a classes x classes one, clamping unused magnitudes"""
    index = np.minimum(np.arange(8), classes - 1)
    return table[np.ix_(index, index)]


# Uniform sets

def uniform_set(mean_magnitude, three_bit):
    classes = 4 if three_bit else 8
    correct, wrong = folded_channel(mean_magnitude)
    magnitudes = np.arange(MAX_VALUE + 1)

    # Pick the step with the most channel information
    best_step, best_information = None, -1.0
    for step in np.linspace(0.5, 64.0, 1024):
        thresholds = np.round(step * np.arange(1, classes)).astype(np.int64)
        if thresholds[0] < 1 or np.any(np.diff(thresholds) <= 0):
            continue
        labels = np.searchsorted(thresholds, magnitudes, side="right")
        information = mutual_information(np.bincount(labels, correct, classes),
                                         np.bincount(labels, wrong, classes)).sum()
        if information > best_information:
            best_step, best_information = step, information
    step = best_step
    thresholds = [int(t) for t in np.minimum(np.round(step * np.arange(1, classes)), THRESHOLD_MAX)]

    def requantize(value):
        return min(int(np.searchsorted(thresholds, abs(value), side="right")), classes - 1)

    # Offset min-sum f and requantized g
    offset = int(round(OFFSET_LLR * SCALE / step))
    f_table = np.zeros((8, 8), dtype=np.int64)
    g_table = np.zeros((2, 8, 8), dtype=np.int64)
    for a in range(8):
        for b in range(8):
            f_table[a, b] = min(max(min(a, b) - offset, 0), classes - 1)
            for agree in range(2):
                value = (b + 0.5) * step + (1 if agree else -1) * (a + 0.5) * step
                g_table[agree, a, b] = (8 if value < 0 else 0) | requantize(value)

    table_set = image.TableSet(three_bit=three_bit)
    table_set.thresholds = thresholds + [THRESHOLD_MAX] * (7 - len(thresholds))
    table_set.metric = [int(round(METRIC_MAX * (min(m, classes - 1) + 0.5) / (classes - 0.5)))
                        for m in range(8)]
    table_set.f = np.repeat(f_table[None], image.STAGES, axis=0)
    table_set.g = np.repeat(g_table[None], image.STAGES, axis=0)
    return table_set, step, offset


# Code mix

MIX_LEVELS = (1, 2, 4, 8, 16)
MIX_SIZES = (12, 24, 40, 64, 100, 140)
MIX_SPREAD_DB = 2.0
MIX_FLOOR = 1e-3
OPERATING_SC_BLER = 0.2
RECOVERED_MAX = 511
SHORTENED = -1
TERMINAL_SIZE_MAX = 32


@dataclass
class MixCode:
    name: str
    n: int
    repeats: np.ndarray
    frozen: np.ndarray
    relevant: dict
    terminal: list
    operating_snr: float = 0.0


def repeat_counts(params):
    """Times each d position is received, 0 when punctured and -1 when shortened"""
    y = np.zeros(params.N, dtype=np.int64)
    k = np.arange(params.E)
    if params.mode == "repetition":
        np.add.at(y, k % params.N, 1)
    elif params.mode == "puncturing":
        y[k + params.N - params.E] = 1
    else:
        y[:] = SHORTENED
        y[k] = 1
    counts = np.zeros(params.N, dtype=np.int64)
    counts[params.subblock_map] = y
    return counts


def node_class(frozen):
    """Node class of the decoder algorithm, from the frozen pattern of its leaves"""
    size = len(frozen)
    info = ~frozen
    if not info.any():
        return "rate0"
    if size == 1:
        return "leaf"
    if size <= TERMINAL_SIZE_MAX:
        if info.all():
            return "rate1"
        if info[-1] and not info[:-1].any():
            return "repetition"
        if size >= 4 and frozen[0] and info[1:].all():
            return "spc"
    return "generic"


def decode_tree(frozen, n):
    """Positions per level that the decoder computes, and the terminal nodes"""
    N = 1 << n
    relevant = {level: np.zeros(N) for level in range(n + 1)}
    relevant[n][:] = 1.0
    terminal = []

    def visit(level, offset):
        size = 1 << level
        kind = node_class(frozen[offset : offset + size])
        if kind == "rate0":
            return
        relevant[level][offset : offset + size] = 1.0
        if kind != "generic":
            terminal.append((level, offset))
            return
        visit(level - 1, offset)
        visit(level - 1, offset + size // 2)

    visit(n, 0)
    return relevant, terminal


# Gaussian approximation of float SC decoding, only to place each code on the SNR axis

def ga_phi(x):
    x = np.maximum(x, 1e-12)
    small = np.exp(-0.4527 * x ** 0.86 + 0.0218)
    large = np.sqrt(np.pi / x) * np.exp(-x / 4) * (1 - 10 / (7 * x))
    return np.where(x < 10, small, large)


def ga_phi_inverse(y):
    grid = np.exp(np.linspace(-12.0, 9.0, 4096))
    return np.interp(-np.log(np.maximum(y, 1e-300)), -np.log(np.maximum(ga_phi(grid), 1e-300)), grid)


def ga_sc_bler(code, snr_db):
    """Union bound on the float SC block error rate"""
    mean = 2.0 * 10 ** (snr_db / 10)
    llr = np.where(code.repeats == SHORTENED, 1e4, code.repeats * mean).astype(np.float64)
    for stage in range(code.n, 0, -1):
        pairs = llr.reshape(-1, 2, 1 << (stage - 1))
        a, b = pairs[:, 0], pairs[:, 1]
        left = ga_phi_inverse(1 - (1 - ga_phi(a)) * (1 - ga_phi(b)))
        llr = np.stack([left, a + b], axis=1).reshape(-1)
    erfc = np.frompyfunc(math.erfc, 1, 1)
    errors = 0.5 * erfc(np.sqrt(llr[~code.frozen] / 4)).astype(np.float64)
    return min(float(errors.sum()), 1.0)


def operating_snr(code):
    low, high = -20.0, 20.0
    for _ in range(30):
        middle = (low + high) / 2
        if ga_sc_bler(code, middle) > OPERATING_SC_BLER:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def mix_codes():
    codes = []
    shapes = [(size, level, False) for level in MIX_LEVELS for size in MIX_SIZES]
    shapes.append((frames.PBCH_PAYLOAD_SIZE, frames.PBCH_AGGREGATION_LEVEL, True))
    for size, level, pbch in shapes:
        try:
            params = frames.code_params(size, level, pbch)
        except ValueError:
            continue
        relevant, terminal = decode_tree(params.frozen, params.n)
        code = MixCode(f"{'PBCH' if pbch else 'DCI'} A={size} AL={level}", params.n,
                       repeat_counts(params), params.frozen, relevant, terminal)
        code.operating_snr = operating_snr(code)
        codes.append(code)
    return codes


def mix_weights(codes, snr_db):
    """Share of each code at one SNR, highest for codes whose 1% point is near"""
    distance = np.array([(snr_db - code.operating_snr) / MIX_SPREAD_DB for code in codes])
    weight = np.exp(-0.5 * (distance ** 2 - (distance ** 2).min()))
    weight = weight / weight.sum() + MIX_FLOOR
    return weight / weight.sum()


# Information-bottleneck sets

def recovered_channel(mean_magnitude, repeats):
    """Correct-sign and wrong-sign probability of |v| = 0..511 for a sum of repeats LLRs"""
    pmf = value_pmf(llr_mean_for(mean_magnitude))
    total = pmf
    for _ in range(repeats - 1):
        total = np.convolve(total, pmf)
    middle = len(total) // 2
    correct = np.zeros(RECOVERED_MAX + 1)
    wrong = np.zeros(RECOVERED_MAX + 1)
    count = min(middle, RECOVERED_MAX) + 1
    correct[:count] = total[middle : middle + count]
    wrong[:count] = total[middle::-1][:count]
    correct[0] = wrong[0] = total[middle] / 2.0
    return correct, wrong


def cell_map(right, wrong, fallback, classes):
    """Class of every cell by information-bottleneck clustering on its LLR"""
    weight = right + wrong
    used = weight > 1e-12 * weight.sum()
    llr = np.where(used, llr_of(right, wrong), fallback)
    order = np.flatnonzero(used)
    order = order[np.argsort(llr[order], kind="stable")]
    starts = cluster(right[order], wrong[order], classes)
    edges = [(llr[order[s - 1]] + llr[order[s]]) / 2.0 for s in starts[1:]]
    return np.searchsorted(np.asarray(edges), llr, side="right")


def pooled_llrs(correct, wrong):
    """Class LLRs, with empty classes placed just above their lower neighbours"""
    llrs = llr_of(correct, wrong)
    for m in range(len(llrs)):
        if correct[m] + wrong[m] < 1e-30:
            llrs[m] = 0.0 if m == 0 else llrs[m - 1] + 1.0
    return llrs


def ib_set(mean_magnitude, three_bit, codes):
    """Set for the codes that reach their 1% point near this mean magnitude"""
    classes = 4 if three_bit else 8
    snr_db = 10 * math.log10(llr_mean_for(mean_magnitude) / 2.0)
    weights = mix_weights(codes, snr_db)

    # Quantizer on the recovered |v| of the code mix
    channels = {}
    mix_correct = np.zeros(RECOVERED_MAX + 1)
    mix_wrong = np.zeros(RECOVERED_MAX + 1)
    for code, weight in zip(codes, weights):
        for repeats in np.unique(code.repeats[code.repeats > 0]):
            if repeats not in channels:
                channels[repeats] = recovered_channel(mean_magnitude, int(repeats))
            share = weight * np.mean(code.repeats == repeats)
            mix_correct += share * channels[repeats][0]
            mix_wrong += share * channels[repeats][1]
    support = int(np.flatnonzero(mix_correct + mix_wrong > 1e-12)[-1]) + 1
    starts = cluster(mix_correct[:support], mix_wrong[:support], classes)
    thresholds = [int(s) for s in starts[1:]]
    labels = np.searchsorted(np.asarray(thresholds), np.arange(RECOVERED_MAX + 1), side="right")

    # Channel classes of every d position
    def channel_classes(code):
        correct = np.zeros((len(code.repeats), classes))
        wrong = np.zeros((len(code.repeats), classes))
        correct[code.repeats == 0, 0] = wrong[code.repeats == 0, 0] = 0.5
        correct[code.repeats == SHORTENED, classes - 1] = 1.0
        for repeats in channels:
            rows = code.repeats == repeats
            correct[rows] = np.bincount(labels, channels[repeats][0], classes)
            wrong[rows] = np.bincount(labels, channels[repeats][1], classes)
        return correct, wrong

    # Track the class distribution of every position of every code down the tree
    states = {}
    f_tables = np.zeros((image.STAGES, 8, 8), dtype=np.int64)
    g_tables = np.zeros((image.STAGES, 2, 8, 8), dtype=np.int64)
    metric_correct = np.zeros(classes)
    metric_wrong = np.zeros(classes)

    def collect_terminal(index, level):
        code, weight = codes[index], weights[index]
        correct, wrong = states[index]
        for node_level, offset in code.terminal:
            if node_level == level:
                span = slice(offset, offset + (1 << level))
                metric_correct[:] += weight / len(code.repeats) * correct[span].sum(0)
                metric_wrong[:] += weight / len(code.repeats) * wrong[span].sum(0)

    for stage in range(image.STAGES, 0, -1):
        half = 1 << (stage - 1)
        # Start the codes whose root is at this stage
        for index, code in enumerate(codes):
            if code.n == stage:
                states[index] = channel_classes(code)
                collect_terminal(index, stage)

        # Pool the cells of every code that computes this stage
        f_right = np.zeros((classes, classes))
        f_wrong = np.zeros((classes, classes))
        g_right = np.zeros((2, classes, classes))
        g_wrong = np.zeros((2, classes, classes))
        input_correct = np.zeros(classes)
        input_wrong = np.zeros(classes)
        cells = {}
        for index, (correct, wrong) in states.items():
            code, weight = codes[index], weights[index] / len(codes[index].repeats)
            c = correct.reshape(-1, 2, half, classes)
            w = wrong.reshape(-1, 2, half, classes)
            ca, cb = c[:, 0, :, :, None], c[:, 1, :, None, :]
            wa, wb = w[:, 0, :, :, None], w[:, 1, :, None, :]
            f_cells = (ca * cb + wa * wb, ca * wb + wa * cb)

            # Index g cells by agree and measure them against the sign of b
            g_cells = (np.stack([wa * cb, ca * cb], axis=2), np.stack([ca * wb, wa * wb], axis=2))
            use = code.relevant[stage - 1].reshape(-1, 2, half)
            left = weight * use[:, 0, :, None, None]
            right = weight * use[:, 1, :, None, None, None]
            f_right += (left * f_cells[0]).sum((0, 1))
            f_wrong += (left * f_cells[1]).sum((0, 1))
            g_right += (right * g_cells[0]).sum((0, 1))
            g_wrong += (right * g_cells[1]).sum((0, 1))
            parent = weight * code.relevant[stage]
            input_correct += (parent[:, None] * correct).sum(0)
            input_wrong += (parent[:, None] * wrong).sum(0)
            cells[index] = (f_cells, g_cells)

        # Design f and g from the pooled cells
        input_llr = pooled_llrs(input_correct, input_wrong)
        l_a, l_b = input_llr[:, None], input_llr[None, :]
        f_map = cell_map(f_right.ravel(), f_wrong.ravel(), boxplus(l_a, l_b).ravel(),
                         classes).reshape(classes, classes)
        g_fallback = np.stack([l_b - l_a, l_b + l_a])
        g_sign = np.where(g_right + g_wrong > 1e-12 * (g_right + g_wrong).sum(),
                          g_wrong > g_right, g_fallback < 0).astype(np.int64)
        folded_right = np.where(g_sign == 1, g_wrong, g_right)
        folded_wrong = np.where(g_sign == 1, g_right, g_wrong)
        g_map = cell_map(folded_right.ravel(), folded_wrong.ravel(), np.abs(g_fallback).ravel(),
                         classes).reshape(2, classes, classes)
        f_tables[stage - 1] = expand(f_map, classes)
        for agree in range(2):
            g_tables[stage - 1, agree] = expand((g_sign[agree] << 3) | g_map[agree], classes)

        # Move every code to its children
        f_onehot = np.eye(classes)[f_map.ravel()]
        g_onehot = np.eye(classes)[g_map.ravel()]
        for index, (f_cells, g_cells) in cells.items():
            shape = f_cells[0].shape[:2] + (-1,)
            g_folded = (np.where(g_sign == 1, g_cells[1], g_cells[0]),
                        np.where(g_sign == 1, g_cells[0], g_cells[1]))
            left_correct = f_cells[0].reshape(shape) @ f_onehot
            left_wrong = f_cells[1].reshape(shape) @ f_onehot
            right_correct = g_folded[0].reshape(shape) @ g_onehot
            right_wrong = g_folded[1].reshape(shape) @ g_onehot
            correct = np.stack([left_correct, right_correct], axis=1).reshape(-1, classes)
            wrong = np.stack([left_wrong, right_wrong], axis=1).reshape(-1, classes)
            states[index] = (correct, wrong)
            collect_terminal(index, stage - 1)

    # Metric from the class LLRs at the terminal nodes
    terminal_llr = pooled_llrs(metric_correct, metric_wrong)
    terminal_llr = np.maximum.accumulate(np.maximum(terminal_llr, 0.0))
    units = METRIC_MAX / max(terminal_llr.max(), 1e-3)
    metric = np.clip(np.round(terminal_llr * units), 1, METRIC_MAX).astype(np.int64)

    table_set = image.TableSet(three_bit=three_bit)
    table_set.thresholds = [min(t, THRESHOLD_MAX) for t in thresholds] + \
        [THRESHOLD_MAX] * (7 - len(thresholds))
    table_set.metric = [int(metric[min(m, classes - 1)]) for m in range(8)]
    table_set.f = f_tables
    table_set.g = g_tables
    return table_set, snr_db


# Termination thresholds

def load_termination(path=TERMINATION_FILE):
    """C1 to C3 of every family and set, as calibrated with the bit-exact model"""
    thresholds = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        if len(fields) != 5:
            raise ValueError(f"{path}:{number}: expected family, set and three thresholds")
        values = [int(field) for field in fields[2:]]
        if any(not 0 <= value <= image.DISABLED_TERMINATION for value in values):
            raise ValueError(f"{path}:{number}: threshold outside 16 bits")
        thresholds[(fields[0], int(fields[1]))] = values
    return thresholds


def generate(output, report=print, termination_path=TERMINATION_FILE):
    output = Path(output)
    output.mkdir(parents=True, exist_ok=True)
    means = set_means()
    codes = mix_codes()
    termination = load_termination(termination_path)

    def thresholds(kind, index):
        if (kind, index) not in termination:
            raise ValueError(f"no termination thresholds for {kind} set {index}")
        return termination[(kind, index)]

    for index, mean in enumerate(means):
        for three_bit in (False, True):
            bits = 3 if three_bit else 4
            table_set, step, offset = uniform_set(mean, three_bit)
            table_set.termination = thresholds(f"uniform{bits}", index)
            (output / f"uniform{bits}_{index:02d}.bin").write_bytes(image.pack(table_set))
            report(f"set {index:2d} mean |LLR| {mean:6.2f}: uniform{bits} step {step:5.2f} "
                   f"offset {offset} thresholds {table_set.thresholds[:2 ** (bits - 1) - 1]}")
            table_set, snr_db = ib_set(mean, three_bit, codes)
            table_set.termination = thresholds(f"ib{bits}", index)
            (output / f"ib{bits}_{index:02d}.bin").write_bytes(image.pack(table_set))
            report(f"set {index:2d} mean |LLR| {mean:6.2f}: ib{bits} at {snr_db:6.2f} dB thresholds "
                   f"{table_set.thresholds[:2 ** (bits - 1) - 1]} metric {table_set.metric} "
                   f"termination {table_set.termination}")
    codes = boundary_codes(means)
    (output / "boundaries.txt").write_text("".join(f"{code}\n" for code in codes))
    report(f"boundaries {codes}")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--output", default=str(Path(__file__).resolve().parent / "images"))
    parser.add_argument("--termination", default=str(TERMINATION_FILE),
                        help="calibrated C1 to C3 per family and set")
    args = parser.parse_args(argv)
    generate(args.output, termination_path=args.termination)
    return 0


if __name__ == "__main__":
    sys.exit(main())
