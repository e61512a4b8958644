#!/usr/bin/env python3
# Register header against the table image reader

import argparse
import subprocess
import sys
import zlib
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "tables"))

import image  # noqa: E402


def run(binary, *arguments):
    result = subprocess.run([binary, *arguments], capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"cb_regs_images: FAIL, {binary} {' '.join(arguments)} exited "
                         f"with {result.returncode}: {result.stdout.strip()}")
    return result.stdout.splitlines()


def expected_fields(data):
    """The same field lines, from the image reader of the table generator"""
    table_set = image.parse(data)
    lines = [f"mode {int(table_set.three_bit)}"]
    lines += [f"threshold {t + 1} {value}" for t, value in enumerate(table_set.thresholds)]
    lines += [f"stop {level} {bucket} {table_set.stop[level, bucket]}"
              for level in range(image.STOP_LEVELS) for bucket in range(image.STOP_BUCKETS)]
    for depth in range(1, image.DEPTHS + 1):
        for a in range(8):
            for b in range(8):
                lines.append(f"f {depth} {a} {b} {table_set.f[depth - 1, a, b]}")
                for agree in range(2):
                    lines.append(f"g {depth} {agree} {a} {b} "
                                 f"{table_set.g[depth - 1, agree, a, b]}")
        for m in range(image.MAGNITUDES):
            lines.append(f"metric {depth} {m} {table_set.metric[depth - 1, m]}")
    for c in range(image.CODE_CLASSES):
        for k in range(1, image.CHECKPOINTS + 1):
            lines.append(f"termination {c} {k} {table_set.termination[c, k - 1]}")
    lines.append(f"crc {zlib.crc32(data[:image.CRC_BYTE])}")
    return lines


def main():
    parser = argparse.ArgumentParser(description="Compare the register header with the image reader.")
    parser.add_argument("binary")
    parser.add_argument("images", type=Path)
    args = parser.parse_args()

    errors = 0

    # Compare the code class over every K of every N, and the stop bit indices
    print("cb_regs_images: code classes, levels and K buckets", flush=True)
    counts = {"class": 0, "bucket": 0, "level": 0}
    for line in run(args.binary, "--classes"):
        kind, *fields = line.split()
        if kind == "class":
            n, k, value = (int(text) for text in fields)
            want = image.code_class(n, k)
        elif kind == "bucket":
            k, value = (int(text) for text in fields)
            want = image.stop_bucket(k)
        elif kind == "level":
            level, pbch, value = (int(text) for text in fields)
            want = image.stop_level(level, bool(pbch))
        else:
            print(f"cb_regs_images: error: unparsed line {line}")
            errors += 1
            continue
        counts[kind] += 1
        if value != want:
            print(f"cb_regs_images: error: {line}, expected {want}")
            errors += 1
    if counts != {"class": 3 * 164, "bucket": 129, "level": 6}:
        print(f"cb_regs_images: error: index lines {counts}")
        errors += 1

    # The header's boundaries against the generated ones
    print("cb_regs_images: boundaries", flush=True)
    boundary_file = args.images / "boundaries.txt"
    if not boundary_file.exists():
        raise SystemExit(f"cb_regs_images: FAIL, no {boundary_file}")
    want = [f"boundary {b + 1} {int(text)}"
            for b, text in enumerate(boundary_file.read_text().split())]
    got = run(args.binary, "--boundaries")
    if got != want:
        print(f"cb_regs_images: error: header boundaries {got}, generated {want}")
        errors += 1

    # Compare every field of every committed image
    paths = sorted(args.images.glob("*.bin"))
    if not paths:
        raise SystemExit(f"cb_regs_images: FAIL, no images in {args.images}")
    print(f"cb_regs_images: {len(paths)} images", flush=True)
    for path in paths:
        got = run(args.binary, "--dump", str(path))
        want = expected_fields(path.read_bytes())
        if len(got) != len(want):
            print(f"cb_regs_images: error: {path.name} gives {len(got)} fields, "
                  f"expected {len(want)}")
            errors += 1
            continue
        for got_line, want_line in zip(got, want):
            if got_line != want_line:
                print(f"cb_regs_images: error: {path.name}: {got_line}, expected {want_line}")
                errors += 1
                break

    if errors:
        print(f"cb_regs_images: FAIL, {errors} errors")
        return 1
    print(f"cb_regs_images: PASS, {len(paths)} images of {len(want)} fields")
    return 0


if __name__ == "__main__":
    sys.exit(main())
