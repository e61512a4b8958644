#!/usr/bin/env python3
"""Table-set generator"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

import image

SCALE = 8.0
SET_COUNT = 16
MEAN_LOW = 4.0
MEAN_HIGH = 100.0
OFFSET_LLR = 0.5
METRIC_MAX = 63
IB_METRIC_LLR_CAP = 24.0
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


def sigmoid(x):
    return 1.0 / (1.0 + np.exp(-np.clip(x, -LLR_LIMIT, LLR_LIMIT)))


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


# Information-bottleneck sets

def class_llrs(correct, wrong):
    """Class LLRs per node, with empty classes placed just above their neighbours"""
    weight = correct + wrong
    llrs = llr_of(correct, wrong)
    for m in range(llrs.shape[1]):
        empty = weight[:, m] < 1e-30
        fill = 0.0 if m == 0 else llrs[:, m - 1] + 1.0
        llrs[:, m] = np.where(empty, fill, llrs[:, m])
    return weight, llrs


def design_map(cell_correct, cell_wrong, cell_fallback, classes):
    """Class of every table cell by information-bottleneck clustering on its LLR"""
    weight = cell_correct + cell_wrong
    llr = np.where(weight > 1e-12 * weight.sum(), llr_of(cell_correct, cell_wrong), cell_fallback)
    used = np.flatnonzero(weight > 1e-12 * weight.sum())
    order = used[np.argsort(llr[used], kind="stable")]
    starts = cluster(cell_correct[order], cell_wrong[order], classes)
    edges = [(llr[order[s - 1]] + llr[order[s]]) / 2.0 for s in starts[1:]]
    return np.searchsorted(np.asarray(edges), llr, side="right")


def ib_set(mean_magnitude, three_bit):
    classes = 4 if three_bit else 8
    correct, wrong = folded_channel(mean_magnitude)

    # Quantizer on |v|, whose LLR grows with |v|
    starts = cluster(correct, wrong, classes)
    thresholds = starts[1:] + [THRESHOLD_MAX] * (7 - len(starts[1:]))
    labels = np.searchsorted(np.asarray(starts[1:]), np.arange(MAX_VALUE + 1), side="right")
    node_correct = np.bincount(labels, correct, classes)[None, :]
    node_wrong = np.bincount(labels, wrong, classes)[None, :]

    f_tables = np.zeros((image.STAGES, 8, 8), dtype=np.int64)
    g_tables = np.zeros((image.STAGES, 2, 8, 8), dtype=np.int64)
    for stage in range(image.STAGES, 0, -1):
        weight, llrs = class_llrs(node_correct, node_wrong)
        w_a = weight[:, :, None]
        w_b = weight[:, None, :]
        l_a = llrs[:, :, None]
        l_b = llrs[:, None, :]

        # Design f on the mixture of this stage's nodes
        f_llr = boxplus(l_a, l_b)
        f_weight = w_a * w_b
        f_map = design_map((f_weight * sigmoid(f_llr)).sum(0).ravel(),
                           (f_weight * sigmoid(-f_llr)).sum(0).ravel(),
                           f_llr.mean(0).ravel(), classes).reshape(classes, classes)

        # Design g on the mixture, folded about the sign of b
        p_a, p_b = sigmoid(l_a), sigmoid(l_b)
        g_weight = np.stack([w_a * w_b * (p_a * (1 - p_b) + (1 - p_a) * p_b),
                             w_a * w_b * (p_a * p_b + (1 - p_a) * (1 - p_b))], axis=1)
        g_llr = np.stack([l_b - l_a, l_b + l_a], axis=1)
        cell_correct = (g_weight * sigmoid(g_llr)).sum(0)
        cell_wrong = (g_weight * sigmoid(-g_llr)).sum(0)
        g_sign = (llr_of(cell_correct, cell_wrong) < 0).astype(np.int64)
        no_weight = cell_correct + cell_wrong <= 0
        g_sign = np.where(no_weight, (g_llr.mean(0) < 0).astype(np.int64), g_sign)
        folded_correct = np.where(g_sign == 1, cell_wrong, cell_correct)
        folded_wrong = np.where(g_sign == 1, cell_correct, cell_wrong)
        g_map = design_map(folded_correct.ravel(), folded_wrong.ravel(),
                           np.abs(g_llr.mean(0)).ravel(), classes).reshape(2, classes, classes)

        f_tables[stage - 1] = expand(f_map, classes)
        for agree in range(2):
            g_tables[stage - 1, agree] = expand((g_sign[agree] << 3) | g_map[agree], classes)

        # Propagate the class distributions to the children
        children_correct, children_wrong = [], []
        node_count = weight.shape[0]
        f_correct = np.zeros((node_count, classes))
        f_wrong = np.zeros((node_count, classes))
        for m in range(classes):
            member = f_map == m
            f_correct[:, m] = (f_weight * sigmoid(f_llr))[:, member].sum(1)
            f_wrong[:, m] = (f_weight * sigmoid(-f_llr))[:, member].sum(1)
        signed_llr = np.where(g_sign[None] == 1, -g_llr, g_llr)
        g_correct = np.zeros((node_count, classes))
        g_wrong = np.zeros((node_count, classes))
        for m in range(classes):
            member = g_map == m
            g_correct[:, m] = (g_weight * sigmoid(signed_llr))[:, member].sum(1)
            g_wrong[:, m] = (g_weight * sigmoid(-signed_llr))[:, member].sum(1)
        children_correct = np.stack([f_correct, g_correct], axis=1).reshape(-1, classes)
        children_wrong = np.stack([f_wrong, g_wrong], axis=1).reshape(-1, classes)
        node_correct, node_wrong = children_correct, children_wrong

    # Metric from the leaf class LLRs over every leaf
    leaf_llr = llr_of(node_correct.sum(0), node_wrong.sum(0))
    leaf_llr = np.maximum.accumulate(np.maximum(leaf_llr, 0.0))
    units = METRIC_MAX / min(max(leaf_llr.max(), 1e-3), IB_METRIC_LLR_CAP)
    metric = np.clip(np.round(leaf_llr * units), 0, METRIC_MAX).astype(np.int64)
    metric = np.maximum(metric, 1)

    table_set = image.TableSet(three_bit=three_bit)
    table_set.thresholds = [min(int(t), THRESHOLD_MAX) for t in thresholds]
    table_set.metric = [int(metric[min(m, classes - 1)]) for m in range(8)]
    table_set.f = f_tables
    table_set.g = g_tables
    return table_set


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
            table_set = ib_set(mean, three_bit)
            table_set.termination = thresholds(f"ib{bits}", index)
            (output / f"ib{bits}_{index:02d}.bin").write_bytes(image.pack(table_set))
            report(f"set {index:2d} mean |LLR| {mean:6.2f}: ib{bits} thresholds "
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
