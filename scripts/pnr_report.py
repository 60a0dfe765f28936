#!/usr/bin/env python3
"""Sign-off figures of laid-out units, checked against the pass criteria.

usage: pnr_report.py UNIT_DIR...   (a folder that `make pnr` wrote, build/pnr/UNIT)
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
KINDS = ("setup", "hold")
METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "macros": "finish__design__instance__count__macros",
    "area": "finish__design__instance__area",
    "utilization": "finish__design__instance__utilization",
}
CORNER_FIGURES = [f"{kind}_{corner}" for corner in CORNERS for kind in KINDS] + ["unrouted_nets"]
PATH_SECTIONS = {"setup": "finish report_checks -path_delay max",
                 "hold": "finish report_checks -path_delay min"}


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


def flow_dirs(unit_dir):
    found = sorted(unit_dir.glob("reports/*/*/*/6_finish.rpt"))
    if len(found) != 1:
        raise ReportError(f"{unit_dir}: expected one 6_finish.rpt, found {len(found)}")
    reports = found[0].parent
    return reports, Path(str(reports).replace("/reports/", "/logs/", 1))


def read_metrics(path):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: cannot parse: {error}") from None
    figures = {}
    for name, key in METRICS.items():
        if not isinstance(metrics.get(key), (int, float)):
            raise ReportError(f"{path}: no number for {key}")
        figures[name] = metrics[key]
    figures["utilization"] *= 100
    return figures


def read_corner_figures(path):
    figures = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
        figures[match[1]] = float(match[2])
    missing = [name for name in CORNER_FIGURES if name not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def count_drc(path):
    """The router's DRC report lists one violation per 'violation type:' line."""
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith((" ", "\t", "srcs:", "bbox", "layer")):
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
    return count


def router_violations(path):
    """The router's own count after its last iteration."""
    counts = re.findall(r"Number of violations = (\d+)\.", read_text(path))
    if not counts:
        raise ReportError(f"{path}: no violation count")
    return int(counts[-1])


def worst_path(path, kind):
    """Start, end, corner and slack of the worst path, one per path group,
    under the named section of the final report."""
    text = read_text(path)
    title = PATH_SECTIONS[kind]
    start = text.find(f"{title}\n")
    if start < 0:
        raise ReportError(f"{path}: no section '{title}'")
    section = text[start:].split("=" * 20, 1)[0]
    paths = re.findall(r"^Startpoint: (\S+).*?^Endpoint: (\S+).*?^Corner: (\S+).*?"
                       r"^\s*(-?\d+\.\d+)\s+slack \(", section, re.MULTILINE | re.DOTALL)
    if not paths:
        raise ReportError(f"{path}: section '{title}' names no path")
    return min(paths, key=lambda found: float(found[3]))[:3]


def check_unit(unit_dir):
    reports, logs = flow_dirs(unit_dir)
    figures = read_metrics(logs / "6_report.json")
    figures.update(read_corner_figures(reports / "6_corner_figures.rpt"))
    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    logged = router_violations(logs / "5_2_route.log")
    if logged != figures["drc"]:
        raise ReportError(f"{reports}: the DRC report lists {figures['drc']} violations "
                          f"and the router's log {logged}")

    worst = {kind: worst_path(reports / "6_finish.rpt", kind) for kind in KINDS}

    failures = []
    if figures["unrouted_nets"]:
        failures.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if figures["drc"]:
        failures.append(f"{figures['drc']} DRC violations")
    for kind in KINDS:
        negative = [c for c in CORNERS if figures[f"{kind}_{c}"] < 0]
        if negative:
            start, end, corner = worst[kind]
            slacks = ", ".join(f"{c} {figures[f'{kind}_{c}']:.1f} ps" for c in negative)
            failures.append(f"{kind} slack {slacks}, worst path from {start} to {end} at {corner}")
    return figures, failures


def main(argv):
    if not argv:
        print(__doc__.strip())
        return 2
    status = 0
    header = ["unit", "cells", "macros", "area um2", "util %"]
    header += [f"{kind} {c} ps" for c in CORNERS for kind in KINDS]
    header += ["DRC", "unrouted"]
    rows = []
    for name in argv:
        unit_dir = Path(name)
        try:
            figures, failures = check_unit(unit_dir)
        except ReportError as error:
            print(f"FAIL {unit_dir.name}: {error}")
            status = 1
            continue
        row = [unit_dir.name, f"{figures['cells']:.0f}", f"{figures['macros']:.0f}",
               f"{figures['area']:.1f}", f"{figures['utilization']:.1f}"]
        row += [f"{figures[f'{kind}_{c}']:.1f}" for c in CORNERS for kind in KINDS]
        row += [str(figures["drc"]), f"{figures['unrouted_nets']:.0f}"]
        rows.append(row)
        for failure in failures:
            print(f"FAIL {unit_dir.name}: {failure}")
            status = 1
    if rows:
        widths = [max(len(r[i]) for r in rows + [header]) for i in range(len(header))]
        for row in [header] + rows:
            print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    print("PASS" if status == 0 else "FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
