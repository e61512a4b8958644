#!/usr/bin/env python3
"""Sweep encoder against the frame generator"""

import argparse
import subprocess
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "gen"))

import cb_frames  # noqa: E402

CONFIGS = ((12, 1), (12, 2), (140, 2), (12, 4), (40, 4), (140, 4), (12, 8), (140, 8), (70, 16))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sweep", required=True, help="cb_sweep binary")
    parser.add_argument("--frames", type=int, default=4)
    args = parser.parse_args(argv)

    failures = 0
    checked = 0
    runs = [(str(a), str(level), []) for a, level in CONFIGS] + [("32", "8", ["--pbch"])]
    for a, level, extra in runs:
        command = [args.sweep, "frames", "--a", a, "--al", level, "--frames", str(args.frames)]
        lines = subprocess.run(command + extra, check=True, capture_output=True,
                               text=True).stdout.split()
        for start in range(0, len(lines), 7):
            pbch, _, _, rnti, _, payload_text, bits_text = lines[start : start + 7]
            payload = np.array([int(bit) for bit in payload_text], dtype=np.int64)
            size = int(a) if pbch == "0" else 32
            expected = cb_frames.encode(payload[:size], None if pbch == "1" else int(rnti),
                                        int(level))
            bits = np.array([int(bit) for bit in bits_text], dtype=np.int64)
            checked += 1
            if not np.array_equal(bits, expected):
                failures += 1
                print(f"FAIL A={a} AL={level} RNTI={rnti}: encoder differs from the generator")
        print(f"checked A={a} AL={level}{' PBCH' if extra else ''}", flush=True)

    print(f"frames: {checked - failures} of {checked} frames equal the generator's")
    return 1 if failures or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
