#!/usr/bin/env python3

import argparse
import re
import sys
from collections import defaultdict

FIELD_SEP = "\x01"
VALUE_SEP = "\x02"


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage data file")
        for number, text in enumerate(handle, start=2):
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split(FIELD_SEP):
                if not item:
                    continue
                key, _, value = item.partition(VALUE_SEP)
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_filelist(path):
    files = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if text and not text.startswith(("+", "-", "//")):
                files.append(text)
    return files


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.rstrip("\n")
            if not text.strip():
                continue
            match = re.match(r"^(\S+)\s+(\d+(?:-\d+)?|/(?:[^/\\]|\\.)+/)\s+(\S.*)$", text)
            if not match:
                raise ValueError(f"{path}:{number}: expected 'file line-or-/pattern/ reason'")
            file_name, where, reason = match.groups()
            if where.startswith("/"):
                rule = {"pattern": re.compile(where[1:-1])}
            else:
                low, _, high = where.partition("-")
                rule = {"lines": (int(low), int(high or low))}
            rule.update(file=file_name, reason=reason, where=where, source=number, used=0)
            rules.append(rule)
    return rules


def line_ranges(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def excluded(rule, file_name, line, source):
    if rule["file"] != file_name:
        return False
    if "lines" in rule:
        return rule["lines"][0] <= line <= rule["lines"][1]
    text = source.get(file_name, [])
    return 0 < line <= len(text) and rule["pattern"].search(text[line - 1]) is not None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--annotate")
    parser.add_argument("--expect", type=int, default=0)
    parser.add_argument("--found", type=int, default=0)
    args = parser.parse_args()

    try:
        points = read_points(args.data)
        rules = read_exclusions(args.exclusions)
        rtl_files = [name for name in read_filelist(args.filelist) if "/sva/" not in name]
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 1

    source = {}
    for name in rtl_files:
        try:
            with open(name, encoding="utf-8") as handle:
                source[name] = handle.read().split("\n")
        except OSError as error:
            print(f"coverage: {error}")
            return 1

    # points merged over instances, lines expanded from block ranges
    branches = defaultdict(int)
    line_hits = defaultdict(int)
    user = defaultdict(int)
    for point in points:
        file_name = point.get("f", "")
        kind = point.get("t", "")
        if kind not in ("line", "branch"):
            user[(file_name, point.get("l"), point.get("o"))] += point["count"]
            continue
        if file_name not in source:
            continue
        if kind == "branch":
            key = (file_name, int(point["l"]), point.get("n", ""), point.get("o", ""))
            branches[key] += point["count"]
        else:
            for line in line_ranges(point.get("S", point["l"])):
                line_hits[(file_name, line)] += point["count"]

    def rule_for(file_name, line):
        for rule in rules:
            if excluded(rule, file_name, line, source):
                rule["used"] += 1
                return rule
        return None

    totals = {name: [0, 0, 0, 0] for name in rtl_files}
    missed = defaultdict(list)
    for (file_name, line), count in sorted(line_hits.items()):
        if rule_for(file_name, line):
            continue
        totals[file_name][1] += 1
        if count:
            totals[file_name][0] += 1
        else:
            missed[file_name].append(f"{line}")
    for (file_name, line, _, comment), count in sorted(branches.items()):
        if rule_for(file_name, line):
            continue
        totals[file_name][3] += 1
        if count:
            totals[file_name][2] += 1
        else:
            missed[file_name].append(f"{line}:{comment}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def shown(hit, total):
        return f"{100.0 * hit / total:6.1f}" if total else f"{'-':>6}"

    print(f"{'file':34} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'both %':>7}")
    sums = [0, 0, 0, 0]
    for name in rtl_files:
        line_hit, line_total, branch_hit, branch_total = totals[name]
        sums = [a + b for a, b in zip(sums, totals[name])]
        print(
            f"{name:34} {line_hit:6}/{line_total:<6} {shown(line_hit, line_total)}"
            f" {branch_hit:6}/{branch_total:<6} {shown(branch_hit, branch_total)}"
            f" {shown(line_hit + branch_hit, line_total + branch_total):>7}"
        )
    line_hit, line_total, branch_hit, branch_total = sums
    total = percent(line_hit + branch_hit, line_total + branch_total)
    print(
        f"{'total':34} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f}"
        f" {branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f} {total:7.1f}"
    )

    # units by file name, shared helpers apart
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name in rtl_files:
        match = re.match(r"^.*/mpf_(dep|stride|link|chase|xlat|req|acc|regs|top)[_.]", name)
        unit = match.group(1) if match else "common"
        units[unit] = [a + b for a, b in zip(units[unit], totals[name])]
    print()
    print(f"{'unit':10} {'lines %':>8} {'branches %':>11} {'both %':>7}")
    for unit, (l_hit, l_total, b_hit, b_total) in units.items():
        print(
            f"{unit:10} {percent(l_hit, l_total):8.1f} {percent(b_hit, b_total):11.1f}"
            f" {percent(l_hit + b_hit, l_total + b_total):7.1f}"
        )

    if args.annotate:
        with open(args.annotate, "w", encoding="utf-8") as handle:
            for name in rtl_files:
                for item in missed[name]:
                    line = int(item.split(":")[0])
                    handle.write(f"{name}:{item}: {source[name][line - 1].strip()}\n")
        print(f"missed lines and branches: {args.annotate}")

    # user points in source order, named by their label
    user_points = sorted(user.items(), key=lambda item: (item[0][0], int(item[0][1] or 0)))
    hit_user = sum(1 for count in user.values() if count)
    if user:
        print()
        print(f"{'cover point':34} {'hits':>10}")
        for (file_name, line, name), count in user_points:
            print(f"{name or f'{file_name}:{line}':34} {count:10}")
        print(f"user cover points: {hit_user} of {len(user)} hit")
    else:
        print("user cover points: none in the build")

    status = 0
    for rule in rules:
        if not rule["used"]:
            print(f"coverage: exclusion on line {rule['source']} ({rule['file']} {rule['where']}) matches nothing")
            status = 1
    if args.expect and args.found < args.expect:
        print(f"coverage: data missing for {args.expect - args.found} of {args.expect} tests")
        status = 1
    for (file_name, line, name), count in user_points:
        if not count:
            print(f"coverage: cover point {name} ({file_name}:{line}) never hit")
            status = 1
    if total < args.target:
        status = 1
    print(f"coverage: {total:.1f}% of RTL lines and branches (target {args.target:g}%)")
    return status


if __name__ == "__main__":
    sys.exit(main())
