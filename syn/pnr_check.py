#!/usr/bin/env python3
"""Layout sign-off check of one unit, and the summary of all units."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
GATE_CELL = re.compile(r"^\s*(ICG\w+)\s+(\S+)\s*\(", re.MULTILINE)


def fail(problems, text):
    print(f"pnr_check: FAIL {text}")
    problems.append(text)


def read_json(path, problems):
    if not path.is_file():
        fail(problems, f"missing {path}")
        return {}
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        fail(problems, f"cannot parse {path}: {error}")
        return {}


def read_slack(text, what, problems):
    """Slack in ps. A minus sign fails even where the figure rounds to zero, and a slack that
    is not a finite number below 1e29 means that no path was timed, which fails too."""
    try:
        value = float(text)
    except ValueError:
        fail(problems, f"{what}: unparsed slack {text!r}")
        return math.nan
    if text.startswith("-"):
        fail(problems, f"{what}: negative slack {text} ps")
    if not math.isfinite(value) or abs(value) >= 1e29:
        fail(problems, f"{what}: no timed path (slack {text})")
    return value


def read_signoff(path, problems):
    figures = {}
    if not path.is_file():
        fail(problems, f"missing {path}")
        return figures
    patterns = (
        (r"corner (\S+) setup (\S+) hold (\S+)$", "corner"),
        (r"corner (\S+) recovery (\S+) removal (\S+) pins (\d+)$", "reset"),
        (r"nets routed (\d+) unrouted (\d+)$", "nets"),
        (r"cells (\d+) macros (\d+)$", "cells"),
        (r"die (\S+) (\S+)$", "die"),
        (r"unrouted (\S+)$", "unrouted_net"),
        (r"clock gate (\S+) cell (\S+) registers (\d+) enable setup (\S+) hold (\S+)$", "gate"),
    )
    for line in path.read_text().splitlines():
        for pattern, kind in patterns:
            match = re.match(pattern, line.strip())
            if match:
                break
        else:
            fail(problems, f"unparsed line in {path.name}: {line!r}")
            continue
        if kind == "corner":
            corner, setup, hold = match.groups()
            if f"setup_{corner}" in figures:
                fail(problems, f"corner {corner} given twice in {path.name}")
            figures[f"setup_{corner}"] = read_slack(setup, f"setup at {corner}", problems)
            figures[f"hold_{corner}"] = read_slack(hold, f"hold at {corner}", problems)
        elif kind == "reset":
            corner, recovery, removal, pins = match.groups()
            if f"recovery_{corner}" in figures:
                fail(problems, f"reset checks at {corner} given twice in {path.name}")
            figures[f"reset_pins_{corner}"] = int(pins)
            for side, text in (("recovery", recovery), ("removal", removal)):
                if text == "none":
                    fail(problems, f"no timed {side} path at {corner}")
                else:
                    figures[f"{side}_{corner}"] = read_slack(text, f"{side} at {corner}", problems)
        elif kind == "nets":
            figures["nets_routed"] = int(match.group(1))
            figures["nets_unrouted"] = int(match.group(2))
        elif kind == "cells":
            figures["cells"] = int(match.group(1))
            figures["macros"] = int(match.group(2))
        elif kind == "unrouted_net":
            figures.setdefault("unrouted_names", []).append(match.group(1))
        elif kind == "die":
            figures["die_width"] = float(match.group(1))
            figures["die_height"] = float(match.group(2))
        elif kind == "gate":
            name, cell, registers, setup, hold = match.groups()
            figures.setdefault("clock_gates", []).append(
                {"name": name, "cell": cell, "registers": int(registers),
                 "setup": read_slack(setup, f"setup at clock gate {name}", problems),
                 "hold": read_slack(hold, f"hold at clock gate {name}", problems)})
    return figures


def check_clock_gates(figures, netlist, problems):
    """Every gate of the synthesized netlist is routed with registers behind it."""
    if not netlist.is_file():
        fail(problems, f"missing {netlist}")
        return
    expected = len(GATE_CELL.findall(netlist.read_text()))
    gates = figures.get("clock_gates", [])
    figures["clock_gate_count"] = len(gates)
    if len(gates) != expected:
        fail(problems, f"{len(gates)} clock gates routed, {expected} in the synthesized netlist")
    for gate in gates:
        print(f"pnr_check: clock gate {gate['name']} ({gate['cell']}) drives "
              f"{gate['registers']} registers, enable setup {gate['setup']:.2f} ps "
              f"hold {gate['hold']:.2f} ps")
        if gate["registers"] == 0:
            fail(problems, f"no register behind clock gate {gate['name']}")
        for side in ("setup", "hold"):
            if gate[side] < 0:
                fail(problems, f"{side} slack {gate[side]:.2f} ps at clock gate {gate['name']}")


def check_unit(work, nickname):
    problems = []
    reports = work / "reports" / PLATFORM / nickname / VARIANT
    logs = work / "logs" / PLATFORM / nickname / VARIANT

    # Read the sign-off figures and the route metrics
    print(f"pnr_check: reading the reports of {nickname} in {work}")
    figures = read_signoff(reports / "6_signoff.rpt", problems)
    route = read_json(logs / "5_2_route.json", problems)
    final = read_json(logs / "6_report.json", problems)

    # Check every net routed
    unrouted = figures.pop("unrouted_names", [])
    if "nets_unrouted" not in figures:
        fail(problems, "no net count in 6_signoff.rpt")
    elif figures["nets_unrouted"] != 0:
        fail(problems, f"{figures['nets_unrouted']} nets unrouted")
    elif unrouted:
        fail(problems, f"net {unrouted[0]} unrouted, though the count gives none")
    elif figures["nets_routed"] == 0:
        fail(problems, "no routed net in 6_signoff.rpt")

    # Check the router's DRC count
    drc = route.get("detailedroute__route__drc_errors")
    if drc is None:
        fail(problems, "no DRC count in 5_2_route.json")
    else:
        figures["drc"] = int(drc)
        if drc != 0:
            fail(problems, f"{drc} DRC violations after detailed routing")

    # Check setup and hold at both corners
    for corner in CORNERS:
        for side in ("setup", "hold"):
            key = f"{side}_{corner}"
            if key not in figures:
                fail(problems, f"no {side} slack at {corner}")
            elif figures[key] < 0:
                fail(problems, f"{side} slack {figures[key]:.2f} ps at {corner}")

    # Check the reset release timed at both corners, within the worst setup and hold slack
    for corner in CORNERS:
        if figures.get(f"reset_pins_{corner}", 0) == 0:
            fail(problems, f"no asynchronous reset pin timed at {corner}")
        for side, within in (("recovery", "setup"), ("removal", "hold")):
            key = f"{side}_{corner}"
            if key not in figures:
                fail(problems, f"no {side} slack at {corner}")
                continue
            print(f"pnr_check: {side} slack {figures[key]:.2f} ps at {corner}")
            if figures[key] < 0:
                fail(problems, f"{side} slack {figures[key]:.2f} ps at {corner}")
            worst = figures.get(f"{within}_{corner}")
            if worst is not None and worst > figures[key] + 0.001:
                fail(problems, f"{within} slack at {corner} ({worst:.2f} ps) leaves out the "
                     f"{side} slack ({figures[key]:.2f} ps)")

    # Check the clock gates against the synthesized netlist
    results = work / "results" / PLATFORM / nickname / VARIANT
    check_clock_gates(figures, results / "1_2_yosys.v", problems)

    # Take the die area from the final metrics
    area = final.get("finish__design__die__area")
    if area is None:
        fail(problems, "no die area in 6_report.json")
    else:
        figures["die_area"] = float(area)

    figures["layout"] = "fail" if problems else "pass"
    (work / "layout.json").write_text(json.dumps(figures, indent=1) + "\n")
    if problems:
        print(f"pnr_check: {nickname} FAILED ({len(problems)} problems)")
        return 1
    print(f"pnr_check: {nickname} passed: every net routed, no DRC violation, "
          "no negative setup, hold, recovery or removal slack at " + " and ".join(CORNERS))
    return 0


def layout_folder(root, entry):
    """Folder of a unit's build, given as unit or unit:build. The default build is laid out
    in the unit's own name and any other build in unit_build."""
    unit, _, build = entry.partition(":")
    build = build or "default"
    return unit, build, root / (unit if build == "default" else f"{unit}_{build}")


def read_verdict(path):
    """First word of the equivalence result. A pass must stand alone in the file."""
    if not path.is_file():
        return "not run"
    words = path.read_text().split()
    if not words:
        return "empty"
    if words[0] == "pass" and len(words) > 1:
        return "unparsed"
    return words[0]


def summarize(root, entries):
    if not entries:
        print("pnr_check: FAIL no unit to summarize")
        return 1
    header = ("unit", "build", "cells", "macros", "die um2", "setup WC", "hold WC", "setup BC",
              "hold BC", "recovery WC", "removal BC", "DRC", "layout", "equivalence", "time s")
    rows = [header]
    status = 0
    for entry in entries:
        unit, build, work = layout_folder(root, entry)
        layout = work / "layout.json"
        equivalence = work / "equivalence.txt"
        run_time = work / "time.txt"
        figures = json.loads(layout.read_text()) if layout.is_file() else {}
        verdict = read_verdict(equivalence)
        seconds = run_time.read_text().strip() if run_time.is_file() else "-"

        def value(key, digits=0):
            if key not in figures:
                return "-"
            return f"{figures[key]:.{digits}f}" if digits else str(figures[key])

        row = (unit, build, value("cells"), value("macros"), value("die_area", 1),
               value("setup_WC", 1), value("hold_WC", 1), value("setup_BC", 1),
               value("hold_BC", 1), value("recovery_WC", 1), value("removal_BC", 1), value("drc"),
               figures.get("layout", "not run"), verdict, seconds)
        rows.append(row)
        if figures.get("layout") != "pass" or verdict != "pass":
            status = 1
    widths = [max(len(row[i]) for row in rows) for i in range(len(header))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)))
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, help="layout folder of one unit")
    parser.add_argument("--nickname", help="design nickname of the flow")
    parser.add_argument("--summary", type=Path, help="root of the unit folders")
    parser.add_argument("units", nargs="*", help="units of the summary, as unit or unit:build")
    args = parser.parse_args()
    if args.summary:
        return summarize(args.summary, args.units)
    if not args.work or not args.nickname:
        parser.error("give --work and --nickname, or --summary")
    return check_unit(args.work, args.nickname)


if __name__ == "__main__":
    sys.exit(main())
