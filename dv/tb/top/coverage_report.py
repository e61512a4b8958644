#!/usr/bin/env python3
"""Line and branch coverage per RTL unit."""

import argparse
import collections
import os
import sys

# Try the longest unit names first so that cb_pe never takes a cb_path file
UNITS = sorted(
    ["cb_top", "cb_csr", "cb_llr_in", "cb_sched", "cb_tbl", "cb_out", "cb_rrec", "cb_quant",
     "cb_core", "cb_plan", "cb_pe", "cb_path", "cb_dec"],
    key=len, reverse=True)


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    for unit in UNITS:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return "common"


def read_info(path):
    lines = {}
    source = None
    with open(path) as info:
        for row in info:
            row = row.strip()
            if row.startswith("SF:"):
                source = row[3:]
            elif row.startswith("DA:") and source:
                number, count = row[3:].split(",")[:2]
                key = (source, int(number))
                lines[key] = max(lines.get(key, 0), int(count))
    return lines


def read_branches(path):
    """Branch points of a coverage data file, each counted once over every instance."""
    branches = {}
    with open(path, encoding="latin-1") as data:
        for row in data:
            if not row.startswith("C '"):
                continue
            key, count = row[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)

            # Count case items and else-if arms too, which Verilator files as line points
            if fields.get("t") != "branch" and fields.get("o") not in ("case", "elsif"):
                continue
            point = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[point] = max(branches.get(point, 0), int(count))
    return branches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info", help="merged lcov file, for lines")
    parser.add_argument("data", help="merged coverage data, for branch points")
    args = parser.parse_args()

    lines = read_info(args.info)
    branches = read_branches(args.data)

    # Count RTL points only, without the testbench and the RAM macro models
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        if "/rtl/" not in source or "/macro_models/" in source:
            continue
        entry = totals[unit_of(source)]
        entry[0] += 1
        entry[1] += count > 0
    for (source, *_), count in branches.items():
        if "/rtl/" not in source or "/macro_models/" in source:
            continue
        entry = totals[unit_of(source)]
        entry[2] += 1
        entry[3] += count > 0
    if not totals:
        sys.exit("coverage: no RTL points in " + args.info)

    def percent(hit, total):
        return f"{100.0 * hit / total:5.1f}%" if total else "    -"

    print(f"{'unit':<10} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}")
    summary = [0, 0, 0, 0]
    for unit in sorted(totals):
        line_total, line_hit, branch_total, branch_hit = totals[unit]
        summary = [a + b for a, b in zip(summary, totals[unit])]
        print(f"{unit:<10} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>7} "
              f"{branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):>8}")
    print(f"{'all':<10} {summary[1]:>6}/{summary[0]:<6} {percent(summary[1], summary[0]):>7} "
          f"{summary[3]:>6}/{summary[2]:<6} {percent(summary[3], summary[2]):>8}")


if __name__ == "__main__":
    main()
