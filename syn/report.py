#!/usr/bin/env python3
"""Gather the per-unit synthesis and timing figures into one Markdown table."""
import re
import sys
from pathlib import Path

CELL = re.compile(r"^\s*(\d+)\s+([\d.]+(?:E[+-]?\d+)?)\s+(\S+)$")


def synth_figures(path):
    cells = flops = macros = 0
    macro_area = 0.0
    area = None
    for line in path.read_text().splitlines():
        match = CELL.match(line)
        if match:
            count, cell_area, name = int(match[1]), float(match[2]), match[3]
            if name.startswith("fakeram"):
                macros += count
                macro_area += cell_area
            elif name != "cells":
                cells += count
                if name.startswith(("DFF", "ASYNC_DFF")):
                    flops += count
        found = re.search(r"Chip area for module .*: ([\d.]+)", line)
        if found:
            area = float(found[1])
    if area is not None:
        area -= macro_area
    return cells, flops, macros, area


def worst_path(path):
    text = path.read_text()
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", text, re.M)
    if not (start and end and slack):
        return None
    return float(slack[1]), register_name(start[1]), register_name(end[1])


# Flops keep their register name with a suffix for the Yosys cell type
def register_name(pin):
    return re.sub(r"\$_[A-Z0-9_]+_$", "", pin)


def main():
    build = Path(sys.argv[1])
    print("| Unit | Cells | Flops | Macros | Cell area (um2) | Worst slack (ps) | Start point | End point |")
    print("|---|---:|---:|---:|---:|---:|---|---|")
    for unit in sys.argv[2:]:
        stat = build / unit / "stat.txt"
        timing = build / unit / "timing.txt"
        if not (build / unit).exists():
            print(f"| {unit} | not run | | | | | | |")
            continue
        if not stat.exists() or not timing.exists():
            print(f"| {unit} | failed | | | | | | |")
            continue
        cells, flops, macros, area = synth_figures(stat)
        path = worst_path(timing)
        area_text = f"{area:,.1f}" if area is not None else "?"
        if path is None:
            timing_cols = "no constrained path | | "
        else:
            timing_cols = f"{path[0]:,.1f} | `{path[1]}` | `{path[2]}`"
        print(f"| {unit} | {cells:,} | {flops:,} | {macros} | {area_text} | {timing_cols} |")


if __name__ == "__main__":
    main()
