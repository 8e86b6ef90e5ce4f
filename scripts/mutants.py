#!/usr/bin/env python3
"""One-line RTL mutants: draw lines into the table once, then run or prove every row."""

import argparse
import csv
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]

# Survivors waived as equivalent by argument, each with its reason in the verification
# document. Every other survivor fails the run.
WAIVER_LIMIT = 2

# Fixed operator list, tried in a seeded order per line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|state\w*|\w*valid\w*|\w*ready\w*|\w*busy\w*|\w*done\w*|"
    r"\w*start\w*|\w*mark\w*|\w*grant\w*|\w*accept\w*|\w*hold\w*|\w*stall\w*)\b"
)
SKIP = re.compile(r"^\s*(//|`|module|endmodule|import|parameter|localparam|input|output|"
                  r"typedef|assert|a_\w+\s*:|cover|end|begin|function|endfunction|"
                  r"always|for\s*\()")


def find_operator(text, old):
    """Position of old in text where it is an operator, or -1 (a non-blocking assignment is not)."""
    start = 0
    while True:
        position = text.find(old, start)
        if position < 0:
            return -1
        before = text[:position]
        after = text[position + len(old):]
        if old == "!" and after.startswith("="):
            start = position + 1
            continue
        if old != "<=" or before.count("(") > before.count(")") or " = " in before or \
                "return" in before or "?" in before:
            return position
        start = position + len(old)


def unit_of(path):
    name = path.stem
    for unit in ("core_port", "router", "slice", "walker", "walk_cache", "mem", "pmp",
                 "shoot", "ras", "regs", "plru"):
        if name == f"ist_{unit}" or name.startswith(f"ist_{unit}_"):
            return unit
    return None


GENERATE_IF = re.compile(r"^\s*if\s*\(.*\)\s*begin\s*:")
CHECK_LINE = re.compile(r"^\s*(//|\$(error|fatal|warning|info)\b|a_\w+\s*:|assert\b)")


def check_block(texts, index):
    """Whether the generate if at index only guards checks, whose fault changes no logic."""
    indent = len(texts[index]) - len(texts[index].lstrip())
    in_assert = False
    for text in texts[index + 1:]:
        stripped = text.strip()
        if not stripped:
            continue
        if len(text) - len(text.lstrip()) <= indent:
            return stripped.startswith("end")
        if in_assert or "assert property" in text:
            in_assert = not stripped.endswith(";")
            continue
        if not CHECK_LINE.match(text):
            return False
    return False


def candidates():
    lines = []
    for path in sorted((ROOT / "rtl").glob("ist_*.sv")):
        unit = unit_of(path)
        if unit is None:
            continue
        in_assert = False
        texts = path.read_text().splitlines()
        for number, text in enumerate(texts, start=1):
            stripped = text.strip()
            if "assert property" in text or in_assert:
                in_assert = not stripped.endswith(";")
                continue
            if not stripped or SKIP.match(text):
                continue
            if GENERATE_IF.match(text) and check_block(texts, number - 1):
                continue
            if not any(find_operator(text, old) >= 0 for old, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            lines.append((unit, path.relative_to(ROOT).as_posix(), number, kind, text))
    return lines


def shuf(items, seed):
    """Order items with coreutils shuf and a fixed random source."""
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(random.Random(seed).randbytes(1 << 16))
    keys = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", f"--random-source={source}"], input=keys, text=True,
                         capture_output=True, check=True).stdout.split()
    return [items[int(k)] for k in out]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def parse_ranges(specs):
    """Line ranges by file from FILE:FIRST-LAST arguments (a single line may stand alone)."""
    ranges = {}
    for spec in specs:
        name, _, span = spec.rpartition(":")
        first, _, last = span.partition("-")
        path = ROOT / "rtl" / Path(name).name
        if not name or not path.exists():
            sys.exit(f"mutants: no RTL file {name!r} in range {spec!r}")
        ranges.setdefault(path.relative_to(ROOT).as_posix(), []).append(
            (int(first), int(last or first)))
    return ranges


def in_ranges(candidate, ranges):
    if not ranges:
        return True
    return any(first <= candidate[2] <= last for first, last in ranges.get(candidate[1], []))


def draw(args):
    rows = read_table()
    taken = {(r["file"], int(r["line"])) for r in rows}
    ranges = parse_ranges(args.range)
    pool = [c for c in candidates() if (c[1], c[2]) not in taken and args.file in c[1] and
            in_ranges(c, ranges)]
    control = shuf([c for c in pool if c[3] == "control"], args.seed)
    data = shuf([c for c in pool if c[3] == "data"], args.seed + 1)
    wanted = args.count // 2 if args.control is None else min(args.control, args.count)
    # A kind with too few lines leaves its share to the other kind
    take = min(wanted, len(control))
    take = max(take, args.count - len(data))
    picked = control[:take] + data[:args.count - take]
    rng = random.Random(args.seed)
    next_id = max([int(r["id"]) for r in rows], default=0) + 1
    for unit, file, number, kind, text in picked:
        operators = OPERATORS[:]
        rng.shuffle(operators)
        for old, new in operators:
            position = find_operator(text, old)
            if position >= 0:
                mutated = text[:position] + new + text[position + len(old):]
                rows.append({"id": next_id, "unit": unit, "file": file, "line": number,
                             "kind": kind, "old": text.strip(), "new": mutated.strip(),
                             "test": "", "status": "drawn"})
                next_id += 1
                break
    write_table(rows)
    drawn_control = sum(1 for c in picked if c[3] == "control")
    print(f"drew {len(picked)} mutants ({drawn_control} control, {len(picked) - drawn_control} data) "
          f"from {len(pool)} lines into {TABLE.relative_to(ROOT)}")


def locate(row, lines):
    """Index of the row's line: its recorded number, or else the one line of the same text."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    # A text that occurs more than once is never guessed: the nearest copy can be another
    # instance of the same statement (three arbiters share one advance line)
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) != 1:
        return -1
    return matches[0]


def apply(row, rtl_copy):
    path = rtl_copy / Path(row["file"]).name
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index < 0:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row, build):
    return (row["id"],) + run_suite(row, build / f"m{row['id']}", mutate=True)


def run_suite(row, work, mutate):
    """Status, log tail and catching test of the row's test on a copy of the RTL."""
    if work.exists():
        shutil.rmtree(work)
    rtl_copy = work / "rtl"
    shutil.copytree(ROOT / "rtl", rtl_copy)
    if mutate and not apply(row, rtl_copy):
        return "line-gone", "", ""
    suite, _, test = row["test"].partition(":")
    script = ROOT / "dv" / "unit" / suite / "run.sh" if suite != "top" else ROOT / "dv" / "run_top.sh"
    # The suite runs in the mutant's folder and names its RTL by a relative path, so the
    # generated C++ of every mutant carries the same source names and ccache can share the
    # objects that the mutation does not touch
    env = dict(os.environ, RTL_DIR="rtl", BUILD_DIR=str(work / "build"))
    # Mutants run on plain builds, which are faster and share their objects in ccache
    env.pop("COVERAGE", None)
    if test != "all":
        env["TESTS"] = test
    # The run stops at the first failing test, which already kills the mutant. A build
    # that fails is no kill, whatever the script prints for it.
    build_failed = re.compile(r"BUILD FAILED|^FAIL build|\(no build\)", re.M)
    # A test name that the suite does not have is an error in the table, never a kill
    no_test = re.compile(r"\(no such (run|test)\)", re.M)
    test_failed = re.compile(r"^FAIL")
    proc = subprocess.Popen([str(script)], env=env, cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True)
    def stop():
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(1800, stop)
    timer.start()
    # A test that fails without the mutant too (dv/known_failures.txt) kills nothing
    known_path = ROOT / "dv" / "known_failures.txt"
    known = set()
    if known_path.exists():
        known = {k.split()[0] for k in known_path.read_text().splitlines() if k.strip() and not k.startswith("#")}
    lines = []
    stopped = False
    known_seen = 0
    catcher = ""
    for line in proc.stdout:
        lines.append(line)
        if build_failed.search(line) or no_test.search(line):
            break
        if test_failed.match(line):
            words = re.sub(r"^FAIL[: ]+", "", line).split()
            # The walker suite names a run test_seedN, the list test:N
            if words and suite + ":" + re.sub(r"_seed(\d+)$", r":\1", words[0]) in known:
                known_seen += 1
                continue
            # A walk-cache testbench names the running test in its watchdog message
            if len(words) > 1 and words[0] == "watchdog:":
                words = words[1:]
            catcher = words[0] if words else ""
            stopped = True
            break
    if proc.poll() is None:
        stop()
    proc.wait()
    timed_out = not timer.is_alive() and not stopped and proc.returncode == -signal.SIGKILL
    timer.cancel()
    log = "".join(lines)
    (work / "run.log").write_text(log)
    if build_failed.search(log):
        return "no-build", log[-400:], ""
    if no_test.search(log):
        return "no-test", log[-400:], ""
    if stopped:
        return "killed", "", catcher
    if timed_out:
        # A wall-clock time-out is no kill: only the testbench's own checks count
        return "timeout", "", ""
    summary = re.findall(r"^(\d+) passed, (\d+) failed", log, re.M)
    if not summary:
        return "no-result", log[-400:], ""
    failed = int(summary[-1][1])
    return "killed" if failed > known_seen else "survived", "", ""


def run_proof(row, build):
    """Equivalence of the mutated copy with the RTL, by the eqy script that the row names."""
    work = build / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    rtl_copy = work / "rtl"
    shutil.copytree(ROOT / "rtl", rtl_copy)
    if not apply(row, rtl_copy):
        return row["id"], "line-gone", "", ""
    script = ROOT / "dv" / "equiv" / (row["test"].partition(":")[2] + ".eqy")
    if not script.exists():
        return row["id"], "no-test", f"no proof script {script.relative_to(ROOT)}\n", ""
    # The script reads the RTL as gold/ and the mutated copy as gate/
    (work / "gold").symlink_to(ROOT / "rtl")
    (work / "gate").symlink_to(rtl_copy)
    env = dict(os.environ, TMPDIR="/tmp")
    # A proof runs beside the simulations of make ci, which would leave its one solver a
    # fraction of a CPU. It asks for a higher priority; where that is refused, nice warns
    # and runs it at the usual one.
    command = ["nice", "-n", "-5", "eqy", "-f", "-j", "2", "-d", "eqy", str(script)]
    try:
        proc = subprocess.run(command, env=env, cwd=work, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, timeout=1800)
    except FileNotFoundError:
        return row["id"], "no-tool", "eqy is not installed\n", ""
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        (work / "run.log").write_text(output)
        return row["id"], "timeout", "", ""
    (work / "run.log").write_text(proc.stdout)
    if proc.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", proc.stdout):
        return row["id"], "proven", "", ""
    return row["id"], "unproven", proc.stdout[-400:], ""


def test_name(row, catcher):
    """The row's test narrowed to the run that killed it, where its suite can run that alone."""
    suite = row["test"].partition(":")[0]
    script = ROOT / "dv" / "unit" / suite / "run.sh"
    if not catcher or not script.exists() or "TESTS" not in script.read_text():
        return ""
    # These suites take a test name and run it on each of their seeds
    if suite in ("core_port", "ras"):
        catcher = re.sub(r"_seed\d+$", "", catcher)
    return f"{suite}:{catcher}"


def outcome_of(row, status):
    """Count that a run's status falls in, given the row's recorded status."""
    if status == "killed":
        return "killed"
    if status == "proven" and row["status"] == "proven":
        return "proven"
    if status == "survived" and row["status"] == "waived":
        return "waived"
    return "failure"


def run(args):
    rows = read_table()
    units = set()
    enabled = ROOT / "dv" / "mutants_units.txt"
    if enabled.exists():
        units = {u.strip() for u in enabled.read_text().split() if u.strip()}
    selected = [r for r in rows if r["unit"] in units and r["test"]]
    if args.rows:
        wanted = {ident.strip() for ident in args.rows.split(",") if ident.strip()}
        selected = [r for r in selected if r["id"] in wanted]
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    if not selected:
        print("mutants: no row selected")
        print("mutants: 0 killed, 0 proven, 0 waived, 1 failures")
        return 1
    # A row of the table that is not run is a failure of the whole run
    skipped = [] if args.rows else [r["id"] for r in rows if r not in selected]
    started = time.monotonic()
    seconds = {}

    # Each test first runs on the unmutated RTL. A test that fails there would kill every
    # mutant, so its rows are failures and are not run. The tests of one suite run together
    # in one build, and only a suite that fails there has its tests run one by one to find
    # the failing ones, because a build per test doubled the time of the whole run.
    base_tests = sorted({r["test"] for r in selected if not r["test"].startswith("equiv:")})
    by_suite = {}
    for test in base_tests:
        suite, _, name = test.partition(":")
        by_suite.setdefault(suite, []).append(name)

    def base_one(test, label):
        work = build / ("base-" + re.sub(r"\W+", "_", label))
        status, tail, catcher = run_suite({"test": test}, work, mutate=False)
        for part in ("build", "rtl"):
            shutil.rmtree(work / part, ignore_errors=True)
        return status, tail, catcher

    def base_run(suite):
        begin = time.monotonic()
        names = by_suite[suite]
        together = suite + ":" + ("all" if "all" in names else " ".join(names))
        status, tail, catcher = base_one(together, suite)
        if status == "survived" or len(names) == 1:
            results = {f"{suite}:{n}": (status, tail, catcher) for n in names}
        else:
            results = {f"{suite}:{n}": base_one(f"{suite}:{n}", f"{suite}:{n}") for n in names}
        return suite, results, time.monotonic() - begin

    base = {}
    lock = threading.Lock()

    def timed(row):
        begin = time.monotonic()
        if row["test"].startswith("equiv:"):
            result = run_proof(row, build)
        elif base[row["test"]][0] != "survived":
            result = row["id"], "fails-unmutated", base[row["test"]][1], ""
        else:
            result = run_one(row, build)
        seconds[row["id"]] = time.monotonic() - begin
        # Only the run's log is kept: the builds of 50-odd mutants would take over 10 GB
        work = build / f"m{row['id']}"
        for part in ("build", "rtl", "eqy"):
            shutil.rmtree(work / part, ignore_errors=True)
        return result

    # A suite's rows are queued as soon as its unmutated run ends, so that no row waits for
    # the slowest suite. The proofs start first, then the suites with the most tests.
    row_futures = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        def queue_rows(suite):
            for row in selected:
                if row["test"].partition(":")[0] == suite and not row["test"].startswith("equiv:"):
                    row_futures[row["id"]] = pool.submit(timed, row)

        def base_and_queue(suite):
            suite, results, spent = base_run(suite)
            with lock:
                for test, (status, tail, catcher) in sorted(results.items()):
                    base[test] = (status, tail)
                    verdict = {"survived": "pass", "killed": "fail"}.get(status, status)
                    print(f"unmutated {test}: {verdict}" + (f" by {catcher}" if catcher else ""), flush=True)
                print(f"unmutated suite {suite}: {spent:.0f} s", flush=True)
                queue_rows(suite)

        for row in selected:
            if row["test"].startswith("equiv:"):
                row_futures[row["id"]] = pool.submit(timed, row)
        suite_futures = [pool.submit(base_and_queue, suite)
                         for suite in sorted(by_suite, key=lambda name: (-len(by_suite[name]), name))]
        for future in suite_futures:
            future.result()
        with lock:
            pending = [row_futures[row["id"]] for row in selected]
        results = [future.result() for future in pending]
    by_id = {r["id"]: r for r in rows}
    counts = {name: 0 for name in ("killed", "proven", "waived", "failure")}
    narrowed = 0
    for ident, status, tail, catcher in results:
        row = by_id[ident]
        outcome = outcome_of(row, status)
        counts[outcome] += 1
        note = ""
        if outcome == "waived":
            note = " (waived)"
        elif outcome == "killed" and row["status"] != "killed":
            note = f" (recorded as {row['status']})"
        elif outcome == "failure":
            note = f" (recorded as {row['status']}): FAILURE"
        print(f"mutant {ident} {row['unit']} {row['file']}:{row['line']}: {status}"
              + (f" by {catcher}" if catcher else "") + note + f", {seconds[ident]:.0f} s")
        if outcome == "failure" and tail:
            print(tail)
        # Only a killed row that names a whole suite is narrowed, and its status stays
        if args.record and status == "killed" and row["status"] == "killed" and row["test"].endswith(":all"):
            test = test_name(row, catcher)
            if test:
                row["test"] = test
                narrowed += 1
    for ident in skipped:
        row = by_id[ident]
        print(f"mutant {ident} {row['unit']}: not run (unit not enabled or no test): FAILURE")
        counts["failure"] += 1
    waived = [r["id"] for r in rows if r["status"] == "waived"]
    if len(waived) > WAIVER_LIMIT:
        print(f"mutants: {len(waived)} rows waived ({' '.join(waived)}), at most {WAIVER_LIMIT}: FAILURE")
        counts["failure"] += 1
    if args.record:
        write_table(rows)
        print(f"mutants: {narrowed} rows narrowed to the test that killed them")
    cpu = os.times()
    print(f"mutants: {time.monotonic() - started:.0f} s wall, "
          f"{cpu.children_user + cpu.children_system:.0f} s CPU")
    print(f"mutants: {counts['killed']} killed, {counts['proven']} proven, {counts['waived']} waived, "
          f"{counts['failure']} failures")
    return 1 if counts["failure"] else 0


def relocate(_args):
    """Rewrite recorded line numbers where edits moved a row's line; list rows whose line is gone."""
    rows = read_table()
    gone = []
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines(keepends=True) if path.exists() else []
        index = locate(row, lines)
        if index < 0:
            gone.append(row["id"])
        else:
            row["line"] = index + 1
    write_table(rows)
    print("line gone or ambiguous, to be placed by hand: " + (" ".join(gone) if gone else "none"))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=1)
    p_draw.add_argument("--file", default="", help="draw only from RTL files whose name contains this")
    p_draw.add_argument("--range", action="append", default=[], metavar="FILE:FIRST-LAST",
                        help="draw only from these lines of an RTL file (repeatable, ranges add up)")
    p_draw.add_argument("--control", type=int, default=None,
                        help="control rows among --count (default: half, rounded down)")
    p_run = sub.add_parser("run")
    p_run.add_argument("--build", default="build/mutants")
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_run.add_argument("--rows", default="", help="comma-separated row ids to run (default: every row)")
    p_run.add_argument("--record", action="store_true",
                       help="write the test that killed each row into a row that names a whole suite")
    sub.add_parser("relocate")
    args = parser.parse_args()
    if args.command == "relocate":
        return relocate(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
