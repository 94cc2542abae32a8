#!/usr/bin/env python3
"""Brute-force redundancy analysis of one memory with two spare rows and two
spare columns.

A fault map is a set of failing cells (address, bit) as the March sees them.
Every choice of up to the available rows and columns is tried, and the
repair that covers every cell with the fewest spares wins.
"""

import argparse
import itertools
import random
import sys

DEPTH = 4096
WIDTH = 64
COL_BITS = 3  # the row of a word is addr >> COL_BITS
ROWS = DEPTH >> COL_BITS
SPARE_ROWS = 2
SPARE_COLS = 2

# REPAIR WORD
ROW_W = 12
BIT_W = 7
ROW0 = 0
ROW1 = 13
COL0 = 26
COL1 = 34
WORD_W = 42

ALL_SLOTS = 0b11


class Repair:
    """One repair: replaced rows and bits, and the spares they take."""

    def __init__(self, rows=(), bits=()):
        self.rows = tuple(sorted(rows))
        self.bits = tuple(sorted(bits))

    @property
    def spares(self):
        return len(self.rows) + len(self.bits)

    def __repr__(self):
        return f"Repair(rows={list(self.rows)}, bits={list(self.bits)})"


def row_of(addr):
    return addr >> COL_BITS


def row_masks(cells):
    """Failing bits of each failing row, as one integer per row."""
    masks = {}
    for addr, bit in cells:
        if not 0 <= addr < DEPTH or not 0 <= bit < WIDTH:
            raise ValueError(f"cell ({addr}, {bit}) outside the macro")
        masks[row_of(addr)] = masks.get(row_of(addr), 0) | (1 << bit)
    return masks


def slot_count(slots):
    return bin(slots & ALL_SLOTS).count("1")


def covers(rows, bits, cells):
    replaced = set(rows)
    columns = set(bits)
    return all(row_of(addr) in replaced or bit in columns for addr, bit in cells)


def solve(cells, row_slots=ALL_SLOTS, col_slots=ALL_SLOTS):
    """The repair with the fewest spares, or None if no choice covers the
    cells. A memory without failing cells needs an empty repair."""
    repairs = solve_all(cells, row_slots, col_slots)
    return repairs[0] if repairs else None


def solve_all(cells, row_slots=ALL_SLOTS, col_slots=ALL_SLOTS):
    """Every repair with the fewest spares, or an empty list."""
    masks = row_masks(cells)
    if not masks:
        return [Repair()]
    failing_bits = sorted({b for m in masks.values() for b in range(WIDTH) if m >> b & 1})
    best = []

    for ncols in range(slot_count(col_slots) + 1):
        for bits in itertools.combinations(failing_bits, ncols):
            column_mask = sum(1 << b for b in bits)

            # Rows outside the still-failing ones cover nothing more, and a
            # choice that leaves one of them out cannot cover, so the rows
            # are tried among those only, and only when they all fit.
            left = [r for r, m in sorted(masks.items()) if m & ~column_mask]
            if len(left) > slot_count(row_slots):
                continue
            for nrows in range(len(left) + 1):
                for rows in itertools.combinations(left, nrows):
                    if not covers(rows, bits, cells):
                        continue
                    candidate = Repair(rows, bits)
                    if not best or candidate.spares < best[0].spares:
                        best = [candidate]
                    elif candidate.spares == best[0].spares:
                        best.append(candidate)
    return best


def word(repair, row_slots=ALL_SLOTS, col_slots=ALL_SLOTS):
    """Repair word of a solution, rows and columns placed in the available
    slots in slot order."""
    if repair is None:
        return 0
    value = 0
    row_free = [s for s in range(SPARE_ROWS) if row_slots >> s & 1]
    col_free = [s for s in range(SPARE_COLS) if col_slots >> s & 1]
    if len(repair.rows) > len(row_free) or len(repair.bits) > len(col_free):
        raise ValueError(f"{repair} does not fit the available slots")
    for row, slot in zip(repair.rows, row_free):
        base = (ROW0, ROW1)[slot]
        value |= (row << base) | (1 << (base + ROW_W))
    for bit, slot in zip(repair.bits, col_free):
        base = (COL0, COL1)[slot]
        value |= (bit << base) | (1 << (base + BIT_W))
    return value


def unpack(value):
    """Rows and bits in use in a repair word."""
    rows = []
    bits = []
    for base in (ROW0, ROW1):
        if value >> (base + ROW_W) & 1:
            rows.append(value >> base & ((1 << ROW_W) - 1))
    for base in (COL0, COL1):
        if value >> (base + BIT_W) & 1:
            bits.append(value >> base & ((1 << BIT_W) - 1))
    return rows, bits


def expand(addr, addr_mask, bits):
    """Cells of a fault region: every address a with a & addr_mask == addr,
    in every data bit set in bits."""
    columns = [b for b in range(WIDTH) if bits >> b & 1]
    return {(a, b) for a in range(DEPTH) if a & addr_mask == addr & addr_mask for b in columns}


# SELF-TEST
def row_cells(row, bits=(0,)):
    return {((row << COL_BITS) | w, b) for w in range(1 << COL_BITS) for b in bits}


def column_cells(bit):
    return {(a, bit) for a in range(DEPTH)}


def naive(cells, row_slots, col_slots):
    """Every row and bit of the macro, for small maps only."""
    rows_used = sorted({row_of(a) for a, _ in cells} | {0, ROWS - 1})
    bits_used = sorted({b for _, b in cells} | {0, WIDTH - 1})
    best = None
    for nr in range(slot_count(row_slots) + 1):
        for rows in itertools.combinations(rows_used, nr):
            for nc in range(slot_count(col_slots) + 1):
                for bits in itertools.combinations(bits_used, nc):
                    if covers(rows, bits, cells) and (best is None or nr + nc < best):
                        best = nr + nc
    return best


def self_test():
    cases = [
        ("no failure", set(), ALL_SLOTS, ALL_SLOTS, 0),
        ("single cell", {(0x123, 17)}, ALL_SLOTS, ALL_SLOTS, 1),
        ("full row, one bit", row_cells(40, (5,)), ALL_SLOTS, ALL_SLOTS, 1),
        ("full row, every bit", row_cells(40, range(WIDTH)), ALL_SLOTS, ALL_SLOTS, 1),
        ("full column", column_cells(63), ALL_SLOTS, ALL_SLOTS, 1),
        ("three bits of a word", {(0x200, 1), (0x200, 9), (0x200, 40)}, ALL_SLOTS, ALL_SLOTS, 1),
        ("two cells of a row", {(0x208, 3), (0x20F, 60)}, ALL_SLOTS, ALL_SLOTS, 1),
        ("two cells of a column", {(0x010, 7), (0xF00, 7)}, ALL_SLOTS, ALL_SLOTS, 1),
        ("back-to-back words across rows", {(0x0FF, 2), (0x100, 3)}, ALL_SLOTS, ALL_SLOTS, 2),
        ("three rows, one bit", {(0x000, 4), (0x100, 4), (0x200, 4)}, ALL_SLOTS, ALL_SLOTS, 1),
        ("two rows and two columns",
         row_cells(3, range(WIDTH)) | row_cells(300, range(WIDTH)) | column_cells(0)
         | column_cells(33), ALL_SLOTS, ALL_SLOTS, 4),
        ("cross", row_cells(77, range(WIDTH)) | column_cells(12), ALL_SLOTS, ALL_SLOTS, 2),
        ("three full rows", row_cells(1, (0, 1, 2)) | row_cells(2, (0, 1, 2))
         | row_cells(3, (0, 1, 2)), ALL_SLOTS, ALL_SLOTS, None),
        ("three full columns", column_cells(1) | column_cells(2) | column_cells(3), ALL_SLOTS,
         ALL_SLOTS, None),
        ("five scattered cells", {(8 * k, k) for k in range(5)}, ALL_SLOTS, ALL_SLOTS, None),
        ("three wide words", {(8 * r, b) for r in (1, 2, 3) for b in (r, r + 10, r + 20)},
         ALL_SLOTS, ALL_SLOTS, None),
        ("full row without a spare row", row_cells(9, (5,)), 0, ALL_SLOTS, 1),
        ("wide row without a spare row", row_cells(9, (5, 6, 7)), 0, ALL_SLOTS, None),
        ("three cells, one row slot left", {(0, 0), (8, 1), (16, 2)}, 0b10, ALL_SLOTS, 3),
        ("three cells, one of each left", {(0, 0), (8, 1), (16, 2)}, 0b01, 0b10, None),
    ]
    for name, cells, row_slots, col_slots, expected in cases:
        repair = solve(cells, row_slots, col_slots)
        got = None if repair is None else repair.spares
        assert got == expected, f"{name}: {got} spares, expected {expected}"
        if repair is not None:
            assert covers(repair.rows, repair.bits, cells), f"{name}: {repair} misses a cell"
            value = word(repair, row_slots, col_slots)
            rows, bits = unpack(value)
            assert sorted(rows) == list(repair.rows) and sorted(bits) == list(repair.bits), name

    # every minimal repair
    repairs = solve_all({(0x000, 4), (0x100, 4), (0x100, 5)})
    assert sorted((r.rows, r.bits) for r in repairs) == [((), (4, 5)), ((0, 32), ()), ((32,), (4,))]
    assert solve_all(column_cells(1) | column_cells(2) | column_cells(3)) == []

    # slot order and field positions
    assert word(Repair((5,), (9,))) == 5 | 1 << 12 | 9 << 26 | 1 << 33
    assert word(Repair((5,), (9,)), 0b10, 0b10) == 5 << 13 | 1 << 25 | 9 << 34 | 1 << 41
    assert word(Repair((511, 2), (63, 0))) == (
        2 | 1 << 12 | 511 << 13 | 1 << 25 | 0 << 26 | 1 << 33 | 63 << 34 | 1 << 41)
    assert len(expand(0x040, 0xFF8, 0b111)) == 24
    assert expand(0x5, 0, 1 << 3) == column_cells(3)

    # small random maps against an enumeration over more rows and bits
    rng = random.Random(7)
    for _ in range(300):
        cells = {(rng.randrange(64), rng.randrange(8)) for _ in range(rng.randrange(1, 7))}
        row_slots = rng.choice((0b00, 0b01, 0b10, 0b11))
        col_slots = rng.choice((0b00, 0b01, 0b10, 0b11))
        repair = solve(cells, row_slots, col_slots)
        got = None if repair is None else repair.spares
        assert got == naive(cells, row_slots, col_slots), f"{sorted(cells)}: {got}"
    print("bira_model: self-test passed")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--self-test", action="store_true", help="check the hand cases")
    parser.add_argument("cells", nargs="*", help="failing cells as addr:bit (hex address)")
    args = parser.parse_args()
    if args.self_test:
        self_test()
        return 0
    cells = set()
    for text in args.cells:
        addr, bit = text.split(":")
        cells.add((int(addr, 16), int(bit)))
    repair = solve(cells)
    if repair is None:
        print("unrepairable")
    else:
        print(f"spares {repair.spares} rows {list(repair.rows)} bits {list(repair.bits)} "
              f"word 0x{word(repair):011x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
