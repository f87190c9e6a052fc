#!/usr/bin/env python3
"""Replaces the line whose text is OLD with NEW in FILE, taking the occurrence nearest LINE when the text repeats.

Exits 1 when no line carries OLD, which means the line is gone.
"""
import sys


def main():
    path, line_hint, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    with open(path) as handle:
        lines = handle.read().split("\n")
    hits = [i for i, line in enumerate(lines) if line.strip() == old]
    if not hits:
        return 1
    target = min(hits, key=lambda i: abs(i + 1 - line_hint))
    line = lines[target]
    indent = line[: len(line) - len(line.lstrip())]
    lines[target] = indent + new
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
