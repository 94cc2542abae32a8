#!/usr/bin/env python3
"""Random stuck-at fault maps for the memory repair tests, with the verdict of
the brute-force analysis for every memory."""

import argparse
import os
import random
import sys

import bira_model as bira

STATE_NONE = 0
STATE_REPAIRED = 1
STATE_UNREP = 2

ST_PASS = 1
ST_FAIL = 2
CODE_NONE = 0x00
CODE_REPAIRED = 0x33
CODE_UNREP = 0x34

LANE_MEMORIES = 4
SEEDS = range(1, 9)
BUILDS = {0: ("large", 16), 1: ("small", 4)}
DEFAULT_OUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases",
                           "repair")

ROW_MASK = (bira.DEPTH - 1) & ~((1 << bira.COL_BITS) - 1)
WORD_MASK = bira.DEPTH - 1
ALL_BITS = (1 << bira.WIDTH) - 1


class Region:
    """Stuck-at cells of every address a with a & mask == addr, in bits."""

    def __init__(self, kind, addr, mask, bits, value):
        self.kind = kind
        self.addr = addr & mask
        self.mask = mask
        self.bits = bits
        self.value = value

    def cells(self):
        return bira.expand(self.addr, self.mask, self.bits)


# PATTERNS
def named(kind, regions):
    for region in regions:
        region.kind = kind
    return regions


def some_bits(rng, count):
    return sum(1 << b for b in rng.sample(range(bira.WIDTH), count))


def cell(rng, addr=None, bit=None):
    addr = rng.randrange(bira.DEPTH) if addr is None else addr
    bit = rng.randrange(bira.WIDTH) if bit is None else bit
    return [Region("cell", addr, WORD_MASK, 1 << bit, rng.randrange(2))]


def full_row(rng):
    row = rng.randrange(bira.ROWS)
    bits = ALL_BITS if rng.random() < 0.3 else some_bits(rng, rng.randint(1, 3))
    return [Region("row", row << bira.COL_BITS, ROW_MASK, bits, rng.randrange(2))]


def full_column(rng):
    return [Region("column", 0, 0, 1 << rng.randrange(bira.WIDTH), rng.randrange(2))]


def wide_word(rng):
    return [Region("wide", rng.randrange(bira.DEPTH), WORD_MASK, some_bits(rng, rng.randint(3, 8)),
                   rng.randrange(2))]


def row_pair(rng):
    row = rng.randrange(bira.ROWS) << bira.COL_BITS
    first, second = rng.sample(range(1 << bira.COL_BITS), 2)
    return named("row_pair", cell(rng, row | first) + cell(rng, row | second))


def column_pair(rng):
    bit = rng.randrange(bira.WIDTH)
    first, second = rng.sample(range(bira.ROWS), 2)
    low = rng.randrange(1 << bira.COL_BITS)
    return named("column_pair", cell(rng, (first << bira.COL_BITS) | low, bit)
                 + cell(rng, (second << bira.COL_BITS) | rng.randrange(1 << bira.COL_BITS), bit))


def adjacent(rng):
    # Stuck at 1, so the r0 of the last element fails in consecutive cycles.
    # Every third pair straddles two rows.
    if rng.randrange(3) == 0:
        addr = (rng.randrange(bira.ROWS - 1) << bira.COL_BITS) | 7
    else:
        addr = rng.randrange(bira.DEPTH - 1)
    pair = named("adjacent", cell(rng, addr) + cell(rng, addr + 1))
    for region in pair:
        region.value = 1
    return pair


PATTERNS = {
    "cell": cell,
    "row": full_row,
    "column": full_column,
    "wide": wide_word,
    "row_pair": row_pair,
    "column_pair": column_pair,
    "adjacent": adjacent,
}


def unrepairable(rng):
    """A map that no two rows and two columns cover, redrawn until so."""
    while True:
        choice = rng.randrange(4)
        if choice == 0:
            regions = full_row(rng) + full_row(rng) + full_row(rng) + wide_word(rng)
        elif choice == 1:
            regions = full_column(rng) + full_column(rng) + full_column(rng)
        elif choice == 2:
            regions = wide_word(rng) + wide_word(rng) + wide_word(rng)
        else:
            regions = [r for _ in range(5) for r in cell(rng)]
        if verdict(regions)[0] == STATE_UNREP:
            return regions


def memory_map(rng, repairable_only, first=()):
    """The regions of first and 1 to 4 random patterns, redrawn until
    repairable when only repairable maps are asked for."""
    while True:
        regions = list(first)
        for _ in range(rng.choice((1, 1, 2, 2, 3, 4))):
            regions += PATTERNS[rng.choice(sorted(PATTERNS))](rng)
        if not repairable_only or verdict(regions)[0] != STATE_UNREP:
            return regions


def verdict(regions):
    cells = set()
    for region in regions:
        cells |= region.cells()
    if not cells:
        return STATE_NONE, 0, cells
    repair = bira.solve(cells)
    if repair is None:
        return STATE_UNREP, -1, cells
    return STATE_REPAIRED, repair.spares, cells


# FILES
def build_case(build, seed):
    """Fault regions of every memory of one run."""
    name, nmem = BUILDS[build]
    rng = random.Random(f"{name}-{seed}")
    maps = [[] for _ in range(nmem)]

    # Odd seeds repair every failing memory, so the run passes. The small
    # build's first seed has no fault at all.
    repairable_only = seed % 2 == 1
    if seed == 1 and build == 1:
        return name, maps, repairable_only

    # One lane fails in every memory, at each memory's last address and the
    # next one's first, so the lane's memories end back to back with fails.
    lane = rng.randrange(nmem // LANE_MEMORIES) * LANE_MEMORIES
    for j in range(LANE_MEMORIES):
        ends = named("lane_end", cell(rng, bira.DEPTH - 1) + cell(rng, 0))
        maps[lane + j] = memory_map(rng, True, ends) if rng.random() < 0.5 else ends

    # The other memories: a third stays clean.
    for m in range(nmem):
        if lane <= m < lane + LANE_MEMORIES:
            continue
        if rng.random() < 0.3:
            continue
        maps[m] = memory_map(rng, repairable_only)

    # Even seeds have one or two memories that cannot be repaired.
    if not repairable_only:
        for m in rng.sample(range(nmem), 1 if nmem == 4 else 2):
            maps[m] = unrepairable(rng)
    return name, maps, repairable_only


def case_text(build, seed):
    name, maps, _ = build_case(build, seed)
    lines = [
        f"# generated by dv/model/repair_cases.py ({name} build, seed {seed}), do not edit",
        "# fault <mem> <addr> <addr mask> <bits> <value> <kind>: stuck-at cells of every",
        "#   address a with (a & mask) == addr in the set bits (hex fields)",
        "# memory <mem> <state> <fewest spares, -1 if unrepairable> <failing cells>",
        "# result <status> <code> <item>: the run's result (hex code)",
        f"build {build}",
    ]
    states = []
    for m, regions in enumerate(maps):
        for r in regions:
            lines.append(f"fault {m} {r.addr:03x} {r.mask:03x} {r.bits:016x} {r.value} {r.kind}")
    for m, regions in enumerate(maps):
        state, spares, cells = verdict(regions)
        states.append(state)
        lines.append(f"memory {m} {state} {spares} {len(cells)}")

    unrep = [m for m, s in enumerate(states) if s == STATE_UNREP]
    repaired = [m for m, s in enumerate(states) if s == STATE_REPAIRED]
    if unrep:
        result = (ST_FAIL, CODE_UNREP, unrep[0])
    elif repaired:
        result = (ST_PASS, CODE_REPAIRED, len(repaired))
    else:
        result = (ST_PASS, CODE_NONE, 0)
    lines.append(f"result {result[0]} {result[1]:02x} {result[2]}")
    return "\n".join(lines) + "\n", states


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=DEFAULT_OUT, help="folder of the case files")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for build, (name, _) in sorted(BUILDS.items()):
        for seed in SEEDS:
            text, states = case_text(build, seed)
            path = os.path.join(args.out, f"{name}_{seed}.txt")
            with open(path, "w") as out:
                out.write(text)
            print(f"{path}: {states.count(STATE_REPAIRED)} repaired, "
                  f"{states.count(STATE_UNREP)} unrepairable, {states.count(STATE_NONE)} clean")
    return 0


if __name__ == "__main__":
    sys.exit(main())
