#!/usr/bin/env python3

import argparse
import collections
import re
import sys

LINE = re.compile(r"^C '(.*)' (\d+)$")


def parse(path):
    points = []
    with open(path, errors="replace") as f:
        lines = f.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError("no coverage header")
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        m = LINE.match(line)
        if not m:
            raise ValueError(f"line {number} cannot be parsed")
        fields = {}
        for item in m.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        if fields.get("t") != "covergroup":
            continue
        if "h" not in fields or "bin" not in fields:
            raise ValueError(f"line {number} has no hierarchy or bin")
        points.append((fields["h"], int(m.group(2))))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data file")
    opts = parser.parse_args()
    try:
        points = parse(opts.data)
    except (OSError, ValueError) as err:
        print(f"cover: {opts.data}: {err}")
        return 1
    if not points:
        print(f"cover: {opts.data} holds no covergroup bins")
        return 1

    # hierarchy is group.point.bin, where the group may carry a class prefix
    groups = collections.OrderedDict()
    for hier, count in points:
        parts = hier.split(".")
        if len(parts) < 3:
            print(f"cover: unexpected bin name {hier}")
            return 1
        group = re.sub(r"^__vlAnonCG_", "", parts[-3])
        groups.setdefault((group, parts[-2]), []).append((parts[-1], count))

    total = hit = 0
    missed = []
    print(f"{'group':<14} {'point':<18} {'hit':>5} {'bins':>5}")
    for (group, point), bins in groups.items():
        n = sum(1 for _, c in bins if c > 0)
        total += len(bins)
        hit += n
        print(f"{group:<14} {point:<18} {n:>5} {len(bins):>5}")
        missed += [f"{group}.{point}.{name}" for name, c in bins if c == 0]
    for name in missed:
        print(f"missed {name}")
    print(f"cover: {hit} of {total} bins hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
