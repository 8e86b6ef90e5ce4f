#!/usr/bin/env python3
"""Compare QEMU's traps and addresses with the reference model, access by access.

QEMU's physical address comes from the arena contents. Every 8-byte word in the
low half of an arena page holds its own address XORed with MARK, and every 16-byte
slot in the high half holds a stub that loads its own address into a0 and does an
ecall. A load or an AMO (amoor.d with zero, so nothing changes) returns the word
of the physical address that QEMU really touched, and a fetch runs the stub there.
Page-table words are never in the arena, so a wrong translation cannot imitate a
right one.
"""

import argparse
import re
import sys
from collections import Counter

MARK = 0x5A5A000000000000
FETCH, LOAD, STORE = 0, 1, 2
PRIV_U = 0
ECALL_CAUSE = {0: 8, 1: 9}
PAGE_FAULT = {FETCH: 12, LOAD: 13, STORE: 15}
KIND_NAME = {FETCH: "fetch", LOAD: "load", STORE: "store"}
SIZE_NAME = {0: "4k", 1: "64k", 2: "2m", 3: "1g", 4: "512g"}
PAGE_BITS = {0: 12, 1: 16, 2: 21, 3: 30, 4: 39}

PTE_R = 1 << 1
PTE_W = 1 << 2
PTE_X = 1 << 3
PTE_U = 1 << 4
PTE_A = 1 << 6
PTE_D = 1 << 7

BAD_TAGS = [
    "leaf_v0",
    "leaf_w_no_r",
    "leaf_reserved",
    "misaligned_2m",
    "misaligned_1g",
    "misaligned_512g",
    "napot_ppn",
    "napot_level",
    "nonleaf_v0",
    "nonleaf_w_no_r",
    "nonleaf_reserved",
    "nonleaf_adu",
    "nonleaf_n",
    "nonleaf_pbmt",
    "pointer_at_level0",
    "noncanonical",
    "unmapped",
]

# Outcomes that the whole run must reach at least once
REQUIRED = (
    ["ok:" + size for size in SIZE_NAME.values()]
    + ["ok:sv39", "ok:sv48", "ok:priv_u", "ok:priv_s", "ok:fetch", "ok:load", "ok:store"]
    + ["fault:12", "fault:13", "fault:15"]
    + ["fault:" + tag for tag in BAD_TAGS]
    + ["ok:sum", "fault:sum_clear", "fault:s_fetch_user", "fault:u_to_s_page"]
    + ["ok:mxr", "fault:mxr_clear"]
    + ["fault:a_clear", "fault:d_clear_store", "ok:d_clear_load"]
    + ["ok:pbmt_nc", "ok:pbmt_io", "fault:pbmt_without_pbmte", "fault:pbmt_reserved"]
)

TRAP_LINE = re.compile(r"riscv_cpu_do_interrupt: hart:(\d+), async:(\d+), cause:([0-9a-f]+), epc:0x([0-9a-f]+), tval:0x([0-9a-f]+)")


def read_accesses(path):
    accesses = []
    with open(path) as lines:
        for line in lines:
            if line.startswith("#"):
                continue
            field = line.split()
            accesses.append(
                {
                    "number": int(field[0]),
                    "va": int(field[1], 16),
                    "kind": int(field[2]),
                    "priv": int(field[3]),
                    "sum": int(field[4]),
                    "mxr": int(field[5]),
                    "pbmte": int(field[6]),
                    "levels": int(field[7]),
                    "tag": field[8],
                    "size": int(field[9]),
                    "pte": int(field[10], 16),
                }
            )
    return accesses


def read_model(path):
    results = {}
    with open(path) as lines:
        for line in lines:
            field = line.split()
            results[int(field[0])] = {
                "fault": int(field[1]),
                "cause": int(field[2]),
                "pa": int(field[3], 16),
                "size": int(field[4]),
                "pbmt": int(field[5]),
            }
    return results


def read_qemu_log(path):
    traps = []
    with open(path, errors="replace") as lines:
        for line in lines:
            match = TRAP_LINE.search(line)
            if match:
                traps.append(
                    {
                        "async": int(match.group(2)),
                        "cause": int(match.group(3), 16),
                        "epc": int(match.group(4), 16),
                        "tval": int(match.group(5), 16),
                    }
                )
    return traps


def read_uart(path):
    records = []
    changed = None
    complete = False
    with open(path, errors="replace") as lines:
        for line in lines:
            field = line.split()
            if not field:
                continue
            if field[0] == "A" and len(field) == 6:
                records.append({"cause": int(field[2], 16), "tval": int(field[3], 16), "value": int(field[4], 16)})
            elif field[0] == "PTE_CHANGED":
                changed = int(field[1], 16)
            elif field[0] == "XCHECK" and field[1] == "END":
                complete = True
    return records, changed, complete


def leaf_outcome(access):
    """Fault and address for a well-formed leaf, from its bits and the access."""
    pte = access["pte"]
    kind = access["kind"]
    supervisor = access["priv"] != PRIV_U
    pbmt = (pte >> 61) & 3
    allowed = True
    if pbmt == 3 or (pbmt and not access["pbmte"]):
        allowed = False
    if pte & PTE_U:
        if supervisor and (kind == FETCH or not access["sum"]):
            allowed = False
    elif not supervisor:
        allowed = False
    if kind == FETCH and not pte & PTE_X:
        allowed = False
    if kind == LOAD and not (pte & PTE_R or (access["mxr"] and pte & PTE_X)):
        allowed = False
    if kind == STORE and not pte & PTE_W:
        allowed = False
    if not pte & PTE_A or (kind == STORE and not pte & PTE_D):
        allowed = False
    if not allowed:
        return True, PAGE_FAULT[kind], 0

    ppn = (pte >> 10) & ((1 << 44) - 1)
    span = PAGE_BITS[access["size"]]
    if access["size"] == 1:
        ppn &= ~0xF
    pa = ((ppn << 12) & ~((1 << span) - 1)) | (access["va"] & ((1 << span) - 1))
    return False, 0, pa


def describe(fault, cause, pa):
    return "fault cause %d" % cause if fault else "pa 0x%x" % pa


def cover(access, fault, cause, coverage):
    """Count the outcome classes that this access exercises."""
    pte = access["pte"]
    kind = access["kind"]
    tag = access["tag"]
    pbmt = (pte >> 61) & 3
    leaf_ok = tag in SIZE_NAME.values()
    outcome = "fault" if fault else "ok"

    coverage[outcome] += 1
    if fault:
        coverage["fault:%d" % cause] += 1
        if tag in BAD_TAGS:
            coverage["fault:" + tag] += 1
    else:
        coverage["ok:" + KIND_NAME[kind]] += 1
        coverage["ok:priv_" + ("u" if access["priv"] == PRIV_U else "s")] += 1
        coverage["ok:sv%d" % (12 + 9 * access["levels"])] += 1
        if leaf_ok:
            coverage["ok:" + tag] += 1
    if not leaf_ok:
        return

    supervisor = access["priv"] != PRIV_U
    user_page = bool(pte & PTE_U)
    if supervisor and user_page and kind != FETCH:
        coverage[outcome + (":sum" if access["sum"] else ":sum_clear")] += 1
    if supervisor and user_page and kind == FETCH:
        coverage[outcome + ":s_fetch_user"] += 1
    if not supervisor and not user_page:
        coverage[outcome + ":u_to_s_page"] += 1
    if kind == LOAD and not pte & PTE_R and pte & PTE_X:
        coverage[outcome + (":mxr" if access["mxr"] else ":mxr_clear")] += 1
    if not pte & PTE_A:
        coverage[outcome + ":a_clear"] += 1
    elif not pte & PTE_D:
        coverage[outcome + (":d_clear_store" if kind == STORE else ":d_clear_" + KIND_NAME[kind])] += 1
    if pbmt and not access["pbmte"]:
        coverage[outcome + ":pbmt_without_pbmte"] += 1
    elif pbmt == 3:
        coverage[outcome + ":pbmt_reserved"] += 1
    elif pbmt:
        coverage[outcome + (":pbmt_nc" if pbmt == 1 else ":pbmt_io")] += 1


def compare(args):
    accesses = read_accesses(args.accesses)
    model = read_model(args.model)
    traps = read_qemu_log(args.log)
    records, changed, complete = read_uart(args.uart)
    errors = []
    coverage = Counter()

    # The run as a whole
    if not complete:
        errors.append("QEMU program did not finish its report")
    if changed != 0:
        errors.append("QEMU changed %s page-table words, so it is not running Svade" % changed)
    if len(traps) != len(accesses):
        errors.append("QEMU logged %d traps for %d accesses" % (len(traps), len(accesses)))
    if len(records) != len(accesses):
        errors.append("program reported %d of %d accesses" % (len(records), len(accesses)))
    if len(model) != len(accesses):
        errors.append("model answered %d of %d accesses" % (len(model), len(accesses)))

    for access in accesses:
        number = access["number"]
        if number >= len(traps) or number >= len(records) or number not in model:
            break
        trap = traps[number]
        record = records[number]
        expected = model[number]
        where = "access %d (%s %s va 0x%x %s)" % (
            number,
            "U" if access["priv"] == PRIV_U else "S",
            KIND_NAME[access["kind"]],
            access["va"],
            access["tag"],
        )

        # QEMU's own view of the access
        if trap["cause"] != record["cause"] or trap["tval"] != record["tval"] or trap["async"]:
            errors.append("%s: log and program disagree on the trap" % where)
            continue
        fault = trap["cause"] != ECALL_CAUSE[access["priv"]]
        cause = trap["cause"]
        if access["kind"] == FETCH:
            pa = record["value"] & 0xFFFFFFFF
        else:
            pa = record["value"] ^ MARK
        if fault and cause == PAGE_FAULT[access["kind"]] and trap["tval"] != access["va"]:
            errors.append("%s: QEMU tval 0x%x is not the VA" % (where, trap["tval"]))

        # Against the model
        if fault != bool(expected["fault"]) or (fault and cause != expected["cause"]) or (not fault and pa != expected["pa"]):
            errors.append(
                "%s: model %s, QEMU %s"
                % (where, describe(expected["fault"], expected["cause"], expected["pa"]), describe(fault, cause, pa))
            )
            continue

        # Every bad PTE and stray VA must fault, even when both sides agree
        if access["tag"] in BAD_TAGS and (not fault or cause != PAGE_FAULT[access["kind"]]):
            errors.append("%s: both give %s where the PTE must raise a page fault" % (where, describe(fault, cause, pa)))
            continue

        # Well-formed leaves are also worked out here from the PTE bits
        if access["size"] >= 0:
            spec_fault, spec_cause, spec_pa = leaf_outcome(access)
            if spec_fault != fault or spec_cause != cause * fault or spec_pa != pa * (not fault):
                errors.append(
                    "%s: both give %s, the leaf bits give %s"
                    % (where, describe(fault, cause, pa), describe(spec_fault, spec_cause, spec_pa))
                )
                continue

        # Size and PBMT are not visible to QEMU, so they are checked against the leaf that gen.py wrote
        if not fault and access["size"] >= 0:
            pbmt = (access["pte"] >> 61) & 3
            if expected["size"] != access["size"] or expected["pbmt"] != pbmt:
                errors.append(
                    "%s: model size %d pbmt %d, leaf size %d pbmt %d"
                    % (where, expected["size"], expected["pbmt"], access["size"], pbmt)
                )
                continue
        cover(access, fault, cause, coverage)

    if args.coverage:
        with open(args.coverage, "w") as out:
            for bucket, count in sorted(coverage.items()):
                out.write("%s %d\n" % (bucket, count))

    for error in errors[: args.max_errors]:
        print("MISMATCH " + error)
    if len(errors) > args.max_errors:
        print("... %d more" % (len(errors) - args.max_errors))
    print("%d accesses, %d ok, %d faults, %d mismatches" % (len(accesses), coverage["ok"], coverage["fault"], len(errors)))
    return 1 if errors else 0


def check_coverage(paths):
    total = Counter()
    for path in paths:
        with open(path) as lines:
            for line in lines:
                bucket, count = line.split()
                total[bucket] += int(count)
    missing = [bucket for bucket in REQUIRED if total[bucket] == 0]
    print("coverage: " + ", ".join("%s %d" % (bucket, total[bucket]) for bucket in REQUIRED))
    if missing:
        print("coverage missing: " + ", ".join(missing))
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--accesses")
    parser.add_argument("--model")
    parser.add_argument("--log")
    parser.add_argument("--uart")
    parser.add_argument("--coverage")
    parser.add_argument("--max-errors", type=int, default=20)
    parser.add_argument("--check-coverage", nargs="+", metavar="FILE")
    args = parser.parse_args()
    if args.check_coverage:
        return check_coverage(args.check_coverage)
    for name in ("accesses", "model", "log", "uart"):
        if getattr(args, name) is None:
            parser.error("--%s is required" % name)
    return compare(args)


if __name__ == "__main__":
    sys.exit(main())
