#!/usr/bin/env python3
"""Encoded frames at the code-class and payload-size corners for the top-level code tests"""

import argparse
import sys
from pathlib import Path

import numpy as np

REPO_ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(Path(__file__).resolve().parent))

import make_frames  # noqa: E402

# DCI payload sizes per level: K = 56/57 and 100/101 (A = 32/33 and 76/77), the A' = 12 edge,
# the smallest A, and the largest A the level allows (84 at level 1, where K = E)
CORNER_SIZES = {
    1: [1, 11, 12, 13, 32, 33, 76, 77, 84],
    2: [1, 12, 32, 33, 76, 77, 140],
    4: [1, 12, 32, 33, 76, 77, 140],
    8: [1, 32, 33, 76, 77, 140],
    16: [1, 140],
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2027)
    parser.add_argument("--output",
                        default=str(REPO_ROOT / "dv/tests/cases/top/code_frames.txt"))
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    lines = []
    rnti_index = 0

    # Write one clean DCI frame per size and level, RNTIs in turn
    for level, sizes in CORNER_SIZES.items():
        for size in sizes:
            rnti = make_frames.RNTIS[rnti_index % 8]
            lines.append(make_frames.frame_line("dci", size, level, rnti, 0, rng))
            rnti_index += 1

    # Add a clean and a noisy PBCH frame
    for snr_class in (0, 1):
        lines.append(make_frames.frame_line("pbch", 32, 8, 0, snr_class, rng))

    Path(args.output).write_text("\n".join(lines) + "\n", encoding="ascii")
    print(f"frames: wrote {len(lines)} frames to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
