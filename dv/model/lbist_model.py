"""Golden signatures of the logic self-test: PRPG, phase shifter, X-masks and MISR over the circuit under test."""

import argparse
import os
import pathlib
import re

import numpy as np

# The golden run needs only a handful of captures, so kyupy's pure-Python path is faster
# than compiling its kernels first.
os.environ.setdefault("NUMBA_DISABLE_JIT", "1")

import cut_sim  # noqa: E402

ROOT = cut_sim.ROOT
TABLES = ROOT / "rtl" / "include" / "mb_lbist_tables.vh"
GOLDEN = ROOT / "rtl" / "include" / "mb_pm_golden.vh"

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
NSEGMENT = 4
NDOMAIN = 4
NSELECT = 4
NRECORD = 64

# Scan state bit of prod_lo_d[0], the first fault-injection site of mb_cut_domain
PROD_LO_POSITION = 69

# Interval record fields (bit offset, width)
REC_PATTERNS = (0, 16)
REC_IDLE_PRE = (16, 3)
REC_IDLE_POST = (19, 3)
REC_XMASK = (22, 2)
REC_LOC = (24, 1)
REC_LOW_POWER = (25, 1)

# Segment table fields
SEG_START = (0, 6)
SEG_COUNT = (8, 7)

# Reference chain length of every domain at reset
RESET_CHAIN_LEN = 200


def field(word, spec):
    return (word >> spec[0]) & ((1 << spec[1]) - 1)


# PATTERN SOURCE AND COMPACTOR


def prpg_states(seed, steps):
    """PRPG state before each of the given steps, and the state after the last one."""
    states = np.empty(steps, dtype=np.uint32)
    p = seed & MASK32
    for k in range(steps):
        states[k] = p
        fb = ((p >> 31) ^ (p >> 21) ^ (p >> 1) ^ p) & 1
        p = ((p << 1) & MASK32) | fb
    return states, p


def phase_taps(nchain):
    taps = []
    for c in range(nchain):
        a, b = c % 32, c // 32
        taps.append((a, (5 * a + 2 + 3 * b) % 32, (13 * a + 6 + 11 * b) % 32))
    return np.array(taps)


def phase_shift(states, nchain):
    """Scan-in bit of every chain for every PRPG state: [steps, nchain]."""
    bits = ((states[:, None] >> np.arange(32, dtype=np.uint32)) & 1).astype(bool)
    taps = phase_taps(nchain)
    return bits[:, taps[:, 0]] ^ bits[:, taps[:, 1]] ^ bits[:, taps[:, 2]]


def misr_run(m, words):
    for d in words:
        fb = ((m >> 63) ^ (m >> 62) ^ (m >> 60) ^ (m >> 59)) & 1
        m = ((((m << 1) & MASK64) | fb) ^ int(d)) & MASK64
    return m


def to_words(bits):
    """Chain bits [..., nchain] to 64-bit MISR input words, chain c on bit c."""
    padded = np.zeros(bits.shape[:-1] + (64,), dtype=bool)
    padded[..., :bits.shape[-1]] = bits
    return np.packbits(padded, axis=-1, bitorder="little").view("<u8")[..., 0]


# INTERVALS


def load_values(nchain, chain_len, record, p):
    """Chain contents after every shift of an interval [shifts, nchain, L], and the final PRPG."""
    patterns = field(record, REC_PATTERNS)
    low_power = field(record, REC_LOW_POWER)
    shift = 2 * chain_len if low_power else chain_len
    half = nchain // 2

    states, p = prpg_states(p, (patterns + 1) * shift)
    scan_in = phase_shift(states, nchain).reshape(patterns + 1, shift, nchain)

    # Chain c, position i (0 at scan-in) holds the bit of cycle L-1-i of its pass.
    loads = np.empty((patterns + 1, nchain, chain_len), dtype=bool)
    reverse = np.arange(chain_len - 1, -1, -1)
    if low_power:
        loads[:, :half] = scan_in[:, reverse, :half].transpose(0, 2, 1)
        loads[:, half:] = scan_in[:, chain_len + reverse, half:].transpose(0, 2, 1)
    else:
        loads[:] = scan_in[:, reverse, :].transpose(0, 2, 1)
    return loads, p


def interval(cut, nchain, chain_len, record, xmask, p, m, stuck=None):
    """One interval of one domain; returns the PRPG and MISR states at its end."""
    patterns = field(record, REC_PATTERNS)
    pulses = 2 if field(record, REC_LOC) else 1
    low_power = field(record, REC_LOW_POWER)
    half = nchain // 2
    reverse = np.arange(chain_len - 1, -1, -1)
    loads, p = load_values(nchain, chain_len, record, p)

    # Capture every pattern at once: patterns go on the last axis.
    responses = cut.capture(loads[:patterns].transpose(1, 2, 0), pulses, stuck).transpose(2, 0, 1)

    # Unload: cycle t of a shift presents position L-1-t of every chain.
    observe = responses[:, :, reverse] & ~xmask[None, :, None]
    observe = observe.transpose(0, 2, 1)
    if low_power:
        lower = observe.copy()
        lower[:, :, half:] = False
        upper = observe.copy()
        upper[:, :, :half] = False
        observe = np.concatenate([lower, upper], axis=1)
    m = misr_run(m, to_words(observe).reshape(-1))
    return p, m


def segment(cut, nchain, chain_len, records, seed, masks, stuck=None):
    """MISR after every interval of a segment, starting from its seed and a cleared MISR."""
    p, m = seed, 0
    trace = []
    for record in records:
        xmask = masks[field(record, REC_XMASK)]
        p, m = interval(cut, nchain, chain_len, record, xmask, p, m, stuck)
        trace.append(m)
    return trace


# TABLES


def read_table(text, name):
    """Value of a localparam written as a concatenation of hex literals, MSB first."""
    body = re.search(rf"localparam\s*\[[^\]]*\]\s*{name}\s*=\s*\{{([^}}]*)\}}", text)
    value = 0
    for width, digits in re.findall(r"(\d+)'h([0-9a-fA-F_]+)", body.group(1)):
        value = (value << int(width)) | int(digits.replace("_", ""), 16)
    return value


def entries(value, width, count):
    return [(value >> (width * i)) & ((1 << width) - 1) for i in range(count)]


def reset_config():
    text = TABLES.read_text()
    records = entries(read_table(text, "MB_LB_RECORD_INIT"), 32, NRECORD)
    segments = entries(read_table(text, "MB_LB_SEGMENT_INIT"), 16, NSEGMENT)
    seeds = entries(read_table(text, "MB_PM_SEED_INIT"), 32, NSEGMENT * NDOMAIN)
    masks = entries(read_table(text, "MB_PM_XMASK_INIT"), 64, NDOMAIN * NSELECT)
    return {"records": records, "segments": segments, "seeds": seeds, "masks": masks}


def signatures(config, nchain, ndomain, chain_len, work, stuck=None):
    """Interval MISR traces per table entry e = 4*segment + domain."""
    cut = cut_sim.Cut(chain_len, work)
    traces = {}
    for seg in range(NSEGMENT):
        start = field(config["segments"][seg], SEG_START)
        count = field(config["segments"][seg], SEG_COUNT)
        records = config["records"][start:start + count]
        for dom in range(ndomain):
            e = NDOMAIN * seg + dom
            limit = (1 << nchain) - 1
            masks = [config["masks"][NSELECT * dom + s] & limit for s in range(NSELECT)]
            xmasks = [np.array([(mask >> c) & 1 for c in range(nchain)], dtype=bool) for mask in masks]
            traces[e] = segment(cut, nchain, chain_len, records, config["seeds"][e], xmasks, stuck)
    return traces


def golden_word(traces):
    value = 0
    for e, trace in traces.items():
        value |= (trace[-1] if trace else 0) << (64 * e)
    return value


def hex_rows(value, bits):
    digits = f"{value:0{bits // 4}x}"
    rows = [digits[i:i + 64] for i in range(0, len(digits), 64)]
    return ",\n".join(f"    256'h{row}" for row in rows)


def write_golden(path, work):
    config = reset_config()
    large = golden_word(signatures(config, 64, 4, RESET_CHAIN_LEN, work))
    small = golden_word(signatures(config, 16, 1, RESET_CHAIN_LEN, work))
    bits = 64 * NSEGMENT * NDOMAIN
    pathlib.Path(path).write_text(
        "// Generated by dv/model/lbist_model.py golden; do not edit.\n\n"
        "// Large build, entry e = 4*segment + domain at bits [64*e +: 64].\n"
        f"localparam [{bits}-1:0] MB_PM_GOLDEN_INIT = {{\n{hex_rows(large, bits)}\n}};\n\n"
        "// Small build, domain 0 only.\n"
        f"localparam [{bits}-1:0] MB_PM_GOLDEN_SMALL_INIT = {{\n{hex_rows(small, bits)}\n}};\n")


# TEST CASES


def test_configs():
    """Short configurations for the unit and top-level tests, from the reset seeds."""
    rng = np.random.default_rng(7)
    base = reset_config()

    def record(patterns, mask=0, loc=0, low_power=0, pre=1, post=1):
        return (patterns | pre << REC_IDLE_PRE[0] | post << REC_IDLE_POST[0] | mask << REC_XMASK[0]
                | loc << REC_LOC[0] | low_power << REC_LOW_POWER[0])

    records = [record(4), record(3, loc=1), record(5, mask=1),
               record(4, low_power=1), record(3, mask=2, loc=1, low_power=1),
               record(6, mask=3, pre=0, post=7), record(2, loc=1),
               record(4, mask=1, low_power=1)]
    records += [record(1)] * (NRECORD - len(records))
    segments = [0 | 2 << 8, 2 | 1 << 8, 3 | 2 << 8, 5 | 3 << 8]
    masks = [int(rng.integers(0, 1 << 62)) if s else 0 for _ in range(NDOMAIN) for s in range(NSELECT)]
    short = dict(base, records=records, segments=segments, masks=masks)
    return {
        "short_l16": (short, 64, 4, 16, None),
        "short_small_l32": (short, 16, 1, 32, None),
        "reset_l16": (base, 64, 4, 16, None),
        # inject_stuck(0, 3, 1): prod_lo_d[3] stuck at 1
        "short_l16_prod_lo3_sa1": (short, 64, 4, 16, (PROD_LO_POSITION + 3, 1)),
    }


def write_case(path, config, nchain, ndomain, chain_len, traces):
    """Lines 'kind index value': the configuration to program and the expected signatures."""
    lines = ["# Generated by dv/model/lbist_model.py cases; do not edit."]
    lines += [f"nchain 0 {nchain:x}", f"chain_len 0 {chain_len:x}"]
    lines += [f"record {i} {r:08x}" for i, r in enumerate(config["records"])]
    lines += [f"segment {i} {s:04x}" for i, s in enumerate(config["segments"])]
    lines += [f"seed {i} {s:08x}" for i, s in enumerate(config["seeds"])]
    lines += [f"xmask {i} {m:016x}" for i, m in enumerate(config["masks"])]
    for e, trace in traces.items():
        lines.append(f"golden {e} {trace[-1] if trace else 0:016x}")
        lines += [f"interval {64 * e + k} {m:016x}" for k, m in enumerate(trace)]
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("what", choices=["golden", "cases"])
    parser.add_argument("--out", help="include file for golden, folder for cases")
    parser.add_argument("--work", default=str(ROOT / "build" / "cut"))
    args = parser.parse_args()

    if args.what == "golden":
        write_golden(args.out or GOLDEN, args.work)
        return
    out = pathlib.Path(args.out or ROOT / "dv" / "tests" / "cases" / "lbist")
    out.mkdir(parents=True, exist_ok=True)
    for name, (config, nchain, ndomain, chain_len, stuck) in test_configs().items():
        traces = signatures(config, nchain, ndomain, chain_len, args.work, stuck)
        write_case(out / f"{name}.txt", config, nchain, ndomain, chain_len, traces)


if __name__ == "__main__":
    main()
