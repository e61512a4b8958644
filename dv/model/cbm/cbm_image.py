"""Test images for the model"""

import zlib
from dataclasses import dataclass, field

import numpy as np

IMAGE_BYTES = 1024
BEAT_BITS = 128
DEPTHS = 9
CLASSES = 9
CHECKPOINTS = 3
DISABLED = 0xFFFF
CRC_BYTE = 1008
STOP_LEVELS = 6
STOP_BUCKETS = 17

STOP_BIT = BEAT_BITS
STOP_LEVEL_BITS = 20
DEPTH_BIT = 2 * BEAT_BITS
DEPTH_BITS = 6 * BEAT_BITS
TAIL_BIT = 56 * BEAT_BITS
METRIC_BITS = 48
THRESHOLD_BIT = 432
CLASS_BITS = 48


@dataclass
class Tables:
    """Arrays are indexed by depth - 1. g holds 4-bit indices (bit 3 sign). stop is indexed
    by level index (AL 1, 2, 4, 8, 16, PBCH) and K bucket."""

    three_bit: bool = False
    thresholds: list = field(default_factory=lambda: [1023] * 7)
    f: np.ndarray = field(default_factory=lambda: np.zeros((DEPTHS, 8, 8), dtype=np.int64))
    g: np.ndarray = field(default_factory=lambda: np.zeros((DEPTHS, 2, 8, 8), dtype=np.int64))
    metric: np.ndarray = field(default_factory=lambda: np.zeros((DEPTHS, 8), dtype=np.int64))
    termination: np.ndarray = field(
        default_factory=lambda: np.full((CLASSES, CHECKPOINTS), DISABLED, dtype=np.int64))
    stop: np.ndarray = field(
        default_factory=lambda: np.zeros((STOP_LEVELS, STOP_BUCKETS), dtype=np.int64))


def _put(word, value, position, width):
    value = int(value)
    if not 0 <= value < (1 << width):
        raise ValueError(f"{value} does not fit {width} bits")
    return word | (value << position)


def pack(tables):
    word = _put(0, int(tables.three_bit), 0, 1)
    for t, threshold in enumerate(tables.thresholds):
        word = _put(word, threshold, 16 + 10 * t, 10)

    # Stop bits
    for level in range(STOP_LEVELS):
        for bucket in range(STOP_BUCKETS):
            word = _put(word, tables.stop[level, bucket],
                        STOP_BIT + STOP_LEVEL_BITS * level + bucket, 1)

    # Depth blocks
    for d in range(DEPTHS):
        base = DEPTH_BIT + DEPTH_BITS * d
        for a in range(8):
            for b in range(8):
                word = _put(word, tables.f[d, a, b], base + 3 * (8 * a + b), 3)
                for agree in range(2):
                    word = _put(word, tables.g[d, agree, a, b],
                                base + 192 + 4 * (64 * agree + 8 * a + b), 4)

    # Tail block
    for d in range(DEPTHS):
        for m in range(8):
            word = _put(word, tables.metric[d, m], TAIL_BIT + METRIC_BITS * d + 6 * m, 6)
    for c in range(CLASSES):
        for k in range(CHECKPOINTS):
            word = _put(word, tables.termination[c, k],
                        TAIL_BIT + THRESHOLD_BIT + CLASS_BITS * c + 16 * k, 16)

    data = bytearray(word.to_bytes(IMAGE_BYTES, "little"))
    data[CRC_BYTE:CRC_BYTE + 4] = zlib.crc32(bytes(data[:CRC_BYTE])).to_bytes(4, "little")
    return bytes(data)


def min_sum(step, three_bit=False, metric_step=2):
    """Min-sum tables on a uniform quantizer, the same at every depth"""
    tables = Tables(three_bit=three_bit)
    top = 3 if three_bit else 7
    tables.thresholds = [min(1023, step * t - step // 2) if t <= top else 1023
                         for t in range(1, 8)]
    for d in range(DEPTHS):
        tables.metric[d] = [min(63, metric_step * m) for m in range(8)]
        for a in range(8):
            for b in range(8):
                tables.f[d, a, b] = min(a, b)
                tables.g[d, 1, a, b] = min(a + b, 7)
                difference = b - a
                tables.g[d, 0, a, b] = difference if difference >= 0 else 8 | -difference
    return tables


def random_tables(rng, three_bit=False):
    """Tables that differ at every depth, near min-sum so that decodes still work"""
    tables = min_sum(32, three_bit)
    for d in range(DEPTHS):
        scale = int(rng.integers(1, 8))
        tables.metric[d] = np.minimum(63, np.arange(8) * scale + rng.integers(0, 3, 8))
        for a in range(8):
            for b in range(8):
                tables.f[d, a, b] = max(0, min(7, min(a, b) - int(rng.integers(0, 2))))
                tables.g[d, 1, a, b] = max(0, min(7, a + b - int(rng.integers(0, 2))))
    return tables
