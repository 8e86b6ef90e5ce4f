#!/usr/bin/env python3
"""Synthesis and timing figures of one make synth run as Markdown tables."""
import json
import re
import sys
from pathlib import Path

SLACK = re.compile(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", re.M)
SUMMARY_ROW = re.compile(r"^(\S+)(?: \(\S+\))?\s+(\S+)(?: \(\S+\))?\s+(-?[\d.]+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.exists():
        raise ReportError(f"{path.name} missing")
    return path.read_text()


def macro_areas(lib_dir):
    areas = {}
    for lib in lib_dir.glob("fakeram*.lib"):
        text = lib.read_text()
        cell = re.search(r"^\s*cell\s*\(\s*(\w+)\s*\)", text, re.M)
        area = re.search(r"^\s*area\s*:\s*([\d.]+)", text, re.M)
        if not (cell and area):
            raise ReportError(f"no cell area in {lib.name}")
        areas[cell[1]] = float(area[1])
    return areas


# Totals of the design, with the units that the top links counted from their own runs
def synth_figures(out, module, macros_area):
    path = out / module / "stat.json"
    stat = json.loads(read(path))
    design = stat.get("design")
    if not design or "num_cells_by_type" not in design or "area" not in design:
        raise ReportError(f"{module}: stat.json has no design totals")
    cells = flops = 0
    macros = {}
    area = float(design["area"])
    for name, count in design["num_cells_by_type"].items():
        if name in macros_area:
            macros[name] = macros.get(name, 0) + count
            area -= count * macros_area[name]
        elif name.endswith("_ASAP7_75t_R"):
            cells += count
            if name.startswith(("DFF", "ASYNC_DFF")):
                flops += count
        elif (out / name).is_dir():
            unit_cells, unit_flops, unit_macros, unit_area = synth_figures(out, name, macros_area)
            cells += count * unit_cells
            flops += count * unit_flops
            area += count * unit_area
            for macro, number in unit_macros.items():
                macros[macro] = macros.get(macro, 0) + count * number
        else:
            raise ReportError(f"{module}: unknown cell {name}")
    return cells, flops, macros, area


# Flops keep their register name with a suffix for the Yosys cell type
def register_name(pin):
    pin = re.sub(r"/[A-Z]+$", "", pin)
    return re.sub(r"\$_[A-Z0-9_]+_$", "", pin)


# Instances of one unit share a line, as they share a netlist
def bus_name(pin):
    return re.sub(r"\[\d+\]\.", "[*].", re.sub(r"\[\d+\]$", "", register_name(pin)))


# A linked unit's pins carry its instance name, and the module's own logic has none
def owner(name):
    return name.split("/")[0] if "/" in name else ""


def worst_path(path):
    text = read(path)
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    slack = SLACK.search(text)
    if not (start and end and slack):
        raise ReportError(f"{path.name} has no worst path")
    return float(slack[1]), register_name(start[1]), register_name(end[1])


# Endpoints under the margin, one line for each pair of start and end registers
def margin_paths(path):
    lines = read(path).splitlines()
    if not lines or not lines[0].startswith("Startpoint"):
        raise ReportError(f"{path.name} is not a path summary")
    groups = {}
    for line in lines[2:]:
        line = line.strip()
        if not line or line == "No paths found.":
            continue
        match = SUMMARY_ROW.match(line)
        if not match:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
        key = (bus_name(match[1]), bus_name(match[2]))
        slack = float(match[3])
        worst, count = groups.get(key, (slack, 0))
        groups[key] = (min(worst, slack), count + 1)
    return sorted(((slack, count, start, end) for (start, end), (slack, count) in groups.items()))


# A port whose width differs between the top and the unit's own run links anyway
def check_link(path):
    for line in read(path).splitlines():
        if "does not match net size" in line or line.startswith("Error"):
            raise ReportError(f"{path.name}: {line}")


def run_figures(unit_dir):
    seconds = 0.0
    peak_kb = 0
    for name in ("yosys_time.txt", "sta_time.txt"):
        text = read(unit_dir / name)
        wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (?:(\d+):)?(\d+):([\d.]+)", text)
        peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
        if not (wall and peak):
            raise ReportError(f"{name} has no wall time or peak memory")
        seconds += int(wall[1] or 0) * 3600 + int(wall[2]) * 60 + float(wall[3])
        peak_kb = max(peak_kb, int(peak[1]))
    return seconds, peak_kb / 1024 / 1024


def main():
    out = Path(sys.argv[1])
    margin_ps = sys.argv[2]
    modules = sys.argv[3:]
    status = 0
    macros_area = macro_areas(out / "lib")
    rows = []
    margins = []
    for module in modules:
        try:
            cells, flops, macros, area = synth_figures(out, module, macros_area)
            slack, start, end = worst_path(out / module / "timing.txt")
            paths = margin_paths(out / module / "margin.txt")
            seconds, peak_gb = run_figures(out / module)
            check_link(out / module / "sta.log")
        except ReportError as error:
            rows.append(f"| {module} | failed: {error} | | | | | | |")
            status = 1
            continue
        margins += [(module, *path) for path in paths]
        area_text = f"{area:,.1f}"
        if macros:
            area_text += " (plus " + ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) + ")"
        rows.append(
            f"| {module} | {cells:,} | {flops:,} | {area_text} | {slack:,.1f} | `{start}` to `{end}` "
            f"| {seconds / 60:.1f} | {peak_gb:.2f} |"
        )

    print("| Unit | Cells | Flops | Cell area (um2) | Worst slack (ps) | Worst path | Run time (min) | Peak memory (GB) |")
    print("|---|---:|---:|---:|---:|---|---:|---:|")
    print("\n".join(rows))
    print()
    print(f"Paths under {margin_ps} ps of slack, one line for each start and end register, with the")
    print("instances of a unit together. A path that crosses the boundary of a linked unit is marked.")
    print()
    print("| Module | Slack (ps) | Endpoints | Start | End | Between units |")
    print("|---|---:|---:|---|---|---|")
    for module, slack, count, start, end in margins:
        between = "yes" if owner(start) != owner(end) else ""
        print(f"| {module} | {slack:,.1f} | {count} | `{start}` | `{end}` | {between} |")
    if not margins:
        print("| none | | | | | |")
    return status


if __name__ == "__main__":
    sys.exit(main())
