#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CLOCK_PERIOD_PS = 2500.0
CORNERS = ("WC", "BC")
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:e[+-]?[0-9]+)?)"


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} not found")
    return path.read_text(errors="replace")


def find(pattern, text, what, last=False):
    matches = re.findall(pattern, text, re.MULTILINE)
    if not matches:
        raise Missing(f"{what} not found")
    return matches[-1] if last else matches[0]


def metric(metrics, key, what):
    if key not in metrics:
        raise Missing(f"{what} ({key}) not in the metrics json")
    return float(metrics[key])


def minutes(text):
    total = 0.0
    for field in re.findall(r"^Elapsed time: ([0-9:.]+)", text, re.MULTILINE):
        seconds = 0.0
        for part in field.split(":"):
            seconds = seconds * 60 + float(part)
        total += seconds
    return total / 60


def check(work, design, variant):
    logs = work / "logs/asap7" / design / variant
    reports = work / "reports/asap7" / design / variant
    results = work / "results/asap7" / design / variant
    figures = {}

    # clock
    sdc = read(results / "6_final.sdc")
    period = float(find(r"create_clock\b.*-period\s+" + NUMBER, sdc, "clock period in 6_final.sdc"))
    figures["clock period (ps)"] = period

    # cells and area
    final_log = read(logs / "6_report.log")
    usage = find(r"^Cell type report:.*\n((?:  .*\n)+)", final_log, "cell type report in 6_report.log")
    counts = {}
    for line in usage.splitlines():
        row = re.match(r"^\s+(\S.*?)\s+([0-9]+)\s+" + NUMBER + r"\s*$", line)
        if not row:
            raise Missing(f"cell type row does not parse: {line.strip()}")
        counts[row.group(1)] = int(row.group(2))
    if "Total" not in counts:
        raise Missing("total row of the cell type report not found")
    metrics = json.loads(read(logs / "6_report.json"))
    macros = int(metric(metrics, "finish__design__instance__count__macros", "macro count"))
    if counts.get("Macro", 0) != macros:
        raise Missing(f"cell type report has {counts.get('Macro', 0)} macros, metrics json {macros}")
    figures["standard cells"] = counts["Total"] - counts.get("Fill cell", 0) - macros
    figures["macros"] = macros
    figures["core area (um2)"] = metric(metrics, "finish__design__core__area", "core area")
    design_area = find(r"^Design area " + NUMBER + r" um\^2 " + NUMBER + r"% utilization",
                       final_log, "design area line in 6_report.log", last=True)
    figures["design area (um2)"] = float(design_area[0])
    figures["utilization (%)"] = float(design_area[1])

    # timing per corner
    corners = read(reports / "6_corners.rpt")
    slacks = {}
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            worst, tns = find(rf"^{corner} {kind} worst {NUMBER} tns {NUMBER}$", corners,
                              f"{corner} {kind} line in 6_corners.rpt")
            slacks[corner, kind] = float(worst)
            figures[f"{corner} {kind} worst slack (ps)"] = float(worst)
            figures[f"{corner} {kind} tns (ps)"] = float(tns)
    hold_section = r"^finish report_checks -path_delay min$"
    find(hold_section, read(reports / "6_finish.rpt"), "hold path section in 6_finish.rpt")

    # routing
    unrouted = int(find(r"^unrouted nets ([0-9]+)$", corners, "unrouted net count in 6_corners.rpt"))
    figures["unrouted nets"] = unrouted
    grt = read(logs / "5_1_grt.log")
    overflow = find(r"^Total\s+[0-9]+\s+[0-9]+\s+[0-9.]+%\s+([0-9]+)\s*/\s*([0-9]+)\s*/\s*([0-9]+)",
                    grt, "total row of the global route congestion report", last=True)
    figures["global route overflow"] = int(overflow[2])
    route_log = read(logs / "5_2_route.log")
    drc = int(find(r"Number of violations = ([0-9]+)\.", route_log,
                   "violation count in 5_2_route.log", last=True))
    route_json = logs / "5_2_route.json"
    if route_json.is_file():
        route_metrics = json.loads(read(route_json))
        if int(metric(route_metrics, "detailedroute__route__drc_errors", "router DRC count")) != drc:
            raise Missing("router DRC count differs between 5_2_route.log and 5_2_route.json")
    figures["router DRC violations"] = drc

    figures["runtime (min)"] = sum(minutes(read(log)) for log in sorted(logs.glob("[1-6]_*.log")))

    failures = []
    if period != CLOCK_PERIOD_PS:
        failures.append(f"clock period {period:g} ps, not {CLOCK_PERIOD_PS:g}")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    for (corner, kind), worst in slacks.items():
        if worst < 0:
            failures.append(f"{corner} {kind} slack {worst:.2f} ps")
    return figures, failures


def main():
    if len(sys.argv) not in (3, 4):
        print("usage: pnr_check.py <work home> <design> [flow variant]")
        return 2
    work = Path(sys.argv[1])
    design = sys.argv[2]
    variant = sys.argv[3] if len(sys.argv) == 4 else "base"
    try:
        figures, failures = check(work, design, variant)
    except (Missing, ValueError, json.JSONDecodeError) as error:
        print(f"{design} ({variant}): FAIL, {error}")
        return 1

    for name, value in figures.items():
        text = f"{value:,}" if isinstance(value, int) else f"{value:,.2f}"
        print(f"{name:32} {text:>14}")
    if failures:
        print(f"{design} ({variant}): FAIL, " + ", ".join(failures))
        return 1
    print(f"{design} ({variant}): PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
