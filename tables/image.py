"""Table image reader and writer"""

import zlib
from dataclasses import dataclass, field

import numpy as np

IMAGE_BYTES = 1024
BEAT_BITS = 128
DEPTHS = 9
MAGNITUDES = 8
CODE_CLASSES = 9
CHECKPOINTS = 3
CRC_BYTE = 1008
DISABLED_TERMINATION = 0xFFFF
SHORTENED_VALUE = 511
SHORTENED_MAGNITUDE = 7

# Bit offsets of the fields
MODE_BIT = 0
THRESHOLD_BIT = 16
THRESHOLD_WIDTH = 10
DEPTH_BIT = 2 * BEAT_BITS
DEPTH_BITS = 6 * BEAT_BITS
F_WIDTH = 3
G_BIT = 192
G_WIDTH = 4
TAIL_BIT = 56 * BEAT_BITS
METRIC_BITS = 48
METRIC_WIDTH = 6
TERMINATION_BIT = 432
TERMINATION_BITS = 48
TERMINATION_WIDTH = 16

# Stop bits in beat 1, one 20-bit field a level index
STOP_BIT = BEAT_BITS
STOP_LEVEL_BITS = 20
STOP_LEVELS = 6
STOP_BUCKETS = 17
STOP_LEVEL_PBCH = 5
STOP_MIN_K = 36
STOP_MAX_K = 164
STOP_BUCKET_K = 8
AGGREGATION_LEVELS = (1, 2, 4, 8, 16)


@dataclass
class TableSet:
    """One set. Arrays are indexed by depth - 1, and g holds 4-bit indices (bit 3 sign).

    pack() broadcasts a metric of 8 entries to every depth and a termination row of three
    thresholds to every code class. stop[l, b] is the stop bit of level index l and K bucket b.
    """

    three_bit: bool = False
    thresholds: list = field(default_factory=lambda: [0] * 7)
    metric: np.ndarray = field(
        default_factory=lambda: np.zeros((DEPTHS, MAGNITUDES), dtype=np.int64))
    termination: np.ndarray = field(
        default_factory=lambda: np.full((CODE_CLASSES, CHECKPOINTS), DISABLED_TERMINATION,
                                        dtype=np.int64))
    f: np.ndarray = field(default_factory=lambda: np.zeros((DEPTHS, 8, 8), dtype=np.int64))
    g: np.ndarray = field(default_factory=lambda: np.zeros((DEPTHS, 2, 8, 8), dtype=np.int64))
    stop: np.ndarray = field(
        default_factory=lambda: np.zeros((STOP_LEVELS, STOP_BUCKETS), dtype=np.int64))

    def g_sign(self, depth, agree, a, b):
        return int(self.g[depth - 1, agree, a, b]) >> 3

    def g_magnitude(self, depth, agree, a, b):
        return int(self.g[depth - 1, agree, a, b]) & 7


def _put(word, value, position, width):
    value = int(value)
    if not 0 <= value < (1 << width):
        raise ValueError(f"value {value} does not fit {width} bits")
    return word | (value << position)


def _get(word, position, width):
    return (word >> position) & ((1 << width) - 1)


def f_position(depth, a, b):
    return DEPTH_BIT + DEPTH_BITS * (depth - 1) + F_WIDTH * (8 * a + b)


def g_position(depth, agree, a, b):
    return DEPTH_BIT + DEPTH_BITS * (depth - 1) + G_BIT + G_WIDTH * (64 * agree + 8 * a + b)


def metric_position(depth, magnitude):
    return TAIL_BIT + METRIC_BITS * (depth - 1) + METRIC_WIDTH * magnitude


def termination_position(code_class, checkpoint):
    return (TAIL_BIT + TERMINATION_BIT + TERMINATION_BITS * code_class
            + TERMINATION_WIDTH * (checkpoint - 1))


def stop_position(level_index, bucket):
    if not (0 <= level_index < STOP_LEVELS and 0 <= bucket < STOP_BUCKETS):
        raise ValueError(f"no stop bit for level index {level_index}, bucket {bucket}")
    return STOP_BIT + STOP_LEVEL_BITS * level_index + bucket


def stop_level(level, pbch=False):
    """Level index of a pair: 0 to 4 for DCI at AL 1 to 16, 5 for PBCH"""
    if pbch:
        return STOP_LEVEL_PBCH
    return AGGREGATION_LEVELS.index(level)


def stop_bucket(k):
    """K bucket of a pair, 0 for K = 36 to 43 up to 16 for K = 164"""
    if not STOP_MIN_K <= k <= STOP_MAX_K:
        raise ValueError(f"K = {k} has no bucket")
    return (k - STOP_MIN_K) // STOP_BUCKET_K


def stop_masks(table_set):
    """17-bit bucket mask of every level index"""
    return [sum(int(bit) << b for b, bit in enumerate(row)) for row in table_set.stop]


def code_class(n, k):
    """Code class of a pair from log2 N and K"""
    return 3 * (n - 7) + (0 if k <= 56 else 1 if k <= 100 else 2)


def pack(table_set):
    """1,024-byte image with its CRC-32"""
    metric = np.broadcast_to(np.asarray(table_set.metric, dtype=np.int64), (DEPTHS, MAGNITUDES))
    termination = np.broadcast_to(np.asarray(table_set.termination, dtype=np.int64),
                                  (CODE_CLASSES, CHECKPOINTS))
    word = _put(0, int(table_set.three_bit), MODE_BIT, 1)
    for t, threshold in enumerate(table_set.thresholds):
        word = _put(word, threshold, THRESHOLD_BIT + THRESHOLD_WIDTH * t, THRESHOLD_WIDTH)

    # Stop bits
    stop = np.asarray(table_set.stop, dtype=np.int64)
    if stop.shape != (STOP_LEVELS, STOP_BUCKETS):
        raise ValueError(f"stop bits have shape {stop.shape}")
    for level_index in range(STOP_LEVELS):
        for bucket in range(STOP_BUCKETS):
            word = _put(word, stop[level_index, bucket], stop_position(level_index, bucket), 1)

    # Depth blocks
    for depth in range(1, DEPTHS + 1):
        for a in range(8):
            for b in range(8):
                word = _put(word, table_set.f[depth - 1, a, b], f_position(depth, a, b), F_WIDTH)
                for agree in range(2):
                    word = _put(word, table_set.g[depth - 1, agree, a, b],
                                g_position(depth, agree, a, b), G_WIDTH)

    # Tail block
    for depth in range(1, DEPTHS + 1):
        for m in range(MAGNITUDES):
            word = _put(word, metric[depth - 1, m], metric_position(depth, m), METRIC_WIDTH)
    for c in range(CODE_CLASSES):
        for k in range(1, CHECKPOINTS + 1):
            word = _put(word, termination[c, k - 1], termination_position(c, k),
                        TERMINATION_WIDTH)

    data = bytearray(word.to_bytes(IMAGE_BYTES, "little"))
    data[CRC_BYTE : CRC_BYTE + 4] = zlib.crc32(bytes(data[:CRC_BYTE])).to_bytes(4, "little")
    return bytes(data)


def crc_ok(data):
    if len(data) != IMAGE_BYTES:
        return False
    stored = int.from_bytes(data[CRC_BYTE : CRC_BYTE + 4], "little")
    return stored == zlib.crc32(bytes(data[:CRC_BYTE]))


def parse(data, check_crc=True):
    """Fields of an image, raising ValueError on a wrong size or CRC"""
    if len(data) != IMAGE_BYTES:
        raise ValueError(f"image has {len(data)} bytes, expected {IMAGE_BYTES}")
    if check_crc and not crc_ok(data):
        raise ValueError("image CRC-32 mismatch")
    word = int.from_bytes(data, "little")

    table_set = TableSet(
        three_bit=bool(_get(word, MODE_BIT, 1)),
        thresholds=[_get(word, THRESHOLD_BIT + THRESHOLD_WIDTH * t, THRESHOLD_WIDTH)
                    for t in range(7)],
    )
    for level_index in range(STOP_LEVELS):
        for bucket in range(STOP_BUCKETS):
            table_set.stop[level_index, bucket] = _get(word, stop_position(level_index, bucket), 1)
    for depth in range(1, DEPTHS + 1):
        for a in range(8):
            for b in range(8):
                table_set.f[depth - 1, a, b] = _get(word, f_position(depth, a, b), F_WIDTH)
                for agree in range(2):
                    table_set.g[depth - 1, agree, a, b] = _get(
                        word, g_position(depth, agree, a, b), G_WIDTH)
        for m in range(MAGNITUDES):
            table_set.metric[depth - 1, m] = _get(word, metric_position(depth, m), METRIC_WIDTH)
    for c in range(CODE_CLASSES):
        for k in range(1, CHECKPOINTS + 1):
            table_set.termination[c, k - 1] = _get(word, termination_position(c, k),
                                                   TERMINATION_WIDTH)
    return table_set


def load(path, check_crc=True):
    with open(path, "rb") as handle:
        return parse(handle.read(), check_crc)


# Index arithmetic shared by the tests and models

def quantize(table_set, value):
    """4-bit index (sign in bit 3) of one recovered 10-bit value"""
    if value == SHORTENED_VALUE:
        return SHORTENED_MAGNITUDE
    count = 3 if table_set.three_bit else 7
    magnitude = sum(1 for t in range(count) if abs(value) >= table_set.thresholds[t])
    return (8 if value < 0 else 0) | magnitude


def f_index(table_set, depth, a, b):
    return ((a ^ b) & 8) | int(table_set.f[depth - 1, a & 7, b & 7])


def g_index(table_set, depth, a, b, u):
    agree = int(((a >> 3) ^ u) == (b >> 3))
    entry = int(table_set.g[depth - 1, agree, a & 7, b & 7])
    sign = (b >> 3) ^ (entry >> 3)
    return (sign << 3) | (entry & 7)


def penalty(table_set, depth, index, decision):
    if decision == (index >> 3):
        return 0
    return int(table_set.metric[depth - 1][index & 7])
