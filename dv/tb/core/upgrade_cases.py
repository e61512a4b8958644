#!/usr/bin/env python3
"""Move the beat-1 metric table and thresholds of saved core cases into the tail block"""

import argparse
import sys
import zlib
from pathlib import Path

IMAGE_BYTES = 1024
BEAT_BITS = 128
DEPTHS = 9
CLASSES = 9
CHECKPOINTS = 3
CRC_BYTE = 1008
TAIL_BIT = 56 * BEAT_BITS
THRESHOLD_BIT = 432


def field(word, position, width):
    return (word >> position) & ((1 << width) - 1)


def upgrade(data):
    """Old image in, new image out. Beat 1 held M[m] at 6m and C_k at 48 + 16(k - 1)."""
    word = int.from_bytes(data, "little")
    beat1 = field(word, BEAT_BITS, BEAT_BITS)
    tail = field(word, TAIL_BIT, 7 * BEAT_BITS)
    if tail != 0:
        raise ValueError("the tail block is already in use")
    metric = [field(beat1, 6 * m, 6) for m in range(8)]
    thresholds = [field(beat1, 48 + 16 * k, 16) for k in range(CHECKPOINTS)]

    # Same metric table at every depth and the same thresholds for every class
    word &= ~(((1 << BEAT_BITS) - 1) << BEAT_BITS)
    for d in range(DEPTHS):
        for m, value in enumerate(metric):
            word |= value << (TAIL_BIT + 48 * d + 6 * m)
    for c in range(CLASSES):
        for k, value in enumerate(thresholds):
            word |= value << (TAIL_BIT + THRESHOLD_BIT + 48 * c + 16 * k)

    out = bytearray(word.to_bytes(IMAGE_BYTES, "little"))
    out[CRC_BYTE:CRC_BYTE + 4] = zlib.crc32(bytes(out[:CRC_BYTE])).to_bytes(4, "little")
    return bytes(out)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+", type=Path, help="case files, rewritten in place")
    args = parser.parse_args(argv)
    for path in args.cases:
        lines = path.read_text(encoding="ascii").splitlines()
        banks = 0
        for index, line in enumerate(lines):
            words = line.split()
            if words and words[0] == "bank":
                data = bytes.fromhex(words[2])
                if len(data) != IMAGE_BYTES:
                    raise SystemExit(f"upgrade_cases: {path}:{index + 1} holds {len(data)} bytes")
                words[2] = upgrade(data).hex()
                lines[index] = " ".join(words)
                banks += 1
        path.write_text("\n".join(lines) + "\n", encoding="ascii")
        print(f"upgrade_cases: {path}: {banks} images moved to the tail block", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
