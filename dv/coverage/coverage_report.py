#!/usr/bin/env python3
"""Line and branch figures for the RTL from a merged Verilator coverage file."""

import argparse
import re
import sys
from collections import defaultdict

TARGET = 90.0
WORST = 12


def parse_points(path):
    """Yields (key, file, line, kind, count) for every coverage point."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            kind = fields.get("t")
            if kind not in ("line", "branch"):
                continue
            # one point per source position, whichever instance reached it
            key = tuple(fields.get(name, "") for name in ("f", "l", "n", "t", "o"))
            yield key, fields.get("f", ""), int(fields.get("l", "0")), kind, int(match.group(2))


def function_span(name, function):
    """First and last line of a function in a source file."""
    start = None
    with open(name, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if start is None and re.match(rf"\s*function\b.*\b{function}\s*[;(]", text):
                start = number
            elif start is not None and re.match(r"\s*endfunction\b", text):
                return start, number
    sys.exit(f"coverage: function {function} not found in {name}")


def read_exclusions(path):
    """Returns [(file, first, last)], a missing line range meaning the whole file.

    A target is a file, file:first-last, or file@function for a function body.
    """
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2 or not parts[1].strip():
                sys.exit(f"coverage: exclusion on line {number} has no reason")
            target = parts[0]
            if "@" in target:
                name, function = target.split("@", 1)
                first, last = function_span(name, function)
                rules.append((name, first, last))
            elif ":" in target:
                name, span = target.split(":", 1)
                first, _, last = span.partition("-")
                rules.append((name, int(first), int(last or first)))
            else:
                rules.append((target, 0, 1 << 30))
    return rules


def excluded(rules, name, line):
    return any(name == rule_name and first <= line <= last for rule_name, first, last in rules)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl-files", required=True, help="list of RTL files in the design")
    args = parser.parse_args()

    rules = read_exclusions(args.exclusions)
    with open(args.rtl_files, encoding="utf-8") as handle:
        design = sorted({text.strip() for text in handle if text.strip()})

    # a point is covered once any run reached it
    points = {}
    for key, name, line, kind, count in parse_points(args.merged):
        if not name.startswith("rtl/") or excluded(rules, name, line):
            continue
        points[key] = (name, kind, points.get(key, (name, kind, 0))[2] + count)

    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for name, kind, count in points.values():
        per_file[name][kind][1] += 1
        if count > 0:
            per_file[name][kind][0] += 1

    per_unit = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    total = {"line": [0, 0], "branch": [0, 0]}
    for name, figures in per_file.items():
        unit = name.split("/")[1]
        for kind in ("line", "branch"):
            for i in (0, 1):
                per_unit[unit][kind][i] += figures[kind][i]
                total[kind][i] += figures[kind][i]

    print(f"{'unit':<10} {'line':>16} {'branch':>16}")
    for unit in sorted(per_unit):
        line_hit, line_all = per_unit[unit]["line"]
        branch_hit, branch_all = per_unit[unit]["branch"]
        print(f"{unit:<10} {percent(line_hit, line_all):6.1f}% {line_hit:>4}/{line_all:<5}"
              f"{percent(branch_hit, branch_all):6.1f}% {branch_hit:>4}/{branch_all:<5}")

    # files with no statement of their own, or that no unit test builds
    silent = [name for name in design if name not in per_file and not excluded(rules, name, 0)]
    if silent:
        print("no coverage points in: " + " ".join(silent))

    line_pct = percent(*total["line"])
    branch_pct = percent(*total["branch"])
    below = line_pct < TARGET or branch_pct < TARGET
    if below:
        ranked = sorted(per_file.items(),
                        key=lambda item: min(percent(*item[1]["line"]), percent(*item[1]["branch"])))
        print(f"worst files (target {TARGET:.0f}%):")
        for name, figures in ranked[:WORST]:
            line_hit, line_all = figures["line"]
            branch_hit, branch_all = figures["branch"]
            print(f"  {name:<36} line {percent(line_hit, line_all):5.1f}% "
                  f"({line_all - line_hit} missed)  branch {percent(branch_hit, branch_all):5.1f}% "
                  f"({branch_all - branch_hit} missed)")
    print(f"coverage: line {line_pct:.1f}%, branch {branch_pct:.1f}%")
    return 1 if below else 0


if __name__ == "__main__":
    sys.exit(main())
