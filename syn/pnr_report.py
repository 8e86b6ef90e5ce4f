#!/usr/bin/env python3
"""Layout figures of each unit from the OpenROAD flow's reports: syn/pnr_report.py BUILD_DIR UNIT..."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PHYSICAL_ONLY = ("Fill cell", "Tap cell", "Endcap cell", "Macro")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    return path.read_text(errors="replace")


def synth_cells(text):
    total = re.search(r"^\s*(\d+)\s+\S+\s+cells$", text, re.M)
    if not total:
        raise Missing("no cell count in synth_stat.txt")
    macros = sum(int(count) for count in re.findall(r"^\s*(\d+)\s+\S+\s+fakeram\S*$", text, re.M))
    return int(total[1]) - macros, macros


# The cell type table and the design area that the final report prints
def layout_cells(text):
    start = text.rfind("Cell type report:")
    if start < 0:
        raise Missing("no cell type report in 6_report.log")
    counts = {}
    for line in text[start:].splitlines()[1:]:
        row = re.match(r"^  (\S.*?)\s+(\d+)\s+([\d.]+)$", line)
        if not row:
            break
        counts[row[1]] = int(row[2])
    if "Total" not in counts:
        raise Missing("no total in the cell type report")
    area = re.findall(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", text, re.M)
    if not area:
        raise Missing("no design area in 6_report.log")
    cells = counts["Total"] - sum(counts.get(kind, 0) for kind in PHYSICAL_ONLY)
    return cells, float(area[-1][0]), float(area[-1][1])


# Worst slack of each check at each corner, and the unrouted nets, from syn/pnr/corners.tcl
def corner_figures(text):
    slack = {}
    section = None
    unrouted = None
    for line in text.splitlines():
        header = re.match(r"^corner (\S+) (setup|hold)$", line)
        row = re.match(r"^\S+\s+(-?[\d.]+)$", line)
        count = re.match(r"^unrouted nets (\d+)$", line)
        if header:
            section = (header[1], header[2])
            slack[section] = None
        elif count:
            unrouted = int(count[1])
        elif row and section:
            value = float(row[1])
            slack[section] = value if slack[section] is None else min(slack[section], value)
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if slack.get((corner, check)) is None:
                raise Missing(f"no {check} slack at {corner} in 6_corners.rpt")
    if unrouted is None:
        raise Missing("no unrouted net count in 6_corners.rpt")
    return slack, unrouted


def drc_count(report, metrics):
    listed = len(re.findall(r"violation type:", report))
    try:
        counted = json.loads(metrics)["detailedroute__route__drc_errors"]
    except (ValueError, KeyError):
        raise Missing("no DRC count in 5_2_route.json")
    if listed != counted:
        raise Missing(f"5_route_drc.rpt lists {listed} violations, the router counted {counted}")
    return counted


def unit_row(build, unit):
    reports = build / unit / "reports" / "asap7" / unit / "base"
    logs = build / unit / "logs" / "asap7" / unit / "base"
    cells, macros = synth_cells(read(reports / "synth_stat.txt"))
    placed, area, utilization = layout_cells(read(logs / "6_report.log"))
    slack, unrouted = corner_figures(read(reports / "6_corners.rpt"))
    drc = drc_count(read(reports / "5_route_drc.rpt"), read(logs / "5_2_route.json"))
    passed = unrouted == 0 and drc == 0 and min(slack.values()) >= 0
    slacks = " | ".join(f"{slack[(corner, check)]:,.1f}" for corner in CORNERS for check in ("setup", "hold"))
    macro_text = f" + {macros} macros" if macros else ""
    return passed, (f"| {unit} | {cells:,}{macro_text} | {placed:,} | {area:,.0f} | {utilization:.0f}% | "
                    f"{slacks} | {drc} | {unrouted} | {'pass' if passed else 'FAIL'} |")


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py BUILD_DIR UNIT...")
    build = Path(sys.argv[1])
    print("| Unit | Cells after synthesis | Cells after layout | Area (um2) | Utilization | "
          "WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Unrouted nets | Result |")
    print("|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|")
    failed = []
    for unit in sys.argv[2:]:
        try:
            passed, row = unit_row(build, unit)
        except Missing as missing:
            passed, row = False, f"| {unit} | {missing} | | | | | | | | | | FAIL |"
        print(row)
        if not passed:
            failed.append(unit)
    if failed:
        print(f"pnr: failed: {' '.join(failed)}")
        sys.exit(1)
    print("pnr: every unit passed")


if __name__ == "__main__":
    main()
