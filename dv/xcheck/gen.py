#!/usr/bin/env python3
"""Random Sv39 and Sv48 page tables and accesses for the QEMU cross-check."""

import argparse
import os
import random

# Physical layout on the QEMU virt machine
RAM_BASE = 0x80000000
TRAMP_PA = 0x80100000
POOL_BASE = 0x80200000
POOL_LIMIT = 0x80400000
ARENA_BASE = 0x80400000
ARENA_SIZE = 0x800000
MARK = 0x5A5A000000000000

# Trampolines in the last 8 KiB of the address space, one page per mode
TRAMP_VA = {1: 0xFFFFFFFFFFFFE000, 0: 0xFFFFFFFFFFFFF000}
TRAMP_OFFSET = {1: 0x0, 2: 0x8, 0: 0x10}

# Access types and privileges as the model numbers them
FETCH, LOAD, STORE = 0, 1, 2
PRIV_U, PRIV_S = 0, 1
SIZE_CODE = {"4k": 0, "64k": 1, "2m": 2, "1g": 3, "512g": 4}
LEVEL_OF = {"4k": 0, "64k": 0, "2m": 1, "1g": 2, "512g": 3}

PTE_V = 1 << 0
PTE_R = 1 << 1
PTE_W = 1 << 2
PTE_X = 1 << 3
PTE_U = 1 << 4
PTE_G = 1 << 5
PTE_A = 1 << 6
PTE_D = 1 << 7
PTE_N = 1 << 63
PBMT_SHIFT = 61

SATP_MODE = {3: 8, 4: 9}

# Page kinds and their weights
GOOD = {"4k": 24, "64k": 10, "2m": 12, "1g": 8, "512g": 6}
BAD = {
    "leaf_v0": 3,
    "leaf_w_no_r": 3,
    "leaf_reserved": 3,
    "misaligned": 5,
    "napot_ppn": 3,
    "napot_level": 2,
    "nonleaf_v0": 2,
    "nonleaf_w_no_r": 2,
    "nonleaf_reserved": 2,
    "nonleaf_adu": 4,
    "nonleaf_n": 2,
    "nonleaf_pbmt": 2,
    "pointer_at_level0": 2,
}


def vpn(va, level):
    return (va >> (12 + 9 * level)) & 0x1FF


def sign_extend(va, bits):
    va &= (1 << bits) - 1
    if va >> (bits - 1):
        va |= ((1 << 64) - 1) ^ ((1 << bits) - 1)
    return va


class Image:
    """Page-table pool with one kind per written slot: pointer, leaf or bad."""

    def __init__(self, rng):
        self.rng = rng
        self.words = {}
        self.kind = {}
        self.target = {}
        self.tables = []
        self.next_table = POOL_BASE

    def alloc(self):
        if self.next_table >= POOL_LIMIT:
            raise MemoryError("page-table pool full")
        table = self.next_table
        self.next_table += 4096
        self.tables.append(table)
        return table

    def free_tables(self):
        return (POOL_LIMIT - self.next_table) // 4096

    def walk_plan(self, root, levels, va, leaf_level, bad_level):
        """Slots above the leaf, or None when the path runs into a leaf or a bad PTE."""
        plan = []
        table = root
        for level in range(levels - 1, leaf_level, -1):
            if table is None:
                plan.append((level, None, "new"))
                continue
            slot = table + vpn(va, level) * 8
            kind = self.kind.get(slot)
            if kind is None:
                plan.append((level, slot, "new"))
                table = None
            elif kind == "ptr" and level != bad_level:
                plan.append((level, slot, "old"))
                table = self.target[slot]
            else:
                return None
        return plan, table

    def unmapped(self, root, levels, va):
        table = root
        for level in range(levels - 1, -1, -1):
            slot = table + vpn(va, level) * 8
            kind = self.kind.get(slot)
            if kind is None:
                return True
            if kind != "ptr":
                return False
            table = self.target[slot]
        return False

    def map(self, root, levels, va, leaf_level, leaf_pte, count=1, bad_level=None, bad_bits=0, bad_clear=0):
        """Install count leaf slots for va, building pointers on the way."""
        found = self.walk_plan(root, levels, va, leaf_level, bad_level)
        if found is None:
            return False
        plan, table = found
        if bad_level is not None:
            states = {level: state for level, _, state in plan}
            if states.get(bad_level) != "new":
                return False
        new_tables = sum(1 for _, _, state in plan if state == "new")
        if new_tables > self.free_tables():
            return False
        if table is not None:
            first = table + (vpn(va, leaf_level) & ~(count - 1)) * 8
            if any(first + 8 * k in self.kind for k in range(count)):
                return False

        table = root
        for level, slot, state in plan:
            if state == "old":
                table = self.target[slot]
                continue
            slot = table + vpn(va, level) * 8
            child = self.alloc()
            pte = ((child >> 12) << 10) | PTE_V
            kind = "ptr"

            # G and the software bits are legal in a pointer and must not stop the walk
            if self.rng.random() < 0.2:
                pte |= PTE_G
            pte |= self.rng.randrange(4) << 8
            if level == bad_level:
                pte = (pte | bad_bits) & ~bad_clear
                kind = "bad"
            self.words[slot] = pte
            self.kind[slot] = kind
            self.target[slot] = child
            table = child

        first = table + (vpn(va, leaf_level) & ~(count - 1)) * 8
        for k in range(count):
            self.words[first + 8 * k] = leaf_pte
            self.kind[first + 8 * k] = "leaf"
        return True


class Generator:
    def __init__(self, seed, accesses):
        self.rng = random.Random(seed)
        self.want = accesses
        self.image = Image(self.rng)
        self.roots = {}
        self.asid = {}
        self.top_pick = {}
        self.accesses = []

    # Roots and trampolines
    def setup(self):
        for levels in (3, 4):
            root = self.image.alloc()
            self.roots[levels] = root
            self.asid[levels] = self.rng.randrange(1 << 16)
            self.top_pick[levels] = [self.rng.randrange(511) for _ in range(4)]
            for priv, va in TRAMP_VA.items():
                pte = ((TRAMP_PA >> 12) << 10) | PTE_V | PTE_X | PTE_A
                if priv == PRIV_U:
                    pte |= PTE_U
                if not self.image.map(root, levels, va, 0, pte):
                    raise RuntimeError("trampoline mapping failed")

    def satp(self, levels):
        return (SATP_MODE[levels] << 60) | (self.asid[levels] << 44) | (self.roots[levels] >> 12)

    # Virtual addresses
    def random_va(self, levels, leaf_level, align_pages=1, fresh=False):
        rng = self.rng
        va = 0
        for level in range(levels - 1, leaf_level - 1, -1):
            if level == levels - 1:
                if fresh or rng.random() < 0.3:
                    index = rng.randrange(511)
                else:
                    index = rng.choice(self.top_pick[levels])
            elif not fresh and rng.random() < 0.6:
                index = rng.randrange(4)
            else:
                index = rng.randrange(512)
            if level == 0:
                index &= ~(align_pages - 1)
            va |= index << (12 + 9 * level)
        return sign_extend(va, 12 + 9 * levels)

    # Leaf PTEs
    def random_flags(self, permissive):
        rng = self.rng
        if permissive:
            perm = PTE_R | PTE_W | PTE_X
            flags = perm | PTE_A | PTE_D
        else:
            perm = rng.choice([PTE_R, PTE_R | PTE_W, PTE_R | PTE_X, PTE_R | PTE_W | PTE_X, PTE_X, PTE_X, PTE_R | PTE_W])
            flags = perm
            if rng.random() < 0.9:
                flags |= PTE_A
            if rng.random() < 0.8:
                flags |= PTE_D
        flags |= PTE_V
        if rng.random() < 0.5:
            flags |= PTE_U
        if rng.random() < 0.3:
            flags |= PTE_G
        flags |= rng.randrange(4) << 8
        pbmt = 0
        if not permissive and rng.random() < 0.3:
            pbmt = rng.choice([1, 2, 2, 3])
        return flags | (pbmt << PBMT_SHIFT)

    def arena_page(self):
        return ARENA_BASE + self.rng.randrange(ARENA_SIZE // 4096) * 4096

    def leaf_base(self, size):
        """A physical base for a page of this size that keeps accesses in the arena."""
        rng = self.rng
        if size == "4k":
            return self.arena_page()
        if size == "64k":
            return ARENA_BASE + rng.randrange(ARENA_SIZE >> 16) * 0x10000
        if size == "2m":
            return ARENA_BASE + rng.randrange(ARENA_SIZE >> 21) * 0x200000
        if size == "1g":
            return RAM_BASE
        return 0

    # One page and its accesses
    def add_page(self):
        rng = self.rng
        kinds = dict(GOOD)
        kinds.update(BAD)
        names = list(kinds)
        tag = rng.choices(names, weights=[kinds[n] for n in names])[0]
        levels = rng.choice((3, 4))
        if tag == "512g":
            levels = 4

        size = tag if tag in GOOD else rng.choice(["4k", "2m", "1g"] + (["512g"] if levels == 4 else []))
        if tag in ("napot_ppn",):
            size = "64k"
        if tag in ("misaligned", "napot_level"):
            size = rng.choice(["2m", "1g"] + (["512g"] if levels == 4 else []))
        if tag.startswith("nonleaf"):
            size = rng.choice(["4k", "64k", "2m"] + (["1g"] if levels == 4 else []))
        if tag == "pointer_at_level0":
            size = "4k"
        leaf_level = LEVEL_OF[size]

        permissive = tag not in GOOD
        flags = self.random_flags(permissive)
        base = self.leaf_base(size)
        ppn = base >> 12
        count = 1
        bad_level = None
        bad_bits = 0
        bad_clear = 0

        if size == "64k":
            ppn |= 0x8
            flags |= PTE_N
            count = 16
        if tag == "leaf_v0":
            flags &= ~PTE_V
        elif tag == "leaf_w_no_r":
            flags = (flags & ~PTE_R) | PTE_W
        elif tag == "leaf_reserved":
            flags |= 1 << rng.randrange(54, 61)
        elif tag == "misaligned":
            ppn |= 1 << rng.randrange(9 * leaf_level)
        elif tag == "napot_ppn":
            ppn = (ppn & ~0xF) | rng.choice([0x0, 0x1, 0x2, 0x3, 0x4, 0x6, 0x9, 0xA, 0xC, 0xF])
            if ppn & 0xF == 0:
                ppn |= 0x10 * rng.randrange(2)
        elif tag == "napot_level":
            flags |= PTE_N
        elif tag.startswith("nonleaf") or tag == "pointer_at_level0":
            if tag != "pointer_at_level0":
                bad_level = rng.randrange(leaf_level + 1, levels)
            if tag == "nonleaf_v0":
                bad_clear = PTE_V
                bad_bits = rng.choice([0, PTE_R, PTE_X, PTE_R | PTE_W])
            elif tag == "nonleaf_w_no_r":
                bad_bits = PTE_W | rng.choice([0, PTE_X])
            elif tag == "nonleaf_reserved":
                bad_bits = 1 << rng.randrange(54, 61)
            elif tag == "nonleaf_adu":
                bad_bits = rng.choice([PTE_A, PTE_D, PTE_U, PTE_A | PTE_D, PTE_U | PTE_A])
            elif tag == "nonleaf_n":
                bad_bits = PTE_N
            elif tag == "nonleaf_pbmt":
                bad_bits = rng.randrange(1, 4) << PBMT_SHIFT
        leaf_pte = (ppn << 10) | flags
        if tag == "pointer_at_level0":
            leaf_pte = ((self.image.alloc() >> 12) << 10) | PTE_V | (flags & (PTE_G | (3 << 8)))

        for _ in range(20):
            va = self.random_va(levels, leaf_level, count, fresh=bad_level is not None)
            if self.image.map(self.roots[levels], levels, va, leaf_level, leaf_pte, count, bad_level, bad_bits, bad_clear):
                break
        else:
            return

        label = tag + "_" + size if tag == "misaligned" else tag
        for _ in range(rng.randrange(1, 5)):
            self.add_access(label, size, levels, va, base, leaf_pte, permissive)

    def add_access(self, tag, size, levels, page_va, base, leaf_pte, permissive):
        rng = self.rng
        kind = rng.choice((FETCH, LOAD, LOAD, STORE, STORE))
        allowed = [k for k, bit in ((FETCH, PTE_X), (LOAD, PTE_R), (STORE, PTE_W)) if leaf_pte & bit]
        if allowed and rng.random() < 0.6:
            kind = rng.choice(allowed)
        user = bool(leaf_pte & PTE_U)
        if permissive:
            priv = PRIV_U if user else PRIV_S
            sum_bit = rng.random() < 0.5
            mxr = rng.random() < 0.5
            pbmte = rng.random() < 0.5
        else:
            match = rng.random() < 0.8
            priv = (PRIV_U if user else PRIV_S) if match else (PRIV_S if user else PRIV_U)
            sum_bit = rng.random() < 0.5
            mxr = rng.random() < 0.5
            pbmte = rng.random() < (0.8 if (leaf_pte >> PBMT_SHIFT) & 3 else 0.5)

        # Sub-page inside the leaf so the physical address falls in the arena
        if size == "4k":
            sub = 0
        elif size == "64k":
            sub = rng.randrange(16) * 4096
        elif size == "2m":
            sub = rng.randrange(512) * 4096
        else:
            sub = self.arena_page() - base
        if kind == FETCH:
            offset = 0x800 + rng.randrange(128) * 16
        else:
            offset = rng.randrange(256) * 8
        va = page_va + sub + offset
        self.push(va, kind, priv, sum_bit, mxr, pbmte, levels, tag, leaf_pte)

    def add_stray(self):
        """Accesses that hit no leaf, or whose VA is not canonical."""
        rng = self.rng
        levels = rng.choice((3, 4))
        va = self.random_va(levels, 0)
        tag = "unmapped"

        # Stay off every leaf. A stray VA inside a giant page can reach a physical
        # address with no memory, and QEMU then reports an AMO to a read-only page
        # as an access fault where the walk must raise a store page fault.
        while not self.image.unmapped(self.roots[levels], levels, va):
            va = self.random_va(levels, 0)
        if rng.random() < 0.5:
            bits = 12 + 9 * levels
            va ^= 1 << rng.randrange(bits, 64)
            tag = "noncanonical"
        kind = rng.choice((FETCH, LOAD, STORE))
        va &= ~0xFFF
        if kind == FETCH:
            va |= 0x800 + rng.randrange(128) * 16
        else:
            va |= rng.randrange(256) * 8
        self.push(va, kind, rng.choice((PRIV_U, PRIV_S)), rng.random() < 0.5, rng.random() < 0.5, rng.random() < 0.5, levels, tag, 0)

    def push(self, va, kind, priv, sum_bit, mxr, pbmte, levels, tag, leaf_pte):
        self.accesses.append(
            {
                "va": va & ((1 << 64) - 1),
                "kind": kind,
                "priv": priv,
                "sum": int(sum_bit),
                "mxr": int(mxr),
                "pbmte": int(pbmte),
                "levels": levels,
                "satp": self.satp(levels),
                "tag": tag,
                "size": SIZE_CODE.get(tag, -1),
                "pte": leaf_pte,
            }
        )

    def run(self):
        self.setup()
        strays = self.want // 12
        while len(self.accesses) < self.want - strays and self.image.free_tables() > 4:
            self.add_page()
        self.accesses = self.accesses[: self.want - strays]

        # Strays last, so no later page can land on them
        while len(self.accesses) < self.want:
            self.add_stray()
        self.rng.shuffle(self.accesses)


# Outputs
def write_program_image(gen, path):
    lines = ["// Generated by gen.py", "#include <stdint.h>", ""]
    words = sorted(gen.image.words.items())
    lines.append(f"#define PTE_COUNT {len(words)}")
    lines.append(f"#define ACCESS_COUNT {len(gen.accesses)}")
    lines.append(f"#define POOL_BASE 0x{POOL_BASE:x}ull")
    lines.append(f"#define POOL_LIMIT 0x{POOL_LIMIT:x}ull")
    lines.append(f"#define ARENA_BASE 0x{ARENA_BASE:x}ull")
    lines.append(f"#define ARENA_SIZE 0x{ARENA_SIZE:x}ull")
    lines.append(f"#define MARK 0x{MARK:x}ull")
    lines.append("")
    lines.append("static const uint64_t pte_words[PTE_COUNT][2] = {")
    for addr, value in words:
        lines.append(f"    {{0x{addr:x}ull, 0x{value:x}ull}},")
    lines.append("};")
    lines.append("")
    lines.append("static const struct access access_list[ACCESS_COUNT] = {")
    for acc in gen.accesses:
        pc = TRAMP_VA[acc["priv"]] + TRAMP_OFFSET[acc["kind"]]
        status = (acc["sum"] << 18) | (acc["mxr"] << 19) | (acc["priv"] << 11)
        envcfg = acc["pbmte"] << 62
        lines.append(
            f"    {{0x{acc['va']:x}ull, 0x{pc:x}ull, 0x{acc['satp']:x}ull, 0x{status:x}ull, 0x{envcfg:x}ull}},"
        )
    lines.append("};")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def write_model_input(gen, path):
    with open(path, "w") as out:
        out.write("pmp 0 0 31 %d\n" % ((1 << 54) - 1))
        for table in gen.image.tables:
            for index in range(512):
                addr = table + index * 8
                out.write("mem %d %d\n" % (addr, gen.image.words.get(addr, 0)))
        for number, acc in enumerate(gen.accesses):
            status = (0x80 if acc["sum"] else 0) | (0x40 if acc["mxr"] else 0) | (0x08 if acc["pbmte"] else 0)
            out.write("acc %d %d %d %d %d %d\n" % (number, acc["va"], acc["kind"], acc["priv"], acc["satp"], status))


def write_access_list(gen, path):
    with open(path, "w") as out:
        out.write("# number va kind priv sum mxr pbmte levels tag size leaf_pte\n")
        for number, acc in enumerate(gen.accesses):
            out.write(
                "%d 0x%x %d %d %d %d %d %d %s %d 0x%x\n"
                % (
                    number,
                    acc["va"],
                    acc["kind"],
                    acc["priv"],
                    acc["sum"],
                    acc["mxr"],
                    acc["pbmte"],
                    acc["levels"],
                    acc["tag"],
                    acc["size"],
                    acc["pte"],
                )
            )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--accesses", type=int, default=400)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    gen = Generator(args.seed, args.accesses)
    gen.run()
    os.makedirs(args.out, exist_ok=True)
    write_program_image(gen, os.path.join(args.out, "image.h"))
    write_model_input(gen, os.path.join(args.out, "model_input.txt"))
    write_access_list(gen, os.path.join(args.out, "accesses.txt"))


if __name__ == "__main__":
    main()
