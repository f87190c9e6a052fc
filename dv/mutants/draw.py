#!/usr/bin/env python3
"""Draws RTL lines for the mutant table and picks one fault for each.

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from datapath logic, across the unit files named on the
command line. Rows are appended to the table; existing rows are never
rewritten, so a later draw only adds rows.
"""
import argparse
import hashlib
import os
import re
import subprocess
import sys

# one-line fault operators, tried in this order from a start picked by the line
OPERATORS = [
    ("invert-equality", r"==", "!="),
    ("invert-inequality", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("less-to-less-equal", r"(?<![<=])<(?![<=])", "<="),
    ("greater-to-greater-equal", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-negation", r"!(?!=)", ""),
    ("drop-bitwise-not", r"~(?![&|^])", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("off-by-one", r"\b([0-9]+)\b(?!')", None),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|valid|ready|_en\b|enable|state|full|empty|hit|match|stale|flush|switch|grant|park|busy")
LOGIC = re.compile(r"(<=|=|\?)")
SKIP = re.compile(r"^\s*(//|input|output|wire|reg|localparam|parameter|module|endmodule|`|assert|cover|\.|end\b|begin\b|else\s*$|default\s*:|genvar|integer|for\s*\()")


def candidate_lines(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            body = text.rstrip("\n")
            if not body.strip() or SKIP.search(body) or not LOGIC.search(body):
                continue
            if "initial" in body or "$" in body:
                continue
            rows.append((number, body))
    return rows


def mutate(body, seed):
    code, _, comment = body.partition("//")
    start = int(hashlib.sha256(f"{seed}:{body}".encode()).hexdigest(), 16) % len(OPERATORS)

    # mutate only the right-hand side of an assignment or the condition
    split = max(code.find("<="), code.find(" = "))
    head, tail = (code[: split + 2], code[split + 2 :]) if split >= 0 and "if" not in code[:split] else ("", code)

    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        match = re.search(pattern, tail)
        if not match:
            continue
        if replacement is None:
            value = int(match.group(1))
            new = tail[: match.start(1)] + str(value + 1) + tail[match.end(1) :]
        else:
            new = tail[: match.start()] + replacement + tail[match.end() :]
        if new != tail:
            return name, head + new + (("//" + comment) if comment else "")
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--kind", choices=["both", "control", "data"], default="both")
    parser.add_argument("--table", required=True)
    parser.add_argument("--test", action="append", default=[], help="unit=make-target")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    tests = dict(item.split("=", 1) for item in args.test)
    control, data = [], []
    for path in args.files:
        unit = re.sub(r"^mpf_([a-z]+).*", r"\1", os.path.basename(path))
        for number, body in candidate_lines(path):
            (control if CONTROL.search(body) else data).append(f"{path}\t{number}\t{unit}")

    existing = set()
    next_id = 1
    if os.path.exists(args.table):
        with open(args.table) as handle:
            for row in handle:
                if row.startswith("id\t") or not row.strip():
                    continue
                fields = row.rstrip("\n").split("\t")
                existing.add((fields[2], fields[6]))
                next_id = max(next_id, int(fields[0][1:]) + 1)

    picked = []
    shares = {
        "both": (args.count - args.count // 2, args.count // 2),
        "control": (args.count, 0),
        "data": (0, args.count),
    }[args.kind]
    for pool, share in ((control, shares[0]), (data, shares[1])):
        seed_bytes = hashlib.sha256(f"mallee-{args.seed}".encode()).digest() * 65536
        proc = subprocess.run(
            ["shuf", "--random-source=/dev/stdin", "-e", *pool] if pool else ["true"],
            input=seed_bytes,
            capture_output=True,
            check=True,
        )
        taken = 0
        for entry in proc.stdout.decode().splitlines():
            path, number, unit = entry.split("\t")
            if taken >= share:
                continue
            with open(path) as handle:
                body = handle.read().splitlines()[int(number) - 1]
            if (path, body.strip()) in existing:
                continue
            name, new = mutate(body, args.seed)
            if name is None:
                continue
            picked.append((path, number, unit, name, body.strip(), new.strip(), "control" if pool is control else "data"))
            existing.add((path, body.strip()))
            taken += 1

    write_header = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if write_header:
            handle.write("id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\tstatus\n")
        for path, number, unit, name, old, new, kind in picked:
            handle.write(f"m{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{name}\t{old}\t{new}\t{tests.get(unit, 'test-top')}\tdrawn\n")
            next_id += 1
    print(f"{len(picked)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
