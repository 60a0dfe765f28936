#!/usr/bin/env python3
"""Reads the layout reports of each unit and checks them against the sign-off
criteria: every net routed, no DRC violation, no negative setup or hold slack
at any corner.

usage: pnr_report.py UNIT_DIR...   (a folder that `make pnr` wrote, build/pnr/UNIT)
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ["cells", "macros", "area_um2", "utilization_pct", "unrouted_nets"]
FIGURES += [f"{kind}_ws_{corner}" for corner in CORNERS for kind in ("setup", "hold")]
PATH_SECTIONS = {"setup": "report_checks -path_delay max", "hold": "report_checks -path_delay min"}


class ReportError(Exception):
    pass


def reports_dir(unit_dir):
    found = sorted(unit_dir.glob("reports/*/*/*/6_signoff.rpt"))
    if len(found) != 1:
        raise ReportError(f"{unit_dir}: expected one 6_signoff.rpt, found {len(found)}")
    return found[0].parent


def read_figures(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
        figures[match[1]] = float(match[2])
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def count_drc(path):
    """The router's DRC report lists one violation per 'violation type:' line."""
    if not path.exists():
        raise ReportError(f"{path}: missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith((" ", "\t", "srcs:", "bbox", "layer")):
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
    return count


def router_violations(path):
    """The router's own count after its last iteration, from its log."""
    if not path.exists():
        raise ReportError(f"{path}: missing")
    counts = re.findall(r"Number of violations = (\d+)\.", path.read_text())
    if not counts:
        raise ReportError(f"{path}: no violation count")
    return int(counts[-1])


def worst_path(path, kind):
    """Start and end of the first path under the named section of the final report."""
    text = path.read_text()
    title = PATH_SECTIONS[kind]
    start = text.find(f"finish {title}\n")
    if start < 0:
        raise ReportError(f"{path}: no section '{title}'")
    section = text[start:].split("=" * 20, 1)[0]
    points = re.findall(r"^(Startpoint|Endpoint): (\S+)", section, re.MULTILINE)
    if len(points) < 2:
        raise ReportError(f"{path}: section '{title}' names no path")
    return points[0][1], points[1][1]


def check_unit(unit_dir):
    rpt = reports_dir(unit_dir)
    figures = read_figures(rpt / "6_signoff.rpt")
    figures["drc"] = count_drc(rpt / "5_route_drc.rpt")
    logged = router_violations(Path(str(rpt).replace("/reports/", "/logs/")) / "5_2_route.log")
    if logged != figures["drc"]:
        raise ReportError(f"{rpt}: the DRC report lists {figures['drc']} violations "
                          f"and the router's log {logged}")
    failures = []
    if figures["unrouted_nets"]:
        failures.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if figures["drc"]:
        failures.append(f"{figures['drc']} DRC violations")
    for kind in ("setup", "hold"):
        negative = [c for c in CORNERS if figures[f"{kind}_ws_{c}"] < 0]
        if negative:
            start, end = worst_path(rpt / "6_finish.rpt", kind)
            slacks = ", ".join(f"{c} {figures[f'{kind}_ws_{c}']:.1f} ps" for c in negative)
            failures.append(f"{kind} slack {slacks}, worst path "
                            f"from {start} to {end}")
    return figures, failures


def main(argv):
    if not argv:
        print(__doc__.strip())
        return 2
    status = 0
    header = ["unit", "cells", "macros", "area um2", "util %"]
    header += [f"{kind} {c} ps" for c in CORNERS for kind in ("setup", "hold")]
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
               f"{figures['area_um2']:.1f}", f"{figures['utilization_pct']:.1f}"]
        row += [f"{figures[f'{kind}_ws_{c}']:.1f}" for c in CORNERS for kind in ("setup", "hold")]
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
