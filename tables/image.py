"""Table image reader and writer"""

import zlib
from dataclasses import dataclass, field

import numpy as np

IMAGE_BYTES = 1024
BEAT_BITS = 128
STAGES = 9
MAGNITUDES = 8
CRC_BYTE = 1008
DISABLED_TERMINATION = 0xFFFF

# Bit offsets of the fields
MODE_BIT = 0
THRESHOLD_BIT = 16
THRESHOLD_WIDTH = 10
METRIC_BIT = BEAT_BITS
METRIC_WIDTH = 6
TERMINATION_BIT = BEAT_BITS + 48
TERMINATION_WIDTH = 16
STAGE_BIT = 2 * BEAT_BITS
STAGE_BITS = 6 * BEAT_BITS
F_WIDTH = 3
G_BIT = 192
G_WIDTH = 4


@dataclass
class TableSet:
    """One set. g holds 4-bit indices (bit 3 sign, bits 2:0 magnitude)."""

    three_bit: bool = False
    thresholds: list = field(default_factory=lambda: [0] * 7)
    metric: list = field(default_factory=lambda: [0] * MAGNITUDES)
    termination: list = field(default_factory=lambda: [DISABLED_TERMINATION] * 3)
    f: np.ndarray = field(default_factory=lambda: np.zeros((STAGES, 8, 8), dtype=np.int64))
    g: np.ndarray = field(default_factory=lambda: np.zeros((STAGES, 2, 8, 8), dtype=np.int64))

    def g_sign(self, stage, agree, a, b):
        return int(self.g[stage - 1, agree, a, b]) >> 3

    def g_magnitude(self, stage, agree, a, b):
        return int(self.g[stage - 1, agree, a, b]) & 7


def _put(word, value, position, width):
    value = int(value)
    if not 0 <= value < (1 << width):
        raise ValueError(f"value {value} does not fit {width} bits")
    return word | (value << position)


def _get(word, position, width):
    return (word >> position) & ((1 << width) - 1)


def f_position(stage, a, b):
    return STAGE_BIT + STAGE_BITS * (stage - 1) + F_WIDTH * (8 * a + b)


def g_position(stage, agree, a, b):
    return STAGE_BIT + STAGE_BITS * (stage - 1) + G_BIT + G_WIDTH * (64 * agree + 8 * a + b)


def pack(table_set):
    """1,024-byte image with its CRC-32"""
    word = _put(0, int(table_set.three_bit), MODE_BIT, 1)
    for t, threshold in enumerate(table_set.thresholds):
        word = _put(word, threshold, THRESHOLD_BIT + THRESHOLD_WIDTH * t, THRESHOLD_WIDTH)
    for m, penalty in enumerate(table_set.metric):
        word = _put(word, penalty, METRIC_BIT + METRIC_WIDTH * m, METRIC_WIDTH)
    for c, threshold in enumerate(table_set.termination):
        word = _put(word, threshold, TERMINATION_BIT + TERMINATION_WIDTH * c, TERMINATION_WIDTH)

    # Stage blocks
    for stage in range(1, STAGES + 1):
        for a in range(8):
            for b in range(8):
                word = _put(word, table_set.f[stage - 1, a, b], f_position(stage, a, b), F_WIDTH)
                for agree in range(2):
                    word = _put(word, table_set.g[stage - 1, agree, a, b],
                                g_position(stage, agree, a, b), G_WIDTH)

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
        metric=[_get(word, METRIC_BIT + METRIC_WIDTH * m, METRIC_WIDTH) for m in range(8)],
        termination=[_get(word, TERMINATION_BIT + TERMINATION_WIDTH * c, TERMINATION_WIDTH)
                     for c in range(3)],
    )
    for stage in range(1, STAGES + 1):
        for a in range(8):
            for b in range(8):
                table_set.f[stage - 1, a, b] = _get(word, f_position(stage, a, b), F_WIDTH)
                for agree in range(2):
                    table_set.g[stage - 1, agree, a, b] = _get(
                        word, g_position(stage, agree, a, b), G_WIDTH)
    return table_set


def load(path, check_crc=True):
    with open(path, "rb") as handle:
        return parse(handle.read(), check_crc)


# Index arithmetic shared by the tests and models

def clamp(table_set, magnitude):
    return min(magnitude, 3) if table_set.three_bit else magnitude


def quantize(table_set, value):
    """4-bit index (sign in bit 3) of one recovered 10-bit value"""
    count = 3 if table_set.three_bit else 7
    magnitude = sum(1 for t in range(count) if abs(value) >= table_set.thresholds[t])
    return (8 if value < 0 else 0) | magnitude


def f_index(table_set, stage, a, b):
    sign = (a ^ b) & 8
    magnitude = clamp(table_set, int(table_set.f[stage - 1, clamp(table_set, a & 7),
                                                  clamp(table_set, b & 7)]))
    return sign | magnitude


def g_index(table_set, stage, a, b, u):
    agree = int(((a >> 3) ^ u) == (b >> 3))
    entry = int(table_set.g[stage - 1, agree, clamp(table_set, a & 7), clamp(table_set, b & 7)])
    sign = (b >> 3) ^ (entry >> 3)
    return (sign << 3) | clamp(table_set, entry & 7)


def penalty(table_set, index, decision):
    return table_set.metric[clamp(table_set, index & 7)] if decision != (index >> 3) else 0
