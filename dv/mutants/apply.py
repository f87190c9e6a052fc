#!/usr/bin/env python3
"""Replaces the one line whose text is OLD with NEW in FILE; exits 1 when the line is not found exactly once."""
import sys


def main():
    path, old, new = sys.argv[1:4]
    with open(path) as handle:
        lines = handle.read().split("\n")
    hits = [i for i, line in enumerate(lines) if line.strip() == old]
    if len(hits) != 1:
        return 1
    line = lines[hits[0]]
    indent = line[: len(line) - len(line.lstrip())]
    lines[hits[0]] = indent + new
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
