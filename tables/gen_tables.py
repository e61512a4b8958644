#!/usr/bin/env python3
"""Table-set generator"""

import argparse
import functools
import math
import re
import sys
from dataclasses import dataclass
from decimal import ROUND_FLOOR, ROUND_HALF_EVEN, Context, Decimal, localcontext
from fractions import Fraction
from pathlib import Path

import numpy as np

import image

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv" / "gen"))
import cb_frames as frames  # noqa: E402

SCALE = 8
SET_COUNT = 16
RAISED_IB4_SETS = 2
MEAN_LOW = 4
MEAN_HIGH = 100
OFFSET_LLR = Fraction(1, 2)
STEP_LOW = 8
STEP_HIGH = 1024
METRIC_MAX = 63
MAX_VALUE = 127
THRESHOLD_MAX = 1023
BOUNDARY_FRACTION_BITS = 4
FAMILIES = ("uniform4", "uniform3", "ib4", "ib3")
TERMINATION_FILE = Path(__file__).resolve().parent / "termination.txt"

# Fixed-point grids
PROBABILITY_BITS = 30
ONE = 1 << PROBABILITY_BITS
CELL_SHIFT = 26
LOG_BITS = 24
LOG_TABLE_BITS = 12
LOG_FRACTION_BITS = 40
LLR_LIMIT = 87 << LOG_BITS
METRIC_LLR_LIMIT = 24 << LOG_BITS
TRACK_BITS = 256
TRACK_SHARE_BITS = 24
WEIGHT_BITS = 20
MU_BITS = 16
SNR_BITS = 10

# Decimal arithmetic is done in software, so it rounds alike on every machine
DECIMAL = Context(prec=60, rounding=ROUND_HALF_EVEN)
PI = Decimal("3.14159265358979323846264338327950288419716939937510582097494459")

# Smallest distance seen between a float value and its rounding edge, in grid units
margins = {}


def set_means(offset=0):
    """Mean |v| (8-bit units) of every set, on a geometric scale, moved up by offset steps"""
    with localcontext(DECIMAL):
        ratio = (Decimal(MEAN_HIGH) / MEAN_LOW).ln() / (SET_COUNT - 1)
        return [Decimal(MEAN_LOW) * (ratio * (i + Decimal(offset))).exp()
                for i in range(SET_COUNT)]


def design_boundaries():
    """Geometric means of neighbouring design means, 4 fractional bits"""
    with localcontext(DECIMAL):
        ratio = (Decimal(MEAN_HIGH) / MEAN_LOW).ln() / (SET_COUNT - 1)
        edges = [Decimal(MEAN_LOW) * (ratio * (i + Decimal("0.5"))).exp()
                 for i in range(SET_COUNT - 1)]
        return [int((edge * (1 << BOUNDARY_FRACTION_BITS)).to_integral_value(ROUND_HALF_EVEN))
                for edge in edges]


def to_grid(value, bits, margin_bits, name):
    """Round a float once to a 2^-bits grid, failing when it lies too near a rounding edge"""
    scaled = value * (1 << bits)
    nearest = math.floor(scaled + 0.5)
    distance = abs(abs(scaled - nearest) - 0.5)
    if distance < 2.0 ** -margin_bits:
        raise RuntimeError(f"{name} = {value!r} lies within 2^-{margin_bits} of a rounding edge")
    margins[name] = min(margins.get(name, 1.0), distance)
    return nearest


# Integer logarithm

@functools.lru_cache(maxsize=None)
def log_table():
    """log2(1 + i / 2^12) in units of 2^-32, rounded in decimal arithmetic"""
    with localcontext(DECIMAL):
        ln2 = Decimal(2).ln()
        table = [int(((1 + Decimal(i) / (1 << LOG_TABLE_BITS)).ln() / ln2 * (1 << 32))
                     .to_integral_value(ROUND_HALF_EVEN))
                 for i in range((1 << LOG_TABLE_BITS) + 1)]
    return np.asarray(table, dtype=np.int64)


def log2_fixed(values):
    """log2 of positive int64 values in units of 2^-24, by table and linear interpolation"""
    values = np.asarray(values, dtype=np.int64)
    exponent = np.zeros(values.shape, dtype=np.int64)
    for step in (32, 16, 8, 4, 2, 1):
        exponent += step * ((values >> (exponent + step)) > 0)
    shift = LOG_FRACTION_BITS - exponent
    mantissa = np.where(shift >= 0, values << np.maximum(shift, 0), values >> np.maximum(-shift, 0))
    fraction = mantissa - (np.int64(1) << LOG_FRACTION_BITS)
    low_bits = LOG_FRACTION_BITS - LOG_TABLE_BITS
    index = fraction >> low_bits
    rest = fraction & ((np.int64(1) << low_bits) - 1)
    table = log_table()
    step = table[np.minimum(index + 1, 1 << LOG_TABLE_BITS)] - table[index]
    interpolated = table[index] + ((step * rest) >> low_bits)
    return ((exponent << 32) + interpolated) >> (32 - LOG_BITS)


def information(correct, wrong):
    """Mutual information of segments with masses below 2^30, in units of 2^-54 bits"""
    correct = np.asarray(correct, dtype=np.int64)
    wrong = np.asarray(wrong, dtype=np.int64)
    total = correct + wrong
    log_total = log2_fixed(np.maximum(total, 1))
    one = np.int64(1) << LOG_BITS
    terms = np.where(correct > 0,
                     correct * (one + log2_fixed(np.maximum(correct, 1)) - log_total), 0)
    terms += np.where(wrong > 0,
                      wrong * (one + log2_fixed(np.maximum(wrong, 1)) - log_total), 0)
    return terms


def llr_fixed(correct, wrong):
    """log2(correct / wrong) in units of 2^-24, clipped"""
    correct = np.asarray(correct, dtype=np.int64)
    wrong = np.asarray(wrong, dtype=np.int64)
    value = log2_fixed(np.maximum(correct, 1)) - log2_fixed(np.maximum(wrong, 1))
    value = np.where(wrong == 0, LLR_LIMIT, value)
    value = np.where(correct == 0, -LLR_LIMIT, value)
    value = np.where((correct == 0) & (wrong == 0), 0, value)
    return np.clip(value, -LLR_LIMIT, LLR_LIMIT)


def normalize(values, total_bits=PROBABILITY_BITS):
    """Python integers scaled so that their sum is at most 2^total_bits"""
    total = sum(int(v) for v in values)
    if total == 0:
        return np.zeros(len(values), dtype=np.int64)
    return np.asarray([(int(v) << total_bits) // total for v in values], dtype=np.int64)


def cluster(correct, wrong, classes):
    """Contiguous split of ordered atoms into classes with the most information, as start indices.

    Masses are int64 with a sum below 2^31. Ties go to the smaller start.
    """
    count = len(correct)
    classes = min(classes, count)
    correct_sum = np.concatenate([[0], np.cumsum(np.asarray(correct, dtype=np.int64))])
    wrong_sum = np.concatenate([[0], np.cumsum(np.asarray(wrong, dtype=np.int64))])
    start, stop = np.meshgrid(np.arange(count + 1), np.arange(count + 1), indexing="ij")
    valid = stop > start
    merged = information(np.where(valid, correct_sum[stop] - correct_sum[start], 0),
                         np.where(valid, wrong_sum[stop] - wrong_sum[start], 0))
    impossible = np.int64(-(1 << 62))
    merged = np.where(valid, merged, impossible)

    best = np.full((classes + 1, count + 1), impossible, dtype=np.int64)
    best[0, 0] = 0
    choice = np.zeros((classes + 1, count + 1), dtype=np.int64)
    for c in range(1, classes + 1):
        reachable = best[c - 1] > impossible
        total = np.where(reachable[:, None] & valid, best[c - 1][:, None] + merged, impossible)
        choice[c] = np.argmax(total, axis=0)
        best[c] = np.max(total, axis=0)

    starts = []
    position = count
    for c in range(classes, 0, -1):
        position = int(choice[c, position])
        starts.append(position)
    return starts[::-1]


# Channel model

def gaussian_cdf(x):
    """Normal CDF of a Decimal, by the Taylor series of erf"""
    with localcontext(DECIMAL):
        z = x / Decimal(2).sqrt()
        if z > 8:
            return Decimal(1)
        if z < -8:
            return Decimal(0)
        term = z
        total = z
        square = z * z
        k = 0
        while abs(term) > Decimal("1e-45"):
            k += 1
            term = -term * square / k
            total += term / (2 * k + 1)
        return (1 + 2 / PI.sqrt() * total) / 2


def value_pmf_float(llr_mean):
    """P(v | x = 0) of v = -127..127 in floating point, only to search for the LLR mean"""
    sigma = math.sqrt(2.0 * llr_mean)
    cdf = [0.0] + [0.5 * (1.0 + math.erf(((k + 0.5) / SCALE - llr_mean) / (sigma * math.sqrt(2.0))))
                   for k in range(-MAX_VALUE, MAX_VALUE)] + [1.0]
    return [high - low for low, high in zip(cdf, cdf[1:])]


def llr_mean_for(mean_magnitude):
    """LLR mean whose channel has this mean |v|, on a 2^-16 grid"""
    low, high = 1e-4, 200.0
    for _ in range(80):
        middle = (low + high) / 2
        pmf = value_pmf_float(middle)
        magnitude = sum(abs(v) * p for v, p in zip(range(-MAX_VALUE, MAX_VALUE + 1), pmf))
        if magnitude < mean_magnitude:
            low = middle
        else:
            high = middle
    return Fraction(to_grid((low + high) / 2, MU_BITS, 20, "LLR mean"), 1 << MU_BITS)


@functools.lru_cache(maxsize=None)
def value_pmf(llr_mean):
    """P(v | x = 0) of v = -127..127 in units of 2^-30, LLR ~ N(m, 2m) times 8, saturated"""
    with localcontext(DECIMAL):
        mean = Decimal(llr_mean.numerator) / llr_mean.denominator
        sigma = (2 * mean).sqrt()
        half = Decimal("0.5")
        cdf = [0] + [int((gaussian_cdf(((k + half) / SCALE - mean) / sigma) * ONE)
                         .to_integral_value(ROUND_HALF_EVEN))
                     for k in range(-MAX_VALUE, MAX_VALUE)] + [ONE]
    return np.diff(np.asarray(cdf, dtype=np.int64))


def folded_channel(pmf):
    """Correct-sign and wrong-sign mass of |v| = 0..127, units 2^-31"""
    correct = 2 * pmf[MAX_VALUE:]
    wrong = 2 * pmf[MAX_VALUE::-1]
    correct[0] = wrong[0] = pmf[MAX_VALUE]
    return correct, wrong


def snr_of(llr_mean):
    """Es/N0 in dB of a channel, as a Decimal"""
    with localcontext(DECIMAL):
        return 10 * (Decimal(llr_mean.numerator) / llr_mean.denominator / 2).log10()


# Uniform sets

def uniform_set(pmf, three_bit):
    """Uniform set, its step and its f offset in steps.

    The step is chosen for the channel quantizer of the mode. The f and g tables continue
    the same grid to magnitude 7 in both modes.
    """
    classes = 4 if three_bit else image.MAGNITUDES
    correct, wrong = folded_channel(pmf)

    # Pick the step with the most channel information, the smallest on a tie
    sixteenths = np.arange(STEP_LOW, STEP_HIGH + 1, dtype=np.int64)
    quotient, remainder = np.divmod(sixteenths[:, None] * np.arange(1, classes), 16)
    candidates = quotient + ((remainder > 8) | ((remainder == 8) & (quotient % 2 == 1)))
    valid = (candidates[:, 0] >= 1) & np.all(np.diff(candidates, axis=1) > 0, axis=1)
    edges = np.minimum(np.concatenate([np.zeros((len(sixteenths), 1), dtype=np.int64), candidates,
                                       np.full((len(sixteenths), 1), MAX_VALUE + 1)], axis=1),
                       MAX_VALUE + 1)
    correct_sum = np.concatenate([[0], np.cumsum(correct)])
    wrong_sum = np.concatenate([[0], np.cumsum(wrong)])
    class_correct = correct_sum[edges[:, 1:]] - correct_sum[edges[:, :-1]]
    class_wrong = wrong_sum[edges[:, 1:]] - wrong_sum[edges[:, :-1]]
    total = np.where(valid, information(class_correct, class_wrong).sum(axis=1), -1)
    step = Fraction(int(sixteenths[int(np.argmax(total))]), 16)
    grid = [min(round(step * t), THRESHOLD_MAX) for t in range(1, image.MAGNITUDES)]
    top = image.MAGNITUDES - 1

    def requantize(value):
        return min(sum(1 for t in grid if abs(value) >= t), top)

    # Offset min-sum f and requantized g, alike at every depth
    offset = round(OFFSET_LLR * SCALE / step)
    f_table = np.zeros((8, 8), dtype=np.int64)
    g_table = np.zeros((2, 8, 8), dtype=np.int64)
    for a in range(8):
        for b in range(8):
            f_table[a, b] = max(min(a, b) - offset, 0)
            for agree in range(2):
                sign = 1 if agree else -1
                value = (b + Fraction(1, 2)) * step + sign * (a + Fraction(1, 2)) * step
                g_table[agree, a, b] = (8 if value < 0 else 0) | requantize(value)

    # Thresholds beyond the mode's count are never reached
    table_set = image.TableSet(three_bit=three_bit)
    table_set.thresholds = grid[: classes - 1] + [THRESHOLD_MAX] * (image.MAGNITUDES - classes)
    half = Fraction(1, 2)
    metric = [round(METRIC_MAX * (m + half) / (top + half)) for m in range(image.MAGNITUDES)]
    table_set.metric = np.repeat(np.asarray([metric], dtype=np.int64), image.DEPTHS, axis=0)
    table_set.f = np.repeat(f_table[None], image.DEPTHS, axis=0)
    table_set.g = np.repeat(g_table[None], image.DEPTHS, axis=0)
    return table_set, step, offset


# Code mix

MIX_LEVELS = (1, 2, 4, 8, 16)
MIX_SIZES = (12, 24, 40, 64, 100, 140)
MIX_SPREAD_DB = 2
MIX_FLOOR = Decimal("0.001")
OPERATING_SC_BLER = 0.2
RECOVERED_MAX = 511
SHORTENED = -1
TERMINAL_SIZE_MAX = 32
THIN_DEPTH_POSITIONS = 512


@dataclass
class MixCode:
    name: str
    n: int
    repeats: np.ndarray
    frozen: np.ndarray
    relevant: dict
    terminal: list
    operating_snr: Fraction = Fraction(0)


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
    """Positions per level that the decoder computes, and the terminal nodes (rate-0 included)"""
    N = 1 << n
    relevant = {level: np.zeros(N, dtype=np.int64) for level in range(n + 1)}
    relevant[n][:] = 1
    terminal = []

    def visit(level, offset):
        size = 1 << level
        kind = node_class(frozen[offset : offset + size])
        relevant[level][offset : offset + size] = 1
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
    return np.interp(-np.log(np.maximum(y, 1e-300)), -np.log(np.maximum(ga_phi(grid), 1e-300)),
                     grid)


def ga_sc_bler(code, snr_db):
    """Union bound on the float SC block error rate"""
    mean = 2.0 * 10 ** (snr_db / 10)
    llr = np.where(code.repeats == SHORTENED, 1e4, code.repeats * mean).astype(np.float64)
    for stage in range(code.n, 0, -1):
        pairs = llr.reshape(-1, 2, 1 << (stage - 1))
        a, b = pairs[:, 0], pairs[:, 1]
        left = ga_phi_inverse(1 - (1 - ga_phi(a)) * (1 - ga_phi(b)))
        llr = np.stack([left, a + b], axis=1).reshape(-1)
    errors = [0.5 * math.erfc(math.sqrt(value / 4)) for value in llr[~code.frozen]]
    return min(math.fsum(errors), 1.0)


def operating_snr(code):
    """SNR of the code's SC operating point, on a 2^-10 dB grid"""
    low, high = -20.0, 20.0
    for _ in range(50):
        middle = (low + high) / 2
        if ga_sc_bler(code, middle) > OPERATING_SC_BLER:
            low = middle
        else:
            high = middle
    return Fraction(to_grid((low + high) / 2, SNR_BITS, 20, "operating SNR"), 1 << SNR_BITS)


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
    """Share of each code at one SNR in units of 2^-20, highest for codes whose 1% point is near"""
    with localcontext(DECIMAL):
        operating = [Decimal(code.operating_snr.numerator) / code.operating_snr.denominator
                     for code in codes]
        squares = [((snr_db - point) / MIX_SPREAD_DB) ** 2 for point in operating]
        nearest = min(squares)
        weights = [(-(square - nearest) / 2).exp() for square in squares]
        total = sum(weights)
        weights = [weight / total + MIX_FLOOR for weight in weights]
        total = sum(weights)
        return [int((weight / total * (1 << WEIGHT_BITS)).to_integral_value(ROUND_FLOOR))
                for weight in weights]


# Information-bottleneck sets

def recovered_channel(pmf, repeats):
    """Correct-sign and wrong-sign mass of |v| = 0..511 for a sum of repeats values, units 2^-31"""
    total = pmf
    for _ in range(repeats - 1):
        total = np.convolve(total, pmf) >> PROBABILITY_BITS
    middle = len(total) // 2
    correct = np.zeros(RECOVERED_MAX + 1, dtype=np.int64)
    wrong = np.zeros(RECOVERED_MAX + 1, dtype=np.int64)
    count = min(middle, RECOVERED_MAX) + 1
    correct[:count] = 2 * total[middle : middle + count]
    wrong[:count] = 2 * total[middle::-1][:count]
    correct[0] = wrong[0] = total[middle]
    return correct, wrong


def compare_llr(first, second):
    """Order of two (correct, wrong, index) cells by exact LLR, ties by index"""
    left = first[0] * second[1]
    right = second[0] * first[1]
    if left != right:
        return -1 if left < right else 1
    return -1 if first[2] < second[2] else 1


def big_log2(values):
    """log2 of positive Python integers of any size, units 2^-24"""
    shifts = [max(int(value).bit_length() - 62, 0) for value in values]
    reduced = np.asarray([int(value) >> shift for value, shift in zip(values, shifts)],
                         dtype=np.int64)
    return log2_fixed(reduced) + (np.asarray(shifts, dtype=np.int64) << LOG_BITS)


def big_llr(correct, wrong):
    """log2(correct / wrong) of Python integers in units of 2^-24, clipped like llr_fixed"""
    value = (big_log2([max(int(c), 1) for c in correct])
             - big_log2([max(int(w), 1) for w in wrong]))
    for i, (c, w) in enumerate(zip(correct, wrong)):
        if c == 0 or w == 0:
            value[i] = 0 if c == w else LLR_LIMIT if w == 0 else -LLR_LIMIT
    return np.clip(value, -LLR_LIMIT, LLR_LIMIT)


def monotone_groups(right, wrong, first):
    """Group of every cell, merging the cells of the 8x8 grid from index first whose LLR
    does not rise as a or b grows.

    Neighbours are the next cell with mass along a row or a column. Violating neighbours
    are merged, the first in scan order at each pass, until none is left, and a group is
    named by its smallest cell.
    """
    group = list(range(len(right)))

    def root(cell):
        while group[cell] != cell:
            cell = group[cell]
        return cell

    size = image.MAGNITUDES
    lines = [[first + size * a + b for b in range(size)] for a in range(size)]
    lines += [[first + size * a + b for a in range(size)] for b in range(size)]
    lines = [[cell for cell in line if right[cell] + wrong[cell]] for line in lines]
    while True:
        sums = {}
        for cell in range(first, first + size * size):
            r, w = sums.get(root(cell), (0, 0))
            sums[root(cell)] = (r + right[cell], w + wrong[cell])
        violation = None
        for line in lines:
            for low, high in zip(line, line[1:]):
                x, y = root(low), root(high)
                if x != y and sums[x][0] * sums[y][1] >= sums[y][0] * sums[x][1]:
                    violation = (x, y)
                    break
            if violation:
                break
        if violation is None:
            return [root(cell) for cell in range(len(right))]
        x, y = violation
        group[max(x, y)] = min(x, y)


def cell_map(right, wrong, fallback, classes, groups):
    """Class of every cell by information-bottleneck clustering on its LLR, and the cells
    that the clustering placed.

    right and wrong are Python integers. Cells of one group share their masses and their
    class. Every cell with mass is placed. A cell without mass, which no input reaches,
    takes the class of its fallback LLR (units 2^-24) among the class edges.
    """
    used = np.asarray([r + w > 0 for r, w in zip(right, wrong)])
    atoms = {}
    for i in range(len(right)):
        if used[i]:
            r, w = atoms.get(groups[i], (0, 0))
            atoms[groups[i]] = (r + right[i], w + wrong[i])
    order = sorted(((r, w, name) for name, (r, w) in atoms.items()),
                   key=functools.cmp_to_key(compare_llr))
    labels = np.zeros(len(right), dtype=np.int64)
    edges = []
    if not order:
        return labels, used
    masses = normalize([cell[0] for cell in order] + [cell[1] for cell in order])
    starts = cluster(masses[: len(order)], masses[len(order) :], classes)
    ends = starts[1:] + [len(order)]
    cell_llr = big_llr([cell[0] for cell in order], [cell[1] for cell in order])
    atom_label = {}
    for label, (start, end) in enumerate(zip(starts, ends)):
        for position in range(start, end):
            atom_label[order[position][2]] = label
        if label:
            edges.append((int(cell_llr[start - 1]) + int(cell_llr[start])) // 2)
    for i in range(len(right)):
        if used[i]:
            labels[i] = atom_label[groups[i]]
        else:
            labels[i] = int(np.searchsorted(np.asarray(edges, dtype=np.int64), fallback[i],
                                            side="right"))
    return labels, used


def class_llrs(correct, wrong):
    """Class LLRs in units of 2^-24 and the classes with mass. An empty class is placed just
    above its lower neighbour."""
    llrs = big_llr(correct, wrong)
    filled = np.asarray([c + w > 0 for c, w in zip(correct, wrong)])
    for m in range(len(llrs)):
        if not filled[m]:
            llrs[m] = 0 if m == 0 else llrs[m - 1] + (1 << LOG_BITS)
    return llrs, filled


def class_sums(labels, values, classes):
    """Integer sums of values by label"""
    sums = np.zeros(classes, dtype=np.int64)
    np.add.at(sums, labels, values)
    return sums


def pool(weights, values):
    """Weighted column sums as Python integers (weights times values stay below 2^63)"""
    return [int(v) for v in weights @ values]


def blend(right, wrong, track_right, track_wrong):
    """Cells of the code mix with the pooled track added at a share of 2^-TRACK_SHARE_BITS"""
    total = sum(right) + sum(wrong)
    track_total = sum(track_right) + sum(track_wrong)
    if total == 0:
        return list(track_right), list(track_wrong)
    return ([(r * track_total << TRACK_SHARE_BITS) + t * total
             for r, t in zip(right, track_right)],
            [(w * track_total << TRACK_SHARE_BITS) + t * total
             for w, t in zip(wrong, track_wrong)])


def rescale(correct, wrong):
    """Track masses scaled to a total of about 2^TRACK_BITS.

    A class with mass keeps at least one unit of each sign. A shortened position is never
    wrong, yet a decode can look up two of them that disagree, and the floor gives such a
    cell a mass and an LLR near 0.
    """
    total = sum(correct) + sum(wrong)
    scaled = [(-(-(c << TRACK_BITS) // total), -(-(w << TRACK_BITS) // total))
              for c, w in zip(correct, wrong)]
    scaled = [(max(c, 1), max(w, 1)) if c + w else (0, 0) for c, w in scaled]
    return [c for c, _ in scaled], [w for _, w in scaled]


def track_cells(correct, wrong):
    """f and g cells of the pooled track, g measured against the sign of b"""
    pairs = [(a, b) for a in range(image.MAGNITUDES) for b in range(image.MAGNITUDES)]
    f_right = [correct[a] * correct[b] + wrong[a] * wrong[b] for a, b in pairs]
    f_wrong = [correct[a] * wrong[b] + wrong[a] * correct[b] for a, b in pairs]
    g_right = ([wrong[a] * correct[b] for a, b in pairs]
               + [correct[a] * correct[b] for a, b in pairs])
    g_wrong = ([correct[a] * wrong[b] for a, b in pairs]
               + [wrong[a] * wrong[b] for a, b in pairs])
    return f_right, f_wrong, g_right, g_wrong


def ib_set(pmf, three_bit, codes, weights):
    """Set for the codes that reach their 1% point near this channel, and by depth the f, g
    and metric entries that the design placed"""
    channel_count = 4 if three_bit else image.MAGNITUDES
    classes = image.MAGNITUDES
    share_of = [weights[index] << (image.DEPTHS - code.n) for index, code in enumerate(codes)]

    # Quantizer on the recovered |v| of the code mix
    channels = {}
    mix_correct = np.zeros(RECOVERED_MAX + 1, dtype=np.int64)
    mix_wrong = np.zeros(RECOVERED_MAX + 1, dtype=np.int64)
    for index, code in enumerate(codes):
        for repeats in np.unique(code.repeats[code.repeats > 0]):
            repeats = int(repeats)
            if repeats not in channels:
                channels[repeats] = recovered_channel(pmf, repeats)
            share = share_of[index] * int(np.count_nonzero(code.repeats == repeats))
            mix_correct += share * channels[repeats][0]
            mix_wrong += share * channels[repeats][1]
    mix_correct >>= PROBABILITY_BITS
    mix_wrong >>= PROBABILITY_BITS
    support = int(np.flatnonzero(mix_correct + mix_wrong)[-1]) + 1
    starts = cluster(mix_correct[:support], mix_wrong[:support], channel_count)
    thresholds = [int(s) for s in starts[1:]]
    labels = np.searchsorted(np.asarray(thresholds), np.arange(RECOVERED_MAX + 1), side="right")

    # Channel classes of every d position, units 2^-30
    def channel_classes(code):
        correct = np.zeros((len(code.repeats), classes), dtype=np.int64)
        wrong = np.zeros((len(code.repeats), classes), dtype=np.int64)
        correct[code.repeats == 0, 0] = wrong[code.repeats == 0, 0] = ONE // 2
        correct[code.repeats == SHORTENED, image.SHORTENED_MAGNITUDE] = ONE
        for repeats, (channel_correct, channel_wrong) in channels.items():
            rows = code.repeats == repeats
            correct[rows, :channel_count] = class_sums(labels, channel_correct,
                                                       channel_count) >> 1
            wrong[rows, :channel_count] = class_sums(labels, channel_wrong, channel_count) >> 1
        return correct, wrong

    # The pooled track starts from the channel classes of all positions of the mix
    states = [channel_classes(code) for code in codes]
    track = rescale(*([sum(share * int(state[side][:, m].sum())
                           for share, state in zip(share_of, states))
                       for m in range(classes)] for side in range(2)))

    f_tables = np.zeros((image.DEPTHS, 8, 8), dtype=np.int64)
    g_tables = np.zeros((image.DEPTHS, 2, 8, 8), dtype=np.int64)
    placed = {"f": np.zeros((image.DEPTHS, 8, 8), dtype=bool),
              "g": np.zeros((image.DEPTHS, 2, 8, 8), dtype=bool),
              "metric": np.zeros((image.DEPTHS, 8), dtype=bool)}
    terminal_llrs = []

    for depth in range(1, image.DEPTHS + 1):
        active = [index for index, code in enumerate(codes) if code.n >= depth]

        # Gather the (a, b) pairs of every code that reaches this depth
        rows = {"ca": [], "wa": [], "cb": [], "wb": [], "left": [], "right": []}
        parent_weight, parent_correct, parent_wrong, segments = [], [], [], []
        for index in active:
            code, (correct, wrong) = codes[index], states[index]
            half = 1 << (code.n - depth)
            c = correct.reshape(-1, 2, half, classes)
            w = wrong.reshape(-1, 2, half, classes)
            use = code.relevant[code.n - depth].reshape(-1, 2, half)
            rows["ca"].append(c[:, 0].reshape(-1, classes))
            rows["cb"].append(c[:, 1].reshape(-1, classes))
            rows["wa"].append(w[:, 0].reshape(-1, classes))
            rows["wb"].append(w[:, 1].reshape(-1, classes))
            rows["left"].append(share_of[index] * use[:, 0].ravel())
            rows["right"].append(share_of[index] * use[:, 1].ravel())
            parent_weight.append(share_of[index] * code.relevant[code.n - depth + 1])
            parent_correct.append(correct)
            parent_wrong.append(wrong)
            segments.append(len(correct) // 2)
        ca, cb, wa, wb, left, right = (np.concatenate(rows[key]) for key in
                                       ("ca", "cb", "wa", "wb", "left", "right"))

        def outer(x, y):
            return (x[:, :, None] * y[:, None, :]).reshape(len(x), -1)

        # Joint masses of f cells and of g cells, the latter indexed by agree and
        # measured against the sign of b, with the pooled track blended in
        f_cells = (outer(ca, cb) + outer(wa, wb), outer(ca, wb) + outer(wa, cb))
        g_cells = (np.concatenate([outer(wa, cb), outer(ca, cb)], axis=1),
                   np.concatenate([outer(ca, wb), outer(wa, wb)], axis=1))
        track_f_right, track_f_wrong, track_g_right, track_g_wrong = track_cells(*track)
        f_right, f_wrong = blend(pool(left, f_cells[0] >> CELL_SHIFT),
                                 pool(left, f_cells[1] >> CELL_SHIFT),
                                 track_f_right, track_f_wrong)
        g_right, g_wrong = blend(pool(right, g_cells[0] >> CELL_SHIFT),
                                 pool(right, g_cells[1] >> CELL_SHIFT),
                                 track_g_right, track_g_wrong)
        parent_weight = np.concatenate(parent_weight)
        input_llr, _ = class_llrs(*blend(pool(parent_weight, np.concatenate(parent_correct)),
                                         pool(parent_weight, np.concatenate(parent_wrong)),
                                         *track))

        # Design f and g from the pooled cells, or reuse those of the depth above when
        # too few positions of the mix reach this depth to shape a table
        thin = sum(int(codes[index].relevant[codes[index].n - depth].sum())
                   for index in active) < THIN_DEPTH_POSITIONS
        l_a, l_b = input_llr[:, None], input_llr[None, :]
        f_map, f_placed = cell_map(f_right, f_wrong, np.minimum(l_a, l_b).ravel(), classes,
                                   monotone_groups(f_right, f_wrong, 0))
        g_fallback = np.stack([l_b - l_a, l_b + l_a]).ravel()
        g_sign = np.zeros(2 * classes ** 2, dtype=np.int64)
        for cell in range(2 * classes ** 2):
            if g_right[cell] + g_wrong[cell]:
                g_sign[cell] = int(g_wrong[cell] > g_right[cell])
            else:
                g_sign[cell] = int(g_fallback[cell] < 0)
        folded_right = [g_wrong[i] if g_sign[i] else g_right[i] for i in range(len(g_sign))]
        folded_wrong = [g_right[i] if g_sign[i] else g_wrong[i] for i in range(len(g_sign))]
        g_map, g_placed = cell_map(folded_right, folded_wrong, np.abs(g_fallback), classes,
                                   monotone_groups(folded_right, folded_wrong, classes ** 2))
        if thin:
            f_map, g_map, g_sign, f_placed, g_placed = previous
        previous = (f_map, g_map, g_sign, f_placed, g_placed)
        f_tables[depth - 1] = f_map.reshape(classes, classes)
        g_tables[depth - 1] = ((g_sign << 3) | g_map).reshape(2, classes, classes)
        placed["f"][depth - 1] = f_placed.reshape(classes, classes)
        placed["g"][depth - 1] = g_placed.reshape(2, classes, classes)

        # Move every code to its children
        f_onehot = np.eye(classes, dtype=np.int64)[f_map]
        g_onehot = np.eye(classes, dtype=np.int64)[g_map]
        flip = g_sign[None] == 1
        left_correct = (f_cells[0] @ f_onehot) >> PROBABILITY_BITS
        left_wrong = (f_cells[1] @ f_onehot) >> PROBABILITY_BITS
        right_correct = (np.where(flip, g_cells[1], g_cells[0]) @ g_onehot) >> PROBABILITY_BITS
        right_wrong = (np.where(flip, g_cells[0], g_cells[1]) @ g_onehot) >> PROBABILITY_BITS
        offset = 0
        terminal_weight, all_weight, child_correct, child_wrong = [], [], [], []
        for index, count in zip(active, segments):
            code = codes[index]
            half = 1 << (code.n - depth)
            span = slice(offset, offset + count)
            offset += count
            correct = np.stack([left_correct[span].reshape(-1, half, classes),
                                right_correct[span].reshape(-1, half, classes)], axis=1)
            wrong = np.stack([left_wrong[span].reshape(-1, half, classes),
                              right_wrong[span].reshape(-1, half, classes)], axis=1)
            states[index] = (correct.reshape(-1, classes), wrong.reshape(-1, classes))

            # Weigh the terminal nodes at this depth for the metric
            level = code.n - depth
            mask = np.zeros(1 << code.n, dtype=np.int64)
            for node_level, node_offset in code.terminal:
                if node_level == level:
                    mask[node_offset : node_offset + (1 << level)] = 1
            terminal_weight.append(share_of[index] * mask)
            all_weight.append(share_of[index] * code.relevant[level])
            child_correct.append(states[index][0])
            child_wrong.append(states[index][1])
        child_correct = np.concatenate(child_correct)
        child_wrong = np.concatenate(child_wrong)
        weight = np.concatenate(terminal_weight)

        # Move the pooled track through the same tables
        track_correct, track_wrong = [0] * classes, [0] * classes
        for cell in range(classes ** 2):
            track_correct[f_map[cell]] += track_f_right[cell]
            track_wrong[f_map[cell]] += track_f_wrong[cell]
        for cell in range(2 * classes ** 2):
            flipped = g_sign[cell] == 1
            track_correct[g_map[cell]] += track_g_wrong[cell] if flipped else track_g_right[cell]
            track_wrong[g_map[cell]] += track_g_right[cell] if flipped else track_g_wrong[cell]
        track = rescale(track_correct, track_wrong)

        # Depths without terminal nodes take the class LLRs of all their positions
        if not weight.any():
            weight = np.concatenate(all_weight)
        if thin:
            terminal_llrs.append(terminal_llrs[-1])
            placed["metric"][depth - 1] = placed["metric"][depth - 2]
        else:
            llrs, filled = class_llrs(*blend(pool(weight, child_correct),
                                             pool(weight, child_wrong), *track))
            terminal_llrs.append(llrs)
            placed["metric"][depth - 1] = filled

    # Metric from the class LLRs at the terminal nodes, one scale for every depth
    terminal_llrs = [np.maximum.accumulate(np.minimum(np.maximum(llrs, 0), METRIC_LLR_LIMIT))
                     for llrs in terminal_llrs]
    top = max(max(int(llrs[-1]) for llrs in terminal_llrs), 1)
    metric = np.zeros((image.DEPTHS, 8), dtype=np.int64)
    for depth, llrs in enumerate(terminal_llrs):
        for m in range(8):
            value = int(llrs[m])
            metric[depth, m] = min(max((2 * METRIC_MAX * value + top) // (2 * top), 1), METRIC_MAX)

    table_set = image.TableSet(three_bit=three_bit)
    table_set.thresholds = [min(t, THRESHOLD_MAX) for t in thresholds] + \
        [THRESHOLD_MAX] * (7 - len(thresholds))
    table_set.metric = metric
    table_set.f = f_tables
    table_set.g = g_tables
    return table_set, placed


# Reachability

def channel_magnitudes(three_bit):
    """Magnitudes that the quantizer of a mode gives, 7 included for shortened positions"""
    return sorted(set(range(4 if three_bit else image.MAGNITUDES))
                  | {image.SHORTENED_MAGNITUDE})


def reachable(table_set):
    """Entries that a decode can look up, by depth: f[d][a][b], g[d][agree][a][b] and
    metric[d][m], following the tables from the channel magnitudes of the mode"""
    entries = {"f": np.zeros((image.DEPTHS, 8, 8), dtype=bool),
               "g": np.zeros((image.DEPTHS, 2, 8, 8), dtype=bool),
               "metric": np.zeros((image.DEPTHS, 8), dtype=bool)}
    magnitudes = channel_magnitudes(table_set.three_bit)
    for depth in range(1, image.DEPTHS + 1):
        outputs = set()
        for a in magnitudes:
            for b in magnitudes:
                entries["f"][depth - 1, a, b] = True
                outputs.add(int(table_set.f[depth - 1, a, b]))
                for agree in range(2):
                    entries["g"][depth - 1, agree, a, b] = True
                    outputs.add(int(table_set.g[depth - 1, agree, a, b]) & 7)
        magnitudes = sorted(outputs)
        entries["metric"][depth - 1, magnitudes] = True
    return entries


def check_reachable(name, table_set, placed):
    """Fail when a reachable entry was not placed by the design. Returns the counts of
    reachable f, g and metric entries."""
    entries = reachable(table_set)
    missing = []
    for kind in ("f", "g", "metric"):
        for where in np.argwhere(entries[kind] & ~placed[kind]):
            depth, *cell = (int(value) for value in where)
            missing.append(f"{kind} depth {depth + 1} {cell}")
    if missing:
        raise RuntimeError(f"{name}: {len(missing)} reachable entries were not designed, "
                           f"first {missing[:6]}")
    return tuple(int(entries[kind].sum()) for kind in ("f", "g", "metric"))


# Termination thresholds

STOP_MASK = re.compile(r"0x[0-9A-Fa-f]+")
DECIMAL_FIELD = re.compile(r"[0-9]+")


def decimal_fields(fields, where, what):
    """Plain decimal integers, without sign, blanks or underscores"""
    if not all(DECIMAL_FIELD.fullmatch(text) for text in fields):
        raise ValueError(f"{where}: {what} must be decimal integers")
    return [int(text) for text in fields]


def load_termination(path=TERMINATION_FILE):
    """Thresholds C1 to C3 and stop bits by family and set.

    A code class without a threshold line gets 65535, and a level without a stop line gets
    no stop bits.
    """
    thresholds = {(family, index): np.full((image.CODE_CLASSES, image.CHECKPOINTS),
                                           image.DISABLED_TERMINATION, dtype=np.int64)
                  for family in FAMILIES for index in range(SET_COUNT)}
    stops = {(family, index): np.zeros((image.STOP_LEVELS, image.STOP_BUCKETS), dtype=np.int64)
             for family in FAMILIES for index in range(SET_COUNT)}
    seen = set()
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        where = f"{path}:{number}"
        if fields[0] == "boundaries":
            continue

        # Stop line
        if fields[0] == "stop":
            if len(fields) != 5:
                raise ValueError(f"{where}: expected stop, family, set, level and mask")
            family = fields[1]
            if family not in FAMILIES:
                raise ValueError(f"{where}: unknown family {family}")
            index, level_index = decimal_fields(fields[2:4], where, "set and level")
            if not STOP_MASK.fullmatch(fields[4]):
                raise ValueError(f"{where}: mask must be hexadecimal with a 0x prefix")
            mask = int(fields[4], 16)
            if not 0 <= index < SET_COUNT or not 0 <= level_index < image.STOP_LEVELS:
                raise ValueError(f"{where}: set or level out of range")
            if mask >> image.STOP_BUCKETS:
                raise ValueError(f"{where}: mask wider than {image.STOP_BUCKETS} buckets")
            key = ("stop", family, index, level_index)
            if key in seen:
                raise ValueError(f"{where}: second stop line for {family} set {index} "
                                 f"level {level_index}")
            seen.add(key)
            stops[(family, index)][level_index] = [(mask >> b) & 1
                                                   for b in range(image.STOP_BUCKETS)]
            continue

        # Threshold line
        if len(fields) != 6:
            raise ValueError(f"{where}: expected family, set, class and three thresholds")
        family = fields[0]
        index, code_class, *values = decimal_fields(fields[1:], where,
                                                    "set, class and thresholds")
        if family not in FAMILIES:
            raise ValueError(f"{where}: unknown family {family}")
        if not 0 <= index < SET_COUNT or not 0 <= code_class < image.CODE_CLASSES:
            raise ValueError(f"{where}: set or class out of range")
        if any(not 0 <= value <= image.DISABLED_TERMINATION for value in values):
            raise ValueError(f"{where}: threshold outside 16 bits")
        if (family, index, code_class) in seen:
            raise ValueError(f"{where}: second line for {family} set {index} class {code_class}")
        seen.add((family, index, code_class))
        thresholds[(family, index)][code_class] = values
    return thresholds, stops


def load_boundaries(path=TERMINATION_FILE):
    """Calibrated boundaries from the boundaries line, or the design boundaries without one"""
    codes = None
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split("#")[0].split()
        if not fields or fields[0] != "boundaries":
            continue
        where = f"{path}:{number}"
        if codes is not None:
            raise ValueError(f"{where}: second boundaries line")
        if len(fields) != SET_COUNT:
            raise ValueError(f"{where}: expected {SET_COUNT - 1} boundaries")
        codes = decimal_fields(fields[1:], where, "boundaries")
        if any(not 0 <= code < 1 << 12 for code in codes) or codes != sorted(set(codes)):
            raise ValueError(f"{where}: boundaries must be ascending 12-bit codes")
    return design_boundaries() if codes is None else codes


def generate(output, report=print, termination_path=TERMINATION_FILE):
    output = Path(output)
    output.mkdir(parents=True, exist_ok=True)
    termination, stops = load_termination(termination_path)
    codes = mix_codes()
    report(f"{len(codes)} codes in the mix")
    everywhere = {"f": np.ones((image.DEPTHS, 8, 8), dtype=bool),
                  "g": np.ones((image.DEPTHS, 2, 8, 8), dtype=bool),
                  "metric": np.ones((image.DEPTHS, 8), dtype=bool)}
    reach = {family: [0, 0, 0] for family in FAMILIES}

    # Design the lowest ib4 sets at their upper boundary instead of their centre
    raised = set_means(Decimal("0.5"))

    for index, mean in enumerate(set_means()):
        llr_mean = llr_mean_for(float(mean))
        pmf = value_pmf(llr_mean)
        snr_db = snr_of(llr_mean)
        weights = mix_weights(codes, snr_db)
        for three_bit in (False, True):
            bits = 3 if three_bit else 4
            count = 2 ** (bits - 1) - 1

            # Uniform set, every entry given by its formula
            family = f"uniform{bits}"
            table_set, step, offset = uniform_set(pmf, three_bit)
            counts = check_reachable(f"{family}_{index:02d}", table_set, everywhere)
            reach[family] = [total + part for total, part in zip(reach[family], counts)]
            table_set.termination = termination[(family, index)]
            table_set.stop = stops[(family, index)]
            (output / f"{family}_{index:02d}.bin").write_bytes(image.pack(table_set))
            report(f"set {index:2d} mean |v| {float(mean):6.2f}: {family} "
                   f"step {float(step):5.2f} offset {offset} "
                   f"thresholds {table_set.thresholds[:count]}")

            # Information-bottleneck set
            family = f"ib{bits}"
            design_mean, design_pmf, design_snr, design_weights = mean, pmf, snr_db, weights
            if not three_bit and index < RAISED_IB4_SETS:
                design_mean = raised[index]
                raised_llr_mean = llr_mean_for(float(design_mean))
                design_pmf = value_pmf(raised_llr_mean)
                design_snr = snr_of(raised_llr_mean)
                design_weights = mix_weights(codes, design_snr)
            table_set, placed = ib_set(design_pmf, three_bit, codes, design_weights)
            counts = check_reachable(f"{family}_{index:02d}", table_set, placed)
            reach[family] = [total + part for total, part in zip(reach[family], counts)]
            table_set.termination = termination[(family, index)]
            table_set.stop = stops[(family, index)]
            (output / f"{family}_{index:02d}.bin").write_bytes(image.pack(table_set))
            report(f"set {index:2d} mean |v| {float(design_mean):6.2f}: {family} "
                   f"at {float(design_snr):6.2f} dB thresholds {table_set.thresholds[:count]} "
                   f"metric {table_set.metric.tolist()}")
    for family in FAMILIES:
        report(f"{family}: reachable f, g and metric entries of all sets "
               f"{reach[family][0]}, {reach[family][1]}, {reach[family][2]}, all designed")
    report("stop bits by family: " + ", ".join(
        f"{family} {sum(int(stops[(family, index)].sum()) for index in range(SET_COUNT))}"
        for family in FAMILIES))
    codes = load_boundaries(termination_path)
    (output / "boundaries.txt").write_text("".join(f"{code}\n" for code in codes))
    report(f"boundaries {codes}, design boundaries {design_boundaries()}")
    report("smallest distance to a rounding edge, grid units: "
           + ", ".join(f"{name} {value:.2e}" for name, value in sorted(margins.items())))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--output", default=str(Path(__file__).resolve().parent / "images"))
    parser.add_argument("--termination", default=str(TERMINATION_FILE),
                        help="calibrated C1 to C3 per family, set and code class, "
                        "and stop bits per family, set and level")
    args = parser.parse_args(argv)
    generate(args.output, termination_path=args.termination)
    return 0


if __name__ == "__main__":
    sys.exit(main())
