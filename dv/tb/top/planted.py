#!/usr/bin/env python3
"""Planted faults that the port checks of cb_top must catch"""

import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
TABLE = REPO / "dv/tests/cases/top/planted.tsv"
COLUMNS = ["id", "file", "old", "new", "tests", "message"]


def read_table(path):
    with open(path, newline="") as stream:
        lines = [line for line in stream if not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))
    for row in rows:
        missing = [column for column in COLUMNS if not row.get(column)]
        if missing:
            raise SystemExit(f"planted: row {row.get('id')} lacks {', '.join(missing)}")
    return rows


def plant(row, folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(REPO / "rtl", folder / "rtl")
    target = folder / row["file"]
    source = target.read_text()
    if source.count(row["old"]) != 1:
        return False
    target.write_text(source.replace(row["old"], row["new"]))
    return True


def run_tests(row, folder, build_dir, seed, timeout):
    command = ["make", "--no-print-directory", f"RTL_ROOT={folder / 'rtl'}",
               f"BUILD_DIR={build_dir}", f"SEED={seed}",
               f"PLANTED_TESTS={row['tests']}", "top-planted-run"]

    # Run a make of its own, outside the job server of the calling make
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    log_path = folder / "test.log"
    started = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=REPO, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True,
                                   env=environment)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - started, log_path.read_text(errors="replace")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--work", required=True)
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--ids", default="", help="comma-separated rows to run")
    args = parser.parse_args(argv)

    rows = read_table(args.table)
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("planted: no rows to run")
        return 1

    work = Path(args.work).resolve()
    caught = 0
    for row in rows:
        folder = work / row["id"]
        print(f"planted: {row['id']}: {row['file']}, tests {row['tests']}", flush=True)

        # Apply the fault to a copy, then look for the named check in the run's log
        if not plant(row, folder):
            print(f"planted: {row['id']} FAIL (text not found once in {row['file']})")
            continue
        code, seconds, log = run_tests(row, folder, args.build_dir, args.seed, args.timeout)
        if code is None:
            print(f"planted: {row['id']} FAIL (no end after {args.timeout} s)")
        elif row["message"] in log and code != 0:
            count = log.count(row["message"])
            print(f"planted: {row['id']} caught: '{row['message']}' {count} times, "
                  f"exit {code}, {seconds:.0f} s")
            caught += 1
        else:
            print(f"planted: {row['id']} FAIL ('{row['message']}' not reported, exit {code}, "
                  f"log {folder / 'test.log'})")

    print(f"planted: {caught} of {len(rows)} faults caught by their check")
    return 0 if caught == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
