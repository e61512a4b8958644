#!/usr/bin/env python3
"""Layout sign-off check on hand-made report sets"""

import argparse
import json
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
CHECKER = REPO / "syn" / "pnr_check.py"
CASES = REPO / "dv" / "tests" / "cases" / "pnr_check"

# Place of each case file in a layout folder
PLACES = {
    "signoff.rpt": "reports/asap7/{nickname}/base/6_signoff.rpt",
    "route.json": "logs/asap7/{nickname}/base/5_2_route.json",
    "report.json": "logs/asap7/{nickname}/base/6_report.json",
    "netlist.v": "results/asap7/{nickname}/base/1_2_yosys.v",
    "equivalence.txt": "equivalence.txt",
}

# Every case is the good set with the files of its folder in place of the good ones, less
# the files that its "missing" file lists. Each row gives the verdict of the unit check, the
# verdict of a summary of that unit alone, and a text that a FAIL line of the unit check
# must hold.
UNIT_CASES = [
    ("good", "pass", "pass", None),
    ("setup_wc_negative", "fail", "fail", "setup at WC: negative slack -12.5000 ps"),
    ("setup_bc_negative", "fail", "fail", "setup at BC: negative slack -3.1000 ps"),
    ("hold_wc_negative", "fail", "fail", "hold at WC: negative slack -0.8000 ps"),
    ("hold_bc_negative", "fail", "fail", "hold at BC: negative slack -2.0000 ps"),
    ("hold_bc_minus_zero", "fail", "fail", "hold at BC: negative slack -0.0000 ps"),
    ("recovery_wc_negative", "fail", "fail", "recovery at WC: negative slack -40.0000 ps"),
    ("recovery_bc_negative", "fail", "fail", "recovery at BC: negative slack -7.2500 ps"),
    ("removal_wc_negative", "fail", "fail", "removal at WC: negative slack -1.1000 ps"),
    ("removal_bc_negative", "fail", "fail", "removal at BC: negative slack -0.0100 ps"),
    ("reset_wc_missing", "fail", "fail", "no recovery slack at WC"),
    ("reset_bc_missing", "fail", "fail", "no removal slack at BC"),
    ("reset_nan", "fail", "fail", "recovery at WC: no timed path (slack nan)"),
    ("reset_not_number", "fail", "fail", "removal at WC: unparsed slack 'n/a'"),
    ("reset_field_missing", "fail", "fail", "unparsed line in 6_signoff.rpt"),
    ("reset_none", "fail", "fail", "no timed removal path at BC"),
    ("reset_no_pins", "fail", "fail", "no asynchronous reset pin timed at BC"),
    ("corner_bc_missing", "fail", "fail", "no setup slack at BC"),
    ("setup_above_recovery_wc", "fail", "fail", "setup slack at WC (1300.00 ps) leaves out"),
    ("hold_above_removal_bc", "fail", "fail", "hold slack at BC (130.00 ps) leaves out"),
    ("signoff_missing", "fail", "fail", "missing"),
    ("signoff_empty", "fail", "fail", "no net count in 6_signoff.rpt"),
    ("nets_missing", "fail", "fail", "no net count in 6_signoff.rpt"),
    ("nets_unrouted", "fail", "fail", "2 nets unrouted"),
    ("nets_unrouted_named", "fail", "fail", "net u_core/n_41 unrouted"),
    ("nets_none_routed", "fail", "fail", "no routed net"),
    ("route_missing", "fail", "fail", "5_2_route.json"),
    ("drc_missing", "fail", "fail", "no DRC count in 5_2_route.json"),
    ("drc_violations", "fail", "fail", "3 DRC violations after detailed routing"),
    ("die_area_missing", "fail", "fail", "no die area in 6_report.json"),
    ("netlist_missing", "fail", "fail", "1_2_yosys.v"),
    ("gate_missing", "fail", "fail", "0 clock gates routed, 1 in the synthesized netlist"),
    ("gate_negative", "fail", "fail", "hold at clock gate u_gate/u_icg: negative slack"),
    ("gate_no_registers", "fail", "fail", "no register behind clock gate u_gate/u_icg"),
    ("equivalence_fail", "pass", "fail", None),
    ("equivalence_timeout", "pass", "fail", None),
    ("equivalence_undecided", "pass", "fail", None),
    ("equivalence_missing", "pass", "fail", None),
    ("equivalence_empty", "pass", "fail", None),
    ("equivalence_extra_line", "pass", "fail", None),
]

# Summaries over more than one unit: entries and the case behind each, and the verdict
SUMMARY_CASES = [
    ("two_passed", [("cb_core_slice", "good"), ("cb_csr", "good")], "pass"),
    ("one_layout_failed", [("cb_core_slice", "good"), ("cb_csr", "setup_wc_negative")], "fail"),
    ("one_equivalence_failed", [("cb_core_slice", "equivalence_fail"), ("cb_csr", "good")], "fail"),
    ("large_build_failed", [("cb_csr", "good"), ("cb_csr:large", "removal_bc_negative")], "fail"),
    ("no_units", [], "fail"),
]

results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
        print(f"PASS {name}")
    else:
        results["failed"] += 1
        print(f"FAIL {name} {detail}")


def build_set(case, folder, nickname):
    """Lay out a case's files as the flow leaves them in a unit's layout folder."""
    source = CASES / case
    marker = source / "missing"
    missing = marker.read_text().split() if marker.is_file() else []
    for name, place in PLACES.items():
        if name in missing:
            continue
        chosen = source / name if (source / name).is_file() else CASES / "good" / name
        target = folder / place.format(nickname=nickname)
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copyfile(chosen, target)


def run_checker(arguments):
    """Run the checker and give its verdict, or "crash" on anything but a clean exit."""
    try:
        run = subprocess.run([sys.executable, str(CHECKER), *arguments],
                             capture_output=True, text=True, timeout=60)
    except subprocess.TimeoutExpired:
        return "crash", "", "no answer in 60 s"
    if run.returncode not in (0, 1) or "Traceback" in run.stderr:
        return "crash", run.stdout, run.stderr.strip().splitlines()[-1:]
    return ("pass" if run.returncode == 0 else "fail"), run.stdout, run.stderr


def check_unit_case(root, case, unit_verdict, summary_verdict, reason):
    # Check the unit's reports
    work = root / case / "cb_core_slice"
    build_set(case, work, "cb_core_slice_default")
    verdict, output, errors = run_checker(["--work", str(work), "--nickname",
                                           "cb_core_slice_default"])
    check(f"{case} unit check {unit_verdict}", verdict == unit_verdict,
          f"(got {verdict} {errors})")
    if reason is not None:
        failures = [line for line in output.splitlines() if line.startswith("pnr_check: FAIL")]
        check(f"{case} fails for its reason", any(reason in line for line in failures),
              f"(no FAIL line with {reason!r}, got {failures})")

    # Check the verdict kept for the summary
    layout = work / "layout.json"
    kept = json.loads(layout.read_text()).get("layout") if layout.is_file() else None
    check(f"{case} layout.json says {unit_verdict}", kept == unit_verdict, f"(got {kept})")

    # Summarize the unit alone
    verdict, output, errors = run_checker(["--summary", str(root / case), "cb_core_slice"])
    check(f"{case} summary {summary_verdict}", verdict == summary_verdict,
          f"(got {verdict} {errors})")


def check_summary_case(root, case, entries, expected):
    # Lay out and check every unit of the summary
    folder = root / f"summary_{case}"
    for entry, source in entries:
        unit, _, build = entry.partition(":")
        build = build or "default"
        work = folder / (unit if build == "default" else f"{unit}_{build}")
        build_set(source, work, f"{unit}_{build}")
        run_checker(["--work", str(work), "--nickname", f"{unit}_{build}"])

    # Summarize them together
    folder.mkdir(parents=True, exist_ok=True)
    verdict, output, errors = run_checker(["--summary", str(folder),
                                           *[entry for entry, _ in entries]])
    check(f"summary {case} {expected}", verdict == expected, f"(got {verdict} {errors})")
    rows = output.splitlines()[1:]
    check(f"summary {case} has a row for each unit", len(rows) == len(entries),
          f"(got {len(rows)} rows)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True, help="folder for the report sets")
    args = parser.parse_args()
    shutil.rmtree(args.out, ignore_errors=True)
    args.out.mkdir(parents=True)

    # Check that every case folder is run and every case has its folder
    folders = {path.name for path in CASES.iterdir() if path.is_dir()}
    listed = {case for case, *_ in UNIT_CASES}
    check("every case folder is listed", folders <= listed, f"(unlisted {folders - listed})")
    check("every listed case has a folder", listed <= folders, f"(absent {listed - folders})")

    print(f"test: {len(UNIT_CASES)} unit cases in {args.out}")
    for case, unit_verdict, summary_verdict, reason in UNIT_CASES:
        if case in folders:
            check_unit_case(args.out, case, unit_verdict, summary_verdict, reason)

    print(f"test: {len(SUMMARY_CASES)} summaries over several units")
    for case, entries, expected in SUMMARY_CASES:
        check_summary_case(args.out, case, entries, expected)

    print(f"test_pnr_check: {results['passed']} passed, {results['failed']} failed")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
