#!/usr/bin/env python3
"""Merges the coverage data of the instrumented suites and checks it against the targets."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.tsv"
KNOWN_GAPS = ROOT / "dv" / "coverage_known_gaps.tsv"
BUILDS = ("native", "full")
TARGET = 90.0

# Verilator's line coverage puts a point at the head of every block and on every arm of an
# if, a case and a ternary. Arms are our branches, and a line is hit when a point that
# lists it among its statements is.
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
SCOPES = ARMS | {"line", "block", "function", "tail"}


def fail(message):
    print(f"coverage: {message}")
    print("coverage: FAIL")
    sys.exit(1)


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_point(line):
    if not line.startswith("C '"):
        return None
    key, _, count = line.rstrip("\n").rpartition("' ")
    fields = {}
    for item in key[3:].split("\x01"):
        name, _, value = item.partition("\x02")
        if name:
            fields[name] = value
    fields["count"] = int(count)
    return fields


def read_points(path):
    """Every point of a data file as a dict of its fields, with its count."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        return [p for p in (read_point(line) for line in handle) if p]


def rtl_name(path):
    """The RTL file a point belongs to, or None for the testbench and the simulator's own files."""
    file = Path(path)
    if file.parent.name == "rtl" and (ROOT / "rtl" / file.name).is_file():
        return file.name
    return None


def read_exclusions():
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        columns = line.split("\t")
        if len(columns) != 5 or columns[0] not in BUILDS + ("both",) or columns[2] not in SCOPES \
                or not columns[4].strip():
            fail(f"{EXCLUSIONS.name} line {number}: want build, file, scope, pattern and reason")
        build, file, scope, pattern, reason = columns
        if file != "*" and not (ROOT / "rtl" / file).is_file():
            fail(f"{EXCLUSIONS.name} line {number}: no RTL file {file}")
        rows.append({"number": number, "build": build, "file": file, "scope": scope,
                     "pattern": re.compile(pattern), "reason": reason})
    return rows


def excluded_lines(rows, build):
    """Per RTL file, a map from line to the exclusion rows that cover points on that line."""
    result = defaultdict(lambda: defaultdict(list))
    for row in rows:
        if row["build"] not in (build, "both"):
            continue
        files = sorted(p.name for p in (ROOT / "rtl").glob("*.sv")) if row["file"] == "*" else [row["file"]]
        for file in files:
            text = (ROOT / "rtl" / file).read_text().splitlines()
            if row["scope"] == "tail":
                # From the first matching line of each module to its end
                inside = False
                for number, line in enumerate(text, start=1):
                    if re.match(r"\s*module\b", line):
                        inside = False
                    if not inside and row["pattern"].search(line):
                        inside = True
                    if inside:
                        result[file][number].append(row)
            elif row["scope"] == "block":
                # From each matching line that opens a begin to the line before its end
                for start, line in enumerate(text, start=1):
                    if not row["pattern"].search(line):
                        continue
                    depth = 0
                    for number in range(start, len(text) + 1):
                        words = re.findall(r"\b(begin|end)\b", text[number - 1])
                        if number > start and words and words[0] == "end" and depth <= 1:
                            break
                        result[file][number].append(row)
                        depth += sum(1 if w == "begin" else -1 for w in words)
                        if depth <= 0:
                            break
            elif row["scope"] == "function":
                # From the matching line to the end of its function
                inside = False
                for number, line in enumerate(text, start=1):
                    if not inside and row["pattern"].search(line):
                        inside = True
                    if inside:
                        result[file][number].append(row)
                        inside = not re.match(r"\s*endfunction\b", line)
            else:
                for number, line in enumerate(text, start=1):
                    if row["pattern"].search(line):
                        result[file][number].append(row)
    return result


def merge(build, files, out):
    """Merges the runs' data with verilator_coverage, one database and one lcov file per build."""
    merged = out / "merged"
    merged.mkdir(exist_ok=True)
    database = merged / f"{build}.dat"
    command = ["verilator_coverage", "--write", str(database), "--write-info", str(merged / f"{build}.info")]
    try:
        proc = subprocess.run(command + [str(f) for f in files], capture_output=True, text=True)
    except FileNotFoundError:
        fail("verilator_coverage is not installed")
    if proc.returncode != 0 or not database.is_file():
        fail(f"verilator_coverage could not merge the {build} data:\n{proc.stdout}{proc.stderr}")
    return database


def cover_name(point):
    if point.get("t") == "user":
        return point.get("o", "")
    return point.get("h", "")


def runs_of_points(files, out):
    """For each cover point, the runs whose data show it reached, as suite:run."""
    runs = defaultdict(set)
    for path in files:
        suite = path.relative_to(out).parts[0]
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                if "\x02user\x01" not in line and "\x02covergroup\x01" not in line:
                    continue
                point = read_point(line)
                if point and point["count"] > 0:
                    runs[cover_name(point)].add(f"{suite}:{path.name.split('.')[0]}")
    return runs


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(build, database, rows):
    points = read_points(database)
    exclude = excluded_lines(rows, build)
    used = defaultdict(int)

    # Points of one source location are summed over every instance
    arms = defaultdict(int)
    line_hits = defaultdict(int)
    all_arms = defaultdict(int)
    all_lines = defaultdict(int)
    covers = defaultdict(int)
    for point in points:
        kind = point.get("t", "")
        if kind in ("user", "covergroup"):
            covers[cover_name(point)] += point["count"]
            continue
        file = rtl_name(point.get("f", ""))
        if file is None or kind not in ("line", "branch"):
            continue
        line = int(point.get("l", 0))
        comment = point.get("o", "")
        if comment in ARMS:
            all_arms[(file, line, point.get("n"), comment)] += point["count"]
        for number in parse_lines(point.get("S", "")):
            all_lines[(file, number)] += point["count"]
        matched = [r for r in exclude[file].get(line, [])
                   if r["scope"] in ("line", "block", "function", "tail") or r["scope"] == comment]
        if matched:
            for r in matched:
                used[r["number"]] += 1
            continue
        if comment in ARMS:
            arms[(file, line, point.get("n"), comment)] += point["count"]
        for number in parse_lines(point.get("S", "")):
            line_hits[(file, number)] += point["count"]

    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), count in line_hits.items():
        per_file[file][1] += 1
        per_file[file][0] += count > 0
    for (file, _, _, _), count in arms.items():
        per_file[file][3] += 1
        per_file[file][2] += count > 0

    print(f"coverage {build}: {len(points)} points merged into {database}")
    print(f"  {'file':26} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    for file in sorted(per_file):
        lh, lt, bh, bt = per_file[file]
        totals = [a + b for a, b in zip(totals, per_file[file])]
        print(f"  {file:26} {lh:6}/{lt:<6}{percent(lh, lt):5.1f}% {bh:6}/{bt:<6}{percent(bh, bt):5.1f}%")
    lh, lt, bh, bt = totals
    line_pc, arm_pc = percent(lh, lt), percent(bh, bt)
    print(f"  {'total':26} {lh:6}/{lt:<6}{line_pc:5.1f}% {bh:6}/{bt:<6}{arm_pc:5.1f}%")
    alh = sum(count > 0 for count in all_lines.values())
    abh = sum(count > 0 for count in all_arms.values())
    print(f"  {'before exclusions':26} {alh:6}/{len(all_lines):<6}{percent(alh, len(all_lines)):5.1f}% "
          f"{abh:6}/{len(all_arms):<6}{percent(abh, len(all_arms)):5.1f}%")

    problems = []
    seen = {file for file, _ in all_lines} | {key[0] for key in all_arms}
    missing = sorted({p.name for p in (ROOT / "rtl").glob("*.sv")} - seen
                     - {p.name for p in (ROOT / "rtl").glob("*_pkg.sv")})
    if missing:
        print(f"  files without a line or branch point in this build: {' '.join(missing)}")
    emptied = sorted(seen - set(per_file))
    if emptied:
        print(f"  files whose every point is excluded: {' '.join(emptied)}")
    for row in rows:
        if row["build"] in (build, "both"):
            print(f"  exclusion {row['number']}: {used[row['number']]} points")
            if not used[row["number"]]:
                problems.append(f"exclusion on line {row['number']} matches no point of the {build} build")
    if line_pc < TARGET:
        problems.append(f"{build} build lines {line_pc:.1f}% under {TARGET:.0f}%")
    if arm_pc < TARGET:
        problems.append(f"{build} build branches {arm_pc:.1f}% under {TARGET:.0f}%")

    print(f"cover points {build}: {len(covers)}")
    for name in sorted(covers):
        print(f"  {covers[name]:10} {name}")
    if not covers:
        problems.append(f"{build} build has no cover point")
    return problems, covers


# Each known gap names a build (native, full or both) and a cover point, or lines or
# branches, that may stay under its target there, with the reason; the README lists
# every one of them as a known issue
def read_known_gaps():
    gaps = {}
    if not KNOWN_GAPS.exists():
        return gaps
    for number, line in enumerate(KNOWN_GAPS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or fields[0] not in BUILDS + ("both",) or not fields[2].strip():
            fail(f"{KNOWN_GAPS.name} line {number}: want a build, a cover point or lines or branches, and a reason")
        builds = BUILDS if fields[0] == "both" else (fields[0],)
        for build in builds:
            gaps[(build, fields[1].strip())] = fields[2].strip()
    return gaps


def gap_key(problem):
    match = re.match(r"(native|full) build (lines|branches) ", problem)
    if match:
        return (match.group(1), match.group(2))
    match = re.match(r"cover point (\S+) never reached in the (native|full) build$", problem)
    if match:
        return (match.group(2), match.group(1))
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", help="folder that holds the suites' coverage data")
    parser.add_argument("--runs", action="store_true", help="list the runs that reach each cover point")
    args = parser.parse_args()
    out = Path(args.build).resolve()
    rows = read_exclusions()

    # Each run names its build in its data file, and a run of a unit that both builds share
    # counts in both
    data = defaultdict(list)
    for path in sorted(out.rglob("*.dat")):
        match = re.search(r"\.(native|full|any)\.dat$", path.name)
        if match is None:
            continue
        for build in BUILDS:
            if match.group(1) in (build, "any"):
                data[build].append(path)

    problems = []
    points = {}
    for build in BUILDS:
        if not data[build]:
            problems.append(f"no coverage data of the {build} build under {out}")
            continue
        print(f"coverage {build}: {len(data[build])} data files")
        database = merge(build, data[build], out)
        found, covers = report(build, database, rows)
        problems += found
        points[build] = covers
        if args.runs:
            for name, runs in sorted(runs_of_points(data[build], out).items()):
                print(f"  {name}: {' '.join(sorted(runs))}")

    # Every build must reach each of its own points, so a point that both builds have is
    # judged twice
    for build in points:
        for name in sorted(points[build]):
            if points[build][name] == 0:
                problems.append(f"cover point {name} never reached in the {build} build")

    # A listed gap that is met, or that names a point its build lacks, is a stale row
    gaps = read_known_gaps()
    keys = {gap_key(problem) for problem in problems}
    failures = []
    for build, name in sorted(set(gaps) - keys):
        if build not in points:
            continue
        if name in ("lines", "branches") or name in points[build]:
            problem = f"listed gap {name} of the {build} build is met"
        else:
            problem = f"listed gap {name} names no cover point of the {build} build"
        print(f"coverage: {problem}")
        failures.append(problem)
    for problem in problems:
        if gap_key(problem) in gaps:
            print(f"coverage: known gap: {problem} ({gaps[gap_key(problem)]})")
        else:
            print(f"coverage: {problem}")
            failures.append(problem)
    print("coverage: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
