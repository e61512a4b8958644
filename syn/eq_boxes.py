#!/usr/bin/env python3
"""Netlist with kept modules taken out as boxes, or one kept module alone."""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*[(;]", re.MULTILINE)
END = re.compile(r"^endmodule\b", re.MULTILINE)


def split_modules(text):
    """Return the text outside modules and each module's name and text, in order."""
    pieces = []
    position = 0
    while True:
        start = MODULE.search(text, position)
        if not start:
            pieces.append((None, text[position:]))
            return pieces
        end = END.search(text, start.end())
        if not end:
            raise ValueError(f"module {start.group(1)} has no endmodule")
        pieces.append((None, text[position:start.start()]))
        stop = end.end() + (1 if text[end.end():end.end() + 1] == "\n" else 0)
        pieces.append((start.group(1).lstrip("\\"), text[start.start():stop]))
        position = stop


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("output", type=Path)
    parser.add_argument("--top", help="top module, which must instantiate every kept module once")
    parser.add_argument("--only", help="write this module alone")
    parser.add_argument("kept", nargs="*", help="modules to take out")
    args = parser.parse_intermixed_args()

    pieces = split_modules(args.netlist.read_text())
    names = [name for name, _ in pieces if name]
    print(f"eq_boxes: {args.netlist.name} holds {len(names)} modules: {' '.join(names)}")

    # Write one module alone
    if args.only:
        found = [body for name, body in pieces if name == args.only]
        if len(found) != 1:
            print(f"eq_boxes: FAIL {args.only} is defined {len(found)} times", file=sys.stderr)
            return 1
        args.output.write_text(found[0])
        print(f"eq_boxes: wrote {args.only} alone to {args.output}")
        return 0

    # Check that each kept module is one module, instantiated once in the top
    problems = []
    bodies = dict((name, body) for name, body in pieces if name)
    if args.kept and args.top not in bodies:
        problems.append(f"no top module {args.top}")
    for module in args.kept:
        variants = [name for name in names if name != module and name.startswith(module + "$")]
        if names.count(module) != 1:
            problems.append(f"{module} is defined {names.count(module)} times")
        if variants:
            problems.append(f"{module} has variants {' '.join(variants)}")
        if args.top in bodies:
            uses = re.findall(rf"^\s*{re.escape(module)}\s+\S+\s*\(", bodies[args.top], re.MULTILINE)
            if len(uses) != 1:
                problems.append(f"{args.top} instantiates {module} {len(uses)} times")
    if problems:
        for problem in problems:
            print(f"eq_boxes: FAIL {problem}", file=sys.stderr)
        return 1

    # Take the kept modules out
    text = "".join(body for name, body in pieces if name not in args.kept)
    args.output.write_text(text)
    left = [name for name in names if name not in args.kept]
    print(f"eq_boxes: wrote {args.output} with {' '.join(left)}"
          + (f", {' '.join(args.kept)} left as boxes" if args.kept else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
