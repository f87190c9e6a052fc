#!/usr/bin/env python3
import collections
import re
import sys
from pathlib import Path

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
VIOLATION = re.compile(r"^\s*violation type: (.+?)\s*$")
SOURCES = re.compile(r"^\s*srcs: (.*)$")
BOX = re.compile(rf"^\s*bbox = \(\s*{NUMBER},\s*{NUMBER}\s*\)\s*-\s*\(\s*{NUMBER},\s*{NUMBER}\s*\)\s*on Layer (\S+)")
DIE_AREA = re.compile(rf"^DIEAREA \( {NUMBER} {NUMBER} \) \( {NUMBER} {NUMBER} \)", re.MULTILINE)
UNITS = re.compile(r"^UNITS DISTANCE MICRONS ([0-9]+)", re.MULTILINE)


def violations(report):
    kind = sources = None
    for line in report.read_text(errors="replace").splitlines():
        if match := VIOLATION.match(line):
            kind, sources = match.group(1), ""
        elif match := SOURCES.match(line):
            sources = match.group(1)
        elif match := BOX.match(line):
            if kind is None:
                raise ValueError(f"box without a violation type: {line.strip()}")
            box = tuple(float(match.group(index)) for index in range(1, 5))
            yield kind, match.group(5), sources, box
            kind = None


def main():
    if len(sys.argv) not in (2, 4):
        print("usage: drc_summary.py <drc report> [<def> <edge band um>]")
        return 2
    report = Path(sys.argv[1])
    die = None
    if len(sys.argv) == 4:
        text = Path(sys.argv[2]).read_text(errors="replace")
        scale = float(UNITS.search(text).group(1))
        die = tuple(float(value) / scale for value in DIE_AREA.search(text).groups())
        band = float(sys.argv[3])

    by_kind = collections.Counter()
    by_layer = collections.Counter()
    by_source = collections.Counter()
    at_edge = 0
    total = 0
    for kind, layer, sources, box in violations(report):
        total += 1
        by_kind[kind] += 1
        by_layer[layer] += 1
        for source in sources.split():
            by_source[source.split(":")[0]] += 1
        if die:
            x1, y1, x2, y2 = box
            if (min(x1 - die[0], y1 - die[1], die[2] - x2, die[3] - y2)) < band:
                at_edge += 1

    print(f"violations {total}")
    for name, counter in (("type", by_kind), ("layer", by_layer), ("source", by_source)):
        for key, count in counter.most_common():
            print(f"{name:8} {key:32} {count}")
    if die:
        print(f"within {band:g} um of the die edge {at_edge}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
