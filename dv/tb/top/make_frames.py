#!/usr/bin/env python3
"""Encoded test frames for the top-level testbench"""

import argparse
import sys
from pathlib import Path

import numpy as np

REPO_ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO_ROOT / "dv" / "gen"))

import cb_frames  # noqa: E402

RNTIS = [0x4601, 0xFFFF, 0x0001, 0x1234, 0xC0DE, 0x8000, 0x00FF, 0x5A5A]
SCALE = 8.0

# Es/N0 in dB of each SNR class: clean, noisy, saturated
ES_N0 = {0: 8.0, 1: -1.0, 2: 20.0}

# DCI payload sizes per level, chosen to sit on both sides of the puncture/shorten switch
DCI_SIZES = {
    1: [1, 12, 23, 24, 40, 84],
    2: [12, 40, 70, 71, 100, 140],
    4: [12, 40, 100, 140],
    8: [12, 40, 140],
    16: [40, 140],
}


def frame_line(kind, payload_size, level, rnti, snr_class, rng):
    payload = rng.integers(0, 2, payload_size)
    bits = cb_frames.encode(payload, None if kind == "pbch" else rnti, level)
    llrs = cb_frames.to_int8(cb_frames.qpsk_awgn_llrs(bits, ES_N0[snr_class], rng), SCALE)
    payload_text = "".join(str(int(bit)) for bit in payload)
    llr_text = " ".join(str(int(value)) for value in llrs)
    return f"{kind} {payload_size} {level} {rnti:04x} {snr_class} {payload_text} {llr_text}"


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--output", default=str(REPO_ROOT / "dv/tests/cases/top/frames.txt"))
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    lines = []
    rnti_index = 0

    # Write DCI frames, two clean and one noisy per size and level
    for level, sizes in DCI_SIZES.items():
        for size in sizes:
            for snr_class in (0, 0, 1):
                lines.append(frame_line("dci", size, level, RNTIS[rnti_index % 8], snr_class, rng))
                rnti_index += 1

    # Add saturated DCI frames and extra clean frames for the throughput run
    for level, size in ((4, 40), (8, 140), (16, 40)):
        lines.append(frame_line("dci", size, level, RNTIS[rnti_index % 8], 2, rng))
        rnti_index += 1
    for _ in range(4):
        lines.append(frame_line("dci", 140, 4, RNTIS[rnti_index % 8], 0, rng))
        rnti_index += 1

    # Write PBCH frames
    for snr_class in (0, 0, 0, 1, 2):
        lines.append(frame_line("pbch", 32, 8, 0, snr_class, rng))

    Path(args.output).write_text("\n".join(lines) + "\n", encoding="ascii")
    print(f"frames: wrote {len(lines)} frames to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
