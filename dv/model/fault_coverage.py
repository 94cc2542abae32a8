"""Stuck-at and launch-on-capture transition coverage of the circuit under test."""

import argparse
import os
import time

# Fault simulation needs kyupy's compiled kernels, which the golden model turns off.
os.environ["NUMBA_DISABLE_JIT"] = "0"

import numpy as np  # noqa: E402

import cut_sim  # noqa: E402
import lbist_model as lm  # noqa: E402

BLOCK = 256  # patterns per simulation pass


def post_patterns(config, chain_len, nchain, domain, limit):
    """Datapath states loaded by the POST segments of one domain, with their capture pulses."""
    loads, pulses = [], []
    for seg in (0, 1):
        start = lm.field(config["segments"][seg], lm.SEG_START)
        count = lm.field(config["segments"][seg], lm.SEG_COUNT)
        p = config["seeds"][lm.NDOMAIN * seg + domain]
        for record in config["records"][start:start + count]:
            values, p = lm.load_values(nchain, chain_len, record, p)
            n = lm.field(record, lm.REC_PATTERNS)
            loads.append(values[:n])
            pulses += [2 if lm.field(record, lm.REC_LOC) else 1] * n
    return np.concatenate(loads)[:limit], np.array(pulses[:limit])


class FaultSim:
    def __init__(self, cut):
        self.cut = cut
        self.sim = cut.sim
        self.lines = np.unique(self.sim.ops[:, 1])
        outputs = [i for i, n in enumerate(cut.circuit.io_nodes) if n.name.startswith("scan_out")]
        self.scan_outs = np.array(outputs)

    def frame(self, state, scan_en=0, **fault):
        """Next flop values and scan-out values for state [flops, patterns]."""
        nxt = self.cut.propagate(state, scan_en=scan_en, **fault)
        outs = cut_sim.unpack(self.sim.s[1, self.scan_outs, 0], state.shape[1])
        return nxt, outs

    def port_lines(self):
        """Lines that test mode cannot reach: fed by primary inputs alone, or seen by no flop."""
        circuit = self.cut.circuit
        flops = [n for n in circuit.nodes if n.kind == "DFF"]
        scan_outs = [n for n in circuit.io_nodes if n.name.startswith("scan_out")]
        observed = set(circuit.fanin(flops + scan_outs))
        controlled = set(circuit.fanout(flops))
        lines = set()
        for line in circuit.lines:
            if line.reader not in observed or line.driver not in controlled:
                lines.add(line.index)
        return lines

    def line_values(self, line, count):
        return cut_sim.unpack(self.sim.c[self.sim.c_locs[line], 0], count)


def stuck_at(fsim, blocks):
    """Capture with the fault in every frame, then shift for faults the captures missed."""
    remaining = {(int(line), value) for line in fsim.lines for value in (0, 1)}
    total = len(remaining)
    for state, pulses in blocks:
        good = state
        for _ in range(pulses):
            good, _ = fsim.frame(good)
        for line, value in sorted(remaining):
            faulty = state
            for _ in range(pulses):
                faulty, _ = fsim.frame(faulty, fault_line=line, fault_model=value)
            if not np.array_equal(faulty, good):
                remaining.discard((line, value))

    # Shift path: scan-in legs of the scan muxes, scan_en and the scan-out ports.
    state = blocks[0][0]
    good = fsim.frame(state, scan_en=1)
    for line, value in sorted(remaining):
        faulty = fsim.frame(state, scan_en=1, fault_line=line, fault_model=value)
        if not (np.array_equal(faulty[0], good[0]) and np.array_equal(faulty[1], good[1])):
            remaining.discard((line, value))
    return total, remaining


def transition(fsim, blocks):
    """Launch on the first capture pulse, capture on the second; slow-to-rise and slow-to-fall."""
    remaining = {(int(line), value) for line in fsim.lines for value in (0, 1)}
    total = len(remaining)
    for state, _ in blocks:
        count = state.shape[1]
        launch, _ = fsim.frame(state)
        initial = {line: fsim.line_values(line, count) for line, _ in remaining}
        good, _ = fsim.frame(launch)
        for line, value in sorted(remaining):
            # A slow-to-rise line (value 0) keeps 0 in the capture frame where it was 0 at launch.
            active = ~initial[line] if value == 0 else initial[line]
            if not active.any():
                continue
            mask = cut_sim.pack(active)
            faulty, _ = fsim.frame(launch, fault_line=line, fault_mask=mask, fault_model=value)
            if not np.array_equal(faulty, good):
                remaining.discard((line, value))
    return total, remaining


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--patterns", type=int, default=4096)
    parser.add_argument("--chain-len", type=int, default=lm.RESET_CHAIN_LEN)
    parser.add_argument("--work", default=str(lm.ROOT / "build" / "cut"))
    args = parser.parse_args()

    start = time.time()
    nchain = 64
    loads, pulses = post_patterns(lm.reset_config(), args.chain_len, nchain, 0, args.patterns)
    cut = cut_sim.Cut(args.chain_len, args.work, sims=BLOCK)
    states = cut.to_flops(loads.transpose(1, 2, 0))
    fsim = FaultSim(cut)

    # Group each block by its pulse count so that one block has one capture sequence.
    blocks = []
    for count in (1, 2):
        chosen = states[:, pulses == count]
        for first in range(0, chosen.shape[1], BLOCK):
            blocks.append((chosen[:, first:first + BLOCK], count))

    ports = fsim.port_lines()
    pairs = [(s, 2) for s, count in blocks if count == 2]
    for name, run, runs in (("stuck-at", stuck_at, blocks),
                            ("transition (launch on capture)", transition, pairs)):
        total, remaining = run(fsim, runs)
        found = total - len(remaining)
        untestable = sum(1 for line, _ in remaining if line in ports)
        patterns = sum(state.shape[1] for state, _ in runs)
        print(f"{name} coverage: {100.0 * found / total:.2f} % ({found} of {total} faults, "
              f"{patterns} patterns); {untestable} of the {len(remaining)} undetected "
              f"sit on functional ports, test coverage {100.0 * found / (total - untestable):.2f} %")
    print(f"run time: {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
