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
STATE_SPARE = 3

ST_PASS = 1
ST_FAIL = 2
CODE_NONE = 0x00
CODE_REPAIRED = 0x33
CODE_UNREP = 0x34
CODE_SPARE = 0x35

LANE_MEMORIES = 4
SEEDS = range(1, 9)
SPARE_SEEDS = range(1, 5)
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


def result_of(states):
    """The run's result from the states of its memories."""
    failed = [m for m, state in enumerate(states) if state in (STATE_UNREP, STATE_SPARE)]
    repaired = [m for m, state in enumerate(states) if state == STATE_REPAIRED]
    if failed:
        code = CODE_UNREP if states[failed[0]] == STATE_UNREP else CODE_SPARE
        return ST_FAIL, code, failed[0]
    if repaired:
        return ST_PASS, CODE_REPAIRED, len(repaired)
    return ST_PASS, CODE_NONE, 0


HEADER = [
    "# fault <mem> <addr> <addr mask> <bits> <value> <kind>: stuck-at cells of every",
    "#   address a with (a & mask) == addr in the set bits (hex fields)",
    "# memory <mem> <state> <fewest spares, -1 if none fit> <failing cells>",
    "# result <status> <code> <item>: the run's result (hex code)",
]

SPARE_HEADER = [
    "# spare <mem> row <slot> <word in row> <bit> <value>: stuck-at cell of a spare row",
    "# spare <mem> col <slot> <addr> 0 <value>: stuck-at cell of a spare column",
    "# retire <mem> <slot>: slot retired by the retry (0 and 1 rows, 2 and 3 columns,",
    "#   -1 none)",
]


def fault_lines(maps):
    return [f"fault {m} {r.addr:03x} {r.mask:03x} {r.bits:016x} {r.value} {r.kind}"
            for m, regions in enumerate(maps) for r in regions]


def case_text(build, seed):
    name, maps, _ = build_case(build, seed)
    lines = [f"# generated by dv/model/repair_cases.py ({name} build, seed {seed}), do not edit"]
    lines += HEADER + [f"build {build}"] + fault_lines(maps)
    states = []
    for m, regions in enumerate(maps):
        state, spares, cells = verdict(regions)
        states.append(state)
        lines.append(f"memory {m} {state} {spares} {len(cells)}")
    lines.append("result {} {:02x} {}".format(*result_of(states)))
    return "\n".join(lines) + "\n", states


# FAULTY SPARES
# A faulty slot holds stuck-at-1 cells that every March read of it finds
# whatever row or bit it replaces. A spare row has three failing bits in
# its first word, more than the spare columns can hide. A spare column
# has three failing cells in rows without array fails, which no spare
# row replaces, so the retry retires the column slot itself.
ROW_SLOTS = (0, 1)
COL_SLOTS = (2, 3)


class SpareCell:
    def __init__(self, kind, slot, addr, bit):
        self.kind = kind
        self.slot = slot
        self.addr = addr
        self.bit = bit
        self.value = 1


def faulty_slot(rng, slot, failing_rows):
    if slot in ROW_SLOTS:
        return [SpareCell("row", slot, 0, b) for b in rng.sample(range(bira.WIDTH), 3)]
    rows = rng.sample(sorted(set(range(bira.ROWS)) - failing_rows), 3)
    return [SpareCell("col", slot - 2, (r << bira.COL_BITS) | rng.randrange(1 << bira.COL_BITS), 0)
            for r in rows]


def uses(repair, slot, row_slots, col_slots):
    """Whether a repair placed in slot order takes the given slot."""
    row_free = [s for s in range(bira.SPARE_ROWS) if row_slots >> s & 1]
    col_free = [s for s in range(bira.SPARE_COLS) if col_slots >> s & 1]
    if slot in ROW_SLOTS:
        return slot in row_free[:len(repair.rows)]
    return slot - 2 in col_free[:len(repair.bits)]


def retry_outcome(cells, faulty):
    """(state, spares, retired slot) of a memory whose faulty slots are in
    faulty, or None when the minimal repairs disagree on a faulty slot or
    more than one faulty slot is taken at once (the analyzers' order would
    decide)."""
    first = bira.solve_all(cells)
    if not first:
        return STATE_UNREP, -1, -1
    taken = {tuple(s for s in faulty if uses(r, s, 0b11, 0b11)) for r in first}
    if len(taken) != 1:
        return None
    taken = taken.pop()
    if not taken:
        return STATE_REPAIRED, first[0].spares, -1
    if len(taken) > 1:
        return None
    retired = taken[0]
    row_slots = 0b11 & ~(1 << retired) if retired in ROW_SLOTS else 0b11
    col_slots = 0b11 & ~(1 << (retired - 2)) if retired in COL_SLOTS else 0b11
    second = bira.solve_all(cells, row_slots, col_slots)
    if not second:
        return STATE_UNREP, -1, retired
    again = {any(uses(r, s, row_slots, col_slots) for s in faulty if s != retired) for r in second}
    if len(again) != 1:
        return None
    if again.pop():
        return STATE_SPARE, -1, retired
    return STATE_REPAIRED, second[0].spares, retired


def spare_case(build, seed):
    """Repairable maps, and faulty spares in about half the failing memories:
    one row slot, one column slot, or both row slots."""
    name, nmem = BUILDS[build]
    rng = random.Random(f"spares-{name}-{seed}")
    maps = [[] for _ in range(nmem)]
    spares = [[] for _ in range(nmem)]
    outcomes = []
    for m in range(nmem):
        if rng.random() < 0.2:
            outcomes.append((STATE_NONE, 0, -1))
            continue
        while True:
            faulty = rng.choice(((), (0,), (1,), (2,), (3,), (0, 1), (0, 1)))
            if any(s in ROW_SLOTS for s in faulty):
                first = wide_word(rng)
            elif faulty:
                bit = rng.randrange(bira.WIDTH)
                rows = rng.sample(range(bira.ROWS), 3)
                first = named("column_triple", [r for row in rows
                                                for r in cell(rng, row << bira.COL_BITS, bit)])
            else:
                first = []
            regions = memory_map(rng, True, first)
            cells = verdict(regions)[2]
            failing_rows = {bira.row_of(a) for a, _ in cells}
            if any(s in COL_SLOTS for s in faulty) and len(failing_rows) > bira.ROWS - 3:
                continue
            outcome = retry_outcome(cells, faulty)
            if outcome is not None:
                break
        maps[m] = regions
        for slot in faulty:
            spares[m] += faulty_slot(rng, slot, failing_rows)
        outcomes.append(outcome)
    return name, maps, spares, outcomes


def spare_case_text(build, seed):
    name, maps, spares, outcomes = spare_case(build, seed)
    lines = [f"# generated by dv/model/repair_cases.py ({name} build, faulty spares, seed {seed}), "
             "do not edit"]
    lines += HEADER + SPARE_HEADER + [f"build {build}"] + fault_lines(maps)
    for m, cells in enumerate(spares):
        for c in cells:
            lines.append(f"spare {m} {c.kind} {c.slot} {c.addr:03x} {c.bit} {c.value}")
    states = []
    for m, regions in enumerate(maps):
        state, count, retired = outcomes[m]
        states.append(state)
        lines.append(f"memory {m} {state} {count} {len(verdict(regions)[2])}")
        if spares[m]:
            lines.append(f"retire {m} {retired}")
    lines.append("result {} {:02x} {}".format(*result_of(states)))
    return "\n".join(lines) + "\n", states


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=DEFAULT_OUT, help="folder of the case files")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for build, (name, _) in sorted(BUILDS.items()):
        files = [(f"{name}_{seed}.txt", case_text, seed) for seed in SEEDS]
        files += [(f"spares_{name}_{seed}.txt", spare_case_text, seed) for seed in SPARE_SEEDS]
        for file_name, text_of, seed in files:
            text, states = text_of(build, seed)
            with open(os.path.join(args.out, file_name), "w") as out:
                out.write(text)
            print(f"{file_name}: {states.count(STATE_REPAIRED)} repaired, "
                  f"{states.count(STATE_UNREP)} unrepairable, {states.count(STATE_SPARE)} "
                  f"with a faulty spare, {states.count(STATE_NONE)} clean")
    return 0


if __name__ == "__main__":
    sys.exit(main())
